module tb;

  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic rst_n;
  logic [5:0] done;
  int unsigned scb_errors[6];
  int unsigned errors = 0;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // ==========================================================================
  // FIFOS
  // ==========================================================================
  kz_fifo_scb #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_fifo_4 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o  (done[0]),
      .errors_o(scb_errors[0])
  );

  kz_fifo_scb #(
      .WIDTH(12),
      .DEPTH(3)
  ) u_fifo_3 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o  (done[1]),
      .errors_o(scb_errors[1])
  );

  kz_fifo_scb #(
      .WIDTH(1),
      .DEPTH(1)
  ) u_fifo_1 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o  (done[2]),
      .errors_o(scb_errors[2])
  );

  // Reset arrives at random points of a cycle while traffic runs. The first
  // falling edge comes after time zero so that a random start state is
  // cleared by it.
  initial begin
    rst_n = 1'b1;
    #1ns;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (8) begin
      repeat ($urandom_range(3000, 500)) @(posedge clk);
      #($urandom_range(9) * 1ns);
      rst_n = 1'b0;
      repeat ($urandom_range(3, 1)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
    end
  end

  // ==========================================================================
  // RAMS
  // ==========================================================================
  kz_ram_1p_scb #(
      .DEPTH(64),
      .WIDTH(16)
  ) u_ram_1p (
      .clk_i (clk),
      .done_o  (done[3]),
      .errors_o(scb_errors[3])
  );

  kz_ram_1p_scb #(
      .DEPTH(8),
      .WIDTH(40)
  ) u_ram_1p_wide (
      .clk_i (clk),
      .done_o  (done[4]),
      .errors_o(scb_errors[4])
  );

  kz_ram_2p_scb #(
      .DEPTH(32),
      .WIDTH(8)
  ) u_ram_2p (
      .clk_i (clk),
      .done_o  (done[5]),
      .errors_o(scb_errors[5])
  );

  // ==========================================================================
  // RESET SYNCHRONIZER
  // ==========================================================================
  logic sync_rst_in_n;
  logic sync_rst_out_n;
  int unsigned sync_releases;

  kz_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(sync_rst_in_n),
      .rst_no(sync_rst_out_n)
  );

  // Assertion must pass through at once, release must take exactly two edges
  initial begin
    sync_releases = 0;
    sync_rst_in_n = 1'b1;
    #1ns;
    sync_rst_in_n = 1'b0;
    #1ns;
    if (sync_rst_out_n !== 1'b0) begin
      errors++;
      $error("kz_rst_sync: output not low with the input low");
    end
    repeat (50) begin
      repeat ($urandom_range(6, 3)) @(posedge clk);
      #($urandom_range(8, 1) * 1ns);
      sync_rst_in_n = 1'b1;
      @(posedge clk);
      #1ns;
      if (sync_rst_out_n !== 1'b0) begin
        errors++;
        $error("kz_rst_sync: released after one edge");
      end
      @(posedge clk);
      #1ns;
      if (sync_rst_out_n !== 1'b1) begin
        errors++;
        $error("kz_rst_sync: not released after two edges");
      end
      sync_releases++;
      repeat ($urandom_range(4)) @(posedge clk);
      #($urandom_range(8, 1) * 1ns);
      sync_rst_in_n = 1'b0;
      #1ns;
      if (sync_rst_out_n !== 1'b0) begin
        errors++;
        $error("kz_rst_sync: assertion did not pass through at once");
      end
    end
  end

  // ==========================================================================
  // CLOCK GATE
  // ==========================================================================
  logic icg_en;
  logic icg_test_en;
  logic icg_clk;
  logic icg_expected;
  int unsigned icg_edges;
  int unsigned icg_expected_edges;

  kz_icg u_icg (
      .clk_i    (clk),
      .en_i     (icg_en),
      .test_en_i(icg_test_en),
      .clk_o    (icg_clk)
  );

  // The enables change in both clock phases. A change in the high phase must
  // not reach the gated clock before the next rising edge.
  initial begin
    icg_en             = 1'b0;
    icg_test_en        = 1'b0;
    icg_edges          = 0;
    icg_expected_edges = 0;
    forever begin
      @(posedge clk);
      #1ns;
      icg_en      = 1'($urandom_range(1));
      icg_test_en = $urandom_range(3) == 0;
      #($urandom_range(3) * 1ns);
      if (icg_clk !== icg_expected) begin
        errors++;
        $error("kz_icg: gated clock changed in the high phase");
      end
      @(negedge clk);
      #($urandom_range(3, 1) * 1ns);
      icg_en      = 1'($urandom_range(1));
      icg_test_en = $urandom_range(3) == 0;
    end
  end

  always @(posedge clk) begin
    icg_expected = icg_en | icg_test_en;
    if (icg_expected) begin
      icg_expected_edges++;
    end
  end

  always @(posedge icg_clk) begin
    icg_edges++;
  end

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
    repeat (2) @(posedge clk);
    if (icg_edges != icg_expected_edges || icg_expected_edges == 0) begin
      errors++;
      $error("kz_icg: %0d gated edges, expected %0d", icg_edges, icg_expected_edges);
    end
    if (sync_releases == 0) begin
      errors++;
      $error("kz_rst_sync: never released");
    end
    foreach (scb_errors[i]) errors += scb_errors[i];
    if (errors == 0) $display("PASS common");
    else $error("FAIL common: %0d errors", errors);
    $finish;
  end

endmodule
