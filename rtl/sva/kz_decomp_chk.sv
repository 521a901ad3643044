// Assertions of the decompressor handshakes, resume rules and error bytes.
module kz_decomp_chk
  import kz_pkg::*;
  import kz_decomp_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             req_valid_i,
    input kz_dec_req_t                      req_i,
    input logic                             req_ready_o,
    input logic                             out_valid_o,
    input logic          [             7:0] out_data_o,
    input logic                             out_error_o,
    input logic                             out_ready_i,
    input logic                             job_valid_q,
    input logic                             job_error_q,
    input logic                             job_start,
    input logic                             hdr_go_q,
    input logic                             job_seek,
    input logic                             job_rewind,
    input logic                             tag_match,
    input logic                             tag_raw,
    input logic          [    OFFSET_W-1:0] pend_offset,
    input logic          [   RAW_LEN_W-1:0] tag_next_q,
    input logic          [   RAW_LEN_W-1:0] tag_raw_len_q,
    input logic                             flush,
    input logic                             load,
    input logic                             load_error,
    input logic                             elem_pop,
    input logic                             fault_q,
    input logic          [       POS_W-1:0] pos_q,
    input logic                             dec_run_q,
    input logic                             stage_req_valid_o,
    input kz_stage_req_t                    stage_req_o,
    input logic                             stage_req_ready_i,
    input logic                             stage_rsp_valid_i,
    input logic                             stage_wait,
    input logic          [  STAGE_BUFS-1:0] stage_hold_o,
    input logic                             stage_rd_valid_o,
    input logic                             stage_rd_buf,
    input logic                             hot_rd_valid_o,
    input logic                             tag_valid_q,
    input logic                             tag_cold_q,
    input logic                             hdr_wait_q,
    input logic                             job_restart,
    input logic                             pend_cold,
    input logic                             pend_checked_q,
    /* verilator lint_off UNUSEDSIGNAL */  // frame fields only
    input kz_dec_req_t                      pend_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input kz_frame_idx_t                    tag_idx_q,
    input logic          [       SEQ_W-1:0] tag_seq_q,
    input logic          [COLD_BLOCK_W-1:0] tag_loc_q,
    input logic                             pend_same_q,
    input logic                             pend_at_end_q,
    input logic                             pend_past_end_q,
    input logic                             power_idle_o,
    input logic                             lz_busy,
    input logic                             ts_busy,
    input logic          [      TAKE_W-1:0] src_take
);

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

  a_load_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> job_valid_q)
  else $error("kz_decomp: output outside a request");

  a_error_data_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_error_o |-> out_data_o == 8'h00)
  else $error("kz_decomp: error byte with data");

  // ==========================================================================
  // RESUME
  // ==========================================================================
  a_rewind_only_backwards :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_rewind |-> !tag_raw && RAW_LEN_W'(pend_offset) < tag_next_q)
  else $error("kz_decomp: decode started again for a request past the last one");

  a_seek_only_raw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_seek |-> tag_raw && tag_match)
  else $error("kz_decomp: page seek in a coded frame");

  a_resume_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start && tag_match && !job_seek && !job_rewind |-> !flush)
  else $error("kz_decomp: a resumed request flushed the decode");

  a_header_step_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_go_q |-> !job_start)
  else $error("kz_decomp: job start in the header step");

  a_position_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_pop |-> RAW_LEN_W'(pos_q) < tag_raw_len_q)
  else $error("kz_decomp: decoded byte %0d past the raw length %0d", pos_q, tag_raw_len_q);

  // The compares made as a request is taken still hold while it waits.
  logic pend_same_now;

  assign pend_same_now = (pend_q.idx == tag_idx_q) && (pend_q.seq == tag_seq_q)
                      && (pend_cold == tag_cold_q)
                      && (pend_cold ? (pend_q.entry.loc == tag_loc_q)
                                    : (pend_q.entry.loc[PAGE_W-1:0] == tag_loc_q[PAGE_W-1:0]));

  a_pend_compare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pend_checked_q |-> pend_same_q == pend_same_now
                  && pend_at_end_q == (RAW_LEN_W'(pend_offset) == tag_next_q)
                  && pend_past_end_q == (RAW_LEN_W'(pend_offset) >= tag_next_q))
  else $error("kz_decomp: compare of the waiting request with the tag went stale");

  // ==========================================================================
  // ERROR BYTES
  // ==========================================================================
  a_fault_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_q && !flush |=> fault_q)
  else $error("kz_decomp: fault cleared without a new decode");

  a_fault_errors :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load && fault_q |-> load_error)
  else $error("kz_decomp: data byte after a fault");

  a_header_fault_errors :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load && job_error_q |-> load_error)
  else $error("kz_decomp: data byte of a frame whose header failed");

  a_no_decode_after_header_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_q && job_error_q |-> !dec_run_q)
  else $error("kz_decomp: decode runs for a frame whose header failed");

  // ==========================================================================
  // STAGING
  // ==========================================================================
  a_stage_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_req_valid_o && !stage_req_ready_i |=> stage_req_valid_o && $stable(
      stage_req_o
  ))
  else $error("kz_decomp: stage request changed before it was taken");

  a_stage_req_cold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_req_valid_o |-> stage_req_o.entry.state == TIER_COLD)
  else $error("kz_decomp: stage request for a frame that is not COLD");

  a_stage_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_req_valid_o |-> stage_wait)
  else $error("kz_decomp: stage request without a wait for its answer");

  a_stage_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_rsp_valid_i |-> stage_wait)
  else $error("kz_decomp: stage answer without a request");

  a_stage_answer_after_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_rsp_valid_i |-> !(stage_req_valid_o && !stage_req_ready_i))
  else $error("kz_decomp: stage answer before the request was taken");

  a_stage_request_unheld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_req_valid_o |-> stage_hold_o == '0)
  else $error("kz_decomp: stage request while a buffer is held");

  a_stage_hold_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(stage_hold_o))
  else $error("kz_decomp: both staging buffers held");

  a_stage_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_rd_valid_o |-> stage_hold_o[stage_rd_buf])
  else $error("kz_decomp: staging buffer %0d read while not held", stage_rd_buf);

  a_stage_read_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(stage_rd_valid_o && hot_rd_valid_o))
  else $error("kz_decomp: hot and staging reads in one cycle");

  a_stage_tag_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_valid_q && tag_cold_q |-> stage_hold_o != '0)
  else $error("kz_decomp: resume state of a staged frame without its buffer held");

  a_stage_wait_no_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_wait |-> hdr_wait_q)
  else $error("kz_decomp: decode runs while the buffer is not known");

  a_stage_ask_cold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_restart && pend_cold |=> stage_req_valid_o)
  else $error("kz_decomp: restart of a COLD frame sent no stage request");

  // The idle output lags the decoders by a cycle, which holds only while
  // nothing else can set them going.
  a_idle_still :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    power_idle_o |-> !lz_busy && !ts_busy && (src_take == '0))
  else $error("kz_decomp: a decoder moves while the unit reports idle");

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
    .job_valid_q      (job_valid_q),
    .job_error_q      (job_error_q),
    .job_start        (job_start),
    .hdr_go_q         (hdr_go_q),
    .job_seek         (job_seek),
    .job_rewind       (job_rewind),
    .tag_match        (tag_match),
    .tag_raw          (tag_raw),
    .pend_offset      (pend_q.offset),
    .tag_next_q       (tag_next_q),
    .tag_raw_len_q    (tag_raw_len_q),
    .flush            (flush),
    .load             (load),
    .load_error       (load_error),
    .elem_pop         (elem_pop),
    .fault_q          (fault_q),
    .pos_q            (pos_q),
    .dec_run_q        (dec_run_q),
    .stage_req_valid_o(stage_req_valid_o),
    .stage_req_o      (stage_req_o),
    .stage_req_ready_i(stage_req_ready_i),
    .stage_rsp_valid_i(stage_rsp_valid_i),
    .stage_wait       (stage_wait),
    .stage_hold_o     (stage_hold_o),
    .stage_rd_valid_o (stage_rd_valid_o),
    .stage_rd_buf     (stage_rd_o.buf_sel),
    .hot_rd_valid_o   (hot_rd_valid_o),
    .tag_valid_q      (tag_valid_q),
    .tag_cold_q       (tag_cold_q),
    .hdr_wait_q       (hdr_wait_q),
    .job_restart      (job_restart),
    .pend_cold        (pend_cold),
    .pend_checked_q   (pend_checked_q),
    .pend_q           (pend_q),
    .tag_idx_q        (tag_idx_q),
    .tag_seq_q        (tag_seq_q),
    .tag_loc_q        (tag_loc_q),
    .pend_same_q      (pend_same_q),
    .pend_at_end_q    (pend_at_end_q),
    .pend_past_end_q  (pend_past_end_q),
    .power_idle_o     (power_idle_o),
    .lz_busy          (lz_busy),
    .ts_busy          (ts_busy),
    .src_take         (src_take)
);
