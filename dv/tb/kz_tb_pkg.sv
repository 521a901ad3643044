package kz_tb_pkg;

  timeunit 1ns; timeprecision 1ps;

  import kz_model_pkg::*;

  // CONSTANTS
  localparam int unsigned STREAMS = 64;
  localparam int unsigned SWEEP_CYCLES = 1024;
  localparam int unsigned SYNC_EDGES = 2;
  localparam int unsigned SLOTS = 16;
  localparam int unsigned BUFFER_CHUNKS = 64;
  localparam int unsigned CHUNK_BYTES = 32;
  localparam int unsigned HOT_PAGES = 256;
  localparam int unsigned CLOSE_SLACK = 300;  // cycles a close may take after its epoch end
  localparam int unsigned SETTLE_QUIET = 2500;  // idle cycles in which a full ingest buffer drains
  localparam int unsigned Q_ANSWER_EDGES = 4;  // three cycles after QREQn changes, sampled one later
  localparam real RATE_TARGET = 0.95;
  localparam real LZSS_RATE_TARGET = 1.9;  // 95% of two bytes a cycle

  localparam bit [31:0] ID_VALUE = 32'h4B5A_0100;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  localparam bit [1:0] BURST_FIXED = 2'b00;
  localparam bit [1:0] BURST_INCR = 2'b01;
  localparam bit [1:0] BURST_WRAP = 2'b10;

  // register offsets
  localparam bit [11:0] ADDR_ID = 12'h000;
  localparam bit [11:0] ADDR_CTRL = 12'h004;
  localparam bit [11:0] ADDR_STATUS = 12'h008;
  localparam bit [11:0] ADDR_FRAME_LIMIT = 12'h00C;
  localparam bit [11:0] ADDR_TIMEOUT = 12'h010;
  localparam bit [11:0] ADDR_HOT_WM = 12'h014;
  localparam bit [11:0] ADDR_COLD_BASE = 12'h018;
  localparam bit [11:0] ADDR_COLD_BLOCKS = 12'h01C;
  localparam bit [11:0] ADDR_RETRY_LIMIT = 12'h020;
  localparam bit [11:0] ADDR_Q_TIMEOUT = 12'h024;
  localparam bit [11:0] ADDR_CMD = 12'h028;
  localparam bit [11:0] ADDR_IRQ_STATUS = 12'h030;
  localparam bit [11:0] ADDR_IRQ_ENABLE = 12'h034;
  localparam bit [11:0] ADDR_HOT_USAGE = 12'h03C;
  localparam bit [11:0] ADDR_DIR_INDEX = 12'h040;
  localparam bit [11:0] ADDR_DIR_LO = 12'h044;
  localparam bit [11:0] ADDR_DIR_HI = 12'h048;
  localparam bit [11:0] ADDR_COUNTER = 12'h080;
  localparam bit [11:0] ADDR_MODE = 12'h100;
  localparam bit [11:0] ADDR_STREAM_STATUS = 12'h200;

  localparam bit [2:0] CMD_FLUSH = 3'd1;
  localparam bit [2:0] CMD_FLUSH_ALL = 3'd2;

  typedef enum int unsigned {
    CNT_REC_ACCEPTED     = 0,
    CNT_DROP_FORMAT      = 1,
    CNT_DROP_TID         = 2,
    CNT_DROP_MODE        = 3,
    CNT_DROP_DISABLED    = 4,
    CNT_DROP_OVERFLOW    = 5,
    CNT_DROP_BLOCKED     = 6,
    CNT_FRAMES_COMMITTED = 7,
    CNT_FRAMES_MIGRATED  = 8,
    CNT_MIG_RETRIES      = 9,
    CNT_MIG_FAULTS       = 10,
    CNT_EVICTIONS        = 11,
    CNT_READ_ERRORS      = 12,
    CNT_CRC_ERRORS       = 13,
    CNT_Q_ACCEPTS        = 14,
    CNT_Q_DENIES         = 15
  } kz_counter_e;

  localparam int unsigned COUNTERS = 16;

  typedef enum int unsigned {
    IRQ_DROP           = 0,
    IRQ_STREAM_BLOCKED = 1,
    IRQ_MIG_FAULT      = 2,
    IRQ_EVICTION       = 3,
    IRQ_READ_ERROR     = 4,
    IRQ_CRC_ERROR      = 5,
    IRQ_CFG_ERROR      = 6,
    IRQ_HOT_HIGH       = 7,
    IRQ_Q_DENY         = 8
  } kz_irq_e;

  localparam bit [31:0] IRQ_ALL = 32'h1FF;

  // Fate of a record at the port, as the test predicts it
  typedef enum int unsigned {
    EXPECT_PASS,
    EXPECT_DROP_FORMAT,
    EXPECT_DROP_TID,
    EXPECT_DROP_MODE,
    EXPECT_DROP_DISABLED,
    EXPECT_MAY_DROP
  } kz_expect_e;

  // Read patterns
  typedef enum int unsigned {
    READ_SEQUENTIAL,
    READ_RANDOM
  } kz_read_pattern_e;

  // GLOBAL STATE
  int unsigned tb_errors = 0;
  longint unsigned tb_cycle = 0;
  longint unsigned watchdog_cycles = 3_000_000;
  string tb_test_name = "";
  int unsigned record_tag = 0;

  // filled by the port monitor in the top module: edge count of the first transfer after a release
  int unsigned first_accept_edge[5] = '{default: 0};
  bit first_accept_seen[5] = '{default: 0};
  localparam int unsigned PORT_AXIS = 0;
  localparam int unsigned PORT_AR = 1;
  localparam int unsigned PORT_AW = 2;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned PORT_APB = 4;

  // filled by the CAM probe while cam_counting is set: comparator banks enabled per cycle
  bit cam_counting = 0;
  longint unsigned cam_cycles = 0;
  longint unsigned cam_bank_cycles = 0;  // sum over cycles of the banks enabled
  int unsigned cam_banks = 0;
  int unsigned cam_most = 0;  // most banks enabled in one cycle
  int unsigned cam_unknown = 0;

  // filled in the top module while link_counting is set: per link of the encode path (ingest to
  // time-series encoder, to CAM, to frame builder), cycles with a beat taken and with a beat waiting
  bit link_counting = 0;
  longint unsigned link_cycles = 0;
  longint unsigned link_moves[3] = '{default: 0};
  longint unsigned link_waits[3] = '{default: 0};

  // functional coverage, made by the environment
  typedef class kz_coverage;
  kz_coverage tb_cov;

  function automatic void link_clear();
    link_cycles = 0;
    foreach (link_moves[i]) begin
      link_moves[i] = 0;
      link_waits[i] = 0;
    end
  endfunction

  function automatic void link_count(bit [2:0] valid, bit [2:0] ready);
    if (!link_counting) return;
    link_cycles++;
    for (int i = 0; i < 3; i++) begin
      if (valid[i] && ready[i]) link_moves[i]++;
      if (valid[i] && !ready[i]) link_waits[i]++;
    end
  endfunction

  function automatic void cam_count(int unsigned banks, int unsigned enabled, bit unknown);
    cam_banks = banks;
    if (!cam_counting) return;
    cam_cycles++;
    cam_bank_cycles += enabled;
    if (enabled > cam_most) cam_most = enabled;
    if (unknown) cam_unknown++;
  endfunction

  // REPORTING
  function automatic void tb_fail(string message);
    tb_errors++;
    if (tb_errors <= 50) $error("[cycle %0d] %s", tb_cycle, message);
    else if (tb_errors == 51) $error("further errors are counted but not printed");
  endfunction

  function automatic void tb_note(string message);
    $display("[cycle %0d] %s", tb_cycle, message);
  endfunction

  function automatic void tb_check(bit condition, string message);
    if (!condition) tb_fail(message);
  endfunction

  function automatic void tb_check_equal(longint unsigned seen, longint unsigned expected,
                                         string what);
    if (seen != expected) tb_fail($sformatf("%s: seen %0d, expected %0d", what, seen, expected));
  endfunction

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

  // RECORD CONTENT
  // Every record starts with a unique tag in its timestamp bytes, so a frame can be parsed back into
  // records even when some records were dropped without their identity being known.
  function automatic kz_record make_record(int unsigned stream, int unsigned length);
    kz_bytes_t data;
    bit [31:0] tag = {stream[5:0], record_tag[25:0]};
    record_tag++;
    for (int i = 0; i < length; i++) data.push_back(8'($urandom()));
    for (int i = 0; i < 4 && i < length; i++) data[i] = tag[8*i+:8];
    return kz_record::make(stream, data);
  endfunction

  function automatic kz_record tag_record(kz_record source);
    kz_record record = kz_record::make(source.stream, source.data);
    bit [31:0] tag = {source.stream[5:0], record_tag[25:0]};
    record_tag++;
    for (int i = 0; i < 4 && i < record.data.size(); i++) record.data[i] = tag[8*i+:8];
    return record;
  endfunction

  function automatic int unsigned ceil_div(int unsigned value, int unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // AXI4 BEAT GEOMETRY
  // Lanes of beat `beat` of an INCR burst on the 32-bit slave, from the AXI4 address rules.
  function automatic void beat_lanes(input bit [31:0] start, input bit [2:0] size,
                                     input int unsigned beat, output bit [31:0] word_address,
                                     output int unsigned low, output int unsigned high);
    int unsigned bytes = 1 << size;
    bit [31:0] aligned = (start / bytes) * bytes;
    bit [31:0] address = (beat == 0) ? start : aligned + beat * bytes;
    word_address = {address[31:2], 2'b00};
    low = address[1:0];
    high = (beat == 0) ? aligned[1:0] + bytes - 1 : low + bytes - 1;
  endfunction

  function automatic bit [31:0] read_address(int unsigned stream, bit [13:0] seq,
                                             int unsigned offset);
    return {stream[5:0], seq, offset[11:0]};
  endfunction

  // TRANSACTIONS
  class kz_axis_item;
    int unsigned stream;
    byte unsigned data[$];
    bit [31:0] words[$];
    bit [3:0] keep[$];
    bit partial;  // no TLAST: ended by the next item's TID
    kz_expect_e expect_kind;
    kz_record record;
    int unsigned gap;  // idle cycles before the first beat
    int unsigned frame_limit;  // FRAME_LIMIT in force when it was sent
    bit [31:0] mode_cfg;  // MODE of its stream when it was sent
    bit [31:0] mode_allowed;  // one bit per MODE value [4:0] that its frame may take
    bit done;
    bit aborted;
    longint unsigned first_cycle;
    longint unsigned last_cycle;

    function new(int unsigned stream, kz_bytes_t data, kz_expect_e expect_kind = EXPECT_PASS);
      int unsigned beats = ceil_div(data.size(), 4);
      int unsigned tail = data.size() % 4;
      this.stream = stream;
      this.data = data;
      this.expect_kind = expect_kind;
      for (int beat = 0; beat < beats; beat++) begin
        bit [31:0] word = $urandom();
        for (int lane = 0; lane < 4; lane++)
        if (4 * beat + lane < data.size()) word[8*lane+:8] = data[4*beat+lane];
        words.push_back(word);
        keep.push_back(4'b1111);
      end
      if (tail != 0) keep[beats-1] = 4'((1 << tail) - 1);
    endfunction

    static function kz_axis_item from_record(kz_record record,
                                             kz_expect_e expect_kind = EXPECT_PASS);
      kz_axis_item item = new(record.stream, record.data, expect_kind);
      item.record = record;
      return item;
    endfunction

    function int unsigned beats();
      return words.size();
    endfunction
  endclass

  class kz_read_burst;
    bit [3:0] id;
    bit [31:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit [31:0] data[$];
    bit [1:0] resp[$];
    bit done;
    bit aborted;
    longint unsigned issue_cycle;
    longint unsigned accept_cycle;
    longint unsigned first_data_cycle;
    longint unsigned done_cycle;

    function new(bit [31:0] addr, bit [7:0] len, bit [2:0] size = 2, bit [1:0] burst = BURST_INCR);
      this.addr = addr;
      this.len = len;
      this.size = size;
      this.burst = burst;
      this.id = 4'($urandom());
    endfunction

    static function kz_read_burst make(bit [31:0] addr, bit [7:0] len, bit [2:0] size = 2,
                                       bit [1:0] burst = BURST_INCR);
      kz_read_burst result = new(addr, len, size, burst);
      return result;
    endfunction

    function int unsigned beats();
      return int'(len) + 1;
    endfunction

    function bit any_error();
      foreach (resp[i]) if (resp[i] != RESP_OKAY) return 1;
      return 0;
    endfunction

    function bit any_okay();
      foreach (resp[i]) if (resp[i] == RESP_OKAY) return 1;
      return 0;
    endfunction

    function string to_string();
      return $sformatf(
          "AR id %0d addr 0x%08h (stream %0d seq %0d offset %0d) len %0d size %0d burst %0d",
          id,
          addr,
          addr[31:26],
          addr[25:12],
          addr[11:0],
          len,
          size,
          burst
      );
    endfunction
  endclass

  class kz_write_burst;
    bit [3:0] id;
    bit [31:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    int unsigned w_sent;
    bit aw_done;
    bit w_done;
    bit done;
    bit [1:0] bresp;
    longint unsigned w_last_cycle;
    longint unsigned b_cycle;

    function new(bit [31:0] addr, bit [7:0] len);
      this.addr = addr;
      this.len = len;
      this.id = 4'($urandom());
      this.size = 2;
      this.burst = BURST_INCR;
    endfunction
  endclass

  class kz_apb_item;
    bit write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit [31:0] rdata;
    bit slverr;
    bit done;
    bit aborted;
    int unsigned access_edges;  // edges of the access phase up to and with the transfer
    longint unsigned start_cycle;
    longint unsigned end_cycle;
  endclass

  // AXIS RECORD SOURCE
  class kz_axis_source;
    virtual kz_axis_if vif;
    bit active;
    int unsigned idle_percent;  // chance of an idle cycle between beats
    int unsigned frame_limit = 4096;
    bit [31:0] mode_cfg[STREAMS];
    kz_axis_item queue[$];
    kz_axis_item current;
    int unsigned beat;
    bit valid_q;
    int unsigned gap_left;

    // results
    kz_axis_item completed[$];
    longint unsigned bytes_accepted;
    longint unsigned beats_accepted;
    longint unsigned first_accept_cycle;
    longint unsigned last_accept_cycle;
    int unsigned stall_run;
    int unsigned max_stall_run;
    int unsigned aborted_items;

    function new(virtual kz_axis_if vif);
      this.vif = vif;
      foreach (mode_cfg[s]) mode_cfg[s] = 32'h10;
    endfunction

    function void send(kz_axis_item item);
      item.frame_limit = frame_limit;
      item.mode_cfg = mode_cfg[item.stream];
      item.mode_allowed = 32'h1 << item.mode_cfg[4:0];
      queue.push_back(item);
    endfunction

    function bit idle();
      return queue.size() == 0 && current == null;
    endfunction

    function void clear_stats();
      bytes_accepted = 0;
      beats_accepted = 0;
      first_accept_cycle = 0;
      last_accept_cycle = 0;
      max_stall_run = 0;
      stall_run = 0;
    endfunction

    function void drive_idle();
      vif.cb.tvalid <= 1'b0;
      vif.cb.tlast  <= 1'b0;
      vif.cb.tkeep  <= 4'h0;
    endfunction

    function void abort_all();
      if (current != null) begin
        current.aborted = 1;
        aborted_items++;
      end
      foreach (queue[i]) begin
        queue[i].aborted = 1;
        aborted_items++;
      end
      queue.delete();
      current  = null;
      valid_q  = 0;
      gap_left = 0;
    endfunction

    task run();
      forever begin
        @(vif.cb);
        if (!active) begin
          abort_all();
          drive_idle();
          continue;
        end

        // handshake at this edge
        if (valid_q) begin
          if (vif.cb.tready === 1'b1) begin
            int unsigned taken = 0;
            bit [3:0] keep = current.keep[beat];
            for (int lane = 0; lane < 4; lane++) taken += keep[lane];
            if (beats_accepted == 0) first_accept_cycle = tb_cycle;
            last_accept_cycle = tb_cycle;
            beats_accepted++;
            bytes_accepted += taken;
            if (beat == 0) current.first_cycle = tb_cycle;
            tb_cov.beat_taken(keep, !current.partial && beat == current.beats() - 1, beat == 0,
                              current.stream, current.beats(),
                              current.partial && beat == current.beats() - 1);
            if (stall_run != 0) tb_cov.stalled(stall_run);
            stall_run = 0;
            beat++;
            valid_q = 0;
            if (beat == current.beats()) begin
              current.last_cycle = tb_cycle;
              current.done = 1;
              completed.push_back(current);
              current = null;
            end
          end else begin
            stall_run++;
            if (stall_run > max_stall_run) max_stall_run = stall_run;
            if (vif.cb.tready !== 1'b0) tb_fail("s_axis_tready_o is unknown");
            continue;
          end
        end

        // next beat
        if (current == null && queue.size() != 0) begin
          current  = queue.pop_front();
          beat     = 0;
          gap_left = current.gap;
        end
        if (current == null) begin
          drive_idle();
        end else if (gap_left != 0) begin
          gap_left--;
          drive_idle();
        end else if (beat != 0 && idle_percent != 0 && $urandom_range(99) < idle_percent) begin
          drive_idle();
        end else begin
          vif.cb.tvalid <= 1'b1;
          vif.cb.tdata <= current.words[beat];
          vif.cb.tkeep <= current.keep[beat];
          vif.cb.tid <= 6'(current.stream);
          vif.cb.tlast <= !current.partial && beat == current.beats() - 1;
          valid_q = 1;
        end
      end
    endtask
  endclass

  // APB DRIVER
  class kz_apb_driver;
    virtual kz_apb_if vif;
    bit active;
    kz_apb_item queue[$];
    kz_apb_item current;
    int unsigned phase;  // 0 idle, 1 setup, 2 access

    function new(virtual kz_apb_if vif);
      this.vif = vif;
    endfunction

    function void abort_all();
      if (current != null) begin
        current.aborted = 1;
        current.done = 1;
      end
      foreach (queue[i]) begin
        queue[i].aborted = 1;
        queue[i].done = 1;
      end
      queue.delete();
      current = null;
      phase   = 0;
    endfunction

    task run();
      forever begin
        @(vif.cb);
        if (!active) begin
          abort_all();
          vif.cb.psel <= 1'b0;
          vif.cb.penable <= 1'b0;
          continue;
        end

        if (phase == 2) begin
          current.access_edges++;
          if (vif.cb.pready === 1'b1) begin
            current.rdata = vif.cb.prdata;
            current.slverr = vif.cb.pslverr;
            current.end_cycle = tb_cycle;
            current.done = 1;
            tb_cov.apb_done(current.write, current.addr,
                            current.write ? current.wdata : current.rdata, current.slverr);
            if ($isunknown(vif.cb.pslverr) || (!current.write && $isunknown(vif.cb.prdata)))
              tb_fail($sformatf("APB read of 0x%03h returned unknown bits", current.addr));
            current = null;
            phase   = 0;
          end else if (vif.cb.pready !== 1'b0) begin
            tb_fail("pready_o is unknown");
          end
        end else if (phase == 1) begin
          vif.cb.penable <= 1'b1;
          phase = 2;
        end

        if (phase == 0) begin
          if (queue.size() != 0) begin
            current = queue.pop_front();
            current.start_cycle = tb_cycle;
            vif.cb.psel <= 1'b1;
            vif.cb.penable <= 1'b0;
            vif.cb.pwrite <= current.write;
            vif.cb.paddr <= current.addr;
            vif.cb.pwdata <= current.write ? current.wdata : 32'($urandom());
            vif.cb.pstrb <= current.write ? 4'($urandom()) : 4'h0;
            vif.cb.pprot <= 3'($urandom());
            phase = 1;
          end else begin
            vif.cb.psel <= 1'b0;
            vif.cb.penable <= 1'b0;
          end
        end
      end
    endtask

    task access (kz_apb_item item);
      queue.push_back(item);
      while (!item.done) @(vif.cb);
    endtask
  endclass

  // HOST READER ON THE READ SLAVE
  class kz_axi_host;
    virtual kz_host_axi_if vif;
    bit active;
    int unsigned max_outstanding = 4;
    int unsigned rready_percent = 100;
    int unsigned bready_percent = 100;
    int unsigned ar_gap_max;
    int unsigned w_idle_percent;
    bit rready_hold;

    kz_read_burst ar_queue[$];
    kz_read_burst r_queue[$];
    kz_write_burst aw_queue[$];
    kz_write_burst w_queue[$];
    kz_write_burst b_queue[$];
    bit arvalid_q;
    bit rready_q;
    bit awvalid_q;
    bit wvalid_q;
    bit bready_q;
    int unsigned ar_gap_left;
    bit rvalid_seen;  // RVALID seen while RREADY was held

    int unsigned bursts_done;
    int unsigned error_bursts;
    int unsigned writes_done;

    function new(virtual kz_host_axi_if vif);
      this.vif = vif;
    endfunction

    function void abort_all();
      foreach (ar_queue[i]) ar_queue[i].aborted = 1;
      foreach (r_queue[i]) r_queue[i].aborted = 1;
      foreach (aw_queue[i]) aw_queue[i].done = 1;
      foreach (w_queue[i]) w_queue[i].done = 1;
      foreach (b_queue[i]) b_queue[i].done = 1;
      ar_queue.delete();
      r_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      arvalid_q = 0;
      rready_q = 0;
      awvalid_q = 0;
      wvalid_q = 0;
      bready_q = 0;
      rvalid_seen = 0;
    endfunction

    function bit idle();
      return ar_queue.size() == 0 && r_queue.size() == 0 && aw_queue.size() == 0 &&
          w_queue.size() == 0 && b_queue.size() == 0;
    endfunction

    function void read(kz_read_burst burst);
      burst.issue_cycle = tb_cycle;
      ar_queue.push_back(burst);
    endfunction

    function void write(kz_write_burst burst);
      aw_queue.push_back(burst);
      w_queue.push_back(burst);
    endfunction

    task wait_burst(kz_read_burst burst);
      while (!burst.done && !burst.aborted) @(vif.cb);
    endtask

    task run();
      forever begin
        @(vif.cb);
        if (!active) begin
          abort_all();
          vif.cb.arvalid <= 1'b0;
          vif.cb.awvalid <= 1'b0;
          vif.cb.wvalid  <= 1'b0;
          vif.cb.rready  <= 1'b0;
          vif.cb.bready  <= 1'b0;
          continue;
        end
        step_ar();
        step_r();
        step_aw();
        step_w();
        step_b();
      end
    endtask

    function void step_ar();
      if (arvalid_q) begin
        if (vif.cb.arready === 1'b1) begin
          kz_read_burst burst = ar_queue.pop_front();
          burst.accept_cycle = tb_cycle;
          r_queue.push_back(burst);
          arvalid_q   = 0;
          ar_gap_left = ar_gap_max == 0 ? 0 : $urandom_range(ar_gap_max);
        end else begin
          if (vif.cb.arready !== 1'b0) tb_fail("s_axi_arready_o is unknown");
          return;
        end
      end
      if (ar_gap_left != 0) begin
        ar_gap_left--;
        vif.cb.arvalid <= 1'b0;
        return;
      end
      if (ar_queue.size() != 0 && r_queue.size() < max_outstanding) begin
        kz_read_burst burst = ar_queue[0];
        tb_cov.ar_presented(r_queue.size());
        vif.cb.arvalid <= 1'b1;
        vif.cb.arid <= burst.id;
        vif.cb.araddr <= burst.addr;
        vif.cb.arlen <= burst.len;
        vif.cb.arsize <= burst.size;
        vif.cb.arburst <= burst.burst;
        arvalid_q = 1;
      end else begin
        vif.cb.arvalid <= 1'b0;
      end
    endfunction

    function void step_r();
      if (vif.cb.rvalid === 1'b1 && !rready_q) rvalid_seen = 1;
      if (rready_q && vif.cb.rvalid === 1'b1) begin
        if (r_queue.size() == 0) begin
          tb_fail("R beat with no read burst outstanding");
        end else begin
          kz_read_burst burst = r_queue[0];
          bit last_expected;
          if ($isunknown({vif.cb.rid, vif.cb.rdata, vif.cb.rresp, vif.cb.rlast}))
            tb_fail($sformatf(
                    "R beat with unknown bits (data %h) for %s", vif.cb.rdata, burst.to_string()));
          if (burst.data.size() == 0) burst.first_data_cycle = tb_cycle;
          burst.data.push_back(vif.cb.rdata);
          burst.resp.push_back(vif.cb.rresp);
          last_expected = burst.data.size() == burst.beats();
          if (vif.cb.rid !== burst.id)
            tb_fail($sformatf(
                    "RID %0d, expected %0d for %s", vif.cb.rid, burst.id, burst.to_string()));
          if (vif.cb.rlast !== last_expected)
            tb_fail($sformatf(
                    "RLAST %0b on beat %0d of %0d for %s",
                    vif.cb.rlast,
                    burst.data.size() - 1,
                    burst.beats(),
                    burst.to_string()
                    ));
          if (vif.cb.rlast === 1'b1 || last_expected) begin
            burst.done = 1;
            burst.done_cycle = tb_cycle;
            bursts_done++;
            tb_cov.read_done(burst);
            if (burst.any_error()) error_bursts++;
            void'(r_queue.pop_front());
            rvalid_seen = 0;
          end
        end
      end else if (vif.cb.rvalid !== 1'b0 && vif.cb.rvalid !== 1'b1) begin
        tb_fail("s_axi_rvalid_o is unknown");
      end
      rready_q = !rready_hold && (rready_percent >= 100 || $urandom_range(99) < rready_percent);
      vif.cb.rready <= rready_q;
    endfunction

    function void step_aw();
      if (awvalid_q) begin
        if (vif.cb.awready === 1'b1) begin
          kz_write_burst burst = aw_queue.pop_front();
          burst.aw_done = 1;
          b_queue.push_back(burst);
          awvalid_q = 0;
        end else return;
      end
      if (aw_queue.size() != 0) begin
        kz_write_burst burst = aw_queue[0];
        vif.cb.awvalid <= 1'b1;
        vif.cb.awid <= burst.id;
        vif.cb.awaddr <= burst.addr;
        vif.cb.awlen <= burst.len;
        vif.cb.awsize <= burst.size;
        vif.cb.awburst <= burst.burst;
        awvalid_q = 1;
      end else begin
        vif.cb.awvalid <= 1'b0;
      end
    endfunction

    function void step_w();
      if (wvalid_q) begin
        if (vif.cb.wready === 1'b1) begin
          kz_write_burst burst = w_queue[0];
          burst.w_sent++;
          wvalid_q = 0;
          if (burst.w_sent == int'(burst.len) + 1) begin
            burst.w_done = 1;
            burst.w_last_cycle = tb_cycle;
            void'(w_queue.pop_front());
          end
        end else return;
      end
      if (w_queue.size() != 0 && !(w_idle_percent != 0 && $urandom_range(
              99
          ) < w_idle_percent)) begin
        kz_write_burst burst = w_queue[0];
        vif.cb.wvalid <= 1'b1;
        vif.cb.wdata  <= $urandom();
        vif.cb.wstrb  <= 4'hF;
        vif.cb.wlast  <= burst.w_sent == int'(burst.len);
        wvalid_q = 1;
      end else begin
        vif.cb.wvalid <= 1'b0;
      end
    endfunction

    function void step_b();
      if (bready_q && vif.cb.bvalid === 1'b1) begin
        if (b_queue.size() == 0) begin
          tb_fail("B response with no write outstanding");
        end else begin
          kz_write_burst burst = b_queue.pop_front();
          if ($isunknown({vif.cb.bid, vif.cb.bresp})) tb_fail("B response with unknown bits");
          burst.bresp = vif.cb.bresp;
          burst.b_cycle = tb_cycle;
          burst.done = 1;
          writes_done++;
          if (!burst.w_done) tb_fail("B response before the last W beat of its write");
          if (vif.cb.bid !== burst.id)
            tb_fail($sformatf("BID %0d, expected %0d", vif.cb.bid, burst.id));
          if (vif.cb.bresp !== RESP_SLVERR)
            tb_fail($sformatf("BRESP %0d for a write, expected SLVERR", vif.cb.bresp));
        end
      end
      bready_q = bready_percent >= 100 || $urandom_range(99) < bready_percent;
      vif.cb.bready <= bready_q;
    endfunction
  endclass

`include "dv/tb/kz_tb_cold.svh"

  // Q-CHANNEL DRIVER
  class kz_q_driver;
    virtual kz_q_if vif;
    bit active;
    bit qreqn_q = 1;
    logic qacceptn_last;
    logic qdeny_last;
    int unsigned requests;
    int unsigned accepts;
    int unsigned denies;
    int unsigned last_response_cycles;
    int unsigned last_release_cycles;

    function new(virtual kz_q_if vif);
      this.vif = vif;
    endfunction

    task run();
      forever begin
        @(vif.cb);
        if (!active) begin
          vif.cb.qreqn <= 1'b1;
          qreqn_q = 1;
          qacceptn_last = 1'bx;
          qdeny_last = 1'bx;
          continue;
        end
        monitor();
      end
    endtask

    // Handshake rules of the Q-Channel, checked at every edge on sampled values
    function void monitor();
      logic qreqn = vif.mon.qreqn;
      logic qacceptn = vif.mon.qacceptn;
      logic qdeny = vif.mon.qdeny;
      if ($isunknown({qacceptn, qdeny, vif.mon.qactive})) begin
        tb_fail("Q-Channel output is unknown");
        return;
      end
      if (!qacceptn && qdeny) tb_fail("QACCEPTn and QDENY asserted together");
      tb_cov.q_edge(qreqn, qacceptn, qdeny);
      if (qdeny_last === 1'b0 && qdeny && qreqn) tb_fail("QDENY rose while QREQn was high");
      if (qdeny_last === 1'b1 && !qdeny && !qreqn) tb_fail("QDENY fell while QREQn was low");
      if (qacceptn_last === 1'b1 && !qacceptn && qreqn)
        tb_fail("QACCEPTn fell while QREQn was high");
      if (qacceptn_last === 1'b0 && qacceptn && !qreqn)
        tb_fail("QACCEPTn rose while QREQn was low");
      qacceptn_last = qacceptn;
      qdeny_last = qdeny;
    endfunction

    // One request. The answer and the return to the run state must come within `limit` cycles.
    task request(input int unsigned limit, output bit accepted, output bit denied);
      int unsigned waited = 0;
      accepted = 0;
      denied   = 0;
      requests++;
      @(vif.cb);
      vif.cb.qreqn <= 1'b0;
      qreqn_q = 0;
      do begin
        @(vif.cb);
        waited++;
      end while (vif.cb.qdeny !== 1'b1 && vif.cb.qacceptn !== 1'b0 && waited < limit);
      last_response_cycles = waited;
      if (vif.cb.qdeny === 1'b1) begin
        denied = 1;
        denies++;
      end else if (vif.cb.qacceptn === 1'b0) begin
        accepted = 1;
        accepts++;
      end else begin
        tb_fail($sformatf("no Q-Channel answer within %0d cycles", limit));
      end

      vif.cb.qreqn <= 1'b1;
      qreqn_q = 1;
      waited  = 0;
      do begin
        @(vif.cb);
        waited++;
      end while ((vif.cb.qdeny !== 1'b0 || vif.cb.qacceptn !== 1'b1) && waited < limit);
      last_release_cycles = waited;
      if (vif.cb.qdeny !== 1'b0 || vif.cb.qacceptn !== 1'b1)
        tb_fail($sformatf("Q-Channel did not return to run within %0d cycles", limit));
    endtask
  endclass

  // SCOREBOARD
  typedef class kz_frame_monitor;
  typedef class kz_frame_seen;

  class kz_scoreboard;
    kz_frame_monitor frames;
    kz_record expected[STREAMS][$];  // records that must reach frames, in arrival order
    int unsigned expected_limit[STREAMS][$];  // FRAME_LIMIT when each record was sent
    bit [31:0] expected_mode[STREAMS][$];  // MODE when each record was sent
    bit [31:0] expected_allowed[STREAMS][$];  // every MODE its frame may take, one bit per value
    int unsigned next_record[STREAMS];  // first record not yet found in a frame
    bit [13:0] next_seq[STREAMS];  // next frame to check
    bit lenient[STREAMS];  // records may vanish (drop oldest); counted instead
    int unsigned skipped[STREAMS];
    bit used[STREAMS];
    int unsigned frame_limit = 4096;
    int unsigned frame_lengths[STREAMS][$];
    int unsigned committed_pages;

    int unsigned expected_count[COUNTERS];
    int unsigned frames_checked;

    // frame count model: every whole record in port order with the limit it was sent under, and
    // the flushes whose place among the records is known (a length of 0)
    int unsigned plan_length[STREAMS][$];
    int unsigned plan_limit[STREAMS][$];
    bit plan_dropped[STREAMS][$];
    int unsigned loose_flushes[STREAMS];  // flushes that records in the buffer may straddle
    int unsigned records_since_flush[STREAMS];  // records logged after the last placed flush
    string free_closes;  // why closes are not bounded, empty while they are
    longint unsigned last_record_cycle;
    int unsigned run_bytes;  // bytes of the records since the port was last idle for long
    int unsigned records_in_frames;
    int unsigned read_error_bursts;
    int unsigned crc_error_bursts;  // read bursts answered by a failed cold fetch
    bit cfg_error_seen;
    int unsigned cold_frames;  // found COLD at read-back
    int unsigned gone_frames;  // found neither in its entry nor readable

    // where the committed frames are at the end of a test, from the tier entries
    int unsigned census_hot_pages;  // pages of the entries that hold hot pages
    int unsigned census_migrated;  // frames that went COLD since
    int unsigned census_evicted;  // frames whose entry is EMPTY
    int unsigned census_retired;  // frames whose entry holds a later frame
    int unsigned census_moving;  // entries MIGRATING or FAULTED
    int unsigned census_freed_pages;  // pages of the frames that went COLD

    function void clear();
      foreach (expected[s]) begin
        expected[s].delete();
        expected_limit[s].delete();
        expected_mode[s].delete();
        expected_allowed[s].delete();
        next_record[s] = 0;
        next_seq[s] = 0;
        lenient[s] = 0;
        skipped[s] = 0;
        used[s] = 0;
        frame_lengths[s].delete();
      end
      committed_pages = 0;
      foreach (plan_length[s]) begin
        plan_length[s].delete();
        plan_limit[s].delete();
        plan_dropped[s].delete();
        loose_flushes[s] = 0;
        records_since_flush[s] = 0;
      end
      free_closes = "";
      last_record_cycle = 0;
      run_bytes = 0;
      foreach (expected_count[i]) expected_count[i] = 0;
      frames_checked = 0;
      records_in_frames = 0;
      read_error_bursts = 0;
      crc_error_bursts = 0;
      cfg_error_seen = 0;
      cold_frames = 0;
      gone_frames = 0;
      frame_limit = 4096;
    endfunction

    function new();
      clear();
    endfunction

    // A record whose last beat was taken by the port
    function void port_record(kz_axis_item item);
      used[item.stream] = 1;
      if (item.partial) begin
        expected_count[CNT_DROP_TID]++;
        return;
      end
      if (item.expect_kind == EXPECT_DROP_FORMAT) begin
        expected_count[CNT_DROP_FORMAT]++;
        return;
      end
      expected_count[CNT_REC_ACCEPTED]++;
      if (tb_cycle - last_record_cycle >= SETTLE_QUIET) run_bytes = 0;
      run_bytes += item.data.size();
      last_record_cycle = tb_cycle;
      plan_length[item.stream].push_back(item.data.size());
      records_since_flush[item.stream]++;
      plan_limit[item.stream].push_back(item.frame_limit);
      plan_dropped[item.stream].push_back(item.expect_kind == EXPECT_DROP_MODE ||
                                          item.expect_kind == EXPECT_DROP_DISABLED);
      case (item.expect_kind)
        EXPECT_DROP_MODE: expected_count[CNT_DROP_MODE]++;
        EXPECT_DROP_DISABLED: expected_count[CNT_DROP_DISABLED]++;
        EXPECT_DROP_TID: tb_fail("a whole record cannot be a TID drop");
        default: begin
          expected[item.stream].push_back(item.record);
          expected_limit[item.stream].push_back(item.frame_limit);
          expected_mode[item.stream].push_back(item.mode_cfg);
          expected_allowed[item.stream].push_back(item.mode_allowed);
        end
      endcase
    endfunction

    function bit record_at(const ref byte unsigned bytes[$], input int unsigned position,
                           input kz_record record);
      if (position + record.length() > bytes.size()) return 0;
      foreach (record.data[i]) if (bytes[position+i] != record.data[i]) return 0;
      return 1;
    endfunction

    // States in which a frame holds its hot pages and is read from them
    static function bit hot_pages(bit [2:0] state);
      return state == MODEL_HOT || state == MODEL_MIGRATING || state == MODEL_FAULTED;
    endfunction

    // States in which a read of the entry's sequence is served
    static function bit readable(bit [2:0] state);
      return hot_pages(state) || state == MODEL_COLD;
    endfunction

    // A frame that migration took before it was read: its bytes were checked at its commit, so its
    // records are taken from the monitor's frame
    function void check_unread(int unsigned stream, bit [13:0] seq, kz_frame_seen written,
                               bit cold);
      int unsigned index = next_record[stream];
      string where = $sformatf("stream %0d frame %0d, not read back", stream, seq);
      foreach (written.records[i]) begin
        while (index < expected[stream].size() && expected[stream][index] != written.records[i] &&
               lenient[stream]) begin
          skipped[stream]++;
          index++;
        end
        if (index >= expected[stream].size() || expected[stream][index] != written.records[i]) begin
          tb_fail($sformatf("%s: its record %0d is not the next of the stream's log", where, i));
          break;
        end
        index++;
      end
      if (cold) cold_frames++;
      else gone_frames++;
      records_in_frames += written.records.size();
      frame_lengths[stream].push_back(written.model.data.size());
      frames_checked++;
      next_record[stream] = index;
      next_seq[stream]++;
    endfunction

    // A committed frame read back: whole records of the log, in order, and an entry that matches the model
    function void check_frame(int unsigned stream, bit [13:0] seq, bit [63:0] entry,
                              byte unsigned bytes[$]);
      kz_tier_entry_model seen = new();
      kz_tier_entry_model model_entry;
      kz_frame frame = new(stream, MODEL_RAW, 2, seq);
      int unsigned position = 0;
      int unsigned index = next_record[stream];
      int unsigned limit = frame_limit;
      string where = $sformatf("stream %0d frame %0d", stream, seq);

      if (!seen.unpack(entry))
        tb_fail($sformatf("%s: entry 0x%016h has reserved bits set", where, entry));
      tb_check(readable(seen.state), $sformatf(
               "%s: entry state %0d, expected HOT, MIGRATING, FAULTED or COLD", where, seen.state));
      tb_check(seen.seq == seq, $sformatf("%s: entry holds sequence %0d", where, seen.seq));
      tb_check(bytes.size() == seen.raw_len, $sformatf(
               "%s: %0d bytes read for a raw length of %0d", where, bytes.size(), seen.raw_len));
      if (index < expected_limit[stream].size()) limit = expected_limit[stream][index];
      tb_check(seen.raw_len >= 4 && seen.raw_len <= limit, $sformatf(
               "%s: raw length %0d outside 4 to FRAME_LIMIT %0d", where, seen.raw_len, limit));

      while (position < bytes.size()) begin
        kz_record record;
        if (index >= expected[stream].size()) begin
          tb_fail($sformatf(
                  "%s: bytes from offset %0d are not in the stream's accepted log", where, position
                  ));
          break;
        end
        record = expected[stream][index];
        if (!record_at(bytes, position, record)) begin
          if (lenient[stream]) begin
            skipped[stream]++;
            index++;
            continue;
          end
          tb_fail($sformatf(
                  "%s: offset %0d does not hold record %0d of the log (%0d bytes)",
                  where,
                  position,
                  index,
                  record.length()
                  ));
          break;
        end
        frame.add_record(record);
        position += record.length();
        index++;
      end

      if (position == bytes.size()) begin
        kz_frame_seen written = frames == null ? null : frames.find(stream, seq);
        if (written == null) begin
          tb_fail($sformatf("%s: the frame monitor saw no commit of this frame", where));
          void'(frame.encode());
          model_entry = kz_tier_entry_model::from_frame(frame, MODEL_HOT, seen.location);
        end else begin
          if (written.model.data != frame.data)
            tb_fail($sformatf("%s: the bytes read back are not the records of its commit", where));
          model_entry = kz_tier_entry_model::from_frame(written.model, seen.state, seen.location);
        end
        if (model_entry.pack() != entry)
          tb_fail($sformatf("%s: entry 0x%016h, model 0x%016h", where, entry, model_entry.pack()));
        if (hot_pages(seen.state) && seen.pages == 1 && seen.first_page() != seen.last_page())
          tb_fail($sformatf(
                  "%s: one page but first %0d and last %0d differ",
                  where,
                  seen.first_page(),
                  seen.last_page()
                  ));
        committed_pages += model_entry.pages;
      end

      records_in_frames += frame.records.size();
      frame_lengths[stream].push_back(bytes.size());
      frames_checked++;
      next_record[stream] = index;
      next_seq[stream]++;
    endfunction

    // A flush written with every record long dispatched closes the open frame at that point of
    // the record log. Otherwise buffered records may fall on either side, and it adds one close at
    // most, and none when no record of the stream came since the last placed flush.
    function void flush(int unsigned stream, bit settled);
      if (settled) begin
        plan_length[stream].push_back(0);
        plan_limit[stream].push_back(0);
        plan_dropped[stream].push_back(0);
        records_since_flush[stream] = 0;
      end else if (records_since_flush[stream] != 0) begin
        loose_flushes[stream]++;
      end
    endfunction

    function void unbound_closes(string reason);
      if (free_closes == "") free_closes = reason;
    endfunction

    // Frames of the stream's log when the limit, a record that does not fit (also one dropped at
    // dispatch) and the placed flushes close frames, and the last frame is closed at the end. The
    // limit closes are greedy, so no other placement of closes gives fewer frames, and each further
    // close adds one frame at most.
    function int unsigned planned_frames(int unsigned stream, bit placed_flushes);
      int unsigned count = 0, fill = 0;
      bit open = 0;
      for (int i = 0; i < plan_length[stream].size(); i++) begin
        int unsigned length = plan_length[stream][i];
        if (length == 0) begin
          if (!placed_flushes) continue;
          count += open;
          open = 0;
          continue;
        end
        if (open && fill + length > plan_limit[stream][i]) begin
          count++;
          open = 0;
        end
        if (plan_dropped[stream][i]) continue;
        fill = open ? fill + length : length;
        open = 1;
      end
      return count + open;
    endfunction

    // Records never found in a frame: a loss, or a counted drop on a lenient stream
    function void close_stream(int unsigned stream);
      int unsigned missing = expected[stream].size() - next_record[stream];
      if (missing == 0) return;
      if (lenient[stream]) begin
        skipped[stream] += missing;
      end else begin
        tb_fail($sformatf(
                "stream %0d: %0d accepted records never appeared in a frame", stream, missing));
      end
      next_record[stream] = expected[stream].size();
    endfunction

    function int unsigned total_skipped();
      int unsigned total = 0;
      foreach (skipped[s]) total += skipped[s];
      return total;
    endfunction
  endclass

`include "kz_tb_frames.svh"
`include "kz_tb_cov.svh"

  // ENVIRONMENT
  class kz_env;
    virtual kz_ctl_if ctl;
    kz_axis_source source;
    kz_apb_driver apb;
    kz_axi_host host;
    kz_cold_memory cold;
    kz_q_driver q;
    kz_scoreboard sb;
    kz_frame_monitor frames;

    bit [31:0] mode_shadow[STREAMS];
    int unsigned frame_limit = 4096;
    int unsigned hot_high = 160;
    bit dir_busy;
    bit last_read_cold;
    bit last_read_have[$];
    bit expect_master_idle = 1;
    bit sweep_done;
    bit cfg_error_expected;  // an illegal write since CFG_ERROR was last cleared
    int unsigned hot_high_least = 160;  // lowest HOT_HIGH in force since reset
    longint unsigned all_closed_cycle;  // end of the last close_all that left no frame open
    bit drop_oldest_seen;  // CTRL.OVF_DROP was set since reset
    bit [31:0] timeout_value;  // TIMEOUT now
    bit [31:0] timeout_least;  // smallest nonzero TIMEOUT since reset
    longint unsigned timeout_since;  // cycle of the last TIMEOUT write
    longint unsigned timeout_cycles;  // cycles with a nonzero TIMEOUT before that write

    function new(virtual kz_ctl_if ctl, virtual kz_axis_if axis, virtual kz_host_axi_if host_vif,
                 virtual kz_cold_axi_if cold_vif, virtual kz_apb_if apb_vif, virtual kz_q_if q_vif);
      this.ctl = ctl;
      source = new(axis);
      apb = new(apb_vif);
      host = new(host_vif);
      cold = new(cold_vif);
      q = new(q_vif);
      sb = new();
      frames = new(sb);
      sb.frames = frames;
      frames.tracker = cold.tracker;
      tb_frames = frames;
      if (tb_cov == null) tb_cov = new();
      tb_cov.cold = cold;
      tb_cov.host = host;
      foreach (mode_shadow[s]) mode_shadow[s] = 32'h10;
    endfunction

    function void set_active(bit value);
      source.active = value;
      apb.active = value;
      host.active = value;
      cold.active = value;
      q.active = value;
    endfunction

    task start();
      fork
        source.run();
        apb.run();
        host.run();
        cold.run();
        q.run();
        forward_records();
      join_none
    endtask

    // Completed records go to the scoreboard in port order
    task forward_records();
      forever begin
        @(ctl.cb);
        while (source.completed.size() != 0) sb.port_record(source.completed.pop_front());
      end
    endtask

    task cycles(int unsigned count);
      repeat (count) @(ctl.cb);
    endtask

    // RESET
    // Assertion lands between edges, so it is asynchronous to the clock.
    task assert_reset();
      @(ctl.cb);
      #3ns;
      ctl.rst_n = 1'b0;
      set_active(0);
    endtask

    // The agents come back one edge before reset is released, so an access queued between
    // reactivate() and release_now() is presented in the first cycle that the block sees reset high.
    task reactivate();
      @(ctl.cb);
      #1ns;
      foreach (first_accept_seen[i]) first_accept_seen[i] = 0;
      source.completed.delete();
      sb.clear();
      frames.clear();
      tb_cov.reset();
      cold.active_cycles = 0;
      cold.first_active_cycle = 0;
      foreach (mode_shadow[s]) mode_shadow[s] = 32'h10;
      foreach (source.mode_cfg[s]) source.mode_cfg[s] = 32'h10;
      frame_limit = 4096;
      source.frame_limit = 4096;
      hot_high = 160;
      hot_high_least = 160;
      cfg_error_expected = 0;
      all_closed_cycle = 0;
      drop_oldest_seen = 0;
      timeout_value = 0;
      timeout_least = 0;
      timeout_since = 0;
      timeout_cycles = 0;
      q.accepts = 0;
      q.denies = 0;
      sweep_done = 0;
      set_active(1);
    endtask

    task release_now();
      @(ctl.cb);
      ctl.rst_n <= 1'b1;
    endtask

    task release_reset();
      reactivate();
      release_now();
    endtask

    task reset_block(int unsigned hold_cycles = 8);
      assert_reset();
      cycles(hold_cycles);
      release_reset();
    endtask

    task wait_init_done();
      bit [31:0] status;
      reg_read(ADDR_STATUS, status);
      tb_check(status[0] == 1'b1, "STATUS.INIT_DONE is 0 after the first access completed");
      sweep_done = 1;
    endtask

    // REGISTER ACCESS
    // Every access but a DIR_INDEX write and a STREAM_STATUS read takes one wait state
    function void check_wait_state(kz_apb_item item);
      bit waits = item.write ? item.addr[11:2] == ADDR_DIR_INDEX[11:2] :
          item.addr[11:9] == 3'b001 && item.addr[1:0] == 0;
      if (sweep_done && !item.aborted && !waits && item.access_edges != 2)
        tb_fail($sformatf(
                "APB %s of 0x%03h took %0d access cycles, expected 2",
                item.write ? "write" : "read",
                item.addr,
                item.access_edges
                ));
    endfunction

    // Legal ranges of the register map. An illegal write is ignored and sets CFG_ERROR.
    static function bit illegal_value(bit [11:0] addr, bit [31:0] data);
      if (addr[1:0] != 0) return 0;
      case (addr)
        ADDR_CTRL: return data[2:1] == 2'd3;
        ADDR_FRAME_LIMIT: return data[12:0] < 256 || data[12:0] > 4096;
        ADDR_HOT_WM: return data[8:0] < 1 || data[8:0] >= data[24:16] || data[24:16] > 190;
        ADDR_COLD_BLOCKS: return data[24:0] < 20 || data[24:0] > 25'd16_777_216;
        ADDR_CMD: return data[2:0] == 0 || data[2:0] > 4;
        default: return addr >= ADDR_MODE && addr < ADDR_STREAM_STATUS && data[4:3] == 2'd3;
      endcase
    endfunction

    // Closes that the frame count model cannot place: the age timeout, Q_POLICY 1 and flushes
    // written while records may still wait in the ingest buffer. Unless a record waits for space
    // or its entry, dispatch takes at least half a byte a cycle after a start of 300 cycles, and a
    // full buffer of 2 KiB drains in SETTLE_QUIET cycles.
    function void plan_closes(bit [11:0] addr, bit [31:0] data);
      longint unsigned drain = 300 + 2 * sb.run_bytes;
      bit settled;
      if (drain > SETTLE_QUIET) drain = SETTLE_QUIET;
      settled = source.idle() && tb_cycle - sb.last_record_cycle >= drain;
      if (addr == ADDR_TIMEOUT) begin
        if (timeout_value != 0) timeout_cycles += tb_cycle - timeout_since;
        timeout_value = data;
        timeout_since = tb_cycle;
        if (data != 0 && (timeout_least == 0 || data < timeout_least)) timeout_least = data;
      end
      if (addr == ADDR_CTRL && data[2:1] == 2'd1) sb.unbound_closes("Q_POLICY 1 was set");
      if (addr == ADDR_CTRL && data[0]) drop_oldest_seen = 1;
      if (addr == ADDR_CMD && data[2:0] == CMD_FLUSH) sb.flush(data[25:20], settled);
      if (addr == ADDR_CMD && data[2:0] == CMD_FLUSH_ALL)
        for (int s = 0; s < STREAMS; s++) sb.flush(s, settled);
    endfunction

    task reg_write(bit [11:0] addr, bit [31:0] data, bit expect_error = 0);
      kz_apb_item item = new();
      bit illegal = illegal_value(addr, data);
      item.write = 1;
      item.addr  = addr;
      item.wdata = data;
      apb.access(item);
      if (!item.aborted && !illegal) plan_closes(addr, data);
      if (!item.aborted && addr == ADDR_IRQ_STATUS && data[IRQ_CFG_ERROR]) cfg_error_expected = 0;
      if (!item.aborted && illegal) cfg_error_expected = 1;
      if (!item.aborted && !illegal && addr == ADDR_HOT_WM && data[24:16] < hot_high_least)
        hot_high_least = data[24:16];
      check_wait_state(item);
      if (!item.aborted && item.slverr != expect_error)
        tb_fail($sformatf(
                "APB write of 0x%03h: PSLVERR %0b, expected %0b", addr, item.slverr, expect_error));
    endtask

    task reg_read(input bit [11:0] addr, output bit [31:0] data, input bit expect_error = 0);
      kz_apb_item item = new();
      item.write = 0;
      item.addr  = addr;
      apb.access(item);
      check_wait_state(item);
      data = item.rdata;
      if (!item.aborted && item.slverr != expect_error)
        tb_fail($sformatf(
                "APB read of 0x%03h: PSLVERR %0b, expected %0b", addr, item.slverr, expect_error));
    endtask

    task counter(input kz_counter_e index, output bit [31:0] value);
      reg_read(ADDR_COUNTER + 12'(4 * index), value);
    endtask

    task dir_entry(input int unsigned stream, input bit [13:0] seq, output bit [63:0] entry);
      bit [31:0] low, high;
      while (dir_busy) @(ctl.cb);
      dir_busy = 1;
      reg_write(ADDR_DIR_INDEX, {22'b0, stream[5:0], seq[3:0]});
      reg_read(ADDR_DIR_LO, low);
      reg_read(ADDR_DIR_HI, high);
      dir_busy = 0;
      entry = {high, low};
    endtask

    task stream_status(input int unsigned stream, output bit [31:0] value);
      reg_read(ADDR_STREAM_STATUS + 12'(4 * stream), value);
    endtask

    task set_mode(int unsigned stream, bit enable, kz_model_mode_e mode = MODEL_RAW,
                  bit [1:0] window = 2);
      bit [31:0] value = {27'b0, window, mode, enable};
      reg_write(ADDR_MODE + 12'(4 * stream), value);
      mode_shadow[stream] = value;
      source.mode_cfg[stream] = value;
    endtask

    // A MODE write that may meet the open of the stream's next frame: records already sent may
    // enter a frame that takes either value
    task set_mode_racing(int unsigned stream, bit enable, kz_model_mode_e mode = MODEL_RAW,
                         bit [1:0] window = 2);
      bit [31:0] value = {27'b0, window, mode, enable};
      bit [31:0] allowed = 32'h1 << value[4:0];
      foreach (source.queue[i])
        if (source.queue[i].stream == stream) source.queue[i].mode_allowed |= allowed;
      if (source.current != null && source.current.stream == stream)
        source.current.mode_allowed |= allowed;
      foreach (source.completed[i])
        if (source.completed[i].stream == stream) source.completed[i].mode_allowed |= allowed;
      for (int i = frames.next_record[stream]; i < sb.expected_allowed[stream].size(); i++)
        sb.expected_allowed[stream][i] |= allowed;
      set_mode(stream, enable, mode, window);
    endtask

    task set_frame_limit(int unsigned limit);
      reg_write(ADDR_FRAME_LIMIT, limit);
      frame_limit = limit;
      sb.frame_limit = limit;
      source.frame_limit = limit;
    endtask

    task flush_stream(int unsigned stream);
      reg_write(ADDR_CMD, {6'b0, stream[5:0], 4'b0, 13'b0, CMD_FLUSH});
    endtask

    task flush_all();
      reg_write(ADDR_CMD, {29'b0, CMD_FLUSH_ALL});
    endtask

    // An illegal write: ignored, the register keeps its value, and CFG_ERROR is set
    task illegal_write(bit [11:0] addr, bit [31:0] data, bit [31:0] keep_mask = 32'hFFFF_FFFF);
      bit [31:0] previous, current, status;
      bit readable = addr != ADDR_CMD;
      if (readable) reg_read(addr, previous);
      reg_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_CFG_ERROR);
      reg_write(addr, data);
      if (readable) begin
        reg_read(addr, current);
        if ((current & keep_mask) != (previous & keep_mask))
          tb_fail($sformatf(
                  "illegal write 0x%08h to 0x%03h changed it from 0x%08h to 0x%08h",
                  data,
                  addr,
                  previous,
                  current
                  ));
      end
      reg_read(ADDR_IRQ_STATUS, status);
      tb_check(status[IRQ_CFG_ERROR], $sformatf(
               "illegal write 0x%08h to 0x%03h did not set CFG_ERROR", data, addr));
      sb.cfg_error_seen = 1;
    endtask

    task legal_write(bit [11:0] addr, bit [31:0] data, bit [31:0] read_mask);
      bit [31:0] current, status;
      reg_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_CFG_ERROR);
      reg_write(addr, data);
      reg_read(addr, current);
      tb_check((current & read_mask) == (data & read_mask), $sformatf(
               "legal write 0x%08h to 0x%03h reads back 0x%08h", data, addr, current));
      reg_read(ADDR_IRQ_STATUS, status);
      tb_check(!status[IRQ_CFG_ERROR], $sformatf(
               "legal write 0x%08h to 0x%03h set CFG_ERROR", data, addr));
    endtask

    // Reset values from the register map
    task check_reset_values();
      bit [31:0] value;
      reg_read(ADDR_ID, value);
      tb_check_equal(value, ID_VALUE, "ID");
      reg_read(ADDR_CTRL, value);
      tb_check_equal(value, 0, "CTRL after reset");
      reg_read(ADDR_STATUS, value);
      tb_check_equal(value, 1, "STATUS after reset");
      reg_read(ADDR_FRAME_LIMIT, value);
      tb_check_equal(value, 4096, "FRAME_LIMIT after reset");
      reg_read(ADDR_TIMEOUT, value);
      tb_check_equal(value, 0, "TIMEOUT after reset");
      reg_read(ADDR_HOT_WM, value);
      tb_check_equal(value, {7'b0, 9'd160, 7'b0, 9'd96}, "HOT_WM after reset");
      reg_read(ADDR_COLD_BASE, value);
      tb_check_equal(value, 0, "COLD_BASE after reset");
      reg_read(ADDR_COLD_BLOCKS, value);
      tb_check_equal(value, 20, "COLD_BLOCKS after reset");
      reg_read(ADDR_RETRY_LIMIT, value);
      tb_check_equal(value, 3, "RETRY_LIMIT after reset");
      reg_read(ADDR_Q_TIMEOUT, value);
      tb_check_equal(value, 4096, "Q_TIMEOUT after reset");
      reg_read(ADDR_IRQ_STATUS, value);
      tb_check_equal(value, 0, "IRQ_STATUS after reset");
      reg_read(ADDR_IRQ_ENABLE, value);
      tb_check_equal(value, 0, "IRQ_ENABLE after reset");
      reg_read(ADDR_HOT_USAGE, value);
      tb_check_equal(value, 0, "HOT_USAGE after reset");
      for (int i = 0; i < COUNTERS; i++) begin
        counter(kz_counter_e'(i), value);
        tb_check_equal(value, 0, $sformatf("counter %0d after reset", i));
      end
      for (int s = 0; s < STREAMS; s += 9) begin
        reg_read(ADDR_MODE + 12'(4 * s), value);
        tb_check_equal(value, 32'h10, $sformatf("MODE[%0d] after reset", s));
        stream_status(s, value);
        tb_check_equal(value[0], 0, $sformatf("STREAM_STATUS[%0d].OPEN after reset", s));
        tb_check_equal(value[21:8], 0, $sformatf("STREAM_STATUS[%0d].NEXT_SEQ after reset", s));
      end
    endtask

    // Start of every test: reset, the sweep, reset values
    // Reset falls just after time zero, so that a two-state start also sees its edge
    task bring_up();
      #1ns;
      ctl.rst_n = 1'b0;
      set_active(0);
      cycles(5);
      release_reset();
      wait_init_done();
      check_reset_values();
    endtask

    // SETTLING
    task wait_source_idle(int unsigned limit = 400000);
      int unsigned waited = 0;
      while (!source.idle() && waited < limit) begin
        @(ctl.cb);
        waited++;
      end
      if (!source.idle()) tb_fail($sformatf("AXIS source still busy after %0d cycles", limit));
      cycles(2);
    endtask

    // Waits until REC_ACCEPTED has stopped moving and a full ingest buffer has had time to drain
    // at one byte per cycle.
    task settle(int unsigned quiet = SETTLE_QUIET);
      bit [31:0] previous, current;
      wait_source_idle();
      counter(CNT_REC_ACCEPTED, previous);
      forever begin
        cycles(quiet);
        counter(CNT_REC_ACCEPTED, current);
        if (current == previous) break;
        previous = current;
      end
    endtask

    // Registers that help to read a hang
    task dump_state();
      bit [31:0] value;
      string text = "";
      reg_read(ADDR_HOT_USAGE, value);
      text = $sformatf("HOT_USAGE used %0d reserved %0d, counters", value[8:0], value[24:16]);
      for (int i = 0; i < COUNTERS; i++) begin
        counter(kz_counter_e'(i), value);
        text = {text, $sformatf(" %0d", value)};
      end
      tb_note(text);
    endtask

    // Waits until FRAMES_COMMITTED reaches the sum of NEXT_SEQ less the frames still open, and says
    // whether any is open.
    task wait_committed(output int unsigned opened, output bit any_open,
                        input int unsigned limit = 200000);
      longint unsigned start = tb_cycle;
      bit [31:0] status, committed;
      forever begin
        string open_list = "";
        int unsigned open_count = 0;
        any_open = 0;
        opened   = 0;
        for (int s = 0; s < STREAMS; s++) begin
          if (!sb.used[s]) continue;
          stream_status(s, status);
          opened += status[21:8];
          any_open |= status[0];
          open_count += status[0];
          if (status[0]) open_list = {open_list, $sformatf(" %0d (next %0d)", s, status[21:8])};
        end
        counter(CNT_FRAMES_COMMITTED, committed);
        if (committed == opened - open_count) break;
        if (tb_cycle - start > limit) begin
          tb_fail($sformatf(
                  "frames not committed after %0d cycles: %0d of %0d, open streams:%s",
                  limit,
                  committed,
                  opened,
                  open_list
                  ));
          dump_state();
          break;
        end
        cycles(64);
      end
    endtask

    // Flushes until no frame stays open; records buffered at a flush may land in a new frame
    task close_all();
      int unsigned opened;
      bit any_open;
      settle();
      for (int round = 0; round < 4; round++) begin
        flush_all();
        cycles(40);
        wait_committed(opened, any_open);
        if (!any_open) begin
          all_closed_cycle = tb_cycle;
          return;
        end
        settle();
      end
      tb_fail("frames still open after four flush-all commands");
    endtask

    // READS
    // Checks every beat of a burst against the AXI4 rules and the frame's raw length, and keeps the
    // bytes of OKAY beats. `hit` says that the entry holds the sequence.
    function void check_burst(kz_read_burst burst, bit hit, int unsigned raw_len,
                              ref byte unsigned bytes[$], ref bit have[$], input bit known = 0);
      bit legal = burst.burst == BURST_INCR && burst.size <= 2;
      bit expect_error = 0;
      bit past_end = 0;
      tb_check(burst.data.size() == burst.beats(), $sformatf(
               "%0d beats for %s", burst.data.size(), burst.to_string()));
      for (int beat = 0; beat < burst.data.size(); beat++) begin
        bit [31:0] word_address;
        int unsigned low, high;
        bit okay = hit && legal;
        bit [31:0] data = burst.data[beat];
        bit [31:0] expected_data = '0;
        if (legal) begin
          beat_lanes(burst.addr, burst.size, beat, word_address, low, high);
          // a beat past the 4 KiB window of the start address lies beyond the end
          if (word_address[31:12] != burst.addr[31:12]) okay = 0;
          for (int lane = low; lane <= high; lane++)
          if (word_address[11:0] + lane >= raw_len) okay = 0;
          if (hit && !okay) past_end = 1;
          if (hit && word_address[31:12] == burst.addr[31:12]) begin
            int unsigned in_frame = 0;
            for (int lane = low; lane <= high; lane++) in_frame += word_address[11:0] + lane < raw_len;
            if (in_frame != 0 && in_frame <= high - low) tb_cov.straddled(in_frame);
          end
        end
        if (!okay) expect_error = 1;
        if (burst.resp[beat] != (okay ? RESP_OKAY : RESP_SLVERR)) begin
          tb_fail($sformatf(
                  "beat %0d of %s: RRESP %0d, expected %0d",
                  beat,
                  burst.to_string(),
                  burst.resp[beat],
                  okay ? RESP_OKAY : RESP_SLVERR
                  ));
          continue;
        end
        if (!okay) begin
          if (data != 0)
            tb_fail($sformatf(
                    "beat %0d of %s: SLVERR with data 0x%08h", beat, burst.to_string(), data));
          continue;
        end
        for (int lane = 0; lane < 4; lane++) begin
          int unsigned  offset = word_address[11:0] + lane;
          byte unsigned value = data[8*lane+:8];
          if (lane < low || lane > high) begin
            if (value != 0)
              tb_fail($sformatf(
                      "beat %0d of %s: inactive lane %0d holds 0x%02h",
                      beat,
                      burst.to_string(),
                      lane,
                      value
                      ));
            continue;
          end
          if (known || have[offset]) begin
            if (bytes[offset] != value)
              tb_fail($sformatf(
                      "%s: byte %0d reads 0x%02h, expected 0x%02h",
                      burst.to_string(),
                      offset,
                      value,
                      bytes[offset]
                      ));
          end else begin
            bytes[offset] = value;
            have[offset]  = 1;
          end
        end
      end
      if (expect_error) sb.read_error_bursts++;
      tb_cov.read_checked(burst, hit, past_end);
    endfunction

    // Bursts that read [0, length) of a frame window, with some beats past the end
    function void plan_reads(input int unsigned stream, input bit [13:0] seq,
                             input int unsigned length, input kz_read_pattern_e pattern,
                             output kz_read_burst bursts[$]);
      int unsigned offset = 0;
      bursts.delete();
      if (pattern == READ_SEQUENTIAL) begin
        while (offset + 4 <= length) begin
          int unsigned beats = (length - offset) / 4;
          if (beats > 256) beats = 256;
          bursts.push_back(kz_read_burst::make(read_address(stream, seq, offset), 8'(beats - 1)));
          offset += 4 * beats;
        end
        if (offset < length)
          bursts.push_back(kz_read_burst::make(
                           read_address(stream, seq, offset), 8'(length - offset - 1), 0));
        return;
      end
      while (offset < length) begin
        bit [2:0] size;
        int unsigned bytes, aligned, beats, most, draw = $urandom_range(99);
        size = draw < 60 ? 2 : (draw < 80 ? 1 : 0);
        bytes = 1 << size;
        aligned = (offset / bytes) * bytes;
        most = (4096 - aligned) / bytes;
        beats = $urandom_range(99) < 10 ? $urandom_range(64, 256) : $urandom_range(1, 16);
        if (beats > most) beats = most;
        if (beats > 256) beats = 256;
        bursts.push_back(kz_read_burst::make(read_address(stream, seq, offset), 8'(beats - 1), size
                         ));
        offset = aligned + beats * bytes;
        if ($urandom_range(99) < 8 && offset > 64) offset -= $urandom_range(1, 64);
        else if ($urandom_range(99) < 5) offset += $urandom_range(1, 3);
      end
    endfunction

    task issue_and_wait(kz_read_burst bursts[$]);
      foreach (bursts[i]) host.read(bursts[i]);
      foreach (bursts[i]) host.wait_burst(bursts[i]);
    endtask

    // Reads a frame's [0, raw_len) through the slave and fills any byte that the plan skipped
    // With may_go_cold set, the frame may go COLD during the read and then be evicted or retired:
    // from the first burst whose every beat is SLVERR although it starts inside the frame, every
    // burst must be all SLVERR and the entry must no longer hold the frame afterwards.
    // last_read_cold then says so, and the bytes are partial.
    task read_frame(input int unsigned stream, input bit [13:0] seq, input int unsigned raw_len,
                    input kz_read_pattern_e pattern, output byte unsigned bytes[$],
                    input bit may_go_cold = 0);
      kz_read_burst bursts[$];
      bit have[$];
      int cold_from = -1;
      bytes.delete();
      last_read_cold = 0;
      for (int i = 0; i < 4096; i++) begin
        bytes.push_back(0);
        have.push_back(0);
      end
      plan_reads(stream, seq, raw_len, pattern, bursts);
      issue_and_wait(bursts);
      if (may_go_cold)
        foreach (bursts[i])
          if (cold_from < 0 && bursts[i].burst == BURST_INCR && bursts[i].size <= 2 &&
              bursts[i].addr[11:0] + (1 << bursts[i].size) <= raw_len && !bursts[i].any_okay())
            cold_from = i;
      if (cold_from >= 0) begin
        bit [63:0] entry;
        dir_entry(stream, seq, entry);
        if (!kz_scoreboard::readable(entry[2:0]) || entry[16:3] != seq) begin
          last_read_cold = 1;
          foreach (bursts[i]) check_burst(bursts[i], i < cold_from, raw_len, bytes, have);
          last_read_have = have;
          return;
        end
      end
      foreach (bursts[i]) check_burst(bursts[i], 1, raw_len, bytes, have);

      // fill the gaps byte by byte
      bursts.delete();
      for (int offset = 0; offset < raw_len; offset++) begin
        if (have[offset]) continue;
        bursts.push_back(kz_read_burst::make(read_address(stream, seq, offset), 0, 0));
      end
      issue_and_wait(bursts);
      foreach (bursts[i]) check_burst(bursts[i], 1, raw_len, bytes, have);
      for (int offset = 0; offset < raw_len; offset++)
        if (!have[offset]) begin
          tb_fail($sformatf("stream %0d frame %0d: byte %0d never read back", stream, seq, offset));
          break;
        end
      while (bytes.size() > raw_len) void'(bytes.pop_back());
    endtask

    // Reads and checks the stream's committed frames from the scoreboard's next sequence on
    task check_stream(int unsigned stream, kz_read_pattern_e pattern = READ_RANDOM,
                      int unsigned most = SLOTS);
      for (int count = 0; count < most; count++) begin
        bit [63:0] entry;
        bit [13:0] seq = sb.next_seq[stream];
        byte unsigned bytes[$];
        kz_frame_seen written;
        dir_entry(stream, seq, entry);
        if (kz_scoreboard::readable(entry[2:0]) && entry[16:3] == seq) begin
          if (entry[2:0] == MODEL_COLD) begin
            kz_cold_attempt attempt = cold.tracker.find(6'(stream), seq, ATTEMPT_DONE);
            sb.cold_frames++;
            if (attempt == null || attempt.start_block != entry[58:35])
              tb_fail($sformatf("stream %0d frame %0d: COLD at block %0d, %s", stream, seq,
                                entry[58:35], attempt == null ? "no migration of it finished" :
                                $sformatf("written to block %0d", attempt.start_block)));
          end
          read_frame(stream, seq, entry[29:17], pattern, bytes, 1);
          if (!last_read_cold) begin
            sb.check_frame(stream, seq, entry, bytes);
            continue;
          end

          // evicted or retired while it was read: the bytes that came back against the commit
          written = frames.find(stream, seq);
          if (written == null || written.model == null) begin
            tb_fail($sformatf("stream %0d frame %0d went COLD with no commit seen", stream, seq));
            break;
          end
          for (int i = 0; i < written.model.data.size(); i++)
            if (last_read_have[i] && bytes[i] != written.model.data[i]) begin
              tb_fail($sformatf("stream %0d frame %0d: byte %0d reads 0x%02h, committed 0x%02h",
                                stream, seq, i, bytes[i], written.model.data[i]));
              break;
            end
          sb.check_unread(stream, seq, written, 0);
          continue;
        end

        // gone from the table: evicted, or retired by a later commit
        written = frames.find(stream, seq);
        if (written == null || written.model == null || tb_cycle - written.cycle < 100) break;
        sb.check_unread(stream, seq, written, 0);
      end
    endtask

    // FINAL CHECKS
    // Every counter against the scoreboard. The migration counts come from the ring model, which
    // follows the memory's own answers: a frame migrates when every burst was OKAY, is re-issued
    // once for each failure up to RETRY_LIMIT and faults on the next one. EVICTIONS is exact while
    // no commit retired a COLD frame. A commit that retires a frame which the block had evicted
    // just before the ring model saw the allocation counts in the block and not in the model, so
    // each such retirement widens the bound by one.
    task check_counters();
      kz_cold_tracker tracker = cold.tracker;
      bit [31:0] value;
      int unsigned retries = 0;
      if (cold.idle()) tracker.settle_all();
      foreach (tracker.attempts[i])
        retries += tracker.attempts[i].failures < tracker.retry_limit ?
            tracker.attempts[i].failures : tracker.retry_limit;
      // Drop oldest discards records by timing, so DROP_OVERFLOW is the records that the frames
      // left out, and none without the policy
      sb.expected_count[CNT_DROP_OVERFLOW] = sb.total_skipped();
      if (!drop_oldest_seen)
        tb_check_equal(sb.total_skipped(), 0, "records left out of frames without drop oldest");
      sb.expected_count[CNT_FRAMES_COMMITTED] = sb.frames_checked;
      sb.expected_count[CNT_READ_ERRORS] = sb.read_error_bursts;
      sb.expected_count[CNT_CRC_ERRORS] = sb.crc_error_bursts;
      sb.expected_count[CNT_Q_ACCEPTS] = q.accepts;
      sb.expected_count[CNT_Q_DENIES] = q.denies;
      sb.expected_count[CNT_FRAMES_MIGRATED] = tracker.migrated;
      sb.expected_count[CNT_MIG_RETRIES] = retries;
      sb.expected_count[CNT_MIG_FAULTS] = tracker.faulted;
      sb.expected_count[CNT_EVICTIONS] = tracker.evictions;
      for (int i = 0; i < COUNTERS; i++) begin
        kz_counter_e index = kz_counter_e'(i);
        counter(index, value);
        if (index == CNT_EVICTIONS && frames.retired_cold != 0) begin
          if (value < tracker.evictions || value > tracker.evictions + frames.retired_cold)
            tb_fail($sformatf(
                    "counter %s: seen %0d, expected %0d to %0d with %0d COLD frames retired",
                    index.name(),
                    value,
                    tracker.evictions,
                    tracker.evictions + frames.retired_cold,
                    frames.retired_cold
                    ));
          continue;
        end
        tb_check_equal(value, sb.expected_count[i], $sformatf("counter %s", index.name()));
      end
      tb_check_equal(tracker.reissues, retries,
                     "re-issues seen against failures within RETRY_LIMIT");
      tb_check_equal(sb.census_migrated, tracker.migrated,
                     "frames out of their hot entries against frames the ring model saw go COLD");
      tb_check_equal(sb.records_in_frames,
                     sb.expected_count[CNT_REC_ACCEPTED] -
                     sb.expected_count[CNT_DROP_MODE] - sb.expected_count[CNT_DROP_DISABLED] -
                     sb.expected_count[CNT_DROP_OVERFLOW] - sb.expected_count[CNT_DROP_BLOCKED],
                     "records found in frames");
    endtask

    // Every bit is predicted, except where noted. HOT_HIGH is exact while nothing has left the hot
    // tier, because used pages then only grow. Otherwise it must be clear when all frames of the
    // test together never held HOT_HIGH pages, and is not predicted beyond that.
    task check_irq();
      kz_cold_tracker tracker = cold.tracker;
      bit [31:0] status, expected_bits, known_bits;
      int unsigned drops = 0, all_pages = 0;
      for (int i = CNT_DROP_FORMAT; i <= CNT_DROP_BLOCKED; i++) drops += sb.expected_count[i];
      for (int s = 0; s < STREAMS; s++)
        for (int f = 0; f < frames.frames[s].size(); f++) all_pages += frames.frames[s][f].pages;
      known_bits = IRQ_ALL;
      expected_bits = 0;
      expected_bits[IRQ_DROP] = drops != 0;
      expected_bits[IRQ_STREAM_BLOCKED] = sb.expected_count[CNT_DROP_BLOCKED] != 0;
      expected_bits[IRQ_MIG_FAULT] = tracker.faulted != 0;
      expected_bits[IRQ_EVICTION] = tracker.evictions != 0;
      if (tracker.evictions == 0 && frames.retired_cold != 0) known_bits[IRQ_EVICTION] = 0;
      expected_bits[IRQ_READ_ERROR] = sb.read_error_bursts != 0;
      expected_bits[IRQ_CRC_ERROR] = sb.crc_error_bursts != 0;
      expected_bits[IRQ_CFG_ERROR] = cfg_error_expected;
      expected_bits[IRQ_Q_DENY] = q.denies != 0;
      if (sb.census_migrated + sb.census_moving == 0) begin
        expected_bits[IRQ_HOT_HIGH] = sb.committed_pages >= hot_high;
      end else if (all_pages < hot_high_least) begin
        expected_bits[IRQ_HOT_HIGH] = 0;
      end else begin
        known_bits[IRQ_HOT_HIGH] = 0;
        tb_note($sformatf("HOT_HIGH not predicted: frames left the hot tier and held %0d pages",
                          all_pages));
      end
      reg_read(ADDR_IRQ_STATUS, status);
      if ((status & known_bits) != (expected_bits & known_bits))
        tb_fail(
            $sformatf(
            "IRQ_STATUS 0x%03h, expected 0x%03h in bits 0x%03h", status, expected_bits, known_bits
            ));

      // irq_o follows IRQ_STATUS & IRQ_ENABLE
      reg_write(ADDR_IRQ_ENABLE, IRQ_ALL);
      cycles(3);
      tb_check(ctl.cb.irq === (status != 0), $sformatf(
               "irq_o %b with IRQ_STATUS 0x%03h", ctl.cb.irq, status));
      reg_write(ADDR_IRQ_ENABLE, 0);
      cycles(3);
      tb_check(ctl.cb.irq === 1'b0, "irq_o high with IRQ_ENABLE zero");
      reg_write(ADDR_IRQ_STATUS, status);
      reg_read(ADDR_IRQ_STATUS, status);
      tb_check_equal(status, 0, "IRQ_STATUS after writing back its bits");
    endtask

    // FRAMES_COMMITTED against the frame count model, on the streams whose records all reached
    // frames. Frames of streams that can lose records (drop oldest, a frame that went FAULTED)
    // are taken from the frame monitor. A record can wait for space when the frames of the test
    // together reserve more than the hot tier, or for its entry once a stream passes its 16th
    // frame. A flush may then land before it, so the flushes are counted as loose. The age
    // timeout closes a stream's frame at most once an epoch, and epochs end at most once in the
    // smallest TIMEOUT. Pressure and Q_POLICY 1 closes are bounded only by the records, since
    // every frame holds one.
    task check_frame_count();
      kz_cold_tracker tracker = cold.tracker;
      bit [31:0] committed;
      bit lost[STREAMS];
      int unsigned low = 0, loose = 0, others = 0, reserved = 0, records = 0, age = 0, high;
      int unsigned modeled = 0;  // streams the model follows
      longint unsigned epochs = 0, timed = timeout_cycles;
      bit waits = 0;
      string reason = sb.free_closes;
      if (all_closed_cycle == 0 || sb.last_record_cycle > all_closed_cycle) begin
        tb_note("frame count model not checked: frames may be open at the end");
        return;
      end
      if (timeout_value != 0) timed += tb_cycle - timeout_since;
      if (timeout_least != 0) epochs = timed / timeout_least + 1;
      foreach (tracker.attempts[i])
        if (tracker.attempts[i].state == ATTEMPT_FAULTED) lost[tracker.attempts[i].stream] = 1;
      for (int s = 0; s < STREAMS; s++) begin
        if (sb.lenient[s] && drop_oldest_seen) lost[s] = 1;
        if (frames.frames[s].size() > SLOTS) waits = 1;
        for (int f = 0; f < frames.frames[s].size(); f++)
          reserved += frames.frames[s][f].reserved_pages();
      end
      if (reserved > HOT_PAGES) begin
        waits = 1;
        if (reason == "")
          reason = $sformatf("the frames reserve %0d pages in all, so pressure can close them",
                             reserved);
      end
      for (int s = 0; s < STREAMS; s++) begin
        int unsigned entering = 0;
        if (lost[s]) begin
          others += frames.frames[s].size();
          continue;
        end
        low += sb.planned_frames(s, !waits);
        loose += sb.loose_flushes[s];
        for (int i = 0; i < sb.plan_length[s].size(); i++) begin
          if (waits) loose += sb.plan_length[s][i] == 0;
          entering += sb.plan_length[s][i] != 0 && !sb.plan_dropped[s][i];
        end
        records += entering;
        modeled += entering != 0;
        age += epochs < entering ? int'(epochs) : entering;
      end
      if (modeled == 0) begin
        tb_note("frame count model not applied: no stream kept every record");
        return;
      end
      high = reason == "" ? low + loose + age : records;
      if (high > records) high = records;
      if (high < low) high = low;
      counter(CNT_FRAMES_COMMITTED, committed);
      if (committed < others + low || committed > others + high)
        tb_fail($sformatf("FRAMES_COMMITTED %0d, the frame count model allows %0d to %0d",
                          committed, others + low, others + high));
      else if (high == low)
        tb_note($sformatf("FRAMES_COMMITTED %0d as the frame count model predicts", committed));
      else
        tb_note($sformatf(
                "FRAMES_COMMITTED %0d, the frame count model allows %0d to %0d: %s",
                committed,
                others + low,
                others + high,
                reason != "" ? {reason, ", and every frame holds a record"} :
                $sformatf("%0d flushes may meet buffered records, %0d age closes", loose, age)
                ));
    endtask

    // Interrupt bits that no event of the test can have set since reset, whatever was cleared
    task check_irq_quiet();
      kz_cold_tracker tracker = cold.tracker;
      bit [31:0] status, quiet = 0;
      int unsigned drops = 0, all_pages = 0;
      for (int i = CNT_DROP_FORMAT; i <= CNT_DROP_BLOCKED; i++) drops += sb.expected_count[i];
      for (int s = 0; s < STREAMS; s++)
        for (int f = 0; f < frames.frames[s].size(); f++) all_pages += frames.frames[s][f].pages;
      quiet[IRQ_DROP] = drops == 0 && !drop_oldest_seen;
      quiet[IRQ_STREAM_BLOCKED] = tracker.faulted == 0;
      quiet[IRQ_MIG_FAULT] = tracker.faulted == 0;
      quiet[IRQ_EVICTION] = tracker.evictions == 0 && frames.retired_cold == 0;
      quiet[IRQ_CRC_ERROR] = sb.crc_error_bursts == 0;
      quiet[IRQ_CFG_ERROR] = !cfg_error_expected;
      quiet[IRQ_HOT_HIGH] = all_pages < hot_high_least;
      quiet[IRQ_Q_DENY] = q.denies == 0;
      reg_read(ADDR_IRQ_STATUS, status);
      if ((status & quiet) != 0)
        tb_fail($sformatf("IRQ_STATUS 0x%03h at the end: bits 0x%03h set with no event for them",
                          status, status & quiet));
    endtask

    // Every committed frame against its entry at the end of a test. A frame that no longer holds
    // hot pages in its own entry went COLD once, since a commit retires only an EMPTY or COLD
    // entry and only a COLD entry is evicted.
    task census();
      sb.census_hot_pages = 0;
      sb.census_migrated = 0;
      sb.census_evicted = 0;
      sb.census_retired = 0;
      sb.census_moving = 0;
      sb.census_freed_pages = 0;
      for (int s = 0; s < STREAMS; s++) begin
        bit [63:0] entries[SLOTS];
        if (!sb.used[s] && frames.frames[s].size() == 0) continue;
        for (int slot = 0; slot < SLOTS; slot++) begin
          dir_entry(s, slot, entries[slot]);
          if (kz_scoreboard::hot_pages(entries[slot][2:0]))
            sb.census_hot_pages += entries[slot][34:30];
          if (entries[slot][2:0] == MODEL_MIGRATING || entries[slot][2:0] == MODEL_FAULTED)
            sb.census_moving++;
        end
        for (int f = 0; f < frames.frames[s].size(); f++) begin
          kz_frame_seen written = frames.frames[s][f];
          bit [63:0] entry;
          if (written.model == null) continue;
          entry = entries[written.model.seq[3:0]];
          if (entry[16:3] == written.model.seq &&
              kz_scoreboard::hot_pages(entry[2:0]))
            continue;
          sb.census_migrated++;
          sb.census_freed_pages += written.pages;
          if (entry[2:0] == MODEL_EMPTY && f + SLOTS >= frames.frames[s].size()) sb.census_evicted++;
          else if (entry[16:3] != written.model.seq) sb.census_retired++;
        end
      end
    endtask

    // Used pages are those of the entries that hold hot pages, whose page counts check_frame
    // compared with the model
    task check_hot_usage();
      bit [31:0] usage;
      if (sb.census_migrated == 0)
        tb_check_equal(sb.census_hot_pages, sb.committed_pages,
                       "pages of the HOT entries against the frames read");
      reg_read(ADDR_HOT_USAGE, usage);
      tb_check_equal(usage[8:0], sb.census_hot_pages, "HOT_USAGE used pages");
      tb_check_equal(usage[24:16], 0, "HOT_USAGE reserved pages with no frame open");
    endtask

    // Closes every frame, reads back every stream and checks every count
    task final_check(kz_read_pattern_e pattern = READ_RANDOM);
      close_all();
      for (int s = 0; s < STREAMS; s++) begin
        if (!sb.used[s]) continue;
        check_stream(s, pattern);
        sb.close_stream(s);
      end
      census();
      check_counters();
      check_hot_usage();
      check_irq();
      tb_check_equal(frames.commits, sb.frames_checked, "frames committed against frames read back");
      tb_note(frames.summary());
      tb_note(tb_cov.summary());
      if (expect_master_idle && sb.census_migrated + sb.census_moving == 0)
        tb_check(cold.active_cycles == 0, $sformatf(
                 "master port requested %0d cycles from cycle %0d, expected idle",
                 cold.active_cycles,
                 cold.first_active_cycle
                 ));
    endtask
  endclass

  // TESTS
  class kz_test;
    string name;
    kz_env env;

    function new(string name, kz_env env);
      this.name = name;
      this.env  = env;
    endfunction

    virtual task body();
    endtask

    task run();
      if (!kz_crc::header16_self_check()) tb_fail("the model's header CRC-16 fails its check value");
      env.start();
      env.bring_up();
      body();
      tb_cov.test_ended(env.frames, env.sb);
      env.check_frame_count();
      env.check_irq_quiet();
      env.cycles(10);
      tb_note($sformatf(
              "%0d records taken, %0d frames and %0d pages checked, %0d read bursts",
              env.sb.expected_count[CNT_REC_ACCEPTED],
              env.sb.frames_checked,
              env.sb.committed_pages,
              env.host.bursts_done
              ));
      if (tb_errors == 0) $display("TEST %s PASSED", name);
      else $display("TEST %s FAILED", name);
    endtask

    // STIMULUS HELPERS
    function kz_axis_item good(int unsigned stream, int unsigned length, int unsigned gap = 0);
      kz_axis_item item = kz_axis_item::from_record(make_record(stream, length));
      item.gap = gap;
      env.source.send(item);
      return item;
    endfunction

    function kz_axis_item dropped(int unsigned stream, int unsigned length, kz_expect_e kind);
      kz_axis_item item = kz_axis_item::from_record(make_record(stream, length), kind);
      env.source.send(item);
      return item;
    endfunction

    function int unsigned random_length();
      int unsigned draw = $urandom_range(99);
      if (draw < 8) return 4;
      if (draw < 16) return 256;
      if (draw < 30) return $urandom_range(4, 16);
      return $urandom_range(4, 256);
    endfunction

    task enable_streams(int unsigned streams[$]);
      foreach (streams[i]) env.set_mode(streams[i], 1, MODEL_RAW, 2'($urandom_range(2)));
    endtask
  endclass

  // raw_random: RAW end to end over many streams with random reads
  class kz_test_raw_random extends kz_test;
    int unsigned stream_count = 16;
    int unsigned records_per_stream = 20;
    bit reader_on;
    bit reader_done;

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task reader(int unsigned streams[$]);
      reader_done = 0;
      while (reader_on) begin
        env.cycles($urandom_range(500, 3000));
        if (!reader_on) break;
        env.host.max_outstanding = $urandom_range(1, 6);
        env.host.rready_percent  = $urandom_range(30, 100);
        env.check_stream(streams[$urandom_range(streams.size()-1)], READ_RANDOM, 2);
      end
      reader_done = 1;
    endtask

    task traffic(int unsigned streams[$]);
      kz_text_gen text[$];
      foreach (streams[i]) begin
        kz_text_gen generator = new($urandom(), streams[i]);
        text.push_back(generator);
      end
      for (int n = 0; n < records_per_stream * streams.size(); n++) begin
        int unsigned pick = $urandom_range(streams.size() - 1);
        kz_axis_item item;
        if ($urandom_range(99) < 40) begin
          kz_record record = tag_record(text[pick].next());
          item = kz_axis_item::from_record(record);
          env.source.send(item);
        end else begin
          item = good(streams[pick], random_length());
        end
        item.gap = $urandom_range(99) < 70 ? 0 : $urandom_range(1, 40);
        while (env.source.queue.size() > 8) env.cycles(4);
      end
    endtask

    virtual task body();
      int unsigned streams[$];
      while (streams.size() < stream_count) begin
        int unsigned s = $urandom_range(STREAMS - 1);
        bit seen = 0;
        foreach (streams[i]) seen |= streams[i] == s;
        if (!seen) streams.push_back(s);
      end
      enable_streams(streams);
      env.set_frame_limit(1024);
      env.reg_write(ADDR_TIMEOUT, 12000);
      env.source.idle_percent = 20;
      env.host.ar_gap_max = 3;

      reader_on = 1;
      fork
        reader(streams);
      join_none
      traffic(streams);
      env.settle();
      reader_on = 0;
      while (!reader_done) env.cycles(10);

      env.host.rready_percent  = 70;
      env.host.max_outstanding = 5;
      env.final_check(READ_RANDOM);
    endtask
  endclass

  // frame_limit: frames exactly full at FRAME_LIMIT 256 and 4096, records of 4 and 256 bytes
  class kz_test_frame_limit extends kz_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task phase(int unsigned limit, int unsigned lengths[int unsigned][$]);
      int unsigned round = 0;
      bit more = 1;
      env.set_frame_limit(limit);
      // streams interleave record by record
      while (more) begin
        more = 0;
        foreach (lengths[s]) begin
          if (round < lengths[s].size()) begin
            void'(good(s, lengths[s][round]));
            more = 1;
          end
        end
        round++;
      end
      env.close_all();

      // only limit closes happened before the flush, so the model gives every frame length
      foreach (lengths[s]) begin
        kz_uints_t   starts = kz_frame_plan::limit_starts(lengths[s], limit);
        int unsigned first_frame = env.sb.frame_lengths[s].size();
        env.check_stream(s, READ_RANDOM);
        tb_check_equal(env.sb.frame_lengths[s].size() - first_frame, starts.size(), $sformatf(
                       "stream %0d frames at FRAME_LIMIT %0d", s, limit));
        foreach (starts[f]) begin
          int unsigned stop = f + 1 < starts.size() ? starts[f+1] : lengths[s].size();
          int unsigned expected = 0;
          for (int r = starts[f]; r < stop; r++) expected += lengths[s][r];
          if (first_frame + f < env.sb.frame_lengths[s].size())
            tb_check_equal(env.sb.frame_lengths[s][first_frame+f], expected, $sformatf(
                           "stream %0d frame %0d raw length at FRAME_LIMIT %0d", s, f, limit));
        end
      end
    endtask

    function kz_uints_t repeated(int unsigned length, int unsigned count);
      kz_uints_t result;
      repeat (count) result.push_back(length);
      return result;
    endfunction

    virtual task body();
      int unsigned lengths[int unsigned][$];
      kz_uints_t   list;
      enable_streams('{1, 2, 3, 4, 5, 6, 7});

      // FRAME_LIMIT 256: one record of 256, 64 records of 4, mixed sums of exactly 256
      lengths[1] = repeated(256, 4);
      lengths[2] = repeated(4, 64 + 64 + 5);
      lengths[3] = '{100, 156, 200, 57, 252, 4, 255, 4, 128, 128};
      list.delete();
      repeat (12) list.push_back($urandom_range(4, 256));
      lengths[4] = list;
      phase(256, lengths);

      // FRAME_LIMIT 4096: 16 records of 256, 1,024 records of 4, a 4-byte record filling the frame
      lengths.delete();
      lengths[5] = repeated(256, 16 + 3);
      lengths[6] = repeated(4, 1024 + 1);
      list = repeated(256, 15);
      list.push_back(252);
      list.push_back(4);
      list.push_back(8);
      lengths[7] = list;
      phase(4096, lengths);

      // a limit between, random lengths
      lengths.delete();
      list.delete();
      repeat (24) list.push_back(random_length());
      lengths[1] = list;
      phase(1000, lengths);

      env.final_check();
    endtask
  endclass

  // timeout_flush: age timeout, flush of one stream and of all
  class kz_test_timeout_flush extends kz_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task expect_empty(int unsigned stream, bit [13:0] seq, string when);
      bit [63:0] entry;
      kz_read_burst burst = new(read_address(stream, seq, 0), 1);
      byte unsigned bytes[$];
      bit have[$];
      env.dir_entry(stream, seq, entry);
      tb_check(
          entry[2:0] == MODEL_EMPTY, $sformatf(
          "stream %0d frame %0d %s: entry state %0d, expected EMPTY", stream, seq, when, entry[2:0]
          ));
      env.host.read(burst);
      env.host.wait_burst(burst);
      env.check_burst(burst, 0, 0, bytes, have);
    endtask

    task expect_open(int unsigned stream, bit open, bit [13:0] next_seq, string when);
      bit [31:0] status;
      env.stream_status(stream, status);
      tb_check(status[0] == open, $sformatf(
               "stream %0d %s: OPEN %0b, expected %0b", stream, when, status[0], open));
      tb_check_equal(status[21:8], next_seq, $sformatf("stream %0d %s: NEXT_SEQ", stream, when));
      if (open)
        tb_check_equal(status[4:1], env.mode_shadow[stream][4:1], $sformatf(
                       "stream %0d %s: mode and window of the open frame", stream, when));
    endtask

    // Polls the entry until it commits; returns the cycle
    task wait_commit(input int unsigned stream, input bit [13:0] seq, input int unsigned limit,
                     output longint unsigned cycle);
      bit [63:0] entry;
      longint unsigned start = tb_cycle;
      forever begin
        env.dir_entry(stream, seq, entry);
        if (entry[2:0] == MODEL_HOT && entry[16:3] == seq) break;
        if (tb_cycle - start > limit) begin
          tb_fail($sformatf(
                  "stream %0d frame %0d not committed within %0d cycles", stream, seq, limit));
          break;
        end
      end
      cycle = tb_cycle;
    endtask

    virtual task body();
      int unsigned timeout = 2000;
      kz_axis_item first, second;
      longint unsigned commit_a, commit_b;
      enable_streams('{10, 11, 12, 13, 14});

      // age timeout, two streams opened in different epochs
      env.reg_write(ADDR_TIMEOUT, timeout);
      first = good(10, 40);
      env.wait_source_idle();
      env.cycles(timeout / 2 + 300);
      second = good(11, 60);
      env.wait_source_idle();
      expect_open(10, 1, 1, "before its timeout");
      expect_empty(10, 0, "before its timeout");
      wait_commit(10, 0, 4 * timeout, commit_a);
      wait_commit(11, 0, 4 * timeout, commit_b);
      tb_check(
          commit_a - first.last_cycle >= timeout && commit_a - first.last_cycle <=
               2 * timeout + CLOSE_SLACK + 200,
          $sformatf(
          "stream 10 committed %0d cycles after its record, outside %0d to %0d",
          commit_a - first.last_cycle,
          timeout,
          2 * timeout + CLOSE_SLACK + 200
          ));
      tb_check(
          commit_b - second.last_cycle >= timeout && commit_b - second.last_cycle <=
               2 * timeout + CLOSE_SLACK + 200,
          $sformatf(
          "stream 11 committed %0d cycles after its record, outside %0d to %0d",
          commit_b - second.last_cycle,
          timeout,
          2 * timeout + CLOSE_SLACK + 200
          ));
      tb_note($sformatf(
              "timeout %0d: commits %0d and %0d cycles after the records",
              timeout,
              commit_a - first.last_cycle,
              commit_b - second.last_cycle
              ));
      env.check_stream(10);
      env.check_stream(11);

      // records keep one frame open across epochs only until it ages out
      for (int i = 0; i < 6; i++) begin
        void'(good(10, $urandom_range(4, 100)));
        env.cycles(timeout / 2);
      end
      env.cycles(2 * timeout + CLOSE_SLACK + 200);
      expect_open(10, 0, 3, "after its frames aged out");
      env.check_stream(10);
      tb_check(env.sb.next_seq[10] == 3, $sformatf(
               "stream 10: %0d frames after records spaced by half the timeout, expected 3",
               env.sb.next_seq[10]
               ));

      // TIMEOUT 0 keeps frames open
      env.reg_write(ADDR_TIMEOUT, 0);
      env.cycles(2 * timeout);
      void'(good(12, 100));
      void'(good(13, 33));
      env.settle();
      env.cycles(3 * timeout);
      expect_open(12, 1, 1, "with TIMEOUT 0");
      expect_empty(12, 0, "with TIMEOUT 0");

      // flush of one stream
      env.flush_stream(12);
      wait_commit(12, 0, 2000, commit_a);
      expect_open(12, 0, 1, "after its flush");
      expect_open(13, 1, 1, "after another stream's flush");
      expect_empty(13, 0, "after another stream's flush");
      env.check_stream(12);

      // flush of all
      void'(good(14, 256));
      void'(good(12, 17));
      env.settle();
      env.flush_all();
      wait_commit(13, 0, 2000, commit_a);
      wait_commit(14, 0, 2000, commit_a);
      wait_commit(12, 1, 2000, commit_a);
      expect_open(12, 0, 2, "after flush-all");
      expect_open(13, 0, 1, "after flush-all");
      expect_open(14, 0, 1, "after flush-all");
      env.check_stream(13);

      // a flush with nothing open changes nothing
      env.flush_all();
      env.flush_stream(20);
      env.cycles(400);
      env.final_check();
    endtask
  endclass

  // overflow_backpressure and overflow_drop: the dispatching record waits for space that a flush
  // returns. Committed frames sit in the hot queue, so no pressure close frees the space first. The
  // cold port is held, so that migration frees no page: it can take at most 8 one-page frames with
  // their bursts waiting, and leaves the rest in the queue.
  class kz_test_overflow extends kz_test;
    bit drop_policy;

    function new(string name, kz_env env, bit drop_policy);
      super.new(name, env);
      this.drop_policy = drop_policy;
    endfunction

    virtual task body();
      int unsigned stalled = 30;
      int unsigned fillers = 10;
      int unsigned streams[$];
      kz_axis_item burst_items[$];
      bit [31:0] overflow, usage, status;
      int unsigned accepted_in_hold = 0;
      int unsigned chunks = 0;
      int unsigned held;

      for (int s = 0; s < 15; s++) streams.push_back(s);
      for (int f = 0; f < fillers; f++) streams.push_back(20 + f);
      streams.push_back(stalled);
      enable_streams(streams);
      env.cold.ready_percent = 0;

      // committed frames of one page
      for (int f = 0; f < fillers; f++) void'(good(20 + f, 100));
      env.settle();
      env.flush_all();
      env.settle();

      // 14 open frames of 4,072 bytes (17 pages each) and one of 1,636 (7 pages): 255 pages held,
      // and each frame returns one page when it commits
      for (int s = 0; s < 15; s++) begin
        repeat (s < 14 ? 15 : 6) void'(good(s, 256));
        void'(good(s, s < 14 ? 232 : 100));
      end
      env.settle();
      held = fillers + 14 * kz_frame_plan::reserve_pages(28 + 4072) +
          kz_frame_plan::reserve_pages(28 + 1636);
      env.reg_read(ADDR_HOT_USAGE, usage);
      tb_check_equal(usage[8:0] + usage[24:16], held, "HOT_USAGE used plus reserved, filled");

      // the first record needs two pages with one free; the rest pile up behind it. The policy is
      // set only now, because the filling traffic outruns the frame builder.
      env.reg_write(ADDR_CTRL, drop_policy);
      env.source.clear_stats();
      burst_items.push_back(good(stalled, 232));
      for (int i = 0; i < 40; i++) burst_items.push_back(good(stalled, $urandom_range(64, 96)));
      if (drop_policy) env.sb.lenient[stalled] = 1;
      env.cycles(8000);

      foreach (burst_items[i]) begin
        accepted_in_hold += burst_items[i].done;
        if (burst_items[i].done) chunks += ceil_div(burst_items[i].data.size(), CHUNK_BYTES);
      end
      if (env.source.current != null) chunks += ceil_div(4 * env.source.beat, CHUNK_BYTES);
      env.counter(CNT_DROP_OVERFLOW, overflow);
      tb_note($sformatf(
              "%s: %0d of %0d records taken while stalled, DROP_OVERFLOW %0d, %s %0d",
              name,
              accepted_in_hold,
              burst_items.size(),
              overflow,
              "longest TREADY stall in cycles",
              env.source.max_stall_run
              ));
      if (drop_policy) begin
        tb_check(accepted_in_hold == burst_items.size(),
                 "drop oldest: the port stopped taking records while older ones could be dropped");
        tb_check(overflow != 0, "drop oldest: nothing dropped with dispatch stalled");
      end else begin
        tb_check(accepted_in_hold < burst_items.size(),
                 "backpressure: the port kept taking records with dispatch stalled");
        tb_check(env.source.max_stall_run >= 4000, "backpressure: TREADY did not stay low");
        // Up to two beats wait in the port's input register. They can belong to two records, so
        // each can start a chunk of its own.
        tb_check(chunks >= BUFFER_CHUNKS && chunks <= BUFFER_CHUNKS + 2, $sformatf(
                 "backpressure: %0d chunks held when TREADY fell, expected %0d to two more",
                 chunks,
                 BUFFER_CHUNKS
                 ));
        tb_check_equal(overflow, 0, "backpressure: DROP_OVERFLOW");
        env.stream_status(stalled, status);
        tb_check(!status[0], "backpressure: the waiting record opened a frame");
      end

      // every open frame returns a page on commit, so the waiting records proceed
      env.cold.ready_percent = 100;
      env.flush_all();
      env.wait_source_idle();
      env.settle();

      // the newest record is never dropped
      env.close_all();
      env.check_stream(stalled);
      tb_check(env.sb.next_record[stalled] == env.sb.expected[stalled].size(),
               "the newest records of the stalled stream are missing");
      env.final_check(READ_SEQUENTIAL);
    endtask
  endclass

  // malformed: records dropped at arrival and at dispatch, with counts
  class kz_test_malformed extends kz_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    function void bad_keep(int unsigned stream, int unsigned length, int unsigned beat,
                           bit [3:0] keep);
      kz_axis_item item = kz_axis_item::from_record(
          make_record(stream, length), EXPECT_DROP_FORMAT
      );
      item.keep[beat] = keep;
      env.source.send(item);
    endfunction

    function void partial(int unsigned stream, int unsigned beats);
      kz_axis_item item = kz_axis_item::from_record(
          make_record(stream, 4 * beats), EXPECT_DROP_TID
      );
      item.partial = 1;
      env.source.send(item);
    endfunction

    task check_status_mode(int unsigned stream, bit open, bit [1:0] mode, bit [1:0] window);
      bit [31:0] status;
      env.stream_status(stream, status);
      tb_check(status[0] == open && status[2:1] == mode && status[4:3] == window, $sformatf(
               "stream %0d status 0x%08h, expected open %0b mode %0d window %0d",
               stream,
               status,
               open,
               mode,
               window
               ));
    endtask

    virtual task body();
      env.set_mode(1, 1, MODEL_RAW, 2);
      env.set_mode(2, 1, MODEL_RAW, 0);
      env.set_mode(4, 1, MODEL_LZSS, 2);
      env.set_mode(6, 1, MODEL_TS, 1);
      env.set_mode(8, 1, MODEL_TS_LZSS, 2);
      env.source.idle_percent = 10;

      // arrival checks
      void'(good(1, 4));
      void'(good(1, 256));
      bad_keep(1, 12, 1, 4'b0111);
      bad_keep(1, 12, 0, 4'b1110);
      bad_keep(2, 9, 2, 4'b0101);
      bad_keep(2, 10, 2, 4'b0110);
      bad_keep(2, 8, 1, 4'b0000);
      bad_keep(1, 16, 3, 4'b1000);
      void'(dropped(1, 257, EXPECT_DROP_FORMAT));
      void'(dropped(2, 300, EXPECT_DROP_FORMAT));
      void'(dropped(1, 1024, EXPECT_DROP_FORMAT));
      void'(dropped(2, 1, EXPECT_DROP_FORMAT));
      void'(dropped(2, 2, EXPECT_DROP_FORMAT));
      void'(dropped(1, 3, EXPECT_DROP_FORMAT));
      void'(good(2, 77));

      // TID change before TLAST
      partial(1, 2);
      void'(good(2, 20));
      partial(2, 1);
      void'(good(1, 33));
      partial(1, 63);
      void'(dropped(3, 40, EXPECT_DROP_DISABLED));
      partial(2, 3);
      bad_keep(1, 12, 2, 4'b0010);

      // disabled stream, and a time-series frame that takes only records of 8 bytes
      void'(dropped(3, 64, EXPECT_DROP_DISABLED));
      void'(good(4, 64));
      void'(good(6, 8));
      void'(dropped(6, 12, EXPECT_DROP_MODE));
      void'(good(8, 8));
      void'(good(1, 200));
      env.settle();
      check_status_mode(1, 1, MODEL_RAW, 2);

      // a mode change applies at the next frame: the open RAW frame still takes a 100-byte record
      env.set_mode(1, 1, MODEL_TS, 1);
      env.set_mode(2, 1, MODEL_RAW, 1);
      void'(good(1, 100));
      void'(good(2, 50));
      env.settle();
      check_status_mode(1, 1, MODEL_RAW, 2);
      check_status_mode(2, 1, MODEL_RAW, 0);
      env.flush_stream(1);
      env.flush_stream(2);
      env.settle();
      env.cycles(400);
      void'(dropped(1, 100, EXPECT_DROP_MODE));
      check_status_mode(1, 0, MODEL_RAW, 2);
      void'(good(1, 8));
      void'(good(2, 60));
      env.settle();
      check_status_mode(1, 1, MODEL_TS, 1);
      check_status_mode(2, 1, MODEL_RAW, 1);

      // back to RAW: the next frame takes the next sequence, dropped records opened none
      env.flush_stream(1);
      env.settle();
      env.cycles(400);
      env.set_mode(1, 1, MODEL_RAW, 0);
      void'(good(1, 90));
      env.settle();
      check_status_mode(1, 1, MODEL_RAW, 0);
      begin
        bit [31:0] status;
        env.stream_status(1, status);
        tb_check_equal(status[21:8], 3, "stream 1 NEXT_SEQ after dropped records");
      end

      // a stream disabled with no frame open
      env.flush_stream(2);
      env.settle();
      env.cycles(400);
      env.set_mode(2, 0, MODEL_RAW, 1);
      void'(dropped(2, 70, EXPECT_DROP_DISABLED));

      env.final_check();
    endtask
  endclass

  // read_errors: every SLVERR rule of the read slave and the rejected writes
  class kz_test_read_errors extends kz_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task run_burst(kz_read_burst burst, bit hit, int unsigned raw_len, ref byte unsigned bytes[$],
                   ref bit have[$]);
      env.host.read(burst);
      env.host.wait_burst(burst);
      env.check_burst(burst, hit, raw_len, bytes, have, 1);
    endtask

    virtual task body();
      int unsigned stream = 7;
      byte unsigned frame0[$], frame1[$];
      bit have[$];
      bit [63:0] entry;
      kz_read_burst burst;
      kz_write_burst writes[$];
      int unsigned raw0 = 0, raw1 = 0;
      kz_axis_item items[$];
      int unsigned full = 9;
      kz_axis_item full_items[$];
      byte unsigned frame_full[$];

      enable_streams('{stream, full});
      for (int i = 0; i < 10; i++) items.push_back(good(stream, 100));
      for (int i = 0; i < 16; i++) full_items.push_back(good(full, 256));
      env.settle();
      env.flush_stream(stream);
      env.flush_stream(full);
      env.settle();
      env.cycles(400);
      items.push_back(good(stream, 37));
      env.settle();
      env.flush_stream(stream);
      env.cycles(600);
      foreach (items[i]) begin
        if (i < 10) frame0 = {frame0, items[i].data};
        else frame1 = {frame1, items[i].data};
      end
      raw0 = frame0.size();
      raw1 = frame1.size();
      for (int i = 0; i < 4096; i++) have.push_back(1);
      while (frame0.size() < 4096) frame0.push_back(0);
      while (frame1.size() < 4096) frame1.push_back(0);
      env.dir_entry(stream, 1, entry);
      tb_check(entry[2:0] == MODEL_HOT, "frame 1 of stream 7 is not committed");

      // wrong sequence, EMPTY entry
      run_burst(kz_read_burst::make(read_address(stream, 5, 0), 3), 0, 0, frame0, have);
      run_burst(kz_read_burst::make(read_address(stream, 16, 0), 3), 0, 0, frame0, have);
      run_burst(kz_read_burst::make(read_address(stream, 17, 8), 0), 0, 0, frame1, have);
      run_burst(kz_read_burst::make(read_address(8, 0, 0), 7), 0, 0, frame0, have);
      run_burst(kz_read_burst::make(read_address(stream, 2, 0), 0), 0, 0, frame0, have);

      // past the end and straddling the end
      run_burst(kz_read_burst::make(read_address(stream, 0, raw0), 3), 1, raw0, frame0, have);
      run_burst(kz_read_burst::make(read_address(stream, 0, 2000), 15), 1, raw0, frame0, have);
      run_burst(kz_read_burst::make(read_address(stream, 0, raw0 - 4), 1), 1, raw0, frame0, have);
      run_burst(kz_read_burst::make(read_address(stream, 0, raw0 - 2), 1), 1, raw0, frame0, have);
      run_burst(kz_read_burst::make(read_address(stream, 0, raw0 - 3), 1, 1), 1, raw0, frame0,
                have);
      run_burst(kz_read_burst::make(read_address(stream, 1, 32), 1), 1, raw1, frame1, have);
      run_burst(kz_read_burst::make(read_address(stream, 1, 35), 2, 0), 1, raw1, frame1, have);
      run_burst(kz_read_burst::make(read_address(stream, 1, 34), 1, 1), 1, raw1, frame1, have);
      run_burst(kz_read_burst::make(read_address(stream, 1, 4092), 0), 1, raw1, frame1, have);

      // narrow and unaligned
      for (int size = 0; size < 3; size++)
        for (int start = 0; start < 8; start++)
          run_burst(kz_read_burst::make(
                    read_address(stream, 0, 500 + start), 8'($urandom_range(9)), 3'(size)), 1, raw0,
                    frame0, have);
      for (int start = 0; start < 4; start++)
        run_burst(kz_read_burst::make(read_address(stream, 1, start), 8, 2), 1, raw1, frame1, have);

      // INCR bursts across the 4 KiB window of a full frame: the bytes past 4,095 are beyond the end
      foreach (full_items[i]) frame_full = {frame_full, full_items[i].data};
      run_burst(kz_read_burst::make(read_address(full, 0, 4088), 3), 1, 4096, frame_full, have);
      run_burst(kz_read_burst::make(read_address(full, 0, 4094), 3, 0), 1, 4096, frame_full, have);
      run_burst(kz_read_burst::make(read_address(full, 0, 4093), 1, 2), 1, 4096, frame_full, have);
      run_burst(kz_read_burst::make(read_address(full, 0, 4000), 31), 1, 4096, frame_full, have);

      // FIXED, WRAP, reserved type, ARSIZE 3 and more
      run_burst(kz_read_burst::make(read_address(stream, 0, 0), 3, 2, BURST_FIXED), 1, raw0, frame0,
                have);
      run_burst(kz_read_burst::make(read_address(stream, 0, 16), 7, 2, BURST_WRAP), 1, raw0, frame0,
                have);
      run_burst(kz_read_burst::make(read_address(stream, 0, 8), 1, 1, BURST_WRAP), 1, raw0, frame0,
                have);
      run_burst(kz_read_burst::make(read_address(stream, 0, 0), 3, 3), 1, raw0, frame0, have);
      run_burst(kz_read_burst::make(read_address(stream, 0, 0), 0, 5), 1, raw0, frame0, have);
      run_burst(kz_read_burst::make(read_address(stream, 0, 0), 2, 2, 2'b11), 1, raw0, frame0,
                have);

      // several outstanding with mixed outcomes and R backpressure
      env.host.rready_percent  = 40;
      env.host.max_outstanding = 6;
      begin
        kz_read_burst mixed[$];
        bit hits[$];
        for (int i = 0; i < 24; i++) begin
          int unsigned kind = $urandom_range(3);
          int unsigned offset = $urandom_range(0, raw0 + 40);
          bit [13:0] seq = kind == 0 ? 14'd9 : 14'd0;
          mixed.push_back(kz_read_burst::make(
                          read_address(
                              stream, seq, offset & ~3
                          ),
                          8'($urandom_range(
                              15
                          )),
                          2,
                          kind == 3 ? BURST_FIXED : BURST_INCR
                          ));
          hits.push_back(seq == 0);
        end
        env.issue_and_wait(mixed);
        foreach (mixed[i]) env.check_burst(mixed[i], hits[i], raw0, frame0, have, 1);
      end
      env.host.rready_percent = 100;

      // writes: every W beat taken, then SLVERR with the AW's ID
      env.host.w_idle_percent = 40;
      env.host.bready_percent = 50;
      for (int i = 0; i < 6; i++) begin
        kz_write_burst write = new(read_address(stream, 0, 64 * i), 8'(i == 5 ? 255 : 3 * i));
        writes.push_back(write);
        env.host.write(write);
      end
      foreach (writes[i]) while (!writes[i].done) env.cycles(1);
      foreach (writes[i])
        tb_check(
            writes[i].b_cycle > writes[i].w_last_cycle, $sformatf(
            "write %0d: B at cycle %0d, last W at %0d", i, writes[i].b_cycle, writes[i].w_last_cycle
            ));

      // one burst over the whole frame
      burst = new(read_address(stream, 0, 0), 8'(raw0 / 4 - 1));
      run_burst(burst, 1, raw0, frame0, have);
      env.final_check(READ_SEQUENTIAL);
    endtask
  endclass

  // read_race: reads of committed frames while their stream commits more. A burst whose lookup
  // finds its frame pins the entry until its last beat, so bursts are held with RREADY low while
  // the stream commits, and the pinned entries must not change. A lookup that misses pins nothing,
  // so a commit into the entry of a missed burst goes ahead.
  // A commit into a pinned entry cannot be reached on the RAW path: a frame opens only into an
  // EMPTY or COLD entry, a HOT entry goes COLD only by migration, and a lookup of an EMPTY entry
  // pins nothing. The rest of this race needs migration and waits for it: the ring of 16 entries
  // coming back to a pinned frame, the free and eviction of a pinned frame, and a sequential burst
  // that resumes in a page freed by migration.
  class kz_test_read_race extends kz_test;
    int unsigned stream = 10;
    int unsigned frames = 14;
    int unsigned held_cycles = 6000;
    bit writer_done;

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task writer(kz_axis_item items[$]);
      foreach (items[i]) begin
        env.source.send(items[i]);
        while (!env.source.idle()) env.cycles(1);
        env.cycles($urandom_range(0, 300));
      end
      writer_done = 1;
    endtask

    task send_range(kz_axis_item items[$], int unsigned first, int unsigned last);
      for (int i = first; i <= last; i++) env.source.send(items[i]);
    endtask

    // Polls until the frame is committed; says whether it was within the limit
    task wait_hot(input bit [13:0] seq, input int unsigned limit, output bit hot);
      bit [63:0] entry;
      longint unsigned start = tb_cycle;
      do begin
        env.dir_entry(stream, seq, entry);
        hot = entry[2:0] == MODEL_HOT && entry[16:3] == seq;
      end while (!hot && tb_cycle - start < limit);
    endtask

    task wait_rvalid(string what);
      longint unsigned start = tb_cycle;
      while (!env.host.rvalid_seen && tb_cycle - start < 5000) env.cycles(1);
      tb_check(env.host.rvalid_seen, $sformatf("no RVALID for %s within 5000 cycles", what));
    endtask

    virtual task body();
      byte unsigned content[$][$];
      bit committed[$];
      kz_axis_item items[$];
      kz_axis_item later[$];
      kz_read_burst missed;
      kz_read_burst pinned[$];
      bit [63:0] held_entry[4];
      bit [63:0] entry;
      bit have[$];
      bit hot;
      byte unsigned none[$];
      int unsigned round = 0;
      longint unsigned start;

      enable_streams('{stream});
      env.set_frame_limit(512);
      for (int i = 0; i < 4096; i++) have.push_back(1);

      // four records of 128 bytes fill a frame exactly, so frame f holds records 4f to 4f+3
      for (int f = 0; f < frames; f++) begin
        byte unsigned bytes[$];
        for (int r = 0; r < 4; r++) begin
          kz_axis_item item = kz_axis_item::from_record(make_record(stream, 128));
          bytes = {bytes, item.data};
          items.push_back(item);
        end
        while (bytes.size() < 4096) bytes.push_back(0);
        content.push_back(bytes);
        committed.push_back(0);
      end
      items.push_back(kz_axis_item::from_record(make_record(stream, 4)));

      // frames 0 and 1 committed, frame 2 open
      send_range(items, 0, 8);
      wait_hot(1, 20000, hot);
      tb_check(hot, "frame 1 not committed");

      // a missed lookup pins nothing: frame 3 commits while its burst is held
      env.host.rready_hold = 1;
      missed = new(read_address(stream, 3, 0), 31);
      env.host.read(missed);
      wait_rvalid("a burst of a frame not yet open");
      send_range(items, 9, 16);
      wait_hot(3, 20000, hot);
      tb_check(hot, "frame 3 not committed while a burst whose lookup missed was held");
      tb_check(!missed.done, "the held burst ended with RREADY low");
      env.host.rready_hold = 0;
      env.host.wait_burst(missed);
      env.check_burst(missed, 0, 0, none, have);

      // bursts of frames 0 to 3 held, the first two pinned, while frames 4 to 9 commit
      env.host.rready_hold = 1;
      for (int f = 0; f < 4; f++) begin
        env.dir_entry(stream, f, held_entry[f]);
        tb_check(
            held_entry[f][2:0] == MODEL_HOT && held_entry[f][16:3] == f && held_entry[f][29:17] == 512,
            $sformatf("frame %0d entry 0x%016h before the held bursts", f, held_entry[f]));
        pinned.push_back(kz_read_burst::make(read_address(stream, f, 4 * f), 8'(127 - f)));
        env.host.read(pinned[f]);
      end
      wait_rvalid("a burst of a committed frame");
      send_range(items, 17, 40);
      start = tb_cycle;
      while (tb_cycle - start < held_cycles) begin
        for (int f = 0; f < 4; f++) begin
          env.dir_entry(stream, f, entry);
          if (entry != held_entry[f]) begin
            tb_fail($sformatf(
                    "frame %0d entry changed from 0x%016h to 0x%016h during its held burst",
                    f,
                    held_entry[f],
                    entry
                    ));
            held_entry[f] = entry;
          end
        end
        env.cycles(100);
      end
      foreach (pinned[f])
        tb_check(!pinned[f].done, $sformatf("burst %0d ended with RREADY low", f));
      tb_check(env.source.idle(), "records held back while bursts were pinned");
      for (int f = 4; f < 10; f++) begin
        env.dir_entry(stream, f, entry);
        tb_check(
            entry[2:0] == MODEL_HOT && entry[16:3] == f, $sformatf(
            "frame %0d entry 0x%016h after %0d cycles with bursts pinned", f, entry, held_cycles));
      end
      env.host.rready_hold = 0;
      foreach (pinned[f]) begin
        byte unsigned frame_bytes[$] = content[f];
        env.host.wait_burst(pinned[f]);
        env.check_burst(pinned[f], 1, 512, frame_bytes, have, 1);
        env.dir_entry(stream, f, entry);
        tb_check_equal(entry, held_entry[f], $sformatf("frame %0d entry after its burst", f));
        committed[f] = 1;
      end

      // random bursts, slowed by RREADY, while the rest commits: a burst sees all of its frame or
      // none of it
      for (int i = 41; i < items.size(); i++) later.push_back(items[i]);
      writer_done = 0;
      fork
        writer(later);
      join_none
      env.host.max_outstanding = 4;
      while (!writer_done || round < 40) begin
        kz_read_burst bursts[$];
        bit known_hit[$];
        env.host.rready_percent = $urandom_range(5, 60);
        for (int i = 0; i < 4; i++) begin
          int unsigned f = $urandom_range(frames - 1);
          int unsigned offset = 4 * $urandom_range(0, 127);
          bursts.push_back(
              kz_read_burst::make(
              read_address(stream, f, offset), 8'($urandom_range(0, (512 - offset) / 4 - 1))));
          known_hit.push_back(committed[f]);
        end
        env.issue_and_wait(bursts);
        foreach (bursts[i]) begin
          int unsigned f = bursts[i].addr[25:12];
          bit hit = bursts[i].resp[0] == RESP_OKAY;
          byte unsigned frame_bytes[$] = content[f];
          if (known_hit[i] && !hit)
            tb_fail($sformatf("%s missed a frame already committed", bursts[i].to_string()));
          env.check_burst(bursts[i], hit, 512, frame_bytes, have, 1);
          if (hit) committed[f] = 1;
        end
        if (round % 4 == 0) begin
          int unsigned f = $urandom_range(frames - 1);
          env.dir_entry(stream, f, entry);
          if (entry[2:0] == MODEL_HOT && entry[16:3] == f) committed[f] = 1;
        end
        round++;
      end
      env.host.rready_percent = 100;
      env.final_check(READ_SEQUENTIAL);
    endtask
  endclass

  // slots_rollover: a stream's 16 slots roll over while it is read (needs migration)
  class kz_test_slots_rollover extends kz_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned stream = 11;
      int unsigned frames = 20;
      enable_streams('{stream});
      env.set_frame_limit(256);
      for (int f = 0; f < frames; f++) void'(good(stream, 256, $urandom_range(0, 200)));
      void'(good(stream, 4));

      // read each frame as soon as it commits; frame 16 needs frame 0's entry to go COLD
      for (int f = 0; f < frames; f++) begin
        longint unsigned start = tb_cycle;
        bit [63:0] entry;
        forever begin
          env.dir_entry(stream, f, entry);
          if (entry[2:0] == MODEL_HOT && entry[16:3] == f) break;
          if (tb_cycle - start > 30000) break;
          env.cycles(50);
        end
        if (entry[2:0] != MODEL_HOT || entry[16:3] != f) begin
          tb_fail($sformatf("stream %0d frame %0d never committed (entry 0x%016h)", stream, f, entry
                  ));
          return;
        end
        env.check_stream(stream, READ_RANDOM, 1);
      end
      env.final_check();
    endtask
  endclass

  // pressure: every page held by open frames, a waiting record, a pressure close, and illegal writes
  class kz_test_pressure extends kz_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task register_ranges();
      // FRAME_LIMIT
      env.illegal_write(ADDR_FRAME_LIMIT, 255);
      env.illegal_write(ADDR_FRAME_LIMIT, 4097);
      env.illegal_write(ADDR_FRAME_LIMIT, 0);
      env.illegal_write(ADDR_FRAME_LIMIT, 13'h1FFF);
      env.legal_write(ADDR_FRAME_LIMIT, 256, 32'h1FFF);
      env.legal_write(ADDR_FRAME_LIMIT, 4096, 32'h1FFF);

      // HOT_WM, both fields together
      env.illegal_write(ADDR_HOT_WM, {7'b0, 9'd160, 7'b0, 9'd0});
      env.illegal_write(ADDR_HOT_WM, {7'b0, 9'd100, 7'b0, 9'd100});
      env.illegal_write(ADDR_HOT_WM, {7'b0, 9'd191, 7'b0, 9'd96});
      env.illegal_write(ADDR_HOT_WM, {7'b0, 9'd50, 7'b0, 9'd60});
      env.legal_write(ADDR_HOT_WM, {7'b0, 9'd190, 7'b0, 9'd1}, 32'h01FF_01FF);
      env.legal_write(ADDR_HOT_WM, {7'b0, 9'd160, 7'b0, 9'd96}, 32'h01FF_01FF);

      // COLD_BLOCKS
      env.illegal_write(ADDR_COLD_BLOCKS, 19);
      env.illegal_write(ADDR_COLD_BLOCKS, 0);
      env.illegal_write(ADDR_COLD_BLOCKS, 25'd16777217);
      env.legal_write(ADDR_COLD_BLOCKS, 16777216, 32'h1FF_FFFF);
      env.legal_write(ADDR_COLD_BLOCKS, 20, 32'h1FF_FFFF);

      // window code 3, Q_POLICY 3, CMD ops 0, 5 to 7
      env.illegal_write(ADDR_MODE + 12'(4 * 40), 32'h19);
      env.illegal_write(ADDR_CTRL, 32'h6);
      env.illegal_write(ADDR_CMD, 32'h0);
      env.illegal_write(ADDR_CMD, 32'h5);
      env.illegal_write(ADDR_CMD, 32'h7);

      env.reg_write(ADDR_IRQ_STATUS, IRQ_ALL);
    endtask

    virtual task body();
      int unsigned streams[$];
      int unsigned full_streams = 15;
      int unsigned waiting = 15;
      bit [31:0] usage, committed, status;
      kz_axis_item late[$];
      int unsigned reserved_expected;

      register_ranges();
      for (int s = 0; s <= waiting; s++) streams.push_back(s);
      enable_streams(streams);
      env.set_frame_limit(4096);

      // 15 frames of 4,072 bytes: 17 pages reserved each, 16 used at commit
      for (int s = 0; s < full_streams; s++) begin
        repeat (15) void'(good(s, 256));
        void'(good(s, 232));
      end
      env.settle();
      reserved_expected = full_streams * kz_frame_plan::reserve_pages(28 + 4072);
      env.reg_read(ADDR_HOT_USAGE, usage);
      tb_check_equal(usage[8:0] + usage[24:16], reserved_expected,
                     "HOT_USAGE used plus reserved with 15 open frames");
      env.counter(CNT_FRAMES_COMMITTED, committed);
      tb_check_equal(committed, 0, "frames committed before the waiting record");

      // a record of a new stream needs two pages with one free: exactly one pressure close
      late.push_back(good(waiting, 232));
      late.push_back(good(waiting, 232));
      env.settle();
      env.cycles(2000);
      env.counter(CNT_FRAMES_COMMITTED, committed);
      tb_check_equal(committed, 1, "frames closed by pressure");
      env.stream_status(waiting, status);
      tb_check(status[0] == 1, "the waiting records never opened their frame");
      // an urgent migration may already have freed the closed frame's pages
      env.census();
      env.reg_read(ADDR_HOT_USAGE, usage);
      tb_check_equal(usage[8:0] + usage[24:16], (full_streams - 1) * kz_frame_plan::reserve_pages(
                     28 + 4072) + kz_tier_entry_model::pages_for(4072
                     ) + kz_frame_plan::reserve_pages(28 + 2 * 232) - env.sb.census_freed_pages,
                     "HOT_USAGE used plus reserved after the pressure close");
      env.final_check(READ_SEQUENTIAL);
    endtask
  endclass

  // register_map: unmapped offsets, read-only registers, unlisted fields and unaligned addresses
  class kz_test_register_map extends kz_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      bit [11:0] unmapped[$] = '{12'h02C, 12'h038, 12'h04C, 12'h07C, 12'h300, 12'hFFC};
      bit [31:0] value;
      foreach (unmapped[i]) begin
        env.reg_read(unmapped[i], value, 1);
        tb_check_equal(value, 0, $sformatf("read of unmapped offset 0x%03h", unmapped[i]));
        env.reg_write(unmapped[i], 32'hFFFF_FFFF, 1);
      end
      env.reg_write(ADDR_ID, 0);
      env.reg_read(ADDR_ID, value);
      tb_check_equal(value, ID_VALUE, "ID after a write");
      env.reg_write(ADDR_HOT_USAGE, 32'hFFFF_FFFF);
      env.reg_read(ADDR_HOT_USAGE, value);
      tb_check_equal(value, 0, "HOT_USAGE after a write");
      env.reg_write(ADDR_CTRL, 32'hFFFF_FFF9);
      env.reg_read(ADDR_CTRL, value);
      tb_check_equal(value, 1, "CTRL reads its fields only");
      env.reg_write(ADDR_CTRL, 0);
      env.reg_write(ADDR_TIMEOUT, 32'hFFFF_FFFF);
      env.reg_read(ADDR_TIMEOUT, value);
      tb_check_equal(value, 32'hFFFF_FFFF, "TIMEOUT holds 32 bits");
      env.reg_write(ADDR_TIMEOUT, 0);
      env.reg_write(ADDR_MODE + 12'(4 * 5), 32'hFFFF_FFE7);
      env.reg_read(ADDR_MODE + 12'(4 * 5), value);
      tb_check_equal(value, 32'h7, "MODE reads its fields only");
      env.reg_write(ADDR_MODE + 12'(4 * 5), 32'h10);

      // accesses that are not word-aligned are refused
      env.reg_write(ADDR_TIMEOUT, 77);
      for (int low = 1; low < 4; low++) begin
        env.reg_read(ADDR_ID | 12'(low), value, 1);
        tb_check_equal(value, 0, $sformatf("ID read at byte offset %0d", low));
        env.reg_write(ADDR_TIMEOUT | 12'(low), 32'(100 * low), 1);
        env.reg_read(ADDR_TIMEOUT, value);
        tb_check_equal(value, 77, $sformatf("TIMEOUT after a write at byte offset %0d", low));
      end
      env.reg_write(ADDR_TIMEOUT, 0);
      env.final_check();
    endtask
  endclass

  // dispatch_drop: a record that does not fit closes the open frame even when dispatch then drops
  // it, and a dropped record opens no frame
  class kz_test_dispatch_drop extends kz_test;
    // frame plan of each stream, with the drops at dispatch
    bit plan_open[STREAMS];
    int unsigned plan_bytes[STREAMS];
    bit [1:0] plan_mode[STREAMS];  // mode of the open frame
    int unsigned plan_frames[STREAMS][$];  // raw lengths of the closed frames

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    // Sends a record with the fate that the plan gives it under the MODE in force. MODE is written
    // only while the stream has nothing buffered, so the plan sees the value that dispatch sees.
    function bit length_fits(bit [1:0] mode, int unsigned length);
      return (mode != MODEL_TS && mode != MODEL_TS_LZSS) || length == MODEL_TS_RECORD;
    endfunction

    function kz_axis_item planned(int unsigned stream, int unsigned length);
      bit [31:0] mode = env.mode_shadow[stream];
      kz_expect_e fate = EXPECT_PASS;
      if (!plan_open[stream] || plan_bytes[stream] + length > env.frame_limit) begin
        if (plan_open[stream]) plan_frames[stream].push_back(plan_bytes[stream]);
        plan_open[stream] = 0;
        if (!mode[0]) fate = EXPECT_DROP_DISABLED;
        else if (!length_fits(mode[2:1], length)) fate = EXPECT_DROP_MODE;
        else begin
          plan_open[stream]  = 1;
          plan_bytes[stream] = 0;
          plan_mode[stream]  = mode[2:1];
        end
      end else if (!length_fits(plan_mode[stream], length)) begin
        fate = EXPECT_DROP_MODE;
      end
      if (fate != EXPECT_PASS) return dropped(stream, length, fate);
      plan_bytes[stream] += length;
      return good(stream, length);
    endfunction

    // A flush with nothing buffered for the stream
    task plan_flush(int unsigned stream);
      env.flush_stream(stream);
      env.settle();
      if (plan_open[stream]) plan_frames[stream].push_back(plan_bytes[stream]);
      plan_open[stream] = 0;
    endtask

    task expect_stream(int unsigned stream, string when);
      bit [31:0] status;
      bit [63:0] entry;
      int unsigned closed[$] = plan_frames[stream];
      bit [13:0] next_seq = 14'(closed.size() + plan_open[stream]);
      env.stream_status(stream, status);
      tb_check(status[0] == plan_open[stream] && status[21:8] == next_seq, $sformatf(
               "stream %0d %s: OPEN %0b NEXT_SEQ %0d, expected %0b and %0d",
               stream,
               when,
               status[0],
               status[21:8],
               plan_open[stream],
               next_seq
               ));
      foreach (closed[f]) begin
        env.dir_entry(stream, f, entry);
        tb_check(entry[2:0] == MODEL_HOT && entry[16:3] == f && entry[29:17] == closed[f],
                 $sformatf(
                 "stream %0d %s: entry of frame %0d 0x%016h, expected HOT with %0d bytes",
                 stream,
                 when,
                 f,
                 entry,
                 closed[f]
                 ));
      end

      // the open frame, or the next one, is not in the table yet
      env.dir_entry(stream, closed.size(), entry);
      tb_check(entry[2:0] == MODEL_EMPTY, $sformatf(
               "stream %0d %s: entry of frame %0d 0x%016h, expected EMPTY",
               stream,
               when,
               closed.size(),
               entry
               ));
    endtask

    task expect_counter(kz_counter_e index, int unsigned expected, string when);
      bit [31:0] value;
      env.counter(index, value);
      tb_check_equal(value, expected, $sformatf("%s %s", index.name(), when));
    endtask

    // Frames read back against the plan
    function void compare_plan(int unsigned stream);
      int unsigned expected[$] = plan_frames[stream];
      if (plan_open[stream]) expected.push_back(plan_bytes[stream]);
      tb_check_equal(env.sb.frame_lengths[stream].size(), expected.size(), $sformatf(
                     "stream %0d frames read back against the plan", stream));
      foreach (expected[f])
      if (f < env.sb.frame_lengths[stream].size())
        tb_check_equal(env.sb.frame_lengths[stream][f], expected[f], $sformatf(
                       "stream %0d frame %0d raw length against the plan", stream, f));
    endfunction

    virtual task body();
      int unsigned stream = 9;
      int unsigned mixed = 33;
      int unsigned count;

      env.set_frame_limit(512);
      env.set_mode(stream, 1, MODEL_RAW, 2);
      void'(planned(stream, 200));
      void'(planned(stream, 200));
      env.settle();
      expect_stream(stream, "with 400 bytes open");

      // a record that fits enters the open frame, whose mode was fixed at open
      env.set_mode(stream, 0, MODEL_RAW, 2);
      void'(planned(stream, 100));
      env.settle();
      expect_stream(stream, "after a record that fits, with the stream disabled");

      // one that does not fit closes the frame, then is dropped and opens nothing
      void'(planned(stream, 100));
      env.settle();
      expect_stream(stream, "after a disabled record that does not fit");
      expect_counter(CNT_FRAMES_COMMITTED, 1, "after the close by a dropped record");
      expect_counter(CNT_DROP_DISABLED, 1, "after the close by a dropped record");

      // with no frame open, records of the wrong size for TS are dropped and open nothing
      env.set_mode(stream, 1, MODEL_TS, 2);
      void'(planned(stream, 100));
      void'(planned(stream, 12));
      env.settle();
      expect_stream(stream, "after TS records of the wrong size with no frame open");
      expect_counter(CNT_DROP_MODE, 2, "after TS records of the wrong size with no frame open");

      // LZSS takes them and opens the next frame
      env.set_mode(stream, 1, MODEL_LZSS, 2);
      void'(planned(stream, 100));
      void'(planned(stream, 12));
      env.settle();
      expect_stream(stream, "after LZSS records");
      plan_flush(stream);

      // back to RAW: the next frame takes the next sequence and is filled exactly
      env.set_mode(stream, 1, MODEL_RAW, 1);
      void'(planned(stream, 256));
      void'(planned(stream, 256));
      env.settle();
      expect_stream(stream, "with a full frame open");

      // a full frame is closed by any record, here one dropped for its mode
      env.set_mode(stream, 1, MODEL_TS, 0);
      void'(planned(stream, 4));
      env.settle();
      expect_stream(stream, "after a TS record closed the full frame");
      expect_counter(CNT_FRAMES_COMMITTED, 3, "after the second close by a dropped record");
      expect_counter(CNT_DROP_MODE, 3, "after the second close by a dropped record");

      // random lengths under a MODE that changes between batches
      env.set_frame_limit(700);
      for (int batch = 0; batch < 12; batch++) begin
        int unsigned draw = $urandom_range(99);
        if (draw < 40) env.set_mode(mixed, 1, MODEL_RAW, 2'($urandom_range(2)));
        else if (draw < 60) env.set_mode(mixed, 0, MODEL_RAW, 2);
        else if (draw < 80) env.set_mode(mixed, 1, MODEL_LZSS, 2'($urandom_range(2)));
        else env.set_mode(mixed, 1, MODEL_TS, 2'($urandom_range(2)));

        // at most 14 frames, so that the 16 entries never come round
        count = $urandom_range(1, 6);
        repeat (count)
        if (plan_frames[mixed].size() < 13)
          void'(planned(mixed, $urandom_range(99) < 50 ? MODEL_TS_RECORD : random_length()));
        env.settle();
        expect_stream(mixed, $sformatf("after batch %0d", batch));
      end

      env.final_check();
      compare_plan(stream);
      compare_plan(mixed);
    endtask
  endclass

  // drop_announced: drop oldest while a dispatched record waits behind a long one. Open frames
  // leave three free pages, which the long record and the announced record take, so every record
  // behind them waits for space and can be dropped, and the announced one must survive. Only the
  // RAW side is checked; the LZSS history of the next record waits for the match finder.
  class kz_test_drop_announced extends kz_test;
    int unsigned fillers = 10;
    int unsigned long_stream = 40;
    int unsigned announced_stream = 41;
    int unsigned waiting_stream = 42;
    int unsigned flood_streams[$] = '{43, 44, 45, 46, 47, 48};
    int unsigned flood_records = 300;
    longint unsigned first_drop_cycle;
    bit watching;

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task watch_drops();
      bit [31:0] value;
      first_drop_cycle = 0;
      while (watching && first_drop_cycle == 0) begin
        env.counter(CNT_DROP_OVERFLOW, value);
        if (value != 0) first_drop_cycle = tb_cycle;
      end
    endtask

    task expect_status(int unsigned stream, bit open, bit [13:0] next_seq, string when);
      bit [31:0] status;
      env.stream_status(stream, status);
      tb_check(status[0] == open && status[21:8] == next_seq, $sformatf(
               "stream %0d %s: OPEN %0b NEXT_SEQ %0d, expected %0b and %0d",
               stream,
               when,
               status[0],
               status[21:8],
               open,
               next_seq
               ));
    endtask

    virtual task body();
      int unsigned streams[$];
      int unsigned held, directory_pages = 0;
      kz_axis_item long_item, announced;
      bit [31:0] usage, status, overflow;
      bit [63:0] entry;
      longint unsigned start, open_cycle;

      for (int s = 0; s < 15; s++) streams.push_back(s);
      for (int f = 0; f < fillers; f++) streams.push_back(20 + f);
      streams.push_back(long_stream);
      streams.push_back(announced_stream);
      streams.push_back(waiting_stream);
      foreach (flood_streams[i]) streams.push_back(flood_streams[i]);
      enable_streams(streams);

      // committed frames in the hot queue, so that no pressure close frees space; the cold port is
      // held, so that migration frees no page and leaves some of them queued
      env.cold.ready_percent = 0;
      for (int f = 0; f < fillers; f++) void'(good(20 + f, 100));
      env.settle();
      env.flush_all();
      env.settle();

      // open frames of 4,072 bytes on 14 streams and of 1,124 on one hold 243 pages
      for (int s = 0; s < 15; s++) begin
        if (s < 14) begin
          repeat (15) void'(good(s, 256));
          void'(good(s, 232));
        end else begin
          repeat (4) void'(good(s, 256));
          void'(good(s, 100));
        end
      end
      env.settle();
      held = fillers + 14 * kz_frame_plan::reserve_pages(28 + 4072) +
          kz_frame_plan::reserve_pages(28 + 1124);
      env.reg_read(ADDR_HOT_USAGE, usage);
      tb_check_equal(usage[8:0] + usage[24:16], held, "HOT_USAGE used plus reserved, filled");

      // the long record takes two pages and the announced record the last one
      env.reg_write(ADDR_CTRL, 1);
      env.source.idle_percent = 0;
      long_item = good(long_stream, 256);
      announced = good(announced_stream, 8);
      start = tb_cycle;
      do env.stream_status(announced_stream, status); while (!status[0] && tb_cycle - start < 3000);
      open_cycle = tb_cycle;
      tb_check(status[0], "the announced record opened no frame within 3000 cycles");

      // every record behind them needs a page, so it waits and can be dropped
      env.sb.lenient[waiting_stream] = 1;
      foreach (flood_streams[i]) env.sb.lenient[flood_streams[i]] = 1;
      void'(good(waiting_stream, 4));
      for (int i = 0; i < flood_records; i++) void'(good(flood_streams[i%flood_streams.size()], 4));
      watching = 1;
      fork
        watch_drops();
      join_none
      env.wait_source_idle();
      env.cycles(500);
      watching = 0;
      env.counter(CNT_DROP_OVERFLOW, overflow);
      tb_note($sformatf(
              "long record ended on cycle %0d, announced frame open on %0d, first drop on %0d",
              long_item.last_cycle,
              open_cycle,
              first_drop_cycle
              ));
      tb_check(overflow != 0, "nothing dropped with every record behind the announced one waiting");
      env.reg_read(ADDR_HOT_USAGE, usage);
      tb_check_equal(usage[8:0] + usage[24:16], 256,
                     "HOT_USAGE used plus reserved under the flood");
      expect_status(long_stream, 1, 1, "under the flood");
      expect_status(announced_stream, 1, 1, "under the flood");
      expect_status(waiting_stream, 0, 0, "under the flood");
      foreach (flood_streams[i]) expect_status(flood_streams[i], 0, 0, "under the flood");

      // the open frames commit and return a page each, so the waiting records go on
      env.cold.ready_percent = 100;
      env.flush_all();
      env.final_check(READ_SEQUENTIAL);

      tb_check(
          env.sb.next_record[announced_stream] == 1 &&
                   env.sb.frame_lengths[announced_stream].size() == 1 &&
                   env.sb.frame_lengths[announced_stream][0] == announced.data.size(),
          "the announced record was not read back as its own frame");
      tb_check(env.sb.next_record[long_stream] == 1, "the long record was not read back");
      env.counter(CNT_DROP_OVERFLOW, overflow);
      tb_check_equal(overflow, env.sb.total_skipped(),
                     "DROP_OVERFLOW against the records missing from the read-back logs");

      // no reservation left, and the used pages are those of the committed frames
      for (int s = 0; s < STREAMS; s++) begin
        if (!env.sb.used[s]) continue;
        for (int slot = 0; slot < SLOTS; slot++) begin
          env.dir_entry(s, slot, entry);
          if (kz_scoreboard::hot_pages(entry[2:0])) directory_pages += entry[34:30];
        end
      end
      env.reg_read(ADDR_HOT_USAGE, usage);
      tb_check_equal(usage[24:16], 0, "HOT_USAGE reserved pages after every frame committed");
      tb_check_equal(usage[8:0], directory_pages, "HOT_USAGE used pages against the directory");
      tb_note($sformatf(
              "%0d records dropped, %0d pages used by committed frames", overflow, directory_pages
              ));
    endtask
  endclass

  // hot_high: the HOT_HIGH interrupt when used pages reach the watermark
  class kz_test_hot_high extends kz_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task expect_bit(bit value, string when);
      bit [31:0] status;
      env.reg_read(ADDR_IRQ_STATUS, status);
      tb_check(status[IRQ_HOT_HIGH] == value, $sformatf(
               "IRQ_STATUS.HOT_HIGH %0b %s", status[IRQ_HOT_HIGH], when));
    endtask

    virtual task body();
      int unsigned high = 8;
      enable_streams('{1});
      env.legal_write(ADDR_HOT_WM, {7'b0, 9'(high), 7'b0, 9'd1}, 32'h01FF_01FF);
      env.hot_high = high;

      // 1,000 bytes take four pages
      repeat (10) void'(good(1, 100));
      env.close_all();
      env.check_stream(1);
      expect_bit(0, $sformatf("with %0d of %0d pages used", env.sb.committed_pages, high));
      repeat (10) void'(good(1, 100));
      env.close_all();
      env.check_stream(1);
      expect_bit(1, $sformatf("with %0d of %0d pages used", env.sb.committed_pages, high));
      env.final_check();
    endtask
  endclass

  // reset_traffic: reset in mid-traffic, accesses in the first cycle after it and after the sweep
  class kz_test_reset_traffic extends kz_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task traffic(int unsigned streams[$], int unsigned count);
      for (int i = 0; i < count; i++) begin
        kz_axis_item item = good(streams[$urandom_range(streams.size()-1)], random_length());
        item.gap = $urandom_range(0, 10);
      end
    endtask

    // Reads and writes left in flight when reset comes; their results are thrown away
    task loose_accesses();
      for (int i = 0; i < 6; i++) begin
        kz_read_burst burst = new(
            read_address($urandom_range(63), 0, 4 * $urandom_range(100)), 8'($urandom_range(63))
        );
        kz_write_burst write = new(read_address(0, 0, 0), 8'($urandom_range(15)));
        kz_apb_item item = new();
        item.addr = ADDR_COUNTER;
        env.host.read(burst);
        env.host.write(write);
        env.apb.queue.push_back(item);
      end
    endtask

    task check_after_reset(int unsigned streams[$]);
      bit [31:0] value;
      bit [63:0] entry;
      for (int i = 0; i < COUNTERS; i++) begin
        kz_counter_e index = kz_counter_e'(i);
        env.counter(index, value);
        tb_check_equal(value,
                       i == CNT_READ_ERRORS ? env.sb.read_error_bursts : env.sb.expected_count[i],
                       $sformatf("counter %s after reset", index.name()));
      end
      env.reg_read(ADDR_HOT_USAGE, value);
      tb_check_equal(value, 0, "HOT_USAGE after reset");
      env.reg_read(ADDR_FRAME_LIMIT, value);
      tb_check_equal(value, 4096, "FRAME_LIMIT after reset");
      env.reg_read(ADDR_TIMEOUT, value);
      tb_check_equal(value, 0, "TIMEOUT after reset");
      foreach (streams[i]) begin
        env.reg_read(ADDR_MODE + 12'(4 * streams[i]), value);
        tb_check_equal(value, 32'h10, $sformatf("MODE[%0d] after reset", streams[i]));
        env.stream_status(streams[i], value);
        tb_check_equal({value[21:8], value[0]}, 0, $sformatf(
                       "STREAM_STATUS[%0d] NEXT_SEQ and OPEN after reset", streams[i]));
        env.dir_entry(streams[i], 0, entry);
        tb_check_equal(entry, 0, $sformatf("stream %0d entry 0 after reset", streams[i]));
      end
    endtask

    virtual task body();
      int unsigned streams[$] = '{0, 3, 21, 42, 63};
      kz_read_burst early_read, late_read;
      kz_write_burst early_write, late_write;
      kz_apb_item early_apb, late_apb;
      kz_axis_item early_record, late_record;
      byte unsigned none[$];
      bit have[$];

      for (int round = 0; round < 2; round++) begin
        enable_streams(streams);
        env.set_frame_limit(1024);
        env.reg_write(ADDR_TIMEOUT, 3000);
        env.source.idle_percent = 10;
        traffic(streams, 60);
        env.cycles($urandom_range(2000, 5000));
        env.check_stream(streams[0], READ_RANDOM, 1);
        loose_accesses();
        env.cycles($urandom_range(0, 40));

        // reset in mid-traffic
        env.assert_reset();
        env.cycles($urandom_range(2, 20));

        // accesses presented in the first cycle after release and held through the sweep
        env.reactivate();
        early_record = kz_axis_item::from_record(make_record(3, 8), EXPECT_DROP_DISABLED);
        early_read = new(read_address(0, 0, 0), 3);
        early_write = new(read_address(0, 0, 0), 1);
        early_apb = new();
        early_apb.addr = ADDR_ID;
        env.source.send(early_record);
        env.host.read(early_read);
        env.host.write(early_write);
        env.apb.queue.push_back(early_apb);
        env.release_now();
        while (!early_apb.done) env.cycles(1);
        env.host.wait_burst(early_read);
        while (!early_write.done) env.cycles(1);
        env.wait_source_idle();

        // right after the sweep: a record, a read, a write and a register
        late_record = kz_axis_item::from_record(make_record(21, 12), EXPECT_DROP_DISABLED);
        late_read = new(read_address(21, 0, 0), 0);
        late_write = new(read_address(21, 0, 0), 0);
        late_apb = new();
        late_apb.addr = ADDR_STATUS;
        env.source.send(late_record);
        env.host.read(late_read);
        env.host.write(late_write);
        env.apb.queue.push_back(late_apb);
        env.host.wait_burst(late_read);
        while (!late_write.done || !late_apb.done) env.cycles(1);
        env.wait_source_idle();

        tb_check_equal(early_apb.rdata, ID_VALUE, "ID read in the first cycle after reset");
        tb_check(!early_apb.slverr && !late_apb.slverr, "APB access after reset got PSLVERR");
        tb_check_equal(late_apb.rdata, 1, "STATUS read right after the sweep");
        env.check_burst(early_read, 0, 0, none, have);
        env.check_burst(late_read, 0, 0, none, have);
        foreach (first_accept_seen[port]) begin
          tb_check(first_accept_seen[port], $sformatf("port %0d took nothing after reset", port));
          tb_check(
              first_accept_edge[port] >= SYNC_EDGES + SWEEP_CYCLES &&
                   first_accept_edge[port] <= SYNC_EDGES + SWEEP_CYCLES + 64,
              $sformatf(
              "port %0d first transfer on edge %0d after release", port, first_accept_edge[port]));
        end
        tb_note($sformatf(
                "first transfers after release on edges AXIS %0d AR %0d AW %0d W %0d APB %0d",
                first_accept_edge[PORT_AXIS],
                first_accept_edge[PORT_AR],
                first_accept_edge[PORT_AW],
                first_accept_edge[PORT_W],
                first_accept_edge[PORT_APB]
                ));
        env.cycles(20);
        check_after_reset(streams);
      end

      enable_streams(streams);
      traffic(streams, 40);
      env.final_check();
    endtask
  endclass

  // reset_mid_frames: reset while several streams have frames open and bursts are held, then the
  // whole table, every counter and every stream status from reset, and a fresh run read back.
  // The host reader and the cold memory are reset with the block, and so are the record source
  // and the APB driver, so that nothing reaches the block between the reset and the checks.
  class kz_test_reset_mid_frames extends kz_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task traffic(int unsigned streams[$], int unsigned count);
      for (int i = 0; i < count; i++) begin
        kz_axis_item item = good(streams[$urandom_range(streams.size()-1)], random_length());
        item.gap = $urandom_range(0, 10);
      end
    endtask

    virtual task body();
      int unsigned streams[$] = '{2, 17, 30, 45, 58};
      int unsigned open_streams = 0;
      kz_read_burst held[$];
      kz_read_burst stale;
      bit [31:0] status, first_status;
      bit [63:0] entry;
      byte unsigned none[$];
      bit have[$];
      longint unsigned start;

      // frames committed by the limit on every stream, and the last frame of each left open
      enable_streams(streams);
      env.set_frame_limit(1024);
      foreach (streams[i]) repeat (14) void'(good(streams[i], $urandom_range(150, 256)));
      env.settle();
      foreach (streams[i]) begin
        env.stream_status(streams[i], status);
        open_streams += status[0];
        env.dir_entry(streams[i], 0, entry);
        tb_check(entry[2:0] == MODEL_HOT, $sformatf(
                 "stream %0d frame 0 not committed before the reset", streams[i]));
      end
      tb_check(open_streams >= 3, $sformatf(
               "%0d streams with a frame open before the reset, expected 3 or more", open_streams));
      env.check_stream(streams[0], READ_RANDOM, 1);

      // bursts held by RREADY and records still arriving when reset comes
      env.host.rready_hold = 1;
      for (int i = 0; i < 4; i++) begin
        held.push_back(kz_read_burst::make(read_address(streams[i], 0, 0), 63));
        env.host.read(held[i]);
      end
      start = tb_cycle;
      while (!env.host.rvalid_seen && tb_cycle - start < 5000) env.cycles(1);
      tb_check(env.host.rvalid_seen, "no RVALID for the bursts held before the reset");
      traffic(streams, 30);
      env.cycles($urandom_range(100, 400));
      tb_check(!env.source.idle(), "the record source was idle when reset came");

      env.assert_reset();
      env.cycles($urandom_range(2, 20));
      env.release_reset();
      env.host.rready_hold = 0;
      env.wait_init_done();
      foreach (held[i])
        tb_check(held[i].aborted && !held[i].done, $sformatf(
                 "held burst %0d was not cut by the reset", i));

      // registers, counters, every stream and every tier entry from reset
      env.check_reset_values();
      for (int s = 0; s < STREAMS; s++) begin
        env.stream_status(s, status);
        if (s == 0) first_status = status;
        tb_check(
            (status & ~32'h1E) == 0, $sformatf(
            "STREAM_STATUS[%0d] 0x%08h after the reset: open, blocked or NEXT_SEQ set", s, status));

        // mode and window show the one reset value on every stream
        tb_check(status[4:1] == first_status[4:1], $sformatf(
                 "STREAM_STATUS[%0d] 0x%08h after the reset, stream 0 shows 0x%08h",
                 s,
                 status,
                 first_status
                 ));
        for (int slot = 0; slot < SLOTS; slot++) begin
          env.dir_entry(s, slot, entry);
          tb_check(entry[2:0] == MODEL_EMPTY, $sformatf(
                   "entry %0d of stream %0d state %0d after the reset", slot, s, entry[2:0]));
          tb_check_equal(entry, 0, $sformatf("entry %0d of stream %0d after the reset", slot, s));
        end
      end

      // a frame that was committed before the reset is gone
      stale = kz_read_burst::make(read_address(streams[0], 0, 0), 7);
      env.host.read(stale);
      env.host.wait_burst(stale);
      env.check_burst(stale, 0, 0, none, have);

      // a fresh run from sequence 0
      enable_streams(streams);
      env.set_frame_limit(512);
      env.host.rready_percent = 70;
      traffic(streams, 50);
      env.final_check(READ_RANDOM);
      foreach (streams[i])
        tb_check(env.sb.frame_lengths[streams[i]].size() != 0, $sformatf(
                 "stream %0d has no frame after the reset", streams[i]));
    endtask
  endclass

  // random_init: the same traffic started from a random state of every flop
  class kz_test_random_init extends kz_test_raw_random;
    function new(string name, kz_env env);
      super.new(name, env);
      stream_count = 6;
      records_per_stream = 10;
    endfunction
  endclass

  function automatic string mode_label(kz_model_mode_e mode);
    case (mode)
      MODEL_RAW: return "RAW";
      MODEL_LZSS: return "LZSS";
      MODEL_TS: return "TS";
      default: return "TS+LZSS";
    endcase
  endfunction

  // A figure at or above a floor once both are rounded to the three decimals that are printed
  function automatic bit rate_holds(real rate, real floor);
    return $rtoi(rate * 1000.0 + 0.5) >= $rtoi(floor * 1000.0 + 0.5);
  endfunction

  // rate_write: RAW bytes per cycle from the first beat to the commit of the last frame, against
  // release 1.0's figures on this seed
  class kz_test_rate_write extends kz_test;
    localparam real ONE_STREAM_FLOOR = 0.994;
    localparam real SWITCHING_FLOOR = 0.990;

    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    task measure(string label, int unsigned streams[$], int unsigned limit,
                 int unsigned records_each, real floor, output real rate);
      bit [31:0] base, committed;
      int unsigned bytes = 0;
      longint unsigned start;
      env.set_frame_limit(limit);
      env.counter(CNT_FRAMES_COMMITTED, base);
      env.source.clear_stats();
      for (int r = 0; r < records_each; r++)
        foreach (streams[i]) begin
          void'(good(streams[i], 256));
          bytes += 256;
        end
      // one short record per stream closes its full frame by the limit
      foreach (streams[i]) void'(good(streams[i], 4));
      while (env.source.beats_accepted == 0) env.cycles(1);
      start = env.source.first_accept_cycle;
      do
        env.counter(CNT_FRAMES_COMMITTED, committed);
      while (committed - base < streams.size() * (records_each * 256 / limit) &&
             tb_cycle - start < 200000);
      rate = real'(bytes) / real'(tb_cycle - start);
      write_figure($sformatf(
                   "RATE write %s: %0d bytes in %0d cycles, %0.3f bytes per cycle (release 1.0 %0.3f), %s",
                   label, bytes, tb_cycle - start, rate, floor, "measured by make test"));
      tb_check(rate_holds(rate, floor), $sformatf("write rate %s %0.3f below release 1.0's %0.3f",
                                                  label, rate, floor));
      env.settle();
    endtask

    virtual task body();
      real rate;
      int unsigned switching[$] = '{1, 2, 3, 4, 5, 6, 7, 8};
      enable_streams('{0, 1, 2, 3, 4, 5, 6, 7, 8});
      measure("one stream", '{0}, 4096, 64, ONE_STREAM_FLOOR, rate);
      measure("streams switching every record", switching, 2048, 8, SWITCHING_FLOOR, rate);
      env.final_check(READ_SEQUENTIAL);
    endtask
  endclass

  // rate_read: sequential INCR bursts over hot RAW frames
  class kz_test_rate_read extends kz_test;
    function new(string name, kz_env env);
      super.new(name, env);
    endfunction

    virtual task body();
      int unsigned stream = 3;
      int unsigned frames = 4;
      kz_read_burst bursts[$];
      longint unsigned start, stop;
      int unsigned bytes = 0;
      real rate;

      enable_streams('{stream});
      env.set_frame_limit(4096);
      repeat (16 * frames) void'(good(stream, 256));
      env.close_all();

      // one frame after another, 1 KiB bursts, RREADY always high
      env.host.rready_percent  = 100;
      env.host.max_outstanding = 4;
      for (int f = 0; f < frames; f++)
        for (int offset = 0; offset < 4096; offset += 1024)
          bursts.push_back(kz_read_burst::make(read_address(stream, f, offset), 255));
      start = tb_cycle;
      env.issue_and_wait(bursts);
      stop = bursts[bursts.size()-1].done_cycle;
      foreach (bursts[i]) bytes += 4 * bursts[i].beats();
      rate = real'(bytes) / real'(stop - start);
      $display(
          "RATE read sequential: %0d bytes in %0d cycles, %0.3f bytes per cycle (target %0.2f), %s",
          bytes, stop - start, rate, RATE_TARGET, "measured by make test");
      tb_check(rate >= RATE_TARGET, $sformatf("read rate %0.3f below %0.2f", rate, RATE_TARGET));

      // the same bursts checked byte for byte
      for (int f = 0; f < frames; f++) begin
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
      env.final_check(READ_SEQUENTIAL);
    endtask
  endclass

`include "dv/tb/kz_tb_tests_tier.svh"
`include "kz_tb_tests_modes.svh"
`include "kz_tb_tests_ts.svh"
`include "kz_tb_tests_power.svh"
`include "kz_tb_tests_irq.svh"
`include "kz_tb_tests_cold.svh"
`include "kz_tb_tests_decode.svh"
`include "kz_tb_tests_closure.svh"
`include "kz_tb_tests_reach.svh"
`include "kz_tb_tests_held.svh"
`include "kz_tb_tests_review.svh"
`include "kz_tb_tests_lanes.svh"
`include "kz_tb_tests_pins.svh"

  // TEST SELECTION
  function automatic kz_test create_test(string name, kz_env env);
    kz_test_raw_random raw_random;
    kz_test_frame_limit frame_limit;
    kz_test_timeout_flush timeout_flush;
    kz_test_overflow overflow;
    kz_test_malformed malformed;
    kz_test_read_errors read_errors;
    kz_test_read_race read_race;
    kz_test_slots_rollover slots_rollover;
    kz_test_pressure pressure;
    kz_test_hot_high hot_high;
    kz_test_dispatch_drop dispatch_drop;
    kz_test_drop_announced drop_announced;
    kz_test_register_map register_map;
    kz_test_reset_traffic reset_traffic;
    kz_test_reset_mid_frames reset_mid_frames;
    kz_test_random_init random_init;
    kz_test_rate_write rate_write;
    kz_test_rate_read rate_read;
    case (name)
      "raw_random": begin
        raw_random = new(name, env);
        return raw_random;
      end
      "frame_limit": begin
        frame_limit = new(name, env);
        return frame_limit;
      end
      "timeout_flush": begin
        timeout_flush = new(name, env);
        return timeout_flush;
      end
      "overflow_backpressure": begin
        overflow = new(name, env, 0);
        return overflow;
      end
      "overflow_drop": begin
        overflow = new(name, env, 1);
        return overflow;
      end
      "malformed": begin
        malformed = new(name, env);
        return malformed;
      end
      "read_errors": begin
        read_errors = new(name, env);
        return read_errors;
      end
      "read_race": begin
        read_race = new(name, env);
        return read_race;
      end
      "slots_rollover": begin
        slots_rollover = new(name, env);
        return slots_rollover;
      end
      "pressure": begin
        pressure = new(name, env);
        return pressure;
      end
      "register_map": begin
        register_map = new(name, env);
        return register_map;
      end
      "dispatch_drop": begin
        dispatch_drop = new(name, env);
        return dispatch_drop;
      end
      "drop_announced": begin
        drop_announced = new(name, env);
        return drop_announced;
      end
      "hot_high": begin
        hot_high = new(name, env);
        return hot_high;
      end
      "reset_traffic": begin
        reset_traffic = new(name, env);
        return reset_traffic;
      end
      "reset_mid_frames": begin
        reset_mid_frames = new(name, env);
        return reset_mid_frames;
      end
      "rate_write": begin
        rate_write = new(name, env);
        return rate_write;
      end
      "rate_read": begin
        rate_read = new(name, env);
        return rate_read;
      end
      default: begin
        kz_test mode_test = create_mode_test(name, env);
        kz_test power_test = create_power_test(name, env);
        kz_test irq_test = create_irq_test(name, env);
        kz_test cold_test = create_cold_test(name, env);
        kz_test ts_test = create_ts_test(name, env);
        kz_test decode_test = create_decode_test(name, env);
        kz_test closure_test = create_closure_test(name, env);
        kz_test reach_test = create_reach_test(name, env);
        kz_test held_test = create_held_test(name, env);
        kz_test review_test = create_review_test(name, env);
        kz_test lane_test = create_lane_test(name, env);
        kz_test pin_test = create_pin_test(name, env);
        if (mode_test != null) return mode_test;
        if (ts_test != null) return ts_test;
        if (power_test != null) return power_test;
        if (irq_test != null) return irq_test;
        if (cold_test != null) return cold_test;
        if (decode_test != null) return decode_test;
        if (closure_test != null) return closure_test;
        if (reach_test != null) return reach_test;
        if (held_test != null) return held_test;
        if (review_test != null) return review_test;
        if (lane_test != null) return lane_test;
        if (pin_test != null) return pin_test;
        if (name.len() >= 11 && name.substr(0, 10) == "random_init") begin
          random_init = new(name, env);
          return random_init;
        end
        return create_tier_test(name, env);
      end
    endcase
  endfunction

endpackage
