  // COLD FETCH

  // BASE OF THE COLD FETCH TESTS
  class kz_cold_test extends kz_power_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task migrate_everything();
      migrate_all();
      env.cycles(20);
      board.wait_idle();
    endtask

    // No read burst on the master port for `quiet` cycles in a row
    task wait_reads_idle(int unsigned quiet = 200, int unsigned limit = 200000);
      longint unsigned start = tb_cycle;
      int unsigned still = 0;
      while (still < quiet && tb_cycle - start < limit) begin
        env.cycles(1);
        still = env.cold.read_idle() ? still + 1 : 0;
      end
      if (still < quiet) tb_fail($sformatf("master read channel still busy after %0d cycles", limit));
    endtask

    function kz_cold_attempt cold_copy(int unsigned stream, bit [13:0] seq);
      kz_cold_attempt attempt = env.cold.tracker.find(6'(stream), seq, ATTEMPT_DONE);
      if (attempt == null) tb_fail($sformatf("stream %0d frame %0d never migrated", stream, seq));
      return attempt;
    endfunction

    // Bytes of a committed frame, from the model frame that the monitor built at its commit
    function kz_bytes_t content_of(int unsigned stream, bit [13:0] seq);
      kz_frame_seen written = env.frames.find(stream, seq);
      kz_bytes_t none;
      if (written == null || written.model == null) begin
        tb_fail($sformatf("stream %0d frame %0d: no commit seen", stream, seq));
        return none;
      end
      return written.model.data;
    endfunction

    // Why a fetch of the frame would fail now, from the memory model and its rules
    function string predicted_fault(int unsigned stream, bit [13:0] seq);
      kz_cold_attempt attempt = cold_copy(stream, seq);
      kz_bytes_t content = content_of(stream, seq);
      if (attempt == null) return "no cold copy";
      return env.cold.fetch_fault(attempt.start_block, attempt.pages, 6'(stream), seq,
                                  content.size());
    endfunction

    task expect_entry(int unsigned stream, bit [13:0] seq, kz_model_state_e state, string when);
      bit [63:0] entry;
      env.dir_entry(stream, seq, entry);
      tb_check(entry_holds(entry, seq) && entry[2:0] == state, $sformatf(
               "stream %0d frame %0d %s: entry 0x%016h, expected %s", stream, seq, when, entry,
               state.name()));
    endtask

    // Bursts of one frame, issued together and checked once all have ended. With no fault each
    // burst is checked against the frame's bytes. A fault predicted for the fetch makes every
    // beat SLVERR, and each burst then counts as a failed fetch. `fetches` returns the fetches of
    // the frame that started meanwhile.
    task read_bursts(input int unsigned stream, input bit [13:0] seq, input kz_read_burst bursts[$],
                     input string fault, output int unsigned fetches);
      kz_cold_attempt attempt = env.cold.tracker.find(6'(stream), seq, ATTEMPT_DONE);
      longint unsigned start = tb_cycle;
      env.issue_and_wait(bursts);
      fetches = attempt == null ? 0 : env.cold.fetches_since(attempt, start);
      check_bursts(stream, seq, bursts, fault);
    endtask

    function void check_bursts(int unsigned stream, bit [13:0] seq, kz_read_burst bursts[$],
                               string fault);
      kz_bytes_t content = content_of(stream, seq);
      bit have[$];
      foreach (bursts[i]) begin
        if (fault == "") begin
          env.check_burst(bursts[i], 1, content.size(), content, have, 1);
          continue;
        end
        foreach (bursts[i].resp[beat])
        if (bursts[i].resp[beat] != RESP_SLVERR || bursts[i].data[beat] != 0) begin
          tb_fail($sformatf(
                  "beat %0d of %s: RRESP %0d data 0x%08h, expected SLVERR with zero data for a fetch that fails on %s",
                  beat,
                  bursts[i].to_string(),
                  bursts[i].resp[beat],
                  bursts[i].data[beat],
                  fault
                  ));
          break;
        end
        env.sb.read_error_bursts++;
        env.sb.crc_error_bursts++;
      end
    endfunction

    // The whole frame in one pattern
    task read_whole(input int unsigned stream, input bit [13:0] seq,
                    input kz_read_pattern_e pattern, input string fault,
                    output int unsigned fetches);
      kz_read_burst bursts[$];
      kz_bytes_t content = content_of(stream, seq);
      env.plan_reads(stream, seq, content.size(), pattern, bursts);
      read_bursts(stream, seq, bursts, fault, fetches);
    endtask

    // A read of a sequence that the entry does not hold: SLVERR from the lookup, no fetch
    task read_missing(int unsigned stream, bit [13:0] seq, string why);
      kz_read_burst burst = kz_read_burst::make(read_address(stream, seq, 0), 8'(7));
      kz_bytes_t none;
      bit have[$];
      longint unsigned start = tb_cycle;
      env.host.read(burst);
      env.host.wait_burst(burst);
      env.check_burst(burst, 0, 0, none, have);
      tb_check(env.cold.reads_since(start) == 0, $sformatf(
               "stream %0d frame %0d %s: %0d master reads for a burst the entry does not hold",
               stream, seq, why, env.cold.reads_since(start)));
    endtask

    // One frame of the stream's records of these lengths, committed and made COLD
    task cold_frame(input int unsigned stream, input int unsigned lengths[$],
                    output bit [13:0] seq);
      bit [63:0] entry;
      commit_frame(stream, lengths, seq);
      if (seq >= SLOTS) env.cold.tracker.retire(6'(stream), seq - SLOTS);
      migrate_everything();
      wait_state(stream, seq, MODEL_COLD, 30000, entry);
    endtask

    // Frames of `pages` pages each, made COLD one after the other
    task cold_frames(input int unsigned stream, input int unsigned pages[$],
                     output bit [13:0] seqs[$]);
      seqs.delete();
      foreach (pages[i]) begin
        bit [13:0] seq;
        cold_frame(stream, lengths_for_pages(pages[i]), seq);
        seqs.push_back(seq);
      end
    endtask

    // Records of each source until it has opened `frames` frames, then every frame COLD
    task fill_streams(kz_mode_stream sources[$], int unsigned frames);
      bit done[$];
      int unsigned left = sources.size();
      foreach (sources[i]) done.push_back(0);
      while (left != 0) begin
        foreach (sources[i]) begin
          bit [31:0] status;
          if (done[i]) continue;
          send_records('{sources[i]}, 4);
          while (env.source.queue.size() > 16) env.cycles(8);
          env.stream_status(sources[i].stream, status);
          if (status[21:8] + status[0] > frames) begin
            done[i] = 1;
            left--;
          end
        end
      end
      env.close_all();
      migrate_everything();
    endtask

    // Fetch of the frame that the next burst needs has started before the burst
    function bit fetched_before(kz_cold_attempt attempt, longint unsigned from,
                                longint unsigned stop);
      foreach (env.cold.read_log[i])
      if (env.cold.read_log[i].attempt == attempt &&
          env.cold.read_log[i].block == attempt.start_block &&
          env.cold.read_log[i].ar_cycle >= from && env.cold.read_log[i].ar_cycle < stop)
        return 1;
      return 0;
    endfunction
  endclass

  // cold_read: COLD frames of every mode and window read back through the slave, sequentially
  // and in random order, with unaligned starts, beat sizes 0 to 2 and beats past the end, a
  // staged frame read again without a fetch, and reads that race the migration of other frames
  class kz_test_cold_read extends kz_cold_test;
    bit racing;
    bit reader_done;

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Short bursts around the raw length and at unaligned starts
    task edge_bursts(int unsigned stream, bit [13:0] seq);
      kz_bytes_t content = content_of(stream, seq);
      int unsigned length = content.size();
      kz_read_burst bursts[$];
      int unsigned fetches;
      for (int size = 0; size <= 2; size++) begin
        bursts.push_back(kz_read_burst::make(read_address(stream, seq, length - 1), 8'(0), 3'(size)));
        bursts.push_back(kz_read_burst::make(read_address(stream, seq, length - 3), 8'(3), 3'(size)));
        bursts.push_back(kz_read_burst::make(read_address(stream, seq, 1 + 2 * size), 8'(9),
                                             3'(size)));
        bursts.push_back(kz_read_burst::make(
                         read_address(stream, seq, $urandom_range(0, length - 1)),
                         8'($urandom_range(0, 40)), 3'(size)));
      end
      bursts.push_back(kz_read_burst::make(read_address(stream, seq, 4092), 8'(0)));
      bursts.push_back(kz_read_burst::make(read_address(stream, seq, 0), 8'(255)));
      bursts.shuffle();
      read_bursts(stream, seq, bursts, "", fetches);
    endtask

    // Reads of COLD frames picked at random while `racing` is set
    task reader(int unsigned streams[$], int unsigned frames);
      while (racing) begin
        int unsigned stream = streams[$urandom_range(streams.size() - 1)];
        bit [13:0] seq = 14'($urandom_range(frames - 1));
        int unsigned fetches;
        read_whole(stream, seq, $urandom_range(1) ? READ_RANDOM : READ_SEQUENTIAL, "", fetches);
        env.cycles($urandom_range(0, 300));
      end
      reader_done = 1;
    endtask

    virtual task body();
      kz_mode_stream sources[$];
      kz_mode_stream filler;
      int unsigned streams[$];
      int unsigned frames = 3;
      int unsigned fetches;
      kz_bytes_t content;
      struct {
        int unsigned stream;
        bit [13:0] seq;
      } order[$];

      sources.push_back(mode_stream(4, MODEL_RAW, 2));
      sources.push_back(mode_stream(9, MODEL_LZSS, 0));
      sources.push_back(mode_stream(14, MODEL_LZSS, 1));
      sources.push_back(mode_stream(19, MODEL_LZSS, 2));
      sources.push_back(mode_stream(24, MODEL_TS, 1));
      sources.push_back(mode_stream(29, MODEL_TS_LZSS, 0));
      sources.push_back(mode_stream(34, MODEL_TS_LZSS, 1));
      sources.push_back(mode_stream(39, MODEL_TS_LZSS, 2));
      streams = numbers(sources);
      configure(sources);
      set_ring(32'h4000_0000, 1024);
      set_watermarks(189, 190);
      env.set_frame_limit(1536);
      random_latency(2, 30);
      env.cold.read_latency = 4;
      env.cold.read_latency_max = 60;
      env.cold.ar_delay_max = 3;
      env.cold.ar_ready_percent = 70;
      env.cold.valid_percent = 85;

      fill_streams(sources, frames);
      tb_note($sformatf("%0d frames COLD, reading them in stream order", env.cold.tracker.migrated));

      // every frame once in stream order, through the tier scoreboard
      foreach (streams[i]) board.check_stream_frames(streams[i], 0);
      foreach (streams[i])
        tb_check(env.sb.next_seq[streams[i]] >= frames, $sformatf(
                 "stream %0d: %0d frames checked, expected %0d COLD", streams[i],
                 env.sb.next_seq[streams[i]], frames));

      // random order and random bursts
      for (int s = 0; s < streams.size(); s++)
        for (int f = 0; f < int'(frames); f++) order.push_back('{streams[s], 14'(f)});
      order.shuffle();
      tb_note("reading in random order");
      foreach (order[i]) read_whole(order[i].stream, order[i].seq, READ_RANDOM, "", fetches);

      // sizes 0 to 2 around the end and at unaligned starts
      tb_note("short bursts around the raw length");
      foreach (streams[i]) edge_bursts(streams[i], 14'($urandom_range(frames - 1)));

      // a staged frame is read again without a fetch
      wait_reads_idle();
      read_whole(streams[0], 1, READ_SEQUENTIAL, "", fetches);
      tb_check(fetches <= 1, $sformatf("%0d fetches for one read of a frame", fetches));
      read_whole(streams[0], 1, READ_RANDOM, "", fetches);
      tb_check_equal(fetches, 0, "fetches for a read of the frame just staged");
      read_whole(streams[3], 0, READ_SEQUENTIAL, "", fetches);
      read_whole(streams[3], 0, READ_SEQUENTIAL, "", fetches);
      tb_check_equal(fetches, 0, "fetches for a second read of an LZSS frame just staged");

      // bursts of three frames interleaved, more frames than staging buffers
      tb_note("three frames interleaved");
      wait_reads_idle();
      begin
        kz_read_burst bursts[3][$];
        int unsigned picks[3] = '{streams[1], streams[4], streams[6]};
        for (int k = 0; k < 3; k++) begin
          kz_bytes_t content = content_of(picks[k], 0);
          for (int offset = 0; offset + 64 <= content.size(); offset += 64)
            bursts[k].push_back(kz_read_burst::make(read_address(picks[k], 0, offset), 8'(15)));
        end
        for (int n = 0; n < 64; n++)
          for (int k = 0; k < 3; k++)
            if (n < bursts[k].size()) env.host.read(bursts[k][n]);
        for (int k = 0; k < 3; k++) begin
          foreach (bursts[k][n]) env.host.wait_burst(bursts[k][n]);
          check_bursts(picks[k], 0, bursts[k], "");
        end
      end

      // reads race the migration of other frames
      tb_note("reads racing migration");
      filler = mode_stream(50, MODEL_LZSS, 2);
      configure('{filler});
      set_watermarks(20, 40);
      racing = 1;
      fork
        reader(streams, frames);
      join_none
      for (int r = 0; r < 160; r++) begin
        send_records('{filler}, 1);
        while (env.source.queue.size() > 8) env.cycles(4);
      end
      env.settle();
      racing = 0;
      wait (reader_done);
      board.final_check();
    endtask
  endclass

  // cold_errors: read errors and corrupted data on a frame's blocks, and headers that disagree
  // with the entry, each answered SLVERR and counted once per burst, then the frame read back
  // good once the fault is gone
  class kz_test_cold_errors extends kz_cold_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Two sequential reads with the fault in place, then one without it
    task fault_case(int unsigned stream, bit [13:0] seq, kz_cold_rule rule,
                    int unsigned patch_offset, byte unsigned patch_value, string what);
      kz_cold_attempt attempt = cold_copy(stream, seq);
      bit [31:0] address;
      byte unsigned saved;
      string fault;
      int unsigned fetches;
      kz_read_burst bursts[$];
      kz_bytes_t content = content_of(stream, seq);
      bit patched = rule == null;
      bit [31:0] value;

      wait_reads_idle();
      board.clear_irq();
      if (patched) begin
        address = env.cold.block_address(attempt.start_block) + patch_offset;
        saved = env.cold.memory[address];
        env.cold.memory[address] = patch_value;
      end
      fault = predicted_fault(stream, seq);
      tb_check(fault != "", $sformatf("%s: the model predicts no fault", what));
      for (int round = 0; round < 2; round++) begin
        env.plan_reads(stream, seq, content.size(), READ_SEQUENTIAL, bursts);
        read_bursts(stream, seq, bursts, fault, fetches);
        tb_check_equal(fetches, bursts.size(), $sformatf("fetches of %s for %0d bursts", what,
                                                         bursts.size()));
      end
      board.check_counter(CNT_CRC_ERRORS, $sformatf("after %s", what));
      board.check_counter(CNT_READ_ERRORS, $sformatf("after %s", what));
      board.check_irq($sformatf("after %s", what));
      env.reg_read(ADDR_IRQ_STATUS, value);
      tb_check(value[IRQ_CRC_ERROR], $sformatf("IRQ CRC_ERROR not raised by %s", what));

      // the fault gone, the next read fetches again and is served
      if (patched) env.cold.memory[address] = saved;
      else rule.enabled = 0;
      wait_reads_idle();
      board.clear_irq();
      begin
        string left = predicted_fault(stream, seq);
        tb_check(left == "", $sformatf("model after %s predicts a fault on %s", what, left));
      end
      read_whole(stream, seq, READ_RANDOM, "", fetches);
      tb_check_equal(fetches, 1, $sformatf("fetches of the read after %s", what));
      board.check_counter(CNT_CRC_ERRORS, $sformatf("after the good read that followed %s", what));
      board.check_irq($sformatf("after the good read that followed %s", what));
      tb_note($sformatf("%s: answered SLVERR (%s), then read back good", what, fault));
    endtask

    // A fault that the fetch must not see: the frame reads good with the rule in place
    task harmless_case(int unsigned stream, bit [13:0] seq, kz_cold_rule rule, string what);
      int unsigned fetches;
      string fault;
      wait_reads_idle();
      fault = predicted_fault(stream, seq);
      tb_check(fault == "", $sformatf("model for %s predicts a fault on %s", what, fault));
      read_whole(stream, seq, READ_SEQUENTIAL, "", fetches);
      board.check_counter(CNT_CRC_ERRORS, $sformatf("after %s", what));
      rule.enabled = 0;
    endtask

    // The faults sit on frames at even positions of their streams. A read of frame k prefetches
    // frame k + 1, so no frame under test is ever staged ahead of its case.
    virtual task body();
      int unsigned stream = 12, lzss = 13, other = 14;
      bit [13:0] seqs[$], lzss_seqs[$], other_seqs[$];
      bit [13:0] seq;
      kz_cold_attempt attempt;
      kz_cold_rule rule;
      int unsigned last;

      enable_streams('{stream, other});
      env.set_mode(lzss, 1, MODEL_LZSS, 1);
      set_ring(32'h0A00_0000, 256);
      set_watermarks(189, 190);
      env.set_frame_limit(4096);
      random_latency(2, 20);
      env.cold.read_latency = 6;
      env.cold.read_latency_max = 40;
      env.cold.valid_percent = 90;

      cold_frames(stream, '{1, 1, 4, 1, 5, 1, 3, 1, 1, 1, 2, 1, 3, 1}, seqs);
      cold_frames(other, '{2, 1, 1, 1, 2, 1, 2, 1, 2, 1}, other_seqs);
      cold_frame(other, '{150}, seq);
      other_seqs.push_back(seq);
      begin
        bit [13:0] more[$];
        cold_frames(other, '{1, 2, 1}, more);
        foreach (more[i]) other_seqs.push_back(more[i]);
      end
      cold_frames(lzss, '{2, 1, 3}, lzss_seqs);

      // read errors: SLVERR on every beat of the first block, DECERR on one beat of the last
      // block, SLVERR on the final beat of a middle block
      attempt = cold_copy(stream, seqs[0]);
      fault_case(stream, seqs[0], env.cold.fail_block_reads(attempt.start_block, RESP_SLVERR),
                 0, 0, "SLVERR on every beat of block 0");
      attempt = cold_copy(stream, seqs[2]);
      last = attempt.start_block + attempt.pages - 1;
      fault_case(stream, seqs[2], env.cold.fail_block_reads(last, RESP_DECERR, 17), 0, 0,
                 "DECERR on beat 17 of the last block");
      attempt = cold_copy(stream, seqs[4]);
      fault_case(stream, seqs[4], env.cold.fail_block_reads(attempt.start_block + 2, RESP_SLVERR,
                                                            31), 0, 0,
                 "SLVERR on the last beat of block 2");

      // corrupted data: a payload bit, the magic, the CRC field, the frame's last byte
      attempt = cold_copy(stream, seqs[6]);
      fault_case(stream, seqs[6], env.cold.corrupt_block_reads(attempt.start_block + 1, 9,
                                                               64'h0000_0100_0000_0000), 0, 0,
                 "a payload bit flipped in block 1");
      attempt = cold_copy(stream, seqs[8]);
      fault_case(stream, seqs[8], env.cold.corrupt_block_reads(attempt.start_block, 0, 64'h1), 0,
                 0, "the magic corrupted");
      attempt = cold_copy(stream, seqs[10]);
      fault_case(stream, seqs[10], env.cold.corrupt_block_reads(attempt.start_block, 2,
                                                                64'h8000_0000_0000_0000), 0, 0,
                 "the CRC field corrupted");
      attempt = cold_copy(stream, seqs[12]);
      last = attempt.frame_bytes - 1;
      fault_case(stream, seqs[12], env.cold.corrupt_block_reads(attempt.start_block + last / 256,
                                                                (last % 256) / 8,
                                                                64'hFF << (8 * (last % 8))), 0, 0,
                 "the frame's last byte corrupted");
      attempt = cold_copy(lzss, lzss_seqs[2]);
      fault_case(lzss, lzss_seqs[2], env.cold.corrupt_block_reads(attempt.start_block + 1,
                                                                  $urandom_range(0, 31),
                                                                  64'h1 << $urandom_range(63)),
                 0, 0, "an LZSS payload bit flipped");

      // headers that disagree with the entry, written into the ring behind the block's back
      fault_case(other, other_seqs[0], null, 4, 8'(other_seqs[0] + 1),
                 "a header of another sequence");
      fault_case(other, other_seqs[2], null, 6, 8'(content_of(other, other_seqs[2]).size() + 4),
                 "a header of another raw length");
      fault_case(other, other_seqs[4], null, 2, 8'(other + 1), "a header of another stream");
      fault_case(other, other_seqs[6], null, 17, 8'h02, "a payload length of another page count");
      fault_case(other, other_seqs[8], null, 0, 8'h4A, "a header with a wrong magic");

      // bytes past the frame in its last block and blocks past the frame are not checked
      attempt = cold_copy(other, other_seqs[10]);
      harmless_case(other, other_seqs[10], env.cold.corrupt_block_reads(attempt.start_block, 31,
                                                                        64'hFFFF_0000_0000_0000),
                    "bytes flipped past the frame in its block");
      attempt = cold_copy(other, other_seqs[12]);
      harmless_case(other, other_seqs[12], env.cold.fail_block_reads(
                    attempt.start_block + attempt.pages, RESP_SLVERR),
                    "an error on the block after the frame");

      // a fault on one burst alone: the read whose fetch meets it fails, the next one passes
      attempt = cold_copy(lzss, lzss_seqs[0]);
      wait_reads_idle();
      board.clear_irq();
      rule = env.cold.fail_read(env.cold.block_address(attempt.start_block + 1),
                                env.cold.block_address(attempt.start_block + 1), RESP_SLVERR, 1);
      begin
        int unsigned fetches;
        kz_read_burst bursts[$];
        bursts.push_back(kz_read_burst::make(read_address(lzss, lzss_seqs[0], 0), 8'(15)));
        read_bursts(lzss, lzss_seqs[0], bursts, "a single read error", fetches);
        tb_check_equal(rule.hits, 1, "hits of the single read error");
        read_whole(lzss, lzss_seqs[0], READ_SEQUENTIAL, "", fetches);
        tb_check_equal(fetches, 1, "fetches after the single read error");
      end
      board.check_counter(CNT_CRC_ERRORS, "after a single read error");
      board.check_irq("after a single read error");

      // random faults: one burst at a time, each judged by the latest fetch of its frame before
      // its first beat
      random_faults('{stream, other, lzss});
      board.final_check();
    endtask

    task random_faults(int unsigned streams[$]);
      int unsigned failed = 0, served = 0, in_header = 0;
      int unsigned first_read = env.cold.read_log.size();
      wait_reads_idle();
      env.cold.read_slverr_per_mille = 30;
      env.cold.read_decerr_per_mille = 20;
      env.cold.corrupt_per_mille = 60;
      env.cold.valid_percent = 80;
      for (int n = 0; n < 150; n++) begin
        int unsigned stream = streams[$urandom_range(streams.size() - 1)];
        bit [31:0] status;
        bit [13:0] seq;
        kz_cold_attempt attempt;
        kz_bytes_t content;
        kz_read_burst burst;
        int unsigned offset, beats;
        int fault;
        env.stream_status(stream, status);
        seq = 14'($urandom_range(status[21:8] - 1));
        attempt = cold_copy(stream, seq);
        content = content_of(stream, seq);
        offset = 4 * $urandom_range(0, content.size() / 4 - 1);
        beats = $urandom_range(1, (content.size() - offset) / 4);
        if (beats > 256) beats = 256;
        burst = kz_read_burst::make(read_address(stream, seq, offset), 8'(beats - 1));
        env.host.read(burst);
        env.host.wait_burst(burst);
        fault = env.cold.last_fetch_fault(attempt, 0, burst.first_data_cycle);
        if (fault < 0) begin
          tb_fail($sformatf("%s answered with no fetch of its frame", burst.to_string()));
          continue;
        end
        check_bursts(stream, seq, '{burst}, fault == 1 ? "a random read fault" : "");
        if (fault) failed++;
        else served++;
        if ($urandom_range(3) == 0) env.cycles($urandom_range(1, 2000));
      end
      env.cold.read_slverr_per_mille = 0;
      env.cold.read_decerr_per_mille = 0;
      env.cold.corrupt_per_mille = 0;
      wait_reads_idle();
      board.check_counter(CNT_CRC_ERRORS, "after random read faults");
      board.check_counter(CNT_READ_ERRORS, "after random read faults");
      for (int i = first_read; i < env.cold.read_log.size(); i++) begin
        kz_cold_read read = env.cold.read_log[i];
        if (read.corrupt && read.attempt != null && read.block == read.attempt.start_block &&
            read.corrupt_beat < MODEL_HEADER_BYTES / 8)
          in_header++;
      end
      tb_note($sformatf("random read faults: %0d bursts failed their fetch, %0d served, %0d faulty read bursts, %0d flips in a header",
                        failed, served, env.cold.read_faults, in_header));
    endtask
  endclass

  // cold_stale_tag: staging tags against retirement, eviction and failed fetches
  class kz_test_cold_stale_tag extends kz_cold_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned stream = 8, side = 9, victim = 10, filler = 11, bad = 12, racer = 13;
      bit [13:0] seqs[$], side_seqs[$], victim_seqs[$], bad_seqs[$];
      bit [13:0] seq;
      bit [63:0] entry;
      kz_cold_attempt old_copy, new_copy, attempt;
      kz_cold_rule rule;
      int unsigned fetches;
      string fault;

      enable_streams('{stream, side, victim, filler, bad, racer});
      set_ring(32'h0B00_0000, 20);
      set_watermarks(189, 190);
      env.set_frame_limit(4096);
      random_latency(2, 20);
      env.cold.read_latency = 20;
      env.cold.read_latency_max = 40;
      board.clear_irq();

      // frames 0 to 15 of one stream in blocks 0 to 15, four frames of another fill the ring
      cold_frames(stream, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1}, seqs);
      cold_frames(side, '{1, 1, 1, 1}, side_seqs);
      tb_check_equal(env.cold.tracker.evictions, 0, "evictions with the ring just full");

      // frame 0 staged, then retired by the commit of frame 16 into its entry
      old_copy = cold_copy(stream, 0);
      read_whole(stream, 0, READ_SEQUENTIAL, "", fetches);
      read_whole(stream, 0, READ_RANDOM, "", fetches);
      tb_check_equal(fetches, 0, "fetches for frame 0 read again while staged");
      commit_frame(stream, lengths_for_pages(1), seq);
      tb_check_equal(seq, 16, "sequence of the frame that retires frame 0");
      env.cold.tracker.retire(6'(stream), 0);
      read_missing(stream, 0, "after frame 16 retired it");
      expect_entry(stream, 16, MODEL_HOT, "after its commit");
      begin
        longint unsigned start = tb_cycle;
        read_whole(stream, 16, READ_SEQUENTIAL, "", fetches);
        tb_check_equal(env.cold.reads_since(start), 0, "master reads for a HOT frame");
      end

      // frame 16 goes COLD in the block that frame 0 left, with the same frame index
      migrate_everything();
      wait_state(stream, 16, MODEL_COLD, 30000, entry);
      new_copy = cold_copy(stream, 16);
      tb_check_equal(new_copy.start_block, old_copy.start_block,
                     "block of frame 16, which frame 0 left");
      tb_check_equal(env.cold.tracker.evictions, 0, "evictions when frame 16 took frame 0's block");
      read_whole(stream, 16, READ_SEQUENTIAL, "", fetches);
      tb_check_equal(fetches, 1, "fetches for frame 16 in frame 0's block");
      read_missing(stream, 0, "once frame 16 is COLD in its block");
      read_whole(stream, 16, READ_RANDOM, "", fetches);

      // a staged frame evicted by the ring reads SLVERR from an EMPTY entry
      cold_frames(victim, '{1}, victim_seqs);
      attempt = cold_copy(victim, victim_seqs[0]);
      read_whole(victim, victim_seqs[0], READ_SEQUENTIAL, "", fetches);
      read_whole(victim, victim_seqs[0], READ_SEQUENTIAL, "", fetches);
      tb_check_equal(fetches, 0, "fetches for the frame to be evicted, read again while staged");
      for (int step = 0; step < 40 && !attempt.evicted; step++) begin
        bit [13:0] filler_seqs[$];
        cold_frames(filler, '{$urandom_range(1, 6)}, filler_seqs);
        board.check_counter(CNT_EVICTIONS, "while the ring runs over the staged frame");
      end
      tb_check(attempt.evicted, "the ring never ran over the staged frame");
      env.dir_entry(victim, victim_seqs[0], entry);
      tb_check(entry[2:0] == MODEL_EMPTY, $sformatf("evicted frame entry 0x%016h, expected EMPTY",
                                                    entry));
      read_missing(victim, victim_seqs[0], "after its eviction");
      board.check_irq("after the eviction of a staged frame");

      // a read after a failed fetch fetches again, and is served once the fault is gone
      cold_frames(bad, '{3}, bad_seqs);
      attempt = cold_copy(bad, bad_seqs[0]);
      rule = env.cold.corrupt_block_reads(attempt.start_block + 1, 4, 64'h10);
      fault = predicted_fault(bad, bad_seqs[0]);
      tb_check(fault != "", "the model predicts no fault for a corrupted block");
      for (int round = 0; round < 3; round++) begin
        kz_read_burst bursts[$];
        bursts.push_back(kz_read_burst::make(read_address(bad, bad_seqs[0], 0), 8'(63)));
        read_bursts(bad, bad_seqs[0], bursts, fault, fetches);
        tb_check_equal(fetches, 1, $sformatf("fetches for read %0d of a corrupted frame", round));
      end
      board.check_counter(CNT_CRC_ERRORS, "after three reads of a corrupted frame");
      rule.enabled = 0;
      read_whole(bad, bad_seqs[0], READ_SEQUENTIAL, "", fetches);
      tb_check_equal(fetches, 1, "fetches once the corruption is gone");
      read_whole(bad, bad_seqs[0], READ_RANDOM, "", fetches);
      tb_check_equal(fetches, 0, "fetches for the frame staged after a failed fetch");
      board.check_counter(CNT_CRC_ERRORS, "after the good reads");

      // a prefetch whose frame the ring evicts and overwrites while it runs counts nothing
      prefetch_meets_eviction(racer, filler);
      board.final_check();
    endtask

    // Would a frame of `pages` placed next evict `attempt`
    function bit next_evicts(int unsigned pages, kz_cold_attempt attempt);
      kz_cold_tracker tracker = env.cold.tracker;
      int unsigned start = tracker.pointer + pages > tracker.ring_blocks ? 0 : tracker.pointer;
      if (attempt.evicted || attempt.retired) return 0;
      foreach (tracker.alloc_list[i])
      if (tracker.alloc_list[i] == attempt)
        return tracker.passed_over(tracker.pointer, start, pages, attempt);
      return 0;
    endfunction

    task prefetch_meets_eviction(int unsigned racer, int unsigned filler);
      bit [13:0] racer_seqs[$];
      bit [13:0] seq;
      kz_cold_attempt first, second;
      int unsigned pages = 0;
      int unsigned fetches;
      longint unsigned start;
      int unsigned crc_before;
      bit [63:0] entry_seen;

      // the racer's two frames, then the ring runs up to them
      cold_frames(racer, '{1, 4}, racer_seqs);
      first = cold_copy(racer, racer_seqs[0]);
      second = cold_copy(racer, racer_seqs[1]);
      for (int step = 0; step < 40 && pages == 0; step++) begin
        bit [13:0] filler_seqs[$];
        for (int p = 1; p <= 6 && pages == 0; p++) if (next_evicts(p, second)) pages = p;
        if (pages == 0) cold_frames(filler, '{1}, filler_seqs);
      end
      if (pages == 0 || first.evicted) begin
        tb_fail("the ring never came round to the frames of the prefetch race");
        return;
      end

      // a frame that evicts both is committed and held back while the first is read
      commit_frame(filler, lengths_for_pages(pages), seq);
      if (seq >= SLOTS) env.cold.tracker.retire(6'(filler), seq - SLOTS);
      wait_reads_idle();
      board.clear_irq();
      crc_before = env.sb.crc_error_bursts;
      env.cold.read_latency = 300;
      env.cold.read_latency_max = 400;
      start = tb_cycle;
      read_whole(racer, racer_seqs[0], READ_SEQUENTIAL, "", fetches);
      migrate_everything();
      wait_state(filler, seq, MODEL_COLD, 30000, entry_seen);
      wait_reads_idle();
      tb_check(second.evicted, "the frame being prefetched was not evicted");
      tb_check(fetched_before(second, start, tb_cycle), "no prefetch of the frame to be evicted");
      tb_note($sformatf("prefetch of %s: first AR on or after cycle %0d, migration of the evicting frame from cycle %0d",
                        second.name(), start, env.cold.tracker.find(6'(filler), seq, ATTEMPT_DONE) == null ?
                        0 : env.cold.tracker.find(6'(filler), seq, ATTEMPT_DONE).first_cycle));
      board.check_counter(CNT_CRC_ERRORS, "after a prefetch that met an eviction");
      board.check_counter(CNT_EVICTIONS, "after a prefetch that met an eviction");
      tb_check_equal(env.sb.crc_error_bursts, crc_before, "failed fetches expected in the race");
      read_missing(racer, racer_seqs[1], "evicted while it was prefetched");
      read_missing(racer, racer_seqs[0], "evicted after it was read");
      env.cold.read_latency = 20;
      env.cold.read_latency_max = 40;
    endtask
  endclass

  // cold_prefetch: sequential reads of the COLD frames of RAW and LZSS streams. The stream's
  // next frame must be fetched ahead of its first burst, a prefetch that fails a check counts
  // nothing, and no answer differs from a read without prefetch.
  class kz_test_cold_prefetch extends kz_cold_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      kz_mode_stream sources[$];
      int unsigned streams[$];
      int unsigned frames = 5;
      int unsigned ahead = 0, checked_frames = 0, fetches;
      kz_cold_attempt attempt;
      kz_cold_rule rule;
      string fault;
      bit [31:0] value;

      kz_mode_stream random_lzss = new(22, MODEL_LZSS, 2, 1, rng.next());
      kz_mode_stream text_lzss = new(23, MODEL_LZSS, 0, 0, rng.next());
      sources.push_back(mode_stream(21, MODEL_RAW, 2));
      sources.push_back(random_lzss);
      sources.push_back(text_lzss);
      streams = numbers(sources);
      configure(sources);
      set_ring(32'h0C00_0000, 2048);
      set_watermarks(189, 190);
      env.set_frame_limit(2048);
      random_latency(2, 20);
      env.cold.read_latency = 40;
      env.cold.read_latency_max = 80;
      fill_streams(sources, frames + 1);

      // frame by frame, with a pause after each, so that a prefetch has time to start
      foreach (streams[i]) begin
        for (int f = 0; f < int'(frames); f++) begin
          longint unsigned start = tb_cycle;
          kz_read_burst bursts[$];
          kz_bytes_t content = content_of(streams[i], f);
          env.plan_reads(streams[i], f, content.size(), READ_SEQUENTIAL, bursts);
          read_bursts(streams[i], f, bursts, "", fetches);
          if (f > 0 && fetches == 0) env.cold.prefetch_used();
          env.cycles(1500);
          if (f + 1 < int'(frames)) begin
            attempt = cold_copy(streams[i], f + 1);
            if (fetched_before(attempt, start, tb_cycle)) ahead++;
            else
              tb_fail($sformatf(
                      "stream %0d frame %0d: not fetched ahead after frame %0d was read",
                      streams[i], f + 1, f));
            checked_frames++;
          end
        end
      end
      tb_note($sformatf("%0d of %0d next frames fetched ahead", ahead, checked_frames));

      // a prefetch that fails a check counts nothing; the read that needs the frame then fails
      wait_reads_idle();
      board.clear_irq();
      attempt = cold_copy(streams[1], frames);
      rule = env.cold.corrupt_block_reads(attempt.start_block, 3, 64'h4);
      fault = predicted_fault(streams[1], frames);
      tb_check(fault != "", "the model predicts no fault for the frame to prefetch");
      read_whole(streams[1], frames - 1, READ_SEQUENTIAL, "", fetches);
      env.cycles(2000);
      wait_reads_idle();
      tb_check(fetched_before(attempt, 0, tb_cycle), "corrupted next frame never fetched ahead");
      board.check_counter(CNT_CRC_ERRORS, "after a failed prefetch");
      env.reg_read(ADDR_IRQ_STATUS, value);
      tb_check(!value[IRQ_CRC_ERROR], "IRQ CRC_ERROR raised by a prefetch");
      read_whole(streams[1], frames, READ_SEQUENTIAL, fault, fetches);
      board.check_counter(CNT_CRC_ERRORS, "after the read of a frame whose prefetch failed");
      board.check_irq("after the read of a frame whose prefetch failed");
      rule.enabled = 0;
      read_whole(streams[1], frames, READ_RANDOM, "", fetches);

      // reads that meet their prefetch: the bursts of two frames issued back to back
      foreach (streams[i]) begin
        kz_read_burst bursts[$];
        kz_read_burst next[$];
        kz_bytes_t content = content_of(streams[i], 2);
        wait_reads_idle();
        env.plan_reads(streams[i], 2, content.size(), READ_SEQUENTIAL, bursts);
        content = content_of(streams[i], 3);
        env.plan_reads(streams[i], 3, content.size(), READ_SEQUENTIAL, next);
        foreach (bursts[b]) env.host.read(bursts[b]);
        foreach (next[b]) env.host.read(next[b]);
        foreach (next[b]) env.host.wait_burst(next[b]);
        check_bursts(streams[i], 2, bursts, "");
        check_bursts(streams[i], 3, next, "");
      end
      board.final_check();
    endtask
  endclass

  // rate_cold: sequential 1 KiB bursts over COLD frames of RAW and LZSS streams, with the cold
  // memory's latency of a busy interconnect. Random bytes code LZSS frames to more than their
  // raw size, the case that one staging buffer could not keep up with.
  class kz_test_rate_cold extends kz_cold_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      kz_model_mode_e modes[2] = '{MODEL_RAW, MODEL_LZSS};
      int unsigned frames = 6;
      set_ring(32'h0D00_0000, 4096);
      set_watermarks(189, 190);
      env.set_frame_limit(4096);
      random_latency(2, 20);
      env.cold.read_latency = 30;
      env.cold.read_latency_max = 50;
      env.cold.ar_ready_percent = 90;
      env.cold.valid_percent = 95;

      foreach (modes[m]) begin
        int unsigned stream = 40 + m;
        kz_mode_stream source = new(stream, modes[m], 2, 1, rng.next());
        int unsigned bytes = 0;
        int unsigned coded = 0;
        env.set_mode(stream, 1, modes[m], 2);
        // whole 4 KiB frames: the record that would pass 4096 bytes is cut to fit
        while (bytes < frames * 4096) begin
          kz_record record = source.next();
          int unsigned left = 4096 - bytes % 4096;
          int unsigned target = record.length();
          // a record never leaves fewer than 4 bytes of the frame, which no record could fill
          if (target >= left) target = left;
          else if (left - target < 4) target = left <= MODEL_MAX_RECORD ? left : left - 4;
          if (target != record.length()) begin
            record = kz_record::make(stream, record.data);
            while (record.data.size() > target) void'(record.data.pop_back());
            while (record.data.size() < target) record.data.push_back(8'h20);
          end
          bytes += record.length();
          env.source.send(kz_axis_item::from_record(record));
          while (env.source.queue.size() > 16) env.cycles(8);
        end
        env.close_all();
        migrate_everything();
        for (int f = 0; f < int'(frames); f++) begin
          kz_frame_seen written = env.frames.find(stream, f);
          expect_entry(stream, f, MODEL_COLD, "before reads");
          if (written != null && written.model != null) coded += written.model.payload.size();
        end
        tb_note($sformatf("%s frames coded to %0.1f%% of their raw bytes", modes[m].name(),
                          100.0 * real'(coded) / real'(frames * 4096)));
        wait_reads_idle();

        begin
          kz_read_burst bursts[$];
          longint unsigned start, stop;
          int unsigned total = 0;
          real rate;
          env.host.rready_percent = 100;
          env.host.max_outstanding = 4;
          env.host.ar_gap_max = 0;
          for (int f = 0; f < int'(frames); f++)
            for (int offset = 0; offset < 4096; offset += 1024)
              bursts.push_back(kz_read_burst::make(read_address(stream, f, offset), 255));
          env.issue_and_wait(bursts);
          start = bursts[0].accept_cycle;
          stop = bursts[bursts.size()-1].done_cycle;
          foreach (bursts[i]) total += 4 * bursts[i].beats();
          rate = real'(total) / real'(stop - start);
          $display(
              "RATE decode cold %s: %0d bytes in %0d cycles, %0.3f bytes per cycle (target %0.2f), %s",
              modes[m].name(), total, stop - start, rate, RATE_TARGET, "measured by make test");
          tb_check(rate >= RATE_TARGET, $sformatf("cold decode rate %s %0.3f below %0.2f",
                                                  modes[m].name(), rate, RATE_TARGET));

          // the same bursts byte for byte
          for (int f = 0; f < int'(frames); f++) begin
            kz_bytes_t content = content_of(stream, f);
            bit have[$];
            for (int b = 0; b < 4; b++)
              env.check_burst(bursts[4*f+b], 1, content.size(), content, have, 1);
          end
        end
      end
      board.final_check();
    endtask
  endclass

  // q_cold_fetch: Q-Channel requests while a cold fetch is open. The accept waits until the
  // fetch and its read bursts have ended, a time-out denies, and every read completes correctly.
  class kz_test_q_cold_fetch extends kz_cold_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Last R beat taken on the master port so far
    function longint unsigned last_master_beat();
      longint unsigned last = 0;
      foreach (env.cold.read_log[i])
      if (env.cold.read_log[i].last_cycle > last) last = env.cold.read_log[i].last_cycle;
      return last;
    endfunction

    // Waits for the answer and checks that an accept found the master read channel idle
    task answer_after_fetch(input string when, output kz_q_answer_e answer,
                            output longint unsigned answer_cycle);
      longint unsigned start = tb_cycle;
      while (watch.answer == Q_NONE && tb_cycle - start < 20000) env.cycles(1);
      answer = watch.answer;
      answer_cycle = tb_cycle;
      if (answer == Q_NONE) begin
        tb_fail($sformatf("Q-Channel %s: no answer", when));
        return;
      end
      if (answer == Q_ACCEPTED) begin
        tb_check(env.cold.r_pending.size() == 0, $sformatf(
                 "Q-Channel %s: accepted with %0d master read bursts outstanding", when,
                 env.cold.r_pending.size()));
        tb_check(env.cold.vif.arvalid !== 1'b1, $sformatf(
                 "Q-Channel %s: accepted with ARVALID high", when));
      end
      tb_note($sformatf("Q-Channel %s: %s on cycle %0d, last master read beat on cycle %0d", when,
                        answer.name(), answer_cycle, last_master_beat()));
    endtask

    // Until the master port has taken a read burst since `reads_at` and the host bursts are in
    task wait_fetch_started(int unsigned reads_at, kz_read_burst last, string when);
      longint unsigned start = tb_cycle;
      while ((env.cold.reads == reads_at || last.accept_cycle == 0) && tb_cycle - start < 5000)
        env.cycles(1);
      if (env.cold.reads == reads_at) tb_fail($sformatf("no master read %s", when));
    endtask

    // No master read while the block is stopped
    task stay_stopped(int unsigned cycles, string when);
      int unsigned reads = env.cold.reads;
      env.cycles(cycles);
      tb_check_equal(env.cold.reads, reads, $sformatf("master reads while stopped %s", when));
    endtask

    virtual task body();
      int unsigned stream = 16, other = 17, third = 18;
      bit [13:0] seqs[$], other_seqs[$], third_seqs[$];
      kz_read_burst burst;
      kz_read_burst bursts[$];
      kz_q_answer_e answer;
      longint unsigned answer_cycle, reads_at;
      int unsigned fetches;
      kz_bytes_t content;
      bit have[$];

      watch.start();
      enable_streams('{stream, other, third});
      set_policy(2);
      set_q_timeout(0);
      set_ring(32'h0E00_0000, 256);
      set_watermarks(189, 190);
      env.set_frame_limit(4096);
      random_latency(2, 20);
      cold_frames(stream, '{16, 16}, seqs);
      cold_frames(other, '{12, 12}, other_seqs);
      cold_frames(third, '{10}, third_seqs);
      wait_reads_idle();
      env.cold.read_latency = 300;
      env.cold.read_latency_max = 400;

      // a demand fetch with its read burst open
      content = content_of(stream, seqs[0]);
      burst = kz_read_burst::make(read_address(stream, seqs[0], 100), 8'(63));
      reads_at = env.cold.reads;
      env.host.read(burst);
      wait_fetch_started(reads_at, burst, "for a burst of a COLD frame");
      q_lower();
      answer_after_fetch("with a demand fetch open", answer, answer_cycle);
      tb_check(answer == Q_ACCEPTED, "request with a demand fetch open not accepted");
      tb_check(burst.done && burst.done_cycle <= answer_cycle,
               "accepted before the read burst of the fetch completed");
      if (answer == Q_ACCEPTED) stay_stopped(500, "after a demand fetch");
      q_raise("after a demand fetch");
      env.host.wait_burst(burst);
      have.delete();
      env.check_burst(burst, 1, content.size(), content, have, 1);

      // a prefetch still running after its read burst has ended
      wait_reads_idle();
      content = content_of(other, other_seqs[0]);
      burst = kz_read_burst::make(read_address(other, other_seqs[0], 0), 8'(3));
      reads_at = tb_cycle;
      env.host.read(burst);
      env.host.wait_burst(burst);
      have.delete();
      env.check_burst(burst, 1, content.size(), content, have, 1);
      q_lower();
      answer_after_fetch("with a prefetch running", answer, answer_cycle);
      tb_check(answer == Q_ACCEPTED, "request with a prefetch running not accepted");
      tb_check(answer_cycle > last_master_beat(), "accepted before the prefetch's last beat");
      tb_check(fetched_before(cold_copy(other, other_seqs[1]), reads_at, answer_cycle),
               "the stream's next frame was not fetched ahead before the accept");
      if (answer == Q_ACCEPTED) stay_stopped(500, "after a prefetch");
      q_raise("after a prefetch");
      read_whole(other, other_seqs[1], READ_SEQUENTIAL, "", fetches);
      tb_check_equal(fetches, 0, "fetches for a frame prefetched before the stop");
      if (fetches == 0) env.cold.prefetch_used();

      // the time-out denies a request while a long fetch runs, and the read completes
      wait_reads_idle();
      set_q_timeout(200);
      env.cold.read_latency = 1200;
      env.cold.read_latency_max = 1200;
      content = content_of(third, third_seqs[0]);
      env.plan_reads(third, third_seqs[0], content.size(), READ_SEQUENTIAL, bursts);
      foreach (bursts[i]) env.host.read(bursts[i]);
      reads_at = env.cold.reads;
      wait_fetch_started(reads_at, bursts[bursts.size()-1], "for the bursts of a COLD frame");
      q_lower();
      answer_after_fetch("with a fetch longer than Q_TIMEOUT", answer, answer_cycle);
      tb_check(answer == Q_DENIED, "request with a fetch longer than Q_TIMEOUT not denied");
      q_raise("after the time-out");
      foreach (bursts[i]) env.host.wait_burst(bursts[i]);
      begin
        bit fresh[$];
        foreach (bursts[i]) env.check_burst(bursts[i], 1, content.size(), content, fresh, 1);
      end
      set_q_timeout(Q_TIMEOUT_RESET);
      env.cold.read_latency = 10;
      env.cold.read_latency_max = 20;
      report_outcomes();
      board.final_check();
    endtask
  endclass

  // COLD TEST SELECTION
  function automatic kz_test create_cold_test(string name, kz_env env);
    kz_test_cold_read cold_read;
    kz_test_cold_errors cold_errors;
    kz_test_cold_stale_tag cold_stale_tag;
    kz_test_cold_prefetch cold_prefetch;
    kz_test_rate_cold rate_cold;
    kz_test_q_cold_fetch q_cold_fetch;
    case (name)
      "cold_read": begin
        cold_read = new(name, env);
        return cold_read;
      end
      "cold_errors": begin
        cold_errors = new(name, env);
        return cold_errors;
      end
      "cold_stale_tag": begin
        cold_stale_tag = new(name, env);
        return cold_stale_tag;
      end
      "cold_prefetch": begin
        cold_prefetch = new(name, env);
        return cold_prefetch;
      end
      "rate_cold": begin
        rate_cold = new(name, env);
        return rate_cold;
      end
      "q_cold_fetch": begin
        q_cold_fetch = new(name, env);
        return q_cold_fetch;
      end
      default: return null;
    endcase
  endfunction
