// Assertions at the block's ports while a Q-Channel request is accepted.
module kz_power_ports_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic qacceptn_o,
    input logic s_axis_tvalid_i,
    input logic s_axis_tready_o,
    input logic s_axi_arvalid_i,
    input logic s_axi_arready_o,
    input logic s_axi_awvalid_i,
    input logic s_axi_awready_o,
    input logic s_axi_wvalid_i,
    input logic s_axi_wready_o,
    input logic m_axi_awvalid_o,
    input logic m_axi_wvalid_o,
    input logic migrate_hold
);

  // ==========================================================================
  // PORTS WHILE STOPPED
  // ==========================================================================
  a_no_ingest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !qacceptn_o |-> !(s_axis_tvalid_i && s_axis_tready_o))
  else $error("kz_power: record beat taken while stopped");

  a_no_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !qacceptn_o |-> !(s_axi_arvalid_i && s_axi_arready_o))
  else $error("kz_power: read address taken while stopped");

  a_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !qacceptn_o |-> !(s_axi_awvalid_i && s_axi_awready_o)
                                                                       && !(s_axi_wvalid_i && s_axi_wready_o))
  else $error("kz_power: write transfer taken while stopped");

  // ==========================================================================
  // MASTER PORT AT ACCEPT
  // ==========================================================================
  a_master_quiet_at_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      qacceptn_o
  ) |-> $past(
      !m_axi_awvalid_o && !m_axi_wvalid_o
  ) && migrate_hold)
  else $error("kz_power: accepted with a burst on the master port");

endmodule

bind kz_top kz_power_ports_chk u_power_ports_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .qacceptn_o     (qacceptn_o),
    .s_axis_tvalid_i(s_axis_tvalid_i),
    .s_axis_tready_o(s_axis_tready_o),
    .s_axi_arvalid_i(s_axi_arvalid_i),
    .s_axi_arready_o(s_axi_arready_o),
    .s_axi_awvalid_i(s_axi_awvalid_i),
    .s_axi_awready_o(s_axi_awready_o),
    .s_axi_wvalid_i (s_axi_wvalid_i),
    .s_axi_wready_o (s_axi_wready_o),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .migrate_hold   (power_migrate_hold)
);
