  // q_requeue_refused: REQUEUEs of FAULTED frames written back to back while migration keeps the
  // tier table busy, once in Q_RUN and once as a fifth command in the first cycle after an exit
  // with four REQUEUEs held. Each REQUEUE names its own frame, so a frame left FAULTED marks a
  // refused REQUEUE, and CFG_ERROR must be set exactly when one was refused.
  class kz_test_q_requeue_refused extends kz_held_test;
    localparam int unsigned RUN_ROUNDS = 6;
    localparam int unsigned RUN_REQUEUES = 8;
    localparam int unsigned EXIT_ROUNDS = 6;

    int unsigned run_refused;
    int unsigned exit_refused;

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // HOT frames of one page, queued for migration, with no trigger yet
    task hot_frames(int unsigned count);
      kz_uints_t streams = take_open(count);
      bit [13:0] seqs[$];
      bit [63:0] entry;
      foreach (streams[i]) begin
        bit [13:0] seq;
        next_seq(streams[i], seq);
        seqs.push_back(seq);
        void'(good(streams[i], rng.range(40, 200)));
      end
      env.wait_source_idle();
      env.cycles(800);
      foreach (streams[i]) env.flush_stream(streams[i]);
      foreach (streams[i]) wait_state(streams[i], seqs[i], MODEL_HOT, 30000, entry);
    endtask

    task read_cfg_error(output bit seen);
      bit [31:0] status;
      env.reg_read(ADDR_IRQ_STATUS, status);
      seen = status[IRQ_CFG_ERROR];
      if (seen) env.reg_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_CFG_ERROR);
    endtask

    // Once migration is idle, a requeued frame is COLD and a refused one FAULTED as it was
    task count_refused(input kz_uints_t streams, input bit [13:0] seqs[$], input bit [63:0] earlier[$],
                       input string when, output int unsigned refused);
      refused = 0;
      board.wait_idle();
      foreach (streams[i]) begin
        bit [63:0] entry;
        env.dir_entry(streams[i], seqs[i], entry);
        if (entry == {earlier[i][63:3], 3'(MODEL_FAULTED)}) refused++;
        else expect_state(streams[i], seqs[i], MODEL_COLD, $sformatf("after its REQUEUE, %s", when));
      end
    endtask

    task run_round(int unsigned round);
      kz_uints_t streams, none;
      bit [13:0] seqs[$];
      bit [63:0] earlier[$];
      kz_apb_item items[$];
      int unsigned refused;
      bit seen;
      string when = $sformatf("%0d REQUEUEs in Q_RUN, round %0d", RUN_REQUEUES, round);

      fault_frames(RUN_REQUEUES, streams, seqs);
      hot_frames(6);
      entries(streams, seqs, earlier);
      expect_cfg_error(0, $sformatf("before %s", when), cfg_seen);

      // the watermark starts migration, and the REQUEUEs follow one another on APB
      set_watermarks(1, 2);
      foreach (streams[i]) begin
        kz_apb_item item = new();
        item.write = 1;
        item.addr  = ADDR_CMD;
        item.wdata = requeue_command(streams[i], seqs[i]);
        items.push_back(item);
        env.apb.queue.push_back(item);
      end
      foreach (items[i]) while (!items[i].done) env.cycles(1);
      foreach (items[i]) tb_check(!items[i].slverr, $sformatf("PSLVERR on a REQUEUE, %s", when));
      env.cycles(100);

      read_cfg_error(seen);
      count_refused(streams, seqs, earlier, when, refused);
      tb_check(seen == (refused != 0), $sformatf(
               "IRQ_STATUS.CFG_ERROR %0b with %0d REQUEUEs refused, %s", seen, refused, when));
      run_refused += refused;
      set_watermarks(189, 190);
      finish(none, streams, seqs, when);
    endtask

    task exit_round(int unsigned round, int unsigned policy);
      kz_uints_t streams, open;
      bit [13:0] seqs[$];
      bit [63:0] earlier[$];
      bit [31:0] held[$];
      int unsigned refused;
      bit stopped;
      bit seen;
      string when = $sformatf("fifth REQUEUE in the first cycle after the exit, round %0d", round);

      fault_frames(HELD_COMMANDS + 1, streams, seqs);
      hot_frames(6);
      entries(streams, seqs, earlier);
      for (int i = 0; i < int'(HELD_COMMANDS); i++) held.push_back(requeue_command(streams[i], seqs[i]));

      stop(policy, open, when);
      hold(held, when);
      set_watermarks(1, 2);
      exit_with(requeue_command(streams[HELD_COMMANDS], seqs[HELD_COMMANDS]), 0, when, stopped);
      tb_check(!stopped, $sformatf("fifth REQUEUE taken as stopped, %s", when));
      env.cycles(100);

      read_cfg_error(seen);
      count_refused(streams, seqs, earlier, when, refused);
      tb_check(seen == (refused != 0), $sformatf(
               "IRQ_STATUS.CFG_ERROR %0b with %0d REQUEUEs refused, %s", seen, refused, when));
      exit_refused += refused;
      set_watermarks(189, 190);
      finish(open, streams, seqs, when);
    endtask

    virtual task body();
      watch.start();
      setup(40, 20);
      for (int round = 0; round < int'(RUN_ROUNDS); round++) run_round(round);
      for (int round = 0; round < int'(EXIT_ROUNDS); round++) exit_round(round, round % 3);
      tb_note($sformatf("%0d REQUEUEs refused in Q_RUN, %0d fifth REQUEUEs refused after the exit",
                        run_refused, exit_refused));
      tb_check(run_refused != 0 && exit_refused != 0,
               "no REQUEUE refused in Q_RUN or after the exit, the case was not reached");
      board.final_check(1);
      report_outcomes();
    endtask
  endclass

  function automatic kz_test create_review_test(string name, kz_env env);
    kz_test_q_requeue_refused q_requeue_refused;
    case (name)
      "q_requeue_refused": begin
        q_requeue_refused = new(name, env);
        return q_requeue_refused;
      end
      default: return null;
    endcase
  endfunction
