// Running match vector of the CAM and the greedy token decision, one byte per cycle.
module kz_cam_match
  import kz_pkg::*;
  import kz_cam_pkg::*;
#(
    parameter int unsigned BANK_BYTES = 128,
    parameter int unsigned WINDOW_MAX = BANKS * BANK_BYTES,
    parameter int unsigned INDEX_W = $clog2(WINDOW_MAX)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            valid_i,
    input  logic           [           7:0] byte_i,
    input  logic                            first_i,
    input  logic                            last_i,
    input  kz_window_e                      window_i,
    input  logic           [   INDEX_W-1:0] ring_i,
    input  logic           [     BANKS-1:0] bank_en_i,
    input  logic           [WINDOW_MAX-1:0] match_i,
    input  logic           [WINDOW_MAX-1:0] start_i,
    output kz_cam_tokens_t                  tokens_o,
    output logic                            pe_load_o,
    output logic           [WINDOW_MAX-1:0] pe_vector_o,
    output logic           [   INDEX_W-1:0] pe_ptr_o
);

  localparam logic [LEN_FULL_W-1:0] LEN_MAX = LEN_FULL_W'(MATCH_MAX);
  localparam logic [LEN_FULL_W-1:0] LEN_MIN = LEN_FULL_W'(MATCH_MIN);

  // ==========================================================================
  // WINDOW MASKS
  // ==========================================================================
  logic [WINDOW_MAX-1:0] window_mask;
  logic [   INDEX_W-1:0] window_last;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_window_mask
    assign window_mask[bank*BANK_BYTES+:BANK_BYTES] = {BANK_BYTES{bank_en_i[bank]}};
  end

  assign window_last = INDEX_W'((BANK_BYTES << window_i) - 1);

  // ==========================================================================
  // MATCH VECTORS
  // ==========================================================================
  // Bit j of a vector is the window byte that the latest byte matched, so a
  // match that survives moves up by one index, wrapping at the window end.
  logic [WINDOW_MAX-1:0] alive_q;
  logic [WINDOW_MAX-1:0] start_prev_q;  // restart vector of the byte before
  logic [WINDOW_MAX-1:0] alive_shift;
  logic [WINDOW_MAX-1:0] start_prev_shift;
  logic [WINDOW_MAX-1:0] start_here;
  logic [WINDOW_MAX-1:0] start_before;
  logic [WINDOW_MAX-1:0] extend;
  logic [LEN_FULL_W-1:0] len_q;  // bytes of the pending token, zero when none
  logic                  pending;

  assign pending          = len_q != '0;
  assign alive_shift      = {alive_q[WINDOW_MAX-2:0], alive_q[window_last]};
  assign start_prev_shift = {start_prev_q[WINDOW_MAX-2:0], start_prev_q[window_last]};

  assign start_here       = start_i;
  assign start_before     = start_prev_shift & match_i;
  assign extend           = pending ? (alive_shift & match_i) : start_here;

  // ==========================================================================
  // DECISION
  // ==========================================================================
  logic                  alive;
  logic [LEN_FULL_W-1:0] len_next;
  logic                  stop_alive;
  logic                  keep;
  logic                  restart_before;

  assign alive          = |extend;
  assign len_next       = len_q + 1'b1;
  assign stop_alive     = alive && ((len_next == LEN_MAX) || last_i);
  assign keep           = alive && !stop_alive;
  assign restart_before = !alive && !last_i && (len_q == 6'd2);

  logic [7:0] byte1_q;
  logic [7:0] byte2_q;
  logic       first1_q;
  logic       first2_q;
  logic       start_first_q;

  always_comb begin
    tokens_o             = '0;
    tokens_o.lit_byte    = {byte2_q, byte1_q, byte_i};
    tokens_o.lit_first   = {first2_q, first1_q, first_i};
    tokens_o.lit_last    = last_i;
    tokens_o.match_first = pending ? start_first_q : first_i;
    pe_load_o            = 1'b0;

    if (stop_alive) begin
      if (len_next >= LEN_MIN) begin
        tokens_o.match      = 1'b1;
        tokens_o.len_m3     = LEN_W'(len_next - LEN_MIN);
        tokens_o.match_last = last_i;
        pe_load_o           = 1'b1;
      end else if (len_next == 6'd2) begin
        tokens_o.lit = 3'b011;
      end else begin
        tokens_o.lit = 3'b001;
      end
    end else if (!alive) begin
      if (len_q >= LEN_MIN) begin
        tokens_o.match  = 1'b1;
        tokens_o.len_m3 = LEN_W'(len_q - LEN_MIN);
        tokens_o.lit[0] = last_i;
        pe_load_o       = 1'b1;
      end else if (len_q == 6'd2) begin
        tokens_o.lit = {1'b1, last_i, last_i};
      end else if (len_q == 6'd1) begin
        tokens_o.lit = {1'b0, 1'b1, last_i};
      end else begin
        tokens_o.lit = {2'b00, last_i};
      end
    end

    if (!valid_i) begin
      tokens_o.match = 1'b0;
      tokens_o.lit   = '0;
      pe_load_o      = 1'b0;
    end
  end

  // A match that died ends at the byte before, found in the vector before
  // this byte; one that stops alive ends here.
  assign pe_vector_o = (alive ? extend : alive_q) & window_mask;
  assign pe_ptr_o    = alive ? ring_i : ((ring_i == '0) ? window_last : ring_i - 1'b1);

  // ==========================================================================
  // STATE
  // ==========================================================================
  logic [WINDOW_MAX-1:0] alive_d;
  logic [LEN_FULL_W-1:0] len_d;
  logic                  start_first_d;

  always_comb begin
    alive_d       = start_here;
    len_d         = 6'd1;
    start_first_d = first_i;
    if (keep) begin
      alive_d       = extend;
      len_d         = len_next;
      start_first_d = pending ? start_first_q : first_i;
    end else if (stop_alive || last_i) begin
      alive_d = '0;
      len_d   = '0;
    end else if (restart_before) begin
      alive_d       = start_before;
      len_d         = 6'd2;
      start_first_d = first1_q;
    end
  end

  // Slices of banks outside the window keep their old bits, which the window
  // mask hides.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_vector
    logic                  vector_en;
    logic                  vector_clk;
    logic [BANK_BYTES-1:0] alive_slice_q;
    logic [BANK_BYTES-1:0] start_prev_slice_q;

    assign vector_en = valid_i && bank_en_i[bank];

    kz_icg u_icg (
        .clk_i    (clk_i),
        .en_i     (vector_en),
        .test_en_i(1'b0),
        .clk_o    (vector_clk)
    );

    always_ff @(posedge vector_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        alive_slice_q      <= '0;
        start_prev_slice_q <= '0;
      end else if (vector_en) begin
        alive_slice_q      <= alive_d[bank*BANK_BYTES+:BANK_BYTES];
        start_prev_slice_q <= start_here[bank*BANK_BYTES+:BANK_BYTES];
      end
    end

    assign alive_q[bank*BANK_BYTES+:BANK_BYTES]      = alive_slice_q;
    assign start_prev_q[bank*BANK_BYTES+:BANK_BYTES] = start_prev_slice_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_q         <= '0;
      start_first_q <= 1'b0;
      byte1_q       <= '0;
      byte2_q       <= '0;
      first1_q      <= 1'b0;
      first2_q      <= 1'b0;
    end else if (valid_i) begin
      len_q         <= len_d;
      start_first_q <= start_first_d;
      byte1_q       <= byte_i;
      byte2_q       <= byte1_q;
      first1_q      <= first_i;
      first2_q      <= first1_q;
    end
  end

endmodule
