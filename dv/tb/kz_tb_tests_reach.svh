  // WIDE READS, DECERR FAULTS, WRITE BURSTS AT A Q-CHANNEL REQUEST AND PRESSURE CLOSES

  // BASE OF THESE TESTS
  class kz_reach_test extends kz_cold_test;
    int unsigned wide_bursts;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Records of one source until about `bytes` raw bytes, closed by a flush; returns the sequence
    task commit_source(input kz_mode_stream source, input int unsigned bytes, output bit [13:0] seq);
      bit [63:0] entry;
      int unsigned total = 0;
      next_seq(source.stream, seq);
      while (total < bytes) begin
        kz_axis_item item = kz_axis_item::from_record(source.next());
        if (total + item.data.size() > 4000) break;
        env.source.send(item);
        total += item.data.size();
      end
      env.wait_source_idle();
      env.cycles(2 * total + 300);
      env.flush_stream(source.stream);
      wait_state(source.stream, seq, MODEL_HOT, 30000, entry);
    endtask

    // A frame's bytes padded to its 4 KiB window, every byte known
    function void window_of(input int unsigned stream, input bit [13:0] seq,
                            output byte unsigned bytes[$], output bit have[$],
                            output int unsigned raw_len);
      bytes = content_of(stream, seq);
      raw_len = bytes.size();
      while (bytes.size() < 4096) bytes.push_back(0);
      have.delete();
      for (int i = 0; i < 4096; i++) have.push_back(1);
    endfunction

    function kz_read_burst wide(int unsigned stream, bit [13:0] seq, int unsigned raw_len);
      bit [2:0] size = 3'(rng.range(3, 7));
      int unsigned bytes = 1 << size;
      int unsigned offset = rng.below(raw_len + 64);
      int unsigned draw = rng.below(10);
      bit [7:0] len;
      if (offset % bytes == 0) offset += rng.range(1, bytes - 1);
      offset = offset % 4096;
      if (offset % bytes == 0) offset = bytes + 1;
      len = draw < 3 ? 8'd0 : draw < 6 ? 8'(rng.range(1, 15)) : draw < 8 ? 8'd255 : 8'(rng.range(16, 254));
      wide_bursts++;
      return kz_read_burst::make(read_address(stream, seq, offset), len, size);
    endfunction

    // Legal sequential bursts over the whole frame, each followed by a wide burst of the same
    // frame, four outstanding at a time
    task read_round(int unsigned stream, bit [13:0] seq, string where);
      byte unsigned bytes[$];
      bit have[$];
      bit hits[$];
      int unsigned raw_len, offset = 0;
      kz_read_burst bursts[$];
      window_of(stream, seq, bytes, have, raw_len);
      while (offset < raw_len) begin
        bit [2:0] size = 3'(rng.below(3));
        int unsigned step = 1 << size;
        int unsigned beats = rng.range(1, 24);
        int unsigned start = offset;
        if (rng.chance(300)) start = offset + rng.range(1, 3);
        if (start >= 4096) break;
        if ((start / step) * step + beats * step > 4096) beats = (4096 - (start / step) * step) / step;
        bursts.push_back(kz_read_burst::make(read_address(stream, seq, start), 8'(beats - 1), size));
        hits.push_back(1);
        offset = (start / step) * step + beats * step;
        bursts.push_back(wide(stream, seq, raw_len));
        hits.push_back(1);
      end

      // a wide burst whose entry holds another sequence
      bursts.push_back(wide(stream, seq + 14'd5, raw_len));
      hits.push_back(0);
      env.issue_and_wait(bursts);
      foreach (bursts[i]) begin
        env.check_burst(bursts[i], hits[i], raw_len, bytes, have, 1);
        if (bursts[i].size > 2 && bursts[i].any_okay())
          tb_fail($sformatf("%s: OKAY beat in %s", where, bursts[i].to_string()));
      end
    endtask
  endclass

  // read_wide_unaligned: INCR bursts of ARSIZE 3 to 7 from unaligned addresses, among legal
  // bursts of the same frame that are outstanding with them, on HOT and then COLD frames of every
  // mode. Every beat of a wide burst is SLVERR with zero data, and each counts once in READ_ERRORS.
  class kz_test_read_wide_unaligned extends kz_reach_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      kz_mode_stream sources[$];
      bit [13:0] seqs[$];
      bit [31:0] errors_before, errors_after;
      sources.push_back(mode_stream(30, MODEL_RAW, 2));
      sources.push_back(mode_stream(31, MODEL_LZSS, 0));
      sources.push_back(mode_stream(32, MODEL_LZSS, 2));
      sources.push_back(mode_stream(33, MODEL_TS, 1));
      sources.push_back(mode_stream(34, MODEL_TS_LZSS, 2));
      configure(sources);
      set_ring(32'h0040_0000, 256);
      set_watermarks(189, 190);
      env.host.max_outstanding = 4;
      env.host.rready_percent = 70;

      foreach (sources[i]) begin
        bit [13:0] seq;
        commit_source(sources[i], rng.range(300, 2500), seq);
        seqs.push_back(seq);
      end

      // a wide burst alone, then its count and interrupt
      board.clear_irq();
      env.counter(CNT_READ_ERRORS, errors_before);
      begin
        kz_read_burst single[$];
        byte unsigned bytes[$];
        bit have[$];
        int unsigned raw_len;
        window_of(sources[0].stream, seqs[0], bytes, have, raw_len);
        single.push_back(kz_read_burst::make(read_address(sources[0].stream, seqs[0], 6), 3, 3));
        wide_bursts++;
        env.issue_and_wait(single);
        env.check_burst(single[0], 1, raw_len, bytes, have, 1);
      end
      env.cycles(4);
      env.counter(CNT_READ_ERRORS, errors_after);
      tb_check_equal(errors_after - errors_before, 1, "READ_ERRORS after one ARSIZE 3 burst at offset 6");
      board.check_irq("after one wide burst");

      // hot frames
      foreach (sources[i]) read_round(sources[i].stream, seqs[i], "hot");

      // more bursts presented than the slave holds, RREADY low until the address channel stalls
      begin
        kz_read_burst many[$];
        byte unsigned bytes[$];
        bit have[$];
        int unsigned raw_len;
        window_of(sources[1].stream, seqs[1], bytes, have, raw_len);
        env.host.max_outstanding = 8;
        env.host.rready_hold = 1;
        for (int i = 0; i < 8; i++)
          many.push_back(kz_read_burst::make(read_address(sources[1].stream, seqs[1], 16 * i), 3));
        foreach (many[i]) env.host.read(many[i]);
        env.cycles(400);
        tb_note($sformatf("%0d read bursts accepted with RREADY held low", env.host.r_queue.size()));
        env.host.rready_hold = 0;
        foreach (many[i]) env.host.wait_burst(many[i]);
        foreach (many[i]) env.check_burst(many[i], 1, raw_len, bytes, have, 1);
        env.host.max_outstanding = 4;
      end
      board.check_counter(CNT_READ_ERRORS, "after the hot rounds");

      // the same frames COLD
      migrate_everything();
      foreach (sources[i]) expect_entry(sources[i].stream, seqs[i], MODEL_COLD, "after MIGRATE_ALL");
      foreach (sources[i]) read_round(sources[i].stream, seqs[i], "cold");
      board.check_counter(CNT_READ_ERRORS, "after the cold rounds");
      board.check_counter(CNT_CRC_ERRORS, "after the cold rounds");
      tb_note($sformatf("%0d bursts of ARSIZE 3 to 7 from unaligned addresses", wide_bursts));
      env.host.rready_percent = 100;
      board.final_check(1);
    endtask
  endclass

  // migrate_decerr: DECERR write responses after earlier failures of the same frame, a frame
  // faulted by a DECERR at each retry limit, and DECERR within the limit, then every faulted frame
  // requeued and migrated
  class kz_test_migrate_decerr extends kz_reach_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task expect_reissues(kz_cold_attempt attempt, int unsigned expected, string when);
      if (attempt == null) tb_fail($sformatf("%s: no migration seen", when));
      else tb_check_equal(attempt.reissues, expected, $sformatf("re-issues %s", when));
    endtask

    function kz_cold_attempt last_attempt(int unsigned stream, bit [13:0] seq);
      kz_cold_attempt found = null;
      foreach (env.cold.tracker.attempts[i])
        if (env.cold.tracker.attempts[i].stream == stream && env.cold.tracker.attempts[i].seq == seq)
          found = env.cold.tracker.attempts[i];
      return found;
    endfunction

    virtual task body();
      int unsigned streams[$] = '{21, 22, 23, 24};
      kz_cold_rule rules[$];
      bit [13:0] seq_a, seq_b, seq_c, seq_d, seq_e;
      bit [63:0] entry;
      enable_streams(streams);
      set_ring(32'h0008_0000, 256);
      set_watermarks(189, 190);
      env.set_frame_limit(4096);
      random_latency(2, 30);
      board.clear_irq();

      // RETRY_LIMIT 3, one page: SLVERR, SLVERR, then DECERR on the third and fourth answers.
      // The fourth failure is past the limit, so the frame goes FAULTED on a DECERR.
      set_retry_limit(3);
      next_seq(21, seq_a);
      rules.push_back(env.cold.fail_frame(21, seq_a, RESP_SLVERR, 2));
      rules.push_back(env.cold.fail_frame(21, seq_a, RESP_DECERR, 0));
      commit_frame(21, lengths_for_pages(1), seq_a);
      migrate_all();
      wait_state(21, seq_a, MODEL_FAULTED, 30000, entry);
      board.wait_idle();
      expect_reissues(last_attempt(21, seq_a), 3, "of a frame faulted on its fourth answer");
      board.check_counter(CNT_MIG_RETRIES, "after the DECERR fault");
      board.check_counter(CNT_MIG_FAULTS, "after the DECERR fault");
      board.check_counter(CNT_FRAMES_MIGRATED, "after the DECERR fault");
      board.check_irq("after the DECERR fault");
      read_round(21, seq_a, "FAULTED");
      board.check_counter(CNT_READ_ERRORS, "after reads of the FAULTED frame");
      check_all();

      // RETRY_LIMIT 1, three pages in flight together, all DECERR, with a good frame behind it.
      // Page 0 fails within the limit and is re-issued although pages 1 and 2 failed past it,
      // and the good frame goes COLD only after the faulted one.
      set_retry_limit(1);
      env.cold.latency = 60;
      env.cold.latency_max = 90;
      next_seq(22, seq_b);
      rules.push_back(env.cold.fail_frame(22, seq_b, RESP_DECERR, 0));
      commit_frame(22, lengths_for_pages(3), seq_b);
      commit_frame(23, lengths_for_pages(2), seq_c);
      migrate_all();

      // The good frame's entry is read before the faulted one's, so a COLD good frame next to a
      // faulted frame not yet FAULTED means the good one went COLD first.
      begin
        bit [63:0] good, bad;
        longint unsigned start = tb_cycle;
        bit order_broken = 0;
        do begin
          env.dir_entry(23, seq_c, good);
          env.dir_entry(22, seq_b, bad);
          if (entry_holds(good, seq_c) && good[2:0] == MODEL_COLD &&
              !(entry_holds(bad, seq_b) && bad[2:0] == MODEL_FAULTED))
            order_broken = 1;
        end while (!(good[2:0] == MODEL_COLD && bad[2:0] == MODEL_FAULTED) && tb_cycle - start < 30000);
        tb_check(!order_broken, $sformatf(
                 "frame %0d/%0d went COLD while %0d/%0d, taken before it, was not yet FAULTED",
                 23, seq_c, 22, seq_b));
      end
      wait_state(23, seq_c, MODEL_COLD, 100, entry);
      board.wait_idle();
      wait_state(22, seq_b, MODEL_FAULTED, 100, entry);
      expect_reissues(last_attempt(22, seq_b), 1, "of a three-page frame at RETRY_LIMIT 1");
      board.check_counter(CNT_MIG_RETRIES, "at RETRY_LIMIT 1");
      board.check_counter(CNT_MIG_FAULTS, "at RETRY_LIMIT 1");
      board.check_counter(CNT_FRAMES_MIGRATED, "at RETRY_LIMIT 1");

      // RETRY_LIMIT 0: the first DECERR faults the frame
      set_retry_limit(0);
      random_latency(2, 30);
      next_seq(24, seq_d);
      rules.push_back(env.cold.fail_frame(24, seq_d, RESP_DECERR, 1));
      commit_frame(24, lengths_for_pages(2), seq_d);
      migrate_all();
      wait_state(24, seq_d, MODEL_FAULTED, 30000, entry);
      board.wait_idle();
      expect_reissues(last_attempt(24, seq_d), 0, "at RETRY_LIMIT 0");

      // RETRY_LIMIT 2: DECERR twice on the second page, then OKAY. DECERR stores nothing, so the
      // cold image is right only if the page was written again.
      set_retry_limit(2);
      next_seq(21, seq_e);
      rules.push_back(env.cold.fail_frame(21, seq_e, RESP_DECERR, 2));
      commit_frame(21, lengths_for_pages(2), seq_e);
      migrate_all();
      wait_state(21, seq_e, MODEL_COLD, 30000, entry);
      board.wait_idle();
      expect_reissues(last_attempt(21, seq_e), 2, "of a frame that went COLD after two DECERR");
      board.check_counter(CNT_MIG_RETRIES, "after DECERR within the limit");
      board.check_counter(CNT_MIG_FAULTS, "after DECERR within the limit");
      board.check_irq("after the DECERR cases");
      check_all();

      // the faulted frames requeued: DECERR on the first try of each new attempt, within the limit
      foreach (rules[i]) rules[i].enabled = 0;
      rules.push_back(env.cold.fail_frame(21, seq_a, RESP_DECERR, 1));
      rules.push_back(env.cold.fail_frame(22, seq_b, RESP_DECERR, 1));
      requeue(21, seq_a);
      requeue(22, seq_b);
      requeue(24, seq_d);
      env.cycles(50);
      migrate_all();
      wait_state(21, seq_a, MODEL_COLD, 60000, entry);
      wait_state(22, seq_b, MODEL_COLD, 60000, entry);
      wait_state(24, seq_d, MODEL_COLD, 60000, entry);
      board.wait_idle();
      expect_reissues(last_attempt(21, seq_a), 1, "of the requeued one-page frame");
      board.final_check(1);
    endtask
  endclass

  // q_bursts_count: QREQn falls with 1 to 7 write bursts in flight, under each policy and
  // outcome. Every answer follows the judging rules, the bursts' responses are taken
  // whatever the answer, and an accept comes only after the last of them.
  class kz_test_q_bursts_count extends kz_reach_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Frames of these page counts committed, then MIGRATE_ALL, until all their bursts are in
    // flight. Write responses are held back by the latency.
    task bursts_out(input int unsigned stream, input int unsigned pages[$], output bit [13:0] seqs[$]);
      int unsigned total = 0, waited = 0;
      seqs.delete();
      foreach (pages[i]) begin
        bit [13:0] seq;
        commit_frame(stream, lengths_for_pages(pages[i]), seq);
        seqs.push_back(seq);
        total += pages[i];
      end
      env.cold.latency = 1500;
      env.cold.latency_max = 1500;
      migrate_all();
      while (env.cold.in_flight < total && waited < 20000) begin
        env.cycles(1);
        waited++;
      end
      tb_check_equal(env.cold.in_flight, total, "write bursts in flight before the request");
    endtask

    // Everything committed, migrated and answered between cases
    task quiet_block();
      env.cold.latency = 8;
      env.cold.latency_max = 8;
      env.close_all();
      migrate_all();
      env.cycles(20);
      board.wait_idle();
    endtask

    task expect_states_of(int unsigned stream, bit [13:0] seqs[$], kz_model_state_e state,
                          string when);
      foreach (seqs[i]) expect_entry(stream, seqs[i], state, when);
    endtask

    task after_accept(int unsigned bursts, string when);
      tb_check(watch.answer_edge > watch.last_b_edge, $sformatf(
               "%s: accept on edge %0d, last write response on edge %0d", when, watch.answer_edge,
               watch.last_b_edge));
      tb_check(watch.b_while_pending >= bursts, $sformatf(
               "%s: %0d write responses while pending, %0d bursts were in flight", when,
               watch.b_while_pending, bursts));
      expect_stopped(1, when);
    endtask

    virtual task body();
      bit [13:0] seqs[$];
      int unsigned stream = 44, other = 45;
      int unsigned extra[$] = '{45, 46};
      watch.start();
      enable_streams('{stream, 45, 46});
      set_ring(32'h0020_0000, 1024);
      set_watermarks(189, 190);
      env.set_frame_limit(4096);

      // 1 burst, Q_POLICY 2, no time-out: accepted once the response is in and the frame is COLD
      set_policy(2);
      set_q_timeout(0);
      bursts_out(stream, '{1}, seqs);
      q_lower();
      q_expect(Q_ACCEPTED, Q_ANSWER_EDGES + 1, 4000, "1 write burst in flight");
      after_accept(1, "1 burst");
      expect_states_of(stream, seqs, MODEL_COLD, "at the accept with 1 burst");
      q_raise("after 1 burst");
      quiet_block();

      // 2 bursts of two frames, Q_POLICY 0 with a frame open: denied in the first judged cycle,
      // and both frames still go COLD
      set_policy(0);
      void'(good(other, 100));
      env.settle();
      bursts_out(stream, '{1, 1}, seqs);
      q_lower();
      q_expect(Q_DENIED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, "2 bursts in flight, a frame open, Q_POLICY 0");
      q_raise("after the deny with 2 bursts");
      board.wait_idle();
      expect_states_of(stream, seqs, MODEL_COLD, "after the deny with 2 bursts");
      board.check_counter(CNT_Q_DENIES, "after the deny with 2 bursts");
      board.check_counter(CNT_FRAMES_MIGRATED, "after the deny with 2 bursts");
      quiet_block();

      // 4 bursts of two frames, Q_POLICY 1 with frames open on two streams: the frames close
      // while pending and are committed, none starts migrating, and the accept follows the last
      // response
      set_policy(1);
      set_q_timeout(0);
      begin
        bit [13:0] flushed[$];
        bit [31:0] status;
        foreach (extra[i]) begin
          bit [13:0] seq;
          next_seq(extra[i], seq);
          flushed.push_back(seq);
          void'(good(extra[i], rng.range(40, 200)));
        end
        env.settle();
        bursts_out(stream, '{2, 2}, seqs);
        q_lower();
        q_expect(Q_ACCEPTED, Q_ANSWER_EDGES + 1, 4000, "4 bursts in flight, Q_POLICY 1");
        after_accept(4, "4 bursts");
        expect_states_of(stream, seqs, MODEL_COLD, "at the accept with 4 bursts");
        foreach (extra[i]) begin
          env.stream_status(extra[i], status);
          tb_check(!status[0], $sformatf("stream %0d has an open frame at a Q_POLICY 1 accept",
                                         extra[i]));
          expect_entry(extra[i], flushed[i], MODEL_HOT, "closed by the Q_POLICY 1 request");
        end
      end
      q_raise("after 4 bursts");
      quiet_block();

      // 5 bursts of two frames, Q_TIMEOUT below the response latency: denied on the time-out edge,
      // and the responses come after the deny
      set_policy(2);
      set_q_timeout(40);
      bursts_out(stream, '{3, 2}, seqs);
      q_lower();
      q_expect(Q_DENIED, 40 + Q_JUDGE_EDGE, 40 + Q_JUDGE_EDGE, "5 bursts in flight, Q_TIMEOUT 40");
      tb_check_equal(watch.b_while_pending, 0, "write responses before the time-out");
      q_raise("after the time-out with 5 bursts");
      board.wait_idle();
      expect_states_of(stream, seqs, MODEL_COLD, "after the time-out with 5 bursts");
      quiet_block();

      // 6 bursts of one frame, the third answered SLVERR: its re-issue runs while the request is
      // pending, and the accept waits for that response too
      set_q_timeout(0);
      set_retry_limit(3);
      begin
        kz_cold_rule rule = env.cold.fail_count(env.cold.write_number + 2, RESP_SLVERR);
        bursts_out(stream, '{6}, seqs);
        q_lower();
        q_expect(Q_ACCEPTED, Q_ANSWER_EDGES + 1, 8000, "6 bursts in flight, one SLVERR");
        tb_check_equal(rule.hits, 1, "SLVERR given among the 6 bursts");
        after_accept(7, "6 bursts and a re-issue");
        expect_states_of(stream, seqs, MODEL_COLD, "at the accept with 6 bursts");
        board.check_counter(CNT_MIG_RETRIES, "at the accept with 6 bursts");
        q_raise("after 6 bursts");
      end
      quiet_block();

      // 3 bursts of one frame at RETRY_LIMIT 0, the second answered DECERR: the frame goes FAULTED
      // while the request is pending, and the accept follows its last response
      set_retry_limit(0);
      begin
        kz_cold_rule rule = env.cold.fail_count(env.cold.write_number + 1, RESP_DECERR);
        bursts_out(stream, '{3}, seqs);
        q_lower();
        q_expect(Q_ACCEPTED, Q_ANSWER_EDGES + 1, 4000, "3 bursts in flight, one DECERR past the limit");
        tb_check_equal(rule.hits, 1, "DECERR given among the 3 bursts");
        after_accept(3, "3 bursts and a fault");
        expect_states_of(stream, seqs, MODEL_FAULTED, "at the accept with 3 bursts");
        board.check_counter(CNT_MIG_FAULTS, "at the accept with 3 bursts");
        board.check_counter(CNT_MIG_RETRIES, "at the accept with 3 bursts");
        q_raise("after 3 bursts");
        set_retry_limit(3);
        requeue(stream, seqs[0]);
      end
      quiet_block();
      expect_states_of(stream, seqs, MODEL_COLD, "requeued after the fault");

      // 7 bursts of two frames, Q_POLICY 2: a host read of a migrating frame while pending denies
      // the request on the next edge, and reads back the hot copy
      set_q_timeout(0);
      begin
        kz_read_burst read;
        kz_read_burst reads[$];
        byte unsigned bytes[$];
        bit have[$];
        int unsigned raw_len;
        bursts_out(stream, '{4, 3}, seqs);
        q_lower();
        env.cycles(rng.range(20, 200));
        tb_check(watch.answer == Q_NONE, $sformatf(
                 "answer %s with 7 bursts in flight before the read", watch.answer.name()));
        read = kz_read_burst::make(read_address(stream, seqs[0], 0), 8'(rng.range(3, 40)));
        env.host.read(read);
        q_wait(400);
        tb_check(watch.answer == Q_DENIED && watch.first_valid_edge != 0 &&
                 watch.answer_edge == watch.first_valid_edge + 1, $sformatf(
                 "read while 7 bursts in flight: answer %s on edge %0d, valid first on edge %0d",
                 watch.answer.name(), watch.answer_edge, watch.first_valid_edge));
        q_raise("after the read deny with 7 bursts");
        env.host.wait_burst(read);
        window_of(stream, seqs[0], bytes, have, raw_len);
        env.check_burst(read, 1, raw_len, bytes, have, 1);
        board.wait_idle();
        expect_states_of(stream, seqs, MODEL_COLD, "after the read deny with 7 bursts");
      end

      env.cold.latency = 8;
      env.cold.latency_max = 8;
      board.final_check(1);
      report_outcomes();
    endtask
  endclass

  // pressure_closes: the hot tier held by FAULTED frames and by open frames that each reserve one
  // page more than they use, then records that each need one more page while the write responses
  // are held back. Open frames close one at a time, each closed frame starts migrating, and the
  // closes stop once a closed frame would have to wait for migration.
  class kz_test_pressure_closes extends kz_reach_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned open_streams = 56;
      int unsigned waiting_records = 7;
      int unsigned streams[$];
      int unsigned fill_lengths[$];
      bit [13:0] faulted[$];
      kz_cold_rule fill_rule;
      bit [13:0] seq;
      bit [63:0] entry;
      bit [31:0] usage, committed_before, committed_after;
      for (int s = 0; s < STREAMS; s++) streams.push_back(s);
      enable_streams(streams);
      set_ring(32'h0100_0000, 1024);
      set_watermarks(189, 190);
      set_retry_limit(0);
      env.set_frame_limit(4096);
      random_latency(2, 20);

      // 144 pages held by nine FAULTED frames of 16 pages each
      fill_rule = env.cold.fail_address(env.cold.block_address(0), env.cold.block_address(1023),
                                        RESP_SLVERR, 0);
      repeat (15) fill_lengths.push_back(256);
      fill_lengths.push_back(232);
      for (int f = 0; f < 9; f++) begin
        commit_frame(open_streams + f % 8, fill_lengths, seq);
        faulted.push_back(seq);
      end
      migrate_all();
      for (int f = 0; f < 9; f++) wait_state(open_streams + f % 8, faulted[f], MODEL_FAULTED, 60000, entry);
      board.wait_idle();
      fill_rule.enabled = 0;

      // one 230-byte record on each other stream: one page used and two reserved, so the tier is full
      for (int s = 0; s < open_streams; s++) void'(good(s, 230));
      env.settle();
      env.reg_read(ADDR_HOT_USAGE, usage);
      tb_check_equal(usage[8:0], 144 + open_streams, "used pages with every stream open");
      tb_check_equal(usage[8:0] + usage[24:16], HOT_PAGES, "used and reserved pages with every stream open");
      env.counter(CNT_FRAMES_COMMITTED, committed_before);

      // Each 256-byte record needs a third page for its frame, and each close returns one page.
      // No page is freed while the responses are held, and a ninth closed frame waits for the
      // eight bursts in flight, which stops the closes.
      env.cold.latency = 40000;
      env.cold.latency_max = 40000;
      for (int r = 0; r < int'(waiting_records); r++) void'(good(r, 256));
      env.cycles(15000);
      env.counter(CNT_FRAMES_COMMITTED, committed_after);
      tb_check(committed_after - committed_before >= waiting_records &&
               committed_after - committed_before <= COLD_MAX_IN_FLIGHT + 1, $sformatf(
               "%0d frames closed by pressure with %0d records waiting and the responses held, expected %0d to %0d",
               committed_after - committed_before, waiting_records, waiting_records,
               COLD_MAX_IN_FLIGHT + 1));
      tb_check_equal(env.cold.in_flight, COLD_MAX_IN_FLIGHT, "write bursts in flight while the closes stop");
      tb_note($sformatf("%0d frames closed by pressure while the responses were held",
                        committed_after - committed_before));

      // the responses come, the frames free their pages and the records go on
      env.cold.latency = 8;
      env.cold.latency_max = 8;
      board.wait_idle(200000);
      env.settle();
      for (int f = 0; f < 9; f++) begin
        requeue(open_streams + f % 8, faulted[f]);
        env.cycles(200);
      end
      board.final_check(1);
    endtask
  endclass

  // TEST SELECTION
  function automatic kz_test create_reach_test(string name, kz_env env);
    kz_test_read_wide_unaligned read_wide_unaligned;
    kz_test_migrate_decerr migrate_decerr;
    kz_test_q_bursts_count q_bursts_count;
    kz_test_pressure_closes pressure_closes;
    case (name)
      "read_wide_unaligned": begin
        read_wide_unaligned = new(name, env);
        return read_wide_unaligned;
      end
      "migrate_decerr": begin
        migrate_decerr = new(name, env);
        return migrate_decerr;
      end
      "q_bursts_count": begin
        q_bursts_count = new(name, env);
        return q_bursts_count;
      end
      "pressure_closes": begin
        pressure_closes = new(name, env);
        return pressure_closes;
      end
      default: return null;
    endcase
  endfunction
