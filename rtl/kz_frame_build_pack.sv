// Word packer of the frame builder, placing emitted payload bytes into 64-bit page words.
module kz_frame_build_pack
  import kz_pkg::*;
#(
    parameter int unsigned LANES = 1,  // bytes emitted per cycle, 1 to 8
    parameter int unsigned POS_W = FRAME_PAGES_W + 8,
    parameter int unsigned COUNT_W = $clog2(LANES + 1)
) (
    input  logic       [  POS_W-1:0]      pos_i,
    input  logic       [ PAGE_W-1:0]      page_i,
    input  logic       [ WORD_W-9:0]      partial_i,
    input  logic       [       31:0]      crc_i,
    input  logic       [COUNT_W-1:0]      count_i,
    input  logic       [  LANES-1:0][7:0] bytes_i,
    input  logic       [ PAGE_W-1:0]      alloc_page_i,
    output logic                          alloc_o,
    output logic       [  POS_W-1:0]      pos_o,
    output logic       [ PAGE_W-1:0]      page_o,
    output logic       [ WORD_W-9:0]      partial_o,
    output logic       [       31:0]      crc_o,
    output logic                          word_valid_o,
    output kz_hot_wr_t                    word_o
);

  localparam int unsigned BYTE_W = $clog2(WORD_BYTES);
  localparam int unsigned PAGE_BYTE_W = $clog2(PAGE_BYTES);
  localparam int unsigned STAGE_BYTES = 2 * WORD_BYTES - 1;  // open word and spill

  // ==========================================================================
  // BYTE PLACEMENT
  // ==========================================================================
  logic [     BYTE_W-1:0]      offset;
  logic [       BYTE_W:0]      fill;
  logic [STAGE_BYTES-1:0][7:0] staged;

  assign offset = pos_i[BYTE_W-1:0];
  assign fill   = {1'b0, offset} + (BYTE_W + 1)'(count_i);

  // Bytes of the open word above the offset are stale context and are
  // cleared, so that only bytes of this frame reach a page or the CRC.
  always_comb begin
    staged = '0;
    for (int unsigned index = 0; index < WORD_BYTES - 1; index++) begin
      if (index < 32'(offset)) begin
        staged[index] = partial_i[8*index+:8];
      end
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane < 32'(count_i)) begin
        staged[32'(offset)+lane] = bytes_i[lane];
      end
    end
  end

  // ==========================================================================
  // WORD COMPLETION
  // ==========================================================================
  logic                   word_full;
  logic                   page_start;
  logic                   spill_new_page;
  logic [PAGE_WORD_W-1:0] word_index;
  logic [     WORD_W-1:0] word_data;

  assign word_index     = pos_i[PAGE_BYTE_W-1:BYTE_W];
  assign word_full      = fill[BYTE_W];
  assign word_data      = staged[WORD_BYTES-1:0];

  // A page is taken when the first byte of a new page is emitted. With more
  // than one lane that byte can be a spill past the last word of a page.
  assign page_start     = (count_i != '0) && (pos_i[PAGE_BYTE_W-1:0] == '0);
  assign spill_new_page = (word_index == '1) && (fill > (BYTE_W + 1)'(WORD_BYTES));
  assign alloc_o        = page_start || spill_new_page;

  assign pos_o          = pos_i + POS_W'(count_i);
  assign page_o         = alloc_o ? alloc_page_i : page_i;
  assign partial_o      = word_full ? staged[STAGE_BYTES-1:WORD_BYTES] : staged[WORD_BYTES-2:0];

  // ==========================================================================
  // CRC OVER WHOLE WORDS
  // ==========================================================================
  logic [31:0] crc_word;

  kz_crc32_d64 u_crc (
      .crc_i (crc_i),
      .data_i(word_data),
      .crc_o (crc_word)
  );

  assign crc_o = word_full ? crc_word : crc_i;

  // ==========================================================================
  // PAGE WRITE
  // ==========================================================================
  assign word_valid_o = word_full;
  assign word_o.page = page_start ? alloc_page_i : page_i;
  assign word_o.word = word_index;
  assign word_o.data = word_data;
  assign word_o.mask = '1;

endmodule
