  // INTERRUPTS AND FIRST ACCESSES

  // irq_sources: every source of IRQ_STATUS raised in turn by its own event. Each one is checked
  // with IRQ_ENABLE off and on, survives writes of zero and of the other bits, is cleared by a
  // write of one, and is raised a second time with its enable already on.
  class kz_test_irq_sources extends kz_power_test;
    localparam int unsigned RING_BLOCKS = 20;
    localparam bit [31:0] RING_BASE = 32'h0400_0000;

    int unsigned plain = 9;  // RAW stream for drops, deny, watermark and eviction frames
    int unsigned faulty = 22;  // stream whose frame 0 always fails its migration
    int unsigned disabled = 41;
    bit [31:0] raised;  // bits the test expects in IRQ_STATUS now
    bit [13:0] cold_seq;  // a frame of `plain` that went COLD
    kz_cold_rule fault_rule;

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // irq_o follows IRQ_STATUS & IRQ_ENABLE once the write of either has completed
    task expect_pin(bit [31:0] enable, string when);
      env.cycles(2);
      tb_check(env.ctl.cb.irq === ((raised & enable & IRQ_ALL) != 0), $sformatf(
               "irq_o %b %s, IRQ_STATUS expected 0x%03h, IRQ_ENABLE 0x%03h",
               env.ctl.cb.irq,
               when,
               raised,
               enable
               ));
    endtask

    task set_enable(bit [31:0] enable, string when);
      bit [31:0] value;
      env.reg_write(ADDR_IRQ_ENABLE, enable);
      env.reg_read(ADDR_IRQ_ENABLE, value);
      tb_check_equal(value, enable & IRQ_ALL, $sformatf("IRQ_ENABLE read back %s", when));
      expect_pin(enable, when);
    endtask

    task expect_status(string when);
      bit [31:0] status;
      env.reg_read(ADDR_IRQ_STATUS, status);
      if (status != raised)
        tb_fail($sformatf("IRQ_STATUS 0x%03h %s, expected 0x%03h", status, when, raised));
    endtask

    // Every bit cleared, so that each source starts from zero
    task clear_all(string when);
      env.reg_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
      raised = 0;
      expect_status($sformatf("after clearing every bit %s", when));
    endtask

    task expect_count(kz_counter_e index, string when);
      bit [31:0] value;
      env.counter(index, value);
      tb_check_equal(value, env.sb.expected_count[index], $sformatf("%s %s", index.name(), when));
    endtask

    // One source through its checks. `bits` are all the bits its event sets, its own among them.
    task exercise(kz_irq_e source, bit [31:0] bits);
      string name = source.name();
      bit [31:0] own = 32'h1 << source;
      bit [31:0] others = IRQ_ALL & ~own;
      int unsigned evictions, faults;

      // first event with every source masked
      clear_all($sformatf("before %s", name));
      set_enable(0, $sformatf("masked before %s", name));
      evictions = env.cold.tracker.evictions;
      faults = env.cold.tracker.faulted;
      provoke(source, 0);
      raised = bits | side_bits(evictions, faults);
      expect_status($sformatf("after the first %s event", name));
      expect_pin(0, $sformatf("with %s set and IRQ_ENABLE zero", name));

      // the mask
      set_enable(own, $sformatf("with %s set and enabled", name));
      set_enable(others & ~bits, $sformatf("with %s set and only sources not set enabled", name));
      set_enable(IRQ_ALL, $sformatf("with %s set and every source enabled", name));

      // W1C: zeros clear nothing, ones of the other bits leave it
      env.reg_write(ADDR_IRQ_STATUS, 0);
      expect_status($sformatf("after writing zero with %s set", name));
      expect_pin(IRQ_ALL, $sformatf("after writing zero with %s set", name));
      env.reg_write(ADDR_IRQ_STATUS, ~own);
      raised = own;
      expect_status($sformatf("after writing one to every other bit with %s set", name));
      expect_pin(own, $sformatf("after writing the other bits with %s set", name));
      env.reg_write(ADDR_IRQ_STATUS, own);
      raised = 0;
      expect_status($sformatf("after writing one to %s", name));
      expect_pin(IRQ_ALL, $sformatf("after %s was cleared", name));

      // second event with its own enable on
      set_enable(own, $sformatf("before the second %s event", name));
      evictions = env.cold.tracker.evictions;
      faults = env.cold.tracker.faulted;
      provoke(source, 1);
      raised = bits | side_bits(evictions, faults);
      expect_status($sformatf("after the second %s event", name));
      expect_pin(own, $sformatf("after the second %s event", name));
      env.reg_write(ADDR_IRQ_STATUS, own);
      raised = bits & ~own;
      expect_status($sformatf("after clearing the second %s event", name));
      expect_pin(own, $sformatf("after clearing the second %s event", name));
      clear_all($sformatf("after %s", name));
      set_enable(0, $sformatf("after %s", name));
    endtask

    // Migration for one source can also evict or fault, which the ring model tells
    function bit [31:0] side_bits(int unsigned evictions, int unsigned faults);
      bit [31:0] bits = 0;
      if (env.cold.tracker.evictions != evictions) bits[IRQ_EVICTION] = 1;
      if (env.cold.tracker.faulted != faults) bits[IRQ_MIG_FAULT] = 1;
      return bits;
    endfunction

    // EVENTS
    task provoke(kz_irq_e source, bit again);
      case (source)
        IRQ_DROP: drop_event(again);
        IRQ_STREAM_BLOCKED: blocked_event();
        IRQ_MIG_FAULT: fault_event(again);
        IRQ_EVICTION: eviction_event();
        IRQ_READ_ERROR: read_error_event(again);
        IRQ_CRC_ERROR: crc_event(again);
        IRQ_CFG_ERROR: cfg_event(again);
        IRQ_HOT_HIGH: hot_high_event();
        IRQ_Q_DENY: deny_event();
        default: tb_fail($sformatf("no event for interrupt source %0d", source));
      endcase
      env.cycles(4);
    endtask

    // A format drop, then a record of a disabled stream
    task drop_event(bit again);
      kz_axis_item item;
      if (!again) begin
        item = kz_axis_item::from_record(make_record(plain, 11), EXPECT_DROP_FORMAT);
        item.keep[1] = 4'b0101;
        env.source.send(item);
      end else begin
        item = dropped(disabled, 20, EXPECT_DROP_DISABLED);
        item.gap = 3;
      end
      env.settle(600);
      expect_count(again ? CNT_DROP_DISABLED : CNT_DROP_FORMAT, "after a drop");
    endtask

    // A frame open under Q_POLICY 0 denies the request
    task deny_event();
      void'(good(plain, 40));
      env.settle(600);
      set_policy(0);
      q_lower();
      q_expect(Q_DENIED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, "with a frame open");
      q_raise("after a deny");
      env.flush_stream(plain);
      env.sb.expected_count[CNT_Q_DENIES] = env.q.denies;
      expect_count(CNT_Q_DENIES, "after a deny");
    endtask

    // A burst of an entry that holds no frame
    task read_error_event(bit again);
      kz_read_burst burst = kz_read_burst::make(read_address(again ? 50 : 49, 3, 0), 8'd3);
      byte unsigned none[$];
      bit have[$];
      env.host.read(burst);
      env.host.wait_burst(burst);
      env.check_burst(burst, 0, 0, none, have);
      env.cycles(4);
      env.sb.expected_count[CNT_READ_ERRORS] = env.sb.read_error_bursts;
      expect_count(CNT_READ_ERRORS, "after a read of an empty entry");
    endtask

    task cfg_event(bit again);
      if (!again) env.reg_write(ADDR_FRAME_LIMIT, 255);
      else env.reg_write(ADDR_HOT_WM, {7'b0, 9'd50, 7'b0, 9'd50});
    endtask

    // Watermarks at 2 and 4 pages: a frame of five pages crosses HOT_HIGH, and migration takes
    // it back below HOT_LOW so that the next one crosses again
    task hot_high_event();
      bit [13:0] seq;
      bit [63:0] entry;
      set_watermarks(2, 4);
      commit_frame(plain, lengths_for_pages(5), seq, 0);
      wait_state(plain, seq, MODEL_COLD, 40000, entry);
      board.wait_idle();
      cold_seq = seq;
      set_watermarks(189, 190);
    endtask

    // Frames of five pages migrate until the ring wraps over the oldest COLD frame
    task eviction_event();
      int unsigned evictions = env.cold.tracker.evictions;
      for (int f = 0; f < 6 && env.cold.tracker.evictions == evictions; f++) begin
        bit [13:0] seq;
        bit [63:0] entry;
        commit_frame(plain, lengths_for_pages(5), seq);
        migrate_all();
        wait_state(plain, seq, MODEL_COLD, 40000, entry);
        board.wait_idle();
        cold_seq = seq;
      end
      tb_check(env.cold.tracker.evictions > evictions, "no eviction predicted after six frames");
      env.sb.expected_count[CNT_EVICTIONS] = env.cold.tracker.evictions;
      expect_count(CNT_EVICTIONS, "after a wrap of the ring");
    endtask

    // Frame 0 of `faulty` fails every burst. With RETRY_LIMIT 0 its first failure faults it, and a
    // requeue faults it again.
    task fault_event(bit again);
      bit [13:0] seq;
      bit [63:0] entry;
      if (!again) begin
        fault_rule = env.cold.fail_frame(6'(faulty), 0, RESP_SLVERR);
        commit_frame(faulty, '{100}, seq);
      end else begin
        requeue(faulty, 0);
        env.cycles(40);
      end
      migrate_all();
      wait_state(faulty, 0, MODEL_FAULTED, 40000, entry);
      board.wait_idle();
      env.sb.expected_count[CNT_MIG_FAULTS] = env.cold.tracker.faulted;
      env.sb.expected_count[CNT_MIG_RETRIES] = env.cold.tracker.reissues;
      tb_check_equal(env.cold.tracker.faulted, again ? 2 : 1, "faults predicted by the ring model");
      expect_count(CNT_MIG_FAULTS, "after a fault");
      expect_count(CNT_MIG_RETRIES, "after a fault with RETRY_LIMIT 0");
    endtask

    // Frames 1 to 15 of `faulty` commit, and a record of frame 16 finds entry 0 FAULTED
    task blocked_event();
      kz_axis_item item;
      bit [31:0] status;
      bit [13:0] seq;
      next_seq(faulty, seq);
      while (seq < SLOTS) begin
        commit_frame(faulty, '{60}, seq);
        next_seq(faulty, seq);
      end
      item = good(faulty, 30);
      board.expect_blocked(item);
      env.settle(600);
      env.stream_status(faulty, status);
      tb_check(status[5], "STREAM_STATUS.BLOCKED clear after a record found its entry FAULTED");
      expect_count(CNT_DROP_BLOCKED, "after a record of a blocked stream");
    endtask

    // A read of a COLD frame whose fetch sees a flipped bit: in the payload first, then in the
    // header. Nothing of a failed fetch is kept, so each burst fetches and fails again.
    task crc_event(bit again);
      bit [63:0] entry;
      kz_read_burst burst;
      kz_cold_rule rule;
      int unsigned block;
      env.dir_entry(plain, cold_seq, entry);
      tb_check(entry_holds(entry, cold_seq) && entry[2:0] == MODEL_COLD, $sformatf(
               "stream %0d frame %0d not COLD before the fetch (entry 0x%016h)",
               plain, cold_seq, entry));
      block = entry[58:35] + (again ? 0 : 1);
      rule = env.cold.corrupt_read(env.cold.block_address(block),
                                   env.cold.block_address(block) + COLD_BLOCK_BYTES - 1, 0);
      burst = kz_read_burst::make(read_address(plain, cold_seq, again ? 0 : 300), 8'd7);
      env.host.read(burst);
      env.host.wait_burst(burst);
      rule.enabled = 0;
      foreach (burst.resp[i])
      if (burst.resp[i] != RESP_SLVERR || burst.data[i] != 0) begin
        tb_fail($sformatf("beat %0d of a read whose cold fetch failed: RRESP %0d data 0x%08h", i,
                          burst.resp[i], burst.data[i]));
        break;
      end
      env.sb.read_error_bursts++;
      env.sb.crc_error_bursts++;
      env.sb.expected_count[CNT_CRC_ERRORS] = env.sb.crc_error_bursts;
      env.cycles(20);
      env.sb.expected_count[CNT_READ_ERRORS] = env.sb.read_error_bursts;
      expect_count(CNT_READ_ERRORS, "after a failed cold fetch");
      expect_count(CNT_CRC_ERRORS, "after a failed cold fetch");
    endtask

    virtual task body();
      bit [31:0] status;
      watch.start();
      enable_streams('{plain, faulty});
      set_ring(RING_BASE, RING_BLOCKS);
      set_watermarks(189, 190);
      set_retry_limit(0);
      random_latency(2, 20);
      env.reg_read(ADDR_IRQ_STATUS, status);
      tb_check_equal(status, 0, "IRQ_STATUS before any event");
      tb_check(env.ctl.cb.irq === 1'b0, "irq_o high after reset");

      exercise(IRQ_CFG_ERROR, 32'h1 << IRQ_CFG_ERROR);
      exercise(IRQ_READ_ERROR, 32'h1 << IRQ_READ_ERROR);
      exercise(IRQ_DROP, 32'h1 << IRQ_DROP);
      exercise(IRQ_Q_DENY, 32'h1 << IRQ_Q_DENY);
      exercise(IRQ_HOT_HIGH, 32'h1 << IRQ_HOT_HIGH);
      exercise(IRQ_EVICTION, 32'h1 << IRQ_EVICTION);
      exercise(IRQ_CRC_ERROR, (32'h1 << IRQ_CRC_ERROR) | (32'h1 << IRQ_READ_ERROR));
      exercise(IRQ_MIG_FAULT, 32'h1 << IRQ_MIG_FAULT);
      exercise(IRQ_STREAM_BLOCKED, (32'h1 << IRQ_STREAM_BLOCKED) | (32'h1 << IRQ_DROP));

      // the end of a tiering test: the faulted frame stays FAULTED and its stream blocked
      fault_rule.enabled = 0;
      board.blocked_stream[faulty] = 1;
      board.clear_irq();
      board.final_check(0);
      report_outcomes();
    endtask
  endclass

  // first_access: accesses on every port in the first cycle after reset, while the tier table's
  // init sweep runs. No port takes a transfer before the sweep ends, an APB access waits with
  // PREADY low, QACTIVE is high throughout, and each access then gets its normal answer.
  class kz_test_first_access extends kz_power_test;
    localparam int unsigned OPEN_EDGE = SYNC_EDGES + SWEEP_CYCLES;  // first edge a port may take
    // The specification forbids a transfer before OPEN_EDGE and gives no latest edge. The ports
    // register their inputs, so each access must complete within a few edges of the sweep's end.
    // An APB access then has its one wait state, so its bound is two edges.
    localparam int unsigned OPEN_SLACK = 4;
    localparam int unsigned APB_SLACK = 2;

    int unsigned qactive_low;  // sweep edges with QACTIVE low
    int unsigned sweep_edges;

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // QACTIVE over the edges that precede OPEN_EDGE, counted from the release
    task watch_sweep();
      qactive_low = 0;
      sweep_edges = 0;
      while (env.ctl.rst_n !== 1'b1) @(posedge env.ctl.clk_i);
      for (int edge_count = 1; edge_count < OPEN_EDGE; edge_count++) begin
        @(posedge env.ctl.clk_i);
        sweep_edges++;
        if (env.q.vif.qactive !== 1'b1) qactive_low++;
      end
    endtask

    // Reset with every agent quiet, then release with QREQn falling on the release edge when asked
    task reset_and_release(bit request);
      env.assert_reset();
      env.cycles(6);
      env.reactivate();
      watch.clear();
      fork
        watch_sweep();
      join_none
      @(env.ctl.cb);
      env.ctl.rst_n <= 1'b1;
      if (request) begin
        watch.new_request();
        watch.reset_edges = SYNC_EDGES;
        env.q.vif.cb.qreqn <= 1'b0;
        env.q.qreqn_q = 0;
        env.q.requests++;
      end
    endtask

    task expect_first(int unsigned port, string name, int unsigned slack = OPEN_SLACK);
      if (!first_accept_seen[port]) tb_fail($sformatf("%s: no transfer after the sweep", name));
      else if (first_accept_edge[port] < OPEN_EDGE || first_accept_edge[port] > OPEN_EDGE + slack)
        tb_fail($sformatf(
                "%s: first transfer on edge %0d after the release, expected %0d to %0d",
                name,
                first_accept_edge[port],
                OPEN_EDGE,
                OPEN_EDGE + slack
                ));
      else tb_note($sformatf("%s: first transfer on edge %0d", name, first_accept_edge[port]));
    endtask

    virtual task body();
      kz_axis_item record;
      kz_read_burst read;
      kz_write_burst write;
      kz_apb_item status_read;
      byte unsigned none[$];
      bit have[$];
      bit [31:0] value;
      watch.start();

      // every port at once: the request is denied for the waiting APB access long before the
      // sweep ends, and the accesses complete once it has ended
      env.assert_reset();
      env.cycles(6);
      env.reactivate();
      watch.clear();
      record = kz_axis_item::from_record(make_record(5, 13), EXPECT_DROP_DISABLED);
      read = kz_read_burst::make(read_address(5, 0, 0), 8'd3);
      write = new(read_address(5, 0, 0), 8'd2);
      status_read = new();
      status_read.addr = ADDR_STATUS;
      env.source.send(record);
      env.host.read(read);
      env.host.write(write);
      env.apb.queue.push_back(status_read);
      fork
        watch_sweep();
      join_none
      @(env.ctl.cb);
      env.ctl.rst_n <= 1'b1;
      watch.new_request();
      watch.reset_edges = SYNC_EDGES;
      env.q.vif.cb.qreqn <= 1'b0;
      env.q.qreqn_q = 0;
      env.q.requests++;
      // The block leaves reset on the second edge, so its edge 1 is the third edge of the release
      q_wait(64);
      tb_check(watch.answer == Q_DENIED && watch.answer_edge == Q_ANSWER_EDGES, $sformatf(
               "request with an APB access in the sweep: %s on the block's edge %0d, not deny on 4",
               watch.answer.name(),
               watch.answer_edge
               ));
      tb_check(!status_read.done, "APB access completed in the sweep");
      q_raise("after a deny in the sweep");
      while (!status_read.done) env.cycles(1);
      env.host.wait_burst(read);
      while (!write.done) env.cycles(1);
      env.wait_source_idle();
      env.sweep_done = 1;
      tb_check_equal(sweep_edges, OPEN_EDGE - 1, "sweep edges watched");
      tb_check_equal(qactive_low, 0, "sweep edges with QACTIVE low and accesses waiting");
      tb_check_equal(status_read.rdata, 1, "STATUS read presented in the first cycle");
      tb_check(!status_read.slverr, "PSLVERR on the STATUS read presented in the first cycle");
      expect_first(PORT_APB, "APB read of STATUS", APB_SLACK);
      expect_first(PORT_AXIS, "AXIS record");
      expect_first(PORT_AR, "AR of a read burst");
      expect_first(PORT_AW, "AW of a write burst");
      expect_first(PORT_W, "W of a write burst");
      env.check_burst(read, 0, 0, none, have);
      tb_check_equal(write.bresp, RESP_SLVERR, "B response of the write from the first cycle");
      env.settle(600);
      expect_counter(CNT_REC_ACCEPTED, 1, "after a record presented in the first cycle");
      expect_counter(CNT_DROP_DISABLED, 1, "after a record of a stream disabled by reset");
      expect_counter(CNT_READ_ERRORS, 1, "after a read of an empty entry in the first cycle");
      expect_counter(CNT_Q_DENIES, 1, "after a request denied in the sweep");
      expect_counter(CNT_Q_ACCEPTS, 0, "after a request denied in the sweep");
      env.reg_read(ADDR_IRQ_STATUS, value);
      tb_check_equal(value, (32'h1 << IRQ_DROP) | (32'h1 << IRQ_READ_ERROR) | (32'h1 << IRQ_Q_DENY),
                     "IRQ_STATUS after the first accesses");
      env.reg_write(ADDR_IRQ_STATUS, value);

      // the request alone: QACTIVE stays high for the sweep, and the request is accepted once it
      // has ended
      reset_and_release(1);
      q_wait(OPEN_EDGE + 64);
      tb_check(watch.answer == Q_ACCEPTED && watch.answer_edge + SYNC_EDGES >= OPEN_EDGE &&
               watch.answer_edge + SYNC_EDGES <= OPEN_EDGE + OPEN_SLACK, $sformatf(
               "request from the first cycle: %s on edge %0d, expected an accept on %0d to %0d",
               watch.answer.name(),
               watch.answer_edge + SYNC_EDGES,
               OPEN_EDGE,
               OPEN_EDGE + OPEN_SLACK
               ));
      tb_note($sformatf("request from the first cycle: %s on edge %0d after the release",
                        watch.answer.name(), watch.answer_edge + SYNC_EDGES));
      tb_check_equal(sweep_edges, OPEN_EDGE - 1, "sweep edges watched with a request alone");
      tb_check_equal(qactive_low, 0, "sweep edges with QACTIVE low and nothing presented");
      env.reg_read(ADDR_STATUS, value);
      tb_check_equal(value, 3, "STATUS read while stopped after the sweep");
      env.sweep_done = 1;
      q_raise("after an accept at the end of the sweep");
      expect_counter(CNT_Q_ACCEPTS, 1, "after a request accepted at the end of the sweep");
      expect_counter(CNT_Q_DENIES, 0, "after a request accepted at the end of the sweep");

      // nothing presented: ports open at the end of the sweep, and a fresh run is exact
      reset_and_release(0);
      env.wait_init_done();
      tb_check_equal(qactive_low, 0, "sweep edges with QACTIVE low after a quiet reset");
      enable_streams('{5, 33});
      for (int i = 0; i < 12; i++) void'(good(i % 2 ? 5 : 33, random_length()));
      board.final_check(0);
      report_outcomes();
    endtask
  endclass

  function automatic kz_test create_irq_test(string name, kz_env env);
    kz_test_irq_sources irq_sources;
    kz_test_first_access first_access;
    case (name)
      "irq_sources": begin
        irq_sources = new(name, env);
        return irq_sources;
      end
      "first_access": begin
        first_access = new(name, env);
        return first_access;
      end
      default: return null;
    endcase
  endfunction
