// Migration: triggers, frame slots, cold ring allocation and eviction, swap, fault, free and requeue.
module kz_migrate
  import kz_pkg::*;
  import kz_migrate_pkg::*;
#(
    parameter int unsigned TABLE_FRAMES = FRAMES  // 2 in the ownership proof
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input kz_cfg_t                          cfg_i,
    input kz_cmd_t                          cmd_i,
    input logic          [PAGE_COUNT_W-1:0] hot_used_pages_i,
    input logic                             urgent_i,
    input logic                             drain_valid_i,
    input kz_frame_idx_t                    drain_idx_i,
    input logic                             hold_i,

    input  logic           tier_head_valid_i,
    input  kz_frame_idx_t  tier_head_i,
    output logic           tier_pop_o,
    output logic           tier_upd_valid_o,
    output kz_frame_idx_t  tier_upd_idx_o,
    output kz_tier_entry_t tier_upd_entry_o,
    output logic           tier_push_o,
    input  logic           tier_upd_ready_i,
    output logic           tier_read_valid_o,
    output kz_frame_idx_t  tier_read_idx_o,
    input  logic           tier_read_ready_i,
    input  logic           tier_read_rsp_valid_i,
    input  kz_tier_entry_t tier_read_rsp_i,
    output logic           tier_evict_valid_o,
    output kz_commit_t     tier_evict_o,
    input  logic           tier_evict_ready_i,
    input  logic           tier_evict_hit_i,
    output logic           tier_free_valid_o,
    output kz_frame_idx_t  tier_free_idx_o,
    input  logic           tier_free_ready_i,
    input  kz_tier_evt_t   tier_evt_i,

    output logic                      hot_rd_valid_o,
    output kz_hot_rd_t                hot_rd_o,
    input  logic                      hot_rd_ready_i,
    input  logic                      hot_rdata_valid_i,
    input  logic         [WORD_W-1:0] hot_rdata_i,
    output logic         [PAGE_W-1:0] hot_link_page_o,
    input  logic         [PAGE_W-1:0] hot_link_next_i,
    output logic                      hot_free_valid_o,
    output kz_hot_free_t              hot_free_o,
    input  logic                      hot_free_ready_i,

    input kz_pin_t [1:0] pins_i,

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

    output logic      power_idle_o,
    output logic      power_wake_o,
    output logic      power_free_pending_o,
    output logic      bursts_idle_o,
    output kz_count_t count_o,
    output kz_irq_t   irq_o
);

  localparam int unsigned DRAIN_SLOTS = 4;
  localparam int unsigned REQUEST_DEPTH = 4;
  localparam int unsigned FREE_DEPTH = 4;
  localparam int unsigned REQUEST_COUNT_W = $clog2(REQUEST_DEPTH + 1);
  localparam int unsigned TABLE_COUNT_W = $clog2(FRAME_SLOTS + 1);

  typedef enum logic [1:0] {
    REQUEUE_IDLE,
    REQUEUE_READ,
    REQUEUE_WRITE
  } kz_requeue_state_e;

  // Chain of a swapped frame waiting for its free
  typedef struct packed {
    kz_frame_idx_t idx;
    kz_hot_free_t  chain;
  } kz_mig_free_t;

  function automatic logic pinned(input kz_pin_t [1:0] pins, input kz_frame_idx_t idx);
    return (pins[0].valid && pins[0].idx == idx) || (pins[1].valid && pins[1].idx == idx);
  endfunction

  // ==========================================================================
  // TIER TABLE CLIENT
  // ==========================================================================
  // One request at a time goes to the table. The owner picked in a cycle is
  // locked and presented from the next cycle until its request is granted,
  // or until a pin makes the table refuse it, so the request is stable,
  // and the table's grant and the owners' wants never meet in one path. A
  // read keeps the client until its answer is registered and used, so no
  // update of another owner falls between a read and its use.
  //
  // The picked offer is copied into req_q, so the table sees a register and
  // not the slot and owner multiplexers, which would otherwise reach the
  // read port's slots through the table's arbiter. Every owner holds its
  // offer from its pick until its grant or answer, which the checker asserts,
  // so the copy never differs from the live offer while it is presented.
  logic             [4:0] want;  // indexed by kz_mig_owner_e
  kz_mig_tier_req_t [4:0] offer;
  logic                   lock_q;
  kz_mig_owner_e          owner_q;
  kz_mig_owner_e          owner_pick;
  logic                   pick;
  logic                   active;
  logic                   ack;
  logic                   read_wait_q;  // read granted, answer not yet registered
  logic                   rsp_valid_q;
  kz_tier_entry_t         rsp_q;
  kz_mig_tier_req_t       req_q;
  kz_mig_tier_req_t       req;
  logic                   lock_release;
  logic                   pin_withdraw;  // locked free or eviction refused for a pin
  logic                   pin_refused;
  logic                   evict_open_q;  // locked eviction presented unpinned
  logic                   evict_open_en;
  logic             [4:0] owned;  // locked owner, one-hot
  logic             [4:0] grant;
  logic             [4:0] op_ready;
  logic             [4:0] ack_owner;

  always_comb begin
    owner_pick = OWNER_FRONT;
    for (int i = 4; i >= 0; i--) begin
      if (want[i]) begin
        owner_pick = kz_mig_owner_e'(i);
      end
    end
  end

  assign pick = !lock_q && (want != '0);
  assign active = lock_q;
  assign req = req_q;

  assign tier_read_valid_o = active && !read_wait_q && !rsp_valid_q && (req.op == TIER_OP_READ);
  assign tier_read_idx_o = req.idx;
  assign tier_upd_valid_o = active && (req.op == TIER_OP_UPD);
  assign tier_upd_idx_o = req.idx;
  assign tier_upd_entry_o = req.entry;
  assign tier_push_o = req.push;
  assign tier_pop_o = tier_upd_valid_o && tier_upd_ready_i && req.pop;
  assign tier_evict_valid_o = active && (req.op == TIER_OP_EVICT);
  assign tier_evict_o.idx = req.idx;
  assign tier_evict_o.entry = req.entry;
  assign tier_free_valid_o = active && (req.op == TIER_OP_FREE);
  assign tier_free_idx_o = req.idx;

  // The acknowledgement is formed per owner from its own offer, not through
  // the multiplexed request, because the swap, free and take logic hangs on it.
  assign grant = owned;

  for (genvar i = 0; i < 5; i++) begin : g_ack
    assign op_ready[i] = ((offer[i].op == TIER_OP_UPD) && tier_upd_ready_i)
                      || ((offer[i].op == TIER_OP_EVICT) && tier_evict_ready_i)
                      || ((offer[i].op == TIER_OP_FREE) && tier_free_ready_i);
    assign ack_owner[i] = grant[i] && op_ready[i];
  end

  assign ack = ack_owner != '0;
  assign lock_release = ack || rsp_valid_q || pin_withdraw;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
    end else if (pick || lock_release) begin
      lock_q <= pick;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= OWNER_FRONT;
      req_q   <= '0;
    end else if (pick) begin
      owner_q <= owner_pick;
      req_q   <= offer[owner_pick];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else if (tier_read_ready_i || read_wait_q || rsp_valid_q) begin
      read_wait_q <= tier_read_valid_o && tier_read_ready_i;
      rsp_valid_q <= read_wait_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else if (read_wait_q) begin
      rsp_q <= tier_read_rsp_i;
    end
  end

  // acknowledgements by owner
  logic ack_back;
  logic ack_free;
  logic ack_requeue;
  logic ack_front;
  logic rsp_requeue;
  logic rsp_drain;
  logic rsp_front;

  assign ack_back    = ack_owner[OWNER_BACK];
  assign ack_free    = ack_owner[OWNER_FREE];
  assign ack_requeue = ack_owner[OWNER_REQUEUE];
  assign ack_front   = ack_owner[OWNER_FRONT];
  assign rsp_requeue = rsp_valid_q && (owner_q == OWNER_REQUEUE);
  assign rsp_drain   = rsp_valid_q && (owner_q == OWNER_DRAIN);
  assign rsp_front   = rsp_valid_q && (owner_q == OWNER_FRONT);

  // An owner asks again only after its request was answered or let go.
  for (genvar i = 0; i < 5; i++) begin : g_owned
    assign owned[i] = lock_q && (owner_q == kz_mig_owner_e'(i));
  end

  // A pin taken between the pick and the grant makes the table refuse a free
  // or an eviction. The client then lets the request go, so it waits with its
  // owner, which asks again once the pin is released, and the other owners
  // keep the table. An eviction runs for three cycles in the table, so once
  // it has been presented unpinned it may have started and is held to its
  // answer. With the read port's pins that cannot matter, because the table
  // grants no lookup while migration presents an unpinned request.
  assign pin_refused = pinned(pins_i, req.idx);
  assign pin_withdraw = (owned[OWNER_FREE] && pin_refused)
                     || (tier_evict_valid_o && pin_refused && !evict_open_q);
  assign evict_open_en = pick || lock_release || (tier_evict_valid_o && !evict_open_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_open_q <= 1'b0;
    end else if (evict_open_en) begin
      evict_open_q <= tier_evict_valid_o && !pin_refused && !lock_release;
    end
  end

  // ==========================================================================
  // TRIGGERS
  // ==========================================================================
  logic                    wm_q;
  logic                    wm_d;
  logic                    all_q;
  logic                    all_d;
  logic                    drain_active;
  logic                    start_ok;
  logic                    requeue_pending;

  // The watermark ends on the pages that stay once every frame taken so far
  // is freed, because frees come well after the take and the run would
  // otherwise overshoot by up to eight frames.
  logic [PAGE_COUNT_W-1:0] leaving_q;  // pages of taken frames not yet freed
  logic [PAGE_COUNT_W-1:0] leaving_d;
  logic                    leaving_en;
  logic [PAGE_COUNT_W-1:0] staying;

  assign staying = hot_used_pages_i - leaving_q;

  always_comb begin
    wm_d = wm_q;
    if (hot_used_pages_i >= cfg_i.hot_high) begin
      wm_d = 1'b1;
    end
    if (staying <= cfg_i.hot_low) begin
      wm_d = 1'b0;
    end
  end


  // A requeue given just before MIGRATE_ALL lands after it, so the command
  // also waits for requeues in progress.
  assign all_d = ((cmd_i.op == CMD_MIGRATE_ALL) || all_q) && (tier_head_valid_i || requeue_pending);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wm_q  <= 1'b0;
      all_q <= 1'b0;
    end else if ((wm_d != wm_q) || (all_d != all_q)) begin
      wm_q  <= wm_d;
      all_q <= all_d;
    end
  end

  // The watermark state as it will be after this cycle, so the take that
  // brings the pages to HOT_LOW starts no further frame.
  assign start_ok = tier_head_valid_i && (urgent_i || drain_active || ((wm_d || all_q) && !hold_i));

  // ==========================================================================
  // DRAINS
  // ==========================================================================
  // A drain request reads its entry. A HOT entry becomes a target, which
  // keeps migration running until the take of that frame. An empty hot queue
  // ends every drain.
  logic                                drain_fifo_valid;
  logic                                drain_fifo_ready;
  kz_frame_idx_t                       drain_fifo_idx;
  logic          [REQUEST_COUNT_W-1:0] drain_fifo_count;
  logic          [    DRAIN_SLOTS-1:0] target_valid_q;
  kz_frame_idx_t [    DRAIN_SLOTS-1:0] target_idx_q;
  logic          [    DRAIN_SLOTS-1:0] target_hit;
  logic          [    DRAIN_SLOTS-1:0] target_free;
  logic          [    DRAIN_SLOTS-1:0] target_set;
  logic          [    DRAIN_SLOTS-1:0] target_clear;
  logic                                target_insert;
  logic                                take_done;
  kz_frame_idx_t                       take_idx;

  kz_fifo #(
      .WIDTH(FRAME_IDX_W),
      .DEPTH(REQUEST_DEPTH)
  ) u_drain_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (drain_valid_i),
      .in_ready_o (drain_fifo_ready),
      .in_data_i  (drain_idx_i),
      .out_valid_o(drain_fifo_valid),
      .out_ready_i(rsp_drain),
      .out_data_o (drain_fifo_idx),
      .count_o    (drain_fifo_count)
  );

  assign want[OWNER_DRAIN] = drain_fifo_valid && !owned[OWNER_DRAIN];
  assign offer[OWNER_DRAIN] = '{
          owner: OWNER_DRAIN,
          op: TIER_OP_READ,
          pop: 1'b0,
          push: 1'b0,
          idx: drain_fifo_idx,
          entry: '0
      };

  assign target_insert = rsp_drain && (rsp_q.state == TIER_HOT) && !(|target_hit);

  for (genvar i = 0; i < DRAIN_SLOTS; i++) begin : g_target
    assign target_hit[i] = target_valid_q[i] && (target_idx_q[i] == drain_fifo_idx);
    assign target_free[i] = !target_valid_q[i];
    assign target_clear[i] = target_valid_q[i]
                          && (!tier_head_valid_i || (take_done && (target_idx_q[i] == take_idx)));
  end

  // first free slot takes the new target; a full set drops it
  always_comb begin
    target_set = '0;
    for (int i = DRAIN_SLOTS - 1; i >= 0; i--) begin
      if (target_free[i]) begin
        target_set    = '0;
        target_set[i] = target_insert;
      end
    end
  end

  for (genvar i = 0; i < DRAIN_SLOTS; i++) begin : g_target_q
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        target_valid_q[i] <= 1'b0;
        target_idx_q[i]   <= '0;
      end else if (target_set[i] || target_clear[i]) begin
        target_valid_q[i] <= target_set[i] && tier_head_valid_i;
        target_idx_q[i]   <= drain_fifo_idx;
      end
    end
  end

  assign drain_active = |target_valid_q;

  // ==========================================================================
  // FRAME SLOTS
  // ==========================================================================
  // Frames from their take to their swap or fault, in take order. Bursts
  // are counted per frame; a frame is finished when every page has started
  // and every burst is answered.
  kz_frame_idx_t  [  FRAME_SLOTS-1:0]                    slot_idx_q;
  kz_tier_entry_t [  FRAME_SLOTS-1:0]                    slot_entry_q;
  logic           [  FRAME_SLOTS-1:0][      BLOCK_W-1:0] slot_block_q;
  logic           [  FRAME_SLOTS-1:0][      RETRY_W-1:0] slot_retries_q;
  logic           [  FRAME_SLOTS-1:0][OUTSTANDING_W-1:0] slot_open_q;
  logic           [  FRAME_SLOTS-1:0]                    slot_issued_q;
  logic           [  FRAME_SLOTS-1:0]                    slot_failed_q;

  logic           [ FRAME_SLOT_W-1:0]                    head_ptr_q;
  logic           [ FRAME_SLOT_W-1:0]                    issue_ptr_q;
  logic           [ FRAME_SLOT_W-1:0]                    tail_ptr_q;
  logic           [TABLE_COUNT_W-1:0]                    slot_count_q;
  logic           [TABLE_COUNT_W-1:0]                    issue_count_q;  // taken, not handed on
  logic                                                  slot_push;
  logic                                                  slot_pop;
  logic                                                  frame_valid;
  logic                                                  frame_ready;
  kz_mig_frame_t                                         frame;
  logic                                                  frame_take;
  kz_tier_entry_t                                        take_entry;
  logic           [      BLOCK_W-1:0]                    take_block;

  logic                                                  axi_idle;
  logic                                                  start_valid;
  logic           [ FRAME_SLOT_W-1:0]                    start_slot;
  logic                                                  start_last;
  logic                                                  skip_valid;
  logic                                                  resp_valid;
  logic           [ FRAME_SLOT_W-1:0]                    resp_slot;
  logic                                                  resp_ok;
  logic                                                  resp_retry;

  assign resp_retry = slot_retries_q[resp_slot] < cfg_i.retry_limit;

  for (genvar s = 0; s < FRAME_SLOTS; s++) begin : g_slot
    logic                     push_here;
    logic                     start_here;
    logic                     resp_here;
    logic                     retry_here;
    logic                     skip_here;
    logic [OUTSTANDING_W-1:0] open_d;

    assign skip_here = skip_valid && (start_slot == FRAME_SLOT_W'(s));

    assign push_here = slot_push && (tail_ptr_q == FRAME_SLOT_W'(s));
    assign start_here = start_valid && (start_slot == FRAME_SLOT_W'(s));
    assign resp_here = resp_valid && (resp_slot == FRAME_SLOT_W'(s));
    assign retry_here = resp_here && !resp_ok && resp_retry;
    assign open_d     = slot_open_q[s] + OUTSTANDING_W'(start_here)
                      - OUTSTANDING_W'(resp_here && !retry_here);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_idx_q[s]   <= '0;
        slot_entry_q[s] <= '0;
        slot_block_q[s] <= '0;
      end else if (push_here) begin
        slot_idx_q[s]   <= take_idx;
        slot_entry_q[s] <= take_entry;
        slot_block_q[s] <= take_block;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_retries_q[s] <= '0;
      end else if (push_here || retry_here) begin
        slot_retries_q[s] <= push_here ? '0 : slot_retries_q[s] + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_open_q[s] <= '0;
      end else if (push_here || start_here || resp_here) begin
        slot_open_q[s] <= push_here ? '0 : open_d;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_issued_q[s] <= 1'b0;
        slot_failed_q[s] <= 1'b0;
      end else if (push_here || (start_here && start_last) || skip_here || (resp_here && !resp_ok)) begin
        slot_issued_q[s] <= !push_here && (slot_issued_q[s] || (start_here && start_last)
                                           || skip_here);
        slot_failed_q[s] <= !push_here && (slot_failed_q[s] || (resp_here && !resp_ok
                                                                && !resp_retry));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_ptr_q <= '0;
    end else if (slot_pop) begin
      head_ptr_q <= head_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_ptr_q <= '0;
    end else if (slot_push) begin
      tail_ptr_q <= tail_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_ptr_q <= '0;
    end else if (frame_take) begin
      issue_ptr_q <= issue_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q <= '0;
    end else if (slot_push != slot_pop) begin
      slot_count_q <= slot_push ? slot_count_q + 1'b1 : slot_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_count_q <= '0;
    end else if (slot_push != frame_take) begin
      issue_count_q <= slot_push ? issue_count_q + 1'b1 : issue_count_q - 1'b1;
    end
  end

  assign frame_valid      = issue_count_q != '0;
  assign frame_take       = frame_valid && frame_ready;
  assign frame.slot       = issue_ptr_q;
  assign frame.first_page = slot_entry_q[issue_ptr_q].loc[PAGE_W-1:0];
  assign frame.pages      = slot_entry_q[issue_ptr_q].pages;
  assign frame.block      = slot_block_q[issue_ptr_q];

  // ==========================================================================
  // BURST ENGINE
  // ==========================================================================
  kz_migrate_axi u_axi (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cold_base_i      (cfg_i.cold_base),
      .frame_valid_i    (frame_valid),
      .frame_i          (frame),
      .frame_ready_o    (frame_ready),
      .start_valid_o    (start_valid),
      .start_slot_o     (start_slot),
      .start_last_o     (start_last),
      .slot_failed_i    (slot_failed_q),
      .skip_valid_o     (skip_valid),
      .resp_valid_o     (resp_valid),
      .resp_slot_o      (resp_slot),
      .resp_ok_o        (resp_ok),
      .resp_retry_i     (resp_retry),
      .hot_rd_valid_o   (hot_rd_valid_o),
      .hot_rd_o         (hot_rd_o),
      .hot_rd_ready_i   (hot_rd_ready_i),
      .hot_rdata_valid_i(hot_rdata_valid_i),
      .hot_rdata_i      (hot_rdata_i),
      .hot_link_page_o  (hot_link_page_o),
      .hot_link_next_i  (hot_link_next_i),
      .m_axi_awid_o     (m_axi_awid_o),
      .m_axi_awaddr_o   (m_axi_awaddr_o),
      .m_axi_awlen_o    (m_axi_awlen_o),
      .m_axi_awsize_o   (m_axi_awsize_o),
      .m_axi_awburst_o  (m_axi_awburst_o),
      .m_axi_awvalid_o  (m_axi_awvalid_o),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_wdata_o    (m_axi_wdata_o),
      .m_axi_wstrb_o    (m_axi_wstrb_o),
      .m_axi_wlast_o    (m_axi_wlast_o),
      .m_axi_wvalid_o   (m_axi_wvalid_o),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_bid_i      (m_axi_bid_i),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (m_axi_bready_o),
      .bursts_idle_o    (bursts_idle_o),
      .idle_o           (axi_idle)
  );

  // ==========================================================================
  // SWAP AND FAULT
  // ==========================================================================
  // The oldest frame finishes first, so frames join the allocation list in
  // allocation order. A good frame goes COLD at its first block and keeps its
  // page count as the block count.
  logic           head_done;
  logic           head_failed;
  kz_tier_entry_t head_entry;
  kz_tier_entry_t back_entry;
  logic           list_room;
  logic           free_room;
  logic           swap_done;
  logic           fault_done;

  assign head_entry = slot_entry_q[head_ptr_q];
  assign head_failed = slot_failed_q[head_ptr_q];
  assign head_done   = (slot_count_q != '0) && slot_issued_q[head_ptr_q]
                    && (slot_open_q[head_ptr_q] == '0);

  always_comb begin
    back_entry = head_entry;
    if (head_failed) begin
      back_entry.state = TIER_FAULTED;
    end else begin
      back_entry.state = TIER_COLD;
      back_entry.loc   = slot_block_q[head_ptr_q];
    end
  end

  assign want[OWNER_BACK]  = head_done && (head_failed || (list_room && free_room))
                          && !owned[OWNER_BACK];
  assign offer[OWNER_BACK] = '{
          owner: OWNER_BACK,
          op: TIER_OP_UPD,
          pop: 1'b0,
          push: 1'b0,
          idx: slot_idx_q[head_ptr_q],
          entry: back_entry
      };

  assign slot_pop = ack_back;
  assign swap_done = ack_back && !head_failed;
  assign fault_done = ack_back && head_failed;

  // ==========================================================================
  // FREE
  // ==========================================================================
  // The hot pages of a swapped frame go back as one chain once no pin holds
  // the frame. Chains wait in slots, not in swap order, so a pin holds back
  // the free of its own frame alone. The read port pins at most two frames,
  // which leaves two slots to the others. The table compares the pins again
  // when it grants.
  localparam int unsigned FREE_SLOT_W = $clog2(FREE_DEPTH);

  kz_mig_free_t                    free_in;
  kz_mig_free_t  [ FREE_DEPTH-1:0] free_slot_q;
  logic          [ FREE_DEPTH-1:0] free_held_q;
  logic          [ FREE_DEPTH-1:0] free_open;  // held and not pinned
  logic          [FREE_SLOT_W-1:0] free_put;  // first empty slot
  logic          [FREE_SLOT_W-1:0] free_pick;  // first open slot
  logic          [FREE_SLOT_W-1:0] free_sel_q;  // slot of the free offered to the table
  logic          [FREE_SLOT_W-1:0] free_sel;
  kz_frame_idx_t                   free_chosen_idx;
  kz_hot_free_t                    free_granted;
  kz_hot_loc_t                     head_loc;

  assign head_loc                 = kz_hot_loc_t'(head_entry.loc);
  assign free_in.idx              = slot_idx_q[head_ptr_q];
  assign free_in.chain.first_page = head_loc.first_page;
  assign free_in.chain.last_page  = head_loc.last_page;
  assign free_in.chain.pages      = head_entry.pages;

  for (genvar i = 0; i < FREE_DEPTH; i++) begin : g_free_open
    assign free_open[i] = free_held_q[i] && !pinned(pins_i, free_slot_q[i].idx);
  end

  always_comb begin
    free_put  = '0;
    free_pick = '0;
    for (int i = FREE_DEPTH - 1; i >= 0; i--) begin
      if (!free_held_q[i]) begin
        free_put = FREE_SLOT_W'(i);
      end
      if (free_open[i]) begin
        free_pick = FREE_SLOT_W'(i);
      end
    end
  end

  assign free_room = free_held_q != '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_held_q <= '0;
    end else if (swap_done || ack_free) begin
      for (int i = 0; i < FREE_DEPTH; i++) begin
        if (swap_done && free_put == FREE_SLOT_W'(i)) begin
          free_held_q[i] <= 1'b1;
        end else if (ack_free && free_sel_q == FREE_SLOT_W'(i)) begin
          free_held_q[i] <= 1'b0;
        end
      end
    end
  end

  for (genvar i = 0; i < FREE_DEPTH; i++) begin : g_free_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        free_slot_q[i] <= '0;
      end else if (swap_done && free_put == FREE_SLOT_W'(i)) begin
        free_slot_q[i] <= free_in;
      end
    end
  end

  // The slot is taken at the pick and held while the client is locked on the
  // free, so the offer stays put until its grant.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_sel_q <= '0;
    end else if (want[OWNER_FREE]) begin
      free_sel_q <= free_pick;
    end
  end

  assign free_sel = owned[OWNER_FREE] ? free_sel_q : free_pick;
  assign free_chosen_idx = free_slot_q[free_sel].idx;
  assign free_granted = free_slot_q[free_sel_q].chain;

  assign want[OWNER_FREE] = (free_open != '0) && hot_free_ready_i && !owned[OWNER_FREE];
  assign offer[OWNER_FREE] = '{
          owner: OWNER_FREE,
          op: TIER_OP_FREE,
          pop: 1'b0,
          push: 1'b0,
          idx: free_chosen_idx,
          entry: '0
      };

  assign hot_free_valid_o = ack_free;
  assign hot_free_o = free_granted;

  // ==========================================================================
  // REQUEUE
  // ==========================================================================
  // Only a FAULTED entry is queued again. No other unit writes a FAULTED
  // entry, so the read and the write need not be one step.
  logic                                    requeue_fifo_valid;
  logic                                    requeue_fifo_ready;
  kz_frame_idx_t                           requeue_fifo_idx;
  logic              [REQUEST_COUNT_W-1:0] requeue_fifo_count;
  kz_requeue_state_e                       requeue_state_q;
  kz_requeue_state_e                       requeue_state_d;
  kz_tier_entry_t                          requeue_entry_q;
  logic                                    requeue_done;

  kz_fifo #(
      .WIDTH(FRAME_IDX_W),
      .DEPTH(REQUEST_DEPTH)
  ) u_requeue_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_i.op == CMD_REQUEUE),
      .in_ready_o (requeue_fifo_ready),
      .in_data_i  (cmd_i.arg),
      .out_valid_o(requeue_fifo_valid),
      .out_ready_i(requeue_done),
      .out_data_o (requeue_fifo_idx),
      .count_o    (requeue_fifo_count)
  );

  always_comb begin
    requeue_state_d = requeue_state_q;
    requeue_done    = 1'b0;
    unique case (requeue_state_q)
      REQUEUE_IDLE: begin
        if (requeue_fifo_valid) begin
          requeue_state_d = REQUEUE_READ;
        end
      end
      REQUEUE_READ: begin
        if (rsp_requeue && (rsp_q.state == TIER_FAULTED)) begin
          requeue_state_d = REQUEUE_WRITE;
        end else if (rsp_requeue) begin
          requeue_done    = 1'b1;
          requeue_state_d = REQUEUE_IDLE;
        end
      end
      REQUEUE_WRITE: begin
        if (ack_requeue) begin
          requeue_done    = 1'b1;
          requeue_state_d = REQUEUE_IDLE;
        end
      end
      default: begin
        requeue_state_d = REQUEUE_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requeue_state_q <= REQUEUE_IDLE;
    end else if (requeue_state_d != requeue_state_q) begin
      requeue_state_q <= requeue_state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requeue_entry_q <= '0;
    end else if (rsp_requeue) begin
      requeue_entry_q       <= rsp_q;
      requeue_entry_q.state <= TIER_HOT;
    end
  end

  assign requeue_pending = requeue_fifo_valid || (cmd_i.op == CMD_REQUEUE);

  assign want[OWNER_REQUEUE] = (requeue_state_q != REQUEUE_IDLE) && !owned[OWNER_REQUEUE];
  assign offer[OWNER_REQUEUE] = '{
          owner: OWNER_REQUEUE,
          op: (requeue_state_q == REQUEUE_WRITE) ? TIER_OP_UPD : TIER_OP_READ,
          pop: 1'b0,
          push: requeue_state_q == REQUEUE_WRITE,
          idx: requeue_fifo_idx,
          entry: requeue_entry_q
      };

  // ==========================================================================
  // FRONT: HEAD, ALLOCATION, EVICTION, TAKE
  // ==========================================================================
  logic                              list_idle;
  logic                              list_head_valid;
  logic                              list_head_moved;
  kz_frame_idx_t                     list_head;
  logic                              evict_done;
  kz_frame_idx_t                     victim_idx;
  logic                              front_idle;
  logic                              front_start;
  logic          [BLOCK_COUNT_W-1:0] cold_blocks;

  assign cold_blocks = cfg_i.cold_blocks;
  assign front_start = start_ok && (slot_count_q != TABLE_COUNT_W'(FRAME_SLOTS));

  kz_migrate_ring u_ring (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cold_blocks_i    (cold_blocks),
      .pins_i           (pins_i),
      .start_i          (front_start),
      .head_idx_i       (tier_head_i),
      .slots_empty_i    (slot_count_q == '0),
      .oldest_block_i   (slot_block_q[head_ptr_q]),
      .want_o           (want[OWNER_FRONT]),
      .offer_o          (offer[OWNER_FRONT]),
      .owned_i          (owned[OWNER_FRONT]),
      .ack_i            (ack_front),
      .rsp_i            (rsp_front),
      .rsp_entry_i      (rsp_q),
      .evict_hit_i      (tier_evict_hit_i),
      .list_idle_i      (list_idle),
      .list_head_valid_i(list_head_valid),
      .list_head_i      (list_head),
      .list_room_i      (list_room),
      .list_head_moved_i(list_head_moved),
      .take_o           (take_done),
      .take_idx_o       (take_idx),
      .take_entry_o     (take_entry),
      .take_block_o     (take_block),
      .evict_o          (evict_done),
      .victim_idx_o     (victim_idx),
      .idle_o           (front_idle)
  );

  assign slot_push = take_done;

  // ==========================================================================
  // ALLOCATION LIST
  // ==========================================================================
  kz_migrate_list #(
      .TABLE_FRAMES(TABLE_FRAMES)
  ) u_list (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_valid_i  (swap_done),
      .link_idx_i    (slot_idx_q[head_ptr_q]),
      .unlink_valid_i(evict_done),
      .unlink_idx_i  (victim_idx),
      .evt_i         (tier_evt_i),
      .room_o        (list_room),
      .head_valid_o  (list_head_valid),
      .head_o        (list_head),
      .head_moved_o  (list_head_moved),
      .idle_o        (list_idle)
  );

  // ==========================================================================
  // PAGES ON THEIR WAY OUT
  // ==========================================================================
  // The take, the fault and the free are grants of different owners, so at
  // most one comes in a cycle. Each sum is formed ahead of its grant, and the
  // grants pick one through an AND-OR instead of a multiplexer. Synthesis
  // otherwise folds the three sums into one adder behind an operand
  // multiplexer, which puts the late grants in front of the carry chain.
  logic [PAGE_COUNT_W-1:0] leaving_take;
  logic [PAGE_COUNT_W-1:0] leaving_fault;
  logic [PAGE_COUNT_W-1:0] leaving_free;

  assign leaving_take = leaving_q + PAGE_COUNT_W'(take_entry.pages);
  assign leaving_fault = leaving_q - PAGE_COUNT_W'(head_entry.pages);
  assign leaving_free = leaving_q - PAGE_COUNT_W'(free_granted.pages);
  assign leaving_en = take_done || fault_done || hot_free_valid_o;

  assign leaving_d = ({PAGE_COUNT_W{take_done}} & leaving_take)
                   | ({PAGE_COUNT_W{fault_done}} & leaving_fault)
                   | ({PAGE_COUNT_W{hot_free_valid_o}} & leaving_free);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaving_q <= '0;
    end else if (leaving_en) begin
      leaving_q <= leaving_d;
    end
  end

  // ==========================================================================
  // EVENTS AND POWER
  // ==========================================================================
  kz_count_t count_d;
  kz_irq_t   irq_d;
  logic      event_en;

  always_comb begin
    count_d                = '0;
    count_d.frame_migrated = swap_done;
    count_d.mig_retry      = resp_valid && !resp_ok && resp_retry;
    count_d.mig_fault      = fault_done;
    count_d.eviction       = evict_done;
    irq_d                  = '0;
    irq_d.mig_fault        = fault_done;
    irq_d.eviction         = evict_done;
    irq_d.cfg_error        = (cmd_i.op == CMD_REQUEUE) && !requeue_fifo_ready;
  end

  assign event_en = (count_d != '0) || (count_o != '0) || (irq_d != '0) || (irq_o != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_o <= '0;
      irq_o   <= '0;
    end else if (event_en) begin
      count_o <= count_d;
      irq_o   <= irq_d;
    end
  end

  assign power_idle_o = front_idle && !start_ok && (slot_count_q == '0) && axi_idle
                     && list_idle && (free_held_q == '0) && !requeue_fifo_valid
                     && !drain_fifo_valid
                     && (requeue_state_q == REQUEUE_IDLE) && !lock_q;

  // State that moves while the unit is idle: a watermark or MIGRATE_ALL
  // change, a drain target left by an emptied queue, and the event pulses.
  assign power_wake_o = (wm_d != wm_q) || (all_d != all_q) || drain_active || (count_o != '0)
                     || (irq_o != '0);

  // The hot tier wakes on a chain waiting for its free rather than on the
  // free itself, which comes late through the table's grant.
  assign power_free_pending_o = free_held_q != '0;

  logic unused_migrate;
  assign unused_migrate = ^{drain_fifo_count, drain_fifo_ready, requeue_fifo_count,
                            requeue_fifo_ready, tier_read_rsp_valid_i, req.owner,
                            head_loc.pad, cfg_i.ovf_drop, cfg_i.q_policy, cfg_i.frame_limit,
                            cfg_i.timeout, cfg_i.q_timeout};

endmodule
