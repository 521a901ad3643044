// The output queue and the frame facts queue against the token positions
// and frames of the stages before them.

// ==========================================================================
// FRAME PAST THE MATCH STAGE
// ==========================================================================
// Coding and window of the frame of the beats that have left the match
// stage. A CLOSE changes neither, since only an OPEN follows it.
logic       past_coded_q;
kz_window_e past_window_q;
logic       s2_open;

assign s2_open = u_dut.s2_valid_q && s2_beat.kind == BEAT_OPEN;

always_ff @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    past_coded_q  <= 1'b0;
    past_window_q <= WINDOW_128;
  end else if (s2_open) begin
    past_coded_q  <= coded(s2_beat.mode);
    past_window_q <= s2_beat.window;
  end
end

queue_past_a :
assert property (@(posedge clk_i) !rst_ni || s2_open
    || (past_coded_q == coded(ctx_mode_q) && past_window_q == ctx_window_q));

// ==========================================================================
// QUEUE SLOTS
// ==========================================================================
// Every slot of the output queue carries the token position it starts at,
// whether it is a token, and the window and frame position of a token, as
// they were when it was written.
localparam int unsigned OUT_DEPTH = 12;

typedef logic [4:0] slot_t;  // wide enough for sums of slots

function automatic count_t beat_bytes(input logic token, input kz_cam_beat_t beat);
  if (!token) return '0;
  return beat.is_match ? count_t'(beat.len_m3) + count_t'(MATCH_MIN) : count_t'(1);
endfunction

