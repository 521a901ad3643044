// Assertions of the cold fetch unit: stage and lookup handshakes, read bursts, buffer tags and holds, idle flag.
module kz_cold_fetch_chk
  import kz_pkg::*;
  import kz_cold_fetch_pkg::*;
(
    input logic                                                clk_i,
    // The reset is sampled by disable iff here and is asynchronous in the design.
    /* verilator lint_off SYNCASYNCNET */
    input logic                                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                                stage_req_valid_i,
    input kz_stage_req_t                                       stage_req_i,
    input logic                                                stage_req_ready_o,
    input logic                                                stage_rsp_valid_o,
    input logic                                                stage_rsp_error_o,
    input logic                                                stage_rsp_buf_o,
    input logic          [   STAGE_BUFS-1:0]                   stage_hold_i,
    input logic                                                stage_rd_valid_i,
    input logic                                                stage_rd_buf,
    input logic                                                pf_lookup_valid_o,
    input kz_frame_idx_t                                       pf_lookup_idx_o,
    input logic                                                pf_lookup_ready_i,
    input logic          [       M_ID_W-1:0]                   m_axi_arid_o,
    input logic          [     M_ADDR_W-1:0]                   m_axi_araddr_o,
    input logic          [              7:0]                   m_axi_arlen_o,
    input logic          [              2:0]                   m_axi_arsize_o,
    input logic          [              1:0]                   m_axi_arburst_o,
    input logic                                                m_axi_arvalid_o,
    input logic                                                m_axi_arready_i,
    input logic                                                m_axi_rvalid_i,
    input logic                                                m_axi_rlast_i,
    input logic                                                m_axi_rready_o,
    input logic                                                power_idle_o,
    input kz_count_t                                           count_o,
    input kz_irq_t                                             irq_o,
    input logic                                                engine_start,
    input logic                                                engine_stop,
    input logic                                                engine_one_burst,
    input logic                                                engine_done,
    input logic                                                pf_fetching,
    input logic                                                ar_issue,
    input logic          [BURST_COUNT_W-1:0]                   drop_q,
    input logic                                                engine_busy,
    input logic                                                engine_buf,
    input logic                                                wr_valid,
    input logic                                                wr_buf,
    input kz_stage_tag_t [   STAGE_BUFS-1:0]                   tag_q,
    input logic          [   STAGE_BUFS-1:0][GUARD_CYCLES-1:0] guard_q,
    input logic          [BURST_COUNT_W-1:0]                   open_q
);

  // ==========================================================================
  // STAGE REQUESTS
  // ==========================================================================
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_req_valid_i && !stage_req_ready_o |=> stage_req_valid_i && $stable(
      stage_req_i
  ))
  else $error("kz_cold_fetch: stage request changed before it was taken");

  // Requests taken and not yet answered
  int unsigned open_requests;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_requests <= 0;
    end else begin
      open_requests <= open_requests + ((stage_req_valid_i && stage_req_ready_o) ? 1 : 0)
                     - (stage_rsp_valid_o ? 1 : 0);
    end
  end

  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_requests <= 1)
  else $error("kz_cold_fetch: %0d stage requests open", open_requests);

  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_rsp_valid_o |-> open_requests == 1)
  else $error("kz_cold_fetch: answer without a request");

  a_rsp_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_rsp_valid_o |=> !stage_rsp_valid_o)
  else $error("kz_cold_fetch: answer longer than a cycle");

  a_rsp_tagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_rsp_valid_o && !stage_rsp_error_o |-> tag_q[stage_rsp_buf_o].valid)
  else $error("kz_cold_fetch: good answer with buffer %0d untagged", stage_rsp_buf_o);

  a_crc_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_o.crc_error == (stage_rsp_valid_o && stage_rsp_error_o)
      && irq_o.crc_error == count_o.crc_error)
  else $error("kz_cold_fetch: CRC_ERRORS or its interrupt apart from an error answer");

  kz_count_t count_crc_only;
  kz_irq_t   irq_crc_only;

  always_comb begin
    count_crc_only           = '0;
    count_crc_only.crc_error = count_o.crc_error;
    irq_crc_only             = '0;
    irq_crc_only.crc_error   = irq_o.crc_error;
  end

  a_other_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_o == count_crc_only) && (irq_o == irq_crc_only))
  else $error("kz_cold_fetch: a counter or interrupt other than CRC_ERROR pulses");

  // ==========================================================================
  // HOLDS AND BUFFERS
  // ==========================================================================
  for (genvar buf_index = 0; buf_index < STAGE_BUFS; buf_index++) begin : g_buf
    a_hold_after_answer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        stage_hold_i[buf_index]
    ) |-> (guard_q[buf_index] != '0) ||
        (stage_rsp_valid_o && !stage_rsp_error_o && (stage_rsp_buf_o == 1'(buf_index))))
    else $error("kz_cold_fetch: hold of buffer %0d raised without an answer", buf_index);
  end

  a_no_held_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid |-> !stage_hold_i[wr_buf])
  else $error("kz_cold_fetch: write into held buffer %0d", wr_buf);

  a_no_held_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    engine_start |-> !stage_hold_i[engine_buf] && (guard_q[engine_buf] == '0))
  else $error("kz_cold_fetch: fetch started into held buffer %0d", engine_buf);

  a_read_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_rd_valid_i && wr_valid |-> stage_rd_buf != wr_buf)
  else $error("kz_cold_fetch: buffer %0d read while a fetch writes it", wr_buf);

  a_write_untagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid |-> !tag_q[wr_buf].valid)
  else $error("kz_cold_fetch: tagged buffer %0d written", wr_buf);

  a_tags_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tag_q[0].valid && tag_q[1].valid |-> (tag_q[0].idx != tag_q[1].idx) || (tag_q[0].seq != tag_q[1].seq))
  else $error("kz_cold_fetch: both buffers tagged with frame %0d", tag_q[0].idx);

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) engine_start |-> !engine_busy)
  else $error("kz_cold_fetch: fetch started while the engine is busy");

  // ==========================================================================
  // DEMAND PRIORITY
  // ==========================================================================
  a_stop_prefetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    engine_stop |-> pf_fetching && engine_busy && !engine_done && !engine_start)
  else $error("kz_cold_fetch: engine stopped outside a running prefetch");

  a_prefetch_one_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_issue && engine_one_burst |-> open_q == '0)
  else $error("kz_cold_fetch: prefetch burst issued with %0d open", open_q);

  a_one_burst_only_prefetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) engine_one_burst |-> pf_fetching)
  else $error("kz_cold_fetch: burst limit of a prefetch on a demand fetch");

  a_drop_within_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_q <= open_q)
  else $error("kz_cold_fetch: %0d bursts to drop, %0d open", drop_q, open_q);

  // ==========================================================================
  // TIER LOOKUP
  // ==========================================================================
  a_lookup_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pf_lookup_valid_o && !pf_lookup_ready_i |=> pf_lookup_valid_o && $stable(
      pf_lookup_idx_o
  ))
  else $error("kz_cold_fetch: prefetch lookup changed before it was granted");

  // ==========================================================================
  // MASTER READ CHANNELS
  // ==========================================================================
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o
      && $stable(
      {m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o}
  ))
  else $error("kz_cold_fetch: AR changed before ARREADY");

  a_ar_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o |-> (m_axi_arid_o == '0) && (m_axi_arsize_o == 3'd3)
                     && (m_axi_arburst_o == AXI_BURST_INCR) && (m_axi_araddr_o[7:0] == '0)
                     && (m_axi_arlen_o == 8'(BURST_BEATS - 1)))
  else $error("kz_cold_fetch: illegal burst at 0x%08h length %0d", m_axi_araddr_o, m_axi_arlen_o);

  a_rready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rready_o)
  else $error("kz_cold_fetch: RREADY low");

  // Bursts whose AR was taken and whose last beat has not come
  int unsigned open_bursts;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_bursts <= 0;
    end else begin
      open_bursts <= open_bursts + ((m_axi_arvalid_o && m_axi_arready_i) ? 1 : 0)
                   - ((m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i) ? 1 : 0);
    end
  end

  a_bursts_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_bursts <= BURSTS_MAX)
  else $error("kz_cold_fetch: %0d read bursts outstanding", open_bursts);

  a_open_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q <= BURST_COUNT_W'(BURSTS_MAX))
  else $error("kz_cold_fetch: burst count %0d", open_q);

  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rvalid_i |-> open_bursts != 0)
  else $error("kz_cold_fetch: read beat without an open burst");

  // ==========================================================================
  // IDLE
  // ==========================================================================
  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    power_idle_o |-> !m_axi_arvalid_o && (open_bursts == 0) && (open_q == '0) && !engine_busy
                   && !stage_rsp_valid_o && !pf_lookup_valid_o)
  else $error("kz_cold_fetch: idle with work in flight");

