module tb;
  import kz_pkg::*;
  import kz_model_pkg::kz_bytes_t;
  import kz_model_pkg::kz_crc;
  import kz_model_pkg::kz_uints_t;
  import kz_model_pkg::kz_lzss;

  import "DPI-C" function int unsigned kz_zlib_crc32_byte(
    input int unsigned  crc,
    input byte unsigned data
  );

  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned WATCHDOG_CYCLES = 8000000;
  localparam int unsigned QUEUE_BEATS = 600;  // beats generated ahead of the link
  localparam int unsigned PRESSURE_WAIT = 300;  // cycles before a frame is closed for room
  localparam int unsigned TAIL_RESERVE = HDR_BYTES + TAIL_BYTES;
  localparam real RATE_MIN = 0.95;  // data beats per cycle on long runs of one stream
  // The close path ends a close within five beats, so a CLOSE with fewer
  // beats since the last one may wait for it and hold the link. With two
  // bytes a beat, a 4-byte record between two limit closes leaves three.
  localparam int unsigned CLOSE_SPACING = 5;
  localparam int unsigned CHECKED_BYTES = 18;  // header bytes under the header check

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
  logic                             alloc_gate;  // low in cycles the hot tier holds back a page
  logic                             hot_alloc_valid;
  logic                             hot_alloc_ready;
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
      .alloc_valid_i        (hot_alloc_valid),
      .alloc_has_prev_i     (alloc_has_prev),
      .alloc_prev_i         (alloc_prev),
      .alloc_ready_o        (hot_alloc_ready),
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

  assign hot_alloc_valid = alloc_valid && alloc_gate;
  assign alloc_ready     = hot_alloc_ready && alloc_gate;

  // ==========================================================================
  // FRAME MODEL
  // ==========================================================================
  typedef struct {
    bit                is_match;
    logic [7:0]        data;
    logic [DIST_W-1:0] dist_m1;
    logic [LEN_W-1:0]  len_m3;
  } token_t;

  class frame_exp;
    logic         [STREAM_W-1:0] stream;
    logic         [   SEQ_W-1:0] seq;
    kz_mode_e                    mode;
    kz_window_e                  window;
    int unsigned                 raw_len;
    logic         [        31:0] first_ts;
    logic         [        31:0] start_delta;
    byte unsigned                payload     [$];
  endclass

  typedef struct {
    bit               open;
    logic [SEQ_W-1:0] seq;
    kz_mode_e         mode;
    kz_window_e       window;
    int unsigned      limit;
    int unsigned      raw;
    int unsigned      worst;          // worst-case coded bytes, with header and tail
    int unsigned      reserved;
    int unsigned      match_percent;  // chance of a match where one fits
    logic [31:0]      first_ts;
    byte unsigned     payload[$];     // coded bytes of RAW and TS frames
    int unsigned      lanes;          // tokens or bytes sent in the frame
    bit               last_pair;      // the last DATA beat held two lanes
    token_t           tokens[$];      // random tokens of LZSS frames
    kz_bytes_t        data;           // raw bytes of LZSS frames coded by the model
    kz_uints_t        segment_ends;
  } stream_t;

  typedef struct {
    kz_beat_t    beat;
    int unsigned record_starts;  // records whose first beat this is
    bit          flush;          // closes after the last record, left out of the measurement
  } item_t;

  // A lane waiting for the next token of its frame to fill a beat
  typedef struct {
    bit          valid;
    int unsigned stream;
    kz_lane_t    lane;
    int unsigned record_starts;
    int unsigned position;        // token of the frame, for the group count
    bit          lzss;
  } carry_t;

  typedef enum {
    ANNOUNCE_ON,
    ANNOUNCE_OFF,
    ANNOUNCE_NOISE
  } announce_e;

  typedef enum {
    MEASURE_NONE,
    MEASURE_STALLS,  // no stall cycle at all
    MEASURE_RATE     // DATA beats per cycle of at least RATE_MIN
  } measure_e;

  typedef struct {
    string       name;
    int unsigned records;
    int unsigned streams;
    bit          switch_every;         // each record from another stream than the last
    int unsigned limit_min;
    int unsigned limit_max;
    int unsigned len_min;
    int unsigned len_max;
    int unsigned modes;                // bit m allows frames of mode m
    int unsigned match_min;            // percent of token positions with a match
    int unsigned match_max;
    bit          model_tokens;         // LZSS tokens and payloads from the reference model
    int unsigned gap_percent;          // link cycles without a beat
    int unsigned commit_delay_max;     // extra cycles a commit waits, as behind a pin
    int unsigned alloc_block_percent;  // cycles in which the hot tier gives no page
    int unsigned flush_percent;        // closes of other open frames between records
    int unsigned single_percent;       // tokens or bytes sent alone in a beat
    announce_e   announce_mode;
    measure_e    measure;
  } phase_t;

  stream_t         streams            [STREAMS];
  item_t           beat_queue         [      $];
  int unsigned     announce_queue     [      $];
  frame_exp        expected           [      $];
  kz_commit_t      commits            [      $];
  int unsigned     release_expected   [      $];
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
  int unsigned     mode_frames        [      4];
  int unsigned     short_group_frames;
  int unsigned     full_group_frames;
  int unsigned     model_frames;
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
  // LZSS GROUPS
  // ==========================================================================
  // Own packing of a token list, written from the payload format and checked
  // against the reference model's encoder before the run.
  function automatic kz_bytes_t pack_groups(const ref token_t tokens[$]);
    kz_bytes_t   out;
    int unsigned group_start = 0;
    for (int unsigned index = 0; index < tokens.size(); index++) begin
      if (index % 8 == 0) begin
        group_start = out.size();
        out.push_back(8'h00);
      end
      if (tokens[index].is_match) begin
        logic [15:0] code = {2'b00, tokens[index].len_m3, tokens[index].dist_m1};
        out[group_start] |= 8'(1 << (index % 8));
        out.push_back(code[7:0]);
        out.push_back(code[15:8]);
      end else begin
        out.push_back(tokens[index].data);
      end
    end
    return out;
  endfunction

  function automatic void parse_groups(const ref kz_bytes_t payload, ref token_t tokens[$]);
    int unsigned index = 0;
    tokens.delete();
    while (index < payload.size()) begin
      logic [7:0] flags = payload[index];
      index++;
      for (int bit_index = 0; bit_index < 8 && index < payload.size(); bit_index++) begin
        token_t token = '{default: '0};
        if (flags[bit_index]) begin
          logic [15:0] code = {payload[index+1], payload[index]};
          token.is_match = 1'b1;
          token.dist_m1  = code[DIST_W-1:0];
          token.len_m3   = code[DIST_W+:LEN_W];
          index += 2;
        end else begin
          token.data = payload[index];
          index++;
        end
        tokens.push_back(token);
      end
    end
  endfunction

  function automatic int unsigned window_bytes(input kz_window_e window);
    return 128 << window;
  endfunction

  // Encodes random inputs with the model, splits the payload into tokens and
  // packs them again, so the packing function used as the reference agrees
  // with the model's format.
  task automatic check_packing_function(input int unsigned count);
    for (int unsigned run = 0; run < count; run++) begin
      kz_bytes_t   data;
      kz_uints_t   ends;
      kz_bytes_t   payload;
      kz_bytes_t   repacked;
      token_t      tokens                                   [$];
      int unsigned length = $urandom_range(600, 4);
      int unsigned alphabet = $urandom_range(255, 1);
      kz_window_e  window = kz_window_e'($urandom_range(2));
      for (int index = 0; index < length; index++) data.push_back(8'($urandom_range(alphabet)));
      for (
          int unsigned boundary = $urandom_range(40, 4);
          boundary < length;
          boundary += $urandom_range(40, 4)
      ) begin
        ends.push_back(boundary);
      end
      payload = kz_lzss::encode(data, ends, window_bytes(window));
      parse_groups(payload, tokens);
      repacked = pack_groups(tokens);
      checks++;
      if (repacked != payload) begin
        fail($sformatf("packing function disagrees with the model on a %0d-byte input", length));
      end
    end
  endtask

  // ==========================================================================
  // HEADER CHECK REFERENCE
  // ==========================================================================
  task automatic check_header_reference();
    byte unsigned text[$];
    string        digits;
    digits = "123456789";
    for (int index = 0; index < digits.len(); index++) text.push_back(digits[index]);
    expect_equal("CRC-16 of the check string", kz_crc::header16(text, text.size()), 16'h29B1);
  endtask

  // ==========================================================================
  // GENERATOR (CLASSIFIER MODEL)
  // ==========================================================================
  function automatic int unsigned pages_of(input int unsigned bytes);
    return (bytes + PAGE_BYTES - 1) / PAGE_BYTES;
  endfunction

  function automatic bit is_lzss(input kz_mode_e mode);
    return mode == MODE_LZSS || mode == MODE_TS_LZSS;
  endfunction

  function automatic bit is_ts(input kz_mode_e mode);
    return mode == MODE_TS || mode == MODE_TS_LZSS;
  endfunction

  function automatic int unsigned record_worst(input kz_mode_e mode, input int unsigned length);
    unique case (mode)
      MODE_RAW:  return length;
      MODE_LZSS: return length + (length + 7) / 8;
      MODE_TS:   return 9;
      default:   return 11;
    endcase
  endfunction

  function automatic kz_mode_e pick_mode();
    kz_mode_e mode;
    do mode = kz_mode_e'($urandom_range(3)); while (!phase.modes[mode]);
    return mode;
  endfunction

  bit flushing;

  carry_t carry;
  int unsigned last_data_stream;

  // Stimulus counts, so that the run shows which beat shapes it sent
  int unsigned pair_positions[8][2][2];  // pairs by group place of lane 0 and match flags
  int unsigned single_beats;
  int unsigned raw_pairs;
  int unsigned switch_mid_group;
  int unsigned close_after_pair;

  task automatic push_item(input kz_beat_t value, input int unsigned record_starts);
    item_t item;
    item.beat          = value;
    item.record_starts = record_starts;
    item.flush         = flushing;
    beat_queue.push_back(item);
  endtask

  task automatic push_data(input int unsigned stream, input kz_lane_t lanes[2],
                           input bit pair, input int unsigned record_starts,
                           input int unsigned position, input bit lzss);
    kz_beat_t data_beat = '0;
    data_beat.kind    = BEAT_DATA;
    data_beat.stream  = STREAM_W'(stream);
    data_beat.lane[0] = lanes[0];
    data_beat.lane_valid = pair ? 2'b11 : 2'b01;
    if (pair) data_beat.lane[1] = lanes[1];
    if (pair && lzss) pair_positions[position%8][lanes[0].is_match][lanes[1].is_match]++;
    if (pair && !lzss) raw_pairs++;
    if (!pair) single_beats++;
    if (last_data_stream != stream && last_data_stream < STREAMS
        && streams[last_data_stream].open && is_lzss(streams[last_data_stream].mode)
        && streams[last_data_stream].lanes % 8 != 0) begin
      switch_mid_group++;
    end
    last_data_stream          = stream;
    streams[stream].last_pair = pair;
    push_item(data_beat, record_starts);
  endtask

  task automatic flush_carry();
    kz_lane_t lanes[2];
    if (!carry.valid) return;
    lanes[0] = carry.lane;
    lanes[1] = '0;
    carry.valid = 1'b0;
    push_data(carry.stream, lanes, 1'b0, carry.record_starts, carry.position, carry.lzss);
  endtask

  // OPEN and CLOSE beats send a waiting lane first, as it is earlier in order.
  task automatic push_beat(input kz_beat_t value, input bit record_start);
    flush_carry();
    if (value.kind == BEAT_CLOSE && streams[value.stream].last_pair) close_after_pair++;
    push_item(value, int'(record_start));
  endtask

  // Lanes are paired in payload order with the next token of the same frame,
  // which may be of the next record, and a lane is now and then sent alone.
  task automatic push_token(input int unsigned stream, input token_t token, input bit first,
                            input bit last, inout bit record_start);
    kz_lane_t lane = '0;
    kz_lane_t lanes[2];
    bit       lzss = is_lzss(streams[stream].mode);
    lane.data      = token.is_match ? 8'h00 : token.data;
    lane.is_match  = token.is_match;
    lane.dist_m1   = token.dist_m1;
    lane.len_m3    = token.len_m3;
    lane.rec_first = first;
    lane.rec_last  = last;
    if (carry.valid && carry.stream != stream) flush_carry();
    if (carry.valid) begin
      lanes[0]    = carry.lane;
      lanes[1]    = lane;
      carry.valid = 1'b0;
      push_data(stream, lanes, 1'b1, carry.record_starts + int'(record_start), carry.position,
                lzss);
    end else if ($urandom_range(99) < phase.single_percent) begin
      lanes[0] = lane;
      lanes[1] = '0;
      push_data(stream, lanes, 1'b0, int'(record_start), streams[stream].lanes, lzss);
    end else begin
      carry.valid         = 1'b1;
      carry.stream        = stream;
      carry.lane          = lane;
      carry.record_starts = int'(record_start);
      carry.position      = streams[stream].lanes;
      carry.lzss          = lzss;
    end
    streams[stream].lanes++;
    record_start = 1'b0;
  endtask

  // Random tokens over length bytes, none running past the end
  function automatic void random_tokens(input int unsigned length, input int unsigned match_percent,
                                        ref token_t tokens[$]);
    int unsigned left = length;
    tokens.delete();
    while (left != 0) begin
      token_t token = '{default: '0};
      if (left >= MATCH_MIN && $urandom_range(99) < match_percent) begin
        int unsigned span = $urandom_range(left < MATCH_MAX ? left : MATCH_MAX, MATCH_MIN);
        token.is_match = 1'b1;
        token.len_m3   = LEN_W'(span - MATCH_MIN);
        token.dist_m1  = DIST_W'($urandom);
        left -= span;
      end else begin
        token.data = 8'($urandom);
        left--;
      end
      tokens.push_back(token);
    end
  endfunction

  // Record bytes for the model phase: runs copied from earlier in the frame
  // and bytes from a small alphabet, so that matches of every length occur.
  function automatic void model_record(input int unsigned stream, input int unsigned length,
                                       ref byte unsigned bytes[$]);
    kz_bytes_t history = streams[stream].data;
    bytes.delete();
    while (bytes.size() < length) begin
      int unsigned have = history.size() + bytes.size();
      if (have > 0 && $urandom_range(2) != 0) begin
        int unsigned distance = $urandom_range(have < 600 ? have : 600, 1);
        int unsigned run = $urandom_range(40, 1);
        for (int unsigned index = 0; index < run && bytes.size() < length; index++) begin
          int unsigned from = history.size() + bytes.size() - distance;
          bytes.push_back(from < history.size() ? history[from] : bytes[from-history.size()]);
        end
      end else begin
        bytes.push_back(8'($urandom_range(3)));
      end
    end
  endfunction

  task automatic close_frame(input int unsigned stream, input bit record_start);
    kz_beat_t close_beat;
    frame_exp frame = new();
    kz_mode_e mode = streams[stream].mode;
    int unsigned tokens = streams[stream].tokens.size();

    // pad byte of the time-series bits, a segment of its own
    if (is_ts(mode) && $urandom_range(1)) begin
      token_t pad = '{default: '0};
      pad.data = 8'($urandom);
      if (mode == MODE_TS) begin
        streams[stream].payload.push_back(pad.data);
      end else begin
        streams[stream].tokens.push_back(pad);
        tokens++;
      end
      push_token(stream, pad, 1'b1, 1'b1, record_start);
    end

    frame.stream      = STREAM_W'(stream);
    frame.seq         = streams[stream].seq;
    frame.mode        = mode;
    frame.window      = streams[stream].window;
    frame.raw_len     = streams[stream].raw;
    frame.first_ts    = streams[stream].first_ts;
    frame.start_delta = is_ts(mode) ? $urandom : 0;
    if (!is_lzss(mode)) begin
      frame.payload = streams[stream].payload;
    end else if (streams[stream].data.size() != 0) begin
      frame.payload = kz_lzss::encode(streams[stream].data, streams[stream].segment_ends,
                                      window_bytes(streams[stream].window));
      model_frames++;
    end else begin
      frame.payload = pack_groups(streams[stream].tokens);
    end
    expected.push_back(frame);
    release_expected.push_back(streams[stream].reserved - pages_of(HDR_BYTES + frame.payload.size()
                               ));
    mode_frames[mode]++;
    if (streams[stream].raw == streams[stream].limit) limit_frames++;
    if ((HDR_BYTES + frame.payload.size()) % PAGE_BYTES == 0) page_end_frames++;
    if (is_lzss(mode) && streams[stream].data.size() == 0) begin
      if (tokens % 8 != 0) short_group_frames++;
      else full_group_frames++;
    end

    close_beat                  = '0;
    close_beat.kind             = BEAT_CLOSE;
    close_beat.stream           = STREAM_W'(stream);
    close_beat.info.stream      = STREAM_W'(stream);
    close_beat.info.mode        = mode;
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
  task automatic reserve(input int unsigned stream, input int unsigned worst);
    int unsigned need;
    int unsigned waited = 0;

    forever begin
      if (streams[stream].open) begin
        need = pages_of(streams[stream].worst + worst) - pages_of(streams[stream].worst);
      end else begin
        need = pages_of(TAIL_RESERVE + worst);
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
      streams[stream].worst += worst;
      streams[stream].reserved += need;
    end else begin
      streams[stream].worst    = TAIL_RESERVE + worst;
      streams[stream].reserved = need;
    end
  endtask

  function automatic int unsigned pick_length(input int unsigned stream, input kz_mode_e mode);
    int unsigned room;
    int unsigned length = $urandom_range(phase.len_max, phase.len_min);
    if (is_ts(mode)) return RECORD_TS;
    if (!streams[stream].open) return length;
    room = streams[stream].limit - streams[stream].raw;
    // now and then fill the frame to its limit or end it on a page edge
    if ($urandom_range(9) == 0 && room >= phase.len_min && room <= phase.len_max) begin
      return room;
    end
    if (mode == MODE_RAW && $urandom_range(9) == 0) begin
      int unsigned page_edge = PAGE_BYTES - (HDR_BYTES + streams[stream].raw) % PAGE_BYTES;
      if (page_edge >= phase.len_min && page_edge <= phase.len_max) return page_edge;
    end
    return length;
  endfunction

  task automatic generate_record(input int unsigned stream);
    kz_mode_e     mode;
    int unsigned  length;
    int unsigned  coded;
    bit           over;
    bit           record_start;
    byte unsigned bytes        [$];
    token_t       tokens       [$];

    mode   = streams[stream].open ? streams[stream].mode : pick_mode();
    length = pick_length(stream, mode);
    over   = streams[stream].open && streams[stream].raw + length > streams[stream].limit;

    // Coded bytes of a time-series record: none to nine, a few of each
    coded  = $urandom_range(3) == 0 ? $urandom_range(9) : $urandom_range(9, 4);
    if (mode == MODE_RAW) begin
      for (int index = 0; index < length; index++) bytes.push_back(byte'($urandom));
    end else if (mode == MODE_TS) begin
      for (int index = 0; index < coded; index++) bytes.push_back(byte'($urandom));
    end

    // A time-series record that completes no byte sends no beat at all.
    record_start = !(is_ts(mode) && coded == 0 && streams[stream].open && !over);
    if (record_start) announce_queue.push_back(stream);

    if (over) begin
      close_frame(stream, record_start);
      record_start = 1'b0;
    end

    reserve(stream, record_worst(mode, length));

    if (!streams[stream].open) begin
      kz_beat_t open_beat = '0;
      streams[stream].open          = 1'b1;
      streams[stream].mode          = mode;
      streams[stream].window        = kz_window_e'($urandom_range(2));
      streams[stream].limit         = $urandom_range(phase.limit_max, phase.limit_min);
      streams[stream].match_percent = $urandom_range(phase.match_max, phase.match_min);
      if (is_ts(mode)) streams[stream].limit -= streams[stream].limit % RECORD_TS;
      streams[stream].raw      = 0;
      streams[stream].first_ts = $urandom;
      streams[stream].payload.delete();
      streams[stream].tokens.delete();
      streams[stream].segment_ends.delete();
      streams[stream].data.delete();
      streams[stream].lanes     = 0;
      streams[stream].last_pair = 1'b0;
      open_beat.kind        = BEAT_OPEN;
      open_beat.stream      = STREAM_W'(stream);
      open_beat.info.stream = STREAM_W'(stream);
      open_beat.info.mode   = mode;
      open_beat.info.window = streams[stream].window;
      open_beat.info.seq    = streams[stream].seq;
      push_beat(open_beat, record_start);
      record_start = 1'b0;
    end

    unique case (mode)
      MODE_RAW, MODE_TS: begin
        foreach (bytes[index]) begin
          token_t byte_beat = '{default: '0};
          byte_beat.data = bytes[index];
          push_token(stream, byte_beat, index == 0, index == bytes.size() - 1, record_start);
        end
        streams[stream].payload = {streams[stream].payload, bytes};
      end
      MODE_LZSS: begin
        if (phase.model_tokens) begin
          int unsigned start = streams[stream].data.size();
          int unsigned position;
          model_record(stream, length, bytes);
          streams[stream].data = {streams[stream].data, bytes};
          streams[stream].segment_ends.push_back(start + length);
          position = start;
          while (position < start + length) begin
            int unsigned run;
            int unsigned distance;
            token_t      token = '{default: '0};
            kz_lzss::find_match(streams[stream].data, position, start + length, window_bytes(
                                streams[stream].window), run, distance);
            if (run != 0) begin
              token.is_match = 1'b1;
              token.len_m3   = LEN_W'(run - MATCH_MIN);
              token.dist_m1  = DIST_W'(distance - 1);
              position += run;
            end else begin
              token.data = streams[stream].data[position];
              position++;
            end
            tokens.push_back(token);
          end
        end else begin
          random_tokens(length, streams[stream].match_percent, tokens);
        end
      end
      default: begin
        random_tokens(coded, streams[stream].match_percent, tokens);
      end
    endcase
    foreach (tokens[index]) begin
      push_token(stream, tokens[index], index == 0, index == tokens.size() - 1, record_start);
    end
    streams[stream].tokens = {streams[stream].tokens, tokens};
    streams[stream].raw += length;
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
  int unsigned     link_lanes;
  int unsigned     link_stalls;
  int unsigned     link_close_waits;  // stall cycles of a CLOSE soon after another
  int unsigned     beats_since_close;
  bit              stage_close_near;  // the beat that holds the link is such a CLOSE
  bit              stage_close;       // the beat that holds the link is a CLOSE
  int unsigned     link_close_stalls;  // stall cycles behind a CLOSE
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
          repeat (item.record_starts) void'(announce_queue.pop_front());
        end
      end
      alloc_gate = $urandom_range(99) >= phase.alloc_block_percent;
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
        stage_close_near  = beat.kind == BEAT_CLOSE && beats_since_close < CLOSE_SPACING;
        stage_close       = beat.kind == BEAT_CLOSE;
        beats_since_close = beat.kind == BEAT_CLOSE ? 0 : beats_since_close + 1;
        if (beat.kind == BEAT_DATA) begin
          link_data++;
          link_lanes += $countones(beat.lane_valid);
        end
        link_last_cycle = cycle;
        if (!link_started) begin
          link_started     = 1'b1;
          link_first_cycle = cycle;
        end
      end else if (beat_valid) begin
        if (stage_close) link_close_stalls++;
        if (stage_close_near) link_close_waits++;
        else link_stalls++;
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
      expect_equal("entry raw_len", entry.entry.raw_len, frame.raw_len);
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
      expect_equal("mode", header.mode, frame.mode);
      expect_equal("window", header.window, frame.window);
      expect_equal("window pad", header.window_pad, 0);
      expect_equal("seq", header.seq, frame.seq);
      expect_equal("seq pad", header.seq_pad, 0);
      expect_equal("raw_len", header.raw_len, frame.raw_len);
      expect_equal("first_ts", header.first_ts, frame.first_ts);
      expect_equal("start_delta", header.start_delta, frame.start_delta);
      expect_equal("payload_len", header.payload_len, payload_len);
      expect_equal("header check", header.check, kz_crc::header16(image, CHECKED_BYTES));

      // payload and CRC
      want_crc = 0;
      for (int index = 0; index < payload_len; index++) begin
        want_crc = kz_zlib_crc32_byte(want_crc, frame.payload[index]);
      end
      for (int index = 0; index < payload_len; index++) begin
        if (image[HDR_BYTES+index] !== frame.payload[index]) begin
          fail($sformatf(
               "stream %0d seq %0d mode %0d payload byte %0d: got %02h, expected %02h",
               frame.stream,
               frame.seq,
               frame.mode,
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
  // BEAT SHAPES SENT
  // ==========================================================================
  function automatic int unsigned pairs_at(input int unsigned position);
    return pair_positions[position][0][0] + pair_positions[position][0][1]
         + pair_positions[position][1][0] + pair_positions[position][1][1];
  endfunction

  task automatic report_beat_shapes();
    for (int unsigned position = 0; position < 8; position++) begin
      $display(
          "frame_build: token pairs from group place %0d: literal-literal %0d, literal-match %0d, match-literal %0d, match-match %0d",
          position, pair_positions[position][0][0], pair_positions[position][0][1],
          pair_positions[position][1][0], pair_positions[position][1][1]);
    end
    $display(
        "frame_build: one-lane beats %0d, RAW or TS byte pairs %0d, stream switches inside a group %0d, closes after a two-lane beat %0d",
        single_beats, raw_pairs, switch_mid_group, close_after_pair);
  endtask

  // Every place in a group had a pair, and the two places where a pair
  // crosses a group boundary had every mix of literal and match.
  function automatic bit beat_shapes_seen();
    for (int unsigned position = 0; position < 8; position++) begin
      if (pairs_at(position) == 0) return 0;
    end
    for (int unsigned position = 6; position < 8; position++) begin
      for (int first = 0; first < 2; first++) begin
        for (int second = 0; second < 2; second++) begin
          if (pair_positions[position][first][second] == 0) return 0;
        end
      end
    end
    return single_beats != 0 && raw_pairs != 0 && switch_mid_group != 0 && close_after_pair != 0;
  endfunction

  // ==========================================================================
  // PHASES
  // ==========================================================================
  task automatic idle_inputs();
    announce     = '0;
    beat         = '0;
    beat_valid   = 1'b0;
    beat_flush   = 1'b0;
    commit_ready = 1'b0;
    alloc_gate   = 1'b1;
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
      streams[stream].tokens.delete();
      streams[stream].data.delete();
      streams[stream].segment_ends.delete();
    end
    carry            = '{default: 0};
    last_data_stream = STREAMS;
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
    real cycles;
    real rate;
    phase         = setup;
    stream_offset = $urandom_range(STREAMS - 1);
    link_started  = 1'b0;
    link_beats    = 0;
    link_data     = 0;
    link_lanes    = 0;
    link_stalls   = 0;
    link_close_waits = 0;
    beats_since_close = CLOSE_SPACING;
    stage_close_near  = 1'b0;
    stage_close       = 1'b0;
    link_close_stalls = 0;
    run_generator();
    wait_drained();
    expect_equal({setup.name, " used pages after drain"}, used_pages, 0);
    expect_equal({setup.name, " reserved pages after drain"}, resv_count, 0);
    cycles = real'(link_last_cycle - link_first_cycle + 1);
    rate   = real'(link_data) / cycles;
    unique case (setup.measure)
      MEASURE_STALLS: begin
        $display(
            "frame_build %s: %0d data beats (%0d bytes) in %0.0f cycles, %0.4f data beats per cycle, %0d beats, %0d stall cycles, %0d cycles of a CLOSE behind a close",
            setup.name, link_data, link_lanes, cycles, rate, link_beats, link_stalls, link_close_waits);
        expect_equal({setup.name, " stall cycles"}, link_stalls, 0);
      end
      MEASURE_RATE: begin
        $display(
            "frame_build %s: %0d data beats (%0d tokens or bytes) in %0.0f cycles, %0.4f data beats per cycle, %0d stall cycles, %0d of them behind a CLOSE",
            setup.name, link_data, link_lanes, cycles, rate, link_stalls + link_close_waits,
            link_close_stalls);
        expect_equal({setup.name, " stall cycles behind a DATA or OPEN beat"},
                     link_stalls + link_close_waits - link_close_stalls, 0);
        checks++;
        if (!(rate >= RATE_MIN)) begin
          fail($sformatf("%s: %0.4f data beats per cycle, below %0.2f", setup.name, rate, RATE_MIN
               ));
        end
      end
      default: begin
        $display(
            "frame_build %s: %0d data beats in %0.0f cycles, %0.4f data beats per cycle, %0d beats, %0d stall cycles, %0d of them behind a CLOSE",
            setup.name, link_data, cycles, rate, link_beats, link_stalls + link_close_waits,
            link_close_stalls);
      end
    endcase
  endtask

  function automatic phase_t base_phase(input string name);
    phase_t setup = '{
        name: name,
        records: 1000,
        streams: 8,
        switch_every: 0,
        limit_min: 4096,
        limit_max: 4096,
        len_min: RECORD_MIN,
        len_max: RECORD_MAX,
        modes: 1 << MODE_RAW,
        match_min: 0,
        match_max: 0,
        model_tokens: 0,
        gap_percent: 0,
        commit_delay_max: 0,
        alloc_block_percent: 0,
        flush_percent: 0,
        single_percent: 0,
        announce_mode: ANNOUNCE_ON,
        measure: MEASURE_NONE
    };
    return setup;
  endfunction

  // Streams switching at every record with no gaps and no backpressure
  function automatic phase_t switching_phase(input string name, input kz_mode_e mode,
                                             input int unsigned records, input int unsigned count,
                                             input int unsigned limit, input int unsigned len_max);
    phase_t setup = base_phase(name);
    setup.records      = records;
    setup.streams      = count;
    setup.switch_every = count > 1;
    setup.limit_min    = limit;
    setup.limit_max    = limit;
    setup.len_max      = len_max;
    setup.modes        = 1 << mode;
    setup.measure      = mode == MODE_RAW ? MEASURE_STALLS : MEASURE_RATE;
    return setup;
  endfunction

  // Random traffic in the given modes, with gaps, flushes and backpressure
  function automatic phase_t random_phase(
      input string name, input int unsigned modes, input int unsigned records,
      input int unsigned count, input int unsigned match_min, input int unsigned match_max);
    phase_t setup = base_phase(name);
    setup.records             = records;
    setup.streams             = count;
    setup.limit_min           = FRAME_LIMIT_MIN;
    setup.modes               = modes;
    setup.match_min           = match_min;
    setup.match_max           = match_max;
    setup.gap_percent         = 20;
    setup.commit_delay_max    = 60;
    setup.alloc_block_percent = 25;
    setup.flush_percent       = 3;
    setup.single_percent      = 15;
    return setup;
  endfunction

  initial begin
    phase_t setup;
    errors = 0;
    checks = 0;
    cycle  = 0;
    idle_inputs();
    clear_model();
    phase = base_phase("reset");
    rst_n = 1'b0;
    check_packing_function(300);
    check_header_reference();
    repeat (3) @(posedge clk);
    #1ns;
    rst_n = 1'b1;
    start_threads();

    // RAW at full rate
    run_phase(switching_phase("one stream", MODE_RAW, 600, 1, 4096, RECORD_MAX));
    run_phase(switching_phase(
              "8 streams switching every record", MODE_RAW, 1500, 8, 4096, RECORD_MAX));
    run_phase(switching_phase(
              "64 streams switching every record", MODE_RAW, 2000, 64, 256, RECORD_MAX));
    run_phase(switching_phase(
              "16 streams switching every 4-byte record", MODE_RAW, 4000, 16, 1024, RECORD_MIN));

    // LZSS literal runs at full rate
    run_phase(
        switching_phase(
        "LZSS literals, 8 streams switching every record", MODE_LZSS, 1500, 8, 4096, RECORD_MAX));
    run_phase(
        switching_phase(
        "LZSS literals, 64 streams switching every record", MODE_LZSS, 2000, 64, 256, RECORD_MAX));
    run_phase(switching_phase(
              "LZSS literals, 16 streams switching every 4-byte record",
              MODE_LZSS,
              4000,
              16,
              1024,
              RECORD_MIN
              ));

    // one stream at full rate, two lanes a beat
    run_phase(switching_phase("LZSS literals, one stream", MODE_LZSS, 800, 1, 4096, RECORD_MAX));
    setup           = switching_phase("LZSS matches, one stream", MODE_LZSS, 800, 1, 4096, RECORD_MAX);
    setup.match_min = 100;
    setup.match_max = 100;
    run_phase(setup);
    setup           = switching_phase("LZSS mixed, one stream", MODE_LZSS, 800, 1, 4096, RECORD_MAX);
    setup.match_max = 100;
    run_phase(setup);
    run_phase(switching_phase("TS, one stream", MODE_TS, 6000, 1, 4096, RECORD_MAX));
    setup           = switching_phase("TS+LZSS, one stream", MODE_TS_LZSS, 6000, 1, 4096, RECORD_MAX);
    setup.match_max = 100;
    run_phase(setup);

    // Records of one beat, each from another stream than the last, leave the
    // context loader one cycle for a write-back and a read, so they may wait.
    setup           = switching_phase("LZSS records of one or two beats, 16 streams switching every record",
                                      MODE_LZSS, 3000, 16, 1024, 6);
    setup.match_min = 100;
    setup.match_max = 100;
    setup.measure   = MEASURE_NONE;
    run_phase(setup);

    // one-lane beats shift the pairs to every place in a group
    setup                = random_phase("LZSS pairs at every group place", 1 << MODE_LZSS, 1500, 4, 0,
                                        100);
    setup.single_percent = 35;
    run_phase(setup);

    // token mixes
    run_phase(random_phase("LZSS matches", 1 << MODE_LZSS, 1500, 16, 100, 100));
    run_phase(random_phase("LZSS mixed", 1 << MODE_LZSS, 2000, 64, 0, 100));
    setup              = random_phase("LZSS short records", 1 << MODE_LZSS, 3000, 24, 0, 100);
    setup.len_max      = 12;
    setup.switch_every = 1;
    setup.limit_max    = 1024;
    run_phase(setup);
    setup              = random_phase("LZSS from the model", 1 << MODE_LZSS, 600, 12, 0, 0);
    setup.model_tokens = 1;
    setup.len_max      = 128;
    setup.limit_max    = 2048;
    run_phase(setup);
    run_phase(random_phase("TS and TS+LZSS", (1 << MODE_TS) | (1 << MODE_TS_LZSS), 4000, 32, 0, 100
              ));

    // every mode
    run_phase(random_phase("random", 4'b1111, 3000, 64, 0, 100));
    setup = random_phase("random without announce", 4'b1111, 2000, 12, 0, 100);
    setup.announce_mode = ANNOUNCE_OFF;
    run_phase(setup);
    setup                  = random_phase("random with a false announce", 4'b1111, 2000, 6, 0, 100);
    setup.announce_mode    = ANNOUNCE_NOISE;
    setup.limit_max        = 1024;
    setup.len_max          = 64;
    setup.commit_delay_max = 200;
    setup.flush_percent    = 5;
    run_phase(setup);

    expect_equal("frame_committed pulses", committed_pulses, frames_checked);

    // reset in mid-traffic, then a fresh run
    phase = random_phase("random before a reset", 4'b1111, 3000, 64, 0, 100);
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
    run_phase(random_phase("random after a reset", 4'b1111, 3000, 64, 0, 100));

    expect_equal("frame_committed pulses after reset", committed_pulses,
                 frames_checked - reset_frames);
    $display(
        "frame_build: %0d frames (RAW %0d, LZSS %0d, TS %0d, TS+LZSS %0d), %0d payload bytes, %0d at the limit, %0d ending on a page edge, %0d closed for room",
        frames_checked, mode_frames[MODE_RAW], mode_frames[MODE_LZSS], mode_frames[MODE_TS],
        mode_frames[MODE_TS_LZSS], bytes_checked, limit_frames, page_end_frames, pressure_closes);
    $display(
        "frame_build: random-token frames ending on a short group %0d, on a full group %0d, model-coded frames %0d",
        short_group_frames, full_group_frames, model_frames);
    report_beat_shapes();
    if (errors == 0 && frames_checked > 1000 && limit_frames != 0 && page_end_frames != 0
        && mode_frames[MODE_LZSS] != 0 && mode_frames[MODE_TS] != 0 && mode_frames[MODE_TS_LZSS] != 0
        && short_group_frames != 0 && full_group_frames != 0 && model_frames != 0
        && beat_shapes_seen()) begin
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
