// Assertions of the two-entry register slice.
module kz_axis_slice_chk #(
    parameter int unsigned DATA_W = 8
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              in_valid_i,
    input logic              in_ready_o,
    input logic [DATA_W-1:0] in_data_i,
    input logic              out_valid_o,
    input logic              out_ready_i,
    input logic [DATA_W-1:0] out_data_o
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned INDEX_W = $clog2(DEPTH);

  logic       push;
  logic       pop;
  logic       out_stalled;
  logic [2:0] controls;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;
  assign out_stalled = out_valid_o && !out_ready_i;
  assign controls    = {in_valid_i, in_ready_o, out_valid_o};

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // SHADOW QUEUE
  // ==========================================================================
  // Beats are kept in arrival order from the input handshakes alone, with the
  // oldest in entry 0.
  logic [ DATA_W-1:0] shadow_q[DEPTH];
  logic [ DATA_W-1:0] shadow_d[DEPTH];
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;

  always_comb begin
    shadow_d = shadow_q;
    count_d  = count_q;
    if (pop && count_q != '0) begin
      for (int unsigned i = 0; i + 1 < DEPTH; i++) begin
        shadow_d[i] = shadow_q[i+1];
      end
      count_d = count_q - 1'b1;
    end
    if (push && 32'(count_d) < DEPTH) begin
      shadow_d[INDEX_W'(count_d)] = in_data_i;
      count_d                     = count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    shadow_q <= shadow_d;
  end

  // ==========================================================================
  // CONTROLS KNOWN
  // ==========================================================================
  a_controls_known :
  assert property (!$isunknown(controls))
  else $error("kz_axis_slice: unknown control");

  a_out_ready_known :
  assert property (out_valid_o |-> !$isunknown(out_ready_i))
  else $error("kz_axis_slice: unknown out_ready_i while out_valid_o");

  // ==========================================================================
  // FULL AND EMPTY
  // ==========================================================================
  a_push_room :
  assert property (push |-> 32'(count_q) < DEPTH || pop)
  else $error("kz_axis_slice: beat taken with both entries held");

  a_pop_held :
  assert property (pop |-> count_q != '0)
  else $error("kz_axis_slice: beat sent with no beat held");

  // Full throughput needs ready whenever an entry is free.
  a_ready_when_room :
  assert property (in_ready_o == (32'(count_q) < DEPTH))
  else $error("kz_axis_slice: ready does not match the %0d beats held", count_q);

  a_valid_when_held :
  assert property (out_valid_o == (count_q != '0))
  else $error("kz_axis_slice: valid does not match the %0d beats held", count_q);

  // ==========================================================================
  // ORDER AND STABILITY
  // ==========================================================================
  a_out_oldest :
  assert property (out_valid_o |-> out_data_o == shadow_q[0])
  else $error("kz_axis_slice: output is not the oldest beat held");

  a_out_held :
  assert property (out_stalled |=> out_valid_o && $stable(out_data_o))
  else $error("kz_axis_slice: output changed before it was taken");

endmodule

bind kz_axis_slice kz_axis_slice_chk #(
    .DATA_W(DATA_W)
) u_axis_slice_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o)
);
