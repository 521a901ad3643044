  // FRAME MONITOR
  // LZSS tokens of a payload, for fault reports and for the checks that a test reached its case
  class kz_lzss_token;
    int unsigned position;  // input offset of the token
    int unsigned length;  // 1 for a literal
    int unsigned distance;  // 0 for a literal
  endclass

  function automatic void lzss_tokens(input kz_bytes_t payload, output kz_lzss_token tokens[$]);
    int unsigned index = 0;
    int unsigned position = 0;
    tokens.delete();
    while (index < payload.size()) begin
      bit [7:0] flags = payload[index];
      index++;
      for (int t = 0; t < 8 && index < payload.size(); t++) begin
        kz_lzss_token token = new();
        token.position = position;
        if (flags[t] && index + 1 < payload.size()) begin
          bit [15:0] code = {payload[index+1], payload[index]};
          token.length = 32'(code[13:9]) + MODEL_MATCH_MIN;
          token.distance = 32'(code[8:0]) + 1;
          index += 2;
        end else begin
          token.length = 1;
          token.distance = 0;
          index++;
        end
        position += token.length;
        tokens.push_back(token);
      end
    end
  endfunction

  // A frame as the hot tier holds it at its commit, with the model's frame for the same records
  class kz_frame_seen;
    kz_frame model;
    byte unsigned image[$];  // header and payload read from the shadow pages
    bit [1:0] mode;  // from the header
    bit [1:0] window;
    kz_record records[$];
    int unsigned first_record;  // index in the stream's log
    int unsigned record_count;
    int unsigned pages;
    bit parsed;  // the time-series codes of the payload were parsed
    int unsigned ts_bits;
    int unsigned value_bits;
    longint unsigned cycle;
    bit good;

    // Pages the frame had reserved at its close: the header and close tail, and each record's
    // worst case in its mode
    function int unsigned reserved_pages();
      int unsigned worst = 28;
      if (records.size() == 0) return pages;
      foreach (records[i]) begin
        int unsigned length = records[i].length();
        case (mode)
          2'd0: worst += length;
          2'd1: worst += length + ceil_div(length, 8);
          2'd2: worst += 9;
          default: worst += 11;
        endcase
      end
      return ceil_div(worst, MODEL_PAGE_BYTES);
    endfunction
  endclass

  class kz_frame_monitor;
    kz_scoreboard sb;

    // shadow of the hot tier, as the frame builder writes it
    byte unsigned page_data[HOT_PAGES][MODEL_PAGE_BYTES];
    bit page_written[HOT_PAGES][MODEL_PAGE_BYTES];
    int page_next[HOT_PAGES];
    int unsigned page_state[HOT_PAGES];

    // per stream
    kz_ts_state ts[STREAMS];
    bit [13:0] next_seq[STREAMS];
    int unsigned next_record[STREAMS];
    kz_frame_seen frames[STREAMS][$];

    int unsigned commits;
    int unsigned failures;
    kz_cold_tracker tracker;  // told of every COLD frame that a commit retires
    int unsigned retired_cold;
    int unsigned mode_frames[4];
    longint unsigned first_commit_cycle;
    longint unsigned last_commit_cycle;

    localparam int unsigned PAGE_FREE = 0;
    localparam int unsigned PAGE_OPEN = 1;
    localparam int unsigned PAGE_COMMITTED = 2;

    function new(kz_scoreboard sb);
      this.sb = sb;
      clear();
    endfunction

    // Reset of the block: pages, chains and the time-series state of every stream are gone
    function void clear();
      for (int page = 0; page < HOT_PAGES; page++) begin
        page_next[page]  = -1;
        page_state[page] = PAGE_FREE;
        for (int i = 0; i < MODEL_PAGE_BYTES; i++) page_written[page][i] = 0;
      end
      for (int s = 0; s < STREAMS; s++) begin
        ts[s] = new();
        next_seq[s] = 0;
        next_record[s] = 0;
        frames[s].delete();
      end
      commits = 0;
      failures = 0;
      retired_cold = 0;
      foreach (mode_frames[m]) mode_frames[m] = 0;
      first_commit_cycle = 0;
      last_commit_cycle = 0;
    endfunction

    function void fail(string message);
      failures++;
      tb_fail({"frame monitor: ", message});
    endfunction

    // PORT EVENTS
    function void alloc(int unsigned page, bit has_prev, int unsigned prev);
      if (page_state[page] == PAGE_COMMITTED)
        fail($sformatf("page %0d allocated while a committed frame holds it", page));
      if (page_state[page] == PAGE_OPEN)
        fail($sformatf("page %0d allocated twice to open frames", page));
      for (int i = 0; i < MODEL_PAGE_BYTES; i++) page_written[page][i] = 0;
      page_next[page]  = -1;
      page_state[page] = PAGE_OPEN;
      if (has_prev) begin
        if (page_state[prev] != PAGE_OPEN)
          fail($sformatf("page %0d linked behind page %0d, which no open frame holds", page, prev));
        if (page_next[prev] != -1)
          fail($sformatf("page %0d linked behind page %0d, which already links to %0d", page, prev,
                         page_next[prev]));
        page_next[prev] = page;
      end
    endfunction

    function void write(int unsigned page, int unsigned word, bit [63:0] data, bit [7:0] mask);
      if (page_state[page] != PAGE_OPEN)
        fail($sformatf("write to page %0d word %0d, which no open frame holds (state %0d)", page,
                       word, page_state[page]));
      for (int lane = 0; lane < 8; lane++) begin
        if (!mask[lane]) continue;
        page_data[page][8*word+lane] = data[8*lane+:8];
        page_written[page][8*word+lane] = 1;
      end
    endfunction

    // A chain of pages handed back by migration
    function void free(int unsigned first, int unsigned last, int unsigned pages);
      int page = first;
      for (int i = 0; i < int'(pages); i++) begin
        if (page < 0) begin
          fail($sformatf("free of %0d pages from page %0d runs off its chain", pages, first));
          return;
        end
        if (i == int'(pages) - 1 && page != int'(last))
          fail($sformatf("free from page %0d ends on page %0d, not %0d", first, page, last));
        page_state[page] = PAGE_FREE;
        page = page_next[page];
      end
    endfunction

    // A commit of sequence n retires the frame n - 16 of its entry if that went COLD and is still
    // listed. The ring model then keeps it off its allocation list, as the block does.
    function void retire(bit [5:0] stream, bit [13:0] seq);
      kz_cold_attempt attempt;
      if (tracker == null) return;
      attempt = tracker.find(stream, seq - 14'(SLOTS), ATTEMPT_DONE);
      if (attempt == null || attempt.evicted || attempt.retired) return;
      retired_cold++;
      tracker.retire(stream, seq - 14'(SLOTS));
    endfunction

    // COMMIT
    function void commit(bit [9:0] idx, bit [63:0] entry);
      kz_tier_entry_model seen = new();
      kz_frame_seen frame = new();
      int unsigned stream = idx[9:4];
      int chain[$];
      int page;
      int unsigned payload_len, total;
      string where;
      bit [31:0] config_word;
      bit [1:0] mode_bits;

      commits++;
      retire(6'(stream), seen.seq);
      if (first_commit_cycle == 0) first_commit_cycle = tb_cycle;
      last_commit_cycle = tb_cycle;
      frame.cycle = tb_cycle;
      void'(seen.unpack(entry));
      where = $sformatf("stream %0d frame %0d", stream, next_seq[stream]);

      // entry against the stream's sequence
      if (seen.state != MODEL_HOT) fail($sformatf("%s: commit with state %0d", where, seen.state));
      if (seen.seq != next_seq[stream] || idx[3:0] != seen.seq[3:0])
        fail($sformatf("%s: commit of sequence %0d into entry %0d", where, seen.seq, idx));

      // chain from the first page
      page = seen.first_page();
      for (int i = 0; i < int'(seen.pages); i++) begin
        if (page < 0 || page_state[page] != PAGE_OPEN) begin
          fail($sformatf("%s: page %0d of the chain from %0d is not an open frame's page", where,
                         i, seen.first_page()));
          return;
        end
        chain.push_back(page);
        page = page_next[page];
      end
      if (chain.size() == 0) begin
        fail($sformatf("%s: commit of zero pages", where));
        return;
      end
      if (chain[chain.size()-1] != int'(seen.last_page()))
        fail($sformatf("%s: chain of %0d pages from %0d ends on %0d, entry names %0d", where,
                       seen.pages, seen.first_page(), chain[chain.size()-1], seen.last_page()));
      if (page >= 0)
        fail($sformatf("%s: page %0d links on past the frame's last page", where, page));
      foreach (chain[i]) page_state[chain[i]] = PAGE_COMMITTED;

      // frame bytes
      for (int i = 0; i < int'(MODEL_HEADER_BYTES); i++) frame.image.push_back(byte_at(chain, i));
      payload_len = {frame.image[17], frame.image[16]};
      total = MODEL_HEADER_BYTES + payload_len;
      if (total > MODEL_PAGE_BYTES * chain.size()) begin
        fail($sformatf("%s: payload length %0d does not fit in %0d pages", where, payload_len,
                       chain.size()));
        total = MODEL_PAGE_BYTES * chain.size();
      end
      for (int i = MODEL_HEADER_BYTES; i < int'(total); i++) frame.image.push_back(byte_at(chain, i));
      for (int i = 0; i < int'(total); i++)
        if (!page_written[chain[i/MODEL_PAGE_BYTES]][i%MODEL_PAGE_BYTES]) begin
          fail($sformatf("%s: byte %0d of %0d never written", where, i, total));
          break;
        end
      frame.mode = frame.image[2][7:6];
      frame.window = frame.image[3][1:0];
      frame.pages = chain.size();
      check_crc(frame, where);

      // the records it holds and the model's frame of them
      if (!find_records(stream, seen.raw_len, frame, where)) begin
        next_seq[stream]++;
        frames[stream].push_back(frame);
        return;
      end
      // Cast from a variable of the mode's width: Verilator does not mask a part-select cast to an
      // enum
      config_word = pick_config(stream, frame);
      mode_bits = config_word[2:1];
      frame.model = new(stream, kz_model_mode_e'(mode_bits), config_word[4:3], next_seq[stream]);
      foreach (frame.records[i]) frame.model.add_record(frame.records[i]);
      if (frame.model.data.size() > sb.expected_limit[stream][frame.first_record])
        fail($sformatf("%s: %0d raw bytes past FRAME_LIMIT %0d", where, frame.model.data.size(),
                       sb.expected_limit[stream][frame.first_record]));
      compare_image(frame, where);
      begin
        kz_tier_entry_model model_entry = kz_tier_entry_model::from_frame(
            frame.model, MODEL_HOT, {8'h00, seen.last_page(), seen.first_page()});
        if (model_entry.pack() != entry)
          fail($sformatf("%s: commit entry 0x%016h, model 0x%016h", where, entry,
                         model_entry.pack()));
      end
      parse_codes(frame);
      mode_frames[frame.model.mode]++;
      next_seq[stream]++;
      frames[stream].push_back(frame);
    endfunction

    function byte unsigned byte_at(const ref int chain[$], input int unsigned offset);
      return page_data[chain[offset/MODEL_PAGE_BYTES]][offset%MODEL_PAGE_BYTES];
    endfunction

    function void check_crc(kz_frame_seen frame, string where);
      kz_bytes_t payload;
      bit [31:0] field, computed;
      bit [15:0] check;
      for (int i = MODEL_HEADER_BYTES; i < frame.image.size(); i++) payload.push_back(frame.image[i]);
      field = {frame.image[23], frame.image[22], frame.image[21], frame.image[20]};
      computed = kz_crc::zlib(payload);
      if (field != computed)
        fail($sformatf("%s: CRC field %08h, zlib over the %0d payload bytes gives %08h", where,
                       field, payload.size(), computed));
      check = kz_crc::header16(frame.image, MODEL_HEADER_CHECKED);
      if ({frame.image[19], frame.image[18]} != check)
        fail($sformatf("%s: header check %02h%02h, CRC-16 of header bytes 0-17 gives %04h", where,
                       frame.image[19], frame.image[18], check));
    endfunction

    // Finds the frame's records in the stream's log: from the frame's own bytes when they decode,
    // else by the raw length in the entry. Records dropped before dispatch are skipped on a lenient
    // stream only, and may fall between two records of one frame.
    function bit find_records(int unsigned stream, int unsigned raw_len, kz_frame_seen frame,
                              string where);
      kz_frame decoded;
      kz_bytes_t data;
      string error = kz_frame::decode(frame.image, decoded);
      int unsigned index = next_record[stream];
      int unsigned position = 0;

      frame.records.delete();
      if (error == "") begin
        data = decoded.data;
        while (position < data.size()) begin
          kz_record record;
          if (index >= sb.expected[stream].size()) begin
            fail($sformatf("%s: decoded bytes from offset %0d are not in the stream's log", where,
                           position));
            return 0;
          end
          record = sb.expected[stream][index];
          if (!sb.record_at(data, position, record)) begin
            if (sb.lenient[stream]) begin
              index++;
              continue;
            end
            fail($sformatf("%s: decoded offset %0d does not hold record %0d of the log", where,
                           position, index));
            return by_length(stream, raw_len, frame);
          end
          if (frame.records.size() == 0) frame.first_record = index;
          frame.records.push_back(record);
          position += record.length();
          index++;
        end
      end else begin
        fail($sformatf("%s does not decode: %s", where, error));
        return by_length(stream, raw_len, frame);
      end
      if (frame.records.size() == 0) return 0;
      frame.record_count = frame.records.size();
      next_record[stream] = index;
      return 1;
    endfunction

    // The records from the stream's cursor that make up the entry's raw length, so that a frame
    // whose bytes are wrong is still compared and later frames stay in step
    function bit by_length(int unsigned stream, int unsigned raw_len, kz_frame_seen frame);
      int unsigned index = next_record[stream];
      int unsigned total = 0;
      frame.records.delete();
      if (sb.lenient[stream]) return 0;
      frame.first_record = index;
      while (total < raw_len && index < sb.expected[stream].size()) begin
        frame.records.push_back(sb.expected[stream][index]);
        total += sb.expected[stream][index].length();
        index++;
      end
      if (total != raw_len || frame.records.size() == 0) begin
        fail($sformatf("stream %0d: records from %0d of the log make %0d bytes, not the raw length %0d",
                       stream, next_record[stream], total, raw_len));
        return 0;
      end
      frame.record_count = frame.records.size();
      next_record[stream] = index;
      return 1;
    endfunction

    // MODE of the frame's first record; where MODE writes raced the open, any value written while
    // that record waited
    function bit [31:0] pick_config(int unsigned stream, kz_frame_seen frame);
      bit [31:0] first = sb.expected_mode[stream][frame.first_record];
      bit [31:0] allowed = sb.expected_allowed[stream][frame.first_record];
      bit [4:0] seen = {frame.window, frame.mode, 1'b1};
      if (allowed[seen]) return {27'b0, seen};
      return first;
    endfunction

    function void compare_image(kz_frame_seen frame, string where);
      kz_bytes_t want = frame.model.encode(ts[frame.model.stream]);
      string names[10] = '{
          "magic",
          "stream and mode",
          "window",
          "sequence",
          "raw length",
          "first timestamp",
          "starting delta",
          "payload length",
          "header check",
          "CRC"
      };
      int unsigned starts[11] = '{0, 2, 3, 4, 6, 8, 12, 16, 18, 20, 24};
      string text = "";
      frame.good = 1;
      for (int f = 0; f < 10; f++) begin
        string seen_hex = "", want_hex = "";
        bit differs = 0;
        for (int i = starts[f+1] - 1; i >= int'(starts[f]); i--) begin
          byte unsigned seen_byte = i < frame.image.size() ? frame.image[i] : 8'h00;
          seen_hex = {seen_hex, $sformatf("%02h", seen_byte)};
          want_hex = {want_hex, $sformatf("%02h", want[i])};
          differs |= seen_byte != want[i];
        end
        if (differs) text = {text, $sformatf(" %s %s (model %s)", names[f], seen_hex, want_hex)};
      end
      for (int i = MODEL_HEADER_BYTES; i < want.size() || i < frame.image.size(); i++) begin
        if (i >= want.size() || i >= frame.image.size() || frame.image[i] != want[i]) begin
          text = {text, $sformatf(" payload from byte %0d", i - MODEL_HEADER_BYTES)};
          if (frame.model.mode == MODEL_LZSS || frame.model.mode == MODEL_TS_LZSS)
            text = {text, token_diff(frame.image, want)};
          break;
        end
      end
      if (text != "") begin
        frame.good = 0;
        fail($sformatf("%s (%0d records, mode %0d window %0d) differs from the model:%s", where,
                       frame.record_count, frame.model.mode, frame.model.window, text));
      end
    endfunction

    // The first LZSS token where the design and the model part
    function string token_diff(kz_bytes_t seen_image, kz_bytes_t want_image);
      kz_bytes_t seen_payload, want_payload;
      kz_lzss_token seen_tokens[$], want_tokens[$];
      for (int i = MODEL_HEADER_BYTES; i < seen_image.size(); i++)
        seen_payload.push_back(seen_image[i]);
      for (int i = MODEL_HEADER_BYTES; i < want_image.size(); i++)
        want_payload.push_back(want_image[i]);
      lzss_tokens(seen_payload, seen_tokens);
      lzss_tokens(want_payload, want_tokens);
      for (int t = 0; t < want_tokens.size(); t++) begin
        if (t >= seen_tokens.size())
          return $sformatf(", the design's tokens end at token %0d", t);
        if (seen_tokens[t].length != want_tokens[t].length ||
            seen_tokens[t].distance != want_tokens[t].distance)
          return $sformatf(
              ", token %0d at input offset %0d: design length %0d distance %0d, model length %0d distance %0d",
              t, want_tokens[t].position, seen_tokens[t].length, seen_tokens[t].distance,
              want_tokens[t].length, want_tokens[t].distance);
      end
      return "";
    endfunction

    // Timestamp and value code bits of the hardware's payload
    function void parse_codes(kz_frame_seen frame);
      kz_bytes_t payload, coded;
      kz_record records[$];
      bit [31:0] first_ts, start_delta;
      int unsigned raw_len, count;
      string error;
      if (frame.mode != MODEL_TS && frame.mode != MODEL_TS_LZSS) return;
      for (int i = MODEL_HEADER_BYTES; i < frame.image.size(); i++) payload.push_back(frame.image[i]);
      raw_len = {frame.image[7], frame.image[6]};
      count = raw_len / MODEL_TS_RECORD;
      first_ts = {frame.image[11], frame.image[10], frame.image[9], frame.image[8]};
      start_delta = {frame.image[15], frame.image[14], frame.image[13], frame.image[12]};
      if (frame.mode == MODEL_TS_LZSS) begin
        error = kz_lzss::decode(payload, 128 << frame.window,
                                (count * MODEL_TS_MAX_RECORD_BITS + 7) / 8, coded);
        if (error != "") return;
      end else begin
        coded = payload;
      end
      error = kz_ts_codec::parse(coded, count, first_ts, start_delta, 0, records, frame.ts_bits,
                                 frame.value_bits);
      frame.parsed = error == "";
    endfunction

    // QUERIES
    function kz_frame_seen find(int unsigned stream, bit [13:0] seq);
      for (int i = frames[stream].size() - 1; i >= 0; i--)
        if (frames[stream][i].model != null && frames[stream][i].model.seq == seq)
          return frames[stream][i];
      return null;
    endfunction

    function string summary();
      return $sformatf(
          "frame monitor: %0d commits, RAW %0d LZSS %0d TS %0d TS+LZSS %0d checked against the model, %0d faults",
          commits,
          mode_frames[0],
          mode_frames[1],
          mode_frames[2],
          mode_frames[3],
          failures
      );
    endfunction
  endclass

  kz_frame_monitor tb_frames;
