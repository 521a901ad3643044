// Assertions of the LZSS decoder's parse, token queue and copy.
module kz_decomp_lzss_chk
  import kz_pkg::*;
  import kz_decomp_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              init_i,
    input logic [TAKE_W-1:0] avail_i,
    input logic [TAKE_W-1:0] take_o,
    input logic              parse_token,
    input logic              parse_stop,
    input logic              flag_due,
    input logic              at_end,
    input logic              is_match,
    input logic [  HIST_W:0] distance,
    input logic [ POS_W-1:0] pos_q,
    input logic              done_q,
    input logic [       1:0] tok_count_q,
    input logic [       1:0] outq_count_q,
    input logic [HIST_W-1:0] wr_q
);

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
    parse_token && is_match |-> POS_W'(distance) <= pos_q)
  else $error("kz_decomp_lzss: match reaches before the frame start");

  a_one_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(parse_token && parse_stop))
  else $error("kz_decomp_lzss: token and stream end in one cycle");

  a_done_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_q && !init_i |-> !parse_token && !parse_stop && take_o == '0)
  else $error("kz_decomp_lzss: parse after the stream end");

  a_queues_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tok_count_q <= 2'd2 && outq_count_q <= 2'd2)
  else $error("kz_decomp_lzss: queue overflow");

  // The history pointer follows the parse position.
  a_history_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_count_q == '0 && outq_count_q == '0 && !init_i |-> HIST_W'(pos_q) == wr_q || done_q)
  else $error("kz_decomp_lzss: history write pointer %0d, parse position %0d", wr_q, pos_q);

endmodule

bind kz_decomp_lzss kz_decomp_lzss_chk u_lzss_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .init_i      (init_i),
    .avail_i     (avail_i),
    .take_o      (take_o),
    .parse_token (parse_token),
    .parse_stop  (parse_stop),
    .flag_due    (flag_due),
    .at_end      (at_end),
    .is_match    (is_match),
    .distance    (distance),
    .pos_q       (pos_q),
    .done_q      (done_q),
    .tok_count_q (tok_count_q),
    .outq_count_q(outq_count_q),
    .wr_q        (wr_q)
);
