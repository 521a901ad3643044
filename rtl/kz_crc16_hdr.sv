// Header check: CRC-16 of header bytes 0-17 (byte 0 in data_i[7:0]), built from generated XOR tables.
module kz_crc16_hdr
  import kz_crc_tables_pkg::*;
(
    input  logic [143:0] data_i,
    output logic [ 15:0] check_o
);

  // INPUTS THEN SHARED NODES
  logic [H144_SIGNALS-1:0] net;

  assign net[143:0] = data_i;

  // XOR NODES
  for (genvar node = 0; node < H144_NODES; node++) begin : g_node
    assign net[H144_INPUTS+node] = net[H144_NODE_A[node]] ^ net[H144_NODE_B[node]];
  end

  // OUTPUT ROOTS
  // The initial value 0xFFFF only adds the check of an all-zero header.
  for (genvar bit_index = 0; bit_index < 16; bit_index++) begin : g_out
    assign check_o[bit_index] = net[H144_ROOT[bit_index]] ^ H144_CONSTANT[bit_index];
  end

endmodule
