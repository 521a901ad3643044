module tb;
  import kz_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned ACCESS_LIMIT = 1000;  // cycles one access may wait after init
  localparam int unsigned HISTORY = 16;

  // Register map of the interface specification, kept apart from the package
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_FRAME_LIMIT = 12'h00C;
  localparam logic [11:0] A_TIMEOUT = 12'h010;
  localparam logic [11:0] A_HOT_WM = 12'h014;
  localparam logic [11:0] A_COLD_BASE = 12'h018;
  localparam logic [11:0] A_COLD_BLOCKS = 12'h01C;
  localparam logic [11:0] A_RETRY_LIMIT = 12'h020;
  localparam logic [11:0] A_Q_TIMEOUT = 12'h024;
  localparam logic [11:0] A_CMD = 12'h028;
  localparam logic [11:0] A_IRQ_STATUS = 12'h030;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h034;
  localparam logic [11:0] A_HOT_USAGE = 12'h03C;
  localparam logic [11:0] A_DIR_INDEX = 12'h040;
  localparam logic [11:0] A_DIR_LO = 12'h044;
  localparam logic [11:0] A_DIR_HI = 12'h048;
  localparam logic [11:0] A_COUNTER = 12'h080;
  localparam logic [11:0] A_MODE = 12'h100;
  localparam logic [11:0] A_STREAM_STATUS = 12'h200;

  localparam logic [31:0] ID_VALUE = 32'h4B5A_0100;
  localparam int unsigned NUM_COUNTERS = 16;
  localparam int unsigned NUM_IRQS = 9;
  localparam int unsigned IRQ_BIT_CFG_ERROR = 6;

  // ==========================================================================
  // CLOCK AND DEVICES
  // ==========================================================================
  logic clk;
  logic rst_n;
  logic init_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  logic              [  APB_ADDR_W-1:0] paddr;
  logic              [  APB_DATA_W-1:0] pwdata;
  logic              [             3:0] pstrb;
  logic              [             2:0] pprot;
  logic              [  APB_DATA_W-1:0] prdata;
  logic                                 pready;
  logic                                 pslverr;
  kz_cfg_t                              cfg;
  kz_stream_cfg_t    [     STREAMS-1:0] stream_cfg;
  kz_cmd_t                              cmd;
  logic                                 cmd_held;
  kz_count_t                            tb_count;
  kz_count_t                            regs_count;
  kz_irq_t                              tb_irq;
  kz_irq_t                              regs_irq;
  logic                                 irq;
  logic              [PAGE_COUNT_W-1:0] hot_used;
  logic              [PAGE_COUNT_W-1:0] hot_resv;
  logic                                 status_req_valid;
  logic              [    STREAM_W-1:0] status_req_stream;
  logic                                 status_rsp_valid;
  kz_stream_status_t                    status_rsp;
  logic                                 dir_req_valid;
  kz_frame_idx_t                        dir_req_idx;
  logic                                 dir_rsp_valid;
  kz_tier_entry_t                       dir_rsp;

  logic                                 q_stopped;

  // Events of every unit, the power unit's included
  assign regs_count = tb_count;
  assign regs_irq   = tb_irq;

  kz_regs u_regs (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .init_done_i        (init_done),
      .q_stopped_i        (q_stopped),
      .psel_i             (psel),
      .penable_i          (penable),
      .pwrite_i           (pwrite),
      .paddr_i            (paddr),
      .pwdata_i           (pwdata),
      .pstrb_i            (pstrb),
      .pprot_i            (pprot),
      .prdata_o           (prdata),
      .pready_o           (pready),
      .pslverr_o          (pslverr),
      .cfg_o              (cfg),
      .stream_cfg_o       (stream_cfg),
      .cmd_o              (cmd),
      .cmd_held_o         (cmd_held),
      .count_i            (regs_count),
      .irq_src_i          (regs_irq),
      .irq_o              (irq),
      .hot_used_pages_i   (hot_used),
      .hot_resv_pages_i   (hot_resv),
      .status_req_valid_o (status_req_valid),
      .status_req_stream_o(status_req_stream),
      .status_rsp_valid_i (status_rsp_valid),
      .status_rsp_i       (status_rsp),
      .dir_req_valid_o    (dir_req_valid),
      .dir_req_idx_o      (dir_req_idx),
      .dir_rsp_valid_i    (dir_rsp_valid),
      .dir_rsp_i          (dir_rsp)
  );

  // ==========================================================================
  // FIELD MAPS OF THE SPECIFICATION
  // ==========================================================================
  // Counter i in offset order, by name
  function automatic kz_count_t count_of(input int index);
    kz_count_t count = '0;
    case (index)
      0: count.rec_accepted = 1'b1;
      1: count.drop_format = 1'b1;
      2: count.drop_tid = 1'b1;
      3: count.drop_mode = 1'b1;
      4: count.drop_disabled = 1'b1;
      5: count.drop_overflow = 1'b1;
      6: count.drop_blocked = 1'b1;
      7: count.frame_committed = 1'b1;
      8: count.frame_migrated = 1'b1;
      9: count.mig_retry = 1'b1;
      10: count.mig_fault = 1'b1;
      11: count.eviction = 1'b1;
      12: count.read_error = 1'b1;
      13: count.crc_error = 1'b1;
      14: count.q_accept = 1'b1;
      15: count.q_deny = 1'b1;
      default: ;
    endcase
    return count;
  endfunction

  // IRQ_STATUS bit b, by name
  function automatic kz_irq_t irq_of(input int bit_index);
    kz_irq_t source = '0;
    case (bit_index)
      0: source.drop = 1'b1;
      1: source.stream_blocked = 1'b1;
      2: source.mig_fault = 1'b1;
      3: source.eviction = 1'b1;
      4: source.read_error = 1'b1;
      5: source.crc_error = 1'b1;
      6: source.cfg_error = 1'b1;
      7: source.hot_high = 1'b1;
      8: source.q_deny = 1'b1;
      default: ;
    endcase
    return source;
  endfunction

  function automatic logic [63:0] entry_word(input kz_tier_entry_t entry);
    logic [63:0] word = '0;
    word[2:0]   = entry.state;
    word[16:3]  = entry.seq;
    word[29:17] = entry.raw_len;
    word[34:30] = entry.pages;
    word[58:35] = entry.loc;
    return word;
  endfunction

  function automatic logic [31:0] stream_status_word(input kz_stream_status_t status);
    logic [31:0] word = '0;
    word[0]    = status.open;
    word[2:1]  = status.mode;
    word[4:3]  = status.window;
    word[5]    = status.blocked;
    word[21:8] = status.next_seq;
    return word;
  endfunction

  function automatic bit is_mapped(input logic [11:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr inside {A_ID, A_CTRL, A_STATUS, A_FRAME_LIMIT, A_TIMEOUT, A_HOT_WM, A_COLD_BASE,
                     A_COLD_BLOCKS, A_RETRY_LIMIT, A_Q_TIMEOUT, A_CMD, A_IRQ_STATUS,
                     A_IRQ_ENABLE, A_HOT_USAGE, A_DIR_INDEX, A_DIR_LO, A_DIR_HI}) begin
      return 1'b1;
    end
    if (addr >= 12'h080 && addr <= 12'h0BC) return 1'b1;
    if (addr >= 12'h100 && addr <= 12'h1FC) return 1'b1;
    if (addr >= 12'h200 && addr <= 12'h2FC) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit is_stream_status(input logic [11:0] addr);
    return addr[1:0] == 2'b00 && addr >= 12'h200 && addr <= 12'h2FC;
  endfunction

  // ==========================================================================
  // REGISTER MODEL
  // ==========================================================================
  int                 errors;
  int unsigned        cycle;

  logic               m_ovf_drop;
  logic        [ 1:0] m_q_policy;
  logic        [12:0] m_frame_limit;
  logic        [31:0] m_timeout;
  logic        [ 8:0] m_hot_low;
  logic        [ 8:0] m_hot_high;
  logic        [23:0] m_cold_base;
  logic        [24:0] m_cold_blocks;
  logic        [ 3:0] m_retry_limit;
  logic        [31:0] m_q_timeout;
  logic        [ 8:0] m_irq_enable;
  logic        [ 9:0] m_dir_index;
  logic        [63:0] m_dir_entry;
  logic        [ 4:0] m_mode        [     STREAMS];

  // IRQ_STATUS as events: a bit reads 1 at cycle t when it was set in a
  // cycle before t and no later than its last clear
  int                 irq_sets      [    NUM_IRQS] [           $];
  int                 irq_cleared   [    NUM_IRQS];

  // Counters and inputs as they stood at the start of recent cycles
  int unsigned        counter_total [NUM_COUNTERS];
  int unsigned        counter_at    [     HISTORY] [NUM_COUNTERS];
  logic        [ 8:0] used_at       [     HISTORY];
  logic        [ 8:0] resv_at       [     HISTORY];
  logic               init_at       [     HISTORY];
  logic               stopped_at    [     HISTORY];

  typedef struct {
    logic [2:0] op;
    logic [9:0] arg;
    int         cycle;
  } cmd_rec_t;

  // Commands of the specification: a legal CMD write acts in the next cycle,
  // unless it finds the block stopped, commands held or a command going out,
  // in which case it is held (at most four). Held commands go out one every
  // second cycle while the block is not stopped.
  localparam int unsigned HELD_MAX = 4;

  cmd_rec_t cmd_held_model[$];
  cmd_rec_t cmd_written[$];  // legal CMD writes not yet stepped, by cycle
  cmd_rec_t cmd_pulse;  // command expected in the cycle being checked
  bit       cmd_pulse_valid;

  // Statistics, so that an empty run fails
  int unsigned n_reads;
  int unsigned n_writes;
  int unsigned n_slverr;
  int unsigned n_cfg_error;
  int unsigned n_cmd;
  int unsigned n_cmd_held;
  int unsigned n_cmd_overflow;
  int unsigned n_cmd_behind;  // written after the exit behind held commands
  int unsigned n_cmd_full_leaving;  // written with four held as the first one leaves
  int unsigned n_held_stopped_high;  // cycles with commands held while stopped
  int unsigned n_dir;
  int unsigned n_status;
  int unsigned n_counter_races;
  int unsigned n_irq_high;
  int unsigned n_waits_before_init;
  int unsigned n_stopped_reads;
  int unsigned n_w1c_races;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void model_reset();
    m_ovf_drop    = 1'b0;
    m_q_policy    = 2'd0;
    m_frame_limit = 13'd4096;
    m_timeout     = '0;
    m_hot_low     = 9'd96;
    m_hot_high    = 9'd160;
    m_cold_base   = '0;
    m_cold_blocks = 25'd20;
    m_retry_limit = 4'd3;
    m_q_timeout   = 32'd4096;
    m_irq_enable  = '0;
    m_dir_index   = '0;
    m_dir_entry   = '0;
    foreach (m_mode[stream]) m_mode[stream] = 5'h10;  // disabled, RAW, window 512
    for (int b = 0; b < NUM_IRQS; b++) begin
      irq_sets[b].delete();
      irq_cleared[b] = -1;
    end
    foreach (counter_total[i]) counter_total[i] = 0;
    cmd_held_model.delete();
    cmd_written.delete();
    cmd_pulse_valid = 1'b0;
  endfunction

  function automatic bit irq_bit_at(input int bit_index, input int at_cycle);
    for (int k = 0; k < irq_sets[bit_index].size(); k++) begin
      if (irq_sets[bit_index][k] >= irq_cleared[bit_index] && irq_sets[bit_index][k] < at_cycle) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [8:0] irq_status_at(input int at_cycle);
    logic [8:0] status;
    for (int b = 0; b < NUM_IRQS; b++) status[b] = irq_bit_at(b, at_cycle);
    return status;
  endfunction

  function automatic void irq_set_event(input int bit_index, input int at_cycle);
    irq_sets[bit_index].push_back(at_cycle);
  endfunction

  function automatic void irq_clear_event(input int bit_index, input int at_cycle);
    int kept[$];
    irq_cleared[bit_index] = at_cycle;
    for (int k = 0; k < irq_sets[bit_index].size(); k++) begin
      if (irq_sets[bit_index][k] >= at_cycle) kept.push_back(irq_sets[bit_index][k]);
    end
    irq_sets[bit_index] = kept;
  endfunction

  function automatic void cfg_error(input int at_cycle);
    n_cfg_error++;
    irq_set_event(IRQ_BIT_CFG_ERROR, at_cycle);
  endfunction

  // Value of a register read that samples in cycle at_cycle
  function automatic logic [31:0] model_read(input logic [11:0] addr, input int at_cycle,
                                             input logic [31:0] status_word);
    logic [31:0] word = '0;
    int slot = at_cycle % HISTORY;
    if (!is_mapped(addr)) return '0;
    if (addr >= 12'h080 && addr <= 12'h0BC) return counter_at[slot][addr[5:2]];
    if (addr >= 12'h100 && addr <= 12'h1FC) return {27'd0, m_mode[addr[7:2]]};
    if (is_stream_status(addr)) return status_word;
    case (addr)
      A_ID: word = ID_VALUE;
      A_CTRL: word = {29'd0, m_q_policy, m_ovf_drop};
      A_STATUS: word = {30'd0, stopped_at[slot], init_at[slot]};
      A_FRAME_LIMIT: word = {19'd0, m_frame_limit};
      A_TIMEOUT: word = m_timeout;
      A_HOT_WM: word = {7'd0, m_hot_high, 7'd0, m_hot_low};
      A_COLD_BASE: word = {m_cold_base, 8'd0};
      A_COLD_BLOCKS: word = {7'd0, m_cold_blocks};
      A_RETRY_LIMIT: word = {28'd0, m_retry_limit};
      A_Q_TIMEOUT: word = m_q_timeout;
      A_CMD: word = '0;
      A_IRQ_STATUS: word = {23'd0, irq_status_at(at_cycle)};
      A_IRQ_ENABLE: word = {23'd0, m_irq_enable};
      A_HOT_USAGE: word = {7'd0, resv_at[slot], 7'd0, used_at[slot]};
      A_DIR_INDEX: word = {22'd0, m_dir_index};
      A_DIR_LO: word = m_dir_entry[31:0];
      A_DIR_HI: word = m_dir_entry[63:32];
      default: word = '0;
    endcase
    return word;
  endfunction

  // Effect of a write that takes place in cycle at_cycle
  function automatic void model_write(input logic [11:0] addr, input logic [31:0] data,
                                      input int at_cycle, input logic [63:0] dir_word);
    int low;
    int high;
    int value;
    if (!is_mapped(addr)) return;
    if (addr >= 12'h100 && addr <= 12'h1FC) begin
      if (data[4:3] == 2'd3) cfg_error(at_cycle);
      else m_mode[addr[7:2]] = data[4:0];
      return;
    end
    case (addr)
      A_CTRL: begin
        if (data[2:1] == 2'd3) cfg_error(at_cycle);
        else begin
          m_ovf_drop = data[0];
          m_q_policy = data[2:1];
        end
      end
      A_FRAME_LIMIT: begin
        value = int'(data[12:0]);
        if (value < 256 || value > 4096) cfg_error(at_cycle);
        else m_frame_limit = data[12:0];
      end
      A_TIMEOUT: m_timeout = data;
      A_HOT_WM: begin
        low  = int'(data[8:0]);
        high = int'(data[24:16]);
        if (low < 1 || low >= high || high > 190) cfg_error(at_cycle);
        else begin
          m_hot_low  = data[8:0];
          m_hot_high = data[24:16];
        end
      end
      A_COLD_BASE: m_cold_base = data[31:8];
      A_COLD_BLOCKS: begin
        value = int'(data[24:0]);
        if (value < 20 || value > 16777216) cfg_error(at_cycle);
        else m_cold_blocks = data[24:0];
      end
      A_RETRY_LIMIT: m_retry_limit = data[3:0];
      A_Q_TIMEOUT: m_q_timeout = data;
      A_CMD: begin
        if (data[2:0] == 3'd0 || data[2:0] > 3'd4) cfg_error(at_cycle);
        else cmd_written.push_back('{op: data[2:0], arg: data[25:16], cycle: at_cycle});
      end
      A_IRQ_STATUS: begin
        for (int b = 0; b < NUM_IRQS; b++) begin
          if (data[b]) begin
            if (irq_bit_at(b, at_cycle + 1) && !irq_bit_at(b, at_cycle)) n_w1c_races++;
            irq_clear_event(b, at_cycle);
          end
        end
      end
      A_IRQ_ENABLE: m_irq_enable = data[8:0];
      A_DIR_INDEX: begin
        m_dir_index = data[9:0];
        m_dir_entry = dir_word;
      end
      default: ;  // read-only registers ignore writes
    endcase
  endfunction

  // ==========================================================================
  // RESPONDERS
  // ==========================================================================
  logic status_pulse;
  logic status_now;
  int   status_delay;
  logic dir_pulse;
  logic dir_now;
  int   dir_delay;

  // A responder answers in the request cycle (now), after a few cycles or,
  // rarely, after a long wait
  function automatic int pick_delay();
    int pick = $urandom_range(0, 19);
    if (pick == 0) return $urandom_range(100, 300);
    return $urandom_range(1, 24);
  endfunction

  assign status_rsp_valid = status_pulse || (status_req_valid && status_now);
  assign dir_rsp_valid    = dir_pulse || (dir_req_valid && dir_now);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_pulse <= 1'b0;
      status_now   <= 1'b0;
      status_delay = 0;
      status_rsp <= kz_stream_status_t'($urandom);
    end else begin
      status_pulse <= 1'b0;
      if (status_delay > 0) begin
        status_delay--;
        if (status_delay == 0) status_pulse <= 1'b1;
      end
      if (status_rsp_valid) begin
        status_rsp <= kz_stream_status_t'($urandom);
        status_now <= $urandom_range(0, 3) == 0;
      end
      if (status_req_valid && !status_now) begin
        status_delay = pick_delay() - 1;
        if (status_delay == 0) status_pulse <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_pulse <= 1'b0;
      dir_now   <= 1'b0;
      dir_delay = 0;
      dir_rsp <= kz_tier_entry_t'({$urandom, $urandom});
    end else begin
      dir_pulse <= 1'b0;
      if (dir_delay > 0) begin
        dir_delay--;
        if (dir_delay == 0) dir_pulse <= 1'b1;
      end
      if (dir_rsp_valid) begin
        dir_rsp <= kz_tier_entry_t'({$urandom, $urandom});
        dir_now <= $urandom_range(0, 3) == 0;
      end
      if (dir_req_valid && !dir_now) begin
        dir_delay = pick_delay() - 1;
        if (dir_delay == 0) dir_pulse <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // BACKGROUND EVENTS
  // ==========================================================================
  int count_density;  // percent per counter and cycle, 0 for none
  int irq_density;  // percent per source and cycle

  always @(posedge clk) begin
    kz_count_t count;
    kz_irq_t   source;
    count  = '0;
    source = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if ($urandom_range(0, 99) < count_density) count |= count_of(i);
    end
    for (int b = 0; b < NUM_IRQS; b++) begin
      if ($urandom_range(0, 99) < irq_density) source |= irq_of(b);
    end
    tb_count <= count;
    tb_irq   <= source;
    hot_used <= 9'($urandom_range(0, 256));
    hot_resv <= 9'($urandom_range(0, 256));
  end

  // ==========================================================================
  // MONITOR
  // ==========================================================================
  logic        in_access;
  int          access_start;
  int          init_rise;
  logic        access_waited;  // access phase seen while init was low
  int          dir_reqs;
  int          dir_rsps;
  int          dir_rsp_cycle;
  logic [63:0] dir_rsp_word;
  int          status_reqs;
  int          status_rsps;
  logic [31:0] status_rsp_word;
  logic        init_prev;


  function automatic void start_access();
    in_access     = 1'b1;
    access_start  = cycle;
    access_waited = 1'b0;
    dir_reqs      = 0;
    dir_rsps      = 0;
    status_reqs   = 0;
    status_rsps   = 0;
  endfunction

  function automatic void finish_access();
    int          at_cycle = cycle - 1;
    logic [31:0] expected;
    bit          expect_error = !is_mapped(paddr);

    if (!init_done) fail("access completed while init_done is low");
    if (access_waited) begin
      n_waits_before_init++;
      if (cycle <= init_rise) fail("access waiting for init completed before init");
    end
    if (pslverr !== expect_error) begin
      fail($sformatf("access to %03h: pslverr %0b, expected %0b", paddr, pslverr, expect_error));
    end
    if (expect_error) n_slverr++;

    if (pwrite && paddr == A_DIR_INDEX) begin
      n_dir++;
      if (dir_reqs != 1 || dir_rsps != 1) begin
        fail($sformatf("DIR_INDEX write saw %0d requests, %0d responses", dir_reqs, dir_rsps));
      end
    end
    if (!pwrite && is_stream_status(paddr)) begin
      n_status++;
      if (status_reqs != 1 || status_rsps != 1) begin
        fail($sformatf(
             "STREAM_STATUS read saw %0d requests, %0d responses", status_reqs, status_rsps));
      end
    end

    if (pwrite) begin
      n_writes++;
      model_write(paddr, pwdata, at_cycle, dir_rsp_word);
    end else begin
      n_reads++;
      expected = model_read(paddr, at_cycle, status_rsp_word);
      if (prdata !== expected) begin
        fail($sformatf("read of %03h: %08h, expected %08h", paddr, prdata, expected));
      end
      if (paddr == A_STATUS && expected[1]) n_stopped_reads++;
      if (paddr >= 12'h080 && paddr <= 12'h0BC && paddr[1:0] == 2'b00
          && counter_at[cycle % HISTORY][paddr[5:2]] != counter_at[at_cycle % HISTORY][paddr[5:2]]) begin
        n_counter_races++;  // the counter stepped in the cycle it was sampled
      end
    end
    in_access = 1'b0;
  endfunction

  // Steps the command model through cycle cycle - 1, whose CMD write is known
  // by now, and checks the command and the held flag of this cycle.
  function automatic void check_cmd();
    int       last = cycle - 1;
    bit       stopped = stopped_at[last % HISTORY];
    bit       pulse_out = cmd_pulse_valid;
    bit       written = 1'b0;
    bit       release_now;
    cmd_rec_t write;
    cmd_rec_t next;
    bit       next_valid = 1'b0;

    if (cmd_written.size() > 0 && cmd_written[0].cycle == last) begin
      write   = cmd_written.pop_front();
      written = 1'b1;
    end
    if (cmd_written.size() > 0 && cmd_written[0].cycle < last) begin
      fail("CMD write left behind by the command model");
      cmd_written.delete();
    end

    release_now = !stopped && cmd_held_model.size() > 0 && !pulse_out;
    if (written) begin
      if (stopped || cmd_held_model.size() > 0 || pulse_out) begin
        if (cmd_held_model.size() >= HELD_MAX && !release_now) begin
          n_cmd_overflow++;
          cfg_error(last);
        end else begin
          if (cmd_held_model.size() >= HELD_MAX) n_cmd_full_leaving++;
          if (!stopped) n_cmd_behind++;
          else n_cmd_held++;
          cmd_held_model.push_back(write);
        end
      end else begin
        next = write;
        next_valid = 1'b1;
      end
    end
    if (release_now) begin
      next = cmd_held_model.pop_front();
      next_valid = 1'b1;
    end
    cmd_pulse = next;
    cmd_pulse_valid = next_valid;

    if (cmd_pulse_valid) begin
      n_cmd++;
      if (cmd.op !== cmd_pulse.op || cmd.arg !== cmd_pulse.arg)
        fail($sformatf("command %0d/%03h, expected %0d/%03h", cmd.op, cmd.arg, cmd_pulse.op,
                       cmd_pulse.arg));
    end else if (cmd.op !== CMD_NONE) begin
      fail($sformatf("command %0d pulse, none expected", cmd.op));
    end
    if (cmd_held !== (cmd_held_model.size() > 0))
      fail($sformatf("held flag %b with %0d commands held", cmd_held, cmd_held_model.size()));
    if (q_stopped && cmd_held) n_held_stopped_high++;
  endfunction

  function automatic void check_outputs();
    logic expected_irq;
    if (cfg.ovf_drop !== m_ovf_drop || cfg.q_policy !== m_q_policy
        || cfg.frame_limit !== m_frame_limit || cfg.timeout !== m_timeout
        || cfg.hot_low !== m_hot_low || cfg.hot_high !== m_hot_high
        || cfg.cold_base !== m_cold_base || cfg.cold_blocks !== m_cold_blocks
        || cfg.retry_limit !== m_retry_limit || cfg.q_timeout !== m_q_timeout) begin
      fail("cfg_o differs from the register model");
    end
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (stream_cfg[stream].enable !== m_mode[stream][0]
          || stream_cfg[stream].mode !== m_mode[stream][2:1]
          || stream_cfg[stream].window !== m_mode[stream][4:3]) begin
        fail($sformatf("stream_cfg_o[%0d] differs from MODE[%0d]", stream, stream));
      end
    end
    expected_irq = |(irq_status_at(cycle) & m_irq_enable);
    if (irq !== expected_irq) fail($sformatf("irq_o %0b, expected %0b", irq, expected_irq));
    if (irq) n_irq_high++;
  endfunction

  // HOT_HIGH is set when the used pages climb to the mark. The mark is taken from cfg_o, which is
  // checked against the register model on its own.
  logic hot_above_prev;

  always @(posedge clk) begin
    int slot;
    slot = cycle % HISTORY;
    if (!rst_n) begin
      hot_above_prev = 1'b0;
      model_reset();
      in_access = 1'b0;
      init_prev = 1'b0;
    end else begin
      // inputs as they stand in this cycle
      for (int i = 0; i < NUM_COUNTERS; i++) counter_at[slot][i] = counter_total[i];
      used_at[slot] = hot_used;
      resv_at[slot] = hot_resv;
      init_at[slot] = init_done;
      stopped_at[slot] = q_stopped;
      if (init_done && !init_prev) init_rise = cycle;
      init_prev = init_done;

      // events of this cycle
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if ((regs_count & count_of(i)) != '0) counter_total[i]++;
      end
      for (int b = 0; b < NUM_IRQS; b++) begin
        if ((regs_irq & irq_of(b)) != '0) irq_set_event(b, cycle);
      end
      if (hot_used >= cfg.hot_high && !hot_above_prev) irq_set_event(7, cycle);
      hot_above_prev = hot_used >= cfg.hot_high;

      // APB transfer
      if (pready && !(psel && penable)) fail("pready_o outside an access phase");
      if (pready && !init_done) fail("pready_o while init_done is low");
      if (psel && penable && !in_access) start_access();
      if (in_access && !init_done) access_waited = 1'b1;

      if (dir_req_valid) begin
        dir_reqs++;
        if (!in_access || !pwrite || paddr != A_DIR_INDEX)
          fail("directory request without a DIR_INDEX write");
        else if (dir_req_idx !== pwdata[9:0]) fail("directory request for the wrong index");
      end
      if (dir_rsp_valid) begin
        dir_rsps++;
        dir_rsp_cycle = cycle;
        dir_rsp_word  = entry_word(dir_rsp);
      end
      if (status_req_valid) begin
        status_reqs++;
        if (!in_access || pwrite || !is_stream_status(paddr)) begin
          fail("status request without a STREAM_STATUS read");
        end else if (status_req_stream !== paddr[7:2]) fail("status request for the wrong stream");
      end
      if (status_rsp_valid) begin
        status_rsps++;
        status_rsp_word = stream_status_word(status_rsp);
      end

      if (in_access && pready) finish_access();
      else if (in_access && init_done && cycle - access_start > ACCESS_LIMIT) begin
        fail($sformatf("access to %03h not answered", paddr));
        in_access = 1'b0;
      end

      check_cmd();
      check_outputs();
    end
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog: test did not finish");
      $finish;
    end
  end

  // ==========================================================================
  // APB DRIVER
  // ==========================================================================
  // Called just after a clock edge; returns just after the completing edge.
  // The select is dropped by the next wait, not at completion, so that no bus
  // signal gets two nonblocking writes in one time step.
  logic apb_held;

  task automatic release_bus();
    if (apb_held) begin
      psel    <= 1'b0;
      penable <= 1'b0;
      apb_held = 1'b0;
    end
  endtask

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= 4'($urandom);
    pprot   <= 3'($urandom);
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    apb_held = 1'b1;
  endtask

  task automatic apb_read(input logic [11:0] addr);
    apb(1'b0, addr, $urandom);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    apb(1'b1, addr, data);
  endtask

  task automatic wait_cycles(input int count);
    if (count > 0) release_bus();
    repeat (count) @(posedge clk);
  endtask

  task automatic gap();
    int pick = $urandom_range(0, 3);
    if (pick == 3) pick = $urandom_range(0, 8);
    wait_cycles(pick);
  endtask

  // ==========================================================================
  // STIMULUS VALUES
  // ==========================================================================
  function automatic logic [31:0] upper_noise(input int keep_bits);
    if ($urandom_range(0, 2) != 0) return '0;
    return $urandom & ~((32'd1 << keep_bits) - 1);
  endfunction

  function automatic logic [8:0] pick_page_count();
    logic [8:0] edges[11] = '{
        9'd0,
        9'd1,
        9'd2,
        9'd95,
        9'd96,
        9'd159,
        9'd160,
        9'd189,
        9'd190,
        9'd191,
        9'd511
    };
    if ($urandom_range(0, 1) == 0) return edges[$urandom_range(0, $size(edges)-1)];
    return 9'($urandom_range(0, 200));
  endfunction

  function automatic logic [31:0] pick_value(input logic [11:0] addr);
    logic [31:0] word;
    case (addr)
      A_FRAME_LIMIT: begin
        logic [12:0] edges[9] = '{
            13'd0,
            13'd1,
            13'd255,
            13'd256,
            13'd257,
            13'd4095,
            13'd4096,
            13'd4097,
            13'd8191
        };
        case ($urandom_range(
            0, 2
        ))
          0: word = {19'd0, edges[$urandom_range(0, $size(edges)-1)]};
          1: word = 32'($urandom_range(256, 4096));
          default: word = 32'($urandom_range(0, 8191));
        endcase
        return word | upper_noise(13);
      end
      A_HOT_WM: begin
        word = {7'd0, pick_page_count(), 7'd0, pick_page_count()};
        if ($urandom_range(0, 3) == 0) begin
          int low = $urandom_range(1, 189);
          word = {7'd0, 9'($urandom_range(low + 1, 190)), 7'd0, 9'(low)};
        end
        return word | (upper_noise(0) & 32'hFE00_FE00);
      end
      A_COLD_BLOCKS: begin
        logic [24:0] edges[8] = '{
            25'd0,
            25'd19,
            25'd20,
            25'd21,
            25'd16777215,
            25'd16777216,
            25'd16777217,
            25'h1FF_FFFF
        };
        if ($urandom_range(0, 1) == 0) word = {7'd0, edges[$urandom_range(0, $size(edges)-1)]};
        else word = 32'($urandom_range(0, 33554431));
        return word | upper_noise(25);
      end
      A_CMD: begin
        word = $urandom & 32'hFFFF_FFF8;
        word[2:0] = 3'($urandom_range(0, 7));
        return word;
      end
      default: return $urandom;
    endcase
  endfunction

  localparam logic [31:0] FRAME_LIMIT_EDGES[11] = '{
      0,
      1,
      255,
      256,
      257,
      4095,
      4096,
      4097,
      8191,
      32'h0000_2100,
      32'hFFFF_F000
  };
  localparam logic [31:0] HOT_WM_EDGES[13] = '{
      {16'd100, 16'd0},
      {16'd2, 16'd1},
      {16'd190, 16'd1},
      {16'd191, 16'd1},
      {16'd190, 16'd189},
      {16'd190, 16'd190},
      {16'd100, 16'd100},
      {16'd100, 16'd101},
      {16'd160, 16'd96},
      {16'h01FF, 16'h01FF},
      {16'h01FF, 16'd5},
      {16'h0200, 16'd5},
      {16'hFEBE, 16'hFE01}
  };
  localparam logic [31:0] COLD_BLOCKS_EDGES[9] = '{
      0,
      19,
      20,
      21,
      16777215,
      16777216,
      16777217,
      32'h01FF_FFFF,
      32'h0200_0014
  };

  localparam logic [11:0] RW_REGS[10] = '{
      A_CTRL,
      A_FRAME_LIMIT,
      A_TIMEOUT,
      A_HOT_WM,
      A_COLD_BASE,
      A_COLD_BLOCKS,
      A_RETRY_LIMIT,
      A_Q_TIMEOUT,
      A_IRQ_ENABLE,
      A_DIR_INDEX
  };

  function automatic logic [11:0] pick_addr();
    int pick = $urandom_range(0, 99);
    if (pick < 8) return 12'($urandom_range(0, 4095));  // anywhere, aligned or not
    if (pick < 14) return 12'($urandom_range(0, 1023)) << 2;
    if (pick < 34) return A_COUNTER + 12'($urandom_range(0, 15) * 4);
    if (pick < 44) return A_MODE + 12'($urandom_range(0, 63) * 4);
    if (pick < 50) return A_STREAM_STATUS + 12'($urandom_range(0, 63) * 4);
    if (pick < 58) return A_IRQ_STATUS;
    if (pick < 62) return A_CMD;
    if (pick < 66) return A_HOT_USAGE;
    if (pick < 70) return A_DIR_LO + 12'($urandom_range(0, 1) * 4);
    if (pick < 74) return A_STATUS;
    return RW_REGS[$urandom_range(0, $size(RW_REGS)-1)];
  endfunction

  // ==========================================================================
  // COUNTER PRELOAD
  // ==========================================================================
  // Counters are forced close to the top so that a short run sees them wrap.
  // No increment may be driven while the force is on, and the checker's
  // counter step is off around it.
  event        wrap_event;
  logic [31:0] wrap_value [NUM_COUNTERS];

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_wrap
    always @(wrap_event) begin
      force u_regs.g_counter[index].count_q = wrap_value[index];
      @(posedge clk);
      release u_regs.g_counter[index].count_q;
    end
  end

  task automatic preload_counters();
    count_density = 0;
    wait_cycles(2);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      wrap_value[i]    = 32'hFFFF_FFFF - 32'($urandom_range(0, 40));
      counter_total[i] = wrap_value[i];
    end
    $assertkill(0, tb.u_regs.u_regs_chk);
    ->wrap_event;
    wait_cycles(3);
    $asserton(0, tb.u_regs.u_regs_chk);
  endtask

  // ==========================================================================
  // Q-CHANNEL STATE
  // ==========================================================================
  // Every stop period must show as a rise of q_stopped. An exit and the next
  // stop are kept an edge apart, because Verilator keeps the first of two
  // nonblocking writes made in one time step across an event control, and
  // the standard merges the two periods.
  int unsigned stop_periods;
  int unsigned stop_rises;
  logic        stopped_last;

  always @(posedge clk) begin
    if (q_stopped === 1'b1 && stopped_last !== 1'b1) stop_rises++;
    stopped_last = q_stopped;
  end

  task automatic stop_begin(input bit own_bus);
    if (q_stopped && own_bus) wait_cycles(1);
    else if (q_stopped) @(posedge clk);
    q_stopped <= 1'b1;
    stop_periods++;
  endtask

  // STATUS.Q_STOPPED follows the power unit's state, which stays for a while
  task automatic q_stop_period();
    repeat ($urandom_range(0, 40)) @(posedge clk);
    stop_begin(1'b0);
    repeat ($urandom_range(1, 60)) @(posedge clk);
    q_stopped <= 1'b0;
  endtask

  // Commands and other writes while stopped: a few CMD writes, sometimes more
  // than four, then the exit with more CMD writes close behind it
  function automatic logic [31:0] pick_cmd();
    logic [31:0] word = $urandom & 32'h03FF_0000;
    word[2:0] = $urandom_range(0, 9) == 0 ? 3'($urandom_range(5, 7)) : 3'($urandom_range(1, 4));
    return word;
  endfunction

  task automatic stopped_commands();
    int writes = $urandom_range(0, 3) == 0 ? $urandom_range(5, 7) : $urandom_range(1, 4);
    stop_begin(1'b1);
    gap();
    for (int k = 0; k < writes; k++) begin
      case ($urandom_range(0, 5))
        0: apb_write(A_MODE + 12'($urandom_range(0, 63) * 4), $urandom);
        1: apb_write(A_IRQ_STATUS, $urandom);
        default: ;
      endcase
      apb_write(A_CMD, pick_cmd());
      if ($urandom_range(0, 1) == 0) gap();
    end
    wait_cycles($urandom_range(0, 4));
    q_stopped <= 1'b0;
    for (int k = $urandom_range(0, 3); k > 0; k--) apb_write(A_CMD, pick_cmd());
    gap();
  endtask

  // Four legal commands held, then the exit in the setup phase of a fifth
  // CMD write, so that the write lands in the cycle the first one leaves
  task automatic exit_under_write();
    logic [31:0] word;
    stop_begin(1'b1);
    gap();
    for (int k = 0; k < HELD_MAX; k++) begin
      word = $urandom & 32'h03FF_0000;
      word[2:0] = 3'($urandom_range(1, 4));
      apb_write(A_CMD, word);
      if ($urandom_range(0, 1) == 0) gap();
    end
    wait_cycles($urandom_range(1, 4));
    fork
      apb_write(A_CMD, pick_cmd());
      begin
        @(posedge clk);
        q_stopped <= 1'b0;
      end
    join
    for (int k = $urandom_range(0, 2); k > 0; k--) apb_write(A_CMD, pick_cmd());
    gap();
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  task automatic reset_block(input int init_delay);
    count_density = 0;
    irq_density = 0;
    apb_held = 1'b0;
    rst_n     <= 1'b0;
    init_done <= 1'b0;
    psel      <= 1'b0;
    penable   <= 1'b0;
    pwrite    <= 1'b0;
    paddr     <= '0;
    pwdata    <= '0;
    pstrb     <= '0;
    pprot     <= '0;
    q_stopped <= 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    fork
      begin
        wait_cycles(init_delay);
        init_done <= 1'b1;
      end
    join_none
    @(posedge clk);
  endtask

  // One access issued right after reset, so that it waits for init
  task automatic early_access(input int kind);
    reset_block($urandom_range(8, 80));
    case (kind)
      0: apb_read(A_ID);
      1: apb_write(A_TIMEOUT, $urandom);
      2: apb_write(A_CMD, {6'd0, 10'($urandom), 13'd0, 3'($urandom_range(1, 4))});
      3: apb_write(A_DIR_INDEX, $urandom);
      4: apb_read(A_STREAM_STATUS + 12'($urandom_range(0, 63) * 4));
      5: apb_read(12'h04C);
      6: apb_write(A_FRAME_LIMIT, 32'd100);
      default: apb_write(A_MODE + 12'($urandom_range(0, 63) * 4), $urandom);
    endcase
    gap();
    apb_read(A_TIMEOUT);
    apb_read(A_IRQ_STATUS);
    apb_read(A_DIR_LO);
    wait_cycles(4);
  endtask

  initial begin
    errors = 0;
    cycle  = 0;
    model_reset();

    // reset values, with every read waiting for init first
    reset_block($urandom_range(20, 60));
    count_density = 0;
    irq_density   = 0;
    for (int addr = 0; addr < 12'h300; addr += 4) apb_read(12'(addr));
    for (int k = 0; k < 32; k++) apb_read(12'($urandom_range(12'h300, 12'hFFF)));

    // every read-write register, with legal, illegal and edge values
    for (int round = 0; round < 24; round++) begin
      foreach (RW_REGS[r]) begin
        apb_write(RW_REGS[r], pick_value(RW_REGS[r]));
        gap();
        apb_read(RW_REGS[r]);
      end
      apb_read(A_IRQ_STATUS);
      apb_write(A_IRQ_STATUS, $urandom);
    end
    // range edges of the interface specification
    foreach (FRAME_LIMIT_EDGES[k]) begin
      apb_write(A_FRAME_LIMIT, FRAME_LIMIT_EDGES[k]);
      apb_read(A_FRAME_LIMIT);
    end
    foreach (HOT_WM_EDGES[k]) begin
      apb_write(A_HOT_WM, HOT_WM_EDGES[k]);
      apb_read(A_HOT_WM);
    end
    foreach (COLD_BLOCKS_EDGES[k]) begin
      apb_write(A_COLD_BLOCKS, COLD_BLOCKS_EDGES[k]);
      apb_read(A_COLD_BLOCKS);
    end
    for (int value = 0; value < 16; value++) begin
      apb_write(A_CTRL, 32'(value));
      apb_read(A_CTRL);
      apb_write(A_MODE + 12'(value * 4), 32'(value << 1));
      apb_read(A_MODE + 12'(value * 4));
      apb_write(A_CMD, {6'd0, 10'($urandom), 13'd0, 3'(value)});
      apb_read(A_IRQ_STATUS);
      apb_write(A_IRQ_STATUS, 32'h1FF);
    end
    for (int stream = 0; stream < STREAMS; stream++) begin
      apb_write(A_MODE + 12'(stream * 4), $urandom);
      apb_read(A_MODE + 12'(stream * 4));
      apb_write(A_MODE + 12'(stream * 4), $urandom);
    end
    for (int stream = 0; stream < STREAMS; stream++) apb_read(A_MODE + 12'(stream * 4));
    for (int k = 0; k < 64; k++) begin
      apb_write(A_CMD, pick_value(A_CMD));
      gap();
    end
    for (int k = 0; k < 32; k++) begin
      apb_write(A_ID + 12'($urandom_range(0, 2) * 4), $urandom);  // read-only
      apb_write(A_COUNTER + 12'($urandom_range(0, 15) * 4), $urandom);
      apb_write(A_STREAM_STATUS + 12'($urandom_range(0, 63) * 4), $urandom);
      apb_write(A_HOT_USAGE, $urandom);
    end

    // interrupts: sources, enables and W1C
    irq_density = 2;
    for (int k = 0; k < 300; k++) begin
      case ($urandom_range(
          0, 5
      ))
        0: apb_write(A_IRQ_ENABLE, $urandom);
        1, 2: apb_write(A_IRQ_STATUS, $urandom);
        3: apb_write(A_FRAME_LIMIT, pick_value(A_FRAME_LIMIT));
        default: apb_read(A_IRQ_STATUS);
      endcase
      gap();
    end
    irq_density = 0;

    // counters under dense increments
    for (int k = 0; k < 600; k++) begin
      count_density = (k % 200 < 100) ? 50 : 95;
      apb_read(A_COUNTER + 12'($urandom_range(0, 15) * 4));
      if ($urandom_range(0, 3) == 0) gap();
    end

    // everything at once, with Q_STOPPED changing alongside
    fork
      begin
        for (int k = 0; k < 4000; k++) begin
          logic [11:0] addr;
          addr = pick_addr();
          count_density = (k / 500) % 2 == 0 ? 10 : 60;
          irq_density = (k / 700) % 2 == 0 ? 0 : 3;
          if ($urandom_range(0, 2) == 0) apb_write(addr, pick_value(addr));
          else apb_read(addr);
          gap();
        end
      end
      begin
        for (int k = 0; k < 60; k++) q_stop_period();
      end
    join
    count_density = 0;
    irq_density   = 0;
    wait_cycles(8);
    for (int i = 0; i < NUM_COUNTERS; i++) apb_read(A_COUNTER + 12'(i * 4));

    // commands written while stopped
    irq_density = 1;
    for (int k = 0; k < 120; k++) stopped_commands();
    for (int k = 0; k < 24; k++) exit_under_write();
    irq_density = 0;
    wait_cycles(12);
    apb_read(A_IRQ_STATUS);

    apb_read(A_IRQ_STATUS);

    // counters across the 32-bit wrap
    preload_counters();
    for (int k = 0; k < 300; k++) begin
      count_density = 40;
      apb_read(A_COUNTER + 12'($urandom_range(0, 15) * 4));
    end
    count_density = 0;
    wait_cycles(4);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (counter_total[i] > 32'h8000_0000)
        fail($sformatf("counter %0d did not wrap in the run", i));
      apb_read(A_COUNTER + 12'(i * 4));
    end

    // accesses that wait for init, one kind after each reset
    for (int kind = 0; kind < 8; kind++) early_access(kind);
    wait_cycles(10);

    // ========================================================================
    // SUMMARY
    // ========================================================================
    if (cmd_held_model.size() != 0 || cmd_written.size() != 0)
      fail("CMD writes without their pulse at the end");
    if (n_cmd_held < 20 || n_cmd_overflow == 0 || n_cmd_behind == 0 || n_held_stopped_high == 0)
      fail("held commands, their overflow or writes behind them were never reached");
    if (n_cmd_full_leaving == 0) fail("no CMD write met four held commands as the first one left");
    if (n_reads < 1000 || n_writes < 500) fail("too few accesses checked");
    if (n_slverr == 0 || n_cfg_error == 0 || n_cmd == 0 || n_dir == 0 || n_status == 0) begin
      fail("a register feature was never exercised");
    end
    if (n_counter_races == 0) fail("no counter read met an increment");
    if (n_irq_high == 0) fail("irq_o was never high");
    if (n_waits_before_init < 8) fail("too few accesses waited for init");
    if (n_stopped_reads == 0) fail("STATUS was never read with Q_STOPPED set");
    if (stop_rises != stop_periods) begin
      fail($sformatf("%0d stop periods driven, q_stopped rose %0d times", stop_periods, stop_rises));
    end
    $display(
        "tb: %0d reads, %0d writes, %0d PSLVERR, %0d CFG_ERROR, %0d commands, %0d DIR, %0d STREAM_STATUS",
        n_reads, n_writes, n_slverr, n_cfg_error, n_cmd, n_dir, n_status);
    $display(
        "tb: %0d counter reads met an increment, %0d W1C met a new event, %0d waited for init, %0d reads of Q_STOPPED set",
        n_counter_races, n_w1c_races, n_waits_before_init, n_stopped_reads);
    $display("tb: %0d commands held, %0d refused with four held, %0d queued behind held ones",
             n_cmd_held, n_cmd_overflow, n_cmd_behind);
    $display("tb: %0d taken with four held as one left", n_cmd_full_leaving);
    if (errors == 0) $display("PASS regs: %0d cycles", cycle);
    else $error("tb: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
