// Unit test of the frame builder with the hot tier, a tier commit responder and a frame model.
module tb;
  import kz_pkg::*;

  import "DPI-C" function int unsigned kz_zlib_crc32_byte(
    input int unsigned  crc,
    input byte unsigned data
  );

  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned WATCHDOG_CYCLES = 3000000;
  localparam int unsigned QUEUE_BEATS = 600;  // beats generated ahead of the link
  localparam int unsigned PRESSURE_WAIT = 300;  // cycles before a frame is closed for room
  localparam int unsigned TAIL_RESERVE = HDR_BYTES + TAIL_BYTES;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // ==========================================================================
  // DUT AND HOT TIER
  // ==========================================================================
  kz_announce_t                     announce;
  kz_beat_t                         beat;
  logic                             beat_valid;
  logic                             beat_ready;
  logic                             alloc_valid;
  logic                             alloc_has_prev;
  logic         [       PAGE_W-1:0] alloc_prev;
  logic                             alloc_ready;
  logic         [       PAGE_W-1:0] alloc_page;
  logic                             wr_valid;
  kz_hot_wr_t                       wr;
  logic                             release_valid;
  logic         [FRAME_PAGES_W-1:0] release_pages;
  logic                             commit_valid;
  kz_commit_t                       commit;
  logic                             commit_ready;
  logic                             power_idle;
  kz_count_t                        count;

  logic                             resv_valid;
  logic         [FRAME_PAGES_W-1:0] resv_pages;
  logic         [ PAGE_COUNT_W-1:0] avail_pages;
  logic         [ PAGE_COUNT_W-1:0] used_pages;
  logic         [ PAGE_COUNT_W-1:0] resv_count;
  logic                             rd_valid;
  kz_hot_rd_t                       rd;
  logic                             rd_ready;
  logic                             rdata_valid;
  logic         [       WORD_W-1:0] rdata;
  logic         [       PAGE_W-1:0] link_page;
  logic         [       PAGE_W-1:0] link_next;
  logic                             free_valid;
  kz_hot_free_t                     free;
  logic                             free_ready;
  logic                             migrate_rd_ready;
  logic                             migrate_rdata_valid;
  logic         [       WORD_W-1:0] migrate_rdata;
  logic         [       PAGE_W-1:0] migrate_link_next;

  kz_frame_build u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .announce_i          (announce),
      .beat_i              (beat),
      .beat_valid_i        (beat_valid),
      .beat_ready_o        (beat_ready),
      .hot_alloc_valid_o   (alloc_valid),
      .hot_alloc_has_prev_o(alloc_has_prev),
      .hot_alloc_prev_o    (alloc_prev),
      .hot_alloc_ready_i   (alloc_ready),
      .hot_alloc_page_i    (alloc_page),
      .hot_wr_valid_o      (wr_valid),
      .hot_wr_o            (wr),
      .hot_release_valid_o (release_valid),
      .hot_release_pages_o (release_pages),
      .tier_commit_valid_o (commit_valid),
      .tier_commit_o       (commit),
      .tier_commit_ready_i (commit_ready),
      .power_idle_o        (power_idle),
      .count_o             (count)
  );

  kz_hot u_hot (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .resv_valid_i         (resv_valid),
      .resv_pages_i         (resv_pages),
      .avail_pages_o        (avail_pages),
      .release_valid_i      (release_valid),
      .release_pages_i      (release_pages),
      .used_pages_o         (used_pages),
      .resv_pages_o         (resv_count),
      .alloc_valid_i        (alloc_valid),
      .alloc_has_prev_i     (alloc_has_prev),
      .alloc_prev_i         (alloc_prev),
      .alloc_ready_o        (alloc_ready),
      .alloc_page_o         (alloc_page),
      .wr_valid_i           (wr_valid),
      .wr_i                 (wr),
      .decomp_rd_valid_i    (rd_valid),
      .decomp_rd_i          (rd),
      .decomp_rd_ready_o    (rd_ready),
      .decomp_rdata_valid_o (rdata_valid),
      .decomp_rdata_o       (rdata),
      .decomp_link_page_i   (link_page),
      .decomp_link_next_o   (link_next),
      .migrate_rd_valid_i   (1'b0),
      .migrate_rd_i         ('0),
      .migrate_rd_ready_o   (migrate_rd_ready),
      .migrate_rdata_valid_o(migrate_rdata_valid),
      .migrate_rdata_o      (migrate_rdata),
      .migrate_link_page_i  ('0),
      .migrate_link_next_o  (migrate_link_next),
      .free_valid_i         (free_valid),
      .free_i               (free),
      .free_ready_o         (free_ready)
  );

  // ==========================================================================
  // FRAME MODEL
  // ==========================================================================
  class frame_exp;
    logic         [STREAM_W-1:0] stream;
    logic         [   SEQ_W-1:0] seq;
    kz_window_e                  window;
    logic         [        31:0] first_ts;
    logic         [        31:0] start_delta;
    byte unsigned                payload     [$];
  endclass

  typedef struct {
    bit               open;
    logic [SEQ_W-1:0] seq;
    kz_window_e       window;
    int unsigned      limit;
    int unsigned      raw;
    int unsigned      worst;       // worst-case coded bytes, with header and tail
    int unsigned      reserved;
    logic [31:0]      first_ts;
    byte unsigned     payload[$];
  } stream_t;

  typedef struct {
    kz_beat_t beat;
    bit       record_start;
    bit       flush;         // closes after the last record, left out of the measurement
  } item_t;

  typedef enum {
    ANNOUNCE_ON,
    ANNOUNCE_OFF,
    ANNOUNCE_NOISE
  } announce_e;

  typedef struct {
    string       name;
    int unsigned records;
    int unsigned streams;
    bit          switch_every;      // each record from another stream than the last
    int unsigned limit_min;
    int unsigned limit_max;
    int unsigned len_min;
    int unsigned len_max;
    int unsigned gap_percent;       // link cycles without a beat
    int unsigned commit_delay_max;  // extra cycles a commit waits, as behind a pin
    int unsigned flush_percent;     // closes of other open frames between records
    announce_e   announce_mode;
    bit          measure;
  } phase_t;

  stream_t         streams          [STREAMS];
  item_t           beat_queue       [      $];
  int unsigned     announce_queue   [      $];
  frame_exp        expected         [      $];
  kz_commit_t      commits          [      $];
  int unsigned     release_expected [      $];
  phase_t          phase;
  int unsigned     stream_offset;

  // ==========================================================================
  // RESULTS
  // ==========================================================================
  int unsigned     errors;
  int unsigned     checks;
  int unsigned     frames_checked;
  int unsigned     bytes_checked;
  int unsigned     limit_frames;
  int unsigned     page_end_frames;
  int unsigned     pressure_closes;
  int unsigned     committed_pulses;
  int unsigned     reset_frames;
  longint unsigned cycle;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic expect_equal(input string what, input longint unsigned got,
                              input longint unsigned want);
    checks++;
    if (got !== want) begin
      fail($sformatf("%s: got %0h, expected %0h", what, got, want));
    end
  endtask

  always @(posedge clk) cycle++;

  // ==========================================================================
  // GENERATOR (CLASSIFIER MODEL)
  // ==========================================================================
  function automatic int unsigned pages_of(input int unsigned bytes);
    return (bytes + PAGE_BYTES - 1) / PAGE_BYTES;
  endfunction

  bit flushing;

  task automatic push_beat(input kz_beat_t value, input bit record_start);
    item_t item;
    item.beat         = value;
    item.record_start = record_start;
    item.flush        = flushing;
    beat_queue.push_back(item);
  endtask

  task automatic close_frame(input int unsigned stream, input bit record_start);
    kz_beat_t close_beat;
    frame_exp frame = new();

    frame.stream      = STREAM_W'(stream);
    frame.seq         = streams[stream].seq;
    frame.window      = streams[stream].window;
    frame.first_ts    = streams[stream].first_ts;
    frame.start_delta = $urandom;
    frame.payload     = streams[stream].payload;
    expected.push_back(frame);
    release_expected.push_back(streams[stream].reserved - pages_of(HDR_BYTES + streams[stream].raw
                               ));
    if (streams[stream].raw == streams[stream].limit) limit_frames++;
    if ((HDR_BYTES + streams[stream].raw) % PAGE_BYTES == 0) page_end_frames++;

    close_beat                  = '0;
    close_beat.kind             = BEAT_CLOSE;
    close_beat.stream           = STREAM_W'(stream);
    close_beat.info.stream      = STREAM_W'(stream);
    close_beat.info.mode        = MODE_RAW;
    close_beat.info.window      = streams[stream].window;
    close_beat.info.seq         = streams[stream].seq;
    close_beat.info.first_ts    = streams[stream].first_ts;
    close_beat.info.start_delta = frame.start_delta;
    close_beat.info.raw_len     = RAW_LEN_W'(streams[stream].raw);
    close_beat.info.resv_pages  = FRAME_PAGES_W'(streams[stream].reserved);
    push_beat(close_beat, record_start);

    streams[stream].open = 1'b0;
    streams[stream].seq++;
  endtask

  // Reservation as the classifier makes it: pages for the worst case of the
  // record, taken only when available. A record that waits long closes other
  // open frames so that their unused pages come back.
  task automatic reserve(input int unsigned stream, input int unsigned length);
    int unsigned need;
    int unsigned waited = 0;

    forever begin
      if (streams[stream].open) begin
        need = pages_of(streams[stream].worst + length) - pages_of(streams[stream].worst);
      end else begin
        need = pages_of(TAIL_RESERVE + length);
      end
      if (need <= avail_pages) break;
      @(negedge clk);
      waited++;
      if (waited % PRESSURE_WAIT == 0) begin
        int unsigned victim = stream;
        int unsigned most = 0;
        for (int unsigned other = 0; other < STREAMS; other++) begin
          if (other != stream && streams[other].open && streams[other].reserved > most) begin
            victim = other;
            most   = streams[other].reserved;
          end
        end
        if (victim != stream || streams[stream].open) begin
          close_frame(victim, 1'b0);
          pressure_closes++;
        end
      end
    end

    // The pulse spans the next rising edge wherever in the cycle it starts.
    if (need != 0) begin
      resv_valid = 1'b1;
      resv_pages = FRAME_PAGES_W'(need);
      @(posedge clk);
      @(negedge clk);
      resv_valid = 1'b0;
      resv_pages = '0;
    end
    if (streams[stream].open) begin
      streams[stream].worst += length;
      streams[stream].reserved += need;
    end else begin
      streams[stream].worst    = TAIL_RESERVE + length;
      streams[stream].reserved = need;
    end
  endtask

  function automatic int unsigned pick_length(input int unsigned stream);
    int unsigned room;
    int unsigned length = $urandom_range(phase.len_max, phase.len_min);
    if (!streams[stream].open) return length;
    room = streams[stream].limit - streams[stream].raw;
    // now and then fill the frame to its limit or end it on a page edge
    if ($urandom_range(9) == 0 && room >= phase.len_min && room <= phase.len_max) begin
      return room;
    end
    if ($urandom_range(9) == 0) begin
      int unsigned page_edge = PAGE_BYTES - (HDR_BYTES + streams[stream].raw) % PAGE_BYTES;
      if (page_edge >= phase.len_min && page_edge <= phase.len_max) return page_edge;
    end
    return length;
  endfunction

  task automatic generate_record(input int unsigned stream);
    int unsigned  length;
    bit           record_start = 1'b1;
    byte unsigned bytes               [$];
    kz_beat_t     data_beat;

    length = pick_length(stream);
    for (int index = 0; index < length; index++) bytes.push_back(byte'($urandom));
    announce_queue.push_back(stream);

    if (streams[stream].open && streams[stream].raw + length > streams[stream].limit) begin
      close_frame(stream, record_start);
      record_start = 1'b0;
    end

    reserve(stream, length);

    if (!streams[stream].open) begin
      kz_beat_t open_beat = '0;
      streams[stream].open     = 1'b1;
      streams[stream].window   = kz_window_e'($urandom_range(2));
      streams[stream].limit    = $urandom_range(phase.limit_max, phase.limit_min);
      streams[stream].raw      = 0;
      streams[stream].first_ts = {bytes[3], bytes[2], bytes[1], bytes[0]};
      streams[stream].payload.delete();
      open_beat.kind        = BEAT_OPEN;
      open_beat.stream      = STREAM_W'(stream);
      open_beat.info.stream = STREAM_W'(stream);
      open_beat.info.mode   = MODE_RAW;
      open_beat.info.window = streams[stream].window;
      open_beat.info.seq    = streams[stream].seq;
      push_beat(open_beat, record_start);
      record_start = 1'b0;
    end

    for (int index = 0; index < length; index++) begin
      data_beat           = '0;
      data_beat.kind      = BEAT_DATA;
      data_beat.stream    = STREAM_W'(stream);
      data_beat.data      = bytes[index];
      data_beat.rec_first = index == 0;
      data_beat.rec_last  = index == length - 1;
      push_beat(data_beat, record_start);
      record_start = 1'b0;
    end
    streams[stream].raw += length;
    streams[stream].payload = {streams[stream].payload, bytes};
  endtask

  task automatic run_generator();
    int unsigned last_stream = STREAMS;
    for (int unsigned record = 0; record < phase.records; record++) begin
      int unsigned stream;
      while (beat_queue.size() > QUEUE_BEATS) @(negedge clk);
      do begin
        stream = (stream_offset + $urandom_range(phase.streams - 1)) % STREAMS;
      end while (phase.switch_every && phase.streams > 1 && stream == last_stream);
      last_stream = stream;
      if ($urandom_range(99) < phase.flush_percent) begin
        int unsigned other = $urandom_range(STREAMS - 1);
        if (other != stream && streams[other].open) close_frame(other, 1'b0);
      end
      generate_record(stream);
    end
    // flush every open frame
    flushing = 1'b1;
    for (int unsigned stream = 0; stream < STREAMS; stream++) begin
      if (streams[stream].open) close_frame(stream, 1'b0);
    end
    flushing = 1'b0;
  endtask

  // ==========================================================================
  // BEAT LINK AND ANNOUNCE
  // ==========================================================================
  longint unsigned link_first_cycle;
  longint unsigned link_last_cycle;
  int unsigned     link_beats;
  int unsigned     link_data;
  int unsigned     link_stalls;
  bit              link_started;

  // A beat is offered at the falling edge and taken at a rising edge with
  // ready high. The announce shows the stream of the next record whose first
  // beat has not been offered yet.
  bit              beat_taken;
  bit              beat_flush;

  always @(posedge clk) beat_taken <= beat_valid && beat_ready;

  task automatic drive_link();
    forever begin
      @(negedge clk);
      if (!rst_n) continue;
      if (beat_taken || !beat_valid) begin
        beat_valid = 1'b0;
        if (beat_queue.size() != 0 && $urandom_range(99) >= phase.gap_percent) begin
          item_t item = beat_queue.pop_front();
          beat       = item.beat;
          beat_flush = item.flush;
          beat_valid = 1'b1;
          if (item.record_start) void'(announce_queue.pop_front());
        end
      end
      unique case (phase.announce_mode)
        ANNOUNCE_ON: begin
          announce.valid  = announce_queue.size() != 0;
          announce.stream = announce_queue.size() != 0 ? STREAM_W'(announce_queue[0]) : '0;
        end
        ANNOUNCE_OFF: begin
          announce = '0;
        end
        default: begin
          announce.valid  = $urandom_range(1);
          announce.stream = STREAM_W'($urandom);
        end
      endcase
    end
  endtask

  task automatic count_link();
    forever begin
      @(posedge clk);
      if (!rst_n || beat_flush) continue;
      if (beat_valid && beat_ready) begin
        link_beats++;
        if (beat.kind == BEAT_DATA) link_data++;
        link_last_cycle = cycle;
        if (!link_started) begin
          link_started     = 1'b1;
          link_first_cycle = cycle;
        end
      end else if (beat_valid) begin
        link_stalls++;
      end
    end
  endtask

  // ==========================================================================
  // TIER COMMIT RESPONDER
  // ==========================================================================
  // The tier takes a commit after a short table access, and now and then
  // much later, as when a read pin holds the entry.
  task automatic respond_commits();
    forever begin
      @(negedge clk);
      commit_ready = 1'b0;
      if (rst_n && commit_valid) begin
        int unsigned delay = $urandom_range(1, 2);
        if (phase.commit_delay_max != 0 && $urandom_range(3) == 0) begin
          delay += $urandom_range(phase.commit_delay_max);
        end
        repeat (delay - 1) @(negedge clk);
        commit_ready = 1'b1;
        @(posedge clk);
        commits.push_back(commit);
      end
    end
  endtask

  task automatic watch_release();
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      if (count.frame_committed) committed_pulses++;
      if (release_valid) begin
        checks++;
        if (release_expected.size() == 0) begin
          fail("release without a commit");
        end else begin
          expect_equal("released pages", release_pages, release_expected.pop_front());
        end
      end
    end
  endtask

  // ==========================================================================
  // SCOREBOARD: READ BACK, CHECK AND FREE
  // ==========================================================================
  task automatic read_word(input logic [PAGE_W-1:0] page, input int unsigned word,
                           output logic [63:0] value);
    @(negedge clk);
    rd_valid = 1'b1;
    rd.page  = page;
    rd.word  = PAGE_WORD_W'(word);
    do @(posedge clk); while (!rd_ready);
    @(negedge clk);
    rd_valid = 1'b0;
    if (!rdata_valid) fail("no read data one cycle after the grant");
    value = rdata;
  endtask

  task automatic next_page(input logic [PAGE_W-1:0] page, output logic [PAGE_W-1:0] next);
    @(negedge clk);
    link_page = page;
    #1ns;
    next = link_next;
  endtask

  bit checking;

  task automatic check_frames();
    forever begin
      kz_commit_t                entry;
      frame_exp                  frame;
      int unsigned               payload_len;
      int unsigned               frame_bytes;
      int unsigned               pages;
      byte unsigned              image       [$];
      logic         [PAGE_W-1:0] page;
      logic         [PAGE_W-1:0] chain_last;
      kz_hdr_t                   header;
      int unsigned               want_crc;

      checking = 1'b0;
      while (commits.size() == 0) @(negedge clk);
      checking = 1'b1;
      entry = commits.pop_front();
      if (expected.size() == 0) begin
        fail("commit without a closed frame");
        continue;
      end
      frame       = expected.pop_front();
      payload_len = frame.payload.size();
      frame_bytes = HDR_BYTES + payload_len;
      pages       = pages_of(frame_bytes);

      // tier entry
      expect_equal("commit idx", entry.idx, frame_idx(frame.stream, frame.seq));
      expect_equal("entry state", entry.entry.state, TIER_HOT);
      expect_equal("entry seq", entry.entry.seq, frame.seq);
      expect_equal("entry raw_len", entry.entry.raw_len, payload_len);
      expect_equal("entry pages", entry.entry.pages, pages);
      expect_equal("entry spare", entry.entry.spare, 0);
      expect_equal("entry loc pad", entry.entry.loc[COLD_BLOCK_W-1:2*PAGE_W], 0);

      // page chain, word by word
      page = entry.entry.loc[PAGE_W-1:0];
      for (int unsigned index = 0; index < pages; index++) begin
        int unsigned words = (frame_bytes - index * PAGE_BYTES + WORD_BYTES - 1) / WORD_BYTES;
        if (words > PAGE_WORDS) words = PAGE_WORDS;
        for (int unsigned word = 0; word < words; word++) begin
          logic [63:0] value;
          read_word(page, word, value);
          for (int lane = 0; lane < WORD_BYTES; lane++) image.push_back(value[8*lane+:8]);
        end
        chain_last = page;
        if (index + 1 < pages) next_page(page, page);
      end
      expect_equal("last page", chain_last, entry.entry.loc[2*PAGE_W-1:PAGE_W]);

      // header
      for (int index = HDR_BYTES - 1; index >= 0; index--) begin
        header = {header, image[index]};
      end
      expect_equal("magic", header.magic, HDR_MAGIC);
      expect_equal("stream", header.stream, frame.stream);
      expect_equal("mode", header.mode, MODE_RAW);
      expect_equal("window", header.window, frame.window);
      expect_equal("window pad", header.window_pad, 0);
      expect_equal("seq", header.seq, frame.seq);
      expect_equal("seq pad", header.seq_pad, 0);
      expect_equal("raw_len", header.raw_len, payload_len);
      expect_equal("first_ts", header.first_ts, frame.first_ts);
      expect_equal("start_delta", header.start_delta, frame.start_delta);
      expect_equal("payload_len", header.payload_len, payload_len);
      expect_equal("reserved", header.reserved, 0);

      // payload and CRC
      want_crc = 0;
      for (int index = 0; index < payload_len; index++) begin
        want_crc = kz_zlib_crc32_byte(want_crc, frame.payload[index]);
      end
      for (int index = 0; index < payload_len; index++) begin
        if (image[HDR_BYTES+index] !== frame.payload[index]) begin
          fail($sformatf(
               "stream %0d seq %0d payload byte %0d: got %02h, expected %02h",
               frame.stream,
               frame.seq,
               index,
               image[HDR_BYTES+index],
               frame.payload[index]
               ));
          break;
        end
      end
      checks++;
      expect_equal("crc", header.crc, want_crc);

      // back to the free list
      @(negedge clk);
      free_valid      = 1'b1;
      free.first_page = entry.entry.loc[PAGE_W-1:0];
      free.last_page  = entry.entry.loc[2*PAGE_W-1:PAGE_W];
      free.pages      = FRAME_PAGES_W'(pages);
      do @(posedge clk); while (!free_ready);
      @(negedge clk);
      free_valid = 1'b0;

      frames_checked++;
      bytes_checked += payload_len;
    end
  endtask

  // ==========================================================================
  // PHASES
  // ==========================================================================
  task automatic idle_inputs();
    announce     = '0;
    beat         = '0;
    beat_valid   = 1'b0;
    beat_flush   = 1'b0;
    commit_ready = 1'b0;
    resv_valid   = 1'b0;
    resv_pages   = '0;
    rd_valid     = 1'b0;
    rd           = '0;
    link_page    = '0;
    free_valid   = 1'b0;
    free         = '0;
  endtask

  task automatic clear_model();
    flushing = 1'b0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      streams[stream].open     = 1'b0;
      streams[stream].seq      = '0;
      streams[stream].raw      = 0;
      streams[stream].worst    = 0;
      streams[stream].reserved = 0;
      streams[stream].payload.delete();
    end
    beat_queue.delete();
    announce_queue.delete();
    expected.delete();
    commits.delete();
    release_expected.delete();
  endtask

  task automatic start_threads();
    fork
      drive_link();
      count_link();
      respond_commits();
      watch_release();
      check_frames();
    join_none
  endtask

  task automatic wait_drained();
    int unsigned waited = 0;
    while (beat_queue.size() != 0 || beat_valid || expected.size() != 0
           || commits.size() != 0 || checking || !power_idle) begin
      @(negedge clk);
      waited++;
      if (waited > 200000) begin
        fail($sformatf(
             "not drained: %0d beats, %0d frames to commit", beat_queue.size(), expected.size()));
        break;
      end
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic run_phase(input phase_t setup);
    phase         = setup;
    stream_offset = $urandom_range(STREAMS - 1);
    link_started  = 1'b0;
    link_beats    = 0;
    link_data     = 0;
    link_stalls   = 0;
    run_generator();
    wait_drained();
    expect_equal({setup.name, " used pages after drain"}, used_pages, 0);
    expect_equal({setup.name, " reserved pages after drain"}, resv_count, 0);
    if (setup.measure) begin
      real cycles = real'(link_last_cycle - link_first_cycle + 1);
      $display(
          "frame_build %s: %0d bytes in %0.0f cycles, %0.4f bytes per cycle, %0d beats, %0d stall cycles",
          setup.name, link_data, cycles, real'(link_data) / cycles, link_beats, link_stalls);
      expect_equal({setup.name, " stall cycles"}, link_stalls, 0);
    end else begin
      $display("frame_build %s: %0d bytes, %0d beats, %0d stall cycles", setup.name, link_data,
               link_beats, link_stalls);
    end
  endtask

  phase_t one_stream = '{
      name: "one stream",
      records: 600,
      streams: 1,
      switch_every: 0,
      limit_min: 4096,
      limit_max: 4096,
      len_min: RECORD_MIN,
      len_max: RECORD_MAX,
      gap_percent: 0,
      commit_delay_max: 0,
      flush_percent: 0,
      announce_mode: ANNOUNCE_ON,
      measure: 1
  };
  phase_t switching = '{
      name: "8 streams switching every record",
      records: 1500,
      streams: 8,
      switch_every: 1,
      limit_min: 4096,
      limit_max: 4096,
      len_min: RECORD_MIN,
      len_max: RECORD_MAX,
      gap_percent: 0,
      commit_delay_max: 0,
      flush_percent: 0,
      announce_mode: ANNOUNCE_ON,
      measure: 1
  };
  phase_t switching_all = '{
      name: "64 streams switching every record",
      records: 2000,
      streams: 64,
      switch_every: 1,
      limit_min: 256,
      limit_max: 256,
      len_min: RECORD_MIN,
      len_max: RECORD_MAX,
      gap_percent: 0,
      commit_delay_max: 0,
      flush_percent: 0,
      announce_mode: ANNOUNCE_ON,
      measure: 1
  };
  phase_t switching_short = '{
      name: "16 streams switching every 4-byte record",
      records: 4000,
      streams: 16,
      switch_every: 1,
      limit_min: 1024,
      limit_max: 1024,
      len_min: RECORD_MIN,
      len_max: RECORD_MIN,
      gap_percent: 0,
      commit_delay_max: 0,
      flush_percent: 0,
      announce_mode: ANNOUNCE_ON,
      measure: 1
  };
  phase_t random_on = '{
      name: "random",
      records: 3000,
      streams: 64,
      switch_every: 0,
      limit_min: 256,
      limit_max: 4096,
      len_min: RECORD_MIN,
      len_max: RECORD_MAX,
      gap_percent: 20,
      commit_delay_max: 60,
      flush_percent: 3,
      announce_mode: ANNOUNCE_ON,
      measure: 0
  };
  phase_t random_off = '{
      name: "random without announce",
      records: 2000,
      streams: 12,
      switch_every: 0,
      limit_min: 256,
      limit_max: 4096,
      len_min: RECORD_MIN,
      len_max: RECORD_MAX,
      gap_percent: 10,
      commit_delay_max: 60,
      flush_percent: 3,
      announce_mode: ANNOUNCE_OFF,
      measure: 0
  };
  phase_t random_noise = '{
      name: "random with a false announce",
      records: 2000,
      streams: 6,
      switch_every: 0,
      limit_min: 256,
      limit_max: 1024,
      len_min: RECORD_MIN,
      len_max: 64,
      gap_percent: 10,
      commit_delay_max: 200,
      flush_percent: 5,
      announce_mode: ANNOUNCE_NOISE,
      measure: 0
  };

  initial begin
    errors = 0;
    checks = 0;
    cycle  = 0;
    idle_inputs();
    clear_model();
    phase = one_stream;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1ns;
    rst_n = 1'b1;
    start_threads();

    run_phase(one_stream);
    run_phase(switching);
    run_phase(switching_all);
    run_phase(switching_short);
    run_phase(random_on);
    run_phase(random_off);
    run_phase(random_noise);

    expect_equal("frame_committed pulses", committed_pulses, frames_checked);

    // reset in mid-traffic, then a fresh run
    fork
      run_generator();
      begin
        repeat ($urandom_range(20000, 5000)) @(posedge clk);
        #($urandom_range(4, 1) * 1ns);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    idle_inputs();
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    clear_model();
    checking         = 1'b0;
    committed_pulses = 0;
    reset_frames     = frames_checked;
    #1ns;
    rst_n = 1'b1;
    start_threads();
    run_phase(random_on);

    expect_equal("frame_committed pulses after reset", committed_pulses,
                 frames_checked - reset_frames);
    $display(
        "frame_build: %0d frames, %0d payload bytes, %0d at the limit, %0d ending on a page edge, %0d closed for room",
        frames_checked, bytes_checked, limit_frames, page_end_frames, pressure_closes);
    if (errors == 0 && frames_checked > 1000 && limit_frames != 0 && page_end_frames != 0) begin
      $display("PASS frame_build: %0d checks", checks);
    end else begin
      $error("FAIL frame_build: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("FAIL frame_build: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
