// Types shared by the decompressor's fetch, LZSS and time-series stages.
package kz_decomp_pkg;

  import kz_pkg::*;

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int unsigned POS_W = 13;  // byte of a frame image or of decoded output
  localparam int unsigned WORDNUM_W = POS_W - 3;  // word of a frame image
  localparam int unsigned TAKE_W = 2;  // payload bytes taken in a cycle, 0 to 3
  localparam int unsigned HIST_W = 9;  // 512-byte history
  localparam int unsigned MATCH_LEN_W = 6;  // 3 to 34
  localparam int unsigned RECORDS_W = 10;  // TS records in a frame, up to 512
  localparam int unsigned STAGE_RD_LATENCY = 2;  // cycles from a staging read to its data, 1 or 2

  // ==========================================================================
  // DECODED STREAM
  // ==========================================================================
  // A stage hands on bytes in order. END closes a stream that ended cleanly,
  // FAULT one that broke its format at this position. Neither is followed by
  // anything until the stage is started again.
  typedef enum logic [1:0] {
    ELEM_BYTE  = 2'd0,
    ELEM_END   = 2'd1,
    ELEM_FAULT = 2'd2
  } kz_dec_elem_kind_e;

  typedef struct packed {
    kz_dec_elem_kind_e kind;
    logic [7:0]        data;
  } kz_dec_elem_t;

  // ==========================================================================
  // ADDERS
  // ==========================================================================
  // A 32-bit add in bytes, each byte's sums with and without a carry formed
  // at once and picked by the carry of the byte below, so the carry passes
  // four multiplexers instead of 32 bits.
  localparam int unsigned ADD_BLOCK = 8;

  function automatic logic [31:0] add_select(input logic [31:0] a, input logic [31:0] b,
                                             input logic carry_in);
    logic [31:0] sum;
    logic carry;
    logic [ADD_BLOCK:0] plain;
    logic [ADD_BLOCK:0] carried;
    carry = carry_in;
    for (int k = 0; k < 32 / ADD_BLOCK; k++) begin
      plain = {1'b0, a[ADD_BLOCK*k+:ADD_BLOCK]} + {1'b0, b[ADD_BLOCK*k+:ADD_BLOCK]};
      carried = {1'b0, a[ADD_BLOCK*k+:ADD_BLOCK]} + {1'b0, b[ADD_BLOCK*k+:ADD_BLOCK]} + 1'b1;
      sum[ADD_BLOCK*k+:ADD_BLOCK] = carry ? carried[ADD_BLOCK-1:0] : plain[ADD_BLOCK-1:0];
      carry = carry ? carried[ADD_BLOCK] : plain[ADD_BLOCK];
    end
    return sum;
  endfunction

endpackage
