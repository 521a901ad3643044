// Assertions of the register block and of the APB master that drives it.
module kz_regs_chk
  import kz_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  init_done_i,
    input logic                                  q_stopped_i,
    input logic                                  psel_i,
    input logic                                  penable_i,
    input logic                                  pwrite_i,
    input logic           [APB_ADDR_W-1:0]       paddr_i,
    input logic           [APB_DATA_W-1:0]       pwdata_i,
    input logic                                  pready_o,
    input logic                                  pslverr_o,
    /* verilator lint_off UNUSEDSIGNAL */  // only ranged fields and the op are checked
    input kz_cfg_t                               cfg_o,
    input kz_stream_cfg_t [   STREAMS-1:0]       stream_cfg_o,
    input kz_cmd_t                               cmd_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                  cmd_held_o,
    input logic                                  irq_o,
    input logic                                  status_req_valid_o,
    input logic           [  STREAM_W-1:0]       status_req_stream_o,
    input logic                                  status_rsp_valid_i,
    input logic                                  dir_req_valid_o,
    input kz_frame_idx_t                         dir_req_idx_o,
    input logic                                  dir_rsp_valid_i,
    input logic           [  COUNTERS-1:0]       count_pulse,
    input logic           [  COUNTERS-1:0][31:0] counter_value,
    input logic           [      IRQS-1:0]       irq_status_q,
    input logic           [      IRQS-1:0]       irq_enable_q
);

  localparam int unsigned HOT_HIGH_MAX = 190;
  localparam int unsigned COLD_BLOCKS_MAX = 1 << COLD_BLOCK_W;

  // ==========================================================================
  // OUTSTANDING REQUESTS
  // ==========================================================================
  logic status_wait_q;
  logic dir_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_wait_q <= 1'b0;
      dir_wait_q    <= 1'b0;
    end else begin
      status_wait_q <= (status_wait_q || status_req_valid_o) && !status_rsp_valid_i;
      dir_wait_q    <= (dir_wait_q || dir_req_valid_o) && !dir_rsp_valid_i;
    end
  end

  // ==========================================================================
  // APB MASTER
  // ==========================================================================
  a_master_enable_with_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i)
  else $error("kz_regs: penable_i without psel_i");

  a_master_setup_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      penable_i
  ) |-> $past(
      psel_i && !penable_i
  ))
  else $error("kz_regs: access phase without setup phase");

  a_master_setup_to_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && !penable_i |=> psel_i && penable_i
                           && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ))
  else $error("kz_regs: setup phase not followed by its access phase");

  a_master_holds_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && penable_i && !pready_o |=> psel_i && penable_i
                                       && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ))
  else $error("kz_regs: APB access changed before pready_o");

  a_master_ends_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && penable_i && pready_o |=> !penable_i)
  else $error("kz_regs: penable_i held after the transfer");

  a_master_select_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(psel_i))
  else $error("kz_regs: unknown psel_i");

  a_master_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i |-> !$isunknown(
      {penable_i, pwrite_i, paddr_i}
  ))
  else $error("kz_regs: unknown APB control");

  // ==========================================================================
  // APB SLAVE
  // ==========================================================================
  a_wait_for_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_i |-> !pready_o)
  else $error("kz_regs: pready_o before init done");

  a_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i)
  else $error("kz_regs: pready_o outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o)
  else $error("kz_regs: pslverr_o without pready_o");

  a_ready_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |=> !pready_o)
  else $error("kz_regs: pready_o held for a second cycle");

  a_wait_for_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_wait_q || status_req_valid_o |-> !pready_o)
  else $error("kz_regs: STREAM_STATUS answered before the status response");

  a_wait_for_dir :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dir_wait_q || dir_req_valid_o |-> !pready_o)
  else $error("kz_regs: DIR_INDEX write answered before the entry");

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {pready_o, pslverr_o, irq_o, status_req_valid_o, dir_req_valid_o, cmd_o.op}
  ))
  else $error("kz_regs: unknown output");

  // ==========================================================================
  // STATUS AND DIRECTORY REQUESTS
  // ==========================================================================
  a_status_req_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_req_valid_o |-> init_done_i && !status_wait_q ##1 !status_req_valid_o)
  else $error("kz_regs: status request not a single pulse");

  a_status_req_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_req_valid_o |-> psel_i && penable_i && !pwrite_i
                         && paddr_i[11:8] == REG_STREAM_STATUS_BASE[11:8]
                         && status_req_stream_o == paddr_i[2+:STREAM_W])
  else $error("kz_regs: status request outside a STREAM_STATUS read");

  a_status_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_rsp_valid_i |-> status_wait_q || status_req_valid_o)
  else $error("kz_regs: status response without a request");

  a_dir_req_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dir_req_valid_o |-> init_done_i && !dir_wait_q ##1 !dir_req_valid_o)
  else $error("kz_regs: directory request not a single pulse");

  a_dir_req_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dir_req_valid_o |-> psel_i && penable_i && pwrite_i && paddr_i == REG_DIR_INDEX
                      && dir_req_idx_o == pwdata_i[FRAME_IDX_W-1:0])
  else $error("kz_regs: directory request outside a DIR_INDEX write");

  a_dir_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dir_rsp_valid_i |-> dir_wait_q || dir_req_valid_o)
  else $error("kz_regs: directory response without a request");

  // ==========================================================================
  // COMMANDS
  // ==========================================================================
  a_cmd_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_o.op != CMD_NONE |=> cmd_o.op == CMD_NONE)
  else $error("kz_regs: command held for a second cycle");

  a_cmd_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_o.op <= CMD_REQUEUE)
  else $error("kz_regs: illegal command op %0d", cmd_o.op);

  a_cmd_from_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_o.op != CMD_NONE |-> $past(
      psel_i && penable_i && pwrite_i && paddr_i == REG_CMD
  ) || $past(
      cmd_held_o && !q_stopped_i
  ))
  else $error("kz_regs: command without a CMD write or a held command");

  a_cmd_not_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) q_stopped_i && $past(
      q_stopped_i
  ) |-> cmd_o.op == CMD_NONE)
  else $error("kz_regs: command sent while stopped");

  a_held_from_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      cmd_held_o
  ) |-> $past(
      q_stopped_i || cmd_o.op != CMD_NONE
  ))
  else $error("kz_regs: command held outside the stopped state");

  // ==========================================================================
  // CONFIGURATION RANGES
  // ==========================================================================
  a_frame_limit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_o.frame_limit >= RAW_LEN_W'(FRAME_LIMIT_MIN)
    && cfg_o.frame_limit <= RAW_LEN_W'(FRAME_LIMIT_MAX))
  else $error("kz_regs: FRAME_LIMIT %0d out of range", cfg_o.frame_limit);

  a_hot_wm_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_o.hot_low != '0 && cfg_o.hot_low < cfg_o.hot_high
    && cfg_o.hot_high <= PAGE_COUNT_W'(HOT_HIGH_MAX))
  else $error("kz_regs: HOT_WM %0d/%0d out of range", cfg_o.hot_low, cfg_o.hot_high);

  a_cold_blocks_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_o.cold_blocks >= (COLD_BLOCK_W + 1)'(COLD_BLOCKS_MIN)
    && cfg_o.cold_blocks <= (COLD_BLOCK_W + 1)'(COLD_BLOCKS_MAX))
  else $error("kz_regs: COLD_BLOCKS %0d out of range", cfg_o.cold_blocks);

  a_q_policy_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_o.q_policy <= Q_POLICY_RETAIN)
  else $error("kz_regs: Q_POLICY %0d out of range", cfg_o.q_policy);

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    a_window_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_cfg_o[stream].window <= WINDOW_512)
    else $error("kz_regs: stream %0d window out of range", stream);
  end

  // ==========================================================================
  // COUNTERS AND INTERRUPTS
  // ==========================================================================
  // Each counter's next value is kept in a flop of the checker rather than
  // taken with $past, so no comparison reaches across an asynchronous reset.
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    logic        step_valid_q;
    logic [31:0] step_value_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step_valid_q <= 1'b0;
        step_value_q <= '0;
      end else begin
        step_valid_q <= 1'b1;
        step_value_q <= counter_value[index] + 32'(count_pulse[index]);
      end
    end

    a_counter_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_valid_q |-> counter_value[index] == step_value_q)
    else $error("kz_regs: counter %0d did not follow its increments", index);
  end

  a_irq_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(irq_status_q & irq_enable_q))
  else $error("kz_regs: irq_o differs from IRQ_STATUS & IRQ_ENABLE");

endmodule

bind kz_regs kz_regs_chk u_regs_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .init_done_i        (init_done_i),
    .q_stopped_i        (q_stopped_i),
    .psel_i             (psel_i),
    .penable_i          (penable_i),
    .pwrite_i           (pwrite_i),
    .paddr_i            (paddr_i),
    .pwdata_i           (pwdata_i),
    .pready_o           (pready_o),
    .pslverr_o          (pslverr_o),
    .cfg_o              (cfg_o),
    .stream_cfg_o       (stream_cfg_o),
    .cmd_o              (cmd_o),
    .cmd_held_o         (cmd_held_o),
    .irq_o              (irq_o),
    .status_req_valid_o (status_req_valid_o),
    .status_req_stream_o(status_req_stream_o),
    .status_rsp_valid_i (status_rsp_valid_i),
    .dir_req_valid_o    (dir_req_valid_o),
    .dir_req_idx_o      (dir_req_idx_o),
    .dir_rsp_valid_i    (dir_rsp_valid_i),
    .count_pulse        (count_pulse),
    .counter_value      (counter_value),
    .irq_status_q       (irq_status_q),
    .irq_enable_q       (irq_enable_q)
);
