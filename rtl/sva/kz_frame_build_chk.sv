// Assertions of the frame builder.
module kz_frame_build_chk
  import kz_pkg::*;
  import kz_frame_build_pkg::*;
(
    input logic                                             clk_i,
    // The reset is sampled by disable iff here and is asynchronous in the design.
    /* verilator lint_off SYNCASYNCNET */
    input logic                                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input kz_beat_t                                         beat_i,
    input logic                                             beat_valid_i,
    input logic                                             beat_ready_o,
    input logic                                             hot_alloc_valid_o,
    input logic                                             hot_alloc_has_prev_o,
    input logic           [       PAGE_W-1:0]               hot_alloc_prev_o,
    input logic                                             hot_alloc_ready_i,
    input logic                                             hot_wr_valid_o,
    input kz_hot_wr_t                                       hot_wr_o,
    input logic                                             hot_release_valid_o,
    input logic           [FRAME_PAGES_W-1:0]               hot_release_pages_o,
    input logic                                             tier_commit_valid_o,
    input kz_commit_t                                       tier_commit_o,
    input logic                                             tier_commit_ready_i,
    input logic                                             power_idle_o,
    input kz_count_t                                        count_o,
    input logic           [              1:0]               set_valid_q,
    input logic           [              1:0]               set_dirty_q,
    input logic           [              1:0][STREAM_W-1:0] set_stream_q,
    input logic                                             beat_step,
    input kz_beat_kind_e                                    beat_kind_q,
    input logic           [     STREAM_W-1:0]               beat_stream_q,
    // Only the fields that the counts are checked against are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input kz_frame_info_t                                   beat_info_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [        LANES-1:0]               beat_lane_valid_q,
    input kz_fb_token_t   [        LANES-1:0]               beat_lane_q,
    input kz_fb_ctx_t     [              1:0]               set_ctx_q,
    /* verilator lint_off UNUSEDSIGNAL */
    input kz_fb_ctx_t                                       ctx_cur,
    input kz_fb_ctx_t                                       pack_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                             pack_word_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input kz_hot_wr_t                                       pack_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                             close_go,
    input logic                                             beat_hit_any,
    input logic                                             beat_hit_set,
    input logic                                             hit_set_q,
    input logic                                             crc_owed_q,
    input logic                                             crc_set_q,
    input logic                                             beat_open,
    input logic                                             target,
    input logic                                             victim,
    input logic                                             spill,
    input logic                                             writeback,
    input logic                                             load_read,
    input logic                                             load_pending_q,
    input logic                                             load_set_q,
    input logic                                             beat_word,
    input logic                                             close_wr_valid,
    input logic                                             close_wr_ready
);

  localparam int unsigned FRAME_PAGES_MAX = 20;  // 4,096 raw bytes at the worst coding

  logic beat_fire;
  logic commit_fire;

  assign beat_fire   = beat_valid_i && beat_ready_o;
  assign commit_fire = tier_commit_valid_o && tier_commit_ready_i;

  // ==========================================================================
  // BEAT LINK
  // ==========================================================================
  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        beat_valid_i,
        beat_ready_o,
        hot_alloc_valid_o,
        hot_wr_valid_o,
        hot_release_valid_o,
        tier_commit_valid_o,
        power_idle_o,
        count_o
      }
  ))
  else $error("kz_frame_build: unknown control");

  a_beat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(
      beat_i
  ))
  else $error("kz_frame_build: beat changed before it was taken");

  // Frame order per stream: OPEN, DATA, CLOSE
  logic [STREAMS-1:0] open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (beat_fire) begin
      unique case (beat_i.kind)
        BEAT_OPEN: begin
          a_open_once :
          assert (!open_q[beat_i.stream])
          else $error("kz_frame_build: OPEN of stream %0d, whose frame is open", beat_i.stream);
          open_q[beat_i.stream] <= 1'b1;
        end
        BEAT_CLOSE: begin
          a_close_open :
          assert (open_q[beat_i.stream] && beat_i.info.stream == beat_i.stream)
          else $error("kz_frame_build: CLOSE of stream %0d without an open frame", beat_i.stream);
          open_q[beat_i.stream] <= 1'b0;
        end
        default: begin
          a_data_open :
          assert (beat_i.kind == BEAT_DATA && open_q[beat_i.stream])
          else
            $error(
                "kz_frame_build: beat of kind %0d on stream %0d without an open frame",
                beat_i.kind,
                beat_i.stream
            );
        end
      endcase
    end
  end

  // Lanes of a beat and the frame's mode
  logic [STREAMS-1:0] lzss_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lzss_q <= '0;
    end else if (beat_fire && beat_i.kind == BEAT_OPEN) begin
      lzss_q[beat_i.stream] <= beat_i.info.mode[0];
    end
  end

  a_data_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && beat_i.kind == BEAT_DATA |-> beat_i.lane_valid inside {2'b01, 2'b11})
  else $error("kz_frame_build: DATA beat with lanes %02b", beat_i.lane_valid);

  a_command_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && beat_i.kind != BEAT_DATA |-> beat_i.lane_valid == '0)
  else $error("kz_frame_build: OPEN or CLOSE beat with lanes %02b", beat_i.lane_valid);

  a_lanes_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> !$isunknown(
      {beat_i.kind, beat_i.stream, beat_i.lane_valid}
  ))
  else $error("kz_frame_build: beat kind, stream or lanes unknown");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_lane_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i && beat_i.kind == BEAT_DATA && beat_i.lane_valid[lane] |-> !$isunknown(
        {
          beat_i.lane[lane].is_match,
          beat_i.lane[lane].is_match ?
         {beat_i.lane[lane].dist_m1, beat_i.lane[lane].len_m3} : {6'd0, beat_i.lane[lane].data}
        }
    ))
    else $error("kz_frame_build: lane %0d of a DATA beat unknown", lane);
  end

  a_match_in_lzss :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_fire && beat_i.kind == BEAT_DATA && !lzss_q[beat_i.stream] |-> (beat_i.lane_valid & {
      beat_i.lane[1].is_match, beat_i.lane[0].is_match}) == '0)
  else $error("kz_frame_build: match token in the RAW or TS frame of stream %0d", beat_i.stream);

  // ==========================================================================
  // HOT TIER REQUESTS
  // ==========================================================================
  a_alloc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hot_alloc_valid_o && !hot_alloc_ready_i |=> hot_alloc_valid_o
      && $stable(
      {hot_alloc_has_prev_o, hot_alloc_prev_o}
  ))
  else $error("kz_frame_build: allocation request dropped or changed");

  a_alloc_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hot_alloc_valid_o |-> !$isunknown(
      {hot_alloc_has_prev_o, hot_alloc_prev_o}
  ))
  else $error("kz_frame_build: allocation request unknown");

  a_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hot_wr_valid_o |-> !$isunknown(
      hot_wr_o
  ) && hot_wr_o.mask != '0)
  else $error("kz_frame_build: page write unknown or empty");

  // ==========================================================================
  // COMMIT AND RELEASE
  // ==========================================================================
  a_commit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tier_commit_valid_o && !tier_commit_ready_i |=> tier_commit_valid_o
      && $stable(
      tier_commit_o
  ))
  else $error("kz_frame_build: commit dropped or changed before it completed");

  a_commit_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tier_commit_valid_o |-> !$isunknown(
      tier_commit_o
  ) && tier_commit_o.entry.state == TIER_HOT && tier_commit_o.idx == frame_idx(
      tier_commit_o.idx[FRAME_IDX_W-1-:STREAM_W], tier_commit_o.entry.seq
  ) && tier_commit_o.entry.pages != '0 && 32'(tier_commit_o.entry.pages) <= FRAME_PAGES_MAX)
  else $error("kz_frame_build: malformed commit");

  // Reservations of closed frames in close order, to check the release
  logic [FRAME_PAGES_W-1:0] resv_queue[$];
  logic [FRAME_PAGES_W-1:0] release_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_queue.delete();
      release_expected_q <= '0;
    end else begin
      if (beat_fire && beat_i.kind == BEAT_CLOSE) begin
        resv_queue.push_back(beat_i.info.resv_pages);
      end
      if (commit_fire) begin
        a_commit_closed :
        assert (resv_queue.size() != 0)
        else $error("kz_frame_build: commit without a CLOSE");
        if (resv_queue.size() != 0) begin
          a_resv_covers_pages :
          assert (resv_queue[0] >= tier_commit_o.entry.pages)
          else
            $error(
                "kz_frame_build: frame of %0d pages reserved only %0d",
                tier_commit_o.entry.pages,
                resv_queue[0]
            );
          release_expected_q <= resv_queue[0] - tier_commit_o.entry.pages;
          void'(resv_queue.pop_front());
        end
      end
    end
  end

  a_release_after_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> hot_release_valid_o == $past(
      commit_fire
  ) && count_o.frame_committed == $past(
      commit_fire
  ))
  else $error("kz_frame_build: release or count pulse not one cycle after the commit");

  a_release_pages :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hot_release_valid_o |-> hot_release_pages_o == release_expected_q)
  else
    $error(
        "kz_frame_build: released %0d pages, expected %0d", hot_release_pages_o, release_expected_q
    );

  kz_count_t count_others;

  always_comb begin
    count_others                 = count_o;
    count_others.frame_committed = 1'b0;
  end

  a_count_only_commits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_others == '0)
  else $error("kz_frame_build: counter pulse other than frame_committed");

  // ==========================================================================
  // CONTEXT SETS
  // ==========================================================================
  a_sets_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    &set_valid_q |-> set_stream_q[0] != set_stream_q[1])
  else $error("kz_frame_build: both register sets hold stream %0d", set_stream_q[0]);

  a_dirty_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (set_dirty_q & ~set_valid_q) == '0)
  else $error("kz_frame_build: dirty set without a context");

  a_loader_off_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_step && (spill || load_read) && victim == target |-> beat_open && !load_read)
  else $error("kz_frame_build: context load or spill on the set in use");

  a_spill_dirty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spill |-> set_dirty_q[victim])
  else $error("kz_frame_build: spill of a clean set");

  a_read_after_writeback :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_read |-> !writeback)
  else $error("kz_frame_build: context read before the spilled context was written");

  a_hit_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_hit_any |-> hit_set_q == beat_hit_set)
  else
    $error(
        "kz_frame_build: registered hit selects set %0d, the beat hits set %0d",
        hit_set_q,
        beat_hit_set
    );

  // A load into a set would drop the word that its CRC still owes.
  a_crc_owed_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    crc_owed_q && load_pending_q |-> load_set_q != crc_set_q)
  else $error("kz_frame_build: load into set %0d, whose CRC owes a word", crc_set_q);

  a_one_ram_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(writeback && load_read))
  else $error("kz_frame_build: write-back and load in one cycle");

  a_pending_on_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_pending_q |-> load_set_q == victim)
  else $error("kz_frame_build: load in flight to a set other than the free one");

  a_pending_taken_by_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_pending_q && beat_step && target == load_set_q |-> beat_open)
  else $error("kz_frame_build: set taken by a beat that needs its loading context");

  a_one_page_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_word |-> !(close_wr_valid && close_wr_ready))
  else $error("kz_frame_build: payload word and close write in one cycle");

  // ==========================================================================
  // BYTE BUFFER AND TOKEN GROUPS
  // ==========================================================================
  // Every context written by a beat keeps its bytes inside the buffer, the
  // finished bytes below the open group, and no flag bit above the tokens of
  // the group. A prefetched set may hold the old context of a closed frame.
  for (genvar set = 0; set < 2; set++) begin : g_ctx
    a_buffer_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      set_dirty_q[set] |-> 32'(set_ctx_q[set].fill) <= BUF_BYTES
        && set_ctx_q[set].ready <= set_ctx_q[set].fill)
    else
      $error(
          "kz_frame_build: set %0d holds %0d bytes, %0d finished",
          set,
          set_ctx_q[set].fill,
          set_ctx_q[set].ready
      );

    a_group_shape :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      set_dirty_q[set] |-> (set_ctx_q[set].flags >> set_ctx_q[set].tokens) == '0
        && (set_ctx_q[set].tokens == '0 || set_ctx_q[set].lzss)
        && (set_ctx_q[set].tokens != '0 || set_ctx_q[set].ready == set_ctx_q[set].fill))
    else
      $error(
          "kz_frame_build: set %0d group of %0d tokens with flags %02h",
          set,
          set_ctx_q[set].tokens,
          set_ctx_q[set].flags
      );
  end

  a_step_keeps_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_step && beat_kind_q != BEAT_OPEN |-> 32'(pack_ctx.fill) <= BUF_BYTES)
  else $error("kz_frame_build: %0d bytes left in a buffer of %0d", pack_ctx.fill, BUF_BYTES);

  a_close_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_go |-> pack_ctx.fill < FILL_W'(WORD_BYTES) && pack_ctx.tokens == '0)
  else $error("kz_frame_build: close with %0d bytes still in the buffer", pack_ctx.fill);

  // Shadow of each stream: payload bytes so far, counted as the format says,
  // and the flags of the open group. A context that went through the context
  // RAMs must come back with the same counts.
  typedef struct packed {
    logic                     lzss;
    logic [2:0]               tokens;
    logic [6:0]               flags;
    logic [POS_W-1:0]         bytes;
    logic [FRAME_PAGES_W-1:0] pages;
  } shadow_t;

  shadow_t shadow_q[STREAMS];
  shadow_t shadow;
  shadow_t shadow_next;
  logic    alloc_fire;
  logic    data_group_end;
  logic [7:0] data_flag;

  // Payload bytes of a DATA beat token by token, as the format counts them.
  // The flag byte of a group that ends in the beat is returned with it.
  function automatic void shadow_data(input shadow_t now, input logic [LANES-1:0] valid,
                                      input logic [LANES-1:0] is_match, output shadow_t next,
                                      output logic ended, output logic [7:0] flag);
    next  = now;
    ended = 1'b0;
    flag  = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (!valid[lane]) continue;
      if (!next.lzss) begin
        next.bytes = next.bytes + 1'b1;
        continue;
      end
      if (next.tokens == '0) next.bytes = next.bytes + 1'b1;
      next.bytes = next.bytes + 1'b1 + POS_W'(is_match[lane]);
      if (next.tokens == 3'd7) begin
        ended       = 1'b1;
        flag        = {is_match[lane], next.flags};
        next.tokens = '0;
        next.flags  = '0;
      end else begin
        next.flags[next.tokens] = is_match[lane];
        next.tokens = next.tokens + 1'b1;
      end
    end
  endfunction

  assign shadow     = shadow_q[beat_stream_q];
  assign alloc_fire = hot_alloc_valid_o && hot_alloc_ready_i;

  always_comb begin
    shadow_data(shadow, beat_lane_valid_q, {beat_lane_q[1].is_match, beat_lane_q[0].is_match},
                shadow_next, data_group_end, data_flag);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stream = 0; stream < STREAMS; stream++) shadow_q[stream] <= '0;
    end else if (beat_step) begin
      unique case (beat_kind_q)
        BEAT_OPEN: begin
          shadow_q[beat_stream_q]       <= '0;
          shadow_q[beat_stream_q].lzss  <= beat_info_q.mode[0];
          shadow_q[beat_stream_q].bytes <= POS_W'(HDR_BYTES);
          shadow_q[beat_stream_q].pages <= FRAME_PAGES_W'(1);
        end
        BEAT_DATA: begin
          a_context_kept :
          assert ({ctx_cur.lzss, ctx_cur.tokens, ctx_cur.flags} == {shadow.lzss, shadow.tokens,
                   shadow.flags} && {ctx_cur.wpos, 3'b000} + POS_W'(ctx_cur.fill) == shadow.bytes)
          else
            $error(
                "kz_frame_build: stream %0d context holds %0d bytes and %0d tokens, expected %0d and %0d",
                beat_stream_q,
                {ctx_cur.wpos, 3'b000} + POS_W'(ctx_cur.fill),
                ctx_cur.tokens,
                shadow.bytes,
                shadow.tokens
            );
          shadow_q[beat_stream_q]       <= shadow_next;
          shadow_q[beat_stream_q].pages <= shadow.pages + FRAME_PAGES_W'(alloc_fire);
        end
        default: begin
          shadow_q[beat_stream_q].tokens <= '0;
          shadow_q[beat_stream_q].flags  <= '0;
          shadow_q[beat_stream_q].pages  <= shadow.pages + FRAME_PAGES_W'(alloc_fire);
        end
      endcase
    end
  end

  // The frame's writes stay inside the pages reserved for it, and every page
  // it took holds its bytes.
  a_close_within_reservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_go && beat_step |-> 32'(shadow.pages) + 32'(alloc_fire) <= 32'(beat_info_q.resv_pages))
  else
    $error(
        "kz_frame_build: stream %0d took %0d pages, reserved %0d",
        beat_stream_q,
        32'(shadow.pages) + 32'(alloc_fire),
        beat_info_q.resv_pages
    );

  a_close_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_go && beat_step |-> {pack_ctx.wpos, 3'b000} + POS_W'(pack_ctx.fill) == shadow.bytes
      && 32'(shadow.pages) + 32'(alloc_fire) == (32'(shadow.bytes) + PAGE_BYTES - 1) / PAGE_BYTES)
  else
    $error(
        "kz_frame_build: stream %0d closes at byte %0d in %0d pages, expected byte %0d",
        beat_stream_q,
        {pack_ctx.wpos, 3'b000} + POS_W'(pack_ctx.fill),
        32'(shadow.pages) + 32'(alloc_fire),
        shadow.bytes
    );

  // The flag byte lands at the group's first byte, in the word that leaves
  // this cycle or in the buffer.
  logic              group_end;
  logic [       7:0] flag_expected;
  logic [       7:0] flag_seen;
  logic [FILL_W-1:0] flag_index;

  assign group_end = beat_step && shadow.lzss && ((beat_kind_q == BEAT_DATA && data_group_end)
      || (beat_kind_q == BEAT_CLOSE && shadow.tokens != '0));
  assign flag_expected = beat_kind_q == BEAT_DATA ? data_flag : {1'b0, shadow.flags};
  assign flag_index = ctx_cur.ready;

  always_comb begin
    flag_seen = pack_ctx.bytes[flag_index];
    if (pack_word_valid) begin
      flag_seen = flag_index < FILL_W'(WORD_BYTES) ? pack_word.data[8*flag_index[BYTE_W-1:0]+:8]
                                                   : pack_ctx.bytes[flag_index-FILL_W'(WORD_BYTES)];
    end
  end

  a_flag_byte :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_end |-> flag_seen == flag_expected)
  else
    $error(
        "kz_frame_build: stream %0d group flags %02h, expected %02h",
        beat_stream_q,
        flag_seen,
        flag_expected
    );

  a_close_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_go && beat_step |-> beat_info_q.mode[0] == shadow.lzss)
  else
    $error(
        "kz_frame_build: CLOSE of stream %0d in mode %0d, opened in another",
        beat_stream_q,
        beat_info_q.mode
    );

  a_data_in_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_step && beat_kind_q == BEAT_DATA |-> shadow.lzss == ctx_cur.lzss)
  else
    $error("kz_frame_build: DATA beat of stream %0d in a context of another mode", beat_stream_q);

  // ==========================================================================
  // POWER
  // ==========================================================================
  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    power_idle_o |-> !hot_alloc_valid_o && !hot_wr_valid_o && !tier_commit_valid_o
      && !hot_release_valid_o)
  else $error("kz_frame_build: idle while requests are out");

endmodule

bind kz_frame_build kz_frame_build_chk u_frame_build_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .beat_i              (beat_i),
    .beat_valid_i        (beat_valid_i),
    .beat_ready_o        (beat_ready_o),
    .hot_alloc_valid_o   (hot_alloc_valid_o),
    .hot_alloc_has_prev_o(hot_alloc_has_prev_o),
    .hot_alloc_prev_o    (hot_alloc_prev_o),
    .hot_alloc_ready_i   (hot_alloc_ready_i),
    .hot_wr_valid_o      (hot_wr_valid_o),
    .hot_wr_o            (hot_wr_o),
    .hot_release_valid_o (hot_release_valid_o),
    .hot_release_pages_o (hot_release_pages_o),
    .tier_commit_valid_o (tier_commit_valid_o),
    .tier_commit_o       (tier_commit_o),
    .tier_commit_ready_i (tier_commit_ready_i),
    .power_idle_o        (power_idle_o),
    .count_o             (count_o),
    .set_valid_q         (set_valid_q),
    .set_dirty_q         (set_dirty_q),
    .set_stream_q        (set_stream_q),
    .beat_step           (beat_step),
    .beat_kind_q         (beat_q.kind),
    .beat_stream_q       (beat_q.stream),
    .beat_info_q         (beat_q.info),
    .beat_lane_valid_q   (beat_q.lane_valid),
    .beat_lane_q         (beat_q.lane),
    .set_ctx_q           (set_ctx_q),
    .ctx_cur             (ctx_cur),
    .pack_ctx            (pack_ctx),
    .pack_word_valid     (pack_word_valid),
    .pack_word           (pack_word),
    .close_go            (close_go),
    .beat_hit_any        (beat_hit_any),
    .beat_hit_set        (beat_hit_set),
    .hit_set_q           (hit_set_q),
    .crc_owed_q          (crc_owed_q),
    .crc_set_q           (crc_set_q),
    .beat_open           (beat_open),
    .target              (target),
    .victim              (victim),
    .spill               (spill),
    .writeback           (writeback),
    .load_read           (load_read),
    .load_pending_q      (load_pending_q),
    .load_set_q          (load_set_q),
    .beat_word           (beat_word),
    .close_wr_valid      (close_wr_valid),
    .close_wr_ready      (close_wr_ready)
);
