// Output queue of the CAM, taking up to three tokens or one passing beat per cycle.
module kz_cam_out
  import kz_pkg::*;
  import kz_cam_pkg::*;
#(
    parameter int unsigned DEPTH   = 12,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        valid_i,
    input  kz_cam_stage_t               entry_i,
    input  logic          [ DIST_W-1:0] dist_m1_i,
    output kz_cam_beat_t                beat_o,
    output logic                        beat_valid_o,
    input  logic                        beat_ready_i,
    output logic          [COUNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned SOURCES = TOKENS_MAX + 1;  // match, then literals

  // ==========================================================================
  // TOKEN BEATS
  // ==========================================================================
  kz_cam_beat_t [SOURCES-1:0] source_beat;
  logic         [SOURCES-1:0] source_valid;

  always_comb begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      source_beat[source]        = '0;
      source_beat[source].kind   = BEAT_DATA;
      source_beat[source].stream = entry_i.beat.stream;
    end

    source_valid[0]          = entry_i.tokens.match;
    source_beat[0].is_match  = 1'b1;
    source_beat[0].dist_m1   = dist_m1_i;
    source_beat[0].len_m3    = entry_i.tokens.len_m3;
    source_beat[0].rec_first = entry_i.tokens.match_first;
    source_beat[0].rec_last  = entry_i.tokens.match_last;

    // literals of the bytes at q - 2, q - 1 and q
    for (int unsigned source = 1; source < SOURCES; source++) begin
      source_valid[source]          = entry_i.tokens.lit[SOURCES-1-source];
      source_beat[source].data      = entry_i.tokens.lit_byte[SOURCES-1-source];
      source_beat[source].rec_first = entry_i.tokens.lit_first[SOURCES-1-source];
    end
    source_beat[SOURCES-1].rec_last = entry_i.tokens.lit_last;

    if (entry_i.passes) begin
      source_valid = '0;
      source_valid[0] = 1'b1;
      source_beat[0] = entry_i.beat;
    end

    if (!valid_i) begin
      source_valid = '0;
    end
  end

  // Present sources are packed into consecutive slots in their order.
  kz_cam_beat_t [TOKENS_MAX-1:0] slot_beat;
  logic         [           2:0] slot_count;

  always_comb begin
    slot_beat  = '0;
    slot_count = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (source_valid[source] && (slot_count < 3'(TOKENS_MAX))) begin
        slot_beat[slot_count[1:0]] = source_beat[source];
        slot_count                 = slot_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // QUEUE
  // ==========================================================================
  kz_cam_beat_t               mem_q    [DEPTH];
  logic         [  PTR_W-1:0] wr_ptr_q;
  logic         [  PTR_W-1:0] rd_ptr_q;
  logic         [COUNT_W-1:0] count_q;
  logic                       pop;

  function automatic logic [PTR_W-1:0] ptr_add(input logic [PTR_W-1:0] ptr, input logic [2:0] step);
    logic [PTR_W:0] sum;
    sum = {1'b0, ptr} + (PTR_W + 1)'(step);
    return (sum >= (PTR_W + 1)'(DEPTH)) ? PTR_W'(sum - (PTR_W + 1)'(DEPTH)) : PTR_W'(sum);
  endfunction

  assign pop          = beat_valid_o && beat_ready_i;
  assign beat_valid_o = count_q != '0;
  assign beat_o       = mem_q[rd_ptr_q];
  assign count_o      = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= ptr_add(wr_ptr_q, slot_count);
      rd_ptr_q <= ptr_add(rd_ptr_q, {2'b00, pop});
      count_q  <= count_q + COUNT_W'(slot_count) - COUNT_W'(pop);
    end
  end

  // Entry e takes slot (e - write pointer) modulo the depth.
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    logic [PTR_W:0] distance;
    logic [PTR_W:0] offset;
    logic           write;

    assign distance = (PTR_W + 1)'(entry + DEPTH) - {1'b0, wr_ptr_q};
    assign offset   = (distance >= (PTR_W + 1)'(DEPTH)) ? distance - (PTR_W + 1)'(DEPTH) : distance;
    assign write    = offset < (PTR_W + 1)'(slot_count);

    always_ff @(posedge clk_i) begin
      if (write) begin
        mem_q[entry] <= slot_beat[offset[1:0]];
      end
    end
  end

endmodule
