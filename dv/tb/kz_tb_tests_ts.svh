  // TIME-SERIES TESTS

  // One record as the model codes it, for the checks that a test reached its case
  class kz_ts_step;
    int unsigned frame;  // position of its frame in the stream's frames
    int unsigned index;  // record in its frame
    bit [31:0] t;
    bit [31:0] prev_t;  // timestamp of the stream's record before, in any frame
    bit [31:0] grid;  // ref + delta before the record
    bit [31:0] r;
    int unsigned width;
    bit [31:0] delta_before;
    bit [31:0] delta_after;
    bit [31:0] ref_after;
    bit [31:0] first_ts;
    bit [31:0] start_delta;
    bit [31:0] v;
    bit [31:0] prev_v;
    bit [31:0] z;
    kz_ts_rule_e rule;

    function bit reanchored();
      return rule == TS_RULE_ANCHOR || rule == TS_RULE_RAMP;
    endfunction

    function bit moved();
      return rule == TS_RULE_MOVED;
    endfunction

    function bit kept();
      return rule == TS_RULE_KEPT;
    endfunction
  endclass

  class kz_ts_test extends kz_mode_test;
    int unsigned per_frame;  // records per frame, from FRAME_LIMIT
    int unsigned sent[int unsigned];  // records sent per stream

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // A TS stream and a TS+LZSS stream that take the same records
    task setup(int unsigned first, bit [1:0] window, int unsigned records_per_frame);
      per_frame = records_per_frame;
      void'(add_stream(first, MODEL_TS, window, 0));
      void'(add_stream(first + 1, MODEL_TS_LZSS, 2'((32'(window) + 1) % 3), 0));
      configure();
      env.set_frame_limit(per_frame * MODEL_TS_RECORD);
    endtask

    function void pair(int unsigned first, bit [31:0] t, bit [31:0] v);
      void'(send(kz_record::make_ts(first, t, v), rng.chance(800) ? 0 : rng.range(1, 20)));
      void'(send(kz_record::make_ts(first + 1, t, v)));
      sent[first]++;
      sent[first+1]++;
    endfunction

    task pace();
      while (env.source.queue.size() > 32) env.cycles(16);
    endtask

    // The model's codes of the stream's frames that matched the design, one step per record
    function void trace(input int unsigned stream, output kz_ts_step steps[$]);
      bit [31:0] last_t = 0;
      steps.delete();
      for (int f = 0; f < env.frames.frames[stream].size(); f++) begin
        kz_frame_seen seen = env.frames.frames[stream][f];
        kz_ts_state state = new();
        bit [31:0] prev_v = 0;
        if (seen.model == null || !seen.good || !kz_frame::is_ts(seen.model.mode)) continue;
        state.delta = seen.model.start_delta;
        state.open(seen.model.first_ts);
        foreach (seen.model.records[i]) begin
          kz_ts_step step = new();
          step.frame = f;
          step.index = i;
          step.t = seen.model.records[i].timestamp();
          step.v = seen.model.records[i].value();
          step.prev_t = last_t;
          step.prev_v = prev_v;
          step.first_ts = seen.model.first_ts;
          step.start_delta = seen.model.start_delta;
          step.delta_before = state.delta;
          step.grid = state.grid();
          step.r = state.residual(step.t);
          step.width = kz_ts_codec::residual_width(step.r);
          step.rule = state.step(step.t, step.r);
          step.delta_after = state.delta;
          step.ref_after = state.ref_t;
          step.z = kz_ts_codec::zigzag(step.v - prev_v);
          prev_v = step.v;
          last_t = step.t;
          steps.push_back(step);
        end
      end
    endfunction

    // Settles, reads every frame back and traces the TS stream of the pair
    task finish(input int unsigned first, output kz_ts_step steps[$]);
      env.settle();
      env.final_check(READ_SEQUENTIAL);
      foreach (streams[i]) expect_frames(streams[i].stream, streams[i].mode, name);
      trace(first, steps);
      tb_check(steps.size() == sent[first], $sformatf(
               "stream %0d: %0d records in frames that matched the model, %0d sent", first,
               steps.size(), sent[first]));
    endtask

    function void reached(string what, int unsigned count, int unsigned wanted = 1);
      tb_check(count >= wanted, $sformatf("%s: case reached %0d times, expected at least %0d",
                                          what, count, wanted));
      tb_note($sformatf("%s: %0d", what, count));
    endfunction

    // Step k exists and shares its frame with step k - 1
    function bit same_frame(const ref kz_ts_step steps[$], input int k);
      return k > 0 && k < steps.size() && steps[k].frame == steps[k-1].frame;
    endfunction
  endclass

  // ts_jitter_pair: jitter on two consecutive samples, inside a frame and across its open
  class kz_test_ts_jitter_pair extends kz_ts_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int pairs[$] = '{
          5, 5, 5, -5, -60, 60, 1, 2, 60, -1, 30, 31, -7, -7, 63, -64, -64, 63, 60, 60, -1, -60, 45, 0
      };
      int jitter[$];
      int unsigned at[$];  // record of each pair's first sample
      bit [31:0] start = 32'h0100_0000, period = 1000, level = 5000;
      kz_ts_step steps[$];
      int unsigned kept = 0, moved = 0, opened = 0, at_open = 0;

      setup(10, 0, 32);

      // pairs inside frames, then a pair on each side of a frame open and on its first two records
      for (int p = 0; p < pairs.size(); p += 2) begin
        int unsigned k = jitter.size() + 4;
        while (k % per_frame == 0 || k % per_frame == per_frame - 1) k++;
        while (jitter.size() < k) jitter.push_back(0);
        at.push_back(k);
        jitter.push_back(pairs[p]);
        jitter.push_back(pairs[p+1]);
      end
      for (int p = 0; p < 6; p++) begin
        int unsigned k = ((jitter.size() + 3) / per_frame + 1) * per_frame - (p % 2 != 0 ? 0 : 1);
        while (jitter.size() < k) jitter.push_back(0);
        at.push_back(k);
        jitter.push_back(p < 3 ? 20 * p + 3 : -20 * p);
        jitter.push_back(p % 3 == 1 ? -(p + 1) : 7 * p + 1);
      end
      repeat (6) jitter.push_back(0);

      foreach (jitter[k]) begin
        level += rng.range(0, 6) - 3;
        pair(10, start + k * period + 32'(jitter[k]), level);
        pace();
      end
      finish(10, steps);

      // the second sample of each pair as the model coded it
      foreach (at[p]) begin
        int unsigned k = at[p] + 1;
        if (k >= steps.size()) continue;
        if (same_frame(steps, k) && steps[k-1].r != 0 && steps[k].r != 0) begin
          if (steps[k].r != steps[k-1].r && steps[k].kept()) kept++;
          if (steps[k].r == steps[k-1].r && steps[k].moved()) moved++;
        end
        if (steps[k].index == 0) opened++;
        if (steps[k-1].index == 0) at_open++;
      end
      reached("pair of different residuals, grid kept", kept, 3);
      reached("pair of equal residuals, grid moved", moved, 2);
      reached("pair across a frame open", opened, 3);
      reached("pair on the first two records of a frame", at_open, 3);
    endtask
  endclass

  // ts_reanchor_jitter: jitter on the sample before, at and after a re-anchor by a period change
  // or a gap
  class kz_test_ts_reanchor_jitter extends kz_ts_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      // jitter before, at and after the re-anchoring sample, and samples left out before it
      int cases[$] = '{
          1, 0, 0, 0, -1, 0, 0, 0, 30, 0, 0, 0, -60, 0, 0, 0, 0, 0, 1, 0, 0, 0, -60, 0, 0, 0, 30, 0,
          20, 0, -20, 0, -45, 0, -10, 0, 0, 10, 0, 0, 60, 0, 60, 0, 0, 0, 0, 3, 25, 0, 0, 2, 0, 0, -25,
          5, -3, 0, 3, 1
      };
      int unsigned count = cases.size() / 4;
      int unsigned periods[$] = '{1000, 3000, 1000, 50000, 700, 9000, 200, 5000};
      int unsigned segment = 160, middle = 80;
      bit [31:0] t = 32'h0400_0000, period = periods[0], level = 100;
      int unsigned anchor[$];
      int expected_delta[$];
      kz_ts_step steps[$];
      int unsigned index = 0, reanchored = 0, off = 0, ahead = 0, behind = 0, ramps = 0;

      setup(12, 2, segment);

      // a period change or a gap in the middle of each frame, with room after it to learn the
      // period again before the next frame opens
      for (int c = 0; c <= int'(count); c++) begin
        bit [31:0] nominal[$];
        int unsigned next_period = periods[(c + 1) % periods.size()];
        for (int i = 0; i < int'(segment); i++) begin
          if (i == int'(middle) && c < int'(count)) begin
            t += 32'(cases[4*c+3]) * period;
            period = next_period;
          end
          t += period;
          nominal.push_back(t);
        end
        foreach (nominal[i]) begin
          int jitter = 0;
          if (c < int'(count)) begin
            if (i == int'(middle) - 1) jitter = cases[4*c];
            if (i == int'(middle)) jitter = cases[4*c+1];
            if (i == int'(middle) + 1) jitter = cases[4*c+2];
          end
          level += rng.range(0, 10) - 5;
          pair(12, nominal[i] + 32'(jitter), level);
          pace();
        end
        if (c < int'(count)) begin
          anchor.push_back(index + middle);
          expected_delta.push_back(int'(nominal[middle] - nominal[middle-1]) + cases[4*c+1] -
                                   cases[4*c]);
        end
        index += segment;
      end
      finish(12, steps);

      foreach (anchor[c]) begin
        int unsigned k = anchor[c];
        if (k + 1 >= steps.size()) continue;
        if (!steps[k].reanchored()) continue;
        reanchored++;
        if (steps[k].delta_after != 32'(expected_delta[c])) continue;
        if (cases[4*c] != 0 || cases[4*c+1] != 0) off++;
        if (cases[4*c] != 0 && steps[k-1].r != 0) ahead++;
        if (cases[4*c+2] != 0 && steps[k+1].r != 0 && same_frame(steps, k + 1)) behind++;
        for (int i = 1; i <= 3 && k + i < steps.size(); i++)
          if (steps[k+i].rule == TS_RULE_RAMP) ramps++;
      end
      reached("re-anchor at the period change or gap", reanchored, count);
      reached("re-anchor whose delta takes the jitter", off, 10);
      reached("jittered sample before a re-anchor", ahead, 8);
      reached("jittered sample after a re-anchor", behind, 7);
      reached("ramp re-anchor within three records of a re-anchor", ramps, 4);
    endtask
  endclass

  // ts_period_change: small and large changes of the period inside frames and at their first
  // two records
  class kz_test_ts_period_change extends kz_ts_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned periods[$] = '{
          1000, 1001, 1000, 1063, 999, 1063, 998, 1500, 15000, 1500, 1, 1000000, 2, 0, 1000,
          1010, 990
      };
      int unsigned length = 90;
      bit [31:0] t = 32'h0010_0000, level = 7;
      int unsigned change[$];
      kz_ts_step steps[$];
      int unsigned learned = 0, ramps = 0, at_open = 0, at_second = 0;

      setup(14, 1, 512);
      foreach (periods[p]) begin
        int unsigned count = length;
        // the runs of 15000 and of 1 start on a frame's first and second record
        if (p == 7) while ((sent[14] + count) % per_frame != 0) count++;
        if (p == 9) while ((sent[14] + count) % per_frame != 1) count++;
        change.push_back(sent[14]);
        for (int i = 0; i < int'(count); i++) begin
          t += periods[p];
          level += rng.range(0, 2) - 1;
          pair(14, t, level);
          pace();
        end
      end
      change.push_back(sent[14]);
      finish(14, steps);

      // the new period learned by the end of each run, and the residual ramps on the way
      for (int p = 0; p + 1 < change.size(); p++) begin
        int unsigned last = change[p+1] - 1;
        if (last < steps.size() && steps[last].delta_after == periods[p]) learned++;
        else
          tb_note($sformatf("period %0d: delta %0d at the end of its run", periods[p],
                            last < steps.size() ? steps[last].delta_after : 0));
        if (change[p] < steps.size() && steps[change[p]].index == 0) at_open++;
        if (change[p] < steps.size() && steps[change[p]].index == 1) at_second++;
      end
      foreach (steps[k]) if (steps[k].rule == TS_RULE_RAMP) ramps++;
      reached("period learned by the end of its run", learned, periods.size());
      reached("period change on a frame's first record", at_open);
      reached("period change on a frame's second record", at_second);
      reached("re-anchor on a ramp of residuals", ramps, 4);
    endtask
  endclass

  // ts_class_edges: residuals at every class edge, from the grid and after a re-anchor
  class kz_test_ts_class_edges extends kz_ts_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    function void put(kz_ts_planner planner, bit [31:0] residual);
      kz_record record = planner.next(residual, rng.range(0, 20) - 10);
      pair(16, record.timestamp(), record.value());
    endfunction

    virtual task body();
      int edges[$] = '{-64, 63, -65, 64, -256, 255, -257, 256, -2048, 2047, -2049, 2048};
      kz_ts_planner planner;
      kz_ts_step steps[$];
      int unsigned from_grid[int], from_anchor[int], from_kept[int];

      setup(16, 1, 64);
      planner = new(16, per_frame, 32'h7FFF_F000);
      put(planner, 0);
      put(planner, 1000);
      for (int round = 0; round < 2; round++)
        foreach (edges[e])
          for (int way = 0; way < 3; way++) begin
            // room for the case inside the frame, because a frame's first residual is always 0
            while (planner.in_frame == 0 || planner.in_frame + 4 > per_frame) put(planner, 0);
            put(planner, 0);
            if (way == 1) put(planner, e % 2 != 0 ? 1000 : -1000);
            if (way == 2) put(planner, e % 2 != 0 ? 9 : -9);
            put(planner, edges[e]);
            put(planner, 0);
            pace();
          end
      repeat (4) put(planner, 0);
      finish(16, steps);

      foreach (steps[k]) begin
        int r = int'(steps[k].r);
        if (!same_frame(steps, k)) continue;
        if (steps[k-1].r == 0) from_grid[r]++;
        if (steps[k-1].reanchored()) from_anchor[r]++;
        if (steps[k-1].kept()) from_kept[r]++;
      end
      foreach (edges[e]) begin
        reached($sformatf("residual %0d from the grid", edges[e]),
                from_grid.exists(edges[e]) ? from_grid[edges[e]] : 0);
        reached($sformatf("residual %0d after a re-anchor", edges[e]),
                from_anchor.exists(edges[e]) ? from_anchor[edges[e]] : 0);
        reached($sformatf("residual %0d after isolated jitter", edges[e]),
                from_kept.exists(edges[e]) ? from_kept[edges[e]] : 0);
      end
    endtask
  endclass

  // ts_value_edges: value differences at each zigzag class edge on a frame's first record and
  // inside it, values across 2^32, and runs of records that code to 70 bits
  class kz_test_ts_value_edges extends kz_ts_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      bit [31:0] differences[$] = '{
          0, -1, 1, 127, -128, 128, -129, 32767, -32768, 32768, -32769, 32'h7FFF_FFFF,
          32'h8000_0000
      };
      kz_ts_planner planner;
      kz_record record;
      kz_ts_step steps[$];
      int unsigned at_open[bit [31:0]], inner[bit [31:0]];
      int unsigned wrapped = 0, run = 0, longest = 0;

      setup(18, 0, 32);
      planner = new(18, per_frame, 32'h0000_5000);
      foreach (differences[f]) begin
        for (int i = 0; i < int'(per_frame); i++) begin
          bit [31:0] residual = rng.chance(200) ? rng.range(0, 40) - 20 : 0;
          bit [31:0] difference;
          if (i == 0) difference = differences[f];
          else if (i < 14) difference = differences[(f + i) % differences.size()];
          else if (i == 14) difference = 32'hFFFF_FFF0 - planner.prev_v;
          else if (i == 15) difference = 32'h20;
          else if (i == 16) difference = 32'h8000_0000 - 16 - planner.prev_v;
          else if (i == 17) difference = 32;
          else if (i >= 20 && i < 28) begin
            // escape and 32-bit value code: 70 bits a record
            residual = i % 2 != 0 ? 32'h4000_0000 : 32'hC000_0000;
            difference = i % 2 != 0 ? 32'h7000_0000 : 32'h9000_0000;
          end else difference = rng.range(0, 6) - 3;
          record = planner.next(residual, difference, 32'd250);
          pair(18, record.timestamp(), record.value());
          pace();
        end
      end
      finish(18, steps);

      foreach (steps[k]) begin
        bit [31:0] d = steps[k].v - steps[k].prev_v;
        if (steps[k].index == 0) at_open[steps[k].z]++;
        else inner[steps[k].z]++;
        if (steps[k].index != 0 && steps[k].v < steps[k].prev_v && d < 32'h100) wrapped++;
        run = steps[k].width == 32 && steps[k].z >= 32'h1_0000 && same_frame(steps, k) ? run + 1 : 0;
        if (run > longest) longest = run;
      end
      foreach (differences[f]) begin
        bit [31:0] z = kz_ts_codec::zigzag(differences[f]);
        reached($sformatf("zigzag %08h on a frame's first record", z),
                at_open.exists(z) ? at_open[z] : 0);
        reached($sformatf("zigzag %08h inside a frame", z), inner.exists(z) ? inner[z] : 0);
      end
      reached("value across 2^32 by a small difference", wrapped, 13);
      reached("longest run of 70-bit records", longest, 7);
    endtask
  endclass

  // ts_time_back: timestamps that go back by a little, a lot, across 2^32 and at a frame open
  class kz_test_ts_time_back extends kz_ts_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      bit [31:0] period = 1000, t = 32'h0200_0000, level = 40;
      kz_ts_step steps[$];
      int unsigned negative = 0, zero_then = 0, far_back = 0, across = 0, at_open = 0, run = 0;

      setup(20, 2, 32);
      for (int event_kind = 0; event_kind < 14; event_kind++) begin
        // grid samples, then the event
        repeat (10) begin
          t += period;
          pair(20, t, level++);
        end
        case (event_kind % 7)
          0: pair(20, t - 5, level);  // a little before the sample ahead
          1: pair(20, t, level);  // the same timestamp again
          2: begin
            // a lot before, then back to the grid
            pair(20, t - 1_000_000, level);
          end
          3: begin
            // back across 2^32, from just after the wrap to just before it
            t = 32'h0000_0200;
            pair(20, t, level);
            pair(20, 32'hFFFF_FE00, level);
            t = 32'h0000_0A00;
          end
          4: begin
            // a run going back by the period
            repeat (6) begin
              t -= period;
              pair(20, t, level);
            end
          end
          5: begin
            // back on a frame's first record
            while (sent[20] % per_frame != per_frame - 1) begin
              t += period;
              pair(20, t, level);
            end
            t += period;
            pair(20, t, level);
            pair(20, t - 3000, level);
          end
          default: begin
            // back by more than 2^31 ticks, which codes as a step forward
            pair(20, t + 32'h8000_0100, level);
          end
        endcase
        pace();
      end
      repeat (5) begin
        t += period;
        pair(20, t, level);
      end
      finish(20, steps);

      foreach (steps[k]) begin
        int step = int'(steps[k].t - steps[k].prev_t);
        if (k == 0) continue;
        if (steps[k].reanchored() && steps[k].delta_after[31]) negative++;
        if (same_frame(steps, k) && steps[k-1].reanchored() && steps[k-1].delta_after == 0 &&
            steps[k].reanchored())
          zero_then++;
        if (step < -500_000) far_back++;
        if (step < 0 && steps[k].prev_t < 32'h0001_0000 && steps[k].t > 32'hFFFF_0000) across++;
        if (steps[k].index == 0 && step < 0) at_open++;
        if (same_frame(steps, k) && step < 0 && int'(steps[k-1].t - steps[k-1].prev_t) < 0) run++;
      end
      reached("re-anchor to a negative delta", negative, 4);
      reached("re-anchor from a zero delta after an equal timestamp", zero_then, 2);
      reached("timestamp a million ticks back", far_back, 2);
      reached("timestamp back across 2^32", across, 2);
      reached("frame opening before the stream's last timestamp", at_open, 2);
      reached("timestamps going back twice in a row", run, 8);
    endtask
  endclass

  // ts_open_reanchor: frames that open right after their stream re-anchored, so that the new
  // start_delta is what the last record learned
  class kz_test_ts_open_reanchor extends kz_ts_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    function void put(kz_ts_planner planner, bit [31:0] residual, bit [31:0] open_step = 0);
      kz_record record = planner.next(residual, rng.range(0, 2), open_step);
      pair(22, record.timestamp(), record.value());
    endfunction

    virtual task body();
      kz_ts_planner planner;
      kz_ts_step steps[$];
      int unsigned opens[$];
      int unsigned zero = 0, negative = 0, escape = 0, off = 0, matched = 0, second = 0;

      setup(22, 0, 32);
      planner = new(22, per_frame, 32'hF000_0000);
      put(planner, 0);
      put(planner, 1000);
      // 14 events, so that the stream keeps to its 16 frame slots
      for (int event_kind = 0; event_kind < 14; event_kind++) begin
        bit [31:0] open_step = 0;
        while (planner.in_frame != per_frame - 2) put(planner, 0);

        // the last two records of the frame
        case (event_kind % 8)
          0: begin
            put(planner, 0);
            put(planner, 500);
          end
          1: begin
            // delta learned from a jittered sample
            put(planner, 20);
            put(planner, 700);
          end
          2: begin
            // the same timestamp again: delta 0, and the next frame re-anchors at its second record
            put(planner, 0);
            put(planner, -planner.state.delta);
            open_step = 1000;
          end
          3: begin
            put(planner, 0);
            put(planner, -3000);
            open_step = 1000;
          end
          4: begin
            put(planner, 0);
            put(planner, 1_000_000);
          end
          5: begin
            // the new frame's first record jittered as well
            put(planner, -33);
            put(planner, 300);
            open_step = planner.state.delta + 17;
          end
          6: begin
            put(planner, 0);
            put(planner, -2049);
          end
          default: begin
            // a re-anchor on the second record of the next frame instead
            put(planner, 0);
            put(planner, 0);
            put(planner, 0, 4000);
            put(planner, -400);
            continue;
          end
        endcase
        opens.push_back(sent[22]);
        put(planner, 0, open_step);
        if (planner.state.delta == 0) begin
          put(planner, 1000);
          put(planner, 0);
        end
        // back to a period of 1000
        put(planner, 1000 - planner.state.delta);
        pace();
      end
      repeat (4) put(planner, 0);
      finish(22, steps);

      foreach (opens[i]) begin
        int unsigned k = opens[i];
        if (k >= steps.size() || steps[k].index != 0 || !steps[k-1].reanchored()) continue;
        if (steps[k].start_delta != steps[k-1].delta_after) continue;
        matched++;
        if (steps[k].start_delta == 0) zero++;
        if (steps[k].start_delta[31]) negative++;
        if (steps[k].start_delta > 500_000 && !steps[k].start_delta[31]) escape++;
        if (steps[k-1].r != 0 && steps[k-2].r != 0) off++;
      end
      foreach (steps[k]) if (steps[k].index == 1 && steps[k].reanchored()) second++;
      reached("frame opening right after a re-anchor", matched, 13);
      reached("start delta 0", zero, 2);
      reached("negative start delta", negative, 3);
      reached("start delta from an escape", escape, 2);
      reached("start delta learned from a jittered sample", off, 4);
      reached("re-anchor on the second record of a frame", second, 4);
    endtask
  endclass

  // ts_wrap_mid_frame: the 32-bit wrap inside a frame, on the grid, with jitter on either side,
  // at a re-anchor, and with the grid base below zero at the open
  class kz_test_ts_wrap_mid_frame extends kz_ts_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // One frame of samples from first with the period, jitter on the given samples and a new
    // period from sample change on
    task frame_of(bit [31:0] first, bit [31:0] period, int jitter[int], int unsigned change = 0,
                  bit [31:0] new_period = 0);
      bit [31:0] t = first;
      for (int i = 0; i < int'(per_frame); i++) begin
        pair(24, t + 32'(jitter.exists(i) ? jitter[i] : 0), 32'(i) * 3);
        if (change != 0 && i + 1 == int'(change)) period = new_period;
        t += period;
      end
      pace();
    endtask

    virtual task body();
      int none[int];
      int jitter[int];
      kz_ts_step steps[$];
      int unsigned on_grid = 0, kept = 0, reanchored = 0, back = 0, below_zero = 0;

      setup(24, 1, 64);
      // period 1 and period 100 on the grid, the wrap at sample 32
      frame_of(32'hFFFF_FFE0, 1, none);
      frame_of(32'hFFFF_F380, 100, none);

      // the sample before the wrap jittered past it, then the sample after it jittered back
      jitter[31] = 60;
      frame_of(32'hFFFF_F3C0, 100, jitter);
      jitter.delete();
      jitter[32] = -60;
      frame_of(32'hFFFF_F3A0, 100, jitter);
      jitter.delete();
      jitter[31] = 40;
      jitter[32] = -40;
      frame_of(32'hFFFF_F3B0, 100, jitter);
      jitter[31] = 30;
      jitter[32] = 30;
      frame_of(32'hFFFF_F3B0, 100, jitter);
      jitter.delete();
      jitter[32] = -300;
      frame_of(32'hFFFF_8300, 1000, jitter);

      // a period change on the first sample past the wrap, twice, and one before it
      frame_of(32'hFFFF_8300, 1000, none, 32, 5000);
      frame_of(32'hFFFF_8400, 1000, none, 32, 2000);
      frame_of(32'hFFFF_8300, 1000, none, 31, 300);

      // first timestamp below the start delta, so the grid base of the open is below zero
      frame_of(32'h0000_0100, 1000, none);
      frame_of(32'h0000_0010, 1000, none);
      finish(24, steps);

      foreach (steps[k]) begin
        if (!same_frame(steps, k)) continue;
        if (steps[k].t < steps[k].prev_t && int'(steps[k].t - steps[k].prev_t) > 0) begin
          if (steps[k].r == 0) on_grid++;
          if (steps[k].kept() || steps[k].moved()) kept++;
          if (steps[k].reanchored()) reanchored++;
        end
        if (steps[k].t > steps[k].prev_t && steps[k].grid < steps[k].prev_t &&
            int'(steps[k].t - steps[k].prev_t) > 0)
          back++;
      end
      foreach (steps[k])
        if (steps[k].index == 0 && steps[k].first_ts < steps[k].start_delta &&
            !steps[k].start_delta[31])
          below_zero++;
      reached("wrap inside a frame on the grid", on_grid, 2);
      reached("wrap inside a frame by a jittered sample", kept, 3);
      reached("wrap inside a frame at a re-anchor", reanchored, 2);
      reached("sample before the wrap with its grid past it", back, 2);
      reached("frame open with the grid base below zero", below_zero, 2);
    endtask
  endclass

  // ts_ramps: residuals that ramp by a fixed step after a re-anchor, after two nonzero residuals
  // and after a frame open, and sequences that look like ramps and are not
  class kz_test_ts_ramps extends kz_ts_test;
    kz_ts_planner planner;
    int unsigned checked[$];  // record index of each case's last residual
    kz_ts_rule_e wanted[$];  // the rule that the specification gives it
    string label[$];

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    function void put(bit [31:0] residual);
      kz_record record = planner.next(residual, rng.range(0, 4));
      pair(26, record.timestamp(), record.value());
    endfunction

    // A case inside one frame, after a record on the grid
    function void case_of(string what, int residuals[$], kz_ts_rule_e rule);
      while (planner.in_frame == 0 || planner.in_frame + residuals.size() + 2 > per_frame) put(0);
      put(0);
      foreach (residuals[i]) put(residuals[i]);
      checked.push_back(sent[26] - 1);
      wanted.push_back(rule);
      label.push_back(what);
      put(0);
    endfunction

    virtual task body();
      kz_ts_step steps[$];
      int unsigned ramps = 0;

      setup(26, 2, 48);
      planner = new(26, per_frame, 32'h0300_0000);
      put(0);
      put(1000);

      // after a re-anchor: the second residual ramps on the anchor flag
      case_of("anchor, -1, -2", '{1000, -1, -2}, TS_RULE_RAMP);
      case_of("anchor, 5, 10", '{-1000, 5, 10}, TS_RULE_RAMP);
      case_of("anchor, 31, 62", '{700, 31, 62}, TS_RULE_RAMP);
      case_of("anchor, -32, -64", '{-700, -32, -64}, TS_RULE_RAMP);
      case_of("anchor, 20, 40", '{100000, 20, 40}, TS_RULE_RAMP);
      case_of("anchor, 40, 80 leaves the class", '{-2000, 40, 80}, TS_RULE_ANCHOR);
      case_of("anchor, 5, 5", '{1000, 5, 5}, TS_RULE_MOVED);
      case_of("anchor, 5, 11", '{-1000, 5, 11}, TS_RULE_KEPT);
      case_of("anchor, 0, 5, 10", '{1000, 0, 5, 10}, TS_RULE_KEPT);

      // three nonzero residuals
      case_of("5, 8, 11", '{5, 8, 11}, TS_RULE_RAMP);
      case_of("-3, -13, -23", '{-3, -13, -23}, TS_RULE_RAMP);
      case_of("60, 61, 62", '{60, 61, 62}, TS_RULE_RAMP);
      case_of("-50, -10, 30", '{-50, -10, 30}, TS_RULE_RAMP);
      case_of("5, 8, 12", '{5, 8, 12}, TS_RULE_KEPT);

      // not ramps: a clean record first, or a zero between
      case_of("0, 7, 14", '{7, 14}, TS_RULE_KEPT);
      case_of("0, -30, -60", '{-30, -60}, TS_RULE_KEPT);
      case_of("7, 0, -7", '{7, 0, -7}, TS_RULE_KEPT);

      // a ramp that starts with a frame: its history is cleared at the open
      while (planner.in_frame != per_frame - 1) put(0);
      put(1000);
      put(0);
      put(9);
      put(18);
      checked.push_back(sent[26] - 1);
      wanted.push_back(TS_RULE_KEPT);
      label.push_back("frame open, 9, 18");
      put(27);
      checked.push_back(sent[26] - 1);
      wanted.push_back(TS_RULE_RAMP);
      label.push_back("frame open, 9, 18, 27");
      repeat (4) put(0);
      finish(26, steps);

      foreach (checked[i]) begin
        int unsigned k = checked[i];
        if (k >= steps.size()) continue;
        tb_check(steps[k].rule == wanted[i], $sformatf(
                 "%s: rule %s in the model, %s expected", label[i], steps[k].rule.name(),
                 wanted[i].name()));
      end
      foreach (steps[k]) if (steps[k].rule == TS_RULE_RAMP) ramps++;
      reached("re-anchor on a ramp", ramps, 9);
    endtask
  endclass

  // ts_ramp_streams: many streams interleaved record by record and in bursts of one stream, with
  // residuals drawn to make ramps, moved grids, re-anchors and class edges, and frames of 32 to 96
  // records, before and after a reset
  class kz_test_ts_ramp_streams extends kz_ts_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // The next few residuals of a stream
    function void draw(ref int pending[$]);
      int step = int'(rng.range(1, 30)) * (rng.chance(500) ? 1 : -1);
      int start = int'(rng.range(0, 40)) - 20;
      int edges[12] = '{-64, 63, -65, 64, -256, 255, -257, 256, -2048, 2047, -2049, 2048};
      case (rng.below(8))
        0: repeat (rng.range(1, 6)) pending.push_back(0);
        1: begin
          // after a re-anchor
          pending.push_back(rng.chance(500) ? 700 : -700);
          for (int i = 1; i <= 3; i++) pending.push_back(i * step);
        end
        2: for (int i = 0; i < 4; i++) pending.push_back(start + i * step);
        3: begin
          pending.push_back(start);
          pending.push_back(start);
        end
        4: pending.push_back(edges[rng.below(12)]);
        5: begin
          // looks like a ramp and is not
          pending.push_back(0);
          pending.push_back(step);
          pending.push_back(2 * step);
        end
        6: pending.push_back(rng.chance(500) ? 100000 : -100000);
        default: pending.push_back(int'(rng.range(0, 20)) - 10);
      endcase
    endfunction

    task phase(int unsigned count, int unsigned records_each, output int unsigned rules[5],
               output int unsigned bursts);
      kz_ts_planner planners[$];
      int pending[$][$];
      int unsigned left[$], ids[$];
      int unsigned total = 0;
      int unsigned frame_records = rng.range(32, 96);
      bit used[int unsigned];
      foreach (rules[i]) rules[i] = 0;
      bursts = 0;

      env.set_frame_limit(frame_records * MODEL_TS_RECORD);
      while (ids.size() < count) begin
        int unsigned stream = rng.below(STREAMS);
        if (used.exists(stream)) continue;
        used[stream] = 1;
        ids.push_back(stream);
      end
      foreach (ids[i]) begin
        kz_ts_planner planner = new(ids[i], frame_records, rng.next());
        kz_model_mode_e mode = rng.chance(500) ? MODEL_TS : MODEL_TS_LZSS;
        env.set_mode(ids[i], 1, mode, 2'(rng.below(3)));
        planners.push_back(planner);
        pending.push_back('{});
        left.push_back(records_each);
        total += records_each;
      end

      // bursts of one stream back to back, or a new stream for every record
      while (total != 0) begin
        int unsigned pick = rng.below(count);
        int unsigned burst = rng.chance(300) ? rng.range(2, 8) : 1;
        if (left[pick] == 0) continue;
        if (burst > 1) bursts++;
        for (int b = 0; b < int'(burst) && left[pick] != 0; b++) begin
          kz_record record;
          int residual;
          if (pending[pick].size() == 0) draw(pending[pick]);
          residual = pending[pick].pop_front();
          record = planners[pick].next(residual, rng.chance(900) ? rng.range(0, 8) - 4 : rng.next(),
                                       rng.chance(100) ? rng.range(1, 5000) : 0);
          void'(send(record, burst > 1 || rng.chance(700) ? 0 : rng.range(1, 10)));
          left[pick]--;
          total--;
        end
        while (env.source.queue.size() > 16) env.cycles(4);
      end
      env.settle();
      env.final_check(READ_SEQUENTIAL);

      foreach (ids[i]) begin
        kz_ts_step steps[$];
        trace(ids[i], steps);
        tb_check(steps.size() == records_each, $sformatf(
                 "stream %0d: %0d records in frames that matched the model, %0d sent", ids[i],
                 steps.size(), records_each));
        foreach (steps[k]) rules[steps[k].rule]++;
      end
    endtask

    virtual task body();
      int unsigned rules[5], more[5];
      int unsigned bursts, more_bursts;
      phase(24, 300, rules, bursts);
      env.reset_block();
      env.wait_init_done();
      phase(40, 150, more, more_bursts);
      foreach (rules[i]) rules[i] += more[i];
      reached("re-anchor on a ramp", rules[TS_RULE_RAMP], 100);
      reached("re-anchor", rules[TS_RULE_ANCHOR], 100);
      reached("grid moved", rules[TS_RULE_MOVED], 50);
      reached("grid kept", rules[TS_RULE_KEPT], 100);
      reached("bursts of one stream", bursts + more_bursts, 100);
    endtask
  endclass

  // ts_read_resume: frames of ramp-heavy residuals read back in short sequential bursts, so that
  // the decode continues from a burst end at every byte of a record
  class kz_test_ts_read_resume extends kz_test_ts_ramp_streams;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Sequential bursts over the frame: one byte, three halfwords, 1 to 5 words or one record each
    function void plan(int unsigned kind, int unsigned stream, bit [13:0] seq, int unsigned length,
                       output kz_read_burst bursts[$]);
      int unsigned offset = 0;
      bursts.delete();
      while (offset < length) begin
        bit [2:0] size = kind == 0 ? 3'd0 : (kind == 1 ? 3'd1 : 3'd2);
        int unsigned beats = kind == 0 ? 1 : (kind == 1 ? 3 : (kind == 2 ? rng.range(1, 5) : 2));
        int unsigned left = (length - offset) >> size;
        if (left == 0) begin
          size  = 0;
          beats = length - offset;
        end else if (beats > left) beats = left;
        bursts.push_back(kz_read_burst::make(read_address(stream, seq, offset), 8'(beats - 1), size));
        offset += beats << size;
      end
    endfunction

    virtual task body();
      int unsigned ids[4] = '{30, 31, 32, 33};
      kz_ts_planner planners[4];
      int pending[4][$];
      int unsigned frame_records = 64, resumed = 0, frames_read = 0;

      env.set_frame_limit(frame_records * MODEL_TS_RECORD);
      foreach (ids[i]) begin
        env.set_mode(ids[i], 1, i % 2 != 0 ? MODEL_TS_LZSS : MODEL_TS, 2'(i % 3));
        planners[i] = new(ids[i], frame_records, rng.next());
      end
      for (int k = 0; k < 4 * int'(frame_records); k++)
        foreach (ids[i]) begin
          if (pending[i].size() == 0) draw(pending[i]);
          void'(send(planners[i].next(pending[i].pop_front(), rng.range(0, 8) - 4)));
          while (env.source.queue.size() > 16) env.cycles(4);
        end
      env.settle();
      env.close_all();

      // every frame in each of the four burst shapes, one to four bursts in flight
      foreach (ids[i])
        for (int seq = 0; seq < 4; seq++) begin
          kz_frame_seen written = env.frames.find(ids[i], 14'(seq));
          bit [63:0] entry;
          if (written == null || written.model == null) begin
            tb_fail($sformatf("stream %0d frame %0d: no commit seen", ids[i], seq));
            continue;
          end
          env.dir_entry(ids[i], 14'(seq), entry);
          for (int kind = 0; kind < 4; kind++) begin
            kz_read_burst bursts[$];
            byte unsigned bytes[$];
            bit have[$];
            bytes = written.model.data;
            while (bytes.size() < 4096) bytes.push_back(0);
            foreach (bytes[b]) have.push_back(b < written.model.data.size());
            plan(kind, ids[i], 14'(seq), written.model.data.size(), bursts);
            env.host.max_outstanding = rng.range(1, 4);
            env.issue_and_wait(bursts);
            foreach (bursts[b]) env.check_burst(bursts[b], 1, 32'(entry[29:17]), bytes, have, 1);
            resumed += bursts.size() - 1;
            frames_read++;
          end
        end
      env.host.max_outstanding = 4;
      reached("frames read in short bursts", frames_read, 64);
      reached("bursts that continue the decode", resumed, 4000);
      env.final_check(READ_SEQUENTIAL);
      foreach (ids[i]) begin
        kz_ts_step steps[$];
        int unsigned ramps = 0;
        trace(ids[i], steps);
        foreach (steps[k]) if (steps[k].rule == TS_RULE_RAMP) ramps++;
        reached($sformatf("stream %0d: re-anchor on a ramp", ids[i]), ramps, 10);
      end
    endtask
  endclass

  // ts_mode_switch: a stream that leaves the time-series modes for RAW and LZSS frames and comes
  // back, and records that a TS frame drops. Only records coded in a time-series mode move the
  // stream's state, so the delta carries over the other frames.
  class kz_test_ts_mode_switch extends kz_ts_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Records of 8 bytes on a grid of the period from t, with a few jittered
    task series(input int unsigned stream, input int unsigned count, input bit [31:0] period,
                inout bit [31:0] t);
      repeat (count) begin
        t += period;
        void'(send(kz_record::make_ts(stream, rng.chance(100) ? t + rng.range(1, 40) : t,
                                      32'(rng.range(0, 300))), rng.chance(800) ? 0 : 3));
        pace();
      end
    endtask

    virtual task body();
      kz_model_mode_e modes[7] = '{
          MODEL_TS, MODEL_TS, MODEL_RAW, MODEL_TS_LZSS, MODEL_LZSS, MODEL_TS, MODEL_RAW
      };
      bit [31:0] periods[7] = '{1000, 1000, 0, 3000, 0, 1000, 0};
      int unsigned stream = 36;
      bit [31:0] t = 32'h5000_0000;
      kz_frame_seen frames[$];
      int unsigned carried = 0;

      per_frame = 32;
      env.set_frame_limit(per_frame * MODEL_TS_RECORD);
      env.set_mode(stream, 1, MODEL_TS, 1);

      // each frame's mode is written while the frame before it is open
      foreach (modes[f]) begin
        if (periods[f] == 0) begin
          // 8-byte records whose timestamps would move a time-series state a long way
          repeat (per_frame) begin
            void'(send(kz_record::make_ts(stream, rng.next(), rng.next())));
            pace();
          end
        end else begin
          series(stream, per_frame / 2, periods[f], t);
          if (modes[f] == MODEL_TS) begin
            // records of a length that the TS frame drops
            void'(send(make_record(stream, 12), 0, EXPECT_DROP_MODE));
            void'(send(make_record(stream, 4), 0, EXPECT_DROP_MODE));
          end
          series(stream, per_frame / 2, periods[f], t);
        end
        if (f + 1 < $size(modes)) begin
          // nothing buffered, so that the write applies from the next frame
          env.settle();
          env.set_mode(stream, 1, modes[f+1], 2'(f % 3));
        end
      end
      env.settle();
      env.final_check(READ_SEQUENTIAL);

      // the delta at the end of the last time-series frame is the next one's start delta
      frames = env.frames.frames[stream];
      tb_check(frames.size() == $size(modes), $sformatf("stream %0d: %0d frames, expected %0d",
                                                         stream, frames.size(), $size(modes)));
      for (int f = 0; f < frames.size() && f < $size(modes); f++) begin
        tb_check(frames[f].model != null && frames[f].good && frames[f].model.mode == modes[f],
                 $sformatf("stream %0d frame %0d: not a %s frame that matched the model", stream,
                           f, modes[f].name()));
      end
      if (frames.size() >= 6 && frames[5].model != null && frames[3].model != null) begin
        kz_ts_step steps[$];
        bit [31:0] end_delta[int];
        trace(stream, steps);
        foreach (steps[k]) end_delta[steps[k].frame] = steps[k].delta_after;
        if (end_delta.exists(1) && frames[3].model.start_delta == end_delta[1]) carried++;
        if (end_delta.exists(3) && frames[5].model.start_delta == end_delta[3]) carried++;
        tb_check(end_delta.exists(1) && end_delta[1] == 1000 && end_delta.exists(3) &&
                 end_delta[3] == 3000, "the time-series frames did not learn their periods");
      end
      reached("start delta carried over a RAW or LZSS frame", carried, 2);
    endtask
  endclass

  // ts_bits_streams: bits per timestamp over many streams of random period, frame size and start
  class kz_test_ts_bits_streams extends kz_test_ts_bits;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Decades drawn evenly, so that every period from 1 to 10^6 is as likely as its decade
    function int unsigned draw_period();
      int unsigned decade = 1;
      repeat (rng.below(6)) decade *= 10;
      return rng.range(decade, 10 * decade);
    endfunction

    virtual task body();
      int unsigned rounds = 16, records_each = 2048;
      localparam int unsigned per_round = 8;
      int unsigned wraps = 0, all_bits = 0, all_records = 0;
      longint unsigned first_cycle = tb_cycle;
      watchdog_cycles = tb_cycle + 40_000_000;
      void'($system("date '+TS_BITS start of the streams, wall clock %T'"));

      for (int round = 0; round < int'(rounds); round++) begin
        kz_record series[8][$];
        int unsigned ids[$], periods[$];
        int unsigned frame_records = round == 0 ? 128 : (round == 1 ? 512 : rng.range(128, 512));
        string names[$];
        if (round != 0) begin
          env.reset_block();
          env.wait_init_done();
        end
        env.set_frame_limit(frame_records * MODEL_TS_RECORD);

        // period 1 and 10^6 in the first round, and every third stream across 2^32
        for (int s = 0; s < int'(per_round); s++) begin
          int unsigned stream = (round * per_round + s) % STREAMS;
          int unsigned period = round == 0 && s == 0 ? 1 : (round == 0 && s == 1 ? 1_000_000 :
                                                           draw_period());
          longint unsigned span = longint'(records_each) * period;
          bit [31:0] start = s % 3 == 0 ? 32'(64'h1_0000_0000 - rng.range(1, 32'(span - 1))) :
              rng.next();
          kz_model_mode_e mode = s % 2 != 0 ? MODEL_TS_LZSS : MODEL_TS;
          if (longint'(start) + span >= 64'h1_0000_0000) wraps++;
          env.set_mode(stream, 1, mode, 2'(rng.below(3)));
          jittered_stream(stream, period, start, records_each, series[s]);
          ids.push_back(stream);
          periods.push_back(period);
          names.push_back($sformatf("stream %0d (%s, period %0d, frames of %0d records, start %08h)",
                                    stream, mode == MODEL_TS ? "TS" : "TS+LZSS", period,
                                    frame_records, start));
        end
        for (int i = 0; i < int'(records_each); i++)
          foreach (series[s]) begin
            void'(send(series[s][i]));
            if (env.source.queue.size() > 64) env.cycles(32);
          end
        env.settle();
        env.final_check(READ_SEQUENTIAL);

        foreach (ids[s]) begin
          int unsigned bits, records;
          void'(stream_bits(ids[s], names[s], records_each, bits, records));
          all_bits += bits;
          all_records += records;
        end
      end
      $display("TS_BITS %0d streams of %0d records: mean %0.3f bits per timestamp (target %0.2f), %0d cross 2^32, %0d cycles, measured by make test",
               measured, records_each,
               all_records == 0 ? 99.0 : real'(all_bits) / real'(all_records), TS_BITS_TARGET,
               wraps, tb_cycle - first_cycle);
      void'($system("date '+TS_BITS end of the streams, wall clock %T'"));
      tb_check(all_records != 0 && real'(all_bits) / real'(all_records) <= TS_BITS_TARGET,
               "mean bits per timestamp over the streams above the target");
      tb_check(wraps >= rounds * per_round / 3, $sformatf("only %0d streams cross 2^32", wraps));
      check_streams();
    endtask
  endclass

  function automatic kz_test create_ts_test(string name, kz_env env);
    kz_test_ts_jitter_pair jitter_pair;
    kz_test_ts_reanchor_jitter reanchor_jitter;
    kz_test_ts_period_change period_change;
    kz_test_ts_class_edges class_edges;
    kz_test_ts_value_edges value_edges;
    kz_test_ts_time_back time_back;
    kz_test_ts_open_reanchor open_reanchor;
    kz_test_ts_wrap_mid_frame wrap_mid_frame;
    kz_test_ts_ramps ramps;
    kz_test_ts_ramp_streams ramp_streams;
    kz_test_ts_read_resume read_resume;
    kz_test_ts_mode_switch mode_switch;
    kz_test_ts_bits_streams bits_streams;
    case (name)
      "ts_jitter_pair": begin
        jitter_pair = new(name, env);
        return jitter_pair;
      end
      "ts_reanchor_jitter": begin
        reanchor_jitter = new(name, env);
        return reanchor_jitter;
      end
      "ts_period_change": begin
        period_change = new(name, env);
        return period_change;
      end
      "ts_class_edges": begin
        class_edges = new(name, env);
        return class_edges;
      end
      "ts_value_edges": begin
        value_edges = new(name, env);
        return value_edges;
      end
      "ts_time_back": begin
        time_back = new(name, env);
        return time_back;
      end
      "ts_open_reanchor": begin
        open_reanchor = new(name, env);
        return open_reanchor;
      end
      "ts_wrap_mid_frame": begin
        wrap_mid_frame = new(name, env);
        return wrap_mid_frame;
      end
      "ts_ramps": begin
        ramps = new(name, env);
        return ramps;
      end
      "ts_ramp_streams": begin
        ramp_streams = new(name, env);
        return ramp_streams;
      end
      "ts_read_resume": begin
        read_resume = new(name, env);
        return read_resume;
      end
      "ts_mode_switch": begin
        mode_switch = new(name, env);
        return mode_switch;
      end
      "ts_bits_streams": begin
        bits_streams = new(name, env);
        return bits_streams;
      end
      default: begin
        // further runs of ts_ramp_streams, such as one from a random state of every flop
        if (name.len() > 16 && name.substr(0, 15) == "ts_ramp_streams_") begin
          ramp_streams = new(name, env);
          return ramp_streams;
        end
        return null;
      end
    endcase
  endfunction
