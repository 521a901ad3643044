module kz_fifo_scb #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int unsigned errors_o
);

  int unsigned errors = 0;
  assign errors_o = errors;

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic                      in_valid;
  logic                      in_ready;
  logic        [  WIDTH-1:0] in_data;
  logic                      out_valid;
  logic                      out_ready;
  logic        [  WIDTH-1:0] out_data;
  logic        [COUNT_W-1:0] count;

  logic        [  WIDTH-1:0] model_queue  [$];
  int unsigned               push_percent;
  int unsigned               pop_percent;
  int unsigned               pushes;
  int unsigned               pops;

  kz_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  // Inputs change on the falling edge. The rates drift every 200 cycles so
  // that the queue runs full, empty and in between.
  initial begin
    in_valid     = 1'b0;
    in_data      = '0;
    out_ready    = 1'b0;
    push_percent = 50;
    pop_percent  = 50;
    done_o       = 1'b0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      if (cycle % 200 == 0) begin
        push_percent = $urandom_range(100, 5);
        pop_percent  = $urandom_range(100, 5);
      end
      in_valid  = $urandom_range(99) < push_percent;
      in_data   = WIDTH'({$urandom, $urandom});
      out_ready = $urandom_range(99) < pop_percent;
    end
    @(negedge clk_i);
    in_valid  = 1'b0;
    out_ready = 1'b0;
    if (pushes == 0 || pops == 0 || pushes < CYCLES / 10) begin
      errors++;
      $error("kz_fifo_scb DEPTH=%0d: too little traffic (%0d pushes, %0d pops)", DEPTH, pushes,
             pops);
    end
    done_o = 1'b1;
  end

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  always @(negedge rst_ni) begin
    model_queue.delete();
    #1ns;
    if (out_valid !== 1'b0 || in_ready !== 1'b1 || count !== '0) begin
      errors++;
      $error("kz_fifo_scb DEPTH=%0d: not empty right after reset asserted", DEPTH);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (count !== COUNT_W'(model_queue.size())) begin
        errors++;
        $error("kz_fifo_scb DEPTH=%0d: count %0d, expected %0d", DEPTH, count, model_queue.size());
      end
      if (out_valid !== (model_queue.size() != 0)) begin
        errors++;
        $error("kz_fifo_scb DEPTH=%0d: out_valid %b with %0d entries", DEPTH, out_valid,
               model_queue.size());
      end
      if (in_ready !== (model_queue.size() < DEPTH)) begin
        errors++;
        $error("kz_fifo_scb DEPTH=%0d: in_ready %b with %0d entries", DEPTH, in_ready,
               model_queue.size());
      end

      if (out_valid && out_ready && model_queue.size() != 0) begin
        if (out_data !== model_queue[0]) begin
          errors++;
          $error("kz_fifo_scb DEPTH=%0d: popped %h, expected %h", DEPTH, out_data, model_queue[0]);
        end
        void'(model_queue.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        model_queue.push_back(in_data);
        pushes++;
      end
    end
  end

endmodule
