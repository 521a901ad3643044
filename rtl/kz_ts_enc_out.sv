// Output queue of the time-series encoder: sends each entry's coded bytes two a beat, then its beat.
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
  // Coded bytes leave two a beat, lane 0 first, so only a segment's last beat
  // can hold one byte.
  localparam int unsigned SEG_BEATS = (SEG_BYTES + LANES - 1) / LANES;
  localparam int unsigned SEG_BEAT_W = $clog2(SEG_BEATS);

  logic     [     SEG_BEAT_W-1:0]      beat_q;
  logic     [    SEG_COUNT_W-1:0]      lane0_index;
  logic     [    SEG_COUNT_W-1:0]      lane1_index;
  logic                                send_byte;
  logic                                send_pair;
  logic                                seg_last;
  logic                                take;
  logic     [                7:0]      lane0_data;
  logic     [                7:0]      lane1_data;
  logic     [LANES*SEG_BEATS-1:0][7:0] seg_bytes;  // one spare byte above the segment
  kz_beat_t                            byte_beat;

  assign lane0_index = {beat_q, 1'b0};
  assign lane1_index = {beat_q, 1'b1};
  assign send_byte = lane0_index < head.count;
  assign send_pair = lane1_index < head.count;
  assign seg_last = lane1_index + 1'b1 >= head.count;
  assign head_done = take && (send_byte ? seg_last && !head.has_beat : 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (take) begin
      beat_q <= head_done ? '0 : beat_q + 1'b1;
    end
  end

  assign seg_bytes = (8 * LANES * SEG_BEATS)'(head.bytes);

  always_comb begin
    lane0_data = '0;
    lane1_data = '0;
    for (int unsigned i = 0; i < SEG_BEATS; i++) begin
      if (beat_q == SEG_BEAT_W'(i)) begin
        lane0_data = seg_bytes[LANES*i];
        lane1_data = seg_bytes[LANES*i+1];
      end
    end
  end

  always_comb begin
    byte_beat                   = '0;
    byte_beat.kind              = BEAT_DATA;
    byte_beat.stream            = head.beat.stream;
    byte_beat.lane_valid        = {send_pair, 1'b1};
    byte_beat.lane[0].data      = lane0_data;
    byte_beat.lane[0].rec_first = beat_q == '0;
    byte_beat.lane[0].rec_last  = !send_pair;
    if (send_pair) begin
      byte_beat.lane[1].data     = lane1_data;
      byte_beat.lane[1].rec_last = seg_last;
    end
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
