// Types and code tables of the time-series encoder.
package kz_ts_enc_pkg;

  import kz_pkg::*;

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int unsigned TS_CODE_W = 36;  // longest timestamp code
  localparam int unsigned VALUE_CODE_W = 34;  // longest value code
  localparam int unsigned CODE_W = TS_CODE_W + VALUE_CODE_W;
  localparam int unsigned CODE_LEN_W = 7;  // 0 to 70
  localparam int unsigned PEND_W = 7;  // bits short of a byte
  localparam int unsigned MERGE_W = PEND_W + CODE_W;
  localparam int unsigned SEG_BYTES = TS_RECORD_BYTES_MAX;
  localparam int unsigned SEG_COUNT_W = 4;  // 0 to 9
  localparam int unsigned CTX_WORDS = 3;

  // ==========================================================================
  // STREAM CONTEXT
  // ==========================================================================
  // The residual history holds a re-anchored record as zero, so both
  // residuals always lie in -64 to 63 and seven bits hold them.
  typedef struct packed {
    logic              first;         // frame open, no record coded yet
    logic [2:0]        pend_count;
    logic [PEND_W-1:0] pend_bits;     // first bit in bit 6, zero below the count
    logic              prev_anchor;   // previous record re-anchored
    logic              prev2_anchor;
    logic [6:0]        prev_r;
    logic [6:0]        prev2_r;
    logic [31:0]       start_delta;
    logic [31:0]       prev_v;
    logic [31:0]       prev_t;
    logic [31:0]       delta;
    logic [31:0]       ref_t;
  } kz_ts_ctx_t;

  localparam int unsigned CTX_W = $bits(kz_ts_ctx_t);

  // ==========================================================================
  // PIPELINE ITEMS
  // ==========================================================================
  typedef enum logic [1:0] {
    JOB_PASS  = 2'd0,
    JOB_OPEN  = 2'd1,
    JOB_CLOSE = 2'd2,
    JOB_REC   = 2'd3
  } kz_ts_job_e;

  // One beat to pass, an OPEN or CLOSE of a time-series frame, or a whole
  // record (stream in beat.stream)
  typedef struct packed {
    kz_ts_job_e  kind;
    kz_beat_t    beat;
    logic [31:0] t;
    logic [31:0] v;
  } kz_ts_job_t;

  // Coded bytes of a record, then optionally one beat
  typedef struct packed {
    logic [SEG_COUNT_W-1:0]    count;
    logic [SEG_BYTES-1:0][7:0] bytes;     // byte 0 leaves first
    logic                      has_beat;
    kz_beat_t                  beat;      // carries the stream of the bytes
  } kz_ts_out_t;

  // ==========================================================================
  // LOW HALVES
  // ==========================================================================
  // Low 16 bits of t - ref - delta, v - prev_v, t - prev_t and ref + delta,
  // each with its carry out. The residual takes a carry-save step first.
  typedef struct packed {
    logic [16:0] r;
    logic [16:0] d;
    logic [16:0] gap;
    logic [16:0] grid;
  } kz_ts_low_t;

  function automatic kz_ts_low_t low_halves(input logic [15:0] t, input logic [15:0] v,
                                            input logic [15:0] ref_t, input logic [15:0] delta,
                                            input logic [15:0] prev_t, input logic [15:0] prev_v);
    kz_ts_low_t sums;
    logic [15:0] r_sum;
    logic [15:0] r_carry;
    r_sum = t ^ ~ref_t ^ ~delta;
    r_carry = {
      (t[14:0] & ~ref_t[14:0]) | (t[14:0] & ~delta[14:0]) | (~ref_t[14:0] & ~delta[14:0]), 1'b1
    };
    sums.r = {1'b0, r_sum} + {1'b0, r_carry} + 17'd1;
    sums.d = {1'b0, v} + {1'b0, ~prev_v} + 17'd1;
    sums.gap = {1'b0, t} + {1'b0, ~prev_t} + 17'd1;
    sums.grid = {1'b0, ref_t} + {1'b0, delta};
    return sums;
  endfunction

  // ==========================================================================
  // CODES
  // ==========================================================================
  typedef enum logic [2:0] {
    RES_ZERO = 3'd0,
    RES_7    = 3'd1,
    RES_9    = 3'd2,
    RES_12   = 3'd3,
    RES_32   = 3'd4
  } kz_ts_res_class_e;

  function automatic kz_ts_res_class_e residual_class(input logic [31:0] r);
    if (r == '0) return RES_ZERO;
    if (r[31:6] == '0 || r[31:6] == '1) return RES_7;
    if (r[31:8] == '0 || r[31:8] == '1) return RES_9;
    if (r[31:11] == '0 || r[31:11] == '1) return RES_12;
    return RES_32;
  endfunction

  // Value code, left-aligned, and its length
  function automatic logic [VALUE_CODE_W-1:0] value_code(input logic [31:0] z);
    if (z == '0) return '0;
    if (z[31:8] == '0) return {2'b01, z[7:0], 24'b0};
    if (z[31:16] == '0) return {2'b10, z[15:0], 16'b0};
    return {2'b11, z};
  endfunction

  function automatic logic [CODE_LEN_W-1:0] value_len(input logic [31:0] z);
    if (z == '0) return 7'd2;
    if (z[31:8] == '0) return 7'd10;
    if (z[31:16] == '0) return 7'd18;
    return 7'd34;
  endfunction

  function automatic logic [31:0] zigzag(input logic [31:0] d);
    return {d[30:0], 1'b0} ^ {32{d[31]}};
  endfunction

endpackage
