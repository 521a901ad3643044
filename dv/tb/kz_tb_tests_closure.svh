  // HEADER CHECK, DEMAND FETCH AND THE STOPPED STATE

  // cold_header_bytes: one bit of each header byte flipped on its way from the cold ring, on
  // frames of every mode. Each flip fails the fetch, and the frame reads back good without it.
  class kz_test_cold_header_bytes extends kz_cold_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Frames at even positions only, because a read of frame k stages frame k + 1 by prefetch
    task flip_case(int unsigned stream, bit [13:0] seq, int unsigned byte_index,
                   int unsigned bit_index);
      kz_cold_attempt attempt = cold_copy(stream, seq);
      kz_bytes_t content = content_of(stream, seq);
      kz_cold_rule rule;
      kz_read_burst burst;
      bit [31:0] errors_before, errors_after, status;
      int unsigned fetches;
      string fault;
      string what = $sformatf("stream %0d frame %0d, header byte %0d bit %0d flipped", stream, seq,
                              byte_index, bit_index);
      if (attempt == null || content.size() == 0) return;

      // the flip in place
      wait_reads_idle();
      board.clear_irq();
      env.counter(CNT_CRC_ERRORS, errors_before);
      rule = env.cold.corrupt_block_reads(attempt.start_block, byte_index / 8,
                                          64'h1 << (8 * (byte_index % 8) + bit_index));
      fault = predicted_fault(stream, seq);
      tb_check(fault != "", $sformatf("%s: the model predicts a good fetch", what));
      burst = kz_read_burst::make(read_address(stream, seq, 0),
                                  8'(ceil_div(content.size(), 4) - 1));
      read_bursts(stream, seq, '{burst}, what, fetches);
      tb_check_equal(fetches, 1, $sformatf("fetches for the read of %s", what));
      env.counter(CNT_CRC_ERRORS, errors_after);
      tb_check_equal(errors_after - errors_before, 1, $sformatf("CRC_ERRORS increase for %s", what));
      env.reg_read(ADDR_IRQ_STATUS, status);
      tb_check(status[IRQ_CRC_ERROR], $sformatf("IRQ CRC_ERROR not raised for %s", what));
      begin
        int unsigned slverr = 0;
        foreach (burst.resp[i]) slverr += burst.resp[i] == RESP_SLVERR;
        tb_note($sformatf("%s: %0d of %0d beats SLVERR, CRC_ERRORS up by %0d, IRQ CRC_ERROR %0b",
                          what, slverr, burst.beats(), errors_after - errors_before,
                          status[IRQ_CRC_ERROR]));
      end
      board.check_irq($sformatf("after %s", what));

      // the flip gone, the next read fetches again and is served
      rule.enabled = 0;
      wait_reads_idle();
      board.clear_irq();
      fault = predicted_fault(stream, seq);
      tb_check(fault == "", $sformatf("%s: the model predicts a fault on %s without the flip", what,
                                      fault));
      read_whole(stream, seq, READ_SEQUENTIAL, "", fetches);
      tb_check_equal(fetches, 1, $sformatf("fetches for the read after %s", what));
      env.counter(CNT_CRC_ERRORS, errors_before);
      tb_check_equal(errors_before, errors_after, $sformatf("CRC_ERRORS after the good read that followed %s", what));
      board.check_irq($sformatf("after the good read that followed %s", what));
    endtask

    virtual task body();
      kz_mode_stream sources[$];
      int unsigned streams[$];
      int unsigned offset = $urandom_range(7);

      sources.push_back(mode_stream(3, MODEL_RAW, 2));
      sources.push_back(mode_stream(22, MODEL_LZSS, 1));
      sources.push_back(mode_stream(41, MODEL_TS, 0));
      sources.push_back(mode_stream(60, MODEL_TS_LZSS, 2));
      streams = numbers(sources);
      configure(sources);
      set_ring(32'h2200_0000, 512);
      set_watermarks(189, 190);
      env.set_frame_limit(512);
      random_latency(2, 12);
      env.cold.read_latency = 6;
      env.cold.read_latency_max = 30;

      // frames 0 to 10 of every stream COLD, none retired
      fill_streams(sources, 11);
      foreach (streams[i]) begin
        bit [13:0] seq;
        next_seq(streams[i], seq);
        tb_check(seq >= 11 && seq <= SLOTS, $sformatf("stream %0d holds frames 0 to %0d", streams[i],
                                                      seq - 1));
        for (int f = 0; f <= 10; f += 2) expect_entry(streams[i], 14'(f), MODEL_COLD, "before flips");
      end

      // header byte b of frame 2 * (b / 4) of stream b % 4, the bit moving with the byte
      for (int b = 0; b < int'(MODEL_HEADER_BYTES); b++)
        flip_case(streams[b%4], 14'(2 * (b / 4)), b, (b + offset) % 8);
      board.check_counter(CNT_CRC_ERRORS, "after the header flips");
      board.check_counter(CNT_READ_ERRORS, "after the header flips");
      board.final_check();
    endtask
  endclass

  // cold_demand_priority: a demand miss on a COLD frame while the prefetch of a long frame runs,
  // against the same miss with no prefetch, at a fixed read latency of the cold memory
  class kz_test_cold_demand_priority extends kz_cold_test;
    localparam int unsigned LATENCY = 40;
    localparam int unsigned BLOCK_BEATS = 32;

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Cycles from the AR handshake of a burst of the frame to its first R beat
    task miss(input int unsigned stream, input bit [13:0] seq, output int unsigned latency);
      kz_read_burst burst = kz_read_burst::make(read_address(stream, seq, 0), 8'(15));
      int unsigned fetches;
      read_bursts(stream, seq, '{burst}, "", fetches);
      tb_check_equal(fetches, 1, $sformatf("fetches of stream %0d frame %0d for its miss", stream,
                                           seq));
      latency = burst.first_data_cycle - burst.accept_cycle;
    endtask

    // Both staging buffers refilled with frames of another stream
    task unstage(int unsigned stream);
      int unsigned fetches;
      wait_reads_idle();
      read_whole(stream, 0, READ_SEQUENTIAL, "", fetches);
      wait_reads_idle();
    endtask

    virtual task body();
      int unsigned long_stream = 44, miss_stream = 45, other = 46;
      bit [13:0] first_seq, long_seq, target, seq;
      kz_cold_attempt prefetch;
      kz_uints_t lengths;
      int unsigned alone, behind, worst = 0;
      int unsigned bound = LATENCY + BLOCK_BEATS;
      int unsigned delays[3] = '{10, 200, 400};

      env.set_mode(long_stream, 1, MODEL_LZSS, 2);
      env.set_mode(miss_stream, 1, MODEL_RAW, 2);
      env.set_mode(other, 1, MODEL_RAW, 2);
      set_ring(32'h3300_0000, 1024);
      set_watermarks(189, 190);
      env.set_frame_limit(4096);
      random_latency(2, 12);

      // a first_seq frame q, then frame q + 1 of 4 KiB random bytes, coded LZSS to about 19 blocks
      cold_frame(long_stream, '{100}, first_seq);
      repeat (16) lengths.push_back(256);
      cold_frame(long_stream, lengths, long_seq);
      cold_frame(long_stream, '{60}, seq);
      cold_frame(miss_stream, lengths_for_pages(2), target);
      cold_frame(miss_stream, '{40}, seq);
      cold_frame(other, '{80}, seq);
      cold_frame(other, '{80}, seq);
      prefetch = cold_copy(long_stream, long_seq);
      if (prefetch == null) return;
      tb_note($sformatf("frame %0d of stream %0d takes %0d cold blocks", long_seq, long_stream,
                        prefetch.pages));
      tb_check(prefetch.pages >= 16, $sformatf("the long frame has %0d blocks", prefetch.pages));

      // fixed read latency from here on
      wait_reads_idle();
      env.cold.read_latency = LATENCY;
      env.cold.read_latency_max = LATENCY;
      env.cold.valid_percent = 100;
      env.cold.ar_ready_percent = 100;
      env.cold.ar_delay_max = 0;
      env.host.rready_percent = 100;

      // the miss alone
      unstage(other);
      miss(miss_stream, target, alone);

      // the same miss while frame q + 1 is prefetched
      foreach (delays[d]) begin
        kz_read_burst burst = kz_read_burst::make(read_address(long_stream, first_seq, 0), 8'(3));
        longint unsigned start, last_ar = 0;
        kz_read_burst probe;
        unstage(other);
        start = tb_cycle;
        env.host.read(burst);
        while (!fetched_before(prefetch, start, tb_cycle + 1) && tb_cycle - start < 5000)
          env.cycles(1);
        if (!fetched_before(prefetch, start, tb_cycle + 1)) begin
          tb_fail("the read of frame q started no prefetch of frame q + 1");
          break;
        end
        env.cycles(delays[d]);
        probe = kz_read_burst::make(read_address(miss_stream, target, 0), 8'(15));
        begin
          int unsigned fetches;
          read_bursts(miss_stream, target, '{probe}, "", fetches);
          tb_check_equal(fetches, 1, "fetches of the missed frame behind the prefetch");
        end
        env.host.wait_burst(burst);
        begin
          bit have[$];
          kz_bytes_t content = content_of(long_stream, first_seq);
          env.check_burst(burst, 1, content.size(), content, have, 1);
        end
        behind = probe.first_data_cycle - probe.accept_cycle;

        // the prefetch must still have had blocks to ask for at the miss
        foreach (env.cold.read_log[i])
          if (env.cold.read_log[i].attempt == prefetch && env.cold.read_log[i].ar_cycle >= start &&
              env.cold.read_log[i].block == prefetch.start_block + prefetch.pages - 1)
            last_ar = env.cold.read_log[i].ar_cycle;
        tb_check(last_ar == 0 || last_ar > probe.accept_cycle, $sformatf(
                 "the prefetch had asked for its last block at cycle %0d, before the miss at %0d",
                 last_ar, probe.accept_cycle));
        tb_note($sformatf("miss %0d cycles into the prefetch: %0d cycles to the first beat",
                          delays[d], behind));
        tb_check(behind <= alone + bound, $sformatf(
                 "miss behind the prefetch took %0d cycles to its first beat, %0d alone, bound %0d more",
                 behind, alone, bound));
        if (behind > worst) worst = behind;
        wait_reads_idle();
        expect_entry(long_stream, long_seq, MODEL_COLD, "after the prefetch");
      end

      write_figure($sformatf(
                   "cold demand miss, AR to first R beat at read latency %0d: %0d cycles alone, %0d behind a %0d-block prefetch (bound %0d)",
                   LATENCY, alone, worst, prefetch.pages, alone + bound));
      board.final_check();
    endtask
  endclass

  // BASE OF THE STOPPED-STATE TESTS
  class kz_stopped_test extends kz_power_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task read_counters(output bit [31:0] values[COUNTERS]);
      for (int i = 0; i < COUNTERS; i++) env.counter(kz_counter_e'(i), values[i]);
    endtask

    // Every output port of the block as the clocking blocks sampled it on the last edge
    function bit [511:0] outputs();
      return {
        env.source.vif.cb.tready,
        env.host.vif.cb.awready, env.host.vif.cb.wready, env.host.vif.cb.bid,
        env.host.vif.cb.bresp, env.host.vif.cb.bvalid, env.host.vif.cb.arready,
        env.host.vif.cb.rid, env.host.vif.cb.rdata, env.host.vif.cb.rresp, env.host.vif.cb.rlast,
        env.host.vif.cb.rvalid,
        env.cold.vif.cb.awid, env.cold.vif.cb.awaddr, env.cold.vif.cb.awlen,
        env.cold.vif.cb.awsize, env.cold.vif.cb.awburst, env.cold.vif.cb.awvalid,
        env.cold.vif.cb.wdata, env.cold.vif.cb.wstrb, env.cold.vif.cb.wlast,
        env.cold.vif.cb.wvalid, env.cold.vif.cb.bready, env.cold.vif.cb.arid,
        env.cold.vif.cb.araddr, env.cold.vif.cb.arlen, env.cold.vif.cb.arsize,
        env.cold.vif.cb.arburst, env.cold.vif.cb.arvalid, env.cold.vif.cb.rready,
        env.apb.vif.cb.prdata, env.apb.vif.cb.pready, env.apb.vif.cb.pslverr,
        env.q.vif.cb.qacceptn, env.q.vif.cb.qdeny, env.q.vif.cb.qactive, env.ctl.cb.irq
      };
    endfunction

    // Cycle on which the clocking block first samples QACCEPTn at `level`
    task wait_qacceptn(input bit level, input int unsigned limit, output longint unsigned cycle);
      int unsigned waited = 0;
      while (env.q.vif.cb.qacceptn !== level && waited < limit) begin
        env.cycles(1);
        waited++;
      end
      cycle = tb_cycle;
      if (env.q.vif.cb.qacceptn !== level)
        tb_fail($sformatf("QACCEPTn not %0b within %0d cycles", level, limit));
    endtask
  endclass

  // q_stopped_still: Q_POLICY 2 accept with frames open and the age timeout set, the clock left
  // running for twenty timeouts. Nothing moves while stopped, and the age close after the exit
  // comes as late as the stopped cycles, against a control run of the same records without a stop.
  class kz_test_q_stopped_still extends kz_stopped_test;
    localparam int unsigned AGE = 200;
    localparam int unsigned STOP_CYCLES = 20 * AGE;
    localparam int unsigned LOWER_AT = 250;  // cycles after the first beat
    localparam int unsigned SLIP = 2;  // cycles of sampling slack in the age close comparison

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Records on every stream, and the cycles from their first beat to the first age close.
    // With `stop`, the block is stopped LOWER_AT cycles after that beat, and `stopped` returns
    // the cycles from the edge that lowered QACCEPTn to the edge that raised it.
    task age_run(input int unsigned streams[$], input bit stop, output longint unsigned close,
                 output longint unsigned stopped);
      kz_axis_item first;
      int unsigned commits;
      longint unsigned anchor, fall, rise;
      bit [31:0] counts_before[COUNTERS], counts_after[COUNTERS];
      bit [511:0] held;
      int unsigned active = 0, moved = 0;

      stopped = 0;
      close = 0;
      env.settle();
      env.cycles(4 * AGE);
      commits = env.frames.commits;
      foreach (streams[i]) begin
        kz_axis_item item = good(streams[i], 16);
        if (i == 0) first = item;
      end
      while (first.first_cycle == 0) env.cycles(1);
      anchor = first.first_cycle;
      while (tb_cycle < anchor + LOWER_AT / 2) env.cycles(1);
      read_counters(counts_before);
      tb_check(tb_cycle < anchor + LOWER_AT, "counter reads ran past the request");
      while (tb_cycle < anchor + LOWER_AT) env.cycles(1);

      if (stop) begin
        watch.quiet_stopped = 1;
        q_lower();
        wait_qacceptn(0, 100, fall);
        tb_check(watch.answer == Q_ACCEPTED, $sformatf("request with frames open: answer %s",
                                                       watch.answer.name()));
        held = outputs();
        for (int c = 0; c < int'(STOP_CYCLES); c++) begin
          env.cycles(1);
          if (env.q.vif.cb.qactive !== 1'b0) active++;
          if (outputs() !== held) moved++;
        end
        tb_check_equal(active, 0, "cycles with QACTIVE high while stopped");
        tb_check_equal(moved, 0, "cycles with an output port changed while stopped");
        tb_check_equal(env.frames.commits, commits, "frames committed while stopped");
        q_raise("after the stop");
        wait_qacceptn(1, 100, rise);
        stopped = rise - fall;
        read_counters(counts_after);
        counts_before[CNT_Q_ACCEPTS]++;
        for (int i = 0; i < COUNTERS; i++) begin
          kz_counter_e index = kz_counter_e'(i);
          tb_check_equal(counts_after[i], counts_before[i], $sformatf("%s after the exit",
                                                                     index.name()));
        end
      end

      // the age close: the first commit of the new frames
      for (int c = 0; c < 20 * AGE && env.frames.commits == commits; c++) env.cycles(1);
      if (env.frames.commits == commits) begin
        tb_fail($sformatf("no age close within %0d cycles%s", 20 * AGE, stop ? " of the exit" : ""));
        return;
      end
      close = env.frames.last_commit_cycle - anchor;
      if (stop)
        tb_check(env.frames.last_commit_cycle > rise, $sformatf(
                 "age close committed at cycle %0d, before the exit at %0d",
                 env.frames.last_commit_cycle, rise));
      env.settle();
      for (int c = 0; c < 4 * AGE && env.frames.commits < commits + streams.size(); c++)
        env.cycles(1);
      tb_check_equal(env.frames.commits - commits, streams.size(), "frames closed by age");
    endtask

    virtual task body();
      int unsigned streams[$] = '{7, 19, 28, 53};
      longint unsigned control, delayed, stopped, unused;
      watch.start();
      foreach (streams[i]) env.set_mode(streams[i], 1, MODEL_RAW, 2);
      set_policy(2);
      env.reg_write(ADDR_TIMEOUT, AGE);

      age_run(streams, 0, control, unused);
      age_run(streams, 1, delayed, stopped);
      tb_note($sformatf(
              "age close %0d cycles after the first beat without a stop, %0d with %0d stopped cycles",
              control, delayed, stopped));
      tb_check(delayed + SLIP >= control + stopped && delayed <= control + stopped + SLIP,
               $sformatf(
               "age close %0d cycles after the first beat, expected %0d (%0d without the stop and %0d stopped cycles)",
               delayed, control + stopped, control, stopped));
      env.reg_write(ADDR_TIMEOUT, 0);
      board.final_check(0);
      report_outcomes();
    endtask
  endclass

  // q_wvalid_deny: a W beat presented with AWVALID low in a judged cycle denies the request
  class kz_test_q_wvalid_deny extends kz_stopped_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      watch.start();
      enable_streams('{11});
      set_policy(2);
      set_q_timeout(0);
      for (int round = 0; round < 4; round++) begin
        kz_read_burst held;
        kz_write_burst write = new(read_address(0, 0, 0), 8'(rng.below(3)));
        bit aw_seen = 0;
        hold_read(held);
        q_lower();
        env.cycles(rng.range(8, 120));
        tb_check(watch.answer == Q_NONE, $sformatf("round %0d: answer %s before the W beat", round,
                                                   watch.answer.name()));

        // W alone, its AW held back until the answer
        env.host.w_queue.push_back(write);
        for (int c = 0; c < 400 && watch.answer == Q_NONE; c++) begin
          env.cycles(1);
          aw_seen |= env.host.vif.awvalid === 1'b1;
        end
        env.cycles(1);
        tb_check(!aw_seen, "AWVALID high before the answer");
        tb_check(watch.answer == Q_DENIED && watch.first_valid_edge != 0 &&
                 watch.answer_edge == watch.first_valid_edge + 1, $sformatf(
                 "round %0d: WVALID alone while pending gave %s on edge %0d, WVALID first on edge %0d",
                 round, watch.answer.name(), watch.answer_edge, watch.first_valid_edge));
        env.host.aw_queue.push_back(write);
        env.cycles(40);
        q_raise($sformatf("after the W deny of round %0d", round));
        end_read(held);
        while (!write.done) env.cycles(1);
      end
      expect_counter(CNT_Q_DENIES, 4, "after the W denies");
      board.final_check(0);
      report_outcomes();
    endtask
  endclass

  // q_wvalid_active: a W beat presented while stopped waits, raises QACTIVE, also with the clock
  // stopped, and is taken after the exit
  class kz_test_q_wvalid_active extends kz_stopped_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      kz_write_burst write;
      longint unsigned rise;
      int unsigned low = 0;
      watch.start();
      enable_streams('{21});
      set_policy(2);
      void'(good(21, 40));
      env.settle();

      watch.quiet_stopped = 1;
      q_lower();
      q_expect(Q_ACCEPTED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, "quiet block under Q_POLICY 2");
      expect_qactive(0, "when stopped");

      // with the clock stopped: QACTIVE follows WVALID alone
      @(env.ctl.cb);
      env.ctl.clk_stop = 1'b1;
      #20ns;
      env.host.vif.wvalid = 1'b1;
      #2ns;
      tb_check(env.q.vif.qactive === 1'b1, $sformatf(
               "QACTIVE %b with WVALID raised and the clock stopped", env.q.vif.qactive));
      env.host.vif.wvalid = 1'b0;
      #2ns;
      tb_check(env.q.vif.qactive === 1'b0, $sformatf(
               "QACTIVE %b after WVALID dropped with the clock stopped", env.q.vif.qactive));
      env.ctl.clk_stop = 1'b0;
      env.cycles(20);

      // a W burst with its AW held back waits for the exit
      watch.quiet_stopped = 0;
      write = new(read_address(0, 0, 0), 8'(2));
      env.host.w_queue.push_back(write);
      env.cycles(2);
      for (int c = 0; c < 500; c++) begin
        env.cycles(1);
        if (env.q.vif.cb.qactive !== 1'b1) low++;
      end
      tb_check_equal(low, 0, "cycles with QACTIVE low while a W beat waits in the stopped state");
      tb_check_equal(write.w_sent, 0, "W beats taken while stopped");
      expect_stopped(1, "with a W beat waiting");
      q_raise("with a W beat waiting");
      wait_qacceptn(1, 100, rise);
      env.host.aw_queue.push_back(write);
      for (int c = 0; c < 2000 && !write.done; c++) env.cycles(1);
      tb_check(write.done, "the write did not complete after the exit");
      tb_check(write.w_last_cycle >= rise, $sformatf(
               "last W beat taken at cycle %0d, before the exit at %0d", write.w_last_cycle, rise));
      board.final_check(0);
      report_outcomes();
    endtask
  endclass

  // q_apb_stopped: register writes and commands while stopped. Writes take effect at once,
  // commands are held in order and start after the exit, and a fifth command is refused.
  class kz_test_q_apb_stopped extends kz_stopped_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task expect_irq_bit(kz_irq_e bit_index, bit value, string when);
      bit [31:0] status;
      env.reg_read(ADDR_IRQ_STATUS, status);
      tb_check(status[bit_index] == value, $sformatf("IRQ_STATUS.%s %0b %s", bit_index.name(),
                                                     status[bit_index], when));
    endtask

    // Cycle of the latest commit of a stream seen by the frame monitor
    function longint unsigned commit_cycle(int unsigned stream, bit [13:0] seq);
      kz_frame_seen frame = env.frames.find(stream, seq);
      return frame == null ? 0 : frame.cycle;
    endfunction

    virtual task body();
      int unsigned first = 8, second = 9, third = 10, faulted = 12, refused = 13;
      int unsigned open_streams[$] = '{8, 9, 10};
      bit [13:0] seq, hot_seq;
      bit [13:0] open_seq[3];
      bit [63:0] entry;
      bit [31:0] value;
      kz_cold_rule fault_rule, refused_rule;
      int unsigned commits, writes, low = 0, left_hot;
      longint unsigned rise;

      watch.start();
      env.set_mode(first, 1, MODEL_RAW, 2);
      env.set_mode(second, 1, MODEL_LZSS, 0);
      env.set_mode(third, 1, MODEL_TS, 1);
      enable_streams('{faulted, refused});
      set_policy(2);
      set_ring(32'h0040_0000, 256);
      set_watermarks(189, 190);
      set_retry_limit(1);
      random_latency(2, 10);

      // two FAULTED frames and a HOT frame
      fault_rule = env.cold.fail_frame(6'(faulted), 0, RESP_SLVERR);
      refused_rule = env.cold.fail_frame(6'(refused), 0, RESP_SLVERR);
      commit_frame(faulted, '{100}, seq);
      commit_frame(refused, '{100}, seq);
      migrate_all();
      board.wait_idle();
      wait_state(faulted, 0, MODEL_FAULTED, 20000, entry);
      wait_state(refused, 0, MODEL_FAULTED, 20000, entry);
      commit_frame(first, '{120}, hot_seq);
      fault_rule.enabled = 0;

      // frames open on three streams, CFG_ERROR set and enabled on irq_o
      void'(good(first, 40));
      void'(good(second, 64));
      for (int r = 0; r < 3; r++) void'(good(third, 8));
      env.settle();
      foreach (open_streams[i]) begin
        env.stream_status(open_streams[i], value);
        tb_check(value[0], $sformatf("stream %0d has no open frame", open_streams[i]));
        open_seq[i] = value[21:8] - 1;
      end
      board.clear_irq();
      env.reg_write(ADDR_IRQ_ENABLE, 32'h1 << IRQ_CFG_ERROR);
      env.reg_write(ADDR_FRAME_LIMIT, 100);
      env.cycles(2);
      tb_check(env.ctl.cb.irq === 1'b1, "irq_o low with CFG_ERROR set and enabled");
      commits = env.frames.commits;
      writes = env.cold.writes;

      q_lower();
      q_expect(Q_ACCEPTED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, "three frames open under Q_POLICY 2");
      expect_stopped(1, "after the accept");

      // register writes take effect while stopped
      env.reg_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_CFG_ERROR);
      expect_irq_bit(IRQ_CFG_ERROR, 0, "after its W1C write while stopped");
      env.cycles(1);
      tb_check(env.ctl.cb.irq === 1'b0, "irq_o still high after the W1C write while stopped");
      env.set_mode(second, 1, MODEL_LZSS, 2);
      env.reg_write(ADDR_CTRL, 32'h5);
      env.reg_write(ADDR_TIMEOUT, 100000);
      env.reg_write(ADDR_MODE + 12'(4 * first), 32'h19);
      env.cfg_error_expected = 1;
      expect_irq_bit(IRQ_CFG_ERROR, 1, "after an illegal MODE write while stopped");
      env.reg_read(ADDR_MODE + 12'(4 * first), value);
      tb_check_equal(value, 32'h11, "MODE of the first stream after an illegal write while stopped");
      env.reg_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_CFG_ERROR);
      expect_irq_bit(IRQ_CFG_ERROR, 0, "after the second W1C write while stopped");
      expect_qactive(0, "after register writes while stopped");

      // four commands held, a fifth refused
      env.flush_stream(first);
      expect_qactive(1, "with a FLUSH held");
      env.flush_all();
      migrate_all();
      requeue(faulted, 0);
      expect_irq_bit(IRQ_CFG_ERROR, 0, "with four commands held");
      requeue(refused, 0);
      env.cfg_error_expected = 1;
      env.sb.cfg_error_seen = 1;
      expect_irq_bit(IRQ_CFG_ERROR, 1, "after a fifth command while stopped");

      for (int c = 0; c < 2000; c++) begin
        env.cycles(1);
        if (env.q.vif.cb.qactive !== 1'b1) low++;
      end
      tb_check_equal(low, 0, "cycles with QACTIVE low while commands are held");
      tb_check_equal(env.frames.commits, commits, "frames committed while stopped");
      tb_check_equal(env.cold.writes, writes, "master write bursts while stopped");
      foreach (open_streams[i]) begin
        env.stream_status(open_streams[i], value);
        tb_check(value[0], $sformatf("stream %0d: frame closed while stopped", open_streams[i]));
      end
      env.dir_entry(faulted, 0, entry);
      tb_check(entry_holds(entry, 0) && entry[2:0] == MODEL_FAULTED, $sformatf(
               "stream %0d frame 0 requeued while stopped (entry 0x%016h)", faulted, entry));
      expect_stopped(1, "with commands held");

      // after the exit the commands run in order
      q_raise("with four commands held");
      wait_qacceptn(1, 100, rise);
      for (int c = 0; c < 20000 && env.frames.commits < commits + 3; c++) env.cycles(1);
      tb_check_equal(env.frames.commits - commits, 3, "frames closed by the held flushes");
      foreach (open_streams[i])
        tb_check(commit_cycle(open_streams[i], open_seq[i]) > rise, $sformatf(
                 "stream %0d frame %0d committed at cycle %0d, exit at %0d", open_streams[i],
                 open_seq[i], commit_cycle(open_streams[i], open_seq[i]), rise));
      tb_check(commit_cycle(first, open_seq[0]) <= commit_cycle(second, open_seq[1]) &&
               commit_cycle(first, open_seq[0]) <= commit_cycle(third, open_seq[2]), $sformatf(
               "FLUSH of stream %0d committed at cycle %0d, after a FLUSH_ALL frame (%0d, %0d)",
               first, commit_cycle(first, open_seq[0]), commit_cycle(second, open_seq[1]),
               commit_cycle(third, open_seq[2])));
      wait_state(faulted, 0, MODEL_COLD, 60000, entry);
      wait_state(first, hot_seq, MODEL_COLD, 60000, entry);

      // The held MIGRATE_ALL runs only until the hot queue is empty, so it takes a flushed frame
      // only when the close path committed that frame first. A frame it left HOT goes COLD by a
      // MIGRATE_ALL written now.
      board.wait_idle();
      left_hot = 0;
      foreach (open_streams[i]) begin
        env.dir_entry(open_streams[i], open_seq[i], entry);
        if (entry_holds(entry, open_seq[i]) && entry[2:0] == MODEL_HOT) left_hot++;
      end
      if (left_hot != 0) begin
        tb_note($sformatf("%0d flushed frames committed after the held MIGRATE_ALL had ended",
                          left_hot));
        migrate_all();
      end
      foreach (open_streams[i]) wait_state(open_streams[i], open_seq[i], MODEL_COLD, 60000, entry);
      env.dir_entry(refused, 0, entry);
      tb_check(entry_holds(entry, 0) && entry[2:0] == MODEL_FAULTED, $sformatf(
               "stream %0d frame 0 left FAULTED after the refused REQUEUE (entry 0x%016h)", refused,
               entry));

      // the register writes are in force
      env.reg_read(ADDR_CTRL, value);
      tb_check_equal(value, 32'h5, "CTRL after the exit");
      env.reg_read(ADDR_TIMEOUT, value);
      tb_check_equal(value, 100000, "TIMEOUT after the exit");
      env.reg_read(ADDR_MODE + 12'(4 * second), value);
      tb_check_equal(value, 32'h13, "MODE of the second stream after the exit");
      void'(good(second, 64));
      env.settle();
      env.stream_status(second, value);
      tb_check(value[0] && value[2:1] == MODEL_LZSS && value[4:3] == 2, $sformatf(
               "stream %0d after the exit: OPEN %0b mode %0d window %0d, expected LZSS window 2",
               second, value[0], value[2:1], value[4:3]));
      env.reg_write(ADDR_TIMEOUT, 0);
      env.reg_write(ADDR_IRQ_ENABLE, 0);
      board.final_check(1);
      report_outcomes();
    endtask
  endclass

  function automatic kz_test create_closure_test(string name, kz_env env);
    kz_test_cold_header_bytes cold_header_bytes;
    kz_test_cold_demand_priority cold_demand_priority;
    kz_test_q_stopped_still q_stopped_still;
    kz_test_q_wvalid_deny q_wvalid_deny;
    kz_test_q_wvalid_active q_wvalid_active;
    kz_test_q_apb_stopped q_apb_stopped;
    case (name)
      "cold_header_bytes": begin
        cold_header_bytes = new(name, env);
        return cold_header_bytes;
      end
      "cold_demand_priority": begin
        cold_demand_priority = new(name, env);
        return cold_demand_priority;
      end
      "q_stopped_still": begin
        q_stopped_still = new(name, env);
        return q_stopped_still;
      end
      "q_wvalid_deny": begin
        q_wvalid_deny = new(name, env);
        return q_wvalid_deny;
      end
      "q_wvalid_active": begin
        q_wvalid_active = new(name, env);
        return q_wvalid_active;
      end
      "q_apb_stopped": begin
        q_apb_stopped = new(name, env);
        return q_apb_stopped;
      end
      default: return null;
    endcase
  endfunction
