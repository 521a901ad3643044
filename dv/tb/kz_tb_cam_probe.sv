module kz_tb_cam_probe #(
    parameter int unsigned BANKS = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [BANKS-1:0]           bank_enable_i,
    input kz_pkg::kz_beat_t           beat_i,
    input logic                       beat_take_i,
    input logic                       bundle_valid_i,
    input kz_cam_pkg::kz_cam_tokens_t bundle_i,
    input logic                       lane0_alive_i,  // the pending token ran through lane 0
    input logic                       lane1_stop_i,   // the match stopped in lane 1
    input logic                       queue_full_i
);
  import kz_pkg::*;
  import kz_tb_pkg::*;

  // LANES AND BUNDLES
  covergroup match_end_lane_cg with function sample (bit end_lane);
    lane: coverpoint end_lane {bins lane0 = {0}; bins lane1 = {1};}
  endgroup

  covergroup bundle_tokens_cg with function sample (int unsigned tokens);
    count: coverpoint tokens {bins none = {0}; bins one = {1}; bins two = {2}; bins three = {3};
                              bins four = {4};}
  endgroup

  covergroup literal_before_match_cg with function sample (bit literal_first);
    order: coverpoint literal_first {bins literal_then_match = {1};}
  endgroup

  covergroup short_beat_cg with function sample (bit [1:0] lanes, bit [1:0] beat_mode);
    lanes: coverpoint lanes {bins one_byte = {2'b01}; bins two_bytes = {2'b11};}
    mode: coverpoint beat_mode {bins raw = {0}; bins lzss = {1}; bins ts = {2}; bins ts_lzss = {3};}
    lanes_mode: cross lanes, mode;
  endgroup

  covergroup record_end_lane_cg with function sample (bit end_lane, bit [1:0] beat_mode);
    lane: coverpoint end_lane {bins lane0 = {0}; bins lane1 = {1};}
    mode: coverpoint beat_mode {bins raw = {0}; bins lzss = {1}; bins ts = {2}; bins ts_lzss = {3};}
    lane_mode: cross lane, mode;
  endgroup

  // QUEUE
  covergroup queue_full_cg with function sample (bit full);
    full: coverpoint full {bins waits = {1};}
  endgroup

  match_end_lane_cg       match_end_lane = new();
  bundle_tokens_cg        bundle_tokens = new();
  literal_before_match_cg literal_before_match = new();
  short_beat_cg           short_beat = new();
  record_end_lane_cg      record_end_lane = new();
  queue_full_cg           queue_full = new();

  kz_mode_e stream_mode[kz_pkg::STREAMS];

  initial stream_mode = '{default: MODE_RAW};

  // A match that ends in lane 0 of its beat either died there (its last
  // byte is lane 1 of the beat before) or stopped there.
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      cam_count(BANKS, $countones(bank_enable_i), $isunknown(bank_enable_i));

      if (bundle_valid_i === 1'b1) begin
        bundle_tokens.sample($countones(bundle_i.lit) + $countones(bundle_i.match));
        if (bundle_i.match[0]) match_end_lane.sample(!lane0_alive_i);
        if (bundle_i.match[1]) match_end_lane.sample(lane1_stop_i);
        if (bundle_i.match != '0) literal_before_match.sample(bundle_i.lit[0]);
      end

      if (beat_take_i === 1'b1) begin
        if (beat_i.kind == BEAT_OPEN) stream_mode[beat_i.stream] = beat_i.info.mode;
        if (beat_i.kind == BEAT_DATA) begin
          short_beat.sample(beat_i.lane_valid, stream_mode[beat_i.stream]);
          if (beat_i.lane[0].rec_last) record_end_lane.sample(1'b0, stream_mode[beat_i.stream]);
          if (beat_i.lane_valid[1] && beat_i.lane[1].rec_last)
            record_end_lane.sample(1'b1, stream_mode[beat_i.stream]);
        end
      end

      if (queue_full_i === 1'b1) queue_full.sample(1'b1);
    end
  end

endmodule

// The CAM is built in a later change than this testbench, so the bind may find no target.
bind kz_cam kz_tb_cam_probe u_tb_cam_probe (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .bank_enable_i (bank_enable),
    .beat_i        (beat_i),
    .beat_take_i   (beat_valid_i && beat_ready_o),
    .bundle_valid_i(s3_lz_q),
    .bundle_i      (s3_tokens),
    .lane0_alive_i (u_match.run0_any),
    .lane1_stop_i  (u_match.pe_choice_o),
    .queue_full_i  (s1_valid_q && s1_ready && !credit_ok)
);
