// CRC-32 state update over eight data bytes (byte 0 in data_i[7:0]), built from generated XOR tables.
module kz_crc32_d64
  import kz_crc_tables_pkg::*;
(
    input  logic [31:0] crc_i,
    input  logic [63:0] data_i,
    output logic [31:0] crc_o
);

  // INPUTS THEN SHARED NODES
  logic [D64_SIGNALS-1:0] net;

  assign net[31:0]  = crc_i;
  assign net[95:32] = data_i;

  // XOR NODES
  for (genvar node = 0; node < D64_NODES; node++) begin : g_node
    assign net[D64_INPUTS+node] = net[D64_NODE_A[node]] ^ net[D64_NODE_B[node]];
  end

  // OUTPUT ROOTS
  for (genvar bit_index = 0; bit_index < 32; bit_index++) begin : g_out
    assign crc_o[bit_index] = net[D64_ROOT[bit_index]];
  end

endmodule
