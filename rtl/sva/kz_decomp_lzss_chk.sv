// Assertions of the LZSS decoder's parse, token queue, copy and output queue.
module kz_decomp_lzss_chk
  import kz_pkg::*;
  import kz_decomp_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                init_i,
    input logic                                limit_en_i,
    input logic              [TAKE_W-1:0]      avail_i,
    input logic              [TAKE_W-1:0]      take_o,
    input logic                                parse_token,
    input logic                                parse_stop,
    input logic                                parse_pair,
    input logic                                flag_due,
    input logic                                at_end,
    input logic                                is_match,
    input logic              [       2:0]      slot,
    input logic              [       7:0]      flags,
    input logic              [TAKE_W-1:0]      need,
    input logic              [  HIST_W:0]      distance,
    input logic              [ POS_W-1:0]      pos,
    input logic              [ POS_W-1:0]      room,
    input logic                                done_q,
    input logic              [       1:0]      tok_count_q,
    input logic              [       2:0]      outq_count_q,
    input logic                                out_valid_o,
    input kz_dec_elem_kind_e                   out_kind,
    input logic                                out_next_valid_o,
    input logic              [       1:0]      out_take_i,
    input logic                                copy_go,
    input logic                                copy_match,
    input logic                                copy_odd,
    input logic              [HIST_W-2:0]      copy_even_row,
    input logic              [HIST_W-2:0]      copy_odd_row,
    input logic                                emit_byte,
    input logic                                emit_second,
    input logic              [       7:0]      emit_data,
    input logic              [       7:0]      emit_next_data,
    input logic              [HIST_W-1:0]      wr_q,
    input logic              [       1:0][7:0] recent_q,
    input logic                                even_wr_q,
    input logic                                odd_wr_q,
    input logic              [HIST_W-2:0]      even_row_q,
    input logic              [HIST_W-2:0]      odd_row_q,
    input logic              [       7:0]      hist_even_q     [1<<(HIST_W-1)],
    input logic              [       7:0]      hist_odd_q      [1<<(HIST_W-1)]
);

  // ==========================================================================
  // PARSE
  // ==========================================================================
  a_take_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_o <= avail_i)
  else $error("kz_decomp_lzss: %0d bytes taken with %0d at hand", take_o, avail_i);

  // A stop before the payload end reads the group's flag byte, which must
  // be at hand then.
  a_flag_at_hand :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    parse_stop && !at_end && flag_due |-> avail_i != '0)
  else $error("kz_decomp_lzss: stream stopped on a flag byte not at hand");

  a_match_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    parse_token && is_match |-> POS_W'(distance) <= pos)
  else $error("kz_decomp_lzss: match reaches before the frame start");

  a_one_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(parse_token && parse_stop))
  else $error("kz_decomp_lzss: token and stream end in one cycle");

  a_done_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_q && !init_i |-> !parse_token && !parse_stop && take_o == '0)
  else $error("kz_decomp_lzss: parse after the stream end");

  // Literal pair
  a_pair_literals :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    parse_pair |-> parse_token && !is_match && (slot != 3'd7) && !flags[3'(slot+3'd1)])
  else $error("kz_decomp_lzss: pair taken at slot %0d of flags %02x", slot, flags);

  a_pair_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    parse_token |-> take_o == need + TAKE_W'(parse_pair))
  else $error("kz_decomp_lzss: %0d bytes taken for a token of %0d", take_o, need);

  a_pair_short_of_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    parse_pair && limit_en_i |-> room > POS_W'(2))
  else $error("kz_decomp_lzss: pair taken %0d bytes before the raw length", room);

  // ==========================================================================
  // QUEUES
  // ==========================================================================
  a_queues_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tok_count_q <= 2'd2 && outq_count_q <= 3'd4)
  else $error("kz_decomp_lzss: queue overflow");

  a_take_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_take_i != '0 |-> out_valid_o)
  else $error("kz_decomp_lzss: element taken from an empty queue");

  a_take_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_take_i == 2'd2 |-> out_next_valid_o)
  else $error("kz_decomp_lzss: %0d elements taken, %0d at hand", out_take_i, outq_count_q);

  a_take_two_at_most :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_take_i != 2'd3)
  else $error("kz_decomp_lzss: three elements taken");

  // A stream end is the last element, and only bytes are taken in pairs.
  a_end_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_kind != ELEM_BYTE |-> !out_next_valid_o && out_take_i != 2'd2)
  else $error("kz_decomp_lzss: element after a stream end");

  // ==========================================================================
  // HISTORY
  // ==========================================================================
  // A reference history written one byte at a time, in the order the bytes
  // are handed on. The design's history must hold the same bytes as it after
  // every write, and every byte a match reads must be the reference's.
  logic [       7:0] ref_q                                                           [1<<HIST_W];
  logic [       1:0] ref_count_q;  // bytes written since the decode start, held at 2
  logic [HIST_W-1:0] ref_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_wr_q    <= '0;
      ref_count_q <= '0;
    end else if (init_i) begin
      ref_wr_q    <= '0;
      ref_count_q <= '0;
    end else begin
      ref_wr_q <= ref_wr_q + HIST_W'(emit_byte) + HIST_W'(emit_second);
      if (emit_second || (emit_byte && ref_count_q != '0)) begin
        ref_count_q <= 2'd2;
      end else if (emit_byte) begin
        ref_count_q <= 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_byte) begin
      ref_q[ref_wr_q] <= emit_data;
    end
    if (emit_second) begin
      ref_q[ref_wr_q+1'b1] <= emit_next_data;
    end
  end

  a_history_pointer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_q == ref_wr_q)
  else $error("kz_decomp_lzss: history write pointer %0d, %0d bytes handed on", wr_q, ref_wr_q);

  a_recent_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_count_q != '0 |-> recent_q[0] == ref_q[wr_q-1'b1])
  else
    $error("kz_decomp_lzss: last byte is %02x, %02x was handed on", recent_q[0], ref_q[wr_q-1'b1]);

  a_recent_before_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_count_q == 2'd2 |-> recent_q[1] == ref_q[wr_q-HIST_W'(2)])
  else
    $error(
        "kz_decomp_lzss: byte before the last is %02x, %02x was handed on",
        recent_q[1],
        ref_q[wr_q-HIST_W'(2)]
    );

  // Bank bytes a cycle after their write, two cycles after they were handed on
  a_history_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni) even_wr_q |=> hist_even_q[$past(
      even_row_q
  )] == ref_q[{$past(
      even_row_q
  ), 1'b0}])
  else
    $error(
        "kz_decomp_lzss: even history row %0d holds another byte than was handed on",
        $past(
            even_row_q
        )
    );

  a_history_odd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) odd_wr_q |=> hist_odd_q[$past(
      odd_row_q
  )] == ref_q[{$past(
      odd_row_q
  ), 1'b1}])
  else
    $error(
        "kz_decomp_lzss: odd history row %0d holds another byte than was handed on",
        $past(
            odd_row_q
        )
    );

  // Match copies
  // The rows name two bytes in a row, and the second byte of a copy at
  // distance 1 is the first one.
  logic [HIST_W-1:0] copy_src;
  logic [HIST_W-1:0] copy_src_next;
  logic [       7:0] second_expected;

  assign copy_src = copy_odd ? {copy_odd_row, 1'b1} : {copy_even_row, 1'b0};
  assign copy_src_next = copy_src + 1'b1;
  assign second_expected = (copy_src_next == wr_q) ? emit_data : ref_q[copy_src_next];

  a_copy_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    copy_go && copy_match |-> copy_even_row == copy_odd_row + (HIST_W - 1)'(copy_odd))
  else $error("kz_decomp_lzss: copy rows %0d and %0d", copy_even_row, copy_odd_row);

  a_copy_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    copy_go && copy_match |-> emit_data == ref_q[copy_src])
  else
    $error(
        "kz_decomp_lzss: match read %02x at %0d, %02x was handed on there",
        emit_data,
        copy_src,
        ref_q[copy_src]
    );

  a_copy_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit_second && copy_match |-> emit_next_data == second_expected)
  else
    $error(
        "kz_decomp_lzss: match read %02x at %0d, %02x was handed on there",
        emit_next_data,
        copy_src_next,
        second_expected
    );

  // The history pointer follows the parse position.
  a_history_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_count_q == '0 && outq_count_q == '0 && !init_i |-> HIST_W'(pos) == wr_q || done_q)
  else $error("kz_decomp_lzss: history write pointer %0d, parse position %0d", wr_q, pos);

endmodule

bind kz_decomp_lzss kz_decomp_lzss_chk u_lzss_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .init_i          (init_i),
    .limit_en_i      (limit_en_i),
    .avail_i         (avail_i),
    .take_o          (take_o),
    .parse_token     (parse_token),
    .parse_stop      (parse_stop),
    .parse_pair      (parse_pair),
    .flag_due        (flag_due),
    .at_end          (at_end),
    .is_match        (is_match),
    .slot            (slot),
    .flags           (flags),
    .need            (need),
    .distance        (distance),
    .pos             (pos),
    .room            (room),
    .done_q          (done_q),
    .tok_count_q     (tok_count_q),
    .outq_count_q    (outq_count_q),
    .out_valid_o     (out_valid_o),
    .out_kind        (out_elem_o.kind),
    .out_next_valid_o(out_next_valid_o),
    .out_take_i      (out_take_i),
    .copy_go         (copy_go),
    .copy_match      (copy_match),
    .copy_odd        (head.source[0]),
    .copy_even_row   (copy_even_row),
    .copy_odd_row    (copy_odd_row),
    .emit_byte       (emit_byte),
    .emit_second     (emit_second),
    .emit_data       (emit.data),
    .emit_next_data  (emit_next.data),
    .wr_q            (wr_q),
    .recent_q        (recent_q),
    .even_wr_q       (even_wr_q),
    .odd_wr_q        (odd_wr_q),
    .even_row_q      (even_row_q),
    .odd_row_q       (odd_row_q),
    .hist_even_q     (hist_even_q),
    .hist_odd_q      (hist_odd_q)
);
