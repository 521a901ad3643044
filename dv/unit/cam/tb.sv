module tb;

  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;

  logic        full_done;
  logic        small_done;
  int unsigned full_errors;
  int unsigned small_errors;

  cam_env #(
      .BANK_BYTES  (128),
      .STREAM_COUNT(kz_pkg::STREAMS),
      .SMALL       (1'b0)
  ) u_full (
      .done_o  (full_done),
      .errors_o(full_errors)
  );

  cam_env #(
      .BANK_BYTES  (4),
      .STREAM_COUNT(1),
      .SMALL       (1'b1)
  ) u_small (
      .done_o  (small_done),
      .errors_o(small_errors)
  );

  initial begin
    wait (full_done === 1'b1 && small_done === 1'b1);
    if (full_errors == 0 && small_errors == 0) begin
      $display(
          "PASS cam: %0d cases and %0d tokens at full size, %0d cases and %0d tokens at the proof size (%0d through the choice checker), LZSS input at window 512 %.3f B/cycle on one stream and %.3f switching",
          u_full.cases_run, u_full.tokens_checked, u_small.cases_run, u_small.tokens_checked,
          u_small.g_choice.u_choice_chk.tokens, u_full.one_stream_rate, u_full.switching_rate);
    end else begin
      $error("FAIL cam: %0d errors at full size, %0d at the proof size", full_errors,
             small_errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) #10ns;
    $error("FAIL cam: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
