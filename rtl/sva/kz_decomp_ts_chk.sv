// Assertions of the time-series decoder's bit reader and record output.
module kz_decomp_ts_chk
  import kz_pkg::*;
  import kz_decomp_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                init_i,
    input logic         [ 1:0] in_avail_i,
    input logic         [ 1:0] in_take_o,
    input logic         [63:0] acc_q,
    input logic         [ 6:0] count_q,
    input logic                out_valid_o,
    input kz_dec_elem_t        out_elem_o,
    input logic                out_ready_i,
    input logic         [63:0] placed,
    input logic         [63:0] shifted,
    input logic         [ 6:0] used,
    input logic                rec_write,
    input logic         [ 1:0] rec_count_q
);

  a_take_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_take_o <= in_avail_i)
  else $error("kz_decomp_ts: %0d bytes taken with %0d at hand", in_take_o, in_avail_i);

  a_shift_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shifted == (placed << used))
  else $error("kz_decomp_ts: code shift by %0d picked another width", used);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= 7'd64)
  else $error("kz_decomp_ts: %0d bits held", count_q);

  a_zero_below_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (acc_q << count_q) == '0)
  else $error("kz_decomp_ts: bits below the %0d held bits", count_q);

  // A new decode may drop a record that nobody took.
  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i && !init_i |=> out_valid_o && $stable(
      out_elem_o
  ))
  else $error("kz_decomp_ts: output changed before it was taken");

  // Record ring
  a_ring_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_count_q <= 2'd2)
  else $error("kz_decomp_ts: %0d records held", rec_count_q);

  a_ring_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_write |-> rec_count_q != 2'd2)
  else $error("kz_decomp_ts: record written into a full ring");

  a_no_end_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> out_elem_o.kind != ELEM_END)
  else $error("kz_decomp_ts: stream end handed on");

endmodule

bind kz_decomp_ts kz_decomp_ts_chk u_ts_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .init_i     (init_i),
    .in_avail_i (in_avail_i),
    .in_take_o  (in_take_o),
    .acc_q      (acc_q),
    .count_q    (count_q),
    .out_valid_o(out_valid_o),
    .out_elem_o (out_elem_o),
    .out_ready_i(out_ready_i),
    .placed     (placed),
    .shifted    (shifted),
    .used       (used),
    .rec_write  (rec_write),
    .rec_count_q(rec_count_q)
);
