  // TIERING
  localparam bit [2:0] TIER_CMD_MIGRATE_ALL = 3'd3;
  localparam bit [2:0] TIER_CMD_REQUEUE = 3'd4;

  function automatic bit [31:0] requeue_command(int unsigned stream, bit [13:0] seq);
    return {6'b0, stream[5:0], seq[3:0], 13'b0, TIER_CMD_REQUEUE};
  endfunction

  function automatic bit entry_holds(bit [63:0] entry, bit [13:0] seq);
    return entry[2:0] != MODEL_EMPTY && entry[16:3] == seq;
  endfunction

  // TIER SCOREBOARD
  // Follows every logical frame to its owner: the hot tier or the cold ring through host reads
  // and the memory image, or nothing once the ring evicted it or a commit retired it. The record
  // log and the counts are those of the environment's scoreboard.
  class kz_tier_board;
    kz_env env;
    kz_cold_memory cold;
    kz_cold_tracker tracker;
    kz_frame frames[string];  // model frame of every frame checked
    kz_ts_state ts_state[STREAMS];
    bit blocked_stream[STREAMS];  // records may be dropped as blocked
    int unsigned hot_pages;  // pages of entries still hot at the end
    int unsigned hot_reads;
    int unsigned cold_reads;  // frames read whole while COLD
    int unsigned cold_images;
    int unsigned dropped_blocked;

    // counts at the last IRQ_STATUS clear
    int unsigned irq_base[COUNTERS];
    int unsigned irq_base_read_errors;
    int unsigned irq_base_crc_errors;
    int unsigned irq_base_faults;
    int unsigned irq_base_evictions;

    function new(kz_env env);
      this.env = env;
      cold = env.cold;
      tracker = env.cold.tracker;
      clear();
    endfunction

    function void clear();
      frames.delete();
      foreach (ts_state[s]) begin
        ts_state[s] = new();
        blocked_stream[s] = 0;
      end
      hot_pages = 0;
      hot_reads = 0;
      cold_reads = 0;
      cold_images = 0;
      dropped_blocked = 0;
      foreach (irq_base[i]) irq_base[i] = 0;
      irq_base_read_errors = 0;
      irq_base_crc_errors = 0;
      irq_base_faults = 0;
      irq_base_evictions = 0;
    endfunction

    static function string key(int unsigned stream, bit [13:0] seq);
      return $sformatf("%0d/%0d", stream, seq);
    endfunction

    // Builds the model frame of the next frame of the stream from the record log and the bytes
    // seen, and moves the log on
    function kz_frame build_frame(int unsigned stream, bit [13:0] seq, byte unsigned bytes[$]);
      kz_scoreboard sb = env.sb;
      bit [31:0] mode_value = env.mode_shadow[stream];
      kz_model_mode_e mode = kz_model_mode_e'(mode_value[2:1]);
      kz_frame_seen written = env.frames.find(stream, seq);
      kz_frame frame;
      int unsigned position = 0;
      int unsigned index = sb.next_record[stream];
      string where = $sformatf("stream %0d frame %0d", stream, seq);

      // The frame monitor knows the MODE in force at the open, which a later write may have
      // changed
      if (written != null && written.model != null) begin
        mode = written.model.mode;
        mode_value[4:3] = written.model.window;
      end
      frame = new(stream, mode, mode_value[4:3], seq);

      while (position < bytes.size()) begin
        kz_record record;
        if (index >= sb.expected[stream].size()) begin
          tb_fail($sformatf(
                  "%s: bytes from offset %0d are not in the stream's accepted log", where, position
                  ));
          break;
        end
        record = sb.expected[stream][index];
        if (!sb.record_at(bytes, position, record)) begin
          if (sb.lenient[stream] || blocked_stream[stream]) begin
            sb.skipped[stream]++;
            index++;
            continue;
          end
          tb_fail($sformatf(
                  "%s: offset %0d does not hold record %0d of the log (%0d bytes)",
                  where,
                  position,
                  index,
                  record.length()
                  ));
          break;
        end
        frame.add_record(record);
        position += record.length();
        index++;
      end

      sb.records_in_frames += frame.records.size();
      sb.frame_lengths[stream].push_back(bytes.size());
      sb.frames_checked++;
      sb.next_record[stream] = index;
      sb.next_seq[stream]++;
      if (position != bytes.size() || frame.records.size() == 0) return null;
      void'(frame.encode(kz_frame::is_ts(mode) ? ts_state[stream] : null));
      frames[key(stream, seq)] = frame;
      return frame;
    endfunction

    // Entry against the model: state as seen, location of a COLD frame from the ring
    function void check_entry(kz_frame frame, bit [63:0] entry, kz_cold_attempt attempt);
      kz_tier_entry_model seen = new();
      kz_tier_entry_model model;
      string where = $sformatf("stream %0d frame %0d", frame.stream, frame.seq);
      if (!seen.unpack(entry))
        tb_fail($sformatf("%s: entry 0x%016h has reserved bits set", where, entry));
      model = kz_tier_entry_model::from_frame(frame, seen.state, seen.location);
      if (model.pack() != entry)
        tb_fail($sformatf("%s: entry 0x%016h, model 0x%016h", where, entry, model.pack()));
      if (seen.state == MODEL_COLD) begin
        if (attempt == null)
          tb_fail($sformatf("%s: entry COLD with no completed migration", where));
        else if (seen.location != attempt.start_block)
          tb_fail($sformatf(
                  "%s: COLD at block %0d, written to block %0d",
                  where,
                  seen.location,
                  attempt.start_block
                  ));
      end else if (seen.pages == 1 && seen.first_page() != seen.last_page()) begin
        tb_fail($sformatf(
                "%s: one page but first %0d and last %0d differ",
                where,
                seen.first_page(),
                seen.last_page()
                ));
      end
    endfunction

    // The image that migration wrote, bit for bit against the model frame
    function void compare_image(kz_frame frame, kz_cold_attempt attempt);
      kz_bytes_t expected = frame.header_bytes();
      foreach (frame.payload[i]) expected.push_back(frame.payload[i]);
      attempt.compared = 1;
      cold_images++;
      if (expected.size() != attempt.image.size()) begin
        tb_fail($sformatf(
                "%s: cold image of %0d bytes, model frame %0d",
                attempt.name(),
                attempt.image.size(),
                expected.size()
                ));
        return;
      end
      foreach (expected[i])
      if (expected[i] != attempt.image[i]) begin
        tb_fail($sformatf(
                "%s: cold image byte %0d is 0x%02h, model 0x%02h (%s)",
                attempt.name(),
                i,
                attempt.image[i],
                expected[i],
                i < MODEL_HEADER_BYTES ? "header" : "payload"
                ));
        return;
      end
    endfunction

    // An image of a frame that the environment's scoreboard checked through the slave alone, so
    // that its records are no longer at hand: header fields from the model, and a RAW or TS frame
    // coded again from the bytes it decodes to
    function void check_image_alone(kz_cold_attempt attempt);
      kz_frame decoded;
      kz_frame frame;
      bit [31:0] mode_value = env.mode_shadow[attempt.stream];
      kz_model_mode_e mode = kz_model_mode_e'(mode_value[2:1]);
      string error = kz_frame::decode(attempt.image, decoded);
      attempt.compared = 1;
      if (error != "") return;  // reported when the image was taken
      frame = new(attempt.stream, mode, mode_value[4:3], attempt.seq);
      if (mode == MODEL_RAW) begin
        frame.add_record(kz_record::make(attempt.stream, decoded.data));
        void'(frame.encode());
      end else if (kz_frame::is_ts(mode)) begin
        foreach (decoded.records[i]) frame.add_record(decoded.records[i]);
        void'(frame.encode(ts_state[attempt.stream]));
      end else begin
        frame = decoded;
        if (decoded.stream != attempt.stream || decoded.seq != attempt.seq || decoded.mode != mode)
          tb_fail($sformatf("%s: cold header says stream %0d frame %0d mode %0d", attempt.name(),
                            decoded.stream, decoded.seq, decoded.mode));
        return;
      end
      compare_image(frame, attempt);
    endfunction

    // The ring still holds the image of a COLD frame
    function void check_ring(kz_cold_attempt attempt);
      byte unsigned stored[$];
      cold.read_image(attempt.start_block, attempt.frame_bytes, stored);
      foreach (stored[i])
      if (stored[i] != attempt.image[i]) begin
        tb_fail($sformatf(
                "%s is COLD but the ring holds 0x%02h at byte %0d, written 0x%02h",
                attempt.name(),
                stored[i],
                i,
                attempt.image[i]
                ));
        return;
      end
    endfunction

    // A burst of a COLD frame whose own fetch met a read fault: every beat SLVERR, counted as a
    // failed fetch. Jobs run in burst order, so the fetch of a burst starts after the first beat
    // of the burst before it (`from`) and ends before its own first beat.
    function bit failed_fetch(int unsigned stream, bit [13:0] seq, kz_read_burst burst,
                              longint unsigned from);
      kz_cold_attempt attempt;
      if (cold.read_faults == 0 || burst.data.size() == 0) return 0;
      attempt = tracker.find(6'(stream), seq, ATTEMPT_DONE);
      if (attempt == null || cold.last_fetch_fault(attempt, from, burst.first_data_cycle) != 1)
        return 0;
      foreach (burst.resp[beat])
      if (burst.resp[beat] != RESP_SLVERR || burst.data[beat] != 0) begin
        tb_fail($sformatf("beat %0d of %s: RRESP %0d data 0x%08h after a fetch that met a read fault",
                          beat, burst.to_string(), burst.resp[beat], burst.data[beat]));
        break;
      end
      env.sb.read_error_bursts++;
      env.sb.crc_error_bursts++;
      return 1;
    endfunction

    // Raw bytes of a frame read whole through the slave, from whichever tier holds it. A frame
    // that the ring evicted or a commit retired during the read answers SLVERR from then on: ok
    // is 0, and the error bursts are counted.
    task read_live(input int unsigned stream, input bit [13:0] seq, input int unsigned raw_len,
                   output byte unsigned bytes[$], output bit ok,
                   input kz_read_pattern_e pattern = READ_SEQUENTIAL);
      kz_read_burst bursts[$];
      bit have[$];
      bit [63:0] entry;
      bytes.delete();
      for (int i = 0; i < 4096; i++) begin
        bytes.push_back(0);
        have.push_back(0);
      end
      env.plan_reads(stream, seq, raw_len, pattern, bursts);
      env.issue_and_wait(bursts);
      env.dir_entry(stream, seq, entry);
      ok = entry_holds(entry, seq);
      foreach (bursts[i]) begin
        bit all_error = 1;
        foreach (bursts[i].resp[beat]) all_error &= bursts[i].resp[beat] == RESP_SLVERR;
        if (failed_fetch(stream, seq, bursts[i],
                         i == 0 ? bursts[i].accept_cycle : bursts[i-1].first_data_cycle))
          continue;
        if (!ok && all_error) begin
          env.sb.read_error_bursts++;
          continue;
        end
        env.check_burst(bursts[i], 1, raw_len, bytes, have);
      end
      if (!ok) return;

      // bytes that a random plan skipped or a failed fetch left out
      for (int round = 0; round < 6; round++) begin
        bursts.delete();
        for (int offset = 0; offset < raw_len; offset++)
        if (!have[offset])
          bursts.push_back(kz_read_burst::make(read_address(stream, seq, offset), 0, 0));
        if (bursts.size() == 0) break;
        env.issue_and_wait(bursts);
        env.dir_entry(stream, seq, entry);
        ok = entry_holds(entry, seq);
        foreach (bursts[i]) begin
          if (failed_fetch(stream, seq, bursts[i],
                           i == 0 ? bursts[i].accept_cycle : bursts[i-1].first_data_cycle))
            continue;
          if (!ok && bursts[i].resp[0] == RESP_SLVERR) begin
            env.sb.read_error_bursts++;
            continue;
          end
          env.check_burst(bursts[i], 1, raw_len, bytes, have);
        end
        if (!ok) return;
      end
      for (int offset = 0; offset < raw_len; offset++)
      if (!have[offset]) begin
        tb_fail($sformatf("stream %0d frame %0d: byte %0d never read back", stream, seq, offset));
        break;
      end
      while (bytes.size() > raw_len) void'(bytes.pop_back());
      if (entry[2:0] == MODEL_COLD) cold_reads++;
      else hot_reads++;
    endtask

    // Checks the stream's next frame wherever it is. Returns 0 when the frame is not committed
    // yet, or, before the end, while it migrates.
    task check_next(input int unsigned stream, input bit final_pass, output bit checked);
      bit [13:0] seq = env.sb.next_seq[stream];
      bit [63:0] entry;
      byte unsigned bytes[$];
      kz_frame frame;
      kz_frame decoded;
      kz_cold_attempt attempt;
      string where = $sformatf("stream %0d frame %0d", stream, seq);
      bit ok;
      checked = 0;

      for (int round = 0; round < 4 && !checked; round++) begin
        env.dir_entry(stream, seq, entry);
        attempt = tracker.find(6'(stream), seq, ATTEMPT_DONE);

        // in the table, hot or cold
        if (entry_holds(entry, seq)) begin
          if (entry[2:0] > MODEL_COLD) begin
            tb_fail($sformatf("%s: entry state %0d", where, entry[2:0]));
            return;
          end
          if (entry[2:0] == MODEL_COLD && attempt == null) begin
            tb_fail($sformatf("%s: entry COLD (0x%016h) with no completed migration", where,
                              entry));
            return;
          end
          if (!final_pass && entry[2:0] == MODEL_MIGRATING && $urandom_range(1) == 1) return;
          read_live(stream, seq, entry[29:17], bytes, ok);
          if (!ok) continue;
          frame = build_frame(stream, seq, bytes);
          checked = 1;
          if (frame == null) return;
          if (entry[2:0] != MODEL_COLD) begin
            check_entry(frame, entry, null);
            return;
          end
          compare_image(frame, attempt);
          check_entry(frame, entry, attempt);
          if (attempt.evicted) tb_fail($sformatf("%s: entry COLD after the ring evicted it", where));
          else check_ring(attempt);
          return;
        end

        // in the cold ring, or gone from the table after migration
        if (attempt != null) begin
          string error = kz_frame::decode(attempt.image, decoded);

          // a broken image was reported when it was taken; a RAW payload still gives the records
          if (error != "") begin
            for (int i = MODEL_HEADER_BYTES; i < attempt.image.size(); i++)
            bytes.push_back(attempt.image[i]);
            void'(build_frame(stream, seq, bytes));
            checked = 1;
            return;
          end
          frame = build_frame(stream, seq, decoded.data);
          checked = 1;
          if (frame == null) return;
          compare_image(frame, attempt);
          if (final_pass && entry[2:0] == MODEL_EMPTY && !attempt.evicted && !attempt.retired) begin
            // before the end, the ring may have evicted it ahead of the next frame's first write
            tb_fail($sformatf("%s: entry EMPTY with no eviction or retirement of %s", where,
                              attempt.name()));
          end
          return;
        end

        if (!final_pass) return;
        env.cycles(200);
      end
    endtask

    // Frames of the stream up to the one it would open next
    task check_stream_frames(int unsigned stream, bit final_pass);
      bit [31:0] status;
      bit checked;
      env.stream_status(stream, status);
      while (env.sb.next_seq[stream] != status[21:8]) begin
        bit [13:0] seq = env.sb.next_seq[stream];
        check_next(stream, final_pass, checked);
        if (checked) continue;
        if (final_pass) begin
          tb_fail($sformatf(
                  "stream %0d frame %0d lost: not in the table and never migrated", stream, seq));
          env.sb.next_seq[stream]++;
          continue;
        end
        break;
      end
    endtask

    // A frame checked before, read again from the tier that holds it now
    task read_again(kz_frame frame);
      bit [63:0] entry;
      byte unsigned bytes[$];
      bit ok;
      env.dir_entry(frame.stream, frame.seq, entry);
      if (!entry_holds(entry, frame.seq)) return;
      read_live(frame.stream, frame.seq, frame.raw_len, bytes, ok, READ_RANDOM);
      if (!ok) return;
      foreach (bytes[i])
      if (bytes[i] != frame.data[i]) begin
        tb_fail($sformatf(
                "stream %0d frame %0d read again: byte %0d is 0x%02h, expected 0x%02h",
                frame.stream,
                frame.seq,
                i,
                bytes[i],
                frame.data[i]
                ));
        break;
      end
    endtask

    // DIR view against the ring at one moment: a COLD entry has finished its writes
    task sample_owner(int unsigned stream, bit [13:0] seq);
      bit [63:0] entry;
      kz_cold_attempt attempt;
      env.dir_entry(stream, seq, entry);
      if (!entry_holds(entry, seq) || entry[2:0] != MODEL_COLD) return;
      attempt = tracker.find(6'(stream), seq, ATTEMPT_DONE);
      if (attempt == null)
        tb_fail($sformatf(
                "stream %0d frame %0d: entry COLD before every write of it was answered OKAY",
                stream,
                seq
                ));
      else if (entry[58:35] != attempt.start_block)
        tb_fail($sformatf(
                "stream %0d frame %0d: COLD at block %0d, written to %0d",
                stream,
                seq,
                entry[58:35],
                attempt.start_block
                ));
    endtask

    // Hot pages in use never fall below those of frames not yet fully written. The bound is
    // taken before the read, so it holds at whatever cycle the register is sampled.
    task sample_usage(input int unsigned committed_pages[string], output int unsigned used);
      int unsigned bound = 0;
      bit [31:0] usage;
      foreach (committed_pages[name]) begin
        bit done = 0;
        foreach (tracker.attempts[i])
        if (key(tracker.attempts[i].stream, tracker.attempts[i].seq) == name &&
            tracker.attempts[i].state == ATTEMPT_DONE)
          done = 1;
        if (!done) bound += committed_pages[name];
      end
      env.reg_read(ADDR_HOT_USAGE, usage);
      used = usage[8:0];
      if (usage[8:0] < bound)
        tb_fail($sformatf(
                "HOT_USAGE shows %0d used pages, frames not yet migrated hold %0d", usage[8:0], bound
                ));
    endtask

    // Records of a blocked stream that the port took: dropped at dispatch, not lost
    task expect_blocked(kz_axis_item item);
      kz_scoreboard sb = env.sb;
      while (!item.done && !item.aborted) env.cycles(1);
      env.cycles(2);
      for (int i = sb.expected[item.stream].size() - 1; i >= 0; i--)
      if (sb.expected[item.stream][i] == item.record) begin
        sb.expected[item.stream].delete(i);
        sb.expected_limit[item.stream].delete(i);
        break;
      end
      sb.expected_count[CNT_DROP_BLOCKED]++;
      dropped_blocked++;
    endtask

    // COUNTERS AND INTERRUPTS
    function int unsigned drops();
      int unsigned total = 0;
      for (int i = CNT_DROP_FORMAT; i <= CNT_DROP_BLOCKED; i++) total += env.sb.expected_count[i];
      return total;
    endfunction

    function void fill_expected();
      kz_scoreboard sb = env.sb;
      int unsigned blocked = 0, overflow = 0;
      if (cold.idle()) tracker.settle_all();
      foreach (sb.skipped[s])
      if (blocked_stream[s]) blocked += sb.skipped[s];
      else overflow += sb.skipped[s];
      sb.expected_count[CNT_DROP_BLOCKED] = dropped_blocked + blocked;
      sb.expected_count[CNT_DROP_OVERFLOW] = overflow;
      sb.expected_count[CNT_FRAMES_COMMITTED] = sb.frames_checked;
      sb.expected_count[CNT_FRAMES_MIGRATED] = tracker.migrated;
      sb.expected_count[CNT_MIG_RETRIES] = tracker.reissues;
      sb.expected_count[CNT_MIG_FAULTS] = tracker.faulted;
      sb.expected_count[CNT_EVICTIONS] = tracker.evictions;
      sb.expected_count[CNT_READ_ERRORS] = sb.read_error_bursts;
      sb.expected_count[CNT_CRC_ERRORS] = sb.crc_error_bursts;
      sb.expected_count[CNT_Q_ACCEPTS] = env.q.accepts;
      sb.expected_count[CNT_Q_DENIES] = env.q.denies;
    endfunction

    task check_counter(kz_counter_e index, string when);
      bit [31:0] value;
      fill_expected();
      env.counter(index, value);
      tb_check_equal(value, env.sb.expected_count[index], $sformatf("%s %s", index.name(), when));
    endtask

    task check_counters();
      kz_scoreboard sb = env.sb;
      bit [31:0] value;
      fill_expected();
      for (int i = 0; i < COUNTERS; i++) begin
        kz_counter_e index = kz_counter_e'(i);
        env.counter(index, value);
        tb_check_equal(value, sb.expected_count[i], $sformatf("counter %s", index.name()));
      end
      tb_check_equal(sb.records_in_frames,
                     sb.expected_count[CNT_REC_ACCEPTED] - sb.expected_count[CNT_DROP_MODE] -
                     sb.expected_count[CNT_DROP_DISABLED] - sb.expected_count[CNT_DROP_OVERFLOW] -
                     sb.expected_count[CNT_DROP_BLOCKED],
                     "records found in frames");
    endtask

    function bit [31:0] expected_irq();
      kz_scoreboard sb = env.sb;
      bit [31:0] bits = 0;
      fill_expected();
      bits[IRQ_DROP] = drops() != irq_base[CNT_DROP_FORMAT];
      bits[IRQ_STREAM_BLOCKED] = sb.expected_count[CNT_DROP_BLOCKED] != irq_base[CNT_DROP_BLOCKED];
      bits[IRQ_MIG_FAULT] = tracker.faulted != irq_base_faults;
      bits[IRQ_EVICTION] = tracker.evictions != irq_base_evictions;
      bits[IRQ_READ_ERROR] = sb.read_error_bursts != irq_base_read_errors;
      bits[IRQ_CRC_ERROR] = sb.crc_error_bursts != irq_base_crc_errors;
      bits[IRQ_Q_DENY] = env.q.denies != irq_base[CNT_Q_DENIES];
      return bits;
    endfunction

    // HOT_HIGH depends on when frames were freed, and CFG_ERROR on the test's own writes
    task check_irq(string when);
      bit [31:0] status, expected, known;
      expected = expected_irq();
      known = IRQ_ALL & ~(32'h1 << IRQ_HOT_HIGH);
      if (env.sb.cfg_error_seen) known[IRQ_CFG_ERROR] = 0;
      env.reg_read(ADDR_IRQ_STATUS, status);
      if ((status & known) != (expected & known))
        tb_fail($sformatf(
                "IRQ_STATUS 0x%03h %s, expected 0x%03h in bits 0x%03h",
                status,
                when,
                expected,
                known
                ));
    endtask

    task clear_irq();
      fill_expected();
      env.reg_write(ADDR_IRQ_STATUS, IRQ_ALL);
      irq_base[CNT_DROP_FORMAT] = drops();
      irq_base[CNT_DROP_BLOCKED] = env.sb.expected_count[CNT_DROP_BLOCKED];
      irq_base[CNT_Q_DENIES] = env.q.denies;
      irq_base_faults = tracker.faulted;
      irq_base_evictions = tracker.evictions;
      irq_base_read_errors = env.sb.read_error_bursts;
      irq_base_crc_errors = env.sb.crc_error_bursts;
    endtask

    // Owner of every frame checked so far: still in its entry, in the ring, or gone from the
    // table after it went COLD. Images of frames read while hot are compared here, and every
    // COLD frame is read back through the slave.
    task check_owners(bit migrated);
      foreach (frames[name]) begin
        kz_frame frame = frames[name];
        kz_cold_attempt attempt = tracker.find(frame.stream, frame.seq, ATTEMPT_DONE);
        string where = $sformatf("stream %0d frame %0d", frame.stream, frame.seq);
        bit [63:0] entry;
        env.dir_entry(frame.stream, frame.seq, entry);
        if (attempt != null && !attempt.compared) compare_image(frame, attempt);
        if (entry_holds(entry, frame.seq)) begin
          case (entry[2:0])
            MODEL_COLD: begin
              check_entry(frame, entry, attempt);
              if (attempt != null && attempt.evicted)
                tb_fail($sformatf("%s: entry COLD after the ring evicted it", where));
              else if (attempt != null) check_ring(attempt);
              read_again(frame);
            end
            MODEL_FAULTED: ;
            MODEL_HOT:
            if (migrated) tb_fail($sformatf("%s: still HOT after MIGRATE_ALL", where));
            default: tb_fail($sformatf("%s: entry 0x%016h once migration went idle", where, entry));
          endcase
        end else if (attempt == null) begin
          tb_fail($sformatf("%s lost: entry 0x%016h and no migration of it finished", where, entry));
        end else if (entry[2:0] == MODEL_EMPTY && !attempt.evicted && !attempt.retired) begin
          tb_fail($sformatf("%s: entry EMPTY with no eviction or retirement of %s", where,
                            attempt.name()));
        end
      end
    endtask

    // MIGRATION CONTROL
    task wait_idle(int unsigned limit = 400000, int unsigned quiet = 600);
      longint unsigned start = tb_cycle;
      int unsigned writes = cold.writes;
      longint unsigned still = 0;
      while (tb_cycle - start < limit) begin
        env.cycles(50);
        if (cold.idle()) tracker.settle_all();
        if (cold.writes != writes || !cold.idle() || tracker.active_count() != 0) begin
          writes = cold.writes;
          still  = 0;
        end else begin
          still += 50;
          if (still >= quiet) return;
        end
      end
      tb_fail($sformatf(
              "migration still busy after %0d cycles: %0d bursts in flight, %0d frames migrating",
              limit,
              cold.in_flight,
              tracker.active_count()
              ));
      env.dump_state();
    endtask

    task migrate_all();
      env.reg_write(ADDR_CMD, {29'b0, TIER_CMD_MIGRATE_ALL});
    endtask

    // The end of a tiering test: every frame closed, migrated when asked, and each one checked in
    // the tier that owns it, then every count
    task final_check(bit migrate = 1);
      bit [31:0] usage;
      env.close_all();
      if (migrate) begin
        migrate_all();
        env.cycles(20);
      end
      wait_idle();
      for (int s = 0; s < STREAMS; s++) begin
        if (!env.sb.used[s]) continue;
        check_stream_frames(s, 1);
        if (blocked_stream[s]) env.sb.lenient[s] = 1;
        env.sb.close_stream(s);
      end

      check_owners(migrate);

      // every frame that went COLD belongs to a stream's log
      foreach (tracker.completed[i]) begin
        kz_cold_attempt attempt = tracker.completed[i];
        if (attempt.compared) continue;
        if (attempt.seq < env.sb.next_seq[attempt.stream]) check_image_alone(attempt);
        else tb_fail($sformatf("%s went COLD but is no frame of its stream's log", attempt.name()));
      end
      tracker.final_check();

      check_counters();

      // pages of every entry that still holds hot pages, frames checked elsewhere included
      hot_pages = 0;
      for (int s = 0; s < STREAMS; s++) begin
        if (!env.sb.used[s]) continue;
        for (int slot = 0; slot < SLOTS; slot++) begin
          bit [63:0] entry;
          env.dir_entry(s, slot, entry);
          if (entry[2:0] != MODEL_EMPTY && entry[2:0] != MODEL_COLD) hot_pages += entry[34:30];
        end
      end
      env.reg_read(ADDR_HOT_USAGE, usage);
      tb_check_equal(usage[8:0], hot_pages, "HOT_USAGE used pages at the end");
      tb_check_equal(usage[24:16], 0, "HOT_USAGE reserved pages with no frame open");
      check_irq("at the end");
      tb_check(cold.idle(), "write bursts left on the master port at the end");
      tb_check(cold.read_idle(), "read bursts left on the master port at the end");
      tb_note($sformatf(
              "cold ring: %0d frames migrated, %0d faulted, %0d re-issues, %0d evictions, %0d wraps, %0d images compared, %0d frames read hot, %0d read cold, most bursts in flight %0d",
              tracker.migrated,
              tracker.faulted,
              tracker.reissues,
              tracker.evictions,
              tracker.wraps,
              cold_images,
              hot_reads,
              cold_reads,
              cold.max_in_flight
              ));
      tb_note($sformatf("cold fetch: %0d read bursts, %0d with an injected fault, most outstanding %0d",
                        cold.reads, cold.read_faults, cold.max_reads_outstanding));
      tb_note($sformatf("cold fetch outcomes: %s", cold.outcome_summary()));
    endtask
  endclass

  // BASE OF THE TIERING TESTS
  class kz_tier_test extends kz_test;
    kz_tier_board board;
    byte unsigned last_content[$];  // bytes of the frame that commit_frame sent last

    function new(string name, kz_env env);
      super.new(name, env);
      board = new(env);
      env.expect_master_idle = 0;
    endfunction

    task set_ring(bit [31:0] base, int unsigned blocks);
      env.reg_write(ADDR_COLD_BASE, base & 32'hFFFF_FF00);
      env.reg_write(ADDR_COLD_BLOCKS, blocks);
      env.cold.set_ring(base & 32'hFFFF_FF00, blocks);
    endtask

    task set_watermarks(int unsigned low, int unsigned high);
      env.reg_write(ADDR_HOT_WM, {7'b0, 9'(high), 7'b0, 9'(low)});
      env.hot_high = high;
    endtask

    task set_retry_limit(int unsigned limit);
      env.reg_write(ADDR_RETRY_LIMIT, limit);
      env.cold.tracker.retry_limit = limit;
    endtask

    task requeue(int unsigned stream, bit [13:0] seq);
      env.reg_write(ADDR_CMD, requeue_command(stream, seq));
    endtask

    task migrate_all();
      board.migrate_all();
    endtask

    task next_seq(input int unsigned stream, output bit [13:0] seq);
      bit [31:0] status;
      env.stream_status(stream, status);
      seq = status[21:8];
    endtask

    task wait_state(input int unsigned stream, input bit [13:0] seq, input kz_model_state_e state,
                    input int unsigned limit, output bit [63:0] entry);
      longint unsigned start = tb_cycle;
      forever begin
        env.dir_entry(stream, seq, entry);
        if (entry_holds(entry, seq) && entry[2:0] == state) return;
        if (tb_cycle - start > limit) break;
        env.cycles(40);
      end
      tb_fail($sformatf(
              "stream %0d frame %0d not %s within %0d cycles (entry 0x%016h)",
              stream,
              seq,
              state.name(),
              limit,
              entry
              ));
    endtask

    // Records of one frame, closed by a flush; returns the frame's sequence
    task commit_frame(input int unsigned stream, input int unsigned lengths[$],
                      output bit [13:0] seq, input bit wait_hot = 1);
      bit [63:0] entry;
      int unsigned total = 0;
      next_seq(stream, seq);
      last_content.delete();
      foreach (lengths[i]) begin
        kz_axis_item item = good(stream, lengths[i]);
        foreach (item.data[k]) last_content.push_back(item.data[k]);
        total += lengths[i];
      end
      env.wait_source_idle();

      // every record dispatched before the flush, so that none falls behind it
      env.cycles(2 * total + 300);
      env.flush_stream(stream);
      if (wait_hot) wait_state(stream, seq, MODEL_HOT, 30000, entry);
    endtask

    // A frame of `pages` hot pages from records of at most 256 bytes
    function kz_uints_t lengths_for_pages(int unsigned pages);
      kz_uints_t lengths;
      int unsigned total = 256 * pages - 24 - $urandom_range(0, 200);
      if (pages == 1) total = $urandom_range(4, 232);
      lengths = {};
      while (total > 256) begin
        lengths.push_back(256);
        total -= 256;
      end
      if (total < 4) begin
        lengths[lengths.size()-1] -= 4 - total;
        total = 4;
      end
      lengths.push_back(total);
      return lengths;
    endfunction

    task check_all(bit final_pass = 0);
      for (int s = 0; s < STREAMS; s++) if (env.sb.used[s]) board.check_stream_frames(s, final_pass);
    endtask

    task random_latency(int unsigned low, int unsigned high);
      env.cold.latency = low;
      env.cold.latency_max = high;
      env.cold.aw_delay_max = 4;
      env.cold.w_delay_max = 4;
      env.cold.ready_percent = 70;
      env.cold.valid_percent = 80;
    endtask
  endclass

  // migrate_basic: watermark start at HOT_HIGH and stop at HOT_LOW, in commit order
  class kz_test_migrate_basic extends kz_tier_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned streams[$] = '{3, 7, 12, 20, 33, 41, 50, 58, 61, 63};
      int unsigned low = 20, high = 40;
      string order[$];
      int unsigned pages[string];
      bit [13:0] seq;
      bit [31:0] usage;
      int unsigned writes;
      bit sampling;
      longint unsigned low_cycle = 0;
      int unsigned last_used = 0;

      enable_streams(streams);
      set_ring(32'h8000_0000, 4096);
      set_watermarks(low, high);
      env.set_frame_limit(1000);
      random_latency(4, 60);

      // nine frames of four pages stay below HOT_HIGH
      for (int i = 0; i < 9; i++) begin
        commit_frame(streams[i], '{250, 250, 250, 250}, seq);
        order.push_back(kz_tier_board::key(streams[i], seq));
        pages[order[i]] = 4;
      end
      env.cycles(3000);
      env.reg_read(ADDR_HOT_USAGE, usage);
      tb_check_equal(usage[8:0], 36, "used pages after nine frames of four pages");
      tb_check_equal(env.cold.writes, 0, "write bursts below HOT_HIGH");

      // the tenth reaches HOT_HIGH, and migration runs down to HOT_LOW
      sampling = 1;
      fork
        begin
          commit_frame(streams[9], '{250, 250, 250, 250}, seq, 0);
          order.push_back(kz_tier_board::key(streams[9], seq));
          pages[order[9]] = 4;
        end
        begin
          for (int round = 0; sampling; round++) begin
            int unsigned used;
            board.sample_usage(pages, used);
            if (used <= low && low_cycle == 0 && env.cold.writes != 0) low_cycle = tb_cycle;
            if (used != last_used) tb_note($sformatf("HOT_USAGE used pages %0d", used));
            last_used = used;
            if (round % 16 == 15) board.sample_owner(streams[(round / 16) % 10], 0);
          end
        end
        begin
          while (env.cold.writes == 0) env.cycles(10);
          board.wait_idle(100000);
          sampling = 0;
        end
      join
      board.wait_idle();
      env.reg_read(ADDR_HOT_USAGE, usage);
      tb_check(usage[8:0] <= low, $sformatf("%0d used pages once migration stopped, HOT_LOW %0d",
                                            usage[8:0], low));
      tb_check(low_cycle != 0, "used pages never seen at HOT_LOW during migration");

      // no frame starts once the watermark state has cleared; the slack covers the register read
      foreach (env.cold.tracker.attempts[i])
      if (low_cycle != 0 && env.cold.tracker.attempts[i].first_cycle > low_cycle + 16)
        tb_fail($sformatf(
                "%s started on cycle %0d, after used pages fell to HOT_LOW on cycle %0d",
                env.cold.tracker.attempts[i].name(),
                env.cold.tracker.attempts[i].first_cycle,
                low_cycle
                ));
      // The watermark state clears once the used pages less those of frames taken for migration
      // reach HOT_LOW. No frame commits meanwhile, so that count falls by four at every take.
      tb_check_equal(env.cold.tracker.attempts.size(), ceil_div(40 - low, 4),
                     "frames taken from 40 used pages down to HOT_LOW");
      tb_check(env.cold.tracker.migrated >= 5, $sformatf(
               "%0d frames migrated from 40 pages down to HOT_LOW 20", env.cold.tracker.migrated));
      foreach (env.cold.tracker.attempts[i]) begin
        kz_cold_attempt attempt = env.cold.tracker.attempts[i];
        if (i < order.size())
          tb_check(kz_tier_board::key(attempt.stream, attempt.seq) == order[i], $sformatf(
                   "migration %0d took %s, commit order gives frame %s", i, attempt.name(), order[i]
                   ));
      end
      tb_note($sformatf("migrated %0d frames, %0d pages left in use, HOT_LOW seen on cycle %0d",
                        env.cold.tracker.migrated, usage[8:0], low_cycle));
      foreach (env.cold.tracker.attempts[i])
        tb_note($sformatf("  %s: first AW on cycle %0d, last answer on cycle %0d",
                          env.cold.tracker.attempts[i].name(),
                          env.cold.tracker.attempts[i].first_cycle,
                          env.cold.tracker.attempts[i].end_cycle));

      // frames between HOT_LOW and HOT_HIGH stay hot, and reads find them
      writes = env.cold.writes;
      for (int i = 0; i < 3; i++) commit_frame(streams[i], lengths_for_pages($urandom_range(1, 4)), seq);
      env.cycles(3000);
      tb_check_equal(env.cold.writes, writes, "write bursts between HOT_LOW and HOT_HIGH");
      check_all();

      board.final_check();
    endtask
  endclass

  // urgent_migration: a reservation that waits below HOT_HIGH starts migration. RAW frames
  // reserve little more than they write, so the reservations come from TS frames.
  class kz_test_urgent_migration extends kz_tier_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned raw_streams[$] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9};
      int unsigned high = 190;
      int unsigned max_used = 0;
      int unsigned used_at_first_write = 0;
      bit first_seen = 0;
      bit done = 0;
      bit [13:0] seq;
      bit [31:0] usage;

      enable_streams(raw_streams);
      set_ring(32'h0010_0000, 8192);
      set_watermarks(100, high);
      random_latency(4, 30);

      // 120 pages of committed RAW frames
      for (int i = 0; i < 30; i++) commit_frame(raw_streams[i%10], '{250, 250, 250, 250}, seq);
      env.cycles(2000);
      tb_check_equal(env.cold.writes, 0, "write bursts with 120 pages used");

      // sixteen TS streams of regular samples hold far more reservation than they write
      for (int s = 20; s < 36; s++) env.set_mode(s, 1, MODEL_TS, 2);
      fork
        begin
          while (!done) begin
            env.reg_read(ADDR_HOT_USAGE, usage);
            if (usage[8:0] > max_used) max_used = usage[8:0];
            if (!first_seen && env.cold.writes != 0) begin
              first_seen = 1;
              used_at_first_write = usage[8:0];
            end
          end
        end
      join_none
      for (int r = 0; r < 400; r++)
      for (int s = 20; s < 36; s++) begin
        kz_axis_item item = kz_axis_item::from_record(
            kz_record::make_ts(s, 32'(1000 * s + 10 * r), 32'(s)));
        env.source.send(item);
        while (env.source.queue.size() > 16) env.cycles(2);
      end
      env.settle();
      done = 1;
      env.cycles(10);

      tb_check(first_seen, "no migration while TS reservations waited");
      tb_check(used_at_first_write < high, $sformatf(
               "migration began with %0d pages used, not below HOT_HIGH %0d", used_at_first_write,
               high));
      tb_check(max_used < high, $sformatf("used pages reached %0d, HOT_HIGH %0d", max_used, high));
      tb_note($sformatf("first write burst with %0d pages used, at most %0d used",
                        used_at_first_write, max_used));
      board.final_check();
    endtask
  endclass

  // migrate_drain: every stream past its 16th frame, slots roll over, then MIGRATE_ALL
  class kz_test_migrate_drain extends kz_tier_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned streams[$] = '{1, 9, 17, 25, 33, 41};
      int unsigned probe = 60;
      bit [13:0] seq;
      bit [31:0] status;
      kz_axis_item item;
      longint unsigned start;

      enable_streams(streams);
      enable_streams('{probe});
      set_ring(32'h4000_0000, 65536);
      set_watermarks(189, 190);
      env.set_frame_limit(256);
      random_latency(2, 40);

      // the probe stream's 17th frame waits for its first frame's slot
      for (int f = 0; f < 16; f++) commit_frame(probe, '{232}, seq);
      start = tb_cycle;
      item = good(probe, 100);
      env.wait_source_idle();
      env.flush_stream(probe);
      do begin
        env.stream_status(probe, status);
      end while (status[21:8] != 17 && tb_cycle - start < 60000);
      tb_check_equal(status[21:8], 17, "probe stream NEXT_SEQ after its 17th frame");
      tb_note($sformatf("stream %0d: 17th frame open %0d cycles after its record was sent",
                        probe, item.last_cycle - start));
      tb_note($sformatf("stream %0d: 17th frame found open %0d cycles after its record was taken",
                        probe, tb_cycle - item.last_cycle));

      // 22 frames on every stream, interleaved, with records that fill a page
      for (int f = 0; f < 22; f++)
      foreach (streams[i]) begin
        void'(good(streams[i], $urandom_range(150, 232), $urandom_range(0, 20)));
        while (env.source.queue.size() > 8) env.cycles(4);
      end
      env.settle();
      check_all();

      board.final_check();

      // each stream's frames migrated in sequence order, which is their commit order
      foreach (streams[i]) begin
        int last = -1;
        foreach (env.cold.tracker.attempts[k]) begin
          kz_cold_attempt attempt = env.cold.tracker.attempts[k];
          if (attempt.stream != streams[i]) continue;
          tb_check(int'(attempt.seq) > last, $sformatf(
                   "%s migrated after frame %0d of its stream", attempt.name(), last));
          last = attempt.seq;
        end
      end
      foreach (streams[i]) begin
        bit [63:0] entry;
        env.dir_entry(streams[i], 5, entry);
        tb_check(entry[16:3] > 15, $sformatf(
                 "stream %0d slot 5 holds frame %0d after the slots rolled over", streams[i],
                 entry[16:3]));
      end
    endtask
  endclass

  // migrate_bursts: long write responses bring 8 bursts in flight and never more
  class kz_test_migrate_bursts extends kz_tier_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned streams[$] = '{4, 5, 6, 7};
      bit [13:0] seq;
      enable_streams(streams);
      set_ring(32'h0000_0000, 1024);
      set_watermarks(189, 190);
      env.set_frame_limit(4096);
      env.cold.latency = 300;
      env.cold.latency_max = 400;
      for (int f = 0; f < 8; f++) commit_frame(streams[f%4], lengths_for_pages($urandom_range(3, 12)), seq);
      migrate_all();
      board.wait_idle();
      tb_check_equal(env.cold.max_in_flight, COLD_MAX_IN_FLIGHT, "most write bursts in flight");
      env.cold.latency = 2;
      env.cold.latency_max = 20;
      board.final_check();
    endtask
  endclass

  // migrate_retry: SLVERR and DECERR on single bursts, each re-issued to its block
  class kz_test_migrate_retry extends kz_tier_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned streams[$] = '{8, 16, 24};
      kz_cold_rule rules[$];
      int unsigned injected = 0;
      bit [13:0] seq;
      enable_streams(streams);
      set_ring(32'h2000_0000, 512);
      set_watermarks(189, 190);
      set_retry_limit(3);
      env.set_frame_limit(2048);
      random_latency(4, 40);

      rules.push_back(env.cold.fail_count(0, RESP_SLVERR));
      rules.push_back(env.cold.fail_count(3, RESP_DECERR));
      rules.push_back(env.cold.fail_count(9, RESP_SLVERR));
      rules.push_back(env.cold.fail_count(10, RESP_DECERR));

      // the same block failing twice, both within RETRY_LIMIT
      rules.push_back(env.cold.fail_address(env.cold.block_address(20), env.cold.block_address(20),
                                            RESP_SLVERR, 2));

      for (int f = 0; f < 9; f++) commit_frame(streams[f%3], lengths_for_pages($urandom_range(2, 8)), seq);
      migrate_all();
      board.wait_idle();
      foreach (rules[i]) injected += rules[i].hits;
      tb_check_equal(env.cold.tracker.reissues, injected, "re-issues against failures injected");
      tb_check(injected >= 5, $sformatf("%0d failures injected, expected 6", injected));
      board.check_counter(CNT_MIG_RETRIES, "after single failures");
      board.check_counter(CNT_MIG_FAULTS, "after single failures");
      board.final_check();
    endtask
  endclass

  // migrate_fault: a frame that always fails goes FAULTED, its stream is blocked at its slot,
  // then REQUEUE migrates it
  class kz_test_migrate_fault extends kz_tier_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned stream = 13, other = 14;
      kz_cold_rule rule;
      kz_axis_item item;
      bit [13:0] seq;
      bit [63:0] entry;
      bit [31:0] status;
      byte unsigned bytes[$];
      bit ok;
      enable_streams('{stream, other});
      set_ring(32'h0001_0000, 256);
      set_watermarks(189, 190);
      set_retry_limit(2);
      env.set_frame_limit(256);
      random_latency(2, 30);

      // frame 0 always answered SLVERR
      rule = env.cold.fail_frame(6'(stream), 0, RESP_SLVERR);
      for (int f = 0; f < 3; f++) commit_frame(stream, '{200}, seq);
      commit_frame(other, '{180}, seq);
      board.clear_irq();
      migrate_all();
      board.wait_idle();
      wait_state(stream, 0, MODEL_FAULTED, 20000, entry);
      tb_check_equal(env.cold.tracker.faulted, 1, "frames faulted by the model");
      board.check_counter(CNT_MIG_FAULTS, "after the fault");
      board.check_counter(CNT_MIG_RETRIES, "after the fault");
      board.check_counter(CNT_FRAMES_MIGRATED, "after the fault");
      board.check_irq("after the fault");

      // the faulted frame reads back exactly from its hot pages
      check_all();
      tb_check(env.sb.next_seq[stream] == 3, "frames of the faulted stream not all checked");

      // frames 3 to 15 commit, and the record of frame 16 finds the slot FAULTED
      for (int f = 3; f < 16; f++) void'(good(stream, 200));
      void'(good(other, 190));
      env.settle();
      for (int i = 0; i < 3; i++) begin
        item = good(stream, 120);
        board.expect_blocked(item);
      end
      env.settle();
      env.stream_status(stream, status);
      tb_check(status[5], "STREAM_STATUS.BLOCKED clear while the slot is FAULTED");
      env.stream_status(other, status);
      tb_check(!status[5], "the other stream is blocked");
      board.check_counter(CNT_DROP_BLOCKED, "while blocked");
      board.check_irq("while blocked");

      // REQUEUE of entries that are not FAULTED does nothing
      requeue(other, 0);
      requeue(stream, 1);
      requeue(40, 0);
      env.cycles(500);
      migrate_all();
      board.wait_idle();
      wait_state(stream, 0, MODEL_FAULTED, 100, entry);

      // REQUEUE, and a record of frame 16 waits on the drain that it asks for
      rule.enabled = 0;
      requeue(stream, 0);
      env.cycles(50);
      item = good(stream, 64);
      env.wait_source_idle();
      wait_state(stream, 0, MODEL_COLD, 60000, entry);
      env.cycles(500);
      env.flush_stream(stream);
      wait_state(stream, 16, MODEL_HOT, 60000, entry);
      env.stream_status(stream, status);
      tb_check(!status[5], "STREAM_STATUS.BLOCKED set after the requeued frame migrated");

      // REQUEUE and MIGRATE_ALL written back to back take effect in that order
      rule = env.cold.fail_frame(6'(other), 2, RESP_SLVERR);
      commit_frame(other, '{100}, seq);
      migrate_all();
      wait_state(other, seq, MODEL_FAULTED, 30000, entry);
      board.wait_idle();
      rule.enabled = 0;
      requeue(other, seq);
      migrate_all();
      wait_state(other, seq, MODEL_COLD, 30000, entry);
      board.final_check();
    endtask
  endclass

  // migrate_read_slverr: host reads of frames whose migration gets SLVERR are served from the
  // hot pages with OKAY beats, and from the cold ring once the frame is COLD
  class kz_test_migrate_read_slverr extends kz_tier_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Whole-frame bursts through the migration and one more once the entry is COLD, each one
    // OKAY with the frame's bytes
    task read_until_cold(int unsigned stream, bit [13:0] seq, byte unsigned content[$],
                         output int unsigned okay_bursts, output int unsigned during_retry);
      bit have[$];
      bit cold_seen = 0;
      okay_bursts = 0;
      during_retry = 0;
      for (int i = 0; i < 4096; i++) have.push_back(1);
      while (content.size() < 4096) content.push_back(0);
      forever begin
        kz_read_burst burst = kz_read_burst::make(read_address(stream, seq, 0), 8'(128 / 4 - 1));
        kz_cold_attempt attempt = env.cold.tracker.find(6'(stream), seq, ATTEMPT_DONE);
        kz_cold_attempt trying = env.cold.tracker.find(6'(stream), seq, ATTEMPT_ACTIVE);
        bit retrying = trying != null && trying.failures != 0;
        bit [63:0] entry;
        env.host.read(burst);
        env.host.wait_burst(burst);
        env.check_burst(burst, 1, 4096, content, have, 1);
        okay_bursts++;
        if (retrying) during_retry++;
        if (cold_seen) return;
        if (attempt != null) begin
          env.dir_entry(stream, seq, entry);
          cold_seen = entry_holds(entry, seq) && entry[2:0] == MODEL_COLD;
        end
        if (okay_bursts > 2000) begin
          tb_fail("frame not COLD after 2,000 bursts of reads during its migration");
          return;
        end
      end
    endtask

    virtual task body();
      int unsigned stream = 22, faulty = 23;
      byte unsigned content[$];
      byte unsigned fault_content[$];
      int unsigned okay_bursts, during_retry;
      bit [13:0] seq;
      bit [63:0] entry;
      kz_read_burst burst;
      bit have[$];

      enable_streams('{stream, faulty});
      set_ring(32'h0300_0000, 256);
      set_watermarks(189, 190);
      set_retry_limit(3);
      env.set_frame_limit(1024);
      env.cold.latency = 200;
      env.cold.latency_max = 300;

      // frame 0 of stream 22 fails three times and then migrates
      commit_frame(stream, '{200, 200, 200, 200}, seq);
      content = last_content;
      void'(env.cold.fail_frame(6'(stream), 0, RESP_SLVERR, 3));
      migrate_all();
      read_until_cold(stream, 0, content, okay_bursts, during_retry);
      tb_note($sformatf("%0d OKAY bursts while migrating and once COLD, %0d after a write failed",
                        okay_bursts, during_retry));
      tb_check(during_retry != 0, "no read served after a write of the frame failed");
      board.wait_idle();

      // frame 0 of stream 23 faults, and reads of it stay OKAY
      commit_frame(faulty, '{180, 180, 180}, seq);
      fault_content = last_content;
      void'(env.cold.fail_frame(6'(faulty), 0, RESP_SLVERR));
      env.cold.latency = 20;
      env.cold.latency_max = 60;
      migrate_all();
      for (int i = 0; i < 4096; i++) have.push_back(1);
      while (fault_content.size() < 4096) fault_content.push_back(0);
      while (env.cold.tracker.faulted == 0) begin
        burst = kz_read_burst::make(read_address(faulty, 0, 4 * $urandom_range(0, 100)), 8'(31));
        env.host.read(burst);
        env.host.wait_burst(burst);
        env.check_burst(burst, 1, 540, fault_content, have, 1);
      end
      wait_state(faulty, 0, MODEL_FAULTED, 20000, entry);
      repeat (4) begin
        burst = kz_read_burst::make(read_address(faulty, 0, 0), 8'(134));
        env.host.read(burst);
        env.host.wait_burst(burst);
        env.check_burst(burst, 1, 540, fault_content, have, 1);
      end
      board.final_check();
    endtask
  endclass

  // migrate_read_resume: sequential bursts race the swap and the free while later frames take
  // the freed pages; no byte may come from a reused page, and the bursts after the swap are
  // served from the cold ring
  class kz_test_migrate_read_resume extends kz_tier_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned stream = 30, filler = 31;
      byte unsigned content[$];
      kz_read_burst held;
      bit have[$];
      bit [13:0] seq;
      bit [63:0] entry;
      int unsigned offset = 0;
      int unsigned okay = 0;
      int unsigned after_swap = 0;
      longint unsigned start;

      enable_streams('{stream, filler});
      set_ring(32'h0500_0000, 512);
      set_watermarks(189, 190);
      env.set_frame_limit(3000);
      env.cold.latency = 150;
      env.cold.latency_max = 250;
      for (int i = 0; i < 4096; i++) have.push_back(1);

      // frame 0: twelve pages of known bytes
      commit_frame(stream, '{240, 240, 240, 240, 240, 240, 240, 240, 240, 240, 240, 240}, seq);
      content = last_content;
      while (content.size() < 4096) content.push_back(0);

      // a burst held open by RREADY across the swap keeps its pin
      env.host.rready_hold = 1;
      held = kz_read_burst::make(read_address(stream, 0, 2000), 8'(199));
      env.host.read(held);
      start = tb_cycle;
      while (!env.host.rvalid_seen && tb_cycle - start < 5000) env.cycles(1);
      migrate_all();

      // the pinned frame goes COLD, and new frames want its pages
      start = tb_cycle;
      while (env.cold.tracker.find(6'(stream), 0, ATTEMPT_DONE) == null && tb_cycle - start < 60000)
        env.cycles(20);
      tb_check(env.cold.tracker.find(6'(stream), 0, ATTEMPT_DONE) != null,
               "frame 0 never finished its writes");
      for (int f = 0; f < 8; f++) begin
        void'(good(filler, 250));
        void'(good(filler, 250));
        void'(good(filler, 250));
      end
      env.cycles(4000);
      tb_check(!held.done, "the held burst ended with RREADY low");
      env.host.rready_hold = 0;
      env.host.wait_burst(held);
      env.check_burst(held, 1, 2880, content, have, 1);

      // sequential bursts, slowed by RREADY, through a second frame's migration and free
      env.settle();
      commit_frame(stream, '{240, 240, 240, 240, 240, 240, 240, 240}, seq);
      content = last_content;
      while (content.size() < 4096) content.push_back(0);
      env.host.rready_percent = 20;
      migrate_all();
      while (offset < 1920) begin
        kz_read_burst burst = kz_read_burst::make(read_address(stream, seq, offset), 8'(31));
        bit swapped = env.cold.tracker.find(6'(stream), seq, ATTEMPT_DONE) != null;
        env.host.read(burst);
        env.host.wait_burst(burst);
        env.check_burst(burst, 1, 1920, content, have, 1);
        okay++;
        after_swap += swapped;
        offset += 128;
        void'(good(filler, 200));
      end
      env.host.rready_percent = 100;
      tb_note($sformatf("%0d sequential bursts of frame %0d, %0d of them issued after it went COLD",
                        okay, seq, after_swap));
      board.final_check();
    endtask
  endclass

  // fault_after_open: the record of frame 16 waits while frame 0 migrates, frame 0 then faults,
  // and the record is dropped as blocked; no copy of frame 0 is lost
  class kz_test_fault_after_open extends kz_tier_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned stream = 44;
      kz_cold_rule rule;
      kz_axis_item waiting;
      bit [13:0] seq;
      bit [63:0] entry;
      bit [31:0] status;
      enable_streams('{stream});
      set_ring(32'h0600_0000, 256);
      set_watermarks(189, 190);
      set_retry_limit(1);
      env.set_frame_limit(256);
      env.cold.latency = 400;
      env.cold.latency_max = 500;

      rule = env.cold.fail_frame(6'(stream), 0, RESP_SLVERR);
      for (int f = 0; f < 16; f++) void'(good(stream, 220));
      env.settle();

      // frame 16's record waits on the slot of frame 0, which migrates and fails
      waiting = good(stream, 220);
      env.wait_source_idle();
      wait_state(stream, 0, MODEL_FAULTED, 80000, entry);
      board.expect_blocked(waiting);
      env.settle();
      env.stream_status(stream, status);
      tb_check(status[5], "STREAM_STATUS.BLOCKED clear with frame 0 FAULTED");
      board.check_counter(CNT_DROP_BLOCKED, "after the fault");
      check_all();

      rule.enabled = 0;
      requeue(stream, 0);
      void'(good(stream, 100));
      env.wait_source_idle();
      wait_state(stream, 0, MODEL_COLD, 80000, entry);
      board.final_check();
    endtask
  endclass

  // slow_stream: one frame of a slow stream stays COLD while fast streams pass many frames
  // through a ring that never fills, so nothing is evicted
  class kz_test_slow_stream extends kz_tier_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned slow = 2;
      int unsigned fast[$] = '{10, 11, 12, 13, 14, 15, 16, 17};
      bit [13:0] seq;
      bit [63:0] entry;
      enable_streams('{slow});
      enable_streams(fast);
      set_ring(32'h0700_0000, 2048);
      set_watermarks(10, 20);
      env.set_frame_limit(256);
      random_latency(2, 20);

      commit_frame(slow, '{100}, seq);
      migrate_all();
      wait_state(slow, 0, MODEL_COLD, 30000, entry);
      for (int f = 0; f < 40; f++)
      foreach (fast[i]) begin
        void'(good(fast[i], $urandom_range(120, 232)));
        while (env.source.queue.size() > 8) env.cycles(4);
      end
      env.settle();
      env.dir_entry(slow, 0, entry);
      tb_check(entry_holds(entry, 0) && entry[2:0] == MODEL_COLD, $sformatf(
               "slow stream frame 0 entry 0x%016h after %0d frames of the fast streams", entry,
               env.cold.tracker.migrated));
      board.check_counter(CNT_EVICTIONS, "with free blocks in the ring");
      board.final_check();
    endtask
  endclass

  // eviction: a ring of 20 blocks, frames placed one at a time so that every step is known
  class kz_test_eviction extends kz_tier_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // A burst of a COLD frame against the image that migration wrote
    task check_cold_burst(kz_read_burst burst, int unsigned stream, bit [13:0] seq);
      kz_cold_attempt attempt = env.cold.tracker.find(6'(stream), seq, ATTEMPT_DONE);
      kz_frame decoded;
      byte unsigned content[$];
      bit have[$];
      if (attempt == null || kz_frame::decode(attempt.image, decoded) != "") begin
        tb_fail($sformatf("stream %0d frame %0d: no good cold image to check a read", stream, seq));
        return;
      end
      content = decoded.data;
      env.check_burst(burst, 1, content.size(), content, have, 1);
    endtask

    // One frame of `pages`, committed, migrated and checked in place
    task step(int unsigned stream, int unsigned pages, output bit [13:0] seq);
      bit [63:0] entry;
      commit_frame(stream, lengths_for_pages(pages), seq);
      if (seq >= 16) env.cold.tracker.retire(6'(stream), seq - 16);
      migrate_all();
      board.wait_idle();
      wait_state(stream, seq, MODEL_COLD, 20000, entry);
      board.check_counter(CNT_EVICTIONS, $sformatf("after stream %0d frame %0d", stream, seq));
    endtask

    virtual task body();
      int unsigned stream = 5, second = 6;
      kz_read_burst held;
      bit [13:0] seq;
      bit [63:0] entry;
      int unsigned writes;
      longint unsigned start;

      enable_streams('{stream, second});
      set_ring(32'h0900_0000, 20);
      set_watermarks(189, 190);
      set_retry_limit(0);
      env.set_frame_limit(4096);
      random_latency(2, 20);
      board.clear_irq();

      // six frames of three pages, then four pages wrap with two blocks skipped
      for (int f = 0; f < 6; f++) step(stream, 3, seq);
      tb_check_equal(env.cold.tracker.evictions, 0, "evictions before the first wrap");
      step(stream, 4, seq);
      tb_check_equal(env.cold.tracker.evictions, 2, "evictions at the wrap");
      board.check_irq("after the wrap");
      step(stream, 1, seq);
      step(stream, 2, seq);

      // a held read pins frame 3, whose blocks the next frame needs
      env.host.rready_hold = 1;
      held = kz_read_burst::make(read_address(stream, 3, 0), 8'(15));
      env.host.read(held);
      start = tb_cycle;
      while (!env.host.rvalid_seen && tb_cycle - start < 5000) env.cycles(1);
      writes = env.cold.writes;
      commit_frame(stream, lengths_for_pages(3), seq);
      migrate_all();
      env.cycles(5000);
      tb_check_equal(env.cold.writes, writes, "write bursts while the frame to evict is pinned");
      env.dir_entry(stream, 3, entry);
      tb_check(entry_holds(entry, 3) && entry[2:0] == MODEL_COLD, $sformatf(
               "pinned frame 3 entry 0x%016h, expected COLD", entry));
      env.host.rready_hold = 0;
      env.host.wait_burst(held);
      check_cold_burst(held, stream, 3);
      board.wait_idle();
      wait_state(stream, seq, MODEL_COLD, 20000, entry);
      board.check_counter(CNT_EVICTIONS, "after the pin was released");

      // a failed attempt gives its blocks up, and the requeued frame takes fresh ones
      void'(env.cold.fail_frame(6'(second), 0, RESP_DECERR, 1));
      commit_frame(second, lengths_for_pages(2), seq);
      migrate_all();
      wait_state(second, 0, MODEL_FAULTED, 20000, entry);
      step(stream, 2, seq);
      requeue(second, 0);
      env.cycles(100);
      migrate_all();
      wait_state(second, 0, MODEL_COLD, 20000, entry);

      // A frame whose retry ends after the next frame went COLD joins the list behind it. The
      // ring must still evict it before its blocks are written again.
      set_retry_limit(1);
      void'(env.cold.fail_frame(6'(second), 1, RESP_SLVERR, 1));
      env.cold.latency = 60;
      env.cold.latency_max = 60;
      commit_frame(second, lengths_for_pages(2), seq);
      commit_frame(second, lengths_for_pages(1), seq);
      migrate_all();
      board.wait_idle();
      wait_state(second, seq, MODEL_COLD, 20000, entry);
      tb_note($sformatf("frames of stream %0d went COLD in the order %s then %s",
                        second,
                        env.cold.tracker.completed[env.cold.tracker.completed.size()-2].name(),
                        env.cold.tracker.completed[env.cold.tracker.completed.size()-1].name()));
      random_latency(2, 20);

      // one-page frames past the 16th of the stream retire old copies around the ring
      while (seq < 30 || env.cold.tracker.wraps < 4) step(stream, 1, seq);
      board.final_check();
    endtask
  endclass

  // fault_one_stream: one frame that always fails blocks only its own stream while the others
  // migrate and roll their slots over
  class kz_test_fault_one_stream extends kz_tier_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned bad = 27;
      int unsigned good_streams[$] = '{28, 29, 34, 35, 36, 37};
      bit [13:0] seq;
      bit [63:0] entry;
      bit [31:0] status;
      enable_streams('{bad});
      enable_streams(good_streams);
      set_ring(32'h0A00_0000, 8192);
      set_watermarks(20, 40);
      set_retry_limit(2);
      env.set_frame_limit(512);
      random_latency(2, 30);
      void'(env.cold.fail_frame(6'(bad), 0, RESP_SLVERR));
      board.blocked_stream[bad] = 1;

      for (int round = 0; round < 40; round++) begin
        void'(good(bad, $urandom_range(150, 256)));
        foreach (good_streams[i]) void'(good(good_streams[i], $urandom_range(150, 256)));
        while (env.source.queue.size() > 8) env.cycles(4);
        if (round % 6 == 5) migrate_all();
      end
      env.settle();
      migrate_all();
      board.wait_idle();
      wait_state(bad, 0, MODEL_FAULTED, 40000, entry);
      env.stream_status(bad, status);
      tb_check(status[5], "the stream of the faulted frame is not blocked");
      foreach (good_streams[i]) begin
        env.stream_status(good_streams[i], status);
        tb_check(!status[5], $sformatf("stream %0d blocked", good_streams[i]));
        tb_check(status[21:8] > 16, $sformatf(
                 "stream %0d reached only frame %0d", good_streams[i], status[21:8]));
      end
      board.final_check();
    endtask
  endclass

  // reset_migration: reset with write bursts in flight and reads held, the memory reset too
  class kz_test_reset_migration extends kz_tier_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task setup();
      set_ring(32'h0B00_0000, 1024);
      set_watermarks(10, 20);
      env.set_frame_limit(1024);
      env.cold.latency = 30;
      env.cold.latency_max = 120;
      env.cold.ready_percent = 60;
    endtask

    virtual task body();
      int unsigned streams[$] = '{0, 19, 38, 57};
      kz_read_burst held;
      bit [63:0] entry;
      longint unsigned start;
      int unsigned writes;

      for (int round = 0; round < 2; round++) begin
        enable_streams(streams);
        setup();
        for (int i = 0; i < 40; i++) void'(good(streams[$urandom_range(3)], $urandom_range(100, 256)));
        start = tb_cycle;
        while (env.cold.in_flight < 3 && tb_cycle - start < 100000) env.cycles(1);
        tb_check(env.cold.in_flight >= 3, "no write bursts in flight to reset");
        held = kz_read_burst::make(read_address(streams[0], 0, 0), 8'(63));
        env.host.rready_hold = 1;
        env.host.read(held);
        env.cycles($urandom_range(0, 30));

        // reset lands inside a W burst
        while (env.cold.w_open.data.size() == 0 && tb_cycle - start < 100000) env.cycles(1);
        tb_note($sformatf("reset with %0d write bursts in flight, %0d beats into a W burst",
                          env.cold.in_flight, env.cold.w_open.data.size()));
        tb_check(env.cold.in_flight != 0 && env.cold.w_open.data.size() != 0,
                 "no W burst in progress when reset came");
        env.assert_reset();
        env.cycles($urandom_range(2, 20));
        env.release_reset();
        writes = env.cold.writes;
        env.host.rready_hold = 0;
        board.clear();
        env.wait_init_done();
        tb_check_equal(env.cold.writes, writes, "write bursts between reset and the end of the sweep");
        tb_check_equal(env.cold.valid_in_reset, 0, "cycles with a master valid high in reset");
        tb_check(held.aborted && !held.done, "the held read was not cut by the reset");
        env.check_reset_values();
        foreach (streams[i]) begin
          env.dir_entry(streams[i], 0, entry);
          tb_check_equal(entry, 0, $sformatf("stream %0d entry 0 after the reset", streams[i]));
        end
      end

      // a fresh run migrates from block 0 again
      enable_streams(streams);
      setup();
      for (int i = 0; i < 60; i++) void'(good(streams[$urandom_range(3)], $urandom_range(100, 256)));
      env.settle();
      if (env.cold.tracker.attempts.size() != 0)
        tb_check_equal(env.cold.tracker.attempts[0].start_block, 0,
                       "first block written after the reset");
      board.final_check();
    endtask
  endclass

  // tiering_random: long random traffic with write errors, faults, requeues and reads, ending with
  // MIGRATE_ALL
  class kz_test_tiering_random extends kz_tier_test;
    bit traffic_done;

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task reader(int unsigned streams[$]);
      while (!traffic_done) begin
        int unsigned s = streams[$urandom_range(streams.size() - 1)];
        bit checked;
        env.cycles($urandom_range(50, 400));
        env.host.rready_percent = $urandom_range(30, 100);
        board.check_next(s, 0, checked);
        board.sample_owner(s, 14'($urandom_range(0, 40)));
        if (board.frames.size() != 0) begin
          string names[$];
          foreach (board.frames[name]) names.push_back(name);
          board.read_again(board.frames[names[$urandom_range(names.size() - 1)]]);
        end
      end
    endtask

    // Faulted frames go back to the queue now and then
    task requeuer(int unsigned streams[$]);
      while (!traffic_done) begin
        env.cycles($urandom_range(3000, 9000));
        foreach (env.cold.tracker.attempts[i]) begin
          kz_cold_attempt attempt = env.cold.tracker.attempts[i];
          bit [63:0] entry;
          if (attempt.state != ATTEMPT_FAULTED) continue;
          env.dir_entry(attempt.stream, attempt.seq, entry);
          if (entry_holds(entry, attempt.seq) && entry[2:0] == MODEL_FAULTED)
            requeue(attempt.stream, attempt.seq);
        end
      end
    endtask

    virtual task body();
      int unsigned streams[$];
      kz_model_mode_e modes[STREAMS];
      int unsigned low = $urandom_range(20, 60);

      // Enough streams that none passes its 16th frame, so no commit retires a COLD frame while
      // the ring wraps, and every eviction is known
      while (streams.size() < 24) begin
        int unsigned s = $urandom_range(STREAMS - 1);
        bit seen = 0;
        foreach (streams[i]) seen |= streams[i] == s;
        if (!seen) streams.push_back(s);
      end
      // every mode and window, TS streams with records of 8 bytes
      foreach (streams[i]) begin
        modes[streams[i]] = kz_model_mode_e'($urandom_range(3));
        env.set_mode(streams[i], 1, modes[streams[i]], 2'($urandom_range(2)));
      end
      set_ring({4'($urandom_range(15)), 28'h0}, $urandom_range(40, 200));
      set_watermarks(low, low + $urandom_range(10, 60));
      set_retry_limit($urandom_range(1, 4));
      env.set_frame_limit($urandom_range(1024, 4096));
      env.reg_write(ADDR_TIMEOUT, 20000);
      random_latency(2, 80);
      env.cold.slverr_per_mille = 20;
      env.cold.decerr_per_mille = 10;
      env.cold.read_slverr_per_mille = 10;
      env.cold.read_decerr_per_mille = 8;
      env.cold.corrupt_per_mille = 20;
      env.source.idle_percent = 10;

      // streams whose frames fault may lose records to the block until a requeue
      foreach (streams[i]) board.blocked_stream[streams[i]] = 1;
      void'(env.cold.fail_frame(6'(streams[0]), 2, RESP_SLVERR, 12));

      traffic_done = 0;
      fork
        reader(streams);
        requeuer(streams);
      join_none
      for (int n = 0; n < 1200; n++) begin
        int unsigned stream = streams[$urandom_range(streams.size() - 1)];
        kz_axis_item item = good(stream, kz_frame::is_ts(modes[stream]) ? 8 : random_length());
        item.gap = $urandom_range(99) < 70 ? 0 : $urandom_range(1, 60);
        while (env.source.queue.size() > 8) env.cycles(4);
        if (n % 300 == 299) migrate_all();
      end
      env.settle();
      traffic_done = 1;
      env.cycles(10000);

      // faults end requeued, with the errors off
      env.cold.slverr_per_mille = 0;
      env.cold.decerr_per_mille = 0;
      env.cold.read_slverr_per_mille = 0;
      env.cold.read_decerr_per_mille = 0;
      env.cold.corrupt_per_mille = 0;
      foreach (env.cold.tracker.attempts[i]) begin
        kz_cold_attempt attempt = env.cold.tracker.attempts[i];
        bit [63:0] entry;
        if (attempt.state != ATTEMPT_FAULTED) continue;
        env.dir_entry(attempt.stream, attempt.seq, entry);
        if (entry_holds(entry, attempt.seq) && entry[2:0] == MODEL_FAULTED)
          requeue(attempt.stream, attempt.seq);
      end
      board.final_check();

      // the expected evictions hold only while no commit retired a COLD frame
      foreach (streams[i]) begin
        bit [31:0] status;
        env.stream_status(streams[i], status);
        tb_check(status[21:8] <= SLOTS, $sformatf(
                 "stream %0d opened %0d frames, so commits may have retired COLD frames",
                 streams[i], status[21:8]));
      end
    endtask
  endclass

  // TIER TEST SELECTION
  function automatic kz_test create_tier_test(string name, kz_env env);
    kz_test_migrate_basic migrate_basic;
    kz_test_urgent_migration urgent_migration;
    kz_test_migrate_drain migrate_drain;
    kz_test_migrate_bursts migrate_bursts;
    kz_test_migrate_retry migrate_retry;
    kz_test_migrate_fault migrate_fault;
    kz_test_migrate_read_slverr migrate_read_slverr;
    kz_test_migrate_read_resume migrate_read_resume;
    kz_test_fault_after_open fault_after_open;
    kz_test_slow_stream slow_stream;
    kz_test_eviction eviction;
    kz_test_fault_one_stream fault_one_stream;
    kz_test_reset_migration reset_migration;
    kz_test_tiering_random tiering_random;
    case (name)
      "migrate_basic": begin
        migrate_basic = new(name, env);
        return migrate_basic;
      end
      "urgent_migration": begin
        urgent_migration = new(name, env);
        return urgent_migration;
      end
      "migrate_drain": begin
        migrate_drain = new(name, env);
        return migrate_drain;
      end
      "migrate_bursts": begin
        migrate_bursts = new(name, env);
        return migrate_bursts;
      end
      "migrate_retry": begin
        migrate_retry = new(name, env);
        return migrate_retry;
      end
      "migrate_fault": begin
        migrate_fault = new(name, env);
        return migrate_fault;
      end
      "migrate_read_slverr": begin
        migrate_read_slverr = new(name, env);
        return migrate_read_slverr;
      end
      "migrate_read_resume": begin
        migrate_read_resume = new(name, env);
        return migrate_read_resume;
      end
      "fault_after_open": begin
        fault_after_open = new(name, env);
        return fault_after_open;
      end
      "slow_stream": begin
        slow_stream = new(name, env);
        return slow_stream;
      end
      "eviction": begin
        eviction = new(name, env);
        return eviction;
      end
      "fault_one_stream": begin
        fault_one_stream = new(name, env);
        return fault_one_stream;
      end
      "reset_migration": begin
        reset_migration = new(name, env);
        return reset_migration;
      end
      "tiering_random": begin
        tiering_random = new(name, env);
        return tiering_random;
      end
      default: begin
        // further seeds of the random test run under names that extend its own
        if (name.len() > 14 && name.substr(0, 14) == "tiering_random_") begin
          tiering_random = new(name, env);
          return tiering_random;
        end
        return null;
      end
    endcase
  endfunction
