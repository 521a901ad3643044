  // DECODE TESTS

  typedef enum int unsigned {
    TS_RANDOM,  // random timestamps and values, the longest codes
    TS_SENSOR,  // a fixed period with jitter and a slowly moving value
    TS_TEXT,  // 8-byte pieces of text-like log lines
    TS_REPEAT  // residuals and value steps in a short cycle, so that long codes repeat
  } kz_ts_kind_e;

  // Records of one time-series stream
  class kz_ts_source;
    int unsigned stream;
    kz_model_mode_e mode;
    bit [1:0] window;
    kz_ts_kind_e kind;
    kz_rng rng;
    kz_sensor_gen sensor;
    kz_text_gen text;
    kz_ts_planner planner;
    byte unsigned pending[$];
    bit [31:0] residuals[$];
    bit [31:0] steps[$];
    int unsigned count;

    // `per_frame` is the records a frame holds at the FRAME_LIMIT in force, which the planner of
    // repeating codes needs to know where frames open
    function new(int unsigned stream, kz_model_mode_e mode, bit [1:0] window, kz_ts_kind_e kind,
                 int unsigned seed, int unsigned per_frame = 512);
      int unsigned widths[3] = '{8, 11, 16};
      this.stream = stream;
      this.mode = mode;
      this.window = window;
      this.kind = kind;
      rng = new(seed);
      sensor = new(seed + 1, stream, rng.range(1, 100_000), rng.next());
      text = new(seed + 2, stream, rng.next());
      planner = new(stream, per_frame, rng.next());
      repeat (rng.range(2, 4)) begin
        int unsigned width = widths[rng.below(3)];
        bit [31:0] magnitude = rng.range(1 << (width - 2), (1 << (width - 1)) - 1);
        residuals.push_back(rng.chance(500) ? magnitude : -magnitude);
        magnitude = rng.range(64, 20_000);
        steps.push_back(rng.chance(500) ? magnitude : -magnitude);
      end
    endfunction

    function kz_record next();
      kz_bytes_t data;
      case (kind)
        TS_RANDOM: return kz_record::make_ts(stream, rng.next(), rng.next());
        TS_SENSOR: return sensor.next();
        TS_REPEAT: begin
          int unsigned phase = count % residuals.size();
          bit [31:0] residual = residuals[phase];
          count++;
          if (rng.chance(30)) residual = rng.range(0, 200) - 100;
          return planner.next(residual, steps[phase]);
        end
        default: begin
          while (pending.size() < MODEL_TS_RECORD) begin
            kz_record line = text.next();
            foreach (line.data[i]) pending.push_back(line.data[i]);
          end
          for (int i = 0; i < int'(MODEL_TS_RECORD); i++) data.push_back(pending.pop_front());
          return kz_record::make(stream, data);
        end
      endcase
    endfunction

    function string name();
      return $sformatf("stream %0d %s window %0d %s", stream, mode.name(), 128 << window,
                       kind.name());
    endfunction
  endclass

  // READ PLANS AND CHECKS
  // Burst plans over committed frames, checked byte for byte and response for response against the
  // model frame that the frame monitor built at the commit
  class kz_decode_reads;
    kz_env env;
    kz_rng rng;

    // cases reached
    int unsigned random_bursts;
    int unsigned narrow_bursts;
    int unsigned unaligned_bursts;
    int unsigned record_end_bursts;
    int unsigned frame_end_bursts;
    int unsigned past_end_bursts;
    int unsigned resumes_mid_record;
    int unsigned resumes_at_record_end;
    int unsigned resumes_in_match;  // inside or at the end of a record that a match helps produce
    int unsigned resumes_after_skip;
    int unsigned error_beats;

    function new(kz_env env, kz_rng rng);
      this.env = env;
      this.rng = rng;
    endfunction

    function kz_frame_seen written(int unsigned stream, bit [13:0] seq);
      kz_frame_seen frame = env.frames.find(stream, seq);
      if (frame == null || frame.model == null) begin
        tb_fail($sformatf("stream %0d frame %0d: no commit seen to read", stream, seq));
        return null;
      end
      return frame;
    endfunction

    // A beat size that `stop` is aligned to, mostly the widest
    function bit [2:0] size_ending_at(int unsigned stop);
      bit [2:0] widest = stop % 4 == 0 ? 2 : (stop % 2 == 0 ? 1 : 0);
      if (widest != 0 && rng.chance(300)) return 3'(rng.below(widest));
      return widest;
    endfunction

    // The INCR burst of `size` over [start, stop), where stop is aligned to the size. A span of
    // more than 256 beats keeps its end and starts later.
    function kz_read_burst span(int unsigned stream, bit [13:0] seq, int unsigned start,
                                int unsigned stop, bit [2:0] size);
      int unsigned bytes = 1 << size;
      int unsigned aligned;
      if (stop - start > 256 * bytes) start = stop - 256 * bytes;
      aligned = (start / bytes) * bytes;
      if (size < 2) narrow_bursts++;
      if (start % bytes != 0) unaligned_bursts++;
      return kz_read_burst::make(read_address(stream, seq, start), 8'((stop - aligned) / bytes - 1),
                                 size);
    endfunction

    function kz_read_burst random_burst(int unsigned stream, bit [13:0] seq, int unsigned raw_len);
      int unsigned draw = rng.below(100);
      bit [2:0] size = draw < 50 ? 2 : (draw < 75 ? 1 : 0);
      int unsigned bytes = 1 << size;
      int unsigned start = rng.chance(100) ? raw_len - 1 + rng.below(12) : rng.below(raw_len);
      int unsigned aligned, most, beats;
      if (start > 4095) start = 4095;
      aligned = (start / bytes) * bytes;
      most = (4096 - aligned) / bytes;
      beats = rng.chance(100) ? rng.range(17, 256) : rng.range(1, 16);
      if (beats > most) beats = most;
      if (size < 2) narrow_bursts++;
      if (start % bytes != 0) unaligned_bursts++;
      random_bursts++;
      return kz_read_burst::make(read_address(stream, seq, start), 8'(beats - 1), size);
    endfunction

    // Bursts that end exactly at a record end and at the frame end, that straddle the end or
    // start past it, and the first and last byte alone
    function void edge_bursts(int unsigned stream, bit [13:0] seq, int unsigned raw_len,
                              ref kz_read_burst bursts[$]);
      int unsigned records = raw_len / MODEL_TS_RECORD;
      int unsigned stop, start, beats;
      bit [2:0] size;
      repeat (3) begin
        stop = MODEL_TS_RECORD * rng.range(1, records);
        start = stop - rng.range(1, stop < 300 ? stop : 300);
        bursts.push_back(span(stream, seq, start, stop, size_ending_at(stop)));
        record_end_bursts++;
      end
      start = raw_len - rng.range(1, raw_len < 600 ? raw_len : 600);
      bursts.push_back(span(stream, seq, start, raw_len, size_ending_at(raw_len)));
      frame_end_bursts++;
      size = 3'(rng.below(3));
      start = rng.chance(500) || raw_len > 4092 ? raw_len - rng.range(1, 6) : raw_len + rng.below(4);
      beats = rng.range(1, 8);
      if (start / (1 << size) * (1 << size) + beats * (1 << size) > 4096)
        beats = (4096 - start / (1 << size) * (1 << size)) / (1 << size);
      bursts.push_back(kz_read_burst::make(read_address(stream, seq, start), 8'(beats - 1), size));
      past_end_bursts++;
      bursts.push_back(kz_read_burst::make(read_address(stream, seq, 0), 0, 0));
      bursts.push_back(kz_read_burst::make(read_address(stream, seq, raw_len - 1), 0, 0));
    endfunction

    // Records whose coded bytes a match token of the TS+LZSS payload covers in part: from the byte
    // that holds the record's first code bit to the byte after its segment, which holds its last
    // bits unless the record ends on a byte boundary
    function void match_records(kz_frame_seen frame, output bit hit[$]);
      kz_ts_state state = new();
      kz_uints_t ends;
      kz_bytes_t coded;
      kz_lzss_token tokens[$];
      int unsigned ts_bits, value_bits;
      int unsigned k = 0;
      hit.delete();
      foreach (frame.model.records[i]) hit.push_back(0);
      if (frame.model.mode != MODEL_TS_LZSS) return;
      state.delta = frame.model.start_delta;
      coded = kz_ts_codec::encode(frame.model.records, state, ends, ts_bits, value_bits);
      lzss_tokens(frame.model.payload, tokens);
      foreach (tokens[t]) begin
        int unsigned first = tokens[t].position;
        int unsigned last = tokens[t].position + tokens[t].length - 1;
        if (tokens[t].distance == 0) continue;
        while (k < hit.size() && ends[k] < first) k++;
        for (int j = k; j < hit.size(); j++) begin
          int unsigned record_first = j == 0 ? 0 : ends[j-1];
          if (record_first > last) break;
          hit[j] = 1;
        end
      end
    endfunction

    // Offsets at which sequential bursts are cut: inside and at the end of records that a match
    // helps produce, and of a few other records
    function kz_uints_t resume_cuts(kz_frame_seen frame, bit hit[$]);
      kz_uints_t cuts;
      cuts = {};
      foreach (hit[k]) begin
        if (!hit[k] && !rng.chance(60)) continue;
        if (!hit[k] && rng.chance(500)) continue;
        if (rng.chance(600)) cuts.push_back(MODEL_TS_RECORD * k + rng.range(1, 7));
        else cuts.push_back(MODEL_TS_RECORD * (k + 1));
      end
      return cuts;
    endfunction

    // Bursts from offset 0 to the frame end, each starting where the one before ended or a few
    // bytes later, so that every one continues the decode. They end at the cuts where a cut is
    // drawn, else after a random length, and the last ends exactly at the frame end.
    function void sequential_plan(int unsigned stream, bit [13:0] seq, int unsigned raw_len,
                                  kz_uints_t cuts, bit hit[$], output kz_read_burst bursts[$]);
      int unsigned cursor = 0, next_cut = 0;
      bursts.delete();
      while (cursor < raw_len) begin
        int unsigned stop, bytes, aligned;
        bit [2:0] size;
        while (next_cut < cuts.size() && cuts[next_cut] <= cursor) next_cut++;
        if (next_cut < cuts.size() && rng.chance(700)) stop = cuts[next_cut];
        else stop = cursor + rng.range(1, rng.chance(150) ? 1200 : 100);
        if (stop > raw_len) stop = raw_len;
        size = size_ending_at(stop);
        bytes = 1 << size;
        aligned = (cursor / bytes) * bytes;
        if (stop - aligned > 256 * bytes) stop = aligned + 256 * bytes;
        if (cursor != 0) begin
          int unsigned record = cursor / MODEL_TS_RECORD;
          if (cursor % MODEL_TS_RECORD != 0) resumes_mid_record++;
          else resumes_at_record_end++;
          if ((cursor % MODEL_TS_RECORD != 0 && record < hit.size() && hit[record]) ||
              (cursor % MODEL_TS_RECORD == 0 && record > 0 && hit[record-1]))
            resumes_in_match++;
        end
        bursts.push_back(span(stream, seq, cursor, stop, size));
        cursor = stop;
        if (cursor < raw_len && rng.chance(40)) begin
          cursor += rng.range(1, 6);
          resumes_after_skip++;
          if (cursor >= raw_len) cursor = raw_len - 1;
        end
      end
    endfunction

    // A frame's sequential plan with cuts at its match records
    function void frame_plan(kz_frame_seen frame, output kz_read_burst bursts[$]);
      bit hit[$];
      match_records(frame, hit);
      sequential_plan(frame.model.stream, frame.model.seq, frame.model.data.size(),
                      resume_cuts(frame, hit), hit, bursts);
    endfunction

    // Every beat of the bursts against the frame's bytes and raw length
    function void check(kz_frame_seen frame, kz_read_burst bursts[$]);
      kz_bytes_t content;
      bit have[$];
      if (frame == null || frame.model == null) return;
      content = frame.model.data;
      foreach (bursts[i]) begin
        env.check_burst(bursts[i], 1, content.size(), content, have, 1);
        for (int beat = 0; beat < bursts[i].resp.size(); beat++)
          error_beats += bursts[i].resp[beat] != RESP_OKAY;
      end
    endfunction

    // R channel backpressure and AR spacing for the next reads
    function void random_host();
      env.host.max_outstanding = rng.range(1, 4);
      env.host.rready_percent = rng.chance(200) ? rng.range(3, 20) : rng.range(30, 100);
      env.host.ar_gap_max = rng.below(4);
    endfunction

    // Random, edge and sequential bursts of one frame, issued in random order
    task stress_frame(kz_frame_seen frame);
      kz_read_burst bursts[$], plan[$];
      int unsigned stream, raw_len;
      bit [13:0] seq;
      if (frame == null || frame.model == null) return;
      stream = frame.model.stream;
      seq = frame.model.seq;
      raw_len = frame.model.data.size();
      repeat (16) bursts.push_back(random_burst(stream, seq, raw_len));
      edge_bursts(stream, seq, raw_len, bursts);
      bursts.shuffle();
      random_host();
      env.issue_and_wait(bursts);
      check(frame, bursts);

      // then front to back, resuming inside records and matches
      frame_plan(frame, plan);
      random_host();
      env.issue_and_wait(plan);
      check(frame, plan);
    endtask

    // Sequential plans of several frames merged in random order, each frame's own order kept
    task interleave(kz_frame_seen frames[$]);
      kz_read_burst plans[$][$];
      kz_read_burst merged[$];
      int unsigned owner[$];
      int unsigned next[$];
      int unsigned left = 0;
      foreach (frames[i]) begin
        kz_read_burst plan[$];
        frame_plan(frames[i], plan);
        plans.push_back(plan);
        next.push_back(0);
        left += plan.size();
      end
      while (left != 0) begin
        int unsigned pick = rng.below(frames.size());
        if (next[pick] >= plans[pick].size()) continue;
        merged.push_back(plans[pick][next[pick]]);
        owner.push_back(pick);
        next[pick]++;
        left--;
      end
      random_host();
      env.issue_and_wait(merged);
      foreach (frames[i]) check(frames[i], plans[i]);
    endtask

    function string summary();
      return $sformatf(
          "%0d random bursts, %0d narrow, %0d unaligned, %0d ending at a record end, %0d at the frame end, %0d past the end, %0d SLVERR beats; resumes: %0d inside a record, %0d at a record end, %0d at a match record, %0d after a skip",
          random_bursts,
          narrow_bursts,
          unaligned_bursts,
          record_end_bursts,
          frame_end_bursts,
          past_end_bursts,
          error_beats,
          resumes_mid_record,
          resumes_at_record_end,
          resumes_in_match,
          resumes_after_skip
      );
    endfunction

    // Every case of the random and edge bursts drawn at least once
    function void expect_offsets(string what);
      tb_check(narrow_bursts != 0 && unaligned_bursts != 0, $sformatf(
               "%s: no narrow or no unaligned burst", what));
      tb_check(record_end_bursts != 0 && frame_end_bursts != 0 && past_end_bursts != 0, $sformatf(
               "%s: no burst ending at a record end, at the frame end or past it", what));
      tb_check(error_beats != 0, $sformatf("%s: no SLVERR beat past the end", what));
    endfunction

    // Every kind of resume drawn at least once
    function void expect_resumes(string what, bit with_matches);
      tb_check(resumes_mid_record != 0 && resumes_at_record_end != 0 && resumes_after_skip != 0,
               $sformatf("%s: no burst resuming inside a record, at a record end or after a skip",
                         what));
      if (with_matches)
        tb_check(resumes_in_match != 0, $sformatf("%s: no burst resuming at a match record", what));
      tb_note({what, ": ", summary()});
    endfunction
  endclass

  // BASE OF THE DECODE TESTS
  class kz_decode_test extends kz_mode_test;
    kz_ts_source sources[$];
    kz_decode_reads reads;

    function new(string name, kz_env env);
      super.new(name, env);
      reads = new(env, rng);
    endfunction

    function kz_ts_source add_source(int unsigned stream, kz_model_mode_e mode, bit [1:0] window,
                                     kz_ts_kind_e kind);
      kz_ts_source source = new(stream, mode, window, kind, rng.next(),
                                env.frame_limit / MODEL_TS_RECORD);
      sources.push_back(source);
      return source;
    endfunction

    task configure_sources();
      foreach (sources[i]) env.set_mode(sources[i].stream, 1, sources[i].mode, sources[i].window);
    endtask

    // Each source's count of records, the streams drawn at random, then every frame closed
    task send_counts(int unsigned counts[$]);
      int unsigned left = 0;
      foreach (counts[i]) left += counts[i];
      while (left != 0) begin
        int unsigned pick = rng.below(sources.size());
        if (counts[pick] == 0) continue;
        void'(send(sources[pick].next()));
        counts[pick]--;
        left--;
        while (env.source.queue.size() > 16) env.cycles(4);
      end
      env.close_all();
    endtask

    // Committed frames of the sources that matched the model
    function void good_frames_of(kz_ts_source chosen[$], output kz_frame_seen found[$]);
      found.delete();
      foreach (chosen[i])
        for (int f = 0; f < env.frames.frames[chosen[i].stream].size(); f++) begin
          kz_frame_seen frame = env.frames.frames[chosen[i].stream][f];
          if (frame.model != null && frame.good) found.push_back(frame);
        end
      foreach (chosen[i]) expect_frames(chosen[i].stream, chosen[i].mode, name);
    endfunction

    // A fresh block for the next round, with the hot tier empty
    task next_round();
      sources.delete();
      env.reset_block();
      env.wait_init_done();
    endtask
  endclass

  // rate_decode_random: sequential 1 KiB bursts over hot LZSS, TS and TS+LZSS frames of records
  // with random timestamps and values, whose codes are longer than the records
  class kz_test_rate_decode_random extends kz_decode_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      kz_model_mode_e modes[3] = '{MODEL_LZSS, MODEL_TS, MODEL_TS_LZSS};
      int unsigned frames = 2;
      int unsigned per_frame = 4096 / MODEL_TS_RECORD;
      env.set_frame_limit(4096);
      foreach (modes[m]) void'(add_source(m + 1, modes[m], 2, TS_RANDOM));
      configure_sources();

      // two full frames each, and a record that closes the second by the limit
      foreach (sources[m]) begin
        repeat (frames * per_frame + 1) void'(send(sources[m].next()));
        while (env.source.queue.size() > 16) env.cycles(4);
      end
      env.close_all();

      // Cycles are counted from the clock edge of the first burst's AR handshake (ARVALID and
      // ARREADY high) to the edge of the last burst's RLAST beat handshake (RVALID, RREADY and
      // RLAST high), with RREADY held high, four bursts outstanding and no gap between ARs.
      foreach (modes[m]) begin
        int unsigned stream = m + 1;
        kz_read_burst bursts[$];
        longint unsigned start, stop;
        int unsigned bytes = 0, coded = 0;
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
        foreach (bursts[i]) bytes += 4 * bursts[i].beats();
        for (int f = 0; f < int'(frames); f++) begin
          kz_frame_seen frame = reads.written(stream, f);
          if (frame == null) continue;
          coded += frame.model.payload.size();
          reads.check(frame, '{bursts[4*f], bursts[4*f+1], bursts[4*f+2], bursts[4*f+3]});
        end
        rate = real'(bytes) / real'(stop - start);
        $display(
            "RATE decode random %s: %0d bytes in %0d cycles, %0.3f bytes per cycle (target %0.2f), payload %0d bytes, %s",
            modes[m].name(), bytes, stop - start, rate, RATE_TARGET, coded, "measured by make test");
        tb_check(rate >= RATE_TARGET, $sformatf("decode rate of random records %s %0.3f below %0.2f",
                                                modes[m].name(), rate, RATE_TARGET));
        expect_frames(stream, modes[m], name);
      end
      env.final_check(READ_SEQUENTIAL);
    endtask
  endclass

  // ts_read_offsets: TS and TS+LZSS frames of random, sensor and text-like records at every
  // window, read at random offsets and lengths, with narrow and unaligned bursts, bursts that end
  // at a record end, at the frame end and past it, and R channel backpressure
  class kz_test_ts_read_offsets extends kz_decode_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned limits[3] = '{4096, 2048, 1000};
      limits.shuffle();
      for (int w = 0; w < 3; w++) begin
        kz_frame_seen frames[$];
        int unsigned counts[$];
        int unsigned per_frame = limits[w] / MODEL_TS_RECORD;
        if (w != 0) next_round();
        env.set_frame_limit(limits[w]);
        for (int kind = 0; kind < 3; kind++) begin
          void'(add_source(2 * kind + 1, MODEL_TS, 2'(w), kz_ts_kind_e'(kind)));
          void'(add_source(2 * kind + 2, MODEL_TS_LZSS, 2'(w), kz_ts_kind_e'(kind)));
        end
        void'(add_source(7, MODEL_TS, 2'(w), TS_REPEAT));
        void'(add_source(8, MODEL_TS_LZSS, 2'(w), TS_REPEAT));
        configure_sources();
        foreach (sources[i]) counts.push_back(per_frame + rng.range(1, per_frame / 2));
        send_counts(counts);
        good_frames_of(sources, frames);
        tb_note($sformatf("window %0d, FRAME_LIMIT %0d: reading %0d frames", 128 << w, limits[w],
                          frames.size()));
        foreach (frames[i]) reads.stress_frame(frames[i]);
        env.final_check(READ_RANDOM);
      end
      reads.expect_offsets(name);
      reads.expect_resumes(name, 1);
    endtask
  endclass

  // ts_read_resume_match: sequential bursts over TS and TS+LZSS frames that resume inside records and
  // at records that a match helps produce, with skips forward, narrow beats and backpressure
  class kz_test_ts_read_resume_match extends kz_decode_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned limits[2] = '{2048, 4096};
      foreach (limits[round]) begin
        kz_frame_seen frames[$];
        int unsigned counts[$];
        int unsigned per_frame = limits[round] / MODEL_TS_RECORD;
        if (round != 0) next_round();
        env.set_frame_limit(limits[round]);
        for (int w = 0; w < 3; w++) begin
          void'(add_source(10 + w, MODEL_TS_LZSS, 2'(w), TS_SENSOR));
          void'(add_source(14 + w, MODEL_TS_LZSS, 2'(w), TS_REPEAT));
          void'(add_source(20 + w, MODEL_TS_LZSS, 2'(w), round == 0 ? TS_TEXT : TS_RANDOM));
          if (round == 0) void'(add_source(30 + w, MODEL_TS, 2'(w), kz_ts_kind_e'(w)));
        end
        configure_sources();
        foreach (sources[i])
          counts.push_back(per_frame + rng.range(1, per_frame / 2));
        send_counts(counts);
        good_frames_of(sources, frames);
        tb_note($sformatf("FRAME_LIMIT %0d: %0d frames", limits[round], frames.size()));

        // each frame twice, front to back
        repeat (2)
          foreach (frames[i]) begin
            kz_read_burst plan[$];
            reads.frame_plan(frames[i], plan);
            reads.random_host();
            env.issue_and_wait(plan);
            reads.check(frames[i], plan);
          end
        env.final_check(READ_SEQUENTIAL);
      end
      reads.expect_resumes(name, 1);
    endtask
  endclass

  // ts_read_interleave: sequential bursts over TS and TS+LZSS frames of several streams, merged in
  // random AR order, and the two frames of one stream merged
  class kz_test_ts_read_interleave extends kz_decode_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      kz_frame_seen frames[$];
      int unsigned counts[$];
      int unsigned per_frame = 2048 / MODEL_TS_RECORD;
      env.set_frame_limit(2048);
      for (int w = 0; w < 3; w++) begin
        void'(add_source(40 + w, MODEL_TS_LZSS, 2'(w), w == 1 ? TS_SENSOR : TS_REPEAT));
        void'(add_source(44 + w, MODEL_TS_LZSS, 2'(w), TS_RANDOM));
        void'(add_source(48 + w, MODEL_TS, 2'(w), w == 2 ? TS_SENSOR : TS_TEXT));
      end
      configure_sources();
      foreach (sources[i]) counts.push_back(per_frame + rng.range(1, per_frame / 2));
      send_counts(counts);
      good_frames_of(sources, frames);

      // two to five frames of different streams at a time
      repeat (10) begin
        kz_frame_seen picked[$];
        kz_frame_seen shuffled[$] = frames;
        bit taken[int unsigned];
        shuffled.shuffle();
        foreach (shuffled[i]) begin
          if (taken.exists(shuffled[i].model.stream)) continue;
          taken[shuffled[i].model.stream] = 1;
          picked.push_back(shuffled[i]);
          if (picked.size() == rng.range(2, 5)) break;
        end
        reads.interleave(picked);
      end

      // the frames of one stream
      foreach (sources[i]) begin
        kz_frame_seen own[$];
        foreach (frames[f]) if (frames[f].model.stream == sources[i].stream) own.push_back(frames[f]);
        if (own.size() >= 2) reads.interleave(own);
      end
      env.final_check(READ_RANDOM);
      reads.expect_resumes(name, 1);
    endtask
  endclass

  // ts_read_cold: TS and TS+LZSS frames at every window made COLD by MIGRATE_ALL, then read at
  // random offsets, front to back with resumes, and three frames interleaved, which is more than
  // the staging buffers hold
  class kz_test_ts_read_cold extends kz_cold_test;
    kz_decode_reads reads;
    kz_ts_source sources[$];

    function new(string name, kz_env env);
      super.new(name, env);
      reads = new(env, rng);
    endfunction

    virtual task body();
      kz_frame_seen frames[$];
      int unsigned counts[$];
      int unsigned left = 0;
      int unsigned per_frame = 1536 / MODEL_TS_RECORD;
      set_ring(32'h2000_0000, 1024);
      set_watermarks(189, 190);
      env.set_frame_limit(1536);
      random_latency(2, 30);
      env.cold.read_latency = 4;
      env.cold.read_latency_max = 60;
      env.cold.ar_delay_max = 3;
      env.cold.ar_ready_percent = 70;
      env.cold.valid_percent = 85;

      for (int w = 0; w < 3; w++) begin
        kz_ts_source source;
        source = new(4 + w, MODEL_TS, 2'(w), kz_ts_kind_e'(w), rng.next(), per_frame);
        sources.push_back(source);
        source = new(8 + w, MODEL_TS_LZSS, 2'(w), kz_ts_kind_e'((w + 1) % 3), rng.next(),
                     per_frame);
        sources.push_back(source);
        source = new(12 + w, MODEL_TS_LZSS, 2'(w), w == 1 ? TS_SENSOR : TS_REPEAT, rng.next(),
                     per_frame);
        sources.push_back(source);
      end
      foreach (sources[i]) begin
        env.set_mode(sources[i].stream, 1, sources[i].mode, sources[i].window);
        counts.push_back(2 * per_frame + rng.range(1, per_frame / 2));
        left += counts[i];
      end
      while (left != 0) begin
        int unsigned pick = rng.below(sources.size());
        if (counts[pick] == 0) continue;
        env.source.send(kz_axis_item::from_record(sources[pick].next()));
        counts[pick]--;
        left--;
        while (env.source.queue.size() > 16) env.cycles(4);
      end
      env.close_all();
      migrate_everything();

      foreach (sources[i])
        for (int f = 0; f < env.frames.frames[sources[i].stream].size(); f++) begin
          kz_frame_seen frame = env.frames.frames[sources[i].stream][f];
          if (frame.model == null || !frame.good) continue;
          expect_entry(frame.model.stream, frame.model.seq, MODEL_COLD, "after MIGRATE_ALL");
          frames.push_back(frame);
        end
      tb_check(frames.size() >= 3 * sources.size(), $sformatf(
               "%0d COLD frames to read, expected at least %0d", frames.size(), 3 * sources.size()));
      wait_reads_idle();

      foreach (frames[i]) reads.stress_frame(frames[i]);
      repeat (4) begin
        kz_frame_seen picked[$];
        kz_frame_seen shuffled[$] = frames;
        shuffled.shuffle();
        for (int i = 0; i < 3; i++) picked.push_back(shuffled[i]);
        reads.interleave(picked);
      end
      reads.expect_offsets(name);
      reads.expect_resumes(name, 1);
      board.final_check();
    endtask
  endclass

  // rate_ts_input: TS+LZSS and TS input at window 512 on 8-byte records, on one stream and with a
  // stream switch every record, for sensor records and for random ones. The requirements set no
  // figure for these modes, and each must not fall below release 1.0's figure on this seed.
  class kz_test_rate_ts_input extends kz_decode_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Frames filled exactly to 4,096 bytes, records round robin over the streams, then one record
    // per stream that closes its last frame by the limit. Bytes are those of the full frames,
    // counted from the cycle of the first beat's handshake to the last commit of those frames, and
    // to the handshake of their last record's last beat.
    task measure(kz_ts_kind_e kind, kz_model_mode_e mode, int unsigned stream_count,
                 int unsigned frames_each, real floor);
      kz_axis_item items[$];
      kz_axis_item last_item;
      int unsigned per_frame = 4096 / MODEL_TS_RECORD;
      int unsigned bytes = 0, base, expected;
      longint unsigned start, commit_stop, port_stop, waited;
      real rate;
      string label = stream_count == 1 ? "one stream" :
          $sformatf("a stream switch every record over %0d streams", stream_count);
      string coding = mode == MODEL_TS ? "TS" : "TS+LZSS window 512";
      env.set_frame_limit(4096);
      for (int s = 0; s < int'(stream_count); s++) void'(add_source(s + 1, mode, 2, kind));
      configure_sources();

      for (int r = 0; r < int'(frames_each * per_frame); r++)
        foreach (sources[s]) begin
          last_item = kz_axis_item::from_record(sources[s].next());
          items.push_back(last_item);
          bytes += MODEL_TS_RECORD;
        end
      foreach (sources[s]) items.push_back(kz_axis_item::from_record(sources[s].next()));

      base = env.frames.commits;
      expected = frames_each * stream_count;
      env.source.clear_stats();
      env.source.idle_percent = 0;
      link_clear();
      link_counting = 1;
      foreach (items[i]) env.source.send(items[i]);
      while (env.source.beats_accepted == 0) env.cycles(1);
      start = env.source.first_accept_cycle;
      waited = 0;
      while (env.frames.commits - base < expected && waited < 400_000) begin
        env.cycles(1);
        waited++;
      end
      commit_stop = env.frames.last_commit_cycle;
      link_counting = 0;
      while (!last_item.done && waited < 400_000) begin
        env.cycles(1);
        waited++;
      end
      port_stop = last_item.last_cycle;
      tb_check(env.frames.commits - base >= expected, $sformatf(
               "%s: %0d of %0d frames committed", label, env.frames.commits - base, expected));
      tb_check(last_item.done, $sformatf("%s: the last record of the full frames was not taken",
                                         label));
      rate = real'(bytes) / real'(commit_stop - start);
      write_figure($sformatf(
                   "RATE ts input %s %s records, %s: %0d bytes, %0.3f bytes per cycle to the last commit (%0d cycles, release 1.0 %0.3f), %0.3f to the last beat (%0d cycles), longest TREADY stall %0d cycles, measured by make test",
                   coding, kind.name(), label, bytes, rate, commit_stop - start, floor,
                   real'(bytes) / real'(port_stop - start), port_stop - start,
                   env.source.max_stall_run));
      tb_check(rate_holds(rate, floor), $sformatf("%s %s records, %s: %0.3f below release 1.0's %0.3f",
                                                  coding, kind.name(), label, rate, floor));
      tb_note($sformatf(
              "%s: over %0d cycles, beats taken and cycles waiting on ingest to time-series encoder %0d %0d, to CAM %0d %0d, to frame builder %0d %0d",
              label, link_cycles, link_moves[0], link_waits[0], link_moves[1], link_waits[1],
              link_moves[2], link_waits[2]));
      env.settle();
      env.final_check(READ_SEQUENTIAL);
      foreach (sources[s]) expect_frames(sources[s].stream, mode, name);
    endtask

    // Release 1.0's figures to the last commit, TS+LZSS first as in its own runs
    virtual task body();
      measure(TS_SENSOR, MODEL_TS_LZSS, 1, 4, 0.997);
      next_round();
      measure(TS_SENSOR, MODEL_TS_LZSS, 8, 1, 0.637);
      next_round();
      measure(TS_RANDOM, MODEL_TS_LZSS, 1, 2, 0.910);
      next_round();
      measure(TS_RANDOM, MODEL_TS_LZSS, 8, 1, 0.300);
      next_round();
      measure(TS_SENSOR, MODEL_TS, 1, 4, 0.998);
      next_round();
      measure(TS_SENSOR, MODEL_TS, 8, 1, 0.996);
      next_round();
      measure(TS_RANDOM, MODEL_TS, 1, 2, 0.910);
      next_round();
      measure(TS_RANDOM, MODEL_TS, 8, 1, 0.743);
    endtask
  endclass

  // rate_decode_cold_ts: sequential 1 KiB bursts over COLD TS and TS+LZSS frames of records with
  // random timestamps and values, with the cold memory's latency of a busy interconnect
  class kz_test_rate_decode_cold_ts extends kz_cold_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      kz_model_mode_e modes[2] = '{MODEL_TS, MODEL_TS_LZSS};
      int unsigned frames = 4;
      int unsigned per_frame = 4096 / MODEL_TS_RECORD;
      set_ring(32'h0E00_0000, 4096);
      set_watermarks(189, 190);
      env.set_frame_limit(4096);
      random_latency(2, 20);
      env.cold.read_latency = 30;
      env.cold.read_latency_max = 50;
      env.cold.ar_ready_percent = 90;
      env.cold.valid_percent = 95;

      foreach (modes[m]) begin
        int unsigned stream = 50 + m;
        kz_ts_source source = new(stream, modes[m], 2, TS_RANDOM, rng.next());
        kz_read_burst bursts[$];
        longint unsigned start, stop;
        int unsigned total = 0;
        real rate;
        env.set_mode(stream, 1, modes[m], 2);
        repeat (frames * per_frame + 1) begin
          env.source.send(kz_axis_item::from_record(source.next()));
          while (env.source.queue.size() > 16) env.cycles(8);
        end
        env.close_all();
        migrate_everything();
        for (int f = 0; f < int'(frames); f++) expect_entry(stream, f, MODEL_COLD, "before reads");
        wait_reads_idle();

        // cycles from the first AR handshake to the last RLAST handshake, RREADY held high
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
            "RATE decode cold random %s: %0d bytes in %0d cycles, %0.3f bytes per cycle (target %0.2f), %s",
            modes[m].name(), total, stop - start, rate, RATE_TARGET, "measured by make test");
        tb_check(rate >= RATE_TARGET, $sformatf("cold decode rate of random records %s %0.3f below %0.2f",
                                                modes[m].name(), rate, RATE_TARGET));
        for (int f = 0; f < int'(frames); f++) begin
          kz_bytes_t content = content_of(stream, f);
          bit have[$];
          for (int b = 0; b < 4; b++)
            env.check_burst(bursts[4*f+b], 1, content.size(), content, have, 1);
        end
      end
      board.final_check();
    endtask
  endclass

  // DECODE TEST SELECTION
  function automatic kz_test create_decode_test(string name, kz_env env);
    kz_test_rate_decode_random rate_decode_random;
    kz_test_ts_read_offsets ts_read_offsets;
    kz_test_ts_read_resume_match ts_read_resume_match;
    kz_test_ts_read_interleave ts_read_interleave;
    kz_test_ts_read_cold ts_read_cold;
    kz_test_rate_ts_input rate_ts_input;
    kz_test_rate_decode_cold_ts rate_decode_cold_ts;
    case (name)
      "rate_decode_random": begin
        rate_decode_random = new(name, env);
        return rate_decode_random;
      end
      "ts_read_offsets": begin
        ts_read_offsets = new(name, env);
        return ts_read_offsets;
      end
      "ts_read_resume_match": begin
        ts_read_resume_match = new(name, env);
        return ts_read_resume_match;
      end
      "ts_read_interleave": begin
        ts_read_interleave = new(name, env);
        return ts_read_interleave;
      end
      "ts_read_cold": begin
        ts_read_cold = new(name, env);
        return ts_read_cold;
      end
      "rate_ts_input": begin
        rate_ts_input = new(name, env);
        return rate_ts_input;
      end
      "rate_decode_cold_ts": begin
        rate_decode_cold_ts = new(name, env);
        return rate_decode_cold_ts;
      end
      default: return null;
    endcase
  endfunction
