// Cold fetch engine: AXI4 read bursts of one frame, staging writes, CRC and header checks.
module kz_cold_fetch_axi
  import kz_pkg::*;
  import kz_crc_tables_pkg::H144_CONSTANT;
  import kz_cold_fetch_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [23:0] cold_base_i,

    input  logic          start_i,
    input  kz_fetch_job_t job_i,
    input  logic          stop_i,
    input  logic          one_burst_i,
    output kz_fetch_job_t job_o,
    output logic          busy_o,
    output logic          done_o,
    output logic          pass_o,

    output logic                    wr_valid_o,
    output logic                    wr_buf_o,
    output logic [STAGE_WORD_W-1:0] wr_word_o,
    output logic [      WORD_W-1:0] wr_data_o,

    output logic [  M_ID_W-1:0] m_axi_arid_o,
    output logic [M_ADDR_W-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    /* verilator lint_off UNUSEDSIGNAL */  // one ID is used, so responses come in order
    input  logic [  M_ID_W-1:0] m_axi_rid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [M_DATA_W-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,

    output logic bursts_idle_o
);

  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [16:0] PAGE_ROUND = 17'(HDR_BYTES + PAGE_BYTES - 1);
  localparam int unsigned TAIL_BYTES_MAX = WORD_BYTES - 1;

  // ==========================================================================
  // ENGINE STATE
  // ==========================================================================
  kz_cf_engine_state_e                     state_q;
  kz_cf_engine_state_e                     state_d;
  kz_fetch_job_t                           job_q;
  logic                                    run;
  logic                                    data_done;
  logic                [FRAME_PAGES_W-1:0] rx_left_q;
  logic                [              2:0] tail_count_q;

  assign run       = state_q == CF_ENG_RUN;
  assign data_done = (rx_left_q == '0) && (tail_count_q == '0);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CF_ENG_IDLE: if (start_i) state_d = CF_ENG_RUN;
      CF_ENG_RUN: begin
        if (stop_i) state_d = CF_ENG_IDLE;
        else if (data_done) state_d = CF_ENG_DONE;
      end
      default:     state_d = CF_ENG_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CF_ENG_IDLE;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else if (start_i) begin
      job_q <= job_i;
    end
  end

  assign job_o  = job_q;
  assign busy_o = state_q != CF_ENG_IDLE;
  assign done_o = state_q == CF_ENG_DONE;

  // ==========================================================================
  // READ ADDRESS
  // ==========================================================================
  logic [FRAME_PAGES_W-1:0] ar_left_q;
  logic [ COLD_BLOCK_W-1:0] ar_next_q;  // counted from the cold base
  logic [ COLD_BLOCK_W-1:0] ar_base_q;
  logic [ COLD_BLOCK_W-1:0] ar_block_q;
  logic                     ar_valid_q;
  logic [BURST_COUNT_W-1:0] open_q;
  logic [BURST_COUNT_W-1:0] open_d;
  logic [BURST_COUNT_W-1:0] open_limit;
  logic                     ar_room;
  logic                     ar_issue;
  logic                     burst_end;
  logic                     any_burst_end;

  // A burst is loaded only into an empty address register, so ARREADY reaches
  // no more than the valid flop. Two cycles per burst of 32 beats are enough.
  assign ar_room    = !ar_valid_q;
  assign open_limit = one_burst_i ? BURST_COUNT_W'(1) : BURST_COUNT_W'(BURSTS_MAX);
  assign ar_issue   = run && !stop_i && (ar_left_q != '0) && ar_room && (open_q < open_limit);

  // The cold base is added at issue, which keeps the adder off the start path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_left_q <= '0;
      ar_next_q <= '0;
    end else if (start_i || ar_issue) begin
      ar_left_q <= start_i ? job_i.entry.pages : ar_left_q - 1'b1;
      ar_next_q <= start_i ? job_i.entry.loc : ar_next_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_base_q <= '0;
    end else if (start_i) begin
      ar_base_q <= cold_base_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_issue || m_axi_arready_i) begin
      ar_valid_q <= ar_issue;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_block_q <= '0;
    end else if (ar_issue) begin
      ar_block_q <= ar_base_q + ar_next_q;
    end
  end

  // bursts issued and not ended, those of a stopped job included
  always_comb begin
    open_d = open_q;
    if (ar_issue != any_burst_end) begin
      open_d = ar_issue ? open_q + 1'b1 : open_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (ar_issue != any_burst_end) begin
      open_q <= open_d;
    end
  end

  assign m_axi_arid_o    = '0;
  assign m_axi_araddr_o  = {ar_block_q, 8'h00};
  assign m_axi_arlen_o   = 8'(BURST_BEATS - 1);
  assign m_axi_arsize_o  = 3'd3;
  assign m_axi_arburst_o = AXI_BURST_INCR;
  assign m_axi_arvalid_o = ar_valid_q;

  // ==========================================================================
  // READ DATA INTAKE
  // ==========================================================================
  // Beats are registered before anything looks at them, and RREADY stays high
  // because every beat has a buffer word waiting for it.
  logic                     r_valid_q;
  logic [       WORD_W-1:0] r_data_q;
  logic                     r_error_q;
  logic                     r_last_q;
  logic [ STAGE_WORD_W-1:0] word_q;
  logic [ BURST_BEAT_W-1:0] r_beat_q;  // beat of the burst on the bus, any job
  logic [BURST_COUNT_W-1:0] drop_q;  // bursts of a stopped job still to come
  logic                     beat;

  assign m_axi_rready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else if (m_axi_rvalid_i || r_valid_q) begin
      r_valid_q <= m_axi_rvalid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_data_q  <= '0;
      r_error_q <= 1'b0;
      r_last_q  <= 1'b0;
    end else if (m_axi_rvalid_i) begin
      r_data_q  <= m_axi_rdata_i;
      r_error_q <= m_axi_rresp_i != AXI_RESP_OKAY;
      r_last_q  <= m_axi_rlast_i;
    end
  end

  assign bursts_idle_o = (open_q == '0) && !ar_valid_q && !r_valid_q;

  // Burst ends are taken from RLAST, so a burst of the wrong length fails
  // its own fetch and leaves the count of later bursts whole. The beat count
  // restarts at every RLAST and serves only the length check.
  assign any_burst_end = r_valid_q && r_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_beat_q <= '0;
    end else if (r_valid_q) begin
      r_beat_q <= r_last_q ? '0 : r_beat_q + 1'b1;
    end
  end

  // A stop leaves the job's bursts in flight, and their beats are dropped
  // ahead of the next job's.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
    end else if (stop_i || (any_burst_end && (drop_q != '0))) begin
      drop_q <= stop_i ? open_d : drop_q - 1'b1;
    end
  end

  assign beat      = run && r_valid_q && (drop_q == '0) && (rx_left_q != '0);
  assign burst_end = beat && r_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q    <= '0;
      rx_left_q <= '0;
    end else if (start_i || beat) begin
      word_q    <= start_i ? '0 : word_q + 1'b1;
      rx_left_q <= start_i ? job_i.entry.pages : rx_left_q - FRAME_PAGES_W'(burst_end);
    end
  end

  assign wr_valid_o = beat;
  assign wr_buf_o   = job_q.buf_sel;
  assign wr_word_o  = word_q;
  assign wr_data_o  = r_data_q;

  // ==========================================================================
  // HEADER CHECK
  // ==========================================================================
  // The beat is viewed as every header word at once, and each field is taken
  // from the view only at the beat that carries it.
  /* verilator lint_off UNUSEDSIGNAL */  // fields that no check reads, low bits of the rounding
  kz_hdr_t        hdr_view;
  logic    [16:0] hdr_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           hdr_first;
  logic           hdr_mid_word;
  logic           hdr_len_word;
  logic           hdr_first_ok;
  logic           hdr_mid_ok;
  logic           hdr_pages_ok;
  logic           hdr_check_ok;
  logic           beat_error;
  logic           error_q;
  logic           first_ok_q;
  logic           mid_ok_q;
  logic           pages_ok_q;
  logic           check_ok_q;
  logic           ts_mode_q;
  logic    [31:0] crc_want_q;

  assign hdr_view = kz_hdr_t'({HDR_WORDS{r_data_q}});
  assign hdr_first = beat && (word_q == STAGE_WORD_W'(0));
  assign hdr_mid_word = beat && (word_q == STAGE_WORD_W'(1));
  assign hdr_len_word = beat && (word_q == STAGE_WORD_W'(2));

  // entry fields, zero fields and window code
  assign hdr_first_ok = (hdr_view.magic == HDR_MAGIC) && (hdr_view.stream == job_q.idx[FRAME_IDX_W-1-:STREAM_W])
                     && (hdr_view.seq == job_q.entry.seq) && (hdr_view.raw_len == 16'(job_q.entry.raw_len))
                     && (hdr_view.window_pad == '0) && (hdr_view.seq_pad == '0)
                     && (hdr_view.window != kz_window_e'(2'd3));
  assign hdr_mid_ok = ts_mode_q || (hdr_view.start_delta == '0);
  assign hdr_rounded = {1'b0, hdr_view.payload_len} + PAGE_ROUND;
  assign hdr_pages_ok = hdr_rounded[16:8] == 9'(job_q.entry.pages);
  assign beat_error = r_error_q || (r_last_q != (r_beat_q == '1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
    end else if (start_i || (beat && beat_error)) begin
      error_q <= !start_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_ok_q <= 1'b0;
      ts_mode_q  <= 1'b0;
    end else if (start_i || hdr_first) begin
      first_ok_q <= !start_i && hdr_first_ok;
      ts_mode_q  <= hdr_view.mode[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_ok_q <= 1'b0;
    end else if (start_i || hdr_mid_word) begin
      mid_ok_q <= !start_i && hdr_mid_ok;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pages_ok_q <= 1'b0;
      check_ok_q <= 1'b0;
      crc_want_q <= '0;
    end else if (start_i || hdr_len_word) begin
      pages_ok_q <= !start_i && hdr_pages_ok;
      check_ok_q <= !start_i && hdr_check_ok;
      crc_want_q <= hdr_view.crc;
    end
  end

  // ==========================================================================
  // HEADER CHECK
  // ==========================================================================
  // The CRC-16 network is linear apart from its constant, so the three
  // header words go through it one at a time, each in its own input bits,
  // and the constant is taken out again for the second and third.
  logic [143:0] check_data;
  logic [ 15:0] check_word;
  logic [ 15:0] check_sum_q;

  assign check_data = {
    hdr_len_word ? r_data_q[15:0] : 16'h0000,
    hdr_mid_word ? r_data_q : 64'h0,
    hdr_first ? r_data_q : 64'h0
  };

  kz_crc16_hdr u_check (
      .data_i (check_data),
      .check_o(check_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_sum_q <= '0;
    end else if (hdr_first || hdr_mid_word) begin
      check_sum_q <= hdr_first ? check_word : check_sum_q ^ check_word ^ H144_CONSTANT;
    end
  end

  assign hdr_check_ok = (check_sum_q ^ check_word ^ H144_CONSTANT) == hdr_view.check;

  // ==========================================================================
  // PAYLOAD CRC
  // ==========================================================================
  // Whole payload words go through the 64-bit network as they arrive. The
  // bytes of a last partial word are run through the 8-bit network two a
  // cycle afterwards, so that no cycle chains more than two byte steps.
  logic                           payload_q;
  logic [ PAYLOAD_LEN_W-1:0]      left_q;
  logic [              31:0]      crc_q;
  logic [              31:0]      crc_word;
  logic [              31:0]      crc_one;
  logic [              31:0]      crc_two;
  logic [TAIL_BYTES_MAX-1:0][7:0] tail_data_q;
  logic                           payload_word;
  logic                           payload_full;
  logic                           tail_load;
  logic                           tail_step;
  logic                           tail_pair;

  assign payload_word = beat && payload_q;
  assign payload_full = payload_word && (left_q[PAYLOAD_LEN_W-1:3] != '0);
  assign tail_load    = payload_word && (left_q[PAYLOAD_LEN_W-1:3] == '0) && (left_q[2:0] != '0);
  assign tail_step    = tail_count_q != '0;
  assign tail_pair    = tail_count_q > 3'd1;

  kz_crc32_d64 u_crc_word (
      .crc_i (crc_q),
      .data_i(r_data_q),
      .crc_o (crc_word)
  );

  kz_crc32_d8 u_crc_first (
      .crc_i (crc_q),
      .data_i(tail_data_q[0]),
      .crc_o (crc_one)
  );

  kz_crc32_d8 u_crc_second (
      .crc_i (crc_one),
      .data_i(tail_data_q[1]),
      .crc_o (crc_two)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_q <= 1'b0;
    end else if (start_i || hdr_len_word) begin
      payload_q <= !start_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
    end else if (start_i || hdr_len_word || payload_full || tail_load) begin
      if (start_i || tail_load) begin
        left_q <= '0;
      end else if (hdr_len_word) begin
        left_q <= hdr_view.payload_len;
      end else begin
        left_q <= left_q - PAYLOAD_LEN_W'(WORD_BYTES);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '0;
    end else if (start_i || payload_full || tail_step) begin
      if (start_i) begin
        crc_q <= CRC_INIT;
      end else if (payload_full) begin
        crc_q <= crc_word;
      end else begin
        crc_q <= tail_pair ? crc_two : crc_one;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_count_q <= '0;
      tail_data_q  <= '0;
    end else if (start_i || stop_i || tail_load || tail_step) begin
      if (start_i || stop_i) begin
        tail_count_q <= '0;
      end else if (tail_load) begin
        tail_count_q <= left_q[2:0];
        tail_data_q  <= r_data_q[8*TAIL_BYTES_MAX-1:0];
      end else begin
        tail_count_q <= tail_pair ? tail_count_q - 3'd2 : 3'd0;
        tail_data_q  <= {16'h0000, tail_data_q[TAIL_BYTES_MAX-1:2]};
      end
    end
  end

  // ==========================================================================
  // RESULT
  // ==========================================================================
  assign pass_o = !error_q && first_ok_q && mid_ok_q && pages_ok_q && check_ok_q && (left_q == '0)
               && (~crc_q == crc_want_q);

endmodule
