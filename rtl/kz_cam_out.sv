// Output queue of the CAM: takes a token bundle or a passing beat, gives out up to two entries a cycle.
module kz_cam_out
  import kz_pkg::*;
  import kz_cam_pkg::*;
#(
    parameter int unsigned DEPTH   = 20,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        valid_i,
    input  kz_cam_stage_t               entry_i,
    input  logic          [ DIST_W-1:0] dist_m1_i,
    output kz_cam_entry_t [  LANES-1:0] head_o,
    output logic          [  LANES-1:0] head_valid_o,
    output logic                        beat_valid_o,
    input  logic                        beat_ready_i,
    output logic          [COUNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned SOURCES = SLOTS + LANES;  // literal at p - 2, matches, other literals
  localparam int unsigned STEP_W = $clog2(SLOTS + 1);

  // ==========================================================================
  // SOURCES IN POSITION ORDER
  // ==========================================================================
  kz_cam_entry_t [SOURCES-1:0] source;
  logic          [SOURCES-1:0] source_valid;

  always_comb begin
    for (int unsigned index = 0; index < SOURCES; index++) begin
      source[index]        = '0;
      source[index].kind   = BEAT_DATA;
      source[index].stream = entry_i.beat.stream;
      source[index].token  = !entry_i.passes;
    end

    source_valid[0]          = entry_i.tokens.lit[0];
    source[0].lane.data      = entry_i.tokens.lit_byte[0];
    source[0].lane.rec_first = entry_i.tokens.lit_first[0];
    source[0].lane.rec_last  = entry_i.tokens.lit_last[0];

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      source_valid[lane+1]          = entry_i.tokens.match[lane];
      source[lane+1].lane.is_match  = 1'b1;
      source[lane+1].lane.dist_m1   = dist_m1_i;
      source[lane+1].lane.len_m3    = entry_i.tokens.len_m3[lane];
      source[lane+1].lane.rec_first = entry_i.tokens.match_first[lane];
      source[lane+1].lane.rec_last  = entry_i.tokens.match_last[lane];
    end

    for (int unsigned slot = 1; slot < SLOTS; slot++) begin
      source_valid[slot+LANES]          = entry_i.tokens.lit[slot];
      source[slot+LANES].lane.data      = entry_i.tokens.lit_byte[slot];
      source[slot+LANES].lane.rec_first = entry_i.tokens.lit_first[slot];
      source[slot+LANES].lane.rec_last  = entry_i.tokens.lit_last[slot];
    end

    // A passing DATA beat leaves as one entry per byte, OPEN and CLOSE as one.
    if (entry_i.passes) begin
      source_valid = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        source[lane].kind   = entry_i.beat.kind;
        source[lane].lane   = entry_i.beat.lane[lane];
        source[lane].joined = lane == 1;
      end
      source_valid[0] = 1'b1;
      source_valid[1] = (entry_i.beat.kind == BEAT_DATA) && entry_i.beat.lane_valid[1];
    end

    if (!valid_i) begin
      source_valid = '0;
    end
  end

  // Present sources are packed into consecutive slots in their order.
  kz_cam_entry_t [ SLOTS-1:0] slot_entry;
  logic          [STEP_W-1:0] slot_count;

  always_comb begin
    slot_entry = '0;
    slot_count = '0;
    for (int unsigned index = 0; index < SOURCES; index++) begin
      if (source_valid[index] && (slot_count < STEP_W'(SLOTS))) begin
        slot_entry[slot_count[1:0]] = source[index];
        slot_count                  = slot_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // QUEUE
  // ==========================================================================
  kz_cam_entry_t               mem_q                                         [DEPTH];
  logic          [  PTR_W-1:0] wr_ptr_q;
  logic          [  PTR_W-1:0] rd_ptr_q;
  logic          [  PTR_W-1:0] rd_next;
  logic          [COUNT_W-1:0] count_q;
  logic          [ STEP_W-1:0] pop_count;
  logic                        pair;
  logic                        pair_ready;
  logic                        held_q;  // the beat was offered and not taken
  logic                        held_pair_q;

  function automatic logic [PTR_W-1:0] ptr_add(input logic [PTR_W-1:0] ptr,
                                               input logic [STEP_W-1:0] step);
    logic [PTR_W:0] sum;
    sum = {1'b0, ptr} + (PTR_W + 1)'(step);
    return (sum >= (PTR_W + 1)'(DEPTH)) ? PTR_W'(sum - (PTR_W + 1)'(DEPTH)) : PTR_W'(sum);
  endfunction

  // Two entries leave together only as two tokens of one frame or as the
  // two bytes of one passing beat. A beat that waits keeps its lanes, even
  // when a second entry arrives.
  assign rd_next = ptr_add(rd_ptr_q, STEP_W'(1));
  assign head_o[0] = mem_q[rd_ptr_q];
  assign head_o[1] = mem_q[rd_next];
  assign pair_ready      = (count_q >= COUNT_W'(2)) && (head_o[0].kind == BEAT_DATA)
                        && (head_o[1].kind == BEAT_DATA) && (head_o[0].stream == head_o[1].stream)
                        && ((head_o[0].token && head_o[1].token) || head_o[1].joined);
  assign pair = held_q ? held_pair_q : pair_ready;
  assign head_valid_o[0] = count_q != '0;
  assign head_valid_o[1] = pair;
  assign beat_valid_o = head_valid_o[0];
  assign pop_count = (beat_valid_o && beat_ready_i) ? (pair ? STEP_W'(2) : STEP_W'(1)) : '0;
  assign count_o = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      count_q     <= '0;
      held_q      <= 1'b0;
      held_pair_q <= 1'b0;
    end else begin
      wr_ptr_q    <= ptr_add(wr_ptr_q, slot_count);
      rd_ptr_q    <= ptr_add(rd_ptr_q, pop_count);
      count_q     <= count_q + COUNT_W'(slot_count) - COUNT_W'(pop_count);
      held_q      <= beat_valid_o && !beat_ready_i;
      held_pair_q <= pair;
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
        mem_q[entry] <= slot_entry[offset[1:0]];
      end
    end
  end

endmodule
