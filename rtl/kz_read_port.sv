// Host AXI4 read slave: frame lookup, read pins, beat assembly and error answers.
module kz_read_port
  import kz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic port_block_i,

    input  logic [  S_ID_W-1:0] s_axi_awid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // every write is refused, so only its ID is kept
    input  logic [S_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [         7:0] s_axi_awlen_i,
    input  logic [         2:0] s_axi_awsize_i,
    input  logic [         1:0] s_axi_awburst_i,
    input  logic [S_DATA_W-1:0] s_axi_wdata_i,
    input  logic [S_STRB_W-1:0] s_axi_wstrb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                s_axi_awvalid_i,
    output logic                s_axi_awready_o,
    input  logic                s_axi_wlast_i,
    input  logic                s_axi_wvalid_i,
    output logic                s_axi_wready_o,
    output logic [  S_ID_W-1:0] s_axi_bid_o,
    output logic [         1:0] s_axi_bresp_o,
    output logic                s_axi_bvalid_o,
    input  logic                s_axi_bready_i,

    input  logic [  S_ID_W-1:0] s_axi_arid_i,
    input  logic [S_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [         7:0] s_axi_arlen_i,
    input  logic [         2:0] s_axi_arsize_i,
    input  logic [         1:0] s_axi_arburst_i,
    input  logic                s_axi_arvalid_i,
    output logic                s_axi_arready_o,
    output logic [  S_ID_W-1:0] s_axi_rid_o,
    output logic [S_DATA_W-1:0] s_axi_rdata_o,
    output logic [         1:0] s_axi_rresp_o,
    output logic                s_axi_rlast_o,
    output logic                s_axi_rvalid_o,
    input  logic                s_axi_rready_i,

    output logic                 lookup_valid_o,
    output kz_lookup_t           lookup_o,
    input  logic                 lookup_ready_i,
    input  logic                 lookup_rsp_valid_i,
    input  kz_tier_entry_t       lookup_rsp_i,
    output kz_pin_t        [1:0] pins_o,

    output logic              dec_req_valid_o,
    output kz_dec_req_t       dec_req_o,
    input  logic              dec_req_ready_i,
    input  logic              dec_valid_i,
    input  logic        [7:0] dec_data_i,
    input  logic              dec_error_i,
    output logic              dec_ready_o,

    output logic      power_idle_o,
    output kz_count_t count_o,
    output kz_irq_t   irq_o
);

  localparam int unsigned AR_DEPTH = 4;
  localparam int unsigned R_DEPTH = 2;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned SIZE_W = 2;  // sizes 0 to 2 are served
  localparam int unsigned LANE_W = 2;

  typedef struct packed {
    logic [S_ID_W-1:0]   id;
    logic [S_ADDR_W-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
  } ar_t;

  typedef enum logic [2:0] {
    SLOT_FREE    = 3'd0,
    SLOT_LOOKUP  = 3'd1,  // lookup granted, entry not checked yet
    SLOT_PLANNED = 3'd2,  // decode request still to be sent
    SLOT_READY   = 3'd3,
    SLOT_DONE    = 3'd4   // every beat queued, last beat not yet taken
  } slot_state_e;

  typedef struct packed {
    slot_state_e          state;
    logic [S_ID_W-1:0]    id;
    logic [7:0]           len;
    logic [SIZE_W-1:0]    size;
    logic [OFFSET_W-1:0]  offset;
    logic [RAW_LEN_W-1:0] stop;    // first byte past the burst
    logic [RAW_LEN_W-1:0] span;    // bytes from the offset to the stop
    kz_frame_idx_t        idx;
    logic [SEQ_W-1:0]     seq;
    kz_tier_entry_t       entry;
    logic [RAW_LEN_W-1:0] limit;   // bytes below this are served, zero for a refused burst
    logic [RAW_LEN_W-1:0] count;
  } slot_t;

  typedef struct packed {
    logic [S_ID_W-1:0]   id;
    logic [S_DATA_W-1:0] data;
    logic [1:0]          resp;
    logic                last;
    logic                slot;
  } beat_t;

  logic port_open;

  assign port_open = init_done_i && !port_block_i;

  // ==========================================================================
  // AR QUEUE
  // ==========================================================================
  ar_t                           ar_in;
  ar_t                           ar_head;
  logic                          ar_in_ready;
  logic                          ar_head_valid;
  logic                          ar_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // the fill level shows in the checker only
  logic [$clog2(AR_DEPTH+1)-1:0] ar_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ar_in.id        = s_axi_arid_i;
  assign ar_in.addr      = s_axi_araddr_i;
  assign ar_in.len       = s_axi_arlen_i;
  assign ar_in.size      = s_axi_arsize_i;
  assign ar_in.burst     = s_axi_arburst_i;
  assign s_axi_arready_o = ar_in_ready && port_open;

  kz_fifo #(
      .WIDTH($bits(ar_t)),
      .DEPTH(AR_DEPTH)
  ) u_ar_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_axi_arvalid_i && port_open),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_in),
      .out_valid_o(ar_head_valid),
      .out_ready_i(ar_pop),
      .out_data_o (ar_head),
      .count_o    (ar_count)
  );

  // ==========================================================================
  // BURST DECODE
  // ==========================================================================
  logic [ STREAM_W-1:0] head_stream;
  logic [    SEQ_W-1:0] head_seq;
  logic [ OFFSET_W-1:0] head_offset;
  logic                 head_refused;
  logic [   SIZE_W-1:0] head_size;
  logic [ OFFSET_W-1:0] head_aligned;
  logic [RAW_LEN_W-1:0] head_span;
  logic [RAW_LEN_W-1:0] head_stop;
  logic [RAW_LEN_W-1:0] head_from_offset;

  assign head_stream      = ar_head.addr[S_ADDR_W-1-:STREAM_W];
  assign head_seq         = ar_head.addr[OFFSET_W+:SEQ_W];
  assign head_offset      = ar_head.addr[OFFSET_W-1:0];
  assign head_refused     = (ar_head.burst != AXI_BURST_INCR) || (ar_head.size > 3'd2);
  assign head_size        = ar_head.size[SIZE_W-1:0];
  assign head_aligned     = head_offset & ~((OFFSET_W'(1) << head_size) - 1'b1);
  assign head_span        = (RAW_LEN_W'(ar_head.len) + 1'b1) << head_size;
  assign head_stop        = RAW_LEN_W'(head_aligned) + head_span;
  assign head_from_offset = head_span - RAW_LEN_W'(head_offset - head_aligned);

  // ==========================================================================
  // SLOTS
  // ==========================================================================
  slot_t [SLOTS-1:0] slot_q;
  kz_pin_t [SLOTS-1:0] pin_q;
  logic lookup_ptr_q;
  logic serve_ptr_q;
  logic lookup_busy;
  logic take_ready;
  logic take_refused;
  logic lookup_grant;
  logic lookup_slot_q;

  assign lookup_busy = (slot_q[0].state == SLOT_LOOKUP) || (slot_q[1].state == SLOT_LOOKUP);
  assign take_ready = ar_head_valid && (slot_q[lookup_ptr_q].state == SLOT_FREE) && !lookup_busy;
  assign take_refused = take_ready && head_refused;
  assign lookup_grant = lookup_valid_o && lookup_ready_i;
  assign ar_pop = take_refused || lookup_grant;

  assign lookup_valid_o = take_ready && !head_refused;
  assign lookup_o.idx = frame_idx(head_stream, head_seq);
  assign lookup_o.seq = head_seq;
  assign lookup_o.pin_slot = lookup_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_ptr_q <= 1'b0;
    end else if (ar_pop) begin
      lookup_ptr_q <= !lookup_ptr_q;
    end
  end

  // Lookup answer
  logic                           rsp_check_q;  // entry written into its slot last cycle
  logic                           rsp_hit;
  logic                           rsp_served;
  logic                           rsp_in_range;
  logic           [RAW_LEN_W-1:0] rsp_to_end;
  logic           [RAW_LEN_W-1:0] rsp_count;
  /* verilator lint_off UNUSEDSIGNAL */  // some fields only
  slot_t                          rsp_slot;
  kz_tier_entry_t                 rsp_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_slot_q <= 1'b0;
    end else if (lookup_grant) begin
      lookup_slot_q <= lookup_ptr_q;
    end
  end

  // The table RAM answers late in the cycle, so its entry is only written into
  // the slot, and the hit check and byte count run from there one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_check_q <= 1'b0;
    end else if (lookup_rsp_valid_i || rsp_check_q) begin
      rsp_check_q <= lookup_rsp_valid_i;
    end
  end

  // A COLD frame is served like a hot one, and the decompressor fetches it.
  assign rsp_slot = slot_q[lookup_slot_q];
  assign rsp_entry = rsp_slot.entry;
  assign rsp_hit = (rsp_entry.state != TIER_EMPTY) && (rsp_entry.seq == rsp_slot.seq);
  assign rsp_served   = rsp_hit && ((rsp_entry.state == TIER_HOT)
                     || (rsp_entry.state == TIER_MIGRATING) || (rsp_entry.state == TIER_FAULTED)
                     || (rsp_entry.state == TIER_COLD));
  assign rsp_in_range = RAW_LEN_W'(rsp_slot.offset) < rsp_entry.raw_len;

  // Bytes wanted. The burst's own span was formed as it was taken, so only
  // the difference to the raw length is left to this cycle, beside the
  // compare that picks one of the two.
  assign rsp_to_end = rsp_entry.raw_len - RAW_LEN_W'(rsp_slot.offset);
  assign rsp_count = (rsp_slot.stop < rsp_entry.raw_len) ? rsp_slot.span : rsp_to_end;

  // Decode request, oldest planned slot first
  logic dec_slot;
  logic dec_fire;

  assign dec_slot = (slot_q[serve_ptr_q].state == SLOT_PLANNED) ? serve_ptr_q : !serve_ptr_q;
  assign dec_req_valid_o = slot_q[dec_slot].state == SLOT_PLANNED;
  assign dec_fire = dec_req_valid_o && dec_req_ready_i;

  assign dec_req_o.idx = slot_q[dec_slot].idx;
  assign dec_req_o.seq = slot_q[dec_slot].seq;
  assign dec_req_o.entry = slot_q[dec_slot].entry;
  assign dec_req_o.offset = slot_q[dec_slot].offset;
  assign dec_req_o.count = slot_q[dec_slot].count;

  // ==========================================================================
  // BEAT ENGINE
  // ==========================================================================
  logic                  engine_valid_q;
  logic  [RAW_LEN_W-1:0] byte_q;  // next byte of the current beat
  logic  [RAW_LEN_W-1:0] beat_end_q;  // first byte past the current beat
  logic                  byte_wanted_q;  // byte_q below beat end and limit
  logic                  byte_last_q;  // byte_q is the last wanted one of the beat
  logic  [          7:0] beat_q;
  logic                  burst_error_q;
  logic  [ S_DATA_W-1:0] assembly_q;
  /* verilator lint_off UNUSEDSIGNAL */  // some fields only
  slot_t                 serve;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [RAW_LEN_W-1:0] size_bytes;
  logic                  byte_wanted;
  logic                  byte_last;
  logic                  byte_take;
  logic                  beat_complete;
  logic                  beat_ok;
  logic                  beat_emit;
  logic                  burst_end;
  logic                  r_in_ready;
  beat_t                 r_in;
  logic  [ S_DATA_W-1:0] beat_data;
  logic  [   LANE_W-1:0] lane;

  assign serve = slot_q[serve_ptr_q];
  assign size_bytes = RAW_LEN_W'(1) << serve.size;
  assign lane = byte_q[LANE_W-1:0];
  assign byte_wanted = engine_valid_q && byte_wanted_q;
  assign byte_last = byte_last_q;
  assign dec_ready_o = byte_wanted;
  assign byte_take = dec_ready_o && dec_valid_i;

  assign beat_complete = engine_valid_q && (!byte_wanted || (byte_take && byte_last));
  assign beat_emit = beat_complete && r_in_ready;
  assign burst_end = beat_emit && (beat_q == serve.len);
  assign beat_ok = !burst_error_q && !(byte_take && dec_error_i) && (beat_end_q <= serve.limit);
  assign beat_data = assembly_q | (byte_take ? (S_DATA_W'(dec_data_i) << (8 * lane)) : '0);

  assign r_in.id = serve.id;
  assign r_in.data = beat_ok ? beat_data : '0;
  assign r_in.resp = beat_ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
  assign r_in.last = beat_q == serve.len;
  assign r_in.slot = serve_ptr_q;

  // The engine loads the next burst in the cycle the last beat leaves, so a
  // sequential stream has no gap between bursts.
  logic  load_slot;
  logic  engine_load;
  /* verilator lint_off UNUSEDSIGNAL */  // some fields only
  slot_t next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign load_slot   = engine_valid_q ? !serve_ptr_q : serve_ptr_q;
  assign next        = slot_q[load_slot];
  assign engine_load = (!engine_valid_q || burst_end) && (next.state == SLOT_READY);

  // Byte flags
  // The compares against the beat end and the limit are made a cycle ahead,
  // from the registered fields only, so a take does not pass through them.
  logic [RAW_LEN_W-1:0] load_mask;
  logic [RAW_LEN_W-1:0] load_end;
  logic                 load_wrap;
  logic [RAW_LEN_W-1:0] step_end;
  logic                 step_wrap;
  logic                 load_wanted;
  logic                 load_last;
  logic                 step_wanted;
  logic                 step_last;
  logic                 take_last;
  logic                 flags_en;

  assign load_mask = (RAW_LEN_W'(1) << next.size) - 1'b1;
  assign {load_wrap, load_end} = {1'b0, RAW_LEN_W'(next.offset) & ~load_mask}
                              + {1'b0, load_mask} + 1'b1;
  assign {step_wrap, step_end} = {1'b0, beat_end_q} + {1'b0, size_bytes};

  assign load_wanted = !load_wrap && (RAW_LEN_W'(next.offset) < next.limit);
  assign load_last = (RAW_LEN_W'(next.offset) + 1'b1 == load_end)
                  || (RAW_LEN_W'(next.offset) + 1'b1 == next.limit);
  assign step_wanted = !step_wrap && (beat_end_q < serve.limit);
  assign step_last = (serve.size == '0) || (beat_end_q + 1'b1 == serve.limit);
  assign take_last = (byte_q + RAW_LEN_W'(2) == beat_end_q) || (byte_q + RAW_LEN_W'(2) == serve.limit);
  assign flags_en = engine_load || beat_emit || byte_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      byte_wanted_q <= 1'b0;
      byte_last_q   <= 1'b0;
    end else if (flags_en) begin
      if (engine_load) begin
        byte_wanted_q <= load_wanted;
        byte_last_q   <= load_last;
      end else if (beat_emit) begin
        byte_wanted_q <= step_wanted;
        byte_last_q   <= step_last;
      end else begin
        byte_wanted_q <= !byte_last_q;
        byte_last_q   <= take_last;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_valid_q <= 1'b0;
    end else if (engine_load || burst_end) begin
      engine_valid_q <= engine_load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serve_ptr_q <= 1'b0;
    end else if (burst_end) begin
      serve_ptr_q <= !serve_ptr_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      byte_q <= '0;
    end else if (engine_load) begin
      byte_q <= RAW_LEN_W'(next.offset);
    end else if (beat_emit) begin
      byte_q <= beat_end_q;
    end else if (byte_take) begin
      byte_q <= byte_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_end_q <= '0;
    end else if (engine_load) begin
      beat_end_q <= load_end;
    end else if (beat_emit) begin
      beat_end_q <= step_end;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (engine_load) begin
      beat_q <= '0;
    end else if (beat_emit) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_error_q <= 1'b0;
    end else if (engine_load) begin
      burst_error_q <= 1'b0;
    end else if (byte_take && dec_error_i) begin
      burst_error_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assembly_q <= '0;
    end else if (engine_load || beat_emit) begin
      assembly_q <= '0;
    end else if (byte_take) begin
      assembly_q <= beat_data;
    end
  end

  // ==========================================================================
  // R QUEUE
  // ==========================================================================
  beat_t r_out;
  logic r_out_valid;
  logic r_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // the fill level shows in the checker only
  logic [$clog2(R_DEPTH+1)-1:0] r_count;
  /* verilator lint_on UNUSEDSIGNAL */

  kz_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(R_DEPTH)
  ) u_r_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_emit),
      .in_ready_o (r_in_ready),
      .in_data_i  (r_in),
      .out_valid_o(r_out_valid),
      .out_ready_i(s_axi_rready_i),
      .out_data_o (r_out),
      .count_o    (r_count)
  );

  assign r_pop          = r_out_valid && s_axi_rready_i;
  assign s_axi_rvalid_o = r_out_valid;
  assign s_axi_rid_o    = r_out.id;
  assign s_axi_rdata_o  = r_out.data;
  assign s_axi_rresp_o  = r_out.resp;
  assign s_axi_rlast_o  = r_out.last;

  // ==========================================================================
  // SLOT AND PIN UPDATE
  // ==========================================================================
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic slot_fill;
    logic slot_answer;
    logic slot_checked;
    logic slot_sent;
    logic slot_emitted;
    logic slot_freed;
    logic slot_en;
    slot_t slot_d;
    logic pin_en;
    kz_pin_t pin_d;

    assign slot_fill = ar_pop && (lookup_ptr_q == 1'(s));
    assign slot_answer = lookup_rsp_valid_i && (lookup_slot_q == 1'(s));
    assign slot_checked = rsp_check_q && (lookup_slot_q == 1'(s));
    assign slot_sent = dec_fire && (dec_slot == 1'(s));
    assign slot_emitted = burst_end && (serve_ptr_q == 1'(s));
    assign slot_freed = r_pop && r_out.last && (r_out.slot == 1'(s));

    assign slot_en = slot_fill || slot_answer || slot_checked || slot_sent || slot_emitted
                  || slot_freed;

    always_comb begin
      slot_d = slot_q[s];
      if (slot_fill) begin
        slot_d.id     = ar_head.id;
        slot_d.len    = ar_head.len;
        slot_d.size   = head_size;
        slot_d.offset = head_offset;
        slot_d.stop   = head_stop;
        slot_d.span   = head_from_offset;
        slot_d.idx    = frame_idx(head_stream, head_seq);
        slot_d.seq    = head_seq;
        slot_d.entry  = '0;
        slot_d.limit  = '0;
        slot_d.count  = '0;
        slot_d.state  = head_refused ? SLOT_READY : SLOT_LOOKUP;
      end else if (slot_answer) begin
        slot_d.entry = lookup_rsp_i;
      end else if (slot_checked) begin
        slot_d.limit = rsp_served ? rsp_entry.raw_len : '0;
        slot_d.count = rsp_in_range ? rsp_count : '0;
        slot_d.state = (rsp_served && rsp_in_range) ? SLOT_PLANNED : SLOT_READY;
      end else if (slot_sent) begin
        slot_d.state = SLOT_READY;
      end else if (slot_emitted) begin
        slot_d.state = SLOT_DONE;
      end else if (slot_freed) begin
        slot_d.state = SLOT_FREE;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_q[s] <= '0;
      end else if (slot_en) begin
        slot_q[s] <= slot_d;
      end
    end

    // Pins are set in the grant cycle and dropped after the last beat, or
    // once the entry is checked and does not hold the sequence.
    assign pin_en = (lookup_grant && lookup_ptr_q == 1'(s)) || (slot_checked && !rsp_hit)
                 || slot_freed;

    always_comb begin
      pin_d = '0;
      if (lookup_grant && lookup_ptr_q == 1'(s)) begin
        pin_d.valid = 1'b1;
        pin_d.idx   = lookup_o.idx;
        pin_d.seq   = lookup_o.seq;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pin_q[s] <= '0;
      end else if (pin_en) begin
        pin_q[s] <= pin_d;
      end
    end
  end

  assign pins_o = pin_q;

  // ==========================================================================
  // WRITES
  // ==========================================================================
  typedef enum logic [1:0] {
    WRITE_IDLE = 2'd0,
    WRITE_DATA = 2'd1,
    WRITE_RESP = 2'd2
  } write_state_e;

  write_state_e              write_state_q;
  write_state_e              write_state_d;
  logic         [S_ID_W-1:0] write_id_q;
  logic                      aw_fire;
  logic                      w_last_fire;
  logic                      b_fire;

  assign s_axi_awready_o = (write_state_q == WRITE_IDLE) && port_open;
  assign s_axi_wready_o  = (write_state_q == WRITE_DATA) && port_open;
  assign s_axi_bvalid_o  = write_state_q == WRITE_RESP;
  assign s_axi_bid_o     = write_id_q;
  assign s_axi_bresp_o   = AXI_RESP_SLVERR;

  assign aw_fire         = s_axi_awvalid_i && s_axi_awready_o;
  assign w_last_fire     = s_axi_wvalid_i && s_axi_wready_o && s_axi_wlast_i;
  assign b_fire          = s_axi_bvalid_o && s_axi_bready_i;

  always_comb begin
    write_state_d = write_state_q;
    if (aw_fire) begin
      write_state_d = WRITE_DATA;
    end else if (w_last_fire) begin
      write_state_d = WRITE_RESP;
    end else if (b_fire) begin
      write_state_d = WRITE_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_state_q <= WRITE_IDLE;
    end else if (aw_fire || w_last_fire || b_fire) begin
      write_state_q <= write_state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_id_q <= '0;
    end else if (aw_fire) begin
      write_id_q <= s_axi_awid_i;
    end
  end

  // ==========================================================================
  // ERROR COUNT AND POWER
  // ==========================================================================
  logic r_error_seen_q;
  logic r_error_en;
  logic read_error;
  logic read_error_q;

  assign read_error = r_pop && r_out.last && (r_error_seen_q || (r_out.resp != AXI_RESP_OKAY));
  assign r_error_en = r_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_error_seen_q <= 1'b0;
    end else if (r_error_en) begin
      r_error_seen_q <= !r_out.last && (r_error_seen_q || (r_out.resp != AXI_RESP_OKAY));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_error_q <= 1'b0;
    end else if (read_error || read_error_q) begin
      read_error_q <= read_error;
    end
  end

  always_comb begin
    count_o            = '0;
    count_o.read_error = read_error_q;
    irq_o              = '0;
    irq_o.read_error   = read_error_q;
  end

  assign power_idle_o = !ar_head_valid && (slot_q[0].state == SLOT_FREE)
                     && (slot_q[1].state == SLOT_FREE) && !r_out_valid
                     && (write_state_q == WRITE_IDLE);

endmodule
