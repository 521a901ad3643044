// Power control: Q-Channel endpoint that denies every quiescence request in this release.
module kz_power
  import kz_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // Q_POLICY and Q_TIMEOUT apply once requests can be accepted
    input kz_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Q-Channel
    input  logic qreqn_i,
    output logic qacceptn_o,
    output logic qdeny_o,
    output logic qactive_o,

    // Port and unit activity
    input logic axis_tvalid_i,
    input logic axi_arvalid_i,
    input logic axi_awvalid_i,
    input logic psel_i,
    input logic ingest_idle_i,
    input logic ingest_open_i,
    input logic build_idle_i,
    input logic read_idle_i,

    output logic      ingest_flush_o,
    output logic      port_block_o,
    output kz_count_t count_o,
    output kz_irq_t   irq_o
);

  // ==========================================================================
  // REQUEST SYNCHRONIZER
  // ==========================================================================
  logic [1:0] qreqn_sync_q;
  logic       qreqn_s2;

  // The controller may run on another clock. These two flops have no enable,
  // because an enable mux would put the asynchronous input through logic
  // ahead of the first flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) qreqn_sync_q <= 2'b11;
    else qreqn_sync_q <= {qreqn_sync_q[0], qreqn_i};
  end

  assign qreqn_s2 = qreqn_sync_q[1];

  // ==========================================================================
  // DENY HANDSHAKE
  // ==========================================================================
  logic qdeny_q;
  logic qdeny_en;
  logic deny_pulse;

  // RUN -> REQUEST -> DENIED -> CONTINUE -> RUN. QDENY follows the
  // synchronized request one cycle later, so it rises only after QREQn has
  // been seen low and falls only after it has been seen high again.
  assign qdeny_en   = qdeny_q == qreqn_s2;
  assign deny_pulse = !qreqn_s2 && !qdeny_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) qdeny_q <= 1'b0;
    else if (qdeny_en) qdeny_q <= !qreqn_s2;
  end

  assign qacceptn_o = 1'b1;
  assign qdeny_o = qdeny_q;

  // ==========================================================================
  // ACTIVITY
  // ==========================================================================
  // Combinational from the ports, so it works while unit clocks are gated
  assign qactive_o = axis_tvalid_i
                  || axi_arvalid_i
                  || axi_awvalid_i
                  || psel_i
                  || !ingest_idle_i
                  || !build_idle_i
                  || !read_idle_i
                  || ingest_open_i;

  // ==========================================================================
  // UNIT CONTROLS AND EVENTS
  // ==========================================================================
  assign ingest_flush_o = 1'b0;
  assign port_block_o = 1'b0;

  always_comb begin
    count_o        = '0;
    count_o.q_deny = deny_pulse;
    irq_o          = '0;
    irq_o.q_deny   = deny_pulse;
  end

endmodule
