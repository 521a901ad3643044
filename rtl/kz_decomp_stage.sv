// Decompressor staging client: buffer request, answer and hold of a staged frame.
module kz_decomp_stage
  import kz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic          ask_i,     // a restart of a staged frame
    input logic          load_i,    // the waiting request may be copied
    input kz_stage_req_t pend_i,
    input logic          release_i, // another restart or an event of the tagged frame

    output logic go_o,    // a good answer came last cycle
    output logic fail_o,  // an error answer came last cycle
    output logic buf_o,
    output logic wait_o,  // asked and not yet answered
    output logic busy_o,

    output logic                           req_valid_o,
    output kz_stage_req_t                  req_o,
    input  logic                           req_ready_i,
    input  logic                           rsp_valid_i,
    input  logic                           rsp_error_i,
    input  logic                           rsp_buf_i,
    output logic          [STAGE_BUFS-1:0] hold_o
);

  logic          req_valid_q;
  kz_stage_req_t req_q;
  logic          wait_q;
  logic          go_q;
  logic          fail_q;
  logic          buf_q;
  logic          hold_q;
  logic          answer;
  logic          answer_good;
  logic          hold_en;

  assign answer = rsp_valid_i && wait_q;
  assign answer_good = answer && !rsp_error_i;

  // REQUEST
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (ask_i || req_ready_i) begin
      req_valid_q <= ask_i;
    end
  end

  // The request follows the waiting one, so its load is decided by registers
  // alone and holds the request of the asking cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (load_i) begin
      req_q <= pend_i;
    end
  end

  // ANSWER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= 1'b0;
    end else if (ask_i || answer) begin
      wait_q <= ask_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_q   <= 1'b0;
      fail_q <= 1'b0;
    end else if (answer || go_q || fail_q) begin
      go_q   <= answer_good;
      fail_q <= answer && rsp_error_i;
    end
  end

  // HOLD
  assign hold_en = answer_good || release_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      buf_q  <= 1'b0;
    end else if (hold_en) begin
      hold_q <= answer_good;
      buf_q  <= answer ? rsp_buf_i : buf_q;
    end
  end

  always_comb begin
    hold_o = '0;
    hold_o[buf_q] = hold_q;
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;
  assign go_o = go_q;
  assign fail_o = fail_q;
  assign buf_o = buf_q;
  assign wait_o = wait_q;
  assign busy_o = req_valid_q || wait_q || go_q || fail_q;

endmodule
