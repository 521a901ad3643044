// The CAM's state against the input history. Every line is proved, and the
// induction step may assume them all.

// ==========================================================================
// PIPELINE BEATS
// ==========================================================================
kz_cam_beat_t s0_beat;
kz_cam_beat_t s1_beat;
kz_cam_beat_t s2_beat;
kz_cam_ctx_t  ctx;
kz_cam_ctx_t  s1_ctx;
logic         s0_open;
logic         s1_open;
logic         s0_coded;
logic         s1_coded;
logic         s2_coded;
logic [1:0]   lag;  // coded bytes taken but not yet in the window
logic         inv_ok_q = 1'b0;

assign s0_beat  = u_dut.s0_beat_q;
assign s1_beat  = u_dut.s1_beat_q;
assign s2_beat  = u_dut.s2_beat_q;
assign ctx      = u_dut.ctx_q[0];
assign s1_ctx   = u_dut.s1_ctx;
assign s0_open  = u_dut.s0_valid_q && s0_beat.kind == BEAT_OPEN;
assign s1_open  = u_dut.s1_valid_q && s1_beat.kind == BEAT_OPEN;
assign s1_coded = u_dut.s1_lz;
assign s0_coded = u_dut.s0_valid_q && s0_beat.kind == BEAT_DATA
    && coded(s1_open ? s1_beat.mode : ctx_mode_q);
assign s2_coded = u_dut.s2_lz_q;
assign lag      = 2'(s0_coded) + 2'(s1_coded) + 2'(s2_coded);

// Saturating count of the coded bytes taken, for the history entries that
// hold a real byte.
logic [6:0] in_seen_q;

