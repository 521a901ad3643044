`timescale 1ns / 1ps

module kz_tb;
  import kz_tb_pkg::*;

  localparam realtime HalfPeriod = 6.25ns;  // 80 MHz

  logic clk = 1'b0;

  // INTERFACES
  kz_ctl_if ctl (.clk_i(clk));

  // The clock stops low while ctl.clk_stop is set, with no short pulse
  always #(HalfPeriod) if (clk || !ctl.clk_stop) clk = ~clk;
  kz_axis_if axis (
      .clk_i (clk),
      .rst_ni(ctl.rst_n)
  );
  kz_host_axi_if host (
      .clk_i (clk),
      .rst_ni(ctl.rst_n)
  );
  kz_cold_axi_if cold (
      .clk_i (clk),
      .rst_ni(ctl.rst_n)
  );
  kz_apb_if apb (
      .clk_i (clk),
      .rst_ni(ctl.rst_n)
  );
  kz_q_if q (
      .clk_i (clk),
      .rst_ni(ctl.rst_n)
  );

  // DESIGN
  kz_top u_dut (
      .clk_i          (clk),
      .rst_ni         (ctl.rst_n),
      .s_axis_tdata_i (axis.tdata),
      .s_axis_tkeep_i (axis.tkeep),
      .s_axis_tlast_i (axis.tlast),
      .s_axis_tid_i   (axis.tid),
      .s_axis_tvalid_i(axis.tvalid),
      .s_axis_tready_o(axis.tready),
      .s_axi_awid_i   (host.awid),
      .s_axi_awaddr_i (host.awaddr),
      .s_axi_awlen_i  (host.awlen),
      .s_axi_awsize_i (host.awsize),
      .s_axi_awburst_i(host.awburst),
      .s_axi_awvalid_i(host.awvalid),
      .s_axi_awready_o(host.awready),
      .s_axi_wdata_i  (host.wdata),
      .s_axi_wstrb_i  (host.wstrb),
      .s_axi_wlast_i  (host.wlast),
      .s_axi_wvalid_i (host.wvalid),
      .s_axi_wready_o (host.wready),
      .s_axi_bid_o    (host.bid),
      .s_axi_bresp_o  (host.bresp),
      .s_axi_bvalid_o (host.bvalid),
      .s_axi_bready_i (host.bready),
      .s_axi_arid_i   (host.arid),
      .s_axi_araddr_i (host.araddr),
      .s_axi_arlen_i  (host.arlen),
      .s_axi_arsize_i (host.arsize),
      .s_axi_arburst_i(host.arburst),
      .s_axi_arvalid_i(host.arvalid),
      .s_axi_arready_o(host.arready),
      .s_axi_rid_o    (host.rid),
      .s_axi_rdata_o  (host.rdata),
      .s_axi_rresp_o  (host.rresp),
      .s_axi_rlast_o  (host.rlast),
      .s_axi_rvalid_o (host.rvalid),
      .s_axi_rready_i (host.rready),
      .m_axi_awid_o   (cold.awid),
      .m_axi_awaddr_o (cold.awaddr),
      .m_axi_awlen_o  (cold.awlen),
      .m_axi_awsize_o (cold.awsize),
      .m_axi_awburst_o(cold.awburst),
      .m_axi_awvalid_o(cold.awvalid),
      .m_axi_awready_i(cold.awready),
      .m_axi_wdata_o  (cold.wdata),
      .m_axi_wstrb_o  (cold.wstrb),
      .m_axi_wlast_o  (cold.wlast),
      .m_axi_wvalid_o (cold.wvalid),
      .m_axi_wready_i (cold.wready),
      .m_axi_bid_i    (cold.bid),
      .m_axi_bresp_i  (cold.bresp),
      .m_axi_bvalid_i (cold.bvalid),
      .m_axi_bready_o (cold.bready),
      .m_axi_arid_o   (cold.arid),
      .m_axi_araddr_o (cold.araddr),
      .m_axi_arlen_o  (cold.arlen),
      .m_axi_arsize_o (cold.arsize),
      .m_axi_arburst_o(cold.arburst),
      .m_axi_arvalid_o(cold.arvalid),
      .m_axi_arready_i(cold.arready),
      .m_axi_rid_i    (cold.rid),
      .m_axi_rdata_i  (cold.rdata),
      .m_axi_rresp_i  (cold.rresp),
      .m_axi_rlast_i  (cold.rlast),
      .m_axi_rvalid_i (cold.rvalid),
      .m_axi_rready_o (cold.rready),
      .psel_i         (apb.psel),
      .penable_i      (apb.penable),
      .pwrite_i       (apb.pwrite),
      .paddr_i        (apb.paddr),
      .pwdata_i       (apb.pwdata),
      .pstrb_i        (apb.pstrb),
      .pprot_i        (apb.pprot),
      .prdata_o       (apb.prdata),
      .pready_o       (apb.pready),
      .pslverr_o      (apb.pslverr),
      .qreqn_i        (q.qreqn),
      .qacceptn_o     (q.qacceptn),
      .qdeny_o        (q.qdeny),
      .qactive_o      (q.qactive),
      .irq_o          (ctl.irq)
  );

  // FRAME MONITOR
  // Observes the hot tier's write port and the tier table's commit port by hierarchical reference
  kz_tb_frame_probe u_frames (
      .clk_i           (clk),
      .rst_ni          (ctl.rst_n),
      .alloc_valid_i   (u_dut.u_hot.alloc_valid_i),
      .alloc_ready_i   (u_dut.u_hot.alloc_ready_o),
      .alloc_page_i    (u_dut.u_hot.alloc_page_o),
      .alloc_has_prev_i(u_dut.u_hot.alloc_has_prev_i),
      .alloc_prev_i    (u_dut.u_hot.alloc_prev_i),
      .wr_valid_i      (u_dut.u_hot.wr_valid_i),
      .wr_i            (u_dut.u_hot.wr_i),
      .free_valid_i    (u_dut.u_hot.free_valid_i),
      .free_ready_i    (u_dut.u_hot.free_ready_o),
      .free_i          (u_dut.u_hot.free_i),
      .commit_valid_i  (u_dut.u_tier.commit_valid_i),
      .commit_ready_i  (u_dut.u_tier.commit_ready_o),
      .commit_i        (u_dut.u_tier.commit_i)
  );

  // ENCODE PATH LINKS
  // The link wires named in the contracts between the encode units, for the input rate breakdown
  always @(posedge clk) begin
    link_count({u_dut.cam_build_valid === 1'b1, u_dut.ts_cam_valid === 1'b1,
                u_dut.ingest_ts_valid === 1'b1},
               {u_dut.build_cam_ready === 1'b1, u_dut.cam_ts_ready === 1'b1,
                u_dut.ts_ingest_ready === 1'b1});
  end

  // IDLE INPUTS AT TIME ZERO
  initial begin
    ctl.rst_n    = 1'b1;
    axis.tvalid  = 1'b0;
    axis.tdata   = '0;
    axis.tkeep   = '0;
    axis.tlast   = 1'b0;
    axis.tid     = '0;
    host.awvalid = 1'b0;
    host.awid    = '0;
    host.awaddr  = '0;
    host.awlen   = '0;
    host.awsize  = '0;
    host.awburst = '0;
    host.wvalid  = 1'b0;
    host.wdata   = '0;
    host.wstrb   = '0;
    host.wlast   = 1'b0;
    host.bready  = 1'b0;
    host.arvalid = 1'b0;
    host.arid    = '0;
    host.araddr  = '0;
    host.arlen   = '0;
    host.arsize  = '0;
    host.arburst = '0;
    host.rready  = 1'b0;
    cold.awready = 1'b0;
    cold.wready  = 1'b0;
    cold.bvalid  = 1'b0;
    cold.bid     = '0;
    cold.bresp   = '0;
    cold.arready = 1'b0;
    cold.rvalid  = 1'b0;
    cold.rid     = '0;
    cold.rdata   = '0;
    cold.rresp   = '0;
    cold.rlast   = 1'b0;
    apb.psel     = 1'b0;
    apb.penable  = 1'b0;
    apb.pwrite   = 1'b0;
    apb.paddr    = '0;
    apb.pwdata   = '0;
    apb.pstrb    = '0;
    apb.pprot    = '0;
    q.qreqn      = 1'b1;
  end

  // CYCLE COUNT AND WATCHDOG
  always @(posedge clk) begin
    tb_cycle++;
    if (watchdog_cycles != 0 && tb_cycle >= watchdog_cycles) begin
      tb_fail($sformatf("watchdog: test still running after %0d cycles", tb_cycle));
      $display("TEST %s FAILED", tb_test_name);
      $finish;
    end
  end

  // PORTS IN RESET AND IN THE SWEEP
  // Edges are counted from the first one that samples rst_ni high. The block leaves reset on the
  // second and sweeps for 1,024 cycles, so a transfer on edge 1,025 or earlier is an error.
  // A two-state random start can begin with the synchronized reset already low, so the flops see
  // no reset edge before the first clock. The first edge of the power-on reset is therefore not
  // checked; every later reset is checked from its first edge.
  int unsigned edges_since_release = 0;
  bit          seen_reset = 0;
  bit          power_on_edge_done = 0;

  always @(posedge clk) begin
    logic [4:0] transfers;
    transfers = {
      apb.psel && apb.penable && apb.pready,
      host.wvalid && host.wready,
      host.awvalid && host.awready,
      host.arvalid && host.arready,
      axis.tvalid && axis.tready
    };
    if (ctl.rst_n !== 1'b1) begin
      edges_since_release = 0;
      if (ctl.rst_n === 1'b0 && seen_reset) power_on_edge_done = 1;
      if (ctl.rst_n === 1'b0) seen_reset = 1;
    end else if (edges_since_release < 32'hFFFF_FFFF) begin
      edges_since_release++;
      power_on_edge_done = 1;
    end

    if (power_on_edge_done &&
        (ctl.rst_n !== 1'b1 || edges_since_release < SYNC_EDGES + SWEEP_CYCLES)) begin
      if (axis.tready !== 1'b0 || host.awready !== 1'b0 || host.wready !== 1'b0 ||
          host.arready !== 1'b0)
        tb_fail($sformatf(
                "ready high in reset or in the sweep (edge %0d): tready %b awready %b wready %b arready %b",
                edges_since_release,
                axis.tready,
                host.awready,
                host.wready,
                host.arready
                ));
      if (apb.psel && apb.penable && apb.pready !== 1'b0)
        tb_fail($sformatf("pready high in reset or in the sweep (edge %0d)", edges_since_release));
    end

    if (ctl.rst_n === 1'b1) begin
      for (int port = 0; port < 5; port++) begin
        if (transfers[port] === 1'b1 && !first_accept_seen[port]) begin
          first_accept_seen[port] = 1;
          first_accept_edge[port] = edges_since_release;
        end
      end
    end
  end

  // KNOWN OUTPUTS AND QACTIVE
  always @(posedge clk) begin
    if (power_on_edge_done) begin
      if ($isunknown(
              {axis.tready, host.awready, host.wready, host.bvalid, host.arready, host.rvalid}
          ) || $isunknown(
              {cold.awvalid, cold.wvalid, cold.arvalid, cold.bready, cold.rready}
          ) || $isunknown(
              {apb.pready, q.qacceptn, q.qdeny, q.qactive, ctl.irq}
          ))
        tb_fail("a control output of the block is unknown");
      if (ctl.rst_n === 1'b1 && (axis.tvalid || host.arvalid || host.awvalid || host.wvalid || apb.psel) &&
          q.qactive !== 1'b1)
        tb_fail("qactive_o low with a port valid high");
    end
  end

  // TEST
  initial begin
    kz_env env;
    kz_test test;
    string name;
    longint unsigned limit;

    if (!$value$plusargs("TEST=%s", name)) name = "raw_random";
    if ($value$plusargs("WATCHDOG=%d", limit)) watchdog_cycles = limit;
    tb_test_name = name;
    env = new(ctl, axis, host, cold, apb, q);
    test = create_test(name, env);
    if (test == null) begin
      $error("unknown test %s", name);
      $display("TEST %s FAILED", name);
      $finish;
    end
    test.run();
    $finish;
  end

endmodule
