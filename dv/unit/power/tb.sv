module tb;
  import kz_pkg::*;

  localparam int unsigned REQUESTS = 1500;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned ANSWER_LIMIT = 20000;  // cycles a request may wait with no time-out
  localparam int unsigned UNITS = 8;  // idle inputs, init_done first

  // Answer causes of the model
  typedef enum int {
    CAUSE_NONE,
    CAUSE_ACCEPT,
    CAUSE_ACTIVITY,
    CAUSE_OPEN,
    CAUSE_TIMEOUT
  } cause_e;

  typedef enum int {
    M_RUN,
    M_REQUEST,
    M_STOPPED,
    M_DENIED
  } m_state_e;

  // ==========================================================================
  // CLOCK AND DEVICE
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  kz_cfg_t               cfg;
  logic                  qreqn;
  logic                  qacceptn;
  logic                  qdeny;
  logic                  qactive;
  logic                  axis_tvalid;
  logic                  axi_arvalid;
  logic                  axi_awvalid;
  logic                  axi_wvalid;
  logic                  psel;
  logic                  cmd_held;
  logic      [UNITS-1:0] unit_idle;  // init_done, ingest, ts, cam, build, migrate, bursts, read
  logic                  ingest_open;
  logic      [      3:0] link_valid;  // announce, beats into ts_enc, cam and frame builder
  logic      [      2:0] clk_en;  // ts_enc, cam, frame builder
  logic      [     14:0] wake;  // command, tier event, regs busy, unit event, hot busy, migrate wake, drain,
                                 // ingest wake, status request, check answer, tier busy,
                                 // decompressor busy, read event, cold fetch busy, stage valid
  logic      [      8:0] tier_req;
  logic      [      6:0] hot_req;
  logic      [      6:0] unit_clk_en;  // regs, hot, migration, ingest, tier, read path, cold fetch
  logic                  ingest_flush;
  logic                  migrate_hold;
  logic                  port_block;
  logic                  stopped;
  kz_count_t             count;
  kz_irq_t               irq;

  kz_power u_power (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .init_done_i       (unit_idle[0]),
      .qreqn_i           (qreqn),
      .qacceptn_o        (qacceptn),
      .qdeny_o           (qdeny),
      .qactive_o         (qactive),
      .axis_tvalid_i     (axis_tvalid),
      .axi_arvalid_i     (axi_arvalid),
      .axi_awvalid_i     (axi_awvalid),
      .axi_wvalid_i      (axi_wvalid),
      .psel_i            (psel),
      .ingest_idle_i     (unit_idle[1]),
      .ingest_open_i     (ingest_open),
      .ts_idle_i         (unit_idle[2]),
      .cam_idle_i        (unit_idle[3]),
      .build_idle_i      (unit_idle[4]),
      .migrate_idle_i    (unit_idle[5]),
      .bursts_idle_i     (unit_idle[6]),
      .read_idle_i       (unit_idle[7]),
      .announce_valid_i  (link_valid[0]),
      .ts_beat_valid_i   (link_valid[1]),
      .cam_beat_valid_i  (link_valid[2]),
      .build_beat_valid_i(link_valid[3]),
      .cmd_valid_i       (wake[0]),
      .cmd_held_i        (cmd_held),
      .tier_evt_valid_i  (wake[1]),
      .regs_idle_i       (!wake[2]),
      .regs_event_i      (wake[3]),
      .hot_idle_i        (!wake[4]),
      .hot_req_valid_i   (hot_req),
      .migrate_wake_i    (wake[5]),
      .drain_valid_i     (wake[6]),
      .ingest_wake_i     (wake[7]),
      .status_req_valid_i(wake[8]),
      .check_rsp_valid_i (wake[9]),
      .tier_idle_i       (!wake[10]),
      .tier_req_valid_i  (tier_req),
      .decomp_idle_i     (!wake[11]),
      .read_event_i      (wake[12]),
      .cold_idle_i       (!wake[13]),
      .stage_valid_i     (wake[14]),
      .ts_clk_en_o       (clk_en[0]),
      .cam_clk_en_o      (clk_en[1]),
      .build_clk_en_o    (clk_en[2]),
      .regs_clk_en_o     (unit_clk_en[0]),
      .hot_clk_en_o      (unit_clk_en[1]),
      .migrate_clk_en_o  (unit_clk_en[2]),
      .ingest_clk_en_o   (unit_clk_en[3]),
      .tier_clk_en_o     (unit_clk_en[4]),
      .read_clk_en_o     (unit_clk_en[5]),
      .cold_clk_en_o     (unit_clk_en[6]),
      .ingest_flush_o    (ingest_flush),
      .migrate_hold_o    (migrate_hold),
      .port_block_o      (port_block),
      .stopped_o         (stopped),
      .count_o           (count),
      .irq_o             (irq)
  );

  // ==========================================================================
  // FAILURES AND WATCHDOG
  // ==========================================================================
  int unsigned errors;
  int unsigned cycle;

  function automatic void fail(input string message);
    errors++;
    $error("[cycle %0d] %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  // ==========================================================================
  // MODEL
  // ==========================================================================
  // The rules of the specification, cycle by cycle. QREQn is seen two edges
  // after it is sampled. From the cycle it is seen until answered, every cycle
  // is judged in order: a port valid denies, an open frame under policy 0
  // denies, a quiescent block accepts, and the cycle that completes Q_TIMEOUT
  // cycles of waiting denies. The answer shows after the edge that ends the
  // judged cycle.
  m_state_e          m_state;
  logic        [1:0] m_sync;  // [1] is the level seen
  int unsigned       m_waited;  // cycles judged so far for this request
  cause_e            m_cause;  // answer given at the last edge

  function automatic bit m_port_active();
    return axis_tvalid || axi_arvalid || axi_awvalid || axi_wvalid || psel;
  endfunction

  // Every unit condition of quiescence: the idle inputs, no command held or
  // just sent, and the tier table and decompressor with no work
  function automatic bit m_units_idle();
    return (&unit_idle) && !cmd_held && !wake[0] && !wake[10] && !wake[11];
  endfunction

  function automatic bit m_quiescent();
    return m_units_idle() && !m_port_active() && (cfg.q_policy == Q_POLICY_RETAIN || !ingest_open);
  endfunction

  function automatic void m_reset();
    m_state  = M_RUN;
    m_sync   = 2'b11;
    m_waited = 0;
    m_cause  = CAUSE_NONE;
  endfunction

  function automatic void m_step();
    bit seen_low;
    seen_low = !m_sync[1];
    m_cause  = CAUSE_NONE;
    unique case (m_state)
      M_RUN, M_REQUEST: begin
        if (!seen_low) begin
          m_state = M_RUN;
        end else begin
          if (m_state == M_RUN) m_waited = 0;
          m_waited++;
          if (m_port_active()) m_cause = CAUSE_ACTIVITY;
          else if (cfg.q_policy == Q_POLICY_DENY && ingest_open) m_cause = CAUSE_OPEN;
          else if (m_quiescent()) m_cause = CAUSE_ACCEPT;
          else if (cfg.q_timeout != 0 && m_waited == cfg.q_timeout) m_cause = CAUSE_TIMEOUT;
          m_state = m_cause == CAUSE_ACCEPT ? M_STOPPED : m_cause != CAUSE_NONE ? M_DENIED : M_REQUEST;
        end
      end
      M_STOPPED, M_DENIED: begin
        if (!seen_low) m_state = M_RUN;
      end
      default: m_state = M_RUN;
    endcase
    m_sync = {m_sync[0], qreqn};
  endfunction

  // Inputs change at the falling edge, so the model and the design sample
  // the same values at the rising edge.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_reset();
    else m_step();
  end

  // ==========================================================================
  // COMPARE
  // ==========================================================================
  int unsigned n_accept        [              3];
  int unsigned n_cause         [CAUSE_TIMEOUT+1];
  int unsigned n_flush_accept;
  int unsigned n_reset         [     M_DENIED+1];
  int unsigned n_reset_held;
  int unsigned n_long_wait;
  int unsigned n_stopped_valid;
  int unsigned n_qactive_low;
  int unsigned n_drop;

  always @(negedge clk) begin
    bit exp_stopped;
    bit exp_denied;
    bit exp_pending;
    if (rst_n) begin
      exp_stopped = m_state == M_STOPPED;
      exp_denied  = m_state == M_DENIED;
      exp_pending = m_state == M_REQUEST;
      if (qacceptn !== !exp_stopped)
        fail($sformatf("QACCEPTn %b, model %b", qacceptn, !exp_stopped));
      if (qdeny !== exp_denied) fail($sformatf("QDENY %b, model %b", qdeny, exp_denied));
      if (port_block !== exp_stopped)
        fail($sformatf("port block %b, model %b", port_block, exp_stopped));
      if (stopped !== exp_stopped) fail($sformatf("Q_STOPPED %b, model %b", stopped, exp_stopped));
      if (migrate_hold !== (exp_pending || exp_stopped))
        fail($sformatf("migration hold %b, model %b", migrate_hold, exp_pending || exp_stopped));
      if (ingest_flush !== (exp_pending && cfg.q_policy == Q_POLICY_FLUSH))
        fail($sformatf("flush %b with the model in state %s", ingest_flush, m_state.name()));
      if (count.q_accept !== (m_cause == CAUSE_ACCEPT))
        fail("Q_ACCEPTS pulse differs from the model");
      if (count.q_deny !== (m_cause inside {CAUSE_ACTIVITY, CAUSE_OPEN, CAUSE_TIMEOUT}))
        fail("Q_DENIES pulse differs from the model");
      if (irq.q_deny !== count.q_deny) fail("Q_DENY interrupt differs from the Q_DENIES pulse");
      if (m_cause != CAUSE_NONE) n_cause[m_cause]++;
      if (m_cause == CAUSE_ACCEPT) n_accept[cfg.q_policy]++;
    end
  end

  // Clock enables of the encode path: a unit runs while busy, while a beat
  // waits at its input, and in the cycle of an announce and the one after.
  logic        announce_last;
  int unsigned n_gated       [3];

  // Every gated clock also runs in reset and in the first cycle after it
  bit reset_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) announce_last <= 1'b0;
    else announce_last <= link_valid[0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_last <= 1'b1;
    else reset_last <= 1'b0;
  end

  always @(negedge clk) begin
    bit [2:0] expected;
    #1;
    expected[0] = !unit_idle[2] || link_valid[1] || link_valid[0] || announce_last || reset_last;
    expected[1] = !unit_idle[3] || link_valid[2] || link_valid[0] || announce_last || reset_last;
    expected[2] = !unit_idle[4] || link_valid[3] || link_valid[0] || announce_last || reset_last;
    if (!rst_n && clk_en !== '1) fail($sformatf("clock enables %b in reset", clk_en));
    if (rst_n && clk_en !== expected)
      fail($sformatf("clock enables %b, expected %b", clk_en, expected));
    for (int u = 0; u < 3; u++) if (rst_n && !expected[u]) n_gated[u]++;
  end

  // Clock enables of the other units, from their wake rules
  int unsigned n_unit_gated[7];

  always @(negedge clk) begin
    bit [6:0] expected;
    #1;
    expected[0] = psel || wake[2] || wake[3];
    expected[1] = wake[4] || (hot_req != '0);
    expected[2] = !unit_idle[5] || wake[5] || wake[0] || wake[6] || wake[1];
    expected[3] = wake[7] || axis_tvalid || wake[0] || wake[8] || wake[9] || ingest_flush;
    expected[4] = wake[10] || (tier_req != '0);
    expected[5] = !unit_idle[7] || wake[11] || axi_arvalid || axi_awvalid || axi_wvalid || wake[1]
               || wake[12];
    expected[6] = wake[13] || wake[14] || wake[1];
    expected    = expected | {7{reset_last}};
    if (!rst_n && unit_clk_en !== '1) fail($sformatf("unit clock enables %b in reset", unit_clk_en));
    if (rst_n && unit_clk_en !== expected)
      fail($sformatf("unit clock enables %b, expected %b", unit_clk_en, expected));
    for (int u = 0; u < 7; u++) if (rst_n && !expected[u]) n_unit_gated[u]++;
  end

  // QACTIVE follows the inputs within the cycle, also in reset
  int unsigned n_qactive_wvalid;
  int unsigned n_qactive_held;

  always @(negedge clk) begin
    #1;
    if (qactive !== (m_port_active() || !m_units_idle()))
      fail($sformatf(
           "QACTIVE %b with valids %b%b%b%b%b, idle %b, command held %b, wake %b",
           qactive,
           axis_tvalid,
           axi_arvalid,
           axi_awvalid,
           axi_wvalid,
           psel,
           unit_idle,
           cmd_held,
           wake
           ));
    if (!qactive) n_qactive_low++;
    if (qactive && axi_wvalid && !axis_tvalid && !axi_arvalid && !axi_awvalid && !psel)
      n_qactive_wvalid++;
    if (qactive && cmd_held && m_state == M_STOPPED) n_qactive_held++;
  end

  // Stopped with every unit quiet, no port valid and no command held, no
  // unit clock may run. The check starts a cycle after the inputs went quiet,
  // since the announce of the cycle before still wakes the encode path.
  bit          stopped_quiet;
  int unsigned quiet_cycles;
  int unsigned n_still;

  always @(negedge clk) begin
    #1;
    if (rst_n && m_state == M_STOPPED && stopped_quiet) quiet_cycles++;
    else quiet_cycles = 0;
    if (quiet_cycles >= 2 && !reset_last && !m_port_active() && !cmd_held) begin
      n_still++;
      if (clk_en !== '0 || unit_clk_en !== '0)
        fail($sformatf("clock enables %b %b while stopped and quiet", clk_en, unit_clk_en));
    end
  end

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  // Knobs of the current request
  int unsigned valid_permille;  // chance of each port valid per cycle while asked
  int unsigned busy_cycles;  // cycles some unit stays busy after QREQn falls
  bit          flush_closes;  // the ingest model closes open frames on a flush
  bit          valid_window;  // valids may be raised

  int unsigned busy_left;
  int unsigned held_left;
  int unsigned busy_unit;
  int unsigned init_left;
  int unsigned close_left;
  int unsigned commit_left;

  task automatic drive_idle_inputs();
    axis_tvalid = 1'b0;
    axi_arvalid = 1'b0;
    axi_awvalid = 1'b0;
    axi_wvalid  = 1'b0;
    psel        = 1'b0;
    unit_idle   = '1;
  endtask

  // Unit and port activity, one step per falling edge
  always @(negedge clk) begin
    bit [UNITS-1:0] idle;
    idle = '1;
    if (init_left > 0) begin
      init_left--;
      idle[0] = 1'b0;
    end
    if (busy_left > 0) begin
      busy_left--;
      idle[busy_unit] = 1'b0;
      if ($urandom_range(0, 3) == 0) idle[$urandom_range(1, UNITS-1)] = 1'b0;
    end

    // A flush closes the open frames after a while, and their commits keep
    // the encode path busy for some cycles more.
    if (flush_closes && ingest_open && ingest_flush) begin
      if (close_left == 0) close_left = $urandom_range(1, 40);
    end
    if (close_left > 0) begin
      close_left--;
      if (close_left == 0) begin
        ingest_open = 1'b0;
        commit_left = $urandom_range(1, 30);
      end
    end
    if (commit_left > 0) begin
      commit_left--;
      idle[$urandom_range(1, 4)] = 1'b0;
    end
    unit_idle = idle;
    for (int l = 0; l < 4; l++) link_valid[l] = $urandom_range(0, 9) == 0;
    for (int w = 0; w < $bits(wake); w++) wake[w] = $urandom_range(0, 19) == 0;
    for (int r = 0; r < $bits(hot_req); r++) hot_req[r] = $urandom_range(0, 49) == 0;
    for (int r = 0; r < $bits(tier_req); r++) tier_req[r] = $urandom_range(0, 49) == 0;

    // A stopped block whose units have settled, as the wake rules leave it
    if (stopped_quiet && m_state == M_STOPPED) begin
      unit_idle  = '1;
      link_valid = '0;
      wake       = '0;
      hot_req    = '0;
      tier_req   = '0;
    end

    // Commands held for a while, as CMD writes in the stopped state leave them
    if (held_left > 0) begin
      held_left--;
    end else if ($urandom_range(0, 299) == 0) begin
      held_left = $urandom_range(1, 40);
    end
    cmd_held = held_left > 0;

    if (valid_window) begin
      axis_tvalid = $urandom_range(0, 999) < valid_permille;
      axi_arvalid = $urandom_range(0, 999) < valid_permille;
      axi_awvalid = $urandom_range(0, 999) < valid_permille;
      axi_wvalid  = $urandom_range(0, 999) < valid_permille;
      psel        = $urandom_range(0, 999) < valid_permille;
    end else begin
      axis_tvalid = 1'b0;
      axi_arvalid = 1'b0;
      axi_awvalid = 1'b0;
      axi_wvalid  = 1'b0;
      psel        = 1'b0;
    end
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // With the controller reset too, QREQn returns high inside the reset.
  task automatic apply_reset(input int unsigned length, input bit controller_too);
    @(negedge clk);
    rst_n = 1'b0;
    if (controller_too) qreqn = 1'b1;
    init_left   = 0;
    busy_left   = 0;
    close_left  = 0;
    commit_left = 0;
    wait_cycles(length);
    rst_n = 1'b1;
    init_left = $urandom_range(0, 60);
  endtask

  // Waits for QACCEPTn low or QDENY high
  task automatic wait_answer(output bit answered);
    int unsigned waited;
    waited = 0;
    while (qacceptn && !qdeny && waited < ANSWER_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    answered = !qacceptn || qdeny;
    if (!answered) fail($sformatf("no answer within %0d cycles", ANSWER_LIMIT));
    if (waited > 1000) n_long_wait++;
  endtask

  task automatic wait_run();
    int unsigned waited;
    waited = 0;
    while ((!qacceptn || qdeny) && waited < 10) begin
      @(negedge clk);
      waited++;
    end
    if (!qacceptn || qdeny) fail("no return to Q_RUN within 10 cycles of QREQn rising");
  endtask

  task automatic one_request();
    int unsigned kind;
    bit          answered;
    bit          reset_now;
    int unsigned reset_at;
    bit          drop_now;
    int unsigned drop_at;
    kind = $urandom_range(0, 99);
    reset_now = $urandom_range(0, 99) < 8;
    drop_now = !reset_now && $urandom_range(0, 99) < 6;
    drop_at = $urandom_range(0, 40);
    reset_at = $urandom_range(0, 12);

    // Configuration changes only between requests, as in the block, where
    // a register write is itself port activity.
    cfg.q_policy = kz_q_policy_e'($urandom_range(0, 2));
    cfg.q_timeout = $urandom_range(0, 3) == 0 ? 32'd0 :
        $urandom_range(0, 1) == 1 ? 32'($urandom_range(1, 12)) : 32'($urandom_range(13, 600));
    valid_permille = 0;
    busy_cycles = 0;
    flush_closes = 1'b0;
    busy_unit = $urandom_range(0, UNITS - 1);
    if (kind < 30) begin  // quiet, maybe after some work
      busy_cycles = $urandom_range(0, 1) == 1 ? 0 : $urandom_range(1, 300);
    end else if (kind < 50) begin  // port activity at some point
      valid_permille = $urandom_range(1, 200);
      busy_cycles    = $urandom_range(0, 50);
    end else if (kind < 70) begin  // busy for long
      busy_cycles = $urandom_range(20, 3000);
    end else if (kind < 85) begin  // frames open
      ingest_open  = 1'b1;
      flush_closes = 1'b1;
      busy_cycles  = $urandom_range(0, 20);
      if ($urandom_range(0, 1) == 1) cfg.q_policy = Q_POLICY_FLUSH;
    end else begin  // frames open, and some still open under retain
      ingest_open  = 1'b1;
      flush_closes = $urandom_range(0, 1) == 1;
      busy_cycles  = $urandom_range(0, 100);
    end
    if (cfg.q_timeout == 0 && busy_cycles > 5000) busy_cycles = 5000;
    if (cfg.q_timeout == 0 && cfg.q_policy == Q_POLICY_FLUSH) flush_closes = 1'b1;
    wait_cycles($urandom_range(1, 8));

    // Request
    qreqn = 1'b0;
    busy_left = busy_cycles;
    valid_window = valid_permille != 0;
    if (reset_now) begin
      wait_cycles(reset_at);
      n_reset[m_state]++;
      if ($urandom_range(0, 1) == 1) begin
        apply_reset($urandom_range(1, 4), 1'b1);
        valid_window = 1'b0;
        ingest_open  = 1'b0;
        wait_cycles(4);
        return;
      end
      apply_reset($urandom_range(1, 4), 1'b0);
      n_reset_held++;
    end

    // QREQn raised before an answer: the request is dropped
    if (drop_now) begin
      for (int waited = 0; waited < drop_at && qacceptn && !qdeny; waited++) @(negedge clk);
      if (qacceptn && !qdeny) begin
        n_drop++;
        qreqn = 1'b1;
        wait_cycles(3);
        if (!qacceptn || qdeny || migrate_hold || ingest_flush)
          fail("not back in Q_RUN three edges after a dropped request");
        if ($urandom_range(0, 3) == 0) ingest_open = 1'b0;
        return;
      end
    end
    wait_answer(answered);
    if (!answered) return;
    if (!qacceptn && cfg.q_policy == Q_POLICY_FLUSH && flush_closes) n_flush_accept++;

    // Hold the answer; valids while stopped must not leave the state
    stopped_quiet  = $urandom_range(0, 1) == 1;
    valid_window   = !qacceptn && ($urandom_range(0, 1) == 1);
    valid_permille = 300;
    wait_cycles($urandom_range(0, 20));
    if (valid_window) n_stopped_valid++;
    valid_window = 1'b0;
    qreqn = 1'b1;
    wait_run();
    stopped_quiet = 1'b0;
    if ($urandom_range(0, 3) == 0) ingest_open = 1'b0;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    cfg = '0;
    cfg.q_timeout = 32'd4096;
    qreqn = 1'b1;
    ingest_open = 1'b0;
    valid_window = 1'b0;
    valid_permille = 0;
    stopped_quiet = 1'b0;
    held_left = 0;
    busy_left = 0;
    close_left = 0;
    commit_left = 0;
    flush_closes = 1'b0;
    drive_idle_inputs();
    link_valid = '0;
    wake = '0;
    hot_req = '0;
    tier_req = '0;
    rst_n = 1'b0;
    init_left = 0;
    wait_cycles(3);
    rst_n = 1'b1;
    init_left = 40;

    // The stopped-state checks of the checker hold for the whole block, whose
    // units settle by themselves. The random wake inputs here do not, so the
    // testbench checks the same rule once its inputs have gone quiet.
    $assertoff(0, tb.u_power.u_power_chk.a_stopped_still);
    $assertoff(0, tb.u_power.u_power_chk.a_stopped_first);

    for (int i = 0; i < REQUESTS; i++) one_request();
    wait_cycles(10);

    // Every rule must have been reached
    $display("accepts by policy: %0d %0d %0d, after a flush closed frames: %0d", n_accept[0],
             n_accept[1], n_accept[2], n_flush_accept);
    $display("denies: activity %0d, open frame %0d, time-out %0d", n_cause[CAUSE_ACTIVITY],
             n_cause[CAUSE_OPEN], n_cause[CAUSE_TIMEOUT]);
    $display("resets: in run %0d, pending %0d, stopped %0d, denied %0d, request held across %0d",
             n_reset[M_RUN], n_reset[M_REQUEST], n_reset[M_STOPPED], n_reset[M_DENIED],
             n_reset_held);
    $display("waits over 1000 cycles %0d, valids while stopped %0d, cycles with QACTIVE low %0d",
             n_long_wait, n_stopped_valid, n_qactive_low);
    $display("requests dropped by QREQn before an answer: %0d", n_drop);
    if (n_drop == 0) fail("no request was dropped");
    if (n_accept[0] == 0 || n_accept[1] == 0 || n_accept[2] == 0) fail("a policy never accepted");
    if (n_flush_accept == 0) fail("no accept after a flush");
    if (n_cause[CAUSE_ACTIVITY] == 0 || n_cause[CAUSE_OPEN] == 0 || n_cause[CAUSE_TIMEOUT] == 0)
      fail("a deny cause was never reached");
    if (n_reset[M_REQUEST] == 0 || n_reset[M_STOPPED] == 0 || n_reset[M_DENIED] == 0
        || n_reset_held == 0)
      fail("a reset case was never reached");
    if (n_long_wait == 0 || n_stopped_valid == 0) fail("no long wait or no valid while stopped");
    $display("cycles with the clock gated: ts_enc %0d, cam %0d, frame builder %0d", n_gated[0],
             n_gated[1], n_gated[2]);
    if (n_gated[0] == 0 || n_gated[1] == 0 || n_gated[2] == 0) fail("a unit clock was never gated");
    $display("cycles with the clock gated: regs %0d, hot tier %0d, migration %0d, ingest %0d",
             n_unit_gated[0], n_unit_gated[1], n_unit_gated[2], n_unit_gated[3]);
    $display("cycles with the clock gated: tier table %0d, read path %0d, cold fetch %0d",
             n_unit_gated[4], n_unit_gated[5], n_unit_gated[6]);
    for (int u = 0; u < 7; u++) if (n_unit_gated[u] == 0) fail("a unit clock was never gated");
    $display("cycles checked stopped and quiet %0d, QACTIVE from W valid alone %0d, from a held command while stopped %0d",
             n_still, n_qactive_wvalid, n_qactive_held);
    if (n_still == 0 || n_qactive_wvalid == 0 || n_qactive_held == 0)
      fail("the stopped state, W valid or held commands were not exercised");
    if (errors == 0) $display("PASS power");
    else $display("TEST power FAILED with %0d errors", errors);
    $finish;
  end

endmodule
