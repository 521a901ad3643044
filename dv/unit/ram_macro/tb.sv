module tb;

  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic clk;
  logic [4:0] done;
  int unsigned scb_errors[5];

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // ==========================================================================
  // MACRO SHAPES
  // ==========================================================================
  kz_ram_1p_scb #(
      .DEPTH(2048),
      .WIDTH(64)
  ) u_ram_2048x64 (
      .clk_i (clk),
      .done_o  (done[0]),
      .errors_o(scb_errors[0])
  );

  kz_ram_1p_scb #(
      .DEPTH(1024),
      .WIDTH(64)
  ) u_ram_1024x64 (
      .clk_i (clk),
      .done_o  (done[1]),
      .errors_o(scb_errors[1])
  );

  kz_ram_1p_scb #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_ram_64x64 (
      .clk_i (clk),
      .done_o  (done[2]),
      .errors_o(scb_errors[2])
  );

  kz_ram_2p_scb #(
      .DEPTH(512),
      .WIDTH(32)
  ) u_ram_512x32 (
      .clk_i (clk),
      .done_o  (done[3]),
      .errors_o(scb_errors[3])
  );

  // ==========================================================================
  // FLOP FALLBACK
  // ==========================================================================
  kz_ram_1p_scb #(
      .DEPTH(16),
      .WIDTH(12)
  ) u_ram_16x12 (
      .clk_i (clk),
      .done_o  (done[4]),
      .errors_o(scb_errors[4])
  );

  // ==========================================================================
  // END OF TEST
  // ==========================================================================
  initial begin
    fork
      begin
        wait (&done);
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "watchdog: not done after %0d cycles", WATCHDOG_CYCLES);
      end
    join_any
    disable fork;
    if (scb_errors.sum() == 0) $display("PASS ram_macro");
    else $error("FAIL ram_macro: %0d errors", scb_errors.sum());
    $finish;
  end

endmodule
