// Decision stage of the CAM: running match vector and greedy token decisions of both lanes.
module kz_cam_match
  import kz_pkg::*;
  import kz_cam_pkg::*;
#(
    parameter int unsigned BANK_BYTES = 128,
    parameter int unsigned WINDOW_MAX = BANKS * BANK_BYTES,
    parameter int unsigned INDEX_W = $clog2(WINDOW_MAX)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         valid_i,
    input  logic                                         lane1_valid_i,
    input  logic           [  LANES-1:0][           7:0] byte_i,
    input  logic           [  LANES-1:0]                 first_i,
    input  logic           [  LANES-1:0]                 last_i,
    input  kz_window_e                                   window_i,
    input  logic           [INDEX_W-1:0]                 ring_i,         // index of lane 0
    input  logic           [  BANKS-1:0]                 bank_en_i,
    input  logic           [  LANES-1:0][WINDOW_MAX-1:0] compare_i,
    output kz_cam_tokens_t                               tokens_o,
    output logic                                         pe_load_o,
    output logic                                         pe_choice_o,    // the match ends in lane 1
    output logic           [  LANES-1:0][WINDOW_MAX-1:0] pe_vector_o,
    output logic           [  LANES-1:0][   INDEX_W-1:0] pe_ptr_o
);

  localparam logic [LEN_FULL_W-1:0] LEN_MAX = LEN_FULL_W'(MATCH_MAX);
  localparam logic [LEN_FULL_W-1:0] LEN_MIN = LEN_FULL_W'(MATCH_MIN);

  // Literal slots
  localparam int unsigned AT_P_M2 = 0;
  localparam int unsigned AT_P_M1 = 1;
  localparam int unsigned AT_P = 2;
  localparam int unsigned AT_P_P1 = 3;

  // ==========================================================================
  // WINDOW
  // ==========================================================================
  // Compare registers of banks outside the window hold zeros, so no window
  // mask is needed here.
  logic [INDEX_W-1:0] window_last;
  logic [INDEX_W-1:0] ring_before;
  logic [INDEX_W-1:0] ring_after;

  assign window_last = INDEX_W'((BANK_BYTES << window_i) - 1);
  assign ring_before = (ring_i - 1'b1) & window_last;
  assign ring_after  = (ring_i + 1'b1) & window_last;

  // A match that survives a byte moves up one index, wrapping at the window end.
  function automatic logic [WINDOW_MAX-1:0] advance(input logic [WINDOW_MAX-1:0] vector,
                                                    input logic [INDEX_W-1:0] last);
    return {vector[WINDOW_MAX-2:0], vector[last]};
  endfunction

  // ==========================================================================
  // CANDIDATE VECTORS
  // ==========================================================================
  // Every outcome of lane 0 is carried through lane 1 in parallel, so lane 1
  // waits on lane 0's decision only at the final select. The running vector
  // V is not selected at the end of the cycle: X1, X2, X3 and E1 are all
  // kept, and the registered choice picks one of them here. The ORs that
  // the decisions need are formed from every kept vector in parallel and
  // picked by the choice as single bits, so neither the 512-bit select nor
  // its fan-out is in the loop.
  typedef enum logic [1:0] {
    NEXT_RUN,
    NEXT_FRESH,
    NEXT_RESTART,
    NEXT_COMPARE
  } kz_cam_next_e;

  logic         [WINDOW_MAX-1:0] held_run_q;  // X1 of the beat before
  logic         [WINDOW_MAX-1:0] held_fresh_q;  // X2 of the beat before
  logic         [WINDOW_MAX-1:0] held_restart_q;  // X3 of the beat before
  logic         [WINDOW_MAX-1:0] kept_q;  // E1 of the beat before
  kz_cam_next_e                  next_q;  // which of them is V
  logic         [LEN_FULL_W-1:0] len_q;  // bytes of the pending token, zero when none
  logic                          token_first_q;

  logic         [WINDOW_MAX-1:0] compare0;
  logic         [WINDOW_MAX-1:0] compare1;
  logic         [WINDOW_MAX-1:0] alive;  // V
  logic         [WINDOW_MAX-1:0] run0;  // V0c
  logic         [WINDOW_MAX-1:0] restart0;  // V0r
  logic         [WINDOW_MAX-1:0] run1;  // X1
  logic         [WINDOW_MAX-1:0] fresh1;  // X2
  logic         [WINDOW_MAX-1:0] restart1;  // X3

  assign compare0 = compare_i[0];
  assign compare1 = compare_i[1];

  always_comb begin
    unique case (next_q)
      NEXT_RUN:     alive = held_run_q;
      NEXT_FRESH:   alive = held_fresh_q;
      NEXT_RESTART: alive = held_restart_q;
      default:      alive = kept_q;
    endcase
  end

  assign run0     = advance(alive, window_last) & compare0;
  assign restart0 = advance(kept_q, window_last) & compare0;
  assign run1     = advance(run0, window_last) & compare1;
  assign fresh1   = advance(compare0, window_last) & compare1;
  assign restart1 = advance(restart0, window_last) & compare1;

  // The same vectors for each kept V, for their ORs only
  logic [WINDOW_MAX-1:0] run0_of_run;
  logic [WINDOW_MAX-1:0] run0_of_fresh;
  logic [WINDOW_MAX-1:0] run0_of_restart;
  logic [WINDOW_MAX-1:0] run1_of_run;
  logic [WINDOW_MAX-1:0] run1_of_fresh;
  logic [WINDOW_MAX-1:0] run1_of_restart;

  assign run0_of_run     = advance(held_run_q, window_last) & compare0;
  assign run0_of_fresh   = advance(held_fresh_q, window_last) & compare0;
  assign run0_of_restart = advance(held_restart_q, window_last) & compare0;
  assign run1_of_run     = advance(run0_of_run, window_last) & compare1;
  assign run1_of_fresh   = advance(run0_of_fresh, window_last) & compare1;
  assign run1_of_restart = advance(run0_of_restart, window_last) & compare1;

  logic run0_any;
  logic run1_any;
  logic fresh1_any;
  logic restart1_any;

  always_comb begin
    unique case (next_q)
      NEXT_RUN: begin
        run0_any = |run0_of_run;
        run1_any = |run1_of_run;
      end
      NEXT_FRESH: begin
        run0_any = |run0_of_fresh;
        run1_any = |run1_of_fresh;
      end
      NEXT_RESTART: begin
        run0_any = |run0_of_restart;
        run1_any = |run1_of_restart;
      end
      default: begin
        run0_any = |restart0;
        run1_any = |restart1;
      end
    endcase
  end

  assign fresh1_any   = |fresh1;
  assign restart1_any = |restart1;

  // ==========================================================================
  // DECISIONS
  // ==========================================================================
  typedef enum logic [1:0] {
    TOKEN_NONE,     // nothing pending
    TOKEN_RUN,      // pending token grew through lane 0
    TOKEN_RESTART,  // restarted at p - 1
    TOKEN_FRESH     // started at p
  } kz_cam_token_e;

  typedef enum logic [1:0] {
    FOUND_ALIVE,
    FOUND_RUN,
    FOUND_RUN1,
    FOUND_RESTART1
  } kz_cam_found_e;

  kz_cam_token_e                  token0;
  logic          [LEN_FULL_W-1:0] len0;
  logic          [LEN_FULL_W-1:0] len1;
  logic                           first1;
  logic                           alive1;
  kz_cam_next_e                   next_sel;
  logic          [LEN_FULL_W-1:0] len_d;
  logic                           token_first_d;
  kz_cam_found_e                  found;
  logic          [           7:0] byte_m2_q;
  logic          [           7:0] byte_m1_q;
  logic                           first_m2_q;
  logic                           first_m1_q;

  always_comb begin
    tokens_o           = '0;
    tokens_o.lit_byte  = {byte_i[1], byte_i[0], byte_m1_q, byte_m2_q};
    tokens_o.lit_first = {first_i[1], first_i[0], first_m1_q, first_m2_q};
    tokens_o.lit_last  = {last_i[1], last_i[0], 2'b00};
    pe_load_o          = 1'b0;
    found              = FOUND_ALIVE;
    token0             = TOKEN_NONE;
    len0               = first_i[0] ? '0 : len_q;
    len1               = '0;
    first1             = 1'b0;
    alive1             = 1'b0;
    next_sel           = NEXT_COMPARE;
    len_d              = '0;
    token_first_d      = 1'b0;

    // lane 0 at p
    if (len0 == '0) begin
      if (last_i[0]) begin
        tokens_o.lit[AT_P] = 1'b1;
      end else begin
        token0 = TOKEN_FRESH;
        len1   = 6'd1;
        first1 = first_i[0];
      end
    end else if (run0_any) begin
      if ((len0 + 1'b1 == LEN_MAX) || last_i[0]) begin
        if (len0 + 1'b1 >= LEN_MIN) begin
          tokens_o.match[0]       = 1'b1;
          tokens_o.len_m3[0]      = LEN_W'(len0 + 1'b1 - LEN_MIN);
          tokens_o.match_first[0] = token_first_q;
          tokens_o.match_last[0]  = last_i[0];
          found                   = FOUND_RUN;
          pe_load_o               = 1'b1;
        end else begin
          tokens_o.lit[AT_P_M1] = 1'b1;
          tokens_o.lit[AT_P]    = 1'b1;
        end
      end else begin
        token0 = TOKEN_RUN;
        len1   = len0 + 1'b1;
        first1 = token_first_q;
      end
    end else if (len0 >= LEN_MIN) begin
      tokens_o.match[0]       = 1'b1;
      tokens_o.len_m3[0]      = LEN_W'(len0 - LEN_MIN);
      tokens_o.match_first[0] = token_first_q;
      found                   = FOUND_ALIVE;
      pe_load_o               = 1'b1;
      if (last_i[0]) begin
        tokens_o.lit[AT_P] = 1'b1;
      end else begin
        token0 = TOKEN_FRESH;
        len1   = 6'd1;
        first1 = first_i[0];
      end
    end else if (len0 == 6'd2) begin
      tokens_o.lit[AT_P_M2] = 1'b1;
      if (last_i[0]) begin
        tokens_o.lit[AT_P_M1] = 1'b1;
        tokens_o.lit[AT_P]    = 1'b1;
      end else begin
        token0 = TOKEN_RESTART;
        len1   = 6'd2;
        first1 = first_m1_q;
      end
    end else begin
      tokens_o.lit[AT_P_M1] = 1'b1;
      if (last_i[0]) begin
        tokens_o.lit[AT_P] = 1'b1;
      end else begin
        token0 = TOKEN_FRESH;
        len1   = 6'd1;
        first1 = first_i[0];
      end
    end

    // lane 1 at p + 1
    unique case (token0)
      TOKEN_RUN:     alive1 = run1_any;
      TOKEN_RESTART: alive1 = restart1_any;
      default:       alive1 = fresh1_any;
    endcase

    if (lane1_valid_i) begin
      if (token0 == TOKEN_NONE) begin
        if (last_i[1]) begin
          tokens_o.lit[AT_P_P1] = 1'b1;
        end else begin
          next_sel      = NEXT_COMPARE;
          len_d         = 6'd1;
          token_first_d = first_i[1];
        end
      end else if (alive1) begin
        if ((len1 + 1'b1 == LEN_MAX) || last_i[1]) begin
          if (len1 + 1'b1 >= LEN_MIN) begin
            tokens_o.match[1]       = 1'b1;
            tokens_o.len_m3[1]      = LEN_W'(len1 + 1'b1 - LEN_MIN);
            tokens_o.match_first[1] = first1;
            tokens_o.match_last[1]  = last_i[1];
            found                   = (token0 == TOKEN_RUN) ? FOUND_RUN1 : FOUND_RESTART1;
            pe_load_o               = 1'b1;
          end else begin
            tokens_o.lit[AT_P]    = 1'b1;
            tokens_o.lit[AT_P_P1] = 1'b1;
          end
        end else begin
          unique case (token0)
            TOKEN_RUN:     next_sel = NEXT_RUN;
            TOKEN_RESTART: next_sel = NEXT_RESTART;
            default:       next_sel = NEXT_FRESH;
          endcase
          len_d         = len1 + 1'b1;
          token_first_d = first1;
        end
      end else if (len1 >= LEN_MIN) begin
        tokens_o.match[1]       = 1'b1;
        tokens_o.len_m3[1]      = LEN_W'(len1 - LEN_MIN);
        tokens_o.match_first[1] = first1;
        found                   = FOUND_RUN;
        pe_load_o               = 1'b1;
        if (last_i[1]) begin
          tokens_o.lit[AT_P_P1] = 1'b1;
        end else begin
          next_sel      = NEXT_COMPARE;
          len_d         = 6'd1;
          token_first_d = first_i[1];
        end
      end else if (len1 == 6'd2) begin
        tokens_o.lit[AT_P_M1] = 1'b1;
        if (last_i[1]) begin
          tokens_o.lit[AT_P]    = 1'b1;
          tokens_o.lit[AT_P_P1] = 1'b1;
        end else begin
          next_sel      = NEXT_FRESH;
          len_d         = 6'd2;
          token_first_d = first_i[0];
        end
      end else begin
        tokens_o.lit[AT_P] = 1'b1;
        if (last_i[1]) begin
          tokens_o.lit[AT_P_P1] = 1'b1;
        end else begin
          next_sel      = NEXT_COMPARE;
          len_d         = 6'd1;
          token_first_d = first_i[1];
        end
      end
    end

    if (!valid_i) begin
      tokens_o.match = '0;
      tokens_o.lit   = '0;
      pe_load_o      = 1'b0;
    end
  end

  // ==========================================================================
  // DISTANCE CANDIDATES
  // ==========================================================================
  // The priority encoder registers both candidates in every cycle and takes
  // one a cycle later by pe_choice_o, so that the late decision drives one
  // flop instead of a 512-bit select. A match that ends in lane 0 or dies in
  // lane 1 comes from V or V0c, one that stops in lane 1 from X1 or X3. The
  // pointer is the index of the match's last byte.
  assign pe_vector_o[0] = run0_any ? run0 : alive;
  assign pe_vector_o[1] = run0_any ? run1 : restart1;
  assign pe_ptr_o[0]    = run0_any ? ring_i : ring_before;
  assign pe_ptr_o[1]    = ring_after;
  assign pe_choice_o    = (found == FOUND_RUN1) || (found == FOUND_RESTART1);

  // ==========================================================================
  // STATE
  // ==========================================================================
  // Slices of banks outside the window keep their old bits, which no
  // compare vector lets through.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_vector
    logic                  vector_en;
    logic                  vector_clk;
    logic [BANK_BYTES-1:0] run_slice_q;
    logic [BANK_BYTES-1:0] fresh_slice_q;
    logic [BANK_BYTES-1:0] restart_slice_q;
    logic [BANK_BYTES-1:0] kept_slice_q;

    assign vector_en = valid_i && bank_en_i[bank];

    kz_icg u_icg (
        .clk_i    (clk_i),
        .en_i     (vector_en),
        .test_en_i(1'b0),
        .clk_o    (vector_clk)
    );

    always_ff @(posedge vector_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        run_slice_q     <= '0;
        fresh_slice_q   <= '0;
        restart_slice_q <= '0;
        kept_slice_q    <= '0;
      end else if (vector_en) begin
        run_slice_q     <= run1[bank*BANK_BYTES+:BANK_BYTES];
        fresh_slice_q   <= fresh1[bank*BANK_BYTES+:BANK_BYTES];
        restart_slice_q <= restart1[bank*BANK_BYTES+:BANK_BYTES];
        kept_slice_q    <= compare1[bank*BANK_BYTES+:BANK_BYTES];
      end
    end

    assign held_run_q[bank*BANK_BYTES+:BANK_BYTES]     = run_slice_q;
    assign held_fresh_q[bank*BANK_BYTES+:BANK_BYTES]   = fresh_slice_q;
    assign held_restart_q[bank*BANK_BYTES+:BANK_BYTES] = restart_slice_q;
    assign kept_q[bank*BANK_BYTES+:BANK_BYTES]         = kept_slice_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q        <= NEXT_COMPARE;
      len_q         <= '0;
      token_first_q <= 1'b0;
      byte_m2_q     <= '0;
      byte_m1_q     <= '0;
      first_m2_q    <= 1'b0;
      first_m1_q    <= 1'b0;
    end else if (valid_i) begin
      next_q        <= next_sel;
      len_q         <= len_d;
      token_first_q <= token_first_d;
      byte_m2_q     <= byte_i[0];
      byte_m1_q     <= byte_i[1];
      first_m2_q    <= first_i[0];
      first_m1_q    <= first_i[1];
    end
  end

endmodule
