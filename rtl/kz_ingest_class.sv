// Classifier: frame open and close decisions, tier checks, reservation and dispatch.
module kz_ingest_class
  import kz_pkg::*;
  import kz_ingest_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input kz_cfg_t                      cfg_i,
    input kz_stream_cfg_t [STREAMS-1:0] stream_cfg_i,
    input kz_cmd_t                      cmd_i,
    input logic                         power_flush_i,
    input logic                         power_stopped_i,

    input  logic                   buf_class_head_valid_i,
    input  kz_ingest_desc_t        buf_class_head_i,
    input  logic                   buf_class_next_valid_i,
    input  kz_ingest_desc_t        buf_class_next_i,
    input  logic                   buf_class_overflow_i,
    output logic                   class_buf_pop_o,
    output logic                   class_buf_drop_o,
    output logic                   class_buf_lock_o,
    output logic                   class_ram_rd_valid_o,
    output kz_chunk_t              class_ram_rd_chunk_o,
    input  logic            [31:0] ram_class_rdata_i,

    output logic            class_out_valid_o,
    output kz_ingest_work_t class_out_work_o,
    input  logic            out_class_ready_i,
    input  logic            out_class_rec_start_i,
    input  logic            out_class_close_done_i,
    output kz_announce_t    announce_o,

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

    output logic class_open_o,
    output logic class_idle_o,
    output logic class_wake_o,
    output logic class_drop_mode_o,
    output logic class_drop_disabled_o,
    output logic class_drop_blocked_o
);

  // A record waiting for its entry checks it again when a tier event names
  // the entry, and otherwise after this many cycles. The entry of a frame
  // that goes FAULTED changes without an event, so this bounds the wait for
  // the drop of a blocked stream.
  localparam int unsigned RETRY_GAP = 256;
  localparam int unsigned WAIT_W = $clog2(RETRY_GAP + 1);

  // Cycles after a CLOSE beat leaves before a pressure close may follow it.
  // The frame builder needs them to commit that frame, which then shows in
  // the hot-frame queue.
  localparam int unsigned PRESSURE_GAP = 64;
  localparam int unsigned PRESSURE_W = $clog2(PRESSURE_GAP + 1);
  localparam int unsigned INFLIGHT_W = 4;

  // Dispatched records that have not started wait in the work queue, the
  // fetch register or the token queue, one token each at most.
  localparam int unsigned ANNOUNCE_DEPTH = WORK_DEPTH + TOKEN_DEPTH + 2;

  typedef enum logic [2:0] {
    ST_SELECT,
    ST_LOAD,
    ST_EVAL,
    ST_CLOSE,
    ST_CHECK_REQ,
    ST_CHECK_RSP,
    ST_HOT_WAIT,
    ST_RESERVE
  } kz_class_state_e;

  // ==========================================================================
  // PER-STREAM STATE
  // ==========================================================================
  logic            [ STREAMS-1:0] open_map;
  logic                           open_pend_any;
  logic                           open_pend_late;
  logic            [STREAM_W-1:0] pend_stream;
  logic                           stream_open;
  logic            [   SEQ_W-1:0] next_seq;
  kz_mode_e                       head_mode;
  kz_mode_e                       next_mode;
  logic            [   SEQ_W-1:0] close_seq;
  kz_mode_e                       close_mode;
  kz_window_e                     close_window;
  logic                           block_set;
  logic                           block_clear;
  logic                           reserve_commit;
  logic                           open_commit;

  kz_class_state_e                state_q;
  kz_class_state_e                state_d;
  kz_class_state_e                state_next;

  // ==========================================================================
  // FRAME CONTEXT RAM
  // ==========================================================================
  logic                           ctx_cs;
  logic                           ctx_we;
  logic            [STREAM_W-1:0] ctx_addr;
  kz_ingest_ctx_t                 ctx_wdata;
  kz_ingest_ctx_t                 ctx_ram_wdata;
  kz_ingest_ctx_t                 ctx_rdata;
  kz_ingest_ctx_t                 ctx_load;
  kz_ingest_ctx_t                 ctx_q;
  logic                           ctx_en;
  kz_ingest_ctx_t                 close_ctx;

  // Context of a dispatch whose RAM write waits a cycle for the read of the
  // next record
  logic                           follow;
  logic                           wb_valid_q;
  logic            [STREAM_W-1:0] wb_stream_q;
  kz_ingest_ctx_t                 wb_ctx_q;
  logic                           forward_q;

  kz_ram_1p #(
      .DEPTH(STREAMS),
      .WIDTH($bits(kz_ingest_ctx_t))
  ) u_ctx_ram (
      .clk_i  (clk_i),
      .cs_i   (ctx_cs),
      .we_i   (ctx_we),
      .addr_i (ctx_addr),
      .wdata_i(ctx_ram_wdata),
      .wmask_i('1),
      .rdata_o(ctx_rdata)
  );

  // A record's context is registered in ST_LOAD before it is evaluated,
  // because the macro's late read data cannot reach the dispatch in time. A
  // close only feeds the work queue and takes the read data directly.
  assign ctx_en    = state_q == ST_LOAD;
  assign close_ctx = (state_q == ST_CLOSE) ? ctx_rdata : ctx_q;

  // A record of the same stream read behind a dispatch got the context from
  // before the dispatch's write, so it takes the written context from the
  // register
  assign ctx_load  = forward_q ? wb_ctx_q : ctx_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
    end else if (ctx_en) begin
      ctx_q <= ctx_load;
    end
  end

  // ==========================================================================
  // RECORD IN HAND
  // ==========================================================================
  kz_ingest_desc_t                rec_q;
  kz_mode_e                       rec_mode_q;
  logic                           rec_en;
  logic            [STREAM_W-1:0] stream;
  kz_mode_e                       select_mode;
  logic            [STREAM_W-1:0] target_q;
  logic            [STREAM_W-1:0] target_d;
  logic                           target_en;

  assign stream = rec_q.stream;

  // Plan of the pending dispatch, kept while the record waits for space
  logic                                plan_open_q;
  logic            [             31:0] plan_ts_q;
  logic            [    RAW_LEN_W-1:0] plan_raw_q;
  logic            [         WC_W-1:0] plan_wc_q;
  logic            [FRAME_PAGES_W-1:0] plan_resv_q;
  logic            [FRAME_PAGES_W-1:0] plan_need_q;
  kz_mode_e                            plan_mode_q;
  kz_window_e                          plan_window_q;
  logic                                plan_en;
  logic                                ts_read_set;

  logic                                resv_valid_q;
  logic            [FRAME_PAGES_W-1:0] resv_pages_q;

  // ==========================================================================
  // EVALUATION
  // ==========================================================================
  // Every sum and check of the record is worked out in ST_LOAD and
  // registered. ST_EVAL then decides from flops, because its decision fans
  // out to the buffer, the work queue and the context RAM. The frame
  // settings and the limit are therefore sampled a cycle before the decision.
  kz_ingest_eval_t                     eval_q;
  logic                                eval_fits;

  // A record loaded right behind a dispatch sees the hot tier's count before
  // that dispatch's reservation, which is taken off here.
  logic            [ PAGE_COUNT_W-1:0] avail_pages;

  assign avail_pages = hot_avail_pages_i - (resv_valid_q ? PAGE_COUNT_W'(resv_pages_q) : '0);

  kz_ingest_eval u_eval (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .cfg_frame_limit_i       (cfg_i.frame_limit),
      .class_eval_load_i       (ctx_en),
      .class_eval_ctx_i        (ctx_rdata),
      .class_eval_wb_ctx_i     (wb_ctx_q),
      .class_eval_forward_i    (forward_q),
      .class_eval_len_i        (rec_q.len),
      .class_eval_mode_i       (rec_mode_q),
      .class_eval_open_i       (stream_open),
      .class_eval_cfg_i        (stream_cfg_i[stream]),
      .class_eval_avail_pages_i(avail_pages),
      .eval_class_o            (eval_q)
  );

  // The stream's frame cannot open or close between ST_LOAD and ST_EVAL
  assign eval_fits = eval_q.open && eval_q.limit_ok;

  // ==========================================================================
  // SPACE AND PRESSURE
  // ==========================================================================
  logic                              commit;
  logic                              commit_open;
  logic          [    RAW_LEN_W-1:0] commit_raw;
  logic          [         WC_W-1:0] commit_wc;
  logic          [FRAME_PAGES_W-1:0] commit_resv;
  logic          [FRAME_PAGES_W-1:0] commit_need;
  logic          [             31:0] commit_ts;
  logic                              drain_valid;
  kz_frame_idx_t                     drain_idx;
  logic                              space_ok;
  logic                              eval_space_ok;

  logic          [      STREAMS-1:0] pressure_cand;
  logic                              pressure_close;
  logic          [   INFLIGHT_W-1:0] inflight_q;
  logic          [   INFLIGHT_W-1:0] inflight_d;
  logic                              inflight_en;
  logic          [   PRESSURE_W-1:0] pressure_hold_q;
  logic          [   PRESSURE_W-1:0] pressure_hold_d;
  logic                              pressure_hold_en;
  logic          [       WAIT_W-1:0] retry_q;
  logic          [       WAIT_W-1:0] retry_d;
  logic                              retry_en;

  assign eval_space_ok = eval_q.space_ok;
  assign space_ok      = (plan_need_q == '0) || (avail_pages >= PAGE_COUNT_W'(plan_need_q));

  // A waiting record is dispatched a cycle after the space shows, from a
  // flop, which keeps the hot tier's count out of the frame open. Only this
  // unit's reservations lower the available pages, so the space is still
  // there. The first test is made with the tier answer, so an open with room
  // dispatches in its first ST_RESERVE cycle.
  logic space_ok_q;
  logic space_ok_en;
  logic space_test;

  assign space_test  = (state_q == ST_RESERVE) || (state_q == ST_CHECK_RSP);
  assign space_ok_en = space_test || space_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      space_ok_q <= 1'b0;
    end else if (space_ok_en) begin
      space_ok_q <= space_test && (state_d == ST_RESERVE) && space_ok;
    end
  end

  // A waiting record never closes the frame it would enter, unless that is
  // the only open frame.
  always_comb begin
    pressure_cand = open_map;
    if (plan_open_q == 1'b0 && (open_map & ~(STREAMS'(1) << stream)) != '0) begin
      pressure_cand = open_map & ~(STREAMS'(1) << stream);
    end
  end

  assign pressure_close = (state_q == ST_RESERVE) && !space_ok && !open_pend_late
                        && out_class_ready_i
                        && !tier_hotq_nonempty_i && (pressure_cand != '0)
                        && (inflight_q == '0) && (pressure_hold_q == '0);

  // ==========================================================================
  // STATE MACHINE
  // ==========================================================================
  logic select_close;
  logic eval_room;
  logic select_record;
  logic check_grant;
  logic entry_free;
  logic entry_busy;
  logic entry_event;
  logic entry_changed_q;
  logic entry_changed_d;
  logic entry_wait;

  assign select_close = (state_q == ST_SELECT) && open_pend_any && out_class_ready_i;

  // A dispatch in ST_EVAL or ST_RESERVE reads the context of the record
  // behind it in the same cycle, so records of one frame pass every two
  // cycles. ST_SELECT checked the work queue for the head record only, so
  // ST_EVAL checks it again.
  assign eval_room = (state_q == ST_EVAL) && out_class_ready_i;
  assign follow = ((eval_room && eval_fits && !eval_q.mode_bad && eval_space_ok) || reserve_commit)
                && buf_class_next_valid_i && !open_pend_any;
  assign select_record = (state_q == ST_SELECT) && !open_pend_any && out_class_ready_i
                       && buf_class_head_valid_i;
  assign check_grant = tier_check_valid_o && tier_check_ready_i;

  // The tier answer comes straight from the table macro late in the cycle, so
  // it is registered before it steers the buffer and the stream bitmaps.
  logic           check_answer_q;
  kz_tier_state_e check_state_q;
  logic           check_answer_en;

  assign check_answer_en = tier_check_rsp_valid_i || check_answer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) check_answer_q <= 1'b0;
    else if (check_answer_en) check_answer_q <= tier_check_rsp_valid_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) check_state_q <= TIER_EMPTY;
    else if (tier_check_rsp_valid_i) check_state_q <= tier_check_rsp_i.state;
  end

  assign entry_free = (check_state_q == TIER_EMPTY) || (check_state_q == TIER_COLD);
  assign entry_busy = (check_state_q == TIER_HOT) || (check_state_q == TIER_MIGRATING);

  kz_frame_info_t close_info;
  logic           close_now;
  logic           eval_close;

  assign eval_close = eval_room && eval_q.open && !eval_q.limit_ok;
  assign close_now  = eval_close || (state_q == ST_CLOSE);

  always_comb begin
    state_next            = state_q;
    rec_en                = 1'b0;
    target_en             = 1'b0;
    target_d              = pend_stream;
    plan_en               = 1'b0;
    ctx_cs                = 1'b0;
    ctx_we                = 1'b0;
    ctx_addr              = stream;
    class_buf_drop_o      = 1'b0;
    class_drop_mode_o     = 1'b0;
    class_drop_disabled_o = 1'b0;
    class_drop_blocked_o  = 1'b0;
    block_set             = 1'b0;
    block_clear           = 1'b0;
    tier_check_valid_o    = 1'b0;
    drain_valid           = 1'b0;
    drain_idx             = frame_idx(stream, next_seq);
    retry_en              = 1'b0;
    retry_d               = retry_q - 1'b1;
    commit                = 1'b0;
    commit_open           = plan_open_q;
    commit_raw            = plan_raw_q;
    commit_wc             = plan_wc_q;
    commit_resv           = plan_resv_q;
    commit_need           = plan_need_q;
    commit_ts             = plan_ts_q;
    ts_read_set           = 1'b0;
    unique case (state_q)
      // Pending closes go before the next record
      ST_SELECT: begin
        if (select_close) begin
          target_en = 1'b1;
          ctx_cs    = 1'b1;
          ctx_addr  = target_d;
          state_next   = ST_CLOSE;
        end else if (select_record) begin
          rec_en = 1'b1;
          ctx_cs = 1'b1;
          ctx_addr = buf_class_head_i.stream;
          state_next = ST_LOAD;
        end
      end

      ST_CLOSE: begin
        state_next = ST_SELECT;
      end

      ST_LOAD: begin
        target_en  = 1'b1;
        target_d   = stream;
        state_next = ST_EVAL;
      end

      // Context of the record's stream is in ctx_q
      ST_EVAL: begin
        // A record started behind a dispatch may find the work queue full.
        // It then starts again from ST_SELECT, which gives the head back to
        // drop oldest while the beat path is held.
        state_next = ST_SELECT;
        if (out_class_ready_i) begin
          plan_en = 1'b1;
          if (eval_fits) begin
            if (eval_q.mode_bad) begin
              class_buf_drop_o  = 1'b1;
              class_drop_mode_o = 1'b1;
            end else if (eval_space_ok) begin
              commit      = 1'b1;
              commit_open = 1'b0;
              commit_raw  = eval_q.raw;
              commit_wc   = eval_q.wc;
              commit_resv = eval_q.resv;
              commit_need = eval_q.need;
              commit_ts   = ctx_q.first_ts;
              if (follow) begin
                rec_en     = 1'b1;
                state_next = ST_LOAD;
              end
            end else begin
              state_next = ST_RESERVE;
            end
          end else if (!eval_q.new_enable) begin
            class_buf_drop_o      = 1'b1;
            class_drop_disabled_o = 1'b1;
          end else if (eval_q.new_mode_bad) begin
            class_buf_drop_o  = 1'b1;
            class_drop_mode_o = 1'b1;
          end else begin
            ts_read_set = 1'b1;
            state_next  = ST_CHECK_REQ;
          end
        end
      end

      ST_CHECK_REQ: begin
        tier_check_valid_o = 1'b1;
        if (check_grant) begin
          state_next = ST_CHECK_RSP;
        end
      end

      ST_CHECK_RSP: begin
        if (check_answer_q) begin
          if (entry_free) begin
            block_clear = 1'b1;
            state_next  = ST_RESERVE;
          end else if (entry_busy) begin
            block_clear = 1'b1;
            drain_valid = 1'b1;
            retry_en    = 1'b1;
            retry_d     = WAIT_W'(RETRY_GAP);
            state_next  = ST_HOT_WAIT;
          end else begin
            // FAULTED, and any state the table does not define
            block_set            = 1'b1;
            class_buf_drop_o     = 1'b1;
            class_drop_blocked_o = 1'b1;
            state_next           = ST_SELECT;
          end
        end
      end

      ST_HOT_WAIT: begin
        retry_en = retry_q != '0;
        if (open_pend_any || (retry_q == '0) || entry_changed_q || entry_event) begin
          state_next = ST_SELECT;
        end
      end

      ST_RESERVE: begin
        if (open_pend_late) begin
          state_next = ST_SELECT;
        end else if (space_ok_q && out_class_ready_i) begin
          commit = 1'b1;
          state_next = ST_SELECT;
          if (follow) begin
            rec_en     = 1'b1;
            state_next = ST_LOAD;
          end
        end else if (pressure_close) begin
          target_en = 1'b1;
          target_d  = lowest64(pressure_cand);
          ctx_cs    = 1'b1;
          ctx_addr  = target_d;
          state_next   = ST_CLOSE;
        end
      end

      default: begin
        state_next = ST_SELECT;
      end
    endcase

    // The read for the next record takes the port, and the dispatch's write
    // goes in ST_LOAD, where the port is free
    if (follow) begin
      ctx_cs   = 1'b1;
      ctx_addr = buf_class_next_i.stream;
    end else if (commit) begin
      ctx_cs   = 1'b1;
      ctx_we   = 1'b1;
      ctx_addr = stream;
    end
    if (wb_valid_q) begin
      ctx_cs   = 1'b1;
      ctx_we   = 1'b1;
      ctx_addr = wb_stream_q;
    end
    if (commit) begin
      if (commit_open) begin
        drain_valid = 1'b1;
        drain_idx   = frame_idx(stream, next_seq + 1'b1);
      end
    end
  end

  // A record dropped for room while it waits is given up.
  assign state_d = (buf_class_overflow_i && ((state_q == ST_HOT_WAIT)
                                          || ((state_q == ST_RESERVE) && !pressure_close)))
                 ? ST_SELECT : state_next;

  always_comb begin
    ctx_wdata          = '0;
    ctx_wdata.first_ts = commit_ts;
    ctx_wdata.raw_len  = commit_raw;
    ctx_wdata.wc       = commit_wc;
    ctx_wdata.resv     = commit_resv;
  end

  assign ctx_ram_wdata = wb_valid_q ? wb_ctx_q : ctx_wdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      forward_q  <= 1'b0;
    end else if (follow || wb_valid_q) begin
      wb_valid_q <= follow;
      forward_q  <= follow && (buf_class_next_i.stream == stream);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_stream_q <= '0;
      wb_ctx_q    <= '0;
    end else if (follow) begin
      wb_stream_q <= stream;
      wb_ctx_q    <= ctx_wdata;
    end
  end

  assign tier_check_idx_o = frame_idx(stream, next_seq);
  assign class_buf_pop_o  = commit;

  // Reservations, drains and the urgent flag leave through registers. A
  // reservation then reaches the hot tier's count one cycle later.
  logic          drain_valid_q;
  kz_frame_idx_t drain_idx_q;
  logic          urgent_q;
  logic          urgent_d;

  assign urgent_d = (state_q == ST_RESERVE) && !space_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_valid_q <= 1'b0;
    end else if (commit || resv_valid_q) begin
      resv_valid_q <= commit && (commit_need != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_pages_q <= '0;
    end else if (commit) begin
      resv_pages_q <= commit_need;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid_q <= 1'b0;
    end else if (drain_valid || drain_valid_q) begin
      drain_valid_q <= drain_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_idx_q <= '0;
    end else if (drain_valid) begin
      drain_idx_q <= drain_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_q <= 1'b0;
    end else if (urgent_d != urgent_q) begin
      urgent_q <= urgent_d;
    end
  end

  assign hot_resv_valid_o = resv_valid_q;
  assign hot_resv_pages_o = resv_pages_q;
  assign migrate_drain_valid_o = drain_valid_q;
  assign migrate_drain_idx_o = drain_idx_q;
  assign migrate_urgent_o = urgent_q;

  // The head may not be dropped for room while it is being loaded or
  // evaluated, while a tier check is outstanding, or in the cycle it is
  // dispatched. A dispatch in ST_EVAL only appends and is covered by the
  // state, so the lock and the frame open take only that of ST_RESERVE. This
  // keeps the evaluation out of the chunk links and the sequence numbers.
  assign reserve_commit = (state_q == ST_RESERVE) && !open_pend_late && space_ok_q
                        && out_class_ready_i;
  assign open_commit = reserve_commit && plan_open_q;

  assign class_buf_lock_o = select_record || (state_q == ST_LOAD) || (state_q == ST_EVAL)
                          || (state_q == ST_CHECK_REQ) || (state_q == ST_CHECK_RSP)
                          || reserve_commit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_SELECT;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  // The mode of the stream's open frame is taken with the record. No frame
  // opens between this and the evaluation. The modes of the head and of the
  // record behind it are both looked up, so that the late start of the
  // second record only picks one. A record started behind the open of its
  // own stream takes the new frame's mode, which the stream table shows only
  // from the next cycle.
  always_comb begin
    select_mode = head_mode;
    if (follow) begin
      select_mode = (open_commit && (buf_class_next_i.stream == stream)) ? plan_mode_q : next_mode;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q      <= '0;
      rec_mode_q <= MODE_RAW;
    end else if (rec_en) begin
      rec_q      <= follow ? buf_class_next_i : buf_class_head_i;
      rec_mode_q <= select_mode;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q <= '0;
    end else if (target_en) begin
      target_q <= target_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_q <= '0;
    end else if (retry_en) begin
      retry_q <= retry_d;
    end
  end

  // An event of the checked entry is kept from the check request on, since
  // the entry may change between the table read and the wait.
  assign entry_event = tier_evt_i.valid && (tier_evt_i.idx == tier_check_idx_o);
  assign entry_wait = (state_d == ST_CHECK_REQ) || (state_d == ST_CHECK_RSP)
                    || (state_d == ST_HOT_WAIT);
  assign entry_changed_d = entry_wait && (entry_changed_q || entry_event);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_changed_q <= 1'b0;
    end else if (entry_changed_q || entry_event) begin
      entry_changed_q <= entry_changed_d;
    end
  end

  // A frame takes its first timestamp from the first word of the record
  // that opens it. The word is read from the buffer in the cycle after the
  // evaluation, which keeps the context RAM out of the buffer's read path.
  logic ts_read_q;
  logic ts_capture_q;
  logic plan_ts_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_read_q    <= 1'b0;
      ts_capture_q <= 1'b0;
    end else if (ts_read_set || ts_read_q || ts_capture_q) begin
      ts_read_q    <= ts_read_set;
      ts_capture_q <= ts_read_q;
    end
  end

  assign class_ram_rd_valid_o = ts_read_q;
  assign class_ram_rd_chunk_o = rec_q.first;
  assign plan_ts_en           = (plan_en && eval_fits) || ts_capture_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_ts_q <= '0;
    end else if (plan_ts_en) begin
      plan_ts_q <= ts_capture_q ? ram_class_rdata_i : ctx_q.first_ts;
    end
  end

  // Plan, taken from the evaluation whether the record appends or opens
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_open_q   <= 1'b0;
      plan_raw_q    <= '0;
      plan_wc_q     <= '0;
      plan_resv_q   <= '0;
      plan_need_q   <= '0;
      plan_mode_q   <= MODE_RAW;
      plan_window_q <= WINDOW_128;
    end else if (plan_en) begin
      plan_open_q <= !eval_fits;
      if (eval_fits) begin
        plan_raw_q  <= eval_q.raw;
        plan_wc_q   <= eval_q.wc;
        plan_resv_q <= eval_q.resv;
        plan_need_q <= eval_q.need;
      end else begin
        plan_raw_q    <= RAW_LEN_W'(rec_q.len);
        plan_wc_q     <= eval_q.new_wc;
        plan_resv_q   <= eval_q.new_resv;
        plan_need_q   <= eval_q.new_resv;
        plan_mode_q   <= eval_q.new_mode;
        plan_window_q <= eval_q.new_window;
      end
    end
  end

  // ==========================================================================
  // STREAM TABLE
  // ==========================================================================
  logic [STREAM_W-1:0] close_stream;
  logic                streams_busy;
  logic                streams_wake;

  // The target takes the stream of every record as it is loaded, so that a
  // limit close finds it there too and the sequence lookup for the work
  // queue starts from a register and not from the state.
  assign close_stream = target_q;

  kz_ingest_streams u_streams (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .cfg_timeout_i               (cfg_i.timeout),
      .cmd_i                       (cmd_i),
      .power_flush_i               (power_flush_i),
      .power_stopped_i             (power_stopped_i),
      .class_streams_open_i        (open_commit),
      .class_streams_close_i       (close_now),
      .class_streams_block_i       (block_set),
      .class_streams_unblock_i     (block_clear),
      .class_streams_stream_i      (stream),
      .class_streams_close_stream_i(close_stream),
      .class_streams_head_stream_i (buf_class_head_i.stream),
      .class_streams_next_stream_i (buf_class_next_i.stream),
      .class_streams_mode_i        (plan_mode_q),
      .class_streams_window_i      (plan_window_q),
      .streams_class_open_o        (stream_open),
      .streams_class_next_seq_o    (next_seq),
      .streams_class_head_mode_o   (head_mode),
      .streams_class_next_mode_o   (next_mode),
      .streams_class_close_seq_o   (close_seq),
      .streams_class_close_mode_o  (close_mode),
      .streams_class_close_window_o(close_window),
      .streams_class_open_map_o    (open_map),
      .streams_class_pend_o        (open_pend_any),
      .streams_class_pend_late_o   (open_pend_late),
      .streams_class_pend_stream_o (pend_stream),
      .status_req_valid_i          (status_req_valid_i),
      .status_req_stream_i         (status_req_stream_i),
      .status_rsp_valid_o          (status_rsp_valid_o),
      .status_rsp_o                (status_rsp_o),
      .streams_class_busy_o        (streams_busy),
      .streams_class_wake_o        (streams_wake)
  );

  // ==========================================================================
  // WORK FOR THE BEAT PATH
  // ==========================================================================
  always_comb begin
    close_info            = '0;
    close_info.stream     = close_stream;
    close_info.mode       = close_mode;
    close_info.window     = close_window;
    close_info.seq        = close_seq;
    close_info.first_ts   = close_ctx.first_ts;
    close_info.raw_len    = close_ctx.raw_len;
    close_info.resv_pages = close_ctx.resv;
  end

  always_comb begin
    class_out_work_o        = '0;
    class_out_work_o.stream = stream;
    class_out_work_o.len    = rec_q.len;
    class_out_work_o.first  = rec_q.first;
    if (close_now) begin
      class_out_work_o.close  = 1'b1;
      class_out_work_o.stream = close_stream;
      class_out_work_o.info   = close_info;
    end else begin
      class_out_work_o.open        = (state_q == ST_RESERVE) && plan_open_q;
      class_out_work_o.info.stream = stream;
      class_out_work_o.info.mode   = plan_mode_q;
      class_out_work_o.info.window = plan_window_q;
      class_out_work_o.info.seq    = next_seq;
    end
  end

  // A limit close and an append never meet: the append needs the frame to fit.
  assign class_out_valid_o = close_now || commit;

  // ==========================================================================
  // CLOSE PACING
  // ==========================================================================
  always_comb begin
    inflight_d  = inflight_q + INFLIGHT_W'(close_now) - INFLIGHT_W'(out_class_close_done_i);
    inflight_en = close_now || out_class_close_done_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (inflight_en) begin
      inflight_q <= inflight_d;
    end
  end

  // The gap holds while the block is stopped, like every other timer
  always_comb begin
    pressure_hold_en = 1'b0;
    pressure_hold_d  = pressure_hold_q - 1'b1;
    if (out_class_close_done_i) begin
      pressure_hold_en = 1'b1;
      pressure_hold_d  = PRESSURE_W'(PRESSURE_GAP);
    end else if ((pressure_hold_q != '0) && !power_stopped_i) begin
      pressure_hold_en = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pressure_hold_q <= '0;
    end else if (pressure_hold_en) begin
      pressure_hold_q <= pressure_hold_d;
    end
  end

  // ==========================================================================
  // ANNOUNCE
  // ==========================================================================
  // Streams of dispatched records that have not started on the beat port, so
  // the announce shows the record that follows the one being sent.
  logic                                announce_ready;
  logic [$clog2(ANNOUNCE_DEPTH+1)-1:0] announce_count;

  kz_fifo #(
      .WIDTH(STREAM_W),
      .DEPTH(ANNOUNCE_DEPTH)
  ) u_announce_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (commit),
      .in_ready_o (announce_ready),
      .in_data_i  (stream),
      .out_valid_o(announce_o.valid),
      .out_ready_i(out_class_rec_start_i),
      .out_data_o (announce_o.stream),
      .count_o    (announce_count)
  );

  // ==========================================================================
  // POWER
  // ==========================================================================
  assign class_open_o = open_map != '0;
  assign class_idle_o = (state_q == ST_SELECT) && !open_pend_any && !streams_busy;

  // Flops that move with no request at the ports while the unit is idle
  assign class_wake_o = !class_idle_o || streams_wake
                      || ((pressure_hold_q != '0) && !power_stopped_i) || urgent_q
                      || resv_valid_q || drain_valid_q || check_answer_q || ts_read_q
                      || ts_capture_q;

  logic unused_rsp;
  assign unused_rsp = ^{announce_ready, announce_count, close_ctx.spare, close_ctx.wc, rec_q.last, tier_check_rsp_i.spare, tier_check_rsp_i.loc, tier_check_rsp_i.pages,
                        tier_check_rsp_i.raw_len, tier_check_rsp_i.seq, tier_evt_i.kind,                         cfg_i.ovf_drop, cfg_i.q_policy, cfg_i.hot_high, cfg_i.hot_low,
                        cfg_i.cold_base, cfg_i.cold_blocks, cfg_i.retry_limit, cfg_i.q_timeout};

endmodule
