  // INPUT RATE AND CLOSES AT TWO BYTES A CYCLE

  // rate_sweep: RAW and LZSS input at window 512 over records of 4 to 256 bytes, on one stream and
  // with a stream switch every record. RAW must not fall below release 1.0's figures on this seed.
  // The requirements set no LZSS figure at these lengths, so those figures are printed only.
  class kz_test_rate_sweep extends kz_test_rate_lzss;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned lengths[6] = '{4, 8, 16, 32, 80, 256};
      real raw_floors[2][6] = '{
          '{0.996, 0.996, 0.996, 0.995, 0.994, 0.988},  // one stream
          '{0.661, 0.793, 0.988, 0.987, 0.986, 0.981}  // a stream switch every record
      };
      kz_model_mode_e modes[2] = '{MODEL_RAW, MODEL_LZSS};
      int unsigned switching[$] = '{1, 2, 3, 4, 5, 6, 7, 8};
      bit fresh = 1;
      real rate;
      watchdog_cycles = tb_cycle + 3_000_000;

      foreach (modes[m])
        foreach (lengths[l]) begin
          // a fresh block for every run, so that the hot tier never fills
          for (int spread = 0; spread < 2; spread++) begin
            real floor = raw_floors[spread][l];
            string label = spread == 0 ? $sformatf("one stream, %0d-byte records", lengths[l]) :
                $sformatf("stream switch every %0d-byte record", lengths[l]);
            string goal = modes[m] == MODEL_RAW ? $sformatf(" (release 1.0 %0.3f)", floor) : "";
            if (!fresh) begin
              env.reset_block();
              env.wait_init_done();
            end
            fresh = 0;
            if (spread == 0) measure(label, modes[m], '{0}, lengths[l], 4096, 2, goal, rate);
            else measure(label, modes[m], switching, lengths[l], 1024, 1, goal, rate);
            if (modes[m] == MODEL_RAW)
              tb_check(rate_holds(rate, floor), $sformatf(
                       "RAW rate %s %0.3f below release 1.0's %0.3f", label, rate, floor));
            env.final_check(READ_SEQUENTIAL);
            if (spread == 0) expect_frames(0, modes[m], name);
            else foreach (switching[i]) expect_frames(switching[i], modes[m], name);
          end
        end
    endtask
  endclass

  // closes_in_traffic: limit closes and age closes while the record port takes RAW and LZSS
  // records back to back. Two streams carry the traffic and two others get one record every few
  // timeouts, so each of their frames closes by age between two records. The traffic streams stay
  // below 16 frames each, because a 17th would retire the first before it is read back.
  class kz_test_closes_in_traffic extends kz_mode_test;
    localparam int unsigned TIMEOUT = 1200;
    localparam int unsigned LIMIT = 1024;
    localparam int unsigned TRAFFIC_BYTES = 24576;
    localparam int unsigned DRAIN = 2 * BUFFER_CHUNKS * CHUNK_BYTES;  // a full buffer at 0.5 B/cycle

    // Records of a quiet stream are taken far enough apart that the first is dispatched, aged and
    // closed before the second is dispatched, whatever the buffer holds in front of either.
    localparam int unsigned AGED_SPACING = DRAIN + 2 * TIMEOUT + CLOSE_SLACK + 500;

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Commit cycle of the frame that holds a stream's record, 0 if none does
    function longint unsigned commit_of(int unsigned stream, int unsigned record,
                                        output kz_frame_seen holder);
      holder = null;
      foreach (env.frames.frames[stream][f]) begin
        kz_frame_seen frame = env.frames.frames[stream][f];
        if (frame.model != null && record >= frame.first_record &&
            record < frame.first_record + frame.record_count) begin
          holder = frame;
          return frame.cycle;
        end
      end
      return 0;
    endfunction

    virtual task body();
      kz_mode_stream heavy[$], aged[$];
      kz_axis_item aged_items[2][$];
      kz_axis_item last_heavy;
      int unsigned traffic = 0;
      longint unsigned next_aged;
      longint unsigned traffic_start, traffic_stop;
      int unsigned age_closes = 0, limit_closes[2] = '{0, 0};

      heavy.push_back(add_stream(1, MODEL_LZSS, 2, 0));
      heavy.push_back(add_stream(2, MODEL_RAW, 2, 0));
      aged.push_back(add_stream(10, MODEL_LZSS, 0, 0));
      aged.push_back(add_stream(11, MODEL_TS_LZSS, 2, 0));
      configure();
      env.set_frame_limit(LIMIT);
      env.reg_write(ADDR_TIMEOUT, TIMEOUT);

      // traffic round robin, an aged record of each stream every AGED_SPACING bytes
      env.source.clear_stats();
      env.source.idle_percent = 0;
      next_aged = tb_cycle + 1000;
      while (traffic < TRAFFIC_BYTES) begin
        foreach (heavy[i]) begin
          kz_record record = heavy[i].next();
          last_heavy = send(record);
          traffic += record.length();
        end
        if (tb_cycle >= next_aged) begin
          foreach (aged[i]) aged_items[i].push_back(send(aged[i].next()));
          next_aged = tb_cycle + AGED_SPACING;
        end
        while (env.source.queue.size() > 8) env.cycles(4);
      end
      env.wait_source_idle();
      traffic_start = env.source.first_accept_cycle;
      traffic_stop = last_heavy.last_cycle;
      env.settle();
      env.cycles(2 * TIMEOUT + CLOSE_SLACK);

      // every aged record alone in a frame that closed by age
      foreach (aged[i])
        foreach (aged_items[i][k]) begin
          kz_axis_item item = aged_items[i][k];
          kz_frame_seen holder;
          longint unsigned commit = commit_of(aged[i].stream, k, holder);
          string what = $sformatf("stream %0d record %0d (taken at cycle %0d)", aged[i].stream, k,
                                  item.first_cycle);
          if (commit == 0) begin
            tb_fail($sformatf("%s: in no committed frame", what));
            continue;
          end
          tb_check(holder.record_count == 1, $sformatf(
                   "%s: its frame holds %0d records, the age timeout should have closed it alone",
                   what, holder.record_count));
          tb_check(commit >= item.first_cycle + TIMEOUT, $sformatf(
                   "%s: committed at cycle %0d, before the timeout of %0d cycles could close it",
                   what, commit, TIMEOUT));
          tb_check(commit <= item.last_cycle + DRAIN + 2 * TIMEOUT + CLOSE_SLACK, $sformatf(
                   "%s: committed at cycle %0d, later than the buffer's drain and two timeouts",
                   what, commit));
          if (commit > traffic_start && commit < traffic_stop) age_closes++;
        end

      // limit closes of the traffic streams while records still came
      foreach (heavy[i])
        foreach (env.frames.frames[heavy[i].stream][f]) begin
          kz_frame_seen frame = env.frames.frames[heavy[i].stream][f];
          int unsigned next;
          if (frame.model == null) continue;
          next = frame.first_record + frame.record_count;
          if (next < env.sb.expected[heavy[i].stream].size() && frame.cycle < traffic_stop &&
              frame.model.raw_length() + env.sb.expected[heavy[i].stream][next].length() > LIMIT)
            limit_closes[i]++;
        end
      write_figure($sformatf(
                   "closes during traffic from cycle %0d to %0d: %0d age closes of the quiet streams, limit closes %0d LZSS and %0d RAW, measured by make test",
                   traffic_start, traffic_stop, age_closes, limit_closes[0], limit_closes[1]));
      tb_check(age_closes != 0, "no age close of a quiet stream committed during the traffic");
      foreach (heavy[i])
        tb_check(limit_closes[i] != 0, $sformatf(
                 "no limit close of stream %0d committed during the traffic", heavy[i].stream));

      env.final_check(READ_SEQUENTIAL);
      foreach (streams[i]) expect_frames(streams[i].stream, streams[i].mode, name);
    endtask
  endclass

  // lzss_lanes: records laid out so that each two-lane case of the CAM falls once with its
  // deciding byte in lane 0 and once in lane 1, at every window, through the whole encode path.
  // The frames are checked against the model as in every test, and each case is counted from the
  // model's tokens of the frames that matched, so the test fails when the layout missed a case.
  class kz_test_lzss_lanes extends kz_test_lzss_matches;
    int unsigned reached[string];

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    function void count(string what, int unsigned lane);
      string key = $sformatf("%s, lane %0d", what, lane);
      if (!reached.exists(key)) reached[key] = 0;
      reached[key]++;
    endfunction

    // One frame byte sequence cut into records of at most 100 bytes
    function void send_chunks(int unsigned stream, kz_bytes_t data);
      int unsigned offset = 0;
      while (offset < data.size()) begin
        int unsigned count = data.size() - offset;
        if (count > 100) count = 100;
        if (data.size() - offset - count < MODEL_MIN_RECORD) count = data.size() - offset;
        void'(send(kz_record::make(stream, slice(data, offset, count))));
        offset += count;
      end
    endfunction

    task send_cases(int unsigned stream, int unsigned window);
      bit seen[int unsigned];
      kz_bytes_t letters, prefix, data;
      kz_bytes_t records[$];
      kz_bytes_t dr17 = '{8'h51, 8'h41, 8'h78, 8'h41, 8'h42, 8'h43, 8'h51, 8'h41, 8'h42, 8'h43};
      for (int shift = 0; shift < 2; shift++) begin
        prefix.delete();
        if (shift != 0) prefix.push_back(8'h01);

        // DR-17: a 2-byte failure whose restart at p-1 is a 3-byte match at the record end
        records.delete();
        records.push_back({prefix, dr17});
        frame_case(stream, records);

        // distance 1 from the frame start, 34-byte stops, odd and even record lengths
        records.delete();
        records.push_back({prefix, run_of(8'h41, 40)});
        records.push_back(run_of(8'h41, 35 + shift));
        records.push_back({prefix, run_of(8'h42, 5), run_of(8'h41, 36)});
        frame_case(stream, records);

        // 2-byte failures whose restart at p-1 matches, fails, or is cut by the record end
        seen.delete();
        letters = unique_bytes(24, seen);
        records.delete();
        records.push_back({slice(letters, 0, 10), letters[1], slice(letters, 5, 4), letters[20]});
        records.push_back({prefix, letters[0], letters[1], slice(letters, 5, 4), letters[21]});
        records.push_back({prefix, letters[0], letters[1], letters[22], letters[23], letters[3]});
        records.push_back({prefix, letters[2], letters[3], letters[12], letters[3], letters[4],
                           letters[5]});
        records.push_back({prefix, letters[2], letters[3], letters[12], letters[3], letters[4]});
        frame_case(stream, records);

        // distance W, crossing bank boundaries and the window end
        seen.delete();
        letters = unique_bytes(window, seen);
        data = {prefix, letters, slice(letters, 0, 40), letters, slice(letters, 0, 9)};
        send_chunks(stream, data);
        env.settle();
        env.flush_stream(stream);
        env.settle();
      end
    endtask

    // Record or segment start and end around a position
    function void bounds(kz_uints_t ends, int unsigned size, int unsigned position,
                         output int unsigned first, output int unsigned last);
      first = 0;
      last  = size;
      foreach (ends[e]) begin
        if (ends[e] > position) begin
          last = ends[e];
          return;
        end
        first = ends[e];
      end
    endfunction

    // Cases of one frame, from its tokens over the LZSS input bytes
    function void tally(kz_frame model, kz_bytes_t data, kz_uints_t ends, string boundary);
      kz_lzss_token tokens[$];
      int unsigned window = kz_frame::window_bytes(model.window);
      lzss_tokens(model.payload, tokens);
      foreach (tokens[t]) begin
        kz_lzss_token token = tokens[t];
        int unsigned first, last, stop, end_lane, start_lane;
        if (token.distance == 0) continue;
        stop = token.position + token.length;
        bounds(ends, data.size(), token.position, first, last);
        end_lane = (stop - 1 - first) % 2;
        start_lane = (token.position - first) % 2;
        count("match end", end_lane);
        if (token.length == MODEL_MATCH_MAX) count("34-byte stop", end_lane);
        if (token.distance == 1) count("distance 1 from its first byte", start_lane);
        if (token.distance == window) count($sformatf("distance %0d", window), start_lane);
        if (stop == last && stop < data.size() && token.length < MODEL_MATCH_MAX &&
            data[stop] == data[stop-token.distance])
          count({"match cut at a ", boundary, " end"}, end_lane);

        // a literal before it whose 2-byte match failed on the byte after it
        if (t > 0 && tokens[t-1].distance == 0 && token.position > first &&
            token.position + 1 < last) begin
          int unsigned q = token.position - 1;
          bit pair = 0;
          for (int j = 0; j < int'(q) && !pair; j++)
            pair = data[j] == data[q] && data[j+1] == data[q+1] && data[j+2] != data[q+2] &&
                q - j <= window;
          if (pair) begin
            count("2-byte failure then a match from p-1", (q + 2 - first) % 2);
            if (token.length == MODEL_MATCH_MIN && stop == last)
              count({"restart at p-1 of 3 bytes at the ", boundary, " end"}, end_lane);
          end
        end
      end

      // beats across a bank boundary and across the window end
      for (int position = 0; position + 1 < int'(data.size()); position++) begin
        int unsigned first, last;
        bounds(ends, data.size(), position, first, last);
        if ((position - first) % 2 != 0 || position + 1 >= last) continue;
        if (window > 128 && position % 128 == 127 && (position + 1) % window != 0)
          count($sformatf("beat across a bank boundary at window %0d", window), 0);
        if (position % window == window - 1)
          count($sformatf("beat across the window end at window %0d", window), 0);
      end
    endfunction

    virtual task body();
      int unsigned ts_stream = 30;
      string missing[$];
      string line = "";

      for (int w = 0; w < 3; w++) void'(add_stream(20 + w, MODEL_LZSS, 2'(w), 0));
      void'(add_stream(ts_stream, MODEL_TS_LZSS, 0, 0));
      configure();
      env.set_frame_limit(4096);

      for (int w = 0; w < 3; w++) send_cases(20 + w, 128 << w);

      // Records on the grid with a constant 32-bit value step code to 35 bits each, so segments
      // of four and five bytes repeat every eight records and each match is cut at a segment end.
      for (int k = 0; k < 64; k++)
        void'(send(kz_record::make_ts(ts_stream, 32'h0001_0000 + 32'(k) * 1000,
                                      32'(k) * 32'h1234_5678)));
      env.settle();
      env.flush_stream(ts_stream);
      env.settle();

      // text on every window and sensor records, in frames of several kilobytes
      for (int i = 0; i < 120; i++) begin
        for (int w = 0; w < 3; w++) void'(send(streams[w].next()));
        void'(send(streams[3].next()));
        while (env.source.queue.size() > 8) env.cycles(4);
      end
      env.final_check(READ_SEQUENTIAL);

      foreach (streams[i])
        for (int f = 0; f < env.frames.frames[streams[i].stream].size(); f++) begin
          kz_frame_seen frame = env.frames.frames[streams[i].stream][f];
          if (frame.model == null || !frame.good) continue;
          if (frame.model.mode == MODEL_TS_LZSS) begin
            kz_ts_state state = new();
            kz_uints_t ends;
            kz_bytes_t coded;
            int unsigned ts_bits, value_bits;
            state.delta = frame.model.start_delta;
            coded = kz_ts_codec::encode(frame.model.records, state, ends, ts_bits, value_bits);
            tally(frame.model, coded, ends, "segment");
          end else begin
            tally(frame.model, frame.model.data, frame.model.record_ends(), "record");
          end
        end

      // every case in both lanes
      begin
        string wanted[$] = '{
            "match end", "34-byte stop", "distance 1 from its first byte", "distance 128",
            "distance 256", "distance 512", "match cut at a record end",
            "match cut at a segment end", "2-byte failure then a match from p-1",
            "restart at p-1 of 3 bytes at the record end"
        };
        foreach (wanted[i])
          for (int lane = 0; lane < 2; lane++) begin
            string key = $sformatf("%s, lane %0d", wanted[i], lane);
            if (!reached.exists(key)) missing.push_back(key);
          end
        for (int w = 0; w < 3; w++) begin
          string key = $sformatf("beat across the window end at window %0d, lane 0", 128 << w);
          if (!reached.exists(key)) missing.push_back(key);
          key = $sformatf("beat across a bank boundary at window %0d, lane 0", 128 << w);
          if (w != 0 && !reached.exists(key)) missing.push_back(key);
        end
      end
      foreach (reached[key]) line = {line, $sformatf("; %s %0d", key, reached[key])};
      tb_note({"lane cases reached", line});
      foreach (missing[i]) tb_fail($sformatf("case not reached: %s", missing[i]));
    endtask
  endclass

  function automatic kz_test create_lane_test(string name, kz_env env);
    kz_test_rate_sweep rate_sweep;
    kz_test_closes_in_traffic closes_in_traffic;
    kz_test_lzss_lanes lzss_lanes;
    case (name)
      "rate_sweep": begin
        rate_sweep = new(name, env);
        return rate_sweep;
      end
      "closes_in_traffic": begin
        closes_in_traffic = new(name, env);
        return closes_in_traffic;
      end
      "lzss_lanes": begin
        lzss_lanes = new(name, env);
        return lzss_lanes;
      end
      default: return null;
    endcase
  endfunction
