// Assertions of the Q-Channel handshake, on both the controller and the block side.
module kz_power_chk
  import kz_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      qreqn_i,
    input logic      qacceptn_o,
    input logic      qdeny_o,
    input logic      qactive_o,
    input logic      axis_tvalid_i,
    input logic      axi_arvalid_i,
    input logic      axi_awvalid_i,
    input logic      psel_i,
    input logic      ingest_idle_i,
    input logic      ingest_open_i,
    input logic      build_idle_i,
    input logic      read_idle_i,
    input logic      ingest_flush_o,
    input logic      port_block_o,
    input kz_count_t count_o,
    input kz_irq_t   irq_o
);

  localparam int unsigned ANSWER_CYCLES = 4;

  kz_count_t count_other;
  kz_irq_t   irq_other;

  always_comb begin
    count_other        = count_o;
    count_other.q_deny = 1'b0;
    irq_other          = irq_o;
    irq_other.q_deny   = 1'b0;
  end

  // ==========================================================================
  // CONTROLLER SIDE
  // ==========================================================================
  a_qreqn_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(qreqn_i))
  else $error("kz_power: unknown qreqn_i");

  a_request_from_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      qreqn_i
  ) |-> $past(
      qacceptn_o && !qdeny_o
  ))
  else $error("kz_power: QREQn fell outside Q_RUN");

  a_exit_after_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      qreqn_i
  ) |-> $past(
      qacceptn_o == qdeny_o
  ))
  else $error("kz_power: QREQn rose before QACCEPTn fell or QDENY rose");

  // ==========================================================================
  // BLOCK SIDE
  // ==========================================================================
  a_accept_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      qacceptn_o
  ) |-> $past(
      !qreqn_i && !qdeny_o
  ))
  else $error("kz_power: QACCEPTn fell outside Q_REQUEST");

  a_accept_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      qacceptn_o
  ) |-> $past(
      qreqn_i && !qdeny_o
  ))
  else $error("kz_power: QACCEPTn rose outside Q_EXIT");

  a_deny_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      qdeny_o
  ) |-> $past(
      !qreqn_i && qacceptn_o
  ) && !qreqn_i)
  else $error("kz_power: QDENY rose outside Q_REQUEST");

  a_deny_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      qdeny_o
  ) |-> $past(
      qreqn_i && qacceptn_o
  ))
  else $error("kz_power: QDENY fell outside Q_CONTINUE");

  a_no_accept_with_deny :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(qdeny_o && !qacceptn_o))
  else $error("kz_power: QACCEPTn low with QDENY high");

  a_never_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) qacceptn_o)
  else $error("kz_power: request accepted, which this release does not do");

  a_request_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      qreqn_i
  ) |-> ##[1:ANSWER_CYCLES] qdeny_o)
  else $error("kz_power: request not denied within %0d cycles", ANSWER_CYCLES);

  a_deny_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      qreqn_i
  ) |-> ##[1:ANSWER_CYCLES] !qdeny_o)
  else $error("kz_power: QDENY held %0d cycles after QREQn rose", ANSWER_CYCLES);

  // ==========================================================================
  // EVENTS AND CONTROLS
  // ==========================================================================
  a_deny_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(qdeny_o) |-> $past(count_o.q_deny))
  else $error("kz_power: deny without a count pulse");

  a_count_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o.q_deny |-> !qdeny_o ##1 qdeny_o)
  else $error("kz_power: count pulse without a deny");

  a_irq_with_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o.q_deny == count_o.q_deny)
  else $error("kz_power: Q_DENY interrupt and counter pulses differ");

  a_other_events_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_other == '0 && irq_other == '0)
  else $error("kz_power: event other than a deny");

  a_controls_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !port_block_o && !ingest_flush_o)
  else $error("kz_power: port block or flush raised");

  a_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qactive_o == (axis_tvalid_i || axi_arvalid_i || axi_awvalid_i || psel_i
                  || !ingest_idle_i || !build_idle_i || !read_idle_i || ingest_open_i))
  else $error("kz_power: qactive_o differs from port and unit activity");

endmodule

bind kz_power kz_power_chk u_power_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .qreqn_i       (qreqn_i),
    .qacceptn_o    (qacceptn_o),
    .qdeny_o       (qdeny_o),
    .qactive_o     (qactive_o),
    .axis_tvalid_i (axis_tvalid_i),
    .axi_arvalid_i (axi_arvalid_i),
    .axi_awvalid_i (axi_awvalid_i),
    .psel_i        (psel_i),
    .ingest_idle_i (ingest_idle_i),
    .ingest_open_i (ingest_open_i),
    .build_idle_i  (build_idle_i),
    .read_idle_i   (read_idle_i),
    .ingest_flush_o(ingest_flush_o),
    .port_block_o  (port_block_o),
    .count_o       (count_o),
    .irq_o         (irq_o)
);
