`timescale 1ns / 1ps

module kz_act_tb;

  import kz_act_map_pkg::*;

  localparam int unsigned WINDOW_CYCLES = 4096;
  localparam int unsigned SETTLE_CYCLES = 256;
  localparam int unsigned QUIET_CYCLES = 64;
  localparam int unsigned WAIT_LIMIT = 200000;  // cycles for any one wait
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned TOP_REGISTERS = 25;

  // Registers and commands of the interface specification
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_STATUS = 12'h008;
  localparam logic [11:0] ADDR_FRAME_LIMIT = 12'h00C;
  localparam logic [11:0] ADDR_TIMEOUT = 12'h010;
  localparam logic [11:0] ADDR_CMD = 12'h028;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h034;
  localparam logic [11:0] ADDR_HOT_USAGE = 12'h03C;
  localparam logic [11:0] ADDR_DIR_INDEX = 12'h040;
  localparam logic [11:0] ADDR_DIR_LO = 12'h044;
  localparam logic [11:0] ADDR_FRAMES_COMMITTED = 12'h09C;
  localparam logic [11:0] ADDR_FRAMES_MIGRATED = 12'h0A0;
  localparam logic [11:0] ADDR_MODE = 12'h100;
  localparam logic [11:0] ADDR_STREAM_STATUS = 12'h200;
  localparam logic [2:0] CMD_FLUSH = 3'd1;
  localparam logic [2:0] CMD_FLUSH_ALL = 3'd2;
  localparam logic [2:0] CMD_MIGRATE_ALL = 3'd3;
  localparam logic [1:0] MODE_RAW = 2'd0;
  localparam logic [1:0] MODE_LZSS = 2'd1;
  localparam logic [1:0] MODE_TS = 2'd2;
  localparam logic [1:0] MODE_TS_LZSS = 2'd3;
  localparam int unsigned FRAME_LIMIT = 512;
  localparam int unsigned RAW_STREAM = 0;
  localparam int unsigned HOT_HIGH = 160;  // reset value
  localparam int unsigned AGE_TIMEOUT = 1000000;  // cycles, far past the window, so no frame closes

  // ==========================================================================
  // PORTS
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [31:0] axis_tdata = '0;
  logic [3:0] axis_tkeep = '0;
  logic axis_tlast = 1'b0;
  logic [5:0] axis_tid = '0;
  logic axis_tvalid = 1'b0;
  logic axis_tready;

  logic [3:0] host_arid = '0;
  logic [31:0] host_araddr = '0;
  logic [7:0] host_arlen = '0;
  logic [2:0] host_arsize = '0;
  logic [1:0] host_arburst = '0;
  logic host_arvalid = 1'b0;
  logic host_arready;
  logic [3:0] host_rid;
  logic [31:0] host_rdata;
  logic [1:0] host_rresp;
  logic host_rlast;
  logic host_rvalid;
  logic host_rready = 1'b0;
  logic host_awready;
  logic host_wready;
  logic [3:0] host_bid;
  logic [1:0] host_bresp;
  logic host_bvalid;

  logic [3:0] cold_awid;
  logic [31:0] cold_awaddr;
  logic [7:0] cold_awlen;
  logic [2:0] cold_awsize;
  logic [1:0] cold_awburst;
  logic cold_awvalid;
  logic [63:0] cold_wdata;
  logic [7:0] cold_wstrb;
  logic cold_wlast;
  logic cold_wvalid;
  logic [3:0] cold_bid = '0;
  logic [1:0] cold_bresp = '0;
  logic cold_bvalid = 1'b0;
  logic cold_bready;
  logic [3:0] cold_arid;
  logic [31:0] cold_araddr;
  logic [7:0] cold_arlen;
  logic [2:0] cold_arsize;
  logic [1:0] cold_arburst;
  logic cold_arvalid;
  logic [3:0] cold_rid = '0;
  logic [63:0] cold_rdata = '0;
  logic [1:0] cold_rresp = '0;
  logic cold_rlast = 1'b0;
  logic cold_rvalid = 1'b0;
  logic cold_rready;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic qacceptn;
  logic qdeny;
  logic qactive;
  logic irq;

  always #6.25 clk = ~clk;

  kz_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tdata_i (axis_tdata),
      .s_axis_tkeep_i (axis_tkeep),
      .s_axis_tlast_i (axis_tlast),
      .s_axis_tid_i   (axis_tid),
      .s_axis_tvalid_i(axis_tvalid),
      .s_axis_tready_o(axis_tready),
      .s_axi_awid_i   (4'd0),
      .s_axi_awaddr_i (32'd0),
      .s_axi_awlen_i  (8'd0),
      .s_axi_awsize_i (3'd0),
      .s_axi_awburst_i(2'd0),
      .s_axi_awvalid_i(1'b0),
      .s_axi_awready_o(host_awready),
      .s_axi_wdata_i  (32'd0),
      .s_axi_wstrb_i  (4'd0),
      .s_axi_wlast_i  (1'b0),
      .s_axi_wvalid_i (1'b0),
      .s_axi_wready_o (host_wready),
      .s_axi_bid_o    (host_bid),
      .s_axi_bresp_o  (host_bresp),
      .s_axi_bvalid_o (host_bvalid),
      .s_axi_bready_i (1'b1),
      .s_axi_arid_i   (host_arid),
      .s_axi_araddr_i (host_araddr),
      .s_axi_arlen_i  (host_arlen),
      .s_axi_arsize_i (host_arsize),
      .s_axi_arburst_i(host_arburst),
      .s_axi_arvalid_i(host_arvalid),
      .s_axi_arready_o(host_arready),
      .s_axi_rid_o    (host_rid),
      .s_axi_rdata_o  (host_rdata),
      .s_axi_rresp_o  (host_rresp),
      .s_axi_rlast_o  (host_rlast),
      .s_axi_rvalid_o (host_rvalid),
      .s_axi_rready_i (host_rready),
      .m_axi_awid_o   (cold_awid),
      .m_axi_awaddr_o (cold_awaddr),
      .m_axi_awlen_o  (cold_awlen),
      .m_axi_awsize_o (cold_awsize),
      .m_axi_awburst_o(cold_awburst),
      .m_axi_awvalid_o(cold_awvalid),
      .m_axi_awready_i(1'b1),
      .m_axi_wdata_o  (cold_wdata),
      .m_axi_wstrb_o  (cold_wstrb),
      .m_axi_wlast_o  (cold_wlast),
      .m_axi_wvalid_o (cold_wvalid),
      .m_axi_wready_i (1'b1),
      .m_axi_bid_i    (cold_bid),
      .m_axi_bresp_i  (cold_bresp),
      .m_axi_bvalid_i (cold_bvalid),
      .m_axi_bready_o (cold_bready),
      .m_axi_arid_o   (cold_arid),
      .m_axi_araddr_o (cold_araddr),
      .m_axi_arlen_o  (cold_arlen),
      .m_axi_arsize_o (cold_arsize),
      .m_axi_arburst_o(cold_arburst),
      .m_axi_arvalid_o(cold_arvalid),
      .m_axi_arready_i(1'b1),
      .m_axi_rid_i    (cold_rid),
      .m_axi_rdata_i  (cold_rdata),
      .m_axi_rresp_i  (cold_rresp),
      .m_axi_rlast_i  (cold_rlast),
      .m_axi_rvalid_i (cold_rvalid),
      .m_axi_rready_o (cold_rready),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (4'hF),
      .pprot_i        (3'd0),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .qreqn_i        (1'b1),
      .qacceptn_o     (qacceptn),
      .qdeny_o        (qdeny),
      .qactive_o      (qactive),
      .irq_o          (irq)
  );

  // ==========================================================================
  // COLD MEMORY
  // ==========================================================================
  // Takes every address and data beat at once and answers each burst OKAY.
  // Read bursts return what was written. Outputs change on the clock edge,
  // as a register would drive them.
  typedef struct {
    logic [31:0] addr;
    logic [3:0]  id;
    int unsigned beats;
  } burst_t;

  logic [7:0] cold_mem[longint unsigned];
  burst_t cold_aw_queue[$];
  burst_t cold_ar_queue[$];
  logic [3:0] cold_b_queue[$];
  int unsigned cold_w_beat = 0;
  int unsigned cold_r_beat = 0;
  int unsigned cold_bursts_written = 0;

  always @(posedge clk) begin
    if (cold_awvalid) cold_aw_queue.push_back('{cold_awaddr, cold_awid, cold_awlen + 1});
    if (cold_arvalid) cold_ar_queue.push_back('{cold_araddr, cold_arid, cold_arlen + 1});

    if (cold_wvalid) begin
      if (cold_aw_queue.size() == 0) begin
        fail("cold memory: write data ahead of its address");
      end else begin
        for (int byte_index = 0; byte_index < 8; byte_index++) begin
          if (cold_wstrb[byte_index]) begin
            cold_mem[cold_aw_queue[0].addr+8*cold_w_beat+byte_index] = cold_wdata[8*byte_index+:8];
          end
        end
        cold_w_beat++;
        if (cold_wlast != (cold_w_beat == cold_aw_queue[0].beats)) begin
          fail($sformatf("cold memory: WLAST on beat %0d of %0d", cold_w_beat, cold_aw_queue[0].beats));
        end
        if (cold_wlast) begin
          cold_b_queue.push_back(cold_aw_queue[0].id);
          void'(cold_aw_queue.pop_front());
          cold_w_beat = 0;
          cold_bursts_written++;
        end
      end
    end

    if (cold_bvalid && cold_bready) cold_bvalid <= 1'b0;
    if ((!cold_bvalid || cold_bready) && cold_b_queue.size() != 0) begin
      cold_bvalid <= 1'b1;
      cold_bid    <= cold_b_queue.pop_front();
    end

    if (cold_rvalid && cold_rready) cold_rvalid <= 1'b0;
    if ((!cold_rvalid || cold_rready) && cold_ar_queue.size() != 0) begin
      logic [63:0] word;
      longint unsigned address;
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        address = cold_ar_queue[0].addr + 8 * cold_r_beat + byte_index;
        word[8*byte_index+:8] = cold_mem.exists(address) ? cold_mem[address] : 8'h00;
      end
      cold_rvalid <= 1'b1;
      cold_rdata  <= word;
      cold_rid    <= cold_ar_queue[0].id;
      cold_rlast  <= cold_r_beat + 1 == cold_ar_queue[0].beats;
      cold_r_beat++;
      if (cold_r_beat == cold_ar_queue[0].beats) begin
        void'(cold_ar_queue.pop_front());
        cold_r_beat = 0;
      end
    end
  end

  // ==========================================================================
  // DRIVERS
  // ==========================================================================
  // Inputs change at the falling edge. Outputs are looked at 1 ns later, so a
  // handshake seen there completes at the next rising edge.
  int unsigned cycle = 0;
  int unsigned errors = 0;

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) $fatal(1, "watchdog: still running after %0d cycles", cycle);
  end

  task automatic settle();
    @(negedge clk);
    #1;
  endtask

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata);
    int unsigned waited = 0;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (!pready) begin
      settle();
      if (++waited == WAIT_LIMIT) $fatal(1, "APB access to 0x%03h not answered", addr);
    end
    rdata = prdata;
    if (pslverr) fail($sformatf("APB access to 0x%03h answered PSLVERR", addr));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    apb(1'b1, addr, data, unused);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    apb(1'b0, addr, '0, data);
  endtask

  task automatic command(input logic [2:0] op, input logic [9:0] argument);
    reg_write(ADDR_CMD, {6'd0, argument, 13'd0, op});
  endtask

  // Polls a register until it holds the value, within WAIT_LIMIT cycles.
  task automatic wait_register(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] value;
    int unsigned start = cycle;
    forever begin
      reg_read(addr, value);
      if (value == expected) break;
      if (cycle - start > WAIT_LIMIT) $fatal(1, "%s: 0x%0h, expected 0x%0h", what, value, expected);
      repeat (32) @(negedge clk);
    end
  endtask

  task automatic send_record(input int unsigned stream, input logic [7:0] bytes[$]);
    int unsigned beats = (bytes.size() + 3) / 4;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      int unsigned waited = 0;
      @(negedge clk);
      axis_tvalid = 1'b1;
      axis_tid    = stream[5:0];
      axis_tlast  = beat == beats - 1;
      axis_tdata  = '0;
      axis_tkeep  = '0;
      for (int unsigned lane = 0; lane < 4; lane++) begin
        if (4 * beat + lane < bytes.size()) begin
          axis_tdata[8*lane+:8] = bytes[4*beat+lane];
          axis_tkeep[lane]      = 1'b1;
        end
      end
      #1;
      while (!axis_tready) begin
        settle();
        if (++waited == WAIT_LIMIT) $fatal(1, "record of stream %0d not taken", stream);
      end
    end
    @(negedge clk);
    axis_tvalid = 1'b0;
  endtask

  // One INCR burst of 4-byte beats on the host slave. Returns its bytes and
  // whether every beat was OKAY.
  task automatic host_read(input int unsigned stream, input int unsigned frame_number, input int unsigned beats,
                           output logic [7:0] bytes[$], output logic okay);
    int unsigned waited = 0;
    int unsigned beat = 0;
    bytes = {};
    okay  = 1'b1;
    @(negedge clk);
    host_arvalid = 1'b1;
    host_arid    = 4'd5;
    host_araddr  = {stream[5:0], frame_number[13:0], 12'd0};
    host_arlen   = beats - 1;
    host_arsize  = 3'd2;
    host_arburst = 2'd1;
    #1;
    while (!host_arready) begin
      settle();
      if (++waited == WAIT_LIMIT) $fatal(1, "host read address not taken");
    end
    @(negedge clk);
    host_arvalid = 1'b0;
    host_rready  = 1'b1;
    #1;
    while (beat < beats) begin
      if (host_rvalid) begin
        if (host_rid != 4'd5) fail($sformatf("host read: RID %0d", host_rid));
        if (host_rlast != (beat == beats - 1)) fail($sformatf("host read: RLAST on beat %0d of %0d", beat, beats));
        if (host_rresp != 2'd0) okay = 1'b0;
        for (int lane = 0; lane < 4; lane++) bytes.push_back(host_rdata[8*lane+:8]);
        beat++;
        waited = 0;
      end
      settle();
      if (++waited == WAIT_LIMIT) $fatal(1, "host read data stopped after %0d beats", beat);
    end
    host_rready = 1'b0;
  endtask

  // ==========================================================================
  // TRAFFIC
  // ==========================================================================
  // Record bytes of every frame, by stream * FRAME_KEY + sequence, so that the
  // frames can be read back and compared. Frames close only by the limit and
  // by flushes in this test.
  localparam int unsigned STREAMS_USED = 8;
  localparam int unsigned FRAME_KEY = 1 << 14;

  logic [7:0] sent[int unsigned][$];
  int unsigned next_frame[STREAMS_USED] = '{default: 0};
  logic frame_open[STREAMS_USED] = '{default: 1'b0};

  function automatic void follow(input int unsigned stream, input logic [7:0] bytes[$]);
    if (frame_open[stream] && sent[stream*FRAME_KEY+next_frame[stream]].size() + bytes.size() > FRAME_LIMIT) begin
      closed(stream);
    end
    if (!frame_open[stream]) begin
      sent[stream*FRAME_KEY+next_frame[stream]] = {};
      frame_open[stream] = 1'b1;
    end
    foreach (bytes[index]) sent[stream*FRAME_KEY+next_frame[stream]].push_back(bytes[index]);
  endfunction

  function automatic void closed(input int unsigned stream);
    if (frame_open[stream]) begin
      next_frame[stream]++;
      frame_open[stream] = 1'b0;
    end
  endfunction

  function automatic void all_closed();
    for (int unsigned stream = 0; stream < STREAMS_USED; stream++) closed(stream);
  endfunction

  function automatic void put_word(ref logic [7:0] bytes[$], input logic [31:0] word);
    for (int lane = 0; lane < 4; lane++) bytes.push_back(word[8*lane+:8]);
  endfunction

  task automatic traffic(input int unsigned records, input int unsigned first_stream);
    logic [31:0] timestamp;
    timestamp = 32'h1000_0000 + cycle;
    for (int unsigned record = 0; record < records; record++) begin
      int unsigned stream = first_stream + record % 4;
      logic [7:0] bytes[$] = {};
      timestamp += 100 + $urandom_range(0, 3);
      put_word(bytes, timestamp);
      case (record % 4)
        0: begin
          repeat ($urandom_range(0, 60)) bytes.push_back(8'($urandom()));
        end
        1: begin
          string words[4] = '{"sensor ", "temp=21.5 ", "ok ", "level=3 "};
          repeat ($urandom_range(3, 8)) begin
            string text = words[$urandom_range(0, 3)];
            foreach (text[index]) bytes.push_back(text[index]);
          end
        end
        default: put_word(bytes, 32'd500 + $urandom_range(0, 20));
      endcase
      follow(stream, bytes);
      send_record(stream, bytes);
    end
  endtask

  // Frames opened so far, from every stream's next sequence
  task automatic frames_opened(output int unsigned frames);
    logic [31:0] value;
    frames = 0;
    for (int unsigned stream = 0; stream < 8; stream++) begin
      reg_read(ADDR_STREAM_STATUS + 4 * stream, value);
      frames += value[21:8];
    end
  endtask

  task automatic wait_quiet();
    int unsigned start = cycle;
    int unsigned quiet = 0;
    while (quiet < QUIET_CYCLES) begin
      settle();
      quiet = qactive ? 0 : quiet + 1;
      if (cycle - start > WAIT_LIMIT) $fatal(1, "qactive_o stays high");
    end
  endtask

  task automatic wait_hot(input int unsigned stream, input int unsigned frame_number);
    logic [31:0] entry;
    int unsigned start = cycle;
    forever begin
      reg_write(ADDR_DIR_INDEX, {22'd0, stream[5:0], frame_number[3:0]});
      reg_read(ADDR_DIR_LO, entry);
      if (entry[2:0] == 3'd1 && entry[16:3] == frame_number[13:0]) break;
      if (cycle - start > WAIT_LIMIT) $fatal(1, "frame %0d of stream %0d not committed", frame_number, stream);
      repeat (32) @(negedge clk);
    end
  endtask

  // A migrated frame is fetched back from the cold memory, which answers OKAY
  task automatic check_frame(input int unsigned stream, input int unsigned frame_number, input logic hot);
    logic [7:0] bytes[$];
    logic okay;
    int unsigned key = stream * FRAME_KEY + frame_number;
    int unsigned beats = sent[key].size() / 4;
    host_read(stream, frame_number, beats, bytes, okay);
    $display("stream %0d frame %0d (%s) read back %s", stream, frame_number, hot ? "hot" : "migrated",
             okay ? "OKAY" : "SLVERR");
    if (!okay) begin
      fail($sformatf("%s frame %0d of stream %0d answered SLVERR", hot ? "hot" : "migrated", frame_number, stream));
      return;
    end
    for (int unsigned index = 0; index < 4 * beats; index++) begin
      if (bytes[index] !== sent[key][index]) begin
        fail($sformatf("stream %0d frame %0d byte %0d: read 0x%02h, sent 0x%02h", stream, frame_number, index,
               bytes[index], sent[key][index]));
        break;
      end
    end
  endtask

  // ==========================================================================
  // MEASUREMENT
  // ==========================================================================
  longint unsigned unit_before[UNIT_COUNT];
  longint unsigned unit_sum[UNIT_COUNT];
  longint unsigned unit_worst[UNIT_COUNT];
  longint unsigned register_start[REGISTER_COUNT];

  // Sums the enabled bits of each cycle from the probes' running counts,
  // read at the falling edge, after every rising edge of the cycle.
  task automatic measure(input int unsigned cycles, output longint unsigned total_sum,
                         output longint unsigned total_worst);
    total_sum   = 0;
    total_worst = 0;
    @(negedge clk);
    unit_before    = unit_enabled;
    register_start = register_enabled;
    foreach (unit_sum[unit]) begin
      unit_sum[unit]   = 0;
      unit_worst[unit] = 0;
    end
    repeat (cycles) begin
      longint unsigned total = 0;
      @(negedge clk);
      foreach (unit_enabled[unit]) begin
        longint unsigned enabled = unit_enabled[unit] - unit_before[unit];
        unit_sum[unit] += enabled;
        if (enabled > unit_worst[unit]) unit_worst[unit] = enabled;
        total += enabled;
      end
      unit_before = unit_enabled;
      total_sum += total;
      if (total > total_worst) total_worst = total;
      if (qactive) fail($sformatf("qactive_o rose in the measurement window at cycle %0d", cycle));
      if (cold_awvalid || cold_arvalid) fail($sformatf("cold-tier request in the measurement window at cycle %0d", cycle));
    end
  endtask

  task automatic report(input string phase, input int unsigned cycles, input longint unsigned total_sum,
                        input longint unsigned total_worst);
    foreach (unit_sum[unit]) begin
      $display("%s unit %s bits %0d mean %0.3f worst %0d cycles %0d", phase, UNIT_NAME[unit], UNIT_BITS[unit],
               real'(unit_sum[unit]) / cycles, unit_worst[unit], cycles);
    end
    $display("%s total bits %0d mean %0.3f worst %0d cycles %0d", phase, TOTAL_BITS, real'(total_sum) / cycles,
             total_worst, cycles);
  endtask

  // Registers enabled most often in the window, to show what still moves
  task automatic report_registers(input int unsigned cycles);
    int unsigned order[$];
    for (int unsigned index = 0; index < REGISTER_COUNT; index++) begin
      if (register_enabled[index] != register_start[index]) order.push_back(index);
    end
    order.rsort() with (register_enabled[item] - register_start[item]);
    $display("registers enabled in the window, most bits first (%0d of %0d registers)", order.size(),
             REGISTER_COUNT);
    foreach (order[rank]) begin
      if (rank == TOP_REGISTERS) break;
      $display("  %8.2f of %5d bits  %s", real'(register_enabled[order[rank]] - register_start[order[rank]]) / cycles,
               REGISTER_BITS[order[rank]], REGISTER_NAME[order[rank]]);
    end
  endtask

  task automatic idle_window(input string name);
    longint unsigned total_sum;
    longint unsigned total_worst;
    measure(WINDOW_CYCLES, total_sum, total_worst);
    report({"ACTIVITY ", name}, WINDOW_CYCLES, total_sum, total_worst);
    report_registers(WINDOW_CYCLES);
  endtask

  function automatic longint unsigned unit_window_bits(input string name);
    foreach (UNIT_NAME[unit]) begin
      if (UNIT_NAME[unit] == name) return unit_sum[unit];
    end
    fail($sformatf("no unit %s in the activity netlist", name));
    return 0;
  endfunction

  // ==========================================================================
  // TEST
  // ==========================================================================
  initial begin
    logic [31:0] value;
    int unsigned frames;
    longint unsigned total_sum;
    longint unsigned total_worst;
    int unsigned units_enabled;
    int unsigned traffic_start;
    logic [31:0] committed;
    logic [31:0] migrated;

    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    traffic_start = cycle;

    // Configuration
    reg_read(ADDR_ID, value);
    if (value != 32'h4B5A_0100) fail($sformatf("ID reads 0x%08h", value));
    wait_register(ADDR_STATUS, 32'h1, "STATUS.INIT_DONE");
    reg_write(ADDR_FRAME_LIMIT, FRAME_LIMIT);
    reg_write(ADDR_IRQ_ENABLE, 32'h1FF);
    reg_write(ADDR_MODE + 4 * 0, {27'd0, 2'd0, MODE_RAW, 1'b1});
    reg_write(ADDR_MODE + 4 * 1, {27'd0, 2'd2, MODE_LZSS, 1'b1});
    reg_write(ADDR_MODE + 4 * 2, {27'd0, 2'd0, MODE_TS, 1'b1});
    reg_write(ADDR_MODE + 4 * 3, {27'd0, 2'd1, MODE_TS_LZSS, 1'b1});
    reg_write(ADDR_MODE + 4 * 4, {27'd0, 2'd0, MODE_LZSS, 1'b1});
    reg_write(ADDR_MODE + 4 * 5, {27'd0, 2'd0, MODE_RAW, 1'b1});
    reg_write(ADDR_MODE + 4 * 6, {27'd0, 2'd1, MODE_TS, 1'b1});
    reg_write(ADDR_MODE + 4 * 7, {27'd0, 2'd2, MODE_TS_LZSS, 1'b1});

    // Frames in every mode, committed and migrated
    traffic(160, 0);
    wait_quiet();
    command(CMD_FLUSH_ALL, '0);
    all_closed();
    wait_quiet();
    frames_opened(frames);
    wait_register(ADDR_FRAMES_COMMITTED, frames, "FRAMES_COMMITTED after the flush");
    command(CMD_MIGRATE_ALL, '0);
    wait_register(ADDR_FRAMES_MIGRATED, frames, "FRAMES_MIGRATED after MIGRATE_ALL");
    $display("%0d frames committed and migrated in %0d bursts, cycle %0d", frames, cold_bursts_written, cycle);

    // A hot RAW frame for the reads, and frames of other streams left open
    traffic(40, 0);
    wait_quiet();
    command(CMD_FLUSH, 10'(RAW_STREAM << 4));
    closed(RAW_STREAM);
    traffic(24, 4);
    wait_hot(RAW_STREAM, next_frame[RAW_STREAM] - 1);

    // Host reads of hot and migrated frames
    check_frame(RAW_STREAM, next_frame[RAW_STREAM] - 1, 1'b1);
    check_frame(RAW_STREAM, 0, 1'b0);
    check_frame(1, 0, 1'b0);

    // Idle with the frames of the last records still open, which the age
    // timeout would close if it were on
    reg_read(ADDR_TIMEOUT, value);
    if (value != 0) fail($sformatf("TIMEOUT reads %0d, frames left open would close", value));
    reg_read(ADDR_HOT_USAGE, value);
    $display("hot pages used %0d, reserved %0d", value[8:0], value[24:16]);
    if (value[8:0] >= HOT_HIGH) fail("used pages at HOT_HIGH, migration would be due");
    wait_quiet();
    repeat (SETTLE_CYCLES) @(negedge clk);
    if (cold_bvalid || cold_b_queue.size() != 0 || cold_aw_queue.size() != 0) fail("cold bursts still open");

    // Traffic figures, to show that the probes count
    total_sum = 0;
    foreach (unit_enabled[unit]) begin
      $display("TRAFFIC unit %s bits %0d mean %0.1f over cycles %0d to %0d", UNIT_NAME[unit], UNIT_BITS[unit],
               real'(unit_enabled[unit]) / (cycle - traffic_start), traffic_start, cycle);
      total_sum += unit_enabled[unit];
    end
    $display("TRAFFIC total bits %0d mean %0.1f", TOTAL_BITS, real'(total_sum) / (cycle - traffic_start));

    idle_window("open");

    // The same with the age timeout on. Only the epoch counter of the ingest
    // may run, and no frame may close in the window.
    reg_read(ADDR_FRAMES_COMMITTED, committed);
    reg_write(ADDR_TIMEOUT, AGE_TIMEOUT);
    wait_quiet();
    repeat (SETTLE_CYCLES) @(negedge clk);
    idle_window("timeout");
    if (unit_window_bits("u_ingest") == 0) fail("the age epoch did not count in the timeout window");
    reg_read(ADDR_FRAMES_COMMITTED, value);
    if (value != committed) fail($sformatf("%0d frames closed by age in the timeout window", value - committed));
    reg_write(ADDR_TIMEOUT, 32'd0);

    // Idle again with every frame committed
    command(CMD_FLUSH_ALL, '0);
    all_closed();
    wait_quiet();
    frames_opened(frames);
    wait_register(ADDR_FRAMES_COMMITTED, frames, "FRAMES_COMMITTED after the last flush");
    for (int unsigned stream = 1; stream < STREAMS_USED; stream++) check_frame(stream, next_frame[stream] - 1, 1'b1);
    wait_quiet();
    repeat (SETTLE_CYCLES) @(negedge clk);
    idle_window("committed");

    // Idle after a migration of every frame and a cold read with its prefetch
    command(CMD_MIGRATE_ALL, '0);
    wait_register(ADDR_FRAMES_MIGRATED, frames, "FRAMES_MIGRATED after the last MIGRATE_ALL");
    check_frame(2, next_frame[2] - 1, 1'b0);
    check_frame(3, next_frame[3] - 2, 1'b0);
    wait_quiet();
    reg_read(ADDR_HOT_USAGE, value);
    if (value[8:0] != 0) fail($sformatf("%0d hot pages still used after MIGRATE_ALL", value[8:0]));
    repeat (SETTLE_CYCLES) @(negedge clk);
    idle_window("cold");
    reg_read(ADDR_FRAMES_MIGRATED, migrated);
    if (migrated != frames) fail($sformatf("FRAMES_MIGRATED moved to %0d in the cold window", migrated));

    // The probes must have counted during traffic, or the window proves nothing
    units_enabled = 0;
    foreach (unit_enabled[unit]) units_enabled += unit_enabled[unit] != 0;
    $display("%0d of %0d units had enabled flop bits during the run", units_enabled, UNIT_COUNT);
    if (units_enabled < UNIT_COUNT) fail("a unit never enabled a flop bit, the probes may be dead");
    if (errors == 0) $display("PASS idle_activity");
    $finish;
  end

endmodule
