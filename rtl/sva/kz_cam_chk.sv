// Assertions of the CAM match finder.
module kz_cam_chk
  import kz_pkg::*;
#(
    parameter int unsigned BANK_BYTES = 128,
    parameter int unsigned OUT_DEPTH  = 12
) (
    input logic                                               clk_i,
    // The reset is sampled by disable iff here and is asynchronous in the design.
    /* verilator lint_off SYNCASYNCNET */
    input logic                                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input kz_beat_t                                           beat_i,
    input logic                                               beat_valid_i,
    input logic                                               beat_ready_o,
    input kz_beat_t                                           beat_o,
    input logic                                               beat_valid_o,
    input logic                                               beat_ready_i,
    input logic                                               power_idle_o,
    input logic       [                    3:0]               bank_enable,
    input logic       [                    3:0]               lane_load,
    input logic                                               s2_lz_q,
    input kz_window_e                                         s2_window_q,
    input logic       [                    1:0]               set_valid_q,
    input logic       [                    1:0][STREAM_W-1:0] set_stream_q,
    input logic                                               s2_set_q,
    input logic       [           STREAM_W-1:0]               s2_stream,
    input logic                                               load_set,
    input logic       [                    3:0]               hist_load_wr,
    input logic                                               s1_swap,
    input logic                                               s1_new_frame,
    input logic                                               shadow_hit,
    input logic                                               load_done,
    input logic       [$clog2(OUT_DEPTH+1)-1:0]               out_count,
    input logic       [                    3:0]               ram_read,
    input logic       [                    3:0]               ram_write
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned TRACK_DEPTH = 64;  // beats and segments in flight
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH);

  function automatic logic is_lzss(input kz_mode_e mode);
    return (mode == MODE_LZSS) || (mode == MODE_TS_LZSS);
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

  a_queue_in_range :
  assert property (32'(out_count) <= OUT_DEPTH)
  else $error("kz_cam: output queue over its depth");

  a_idle_empty :
  assert property (power_idle_o |-> !beat_valid_o)
  else $error("kz_cam: idle while a beat is out");

  // ==========================================================================
  // INPUT FORMAT
  // ==========================================================================
  // The upstream unit keeps an LZSS segment whole: nothing of another stream
  // and no OPEN or CLOSE arrives before its last byte.
  kz_mode_e [ STREAMS-1:0] mode_in_q;
  logic                    in_segment_q;
  logic     [STREAM_W-1:0] in_segment_stream_q;
  logic                    in_lz;

  assign in_lz = (beat_i.kind == BEAT_DATA) && is_lzss(mode_in_q[beat_i.stream]);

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
        in_segment_q        <= !beat_i.rec_last;
        in_segment_stream_q <= beat_i.stream;
      end
    end
  end

  // ==========================================================================
  // BYTES AND TOKENS
  // ==========================================================================
  // Passing beats leave unchanged and in order, and when one leaves, tokens
  // have covered exactly the LZSS bytes that came in before it. Segment
  // lengths are kept in input order, so that every token is checked against
  // the segment it codes.
  kz_beat_t                            pass_beat_q    [TRACK_DEPTH];
  logic       [            31:0]       pass_bytes_q   [TRACK_DEPTH];
  logic       [RECORD_LEN_W-1:0]       segment_len_q  [TRACK_DEPTH];
  logic       [     TRACK_W-1:0]       pass_wr_q;
  logic       [     TRACK_W-1:0]       pass_rd_q;
  logic       [     TRACK_W-1:0]       segment_wr_q;
  logic       [     TRACK_W-1:0]       segment_rd_q;
  logic       [            31:0]       bytes_in_q;
  logic       [            31:0]       bytes_out_q;
  logic       [RECORD_LEN_W-1:0]       segment_in_q;
  logic       [RECORD_LEN_W-1:0]       segment_out_q;
  kz_mode_e   [     STREAMS-1:0]       mode_out_q;
  kz_window_e [     STREAMS-1:0]       window_out_q;
  logic       [     STREAMS-1:0][12:0] position_out_q;

  logic                                out_token;
  logic       [             5:0]       token_bytes;
  logic       [RECORD_LEN_W-1:0]       segment_after;
  logic       [            12:0]       position;
  logic       [             9:0]       window_bytes;

  assign out_token     = (beat_o.kind == BEAT_DATA) && is_lzss(mode_out_q[beat_o.stream]);
  assign token_bytes   = beat_o.is_match ? 6'(beat_o.len_m3) + 6'd3 : 6'd1;
  assign segment_after = segment_out_q + RECORD_LEN_W'(token_bytes);
  assign position      = position_out_q[beat_o.stream];
  assign window_bytes  = 10'(BANK_BYTES << window_out_q[beat_o.stream]);

  a_pass_in_order :
  assert property (take_out && !out_token |-> beat_o == pass_beat_q[pass_rd_q])
  else $error("kz_cam: passing beat changed or out of order");

  a_no_token_lost :
  assert property (take_out && !out_token |-> bytes_out_q == pass_bytes_q[pass_rd_q])
  else
    $error(
        "kz_cam: tokens cover %0d bytes before a passing beat, %0d came in",
        bytes_out_q,
        pass_bytes_q[pass_rd_q]
    );

  a_no_extra_beat :
  assert property (take_out && !out_token |-> pass_rd_q != pass_wr_q)
  else $error("kz_cam: passing beat that never came in");

  a_token_first :
  assert property (take_out && out_token |-> beat_o.rec_first == (segment_out_q == '0))
  else $error("kz_cam: token rec_first does not mark a segment start");

  // While the segment is still coming in, its bytes so far bound the token.
  logic                    segment_known;
  logic [RECORD_LEN_W-1:0] segment_len;

  assign segment_known = segment_rd_q != segment_wr_q;
  assign segment_len   = segment_known ? segment_len_q[segment_rd_q] : segment_in_q;

  a_token_in_segment :
  assert property (take_out && out_token |-> segment_after <= segment_len)
  else $error("kz_cam: token runs past its segment end");

  a_token_last :
  assert property (take_out && out_token
                   |-> beat_o.rec_last == (segment_known && (segment_after == segment_len)))
  else $error("kz_cam: token rec_last does not mark a segment end");

  a_literal_clean :
  assert property (take_out && out_token && !beat_o.is_match |-> beat_o.dist_m1 == '0
                   && beat_o.len_m3 == '0)
  else $error("kz_cam: literal with match fields");

  a_match_clean :
  assert property (take_out && out_token && beat_o.is_match |-> beat_o.data == '0)
  else $error("kz_cam: match with literal data");

  a_distance_window :
  assert property (take_out && out_token && beat_o.is_match |-> 10'(beat_o.dist_m1) < window_bytes)
  else $error("kz_cam: distance %0d over the window", beat_o.dist_m1 + 1);

  a_distance_position :
  assert property (take_out && out_token && beat_o.is_match |-> 13'(beat_o.dist_m1) < position)
  else
    $error(
        "kz_cam: distance %0d reaches before the frame at position %0d",
        beat_o.dist_m1 + 1,
        position
    );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_wr_q    <= '0;
      segment_wr_q <= '0;
      bytes_in_q   <= '0;
      segment_in_q <= '0;
    end else if (take_in) begin
      if (in_lz) begin
        bytes_in_q   <= bytes_in_q + 1'b1;
        segment_in_q <= beat_i.rec_last ? '0 : segment_in_q + 1'b1;
        if (beat_i.rec_last) begin
          segment_len_q[segment_wr_q] <= segment_in_q + 1'b1;
          segment_wr_q                <= segment_wr_q + 1'b1;
        end
      end else begin
        pass_beat_q[pass_wr_q]  <= beat_i;
        pass_bytes_q[pass_wr_q] <= bytes_in_q;
        pass_wr_q               <= pass_wr_q + 1'b1;
      end
    end
  end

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
      if (out_token) begin
        bytes_out_q                   <= bytes_out_q + 32'(token_bytes);
        position_out_q[beat_o.stream] <= position + 13'(token_bytes);
        if (beat_o.rec_last) begin
          segment_out_q <= '0;
          segment_rd_q  <= segment_rd_q + 1'b1;
        end else begin
          segment_out_q <= segment_after;
        end
      end else begin
        pass_rd_q <= pass_rd_q + 1'b1;
        if (beat_o.kind == BEAT_OPEN) begin
          mode_out_q[beat_o.stream]     <= beat_o.info.mode;
          window_out_q[beat_o.stream]   <= beat_o.info.window;
          position_out_q[beat_o.stream] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // BANKS AND WINDOW SETS
  // ==========================================================================
  logic [BANKS-1:0] window_banks;

  assign window_banks = BANKS'((1 << (1 << s2_window_q)) - 1);

  a_banks_in_window :
  assert property ((bank_enable & ~(s2_lz_q ? window_banks : '0)) == '0)
  else $error("kz_cam: bank enabled outside the window, enables %b", bank_enable);

  a_bank_128 :
  assert property (s2_lz_q && (s2_window_q == WINDOW_128) |-> bank_enable == 4'b0001)
  else $error("kz_cam: window 128 with enables %b", bank_enable);

  a_lane_before_compare :
  assert property (1'b1 |=> bank_enable == $past(lane_load))
  else $error("kz_cam: compare lane loaded without a compare");

  a_sets_distinct :
  assert property (set_valid_q == 2'b11 |-> set_stream_q[0] != set_stream_q[1])
  else $error("kz_cam: both window sets hold stream %0d", set_stream_q[0]);

  a_set_holds_stream :
  assert property (s2_lz_q |-> set_valid_q[s2_set_q] && (set_stream_q[s2_set_q] == s2_stream))
  else $error("kz_cam: byte of stream %0d compared against another stream's window", s2_stream);

  a_load_shadow_only :
  assert property (s2_lz_q && (hist_load_wr != '0) |-> load_set != s2_set_q)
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
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .beat_i      (beat_i),
    .beat_valid_i(beat_valid_i),
    .beat_ready_o(beat_ready_o),
    .beat_o      (beat_o),
    .beat_valid_o(beat_valid_o),
    .beat_ready_i(beat_ready_i),
    .power_idle_o(power_idle_o),
    .bank_enable (bank_enable),
    .lane_load   (lane_load),
    .s2_lz_q     (s2_lz_q),
    .s2_window_q (s2_window_q),
    .set_valid_q (set_valid_q),
    .set_stream_q(set_stream_q),
    .s2_set_q    (s2_set_q),
    .s2_stream   (s2_beat_q.stream),
    .load_set    (load_set),
    .hist_load_wr(hist_load_wr),
    .s1_swap     (s1_swap),
    .s1_new_frame(s1_new_frame),
    .shadow_hit  (shadow_hit),
    .load_done   (load_done),
    .out_count   (out_count),
    .ram_read    (u_hist.ram_read),
    .ram_write   (u_hist.ram_write)
);
