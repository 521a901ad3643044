// Frame builder: packs encoded beats into hot-tier pages per stream and hands closed frames to the tier.
module kz_frame_build
  import kz_pkg::*;
  import kz_frame_build_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  kz_announce_t                     announce_i,
    // The record marks are not needed, since groups run across records.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kz_beat_t                         beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             beat_valid_i,
    output logic                             beat_ready_o,
    output logic                             hot_alloc_valid_o,
    output logic                             hot_alloc_has_prev_o,
    output logic         [       PAGE_W-1:0] hot_alloc_prev_o,
    input  logic                             hot_alloc_ready_i,
    input  logic         [       PAGE_W-1:0] hot_alloc_page_i,
    output logic                             hot_wr_valid_o,
    output kz_hot_wr_t                       hot_wr_o,
    output logic                             hot_release_valid_o,
    output logic         [FRAME_PAGES_W-1:0] hot_release_pages_o,
    output logic                             tier_commit_valid_o,
    output kz_commit_t                       tier_commit_o,
    input  logic                             tier_commit_ready_i,
    output logic                             power_idle_o,
    output kz_count_t                        count_o
);

  localparam int unsigned SETS = 2;
  localparam int unsigned CTX_RAMS = (CTX_W + WORD_W - 1) / WORD_W;
  localparam int unsigned PARTIAL_BYTES = WORD_BYTES - 1;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  typedef kz_fb_ctx_t ctx_t;

  // ==========================================================================
  // INPUT STAGE
  // ==========================================================================
  typedef struct packed {
    kz_beat_kind_e            kind;
    logic [STREAM_W-1:0]      stream;
    kz_frame_info_t           info;
    logic [LANES-1:0]         lane_valid;
    kz_fb_token_t [LANES-1:0] lane;
  } beat_t;

  logic  beat_valid_q;
  beat_t beat_q;
  logic  beat_go;
  logic  beat_load;

  assign beat_ready_o = !beat_valid_q || beat_go;
  assign beat_load    = beat_valid_i && beat_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (beat_load || beat_go) begin
      beat_valid_q <= beat_load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (beat_load) begin
      beat_q.kind       <= beat_i.kind;
      beat_q.stream     <= beat_i.stream;
      beat_q.info       <= beat_i.info;
      beat_q.lane_valid <= beat_i.lane_valid;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        beat_q.lane[lane].data     <= beat_i.lane[lane].data;
        beat_q.lane[lane].is_match <= beat_i.lane[lane].is_match;
        beat_q.lane[lane].dist_m1  <= beat_i.lane[lane].dist_m1;
        beat_q.lane[lane].len_m3   <= beat_i.lane[lane].len_m3;
      end
    end
  end

  logic beat_open;
  logic beat_data;
  logic beat_close;
  logic beat_step;

  assign beat_open  = beat_q.kind == BEAT_OPEN;
  assign beat_data  = beat_q.kind == BEAT_DATA;
  assign beat_close = beat_q.kind == BEAT_CLOSE;

  // ==========================================================================
  // REGISTER SETS
  // ==========================================================================
  logic [SETS-1:0]               set_valid_q;
  logic [SETS-1:0]               set_dirty_q;
  logic [SETS-1:0]               set_fresh_q;  // prefetched, no beat yet
  logic [SETS-1:0][STREAM_W-1:0] set_stream_q;
  ctx_t [SETS-1:0]               set_ctx_q;
  logic                          recent_q;  // set of the last beat

  logic [SETS-1:0]               beat_hit;
  logic                          beat_hit_any;
  logic                          beat_hit_set;
  logic [SETS-1:0]               announce_hit;
  logic [SETS-1:0]               input_hit;

  for (genvar set = 0; set < SETS; set++) begin : g_hit
    assign beat_hit[set]     = set_valid_q[set] && (set_stream_q[set] == beat_q.stream);
    assign announce_hit[set] = set_valid_q[set] && (set_stream_q[set] == announce_i.stream);
    assign input_hit[set]    = set_valid_q[set] && (set_stream_q[set] == beat_i.stream);
  end

  assign beat_hit_any = beat_valid_q && (beat_hit != '0);
  assign beat_hit_set = beat_hit[1];

  // ==========================================================================
  // CONTEXT LOADER
  // ==========================================================================
  // The loader works on the set that the beat stage does not use. A set that
  // was prefetched for the announced record is kept until its first beat
  // arrives, because the announce moves on before that beat gets here. For
  // the same reason a set that the beat at the input needs is never taken for
  // a prefetch, and a beat at the input whose context is in neither set has
  // it loaded ahead of the announced one. A missing context is always loaded
  // on demand, so the announce is only a hint.
  logic                victim;
  logic                victim_dirty;
  logic                victim_held;
  logic                victim_next;
  logic                input_miss;
  logic                demand;
  logic                prefetch;
  logic                load_want;
  logic                load_read_needed;
  logic [STREAM_W-1:0] load_stream;
  logic                spill;
  logic                writeback;
  logic                load_read;
  logic                load_pending_q;
  logic                load_set_q;
  logic [STREAM_W-1:0] load_stream_q;

  assign victim = beat_hit_any ? !beat_hit_set : !recent_q;
  assign victim_dirty = set_dirty_q[victim];
  assign victim_next = beat_valid_i && (set_stream_q[victim] == beat_i.stream);
  assign victim_held = set_valid_q[victim] && (set_fresh_q[victim] || victim_next);

  assign demand = beat_valid_q && !beat_hit_any;
  assign input_miss = beat_valid_i && (beat_i.kind != BEAT_OPEN) && (input_hit == '0);
  assign prefetch = input_miss || (announce_i.valid && (announce_hit == '0) && !victim_held);

  assign load_want = !load_pending_q && (demand || prefetch);
  assign load_read_needed = demand ? !beat_open : 1'b1;
  assign load_stream = demand ? beat_q.stream : input_miss ? beat_i.stream : announce_i.stream;
  assign load_read = load_want && load_read_needed && !writeback;
  assign spill = victim_dirty && (load_read || (load_want && !load_read_needed));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_pending_q <= 1'b0;
    end else if (load_read || load_pending_q) begin
      load_pending_q <= load_read;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_set_q    <= 1'b0;
      load_stream_q <= '0;
    end else if (load_read) begin
      load_set_q    <= victim;
      load_stream_q <= load_stream;
    end
  end

  // ==========================================================================
  // SPILL REGISTER
  // ==========================================================================
  // A dirty victim is copied here in the cycle that its set starts to load,
  // and written to the RAMs in the next cycle, which every read yields to.
  // The read of a stream then never passes its own write-back, and a set is
  // reloaded in one cycle. Two-beat records of streams that switch at every
  // record need one read and one write every two cycles.
  logic                spill_valid_q;
  logic [STREAM_W-1:0] spill_stream_q;
  ctx_t                spill_ctx_q;
  ctx_t                ctx_victim;

  assign writeback = spill_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_valid_q <= 1'b0;
    end else if (spill || spill_valid_q) begin
      spill_valid_q <= spill;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_stream_q <= '0;
      spill_ctx_q    <= '0;
    end else if (spill) begin
      spill_stream_q <= set_stream_q[victim];
      spill_ctx_q    <= ctx_victim;
    end
  end

  // ==========================================================================
  // CONTEXT RAMS
  // ==========================================================================
  logic                                   ctx_ram_cs;
  logic [       STREAM_W-1:0]             ctx_ram_addr;
  logic [       CTX_RAMS-1:0][WORD_W-1:0] ctx_ram_wdata;
  logic [       CTX_RAMS-1:0][WORD_W-1:0] ctx_ram_rdata;
  // The context fills the RAMs but for spare bits at the top.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CTX_RAMS*WORD_W-1:0]             ctx_ram_flat;
  /* verilator lint_on UNUSEDSIGNAL */
  ctx_t                                   ctx_loaded;

  logic [           SETS-1:0][      31:0] set_crc_q;
  logic [           SETS-1:0][      31:0] set_crc;

  always_comb begin
    ctx_victim     = set_ctx_q[victim];
    ctx_victim.crc = set_crc[victim];
  end

  assign ctx_ram_cs    = writeback || load_read;
  assign ctx_ram_addr  = writeback ? spill_stream_q : load_stream;
  assign ctx_ram_wdata = (CTX_RAMS * WORD_W)'(spill_ctx_q);
  assign ctx_ram_flat  = ctx_ram_rdata;
  assign ctx_loaded    = ctx_t'(ctx_ram_flat[CTX_W-1:0]);

  for (genvar ram = 0; ram < CTX_RAMS; ram++) begin : g_ctx_ram
    kz_ram_1p #(
        .DEPTH(STREAMS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .cs_i   (ctx_ram_cs),
        .we_i   (writeback),
        .addr_i (ctx_ram_addr),
        .wdata_i(ctx_ram_wdata[ram]),
        .wmask_i('1),
        .rdata_o(ctx_ram_rdata[ram])
    );
  end

  // ==========================================================================
  // BEAT STAGE
  // ==========================================================================
  logic       target;
  logic       ctx_ok;
  ctx_t       ctx_cur;
  ctx_t       ctx_open;
  logic       need_alloc;
  logic       alloc_ok;
  logic       close_ok;
  logic       close_ready;
  logic       close_drain;
  logic       close_go;
  logic       beat_word;

  logic       pack_alloc;
  ctx_t       pack_ctx;
  logic       pack_word_valid;
  kz_hot_wr_t pack_word;

  // An OPEN needs no old context and takes over the free set at once. A dirty
  // set is spilled in the same cycle, because the OPEN is a demand. With a
  // load in flight to the set, the beat wins and the load data is dropped.
  assign target = beat_hit_any ? beat_hit_set : victim;
  assign ctx_ok = beat_hit_any || beat_open;

  // Only DATA and CLOSE read the context, and they always hit, so the hit
  // alone selects it. The select comes from a register that holds the hit of
  // the beat in the stage, to keep the stream compare off the packer's path.
  logic hit_set_q;

  assign ctx_cur = set_ctx_q[hit_set_q];

  kz_frame_build_pack u_pack (
      .ctx_i       (ctx_cur),
      .data_i      (beat_data),
      .close_i     (beat_close),
      .pair_i      (beat_q.lane_valid[1]),
      .lane_i      (beat_q.lane),
      .alloc_page_i(hot_alloc_page_i),
      .ctx_o       (pack_ctx),
      .alloc_o     (pack_alloc),
      .word_valid_o(pack_word_valid),
      .word_o      (pack_word)
  );

  // A CLOSE first writes out the whole words left in the buffer, one a cycle,
  // and stays in the stage meanwhile. Only the last step, with fewer than
  // eight bytes left, goes to the close path.
  assign close_drain = beat_close && pack_word_valid;
  assign need_alloc = beat_open || pack_alloc;
  assign alloc_ok = !need_alloc || hot_alloc_ready_i;
  assign close_ok = !beat_close || close_drain || close_ready;
  assign beat_step = beat_valid_q && ctx_ok && alloc_ok && close_ok;
  assign beat_go = beat_step && !close_drain;
  assign close_go = beat_valid_q && beat_close && beat_hit_any && !close_drain && alloc_ok;
  assign beat_word = beat_step && pack_word_valid;

  assign hot_alloc_valid_o = beat_valid_q && ctx_ok && close_ok && need_alloc;
  assign hot_alloc_has_prev_o = !beat_open;
  assign hot_alloc_prev_o = beat_open ? '0 : ctx_cur.cur_page;

  always_comb begin
    ctx_open            = '0;
    ctx_open.lzss       = beat_q.info.mode[0];
    ctx_open.crc        = CRC_INIT;
    ctx_open.wpos       = WPOS_W'(HDR_WORDS);
    ctx_open.cur_page   = hot_alloc_page_i;
    ctx_open.first_page = hot_alloc_page_i;
  end

  // ==========================================================================
  // CRC OF WRITTEN WORDS
  // ==========================================================================
  // A payload word enters the CRC of its set in the cycle after it leaves the
  // packer, from the write register, so that the CRC network does not follow
  // the packer in one cycle. Until then the set owes that word, and every
  // reader of the set's CRC (the set itself, the write-back and the close)
  // takes the updated value.
  logic                  wr_valid_q;
  kz_hot_wr_t            wr_q;
  logic                  crc_owed_q;
  logic                  crc_set_q;
  logic       [SETS-1:0] crc_owed;
  logic       [    31:0] crc_updated;

  kz_crc32_d64 u_crc (
      .crc_i (set_crc_q[crc_set_q]),
      .data_i(wr_q.data),
      .crc_o (crc_updated)
  );

  for (genvar set = 0; set < SETS; set++) begin : g_crc
    assign crc_owed[set] = crc_owed_q && (crc_set_q == 1'(set));
    assign set_crc[set]  = crc_owed[set] ? crc_updated : set_crc_q[set];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_owed_q <= 1'b0;
    end else if (beat_word || crc_owed_q) begin
      crc_owed_q <= beat_word;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_set_q <= 1'b0;
    end else if (beat_word) begin
      crc_set_q <= target;
    end
  end

  // ==========================================================================
  // SET UPDATE
  // ==========================================================================
  for (genvar set = 0; set < SETS; set++) begin : g_set
    logic beat_claim;
    logic beat_write;
    logic load_write;
    logic evict;
    logic clean;
    logic flags_en;
    logic stream_en;
    logic valid_d;
    logic dirty_d;
    logic fresh_d;
    logic [STREAM_W-1:0] stream_d;

    // The beat that will write the set selects its next context, and the
    // step only enables it, because the step comes late from the packer. A
    // load that lands under an OPEN waiting for its page is dropped, since
    // the OPEN takes the set anyway.
    assign beat_claim = beat_valid_q && ctx_ok && (target == 1'(set));
    assign beat_write = beat_step && (target == 1'(set));
    assign load_write = load_pending_q && (load_set_q == 1'(set)) && !beat_claim;
    assign evict      = load_read && (victim == 1'(set));
    assign clean      = spill && (victim == 1'(set));
    assign flags_en   = beat_write || load_write || evict || clean;
    assign stream_en  = beat_write || load_write;
    assign stream_d   = beat_write ? beat_q.stream : load_stream_q;


    always_comb begin
      valid_d = set_valid_q[set] && !evict;
      dirty_d = 1'b0;
      fresh_d = set_fresh_q[set] && !evict;
      if (beat_write) begin
        valid_d = 1'b1;
        dirty_d = !(beat_close && !close_drain);
        fresh_d = 1'b0;
      end else if (load_write) begin
        valid_d = 1'b1;
        fresh_d = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        set_valid_q[set] <= 1'b0;
        set_dirty_q[set] <= 1'b0;
        set_fresh_q[set] <= 1'b0;
      end else if (flags_en) begin
        set_valid_q[set] <= valid_d;
        set_dirty_q[set] <= dirty_d;
        set_fresh_q[set] <= fresh_d;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        set_stream_q[set] <= '0;
      end else if (stream_en) begin
        set_stream_q[set] <= stream_d;
      end
    end

    // The CRC sits in a register of its own, because a set that owes a word
    // updates only its CRC. The context field of that name stays zero.
    logic        ctx_en;
    logic        crc_en;
    ctx_t        ctx_d;
    logic [31:0] crc_d;

    assign ctx_en = (beat_write && !(beat_close && !close_drain)) || load_write;
    assign crc_en = ctx_en || crc_owed[set];

    always_comb begin
      ctx_d     = beat_claim ? (beat_open ? ctx_open : pack_ctx) : ctx_loaded;
      ctx_d.crc = '0;
      crc_d     = set_crc[set];
      if (beat_write && beat_open) begin
        crc_d = CRC_INIT;
      end else if (load_write) begin
        crc_d = ctx_loaded.crc;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        set_ctx_q[set] <= '0;
      end else if (ctx_en) begin
        set_ctx_q[set] <= ctx_d;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        set_crc_q[set] <= '0;
      end else if (crc_en) begin
        set_crc_q[set] <= crc_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_q <= 1'b0;
    end else if (beat_step) begin
      recent_q <= target;
    end
  end

  // ==========================================================================
  // HIT OF THE NEXT BEAT
  // ==========================================================================
  // Set 1 is compared as it will be in the next cycle, once for a new beat and
  // once for the beat that stays, and beat_load picks one at the end. A new
  // beat follows a step of the old one into its target set, if there was an
  // old one. A beat that stays keeps its own set, and only a load can change
  // set 1 under it. Neither case waits for the packer.
  logic                load_lands;
  logic                after_go_write;
  logic                after_go_load;
  logic                after_go_valid;
  logic [STREAM_W-1:0] after_go_stream;
  logic                staying_valid;
  logic [STREAM_W-1:0] staying_stream;
  logic                hit_set_en;
  logic                hit_set_d;

  assign load_lands = load_pending_q && load_set_q;
  assign after_go_write = beat_valid_q && target;
  assign after_go_load = load_lands && !after_go_write;
  assign after_go_valid  = after_go_write || after_go_load
                        || (set_valid_q[1] && !(load_read && victim));
  assign after_go_stream = after_go_write ? beat_q.stream
                         : after_go_load ? load_stream_q : set_stream_q[1];

  assign staying_valid = load_lands || (set_valid_q[1] && !(load_read && victim));
  assign staying_stream = load_lands ? load_stream_q : set_stream_q[1];

  assign hit_set_en = beat_load || load_pending_q || load_read;
  assign hit_set_d       = beat_load ? after_go_valid && (after_go_stream == beat_i.stream)
                         : staying_valid && (staying_stream == beat_q.stream);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_set_q <= 1'b0;
    end else if (hit_set_en) begin
      hit_set_q <= hit_set_d;
    end
  end

  // ==========================================================================
  // CLOSE PATH
  // ==========================================================================
  logic       word_end_held;
  logic       close_wr_valid;
  logic       close_wr_ready;
  kz_hot_wr_t close_wr;
  logic       close_idle;
  logic       close_committed;

  // The close path yields the port to every beat that ends a word, even one
  // that stalls, so that its grant does not wait for the beat stage.
  assign word_end_held  = beat_valid_q && beat_hit_any && pack_word_valid;
  assign close_wr_ready = !word_end_held;

  kz_frame_build_close #(
      .POS_W(POS_W)
  ) u_close (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .close_valid_i      (close_go),
      .close_ready_o      (close_ready),
      .close_info_i       (beat_q.info),
      .close_first_page_i (ctx_cur.first_page),
      .close_last_page_i  (pack_ctx.cur_page),
      .close_pos_i        ({pack_ctx.wpos, pack_ctx.fill[BYTE_W-1:0]}),
      .close_crc_i        (set_crc[hit_set_q]),
      .close_partial_i    (pack_ctx.bytes[PARTIAL_BYTES-1:0]),
      .wr_valid_o         (close_wr_valid),
      .wr_ready_i         (close_wr_ready),
      .wr_o               (close_wr),
      .tier_commit_valid_o(tier_commit_valid_o),
      .tier_commit_o      (tier_commit_o),
      .tier_commit_ready_i(tier_commit_ready_i),
      .release_valid_o    (hot_release_valid_o),
      .release_pages_o    (hot_release_pages_o),
      .committed_o        (close_committed),
      .idle_o             (close_idle)
  );

  // ==========================================================================
  // PAGE WRITE PORT
  // ==========================================================================
  // Payload words win the port and the close path takes the cycles left free.
  // Writes leave through a register, so the last header write of a frame
  // reaches its page in the cycle that the commit is first offered.
  //
  // The packer's word and the close path's write are registered apart, each
  // on an early enable, and a flag of the source picks one after the
  // registers. The step of the beat comes late from the packer, and as the
  // select of one write register it reached a hundred flops. Between writes
  // the port then shows a word that is not written, which every reader
  // ignores without the valid.
  logic       wr_valid_d;
  logic       wr_close_q;  // the write in the register came from the close path
  kz_hot_wr_t wr_pack_q;
  kz_hot_wr_t wr_close_word_q;

  assign wr_valid_d = beat_word || (close_wr_valid && close_wr_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else if (wr_valid_d || wr_valid_q) begin
      wr_valid_q <= wr_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_close_q <= 1'b0;
    end else if (wr_valid_d) begin
      wr_close_q <= !beat_word;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_pack_q <= '0;
    end else if (beat_valid_q) begin
      wr_pack_q <= pack_word;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_close_word_q <= '0;
    end else if (close_wr_valid) begin
      wr_close_word_q <= close_wr;
    end
  end

  assign wr_q           = wr_close_q ? wr_close_word_q : wr_pack_q;

  assign hot_wr_valid_o = wr_valid_q;
  assign hot_wr_o       = wr_q;

  // ==========================================================================
  // STATUS
  // ==========================================================================
  always_comb begin
    count_o                 = '0;
    count_o.frame_committed = close_committed;
  end

  assign power_idle_o = !beat_valid_q && !load_pending_q && !spill_valid_q && !wr_valid_q
                      && close_idle;

endmodule
