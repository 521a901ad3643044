// Per-stream window history of the CAM: coalesced write-through and shadow set loads.
module kz_cam_hist
  import kz_pkg::*;
  import kz_cam_pkg::*;
#(
    parameter int unsigned BANK_BYTES = 128,
    parameter int unsigned STREAM_COUNT = STREAMS,
    parameter int unsigned HIST_BYTES = (BANK_BYTES < WORD_BYTES) ? BANK_BYTES : WORD_BYTES,
    parameter int unsigned WINDOW_MAX = BANKS * BANK_BYTES,
    parameter int unsigned INDEX_W = $clog2(WINDOW_MAX),
    parameter int unsigned WORDS = BANK_BYTES / HIST_BYTES,  // history words per bank and stream
    parameter int unsigned HIST_WORD_W = (WORDS > 1) ? $clog2(WORDS) : 1,
    parameter int unsigned CTX_W = (STREAM_COUNT > 1) ? $clog2(STREAM_COUNT) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // coded bytes of the active stream
    input logic byte_valid_i,
    input logic [CTX_W-1:0] byte_stream_i,
    input logic [INDEX_W-1:0] byte_index_i,
    input logic [7:0] byte_i,
    input logic open_valid_i,
    input logic [CTX_W-1:0] open_stream_i,
    input logic flush_i,  // active stream changes at this edge
    // shadow set load
    input logic load_start_i,
    input logic [CTX_W-1:0] load_stream_i,
    input logic [BANKS-1:0] load_banks_i,
    input logic [BANKS-1:0][HIST_WORD_W-1:0] load_last_i,  // last word of each bank
    output logic [BANKS-1:0] load_wr_o,
    output logic [BANKS-1:0][HIST_WORD_W-1:0] load_word_o,
    output logic [BANKS-1:0][8*HIST_BYTES-1:0] load_data_o,
    output logic load_done_o,
    output logic idle_o
);

  localparam int unsigned LANE_W = (HIST_BYTES > 1) ? $clog2(HIST_BYTES) : 1;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_INDEX_W = $clog2(BANK_BYTES);
  localparam int unsigned RAM_DEPTH = (STREAM_COUNT * WORDS > 2) ? STREAM_COUNT * WORDS : 2;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned RAM_WIDTH = 8 * HIST_BYTES;

  function automatic logic [RAM_ADDR_W-1:0] ram_addr(input logic [CTX_W-1:0] stream,
                                                     input logic [HIST_WORD_W-1:0] word);
    return RAM_ADDR_W'(32'(stream) * WORDS + 32'(word));
  endfunction

  // ==========================================================================
  // PARTIAL WORD
  // ==========================================================================
  logic [ HIST_BYTES-1:0][7:0] acc_data_q;
  logic [ HIST_BYTES-1:0]      acc_mask_q;
  logic [      CTX_W-1:0]      acc_stream_q;
  logic [     BANK_W-1:0]      acc_bank_q;
  logic [HIST_WORD_W-1:0]      acc_word_q;

  logic [ HIST_BYTES-1:0][7:0] acc_data_d;
  logic [ HIST_BYTES-1:0]      acc_mask_d;
  logic [      CTX_W-1:0]      acc_stream_d;
  logic [     BANK_W-1:0]      acc_bank_d;
  logic [HIST_WORD_W-1:0]      acc_word_d;
  logic [     BANK_W-1:0]      byte_bank;
  logic [HIST_WORD_W-1:0]      byte_word;
  logic [     LANE_W-1:0]      byte_lane;
  logic                        word_full;
  logic                        write_d;

  assign byte_bank = BANK_W'(byte_index_i >> BANK_INDEX_W);
  assign byte_word = HIST_WORD_W'((byte_index_i & INDEX_W'(BANK_BYTES - 1)) >> $clog2(HIST_BYTES));
  assign byte_lane = LANE_W'(byte_index_i & INDEX_W'(HIST_BYTES - 1));
  assign word_full = byte_valid_i && (32'(byte_lane) == HIST_BYTES - 1);

  always_comb begin
    acc_data_d = acc_data_q;
    acc_mask_d = acc_mask_q;
    // A reopened frame drops the partial word of its last frame.
    if (open_valid_i && (open_stream_i == acc_stream_q)) begin
      acc_mask_d = '0;
    end
    acc_stream_d = acc_stream_q;
    acc_bank_d   = acc_bank_q;
    acc_word_d   = acc_word_q;
    if (byte_valid_i) begin
      acc_data_d[byte_lane] = byte_i;
      acc_mask_d[byte_lane] = 1'b1;
      acc_stream_d          = byte_stream_i;
      acc_bank_d            = byte_bank;
      acc_word_d            = byte_word;
    end
  end

  // A word is written when its last byte arrives, and a partial word when the
  // active stream changes, with the mask of the bytes added since the last
  // write. The bytes below were written before, so they are not masked in.
  assign write_d = word_full || (flush_i && (acc_mask_d != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_mask_q   <= '0;
      acc_stream_q <= '0;
      acc_bank_q   <= '0;
      acc_word_q   <= '0;
    end else begin
      acc_mask_q   <= write_d ? '0 : acc_mask_d;
      acc_stream_q <= acc_stream_d;
      acc_bank_q   <= acc_bank_d;
      acc_word_q   <= acc_word_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (byte_valid_i) begin
      acc_data_q <= acc_data_d;
    end
  end

  // ==========================================================================
  // WRITE REGISTER
  // ==========================================================================
  logic                       wr_valid_q;
  logic [    BANK_W-1:0]      wr_bank_q;
  logic [RAM_ADDR_W-1:0]      wr_addr_q;
  logic [HIST_BYTES-1:0][7:0] wr_data_q;
  logic [HIST_BYTES-1:0]      wr_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= write_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_bank_q <= '0;
      wr_addr_q <= '0;
      wr_data_q <= '0;
      wr_mask_q <= '0;
    end else if (write_d) begin
      wr_bank_q <= acc_bank_d;
      wr_addr_q <= ram_addr(acc_stream_d, acc_word_d);
      wr_data_q <= acc_data_d;
      wr_mask_q <= acc_mask_d;
    end
  end

  // ==========================================================================
  // LOAD
  // ==========================================================================
  // Each bank reads its words in every cycle that the write-through leaves
  // free. A new start drops the read issued in the same cycle.
  logic [CTX_W-1:0]                  load_stream_q;
  logic [BANKS-1:0][HIST_WORD_W-1:0] load_last_q;
  logic [BANKS-1:0]                  need_q;
  logic [BANKS-1:0][HIST_WORD_W-1:0] word_q;
  logic [BANKS-1:0]                  pending_q;
  logic [BANKS-1:0][HIST_WORD_W-1:0] pending_word_q;
  logic [BANKS-1:0]                  ram_write;
  logic [BANKS-1:0]                  ram_read;
  logic [BANKS-1:0][  RAM_WIDTH-1:0] ram_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_stream_q <= '0;
      load_last_q   <= '0;
    end else if (load_start_i) begin
      load_stream_q <= load_stream_i;
      load_last_q   <= load_last_i;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic                 last_word;
    logic [RAM_WIDTH-1:0] ram_wmask;

    assign ram_write[bank] = wr_valid_q && (wr_bank_q == BANK_W'(bank));
    assign ram_read[bank]  = need_q[bank] && !ram_write[bank];
    assign last_word       = word_q[bank] == load_last_q[bank];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        need_q[bank] <= 1'b0;
        word_q[bank] <= '0;
      end else if (load_start_i) begin
        need_q[bank] <= load_banks_i[bank];
        word_q[bank] <= '0;
      end else if (ram_read[bank]) begin
        need_q[bank] <= !last_word;
        word_q[bank] <= last_word ? '0 : word_q[bank] + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[bank] <= 1'b0;
      end else begin
        pending_q[bank] <= ram_read[bank] && !load_start_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_word_q[bank] <= '0;
      end else if (ram_read[bank]) begin
        pending_word_q[bank] <= word_q[bank];
      end
    end

    for (genvar lane = 0; lane < HIST_BYTES; lane++) begin : g_mask
      assign ram_wmask[8*lane+:8] = {8{wr_mask_q[lane]}};
    end

    kz_ram_1p #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(RAM_WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .cs_i   (ram_write[bank] || ram_read[bank]),
        .we_i   (ram_write[bank]),
        .addr_i (ram_write[bank] ? wr_addr_q : ram_addr(load_stream_q, word_q[bank])),
        .wdata_i(wr_data_q),
        .wmask_i(ram_wmask),
        .rdata_o(ram_rdata[bank])
    );

    assign load_wr_o[bank]   = pending_q[bank];
    assign load_word_o[bank] = pending_word_q[bank];
    assign load_data_o[bank] = ram_rdata[bank];
  end

  assign load_done_o = (need_q == '0) && (pending_q == '0);
  assign idle_o      = load_done_o && !wr_valid_q;

endmodule
