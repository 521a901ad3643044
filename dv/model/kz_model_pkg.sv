package kz_model_pkg;

  import "DPI-C" function int unsigned kz_zlib_crc32_byte(
    input int unsigned  crc,
    input byte unsigned data
  );

  // TYPES AND CONSTANTS
  typedef byte unsigned kz_bytes_t[$];
  typedef int unsigned kz_uints_t[$];

  typedef enum bit [1:0] {
    MODEL_RAW     = 2'd0,
    MODEL_LZSS    = 2'd1,
    MODEL_TS      = 2'd2,
    MODEL_TS_LZSS = 2'd3
  } kz_model_mode_e;

  typedef enum bit [2:0] {
    MODEL_EMPTY     = 3'd0,
    MODEL_HOT       = 3'd1,
    MODEL_MIGRATING = 3'd2,
    MODEL_FAULTED   = 3'd3,
    MODEL_COLD      = 3'd4
  } kz_model_state_e;

  localparam bit [15:0] MODEL_MAGIC = 16'h5A4B;
  localparam int unsigned MODEL_HEADER_BYTES = 24;
  localparam int unsigned MODEL_HEADER_CHECKED = 18;  // bytes under the header check
  localparam int unsigned MODEL_PAGE_BYTES = 256;
  localparam int unsigned MODEL_MAX_RAW = 4096;
  localparam int unsigned MODEL_MIN_RECORD = 4;
  localparam int unsigned MODEL_MAX_RECORD = 256;
  localparam int unsigned MODEL_TS_RECORD = 8;
  localparam int unsigned MODEL_MATCH_MIN = 3;
  localparam int unsigned MODEL_MATCH_MAX = 34;
  localparam int unsigned MODEL_TS_MAX_RECORD_BITS = 70;  // 36-bit timestamp escape and 34-bit value

  // RANDOM SOURCE
  // Own generator rather than $urandom, so that every simulator draws the same data for a seed.
  class kz_rng;
    bit [63:0] state;

    function new(int unsigned seed = 1);
      state = {32'h6A09E667, seed};
      void'(next());
    endfunction

    function int unsigned next();
      bit [63:0] mixed;
      state = state + 64'h9E3779B97F4A7C15;
      mixed = state;
      mixed = (mixed ^ (mixed >> 30)) * 64'hBF58476D1CE4E5B9;
      mixed = (mixed ^ (mixed >> 27)) * 64'h94D049BB133111EB;
      mixed = mixed ^ (mixed >> 31);
      return mixed[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned per_mille);
      return below(1000) < per_mille;
    endfunction
  endclass

  // RECORD
  class kz_record;
    int unsigned stream;
    byte unsigned data[$];

    function new(int unsigned stream = 0);
      this.stream = stream;
    endfunction

    static function kz_record make(int unsigned stream, kz_bytes_t data);
      kz_record record = new(stream);
      record.data = data;
      return record;
    endfunction

    static function kz_record make_ts(int unsigned stream, bit [31:0] t, bit [31:0] v);
      kz_record record = new(stream);
      for (int i = 0; i < 4; i++) record.data.push_back(t[8*i+:8]);
      for (int i = 0; i < 4; i++) record.data.push_back(v[8*i+:8]);
      return record;
    endfunction

    function int unsigned length();
      return data.size();
    endfunction

    function bit [31:0] word(int unsigned offset);
      bit [31:0] result = '0;
      for (int i = 0; i < 4; i++) if (offset + i < data.size()) result[8*i+:8] = data[offset+i];
      return result;
    endfunction

    function bit [31:0] timestamp();
      return word(0);
    endfunction

    function bit [31:0] value();
      return word(4);
    endfunction

    function kz_record copy();
      return make(stream, data);
    endfunction

    function bit equals(kz_record other);
      return other != null && other.stream == stream && other.data == data;
    endfunction

    function string to_string();
      string text = $sformatf("stream %0d len %0d ts %08h :", stream, data.size(), timestamp());
      foreach (data[i]) begin
        if (i >= 16) begin
          text = {text, " ..."};
          break;
        end
        text = {text, $sformatf(" %02h", data[i])};
      end
      return text;
    endfunction
  endclass

  // TIME-SERIES STATE
  typedef class kz_ts_codec;

  // Rule that moved the state for a record
  typedef enum bit [2:0] {
    TS_RULE_ZERO,    // r = 0
    TS_RULE_ANCHOR,  // re-anchor at a zero delta or a residual past the 7-bit class
    TS_RULE_RAMP,    // re-anchor on a ramp of 7-bit residuals
    TS_RULE_KEPT,    // isolated jitter, grid kept
    TS_RULE_MOVED    // the grid has moved
  } kz_ts_rule_e;

  class kz_ts_state;
    bit [31:0] delta;
    bit [31:0] ref_t;
    bit [31:0] prev_t;
    bit [31:0] prev_r;
    bit [31:0] prev2_r;
    bit prev_a;  // the previous record re-anchored
    bit prev2_a;

    function void load(kz_ts_state other);
      delta   = other.delta;
      ref_t   = other.ref_t;
      prev_t  = other.prev_t;
      prev_r  = other.prev_r;
      prev2_r = other.prev2_r;
      prev_a  = other.prev_a;
      prev2_a = other.prev2_a;
    endfunction

    function kz_ts_state copy();
      kz_ts_state twin = new();
      twin.load(this);
      return twin;
    endfunction

    // Frame open: of the carried state only the delta is kept
    function void open(bit [31:0] first_ts);
      ref_t   = first_ts - delta;
      prev_t  = ref_t;
      prev_r  = '0;
      prev2_r = '0;
      prev_a  = 0;
      prev2_a = 0;
    endfunction

    // Timestamp that codes a zero residual
    function bit [31:0] grid();
      return ref_t + delta;
    endfunction

    function bit [31:0] residual(bit [31:0] t);
      return t - grid();
    endfunction

    function kz_ts_rule_e step(bit [31:0] t, bit [31:0] r);
      return kz_ts_codec::advance(this, t, r);
    endfunction
  endclass

  // CRC
  // Chains the byte call because some simulators cannot pass a queue or dynamic array to an open
  // array argument.
  class kz_crc;
    static function bit [31:0] zlib(const ref kz_bytes_t data);
      int unsigned crc = 0;
      foreach (data[i]) crc = kz_zlib_crc32_byte(crc, data[i]);
      return crc;
    endfunction

    // Header check: CRC-16/CCITT-FALSE, one bit at a time, most significant bit first
    static function bit [15:0] header16(kz_bytes_t data, int unsigned count);
      bit [15:0] crc = 16'hFFFF;
      for (int unsigned i = 0; i < count && i < data.size(); i++) begin
        crc ^= {data[i], 8'h00};
        repeat (8) crc = crc[15] ? (crc << 1) ^ 16'h1021 : crc << 1;
      end
      return crc;
    endfunction

    static function bit header16_self_check();
      kz_bytes_t text;
      string digits = "123456789";
      bit [15:0] crc;
      for (int i = 0; i < digits.len(); i++) text.push_back(digits[i]);
      crc = header16(text, text.size());
      if (crc != 16'h29B1) begin
        $error("header CRC-16 of \"123456789\" is %04h, the published check value is 29B1", crc);
        return 0;
      end
      return 1;
    endfunction
  endclass

  // BIT PACKING
  class kz_bit_writer;
    byte unsigned bytes[$];
    int unsigned bit_count;
    bit [7:0] partial;

    function void put(bit [31:0] value, int unsigned width);
      for (int i = int'(width) - 1; i >= 0; i--) begin
        partial = {partial[6:0], value[i]};
        bit_count++;
        if (bit_count % 8 == 0) begin
          bytes.push_back(partial);
          partial = '0;
        end
      end
    endfunction

    function void pad();
      int unsigned used = bit_count % 8;
      if (used != 0) begin
        bytes.push_back(partial << (8 - used));
        bit_count += 8 - used;
        partial = '0;
      end
    endfunction
  endclass

  class kz_bit_reader;
    byte unsigned bytes[$];
    int unsigned position;  // bits taken

    function new(kz_bytes_t bytes);
      this.bytes = bytes;
    endfunction

    function bit get(output bit [31:0] value, input int unsigned width);
      value = '0;
      if (position + width > 8 * bytes.size()) return 0;
      for (int i = 0; i < int'(width); i++) begin
        value = {value[30:0], bytes[position/8][7-position%8]};
        position++;
      end
      return 1;
    endfunction
  endclass

  // LZSS CODEC
  class kz_lzss;
    // Brute force over every distance, nearest first, so that a strictly longer length is needed to
    // replace a candidate and the nearest distance wins a tie. The scan stops early once the length
    // reaches its cap because no later distance could then be chosen.
    static function void find_match(const ref kz_bytes_t data, input int unsigned position,
                                    input int unsigned segment_end, input int unsigned window,
                                    output int unsigned length, output int unsigned distance);
      int unsigned cap;
      int unsigned reach;
      int unsigned run;
      length   = 0;
      distance = 0;
      if (segment_end > data.size()) segment_end = data.size();
      if (position >= segment_end) return;
      cap = segment_end - position;
      if (cap > MODEL_MATCH_MAX) cap = MODEL_MATCH_MAX;
      if (cap < MODEL_MATCH_MIN) return;
      reach = (position < window) ? position : window;
      for (int unsigned d = 1; d <= reach; d++) begin
        if (data[position-d] != data[position]) continue;
        run = 1;
        while (run < cap && data[position+run] == data[position+run-d]) run++;
        if (run > length) begin
          length   = run;
          distance = d;
          if (run == cap) break;
        end
      end
      if (length < MODEL_MATCH_MIN) begin
        length   = 0;
        distance = 0;
      end
    endfunction

    // Each segment end is an exclusive byte offset. An empty list makes the whole input one segment.
    static function kz_bytes_t encode(kz_bytes_t data, kz_uints_t segment_ends,
                                      int unsigned window);
      kz_bytes_t out;
      byte unsigned group[$];
      bit [7:0] flags = '0;
      int unsigned tokens = 0;
      int unsigned position = 0;
      int unsigned segment = 0;
      int unsigned segment_end;
      int unsigned length;
      int unsigned distance;
      bit [15:0] code;

      out = {};
      group.delete();
      while (position < data.size()) begin
        while (segment < segment_ends.size() && segment_ends[segment] <= position) segment++;
        segment_end = (segment < segment_ends.size()) ? segment_ends[segment] : data.size();
        find_match(data, position, segment_end, window, length, distance);

        if (length != 0) begin
          code = {2'b00, 5'(length - MODEL_MATCH_MIN), 9'(distance - 1)};
          flags[tokens] = 1'b1;
          group.push_back(code[7:0]);
          group.push_back(code[15:8]);
          position += length;
        end else begin
          group.push_back(data[position]);
          position++;
        end
        tokens++;

        if (tokens == 8 || position >= data.size()) begin
          out.push_back(flags);
          foreach (group[i]) out.push_back(group[i]);
          group.delete();
          flags  = '0;
          tokens = 0;
        end
      end
      return out;
    endfunction

    // Stops at the end of the payload, so a caller checks the produced length.
    static function string decode(kz_bytes_t payload, int unsigned window, int unsigned max_out,
                                  output kz_bytes_t data);
      int unsigned index = 0;
      int unsigned tokens;
      bit [7:0] flags;
      bit [15:0] code;
      int unsigned length;
      int unsigned distance;
      data = {};

      while (index < payload.size()) begin
        flags = payload[index];
        index++;
        tokens = 0;
        while (tokens < 8 && index < payload.size()) begin
          if (flags[tokens]) begin
            if (index + 1 >= payload.size())
              return $sformatf("match token cut by the payload end at byte %0d", index);
            code = {payload[index+1], payload[index]};
            index += 2;
            if (code[15:14] != 2'b00)
              return $sformatf("match token %04h has bits 15:14 set at byte %0d", code, index - 2);
            length   = 32'(code[13:9]) + MODEL_MATCH_MIN;
            distance = 32'(code[8:0]) + 1;
            if (distance > window)
              return $sformatf("distance %0d beyond window %0d", distance, window);
            if (distance > data.size())
              return $sformatf(
                  "distance %0d reaches before the frame start at output %0d", distance, data.size()
              );
            if (data.size() + length > max_out)
              return $sformatf("output exceeds %0d bytes", max_out);
            for (int unsigned k = 0; k < length; k++) data.push_back(data[data.size()-distance]);
          end else begin
            if (data.size() + 1 > max_out) return $sformatf("output exceeds %0d bytes", max_out);
            data.push_back(payload[index]);
            index++;
          end
          tokens++;
        end
        if (tokens == 0) return "flag byte without tokens at the payload end";
        if (tokens < 8 && (flags >> tokens) != 0)
          return $sformatf("unused flag bits set in the last group (flags %02h)", flags);
      end
      return "";
    endfunction
  endclass

  // TIME-SERIES CODEC
  class kz_ts_codec;
    static function bit fits(bit [31:0] value, int unsigned width);
      int signed number = signed'(value);
      int signed high = (1 <<< (width - 1)) - 1;
      int signed low = -(1 <<< (width - 1));
      return number >= low && number <= high;
    endfunction

    static function bit [31:0] extend(bit [31:0] value, int unsigned width);
      bit [31:0] result = value;
      for (int unsigned i = width; i < 32; i++) result[i] = value[width-1];
      return result;
    endfunction

    static function bit [31:0] zigzag(bit [31:0] difference);
      return (difference << 1) ^ {32{difference[31]}};
    endfunction

    static function bit [31:0] unzigzag(bit [31:0] code);
      return (code >> 1) ^ {32{code[0]}};
    endfunction

    // Width of the residual field, 0 for a zero residual
    static function int unsigned residual_width(bit [31:0] r);
      if (r == 0) return 0;
      if (fits(r, 7)) return 7;
      if (fits(r, 9)) return 9;
      if (fits(r, 12)) return 12;
      return 32;
    endfunction

    static function int unsigned value_width(bit [31:0] z);
      if (z == 0) return 0;
      if (z < 32'h100) return 8;
      if (z < 32'h10000) return 16;
      return 32;
    endfunction

    // A 7-bit residual on a ramp: the residuals grow by the same step as the two before, which
    // a delta off by that step gives
    static function bit on_ramp(kz_ts_state state, bit [31:0] r);
      return state.prev_r != 0 && r != state.prev_r && r - state.prev_r == state.prev_r - state.prev2_r
          && (state.prev2_r != 0 || state.prev2_a);
    endfunction

    static function kz_ts_rule_e advance(kz_ts_state state, bit [31:0] t, bit [31:0] r);
      int unsigned width = residual_width(r);
      kz_ts_rule_e rule;
      if (width == 0) rule = TS_RULE_ZERO;
      else if (width > 7 || state.delta == 0) rule = TS_RULE_ANCHOR;
      else if (on_ramp(state, r)) rule = TS_RULE_RAMP;
      else if (r != state.prev_r) rule = TS_RULE_KEPT;
      else rule = TS_RULE_MOVED;

      case (rule)
        TS_RULE_ANCHOR, TS_RULE_RAMP: begin
          state.delta = t - state.prev_t;
          state.ref_t = t;
        end
        TS_RULE_KEPT: state.ref_t = state.ref_t + state.delta;
        default: state.ref_t = t;
      endcase

      // History: a re-anchored record leaves a zero residual and its flag
      state.prev_t  = t;
      state.prev2_r = state.prev_r;
      state.prev2_a = state.prev_a;
      state.prev_a  = rule == TS_RULE_ANCHOR || rule == TS_RULE_RAMP;
      state.prev_r  = state.prev_a ? '0 : r;
      return rule;
    endfunction

    static function kz_bytes_t encode(kz_record records[$], kz_ts_state state,
                                      output kz_uints_t segment_ends, output int unsigned ts_bits,
                                      output int unsigned value_bits);
      kz_bit_writer writer = new();
      kz_ts_state work;
      bit [31:0] prev_v;
      bit [31:0] t, v, r, z;
      int unsigned width;
      int unsigned mark;

      segment_ends = {};
      ts_bits = 0;
      value_bits = 0;
      if (records.size() == 0) return writer.bytes;

      // Frame open
      work = state.copy();
      work.open(records[0].timestamp());
      prev_v = '0;

      foreach (records[i]) begin
        t = records[i].timestamp();
        v = records[i].value();

        // Timestamp code
        mark = writer.bit_count;
        r = work.residual(t);
        width = residual_width(r);
        case (width)
          0: writer.put(0, 1);
          7: writer.put(32'b10, 2);
          9: writer.put(32'b110, 3);
          12: writer.put(32'b1110, 4);
          default: writer.put(32'b1111, 4);
        endcase
        writer.put(r, width);
        void'(work.step(t, r));
        ts_bits += writer.bit_count - mark;

        // Value code
        mark = writer.bit_count;
        z = zigzag(v - prev_v);
        width = value_width(z);
        case (width)
          0: writer.put(32'b00, 2);
          8: writer.put(32'b01, 2);
          16: writer.put(32'b10, 2);
          default: writer.put(32'b11, 2);
        endcase
        writer.put(z, width);
        prev_v = v;
        value_bits += writer.bit_count - mark;

        segment_ends.push_back(writer.bytes.size());
      end

      if (writer.bit_count % 8 != 0) begin
        writer.pad();
        segment_ends.push_back(writer.bytes.size());
      end

      state.load(work);
      return writer.bytes;
    endfunction

    // Rejects codes that are not the shortest for their value, because the encoder never writes them.
    static function string decode(kz_bytes_t payload, int unsigned count, bit [31:0] first_ts,
                                  bit [31:0] start_delta, int unsigned stream,
                                  output kz_record records[$]);
      int unsigned ts_bits;
      int unsigned value_bits;
      return parse(payload, count, first_ts, start_delta, stream, records, ts_bits, value_bits);
    endfunction

    // Decode that also counts the bits of the timestamp codes and of the value codes
    static function string parse(kz_bytes_t payload, int unsigned count, bit [31:0] first_ts,
                                 bit [31:0] start_delta, int unsigned stream,
                                 output kz_record records[$], output int unsigned ts_bits,
                                 output int unsigned value_bits);
      kz_bit_reader reader = new(payload);
      kz_ts_state work = new();
      bit [31:0] prev_v;
      bit [31:0] t, v, r, z, field;
      int unsigned width;
      int unsigned ones;
      int unsigned mark;
      bit [31:0] flag;

      records = {};
      ts_bits = 0;
      value_bits = 0;
      work.delta = start_delta;
      work.open(first_ts);
      prev_v = '0;

      for (int unsigned i = 0; i < count; i++) begin
        // Timestamp prefix
        mark = reader.position;
        ones = 0;
        do begin
          if (!reader.get(flag, 1)) return $sformatf("payload ends in record %0d timestamp", i);
          if (flag[0]) ones++;
        end while (flag[0] && ones < 4);
        case (ones)
          0: width = 0;
          1: width = 7;
          2: width = 9;
          3: width = 12;
          default: width = 32;
        endcase
        if (!reader.get(field, width)) return $sformatf("payload ends in record %0d timestamp", i);
        r = (width == 0) ? '0 : extend(field, width);
        if (residual_width(r) != width)
          return $sformatf(
              "record %0d residual %0d coded in a %0d-bit field", i, signed'(r), width
          );
        t = work.grid() + r;
        void'(work.step(t, r));
        ts_bits += reader.position - mark;

        // Value
        mark = reader.position;
        if (!reader.get(flag, 2)) return $sformatf("payload ends in record %0d value", i);
        width = (flag[1:0] == 2'b00) ? 0 : 4 << flag[1:0];
        if (!reader.get(z, width)) return $sformatf("payload ends in record %0d value", i);
        if (value_width(z) != width)
          return $sformatf("record %0d value zigzag %08h coded in a %0d-bit field", i, z, width);
        v = prev_v + unzigzag(z);
        prev_v = v;
        value_bits += reader.position - mark;
        records.push_back(kz_record::make_ts(stream, t, v));
      end

      // Pad and length
      if (reader.position % 8 != 0) begin
        if (!reader.get(field, 8 - reader.position % 8)) return "payload ends in the pad";
        if (field != 0) return "nonzero pad bits";
      end
      if (reader.position / 8 != payload.size())
        return $sformatf(
            "%0d payload bytes after the last record", payload.size() - reader.position / 8
        );
      return "";
    endfunction
  endclass

  // FRAME
  class kz_frame;
    bit [5:0] stream;
    kz_model_mode_e mode;
    bit [1:0] window;
    bit [13:0] seq;
    int unsigned raw_len;
    bit [31:0] first_ts;
    bit [31:0] start_delta;
    int unsigned payload_len;
    bit [31:0] crc;

    kz_record records[$];
    byte unsigned data[$];
    byte unsigned payload[$];
    int unsigned ts_bits;
    int unsigned value_bits;

    function new(int unsigned stream = 0, kz_model_mode_e mode = MODEL_RAW, bit [1:0] window = 2,
                 bit [13:0] seq = 0);
      this.stream = 6'(stream);
      this.mode   = mode;
      this.window = window;
      this.seq    = seq;
    endfunction

    static function int unsigned window_bytes(bit [1:0] code);
      return 128 << code;
    endfunction

    static function bit is_ts(kz_model_mode_e mode);
      return mode == MODEL_TS || mode == MODEL_TS_LZSS;
    endfunction

    function void add_record(kz_record record);
      records.push_back(record);
      foreach (record.data[i]) data.push_back(record.data[i]);
    endfunction

    function int unsigned raw_length();
      return data.size();
    endfunction

    function int unsigned pages();
      return (MODEL_HEADER_BYTES + payload_len + MODEL_PAGE_BYTES - 1) / MODEL_PAGE_BYTES;
    endfunction

    function kz_uints_t record_ends();
      kz_uints_t   ends;
      int unsigned total = 0;
      ends = {};
      foreach (records[i]) begin
        total += records[i].length();
        ends.push_back(total);
      end
      return ends;
    endfunction

    function kz_bytes_t header_bytes();
      kz_bytes_t header;
      bit [15:0] raw16 = 16'(raw_len);
      bit [15:0] payload16 = 16'(payload_len);
      bit [15:0] check;
      header = {};
      header.push_back(MODEL_MAGIC[7:0]);
      header.push_back(MODEL_MAGIC[15:8]);
      header.push_back({mode, stream});
      header.push_back({6'b0, window});
      header.push_back(seq[7:0]);
      header.push_back({2'b00, seq[13:8]});
      header.push_back(raw16[7:0]);
      header.push_back(raw16[15:8]);
      for (int i = 0; i < 4; i++) header.push_back(first_ts[8*i+:8]);
      for (int i = 0; i < 4; i++) header.push_back(start_delta[8*i+:8]);
      header.push_back(payload16[7:0]);
      header.push_back(payload16[15:8]);
      check = kz_crc::header16(header, MODEL_HEADER_CHECKED);
      header.push_back(check[7:0]);
      header.push_back(check[15:8]);
      for (int i = 0; i < 4; i++) header.push_back(crc[8*i+:8]);
      return header;
    endfunction

    // Fills every header field and returns header and payload. The TS modes start from the
    // stream's state and advance it in place; without a state they start from zero.
    function kz_bytes_t encode(kz_ts_state state = null);
      kz_ts_state work = state;
      kz_uints_t  ends;
      kz_bytes_t  coded;

      if (work == null) work = new();

      // Input checks
      if (data.size() < MODEL_MIN_RECORD || data.size() > MODEL_MAX_RAW)
        $error("kz_frame::encode: raw length %0d out of range", data.size());
      if ((mode == MODEL_LZSS || mode == MODEL_TS_LZSS) && window == 2'd3)
        $error("kz_frame::encode: window code 3 in an LZSS mode");
      if (is_ts(mode))
        foreach (records[i])
        if (records[i].length() != MODEL_TS_RECORD)
          $error("kz_frame::encode: TS record %0d has %0d bytes", i, records[i].length());

      raw_len     = data.size();
      first_ts    = {data[3], data[2], data[1], data[0]};
      start_delta = is_ts(mode) ? work.delta : '0;
      ts_bits     = 0;
      value_bits  = 0;

      // Payload
      case (mode)
        MODEL_RAW:  payload = data;
        MODEL_LZSS: payload = kz_lzss::encode(data, record_ends(), window_bytes(window));
        MODEL_TS:   payload = kz_ts_codec::encode(records, work, ends, ts_bits, value_bits);
        default: begin
          coded   = kz_ts_codec::encode(records, work, ends, ts_bits, value_bits);
          payload = kz_lzss::encode(coded, ends, window_bytes(window));
        end
      endcase

      payload_len = payload.size();
      crc = kz_crc::zlib(payload);
      return {header_bytes(), payload};
    endfunction

    // Returns an empty string for a good frame, else the first fault. The records are rebuilt in
    // the TS modes only, because RAW and LZSS frames do not keep record boundaries.
    static function string decode(kz_bytes_t bytes, output kz_frame frame);
      kz_bytes_t coded;
      string error;
      bit [31:0] computed;
      int unsigned count;

      frame = new();
      if (bytes.size() < MODEL_HEADER_BYTES)
        return $sformatf("frame of %0d bytes is shorter than its header", bytes.size());

      // Header
      if ({bytes[1], bytes[0]} != MODEL_MAGIC)
        return $sformatf("magic %02h%02h", bytes[1], bytes[0]);
      frame.stream = bytes[2][5:0];
      frame.mode = kz_model_mode_e'(bytes[2][7:6]);
      frame.window = bytes[3][1:0];
      frame.seq = {bytes[5][5:0], bytes[4]};
      frame.raw_len = 32'({bytes[7], bytes[6]});
      frame.first_ts = {bytes[11], bytes[10], bytes[9], bytes[8]};
      frame.start_delta = {bytes[15], bytes[14], bytes[13], bytes[12]};
      frame.payload_len = 32'({bytes[17], bytes[16]});
      frame.crc = {bytes[23], bytes[22], bytes[21], bytes[20]};
      if (bytes[3][7:2] != 0) return $sformatf("header byte 3 reserved bits %02h", bytes[3]);
      if (bytes[5][7:6] != 0) return $sformatf("sequence bits 15:14 set (%02h)", bytes[5]);
      if ({bytes[19], bytes[18]} != kz_crc::header16(bytes, MODEL_HEADER_CHECKED))
        return $sformatf("header check %02h%02h, CRC-16 of bytes 0-17 %04h", bytes[19], bytes[18],
                         kz_crc::header16(bytes, MODEL_HEADER_CHECKED));
      if (frame.raw_len < MODEL_MIN_RECORD || frame.raw_len > MODEL_MAX_RAW)
        return $sformatf("raw length %0d out of range", frame.raw_len);
      if (frame.payload_len != bytes.size() - MODEL_HEADER_BYTES)
        return $sformatf(
            "payload length field %0d but %0d payload bytes",
            frame.payload_len,
            bytes.size() - MODEL_HEADER_BYTES
        );
      if (!is_ts(frame.mode) && frame.start_delta != 0)
        return $sformatf("starting delta %08h in a non-TS mode", frame.start_delta);
      if ((frame.mode == MODEL_LZSS || frame.mode == MODEL_TS_LZSS) && frame.window == 2'd3)
        return "window code 3 in an LZSS mode";
      if (is_ts(frame.mode) && frame.raw_len % MODEL_TS_RECORD != 0)
        return $sformatf("TS raw length %0d not a multiple of 8", frame.raw_len);

      // Payload CRC
      for (int unsigned i = MODEL_HEADER_BYTES; i < bytes.size(); i++)
      frame.payload.push_back(bytes[i]);
      computed = kz_crc::zlib(frame.payload);
      if (computed != frame.crc)
        return $sformatf("CRC field %08h, payload CRC %08h", frame.crc, computed);

      // Payload
      count = frame.raw_len / MODEL_TS_RECORD;
      case (frame.mode)
        MODEL_RAW: frame.data = frame.payload;
        MODEL_LZSS: begin
          error =
              kz_lzss::decode(frame.payload, window_bytes(frame.window), frame.raw_len, frame.data);
          if (error != "") return {"LZSS: ", error};
        end
        MODEL_TS: begin
          error = kz_ts_codec::decode(
              frame.payload,
              count,
              frame.first_ts,
              frame.start_delta,
              32'(frame.stream),
              frame.records
          );
          if (error != "") return {"TS: ", error};
        end
        default: begin
          error = kz_lzss::decode(
              frame.payload,
              window_bytes(
                  frame.window
              ),
              (count * MODEL_TS_MAX_RECORD_BITS + 7) / 8,
              coded
          );
          if (error != "") return {"LZSS: ", error};
          error = kz_ts_codec::decode(coded, count, frame.first_ts, frame.start_delta,
                                      32'(frame.stream), frame.records);
          if (error != "") return {"TS: ", error};
        end
      endcase
      if (is_ts(frame.mode))
        foreach (frame.records[i])
        foreach (frame.records[i].data[k]) frame.data.push_back(frame.records[i].data[k]);

      // Content against header
      if (frame.data.size() != frame.raw_len)
        return $sformatf("decoded %0d bytes, raw length %0d", frame.data.size(), frame.raw_len);
      if ({frame.data[3], frame.data[2], frame.data[1], frame.data[0]} != frame.first_ts)
        return $sformatf(
            "first timestamp field %08h, first record %02h%02h%02h%02h",
            frame.first_ts,
            frame.data[3],
            frame.data[2],
            frame.data[1],
            frame.data[0]
        );
      return "";
    endfunction

    function string compare(kz_frame other);
      if (other == null) return "no frame";
      if (other.stream != stream)
        return $sformatf("stream %0d, expected %0d", other.stream, stream);
      if (other.mode != mode) return $sformatf("mode %0d, expected %0d", other.mode, mode);
      if (other.window != window)
        return $sformatf("window %0d, expected %0d", other.window, window);
      if (other.seq != seq) return $sformatf("sequence %0d, expected %0d", other.seq, seq);
      if (other.raw_len != raw_len)
        return $sformatf("raw length %0d, expected %0d", other.raw_len, raw_len);
      if (other.first_ts != first_ts)
        return $sformatf("first timestamp %08h, expected %08h", other.first_ts, first_ts);
      if (other.start_delta != start_delta)
        return $sformatf("starting delta %08h, expected %08h", other.start_delta, start_delta);
      if (other.payload_len != payload_len)
        return $sformatf("payload length %0d, expected %0d", other.payload_len, payload_len);
      if (other.crc != crc) return $sformatf("CRC %08h, expected %08h", other.crc, crc);
      if (other.payload != payload) return "payload differs";
      if (other.data != data) return "data differs";
      return "";
    endfunction

    function string to_string();
      return $sformatf(
          "stream %0d mode %0d window %0d seq %0d raw %0d payload %0d first_ts %08h delta %08h crc %08h",
          stream,
          mode,
          window,
          seq,
          raw_len,
          payload_len,
          first_ts,
          start_delta,
          crc
      );
    endfunction
  endclass

  // FRAME PLANNING
  class kz_frame_plan;
    static function bit limit_close(int unsigned open_bytes, int unsigned record_length,
                                    int unsigned frame_limit);
      return open_bytes > 0 && open_bytes + record_length > frame_limit;
    endfunction

    static function kz_uints_t limit_starts(kz_uints_t lengths, int unsigned frame_limit);
      kz_uints_t   starts;
      int unsigned open_bytes = 0;
      starts = {};
      foreach (lengths[i]) begin
        if (i == 0 || limit_close(open_bytes, lengths[i], frame_limit)) begin
          starts.push_back(i);
          open_bytes = 0;
        end
        open_bytes += lengths[i];
      end
      return starts;
    endfunction

    static function int unsigned record_worst_bytes(kz_model_mode_e mode, int unsigned length);
      case (mode)
        MODEL_RAW: return length;
        MODEL_LZSS: return length + (length + 7) / 8;
        MODEL_TS: return 9;
        default: return 11;
      endcase
    endfunction

    static function int unsigned reserve_pages(int unsigned worst_bytes);
      return (worst_bytes + MODEL_PAGE_BYTES - 1) / MODEL_PAGE_BYTES;
    endfunction
  endclass

  // STREAM
  class kz_stream_model;
    int unsigned stream;
    bit [13:0] next_seq;
    kz_ts_state ts;
    kz_record accepted[$];
    byte unsigned log[$];
    kz_frame open_frame;
    kz_frame frames[$];

    function new(int unsigned stream);
      this.stream = stream;
      ts = new();
    endfunction

    function kz_frame open(kz_model_mode_e mode, bit [1:0] window);
      if (open_frame != null)
        $error("kz_stream_model: stream %0d already has an open frame", stream);
      open_frame = new(stream, mode, window, next_seq);
      next_seq++;
      return open_frame;
    endfunction

    function bit closes_before(int unsigned record_length, int unsigned frame_limit);
      if (open_frame == null) return 0;
      return kz_frame_plan::limit_close(open_frame.raw_length(), record_length, frame_limit);
    endfunction

    function void accept(kz_record record);
      if (open_frame == null) begin
        $error("kz_stream_model: record for stream %0d without an open frame", stream);
        return;
      end
      open_frame.add_record(record);
      accepted.push_back(record);
      foreach (record.data[i]) log.push_back(record.data[i]);
    endfunction

    function kz_frame close();
      kz_frame frame = open_frame;
      if (frame == null) return null;
      void'(frame.encode(ts));
      frames.push_back(frame);
      open_frame = null;
      return frame;
    endfunction

    function kz_frame find(bit [13:0] seq);
      for (int i = frames.size() - 1; i >= 0; i--) if (frames[i].seq == seq) return frames[i];
      return null;
    endfunction
  endclass

  // TIER TABLE ENTRY
  class kz_tier_entry_model;
    kz_model_state_e state;
    bit [13:0] seq;
    bit [12:0] raw_len;
    bit [4:0] pages;
    bit [23:0] location;

    static function int unsigned pages_for(int unsigned payload_len);
      return (MODEL_HEADER_BYTES + payload_len + MODEL_PAGE_BYTES - 1) / MODEL_PAGE_BYTES;
    endfunction

    static function kz_tier_entry_model from_frame(kz_frame frame, kz_model_state_e state,
                                                   bit [23:0] location);
      kz_tier_entry_model entry = new();
      entry.state    = state;
      entry.seq      = frame.seq;
      entry.raw_len  = 13'(frame.raw_len);
      entry.pages    = 5'(pages_for(frame.payload_len));
      entry.location = location;
      return entry;
    endfunction

    function bit [63:0] pack();
      return {5'b0, location, pages, raw_len, seq, state};
    endfunction

    // Returns 0 for reserved bits set or an undefined state, and still loads the fields.
    function bit unpack(bit [63:0] word);
      bit [2:0] state_bits = word[2:0];
      state    = kz_model_state_e'(state_bits);
      seq      = word[16:3];
      raw_len  = word[29:17];
      pages    = word[34:30];
      location = word[58:35];
      return word[63:59] == 0 && word[2:0] <= 3'd4;
    endfunction

    function bit [7:0] first_page();
      return location[7:0];
    endfunction

    function bit [7:0] last_page();
      return location[15:8];
    endfunction

    function void set_hot(bit [7:0] first, bit [7:0] last);
      location = {8'h00, last, first};
    endfunction
  endclass

  // TEST DATA GENERATORS
  class kz_text_gen;
    kz_rng rng;
    int unsigned stream;
    bit [31:0] clock;

    string levels[$];
    string devices[$];
    string keys[$];
    string unit_names[$];
    string events[$];

    function new(int unsigned seed, int unsigned stream, bit [31:0] start_ts = 0);
      rng = new(seed);
      this.stream = stream;
      clock = start_ts;
      levels = '{"INFO", "WARN", "ERROR", "DEBUG", "NOTICE"};
      devices = '{
          "pump",
          "valve",
          "motor",
          "sensor",
          "relay",
          "gateway",
          "meter",
          "fan",
          "heater",
          "compressor"
      };
      keys = '{"temp", "pressure", "flow", "rpm", "voltage", "current", "level", "load"};
      unit_names = '{"C", "kPa", "l/min", "rpm", "V", "A", "%", "%"};
      events = '{
          "link up",
          "link down",
          "timeout waiting for ack",
          "retry scheduled",
          "checksum mismatch",
          "calibration done",
          "threshold exceeded",
          "state changed to RUN",
          "state changed to IDLE",
          "watchdog kicked"
      };
    endfunction

    function string device();
      return $sformatf("%s-%02d", devices[rng.below(10)], rng.below(16));
    endfunction

    function string reading();
      int unsigned key = rng.below(8);
      return $sformatf("%s=%0d.%0d %s", keys[key], rng.below(400), rng.below(10), unit_names[key]);
    endfunction

    function string line();
      string text = $sformatf("%s %s", levels[rng.below(5)], device());
      case (rng.below(
          4
      ))
        0: text = {text, " ", events[rng.below(10)]};
        1: text = {text, " ", reading()};
        2: text = {text, " ", reading(), " ", reading(), $sformatf(" seq=%0d", rng.below(100000))};
        default: text = {text, " ", events[rng.below(10)], " on ", device()};
      endcase
      return {text, "\n"};
    endfunction

    function kz_record next();
      kz_record record = new(stream);
      int unsigned target;
      string text;
      int unsigned pick = rng.below(100);

      // Body length 0-252, mostly one or two lines
      if (pick < 8) target = rng.below(13);
      else if (pick < 80) target = rng.range(24, 100);
      else target = rng.range(100, MODEL_MAX_RECORD - 4);
      while (text.len() < target) text = {text, line()};

      clock += rng.range(1, 5000);
      for (int i = 0; i < 4; i++) record.data.push_back(clock[8*i+:8]);
      for (int i = 0; i < int'(target); i++) record.data.push_back(text[i]);
      return record;
    endfunction
  endclass

  class kz_sensor_gen;
    kz_rng rng;
    int unsigned stream;
    int unsigned period;
    int unsigned jitter_per_mille;
    int unsigned jitter_max;
    bit [31:0] nominal;
    bit [31:0] level;
    int unsigned jittered;  // samples drawn off the grid

    function new(int unsigned seed, int unsigned stream, int unsigned period,
                 bit [31:0] start_ts = 0, int unsigned jitter_per_mille = 50,
                 int unsigned jitter_max = 60);
      rng = new(seed);
      this.stream = stream;
      this.period = period;
      this.jitter_per_mille = jitter_per_mille;
      this.jitter_max = jitter_max;
      nominal = start_ts;
      level = 32'd20000 + rng.below(10000);
    endfunction

    function kz_record next();
      bit [31:0] t = nominal;
      int unsigned step;

      // Timestamp
      if (jitter_max > 0 && rng.chance(jitter_per_mille)) begin
        step = rng.range(1, jitter_max);
        t = rng.chance(500) ? t + step : t - step;
        jittered++;
      end
      nominal += period;

      // Value, a slow random walk
      step = rng.below(100);
      if (step >= 50 && step < 95)
        level = rng.chance(500) ? level + rng.range(1, 4) : level - rng.range(1, 4);
      else if (step >= 95)
        level = rng.chance(500) ? level + rng.range(5, 100) : level - rng.range(5, 100);
      return kz_record::make_ts(stream, t, level);
    endfunction
  endclass

endpackage
