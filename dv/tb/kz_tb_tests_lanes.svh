  // INPUT RATE AND CLOSES AT TWO BYTES A CYCLE

  // rate_sweep: RAW and LZSS input at window 512 over records of 4 to 256 bytes, on one stream and
  // with a stream switch every record. The requirements set no figure for these lengths, so the
  // figures are printed and the frames are checked.
  class kz_test_rate_sweep extends kz_test_rate_lzss;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned lengths[6] = '{4, 8, 16, 32, 80, 256};
      kz_model_mode_e modes[2] = '{MODEL_RAW, MODEL_LZSS};
      int unsigned switching[$] = '{1, 2, 3, 4, 5, 6, 7, 8};
      bit fresh = 1;
      real rate;
      watchdog_cycles = tb_cycle + 3_000_000;

      foreach (modes[m])
        foreach (lengths[l]) begin
          // a fresh block for every run, so that the hot tier never fills
          for (int spread = 0; spread < 2; spread++) begin
            if (!fresh) begin
              env.reset_block();
              env.wait_init_done();
            end
            fresh = 0;
            if (spread == 0) begin
              measure($sformatf("one stream, %0d-byte records", lengths[l]), modes[m], '{0},
                      lengths[l], 4096, 2, "", rate);
              env.final_check(READ_SEQUENTIAL);
              expect_frames(0, modes[m], name);
            end else begin
              measure($sformatf("stream switch every %0d-byte record", lengths[l]), modes[m],
                      switching, lengths[l], 1024, 1, "", rate);
              env.final_check(READ_SEQUENTIAL);
              foreach (switching[i]) expect_frames(switching[i], modes[m], name);
            end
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

  function automatic kz_test create_lane_test(string name, kz_env env);
    kz_test_rate_sweep rate_sweep;
    kz_test_closes_in_traffic closes_in_traffic;
    case (name)
      "rate_sweep": begin
        rate_sweep = new(name, env);
        return rate_sweep;
      end
      "closes_in_traffic": begin
        closes_in_traffic = new(name, env);
        return closes_in_traffic;
      end
      default: return null;
    endcase
  endfunction
