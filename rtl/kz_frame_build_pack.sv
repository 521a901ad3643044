// Byte packer of the frame builder: adds a beat's bytes to the stream buffer and takes a finished word off its front.
module kz_frame_build_pack
  import kz_pkg::*;
  import kz_frame_build_pkg::*;
(
    input  kz_fb_ctx_t                ctx_i,
    input  logic                      data_i,
    input  logic                      close_i,
    input  logic                      pair_i,
    input  kz_fb_token_t [ LANES-1:0] lane_i,
    input  logic         [PAGE_W-1:0] alloc_page_i,
    output kz_fb_ctx_t                ctx_o,
    output logic                      alloc_o,
    output logic                      word_valid_o,
    output kz_hot_wr_t                word_o
);

  localparam int unsigned SHIFT_PAD = BUF_BYTES + WORD_BYTES - WORK_BYTES;
  localparam int unsigned BEAT_BYTES_MAX = 5;  // two matches and a free flag byte

  // ==========================================================================
  // TOKEN PLACES
  // ==========================================================================
  // A group opens with a byte left free for its flags. The flag byte is
  // written there when the eighth token arrives or the frame closes, and only
  // then do the group's bytes count as finished. Two tokens of one beat cross
  // at most one group boundary, so at most one flag byte is written and at
  // most one new one is left free.
  kz_match_t [ LANES-1:0]      match;
  logic      [ LANES-1:0][7:0] low_byte;
  logic                        second;
  logic      [ LANES-1:0]      token;
  logic      [ LANES-1:0]      token_match;
  logic                        first_open;
  logic                        second_open;
  logic                        first_end;
  logic                        second_end;
  logic                        group_end;
  logic      [       1:0]      second_offset;
  logic      [       2:0]      first_size;
  logic      [       2:0]      beat_size;
  logic      [FILL_W-1:0]      first_fill;
  logic      [FILL_W-1:0]      second_fill;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign match[lane] = '{
            pad: 2'b00,
            len_m3: lane_i[lane].len_m3,
            dist_m1: lane_i[lane].dist_m1
        };
    assign low_byte[lane] = token_match[lane] ? match[lane][7:0] : lane_i[lane].data;
  end

  assign second         = data_i && pair_i;
  assign token[0]       = data_i && ctx_i.lzss;
  assign token[1]       = second && ctx_i.lzss;
  assign token_match[0] = token[0] && lane_i[0].is_match;
  assign token_match[1] = token[1] && lane_i[1].is_match;

  assign first_open     = token[0] && (ctx_i.tokens == 3'd0);
  assign second_open    = token[1] && (ctx_i.tokens == 3'd7);
  assign first_end      = token[0] && (ctx_i.tokens == 3'd7);
  assign second_end     = token[1] && (ctx_i.tokens == 3'd6);
  assign group_end      = first_end || second_end || (close_i && (ctx_i.tokens != '0));

  // Both lanes' places are offsets from the fill, so neither waits on the
  // other's sum.
  assign second_offset  = 2'(first_open) + 2'(token_match[0]) + 2'(second_open) + 2'd1;
  assign first_size     = 3'(first_open) + 3'(token_match[0]) + 3'd1;
  assign beat_size      = 3'(second_offset) + 3'(token_match[1]) + 3'd1;

  // The fill plus every size a beat can add is formed at once, and the
  // beat's size only selects one, which keeps the adder off the end of the
  // set context's path.
  logic [BEAT_BYTES_MAX:0][FILL_W-1:0] fill_plus;

  for (genvar add = 0; add <= BEAT_BYTES_MAX; add++) begin : g_fill_plus
    assign fill_plus[add] = ctx_i.fill + FILL_W'(add);
  end

  assign first_fill  = fill_plus[first_size];
  assign second_fill = fill_plus[beat_size];

  // ==========================================================================
  // GROUP FLAGS
  // ==========================================================================
  // Flag bits of the group so far with this beat's two added at their token
  // places. Bits 7:0 are the flag byte of a group that ends here, and bit 8
  // is the first flag of the group that the second token opens.
  logic [14:0] flags_all;

  assign flags_all = {8'd0, ctx_i.flags}
                   | (15'(token_match[0]) << ctx_i.tokens)
                   | (15'(token_match[1]) << (4'(ctx_i.tokens) + 4'd1));

  // ==========================================================================
  // WORKING BUFFER
  // ==========================================================================
  // Each place is the decoded fill shifted by the beat's own small offset,
  // so that no sum feeds the byte selects.
  logic [WORK_BYTES-1:0][7:0] work;
  logic [WORK_BYTES-1:0]      fill_place;
  logic [WORK_BYTES-1:0]      ready_place;
  logic [WORK_BYTES-1:0]      first_place;
  logic [WORK_BYTES-1:0]      first_high;
  logic [WORK_BYTES-1:0]      second_place;
  logic [WORK_BYTES-1:0]      second_high;
  logic [    FILL_W-1:0]      work_fill;
  logic [    FILL_W-1:0]      work_ready;

  for (genvar index = 0; index < WORK_BYTES; index++) begin : g_place
    assign fill_place[index]  = ctx_i.fill == FILL_W'(index);
    assign ready_place[index] = ctx_i.ready == FILL_W'(index);
  end

  assign first_place  = fill_place << first_open;
  assign first_high   = first_place << 1;
  assign second_place = fill_place << second_offset;
  assign second_high  = second_place << 1;

  always_comb begin
    work                = '0;
    work[BUF_BYTES-1:0] = ctx_i.bytes;
    for (int unsigned index = 0; index < WORK_BYTES; index++) begin
      if (data_i && first_place[index]) begin
        work[index] = low_byte[0];
      end
      if (token_match[0] && first_high[index]) begin
        work[index] = match[0][15:8];
      end
      if (second && second_place[index]) begin
        work[index] = low_byte[1];
      end
      if (token_match[1] && second_high[index]) begin
        work[index] = match[1][15:8];
      end
      if (group_end && ready_place[index]) begin
        work[index] = flags_all[7:0];
      end
    end
  end

  always_comb begin
    work_fill = ctx_i.fill;
    if (second) begin
      work_fill = second_fill;
    end else if (data_i) begin
      work_fill = first_fill;
    end
  end

  always_comb begin
    work_ready = ctx_i.ready;
    if (!ctx_i.lzss || (group_end && !first_end)) begin
      work_ready = work_fill;
    end else if (first_end) begin
      work_ready = first_fill;
    end
  end

  // ==========================================================================
  // WORD OFF THE FRONT
  // ==========================================================================
  // A word is full when the finished bytes reach eight. The test compares
  // the stored fill or ready count with constants, picked by the beat's own
  // bits, because the sums above come too late for a select of this fan-out.
  logic [WORD_BYTES-1:0] fill_reaches;  // bit k: fill + k bytes make a word
  logic                  ready_full;
  logic [           2:0] first_bytes;
  logic [           2:0] pair_bytes;
  logic                  word_full;
  logic                  page_start;
  logic                  tail_page;

  for (genvar add = 0; add < WORD_BYTES; add++) begin : g_reach
    assign fill_reaches[add] = ctx_i.fill >= FILL_W'(WORD_BYTES - add);
  end

  assign ready_full  = ctx_i.ready >= FILL_W'(WORD_BYTES);
  assign first_bytes = 3'd1 + 3'(token_match[0]);
  assign pair_bytes  = first_bytes + 3'd1 + 3'(token_match[1]);

  always_comb begin
    word_full = 1'b0;
    if (close_i) begin
      word_full = (ctx_i.tokens != '0 || !ctx_i.lzss) ? fill_reaches[0] : ready_full;
    end else if (data_i && !ctx_i.lzss) begin
      word_full = fill_reaches[second?2 : 1];
    end else if (data_i) begin
      if (first_end) begin
        word_full = fill_reaches[first_bytes];
      end else if (second_end) begin
        word_full = fill_reaches[pair_bytes];
      end else begin
        word_full = ready_full;
      end
    end
  end

  assign page_start   = ctx_i.wpos[PAGE_WORD_W-1:0] == '0;

  // A close with no word left takes the page of its tail bytes here when they
  // start a page, so that the close path always writes into a page it owns.
  assign tail_page  = close_i && !word_full && (ctx_i.fill != '0) && page_start;
  assign alloc_o    = (word_full && page_start) || tail_page;

  always_comb begin
    ctx_o        = ctx_i;
    ctx_o.tokens = ctx_i.tokens + 3'(token[0]) + 3'(token[1]);
    ctx_o.flags  = flags_all[6:0];
    if (group_end) begin
      ctx_o.tokens = first_end ? 3'(token[1]) : 3'd0;
      ctx_o.flags  = first_end ? flags_all[14:8] : 7'd0;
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
