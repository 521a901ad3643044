module kz_ram_2p_scb #(
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk_i,
    output logic done_o,
    output int unsigned errors_o
);

  int unsigned errors = 0;
  assign errors_o = errors;

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned HOT_ADDRESSES = (DEPTH < 8) ? DEPTH : 8;

  logic                     rd_cs;
  logic        [ADDR_W-1:0] rd_addr;
  logic        [ WIDTH-1:0] rdata;
  logic                     wr_cs;
  logic        [ADDR_W-1:0] wr_addr;
  logic        [ WIDTH-1:0] wdata;
  logic        [ WIDTH-1:0] wmask;

  logic        [ WIDTH-1:0] model_mem      [DEPTH];
  logic        [ WIDTH-1:0] expected;
  logic                     expected_known;
  int unsigned              writes;
  int unsigned              checked_reads;
  int unsigned              collisions;

  kz_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i    (clk_i),
      .rd_cs_i  (rd_cs),
      .rd_addr_i(rd_addr),
      .rdata_o  (rdata),
      .wr_cs_i  (wr_cs),
      .wr_addr_i(wr_addr),
      .wdata_i  (wdata),
      .wmask_i  (wmask)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ($urandom_range(3) != 0) ? ADDR_W'($urandom_range(HOT_ADDRESSES - 1)) :
        ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  initial begin
    rd_cs   = 1'b0;
    rd_addr = '0;
    wr_cs   = 1'b0;
    wr_addr = '0;
    wdata   = '0;
    wmask   = '0;
    done_o  = 1'b0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      rd_cs   = $urandom_range(99) < 60;
      rd_addr = random_addr();
      wr_cs   = $urandom_range(99) < 60;
      wr_addr = ($urandom_range(7) == 0) ? rd_addr : random_addr();
      wdata   = random_word();
      case ($urandom_range(
          3
      ))
        0: wmask = '1;
        1: wmask = '0;
        default: wmask = random_word();
      endcase
    end
    @(negedge clk_i);
    rd_cs = 1'b0;
    wr_cs = 1'b0;
    @(negedge clk_i);
    if (writes < CYCLES / 10 || checked_reads < CYCLES / 20 || collisions == 0) begin
      errors++;
      $error("kz_ram_2p_scb %0dx%0d: too few accesses (%0d writes, %0d reads, %0d collisions)",
             DEPTH, WIDTH, writes, checked_reads, collisions);
    end
    done_o = 1'b1;
  end

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  // A read of the word written in the same cycle returns the old word. The
  // macro does not promise that, so the macro models leave it unchecked.
  initial begin
    expected_known = 1'b0;
    writes         = 0;
    checked_reads  = 0;
    collisions     = 0;
  end

  always @(posedge clk_i) begin
    if (expected_known && rdata !== expected) begin
      errors++;
      $error("kz_ram_2p_scb %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
    end

    if (rd_cs) begin
      expected       = model_mem[rd_addr];
      expected_known = 1'b1;
      if (!$isunknown(expected)) begin
        checked_reads++;
      end
      if (wr_cs && wr_addr == rd_addr) begin
        collisions++;
`ifdef SYNTHESIS
        expected_known = 1'b0;
`endif
      end
    end

    if (wr_cs) begin
      model_mem[wr_addr] = (model_mem[wr_addr] & ~wmask) | (wdata & wmask);
      writes++;
    end
  end

endmodule
