module tb;
  import kz_model_pkg::*;

  localparam int unsigned ROUND_TRIP_FRAMES = 12;  // per mode and window
  localparam int unsigned TOKEN_CHECK_FRAMES = 4;  // per mode and window
  localparam int unsigned FUZZ_FRAMES = 200;
  localparam int unsigned SERIES_RECORDS = 8192;
  localparam int unsigned TEXT_BYTES = 65536;
  localparam real TIMESTAMP_BITS_TARGET = 1.5;

  int unsigned errors;
  int unsigned checks;
  int unsigned seed;

  // CHECK HELPERS
  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endfunction

  function automatic string show(kz_bytes_t bytes);
    string text = "";
    foreach (bytes[i]) text = {text, $sformatf("%02h ", bytes[i])};
    return text;
  endfunction

  function automatic void check_bytes(string name, kz_bytes_t got, kz_bytes_t want);
    check(got == want, $sformatf("%s: got %s expected %s", name, show(got), show(want)));
  endfunction

  function automatic void check_error(string name, string got, string want);
    check(got == want, $sformatf("%s: error \"%s\", expected \"%s\"", name, got, want));
  endfunction

  function automatic bit starts_with(string text, string prefix);
    return text.len() >= prefix.len() && text.substr(0, prefix.len() - 1) == prefix;
  endfunction

  // Hex text such as "02 41 00 0c"
  function automatic kz_bytes_t hex(string text);
    kz_bytes_t   bytes;
    int unsigned value = 0;
    int unsigned digits = 0;
    for (int i = 0; i <= text.len(); i++) begin
      int character = (i < text.len()) ? int'(text[i]) : 32;
      if (character >= "0" && character <= "9") begin
        value = value * 16 + (character - "0");
        digits++;
      end else if (character >= "a" && character <= "f") begin
        value = value * 16 + (character - "a" + 10);
        digits++;
      end else if (digits != 0) begin
        bytes.push_back(value[7:0]);
        value  = 0;
        digits = 0;
      end
    end
    return bytes;
  endfunction

  // Bit text, MSB first and padded with zeros to a byte. Spaces and underscores are ignored.
  function automatic kz_bytes_t bits(string text);
    kz_bytes_t bytes;
    bit [7:0] partial = 0;
    int unsigned count = 0;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] != "0" && text[i] != "1") continue;
      partial = {partial[6:0], text[i] == "1"};
      count++;
      if (count % 8 == 0) bytes.push_back(partial);
    end
    if (count % 8 != 0) bytes.push_back(partial << (8 - count % 8));
    return bytes;
  endfunction

  function automatic kz_bytes_t word_bytes(bit [31:0] word, int unsigned count = 4);
    kz_bytes_t bytes;
    for (int unsigned i = 0; i < count; i++) bytes.push_back(word[8*i+:8]);
    return bytes;
  endfunction

  // Table-free CRC-32, kept apart from the zlib call on purpose
  function automatic bit [31:0] crc32_bitwise(kz_bytes_t data);
    bit [31:0] crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      crc ^= 32'(data[i]);
      repeat (8) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // Table-free CRC-16 of the header check, kept apart from the model's
  function automatic bit [15:0] crc16_bitwise(kz_bytes_t data, int unsigned count);
    bit [15:0] crc = 16'hFFFF;
    for (int unsigned i = 0; i < count; i++) begin
      crc ^= {data[i], 8'h00};
      repeat (8) crc = crc[15] ? (crc << 1) ^ 16'h1021 : crc << 1;
    end
    return crc;
  endfunction

  // The header check written again over a changed header, so that decode reaches the field
  function automatic kz_bytes_t reseal(kz_bytes_t bytes);
    bit [15:0] header_check = crc16_bitwise(bytes, 18);
    bytes[18] = header_check[7:0];
    bytes[19] = header_check[15:8];
    return bytes;
  endfunction

  // EXPECTED DECODE ERRORS
  function automatic string header_check_error(kz_bytes_t bytes);
    return $sformatf("header check %02h%02h, CRC-16 of bytes 0-17 %04h", bytes[19], bytes[18],
                     crc16_bitwise(bytes, 18));
  endfunction

  function automatic string crc_error(kz_bytes_t bytes);
    return $sformatf("CRC field %02h%02h%02h%02h, payload CRC %08h", bytes[23], bytes[22],
                     bytes[21], bytes[20], crc32_bitwise(bytes[24:bytes.size()-1]));
  endfunction

  function automatic string payload_length_error(kz_bytes_t bytes);
    return $sformatf("payload length field %0d but %0d payload bytes", {bytes[17], bytes[16]},
                     bytes.size() - 24);
  endfunction

  // A RAW payload breaks no rule but its length and its first timestamp
  function automatic string raw_payload_error(kz_bytes_t original, kz_bytes_t payload,
                                              int unsigned raw_len);
    if (payload.size() != raw_len)
      return $sformatf("decoded %0d bytes, raw length %0d", payload.size(), raw_len);
    if (payload[0:3] != original[0:3])
      return $sformatf(
          "first timestamp field %02h%02h%02h%02h, first record %02h%02h%02h%02h",
          original[3],
          original[2],
          original[1],
          original[0],
          payload[3],
          payload[2],
          payload[1],
          payload[0]
      );
    return "";
  endfunction

  // Behind a matching header and CRC only a payload rule can reject
  function automatic bit payload_rule(string error);
    return error == "" || starts_with(error, "LZSS: ") || starts_with(error, "TS: ") ||
        starts_with(error, "decoded ") || starts_with(error, "first timestamp field ");
  endfunction

  // The frame takes the payload under a matching length and CRC, and is decoded
  function automatic string decode_payload(kz_frame frame, kz_bytes_t payload,
                                           output kz_frame decoded);
    frame.payload = payload;
    frame.payload_len = payload.size();
    frame.crc = crc32_bitwise(payload);
    return kz_frame::decode({frame.header_bytes(), frame.payload}, decoded);
  endfunction

  // Bytes with no repeated 3-byte sequence and none of 0xFA-0xFC
  function automatic kz_bytes_t filler(int unsigned count);
    kz_bytes_t bytes;
    for (int unsigned j = 0; bytes.size() < count; j++) begin
      bytes.push_back(8'hF0 + 8'(j / 200));
      if (bytes.size() < count) bytes.push_back(8'(j % 200));
    end
    return bytes;
  endfunction

  function automatic bit unique_triples(kz_bytes_t bytes);
    bit seen[int unsigned];
    for (int unsigned i = 0; i + 2 < bytes.size(); i++) begin
      int unsigned key = {8'h00, bytes[i], bytes[i+1], bytes[i+2]};
      if (seen.exists(key)) return 0;
      seen[key] = 1;
    end
    return 1;
  endfunction

  // All-literal groups of eight
  function automatic kz_bytes_t literal_groups(kz_bytes_t literals);
    kz_bytes_t bytes;
    foreach (literals[i]) begin
      if (i % 8 == 0) bytes.push_back(8'h00);
      bytes.push_back(literals[i]);
    end
    return bytes;
  endfunction

  // Second LZSS search, far to near with >=, to check every token of a payload
  function automatic string check_tokens(kz_bytes_t data, kz_uints_t ends, int unsigned window,
                                         kz_bytes_t payload);
    int unsigned index = 0;
    int unsigned position = 0;
    int unsigned segment = 0;
    int unsigned segment_end;
    int unsigned best_length, best_distance, run, reach;
    bit [ 7:0] flags;
    bit [15:0] code;

    while (index < payload.size()) begin
      flags = payload[index++];
      for (int b = 0; b < 8 && index < payload.size(); b++) begin
        while (segment < ends.size() && ends[segment] <= position) segment++;
        segment_end = (segment < ends.size()) ? ends[segment] : data.size();
        best_length = 0;
        best_distance = 0;
        reach = (position < window) ? position : window;
        for (int unsigned d = reach; d >= 1; d--) begin
          run = 0;
          while (run < 34 && position + run < segment_end && data[position+run] == data[position+run-d])
          run++;
          if (run >= 3 && run >= best_length) begin
            best_length   = run;
            best_distance = d;
          end
        end
        if (flags[b]) begin
          code = {payload[index+1], payload[index]};
          index += 2;
          if (32'(code[13:9]) + 3 != best_length || 32'(code[8:0]) + 1 != best_distance)
            return $sformatf(
                "position %0d: match %0d/%0d, search gives %0d/%0d",
                position,
                32'(code[13:9]) + 3,
                32'(code[8:0]) + 1,
                best_length,
                best_distance
            );
          position += best_length;
        end else begin
          if (best_length != 0)
            return $sformatf(
                "position %0d: literal where a %0d-byte match at %0d exists",
                position,
                best_length,
                best_distance
            );
          if (payload[index] != data[position])
            return $sformatf(
                "position %0d: literal %02h, data %02h", position, payload[index], data[position]
            );
          index++;
          position++;
        end
      end
    end
    if (position != data.size())
      return $sformatf("tokens cover %0d of %0d bytes", position, data.size());
    return "";
  endfunction

  function automatic kz_uints_t record_ends(kz_frame frame);
    kz_uints_t   ends;
    int unsigned total = 0;
    foreach (frame.records[i]) begin
      total += frame.records[i].length();
      ends.push_back(total);
    end
    return ends;
  endfunction

  // DIRECTED LZSS
  function automatic void lzss_case(string name, string text, kz_uints_t ends, int unsigned window,
                                    string expected);
    kz_bytes_t data;
    kz_bytes_t decoded;
    kz_bytes_t payload;
    string error;
    for (int i = 0; i < text.len(); i++) data.push_back(text[i]);
    payload = kz_lzss::encode(data, ends, window);
    check_bytes({"LZSS ", name}, payload, hex(expected));
    error = kz_lzss::decode(payload, window, data.size(), decoded);
    check(error == "" && decoded == data, {"LZSS ", name, ": decode ", error});
  endfunction

  task automatic test_lzss_directed();
    kz_bytes_t data, payload, expected, decoded, gap;
    kz_uints_t whole;  // no record ends, one segment
    string error;

    lzss_case("run of one byte", "AAAAAAAAAA", whole, 128, "02 41 00 0c");
    lzss_case("overlap at distance 2", "ababababab", whole, 128, "04 61 62 01 0a");
    lzss_case("34-byte cap", "BBBBBBBBBBBBBBBBBBBBBBBBBBBBBBBBBBBBBBBB", whole, 512,
              "06 42 00 3e 00 04");
    lzss_case("record end cuts a match", "xyzxyzxyzxyz", {8, 12}, 256, "18 78 79 7a 02 04 02 02");
    lzss_case("same text in one record", "xyzxyzxyzxyz", whole, 256, "08 78 79 7a 02 0c");
    lzss_case("tie takes nearest", "abcXabcYabc", whole, 128, "50 61 62 63 58 03 00 59 03 00");
    lzss_case("longest beats nearest", "abcdeXabcYabcde", whole, 128,
              "40 61 62 63 64 65 58 05 00 59 01 09 04");
    lzss_case("short record stays literal", "abcab", {3, 5}, 128, "00 61 62 63 61 62");

    // Window limits: distance exactly W matches, W + 1 does not
    for (int code = 0; code < 3; code++) begin
      int unsigned window = 128 << code;
      bit [15:0] token;
      gap = filler(window - 3);
      check(unique_triples({8'hFA, 8'hFB, 8'hFC, gap}), "filler repeats a triple");

      data = {8'hFA, 8'hFB, 8'hFC, gap, 8'hFA, 8'hFB, 8'hFC};
      token = 16'(window - 1);
      expected = literal_groups(data[0:window-1]);
      expected = {expected, 8'h01, token[7:0], token[15:8]};
      payload = kz_lzss::encode(data, whole, window);
      check_bytes($sformatf("LZSS distance %0d in window %0d", window, window), payload, expected);
      error = kz_lzss::decode(payload, window, data.size(), decoded);
      check(error == "" && decoded == data, {"LZSS window decode ", error});

      gap = filler(window - 2);
      data = {8'hFA, 8'hFB, 8'hFC, gap, 8'hFA, 8'hFB, 8'hFC};
      payload = kz_lzss::encode(data, whole, window);
      check_bytes($sformatf("LZSS distance %0d in window %0d", window + 1, window), payload,
                  literal_groups(data));
      if (window < 512) begin
        token = 16'(window);
        expected = literal_groups(data[0:window-1]);
        expected = {expected, 8'h02, data[window], token[7:0], token[15:8]};
        payload = kz_lzss::encode(data, whole, window * 2);
        check_bytes($sformatf("LZSS distance %0d in window %0d", window + 1, window * 2), payload,
                    expected);
        error = kz_lzss::decode(payload, window, data.size(), decoded);
        check_error($sformatf("LZSS distance %0d decoded in window %0d", window + 1, window), error,
                    $sformatf("distance %0d beyond window %0d", window + 1, window));
      end
    end

    // Malformed payloads
    error = kz_lzss::decode(hex("01 00 00"), 512, 100, decoded);
    check_error("LZSS match before the frame start", error,
                "distance 1 reaches before the frame start at output 0");
    error = kz_lzss::decode(hex("02 41 00 40"), 512, 100, decoded);
    check_error("LZSS match with bits 15:14", error,
                "match token 4000 has bits 15:14 set at byte 2");
    error = kz_lzss::decode(hex("02 41 00"), 512, 100, decoded);
    check_error("LZSS cut match", error, "match token cut by the payload end at byte 2");
    error = kz_lzss::decode(hex("00 41 42 43 44 45 46 47 48 00"), 512, 100, decoded);
    check_error("LZSS flag byte without tokens", error,
                "flag byte without tokens at the payload end");
    error = kz_lzss::decode(hex("04 41 42"), 512, 100, decoded);
    check_error("LZSS unused flag bits", error,
                "unused flag bits set in the last group (flags 04)");
    error = kz_lzss::decode(hex("02 41 00 3e"), 512, 20, decoded);
    check_error("LZSS match past the output limit", error, "output exceeds 20 bytes");
  endtask

  // DIRECTED TIME SERIES
  function automatic void ts_case(string name, bit [31:0] start_delta, bit [31:0] times[$],
                                  bit [31:0] values[$], string expected, bit [31:0] end_delta);
    kz_frame frame = new(9, MODEL_TS, 2, 3);
    kz_frame decoded;
    kz_ts_state state = new();
    kz_bytes_t bytes;
    string error;
    state.delta = start_delta;
    foreach (times[i]) frame.add_record(kz_record::make_ts(9, times[i], values[i]));
    bytes = frame.encode(state);
    check_bytes({"TS ", name}, frame.payload, bits(expected));
    check(frame.start_delta == start_delta && frame.first_ts == times[0], {
          "TS ", name, ": header fields"});
    check(state.delta == end_delta, $sformatf(
          "TS %s: delta after frame %08h, expected %08h", name, state.delta, end_delta));
    error = kz_frame::decode(bytes, decoded);
    check(error == "" && frame.compare(decoded) == "", {"TS ", name, ": decode ", error});
  endfunction

  task automatic test_ts_directed();
    bit [31:0] base = 32'h1000_0000;
    bit [31:0] period = 1000;
    bit [31:0] zero3[$] = '{0, 0, 0};
    int residuals[$] = '{
        0,
        1,
        -1,
        -64,
        63,
        64,
        -65,
        255,
        -256,
        256,
        -257,
        2047,
        -2048,
        2048,
        -2049
    };
    string codes[$] = '{
        "0",
        "10 0000001",
        "10 1111111",
        "10 1000000",
        "10 0111111",
        "110 001000000",
        "110 110111111",
        "110 011111111",
        "110 100000000",
        "1110 000100000000",
        "1110 111011111111",
        "1110 011111111111",
        "1110 100000000000",
        "1111 00000000000000000000100000000000",
        "1111 11111111111111111111011111111111"
    };
    bit [31:0] differences[$];
    bit [31:0] values[$];
    bit [31:0] times[$];
    string value_codes;
    kz_frame frame;
    kz_frame decoded;
    kz_bytes_t bytes;
    string error;

    // Residual classes: the first record is always on the grid, the third follows the new state
    foreach (residuals[i]) begin
      bit [31:0] x = residuals[i];
      bit seven_bit = residuals[i] >= -64 && residuals[i] <= 63;
      bit [31:0] t1 = base + period + x;
      bit [31:0] t2 = seven_bit ? base + 2 * period : t1 + period + x;
      ts_case($sformatf("residual %0d", residuals[i]), period, '{base, t1, t2}, zero3, {
              "0 00 ", codes[i], " 00 0 00"}, seven_bit ? period : period + x);
    end

    // Jitter rules
    ts_case("isolated jitter", period,
            '{base, base + period + 5, base + 2 * period, base + 3 * period}, '{0, 0, 0, 0},
            "0 00 10 0000101 00 0 00 0 00", period);
    ts_case("grid moved", period,
            '{base, base + period + 5, base + 2 * period + 5, base + 3 * period + 5}, '{0, 0, 0, 0},
            "0 00 10 0000101 00 10 0000101 00 0 00", period);

    // 32-bit wrap and non-monotonic time
    ts_case("escape across the wrap", period, '{32'hFFFF_FF00, 32'h0000_0EA0, 32'h0000_1E40}, zero3,
            "0 00 1111 00000000000000000000101110111000 00 0 00", 32'd4000);
    ts_case("jitter across the wrap", period, '{32'hFFFF_FC18, 32'hFFFF_FFFD, 32'h0000_03E8}, zero3,
            "0 00 10 1111101 00 0 00", period);
    ts_case("time going back", 32'd100, '{32'd5000, 32'd4000, 32'd3000}, zero3,
            "0 00 1110 101110110100 00 0 00", 32'hFFFF_FC18);

    // From a zero delta the second record re-anchors, so a short period is learned at once
    times  = {};
    values = {};
    for (int i = 0; i <= 11; i++) begin
      times.push_back(base + 7 * i);
      values.push_back(0);
    end
    ts_case("period learned from delta 0", 32'd0, times, values, {
            "0 00 10 0000111 00 0 00 0 00 0 00 0 00 0 00 0 00 0 00 0 00 0 00 0 00"}, 32'd7);
    times = {};
    values = {};

    // Ramps. A jittered sample before a re-anchor leaves the delta off by its jitter, and the
    // residuals after the re-anchor grow by that much. The second of them re-anchors on the ramp.
    ts_case("ramp after a re-anchor", period, '{
            base,
            base + period + 7,
            base + period + 3000,
            base + period + 6000,
            base + period + 9000,
            base + period + 12000
            }, '{0, 0, 0, 0, 0, 0}, {
            "0 00 10 0000111 00 1110 011111010000 00 10 0000111 00 10 0001110 00 0 00"}, 32'd3000);
    ts_case("ramp to the 7-bit edge", period, '{
            base,
            base + period - 32,
            base + period + 3000,
            base + period + 6000,
            base + period + 9000,
            base + period + 12000
            }, '{0, 0, 0, 0, 0, 0}, {
            "0 00 10 1100000 00 1110 011111010000 00 10 1100000 00 10 1000000 00 0 00"}, 32'd3000);

    // Three nonzero residuals 5, 8, 11: the third is on a ramp (8 - 5 = 11 - 8). The delta is then
    // 3 too long, the next residuals are -14 (after the re-anchor), -17 (its step is not -14, so the
    // grid is kept) and -20, which ramps again and learns the period.
    ts_case("ramp of three nonzero residuals", period, '{
            base,
            base + period + 5,
            base + 2 * period + 8,
            base + 3 * period + 11,
            base + 4 * period,
            base + 5 * period,
            base + 6 * period,
            base + 7 * period
            }, '{0, 0, 0, 0, 0, 0, 0, 0}, {
            "0 00 10 0000101 00 10 0001000 00 10 0001011 00 10 1110010 00 10 1101111 00 ",
            "10 1101100 00 0 00"}, period);

    // Not ramps: 7 and 14 after a clean record, and 7, 0, -7
    ts_case("jitter 7 then 14 after a clean record", period, '{
            base,
            base + period,
            base + 2 * period + 7,
            base + 3 * period + 14,
            base + 4 * period
            }, '{0, 0, 0, 0, 0}, "0 00 0 00 10 0000111 00 10 0001110 00 0 00", period);
    ts_case("jitter 7, 0 and -7", period, '{
            base,
            base + period + 7,
            base + 2 * period,
            base + 3 * period - 7,
            base + 4 * period
            }, '{0, 0, 0, 0, 0}, "0 00 10 0000111 00 0 00 10 1111001 00 0 00", period);

    // A frame open clears the history, so a ramp that starts in the next frame is caught only at
    // its third residual
    ts_case("re-anchor from a jittered sample at the frame end", period, '{
            base, base + period + 7, base + period + 3000
            }, zero3, "0 00 10 0000111 00 1110 011111010000 00", 32'd2993);
    ts_case("ramp after a frame open", 32'd2993, '{
            base + period + 6000,
            base + period + 9000,
            base + period + 12000,
            base + period + 15000,
            base + period + 18000
            }, '{0, 0, 0, 0, 0}, "0 00 10 0000111 00 10 0001110 00 10 0010101 00 0 00", 32'd3000);

    // Value zigzag classes
    differences = '{
        0,
        -1,
        127,
        -128,
        128,
        -129,
        -32768,
        32768,
        -32769,
        32'h7FFF_FFFF,
        32'h8000_0000
    };
    value_codes = {
      "0 00 ",
      "0 01 00000001 ",
      "0 01 11111110 ",
      "0 01 11111111 ",
      "0 10 0000000100000000 ",
      "0 10 0000000100000001 ",
      "0 10 1111111111111111 ",
      "0 11 00000000000000010000000000000000 ",
      "0 11 00000000000000010000000000000001 ",
      "0 11 11111111111111111111111111111110 ",
      "0 11 11111111111111111111111111111111"
    };
    foreach (differences[i]) begin
      values.push_back((i == 0 ? 32'd0 : values[i-1]) + differences[i]);
      times.push_back(base + i * period);
    end
    ts_case("value classes", period, times, values, value_codes, period);

    // Malformed TS payloads
    frame = new(9, MODEL_TS, 2, 3);
    frame.add_record(kz_record::make_ts(9, base, 0));
    void'(frame.encode());
    error = decode_payload(frame, bits("10 0000000 00"), decoded);
    check_error("TS zero residual in the 7-bit class", error,
                "TS: record 0 residual 0 coded in a 7-bit field");
    error = decode_payload(frame, bits("0 00 1"), decoded);
    check_error("TS nonzero pad bits", error, "TS: nonzero pad bits");
    error = decode_payload(frame, bits("0 00 00000 00000000"), decoded);
    check_error("TS trailing byte", error, "TS: 1 payload bytes after the last record");
    error = decode_payload(frame, bits("0 10 0000000000000000"), decoded);
    check_error("TS zero value in the 16-bit class", error,
                "TS: record 0 value zigzag 00000000 coded in a 16-bit field");
  endtask

  // DIRECTED TS+LZSS SEGMENTS
  task automatic test_ts_lzss_directed();
    kz_frame frame;
    kz_frame decoded;
    kz_ts_state state;
    kz_bytes_t bytes;
    string error;

    // Every record adds three zero bits, so each segment is one byte and nothing matches
    frame = new(1, MODEL_TS_LZSS, 2, 0);
    state = new();
    state.delta = 50;
    for (int i = 0; i < 24; i++) frame.add_record(kz_record::make_ts(1, 32'd7 + i * 50, 0));
    bytes = frame.encode(state);
    check_bytes("TS+LZSS one-byte segments", frame.payload, hex("00 00 00 00 00 00 00 00 00 00 00"
                ));
    error = kz_frame::decode(bytes, decoded);
    check(error == "" && frame.compare(decoded) == "", {"TS+LZSS one-byte segments: ", error});

    // Six bytes of 0x6a from two records: "0 11" and z 53535353 (35 bits) fill bytes 0-3,
    // "0 10" and z 9a80 (19 bits) bytes 4-5 and the pad byte. The segment ends at bytes 4, 6
    // and 7 allow only the match of bytes 1-3.
    frame = new(63, MODEL_TS_LZSS, 2, 14'h3FFF);
    state = new();
    state.delta = 1000;
    frame.add_record(kz_record::make_ts(63, 32'h0BAD_F00D, 32'hD656_5656));
    frame.add_record(kz_record::make_ts(63, 32'h0BAD_F00D + 1000, 32'hD656_A396));
    bytes = frame.encode(state);
    check_bytes("TS+LZSS frame", bytes, {
                hex("4b 5a ff 02 ff 3f 10 00 0d f0 ad 0b e8 03 00 00 07 00 f9 dd"),
                word_bytes(crc32_bitwise(hex("02 6a 00 00 6a 6a 00"))),
                hex("02 6a 00 00 6a 6a 00")
                });
    error = kz_frame::decode(bytes, decoded);
    check(error == "" && frame.compare(decoded) == "", {"TS+LZSS frame decode: ", error});
  endtask

  // DIRECTED HEADER, CRC, ENTRY, LIMIT
  task automatic test_header_directed();
    kz_frame frame;
    kz_frame decoded;
    kz_bytes_t bytes;
    kz_bytes_t broken;
    kz_bytes_t check_text = hex("31 32 33 34 35 36 37 38 39");
    string error;

    check(kz_crc::zlib(check_text) == 32'hCBF4_3926, "zlib CRC of 123456789");
    check(crc32_bitwise(check_text) == 32'hCBF4_3926, "bitwise CRC of 123456789");
    check(kz_crc::header16(check_text, 9) == 16'h29B1, "header CRC-16 of 123456789");
    check(crc16_bitwise(check_text, 9) == 16'h29B1, "bitwise CRC-16 of 123456789");
    check(kz_crc::header16_self_check(), "header CRC-16 self-check");

    frame = new(5, MODEL_RAW, 1, 14'h2A5B);
    frame.add_record(kz_record::make(5, hex("78 56 34 12 68 65 6c 6c 6f")));
    bytes = frame.encode();
    check_bytes("RAW frame", bytes, {
                hex("4b 5a 05 01 5b 2a 09 00 78 56 34 12 00 00 00 00 09 00 8f 51"),
                word_bytes(crc32_bitwise(hex("78 56 34 12 68 65 6c 6c 6f"))),
                hex("78 56 34 12 68 65 6c 6c 6f")
                });
    check(frame.pages() == 1, "RAW frame pages");
    error = kz_frame::decode(bytes, decoded);
    check(error == "" && frame.compare(decoded) == "", {"RAW frame decode: ", error});

    // LZSS frame whose second record cuts a run of 0x41
    frame = new(2, MODEL_LZSS, 0, 14'h0100);
    frame.add_record(kz_record::make(2, hex("00 00 00 00 41 41 41 41")));
    frame.add_record(kz_record::make(2, hex("41 41 41 41 41 41")));
    check_bytes("LZSS frame", frame.encode(), {
                hex("4b 5a 42 00 00 01 0e 00 00 00 00 00 00 00 00 00 09 00 d4 ac"),
                word_bytes(crc32_bitwise(hex("1a 00 00 00 41 00 00 00 06"))),
                hex("1a 00 00 00 41 00 00 00 06")
                });

    // Header faults. A field checked after the header check is resealed, so that its own rule
    // must reject it.
    broken = bytes;
    broken[0] = 8'h4A;
    check_error("bad magic", kz_frame::decode(broken, decoded), "magic 5a4a");
    broken = bytes;
    broken[3] = 8'h05;
    check_error("window byte bits 7:2", kz_frame::decode(broken, decoded),
                "header byte 3 reserved bits 05");
    broken = bytes;
    broken[5] = 8'h6A;
    check_error("sequence bits 15:14", kz_frame::decode(broken, decoded),
                "sequence bits 15:14 set (6a)");
    broken = bytes;
    broken[16] = 8'h08;
    broken = reseal(broken);
    check_error("wrong payload length", kz_frame::decode(broken, decoded),
                "payload length field 8 but 9 payload bytes");
    broken = bytes;
    broken[18] ^= 8'h01;
    check_error("wrong header check", kz_frame::decode(broken, decoded),
                header_check_error(broken));
    broken = bytes;
    broken[9] ^= 8'h20;
    check_error("header bit under the check", kz_frame::decode(broken, decoded),
                header_check_error(broken));
    broken = bytes;
    broken[12] = 8'h01;
    broken = reseal(broken);
    check_error("RAW starting delta", kz_frame::decode(broken, decoded),
                "starting delta 00000001 in a non-TS mode");
    broken = bytes;
    broken[8] = 8'h79;
    broken = reseal(broken);
    check_error("wrong first timestamp", kz_frame::decode(broken, decoded),
                "first timestamp field 12345679, first record 12345678");
    broken = bytes;
    broken[6] = 8'h00;
    broken = reseal(broken);
    check_error("raw length 0", kz_frame::decode(broken, decoded), "raw length 0 out of range");
    broken = bytes;
    broken[30] = 8'h00;
    check_error("CRC mismatch", kz_frame::decode(broken, decoded), crc_error(broken));
    broken = bytes;
    void'(broken.pop_back());
    check_error("short frame", kz_frame::decode(broken, decoded),
                "payload length field 9 but 8 payload bytes");
    check_error("short header", kz_frame::decode(hex("4b 5a 05 01"), decoded),
                "frame of 4 bytes is shorter than its header");

    // Tier table entry
    begin
      kz_tier_entry_model entry = new();
      kz_tier_entry_model other = new();
      entry.state = MODEL_HOT;
      entry.seq = 14'h1234;
      entry.raw_len = 4096;
      entry.pages = 20;
      entry.set_hot(8'hAB, 8'hCD);
      check(entry.pack() == 64'h0006_6D5D_2000_91A1, $sformatf("entry pack %016h", entry.pack()));
      check(other.unpack(64'h0091_A2B0_C0C9_FFFC
            ) && other.state == MODEL_COLD && other.seq == 14'h3FFF && other.raw_len == 100 &&
                other.pages == 3 && other.location == 24'h123456,
            "entry unpack");
      check(!other.unpack(64'h0800_0000_0000_0001), "entry unpack accepts bits 63:59");
      check(!other.unpack(64'h5), "entry unpack accepts state 5");
      check(kz_tier_entry_model::pages_for(232) == 1 && kz_tier_entry_model::pages_for(233
            ) == 2 && kz_tier_entry_model::pages_for(5040) == 20, "entry pages");
    end

    // Limit closes
    begin
      kz_uints_t starts = kz_frame_plan::limit_starts('{100, 100, 56, 1, 256, 255, 1, 4}, 256);
      kz_uints_t expected = '{0, 3, 4, 5, 7};
      check(starts == expected, "limit closes at FRAME_LIMIT 256");
      starts   = kz_frame_plan::limit_starts('{4096, 4, 4092, 1}, 4096);
      expected = '{0, 1, 3};
      check(starts == expected, "limit closes at FRAME_LIMIT 4096");
      check(kz_frame_plan::record_worst_bytes(MODEL_LZSS, 9
            ) == 11 && kz_frame_plan::record_worst_bytes(MODEL_TS_LZSS, 8
            ) == 11 && kz_frame_plan::reserve_pages(28 + 256) == 2, "worst-case bytes and pages");
    end
  endtask

  // STREAM MODEL
  task automatic test_stream_model();
    kz_stream_model model = new(7);
    kz_sensor_gen   source = new(seed, 7, 1000, 32'hFFFF_0000, 0, 0);
    kz_frame first, second;
    bit [31:0] delta_after_first;

    first = model.open(MODEL_TS, 2);
    for (int i = 0; i < 64; i++) model.accept(source.next());
    void'(model.close());
    delta_after_first = model.ts.delta;
    second = model.open(MODEL_TS_LZSS, 1);
    for (int i = 0; i < 64; i++) model.accept(source.next());
    void'(model.close());
    check(first.seq == 0 && second.seq == 1 && model.next_seq == 2, "stream sequence numbers");
    check(
        first.start_delta == 0 && second.start_delta == delta_after_first &&
              delta_after_first == 1000,
        $sformatf("starting delta carried: %0d then %0d", first.start_delta, second.start_delta));
    check(model.find(1) == second && model.find(2) == null, "stream find by sequence");
    check(model.log.size() == 1024 && model.accepted.size() == 128, "stream log size");

    // RAW frames leave the time-series state alone
    void'(model.open(MODEL_RAW, 0));
    model.accept(source.next());
    void'(model.close());
    check(model.ts.delta == 1000 && model.frames[2].start_delta == 0, "RAW frame and TS state");

    model.next_seq = 14'h3FFF;
    first = model.open(MODEL_RAW, 0);
    model.accept(source.next());
    void'(model.close());
    second = model.open(MODEL_RAW, 0);
    check(first.seq == 14'h3FFF && second.seq == 0, "sequence wraps at 2^14");
  endtask

  // GENERATORS
  task automatic test_generators();
    kz_text_gen text_a = new(seed, 1);
    kz_text_gen text_b = new(seed, 1);
    kz_text_gen text_c = new(seed + 1, 1);
    kz_sensor_gen sensor_a = new(seed, 2, 1000);
    kz_sensor_gen sensor_b = new(seed, 2, 1000);
    bit same = 1;
    bit differs = 0;
    bit lengths_ok = 1;
    int unsigned shortest = 1000, longest = 0;
    kz_record record;

    for (int i = 0; i < 2000; i++) begin
      record = text_a.next();
      same &= record.equals(text_b.next());
      differs |= !record.equals(text_c.next());
      lengths_ok &= record.length() >= 4 && record.length() <= 256;
      if (record.length() < shortest) shortest = record.length();
      if (record.length() > longest) longest = record.length();
      record = sensor_a.next();
      same &= record.equals(sensor_b.next());
      lengths_ok &= record.length() == 8;
    end
    check(same, "generators repeat for one seed");
    check(differs, "generators differ between seeds");
    check(lengths_ok, "generated record lengths");
    check(shortest <= 8 && longest >= 240, $sformatf(
          "text lengths span %0d to %0d", shortest, longest));
    check(sensor_a.jittered > 60 && sensor_a.jittered < 140, $sformatf(
          "sensor jitter drew %0d of 2000 samples", sensor_a.jittered));
  endtask

  // RANDOM ROUND TRIPS
  function automatic void round_trip(kz_frame frame, kz_bytes_t bytes, kz_ts_state start,
                                     bit check_search);
    kz_frame decoded;
    kz_bytes_t coded;
    kz_uints_t ends;
    kz_ts_state scratch;
    int unsigned ts_bits, value_bits;
    string error;
    string tag = frame.to_string();

    error = kz_frame::decode(bytes, decoded);
    check(error == "", {"round trip decode: ", error, " in ", tag});
    check(frame.compare(decoded) == "", {"round trip compare: ", frame.compare(decoded), " in ", tag
          });
    check(decoded.data.size() == frame.raw_len && frame.raw_len <= 4096, {"raw length in ", tag});
    check({bytes[23], bytes[22], bytes[21], bytes[20]} == crc32_bitwise(frame.payload), {
          "header CRC against bitwise CRC in ", tag});
    check(bytes.size() == 24 + frame.payload_len, {"frame size in ", tag});
    if (kz_frame::is_ts(frame.mode)) begin
      check(decoded.records.size() == frame.records.size(), {"TS record count in ", tag});
      foreach (frame.records[i])
      if (i < decoded.records.size())
        check(decoded.records[i].equals(frame.records[i]), {"TS record compare in ", tag});
    end

    if (!check_search) return;
    if (frame.mode == MODEL_LZSS) begin
      error = check_tokens(frame.data, record_ends(frame), kz_frame::window_bytes(frame.window),
                           frame.payload);
      check(error == "", {"LZSS token search: ", error, " in ", tag});
    end else if (frame.mode == MODEL_TS_LZSS) begin
      scratch = start.copy();
      coded   = kz_ts_codec::encode(frame.records, scratch, ends, ts_bits, value_bits);
      error   = check_tokens(coded, ends, kz_frame::window_bytes(frame.window), frame.payload);
      check(error == "", {"TS+LZSS token search: ", error, " in ", tag});
    end
  endfunction

  // One stream of frames, each up to a limit close or shorter as a flush would make it
  function automatic void round_trip_stream(kz_rng rng, kz_model_mode_e mode, bit [1:0] window);
    kz_stream_model model = new(rng.below(64));
    kz_text_gen text = new(rng.next(), model.stream, rng.next());
    kz_sensor_gen sensor = new(rng.next(), model.stream, rng.range(1, 1000000), rng.next());
    int unsigned limit = rng.range(256, 4096);
    int unsigned stop;
    kz_record record;
    kz_record previous;
    kz_ts_state start;
    kz_frame frame;

    // Cleared here because one simulator kept this handle from the previous call
    previous = null;
    model.next_seq = 14'(rng.next());
    model.ts.delta = rng.chance(500) ? rng.next() : 0;
    for (int f = 0; f < ROUND_TRIP_FRAMES; f++) begin
      stop  = rng.chance(250) ? rng.range(1, 20) : 1000;
      start = model.ts.copy();
      void'(model.open(mode, window));
      for (int r = 0; r < int'(stop); r++) begin
        record = kz_frame::is_ts(mode) ? sensor.next() : text.next();

        // Repeated records put matches across record ends
        if (previous != null && rng.chance(150)) record = previous.copy();
        previous = record;
        if (r > 0 && model.closes_before(record.length(), limit)) break;
        model.accept(record);
      end
      frame = model.close();
      round_trip(frame, {frame.header_bytes(), frame.payload}, start, f < TOKEN_CHECK_FRAMES);
    end
  endfunction

  task automatic test_round_trips();
    kz_rng rng = new(seed ^ 32'h5EED_0001);
    kz_model_mode_e modes[8] = '{
        MODEL_RAW,
        MODEL_LZSS,
        MODEL_LZSS,
        MODEL_LZSS,
        MODEL_TS,
        MODEL_TS_LZSS,
        MODEL_TS_LZSS,
        MODEL_TS_LZSS
    };
    bit [1:0] windows[8] = '{1, 0, 1, 2, 2, 0, 1, 2};

    foreach (modes[m]) round_trip_stream(rng, modes[m], windows[m]);
    $display("round trips: %0d frames in each of 8 mode and window settings", ROUND_TRIP_FRAMES);
  endtask

  // MALFORMED INPUT
  int unsigned fuzz_changed_rejected;
  int unsigned fuzz_changed_decoded;
  int unsigned fuzz_changed_kept;  // changed payloads that no rule can reject
  int unsigned fuzz_garbage_rejected;
  int unsigned fuzz_garbage_decoded;

  function automatic void fuzz_frame(kz_rng rng);
    kz_model_mode_e mode = kz_model_mode_e'(rng.below(4));
    kz_frame frame = new(rng.below(64), mode, 2'(rng.below(3)), 14'(rng.next()));
    kz_text_gen text = new(rng.next(), 32'(frame.stream));
    kz_sensor_gen sensor = new(rng.next(), 32'(frame.stream), rng.range(1, 5000));
    int unsigned count = rng.range(1, 40);
    int unsigned bit_index;
    kz_frame decoded;
    kz_bytes_t bytes, broken, original;
    string error;
    string tag;
    string rule;

    for (int r = 0; r < int'(count) && frame.raw_length() < 3800; r++)
    frame.add_record(kz_frame::is_ts(mode) ? sensor.next() : text.next());
    bytes = frame.encode();
    tag = frame.to_string();

    // One payload bit: the CRC must catch it
    broken = bytes;
    bit_index = rng.below(8 * frame.payload_len);
    broken[24+bit_index/8][bit_index%8] ^= 1'b1;
    check_error({"payload bit flip in ", tag}, kz_frame::decode(broken, decoded),
                crc_error(broken));

    // One header bit: the rule of its field, or else the header check or the CRC
    broken = bytes;
    bit_index = rng.below(8 * 24);
    broken[bit_index/8][bit_index%8] ^= 1'b1;
    error = kz_frame::decode(broken, decoded);
    if (bit_index < 16) rule = "magic ";
    else if (bit_index >= 26 && bit_index < 32) rule = "header byte 3 reserved bits ";
    else if (bit_index >= 46 && bit_index < 48) rule = "sequence bits 15:14 set ";
    else if (bit_index < 160) rule = "header check ";
    else rule = "CRC field ";
    check(starts_with(error, rule), $sformatf(
          "header bit %0d flip: error \"%s\", expected \"%s...\" in %s",
          bit_index,
          error,
          rule,
          tag
          ));

    // Truncation or an extra byte
    broken = bytes;
    if (rng.chance(500)) void'(broken.pop_back());
    else broken.push_back(8'(rng.next()));
    check_error({"length change in ", tag}, kz_frame::decode(broken, decoded),
                payload_length_error(broken));

    // A few payload bytes changed behind a matching CRC. RAW has an exact outcome, and in the
    // other modes only a payload rule may reject.
    original = frame.payload;
    broken = original;
    repeat (rng.range(1, 3)) broken[rng.below(broken.size())] = 8'(rng.next());
    error = decode_payload(frame, broken, decoded);
    if (mode == MODEL_RAW)
      check_error({"changed RAW payload in ", tag}, error,
                  raw_payload_error(original, broken, frame.raw_len));
    else if (broken == original) check_error({"unchanged payload in ", tag}, error, "");
    else
      check(payload_rule(error), {
            "changed payload rejected by no payload rule: ", error, " in ", tag});
    if (broken == original ||
        (mode == MODEL_RAW && raw_payload_error(original, broken, frame.raw_len) == ""))
      fuzz_changed_kept++;
    if (error != "") fuzz_changed_rejected++;
    else fuzz_changed_decoded++;

    // Payload garbage behind a matching CRC and length must end without a crash
    broken = {};
    repeat (rng.range(1, 600)) broken.push_back(8'(rng.next()));
    error = decode_payload(frame, broken, decoded);
    if (mode == MODEL_RAW)
      check_error({"RAW garbage in ", tag}, error,
                  raw_payload_error(original, broken, frame.raw_len));
    else check(payload_rule(error), {"garbage rejected by no payload rule: ", error, " in ", tag});
    if (error != "") fuzz_garbage_rejected++;
    else fuzz_garbage_decoded++;
  endfunction

  task automatic test_fuzz();
    kz_rng rng = new(seed ^ 32'hF022_0002);
    repeat (FUZZ_FRAMES) fuzz_frame(rng);
    check(fuzz_garbage_rejected > 0, "garbage payloads never rejected");

    // Every changed payload that no rule can reject must decode, so at most the rest is rejected
    check(fuzz_changed_kept > 0, "no changed payload that must decode");
    check(fuzz_changed_rejected <= FUZZ_FRAMES - fuzz_changed_kept, $sformatf(
          "changed payloads: %0d rejected, at most %0d may be", fuzz_changed_rejected,
          FUZZ_FRAMES - fuzz_changed_kept));
    $display(
        "fuzz: %0d frames, changed payloads rejected %0d decoded %0d (%0d must decode), garbage rejected %0d decoded %0d",
        FUZZ_FRAMES, fuzz_changed_rejected, fuzz_changed_decoded, fuzz_changed_kept,
        fuzz_garbage_rejected, fuzz_garbage_decoded);
  endtask

  // FIGURES
  function automatic void measure_timestamps(int unsigned period, int unsigned frame_records,
                                             int unsigned data_seed);
    kz_stream_model model = new(3);
    kz_sensor_gen sensor = new(data_seed, 3, period, data_seed * 977);
    longint unsigned ts_bits = 0;
    longint unsigned payload_bits = 0;
    longint unsigned later_bits = 0;
    real per_timestamp, per_later, per_record;
    kz_frame frame;

    for (int f = 0; f < int'(SERIES_RECORDS / frame_records); f++) begin
      void'(model.open(MODEL_TS, 2));
      repeat (frame_records) model.accept(sensor.next());
      frame = model.close();
      ts_bits += 64'(frame.ts_bits);
      payload_bits += 64'(8 * frame.payload_len);
      if (f > 0) later_bits += 64'(frame.ts_bits);
    end
    per_timestamp = real'(ts_bits) / SERIES_RECORDS;
    per_later = real'(later_bits) / (SERIES_RECORDS - frame_records);
    per_record = real'(payload_bits) / SERIES_RECORDS;
    $display(
        "timestamp bits: period %0d, %0d records a frame: %.3f a timestamp after the first frame, %.3f from reset, %0d of %0d jittered, TS payload %.2f bits a record",
        period, frame_records, per_later, per_timestamp, sensor.jittered, SERIES_RECORDS,
        per_record);

    check(per_timestamp <= TIMESTAMP_BITS_TARGET, $sformatf(
          "%.3f bits per timestamp from reset exceeds %.1f (period %0d, %0d records a frame)",
          per_timestamp, TIMESTAMP_BITS_TARGET, period, frame_records));
    check(per_later <= TIMESTAMP_BITS_TARGET, $sformatf(
          "%.3f bits per timestamp exceeds %.1f (period %0d, %0d records a frame)",
          per_later,
          TIMESTAMP_BITS_TARGET,
          period,
          frame_records
          ));
  endfunction

  function automatic void measure_lzss(int unsigned window_code);
    kz_stream_model model = new(4);
    kz_text_gen text = new(seed + 17, 4);
    kz_record record = text.next();
    longint unsigned raw = 0, payload = 0, frames = 0;

    while (raw < 64'(TEXT_BYTES)) begin
      void'(model.open(MODEL_LZSS, 2'(window_code)));
      while (!model.closes_before(
          record.length(), 4096
      )) begin
        model.accept(record);
        record = text.next();
      end
      raw += 64'(model.open_frame.raw_length());
      payload += 64'(model.close().payload_len);
      frames++;
    end
    $display(
        "LZSS text-like logs, window %0d: %0d raw bytes to %0d payload bytes, ratio %.3f (%.3f with headers)",
        128 << window_code, raw, payload, real'(raw) / payload,
        real'(raw) / (payload + 24 * frames));
    check(payload < raw, "LZSS does not compress text-like logs");
  endfunction

  task automatic report_figures();
    int unsigned periods[3] = '{1, 1000, 1000000};
    foreach (periods[p]) begin
      measure_timestamps(periods[p], 128, seed + 2 * p);
      measure_timestamps(periods[p], 512, seed + 2 * p + 1);
    end
    for (int code = 0; code < 3; code++) measure_lzss(code);
  endtask

  initial begin
    seed = $urandom;
    $display("model self-test, data seed %0d", seed);
    test_header_directed();
    test_lzss_directed();
    test_ts_directed();
    test_ts_lzss_directed();
    test_stream_model();
    test_generators();
    test_round_trips();
    test_fuzz();
    report_figures();
    if (errors == 0) $display("PASS model: %0d checks", checks);
    else $error("FAIL: %0d of %0d checks", errors, checks);
    $finish;
  end

endmodule
