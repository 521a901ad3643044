// Frame decompressor: header check, resume state and RAW, LZSS, TS and TS+LZSS decode of hot or staged frames.
module kz_decomp
  import kz_pkg::*;
  import kz_decomp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        req_valid_i,
    input  kz_dec_req_t req_i,
    output logic        req_ready_o,

    output logic       out_valid_o,
    output logic [7:0] out_data_o,
    output logic       out_error_o,
    input  logic       out_ready_i,

    output logic                    hot_rd_valid_o,
    output kz_hot_rd_t              hot_rd_o,
    input  logic                    hot_rd_ready_i,
    input  logic                    hot_rdata_valid_i,
    input  logic       [WORD_W-1:0] hot_rdata_i,
    output logic       [PAGE_W-1:0] hot_link_page_o,
    input  logic       [PAGE_W-1:0] hot_link_next_i,

    output logic                           stage_req_valid_o,
    output kz_stage_req_t                  stage_req_o,
    input  logic                           stage_req_ready_i,
    input  logic                           stage_rsp_valid_i,
    input  logic                           stage_rsp_error_i,
    input  logic                           stage_rsp_buf_i,
    output logic          [STAGE_BUFS-1:0] stage_hold_o,
    output logic                           stage_rd_valid_o,
    output kz_stage_rd_t                   stage_rd_o,
    input  logic          [    WORD_W-1:0] stage_rdata_i,

    output logic power_idle_o,  // no request, job, read or output byte in flight

    /* verilator lint_off UNUSEDSIGNAL */  // every event kind clears the resume state
    input kz_tier_evt_t tier_evt_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned EVT_HISTORY = 2;  // cycles from a lookup's answer to its request
  localparam logic [POS_W-1:0] PAYLOAD_POS = POS_W'(HDR_BYTES);

  // ==========================================================================
  // PENDING REQUEST
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // state and spare bits of the entry
  kz_dec_req_t pend_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        pend_valid_q;
  logic        req_fire;
  logic        job_start;

  assign req_ready_o = !pend_valid_q;
  assign req_fire    = req_valid_i && req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
    end else if (req_fire || job_start) begin
      pend_valid_q <= req_fire;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else if (req_fire) begin
      pend_q <= req_i;
    end
  end

  // ==========================================================================
  // EVENTS OF WAITING REQUESTS
  // ==========================================================================
  // A request left the tier table a few cycles before it reaches us, so the
  // events of those cycles are kept. An event for a request that waits marks
  // it, and its decode then leaves no resume state behind.
  logic [EVT_HISTORY-1:0] evt_seen_q;
  kz_frame_idx_t [EVT_HISTORY-1:0] evt_idx_q;
  logic evt_seen_en;
  logic req_evt;
  logic pend_evt_q;
  logic evt_pend;

  assign evt_seen_en = tier_evt_i.valid || (evt_seen_q != '0);
  assign evt_pend = tier_evt_i.valid && (tier_evt_i.idx == pend_q.idx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_seen_q <= '0;
      evt_idx_q  <= '0;
    end else if (evt_seen_en) begin
      evt_seen_q <= {evt_seen_q[EVT_HISTORY-2:0], tier_evt_i.valid};
      evt_idx_q  <= {evt_idx_q[EVT_HISTORY-2:0], tier_evt_i.idx};
    end
  end

  always_comb begin
    req_evt = tier_evt_i.valid && (tier_evt_i.idx == req_i.idx);
    for (int k = 0; k < EVT_HISTORY; k++) begin
      if (evt_seen_q[k] && (evt_idx_q[k] == req_i.idx)) begin
        req_evt = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_evt_q <= 1'b0;
    end else if (req_fire || (pend_valid_q && evt_pend)) begin
      pend_evt_q <= req_fire ? req_evt : 1'b1;
    end
  end

  // ==========================================================================
  // JOB START
  // ==========================================================================
  // A request of the tagged frame at or after the point where the last one
  // stopped continues the decode. RAW frames seek by page instead whenever the
  // request does not start exactly there. Any other request of the tagged
  // frame decodes it again from its first payload byte without a new header
  // check, and a request of another frame restarts.
  logic                              job_valid_q;
  logic          [    RAW_LEN_W-1:0] job_left_q;
  logic          [     OFFSET_W-1:0] job_offset_q;
  logic                              job_error_q;
  logic                              job_end;

  kz_frame_idx_t                     tag_idx_q;
  logic          [        SEQ_W-1:0] tag_seq_q;
  logic          [ COLD_BLOCK_W-1:0] tag_loc_q;
  logic                              tag_cold_q;
  logic          [    RAW_LEN_W-1:0] tag_raw_len_q;
  logic          [FRAME_PAGES_W-1:0] tag_pages_q;
  logic          [    RAW_LEN_W-1:0] tag_next_q;
  logic                              tag_valid_q;
  logic                              tag_armed_q;

  kz_mode_e                          hdr_mode_q;
  kz_window_e                        hdr_window_q;
  logic          [             31:0] hdr_first_ts_q;
  logic          [             31:0] hdr_start_delta_q;
  logic          [             31:0] hdr_anchor_q;
  logic          [PAYLOAD_LEN_W-1:0] hdr_payload_len_q;

  /* verilator lint_off UNUSEDSIGNAL */  // the walk starts from the first page
  kz_hot_loc_t                       pend_loc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              evt_tag;
  logic                              tag_match;
  logic                              tag_raw;
  logic                              job_seek;
  logic                              job_rewind;
  logic                              job_restart;
  logic                              job_idle_start;
  logic                              job_chain_start;
  logic                              pend_continues;
  logic                              pend_checked_q;  // the compares with the tag are made
  logic                              pend_cold;
  /* verilator lint_off UNUSEDSIGNAL */  // only the first page is compared
  kz_hot_loc_t                       tag_hot_loc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [    RAW_LEN_W-1:0] pend_offset;

  // Only a request that continues the decode starts in the cycle the last
  // job ends. Every other one waits for a cycle without a job, so the flush
  // comes from registers and not from the end of the output path. An event
  // reaches the tag through its register only. An event in the start cycle
  // itself cannot harm a resume, because the request's pin holds back every
  // event that changes the frame's pages or cold copy, and a swap leaves the
  // hot pages readable.
  assign job_idle_start = pend_checked_q && !job_valid_q;
  assign job_chain_start = pend_checked_q && job_end && pend_continues;
  assign job_start = job_idle_start || job_chain_start;

  assign pend_loc = kz_hot_loc_t'(pend_q.entry.loc);
  assign pend_offset = RAW_LEN_W'(pend_q.offset);
  assign evt_tag = tier_evt_i.valid && (tier_evt_i.idx == tag_idx_q);
  assign pend_cold = pend_q.entry.state == TIER_COLD;
  assign tag_hot_loc = kz_hot_loc_t'(tag_loc_q);

  // Request against tag
  // A hot frame is known by its first page and a staged one by its cold block.
  // The tag's frame and end move only when a waiting request starts, so the
  // compares are registered in the cycle after the request is taken, and the
  // request may start from the cycle after that.
  logic pend_same_q;  // the waiting request names the tagged frame
  logic pend_at_end_q;  // and starts where the last job ended
  logic pend_past_end_q;  // or at or past that byte
  logic pend_loc_match;

  assign pend_loc_match = pend_cold ? (pend_q.entry.loc == tag_loc_q)
                                    : (pend_loc.first_page == tag_hot_loc.first_page);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_checked_q <= 1'b0;
    end else if (req_fire || job_start) begin
      pend_checked_q <= 1'b0;
    end else if (pend_valid_q) begin
      pend_checked_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_same_q     <= 1'b0;
      pend_at_end_q   <= 1'b0;
      pend_past_end_q <= 1'b0;
    end else if (pend_valid_q && !pend_checked_q) begin
      pend_same_q <= (pend_q.idx == tag_idx_q) && (pend_q.seq == tag_seq_q)
                  && (pend_cold == tag_cold_q) && pend_loc_match;
      pend_at_end_q <= pend_offset == tag_next_q;
      pend_past_end_q <= pend_offset >= tag_next_q;
    end
  end

  assign tag_match = tag_valid_q && !pend_evt_q && pend_same_q;
  assign tag_raw = hdr_mode_q == MODE_RAW;

  assign pend_continues = tag_match && (tag_raw ? pend_at_end_q : pend_past_end_q);
  assign job_seek = job_idle_start && tag_match && tag_raw && !pend_at_end_q;
  assign job_rewind = job_idle_start && tag_match && !tag_raw && !pend_past_end_q;
  assign job_restart = job_idle_start && !tag_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
    end else if (job_start || job_end) begin
      job_valid_q <= job_start;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_offset_q <= '0;
      tag_next_q   <= '0;
    end else if (job_start) begin
      job_offset_q <= pend_q.offset;
      tag_next_q   <= pend_offset + pend_q.count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_idx_q     <= '0;
      tag_seq_q     <= '0;
      tag_loc_q     <= '0;
      tag_cold_q    <= 1'b0;
      tag_raw_len_q <= '0;
      tag_pages_q   <= '0;
    end else if (job_restart) begin
      tag_idx_q     <= pend_q.idx;
      tag_seq_q     <= pend_q.seq;
      tag_loc_q     <= pend_q.entry.loc;
      tag_cold_q    <= pend_cold;
      tag_raw_len_q <= pend_q.entry.raw_len;
      tag_pages_q   <= pend_q.entry.pages;
    end
  end

  // ==========================================================================
  // STAGING
  // ==========================================================================
  // A restart of a staged frame asks the cold fetch unit for its buffer and
  // holds that buffer from the answer on, while the resume state may still
  // read it, until another restart or an event of the tagged frame.
  logic          stage_go;
  logic          stage_fail;
  logic          stage_buf;
  /* verilator lint_off UNUSEDSIGNAL */  // the wait shows in the checker only
  logic          stage_wait;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          stage_busy;
  kz_stage_req_t stage_pend;
  logic          stage_ask;
  logic          stage_load;
  logic          stage_release;

  assign stage_pend.idx = pend_q.idx;
  assign stage_pend.seq = pend_q.seq;
  assign stage_pend.entry = pend_q.entry;
  assign stage_ask = job_restart && pend_cold;
  assign stage_load = pend_valid_q && !job_valid_q && !stage_req_valid_o;
  assign stage_release = job_restart || evt_tag;

  kz_decomp_stage u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ask_i      (stage_ask),
      .load_i     (stage_load),
      .pend_i     (stage_pend),
      .release_i  (stage_release),
      .go_o       (stage_go),
      .fail_o     (stage_fail),
      .buf_o      (stage_buf),
      .wait_o     (stage_wait),
      .busy_o     (stage_busy),
      .req_valid_o(stage_req_valid_o),
      .req_o      (stage_req_o),
      .req_ready_i(stage_req_ready_i),
      .rsp_valid_i(stage_rsp_valid_i),
      .rsp_error_i(stage_rsp_error_i),
      .rsp_buf_i  (stage_rsp_buf_i),
      .hold_o     (stage_hold_o)
  );

  // ==========================================================================
  // HEADER CHECK
  // ==========================================================================
  // Word 0 holds magic, stream, mode, window, sequence and raw length, word 1
  // the time-series start and word 2 the payload length. The header must agree
  // with the entry, and the payload length with the entry's page count.
  logic                                    hdr_wait_q;
  logic                                    hdr_word0_ok_q;
  logic                                    hdr_go_q;
  logic                                    hdr_valid;
  logic    [                          1:0] hdr_word;
  logic    [                   WORD_W-1:0] hdr_data;
  logic                                    hdr_done;
  logic                                    hdr_ok;
  logic                                    hdr_word0_ok;
  logic                                    hdr_lzss;
  logic                                    hdr_ts;
  /* verilator lint_off UNUSEDSIGNAL */  // bytes within the last page
  logic    [              PAYLOAD_LEN_W:0] hdr_image_bytes;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [PAYLOAD_LEN_W-PAGE_WORD_W-3:0] hdr_pages;
  /* verilator lint_off UNUSEDSIGNAL */  // only the checked fields are read
  kz_hdr_t                                 hdr_low;
  kz_hdr_t                                 hdr_mid;
  kz_hdr_t                                 hdr_high;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hdr_low = kz_hdr_t'({128'b0, hdr_data});
  assign hdr_mid = kz_hdr_t'({64'b0, hdr_data, 64'b0});
  assign hdr_high = kz_hdr_t'({hdr_data, 128'b0});
  assign hdr_done = hdr_valid && (hdr_word == 2'd2);

  assign hdr_lzss = (hdr_low.mode == MODE_LZSS) || (hdr_low.mode == MODE_TS_LZSS);
  assign hdr_ts = (hdr_low.mode == MODE_TS) || (hdr_low.mode == MODE_TS_LZSS);
  assign hdr_word0_ok = (hdr_low.magic == HDR_MAGIC)
                     && (hdr_low.stream == tag_idx_q[FRAME_IDX_W-1-:STREAM_W])
                     && (hdr_low.seq == tag_seq_q)
                     && (hdr_low.raw_len == 16'(tag_raw_len_q))
                     && !(hdr_lzss && (hdr_low.window == kz_window_e'(2'd3)))
                     && !(hdr_ts && (hdr_low.raw_len[2:0] != 3'd0));

  assign hdr_image_bytes = (PAYLOAD_LEN_W + 1)'(HDR_BYTES + PAGE_BYTES - 1)
                        + (PAYLOAD_LEN_W + 1)'(hdr_high.payload_len);
  assign hdr_pages = hdr_image_bytes[PAYLOAD_LEN_W:PAGE_WORD_W+3];
  assign hdr_ok = hdr_word0_ok_q && (hdr_pages == $bits(
      hdr_pages
  )'(tag_pages_q)) && ((hdr_mode_q != MODE_RAW) || (hdr_high.payload_len == 16'(tag_raw_len_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_word0_ok_q <= 1'b0;
      hdr_mode_q     <= MODE_RAW;
      hdr_window_q   <= WINDOW_128;
    end else if (hdr_valid && hdr_word == 2'd0) begin
      hdr_word0_ok_q <= hdr_word0_ok;
      hdr_mode_q     <= hdr_low.mode;
      hdr_window_q   <= hdr_low.window;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_first_ts_q    <= '0;
      hdr_start_delta_q <= '0;
    end else if (hdr_valid && hdr_word == 2'd1) begin
      hdr_first_ts_q    <= hdr_mid.first_ts;
      hdr_start_delta_q <= hdr_mid.start_delta;
    end
  end

  // The time-series anchor is formed from the registered fields while the
  // last header word lands, a cycle ahead of the decode start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_payload_len_q <= '0;
      hdr_anchor_q      <= '0;
    end else if (hdr_done) begin
      hdr_payload_len_q <= hdr_high.payload_len;
      hdr_anchor_q      <= add_select(hdr_first_ts_q, ~hdr_start_delta_q, 1'b1);
    end
  end

  // The decode starts in the cycle after the check, from the registered fields.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_go_q <= 1'b0;
    end else if (hdr_done || hdr_go_q) begin
      hdr_go_q <= hdr_done && hdr_ok;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_wait_q <= 1'b0;
    end else if (job_restart || hdr_go_q || (hdr_done && !hdr_ok) || stage_fail) begin
      hdr_wait_q <= job_restart;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_error_q <= 1'b0;
    end else if (job_start) begin
      job_error_q <= 1'b0;
    end else if ((hdr_done && !hdr_ok) || stage_fail) begin
      job_error_q <= 1'b1;
    end
  end

  // An event of the tagged frame disarms the tag, so a header check that is
  // still in flight cannot make it valid again.
  logic tag_en;
  logic tag_valid_d;
  logic tag_armed_d;

  always_comb begin
    tag_valid_d = tag_valid_q;
    tag_armed_d = tag_armed_q;
    if (job_restart) begin
      tag_valid_d = 1'b0;
      tag_armed_d = !evt_pend && !pend_evt_q;
    end else if (evt_tag) begin
      tag_valid_d = 1'b0;
      tag_armed_d = 1'b0;
    end else if (hdr_done) begin
      tag_valid_d = tag_armed_q && hdr_ok;
    end
  end

  assign tag_en = job_restart || evt_tag || hdr_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= 1'b0;
      tag_armed_q <= 1'b0;
    end else if (tag_en) begin
      tag_valid_q <= tag_valid_d;
      tag_armed_q <= tag_armed_d;
    end
  end

  // ==========================================================================
  // DECODE CONTROL
  // ==========================================================================
  // A restart fetches from the requested byte as if the frame were RAW. Once
  // the header shows another mode, a request past the first byte fetches
  // again from the payload start.
  logic                   dec_init;
  logic                   dec_run_q;
  logic                   reseek;
  logic                   flush;
  logic                   flush_header;
  logic                   flush_idle;
  logic                   flush_cold;
  logic [   OFFSET_W-1:0] flush_skip;
  logic [      POS_W-1:0] flush_pos;
  logic [     PAGE_W-1:0] flush_page;
  logic [  WORDNUM_W-1:0] last_word_q;
  logic                   left_set;
  logic [      POS_W-1:0] left_value;
  logic [      POS_W-1:0] left_skip;
  logic [      POS_W-1:0] payload_bytes;
  /* verilator lint_off UNUSEDSIGNAL */  // the header check bounds the length
  logic [PAYLOAD_LEN_W:0] payload_last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign reseek = hdr_go_q && !tag_raw && (job_offset_q != '0);
  assign dec_init = hdr_go_q || job_rewind;
  // A staged frame's restart parks the fetch until the buffer is known, and
  // its decode then starts like a hot one's from the registered offset.
  assign flush = job_restart || stage_go || job_seek || job_rewind || reseek;
  assign flush_header = (job_restart && !pend_cold) || stage_go;
  assign flush_idle = job_restart && pend_cold;
  assign flush_cold = stage_go || (!job_restart && tag_cold_q);
  assign flush_skip = (job_restart || job_seek) ? pend_q.offset : (stage_go ? job_offset_q : '0);
  assign flush_pos = PAYLOAD_POS + POS_W'(flush_skip);
  assign flush_page = job_restart ? pend_loc.first_page : tag_hot_loc.first_page;
  // Payload bytes from the first fetched one on, set by every flush and again
  // once the header is known. A restart's own value is never used.
  assign payload_bytes = POS_W'(hdr_payload_len_q);
  assign left_set = flush || hdr_go_q;
  // The value is chosen from registers only, so the job start that loads it
  // does not pass through the subtractor. The header step never meets a job
  // start, so in a RAW frame it takes the running offset and a seek the
  // requested one, and a coded frame always starts from the payload start.
  assign left_skip = hdr_go_q ? POS_W'(job_offset_q) : POS_W'(pend_q.offset);
  assign left_value = tag_raw ? payload_bytes - left_skip : payload_bytes;
  assign payload_last = (PAYLOAD_LEN_W + 1)'(HDR_BYTES - 1) + (PAYLOAD_LEN_W + 1)'(hdr_payload_len_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_run_q <= 1'b0;
    end else if (job_restart || dec_init) begin
      dec_run_q <= dec_init;
    end
  end

  // Reads stop at the end of the entry's pages until the header gives the
  // payload length.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_word_q <= '0;
    end else if (job_restart) begin
      last_word_q <= {pend_q.entry.pages, 5'b00000} - 1'b1;
    end else if (hdr_go_q) begin
      last_word_q <= payload_last[POS_W-1:3];
    end
  end

  // ==========================================================================
  // STAGES
  // ==========================================================================
  logic         [TAKE_W-1:0]      src_take;
  logic         [       2:0][7:0] src_peek;
  logic         [TAKE_W-1:0]      src_avail;
  logic         [TAKE_W-1:0]      src_left;
  logic                           lz_run;
  logic         [       1:0]      lz_out_take;
  logic                           lz_valid;
  kz_dec_elem_t                   lz_elem;
  logic                           lz_next_valid;
  kz_dec_elem_t                   lz_next;
  logic         [TAKE_W-1:0]      lz_take;
  logic                           ts_run;
  logic                           ts_valid;
  kz_dec_elem_t                   ts_elem;
  logic                           ts_ready;
  logic         [       1:0]      ts_in_avail;
  logic         [       1:0][7:0] ts_in_data;
  logic                           ts_in_end;
  logic                           ts_in_fault;
  logic         [       1:0]      ts_take;
  logic                           ts_from_lz;
  logic                           elem_pop;
  logic                           fetch_quiet;
  logic                           lz_busy;
  logic                           ts_busy;

  kz_decomp_fetch u_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush),
      .flush_header_i   (flush_header),
      .flush_pos_i      (flush_pos),
      .first_page_i     (flush_page),
      .flush_cold_i     (flush_cold),
      .flush_buf_i      (stage_buf),
      .flush_idle_i     (flush_idle),
      .last_word_i      (last_word_q),
      .left_set_i       (left_set),
      .left_value_i     (left_value),
      .take_i           (src_take),
      .peek_o           (src_peek),
      .avail_o          (src_avail),
      .left_o           (src_left),
      .hdr_valid_o      (hdr_valid),
      .hdr_word_o       (hdr_word),
      .hdr_data_o       (hdr_data),
      .hot_rd_valid_o   (hot_rd_valid_o),
      .hot_rd_o         (hot_rd_o),
      .hot_rd_ready_i   (hot_rd_ready_i),
      .hot_rdata_valid_i(hot_rdata_valid_i),
      .hot_rdata_i      (hot_rdata_i),
      .hot_link_page_o  (hot_link_page_o),
      .hot_link_next_i  (hot_link_next_i),
      .stage_rd_valid_o (stage_rd_valid_o),
      .stage_rd_o       (stage_rd_o),
      .stage_rdata_i    (stage_rdata_i),
      .quiet_o          (fetch_quiet)
  );

  assign lz_run = dec_run_q && ((hdr_mode_q == MODE_LZSS) || (hdr_mode_q == MODE_TS_LZSS));
  assign ts_run = dec_run_q && ((hdr_mode_q == MODE_TS) || (hdr_mode_q == MODE_TS_LZSS));
  assign ts_from_lz = hdr_mode_q == MODE_TS_LZSS;

  kz_decomp_lzss u_lzss (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_i          (dec_init),
      .run_i           (lz_run),
      .window_i        (hdr_window_q),
      .limit_en_i      (hdr_mode_q == MODE_LZSS),
      .raw_len_i       (tag_raw_len_q),
      .avail_i         (src_avail),
      .left_i          (src_left),
      .peek_i          (src_peek),
      .take_o          (lz_take),
      .out_valid_o     (lz_valid),
      .out_elem_o      (lz_elem),
      .out_next_valid_o(lz_next_valid),
      .out_next_o      (lz_next),
      .out_take_i      (lz_out_take),
      .busy_o          (lz_busy)
  );

  // The time-series decoder reads up to two bytes a cycle, of the payload in
  // TS mode and of the LZSS output in TS+LZSS mode.
  logic lz_first_byte;
  logic lz_second_byte;

  assign lz_first_byte  = lz_valid && (lz_elem.kind == ELEM_BYTE);
  assign lz_second_byte = lz_next_valid && (lz_next.kind == ELEM_BYTE);

  always_comb begin
    if (ts_from_lz) begin
      ts_in_avail = lz_first_byte ? (lz_second_byte ? 2'd2 : 2'd1) : 2'd0;
      ts_in_data  = {lz_next.data, lz_elem.data};
      ts_in_end   = lz_valid && (lz_elem.kind == ELEM_END);
      ts_in_fault = lz_valid && (lz_elem.kind == ELEM_FAULT);
    end else begin
      ts_in_avail = (src_avail > TAKE_W'(2)) ? 2'd2 : src_avail;
      ts_in_data  = src_peek[1:0];
      ts_in_end   = src_left == '0;
      ts_in_fault = 1'b0;
    end
  end

  kz_decomp_ts u_ts (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_i       (dec_init),
      .run_i        (ts_run),
      .anchor_i     (hdr_anchor_q),
      .start_delta_i(hdr_start_delta_q),
      .raw_len_i    (tag_raw_len_q),
      .in_avail_i   (ts_in_avail),
      .in_data_i    (ts_in_data),
      .in_end_i     (ts_in_end),
      .in_fault_i   (ts_in_fault),
      .in_take_o    (ts_take),
      .out_valid_o  (ts_valid),
      .out_elem_o   (ts_elem),
      .out_ready_i  (ts_ready),
      .busy_o       (ts_busy)
  );

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  // Decoded bytes before the requested offset are dropped. A fault makes the
  // byte where it was found, and every later byte of the request, an error
  // byte, and it stays until the decode starts again.
  logic                     elem_valid;
  kz_dec_elem_t             elem;
  logic                     feeding;
  logic                     fault_q;
  logic         [POS_W-1:0] pos_q;
  logic                     ahead_of_offset;
  logic                     load;
  logic                     load_error;
  logic                     discard;
  logic                     fault_seen;
  logic                     out_valid_q;
  logic         [      7:0] out_data_q;
  logic                     out_error_q;
  logic                     out_room;

  always_comb begin
    case (hdr_mode_q)
      MODE_RAW: begin
        elem_valid = (src_avail != '0) || (src_left == '0);
        elem.kind  = (src_left == '0) ? ELEM_FAULT : ELEM_BYTE;
        elem.data  = src_peek[0];
      end
      MODE_LZSS: begin
        elem_valid = lz_valid;
        elem       = lz_elem;
      end
      default: begin
        elem_valid = ts_valid;
        elem       = ts_elem;
      end
    endcase
  end

  assign feeding = job_valid_q && !hdr_wait_q;
  assign out_room = !out_valid_q || out_ready_i;
  assign ahead_of_offset = pos_q < POS_W'(job_offset_q);
  assign load_error = job_error_q || fault_q || (elem.kind != ELEM_BYTE);
  assign fault_seen = feeding && !job_error_q && !fault_q && elem_valid && (elem.kind != ELEM_BYTE);
  assign discard = feeding && !job_error_q && !fault_q && elem_valid && (elem.kind == ELEM_BYTE)
                && ahead_of_offset;
  assign load = feeding && out_room
             && (job_error_q || fault_q || (elem_valid && ((elem.kind != ELEM_BYTE) || !ahead_of_offset)));
  assign elem_pop = discard || (load && !load_error);
  assign job_end = load && (job_left_q == RAW_LEN_W'(1));

  always_comb begin
    src_take = '0;
    case (hdr_mode_q)
      MODE_RAW: src_take = TAKE_W'(elem_pop);
      MODE_TS:  src_take = TAKE_W'(ts_take);
      default:  src_take = lz_take;
    endcase
  end

  assign lz_out_take = (hdr_mode_q == MODE_LZSS) ? {1'b0, elem_pop} : (ts_from_lz ? ts_take : 2'd0);
  assign ts_ready = elem_pop && ts_run;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_left_q <= '0;
    end else if (job_start) begin
      job_left_q <= pend_q.count;
    end else if (load) begin
      job_left_q <= job_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
    end else if (job_restart || job_seek) begin
      pos_q <= POS_W'(pend_q.offset);
    end else if (reseek || job_rewind) begin
      pos_q <= '0;
    end else if (elem_pop) begin
      pos_q <= pos_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
    end else if (flush || fault_seen) begin
      fault_q <= !flush;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (load || (out_valid_q && out_ready_i)) begin
      out_valid_q <= load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_data_q  <= '0;
      out_error_q <= 1'b0;
    end else if (load) begin
      out_data_q  <= load_error ? 8'h00 : elem.data;
      out_error_q <= load_error;
    end
  end

  assign out_valid_o = out_valid_q;

  // ==========================================================================
  // POWER
  // ==========================================================================
  // The decoders work ahead of the next burst on their own, and a step that
  // takes no byte can still make room for the next take and read-ahead. The
  // unit is idle only after a cycle in which no job ran, the fetch was quiet
  // and neither decoder was busy. Nothing but a request, a read or an event
  // sets them going again, and each has a wake term of its own. The flag is
  // a register, which keeps the late take off the idle output.
  logic stage_move;
  logic stage_moved_q;

  assign stage_move = job_valid_q || !fetch_quiet || left_set || lz_busy || ts_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_moved_q <= 1'b0;
    end else if (stage_move || stage_moved_q) begin
      stage_moved_q <= stage_move;
    end
  end

  assign power_idle_o = !pend_valid_q && !job_valid_q && !out_valid_q && (evt_seen_q == '0)
                     && !stage_busy && fetch_quiet && !stage_moved_q;
  assign out_data_o = out_data_q;
  assign out_error_o = out_error_q;

endmodule
