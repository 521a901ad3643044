// Proof harness of the CAM at the 16-byte window, one stream and a 2-bit byte alphabet.
module kz_cam_formal
  import kz_pkg::*;
  import kz_cam_pkg::*;
#(
    parameter int unsigned SYMBOL_W = 2  // byte values 0 to 3
) (
    input logic                clk_i,
    input logic                rst_ni,
    input kz_announce_t        announce_i,
    input logic                beat_valid_i,
    input kz_beat_kind_e       beat_kind_i,
    input kz_mode_e            beat_mode_i,
    input kz_window_e          beat_window_i,
    input logic [SYMBOL_W-1:0] beat_symbol_i,
    input logic                beat_first_i,
    input logic                beat_last_i,
    input logic                beat_ready_i
);

  localparam int unsigned BANK_BYTES = 4;
  localparam int unsigned WINDOW_MAX = BANKS * BANK_BYTES;
  localparam int unsigned INDEX_W = $clog2(WINDOW_MAX);
  localparam int unsigned SPAN = WINDOW_MAX + MATCH_MAX;
  localparam int unsigned COUNT_W = 10;  // running coded byte count, wraps
  localparam int unsigned HISTORY = 64;  // coded bytes kept behind the input
  localparam int unsigned FRAME_CAP = 64;  // frame positions are held here, past any distance

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SYMBOL_W-1:0] symbol_t;

  function automatic logic coded(input kz_mode_e mode);
    return mode == MODE_LZSS || mode == MODE_TS_LZSS;
  endfunction

  function automatic count_t window_size(input kz_window_e window);
    return count_t'(BANK_BYTES) << window;
  endfunction

  function automatic count_t frame_add(input count_t position, input count_t bytes);
    return (position + bytes >= count_t'(FRAME_CAP)) ? count_t'(FRAME_CAP) : position + bytes;
  endfunction

  kz_beat_t beat_i;

  always_comb begin
    beat_i      = '0;
    beat_i.kind = beat_kind_i;
    if (beat_kind_i == BEAT_DATA) begin
      beat_i.data      = 8'(beat_symbol_i);
      beat_i.rec_first = beat_first_i;
      beat_i.rec_last  = beat_last_i;
    end else begin
      beat_i.info.mode   = beat_mode_i;
      beat_i.info.window = beat_window_i;
    end
  end

  logic     beat_ready_o;
  kz_beat_t beat_o;
  logic     beat_valid_o;
  logic     power_idle_o;

  kz_cam #(
      .BANK_BYTES  (BANK_BYTES),
      .STREAM_COUNT(1)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .announce_i  (announce_i),
      .beat_i      (beat_i),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(beat_ready_o),
      .beat_o      (beat_o),
      .beat_valid_o(beat_valid_o),
      .beat_ready_i(beat_ready_i),
      .power_idle_o(power_idle_o)
  );

  int unsigned failures;

  kz_cam_choice_chk #(
      .BANK_BYTES(BANK_BYTES),
      .SYMBOL_W  (SYMBOL_W),
      .POSITION_W(COUNT_W),
      .SYMBOLIC  (1'b1)
  ) u_choice_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_i      (beat_i),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(beat_ready_o),
      .beat_o      (beat_o),
      .beat_valid_o(beat_valid_o),
      .beat_ready_i(beat_ready_i),
      .failures_o  (failures)
  );

  // ==========================================================================
  // RESET AND INPUT PROTOCOL
  // ==========================================================================
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  reset_a :
  assume property (@(posedge clk_i) started_q == rst_ni);

  logic     in_fire;
  logic     held_q = 1'b0;
  kz_beat_t held_beat_q;
  logic     open_q = 1'b0;
  logic     in_record_q = 1'b0;
  logic     offer_ok;

  assign in_fire = beat_valid_i && beat_ready_o;

  always_ff @(posedge clk_i) begin
    held_q      <= rst_ni && beat_valid_i && !beat_ready_o;
    held_beat_q <= beat_i;
    if (!rst_ni) begin
      open_q      <= 1'b0;
      in_record_q <= 1'b0;
    end else if (in_fire) begin
      unique case (beat_i.kind)
        BEAT_OPEN: open_q <= 1'b1;
        BEAT_CLOSE: open_q <= 1'b0;
        default: in_record_q <= !beat_i.rec_last;
      endcase
    end
  end

  always_comb begin
    unique case (beat_i.kind)
      BEAT_OPEN: offer_ok = !open_q && beat_i.info.window != 2'd3;
      BEAT_CLOSE: offer_ok = open_q && !in_record_q;
      BEAT_DATA: offer_ok = open_q && beat_i.rec_first == !in_record_q;
      default: offer_ok = 1'b0;
    endcase
  end

  no_offer_in_reset_a :
  assume property (@(posedge clk_i) rst_ni || !beat_valid_i);
  offer_legal_a :
  assume property (@(posedge clk_i) !beat_valid_i || offer_ok);
  offer_held_a :
  assume property (@(posedge clk_i) !held_q || (beat_valid_i && beat_i == held_beat_q));

  logic     out_held_q = 1'b0;
  kz_beat_t out_beat_q;

  always_ff @(posedge clk_i) begin
    out_held_q <= rst_ni && beat_valid_o && !beat_ready_i;
    out_beat_q <= beat_o;
  end

  out_held_a :
  assert property (@(posedge clk_i) !rst_ni || !out_held_q || (beat_valid_o && beat_o == out_beat_q));

  // ==========================================================================
  // INPUT HISTORY
  // ==========================================================================
  // Coded bytes as they are taken, newest first, with their record marks.
  kz_mode_e                     in_mode_q;
  count_t                       in_count_q;
  logic                         in_byte;
  logic     [HISTORY-1:0][SYMBOL_W-1:0] history_q;
  logic     [HISTORY-1:0]       history_first_q;
  logic     [HISTORY-1:0]       history_last_q;

  assign in_byte = in_fire && beat_i.kind == BEAT_DATA && coded(in_mode_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_mode_q  <= MODE_RAW;
      in_count_q <= '0;
    end else if (in_fire) begin
      if (beat_i.kind == BEAT_OPEN) begin
        in_mode_q <= beat_i.info.mode;
      end else if (in_byte) begin
        in_count_q <= in_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_byte) begin
      history_q       <= {history_q[HISTORY-2:0], beat_i.data[SYMBOL_W-1:0]};
      history_first_q <= {history_first_q[HISTORY-2:0], beat_i.rec_first};
      history_last_q  <= {history_last_q[HISTORY-2:0], beat_i.rec_last};
    end
  end

  // ==========================================================================
  // FRAME AT THE CONTEXT STAGE
  // ==========================================================================
  // Coded bytes and frame facts as they leave the context stage, where the
  // stream context is updated.
  logic       s1_open_go;
  logic       s1_byte_go;
  count_t     ctx_count_q;     // coded bytes past the context stage
  count_t     ctx_start_q;     // count at the frame's OPEN
  count_t     ctx_position_q;  // frame position, held at the cap
  kz_mode_e   ctx_mode_q;
  kz_window_e ctx_window_q;
  logic [1:0] ctx_seen_q;      // coded bytes seen, up to three

  assign s1_open_go = u_dut.s1_go && u_dut.s1_beat_q.kind == BEAT_OPEN;
  assign s1_byte_go = u_dut.s1_go && u_dut.s1_lz;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_count_q    <= '0;
      ctx_start_q    <= '0;
      ctx_position_q <= '0;
      ctx_mode_q     <= MODE_RAW;
      ctx_window_q   <= WINDOW_128;
      ctx_seen_q     <= '0;
    end else if (s1_open_go) begin
      ctx_start_q    <= ctx_count_q;
      ctx_position_q <= '0;
      ctx_mode_q     <= u_dut.s1_beat_q.mode;
      ctx_window_q   <= u_dut.s1_beat_q.window;
    end else if (s1_byte_go) begin
      ctx_count_q <= ctx_count_q + 1'b1;
      ctx_position_q <= frame_add(ctx_position_q, count_t'(1));
      if (ctx_seen_q != 2'd3) begin
        ctx_seen_q <= ctx_seen_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // TOKEN POSITIONS
  // ==========================================================================
  // Position of the next token of the match stage, and of the tokens in the
  // two stages behind it, with the frame they belong to.
  kz_cam_tokens_t s2_tokens;
  count_t         s2_token_bytes;
  count_t         token_count_q;
  count_t         token_frame_q;  // frame position of the next token
  count_t         d1_count_q;
  count_t         d2_count_q;
  count_t         d1_frame_q;
  count_t         d2_frame_q;
  kz_window_e     d1_window_q;
  kz_window_e     d2_window_q;

  assign s2_tokens = u_dut.s2_tokens;
  assign s2_token_bytes = (s2_tokens.match ? count_t'(s2_tokens.len_m3) + count_t'(MATCH_MIN) : '0)
      + count_t'(s2_tokens.lit[0]) + count_t'(s2_tokens.lit[1]) + count_t'(s2_tokens.lit[2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_count_q <= '0;
      token_frame_q <= '0;
      d1_count_q    <= '0;
      d2_count_q    <= '0;
      d1_frame_q    <= '0;
      d2_frame_q    <= '0;
      d1_window_q   <= WINDOW_128;
      d2_window_q   <= WINDOW_128;
    end else begin
      if (u_dut.s2_lz_q) begin
        token_count_q <= token_count_q + s2_token_bytes;
        token_frame_q <= frame_add(token_frame_q, s2_token_bytes);
      end else if (u_dut.s2_valid_q && u_dut.s2_beat_q.kind == BEAT_OPEN) begin
        token_frame_q <= '0;
      end
      if (u_dut.s2_valid_q) begin
        d1_count_q  <= token_count_q;
        d1_frame_q  <= token_frame_q;
        d1_window_q <= u_dut.s2_window_q;
      end
      if (u_dut.d1_valid_q) begin
        d2_count_q  <= d1_count_q;
        d2_frame_q  <= d1_frame_q;
        d2_window_q <= d1_window_q;
      end
    end
  end

  // ==========================================================================
  // CHECKED TOKEN
  // ==========================================================================
  // The entry into the output queue takes an optional match and up to three
  // literals, in that order. The one that starts at the free check position
  // is compared with a brute-force search of its window.
  count_t check_position_q;

  assign check_position_q = u_choice_chk.g_symbolic.check_position_q;

  kz_cam_stage_t d2_entry;
  logic          entry_valid;
  logic [3:0]    slot_valid;
  count_t [3:0]  slot_position;
  logic [3:0]    slot_hit;
  logic          token_is_match;
  logic [7:0]    token_data;
  logic [DIST_W-1:0] token_dist_m1;
  logic [LEN_W-1:0]  token_len_m3;
  logic          token_checked;

  assign d2_entry    = u_dut.d2_q;
  assign entry_valid = u_dut.d2_valid_q && !d2_entry.passes;

  always_comb begin
    slot_valid[0] = d2_entry.tokens.match;
    slot_position[0] = d2_count_q;
    for (int unsigned slot = 1; slot < 4; slot++) begin
      slot_valid[slot] = d2_entry.tokens.lit[3-slot];
    end
    slot_position[1] = d2_count_q
        + (slot_valid[0] ? count_t'(d2_entry.tokens.len_m3) + count_t'(MATCH_MIN) : '0);
    slot_position[2] = slot_position[1] + count_t'(slot_valid[1]);
    slot_position[3] = slot_position[2] + count_t'(slot_valid[2]);
    for (int unsigned slot = 0; slot < 4; slot++) begin
      slot_hit[slot] = entry_valid && slot_valid[slot] && slot_position[slot] == check_position_q;
    end
  end

  always_comb begin
    token_is_match = 1'b0;
    token_data     = '0;
    token_dist_m1  = '0;
    token_len_m3   = '0;
    if (slot_hit[0]) begin
      token_is_match = 1'b1;
      token_dist_m1  = u_dut.dist_m1;
      token_len_m3   = d2_entry.tokens.len_m3;
    end else begin
      for (int unsigned slot = 1; slot < 4; slot++) begin
        if (slot_hit[slot]) token_data = d2_entry.tokens.lit_byte[3-slot];
      end
    end
  end

  assign token_checked = |slot_hit;

  // Bytes from a full window behind the check position to a longest match
  // ahead of it, as the output check captured them.
  logic [SPAN-1:0][SYMBOL_W-1:0] span_symbol_q;
  logic [SPAN-1:0]               span_last_q;
  count_t                        ahead;
  logic                          token_ok;

  assign span_symbol_q = u_choice_chk.g_symbolic.symbol_q;
  assign span_last_q   = u_choice_chk.g_symbolic.last_q;
  assign ahead         = in_count_q - check_position_q;

  kz_cam_brute #(
      .BANK_BYTES(BANK_BYTES),
      .SYMBOL_W  (SYMBOL_W),
      .COUNT_W   (COUNT_W)
  ) u_entry_brute (
      .span_symbol_i(span_symbol_q),
      .span_last_i  (span_last_q),
      .ahead_i      (ahead),
      .window_i     (d2_window_q),
      .frame_bytes_i(frame_add(d2_frame_q, check_position_q - d2_count_q)),
      .is_match_i   (token_is_match),
      .dist_m1_i    (token_dist_m1),
      .len_m3_i     (token_len_m3),
      .data_i       (token_data),
      .ok_o         (token_ok)
  );

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // The choice is checked at the output by the checker above and here where
  // tokens enter the output queue, which the induction needs as a step.
  entry_choice_a :
  assert property (@(posedge clk_i) !rst_ni || !token_checked || token_ok);

  // ==========================================================================
  // INVARIANTS
  // ==========================================================================
  `include "kz_cam_entry_inv.svh"
  `include "kz_cam_queue_inv.svh"

endmodule
