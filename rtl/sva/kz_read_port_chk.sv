// Assertions of the host AXI4 slave, the lookup and decode handshakes and the read pins.
module kz_read_port_chk
  import kz_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        init_done_i,
    input logic                        port_block_i,
    input logic                        s_axi_awready_o,
    input logic                        s_axi_wready_o,
    input logic        [   S_ID_W-1:0] s_axi_bid_o,
    input logic        [          1:0] s_axi_bresp_o,
    input logic                        s_axi_bvalid_o,
    input logic                        s_axi_bready_i,
    input logic                        s_axi_arready_o,
    input logic        [   S_ID_W-1:0] s_axi_rid_o,
    input logic        [ S_DATA_W-1:0] s_axi_rdata_o,
    input logic        [          1:0] s_axi_rresp_o,
    input logic                        s_axi_rlast_o,
    input logic                        s_axi_rvalid_o,
    input logic                        s_axi_rready_i,
    input logic                        lookup_valid_o,
    input kz_lookup_t                  lookup_o,
    input logic                        lookup_ready_i,
    input logic                        lookup_rsp_valid_i,
    input kz_pin_t     [          1:0] pins_o,
    input logic                        dec_req_valid_o,
    input kz_dec_req_t                 dec_req_o,
    input logic                        dec_req_ready_i,
    input logic                        dec_valid_i,
    input logic                        dec_ready_o,
    input logic                        power_idle_o,
    input logic                        count_read_error,
    input logic                        irq_read_error,
    input logic                        lookup_busy,
    input logic                        lookup_slot,
    input logic                        rsp_check,
    input logic        [          2:0] slot0_state,
    input logic        [          2:0] slot1_state,
    input logic                        engine_valid,
    input logic        [RAW_LEN_W-1:0] byte_next,
    input logic        [RAW_LEN_W-1:0] beat_end,
    input logic        [RAW_LEN_W-1:0] serve_limit,
    input logic                        byte_wanted,
    input logic                        byte_last
);

  // ==========================================================================
  // PORTS CLOSED
  // ==========================================================================
  a_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done_i || port_block_i |-> !s_axi_arready_o && !s_axi_awready_o && !s_axi_wready_o)
  else $error("kz_read_port: ready while the port is closed");

  // ==========================================================================
  // AXI OUTPUTS
  // ==========================================================================
  a_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_rvalid_o && !s_axi_rready_i
    |=> s_axi_rvalid_o && $stable(
      {s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o, s_axi_rlast_o}
  ))
  else $error("kz_read_port: R beat changed before it was taken");

  a_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o && $stable(
      s_axi_bid_o
  ))
  else $error("kz_read_port: B changed before it was taken");

  a_b_slverr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_bvalid_o |-> s_axi_bresp_o == AXI_RESP_SLVERR)
  else $error("kz_read_port: write answered other than SLVERR");

  a_r_resp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_rvalid_o |-> s_axi_rresp_o inside {AXI_RESP_OKAY, AXI_RESP_SLVERR})
  else $error("kz_read_port: R response %0d", s_axi_rresp_o);

  a_error_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_rvalid_o && s_axi_rresp_o != AXI_RESP_OKAY |-> s_axi_rdata_o == '0)
  else $error("kz_read_port: SLVERR beat with data");

  a_read_error_at_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_read_error |-> $past(
      s_axi_rvalid_o && s_axi_rready_i && s_axi_rlast_o
  ))
  else $error("kz_read_port: read error counted outside the end of a burst");

  a_irq_with_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_read_error == count_read_error)
  else $error("kz_read_port: read error interrupt and counter differ");

  // ==========================================================================
  // LOOKUP AND PINS
  // ==========================================================================
  a_lookup_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_valid_o && !lookup_ready_i |=> lookup_valid_o && $stable(
      lookup_o
  ))
  else $error("kz_read_port: lookup changed before grant");

  a_lookup_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_busy |-> !lookup_valid_o)
  else $error("kz_read_port: second lookup while one is outstanding");

  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_rsp_valid_i |-> lookup_busy)
  else $error("kz_read_port: lookup answer without a lookup");

  a_check_in_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_check |-> (lookup_slot ? slot1_state : slot0_state) == 3'd1)
  else $error("kz_read_port: entry checked for a slot not in lookup");

  a_lookup_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_check |=> ($past(
      lookup_slot
  ) ? slot1_state : slot0_state) != 3'd1)
  else $error("kz_read_port: slot still in lookup after its entry was checked");

  a_pin_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_valid_o && lookup_ready_i
    |=> pins_o[$past(
      lookup_o.pin_slot
  )].valid && pins_o[$past(
      lookup_o.pin_slot
  )].idx == $past(
      lookup_o.idx
  ) && pins_o[$past(
      lookup_o.pin_slot
  )].seq == $past(
      lookup_o.seq
  ))
  else $error("kz_read_port: granted lookup left no pin");

  a_pin_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_valid_o |-> !pins_o[lookup_o.pin_slot].valid)
  else $error("kz_read_port: lookup into a pinned slot");

  a_pin_needs_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!pins_o[0].valid || slot0_state != 3'd0) && (!pins_o[1].valid || slot1_state != 3'd0))
  else $error("kz_read_port: pin held by a free slot");

  // ==========================================================================
  // DECODE
  // ==========================================================================
  a_dec_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dec_req_valid_o && !dec_req_ready_i |=> dec_req_valid_o && $stable(
      dec_req_o
  ))
  else $error("kz_read_port: decode request changed before it was taken");

  a_dec_req_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dec_req_valid_o |-> dec_req_o.count != '0
        && RAW_LEN_W'(dec_req_o.offset) + dec_req_o.count <= dec_req_o.entry.raw_len)
  else $error("kz_read_port: decode request outside the frame");

  // The decompressor keeps the tier events of the last cycles for a request
  // that is on its way, which holds only while a planned request is taken at
  // once.
  a_dec_req_taken_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_req_valid_o |-> dec_req_ready_i)
  else $error("kz_read_port: decode request waited for the decompressor");

  a_dec_only_when_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dec_valid_i && dec_ready_o |-> !power_idle_o)
  else $error("kz_read_port: decoded byte taken while idle");

  // ==========================================================================
  // BEAT ENGINE
  // ==========================================================================
  a_byte_wanted_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    engine_valid |-> byte_wanted == ((byte_next < beat_end) && (byte_next < serve_limit)))
  else $error("kz_read_port: byte flag disagrees with the beat end and limit");

  a_byte_last_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    engine_valid && byte_wanted |-> byte_last
        == ((byte_next + 1'b1 == beat_end) || (byte_next + 1'b1 == serve_limit)))
  else $error("kz_read_port: last-byte flag disagrees with the beat end and limit");

