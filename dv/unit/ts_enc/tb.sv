module tb;
  import kz_pkg::*;
  import kz_model_pkg::*;

  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned WATCHDOG_CYCLES = 4000000;
  localparam int unsigned QUEUE_BEATS = 200;  // beats generated ahead of the link
  localparam int unsigned WARM_BEATS = 200;  // beats of a measured phase not counted
  localparam int unsigned DRAIN_CYCLES = 20000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // ==========================================================================
  // DUT
  // ==========================================================================
  kz_announce_t announce;
  kz_beat_t     beat;
  logic         beat_valid;
  logic         beat_ready;
  kz_beat_t     out;
  logic         out_valid;
  logic         out_ready;
  logic         power_idle;

  kz_ts_enc u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .announce_i  (announce),
      .beat_i      (beat),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_o      (out),
      .beat_valid_o(out_valid),
      .beat_ready_i(out_ready),
      .power_idle_o(power_idle)
  );

  // ==========================================================================
  // PHASES
  // ==========================================================================
  typedef enum int {
    ANNOUNCE_ON,
    ANNOUNCE_OFF,
    ANNOUNCE_NOISE,
    ANNOUNCE_LATE
  } announce_mode_e;

  typedef enum int {
    MEASURE_NONE,
    MEASURE_NO_STALL,  // the input is never held
    MEASURE_OUTPUT_BOUND,  // the output is never idle
    MEASURE_RATE  // printed only
  } measure_e;

  typedef enum int {
    T_PERIODIC,
    T_EDGE,
    T_RANDOM,
    T_ZERO,
    T_WRAP,
    T_BACKWARDS,
    T_WORST,
    T_DRIFT,  // the period steps by a few ticks now and then
    T_NEAR,  // small residuals around the grid, every history case
    T_PATTERNS
  } t_pattern_e;

  typedef enum int {
    V_WALK,
    V_EDGE,
    V_RANDOM,
    V_CONST,
    V_WORST,
    V_PATTERNS
  } v_pattern_e;

  typedef struct {
    string          name;
    int unsigned    records;
    int unsigned    streams;
    bit             switch_every;
    int unsigned    run_max;        // records of one stream in a row, when not switching
    int unsigned    ts_percent;     // frames in a time-series mode
    int unsigned    frame_min;      // records of a frame
    int unsigned    frame_max;
    int unsigned    gap_percent;
    int unsigned    ready_percent;
    int unsigned    close_percent;  // closes of other streams between records
    announce_mode_e announce_mode;
    bit             small_codes;    // periodic timestamps and small value steps only
    bit             worst_codes;    // every record takes 70 bits
    measure_e       measure;
    bit             output_limits;  // the output may limit at times, so only own stalls fail
    int unsigned    pass_max;       // longest RAW or LZSS record
  } phase_t;

  phase_t          phase;

  // ==========================================================================
  // CHECK HELPERS
  // ==========================================================================
  int unsigned     errors;
  int unsigned     checks;
  longint unsigned cycle;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic string show(input kz_beat_t value);
    return $sformatf(
        "%s stream %0d lanes %b data %02h %02h first %0d%0d last %0d%0d mode %0d seq %0d first_ts %08h delta %08h raw %0d",
        value.kind.name(),
        value.stream,
        value.lane_valid,
        value.lane[0].data,
        value.lane[1].data,
        value.lane[0].rec_first,
        value.lane[1].rec_first,
        value.lane[0].rec_last,
        value.lane[1].rec_last,
        value.info.mode,
        value.info.seq,
        value.info.first_ts,
        value.info.start_delta,
        value.info.raw_len
    );
  endfunction

  always @(posedge clk) cycle++;

  // ==========================================================================
  // COVERAGE OF CODE EDGES
  // ==========================================================================
  // Residuals and zigzag values as the model's state sees them while records
  // are generated
  localparam int RES_EDGES[12] = '{
      -64,
      63,
      -65,
      64,
      -256,
      255,
      -257,
      256,
      -2048,
      2047,
      2048,
      -2049
  };
  localparam int unsigned Z_EDGES[8] = '{
      0,
      1,
      255,
      256,
      65535,
      65536,
      32'hFFFF_FFFF,
      32'hFFFF_FFFE
  };
  int unsigned res_edge_hits                                       [12];
  int unsigned z_edge_hits                                         [ 8];
  int unsigned wrap_records;  // timestamp below the previous one
  int unsigned wrap_crossings;  // a short step forward across 2^32
  int unsigned zero_anchor;  // nonzero residual while delta is 0
  int unsigned ramp_anchor;  // re-anchor on a ramp of residuals
  int unsigned class_hits                                          [ 5];
  int unsigned period_hits                                         [ 7];  // 1, 10, ..., 1,000,000

  function automatic void cover_record(input bit [31:0] r, input bit [31:0] z, input bit [31:0] t,
                                       input bit [31:0] prev_t, input bit [31:0] delta);
    foreach (RES_EDGES[i]) if (r == 32'(RES_EDGES[i])) res_edge_hits[i]++;
    foreach (Z_EDGES[i]) if (z == Z_EDGES[i]) z_edge_hits[i]++;
    if (t < prev_t) wrap_records++;
    if (t < prev_t && t - prev_t < 32'h0100_0000) wrap_crossings++;
    if (r != 0 && delta == 0) zero_anchor++;
    unique case (kz_ts_codec::residual_width(
        r
    ))
      0: class_hits[0]++;
      7: class_hits[1]++;
      9: class_hits[2]++;
      12: class_hits[3]++;
      default: class_hits[4]++;
    endcase
  endfunction

  // ==========================================================================
  // STREAMS (CLASSIFIER MODEL)
  // ==========================================================================
  class stream_gen;
    int unsigned           id;
    bit                    open;
    kz_model_mode_e        mode;
    bit             [ 1:0] window;
    bit             [13:0] seq;
    kz_ts_state            state;  // carried across frames
    kz_record              records                         [$];  // records of the open frame
    int unsigned           sent;
    kz_bytes_t             coded;
    kz_uints_t             ends;
    bit             [31:0] start_delta;
    bit             [31:0] first_ts;
    int unsigned           raw_len;
    t_pattern_e            t_pattern;
    v_pattern_e            v_pattern;
    bit             [31:0] period;
    bit             [31:0] base;
    int unsigned           step;
    bit             [31:0] last_v;

    function new(int unsigned id);
      this.id = id;
      state   = new();
    endfunction

    function void pick_patterns();
      int unsigned exponent = $urandom_range(6);
      period = 1;
      repeat (exponent) period = period * 10;
      base = $urandom;
      step = 0;
      if (phase.worst_codes) begin
        t_pattern = T_WORST;
        v_pattern = V_WORST;
      end else if (phase.small_codes) begin
        t_pattern = T_PERIODIC;
        v_pattern = V_WALK;
      end else begin
        t_pattern = t_pattern_e'($urandom_range(T_PATTERNS - 1));
        v_pattern = v_pattern_e'($urandom_range(V_PATTERNS - 1));
      end
      if (t_pattern == T_WRAP) base = 32'(0) - period * $urandom_range(40, 1);
      if (t_pattern == T_PERIODIC || t_pattern == T_WRAP) period_hits[exponent]++;
    endfunction

    function bit [31:0] jitter();
      int unsigned amount;
      if ($urandom_range(99) >= 5) return 0;
      amount = ($urandom_range(1) != 0) ? $urandom_range(60, 1) :
          $urandom_range((period / 20) + 1, 1);
      return ($urandom_range(1) != 0) ? amount : 32'(0) - amount;
    endfunction

    function bit [31:0] next_t(input bit [31:0] expect_t);
      bit [31:0] t;
      step++;
      unique case (t_pattern)
        T_PERIODIC, T_WRAP: t = base + period * step + jitter();
        T_BACKWARDS: t = base - period * step + jitter();
        T_EDGE: begin
          if ($urandom_range(3) == 0) t = expect_t;
          else t = expect_t + 32'(RES_EDGES[$urandom_range(11)]);
        end
        T_DRIFT: begin
          if ($urandom_range(15) == 0) begin
            period = ($urandom_range(1) != 0) ? period + $urandom_range(60, 1) :
                period - $urandom_range(60, 1);
          end
          base = base + period;
          t = base + jitter();
        end
        T_NEAR: begin
          t = expect_t;
          if ($urandom_range(1) != 0) t = expect_t + $urandom_range(16) - 8;
        end
        T_RANDOM: t = $urandom;
        T_ZERO: begin
          if ($urandom_range(9) == 0) base = base + $urandom_range(3);
          t = base;
        end
        default: begin
          t = expect_t + ((($urandom_range(1) != 0) ? 32'h0010_0000 : 32'hFFE0_0000) ^
                          32'($urandom_range(4095)));
        end
      endcase
      return t;
    endfunction

    function bit [31:0] next_v(input bit [31:0] prev_v);
      int signed d;
      unique case (v_pattern)
        V_WALK:   d = $urandom_range(600) - 300;
        V_EDGE: begin
          int signed edges[14] = '{
              0,
              1,
              -1,
              127,
              -128,
              128,
              -129,
              32767,
              -32768,
              32768,
              -32769,
              32'h7FFF_FFFF,
              32'h8000_0000,
              0
          };
          edges[13] = $urandom;
          d = edges[$urandom_range(13)];
        end
        V_RANDOM: return $urandom;
        V_CONST:  d = ($urandom_range(19) == 0) ? $urandom_range(2) : 0;
        default:  d = 32'h4000_0000 + $urandom_range(65535);
      endcase
      return prev_v + 32'(d);
    endfunction

    // The whole frame is made at OPEN and coded by the model, so that each
    // record's segment is known when the record is sent.
    function void open_frame(input int unsigned records_count);
      bit [31:0] prev_v, t, v, r;
      int unsigned ts_bits, value_bits;
      kz_ts_state work;
      kz_ts_state plan;

      open    = 1;
      window  = 2'($urandom_range(2));
      sent    = 0;
      raw_len = 0;
      records.delete();
      coded.delete();
      ends.delete();
      if ($urandom_range(99) < phase.ts_percent) begin
        mode = ($urandom_range(1) != 0) ? MODEL_TS : MODEL_TS_LZSS;
      end else begin
        mode = ($urandom_range(1) != 0) ? MODEL_RAW : MODEL_LZSS;
      end
      if (!kz_frame::is_ts(mode)) return;

      if ($urandom_range(4) == 0) pick_patterns();
      plan   = state.copy();
      prev_v = 0;
      for (int unsigned i = 0; i < records_count; i++) begin
        if (i == 0) begin
          t = next_t(base);
          plan.open(t);
        end else begin
          t = next_t(plan.grid());
        end
        v = next_v(prev_v);
        r = plan.residual(t);
        cover_record(r, kz_ts_codec::zigzag(v - prev_v), t, plan.prev_t, plan.delta);
        if (plan.step(t, r) == TS_RULE_RAMP) ramp_anchor++;
        prev_v = v;
        records.push_back(kz_record::make_ts(id, t, v));
      end
      first_ts    = records_count != 0 ? records[0].timestamp() : 0;
      start_delta = state.delta;
      work        = state;
      coded       = kz_ts_codec::encode(records, work, ends, ts_bits, value_bits);
    endfunction
  endclass

  stream_gen streams[STREAMS];

  // ==========================================================================
  // GENERATOR
  // ==========================================================================
  typedef struct {
    kz_beat_t beat;
    bit       record_start;  // first beat of a record or of the closes and opens ahead of it
    bit       tail;          // closes at the end of a phase
  } item_t;

  item_t       beat_queue          [      $];
  int unsigned announce_queue      [      $];
  kz_beat_t    expected            [      $];
  kz_record    sent_frames         [STREAMS] [$][$];  // records of TS frames in flight, per stream
  bit          tail;
  int unsigned stream_offset;
  int unsigned frames_generated;
  int unsigned ts_frames_generated;

  function automatic void push_item(input kz_beat_t value, inout bit record_start);
    item_t item;
    item.beat         = value;
    item.record_start = record_start;
    item.tail         = tail;
    beat_queue.push_back(item);
    record_start = 0;
  endfunction

  // Beats of one record or segment, two bytes each, lane 0 first, so that
  // only the last beat can hold one byte
  function automatic void split_beats(input int unsigned stream, input kz_bytes_t bytes,
                                      output kz_beat_t beats[$]);
    beats.delete();
    for (int unsigned i = 0; i < bytes.size(); i += LANES) begin
      kz_beat_t value = '0;
      value.kind              = BEAT_DATA;
      value.stream            = STREAM_W'(stream);
      value.lane_valid        = (i + 1 < bytes.size()) ? 2'b11 : 2'b01;
      value.lane[0].data      = bytes[i];
      value.lane[0].rec_first = i == 0;
      value.lane[0].rec_last  = i + 1 == bytes.size();
      if (i + 1 < bytes.size()) begin
        value.lane[1].data     = bytes[i+1];
        value.lane[1].rec_last = i + 2 == bytes.size();
      end
      beats.push_back(value);
    end
  endfunction

  // Segment lengths and one-byte beats seen
  int unsigned segment_hits[TS_RECORD_BYTES_MAX + 1];
  int unsigned pad_segments;  // pad byte ahead of a CLOSE
  int unsigned pass_records[2];  // RAW and LZSS records of even and odd length
  int unsigned single_coded;  // one-byte beats out that end a segment
  int unsigned single_passed;  // one-byte beats out that end a RAW or LZSS record
  string segment_counts;

  // Expected beats of a coded segment
  function automatic void expect_segment(input int unsigned stream, input kz_bytes_t bytes);
    kz_beat_t beats[$];
    segment_hits[bytes.size()]++;
    split_beats(stream, bytes, beats);
    foreach (beats[i]) expected.push_back(beats[i]);
  endfunction

  function automatic void emit_open(input int unsigned stream, inout bit record_start);
    stream_gen gen = streams[stream];
    kz_beat_t value = '0;
    int unsigned count = $urandom_range(phase.frame_max, phase.frame_min);
    gen.open_frame(count);
    value.kind        = BEAT_OPEN;
    value.stream      = STREAM_W'(stream);
    value.info.stream = STREAM_W'(stream);
    value.info.mode   = kz_mode_e'(gen.mode);
    value.info.window = kz_window_e'(gen.window);
    value.info.seq    = gen.seq;
    push_item(value, record_start);
    if (kz_frame::is_ts(gen.mode)) begin
      value.info.start_delta = gen.start_delta;
      sent_frames[stream].push_back(gen.records);
      ts_frames_generated++;
    end
    expected.push_back(value);
    frames_generated++;
    // pass-through frames take a random record count too
    if (!kz_frame::is_ts(gen.mode)) gen.ends.push_back(count);
  endfunction

  function automatic void emit_close(input int unsigned stream, inout bit record_start);
    stream_gen gen = streams[stream];
    kz_beat_t  value = '0;
    value.kind            = BEAT_CLOSE;
    value.stream          = STREAM_W'(stream);
    value.info.stream     = STREAM_W'(stream);
    value.info.mode       = kz_mode_e'(gen.mode);
    value.info.window     = kz_window_e'(gen.window);
    value.info.seq        = gen.seq;
    value.info.first_ts   = kz_frame::is_ts(gen.mode) ? gen.first_ts : $urandom;
    value.info.raw_len    = RAW_LEN_W'(gen.raw_len);
    value.info.resv_pages = FRAME_PAGES_W'($urandom_range(20, 1));
    push_item(value, record_start);
    if (kz_frame::is_ts(gen.mode)) begin
      if (gen.ends.size() > gen.records.size()) begin
        int unsigned from = gen.ends[gen.records.size()-1];
        expect_segment(stream, '{gen.coded[from]});
        pad_segments++;
      end
      value.info.start_delta = gen.start_delta;
    end
    expected.push_back(value);
    gen.open = 0;
    gen.seq++;
  endfunction

  function automatic bit frame_done(input int unsigned stream);
    stream_gen gen = streams[stream];
    if (kz_frame::is_ts(gen.mode)) return gen.sent >= gen.records.size();
    return gen.sent >= gen.ends[0];
  endfunction

  function automatic void emit_record(input int unsigned stream, inout bit record_start);
    stream_gen gen = streams[stream];
    if (kz_frame::is_ts(gen.mode)) begin
      kz_record    record = gen.records[gen.sent];
      int unsigned from = (gen.sent == 0) ? 0 : gen.ends[gen.sent-1];
      int unsigned to = gen.ends[gen.sent];
      kz_bytes_t   bytes;
      kz_beat_t    beats[$];
      for (int unsigned i = 0; i < RECORD_TS; i++) bytes.push_back(record.data[i]);
      split_beats(stream, bytes, beats);
      foreach (beats[i]) push_item(beats[i], record_start);
      bytes.delete();
      for (int unsigned i = from; i < to; i++) bytes.push_back(gen.coded[i]);
      expect_segment(stream, bytes);
      gen.raw_len += RECORD_TS;
    end else begin
      int unsigned length = $urandom_range(phase.pass_max, RECORD_MIN);
      kz_bytes_t   bytes;
      kz_beat_t    beats[$];
      for (int unsigned i = 0; i < length; i++) bytes.push_back(byte'($urandom));
      split_beats(stream, bytes, beats);
      foreach (beats[i]) begin
        push_item(beats[i], record_start);
        expected.push_back(beats[i]);
      end
      pass_records[length%2]++;
      gen.raw_len += length;
    end
    gen.sent++;
  endfunction

  // One record of the stream, with the CLOSE and OPEN it needs ahead of it
  function automatic void generate_record(input int unsigned stream);
    bit record_start = 1;
    announce_queue.push_back(stream);
    if (streams[stream].open && frame_done(stream)) emit_close(stream, record_start);
    if (!streams[stream].open) emit_open(stream, record_start);
    // a frame of no records now and then
    while (frame_done(
        stream
    )) begin
      emit_close(stream, record_start);
      emit_open(stream, record_start);
    end
    emit_record(stream, record_start);
  endfunction

  task automatic run_generator();
    int unsigned last_stream = STREAMS;
    int unsigned run = 0;
    for (int unsigned record = 0; record < phase.records; record++) begin
      int unsigned stream;
      while (beat_queue.size() > QUEUE_BEATS) @(negedge clk);
      if (!phase.switch_every && run != 0 && last_stream < STREAMS) begin
        stream = last_stream;
        run--;
      end else begin
        do begin
          stream = (stream_offset + $urandom_range(phase.streams - 1)) % STREAMS;
        end while (phase.streams > 1 && stream == last_stream);
        run = phase.switch_every ? 0 : $urandom_range(phase.run_max);
      end
      last_stream = stream;
      if ($urandom_range(99) < phase.close_percent) begin
        int unsigned other = $urandom_range(STREAMS - 1);
        bit none = 0;
        if (other != stream && streams[other].open && frame_done(other)) begin
          emit_close(other, none);
        end
      end
      generate_record(stream);
    end
    tail = 1;
    for (int unsigned stream = 0; stream < STREAMS; stream++) begin
      bit none = 0;
      while (streams[stream].open && !frame_done(stream)) emit_record(stream, none);
      if (streams[stream].open) emit_close(stream, none);
    end
    tail = 0;
  endtask

  // ==========================================================================
  // INPUT LINK AND ANNOUNCE
  // ==========================================================================
  // A beat is offered at the falling edge and taken at a rising edge with
  // ready high. The announce shows the stream of the next record whose first
  // beat has not been offered yet, as the classifier does.
  bit          beat_taken;
  bit          beat_tail;
  int unsigned late_left;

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
          beat_tail  = item.tail;
          beat_valid = 1'b1;
          if (item.record_start) begin
            void'(announce_queue.pop_front());
            late_left = $urandom_range(6);
          end
        end
      end
      unique case (phase.announce_mode)
        ANNOUNCE_ON: begin
          announce.valid  = announce_queue.size() != 0;
          announce.stream = announce_queue.size() != 0 ? STREAM_W'(announce_queue[0]) : '0;
        end
        ANNOUNCE_LATE: begin
          if (late_left != 0) late_left--;
          announce.valid  = announce_queue.size() != 0 && late_left == 0;
          announce.stream = announce_queue.size() != 0 ? STREAM_W'(announce_queue[0]) : '0;
        end
        ANNOUNCE_OFF: begin
          announce = '0;
        end
        default: begin
          announce.valid  = 1'($urandom_range(1));
          announce.stream = STREAM_W'($urandom);
        end
      endcase
    end
  endtask

  task automatic drive_ready();
    forever begin
      @(negedge clk);
      out_ready = $urandom_range(99) < phase.ready_percent;
    end
  endtask

  // ==========================================================================
  // MEASUREMENT
  // ==========================================================================
  // In a measured phase the input offers a beat every cycle and the output is
  // always ready, counted from the first beat after the warm-up to the last
  // beat before the closing tail of the phase. With short codes the output
  // never limits, so every cycle in which the input is held is a stall of the
  // encoder itself, and the input must take a beat in every cycle. Record
  // bytes then arrive at two a cycle less the share of OPEN and CLOSE beats.
  // With 70-bit records the output limits by construction (up to five beats
  // out for four in), so the input may wait, but only in cycles in which the
  // output sends a beat.
  int unsigned     in_beats;
  int unsigned     in_data;
  int unsigned     in_bytes;
  int unsigned     in_frame_beats;
  int unsigned     in_stalls;
  int unsigned     own_stalls;  // input held while the output sends nothing
  int unsigned     demand_reads;  // context reads not ahead of need, seen inside the encoder
  int unsigned     out_beats;
  int unsigned     out_idle_cycles;  // output idle while the input is held
  longint unsigned window_cycles;

  task automatic count_link();
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      if (beat_valid && !beat_tail) begin
        if (beat_ready) in_beats++;
        if (in_beats > WARM_BEATS) begin
          window_cycles++;
          if (beat_ready) begin
            if (beat.kind == BEAT_DATA) begin
              in_data++;
              in_bytes += $countones(beat.lane_valid);
            end else begin
              in_frame_beats++;
            end
          end else begin
            in_stalls++;
            if (!(out_valid && out_ready)) own_stalls++;
          end
          if (u_dut.u_ctx.read && u_dut.u_ctx.want_demand) demand_reads++;
          if (out_valid && out_ready) out_beats++;
          else if (!beat_ready) out_idle_cycles++;
        end
      end
    end
  endtask

  // ==========================================================================
  // OUTPUT CHECK AND ROUND TRIP
  // ==========================================================================
  int unsigned beats_checked;
  int unsigned frames_decoded;
  int unsigned records_decoded;
  bit          out_ts          [STREAMS];
  kz_bytes_t   out_payload     [STREAMS];

  task automatic round_trip(input kz_beat_t close_beat);
    int unsigned stream = close_beat.stream;
    kz_record decoded[$];
    kz_record want[$];
    string error;
    if (sent_frames[stream].size() == 0) begin
      fail($sformatf("stream %0d: CLOSE of a time-series frame that was not sent", stream));
      return;
    end
    want = sent_frames[stream].pop_front();
    error = kz_ts_codec::decode(
        out_payload[stream],
        close_beat.info.raw_len / RECORD_TS,
        close_beat.info.first_ts,
        close_beat.info.start_delta,
        stream,
        decoded
    );
    check(error == "", $sformatf(
          "stream %0d seq %0d: decode: %s", stream, close_beat.info.seq, error));
    check(decoded.size() == want.size(), $sformatf(
          "stream %0d: %0d records decoded, %0d sent", stream, decoded.size(), want.size()));
    foreach (want[i]) begin
      if (i >= decoded.size()) break;
      check(decoded[i].equals(want[i]), $sformatf(
            "stream %0d record %0d: decoded %s, sent %s",
            stream,
            i,
            decoded[i].to_string(),
            want[i].to_string()
            ));
    end
    frames_decoded++;
    records_decoded += want.size();
  endtask

  task automatic check_output();
    forever begin
      @(posedge clk);
      if (!rst_n || !(out_valid && out_ready)) continue;
      if (expected.size() == 0) begin
        fail($sformatf("beat not expected: %s", show(out)));
        continue;
      end
      begin
        kz_beat_t want = expected.pop_front();
        checks++;
        beats_checked++;
        if (out !== want) begin
          fail($sformatf(
               "beat %0d\n  got      %s\n  expected %s", beats_checked, show(out), show(want)));
        end
      end
      if (out.kind == BEAT_DATA && out.lane_valid == 2'b01) begin
        if (out_ts[out.stream]) single_coded++;
        else single_passed++;
      end
      unique case (out.kind)
        BEAT_OPEN: begin
          out_ts[out.stream] = out.info.mode == MODE_TS || out.info.mode == MODE_TS_LZSS;
          out_payload[out.stream].delete();
        end
        BEAT_CLOSE: begin
          if (out_ts[out.stream]) round_trip(out);
          out_ts[out.stream] = 0;
        end
        default: begin
          if (out_ts[out.stream]) begin
            out_payload[out.stream].push_back(out.lane[0].data);
            if (out.lane_valid[1]) out_payload[out.stream].push_back(out.lane[1].data);
          end
        end
      endcase
    end
  endtask

  // ==========================================================================
  // PHASE CONTROL
  // ==========================================================================
  task automatic idle_inputs();
    announce   = '0;
    beat       = '0;
    beat_valid = 1'b0;
    beat_tail  = 1'b0;
    out_ready  = 1'b0;
  endtask

  task automatic clear_model();
    for (int stream = 0; stream < STREAMS; stream++) begin
      streams[stream] = new(stream);
      streams[stream].pick_patterns();
      sent_frames[stream].delete();
      out_ts[stream] = 0;
      out_payload[stream].delete();
    end
    beat_queue.delete();
    announce_queue.delete();
    expected.delete();
    tail = 0;
  endtask

  task automatic start_threads();
    fork
      drive_link();
      drive_ready();
      count_link();
      check_output();
    join_none
  endtask

  task automatic wait_drained();
    int unsigned waited = 0;
    while (beat_queue.size() != 0 || beat_valid || expected.size() != 0 || !power_idle) begin
      @(negedge clk);
      waited++;
      if (waited > DRAIN_CYCLES) begin
        fail($sformatf(
             "not drained: %0d beats to send, %0d expected", beat_queue.size(), expected.size()));
        break;
      end
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic run_phase(input phase_t setup);
    phase = setup;
    stream_offset = $urandom_range(STREAMS - 1);
    in_beats = 0;
    in_data = 0;
    in_bytes = 0;
    in_frame_beats = 0;
    in_stalls = 0;
    own_stalls = 0;
    demand_reads = 0;
    out_beats = 0;
    out_idle_cycles = 0;
    window_cycles = 0;
    for (int stream = 0; stream < STREAMS; stream++) streams[stream].pick_patterns();
    run_generator();
    wait_drained();
    if (setup.measure inside {MEASURE_NO_STALL, MEASURE_RATE}) begin : print_rate
      real accepted = real'(in_data + in_frame_beats) / real'(window_cycles);
      real byte_rate = real'(in_bytes) / real'(window_cycles);
      real bound = real'(in_bytes) / real'(in_data + in_frame_beats);
      $display(
          "ts_enc %s: %0d input beats in %0d cycles, %0.4f beats per cycle; %0.4f input bytes per cycle against %0.4f with no stall; %0d input stall cycles, %0d of them without an output beat",
          setup.name, in_data + in_frame_beats, window_cycles, accepted, byte_rate, bound,
          in_stalls, own_stalls);
      check(window_cycles > 1000, {setup.name, ": measured window too short"});
      $display("ts_enc %s: %0d context reads on demand", setup.name, demand_reads);
    end
    unique case (setup.measure)
      MEASURE_NO_STALL: begin
        check(own_stalls == 0, $sformatf(
              "%s: input held in %0d cycles without an output beat", setup.name, own_stalls));
        if (!setup.output_limits) begin
          check(in_stalls == 0, $sformatf("%s: %0d input stall cycles", setup.name, in_stalls));
        end
        // With an exact announce and only time-series frames, every context
        // comes from the prefetch.
        if (setup.ts_percent == 100) begin
          check(demand_reads == 0, $sformatf(
                "%s: %0d context reads on demand although every stream was announced",
                setup.name,
                demand_reads
                ));
        end
      end
      MEASURE_OUTPUT_BOUND: begin
        real rate = real'(out_beats) / real'(window_cycles);
        real byte_rate = real'(in_bytes) / real'(window_cycles);
        $display(
            "ts_enc %s: %0d output beats in %0d cycles, %0.4f per cycle; %0.4f input bytes per cycle; %0d input stall cycles",
            setup.name, out_beats, window_cycles, rate, byte_rate, in_stalls);
        check(window_cycles > 1000, {setup.name, ": measured window too short"});
        check(out_idle_cycles == 0, $sformatf(
              "%s: output idle in %0d cycles although the input waits", setup.name, out_idle_cycles
              ));
      end
      MEASURE_RATE: begin
      end
      default: begin
        $display("ts_enc %s: %0d beats checked so far, %0d frames decoded", setup.name,
                 beats_checked, frames_decoded);
      end
    endcase
  endtask

  // ==========================================================================
  // PHASE TABLE
  // ==========================================================================
  phase_t switching = '{
      name: "TS, 16 streams switching every record",
      records: 6000,
      streams: 16,
      switch_every: 1,
      run_max: 0,
      ts_percent: 100,
      frame_min: 1,
      frame_max: 24,
      gap_percent: 0,
      ready_percent: 100,
      close_percent: 0,
      announce_mode: ANNOUNCE_ON,
      small_codes: 1,
      worst_codes: 0,
      measure: MEASURE_NO_STALL,
      output_limits: 0,
      pass_max: 40
  };
  phase_t switching_mixed = '{
      name: "TS and RAW/LZSS frames, 16 streams switching every record",
      records: 6000,
      streams: 16,
      switch_every: 1,
      run_max: 0,
      ts_percent: 50,
      frame_min: 1,
      frame_max: 24,
      gap_percent: 0,
      ready_percent: 100,
      close_percent: 0,
      announce_mode: ANNOUNCE_ON,
      small_codes: 1,
      worst_codes: 0,
      measure: MEASURE_NO_STALL,
      output_limits: 1,
      pass_max: 40
  };
  phase_t one_stream = '{
      name: "TS, one stream",
      records: 3000,
      streams: 1,
      switch_every: 0,
      run_max: 0,
      ts_percent: 100,
      frame_min: 100,
      frame_max: 512,
      gap_percent: 0,
      ready_percent: 100,
      close_percent: 0,
      announce_mode: ANNOUNCE_ON,
      small_codes: 1,
      worst_codes: 0,
      measure: MEASURE_NO_STALL,
      output_limits: 0,
      pass_max: 40
  };
  phase_t worst = '{
      name: "TS, 70-bit records, 8 streams switching every record",
      records: 3000,
      streams: 8,
      switch_every: 1,
      run_max: 0,
      ts_percent: 100,
      frame_min: 1,
      frame_max: 30,
      gap_percent: 0,
      ready_percent: 100,
      close_percent: 0,
      announce_mode: ANNOUNCE_ON,
      small_codes: 0,
      worst_codes: 1,
      measure: MEASURE_OUTPUT_BOUND,
      output_limits: 0,
      pass_max: 40
  };
  phase_t random_on = '{
      name: "random",
      records: 20000,
      streams: 64,
      switch_every: 0,
      run_max: 6,
      ts_percent: 75,
      frame_min: 0,
      frame_max: 40,
      gap_percent: 20,
      ready_percent: 70,
      close_percent: 5,
      announce_mode: ANNOUNCE_ON,
      small_codes: 0,
      worst_codes: 0,
      measure: MEASURE_NONE,
      output_limits: 0,
      pass_max: 40
  };
  phase_t random_long = '{
      name: "random, long runs of few streams",
      records: 8000,
      streams: 3,
      switch_every: 0,
      run_max: 60,
      ts_percent: 85,
      frame_min: 1,
      frame_max: 512,
      gap_percent: 10,
      ready_percent: 60,
      close_percent: 2,
      announce_mode: ANNOUNCE_LATE,
      small_codes: 0,
      worst_codes: 0,
      measure: MEASURE_NONE,
      output_limits: 0,
      pass_max: 40
  };
  phase_t random_off = '{
      name: "random without announce",
      records: 6000,
      streams: 12,
      switch_every: 1,
      run_max: 0,
      ts_percent: 80,
      frame_min: 0,
      frame_max: 20,
      gap_percent: 10,
      ready_percent: 50,
      close_percent: 10,
      announce_mode: ANNOUNCE_OFF,
      small_codes: 0,
      worst_codes: 0,
      measure: MEASURE_NONE,
      output_limits: 0,
      pass_max: 40
  };
  phase_t random_noise = '{
      name: "random with a false announce",
      records: 6000,
      streams: 6,
      switch_every: 0,
      run_max: 4,
      ts_percent: 80,
      frame_min: 0,
      frame_max: 30,
      gap_percent: 30,
      ready_percent: 85,
      close_percent: 10,
      announce_mode: ANNOUNCE_NOISE,
      small_codes: 0,
      worst_codes: 0,
      measure: MEASURE_NONE,
      output_limits: 0,
      pass_max: 40
  };

  phase_t switching_silent = '{
      name: "TS, 16 streams switching every record, no announce",
      records: 3000,
      streams: 16,
      switch_every: 1,
      run_max: 0,
      ts_percent: 100,
      frame_min: 1,
      frame_max: 24,
      gap_percent: 0,
      ready_percent: 100,
      close_percent: 0,
      announce_mode: ANNOUNCE_OFF,
      small_codes: 1,
      worst_codes: 0,
      measure: MEASURE_RATE,
      output_limits: 0,
      pass_max: 40
  };
  phase_t pass_through = '{
      name: "RAW and LZSS records of 4 to 256 bytes, 8 streams",
      records: 1500,
      streams: 8,
      switch_every: 0,
      run_max: 3,
      ts_percent: 0,
      frame_min: 1,
      frame_max: 12,
      gap_percent: 0,
      ready_percent: 100,
      close_percent: 0,
      announce_mode: ANNOUNCE_ON,
      small_codes: 0,
      worst_codes: 0,
      measure: MEASURE_NO_STALL,
      output_limits: 0,
      pass_max: RECORD_MAX
  };
  phase_t pass_held = '{
      name: "RAW, LZSS and TS records with the output held at random",
      records: 4000,
      streams: 8,
      switch_every: 0,
      run_max: 4,
      ts_percent: 50,
      frame_min: 1,
      frame_max: 30,
      gap_percent: 5,
      ready_percent: 30,
      close_percent: 5,
      announce_mode: ANNOUNCE_ON,
      small_codes: 0,
      worst_codes: 0,
      measure: MEASURE_NONE,
      output_limits: 0,
      pass_max: RECORD_MAX
  };

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    errors = 0;
    checks = 0;
    cycle  = 0;
    idle_inputs();
    phase = switching;
    clear_model();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1ns;
    rst_n = 1'b1;
    start_threads();

    run_phase(switching);
    run_phase(switching_mixed);
    run_phase(one_stream);
    run_phase(worst);
    run_phase(random_on);
    run_phase(random_long);
    run_phase(random_off);
    run_phase(random_noise);
    run_phase(switching_silent);
    run_phase(pass_through);
    run_phase(pass_held);

    // reset in mid-traffic, then a fresh run from zero state
    for (int unsigned round = 0; round < 3; round++) begin
      phase = random_on;
      fork
        run_generator();
        begin
          repeat ($urandom_range(8000, 500)) @(posedge clk);
          #($urandom_range(4, 1) * 1ns);
          rst_n = 1'b0;
        end
      join_any
      disable fork;
      idle_inputs();
      rst_n = 1'b0;
      repeat (2) @(posedge clk);
      clear_model();
      #1ns;
      rst_n = 1'b1;
      start_threads();
      run_phase(random_on);
    end

    $display(
        "ts_enc: %0d frames (%0d time-series), %0d beats checked, %0d frames and %0d records decoded",
        frames_generated, ts_frames_generated, beats_checked, frames_decoded, records_decoded);
    $display(
        "ts_enc: residual classes 0/7/9/12/32: %0d %0d %0d %0d %0d, %0d below the previous timestamp, %0d across the wrap, %0d re-anchors at zero delta, %0d on a ramp",
        class_hits[0], class_hits[1], class_hits[2], class_hits[3], class_hits[4], wrap_records,
        wrap_crossings, zero_anchor, ramp_anchor);
    foreach (RES_EDGES[i])
    check(res_edge_hits[i] != 0, $sformatf("residual %0d never coded", RES_EDGES[i]));
    foreach (Z_EDGES[i])
    check(z_edge_hits[i] != 0, $sformatf("zigzag value %0h never coded", Z_EDGES[i]));
    foreach (period_hits[i]) check(period_hits[i] != 0, $sformatf("period 10^%0d never used", i));
    check(wrap_records != 0 && wrap_crossings != 0 && zero_anchor != 0,
          "no timestamp going back, none across the wrap or no re-anchor at zero delta");
    check(ramp_anchor != 0, "no re-anchor on a ramp of residuals");
    foreach (segment_hits[i]) segment_counts = {segment_counts, $sformatf(" %0d", segment_hits[i])};
    $display(
        "ts_enc: segments of 0 to %0d bytes:%s; %0d pad bytes; %0d even and %0d odd RAW and LZSS records; %0d coded and %0d passed one-byte beats",
        TS_RECORD_BYTES_MAX, segment_counts, pad_segments, pass_records[0], pass_records[1],
        single_coded, single_passed);
    foreach (segment_hits[i]) check(segment_hits[i] != 0, $sformatf("no segment of %0d bytes", i));
    check(pad_segments != 0 && pass_records[0] != 0 && pass_records[1] != 0,
          "no pad byte, or no RAW or LZSS record of even or odd length");
    check(single_coded != 0 && single_passed != 0, "no one-byte beat at the output");
    if (errors == 0 && frames_decoded > 1000) begin
      $display("PASS ts_enc: %0d checks", checks);
    end else begin
      $error("FAIL ts_enc: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("FAIL ts_enc: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
