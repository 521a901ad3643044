// LZSS decoder: group parse, token queue and match copy from its own 512-byte history.
module kz_decomp_lzss
  import kz_pkg::*;
  import kz_decomp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                       init_i,      // a frame's decode starts
    input logic                       run_i,
    input kz_window_e                 window_i,
    input logic                       limit_en_i,  // stop at the raw length (LZSS mode)
    input logic       [RAW_LEN_W-1:0] raw_len_i,

    input  logic [TAKE_W-1:0]      avail_i,
    input  logic [TAKE_W-1:0]      left_i,
    input  logic [       2:0][7:0] peek_i,
    output logic [TAKE_W-1:0]      take_o,

    output logic               out_valid_o,
    output kz_dec_elem_t       out_elem_o,
    output logic               out_next_valid_o,  // a second element follows the first
    output kz_dec_elem_t       out_next_o,
    input  logic         [1:0] out_take_i,        // elements taken, 0 to 2

    output logic busy_o  // may parse or copy, or a history write or position step is due
);

  localparam int unsigned ROW_W = HIST_W - 1;  // history row of an even and an odd byte
  localparam int unsigned BANK_ROWS = 1 << ROW_W;
  localparam int unsigned FLAG_SLOT_W = 4;  // token slot in a group, 8 when a flag byte is due
  localparam logic [FLAG_SLOT_W-1:0] SLOT_FLAG = FLAG_SLOT_W'(8);

  typedef enum logic [1:0] {
    TOKEN_LITERAL = 2'd0,
    TOKEN_MATCH   = 2'd1,
    TOKEN_END     = 2'd2,
    TOKEN_FAULT   = 2'd3
  } token_kind_e;

  typedef struct packed {
    token_kind_e            kind;
    logic                   pair;        // a literal followed by a second one
    logic [7:0]             literal;
    logic [7:0]             second;
    logic [MATCH_LEN_W-1:0] length;
    logic [HIST_W-1:0]      source;      // history byte of the first copied byte
    logic [ROW_W-1:0]       even_row;    // even bank row of the first two copied bytes
    logic                   near_one;    // distance 1
    logic                   near_two;    // distance 2
    logic                   near_three;  // distance 3
  } token_t;

  // ==========================================================================
  // GROUP PARSE
  // ==========================================================================
  // A flag byte is taken in the same cycle as the first token of its group, so
  // a group costs no cycle of its own.
  logic      [FLAG_SLOT_W-1:0] slot_q;
  logic      [            7:0] flags_q;
  logic      [      POS_W-1:0] pos_q;  // output byte of the last token taken
  logic      [      POS_W-1:0] room_q;  // bytes up to the raw length before it
  logic      [MATCH_LEN_W-1:0] step_q;  // bytes of the last token, added a cycle later
  logic      [      POS_W-1:0] pos;  // output byte of the next token
  logic      [      POS_W-1:0] room;
  logic                        done_q;
  logic                        tok_room;

  logic                        flag_due;
  logic                        flag_ready;
  logic      [            7:0] flags;
  logic      [            2:0] slot;
  logic      [            7:0] token_low;
  logic      [            7:0] token_high;
  kz_match_t                   code;
  logic                        is_match;
  logic      [     TAKE_W-1:0] need;
  logic      [MATCH_LEN_W-1:0] length;
  logic      [       HIST_W:0] distance;
  logic      [       HIST_W:0] window_bytes;
  logic      [MATCH_LEN_W-1:0] produced;
  logic      [      POS_W-1:0] room_less_min;
  logic                        room_short;
  logic                        limit_reached;
  logic                        at_end;
  logic                        end_clean;
  logic                        cut;
  logic                        bad_match;
  logic                        over_limit;
  logic                        parse_try;
  logic                        parse_stop;
  logic                        parse_token;
  logic                        parse_pair;
  logic                        pair_ok;
  logic                        next_literal;
  logic      [     TAKE_W-1:0] take;
  token_t                      token;

  assign flag_due = slot_q == SLOT_FLAG;
  assign flags = flag_due ? peek_i[0] : flags_q;
  assign slot = flag_due ? 3'd0 : slot_q[2:0];
  assign token_low = flag_due ? peek_i[1] : peek_i[0];
  assign token_high = flag_due ? peek_i[2] : peek_i[1];
  assign code = kz_match_t'({token_high, token_low});
  assign is_match = flags[slot];
  assign need = TAKE_W'(flag_due) + (is_match ? TAKE_W'(2) : TAKE_W'(1));

  assign length = MATCH_LEN_W'(code.len_m3) + MATCH_LEN_W'(MATCH_MIN);
  assign distance = (HIST_W + 1)'(code.dist_m1) + 1'b1;
  assign window_bytes = (HIST_W + 1)'(128) << window_i;

  // Position and room
  // A token's bytes are added in the next cycle, from registers, while the
  // payload bytes of the next token are still on their way.
  assign produced = is_match ? length : (pair_ok ? MATCH_LEN_W'(2) : MATCH_LEN_W'(1));
  assign pos = pos_q + POS_W'(step_q);
  assign room = room_q - POS_W'(step_q);

  // The payload may end only at a group end or after the last token of a
  // short group, whose unused flag bits are zero. In LZSS mode the raw length
  // must be reached first.
  assign at_end = left_i == '0;
  assign end_clean = !limit_en_i && (flag_due || ((flags_q >> slot_q[2:0]) == 8'h00));
  assign cut = !at_end && (left_i < need);
  // The checks compare the coded fields against values taken from registers,
  // so no adder sits between the payload bytes and the take.
  assign room_less_min = room - POS_W'(MATCH_MIN);
  assign room_short = room < POS_W'(MATCH_MIN);
  assign bad_match = is_match && ((code.pad != 2'b00) || (POS_W'(code.dist_m1) >= pos)
                                  || ((HIST_W + 1)'(code.dist_m1) >= window_bytes));
  assign over_limit = limit_en_i && is_match
                   && (room_short || (POS_W'(code.len_m3) > room_less_min));
  assign limit_reached = limit_en_i && (is_match ? (!room_short && POS_W'(code.len_m3) == room_less_min)
                                                 : (room == POS_W'(1)));

  // A group waits for its flag byte to be at hand. The buffer byte in its
  // place is stale, and a token size read from it makes a token near the
  // payload end look cut.
  assign flag_ready = !flag_due || (avail_i != '0);
  assign parse_try = run_i && !done_q && tok_room && (flag_ready || at_end);
  assign parse_stop = parse_try && (at_end || cut || ((avail_i >= need) && (bad_match || over_limit)));
  assign parse_token = parse_try && !at_end && !cut && (avail_i >= need) && !bad_match
                    && !over_limit;

  // Two literals of one group are taken in a cycle when both are at hand.
  // A pair never reaches the raw length, so the limit checks of the first
  // literal hold for both.
  assign next_literal = (slot != 3'd7) && !flags[3'(slot+3'd1)];
  assign pair_ok = !is_match && next_literal && (avail_i > need)
                && (!limit_en_i || (room > POS_W'(2)));
  assign parse_pair = parse_token && pair_ok;
  assign take = need + TAKE_W'(pair_ok);
  assign take_o = parse_token ? take : '0;

  always_comb begin
    token            = '0;
    token.pair       = parse_pair;
    token.literal    = token_low;
    token.second     = token_high;
    token.length     = length;
    token.source     = HIST_W'(pos - POS_W'(distance));
    token.even_row   = ROW_W'((pos - POS_W'(code.dist_m1)) >> 1);
    token.near_one   = code.dist_m1 == '0;
    token.near_two   = code.dist_m1 == DIST_W'(1);
    token.near_three = code.dist_m1 == DIST_W'(2);
    if (parse_stop) begin
      token.kind = (at_end && end_clean) ? TOKEN_END : TOKEN_FAULT;
    end else if (is_match) begin
      token.kind = TOKEN_MATCH;
    end else begin
      token.kind = TOKEN_LITERAL;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q  <= SLOT_FLAG;
      flags_q <= '0;
    end else if (init_i) begin
      slot_q  <= SLOT_FLAG;
      flags_q <= '0;
    end else if (parse_token) begin
      slot_q  <= FLAG_SLOT_W'(slot) + FLAG_SLOT_W'(pair_ok) + 1'b1;
      flags_q <= flags;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q  <= '0;
      room_q <= '0;
    end else if (init_i) begin
      pos_q  <= '0;
      room_q <= POS_W'(raw_len_i);
    end else if (step_q != '0) begin
      pos_q  <= pos;
      room_q <= room;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (init_i) begin
      step_q <= '0;
    end else if (parse_token || (step_q != '0)) begin
      step_q <= parse_token ? produced : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else if (init_i) begin
      done_q <= 1'b0;
    end else if (parse_stop || (parse_token && limit_reached)) begin
      done_q <= 1'b1;
    end
  end

  // ==========================================================================
  // TOKEN QUEUE
  // ==========================================================================
  token_t       tok_q       [2];
  logic         tok_wr_q;
  logic         tok_rd_q;
  logic   [1:0] tok_count_q;
  logic         tok_push;
  logic         tok_pop;
  token_t       head;

  assign tok_room = tok_count_q != 2'd2;
  assign tok_push = parse_stop || parse_token;
  assign head     = tok_q[tok_rd_q];

  // The slot at the write pointer is free whenever the queue has room, so it
  // takes the parse's token in every such cycle and only the pointers wait
  // for the token checks. This keeps the checks off the enable of the token
  // bits.
  always_ff @(posedge clk_i) begin
    if (tok_room) begin
      tok_q[tok_wr_q] <= token;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_wr_q    <= 1'b0;
      tok_rd_q    <= 1'b0;
      tok_count_q <= '0;
    end else if (init_i) begin
      tok_wr_q    <= 1'b0;
      tok_rd_q    <= 1'b0;
      tok_count_q <= '0;
    end else if (tok_push || tok_pop) begin
      tok_wr_q    <= tok_wr_q ^ tok_push;
      tok_rd_q    <= tok_rd_q ^ tok_pop;
      tok_count_q <= tok_count_q + 2'(tok_push) - 2'(tok_pop);
    end
  end

  // ==========================================================================
  // COPY
  // ==========================================================================
  // A match copies two bytes a cycle, at a distance that stays the same while
  // it copies. The history is split into an even and an odd bank, so the two
  // bytes of a copy or a literal pair meet one read and one write in each. It
  // is written a cycle after its bytes are handed on, from registers, so the
  // history read never drives the history write within a cycle. The last two
  // bytes may not be written yet, so a match at distance 1 to 3 reads them
  // from their own registers.
  logic [7:0] hist_even_q[BANK_ROWS];
  logic [7:0] hist_odd_q[BANK_ROWS];
  logic [HIST_W-1:0] wr_q;
  logic copy_busy_q;
  logic [ROW_W-1:0] copy_even_row_q;
  logic [ROW_W-1:0] copy_odd_row_q;
  logic [MATCH_LEN_W-1:0] copy_left_q;
  logic out_room;
  logic copy_go;
  logic copy_match;
  logic copy_pair;
  logic copy_two;
  logic [ROW_W-1:0] copy_even_row;
  logic [ROW_W-1:0] copy_odd_row;
  logic [MATCH_LEN_W-1:0] copy_left;
  logic copy_last;
  logic [7:0] even_byte;
  logic [7:0] odd_byte;
  logic [7:0] first_byte;
  logic [7:0] second_byte;
  logic emit_byte;
  logic emit_second;
  kz_dec_elem_t emit;
  kz_dec_elem_t emit_next;
  logic [1:0][7:0] recent_q;  // bytes before the write pointer, last first

  assign copy_match    = head.kind == TOKEN_MATCH;
  assign copy_pair     = (head.kind == TOKEN_LITERAL) && head.pair;
  assign copy_even_row = copy_busy_q ? copy_even_row_q : head.even_row;
  assign copy_odd_row  = copy_busy_q ? copy_odd_row_q : head.source[HIST_W-1:1];
  assign copy_left     = copy_busy_q ? copy_left_q : head.length;
  assign copy_last     = copy_left <= MATCH_LEN_W'(2);
  assign copy_two      = copy_pair || (copy_match && (copy_left != MATCH_LEN_W'(1)));
  assign copy_go       = (tok_count_q != '0) && out_room;
  assign tok_pop       = copy_go && (!copy_match || copy_last);
  assign emit_byte     = copy_go && ((head.kind == TOKEN_LITERAL) || copy_match);
  assign emit_second   = copy_go && copy_two;

  // History read
  assign even_byte     = hist_even_q[copy_even_row];
  assign odd_byte      = hist_odd_q[copy_odd_row];

  always_comb begin
    if (head.near_one) begin
      first_byte  = recent_q[0];
      second_byte = recent_q[0];
    end else if (head.near_two) begin
      first_byte  = recent_q[1];
      second_byte = recent_q[0];
    end else if (head.near_three) begin
      first_byte  = head.source[0] ? odd_byte : even_byte;
      second_byte = recent_q[1];
    end else begin
      first_byte  = head.source[0] ? odd_byte : even_byte;
      second_byte = head.source[0] ? even_byte : odd_byte;
    end
  end

  always_comb begin
    emit.data = 8'h00;
    case (head.kind)
      TOKEN_LITERAL: begin
        emit.kind = ELEM_BYTE;
        emit.data = head.literal;
      end
      TOKEN_MATCH: begin
        emit.kind = ELEM_BYTE;
        emit.data = first_byte;
      end
      TOKEN_END: emit.kind = ELEM_END;
      default:   emit.kind = ELEM_FAULT;
    endcase
  end

  assign emit_next.kind = ELEM_BYTE;
  assign emit_next.data = copy_match ? second_byte : head.second;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
    end else if (init_i) begin
      wr_q <= '0;
    end else if (emit_byte) begin
      wr_q <= wr_q + (emit_second ? HIST_W'(2) : HIST_W'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_q <= '0;
    end else if (emit_byte) begin
      recent_q <= emit_second ? {emit.data, emit_next.data} : {recent_q[0], emit.data};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_busy_q     <= 1'b0;
      copy_even_row_q <= '0;
      copy_odd_row_q  <= '0;
      copy_left_q     <= '0;
    end else if (init_i) begin
      copy_busy_q <= 1'b0;
    end else if (copy_go && copy_match) begin
      copy_busy_q     <= !copy_last;
      copy_even_row_q <= copy_even_row + 1'b1;
      copy_odd_row_q  <= copy_odd_row + 1'b1;
      copy_left_q     <= copy_left - MATCH_LEN_W'(2);
    end
  end

  // History write
  // The first byte goes to the bank of the write pointer and the second to
  // the other one, in the next row when the first is odd.
  logic             even_wr_q;
  logic             odd_wr_q;
  logic [ROW_W-1:0] even_row_q;
  logic [ROW_W-1:0] odd_row_q;
  logic [      7:0] even_data_q;
  logic [      7:0] odd_data_q;
  logic             wr_odd;
  logic [ROW_W-1:0] wr_row;
  logic             hist_wr_en;

  assign wr_odd = wr_q[0];
  assign wr_row = wr_q[HIST_W-1:1];
  assign hist_wr_en = emit_byte || even_wr_q || odd_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_wr_q <= 1'b0;
      odd_wr_q  <= 1'b0;
    end else if (hist_wr_en) begin
      even_wr_q <= wr_odd ? emit_second : emit_byte;
      odd_wr_q  <= wr_odd ? emit_byte : emit_second;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_row_q  <= '0;
      odd_row_q   <= '0;
      even_data_q <= '0;
      odd_data_q  <= '0;
    end else if (emit_byte) begin
      even_row_q  <= wr_odd ? wr_row + 1'b1 : wr_row;
      odd_row_q   <= wr_row;
      even_data_q <= wr_odd ? emit_next.data : emit.data;
      odd_data_q  <= wr_odd ? emit.data : emit_next.data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (even_wr_q) begin
      hist_even_q[even_row_q] <= even_data_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (odd_wr_q) begin
      hist_odd_q[odd_row_q] <= odd_data_q;
    end
  end

  // ==========================================================================
  // OUTPUT QUEUE
  // ==========================================================================
  // Four elements, so a pair enters while two wait. The taker sees the first
  // two and may take either one or both.
  localparam int unsigned OUTQ_DEPTH = 4;
  localparam int unsigned OUTQ_PTR_W = 2;
  localparam int unsigned OUTQ_COUNT_W = 3;

  kz_dec_elem_t                    outq_q       [OUTQ_DEPTH];
  logic         [  OUTQ_PTR_W-1:0] outq_wr_q;
  logic         [  OUTQ_PTR_W-1:0] outq_rd_q;
  logic         [OUTQ_COUNT_W-1:0] outq_count_q;
  logic         [  OUTQ_PTR_W-1:0] outq_wr_next;
  logic         [  OUTQ_PTR_W-1:0] outq_rd_next;
  logic         [             1:0] outq_push;

  // The room is judged from the count alone, as if nothing left this cycle.
  assign out_room = copy_two ? (outq_count_q <= OUTQ_COUNT_W'(OUTQ_DEPTH - 2))
                             : (outq_count_q != OUTQ_COUNT_W'(OUTQ_DEPTH));
  assign outq_push = {1'b0, copy_go} + {1'b0, emit_second};
  assign outq_wr_next = outq_wr_q + 1'b1;
  assign outq_rd_next = outq_rd_q + 1'b1;

  assign out_valid_o = outq_count_q != '0;
  assign out_elem_o = outq_q[outq_rd_q];
  assign out_next_valid_o = outq_count_q > OUTQ_COUNT_W'(1);
  assign out_next_o = outq_q[outq_rd_next];

  always_ff @(posedge clk_i) begin
    if (copy_go) begin
      outq_q[outq_wr_q] <= emit;
    end
    if (emit_second) begin
      outq_q[outq_wr_next] <= emit_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outq_wr_q    <= '0;
      outq_rd_q    <= '0;
      outq_count_q <= '0;
    end else if (init_i) begin
      outq_wr_q    <= '0;
      outq_rd_q    <= '0;
      outq_count_q <= '0;
    end else if (copy_go || (out_take_i != '0)) begin
      outq_wr_q    <= outq_wr_q + OUTQ_PTR_W'(outq_push);
      outq_rd_q    <= outq_rd_q + OUTQ_PTR_W'(out_take_i);
      outq_count_q <= outq_count_q + OUTQ_COUNT_W'(outq_push) - OUTQ_COUNT_W'(out_take_i);
    end
  end

  // ==========================================================================
  // ACTIVITY
  // ==========================================================================
  // The parse counts from its try on, which leaves the payload bytes and the
  // token checks out of the flag. A try that finds too few bytes at hand
  // lasts only while the fetch is reading. The output takes come from the
  // job or from the time-series decoder, and each of those counts itself.
  assign busy_o = init_i || parse_try || copy_go || (step_q != '0) || even_wr_q || odd_wr_q;

endmodule
