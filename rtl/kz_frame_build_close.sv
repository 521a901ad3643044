// Close path of the frame builder: tail CRC, header and last-word writes, tier commit and release.
module kz_frame_build_close
  import kz_pkg::*;
#(
    parameter int unsigned POS_W = FRAME_PAGES_W + 8
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               close_valid_i,
    output logic                               close_ready_o,
    input  kz_frame_info_t                     close_info_i,
    input  logic           [       PAGE_W-1:0] close_first_page_i,
    input  logic           [       PAGE_W-1:0] close_last_page_i,
    input  logic           [        POS_W-1:0] close_pos_i,
    input  logic           [             31:0] close_crc_i,
    input  logic           [       WORD_W-9:0] close_partial_i,
    output logic                               wr_valid_o,
    input  logic                               wr_ready_i,
    output kz_hot_wr_t                         wr_o,
    output logic                               tier_commit_valid_o,
    output kz_commit_t                         tier_commit_o,
    input  logic                               tier_commit_ready_i,
    output logic                               release_valid_o,
    output logic           [FRAME_PAGES_W-1:0] release_pages_o,
    output logic                               committed_o,
    output logic                               idle_o
);

  localparam int unsigned BYTE_W = $clog2(WORD_BYTES);
  localparam int unsigned PAGE_BYTE_W = $clog2(PAGE_BYTES);

  typedef enum logic [1:0] {
    WRITE_LAST = 2'd0,
    WRITE_HDR0 = 2'd1,
    WRITE_HDR1 = 2'd2,
    WRITE_HDR2 = 2'd3
  } write_e;

  localparam int unsigned WRITES = 4;

  // ==========================================================================
  // TAIL STAGE
  // ==========================================================================
  logic                                 tail_valid_q;
  kz_frame_info_t                       tail_info_q;
  logic           [    PAGE_W-1:0]      tail_first_page_q;
  logic           [    PAGE_W-1:0]      tail_last_page_q;
  logic           [     POS_W-1:0]      tail_pos_q;
  logic           [          31:0]      tail_crc_q;
  logic           [WORD_BYTES-1:0][7:0] tail_bytes_q;
  logic           [    BYTE_W-1:0]      tail_index_q;
  logic           [    WRITES-1:0]      tail_writes_q;

  logic                                 tail_load;
  logic                                 tail_crc_done;
  logic                                 tail_handoff;
  logic           [    BYTE_W-1:0]      tail_left;
  logic           [    BYTE_W-1:0]      tail_index_next;
  logic           [          31:0]      tail_crc_one;
  logic           [          31:0]      tail_crc_two;

  assign close_ready_o = !tail_valid_q;
  assign tail_load     = close_valid_i && close_ready_o;
  assign tail_left     = tail_pos_q[BYTE_W-1:0] - tail_index_q;
  assign tail_crc_done = tail_left == '0;

  // Two tail bytes a cycle, so that a close is done within the six beats
  // that separate two limit closes at the shortest.
  kz_crc32_d8 u_crc_first (
      .crc_i (tail_crc_q),
      .data_i(tail_bytes_q[tail_index_q]),
      .crc_o (tail_crc_one)
  );

  kz_crc32_d8 u_crc_second (
      .crc_i (tail_crc_one),
      .data_i(tail_bytes_q[tail_index_q+1'b1]),
      .crc_o (tail_crc_two)
  );

  assign tail_index_next = tail_index_q + ((tail_left == BYTE_W'(1)) ? BYTE_W'(1) : BYTE_W'(2));

  // frame capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_info_q       <= '0;
      tail_first_page_q <= '0;
      tail_last_page_q  <= '0;
      tail_pos_q        <= '0;
      tail_bytes_q      <= '0;
    end else if (tail_load) begin
      tail_info_q       <= close_info_i;
      tail_first_page_q <= close_first_page_i;
      tail_last_page_q  <= close_last_page_i;
      tail_pos_q        <= close_pos_i;
      tail_bytes_q      <= {8'h00, close_partial_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= 1'b0;
    end else if (tail_load || tail_handoff) begin
      tail_valid_q <= tail_load;
    end
  end

  // tail bytes, two per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_crc_q   <= '0;
      tail_index_q <= '0;
    end else if (tail_load) begin
      tail_crc_q   <= close_crc_i;
      tail_index_q <= '0;
    end else if (tail_valid_q && !tail_crc_done) begin
      tail_crc_q   <= (tail_left == BYTE_W'(1)) ? tail_crc_one : tail_crc_two;
      tail_index_q <= tail_index_next;
    end
  end

  // ==========================================================================
  // HEADER
  // ==========================================================================
  kz_hdr_t                       header;
  logic    [HDR_WORDS-1:0][63:0] header_words;
  logic    [         15:0]       check;
  logic    [         15:0]       check_q;
  logic                          check_ready_q;

  always_comb begin
    header             = '0;
    header.magic       = HDR_MAGIC;
    header.stream      = tail_info_q.stream;
    header.mode        = tail_info_q.mode;
    header.window      = tail_info_q.window;
    header.seq         = tail_info_q.seq;
    header.raw_len     = 16'(tail_info_q.raw_len);
    header.first_ts    = tail_info_q.first_ts;
    header.start_delta = tail_info_q.start_delta;
    header.payload_len = 16'(tail_pos_q - POS_W'(HDR_BYTES));
    header.check       = check_q;
    header.crc         = ~tail_crc_q;
  end

  assign header_words = header;

  // The check over bytes 0-17 is registered in the first tail cycle, long
  // before the last header word can leave behind the other two.
  kz_crc16_hdr u_check (
      .data_i (header[143:0]),
      .check_o(check)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_ready_q <= 1'b0;
    end else if (tail_load || (tail_valid_q && !check_ready_q)) begin
      check_ready_q <= !tail_load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= '0;
    end else if (tail_valid_q && !check_ready_q) begin
      check_q <= check;
    end
  end

  // ==========================================================================
  // PAGE WRITES
  // ==========================================================================
  // The header word holding the checks waits for the tail bytes and the
  // header check. The others go out in any cycle that the payload words leave
  // free.
  logic   [WRITES-1:0] write_eligible;
  logic                write_issue;
  write_e              write_sel;
  logic   [       1:0] header_index;
  logic   [WRITES-1:0] writes_left;

  assign write_eligible = tail_writes_q & {tail_crc_done && check_ready_q, 3'b111};
  assign wr_valid_o     = tail_valid_q && (write_eligible != '0);
  assign write_issue    = wr_valid_o && wr_ready_i;

  always_comb begin
    write_sel = WRITE_HDR2;
    for (int index = WRITES - 1; index >= 0; index--) begin
      if (write_eligible[index]) begin
        write_sel = write_e'(index);
      end
    end
  end

  assign header_index = 2'(write_sel) - 2'd1;

  always_comb begin
    wr_o      = '0;
    wr_o.page = tail_first_page_q;
    wr_o.word = PAGE_WORD_W'(header_index);
    wr_o.mask = '1;
    unique case (write_sel)
      WRITE_LAST: begin
        wr_o.page = tail_last_page_q;
        wr_o.word = tail_pos_q[PAGE_BYTE_W-1:BYTE_W];
        wr_o.data = tail_bytes_q;
        wr_o.mask = WORD_BYTES'((1 << tail_pos_q[BYTE_W-1:0]) - 1);
      end
      WRITE_HDR0: wr_o.data = header_words[0];
      WRITE_HDR1: wr_o.data = header_words[1];
      default:    wr_o.data = header_words[2];
    endcase
  end

  always_comb begin
    writes_left = tail_writes_q;
    if (write_issue) begin
      writes_left[write_sel] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_writes_q <= '0;
    end else if (tail_load) begin
      tail_writes_q <= {3'b111, close_pos_i[BYTE_W-1:0] != '0};
    end else if (write_issue) begin
      tail_writes_q <= writes_left;
    end
  end

  // ==========================================================================
  // COMMIT STAGE
  // ==========================================================================
  logic                           commit_valid_q;
  kz_commit_t                     commit_q;
  logic       [FRAME_PAGES_W-1:0] commit_release_q;
  logic                           commit_done;
  logic                           commit_free;
  logic       [FRAME_PAGES_W-1:0] frame_pages;
  kz_commit_t                     commit_d;

  // The frame moves on with its last page write. That write reaches the page
  // in the cycle the commit is first offered, well before the tier can answer
  // a lookup of the frame.
  assign commit_done = commit_valid_q && tier_commit_ready_i;
  assign commit_free = !commit_valid_q || tier_commit_ready_i;
  assign tail_handoff = tail_valid_q && (writes_left == '0) && commit_free;

  // pages in use, ceil(pos / 256)
  assign frame_pages = FRAME_PAGES_W'(tail_pos_q[POS_W-1:PAGE_BYTE_W])
                     + FRAME_PAGES_W'(tail_pos_q[PAGE_BYTE_W-1:0] != '0);

  always_comb begin
    commit_d                         = '0;
    commit_d.idx                     = frame_idx(tail_info_q.stream, tail_info_q.seq);
    commit_d.entry.state             = TIER_HOT;
    commit_d.entry.seq               = tail_info_q.seq;
    commit_d.entry.raw_len           = tail_info_q.raw_len;
    commit_d.entry.pages             = frame_pages;
    commit_d.entry.loc[2*PAGE_W-1:0] = {tail_last_page_q, tail_first_page_q};
  end

  // The entry is taken whenever the stage is free, so that its wide enable
  // does not wait for the last page write. It holds while the commit waits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q         <= '0;
      commit_release_q <= '0;
    end else if (commit_free) begin
      commit_q         <= commit_d;
      commit_release_q <= tail_info_q.resv_pages - frame_pages;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
    end else if (tail_handoff || commit_done) begin
      commit_valid_q <= tail_handoff;
    end
  end

  assign tier_commit_valid_o = commit_valid_q;
  assign tier_commit_o       = commit_q;

  // ==========================================================================
  // RELEASE
  // ==========================================================================
  logic                     release_valid_q;
  logic [FRAME_PAGES_W-1:0] release_pages_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
    end else if (commit_done || release_valid_q) begin
      release_valid_q <= commit_done;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_pages_q <= '0;
    end else if (commit_done) begin
      release_pages_q <= commit_release_q;
    end
  end

  assign release_valid_o = release_valid_q;
  assign release_pages_o = release_pages_q;
  assign committed_o     = release_valid_q;
  assign idle_o          = !tail_valid_q && !commit_valid_q && !release_valid_q;

endmodule
