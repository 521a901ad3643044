// Assertions of the decompressor handshakes, hot-tier reads and word buffer.
module kz_decomp_chk
  import kz_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              req_valid_i,
    input kz_dec_req_t       req_i,
    input logic              req_ready_o,
    input logic              out_valid_o,
    input logic        [7:0] out_data_o,
    input logic              out_error_o,
    input logic              out_ready_i,
    input logic              hot_rd_valid_o,
    input kz_hot_rd_t        hot_rd_o,
    input logic              hot_rd_ready_i,
    input logic              hot_rdata_valid_i,
    input logic              job_valid_q,
    input logic              job_error_q,
    input logic        [2:0] buf_count_q,
    input logic        [2:0] credit_q,
    input logic              buf_push
);

  localparam int unsigned BUF_DEPTH = 4;

  // ==========================================================================
  // HANDSHAKES
  // ==========================================================================
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("kz_decomp: request changed before it was taken");

  a_req_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> req_i.count != '0)
  else $error("kz_decomp: request of zero bytes");

  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      {out_data_o, out_error_o}
  ))
  else $error("kz_decomp: output byte changed before it was taken");

  a_out_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> job_valid_q)
  else $error("kz_decomp: output outside a request");

  a_error_data_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_error_o |-> out_data_o == 8'h00)
  else $error("kz_decomp: error byte with data");

  // ==========================================================================
  // HOT-TIER READS
  // ==========================================================================
  a_rd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hot_rd_valid_o && !hot_rd_ready_i |=> hot_rd_valid_o && $stable(
      hot_rd_o
  ))
  else $error("kz_decomp: hot read changed before grant");

  a_rdata_after_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hot_rdata_valid_i == $past(
      hot_rd_valid_o && hot_rd_ready_i
  ))
  else $error("kz_decomp: read data not one cycle after the grant");

  // ==========================================================================
  // WORD BUFFER
  // ==========================================================================
  a_buffer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    buf_count_q <= credit_q && credit_q <= 3'(BUF_DEPTH))
  else $error("kz_decomp: buffer %0d words with %0d credits", buf_count_q, credit_q);

  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_push |-> buf_count_q != 3'(BUF_DEPTH))
  else $error("kz_decomp: buffer push while full");

  a_error_no_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_error_o |-> !job_error_q && buf_count_q != '0)
  else $error("kz_decomp: data byte without a buffered word");

endmodule

bind kz_decomp kz_decomp_chk u_decomp_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .req_valid_i      (req_valid_i),
    .req_i            (req_i),
    .req_ready_o      (req_ready_o),
    .out_valid_o      (out_valid_o),
    .out_data_o       (out_data_o),
    .out_error_o      (out_error_o),
    .out_ready_i      (out_ready_i),
    .hot_rd_valid_o   (hot_rd_valid_o),
    .hot_rd_o         (hot_rd_o),
    .hot_rd_ready_i   (hot_rd_ready_i),
    .hot_rdata_valid_i(hot_rdata_valid_i),
    .job_valid_q      (job_valid_q),
    .job_error_q      (job_error_q),
    .buf_count_q      (buf_count_q),
    .credit_q         (credit_q),
    .buf_push         (buf_push)
);
