module tb;

  import kz_pkg::*;

  // ==========================================================================
  // SETTINGS
  // ==========================================================================
  localparam int unsigned TIMEOUT_EARLY = 32;  // OPEN beat may trail the open by this much
  localparam int unsigned TIMEOUT_LATE = 96;  // sweep and beat path latency
  localparam int unsigned PRESSURE_WINDOW = 400;
  localparam int unsigned WATCHDOG = 4_000_000;
  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned RETRY_CYCLES = 256;  // periodic re-check of a waiting record
  localparam int unsigned FAULT_DROP_CYCLES = 40;  // event to drop of a record on a FAULTED entry
  localparam real RATE_FLOOR = 0.95;  // input rate of release 1.0
  localparam real RATE_TARGET = 1.9;  // two-lane input rate
  localparam int unsigned RATE_TARGET_LEN = 80;  // shortest record length held to RATE_TARGET
  // Records of two beats leave exactly as fast as they are dispatched, so
  // nothing queues ahead of the beat port to cover the open of a frame after
  // a close. Their idle beat cycles may fall this soon after a CLOSE beat.
  localparam int unsigned CLOSE_SHADOW = 6;
  localparam int unsigned TWO_BEAT_RECORD = 4;
  localparam int unsigned STREAM_SLOTS = 16;  // tier entries of each stream

  typedef enum int {
    RES_EMPTY,
    RES_APPEND,
    RES_CLOSE,
    RES_OPEN
  } res_e;

  // ==========================================================================
  // DEVICE UNDER TEST
  // ==========================================================================
  logic                                  clk;
  logic                                  rst_n;
  logic                                  init_done;
  logic                                  port_block;
  logic              [  AXIS_DATA_W-1:0] s_axis_tdata;
  logic              [  AXIS_KEEP_W-1:0] s_axis_tkeep;
  logic                                  s_axis_tlast;
  logic              [     STREAM_W-1:0] s_axis_tid;
  logic                                  s_axis_tvalid;
  logic                                  s_axis_tready;
  kz_cfg_t                               cfg;
  kz_stream_cfg_t    [      STREAMS-1:0] stream_cfg;
  kz_cmd_t                               cmd;
  kz_announce_t                          announce;
  kz_beat_t                              beat;
  logic                                  beat_valid;
  logic                                  beat_ready;
  logic              [ PAGE_COUNT_W-1:0] hot_avail;
  logic                                  hot_resv_valid;
  logic              [FRAME_PAGES_W-1:0] hot_resv_pages;
  logic                                  check_valid;
  kz_frame_idx_t                         check_idx;
  logic                                  check_ready;
  logic                                  check_rsp_valid;
  kz_tier_entry_t                        check_rsp;
  logic                                  hotq_nonempty;
  kz_tier_evt_t                          tier_evt;
  logic                                  migrate_urgent;
  logic                                  drain_valid;
  kz_frame_idx_t                         drain_idx;
  logic                                  status_req_valid;
  logic              [     STREAM_W-1:0] status_req_stream;
  logic                                  status_rsp_valid;
  kz_stream_status_t                     status_rsp;
  logic                                  power_flush;
  logic                                  power_idle;
  logic                                  power_open;
  logic                                  power_wake;
  kz_count_t                             count;
  kz_irq_t                               irq;

  // The unit runs on a gated clock as in the top, enabled by its wake output
  // and the port requests, so that a flop that must move while the wake is
  // low shows up as a mismatch against the model.
  logic clk_enable;
  logic clk_enable_latched;
  logic dut_clk;

  assign clk_enable = power_wake || s_axis_tvalid || (cmd.op != CMD_NONE) || status_req_valid
                    || power_flush || check_rsp_valid || !rst_n;

  always_latch begin
    if (!clk) begin
      clk_enable_latched = clk_enable;
    end
  end

  assign dut_clk = clk && clk_enable_latched;

  kz_ingest u_dut (
      .clk_i                 (dut_clk),
      .rst_ni                (rst_n),
      .init_done_i           (init_done),
      .port_block_i          (port_block),
      .s_axis_tdata_i        (s_axis_tdata),
      .s_axis_tkeep_i        (s_axis_tkeep),
      .s_axis_tlast_i        (s_axis_tlast),
      .s_axis_tid_i          (s_axis_tid),
      .s_axis_tvalid_i       (s_axis_tvalid),
      .s_axis_tready_o       (s_axis_tready),
      .cfg_i                 (cfg),
      .stream_cfg_i          (stream_cfg),
      .cmd_i                 (cmd),
      .announce_o            (announce),
      .beat_o                (beat),
      .beat_valid_o          (beat_valid),
      .beat_ready_i          (beat_ready),
      .hot_avail_pages_i     (hot_avail),
      .hot_resv_valid_o      (hot_resv_valid),
      .hot_resv_pages_o      (hot_resv_pages),
      .tier_check_valid_o    (check_valid),
      .tier_check_idx_o      (check_idx),
      .tier_check_ready_i    (check_ready),
      .tier_check_rsp_valid_i(check_rsp_valid),
      .tier_check_rsp_i      (check_rsp),
      .tier_hotq_nonempty_i  (hotq_nonempty),
      .tier_evt_i            (tier_evt),
      .migrate_urgent_o      (migrate_urgent),
      .migrate_drain_valid_o (drain_valid),
      .migrate_drain_idx_o   (drain_idx),
      .status_req_valid_i    (status_req_valid),
      .status_req_stream_i   (status_req_stream),
      .status_rsp_valid_o    (status_rsp_valid),
      .status_rsp_o          (status_rsp),
      .power_flush_i         (power_flush),
      .power_idle_o          (power_idle),
      .power_open_o          (power_open),
      .power_wake_o          (power_wake),
      .count_o               (count),
      .irq_o                 (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  int unsigned cycle;
  int unsigned gated_cycles;  // cycles in which the unit's clock was stopped
  int unsigned errors;
  int unsigned checks;
  string       test_name;

  function automatic void fail(input string what);
    errors++;
    $error("[%0d] %s: %s", cycle, test_name, what);
  endfunction

  function automatic void expect_equal(input string what, input int unsigned seen,
                                       input int unsigned expected);
    checks++;
    if (seen != expected) begin
      fail($sformatf("%s is %0d, model %0d", what, seen, expected));
    end
  endfunction

  // ==========================================================================
  // MODEL RULES
  // ==========================================================================
  function automatic bit length_fits_mode(input kz_mode_e mode, input int len);
    if (mode == MODE_TS || mode == MODE_TS_LZSS) begin
      return len == 8;
    end
    return len >= 4 && len <= 256;
  endfunction

  function automatic int worst_bytes(input kz_mode_e mode, input int len);
    case (mode)
      MODE_RAW:  return len;
      MODE_LZSS: return len + (len + 7) / 8;
      MODE_TS:   return 9;
      default:   return 11;
    endcase
  endfunction

  function automatic int pages_for(input int bytes);
    return (bytes + 255) / 256;
  endfunction

  // Tier entry {stream, sequence[3:0]} of a frame
  function automatic kz_frame_idx_t entry_index(input int unsigned stream, input int unsigned seq);
    return kz_frame_idx_t'(stream * STREAM_SLOTS + seq % STREAM_SLOTS);
  endfunction

  function automatic int unsigned entry_stream(input kz_frame_idx_t idx);
    return 32'(idx) / STREAM_SLOTS;
  endfunction

  // ==========================================================================
  // RECORD AND FRAME MODEL
  // ==========================================================================
  class record_c;
    int unsigned  id;
    int unsigned  stream;
    byte unsigned data    [$];
    int unsigned  arrival;
  endclass

  record_c exp_q[$];

  // Arrival checks
  bit arr_busy;
  bit arr_bad;
  int unsigned arr_stream;
  int unsigned arr_count;
  byte unsigned arr_bytes[$];
  int unsigned record_ids;

  // Frames as the model sees them
  bit m_open[STREAMS];
  bit m_first[STREAMS];
  bit m_blocked[STREAMS];
  int unsigned m_seq[STREAMS];
  int unsigned m_next_seq[STREAMS];
  kz_mode_e m_mode[STREAMS];
  kz_window_e m_window[STREAMS];
  int unsigned m_raw[STREAMS];
  int unsigned m_wc[STREAMS];
  logic [31:0] m_ts[STREAMS];
  int unsigned m_open_cycle[STREAMS];

  // Expected counts
  int unsigned exp_accepted;
  int unsigned exp_format;
  int unsigned exp_tid;
  int unsigned exp_mode;
  int unsigned exp_disabled;
  int unsigned exp_blocked;
  int unsigned exp_overflow;
  int unsigned overflow_ids[$];  // ids of the records the model takes as dropped for room
  int unsigned frames_closed;
  int unsigned frames_resv_total;
  int unsigned closes_limit;
  int unsigned closes_flush;
  int unsigned closes_timeout;
  int unsigned closes_pressure;

  // Counts seen at the ports
  int unsigned dut_count[COUNTERS];
  int unsigned dut_irq_drop;
  int unsigned dut_irq_blocked;
  int unsigned resv_total;

  // Close permissions of the test in progress
  bit allow_overflow;
  bit allow_pressure;
  int unsigned flush_perm[STREAMS];  // flush requests not yet matched by a close
  int unsigned flush_cycle;
  bit flush_active;
  int unsigned final_q[$];
  int unsigned last_urgent_cycle;
  bit urgent_seen;

  // Tier table and hot tier models
  kz_tier_state_e tier_state[FRAMES];
  kz_tier_state_e commit_state;
  int unsigned check_log[FRAMES];
  int unsigned drain_log[FRAMES];
  int hot_free;
  int hot_reserved;
  int unsigned migrate_delay;  // cycles from a CLOSE until its pages are free
  int hot_pages_q[$];
  int unsigned hot_due_q[$];
  bit hotq_force;

  // Port activity
  int unsigned ready_percent;
  int unsigned gap_percent;
  int unsigned check_ready_percent;
  bit rsp_pending;
  kz_frame_idx_t rsp_idx;
  int unsigned tready_low_run;
  int unsigned tready_low_max;
  bit event_stale;

  // Throughput window
  bit measure;
  int unsigned meas_first;
  int unsigned meas_last;
  int unsigned meas_data;
  int unsigned meas_bytes;
  int unsigned one_byte_beats;
  int unsigned follows_append;  // records started behind an append
  int unsigned follows_open;  // records started behind a frame open
  int unsigned follows_forward;  // of those, records of the same stream
  int unsigned meas_idle;
  int unsigned meas_idle_run;
  int unsigned meas_idle_far;  // idle cycles away from a frame close
  int unsigned meas_idle_far_run;
  int unsigned meas_close_cycle;
  int unsigned meas_other;
  int unsigned meas_records;
  int unsigned meas_lead_short;
  int unsigned announce_run;
  int unsigned announce_stream;

  // Beat collection
  bit open_pending;
  kz_frame_info_t open_info;
  int unsigned rx_stream;
  bit rx_in_record;
  byte unsigned rx_bytes[$];

  function automatic void model_reset();
    exp_q.delete();
    arr_busy = 0;
    arr_bad  = 0;
    arr_bytes.delete();
    for (int s = 0; s < STREAMS; s++) begin
      m_open[s]     = 0;
      m_first[s]    = 0;
      m_blocked[s]  = 0;
      m_seq[s]      = 0;
      m_next_seq[s] = 0;
      m_mode[s]     = MODE_RAW;
      m_window[s]   = WINDOW_128;
      m_raw[s]      = 0;
      m_wc[s]       = 0;
      m_ts[s]       = '0;
      flush_perm[s] = 0;
    end
    for (int i = 0; i < FRAMES; i++) begin
      tier_state[i] = TIER_EMPTY;
      check_log[i]  = 0;
      drain_log[i]  = 0;
    end
    for (int i = 0; i < COUNTERS; i++) begin
      dut_count[i] = 0;
    end
    exp_accepted = 0;
    exp_format   = 0;
    exp_tid      = 0;
    exp_mode     = 0;
    exp_disabled = 0;
    exp_blocked  = 0;
    exp_overflow = 0;
    overflow_ids.delete();
    frames_closed     = 0;
    frames_resv_total = 0;
    closes_limit      = 0;
    closes_flush      = 0;
    closes_timeout    = 0;
    closes_pressure   = 0;
    dut_irq_drop      = 0;
    dut_irq_blocked   = 0;
    resv_total        = 0;
    allow_overflow    = 0;
    allow_pressure    = 0;
    flush_active      = 0;
    final_q.delete();
    urgent_seen   = 0;
    commit_state  = TIER_COLD;
    hot_free      = PAGES;
    hot_reserved  = 0;
    migrate_delay = 0;
    hot_pages_q.delete();
    hot_due_q.delete();
    hotq_force   = 0;
    open_pending = 0;
    rx_in_record = 0;
    rx_bytes.delete();
    measure        = 0;
    tready_low_run = 0;
    tready_low_max = 0;
  endfunction

  // Arrival rules applied to each beat taken at the port
  function automatic void arrival_beat(input logic [31:0] data, input logic [3:0] keep,
                                       input logic last, input int unsigned id);
    int unsigned bytes;
    record_c     rec;
    if (arr_busy && id != arr_stream) begin
      exp_tid++;
      arr_busy = 0;
    end
    if (!arr_busy) begin
      arr_busy   = 1;
      arr_bad    = 0;
      arr_stream = id;
      arr_count  = 0;
      arr_bytes.delete();
    end
    if (!last && keep != 4'b1111) begin
      arr_bad = 1;
    end
    if (last && !(keep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111})) begin
      arr_bad = 1;
    end
    bytes = keep[3] ? 4 : keep[2] ? 3 : keep[1] ? 2 : 1;
    arr_count += bytes;
    if (arr_count > 256) begin
      arr_bad = 1;
    end
    if (!arr_bad) begin
      for (int i = 0; i < bytes; i++) begin
        arr_bytes.push_back(data[8*i+:8]);
      end
    end
    if (last) begin
      if (arr_bad || arr_count < 4) begin
        exp_format++;
      end else begin
        rec         = new();
        rec.id      = record_ids++;
        rec.stream  = arr_stream;
        rec.data    = arr_bytes;
        rec.arrival = cycle;
        exp_q.push_back(rec);
        exp_accepted++;
      end
      arr_busy = 0;
    end
  endfunction

  // Settles the head of the queue: drops at dispatch are taken here, and the
  // next record's step (append, close first, or open) is returned.
  function automatic res_e resolve_head(output record_c head);
    int unsigned    s;
    int unsigned    len;
    kz_stream_cfg_t scfg;
    forever begin
      if (exp_q.size() == 0) begin
        head = null;
        return RES_EMPTY;
      end
      head = exp_q[0];
      s    = head.stream;
      len  = head.data.size();
      if (m_open[s]) begin
        if (m_raw[s] + len <= cfg.frame_limit) begin
          if (!length_fits_mode(m_mode[s], len)) begin
            exp_mode++;
            void'(exp_q.pop_front());
            continue;
          end
          return RES_APPEND;
        end
        return RES_CLOSE;
      end
      scfg = stream_cfg[s];
      if (!scfg.enable) begin
        exp_disabled++;
        void'(exp_q.pop_front());
        continue;
      end
      if (!length_fits_mode(scfg.mode, len)) begin
        exp_mode++;
        void'(exp_q.pop_front());
        continue;
      end
      if (tier_state[entry_index(s, m_next_seq[s])] == TIER_FAULTED) begin
        exp_blocked++;
        m_blocked[s] = 1;
        void'(exp_q.pop_front());
        continue;
      end
      return RES_OPEN;
    end
  endfunction

  function automatic bit same_bytes(input record_c rec, input byte unsigned bytes[$]);
    if (rec.data.size() != bytes.size()) begin
      return 0;
    end
    foreach (bytes[i]) begin
      if (rec.data[i] != bytes[i]) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic void model_open(input int unsigned s, input kz_frame_info_t info);
    kz_frame_idx_t idx;
    kz_frame_idx_t next;
    checks++;
    if (32'(info.stream) != s || info.seq != SEQ_W'(m_next_seq[s])
        || info.mode != stream_cfg[s].mode || info.window != stream_cfg[s].window
        || info.start_delta != 0) begin
      fail($sformatf(
           "OPEN of stream %0d: seq %0d mode %0d window %0d, model seq %0d mode %0d window %0d",
           s,
           info.seq,
           info.mode,
           info.window,
           m_next_seq[s],
           stream_cfg[s].mode,
           stream_cfg[s].window
           ));
    end
    idx  = entry_index(s, m_next_seq[s]);
    next = entry_index(s, m_next_seq[s] + 1);
    if (check_log[idx] == 0) begin
      fail($sformatf(
           "OPEN of stream %0d seq %0d without a tier check of entry %0d", s, m_next_seq[s], idx));
    end else begin
      check_log[idx]--;
    end
    if (drain_log[next] == 0) begin
      fail($sformatf(
           "OPEN of stream %0d seq %0d without a drain of entry %0d", s, m_next_seq[s], next));
    end else begin
      drain_log[next]--;
    end
    m_open[s]       = 1;
    m_first[s]      = 1;
    m_blocked[s]    = 0;
    m_seq[s]        = m_next_seq[s];
    m_next_seq[s]   = (m_next_seq[s] + 1) % (1 << SEQ_W);
    m_mode[s]       = stream_cfg[s].mode;
    m_window[s]     = stream_cfg[s].window;
    m_raw[s]        = 0;
    m_wc[s]         = HDR_BYTES + TAIL_BYTES;
    m_open_cycle[s] = cycle;
  endfunction

  function automatic void model_append(input record_c rec);
    int unsigned s;
    s = rec.stream;
    if (m_first[s]) begin
      m_ts[s]    = {rec.data[3], rec.data[2], rec.data[1], rec.data[0]};
      m_first[s] = 0;
    end
    m_raw[s] += rec.data.size();
    m_wc[s] += worst_bytes(m_mode[s], rec.data.size());
  endfunction

  // A whole record arrived on the beat port, with or without an OPEN
  function automatic void model_record(input int unsigned s, input byte unsigned bytes[$],
                                       input bit opened, input kz_frame_info_t info);
    record_c head;
    res_e    res;
    checks++;
    forever begin
      res = resolve_head(head);
      if (res == RES_EMPTY) begin
        fail($sformatf(
             "record of stream %0d, %0d bytes, that the model does not hold", s, bytes.size()));
        return;
      end
      if (head.stream == s && same_bytes(head, bytes)) begin
        // A record that came after a flush command follows every close the
        // command asked for.
        if (flush_active && head.arrival > flush_cycle + 2) begin
          flush_active = 0;
          for (int i = 0; i < STREAMS; i++) begin
            flush_perm[i] = 0;
          end
        end
        if (opened && res != RES_OPEN) begin
          fail($sformatf(
               "OPEN before record %0d of stream %0d where the model %s",
               head.id,
               s,
               res == RES_APPEND ? "appends" : "closes first"
               ));
        end else if (!opened && res != RES_APPEND) begin
          fail($sformatf(
               "record %0d of stream %0d without OPEN where the model %s",
               head.id,
               s,
               res == RES_OPEN ? "opens" : "closes first"
               ));
        end
        if (opened) begin
          model_open(s, info);
        end
        model_append(head);
        void'(exp_q.pop_front());
        return;
      end
      if (allow_overflow) begin
        overflow_ids.push_back(head.id);
        exp_overflow++;
        void'(exp_q.pop_front());
        continue;
      end
      fail($sformatf(
           "record of stream %0d, %0d bytes, is not the model's next record %0d (stream %0d, %0d bytes)",
           s,
           bytes.size(),
           head.id,
           head.stream,
           head.data.size()
           ));
      void'(exp_q.pop_front());
      return;
    end
  endfunction

  function automatic int unsigned open_count();
    int unsigned n;
    n = 0;
    for (int s = 0; s < STREAMS; s++) begin
      n += m_open[s];
    end
    return n;
  endfunction

  function automatic bit timeout_close_ok(input int unsigned s);
    return cfg.timeout != 0 && cycle + TIMEOUT_EARLY >= m_open_cycle[s] + cfg.timeout;
  endfunction

  function automatic void model_close(input int unsigned s, input kz_frame_info_t info);
    record_c head;
    res_e    res;
    int      alloc;
    checks++;
    if (port_block) fail($sformatf("CLOSE of stream %0d while the port is blocked", s));
    if (!m_open[s]) begin
      fail($sformatf("CLOSE of stream %0d, which has no open frame", s));
      return;
    end
    if (32'(info.stream) != s || info.mode != m_mode[s] || info.window != m_window[s]
        || info.seq != SEQ_W'(m_seq[s]) || info.raw_len != RAW_LEN_W'(m_raw[s])
        || info.first_ts != m_ts[s] || info.resv_pages != FRAME_PAGES_W'(pages_for(
            m_wc[s]
        )) || info.start_delta != 0) begin
      fail($sformatf(
           {
             "CLOSE of stream %0d: seq %0d raw %0d ts %08h resv %0d mode %0d window %0d, ",
             "model seq %0d raw %0d ts %08h resv %0d mode %0d window %0d"
           },
           s,
           info.seq,
           info.raw_len,
           info.first_ts,
           info.resv_pages,
           info.mode,
           info.window,
           m_seq[s],
           m_raw[s],
           m_ts[s],
           pages_for(
               m_wc[s]
           ),
           m_mode[s],
           m_window[s]
           ));
    end

    // Reason
    res = resolve_head(head);
    if (final_q.size() != 0) begin
      if (final_q[0] != s) begin
        fail($sformatf("final flush closed stream %0d, model expects stream %0d", s, final_q[0]));
      end else begin
        void'(final_q.pop_front());
      end
      closes_flush++;
    end else if (res == RES_CLOSE && head.stream == s) begin
      closes_limit++;
    end else if (flush_perm[s] != 0) begin
      flush_perm[s]--;
      closes_flush++;
    end else if (timeout_close_ok(s)) begin
      closes_timeout++;
    end else if (allow_pressure && urgent_seen && cycle <= last_urgent_cycle + PRESSURE_WINDOW) begin
      if (res != RES_EMPTY && m_open[head.stream] && head.stream == s && open_count() > 1) begin
        fail($sformatf(
             "pressure closed stream %0d, whose record waits, while other frames are open", s));
      end
      closes_pressure++;
    end else begin
      while (allow_overflow && res != RES_EMPTY && !(res == RES_CLOSE && head.stream == s)) begin
        overflow_ids.push_back(head.id);
        exp_overflow++;
        void'(exp_q.pop_front());
        res = resolve_head(head);
      end
      if (res == RES_CLOSE && head.stream == s) begin
        closes_limit++;
      end else begin
        fail($sformatf(
             "CLOSE of stream %0d (raw %0d) has no reason in the model, head %0s",
             s,
             m_raw[s],
             res == RES_EMPTY ? "none" : $sformatf(
                 "%0d of stream %0d, %0d bytes, step %0d",
                 head.id,
                 head.stream,
                 head.data.size(),
                 res
             )
             ));
      end
    end

    // Frame builder and tier table as the testbench plays them
    alloc = pages_for(HDR_BYTES + 32'(info.raw_len));
    if (alloc > info.resv_pages) begin
      fail($sformatf(
           "frame of %0d bytes needs %0d pages, %0d reserved", info.raw_len, alloc, info.resv_pages
           ));
    end
    hot_reserved -= 32'(info.resv_pages);
    hot_free -= alloc;
    hot_pages_q.push_back(alloc);
    hot_due_q.push_back(cycle + migrate_delay);
    tier_state[entry_index(s, m_seq[s])] = commit_state;
    frames_resv_total += 32'(info.resv_pages);
    frames_closed++;
    m_open[s] = 0;
  endfunction

  // Link rules of a beat into the time-series encoder
  function automatic void check_lanes(input kz_beat_t b);
    checks++;
    if (!(b.lane_valid inside {2'b01, 2'b11})) begin
      fail($sformatf("DATA beat with lane_valid %02b", b.lane_valid));
      return;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (b.lane[lane].is_match || b.lane[lane].dist_m1 != 0 || b.lane[lane].len_m3 != 0) begin
        fail($sformatf("token fields set in lane %0d of an ingest beat", lane));
      end
      if (!b.lane_valid[lane] && b.lane[lane] != '0) begin
        fail($sformatf("empty lane %0d not zero", lane));
      end
    end
    if (b.lane[1].rec_first) begin
      fail("rec_first in lane 1");
    end
    if (b.lane[0].rec_first == rx_in_record) begin
      fail(rx_in_record ? "record starts inside a record" : "DATA beat outside a record");
    end
    if (b.lane_valid == 2'b01 && !b.lane[0].rec_last) begin
      fail("one-byte beat that does not end its record");
    end
    if (b.lane_valid == 2'b11 && b.lane[0].rec_last) begin
      fail("rec_last in lane 0 of a two-byte beat");
    end
    if (rx_in_record && 32'(b.stream) != rx_stream) begin
      fail($sformatf("record of stream %0d continues on stream %0d", rx_stream, b.stream));
    end
  endfunction

  function automatic void check_empty(input kz_beat_t b);
    checks++;
    if (b.lane_valid != '0 || b.lane != '0) begin
      fail($sformatf("%s beat with lanes filled", b.kind.name()));
    end
    if (rx_in_record) begin
      fail($sformatf("%s beat inside a record", b.kind.name()));
    end
  endfunction

  function automatic void model_beat(input kz_beat_t b);
    unique case (b.kind)
      BEAT_OPEN: begin
        check_empty(b);
        if (open_pending) begin
          fail("two OPEN beats without a record between them");
        end
        open_pending = 1;
        open_info    = b.info;
      end
      BEAT_CLOSE: begin
        check_empty(b);
        model_close(32'(b.stream), b.info);
      end
      default: begin
        check_lanes(b);
        for (int lane = 0; lane < LANES; lane++) begin
          if (b.lane_valid[lane]) begin
            if (b.lane[lane].rec_first) begin
              rx_bytes.delete();
              rx_stream    = 32'(b.stream);
              rx_in_record = 1;
              if (open_pending && open_info.stream != b.stream) begin
                fail("OPEN of another stream before a record");
              end
            end
            checks++;
            if (rx_bytes.size() % 2 != lane) begin
              fail($sformatf("byte %0d of a record of stream %0d in lane %0d", rx_bytes.size(),
                             rx_stream, lane));
            end
            rx_bytes.push_back(b.lane[lane].data);
            if (b.lane[lane].rec_last) begin
              model_record(rx_stream, rx_bytes, open_pending, open_info);
              open_pending = 0;
              rx_in_record = 0;
            end
          end
        end
      end
    endcase
  endfunction

  // ==========================================================================
  // PORT MODELS
  // ==========================================================================
  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  keep;
    logic        last;
    logic [5:0]  id;
  } axis_beat_t;

  axis_beat_t axis_q[$];

  // AXI4-Stream source
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_tvalid <= 1'b0;
      s_axis_tdata  <= '0;
      s_axis_tkeep  <= '0;
      s_axis_tlast  <= 1'b0;
      s_axis_tid    <= '0;
    end else if (!s_axis_tvalid || s_axis_tready) begin
      if (s_axis_tvalid) begin
        void'(axis_q.pop_front());
      end
      if (axis_q.size() != 0 && $urandom_range(99) >= gap_percent) begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= axis_q[0].data;
        s_axis_tkeep  <= axis_q[0].keep;
        s_axis_tlast  <= axis_q[0].last;
        s_axis_tid    <= axis_q[0].id;
      end else begin
        s_axis_tvalid <= 1'b0;
      end
    end
  end

  // Monitors and responders, in one block so that the order is fixed
  always @(posedge clk) begin
    int unsigned next_avail;
    if (rst_n) begin
      cycle++;
      if (!clk_enable_latched) begin
        gated_cycles++;
      end
      if (cycle > WATCHDOG) begin
        $fatal(1, "cycle watchdog expired in %s", test_name);
      end

      // counters
      for (int i = 0; i < COUNTERS; i++) begin
        dut_count[i] += count[COUNTERS-1-i];
      end
      dut_irq_drop += irq.drop;
      dut_irq_blocked += irq.stream_blocked;

      // ingest port
      if (s_axis_tvalid && s_axis_tready) begin
        arrival_beat(s_axis_tdata, s_axis_tkeep, s_axis_tlast, 32'(s_axis_tid));
      end
      if (s_axis_tvalid && !s_axis_tready) begin
        tready_low_run++;
        if (tready_low_run > tready_low_max) begin
          tready_low_max = tready_low_run;
        end
      end else begin
        tready_low_run = 0;
      end

      // reservations
      if (hot_resv_valid) begin
        resv_total += 32'(hot_resv_pages);
        hot_reserved += 32'(hot_resv_pages);
        if (hot_free - hot_reserved < 0) begin
          fail("hot tier model reserved past its free pages");
        end
      end

      // tier checks and drains
      if (rsp_pending) begin
        rsp_pending = 0;
      end
      if (check_valid && check_ready) begin
        rsp_pending = 1;
        rsp_idx     = check_idx;
        check_log[check_idx]++;
        // A check that finds the entry HOT or MIGRATING, as after a requeue, ends the block.
        if (tier_state[check_idx] == TIER_HOT || tier_state[check_idx] == TIER_MIGRATING) begin
          m_blocked[entry_stream(check_idx)] = 0;
        end
      end
      if (drain_valid) begin
        drain_log[drain_idx]++;
      end
      // The unit answers every tier event with an entry check, so no port
      // shows its kind. Each event sent must therefore carry the kind that
      // the table sends for the entry's new state.
      if (tier_evt.valid && !event_stale) begin
        checks++;
        if (!(tier_evt.kind == TIER_EVT_SWAP && tier_state[tier_evt.idx] == TIER_COLD)
            && !(tier_evt.kind == TIER_EVT_FAULT && tier_state[tier_evt.idx] == TIER_FAULTED)) begin
          fail($sformatf("%s event sent for entry %0d, which is %s", tier_evt.kind.name(),
                         tier_evt.idx, tier_state[tier_evt.idx].name()));
        end
      end
      if (migrate_urgent && !hotq_nonempty) begin
        urgent_seen       = 1;
        last_urgent_cycle = cycle;
      end

      // beat port
      if (beat_valid && beat_ready) begin
        model_beat(beat);
        if (beat.kind == BEAT_DATA && beat.lane_valid == 2'b01) begin
          one_byte_beats++;
        end
        if (measure) begin
          if (beat.kind == BEAT_DATA) begin
            if (meas_data == 0) begin
              meas_first = cycle;
            end
            meas_idle += meas_idle_run;
            meas_idle_far += meas_idle_far_run;
            meas_idle_run = 0;
            meas_idle_far_run = 0;
            meas_data++;
            meas_bytes += 32'(beat.lane_valid[0]) + 32'(beat.lane_valid[1]);
            meas_last = cycle;
            if (beat.lane[0].rec_first) begin
              meas_records++;
              if (meas_records > 1 && !(announce_stream == 32'(beat.stream) && announce_run >= 2)) begin
                meas_lead_short++;
              end
            end
          end else if (meas_data != 0) begin
            meas_other++;
          end
          if (beat.kind == BEAT_CLOSE) begin
            meas_close_cycle = cycle;
          end
        end
      end else if (measure && meas_data != 0) begin
        meas_idle_run++;
        if (cycle > meas_close_cycle + CLOSE_SHADOW) begin
          meas_idle_far_run++;
        end
      end
      if (announce.valid && 32'(announce.stream) == announce_stream) begin
        announce_run++;
      end else begin
        announce_run    = announce.valid ? 1 : 0;
        announce_stream = 32'(announce.stream);
      end

      // late timeout, not counted while the port is blocked
      if (cfg.timeout != 0 && !port_block) begin
        for (int s = 0; s < STREAMS; s++) begin
          if (m_open[s] && cycle == m_open_cycle[s] + 2 * cfg.timeout + TIMEOUT_LATE) begin
            fail($sformatf(
                 "frame of stream %0d still open %0d cycles after its OPEN",
                 s,
                 cycle - m_open_cycle[s]
                 ));
          end
        end
      end

      // migration of committed frames, in commit order
      while (hot_due_q.size() != 0 && hot_due_q[0] <= cycle) begin
        hot_free += hot_pages_q.pop_front();
        void'(hot_due_q.pop_front());
      end

      next_avail = (hot_free - hot_reserved < 0) ? 0 : hot_free - hot_reserved;
      next_avail = next_avail > PAGES ? PAGES : next_avail;
      hot_avail       <= PAGE_COUNT_W'(next_avail);
      hotq_nonempty   <= hotq_force || hot_due_q.size() != 0;
      check_rsp_valid <= rsp_pending;
      check_rsp       <= '0;
      check_rsp.state <= tier_state[rsp_idx];
      check_ready     <= $urandom_range(99) < check_ready_percent;
      beat_ready      <= $urandom_range(99) < ready_percent;
    end
  end

  // Dispatch paths reached, sampled in the middle of the cycle, where the
  // classifier's decisions have settled
  always @(negedge clk) begin
    if (rst_n && u_dut.u_class.follow) begin
      if (u_dut.u_class.open_commit) begin
        follows_open++;
      end else begin
        follows_append++;
      end
      follows_forward += 32'(u_dut.u_class.buf_class_next_i.stream == u_dut.u_class.stream);
    end
  end

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  function automatic void push_beats(input int unsigned stream, input byte unsigned bytes[$],
                                     input bit close_record);
    axis_beat_t  b;
    int unsigned n;
    n = bytes.size();
    for (int unsigned i = 0; i < n; i += 4) begin
      b      = '0;
      b.id   = STREAM_W'(stream);
      b.keep = 4'b0000;
      for (int unsigned j = 0; j < 4; j++) begin
        if (i + j < n) begin
          b.data[8*j+:8] = bytes[i+j];
          b.keep[j]      = 1'b1;
        end
      end
      b.last = close_record && (i + 4 >= n);
      axis_q.push_back(b);
    end
  endfunction

  // A record whose first four bytes carry a serial number, so that no two
  // records of a test are equal
  int unsigned serial;

  function automatic void make_bytes(input int unsigned len, output byte unsigned bytes[$]);
    logic [31:0] tag;
    bytes.delete();
    tag = serial++;
    for (int unsigned i = 0; i < len; i++) begin
      bytes.push_back(i < 4 ? tag[8*i+:8] : 8'($urandom));
    end
  endfunction

  function automatic void send(input int unsigned stream, input int unsigned len);
    byte unsigned bytes[$];
    make_bytes(len, bytes);
    push_beats(stream, bytes, 1);
  endfunction

  // A beat sequence with a broken TKEEP on beat "at" (keep_value there)
  function automatic void send_keep(input int unsigned stream, input int unsigned len,
                                    input int unsigned at, input logic [3:0] keep_value);
    byte unsigned bytes [$];
    int unsigned  first;
    make_bytes(len, bytes);
    first = axis_q.size();
    push_beats(stream, bytes, 1);
    axis_q[first+at].keep = keep_value;
  endfunction

  // The first part of a record, cut off by a TID change
  function automatic void send_partial(input int unsigned stream, input int unsigned len);
    byte unsigned bytes[$];
    make_bytes(len, bytes);
    push_beats(stream, bytes, 0);
  endfunction

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_sent();
    while (axis_q.size() != 0 || s_axis_tvalid) begin
      @(posedge clk);
    end
  endtask

  // Waits until the port is empty and the unit is idle for a few cycles, then
  // takes the model's drops at dispatch so that later settings do not apply
  // to them
  task automatic wait_idle();
    int unsigned quiet;
    record_c     head;
    int unsigned start;
    wait_sent();
    quiet = 0;
    start = cycle;
    while (quiet < 8) begin
      @(posedge clk);
      quiet = power_idle ? quiet + 1 : 0;
      if (cycle == start + 200000) begin
        fail($sformatf(
             "unit not idle after 200000 cycles, %0d chunks free", u_dut.u_buf.buf_free_count_o));
      end
    end
    if (resolve_head(head) != RES_EMPTY) begin
      fail($sformatf(
           "unit idle with record %0d of stream %0d still in the model", head.id, head.stream));
      exp_q.delete();
    end
  endtask

  task automatic command(input kz_cmd_e op, input int unsigned stream);
    @(negedge clk);
    cmd.op  = op;
    cmd.arg = entry_index(stream, 0);
    for (int s = 0; s < STREAMS; s++) begin
      if (op == CMD_FLUSH_ALL || (op == CMD_FLUSH && s == stream)) begin
        flush_perm[s]++;
      end
    end
    flush_active = 1;
    flush_cycle  = cycle;
    @(negedge clk);
    cmd = '0;
  endtask

  int unsigned preload;  // records queued at the port before reset ends

  task automatic reset_unit(input int unsigned init_cycles);
    rst_n             = 1'b0;
    init_done         = 1'b0;
    port_block        = 1'b0;
    cmd               = '0;
    power_flush       = 1'b0;
    status_req_valid  = 1'b0;
    status_req_stream = '0;
    cfg               = '0;
    cfg.frame_limit   = RAW_LEN_W'(FRAME_LIMIT_MAX);
    cfg.timeout       = 0;
    cfg.ovf_drop      = 1'b0;
    for (int s = 0; s < STREAMS; s++) begin
      stream_cfg[s]        = '0;
      stream_cfg[s].enable = 1'b1;
      stream_cfg[s].mode   = MODE_RAW;
      stream_cfg[s].window = WINDOW_512;
    end
    axis_q.delete();
    model_reset();
    for (int i = 0; i < preload; i++) begin
      send($urandom_range(0, 5), 4 + $urandom_range(0, 200));
    end
    preload             = 0;
    ready_percent       = 100;
    gap_percent         = 0;
    check_ready_percent = 100;
    rsp_pending         = 0;
    hot_avail           = PAGE_COUNT_W'(PAGES);
    hotq_nonempty       = 1'b0;
    tier_evt            = '0;
    check_ready         = 1'b1;
    check_rsp_valid     = 1'b0;
    check_rsp           = '0;
    beat_ready          = 1'b1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (init_cycles) begin
      @(negedge clk);
      checks++;
      if (s_axis_tready) begin
        fail("TREADY high before the tier table is ready");
      end
    end
    init_done = 1'b1;
  endtask

  task automatic read_status(input int unsigned s);
    @(negedge clk);
    status_req_valid  = 1'b1;
    status_req_stream = STREAM_W'(s);
    @(negedge clk);
    status_req_valid = 1'b0;
    checks++;
    if (!status_rsp_valid) begin
      fail("no STREAM_STATUS answer one cycle after the request");
    end else if (status_rsp.open != m_open[s] || status_rsp.next_seq != SEQ_W'(m_next_seq[s])
                 || status_rsp.blocked != m_blocked[s] || status_rsp.mode != m_mode[s]
                 || status_rsp.window != m_window[s]) begin
      fail($sformatf(
           {
             "STREAM_STATUS of stream %0d: open %0d next_seq %0d blocked %0d mode %0d ",
             "window %0d, model %0d %0d %0d %0d %0d"
           },
           s,
           status_rsp.open,
           status_rsp.next_seq,
           status_rsp.blocked,
           status_rsp.mode,
           status_rsp.window,
           m_open[s],
           m_next_seq[s],
           m_blocked[s],
           m_mode[s],
           m_window[s]
           ));
    end
  endtask

  // Closes every frame, then checks that the model has nothing left and that
  // every count agrees
  task automatic finish_test();
    record_c     head;
    res_e        res;
    int unsigned wait_count;
    int unsigned drops;
    wait_idle();
    for (int s = 0; s < STREAMS; s++) begin
      flush_perm[s] = 0;
      if (m_open[s]) begin
        final_q.push_back(s);
      end
    end
    @(negedge clk);
    cmd.op = CMD_FLUSH_ALL;
    @(negedge clk);
    cmd = '0;
    wait_count = 0;
    while (final_q.size() != 0 && wait_count < 100000) begin
      @(posedge clk);
      wait_count++;
    end
    if (final_q.size() != 0) begin
      fail($sformatf("final flush left %0d frames open", final_q.size()));
      final_q.delete();
    end
    wait_idle();
    res = resolve_head(head);
    if (res != RES_EMPTY) begin
      fail($sformatf(
           "%0d records never left the unit, first %0d of stream %0d",
           exp_q.size(),
           head.id,
           head.stream
           ));
    end
    checks++;
    if (power_open) begin
      fail("power_open high after the final flush");
    end
    expect_equal("REC_ACCEPTED", dut_count[0], exp_accepted);
    expect_equal("DROP_FORMAT", dut_count[1], exp_format);
    expect_equal("DROP_TID", dut_count[2], exp_tid);
    expect_equal("DROP_MODE", dut_count[3], exp_mode);
    expect_equal("DROP_DISABLED", dut_count[4], exp_disabled);
    expect_equal("DROP_OVERFLOW", dut_count[5], exp_overflow);
    expect_equal("DROP_BLOCKED", dut_count[6], exp_blocked);
    // Two drops can meet in one cycle (a TID change and a short record), and
    // then share one interrupt pulse.
    drops = exp_format + exp_tid + exp_mode + exp_disabled + exp_overflow + exp_blocked;
    checks++;
    if (dut_irq_drop > drops || (drops != 0 && dut_irq_drop == 0)) begin
      fail($sformatf("%0d drop interrupt pulses for %0d drops", dut_irq_drop, drops));
    end
    expect_equal("irq stream_blocked pulses", dut_irq_blocked, exp_blocked);
    expect_equal("pages reserved", resv_total, frames_resv_total);
    for (int i = 7; i < COUNTERS; i++) begin
      expect_equal($sformatf("counter %0d", i), dut_count[i], 0);
    end
    $display(
        "[%0d] %s: %0d accepted, %0d frames (limit %0d, flush %0d, timeout %0d, pressure %0d), drops format %0d tid %0d mode %0d disabled %0d overflow %0d blocked %0d",
        cycle, test_name, exp_accepted, frames_closed, closes_limit, closes_flush, closes_timeout,
        closes_pressure, exp_format, exp_tid, exp_mode, exp_disabled, exp_overflow, exp_blocked);
  endtask

  task automatic start_test(input string name);
    test_name = name;
    reset_unit(20);
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic test_basic();
    start_test("basic");
    for (int i = 0; i < 40; i++) begin
      send(i % 3, 4 + (i * 37) % 253);
    end
    wait_idle();
    for (int s = 0; s < 4; s++) begin
      read_status(s);
    end
    finish_test();
    for (int s = 0; s < 4; s++) begin
      read_status(s);
    end
  endtask

  task automatic test_checks();
    start_test("record checks");
    gap_percent = 20;
    send(1, 4);
    send(1, 256);
    send(1, 257);
    send(1, 3);
    send(1, 1);
    send(2, 5);
    send(2, 300);
    send_keep(2, 40, 3, 4'b0111);
    send_keep(2, 40, 9, 4'b0111);
    send_keep(2, 13, 3, 4'b0101);
    send_keep(2, 16, 3, 4'b0000);
    send_keep(3, 4, 0, 4'b1110);
    send(3, 7);
    send_partial(4, 12);
    send(5, 20);
    send_partial(4, 100);
    send(6, 3);
    send_partial(7, 36);
    send(7, 9);
    send_keep(8, 60, 2, 4'b0011);
    send_partial(8, 20);
    send(9, 64);
    send_partial(10, 8);
    send_keep(11, 2, 0, 4'b0011);
    send(10, 33);
    send_partial(12, 260);
    send(12, 8);
    wait_idle();
    finish_test();
  endtask

  task automatic test_limit();
    start_test("frame limit");
    cfg.frame_limit = 256;
    ready_percent   = 70;
    for (int i = 0; i < 300; i++) begin
      send(i % 5, 4 + $urandom_range(0, 124));
    end
    wait_idle();
    cfg.frame_limit = 1000;
    for (int i = 0; i < 200; i++) begin
      send($urandom_range(0, 3), 4 + $urandom_range(0, 252));
    end
    wait_idle();
    for (int s = 0; s < 5; s++) begin
      read_status(s);
    end
    finish_test();
  endtask

  task automatic test_modes();
    start_test("modes and settings");
    stream_cfg[2].enable = 1'b0;
    stream_cfg[3].mode   = MODE_LZSS;
    stream_cfg[4].mode   = MODE_TS;
    stream_cfg[5].mode   = MODE_TS_LZSS;
    stream_cfg[6].window = WINDOW_256;
    for (int i = 0; i < 60; i++) begin
      send(i % 7, (i % 3 == 0) ? 8 : 4 + $urandom_range(0, 60));
    end
    wait_idle();
    for (int s = 0; s < 7; s++) begin
      read_status(s);
    end

    // settings written while frames are open apply from the next frame
    stream_cfg[0].window = WINDOW_128;
    stream_cfg[1].mode   = MODE_LZSS;
    stream_cfg[2].enable = 1'b1;
    stream_cfg[6].window = WINDOW_512;
    for (int i = 0; i < 30; i++) begin
      send(i % 7, 10);
    end
    wait_idle();
    read_status(1);
    command(CMD_FLUSH_ALL, 0);
    wait_idle();
    for (int i = 0; i < 30; i++) begin
      send(i % 7, 10);
    end
    wait_idle();
    for (int s = 0; s < 7; s++) begin
      read_status(s);
    end
    finish_test();
  endtask

  task automatic test_flush();
    start_test("flush");
    for (int i = 0; i < 20; i++) begin
      send(i % 4, 16);
    end
    wait_idle();
    final_q.push_back(2);
    command(CMD_FLUSH, 2);
    wait_idle();
    expect_equal("frames open after one flush", open_count(), 3);
    read_status(2);
    final_q.push_back(0);
    final_q.push_back(1);
    final_q.push_back(3);
    command(CMD_FLUSH_ALL, 0);
    wait_idle();
    expect_equal("frames open after flush all", open_count(), 0);
    for (int i = 0; i < 20; i++) begin
      send(5 + i % 3, 12);
    end
    wait_idle();
    final_q.push_back(5);
    final_q.push_back(6);
    final_q.push_back(7);
    @(negedge clk);
    power_flush = 1'b1;
    for (int s = 0; s < STREAMS; s++) begin
      flush_perm[s]++;
    end
    wait_idle();
    @(negedge clk);
    power_flush = 1'b0;
    expect_equal("frames open after power flush", open_count(), 0);

    // flushes in the middle of traffic
    ready_percent = 60;
    gap_percent   = 30;
    for (int round = 0; round < 30; round++) begin
      for (int i = 0; i < 10; i++) begin
        send($urandom_range(0, 5), 4 + $urandom_range(0, 60));
      end
      wait_cycles($urandom_range(20, 200));
      if (round % 3 == 0) begin
        command(CMD_FLUSH_ALL, 0);
      end else begin
        command(CMD_FLUSH, $urandom_range(0, 5));
      end
    end
    finish_test();
  endtask

  task automatic test_timeout();
    start_test("timeout");
    cfg.timeout = 600;
    for (int round = 0; round < 12; round++) begin
      send(round % 4, 8 + round);
      wait_cycles($urandom_range(50, 400));
    end
    wait_cycles(1500);
    expect_equal("frames open after the timeout", open_count(), 0);
    checks++;
    if (closes_timeout == 0) begin
      fail("no timeout close seen");
    end

    // a timeout enabled and then lowered while frames are open applies at once
    cfg.timeout = 0;
    send(1, 16);
    send(2, 16);
    wait_idle();
    cfg.timeout = 100_000;
    wait_cycles(500);
    expect_equal("frames open under a long timeout", open_count(), 2);
    cfg.timeout = 200;
    wait_cycles(2 * 200 + TIMEOUT_LATE);
    expect_equal("frames open after the timeout was lowered", open_count(), 0);
    cfg.timeout = 0;
    finish_test();
  endtask

  // While the port is blocked, as in the Q-Channel's stopped state, the age
  // epoch holds and the unit clock stops, so every frame closes as many
  // cycles later as the block lasted
  task automatic test_timeout_blocked();
    int unsigned open_before;
    int unsigned block_start;
    int unsigned gated;
    start_test("timeout while blocked");
    cfg.timeout = 300;
    gated = 0;
    for (int round = 0; round < 8; round++) begin
      send(round % 3, 8 + round);
      wait_idle();
      wait_cycles($urandom_range(0, 2 * cfg.timeout));
      // The Q-Channel stops the block only when the unit is idle, so a
      // close that an epoch end has just started leaves first
      @(negedge clk);
      while (!power_idle) @(negedge clk);
      open_before = open_count();
      port_block  = 1'b1;
      block_start = cycle;
      repeat ($urandom_range(2, 6) * cfg.timeout) begin
        @(negedge clk);
        if (!clk_enable) gated++;
      end
      expect_equal("frames open at the end of a block", open_count(), open_before);
      port_block = 1'b0;
      for (int s = 0; s < STREAMS; s++) begin
        if (m_open[s]) m_open_cycle[s] += cycle - block_start;
      end
    end
    wait_cycles(2 * cfg.timeout + TIMEOUT_LATE);
    expect_equal("frames open after the timeout", open_count(), 0);
    checks++;
    if (closes_timeout == 0 || gated == 0) begin
      fail("no timeout close, or the unit clock never stopped while blocked");
    end
    cfg.timeout = 0;
    finish_test();
  endtask

  task automatic test_backpressure();
    start_test("overflow backpressure");
    ready_percent = 0;
    for (int i = 0; i < 120; i++) begin
      send(i % 6, 4 + $urandom_range(0, 90));
    end
    wait_cycles(3000);
    checks++;
    if (axis_q.size() == 0) begin
      fail("the port took every record while the beat port was stalled");
    end
    expect_equal("drops while stalled", dut_count[5], 0);
    ready_percent = 100;
    wait_idle();
    ready_percent = 50;
    for (int i = 0; i < 200; i++) begin
      send($urandom_range(0, 9), 4 + $urandom_range(0, 252));
    end
    finish_test();
  endtask

  task automatic test_drop_oldest();
    int unsigned first_out;
    start_test("overflow drop oldest");
    cfg.ovf_drop   = 1'b1;
    allow_overflow = 1;
    ready_percent  = 0;
    for (int i = 0; i < 150; i++) begin
      send(i % 4, 4 + $urandom_range(0, 60));
    end
    wait_sent();
    checks++;
    if (tready_low_max > 4) begin
      fail($sformatf("TREADY low for %0d cycles under drop oldest", tready_low_max));
    end
    checks++;
    if (dut_count[5] == 0) begin
      fail("no record dropped for room");
    end
    ready_percent = 100;
    wait_idle();

    // The stalled beat path held the first records and nothing was sent
    // while the port filled, so the drops are one run of consecutive records.
    checks++;
    if (overflow_ids.size() == 0
        || overflow_ids[$] - overflow_ids[0] + 1 != overflow_ids.size()) begin
      fail($sformatf(
           "%0d records dropped for room are not one run of the oldest ones", overflow_ids.size()));
    end
    $display("[%0d] %s: %0d records dropped for room, TREADY low at most %0d cycles", cycle,
             test_name, dut_count[5], tready_low_max);
    ready_percent = 40;
    gap_percent   = 10;
    for (int i = 0; i < 300; i++) begin
      send($urandom_range(0, 7), 4 + $urandom_range(0, 252));
    end
    wait_idle();

    // drops for room while the head record waits for its tier check or for
    // hot space
    cfg.frame_limit     = 256;
    ready_percent       = 25;
    gap_percent         = 0;
    check_ready_percent = 10;
    migrate_delay       = 400;
    hotq_force          = 1;
    hot_free            = 24;
    for (int i = 0; i < 400; i++) begin
      send($urandom_range(0, 5), 4 + $urandom_range(0, 124));
    end
    wait_sent();
    ready_percent       = 100;
    check_ready_percent = 100;
    hotq_force          = 0;
    hot_free            = PAGES;
    finish_test();
  endtask

  task automatic test_reservation();
    start_test("reservation wait");
    for (int i = 0; i < 6; i++) begin
      send(i % 3, 200);
    end
    wait_idle();

    // no page left: the record waits with urgent raised, and nothing closes
    // while the hot-frame queue holds a frame
    hot_free   = hot_reserved;
    hotq_force = 1;
    wait_cycles(2);
    send(0, 200);
    send(1, 60);
    wait_cycles(300);
    checks++;
    if (!migrate_urgent) begin
      fail("migrate_urgent low while a record waits for space");
    end
    expect_equal("frames closed while the hot-frame queue is not empty", frames_closed, 0);
    expect_equal("records left while waiting", exp_q.size(), 2);
    hot_free += 1;
    wait_idle();
    checks++;
    if (migrate_urgent) begin
      fail("migrate_urgent high after space came");
    end
    hotq_force = 0;
    hot_free   = PAGES;
    finish_test();
  endtask

  // Appends back to back with one page left. Each frame's worst case sits on
  // a page boundary, so every append needs a new page, and a record
  // evaluated behind another one must count that one's reservation.
  task automatic test_reservation_pair();
    start_test("reservation of appends back to back");
    for (int round = 0; round < 3; round++) begin
      for (int s = 0; s < 4; s++) begin
        send(s, PAGE_BYTES - HDR_BYTES - TAIL_BYTES);
      end
      wait_idle();
      hot_free   = hot_reserved + 1;
      hotq_force = 1;
      wait_cycles(2);
      for (int s = 0; s < 4; s++) begin
        send(s, 4);
      end
      wait_cycles(200);
      expect_equal("records left with one page for four appends", exp_q.size(), 3);
      hot_free = PAGES;
      hotq_force = 0;
      wait_idle();
      command(CMD_FLUSH_ALL, 0);
      wait_idle();
    end
    finish_test();
  endtask

  task automatic test_pressure();
    int unsigned closes_before;
    start_test("pressure closes");
    migrate_delay  = 50;
    allow_pressure = 1;

    // stream 0 waits for a page to append; its own frame stays open and the
    // lowest other stream is closed
    for (int i = 0; i < 8; i++) begin
      send(i % 4, 100);
    end
    wait_idle();
    hot_free = hot_reserved;
    wait_cycles(2);
    send(0, 200);
    wait_idle();
    expect_equal("pressure closes for one page", closes_pressure, 1);
    checks++;
    if (!m_open[0] || m_open[1] || !m_open[2] || !m_open[3]) begin
      fail("pressure closed another frame than the lowest one beside the waiting stream");
    end

    // stream 0 opens with two pages: frames are closed one at a time, each
    // after the hot-frame queue has emptied
    command(CMD_FLUSH_ALL, 0);
    wait_idle();
    wait_cycles(migrate_delay + 10);
    hot_free = PAGES;
    for (int i = 1; i < 4; i++) begin
      send(i, 100);
    end
    wait_idle();
    hot_free = hot_reserved;
    wait_cycles(2);
    closes_before = closes_pressure;
    send(0, 250);
    wait_idle();
    expect_equal("pressure closes for two pages", closes_pressure - closes_before, 2);
    checks++;
    if (!m_open[0] || m_open[1] || m_open[2] || !m_open[3]) begin
      fail("pressure closes did not take streams 1 and 2 in turn");
    end

    // the waiting record's own frame is closed when it is the only one
    command(CMD_FLUSH_ALL, 0);
    wait_idle();
    wait_cycles(migrate_delay + 10);
    hot_free = PAGES;
    send(3, 250);
    wait_idle();
    hot_free = hot_reserved;
    wait_cycles(2);
    closes_before = closes_pressure;
    send(3, 250);
    wait_idle();
    expect_equal("pressure closes of a lone frame", closes_pressure - closes_before, 1);
    hot_free       = PAGES;
    allow_pressure = 0;
    finish_test();
  endtask

  // The end of a migration: the entry goes COLD and the table names it in a
  // SWAP event, or migration gives up and the entry goes FAULTED with a FAULT
  // event
  task automatic tier_event(input kz_frame_idx_t idx, input kz_tier_state_e state,
                            input kz_tier_evt_e kind);
    @(negedge clk);
    tier_state[idx] = state;
    tier_evt.valid  = 1'b1;
    tier_evt.kind   = kind;
    tier_evt.idx    = idx;
    @(negedge clk);
    tier_evt = '0;
  endtask

  // An event that trails a later change of its entry, as a FAULT event does
  // when a requeue follows at once
  task automatic stale_event(input kz_frame_idx_t idx, input kz_tier_evt_e kind);
    @(negedge clk);
    event_stale    = 1;
    tier_evt.valid = 1'b1;
    tier_evt.kind  = kind;
    tier_evt.idx   = idx;
    @(negedge clk);
    tier_evt    = '0;
    event_stale = 0;
  endtask

  task automatic test_tier();
    kz_frame_idx_t idx;
    int unsigned   blocked_before;
    int unsigned   fault_cycle;
    start_test("tier entry wait and block");
    check_ready_percent = 50;

    // HOT entry: head of line wait with a drain request
    idx                 = entry_index(2, 0);
    tier_state[idx]     = TIER_HOT;
    send(2, 20);
    send(3, 20);
    wait_cycles(400);
    expect_equal("records left while the entry is HOT", exp_q.size(), 2);
    checks++;
    if (drain_log[idx] == 0) begin
      fail("no drain of the HOT entry");
    end
    tier_state[idx] = TIER_MIGRATING;
    wait_cycles(200);
    expect_equal("records left while the entry is MIGRATING", exp_q.size(), 2);
    // the event, not the periodic check, ends the wait
    tier_event(idx, TIER_COLD, TIER_EVT_SWAP);
    wait_cycles(120);
    expect_equal("records left 120 cycles after the entry went COLD", exp_q.size(), 0);
    wait_idle();

    // The entry of a waiting record goes FAULTED. The event, not the periodic
    // check, must drop the record and block the stream.
    idx             = entry_index(6, m_next_seq[6]);
    tier_state[idx] = TIER_HOT;
    send(6, 20);
    wait_cycles(60);
    expect_equal("records left while the entry is HOT before its fault", exp_q.size(), 1);
    blocked_before = dut_irq_blocked;

    // A FAULT event that trails a requeue finds the entry HOT again, so the
    // record must go on waiting and the stream must not be blocked.
    stale_event(idx, TIER_EVT_FAULT);
    wait_cycles(FAULT_DROP_CYCLES);
    expect_equal("records left after a FAULT event on a HOT entry", exp_q.size(), 1);
    expect_equal("STREAM_BLOCKED pulses after a FAULT event on a HOT entry", dut_irq_blocked,
                 blocked_before);
    read_status(6);

    tier_event(idx, TIER_FAULTED, TIER_EVT_FAULT);
    fault_cycle = cycle;
    while (dut_irq_blocked == blocked_before && cycle < fault_cycle + 2 * RETRY_CYCLES) begin
      @(posedge clk);
    end
    checks++;
    if (dut_irq_blocked == blocked_before) begin
      fail("waiting record on a FAULTED entry was never dropped");
    end else if (cycle - fault_cycle > FAULT_DROP_CYCLES) begin
      fail($sformatf("waiting record dropped %0d cycles after its entry went FAULTED, limit %0d",
                     cycle - fault_cycle, FAULT_DROP_CYCLES));
    end else begin
      $display("[%0d] record on a FAULTED entry dropped %0d cycles after the event", cycle,
               cycle - fault_cycle);
    end
    wait_idle();
    read_status(6);
    checks++;
    if (!m_blocked[6]) begin
      fail("model did not block stream 6");
    end
    tier_state[idx] = TIER_EMPTY;

    // FAULTED entry: the stream is blocked and its records are dropped
    idx             = entry_index(4, 0);
    tier_state[idx] = TIER_FAULTED;
    for (int i = 0; i < 6; i++) begin
      send(4, 12);
      send(5, 12);
    end
    wait_idle();
    read_status(4);
    checks++;
    if (!m_blocked[4]) begin
      fail("model did not block stream 4");
    end
    // requeued: the entry is HOT again, the record waits and the stream is no longer blocked
    tier_state[idx] = TIER_HOT;
    send(4, 16);
    wait_cycles(300);
    expect_equal("records left while the requeued entry is HOT", exp_q.size(), 1);
    read_status(4);
    checks++;
    if (m_blocked[4]) begin
      fail("model kept stream 4 blocked after its entry left FAULTED");
    end
    tier_state[idx] = TIER_EMPTY;
    wait_idle();
    read_status(4);
    finish_test();
  endtask

  // Reset in the middle of traffic, with records waiting at the port from
  // the first cycle after reset
  task automatic test_reset();
    start_test("reset under traffic");
    ready_percent = 60;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 60; i++) begin
        send($urandom_range(0, 5), 4 + $urandom_range(0, 200));
      end
      wait_cycles($urandom_range(100, 2000));
      preload = 20;
      reset_unit(round);
      ready_percent = 60;
    end
    finish_test();
  endtask

  // Two-byte beats in every mode: odd and even lengths, one-byte last beats,
  // back-to-back short records of one stream and of streams switching at
  // every record, limit and age closes in the middle of the traffic, and
  // records dropped at dispatch between them
  task automatic test_lanes();
    int unsigned one_byte_before;
    start_test("two-byte beats");
    stream_cfg[1].mode   = MODE_LZSS;
    stream_cfg[2].mode   = MODE_TS;
    stream_cfg[3].mode   = MODE_TS_LZSS;
    stream_cfg[4].window = WINDOW_128;
    one_byte_before      = one_byte_beats;

    // every length from 4 to 24 and near the maximum, in RAW and LZSS
    for (int len = 4; len <= 24; len++) begin
      send(0, len);
      send(1, len);
    end
    for (int len = 249; len <= 256; len++) begin
      send(4, len);
    end
    wait_idle();

    // back-to-back 4-byte and 8-byte records of one stream, then switching
    for (int i = 0; i < 60; i++) begin
      send(0, 4);
    end
    for (int i = 0; i < 60; i++) begin
      send(2, 8);
    end
    for (int i = 0; i < 120; i++) begin
      send(i % 4, 8);
    end
    for (int i = 0; i < 120; i++) begin
      send(i % 5 == 2 ? 1 : i % 5, 4 + i % 3);
    end
    wait_idle();

    // TS streams with records of the wrong length among the right ones
    for (int i = 0; i < 40; i++) begin
      send(2 + i % 2, (i % 7 == 3) ? 9 : (i % 11 == 5) ? 7 : 8);
      send(0, 5);
    end
    wait_idle();

    // a record right behind the open of its own stream's frame takes the new
    // frame's mode: after RAW frames, TS frames drop the 5-byte records and
    // after TS frames, RAW frames take them
    for (int round = 0; round < 4; round++) begin
      command(CMD_FLUSH_ALL, 0);
      wait_idle();
      stream_cfg[5].mode = round % 2 == 0 ? MODE_TS : MODE_RAW;
      send(5, 8);
      send(5, 5);
      send(5, 8);
      send(5, 5);
      wait_idle();
    end

    // limit and age closes under short records, with and without backpressure
    cfg.frame_limit = 300;
    cfg.timeout     = 700;
    for (int round = 0; round < 2; round++) begin
      ready_percent = round == 0 ? 100 : 60;
      for (int i = 0; i < 600; i++) begin
        int unsigned s;
        s = (i / 40) % 2 == 0 ? 0 : i % 4;
        send(s, s >= 2 ? 8 : 4 + $urandom_range(0, 5));
      end
      wait_idle();
    end
    cfg.timeout = 0;
    checks++;
    if (closes_limit == 0 || closes_timeout == 0) begin
      fail($sformatf("%0d limit and %0d age closes, both expected", closes_limit, closes_timeout));
    end
    checks++;
    if (one_byte_beats == one_byte_before) begin
      fail("no one-byte beat seen");
    end
    finish_test();
  endtask

  // Bytes per cycle on the beat port with no backpressure. Every run must
  // stay above the release 1.0 rate and show no idle beat cycle, and runs of
  // records of 80 bytes or more must reach the two-lane target.
  task automatic measure_rate(input string what, input int unsigned streams,
                              input int unsigned len_min, input int unsigned len_max,
                              input int unsigned records, input kz_mode_e mode = MODE_RAW);
    real         rate;
    int unsigned span;
    start_test(what);
    for (int s = 0; s < STREAMS; s++) begin
      stream_cfg[s].mode = mode;
    end
    for (int i = 0; i < records; i++) begin
      send(i % streams, $urandom_range(len_min, len_max));
    end
    wait_cycles(200);
    measure           = 1;
    meas_data         = 0;
    meas_bytes        = 0;
    meas_idle         = 0;
    meas_idle_run     = 0;
    meas_idle_far     = 0;
    meas_idle_far_run = 0;
    meas_close_cycle  = 0;
    meas_other      = 0;
    meas_records    = 0;
    meas_lead_short = 0;
    wait_idle();
    measure = 0;
    span    = meas_last - meas_first + 1;
    rate    = real'(meas_bytes) / real'(span);
    $display(
        "[%0d] %s: %0d bytes in %0d data beats, %0d cycles (%0.4f bytes per cycle), %0d OPEN/CLOSE beats, %0d of %0d records announced less than 2 cycles ahead",
        cycle, what, meas_bytes, meas_data, span, rate, meas_other, meas_lead_short, meas_records);
    checks++;
    if (rate < RATE_FLOOR) begin
      fail($sformatf("%0.4f bytes per cycle, below %0.2f", rate, RATE_FLOOR));
    end
    if (len_min >= RATE_TARGET_LEN) begin
      checks++;
      if (rate < RATE_TARGET) begin
        fail($sformatf("%0.4f bytes per cycle, below %0.2f", rate, RATE_TARGET));
      end
    end
    checks++;
    if (meas_data + meas_other + meas_idle != span) begin
      fail($sformatf("beat port count of %0d cycles does not add up to %0d", meas_data + meas_other
                     + meas_idle, span));
    end
    checks++;
    if (meas_idle_far != 0 || (meas_idle != 0 && len_max > TWO_BEAT_RECORD)) begin
      fail($sformatf("%0d idle cycles on the beat port, %0d of them away from a CLOSE", meas_idle,
                     meas_idle_far));
    end else if (meas_idle != 0) begin
      $display("[%0d] %s: %0d idle cycles on the beat port, each within %0d cycles of a CLOSE",
               cycle, what, meas_idle, CLOSE_SHADOW);
    end
    checks++;
    if (meas_lead_short != 0) begin
      fail($sformatf("%0d records not announced 2 cycles ahead", meas_lead_short));
    end
    finish_test();
  endtask

  task automatic test_rate();
    int unsigned lengths[6] = '{4, 8, 16, 32, 80, 256};
    int unsigned odd_lengths[5] = '{5, 7, 17, 19, 21};
    measure_rate("rate one stream, 4-byte records", 1, 4, 4, 1500);
    measure_rate("rate one stream, 4 to 256-byte records", 1, 4, 256, 300);
    measure_rate("rate 8 streams switching, 4-byte records", 8, 4, 4, 1500);
    measure_rate("rate 8 streams switching, 4 to 64-byte records", 8, 4, 64, 600);
    foreach (lengths[i]) begin
      measure_rate($sformatf("rate sweep one stream, %0d-byte records", lengths[i]), 1,
                   lengths[i], lengths[i], 12000 / lengths[i] + 40);
      measure_rate($sformatf("rate sweep 16 streams switching, %0d-byte records", lengths[i]), 16,
                   lengths[i], lengths[i], 12000 / lengths[i] + 40);
    end
    measure_rate("rate one stream, 80-byte LZSS records", 1, 80, 80, 200, MODE_LZSS);
    measure_rate("rate 16 streams switching, 80-byte LZSS records", 16, 80, 80, 200, MODE_LZSS);
    measure_rate("rate one stream, 8-byte TS records", 1, 8, 8, 1500, MODE_TS);
    measure_rate("rate 16 streams switching, 8-byte TS+LZSS records", 16, 8, 8, 1500,
                 MODE_TS_LZSS);
    // Odd lengths leave a one-byte beat per record, so n bytes take
    // (n + 1) / 2 cycles at best
    foreach (odd_lengths[i]) begin
      measure_rate($sformatf("rate one stream, %0d-byte records", odd_lengths[i]), 1, odd_lengths[i],
                   odd_lengths[i], 6000 / odd_lengths[i] + 40);
    end
    measure_rate("rate 16 streams switching, 19-byte records", 16, 19, 19, 400);
    measure_rate("rate 16 streams switching, 81-byte records", 16, 81, 81, 200);
  endtask

  task automatic test_random(input int unsigned round);
    start_test($sformatf("random %0d", round));
    cfg.frame_limit     = RAW_LEN_W'($urandom_range(256, 4096));
    ready_percent       = $urandom_range(30, 100);
    gap_percent         = $urandom_range(0, 40);
    check_ready_percent = $urandom_range(30, 100);
    for (int s = 0; s < 8; s++) begin
      stream_cfg[s].enable = $urandom_range(0, 9) != 0;
      stream_cfg[s].window = kz_window_e'($urandom_range(0, 2));
      stream_cfg[s].mode   = $urandom_range(0, 9) == 0 ? MODE_LZSS : MODE_RAW;
    end
    for (int i = 0; i < 400; i++) begin
      int unsigned pick;
      int unsigned s;
      s    = $urandom_range(0, 7);
      pick = $urandom_range(0, 99);
      if (pick < 80) begin
        send(s, 4 + $urandom_range(0, 252));
      end else if (pick < 86) begin
        send(s, $urandom_range(1, 3));
      end else if (pick < 90) begin
        send(s, $urandom_range(257, 300));
      end else if (pick < 95) begin
        send_partial(s, $urandom_range(1, 80));
      end else begin
        send_keep(s, 20, $urandom_range(0, 4), 4'b0110);
      end
      if (i % 50 == 49) begin
        wait_sent();
        command($urandom_range(0, 1) != 0 ? CMD_FLUSH_ALL : CMD_FLUSH, $urandom_range(0, 7));
      end
    end

    // ends a partial record that may be left at the port
    send(8, 16);
    finish_test();
  endtask

  string only;

  initial begin
    cycle      = 0;
    errors     = 0;
    checks     = 0;
    record_ids = 0;
    serial     = 0;
    preload    = 0;
    test_name  = "reset";
    rst_n      = 1'b0;

    if (!$value$plusargs("test=%s", only)) begin
      only = "";
    end
    if (only == "" || only == "basic") test_basic();
    if (only == "" || only == "checks") test_checks();
    if (only == "" || only == "limit") test_limit();
    if (only == "" || only == "modes") test_modes();
    if (only == "" || only == "flush") test_flush();
    if (only == "" || only == "timeout") test_timeout();
    if (only == "" || only == "timeout") test_timeout_blocked();
    if (only == "" || only == "backpressure") test_backpressure();
    if (only == "" || only == "drop_oldest") test_drop_oldest();
    if (only == "" || only == "reservation") test_reservation();
    if (only == "" || only == "reservation") test_reservation_pair();
    if (only == "" || only == "pressure") test_pressure();
    if (only == "" || only == "tier") test_tier();
    if (only == "" || only == "reset") test_reset();
    if (only == "" || only == "lanes") test_lanes();
    if (only == "" || only == "rate") test_rate();
    if (only == "" || only == "random") begin
      for (int round = 0; round < 4; round++) begin
        test_random(round);
      end
    end

    $display("%0d records started behind an append, %0d behind an open, %0d of the same stream",
             follows_append, follows_open, follows_forward);
    checks++;
    if (only == "" && (follows_append == 0 || follows_open == 0 || follows_forward == 0)) begin
      fail("a dispatch path was never taken");
    end

    // Idle stretches between the tests must stop the clock
    $display("unit clock stopped in %0d of %0d cycles", gated_cycles, cycle);
    checks++;
    if (gated_cycles == 0) begin
      fail("the unit clock never stopped");
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $error("ingest unit test FAILED");
    end else begin
      $display("PASS ingest: %0d checks", checks);
    end
    $finish;
  end

endmodule
