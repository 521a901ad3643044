// LZSS match finder: banked window CAM with per-stream history and two window sets.
module kz_cam
  import kz_pkg::*;
  import kz_cam_pkg::*;
#(
    parameter int unsigned BANK_BYTES   = 128,     // 4 for the 16-byte proof instance
    parameter int unsigned STREAM_COUNT = STREAMS  // 1 allowed for the proof instance
) (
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

  localparam int unsigned WINDOW_MAX = BANKS * BANK_BYTES;
  localparam int unsigned INDEX_W = $clog2(WINDOW_MAX);
  localparam int unsigned BANK_INDEX_W = $clog2(BANK_BYTES);
  localparam int unsigned HIST_BYTES = (BANK_BYTES < WORD_BYTES) ? BANK_BYTES : WORD_BYTES;
  localparam int unsigned WORDS = BANK_BYTES / HIST_BYTES;
  localparam int unsigned HIST_WORD_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned CTX_W = (STREAM_COUNT > 1) ? $clog2(STREAM_COUNT) : 1;
  localparam int unsigned SETS = 2;

  // A beat moves into the compare stage only while the queue has room for
  // the tokens of every beat from there to the queue, two each, and for two
  // more that a pending token can leave as literals.
  localparam int unsigned OUT_DEPTH = 24;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OUT_RESERVE = 14;
  localparam int unsigned INFO_DEPTH = 8;  // OPEN and CLOSE beats in flight
  localparam int unsigned INFO_COUNT_W = $clog2(INFO_DEPTH + 1);

  function automatic logic [CTX_W-1:0] ctx_index(input logic [STREAM_W-1:0] stream);
    return (STREAM_COUNT > 1) ? CTX_W'(stream) : '0;
  endfunction

  function automatic logic is_lzss(input kz_mode_e mode);
    return (mode == MODE_LZSS) || (mode == MODE_TS_LZSS);
  endfunction

  function automatic logic [BANKS-1:0] window_banks(input kz_window_e window);
    return BANKS'((1 << (1 << window)) - 1);
  endfunction

  // ==========================================================================
  // INPUT STAGES
  // ==========================================================================
  // The input register looks up the stream context, so that the stage behind
  // it decides from registers. A context that the stage behind updates in the
  // same cycle is forwarded.
  logic         s0_valid_q;
  kz_cam_beat_t s0_beat_q;
  logic         s0_move;
  logic         s0_take;
  logic         s1_valid_q;
  kz_cam_beat_t s1_beat_q;
  kz_cam_ctx_t  s1_ctx;  // context before the beat
  logic         s1_go;
  logic         info_ready;
  kz_cam_beat_t beat_in;

  always_comb begin
    beat_in            = '0;
    beat_in.kind       = beat_i.kind;
    beat_in.stream     = beat_i.stream;
    beat_in.mode       = beat_i.info.mode;
    beat_in.window     = beat_i.info.window;
    beat_in.lane_valid = (beat_i.kind == BEAT_DATA) ? beat_i.lane_valid : '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      beat_in.lane[lane].data      = beat_i.lane[lane].data;
      beat_in.lane[lane].is_match  = beat_i.lane[lane].is_match;
      beat_in.lane[lane].dist_m1   = beat_i.lane[lane].dist_m1;
      beat_in.lane[lane].len_m3    = beat_i.lane[lane].len_m3;
      beat_in.lane[lane].rec_first = beat_i.lane[lane].rec_first;
      beat_in.lane[lane].rec_last  = beat_i.lane[lane].rec_last;
    end
  end

  assign s0_move      = s0_valid_q && (!s1_valid_q || s1_go);
  assign beat_ready_o = (!s0_valid_q || s0_move) && info_ready;
  assign s0_take      = beat_valid_i && beat_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
    end else begin
      if (s0_take || s0_move) begin
        s0_valid_q <= s0_take;
      end
      if (s0_move || s1_go) begin
        s1_valid_q <= s0_move;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_beat_q <= '0;
    end else if (s0_take) begin
      s0_beat_q <= beat_in;
    end
  end

  // The hint is registered, so that no path from another unit reaches the
  // context lookup.
  kz_announce_t announce_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      announce_q <= '0;
    end else begin
      announce_q <= announce_i;
    end
  end

  // ==========================================================================
  // STREAM CONTEXTS
  // ==========================================================================
  kz_cam_ctx_t [STREAM_COUNT-1:0] ctx_q;
  kz_cam_ctx_t                    s0_ctx;
  kz_cam_ctx_t                    s1_ctx_next;
  kz_cam_ctx_t                    announce_ctx;
  logic        [       CTX_W-1:0] s0_index;
  logic        [       CTX_W-1:0] s1_index;
  logic        [       CTX_W-1:0] announce_index;
  logic                           s1_data;
  logic                           s1_lz;
  logic                           s1_new_frame;
  logic                           s1_ctx_write;
  logic        [     INDEX_W-1:0] s1_ring_last;
  logic        [       INDEX_W:0] s1_ring_sum;  // position after the beat, before the wrap
  logic        [     INDEX_W-1:0] s1_ring_wrapped;

  assign s0_index = ctx_index(s0_beat_q.stream);
  assign s1_index = ctx_index(s1_beat_q.stream);
  assign announce_index = ctx_index(announce_q.stream);
  assign announce_ctx = ctx_q[announce_index];
  assign s1_data = s1_valid_q && (s1_beat_q.kind == BEAT_DATA);
  assign s1_lz = s1_data && is_lzss(s1_ctx.mode);
  assign s1_new_frame = (s1_ctx.ring == '0) && !s1_ctx.full;
  assign s1_ring_last = INDEX_W'((BANK_BYTES << s1_ctx.window) - 1);
  assign s1_ring_sum    = (INDEX_W + 1)'(s1_ctx.ring) + (s1_beat_q.lane_valid[1] ? (INDEX_W + 1)'(2) : (INDEX_W + 1)'(1));
  assign s1_ring_wrapped = INDEX_W'(s1_ring_sum - {1'b0, s1_ring_last} - 1'b1);

  always_comb begin
    s1_ctx_next  = s1_ctx;
    s1_ctx_write = 1'b0;
    if (s1_valid_q && (s1_beat_q.kind == BEAT_OPEN)) begin
      s1_ctx_next        = '0;
      s1_ctx_next.mode   = s1_beat_q.mode;
      s1_ctx_next.window = s1_beat_q.window;
      s1_ctx_write       = 1'b1;
    end else if (s1_lz) begin
      s1_ctx_write = 1'b1;
      if (s1_ring_sum > {1'b0, s1_ring_last}) begin
        s1_ctx_next.ring = 9'(s1_ring_wrapped);
        s1_ctx_next.full = 1'b1;
      end else begin
        s1_ctx_next.ring = 9'(s1_ring_sum);
      end
    end
  end

  assign s0_ctx = (s1_go && s1_ctx_write && (s1_index == s0_index)) ? s1_ctx_next : ctx_q[s0_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_beat_q <= '0;
      s1_ctx    <= '0;
    end else if (s0_move) begin
      s1_beat_q <= s0_beat_q;
      s1_ctx    <= s0_ctx;
    end
  end

  for (genvar stream = 0; stream < STREAM_COUNT; stream++) begin : g_ctx
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctx_q[stream] <= '0;
      end else if (s1_go && s1_ctx_write && (s1_index == CTX_W'(stream))) begin
        ctx_q[stream] <= s1_ctx_next;
      end
    end
  end

  // ==========================================================================
  // WINDOW SETS
  // ==========================================================================
  // The active set serves the stream being coded and the shadow set holds or
  // loads another stream's history. A stream's first beat in the compare stage
  // swaps them. A frame at position 0 takes the shadow set without a load.
  logic [       SETS-1:0]               set_valid_q;
  logic [       SETS-1:0][STREAM_W-1:0] set_stream_q;
  logic                                 active_q;
  logic                                 shadow;
  logic                                 active_hit;
  logic                                 shadow_hit;
  logic                                 load_done;
  logic                                 s1_need;
  logic                                 s1_ready;
  logic                                 s1_swap;
  logic                                 credit_ok;
  logic                                 flush_ready;
  logic [OUT_COUNT_W-1:0]               out_count;

  assign shadow     = !active_q;
  assign active_hit = set_valid_q[active_q] && (set_stream_q[active_q] == s1_beat_q.stream);
  assign shadow_hit = set_valid_q[shadow] && (set_stream_q[shadow] == s1_beat_q.stream);
  assign s1_need    = s1_lz && !active_hit;
  assign s1_ready   = !s1_need || (flush_ready && (s1_new_frame || (shadow_hit && load_done)));
  assign credit_ok  = 32'(out_count) + OUT_RESERVE <= OUT_DEPTH;
  assign s1_go      = s1_valid_q && s1_ready && credit_ok;
  assign s1_swap    = s1_go && s1_need;

  // Loads: a missing history is loaded on demand while the byte waits. The
  // announced stream is loaded ahead, and that load is kept until a data
  // beat of its stream passes, because the announce moves on before then.
  logic                                       load_start;
  logic       [STREAM_W-1:0]                  load_stream;
  logic       [   BANKS-1:0]                  load_banks;
  logic                                       demand;
  logic                                       prefetch;
  logic                                       held_q;
  kz_window_e                                 load_window;
  logic       [ INDEX_W-1:0]                  load_ring;
  logic                                       load_full;
  logic                                       announce_lz;
  logic                                       announce_history;
  logic                                       announce_held;
  logic       [   BANKS-1:0]                  load_window_banks;
  logic       [   BANKS-1:0][HIST_WORD_W-1:0] load_last;

  assign announce_lz = is_lzss(announce_ctx.mode);
  assign announce_history = announce_q.valid && announce_lz
                         && ((announce_ctx.ring != '0) || announce_ctx.full);
  assign announce_held = (set_valid_q[active_q] && (set_stream_q[active_q] == announce_q.stream))
                      || (set_valid_q[shadow] && (set_stream_q[shadow] == announce_q.stream));

  assign demand = s1_need && !s1_new_frame && !shadow_hit;
  assign prefetch = !s1_need && !held_q && announce_history && !announce_held;

  // A swap that takes the shadow set for a new frame cancels any load.
  assign load_start = demand || prefetch || (s1_swap && !(shadow_hit && load_done));
  assign load_stream = (demand || s1_swap) ? s1_beat_q.stream : announce_q.stream;
  assign load_window = (demand || s1_swap) ? s1_ctx.window : announce_ctx.window;
  assign load_ring = INDEX_W'((demand || s1_swap) ? s1_ctx.ring : announce_ctx.ring);
  assign load_full = (demand || s1_swap) ? s1_ctx.full : announce_ctx.full;

  assign load_window_banks = window_banks(load_window);

  // A bank loads its words up to the one that holds the frame's last byte.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_load_bank
    logic                   in_window;
    logic                   written;
    logic                   bank_full;
    logic [    INDEX_W-1:0] bank_bytes;
    logic [HIST_WORD_W-1:0] bank_last;

    assign in_window = load_window_banks[bank];
    assign written = load_full || (32'(load_ring) > bank * BANK_BYTES);
    assign bank_full = load_full || (32'(load_ring) >= (bank + 1) * BANK_BYTES);
    assign bank_bytes = load_ring - INDEX_W'(bank * BANK_BYTES);
    assign bank_last = bank_full ? HIST_WORD_W'(WORDS - 1)
                                 : HIST_WORD_W'((bank_bytes - 1'b1) >> $clog2(
        HIST_BYTES
    ));
    assign load_banks[bank] = !s1_swap && in_window && written;
    assign load_last[bank] = bank_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_valid_q  <= '0;
      set_stream_q <= '0;
      active_q     <= 1'b0;
      held_q       <= 1'b0;
    end else begin
      if (load_start) begin
        set_valid_q[shadow]  <= 1'b1;
        set_stream_q[shadow] <= load_stream;
      end
      if (s1_swap) begin
        active_q <= shadow;
      end
      if (prefetch) begin
        held_q <= 1'b1;
      end else if (demand || s1_swap
                   || (s1_go && s1_data && (s1_beat_q.stream == set_stream_q[shadow]))) begin
        held_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // COMPARE STAGE
  // ==========================================================================
  // Lane 0 compares position p and lane 1 position p + 1. Both bytes are
  // written into the window at the end of the stage, at any bank straddle or
  // window wrap.
  logic                          s2_valid_q;
  logic                          s2_lz_q;
  kz_cam_beat_t                  s2_beat_q;
  logic         [   INDEX_W-1:0] s2_ring_q;
  kz_window_e                    s2_window_q;
  logic         [     BANKS-1:0] bank_enable_q;
  logic         [     BANKS-1:0] bank_enable;
  logic         [     BANKS-1:0] lane_load;
  logic                          active_next;
  logic         [WINDOW_MAX-1:0] lane_written;
  logic         [WINDOW_MAX-1:0] lane_here;
  logic         [WINDOW_MAX-1:0] lane_next;
  logic         [   INDEX_W-1:0] s1_ring_next;

  assign active_next = s1_swap ? shadow : active_q;

  assign lane_load   = (s1_go && s1_lz) ? window_banks(s1_ctx.window) : '0;

  // Positions not yet written in this frame never match.
  for (genvar index = 0; index < WINDOW_MAX - 1; index++) begin : g_written
    assign lane_written[index] = s1_ctx.full || (INDEX_W'(index) < INDEX_W'(s1_ctx.ring));
  end
  assign lane_written[WINDOW_MAX-1] = s1_ctx.full;

  // Indices of both bytes, for lane 1's view of lane 0's byte and for the
  // window writes
  assign s1_ring_next = (INDEX_W'(s1_ctx.ring) + 1'b1) & s1_ring_last;

  for (genvar index = 0; index < WINDOW_MAX; index++) begin : g_here
    assign lane_here[index] = INDEX_W'(index) == INDEX_W'(s1_ctx.ring);
    assign lane_next[index] = INDEX_W'(index) == s1_ring_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q    <= 1'b0;
      s2_lz_q       <= 1'b0;
      bank_enable_q <= '0;
    end else begin
      s2_valid_q    <= s1_go;
      s2_lz_q       <= s1_go && s1_lz;
      bank_enable_q <= lane_load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_beat_q   <= '0;
      s2_ring_q   <= '0;
      s2_window_q <= WINDOW_128;
    end else if (s1_go) begin
      s2_beat_q   <= s1_beat_q;
      s2_ring_q   <= INDEX_W'(s1_ctx.ring);
      s2_window_q <= s1_ctx.window;
    end
  end

  assign bank_enable = bank_enable_q;

  // Window indices of both bytes
  logic [INDEX_W-1:0]              s2_last;
  logic [  LANES-1:0][INDEX_W-1:0] s2_index;
  logic [  LANES-1:0]              s2_write;

  assign s2_last     = INDEX_W'((BANK_BYTES << s2_window_q) - 1);
  assign s2_index[0] = s2_ring_q;
  assign s2_index[1] = (s2_ring_q + 1'b1) & s2_last;
  assign s2_write[0] = s2_lz_q;
  assign s2_write[1] = s2_lz_q && s2_beat_q.lane_valid[1];

  // ==========================================================================
  // BANKS AND HISTORY
  // ==========================================================================
  logic [BANKS-1:0][       LANES-1:0][BANK_BYTES-1:0] bank_compare;
  logic [BANKS-1:0][       LANES-1:0]                 bank_ring_wr;
  logic [BANKS-1:0]                                   hist_load_wr;
  logic [BANKS-1:0][ HIST_WORD_W-1:0]                 hist_load_word;
  logic [BANKS-1:0][8*HIST_BYTES-1:0]                 hist_load_data;
  logic                                               hist_idle;
  logic [LANES-1:0][             7:0]                 s1_bytes;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_byte
    assign s1_bytes[lane] = s1_beat_q.lane[lane].data;
  end

  // History words go to the shadow set only.
  logic load_set;

  assign load_set = shadow;

  // Compare clock wake
  // The compare gates open in reset and in the cycle after it, as the unit
  // clocks do. A reset that is already low at power-up gives the compare
  // registers no edge, and the decision stage reads them without a mask.
  logic reset_wake_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_wake_q <= 1'b1;
    end else if (reset_wake_q) begin
      reset_wake_q <= 1'b0;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar lane = 0; lane < LANES; lane++) begin : g_ring_wr
      assign bank_ring_wr[bank][lane] = s2_write[lane]
                                     && (32'(s2_index[lane] >> BANK_INDEX_W) == bank);
    end

    kz_cam_bank #(
        .BANK_BYTES(BANK_BYTES),
        .HIST_BYTES(HIST_BYTES)
    ) u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .lane_load_i    (lane_load[bank]),
        .lane_byte_i    (s1_bytes),
        .lane_set_i     (active_next),
        .lane_written_i (lane_written[bank*BANK_BYTES+:BANK_BYTES]),
        .lane_here_i    (lane_here[bank*BANK_BYTES+:BANK_BYTES]),
        .lane_next_i    (lane_next[bank*BANK_BYTES+:BANK_BYTES]),
        .compare_en_i   (bank_enable[bank]),
        .compare_clear_i(s2_lz_q && !bank_enable[bank]),
        .compare_wake_i (reset_wake_q),
        .compare_o      (bank_compare[bank]),
        .ring_wr_i      (bank_ring_wr[bank]),
        .load_wr_i      (hist_load_wr[bank]),
        .load_set_i     (load_set),
        .load_word_i    (hist_load_word[bank]),
        .load_data_i    (hist_load_data[bank])
    );
  end

  logic [LANES-1:0][7:0] s2_bytes;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_hist_byte
    assign s2_bytes[lane] = s2_beat_q.lane[lane].data;
  end

  kz_cam_hist #(
      .BANK_BYTES  (BANK_BYTES),
      .STREAM_COUNT(STREAM_COUNT)
  ) u_hist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .byte_valid_i (s2_write),
      .byte_stream_i(ctx_index(s2_beat_q.stream)),
      .byte_index_i (s2_index),
      .byte_i       (s2_bytes),
      .open_valid_i (s2_valid_q && (s2_beat_q.kind == BEAT_OPEN)),
      .open_stream_i(ctx_index(s2_beat_q.stream)),
      .flush_i      (s1_swap),
      .flush_ready_o(flush_ready),
      .load_start_i (load_start),
      .load_stream_i(ctx_index(load_stream)),
      .load_banks_i (load_banks),
      .load_last_i  (load_last),
      .load_wr_o    (hist_load_wr),
      .load_word_o  (hist_load_word),
      .load_data_o  (hist_load_data),
      .load_done_o  (load_done),
      .idle_o       (hist_idle)
  );

  // ==========================================================================
  // DECISION STAGE AND PRIORITY ENCODER
  // ==========================================================================
  logic                                       s3_valid_q;
  logic                                       s3_lz_q;
  kz_cam_beat_t                               s3_beat_q;
  logic         [INDEX_W-1:0]                 s3_ring_q;
  kz_window_e                                 s3_window_q;
  logic         [  BANKS-1:0]                 s3_bank_enable_q;
  logic         [  LANES-1:0][WINDOW_MAX-1:0] compare;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q       <= 1'b0;
      s3_lz_q          <= 1'b0;
      s3_bank_enable_q <= '0;
    end else begin
      s3_valid_q       <= s2_valid_q;
      s3_lz_q          <= s2_lz_q;
      s3_bank_enable_q <= bank_enable;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_beat_q   <= '0;
      s3_ring_q   <= '0;
      s3_window_q <= WINDOW_128;
    end else if (s2_valid_q) begin
      s3_beat_q   <= s2_beat_q;
      s3_ring_q   <= s2_ring_q;
      s3_window_q <= s2_window_q;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_compare
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign compare[lane][bank*BANK_BYTES+:BANK_BYTES] = bank_compare[bank][lane];
    end
  end

  kz_cam_tokens_t                              s3_tokens;
  logic                                        pe_load;
  logic                                        pe_choice;
  logic           [ LANES-1:0][WINDOW_MAX-1:0] pe_vector;
  logic           [ LANES-1:0][   INDEX_W-1:0] pe_ptr;
  logic           [DIST_W-1:0]                 dist_m1;
  logic           [ LANES-1:0]                 s3_first;
  logic           [ LANES-1:0]                 s3_last;
  logic           [ LANES-1:0][           7:0] s3_bytes;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_s3_lane
    assign s3_first[lane] = s3_beat_q.lane[lane].rec_first;
    assign s3_last[lane]  = s3_beat_q.lane[lane].rec_last;
    assign s3_bytes[lane] = s3_beat_q.lane[lane].data;
  end

  kz_cam_match #(
      .BANK_BYTES(BANK_BYTES)
  ) u_match (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (s3_lz_q),
      .lane1_valid_i(s3_beat_q.lane_valid[1]),
      .byte_i       (s3_bytes),
      .first_i      (s3_first),
      .last_i       (s3_last),
      .window_i     (s3_window_q),
      .ring_i       (s3_ring_q),
      .bank_en_i    (s3_bank_enable_q),
      .compare_i    (compare),
      .tokens_o     (s3_tokens),
      .pe_load_o    (pe_load),
      .pe_choice_o  (pe_choice),
      .pe_vector_o  (pe_vector),
      .pe_ptr_o     (pe_ptr)
  );

  kz_cam_prio #(
      .BANK_BYTES(BANK_BYTES)
  ) u_prio (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .capture_i(s3_lz_q),
      .bank_en_i(s3_bank_enable_q),
      .load_i   (pe_load),
      .choice_i (pe_choice),
      .vector_i (pe_vector),
      .ptr_i    (pe_ptr),
      .window_i (s3_window_q),
      .dist_m1_o(dist_m1)
  );

  // ==========================================================================
  // TOKEN STAGES
  // ==========================================================================
  kz_cam_stage_t s3_entry;
  logic          s3_entry_valid;
  logic          d1_valid_q;
  kz_cam_stage_t d1_q;
  logic          d2_valid_q;
  kz_cam_stage_t d2_q;
  logic          d3_valid_q;
  kz_cam_stage_t d3_q;

  always_comb begin
    s3_entry        = '0;
    s3_entry.passes = !s3_lz_q;
    s3_entry.beat   = s3_beat_q;
    s3_entry.tokens = s3_tokens;
  end

  assign s3_entry_valid = s3_valid_q && (!s3_lz_q || (s3_tokens.match != '0) || (s3_tokens.lit != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
      d3_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= s3_entry_valid;
      d2_valid_q <= d1_valid_q;
      d3_valid_q <= d2_valid_q;
    end
  end

  // The stage loads with every beat of the decision stage, so that its
  // enable does not wait for the token decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_q <= '0;
    end else if (s3_valid_q) begin
      d1_q <= s3_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2_q <= '0;
    end else if (d1_valid_q) begin
      d2_q <= d1_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d3_q <= '0;
    end else if (d2_valid_q) begin
      d3_q <= d2_q;
    end
  end

  // ==========================================================================
  // OUTPUT QUEUE
  // ==========================================================================
  kz_cam_entry_t  [LANES-1:0] out_head;
  logic           [LANES-1:0] out_head_valid;
  logic                       out_valid;
  logic                       out_info;
  logic                       info_valid;
  kz_frame_info_t             info_head;

  kz_cam_out #(
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (d3_valid_q),
      .entry_i     (d3_q),
      .dist_m1_i   (dist_m1),
      .head_o      (out_head),
      .head_valid_o(out_head_valid),
      .beat_valid_o(out_valid),
      .beat_ready_i(beat_ready_i),
      .count_o     (out_count)
  );

  // ==========================================================================
  // FRAME FACTS
  // ==========================================================================
  // OPEN and CLOSE leave in input order, so their frame facts wait in a queue
  // beside the pipeline and join them at the output.
  assign out_info = out_head[0].kind != BEAT_DATA;

  // An offered OPEN or CLOSE is written into the free entry at the write
  // pointer whether it is taken or not, and only the pointer waits for the
  // handshake. This keeps the input ready off the entries' enables.
  localparam int unsigned INFO_PTR_W = $clog2(INFO_DEPTH);

  kz_frame_info_t                    info_q       [INFO_DEPTH];
  logic           [  INFO_PTR_W-1:0] info_wr_q;
  logic           [  INFO_PTR_W-1:0] info_rd_q;
  logic           [INFO_COUNT_W-1:0] info_count_q;
  logic                              info_offer;
  logic                              info_push;
  logic                              info_pop;

  assign info_offer = beat_valid_i && (beat_i.kind != BEAT_DATA) && info_ready;
  assign info_push  = s0_take && (beat_i.kind != BEAT_DATA);
  assign info_pop   = out_valid && beat_ready_i && out_info;
  assign info_ready = info_count_q != INFO_COUNT_W'(INFO_DEPTH);
  assign info_valid = info_count_q != '0;
  assign info_head  = info_q[info_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_wr_q    <= '0;
      info_rd_q    <= '0;
      info_count_q <= '0;
    end else begin
      if (info_push) begin
        info_wr_q <= info_wr_q + 1'b1;
      end
      if (info_pop) begin
        info_rd_q <= info_rd_q + 1'b1;
      end
      if (info_push != info_pop) begin
        info_count_q <= info_push ? info_count_q + 1'b1 : info_count_q - 1'b1;
      end
    end
  end

  for (genvar entry = 0; entry < INFO_DEPTH; entry++) begin : g_info
    always_ff @(posedge clk_i) begin
      if (info_offer && (info_wr_q == INFO_PTR_W'(entry))) begin
        info_q[entry] <= beat_i.info;
      end
    end
  end

  always_comb begin
    beat_o        = '0;
    beat_o.kind   = out_head[0].kind;
    beat_o.stream = out_head[0].stream;
    if (out_info) begin
      beat_o.info = info_head;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (out_head_valid[lane]) begin
          beat_o.lane_valid[lane]     = 1'b1;
          beat_o.lane[lane].data      = out_head[lane].lane.data;
          beat_o.lane[lane].is_match  = out_head[lane].lane.is_match;
          beat_o.lane[lane].dist_m1   = out_head[lane].lane.dist_m1;
          beat_o.lane[lane].len_m3    = out_head[lane].lane.len_m3;
          beat_o.lane[lane].rec_first = out_head[lane].lane.rec_first;
          beat_o.lane[lane].rec_last  = out_head[lane].lane.rec_last;
        end
      end
    end
  end

  assign beat_valid_o = out_valid;

  assign power_idle_o = !s0_valid_q && !s1_valid_q && !s2_valid_q && !s3_valid_q && !d1_valid_q
                     && !d2_valid_q && !d3_valid_q && (out_count == '0) && hist_idle && !info_valid;

endmodule
