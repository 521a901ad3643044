  // COMMANDS HELD ACROSS THE Q-CHANNEL EXIT

  localparam int unsigned HELD_COMMANDS = 4;

  function automatic bit [31:0] flush_command(int unsigned stream);
    return {6'b0, stream[5:0], 4'b0, 13'b0, CMD_FLUSH};
  endfunction

  function automatic bit [31:0] plain_command(bit [2:0] op);
    return {29'b0, op};
  endfunction

  // BASE OF THE HELD-COMMAND TESTS
  class kz_held_test extends kz_stopped_test;
    int unsigned fault_streams[$];  // streams that take the FAULTED frames, in turn
    int unsigned fault_turn;
    int unsigned open_streams[$];  // streams that keep frames open across a stop, in turn
    int unsigned open_turn;
    int unsigned dropped_requeues;  // fifth REQUEUEs after the exit that left their frame FAULTED
    int unsigned droppable_requeues;  // fifth REQUEUEs after the exit behind four requeues
    bit cfg_seen;  // CFG_ERROR at the last check

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Streams, a ring that never wraps, no watermark migration, a fault on the first failure
    task setup(int unsigned faults, int unsigned opens);
      int unsigned streams[$];
      for (int s = 0; s < int'(faults); s++) fault_streams.push_back(s);
      for (int s = 0; s < int'(opens); s++) open_streams.push_back(STREAMS - 1 - s);
      streams = fault_streams;
      foreach (open_streams[i]) streams.push_back(open_streams[i]);
      enable_streams(streams);
      set_ring(32'h0200_0000, 4096);
      set_watermarks(189, 190);
      set_retry_limit(0);
      env.set_frame_limit(4096);
      random_latency(2, 16);
    endtask

    function kz_uints_t take_open(int unsigned count);
      kz_uints_t streams;
      for (int i = 0; i < int'(count); i++) begin
        streams.push_back(open_streams[open_turn%open_streams.size()]);
        open_turn++;
      end
      return streams;
    endfunction

    // Frames of one or two pages on streams taken in turn, committed, then failed on their first
    // write so that they go FAULTED together. The memory answers OKAY again afterwards.
    task fault_frames(input int unsigned count, output kz_uints_t streams, output bit [13:0] seqs[$]);
      kz_cold_rule rules[$];
      bit [63:0] entry;
      int unsigned total = 0;
      streams.delete();
      seqs.delete();
      for (int i = 0; i < int'(count); i++) begin
        int unsigned stream = fault_streams[fault_turn%fault_streams.size()];
        bit [13:0] seq;
        kz_uints_t lengths = lengths_for_pages(rng.range(1, 2));
        fault_turn++;
        next_seq(stream, seq);
        streams.push_back(stream);
        seqs.push_back(seq);
        foreach (lengths[k]) begin
          void'(good(stream, lengths[k]));
          total += lengths[k];
        end
      end
      env.wait_source_idle();
      env.cycles(2 * total + 300);
      foreach (streams[i]) env.flush_stream(streams[i]);
      foreach (streams[i]) wait_state(streams[i], seqs[i], MODEL_HOT, 30000, entry);

      foreach (streams[i]) rules.push_back(env.cold.fail_frame(6'(streams[i]), seqs[i], RESP_SLVERR));
      migrate_all();
      foreach (streams[i]) wait_state(streams[i], seqs[i], MODEL_FAULTED, 40000, entry);
      board.wait_idle();
      foreach (rules[i]) rules[i].enabled = 0;
    endtask

    // Entries of the frames, each against the model frame of its commit. The hot pages that the
    // location names are the design's choice and are taken as read.
    task entries(input kz_uints_t streams, input bit [13:0] seqs[$], output bit [63:0] values[$]);
      values.delete();
      foreach (streams[i]) begin
        bit [63:0] entry;
        kz_tier_entry_model seen = new();
        kz_frame_seen written = env.frames.find(streams[i], seqs[i]);
        env.dir_entry(streams[i], seqs[i], entry);
        values.push_back(entry);
        void'(seen.unpack(entry));
        if (written == null) begin
          tb_fail($sformatf("stream %0d frame %0d: no commit seen", streams[i], seqs[i]));
        end else begin
          kz_tier_entry_model model = kz_tier_entry_model::from_frame(written.model, seen.state,
                                                                      seen.location);
          if (model.pack() != entry)
            tb_fail($sformatf("stream %0d frame %0d: entry 0x%016h, model 0x%016h", streams[i],
                              seqs[i], entry, model.pack()));
        end
      end
    endtask

    // The entry in `state` and otherwise as it was: a requeue changes the state field alone
    task expect_moved(int unsigned stream, bit [13:0] seq, bit [63:0] earlier,
                      kz_model_state_e state, string when);
      bit [63:0] entry;
      bit [63:0] expected = {earlier[63:3], 3'(state)};
      env.dir_entry(stream, seq, entry);
      tb_check(entry == expected, $sformatf(
               "stream %0d frame %0d %s: entry 0x%016h, expected 0x%016h (%s)", stream, seq, when,
               entry, expected, state.name()));
    endtask

    task expect_state(int unsigned stream, bit [13:0] seq, kz_model_state_e state, string when);
      bit [63:0] entry;
      env.dir_entry(stream, seq, entry);
      tb_check(entry_holds(entry, seq) && entry[2:0] == state, $sformatf(
               "stream %0d frame %0d %s: entry 0x%016h, expected %s", stream, seq, when, entry,
               state.name()));
    endtask

    // The bit is cleared after the read, so that one refusal is reported once
    task expect_cfg_error(input bit value, input string when, output bit seen);
      bit [31:0] status;
      env.reg_read(ADDR_IRQ_STATUS, status);
      seen = status[IRQ_CFG_ERROR];
      tb_check(status[IRQ_CFG_ERROR] == value, $sformatf(
               "IRQ_STATUS.CFG_ERROR %0b %s, expected %0b", status[IRQ_CFG_ERROR], when, value));
      if (status[IRQ_CFG_ERROR]) env.reg_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_CFG_ERROR);
    endtask

    // Reads CFG_ERROR and clears it, with no expectation
    task read_cfg_error(output bit seen);
      bit [31:0] status;
      env.reg_read(ADDR_IRQ_STATUS, status);
      seen = status[IRQ_CFG_ERROR];
      if (seen) env.reg_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_CFG_ERROR);
    endtask

    task expect_open(int unsigned stream, bit open, string when);
      bit [31:0] status;
      env.stream_status(stream, status);
      tb_check(status[0] == open, $sformatf("stream %0d %s: OPEN %0b, expected %0b", stream, when,
                                            status[0], open));
    endtask

    // Q_POLICY `policy` with frames open on `open`, CFG_ERROR cleared, then an accepted request.
    // Under Q_POLICY 1 the open frames close while the request is pending.
    task stop(int unsigned policy, kz_uints_t open, string when);
      set_policy(policy);
      foreach (open[i]) void'(good(open[i], rng.range(8, 120)));
      env.settle();
      env.reg_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_CFG_ERROR);
      watch.quiet_stopped = 0;
      q_lower();
      if (policy == 1 && open.size() != 0)
        q_expect(Q_ACCEPTED, Q_ANSWER_EDGES, 20000, when);
      else q_expect(Q_ACCEPTED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, when);
      expect_stopped(1, when);
      foreach (open[i]) expect_open(open[i], policy == 2, $sformatf("at the accept, %s", when));
    endtask

    // Commands written while stopped: each completes on APB, none sets CFG_ERROR, QACTIVE stays
    // high and no entry changes
    task hold(bit [31:0] words[$], string when);
      int unsigned low = 0;
      foreach (words[i]) env.reg_write(ADDR_CMD, words[i]);
      expect_cfg_error(0, $sformatf("with %0d commands held, %s", words.size(), when), cfg_seen);
      for (int c = 0; c < 64; c++) begin
        env.cycles(1);
        if (env.q.vif.cb.qactive !== 1'b1) low++;
      end
      tb_check_equal(low, 0, $sformatf("cycles with QACTIVE low while commands are held, %s", when));
      expect_stopped(1, $sformatf("with commands held, %s", when));
    endtask

    // QREQn rises, and an APB access is placed so that its first access cycle starts `offset`
    // cycles after the first cycle with QACCEPTn high. Offset -1 puts it in the last stopped cycle.
    task exit_with_access(kz_apb_item item, int offset, string when);
      int unsigned rise_edge = 0;

      // QREQn is driven on edge D, and the third edge that samples it high is D + 3, so the first
      // cycle with QACCEPTn high starts there and is sampled on D + 4. An item queued just after
      // edge D + k is set up on D + k + 1 and its first access cycle starts on D + k + 2.
      @(env.q.vif.cb);
      env.q.vif.cb.qreqn <= 1'b1;
      env.q.qreqn_q = 1;
      for (int edge_index = 0; edge_index < offset + 12; edge_index++) begin
        if (edge_index == offset + 1) begin
          #1ns;
          env.apb.queue.push_back(item);
        end
        @(env.q.vif.cb);
        if (rise_edge == 0 && env.q.vif.cb.qacceptn === 1'b1) rise_edge = edge_index + 1;
      end
      while (!item.done) env.cycles(1);
      tb_check_equal(rise_edge, Q_ANSWER_EDGES, $sformatf("edge that first samples QACCEPTn high, %s",
                                                          when));
      tb_check(watch.released && watch.release_edge == Q_ANSWER_EDGES, $sformatf(
               "back in the run state on edge %0d, %s", watch.release_edge, when));
      env.check_wait_state(item);
      tb_check(!item.slverr, $sformatf("PSLVERR on the access at offset %0d, %s", offset, when));
    endtask

    // A CMD write placed as above. `stopped` tells whether it found the block stopped.
    task exit_with(input bit [31:0] word, input int offset, input string when, output bit stopped);
      kz_apb_item item = new();
      item.write = 1;
      item.addr = ADDR_CMD;
      item.wdata = word;
      exit_with_access(item, offset, when);
      stopped = offset < 0;
      if (stopped) begin
        env.cfg_error_expected = 1;
      end else begin
        env.plan_closes(ADDR_CMD, word);
      end
    endtask

    // No write burst on the master port for `cycles` cycles
    task expect_no_migration(int unsigned cycles, string when);
      int unsigned writes = env.cold.writes;
      int unsigned attempts = env.cold.tracker.attempts.size();
      env.cycles(cycles);
      tb_check(env.cold.writes == writes && env.cold.tracker.attempts.size() == attempts, $sformatf(
               "%0d write bursts and %0d frames started %s", env.cold.writes - writes,
               env.cold.tracker.attempts.size() - attempts, when));
    endtask

    // End of a round: open frames flushed, every frame still FAULTED requeued, all migrated, and
    // the counts, the interrupt bits and QACTIVE checked
    task finish(kz_uints_t open, kz_uints_t streams, bit [13:0] seqs[$], string when);
      bit [63:0] values[$];
      foreach (open[i]) env.flush_stream(open[i]);
      entries(streams, seqs, values);
      foreach (streams[i]) if (values[i][2:0] == MODEL_FAULTED) requeue(streams[i], seqs[i]);
      migrate_all();
      env.cycles(20);
      board.wait_idle();
      foreach (streams[i]) expect_state(streams[i], seqs[i], MODEL_COLD, $sformatf("after %s", when));
      foreach (open[i]) expect_open(open[i], 0, $sformatf("after %s", when));
      board.check_counter(CNT_FRAMES_MIGRATED, $sformatf("after %s", when));
      board.check_counter(CNT_MIG_FAULTS, $sformatf("after %s", when));
      board.check_counter(CNT_Q_ACCEPTS, $sformatf("after %s", when));
      board.check_irq($sformatf("after %s", when));
      expect_qactive(0, $sformatf("once migration is idle after %s", when));
    endtask
  endclass

  // Offsets of the fifth command, the first cycle with QACCEPTn high last. Verilator stops at
  // the first error, so the other offsets run before it there.
  localparam int HELD_OFFSETS[5] = '{-1, 1, 2, 3, 0};

  // q_held_requeue: four REQUEUEs held while stopped, then a fifth REQUEUE or a MIGRATE_ALL
  // written in the last stopped cycle, in the first cycle with QACCEPTn high or one to three
  // cycles later, under each Q_POLICY. In the last two kinds a HOT_WM write while stopped sets the
  // watermark state, so migration takes frames from the exit on while the requeues arrive, and in
  // the last one a FLUSH takes the place of the third REQUEUE.
  class kz_test_q_held_requeue extends kz_held_test;
    localparam int unsigned KIND_REQUEUE = 0;
    localparam int unsigned KIND_MIGRATE = 1;
    localparam int unsigned KIND_WATERMARK = 2;
    localparam int unsigned KIND_THREE = 3;

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // HOT frames of one page on streams taken in turn, in the hot queue with no trigger
    task hot_frames(int unsigned count);
      kz_uints_t streams = take_open(count);
      bit [13:0] seqs[$];
      bit [63:0] entry;
      foreach (streams[i]) begin
        bit [13:0] seq;
        next_seq(streams[i], seq);
        seqs.push_back(seq);
        void'(good(streams[i], rng.range(40, 200)));
      end
      env.wait_source_idle();
      env.cycles(800);
      foreach (streams[i]) env.flush_stream(streams[i]);
      foreach (streams[i]) wait_state(streams[i], seqs[i], MODEL_HOT, 30000, entry);
    endtask

    task round(int unsigned kind, int unsigned policy, int offset);
      kz_uints_t streams, open;
      bit [13:0] seqs[$];
      bit [63:0] earlier[$], fifth_entry;
      bit [31:0] held[$], fifth;
      bit stopped;
      bit fifth_migrate = kind == KIND_MIGRATE;
      bit watermark = kind == KIND_WATERMARK || kind == KIND_THREE;
      string when = $sformatf("fifth command %s at offset %0d under Q_POLICY %0d%s%s",
                              fifth_migrate ? "MIGRATE_ALL" : "REQUEUE", offset, policy,
                              watermark ? " with the watermark set" : "",
                              kind == KIND_THREE ? " behind three REQUEUEs" : "");

      fault_frames(fifth_migrate ? HELD_COMMANDS : HELD_COMMANDS + 1, streams, seqs);
      if (watermark) hot_frames(6);
      entries(streams, seqs, earlier);
      if (policy != 0) open = take_open(2);
      for (int i = 0; i < int'(HELD_COMMANDS); i++) held.push_back(requeue_command(streams[i], seqs[i]));
      if (kind == KIND_THREE) held[2] = flush_command(streams[2]);
      fifth = fifth_migrate ? plain_command(TIER_CMD_MIGRATE_ALL) :
          requeue_command(streams[HELD_COMMANDS], seqs[HELD_COMMANDS]);

      stop(policy, open, when);
      hold(held, when);
      foreach (streams[i]) expect_moved(streams[i], seqs[i], earlier[i], MODEL_FAULTED, $sformatf(
                                        "while stopped, %s", when));
      if (watermark) begin
        set_watermarks(1, 2);
        expect_no_migration(200, $sformatf("while stopped, %s", when));
      end
      exit_with(fifth, offset, when, stopped);
      env.cycles(100);
      // A fifth REQUEUE taken after the exit sets CFG_ERROR only if it found four waiting for the
      // table, which the entry shows below.
      if (stopped || fifth_migrate || kind == KIND_THREE)
        expect_cfg_error(stopped, $sformatf("after the exit, %s", when), cfg_seen);
      else read_cfg_error(cfg_seen);
      if (!stopped && (kind == KIND_REQUEUE || kind == KIND_WATERMARK)) droppable_requeues++;

      if (watermark) begin
        // the watermark migrates every HOT frame, the requeued ones included
        board.wait_idle();
        for (int i = 0; i < int'(HELD_COMMANDS); i++)
          if (kind == KIND_THREE && i == 2)
            expect_moved(streams[i], seqs[i], earlier[i], MODEL_FAULTED, $sformatf(
                         "named by a FLUSH only, %s", when));
          else expect_state(streams[i], seqs[i], MODEL_COLD, $sformatf("after the exit, %s", when));
        env.dir_entry(streams[HELD_COMMANDS], seqs[HELD_COMMANDS], fifth_entry);
        if (stopped) begin
          expect_moved(streams[HELD_COMMANDS], seqs[HELD_COMMANDS], earlier[HELD_COMMANDS],
                       MODEL_FAULTED, $sformatf("after a refused fifth REQUEUE, %s", when));
        end else if (fifth_entry == {earlier[HELD_COMMANDS][63:3], 3'(MODEL_FAULTED)} && cfg_seen &&
                     kind == KIND_WATERMARK) begin
          dropped_requeues++;
          tb_note($sformatf("the fifth REQUEUE left its frame FAULTED, %s", when));
        end else begin
          tb_check(!cfg_seen, $sformatf("CFG_ERROR after a fifth REQUEUE that was taken, %s", when));
          expect_state(streams[HELD_COMMANDS], seqs[HELD_COMMANDS], MODEL_COLD, $sformatf(
                       "after the fifth REQUEUE, %s", when));
        end
        set_watermarks(189, 190);
      end else if (!fifth_migrate) begin
        // nothing starts migration, so the requeued frames stay HOT
        for (int i = 0; i < int'(HELD_COMMANDS); i++)
          expect_moved(streams[i], seqs[i], earlier[i], MODEL_HOT, $sformatf("after the exit, %s", when));
        env.dir_entry(streams[HELD_COMMANDS], seqs[HELD_COMMANDS], fifth_entry);
        if (stopped) begin
          expect_moved(streams[HELD_COMMANDS], seqs[HELD_COMMANDS], earlier[HELD_COMMANDS],
                       MODEL_FAULTED, $sformatf("after a refused fifth REQUEUE, %s", when));
        end else if (fifth_entry == {earlier[HELD_COMMANDS][63:3], 3'(MODEL_FAULTED)} && cfg_seen) begin
          // allowed only while four requeues wait for the table
          dropped_requeues++;
          tb_note($sformatf("the fifth REQUEUE left its frame FAULTED, %s", when));
        end else begin
          tb_check(!cfg_seen, $sformatf("CFG_ERROR after a fifth REQUEUE that was taken, %s", when));
          expect_moved(streams[HELD_COMMANDS], seqs[HELD_COMMANDS], earlier[HELD_COMMANDS],
                       MODEL_HOT, $sformatf("after the fifth REQUEUE, %s", when));
        end
        expect_no_migration(2000, $sformatf("with no trigger after the exit, %s", when));
      end else if (stopped) begin
        foreach (streams[i])
          expect_moved(streams[i], seqs[i], earlier[i], MODEL_HOT, $sformatf(
                       "after a refused MIGRATE_ALL, %s", when));
        expect_no_migration(2000, $sformatf("after a refused MIGRATE_ALL, %s", when));
      end else begin
        env.cycles(200);
        board.wait_idle();
        foreach (streams[i])
          expect_state(streams[i], seqs[i], MODEL_COLD, $sformatf("after the fifth command, %s", when));
      end
      finish(open, streams, seqs, when);
    endtask

    // STATUS read at each offset: the reference of the offsets, from the specification's
    // definition of Q_STOPPED, with four harmless commands held
    task calibrate();
      kz_uints_t none;
      for (int offset = -1; offset <= 3; offset++) begin
        kz_apb_item item = new();
        string when = $sformatf("STATUS read at offset %0d", offset);
        bit [31:0] held[$];
        for (int i = 0; i < int'(HELD_COMMANDS); i++) held.push_back(flush_command(fault_streams[i]));
        stop(2, none, when);
        hold(held, when);
        item.addr = ADDR_STATUS;
        exit_with_access(item, offset, when);
        tb_check(item.rdata[1] == (offset < 0), $sformatf("STATUS.Q_STOPPED %0b, %s", item.rdata[1],
                                                          when));
        env.cycles(100);
        expect_qactive(0, $sformatf("after the held commands, %s", when));
      end
    endtask

    virtual task body();
      watch.start();
      setup(40, 20);
      calibrate();
      foreach (HELD_OFFSETS[o])
        for (int kind = 0; kind < 4; kind++)
          for (int policy = 0; policy < 3; policy++) round(kind, policy, HELD_OFFSETS[o]);
      tb_note($sformatf(
              "%0d of %0d fifth REQUEUEs written after the exit behind four requeues were dropped",
              dropped_requeues, droppable_requeues));
      board.final_check(1);
      report_outcomes();
    endtask
  endclass

  // q_held_mixed: REQUEUE held among FLUSH, FLUSH_ALL and MIGRATE_ALL, with a fifth command
  // around the exit. A MIGRATE_ALL acts on the hot queue as it is when its turn comes.
  class kz_test_q_held_mixed extends kz_held_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Commits of the stream that the frame monitor saw after cycle `from`
    function int unsigned commits_after(int unsigned stream, longint unsigned from);
      int unsigned count = 0;
      for (int f = 0; f < env.frames.frames[stream].size(); f++)
        if (env.frames.frames[stream][f].cycle > from) count++;
      return count;
    endfunction

    // 0: REQUEUE, FLUSH, REQUEUE, REQUEUE, then REQUEUE
    // 1: MIGRATE_ALL on an empty hot queue, REQUEUE, REQUEUE, FLUSH_ALL, then REQUEUE
    // 2: FLUSH_ALL, REQUEUE, MIGRATE_ALL, REQUEUE, then MIGRATE_ALL
    task round(int unsigned variant, int unsigned policy, int offset);
      kz_uints_t streams, open;
      bit [13:0] seqs[$];
      bit [63:0] earlier[$];
      bit [31:0] held[$], fifth;
      bit stopped;
      int unsigned committed;
      longint unsigned rise;
      string when = $sformatf("variant %0d, fifth command at offset %0d under Q_POLICY %0d", variant,
                              offset, policy);

      fault_frames(variant == 2 ? 2 : variant == 1 ? 3 : 4, streams, seqs);
      entries(streams, seqs, earlier);

      // Under Q_POLICY 1 the closes while pending would fill the hot queue, which variant 1 needs
      // empty
      if (policy == 2 || (policy == 1 && variant != 1)) open = take_open(2);
      case (variant)
        0: begin
          held = '{requeue_command(streams[0], seqs[0]), flush_command(policy == 2 ? open[0] : 5),
                   requeue_command(streams[1], seqs[1]), requeue_command(streams[2], seqs[2])};
          fifth = requeue_command(streams[3], seqs[3]);
        end
        1: begin
          held = '{plain_command(TIER_CMD_MIGRATE_ALL), requeue_command(streams[0], seqs[0]),
                   requeue_command(streams[1], seqs[1]), plain_command(CMD_FLUSH_ALL)};
          fifth = requeue_command(streams[2], seqs[2]);
        end
        default: begin
          held = '{plain_command(CMD_FLUSH_ALL), requeue_command(streams[0], seqs[0]),
                   plain_command(TIER_CMD_MIGRATE_ALL), requeue_command(streams[1], seqs[1])};
          fifth = plain_command(TIER_CMD_MIGRATE_ALL);
        end
      endcase

      stop(policy, open, when);
      env.counter(CNT_FRAMES_COMMITTED, committed);
      hold(held, when);
      rise = tb_cycle;
      exit_with(fifth, offset, when, stopped);
      env.cycles(100);
      expect_cfg_error(stopped, $sformatf("after the exit, %s", when), cfg_seen);

      case (variant)
        0: begin
          // at most three requeues are ahead of the fifth, so it is never dropped
          for (int i = 0; i < 3; i++)
            expect_moved(streams[i], seqs[i], earlier[i], MODEL_HOT, $sformatf("after the exit, %s", when));
          expect_moved(streams[3], seqs[3], earlier[3], stopped ? MODEL_FAULTED : MODEL_HOT, $sformatf(
                       "after the fifth REQUEUE, %s", when));
          for (int c = 0; c < 2000 && policy == 2 && commits_after(open[0], rise) == 0; c += 10)
            env.cycles(10);
          if (policy == 2) begin
            tb_check_equal(commits_after(open[0], rise), 1, $sformatf(
                           "frames of stream %0d committed after the exit, %s", open[0], when));
            expect_open(open[0], 0, $sformatf("after the held FLUSH, %s", when));
            expect_open(open[1], 1, $sformatf("after a FLUSH of another stream, %s", when));
          end
          expect_no_migration(2000, $sformatf("with no trigger after the exit, %s", when));
        end
        1: begin
          // the MIGRATE_ALL came first, on an empty queue, so nothing migrates
          expect_no_migration(3000, $sformatf("after a MIGRATE_ALL ahead of the requeues, %s", when));
          for (int i = 0; i < 2; i++)
            expect_moved(streams[i], seqs[i], earlier[i], MODEL_HOT, $sformatf("after the exit, %s", when));
          expect_moved(streams[2], seqs[2], earlier[2], stopped ? MODEL_FAULTED : MODEL_HOT, $sformatf(
                       "after the fifth REQUEUE, %s", when));
          foreach (open[i]) expect_open(open[i], 0, $sformatf("after the held FLUSH_ALL, %s", when));
        end
        default: begin
          bit [63:0] entry;
          wait_state(streams[0], seqs[0], MODEL_COLD, 60000, entry);
          if (!stopped) begin
            wait_state(streams[1], seqs[1], MODEL_COLD, 60000, entry);
          end else begin
            // the held MIGRATE_ALL may or may not still run when the second requeue arrives
            board.wait_idle();
            env.dir_entry(streams[1], seqs[1], entry);
            tb_check(entry == {earlier[1][63:3], 3'(MODEL_HOT)} ||
                     (entry_holds(entry, seqs[1]) && entry[2:0] == MODEL_COLD), $sformatf(
                     "stream %0d frame %0d after a refused MIGRATE_ALL, %s: entry 0x%016h",
                     streams[1], seqs[1], when, entry));
          end
          foreach (open[i]) expect_open(open[i], 0, $sformatf("after the held FLUSH_ALL, %s", when));
        end
      endcase

      // no frame was closed by a held command under Q_POLICY 0, where none was open
      if (policy == 0) begin
        bit [31:0] now;
        env.counter(CNT_FRAMES_COMMITTED, now);
        tb_check_equal(now, committed, $sformatf("FRAMES_COMMITTED after held flushes with no frame open, %s",
                                                 when));
      end
      finish(open, streams, seqs, when);
    endtask

    virtual task body();
      watch.start();
      setup(40, 20);
      foreach (HELD_OFFSETS[o])
        for (int variant = 0; variant < 3; variant++)
          for (int policy = 0; policy < 3; policy++) round(variant, policy, HELD_OFFSETS[o]);
      board.final_check(1);
      report_outcomes();
    endtask
  endclass

  // q_held_twice: one FAULTED frame named by several REQUEUEs held together and by one written
  // after the exit. The first makes it HOT and the others find it HOT, so every frame migrates
  // once and the hot queue holds it once.
  class kz_test_q_held_twice extends kz_held_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Migration of the two frames alone, then a fresh frame through the same queue
    task migrate_once(kz_uints_t streams, bit [13:0] seqs[$], bit [63:0] earlier[$], string when);
      int unsigned attempts = env.cold.tracker.attempts.size();
      bit [63:0] entry;
      bit [13:0] seq;
      int unsigned fresh = open_streams[0];
      foreach (streams[i])
        expect_moved(streams[i], seqs[i], earlier[i], MODEL_HOT, $sformatf("after the requeues, %s", when));
      expect_no_migration(1500, $sformatf("with no trigger after the requeues, %s", when));
      migrate_all();
      foreach (streams[i]) wait_state(streams[i], seqs[i], MODEL_COLD, 60000, entry);
      board.wait_idle();
      tb_check_equal(env.cold.tracker.attempts.size() - attempts, streams.size(), $sformatf(
                     "frames migrated by one MIGRATE_ALL after the requeues, %s", when));

      // a frame left twice in the hot queue would be taken again here
      migrate_all();
      expect_no_migration(1500, $sformatf("at a second MIGRATE_ALL, %s", when));
      commit_frame(fresh, lengths_for_pages(1), seq);
      migrate_all();
      wait_state(fresh, seq, MODEL_COLD, 60000, entry);
      board.wait_idle();
      tb_check_equal(env.cold.tracker.attempts.size() - attempts, streams.size() + 1, $sformatf(
                     "frames migrated after the requeues and a fresh frame, %s", when));
    endtask

    virtual task body();
      kz_uints_t streams, none;
      bit [13:0] seqs[$];
      bit [63:0] earlier[$];
      bit stopped;
      watch.start();
      setup(8, 1);

      // held duplicates, and the fifth naming the second frame again after the exit
      for (int policy = 0; policy < 3; policy++)
        for (int offset = 0; offset <= 3; offset += 3) begin
          string when = $sformatf("held duplicates, fifth at offset %0d under Q_POLICY %0d", offset,
                                  policy);
          fault_frames(2, streams, seqs);
          entries(streams, seqs, earlier);
          stop(policy, none, when);
          hold('{requeue_command(streams[0], seqs[0]), requeue_command(streams[0], seqs[0]),
                 requeue_command(streams[1], seqs[1]), requeue_command(streams[0], seqs[0])}, when);
          exit_with(requeue_command(streams[1], seqs[1]), offset, when, stopped);
          env.cycles(100);
          expect_cfg_error(0, $sformatf("after the exit, %s", when), cfg_seen);
          migrate_once(streams, seqs, earlier, when);
          finish(none, streams, seqs, when);
        end

      // the same at the APB's own pace, outside the stopped state
      begin
        string when = "three REQUEUEs of one frame written back to back";
        fault_frames(2, streams, seqs);
        entries(streams, seqs, earlier);
        for (int i = 0; i < 3; i++) requeue(streams[0], seqs[0]);
        requeue(streams[1], seqs[1]);
        requeue(streams[1], seqs[1]);
        env.cycles(100);
        migrate_once(streams, seqs, earlier, when);
        finish(none, streams, seqs, when);
      end
      board.final_check(1);
      report_outcomes();
    endtask
  endclass

  // q_held_reset: a reset drops the held commands, while stopped and while they drain after the
  // exit. None of them acts after the sweep, QACTIVE falls, and the next stop holds four again.
  class kz_test_q_held_reset extends kz_held_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task reset_now(string when);
      @(env.ctl.cb);
      #3ns;
      env.ctl.rst_n = 1'b0;
      env.set_active(0);
      #1ns;
      tb_check(env.q.vif.qacceptn === 1'b1 && env.q.vif.qdeny === 1'b0, $sformatf(
               "reset %s: QACCEPTn %b QDENY %b", when, env.q.vif.qacceptn, env.q.vif.qdeny));
      env.cycles(rng.range(2, 12));
      env.release_reset();
      watch.clear();
      board.clear();
      env.wait_init_done();
      setup_streams();
    endtask

    task setup_streams();
      enable_streams(open_streams);
      set_watermarks(189, 190);
    endtask

    // Frames open on every stream, and none of them closed by a command from before the reset
    task open_all(string when);
      foreach (open_streams[i]) void'(good(open_streams[i], rng.range(8, 200)));
      env.settle();
      env.cycles(500);
      foreach (open_streams[i]) expect_open(open_streams[i], 1, when);
      expect_counter(CNT_FRAMES_COMMITTED, 0, when);
      expect_qactive(0, when);
      expect_cfg_error(0, when, cfg_seen);
    endtask

    // Four FLUSHes held, each naming a stream that will have an open frame after the reset
    task hold_flushes(string when);
      kz_uints_t none;
      bit [31:0] held[$];
      for (int i = 0; i < int'(HELD_COMMANDS); i++) held.push_back(flush_command(open_streams[i]));
      stop(2, none, when);
      foreach (held[i]) env.reg_write(ADDR_CMD, held[i]);
      expect_cfg_error(0, $sformatf("with four commands held, %s", when), cfg_seen);
      expect_qactive(1, $sformatf("with four commands held, %s", when));
    endtask

    virtual task body();
      kz_uints_t none;
      bit [31:0] held[$];
      bit stopped;
      longint unsigned rise;
      watch.start();
      for (int s = 0; s < 6; s++) open_streams.push_back(10 + 9 * s);
      setup_streams();

      // reset while stopped with four commands held
      open_all("before the first stop");
      hold_flushes("before a reset while stopped");
      reset_now("while stopped with four commands held");
      open_all("after a reset that dropped four held commands");

      // reset just after the exit, while the held commands drain
      hold_flushes("before a reset in the drain");
      q_raise("with four commands held");
      reset_now("while the held commands drain");
      open_all("after a reset in the drain of the held commands");

      // the next stop holds exactly four: the fifth is refused, and the four close their frames
      stop(2, none, "after the resets");
      for (int i = 0; i < int'(HELD_COMMANDS); i++) held.push_back(flush_command(open_streams[i]));
      hold(held, "after the resets");
      rise = tb_cycle;
      exit_with(flush_command(open_streams[HELD_COMMANDS]), -1, "after the resets", stopped);
      env.cycles(2000);
      expect_cfg_error(1, "after a fifth command while stopped, after the resets", cfg_seen);
      foreach (open_streams[i])
        expect_open(open_streams[i], i >= int'(HELD_COMMANDS), "after the exit, after the resets");
      expect_counter(CNT_FRAMES_COMMITTED, HELD_COMMANDS, "after the exit, after the resets");
      foreach (open_streams[i]) begin
        kz_frame_seen frames[$] = env.frames.frames[open_streams[i]];
        foreach (frames[f])
          tb_check(frames[f].cycle > rise, $sformatf(
                   "stream %0d committed at cycle %0d, before QREQn rose at %0d", open_streams[i],
                   frames[f].cycle, rise));
      end
      board.final_check(1);
      report_outcomes();
    endtask
  endclass

  function automatic kz_test create_held_test(string name, kz_env env);
    kz_test_q_held_requeue q_held_requeue;
    kz_test_q_held_mixed q_held_mixed;
    kz_test_q_held_twice q_held_twice;
    kz_test_q_held_reset q_held_reset;
    case (name)
      "q_held_requeue": begin
        q_held_requeue = new(name, env);
        return q_held_requeue;
      end
      "q_held_mixed": begin
        q_held_mixed = new(name, env);
        return q_held_mixed;
      end
      "q_held_twice": begin
        q_held_twice = new(name, env);
        return q_held_twice;
      end
      "q_held_reset": begin
        q_held_reset = new(name, env);
        return q_held_reset;
      end
      default: return null;
    endcase
  endfunction
