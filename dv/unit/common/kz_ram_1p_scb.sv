module kz_ram_1p_scb #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 16,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk_i,
    output logic done_o,
    output int unsigned errors_o
);

  int unsigned errors = 0;
  assign errors_o = errors;

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned HOT_ADDRESSES = (DEPTH < 16) ? DEPTH : 16;

  logic                     cs;
  logic                     we;
  logic        [ADDR_W-1:0] addr;
  logic        [ WIDTH-1:0] wdata;
  logic        [ WIDTH-1:0] wmask;
  logic        [ WIDTH-1:0] rdata;

  logic        [ WIDTH-1:0] model_mem      [DEPTH];
  logic        [ WIDTH-1:0] expected;
  logic                     expected_known;
  int unsigned              reads;
  int unsigned              writes;
  int unsigned              checked_reads;

  kz_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk_i),
      .cs_i   (cs),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .wmask_i(wmask),
      .rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  // Idle cycles carry random write enable, address and data, which the RAM
  // must ignore. Most accesses go to a few addresses so that reads hit
  // written words.
  initial begin
    cs     = 1'b0;
    we     = 1'b0;
    addr   = '0;
    wdata  = '0;
    wmask  = '0;
    done_o = 1'b0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      cs = $urandom_range(99) < 70;
      we = 1'($urandom_range(1));
      addr = ($urandom_range(3) != 0) ? ADDR_W'($urandom_range(HOT_ADDRESSES - 1)) :
          ADDR_W'($urandom_range(DEPTH - 1));
      wdata = random_word();
      case ($urandom_range(
          3
      ))
        0: wmask = '1;
        1: wmask = '0;
        default: wmask = random_word();
      endcase
    end
    @(negedge clk_i);
    cs = 1'b0;
    @(negedge clk_i);
    if (writes < CYCLES / 10 || checked_reads < CYCLES / 20) begin
      errors++;
      $error("kz_ram_1p_scb %0dx%0d: too few accesses (%0d writes, %0d reads of known words)",
             DEPTH, WIDTH, writes, checked_reads);
    end
    done_o = 1'b1;
  end

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  // The read data of the last read must hold through idle cycles. After a
  // write it is unknown in the simulation model, and left unchecked with the
  // macro models, which keep the last read.
  initial begin
    expected_known = 1'b0;
    reads          = 0;
    writes         = 0;
    checked_reads  = 0;
  end

  always @(posedge clk_i) begin
    if (expected_known && rdata !== expected) begin
      errors++;
      $error("kz_ram_1p_scb %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
    end

    if (cs && we) begin
      model_mem[addr] = (model_mem[addr] & ~wmask) | (wdata & wmask);
`ifdef SYNTHESIS
      expected_known = 1'b0;
`else
      expected       = 'x;
      expected_known = 1'b1;
`endif
      writes++;
    end else if (cs) begin
      expected       = model_mem[addr];
      expected_known = 1'b1;
      reads++;
      if (!$isunknown(expected)) begin
        checked_reads++;
      end
    end
  end

endmodule