always_ff @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    in_seen_q <= '0;
  end else if (in_byte && in_seen_q != 7'(HISTORY)) begin
    in_seen_q <= in_seen_q + 1'b1;
  end
end

inv_kinds_a :
assert property (@(posedge clk_i) !rst_ni
    || ((!u_dut.s0_valid_q || s0_beat.kind != 2'd3) && (!u_dut.s1_valid_q || s1_beat.kind != 2'd3)
        && (!u_dut.s2_valid_q || s2_beat.kind != 2'd3)));
inv_streams_a :
assert property (@(posedge clk_i) !rst_ni
    || (s0_beat.stream == '0 && s1_beat.stream == '0 && s2_beat.stream == '0));
inv_open_window_a :
assert property (@(posedge clk_i) !rst_ni
    || ((!s0_open || s0_beat.window != 2'd3) && (!s1_open || s1_beat.window != 2'd3)
        && ctx_window_q != 2'd3));
inv_in_mode_a :
assert property (@(posedge clk_i) !rst_ni
    || in_mode_q == (s0_open ? s0_beat.mode : (s1_open ? s1_beat.mode : ctx_mode_q)));
inv_in_count_a :
assert property (@(posedge clk_i) !rst_ni
    || in_count_q == ctx_count_q + count_t'(s1_coded) + count_t'(s0_coded));
inv_in_seen_a :
assert property (@(posedge clk_i) !rst_ni
    || (in_seen_q >= 7'(lag) && in_seen_q <= 7'(HISTORY)
        && (in_seen_q == 7'(HISTORY) || count_t'(in_seen_q) == in_count_q)));

// A frame boundary follows only a closed record, at every stage.
logic s0_bound;
logic s1_bound;
logic s1_plain;  // a byte of a frame that is not coded
logic closed_x;  // record closed after the bytes past the context stage
logic closed_1;  // closed after the beat in the context stage
logic closed_0;  // closed after the beat in the input stage

assign s0_bound = u_dut.s0_valid_q && s0_beat.kind != BEAT_DATA;
assign s1_bound = u_dut.s1_valid_q && s1_beat.kind != BEAT_DATA;
assign s1_plain = u_dut.s1_valid_q && s1_beat.kind == BEAT_DATA && !s1_coded;
assign closed_x = ctx_position_q == '0 || history_last_q[2'(s0_coded) + 2'(s1_coded)];
assign closed_1 = s1_coded ? history_last_q[s0_coded] : (s1_bound || closed_x);
assign closed_0 = s0_coded ? history_last_q[0] : (s0_bound || closed_1);

inv_bound_1_a :
assert property (@(posedge clk_i) !rst_ni || !s1_bound || closed_x);
inv_bound_0_a :
assert property (@(posedge clk_i) !rst_ni || !s0_bound || closed_1);
inv_in_record_a :
assert property (@(posedge clk_i) !rst_ni || !open_q || !coded(in_mode_q) || in_record_q == !closed_0);
inv_in_closed_a :
assert property (@(posedge clk_i) !rst_ni || open_q || (!in_record_q && closed_0));
inv_in_open_a :
assert property (@(posedge clk_i) !rst_ni || !u_dut.s0_valid_q || open_q == (s0_beat.kind != BEAT_CLOSE));
inv_plain_a :
assert property (@(posedge clk_i) !rst_ni || !s1_plain || !coded(ctx_mode_q) || s1_open);

// ==========================================================================
// CONTEXT
// ==========================================================================
count_t     window_x;
count_t     frame_x;  // frame position at the context stage
count_t     position_w;  // frame position of the next window write
count_t     frame_w;
logic       full_w;

assign window_x   = window_size(ctx_window_q);
assign frame_x    = ctx_count_q - ctx_start_q;
assign position_w = ctx_position_q - count_t'(s2_coded);
assign frame_w    = frame_x - count_t'(s2_coded);
assign full_w     = position_w >= window_x;

inv_ctx_a :
assert property (@(posedge clk_i) !rst_ni
    || (ctx.mode == ctx_mode_q && ctx.window == ctx_window_q
        && ctx.full == (ctx_position_q >= window_x)
        && ctx.ring == 9'(frame_x & (window_x - 1'b1))));
inv_position_a :
assert property (@(posedge clk_i) !rst_ni
    || ((ctx_position_q == count_t'(FRAME_CAP) || ctx_position_q == frame_x)
        && ctx_position_q <= count_t'(FRAME_CAP)
        && (ctx_seen_q != 2'd0 || ctx_position_q == '0)
        && (coded(ctx_mode_q) || ctx_position_q == '0)
        && (ctx_seen_q == 2'd3 || ctx_position_q <= count_t'(ctx_seen_q))));
inv_s2_mode_a :
assert property (@(posedge clk_i) !rst_ni || !u_dut.s2_valid_q || s2_beat.kind != BEAT_DATA
    || s2_coded == coded(ctx_mode_q));
// Before the history fills, every frame started after reset.
inv_early_frame_a :
assert property (@(posedge clk_i) !rst_ni || in_seen_q == 7'(HISTORY)
    || (ctx_start_q <= ctx_count_q && ctx_position_q == frame_add(frame_x, '0)));
inv_s1_ctx_a :
assert property (@(posedge clk_i) !rst_ni || !u_dut.s1_valid_q || s1_ctx == ctx);

// ==========================================================================
// BYTES IN FLIGHT
// ==========================================================================
inv_s0_byte_a :
assert property (@(posedge clk_i) !rst_ni || !s0_coded
    || (s0_beat.data == 8'(history_q[0]) && s0_beat.rec_first == history_first_q[0]
        && s0_beat.rec_last == history_last_q[0]));
inv_s1_byte_a :
assert property (@(posedge clk_i) !rst_ni || !s1_coded
    || (s1_beat.data == 8'(history_q[s0_coded]) && s1_beat.rec_first == history_first_q[s0_coded]
        && s1_beat.rec_last == history_last_q[s0_coded]));
inv_s2_byte_a :
assert property (@(posedge clk_i) !rst_ni || !s2_coded
    || (u_dut.s2_valid_q && s2_beat.kind == BEAT_DATA
        && s2_beat.data == 8'(history_q[lag-1]) && s2_beat.rec_first == history_first_q[lag-1]
        && s2_beat.rec_last == history_last_q[lag-1]
        && u_dut.s2_ring_q == INDEX_W'(frame_w & (window_x - 1'b1))
        && u_dut.s2_window_q == ctx_window_q && ctx_position_q != '0 && ctx_seen_q != '0
        && u_dut.s2_set_q == u_dut.active_q));

// ==========================================================================
// WINDOW SETS
// ==========================================================================
logic active;

assign active = u_dut.active_q;

inv_sets_a :
assert property (@(posedge clk_i) !rst_ni
    || ((u_dut.set_valid_q != 2'b11 || u_dut.set_stream_q[0] != u_dut.set_stream_q[1])
        && (ctx_seen_q == 2'd0 || (u_dut.set_valid_q[active] && u_dut.set_stream_q[active] == '0))));

// Every window byte that this frame has written holds its byte.
for (genvar index = 0; index < WINDOW_MAX; index++) begin : g_ring
  logic       written;
  count_t     back;  // newest written byte is 0
  logic [7:0] window_byte;

  assign written = count_t'(index) < window_x && (full_w || index < position_w);
  assign back = (frame_w - 1'b1 - count_t'(index)) & (window_x - 1'b1);
  assign window_byte = u_dut.g_bank[index/BANK_BYTES].u_bank.set_bytes_q[active][index%BANK_BYTES];

  inv_ring_a :
  assert property (@(posedge clk_i) !rst_ni || ctx_seen_q == 2'd0 || !written
      || window_byte == 8'(history_q[count_t'(lag) + back]));
end

// ==========================================================================
// MATCH STATE
// ==========================================================================
logic [LEN_FULL_W-1:0] length;
logic [WINDOW_MAX-1:0] alive;
logic [WINDOW_MAX-1:0] start_prev;
count_t                run_start;  // frame position of the pending token

assign length     = u_dut.u_match.len_q;
assign alive      = u_dut.u_match.alive_q;
assign start_prev = u_dut.u_match.start_prev_q;
assign run_start  = position_w - count_t'(length);

inv_length_a :
assert property (@(posedge clk_i) !rst_ni
    || (length < LEN_FULL_W'(MATCH_MAX) && count_t'(length) <= position_w
        && token_frame_q <= count_t'(FRAME_CAP)
        && token_count_q == ctx_count_q - count_t'(s2_coded) - count_t'(length)
        && (u_dut.s2_valid_q && s2_beat.kind == BEAT_OPEN
            || (ctx_position_q == count_t'(FRAME_CAP) ? token_frame_q >= run_start
                                                      : token_frame_q == run_start))));

// A pending token of three bytes or more is a match at some distance.
logic [WINDOW_MAX-1:0] window_lanes;

assign window_lanes = WINDOW_MAX'((32'(1) << window_x) - 1);

inv_length_match_a :
assert property (@(posedge clk_i) !rst_ni || length < LEN_FULL_W'(MATCH_MIN)
    || (alive & window_lanes) != '0);

for (genvar step = 0; step < MATCH_MAX - 1; step++) begin : g_run_record
  inv_run_record_a :
  assert property (@(posedge clk_i) !rst_ni || 32'(length) <= step
      || !history_last_q[32'(lag) + step]);
end

// Coded bytes that the match stage has taken, up to two
logic [1:0] seen_w;

assign seen_w = ctx_seen_q - 2'(s2_coded);

inv_recent_a :
assert property (@(posedge clk_i) !rst_ni || seen_w == 2'd0
    || (u_dut.u_match.byte1_q == 8'(history_q[lag]) && u_dut.u_match.first1_q == history_first_q[lag]
        && (length == '0 || u_dut.u_match.start_first_q == history_first_q[32'(lag) + 32'(length) - 1])));
inv_recent2_a :
assert property (@(posedge clk_i) !rst_ni || seen_w < 2'd2
    || (u_dut.u_match.byte2_q == 8'(history_q[lag+1]) && u_dut.u_match.first2_q == history_first_q[lag+1]));

// Bit j of the vectors is the window byte that the newest written byte met,
// at distance d.
for (genvar index = 0; index < WINDOW_MAX; index++) begin : g_vector
  count_t                distance;
  logic [MATCH_MAX-2:0] same;
  logic                 all_same;

  assign distance = ((frame_w - 2'd2 - count_t'(index)) & (window_x - 1'b1)) + 1'b1;

  for (genvar step = 0; step < MATCH_MAX - 1; step++) begin : g_step
    assign same[step] = 32'(length) <= step
        || history_q[32'(lag)+step] == history_q[32'(lag)+step+32'(distance)];
  end

  assign all_same = &same;

  inv_alive_a :
  assert property (@(posedge clk_i) !rst_ni || length == '0 || count_t'(index) >= window_x
      || alive[index] == (distance <= run_start && all_same));
  inv_start_prev_a :
  assert property (@(posedge clk_i) !rst_ni || position_w == '0 || count_t'(index) >= window_x
      || start_prev[index] == ((distance < position_w)
                               && history_q[lag] == history_q[32'(lag)+32'(distance)]));
end

// ==========================================================================
// CAPTURED BYTES
// ==========================================================================
// The output check counts and captures the same bytes.
inv_checker_in_a :
assert property (@(posedge clk_i) !rst_ni
    || (u_choice_chk.in_count_q == in_count_q && u_choice_chk.in_coded_q == coded(in_mode_q)));

for (genvar index = 0; index < SPAN; index++) begin : g_span
  count_t back;

  assign back = in_count_q - 1'b1 - (check_position_q + count_t'(index) - count_t'(WINDOW_MAX));

  inv_span_a :
  assert property (@(posedge clk_i) !rst_ni || back >= count_t'(in_seen_q)
      || (span_symbol_q[index] == history_q[back[5:0]] && span_last_q[index] == history_last_q[back[5:0]]));
end
