module tb;
  import kz_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned EVENT_LATENCY = 2;
  localparam int unsigned PIN_HOLD_MAX = 60;

  // ==========================================================================
  // CLOCK AND RESET
  // ==========================================================================
  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // DEVICE UNDER TEST
  // ==========================================================================
  logic                 init_done;
  logic                 commit_valid;
  kz_commit_t           commit;
  logic                 commit_ready;
  logic                 check_valid;
  kz_frame_idx_t        check_idx;
  logic                 check_ready;
  logic                 check_rsp_valid;
  kz_tier_entry_t       check_rsp;
  logic                 hotq_nonempty;
  logic                 lookup_valid;
  kz_lookup_t           lookup;
  logic                 lookup_ready;
  logic                 lookup_rsp_valid;
  kz_tier_entry_t       lookup_rsp;
  kz_pin_t        [1:0] pins;
  logic                 dir_valid;
  kz_frame_idx_t        dir_idx;
  logic                 dir_rsp_valid;
  kz_tier_entry_t       dir_rsp;
  logic                 head_valid;
  kz_frame_idx_t        head_idx;
  logic                 pop_want;
  logic                 pop;
  logic                 upd_valid;
  kz_frame_idx_t        upd_idx;
  kz_tier_entry_t       upd_entry;
  logic                 upd_ready;
  logic                 push;
  logic                 read_valid;
  kz_frame_idx_t        read_idx;
  logic                 read_ready;
  logic                 read_rsp_valid;
  kz_tier_entry_t       read_rsp;
  logic                 evict_valid;
  kz_commit_t           evict;
  logic                 evict_ready;
  logic                 evict_hit;
  logic                 free_valid;
  kz_frame_idx_t        free_idx;
  logic                 free_ready;
  kz_tier_evt_t         evt;

  assign pop = pop_want && head_valid;

  kz_tier u_tier (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .init_done_o         (init_done),
      .commit_valid_i      (commit_valid),
      .commit_i            (commit),
      .commit_ready_o      (commit_ready),
      .check_valid_i       (check_valid),
      .check_idx_i         (check_idx),
      .check_ready_o       (check_ready),
      .check_rsp_valid_o   (check_rsp_valid),
      .check_rsp_o         (check_rsp),
      .hotq_nonempty_o     (hotq_nonempty),
      .lookup_valid_i      (lookup_valid),
      .lookup_i            (lookup),
      .lookup_ready_o      (lookup_ready),
      .lookup_rsp_valid_o  (lookup_rsp_valid),
      .lookup_rsp_o        (lookup_rsp),
      .pins_i              (pins),
      .dir_valid_i         (dir_valid),
      .dir_idx_i           (dir_idx),
      .dir_rsp_valid_o     (dir_rsp_valid),
      .dir_rsp_o           (dir_rsp),
      .migrate_head_valid_o(head_valid),
      .migrate_head_o      (head_idx),
      .migrate_pop_i       (pop),
      .migrate_upd_valid_i (upd_valid),
      .migrate_upd_idx_i   (upd_idx),
      .migrate_upd_entry_i (upd_entry),
      .migrate_upd_ready_o (upd_ready),
      .migrate_push_i      (push),
      .migrate_read_valid_i(read_valid),
      .migrate_read_idx_i  (read_idx),
      .migrate_read_ready_o(read_ready),
      .migrate_read_rsp_valid_o(read_rsp_valid),
      .migrate_read_rsp_o  (read_rsp),
      .migrate_evict_valid_i(evict_valid),
      .migrate_evict_i     (evict),
      .migrate_evict_ready_o(evict_ready),
      .migrate_evict_hit_o (evict_hit),
      .migrate_free_valid_i(free_valid),
      .migrate_free_idx_i  (free_idx),
      .migrate_free_ready_o(free_ready),
      .evt_o               (evt)
  );

  // ==========================================================================
  // MODEL
  // ==========================================================================
  typedef struct {
    kz_tier_evt_e    kind;
    kz_frame_idx_t   idx;
    longint unsigned due;
  } event_t;

  kz_tier_entry_t table_model            [FRAMES];
  kz_frame_idx_t  queue_model            [     $];
  event_t         events_due             [     $];
  int unsigned    pin_left               [     2];
  int unsigned    errors;
  int unsigned    checks;

  // traffic knobs, in percent per cycle
  int unsigned    commit_percent;
  int unsigned    upd_percent;
  int unsigned    check_percent;
  int unsigned    lookup_percent;
  int unsigned    dir_percent;
  int unsigned    pop_percent;
  int unsigned    pin_bias_percent;
  int unsigned    read_percent;
  int unsigned    evict_percent;
  int unsigned    free_percent;

  // coverage of the rules
  int unsigned    commits;
  int unsigned    commits_waited_on_pin;
  int unsigned    evicts_waited_on_pin;
  int unsigned    retires;
  int unsigned    swaps;
  int unsigned    evicts;
  int unsigned    queue_full_cycles;
  int unsigned    dir_answers;
  int unsigned    lookups_granted;
  int unsigned    commit_wait;
  int unsigned    commit_wait_evict;
  int unsigned    requeues;
  int unsigned    reads_answered;
  int unsigned    evict_hits;
  int unsigned    evict_misses;
  int unsigned    evicts_cas_waited;
  int unsigned    frees_evt;
  int unsigned    faults;
  int unsigned    frees_waited;
  bit             read_outstanding;
  kz_frame_idx_t  read_outstanding_idx;
  bit             evict_pinned_seen;
  bit             free_pinned_seen;
  bit             hold_check_in_reset;
  kz_frame_idx_t  dir_pending            [     $];
  bit             dir_outstanding;
  kz_frame_idx_t  dir_outstanding_idx;
  bit             check_outstanding;
  kz_frame_idx_t  check_outstanding_idx;
  bit             lookup_outstanding;
  kz_frame_idx_t  lookup_outstanding_idx;

  function automatic void fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endfunction

  function automatic void compare(input string what, input kz_tier_entry_t seen,
                                  input kz_tier_entry_t expected);
    checks++;
    if (seen !== expected) fail($sformatf("%s: entry %016h, model %016h", what, seen, expected));
  endfunction

  function automatic bit pinned(input kz_frame_idx_t idx);
    return (pins[0].valid && pins[0].idx == idx) || (pins[1].valid && pins[1].idx == idx);
  endfunction

  function automatic kz_tier_entry_t random_hot_entry();
    kz_tier_entry_t e;
    kz_hot_loc_t    loc;
    e              = '0;
    loc            = '0;
    e.state        = TIER_HOT;
    e.seq          = SEQ_W'($urandom);
    e.raw_len      = RAW_LEN_W'($urandom_range(1, 4096));
    e.pages        = FRAME_PAGES_W'($urandom_range(1, 17));
    loc.first_page = PAGE_W'($urandom);
    loc.last_page  = PAGE_W'($urandom);
    e.loc          = loc;
    return e;
  endfunction

  // Index in one of the given states, a pinned one by preference, never the
  // index that another request holds.
  function automatic int pick_index(input bit [7:0] states, input kz_frame_idx_t avoid,
                                    input bit avoid_valid);
    kz_frame_idx_t candidates[$];
    kz_frame_idx_t favoured  [$];
    for (int i = 0; i < FRAMES; i++) begin
      if (states[table_model[i].state] && !(avoid_valid && avoid == i)) begin
        candidates.push_back(i);
        if (pinned(i)) favoured.push_back(i);
      end
    end
    if (favoured.size() > 0 && $urandom_range(0, 99) < pin_bias_percent) begin
      return favoured[$urandom_range(0, favoured.size()-1)];
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  // ==========================================================================
  // REQUESTERS AND CHECKS
  // ==========================================================================
  // One block drives and checks every port so that the model changes in port
  // order: responses are compared first, then this cycle's write is applied,
  // then new requests are chosen.
  bit commit_pinned_seen;
  bit upd_pinned_seen;

  always @(posedge clk or negedge rst_n) begin
    int             pick;
    kz_tier_entry_t old_entry;
    kz_tier_entry_t next_entry;
    bit             commit_eligible;
    bit             upd_eligible;
    bit             commit_next_valid;
    kz_frame_idx_t  commit_next_idx;
    bit             upd_next_valid;
    kz_frame_idx_t  upd_next_idx;
    kz_frame_idx_t  dir_next_idx;

    if (!rst_n) begin
      commit_valid <= 1'b0;
      commit       <= '0;
      check_valid  <= hold_check_in_reset;
      check_idx    <= '0;
      lookup_valid <= 1'b0;
      lookup       <= '0;
      pins         <= '0;
      dir_valid    <= 1'b0;
      dir_idx      <= '0;
      upd_valid    <= 1'b0;
      upd_idx      <= '0;
      upd_entry    <= '0;
      push         <= 1'b0;
      read_valid   <= 1'b0;
      read_idx     <= '0;
      evict_valid  <= 1'b0;
      evict        <= '0;
      free_valid   <= 1'b0;
      free_idx     <= '0;
      read_outstanding = 0;
      evict_pinned_seen = 0;
      free_pinned_seen = 0;
      pop_want     <= 1'b0;
      pin_left[0] = 0;
      pin_left[1] = 0;
      dir_outstanding = 0;
      check_outstanding = 0;
      lookup_outstanding = 0;
      commit_pinned_seen = 0;
      upd_pinned_seen = 0;
      commit_wait = 0;
      commit_wait_evict = 0;
    end else begin
      // readiness rules
      commit_eligible = commit_valid && !pinned(commit.idx) && queue_model.size() < HOT_QUEUE_DEPTH;
      upd_eligible = upd_valid && !(upd_entry.state == TIER_EMPTY && pinned(upd_idx))
                  && !(push && queue_model.size() >= HOT_QUEUE_DEPTH);
      if (!init_done && (commit_ready || check_ready || lookup_ready || upd_ready)) begin
        fail("port ready during the init sweep");
      end
      if (commit_ready && pinned(commit.idx)) fail("commit finished while its index is pinned");
      if (upd_ready && upd_entry.state == TIER_EMPTY && pinned(upd_idx)) begin
        fail("pinned entry emptied");
      end
      if (init_done && commit_eligible && (check_ready || lookup_ready || upd_ready)) begin
        fail("a request passed a commit");
      end
      if (upd_eligible && (check_ready || lookup_ready || read_ready || free_ready)) begin
        fail("a request passed an update");
      end
      if (read_valid && (check_ready || lookup_ready)) fail("a lookup or check passed a read");
      if (free_valid && !pinned(free_idx) && (check_ready || lookup_ready || read_ready)) begin
        fail("a request passed a free");
      end
      if (free_ready && pinned(free_idx)) fail("free granted while pinned");
      if (evict_valid && pinned(evict.idx)) evict_pinned_seen = 1;
      if (free_valid && pinned(free_idx)) free_pinned_seen = 1;
      if (check_valid && lookup_ready) fail("a lookup passed a check");
      if (commit_valid && pinned(commit.idx)) commit_pinned_seen = 1;
      // An eviction holds the port for three cycles.
      commit_wait = (init_done && commit_eligible && !commit_ready) ? commit_wait + 1 : 0;
      commit_wait_evict = (commit_wait == 0) ? 0
                        : commit_wait_evict + ((u_tier.evict_hold_q || u_tier.evict_write_q) ? 1 : 0);
      if (commit_wait > commit_wait_evict + 1) fail("an eligible commit did not finish in time");
      if (upd_valid && upd_entry.state == TIER_EMPTY && pinned(upd_idx)) upd_pinned_seen = 1;
      if (queue_model.size() == HOT_QUEUE_DEPTH && commit_valid) begin
        queue_full_cycles++;
        if (commit_ready) fail("commit finished with the hot-frame queue full");
      end

      // responses, against the table before this cycle's write
      if (check_rsp_valid) begin
        if (!check_outstanding) fail("check response without a request");
        compare("check", check_rsp, table_model[check_outstanding_idx]);
        check_outstanding = 0;
      end
      if (lookup_rsp_valid) begin
        if (!lookup_outstanding) fail("lookup response without a request");
        compare("lookup", lookup_rsp, table_model[lookup_outstanding_idx]);
        lookup_outstanding = 0;
      end
      if (read_rsp_valid) begin
        if (!read_outstanding) fail("migration read response without a request");
        compare("migration read", read_rsp, table_model[read_outstanding_idx]);
        read_outstanding = 0;
        reads_answered++;
      end
      if (dir_rsp_valid) begin
        if (!dir_outstanding) fail("directory response without a request");
        compare("directory", dir_rsp, table_model[dir_outstanding_idx]);
        dir_outstanding = 0;
        dir_answers++;
      end

      // hot-frame queue and events
      checks++;
      if (hotq_nonempty != (queue_model.size() > 0)) fail("hotq_nonempty differs from the model");
      if (head_valid != (queue_model.size() > 0)) fail("queue head valid differs from the model");
      if (head_valid && queue_model.size() > 0 && head_idx != queue_model[0]) begin
        fail($sformatf("queue head %0d, model %0d", head_idx, queue_model[0]));
      end
      if (pop) void'(queue_model.pop_front());

      if (evt.valid) begin
        checks++;
        if (events_due.size() == 0) begin
          fail($sformatf("unexpected event %0d at %0d", evt.kind, evt.idx));
        end else begin
          if (evt.kind != events_due[0].kind || evt.idx != events_due[0].idx) begin
            fail($sformatf(
                 "event %0d at %0d, expected %0d at %0d",
                 evt.kind,
                 evt.idx,
                 events_due[0].kind,
                 events_due[0].idx
                 ));
          end
          void'(events_due.pop_front());
        end
      end
      if (events_due.size() > 0 && cycle > events_due[0].due) fail("event late or missing");

      // this cycle's write
      if (commit_valid && commit_ready) begin
        old_entry = table_model[commit.idx];
        if (!(old_entry.state inside {TIER_EMPTY, TIER_COLD}))
          fail("testbench committed over a live frame");
        if (old_entry.state != TIER_EMPTY) begin
          events_due.push_back('{TIER_EVT_RETIRE, commit.idx, cycle + EVENT_LATENCY});
          retires++;
        end
        table_model[commit.idx] = commit.entry;
        queue_model.push_back(commit.idx);
        commits++;
        if (commit_pinned_seen) commits_waited_on_pin++;
        commit_pinned_seen = 0;
        commit_valid <= 1'b0;
      end
      if (evict_valid && evict_ready) begin
        bit expected_hit;
        old_entry = table_model[evict.idx];
        expected_hit = old_entry.state == TIER_COLD && old_entry.seq == evict.entry.seq
                    && old_entry.loc == evict.entry.loc;
        checks++;
        if (evict_hit != expected_hit) begin
          fail($sformatf("eviction of %0d hit %0b, model %0b", evict.idx, evict_hit, expected_hit));
        end
        if (evict_hit) begin
          events_due.push_back('{TIER_EVT_EVICT, evict.idx, cycle + EVENT_LATENCY});
          table_model[evict.idx] = '0;
          evict_hits++;
          if (evict_pinned_seen) evicts_cas_waited++;
        end else begin
          evict_misses++;
        end
        evict_pinned_seen = 0;
        evict_valid <= 1'b0;
      end
      if (free_valid && free_ready) begin
        events_due.push_back('{TIER_EVT_FREE, free_idx, cycle + EVENT_LATENCY});
        frees_evt++;
        if (free_pinned_seen) frees_waited++;
        free_pinned_seen = 0;
        free_valid <= 1'b0;
      end
      if (upd_valid && upd_ready) begin
        if (push) begin
          queue_model.push_back(upd_idx);
          requeues++;
        end
        if (upd_entry.state == TIER_COLD) begin
          events_due.push_back('{TIER_EVT_SWAP, upd_idx, cycle + EVENT_LATENCY});
          swaps++;
        end
        if (upd_entry.state == TIER_FAULTED) begin
          events_due.push_back('{TIER_EVT_FAULT, upd_idx, cycle + EVENT_LATENCY});
          faults++;
        end
        if (upd_entry.state == TIER_EMPTY) begin
          events_due.push_back('{TIER_EVT_EVICT, upd_idx, cycle + EVENT_LATENCY});
          evicts++;
          if (upd_pinned_seen) evicts_waited_on_pin++;
        end
        upd_pinned_seen = 0;
        table_model[upd_idx] = upd_entry;
        upd_valid <= 1'b0;
        push      <= 1'b0;
      end
      if (read_valid && read_ready) begin
        read_outstanding = 1;
        read_outstanding_idx = read_idx;
        read_valid <= 1'b0;
      end

      // reads granted this cycle
      if (check_valid && check_ready) begin
        check_outstanding = 1;
        check_outstanding_idx = check_idx;
        check_valid <= 1'b0;
      end
      if (lookup_valid && lookup_ready) begin
        lookup_outstanding = 1;
        lookup_outstanding_idx = lookup.idx;
        lookups_granted++;
        pins[lookup.pin_slot] <= '{valid: 1'b1, idx: lookup.idx, seq: lookup.seq};
        pin_left[lookup.pin_slot] = $urandom_range(1, PIN_HOLD_MAX);
        lookup_valid <= 1'b0;
      end

      // pins expire
      for (int s = 0; s < 2; s++) begin
        if (pins[s].valid && !(lookup_valid && lookup_ready && lookup.pin_slot == s)) begin
          if (pin_left[s] <= 1) pins[s].valid <= 1'b0;
          else pin_left[s]--;
        end
      end

      // new requests
      dir_valid <= 1'b0;
      dir_idx   <= kz_frame_idx_t'($urandom);
      pop_want  <= $urandom_range(0, 99) < pop_percent;

      commit_next_valid = commit_valid && !commit_ready;
      commit_next_idx   = commit.idx;
      upd_next_valid    = upd_valid && !upd_ready;
      upd_next_idx      = upd_idx;

      if (!commit_next_valid && $urandom_range(0, 99) < commit_percent) begin
        pick = pick_index(8'b0001_0001, upd_next_idx, upd_next_valid);
        if (pick >= 0) begin
          commit_next_valid = 1;
          commit_next_idx   = kz_frame_idx_t'(pick);
          commit_valid <= 1'b1;
          commit.idx   <= kz_frame_idx_t'(pick);
          commit.entry <= random_hot_entry();
        end
      end

      if (!upd_next_valid && $urandom_range(0, 99) < upd_percent) begin
        pick = pick_index(8'b0001_1110, commit_next_idx, commit_next_valid);
        if (pick >= 0) begin
          next_entry = table_model[pick];
          case (next_entry.state)
            TIER_HOT: next_entry.state = TIER_MIGRATING;
            TIER_MIGRATING: begin
              if ($urandom_range(0, 3) == 0) begin
                next_entry.state = TIER_FAULTED;
              end else begin
                next_entry.state = TIER_COLD;
                next_entry.loc   = COLD_BLOCK_W'($urandom);
              end
            end
            TIER_FAULTED: next_entry.state = $urandom_range(0, 1) ? TIER_HOT : TIER_MIGRATING;
            default: next_entry = '0;
          endcase
          upd_valid <= 1'b1;
          upd_idx   <= kz_frame_idx_t'(pick);
          upd_entry <= next_entry;
          push      <= table_model[pick].state == TIER_FAULTED && next_entry.state == TIER_HOT;
        end
      end

      // migration reads, evictions that match or not, frees
      if ((!read_valid || read_ready) && !read_outstanding && $urandom_range(0, 99) < read_percent) begin
        read_valid <= 1'b1;
        read_idx   <= kz_frame_idx_t'($urandom);
      end
      if (!evict_valid && $urandom_range(0, 99) < evict_percent) begin
        pick = pick_index(8'b0001_0000, commit_next_idx, commit_next_valid);
        if (pick < 0 || $urandom_range(0, 3) == 0) pick = $urandom_range(0, FRAMES - 1);
        evict_valid     <= 1'b1;
        evict.idx       <= kz_frame_idx_t'(pick);
        evict.entry     <= table_model[pick];
        if ($urandom_range(0, 3) == 0) evict.entry.seq <= table_model[pick].seq + 1'b1;
        if ($urandom_range(0, 3) == 0) evict.entry.loc <= table_model[pick].loc ^ 24'h1;
      end
      if (!free_valid && $urandom_range(0, 99) < free_percent) begin
        pick = pick_index(8'b0001_0000, '0, 1'b0);
        if (pick < 0) pick = $urandom_range(0, FRAMES - 1);
        free_valid <= 1'b1;
        free_idx   <= kz_frame_idx_t'(pick);
      end

      if ((!check_valid || check_ready) && $urandom_range(0, 99) < check_percent) begin
        check_valid <= 1'b1;
        check_idx   <= kz_frame_idx_t'($urandom);
      end

      // A lookup goes to a free pin slot, as the read port does it.
      if ((!lookup_valid || lookup_ready) && $urandom_range(0, 99) < lookup_percent) begin
        for (int s = 0; s < 2; s++) begin
          if (!pins[s].valid && !(lookup_valid && lookup_ready && lookup.pin_slot == s)) begin
            pick = $urandom_range(0, 3) == 0 ? int'($urandom_range(0, FRAMES - 1)) :
                pick_index(8'b0001_1111, '0, 1'b0);
            lookup_valid    <= 1'b1;
            lookup.idx      <= kz_frame_idx_t'(pick);
            lookup.seq      <= table_model[pick].seq;
            lookup.pin_slot <= 1'(s);
            break;
          end
        end
      end

      if (!dir_outstanding && !dir_valid && (dir_pending.size() > 0 || $urandom_range(
              0, 99
          ) < dir_percent)) begin
        dir_next_idx = (dir_pending.size() > 0) ? dir_pending.pop_front() : kz_frame_idx_t'($urandom);
        dir_valid <= 1'b1;
        dir_idx   <= dir_next_idx;
        dir_outstanding = 1;
        dir_outstanding_idx = dir_next_idx;
      end
    end
  end

  initial begin
    #1;
    forever begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // TEST STEPS
  // ==========================================================================
  task automatic quiet();
    commit_percent = 0;
    upd_percent    = 0;
    check_percent  = 0;
    lookup_percent = 0;
    dir_percent    = 0;
    read_percent   = 0;
    evict_percent  = 0;
    free_percent   = 0;
    while (commit_valid || upd_valid || check_valid || lookup_valid || dir_outstanding
           || read_valid || read_outstanding || evict_valid || free_valid
           || dir_pending.size() > 0 || check_outstanding || lookup_outstanding
           || events_due.size() > 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic traffic(input int unsigned cycles);
    commit_percent   = $urandom_range(5, 40);
    upd_percent      = $urandom_range(5, 40);
    check_percent    = $urandom_range(0, 40);
    lookup_percent   = $urandom_range(5, 60);
    dir_percent      = $urandom_range(0, 20);
    pop_percent      = $urandom_range(10, 60);
    pin_bias_percent = $urandom_range(10, 50);
    read_percent     = $urandom_range(0, 30);
    evict_percent    = $urandom_range(0, 20);
    free_percent     = $urandom_range(0, 20);
    repeat (cycles) @(posedge clk);
    quiet();
  endtask

  // A check held from reset is granted in the first cycle after the sweep.
  task automatic reset_and_init();
    longint unsigned released;
    longint unsigned granted;
    for (int i = 0; i < FRAMES; i++) table_model[i] = '0;
    queue_model.delete();
    events_due.delete();
    dir_pending.delete();
    hold_check_in_reset = 1;
    @(negedge clk);
    check_valid = 1'b1;
    rst_n = 1'b1;
    released = cycle;
    do @(posedge clk); while (!(check_valid && check_ready));
    granted = cycle;
    hold_check_in_reset = 0;
    checks++;
    if (granted - released != FRAMES) begin
      fail($sformatf("first check granted %0d cycles after reset", granted - released));
    end
  endtask

  // Every entry reads EMPTY after the sweep.
  task automatic sweep_check();
    for (int i = 0; i < FRAMES; i++) dir_pending.push_back(kz_frame_idx_t'(i));
    quiet();
  endtask

  // Migration moves every entry on until most are EMPTY.
  task automatic drain(input int unsigned cycles);
    upd_percent = 100;
    repeat (cycles) @(posedge clk);
    quiet();
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    errors = 0;
    checks = 0;
    commits = 0;
    commits_waited_on_pin = 0;
    evicts_waited_on_pin = 0;
    retires = 0;
    swaps = 0;
    evicts = 0;
    queue_full_cycles = 0;
    dir_answers = 0;
    lookups_granted = 0;
    hold_check_in_reset = 0;
    requeues = 0;
    reads_answered = 0;
    evict_hits = 0;
    evict_misses = 0;
    evicts_cas_waited = 0;
    frees_evt = 0;
    faults = 0;
    frees_waited = 0;
    read_percent = 0;
    evict_percent = 0;
    free_percent = 0;
    commit_percent = 0;
    upd_percent = 0;
    check_percent = 0;
    lookup_percent = 0;
    dir_percent = 0;
    pop_percent = 50;
    pin_bias_percent = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);

    reset_and_init();
    sweep_check();
    for (int round = 0; round < 6; round++) traffic(20000);

    // fill the hot-frame queue, then drain it
    drain(20000);
    pop_percent = 0;
    commit_percent = 100;
    lookup_percent = 20;
    pin_bias_percent = 30;
    repeat (5000) begin
      @(posedge clk);
      if (queue_full_cycles >= 200) break;
    end
    pop_percent = 100;
    quiet();
    traffic(20000);

    // reset in mid-traffic
    commit_percent = 40;
    upd_percent = 40;
    check_percent = 40;
    lookup_percent = 40;
    dir_percent = 20;
    repeat (5000) @(posedge clk);
    #2;
    rst_n = 1'b0;
    #1;
    checks++;
    if (init_done || commit_ready || check_ready || lookup_ready || upd_ready || check_rsp_valid
        || lookup_rsp_valid || dir_rsp_valid || head_valid || evt.valid || read_ready
        || read_rsp_valid || evict_ready || free_ready) begin
      fail("outputs active in reset");
    end
    commit_percent = 0;
    upd_percent = 0;
    check_percent = 0;
    lookup_percent = 0;
    dir_percent = 0;
    repeat (2) @(posedge clk);
    reset_and_init();
    sweep_check();
    for (int round = 0; round < 3; round++) traffic(20000);

    $display(
        "tb: %0d commits (%0d waited on a pin), %0d retires, %0d swaps, %0d faults, %0d evicts (%0d waited on a pin), %0d lookups, %0d directory reads, %0d cycles with the queue full",
        commits, commits_waited_on_pin, retires, swaps, faults, evicts, evicts_waited_on_pin,
        lookups_granted, dir_answers, queue_full_cycles);
    $display(
        "tb: %0d requeues, %0d migration reads, %0d evictions hit and %0d missed (%0d waited on a pin), %0d frees (%0d waited on a pin)",
        requeues, reads_answered, evict_hits, evict_misses, evicts_cas_waited, frees_evt,
        frees_waited);
    if (commits_waited_on_pin == 0 || evicts_waited_on_pin == 0 || retires == 0 || swaps == 0
        || faults == 0 || evicts == 0 || queue_full_cycles == 0 || requeues == 0
        || reads_answered == 0
        || evict_hits == 0 || evict_misses == 0 || evicts_cas_waited == 0 || frees_evt == 0
        || frees_waited == 0) begin
      fail("a rule was not reached");
    end
    $display("tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS tier");
    else $error("tb: FAIL");
    $finish;
  end

endmodule
