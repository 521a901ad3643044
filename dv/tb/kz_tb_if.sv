`timescale 1ns / 1ps

interface kz_ctl_if (
    input logic clk_i
);
  logic rst_n;
  logic irq;
  logic clk_stop = 1'b0;  // stops the testbench clock, for a Q-Channel accept

  clocking cb @(posedge clk_i);
    default input #1step output #0;
    input rst_n;
    input irq;
  endclocking
endinterface

interface kz_axis_if (
    input logic clk_i,
    input logic rst_ni
);
  // Clocking-block outputs start at their idle values. Verilator takes a
  // clocking drive equal to its own time-zero copy as no change, so idle
  // values written around the block at time zero would hide the first drive.
  logic [31:0] tdata = '0;
  logic [ 3:0] tkeep = '0;
  logic        tlast = '0;
  logic [ 5:0] tid = '0;
  logic        tvalid = '0;
  logic        tready;

  clocking cb @(posedge clk_i);
    default input #1step output #0;
    output tdata, tkeep, tlast, tid, tvalid;
    input tready;
  endclocking

  clocking mon @(posedge clk_i);
    default input #1step;
    input tdata, tkeep, tlast, tid, tvalid, tready;
  endclocking
endinterface

// Host read slave, 32-bit data
interface kz_host_axi_if (
    input logic clk_i,
    input logic rst_ni
);
  logic [ 3:0] awid = '0;
  logic [31:0] awaddr = '0;
  logic [ 7:0] awlen = '0;
  logic [ 2:0] awsize = '0;
  logic [ 1:0] awburst = '0;
  logic        awvalid = '0;
  logic        awready;
  logic [31:0] wdata = '0;
  logic [ 3:0] wstrb = '0;
  logic        wlast = '0;
  logic        wvalid = '0;
  logic        wready;
  logic [ 3:0] bid;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready = '0;
  logic [ 3:0] arid = '0;
  logic [31:0] araddr = '0;
  logic [ 7:0] arlen = '0;
  logic [ 2:0] arsize = '0;
  logic [ 1:0] arburst = '0;
  logic        arvalid = '0;
  logic        arready;
  logic [ 3:0] rid;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rlast;
  logic        rvalid;
  logic        rready = '0;

  clocking cb @(posedge clk_i);
    default input #1step output #0;
    output awid, awaddr, awlen, awsize, awburst, awvalid;
    output wdata, wstrb, wlast, wvalid;
    output bready;
    output arid, araddr, arlen, arsize, arburst, arvalid;
    output rready;
    input awready, wready, bid, bresp, bvalid, arready;
    input rid, rdata, rresp, rlast, rvalid;
  endclocking
endinterface

// Cold tier master, 64-bit data
interface kz_cold_axi_if (
    input logic clk_i,
    input logic rst_ni
);
  logic [ 3:0] awid;
  logic [31:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic        awvalid;
  logic        awready = '0;
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready = '0;
  logic [ 3:0] bid = '0;
  logic [ 1:0] bresp = '0;
  logic        bvalid = '0;
  logic        bready;
  logic [ 3:0] arid;
  logic [31:0] araddr;
  logic [ 7:0] arlen;
  logic [ 2:0] arsize;
  logic [ 1:0] arburst;
  logic        arvalid;
  logic        arready = '0;
  logic [ 3:0] rid = '0;
  logic [63:0] rdata = '0;
  logic [ 1:0] rresp = '0;
  logic        rlast = '0;
  logic        rvalid = '0;
  logic        rready;

  clocking cb @(posedge clk_i);
    default input #1step output #0;
    input awid, awaddr, awlen, awsize, awburst, awvalid;
    input wdata, wstrb, wlast, wvalid;
    input bready;
    input arid, araddr, arlen, arsize, arburst, arvalid;
    input rready;
    output awready, wready, bid, bresp, bvalid, arready;
    output rid, rdata, rresp, rlast, rvalid;
  endclocking
endinterface

interface kz_apb_if (
    input logic clk_i,
    input logic rst_ni
);
  logic        psel = '0;
  logic        penable = '0;
  logic        pwrite = '0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  clocking cb @(posedge clk_i);
    default input #1step output #0;
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot;
    input prdata, pready, pslverr;
  endclocking
endinterface

interface kz_q_if (
    input logic clk_i,
    input logic rst_ni
);
  logic qreqn = 1'b1;
  logic qacceptn;
  logic qdeny;
  logic qactive;

  clocking cb @(posedge clk_i);
    default input #1step output #0;
    output qreqn;
    input qacceptn, qdeny, qactive;
  endclocking

  clocking mon @(posedge clk_i);
    default input #1step;
    input qreqn, qacceptn, qdeny, qactive;
  endclocking
endinterface
