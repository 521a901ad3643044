module kz_cam_formal
  import kz_pkg::*;
  import kz_cam_pkg::*;
#(
    parameter int unsigned SYMBOL_W   = 2,  // byte values 0 to 3
    parameter int unsigned POSITION_W = 11  // holds every byte between the input and the output
) (
    input logic                           clk_i,
    input kz_announce_t                   announce_i,
    input logic                           offer_valid_i,
    input kz_beat_kind_e                  offer_kind_i,
    input kz_mode_e                       offer_mode_i,
    input kz_window_e                     offer_window_i,
    input logic                           offer_pair_i,    // two bytes in the beat
    input logic [LANES-1:0][SYMBOL_W-1:0] offer_symbol_i,
    input logic                           offer_first_i,
    input logic                           offer_last_i,
    input logic                           beat_ready_i
);

  localparam int unsigned BANK_BYTES = 4;

  typedef logic [SYMBOL_W-1:0] symbol_t;

  // ==========================================================================
  // RESET AND INPUT PROTOCOL
  // ==========================================================================
  // The offer is made legal here rather than assumed, so that the proof has
  // no constraints. An illegal offer is dropped, and an offer that was not
  // taken is offered again unchanged, which is legal as nothing has moved.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assign rst_ni = started_q;

  logic                      beat_valid;
  kz_beat_kind_e             beat_kind;
  kz_mode_e                  beat_mode;
  kz_window_e                beat_window;
  logic                      beat_pair;
  symbol_t       [LANES-1:0] beat_symbol;
  logic                      beat_first;
  logic                      beat_last;
  kz_beat_t                  beat_i;
  logic                      beat_ready_o;
  logic                      in_fire;
  logic                      open_q;
  logic                      in_record_q;
  logic                      offer_ok;
  logic                      held_q;
  kz_beat_kind_e             held_kind_q;
  kz_mode_e                  held_mode_q;
  kz_window_e                held_window_q;
  logic                      held_pair_q;
  symbol_t       [LANES-1:0] held_symbol_q;
  logic                      held_first_q;
  logic                      held_last_q;

  assign beat_kind   = held_q ? held_kind_q : offer_kind_i;
  assign beat_mode   = held_q ? held_mode_q : offer_mode_i;
  assign beat_window = held_q ? held_window_q : offer_window_i;
  assign beat_pair   = held_q ? held_pair_q : offer_pair_i;
  assign beat_symbol = held_q ? held_symbol_q : offer_symbol_i;
  assign beat_first  = held_q ? held_first_q : offer_first_i;
  assign beat_last   = held_q ? held_last_q : offer_last_i;

  // Lane 0 takes the first byte, and a beat of one byte ends its record.
  always_comb begin
    beat_i      = '0;
    beat_i.kind = beat_kind;
    if (beat_kind == BEAT_DATA) begin
      beat_i.lane_valid        = {beat_pair, 1'b1};
      beat_i.lane[0].data      = 8'(beat_symbol[0]);
      beat_i.lane[0].rec_first = beat_first;
      beat_i.lane[0].rec_last  = beat_last && !beat_pair;
      if (beat_pair) begin
        beat_i.lane[1].data     = 8'(beat_symbol[1]);
        beat_i.lane[1].rec_last = beat_last;
      end
    end else begin
      beat_i.info.mode   = beat_mode;
      beat_i.info.window = beat_window;
    end
  end

  always_comb begin
    unique case (beat_i.kind)
      BEAT_OPEN: offer_ok = !open_q && beat_i.info.window != 2'd3;
      BEAT_CLOSE: offer_ok = open_q && !in_record_q;
      BEAT_DATA: offer_ok = open_q && beat_first == !in_record_q && (beat_pair || beat_last);
      default: offer_ok = 1'b0;
    endcase
  end

  assign beat_valid = rst_ni && (held_q || offer_valid_i) && offer_ok;
  assign in_fire    = beat_valid && beat_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      in_record_q <= 1'b0;
      held_q      <= 1'b0;
    end else begin
      held_q <= beat_valid && !beat_ready_o;
      if (in_fire) begin
        unique case (beat_i.kind)
          BEAT_OPEN: open_q <= 1'b1;
          BEAT_CLOSE: open_q <= 1'b0;
          default: in_record_q <= !beat_last;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    held_kind_q   <= beat_kind;
    held_mode_q   <= beat_mode;
    held_window_q <= beat_window;
    held_pair_q   <= beat_pair;
    held_symbol_q <= beat_symbol;
    held_first_q  <= beat_first;
    held_last_q   <= beat_last;
  end

  // ==========================================================================
  // DESIGN
  // ==========================================================================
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
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready_o),
      .beat_o      (beat_o),
      .beat_valid_o(beat_valid_o),
      .beat_ready_i(beat_ready_i),
      .power_idle_o(power_idle_o)
  );

  // ==========================================================================
  // REFERENCE AT THE INPUT
  // ==========================================================================
  // A register that is never written holds a free position and another a
  // free distance, so what holds for the token at that position and that
  // distance holds for every token and every distance. The run of equal
  // bytes at the distance is followed from the picked byte up to a longest
  // match and the end of its record, lane 0 before lane 1.
  localparam int unsigned WINDOW_MAX = BANK_BYTES << 2;
  localparam int unsigned INDEX_W = $clog2(WINDOW_MAX);
  localparam int unsigned FRAME_W = $clog2(WINDOW_MAX + 1);
  localparam int unsigned RUN_W = $clog2(MATCH_MAX + 1);

  typedef logic [POSITION_W-1:0] position_t;
  typedef logic [FRAME_W-1:0] frame_t;
  typedef logic [RUN_W-1:0] run_t;

  function automatic logic coded(input kz_mode_e mode);
    return mode == MODE_LZSS || mode == MODE_TS_LZSS;
  endfunction

  position_t                  pick_position_q;  // never written, so its value is free
  logic      [INDEX_W-1:0]    distance_m1_q;  // never written, so its value is free
  frame_t                     distance;
  logic                       in_coded_q;
  kz_window_e                 in_window_q;
  position_t                  in_count_q;
  frame_t                     in_frame_q;  // position in the frame, held at the window size
  symbol_t   [WINDOW_MAX-1:0] window_q;  // by running position modulo the window
  logic      [LANES-1:0]      in_byte;
  symbol_t   [LANES-1:0]      in_behind;
  logic      [LANES-1:0]      in_same;
  logic                       picked_q;
  logic                       pick_valid_q;  // distance inside the window and the frame
  symbol_t                    pick_symbol_q;
  kz_window_e                 pick_window_q;
  logic                       run_open_q;
  run_t                       run_q;
  logic                       picked;
  logic                       pick_valid;
  symbol_t                    pick_symbol;
  logic                       run_open;
  run_t                       run;

  always_ff @(posedge clk_i) begin
    pick_position_q <= pick_position_q;
    distance_m1_q   <= distance_m1_q;
  end

  assign distance = FRAME_W'(distance_m1_q) + 1'b1;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_in_byte
    position_t behind;

    assign in_byte[lane] = in_fire && beat_i.kind == BEAT_DATA && in_coded_q && beat_i.lane_valid[lane];
    assign behind = in_count_q + POSITION_W'(lane) - POSITION_W'(distance);
    if (lane == 0) begin : g_window
      assign in_behind[lane] = window_q[behind[INDEX_W-1:0]];
    end else begin : g_patch
      assign in_behind[lane] = distance == 1 ? beat_symbol[0] : window_q[behind[INDEX_W-1:0]];
    end
    assign in_same[lane] = beat_symbol[lane] == in_behind[lane];
  end

  always_comb begin
    picked      = picked_q;
    pick_valid  = pick_valid_q;
    pick_symbol = pick_symbol_q;
    run_open    = run_open_q;
    run         = run_q;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (in_byte[lane]) begin
        frame_t frame;
        frame = (32'(in_frame_q) + lane >= WINDOW_MAX) ? FRAME_W'(WINDOW_MAX) : in_frame_q + FRAME_W'(lane);
        if (!picked && in_count_q + POSITION_W'(lane) == pick_position_q) begin
          picked      = 1'b1;
          pick_valid  = distance <= FRAME_W'(BANK_BYTES << in_window_q) && distance <= frame;
          pick_symbol = beat_symbol[lane];
          run_open    = in_same[lane] && !beat_i.lane[lane].rec_last;
          run         = RUN_W'(in_same[lane]);
        end else if (run_open) begin
          run_open = in_same[lane] && !beat_i.lane[lane].rec_last && run != RUN_W'(MATCH_MAX - 1);
          run      = run + RUN_W'(in_same[lane]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_coded_q    <= 1'b0;
      in_window_q   <= WINDOW_128;
      in_count_q    <= '0;
      in_frame_q    <= '0;
      picked_q      <= 1'b0;
      pick_valid_q  <= 1'b0;
      pick_symbol_q <= '0;
      pick_window_q <= WINDOW_128;
      run_open_q    <= 1'b0;
      run_q         <= '0;
    end else if (in_fire) begin
      if (beat_i.kind == BEAT_OPEN) begin
        in_coded_q  <= coded(beat_i.info.mode);
        in_window_q <= beat_i.info.window;
        in_frame_q  <= '0;
      end else if (in_byte[0]) begin
        in_count_q <= in_count_q + 1'b1 + POSITION_W'(in_byte[1]);
        in_frame_q <= (32'(in_frame_q) + 2 > WINDOW_MAX) ? FRAME_W'(WINDOW_MAX)
            : in_frame_q + 1'b1 + FRAME_W'(in_byte[1]);
      end
      picked_q      <= picked;
      pick_valid_q  <= pick_valid;
      pick_symbol_q <= pick_symbol;
      if (picked && !picked_q) begin
        pick_window_q <= in_window_q;
      end
      run_open_q    <= run_open;
      run_q         <= run;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (in_byte[lane]) begin
        position_t position;
        position = in_count_q + POSITION_W'(lane);
        window_q[position[INDEX_W-1:0]] <= beat_symbol[lane];
      end
    end
  end

  // ==========================================================================
  // TOKENS AT THE OUTPUT
  // ==========================================================================
  // The tokens of a beat start at the running position in lane order.
  logic                   out_fire;
  logic                   out_coded_q;
  position_t              out_position_q;
  logic      [LANES-1:0]  token_fire;
  position_t [LANES-1:0]  token_length;
  position_t [LANES-1:0]  token_position;
  logic      [LANES-1:0]  token_picked;
  logic                   checked_q;
  logic                   lane_one;
  kz_lane_t               token;
  run_t                   token_run;
  logic                   token_ok;
  logic                   lanes_ok;

  assign out_fire = beat_valid_o && beat_ready_i;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_token
    assign token_fire[lane] = out_fire && beat_o.kind == BEAT_DATA && out_coded_q
        && beat_o.lane_valid[lane];
    assign token_length[lane] = !beat_o.lane_valid[lane] ? '0
        : beat_o.lane[lane].is_match ? POSITION_W'(beat_o.lane[lane].len_m3) + POSITION_W'(MATCH_MIN)
        : POSITION_W'(1);
    assign token_picked[lane] = token_fire[lane] && token_position[lane] == pick_position_q
        && !checked_q;
  end

  assign token_position[0] = out_position_q;
  assign token_position[1] = out_position_q + token_length[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_coded_q    <= 1'b0;
      out_position_q <= '0;
      checked_q      <= 1'b0;
    end else if (out_fire) begin
      checked_q <= checked_q || |token_picked;
      if (beat_o.kind == BEAT_OPEN) begin
        out_coded_q <= coded(beat_o.info.mode);
      end else if (token_fire[0]) begin
        out_position_q <= token_position[1] + token_length[1];
      end
    end
  end

  // A match is the longest run and the nearest of the longest, and a literal
  // leaves every run shorter than a match. A token may be decided only once
  // the run at its byte has ended.
  function automatic logic choice_ok(input logic is_match, input logic [DIST_W-1:0] dist_m1,
                                     input logic [LEN_W-1:0] len_m3, input logic [7:0] data);
    run_t length;
    logic ok;
    length = RUN_W'(len_m3) + RUN_W'(MATCH_MIN);
    ok     = picked_q && !(pick_valid_q && run_open_q);
    if (is_match) begin
      if (dist_m1 >= DIST_W'(WINDOW_MAX)) begin
        ok = 1'b0;
      end else if (dist_m1 == DIST_W'(distance_m1_q)) begin
        ok = ok && pick_valid_q && run_q == length;
      end else if (dist_m1 > DIST_W'(distance_m1_q)) begin
        ok = ok && !(pick_valid_q && run_q >= length);
      end else begin
        ok = ok && !(pick_valid_q && run_q > length);
      end
    end else begin
      ok = ok && data == 8'(pick_symbol_q) && !(pick_valid_q && run_q >= RUN_W'(MATCH_MIN));
    end
    return ok;
  endfunction

  assign lane_one  = token_picked[1];
  assign token     = beat_o.lane[lane_one];
  assign token_run = RUN_W'(token.len_m3) + RUN_W'(MATCH_MIN);
  assign token_ok  = choice_ok(token.is_match, token.dist_m1, token.len_m3, token.data);

  assign lanes_ok = !(out_fire && beat_o.kind == BEAT_DATA)
      || beat_o.lane_valid == 2'b01 || beat_o.lane_valid == 2'b11;

  // ==========================================================================
  // TOKEN BUNDLES
  // ==========================================================================
  // A bundle enters the output queue in the order of its sources: the
  // literal at p - 2, the match of each lane, then the literals at p - 1 to
  // p + 1. The token at the free position is checked there too, so that a
  // bundle out of position order fails before its tokens leave.
  localparam int unsigned SOURCES = 6;

  kz_cam_stage_t                              entry;
  logic                                       entry_coded;
  logic                      [SOURCES-1:0]    source_valid;
  logic                      [SOURCES-1:0]    source_match;
  logic                      [SOURCES-1:0][LEN_W-1:0] source_len_m3;
  logic                      [SOURCES-1:0][7:0] source_data;
  position_t                 [SOURCES:0]      source_position;
  logic                      [SOURCES-1:0]    source_picked;
  logic                      [SOURCES-1:0]    source_ok;
  position_t                                  entry_position_q;
  logic                                       entry_checked_q;
  logic                                       bundle_ok;

  assign entry       = u_dut.u_out.entry_i;
  assign entry_coded = u_dut.u_out.valid_i && !entry.passes;

  always_comb begin
    source_valid  = {entry.tokens.lit[3:1], entry.tokens.match, entry.tokens.lit[0]};
    source_match  = 6'b000110;
    source_len_m3 = '0;
    source_data   = '0;
    source_len_m3[1] = entry.tokens.len_m3[0];
    source_len_m3[2] = entry.tokens.len_m3[1];
    source_data[0]   = entry.tokens.lit_byte[0];
    for (int unsigned slot = 1; slot < 4; slot++) begin
      source_data[slot+2] = entry.tokens.lit_byte[slot];
    end
    if (!entry_coded) begin
      source_valid = '0;
    end
    source_position[0] = entry_position_q;
    for (int unsigned index = 0; index < SOURCES; index++) begin
      source_position[index+1] = source_position[index] + (!source_valid[index] ? '0
          : source_match[index] ? POSITION_W'(source_len_m3[index]) + POSITION_W'(MATCH_MIN)
          : POSITION_W'(1));
      source_picked[index] = source_valid[index] && source_position[index] == pick_position_q
          && !entry_checked_q;
      source_ok[index] = choice_ok(source_match[index], u_dut.u_out.dist_m1_i, source_len_m3[index],
                                   source_data[index]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_position_q <= '0;
      entry_checked_q  <= 1'b0;
    end else begin
      entry_position_q <= source_position[SOURCES];
      entry_checked_q  <= entry_checked_q || |source_picked;
    end
  end

  assign bundle_ok = !entry_coded || ($countones(entry.tokens.match) <= 1
      && $countones(source_valid) <= 4);

  // Cases for the cover task, at the decision stage
  logic decide;
  logic match_end_lane1;
  logic restart_lane1;
  logic literal_then_match;

  assign decide             = u_dut.s3_lz_q;
  assign match_end_lane1    = decide && u_dut.s3_tokens.match[1];
  assign restart_lane1      = match_end_lane1 && u_dut.u_match.found == 2'd3
      && u_dut.s3_tokens.match_last[1];
  assign literal_then_match = decide && u_dut.s3_tokens.lit[0] && (|u_dut.s3_tokens.match);

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  choice_a :
  assert property (@(posedge clk_i) !rst_ni || !(|token_picked) || token_ok);
  lanes_a :
  assert property (@(posedge clk_i) !rst_ni || lanes_ok);
  entry_choice_a :
  assert property (@(posedge clk_i) !rst_ni || (source_ok | ~source_picked) == '1);
  bundle_a :
  assert property (@(posedge clk_i) !rst_ni || bundle_ok);
  behind_a :
  assert property (@(posedge clk_i) !rst_ni || in_count_q - out_position_q < POSITION_W'(1 << (POSITION_W - 1)));

  match_lane0_c :
  cover property (@(posedge clk_i) rst_ni && token_picked[0] && token.is_match && pick_valid_q
      && run_q == token_run);
  match_lane1_c :
  cover property (@(posedge clk_i) rst_ni && token_picked[1] && token.is_match && pick_valid_q
      && run_q == token_run);
  literal_lane0_c :
  cover property (@(posedge clk_i) rst_ni && token_picked[0] && !token.is_match && pick_valid_q);
  literal_lane1_c :
  cover property (@(posedge clk_i) rst_ni && token_picked[1] && !token.is_match && pick_valid_q);
  distance_one_c :
  cover property (@(posedge clk_i) rst_ni && (|token_picked) && token.is_match && token.dist_m1 == '0
      && pick_valid_q && run_q == token_run);
  distance_window_c :
  cover property (@(posedge clk_i) rst_ni && (|token_picked) && token.is_match
      && 32'(token.dist_m1) + 1 == (BANK_BYTES << pick_window_q) && pick_valid_q && run_q == token_run);
  match_end_lane1_c :
  cover property (@(posedge clk_i) rst_ni && match_end_lane1);
  restart_lane1_c :
  cover property (@(posedge clk_i) rst_ni && restart_lane1);
  literal_then_match_c :
  cover property (@(posedge clk_i) rst_ni && literal_then_match);
  record_end_lane0_c :
  cover property (@(posedge clk_i) rst_ni && decide && u_dut.s3_tokens.match_last[0]);
  record_end_lane1_c :
  cover property (@(posedge clk_i) rst_ni && decide && u_dut.s3_tokens.match_last[1]);
  one_byte_beat_c :
  cover property (@(posedge clk_i) rst_ni && decide && !u_dut.s3_beat_q.lane_valid[1]
      && u_dut.s3_tokens.match[0]);
  window_wrap_c :
  cover property (@(posedge clk_i) rst_ni && u_dut.s2_write[1] && u_dut.s2_index[1] == '0);
  bank_straddle_c :
  cover property (@(posedge clk_i) rst_ni && u_dut.s2_write[1] && u_dut.s2_index[1] != '0
      && u_dut.s2_index[0][1:0] == 2'b11);
  queue_full_c :
  cover property (@(posedge clk_i) rst_ni && beat_valid && !beat_ready_o && u_dut.s1_valid_q
      && !u_dut.credit_ok);

endmodule