endmodule

bind kz_read_port kz_read_port_chk u_read_port_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .init_done_i       (init_done_i),
    .port_block_i      (port_block_i),
    .s_axi_awready_o   (s_axi_awready_o),
    .s_axi_wready_o    (s_axi_wready_o),
    .s_axi_bid_o       (s_axi_bid_o),
    .s_axi_bresp_o     (s_axi_bresp_o),
    .s_axi_bvalid_o    (s_axi_bvalid_o),
    .s_axi_bready_i    (s_axi_bready_i),
    .s_axi_arready_o   (s_axi_arready_o),
    .s_axi_rid_o       (s_axi_rid_o),
    .s_axi_rdata_o     (s_axi_rdata_o),
    .s_axi_rresp_o     (s_axi_rresp_o),
    .s_axi_rlast_o     (s_axi_rlast_o),
    .s_axi_rvalid_o    (s_axi_rvalid_o),
    .s_axi_rready_i    (s_axi_rready_i),
    .lookup_valid_o    (lookup_valid_o),
    .lookup_o          (lookup_o),
    .lookup_ready_i    (lookup_ready_i),
    .lookup_rsp_valid_i(lookup_rsp_valid_i),
    .pins_o            (pins_o),
    .dec_req_valid_o   (dec_req_valid_o),
    .dec_req_o         (dec_req_o),
    .dec_req_ready_i   (dec_req_ready_i),
    .dec_valid_i       (dec_valid_i),
    .dec_ready_o       (dec_ready_o),
    .power_idle_o      (power_idle_o),
    .count_read_error  (count_o.read_error),
    .irq_read_error    (irq_o.read_error),
    .lookup_busy       (lookup_busy),
    .lookup_slot       (lookup_slot_q),
    .rsp_check         (rsp_check_q),
    .slot0_state       (slot_q[0].state),
    .slot1_state       (slot_q[1].state),
    .engine_valid      (engine_valid_q),
    .byte_next         (byte_q),
    .beat_end          (beat_end_q),
    .serve_limit       (serve.limit),
    .byte_wanted       (byte_wanted_q),
    .byte_last         (byte_last_q)
);
