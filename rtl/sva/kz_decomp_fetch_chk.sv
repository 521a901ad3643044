// Assertions of the decompressor's hot-tier reads, word buffer and payload bytes.
module kz_decomp_fetch_chk
  import kz_pkg::*;
  import kz_decomp_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    hot_rd_valid_o,
    input kz_hot_rd_t              hot_rd_o,
    input logic                    hot_rd_ready_i,
    input logic                    hot_rdata_valid_i,
    input logic                    stage_rdata_valid,
    input logic       [TAKE_W-1:0] take_i,
    input logic       [TAKE_W-1:0] avail_o,
    input logic       [TAKE_W-1:0] left_o,
    input logic       [       2:0] buf_count_q,
    input logic       [       2:0] credit_q,
    input logic                    buf_push,
    input logic                    flush_i,
    input logic                    hdr_valid_o
);

  localparam int unsigned BUF_DEPTH = 4;

  // ==========================================================================
  // HOT-TIER READS
  // ==========================================================================
  a_rd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hot_rd_valid_o && !hot_rd_ready_i |=> hot_rd_valid_o && $stable(
      hot_rd_o
  ))
  else $error("kz_decomp: hot read changed before grant");

  a_one_landing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(hot_rdata_valid_i && stage_rdata_valid))
  else $error("kz_decomp: hot and staging data in one cycle");

  a_rdata_after_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hot_rdata_valid_i == $past(
      hot_rd_valid_o && hot_rd_ready_i
  ))
  else $error("kz_decomp: read data not one cycle after the grant");

  // ==========================================================================
  // WORD BUFFER AND BYTES
  // ==========================================================================
  a_buffer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    buf_count_q <= credit_q && credit_q <= 3'(BUF_DEPTH))
  else $error("kz_decomp: buffer %0d words with %0d credits", buf_count_q, credit_q);

  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_push |-> buf_count_q != 3'(BUF_DEPTH))
  else $error("kz_decomp: buffer push while full");

  a_take_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i <= avail_o)
  else $error("kz_decomp: %0d payload bytes taken with %0d at hand", take_i, avail_o);

  a_avail_in_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni) avail_o <= left_o)
  else $error("kz_decomp: bytes offered past the payload end");

  // No decode starts while a header word lands, so a header word never
  // meets a flush.
  a_no_header_at_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(flush_i && hdr_valid_o))
  else $error("kz_decomp: header word landed in a flush cycle");

endmodule

bind kz_decomp_fetch kz_decomp_fetch_chk u_fetch_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .hot_rd_valid_o   (hot_rd_valid_o),
    .hot_rd_o         (hot_rd_o),
    .hot_rd_ready_i   (hot_rd_ready_i),
    .hot_rdata_valid_i(hot_rdata_valid_i),
    .stage_rdata_valid(stage_rdata_valid),
    .take_i           (take_i),
    .avail_o          (avail_o),
    .left_o           (left_o),
    .buf_count_q      (buf_count_q),
    .credit_q         (credit_q),
    .buf_push         (buf_push),
    .flush_i          (flush_i),
    .hdr_valid_o      (hdr_valid_o)
);
