// Clock gate with a test enable, the library's latch-based cell in synthesis.
module kz_icg (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  logic gate_en;

  assign gate_en = en_i | test_en_i;

`ifdef SYNTHESIS

  sg13g2_lgcp_1 u_cell (
      .CLK (clk_i),
      .GATE(gate_en),
      .GCLK(clk_o)
  );

`else

  logic gate_en_latched;

  always_latch begin
    if (!clk_i) begin
      gate_en_latched = gate_en;
    end
  end

  assign clk_o = clk_i & gate_en_latched;

`endif

endmodule
