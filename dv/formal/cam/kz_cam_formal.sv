// Proof harness of the CAM at the 16-byte window, one stream and a 2-bit byte alphabet.
module kz_cam_formal
  import kz_pkg::*;
#(
    parameter int unsigned SYMBOL_W = 2  // byte values 0 to 3
) (
    input logic                clk_i,
    input logic                rst_ni,
    input kz_announce_t        announce_i,
    input logic                beat_valid_i,
    input kz_beat_kind_e       beat_kind_i,
    input kz_mode_e            beat_mode_i,
    input kz_window_e          beat_window_i,
    input logic [SYMBOL_W-1:0] beat_symbol_i,
    input logic                beat_first_i,
    input logic                beat_last_i,
    input logic                beat_ready_i
);

  localparam int unsigned BANK_BYTES = 4;

  // Beats of stream 0 built from the free fields, so that every other field
  // is a constant zero in the model and not only by assumption.
  kz_beat_t beat_i;

  always_comb begin
    beat_i      = '0;
    beat_i.kind = beat_kind_i;
    if (beat_kind_i == BEAT_DATA) begin
      beat_i.data      = 8'(beat_symbol_i);
      beat_i.rec_first = beat_first_i;
      beat_i.rec_last  = beat_last_i;
    end else begin
      beat_i.info.mode   = beat_mode_i;
      beat_i.info.window = beat_window_i;
    end
  end

  logic     beat_ready_o;
  kz_beat_t beat_o;
  logic     beat_valid_o;
  logic     power_idle_o;

  kz_cam #(
      .BANK_BYTES  (BANK_BYTES),
      .STREAM_COUNT(1)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .announce_i  (announce_i),
      .beat_i      (beat_i),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(beat_ready_o),
      .beat_o      (beat_o),
      .beat_valid_o(beat_valid_o),
      .beat_ready_i(beat_ready_i),
      .power_idle_o(power_idle_o)
  );

  int unsigned failures;

  kz_cam_choice_chk #(
      .BANK_BYTES(BANK_BYTES),
      .SYMBOL_W  (SYMBOL_W),
      .POSITION_W(8),
      .SYMBOLIC  (1'b1)
  ) u_choice_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_i      (beat_i),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(beat_ready_o),
      .beat_o      (beat_o),
      .beat_valid_o(beat_valid_o),
      .beat_ready_i(beat_ready_i),
      .failures_o  (failures)
  );

  // ==========================================================================
  // RESET
  // ==========================================================================
  // Reset is low in the first cycle and high from then on.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  reset_a :
  assume property (@(posedge clk_i) started_q == rst_ni);

  // ==========================================================================
  // INPUT BEAT PROTOCOL
  // ==========================================================================
  // One stream: OPEN, records of DATA beats with rec_first and rec_last, CLOSE.
  // A beat offered stays until taken.
  logic     in_fire;
  logic     held_q = 1'b0;
  kz_beat_t held_beat_q;
  logic     open_q = 1'b0;
  logic     in_record_q = 1'b0;
  logic     offer_ok;

  assign in_fire = beat_valid_i && beat_ready_o;

  always_ff @(posedge clk_i) begin
    held_q      <= rst_ni && beat_valid_i && !beat_ready_o;
    held_beat_q <= beat_i;
    if (!rst_ni) begin
      open_q      <= 1'b0;
      in_record_q <= 1'b0;
    end else if (in_fire) begin
      unique case (beat_i.kind)
        BEAT_OPEN: open_q <= 1'b1;
        BEAT_CLOSE: open_q <= 1'b0;
        default: in_record_q <= !beat_i.rec_last;
      endcase
    end
  end

  always_comb begin
    unique case (beat_i.kind)
      BEAT_OPEN: offer_ok = !open_q && beat_i.info.window != 2'd3;
      BEAT_CLOSE: offer_ok = open_q && !in_record_q;
      BEAT_DATA: offer_ok = open_q && beat_i.rec_first == !in_record_q;
      default: offer_ok = 1'b0;
    endcase
  end

  no_offer_in_reset_a :
  assume property (@(posedge clk_i) rst_ni || !beat_valid_i);
  offer_legal_a :
  assume property (@(posedge clk_i) !beat_valid_i || offer_ok);
  offer_held_a :
  assume property (@(posedge clk_i) !held_q || (beat_valid_i && beat_i == held_beat_q));

  // ==========================================================================
  // OUTPUT HANDSHAKE
  // ==========================================================================
  logic     out_held_q = 1'b0;
  kz_beat_t out_beat_q;

  always_ff @(posedge clk_i) begin
    out_held_q <= rst_ni && beat_valid_o && !beat_ready_i;
    out_beat_q <= beat_o;
  end

  out_held_a :
  assert property (@(posedge clk_i) !rst_ni || !out_held_q || (beat_valid_o && beat_o == out_beat_q));

endmodule
