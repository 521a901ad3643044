// Top level of the Kazachok-LZSS compression and tiering controller.
module kz_top
  import kz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Record ingest, AXI4-Stream
    input  logic [AXIS_DATA_W-1:0] s_axis_tdata_i,
    input  logic [AXIS_KEEP_W-1:0] s_axis_tkeep_i,
    input  logic                   s_axis_tlast_i,
    input  logic [   STREAM_W-1:0] s_axis_tid_i,
    input  logic                   s_axis_tvalid_i,
    output logic                   s_axis_tready_o,

    // Host read slave, AXI4
    input  logic [  S_ID_W-1:0] s_axi_awid_i,
    input  logic [S_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [         7:0] s_axi_awlen_i,
    input  logic [         2:0] s_axi_awsize_i,
    input  logic [         1:0] s_axi_awburst_i,
    input  logic                s_axi_awvalid_i,
    output logic                s_axi_awready_o,
    input  logic [S_DATA_W-1:0] s_axi_wdata_i,
    input  logic [S_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                s_axi_wlast_i,
    input  logic                s_axi_wvalid_i,
    output logic                s_axi_wready_o,
    output logic [  S_ID_W-1:0] s_axi_bid_o,
    output logic [         1:0] s_axi_bresp_o,
    output logic                s_axi_bvalid_o,
    input  logic                s_axi_bready_i,
    input  logic [  S_ID_W-1:0] s_axi_arid_i,
    input  logic [S_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [         7:0] s_axi_arlen_i,
    input  logic [         2:0] s_axi_arsize_i,
    input  logic [         1:0] s_axi_arburst_i,
    input  logic                s_axi_arvalid_i,
    output logic                s_axi_arready_o,
    output logic [  S_ID_W-1:0] s_axi_rid_o,
    output logic [S_DATA_W-1:0] s_axi_rdata_o,
    output logic [         1:0] s_axi_rresp_o,
    output logic                s_axi_rlast_o,
    output logic                s_axi_rvalid_o,
    input  logic                s_axi_rready_i,

    // Cold tier master, AXI4
    output logic [  M_ID_W-1:0] m_axi_awid_o,
    output logic [M_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [M_DATA_W-1:0] m_axi_wdata_o,
    output logic [M_STRB_W-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    input  logic [  M_ID_W-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    output logic [  M_ID_W-1:0] m_axi_arid_o,
    output logic [M_ADDR_W-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    input  logic [  M_ID_W-1:0] m_axi_rid_i,
    input  logic [M_DATA_W-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,

    // Configuration, APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // Power controller, Q-Channel
    input  logic qreqn_i,
    output logic qacceptn_o,
    output logic qdeny_o,
    output logic qactive_o,

    output logic irq_o
);

  // ==========================================================================
  // RESET
  // ==========================================================================
  logic rst_n;

  kz_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ==========================================================================
  // SHARED WIRES
  // ==========================================================================
  kz_cfg_t                               regs_cfg;
  kz_stream_cfg_t    [      STREAMS-1:0] regs_stream_cfg;
  kz_cmd_t                               regs_cmd;
  logic                                  tier_init_done;
  logic                                  power_port_block;

  kz_count_t                             ingest_regs_count;
  kz_count_t                             build_regs_count;
  kz_count_t                             read_regs_count;
  kz_count_t                             power_regs_count;
  kz_count_t                             units_regs_count;
  kz_irq_t                               ingest_regs_irq;
  kz_irq_t                               read_regs_irq;
  kz_irq_t                               power_regs_irq;
  kz_irq_t                               units_regs_irq;

  // encode pipeline
  kz_announce_t                          ingest_announce;
  kz_beat_t                              ingest_ts_beat;
  logic                                  ingest_ts_valid;
  logic                                  ts_ingest_ready;
  kz_beat_t                              ts_cam_beat;
  logic                                  ts_cam_valid;
  logic                                  cam_ts_ready;
  kz_beat_t                              cam_build_beat;
  logic                                  cam_build_valid;
  logic                                  build_cam_ready;

  // reservations
  logic              [ PAGE_COUNT_W-1:0] hot_ingest_avail_pages;
  logic                                  ingest_hot_resv_valid;
  logic              [FRAME_PAGES_W-1:0] ingest_hot_resv_pages;
  logic                                  build_hot_release_valid;
  logic              [FRAME_PAGES_W-1:0] build_hot_release_pages;
  logic              [ PAGE_COUNT_W-1:0] hot_used_pages;
  logic              [ PAGE_COUNT_W-1:0] hot_resv_pages;

  // frame builder to hot tier
  logic                                  build_hot_alloc_valid;
  logic                                  build_hot_alloc_has_prev;
  logic              [       PAGE_W-1:0] build_hot_alloc_prev;
  logic                                  hot_build_alloc_ready;
  logic              [       PAGE_W-1:0] hot_build_alloc_page;
  logic                                  build_hot_wr_valid;
  kz_hot_wr_t                            build_hot_wr;

  // hot tier readers
  logic                                  decomp_hot_rd_valid;
  kz_hot_rd_t                            decomp_hot_rd;
  logic                                  hot_decomp_rd_ready;
  logic                                  hot_decomp_rdata_valid;
  logic              [       WORD_W-1:0] hot_decomp_rdata;
  logic              [       PAGE_W-1:0] decomp_hot_link_page;
  logic              [       PAGE_W-1:0] hot_decomp_link_next;
  logic                                  migrate_hot_rd_valid;
  kz_hot_rd_t                            migrate_hot_rd;
  logic                                  hot_migrate_rd_ready;
  logic                                  hot_migrate_rdata_valid;
  logic              [       WORD_W-1:0] hot_migrate_rdata;
  logic              [       PAGE_W-1:0] migrate_hot_link_page;
  logic              [       PAGE_W-1:0] hot_migrate_link_next;
  logic                                  migrate_hot_free_valid;
  kz_hot_free_t                          migrate_hot_free;
  logic                                  hot_migrate_free_ready;

  // tier table
  logic                                  build_tier_commit_valid;
  kz_commit_t                            build_tier_commit;
  logic                                  tier_build_commit_ready;
  logic                                  ingest_tier_check_valid;
  kz_frame_idx_t                         ingest_tier_check_idx;
  logic                                  tier_ingest_check_ready;
  logic                                  tier_ingest_check_rsp_valid;
  kz_tier_entry_t                        tier_ingest_check_rsp;
  logic                                  tier_ingest_hotq_nonempty;
  logic                                  read_tier_lookup_valid;
  kz_lookup_t                            read_tier_lookup;
  logic                                  tier_read_lookup_ready;
  logic                                  tier_read_lookup_rsp_valid;
  kz_tier_entry_t                        tier_read_lookup_rsp;
  kz_pin_t           [              1:0] read_pins;
  logic                                  regs_tier_dir_valid;
  kz_frame_idx_t                         regs_tier_dir_idx;
  logic                                  tier_regs_dir_rsp_valid;
  kz_tier_entry_t                        tier_regs_dir_rsp;
  kz_tier_evt_t                          tier_evt;

  // migration
  logic                                  tier_migrate_head_valid;
  kz_frame_idx_t                         tier_migrate_head;
  logic                                  migrate_tier_pop;
  logic                                  migrate_tier_upd_valid;
  kz_frame_idx_t                         migrate_tier_upd_idx;
  kz_tier_entry_t                        migrate_tier_upd_entry;
  logic                                  tier_migrate_upd_ready;
  logic                                  ingest_migrate_urgent;
  logic                                  ingest_migrate_drain_valid;
  kz_frame_idx_t                         ingest_migrate_drain_idx;
  logic                                  migrate_tier_push;
  logic                                  migrate_tier_read_valid;
  kz_frame_idx_t                         migrate_tier_read_idx;
  logic                                  tier_migrate_read_ready;
  logic                                  tier_migrate_read_rsp_valid;
  kz_tier_entry_t                        tier_migrate_read_rsp;
  logic                                  migrate_tier_evict_valid;
  kz_commit_t                            migrate_tier_evict;
  logic                                  tier_migrate_evict_ready;
  logic                                  tier_migrate_evict_hit;
  logic                                  migrate_tier_free_valid;
  kz_frame_idx_t                         migrate_tier_free_idx;
  logic                                  tier_migrate_free_ready;
  kz_count_t                             migrate_regs_count;
  kz_irq_t                               migrate_regs_irq;
  logic                                  tier_power_idle;

  // cold fetch
  logic                                  cold_tier_pf_lookup_valid;
  kz_frame_idx_t                         cold_tier_pf_lookup_idx;
  logic                                  tier_cold_pf_lookup_ready;
  logic                                  tier_cold_pf_lookup_rsp_valid;
  kz_tier_entry_t                        tier_cold_pf_lookup_rsp;
  logic                                  decomp_stage_req_valid;
  kz_stage_req_t                         decomp_stage_req;
  logic              [   STAGE_BUFS-1:0] decomp_stage_hold;
  logic                                  decomp_stage_rd_valid;
  kz_stage_rd_t                          decomp_stage_rd;
  logic                                  stage_decomp_req_ready;
  logic                                  stage_decomp_rsp_valid;
  logic                                  stage_decomp_rsp_error;
  logic                                  stage_decomp_rsp_buf;
  logic              [       WORD_W-1:0] stage_decomp_rdata;
  /* verilator lint_off UNUSEDSIGNAL */  // the decompressor counts the read latency itself
  logic                                  stage_decomp_rdata_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  cold_power_idle;
  logic                                  read_path_idle;
  kz_count_t                             cold_regs_count;
  kz_irq_t                               cold_regs_irq;
  logic                                  power_migrate_hold;
  logic                                  migrate_power_idle;
  logic                                  migrate_power_bursts_idle;
  logic                                  migrate_power_wake;
  logic                                  migrate_power_free_pending;

  // read path
  logic                                  read_decomp_req_valid;
  kz_dec_req_t                           read_decomp_req;
  logic                                  decomp_read_req_ready;
  logic                                  decomp_read_valid;
  logic              [              7:0] decomp_read_data;
  logic                                  decomp_read_error;
  logic                                  read_decomp_ready;
  logic                                  decomp_power_idle;

  // status views
  logic                                  regs_ingest_status_valid;
  logic              [     STREAM_W-1:0] regs_ingest_status_stream;
  logic                                  ingest_regs_status_valid;
  kz_stream_status_t                     ingest_regs_status;

  // power
  logic                                  ingest_power_idle;
  logic                                  ingest_power_open;
  logic                                  ingest_power_wake;
  logic                                  build_power_idle;
  logic                                  ts_power_idle;
  logic                                  cam_power_idle;
  logic                                  read_power_idle;
  logic                                  power_ingest_flush;
  logic                                  power_regs_stopped;
  logic                                  power_ts_clk_en;
  logic                                  power_cam_clk_en;
  logic                                  power_build_clk_en;
  logic                                  power_regs_clk_en;
  logic                                  power_hot_clk_en;
  logic                                  power_migrate_clk_en;
  logic                                  power_ingest_clk_en;
  logic                                  power_tier_clk_en;
  logic                                  power_read_clk_en;
  logic                                  power_cold_clk_en;
  logic              [              8:0] tier_power_req_valid;
  logic                                  read_power_event;
  logic                                  cold_power_stage_valid;
  logic              [              6:0] hot_power_req_valid;
  logic                                  regs_power_idle;
  logic                                  regs_power_event;
  logic                                  regs_power_cmd_valid;
  logic                                  regs_power_cmd_held;
  logic                                  hot_power_idle;
  logic                                  ts_clk;
  logic                                  cam_clk;
  logic                                  build_clk;
  logic                                  regs_clk;
  logic                                  hot_clk;
  logic                                  migrate_clk;
  logic                                  ingest_clk;
  logic                                  tier_clk;
  logic                                  read_clk;
  logic                                  cold_clk;

  assign units_regs_count = ingest_regs_count | build_regs_count | read_regs_count
                          | power_regs_count | migrate_regs_count | cold_regs_count;
  assign units_regs_irq = ingest_regs_irq | read_regs_irq | power_regs_irq | migrate_regs_irq
                        | cold_regs_irq;
  assign read_path_idle = read_power_idle && cold_power_idle;

  // Wake terms of the gated units
  assign regs_power_event = (units_regs_count != '0) || (units_regs_irq != '0);
  assign regs_power_cmd_valid = regs_cmd.op != CMD_NONE;
  assign hot_power_req_valid = {
    ingest_hot_resv_valid,
    build_hot_release_valid,
    build_hot_alloc_valid,
    build_hot_wr_valid,
    decomp_hot_rd_valid,
    migrate_hot_rd_valid,
    migrate_power_free_pending
  };
  assign tier_power_req_valid = {
    build_tier_commit_valid,
    ingest_tier_check_valid,
    read_tier_lookup_valid,
    cold_tier_pf_lookup_valid,
    regs_tier_dir_valid,
    migrate_tier_upd_valid,
    migrate_tier_read_valid,
    migrate_tier_evict_valid,
    migrate_tier_free_valid
  };
  assign read_power_event = (read_regs_count != '0) || (read_regs_irq != '0);
  assign cold_power_stage_valid = decomp_stage_req_valid || decomp_stage_rd_valid;

  // ==========================================================================
  // CLOCK GATES
  // ==========================================================================
  // Every unit but kz_power runs on a gated clock. There is no scan yet, so
  // the test enables are tied off.
  kz_icg u_ts_icg (
      .clk_i    (clk_i),
      .en_i     (power_ts_clk_en),
      .test_en_i(1'b0),
      .clk_o    (ts_clk)
  );

  kz_icg u_cam_icg (
      .clk_i    (clk_i),
      .en_i     (power_cam_clk_en),
      .test_en_i(1'b0),
      .clk_o    (cam_clk)
  );

  kz_icg u_build_icg (
      .clk_i    (clk_i),
      .en_i     (power_build_clk_en),
      .test_en_i(1'b0),
      .clk_o    (build_clk)
  );

  kz_icg u_regs_icg (
      .clk_i    (clk_i),
      .en_i     (power_regs_clk_en),
      .test_en_i(1'b0),
      .clk_o    (regs_clk)
  );

  kz_icg u_hot_icg (
      .clk_i    (clk_i),
      .en_i     (power_hot_clk_en),
      .test_en_i(1'b0),
      .clk_o    (hot_clk)
  );

  kz_icg u_migrate_icg (
      .clk_i    (clk_i),
      .en_i     (power_migrate_clk_en),
      .test_en_i(1'b0),
      .clk_o    (migrate_clk)
  );

  kz_icg u_ingest_icg (
      .clk_i    (clk_i),
      .en_i     (power_ingest_clk_en),
      .test_en_i(1'b0),
      .clk_o    (ingest_clk)
  );

  kz_icg u_tier_icg (
      .clk_i    (clk_i),
      .en_i     (power_tier_clk_en),
      .test_en_i(1'b0),
      .clk_o    (tier_clk)
  );

  kz_icg u_read_icg (
      .clk_i    (clk_i),
      .en_i     (power_read_clk_en),
      .test_en_i(1'b0),
      .clk_o    (read_clk)
  );

  kz_icg u_cold_icg (
      .clk_i    (clk_i),
      .en_i     (power_cold_clk_en),
      .test_en_i(1'b0),
      .clk_o    (cold_clk)
  );

  // ==========================================================================
  // UNITS
  // ==========================================================================
  kz_regs u_regs (
      .clk_i              (regs_clk),
      .rst_ni             (rst_n),
      .init_done_i        (tier_init_done),
      .q_stopped_i        (power_regs_stopped),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .prdata_o           (prdata_o),
      .pready_o           (pready_o),
      .pslverr_o          (pslverr_o),
      .cfg_o              (regs_cfg),
      .stream_cfg_o       (regs_stream_cfg),
      .cmd_o              (regs_cmd),
      .cmd_held_o         (regs_power_cmd_held),
      .count_i            (units_regs_count),
      .irq_src_i          (units_regs_irq),
      .irq_o              (irq_o),
      .hot_used_pages_i   (hot_used_pages),
      .hot_resv_pages_i   (hot_resv_pages),
      .status_req_valid_o (regs_ingest_status_valid),
      .status_req_stream_o(regs_ingest_status_stream),
      .status_rsp_valid_i (ingest_regs_status_valid),
      .status_rsp_i       (ingest_regs_status),
      .dir_req_valid_o    (regs_tier_dir_valid),
      .dir_req_idx_o      (regs_tier_dir_idx),
      .dir_rsp_valid_i    (tier_regs_dir_rsp_valid),
      .dir_rsp_i          (tier_regs_dir_rsp),
      .power_idle_o       (regs_power_idle)
  );

  kz_ingest u_ingest (
      .clk_i                 (ingest_clk),
      .rst_ni                (rst_n),
      .init_done_i           (tier_init_done),
      .port_block_i          (power_port_block),
      .s_axis_tdata_i        (s_axis_tdata_i),
      .s_axis_tkeep_i        (s_axis_tkeep_i),
      .s_axis_tlast_i        (s_axis_tlast_i),
      .s_axis_tid_i          (s_axis_tid_i),
      .s_axis_tvalid_i       (s_axis_tvalid_i),
      .s_axis_tready_o       (s_axis_tready_o),
      .cfg_i                 (regs_cfg),
      .stream_cfg_i          (regs_stream_cfg),
      .cmd_i                 (regs_cmd),
      .announce_o            (ingest_announce),
      .beat_o                (ingest_ts_beat),
      .beat_valid_o          (ingest_ts_valid),
      .beat_ready_i          (ts_ingest_ready),
      .hot_avail_pages_i     (hot_ingest_avail_pages),
      .hot_resv_valid_o      (ingest_hot_resv_valid),
      .hot_resv_pages_o      (ingest_hot_resv_pages),
      .tier_check_valid_o    (ingest_tier_check_valid),
      .tier_check_idx_o      (ingest_tier_check_idx),
      .tier_check_ready_i    (tier_ingest_check_ready),
      .tier_check_rsp_valid_i(tier_ingest_check_rsp_valid),
      .tier_check_rsp_i      (tier_ingest_check_rsp),
      .tier_hotq_nonempty_i  (tier_ingest_hotq_nonempty),
      .tier_evt_i            (tier_evt),
      .migrate_urgent_o      (ingest_migrate_urgent),
      .migrate_drain_valid_o (ingest_migrate_drain_valid),
      .migrate_drain_idx_o   (ingest_migrate_drain_idx),
      .status_req_valid_i    (regs_ingest_status_valid),
      .status_req_stream_i   (regs_ingest_status_stream),
      .status_rsp_valid_o    (ingest_regs_status_valid),
      .status_rsp_o          (ingest_regs_status),
      .power_flush_i         (power_ingest_flush),
      .power_idle_o          (ingest_power_idle),
      .power_open_o          (ingest_power_open),
      .power_wake_o          (ingest_power_wake),
      .count_o               (ingest_regs_count),
      .irq_o                 (ingest_regs_irq)
  );

  kz_ts_enc u_ts_enc (
      .clk_i       (ts_clk),
      .rst_ni      (rst_n),
      .announce_i  (ingest_announce),
      .beat_i      (ingest_ts_beat),
      .beat_valid_i(ingest_ts_valid),
      .beat_ready_o(ts_ingest_ready),
      .beat_o      (ts_cam_beat),
      .beat_valid_o(ts_cam_valid),
      .beat_ready_i(cam_ts_ready),
      .power_idle_o(ts_power_idle)
  );

  kz_cam u_cam (
      .clk_i       (cam_clk),
      .rst_ni      (rst_n),
      .announce_i  (ingest_announce),
      .beat_i      (ts_cam_beat),
      .beat_valid_i(ts_cam_valid),
      .beat_ready_o(cam_ts_ready),
      .beat_o      (cam_build_beat),
      .beat_valid_o(cam_build_valid),
      .beat_ready_i(build_cam_ready),
      .power_idle_o(cam_power_idle)
  );

  kz_frame_build u_frame_build (
      .clk_i               (build_clk),
      .rst_ni              (rst_n),
      .announce_i          (ingest_announce),
      .beat_i              (cam_build_beat),
      .beat_valid_i        (cam_build_valid),
      .beat_ready_o        (build_cam_ready),
      .hot_alloc_valid_o   (build_hot_alloc_valid),
      .hot_alloc_has_prev_o(build_hot_alloc_has_prev),
      .hot_alloc_prev_o    (build_hot_alloc_prev),
      .hot_alloc_ready_i   (hot_build_alloc_ready),
      .hot_alloc_page_i    (hot_build_alloc_page),
      .hot_wr_valid_o      (build_hot_wr_valid),
      .hot_wr_o            (build_hot_wr),
      .hot_release_valid_o (build_hot_release_valid),
      .hot_release_pages_o (build_hot_release_pages),
      .tier_commit_valid_o (build_tier_commit_valid),
      .tier_commit_o       (build_tier_commit),
      .tier_commit_ready_i (tier_build_commit_ready),
      .power_idle_o        (build_power_idle),
      .count_o             (build_regs_count)
  );

  kz_hot u_hot (
      .clk_i                (hot_clk),
      .rst_ni               (rst_n),
      .resv_valid_i         (ingest_hot_resv_valid),
      .resv_pages_i         (ingest_hot_resv_pages),
      .avail_pages_o        (hot_ingest_avail_pages),
      .release_valid_i      (build_hot_release_valid),
      .release_pages_i      (build_hot_release_pages),
      .used_pages_o         (hot_used_pages),
      .resv_pages_o         (hot_resv_pages),
      .alloc_valid_i        (build_hot_alloc_valid),
      .alloc_has_prev_i     (build_hot_alloc_has_prev),
      .alloc_prev_i         (build_hot_alloc_prev),
      .alloc_ready_o        (hot_build_alloc_ready),
      .alloc_page_o         (hot_build_alloc_page),
      .wr_valid_i           (build_hot_wr_valid),
      .wr_i                 (build_hot_wr),
      .decomp_rd_valid_i    (decomp_hot_rd_valid),
      .decomp_rd_i          (decomp_hot_rd),
      .decomp_rd_ready_o    (hot_decomp_rd_ready),
      .decomp_rdata_valid_o (hot_decomp_rdata_valid),
      .decomp_rdata_o       (hot_decomp_rdata),
      .decomp_link_page_i   (decomp_hot_link_page),
      .decomp_link_next_o   (hot_decomp_link_next),
      .migrate_rd_valid_i   (migrate_hot_rd_valid),
      .migrate_rd_i         (migrate_hot_rd),
      .migrate_rd_ready_o   (hot_migrate_rd_ready),
      .migrate_rdata_valid_o(hot_migrate_rdata_valid),
      .migrate_rdata_o      (hot_migrate_rdata),
      .migrate_link_page_i  (migrate_hot_link_page),
      .migrate_link_next_o  (hot_migrate_link_next),
      .free_valid_i         (migrate_hot_free_valid),
      .free_i               (migrate_hot_free),
      .free_ready_o         (hot_migrate_free_ready),
      .power_idle_o         (hot_power_idle)
  );

  kz_tier u_tier (
      .clk_i                   (tier_clk),
      .rst_ni                  (rst_n),
      .init_done_o             (tier_init_done),
      .commit_valid_i          (build_tier_commit_valid),
      .commit_i                (build_tier_commit),
      .commit_ready_o          (tier_build_commit_ready),
      .check_valid_i           (ingest_tier_check_valid),
      .check_idx_i             (ingest_tier_check_idx),
      .check_ready_o           (tier_ingest_check_ready),
      .check_rsp_valid_o       (tier_ingest_check_rsp_valid),
      .check_rsp_o             (tier_ingest_check_rsp),
      .hotq_nonempty_o         (tier_ingest_hotq_nonempty),
      .lookup_valid_i          (read_tier_lookup_valid),
      .lookup_i                (read_tier_lookup),
      .lookup_ready_o          (tier_read_lookup_ready),
      .lookup_rsp_valid_o      (tier_read_lookup_rsp_valid),
      .lookup_rsp_o            (tier_read_lookup_rsp),
      .pins_i                  (read_pins),
      .pf_lookup_valid_i       (cold_tier_pf_lookup_valid),
      .pf_lookup_idx_i         (cold_tier_pf_lookup_idx),
      .pf_lookup_ready_o       (tier_cold_pf_lookup_ready),
      .pf_lookup_rsp_valid_o   (tier_cold_pf_lookup_rsp_valid),
      .pf_lookup_rsp_o         (tier_cold_pf_lookup_rsp),
      .dir_valid_i             (regs_tier_dir_valid),
      .dir_idx_i               (regs_tier_dir_idx),
      .dir_rsp_valid_o         (tier_regs_dir_rsp_valid),
      .dir_rsp_o               (tier_regs_dir_rsp),
      .migrate_head_valid_o    (tier_migrate_head_valid),
      .migrate_head_o          (tier_migrate_head),
      .migrate_pop_i           (migrate_tier_pop),
      .migrate_upd_valid_i     (migrate_tier_upd_valid),
      .migrate_upd_idx_i       (migrate_tier_upd_idx),
      .migrate_upd_entry_i     (migrate_tier_upd_entry),
      .migrate_upd_ready_o     (tier_migrate_upd_ready),
      .migrate_push_i          (migrate_tier_push),
      .migrate_read_valid_i    (migrate_tier_read_valid),
      .migrate_read_idx_i      (migrate_tier_read_idx),
      .migrate_read_ready_o    (tier_migrate_read_ready),
      .migrate_read_rsp_valid_o(tier_migrate_read_rsp_valid),
      .migrate_read_rsp_o      (tier_migrate_read_rsp),
      .migrate_evict_valid_i   (migrate_tier_evict_valid),
      .migrate_evict_i         (migrate_tier_evict),
      .migrate_evict_ready_o   (tier_migrate_evict_ready),
      .migrate_evict_hit_o     (tier_migrate_evict_hit),
      .migrate_free_valid_i    (migrate_tier_free_valid),
      .migrate_free_idx_i      (migrate_tier_free_idx),
      .migrate_free_ready_o    (tier_migrate_free_ready),
      .evt_o                   (tier_evt),
      .power_idle_o            (tier_power_idle)
  );

  kz_migrate u_migrate (
      .clk_i                (migrate_clk),
      .rst_ni               (rst_n),
      .cfg_i                (regs_cfg),
      .cmd_i                (regs_cmd),
      .hot_used_pages_i     (hot_used_pages),
      .urgent_i             (ingest_migrate_urgent),
      .drain_valid_i        (ingest_migrate_drain_valid),
      .drain_idx_i          (ingest_migrate_drain_idx),
      .hold_i               (power_migrate_hold),
      .tier_head_valid_i    (tier_migrate_head_valid),
      .tier_head_i          (tier_migrate_head),
      .tier_pop_o           (migrate_tier_pop),
      .tier_upd_valid_o     (migrate_tier_upd_valid),
      .tier_upd_idx_o       (migrate_tier_upd_idx),
      .tier_upd_entry_o     (migrate_tier_upd_entry),
      .tier_push_o          (migrate_tier_push),
      .tier_upd_ready_i     (tier_migrate_upd_ready),
      .tier_read_valid_o    (migrate_tier_read_valid),
      .tier_read_idx_o      (migrate_tier_read_idx),
      .tier_read_ready_i    (tier_migrate_read_ready),
      .tier_read_rsp_valid_i(tier_migrate_read_rsp_valid),
      .tier_read_rsp_i      (tier_migrate_read_rsp),
      .tier_evict_valid_o   (migrate_tier_evict_valid),
      .tier_evict_o         (migrate_tier_evict),
      .tier_evict_ready_i   (tier_migrate_evict_ready),
      .tier_evict_hit_i     (tier_migrate_evict_hit),
      .tier_free_valid_o    (migrate_tier_free_valid),
      .tier_free_idx_o      (migrate_tier_free_idx),
      .tier_free_ready_i    (tier_migrate_free_ready),
      .tier_evt_i           (tier_evt),
      .hot_rd_valid_o       (migrate_hot_rd_valid),
      .hot_rd_o             (migrate_hot_rd),
      .hot_rd_ready_i       (hot_migrate_rd_ready),
      .hot_rdata_valid_i    (hot_migrate_rdata_valid),
      .hot_rdata_i          (hot_migrate_rdata),
      .hot_link_page_o      (migrate_hot_link_page),
      .hot_link_next_i      (hot_migrate_link_next),
      .hot_free_valid_o     (migrate_hot_free_valid),
      .hot_free_o           (migrate_hot_free),
      .hot_free_ready_i     (hot_migrate_free_ready),
      .pins_i               (read_pins),
      .m_axi_awid_o         (m_axi_awid_o),
      .m_axi_awaddr_o       (m_axi_awaddr_o),
      .m_axi_awlen_o        (m_axi_awlen_o),
      .m_axi_awsize_o       (m_axi_awsize_o),
      .m_axi_awburst_o      (m_axi_awburst_o),
      .m_axi_awvalid_o      (m_axi_awvalid_o),
      .m_axi_awready_i      (m_axi_awready_i),
      .m_axi_wdata_o        (m_axi_wdata_o),
      .m_axi_wstrb_o        (m_axi_wstrb_o),
      .m_axi_wlast_o        (m_axi_wlast_o),
      .m_axi_wvalid_o       (m_axi_wvalid_o),
      .m_axi_wready_i       (m_axi_wready_i),
      .m_axi_bid_i          (m_axi_bid_i),
      .m_axi_bresp_i        (m_axi_bresp_i),
      .m_axi_bvalid_i       (m_axi_bvalid_i),
      .m_axi_bready_o       (m_axi_bready_o),
      .power_idle_o         (migrate_power_idle),
      .power_wake_o         (migrate_power_wake),
      .power_free_pending_o (migrate_power_free_pending),
      .bursts_idle_o        (migrate_power_bursts_idle),
      .count_o              (migrate_regs_count),
      .irq_o                (migrate_regs_irq)
  );

  kz_read_port u_read_port (
      .clk_i             (read_clk),
      .rst_ni            (rst_n),
      .init_done_i       (tier_init_done),
      .port_block_i      (power_port_block),
      .s_axi_awid_i      (s_axi_awid_i),
      .s_axi_awaddr_i    (s_axi_awaddr_i),
      .s_axi_awlen_i     (s_axi_awlen_i),
      .s_axi_awsize_i    (s_axi_awsize_i),
      .s_axi_awburst_i   (s_axi_awburst_i),
      .s_axi_awvalid_i   (s_axi_awvalid_i),
      .s_axi_awready_o   (s_axi_awready_o),
      .s_axi_wdata_i     (s_axi_wdata_i),
      .s_axi_wstrb_i     (s_axi_wstrb_i),
      .s_axi_wlast_i     (s_axi_wlast_i),
      .s_axi_wvalid_i    (s_axi_wvalid_i),
      .s_axi_wready_o    (s_axi_wready_o),
      .s_axi_bid_o       (s_axi_bid_o),
      .s_axi_bresp_o     (s_axi_bresp_o),
      .s_axi_bvalid_o    (s_axi_bvalid_o),
      .s_axi_bready_i    (s_axi_bready_i),
      .s_axi_arid_i      (s_axi_arid_i),
      .s_axi_araddr_i    (s_axi_araddr_i),
      .s_axi_arlen_i     (s_axi_arlen_i),
      .s_axi_arsize_i    (s_axi_arsize_i),
      .s_axi_arburst_i   (s_axi_arburst_i),
      .s_axi_arvalid_i   (s_axi_arvalid_i),
      .s_axi_arready_o   (s_axi_arready_o),
      .s_axi_rid_o       (s_axi_rid_o),
      .s_axi_rdata_o     (s_axi_rdata_o),
      .s_axi_rresp_o     (s_axi_rresp_o),
      .s_axi_rlast_o     (s_axi_rlast_o),
      .s_axi_rvalid_o    (s_axi_rvalid_o),
      .s_axi_rready_i    (s_axi_rready_i),
      .lookup_valid_o    (read_tier_lookup_valid),
      .lookup_o          (read_tier_lookup),
      .lookup_ready_i    (tier_read_lookup_ready),
      .lookup_rsp_valid_i(tier_read_lookup_rsp_valid),
      .lookup_rsp_i      (tier_read_lookup_rsp),
      .pins_o            (read_pins),
      .dec_req_valid_o   (read_decomp_req_valid),
      .dec_req_o         (read_decomp_req),
      .dec_req_ready_i   (decomp_read_req_ready),
      .dec_valid_i       (decomp_read_valid),
      .dec_data_i        (decomp_read_data),
      .dec_error_i       (decomp_read_error),
      .dec_ready_o       (read_decomp_ready),
      .power_idle_o      (read_power_idle),
      .count_o           (read_regs_count),
      .irq_o             (read_regs_irq)
  );

  kz_decomp u_decomp (
      .clk_i            (read_clk),
      .rst_ni           (rst_n),
      .req_valid_i      (read_decomp_req_valid),
      .req_i            (read_decomp_req),
      .req_ready_o      (decomp_read_req_ready),
      .out_valid_o      (decomp_read_valid),
      .out_data_o       (decomp_read_data),
      .out_error_o      (decomp_read_error),
      .out_ready_i      (read_decomp_ready),
      .hot_rd_valid_o   (decomp_hot_rd_valid),
      .hot_rd_o         (decomp_hot_rd),
      .hot_rd_ready_i   (hot_decomp_rd_ready),
      .hot_rdata_valid_i(hot_decomp_rdata_valid),
      .hot_rdata_i      (hot_decomp_rdata),
      .hot_link_page_o  (decomp_hot_link_page),
      .hot_link_next_i  (hot_decomp_link_next),
      .stage_req_valid_o(decomp_stage_req_valid),
      .stage_req_o      (decomp_stage_req),
      .stage_req_ready_i(stage_decomp_req_ready),
      .stage_rsp_valid_i(stage_decomp_rsp_valid),
      .stage_rsp_error_i(stage_decomp_rsp_error),
      .stage_rsp_buf_i  (stage_decomp_rsp_buf),
      .stage_hold_o     (decomp_stage_hold),
      .stage_rd_valid_o (decomp_stage_rd_valid),
      .stage_rd_o       (decomp_stage_rd),
      .stage_rdata_i    (stage_decomp_rdata),
      .power_idle_o     (decomp_power_idle),
      .tier_evt_i       (tier_evt)
  );

  kz_cold_fetch u_cold_fetch (
      .clk_i                (cold_clk),
      .rst_ni               (rst_n),
      .cfg_i                (regs_cfg),
      .tier_evt_i           (tier_evt),
      .stage_req_valid_i    (decomp_stage_req_valid),
      .stage_req_i          (decomp_stage_req),
      .stage_req_ready_o    (stage_decomp_req_ready),
      .stage_rsp_valid_o    (stage_decomp_rsp_valid),
      .stage_rsp_error_o    (stage_decomp_rsp_error),
      .stage_rsp_buf_o      (stage_decomp_rsp_buf),
      .stage_hold_i         (decomp_stage_hold),
      .stage_rd_valid_i     (decomp_stage_rd_valid),
      .stage_rd_i           (decomp_stage_rd),
      .stage_rdata_valid_o  (stage_decomp_rdata_valid),
      .stage_rdata_o        (stage_decomp_rdata),
      .pf_lookup_valid_o    (cold_tier_pf_lookup_valid),
      .pf_lookup_idx_o      (cold_tier_pf_lookup_idx),
      .pf_lookup_ready_i    (tier_cold_pf_lookup_ready),
      .pf_lookup_rsp_valid_i(tier_cold_pf_lookup_rsp_valid),
      .pf_lookup_rsp_i      (tier_cold_pf_lookup_rsp),
      .m_axi_arid_o         (m_axi_arid_o),
      .m_axi_araddr_o       (m_axi_araddr_o),
      .m_axi_arlen_o        (m_axi_arlen_o),
      .m_axi_arsize_o       (m_axi_arsize_o),
      .m_axi_arburst_o      (m_axi_arburst_o),
      .m_axi_arvalid_o      (m_axi_arvalid_o),
      .m_axi_arready_i      (m_axi_arready_i),
      .m_axi_rid_i          (m_axi_rid_i),
      .m_axi_rdata_i        (m_axi_rdata_i),
      .m_axi_rresp_i        (m_axi_rresp_i),
      .m_axi_rlast_i        (m_axi_rlast_i),
      .m_axi_rvalid_i       (m_axi_rvalid_i),
      .m_axi_rready_o       (m_axi_rready_o),
      .power_idle_o         (cold_power_idle),
      .count_o              (cold_regs_count),
      .irq_o                (cold_regs_irq)
  );

  kz_power u_power (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (regs_cfg),
      .init_done_i       (tier_init_done),
      .qreqn_i           (qreqn_i),
      .qacceptn_o        (qacceptn_o),
      .qdeny_o           (qdeny_o),
      .qactive_o         (qactive_o),
      .axis_tvalid_i     (s_axis_tvalid_i),
      .axi_arvalid_i     (s_axi_arvalid_i),
      .axi_awvalid_i     (s_axi_awvalid_i),
      .axi_wvalid_i      (s_axi_wvalid_i),
      .psel_i            (psel_i),
      .ingest_idle_i     (ingest_power_idle),
      .ingest_open_i     (ingest_power_open),
      .ts_idle_i         (ts_power_idle),
      .cam_idle_i        (cam_power_idle),
      .build_idle_i      (build_power_idle),
      .migrate_idle_i    (migrate_power_idle),
      .bursts_idle_i     (migrate_power_bursts_idle),
      .read_idle_i       (read_path_idle),
      .announce_valid_i  (ingest_announce.valid),
      .ts_beat_valid_i   (ingest_ts_valid),
      .cam_beat_valid_i  (ts_cam_valid),
      .build_beat_valid_i(cam_build_valid),
      .cmd_valid_i       (regs_power_cmd_valid),
      .cmd_held_i        (regs_power_cmd_held),
      .tier_evt_valid_i  (tier_evt.valid),
      .regs_idle_i       (regs_power_idle),
      .regs_event_i      (regs_power_event),
      .hot_idle_i        (hot_power_idle),
      .hot_req_valid_i   (hot_power_req_valid),
      .migrate_wake_i    (migrate_power_wake),
      .drain_valid_i     (ingest_migrate_drain_valid),
      .ingest_wake_i     (ingest_power_wake),
      .status_req_valid_i(regs_ingest_status_valid),
      .check_rsp_valid_i (tier_ingest_check_rsp_valid),
      .tier_idle_i       (tier_power_idle),
      .tier_req_valid_i  (tier_power_req_valid),
      .decomp_idle_i     (decomp_power_idle),
      .read_event_i      (read_power_event),
      .cold_idle_i       (cold_power_idle),
      .stage_valid_i     (cold_power_stage_valid),
      .ts_clk_en_o       (power_ts_clk_en),
      .cam_clk_en_o      (power_cam_clk_en),
      .build_clk_en_o    (power_build_clk_en),
      .regs_clk_en_o     (power_regs_clk_en),
      .hot_clk_en_o      (power_hot_clk_en),
      .migrate_clk_en_o  (power_migrate_clk_en),
      .ingest_clk_en_o   (power_ingest_clk_en),
      .tier_clk_en_o     (power_tier_clk_en),
      .read_clk_en_o     (power_read_clk_en),
      .cold_clk_en_o     (power_cold_clk_en),
      .ingest_flush_o    (power_ingest_flush),
      .migrate_hold_o    (power_migrate_hold),
      .port_block_o      (power_port_block),
      .stopped_o         (power_regs_stopped),
      .count_o           (power_regs_count),
      .irq_o             (power_regs_irq)
  );

endmodule
