// Cold fetch unit: stage requests, staging buffer tags, prefetch of the next frame and the staging RAMs.
module kz_cold_fetch
  import kz_pkg::*;
  import kz_cold_fetch_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // only the cold base is read here
    input kz_cfg_t      cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input kz_tier_evt_t tier_evt_i,

    // stage requests of the decompressor
    input  logic                           stage_req_valid_i,
    input  kz_stage_req_t                  stage_req_i,
    output logic                           stage_req_ready_o,
    output logic                           stage_rsp_valid_o,
    output logic                           stage_rsp_error_o,
    output logic                           stage_rsp_buf_o,
    input  logic          [STAGE_BUFS-1:0] stage_hold_i,
    input  logic                           stage_rd_valid_i,
    input  kz_stage_rd_t                   stage_rd_i,
    output logic                           stage_rdata_valid_o,
    output logic          [    WORD_W-1:0] stage_rdata_o,

    // prefetch lookups in the tier table
    output logic           pf_lookup_valid_o,
    output kz_frame_idx_t  pf_lookup_idx_o,
    input  logic           pf_lookup_ready_i,
    input  logic           pf_lookup_rsp_valid_i,
    input  kz_tier_entry_t pf_lookup_rsp_i,

    // cold tier master, read channels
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

    output logic      power_idle_o,
    output kz_count_t count_o,
    output kz_irq_t   irq_o
);

  // ==========================================================================
  // FETCH ENGINE
  // ==========================================================================
  logic                             engine_start;
  logic                             engine_stop;
  logic                             engine_one_burst;
  kz_fetch_job_t                    engine_job;
  kz_fetch_job_t                    engine_job_q;
  logic                             engine_busy;
  logic                             engine_done;
  logic                             engine_pass;
  logic                             engine_bursts_idle;
  logic                             wr_valid;
  logic                             wr_buf;
  logic          [STAGE_WORD_W-1:0] wr_word;
  logic          [      WORD_W-1:0] wr_data;

  kz_cold_fetch_axi u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cold_base_i    (cfg_i.cold_base),
      .start_i        (engine_start),
      .job_i          (engine_job),
      .stop_i         (engine_stop),
      .one_burst_i    (engine_one_burst),
      .job_o          (engine_job_q),
      .busy_o         (engine_busy),
      .done_o         (engine_done),
      .pass_o         (engine_pass),
      .wr_valid_o     (wr_valid),
      .wr_buf_o       (wr_buf),
      .wr_word_o      (wr_word),
      .wr_data_o      (wr_data),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .bursts_idle_o  (engine_bursts_idle)
  );

  // ==========================================================================
  // TIER EVENTS
  // ==========================================================================
  function automatic logic evt_drops(input kz_tier_evt_t evt, input kz_frame_idx_t idx);
    return evt.valid && (evt.kind == TIER_EVT_RETIRE || evt.kind == TIER_EVT_EVICT) && (evt.idx == idx);
  endfunction

  // A retire or eviction of the frame being fetched keeps its result untagged.
  // One in the start cycle is caught here too, which keeps the event port off
  // the start fan-out.
  logic job_evt_q;
  logic job_evt_now;

  assign job_evt_now = evt_drops(tier_evt_i, engine_job_q.idx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_evt_q <= 1'b0;
    end else if (engine_start || (engine_busy && job_evt_now)) begin
      job_evt_q <= engine_start ? evt_drops(tier_evt_i, engine_job.idx) : 1'b1;
    end
  end

  // ==========================================================================
  // TAGS
  // ==========================================================================
  kz_stage_tag_t [STAGE_BUFS-1:0] tag_q;
  logic                           tag_set;

  assign tag_set = engine_done && engine_pass && !job_evt_q && !job_evt_now;

  for (genvar buf_index = 0; buf_index < STAGE_BUFS; buf_index++) begin : g_tag
    logic          set;
    logic          clear;
    kz_stage_tag_t tag_d;

    assign set = tag_set && (engine_job_q.buf_sel == 1'(buf_index));
    assign clear = (engine_start && (engine_job.buf_sel == 1'(buf_index)))
                || (tag_q[buf_index].valid && evt_drops(
        tier_evt_i, tag_q[buf_index].idx
    ));

    always_comb begin
      tag_d = '0;
      if (set) begin
        tag_d.valid = 1'b1;
        tag_d.idx   = engine_job_q.idx;
        tag_d.seq   = engine_job_q.seq;
        tag_d.block = engine_job_q.entry.loc;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_q[buf_index] <= '0;
      end else if (set || clear) begin
        tag_q[buf_index] <= tag_d;
      end
    end
  end

  function automatic logic tag_holds(input kz_stage_tag_t tag, input kz_frame_idx_t idx,
                                     input logic [SEQ_W-1:0] seq,
                                     input logic [COLD_BLOCK_W-1:0] block);
    return tag.valid && (tag.idx == idx) && (tag.seq == seq) && (tag.block == block);
  endfunction

  // ==========================================================================
  // STAGE REQUESTS
  // ==========================================================================
  kz_cf_req_state_e                  req_state_q;
  kz_cf_req_state_e                  req_state_d;
  kz_stage_req_t                     req_q;
  kz_stage_req_t                     req_cur;
  logic                              req_take;
  logic                              req_eval;
  logic             [STAGE_BUFS-1:0] req_hit;
  logic             [STAGE_BUFS-1:0] wait_hit;
  logic             [STAGE_BUFS-1:0] pf_claim;
  logic                              pf_start;
  logic                              pf_buf_q;
  logic                              demand_start;
  logic                              demand_buf;
  logic             [STAGE_BUFS-1:0] buf_free;
  logic                              answer_load;
  logic                              answer_error;
  logic                              answer_buf;
  logic                              rsp_error_q;
  logic                              rsp_buf_q;
  logic                              answer_ok;

  assign stage_req_ready_o = req_state_q == CF_REQ_IDLE;
  assign req_take = stage_req_valid_i && stage_req_ready_o;
  assign req_eval = req_take || (req_state_q == CF_REQ_WAIT);

  // A new request is looked up in its first cycle, straight from the port. A
  // waiting one is compared from its register on a second set of comparators,
  // so that the port reaches no fetch start. A prefetch that starts to
  // overwrite a buffer in this cycle takes away its hit.
  assign req_cur = (req_state_q == CF_REQ_IDLE) ? stage_req_i : req_q;

  for (genvar buf_index = 0; buf_index < STAGE_BUFS; buf_index++) begin : g_hit
    logic take_hit;

    assign pf_claim[buf_index] = pf_start && (pf_buf_q == 1'(buf_index));
    assign take_hit = tag_holds(
        tag_q[buf_index], stage_req_i.idx, stage_req_i.seq, stage_req_i.entry.loc
    );
    assign wait_hit[buf_index] = tag_holds(tag_q[buf_index], req_q.idx, req_q.seq, req_q.entry.loc);
    assign req_hit[buf_index] = ((req_state_q == CF_REQ_IDLE) ? take_hit : wait_hit[buf_index])
                             && !pf_claim[buf_index];
  end

  // A miss takes the engine once it is free, which also makes a request wait
  // for a prefetch of the same frame.
  assign demand_start = (req_state_q == CF_REQ_WAIT) && (wait_hit == '0) && !engine_busy && (buf_free != '0);

  always_comb begin
    req_state_d  = req_state_q;
    answer_load  = 1'b0;
    answer_error = 1'b0;
    answer_buf   = 1'b0;
    unique case (req_state_q)
      CF_REQ_IDLE, CF_REQ_WAIT: begin
        if (req_eval && (req_hit != '0)) begin
          req_state_d = CF_REQ_ANSWER;
          answer_load = 1'b1;
          answer_buf  = req_hit[1];
        end else if (demand_start) begin
          req_state_d = CF_REQ_FETCH;
        end else if (req_take) begin
          req_state_d = CF_REQ_WAIT;
        end
      end
      CF_REQ_FETCH: begin
        if (engine_done) begin
          req_state_d  = CF_REQ_ANSWER;
          answer_load  = 1'b1;
          answer_error = !engine_pass;
          answer_buf   = engine_job_q.buf_sel;
        end
      end
      default: req_state_d = CF_REQ_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_state_q <= CF_REQ_IDLE;
    end else if (req_state_d != req_state_q) begin
      req_state_q <= req_state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (req_take) begin
      req_q <= stage_req_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_error_q <= 1'b0;
      rsp_buf_q   <= 1'b0;
    end else if (answer_load) begin
      rsp_error_q <= answer_error;
      rsp_buf_q   <= answer_buf;
    end
  end

  assign stage_rsp_valid_o = req_state_q == CF_REQ_ANSWER;
  assign stage_rsp_error_o = rsp_error_q;
  assign stage_rsp_buf_o   = rsp_buf_q;
  assign answer_ok         = stage_rsp_valid_o && !rsp_error_q;

  // ==========================================================================
  // BUFFER CHOICE
  // ==========================================================================
  // The decompressor raises its hold a cycle after the answer at the latest,
  // and the hold is registered here, so the answered buffer is kept from
  // reuse for two cycles on its own.
  logic [STAGE_BUFS-1:0][GUARD_CYCLES-1:0] guard_q;
  logic [STAGE_BUFS-1:0]                   hold_q;
  logic [STAGE_BUFS-1:0]                   held;
  logic                                    last_buf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (stage_hold_i != hold_q) begin
      hold_q <= stage_hold_i;
    end
  end

  for (genvar buf_index = 0; buf_index < STAGE_BUFS; buf_index++) begin : g_guard
    logic answered;

    assign answered = answer_ok && (rsp_buf_q == 1'(buf_index));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        guard_q[buf_index] <= '0;
      end else if (answered || (guard_q[buf_index] != '0)) begin
        guard_q[buf_index] <= {guard_q[buf_index][GUARD_CYCLES-2:0], answered};
      end
    end

    assign held[buf_index] = hold_q[buf_index] || answered || (guard_q[buf_index] != '0);
  end

  assign buf_free = ~held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_buf_q <= 1'b0;
    end else if (answer_ok) begin
      last_buf_q <= rsp_buf_q;
    end
  end

  // free buffer, an untagged one first, then the one answered less recently
  always_comb begin
    if (buf_free != '1) begin
      demand_buf = buf_free[1];
    end else if (tag_q[0].valid != tag_q[1].valid) begin
      demand_buf = tag_q[0].valid;
    end else begin
      demand_buf = !last_buf_q;
    end
  end

  // ==========================================================================
  // PREFETCH
  // ==========================================================================
  kz_cf_pf_state_e                  pf_state_q;
  kz_cf_pf_state_e                  pf_state_d;
  kz_frame_idx_t                    pf_idx_q;
  logic            [     SEQ_W-1:0] pf_seq_q;
  kz_tier_entry_t                   pf_entry_q;
  logic                             pf_cancel_q;
  logic                             pf_evt_q;
  logic            [     SEQ_W-1:0] next_seq;
  kz_frame_idx_t                    next_idx;
  logic                             next_staged;
  logic                             pf_trigger;
  logic                             pf_evt_now;
  logic                             pf_fits;
  logic                             pf_pending;
  logic            [STAGE_BUFS-1:0] pf_hit;
  logic                             pf_running;
  logic                             pf_same;
  logic                             pf_yield;

  assign next_seq = req_q.seq + 1'b1;
  assign next_idx = frame_idx(req_q.idx[FRAME_IDX_W-1-:STREAM_W], next_seq);
  assign next_staged = (tag_q[!rsp_buf_q].valid && (tag_q[!rsp_buf_q].idx == next_idx)
                     && (tag_q[!rsp_buf_q].seq == next_seq));
  assign pf_trigger = answer_ok && (pf_state_q == CF_PF_IDLE) && !next_staged;
  assign pf_evt_now = evt_drops(tier_evt_i, pf_idx_q);
  assign pf_pending = (pf_state_q == CF_PF_LOOKUP) || (pf_state_q == CF_PF_RSP);

  for (genvar buf_index = 0; buf_index < STAGE_BUFS; buf_index++) begin : g_pf_hit
    assign pf_hit[buf_index] = tag_holds(tag_q[buf_index], pf_idx_q, pf_seq_q, pf_lookup_rsp_i.loc);
  end

  assign pf_fits = (pf_lookup_rsp_i.state == TIER_COLD) && (pf_lookup_rsp_i.seq == pf_seq_q)
                && (pf_hit == '0) && !pf_cancel_q && !pf_evt_q && !pf_evt_now;

  // A demand request has the engine first.
  assign pf_start = (pf_state_q == CF_PF_WAIT) && !engine_busy && !held[pf_buf_q] && !pf_evt_q
                 && (req_state_q != CF_REQ_WAIT);

  // A running prefetch keeps one burst in flight. A demand miss of another
  // frame stops it at that burst, and a demand of the same frame lets it run
  // on with the full burst count and waits for its result, unless a tier
  // event has already voided that result.
  assign pf_running = (pf_state_q == CF_PF_FETCH) && engine_busy && !engine_done;
  assign pf_same = (req_q.idx == engine_job_q.idx) && (req_q.seq == engine_job_q.seq)
                && (req_q.entry.loc == engine_job_q.entry.loc);
  assign pf_yield = pf_running && (req_state_q == CF_REQ_WAIT) && (wait_hit == '0)
                 && (!pf_same || job_evt_q);

  always_comb begin
    pf_state_d = pf_state_q;
    unique case (pf_state_q)
      CF_PF_IDLE: if (pf_trigger) pf_state_d = CF_PF_LOOKUP;
      CF_PF_LOOKUP: if (pf_lookup_ready_i) pf_state_d = CF_PF_RSP;
      CF_PF_RSP: begin
        if (pf_lookup_rsp_valid_i) pf_state_d = pf_fits ? CF_PF_WAIT : CF_PF_IDLE;
      end
      CF_PF_WAIT: begin
        if (pf_start) begin
          pf_state_d = CF_PF_FETCH;
        end else if (demand_start || pf_evt_q || pf_evt_now) begin
          pf_state_d = CF_PF_IDLE;
        end
      end
      default: if (engine_done || pf_yield) pf_state_d = CF_PF_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_state_q <= CF_PF_IDLE;
    end else if (pf_state_d != pf_state_q) begin
      pf_state_q <= pf_state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_idx_q <= '0;
      pf_seq_q <= '0;
      pf_buf_q <= 1'b0;
    end else if (pf_trigger) begin
      pf_idx_q <= next_idx;
      pf_seq_q <= next_seq;
      pf_buf_q <= !rsp_buf_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_entry_q <= '0;
    end else if ((pf_state_q == CF_PF_RSP) && pf_lookup_rsp_valid_i) begin
      pf_entry_q <= pf_lookup_rsp_i;
    end
  end

  // The lookup handshake always completes, so a demand fetch that starts
  // meanwhile only marks its answer as void.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_cancel_q <= 1'b0;
    end else if (pf_trigger || (pf_pending && demand_start)) begin
      pf_cancel_q <= !pf_trigger;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_evt_q <= 1'b0;
    end else if (pf_trigger || ((pf_state_q != CF_PF_IDLE) && pf_evt_now)) begin
      pf_evt_q <= !pf_trigger;
    end
  end

  assign pf_lookup_valid_o = pf_state_q == CF_PF_LOOKUP;
  assign pf_lookup_idx_o = pf_idx_q;

  // ==========================================================================
  // ENGINE START
  // ==========================================================================
  assign engine_start = demand_start || pf_start;
  assign engine_stop = pf_yield;
  assign engine_one_burst = (pf_state_q == CF_PF_FETCH) && !((req_state_q == CF_REQ_WAIT) && pf_same);

  always_comb begin
    if (demand_start) begin
      engine_job.idx     = req_cur.idx;
      engine_job.seq     = req_cur.seq;
      engine_job.entry   = req_cur.entry;
      engine_job.buf_sel = demand_buf;
    end else begin
      engine_job.idx     = pf_idx_q;
      engine_job.seq     = pf_seq_q;
      engine_job.entry   = pf_entry_q;
      engine_job.buf_sel = pf_buf_q;
    end
  end

  // ==========================================================================
  // STAGING BUFFERS
  // ==========================================================================
  logic [STAGE_BUFS-1:0][WORD_W-1:0] ram_rdata;
  logic                              rd_valid_q;
  logic                              rd_sel_q;
  logic                              rdata_valid_q;
  logic [    WORD_W-1:0]             rdata_q;

  for (genvar buf_index = 0; buf_index < STAGE_BUFS; buf_index++) begin : g_buf
    logic                    ram_write;
    logic                    ram_read;
    logic [STAGE_WORD_W-1:0] ram_addr;

    assign ram_write = wr_valid && (wr_buf == 1'(buf_index));
    assign ram_read  = stage_rd_valid_i && (stage_rd_i.buf_sel == 1'(buf_index));
    assign ram_addr  = ram_write ? wr_word : stage_rd_i.word;

    kz_ram_1p #(
        .DEPTH(1 << STAGE_WORD_W),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .cs_i   (ram_write || ram_read),
        .we_i   (ram_write),
        .addr_i (ram_addr),
        .wdata_i(wr_data),
        .wmask_i({WORD_W{1'b1}}),
        .rdata_o(ram_rdata[buf_index])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q    <= 1'b0;
      rdata_valid_q <= 1'b0;
    end else if (stage_rd_valid_i || rd_valid_q || rdata_valid_q) begin
      rd_valid_q    <= stage_rd_valid_i;
      rdata_valid_q <= rd_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_sel_q <= 1'b0;
    end else if (stage_rd_valid_i) begin
      rd_sel_q <= stage_rd_i.buf_sel;
    end
  end

  // SRAM output registered with only the buffer select in front
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (rd_valid_q) begin
      rdata_q <= ram_rdata[rd_sel_q];
    end
  end

  assign stage_rdata_valid_o = rdata_valid_q;
  assign stage_rdata_o       = rdata_q;

  // ==========================================================================
  // COUNTS AND IDLE
  // ==========================================================================
  always_comb begin
    count_o           = '0;
    count_o.crc_error = stage_rsp_valid_o && rsp_error_q;
    irq_o             = '0;
    irq_o.crc_error   = stage_rsp_valid_o && rsp_error_q;
  end

  // A hold change and the guard move flops without any valid at the ports,
  // so they keep the unit awake too.
  assign power_idle_o = (req_state_q == CF_REQ_IDLE) && (pf_state_q == CF_PF_IDLE) && !engine_busy
                     && engine_bursts_idle && !rd_valid_q && !rdata_valid_q
                     && (hold_q == stage_hold_i) && (guard_q == '0);

endmodule
