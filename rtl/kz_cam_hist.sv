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
    // coded bytes of the active stream, lane 0 first
    input logic [LANES-1:0] byte_valid_i,
    input logic [CTX_W-1:0] byte_stream_i,
    input logic [LANES-1:0][INDEX_W-1:0] byte_index_i,
    input logic [LANES-1:0][7:0] byte_i,
    input logic open_valid_i,
    input logic [CTX_W-1:0] open_stream_i,
    input logic flush_i,  // active stream changes at this edge
    output logic flush_ready_o,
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

  localparam int unsigned WORD_OFFSET_W = (HIST_BYTES > 1) ? $clog2(HIST_BYTES) : 1;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_INDEX_W = $clog2(BANK_BYTES);
  localparam int unsigned RAM_DEPTH = (STREAM_COUNT * WORDS > 2) ? STREAM_COUNT * WORDS : 2;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned RAM_WIDTH = 8 * HIST_BYTES;
  localparam int unsigned SLOTS_PER_BANK = 2;

  function automatic logic [RAM_ADDR_W-1:0] ram_addr(input logic [CTX_W-1:0] stream,
                                                     input logic [HIST_WORD_W-1:0] word);
    return RAM_ADDR_W'(32'(stream) * WORDS + 32'(word));
  endfunction

  typedef struct packed {
    logic [RAM_ADDR_W-1:0]      addr;
    logic [HIST_BYTES-1:0][7:0] data;
    logic [HIST_BYTES-1:0]      mask;
  } kz_cam_hist_write_t;

  // ==========================================================================
  // PARTIAL WORD
  // ==========================================================================
  logic [ HIST_BYTES-1:0][              7:0] acc_data_q;
  logic [ HIST_BYTES-1:0]                    acc_mask_q;
  logic [      CTX_W-1:0]                    acc_stream_q;
  logic [     BANK_W-1:0]                    acc_bank_q;
  logic [HIST_WORD_W-1:0]                    acc_word_q;

  logic [      LANES-1:0][       BANK_W-1:0] byte_bank;
  logic [      LANES-1:0][  HIST_WORD_W-1:0] byte_word;
  logic [      LANES-1:0][WORD_OFFSET_W-1:0] byte_offset;
  logic [      LANES-1:0]                    byte_closes;  // last byte of its word

  for (genvar lane = 0; lane < LANES; lane++) begin : g_byte
    assign byte_bank[lane] = BANK_W'(byte_index_i[lane] >> BANK_INDEX_W);
    assign byte_word[lane] = HIST_WORD_W'((byte_index_i[lane] & INDEX_W'(BANK_BYTES - 1)) >> $clog2(
        HIST_BYTES
    ));
    assign byte_offset[lane] = WORD_OFFSET_W'(byte_index_i[lane] & INDEX_W'(HIST_BYTES - 1));
    assign byte_closes[lane] = byte_valid_i[lane] && (32'(byte_offset[lane]) == HIST_BYTES - 1);
  end

  // A word is written when its last byte arrives, and a partial word when the
  // active stream changes, with the mask of the bytes added since the last
  // write. The bytes below were written before, so they are not masked in.
  // Lane 0 can close a word while lane 1 opens the next one, and a flush in
  // the same cycle then writes that one too.
  logic               [ HIST_BYTES-1:0][7:0] acc_data_d;
  logic               [ HIST_BYTES-1:0]      acc_mask_d;
  logic               [      CTX_W-1:0]      acc_stream_d;
  logic               [     BANK_W-1:0]      acc_bank_d;
  logic               [HIST_WORD_W-1:0]      acc_word_d;
  logic                                      closed_valid;
  logic               [     BANK_W-1:0]      closed_bank;
  kz_cam_hist_write_t                        closed;
  logic                                      flushed_valid;
  kz_cam_hist_write_t                        flushed;

  always_comb begin
    acc_data_d   = acc_data_q;
    acc_mask_d   = acc_mask_q;
    acc_stream_d = acc_stream_q;
    acc_bank_d   = acc_bank_q;
    acc_word_d   = acc_word_q;
    closed_valid = 1'b0;
    closed_bank  = '0;
    closed       = '0;

    // A reopened frame drops the partial word of its last frame.
    if (open_valid_i && (open_stream_i == acc_stream_q)) begin
      acc_mask_d = '0;
    end

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (byte_valid_i[lane]) begin
        acc_data_d[byte_offset[lane]] = byte_i[lane];
        acc_mask_d[byte_offset[lane]] = 1'b1;
        acc_stream_d                  = byte_stream_i;
        acc_bank_d                    = byte_bank[lane];
        acc_word_d                    = byte_word[lane];
        if (byte_closes[lane]) begin
          closed_valid = 1'b1;
          closed_bank  = acc_bank_d;
          closed.addr  = ram_addr(acc_stream_d, acc_word_d);
          closed.data  = acc_data_d;
          closed.mask  = acc_mask_d;
          acc_mask_d   = '0;
        end
      end
    end

    flushed_valid = flush_i && (acc_mask_d != '0);
    flushed.addr  = ram_addr(acc_stream_d, acc_word_d);
    flushed.data  = acc_data_d;
    flushed.mask  = acc_mask_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_mask_q   <= '0;
      acc_stream_q <= '0;
      acc_bank_q   <= '0;
      acc_word_q   <= '0;
    end else begin
      acc_mask_q   <= flushed_valid ? '0 : acc_mask_d;
      acc_stream_q <= acc_stream_d;
      acc_bank_q   <= acc_bank_d;
      acc_word_q   <= acc_word_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (byte_valid_i != '0) begin
      acc_data_q <= acc_data_d;
    end
  end

  // ==========================================================================
  // WRITE SLOTS
  // ==========================================================================
  // Each bank keeps two writes in order and writes one a cycle. Loads read a
  // bank only while it has no write waiting, so a read never overtakes a
  // write. A flush adds up to two writes, so it waits until no bank holds
  // more than one.
  logic               [BANKS-1:0]                     ram_write;
  logic               [BANKS-1:0]                     ram_read;
  logic               [BANKS-1:0][SLOTS_PER_BANK-1:0] slot_valid_q;
  kz_cam_hist_write_t [BANKS-1:0][SLOTS_PER_BANK-1:0] slot_q;
  logic               [BANKS-1:0]                     bank_ready;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_slots
    logic [SLOTS_PER_BANK-1:0] valid_d;
    kz_cam_hist_write_t [SLOTS_PER_BANK-1:0] slot_d;
    logic push_closed;
    logic push_flushed;

    assign push_closed    = closed_valid && (closed_bank == BANK_W'(bank));
    assign push_flushed   = flushed_valid && (acc_bank_d == BANK_W'(bank));
    assign ram_write[bank] = slot_valid_q[bank][0];
    assign bank_ready[bank] = !slot_valid_q[bank][1];

    always_comb begin
      valid_d = {1'b0, slot_valid_q[bank][1]};
      slot_d  = {slot_q[bank][0], slot_q[bank][1]};
      if (push_closed) begin
        if (!valid_d[0]) begin
          valid_d[0] = 1'b1;
          slot_d[0]  = closed;
        end else begin
          valid_d[1] = 1'b1;
          slot_d[1]  = closed;
        end
      end
      if (push_flushed) begin
        if (!valid_d[0]) begin
          valid_d[0] = 1'b1;
          slot_d[0]  = flushed;
        end else begin
          valid_d[1] = 1'b1;
          slot_d[1]  = flushed;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q[bank] <= '0;
      end else begin
        slot_valid_q[bank] <= valid_d;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_q[bank] <= '0;
      end else if (push_closed || push_flushed || slot_valid_q[bank][0]) begin
        slot_q[bank] <= slot_d;
      end
    end
  end

  assign flush_ready_o = bank_ready == '1;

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

    assign ram_read[bank] = need_q[bank] && !ram_write[bank];
    assign last_word      = word_q[bank] == load_last_q[bank];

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

    for (genvar offset = 0; offset < HIST_BYTES; offset++) begin : g_mask
      assign ram_wmask[8*offset+:8] = {8{slot_q[bank][0].mask[offset]}};
    end

    kz_ram_1p #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(RAM_WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .cs_i   (ram_write[bank] || ram_read[bank]),
        .we_i   (ram_write[bank]),
        .addr_i (ram_write[bank] ? slot_q[bank][0].addr : ram_addr(load_stream_q, word_q[bank])),
        .wdata_i(slot_q[bank][0].data),
        .wmask_i(ram_wmask),
        .rdata_o(ram_rdata[bank])
    );

    assign load_wr_o[bank]   = pending_q[bank];
    assign load_word_o[bank] = pending_word_q[bank];
    assign load_data_o[bank] = ram_rdata[bank];
  end

  assign load_done_o = (need_q == '0) && (pending_q == '0);
  assign idle_o      = load_done_o && (slot_valid_q == '0);

endmodule
