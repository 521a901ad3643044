// Time-series encoder: codes the records of TS and TS+LZSS frames into payload bytes and passes other frames.
module kz_ts_enc
  import kz_pkg::*;
  import kz_ts_enc_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  kz_announce_t announce_i,
    input  kz_beat_t     beat_i,
    input  logic         beat_valid_i,
    output logic         beat_ready_o,
    output kz_beat_t     beat_o,
    output logic         beat_valid_o,
    input  logic         beat_ready_i,
    output logic         power_idle_o
);

  localparam int unsigned JOB_DEPTH = 4;  // behind the head register
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned REC_BEATS = RECORD_TS / LANES;
  localparam int unsigned REC_BEAT_W = $clog2(REC_BEATS);
  localparam int unsigned BEAT_BYTES_W = 8 * LANES;
  localparam int unsigned REC_HELD_W = BEAT_BYTES_W * (REC_BEATS - 1);

  // ==========================================================================
  // INPUT REGISTER
  // ==========================================================================
  // The beat is registered before the stream lookup, because the lookup
  // decides the job queue's write enable, whose fan-out left too little
  // slack behind the port's input delay.
  logic     in_valid_q;
  kz_beat_t in_beat_q;
  logic     in_load;
  logic     beat_take;
  logic     job_ready;

  assign beat_ready_o = !in_valid_q || job_ready;
  assign in_load      = beat_valid_i && beat_ready_o;
  assign beat_take    = in_valid_q && job_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (in_load || beat_take) begin
      in_valid_q <= in_load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_beat_q <= '0;
    end else if (in_load) begin
      in_beat_q <= beat_i;
    end
  end

  // ==========================================================================
  // INPUT STAGE
  // ==========================================================================
  // A time-series record arrives as four full beats and is one job once its
  // last beat is in. Every other beat is a job of its own.
  logic       [     STREAMS-1:0] ts_open_q;
  logic       [     STREAMS-1:0] pass_open_q;  // frame open in RAW or LZSS mode
  logic       [  REC_BEAT_W-1:0] rec_beat_q;
  logic       [  REC_HELD_W-1:0] rec_bytes_q;
  logic       [    STREAM_W-1:0] rec_stream_q;
  logic                          beat_ts;
  logic                          beat_rec;
  logic                          beat_rec_end;
  logic       [  REC_BEAT_W-1:0] rec_beat;
  logic       [BEAT_BYTES_W-1:0] beat_bytes;
  logic                          job_push;
  kz_ts_job_t                    job_in;

  always_comb begin
    unique case (in_beat_q.kind)
      BEAT_OPEN: beat_ts = in_beat_q.info.mode == MODE_TS || in_beat_q.info.mode == MODE_TS_LZSS;
      default:   beat_ts = ts_open_q[in_beat_q.stream];
    endcase
  end

  assign beat_rec     = beat_ts && in_beat_q.kind == BEAT_DATA;
  assign beat_rec_end = in_beat_q.lane[LANES-1].rec_last;
  assign rec_beat     = in_beat_q.lane[0].rec_first ? '0 : rec_beat_q;
  assign beat_bytes   = {in_beat_q.lane[1].data, in_beat_q.lane[0].data};
  assign job_push     = beat_take && !(beat_rec && !beat_rec_end);

  always_comb begin
    job_in      = '0;
    job_in.beat = in_beat_q;
    job_in.t    = rec_bytes_q[31:0];
    job_in.v    = {beat_bytes, rec_bytes_q[REC_HELD_W-1:32]};
    if (!beat_ts) begin
      job_in.kind = JOB_PASS;
    end else begin
      unique case (in_beat_q.kind)
        BEAT_OPEN:  job_in.kind = JOB_OPEN;
        BEAT_CLOSE: job_in.kind = JOB_CLOSE;
        default:    job_in.kind = JOB_REC;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_open_q <= '0;
    end else if (beat_take && in_beat_q.kind != BEAT_DATA) begin
      ts_open_q[in_beat_q.stream] <= in_beat_q.kind == BEAT_OPEN && beat_ts;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_open_q <= '0;
    end else if (beat_take && in_beat_q.kind != BEAT_DATA) begin
      pass_open_q[in_beat_q.stream] <= in_beat_q.kind == BEAT_OPEN && !beat_ts;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_beat_q <= '0;
    end else if (beat_take && beat_rec) begin
      rec_beat_q <= beat_rec_end ? '0 : rec_beat + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_stream_q <= '0;
    end else if (beat_take && beat_rec) begin
      rec_stream_q <= in_beat_q.stream;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_bytes_q <= '0;
    end else if (beat_take && beat_rec && !beat_rec_end) begin
      for (int unsigned i = 0; i < REC_BEATS - 1; i++) begin
        if (rec_beat == REC_BEAT_W'(i)) begin
          rec_bytes_q[BEAT_BYTES_W*i+:BEAT_BYTES_W] <= beat_bytes;
        end
      end
    end
  end

  // ==========================================================================
  // JOB QUEUE
  // ==========================================================================
  // The queue's head moves into a register of its own, so the residual
  // subtract starts from flops and not from the queue's read mux.
  logic                                 queue_valid;
  logic                                 queue_pop;
  kz_ts_job_t                           queue_head;
  logic       [$clog2(JOB_DEPTH+1)-1:0] job_count;
  logic                                 head_valid_q;
  logic                                 issue;
  kz_ts_job_t                           head_q;

  kz_fifo #(
      .WIDTH($bits(kz_ts_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_push),
      .in_ready_o (job_ready),
      .in_data_i  (job_in),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (job_count)
  );

  assign queue_pop = queue_valid && (!head_valid_q || issue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (queue_pop || issue) begin
      head_valid_q <= queue_pop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (queue_pop) begin
      head_q <= queue_head;
    end
  end

  // ==========================================================================
  // WORKING CONTEXT
  // ==========================================================================
  // Every job of a time-series frame runs on the working context, which
  // holds one stream. When the next job is of another stream, the context is
  // swapped for the prefetched one as soon as no job in the pipeline still
  // updates it. With no job queued, the record being gathered names the next
  // stream, so the swap is done before its last byte arrives. Jobs of the
  // working stream use the context as it is, so back-to-back records of one
  // stream never touch the RAMs.
  typedef struct packed {
    kz_ts_job_e  kind;
    kz_beat_t    beat;
    logic [31:0] t;
    logic [31:0] v;
    logic [31:0] r;
    logic [31:0] d;
    logic [31:0] gap;     // t - prev_t
    logic [31:0] grid;    // ref + delta
  } x_item_t;

  typedef struct packed {
    kz_ts_job_e            kind;
    kz_beat_t              beat;
    logic [CODE_W-1:0]     code;
    logic [CODE_LEN_W-1:0] len;
  } c_item_t;

  logic                      ctx_valid_q;
  logic       [STREAM_W-1:0] ctx_stream_q;
  kz_ts_ctx_t                ctx_q;
  kz_ts_ctx_t                ctx_d;
  logic                      ctx_en;

  logic                      x_valid_q;
  x_item_t                   x_q;
  logic                      c_valid_q;
  c_item_t                   c_q;
  logic                      x_fire;
  logic                      c_fire;

  logic                      pf_full;
  logic       [STREAM_W-1:0] pf_stream;
  kz_ts_ctx_t                pf_ctx;
  logic                      pf_busy;

  logic                      head_ts;
  logic                      head_hit;
  logic                      x_ts;
  logic                      c_ts;
  logic                      next_valid;
  logic       [STREAM_W-1:0] next_stream;
  logic                      next_working;  // next stream is the working one
  logic                      next_prefetched;
  logic                      swap_want;
  logic                      swap;
  logic                      demand;

  assign head_ts  = head_q.kind != JOB_PASS;
  assign head_hit = ctx_valid_q && ctx_stream_q == head_q.beat.stream;
  assign x_ts     = x_valid_q && x_q.kind != JOB_PASS;
  assign c_ts     = c_valid_q && c_q.kind != JOB_PASS;

  // The stream compares are made for each source before the pick, so that
  // the late queue state only selects and the swap reaches the wide context
  // mux sooner.
  always_comb begin
    if (head_valid_q) begin
      next_valid      = head_ts;
      next_stream     = head_q.beat.stream;
      next_working    = ctx_stream_q == head_q.beat.stream;
      next_prefetched = pf_stream == head_q.beat.stream;
    end else if (queue_valid) begin
      next_valid      = queue_head.kind != JOB_PASS;
      next_stream     = queue_head.beat.stream;
      next_working    = ctx_stream_q == queue_head.beat.stream;
      next_prefetched = pf_stream == queue_head.beat.stream;
    end else begin
      next_valid      = rec_beat_q != '0;
      next_stream     = rec_stream_q;
      next_working    = ctx_stream_q == rec_stream_q;
      next_prefetched = pf_stream == rec_stream_q;
    end
  end

  assign swap_want = next_valid && !(ctx_valid_q && next_working);
  assign swap      = swap_want && pf_full && next_prefetched && !x_ts && !c_ts;
  assign demand    = swap_want && !(pf_full && next_prefetched);

  // The prefetch follows the nearest job of another stream behind the one
  // that is next in line, looking in this order at the queue's head, the
  // record being gathered, the input register, the port and the announce.
  // At four beats a record the announce already names a record two or more
  // behind the working one, and following it alone filled the prefetch
  // register too early. A stream whose open frame is RAW or LZSS needs no
  // context, so its announce is not followed.
  logic         queue_other;
  logic         gather_other;
  logic         arrive_other;
  logic         port_ts;
  logic         port_other;
  kz_announce_t prefetch_next;

  assign queue_other = head_valid_q && queue_valid && queue_head.kind != JOB_PASS
                    && !(ctx_valid_q && ctx_stream_q == queue_head.beat.stream);
  assign gather_other = rec_beat_q != '0 && !(ctx_valid_q && ctx_stream_q == rec_stream_q);
  assign arrive_other = in_valid_q && beat_ts
                     && (in_beat_q.kind != BEAT_DATA || in_beat_q.lane[0].rec_first)
                     && !(ctx_valid_q && ctx_stream_q == in_beat_q.stream);

  always_comb begin
    unique case (beat_i.kind)
      BEAT_OPEN: port_ts = beat_i.info.mode == MODE_TS || beat_i.info.mode == MODE_TS_LZSS;
      BEAT_DATA: port_ts = beat_i.lane[0].rec_first && ts_open_q[beat_i.stream];
      default:   port_ts = ts_open_q[beat_i.stream];
    endcase
  end

  assign port_other = beat_valid_i && port_ts && !(ctx_valid_q && ctx_stream_q == beat_i.stream);

  always_comb begin
    if (queue_other) begin
      prefetch_next.valid  = 1'b1;
      prefetch_next.stream = queue_head.beat.stream;
    end else if (gather_other) begin
      prefetch_next.valid  = 1'b1;
      prefetch_next.stream = rec_stream_q;
    end else if (arrive_other) begin
      prefetch_next.valid  = 1'b1;
      prefetch_next.stream = in_beat_q.stream;
    end else if (port_other) begin
      prefetch_next.valid  = 1'b1;
      prefetch_next.stream = beat_i.stream;
    end else begin
      prefetch_next.valid  = announce_i.valid && !pass_open_q[announce_i.stream];
      prefetch_next.stream = announce_i.stream;
    end
  end

  kz_ts_enc_ctx u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .announce_i     (prefetch_next),
      .work_valid_i   (ctx_valid_q),
      .work_stream_i  (ctx_stream_q),
      .work_ctx_i     (ctx_q),
      .demand_valid_i (demand),
      .demand_stream_i(next_stream),
      .swap_i         (swap),
      .pf_full_o      (pf_full),
      .pf_stream_o    (pf_stream),
      .pf_ctx_o       (pf_ctx),
      .busy_o         (pf_busy)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q  <= 1'b0;
      ctx_stream_q <= '0;
    end else if (swap) begin
      ctx_valid_q  <= 1'b1;
      ctx_stream_q <= next_stream;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
    end else if (ctx_en) begin
      ctx_q <= ctx_d;
    end
  end

  // ==========================================================================
  // LOW HALVES
  // ==========================================================================
  // The four sums of a record are split at bit 16. The low halves are added
  // a cycle ahead, from the queue head as it moves into the head register,
  // and the issue cycle adds only the high halves, so no 32-bit carry chain
  // runs in one cycle. When the state moves under a waiting record, its
  // halves are added again from the head register, in the cycle that a
  // record waits after the record before it anyway.
  //
  // A record that waits for its prefetched context (at the head, or at the
  // queue's head when the head is empty) has its halves added from that
  // context as well. They count once the swap is made, so the record issues
  // in the cycle after its swap and a stream switch costs no cycle. The
  // context is chosen from registers and the late swap only marks the halves
  // good. Both sets of sums are registered and picked in the issue stage,
  // because synthesis moved a select in front of the registers into the
  // adders' inputs.
  logic              low_src_head;  // head register, else the queue's head
  logic              low_src_pf;  // prefetched context, for the next record
  logic              low_pf_head;
  logic              low_pf_queue;
  logic       [15:0] swap_t_in;
  logic       [15:0] swap_v_in;
  logic              low_from_head;  // halves of the waiting record are stale
  logic       [15:0] low_t_in;
  logic       [15:0] low_v_in;
  kz_ts_low_t        low_work;
  kz_ts_low_t        low_swap;
  kz_ts_low_t        low_q;
  kz_ts_low_t        low_pf_q;
  logic              low_use_pf_q;
  kz_ts_low_t        low_chosen;
  logic              low_en;
  logic              low_ok_q;
  logic              low_ok_d;
  logic              state_moved;

  // A record at the head with good halves is replaced only by a pop, and one
  // that waits for a swap takes the prefetched sums, so the source is chosen
  // from registers alone.
  assign low_src_head = head_valid_q && head_q.kind == JOB_REC && !low_ok_q;
  assign low_pf_head = head_q.kind == JOB_REC && !head_hit && pf_stream == head_q.beat.stream;
  assign low_pf_queue = queue_valid && queue_head.kind == JOB_REC
                     && !(ctx_valid_q && ctx_stream_q == queue_head.beat.stream)
                     && pf_stream == queue_head.beat.stream;
  assign low_src_pf = pf_full && (head_valid_q ? low_pf_head : low_pf_queue);
  assign low_from_head = head_valid_q && head_q.kind == JOB_REC && (!low_ok_q || swap);
  assign low_t_in = low_src_head ? head_q.t[15:0] : queue_head.t[15:0];
  assign low_v_in = low_src_head ? head_q.v[15:0] : queue_head.v[15:0];

  assign low_work = low_halves(
      low_t_in,
      low_v_in,
      ctx_q.ref_t[15:0],
      ctx_q.delta[15:0],
      ctx_q.prev_t[15:0],
      ctx_q.prev_v[15:0]
  );
  assign swap_t_in = head_valid_q ? head_q.t[15:0] : queue_head.t[15:0];
  assign swap_v_in = head_valid_q ? head_q.v[15:0] : queue_head.v[15:0];
  assign low_swap = low_halves(
      swap_t_in,
      swap_v_in,
      pf_ctx.ref_t[15:0],
      pf_ctx.delta[15:0],
      pf_ctx.prev_t[15:0],
      pf_ctx.prev_v[15:0]
  );

  // A record at the head cannot issue while its halves are stale or in a
  // swap cycle, so no pop meets a pass from the head register. A swap never
  // meets a state update, because it waits for the code stage to drain. A
  // swap for a record always has the prefetched context chosen.
  assign state_moved = x_fire && x_q.kind == JOB_REC;
  assign low_en = low_from_head || queue_pop;

  always_comb begin
    if (low_src_pf) begin
      low_ok_d = swap;
    end else begin
      low_ok_d = !state_moved && !swap && (low_en || (low_ok_q && head_valid_q && !issue));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_ok_q <= 1'b0;
    end else if (low_ok_d || low_ok_q) begin
      low_ok_q <= low_ok_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q        <= '0;
      low_use_pf_q <= 1'b0;
    end else if (low_en) begin
      low_q        <= low_work;
      low_use_pf_q <= low_src_pf;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_pf_q <= '0;
    end else if (low_en && low_src_pf) begin
      low_pf_q <= low_swap;
    end
  end

  assign low_chosen = low_use_pf_q ? low_pf_q : low_q;

  // ==========================================================================
  // ISSUE AND RESIDUAL STAGE
  // ==========================================================================
  // A record reads the state that the stage after it writes, so it issues
  // only when that stage holds no job of the working stream and its low
  // halves were added from the state as it is. OPEN and CLOSE read the
  // context only in the next stage, so they issue in the cycle of their own
  // swap.
  logic           x_ready;
  logic           issue_ok;
  logic    [15:0] head_sum;
  logic    [15:0] head_carry;
  logic    [15:0] r_high;
  logic    [15:0] d_high;
  logic    [15:0] gap_high;
  logic    [15:0] grid_high;
  x_item_t        x_d;

  always_comb begin
    if (!head_ts) begin
      issue_ok = 1'b1;
    end else if (head_q.kind == JOB_REC) begin
      issue_ok = head_hit && !x_ts && low_ok_q;
    end else begin
      issue_ok = head_hit || swap;
    end
  end

  assign x_ready = !x_valid_q || x_fire;
  assign issue = head_valid_q && x_ready && issue_ok;

  assign head_sum = head_q.t[31:16] ^ ~ctx_q.ref_t[31:16] ^ ~ctx_q.delta[31:16];
  assign head_carry = (head_q.t[30:15] & ~ctx_q.ref_t[30:15]) | (head_q.t[30:15] & ~ctx_q.delta[30:15])
                    | (~ctx_q.ref_t[30:15] & ~ctx_q.delta[30:15]);

  assign r_high = head_sum + head_carry + 16'(low_chosen.r[16]);
  assign d_high = head_q.v[31:16] + ~ctx_q.prev_v[31:16] + 16'(low_chosen.d[16]);
  assign gap_high = head_q.t[31:16] + ~ctx_q.prev_t[31:16] + 16'(low_chosen.gap[16]);
  assign grid_high = ctx_q.ref_t[31:16] + ctx_q.delta[31:16] + 16'(low_chosen.grid[16]);

  // The first record of a frame meets ref = first_ts - delta and prev_v = 0,
  // so its residual is zero and its value difference is the value.
  always_comb begin
    x_d      = '0;
    x_d.kind = head_q.kind;
    x_d.beat = head_q.beat;
    x_d.t    = head_q.t;
    x_d.v    = head_q.v;
    x_d.r    = ctx_q.first ? '0 : {r_high, low_chosen.r[15:0]};
    x_d.d    = ctx_q.first ? head_q.v : {d_high, low_chosen.d[15:0]};
    x_d.gap  = {gap_high, low_chosen.gap[15:0]};
    x_d.grid = {grid_high, low_chosen.grid[15:0]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_q <= 1'b0;
    end else if (issue || x_fire) begin
      x_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_q <= '0;
    end else if (issue) begin
      x_q <= x_d;
    end
  end

  // ==========================================================================
  // CODE STAGE
  // ==========================================================================
  logic                                c_ready;
  kz_ts_res_class_e                    res_class;
  logic             [            31:0] z;
  logic             [VALUE_CODE_W-1:0] value_bits;
  logic             [  CODE_LEN_W-1:0] ts_len;
  logic             [             7:0] ramp_sum;
  logic                                ramp;
  logic                                anchor;
  logic                                grid_kept;
  c_item_t                             c_d;

  assign c_ready    = !c_valid_q || c_fire;
  assign x_fire     = x_valid_q && c_ready;
  assign res_class  = residual_class(x_q.r);
  assign z          = zigzag(x_q.d);
  assign value_bits = value_code(z);

  always_comb begin
    c_d      = '0;
    c_d.kind = x_q.kind;
    c_d.beat = x_q.beat;
    ts_len   = 7'd36;
    unique case (res_class)
      RES_ZERO: begin
        c_d.code = {1'b0, value_bits, 35'b0};
        ts_len   = 7'd1;
      end
      RES_7: begin
        c_d.code = {2'b10, x_q.r[6:0], value_bits, 27'b0};
        ts_len   = 7'd9;
      end
      RES_9: begin
        c_d.code = {3'b110, x_q.r[8:0], value_bits, 24'b0};
        ts_len   = 7'd12;
      end
      RES_12: begin
        c_d.code = {4'b1110, x_q.r[11:0], value_bits, 20'b0};
        ts_len   = 7'd16;
      end
      default: begin
        c_d.code = {4'b1111, x_q.r, value_bits};
        ts_len   = 7'd36;
      end
    endcase
    c_d.len = ts_len + value_len(z);
    if (x_q.kind == JOB_OPEN) begin
      c_d.beat.info.start_delta = ctx_q.delta;
    end else if (x_q.kind == JOB_CLOSE) begin
      c_d.beat.info.start_delta = ctx_q.start_delta;
    end
  end

  // State rule, in the order of the specification
  // A ramp has r + prev2_r = 2 prev_r. Both sides lie in -128 to 126, so an
  // 8-bit sum decides it.
  assign ramp_sum = {x_q.r[6], x_q.r[6:0]} + {ctx_q.prev2_r[6], ctx_q.prev2_r};
  assign ramp = ctx_q.prev_r != '0 && x_q.r[6:0] != ctx_q.prev_r
             && (ctx_q.prev2_r != '0 || ctx_q.prev2_anchor) && ramp_sum == {ctx_q.prev_r, 1'b0};
  assign anchor = res_class != RES_ZERO && (ctx_q.delta == '0 || res_class != RES_7 || ramp);
  assign grid_kept = res_class == RES_7 && !anchor && ctx_q.prev_r != x_q.r[6:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else if (x_fire || c_fire) begin
      c_valid_q <= x_fire;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_q <= '0;
    end else if (x_fire) begin
      c_q <= c_d;
    end
  end

  // ==========================================================================
  // PACKING STAGE
  // ==========================================================================
  // The record's code joins the pending bits. Whole bytes leave as one entry
  // and the bits short of a byte stay in the context.
  logic       [    MERGE_W-1:0] merged;
  logic       [ CODE_LEN_W-1:0] merged_len;
  logic       [SEG_COUNT_W-1:0] merged_bytes;
  logic       [     PEND_W-1:0] rest_bits;
  logic                         pad;
  logic                         out_valid;
  logic                         out_ready;
  kz_ts_out_t                   out_entry;

  assign merged = {ctx_q.pend_bits, CODE_W'(0)} | (MERGE_W'({c_q.code, 7'b0}) >> ctx_q.pend_count);
  assign merged_len = CODE_LEN_W'(ctx_q.pend_count) + c_q.len;
  assign merged_bytes = merged_len[CODE_LEN_W-1:3];
  assign pad = ctx_q.pend_count != '0;

  always_comb begin
    rest_bits = '0;
    for (int unsigned i = 0; i <= SEG_BYTES; i++) begin
      if (merged_bytes == SEG_COUNT_W'(i)) begin
        rest_bits = PEND_W'({merged, 7'b0} >> (MERGE_W - 8 * i));
      end
    end
  end

  always_comb begin
    out_entry      = '0;
    out_entry.beat = c_q.beat;
    unique case (c_q.kind)
      JOB_REC: begin
        out_entry.count = merged_bytes;
        for (int unsigned i = 0; i < SEG_BYTES; i++) begin
          out_entry.bytes[i] = merged[MERGE_W-1-8*i-:8];
        end
      end
      JOB_CLOSE: begin
        out_entry.count    = SEG_COUNT_W'(pad);
        out_entry.bytes[0] = {ctx_q.pend_bits, 1'b0};
        out_entry.has_beat = 1'b1;
      end
      default: begin
        out_entry.has_beat = 1'b1;
      end
    endcase
  end

  // A record that completes no byte still waits for room, which keeps the
  // merge adder out of the pipeline's enables.
  assign out_valid = c_valid_q && (c_q.kind != JOB_REC || merged_bytes != '0);
  assign c_fire    = c_valid_q && out_ready;

  // ==========================================================================
  // CONTEXT UPDATE
  // ==========================================================================
  // The code stage writes the coder state, the packing stage the pending
  // bits. A swap happens only when neither holds a job of the working stream.
  always_comb begin
    ctx_d  = ctx_q;
    ctx_en = 1'b0;
    if (swap) begin
      ctx_d  = pf_ctx;
      ctx_en = 1'b1;
    end else begin
      if (x_fire && x_q.kind == JOB_REC) begin
        ctx_d.ref_t        = grid_kept ? x_q.grid : x_q.t;
        ctx_d.delta        = anchor ? x_q.gap : ctx_q.delta;
        ctx_d.prev_t       = x_q.t;
        ctx_d.prev2_r      = ctx_q.prev_r;
        ctx_d.prev2_anchor = ctx_q.prev_anchor;
        ctx_d.prev_r       = anchor ? '0 : x_q.r[6:0];
        ctx_d.prev_anchor  = anchor;
        ctx_d.prev_v       = x_q.v;
        ctx_d.first        = 1'b0;
        ctx_en             = 1'b1;
      end else if (x_fire && x_q.kind == JOB_OPEN) begin
        ctx_d.start_delta  = ctx_q.delta;
        ctx_d.first        = 1'b1;
        ctx_d.prev_r       = '0;
        ctx_d.prev2_r      = '0;
        ctx_d.prev_anchor  = 1'b0;
        ctx_d.prev2_anchor = 1'b0;
        ctx_en             = 1'b1;
      end
      if (c_fire && c_q.kind == JOB_REC) begin
        ctx_d.pend_bits  = rest_bits;
        ctx_d.pend_count = merged_len[2:0];
        ctx_en           = 1'b1;
      end else if (c_fire && c_q.kind == JOB_CLOSE) begin
        ctx_d.pend_bits  = '0;
        ctx_d.pend_count = '0;
        ctx_en           = 1'b1;
      end
    end
  end

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  logic out_idle;

  kz_ts_enc_out #(
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (out_valid),
      .in_ready_o  (out_ready),
      .in_i        (out_entry),
      .beat_o      (beat_o),
      .beat_valid_o(beat_valid_o),
      .beat_ready_i(beat_ready_i),
      .idle_o      (out_idle)
  );

  // ==========================================================================
  // POWER
  // ==========================================================================
  assign power_idle_o = !in_valid_q && job_count == '0 && !head_valid_q && !x_valid_q && !c_valid_q
                     && out_idle && rec_beat_q == '0 && !pf_busy;

endmodule
