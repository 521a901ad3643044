// Assertions of the CAM match finder.
module kz_cam_chk
  import kz_pkg::*;
#(
    parameter int unsigned BANK_BYTES = 128,
    parameter int unsigned OUT_DEPTH  = 20
) (
    input logic                                                                 clk_i,
    // The reset is sampled by disable iff here and is asynchronous in the design.
    /* verilator lint_off SYNCASYNCNET */
    input logic                                                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input kz_beat_t                                                             beat_i,
    input logic                                                                 beat_valid_i,
    input logic                                                                 beat_ready_o,
    input kz_beat_t                                                             beat_o,
    input logic                                                                 beat_valid_o,
    input logic                                                                 beat_ready_i,
    input logic                                                                 power_idle_o,
    input logic       [                    3:0]                                 bank_enable,
    input logic       [                    3:0]                                 lane_load,
    input logic                                                                 s2_lz_q,
    input kz_window_e                                                           s2_window_q,
    input logic       [                    1:0]                                 set_valid_q,
    input logic       [                    1:0][  STREAM_W-1:0]                 set_stream_q,
    input logic                                                                 s2_set,
    input logic       [           STREAM_W-1:0]                                 s2_stream,
    input logic                                                                 load_set,
    input logic       [                    3:0]                                 hist_load_wr,
    input logic                                                                 s1_swap,
    input logic                                                                 s1_new_frame,
    input logic                                                                 shadow_hit,
    input logic                                                                 load_done,
    input logic       [$clog2(OUT_DEPTH+1)-1:0]                                 out_count,
    input logic       [                    2:0]                                 out_push,
    input logic       [                    1:0]                                 out_pop,
    input logic                                                                 bundle_valid,
    input logic       [                    1:0]                                 bundle_match,
    input logic       [                    3:0]                                 ram_read,
    input logic       [                    3:0]                                 ram_write,
    input logic       [                    3:0][           1:0]                 hist_slot_valid,
    input logic       [                    3:0][           1:0]                 hist_push,
    input logic       [                    3:0][           1:0][BANK_BYTES-1:0] bank_compare,
    input logic       [                    3:0][           1:0][           7:0] bank_lane_byte,
    input logic       [                    3:0][BANK_BYTES-1:0]                 bank_lane_written,
    input logic       [                    3:0][BANK_BYTES-1:0]                 bank_lane_here
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned TRACK_DEPTH = 2048;  // LZSS bytes, passing entries and segments in flight
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH);
  localparam int unsigned HISTORY = 512;  // frame bytes kept per stream for the match check

  function automatic logic is_lzss(input kz_mode_e mode);
    return (mode == MODE_LZSS) || (mode == MODE_TS_LZSS);
  endfunction

  function automatic logic [BANKS-1:0] window_banks(input kz_window_e window);
    return BANKS'((1 << (1 << window)) - 1);
  endfunction

  logic take_in;
  logic take_out;

  assign take_in  = beat_valid_i && beat_ready_o;
  assign take_out = beat_valid_o && beat_ready_i;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // HANDSHAKES
  // ==========================================================================
  a_controls_known :
  assert property (!$isunknown(
      {beat_valid_i, beat_ready_o, beat_valid_o, power_idle_o, bank_enable}
  ))
  else $error("kz_cam: unknown control");

  a_in_held :
  assert property (beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(beat_i))
  else $error("kz_cam: input beat changed before it was taken");

  a_out_held :
  assert property (beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o))
  else $error("kz_cam: output beat changed before it was taken");

  a_out_known :
  assert property (beat_valid_o |-> !$isunknown(beat_o))
  else $error("kz_cam: unknown output beat");

  a_idle_empty :
  assert property (power_idle_o |-> !beat_valid_o)
  else $error("kz_cam: idle while a beat is out");

  // ==========================================================================
  // LINK FORMAT
  // ==========================================================================
  // Into the CAM a beat holds bytes of one record or segment, and only its
  // last beat may hold one byte.
  a_in_lanes :
  assert property (take_in |-> (beat_i.kind == BEAT_DATA) ? (beat_i.lane_valid inside {2'b01, 2'b11})
                                                          : (beat_i.lane_valid == 2'b00))
  else $error("kz_cam: input beat with lanes %b", beat_i.lane_valid);

  a_in_short_last :
  assert property (take_in && (beat_i.kind == BEAT_DATA) |->
                   beat_i.lane[0].rec_last == (beat_i.lane_valid == 2'b01))
  else
    $error(
        "kz_cam: one-byte beat that does not end its record, or a record end in lane 0 of a full beat"
    );

  a_in_first_lane0 :
  assert property (take_in && (beat_i.kind == BEAT_DATA) |-> !beat_i.lane[1].rec_first)
  else $error("kz_cam: record start in lane 1");

  a_out_lanes :
  assert property (take_out |-> (beat_o.kind == BEAT_DATA) ? (beat_o.lane_valid inside {2'b01, 2'b11})
                                                           : (beat_o.lane_valid == 2'b00))
  else $error("kz_cam: output beat with lanes %b", beat_o.lane_valid);

  // The upstream unit keeps an LZSS segment whole: nothing of another stream
  // and no OPEN or CLOSE arrives before its last byte.
  kz_mode_e [ STREAMS-1:0] mode_in_q;
  logic                    in_segment_q;
  logic     [STREAM_W-1:0] in_segment_stream_q;
  logic                    in_lz;
  logic                    in_last;

  assign in_lz   = (beat_i.kind == BEAT_DATA) && is_lzss(mode_in_q[beat_i.stream]);
  assign in_last = beat_i.lane_valid[1] ? beat_i.lane[1].rec_last : beat_i.lane[0].rec_last;

  a_segment_whole :
  assert property (take_in && in_segment_q |-> in_lz && (beat_i.stream == in_segment_stream_q))
  else $error("kz_cam: LZSS segment of stream %0d interrupted", in_segment_stream_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_in_q           <= '{default: MODE_RAW};
      in_segment_q        <= 1'b0;
      in_segment_stream_q <= '0;
    end else if (take_in) begin
      if (beat_i.kind == BEAT_OPEN) begin
        mode_in_q[beat_i.stream] <= beat_i.info.mode;
      end
      if (in_lz) begin
        in_segment_q        <= !in_last;
        in_segment_stream_q <= beat_i.stream;
      end
    end
  end

  // ==========================================================================
  // INPUT TRACKING
  // ==========================================================================
  // LZSS bytes are kept in input order, with the segment lengths, so that
  // every token is checked against the bytes it codes. Passing beats are
  // kept one entry per byte, and each with the count of LZSS bytes that came
  // in before it.
  typedef struct packed {
    kz_beat_kind_e       kind;
    logic [STREAM_W-1:0] stream;
    kz_frame_info_t      info;
    kz_lane_t            lane;
    logic [31:0]         bytes_before;
  } kz_cam_chk_pass_t;

  logic             [             7:0] in_byte_q    [TRACK_DEPTH];
  kz_cam_chk_pass_t                    pass_q       [TRACK_DEPTH];
  logic             [RECORD_LEN_W-1:0] segment_len_q[TRACK_DEPTH];
  logic             [            31:0] bytes_in_q;
  logic             [            31:0] pass_wr_q;
  logic             [            31:0] segment_wr_q;
  logic             [RECORD_LEN_W-1:0] segment_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bytes_in_q   <= '0;
      pass_wr_q    <= '0;
      segment_wr_q <= '0;
      segment_in_q <= '0;
    end else if (take_in) begin
      if (in_lz) begin
        in_byte_q[TRACK_W'(bytes_in_q)] <= beat_i.lane[0].data;
        if (beat_i.lane_valid[1]) begin
          in_byte_q[TRACK_W'(bytes_in_q+1)] <= beat_i.lane[1].data;
        end
        bytes_in_q <= bytes_in_q + (beat_i.lane_valid[1] ? 32'd2 : 32'd1);
        if (in_last) begin
          segment_len_q[TRACK_W'(segment_wr_q)] <= segment_in_q
                                                   + (beat_i.lane_valid[1] ? 9'd2 : 9'd1);
          segment_wr_q <= segment_wr_q + 1'b1;
          segment_in_q <= '0;
        end else begin
          segment_in_q <= segment_in_q + (beat_i.lane_valid[1] ? 9'd2 : 9'd1);
        end
      end else begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          if ((lane == 0) || beat_i.lane_valid[lane]) begin
            pass_q[TRACK_W'(pass_wr_q+lane)] <= '{
                kind: beat_i.kind,
                stream: beat_i.stream,
                info: beat_i.info,
                lane: beat_i.lane[lane],
                bytes_before: bytes_in_q
            };
          end
        end
        pass_wr_q <= pass_wr_q + (beat_i.lane_valid[1] ? 32'd2 : 32'd1);
      end
    end
  end

  // ==========================================================================
  // OUTPUT CHECKS
  // ==========================================================================
  // Each lane of an output beat is checked from the state that the lanes
  // before it leave, so two tokens of one beat are checked in order.
  logic       [            31:0]       pass_rd_q;
  logic       [            31:0]       segment_rd_q;
  logic       [            31:0]       bytes_out_q;
  logic       [RECORD_LEN_W-1:0]       segment_out_q;
  kz_mode_e   [     STREAMS-1:0]       mode_out_q;
  kz_window_e [     STREAMS-1:0]       window_out_q;
  logic       [     STREAMS-1:0][12:0] position_out_q;
  logic       [             7:0]       history_q      [STREAMS][HISTORY];

  logic                                out_token;
  logic       [            12:0]       position;
  logic       [             9:0]       window_bytes;

  assign out_token    = (beat_o.kind == BEAT_DATA) && is_lzss(mode_out_q[beat_o.stream]);
  assign position     = position_out_q[beat_o.stream];
  assign window_bytes = 10'(BANK_BYTES << window_out_q[beat_o.stream]);

  // Byte at frame position source of the output beat's stream, where first
  // is the frame position of the byte that bytes_out_q points at.
  function automatic logic [7:0] frame_byte(input logic [12:0] source, input logic [12:0] first,
                                            input logic [STREAM_W-1:0] stream);
    if (source >= first) begin
      return in_byte_q[TRACK_W'(bytes_out_q+32'(source-first))];
    end
    return history_q[stream][32'(source)&(HISTORY-1)];
  endfunction

  // Each lane of an output beat starts from the state that the lane before
  // it leaves, so two tokens of one beat are checked in order.
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic                                live;
    logic             [            31:0] pass_rd;
    logic             [            31:0] bytes_out;
    logic             [            31:0] segment_rd;
    logic             [RECORD_LEN_W-1:0] segment_out;
    logic             [            12:0] lane_position;
    logic             [            31:0] pass_rd_next;
    logic             [            31:0] bytes_out_next;
    logic             [            31:0] segment_rd_next;
    logic             [RECORD_LEN_W-1:0] segment_out_next;
    logic             [            12:0] position_next;
    logic             [             5:0] token_bytes;
    logic             [RECORD_LEN_W-1:0] segment_after;
    logic                                segment_known;
    logic             [RECORD_LEN_W-1:0] segment_len;
    logic                                pass_present;
    // Only lane 0 can meet an OPEN or CLOSE, so lane 1 reads no frame facts.
    /* verilator lint_off UNUSEDSIGNAL */
    kz_cam_chk_pass_t                    pass_head;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                                literal_wrong;
    logic                                match_wrong;
    kz_lane_t                            token;

    if (lane == 0) begin : g_start
      assign pass_rd       = pass_rd_q;
      assign bytes_out     = bytes_out_q;
      assign segment_rd    = segment_rd_q;
      assign segment_out   = segment_out_q;
      assign lane_position = position;
    end else begin : g_start
      assign pass_rd       = g_lane[lane-1].pass_rd_next;
      assign bytes_out     = g_lane[lane-1].bytes_out_next;
      assign segment_rd    = g_lane[lane-1].segment_rd_next;
      assign segment_out   = g_lane[lane-1].segment_out_next;
      assign lane_position = g_lane[lane-1].position_next;
    end

    assign live          = take_out && beat_o.lane_valid[lane];
    assign token         = beat_o.lane[lane];
    assign token_bytes   = token.is_match ? 6'(token.len_m3) + 6'd3 : 6'd1;
    assign segment_after = segment_out + RECORD_LEN_W'(token_bytes);
    // While the segment is still coming in, its bytes so far bound the token.
    assign segment_known = segment_rd != segment_wr_q;
    assign segment_len   = segment_known ? segment_len_q[TRACK_W'(segment_rd)] : segment_in_q;
    assign pass_present  = pass_rd != pass_wr_q;
    assign pass_head     = pass_q[TRACK_W'(pass_rd)];
    assign literal_wrong = !token.is_match && (token.data != in_byte_q[TRACK_W'(bytes_out)]);

    always_comb begin
      match_wrong = 1'b0;
      if (token.is_match) begin
        for (int unsigned offset = 0; offset < 34; offset++) begin
          if ((offset < 32'(token_bytes)) && (in_byte_q[TRACK_W'(bytes_out+offset)] != frame_byte(
                  lane_position + 13'(offset) - 13'(token.dist_m1) - 13'd1, position, beat_o.stream
              ))) begin
            match_wrong = 1'b1;
          end
        end
      end
    end

    always_comb begin
      pass_rd_next     = pass_rd;
      bytes_out_next   = bytes_out;
      segment_rd_next  = segment_rd;
      segment_out_next = segment_out;
      position_next    = lane_position;
      if (live && !out_token) begin
        pass_rd_next = pass_rd + 1'b1;
      end
      if (live && out_token) begin
        bytes_out_next   = bytes_out + 32'(token_bytes);
        position_next    = lane_position + 13'(token_bytes);
        segment_rd_next  = token.rec_last ? segment_rd + 1'b1 : segment_rd;
        segment_out_next = token.rec_last ? '0 : segment_after;
      end
    end

    a_pass_in_order :
    assert property (live && !out_token |-> pass_present && (beat_o.stream == pass_head.stream)
                     && (token == pass_head.lane))
    else $error("kz_cam: passing byte changed, out of order or never came in");

    a_no_token_lost :
    assert property (live && !out_token |-> bytes_out == pass_head.bytes_before)
    else
      $error(
          "kz_cam: tokens cover %0d bytes before a passing byte, %0d came in",
          bytes_out,
          pass_head.bytes_before
      );

    a_token_first :
    assert property (live && out_token |-> token.rec_first == (segment_out == '0))
    else $error("kz_cam: token rec_first does not mark a segment start");

    a_token_in_segment :
    assert property (live && out_token |-> segment_after <= segment_len)
    else $error("kz_cam: token runs past its segment end");

    a_token_last :
    assert property (live && out_token |-> token.rec_last
                     == (segment_known && (segment_after == segment_len)))
    else $error("kz_cam: token rec_last does not mark a segment end");

    a_token_covers :
    assert property (live && out_token |-> bytes_out + 32'(token_bytes) <= bytes_in_q)
    else $error("kz_cam: token covers bytes that never came in");

    a_literal_byte :
    assert property (live && out_token |-> !literal_wrong)
    else $error("kz_cam: literal %02h is not the input byte in its place", token.data);

    a_match_bytes :
    assert property (live && out_token |-> !match_wrong)
    else
      $error(
          "kz_cam: match of distance %0d and length %0d does not repeat the window",
          token.dist_m1 + 1,
          token.len_m3 + 3
      );

    a_literal_clean :
    assert property (live && out_token && !token.is_match |-> token.dist_m1 == '0
                     && token.len_m3 == '0)
    else $error("kz_cam: literal with match fields");

    a_match_clean :
    assert property (live && out_token && token.is_match |-> token.data == '0)
    else $error("kz_cam: match with literal data");

    a_distance_window :
    assert property (live && out_token && token.is_match |-> 10'(token.dist_m1) < window_bytes)
    else $error("kz_cam: distance %0d over the window", token.dist_m1 + 1);

    a_distance_position :
    assert property (live && out_token && token.is_match |-> 13'(token.dist_m1) < lane_position)
    else
      $error(
          "kz_cam: distance %0d reaches before the frame at position %0d",
          token.dist_m1 + 1,
          lane_position
      );
  end

  // OPEN and CLOSE leave alone and carry their frame facts.
  a_info_in_order :
  assert property (take_out && (beat_o.kind != BEAT_DATA) |-> g_lane[0].pass_present
                   && (beat_o.kind == g_lane[0].pass_head.kind)
                   && (beat_o.info == g_lane[0].pass_head.info))
  else $error("kz_cam: OPEN or CLOSE changed, out of order or never came in");

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_rd_q      <= '0;
      segment_rd_q   <= '0;
      bytes_out_q    <= '0;
      segment_out_q  <= '0;
      mode_out_q     <= '{default: MODE_RAW};
      window_out_q   <= '{default: WINDOW_128};
      position_out_q <= '0;
    end else if (take_out) begin
      pass_rd_q     <= g_lane[1].pass_rd_next + ((beat_o.kind != BEAT_DATA) ? 32'd1 : 32'd0);
      segment_rd_q  <= g_lane[1].segment_rd_next;
      bytes_out_q   <= g_lane[1].bytes_out_next;
      segment_out_q <= g_lane[1].segment_out_next;
      if (out_token) begin
        position_out_q[beat_o.stream] <= g_lane[1].position_next;
      end
      if (beat_o.kind == BEAT_OPEN) begin
        mode_out_q[beat_o.stream]     <= beat_o.info.mode;
        window_out_q[beat_o.stream]   <= beat_o.info.window;
        position_out_q[beat_o.stream] <= '0;
      end
    end
  end

  // Frame bytes of every stream, as the tokens cover them
  always_ff @(posedge clk_i) begin
    if (take_out && out_token) begin
      if (beat_o.lane_valid[0]) begin
        for (int unsigned offset = 0; offset < 34; offset++) begin
          if (offset < 32'(g_lane[0].token_bytes)) begin
            history_q[beat_o.stream][32'(g_lane[0].lane_position+13'(offset))&(HISTORY-1)] <=
                in_byte_q[TRACK_W'(g_lane[0].bytes_out+offset)];
          end
        end
      end
      if (beat_o.lane_valid[1]) begin
        for (int unsigned offset = 0; offset < 34; offset++) begin
          if (offset < 32'(g_lane[1].token_bytes)) begin
            history_q[beat_o.stream][32'(g_lane[1].lane_position+13'(offset))&(HISTORY-1)] <=
                in_byte_q[TRACK_W'(g_lane[1].bytes_out+offset)];
          end
        end
      end
    end
  end

  // ==========================================================================
  // BUNDLES AND QUEUES
  // ==========================================================================
  a_one_match :
  assert property (bundle_valid |-> bundle_match != 2'b11)
  else $error("kz_cam: two matches decided by one beat");

  a_queue_in_range :
  assert property (32'(out_count) <= OUT_DEPTH)
  else $error("kz_cam: output queue over its depth");

  a_queue_no_overflow :
  assert property (32'(out_count) + 32'(out_push) <= OUT_DEPTH + 32'(out_pop))
  else $error("kz_cam: %0d entries pushed into a queue holding %0d", out_push, out_count);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_hist_slots
    a_hist_no_overflow :
    assert property (32'($countones(
        hist_slot_valid[bank]
    )) - 32'(hist_slot_valid[bank][0]) + 32'($countones(
        hist_push[bank]
    )) <= 2)
    else $error("kz_cam: history write slots of bank %0d overflow", bank);
  end

  // ==========================================================================
  // BANKS AND WINDOW SETS
  // ==========================================================================
  logic [BANKS-1:0] s2_banks;

  assign s2_banks = window_banks(s2_window_q);

  a_banks_in_window :
  assert property ((bank_enable & ~(s2_lz_q ? s2_banks : '0)) == '0)
  else $error("kz_cam: bank enabled outside the window, enables %b", bank_enable);

  a_bank_128 :
  assert property (s2_lz_q && (s2_window_q == WINDOW_128) |-> bank_enable == 4'b0001)
  else $error("kz_cam: window 128 with enables %b", bank_enable);

  a_lane_before_compare :
  assert property (1'b1 |=> bank_enable == $past(lane_load))
  else $error("kz_cam: compare lane loaded without a compare");

  // A gated bank keeps both lanes' comparator inputs and its compare
  // registers still. Its compare registers may clear once, on the first beat
  // that compares without the bank.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_gated
    a_gated_lanes_still :
    assert property (!bank_enable[bank] |-> $stable(
        bank_lane_byte[bank]
    ) && $stable(
        bank_lane_written[bank]
    ) && $stable(
        bank_lane_here[bank]
    ))
    else $error("kz_cam: comparator inputs of gated bank %0d moved", bank);

    a_gated_compare_still :
    assert property (!$past(
        bank_enable[bank]
    ) |-> $stable(
        bank_compare[bank]
    ) || (($past(
        s2_lz_q
    )) && (bank_compare[bank] == '0)))
    else $error("kz_cam: compare registers of gated bank %0d moved", bank);

    a_outside_compare_clear :
    assert property (s2_lz_q && !s2_banks[bank] |=> bank_compare[bank] == '0)
    else $error("kz_cam: compare registers of bank %0d outside the window not clear", bank);
  end

  a_sets_distinct :
  assert property (set_valid_q == 2'b11 |-> set_stream_q[0] != set_stream_q[1])
  else $error("kz_cam: both window sets hold stream %0d", set_stream_q[0]);

  a_set_holds_stream :
  assert property (s2_lz_q |-> set_valid_q[s2_set] && (set_stream_q[s2_set] == s2_stream))
  else $error("kz_cam: byte of stream %0d compared against another stream's window", s2_stream);

  a_load_shadow_only :
  assert property (s2_lz_q && (hist_load_wr != '0) |-> load_set != s2_set)
  else $error("kz_cam: history loaded into the set being coded");

  a_swap_loaded :
  assert property (s1_swap |-> s1_new_frame || (shadow_hit && load_done))
  else $error("kz_cam: window sets swapped before the history was loaded");

  a_ram_one_access :
  assert property ((ram_read & ram_write) == '0)
  else $error("kz_cam: history RAM read and written in one cycle, banks %b", ram_read & ram_write);

endmodule

bind kz_cam kz_cam_chk #(
    .BANK_BYTES(BANK_BYTES),
    .OUT_DEPTH (OUT_DEPTH)
) u_cam_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .beat_i(beat_i),
    .beat_valid_i(beat_valid_i),
    .beat_ready_o(beat_ready_o),
    .beat_o(beat_o),
    .beat_valid_o(beat_valid_o),
    .beat_ready_i(beat_ready_i),
    .power_idle_o(power_idle_o),
    .bank_enable(bank_enable),
    .lane_load(lane_load),
    .s2_lz_q(s2_lz_q),
    .s2_window_q(s2_window_q),
    .set_valid_q(set_valid_q),
    .set_stream_q(set_stream_q),
    .s2_set(g_bank[0].u_bank.lane_set_q),
    .s2_stream(s2_beat_q.stream),
    .load_set(load_set),
    .hist_load_wr(hist_load_wr),
    .s1_swap(s1_swap),
    .s1_new_frame(s1_new_frame),
    .shadow_hit(shadow_hit),
    .load_done(load_done),
    .out_count(out_count),
    .out_push(u_out.slot_count),
    .out_pop(u_out.pop_count[1:0]),
    .bundle_valid(s3_lz_q),
    .bundle_match(s3_tokens.match),
    .ram_read(u_hist.ram_read),
    .ram_write(u_hist.ram_write),
    .hist_slot_valid(u_hist.slot_valid_q),
    .hist_push({
      u_hist.g_slots[3].push_flushed,
      u_hist.g_slots[3].push_closed,
      u_hist.g_slots[2].push_flushed,
      u_hist.g_slots[2].push_closed,
      u_hist.g_slots[1].push_flushed,
      u_hist.g_slots[1].push_closed,
      u_hist.g_slots[0].push_flushed,
      u_hist.g_slots[0].push_closed
    }),
    .bank_compare(bank_compare),
    .bank_lane_byte({
      g_bank[3].u_bank.lane_byte_q,
      g_bank[2].u_bank.lane_byte_q,
      g_bank[1].u_bank.lane_byte_q,
      g_bank[0].u_bank.lane_byte_q
    }),
    .bank_lane_written({
      g_bank[3].u_bank.lane_written_q,
      g_bank[2].u_bank.lane_written_q,
      g_bank[1].u_bank.lane_written_q,
      g_bank[0].u_bank.lane_written_q
    }),
    .bank_lane_here({
      g_bank[3].u_bank.lane_here_q,
      g_bank[2].u_bank.lane_here_q,
      g_bank[1].u_bank.lane_here_q,
      g_bank[0].u_bank.lane_here_q
    })
);