function automatic count_t entry_bytes(input kz_cam_stage_t entry);
  if (entry.passes) return '0;
  return (entry.tokens.match ? count_t'(entry.tokens.len_m3) + count_t'(MATCH_MIN) : '0)
      + count_t'(entry.tokens.lit[0]) + count_t'(entry.tokens.lit[1]) + count_t'(entry.tokens.lit[2]);
endfunction

kz_cam_beat_t [OUT_DEPTH-1:0] slot_beat;
logic         [OUT_DEPTH-1:0] slot_token_q;
logic         [OUT_DEPTH-1:0] slot_coded_q;  // frame is coded
count_t       [OUT_DEPTH-1:0] slot_at_q;
kz_window_e   [OUT_DEPTH-1:0] slot_window_q;
count_t       [OUT_DEPTH-1:0] slot_frame_q;
count_t       [2:0]           write_at;
slot_t                        read_slot;
slot_t                        queue_count;
kz_cam_stage_t                d1_entry;
logic                         tail_coded;   // frame and position after the queue
kz_window_e                   tail_window;
count_t                       tail_frame;
count_t                       tail_at;

assign read_slot   = slot_t'(u_dut.u_out.rd_ptr_q);
assign queue_count = slot_t'(u_dut.u_out.count_q);
assign d1_entry    = u_dut.d1_q;

always_comb begin
  write_at[0] = d2_count_q;
  for (int unsigned slot = 1; slot < 3; slot++) begin
    write_at[slot] = write_at[slot-1]
        + beat_bytes(!d2_entry.passes, u_dut.u_out.slot_beat[slot-1]);
  end
end

for (genvar entry = 0; entry < OUT_DEPTH; entry++) begin : g_slot
  assign slot_beat[entry] = u_dut.u_out.mem_q[entry];

  always_ff @(posedge clk_i) begin
    if (u_dut.u_out.g_entry[entry].write) begin
      slot_token_q[entry] <= !d2_entry.passes;
      slot_at_q[entry]    <= write_at[u_dut.u_out.g_entry[entry].offset[1:0]];
      if (d2_entry.passes) begin
        slot_coded_q[entry]  <= tail_coded;
        slot_window_q[entry] <= tail_window;
        slot_frame_q[entry]  <= tail_frame;
      end else begin
        slot_coded_q[entry]  <= 1'b1;
        slot_window_q[entry] <= d2_window_q;
        slot_frame_q[entry]  <= frame_add(d2_frame_q,
                                          write_at[u_dut.u_out.g_entry[entry].offset[1:0]] - d2_count_q);
      end
    end
  end
end

// Frame after a slot: an OPEN starts its own, a token moves on in it.
logic       [OUT_DEPTH-1:0] after_coded;
kz_window_e [OUT_DEPTH-1:0] after_window;
count_t     [OUT_DEPTH-1:0] after_frame;
count_t     [OUT_DEPTH-1:0] after_at;
slot_t      [OUT_DEPTH-1:0] rank;  // place in the queue, 0 at the head
logic       [OUT_DEPTH-1:0] live;
logic       [OUT_DEPTH-1:0] bound;
slot_t      [OUT_DEPTH-1:0] bounds_before;

for (genvar entry = 0; entry < OUT_DEPTH; entry++) begin : g_after
  assign rank[entry] = (slot_t'(entry) >= read_slot) ? slot_t'(entry) - read_slot
                                                     : slot_t'(entry + OUT_DEPTH) - read_slot;
  assign live[entry] = rank[entry] < queue_count;
  assign bound[entry] = slot_beat[entry].kind != BEAT_DATA;
  assign after_coded[entry] = (slot_beat[entry].kind == BEAT_OPEN) ? coded(slot_beat[entry].mode)
                                                                   : slot_coded_q[entry];
  assign after_window[entry] = (slot_beat[entry].kind == BEAT_OPEN) ? slot_beat[entry].window
                                                                    : slot_window_q[entry];
  assign after_frame[entry] = (slot_beat[entry].kind == BEAT_OPEN) ? '0
      : frame_add(slot_frame_q[entry], beat_bytes(slot_token_q[entry], slot_beat[entry]));
  assign after_at[entry] = slot_at_q[entry] + beat_bytes(slot_token_q[entry], slot_beat[entry]);

  always_comb begin
    bounds_before[entry] = '0;
    for (int unsigned other = 0; other < OUT_DEPTH; other++) begin
      if (live[other] && rank[other] < rank[entry] && bound[other]) begin
        bounds_before[entry] = bounds_before[entry] + 1'b1;
      end
    end
  end
end

// Frame and position after the queue, or after the output when it is empty

always_comb begin
  tail_coded  = u_choice_chk.out_coded_q;
  tail_window = u_choice_chk.out_window_q;
  tail_frame  = frame_add(u_choice_chk.out_frame_q, '0);
  tail_at     = u_choice_chk.out_position_q;
  for (int unsigned entry = 0; entry < OUT_DEPTH; entry++) begin
    if (live[entry] && rank[entry] == queue_count - 1'b1) begin
      tail_coded  = after_coded[entry];
      tail_window = after_window[entry];
      tail_frame  = after_frame[entry];
      tail_at     = after_at[entry];
    end
  end
end

queue_count_a :
assert property (@(posedge clk_i) !rst_ni
    || (queue_count <= slot_t'(OUT_DEPTH)
        && slot_t'(u_dut.u_out.wr_ptr_q) == ((read_slot + queue_count >= slot_t'(OUT_DEPTH))
                                            ? read_slot + queue_count - slot_t'(OUT_DEPTH)
                                            : read_slot + queue_count)
        && read_slot < slot_t'(OUT_DEPTH)));

for (genvar entry = 0; entry < OUT_DEPTH; entry++) begin : g_chain
  localparam int unsigned NEXT = (entry + 1) % OUT_DEPTH;

  logic follows;
  logic head;

  assign follows = live[entry] && rank[entry] + 1'b1 < queue_count;
  assign head    = live[entry] && rank[entry] == '0;

  queue_slot_kind_a :
  assert property (@(posedge clk_i) !rst_ni || !live[entry]
      || (slot_beat[entry].kind != 2'd3 && slot_beat[entry].stream == '0
          && slot_frame_q[entry] <= count_t'(FRAME_CAP)
          && (slot_beat[entry].kind == BEAT_DATA ? slot_token_q[entry] == slot_coded_q[entry]
                                                 : !slot_token_q[entry])));
  queue_slot_head_a :
  assert property (@(posedge clk_i) !rst_ni || !head
      || (slot_at_q[entry] == u_choice_chk.out_position_q
          && (slot_beat[entry].kind == BEAT_OPEN
              || (slot_coded_q[entry] == u_choice_chk.out_coded_q
                  && slot_window_q[entry] == u_choice_chk.out_window_q
                  && slot_frame_q[entry] == frame_add(u_choice_chk.out_frame_q, '0)))));
  queue_slot_next_a :
  assert property (@(posedge clk_i) !rst_ni || !follows
      || (slot_at_q[NEXT] == after_at[entry]
          && (slot_beat[NEXT].kind == BEAT_OPEN
              || (slot_coded_q[NEXT] == after_coded[entry]
                  && slot_window_q[NEXT] == after_window[entry]
                  && slot_frame_q[NEXT] == after_frame[entry]))));

  // An OPEN meets its own frame facts at the head of their queue.
  logic [1:0]     info_slot;
  kz_frame_info_t info;

  assign info_slot = 2'(u_dut.u_info.rd_ptr_q) + 2'(bounds_before[entry]);
  assign info      = u_dut.u_info.mem_q[info_slot];

  queue_slot_info_a :
  assert property (@(posedge clk_i) !rst_ni || !live[entry] || slot_beat[entry].kind != BEAT_OPEN
      || (info.mode == slot_beat[entry].mode && info.window == slot_beat[entry].window));
end

// ==========================================================================
// STAGES BEFORE THE QUEUE
// ==========================================================================
// The two token stages and the match stage continue the queue's frame and
// positions, and every frame boundary in them has its frame facts in order.
logic d1_bound;
logic d2_bound;
logic s2_bound;
logic [4:0] queue_bounds;

assign d2_bound = u_dut.d2_valid_q && d2_entry.passes && d2_entry.beat.kind != BEAT_DATA;
assign d1_bound = u_dut.d1_valid_q && d1_entry.passes && d1_entry.beat.kind != BEAT_DATA;
assign s2_bound = u_dut.s2_valid_q && s2_beat.kind != BEAT_DATA;

always_comb begin
  queue_bounds = '0;
  for (int unsigned entry = 0; entry < OUT_DEPTH; entry++) begin
    if (live[entry] && bound[entry]) queue_bounds = queue_bounds + 1'b1;
  end
end

// Frame after the token stages
logic       d2_after_coded;
kz_window_e d2_after_window;
count_t     d2_after_frame;
logic       d1_after_coded;
kz_window_e d1_after_window;
count_t     d1_after_frame;
logic       d2_open;
logic       d1_open;

assign d2_open = u_dut.d2_valid_q && d2_entry.passes && d2_entry.beat.kind == BEAT_OPEN;
assign d1_open = u_dut.d1_valid_q && d1_entry.passes && d1_entry.beat.kind == BEAT_OPEN;
assign d2_after_coded  = d2_open ? coded(d2_entry.beat.mode) : tail_coded;
assign d2_after_window = d2_open ? d2_entry.beat.window : tail_window;
assign d2_after_frame  = d2_open ? '0
    : frame_add(tail_frame, u_dut.d2_valid_q ? entry_bytes(d2_entry) : '0);
assign d1_after_coded  = d1_open ? coded(d1_entry.beat.mode) : d2_after_coded;
assign d1_after_window = d1_open ? d1_entry.beat.window : d2_after_window;
assign d1_after_frame  = d1_open ? '0
    : frame_add(d2_after_frame, u_dut.d1_valid_q ? entry_bytes(d1_entry) : '0);

queue_stage_at_a :
assert property (@(posedge clk_i) !rst_ni
    || ((!u_dut.d2_valid_q || d2_count_q == tail_at)
        && (!u_dut.d1_valid_q
            || d1_count_q == (u_dut.d2_valid_q ? d2_count_q + entry_bytes(d2_entry) : tail_at))
        && token_count_q == (u_dut.d1_valid_q ? d1_count_q + entry_bytes(d1_entry)
                             : (u_dut.d2_valid_q ? d2_count_q + entry_bytes(d2_entry) : tail_at))));
queue_stage_frame_a :
assert property (@(posedge clk_i) !rst_ni
    || (d1_after_coded == past_coded_q && d1_after_window == past_window_q
        && d1_after_frame == token_frame_q));
queue_stage_token_a :
assert property (@(posedge clk_i) !rst_ni
    || ((!u_dut.d2_valid_q || d2_entry.passes
         || (tail_coded && d2_frame_q == tail_frame && d2_window_q == tail_window))
        && (!u_dut.d1_valid_q || d1_entry.passes
            || (d2_after_coded && d1_frame_q == d2_after_frame && d1_window_q == d2_after_window))
        && (!u_dut.d2_valid_q || !d2_entry.passes || d2_entry.beat.kind != BEAT_DATA
            || !tail_coded)
        && (!u_dut.d1_valid_q || !d1_entry.passes || d1_entry.beat.kind != BEAT_DATA
            || !d2_after_coded)));
queue_stage_kind_a :
assert property (@(posedge clk_i) !rst_ni
    || ((!u_dut.d2_valid_q || (d2_entry.beat.kind != 2'd3 && d2_entry.beat.stream == '0))
        && (!u_dut.d1_valid_q || (d1_entry.beat.kind != 2'd3 && d1_entry.beat.stream == '0))));

// Frame facts in flight: the queue first, then the token stages, the match
// stage, the context stage and the input stage.
logic [4:0]     info_at_d2;
logic [4:0]     info_at_d1;
logic [4:0]     info_at_s2;
logic [4:0]     info_at_s1;
logic [4:0]     info_at_s0;
kz_frame_info_t [3:0] info_mem;

assign info_mem   = {u_dut.u_info.mem_q[3], u_dut.u_info.mem_q[2], u_dut.u_info.mem_q[1],
                     u_dut.u_info.mem_q[0]};
assign info_at_d2 = queue_bounds;
assign info_at_d1 = info_at_d2 + 5'(d2_bound);
assign info_at_s2 = info_at_d1 + 5'(d1_bound);
assign info_at_s1 = info_at_s2 + 5'(s2_bound);
assign info_at_s0 = info_at_s1 + 5'(s1_bound);

function automatic logic info_matches(input logic [4:0] at, input kz_cam_beat_t beat);
  kz_frame_info_t info;
  info = info_mem[2'(u_dut.u_info.rd_ptr_q) + 2'(at)];
  return beat.kind != BEAT_OPEN || (info.mode == beat.mode && info.window == beat.window);
endfunction

queue_info_count_a :
assert property (@(posedge clk_i) !rst_ni
    || (5'(u_dut.u_info.count_q) == info_at_s0 + 5'(s0_bound) && u_dut.u_info.count_q <= 3'd4
        && 2'(u_dut.u_info.wr_ptr_q) == 2'(u_dut.u_info.rd_ptr_q) + 2'(u_dut.u_info.count_q)));
queue_info_a :
assert property (@(posedge clk_i) !rst_ni
    || ((!d2_bound || info_matches(info_at_d2, d2_entry.beat))
        && (!d1_bound || info_matches(info_at_d1, d1_entry.beat))
        && (!s2_bound || info_matches(info_at_s2, s2_beat))
        && (!s1_bound || info_matches(info_at_s1, s1_beat))
        && (!s0_bound || info_matches(info_at_s0, s0_beat))));

// ==========================================================================
// ROOM AND REACH
// ==========================================================================
// The queue never overflows, and the input never runs so far ahead of the
// output that the checked bytes are captured again.
function automatic slot_t entry_tokens(input logic valid, input kz_cam_stage_t entry);
  if (!valid) return '0;
  if (entry.passes) return slot_t'(1);
  return slot_t'(entry.tokens.match) + slot_t'(entry.tokens.lit[0]) + slot_t'(entry.tokens.lit[1])
      + slot_t'(entry.tokens.lit[2]);
endfunction

// The pending token can add up to two tokens beyond one a byte: two
// literals when it holds two bytes, one token otherwise.
slot_t pending_tokens;

assign pending_tokens = (length >= LEN_FULL_W'(MATCH_MIN)) ? slot_t'(1) : slot_t'(length);

queue_room_a :
assert property (@(posedge clk_i) !rst_ni
    || (entry_tokens(u_dut.d1_valid_q, d1_entry) + pending_tokens <= slot_t'(3)
        && entry_tokens(u_dut.d2_valid_q, d2_entry) + entry_tokens(u_dut.d1_valid_q, d1_entry)
           + pending_tokens <= slot_t'(4)
        && queue_count + entry_tokens(u_dut.d2_valid_q, d2_entry)
           + entry_tokens(u_dut.d1_valid_q, d1_entry) + slot_t'(u_dut.s2_valid_q) + pending_tokens
           <= slot_t'(OUT_DEPTH)));
queue_reach_a :
assert property (@(posedge clk_i) !rst_ni
    || (tail_at - u_choice_chk.out_position_q <= count_t'(OUT_DEPTH * MATCH_MAX)
        && token_count_q - tail_at <= count_t'(2 * (MATCH_MAX + 2))
        && in_count_q - token_count_q <= count_t'(MATCH_MAX + 3)));

// ==========================================================================
// CHECKED TOKEN IN THE QUEUE
// ==========================================================================
logic [OUT_DEPTH-1:0] queue_hit;
kz_cam_beat_t         queue_beat;
kz_window_e           queue_window;
count_t               queue_frame;
logic                 queue_ok;

always_comb begin
  queue_beat   = '0;
  queue_window = WINDOW_128;
  queue_frame  = '0;
  for (int unsigned entry = 0; entry < OUT_DEPTH; entry++) begin
    queue_hit[entry] = live[entry] && slot_token_q[entry] && slot_at_q[entry] == check_position_q;
    if (queue_hit[entry]) begin
      queue_beat   = slot_beat[entry];
      queue_window = slot_window_q[entry];
      queue_frame  = slot_frame_q[entry];
    end
  end
end

kz_cam_brute #(
    .BANK_BYTES(BANK_BYTES),
    .SYMBOL_W  (SYMBOL_W),
    .COUNT_W   (COUNT_W)
) u_queue_brute (
    .span_symbol_i(span_symbol_q),
    .span_last_i  (span_last_q),
    .ahead_i      (ahead),
    .window_i     (queue_window),
    .frame_bytes_i(queue_frame),
    .is_match_i   (queue_beat.is_match),
    .dist_m1_i    (queue_beat.dist_m1),
    .len_m3_i     (queue_beat.len_m3),
    .data_i       (queue_beat.data),
    .ok_o         (queue_ok)
);

queue_choice_a :
assert property (@(posedge clk_i) !rst_ni || queue_hit == '0 || queue_ok);
