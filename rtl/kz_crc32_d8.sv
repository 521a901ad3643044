// CRC-32 state update over one data byte, built from generated XOR tables.
module kz_crc32_d8
  import kz_crc_tables_pkg::*;
(
    input  logic [31:0] crc_i,
    input  logic [ 7:0] data_i,
    output logic [31:0] crc_o
);

  // INPUTS THEN SHARED NODES
  logic [D8_SIGNALS-1:0] net;

  assign net[31:0]  = crc_i;
  assign net[39:32] = data_i;

  // XOR NODES
  for (genvar node = 0; node < D8_NODES; node++) begin : g_node
    assign net[D8_INPUTS+node] = net[D8_NODE_A[node]] ^ net[D8_NODE_B[node]];
  end

  // OUTPUT ROOTS
  for (genvar bit_index = 0; bit_index < 32; bit_index++) begin : g_out
    assign crc_o[bit_index] = net[D8_ROOT[bit_index]];
  end

endmodule
