  // HEADER CHECK, DEMAND FETCH AND THE STOPPED STATE

  bit figure_open;

  // Figures go to the test's figure file as well as to the log. The file is build/test/<test>/figure
  // unless +FIGURE names another.
  function automatic void write_figure(string text);
    string path;
    int fd;
    $display("FIGURE %s", text);
    if (!$value$plusargs("FIGURE=%s", path)) path = {"build/test/", tb_test_name, "/figure"};
    fd = $fopen(path, figure_open ? "a" : "w");
    if (fd == 0) begin
      tb_note($sformatf("figure file %s could not be opened, the figure is in the log only", path));
      return;
    end
    figure_open = 1;
    $fdisplay(fd, "%s", text);
    $fclose(fd);
  endfunction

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

  function automatic kz_test create_closure_test(string name, kz_env env);
    kz_test_cold_header_bytes cold_header_bytes;
    kz_test_cold_demand_priority cold_demand_priority;
    case (name)
      "cold_header_bytes": begin
        cold_header_bytes = new(name, env);
        return cold_header_bytes;
      end
      "cold_demand_priority": begin
        cold_demand_priority = new(name, env);
        return cold_demand_priority;
      end
      default: return null;
    endcase
  endfunction
