module cam_env #(
    parameter int unsigned BANK_BYTES = 128,
    parameter int unsigned STREAM_COUNT = kz_pkg::STREAMS,
    parameter bit SMALL = 1'b0  // proof-sized instance
) (
    output logic        done_o,
    output int unsigned errors_o
);
  import kz_pkg::*;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned BANKS = 4;
  localparam int unsigned QUEUE_BEATS = 1500;  // beats generated ahead of the link
  localparam int unsigned STALL_CYCLES = 20000;  // no output while tokens are due
  localparam int unsigned IDLE_CYCLES = 100;  // drained to power_idle_o
  localparam int unsigned ERRORS_MAX = 100_000;
  localparam int unsigned CASE_MESSAGES = 6;  // errors printed per case or phase
  localparam real RATE_TARGET = 1.9;  // LZSS input bytes per cycle at window 512
  localparam real BANK_SHARE_TARGET = 0.25;  // comparators enabled at window 128
  localparam int unsigned RATE_RECORD = 80;  // record length of the rate runs
  localparam int unsigned HOLD_CYCLES = 3000;  // output held low in the full-queue case
  localparam int unsigned TRIES = 50;  // candidate records drawn for one directed step
  localparam string NAME = SMALL ? "cam_small" : "cam";

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // ==========================================================================
  // DEVICE UNDER TEST
  // ==========================================================================
  kz_announce_t announce;
  kz_beat_t     in_beat;
  logic         in_valid;
  logic         in_ready;
  kz_beat_t     out_beat;
  logic         out_valid;
  logic         out_ready;
  logic         power_idle;

  kz_cam #(
      .BANK_BYTES  (BANK_BYTES),
      .STREAM_COUNT(STREAM_COUNT)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .announce_i  (announce),
      .beat_i      (in_beat),
      .beat_valid_i(in_valid),
      .beat_ready_o(in_ready),
      .beat_o      (out_beat),
      .beat_valid_o(out_valid),
      .beat_ready_i(out_ready),
      .power_idle_o(power_idle)
  );

  int unsigned choice_failures;

  if (SMALL) begin : g_choice
    kz_cam_choice_chk #(
        .BANK_BYTES(BANK_BYTES),
        .HISTORY   (1024),
        .SYMBOL_W  (8)
    ) u_choice_chk (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .beat_i      (in_beat),
        .beat_valid_i(in_valid),
        .beat_ready_o(in_ready),
        .beat_o      (out_beat),
        .beat_valid_o(out_valid),
        .beat_ready_i(out_ready),
        .failures_o  (choice_failures)
    );
  end else begin : g_no_choice
    assign choice_failures = 0;
  end

  // Output handshake
  out_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else fail("beat_valid_o fell before the beat was taken");
  idle_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n) power_idle |-> !out_valid)
  else fail("power_idle_o high with a beat on the output");

  // ==========================================================================
  // MODEL TYPES
  // ==========================================================================
  typedef enum int {
    CONTENT_RANDOM,
    CONTENT_TEXT,
    CONTENT_RUN,
    CONTENT_PERIOD,
    CONTENT_DISTANCE,
    CONTENT_TIES,
    CONTENT_KINDS
  } content_e;

  typedef enum int {
    ANNOUNCE_ON,
    ANNOUNCE_OFF,
    ANNOUNCE_NOISE
  } announce_e;

  // Reference token
  typedef struct {
    int unsigned position;
    int unsigned length;    // 1 for a literal
    int unsigned distance;  // 0 for a literal
    int unsigned ties;      // farther distances of the same length
    int unsigned run;       // longest equal run at any distance, also below 3
  } token_t;

  class frame_c;
    int unsigned      stream;
    kz_mode_e         mode;
    kz_window_e       window;
    logic [SEQ_W-1:0] seq;
    int unsigned      window_bytes;
    byte unsigned     bytes         [$];  // coded input of the match finder
    byte unsigned     decoded       [$];  // rebuilt from the tokens seen
    int unsigned      copy_distance;  // source distance of the record being copied, 0 for none
  endclass

  // Expected output: a record's tokens, or one beat passed as it came
  class item_c;
    bit          is_record;
    kz_beat_t    beat;
    frame_c      frame;
    int unsigned start;
    int unsigned length;
    token_t      tokens    [$];
    int unsigned next;
  endclass

  typedef struct {
    bit               open;
    frame_c           frame;
    int unsigned      raw;
    int unsigned      limit;
    logic [SEQ_W-1:0] seq;
    logic [31:0]      timestamp;
    logic [31:0]      first_ts;
    logic [31:0]      start_delta;
  } stream_t;

  typedef struct {
    string       name;
    int unsigned records;
    int unsigned streams;
    bit          switch_every;  // each record from another stream than the last
    int unsigned run_max;  // records of one stream in a row, at most
    logic [3:0]  modes;  // bit per mode code
    logic [2:0]  windows;  // bit per window code
    int unsigned limit_min;
    int unsigned limit_max;
    int unsigned len_min;
    int unsigned len_max;
    bit          text_only;
    int unsigned gap_percent;  // input cycles without a beat
    int unsigned stall_percent;  // output cycles without ready
    int unsigned stretch_max;  // output ready in stretches of up to this many cycles, 0 for off
    int unsigned flush_percent;  // early closes of other open frames
    announce_e   announce_mode;
    bit          measure_rate;
    bit          window_128_only;
  } phase_t;

  stream_t         streams       [STREAM_COUNT];
  kz_beat_t        beat_queue    [$];
  int unsigned     record_streams[$];  // records whose first beat is not taken yet
  item_c           expected      [$];
  phase_t          phase;

  // ==========================================================================
  // RESULTS
  // ==========================================================================
  int unsigned     errors;
  int unsigned     tokens_checked;
  int unsigned     matches_checked;
  int unsigned     match_length_max;
  int unsigned     matches_at_window;
  int unsigned     ties_seen;
  int unsigned     cuts_seen;  // matches cut at a record or segment end
  int unsigned     frames_checked;
  int unsigned     pass_checked;
  int unsigned     records_sent;
  int unsigned     cases_run;
  int unsigned     resets;
  longint unsigned cycle;
  int unsigned     reach         [string];  // stimulus features, from the reference coding
  string           current_case;
  int unsigned     case_messages;
  real             one_stream_rate;
  real             switching_rate;

  assign errors_o = errors + choice_failures;

  task automatic fail(input string message);
    errors++;
    case_messages++;
    if (case_messages <= CASE_MESSAGES) begin
      $error("%s cycle %0d%s: %s", NAME, cycle, current_case == "" ? "" : {" case ", current_case},
             message);
    end else if (case_messages == CASE_MESSAGES + 1) begin
      $error("%s cycle %0d%s: further errors here are counted only", NAME, cycle,
             current_case == "" ? "" : {" case ", current_case});
    end
    if (errors >= ERRORS_MAX) begin
      $error("FAIL %s: stopped after %0d errors", NAME, errors);
      $finish;
    end
  endtask

  always @(posedge clk) cycle++;

  // ==========================================================================
  // REFERENCE CODING
  // ==========================================================================
  // Longest of 3 to 34 bytes, nearest on a tie, cut at the record end
  function automatic token_t search(input frame_c frame, input int unsigned position,
                                    input int unsigned record_end);
    token_t      token;
    int unsigned best = 0;
    int unsigned nearest = 0;
    int unsigned ties = 0;
    for (int unsigned d = 1; d <= frame.window_bytes && d <= position; d++) begin
      int unsigned length = 0;
      while (length < MATCH_MAX && position + length < record_end
             && frame.bytes[position+length] == frame.bytes[position+length-d]) begin
        length++;
      end
      if (length > best) begin
        best    = length;
        nearest = d;
        ties    = 0;
      end else if (length == best && length >= MATCH_MIN) begin
        ties++;
      end
    end
    token.position = position;
    token.run      = best;
    token.length   = 1;
    token.distance = 0;
    token.ties     = 0;
    if (best >= MATCH_MIN) begin
      token.length   = best;
      token.distance = nearest;
      token.ties     = ties;
    end
    return token;
  endfunction

  function automatic void code_record(input frame_c frame, input int unsigned start,
                                      input int unsigned length, ref token_t tokens[$]);
    int unsigned position = start;
    tokens.delete();
    while (position < start + length) begin
      token_t token = search(frame, position, start + length);
      tokens.push_back(token);
      position += token.length;
    end
  endfunction

  // ==========================================================================
  // STIMULUS FEATURES
  // ==========================================================================
  // Features are counted from the reference coding and the input beats, never
  // from the design, so a directed case can tell whether its stimulus holds
  // what it is named for.
  function automatic void note(ref int unsigned keys[string], input string key);
    if (keys.exists(key)) keys[key]++;
    else keys[key] = 1;
  endfunction

  function automatic int unsigned reached(input string key);
    return reach.exists(key) ? reach[key] : 0;
  endfunction

  function automatic string end_name(input frame_c frame);
    if (frame.mode == MODE_TS_LZSS) return "segment";
    return "record";
  endfunction

  // Bank boundary or wrap index
  function automatic bit boundary(input int unsigned index);
    return index % BANK_BYTES == 0;
  endfunction

  function automatic void record_keys(input frame_c frame, input int unsigned start,
                                      input int unsigned length, ref token_t tokens[$],
                                      ref int unsigned keys[string]);
    int unsigned window = frame.window_bytes;
    int unsigned record_end = start + length;
    string       unit = end_name(frame);

    // beats across a boundary
    for (int unsigned offset = 0; offset + 1 < length; offset += 2) begin
      int unsigned index = (start + offset + 1) % window;
      if (boundary(index)) note(keys, $sformatf("beat across index %0d of window %0d", index, window));
    end

    foreach (tokens[number]) begin
      token_t      token = tokens[number];
      int unsigned offset = token.position - start;
      int unsigned first_lane = offset % 2;
      int unsigned last_lane = (offset + token.length - 1) % 2;
      string       kind = "literal";

      if (token.distance != 0) kind = "match";

      if (token.distance != 0) begin
        note(keys, $sformatf("match ending in lane %0d", last_lane));
        if (token.distance == 1) note(keys, $sformatf("distance 1 from lane %0d", first_lane));
        if (token.distance == window) begin
          note(keys, $sformatf("distance W from lane %0d", first_lane));
        end
        if (token.length == MATCH_MAX) begin
          note(keys, $sformatf("length 34 ending in lane %0d", last_lane));
        end
        if (token.ties != 0) note(keys, "nearest of a tie");
        if (token.position < 3) note(keys, "match in the first 3 bytes of a frame");
        for (int unsigned step = 1; step < token.length; step++) begin
          int unsigned index = (token.position + step) % window;
          int unsigned source = (token.position + step - token.distance) % window;
          if (boundary(index)) begin
            note(keys, $sformatf("match over index %0d of window %0d", index, window));
          end
          if (boundary(source)) begin
            note(keys, $sformatf("source over index %0d of window %0d", source, window));
          end
        end
      end

      // A literal with a run of 2 is a pending 2-byte token that died
      if (token.distance == 0 && token.run == 2 && token.position + 2 < record_end) begin
        note(keys, $sformatf("2-byte failure ending in lane %0d", (offset + 1) % 2));
        if (number + 1 < tokens.size() && tokens[number+1].distance != 0) begin
          note(keys, $sformatf("restart at p-1 from lane %0d", (offset + 1) % 2));
          if (tokens[number+1].length == MATCH_MIN
              && tokens[number+1].position + MATCH_MIN == record_end) begin
            note(keys, $sformatf("restart reaching 3 bytes at a %s end in lane %0d", unit,
                                 (offset + MATCH_MIN) % 2));
          end
        end
      end

      // A 2-byte failure in lane 0, its failed restart and a record end in
      // lane 1 give four literals in one cycle
      if (token.distance == 0 && token.run == 2 && token.position + 4 == record_end
          && offset % 2 == 0 && number + 3 < tokens.size() && tokens[number+1].distance == 0
          && tokens[number+2].distance == 0 && tokens[number+3].distance == 0) begin
        note(keys, $sformatf("four literals after a 2-byte failure at a %s end", unit));
      end

      if (token.position + token.length == record_end) begin
        note(keys, $sformatf("%s end in lane %0d by a %s", unit, last_lane, kind));
        if (length % 2 == 1) note(keys, $sformatf("one-byte last beat of a %s with a %s", unit, kind));
      end
    end
  endfunction

  // ==========================================================================
  // CONTENT
  // ==========================================================================
  string words[] = '{
      "INFO", "WARN", "ERROR", "sensor", "temp", "pressure", "flow", "valve", "open", "closed",
      "ok", "fault", "node", "link", "up", "down", "rpm", "level", "alarm", "reset", "pump",
      "motor", "door", "battery", "voltage", "current", "heartbeat", "gateway", "retry", "timeout"
  };

  function automatic string text_line();
    string line;
    line = $sformatf("%s %s.%0d %s=%0d", words[$urandom_range(2)], words[$urandom_range(
                     words.size() - 1, 3)], $urandom_range(15), words[$urandom_range(
                     words.size() - 1, 3)], $urandom_range(9999));
    if ($urandom_range(1) == 1) line = {line, " ", words[$urandom_range(words.size() - 1, 3)]};
    if ($urandom_range(3) == 0) line = {line, $sformatf(" %0d.%0d", $urandom_range(500), $urandom_range(9))};
    return {line, "\n"};
  endfunction

  // Source byte at a distance behind the byte being made, or a random byte
  // where that is before the frame.
  function automatic byte unsigned back(input frame_c frame, ref byte unsigned made[$],
                                        input int unsigned distance);
    int unsigned position = frame.bytes.size() + made.size();
    if (distance == 0 || distance > position) return byte'($urandom);
    if (position - distance < frame.bytes.size()) return frame.bytes[position-distance];
    return made[position-distance-frame.bytes.size()];
  endfunction

  task automatic make_content(input frame_c frame, input int unsigned length, input content_e kind,
                              input bit timestamp_first, input logic [31:0] timestamp,
                              ref byte unsigned made[$]);
    int unsigned  window = frame.window_bytes;
    int unsigned  period;
    int unsigned  distance;
    byte unsigned symbol;
    byte unsigned pattern[$];
    string        line;

    made.delete();
    if (timestamp_first) begin
      for (int unsigned index = 0; index < 4 && made.size() < length; index++) begin
        made.push_back(timestamp[8*index+:8]);
      end
    end

    unique case (kind)
      CONTENT_RANDOM: begin
        while (made.size() < length) made.push_back(byte'($urandom));
      end

      CONTENT_TEXT: begin
        while (made.size() < length) begin
          line = text_line();
          for (int index = 0; index < line.len() && made.size() < length; index++) begin
            made.push_back(line[index]);
          end
        end
      end

      CONTENT_RUN: begin
        symbol = $urandom_range(3) == 0 ? 8'h00 : byte'($urandom);
        while (made.size() < length) made.push_back(symbol);
      end

      CONTENT_PERIOD: begin
        period = $urandom_range(5, 2);
        for (int unsigned index = 0; index < period; index++) pattern.push_back(byte'($urandom));
        while (made.size() < length) made.push_back(pattern[made.size()%period]);
      end

      // Copies at W - 1, W and W + 1 over random bytes, which match nowhere
      // nearer. A copy often carries on into the next record, so that its
      // match is cut at the record end.
      CONTENT_DISTANCE: begin
        if (frame.copy_distance == 0 || $urandom_range(2) == 0) begin
          unique case ($urandom_range(5))
            0: distance = window - 1;
            1, 2: distance = window;
            3: distance = window + 1;
            4: distance = $urandom_range(window, 1);
            default: distance = $urandom_range(4, 1);
          endcase
          frame.copy_distance = distance;
        end
        distance = frame.copy_distance;
        while (made.size() < length) begin
          symbol = $urandom_range(47) == 0 ? byte'($urandom) : back(frame, made, distance);
          made.push_back(symbol);
        end
      end

      // The same short string again and again with a random byte between, so
      // that several distances tie on its length.
      default: begin
        period = $urandom_range(6, 3);
        for (int unsigned index = 0; index < period; index++) pattern.push_back(byte'($urandom));
        while (made.size() < length) begin
          for (int unsigned index = 0; index < period && made.size() < length; index++) begin
            made.push_back(pattern[index]);
          end
          if (made.size() < length) made.push_back(byte'($urandom));
        end
      end
    endcase
  endtask

  function automatic void random_bytes(ref byte unsigned made[$], input int unsigned length);
    repeat (length) made.push_back(byte'($urandom));
  endfunction

  // Copy at a distance
  function automatic void copy_bytes(input frame_c frame, ref byte unsigned made[$],
                                     input int unsigned length, input int unsigned distance);
    byte unsigned copied[$];
    int unsigned  position;
    position = frame.bytes.size() + made.size();
    repeat (length) begin
      if (distance > position) copied.push_back(byte'($urandom));
      else if (position - distance < frame.bytes.size()) copied.push_back(frame.bytes[position-distance]);
      else if (position - distance < frame.bytes.size() + made.size()) begin
        copied.push_back(made[position-distance-frame.bytes.size()]);
      end else begin
        copied.push_back(copied[position-distance-frame.bytes.size()-made.size()]);
      end
      position++;
    end
    made = {made, copied};
  endfunction

  // Candidate record check
  function automatic bit holds(input frame_c frame, ref byte unsigned candidate[$],
                               input string key);
    token_t      tokens[$];
    int unsigned keys  [string];
    int unsigned start = frame.bytes.size();
    bit          found;
    frame.bytes = {frame.bytes, candidate};
    code_record(frame, start, candidate.size(), tokens);
    record_keys(frame, start, candidate.size(), tokens, keys);
    found = keys.exists(key);
    repeat (candidate.size()) void'(frame.bytes.pop_back());
    return found;
  endfunction

  function automatic bit holds_after(input frame_c frame, ref byte unsigned first[$],
                                     ref byte unsigned candidate[$], input string key);
    bit found;
    frame.bytes = {frame.bytes, first};
    found = holds(frame, candidate, key);
    repeat (first.size()) void'(frame.bytes.pop_back());
    return found;
  endfunction

  // ==========================================================================
  // GENERATOR (INGEST AND TIME-SERIES ENCODER OUTPUT)
  // ==========================================================================
  function automatic bit coded(input kz_mode_e mode);
    return mode == MODE_LZSS || mode == MODE_TS_LZSS;
  endfunction

  function automatic bit time_series(input kz_mode_e mode);
    return mode == MODE_TS || mode == MODE_TS_LZSS;
  endfunction

  function automatic int unsigned pick_bit(input logic [3:0] mask, input int unsigned width);
    int unsigned choice;
    do choice = $urandom_range(width - 1); while (!mask[choice]);
    return choice;
  endfunction

  function automatic int unsigned window_bytes(input kz_window_e window);
    return BANK_BYTES << window;
  endfunction

  task automatic push_pass(input kz_beat_t beat);
    item_c item = new();
    item.is_record = 1'b0;
    item.beat      = beat;
    item.frame     = null;
    beat_queue.push_back(beat);
    expected.push_back(item);
  endtask

  task automatic open_frame(input int unsigned stream, input kz_mode_e mode,
                            input kz_window_e window, input int unsigned limit);
    kz_beat_t beat = '0;
    frame_c   frame = new();

    frame.stream                = stream;
    frame.mode                  = mode;
    frame.window                = window;
    frame.seq                   = streams[stream].seq;
    frame.window_bytes          = window_bytes(window);
    frame.copy_distance         = 0;
    streams[stream].open        = 1'b1;
    streams[stream].frame       = frame;
    streams[stream].raw         = 0;
    streams[stream].limit       = limit;
    streams[stream].first_ts    = streams[stream].timestamp;
    streams[stream].start_delta = time_series(mode) ? $urandom : 0;

    beat.kind             = BEAT_OPEN;
    beat.stream           = STREAM_W'(stream);
    beat.info.stream      = STREAM_W'(stream);
    beat.info.mode        = mode;
    beat.info.window      = window;
    beat.info.seq         = frame.seq;
    beat.info.start_delta = streams[stream].start_delta;
    push_pass(beat);
  endtask

  // Record or segment to beats
  task automatic send_data(input int unsigned stream, ref byte unsigned bytes[$]);
    frame_c   frame = streams[stream].frame;
    kz_beat_t beat;
    item_c    item;

    if (bytes.size() == 0) return;
    record_streams.push_back(stream);
    records_sent++;
    for (int unsigned offset = 0; offset < bytes.size(); offset += 2) begin
      beat            = '0;
      beat.kind       = BEAT_DATA;
      beat.stream     = STREAM_W'(stream);
      beat.lane_valid = offset + 1 < bytes.size() ? 2'b11 : 2'b01;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (offset + lane < bytes.size()) begin
          beat.lane[lane].data      = bytes[offset+lane];
          beat.lane[lane].rec_first = offset + lane == 0;
          beat.lane[lane].rec_last  = offset + lane == bytes.size() - 1;
        end
      end
      if (coded(frame.mode)) begin
        beat_queue.push_back(beat);
      end else begin
        push_pass(beat);
        if (beat.lane_valid == 2'b01) begin
          string mode_name = "TS";
          if (frame.mode == MODE_RAW) mode_name = "RAW";
          note(reach, $sformatf("one-byte %s beat passed", mode_name));
        end
      end
    end

    if (coded(frame.mode)) begin
      item           = new();
      item.is_record = 1'b1;
      item.beat      = '0;
      item.frame     = frame;
      item.start     = frame.bytes.size();
      item.length    = bytes.size();
      item.next      = 0;
      frame.bytes    = {frame.bytes, bytes};
      code_record(frame, item.start, item.length, item.tokens);
      record_keys(frame, item.start, item.length, item.tokens, reach);
      expected.push_back(item);
    end
  endtask

  task automatic close_frame(input int unsigned stream);
    kz_beat_t     beat = '0;
    frame_c       frame = streams[stream].frame;
    byte unsigned pad[$];

    // pad byte of the time-series coder, a segment of its own
    if (time_series(frame.mode) && $urandom_range(1) == 1) begin
      pad.push_back(byte'($urandom_range(1) == 1 ? 0 : $urandom));
      send_data(stream, pad);
    end

    beat.kind             = BEAT_CLOSE;
    beat.stream           = STREAM_W'(stream);
    beat.info.stream      = STREAM_W'(stream);
    beat.info.mode        = frame.mode;
    beat.info.window      = frame.window;
    beat.info.seq         = frame.seq;
    beat.info.first_ts    = streams[stream].first_ts;
    beat.info.start_delta = streams[stream].start_delta;
    beat.info.raw_len     = RAW_LEN_W'(streams[stream].raw);
    beat.info.resv_pages  = FRAME_PAGES_W'($urandom_range(20, 1));
    push_pass(beat);
    streams[stream].open = 1'b0;
    streams[stream].seq++;
    if (coded(frame.mode)) frames_checked++;
  endtask

  // A directed record of a frame that is already open
  task automatic send_record(input int unsigned stream, ref byte unsigned bytes[$]);
    streams[stream].timestamp += $urandom_range(1000, 1);
    streams[stream].raw += time_series(streams[stream].frame.mode) ? RECORD_TS : bytes.size();
    send_data(stream, bytes);
  endtask

  task automatic generate_record(input int unsigned stream);
    int unsigned  raw_length;
    int unsigned  length;
    content_e     kind;
    byte unsigned bytes[$];

    raw_length = $urandom_range(phase.len_max, phase.len_min);
    if (streams[stream].open) begin
      if (time_series(streams[stream].frame.mode)) raw_length = RECORD_TS;
      if (streams[stream].raw + raw_length > streams[stream].limit) close_frame(stream);
    end
    if (!streams[stream].open) begin
      open_frame(stream, kz_mode_e'(pick_bit(phase.modes, 4)),
                 kz_window_e'(pick_bit({1'b0, phase.windows}, 3)),
                 $urandom_range(phase.limit_max, phase.limit_min));
    end
    if (time_series(streams[stream].frame.mode)) raw_length = RECORD_TS;
    streams[stream].timestamp += $urandom_range(1000, 1);

    // A time-series record reaches the match finder as a segment of 0 to 9
    // coded bytes.
    length = raw_length;
    if (time_series(streams[stream].frame.mode)) begin
      length = $urandom_range(3) == 0 ? $urandom_range(TS_RECORD_BYTES_MAX, 0) : $urandom_range(4, 1);
    end

    kind = phase.text_only ? CONTENT_TEXT : content_e'($urandom_range(CONTENT_KINDS - 1));
    make_content(streams[stream].frame, length, kind, !time_series(streams[stream].frame.mode)
                 && kind == CONTENT_TEXT, streams[stream].timestamp, bytes);
    send_data(stream, bytes);
    streams[stream].raw += raw_length;
  endtask

  task automatic run_generator();
    int unsigned stream = 0;
    int unsigned run = 0;
    for (int unsigned record = 0; record < phase.records; record++) begin
      while (beat_queue.size() > QUEUE_BEATS) @(posedge clk);
      if (run == 0) begin
        int unsigned last = stream;
        do stream = $urandom_range(phase.streams - 1);
        while (phase.switch_every && phase.streams > 1 && stream == last);
        run = phase.switch_every ? 1 : $urandom_range(phase.run_max, 1);
      end
      run--;
      if ($urandom_range(99) < phase.flush_percent) begin
        int unsigned other = $urandom_range(phase.streams - 1);
        if (streams[other].open) close_frame(other);
      end
      generate_record(stream);
    end
    close_all();
  endtask

  task automatic close_all();
    for (int unsigned index = 0; index < STREAM_COUNT; index++) begin
      if (streams[index].open) close_frame(index);
    end
  endtask

  // RAW and TS bytes are checked lane by lane, so that a beat split or
  // joined differently from the input is reported and the bytes after it are
  // still checked in order.
  int unsigned pass_lane;  // lanes of the front pass beat already seen

  function automatic void clear_model();
    pass_lane = 0;
    beat_queue.delete();
    expected.delete();
    record_streams.delete();
    for (int unsigned index = 0; index < STREAM_COUNT; index++) begin
      streams[index].open      = 1'b0;
      streams[index].frame     = null;
      streams[index].seq       = '0;
      streams[index].timestamp = $urandom;
    end
  endfunction

  // ==========================================================================
  // INPUT LINK AND ANNOUNCE
  // ==========================================================================
  longint unsigned in_first_cycle;
  longint unsigned out_last_cycle;
  int unsigned     in_bytes;
  int unsigned     in_waits;  // beats offered and not taken, after the first was taken
  bit              in_started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_beat  <= '0;
    end else begin
      if (in_valid && !in_ready && in_started) in_waits++;
      if (in_valid && in_ready) begin
        void'(beat_queue.pop_front());
        if (in_beat.kind == BEAT_DATA) in_bytes += $countones(in_beat.lane_valid);
        if (in_beat.kind == BEAT_DATA && in_beat.lane[0].rec_first) void'(record_streams.pop_front());
        if (!in_started) in_first_cycle = cycle;
        in_started = 1'b1;
      end
      if (!in_valid || in_ready) begin
        if (beat_queue.size() != 0 && $urandom_range(99) >= phase.gap_percent) begin
          in_valid <= 1'b1;
          in_beat  <= beat_queue[0];
        end else begin
          in_valid <= 1'b0;
          in_beat  <= '0;
        end
      end
    end
  end

  // As from the ingest, the hint names the stream of the next record whose
  // first beat has not been taken, for the whole of the record before it.
  // It can also be off or wrong.
  always @(posedge clk) begin
    announce <= '0;
    unique case (phase.announce_mode)
      ANNOUNCE_ON: begin
        if (record_streams.size() != 0) begin
          announce.valid  <= 1'b1;
          announce.stream <= STREAM_W'(record_streams[0]);
        end
      end
      ANNOUNCE_NOISE: begin
        announce.valid  <= $urandom_range(1) == 1;
        announce.stream <= STREAM_W'($urandom_range(STREAM_COUNT - 1));
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // OUTPUT READY
  // ==========================================================================
  bit          hold_output;
  int unsigned stretch_left;
  bit          stretch_high;
  int unsigned held_waits;  // input beats held back while the output was held
  int unsigned held_taken;  // input beats taken while the output was held

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
    end else if (hold_output) begin
      out_ready <= 1'b0;
    end else if (phase.stretch_max != 0) begin
      if (stretch_left == 0) begin
        stretch_high = !stretch_high;
        stretch_left = $urandom_range(phase.stretch_max, 1);
      end
      stretch_left--;
      out_ready <= stretch_high;
    end else begin
      out_ready <= $urandom_range(99) >= phase.stall_percent;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !out_ready && in_valid) begin
      if (in_ready) held_taken++;
      else held_waits++;
    end
  end

  // ==========================================================================
  // SCOREBOARD
  // ==========================================================================
  function automatic string show_lane(input kz_lane_t lane);
    if (lane.is_match) begin
      return $sformatf("match d %0d len %0d first %0b last %0b data %02h", lane.dist_m1 + 1,
                       lane.len_m3 + 3, lane.rec_first, lane.rec_last, lane.data);
    end
    return $sformatf("literal %02h first %0b last %0b d-1 %0d len-3 %0d", lane.data,
                     lane.rec_first, lane.rec_last, lane.dist_m1, lane.len_m3);
  endfunction

  function automatic string show(input kz_beat_t beat);
    string text;
    if (beat.kind != BEAT_DATA) begin
      return $sformatf(
          "%s stream %0d lanes %b mode %0d window %0d seq %0d raw_len %0d first_ts %08h delta %08h pages %0d",
          beat.kind.name(), beat.stream, beat.lane_valid, beat.info.mode, beat.info.window,
          beat.info.seq, beat.info.raw_len, beat.info.first_ts, beat.info.start_delta,
          beat.info.resv_pages);
    end
    text = $sformatf("DATA stream %0d lanes %b", beat.stream, beat.lane_valid);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (beat.lane_valid[lane]) text = {text, $sformatf(" [%0d] %s", lane, show_lane(beat.lane[lane]))};
    end
    return text;
  endfunction

  function automatic string show_token(input token_t token, input byte unsigned data);
    if (token.distance != 0) return $sformatf("match d %0d len %0d", token.distance, token.length);
    return $sformatf("literal %02h", data);
  endfunction

  function automatic string record_text(input item_c item);
    string text = "";
    for (int unsigned index = item.start; index < item.start + item.length && index < item.start + 48;
         index++) begin
      text = {text, $sformatf(" %02h", item.frame.bytes[index])};
    end
    if (item.length > 48) text = {text, " ..."};
    return text;
  endfunction

  function automatic string record_tokens(input item_c item);
    string text = "";
    foreach (item.tokens[number]) begin
      if (number == 12) return {text, " ..."};
      text = {text, $sformatf(" @%0d %s;", item.tokens[number].position - item.start, show_token(
              item.tokens[number], item.frame.bytes[item.tokens[number].position]))};
    end
    return text;
  endfunction

  // Frame bytes around a position
  function automatic string window_text(input item_c item, input int unsigned position);
    string text = "";
    int    first = int'(position) - 20;
    if (first < 0) first = 0;
    for (int index = first; index < item.frame.bytes.size() && index < position + MATCH_MAX + 2;
         index++) begin
      string mark = " ";
      if (index == position) mark = " [";
      text = {text, $sformatf("%s%02h", mark, item.frame.bytes[index])};
    end
    return $sformatf("frame bytes %0d..:%s", first, text);
  endfunction

  task automatic check_token(input kz_lane_t got, input int unsigned lane, input item_c item);
    frame_c      frame = item.frame;
    token_t      token = item.tokens[item.next];
    int unsigned record_end = item.start + item.length;
    int unsigned got_length;
    int unsigned got_distance;
    kz_lane_t    want = '0;

    if (token.distance != 0) begin
      want.is_match = 1'b1;
      want.dist_m1  = DIST_W'(token.distance - 1);
      want.len_m3   = LEN_W'(token.length - MATCH_MIN);
    end else begin
      want.data = frame.bytes[token.position];
    end
    want.rec_first = token.position == item.start;
    want.rec_last  = token.position + token.length == record_end;

    tokens_checked++;
    if (got !== want) begin
      fail($sformatf(
           "stream %0d seq %0d mode %0d window %0d position %0d (offset %0d of a %0d-byte %s at %0d) in output lane %0d: expected %s, seen %s; record:%s; reference:%s; %s",
           frame.stream, frame.seq, frame.mode, frame.window_bytes, token.position,
           token.position - item.start, item.length, end_name(frame), item.start, lane, show_lane(
           want), show_lane(got), record_text(item), record_tokens(item), window_text(
           item, token.position)));
    end else if (want.is_match) begin
      matches_checked++;
      if (token.length > match_length_max) match_length_max = token.length;
      if (token.distance == frame.window_bytes) matches_at_window++;
      if (token.ties != 0) ties_seen++;
      if (want.rec_last && token.length < MATCH_MAX && record_end < frame.bytes.size()
          && frame.bytes[record_end] == frame.bytes[record_end-token.distance]) begin
        cuts_seen++;
        note(reach, $sformatf("match cut at a %s end in lane %0d", end_name(frame),
                              (item.length - 1) % 2));
      end
    end

    // Decode the token seen, as the decompressor would
    got_length   = got.is_match ? int'(got.len_m3) + MATCH_MIN : 1;
    got_distance = int'(got.dist_m1) + 1;
    if (got.is_match) begin
      if (got_distance > frame.window_bytes || got_distance > token.position) begin
        fail($sformatf("stream %0d position %0d: distance %0d outside window %0d or frame",
                       frame.stream, token.position, got_distance, frame.window_bytes));
      end else begin
        for (int unsigned index = 0; index < got_length; index++) begin
          frame.decoded.push_back(frame.decoded[frame.decoded.size()-got_distance]);
        end
      end
    end else begin
      frame.decoded.push_back(got.data);
    end
    if (token.position + got_length > record_end) begin
      fail($sformatf("stream %0d position %0d: token of %0d bytes runs past the %s end %0d",
                     frame.stream, token.position, got_length, end_name(frame), record_end));
    end
    for (int unsigned index = token.position; index < frame.decoded.size(); index++) begin
      if (index < frame.bytes.size() && frame.decoded[index] != frame.bytes[index]) begin
        fail($sformatf("stream %0d: decoded byte %0d is %02h, expected %02h, from %s at position %0d",
                       frame.stream, index, frame.decoded[index], frame.bytes[index], show_lane(got),
                       token.position));
        break;
      end
    end

    // The model goes on from its own token, so one mismatch is reported once
    while (frame.decoded.size() > token.position) void'(frame.decoded.pop_back());
    for (int unsigned index = token.position; index < token.position + token.length; index++) begin
      frame.decoded.push_back(frame.bytes[index]);
    end
    item.next++;
  endtask

  task automatic check_pass(input kz_beat_t got, input item_c item);
    kz_beat_t want = item.beat;
    bit       same;
    pass_checked++;
    same = got.kind === want.kind && got.stream === want.stream && got.info === want.info
        && got.lane_valid === want.lane_valid;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (want.lane_valid[lane] && got.lane[lane] !== want.lane[lane]) same = 1'b0;
    end
    if (!same) fail($sformatf("expected %s, seen %s", show(want), show(got)));
  endtask

  function automatic bit pass_data(input item_c item);
    return !item.is_record && item.beat.kind == BEAT_DATA;
  endfunction

  task automatic check_pass_data(input kz_beat_t got);
    item_c first = expected[0];
    pass_checked++;
    if (got.kind !== BEAT_DATA || got.stream !== first.beat.stream || got.info !== first.beat.info
        || !(got.lane_valid inside {2'b01, 2'b11})) begin
      fail($sformatf("expected %s, seen %s", show(first.beat), show(got)));
      void'(expected.pop_front());
      pass_lane = 0;
      return;
    end
    if (pass_lane != 0 || got.lane_valid !== first.beat.lane_valid) begin
      fail($sformatf("RAW or TS beat not passed as it came: expected %s from lane %0d, seen %s", show(
           first.beat), pass_lane, show(got)));
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (got.lane_valid[lane]) begin
        if (expected.size() == 0 || !pass_data(expected[0]) || expected[0].beat.stream != got.stream) begin
          fail($sformatf("lane %0d holds a byte where none of stream %0d is due: %s", lane,
                         got.stream, show(got)));
          return;
        end
        if (got.lane[lane] !== expected[0].beat.lane[pass_lane]) begin
          fail($sformatf("byte in lane %0d: expected %s, seen %s", lane, show_lane(
               expected[0].beat.lane[pass_lane]), show_lane(got.lane[lane])));
        end
        pass_lane++;
        if (pass_lane == $countones(expected[0].beat.lane_valid)) begin
          void'(expected.pop_front());
          pass_lane = 0;
        end
      end
    end
  endtask

  // Output beat dispatch
  task automatic check_beat(input kz_beat_t got);
    item_c item;
    if (expected.size() == 0) begin
      fail($sformatf("beat with none due: %s", show(got)));
      return;
    end
    item = expected[0];
    if (pass_data(item)) begin
      check_pass_data(got);
      return;
    end
    if (!item.is_record) begin
      check_pass(got, item);
      void'(expected.pop_front());
      return;
    end

    if (got.kind !== BEAT_DATA || int'(got.stream) != item.frame.stream || got.info !== '0
        || !(got.lane_valid inside {2'b01, 2'b11})) begin
      fail($sformatf("expected tokens of stream %0d at position %0d, seen %s", item.frame.stream,
                     item.tokens[item.next].position, show(got)));
      return;
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (got.lane_valid[lane]) begin
        if (expected.size() == 0 || !expected[0].is_record || expected[0].frame != item.frame) begin
          fail($sformatf("lane %0d holds a token where none of stream %0d's frame is due: %s", lane,
                         item.frame.stream, show(got)));
          return;
        end
        check_token(got.lane[lane], lane, expected[0]);
        if (expected[0].next >= expected[0].tokens.size()) void'(expected.pop_front());
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      out_last_cycle = cycle;
      check_beat(out_beat);
    end
  end

  // A held beat must not change in anything the frame builder reads, which
  // leaves out the content of a lane that is not filled.
  kz_beat_t held_beat;
  bit       held;

  function automatic bit same_beat(input kz_beat_t first, input kz_beat_t second);
    bit same = first.kind === second.kind && first.stream === second.stream
        && first.info === second.info && first.lane_valid === second.lane_valid;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (first.lane_valid[lane] && first.lane[lane] !== second.lane[lane]) same = 1'b0;
    end
    return same;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else begin
      if (held && !same_beat(held_beat, out_beat)) begin
        fail($sformatf("beat_o changed before it was taken: %s, then %s", show(held_beat), show(
             out_beat)));
      end
      held      <= out_valid && !out_ready;
      held_beat <= out_beat;
    end
  end

  // ==========================================================================
  // BANK ENABLES
  // ==========================================================================
  longint unsigned bank_cycles;
  longint unsigned bank_sum;
  bit              bank_count;

  always @(posedge clk) begin
    if (rst_n && bank_count) begin
      bank_cycles++;
      bank_sum += $countones(u_dut.bank_enable);
      if (phase.window_128_only && u_dut.bank_enable[BANKS-1:1] != '0) begin
        fail($sformatf("bank enables %b while coding window-128 frames only", u_dut.bank_enable));
      end
    end
  end

  // ==========================================================================
  // PHASES
  // ==========================================================================
  task automatic drain(input string what);
    longint unsigned last_seen = cycle;
    int unsigned     remaining = expected.size();
    while (expected.size() != 0 || beat_queue.size() != 0 || in_valid) begin
      @(posedge clk);
      if (expected.size() != remaining) begin
        remaining = expected.size();
        last_seen = cycle;
      end
      if (cycle - last_seen > longint'(STALL_CYCLES)) begin
        fail($sformatf("%s: no progress for %0d cycles, %0d items due, next %s", what,
                       STALL_CYCLES, expected.size(), expected.size() == 0 ? "none" :
                       expected[0].is_record ? $sformatf("tokens of stream %0d from position %0d",
                       expected[0].frame.stream, expected[0].tokens[expected[0].next].position) :
                       show(expected[0].beat)));
        expected.delete();
        beat_queue.delete();
        break;
      end
    end
    repeat (IDLE_CYCLES) begin
      if (power_idle) break;
      @(posedge clk);
    end
    if (!power_idle) fail($sformatf("%s: power_idle_o low %0d cycles after the last beat", what,
                                    IDLE_CYCLES));
  endtask

  task automatic start_measure();
    in_started  = 1'b0;
    in_bytes    = 0;
    in_waits    = 0;
    bank_cycles = 0;
    bank_sum    = 0;
    bank_count  = 1'b1;
  endtask

  task automatic run_phase(input phase_t setting);
    real         rate;
    real         share;
    int unsigned phase_errors = errors;
    phase         = setting;
    current_case  = setting.name;
    case_messages = 0;
    start_measure();
    run_generator();
    drain(setting.name);
    bank_count = 1'b0;
    share = bank_cycles == 0 ? 0.0 : real'(bank_sum) / real'(bank_cycles * BANKS);
    rate = real'(in_bytes) / real'(out_last_cycle - in_first_cycle + 1);
    $display("%s phase %s: %0d bytes in %0d cycles, %.3f B/cycle, %0d input beats held back, %.3f of comparators enabled, %0d errors",
             NAME, setting.name, in_bytes, out_last_cycle - in_first_cycle + 1, rate, in_waits,
             share, errors - phase_errors);
    if (setting.measure_rate) begin
      $display("%s LZSS input at window 512, %s: %.3f B/cycle, %0d input beats held back after the first (target %.2f B/cycle)",
               NAME, setting.name, rate, in_waits, RATE_TARGET);
      if (setting.switch_every) switching_rate = rate;
      else one_stream_rate = rate;
      if (rate < RATE_TARGET) fail($sformatf("input rate %.3f B/cycle below %.2f", rate, RATE_TARGET));
    end
    if (setting.window_128_only) begin
      $display("%s comparators enabled per cycle at window 128: %.3f (target at most %.2f)", NAME,
               share, BANK_SHARE_TARGET);
      if (share > BANK_SHARE_TARGET) begin
        fail($sformatf("%.3f of comparators enabled at window 128", share));
      end
    end
    current_case = "";
  endtask

  task automatic reset_device();
    in_started = 1'b0;
    rst_n      = 1'b0;
    repeat (3) @(posedge clk);
    clear_model();
    #1ns;
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  // ==========================================================================
  // DIRECTED CASES
  // ==========================================================================
  int unsigned case_errors;
  int unsigned case_tokens;
  int unsigned case_records;
  int unsigned case_reach  [string];

  task automatic begin_case(input string name);
    current_case = {name, ", ", phase.name};
    case_messages = 0;
    case_errors  = errors;
    case_tokens  = tokens_checked;
    case_records = records_sent;
    case_reach   = reach;
    start_measure();
  endtask

  // The case fails when its stimulus did not hold a feature that it is named
  // for, whatever the design did.
  task automatic end_case(input string required[$]);
    string summary = "";
    drain(current_case);
    bank_count = 1'b0;
    cases_run++;
    foreach (required[index]) begin
      int unsigned previous = case_reach.exists(required[index]) ? case_reach[required[index]] : 0;
      int unsigned count = reached(required[index]) - previous;
      summary = {summary, $sformatf("; %s %0d", required[index], count)};
      if (count == 0) fail($sformatf("stimulus did not reach: %s", required[index]));
    end
    $display("%s case %s: %0d records, %0d tokens checked, %0d errors%s", NAME, current_case,
             records_sent - case_records, tokens_checked - case_tokens, errors - case_errors,
             summary);
    current_case = "";
  endtask

  function automatic int unsigned case_stream(input int unsigned number);
    return number % STREAM_COUNT;
  endfunction

  // Random filler records
  task automatic fill(input int unsigned stream, input int unsigned length);
    byte unsigned bytes[$];
    while (streams[stream].frame.bytes.size() < length) begin
      bytes.delete();
      random_bytes(bytes, $urandom_range(64, RECORD_MIN));
      send_record(stream, bytes);
    end
  endtask

  // One-byte last beats
  task automatic case_one_byte_beats(input kz_window_e window);
    int unsigned  stream = case_stream(3);
    int unsigned  span = window_bytes(window);
    byte unsigned first[$];
    byte unsigned again[$];
    int unsigned  lengths[$] = {5, 7, 9, 13, 33, 255};

    begin_case($sformatf("one-byte last beats, window %0d", span));
    open_frame(stream, MODE_LZSS, window, FRAME_LIMIT_MAX);
    foreach (lengths[index]) begin
      if (lengths[index] > span) continue;
      first.delete();
      random_bytes(first, lengths[index]);
      send_record(stream, first);
      again = first;
      send_record(stream, again);
    end
    close_frame(stream);

    open_frame(stream, MODE_TS_LZSS, window, FRAME_LIMIT_MAX);
    for (int unsigned length = 1; length <= TS_RECORD_BYTES_MAX; length += 2) begin
      if (length > span) continue;
      first.delete();
      random_bytes(first, length);
      send_record(stream, first);
      again = first;
      send_record(stream, again);
    end
    close_frame(stream);
    end_case({
             "one-byte last beat of a record with a match",
             "one-byte last beat of a record with a literal",
             "one-byte last beat of a segment with a match",
             "one-byte last beat of a segment with a literal"
             });
  endtask

  // Distance 1 in each lane
  task automatic case_distance_one(input kz_window_e window);
    int unsigned  stream = case_stream(5);
    byte unsigned bytes[$];
    byte unsigned symbol;

    begin_case($sformatf("distance 1 in each lane, window %0d", window_bytes(window)));
    open_frame(stream, MODE_LZSS, window, FRAME_LIMIT_MAX);
    symbol = byte'($urandom);
    repeat (7) bytes.push_back(symbol);
    send_record(stream, bytes);

    for (int unsigned attempt = 0; attempt < TRIES; attempt++) begin
      bytes.delete();
      random_bytes(bytes, 1);
      symbol = byte'($urandom);
      repeat (6) bytes.push_back(symbol);
      if (holds(streams[stream].frame, bytes, "distance 1 from lane 0")) break;
    end
    send_record(stream, bytes);

    for (int unsigned length = 4; length <= 9; length++) begin
      bytes.delete();
      symbol = byte'($urandom);
      repeat (length) bytes.push_back(symbol);
      send_record(stream, bytes);
    end
    close_frame(stream);
    end_case({
             "distance 1 from lane 0",
             "distance 1 from lane 1",
             "match in the first 3 bytes of a frame"
             });
  endtask

  // Distance W in each lane
  task automatic case_distance_window(input kz_window_e window);
    int unsigned  stream = case_stream(7);
    int unsigned  span = window_bytes(window);
    byte unsigned bytes[$];

    begin_case($sformatf("distance W in each lane, window %0d", span));
    open_frame(stream, MODE_LZSS, window, FRAME_LIMIT_MAX);
    fill(stream, span + 8);
    for (int unsigned lead = 0; lead < 4; lead++) begin
      for (int unsigned attempt = 0; attempt < TRIES; attempt++) begin
        bytes.delete();
        random_bytes(bytes, lead);
        copy_bytes(streams[stream].frame, bytes, 12 + lead, span);
        if (holds(streams[stream].frame, bytes, $sformatf("distance W from lane %0d", lead % 2))) break;
      end
      send_record(stream, bytes);
    end
    close_frame(stream);
    end_case({"distance W from lane 0", "distance W from lane 1"});
  endtask

  // 2-byte failures and restarts at p-1. The record "A B C D E" follows
  // "A B x" and, for the restart, "B C D E".
  task automatic case_two_byte_failure(input kz_window_e window);
    int unsigned  stream = case_stream(9);
    byte unsigned source[$];
    byte unsigned bytes[$];
    string        keys[$] = {
        "2-byte failure ending in lane 0",
        "2-byte failure ending in lane 1",
        "restart at p-1 from lane 0",
        "restart at p-1 from lane 1",
        "four literals after a 2-byte failure at a record end"
    };

    begin_case($sformatf("2-byte failure and restart at p-1 in each lane, window %0d",
                         window_bytes(window)));
    open_frame(stream, MODE_LZSS, window, FRAME_LIMIT_MAX);
    foreach (keys[number]) begin
      bit          restart = number inside {2, 3};
      bit          short_record = number == 4;
      int unsigned lead = number % 2;

      for (int unsigned attempt = 0; attempt < TRIES; attempt++) begin
        source.delete();
        random_bytes(source, 6);
        if (restart) begin
          source.push_back(source[1]);
          random_bytes(source, 3);
        end
        bytes.delete();
        if (!short_record) random_bytes(bytes, lead + 1);
        bytes.push_back(source[0]);
        bytes.push_back(source[1]);
        if (short_record) begin
          random_bytes(bytes, 2);
        end else if (restart) begin
          bytes.push_back(source[7]);
          bytes.push_back(source[8]);
          bytes.push_back(source[9]);
        end else begin
          random_bytes(bytes, 3);
        end
        if (!short_record) random_bytes(bytes, 2);
        if (holds_after(streams[stream].frame, source, bytes, keys[number])) break;
      end
      send_record(stream, source);
      send_record(stream, bytes);
    end
    close_frame(stream);
    end_case(keys);
  endtask

  // DR-17 record Q A x A B C Q A B C
  task automatic case_review(input kz_window_e window);
    int unsigned  stream = case_stream(11);
    byte unsigned symbols[$];
    byte unsigned bytes[$];
    item_c        item;

    begin_case($sformatf("DR-17 record Q A x A B C Q A B C, window %0d", window_bytes(window)));
    open_frame(stream, MODE_LZSS, window, FRAME_LIMIT_MAX);
    while (symbols.size() < 5) begin
      byte unsigned symbol = byte'($urandom);
      if (!(symbol inside {symbols})) symbols.push_back(symbol);
    end
    bytes = '{symbols[0], symbols[1], symbols[2], symbols[1], symbols[3], symbols[4], symbols[0],
              symbols[1], symbols[3], symbols[4]};
    send_record(stream, bytes);

    // Literal at 6 and match d 4 len 3 at 7, as the review worked it out
    item = expected[$];
    if (item.tokens.size() != 8 || item.tokens[6].distance != 0 || item.tokens[6].position != 6
        || item.tokens[7].position != 7 || item.tokens[7].distance != 4
        || item.tokens[7].length != 3) begin
      fail($sformatf("reference coding of the review's record is%s", record_tokens(item)));
    end

    // same shape later in the frame and record
    for (int unsigned lead = 0; lead < 2; lead++) begin
      byte unsigned record[$];
      for (int unsigned attempt = 0; attempt < TRIES; attempt++) begin
        symbols.delete();
        while (symbols.size() < 5) begin
          byte unsigned symbol = byte'($urandom);
          if (!(symbol inside {symbols})) symbols.push_back(symbol);
        end
        record.delete();
        random_bytes(record, lead);
        record = {record, symbols[0], symbols[1], symbols[2], symbols[1], symbols[3], symbols[4],
                  symbols[0], symbols[1], symbols[3], symbols[4]};
        if (holds(streams[stream].frame, record, $sformatf(
                  "restart reaching 3 bytes at a record end in lane %0d", 1 - lead))) begin
          break;
        end
      end
      send_record(stream, record);
    end
    close_frame(stream);
    end_case({
             "restart reaching 3 bytes at a record end in lane 1",
             "restart reaching 3 bytes at a record end in lane 0"
             });
  endtask

  // Length-34 stops in each lane
  task automatic case_length_limit(input kz_window_e window);
    int unsigned  stream = case_stream(13);
    int unsigned  distance = window_bytes(window) < 40 ? window_bytes(window) : 40;
    byte unsigned bytes[$];

    begin_case($sformatf("length-34 stops in each lane, window %0d", window_bytes(window)));
    open_frame(stream, MODE_LZSS, window, FRAME_LIMIT_MAX);
    random_bytes(bytes, distance);
    send_record(stream, bytes);
    for (int unsigned lead = 0; lead < 2; lead++) begin
      for (int unsigned attempt = 0; attempt < TRIES; attempt++) begin
        bytes.delete();
        random_bytes(bytes, lead);
        copy_bytes(streams[stream].frame, bytes, 2 * MATCH_MAX + 10, distance);
        if (holds(streams[stream].frame, bytes, $sformatf("length 34 ending in lane %0d", 1 - lead))) break;
      end
      send_record(stream, bytes);
    end
    close_frame(stream);
    end_case({"length 34 ending in lane 0", "length 34 ending in lane 1"});
  endtask

  // Record and segment ends in each lane
  task automatic case_record_ends(input kz_window_e window);
    int unsigned  stream = case_stream(15);
    int unsigned  span = window_bytes(window);
    byte unsigned source[$];
    byte unsigned bytes[$];

    begin_case($sformatf("record and segment ends in each lane, window %0d", span));
    for (int unsigned round = 0; round < 2; round++) begin
      bit          segments = round == 1;
      int unsigned length = segments ? TS_RECORD_BYTES_MAX : (span < 31 ? span : 31);
      open_frame(stream, segments ? MODE_TS_LZSS : MODE_LZSS, window, FRAME_LIMIT_MAX);
      for (int unsigned cut = length / 2 - 1; cut <= length / 2; cut++) begin
        source.delete();
        random_bytes(source, length);
        send_record(stream, source);
        bytes = source[0:cut-1];
        send_record(stream, bytes);
        bytes = source[cut:length-1];
        send_record(stream, bytes);

        // literal at the end
        for (int unsigned attempt = 0; attempt < TRIES; attempt++) begin
          bytes.delete();
          random_bytes(bytes, cut);
          if (holds(streams[stream].frame, bytes, $sformatf("%s end in lane %0d by a literal",
                                                            end_name(streams[stream].frame),
                                                            (cut - 1) % 2))) begin
            break;
          end
        end
        send_record(stream, bytes);
      end
      close_frame(stream);
    end
    end_case({
             "match cut at a record end in lane 0",
             "match cut at a record end in lane 1",
             "match cut at a segment end in lane 0",
             "match cut at a segment end in lane 1",
             "record end in lane 0 by a literal",
             "record end in lane 1 by a literal",
             "segment end in lane 0 by a literal",
             "segment end in lane 1 by a literal"
             });
  endtask

  // Window wrap and bank straddles
  task automatic case_window_wrap(input kz_window_e window);
    int unsigned  stream = case_stream(17);
    int unsigned  span = window_bytes(window);
    string        keys[$];
    byte unsigned bytes[$];
    content_e     kinds[$] = {CONTENT_DISTANCE, CONTENT_TEXT, CONTENT_PERIOD, CONTENT_DISTANCE};
    bit           all;

    for (int unsigned index = 0; index < span; index += BANK_BYTES) begin
      keys.push_back($sformatf("beat across index %0d of window %0d", index, span));
      keys.push_back($sformatf("match over index %0d of window %0d", index, span));
      keys.push_back($sformatf("source over index %0d of window %0d", index, span));
    end
    begin_case($sformatf("window wrap and bank straddles, window %0d", span));
    open_frame(stream, MODE_LZSS, window, FRAME_LIMIT_MAX);
    for (int unsigned record = 0; record < 400; record++) begin
      all = 1'b1;
      foreach (keys[index]) begin
        int unsigned previous = case_reach.exists(keys[index]) ? case_reach[keys[index]] : 0;
        if (reached(keys[index]) == previous) all = 1'b0;
      end
      if (all && streams[stream].frame.bytes.size() >= 2 * span) break;
      if (streams[stream].raw + RECORD_MAX > FRAME_LIMIT_MAX) begin
        close_frame(stream);
        open_frame(stream, MODE_LZSS, window, FRAME_LIMIT_MAX);
      end
      make_content(streams[stream].frame, $urandom_range(span < 96 ? span + 5 : 96, RECORD_MIN),
                   kinds[record%kinds.size()], 1'b0, 0, bytes);
      send_record(stream, bytes);
    end
    close_frame(stream);
    end_case(keys);
  endtask

  // Each frame starts from an empty window: a stream's next frame repeats its
  // last record, which must not match the frame before.
  task automatic case_frame_start(input kz_window_e window);
    int unsigned  first = case_stream(19);
    int unsigned  second = case_stream(20);
    byte unsigned bytes[$];
    byte unsigned symbol;

    begin_case($sformatf("frame start, window %0d", window_bytes(window)));
    for (int unsigned round = 0; round < 3; round++) begin
      bytes.delete();
      symbol = byte'($urandom);
      repeat (4) bytes.push_back(symbol);
      random_bytes(bytes, 5);
      bytes = {bytes, bytes};
      if (!streams[first].open) open_frame(first, MODE_LZSS, window, FRAME_LIMIT_MAX);
      send_record(first, bytes);
      close_frame(first);
      open_frame(first, MODE_LZSS, window, FRAME_LIMIT_MAX);
      send_record(first, bytes);
      if (!streams[second].open) open_frame(second, MODE_LZSS, window, FRAME_LIMIT_MAX);
      send_record(second, bytes);
      close_frame(second);
    end
    close_all();
    end_case({"match in the first 3 bytes of a frame", "distance 1 from lane 1"});
  endtask

  // Window sets across stream switches. Each record copies its own stream's
  // frame at W, which only the loaded set can match.
  task automatic case_switch_copies(input kz_window_e window, input announce_e announce_mode);
    int unsigned  span = window_bytes(window);
    int unsigned  count = STREAM_COUNT < 4 ? STREAM_COUNT : 4;
    byte unsigned bytes[$];
    announce_e    kept = phase.announce_mode;
    string        how;

    phase.announce_mode = announce_mode;
    if (announce_mode == ANNOUNCE_ON) how = "announced";
    else if (announce_mode == ANNOUNCE_OFF) how = "no announce";
    else how = "announce noise";
    begin_case($sformatf("stream switch every record with copies at W, window %0d, %s", span, how));
    for (int unsigned index = 0; index < count; index++) begin
      open_frame(case_stream(25 + index), MODE_LZSS, window, FRAME_LIMIT_MAX);
    end
    for (int unsigned record = 0; record < 12 * count; record++) begin
      int unsigned stream = case_stream(25 + record % count);
      bytes.delete();
      if (streams[stream].frame.bytes.size() < span + RATE_RECORD) begin
        random_bytes(bytes, RATE_RECORD);
      end else begin
        random_bytes(bytes, record / count % 2);
        copy_bytes(streams[stream].frame, bytes, RATE_RECORD - bytes.size(), span);
      end
      send_record(stream, bytes);
    end
    close_all();
    end_case({"distance W from lane 0", "distance W from lane 1"});
    phase.announce_mode = kept;
  endtask

  // Frame of a given mode
  task automatic open_as(input int unsigned stream, input kz_mode_e mode, input kz_window_e window);
    if (streams[stream].open && streams[stream].frame.mode != mode) close_frame(stream);
    if (!streams[stream].open) open_frame(stream, mode, window, FRAME_LIMIT_MAX);
  endtask

  // RAW and TS pass-through
  task automatic case_pass_through(input kz_window_e window);
    int unsigned  raw = case_stream(21);
    int unsigned  series = case_stream(22);
    int unsigned  coded_stream = case_stream(23);
    byte unsigned bytes[$];

    begin_case($sformatf("RAW and TS beats passed unchanged, window %0d", window_bytes(window)));
    for (int unsigned record = 0; record < 60; record++) begin
      open_as(raw, MODE_RAW, window);
      bytes.delete();
      random_bytes(bytes, RECORD_MIN + record % 6);
      send_record(raw, bytes);
      open_as(series, MODE_TS, window);
      bytes.delete();
      random_bytes(bytes, 1 + record % TS_RECORD_BYTES_MAX);
      send_record(series, bytes);
      open_as(coded_stream, MODE_LZSS, window);
      make_content(streams[coded_stream].frame, $urandom_range(40, RECORD_MIN), CONTENT_TEXT, 1'b0, 0,
                   bytes);
      send_record(coded_stream, bytes);
      if (record % 20 == 19) close_all();
    end
    close_all();
    end_case({"one-byte RAW beat passed", "one-byte TS beat passed"});
  endtask

  // Full output queue
  task automatic case_full_queue();
    phase_t setting = phase;
    int unsigned waits_before;
    string none[$];
    begin_case("full output queue, long stretches");
    setting.records = 400;
    setting.modes = 4'b1111;
    setting.windows = 3'b111;
    setting.limit_min = 256;
    setting.limit_max = 1024;
    setting.gap_percent = 0;
    setting.stall_percent = 0;
    setting.stretch_max = 0;
    phase = setting;
    held_waits = 0;
    held_taken = 0;
    fork
      run_generator();
      begin
        for (int unsigned hold = 0; hold < 3; hold++) begin
          wait (in_started);
          repeat ($urandom_range(200, 20)) @(posedge clk);
          waits_before = held_waits;
          hold_output = 1'b1;
          repeat (HOLD_CYCLES) @(posedge clk);
          hold_output = 1'b0;
          $display("%s case %s: output held %0d cycles, %0d input beats taken and %0d refused meanwhile",
                   NAME, current_case, HOLD_CYCLES, held_taken, held_waits - waits_before);
          if (held_waits == waits_before) fail("the input was never held back while the output was");
          held_taken = 0;
        end
      end
    join
    end_case(none);

    begin_case("full output queue, random stretches");
    setting.stretch_max = 200;
    phase = setting;
    held_waits = 0;
    run_generator();
    drain(current_case);
    if (held_waits == 0) fail("the input was never held back while the output was");
    end_case(none);
  endtask

  task automatic run_cases(input phase_t setting);
    kz_window_e largest = WINDOW_512;
    phase = setting;
    for (int unsigned code = 0; code < 3; code++) begin
      case_distance_window(kz_window_e'(code));
      case_window_wrap(kz_window_e'(code));
    end
    case_one_byte_beats(largest);
    case_distance_one(largest);
    case_distance_one(WINDOW_128);
    case_two_byte_failure(largest);
    case_review(largest);
    case_length_limit(largest);
    case_length_limit(WINDOW_128);
    case_record_ends(largest);
    case_frame_start(largest);
    case_pass_through(largest);
    case_switch_copies(largest, ANNOUNCE_ON);
    case_switch_copies(largest, ANNOUNCE_OFF);
    case_switch_copies(largest, ANNOUNCE_NOISE);
  endtask

  // ==========================================================================
  // RANDOM PHASES
  // ==========================================================================
  localparam int unsigned ALL = STREAM_COUNT;

  phase_t mixed = '{
      name: "mixed",
      records: SMALL ? 3000 : 5000,
      streams: ALL,
      switch_every: 0,
      run_max: 8,
      modes: 4'b1111,
      windows: 3'b111,
      limit_min: 256,
      limit_max: 4096,
      len_min: RECORD_MIN,
      len_max: RECORD_MAX,
      text_only: 0,
      gap_percent: 20,
      stall_percent: 20,
      stretch_max: 0,
      flush_percent: 3,
      announce_mode: ANNOUNCE_ON,
      measure_rate: 0,
      window_128_only: 0
  };
  phase_t long_runs = '{
      name: "back-to-back records of one stream",
      records: SMALL ? 600 : 1200,
      streams: ALL < 8 ? ALL : 8,
      switch_every: 0,
      run_max: 60,
      modes: 4'b1010,
      windows: 3'b111,
      limit_min: 1024,
      limit_max: 4096,
      len_min: RECORD_MIN,
      len_max: RECORD_MAX,
      text_only: 0,
      gap_percent: 5,
      stall_percent: 40,
      stretch_max: 0,
      flush_percent: 0,
      announce_mode: ANNOUNCE_NOISE,
      measure_rate: 0,
      window_128_only: 0
  };
  phase_t switching = '{
      name: "stream switch every record, no announce",
      records: SMALL ? 600 : 1500,
      streams: ALL < 16 ? ALL : 16,
      switch_every: 1,
      run_max: 1,
      modes: 4'b1111,
      windows: 3'b111,
      limit_min: 256,
      limit_max: 4096,
      len_min: RECORD_MIN,
      len_max: 120,
      text_only: 0,
      gap_percent: 0,
      stall_percent: 0,
      stretch_max: 0,
      flush_percent: 1,
      announce_mode: ANNOUNCE_OFF,
      measure_rate: 0,
      window_128_only: 0
  };
  phase_t switching_announced = '{
      name: "stream switch every record, announced",
      records: SMALL ? 600 : 1500,
      streams: ALL < 16 ? ALL : 16,
      switch_every: 1,
      run_max: 1,
      modes: 4'b1111,
      windows: 3'b111,
      limit_min: 256,
      limit_max: 4096,
      len_min: RECORD_MIN,
      len_max: 120,
      text_only: 0,
      gap_percent: 0,
      stall_percent: 0,
      stretch_max: 0,
      flush_percent: 1,
      announce_mode: ANNOUNCE_ON,
      measure_rate: 0,
      window_128_only: 0
  };
  phase_t full_frames = '{
      name: "4096-byte frames",
      records: SMALL ? 200 : 400,
      streams: ALL < 3 ? ALL : 3,
      switch_every: 0,
      run_max: 4,
      modes: 4'b0010,
      windows: 3'b111,
      limit_min: FRAME_LIMIT_MAX,
      limit_max: FRAME_LIMIT_MAX,
      len_min: 128,
      len_max: RECORD_MAX,
      text_only: 0,
      gap_percent: 10,
      stall_percent: 10,
      stretch_max: 0,
      flush_percent: 0,
      announce_mode: ANNOUNCE_ON,
      measure_rate: 0,
      window_128_only: 0
  };
  phase_t window_128 = '{
      name: "window 128 only",
      records: 800,
      streams: ALL < 8 ? ALL : 8,
      switch_every: 0,
      run_max: 6,
      modes: 4'b1010,
      windows: 3'b001,
      limit_min: 256,
      limit_max: 4096,
      len_min: RECORD_MIN,
      len_max: RECORD_MAX,
      text_only: 0,
      gap_percent: 0,
      stall_percent: 0,
      stretch_max: 0,
      flush_percent: 0,
      announce_mode: ANNOUNCE_ON,
      measure_rate: 0,
      window_128_only: 1
  };
  phase_t rate_one = '{
      name: "text logs, one stream",
      records: 600,
      streams: 1,
      switch_every: 0,
      run_max: 1,
      modes: 4'b0010,
      windows: 3'b100,
      limit_min: FRAME_LIMIT_MAX,
      limit_max: FRAME_LIMIT_MAX,
      len_min: RATE_RECORD,
      len_max: RATE_RECORD,
      text_only: 1,
      gap_percent: 0,
      stall_percent: 0,
      stretch_max: 0,
      flush_percent: 0,
      announce_mode: ANNOUNCE_ON,
      measure_rate: 1,
      window_128_only: 0
  };
  phase_t rate_switching = '{
      name: "text logs, stream switch every record",
      records: 600,
      streams: ALL < 16 ? ALL : 16,
      switch_every: 1,
      run_max: 1,
      modes: 4'b0010,
      windows: 3'b100,
      limit_min: FRAME_LIMIT_MAX,
      limit_max: FRAME_LIMIT_MAX,
      len_min: RATE_RECORD,
      len_max: RATE_RECORD,
      text_only: 1,
      gap_percent: 0,
      stall_percent: 0,
      stretch_max: 0,
      flush_percent: 0,
      announce_mode: ANNOUNCE_ON,
      measure_rate: 1,
      window_128_only: 0
  };
  phase_t steady = '{
      name: "beats every cycle",
      records: 0,
      streams: ALL,
      switch_every: 0,
      run_max: 1,
      modes: 4'b1111,
      windows: 3'b111,
      limit_min: FRAME_LIMIT_MAX,
      limit_max: FRAME_LIMIT_MAX,
      len_min: RECORD_MIN,
      len_max: RECORD_MAX,
      text_only: 0,
      gap_percent: 0,
      stall_percent: 0,
      stretch_max: 0,
      flush_percent: 0,
      announce_mode: ANNOUNCE_ON,
      measure_rate: 0,
      window_128_only: 0
  };

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    phase_t uneven;

    done_o           = 1'b0;
    errors           = 0;
    cycle            = 0;
    bank_count       = 1'b0;
    hold_output      = 1'b0;
    stretch_left     = 0;
    stretch_high     = 1'b0;
    current_case     = "";
    one_stream_rate  = 0.0;
    switching_rate   = 0.0;
    phase            = steady;
    rst_n            = 1'b0;
    announce         = '0;
    clear_model();
    repeat (3) @(posedge clk);
    #1ns;
    rst_n = 1'b1;
    @(posedge clk);

    // directed cases
    run_cases(steady);
    uneven               = steady;
    uneven.name          = "gaps, stalls and a noisy announce";
    uneven.gap_percent   = 25;
    uneven.stall_percent = 25;
    uneven.announce_mode = ANNOUNCE_NOISE;
    run_cases(uneven);
    phase = steady;
    case_full_queue();

    run_phase(mixed);
    run_phase(long_runs);
    run_phase(switching);
    run_phase(switching_announced);
    run_phase(full_frames);
    if (!SMALL) begin
      run_phase(window_128);
      run_phase(rate_one);
      run_phase(rate_switching);
    end

    // reset in traffic
    phase = mixed;
    fork
      run_generator();
      begin
        repeat ($urandom_range(6000, 1500)) @(posedge clk);
        #2ns;
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    resets++;
    reset_device();
    run_phase(mixed);

    $display(
        "%s: %0d cases, %0d frames, %0d tokens (%0d matches, longest %0d, %0d at distance W, %0d nearest of a tie, %0d cut at a record end), %0d beats passed, %0d reset in traffic",
        NAME, cases_run, frames_checked, tokens_checked, matches_checked, match_length_max,
        matches_at_window, ties_seen, cuts_seen, pass_checked, resets);
    foreach (reach[key]) $display("%s reached %s: %0d", NAME, key, reach[key]);
    if (match_length_max != MATCH_MAX || matches_at_window == 0 || ties_seen == 0 || cuts_seen == 0) begin
      fail("a required case was not reached");
    end
    done_o = 1'b1;
  end

endmodule
