  // READ PINS AND THE FREE OF MIGRATED FRAMES

  // BASE OF THE PIN TESTS
  class kz_pin_test extends kz_tier_test;
    localparam int unsigned RECORD_BYTES = 200;
    localparam int unsigned FRAME_BYTES_LIMIT = 256;
    localparam int unsigned IDLE_QUIET = 64;

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Every write burst is taken at once and answered OKAY two cycles after its last beat
    function void quick_cold();
      env.cold.latency = 2;
      env.cold.latency_max = 2;
      env.cold.aw_delay_max = 0;
      env.cold.w_delay_max = 0;
      env.cold.ready_percent = 100;
      env.cold.valid_percent = 100;
    endfunction

    // QACTIVE low for IDLE_QUIET cycles in a row
    task wait_block_idle(string when, int unsigned limit = 40000);
      longint unsigned start = tb_cycle;
      int unsigned quiet = 0;
      while (quiet < IDLE_QUIET && tb_cycle - start < limit) begin
        env.cycles(1);
        quiet = env.q.vif.cb.qactive === 1'b0 ? quiet + 1 : 0;
      end
      if (quiet < IDLE_QUIET)
        tb_fail($sformatf("block not idle within %0d cycles %s", limit, when));
    endtask

    // Records of RECORD_BYTES, closed by FLUSH_ALL, with the model frame of each. A second
    // record never fits under FRAME_LIMIT 256, so the frame plan gives one frame per record.
    task one_page_frames(input int unsigned stream, input int unsigned count,
                         output kz_frame models[$]);
      kz_axis_item items[$];
      kz_uints_t lengths, starts;
      bit [31:0] status;
      models.delete();
      for (int i = 0; i < count; i++) begin
        items.push_back(good(stream, RECORD_BYTES));
        lengths.push_back(RECORD_BYTES);
      end
      env.wait_source_idle();
      env.cycles(2 * RECORD_BYTES * count + 300);
      env.flush_all();
      wait_block_idle($sformatf("after the frames of stream %0d", stream));

      starts = kz_frame_plan::limit_starts(lengths, FRAME_BYTES_LIMIT);
      tb_check_equal(starts.size(), count, "frames planned for one record each");
      foreach (items[i]) begin
        kz_frame frame = new(stream, MODEL_RAW, 0, 14'(i));
        frame.add_record(items[i].record);
        void'(frame.encode());
        tb_check_equal(frame.pages(), 1, $sformatf("model pages of stream %0d frame %0d", stream, i));
        models.push_back(frame);
      end
      env.stream_status(stream, status);
      tb_check(!status[0] && status[21:8] == count, $sformatf(
               "stream %0d after the flush: OPEN %0b NEXT_SEQ %0d, expected 0 and %0d", stream,
               status[0], status[21:8], count));
    endtask

    // Entry against the model frame in state HOT, with its own page numbers
    task expect_hot(kz_frame frame, string when);
      bit [63:0] entry;
      env.dir_entry(frame.stream, frame.seq, entry);
      tb_check(entry_holds(entry, frame.seq) && entry[2:0] == MODEL_HOT, $sformatf(
               "stream %0d frame %0d %s: entry 0x%016h, expected HOT", frame.stream, frame.seq,
               when, entry));
      board.check_entry(frame, entry, null);
    endtask

    // Entry against the model frame in state COLD at the block that the ring pointer gives
    task expect_cold(input kz_frame frame, input int unsigned block, input string when,
                     output bit [63:0] entry);
      kz_tier_entry_model model = kz_tier_entry_model::from_frame(frame, MODEL_COLD, 24'(block));
      env.dir_entry(frame.stream, frame.seq, entry);
      if (entry != model.pack())
        tb_fail($sformatf(
                "stream %0d frame %0d %s: entry 0x%016h (%s), model COLD at block %0d 0x%016h",
                frame.stream, frame.seq, when, entry, state_name(entry), block, model.pack()));
    endtask

    static function string state_name(bit [63:0] entry);
      kz_model_state_e state = kz_model_state_e'(entry[2:0]);
      string text = state.name();
      if (entry[2:0] > 3'd4) return $sformatf("state %0d", entry[2:0]);
      return text.substr(6, text.len() - 1);
    endfunction

    task used_pages(output int unsigned used, output int unsigned reserved);
      bit [31:0] usage;
      env.reg_read(ADDR_HOT_USAGE, usage);
      used = usage[8:0];
      reserved = usage[24:16];
    endtask

    task expect_usage(int unsigned expected, string when);
      int unsigned used, reserved;
      used_pages(used, reserved);
      tb_check_equal(used, expected, $sformatf("HOT_USAGE used pages %s", when));
      tb_check_equal(reserved, 0, $sformatf("HOT_USAGE reserved pages %s", when));
    endtask

    task wait_accepted(kz_read_burst burst, int unsigned limit);
      longint unsigned start = tb_cycle;
      while (burst.accept_cycle == 0 && tb_cycle - start < limit) env.cycles(1);
      if (burst.accept_cycle == 0)
        tb_fail($sformatf("%s not accepted within %0d cycles", burst.to_string(), limit));
    endtask

    task wait_done(kz_read_burst burst, int unsigned limit);
      longint unsigned start = tb_cycle;
      while (!burst.done && tb_cycle - start < limit) env.cycles(1);
      if (!burst.done)
        tb_fail($sformatf("%s not ended within %0d cycles of RREADY high", burst.to_string(),
                          limit));
    endtask

    // A whole frame from the cold ring: the entry, the image migration wrote and the ring's
    // copy against the model frame, then every byte through the slave against the records
    task read_cold(kz_frame frame, int unsigned block);
      kz_cold_attempt attempt = env.cold.tracker.find(frame.stream, frame.seq, ATTEMPT_DONE);
      kz_read_burst bursts[$];
      byte unsigned content[$] = frame.data;
      bit [63:0] entry;
      bit have[$];
      expect_cold(frame, block, "before its cold read", entry);
      if (attempt == null) begin
        tb_fail($sformatf("stream %0d frame %0d COLD with no migration of it finished",
                          frame.stream, frame.seq));
        return;
      end
      board.compare_image(frame, attempt);
      board.check_ring(attempt);
      env.plan_reads(frame.stream, frame.seq, frame.raw_len, READ_SEQUENTIAL, bursts);
      env.issue_and_wait(bursts);
      foreach (bursts[i]) env.check_burst(bursts[i], 1, frame.raw_len, content, have, 1);
    endtask
  endclass

  // pin_free_order: a read burst of frame 0 held with RREADY low while MIGRATE_ALL takes frames
  // 0 to 7 of one stream. Every frame goes COLD, and only the pinned frame keeps its page until
  // the burst's last beat.
  class kz_test_pin_free_order extends kz_pin_test;
    localparam int unsigned STREAM = 7;
    localparam int unsigned FRAMES = 8;
    localparam int unsigned MIGRATE_DELAY = 50;
    localparam int unsigned HOLD_CYCLES = 5000;

    // The pin ends with the burst's last beat, and a one-page free is a few table and page list
    // steps behind it. The specification gives no figure, so 200 cycles is taken as ample for
    // those steps and still short against the 5,000 cycles that the page was held.
    localparam int unsigned FREE_BOUND = 200;

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      kz_frame models[$];
      kz_read_burst held;
      bit [63:0] entry;
      string states = "";
      int unsigned used, reserved;
      longint unsigned migrate_cycle;
      byte unsigned content[$];
      bit have[$];

      // CONFIGURATION
      env.set_frame_limit(FRAME_BYTES_LIMIT);
      set_ring(32'h0000_0000, 1000);
      env.set_mode(STREAM, 1, MODEL_RAW, 0);
      quick_cold();

      // EIGHT HOT FRAMES
      one_page_frames(STREAM, FRAMES, models);
      foreach (models[i]) expect_hot(models[i], "after FLUSH_ALL");
      expect_usage(FRAMES, "after FLUSH_ALL");

      // HELD READ OF FRAME 0
      env.host.rready_hold = 1;
      held = kz_read_burst::make(read_address(STREAM, 0, 0), 8'(RECORD_BYTES - 1), 3'd0);
      env.host.read(held);
      wait_accepted(held, 2000);
      while (tb_cycle < held.accept_cycle + MIGRATE_DELAY) env.cycles(1);

      // MIGRATE_ALL WHILE THE PIN HOLDS
      migrate_all();
      migrate_cycle = tb_cycle;
      while (tb_cycle < migrate_cycle + HOLD_CYCLES) env.cycles(1);
      tb_check(!held.done, "the held burst ended with RREADY low");
      foreach (models[i]) begin
        expect_cold(models[i], i, "with frame 0 pinned", entry);
        states = {states, " ", state_name(entry)};
      end
      used_pages(used, reserved);
      tb_note($sformatf(
              "%0d cycles after MIGRATE_ALL with RREADY low: frames 0 to %0d%s, %0d used pages, %0d frames with every write answered OKAY",
              HOLD_CYCLES, FRAMES - 1, states, used, env.cold.tracker.migrated));
      tb_check_equal(used, 1, "HOT_USAGE used pages with frame 0 pinned");
      tb_check_equal(reserved, 0, "HOT_USAGE reserved pages with frame 0 pinned");

      // RELEASE
      env.host.rready_hold = 0;
      wait_done(held, 4000);
      content = models[0].data;
      env.check_burst(held, 1, models[0].raw_len, content, have, 1);
      do used_pages(used, reserved); while (used != 0 && tb_cycle <= held.done_cycle + FREE_BOUND);
      if (used != 0)
        tb_fail($sformatf("HOT_USAGE still shows %0d used pages %0d cycles after the held burst's last beat",
                          used, tb_cycle - held.done_cycle));
      else
        tb_note($sformatf("HOT_USAGE at 0 within %0d cycles of the held burst's last beat",
                          tb_cycle - held.done_cycle));

      // EVERY FRAME BACK FROM THE RING
      foreach (models[i]) read_cold(models[i], i);
      board.final_check(1);
    endtask
  endclass

  // pin_free_sweep: the held read of frame 0 is issued one cycle later at every step, from before
  // the write response of frame 0 to after its free, while MIGRATE_ALL takes frames 0 to 3 of a
  // fresh stream. Whenever the pin lands, the later frames must go COLD and give their pages back.
  // The steps are sorted by what the ports show: the AR handshake against the B handshake of
  // frame 0, and whether a page stayed in use while RREADY was low.
  class kz_test_pin_free_sweep extends kz_pin_test;
    localparam int unsigned FRAMES = 4;
    localparam int unsigned STEPS = STREAMS - 1;
    localparam int FIRST_OFFSET = -16;  // first AR against the B of frame 0 with no read
    localparam int unsigned FREE_BOUND = 200;  // as in pin_free_order

    // With no read the four frames leave no page in use some 150 cycles after MIGRATE_ALL, as
    // the step with no read prints, so RREADY is held for more than ten times that.
    localparam int unsigned HOLD_CYCLES = 2000;

    int unsigned block;  // ring pointer
    int unsigned before_answer;
    int unsigned while_pending;
    int unsigned after_free;
    int unsigned swap_held;  // steps with a later frame MIGRATING after every write answered OKAY
    int unsigned free_held;  // steps with more than the pinned frame's page in use

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // With no read, every frame goes COLD and every page is freed. Returns the cycles from
    // MIGRATE_ALL to the B response of frame 0.
    task reference(input int unsigned stream, output int unsigned answer_delay);
      kz_frame models[$];
      kz_cold_attempt first;
      bit [63:0] entry;
      int unsigned used, reserved;
      longint unsigned migrate_cycle;
      one_page_frames(stream, FRAMES, models);
      migrate_all();
      migrate_cycle = tb_cycle;
      do begin
        env.cycles(4);
        used_pages(used, reserved);
      end while (used != 0 && tb_cycle < migrate_cycle + HOLD_CYCLES);
      tb_check_equal(used, 0, "HOT_USAGE used pages after MIGRATE_ALL with no read");
      tb_note($sformatf("no read: every page free %0d cycles after MIGRATE_ALL",
                        tb_cycle - migrate_cycle));
      foreach (models[i]) expect_cold(models[i], block + i, "with no read", entry);
      block += FRAMES;
      first = env.cold.tracker.find(6'(stream), 0, ATTEMPT_DONE);
      answer_delay = 0;
      if (first == null) tb_fail($sformatf("stream %0d frame 0 never migrated", stream));
      else answer_delay = first.end_cycle - migrate_cycle;
    endtask

    task step(int unsigned stream, int offset);
      kz_frame models[$];
      kz_read_burst held;
      kz_cold_attempt first;
      bit [63:0] entry;
      string states = "";
      bit swap_stuck = 0;
      int unsigned used, reserved;
      int delta;
      longint unsigned migrate_cycle;
      byte unsigned content[$];
      bit have[$];

      one_page_frames(stream, FRAMES, models);
      env.host.rready_hold = 1;
      held = kz_read_burst::make(read_address(stream, 0, 0), 8'(RECORD_BYTES - 1), 3'd0);
      migrate_all();
      migrate_cycle = tb_cycle;
      while (tb_cycle < migrate_cycle + offset) env.cycles(1);
      env.host.read(held);
      wait_accepted(held, 2000);
      while (tb_cycle < migrate_cycle + HOLD_CYCLES) env.cycles(1);

      // WHILE RREADY IS LOW
      tb_check(!held.done, $sformatf("stream %0d: the held burst ended with RREADY low", stream));
      foreach (models[i]) begin
        kz_cold_attempt attempt = env.cold.tracker.find(6'(stream), 14'(i), ATTEMPT_DONE);
        expect_cold(models[i], block + i, "with frame 0 pinned", entry);
        states = {states, " ", state_name(entry)};
        if (i != 0 && attempt != null && entry[2:0] == MODEL_MIGRATING) swap_stuck = 1;
      end
      used_pages(used, reserved);
      tb_check(used <= 1, $sformatf("stream %0d: %0d used pages with frame 0 pinned, at most 1",
                                    stream, used));
      tb_check_equal(reserved, 0, $sformatf("stream %0d: HOT_USAGE reserved pages", stream));
      swap_held += swap_stuck;
      free_held += used > 1;

      // SORTED BY THE PORTS
      first = env.cold.tracker.find(6'(stream), 0, ATTEMPT_DONE);
      if (first == null) begin
        tb_fail($sformatf("stream %0d frame 0 never migrated", stream));
        delta = 0;
      end else begin
        delta = int'(held.accept_cycle) - int'(first.end_cycle);
      end
      if (delta < 0) before_answer++;
      else if (used != 0) while_pending++;
      else after_free++;
      tb_note($sformatf("stream %0d: AR %0d cycles after MIGRATE_ALL, %0d after the B of frame 0, frames%s, %0d used pages",
                        stream, held.accept_cycle - migrate_cycle, delta, states, used));

      // RELEASE
      env.host.rready_hold = 0;
      wait_done(held, 4000);
      content = models[0].data;
      env.check_burst(held, 1, models[0].raw_len, content, have, 1);
      do used_pages(used, reserved); while (used != 0 && tb_cycle <= held.done_cycle + FREE_BOUND);
      tb_check_equal(used, 0, $sformatf("stream %0d: HOT_USAGE used pages %0d cycles after the held burst's last beat",
                                        stream, FREE_BOUND));
      wait_block_idle($sformatf("after the release of stream %0d", stream));
      block += FRAMES;
    endtask

    virtual task body();
      int unsigned answer_delay;

      // CONFIGURATION
      env.set_frame_limit(FRAME_BYTES_LIMIT);
      set_ring(32'h0000_0000, 1000);
      for (int s = 0; s < STREAMS; s++) env.set_mode(s, 1, MODEL_RAW, 0);
      quick_cold();

      // STEPS
      reference(0, answer_delay);
      tb_note($sformatf("no read: B of frame 0 %0d cycles after MIGRATE_ALL", answer_delay));
      for (int k = 0; k < STEPS; k++) begin
        int offset = int'(answer_delay) + FIRST_OFFSET + k;
        step(1 + k, offset < 0 ? 0 : offset);
      end

      // REACH
      tb_note($sformatf(
              "%0d steps: pin before the B of frame 0 in %0d, while its free was pending in %0d, after its free in %0d",
              STEPS, before_answer, while_pending, after_free));
      tb_note($sformatf(
              "%0d steps with a later frame MIGRATING after its writes were answered OKAY, %0d with more than one page in use",
              swap_held, free_held));
      tb_check(while_pending != 0, "no step pinned frame 0 while its free was pending");
      tb_check(after_free != 0, "no step reached past the free of frame 0");
      board.final_check(1);
    endtask
  endclass

  // TEST SELECTION
  function automatic kz_test create_pin_test(string name, kz_env env);
    kz_test_pin_free_order pin_free_order;
    kz_test_pin_free_sweep pin_free_sweep;
    case (name)
      "pin_free_order": begin
        pin_free_order = new(name, env);
        return pin_free_order;
      end
      "pin_free_sweep": begin
        pin_free_sweep = new(name, env);
        return pin_free_sweep;
      end
      default: return null;
    endcase
  endfunction
