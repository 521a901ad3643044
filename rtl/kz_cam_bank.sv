// One window bank of the CAM: both window sets, the two compare lanes and their compare registers.
module kz_cam_bank
  import kz_pkg::*;
#(
    parameter int unsigned BANK_BYTES = 128,
    parameter int unsigned HIST_BYTES = 8,
    parameter int unsigned HIST_WORD_W = (BANK_BYTES > HIST_BYTES) ? $clog2(
        BANK_BYTES / HIST_BYTES
    ) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // compare lanes, loaded in the cycle before the bank compares
    input logic lane_load_i,
    input logic [LANES-1:0][7:0] lane_byte_i,
    input logic lane_set_i,
    input logic [BANK_BYTES-1:0] lane_written_i,  // written before lane 0
    input logic [BANK_BYTES-1:0] lane_here_i,  // index of lane 0
    input logic [BANK_BYTES-1:0] lane_next_i,  // index of lane 1
    input logic compare_en_i,
    input logic compare_clear_i,  // a beat compares without this bank
    input logic compare_wake_i,  // in reset and in the cycle after it
    output logic [LANES-1:0][BANK_BYTES-1:0] compare_o,
    // window writes of the compared bytes
    input logic [LANES-1:0] ring_wr_i,
    // history word loaded into the shadow set
    input logic load_wr_i,
    input logic load_set_i,
    input logic [HIST_WORD_W-1:0] load_word_i,
    input logic [8*HIST_BYTES-1:0] load_data_i
);

  localparam int unsigned SETS = 2;

  // ==========================================================================
  // COMPARE LANES
  // ==========================================================================
  // The lanes hold their bytes, set select and masks while the bank is idle,
  // so that the comparators of a bank outside the window do not toggle.
  logic [     LANES-1:0][7:0] lane_byte_q;
  logic                       lane_set_q;
  logic [BANK_BYTES-1:0]      lane_written_q;
  logic [BANK_BYTES-1:0]      lane_here_q;
  logic [BANK_BYTES-1:0]      lane_next_q;
  logic                       lane_clk;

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
      lane_here_q    <= '0;
      lane_next_q    <= '0;
    end else if (lane_load_i) begin
      lane_byte_q    <= lane_byte_i;
      lane_set_q     <= lane_set_i;
      lane_written_q <= lane_written_i;
      lane_here_q    <= lane_here_i;
      lane_next_q    <= lane_next_i;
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

    assign set_ring_wr = (ring_wr_i != '0) && (lane_set_q == 1'(set));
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
      localparam int unsigned OFFSET = index % HIST_BYTES;

      logic byte_wr0;
      logic byte_wr1;
      logic byte_load_wr;

      assign byte_wr0     = set_ring_wr && ring_wr_i[0] && lane_here_q[index];
      assign byte_wr1     = set_ring_wr && ring_wr_i[1] && lane_next_q[index];
      assign byte_load_wr = set_load_wr && (load_word_i == HIST_WORD_W'(WORD));

      always_ff @(posedge set_clk) begin
        if (byte_wr0) begin
          set_bytes_q[set][index] <= lane_byte_q[0];
        end else if (byte_wr1) begin
          set_bytes_q[set][index] <= lane_byte_q[1];
        end else if (byte_load_wr) begin
          set_bytes_q[set][index] <= load_data_i[8*OFFSET+:8];
        end
      end
    end
  end

  // ==========================================================================
  // COMPARATORS
  // ==========================================================================
  // Lane 1 sees lane 0's byte at lane 0's index, which is written only at
  // the end of this cycle. Only bytes written before a lane can start a
  // match, and lane 1's mask is one longer.
  logic [LANES-1:0][BANK_BYTES-1:0] compare_d;
  logic [LANES-1:0][BANK_BYTES-1:0] compare_q;
  logic                             compare_clk;

  for (genvar index = 0; index < BANK_BYTES; index++) begin : g_compare
    logic [7:0] window_byte;
    logic [7:0] lane1_byte;

    assign window_byte = lane_set_q ? set_bytes_q[1][index] : set_bytes_q[0][index];
    assign lane1_byte = lane_here_q[index] ? lane_byte_q[0] : window_byte;
    assign compare_d[0][index] = (window_byte == lane_byte_q[0]) && lane_written_q[index];
    assign compare_d[1][index] = (lane1_byte == lane_byte_q[1])
                              && (lane_written_q[index] || lane_here_q[index]);
  end

  // A bank that leaves the window clears its compare registers once and then
  // stays still, so that the decision stage needs no window mask in its loop.
  logic compare_dirty_q;
  logic compare_load;

  assign compare_load = compare_en_i || (compare_clear_i && compare_dirty_q) || compare_wake_i;

  kz_icg u_compare_icg (
      .clk_i    (clk_i),
      .en_i     (compare_load),
      .test_en_i(1'b0),
      .clk_o    (compare_clk)
  );

  always_ff @(posedge compare_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_q       <= '0;
      compare_dirty_q <= 1'b0;
    end else if (compare_load) begin
      compare_q       <= compare_en_i ? compare_d : '0;
      compare_dirty_q <= compare_en_i;
    end
  end

  assign compare_o = compare_q;

endmodule
