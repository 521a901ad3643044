module kz_tb_build_probe (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    step_i,
    input kz_pkg::kz_beat_kind_e   kind_i,
    input logic              [1:0] lane_valid_i,
    input logic              [1:0] lane_match_i,
    input logic                    lzss_i,
    input logic              [2:0] tokens_i
);

  // Two-token beats of LZSS frames by the group place of lane 0. Place 6
  // ends a group with lane 1, and place 7 ends it between the lanes.
  covergroup build_lane_cg with function sample (int unsigned place, bit [1:0] match_lanes);
    place_cp: coverpoint place {
      bins inside_group = {[0 : 5]};
      bins ends_at_lane1 = {6};
      bins ends_at_lane0 = {7};
    }
    match_cp: coverpoint match_lanes {
      bins literals = {2'b00};
      bins match_lane0 = {2'b01};
      bins match_lane1 = {2'b10};
      bins match_both = {2'b11};
    }
    place_match: cross place_cp, match_cp;
  endgroup

  // One-lane beats by the group place of their token
  covergroup build_single_cg with function sample (int unsigned place, bit is_match);
    place_cp: coverpoint place {
      bins places[] = {[0 : 7]};
    }
    match_cp: coverpoint is_match {
      bins literal = {0};
      bins match = {1};
    }
  endgroup

  build_lane_cg   lane_cg = new();
  build_single_cg single_cg = new();

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && step_i === 1'b1 && kind_i == kz_pkg::BEAT_DATA && lzss_i === 1'b1) begin
      if (lane_valid_i == 2'b11) lane_cg.sample(int'(tokens_i), lane_match_i);
      if (lane_valid_i == 2'b01) single_cg.sample(int'(tokens_i), lane_match_i[0]);
    end
  end

endmodule

bind kz_frame_build kz_tb_build_probe u_tb_build_probe (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .step_i      (beat_step),
    .kind_i      (beat_q.kind),
    .lane_valid_i(beat_q.lane_valid),
    .lane_match_i({beat_q.lane[1].is_match, beat_q.lane[0].is_match}),
    .lzss_i      (ctx_cur.lzss),
    .tokens_i    (ctx_cur.tokens)
);
