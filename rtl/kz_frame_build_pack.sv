// Byte packer of the frame builder: adds a beat's bytes to the stream buffer and takes a finished word off its front.
module kz_frame_build_pack
  import kz_pkg::*;
  import kz_frame_build_pkg::*;
(
    input  kz_fb_ctx_t              ctx_i,
    input  logic                    data_i,
    input  logic                    close_i,
    input  logic       [       7:0] byte_i,
    input  logic                    is_match_i,
    input  logic       [DIST_W-1:0] dist_m1_i,
    input  logic       [ LEN_W-1:0] len_m3_i,
    input  logic       [PAGE_W-1:0] alloc_page_i,
    output kz_fb_ctx_t              ctx_o,
    output logic                    alloc_o,
    output logic                    word_valid_o,
    output kz_hot_wr_t              word_o
);

  localparam int unsigned SHIFT_PAD = BUF_BYTES + WORD_BYTES - WORK_BYTES;

  // ==========================================================================
  // TOKEN BYTES
  // ==========================================================================
  // A group opens with a byte left free for its flags. The flag byte is
  // written there when the eighth token arrives or the frame closes, and only
  // then do the group's bytes count as finished.
  kz_match_t              match;
  logic                   token;
  logic                   token_match;
  logic                   group_open;
  logic                   group_end;
  logic      [FILL_W-1:0] first_index;
  logic      [FILL_W-1:0] second_index;
  logic      [FILL_W-1:0] append;
  logic      [       7:0] first_byte;
  logic      [       7:0] flag_byte;

  assign match        = '{pad: 2'b00, len_m3: len_m3_i, dist_m1: dist_m1_i};
  assign token        = data_i && ctx_i.lzss;
  assign token_match  = token && is_match_i;
  assign group_open   = token && (ctx_i.tokens == '0);
  assign group_end    = (token && (ctx_i.tokens == 3'd7)) || (close_i && (ctx_i.tokens != '0));

  assign first_index  = ctx_i.fill + FILL_W'(group_open);
  assign second_index = first_index + 1'b1;
  assign append       = data_i ? FILL_W'(1) + FILL_W'(group_open) + FILL_W'(token_match) : '0;
  assign first_byte   = token_match ? match[7:0] : byte_i;
  assign flag_byte    = {token_match, ctx_i.flags};

  // ==========================================================================
  // WORKING BUFFER
  // ==========================================================================
  logic [WORK_BYTES-1:0][7:0] work;
  logic [    FILL_W-1:0]      work_fill;
  logic [    FILL_W-1:0]      work_ready;

  always_comb begin
    work                = '0;
    work[BUF_BYTES-1:0] = ctx_i.bytes;
    for (int unsigned index = 0; index < WORK_BYTES; index++) begin
      if (data_i && (first_index == FILL_W'(index))) begin
        work[index] = first_byte;
      end
      if (token_match && (second_index == FILL_W'(index))) begin
        work[index] = match[15:8];
      end
      if (group_end && (ctx_i.ready == FILL_W'(index))) begin
        work[index] = flag_byte;
      end
    end
  end

  assign work_fill  = ctx_i.fill + append;
  assign work_ready = (group_end || !ctx_i.lzss) ? work_fill : ctx_i.ready;

  // ==========================================================================
  // WORD OFF THE FRONT
  // ==========================================================================
  logic word_full;
  logic page_start;
  logic tail_page;

  assign word_full  = (data_i || close_i) && (work_ready >= FILL_W'(WORD_BYTES));
  assign page_start = ctx_i.wpos[PAGE_WORD_W-1:0] == '0;

  // A close with no word left takes the page of its tail bytes here when they
  // start a page, so that the close path always writes into a page it owns.
  assign tail_page  = close_i && !word_full && (work_fill != '0) && page_start;
  assign alloc_o    = (word_full && page_start) || tail_page;

  always_comb begin
    ctx_o        = ctx_i;
    ctx_o.tokens = group_end ? '0 : ctx_i.tokens + 3'(token);
    ctx_o.flags  = group_end ? '0 : ctx_i.flags;
    if (token && !group_end) begin
      ctx_o.flags[ctx_i.tokens] = is_match_i;
    end
    ctx_o.fill     = work_fill;
    ctx_o.ready    = work_ready;
    ctx_o.bytes    = work[BUF_BYTES-1:0];
    ctx_o.cur_page = alloc_o ? alloc_page_i : ctx_i.cur_page;
    if (word_full) begin
      ctx_o.fill  = work_fill - FILL_W'(WORD_BYTES);
      ctx_o.ready = work_ready - FILL_W'(WORD_BYTES);
      ctx_o.bytes = {(8 * SHIFT_PAD)'(0), work[WORK_BYTES-1:WORD_BYTES]};
      ctx_o.wpos  = ctx_i.wpos + 1'b1;
    end
  end

  // ==========================================================================
  // PAGE WRITE
  // ==========================================================================
  assign word_valid_o = word_full;
  assign word_o.page  = alloc_o ? alloc_page_i : ctx_i.cur_page;
  assign word_o.word  = ctx_i.wpos[PAGE_WORD_W-1:0];
  assign word_o.data  = work[WORD_BYTES-1:0];
  assign word_o.mask  = '1;

endmodule
