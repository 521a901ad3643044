  // POWER CONTROL AND THE Q-CHANNEL

  localparam int unsigned Q_JUDGE_EDGE = 3;  // edge that ends the first judged cycle
  localparam int unsigned Q_TIMEOUT_RESET = 4096;

  typedef enum int unsigned {
    Q_NONE,
    Q_ACCEPTED,
    Q_DENIED
  } kz_q_answer_e;

  // Outcome of a request for the q_outcome cover point. A deny that is neither one edge after a
  // valid nor on the time-out edge is taken as a deny for an open frame.
  typedef enum int unsigned {
    OUTCOME_ACCEPT,
    OUTCOME_DENY_ACTIVITY,
    OUTCOME_DENY_OPEN,
    OUTCOME_DENY_TIMEOUT
  } kz_q_outcome_e;

  // Q-CHANNEL WATCH
  // Samples the ports at every rising edge and follows each request from the first edge that
  // samples QREQn low (edge 1). It counts answers for the scoreboard, checks the rules that hold
  // for every request, and checks that QACTIVE is high whenever a port valid is high or a burst,
  // a record or a master write is still in the block.
  class kz_q_watch;
    kz_env env;
    virtual kz_ctl_if ctl;
    virtual kz_q_if q;
    virtual kz_axis_if axis;
    virtual kz_host_axi_if host;
    virtual kz_apb_if apb;
    virtual kz_cold_axi_if cold;

    int unsigned q_timeout = Q_TIMEOUT_RESET;  // shadow of the register

    // current request
    bit in_request;
    bit releasing;
    kz_q_answer_e answer;
    int unsigned sample_edge;  // edges that sampled QREQn low in this request
    int unsigned answer_edge;
    int unsigned release_edge;  // from the first edge that samples QREQn high
    bit released;
    int unsigned first_valid_edge;  // first edge from the first judged one that sampled a valid
    int unsigned b_while_pending;  // master write responses during the request
    int unsigned commits_at_answer;  // commits the frame monitor had seen at the answer
    int unsigned frames_at_answer;  // frames migration had started at the answer
    int unsigned last_read_done_edge;
    int unsigned last_b_edge;
    bit quiet_stopped;  // no valid and no work is expected while stopped
    bit may_abandon;  // the test raises QREQn with no answer, which drops the request
    bit bursts_at_request;  // master bursts unanswered when QREQn fell
    int unsigned reset_edges;  // edges with QREQn low that the block spends leaving reset
    int unsigned outcomes[4];

    covergroup q_outcome with function sample (kz_q_outcome_e outcome, bit bursts);
      coverpoint outcome;
      coverpoint bursts;
    endgroup

    // work in the block, counted from the handshakes up to the previous edge
    bit beat_taken;
    int unsigned reads_open;
    int unsigned host_writes_open;
    int unsigned master_open;

    function new(kz_env env);
      this.env = env;
      q_outcome = new();
      ctl = env.ctl;
      q = env.q.vif;
      axis = env.source.vif;
      host = env.host.vif;
      apb = env.apb.vif;
      cold = env.cold.vif;
    endfunction

    function void new_request();
      in_request = 0;
      releasing = 0;
      answer = Q_NONE;
      sample_edge = 0;
      answer_edge = 0;
      release_edge = 0;
      released = 0;
      first_valid_edge = 0;
      b_while_pending = 0;
      reset_edges = 0;
      bursts_at_request = master_open != 0;
    endfunction

    function void clear();
      new_request();
      beat_taken = 0;
      reads_open = 0;
      host_writes_open = 0;
      master_open = 0;
      quiet_stopped = 0;
      q_timeout = Q_TIMEOUT_RESET;
    endfunction

    function bit any_valid();
      return axis.tvalid === 1'b1 || host.arvalid === 1'b1 || host.awvalid === 1'b1 ||
          host.wvalid === 1'b1 || apb.psel === 1'b1;
    endfunction

    task start();
      clear();
      fork
        edges();
        levels();
      join_none
    endtask

    // QACTIVE follows the valids without a clock edge
    task levels();
      forever begin
        @(axis.tvalid or host.arvalid or host.awvalid or host.wvalid or apb.psel or q.qactive or
          ctl.rst_n);
        #1ps;
        if (ctl.rst_n === 1'b1 && any_valid() && q.qactive !== 1'b1)
          tb_fail($sformatf(
                  "QACTIVE %b with a port valid high (tvalid %b arvalid %b awvalid %b wvalid %b psel %b)",
                  q.qactive,
                  axis.tvalid,
                  host.arvalid,
                  host.awvalid,
                  host.wvalid,
                  apb.psel
                  ));
      end
    endtask

    task edges();
      forever begin
        @(posedge q.clk_i);
        if (ctl.rst_n !== 1'b1) begin
          clear();
          continue;
        end
        sample();
      end
    endtask

    function void sample();
      bit valid = any_valid();
      string work = "";

      // work that keeps QACTIVE high
      if (beat_taken) work = "a beat taken on the previous edge";
      else if (reads_open != 0) work = $sformatf("%0d read bursts open", reads_open);
      else if (host_writes_open != 0) work = $sformatf("%0d slave writes open", host_writes_open);
      else if (master_open != 0) work = $sformatf("%0d master bursts unanswered", master_open);
      else if (cold.awvalid === 1'b1 || cold.wvalid === 1'b1) work = "a master request";
      if (work != "" && q.qactive !== 1'b1) tb_fail($sformatf("QACTIVE low with %s", work));

      // stopped: ports closed, migration quiet
      if (q.qacceptn === 1'b0) begin
        if ({axis.tready, host.arready, host.awready, host.wready} !== 4'b0000)
          tb_fail($sformatf(
                  "ready high while QACCEPTn is low: tready %b arready %b awready %b wready %b",
                  axis.tready,
                  host.arready,
                  host.awready,
                  host.wready
                  ));
        if (cold.awvalid !== 1'b0 || cold.wvalid !== 1'b0)
          tb_fail("master write request while QACCEPTn is low");
        if (quiet_stopped && !valid && work == "" && q.qactive !== 1'b0)
          tb_fail("QACTIVE high in the stopped state with nothing presented");
      end

      // the request
      if (q.qreqn === 1'b0 && reset_edges != 0) begin
        reset_edges--;
      end else if (q.qreqn === 1'b0) begin
        if (releasing) tb_fail("QREQn fell again before the block returned to the run state");
        in_request = 1;
        sample_edge++;
        if (answer == Q_NONE) begin
          if (q.qdeny === 1'b1) answer = Q_DENIED;
          else if (q.qacceptn === 1'b0) answer = Q_ACCEPTED;
          if (answer != Q_NONE) answered();
          else if (master_b()) b_while_pending++;
        end
        if (answer == Q_NONE && valid && sample_edge >= Q_JUDGE_EDGE && first_valid_edge == 0)
          first_valid_edge = sample_edge;
      end else if (in_request) begin
        if (answer == Q_NONE && !releasing && !may_abandon)
          tb_fail($sformatf("QREQn rose on edge %0d of a request with no answer", sample_edge));
        releasing = 1;
        release_edge++;
        if (!released && q.qacceptn === 1'b1 && q.qdeny === 1'b0) begin
          released = 1;
          in_request = 0;
          releasing = 0;
        end
      end

      // handshakes of this edge
      beat_taken = axis.tvalid === 1'b1 && axis.tready === 1'b1;
      if (host.arvalid === 1'b1 && host.arready === 1'b1) reads_open++;
      if (host.rvalid === 1'b1 && host.rready === 1'b1 && host.rlast === 1'b1 && reads_open != 0)
      begin
        reads_open--;
        last_read_done_edge = sample_edge;
      end
      if (host.awvalid === 1'b1 && host.awready === 1'b1) host_writes_open++;
      if (host.bvalid === 1'b1 && host.bready === 1'b1 && host_writes_open != 0)
        host_writes_open--;
      if (cold.awvalid === 1'b1 && cold.awready === 1'b1) master_open++;
      if (master_b() && master_open != 0) begin
        master_open--;
        last_b_edge = sample_edge;
      end
    endfunction

    function bit master_b();
      return cold.bvalid === 1'b1 && cold.bready === 1'b1;
    endfunction

    // Rules of every answer: not before the first judged cycle has ended, not after the
    // time-out, a deny in the cycle after a valid, and an accept only with nothing in flight
    function void answered();
      kz_q_outcome_e outcome = OUTCOME_ACCEPT;
      answer_edge = sample_edge;
      if (answer == Q_DENIED) begin
        if (first_valid_edge != 0 && sample_edge == first_valid_edge + 1)
          outcome = OUTCOME_DENY_ACTIVITY;
        else if (q_timeout != 0 && sample_edge == q_timeout + Q_JUDGE_EDGE)
          outcome = OUTCOME_DENY_TIMEOUT;
        else outcome = OUTCOME_DENY_OPEN;
      end
      outcomes[outcome]++;
      q_outcome.sample(outcome, bursts_at_request);
      commits_at_answer = env.frames.commits;
      frames_at_answer = env.cold.tracker.attempts.size();
      if (answer == Q_DENIED) env.q.denies++;
      else env.q.accepts++;
      if (sample_edge < Q_JUDGE_EDGE + 1)
        tb_fail($sformatf("Q-Channel answer on edge %0d, before the first judged cycle ended", sample_edge));
      if (q_timeout != 0 && sample_edge > q_timeout + Q_JUDGE_EDGE)
        tb_fail($sformatf("Q-Channel answer on edge %0d, after Q_TIMEOUT %0d", sample_edge, q_timeout));
      if (first_valid_edge != 0 && (answer != Q_DENIED || sample_edge != first_valid_edge + 1))
        tb_fail($sformatf(
                "Q-Channel %s on edge %0d with a port valid first sampled on edge %0d",
                answer == Q_DENIED ? "deny" : "accept",
                sample_edge,
                first_valid_edge
                ));
      if (answer == Q_ACCEPTED && (reads_open != 0 || host_writes_open != 0 || master_open != 0))
        tb_fail($sformatf(
                "Q-Channel accept with %0d reads, %0d slave writes and %0d master bursts open",
                reads_open,
                host_writes_open,
                master_open
                ));
    endfunction
  endclass

  typedef kz_mode_stream kz_mode_streams_t[$];

  // BASE OF THE POWER TESTS
  class kz_power_test extends kz_tier_test;
    kz_q_watch watch;
    kz_rng rng;

    function new(string name, kz_env env);
      super.new(name, env);
      watch = new(env);
      rng   = new($urandom());
    endfunction

    function void report_outcomes();
      tb_note($sformatf(
              "Q-Channel outcomes: %0d accepts, %0d denies on activity, %0d for open frames, %0d on the time-out",
              watch.outcomes[OUTCOME_ACCEPT],
              watch.outcomes[OUTCOME_DENY_ACTIVITY],
              watch.outcomes[OUTCOME_DENY_OPEN],
              watch.outcomes[OUTCOME_DENY_TIMEOUT]
              ));
    endfunction

    task set_policy(int unsigned policy);
      env.reg_write(ADDR_CTRL, policy << 1);
    endtask

    task set_q_timeout(int unsigned cycles);
      env.reg_write(ADDR_Q_TIMEOUT, cycles);
      watch.q_timeout = cycles;
    endtask

    // QREQn falls on the next edge
    task q_lower();
      @(env.q.vif.cb);
      watch.new_request();
      env.q.vif.cb.qreqn <= 1'b0;
      env.q.qreqn_q = 0;
      env.q.requests++;
    endtask

    task q_wait(int unsigned limit);
      int unsigned waited = 0;
      while (watch.answer == Q_NONE && waited < limit) begin
        @(env.q.vif.cb);
        waited++;
      end
      @(env.q.vif.cb);
    endtask

    // The answer and the edge it is first sampled on, counting the first edge that samples QREQn
    // low as edge 1
    task q_expect(kz_q_answer_e expected, int unsigned first, int unsigned last, string when);
      q_wait(last + 4);
      if (watch.answer != expected)
        tb_fail($sformatf(
                "Q-Channel %s: answer %s (edge %0d), expected %s on edges %0d to %0d",
                when,
                watch.answer.name(),
                watch.answer_edge,
                expected.name(),
                first,
                last
                ));
      else if (watch.answer_edge < first || watch.answer_edge > last)
        tb_fail($sformatf(
                "Q-Channel %s: %s sampled on edge %0d, expected on edges %0d to %0d",
                when,
                expected.name(),
                watch.answer_edge,
                first,
                last
                ));
      else
        tb_note($sformatf(
                "Q-Channel %s: %s sampled on edge %0d", when, expected.name(), watch.answer_edge));
    endtask

    // QREQn rises; the block is back in the run state after the third edge that samples it high
    task q_raise(string when);
      int unsigned waited = 0;
      @(env.q.vif.cb);
      env.q.vif.cb.qreqn <= 1'b1;
      env.q.qreqn_q = 1;
      while (!watch.released && waited < 64) begin
        @(env.q.vif.cb);
        waited++;
      end
      if (!watch.released) tb_fail($sformatf("Q-Channel %s: no return to the run state", when));
      else
        tb_check(watch.release_edge == Q_ANSWER_EDGES, $sformatf(
                 "Q-Channel %s: back in the run state on edge %0d, expected %0d",
                 when,
                 watch.release_edge,
                 Q_ANSWER_EDGES
                 ));
    endtask

    task expect_stopped(bit value, string when);
      bit [31:0] status;
      env.reg_read(ADDR_STATUS, status);
      tb_check(status[1] == value, $sformatf("STATUS.Q_STOPPED %0b %s", status[1], when));
    endtask

    task expect_qactive(bit value, string when);
      env.cycles(1);
      tb_check(env.q.vif.cb.qactive === value, $sformatf(
               "QACTIVE %b %s, expected %0b", env.q.vif.cb.qactive, when, value));
    endtask

    task expect_counter(kz_counter_e index, int unsigned expected, string when);
      bit [31:0] value;
      env.counter(index, value);
      tb_check_equal(value, expected, $sformatf("%s %s", index.name(), when));
    endtask

    // OPEN and NEXT_SEQ of each stream
    task stream_states(input int unsigned streams[$], output bit [31:0] states[$]);
      states.delete();
      foreach (streams[i]) begin
        bit [31:0] value;
        env.stream_status(streams[i], value);
        states.push_back(value & 32'h003F_FF01);
      end
    endtask

    task expect_states(int unsigned streams[$], bit [31:0] expected[$], string when);
      bit [31:0] now[$];
      stream_states(streams, now);
      foreach (streams[i])
      if (now[i] != expected[i])
        tb_fail($sformatf(
                "stream %0d %s: OPEN %0b NEXT_SEQ %0d, expected OPEN %0b NEXT_SEQ %0d",
                streams[i],
                when,
                now[i][0],
                now[i][21:8],
                expected[i][0],
                expected[i][21:8]
                ));
    endtask

    // A read burst held open by RREADY low keeps the block from quiescence without port activity
    task hold_read(output kz_read_burst burst);
      env.host.rready_hold = 1;
      burst = kz_read_burst::make(read_address(62, 0, 0), 8'(rng.range(3, 31)));
      env.host.read(burst);
      while (burst.accept_cycle == 0) env.cycles(1);
      env.cycles(10);
    endtask

    task end_read(kz_read_burst burst);
      byte unsigned none[$];
      bit have[$];
      env.host.rready_hold = 0;
      env.host.wait_burst(burst);
      env.check_burst(burst, 0, 0, none, have);
    endtask

    // Mode streams with records of their own kind
    function kz_mode_stream mode_stream(int unsigned stream, kz_model_mode_e mode,
                                        bit [1:0] window);
      kz_mode_stream source = new(stream, mode, window, rng.below(3), rng.next());
      return source;
    endfunction

    task configure(kz_mode_stream sources[$]);
      foreach (sources[i])
        env.set_mode(sources[i].stream, 1, sources[i].mode, sources[i].window);
    endtask

    function void send_records(kz_mode_stream sources[$], int unsigned each, int unsigned gap = 0);
      for (int r = 0; r < each; r++)
        foreach (sources[i]) begin
          kz_axis_item item = kz_axis_item::from_record(sources[i].next());
          item.gap = gap == 0 ? 0 : rng.below(gap);
          env.source.send(item);
        end
    endfunction

    function kz_mode_streams_t random_sources(int unsigned count);
      kz_mode_streams_t sources;
      bit used[int unsigned];
      while (sources.size() < count) begin
        int unsigned stream = rng.below(STREAMS);
        if (used.exists(stream)) continue;
        used[stream] = 1;
        sources.push_back(mode_stream(stream, kz_model_mode_e'(rng.below(4)), 2'(rng.below(3))));
      end
      return sources;
    endfunction

    function kz_uints_t numbers(kz_mode_stream sources[$]);
      kz_uints_t result;
      foreach (sources[i]) result.push_back(sources[i].stream);
      return result;
    endfunction
  endclass

  // q_deny: requests on an idle block under each policy, during traffic and with frames open
  class kz_test_q_deny extends kz_power_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      bit [31:0] value;
      int unsigned streams[$] = '{2, 4, 8};
      watch.start();
      enable_streams(streams);

      // idle, each policy
      for (int policy = 0; policy < 3; policy++) begin
        set_policy(policy);
        q_lower();
        q_expect(Q_ACCEPTED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, $sformatf(
                 "idle under Q_POLICY %0d", policy));
        expect_stopped(1, "after an accept");
        q_raise("idle");
        expect_stopped(0, "after the release");
      end
      env.reg_read(ADDR_IRQ_STATUS, value);
      tb_check(!value[IRQ_Q_DENY], "IRQ_STATUS.Q_DENY set with no deny");

      // during traffic the answer follows the rules the watch checks
      for (int i = 0; i < 30; i++) void'(good(streams[i%3], random_length(), $urandom_range(20)));
      for (int i = 0; i < 8; i++) begin
        set_policy($urandom_range(2));
        q_lower();
        q_wait(Q_TIMEOUT_RESET + 8);
        tb_check(watch.answer != Q_NONE, "no Q-Channel answer during traffic");
        q_raise("during traffic");
        env.cycles($urandom_range(0, 200));
      end
      env.settle();

      // frames open under Q_POLICY 0
      // A Q_POLICY 1 request of the loop can have closed every frame after the last record, so
      // one more record on each stream opens a frame again.
      foreach (streams[i]) void'(good(streams[i], random_length()));
      env.settle();
      set_policy(0);
      q_lower();
      q_expect(Q_DENIED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, "with frames open under Q_POLICY 0");
      expect_stopped(0, "while denied");
      q_raise("after a deny");
      env.reg_read(ADDR_IRQ_STATUS, value);
      tb_check(value[IRQ_Q_DENY], "IRQ_STATUS.Q_DENY not set after a deny");
      board.final_check(0);
      report_outcomes();
    endtask
  endclass

  // q_accept: Q_POLICY 2 with open frames of every mode on a quiet block, the clock stopped while
  // accepted, and traffic continuing into the same frames after the release
  class kz_test_q_accept extends kz_power_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Each valid alone, raised and dropped between clock edges
    task poke_valids(string when);
      for (int port = 0; port < 4; port++) begin
        case (port)
          0: env.source.vif.tvalid = 1'b1;
          1: env.host.vif.arvalid = 1'b1;
          2: env.host.vif.awvalid = 1'b1;
          default: env.apb.vif.psel = 1'b1;
        endcase
        #2ns;
        tb_check(env.q.vif.qactive === 1'b1, $sformatf(
                 "QACTIVE %b with valid %0d raised %s", env.q.vif.qactive, port, when));
        case (port)
          0: env.source.vif.tvalid = 1'b0;
          1: env.host.vif.arvalid = 1'b0;
          2: env.host.vif.awvalid = 1'b0;
          default: env.apb.vif.psel = 1'b0;
        endcase
        #2ns;
        tb_check(env.q.vif.qactive === 1'b0, $sformatf(
                 "QACTIVE %b after valid %0d dropped %s", env.q.vif.qactive, port, when));
      end
    endtask

    virtual task body();
      kz_mode_stream sources[$];
      int unsigned streams[$];
      bit [31:0] earlier[$], later[$];
      longint unsigned taken;
      kz_read_burst read;
      kz_write_burst write;
      byte unsigned none[$];
      bit have[$];
      watch.start();
      sources.push_back(mode_stream(5, MODEL_RAW, 2));
      sources.push_back(mode_stream(17, MODEL_LZSS, 0));
      sources.push_back(mode_stream(33, MODEL_TS, 1));
      sources.push_back(mode_stream(49, MODEL_TS_LZSS, 2));
      sources.push_back(mode_stream(50, MODEL_LZSS, 2));
      streams = numbers(sources);
      configure(sources);
      set_policy(2);

      // frames open on a quiet block
      // at most 12 records of 256 bytes a stream, so FRAME_LIMIT closes nothing
      send_records(sources, 6, 10);
      env.settle();
      stream_states(streams, earlier);
      foreach (streams[i])
        tb_check(earlier[i][0], $sformatf("stream %0d has no open frame", streams[i]));
      env.cycles(20);
      expect_qactive(0, "on a quiet block with frames open");

      watch.quiet_stopped = 1;
      q_lower();
      q_expect(Q_ACCEPTED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, "quiet block under Q_POLICY 2");
      expect_stopped(1, "after the accept");
      expect_states(streams, earlier, "after the accept");
      expect_counter(CNT_Q_ACCEPTS, 1, "after the accept");
      expect_qactive(0, "when stopped");

      // clock stopped: state kept, QACTIVE without a clock
      @(env.ctl.cb);
      env.ctl.clk_stop = 1'b1;
      #20ns;
      poke_valids("with the clock stopped");
      #20us;
      tb_check(env.q.vif.qacceptn === 1'b0 && env.q.vif.qdeny === 1'b0,
               "Q-Channel outputs changed with the clock stopped");
      env.ctl.clk_stop = 1'b0;
      env.cycles(20);
      expect_stopped(1, "after the clock restarted");
      expect_states(streams, earlier, "after the clock restarted");

      // a record, a read and a write presented while stopped wait for the release
      watch.quiet_stopped = 0;
      taken = env.source.beats_accepted;
      send_records(sources, 1);
      read = kz_read_burst::make(read_address(5, 0, 0), 3);
      write = new(read_address(5, 0, 0), 0);
      env.host.read(read);
      env.host.write(write);
      env.cycles(300);
      tb_check_equal(env.source.beats_accepted, taken, "beats taken while stopped");
      tb_check(read.accept_cycle == 0 && !write.aw_done, "AR or AW taken while stopped");
      expect_qactive(1, "with transfers waiting while stopped");
      q_raise("after the clock stop");
      expect_stopped(0, "after the release");
      env.host.wait_burst(read);
      while (!write.done) env.cycles(1);
      env.check_burst(read, 0, 0, none, have);

      // the same frames go on
      send_records(sources, 5, 10);
      env.settle();
      stream_states(streams, later);
      foreach (streams[i])
        tb_check(later[i][21:8] == earlier[i][21:8], $sformatf(
                 "stream %0d: NEXT_SEQ %0d after the release, %0d before the accept",
                 streams[i],
                 later[i][21:8],
                 earlier[i][21:8]
                 ));
      board.final_check(0);
      report_outcomes();
    endtask
  endclass

  // q_accept_age: Q_POLICY 2 accept with the clock left running and the age timeout set. The age
  // epoch holds while stopped, so no frame closes and QACTIVE stays low, and the frames close by
  // age after the exit.
  class kz_test_q_accept_age extends kz_power_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      kz_mode_stream sources[$];
      int unsigned streams[$];
      bit [31:0] earlier[$], later[$];
      bit [31:0] committed_before, committed_after;
      int unsigned active_cycles = 0;
      int unsigned age = 20000;
      int unsigned commits;
      longint unsigned exit_cycle;
      watch.start();
      sources = random_sources(6);
      streams = numbers(sources);
      configure(sources);
      set_policy(2);
      env.reg_write(ADDR_TIMEOUT, age);

      // frames opened just now, so none is old enough to close before the accept
      send_records(sources, 2);
      env.settle();
      stream_states(streams, earlier);
      env.counter(CNT_FRAMES_COMMITTED, committed_before);
      commits = env.frames.commits;
      watch.quiet_stopped = 1;
      q_lower();
      q_expect(Q_ACCEPTED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, "frames open with the age timeout set");

      // stopped with the clock running: the epoch holds and nothing closes
      for (int cycle = 0; cycle < 3 * age; cycle++) begin
        env.cycles(1);
        if (env.q.vif.cb.qactive === 1'b1) active_cycles++;
      end
      tb_check_equal(active_cycles, 0, "cycles with QACTIVE high in the stopped state");
      tb_check_equal(env.frames.commits, commits, "frames committed while stopped");
      env.counter(CNT_FRAMES_COMMITTED, committed_after);
      stream_states(streams, later);
      tb_check_equal(committed_after, committed_before, "FRAMES_COMMITTED while stopped");
      expect_states(streams, earlier, "while stopped");
      expect_stopped(1, "after three timeouts stopped");
      watch.quiet_stopped = 0;
      q_raise("after three timeouts stopped");
      exit_cycle = tb_cycle;

      // after the exit the epoch goes on and the frames close by age
      while (env.frames.commits < commits + streams.size() &&
             tb_cycle - exit_cycle < 2 * age + CLOSE_SLACK)
        env.cycles(1);
      tb_check_equal(env.frames.commits - commits, streams.size(),
                     "frames closed by age after the exit");
      stream_states(streams, later);
      foreach (streams[i])
        tb_check(!later[i][0] && later[i][21:8] == earlier[i][21:8], $sformatf(
                 "stream %0d after the exit: OPEN %0b NEXT_SEQ %0d, NEXT_SEQ %0d at the accept",
                 streams[i], later[i][0], later[i][21:8], earlier[i][21:8]));
      tb_note($sformatf("frames closed by age %0d cycles after the exit", tb_cycle - exit_cycle));
      env.reg_write(ADDR_TIMEOUT, 0);
      send_records(sources, 2);
      board.final_check(0);
      report_outcomes();
    endtask
  endclass

  // q_flush: Q_POLICY 1 closes every open frame and commits it before the accept, also frames
  // opened meanwhile by records still in the buffer and a frame on every one of the 64 streams
  class kz_test_q_flush extends kz_power_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // NEXT_SEQ counts the open frame, so a close leaves it and clears OPEN
    task check_closed(int unsigned streams[$], bit [13:0] next_seq[$], string when);
      bit [31:0] expected[$];
      bit [31:0] committed;
      int unsigned total = 0;
      foreach (next_seq[i]) begin
        expected.push_back({10'b0, next_seq[i], 8'b0});
        total += next_seq[i];
      end
      expect_states(streams, expected, when);
      env.counter(CNT_FRAMES_COMMITTED, committed);
      tb_check_equal(committed, total, $sformatf("FRAMES_COMMITTED %s", when));
      tb_check_equal(watch.commits_at_answer, total, $sformatf("commits seen at the accept %s", when));
    endtask

    virtual task body();
      kz_mode_stream sources[$];
      int unsigned streams[$];
      kz_mode_stream buffered[$];
      kz_mode_stream everyone[$];
      int unsigned buffered_streams[$];
      bit [31:0] earlier[$];
      bit [13:0] next_seq[$];
      watch.start();
      sources = random_sources(24);
      streams = numbers(sources);
      configure(sources);
      set_policy(1);

      // every stream open, quiet block
      send_records(sources, 4, 20);
      env.settle();
      stream_states(streams, earlier);
      q_lower();
      q_expect(Q_ACCEPTED, Q_ANSWER_EDGES + 1, Q_TIMEOUT_RESET + Q_JUDGE_EDGE,
               "24 streams open under Q_POLICY 1");
      expect_stopped(1, "after the flush accept");
      foreach (earlier[i]) next_seq.push_back(earlier[i][21:8]);
      check_closed(streams, next_seq, "at the accept");
      q_raise("after the flush");

      // records still buffered at the request open frames that are closed too
      set_q_timeout(0);
      for (int i = 0; i < 12; i++) begin
        buffered.push_back(sources[i]);
        buffered_streams.push_back(sources[i].stream);
      end
      send_records(buffered, 1);
      env.wait_source_idle();
      q_lower();
      q_expect(Q_ACCEPTED, Q_ANSWER_EDGES + 1, 50000, "records in the buffer under Q_POLICY 1");
      for (int i = 0; i < 12; i++) next_seq[i]++;
      check_closed(streams, next_seq, "with records buffered at the request");
      q_raise("after the second flush");

      // every stream context open at once, one short frame each so that the reservations fit
      set_watermarks(189, 190);
      everyone = sources;
      for (int s = 0; s < STREAMS; s++) begin
        bit known = 0;
        foreach (streams[i]) known |= streams[i] == s;
        if (known) continue;
        everyone.push_back(mode_stream(s, kz_model_mode_e'(rng.below(4)), 2'(rng.below(3))));
        env.set_mode(s, 1, everyone[$].mode, everyone[$].window);
        next_seq.push_back(0);
      end
      foreach (everyone[i]) begin
        kz_record record = kz_mode_stream::is_ts(everyone[i].mode) ? everyone[i].next() :
            make_record(everyone[i].stream, rng.range(4, 40));
        kz_axis_item item = kz_axis_item::from_record(record);
        item.gap = rng.below(4);
        env.source.send(item);
        next_seq[i]++;
      end
      env.settle();
      stream_states(numbers(everyone), earlier);
      foreach (earlier[i])
      tb_check(earlier[i][0], $sformatf("stream %0d not open before the request", everyone[i].stream));
      q_lower();
      q_expect(Q_ACCEPTED, Q_ANSWER_EDGES + 1, 50000, "every stream open under Q_POLICY 1");
      check_closed(numbers(everyone), next_seq, "with every stream open at the request");
      q_raise("after the flush of every stream");

      // new frames after the flush
      send_records(everyone, 2, 10);
      env.settle();
      board.final_check(0);
      report_outcomes();
    endtask
  endclass

  // q_flush_deny: a Q_POLICY 1 request denied by an APB access while the flush runs. Frames
  // closed before the deny stay closed, the others stay open, and the next record opens a new
  // frame only where a frame was closed.
  class kz_test_q_flush_deny extends kz_power_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      kz_mode_stream sources[$];
      int unsigned streams[$];
      bit [31:0] earlier[$], during[$], later[$];
      bit [31:0] value;
      int unsigned closed = 0;
      watch.start();
      sources = random_sources(24);
      streams = numbers(sources);
      configure(sources);
      set_policy(1);
      set_q_timeout(0);

      // frames open, then a deny soon after the flush began
      send_records(sources, 3, 10);
      env.settle();
      stream_states(streams, earlier);
      q_lower();
      env.cycles(rng.range(Q_ANSWER_EDGES + 2, 40));
      env.reg_read(ADDR_ID, value);
      q_wait(64);
      tb_note($sformatf("deny during the flush on edge %0d, %0d commits seen then",
                        watch.answer_edge, watch.commits_at_answer));
      tb_check(watch.answer == Q_DENIED, $sformatf(
               "APB access during the flush: answer %s", watch.answer.name()));
      stream_states(streams, during);
      tb_note($sformatf("stream states read by cycle %0d, %0d commits seen then", tb_cycle, env.frames.commits));
      q_raise("after a deny during the flush");
      foreach (streams[i]) begin
        tb_check(earlier[i][0] && during[i][21:8] == earlier[i][21:8], $sformatf(
                 "stream %0d: NEXT_SEQ %0d after a deny during the flush, %0d before",
                 streams[i], during[i][21:8], earlier[i][21:8]));
        closed += !during[i][0];
      end
      tb_note($sformatf("%0d of %0d frames closed before the deny", closed, streams.size()));
      env.cycles(2000);
      stream_states(streams, later);
      foreach (streams[i])
        tb_check(later[i] == during[i], $sformatf(
                 "stream %0d: OPEN %0b NEXT_SEQ %0d 2000 cycles after the deny, OPEN %0b just after it",
                 streams[i], later[i][0], later[i][21:8], during[i][0]));

      // the next record opens a new frame only where the flush closed one
      send_records(sources, 1);
      env.settle();
      stream_states(streams, later);
      foreach (streams[i])
        tb_check(later[i][0] && later[i][21:8] == during[i][21:8] + !during[i][0], $sformatf(
                 "stream %0d: OPEN %0b NEXT_SEQ %0d after the deny, %0s before",
                 streams[i], later[i][0], later[i][21:8], during[i][0] ? "open" : "closed"));
      board.final_check(0);
      report_outcomes();
    endtask
  endclass

  // q_deny_open: Q_POLICY 0 denies while a frame is open, also one opened by a buffered record
  class kz_test_q_deny_open extends kz_power_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned streams[$] = '{9, 40};
      bit [31:0] earlier[$];
      bit [31:0] status;
      watch.start();
      enable_streams(streams);
      set_policy(0);

      // open frame, quiet block
      for (int i = 0; i < 3; i++) void'(good(9, random_length()));
      env.settle();
      stream_states(streams, earlier);
      expect_qactive(0, "on a quiet block with a frame open");
      q_lower();
      q_expect(Q_DENIED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, "frame open under Q_POLICY 0");
      expect_stopped(0, "while denied");
      q_raise("after the deny");
      expect_states(streams, earlier, "after the deny");
      expect_counter(CNT_Q_DENIES, 1, "after the deny");
      env.reg_read(ADDR_IRQ_STATUS, status);
      tb_check(status[IRQ_Q_DENY], "IRQ_STATUS.Q_DENY not set after a deny");

      // no frame open: accept
      env.close_all();
      q_lower();
      q_expect(Q_ACCEPTED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, "no frame open under Q_POLICY 0");
      q_raise("after the accept");

      // a record in the buffer opens a frame while the request is pending
      void'(good(40, 200));
      env.wait_source_idle();
      q_lower();
      q_expect(Q_DENIED, Q_ANSWER_EDGES, Q_TIMEOUT_RESET + Q_JUDGE_EDGE,
               "frame opened by a buffered record under Q_POLICY 0");
      q_raise("after the second deny");
      env.stream_status(40, status);
      tb_check(status[0], "stream 40 has no open frame after the buffered record");

      // the denied frames go on
      for (int i = 0; i < 4; i++) void'(good(streams[i%2], random_length()));
      board.final_check(0);
      report_outcomes();
    endtask
  endclass

  // q_deny_activity: ingest, AR, AW and APB activity while a request is pending denies it in the
  // next cycle; master write responses while pending do not
  class kz_test_q_deny_activity extends kz_power_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned streams[$] = '{11, 12, 13};
      bit [13:0] seq;
      watch.start();
      enable_streams(streams);
      set_policy(2);
      set_q_timeout(0);
      env.host.max_outstanding = 4;

      for (int round = 0; round < 8; round++) begin
        kz_read_burst held;
        kz_read_burst other;
        kz_write_burst write;
        kz_axis_item item;
        bit [31:0] value;
        int unsigned port = round % 4;
        string name = port == 0 ? "ingest" : port == 1 ? "AR" : port == 2 ? "AW" : "APB";
        hold_read(held);
        q_lower();
        env.cycles(rng.range(8, 200));
        tb_check(watch.answer == Q_NONE, $sformatf(
                 "answer %s before the %s activity", watch.answer.name(), name));
        case (port)
          0: item = good(streams[round%3], random_length());
          1: begin
            other = kz_read_burst::make(read_address(61, 0, 0), 0);
            env.host.read(other);
          end
          2: begin
            write = new(read_address(0, 0, 0), 8'(rng.below(4)));
            env.host.write(write);
          end
          default: env.reg_read(ADDR_ID, value);
        endcase
        q_wait(400);
        tb_check(watch.answer == Q_DENIED && watch.first_valid_edge != 0, $sformatf(
                 "%s activity while pending: answer %s, valid first on edge %0d",
                 name,
                 watch.answer.name(),
                 watch.first_valid_edge
                 ));

        // denied: the transfer goes through before the release
        env.cycles(40);
        case (port)
          0: tb_check(item.first_cycle != 0, "the record was not taken while denied");
          1: tb_check(other.accept_cycle != 0, "the AR was not taken while denied");
          2: tb_check(write.aw_done, "the AW was not taken while denied");
          default: tb_check_equal(value, ID_VALUE, "ID read while pending");
        endcase
        q_raise($sformatf("after the %s deny", name));
        end_read(held);
        if (port == 1) end_read(other);
        if (port == 2) while (!write.done) env.cycles(1);
      end

      // write responses of migration while pending are no activity
      env.close_all();
      set_ring(32'h0010_0000, 400);
      set_watermarks(189, 190);
      env.cold.latency = 150;
      env.cold.latency_max = 250;
      for (int f = 0; f < 4; f++) commit_frame(streams[f%3], lengths_for_pages(rng.range(3, 6)), seq);
      migrate_all();
      for (int wait_cycles = 0; env.cold.in_flight < 3 && wait_cycles < 20000; wait_cycles++)
        env.cycles(1);
      q_lower();
      q_expect(Q_ACCEPTED, Q_ANSWER_EDGES, 20000, "write responses while pending");
      tb_check(watch.b_while_pending != 0, "no write response came while the request was pending");
      tb_check(watch.answer_edge > watch.last_b_edge, "accept before the last write response");
      env.cycles(500);
      q_raise("after the migration accept");
      env.cold.latency = 8;
      env.cold.latency_max = 8;
      board.final_check(1);
      report_outcomes();
    endtask
  endclass

  // q_timeout: a request that cannot quiesce is denied on the Q_TIMEOUT-th judged cycle, and with
  // Q_TIMEOUT 0 it waits until the block is quiescent
  class kz_test_q_timeout extends kz_power_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned timeouts[$];
      kz_read_burst held;
      watch.start();
      enable_streams('{20});
      set_policy(2);
      for (int i = 0; i < 3; i++) void'(good(20, random_length()));
      env.settle();

      timeouts = '{1, 2, 37, 300, 0};
      timeouts[4] = rng.range(100, 900);
      foreach (timeouts[i]) begin
        set_q_timeout(timeouts[i]);
        hold_read(held);
        q_lower();
        q_expect(Q_DENIED, timeouts[i] + Q_JUDGE_EDGE, timeouts[i] + Q_JUDGE_EDGE,
                 $sformatf("held read with Q_TIMEOUT %0d", timeouts[i]));
        q_raise("after the time-out");
        end_read(held);
      end

      // reset value
      set_q_timeout(Q_TIMEOUT_RESET);
      hold_read(held);
      q_lower();
      q_expect(Q_DENIED, Q_TIMEOUT_RESET + Q_JUDGE_EDGE, Q_TIMEOUT_RESET + Q_JUDGE_EDGE,
               "held read with Q_TIMEOUT 4096");
      q_raise("after the time-out");
      end_read(held);

      // none: the request waits, then the read ends and the block is quiescent
      set_q_timeout(0);
      hold_read(held);
      q_lower();
      env.cycles(10000);
      tb_check(watch.answer == Q_NONE, $sformatf(
               "answer %s with Q_TIMEOUT 0 and a read held", watch.answer.name()));
      env.host.rready_hold = 0;
      q_expect(Q_ACCEPTED, 10000, 12000, "Q_TIMEOUT 0 after the read ended");
      tb_check(watch.answer_edge > watch.last_read_done_edge, "accept before the read ended");
      q_raise("after the wait");
      end_read(held);

      board.final_check(0);
      report_outcomes();
    endtask
  endclass

  // q_timeout_policy: the time-out under Q_POLICY 0 and 1. Every frame is closed first, so only
  // the held read keeps the block busy and the request is denied on the time-out edge.
  class kz_test_q_timeout_policy extends kz_power_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      kz_read_burst held;
      watch.start();
      enable_streams('{21});
      for (int i = 0; i < 3; i++) void'(good(21, random_length()));
      env.close_all();

      for (int policy = 0; policy < 2; policy++) begin
        int unsigned timeout = rng.range(20, 400);
        set_policy(policy);
        set_q_timeout(timeout);
        hold_read(held);
        q_lower();
        q_expect(Q_DENIED, timeout + Q_JUDGE_EDGE, timeout + Q_JUDGE_EDGE,
                 $sformatf("held read with Q_POLICY %0d and Q_TIMEOUT %0d", policy, timeout));
        q_raise("after the time-out");
        end_read(held);
      end

      board.final_check(0);
      report_outcomes();
    endtask
  endclass

  // q_drop: QREQn raised while a request is pending. The block drops the request without an
  // answer, stays in the run state and answers the next request as usual.
  class kz_test_q_drop extends kz_power_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      kz_read_burst held;
      watch.start();
      enable_streams('{21});
      set_policy(2);
      set_q_timeout(0);
      for (int i = 0; i < 3; i++) void'(good(21, random_length()));
      env.settle();

      // QREQn raised with no answer: the request is dropped and the block stays in the run state
      hold_read(held);
      q_lower();
      env.cycles(rng.range(5, 200));
      watch.may_abandon = 1;
      @(env.q.vif.cb);
      env.q.vif.cb.qreqn <= 1'b1;
      env.q.qreqn_q = 1;
      for (int cycle = 0; cycle < 200; cycle++) begin
        env.cycles(1);
        if (env.q.vif.cb.qacceptn !== 1'b1 || env.q.vif.cb.qdeny !== 1'b0) begin
          tb_fail("the block answered a request that QREQn dropped");
          break;
        end
      end
      watch.may_abandon = 0;
      end_read(held);
      q_lower();
      q_expect(Q_ACCEPTED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, "after a dropped request");
      q_raise("after a dropped request");
      board.final_check(0);
      report_outcomes();
    endtask
  endclass

  // q_full_hot: requests while a drain is needed. A stream's 17th frame waits for its slot, then
  // a full hot tier has a record waiting for space. The time-out denies while the cold port is
  // stalled, and with Q_TIMEOUT 0 the drains run once it moves, so the request is accepted.
  class kz_test_q_full_hot extends kz_power_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned fillers = 0;
      int unsigned waiting = 63;
      int unsigned slot_stream = 20;
      bit [31:0] status, usage;
      bit [13:0] seq;
      bit blocked = 0;
      watch.start();
      set_ring(32'h0040_0000, 2000);
      set_watermarks(189, 190);
      env.set_frame_limit(4096);
      set_policy(2);

      // a stream's 17th frame waits for its slot while the cold port takes nothing; the drain it
      // asked for must run while the request is pending
      env.cold.ready_percent = 0;
      enable_streams('{slot_stream});
      for (int f = 0; f < SLOTS; f++) commit_frame(slot_stream, lengths_for_pages(1), seq);
      void'(good(slot_stream, 100));
      env.wait_source_idle();
      env.cycles(600);
      env.stream_status(slot_stream, status);
      tb_check(!status[0], "the 17th frame opened with the cold port stalled");
      set_q_timeout(0);
      q_lower();
      env.cycles(2000);
      tb_check(watch.answer == Q_NONE, $sformatf(
               "answer %s with a frame waiting for its slot", watch.answer.name()));
      env.cold.ready_percent = 100;
      q_expect(Q_ACCEPTED, 2000, 100000, "17th frame waiting for its slot");
      env.stream_status(slot_stream, status);
      tb_check(status[0] && status[21:8] == SLOTS + 1, $sformatf(
               "stream %0d at the accept: OPEN %0b NEXT_SEQ %0d, expected frame 16 open",
               slot_stream, status[0], status[21:8]));
      q_raise("after the slot drain");
      env.flush_stream(slot_stream);
      env.cycles(500);

      // committed frames fill the hot tier while the cold port takes nothing
      env.cold.ready_percent = 0;
      do begin
        kz_uints_t lengths;
        enable_streams('{fillers});
        for (int i = 0; i < 15; i++) lengths.push_back(256);
        commit_frame(fillers, lengths, seq, 0);
        fillers++;
        env.cycles(400);
        env.reg_read(ADDR_HOT_USAGE, usage);
      end while (usage[8:0] + usage[24:16] < 200 && fillers < 16);

      // records of new streams open frames until one cannot reserve and stays out of a frame
      while (!blocked && waiting > 32) begin
        enable_streams('{waiting});
        void'(good(waiting, 256));
        env.wait_source_idle();
        env.cycles(600);
        env.stream_status(waiting, status);
        if (!status[0]) blocked = 1;
        else waiting--;
      end
      tb_check(blocked, "no record waits for space with the hot tier full");
      env.reg_read(ADDR_HOT_USAGE, usage);
      tb_note($sformatf(
              "hot tier: %0d used and %0d reserved pages, stream %0d waiting",
              usage[8:0],
              usage[24:16],
              waiting
              ));

      // stalled: nothing can quiesce, the time-out answers
      set_q_timeout(700);
      q_lower();
      q_expect(Q_DENIED, 700 + Q_JUDGE_EDGE, 700 + Q_JUDGE_EDGE, "full hot tier, cold port stalled");
      q_raise("after the time-out");

      // no time-out: the drain runs once the cold port moves
      set_q_timeout(0);
      q_lower();
      env.cycles(3000);
      tb_check(watch.answer == Q_NONE, $sformatf(
               "answer %s with the cold port stalled and Q_TIMEOUT 0", watch.answer.name()));
      env.cold.ready_percent = 100;
      q_expect(Q_ACCEPTED, 3000, 200000, "full hot tier after the cold port moved");
      env.stream_status(waiting, status);
      tb_check(status[0], "the waiting record has no open frame at the accept");
      env.cycles(1000);
      q_raise("after the drain");
      board.final_check(1);
      report_outcomes();
    endtask
  endclass

  // q_bursts: QREQn falls with 8 write bursts in flight and slow responses. The accept comes only
  // after the last response, with no frame migrating and frames still queued by MIGRATE_ALL, and
  // nothing moves while stopped.
  class kz_test_q_bursts extends kz_power_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // State of every frame's entry, read while stopped
    task entry_states(input int unsigned streams[$], input int unsigned per_stream,
                      output bit [2:0] states[$]);
      states.delete();
      foreach (streams[i])
      for (int f = 0; f < per_stream; f++) begin
        bit [63:0] entry;
        env.dir_entry(streams[i], 14'(f), entry);
        states.push_back(entry_holds(entry, 14'(f)) ? entry[2:0] : 3'(MODEL_EMPTY));
      end
    endtask

    virtual task body();
      int unsigned streams[$] = '{4, 5, 6, 7};
      int unsigned per_stream = 6;
      int unsigned limit = 0;
      int unsigned started;
      int unsigned hot = 0;
      int unsigned done_at_hold = 0;
      bit [2:0] at_accept[$], after_stop[$];
      bit [13:0] seq;
      watch.start();
      enable_streams(streams);
      set_ring(32'h0000_0000, 1024);
      set_watermarks(189, 190);
      env.set_frame_limit(4096);
      set_policy(2);
      set_q_timeout(0);
      env.cold.latency = 300;
      env.cold.latency_max = 400;
      for (int f = 0; f < per_stream * streams.size(); f++)
        commit_frame(streams[f%4], lengths_for_pages(rng.range(3, 5)), seq);
      migrate_all();
      while (env.cold.in_flight < COLD_MAX_IN_FLIGHT && limit < 20000) begin
        env.cycles(1);
        limit++;
      end
      tb_check_equal(env.cold.in_flight, COLD_MAX_IN_FLIGHT, "write bursts in flight at the request");
      started = env.cold.tracker.attempts.size();
      q_lower();

      // frames whose responses all came before the hold; at most eight more may have started
      env.cycles(SYNC_EDGES + 1);
      foreach (env.cold.tracker.attempts[i]) done_at_hold += env.cold.tracker.attempts[i].state == ATTEMPT_DONE;
      q_expect(Q_ACCEPTED, Q_ANSWER_EDGES, 30000, "8 write bursts in flight");
      tb_check(watch.b_while_pending >= COLD_MAX_IN_FLIGHT, $sformatf(
               "%0d write responses while pending", watch.b_while_pending));
      tb_check(watch.answer_edge > watch.last_b_edge, "accept before the last write response");

      // stopped: no frame migrating, some still queued, nothing moves
      entry_states(streams, per_stream, at_accept);
      foreach (at_accept[i]) begin
        tb_check(at_accept[i] != MODEL_MIGRATING, $sformatf("frame %0d MIGRATING at the accept", i));
        hot += at_accept[i] == MODEL_HOT;
      end
      tb_check(hot != 0, "every frame left the hot tier while the request was pending");
      tb_check(watch.frames_at_answer <= done_at_hold + 8, $sformatf(
               "%0d frames migrated by the accept, %0d had finished at the hold, at most 8 more may have started",
               watch.frames_at_answer, done_at_hold));
      tb_note($sformatf(
              "accept on edge %0d, last write response on edge %0d, frames with bursts %0d at the request (%0d finished) and %0d at the accept, %0d still HOT",
              watch.answer_edge,
              watch.last_b_edge,
              started,
              done_at_hold,
              watch.frames_at_answer,
              hot
              ));
      env.cycles(2000);
      entry_states(streams, per_stream, after_stop);
      foreach (at_accept[i])
        tb_check(after_stop[i] == at_accept[i], $sformatf(
                 "frame %0d changed state while stopped, %0d to %0d", i, at_accept[i], after_stop[i]));
      q_raise("after the bursts");
      env.cold.latency = 2;
      env.cold.latency_max = 20;
      board.final_check(1);
      report_outcomes();
    endtask
  endclass

  // q_reset: reset in each state of the handshake, accesses on every port in the first cycle after
  // it, and a request kept low through reset judged again after the sweep
  class kz_test_q_reset extends kz_power_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Reset now; QACCEPTn high and QDENY low at once
    task reset_in(string when, bit keep_request = 0);
      @(env.ctl.cb);
      #3ns;
      env.ctl.rst_n = 1'b0;
      env.source.active = 0;
      env.apb.active = 0;
      env.host.active = 0;
      env.cold.active = 0;
      if (!keep_request) env.q.active = 0;
      #1ns;
      tb_check(env.q.vif.qacceptn === 1'b1 && env.q.vif.qdeny === 1'b0, $sformatf(
               "reset %s: QACCEPTn %b QDENY %b", when, env.q.vif.qacceptn, env.q.vif.qdeny));
      env.cycles(rng.range(2, 12));
    endtask

    // Accesses on each port presented in the first cycle after reset
    task release_with_accesses(string when);
      kz_axis_item record;
      kz_read_burst read;
      kz_write_burst write;
      kz_apb_item apb;
      byte unsigned none[$];
      bit have[$];
      tb_note($sformatf("reset %s", when));
      env.reactivate();
      watch.clear();
      record = kz_axis_item::from_record(make_record(3, 8), EXPECT_DROP_DISABLED);
      read = new(read_address(0, 0, 0), 3);
      write = new(read_address(0, 0, 0), 1);
      apb = new();
      apb.addr = ADDR_STATUS;
      env.source.send(record);
      env.host.read(read);
      env.host.write(write);
      env.apb.queue.push_back(apb);
      env.release_now();
      while (!apb.done) env.cycles(1);
      env.host.wait_burst(read);
      while (!write.done) env.cycles(1);
      env.wait_source_idle();
      env.sweep_done = 1;
      tb_note($sformatf("accesses after reset %s done", when));
      tb_check_equal(apb.rdata, 1, $sformatf("STATUS read after reset %s", when));
      env.check_burst(read, 0, 0, none, have);
      foreach (first_accept_seen[port])
        tb_check(first_accept_seen[port] &&
                 first_accept_edge[port] >= SYNC_EDGES + SWEEP_CYCLES &&
                 first_accept_edge[port] <= SYNC_EDGES + SWEEP_CYCLES + 64,
                 $sformatf("reset %s: port %0d first transfer on edge %0d", when, port,
                           first_accept_edge[port]));
      expect_counter(CNT_Q_ACCEPTS, 0, $sformatf("after reset %s", when));
      expect_counter(CNT_Q_DENIES, 0, $sformatf("after reset %s", when));
    endtask

    task open_frames(int unsigned streams[$]);
      enable_streams(streams);
      foreach (streams[i]) void'(good(streams[i], random_length()));
      env.settle();
    endtask

    virtual task body();
      int unsigned streams[$] = '{3, 30, 60};
      kz_read_burst held;
      watch.start();

      // accepted
      open_frames(streams);
      set_policy(2);
      q_lower();
      q_expect(Q_ACCEPTED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, "before a reset");
      reset_in("while stopped");
      release_with_accesses("while stopped");

      // denied
      open_frames(streams);
      q_lower();
      q_expect(Q_DENIED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, "frames open under Q_POLICY 0");
      reset_in("while denied");
      release_with_accesses("while denied");

      // exit: QREQn already high, QACCEPTn still low
      q_lower();
      q_expect(Q_ACCEPTED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, "before a reset in the exit");
      @(env.q.vif.cb);
      env.q.vif.cb.qreqn <= 1'b1;
      env.q.qreqn_q = 1;
      reset_in("in the exit");
      release_with_accesses("in the exit");

      // pending, QREQn kept low through reset: a new request, accepted after the sweep
      enable_streams(streams);
      set_q_timeout(0);
      hold_read(held);
      q_lower();
      env.cycles(50);
      tb_check(watch.answer == Q_NONE, "answer with a read held");
      reset_in("while pending", 1);
      env.host.rready_hold = 0;
      env.reactivate();
      watch.clear();
      env.release_now();
      q_wait(SWEEP_CYCLES + 200);
      tb_check(watch.answer == Q_ACCEPTED && watch.answer_edge > SWEEP_CYCLES &&
               watch.answer_edge <= SWEEP_CYCLES + 64,
               $sformatf("request kept through reset: %s on edge %0d, expected an accept after the sweep",
                         watch.answer.name(), watch.answer_edge));
      q_raise("after the request kept through reset");
      env.wait_init_done();
      expect_counter(CNT_Q_ACCEPTS, 1, "after the request kept through reset");

      // a fresh run
      open_frames(streams);
      board.final_check(0);
      report_outcomes();
    endtask
  endclass

  // q_counters: Q_ACCEPTS, Q_DENIES and the Q_DENY interrupt, its mask and its W1C clear, and the
  // cycle in which each count lands
  class kz_test_q_counters extends kz_power_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task expect_counts(string when);
      expect_counter(CNT_Q_ACCEPTS, env.q.accepts, when);
      expect_counter(CNT_Q_DENIES, env.q.denies, when);
    endtask

    // A deny with an APB access whose first access cycle lies `offset` cycles after the cycle
    // the answer shows in. Returns the register's value.
    task deny_with_access(input int offset, input bit write, input bit [11:0] addr,
                          input bit [31:0] data, output bit [31:0] value);
      kz_apb_item item = new();
      item.write = write;
      item.addr  = addr;
      item.wdata = data;
      @(env.q.vif.cb);
      watch.new_request();
      env.q.vif.cb.qreqn <= 1'b0;
      env.q.qreqn_q = 0;
      env.q.requests++;
      // The deny shows in the cycle after edge 3; the setup phase starts on the edge `offset + 1`
      // edges after the drive edge, one edge after the item is queued.
      repeat (offset + 1) @(env.q.vif.cb);
      #1ns;
      env.apb.queue.push_back(item);
      while (!item.done) env.cycles(1);
      value = item.write ? 0 : item.rdata;
      q_wait(16);
      tb_check(watch.answer == Q_DENIED && watch.answer_edge == Q_ANSWER_EDGES, $sformatf(
               "deny with an access at offset %0d: %s on edge %0d",
               offset,
               watch.answer.name(),
               watch.answer_edge
               ));
      q_raise("after a deny with an access");
    endtask

    virtual task body();
      bit [31:0] value, status;
      int unsigned denies_before;
      int set_offsets[$];
      watch.start();
      enable_streams('{7});

      // accepts, no interrupt
      for (int i = 0; i < 3; i++) begin
        set_policy(i);
        q_lower();
        q_expect(Q_ACCEPTED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, "idle");
        expect_counter(CNT_Q_ACCEPTS, i + 1, "read while stopped");
        q_raise("idle");
      end
      env.reg_read(ADDR_IRQ_STATUS, status);
      tb_check(!status[IRQ_Q_DENY], "Q_DENY set with no deny");

      // denies by a frame open under Q_POLICY 0, masked
      void'(good(7, 64));
      env.settle();
      set_policy(0);
      env.reg_write(ADDR_IRQ_ENABLE, IRQ_ALL & ~(32'h1 << IRQ_Q_DENY));
      for (int i = 0; i < 4; i++) begin
        q_lower();
        q_expect(Q_DENIED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, "frame open");
        q_raise("deny");
        expect_counts($sformatf("after deny %0d", i));
      end
      env.reg_read(ADDR_IRQ_STATUS, status);
      tb_check(status[IRQ_Q_DENY], "Q_DENY not set after denies");
      env.cycles(2);
      tb_check(env.ctl.cb.irq === 1'b0, "irq_o high with Q_DENY masked");
      env.reg_write(ADDR_IRQ_ENABLE, 32'h1 << IRQ_Q_DENY);
      env.cycles(2);
      tb_check(env.ctl.cb.irq === 1'b1, "irq_o low with Q_DENY set and enabled");

      // W1C: zeros and other bits leave it, its own bit clears it
      env.reg_write(ADDR_IRQ_STATUS, IRQ_ALL & ~(32'h1 << IRQ_Q_DENY));
      env.reg_read(ADDR_IRQ_STATUS, status);
      tb_check(status[IRQ_Q_DENY], "Q_DENY cleared by a write of the other bits");
      env.reg_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_Q_DENY);
      env.reg_read(ADDR_IRQ_STATUS, status);
      tb_check(!status[IRQ_Q_DENY], "Q_DENY not cleared by writing 1");
      env.cycles(2);
      tb_check(env.ctl.cb.irq === 1'b0, "irq_o high after Q_DENY was cleared");

      // a counter read in the cycle the deny shows returns the count before it
      for (int offset = -1; offset <= 2; offset++) begin
        denies_before = env.q.denies;
        deny_with_access(offset, 0, ADDR_COUNTER + 12'(4 * CNT_Q_DENIES), 0, value);
        tb_check_equal(value, offset <= 0 ? denies_before : denies_before + 1, $sformatf(
                       "Q_DENIES read at offset %0d from the deny's cycle", offset));
      end

      // a clear in the cycle of the deny leaves Q_DENY set; a later one clears it
      for (int offset = -1; offset <= 3; offset++) begin
        deny_with_access(offset, 1, ADDR_IRQ_STATUS, 32'h1 << IRQ_Q_DENY, value);
        env.reg_read(ADDR_IRQ_STATUS, status);
        if (status[IRQ_Q_DENY]) set_offsets.push_back(offset);
        tb_check(offset > 0 || status[IRQ_Q_DENY], $sformatf(
                 "Q_DENY cleared by a write at offset %0d from the deny's cycle", offset));
        tb_check(offset <= 0 || !status[IRQ_Q_DENY], $sformatf(
                 "Q_DENY still set after a write %0d cycles after the deny", offset));
        env.reg_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_Q_DENY);
      end
      tb_note($sformatf("Q_DENY left set by clears at offsets %p", set_offsets));
      expect_counts("at the end");
      env.reg_write(ADDR_IRQ_ENABLE, 0);

      // one more deny, left set for the final check
      board.clear_irq();
      q_lower();
      q_expect(Q_DENIED, Q_ANSWER_EDGES, Q_ANSWER_EDGES, "last deny");
      q_raise("last deny");
      board.final_check(0);
      report_outcomes();
    endtask
  endclass

  function automatic kz_test create_power_test(string name, kz_env env);
    kz_test_q_deny q_deny;
    kz_test_q_accept q_accept;
    kz_test_q_flush q_flush;
    kz_test_q_accept_age q_accept_age;
    kz_test_q_flush_deny q_flush_deny;
    kz_test_q_deny_open q_deny_open;
    kz_test_q_deny_activity q_deny_activity;
    kz_test_q_timeout q_timeout;
    kz_test_q_timeout_policy q_timeout_policy;
    kz_test_q_drop q_drop;
    kz_test_q_full_hot q_full_hot;
    kz_test_q_bursts q_bursts;
    kz_test_q_reset q_reset;
    kz_test_q_counters q_counters;
    case (name)
      "q_deny": begin
        q_deny = new(name, env);
        return q_deny;
      end
      "q_accept": begin
        q_accept = new(name, env);
        return q_accept;
      end
      "q_accept_age": begin
        q_accept_age = new(name, env);
        return q_accept_age;
      end
      "q_flush": begin
        q_flush = new(name, env);
        return q_flush;
      end
      "q_flush_deny": begin
        q_flush_deny = new(name, env);
        return q_flush_deny;
      end
      "q_deny_open": begin
        q_deny_open = new(name, env);
        return q_deny_open;
      end
      "q_deny_activity": begin
        q_deny_activity = new(name, env);
        return q_deny_activity;
      end
      "q_timeout": begin
        q_timeout = new(name, env);
        return q_timeout;
      end
      "q_timeout_policy": begin
        q_timeout_policy = new(name, env);
        return q_timeout_policy;
      end
      "q_drop": begin
        q_drop = new(name, env);
        return q_drop;
      end
      "q_full_hot": begin
        q_full_hot = new(name, env);
        return q_full_hot;
      end
      "q_bursts": begin
        q_bursts = new(name, env);
        return q_bursts;
      end
      "q_reset": begin
        q_reset = new(name, env);
        return q_reset;
      end
      "q_counters": begin
        q_counters = new(name, env);
        return q_counters;
      end
      default: return null;
    endcase
  endfunction