endmodule

bind kz_cold_fetch kz_cold_fetch_chk u_cold_fetch_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .stage_req_valid_i(stage_req_valid_i),
    .stage_req_i      (stage_req_i),
    .stage_req_ready_o(stage_req_ready_o),
    .stage_rsp_valid_o(stage_rsp_valid_o),
    .stage_rsp_error_o(stage_rsp_error_o),
    .stage_rsp_buf_o  (stage_rsp_buf_o),
    .stage_hold_i     (stage_hold_i),
    .stage_rd_valid_i (stage_rd_valid_i),
    .stage_rd_buf     (stage_rd_i.buf_sel),
    .pf_lookup_valid_o(pf_lookup_valid_o),
    .pf_lookup_idx_o  (pf_lookup_idx_o),
    .pf_lookup_ready_i(pf_lookup_ready_i),
    .m_axi_arid_o     (m_axi_arid_o),
    .m_axi_araddr_o   (m_axi_araddr_o),
    .m_axi_arlen_o    (m_axi_arlen_o),
    .m_axi_arsize_o   (m_axi_arsize_o),
    .m_axi_arburst_o  (m_axi_arburst_o),
    .m_axi_arvalid_o  (m_axi_arvalid_o),
    .m_axi_arready_i  (m_axi_arready_i),
    .m_axi_rvalid_i   (m_axi_rvalid_i),
    .m_axi_rlast_i    (m_axi_rlast_i),
    .m_axi_rready_o   (m_axi_rready_o),
    .power_idle_o     (power_idle_o),
    .count_o          (count_o),
    .irq_o            (irq_o),
    .engine_start     (engine_start),
    .engine_stop      (engine_stop),
    .engine_one_burst (engine_one_burst),
    .engine_done      (engine_done),
    .pf_fetching      (pf_state_q == CF_PF_FETCH),
    .ar_issue         (u_axi.ar_issue),
    .drop_q           (u_axi.drop_q),
    .engine_busy      (engine_busy),
    .engine_buf       (engine_job.buf_sel),
    .wr_valid         (wr_valid),
    .wr_buf           (wr_buf),
    .tag_q            (tag_q),
    .guard_q          (guard_q),
    .open_q           (u_axi.open_q)
);
