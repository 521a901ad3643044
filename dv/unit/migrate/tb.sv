module tb;
  import kz_pkg::*;

  localparam time CLK_PERIOD = 10ns;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned QUIET_LIMIT = 200_000;
  localparam int unsigned STREAMS_USED = 12;

  // A swapped frame that no pin holds must be freed within this many cycles
  // in which the unit asks the table for nothing. A busy client leaves gaps
  // of a few cycles per request (a read waits two cycles for its answer).
  localparam int unsigned FREE_IDLE_LIMIT = 64;
  localparam int unsigned PIN_ORDER_LIMIT = 3000;  // MIGRATE_ALL to the last free behind the pin
  localparam int unsigned PIN_ORDER_HOLD = 2000;  // pin kept past that point
  localparam int unsigned PICK_HOLD = 400;  // pin on a free caught waiting for the table
  localparam int unsigned LET_GO_CYCLES = 4;  // a pinned free or eviction may stay presented this long
  localparam int unsigned FREE_AFTER_RELEASE = 64;
  localparam int unsigned PICK_ROUND_LIMIT = 20_000;
  localparam int unsigned EVICT_HOLD = 400;  // pin on an eviction caught as it is presented
  localparam int unsigned EVICT_AFTER_RELEASE = 64;
  localparam int unsigned SERVE_LIMIT = 64;  // wait of another frame under that pin that must see progress
  localparam int unsigned EVICT_ROUNDS = 10;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // DEVICES
  // ==========================================================================
  kz_cfg_t                            cfg;
  kz_cmd_t                            cmd;
  logic                               urgent;
  logic                               drain_valid;
  kz_frame_idx_t                      drain_idx;
  logic                               hold;
  kz_pin_t            [1:0]           pins;

  // frame builder side, driven by the testbench
  logic                               resv_valid;
  logic               [FRAME_PAGES_W-1:0] resv_pages;
  logic               [ PAGE_COUNT_W-1:0] avail_pages;
  logic               [ PAGE_COUNT_W-1:0] used_pages;
  logic               [ PAGE_COUNT_W-1:0] resv_count;
  logic                               alloc_valid;
  logic                               alloc_has_prev;
  logic               [       PAGE_W-1:0] alloc_prev;
  logic                               alloc_ready;
  logic               [       PAGE_W-1:0] alloc_page;
  logic                               wr_valid;
  kz_hot_wr_t                         wr;
  logic                               commit_valid;
  kz_commit_t                         commit;
  logic                               commit_ready;
  logic                               dir_valid;
  kz_frame_idx_t                      dir_idx;
  logic                               dir_rsp_valid;
  kz_tier_entry_t                     dir_rsp;

  // migration wiring
  logic                               init_done;
  logic                               head_valid;
  kz_frame_idx_t                      head_idx;
  logic                               pop;
  logic                               upd_valid;
  kz_frame_idx_t                      upd_idx;
  kz_tier_entry_t                     upd_entry;
  logic                               push;
  logic                               upd_ready;
  logic                               read_valid;
  kz_frame_idx_t                      read_idx;
  logic                               read_ready;
  logic                               read_rsp_valid;
  kz_tier_entry_t                     read_rsp;
  logic                               evict_valid;
  kz_commit_t                         evict;
  logic                               evict_ready;
  logic                               evict_hit;
  logic                               tfree_valid;
  kz_frame_idx_t                      tfree_idx;
  logic                               tfree_ready;
  kz_tier_evt_t                       evt;
  logic                               mrd_valid;
  kz_hot_rd_t                         mrd;
  logic                               mrd_ready;
  logic                               mrdata_valid;
  logic               [       WORD_W-1:0] mrdata;
  logic               [       PAGE_W-1:0] mlink_page;
  logic               [       PAGE_W-1:0] mlink_next;
  logic                               hfree_valid;
  kz_hot_free_t                       hfree;
  logic                               hfree_ready;
  logic                               power_idle;
  logic                               bursts_idle;
  kz_count_t                          count;
  kz_irq_t                            irq;
  logic                               check_ready;
  logic                               check_rsp_valid;
  kz_tier_entry_t                     check_rsp;
  logic                               hotq_nonempty;
  logic                               lookup_ready;
  logic                               lookup_rsp_valid;
  kz_tier_entry_t                     lookup_rsp;
  logic                               decomp_rd_ready;
  logic                               decomp_rdata_valid;
  logic               [       WORD_W-1:0] decomp_rdata;
  logic               [       PAGE_W-1:0] decomp_link_next;

  // master port
  logic [  M_ID_W-1:0] awid;
  logic [M_ADDR_W-1:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic                awvalid;
  logic                awready;
  logic [M_DATA_W-1:0] wdata;
  logic [M_STRB_W-1:0] wstrb;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  logic [  M_ID_W-1:0] bid;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;

  kz_hot u_hot (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .resv_valid_i         (resv_valid),
      .resv_pages_i         (resv_pages),
      .avail_pages_o        (avail_pages),
      .release_valid_i      (1'b0),
      .release_pages_i      ('0),
      .used_pages_o         (used_pages),
      .resv_pages_o         (resv_count),
      .alloc_valid_i        (alloc_valid),
      .alloc_has_prev_i     (alloc_has_prev),
      .alloc_prev_i         (alloc_prev),
      .alloc_ready_o        (alloc_ready),
      .alloc_page_o         (alloc_page),
      .wr_valid_i           (wr_valid),
      .wr_i                 (wr),
      .decomp_rd_valid_i    (1'b0),
      .decomp_rd_i          ('0),
      .decomp_rd_ready_o    (decomp_rd_ready),
      .decomp_rdata_valid_o (decomp_rdata_valid),
      .decomp_rdata_o       (decomp_rdata),
      .decomp_link_page_i   ('0),
      .decomp_link_next_o   (decomp_link_next),
      .migrate_rd_valid_i   (mrd_valid),
      .migrate_rd_i         (mrd),
      .migrate_rd_ready_o   (mrd_ready),
      .migrate_rdata_valid_o(mrdata_valid),
      .migrate_rdata_o      (mrdata),
      .migrate_link_page_i  (mlink_page),
      .migrate_link_next_o  (mlink_next),
      .free_valid_i         (hfree_valid),
      .free_i               (hfree),
      .free_ready_o         (hfree_ready)
  );

  kz_tier u_tier (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .init_done_o             (init_done),
      .commit_valid_i          (commit_valid),
      .commit_i                (commit),
      .commit_ready_o          (commit_ready),
      .check_valid_i           (1'b0),
      .check_idx_i             ('0),
      .check_ready_o           (check_ready),
      .check_rsp_valid_o       (check_rsp_valid),
      .check_rsp_o             (check_rsp),
      .hotq_nonempty_o         (hotq_nonempty),
      .lookup_valid_i          (1'b0),
      .lookup_i                ('0),
      .lookup_ready_o          (lookup_ready),
      .lookup_rsp_valid_o      (lookup_rsp_valid),
      .lookup_rsp_o            (lookup_rsp),
      .pins_i                  (pins),
      .dir_valid_i             (dir_valid),
      .dir_idx_i               (dir_idx),
      .dir_rsp_valid_o         (dir_rsp_valid),
      .dir_rsp_o               (dir_rsp),
      .migrate_head_valid_o    (head_valid),
      .migrate_head_o          (head_idx),
      .migrate_pop_i           (pop),
      .migrate_upd_valid_i     (upd_valid),
      .migrate_upd_idx_i       (upd_idx),
      .migrate_upd_entry_i     (upd_entry),
      .migrate_upd_ready_o     (upd_ready),
      .migrate_push_i          (push),
      .migrate_read_valid_i    (read_valid),
      .migrate_read_idx_i      (read_idx),
      .migrate_read_ready_o    (read_ready),
      .migrate_read_rsp_valid_o(read_rsp_valid),
      .migrate_read_rsp_o      (read_rsp),
      .migrate_evict_valid_i   (evict_valid),
      .migrate_evict_i         (evict),
      .migrate_evict_ready_o   (evict_ready),
      .migrate_evict_hit_o     (evict_hit),
      .migrate_free_valid_i    (tfree_valid),
      .migrate_free_idx_i      (tfree_idx),
      .migrate_free_ready_o    (tfree_ready),
      .evt_o                   (evt)
  );

  kz_migrate u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .cfg_i                (cfg),
      .cmd_i                (cmd),
      .hot_used_pages_i     (used_pages),
      .urgent_i             (urgent),
      .drain_valid_i        (drain_valid),
      .drain_idx_i          (drain_idx),
      .hold_i               (hold),
      .tier_head_valid_i    (head_valid),
      .tier_head_i          (head_idx),
      .tier_pop_o           (pop),
      .tier_upd_valid_o     (upd_valid),
      .tier_upd_idx_o       (upd_idx),
      .tier_upd_entry_o     (upd_entry),
      .tier_push_o          (push),
      .tier_upd_ready_i     (upd_ready),
      .tier_read_valid_o    (read_valid),
      .tier_read_idx_o      (read_idx),
      .tier_read_ready_i    (read_ready),
      .tier_read_rsp_valid_i(read_rsp_valid),
      .tier_read_rsp_i      (read_rsp),
      .tier_evict_valid_o   (evict_valid),
      .tier_evict_o         (evict),
      .tier_evict_ready_i   (evict_ready),
      .tier_evict_hit_i     (evict_hit),
      .tier_free_valid_o    (tfree_valid),
      .tier_free_idx_o      (tfree_idx),
      .tier_free_ready_i    (tfree_ready),
      .tier_evt_i           (evt),
      .hot_rd_valid_o       (mrd_valid),
      .hot_rd_o             (mrd),
      .hot_rd_ready_i       (mrd_ready),
      .hot_rdata_valid_i    (mrdata_valid),
      .hot_rdata_i          (mrdata),
      .hot_link_page_o      (mlink_page),
      .hot_link_next_i      (mlink_next),
      .hot_free_valid_o     (hfree_valid),
      .hot_free_o           (hfree),
      .hot_free_ready_i     (hfree_ready),
      .pins_i               (pins),
      .m_axi_awid_o         (awid),
      .m_axi_awaddr_o       (awaddr),
      .m_axi_awlen_o        (awlen),
      .m_axi_awsize_o       (awsize),
      .m_axi_awburst_o      (awburst),
      .m_axi_awvalid_o      (awvalid),
      .m_axi_awready_i      (awready),
      .m_axi_wdata_o        (wdata),
      .m_axi_wstrb_o        (wstrb),
      .m_axi_wlast_o        (wlast),
      .m_axi_wvalid_o       (wvalid),
      .m_axi_wready_i       (wready),
      .m_axi_bid_i          (bid),
      .m_axi_bresp_i        (bresp),
      .m_axi_bvalid_i       (bvalid),
      .m_axi_bready_o       (bready),
      .power_idle_o         (power_idle),
      .bursts_idle_o        (bursts_idle),
      .count_o              (count),
      .irq_o                (irq)
  );

  // ==========================================================================
  // MODEL
  // ==========================================================================
  int unsigned errors;
  int unsigned checks;

  function automatic void fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endfunction

  function automatic void expect_true(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  class frame_c;
    int unsigned    key;
    kz_frame_idx_t  idx;
    logic [SEQ_W-1:0] seq;
    int unsigned    bytes;  // header and payload
    int unsigned    pages;
    int unsigned    page_ids[$];
    byte unsigned   data[$];  // every word written, up to the last word of the frame
    kz_tier_entry_t entry;  // as committed
    kz_tier_state_e state;
    int unsigned    block;
    int unsigned    started;
    int unsigned    outstanding;
    int unsigned    retries;
    bit             failed;
    bit             pinned_after_swap;
    bit             evict_blocked;  // needed by the ring while pinned
    int unsigned    migrations;
    bit             freed;
    longint unsigned swap_cycle;
    int unsigned    free_idle;  // cycles unpinned with the client idle since the swap
    bit             free_late;
  endclass

  class burst_c;
    frame_c      frame;
    int unsigned page;
    int unsigned beat;
    int unsigned addr;
    int unsigned beats;
    byte unsigned last_strb;  // strobe of the frame's last beat, on its last page only
    bit          retry;
  endclass

  frame_c          pending_commits [$];  // in commit order, taken at the handshake
  frame_c          last_built;
  kz_pin_t [1:0]   pins_d1;
  kz_pin_t [1:0]   pins_d2;
  kz_pin_t [1:0]   pins_grant;
  frame_c          at_idx          [FRAMES];
  frame_c          queue_m         [$];  // hot queue
  frame_c          flight_m        [$];  // taken, not yet COLD or FAULTED
  frame_c          cold_m          [$];  // allocation list
  frame_c          unfreed_m       [$];  // swapped, pages not yet freed
  frame_c          freed_m         [$];
  burst_c          new_bursts      [$];
  burst_c          retry_bursts    [$];
  burst_c          aw_m            [$];  // AW taken, W beats pending
  burst_c          b_m             [$];  // waiting for B
  longint unsigned b_due           [$];
  logic [1:0]      b_resp          [$];
  byte unsigned    cold_mem        [int unsigned];
  int unsigned     ring_ptr;
  int unsigned     next_key;
  logic [SEQ_W-1:0] next_seq       [STREAMS];

  // totals of the model and of the counter pulses
  int unsigned     model_migrated;
  int unsigned     model_retries;
  int unsigned     model_faults;
  int unsigned     model_evictions;
  int unsigned     seen_migrated;
  int unsigned     seen_retries;
  int unsigned     seen_faults;
  int unsigned     seen_evictions;
  int unsigned     seen_irq_fault;
  int unsigned     seen_irq_evict;
  longint unsigned requeue_cycle;  // last cycle in which a REQUEUE reached the unit
  kz_frame_idx_t   requeue_idx;
  kz_frame_idx_t   refused_idx[$];  // argument of each REQUEUE answered by CFG_ERROR
  int unsigned     requeues_seen;
  int unsigned     takes;
  int unsigned     frees;
  int unsigned     frees_waited;
  int unsigned     free_idle_max;
  int unsigned     evictions_waited;
  int unsigned     requeues;
  int unsigned     open_bursts;
  int unsigned     max_open_bursts;
  int unsigned     aw_count;
  int unsigned     w_beats;
  int unsigned     wrapped_frames;
  bit              w_measure;
  int unsigned     w_measured;
  longint unsigned w_first;
  longint unsigned w_last;

  // slave knobs
  int unsigned     aw_ready_percent;
  int unsigned     w_ready_percent;
  int unsigned     b_latency_min;
  int unsigned     b_latency_max;
  bit              fail_block     [int unsigned];  // address of a block that always fails
  int unsigned     fail_next;  // bursts still to fail by count
  int unsigned     pin_percent;
  int unsigned     pin_hold_max;
  bit              pin_head_of_list;
  kz_pin_t         pin_hold        [2];  // set by a directed case, kept while valid

  // free caught waiting for the table, then pinned on pins[1]
  typedef enum {
    PICK_IDLE,
    PICK_PINNED,
    PICK_RELEASED
  } pick_state_e;

  bit              pick_catch;
  pick_state_e     pick_state;
  frame_c          pick_frame;
  longint unsigned pick_cycle;
  longint unsigned pick_release_cycle;
  bit              pick_pending;  // other frames in flight or waiting for their free
  int unsigned     pick_served;  // swaps and frees of other frames under the pin
  int unsigned     pick_run;  // cycles the pinned free stayed presented
  int unsigned     picks;
  int unsigned     picks_reached;

  // eviction caught in its first presented cycle, then pinned on pins[1]
  typedef enum {
    EVICT_IDLE,
    EVICT_PINNED,
    EVICT_RELEASED
  } evict_state_e;

  bit              evict_catch;
  logic            evict_armed;  // catch the next eviction presented
  logic            evict_valid_q;
  logic            evict_catch_now;
  evict_state_e    evict_state;
  frame_c          evict_frame;
  longint unsigned evict_cycle;  // first cycle presented, pinned from this cycle
  longint unsigned evict_release_cycle;
  bit              evict_waiting;  // another frame waited on the table under the pin
  longint unsigned evict_wait_cycle;  // from this cycle
  bit              evict_asked;  // presented again after the release
  int unsigned     evict_served;  // swaps and frees of other frames under the pin
  int unsigned     evict_served_total;
  int unsigned     evict_run;  // cycles the pinned eviction stayed presented
  longint unsigned evict_done_max;  // release to eviction, in cycles
  int unsigned     evicts_caught;
  int unsigned     evicts_reached;

  function automatic int unsigned cold_base_addr();
    return int'(cfg.cold_base) << 8;
  endfunction

  function automatic bit is_pinned(input kz_frame_idx_t idx);
    return (pins[0].valid && pins[0].idx == idx) || (pins[1].valid && pins[1].idx == idx);
  endfunction

  // Blocks the ring pointer passes over for a frame of the given pages
  function automatic void ring_region(input int unsigned frame_pages, output int unsigned first,
                                      output bit wraps, output int unsigned region[$]);
    int unsigned blocks;
    blocks = cfg.cold_blocks;
    region.delete();
    wraps = ring_ptr + frame_pages > blocks;
    first = wraps ? 0 : ring_ptr;
    if (wraps) for (int unsigned b = ring_ptr; b < blocks; b++) region.push_back(b);
    for (int unsigned b = first; b < first + frame_pages; b++) region.push_back(b);
  endfunction

  function automatic bit overlaps(input frame_c f, input int unsigned region[$]);
    foreach (region[i]) begin
      if (region[i] >= f.block && region[i] < f.block + f.pages) return 1;
    end
    return 0;
  endfunction

  function automatic int cold_index(input frame_c f);
    foreach (cold_m[i]) if (cold_m[i] == f) return i;
    return -1;
  endfunction

  // ==========================================================================
  // COLD MEMORY
  // ==========================================================================
  bit aw_ready_q;
  bit w_ready_q;
  bit b_shown;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      aw_ready_q = 0;
      w_ready_q = 0;
      b_shown = 0;
    end else begin
      // AW
      if (awvalid && awready) begin
        burst_c b;
        bit     from_retry;
        aw_count++;
        checks++;
        if (awid != '0 || awsize != 3'd3 || awburst != AXI_BURST_INCR) begin
          fail($sformatf("AW id %0d size %0d burst %0d", awid, awsize, awburst));
        end
        if (awaddr[7:0] != '0) fail($sformatf("AW address 0x%08h not 256-byte aligned", awaddr));
        if (int'(awaddr[11:0]) + 8 * (int'(awlen) + 1) > 4096) begin
          fail($sformatf("AW 0x%08h length %0d crosses 4 KiB", awaddr, awlen));
        end
        // pages of a frame that failed past its retries may be left out
        while (new_bursts.size() > 0 && new_bursts[0].frame.failed && new_bursts[0].addr != awaddr
               && !(retry_bursts.size() > 0 && retry_bursts[0].addr == awaddr)) begin
          void'(new_bursts.pop_front());
        end
        from_retry = retry_bursts.size() > 0 && retry_bursts[0].addr == awaddr;
        if (from_retry) begin
          b = retry_bursts.pop_front();
        end else if (new_bursts.size() > 0 && new_bursts[0].addr == awaddr) begin
          b = new_bursts.pop_front();
          b.frame.started++;
          b.frame.outstanding++;
        end else begin
          fail($sformatf("AW 0x%08h expected neither as a new burst (0x%08h) nor as a re-issue (0x%08h)",
                         awaddr, new_bursts.size() ? new_bursts[0].addr : 0,
                         retry_bursts.size() ? retry_bursts[0].addr : 0));
          b = new();
          b.addr = awaddr;
          b.beats = int'(awlen) + 1;
          b.last_strb = 8'hFF;
        end
        if (b.frame != null && int'(awlen) + 1 != b.beats) begin
          fail($sformatf("AW 0x%08h length %0d, expected %0d beats", awaddr, awlen, b.beats));
        end
        b = copy_burst(b);
        aw_m.push_back(b);
        open_bursts++;
        if (open_bursts > max_open_bursts) max_open_bursts = open_bursts;
        if (open_bursts > 8) fail($sformatf("%0d bursts in flight", open_bursts));
      end

      // W
      if (wvalid && wready) begin
        w_beats++;
        if (w_measure) begin
          if (w_measured == 0) w_first = cycle;
          w_last = cycle;
          w_measured++;
        end
        if (aw_m.size() == 0) begin
          fail("W beat without an AW");
        end else begin
          burst_c      b;
          byte unsigned strb_expected;
          int unsigned beat;
          b = aw_m[0];
          beat = b.beat;
          strb_expected = 8'hFF;
          if (beat == b.beats - 1) strb_expected = b.last_strb;
          checks++;
          if (wstrb != strb_expected) begin
            fail($sformatf("burst 0x%08h beat %0d WSTRB 0x%02h, expected 0x%02h", b.addr, beat,
                           wstrb, strb_expected));
          end
          for (int lane = 0; lane < 8; lane++) begin
            if (wstrb[lane]) cold_mem[b.addr+8*beat+lane] = wdata[8*lane+:8];
            else if (wdata[8*lane+:8] !== 8'h00) fail("W lane outside the strobe not zero");
          end
          if (wlast != (beat == b.beats - 1)) fail($sformatf("burst 0x%08h WLAST at beat %0d", b.addr, beat));
          b.beat++;
          if (beat == b.beats - 1) begin
            logic [1:0] resp;
            longint unsigned due;
            void'(aw_m.pop_front());
            resp = AXI_RESP_OKAY;
            if (fail_block.exists(b.addr) || fail_next > 0) begin
              resp = $urandom_range(0, 1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
              if (!fail_block.exists(b.addr)) fail_next--;
            end
            due = cycle + $urandom_range(b_latency_min, b_latency_max);
            if (b_due.size() > 0 && due < b_due[$]) due = b_due[$];
            b_m.push_back(b);
            b_due.push_back(due);
            b_resp.push_back(resp);
          end
        end
      end

      // B, always taken because BREADY is high
      if (bvalid && bready) begin
        burst_c b;
        logic [1:0] resp;
        b = b_m.pop_front();
        resp = b_resp.pop_front();
        void'(b_due.pop_front());
        open_bursts--;
        b_shown = 0;
        if (b.frame != null) model_response(b, resp);
      end
      if (!b_shown && b_m.size() > 0 && b_due[0] <= cycle) begin
        bvalid <= 1'b1;
        bresp  <= b_resp[0];
        b_shown = 1;
      end else if (!b_shown) begin
        bvalid <= 1'b0;
      end

      aw_ready_q = $urandom_range(0, 99) < aw_ready_percent;
      w_ready_q  = $urandom_range(0, 99) < w_ready_percent;
      awready <= aw_ready_q;
      wready  <= w_ready_q;
    end
  end

  function automatic burst_c copy_burst(input burst_c from);
    burst_c b;
    b           = new();
    b.frame     = from.frame;
    b.addr      = from.addr;
    b.beats     = from.beats;
    b.last_strb = from.last_strb;
    b.retry     = from.retry;
    b.page      = from.page;
    b.beat      = 0;
    return b;
  endfunction

  // A failed burst is re-issued while the frame has retries left, and the
  // frame fails otherwise.
  function automatic void model_response(input burst_c b, input logic [1:0] resp);
    frame_c f;
    f = b.frame;
    if (resp == AXI_RESP_OKAY) begin
      f.outstanding--;
    end else if (f.retries < cfg.retry_limit) begin
      burst_c again;
      f.retries++;
      model_retries++;
      again = copy_burst(b);
      again.retry = 1;
      retry_bursts.push_back(again);
    end else begin
      f.failed = 1;
      f.outstanding--;
    end
  endfunction

  // ==========================================================================
  // MONITOR OF THE TIER TABLE, HOT TIER AND COUNTERS
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      // counters and interrupts
      if (count.frame_migrated) seen_migrated++;
      if (count.mig_retry) seen_retries++;
      if (count.mig_fault) seen_faults++;
      if (count.eviction) seen_evictions++;
      if (irq.mig_fault) seen_irq_fault++;
      if (irq.eviction) seen_irq_evict++;
      if (irq.cfg_error) begin
        checks++;
        if (requeues_seen == 0 || requeue_cycle != cycle - 1) begin
          fail("CFG_ERROR without a REQUEUE in the cycle before");
        end
        refused_idx.push_back(requeue_idx);
      end
      if (cmd.op == CMD_REQUEUE) begin
        requeue_cycle = cycle;
        requeue_idx   = cmd.arg;
        requeues_seen++;
      end
      checks++;
      if (count.rec_accepted || count.frame_committed || count.read_error || irq.drop
          || irq.hot_high) begin
        fail("migration pulsed a counter or interrupt of another unit");
      end

      // commit of a new frame (retires the COLD occupant)
      if (commit_valid && commit_ready) model_commit();

      // updates from migration
      if (upd_valid && upd_ready) model_update();

      // eviction, one cycle after the table write
      if (evt.valid && evt.kind == TIER_EVT_EVICT) model_evict(evt.idx);

      // free of a swapped frame's pages
      if (hfree_valid && hfree_ready) model_free();

      foreach (unfreed_m[i]) if (is_pinned(unfreed_m[i].idx)) unfreed_m[i].pinned_after_swap = 1;

      // free latency while the client is idle
      if (!(upd_valid || read_valid || evict_valid || tfree_valid) && hfree_ready) begin
        foreach (unfreed_m[i]) begin
          frame_c f;
          f = unfreed_m[i];
          if (!is_pinned(f.idx)) begin
            f.free_idle++;
            if (f.free_idle > free_idle_max) free_idle_max = f.free_idle;
            if (f.free_idle > FREE_IDLE_LIMIT && !f.free_late) begin
              f.free_late = 1;
              fail($sformatf("cycle %0d: frame %0d swapped at cycle %0d and not pinned, not freed after %0d cycles without a table request",
                             cycle, f.idx, f.swap_cycle, f.free_idle));
            end
          end
        end
      end
    end
  end

  task automatic model_commit();
    frame_c f;
    frame_c old;
    int     at;
    if (pending_commits.size() == 0) begin
      fail($sformatf("commit of index %0d that the builder did not send", commit.idx));
      return;
    end
    f = pending_commits.pop_front();
    checks++;
    if (f.idx != commit.idx) fail($sformatf("commit of index %0d, builder sent %0d", commit.idx, f.idx));
    old = at_idx[commit.idx];
    if (old != null) begin
      expect_true(old.state == TIER_COLD, $sformatf("commit over index %0d in state %0d", commit.idx,
                                                    old.state));
      at = cold_index(old);
      if (at >= 0) cold_m.delete(at);
    end
    f.state = TIER_HOT;
    at_idx[commit.idx] = f;
    queue_m.push_back(f);
  endtask

  task automatic model_update();
    frame_c f;
    f = at_idx[upd_idx];
    checks++;
    if (f == null) begin
      fail($sformatf("update of empty index %0d", upd_idx));
      return;
    end
    unique case (upd_entry.state)
      TIER_MIGRATING: model_take(f);
      TIER_COLD: model_swap(f);
      TIER_FAULTED: model_fault(f);
      TIER_HOT: model_requeue(f);
      default: fail($sformatf("update of index %0d to state %0d", upd_idx, upd_entry.state));
    endcase
  endtask

  task automatic model_take(input frame_c f);
    kz_tier_entry_t expected;
    int unsigned    region[$];
    int unsigned    first;
    bit             wraps;
    takes++;
    expected = f.entry;
    expected.state = TIER_MIGRATING;
    if (!pop) fail("MIGRATING written without a pop");
    if (queue_m.size() == 0 || queue_m[0] != f) begin
      fail($sformatf("take of index %0d out of queue order", f.idx));
    end else begin
      void'(queue_m.pop_front());
    end
    if (upd_entry !== expected) fail($sformatf("MIGRATING entry %016h, expected %016h", upd_entry,
                                               expected));
    if (f.state != TIER_HOT) fail($sformatf("take of index %0d in state %0d", f.idx, f.state));

    // placement and passed-over blocks
    ring_region(f.pages, first, wraps, region);
    foreach (flight_m[i]) begin
      if (overlaps(flight_m[i], region)) begin
        fail($sformatf("frame %0d placed over blocks of frame %0d still in flight", f.idx,
                       flight_m[i].idx));
      end
    end
    foreach (cold_m[i]) begin
      if (overlaps(cold_m[i], region)) begin
        fail($sformatf("frame %0d placed over COLD frame %0d at block %0d, not evicted", f.idx,
                       cold_m[i].idx, cold_m[i].block));
      end
    end
    if (wraps) wrapped_frames++;
    f.block = first;
    ring_ptr = (first + f.pages == cfg.cold_blocks) ? 0 : first + f.pages;
    f.state = TIER_MIGRATING;
    f.started = 0;
    f.outstanding = 0;
    f.retries = 0;
    f.failed = 0;
    f.migrations++;
    flight_m.push_back(f);

    // expected bursts of its pages
    for (int unsigned p = 0; p < f.pages; p++) begin
      burst_c      b;
      int unsigned page_bytes;
      b = new();
      b.frame = f;
      b.page = p;
      b.addr = cold_base_addr() + 256 * (f.block + p);
      page_bytes = (p == f.pages - 1) ? f.bytes - 256 * p : 256;
      b.beats = (page_bytes + 7) / 8;
      b.last_strb = 8'hFF;
      if (p == f.pages - 1 && f.bytes % 8 != 0) b.last_strb = 8'((1 << (f.bytes % 8)) - 1);
      new_bursts.push_back(b);
    end
  endtask

  task automatic model_swap(input frame_c f);
    kz_tier_entry_t expected;
    expected = f.entry;
    expected.state = TIER_COLD;
    expected.loc = COLD_BLOCK_W'(f.block);
    checks++;
    if (flight_m.size() == 0 || flight_m[0] != f) fail($sformatf("swap of %0d out of order", f.idx));
    else void'(flight_m.pop_front());
    if (f.failed || f.outstanding != 0 || f.started != f.pages) begin
      fail($sformatf("swap of %0d with %0d of %0d pages started, %0d bursts open, failed %0d",
                     f.idx, f.started, f.pages, f.outstanding, f.failed));
    end
    if (upd_entry !== expected) fail($sformatf("COLD entry %016h, expected %016h", upd_entry,
                                               expected));
    // cold image of the whole frame
    for (int unsigned k = 0; k < f.bytes; k++) begin
      int unsigned addr;
      addr = cold_base_addr() + 256 * f.block + k;
      if (!cold_mem.exists(addr) || cold_mem[addr] != f.data[k]) begin
        fail($sformatf("frame %0d byte %0d at 0x%08h: cold %02h, hot %02h", f.idx, k, addr,
                       cold_mem.exists(addr) ? cold_mem[addr] : 8'hxx, f.data[k]));
        break;
      end
    end
    checks++;
    f.state = TIER_COLD;
    f.pinned_after_swap = is_pinned(f.idx);
    f.freed = 0;
    f.swap_cycle = cycle;
    f.free_idle = 0;
    f.free_late = 0;
    cold_m.push_back(f);
    unfreed_m.push_back(f);
    model_migrated++;
    if (pick_state == PICK_PINNED && f != pick_frame) pick_served++;
    if (evict_state == EVICT_PINNED && f != evict_frame) evict_served++;
  endtask

  task automatic model_fault(input frame_c f);
    kz_tier_entry_t expected;
    expected = f.entry;
    expected.state = TIER_FAULTED;
    if (flight_m.size() == 0 || flight_m[0] != f) fail($sformatf("fault of %0d out of order", f.idx));
    else void'(flight_m.pop_front());
    while (new_bursts.size() > 0 && new_bursts[0].frame == f) void'(new_bursts.pop_front());
    if (!f.failed || f.outstanding != 0 || f.started > f.pages) begin
      fail($sformatf("fault of %0d with failed %0d, %0d bursts open", f.idx, f.failed,
                     f.outstanding));
    end
    if (upd_entry !== expected) fail($sformatf("FAULTED entry %016h, expected %016h", upd_entry,
                                               expected));
    f.state = TIER_FAULTED;
    model_faults++;
  endtask

  task automatic model_requeue(input frame_c f);
    kz_tier_entry_t expected;
    expected = f.entry;
    if (f.state != TIER_FAULTED) fail($sformatf("requeue of %0d in state %0d", f.idx, f.state));
    if (!push) fail("requeue without a push");
    if (upd_entry !== expected) fail($sformatf("requeued entry %016h, expected %016h", upd_entry,
                                               expected));
    f.state = TIER_HOT;
    queue_m.push_back(f);
    requeues++;
  endtask

  task automatic model_evict(input kz_frame_idx_t idx);
    frame_c      f;
    int unsigned region[$];
    int unsigned first;
    bit          wraps;
    f = at_idx[idx];
    model_evictions++;
    checks++;
    if (f == null || f.state != TIER_COLD) begin
      fail($sformatf("eviction of index %0d that is not COLD", idx));
      return;
    end
    if (cold_m.size() == 0 || cold_m[0] != f) begin
      fail($sformatf("eviction of %0d, which is not the oldest COLD frame", idx));
    end
    if ((pins_grant[0].valid && pins_grant[0].idx == idx)
        || (pins_grant[1].valid && pins_grant[1].idx == idx)) begin
      fail("eviction of a frame pinned when it was granted");
    end
    if (evict_state == EVICT_PINNED && f == evict_frame) begin
      fail($sformatf("cycle %0d: eviction of frame %0d, pinned since cycle %0d and not released",
                     cycle, idx, evict_cycle));
    end
    if (queue_m.size() == 0) begin
      fail("eviction with no frame to place");
    end else begin
      ring_region(queue_m[0].pages, first, wraps, region);
      if (!overlaps(f, region)) begin
        fail($sformatf("eviction of %0d at blocks %0d+%0d, outside the %0d blocks passed over",
                       idx, f.block, f.pages, region.size()));
      end
    end
    if (f.evict_blocked) evictions_waited++;
    cold_m.delete(cold_index(f));
    f.state = TIER_EMPTY;
    at_idx[idx] = null;
  endtask

  function automatic bit is_freed_chain(input frame_c f);
    return hfree.first_page == PAGE_W'(f.page_ids[0]) && hfree.last_page == PAGE_W'(f.page_ids[$])
        && hfree.pages == FRAME_PAGES_W'(f.pages);
  endfunction

  // Frees of different frames may come in any order, each after its swap.
  task automatic model_free();
    frame_c f;
    int     at;
    checks++;
    at = -1;
    foreach (unfreed_m[i]) if (is_freed_chain(unfreed_m[i])) at = i;
    if (at < 0) begin
      for (int i = freed_m.size() - 1; i >= 0; i--) begin
        if (is_freed_chain(freed_m[i])) begin
          fail($sformatf("free of chain %0d..%0d (%0d): frame %0d freed twice", hfree.first_page,
                         hfree.last_page, hfree.pages, freed_m[i].idx));
          return;
        end
      end
      fail($sformatf("free of chain %0d..%0d (%0d), which matches none of %0d swapped frames waiting",
                     hfree.first_page, hfree.last_page, hfree.pages, unfreed_m.size()));
      return;
    end
    f = unfreed_m[at];
    unfreed_m.delete(at);
    if (is_pinned(f.idx)) fail($sformatf("free of pinned frame %0d", f.idx));
    if (f.pinned_after_swap) frees_waited++;
    f.freed = 1;
    freed_m.push_back(f);
    frees++;
    if (pick_state == PICK_PINNED && f != pick_frame) pick_served++;
    if (evict_state == EVICT_PINNED && f != evict_frame) evict_served++;
  endtask

  // The table compares pins when it grants an eviction, three cycles before
  // the event.

  always @(posedge clk) begin
    pins_d1    <= pins;
    pins_d2    <= pins_d1;
    pins_grant <= pins_d2;
  end

  // An eviction that the ring needs while the list head is pinned waits.
  always @(posedge clk) begin
    if (rst_n && cold_m.size() > 0 && queue_m.size() > 0 && is_pinned(cold_m[0].idx)) begin
      int unsigned region[$];
      int unsigned first;
      bit          wraps;
      ring_region(queue_m[0].pages, first, wraps, region);
      if (overlaps(cold_m[0], region)) cold_m[0].evict_blocked = 1;
    end
  end

  // ==========================================================================
  // PINS
  // ==========================================================================
  // A caught eviction is pinned in the cycle it is first presented, as a read
  // lookup granted in the pick cycle would pin it. That pin is formed from the
  // unit's outputs in the same cycle and registered from the next. A pin one
  // cycle later cannot come from the read port, because the table grants no
  // lookup while an unpinned eviction is presented.
  kz_pin_t [1:0] pins_q;
  int unsigned   pin_left[2];

  assign evict_catch_now = evict_armed && evict_valid && !evict_valid_q && !pins_q[1].valid;

  always_comb begin
    pins = pins_q;
    if (evict_catch_now) pins[1] = '{valid: 1'b1, idx: evict.idx, seq: evict.entry.seq};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pins_q <= '0;
      evict_armed <= 1'b0;
      evict_valid_q <= 1'b0;
      pin_left[0] = 0;
      pin_left[1] = 0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (pin_hold[s].valid) begin
          pins_q[s] <= pin_hold[s];
          pin_left[s] = 0;
        end else if (pins_q[s].valid) begin
          if (pin_left[s] <= 1) pins_q[s].valid <= 1'b0;
          else pin_left[s]--;
        end else if (s == 1 && evict_catch_now) begin
          pins_q[1] <= pins[1];
          pin_left[1] = EVICT_HOLD;
          evict_start();
        end else if (s == 1 && pick_catch && pick_state == PICK_IDLE && tfree_valid && !tfree_ready
                     && !is_pinned(tfree_idx) && at_idx[tfree_idx] != null) begin
          pins_q[1] <= '{valid: 1'b1, idx: tfree_idx, seq: at_idx[tfree_idx].seq};
          pin_left[1] = PICK_HOLD;
          pick_start();
        end else if ($urandom_range(0, 999) < pin_percent) begin
          frame_c choice;
          choice = null;
          if (pin_head_of_list && s == 0 && cold_m.size() > 0) choice = cold_m[0];
          else if (flight_m.size() > 0 && $urandom_range(0, 1)) choice = flight_m[$urandom_range(0, flight_m.size() - 1)];
          else if (cold_m.size() > 0) choice = cold_m[$urandom_range(0, cold_m.size() - 1)];
          if (choice != null) begin
            pins_q[s] <= '{valid: 1'b1, idx: choice.idx, seq: choice.seq};
            pin_left[s] = $urandom_range(1, pin_hold_max);
          end
        end
      end

      // armed only while other frames are in flight or waiting for their free
      evict_valid_q <= evict_valid;
      evict_armed <= evict_catch && evict_state == EVICT_IDLE
                     && (flight_m.size() != 0 || unfreed_m.size() != 0);
    end
  end

  // The free was presented and not granted in this cycle, and its pin is
  // valid from the next one.
  function automatic void pick_start();
    pick_frame = at_idx[tfree_idx];
    pick_state = PICK_PINNED;
    pick_cycle = cycle;
    pick_served = 0;
    pick_run = 0;
    pick_pending = flight_m.size() != 0;
    foreach (unfreed_m[i]) if (unfreed_m[i] != pick_frame && !is_pinned(unfreed_m[i].idx)) pick_pending = 1;
    picks++;
    if (pick_pending) picks_reached++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && pick_state == PICK_PINNED && cycle != pick_cycle) begin
      // the pinned free must be let go
      if (pins[1].valid && tfree_valid && tfree_idx == pick_frame.idx) begin
        pick_run++;
        if (pick_run == LET_GO_CYCLES + 1) begin
          fail($sformatf("cycle %0d: free of frame %0d still presented %0d cycles after its pin came at cycle %0d (tier_free_valid_o 1, tier_free_idx_o %0d, tier_free_ready_i %0b)",
                         cycle, pick_frame.idx, pick_run, pick_cycle + 1, tfree_idx, tfree_ready));
        end
      end else begin
        pick_run = 0;
      end

      // other frames served under the pin
      if (!pins[1].valid) begin
        checks++;
        if (pick_pending && pick_served == 0) begin
          int unsigned waiting;
          waiting = 0;
          foreach (unfreed_m[i]) waiting += unfreed_m[i] != pick_frame;
          fail($sformatf("cycle %0d: no swap or free of another frame in the %0d cycles that frame %0d was pinned; %0d frames in flight, %0d others waiting for their free",
                         cycle, cycle - pick_cycle - 1, pick_frame.idx, flight_m.size(), waiting));
        end
        pick_state = PICK_RELEASED;
        pick_release_cycle = cycle;
      end
    end else if (rst_n && pick_state == PICK_RELEASED) begin
      if (pick_frame.freed) begin
        checks++;
        pick_state = PICK_IDLE;
      end else if (cycle - pick_release_cycle > FREE_AFTER_RELEASE) begin
        fail($sformatf("cycle %0d: frame %0d not freed %0d cycles after its pin was released",
                       cycle, pick_frame.idx, cycle - pick_release_cycle));
        pick_state = PICK_IDLE;
      end
    end
  end

  // The eviction is presented for the first time in this cycle, and pinned.
  function automatic void evict_start();
    evict_frame = at_idx[evict.idx];
    if (evict_frame == null || evict_frame.state != TIER_COLD) begin
      fail($sformatf("cycle %0d: eviction of index %0d presented, which is not COLD", cycle,
                     evict.idx));
      return;
    end
    evict_state = EVICT_PINNED;
    evict_cycle = cycle;
    evict_served = 0;
    evict_run = 1;
    evict_asked = 0;
    evict_waiting = 0;
    evicts_caught++;
  endfunction

  // The oldest frame in flight has all its bursts answered and waits for its
  // swap, or a swapped frame that no pin holds waits for its free.
  function automatic bit table_waited(input frame_c except);
    if (flight_m.size() != 0 && flight_m[0].started == flight_m[0].pages
        && flight_m[0].outstanding == 0 && !flight_m[0].failed) begin
      return 1;
    end
    foreach (unfreed_m[i]) if (unfreed_m[i] != except && !is_pinned(unfreed_m[i].idx)) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && evict_state == EVICT_PINNED && cycle != evict_cycle) begin
      // the pinned eviction must be let go
      if (evict_valid && evict.idx == evict_frame.idx) begin
        evict_run++;
        if (evict_run == LET_GO_CYCLES + 1) begin
          fail($sformatf("cycle %0d: eviction of frame %0d still presented %0d cycles after its pin came at cycle %0d (tier_evict_valid_o 1, tier_evict_o.idx %0d, tier_evict_ready_i %0b)",
                         cycle, evict_frame.idx, evict_run, evict_cycle, evict.idx, evict_ready));
        end
      end else begin
        evict_run = 0;
      end

      // other frames served under the pin
      if (!evict_waiting && table_waited(evict_frame)) begin
        evict_waiting = 1;
        evict_wait_cycle = cycle;
      end
      if (!pins[1].valid) begin
        checks++;
        if (evict_waiting && cycle - evict_wait_cycle > SERVE_LIMIT) begin
          evicts_reached++;
          if (evict_served == 0) begin
            int unsigned waiting;
            waiting = 0;
            foreach (unfreed_m[i]) waiting += unfreed_m[i] != evict_frame;
            fail($sformatf("cycle %0d: no swap or free of another frame in the %0d cycles that frame %0d was pinned for its eviction, though one waited on the table from cycle %0d; %0d frames in flight, %0d others waiting for their free",
                           cycle, cycle - evict_cycle, evict_frame.idx, evict_wait_cycle,
                           flight_m.size(), waiting));
          end
        end
        evict_served_total += evict_served;
        evict_state = EVICT_RELEASED;
        evict_release_cycle = cycle;
      end
    end else if (rst_n && evict_state == EVICT_RELEASED) begin
      // asked again and done
      if (evict_valid && evict.idx == evict_frame.idx) evict_asked = 1;
      if (evict_frame.state == TIER_EMPTY) begin
        checks++;
        if (!evict_asked) begin
          fail($sformatf("cycle %0d: frame %0d evicted without being presented after its release at cycle %0d",
                         cycle, evict_frame.idx, evict_release_cycle));
        end
        if (cycle - evict_release_cycle > evict_done_max) evict_done_max = cycle - evict_release_cycle;
        evict_state = EVICT_IDLE;
      end else if (cycle - evict_release_cycle > EVICT_AFTER_RELEASE) begin
        fail($sformatf("cycle %0d: frame %0d not evicted %0d cycles after its pin was released (state %s, presented again %0b)",
                       cycle, evict_frame.idx, cycle - evict_release_cycle,
                       evict_frame.state.name(), evict_asked));
        evict_state = EVICT_IDLE;
      end
    end
  end

  // ==========================================================================
  // FRAME BUILDER
  // ==========================================================================
  // Each valid is lowered once, after its loop, and not between beats. Of two
  // non-blocking writes to one variable in a time step with an event control
  // between them, Verilator 5.052 keeps the first.
  task automatic write_word(input int unsigned page, input int unsigned word,
                            input logic [63:0] data);
    wr_valid <= 1'b1;
    wr.page  <= PAGE_W'(page);
    wr.word  <= PAGE_WORD_W'(word);
    wr.data  <= data;
    wr.mask  <= '1;
    @(posedge clk);
  endtask

  // Writes a frame of the stream, waiting for its entry and for pages as
  // the classifier does, and leaves it for commit_frames.
  task automatic prepare_frame(input int unsigned stream, input int unsigned bytes,
                               output frame_c f);
    kz_frame_idx_t idx;
    int unsigned   pages;
    int unsigned   words;
    longint unsigned start;
    f = new();
    f.key = next_key++;
    f.seq = next_seq[stream];
    idx = frame_idx(STREAM_W'(stream), f.seq);
    f.idx = idx;
    f.bytes = bytes;
    pages = (bytes + 255) / 256;
    f.pages = pages;

    // the entry must be EMPTY or COLD; a HOT or MIGRATING one asks for a drain
    start = cycle;
    while (at_idx[idx] != null && at_idx[idx].state != TIER_COLD) begin
      if (at_idx[idx].state == TIER_FAULTED) begin
        fail($sformatf("builder blocked on FAULTED index %0d", idx));
        f = null;
        return;
      end
      if (at_idx[idx].state == TIER_HOT) begin
        drain_valid <= 1'b1;
        drain_idx   <= idx;
        @(posedge clk);
        drain_valid <= 1'b0;
      end
      repeat (20) @(posedge clk);
      if (cycle - start > QUIET_LIMIT) begin
        fail($sformatf("entry %0d never left HOT or MIGRATING", idx));
        f = null;
        return;
      end
    end

    // pages, as reserved space
    while (avail_pages < PAGE_COUNT_W'(pages)) begin
      @(posedge clk);
      if (cycle - start > QUIET_LIMIT) begin
        fail($sformatf("no room for %0d pages, %0d used", pages, used_pages));
        f = null;
        return;
      end
    end
    resv_valid <= 1'b1;
    resv_pages <= FRAME_PAGES_W'(pages);
    @(posedge clk);
    resv_valid <= 1'b0;
    for (int unsigned p = 0; p < pages; p++) begin
      alloc_valid    <= 1'b1;
      alloc_has_prev <= p != 0;
      alloc_prev     <= (p != 0) ? PAGE_W'(f.page_ids[$]) : '0;
      do @(posedge clk); while (!alloc_ready);
      f.page_ids.push_back(alloc_page);
    end
    alloc_valid <= 1'b0;

    // words: the header carries the payload length in bytes 16-17
    words = (bytes + 7) / 8;
    for (int unsigned w = 0; w < words; w++) begin
      logic [63:0] word;
      word = {$urandom, $urandom};
      if (w == 2) word[15:0] = 16'(bytes - HDR_BYTES);
      for (int lane = 0; lane < 8; lane++) f.data.push_back(word[8*lane+:8]);
      write_word(f.page_ids[w / 32], w % 32, word);
    end
    wr_valid <= 1'b0;

    f.entry = '0;
    f.entry.state = TIER_HOT;
    f.entry.seq = f.seq;
    f.entry.raw_len = RAW_LEN_W'($urandom_range(4, 4096));
    f.entry.pages = FRAME_PAGES_W'(pages);
    f.entry.loc = COLD_BLOCK_W'({PAGE_W'(f.page_ids[$]), PAGE_W'(f.page_ids[0])});
    next_seq[stream]++;
  endtask

  // Commits back to back, with the valid held high between frames
  task automatic commit_frames(input frame_c frames[$]);
    if (frames.size() == 0) return;
    commit_valid <= 1'b1;
    foreach (frames[i]) begin
      pending_commits.push_back(frames[i]);
      commit.idx   <= frames[i].idx;
      commit.entry <= frames[i].entry;
      do @(posedge clk); while (!commit_ready);
    end
    commit_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic build_frame(input int unsigned stream, input int unsigned bytes);
    frame_c f;
    prepare_frame(stream, bytes, f);
    last_built = f;
    if (f != null) commit_frames('{f});
  endtask

  function automatic int unsigned random_bytes();
    unique case ($urandom_range(0, 5))
      0: return $urandom_range(HDR_BYTES + 1, 64);
      1: return $urandom_range(200, 300);
      2: return 256 * $urandom_range(1, 20);
      3: return 256 * 20;
      default: return $urandom_range(HDR_BYTES + 1, 20 * 256);
    endcase
  endfunction

  // ==========================================================================
  // STEPS
  // ==========================================================================
  // Commands go out through a queue, one a cycle, from a single process that
  // writes the port once at each falling edge. A task that lowered the port
  // after its edge lost the next command in Verilator, which keeps the first
  // of two nonblocking writes made in one time step across an event control.
  kz_cmd_t command_queue[$];

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_queue.delete();
      cmd <= '0;
    end else if (command_queue.size() != 0) begin
      cmd <= command_queue.pop_front();
    end else begin
      cmd <= '0;
    end
  end

  // Returns at the edge that takes the last queued command into the unit
  task automatic send_commands();
    repeat (command_queue.size()) @(posedge clk);
  endtask

  task automatic command(input kz_cmd_e op, input kz_frame_idx_t arg);
    command_queue.push_back('{op: op, arg: arg});
    send_commands();
  endtask

  // Waits until migration is idle, no burst is left and the model agrees
  task automatic settle();
    longint unsigned start;
    int unsigned     idle_run;
    start = cycle;
    idle_run = 0;
    repeat (4) @(posedge clk);
    while (idle_run < 16) begin
      @(posedge clk);
      if (power_idle && b_m.size() == 0 && aw_m.size() == 0 && flight_m.size() == 0
          && unfreed_m.size() == 0) begin
        idle_run++;
      end else begin
        idle_run = 0;
      end
      if (cycle - start > QUIET_LIMIT) begin
        fail($sformatf("migration never went idle: %0d frames in flight, %0d unfreed",
                       flight_m.size(), unfreed_m.size()));
        return;
      end
    end
    repeat (20) @(posedge clk);
    checks++;
    if (new_bursts.size() != 0 || retry_bursts.size() != 0) begin
      fail($sformatf("expected bursts never issued: %0d new (first 0x%08h of frame %0d in state %0d), %0d re-issues",
                     new_bursts.size(), new_bursts.size() ? new_bursts[0].addr : 0,
                     new_bursts.size() ? new_bursts[0].frame.idx : 0,
                     new_bursts.size() ? new_bursts[0].frame.state : 0, retry_bursts.size()));
    end
  endtask

  task automatic migrate_all();
    command(CMD_MIGRATE_ALL, '0);
    settle();
    expect_true(queue_m.size() == 0 || hold, $sformatf("%0d frames still queued after MIGRATE_ALL",
                                                       queue_m.size()));
  endtask

  // Directory read of every entry against the model
  task automatic directory_check();
    for (int unsigned i = 0; i < FRAMES; i++) begin
      kz_tier_entry_t expected;
      dir_valid <= 1'b1;
      dir_idx   <= kz_frame_idx_t'(i);
      @(posedge clk);
      dir_valid <= 1'b0;
      do @(posedge clk); while (!dir_rsp_valid);
      expected = '0;
      if (at_idx[i] != null) begin
        expected = at_idx[i].entry;
        expected.state = at_idx[i].state;
        if (at_idx[i].state == TIER_COLD) expected.loc = COLD_BLOCK_W'(at_idx[i].block);
      end
      checks++;
      if (dir_rsp !== expected) begin
        fail($sformatf("entry %0d reads %016h, model %016h", i, dir_rsp, expected));
      end
    end
  endtask

  task automatic counters_check(input string when);
    checks++;
    if (seen_migrated != model_migrated || seen_retries != model_retries
        || seen_faults != model_faults || seen_evictions != model_evictions
        || seen_irq_fault != model_faults || seen_irq_evict != model_evictions) begin
      fail($sformatf("%s: counts migrated %0d/%0d retries %0d/%0d faults %0d/%0d (irq %0d) evictions %0d/%0d (irq %0d)",
                     when, seen_migrated, model_migrated, seen_retries, model_retries, seen_faults,
                     model_faults, seen_irq_fault, seen_evictions, model_evictions,
                     seen_irq_evict));
    end
  endtask

  task automatic slave_knobs(input int unsigned aw_percent, input int unsigned w_percent,
                             input int unsigned latency_min, input int unsigned latency_max);
    aw_ready_percent = aw_percent;
    w_ready_percent  = w_percent;
    b_latency_min    = latency_min;
    b_latency_max    = latency_max;
  endtask

  task automatic reset_all(input int unsigned blocks, input int unsigned base,
                           input int unsigned retry_limit);
    rst_n <= 1'b0;
    cfg = '0;
    cfg.hot_high = 9'd160;
    cfg.hot_low = 9'd96;
    cfg.cold_base = 24'(base);
    cfg.cold_blocks = 25'(blocks);
    cfg.retry_limit = RETRY_W'(retry_limit);
    cfg.frame_limit = 13'd4096;
    urgent <= 1'b0;
    hold <= 1'b0;
    drain_valid <= 1'b0;
    drain_idx <= '0;
    resv_valid <= 1'b0;
    resv_pages <= '0;
    alloc_valid <= 1'b0;
    alloc_has_prev <= 1'b0;
    alloc_prev <= '0;
    wr_valid <= 1'b0;
    wr <= '0;
    commit_valid <= 1'b0;
    commit <= '0;
    dir_valid <= 1'b0;
    dir_idx <= '0;
    foreach (at_idx[i]) at_idx[i] = null;
    queue_m.delete();
    flight_m.delete();
    cold_m.delete();
    unfreed_m.delete();
    freed_m.delete();
    pending_commits.delete();
    new_bursts.delete();
    retry_bursts.delete();
    aw_m.delete();
    b_m.delete();
    b_due.delete();
    b_resp.delete();
    fail_block.delete();
    fail_next = 0;
    ring_ptr = 0;
    open_bursts = 0;
    foreach (next_seq[s]) next_seq[s] = SEQ_W'($urandom_range(0, 40));
    seen_migrated = 0;
    seen_retries = 0;
    seen_faults = 0;
    seen_evictions = 0;
    seen_irq_fault = 0;
    seen_irq_evict = 0;
    model_migrated = 0;
    model_retries = 0;
    model_faults = 0;
    model_evictions = 0;
    pin_percent = 0;
    pin_head_of_list = 0;
    pin_hold_max = 100;
    pin_hold[0] = '0;
    pin_hold[1] = '0;
    pick_catch = 0;
    pick_state = PICK_IDLE;
    evict_catch = 0;
    evict_state = EVICT_IDLE;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    do @(posedge clk); while (!init_done);
    repeat (4) @(posedge clk);
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  // A small ring with every frame size, stalls and migrate-all rounds: every
  // cold image, placement, eviction and entry is checked.
  task automatic test_ring();
    reset_all($urandom_range(20, 60), $urandom_range(0, 24'hFFFFFF - 100), 3);
    slave_knobs(60, 70, 1, 60);
    for (int round = 0; round < 12; round++) begin
      int unsigned frames;
      frames = $urandom_range(1, 10);
      for (int i = 0; i < frames; i++) begin
        build_frame($urandom_range(0, STREAMS_USED - 1), random_bytes());
      end
      if ($urandom_range(0, 2) != 0) migrate_all();
    end
    migrate_all();
    directory_check();
    counters_check("ring");
    expect_true(used_pages == 0, $sformatf("%0d hot pages used after migrating all", used_pages));
    expect_true(model_evictions > 0 && wrapped_frames > 0, "ring: no eviction or wrap reached");
    $display("tb: ring: %0d blocks, %0d migrated, %0d evictions, %0d wraps", cfg.cold_blocks,
             model_migrated, model_evictions, wrapped_frames);
  endtask

  // Long write responses: eight bursts in flight and never more.
  task automatic test_in_flight();
    reset_all(4096, $urandom_range(0, 1000), 3);
    slave_knobs(100, 100, 200, 300);
    for (int i = 0; i < 20; i++) build_frame(i % STREAMS_USED, $urandom_range(25, 400));
    max_open_bursts = 0;
    migrate_all();
    counters_check("in flight");
    expect_true(max_open_bursts == 8, $sformatf("%0d bursts in flight at most, expected 8",
                                                max_open_bursts));
    // failures while eight bursts are in flight: re-issues wait within the limit
    slave_knobs(100, 100, 150, 250);
    for (int i = 0; i < 12; i++) build_frame(i % STREAMS_USED, 4 * 256);
    fail_next = 6;
    max_open_bursts = 0;
    migrate_all();
    counters_check("in flight with failures");
    expect_true(max_open_bursts == 8 && model_retries >= 3,
                $sformatf("%0d bursts in flight at most with %0d re-issues", max_open_bursts,
                          model_retries));

    slave_knobs(100, 100, 1, 2);
    for (int i = 0; i < 6; i++) build_frame(i, 20 * 256);
    w_first = 0;
    w_last = 0;
    w_measured = 0;
    w_measure = 1;
    migrate_all();
    w_measure = 0;
    checks++;
    if (w_measured * 100 < 95 * (w_last - w_first + 1)) begin
      fail($sformatf("W channel: %0d beats in %0d cycles with WREADY high", w_measured,
                     w_last - w_first + 1));
    end
    $display("tb: W channel: %0d beats in %0d cycles with WREADY high", w_measured,
             w_last - w_first + 1);
    directory_check();
    counters_check("streaming");
  endtask

  // Write errors by count and by block: re-issues, faults, requeue.
  task automatic test_errors();
    int unsigned  bad_block;
    frame_c       faulted[$];
    reset_all($urandom_range(100, 200), $urandom_range(0, 5000), 3);
    slave_knobs(70, 70, 1, 40);

    // by count, within the limit of each frame
    for (int i = 0; i < 10; i++) build_frame(i, random_bytes());
    fail_next = 3;
    migrate_all();
    counters_check("errors by count");
    expect_true(model_retries == 3 && model_faults == 0, "errors by count: three re-issues");

    // one block always fails: its frame goes FAULTED and keeps its pages
    cfg.retry_limit = RETRY_W'(2);
    bad_block = ring_ptr + 2;
    fail_block[cold_base_addr() + 256 * bad_block] = 1;
    for (int i = 0; i < 8; i++) build_frame(i, 1024);
    migrate_all();
    counters_check("faults");
    foreach (at_idx[i]) if (at_idx[i] != null && at_idx[i].state == TIER_FAULTED) faulted.push_back(at_idx[i]);
    expect_true(faulted.size() >= 1, "no frame went FAULTED on a failing block");
    checks++;
    if (used_pages != PAGE_COUNT_W'(4 * faulted.size())) begin
      fail($sformatf("%0d pages used with %0d FAULTED frames", used_pages, faulted.size()));
      foreach (at_idx[i]) begin
        if (at_idx[i] != null && at_idx[i].state != TIER_COLD) begin
          $display("tb: index %0d state %0d pages %0d", i, at_idx[i].state, at_idx[i].pages);
        end
      end
    end
    directory_check();

    // requeue of an entry that is not FAULTED does nothing
    command(CMD_REQUEUE, kz_frame_idx_t'(FRAMES - 1));
    foreach (at_idx[i]) begin
      if (at_idx[i] != null && at_idx[i].state == TIER_COLD) begin
        command(CMD_REQUEUE, kz_frame_idx_t'(i));
        break;
      end
    end
    settle();
    expect_true(requeues == 0, "requeue of an entry that is not FAULTED");

    // A REQUEUE that finds four waiting is refused and raises CFG_ERROR. A
    // run of requeues of another entry fills the queue, and each FAULTED
    // frame behind it must be requeued or refused, never both or neither.
    fail_block.delete();
    test_requeue_refused(faulted);

    // requeue after the fault is gone
    // requeue, with MIGRATE_ALL right behind the commands
    foreach (faulted[i]) if (faulted[i].state == TIER_FAULTED) command(CMD_REQUEUE, faulted[i].idx);
    migrate_all();
    expect_true(requeues == faulted.size(), "FAULTED frames not requeued");
    foreach (faulted[i]) expect_true(faulted[i].state == TIER_COLD, "requeued frame did not go COLD");
    counters_check("requeue");

    // no retries allowed
    cfg.retry_limit = '0;
    for (int i = 0; i < 4; i++) build_frame(i, random_bytes());
    fail_next = 1;
    migrate_all();
    expect_true(model_faults == faulted.size() + 1, "RETRY_LIMIT 0: the first error faults");
    directory_check();
    counters_check("retry limit 0");
  endtask

  task automatic test_requeue_refused(input frame_c faulted[$]);
    kz_frame_idx_t filler;
    int unsigned   refused;
    int unsigned   taken_before;
    filler = '0;
    while (at_idx[filler] != null && at_idx[filler].state == TIER_FAULTED) filler++;
    refused_idx.delete();
    requeues_seen = 0;
    refused = 0;
    taken_before = requeues;
    repeat (8) command_queue.push_back('{op: CMD_REQUEUE, arg: filler});
    foreach (faulted[i]) command_queue.push_back('{op: CMD_REQUEUE, arg: faulted[i].idx});
    send_commands();
    settle();
    foreach (faulted[i]) begin
      bit was_refused;
      was_refused = 0;
      foreach (refused_idx[j]) if (refused_idx[j] == faulted[i].idx) was_refused = 1;
      refused += was_refused;
      checks++;
      if (was_refused == (faulted[i].state != TIER_FAULTED)) begin
        fail($sformatf("REQUEUE of FAULTED frame %0d: refused %0d, state %0d", faulted[i].idx,
                       was_refused, faulted[i].state));
      end
    end
    expect_true(refused_idx.size() != 0, "no REQUEUE refused behind eight others");
    expect_true(requeues - taken_before + refused == faulted.size(),
                "REQUEUE of FAULTED frames neither taken nor refused");
    $display("tb: %0d of %0d requeues refused with CFG_ERROR, %0d of them of FAULTED frames",
             refused_idx.size(), requeues_seen, refused);
  endtask

  // Watermark, drain, urgent and hold.
  task automatic test_triggers();
    int unsigned  queued;
    frame_c       target;
    reset_all(2000, $urandom_range(0, 5000), 3);
    slave_knobs(80, 80, 1, 30);
    cfg.hot_high = 9'd40;
    cfg.hot_low  = 9'd20;

    // below the watermark nothing moves
    for (int i = 0; i < 9; i++) build_frame(i, 1024);
    repeat (3000) @(posedge clk);
    expect_true(aw_count == 0 && takes == 0, "migration ran below HOT_HIGH");

    // at the watermark it runs until HOT_LOW
    build_frame(9, 1024);
    settle();
    expect_true(takes > 0, "no migration at HOT_HIGH");
    expect_true(used_pages <= cfg.hot_low, $sformatf("%0d pages used after the watermark run",
                                                     used_pages));
    expect_true(queue_m.size() > 0, "the watermark run did not stop at HOT_LOW");
    queued = queue_m.size();

    // drain up to a frame in the middle of the queue
    for (int i = 0; i < 4; i++) build_frame(10 + i % 2, 256);
    target = queue_m[queue_m.size() - 3];
    drain_valid <= 1'b1;
    drain_idx   <= target.idx;
    @(posedge clk);
    drain_valid <= 1'b0;
    settle();
    expect_true(target.state == TIER_COLD, "drain target not migrated");
    expect_true(queue_m.size() == 2, $sformatf("drain went past its target: %0d queued",
                                               queue_m.size()));

    // a drain to an entry that is not HOT ends at once
    drain_valid <= 1'b1;
    drain_idx   <= target.idx;
    @(posedge clk);
    drain_valid <= 1'b0;
    settle();
    expect_true(queue_m.size() == 2, "drain of a COLD entry moved frames");

    // urgent runs while high
    urgent <= 1'b1;
    wait (queue_m.size() == 0);
    urgent <= 1'b0;
    settle();

    // hold stops the watermark and migrate-all, not a drain
    hold <= 1'b1;
    for (int i = 0; i < 12; i++) build_frame(i, 1024);
    command(CMD_MIGRATE_ALL, '0);
    repeat (3000) @(posedge clk);
    expect_true(queue_m.size() == 12, "hold did not stop the watermark and migrate-all");
    target = queue_m[1];
    drain_valid <= 1'b1;
    drain_idx   <= target.idx;
    @(posedge clk);
    drain_valid <= 1'b0;
    settle();
    expect_true(target.state == TIER_COLD && queue_m.size() == 10, "drain under hold");
    hold <= 1'b0;
    settle();
    expect_true(queue_m.size() == 0, "migrate-all did not resume after hold");
    directory_check();
    counters_check("triggers");
  endtask

  // Pins hold frees and evictions, and commits retire COLD frames.
  task automatic test_pins();
    reset_all($urandom_range(20, 40), $urandom_range(0, 5000), 3);
    slave_knobs(70, 70, 1, 60);
    pin_percent = 30;
    pin_hold_max = 300;
    for (int round = 0; round < 20; round++) begin
      pin_head_of_list = round % 2;
      for (int i = 0; i < 4; i++) build_frame($urandom_range(0, 3), random_bytes());
      command(CMD_MIGRATE_ALL, '0);
      repeat ($urandom_range(0, 400)) @(posedge clk);
    end
    pin_percent = 0;
    repeat (400) @(posedge clk);
    migrate_all();
    directory_check();
    counters_check("pins");
    expect_true(frees_waited > 0 && evictions_waited > 0,
                $sformatf("pins: %0d frees and %0d evictions waited on a pin", frees_waited,
                          evictions_waited));
  endtask

  // One pin from before MIGRATE_ALL on the first of eight one-page frames.
  // Every other frame must go COLD and be freed while it is held, and the
  // pinned frame is freed once it is released.
  task automatic test_pin_order();
    frame_c          frames[$];
    frame_c          first;
    longint unsigned start;
    reset_all(4096, $urandom_range(0, 5000), 3);
    slave_knobs(100, 100, 2, 2);
    for (int i = 0; i < 8; i++) begin
      build_frame(7, 200);
      frames.push_back(last_built);
    end
    first = frames[0];
    expect_true(used_pages == 8, $sformatf("pin order: %0d pages used by eight frames", used_pages));

    pin_hold[0] = '{valid: 1'b1, idx: first.idx, seq: first.seq};
    repeat (50) @(posedge clk);
    start = cycle;
    command(CMD_MIGRATE_ALL, '0);

    // every frame COLD, all but the pinned one freed
    forever begin
      int unsigned cold;
      int unsigned freed;
      cold = 0;
      freed = 0;
      foreach (frames[i]) begin
        cold += frames[i].state == TIER_COLD;
        freed += frames[i].freed;
      end
      if (cold == 8 && freed == 7 && !first.freed) begin
        $display("tb: pin order: %0d cycles from MIGRATE_ALL to the last free behind the pin",
                 cycle - start);
        break;
      end
      if (cycle - start > PIN_ORDER_LIMIT) begin
        fail($sformatf("pin order: cycle %0d, %0d cycles after MIGRATE_ALL with frame %0d pinned: expected 8 COLD and 7 freed, seen %0d COLD and %0d freed, %0d pages used",
                       cycle, cycle - start, first.idx, cold, freed, used_pages));
        foreach (frames[i]) begin
          $display("tb: pin order: frame %0d %s%s", frames[i].idx, frames[i].state.name(),
                   frames[i].freed ? " freed" : "");
        end
        break;
      end
      @(posedge clk);
    end

    // the pinned frame keeps its page
    repeat (PIN_ORDER_HOLD) @(posedge clk);
    expect_true(first.state == TIER_COLD && !first.freed,
                $sformatf("pin order: pinned frame %0d in state %s, freed %0b", first.idx,
                          first.state.name(), first.freed));
    expect_true(used_pages == 1, $sformatf("pin order: cycle %0d, %0d pages used with one frame pinned, expected 1",
                                           cycle, used_pages));

    // and gives it back once released
    pin_hold[0] = '0;
    start = cycle;
    while (!first.freed && cycle - start <= FREE_AFTER_RELEASE + 2) @(posedge clk);
    expect_true(first.freed, $sformatf("pin order: cycle %0d, frame %0d not freed %0d cycles after its pin was released",
                                       cycle, first.idx, cycle - start));
    settle();
    directory_check();
    counters_check("pin order");
    expect_true(used_pages == 0, $sformatf("pin order: %0d pages used at the end", used_pages));
  endtask

  // Frees caught while commits hold the table are pinned on pins[1]. The
  // unit must let the pinned free go and serve the other frames meanwhile.
  task automatic test_pin_after_pick();
    reset_all(4096, $urandom_range(0, 5000), 3);
    slave_knobs(100, 100, 20, 80);
    for (int round = 0; round < 6; round++) begin
      frame_c          victims[$];
      frame_c          fillers[$];
      longint unsigned start;
      int unsigned     swaps_seen;
      bit              done;

      // one-page frames to migrate, and frames written but not committed
      for (int i = 0; i < 8; i++) begin
        build_frame(i, $urandom_range(HDR_BYTES + 1, 256));
        victims.push_back(last_built);
      end
      for (int i = 0; i < 32; i++) begin
        frame_c f;
        prepare_frame(16 + i, $urandom_range(HDR_BYTES + 1, 64), f);
        if (f != null) fillers.push_back(f);
      end

      // four commits after every swap keep the table from the free
      pick_catch = 1;
      command(CMD_MIGRATE_ALL, '0);
      start = cycle;
      swaps_seen = model_migrated;
      done = 0;
      while (!done) begin
        @(posedge clk);
        if (model_migrated != swaps_seen && fillers.size() != 0) begin
          frame_c burst[$];
          swaps_seen = model_migrated;
          while (burst.size() < 4 && fillers.size() != 0) burst.push_back(fillers.pop_front());
          commit_frames(burst);
        end
        done = 1;
        foreach (victims[i]) if (!victims[i].freed) done = 0;
        if (!done && cycle - start > PICK_ROUND_LIMIT) begin
          fail($sformatf("pin after pick: round %0d, cycle %0d: frames not freed %0d cycles after MIGRATE_ALL",
                         round, cycle, cycle - start));
          break;
        end
      end
      pick_catch = 0;
      while (pick_state != PICK_IDLE) @(posedge clk);
      commit_frames(fillers);
      migrate_all();
    end
    directory_check();
    counters_check("pin after pick");
    expect_true(picks_reached != 0,
                $sformatf("pin after pick: no free was pinned while presented with other work waiting (%0d pinned)",
                          picks));
    $display("tb: pin after pick: %0d frees pinned while presented, %0d of them with other work waiting",
             picks, picks_reached);
  endtask

  // Evictions caught in the cycle the client first presents them, with other
  // frames in flight or waiting for their free, are pinned on pins[1]. The
  // unit must let the eviction go, serve the other frames while the pin is
  // held, and ask for the eviction again once it is released. No frame is
  // committed while an eviction is caught, so the victim stays COLD.
  task automatic test_evict_after_pick();
    reset_all($urandom_range(24, 40), $urandom_range(0, 5000), 3);
    slave_knobs(100, 100, 20, 80);
    for (int round = 0; round < EVICT_ROUNDS; round++) begin
      for (int i = 0; i < 8; i++) build_frame($urandom_range(0, STREAMS_USED - 1), random_bytes());
      evict_catch = 1;
      migrate_all();
      evict_catch = 0;
      while (evict_state != EVICT_IDLE) @(posedge clk);
    end
    migrate_all();
    directory_check();
    counters_check("evict after pick");
    expect_true(used_pages == 0, $sformatf("evict after pick: %0d hot pages used at the end",
                                           used_pages));
    expect_true(evicts_reached != 0,
                $sformatf("evict after pick: no eviction was pinned while presented with another frame waiting on the table (%0d pinned)",
                          evicts_caught));
    $display("tb: evict after pick: %0d blocks, %0d evictions pinned while presented, %0d of them with another frame waiting on the table, %0d swaps and frees of other frames under the pins, longest release to eviction %0d cycles",
             cfg.cold_blocks, evicts_caught, evicts_reached, evict_served_total, evict_done_max);
  endtask

  initial begin
    #1;
    forever begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  int unsigned seed;
  string       only;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    errors = 0;
    checks = 0;
    next_key = 0;
    takes = 0;
    frees = 0;
    frees_waited = 0;
    free_idle_max = 0;
    picks = 0;
    picks_reached = 0;
    evicts_caught = 0;
    evicts_reached = 0;
    evict_served_total = 0;
    evict_done_max = 0;
    evictions_waited = 0;
    requeues = 0;
    aw_count = 0;
    w_beats = 0;
    max_open_bursts = 0;
    wrapped_frames = 0;
    w_measure = 0;
    w_measured = 0;
    rst_n = 1'b0;
    cfg = '0;
    slave_knobs(100, 100, 1, 4);

    if (!$value$plusargs("only=%s", only)) only = "";
    if (only == "" || only == "ring") test_ring();
    if (only == "" || only == "in_flight") test_in_flight();
    takes = 0;
    aw_count = 0;
    if (only == "" || only == "triggers") test_triggers();
    requeues = 0;
    if (only == "" || only == "errors") test_errors();
    if (only == "" || only == "pins") test_pins();
    if (only == "" || only == "pin_order") test_pin_order();
    if (only == "" || only == "pin_after_pick") test_pin_after_pick();
    if (only == "" || only == "evict_after_pick") test_evict_after_pick();

    $display("tb: %0d takes, %0d bursts, %0d beats, %0d frees (%0d waited on a pin), %0d evictions waited on a pin, %0d requeues",
             takes, aw_count, w_beats, frees, frees_waited, evictions_waited, requeues);
    $display("tb: longest free wait with the client idle: %0d cycles", free_idle_max);
    $display("tb: %0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors == 0) $display("PASS migrate");
    else $error("tb: FAIL");
    $finish;
  end

endmodule
