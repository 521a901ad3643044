// Frame decompressor: header check and RAW payload bytes from the hot tier.
module kz_decomp
  import kz_pkg::*;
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

    /* verilator lint_off UNUSEDSIGNAL */  // every event kind clears the resume state
    input kz_tier_evt_t tier_evt_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned BUF_DEPTH = 4;
  localparam int unsigned BUF_PTR_W = 2;
  localparam int unsigned BUF_COUNT_W = 3;
  localparam int unsigned BYTE_W = 3;  // byte in a word
  localparam int unsigned WORDNUM_W = RAW_LEN_W - BYTE_W;  // word in a frame
  localparam int unsigned PAGE_IDX_W = RAW_LEN_W - PAGE_WORD_W - BYTE_W;  // page in a frame
  localparam logic [BUF_COUNT_W-1:0] BUF_FULL = BUF_COUNT_W'(BUF_DEPTH);
  localparam logic [PAGE_WORD_W-1:0] PAGE_WORD_LAST = PAGE_WORD_W'(PAGE_WORDS - 1);
  localparam logic [PAGE_WORD_W-1:0] HDR_WORD_CHECK = PAGE_WORD_W'(0);  // magic to raw length
  localparam logic [PAGE_WORD_W-1:0] HDR_WORD_LENGTH = PAGE_WORD_W'(2);  // payload length

  // ==========================================================================
  // PENDING REQUEST
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // state, page count and spare bits of the entry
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
  // JOB START
  // ==========================================================================
  // A request at the offset where the last one stopped takes the buffered
  // words as they are. A request elsewhere in the tagged frame seeks by page
  // without a new header check, and any other request restarts.
  logic                          job_valid_q;
  logic          [RAW_LEN_W-1:0] job_left_q;
  logic                          job_error_q;
  logic                          out_fire;
  logic                          job_end;

  kz_frame_idx_t                 tag_idx_q;
  logic          [    SEQ_W-1:0] tag_seq_q;
  logic          [   PAGE_W-1:0] tag_first_q;
  logic          [RAW_LEN_W-1:0] tag_raw_len_q;
  logic          [RAW_LEN_W-1:0] tag_next_q;
  logic                          tag_valid_q;
  logic                          tag_armed_q;

  /* verilator lint_off UNUSEDSIGNAL */  // the walk starts from the first page
  kz_hot_loc_t                   pend_loc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          evt_tag;
  logic                          evt_pend;
  logic                          tag_match;
  logic                          job_seek;
  logic                          job_restart;
  logic                          flush;
  logic          [RAW_LEN_W-1:0] pend_pos;

  assign out_fire = out_valid_o && out_ready_i;
  assign job_end = out_fire && (job_left_q == RAW_LEN_W'(1));
  assign job_start = pend_valid_q && (!job_valid_q || job_end);

  assign pend_loc = kz_hot_loc_t'(pend_q.entry.loc);
  assign evt_tag = tier_evt_i.valid && (tier_evt_i.idx == tag_idx_q);
  assign evt_pend = tier_evt_i.valid && (tier_evt_i.idx == pend_q.idx);
  assign tag_match = tag_valid_q && !evt_tag && (pend_q.idx == tag_idx_q)
                  && (pend_q.seq == tag_seq_q) && (pend_loc.first_page == tag_first_q);

  assign job_seek = job_start && tag_match && (RAW_LEN_W'(pend_q.offset) != tag_next_q);
  assign job_restart = job_start && !tag_match;
  assign flush = job_seek || job_restart;
  assign pend_pos = RAW_LEN_W'(HDR_BYTES) + RAW_LEN_W'(pend_q.offset);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
    end else if (job_start || job_end) begin
      job_valid_q <= job_start;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_left_q <= '0;
    end else if (job_start) begin
      job_left_q <= pend_q.count;
    end else if (out_fire) begin
      job_left_q <= job_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_idx_q     <= '0;
      tag_seq_q     <= '0;
      tag_first_q   <= '0;
      tag_raw_len_q <= '0;
    end else if (job_restart) begin
      tag_idx_q     <= pend_q.idx;
      tag_seq_q     <= pend_q.seq;
      tag_first_q   <= pend_loc.first_page;
      tag_raw_len_q <= pend_q.entry.raw_len;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_next_q <= '0;
    end else if (job_start) begin
      tag_next_q <= RAW_LEN_W'(pend_q.offset) + pend_q.count;
    end
  end

  // ==========================================================================
  // HEADER CHECK
  // ==========================================================================
  logic          hdr_wait_q;
  logic    [1:0] hdr_left_q;  // header reads still to issue
  logic          hdr_word0_ok_q;
  logic          infl_valid_q;
  logic          infl_header_q;
  logic          infl_length_q;
  logic          infl_stale_q;
  logic          hdr_arrive;
  logic          hdr_done;
  logic          hdr_ok;
  logic          hdr_word0_ok;
  logic          load_header;
  /* verilator lint_off UNUSEDSIGNAL */  // only the checked fields are read
  kz_hdr_t       hdr_low;
  kz_hdr_t       hdr_high;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hdr_arrive = hot_rdata_valid_i && infl_header_q && !infl_stale_q && !flush;
  assign hdr_done = hdr_arrive && infl_length_q;

  // Word 0 holds magic, stream, mode, sequence and raw length, word 2 the
  // payload length, which equals the raw length in RAW mode.
  assign hdr_low = kz_hdr_t'({128'b0, hot_rdata_i});
  assign hdr_high = kz_hdr_t'({hot_rdata_i, 128'b0});

  assign hdr_word0_ok = (hdr_low.magic == HDR_MAGIC)
                     && (hdr_low.stream == tag_idx_q[FRAME_IDX_W-1-:STREAM_W])
                     && (hdr_low.mode == MODE_RAW)
                     && (hdr_low.seq == tag_seq_q)
                     && (hdr_low.raw_len == 16'(tag_raw_len_q));
  assign hdr_ok = hdr_word0_ok_q && (hdr_high.payload_len == 16'(tag_raw_len_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_word0_ok_q <= 1'b0;
    end else if (hdr_arrive && !infl_length_q) begin
      hdr_word0_ok_q <= hdr_word0_ok;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_wait_q <= 1'b0;
    end else if (flush || hdr_done) begin
      hdr_wait_q <= job_restart;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_left_q <= '0;
    end else if (flush) begin
      hdr_left_q <= job_restart ? 2'd2 : 2'd0;
    end else if (load_header) begin
      hdr_left_q <= hdr_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_error_q <= 1'b0;
    end else if (job_start) begin
      job_error_q <= 1'b0;
    end else if (hdr_done && !hdr_ok) begin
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
      tag_armed_d = !evt_pend;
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
  // FETCH
  // ==========================================================================
  logic                         fetch_on_q;
  logic       [ PAGE_IDX_W-1:0] walk_left_q;
  logic       [     PAGE_W-1:0] page_q;
  logic       [PAGE_WORD_W-1:0] word_q;
  logic       [  WORDNUM_W-1:0] wordnum_q;
  logic       [  WORDNUM_W-1:0] last_word_q;
  logic       [BUF_COUNT_W-1:0] credit_q;
  logic                         rd_valid_q;
  kz_hot_rd_t                   rd_q;
  logic                         rd_header_q;
  logic                         rd_length_q;
  logic                         rd_stale_q;
  logic                         rd_grant;
  logic                         rd_free;
  logic                         load_data;
  logic                         walk_step;
  logic                         buf_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // the byte bits of the last byte
  logic       [  RAW_LEN_W-1:0] frame_end;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_grant = rd_valid_q && hot_rd_ready_i;
  assign rd_free = !rd_valid_q || rd_grant;
  assign load_header = rd_free && !flush && (hdr_left_q != 2'd0);
  assign load_data   = rd_free && !flush && (hdr_left_q == 2'd0) && fetch_on_q
                    && (walk_left_q == '0) && (wordnum_q <= last_word_q) && (credit_q != BUF_FULL);
  assign walk_step = !flush && (walk_left_q != '0);
  assign frame_end = RAW_LEN_W'(HDR_BYTES - 1) + pend_q.entry.raw_len;

  assign hot_link_page_o = page_q;
  assign hot_rd_valid_o = rd_valid_q;
  assign hot_rd_o = rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_on_q <= 1'b0;
    end else if (flush || (hdr_done && !hdr_ok)) begin
      fetch_on_q <= flush;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_word_q <= '0;
    end else if (job_restart) begin
      last_word_q <= frame_end[RAW_LEN_W-1:BYTE_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_left_q <= '0;
    end else if (flush) begin
      walk_left_q <= pend_pos[RAW_LEN_W-1-:PAGE_IDX_W];
    end else if (walk_step) begin
      walk_left_q <= walk_left_q - 1'b1;
    end
  end

  // Links are read one per cycle, by the walk while seeking and at the last
  // word of a page while streaming. The two never overlap.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_q <= '0;
    end else if (flush) begin
      page_q <= pend_loc.first_page;
    end else if (walk_step || (load_data && word_q == PAGE_WORD_LAST)) begin
      page_q <= hot_link_next_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q    <= '0;
      wordnum_q <= '0;
    end else if (flush) begin
      word_q    <= pend_pos[BYTE_W+:PAGE_WORD_W];
      wordnum_q <= pend_pos[RAW_LEN_W-1:BYTE_W];
    end else if (load_data) begin
      word_q    <= word_q + 1'b1;
      wordnum_q <= wordnum_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (flush) begin
      credit_q <= '0;
    end else if (load_data != buf_pop) begin
      credit_q <= load_data ? credit_q + 1'b1 : credit_q - 1'b1;
    end
  end

  // Read request, held until granted. A request overtaken by a flush is still
  // issued, because valid may not drop, and its word is dropped on return.
  logic rd_en;

  assign rd_en = load_header || load_data || rd_grant || flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q  <= 1'b0;
      rd_q        <= '0;
      rd_header_q <= 1'b0;
      rd_length_q <= 1'b0;
      rd_stale_q  <= 1'b0;
    end else if (rd_en) begin
      if (load_header) begin
        rd_valid_q  <= 1'b1;
        rd_q.page   <= tag_first_q;
        rd_q.word   <= (hdr_left_q == 2'd2) ? HDR_WORD_CHECK : HDR_WORD_LENGTH;
        rd_header_q <= 1'b1;
        rd_length_q <= hdr_left_q == 2'd1;
        rd_stale_q  <= 1'b0;
      end else if (load_data) begin
        rd_valid_q  <= 1'b1;
        rd_q.page   <= page_q;
        rd_q.word   <= word_q;
        rd_header_q <= 1'b0;
        rd_length_q <= 1'b0;
        rd_stale_q  <= 1'b0;
      end else if (rd_grant) begin
        rd_valid_q <= 1'b0;
      end else begin
        rd_stale_q <= rd_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      infl_valid_q  <= 1'b0;
      infl_header_q <= 1'b0;
      infl_length_q <= 1'b0;
      infl_stale_q  <= 1'b0;
    end else if (rd_grant || infl_valid_q) begin
      infl_valid_q  <= rd_grant;
      infl_header_q <= rd_header_q;
      infl_length_q <= rd_length_q;
      infl_stale_q  <= rd_stale_q || flush;
    end
  end

  // ==========================================================================
  // WORD BUFFER
  // ==========================================================================
  logic [     WORD_W-1:0] buf_q       [BUF_DEPTH];
  logic [  BUF_PTR_W-1:0] buf_wr_q;
  logic [  BUF_PTR_W-1:0] buf_rd_q;
  logic [BUF_COUNT_W-1:0] buf_count_q;
  logic [     BYTE_W-1:0] out_ptr_q;
  logic                   buf_push;
  logic                   byte_fire;
  logic [     WORD_W-1:0] buf_head;

  assign buf_push  = hot_rdata_valid_i && !infl_header_q && !infl_stale_q && !flush;
  assign byte_fire = out_fire && !job_error_q;
  assign buf_pop   = byte_fire && (out_ptr_q == BYTE_W'(WORD_BYTES - 1));
  assign buf_head  = buf_q[buf_rd_q];

  always_ff @(posedge clk_i) begin
    if (buf_push) begin
      buf_q[buf_wr_q] <= hot_rdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_wr_q <= '0;
    end else if (flush) begin
      buf_wr_q <= '0;
    end else if (buf_push) begin
      buf_wr_q <= buf_wr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_rd_q <= '0;
    end else if (flush) begin
      buf_rd_q <= '0;
    end else if (buf_pop) begin
      buf_rd_q <= buf_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_count_q <= '0;
    end else if (flush) begin
      buf_count_q <= '0;
    end else if (buf_push != buf_pop) begin
      buf_count_q <= buf_push ? buf_count_q + 1'b1 : buf_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_ptr_q <= '0;
    end else if (flush) begin
      out_ptr_q <= pend_pos[BYTE_W-1:0];
    end else if (byte_fire) begin
      out_ptr_q <= out_ptr_q + 1'b1;
    end
  end

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  assign out_valid_o = job_valid_q && !hdr_wait_q && (job_error_q || (buf_count_q != '0));
  assign out_data_o  = job_error_q ? 8'h00 : buf_head[8*out_ptr_q+:8];
  assign out_error_o = job_error_q;

endmodule
