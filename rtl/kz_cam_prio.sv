// Two-stage priority encoder that finds the nearest distance in a match vector.
module kz_cam_prio
  import kz_pkg::*;
  import kz_cam_pkg::*;
#(
    parameter int unsigned BANK_BYTES = 128,
    parameter int unsigned WINDOW_MAX = BANKS * BANK_BYTES,
    parameter int unsigned INDEX_W = $clog2(WINDOW_MAX)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    capture_i,  // every beat of the decision stage
    input  logic       [ BANKS-1:0]                 bank_en_i,
    input  logic                                    load_i,     // the beat decided a match
    input  logic                                    choice_i,
    input  logic       [ LANES-1:0][WINDOW_MAX-1:0] vector_i,
    input  logic       [ LANES-1:0][   INDEX_W-1:0] ptr_i,
    input  kz_window_e                              window_i,
    output logic       [DIST_W-1:0]                 dist_m1_o
);

  localparam int unsigned GROUP = (BANK_BYTES > 16) ? 16 : BANK_BYTES;
  localparam int unsigned GROUPS = WINDOW_MAX / GROUP;
  localparam int unsigned BIT_W = $clog2(GROUP);
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  // ==========================================================================
  // CANDIDATE REGISTERS
  // ==========================================================================
  // Both candidates and their pointers are taken with every beat, and the
  // choice selects one in the next cycle. A vector holds the window bytes
  // that the last byte of the match matched, and ptr is that byte's window
  // index. Bits below ptr are nearer than every bit at or above it, and the
  // highest bit of each part is the nearest of that part. Slices of banks
  // outside the window keep old bits, which the window mask hides.
  logic [     LANES-1:0][WINDOW_MAX-1:0] candidate_q;  // bank slices below
  logic [     LANES-1:0][   INDEX_W-1:0] candidate_ptr_q;
  logic                                  choice_q;
  logic [     BANKS-1:0]                 window_banks_q;
  logic [   INDEX_W-1:0]                 last_q;  // window size less one
  logic                                  stage1_load_q;
  logic [WINDOW_MAX-1:0]                 stage1_vector;
  logic [   INDEX_W-1:0]                 stage1_ptr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_load_q <= 1'b0;
    end else begin
      stage1_load_q <= load_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_ptr_q <= '0;
      choice_q        <= 1'b0;
      window_banks_q  <= '0;
      last_q          <= '0;
    end else if (capture_i) begin
      candidate_ptr_q <= ptr_i;
      choice_q        <= choice_i;
      window_banks_q  <= bank_en_i;
      last_q          <= INDEX_W'((BANK_BYTES << window_i) - 1);
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_candidate
    logic capture_en;
    logic capture_clk;

    assign capture_en = capture_i && bank_en_i[bank];

    kz_icg u_icg (
        .clk_i    (clk_i),
        .en_i     (capture_en),
        .test_en_i(1'b0),
        .clk_o    (capture_clk)
    );

    logic [LANES-1:0][BANK_BYTES-1:0] slice_q;

    always_ff @(posedge capture_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        slice_q <= '0;
      end else if (capture_en) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          slice_q[lane] <= vector_i[lane][bank*BANK_BYTES+:BANK_BYTES];
        end
      end
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign candidate_q[lane][bank*BANK_BYTES+:BANK_BYTES] = slice_q[lane];
    end

    assign stage1_vector[bank*BANK_BYTES+:BANK_BYTES] =
        candidate_q[choice_q][bank*BANK_BYTES+:BANK_BYTES] & {BANK_BYTES{window_banks_q[bank]}};
  end

  assign stage1_ptr = candidate_ptr_q[choice_q];

  // ==========================================================================
  // STAGE 1: GROUPS
  // ==========================================================================
  logic [GROUPS-1:0]            near_any_d;
  logic [GROUPS-1:0][BIT_W-1:0] near_bit_d;
  logic [GROUPS-1:0]            far_any_d;
  logic [GROUPS-1:0][BIT_W-1:0] far_bit_d;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic [GROUP-1:0] near_bits;
    logic [GROUP-1:0] far_bits;

    for (genvar bit_index = 0; bit_index < GROUP; bit_index++) begin : g_bit
      localparam int unsigned INDEX = group * GROUP + bit_index;
      logic below;

      if (INDEX == WINDOW_MAX - 1) begin : g_top
        assign below = 1'b0;
      end else begin : g_lower
        assign below = INDEX_W'(INDEX) < stage1_ptr;
      end
      assign near_bits[bit_index] = stage1_vector[INDEX] && below;
      assign far_bits[bit_index]  = stage1_vector[INDEX] && !below;
    end

    always_comb begin
      near_bit_d[group] = '0;
      far_bit_d[group]  = '0;
      for (int unsigned bit_index = 0; bit_index < GROUP; bit_index++) begin
        if (near_bits[bit_index]) begin
          near_bit_d[group] = BIT_W'(bit_index);
        end
        if (far_bits[bit_index]) begin
          far_bit_d[group] = BIT_W'(bit_index);
        end
      end
    end

    assign near_any_d[group] = |near_bits;
    assign far_any_d[group]  = |far_bits;
  end

  logic [ GROUPS-1:0]            near_any_q;
  logic [ GROUPS-1:0][BIT_W-1:0] near_bit_q;
  logic [ GROUPS-1:0]            far_any_q;
  logic [ GROUPS-1:0][BIT_W-1:0] far_bit_q;
  logic [INDEX_W-1:0]            stage2_ptr_q;
  logic [INDEX_W-1:0]            stage2_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_any_q    <= '0;
      near_bit_q    <= '0;
      far_any_q     <= '0;
      far_bit_q     <= '0;
      stage2_ptr_q  <= '0;
      stage2_last_q <= '0;
    end else if (stage1_load_q) begin
      near_any_q    <= near_any_d;
      near_bit_q    <= near_bit_d;
      far_any_q     <= far_any_d;
      far_bit_q     <= far_bit_d;
      stage2_ptr_q  <= stage1_ptr;
      stage2_last_q <= last_q;
    end
  end

  // ==========================================================================
  // STAGE 2: WINDOW
  // ==========================================================================
  logic [GROUP_W-1:0] near_group;
  logic [GROUP_W-1:0] far_group;
  logic [INDEX_W-1:0] index;
  logic [INDEX_W-1:0] dist_m1;

  always_comb begin
    near_group = '0;
    far_group  = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      if (near_any_q[group]) begin
        near_group = GROUP_W'(group);
      end
      if (far_any_q[group]) begin
        far_group = GROUP_W'(group);
      end
    end
  end

  assign index     = (near_any_q != '0) ? {near_group, near_bit_q[near_group]}
                                        : {far_group, far_bit_q[far_group]};
  assign dist_m1 = (stage2_ptr_q - index - 1'b1) & stage2_last_q;

  // The distance is registered, so that the output queue takes it from a flop.
  logic              stage2_load_q;
  logic [DIST_W-1:0] dist_m1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_load_q <= 1'b0;
    end else begin
      stage2_load_q <= stage1_load_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_m1_q <= '0;
    end else if (stage2_load_q) begin
      dist_m1_q <= DIST_W'(dist_m1);
    end
  end

  assign dist_m1_o = dist_m1_q;

endmodule
