// Assertions of the ingest and classifier unit.
module kz_ingest_chk
  import kz_pkg::*;
  import kz_ingest_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                init_done_i,
    input logic                                port_block_i,
    input logic                                s_axis_tvalid_i,
    input logic                                s_axis_tready_o,
    input kz_beat_t                            beat_o,
    input logic                                beat_valid_o,
    input logic                                beat_ready_i,
    input logic                                tier_check_valid_o,
    input kz_frame_idx_t                       tier_check_idx_o,
    input logic                                tier_check_ready_i,
    input logic                                hot_resv_valid_o,
    input logic            [ PAGE_COUNT_W-1:0] hot_avail_pages_i,
    input logic            [FRAME_PAGES_W-1:0] hot_resv_pages_o,
    input kz_count_t                           count_o,
    input kz_irq_t                             irq_o,
    input logic                                power_idle_o,
    input logic                                power_wake_o,
    input kz_cmd_e                             cmd_op,
    input logic                                status_req_valid_i,
    input logic                                power_flush_i,
    input logic                                tier_check_rsp_valid_i,
    input logic                                migrate_urgent_o,
    input logic                                migrate_drain_valid_o,
    input logic                                status_rsp_valid_o,
    input logic            [             31:0] epoch_left,
    input logic                                epoch_end,
    input logic            [              2:0] class_state,
    input logic                                class_ctx_load,
    input logic                                class_stream_open,
    input logic            [         WC_W-1:0] class_ctx_wc,
    input logic            [FRAME_PAGES_W-1:0] class_ctx_resv,
    input kz_ingest_ctx_t                      class_ctx,
    input logic                                class_close,
    input kz_ingest_ctx_t                      class_close_ctx,
    input logic            [     STREAM_W-1:0] class_close_stream,
    input kz_ingest_desc_t                     class_record,
    input logic                                class_commit,
    input logic            [     STREAM_W-1:0] class_commit_stream,
    input kz_ingest_ctx_t                      class_commit_ctx,
    input logic                                class_follow,
    input logic                                buf_class_next_valid,
    input kz_ingest_desc_t                     buf_class_next,

    input logic                                         rx_buf_alloc_valid,
    input logic                                         buf_rx_alloc_ready,
    input kz_chunk_t                                    buf_rx_alloc_chunk,
    input logic                                         rx_buf_link_valid,
    input kz_chunk_t                                    rx_buf_link_prev,
    input kz_ingest_splice_t                            rx_buf_splice,
    input logic                                         rx_buf_desc_valid,
    input kz_ingest_desc_t                              rx_buf_desc,
    input logic                                         buf_class_head_valid,
    input kz_ingest_desc_t                              buf_class_head,
    input logic                                         class_buf_pop,
    input logic                                         class_buf_drop,
    input logic                                         class_buf_lock,
    input logic                                         buf_class_overflow,
    input logic                                         class_out_valid,
    input kz_ingest_work_t                              class_out_work,
    input logic                                         out_class_ready,
    input logic                                         out_ram_rd_valid,
    input logic              [          BUF_ADDR_W-1:0] out_ram_rd_addr,
    input kz_ingest_splice_t                            out_buf_splice,
    input logic              [       CHUNK_COUNT_W-1:0] buf_free_count,
    input logic              [$clog2(DESC_DEPTH+1)-1:0] buf_desc_count,
    input logic                                         rx_idle,
    input logic                                         class_idle,
    input logic                                         out_idle,
    input logic                                         class_ram_rd_valid,
    input kz_chunk_t                                    class_ram_rd_chunk,
    input logic                                         rx_ram_wr_valid,
    input logic              [          BUF_ADDR_W-1:0] rx_ram_wr_addr,
    input logic                                         ram_rd_valid,
    input logic              [          BUF_ADDR_W-1:0] ram_rd_addr
);

  localparam int unsigned SOURCES = 3;

  // ==========================================================================
  // FRAME CONTEXT
  // ==========================================================================
  // The room check of an append counts on this.
  a_resv_whole_pages :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    class_ctx_load && class_stream_open
      |-> (PAGE_COUNT_W + 1)'(class_ctx_resv)
          == (PAGE_COUNT_W + 1)'(({1'b0, class_ctx_wc} + 14'(PAGE_BYTES - 1)) >> 8))
  else
    $error(
        "kz_ingest: open frame holds %0d pages for a worst case of %0d bytes",
        class_ctx_resv,
        class_ctx_wc
    );

  // A shadow of each stream's context, written at every dispatch, checks
  // the context that a record loads, also when it comes from the write
  // register behind an append, and the context that a close reads.
  kz_ingest_ctx_t ctx_shadow_q[STREAMS];

  always_ff @(posedge clk_i) begin
    if (class_commit) begin
      ctx_shadow_q[class_commit_stream] <= class_commit_ctx;
    end
  end

  a_ctx_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    class_ctx_load && class_stream_open |-> class_ctx == ctx_shadow_q[class_record.stream])
  else $error("kz_ingest: stream %0d loaded a stale frame context", class_record.stream);

  a_ctx_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    class_close |-> class_close_ctx == ctx_shadow_q[class_close_stream])
  else $error("kz_ingest: close of stream %0d read a stale frame context", class_close_stream);

  // The record in the classifier is the head of the queue from its load on.
  // A record started behind a dispatch is the one after the head.
  a_record_is_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    class_ctx_load |-> buf_class_head_valid && class_record == buf_class_head)
  else $error("kz_ingest: classifier record is not the head record");

  a_follow_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    class_follow |-> class_commit && buf_class_next_valid && class_buf_pop
                     ##1 class_record == $past(
      buf_class_next
  ))
  else $error("kz_ingest: record started behind a cycle that does not dispatch");

  a_head_refilled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    buf_class_next_valid && !buf_class_head_valid |=> buf_class_head_valid)
  else $error("kz_ingest: head register left empty with records in the descriptor queue");

  // ==========================================================================
  // PORT RULES
  // ==========================================================================
  a_tready_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done_i || port_block_i |-> !s_axis_tready_o)
  else $error("kz_ingest: TREADY high during init or port block");

  a_beat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ))
  else $error("kz_ingest: beat changed or dropped before it was taken");

  a_check_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tier_check_valid_o && !tier_check_ready_i |=> tier_check_valid_o
                                               && $stable(
      tier_check_idx_o
  ))
  else $error("kz_ingest: tier check changed or dropped before it was granted");

  a_resv_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hot_resv_valid_o |-> hot_resv_pages_o != '0
                         && hot_avail_pages_i >= PAGE_COUNT_W'(hot_resv_pages_o))
  else
    $error(
        "kz_ingest: reservation of %0d pages with %0d available",
        hot_resv_pages_o,
        hot_avail_pages_i
    );

  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        s_axis_tready_o,
        beat_valid_o,
        tier_check_valid_o,
        hot_resv_valid_o,
        count_o,
        irq_o,
        power_idle_o
      }
  ))
  else $error("kz_ingest: unknown control output");

  a_beat_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_o |-> !$isunknown(beat_o))
  else $error("kz_ingest: unknown beat payload");

  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    power_idle_o |-> !beat_valid_o && !tier_check_valid_o && buf_free_count == CHUNK_COUNT_W'(CHUNKS))
  else $error("kz_ingest: idle while work is in flight");

  // ==========================================================================
  // QUEUES
  // ==========================================================================
  a_desc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rx_buf_desc_valid |-> buf_desc_count < ($clog2(
      DESC_DEPTH + 1
  ))'(DESC_DEPTH))
  else $error("kz_ingest: descriptor queue full at a record end");

  a_work_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) class_out_valid |-> out_class_ready)
  else $error("kz_ingest: work pushed into a full queue");

  a_alloc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_buf_alloc_valid |-> buf_rx_alloc_ready)
  else $error("kz_ingest: chunk taken from an empty free list");

  a_head_pop_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {class_buf_pop, class_buf_drop, buf_class_overflow}
  ))
  else $error("kz_ingest: head record taken twice in one cycle");

  a_head_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    class_buf_pop || class_buf_drop || buf_class_overflow |-> buf_class_head_valid)
  else $error("kz_ingest: head record taken from an empty queue");

  a_overflow_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_class_overflow |-> !class_buf_lock)
  else $error("kz_ingest: record dropped for room while the classifier held it");

  // The buffer leaves the pop and the classifier's drop out of its drop for
  // room and relies on the lock alone.
  a_take_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    class_buf_pop || class_buf_drop |-> class_buf_lock)
  else $error("kz_ingest: head record taken by the classifier without the lock");

  // The record dispatched is the head of the queue, so a record dropped for
  // room is never dispatched.
  a_dispatch_is_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    class_buf_pop |-> class_out_valid && !class_out_work.close
                      && class_out_work.first == buf_class_head.first
                      && class_out_work.stream == buf_class_head.stream
                      && class_out_work.len == buf_class_head.len)
  else $error("kz_ingest: dispatched record is not the head record");

  a_drop_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    irq_o.drop == (count_o.drop_format || count_o.drop_tid || count_o.drop_mode
                   || count_o.drop_disabled || count_o.drop_overflow || count_o.drop_blocked))
  else $error("kz_ingest: drop interrupt and drop counters disagree");

  // ==========================================================================
  // CHUNK OWNERSHIP
  // ==========================================================================
  // A shadow of the chunk links and owners, built from the allocation and
  // link events alone, checks every free, every read and the count.
  kz_chunk_t                      shadow_link_q[ CHUNKS];
  logic              [CHUNKS-1:0] owned_q;
  logic              [CHUNKS-1:0] owned_d;
  logic              [CHUNKS-1:0] sent_q;
  logic              [CHUNKS-1:0] sent_d;
  logic              [CHUNKS-1:0] freed;
  logic              [CHUNKS-1:0] head_chain;
  logic                           chain_error;
  logic                           double_free;
  kz_ingest_splice_t              splice       [SOURCES];
  int unsigned                    owned_count;
  kz_chunk_t                      read_chunk;

  assign read_chunk = out_ram_rd_addr[BUF_ADDR_W-1-:CHUNK_W];

  // Every chain given back joins the free list in the next cycle
  kz_ingest_splice_t head_splice;
  kz_ingest_splice_t returned_q  [SOURCES];
  logic              returning;

  always_comb begin
    head_splice       = '0;
    head_splice.valid = class_buf_drop || buf_class_overflow;
    head_splice.first = buf_class_head.first;
    head_splice.last  = buf_class_head.last;
    head_splice.count = REC_CHUNKS_W'(((buf_class_head.len - 1'b1) >> 5) + 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q[0] <= '0;
      returned_q[1] <= '0;
      returned_q[2] <= '0;
    end else begin
      returned_q[0] <= rx_buf_splice;
      returned_q[1] <= head_splice;
      returned_q[2] <= out_buf_splice;
    end
  end

  assign returning = returned_q[0].valid || returned_q[1].valid || returned_q[2].valid;

  always_comb begin
    for (int unsigned k = 0; k < SOURCES; k++) begin
      splice[k] = returned_q[k];
    end
  end

  always_comb begin
    kz_chunk_t walk;
    walk        = '0;
    freed       = '0;
    chain_error = 1'b0;
    double_free = 1'b0;
    for (int unsigned k = 0; k < SOURCES; k++) begin
      if (splice[k].valid) begin
        walk = splice[k].first;
        for (int unsigned n = 0; n < CHUNKS; n++) begin
          if (n < 32'(splice[k].count)) begin
            if (freed[walk] || !owned_q[walk]) begin
              double_free = 1'b1;
            end
            freed[walk] = 1'b1;
            if (n + 1 == 32'(splice[k].count)) begin
              chain_error = chain_error || (walk != splice[k].last);
            end else begin
              walk = shadow_link_q[walk];
            end
          end
        end
      end
    end
  end

  // Chain of the head record, marked as sent when it is dispatched
  always_comb begin
    kz_chunk_t walk;
    head_chain = '0;
    walk       = buf_class_head.first;
    for (int unsigned n = 0; n < CHUNKS; n++) begin
      if (n < 32'(head_splice.count)) begin
        head_chain[walk] = 1'b1;
        walk             = shadow_link_q[walk];
      end
    end
  end

  always_comb begin
    owned_d = owned_q & ~freed;
    if (rx_buf_alloc_valid) begin
      owned_d[buf_rx_alloc_chunk] = 1'b1;
    end
    sent_d = (sent_q | (class_buf_pop ? head_chain : '0)) & ~freed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      sent_q  <= '0;
    end else begin
      owned_q <= owned_d;
      sent_q  <= sent_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_buf_link_valid) begin
      shadow_link_q[rx_buf_link_prev] <= buf_rx_alloc_chunk;
    end
  end

  always_comb begin
    owned_count = 0;
    for (int unsigned i = 0; i < CHUNKS; i++) begin
      owned_count += 32'(owned_q[i]);
    end
  end

  a_chunks_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    owned_count + 32'(buf_free_count) == CHUNKS)
  else $error("kz_ingest: %0d chunks held and %0d free", owned_count, buf_free_count);

  // With no record anywhere in the unit every chunk must be free, so a chunk
  // that no record holds any more cannot hide.
  a_no_leak :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rx_idle && class_idle && out_idle && buf_desc_count == '0 && !returning
    |-> buf_free_count == CHUNK_COUNT_W'(CHUNKS))
  else
    $error("kz_ingest: %0d chunks held with no record in the unit", CHUNKS - 32'(buf_free_count));

  a_alloc_free_chunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rx_buf_alloc_valid |-> !owned_q[buf_rx_alloc_chunk])
  else $error("kz_ingest: chunk %0d allocated while held", buf_rx_alloc_chunk);

  a_free_held_chunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !double_free)
  else $error("kz_ingest: chunk freed that is not held");

  a_free_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !chain_error)
  else $error("kz_ingest: freed chain does not end at its last chunk");

  a_read_sent_chunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_ram_rd_valid |-> sent_q[read_chunk] && owned_q[read_chunk])
  else $error("kz_ingest: buffer read of chunk %0d, which no dispatched record holds", read_chunk);

  a_ts_read_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    class_ram_rd_valid |-> buf_class_head_valid && class_ram_rd_chunk == buf_class_head.first
                           && owned_q[class_ram_rd_chunk] && !sent_q[class_ram_rd_chunk]
                           && !out_ram_rd_valid)
  else
    $error(
        "kz_ingest: timestamp read of chunk %0d off the head record or beside a beat path read",
        class_ram_rd_chunk
    );

  // The buffer macro has no collision logic, so a read and a write of one
  // word in the same cycle would return undefined data in silicon. A write
  // goes to a chunk of the record being received and a read to a queued or
  // dispatched record, and a chunk is never both.
  a_buffer_no_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rx_ram_wr_valid && ram_rd_valid |-> rx_ram_wr_addr != ram_rd_addr)
  else $error("kz_ingest: buffer word 0x%03h read and written in one cycle", ram_rd_addr);

  a_free_sent_chunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_buf_splice.valid |-> sent_q[out_buf_splice.first])
  else
    $error("kz_ingest: beat path freed chunk %0d of an undispatched record", out_buf_splice.first);

  // ==========================================================================
  // CLOCK GATE WAKE
  // ==========================================================================
  // With the wake low and no request at the ports the unit's clock may stop,
  // so no flop may change at the next edge. Signals that also follow the
  // port inputs, such as power_idle_o, are left out.
  logic ports_quiet;

  assign ports_quiet = !s_axis_tvalid_i && (cmd_op == CMD_NONE) && !status_req_valid_i
                     && !power_flush_i && !tier_check_rsp_valid_i;

  a_sleep_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !power_wake_o && ports_quiet |=> $stable(
      {
        beat_valid_o,
        hot_resv_valid_o,
        migrate_urgent_o,
        migrate_drain_valid_o,
        status_rsp_valid_o,
        count_o,
        irq_o,
        rx_idle,
        out_idle,
        class_state,
        buf_free_count,
        buf_desc_count,
        epoch_left,
        epoch_end
      }
  ))
  else $error("kz_ingest: state moved in a cycle the clock could have stopped");

  // ==========================================================================
  // BEAT ORDER
  // ==========================================================================
  logic [ STREAMS-1:0] open_q;
  logic                in_record_q;
  logic [STREAM_W-1:0] record_stream_q;
  logic                beat_taken;
  logic                beat_first;
  logic                beat_last;

  assign beat_taken = beat_valid_o && beat_ready_i;
  assign beat_first = beat_o.lane[0].rec_first;
  assign beat_last  = beat_o.lane[0].rec_last || beat_o.lane[1].rec_last;

  a_open_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_taken && beat_o.kind == BEAT_OPEN |-> !open_q[beat_o.stream] && !in_record_q
                                             && beat_o.info.stream == beat_o.stream)
  else $error("kz_ingest: OPEN of stream %0d with a frame open or inside a record", beat_o.stream);

  a_close_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_taken && beat_o.kind == BEAT_CLOSE |-> open_q[beat_o.stream] && !in_record_q
                                              && beat_o.info.stream == beat_o.stream)
  else
    $error(
        "kz_ingest: CLOSE of stream %0d without an open frame or inside a record", beat_o.stream
    );

  a_data_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_taken && beat_o.kind == BEAT_DATA |-> open_q[beat_o.stream])
  else $error("kz_ingest: DATA of stream %0d before its OPEN", beat_o.stream);

  a_record_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_taken && in_record_q |-> beat_o.kind == BEAT_DATA && !beat_first
                                  && beat_o.stream == record_stream_q)
  else $error("kz_ingest: record of stream %0d interrupted", record_stream_q);

  a_record_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_taken && !in_record_q && beat_o.kind == BEAT_DATA |-> beat_first)
  else $error("kz_ingest: DATA beat outside a record");

  a_beat_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_o |-> beat_o.kind inside {BEAT_DATA, BEAT_OPEN, BEAT_CLOSE}
                     && !beat_o.lane[0].is_match && !beat_o.lane[1].is_match)
  else $error("kz_ingest: beat of an unknown kind or with a token");

  // ==========================================================================
  // LANES
  // ==========================================================================
  a_lanes_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_o |-> (beat_o.kind == BEAT_DATA) ? beat_o.lane_valid inside {2'b01, 2'b11}
                                                 : beat_o.lane_valid == '0)
  else $error("kz_ingest: %s beat with lane_valid %02b", beat_o.kind.name(), beat_o.lane_valid);

  // A record starts in lane 0 and every beat before its last holds two
  // bytes, so a record ending in lane 0 leaves lane 1 empty and no beat
  // holds bytes of two records.
  a_first_in_lane0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_o |-> !beat_o.lane[1].rec_first)
  else $error("kz_ingest: record starts in lane 1");

  a_one_byte_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_o && beat_o.kind == BEAT_DATA |-> (beat_o.lane_valid == 2'b01)
                                                 == beat_o.lane[0].rec_last)
  else $error("kz_ingest: one-byte beat inside a record, or a record end in lane 0 of a full beat");

  a_last_on_filled_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_o && beat_o.lane[1].rec_last |-> beat_o.lane_valid == 2'b11)
  else $error("kz_ingest: rec_last in an empty lane 1");

  a_empty_lane_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_o && !beat_o.lane_valid[1] |-> beat_o.lane[1] == '0)
  else $error("kz_ingest: empty lane 1 not zero");

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q          <= '0;
      in_record_q     <= 1'b0;
      record_stream_q <= '0;
    end else if (beat_taken) begin
      if (beat_o.kind == BEAT_OPEN) begin
        open_q[beat_o.stream] <= 1'b1;
      end
      if (beat_o.kind == BEAT_CLOSE) begin
        open_q[beat_o.stream] <= 1'b0;
      end
      if (beat_o.kind == BEAT_DATA) begin
        in_record_q     <= !beat_last;
        record_stream_q <= beat_o.stream;
      end
    end
  end

  logic unused_chk;
  assign unused_chk = ^{s_axis_tvalid_i, rx_buf_desc, tier_check_idx_o, 
                       class_out_work.info, class_out_work.open,
                       out_ram_rd_addr[CHUNK_WORD_W-1:0]};

