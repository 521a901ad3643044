// One window bank of the CAM: the bank's bytes of both window sets and its comparators.
module kz_cam_bank #(
    parameter int unsigned BANK_BYTES = 128,
    parameter int unsigned HIST_BYTES = 8,
    parameter int unsigned INDEX_W = $clog2(BANK_BYTES),
    parameter int unsigned HIST_WORD_W = (BANK_BYTES > HIST_BYTES) ? $clog2(
        BANK_BYTES / HIST_BYTES
    ) : 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // compare lane, loaded in the cycle before the bank compares
    input  logic                    lane_load_i,
    input  logic [             7:0] lane_byte_i,
    input  logic                    lane_set_i,
    input  logic [  BANK_BYTES-1:0] lane_written_i,
    input  logic                    compare_en_i,
    output logic [  BANK_BYTES-1:0] match_o,
    output logic [  BANK_BYTES-1:0] start_o,
    // ring write of the coded byte
    input  logic                    ring_wr_i,
    input  logic                    ring_set_i,
    input  logic [     INDEX_W-1:0] ring_index_i,
    input  logic [             7:0] ring_byte_i,
    // history word loaded into the shadow set
    input  logic                    load_wr_i,
    input  logic                    load_set_i,
    input  logic [ HIST_WORD_W-1:0] load_word_i,
    input  logic [8*HIST_BYTES-1:0] load_data_i
);

  localparam int unsigned SETS = 2;

  // ==========================================================================
  // COMPARE LANE
  // ==========================================================================
  // The lane holds its byte and set select while the bank is idle, so that the
  // comparators of a bank outside the window do not toggle.
  // The written mask marks the bytes that this frame has written before the
  // byte, so that only they can start a match.
  logic [           7:0] lane_byte_q;
  logic                  lane_set_q;
  logic [BANK_BYTES-1:0] lane_written_q;
  logic                  lane_clk;

  kz_icg u_lane_icg (
      .clk_i    (clk_i),
      .en_i     (lane_load_i),
      .test_en_i(1'b0),
      .clk_o    (lane_clk)
  );

  always_ff @(posedge lane_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_byte_q    <= '0;
      lane_set_q     <= 1'b0;
      lane_written_q <= '0;
    end else if (lane_load_i) begin
      lane_byte_q    <= lane_byte_i;
      lane_set_q     <= lane_set_i;
      lane_written_q <= lane_written_i;
    end
  end

  // ==========================================================================
  // WINDOW SETS
  // ==========================================================================
  logic [SETS-1:0][BANK_BYTES-1:0][7:0] set_bytes_q;

  for (genvar set = 0; set < SETS; set++) begin : g_set
    logic set_ring_wr;
    logic set_load_wr;
    logic set_clk_en;
    logic set_clk;

    assign set_ring_wr = ring_wr_i && (ring_set_i == 1'(set));
    assign set_load_wr = load_wr_i && (load_set_i == 1'(set));
    assign set_clk_en  = set_ring_wr || set_load_wr;

    kz_icg u_icg (
        .clk_i    (clk_i),
        .en_i     (set_clk_en),
        .test_en_i(1'b0),
        .clk_o    (set_clk)
    );

    // Window bytes are data and are not reset. A byte is read only after
    // this frame has written it, or after it was loaded from the history.
    for (genvar index = 0; index < BANK_BYTES; index++) begin : g_byte
      localparam int unsigned WORD = index / HIST_BYTES;
      localparam int unsigned LANE = index % HIST_BYTES;

      logic byte_ring_wr;
      logic byte_load_wr;

      assign byte_ring_wr = set_ring_wr && (ring_index_i == INDEX_W'(index));
      assign byte_load_wr = set_load_wr && (load_word_i == HIST_WORD_W'(WORD));

      always_ff @(posedge set_clk) begin
        if (byte_ring_wr) begin
          set_bytes_q[set][index] <= ring_byte_i;
        end else if (byte_load_wr) begin
          set_bytes_q[set][index] <= load_data_i[8*LANE+:8];
        end
      end
    end
  end

  // ==========================================================================
  // COMPARATORS
  // ==========================================================================
  for (genvar index = 0; index < BANK_BYTES; index++) begin : g_compare
    logic [7:0] window_byte;

    assign window_byte    = lane_set_q ? set_bytes_q[1][index] : set_bytes_q[0][index];
    assign match_o[index] = compare_en_i && (window_byte == lane_byte_q);
    assign start_o[index] = match_o[index] && lane_written_q[index];
  end

endmodule
