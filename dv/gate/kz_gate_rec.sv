`timescale 1ns / 1ps

module kz_gate_rec
  import kz_pkg::*;
(
    input logic clk_i,
    input logic                 s_axis_tready_o,
    input logic                 s_axi_awready_o,
    input logic                 s_axi_wready_o,
    input logic [S_ID_W-1:0]    s_axi_bid_o,
    input logic [1:0]           s_axi_bresp_o,
    input logic                 s_axi_bvalid_o,
    input logic                 s_axi_arready_o,
    input logic [S_ID_W-1:0]    s_axi_rid_o,
    input logic [S_DATA_W-1:0]  s_axi_rdata_o,
    input logic [1:0]           s_axi_rresp_o,
    input logic                 s_axi_rlast_o,
    input logic                 s_axi_rvalid_o,
    input logic [M_ID_W-1:0]    m_axi_awid_o,
    input logic [M_ADDR_W-1:0]  m_axi_awaddr_o,
    input logic [7:0]           m_axi_awlen_o,
    input logic [2:0]           m_axi_awsize_o,
    input logic [1:0]           m_axi_awburst_o,
    input logic                 m_axi_awvalid_o,
    input logic [M_DATA_W-1:0]  m_axi_wdata_o,
    input logic [M_STRB_W-1:0]  m_axi_wstrb_o,
    input logic                 m_axi_wlast_o,
    input logic                 m_axi_wvalid_o,
    input logic                 m_axi_bready_o,
    input logic [M_ID_W-1:0]    m_axi_arid_o,
    input logic [M_ADDR_W-1:0]  m_axi_araddr_o,
    input logic [7:0]           m_axi_arlen_o,
    input logic [2:0]           m_axi_arsize_o,
    input logic [1:0]           m_axi_arburst_o,
    input logic                 m_axi_arvalid_o,
    input logic                 m_axi_rready_o,
    input logic [APB_DATA_W-1:0] prdata_o,
    input logic                 pready_o,
    input logic                 pslverr_o,
    input logic                 qacceptn_o,
    input logic                 qdeny_o,
    input logic                 qactive_o,
    input logic                 irq_o
);

  localparam int unsigned PORTS = 37;

  localparam int unsigned WIDTH[PORTS] = '{
      1, 1, 1, S_ID_W, 2, 1, 1, S_ID_W, S_DATA_W, 2, 1, 1, M_ID_W, M_ADDR_W, 8, 3, 2, 1, M_DATA_W,
      M_STRB_W, 1, 1, 1, M_ID_W, M_ADDR_W, 8, 3, 2, 1, 1, APB_DATA_W, 1, 1, 1, 1, 1, 1
  };

  localparam string NAME[PORTS] = '{
      "s_axis_tready_o", "s_axi_awready_o", "s_axi_wready_o", "s_axi_bid_o", "s_axi_bresp_o",
      "s_axi_bvalid_o", "s_axi_arready_o", "s_axi_rid_o", "s_axi_rdata_o", "s_axi_rresp_o",
      "s_axi_rlast_o", "s_axi_rvalid_o", "m_axi_awid_o", "m_axi_awaddr_o", "m_axi_awlen_o",
      "m_axi_awsize_o", "m_axi_awburst_o", "m_axi_awvalid_o", "m_axi_wdata_o", "m_axi_wstrb_o",
      "m_axi_wlast_o", "m_axi_wvalid_o", "m_axi_bready_o", "m_axi_arid_o", "m_axi_araddr_o",
      "m_axi_arlen_o", "m_axi_arsize_o", "m_axi_arburst_o", "m_axi_arvalid_o", "m_axi_rready_o",
      "prdata_o", "pready_o", "pslverr_o", "qacceptn_o", "qdeny_o", "qactive_o", "irq_o"
  };

  logic [63:0] value[PORTS];

  always_comb begin
    value[0] = 64'(s_axis_tready_o);
    value[1] = 64'(s_axi_awready_o);
    value[2] = 64'(s_axi_wready_o);
    value[3] = 64'(s_axi_bid_o);
    value[4] = 64'(s_axi_bresp_o);
    value[5] = 64'(s_axi_bvalid_o);
    value[6] = 64'(s_axi_arready_o);
    value[7] = 64'(s_axi_rid_o);
    value[8] = 64'(s_axi_rdata_o);
    value[9] = 64'(s_axi_rresp_o);
    value[10] = 64'(s_axi_rlast_o);
    value[11] = 64'(s_axi_rvalid_o);
    value[12] = 64'(m_axi_awid_o);
    value[13] = 64'(m_axi_awaddr_o);
    value[14] = 64'(m_axi_awlen_o);
    value[15] = 64'(m_axi_awsize_o);
    value[16] = 64'(m_axi_awburst_o);
    value[17] = 64'(m_axi_awvalid_o);
    value[18] = 64'(m_axi_wdata_o);
    value[19] = 64'(m_axi_wstrb_o);
    value[20] = 64'(m_axi_wlast_o);
    value[21] = 64'(m_axi_wvalid_o);
    value[22] = 64'(m_axi_bready_o);
    value[23] = 64'(m_axi_arid_o);
    value[24] = 64'(m_axi_araddr_o);
    value[25] = 64'(m_axi_arlen_o);
    value[26] = 64'(m_axi_arsize_o);
    value[27] = 64'(m_axi_arburst_o);
    value[28] = 64'(m_axi_arvalid_o);
    value[29] = 64'(m_axi_rready_o);
    value[30] = 64'(prdata_o);
    value[31] = 64'(pready_o);
    value[32] = 64'(pslverr_o);
    value[33] = 64'(qacceptn_o);
    value[34] = 64'(qdeny_o);
    value[35] = 64'(qactive_o);
    value[36] = 64'(irq_o);
  end

  // TRACE
  // A header names the ports, then each line holds a cycle number and the
  // ports that changed in it as index=hex, and the last line the end cycle.
  int              trace;
  longint unsigned cycle = 0;
  logic     [63:0] last[PORTS];
  bit              started = 1'b0;

  initial begin
    string path;
    if (!$value$plusargs("GATE_TRACE=%s", path)) $fatal(1, "gate trace: no file named by +GATE_TRACE");
    trace = $fopen(path, "w");
    if (trace == 0) $fatal(1, "gate trace: cannot write %s", path);
    foreach (NAME[index]) $fwrite(trace, "port %0d %s %0d\n", index, NAME[index], WIDTH[index]);
  end

  always @(posedge clk_i) cycle++;

  // The outputs are read at the falling edge, when those of the cycle have
  // settled, because the testbench drives its inputs on the rising edge.
  always @(negedge clk_i) begin
    string line;
    line = "";
    foreach (value[index]) begin
      if (!started || value[index] !== last[index]) begin
        line = {line, $sformatf(" %0d=%0h", index, value[index])};
        last[index] = value[index];
      end
    end
    started = 1'b1;
    if (line != "") $fwrite(trace, "%0d%s\n", cycle, line);
  end

  final begin
    if (trace != 0) begin
      $fwrite(trace, "end %0d\n", cycle);
      $fclose(trace);
    end
  end

endmodule

bind kz_tb kz_gate_rec u_gate_rec (
    .clk_i(u_dut.clk_i),
    .s_axis_tready_o(u_dut.s_axis_tready_o),
    .s_axi_awready_o(u_dut.s_axi_awready_o),
    .s_axi_wready_o(u_dut.s_axi_wready_o),
    .s_axi_bid_o(u_dut.s_axi_bid_o),
    .s_axi_bresp_o(u_dut.s_axi_bresp_o),
    .s_axi_bvalid_o(u_dut.s_axi_bvalid_o),
    .s_axi_arready_o(u_dut.s_axi_arready_o),
    .s_axi_rid_o(u_dut.s_axi_rid_o),
    .s_axi_rdata_o(u_dut.s_axi_rdata_o),
    .s_axi_rresp_o(u_dut.s_axi_rresp_o),
    .s_axi_rlast_o(u_dut.s_axi_rlast_o),
    .s_axi_rvalid_o(u_dut.s_axi_rvalid_o),
    .m_axi_awid_o(u_dut.m_axi_awid_o),
    .m_axi_awaddr_o(u_dut.m_axi_awaddr_o),
    .m_axi_awlen_o(u_dut.m_axi_awlen_o),
    .m_axi_awsize_o(u_dut.m_axi_awsize_o),
    .m_axi_awburst_o(u_dut.m_axi_awburst_o),
    .m_axi_awvalid_o(u_dut.m_axi_awvalid_o),
    .m_axi_wdata_o(u_dut.m_axi_wdata_o),
    .m_axi_wstrb_o(u_dut.m_axi_wstrb_o),
    .m_axi_wlast_o(u_dut.m_axi_wlast_o),
    .m_axi_wvalid_o(u_dut.m_axi_wvalid_o),
    .m_axi_bready_o(u_dut.m_axi_bready_o),
    .m_axi_arid_o(u_dut.m_axi_arid_o),
    .m_axi_araddr_o(u_dut.m_axi_araddr_o),
    .m_axi_arlen_o(u_dut.m_axi_arlen_o),
    .m_axi_arsize_o(u_dut.m_axi_arsize_o),
    .m_axi_arburst_o(u_dut.m_axi_arburst_o),
    .m_axi_arvalid_o(u_dut.m_axi_arvalid_o),
    .m_axi_rready_o(u_dut.m_axi_rready_o),
    .prdata_o(u_dut.prdata_o),
    .pready_o(u_dut.pready_o),
    .pslverr_o(u_dut.pslverr_o),
    .qacceptn_o(u_dut.qacceptn_o),
    .qdeny_o(u_dut.qdeny_o),
    .qactive_o(u_dut.qactive_o),
    .irq_o(u_dut.irq_o)
);