endmodule

bind kz_ingest kz_ingest_chk u_ingest_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .init_done_i           (init_done_i),
    .port_block_i          (port_block_i),
    .s_axis_tvalid_i       (s_axis_tvalid_i),
    .s_axis_tready_o       (s_axis_tready_o),
    .beat_o                (beat_o),
    .beat_valid_o          (beat_valid_o),
    .beat_ready_i          (beat_ready_i),
    .tier_check_valid_o    (tier_check_valid_o),
    .tier_check_idx_o      (tier_check_idx_o),
    .tier_check_ready_i    (tier_check_ready_i),
    .hot_resv_valid_o      (hot_resv_valid_o),
    .hot_avail_pages_i     (hot_avail_pages_i),
    .hot_resv_pages_o      (hot_resv_pages_o),
    .count_o               (count_o),
    .irq_o                 (irq_o),
    .power_idle_o          (power_idle_o),
    .power_wake_o          (power_wake_o),
    .cmd_op                (cmd_i.op),
    .status_req_valid_i    (status_req_valid_i),
    .power_flush_i         (power_flush_i),
    .tier_check_rsp_valid_i(tier_check_rsp_valid_i),
    .migrate_urgent_o      (migrate_urgent_o),
    .migrate_drain_valid_o (migrate_drain_valid_o),
    .status_rsp_valid_o    (status_rsp_valid_o),
    .epoch_left            (u_class.u_streams.epoch_left_q),
    .epoch_end             (u_class.u_streams.epoch_end_q),
    .class_state           (u_class.state_q),
    .class_ctx_load        (u_class.ctx_en),
    .class_stream_open     (u_class.stream_open),
    .class_ctx_wc          (u_class.ctx_load.wc),
    .class_ctx_resv        (u_class.ctx_load.resv),
    .class_ctx             (u_class.ctx_load),
    .class_close           (u_class.close_now),
    .class_close_ctx       (u_class.close_ctx),
    .class_close_stream    (u_class.close_stream),
    .class_record          (u_class.rec_q),
    .class_commit          (u_class.commit),
    .class_commit_stream   (u_class.stream),
    .class_commit_ctx      (u_class.ctx_wdata),
    .class_follow          (u_class.follow),
    .buf_class_next_valid  (buf_class_next_valid),
    .buf_class_next        (buf_class_next),
    .rx_buf_alloc_valid    (rx_buf_alloc_valid),
    .buf_rx_alloc_ready    (buf_rx_alloc_ready),
    .buf_rx_alloc_chunk    (buf_rx_alloc_chunk),
    .rx_buf_link_valid     (rx_buf_link_valid),
    .rx_buf_link_prev      (rx_buf_link_prev),
    .rx_buf_splice         (rx_buf_splice),
    .rx_buf_desc_valid     (rx_buf_desc_valid),
    .rx_buf_desc           (rx_buf_desc),
    .buf_class_head_valid  (buf_class_head_valid),
    .buf_class_head        (buf_class_head),
    .class_buf_pop         (class_buf_pop),
    .class_buf_drop        (class_buf_drop),
    .class_buf_lock        (class_buf_lock),
    .buf_class_overflow    (buf_class_overflow),
    .class_out_valid       (class_out_valid),
    .class_out_work        (class_out_work),
    .out_class_ready       (out_class_ready),
    .out_ram_rd_valid      (out_ram_rd_valid),
    .out_ram_rd_addr       (out_ram_rd_addr),
    .out_buf_splice        (out_buf_splice),
    .buf_free_count        (buf_free_count),
    .buf_desc_count        (buf_desc_count),
    .rx_idle               (rx_idle),
    .class_idle            (class_idle),
    .out_idle              (out_idle),
    .class_ram_rd_valid    (class_ram_rd_valid),
    .class_ram_rd_chunk    (class_ram_rd_chunk),
    .rx_ram_wr_valid       (rx_ram_wr_valid),
    .rx_ram_wr_addr        (rx_ram_wr_addr),
    .ram_rd_valid          (ram_rd_valid),
    .ram_rd_addr           (ram_rd_addr)
);
