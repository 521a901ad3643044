// Brute-force longest-nearest check of one token against the bytes around its position.
module kz_cam_brute
  import kz_pkg::*;
#(
    parameter int unsigned BANK_BYTES = 4,
    parameter int unsigned SYMBOL_W = 2,
    parameter int unsigned COUNT_W = 10,
    parameter int unsigned WINDOW_MAX = BANK_BYTES << 2,
    parameter int unsigned SPAN = WINDOW_MAX + MATCH_MAX
) (
    input  logic [SPAN-1:0][SYMBOL_W-1:0] span_symbol_i,  // token byte at WINDOW_MAX
    input  logic [SPAN-1:0]               span_last_i,
    input  logic [COUNT_W-1:0]            ahead_i,        // bytes taken from the token on
    input  kz_window_e                    window_i,
    input  logic [COUNT_W-1:0]            frame_bytes_i,  // token position in its frame
    input  logic                          is_match_i,
    input  logic [DIST_W-1:0]             dist_m1_i,
    input  logic [LEN_W-1:0]              len_m3_i,
    input  logic [7:0]                    data_i,
    output logic                          ok_o
);

  typedef logic [COUNT_W-1:0] count_t;

  logic   [SPAN-1:0]                    known;
  count_t                               window_bytes;
  logic   [WINDOW_MAX:1][MATCH_MAX-1:0] run;
  logic   [WINDOW_MAX:1][MATCH_MAX-1:0] reach;
  logic   [WINDOW_MAX:1]                distance_ok;
  logic   [WINDOW_MAX:1]                open_run;
  logic   [WINDOW_MAX:1]                longest;
  logic   [MATCH_MAX-1:0]               best_run;
  logic   [MATCH_MAX-1:0]               token_run;
  logic   [DIST_W:0]                    best_distance;
  logic   [DIST_W:0]                    token_distance;

  assign window_bytes = count_t'(BANK_BYTES) << window_i;

  for (genvar index = 0; index < SPAN; index++) begin : g_known
    if (index < WINDOW_MAX) begin : g_behind
      assign known[index] = 1'b1;
    end else begin : g_ahead
      assign known[index] = count_t'(index - WINDOW_MAX) < ahead_i;
    end
  end

  for (genvar distance = 1; distance <= WINDOW_MAX; distance++) begin : g_distance
    for (genvar step = 0; step < MATCH_MAX; step++) begin : g_step
      if (step == 0) begin : g_first
        assign reach[distance][step] = 1'b1;
      end else begin : g_next
        assign reach[distance][step] = run[distance][step-1] && !span_last_i[WINDOW_MAX+step-1];
      end
      assign run[distance][step] = reach[distance][step] && known[WINDOW_MAX+step]
          && span_symbol_i[WINDOW_MAX+step] == span_symbol_i[WINDOW_MAX+step-distance];
    end

    assign distance_ok[distance] = count_t'(distance) <= window_bytes
        && count_t'(distance) <= frame_bytes_i;
    assign open_run[distance] = distance_ok[distance] && |(reach[distance] & ~known[SPAN-1:WINDOW_MAX]);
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

  assign token_distance = (DIST_W + 1)'(dist_m1_i) + 1'b1;
  assign token_run      = MATCH_MAX'((64'(1) << (int'(len_m3_i) + MATCH_MIN)) - 1);

  always_comb begin
    if (!known[WINDOW_MAX] || |open_run) begin
      ok_o = 1'b0;
    end else if (best_run[MATCH_MIN-1]) begin
      ok_o = is_match_i && token_run == best_run && token_distance == best_distance;
    end else begin
      ok_o = !is_match_i && data_i == 8'(span_symbol_i[WINDOW_MAX]);
    end
  end

endmodule
