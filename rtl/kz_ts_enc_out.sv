// Output queue of the time-series encoder: sends each entry's coded bytes one a cycle, then its beat.
module kz_ts_enc_out
  import kz_pkg::*;
  import kz_ts_enc_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  kz_ts_out_t in_i,
    output kz_beat_t   beat_o,
    output logic       beat_valid_o,
    input  logic       beat_ready_i,
    output logic       idle_o
);

  // ==========================================================================
  // ENTRY QUEUE
  // ==========================================================================
  logic                             head_valid;
  logic                             head_done;
  kz_ts_out_t                       head;
  logic       [$clog2(DEPTH+1)-1:0] count;

  kz_fifo #(
      .WIDTH($bits(kz_ts_out_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_done),
      .out_data_o (head),
      .count_o    (count)
  );

  // ==========================================================================
  // SERIALIZER
  // ==========================================================================
  logic     [SEG_COUNT_W-1:0] index_q;
  logic                       send_byte;
  logic                       byte_last;
  logic                       take;
  logic     [            7:0] byte_data;
  kz_beat_t                   byte_beat;

  assign send_byte = index_q < head.count;
  assign byte_last = index_q == head.count - 1'b1;
  assign head_done = take && (send_byte ? byte_last && !head.has_beat : 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (take) begin
      index_q <= head_done ? '0 : index_q + 1'b1;
    end
  end

  always_comb begin
    byte_data = '0;
    for (int unsigned i = 0; i < SEG_BYTES; i++) begin
      if (index_q == SEG_COUNT_W'(i)) begin
        byte_data = head.bytes[i];
      end
    end
  end

  always_comb begin
    byte_beat           = '0;
    byte_beat.kind      = BEAT_DATA;
    byte_beat.stream    = head.beat.stream;
    byte_beat.data      = byte_data;
    byte_beat.rec_first = index_q == '0;
    byte_beat.rec_last  = byte_last;
  end

  // ==========================================================================
  // OUTPUT REGISTER
  // ==========================================================================
  logic     out_valid_q;
  kz_beat_t out_q;

  assign take = head_valid && (!out_valid_q || beat_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (take || beat_ready_i) begin
      out_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else if (take) begin
      out_q <= send_byte ? byte_beat : head.beat;
    end
  end

  assign beat_valid_o = out_valid_q;
  assign beat_o       = out_q;
  assign idle_o       = count == '0 && !out_valid_q;

endmodule
