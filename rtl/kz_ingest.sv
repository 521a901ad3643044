// Ingest and classifier unit: record buffer, frame decisions and the encode beat stream.
module kz_ingest
  import kz_pkg::*;
  import kz_ingest_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic port_block_i,

    input  logic [AXIS_DATA_W-1:0] s_axis_tdata_i,
    input  logic [AXIS_KEEP_W-1:0] s_axis_tkeep_i,
    input  logic                   s_axis_tlast_i,
    input  logic [   STREAM_W-1:0] s_axis_tid_i,
    input  logic                   s_axis_tvalid_i,
    output logic                   s_axis_tready_o,

    input kz_cfg_t                      cfg_i,
    input kz_stream_cfg_t [STREAMS-1:0] stream_cfg_i,
    input kz_cmd_t                      cmd_i,

    output kz_announce_t announce_o,
    output kz_beat_t     beat_o,
    output logic         beat_valid_o,
    input  logic         beat_ready_i,

    input  logic [ PAGE_COUNT_W-1:0] hot_avail_pages_i,
    output logic                     hot_resv_valid_o,
    output logic [FRAME_PAGES_W-1:0] hot_resv_pages_o,

    output logic           tier_check_valid_o,
    output kz_frame_idx_t  tier_check_idx_o,
    input  logic           tier_check_ready_i,
    input  logic           tier_check_rsp_valid_i,
    input  kz_tier_entry_t tier_check_rsp_i,
    input  logic           tier_hotq_nonempty_i,
    input  kz_tier_evt_t   tier_evt_i,

    output logic          migrate_urgent_o,
    output logic          migrate_drain_valid_o,
    output kz_frame_idx_t migrate_drain_idx_o,

    input  logic                             status_req_valid_i,
    input  logic              [STREAM_W-1:0] status_req_stream_i,
    output logic                             status_rsp_valid_o,
    output kz_stream_status_t                status_rsp_o,

    input  logic power_flush_i,
    output logic power_idle_o,
    output logic power_open_o,
    output logic power_wake_o,

    output kz_count_t count_o,
    output kz_irq_t   irq_o
);

  // ==========================================================================
  // WIRES
  // ==========================================================================
  // Beat of the AXI4-Stream port as held in the input slice
  typedef struct packed {
    logic [AXIS_DATA_W-1:0] data;
    logic [AXIS_KEEP_W-1:0] keep;
    logic                   last;
    logic [STREAM_W-1:0]    tid;
  } kz_ingest_axis_t;

  logic                                         rx_buf_alloc_valid;
  logic                                         buf_rx_alloc_ready;
  kz_chunk_t                                    buf_rx_alloc_chunk;
  logic                                         rx_buf_link_valid;
  kz_chunk_t                                    rx_buf_link_prev;
  kz_chunk_t                                    rx_buf_link_read;
  kz_chunk_t                                    buf_rx_link_next;
  kz_ingest_splice_t                            rx_buf_splice;
  logic                                         rx_buf_room;
  logic                                         rx_buf_desc_valid;
  kz_ingest_desc_t                              rx_buf_desc;
  logic                                         rx_ram_wr_valid;
  logic              [          BUF_ADDR_W-1:0] rx_ram_wr_addr;
  logic              [         AXIS_DATA_W-1:0] rx_ram_wr_data;
  logic              [         AXIS_DATA_W-1:0] rx_ram_wr_mask;
  logic                                         rx_accepted;
  logic                                         rx_drop_format;
  logic                                         rx_drop_tid;
  logic                                         rx_idle;

  logic                                         port_open;
  logic                                         slice_in_valid;
  logic                                         slice_in_ready;
  kz_ingest_axis_t                              slice_in_data;
  logic                                         slice_out_valid;
  logic                                         slice_out_ready;
  kz_ingest_axis_t                              slice_out_data;

  logic                                         buf_class_head_valid;
  kz_ingest_desc_t                              buf_class_head;
  logic                                         buf_class_next_valid;
  kz_ingest_desc_t                              buf_class_next;
  logic                                         buf_class_overflow;
  logic                                         class_buf_pop;
  logic                                         class_buf_drop;
  logic                                         class_buf_lock;
  logic                                         class_ram_rd_valid;
  kz_chunk_t                                    class_ram_rd_chunk;
  logic              [       CHUNK_COUNT_W-1:0] buf_free_count;
  logic              [$clog2(DESC_DEPTH+1)-1:0] buf_desc_count;

  logic                                         class_out_valid;
  kz_ingest_work_t                              class_out_work;
  logic                                         out_class_ready;
  logic                                         out_class_rec_start;
  logic                                         out_class_close_done;
  logic                                         class_open;
  logic                                         class_idle;
  logic                                         class_wake;
  logic                                         class_drop_mode;
  logic                                         class_drop_disabled;
  logic                                         class_drop_blocked;

  logic                                         out_ram_rd_valid;
  logic              [          BUF_ADDR_W-1:0] out_ram_rd_addr;
  logic              [         AXIS_DATA_W-1:0] ram_out_rdata;
  kz_chunk_t                                    out_buf_link_read;
  kz_chunk_t                                    buf_out_link_next;
  kz_ingest_splice_t                            out_buf_splice;
  logic                                         out_idle;

  // ==========================================================================
  // INPUT SLICE
  // ==========================================================================
  // Every AXI4-Stream input goes straight into the slice flops, because the
  // input delay leaves too little of the cycle for the receiver. The port is
  // closed in reset, in the init sweep and under a port block.
  assign port_open      = init_done_i && !port_block_i;
  assign slice_in_valid = s_axis_tvalid_i && port_open;

  // The receiver takes the port state a cycle late, which keeps the port
  // controls out of the chunk links. The slice is empty when the port closes,
  // since a port block follows a quiescent cycle with no valid at the port.
  logic rx_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_open_q <= 1'b0;
    end else if (rx_open_q != port_open) begin
      rx_open_q <= port_open;
    end
  end

  assign s_axis_tready_o = slice_in_ready && port_open;

  always_comb begin
    slice_in_data.data = s_axis_tdata_i;
    slice_in_data.keep = s_axis_tkeep_i;
    slice_in_data.last = s_axis_tlast_i;
    slice_in_data.tid  = s_axis_tid_i;
  end

  kz_axis_slice #(
      .DATA_W($bits(kz_ingest_axis_t))
  ) u_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (slice_in_valid),
      .in_ready_o (slice_in_ready),
      .in_data_i  (slice_in_data),
      .out_valid_o(slice_out_valid),
      .out_ready_i(slice_out_ready),
      .out_data_o (slice_out_data)
  );

  // ==========================================================================
  // UNITS
  // ==========================================================================
  kz_ingest_rx u_rx (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .port_open_i         (rx_open_q),
      .s_axis_tdata_i      (slice_out_data.data),
      .s_axis_tkeep_i      (slice_out_data.keep),
      .s_axis_tlast_i      (slice_out_data.last),
      .s_axis_tid_i        (slice_out_data.tid),
      .s_axis_tvalid_i     (slice_out_valid),
      .s_axis_tready_o     (slice_out_ready),
      .buf_rx_alloc_ready_i(buf_rx_alloc_ready),
      .buf_rx_alloc_chunk_i(buf_rx_alloc_chunk),
      .rx_buf_alloc_valid_o(rx_buf_alloc_valid),
      .rx_buf_link_valid_o (rx_buf_link_valid),
      .rx_buf_link_prev_o  (rx_buf_link_prev),
      .rx_buf_link_read_o  (rx_buf_link_read),
      .buf_rx_link_next_i  (buf_rx_link_next),
      .rx_buf_splice_o     (rx_buf_splice),
      .rx_buf_room_o       (rx_buf_room),
      .rx_buf_desc_valid_o (rx_buf_desc_valid),
      .rx_buf_desc_o       (rx_buf_desc),
      .rx_ram_wr_valid_o   (rx_ram_wr_valid),
      .rx_ram_wr_addr_o    (rx_ram_wr_addr),
      .rx_ram_wr_data_o    (rx_ram_wr_data),
      .rx_ram_wr_mask_o    (rx_ram_wr_mask),
      .rx_accepted_o       (rx_accepted),
      .rx_drop_format_o    (rx_drop_format),
      .rx_drop_tid_o       (rx_drop_tid),
      .rx_idle_o           (rx_idle)
  );

  kz_ingest_buf u_buf (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_ovf_drop_i        (cfg_i.ovf_drop),
      .rx_buf_alloc_valid_i  (rx_buf_alloc_valid),
      .buf_rx_alloc_ready_o  (buf_rx_alloc_ready),
      .buf_rx_alloc_chunk_o  (buf_rx_alloc_chunk),
      .rx_buf_link_valid_i   (rx_buf_link_valid),
      .rx_buf_link_prev_i    (rx_buf_link_prev),
      .rx_buf_link_read_i    (rx_buf_link_read),
      .buf_rx_link_next_o    (buf_rx_link_next),
      .rx_buf_splice_i       (rx_buf_splice),
      .rx_buf_room_i         (rx_buf_room),
      .rx_buf_desc_valid_i   (rx_buf_desc_valid),
      .rx_buf_desc_i         (rx_buf_desc),
      .buf_class_head_valid_o(buf_class_head_valid),
      .buf_class_head_o      (buf_class_head),
      .buf_class_next_valid_o(buf_class_next_valid),
      .buf_class_next_o      (buf_class_next),
      .class_buf_pop_i       (class_buf_pop),
      .class_buf_drop_i      (class_buf_drop),
      .class_buf_lock_i      (class_buf_lock),
      .buf_class_overflow_o  (buf_class_overflow),
      .out_buf_link_read_i   (out_buf_link_read),
      .buf_out_link_next_o   (buf_out_link_next),
      .out_buf_splice_i      (out_buf_splice),
      .buf_free_count_o      (buf_free_count),
      .buf_desc_count_o      (buf_desc_count)
  );

  kz_ingest_class u_class (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg_i),
      .stream_cfg_i          (stream_cfg_i),
      .cmd_i                 (cmd_i),
      .power_flush_i         (power_flush_i),
      .power_stopped_i       (port_block_i),
      .buf_class_head_valid_i(buf_class_head_valid),
      .buf_class_head_i      (buf_class_head),
      .buf_class_next_valid_i(buf_class_next_valid),
      .buf_class_next_i      (buf_class_next),
      .buf_class_overflow_i  (buf_class_overflow),
      .class_buf_pop_o       (class_buf_pop),
      .class_buf_drop_o      (class_buf_drop),
      .class_buf_lock_o      (class_buf_lock),
      .class_ram_rd_valid_o  (class_ram_rd_valid),
      .class_ram_rd_chunk_o  (class_ram_rd_chunk),
      .ram_class_rdata_i     (ram_out_rdata),
      .class_out_valid_o     (class_out_valid),
      .class_out_work_o      (class_out_work),
      .out_class_ready_i     (out_class_ready),
      .out_class_rec_start_i (out_class_rec_start),
      .out_class_close_done_i(out_class_close_done),
      .announce_o            (announce_o),
      .hot_avail_pages_i     (hot_avail_pages_i),
      .hot_resv_valid_o      (hot_resv_valid_o),
      .hot_resv_pages_o      (hot_resv_pages_o),
      .tier_check_valid_o    (tier_check_valid_o),
      .tier_check_idx_o      (tier_check_idx_o),
      .tier_check_ready_i    (tier_check_ready_i),
      .tier_check_rsp_valid_i(tier_check_rsp_valid_i),
      .tier_check_rsp_i      (tier_check_rsp_i),
      .tier_hotq_nonempty_i  (tier_hotq_nonempty_i),
      .tier_evt_i            (tier_evt_i),
      .migrate_urgent_o      (migrate_urgent_o),
      .migrate_drain_valid_o (migrate_drain_valid_o),
      .migrate_drain_idx_o   (migrate_drain_idx_o),
      .status_req_valid_i    (status_req_valid_i),
      .status_req_stream_i   (status_req_stream_i),
      .status_rsp_valid_o    (status_rsp_valid_o),
      .status_rsp_o          (status_rsp_o),
      .class_open_o          (class_open),
      .class_idle_o          (class_idle),
      .class_wake_o          (class_wake),
      .class_drop_mode_o     (class_drop_mode),
      .class_drop_disabled_o (class_drop_disabled),
      .class_drop_blocked_o  (class_drop_blocked)
  );

  kz_ingest_out u_out (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .class_out_valid_i     (class_out_valid),
      .class_out_ram_busy_i  (class_ram_rd_valid),
      .class_out_work_i      (class_out_work),
      .out_class_ready_o     (out_class_ready),
      .out_class_rec_start_o (out_class_rec_start),
      .out_class_close_done_o(out_class_close_done),
      .out_ram_rd_valid_o    (out_ram_rd_valid),
      .out_ram_rd_addr_o     (out_ram_rd_addr),
      .ram_out_rdata_i       (ram_out_rdata),
      .out_buf_link_read_o   (out_buf_link_read),
      .buf_out_link_next_i   (buf_out_link_next),
      .out_buf_splice_o      (out_buf_splice),
      .beat_o                (beat_o),
      .beat_valid_o          (beat_valid_o),
      .beat_ready_i          (beat_ready_i),
      .out_idle_o            (out_idle)
  );

  // ==========================================================================
  // RECORD BUFFER
  // ==========================================================================  // The classifier's timestamp reads go first; the beat path holds back in
  // that cycle.
  logic                  ram_rd_valid;
  logic [BUF_ADDR_W-1:0] ram_rd_addr;

  assign ram_rd_valid = out_ram_rd_valid || class_ram_rd_valid;
  assign ram_rd_addr  = class_ram_rd_valid ? {class_ram_rd_chunk, CHUNK_WORD_W'(0)}
                                           : out_ram_rd_addr;

  kz_ram_2p #(
      .DEPTH(BUF_WORDS),
      .WIDTH(AXIS_DATA_W)
  ) u_buffer (
      .clk_i    (clk_i),
      .rd_cs_i  (ram_rd_valid),
      .rd_addr_i(ram_rd_addr),
      .rdata_o  (ram_out_rdata),
      .wr_cs_i  (rx_ram_wr_valid),
      .wr_addr_i(rx_ram_wr_addr),
      .wdata_i  (rx_ram_wr_data),
      .wmask_i  (rx_ram_wr_mask)
  );

  // ==========================================================================
  // EVENTS AND POWER
  // ==========================================================================
  kz_count_t count_d;
  kz_irq_t   irq_d;
  logic      event_en;

  always_comb begin
    count_d = '0;
    count_d.rec_accepted = rx_accepted;
    count_d.drop_format = rx_drop_format;
    count_d.drop_tid = rx_drop_tid;
    count_d.drop_mode = class_drop_mode;
    count_d.drop_disabled = class_drop_disabled;
    count_d.drop_overflow = buf_class_overflow;
    count_d.drop_blocked = class_drop_blocked;
    irq_d = '0;
    irq_d.stream_blocked = class_drop_blocked;
    irq_d.drop            = rx_drop_format || rx_drop_tid || class_drop_mode
                          || class_drop_disabled || buf_class_overflow || class_drop_blocked;
  end

  assign event_en = (count_d != '0) || (count_o != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_o <= '0;
      irq_o   <= '0;
    end else if (event_en) begin
      count_o <= count_d;
      irq_o   <= irq_d;
    end
  end

  assign power_open_o = class_open;
  assign power_idle_o = (buf_free_count == CHUNK_COUNT_W'(CHUNKS)) && rx_idle && class_idle
                      && out_idle && !slice_out_valid;

  // The clock of the unit may stop while this is low and the ports are
  // quiet. The age epoch keeps it running while a frame is open.
  assign power_wake_o = !power_idle_o || class_wake || (count_o != '0) || (rx_open_q != port_open);

  logic unused_count;
  assign unused_count = ^buf_desc_count;

endmodule
