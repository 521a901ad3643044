// Two-entry register slice for a valid/ready stream.
module kz_axis_slice #(
    parameter int unsigned DATA_W = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [DATA_W-1:0] in_data_i,

    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [DATA_W-1:0] out_data_o
);

  // ==========================================================================
  // HANDSHAKES
  // ==========================================================================
  // The input is ready while the skid entry is empty, so in_ready_o is a flop
  // output and never depends on in_valid_i or out_ready_i.
  logic              out_valid_q;
  logic [DATA_W-1:0] out_data_q;
  logic [DATA_W-1:0] out_data_d;
  logic              skid_valid_q;
  logic [DATA_W-1:0] skid_data_q;
  logic              in_take;
  logic              out_load;
  logic              out_data_en;
  logic              out_valid_en;
  logic              skid_valid_en;
  logic              skid_data_en;

  assign in_ready_o   = !skid_valid_q;
  assign out_valid_o  = out_valid_q;
  assign out_data_o   = out_data_q;

  assign in_take      = in_valid_i && in_ready_o;
  assign out_load     = !out_valid_q || out_ready_i;

  // ==========================================================================
  // OUTPUT ENTRY
  // ==========================================================================
  // A held skid beat is older than any input beat, so it moves first.
  assign out_data_d   = skid_valid_q ? skid_data_q : in_data_i;
  assign out_data_en  = out_load && (skid_valid_q || in_take);
  assign out_valid_en = out_load && (out_valid_q || skid_valid_q || in_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_valid_en) begin
      out_valid_q <= skid_valid_q || in_take;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_data_q <= '0;
    end else if (out_data_en) begin
      out_data_q <= out_data_d;
    end
  end

  // ==========================================================================
  // SKID ENTRY
  // ==========================================================================
  assign skid_valid_en = (skid_valid_q && out_load) || (in_take && !out_load);
  assign skid_data_en  = in_take && !out_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else if (skid_valid_en) begin
      skid_valid_q <= !out_load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_data_q <= '0;
    end else if (skid_data_en) begin
      skid_data_q <= in_data_i;
    end
  end

endmodule
