  // CODING MODE TESTS

  // Time-series records whose residuals are chosen: the planner follows the coder's state rules,
  // so record k gets exactly the residual asked for unless it opens a frame
  class kz_ts_planner;
    int unsigned stream;
    int unsigned per_frame;  // records per frame, the FRAME_LIMIT the test sets
    int unsigned in_frame;
    kz_ts_state state;
    bit [31:0] prev_v, last_t;
    bit started;

    function new(int unsigned stream, int unsigned per_frame, bit [31:0] start_ts);
      this.stream = stream;
      this.per_frame = per_frame;
      state = new();
      last_t = start_ts;
    endfunction

    function kz_record next(bit [31:0] residual, bit [31:0] difference, bit [31:0] open_step = 0);
      bit [31:0] t;
      if (in_frame == 0) begin
        t = started ? last_t + (open_step != 0 ? open_step : state.delta) : last_t;
        state.open(t);
        prev_v = 0;
      end else begin
        t = state.grid() + residual;
      end
      void'(state.step(t, state.residual(t)));
      started = 1;
      last_t = t;
      prev_v += difference;
      in_frame = (in_frame + 1) % per_frame;
      return kz_record::make_ts(stream, t, prev_v);
    endfunction
  endclass

  // One stream's data for the mode tests
  class kz_mode_stream;
    int unsigned stream;
    kz_model_mode_e mode;
    bit [1:0] window;
    int unsigned kind;  // 0 text, 1 random bytes, 2 repetitive bytes
    kz_text_gen text;
    kz_sensor_gen sensor;
    kz_rng rng;

    function new(int unsigned stream, kz_model_mode_e mode, bit [1:0] window, int unsigned kind,
                 int unsigned seed);
      this.stream = stream;
      this.mode = mode;
      this.window = window;
      this.kind = kind;
      rng = new(seed);
      text = new(seed + 1, stream, rng.next());
      sensor = new(seed + 2, stream, kind == 0 ? rng.range(1, 100) : rng.range(1, 1_000_000),
                   rng.next());
    endfunction

    static function bit is_ts(kz_model_mode_e mode);
      return mode == MODEL_TS || mode == MODEL_TS_LZSS;
    endfunction

    function kz_record next();
      kz_bytes_t data;
      int unsigned length;
      if (is_ts(mode)) return sensor.next();
      if (kind == 0) return text.next();
      length = rng.chance(100) ? rng.range(4, 12) : rng.range(13, MODEL_MAX_RECORD);
      if (kind == 1) begin
        for (int i = 0; i < int'(length); i++) data.push_back(8'(rng.next()));
      end else begin
        while (data.size() < length) begin
          int unsigned period = rng.range(1, 9);
          int unsigned run = rng.range(3, 80);
          byte unsigned pattern[$];
          for (int i = 0; i < int'(period); i++) pattern.push_back(8'(rng.below(4) + 65));
          for (int i = 0; i < int'(run) && data.size() < length; i++)
            data.push_back(pattern[i%period]);
        end
      end
      return kz_record::make(stream, data);
    endfunction
  endclass

  class kz_mode_test extends kz_test;
    kz_rng rng;
    kz_mode_stream streams[$];
    bit reader_on;
    bit reader_done;

    function new(string name, kz_env env);
      super.new(name, env);
      rng = new($urandom());
    endfunction

    function kz_axis_item send(kz_record record, int unsigned gap = 0,
                               kz_expect_e fate = EXPECT_PASS);
      kz_axis_item item = kz_axis_item::from_record(record, fate);
      item.gap = gap;
      env.source.send(item);
      return item;
    endfunction

    function kz_mode_stream add_stream(int unsigned stream, kz_model_mode_e mode, bit [1:0] window,
                                       int unsigned kind);
      kz_mode_stream source = new(stream, mode, window, kind, rng.next());
      streams.push_back(source);
      return source;
    endfunction

    task configure();
      foreach (streams[i]) env.set_mode(streams[i].stream, 1, streams[i].mode, streams[i].window);
    endtask

    // Bytes with no 3-byte sequence seen before in the same call
    function kz_bytes_t unique_bytes(int unsigned count, ref bit seen[int unsigned]);
      kz_bytes_t data;
      while (data.size() < count) begin
        byte unsigned value = 8'(rng.next());
        if (data.size() >= 2) begin
          int unsigned key = {8'h00, data[data.size()-2], data[data.size()-1], value};
          if (seen.exists(key)) continue;
          seen[key] = 1;
        end
        data.push_back(value);
      end
      return data;
    endfunction

    // Reads the streams' committed frames back at random while traffic runs
    task reader();
      reader_done = 0;
      while (reader_on) begin
        env.cycles(rng.range(500, 3000));
        if (!reader_on) break;
        env.host.max_outstanding = rng.range(1, 4);
        env.host.rready_percent  = rng.range(30, 100);
        env.check_stream(streams[rng.below(streams.size())].stream, READ_RANDOM, 2);
      end
      reader_done = 1;
    endtask

    task start_reader();
      reader_on = 1;
      fork
        reader();
      join_none
    endtask

    task stop_reader();
      reader_on = 0;
      while (!reader_done) env.cycles(10);
    endtask

    // Frames of a stream that the monitor checked against the model
    function int unsigned good_frames(int unsigned stream, kz_model_mode_e mode);
      int unsigned count = 0;
      for (int i = 0; i < env.frames.frames[stream].size(); i++) begin
        kz_frame_seen frame = env.frames.frames[stream][i];
        if (frame.model != null && frame.good && frame.model.mode == mode) count++;
      end
      return count;
    endfunction

    function void expect_frames(int unsigned stream, kz_model_mode_e mode, string what);
      tb_check(good_frames(stream, mode) != 0, $sformatf(
               "%s: no %s frame of stream %0d matched the model", what, mode.name(), stream));
    endfunction
  endclass

  // modes_random: every mode and window, interleaved, with errors, reads and a reset in traffic
  class kz_test_modes_random extends kz_mode_test;
    int unsigned stream_count = 16;

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    function void draw_streams();
      int unsigned used[$];
      streams.delete();
      while (streams.size() < stream_count) begin
        int unsigned s = rng.below(STREAMS);
        bit seen = 0;
        foreach (used[i]) seen |= used[i] == s;
        if (seen) continue;
        used.push_back(s);
        void'(add_stream(s, kz_model_mode_e'(streams.size() % 4), 2'((streams.size() / 4) % 3),
                         rng.below(3)));
      end
    endfunction

    // New modes and windows with nothing buffered, so that each applies from the next frame
    function void redraw_modes();
      foreach (streams[i]) begin
        streams[i].mode = kz_model_mode_e'(rng.below(4));
        streams[i].window = 2'(rng.below(3));
      end
    endfunction

    function void bad_record(kz_mode_stream source);
      kz_record record;
      kz_axis_item item;
      case (rng.below(4))
        0: begin
          // bad TKEEP on a middle beat
          record = make_record(source.stream, rng.range(9, 64));
          item = send(record, 0, EXPECT_DROP_FORMAT);
          item.keep[rng.below(item.beats() - 1)] = 4'b0111;
        end
        1: begin
          // a TID change ends a partial record, then a good record of another stream
          record = make_record(source.stream, 4 * rng.range(1, 8));
          item = send(record, 0, EXPECT_DROP_TID);
          item.partial = 1;
          foreach (streams[i])
            if (streams[i].stream != source.stream) begin
              void'(send(streams[i].next()));
              break;
            end
        end
        2: begin
          // a length the mode of a time-series stream does not take
          if (kz_mode_stream::is_ts(source.mode)) begin
            record = make_record(source.stream, rng.chance(500) ? rng.range(4, 7) : rng.range(9, 40));
            void'(send(record, 0, EXPECT_DROP_MODE));
          end
        end
        default: begin
          // a record of a disabled stream
          int unsigned s = rng.below(STREAMS);
          bit taken = 0;
          foreach (streams[i]) taken |= streams[i].stream == s;
          if (!taken && env.mode_shadow[s][0] == 0)
            void'(send(make_record(s, rng.range(4, 100)), 0, EXPECT_DROP_DISABLED));
        end
      endcase
    endfunction

    task traffic(int unsigned byte_records, int unsigned ts_records);
      int unsigned left[$];
      int unsigned total = 0;
      foreach (streams[i]) begin
        left.push_back(kz_mode_stream::is_ts(streams[i].mode) ? ts_records : byte_records);
        total += left[i];
      end
      while (total != 0) begin
        int unsigned pick = rng.below(streams.size());
        if (left[pick] == 0) continue;
        if (rng.chance(40)) bad_record(streams[pick]);
        void'(send(streams[pick].next(), rng.chance(700) ? 0 : rng.range(1, 30)));
        left[pick]--;
        total--;
        while (env.source.queue.size() > 8) env.cycles(4);
      end
    endtask

    task check_all_modes();
      int unsigned seen[4][3];
      foreach (streams[i])
        for (int f = 0; f < env.frames.frames[streams[i].stream].size(); f++) begin
          kz_frame_seen frame = env.frames.frames[streams[i].stream][f];
          if (frame.model != null && frame.good) seen[frame.model.mode][frame.model.window]++;
        end
      for (int m = 0; m < 4; m++)
        for (int w = 0; w < 3; w++)
          tb_check(seen[m][w] != 0, $sformatf(
                   "no frame of mode %0d window %0d matched the model", m, w));
    endtask

    virtual task body();
      int unsigned limits[3] = '{512, 1024, 2048};
      env.source.idle_percent = 15;
      env.host.ar_gap_max = 3;
      env.host.bready_percent = 60;
      env.cold.ready_percent = 60;
      env.reg_write(ADDR_TIMEOUT, 30000);

      // every mode with every window, then new modes on the same streams
      draw_streams();
      configure();
      env.set_frame_limit(limits[rng.below(3)]);
      start_reader();
      traffic(7, 40);
      env.settle();
      stop_reader();
      env.close_all();
      redraw_modes();
      configure();
      env.set_frame_limit(limits[rng.below(3)]);
      start_reader();
      traffic(6, 40);
      env.settle();
      stop_reader();
      env.final_check(READ_RANDOM);
      check_all_modes();

      // reset under traffic; the time-series state starts again from zero
      traffic(4, 20);
      env.cycles(rng.range(300, 2000));
      env.assert_reset();
      env.cycles(rng.range(2, 20));
      env.release_reset();
      env.wait_init_done();
      draw_streams();
      configure();
      env.set_frame_limit(1024);
      env.reg_write(ADDR_TIMEOUT, 30000);
      start_reader();
      traffic(7, 50);
      env.settle();
      stop_reader();
      env.final_check(READ_RANDOM);
    endtask
  endclass

  // lzss_windows: LZSS at each window on text, random and repetitive bytes, and repeats that only
  // the larger windows reach
  class kz_test_lzss_windows extends kz_mode_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      bit seen[int unsigned];
      kz_bytes_t block;
      env.source.idle_percent = 5;
      for (int w = 0; w < 3; w++)
        for (int kind = 0; kind < 3; kind++) void'(add_stream(3 * w + kind, MODEL_LZSS, 2'(w), kind));
      for (int w = 0; w < 3; w++) void'(add_stream(20 + w, MODEL_LZSS, 2'(w), 1));
      configure();

      foreach (streams[i]) begin
        env.set_frame_limit(i % 2 == 0 ? 4096 : 1024);
        if (streams[i].stream < 20) begin
          repeat (20) void'(send(streams[i].next()));
        end else begin
          // a block repeated at distances of 200 and 400 bytes
          seen.delete();
          block = unique_bytes(200, seen);
          repeat (3) void'(send(kz_record::make(streams[i].stream, block)));
          void'(send(kz_record::make(streams[i].stream, unique_bytes(200, seen))));
          void'(send(kz_record::make(streams[i].stream, block)));
        end
        env.settle();
      end
      env.final_check(READ_SEQUENTIAL);
      foreach (streams[i]) expect_frames(streams[i].stream, MODEL_LZSS, "lzss_windows");

      // the repeats at 200 and 400 bytes are matched only where the window reaches them
      for (int w = 0; w < 3; w++) begin
        kz_frame_seen frame = env.frames.find(20 + w, 0);
        kz_lzss_token tokens[$];
        int unsigned far = 0;
        if (frame == null || frame.model == null) continue;
        lzss_tokens(frame.model.payload, tokens);
        foreach (tokens[t]) if (tokens[t].distance > 128) far++;
        tb_check((far != 0) == (w != 0), $sformatf(
                 "window %0d: %0d matches beyond 128 bytes in the repeated blocks", 128 << w, far));
      end
    endtask
  endclass

  // lzss_matches: overlapping runs and periods, the 34-byte cap, distance exactly W, ties, and
  // matches cut at a record end
  class kz_test_lzss_matches extends kz_mode_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    function kz_bytes_t run_of(byte unsigned value, int unsigned count);
      kz_bytes_t data;
      repeat (count) data.push_back(value);
      return data;
    endfunction

    function kz_bytes_t periodic(kz_bytes_t pattern, int unsigned count);
      kz_bytes_t data;
      for (int i = 0; i < int'(count); i++) data.push_back(pattern[i%pattern.size()]);
      return data;
    endfunction

    function kz_bytes_t slice(kz_bytes_t data, int unsigned first, int unsigned count);
      kz_bytes_t part;
      for (int i = 0; i < int'(count); i++) part.push_back(data[first+i]);
      return part;
    endfunction

    // Records of at most 256 bytes that together hold the given bytes
    function void send_split(int unsigned stream, kz_bytes_t data);
      int unsigned offset = 0;
      while (offset < data.size()) begin
        int unsigned count = data.size() - offset;
        if (count > MODEL_MAX_RECORD) count = MODEL_MAX_RECORD;
        if (data.size() - offset - count < MODEL_MIN_RECORD && data.size() - offset > count)
          count -= MODEL_MIN_RECORD;
        void'(send(kz_record::make(stream, slice(data, offset, count))));
        offset += count;
      end
    endfunction

    // One frame per case, closed by a flush
    task frame_case(int unsigned stream, kz_bytes_t records[$]);
      foreach (records[i]) void'(send(kz_record::make(stream, records[i])));
      env.settle();
      env.flush_stream(stream);
      env.settle();
    endtask

    virtual task body();
      bit seen[int unsigned];
      kz_bytes_t filler, pattern, data;
      kz_bytes_t records[$];
      int unsigned at_window[3] = '{0, 0, 0};
      int unsigned past_window[3] = '{0, 0, 0};
      int unsigned capped = 0, overlapping = 0, cut = 0, ties = 0;

      for (int w = 0; w < 3; w++) void'(add_stream(10 + w, MODEL_LZSS, 2'(w), 1));
      configure();
      env.set_frame_limit(4096);

      for (int w = 0; w < 3; w++) begin
        int unsigned stream = 10 + w;
        int unsigned window = 128 << w;

        // runs of one byte, short periods and the 34-byte cap, all matches over the bytes written
        records.delete();
        records.push_back(run_of(8'h41, 256));
        pattern = '{8'h61, 8'h62};
        records.push_back(periodic(pattern, 100));
        pattern = '{8'h78, 8'h79, 8'h7A};
        records.push_back(periodic(pattern, 77));
        pattern = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35};
        records.push_back(periodic(pattern, 203));
        records.push_back(run_of(8'h41, 4));
        records.push_back(run_of(8'h41, 5));
        frame_case(stream, records);

        // distance exactly W, then W + 1, in bytes with no other repeat
        seen.delete();
        filler = unique_bytes(window + 1, seen);
        data = slice(filler, 0, window);
        data = {data, slice(filler, 0, 40)};
        send_split(stream, data);
        env.settle();
        env.flush_stream(stream);
        env.settle();
        seen.delete();
        filler = unique_bytes(window + 1, seen);
        data = {filler, slice(filler, 0, 40)};
        send_split(stream, data);
        env.settle();
        env.flush_stream(stream);
        env.settle();

        // equal lengths at two distances: the nearer one wins
        seen.delete();
        filler = unique_bytes(120, seen);
        data = {slice(filler, 0, 6), slice(filler, 10, 20), slice(filler, 0, 6),
                slice(filler, 40, 20), slice(filler, 0, 6), slice(filler, 70, 10)};
        records.delete();
        records.push_back(data);
        frame_case(stream, records);

        // a match that reaches its record's end, where the next record would continue it
        seen.delete();
        filler = unique_bytes(120, seen);
        records.delete();
        records.push_back(slice(filler, 0, 100));
        records.push_back(slice(filler, 0, 20));
        records.push_back(slice(filler, 20, 60));
        records.push_back(slice(filler, 0, 100));
        records.push_back({slice(filler, 50, 7), slice(filler, 0, 5)});
        frame_case(stream, records);
      end
      env.final_check(READ_SEQUENTIAL);

      // each case reached, counted from the model's tokens of the frames that matched it
      for (int w = 0; w < 3; w++) begin
        int unsigned window = 128 << w;
        for (int f = 0; f < env.frames.frames[10+w].size(); f++) begin
          kz_frame_seen frame = env.frames.frames[10+w][f];
          kz_lzss_token tokens[$];
          kz_uints_t ends;
          if (frame.model == null || !frame.good) continue;
          ends = frame.model.record_ends();
          lzss_tokens(frame.model.payload, tokens);
          foreach (tokens[t]) begin
            kz_lzss_token token = tokens[t];
            int unsigned stop = token.position + token.length;
            if (token.distance == 0) continue;
            if (token.distance == window) at_window[w]++;
            if (token.distance > window) past_window[w]++;
            if (token.length == MODEL_MATCH_MAX) capped++;
            if (token.distance < token.length) overlapping++;
            foreach (ends[e])
              if (stop == ends[e] && stop < frame.model.data.size() &&
                  frame.model.data[stop] == frame.model.data[stop-token.distance] &&
                  token.length < MODEL_MATCH_MAX)
                cut++;
            if (token.position == 52 && token.distance == 26 && token.length == 6) ties++;
          end
        end
        tb_check(at_window[w] != 0, $sformatf("window %0d: no match at distance %0d", window,
                                               window));
        tb_check(past_window[w] == 0, $sformatf("window %0d: a match beyond the window", window));
      end
      tb_check(capped != 0, "no match of 34 bytes");
      tb_check(overlapping != 0, "no match overlapping the bytes being written");
      tb_check(cut != 0, "no match cut at a record end");
      tb_check(ties != 0, "no tie of equal lengths resolved to the nearer distance");
      tb_note($sformatf(
              "matches: at W %0d/%0d/%0d, 34 bytes %0d, overlapping %0d, cut at a record end %0d, ties %0d",
              at_window[0], at_window[1], at_window[2], capped, overlapping, cut, ties));
    endtask
  endclass

  // ts_codes: residuals and value differences at every class edge, and the three grid rules
  class kz_test_ts_codes extends kz_mode_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int residuals[$] = '{
          0, 1, -1, 5, 5, 7, -3, 63, -64, 64, -65, 255, -256, 256, -257, 2047, -2048, 2048, -2049,
          100000, -100000, 32'h7FFF_FFFF, 32'h8000_0000, 0, 0, 12, 12, 12, -60, 0
      };
      int differences[$] = '{
          0, 1, -1, 127, -128, 128, -129, 32767, -32768, 32768, -32769, 32'h7FFF_FFFF,
          32'h8000_0000, 0, 5
      };
      int unsigned per_frame = 32;
      int unsigned classes[5] = '{0, 0, 0, 0, 0};
      int unsigned value_classes[4] = '{0, 0, 0, 0};
      kz_ts_planner planners[2];

      void'(add_stream(5, MODEL_TS, 2, 0));
      void'(add_stream(6, MODEL_TS_LZSS, 0, 0));
      configure();
      env.set_frame_limit(per_frame * MODEL_TS_RECORD);
      planners[0] = new(5, per_frame, 32'h0001_0000);
      planners[1] = new(6, per_frame, 32'hFFFF_F000);

      // every residual after every difference, over several frames, so the delta carries across
      for (int round = 0; round < 4; round++)
        foreach (residuals[r])
          for (int p = 0; p < 2; p++) begin
            int unsigned d = differences[(r + round) % differences.size()];
            void'(send(planners[p].next(residuals[r], d, round == 2 ? 32'd1000 : 32'd0)));
          end
      env.settle();
      env.final_check(READ_SEQUENTIAL);
      expect_frames(5, MODEL_TS, "ts_codes");
      expect_frames(6, MODEL_TS_LZSS, "ts_codes");

      // every residual class and value class coded, counted from the model's codes
      for (int f = 0; f < env.frames.frames[5].size(); f++) begin
        kz_frame_seen frame = env.frames.frames[5][f];
        kz_ts_state state = new();
        kz_uints_t ends;
        int unsigned ts_bits, value_bits;
        kz_bit_reader reader;
        if (frame.model == null || !frame.good) continue;
        state.delta = frame.model.start_delta;
        reader = new(frame.model.payload);
        for (int i = 0; i < frame.model.records.size(); i++) begin
          bit [31:0] flag;
          int unsigned ones = 0;
          do begin
            void'(reader.get(flag, 1));
            if (flag[0]) ones++;
          end while (flag[0] && ones < 4);
          classes[ones]++;
          void'(reader.get(flag, ones == 0 ? 0 : (ones == 1 ? 7 : (ones == 2 ? 9 : (ones == 3 ? 12 : 32)))));
          void'(reader.get(flag, 2));
          value_classes[flag[1:0]]++;
          void'(reader.get(flag, flag[1:0] == 0 ? 0 : 4 << flag[1:0]));
        end
      end
      for (int c = 0; c < 5; c++)
        tb_check(classes[c] != 0, $sformatf("no timestamp code of class %0d", c));
      for (int c = 0; c < 4; c++)
        tb_check(value_classes[c] != 0, $sformatf("no value code of class %0d", c));
      tb_note($sformatf("timestamp classes %0d %0d %0d %0d %0d, value classes %0d %0d %0d %0d",
                        classes[0], classes[1], classes[2], classes[3], classes[4],
                        value_classes[0], value_classes[1], value_classes[2], value_classes[3]));
    endtask
  endclass

  // ts_wrap: timestamps across 2^32, escapes at the wrap, and timestamps that go back
  class kz_test_ts_wrap extends kz_mode_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      kz_ts_planner planner;
      kz_sensor_gen sensor;
      bit [31:0] t;
      for (int s = 0; s < 6; s++) void'(add_stream(30 + s, s % 2 ? MODEL_TS_LZSS : MODEL_TS, 2'(s % 3), 0));
      configure();
      env.set_frame_limit(32 * MODEL_TS_RECORD);

      // a fixed period across the wrap, frames opening on both sides of it
      sensor = new(rng.next(), 30, 16, 32'hFFFF_FC00, 0, 0);
      repeat (100) void'(send(sensor.next()));

      // jitter around the wrap
      sensor = new(rng.next(), 31, 1000, 32'hFFFF_0000, 300, 60);
      repeat (150) void'(send(sensor.next()));

      // escapes whose residual crosses the wrap, both ways
      planner = new(32, 32, 32'hFFFF_FFF0);
      repeat (3) void'(send(planner.next(4, 0)));
      void'(send(planner.next(32'h7FFF_FFFF, 1)));
      void'(send(planner.next(32'h8000_0000, 1)));
      void'(send(planner.next(32'h0000_1000, 2)));
      void'(send(planner.next(-32'sd5000, 3)));
      repeat (30) void'(send(planner.next(0, 0)));
      void'(send(planner.next(32'hFFFF_0000, 0)));
      repeat (20) void'(send(planner.next(0, 0)));

      // going back in time: a negative period, then equal timestamps
      t = 32'h0000_0100;
      for (int i = 0; i < 40; i++) begin
        void'(send(kz_record::make_ts(33, t, 32'(i))));
        t -= 7;
      end
      repeat (20) void'(send(kz_record::make_ts(33, t, 32'd9)));

      // random order of timestamps
      for (int i = 0; i < 80; i++) void'(send(kz_record::make_ts(34, rng.next(), rng.next())));

      // a period that changes, one frame after another
      t = 32'hFFFF_FFFF - 200;
      for (int i = 0; i < 100; i++) begin
        void'(send(kz_record::make_ts(35, t, 32'(i))));
        t += (i < 30) ? 3 : ((i < 60) ? 11 : 2);
      end

      env.settle();
      env.final_check(READ_SEQUENTIAL);
      foreach (streams[i]) expect_frames(streams[i].stream, streams[i].mode, "ts_wrap");
    endtask
  endclass

  // ts_lzss_segments: repeated codes in TS+LZSS, so that matches reach segment ends
  class kz_test_ts_lzss_segments extends kz_mode_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      kz_ts_planner planners[3];
      int unsigned cut = 0, match_count = 0;
      for (int w = 0; w < 3; w++) void'(add_stream(40 + w, MODEL_TS_LZSS, 2'(w), 0));
      configure();
      env.set_frame_limit(512);
      foreach (planners[w]) planners[w] = new(40 + w, 64, 32'h1234_0000 + 32'(w));

      // codes of 34 bits repeat every two records, so the payload repeats every 34 bytes
      for (int i = 0; i < 200; i++)
        foreach (planners[w])
          void'(send(planners[w].next(i % 2 ? 1000 : -1000, i % 2 ? 300 : -300)));

      // long codes, then codes of three bits that complete few bytes
      for (int i = 0; i < 100; i++)
        foreach (planners[w]) void'(send(planners[w].next(i % 4 ? 0 : 100000, i % 3 ? 0 : 32'h10000)));
      env.settle();
      env.final_check(READ_SEQUENTIAL);

      // matches that stop at a segment end where the bytes would have gone on matching
      for (int w = 0; w < 3; w++) begin
        expect_frames(40 + w, MODEL_TS_LZSS, "ts_lzss_segments");
        for (int f = 0; f < env.frames.frames[40+w].size(); f++) begin
          kz_frame_seen frame = env.frames.frames[40+w][f];
          kz_ts_state state = new();
          kz_uints_t ends;
          kz_bytes_t coded;
          kz_lzss_token tokens[$];
          int unsigned ts_bits, value_bits;
          if (frame.model == null || !frame.good) continue;
          state.delta = frame.model.start_delta;
          coded = kz_ts_codec::encode(frame.model.records, state, ends, ts_bits, value_bits);
          lzss_tokens(frame.model.payload, tokens);
          foreach (tokens[t]) begin
            int unsigned stop = tokens[t].position + tokens[t].length;
            if (tokens[t].distance == 0) continue;
            match_count++;
            foreach (ends[e])
              if (stop == ends[e] && stop < coded.size() &&
                  coded[stop] == coded[stop-tokens[t].distance] &&
                  tokens[t].length < MODEL_MATCH_MAX)
                cut++;
          end
        end
      end
      tb_check(cut != 0, "no match cut at a segment end");
      tb_note($sformatf("%0d matches, %0d cut at a segment end", match_count, cut));
    endtask
  endclass

  // mode_change: MODE writes with a frame open take effect at the next frame, and a record is
  // checked against the mode of the frame it enters
  class kz_test_mode_change extends kz_mode_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task expect_status(int unsigned stream, bit open, kz_model_mode_e mode, bit [1:0] window,
                       string when);
      bit [31:0] status;
      env.stream_status(stream, status);
      tb_check(status[0] == open && status[2:1] == mode && status[4:3] == window, $sformatf(
               "stream %0d %s: STREAM_STATUS 0x%08h, expected open %0b mode %0d window %0d",
               stream, when, status, open, mode, window));
    endtask

    function void expect_frame(int unsigned stream, bit [13:0] seq, kz_model_mode_e mode,
                               bit [1:0] window, int unsigned raw_len);
      kz_frame_seen frame = env.frames.find(stream, seq);
      if (frame == null || frame.model == null) begin
        tb_fail($sformatf("stream %0d frame %0d was not committed", stream, seq));
        return;
      end
      tb_check(frame.mode == mode && frame.window == window &&
               (raw_len == 0 || frame.model.raw_len == raw_len),
               $sformatf("stream %0d frame %0d: mode %0d window %0d raw length %0d, expected %0d %0d %0d",
                         stream, seq, frame.mode, frame.window, frame.model.raw_len, mode, window,
                         raw_len));
    endfunction

    virtual task body();
      kz_sensor_gen sensor = new(rng.next(), 2, 100, 32'h5000);
      kz_text_gen text = new(rng.next(), 1);
      kz_record record;
      int unsigned bytes;
      kz_mode_stream racing;
      bit [31:0] counter_value;

      env.set_frame_limit(512);

      // LZSS window 128, the window changed to 512 with the frame open
      env.set_mode(1, 1, MODEL_LZSS, 0);
      bytes = 0;
      forever begin
        record = text.next();
        if (bytes + record.length() > 400) break;
        bytes += record.length();
        void'(send(record));
      end
      env.settle();
      env.set_mode(1, 1, MODEL_LZSS, 2);
      expect_status(1, 1, MODEL_LZSS, 0, "after a window change with its frame open");
      record = make_record(1, 100);
      bytes += record.length();
      void'(send(record));
      env.settle();
      env.flush_stream(1);
      env.settle();
      void'(send(text.next()));
      env.settle();
      expect_status(1, 1, MODEL_LZSS, 2, "in the frame after the window change");

      // RAW to TS+LZSS with the frame open: an 8-byte record still enters the RAW frame
      env.set_mode(2, 1, MODEL_RAW, 1);
      void'(send(make_record(2, 100)));
      env.settle();
      env.set_mode(2, 1, MODEL_TS_LZSS, 1);
      void'(send(sensor.next()));
      void'(send(make_record(2, 50)));
      env.settle();
      expect_status(2, 1, MODEL_RAW, 1, "after a change to TS+LZSS with its frame open");
      env.flush_stream(2);
      env.settle();
      repeat (70) void'(send(sensor.next()));
      env.settle();
      expect_status(2, 1, MODEL_TS_LZSS, 1, "in the frame after the change to TS+LZSS");

      // TS to RAW with the frame open: a 20-byte record that fits is checked against TS
      env.set_mode(3, 1, MODEL_TS, 2);
      sensor = new(rng.next(), 3, 7, 32'h100);
      repeat (5) void'(send(sensor.next()));
      env.settle();
      env.set_mode(3, 1, MODEL_RAW, 2);
      void'(send(make_record(3, 20), 0, EXPECT_DROP_MODE));
      void'(send(sensor.next()));
      env.settle();
      expect_status(3, 1, MODEL_TS, 2, "after a change to RAW with its frame open");
      env.flush_stream(3);
      env.settle();
      void'(send(make_record(3, 20)));
      env.settle();
      expect_status(3, 1, MODEL_RAW, 2, "in the frame after the change to RAW");

      // a record that does not fit closes the frame, and the next frame takes the new mode
      env.set_mode(4, 1, MODEL_LZSS, 1);
      repeat (2) void'(send(make_record(4, 250)));
      env.settle();
      env.set_mode(4, 1, MODEL_TS, 0);
      void'(send(make_record(4, 12)));
      env.settle();
      expect_status(4, 1, MODEL_LZSS, 1, "after a 12-byte record that fits the LZSS frame");
      void'(send(make_record(4, 12), 0, EXPECT_DROP_MODE));
      env.settle();
      env.set_mode(4, 1, MODEL_TS, 0);
      env.cycles(200);
      sensor = new(rng.next(), 4, 3, 32'h9);
      repeat (3) void'(send(sensor.next()));
      env.settle();
      expect_status(4, 1, MODEL_TS, 0, "after the limit close and a TS record");

      // MODE written while records of the stream arrive: each frame takes the old or the new value
      racing = add_stream(5, MODEL_LZSS, 0, 0);
      env.set_mode(5, 1, MODEL_LZSS, 0);
      for (int i = 0; i < 6; i++) begin
        repeat (6) void'(send(racing.next(), rng.range(0, 20)));
        env.cycles(rng.range(0, 300));
        env.set_mode_racing(5, 1, MODEL_LZSS, 2'(rng.below(3)));
        env.flush_stream(5);
      end

      env.settle();
      env.final_check(READ_SEQUENTIAL);
      expect_frame(1, 0, MODEL_LZSS, 0, bytes);
      expect_frame(1, 1, MODEL_LZSS, 2, 0);
      expect_frame(2, 0, MODEL_RAW, 1, 158);
      expect_frame(3, 0, MODEL_TS, 2, 48);
      expect_frame(3, 1, MODEL_RAW, 2, 20);
      expect_frame(4, 0, MODEL_LZSS, 1, 512);
      expect_frame(4, 1, MODEL_TS, 0, 24);
      env.counter(CNT_DROP_MODE, counter_value);
      tb_check_equal(counter_value, 2, "DROP_MODE after the records checked against their frame");
    endtask
  endclass

  // mode_size: a record of the wrong size for the mode of the frame it enters (DR-11)
  class kz_test_mode_size extends kz_mode_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned wrong[$] = '{4, 5, 7, 9, 12, 16, 255, 256};
      kz_sensor_gen sensors[2];
      bit [31:0] status;
      env.set_frame_limit(256);
      env.set_mode(8, 1, MODEL_TS, 1);
      env.set_mode(9, 1, MODEL_TS_LZSS, 2);
      env.set_mode(10, 1, MODEL_LZSS, 0);
      sensors[0] = new(rng.next(), 8, 50, 0);
      sensors[1] = new(rng.next(), 9, 50, 0);

      // with no frame open, a wrong size opens nothing
      foreach (wrong[i]) begin
        void'(send(make_record(8, wrong[i]), 0, EXPECT_DROP_MODE));
        void'(send(make_record(9, wrong[i]), 0, EXPECT_DROP_MODE));
      end
      env.settle();
      for (int s = 8; s <= 9; s++) begin
        env.stream_status(s, status);
        tb_check(!status[0] && status[21:8] == 0, $sformatf(
                 "stream %0d STREAM_STATUS 0x%08h after records of the wrong size", s, status));
      end

      // between good records, in open frames, and at the record that would close a full frame
      for (int i = 0; i < 80; i++) begin
        for (int s = 0; s < 2; s++) begin
          void'(send(sensors[s].next()));
          if (i % 5 == 4)
            void'(send(make_record(8 + s, wrong[(i / 5) % wrong.size()]), 0, EXPECT_DROP_MODE));
        end
        // few enough LZSS bytes that the stream stays within its 16 entries
        if (i % 4 == 0) void'(send(make_record(10, i % 8 ? 8 : rng.range(4, 60))));
      end
      env.settle();
      env.final_check(READ_SEQUENTIAL);
      expect_frames(8, MODEL_TS, "mode_size");
      expect_frames(9, MODEL_TS_LZSS, "mode_size");
      expect_frames(10, MODEL_LZSS, "mode_size");
    endtask
  endclass

  // pressure_modes: open LZSS and TS+LZSS frames whose worst-case reservations fill the hot tier, so
  // that a record waits and a pressure close returns the unused part (DR-7). The data compress well,
  // so one close frees enough, because no further close comes while a committed frame waits.
  class kz_test_pressure_modes extends kz_mode_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      bit [31:0] usage, committed, status;
      int unsigned raw[$], worst[$];
      int unsigned total = 0;
      int unsigned trigger = 0;
      bit waiting = 0;
      longint unsigned start;
      env.set_frame_limit(4096);
      for (int s = 0; s < 17; s++) begin
        void'(add_stream(s, s < 12 ? MODEL_LZSS : MODEL_TS_LZSS, 2'(s % 3), 0));
        raw.push_back(0);
        worst.push_back(0);
      end
      configure();

      // records round robin until one cannot reserve, from the model's worst case
      while (!waiting) begin
        foreach (streams[i]) begin
          kz_record record = streams[i].next();
          int unsigned grown = (worst[i] == 0 ? 28 : worst[i]) +
              kz_frame_plan::record_worst_bytes(streams[i].mode, record.length());
          int unsigned pages = total - kz_frame_plan::reserve_pages(worst[i]) +
              kz_frame_plan::reserve_pages(grown);
          if (raw[i] + record.length() > 4000) continue;
          void'(send(record));
          if (pages > HOT_PAGES) begin
            trigger = streams[i].stream;
            waiting = 1;
            break;
          end
          raw[i] += record.length();
          worst[i] = grown;
          total = pages;
        end
        start = tb_cycle;
        while (env.source.queue.size() > 16 && tb_cycle - start < 100000) env.cycles(20);
      end
      env.reg_read(ADDR_HOT_USAGE, usage);
      tb_note($sformatf("stream %0d waits with %0d pages used and %0d reserved, %0d predicted",
                        trigger, usage[8:0], usage[24:16], total));

      // the close frees the waiting record, and the frame it enters is not the one closed
      start = tb_cycle;
      while (!env.source.idle() && tb_cycle - start < 100000) env.cycles(100);
      tb_check(env.source.idle(), "the waiting record did not go on within 100000 cycles");
      env.settle();
      env.counter(CNT_FRAMES_COMMITTED, committed);
      env.stream_status(trigger, status);
      tb_note($sformatf("%0d frames closed by pressure", committed));
      tb_check(committed != 0, "no pressure close with the hot tier reserved");
      tb_check(status[0] && status[21:8] == 1, $sformatf(
               "stream %0d STREAM_STATUS 0x%08h: the frame the waiting record enters was closed",
               trigger, status));
      env.final_check(READ_SEQUENTIAL);
      foreach (streams[i]) expect_frames(streams[i].stream, streams[i].mode, "pressure_modes");
    endtask
  endclass

  // read_interleave: two readers whose bursts alternate between two frames, so that a decode that
  // continues only sequential bursts restarts (DR-16); bytes checked, rate printed with no target
  class kz_test_read_interleave extends kz_mode_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Two frames of 4,096 raw bytes, filled exactly
    task fill(int unsigned stream, kz_model_mode_e mode);
      kz_mode_stream source = add_stream(stream, mode, 2, 0);
      int unsigned bytes = 0;
      env.set_mode(stream, 1, mode, 2);
      while (bytes < 2 * 4096) begin
        kz_record record = source.next();
        int unsigned left = 4096 - bytes % 4096;
        if (record.length() > left || left - record.length() < MODEL_MIN_RECORD) begin
          int unsigned length = left <= MODEL_MAX_RECORD ? left : record.length() - MODEL_MIN_RECORD;
          record = kz_record::make(stream, record.data);
          while (record.data.size() > length) void'(record.data.pop_back());
          while (record.data.size() < length) record.data.push_back(8'h2E);
        end
        bytes += record.length();
        void'(send(record));
      end
      void'(send(source.next()));
    endtask

    virtual task body();
      int unsigned pairs[3][4] = '{'{1, 0, 2, 0}, '{1, 1, 3, 0}, '{2, 1, 3, 1}};
      env.set_frame_limit(4096);
      fill(1, MODEL_LZSS);
      fill(2, MODEL_TS_LZSS);
      fill(3, MODEL_RAW);
      env.close_all();
      env.host.rready_percent = 100;
      env.host.max_outstanding = 4;
      env.host.ar_gap_max = 0;

      foreach (pairs[k]) begin
        kz_read_burst bursts[$];
        kz_frame_seen frames_read[2];
        int unsigned bytes = 0;
        real rate;
        frames_read[0] = env.frames.find(pairs[k][0], pairs[k][1]);
        frames_read[1] = env.frames.find(pairs[k][2], pairs[k][3]);
        if (frames_read[0] == null || frames_read[1] == null ||
            frames_read[0].model == null || frames_read[1].model == null) begin
          tb_fail($sformatf("pair %0d: a frame to read was not committed", k));
          continue;
        end
        for (int offset = 0; offset < 4096; offset += 256)
          for (int r = 0; r < 2; r++)
            bursts.push_back(kz_read_burst::make(
                             read_address(pairs[k][2*r], pairs[k][2*r+1], offset), 63));
        env.issue_and_wait(bursts);
        foreach (bursts[i]) bytes += 4 * bursts[i].beats();
        rate = real'(bytes) / real'(bursts[bursts.size()-1].done_cycle - bursts[0].accept_cycle);
        $display("RATE read interleaved, stream %0d frame %0d with stream %0d frame %0d: %0.3f %s",
                 pairs[k][0], pairs[k][1], pairs[k][2], pairs[k][3], rate,
                 "bytes per cycle (no target), measured by make test");

        // every byte against the committed frame
        foreach (bursts[i]) begin
          byte unsigned content[$] = frames_read[i % 2].model.data;
          bit have[$];
          for (int b = 0; b < 4096; b++) have.push_back(1);
          env.check_burst(bursts[i], 1, 4096, content, have, 1);
        end
      end
      env.final_check(READ_SEQUENTIAL);
    endtask
  endclass

  // TARGETS

  // rate_lzss: LZSS input rate at window 512 on text-like logs, one stream and then a stream
  // switch every 80-byte record, from the first beat to the last commit (DR-2)
  class kz_test_rate_lzss extends kz_mode_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // A text record of exactly `length` bytes, lines taken from the generator
    function kz_record fit(kz_text_gen text, int unsigned length);
      kz_record record = text.next();
      while (record.data.size() < length) begin
        kz_record more = text.next();
        for (int i = 4; i < more.data.size(); i++) record.data.push_back(more.data[i]);
      end
      while (record.data.size() > length) void'(record.data.pop_back());
      return record;
    endfunction

    // Frames filled exactly to the limit, then one short record per stream closes the last. A
    // record_length of 0 takes the generator's own lengths. The goal is printed with the figure.
    task measure(input string label, input kz_model_mode_e mode, input int unsigned stream_list[$],
                 input int unsigned record_length, input int unsigned limit,
                 input int unsigned frames_each, input string goal, output real rate);
      kz_text_gen texts[$];
      int unsigned filled[$];
      int unsigned bytes = 0;
      int unsigned base;
      longint unsigned start, stop;
      kz_axis_item items[$];

      env.set_frame_limit(limit);
      foreach (stream_list[i]) begin
        kz_text_gen text = new(rng.next(), stream_list[i], rng.next());
        texts.push_back(text);
        filled.push_back(0);
        env.set_mode(stream_list[i], 1, mode, 2);
      end

      // records round robin over the streams, every frame exactly full
      for (int f = 0; f < int'(frames_each); f++) begin
        bit more = 1;
        while (more) begin
          more = 0;
          foreach (stream_list[i]) begin
            int unsigned left = limit - filled[i];
            kz_record record;
            if (left == 0) continue;
            record = record_length != 0 ? fit(texts[i], record_length) : texts[i].next();
            if (record.length() > left || left - record.length() < MODEL_MIN_RECORD)
              record = fit(texts[i], left <= MODEL_MAX_RECORD ? left : left - MODEL_MIN_RECORD);
            filled[i] += record.length();
            bytes += record.length();
            items.push_back(kz_axis_item::from_record(record));
            more = 1;
          end
        end
        foreach (filled[i]) filled[i] = 0;
      end
      foreach (stream_list[i]) items.push_back(kz_axis_item::from_record(make_record(stream_list[i], 4)));

      base = env.frames.commits;
      env.source.clear_stats();
      env.source.idle_percent = 0;
      foreach (items[i]) env.source.send(items[i]);
      while (env.source.beats_accepted == 0) env.cycles(1);
      start = env.source.first_accept_cycle;
      while (env.frames.commits - base < frames_each * stream_list.size() &&
             tb_cycle - start < 400000)
        env.cycles(1);
      stop = env.frames.last_commit_cycle;
      rate = real'(bytes) / real'(stop - start);
      tb_check(env.frames.commits - base >= frames_each * stream_list.size(), $sformatf(
               "%s rate %s: %0d of %0d frames committed", mode_label(mode), label,
               env.frames.commits - base, frames_each * stream_list.size()));
      write_figure($sformatf("RATE %s %s: %0d bytes in %0d cycles, %0.3f bytes per cycle%s, %s",
                             mode_label(mode), label, bytes, stop - start, rate, goal,
                             "measured by make test"));
      env.settle();
    endtask

    virtual task body();
      real rate;
      int unsigned switching[$] = '{1, 2, 3, 4, 5, 6, 7, 8};
      string goal = $sformatf(" (target %0.2f)", LZSS_RATE_TARGET);
      measure("one stream", MODEL_LZSS, '{0}, 0, 4096, 6, goal, rate);
      tb_check(rate >= LZSS_RATE_TARGET, $sformatf("LZSS rate on one stream %0.3f below %0.2f",
                                                   rate, LZSS_RATE_TARGET));
      env.final_check(READ_SEQUENTIAL);
      expect_frames(0, MODEL_LZSS, "rate_lzss");

      // a fresh block, so that the hot tier has room for the second run
      env.reset_block();
      env.wait_init_done();
      measure("stream switch every 80-byte record", MODEL_LZSS, switching, 80, 4096, 1, goal,
              rate);
      tb_check(rate >= LZSS_RATE_TARGET, $sformatf(
               "LZSS rate with a stream switch every 80-byte record %0.3f below %0.2f", rate,
               LZSS_RATE_TARGET));
      env.final_check(READ_SEQUENTIAL);
      foreach (switching[i]) expect_frames(switching[i], MODEL_LZSS, "rate_lzss");
    endtask
  endclass

  // rate_decode: sequential 1 KiB bursts over hot LZSS, TS and TS+LZSS frames
  class kz_test_rate_decode extends kz_mode_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      kz_model_mode_e modes[3] = '{MODEL_LZSS, MODEL_TS, MODEL_TS_LZSS};
      int unsigned frames = 2;
      env.set_frame_limit(4096);
      foreach (modes[m]) begin
        kz_mode_stream source = add_stream(m + 1, modes[m], 2, 0);
        int unsigned bytes = 0;
        env.set_mode(m + 1, 1, modes[m], 2);
        while (bytes < frames * 4096) begin
          kz_record record = source.next();
          int unsigned left = 4096 - bytes % 4096;
          // A record that would leave fewer than 4 bytes of the frame is cut or padded instead,
          // because a shorter record than that is dropped at the port.
          if (record.length() > left || (record.length() < left && left - record.length() < 4)) begin
            int unsigned length = left <= MODEL_MAX_RECORD ? left : record.length() - MODEL_MIN_RECORD;
            record = kz_record::make(m + 1, record.data);
            while (record.data.size() > length) void'(record.data.pop_back());
            while (record.data.size() < length) record.data.push_back(8'h20);
          end
          bytes += record.length();
          void'(send(record));
        end
        void'(send(source.next()));
      end
      env.close_all();

      foreach (modes[m]) begin
        int unsigned stream = m + 1;
        kz_read_burst bursts[$];
        longint unsigned start, stop;
        int unsigned bytes = 0;
        real rate;
        env.host.rready_percent  = 100;
        env.host.max_outstanding = 4;
        env.host.ar_gap_max = 0;
        for (int f = 0; f < int'(frames); f++)
          for (int offset = 0; offset < 4096; offset += 1024)
            bursts.push_back(kz_read_burst::make(read_address(stream, f, offset), 255));
        env.issue_and_wait(bursts);
        start = bursts[0].accept_cycle;
        stop = bursts[bursts.size()-1].done_cycle;
        foreach (bursts[i]) bytes += 4 * bursts[i].beats();
        rate = real'(bytes) / real'(stop - start);
        $display("RATE decode %s: %0d bytes in %0d cycles, %0.3f bytes per cycle (target %0.2f), %s",
                 modes[m].name(), bytes, stop - start, rate, RATE_TARGET, "measured by make test");
        tb_check(rate >= RATE_TARGET, $sformatf("decode rate %s %0.3f below %0.2f",
                                                modes[m].name(), rate, RATE_TARGET));

        // the same bursts byte for byte
        for (int f = 0; f < int'(frames); f++) begin
          byte unsigned content[$];
          bit have[$];
          bit [63:0] entry;
          for (int i = 0; i < 4096; i++) begin
            content.push_back(0);
            have.push_back(0);
          end
          for (int b = 0; b < 4; b++) env.check_burst(bursts[4*f+b], 1, 4096, content, have);
          while (content.size() > 4096) void'(content.pop_back());
          env.dir_entry(stream, f, entry);
          env.sb.check_frame(stream, f, entry, content);
        end
        expect_frames(stream, modes[m], "rate_decode");
      end
      env.final_check(READ_SEQUENTIAL);
    endtask
  endclass

  // ts_bits: timestamp code bits per record in the TS frames that the design wrote, against the
  // target for every stream and for the mean over the streams of each frame size
  class kz_test_ts_bits extends kz_mode_test;
    localparam real TS_BITS_TARGET = 1.5;
    int unsigned measured;  // streams measured
    string over[$];  // streams above the target
    real worst;
    string worst_name;

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // A fixed-period stream in which exactly 5% of the samples (rounded) are moved by 1 to 60 ticks
    // either way, as the requirement states it. A chance of 5% for each sample would give some
    // streams of 2,048 records more than 128 moved samples, which no coding rule holds to 1.5 bits.
    function void jittered_stream(input int unsigned stream, input int unsigned period,
                                  input bit [31:0] start, input int unsigned count,
                                  output kz_record records[$]);
      kz_sensor_gen sensor = new(rng.next(), stream, period, start, 0, 0);
      bit moved[] = new[count];
      int unsigned placed = 0;
      records.delete();
      while (placed < (count * 5 + 50) / 100) begin
        int unsigned i = rng.below(count);
        if (moved[i]) continue;
        moved[i] = 1;
        placed++;
      end
      for (int i = 0; i < int'(count); i++) begin
        kz_record record = sensor.next();
        bit [31:0] step = rng.range(1, 60);
        if (moved[i])
          record = kz_record::make_ts(stream, rng.chance(500) ? record.timestamp() + step :
                                      record.timestamp() - step, record.value());
        records.push_back(record);
      end
    endfunction

    // Bits per timestamp of one stream over its TS and TS+LZSS frames in the monitor
    function real stream_bits(input int unsigned stream, input string name,
                              input int unsigned expected_records, output int unsigned bits,
                              output int unsigned records);
      int unsigned unparsed = 0;
      real mean;
      bits = 0;
      records = 0;
      for (int f = 0; f < env.frames.frames[stream].size(); f++) begin
        kz_frame_seen frame = env.frames.frames[stream][f];
        if (frame.mode != MODEL_TS && frame.mode != MODEL_TS_LZSS) continue;
        if (!frame.parsed) begin
          unparsed++;
          continue;
        end
        bits += frame.ts_bits;
        records += 32'({frame.image[7], frame.image[6]}) / MODEL_TS_RECORD;
      end
      tb_check(unparsed == 0, $sformatf("%s: %0d TS frames whose codes did not parse", name,
                                        unparsed));
      tb_check(records == expected_records, $sformatf(
               "%s: %0d timestamps in TS frames, expected %0d", name, records, expected_records));
      mean = records == 0 ? 99.0 : real'(bits) / real'(records);
      measured++;
      if (mean > worst) begin
        worst = mean;
        worst_name = name;
      end
      if (mean > TS_BITS_TARGET) over.push_back($sformatf("%s %0.3f", name, mean));
      return mean;
    endfunction

    // Every stream at or below the target
    function void check_streams();
      string text = "";
      foreach (over[i]) text = {text, "; ", over[i]};
      $display("TS_BITS worst stream %0.3f bits per timestamp (target %0.2f), %s, %0d of %0d streams above the target, measured by make test",
               worst, TS_BITS_TARGET, worst_name, over.size(), measured);
      tb_check(over.size() == 0, $sformatf("%0d of %0d streams above %0.2f bits per timestamp%s",
                                           over.size(), measured, TS_BITS_TARGET, text));
    endfunction

    virtual task body();
      int unsigned periods[7] = '{1, 10, 100, 1000, 10000, 100000, 1000000};
      int unsigned sizes[3] = '{128, 256, 512};
      int unsigned records_each = 2048;
      int unsigned all_bits = 0, all_records = 0;
      real cell_mean;
      watchdog_cycles = tb_cycle + 8_000_000;

      foreach (sizes[z]) begin
        kz_record series[7][$];
        int unsigned total_bits = 0, total_records = 0;
        string line = "";
        if (z != 0) begin
          env.reset_block();
          env.wait_init_done();
        end
        env.set_frame_limit(sizes[z] * MODEL_TS_RECORD);
        foreach (periods[p]) begin
          env.set_mode(p + 1, 1, MODEL_TS, 2);
          jittered_stream(p + 1, periods[p], rng.next(), records_each, series[p]);
        end
        for (int i = 0; i < int'(records_each); i++)
          foreach (series[p]) begin
            void'(send(series[p][i]));
            if (env.source.queue.size() > 64) env.cycles(32);
          end
        env.settle();
        env.final_check(READ_SEQUENTIAL);

        // bits parsed from the payloads the design wrote, per stream
        foreach (periods[p]) begin
          int unsigned bits, records;
          real mean = stream_bits(p + 1, $sformatf(
                                  "stream %0d (period %0d, frames of %0d records)", p + 1,
                                  periods[p], sizes[z]), records_each, bits, records);
          total_bits += bits;
          total_records += records;
          line = {line, $sformatf(" %0.3f", mean)};
        end
        cell_mean = total_records == 0 ? 99.0 : real'(total_bits) / real'(total_records);
        all_bits += total_bits;
        all_records += total_records;
        $display("TS_BITS frames of %0d records: %0.3f bits per timestamp (target %0.2f), %s; streams%s",
                 sizes[z], cell_mean, TS_BITS_TARGET, "measured by make test", line);
        tb_check(cell_mean <= TS_BITS_TARGET, $sformatf(
                 "frames of %0d records: %0.3f bits per timestamp above %0.2f", sizes[z], cell_mean,
                 TS_BITS_TARGET));
      end
      $display("TS_BITS all frames %0.3f bits per timestamp (target %0.2f), %s",
               all_records == 0 ? 99.0 : real'(all_bits) / real'(all_records), TS_BITS_TARGET,
               "measured by make test");
      check_streams();
    endtask
  endclass

  // cam_quarter: comparator banks enabled per cycle at each window
  class kz_test_cam_quarter extends kz_mode_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      env.set_frame_limit(2048);
      for (int w = 0; w < 3; w++) begin
        real mean, most;
        for (int s = 0; s < 4; s++) begin
          kz_mode_stream source = add_stream(8 * w + s, MODEL_LZSS, 2'(w), s % 3);
          env.set_mode(source.stream, 1, MODEL_LZSS, 2'(w));
        end
        cam_cycles = 0;
        cam_bank_cycles = 0;
        cam_most = 0;
        cam_unknown = 0;
        cam_counting = 1;
        for (int i = 0; i < 40; i++) begin
          kz_mode_stream source = streams[streams.size() - 1 - (i % 4)];
          void'(send(source.next(), rng.chance(800) ? 0 : rng.range(1, 50)));
        end
        env.settle();
        env.close_all();
        cam_counting = 0;
        if (cam_cycles == 0 || cam_banks == 0) begin
          tb_fail($sformatf("window %0d: no cycle of the CAM's bank enables was counted", 128 << w));
          continue;
        end
        mean = real'(cam_bank_cycles) / real'(cam_cycles) / real'(cam_banks);
        most = real'(cam_most) / real'(cam_banks);
        $display("CAM window %0d: %0.3f of the comparators enabled per cycle on average, at most %0.3f%s",
                 128 << w, mean, most,
                 w == 0 ? " (target at most 0.25), measured by make test" : "");
        tb_check(cam_unknown == 0, $sformatf("window %0d: bank enables unknown in %0d cycles",
                                             128 << w, cam_unknown));
        if (w == 0)
          tb_check(most <= 0.25, $sformatf(
                   "window 128: %0.3f of the comparators enabled in one cycle, above 0.25", most));
      end
      env.final_check(READ_SEQUENTIAL);
      foreach (streams[i]) expect_frames(streams[i].stream, MODEL_LZSS, "cam_quarter");
    endtask
  endclass

  function automatic kz_test create_mode_test(string name, kz_env env);
    kz_test_modes_random modes_random;
    kz_test_lzss_windows lzss_windows;
    kz_test_lzss_matches lzss_matches;
    kz_test_ts_codes ts_codes;
    kz_test_ts_wrap ts_wrap;
    kz_test_ts_lzss_segments ts_lzss_segments;
    kz_test_mode_change mode_change;
    kz_test_mode_size mode_size;
    kz_test_rate_lzss rate_lzss;
    kz_test_rate_decode rate_decode;
    kz_test_ts_bits ts_bits;
    kz_test_cam_quarter cam_quarter;
    kz_test_pressure_modes pressure_modes;
    kz_test_read_interleave read_interleave;
    case (name)
      "modes_random": begin
        modes_random = new(name, env);
        return modes_random;
      end
      "lzss_windows": begin
        lzss_windows = new(name, env);
        return lzss_windows;
      end
      "lzss_matches": begin
        lzss_matches = new(name, env);
        return lzss_matches;
      end
      "ts_codes": begin
        ts_codes = new(name, env);
        return ts_codes;
      end
      "ts_wrap": begin
        ts_wrap = new(name, env);
        return ts_wrap;
      end
      "ts_lzss_segments": begin
        ts_lzss_segments = new(name, env);
        return ts_lzss_segments;
      end
      "mode_change": begin
        mode_change = new(name, env);
        return mode_change;
      end
      "mode_size": begin
        mode_size = new(name, env);
        return mode_size;
      end
      "rate_lzss": begin
        rate_lzss = new(name, env);
        return rate_lzss;
      end
      "rate_decode": begin
        rate_decode = new(name, env);
        return rate_decode;
      end
      "ts_bits": begin
        ts_bits = new(name, env);
        return ts_bits;
      end
      "cam_quarter": begin
        cam_quarter = new(name, env);
        return cam_quarter;
      end
      "pressure_modes": begin
        pressure_modes = new(name, env);
        return pressure_modes;
      end
      "read_interleave": begin
        read_interleave = new(name, env);
        return read_interleave;
      end
      default: begin
        // further seeds of read_interleave run under names that extend its own
        if (name.len() > 16 && name.substr(0, 15) == "read_interleave_") begin
          read_interleave = new(name, env);
          return read_interleave;
        end
        return null;
      end
    endcase
  endfunction
