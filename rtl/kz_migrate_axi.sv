// Migration burst engine: page walk, hot-tier read-ahead, AXI4 write bursts and re-issue of failed bursts.
module kz_migrate_axi
  import kz_pkg::*;
  import kz_migrate_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [23:0] cold_base_i,

    input  logic          frame_valid_i,
    input  kz_mig_frame_t frame_i,
    output logic          frame_ready_o,

    output logic                    start_valid_o,
    output logic [FRAME_SLOT_W-1:0] start_slot_o,
    output logic                    start_last_o,
    input  logic [ FRAME_SLOTS-1:0] slot_failed_i,
    output logic                    skip_valid_o,
    output logic                    resp_valid_o,
    output logic [FRAME_SLOT_W-1:0] resp_slot_o,
    output logic                    resp_ok_o,
    input  logic                    resp_retry_i,

    output logic                    hot_rd_valid_o,
    output kz_hot_rd_t              hot_rd_o,
    input  logic                    hot_rd_ready_i,
    input  logic                    hot_rdata_valid_i,
    input  logic       [WORD_W-1:0] hot_rdata_i,
    output logic       [PAGE_W-1:0] hot_link_page_o,
    input  logic       [PAGE_W-1:0] hot_link_next_i,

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

    output logic bursts_idle_o,
    output logic idle_o
);

  localparam int unsigned HDR_LEN_WORD = 2;  // payload length in bits 15:0
  localparam int unsigned JOB_W = $bits(kz_mig_job_t);
  localparam int unsigned WBEAT_W = $bits(kz_mig_wbeat_t);
  localparam int unsigned W_COUNT_W = $clog2(W_DEPTH + 1);
  localparam logic [BEAT_W-1:0] PAGE_BEATS = BEAT_W'(PAGE_WORDS);
  localparam logic [FRAME_BYTES_W-1:0] PAGE_SIZE = FRAME_BYTES_W'(PAGE_BYTES);

  // ==========================================================================
  // CURRENT FRAME
  // ==========================================================================
  // The frame's length is in its header, so word 2 of the first page is read
  // before the first burst. Bursts then follow the page chain.
  typedef enum logic [1:0] {
    HDR_NEED,
    HDR_WAIT,
    HDR_DONE
  } kz_hdr_state_e;

  logic                              cur_valid_q;
  logic          [ FRAME_SLOT_W-1:0] cur_slot_q;
  logic          [       PAGE_W-1:0] cur_page_q;
  logic          [FRAME_PAGES_W-1:0] cur_pages_q;  // pages not yet started
  logic          [      BLOCK_W-1:0] cur_block_q;
  logic          [FRAME_BYTES_W-1:0] cur_bytes_q;  // bytes from the current page on
  kz_hdr_state_e                     hdr_state_q;
  kz_hdr_state_e                     hdr_state_d;
  logic                              frame_take;
  logic                              page_take;
  logic                              page_skip;
  logic                              cur_last;
  logic          [       BEAT_W-1:0] cur_beats;
  logic          [   WORD_BYTES-1:0] cur_strb;
  logic          [FRAME_BYTES_W-1:0] last_bytes;

  assign frame_ready_o = !cur_valid_q;
  assign frame_take    = frame_valid_i && frame_ready_o;
  assign cur_last      = cur_pages_q == FRAME_PAGES_W'(1);
  assign last_bytes    = cur_bytes_q + FRAME_BYTES_W'(WORD_BYTES - 1);

  // A last page is at most 256 bytes. A header that says otherwise still
  // gives a legal burst.
  always_comb begin
    cur_beats = PAGE_BEATS;
    cur_strb  = '1;
    if (cur_last && (cur_bytes_q <= PAGE_SIZE)) begin
      cur_beats = BEAT_W'(last_bytes >> 3);
      if (cur_bytes_q[2:0] != '0) begin
        cur_strb = WORD_BYTES'(8'hFF >> (4'd8 - {1'b0, cur_bytes_q[2:0]}));
      end
    end
  end

  assign hot_link_page_o = cur_page_q;

  // A frame that failed past its retries writes none of its pages that have
  // not started.
  assign page_skip = cur_valid_q && (hdr_state_q == HDR_DONE) && slot_failed_i[cur_slot_q]
                  && !page_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else if (frame_take || (page_take && cur_last) || page_skip) begin
      cur_valid_q <= frame_take;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_slot_q  <= '0;
      cur_page_q  <= '0;
      cur_pages_q <= '0;
      cur_block_q <= '0;
    end else if (frame_take) begin
      cur_slot_q  <= frame_i.slot;
      cur_page_q  <= frame_i.first_page;
      cur_pages_q <= frame_i.pages;
      cur_block_q <= frame_i.block;
    end else if (page_take) begin
      cur_page_q  <= hot_link_next_i;
      cur_pages_q <= cur_pages_q - 1'b1;
      cur_block_q <= cur_block_q + 1'b1;
    end
  end

  // ==========================================================================
  // READ-AHEAD
  // ==========================================================================
  // Hot-tier read data arrives late in the cycle after the grant and is
  // registered before anything looks at it.
  logic                         job_active_q;
  kz_mig_job_t                  job_q;
  logic        [    BEAT_W-1:0] job_word_q;
  logic                         job_start;
  kz_mig_job_t                  job_d;
  logic                         hdr_issue;
  logic                         data_issue;
  logic                         rd_grant;
  logic                         job_last_word;
  logic                         job_end;
  logic        [ W_COUNT_W-1:0] w_count;
  logic                         credit_ok;

  logic                         p1_valid_q;  // read granted, data on the bus
  logic                         p1_hdr_q;
  logic                         p1_last_q;
  logic        [WORD_BYTES-1:0] p1_strb_q;
  logic                         p2_valid_q;  // data registered
  logic                         p2_hdr_q;
  logic                         p2_last_q;
  logic        [WORD_BYTES-1:0] p2_strb_q;
  logic        [    WORD_W-1:0] p2_data_q;
  logic                         p_en;

  assign credit_ok = (W_COUNT_W'(w_count) + W_COUNT_W'(p1_valid_q) + W_COUNT_W'(p2_valid_q))
                   < W_COUNT_W'(W_DEPTH);
  // The next frame's header word goes ahead of the current burst's words,
  // which costs the W channel at most one beat per frame.
  // A read that waits for its bank is held until granted.
  logic data_wait_q;

  assign hdr_issue  = cur_valid_q && (hdr_state_q == HDR_NEED) && !data_wait_q;
  assign data_issue = job_active_q && credit_ok && !hdr_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_wait_q <= 1'b0;
    end else if (data_issue || data_wait_q) begin
      data_wait_q <= data_issue && !hot_rd_ready_i;
    end
  end

  assign hot_rd_valid_o = data_issue || hdr_issue;
  always_comb begin
    hot_rd_o.page = job_q.page;
    hot_rd_o.word = PAGE_WORD_W'(job_word_q);
    if (hdr_issue) begin
      hot_rd_o.page = cur_page_q;
      hot_rd_o.word = PAGE_WORD_W'(HDR_LEN_WORD);
    end
  end

  assign rd_grant      = hot_rd_valid_o && hot_rd_ready_i;
  assign job_last_word = job_word_q == (job_q.beats - 1'b1);
  assign job_end       = data_issue && rd_grant && job_last_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q <= 1'b0;
    end else if (job_start || job_end) begin
      job_active_q <= job_start;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else if (job_start) begin
      job_q <= job_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_word_q <= '0;
    end else if (job_start || (data_issue && rd_grant)) begin
      job_word_q <= job_start ? '0 : job_word_q + 1'b1;
    end
  end

  assign p_en = rd_grant || p1_valid_q || p2_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_hdr_q   <= 1'b0;
      p1_last_q  <= 1'b0;
      p1_strb_q  <= '0;
      p2_valid_q <= 1'b0;
      p2_hdr_q   <= 1'b0;
      p2_last_q  <= 1'b0;
      p2_strb_q  <= '0;
    end else if (p_en) begin
      p1_valid_q <= rd_grant;
      p1_hdr_q   <= !data_issue;
      p1_last_q  <= job_last_word;
      p1_strb_q  <= job_last_word ? job_q.last_strb : '1;
      p2_valid_q <= p1_valid_q;
      p2_hdr_q   <= p1_hdr_q;
      p2_last_q  <= p1_last_q;
      p2_strb_q  <= p1_strb_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_data_q <= '0;
    end else if (p1_valid_q) begin
      p2_data_q <= hot_rdata_i;
    end
  end

  // header word: frame bytes are the header and the payload
  always_comb begin
    hdr_state_d = hdr_state_q;
    if (frame_take) begin
      hdr_state_d = HDR_NEED;
    end else if (hdr_issue && rd_grant) begin
      hdr_state_d = HDR_WAIT;
    end else if (p2_valid_q && p2_hdr_q) begin
      hdr_state_d = HDR_DONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_state_q <= HDR_NEED;
    end else if (hdr_state_d != hdr_state_q) begin
      hdr_state_q <= hdr_state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_bytes_q <= '0;
    end else if (p2_valid_q && p2_hdr_q) begin
      cur_bytes_q <= FRAME_BYTES_W'(HDR_BYTES) + FRAME_BYTES_W'(p2_data_q[15:0]);
    end else if (page_take) begin
      cur_bytes_q <= cur_bytes_q - PAGE_SIZE;
    end
  end

  // ==========================================================================
  // W CHANNEL
  // ==========================================================================
  // A burst's beats leave only after its AW, so the count of AWs ahead of
  // the W channel gates WVALID.
  kz_mig_wbeat_t                     w_in;
  kz_mig_wbeat_t                     w_out;
  logic                              w_valid;
  logic                              w_room;
  logic                              w_fire;
  logic          [BURST_COUNT_W-1:0] aw_ahead_q;
  logic                              aw_fire;
  logic                              w_last_fire;

  // Bytes past the frame's end were never written in the hot page, so the
  // lanes left out of the strobe are sent as zero.
  for (genvar lane = 0; lane < WORD_BYTES; lane++) begin : g_lane
    assign w_in.data[8*lane+:8] = p2_strb_q[lane] ? p2_data_q[8*lane+:8] : 8'h00;
  end
  assign w_in.strb = p2_strb_q;
  assign w_in.last = p2_last_q;

  kz_fifo #(
      .WIDTH(WBEAT_W),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (p2_valid_q && !p2_hdr_q),
      .in_ready_o (w_room),
      .in_data_i  (w_in),
      .out_valid_o(w_valid),
      .out_ready_i(w_fire),
      .out_data_o (w_out),
      .count_o    (w_count)
  );

  assign m_axi_wvalid_o = w_valid && (aw_ahead_q != '0);
  assign m_axi_wdata_o  = w_out.data;
  assign m_axi_wstrb_o  = w_out.strb;
  assign m_axi_wlast_o  = w_out.last;
  assign w_fire         = m_axi_wvalid_o && m_axi_wready_i;
  assign w_last_fire    = w_fire && w_out.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ahead_q <= '0;
    end else if (aw_fire != w_last_fire) begin
      aw_ahead_q <= aw_fire ? aw_ahead_q + 1'b1 : aw_ahead_q - 1'b1;
    end
  end

  // ==========================================================================
  // BURST START
  // ==========================================================================
  // Re-issues go first, so a new page starts only while none waits and needs
  // just a free place among the eight bursts in flight. Bursts in flight and
  // re-issues waiting then never exceed eight together, and a failed burst
  // always finds room to wait.
  logic                                   aw_load_q;  // AW built in this cycle
  logic                                   aw_valid_q;
  logic        [            M_ADDR_W-1:0] aw_addr_q;
  logic        [                     7:0] aw_len_q;
  logic                                   retry_valid;
  kz_mig_job_t                            retry_job;
  logic                                   retry_pop;
  logic        [$clog2(BURSTS_MAX+1)-1:0] retry_count;
  logic        [$clog2(BURSTS_MAX+1)-1:0] burst_count;
  logic                                   burst_push;
  logic                                   burst_room;
  logic                                   retry_room;
  logic                                   burst_valid;
  kz_mig_job_t                            burst_head;
  logic                                   b_fire;
  logic                                   start_free;
  logic                                   room_new;

  // The next burst starts in the cycle of the last read of the one before,
  // so reads run back to back.
  assign start_free = (!job_active_q || job_end) && !aw_load_q && !aw_valid_q;
  assign room_new = burst_count < BURST_COUNT_W'(BURSTS_MAX);
  assign retry_pop = start_free && retry_valid;
  assign page_take  = start_free && !retry_valid && cur_valid_q && (hdr_state_q == HDR_DONE)
                   && room_new;
  assign job_start = retry_pop || page_take;
  assign burst_push = job_start;

  always_comb begin
    job_d = retry_job;
    if (!retry_valid) begin
      job_d.slot      = cur_slot_q;
      job_d.page      = cur_page_q;
      job_d.block     = cur_block_q;
      job_d.beats     = cur_beats;
      job_d.last_strb = cur_strb;
    end
  end

  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;

  // The AW is built from the registered job in the cycle after the start,
  // which keeps the base adder out of the start decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_load_q <= 1'b0;
    end else if (job_start || aw_load_q) begin
      aw_load_q <= job_start;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load_q || aw_fire) begin
      aw_valid_q <= aw_load_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_addr_q <= '0;
      aw_len_q  <= '0;
    end else if (aw_load_q) begin
      aw_addr_q <= {cold_base_i + job_q.block, 8'h00};
      aw_len_q  <= 8'(job_q.beats - 1'b1);
    end
  end

  assign m_axi_awid_o    = '0;
  assign m_axi_awaddr_o  = aw_addr_q;
  assign m_axi_awlen_o   = aw_len_q;
  assign m_axi_awsize_o  = 3'd3;
  assign m_axi_awburst_o = AXI_BURST_INCR;
  assign m_axi_awvalid_o = aw_valid_q;

  assign start_valid_o = page_take;
  assign start_slot_o  = cur_slot_q;
  assign start_last_o  = cur_last;
  assign skip_valid_o  = page_skip;

  // ==========================================================================
  // BURSTS IN FLIGHT AND RESPONSES
  // ==========================================================================
  // AWID is always 0, so responses return in AW order.
  kz_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(BURSTS_MAX)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (burst_push),
      .in_ready_o (burst_room),
      .in_data_i  (job_d),
      .out_valid_o(burst_valid),
      .out_ready_i(b_fire),
      .out_data_o (burst_head),
      .count_o    (burst_count)
  );

  assign m_axi_bready_o = 1'b1;
  assign b_fire         = m_axi_bvalid_i && burst_valid;
  assign resp_valid_o   = b_fire;
  assign resp_slot_o    = burst_head.slot;
  assign resp_ok_o      = !m_axi_bresp_i[1];

  kz_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(BURSTS_MAX)
  ) u_retries (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (b_fire && m_axi_bresp_i[1] && resp_retry_i),
      .in_ready_o (retry_room),
      .in_data_i  (burst_head),
      .out_valid_o(retry_valid),
      .out_ready_i(retry_pop),
      .out_data_o (retry_job),
      .count_o    (retry_count)
  );

  assign bursts_idle_o = !burst_valid && !retry_valid && !aw_load_q && !aw_valid_q;
  assign idle_o = bursts_idle_o && !cur_valid_q && !job_active_q && !w_valid && !p1_valid_q
               && !p2_valid_q;

  logic unused_axi;
  assign unused_axi = ^{retry_count, m_axi_bid_i, m_axi_bresp_i[0], hot_rdata_valid_i, w_room, burst_room,
                        retry_room, job_q.slot};

endmodule
