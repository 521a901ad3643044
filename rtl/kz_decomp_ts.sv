// Time-series decoder: MSB-first code reader and record rebuild by the stream state rule.
module kz_decomp_ts
  import kz_pkg::*;
  import kz_decomp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 init_i,         // a frame's decode starts
    input logic                 run_i,
    input logic [         31:0] anchor_i,       // first timestamp less the start delta
    input logic [         31:0] start_delta_i,
    input logic [RAW_LEN_W-1:0] raw_len_i,

    input  logic [1:0]      in_avail_i,  // coded bytes at hand, at most 2
    input  logic [1:0][7:0] in_data_i,
    input  logic            in_end_i,    // no byte follows, the input ended cleanly
    input  logic            in_fault_i,  // no byte follows, the input broke
    output logic [1:0]      in_take_o,

    output logic         out_valid_o,
    output kz_dec_elem_t out_elem_o,
    input  logic         out_ready_i,

    output logic busy_o  // takes bytes or makes a step in this cycle
);

  localparam int unsigned ACC_W = 64;
  localparam int unsigned COUNT_W = 7;  // bits held, 0 to 64

  typedef enum logic [2:0] {
    STEP_TIME  = 3'd0,
    STEP_VALUE = 3'd1,
    STEP_SUM   = 3'd2,
    STEP_EMIT  = 3'd3,
    STEP_PAD   = 3'd4,
    STEP_DONE  = 3'd5
  } step_e;

  // Residual classes by field width
  typedef enum logic [2:0] {
    CLASS_ZERO = 3'd0,
    CLASS_7    = 3'd1,
    CLASS_9    = 3'd2,
    CLASS_12   = 3'd3,
    CLASS_32   = 3'd4
  } class_e;

  typedef struct packed {
    logic        fault;
    logic [31:0] value;
    logic [31:0] time_stamp;
  } record_t;

  // ==========================================================================
  // BIT READER
  // ==========================================================================
  // Held bits sit at the top of the accumulator with zeros below them. Bytes
  // are placed below the held bits first, and a step then shifts out the bits
  // of its code, so the shift amount is the only late signal.
  logic  [  ACC_W-1:0] acc_q;
  logic  [COUNT_W-1:0] count_q;
  step_e               step_q;
  logic  [  ACC_W-1:0] placed;
  logic  [  ACC_W-1:0] incoming;
  logic  [COUNT_W-1:0] used;
  logic  [        1:0] take;
  logic                starved;
  logic                step_en;

  assign starved = (in_avail_i == 2'd0) && (in_end_i || in_fault_i);

  always_comb begin
    take = 2'd0;
    if (run_i && step_q != STEP_PAD && step_q != STEP_DONE) begin
      if (count_q <= COUNT_W'(ACC_W - 16)) begin
        take = in_avail_i;
      end else if (count_q <= COUNT_W'(ACC_W - 8) && in_avail_i != 2'd0) begin
        take = 2'd1;
      end
    end
  end

  assign in_take_o = take;
  assign incoming = (take == 2'd2) ? {in_data_i[0], in_data_i[1], 48'b0} :
                    (take == 2'd1) ? {in_data_i[0], 56'b0} : '0;
  assign placed = acc_q | (incoming >> count_q);

  // ==========================================================================
  // TIMESTAMP CODE
  // ==========================================================================
  logic   [31:0] ref_q;
  logic   [31:0] delta_q;
  logic   [31:0] prev_t_q;
  logic   [31:0] prev_r_q;
  logic   [31:0] prev_v_q;
  logic   [31:0] t_q;
  logic   [31:0] r_q;
  class_e        class_q;

  class_e        time_class;
  logic   [ 5:0] time_bits;
  logic   [31:0] residual;
  logic          time_minimal;

  always_comb begin
    time_class   = CLASS_32;
    time_bits    = 6'd36;
    residual     = acc_q[59:28];
    time_minimal = !((acc_q[59:39] == '0) || (acc_q[59:39] == '1));
    if (!acc_q[63]) begin
      time_class   = CLASS_ZERO;
      time_bits    = 6'd1;
      residual     = '0;
      time_minimal = 1'b1;
    end else if (!acc_q[62]) begin
      time_class   = CLASS_7;
      time_bits    = 6'd9;
      residual     = {{25{acc_q[61]}}, acc_q[61:55]};
      time_minimal = acc_q[61:55] != '0;
    end else if (!acc_q[61]) begin
      time_class   = CLASS_9;
      time_bits    = 6'd12;
      residual     = {{23{acc_q[60]}}, acc_q[60:52]};
      time_minimal = !((acc_q[60:58] == '0) || (acc_q[60:58] == '1));
    end else if (!acc_q[60]) begin
      time_class   = CLASS_12;
      time_bits    = 6'd16;
      residual     = {{20{acc_q[59]}}, acc_q[59:48]};
      time_minimal = !((acc_q[59:56] == '0) || (acc_q[59:56] == '1));
    end
  end

  // ==========================================================================
  // VALUE CODE
  // ==========================================================================
  logic [ 5:0] value_bits;
  logic [31:0] zigzag;
  logic        value_minimal;
  logic [31:0] difference;
  logic [31:0] difference_q;

  always_comb begin
    case (acc_q[63:62])
      2'b00: begin
        value_bits    = 6'd2;
        zigzag        = '0;
        value_minimal = 1'b1;
      end
      2'b01: begin
        value_bits    = 6'd10;
        zigzag        = {24'b0, acc_q[61:54]};
        value_minimal = acc_q[61:54] != '0;
      end
      2'b10: begin
        value_bits    = 6'd18;
        zigzag        = {16'b0, acc_q[61:46]};
        value_minimal = acc_q[61:54] != '0;
      end
      default: begin
        value_bits    = 6'd34;
        zigzag        = acc_q[61:30];
        value_minimal = acc_q[61:46] != '0;
      end
    endcase
  end

  assign difference = (zigzag >> 1) ^ {32{zigzag[0]}};

  // ==========================================================================
  // STEPS
  // ==========================================================================
  // One record takes a timestamp step and a value step, which only read their
  // fields, a sum step that rebuilds the record and moves the stream state,
  // and an emit step that hands it on. The frame's last record takes a pad
  // step instead, which also checks the zero fill and the input end.
  logic    [RECORDS_W-1:0] records_left_q;
  logic                    rec_room;
  logic    [          2:0] pad_bits;
  logic                    pad_zero;
  logic                    time_ready;
  logic                    value_ready;
  logic                    time_go;
  logic                    value_go;
  logic                    sum_go;
  logic                    emit_go;
  logic                    pad_go;
  logic                    fail;
  logic                    pad_ok;
  logic                    last_record;
  logic                    rec_write;
  record_t                 rec_d;

  assign pad_bits    = count_q[2:0];
  assign pad_zero    = (acc_q >> (ACC_W - 32'(pad_bits))) == '0;
  assign last_record = records_left_q == RECORDS_W'(1);
  assign time_ready  = count_q >= COUNT_W'(time_bits);
  assign value_ready = count_q >= COUNT_W'(value_bits);

  always_comb begin
    time_go  = 1'b0;
    value_go = 1'b0;
    sum_go   = 1'b0;
    emit_go  = 1'b0;
    pad_go   = 1'b0;
    fail     = 1'b0;
    pad_ok   = 1'b0;
    if (run_i) begin
      case (step_q)
        STEP_TIME: begin
          time_go = time_ready && time_minimal;
          fail    = rec_room && ((time_ready && !time_minimal) || (!time_ready && starved));
        end
        STEP_VALUE: begin
          value_go = value_ready && value_minimal;
          fail     = rec_room && ((value_ready && !value_minimal) || (!value_ready && starved));
        end
        STEP_SUM: begin
          sum_go = 1'b1;
        end
        STEP_EMIT: begin
          emit_go = rec_room;
        end
        STEP_PAD: begin
          pad_go = rec_room && ((in_avail_i != 2'd0) || in_end_i || in_fault_i || (count_q >= 7'd8)
                                || !pad_zero);
          pad_ok = pad_go && (in_avail_i == 2'd0) && in_end_i && (count_q < 7'd8) && pad_zero;
          fail = pad_go && !pad_ok;
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    used = '0;
    if (time_go) begin
      used = COUNT_W'(time_bits);
    end else if (value_go) begin
      used = COUNT_W'(value_bits);
    end
  end

  assign step_en = init_i || time_go || value_go || (take != 2'd0);

  // Code shift
  // A code is one of nine widths, known from the top bits alone, so the
  // shift is a pick of fixed shifts that is formed alongside the placement.
  logic [ACC_W-1:0] shifted;
  logic [      4:0] time_pick;  // 1, 9, 12, 16 or 36 bits
  logic [      3:0] value_pick;  // 2, 10, 18 or 34 bits

  assign time_pick = !acc_q[63] ? 5'b00001 : !acc_q[62] ? 5'b00010 : !acc_q[61] ? 5'b00100 :
                     !acc_q[60] ? 5'b01000 : 5'b10000;
  assign value_pick = 4'b0001 << acc_q[63:62];

  assign shifted = ({ACC_W{!time_go && !value_go}} & placed)
                 | ({ACC_W{time_go && time_pick[0]}} & (placed << 1))
                 | ({ACC_W{time_go && time_pick[1]}} & (placed << 9))
                 | ({ACC_W{time_go && time_pick[2]}} & (placed << 12))
                 | ({ACC_W{time_go && time_pick[3]}} & (placed << 16))
                 | ({ACC_W{time_go && time_pick[4]}} & (placed << 36))
                 | ({ACC_W{value_go && value_pick[0]}} & (placed << 2))
                 | ({ACC_W{value_go && value_pick[1]}} & (placed << 10))
                 | ({ACC_W{value_go && value_pick[2]}} & (placed << 18))
                 | ({ACC_W{value_go && value_pick[3]}} & (placed << 34));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q   <= '0;
      count_q <= '0;
    end else if (init_i) begin
      acc_q   <= '0;
      count_q <= '0;
    end else if (step_en) begin
      acc_q   <= shifted;
      count_q <= count_q + COUNT_W'({take, 3'b000}) - used;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= STEP_DONE;
    end else if (init_i) begin
      step_q <= (raw_len_i[RAW_LEN_W-1:3] == '0) ? STEP_DONE : STEP_TIME;
    end else if (fail || pad_go) begin
      step_q <= STEP_DONE;
    end else if (time_go) begin
      step_q <= STEP_VALUE;
    end else if (value_go) begin
      step_q <= STEP_SUM;
    end else if (sum_go) begin
      step_q <= last_record ? STEP_PAD : STEP_EMIT;
    end else if (emit_go) begin
      step_q <= STEP_TIME;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_left_q <= '0;
    end else if (init_i) begin
      records_left_q <= RECORDS_W'(raw_len_i >> 3);
    end else if (sum_go) begin
      records_left_q <= records_left_q - 1'b1;
    end
  end

  // ==========================================================================
  // STREAM STATE
  // ==========================================================================
  logic        reanchor;
  logic        anchored;
  logic        ramp;
  logic [ 7:0] ramp_sum;
  logic [ 6:0] prev2_r_q;
  logic        prev_anchor_q;
  logic        prev2_anchor_q;
  logic [31:0] gap;

  // The 32-bit sums of the state use the byte carry-select adder to stay
  // within the clock.
  assign gap = add_select(t_q, ~prev_t_q, 1'b1);

  // A ramp has r + prev2_r = 2 prev_r. Both sides lie in -128 to 126, so an
  // 8-bit sum decides it.
  assign ramp_sum = {r_q[6], r_q[6:0]} + {prev2_r_q[6], prev2_r_q};
  assign ramp = (class_q == CLASS_7) && (prev_r_q[6:0] != '0) && (r_q[6:0] != prev_r_q[6:0])
             && ((prev2_r_q != '0) || prev2_anchor_q) && (ramp_sum == {prev_r_q[6:0], 1'b0});

  assign reanchor = (class_q == CLASS_9) || (class_q == CLASS_12) || (class_q == CLASS_32)
                 || (delta_q == '0) || ramp;
  assign anchored = (class_q != CLASS_ZERO) && reanchor;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_q     <= '0;
      class_q <= CLASS_ZERO;
    end else if (time_go) begin
      r_q     <= residual;
      class_q <= time_class;
    end
  end

  // Record time
  // The three terms of ref + delta + r are first reduced to a sum and a carry
  // word.
  logic [31:0] time_sum;
  logic [31:0] time_carry;
  logic [31:0] time_next;

  assign time_sum = ref_q ^ delta_q ^ r_q;
  assign time_carry = {
    (ref_q[30:0] & delta_q[30:0]) | (ref_q[30:0] & r_q[30:0]) | (delta_q[30:0] & r_q[30:0]), 1'b0
  };
  assign time_next = add_select(time_sum, time_carry, 1'b0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_q          <= '0;
      difference_q <= '0;
    end else if (value_go) begin
      t_q          <= time_next;
      difference_q <= difference;
    end
  end

  // Value sum and reference step
  logic [31:0] value_next;
  logic [31:0] step_next;

  assign value_next = add_select(prev_v_q, difference_q, 1'b0);
  assign step_next  = add_select(ref_q, delta_q, 1'b0);

  // The sum step moves the stream state by the record it ends.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q          <= '0;
      delta_q        <= '0;
      prev_t_q       <= '0;
      prev_r_q       <= '0;
      prev_v_q       <= '0;
      prev2_r_q      <= '0;
      prev_anchor_q  <= 1'b0;
      prev2_anchor_q <= 1'b0;
    end else if (init_i) begin
      ref_q          <= anchor_i;
      delta_q        <= start_delta_i;
      prev_t_q       <= anchor_i;
      prev_r_q       <= '0;
      prev_v_q       <= '0;
      prev2_r_q      <= '0;
      prev_anchor_q  <= 1'b0;
      prev2_anchor_q <= 1'b0;
    end else if (sum_go) begin
      if (class_q == CLASS_ZERO) begin
        ref_q <= t_q;
      end else if (reanchor) begin
        delta_q <= gap;
        ref_q   <= t_q;
      end else if (r_q != prev_r_q) begin
        ref_q <= step_next;
      end else begin
        ref_q <= t_q;
      end
      prev_t_q       <= t_q;
      prev_r_q       <= anchored ? '0 : r_q;
      prev_v_q       <= value_next;
      prev2_r_q      <= prev_r_q[6:0];
      prev_anchor_q  <= anchored;
      prev2_anchor_q <= prev_anchor_q;
    end
  end

  // ==========================================================================
  // RECORD OUTPUT
  // ==========================================================================
  // Two record slots in a ring: one is handed on byte by byte while the next
  // record is decoded into the other. A pop moves only the byte count and the
  // read pointer, so the output handshake never reaches the record bits. The
  // frame's last record is written only by the pad step, with its verdict.
  record_t       rec_q       [2];
  logic          rec_wr_q;
  logic          rec_rd_q;
  logic    [1:0] rec_count_q;
  logic    [2:0] out_byte_q;
  record_t       out_head;
  logic          out_pop;
  logic          out_done;

  assign rec_write = emit_go || pad_go || fail;
  assign rec_room  = rec_count_q != 2'd2;

  always_comb begin
    rec_d            = '0;
    rec_d.time_stamp = t_q;
    rec_d.value      = prev_v_q;
    rec_d.fault      = fail || (pad_go && !pad_ok);
  end

  assign out_head = rec_q[rec_rd_q];
  assign out_pop  = out_valid_o && out_ready_i;
  assign out_done = out_pop && !out_head.fault && (out_byte_q == 3'd7);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q <= '{default: '0};
    end else if (rec_write) begin
      rec_q[rec_wr_q] <= rec_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_wr_q    <= 1'b0;
      rec_rd_q    <= 1'b0;
      rec_count_q <= '0;
    end else if (init_i) begin
      rec_wr_q    <= 1'b0;
      rec_rd_q    <= 1'b0;
      rec_count_q <= '0;
    end else if (rec_write || out_done) begin
      rec_wr_q    <= rec_wr_q ^ rec_write;
      rec_rd_q    <= rec_rd_q ^ out_done;
      rec_count_q <= rec_count_q + 2'(rec_write) - 2'(out_done);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_byte_q <= '0;
    end else if (init_i) begin
      out_byte_q <= '0;
    end else if (out_pop && !out_head.fault) begin
      out_byte_q <= out_byte_q + 1'b1;
    end
  end

  assign out_valid_o = rec_count_q != '0;
  assign out_elem_o.kind = out_head.fault ? ELEM_FAULT : ELEM_BYTE;
  assign out_elem_o.data = out_head[8*out_byte_q+:8];

  // ==========================================================================
  // ACTIVITY
  // ==========================================================================
  // Output pops come only from a job, which counts itself.
  assign busy_o = init_i || time_go || value_go || sum_go || emit_go || pad_go || fail
               || (take != 2'd0);

endmodule
