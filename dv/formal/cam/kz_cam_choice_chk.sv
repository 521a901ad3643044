module kz_cam_choice_chk
  import kz_pkg::*;
#(
    parameter int unsigned BANK_BYTES = 4,
    parameter int unsigned HISTORY = 128,  // coded bytes kept, a power of two
    parameter int unsigned SYMBOL_W = 8,  // low byte bits kept and compared
    parameter int unsigned POSITION_W = 16,  // running byte position, wraps
    parameter bit SYMBOLIC = 1'b0  // check the token at one free position only
) (
    input logic     clk_i,
    input logic     rst_ni,
    input kz_beat_t beat_i,
    input logic     beat_valid_i,
    input logic     beat_ready_o,
    input kz_beat_t beat_o,
    input logic     beat_valid_o,
    input logic     beat_ready_i,
    output int unsigned failures_o
);

  localparam int unsigned WINDOW_MAX = BANK_BYTES << 2;
  localparam int unsigned SPAN = WINDOW_MAX + MATCH_MAX;
  localparam int unsigned HISTORY_W = $clog2(HISTORY);
  localparam int unsigned CHECKS = SYMBOLIC ? 1 : LANES;  // tokens checked per beat

  typedef logic [POSITION_W-1:0] position_t;

  function automatic logic coded(input kz_mode_e mode);
    return mode == MODE_LZSS || mode == MODE_TS_LZSS;
  endfunction

  function automatic position_t frame_add(input position_t frame, input position_t length);
    return (frame > ~length) ? '1 : frame + length;
  endfunction

  // ==========================================================================
  // INPUT POSITION
  // ==========================================================================
  logic             in_fire;
  logic [LANES-1:0] in_byte;
  logic             in_coded_q;
  position_t        in_count_q;

  assign in_fire = beat_valid_i && beat_ready_o;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_in_byte
    assign in_byte[lane] = in_fire && beat_i.kind == BEAT_DATA && in_coded_q
        && beat_i.lane_valid[lane];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_coded_q <= 1'b0;
      in_count_q <= '0;
    end else if (in_fire) begin
      if (beat_i.kind == BEAT_OPEN) begin
        in_coded_q <= coded(beat_i.info.mode);
      end else begin
        in_count_q <= in_count_q + POSITION_W'(in_byte[0]) + POSITION_W'(in_byte[1]);
      end
    end
  end

  // ==========================================================================
  // OUTPUT POSITION
  // ==========================================================================
  // The tokens of a beat start at the running position in lane order, so the
  // position of lane 1 follows from the length of lane 0.
  logic                             out_fire;
  logic      [LANES-1:0]            token_fire;
  logic                             out_coded_q;
  kz_window_e                       out_window_q;
  position_t                        out_position_q;
  position_t                        out_frame_q;  // position in the frame, held at its maximum
  position_t [LANES-1:0]            token_length;
  position_t [LANES-1:0]            token_position;
  position_t [LANES-1:0]            token_frame;

  assign out_fire = beat_valid_o && beat_ready_i;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_token
    assign token_fire[lane] = out_fire && beat_o.kind == BEAT_DATA && out_coded_q
        && beat_o.lane_valid[lane];
    assign token_length[lane] = !beat_o.lane_valid[lane] ? '0
        : beat_o.lane[lane].is_match ? POSITION_W'(beat_o.lane[lane].len_m3) + POSITION_W'(MATCH_MIN)
        : POSITION_W'(1);
  end

  assign token_position[0] = out_position_q;
  assign token_position[1] = out_position_q + token_length[0];
  assign token_frame[0]    = out_frame_q;
  assign token_frame[1]    = frame_add(out_frame_q, token_length[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_coded_q    <= 1'b0;
      out_window_q   <= WINDOW_128;
      out_position_q <= '0;
      out_frame_q    <= '0;
    end else if (out_fire) begin
      if (beat_o.kind == BEAT_OPEN) begin
        out_coded_q  <= coded(beat_o.info.mode);
        out_window_q <= beat_o.info.window;
        out_frame_q  <= '0;
      end else if (token_fire[0]) begin
        out_position_q <= token_position[1] + token_length[1];
        out_frame_q    <= frame_add(token_frame[1], token_length[1]);
      end
    end
  end

  // ==========================================================================
  // CHECKED TOKENS
  // ==========================================================================
  // Simulation checks both tokens of every beat. The proof checks only the
  // token that starts at one free position, in whichever lane it leaves.
  position_t [CHECKS-1:0]     check_position;
  position_t [CHECKS-1:0]     check_frame;
  logic      [CHECKS-1:0]     checked;
  kz_lane_t  [CHECKS-1:0]     check_token;

  if (SYMBOLIC) begin : g_check_one
    position_t check_position_q;  // never reset or written, so its value is free
    logic      lane_one;

    always_ff @(posedge clk_i) begin
      check_position_q <= check_position_q;
    end

    assign lane_one          = token_fire[1] && token_position[1] == check_position_q;
    assign check_position[0] = check_position_q;
    assign check_frame[0]    = token_frame[lane_one];
    assign check_token[0]    = beat_o.lane[lane_one];
    assign checked[0]        = lane_one || (token_fire[0] && token_position[0] == check_position_q);
  end else begin : g_check_all
    assign check_position = token_position;
    assign check_frame    = token_frame;
    assign check_token    = beat_o.lane;
    assign checked        = token_fire;
  end

  // ==========================================================================
  // BYTES AROUND THE CHECKED TOKENS
  // ==========================================================================
  // The proof keeps only the bytes from a full window behind the free
  // position to a longest match ahead of it, captured as they go in.
  // Simulation keeps every coded byte by its running position.
  logic [CHECKS-1:0][SPAN-1:0][SYMBOL_W-1:0] span_symbol;
  logic [CHECKS-1:0][SPAN-1:0]               span_last;
  position_t                                 ahead;
  logic                                      history_fits;

  assign ahead        = in_count_q - out_position_q;
  assign history_fits = SYMBOLIC || ahead <= POSITION_W'(HISTORY - WINDOW_MAX);

  if (SYMBOLIC) begin : g_symbolic
    logic [SPAN-1:0][SYMBOL_W-1:0] symbol_q;
    logic [SPAN-1:0]               last_q;

    for (genvar index = 0; index < SPAN; index++) begin : g_capture
      logic [LANES-1:0] hit;

      for (genvar lane = 0; lane < LANES; lane++) begin : g_hit
        assign hit[lane] = in_byte[lane] && in_count_q + POSITION_W'(lane)
            == check_position[0] + POSITION_W'(index) - POSITION_W'(WINDOW_MAX);
      end

      always_ff @(posedge clk_i) begin
        if (|hit) begin
          symbol_q[index] <= beat_i.lane[hit[1]].data[SYMBOL_W-1:0];
          last_q[index]   <= beat_i.lane[hit[1]].rec_last;
        end
      end
    end

    assign span_symbol[0] = symbol_q;
    assign span_last[0]   = last_q;
  end else begin : g_history
    logic [HISTORY-1:0][SYMBOL_W-1:0] symbol_q;
    logic [HISTORY-1:0]               last_q;

    always_ff @(posedge clk_i) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (in_byte[lane]) begin
          position_t position;
          position = in_count_q + POSITION_W'(lane);
          symbol_q[position[HISTORY_W-1:0]] <= beat_i.lane[lane].data[SYMBOL_W-1:0];
          last_q[position[HISTORY_W-1:0]]   <= beat_i.lane[lane].rec_last;
        end
      end
    end

    always_comb begin
      for (int unsigned check = 0; check < CHECKS; check++) begin
        for (int unsigned index = 0; index < SPAN; index++) begin
          position_t position;
          position = check_position[check] + POSITION_W'(index) - POSITION_W'(WINDOW_MAX);
          span_symbol[check][index] = symbol_q[position[HISTORY_W-1:0]];
          span_last[check][index]   = last_q[position[HISTORY_W-1:0]];
        end
      end
    end
  end

  // ==========================================================================
  // BRUTE-FORCE SEARCH
  // ==========================================================================
  // The run at each distance is kept as a thermometer code, so the longest
  // run is the OR of the runs and the nearest is the lowest distance whose
  // run equals it. A run that reaches a byte not yet taken leaves the choice
  // open, and a token emitted then was guessed.
  position_t         window_bytes;
  logic [CHECKS-1:0] token_ok;

  assign window_bytes = POSITION_W'(BANK_BYTES) << out_window_q;

  for (genvar check = 0; check < CHECKS; check++) begin : g_search
    logic      [SPAN-1:0]                    span_known;
    logic      [WINDOW_MAX:1][MATCH_MAX-1:0] run;
    logic      [WINDOW_MAX:1][MATCH_MAX-1:0] reach;
    logic      [WINDOW_MAX:1]                distance_ok;
    logic      [WINDOW_MAX:1]                open_run;
    logic      [WINDOW_MAX:1]                longest;
    logic      [MATCH_MAX-1:0]               best_run;
    logic      [MATCH_MAX-1:0]               token_run;
    logic      [DIST_W:0]                    best_distance;
    logic      [DIST_W:0]                    token_distance;
    position_t                               check_ahead;
    kz_lane_t                                token;

    assign check_ahead = in_count_q - check_position[check];
    assign token       = check_token[check];

    for (genvar index = 0; index < SPAN; index++) begin : g_known
      if (index < WINDOW_MAX) begin : g_behind
        assign span_known[index] = 1'b1;
      end else begin : g_ahead
        assign span_known[index] = POSITION_W'(index - WINDOW_MAX) < check_ahead;
      end
    end

    for (genvar distance = 1; distance <= WINDOW_MAX; distance++) begin : g_distance
      for (genvar step = 0; step < MATCH_MAX; step++) begin : g_step
        if (step == 0) begin : g_first
          assign reach[distance][step] = 1'b1;
        end else begin : g_next
          assign reach[distance][step] = run[distance][step-1]
              && !span_last[check][WINDOW_MAX+step-1];
        end
        assign run[distance][step] = reach[distance][step] && span_known[WINDOW_MAX+step]
            && span_symbol[check][WINDOW_MAX+step] == span_symbol[check][WINDOW_MAX+step-distance];
      end

      assign distance_ok[distance] = POSITION_W'(distance) <= window_bytes
          && POSITION_W'(distance) <= check_frame[check];
      assign open_run[distance] = distance_ok[distance]
          && |(reach[distance] & ~span_known[SPAN-1:WINDOW_MAX]);
      assign longest[distance] = distance_ok[distance] && run[distance] == best_run;
    end

    always_comb begin
      best_run = '0;
      for (int unsigned distance = 1; distance <= WINDOW_MAX; distance++) begin
        if (distance_ok[distance]) best_run = best_run | run[distance];
      end
    end

    always_comb begin
      best_distance = '0;
      for (int unsigned distance = WINDOW_MAX; distance >= 1; distance--) begin
        if (longest[distance]) best_distance = (DIST_W + 1)'(distance);
      end
    end

    assign token_distance = (DIST_W + 1)'(token.dist_m1) + 1'b1;
    assign token_run      = MATCH_MAX'((64'(1) << (int'(token.len_m3) + MATCH_MIN)) - 1);

    always_comb begin
      if (!span_known[WINDOW_MAX] || |open_run) begin
        token_ok[check] = 1'b0;
      end else if (best_run[MATCH_MIN-1]) begin
        token_ok[check] = token.is_match && token_run == best_run && token_distance == best_distance;
      end else begin
        token_ok[check] = !token.is_match && token.data == 8'(span_symbol[check][WINDOW_MAX]);
      end
    end
  end

  // A token beat fills lane 0 first.
  logic lanes_ok;

  assign lanes_ok = !(out_fire && beat_o.kind == BEAT_DATA && out_coded_q)
      || beat_o.lane_valid == 2'b01 || beat_o.lane_valid == 2'b11;

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
`ifdef FORMAL
  token_choice_a :
  assert property (@(posedge clk_i) !rst_ni || !checked[0] || token_ok[0]);
  lanes_a :
  assert property (@(posedge clk_i) !rst_ni || lanes_ok);

  assign failures_o = 0;
`else
  int unsigned failures = 0;
  int unsigned tokens = 0;

  assign failures_o = failures;

  always @(posedge clk_i) begin
    if (rst_ni) tokens += $countones(token_fire);
  end

  final begin
    if (tokens == 0) $error("kz_cam_choice_chk: no token was checked");
  end

  for (genvar check = 0; check < CHECKS; check++) begin : g_report
    token_choice_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) checked[check] |-> token_ok[check])
    else begin
      failures++;
      $error("kz_cam_choice_chk: lane %0d token at position %0d is not the longest nearest match (d %0d len %0d)",
             check, $sampled(check_position[check]), $sampled(g_search[check].best_distance),
             $countones($sampled(g_search[check].best_run)));
    end
  end

  lanes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lanes_ok)
  else begin
    failures++;
    $error("kz_cam_choice_chk: token beat with lanes %b", $sampled(beat_o.lane_valid));
  end
  history_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) history_fits)
  else begin
    failures++;
    $error("kz_cam_choice_chk: input ran %0d bytes ahead of the tokens", ahead);
  end
`endif

endmodule
