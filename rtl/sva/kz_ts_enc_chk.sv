// Assertions of the time-series encoder.
module kz_ts_enc_chk
  import kz_pkg::*;
  import kz_ts_enc_pkg::*;
(
    input logic                        clk_i,
    // The reset is sampled by disable iff here and is asynchronous in the design.
    /* verilator lint_off SYNCASYNCNET */
    input logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input kz_beat_t                    beat_i,
    input logic                        beat_valid_i,
    input logic                        beat_ready_o,
    input kz_beat_t                    beat_o,
    input logic                        beat_valid_o,
    input logic                        beat_ready_i,
    input logic                        power_idle_o,
    input logic                        in_valid_q,
    input kz_beat_t                    in_beat_q,
    input logic                        beat_take,
    input logic         [ STREAMS-1:0] ts_open_q,
    input logic         [         1:0] rec_beat_q,
    input logic         [STREAM_W-1:0] rec_stream_q,
    input logic                        queue_valid,
    input kz_ts_job_e                  queue_kind,
    input logic         [STREAM_W-1:0] queue_stream,
    input logic                        ctx_valid_q,
    input logic         [STREAM_W-1:0] ctx_stream_q,
    input logic         [         2:0] ctx_pend_count,
    input logic         [  PEND_W-1:0] ctx_pend_bits,
    input logic         [        31:0] ctx_ref_t,
    input logic         [        31:0] ctx_delta,
    input logic         [        31:0] ctx_prev_t,
    input logic                        ctx_first,
    input logic         [         6:0] ctx_prev_r,
    input logic         [         6:0] ctx_prev2_r,
    input logic                        ctx_prev_anchor,
    input logic                        ctx_prev2_anchor,
    input logic         [        31:0] ctx_prev_v,
    input logic                        low_ok_q,
    input logic         [        31:0] head_t,
    input logic         [        31:0] head_v,
    input logic         [        31:0] issue_r,
    input logic         [        31:0] issue_d,
    input logic         [        31:0] issue_gap,
    input logic         [        31:0] issue_grid,
    input kz_announce_t                announce_i,
    input logic         [ STREAMS-1:0] pass_open_q,
    input logic                        ram_demand,
    input logic                        issue,
    input kz_ts_job_e                  head_kind,
    input logic         [STREAM_W-1:0] head_stream,
    input logic                        x_valid_q,
    input kz_ts_job_e                  x_kind,
    input logic         [STREAM_W-1:0] x_stream,
    input logic         [        31:0] x_t,
    input logic         [        31:0] x_r,
    input logic                        x_fire,
    input logic                        ramp,
    input logic                        c_valid_q,
    input kz_ts_job_e                  c_kind,
    input logic         [STREAM_W-1:0] c_stream,
    input logic                        c_fire,
    input logic                        swap,
    input logic                        pf_full,
    input logic         [STREAM_W-1:0] pf_stream,
    input logic                        ram_write,
    input logic                        ram_read,
    input logic         [STREAM_W-1:0] ram_read_stream,
    input logic                        pf_read_q,
    input logic         [ STREAMS-1:0] written_q
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic in_fire;
  logic out_fire;
  logic x_ts;
  logic c_ts;

  assign in_fire  = beat_valid_i && beat_ready_o;
  assign out_fire = beat_valid_o && beat_ready_i;
  assign x_ts     = x_valid_q && x_kind != JOB_PASS;
  assign c_ts     = c_valid_q && c_kind != JOB_PASS;

  // ==========================================================================
  // HANDSHAKES
  // ==========================================================================
  a_controls_known :
  assert property (!$isunknown(
      {beat_valid_i, beat_ready_o, beat_valid_o, beat_ready_i, power_idle_o}
  ))
  else $error("kz_ts_enc: unknown control");

  a_in_held :
  assert property (beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(beat_i))
  else $error("kz_ts_enc: input beat changed before it was taken");

  a_out_held :
  assert property (beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o))
  else $error("kz_ts_enc: output beat changed before it was taken");

  a_out_known :
  assert property (beat_valid_o |-> !$isunknown(beat_o))
  else $error("kz_ts_enc: unknown output beat");

  // ==========================================================================
  // BEAT COUNTS
  // ==========================================================================
  // OPEN, CLOSE and passed DATA beats leave exactly as many as arrive. Output
  // DATA of a stream whose last OPEN out was a time-series one is coded.
  logic        [STREAMS-1:0] out_ts_q;
  int unsigned               opens_in_q;
  int unsigned               opens_out_q;
  int unsigned               closes_in_q;
  int unsigned               closes_out_q;
  int unsigned               pass_in_q;
  int unsigned               pass_out_q;
  logic                      in_pass_data;
  logic                      out_pass_data;
  logic                      out_ts_open;

  assign in_pass_data  = beat_take && in_beat_q.kind == BEAT_DATA && !ts_open_q[in_beat_q.stream];
  assign out_pass_data = out_fire && beat_o.kind == BEAT_DATA && !out_ts_q[beat_o.stream];
  assign out_ts_open   = beat_o.info.mode == MODE_TS || beat_o.info.mode == MODE_TS_LZSS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_ts_q     <= '0;
      opens_in_q   <= 0;
      opens_out_q  <= 0;
      closes_in_q  <= 0;
      closes_out_q <= 0;
      pass_in_q    <= 0;
      pass_out_q   <= 0;
    end else begin
      if (out_fire && beat_o.kind == BEAT_OPEN) out_ts_q[beat_o.stream] <= out_ts_open;
      if (out_fire && beat_o.kind == BEAT_CLOSE) out_ts_q[beat_o.stream] <= 1'b0;
      opens_in_q   <= opens_in_q + 32'(in_fire && beat_i.kind == BEAT_OPEN);
      opens_out_q  <= opens_out_q + 32'(out_fire && beat_o.kind == BEAT_OPEN);
      closes_in_q  <= closes_in_q + 32'(in_fire && beat_i.kind == BEAT_CLOSE);
      closes_out_q <= closes_out_q + 32'(out_fire && beat_o.kind == BEAT_CLOSE);
      pass_in_q    <= pass_in_q + 32'(in_pass_data);
      pass_out_q   <= pass_out_q + 32'(out_pass_data);
    end
  end

  a_no_extra_beat :
  assert property (opens_out_q <= opens_in_q && closes_out_q <= closes_in_q
                   && pass_out_q <= pass_in_q)
  else $error("kz_ts_enc: more OPEN, CLOSE or passed DATA beats out than in");

  a_idle_all_out :
  assert property (power_idle_o |-> opens_out_q == opens_in_q && closes_out_q == closes_in_q
                   && pass_out_q == pass_in_q)
  else
    $error(
        "kz_ts_enc: idle with beats in %0d/%0d/%0d out %0d/%0d/%0d",
        opens_in_q,
        closes_in_q,
        pass_in_q,
        opens_out_q,
        closes_out_q,
        pass_out_q
    );

  a_idle_no_output :
  assert property (power_idle_o |-> !beat_valid_o)
  else $error("kz_ts_enc: idle while a beat is offered");

  a_record_beats :
  assert property (beat_take && in_beat_q.kind == BEAT_DATA && ts_open_q[in_beat_q.stream]
                   |-> in_beat_q.lane_valid == 2'b11 && in_beat_q.lane[1].rec_last
                   == ((in_beat_q.lane[0].rec_first ? 2'd0 : rec_beat_q) == 2'd3))
  else
    $error("kz_ts_enc: time-series record of stream %0d is not four full beats", in_beat_q.stream);

  a_coded_marks :
  assert property (out_fire && beat_o.kind == BEAT_DATA && out_ts_q[beat_o.stream]
                   |-> beat_o.info == '0 && !beat_o.lane[0].is_match && !beat_o.lane[1].is_match
                   && beat_o.lane[0].dist_m1 == '0 && beat_o.lane[1].dist_m1 == '0
                   && beat_o.lane[0].len_m3 == '0 && beat_o.lane[1].len_m3 == '0
                   && (beat_o.lane_valid[1] || beat_o.lane[1] == '0))
  else $error("kz_ts_enc: coded byte with frame or token fields");

  // ==========================================================================
  // TWO-LANE LINK RULES
  // ==========================================================================
  // A record or segment is a run of DATA beats of one stream with nothing
  // between them. Only its last beat may fill lane 0 alone.
  logic                in_inside_q;
  logic                out_inside_q;
  logic [STREAM_W-1:0] in_stream_q;
  logic [STREAM_W-1:0] out_stream_q;
  logic [         3:0] out_seg_bytes_q;  // coded bytes of the segment so far
  logic                in_ends;
  logic                out_ends;
  logic [         3:0] out_seg_bytes;

  assign in_ends = beat_i.lane_valid[1] ? beat_i.lane[1].rec_last : beat_i.lane[0].rec_last;
  assign out_ends = beat_o.lane_valid[1] ? beat_o.lane[1].rec_last : beat_o.lane[0].rec_last;
  assign out_seg_bytes = (beat_o.lane[0].rec_first ? 4'd0 : out_seg_bytes_q)
                       + (beat_o.lane_valid[1] ? 4'd2 : 4'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_inside_q     <= 1'b0;
      out_inside_q    <= 1'b0;
      in_stream_q     <= '0;
      out_stream_q    <= '0;
      out_seg_bytes_q <= '0;
    end else begin
      if (in_fire && beat_i.kind == BEAT_DATA) begin
        in_inside_q <= !in_ends;
        in_stream_q <= beat_i.stream;
      end
      if (out_fire && beat_o.kind == BEAT_DATA) begin
        out_inside_q    <= !out_ends;
        out_stream_q    <= beat_o.stream;
        out_seg_bytes_q <= out_seg_bytes;
      end
    end
  end

  a_in_lanes :
  assert property (in_fire |-> (beat_i.kind == BEAT_DATA) ? beat_i.lane_valid inside {2'b01, 2'b11}
                   : beat_i.lane_valid == 2'b00)
  else $error("kz_ts_enc: input lane_valid %b on a %s beat", beat_i.lane_valid, beat_i.kind.name());

  a_in_marks :
  assert property (in_fire && beat_i.kind == BEAT_DATA
                   |-> beat_i.lane[0].rec_first == !in_inside_q
                   && (beat_i.lane_valid[1] ? !beat_i.lane[1].rec_first && !beat_i.lane[0].rec_last
                       : beat_i.lane[0].rec_last))
  else $error("kz_ts_enc: input beat of stream %0d breaks the record marks", beat_i.stream);

  a_in_record_whole :
  assert property (in_fire && in_inside_q |-> beat_i.kind == BEAT_DATA
                   && beat_i.stream == in_stream_q)
  else $error("kz_ts_enc: input record of stream %0d interrupted", in_stream_q);

  a_out_lanes :
  assert property (out_fire |-> (beat_o.kind == BEAT_DATA) ? beat_o.lane_valid inside {2'b01, 2'b11}
                   : beat_o.lane_valid == 2'b00)
  else
    $error("kz_ts_enc: output lane_valid %b on a %s beat", beat_o.lane_valid, beat_o.kind.name());

  a_out_marks :
  assert property (out_fire && beat_o.kind == BEAT_DATA
                   |-> beat_o.lane[0].rec_first == !out_inside_q
                   && (beat_o.lane_valid[1] ? !beat_o.lane[1].rec_first && !beat_o.lane[0].rec_last
                       : beat_o.lane[0].rec_last))
  else
    $error(
        "kz_ts_enc: output beat of stream %0d breaks the record or segment marks", beat_o.stream
    );

  a_out_record_whole :
  assert property (out_fire && out_inside_q |-> beat_o.kind == BEAT_DATA
                   && beat_o.stream == out_stream_q)
  else $error("kz_ts_enc: output record or segment of stream %0d interrupted", out_stream_q);

  a_segment_length :
  assert property (out_fire && beat_o.kind == BEAT_DATA && out_ts_q[beat_o.stream]
                   |-> out_seg_bytes <= 4'(TS_RECORD_BYTES_MAX))
  else
    $error(
        "kz_ts_enc: segment of stream %0d longer than %0d bytes", beat_o.stream, TS_RECORD_BYTES_MAX
    );

  // ==========================================================================
  // WORKING CONTEXT AND FORWARDING
  // ==========================================================================
  a_code_stage_on_working :
  assert property (x_ts |-> ctx_valid_q && x_stream == ctx_stream_q)
  else $error("kz_ts_enc: a job in the code stage is not of the working stream");

  a_pack_stage_on_working :
  assert property (c_ts |-> ctx_valid_q && c_stream == ctx_stream_q)
  else $error("kz_ts_enc: a job in the packing stage is not of the working stream");

  a_issue_on_working :
  assert property (issue && head_kind == JOB_REC |-> ctx_valid_q && head_stream == ctx_stream_q)
  else $error("kz_ts_enc: record issued without its context");

  a_frame_issue_on_working :
  assert property (issue && (head_kind == JOB_OPEN || head_kind == JOB_CLOSE)
                   |-> swap || ctx_valid_q && head_stream == ctx_stream_q)
  else $error("kz_ts_enc: job issued without its context");

  a_record_after_state :
  assert property (issue && head_kind == JOB_REC |-> !x_ts)
  else $error("kz_ts_enc: record issued before the state of the last job was written");

  // The sums are added in halves, from state taken in an earlier cycle
  a_issue_sums :
  assert property (issue && head_kind == JOB_REC |-> issue_grid == ctx_ref_t + ctx_delta
                   && issue_gap == head_t - ctx_prev_t
                   && (ctx_first || issue_r == head_t - ctx_ref_t - ctx_delta
                       && issue_d == head_v - ctx_prev_v))
  else $error("kz_ts_enc: record issued with sums of a stale head or context");

  a_swap_when_drained :
  assert property (swap |-> !x_ts && !c_ts && pf_full)
  else $error("kz_ts_enc: context swapped while a job still updates it");

  a_prefetch_not_working :
  assert property (pf_full && ctx_valid_q |-> pf_stream != ctx_stream_q)
  else $error("kz_ts_enc: prefetched copy of the working stream %0d", pf_stream);

  a_pending_clean :
  assert property ((ctx_pend_bits & (7'h7F >> ctx_pend_count)) == '0)
  else $error("kz_ts_enc: pending bits set below the count");

  a_open_without_pending :
  assert property (c_fire && c_kind == JOB_OPEN |-> ctx_pend_count == '0)
  else $error("kz_ts_enc: frame of stream %0d opens with pending bits", c_stream);

  // ==========================================================================
  // RESIDUAL HISTORY
  // ==========================================================================
  a_anchor_held_zero :
  assert property (!(ctx_prev_anchor && ctx_prev_r != '0) && !(ctx_prev2_anchor && ctx_prev2_r != '0))
  else $error("kz_ts_enc: re-anchored record held with a nonzero residual");

  a_open_history_clear :
  assert property (ctx_first |-> ctx_prev_r == '0 && ctx_prev2_r == '0 && !ctx_prev_anchor
                   && !ctx_prev2_anchor)
  else $error("kz_ts_enc: residual history carried into a new frame");

  // The ramp re-anchor takes t - prev_t as the period, which is right only
  // because the record before kept the grid.
  a_ramp_interval :
  assert property (x_fire && x_kind == JOB_REC && ramp |-> x_t - ctx_prev_t
                   == ctx_delta + x_r - 32'(signed'(ctx_prev_r)))
  else $error("kz_ts_enc: ramp on stream %0d after a record that did not keep the grid", x_stream);

  // ==========================================================================
  // RESET STATE
  // ==========================================================================
  // In the first cycle after reset nothing is held and no stream has state.
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  a_reset_empty :
  assert property (!started_q |-> !in_valid_q && !ctx_valid_q && !pf_full && !pf_read_q && !x_valid_q
                   && !c_valid_q && rec_beat_q == '0 && ts_open_q == '0 && written_q == '0
                   && ctx_pend_count == '0 && !low_ok_q && power_idle_o)
  else $error("kz_ts_enc: state held across reset");

  // ==========================================================================
  // CONTEXT RAMS
  // ==========================================================================
  a_ram_one_access :
  assert property (!(ram_write && ram_read))
  else $error("kz_ts_enc: context RAMs read and written in one cycle");

  a_ram_read_not_working :
  assert property (ram_read |-> !(ctx_valid_q && ram_read_stream == ctx_stream_q))
  else $error("kz_ts_enc: stale RAM copy of the working stream read");

  // A prefetch reads the job at the queue's head, the record being gathered,
  // a time-series record, OPEN or CLOSE in the input register or at the port,
  // or an announced stream that has no pass-through frame open.
  logic prefetch_known;

  assign prefetch_known = queue_valid && queue_kind != JOB_PASS && ram_read_stream == queue_stream
                       || rec_beat_q != '0 && ram_read_stream == rec_stream_q
                       || in_valid_q && ram_read_stream == in_beat_q.stream
                          && (in_beat_q.kind == BEAT_DATA ? in_beat_q.lane[0].rec_first
                              && ts_open_q[in_beat_q.stream] : in_beat_q.kind == BEAT_OPEN
                              && in_beat_q.info.mode inside {MODE_TS, MODE_TS_LZSS}
                              || in_beat_q.kind == BEAT_CLOSE && ts_open_q[in_beat_q.stream])
                       || beat_valid_i && ram_read_stream == beat_i.stream
                          && (beat_i.kind == BEAT_DATA ? beat_i.lane[0].rec_first
                              && ts_open_q[beat_i.stream] : beat_i.kind == BEAT_OPEN
                              && beat_i.info.mode inside {MODE_TS, MODE_TS_LZSS}
                              || beat_i.kind == BEAT_CLOSE && ts_open_q[beat_i.stream])
                       || announce_i.valid && ram_read_stream == announce_i.stream
                          && !pass_open_q[ram_read_stream];

  a_prefetch_announced :
  assert property (ram_read && !ram_demand |-> prefetch_known)
  else
    $error(
        "kz_ts_enc: prefetch of stream %0d that is neither queued, arriving nor announced",
        ram_read_stream
    );

  a_ram_capture :
  assert property (pf_read_q |-> $past(ram_read))
  else $error("kz_ts_enc: RAM data taken without a read");

  a_ram_write_on_swap :
  assert property (ram_write |-> swap && ctx_valid_q)
  else $error("kz_ts_enc: context written back outside a swap");

endmodule

bind kz_ts_enc kz_ts_enc_chk u_ts_enc_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .beat_i          (beat_i),
    .beat_valid_i    (beat_valid_i),
    .beat_ready_o    (beat_ready_o),
    .beat_o          (beat_o),
    .beat_valid_o    (beat_valid_o),
    .beat_ready_i    (beat_ready_i),
    .power_idle_o    (power_idle_o),
    .in_valid_q      (in_valid_q),
    .in_beat_q       (in_beat_q),
    .beat_take       (beat_take),
    .ts_open_q       (ts_open_q),
    .rec_beat_q      (rec_beat_q),
    .rec_stream_q    (rec_stream_q),
    .queue_valid     (queue_valid),
    .queue_kind      (queue_head.kind),
    .queue_stream    (queue_head.beat.stream),
    .ctx_valid_q     (ctx_valid_q),
    .ctx_stream_q    (ctx_stream_q),
    .ctx_pend_count  (ctx_q.pend_count),
    .ctx_pend_bits   (ctx_q.pend_bits),
    .ctx_ref_t       (ctx_q.ref_t),
    .ctx_delta       (ctx_q.delta),
    .ctx_prev_t      (ctx_q.prev_t),
    .ctx_first       (ctx_q.first),
    .ctx_prev_r      (ctx_q.prev_r),
    .ctx_prev2_r     (ctx_q.prev2_r),
    .ctx_prev_anchor (ctx_q.prev_anchor),
    .ctx_prev2_anchor(ctx_q.prev2_anchor),
    .ctx_prev_v      (ctx_q.prev_v),
    .low_ok_q        (low_ok_q),
    .head_t          (head_q.t),
    .head_v          (head_q.v),
    .issue_r         (x_d.r),
    .issue_d         (x_d.d),
    .issue_gap       (x_d.gap),
    .issue_grid      (x_d.grid),
    .announce_i      (announce_i),
    .pass_open_q     (pass_open_q),
    .ram_demand      (u_ctx.want_demand),
    .issue           (issue),
    .head_kind       (head_q.kind),
    .head_stream     (head_q.beat.stream),
    .x_valid_q       (x_valid_q),
    .x_kind          (x_q.kind),
    .x_stream        (x_q.beat.stream),
    .x_t             (x_q.t),
    .x_r             (x_q.r),
    .x_fire          (x_fire),
    .ramp            (ramp),
    .c_valid_q       (c_valid_q),
    .c_kind          (c_q.kind),
    .c_stream        (c_q.beat.stream),
    .c_fire          (c_fire),
    .swap            (swap),
    .pf_full         (pf_full),
    .pf_stream       (pf_stream),
    .ram_write       (u_ctx.write_back),
    .ram_read        (u_ctx.read),
    .ram_read_stream (u_ctx.read_stream),
    .pf_read_q       (u_ctx.pf_read_q),
    .written_q       (u_ctx.written_q)
);
