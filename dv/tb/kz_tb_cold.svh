  // COLD TIER MEMORY BEHIND THE MASTER PORT
  localparam int unsigned COLD_BLOCK_BYTES = 256;
  localparam int unsigned COLD_BEAT_BYTES = 8;
  localparam int unsigned COLD_MAX_IN_FLIGHT = 8;
  localparam int unsigned COLD_MAX_READS = 4;

  typedef enum int unsigned {
    ATTEMPT_ACTIVE,
    ATTEMPT_DONE,
    ATTEMPT_FAULTED
  } kz_attempt_state_e;

  // Outcome of a frame's migration, for the cover point
  typedef enum int unsigned {
    MIGRATION_CLEAN,
    MIGRATION_RETRIED,
    MIGRATION_FAULTED,
    MIGRATION_REQUEUED
  } kz_migration_e;

  // One try at migrating a frame: its blocks from the first burst's header on
  class kz_cold_attempt;
    bit [5:0] stream;
    bit [13:0] seq;
    int unsigned start_block;
    int unsigned pages;
    int unsigned frame_bytes;  // header and payload
    int unsigned issued_pages;  // pages given their first burst
    int unsigned outstanding;  // bursts not yet answered
    int unsigned failures;
    int unsigned reissues;
    bit doomed;  // a failure beyond RETRY_LIMIT
    kz_attempt_state_e state;
    bit page_ok[$];
    bit retry_due[$];
    byte unsigned image[$];
    bit evicted;
    bit retired;
    bit compared;  // image compared with the model frame
    longint unsigned first_cycle;  // AW of its first burst
    longint unsigned end_cycle;
    int unsigned fetch_next;  // block of the fetch in progress that the next AR must read
    bit fetch_error;  // an AR of the fetch in progress was given an error response
    longint unsigned fetch_cycle;  // its last AR
    int unsigned fetches;  // AR bursts of its first block

    function string name();
      return $sformatf("frame %0d/%0d (blocks %0d+%0d)", stream, seq, start_block, pages);
    endfunction

    function bit covers(int unsigned block);
      return block >= start_block && block < start_block + pages;
    endfunction
  endclass

  // A write burst on the master port
  class kz_cold_write;
    bit [3:0] id;
    bit [31:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    int unsigned beat;
    bit [63:0] data[$];
    bit [7:0] strb[$];
    bit [1:0] resp;
    longint unsigned due;
    longint unsigned aw_cycle;
    int unsigned number;  // write bursts since reset
    int unsigned block;
    bit in_ring;
    kz_cold_attempt attempt;
    int unsigned page;
    bit reissue;
  endclass

  // W beats up to WLAST
  class kz_cold_beats;
    bit [63:0] data[$];
    bit [7:0] strb[$];
  endclass

  // A read burst on the master port, kept after its last beat for the tests
  class kz_cold_read;
    bit [3:0] id;
    bit [31:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    int unsigned beat;
    bit [1:0] resp;
    int error_beat = -1;  // the only beat that answers resp, or -1 for every beat
    bit corrupt;
    int unsigned corrupt_beat;
    bit [63:0] corrupt_mask;
    longint unsigned due;
    longint unsigned ar_cycle;
    longint unsigned last_cycle;  // RLAST taken
    int unsigned number;  // read bursts since reset
    int unsigned block;
    bit in_ring;
    kz_cold_attempt attempt;  // the migrated frame whose block it reads

    function bit failed();
      return resp != RESP_OKAY || corrupt;
    endfunction
  endclass

  // Error and corruption injection. A rule matches a write burst by address range, by its number
  // since reset or by the frame it belongs to, and a read burst by address range or number.
  typedef enum int unsigned {
    INJECT_ADDRESS,
    INJECT_COUNT,
    INJECT_FRAME
  } kz_inject_e;

  class kz_cold_rule;
    kz_inject_e kind;
    bit on_read;
    bit [1:0] resp;  // SLVERR or DECERR; OKAY with corrupt set flips read data
    bit corrupt;
    int beat = -1;  // read error on this beat alone, or -1 for every beat
    int unsigned corrupt_beat;
    bit [63:0] corrupt_mask = 64'h1;
    bit [31:0] low_addr;
    bit [31:0] high_addr;
    int unsigned number;
    bit [5:0] stream;
    bit [13:0] seq;
    int unsigned times;  // 0 for every match
    int unsigned hits;
    bit enabled = 1;

    function bit matches_write(kz_cold_write write);
      if (!enabled || on_read || (times != 0 && hits >= times)) return 0;
      case (kind)
        INJECT_ADDRESS: return write.addr >= low_addr && write.addr <= high_addr;
        INJECT_COUNT: return write.number == number;
        default:
        return write.attempt != null && write.attempt.stream == stream && write.attempt.seq == seq;
      endcase
    endfunction

    function bit matches_read(kz_cold_read read);
      if (!enabled || !on_read || (times != 0 && hits >= times)) return 0;
      case (kind)
        INJECT_ADDRESS: return read.addr >= low_addr && read.addr <= high_addr;
        INJECT_COUNT: return read.number == number;
        default: return 0;
      endcase
    endfunction

    // A rule that hits every read burst of a block from now on
    function bit holds_block(bit [31:0] address);
      return enabled && on_read && kind == INJECT_ADDRESS && times == 0 &&
          address >= low_addr && address <= high_addr;
    endfunction
  endclass

  // COLD RING TRACKER
  // Follows every write burst into the frame it belongs to, predicts the ring placement and the
  // evictions of the allocation list, and keeps the image of every frame that went COLD.
  class kz_cold_tracker;
    bit [31:0] ring_base;  // byte address of block 0
    int unsigned ring_blocks = 20;
    int unsigned retry_limit = 3;
    int unsigned pointer;
    kz_cold_attempt attempts[$];
    kz_cold_attempt current;
    kz_cold_attempt alloc_list[$];
    kz_cold_attempt completed[$];  // in completion order

    int unsigned migrated;
    int unsigned faulted;
    int unsigned reissues;
    int unsigned failures;
    int unsigned evictions;
    int unsigned wraps;
    int unsigned skipped_blocks;

    function void clear();
      pointer = 0;
      attempts.delete();
      alloc_list.delete();
      completed.delete();
      current = null;
      migrated = 0;
      faulted = 0;
      reissues = 0;
      failures = 0;
      evictions = 0;
      wraps = 0;
      skipped_blocks = 0;
    endfunction

    function kz_cold_attempt find(bit [5:0] stream, bit [13:0] seq, kz_attempt_state_e state);
      for (int i = attempts.size() - 1; i >= 0; i--)
      if (attempts[i].stream == stream && attempts[i].seq == seq && attempts[i].state == state)
        return attempts[i];
      return null;
    endfunction

    function int unsigned active_count();
      int unsigned count = 0;
      foreach (attempts[i]) count += attempts[i].state == ATTEMPT_ACTIVE;
      return count;
    endfunction

    // A retire or an eviction takes the frame off the allocation list
    function void unlink(kz_cold_attempt attempt);
      foreach (alloc_list[i])
      if (alloc_list[i] == attempt) begin
        alloc_list.delete(i);
        return;
      end
    endfunction

    function void retire(bit [5:0] stream, bit [13:0] seq);
      kz_cold_attempt attempt = find(stream, seq, ATTEMPT_DONE);
      if (attempt == null || attempt.evicted || attempt.retired) return;
      attempt.retired = 1;
      unlink(attempt);
    endfunction

    // Header at the start of a burst that opens a frame
    function bit parse_header(kz_cold_write write, output bit [5:0] stream, output bit [13:0] seq,
                              output int unsigned frame_bytes);
      byte unsigned header[$];
      int unsigned raw_len, payload_len;
      for (int i = 0; i < 3 && i < write.data.size(); i++)
      for (int lane = 0; lane < 8; lane++) header.push_back(write.data[i][8*lane+:8]);
      if (header.size() < MODEL_HEADER_BYTES) return 0;
      if ({header[1], header[0]} != MODEL_MAGIC || header[3][7:2] != 0 || header[5][7:6] != 0 ||
          {header[19], header[18]} != kz_crc::header16(header, MODEL_HEADER_CHECKED))
        return 0;
      raw_len = 32'({header[7], header[6]});
      payload_len = 32'({header[17], header[16]});
      if (raw_len < MODEL_MIN_RECORD || raw_len > MODEL_MAX_RAW || payload_len > 5040) return 0;
      stream = header[2][5:0];
      seq = {header[5][5:0], header[4]};
      frame_bytes = MODEL_HEADER_BYTES + payload_len;
      return 1;
    endfunction

    // Burst shape of page `page`: beats of the bytes in it, all strobes but the frame's last beat
    function void check_shape(kz_cold_attempt attempt, kz_cold_write write, int unsigned page);
      int unsigned bytes = attempt.frame_bytes - COLD_BLOCK_BYTES * page;
      int unsigned beats;
      if (bytes > COLD_BLOCK_BYTES) bytes = COLD_BLOCK_BYTES;
      beats = ceil_div(bytes, COLD_BEAT_BYTES);
      if (int'(write.len) + 1 != beats)
        tb_fail($sformatf(
                "%s page %0d: AWLEN %0d, expected %0d for %0d bytes",
                attempt.name(),
                page,
                write.len,
                beats - 1,
                bytes
                ));
      foreach (write.strb[beat]) begin
        bit [7:0] expected = 8'hFF;
        int unsigned tail = bytes - COLD_BEAT_BYTES * beat;
        if (page == attempt.pages - 1 && beat == beats - 1 && tail < COLD_BEAT_BYTES)
          expected = 8'((1 << tail) - 1);
        if (write.strb[beat] != expected) begin
          tb_fail($sformatf(
                  "%s page %0d beat %0d: WSTRB 0x%02h, expected 0x%02h",
                  attempt.name(),
                  page,
                  beat,
                  write.strb[beat],
                  expected
                  ));
          break;
        end
      end
    endfunction

    // Blocks the pointer passes over for a frame of `pages` that starts at `start`
    function bit passed_over(int unsigned from, int unsigned start, int unsigned pages,
                             kz_cold_attempt other);
      for (int unsigned block = other.start_block; block < other.start_block + other.pages; block++)
      begin
        if (start < from) begin
          if (block >= from || block < start + pages) return 1;
        end else if (block >= from && block < start + pages) return 1;
      end
      return 0;
    endfunction

    function void allocate(kz_cold_attempt attempt, int unsigned block);
      int unsigned expected = pointer;
      int unsigned from = pointer;
      if (pointer + attempt.pages > ring_blocks) begin
        expected = 0;
        wraps++;
        skipped_blocks += ring_blocks > pointer ? ring_blocks - pointer : 0;
      end
      if (block != expected)
        tb_fail($sformatf(
                "frame %0d/%0d of %0d pages starts at block %0d, the ring pointer %0d gives %0d",
                attempt.stream,
                attempt.seq,
                attempt.pages,
                block,
                pointer,
                expected
                ));

      // Evictions: every listed frame whose blocks the pointer passes over. Frames join the list
      // when they go COLD, so a frame whose retry ended after a later frame's writes sits behind
      // it, and a search of the head alone would leave its blocks to be overwritten.
      for (int i = 0; i < alloc_list.size(); i++)
      if (passed_over(from, block, attempt.pages, alloc_list[i])) begin
        alloc_list[i].evicted = 1;
        evictions++;
        tb_cov.evicted(expected != from);
        alloc_list.delete(i);
        i--;
      end
      attempt.start_block = block;
      pointer = block + attempt.pages;

    endfunction

    // A burst whose AW and W beats are both in, in AW order
    function void issued(kz_cold_write write);
      kz_cold_attempt attempt;
      bit [5:0] stream;
      bit [13:0] seq;
      int unsigned frame_bytes;
      int unsigned block = write.block;
      if (!write.in_ring) return;

      // A re-issue of a failed page. A failure within RETRY_LIMIT earns its re-issue even when a
      // later failure of the frame passes the limit.
      foreach (attempts[i]) begin
        kz_cold_attempt other = attempts[i];
        if (other.state != ATTEMPT_ACTIVE || !other.covers(block)) continue;
        if (block - other.start_block >= other.issued_pages) continue;
        write.attempt = other;
        write.page = block - other.start_block;
        if (!other.retry_due[write.page]) begin
          tb_fail($sformatf(
                  "%s page %0d written again with no failure to retry", other.name(), write.page));
        end else if (other.reissues >= retry_limit) begin
          tb_fail($sformatf(
                  "%s page %0d re-issued after %0d re-issues, RETRY_LIMIT %0d",
                  other.name(),
                  write.page,
                  other.reissues,
                  retry_limit
                  ));
        end
        other.retry_due[write.page] = 0;
        other.reissues++;
        reissues++;
        other.outstanding++;
        write.reissue = 1;
        check_shape(other, write, write.page);
        return;
      end

      // the next page of the frame being issued, which goes on after a fault of the frame
      if (current != null && current.state == ATTEMPT_ACTIVE && current.issued_pages < current.pages
          && block == current.start_block + current.issued_pages) begin
        write.attempt = current;
        write.page = current.issued_pages;
        current.issued_pages++;
        current.outstanding++;
        check_shape(current, write, write.page);
        return;
      end

      // the first page of a new frame
      if (!parse_header(write, stream, seq, frame_bytes)) begin
        tb_fail($sformatf(
                "write burst to block %0d (0x%08h) is no frame's first page, next page or retry",
                block,
                write.addr
                ));
        return;
      end
      settle_all();
      if (current != null && current.state == ATTEMPT_ACTIVE && !current.doomed &&
          current.issued_pages < current.pages)
        tb_fail($sformatf(
                "frame %0d/%0d started with %s at %0d of its pages",
                stream,
                seq,
                current.name(),
                current.issued_pages
                ));
      foreach (attempts[i])
      if (attempts[i].stream == stream && attempts[i].seq == seq &&
          attempts[i].state != ATTEMPT_FAULTED && !attempts[i].evicted && !attempts[i].retired)
        tb_fail($sformatf("frame %0d/%0d migrates again while %s is %s", stream, seq,
                          attempts[i].name(), attempts[i].state.name()));

      attempt = new();
      attempt.stream = stream;
      attempt.seq = seq;
      attempt.frame_bytes = frame_bytes;
      attempt.pages = ceil_div(frame_bytes, COLD_BLOCK_BYTES);
      attempt.state = ATTEMPT_ACTIVE;
      attempt.first_cycle = write.aw_cycle;
      for (int page = 0; page < attempt.pages; page++) begin
        attempt.page_ok.push_back(0);
        attempt.retry_due.push_back(0);
      end
      for (int i = 0; i < frame_bytes; i++) attempt.image.push_back(0);
      allocate(attempt, block);

      // a COLD copy that is still listed must not be overwritten
      foreach (attempts[i]) begin
        kz_cold_attempt other = attempts[i];
        if (other.state != ATTEMPT_DONE || other.evicted || other.retired) continue;
        for (int b = attempt.start_block; b < attempt.start_block + attempt.pages; b++)
        if (other.covers(b)) begin
          tb_fail($sformatf(
                  "frame %0d/%0d overwrites block %0d of %s, which is COLD and was not evicted",
                  stream,
                  seq,
                  b,
                  other.name()
                  ));
          break;
        end
      end

      attempts.push_back(attempt);
      current = attempt;
      write.attempt = attempt;
      write.page = 0;
      attempt.issued_pages = 1;
      attempt.outstanding = 1;
      check_shape(attempt, write, 0);
    endfunction

    function void fault(kz_cold_attempt attempt);
      attempt.state = ATTEMPT_FAULTED;
      attempt.end_cycle = tb_cycle;
      faulted++;
      tb_cov.migration_ended(MIGRATION_FAULTED);
    endfunction

    // A failure within the limit always gets its re-issue, so a frame past its limit still waits
    // for those it owes
    function bit owes_reissue(kz_cold_attempt attempt);
      foreach (attempt.retry_due[page]) if (attempt.retry_due[page]) return 1;
      return 0;
    endfunction

    // A frame that failed beyond its limit before all its pages were issued goes FAULTED once
    // migration moves on or goes idle without them
    function void settle_fault(kz_cold_attempt attempt);
      if (attempt != null && attempt.state == ATTEMPT_ACTIVE && attempt.doomed &&
          attempt.outstanding == 0 && !owes_reissue(attempt))
        fault(attempt);
    endfunction

    // The B response of a burst has been taken
    function void answered(kz_cold_write write);
      kz_cold_attempt attempt = write.attempt;
      bit all_ok = 1;
      if (attempt == null) return;
      if (attempt.outstanding != 0) attempt.outstanding = attempt.outstanding - 1;
      if (write.resp == RESP_OKAY) begin
        int unsigned offset = COLD_BLOCK_BYTES * write.page;
        attempt.page_ok[write.page] = 1;
        foreach (write.data[beat])
        for (int lane = 0; lane < 8; lane++)
        if (offset + 8 * beat + lane < attempt.frame_bytes)
          attempt.image[offset+8*beat+lane] = write.data[beat][8*lane+:8];
      end else begin
        attempt.page_ok[write.page] = 0;
        attempt.failures++;
        failures++;
        if (attempt.failures > retry_limit) attempt.doomed = 1;
        else attempt.retry_due[write.page] = 1;
      end

      foreach (attempt.page_ok[page]) all_ok &= attempt.page_ok[page];
      if (attempt.state != ATTEMPT_ACTIVE) begin
        tb_fail($sformatf("B response for %s after it went %s", attempt.name(), attempt.state.name()));
      end else if (attempt.doomed && attempt.outstanding == 0 && !owes_reissue(attempt) &&
                   (attempt.issued_pages == attempt.pages || attempt != current)) begin
        fault(attempt);
      end else if (!attempt.doomed && all_ok && attempt.issued_pages == attempt.pages) begin
        kz_frame decoded;
        string error = kz_frame::decode(attempt.image, decoded);
        kz_migration_e outcome = attempt.failures != 0 ? MIGRATION_RETRIED : MIGRATION_CLEAN;
        foreach (attempts[i])
          if (attempts[i] != attempt && attempts[i].stream == attempt.stream &&
              attempts[i].seq == attempt.seq && attempts[i].state == ATTEMPT_FAULTED)
            outcome = MIGRATION_REQUEUED;
        attempt.state = ATTEMPT_DONE;
        attempt.end_cycle = tb_cycle;
        migrated++;
        tb_cov.migration_ended(outcome);
        alloc_list.push_back(attempt);
        completed.push_back(attempt);
        if (error != "") tb_fail($sformatf("cold image of %s: %s", attempt.name(), error));
      end
    endfunction

    // The migrated frame that holds a block: a listed one first, else the latest that wrote it
    function kz_cold_attempt owner(int unsigned block);
      kz_cold_attempt latest = null;
      foreach (alloc_list[i]) if (alloc_list[i].covers(block)) return alloc_list[i];
      foreach (completed[i]) if (completed[i].covers(block)) latest = completed[i];
      return latest;
    endfunction

    // Faults that remain at the end: a failed page never retried, a frame never finished
    function void settle_all();
      foreach (attempts[i]) settle_fault(attempts[i]);
    endfunction

    function void final_check();
      settle_all();
      foreach (attempts[i]) begin
        kz_cold_attempt attempt = attempts[i];
        if (attempt.state != ATTEMPT_ACTIVE) continue;
        tb_fail($sformatf(
                "%s still migrating: %0d of %0d pages issued, %0d unanswered, %0d failures, %0d re-issues",
                attempt.name(),
                attempt.issued_pages,
                attempt.pages,
                attempt.outstanding,
                attempt.failures,
                attempt.reissues
                ));
      end
    endfunction
  endclass

  // Outcome of a fetch, for the cold_fetch cover point
  typedef enum int unsigned {
    FETCH_GOOD,
    FETCH_CRC,
    FETCH_HEADER,
    FETCH_SLVERR,
    FETCH_DECERR,
    FETCH_PREFETCH_USED
  } kz_fetch_outcome_e;

  // AXI4 SLAVE MODEL
  // Answers the master port with a latency and a stall rate per channel, checks every burst
  // against the migration rules, and writes the image that the tracker and the tests compare.
  class kz_cold_memory;
    virtual kz_cold_axi_if vif;
    bit active;
    kz_cold_tracker tracker;
    byte unsigned memory[bit [31:0]];

    // latency and stalls
    int unsigned latency = 8;  // B latency after the last W beat, lower bound
    int unsigned latency_max = 8;
    int unsigned read_latency = 8;  // R latency after AR, lower bound
    int unsigned read_latency_max = 8;
    int unsigned aw_delay_max;  // AWREADY held low for up to this many cycles per burst
    int unsigned w_delay_max;  // WREADY low before the first beat of a burst
    int unsigned ar_delay_max;
    int unsigned ready_percent = 100;  // AWREADY and WREADY on a free cycle
    int unsigned ar_ready_percent = 100;
    int unsigned valid_percent = 100;  // BVALID and RVALID once due
    int unsigned slverr_per_mille;  // write responses
    int unsigned decerr_per_mille;
    int unsigned read_slverr_per_mille;  // every beat of a read burst
    int unsigned read_decerr_per_mille;
    int unsigned corrupt_per_mille;  // one bit of a read burst
    kz_cold_rule rules[$];

    // channel state
    kz_cold_write aw_pending[$];  // AW taken, W burst not complete
    kz_cold_beats w_open = new();
    kz_cold_beats w_done[$];  // W bursts that ended before their AW was paired
    kz_cold_write b_pending[$];
    kz_cold_read r_pending[$];
    bit bvalid_q;
    bit rvalid_q;
    bit awready_q;
    bit wready_q;
    bit arready_q;
    int unsigned aw_wait;
    int unsigned w_wait;
    int unsigned ar_wait;

    // previous samples for the stability rules
    bit aw_hold;
    bit [48:0] aw_last;
    bit w_hold;
    bit [72:0] w_last;
    bit ar_hold;
    bit [48:0] ar_last;

    // results
    int unsigned active_cycles;  // cycles with any master request valid
    int unsigned writes;
    int unsigned reads;
    int unsigned write_number;
    int unsigned read_number;
    int unsigned in_flight;
    int unsigned max_in_flight;
    int unsigned max_reads_outstanding;
    int unsigned read_faults;  // read bursts given an error or a flipped bit
    kz_cold_read read_log[$];
    int unsigned valid_in_reset;  // cycles with a master valid high while the block is in reset
    int unsigned responses[4];
    longint unsigned first_active_cycle;
    longint unsigned last_b_cycle;

    covergroup cold_fetch with function sample (kz_fetch_outcome_e outcome);
      coverpoint outcome;
    endgroup
    int unsigned fetch_outcomes[6];

    function new(virtual kz_cold_axi_if vif);
      this.vif = vif;
      tracker = new();
      cold_fetch = new();
    endfunction

    function bit [31:0] block_address(int unsigned block);
      return tracker.ring_base + COLD_BLOCK_BYTES * block;
    endfunction

    function void set_ring(bit [31:0] base, int unsigned blocks);
      tracker.ring_base = base;
      tracker.ring_blocks = blocks;
    endfunction

    function kz_cold_rule add_rule(kz_inject_e kind, bit [1:0] resp, int unsigned times = 1);
      kz_cold_rule rule = new();
      rule.kind  = kind;
      rule.resp  = resp;
      rule.times = times;
      rules.push_back(rule);
      return rule;
    endfunction

    // SLVERR or DECERR on every burst of one frame, `times` bursts in all (0: for ever)
    function kz_cold_rule fail_frame(bit [5:0] stream, bit [13:0] seq, bit [1:0] resp,
                                     int unsigned times = 0);
      kz_cold_rule rule = add_rule(INJECT_FRAME, resp, times);
      rule.stream = stream;
      rule.seq = seq;
      return rule;
    endfunction

    function kz_cold_rule fail_count(int unsigned number, bit [1:0] resp);
      kz_cold_rule rule = add_rule(INJECT_COUNT, resp, 1);
      rule.number = number;
      return rule;
    endfunction

    function kz_cold_rule fail_address(bit [31:0] low, bit [31:0] high, bit [1:0] resp,
                                       int unsigned times = 1);
      kz_cold_rule rule = add_rule(INJECT_ADDRESS, resp, times);
      rule.low_addr  = low;
      rule.high_addr = high;
      return rule;
    endfunction

    function kz_cold_rule corrupt_read(bit [31:0] low, bit [31:0] high, int unsigned times = 1);
      kz_cold_rule rule = add_rule(INJECT_ADDRESS, RESP_OKAY, times);
      rule.on_read = 1;
      rule.corrupt = 1;
      rule.low_addr = low;
      rule.high_addr = high;
      return rule;
    endfunction

    function kz_cold_rule corrupt_read_count(int unsigned number);
      kz_cold_rule rule = add_rule(INJECT_COUNT, RESP_OKAY, 1);
      rule.on_read = 1;
      rule.corrupt = 1;
      rule.number = number;
      return rule;
    endfunction

    // Every read of a block fails from now on: an error response on one beat or on all of them
    function kz_cold_rule fail_block_reads(int unsigned block, bit [1:0] resp, int beat = -1);
      kz_cold_rule rule = fail_read(block_address(block), block_address(block), resp, 0);
      rule.beat = beat;
      return rule;
    endfunction

    // Every read of a block returns the bits of `mask` flipped in beat `beat`
    function kz_cold_rule corrupt_block_reads(int unsigned block, int unsigned beat,
                                              bit [63:0] mask = 64'h1);
      kz_cold_rule rule = corrupt_read(block_address(block), block_address(block), 0);
      rule.corrupt_beat = beat;
      rule.corrupt_mask = mask;
      return rule;
    endfunction

    function kz_cold_rule fail_read(bit [31:0] low, bit [31:0] high, bit [1:0] resp,
                                    int unsigned times = 1);
      kz_cold_rule rule = fail_address(low, high, resp, times);
      rule.on_read = 1;
      return rule;
    endfunction

    function bit [1:0] draw_resp();
      int unsigned draw = $urandom_range(999);
      if (draw < slverr_per_mille) return RESP_SLVERR;
      if (draw < slverr_per_mille + decerr_per_mille) return RESP_DECERR;
      return RESP_OKAY;
    endfunction

    function int unsigned draw_latency(int unsigned low, int unsigned high);
      return high > low ? $urandom_range(low, high) : low;
    endfunction

    function bit draw_ready(int unsigned percent);
      return percent >= 100 || $urandom_range(99) < percent;
    endfunction

    function void clear_stats();
      active_cycles = 0;
      writes = 0;
      reads = 0;
      max_in_flight = 0;
      max_reads_outstanding = 0;
      read_faults = 0;
      foreach (fetch_outcomes[i]) fetch_outcomes[i] = 0;
      foreach (responses[i]) responses[i] = 0;
    endfunction

    // Reset with the block: bursts in flight and the counts are dropped, the stored bytes stay
    function void clear();
      clear_stats();
      first_active_cycle = 0;
      aw_pending.delete();
      w_open = new();
      w_done.delete();
      b_pending.delete();
      r_pending.delete();
      read_log.delete();
      bvalid_q = 0;
      rvalid_q = 0;
      awready_q = 0;
      wready_q = 0;
      arready_q = 0;
      aw_wait = 0;
      w_wait = 0;
      ar_wait = 0;
      aw_hold = 0;
      w_hold = 0;
      ar_hold = 0;
      in_flight = 0;
      write_number = 0;
      read_number = 0;
      foreach (rules[i]) rules[i].hits = 0;
      tracker.clear();
    endfunction

    task run();
      forever begin
        @(vif.cb);
        if (!active) begin
          if (vif.cb.awvalid === 1'b1 || vif.cb.wvalid === 1'b1 || vif.cb.arvalid === 1'b1)
            valid_in_reset++;
          clear();
          vif.cb.awready <= 1'b0;
          vif.cb.wready  <= 1'b0;
          vif.cb.arready <= 1'b0;
          vif.cb.bvalid  <= 1'b0;
          vif.cb.rvalid  <= 1'b0;
          continue;
        end
        watch();
        step_aw();
        step_w();
        pair();
        step_b();
        step_read();
      end
    endtask

    // Valids known, and held with a stable payload until taken
    function void watch();
      logic [2:0] valids = {vif.cb.awvalid, vif.cb.wvalid, vif.cb.arvalid};
      bit [48:0] aw_now = {vif.cb.awid, vif.cb.awaddr, vif.cb.awlen, vif.cb.awsize, vif.cb.awburst};
      bit [72:0] w_now = {vif.cb.wdata, vif.cb.wstrb, vif.cb.wlast};
      bit [48:0] ar_now = {vif.cb.arid, vif.cb.araddr, vif.cb.arlen, vif.cb.arsize, vif.cb.arburst};
      if ($isunknown(valids)) tb_fail("master port valid is unknown");
      if ($isunknown(vif.cb.bready) || $isunknown(vif.cb.rready))
        tb_fail("master port BREADY or RREADY is unknown");
      if (valids != 0) begin
        if (active_cycles == 0) first_active_cycle = tb_cycle;
        active_cycles++;
      end
      if (aw_hold && (vif.cb.awvalid !== 1'b1 || aw_now != aw_last))
        tb_fail("master AW dropped or changed before AWREADY");
      if (w_hold && (vif.cb.wvalid !== 1'b1 || w_now != w_last))
        tb_fail("master W dropped or changed before WREADY");
      if (ar_hold && (vif.cb.arvalid !== 1'b1 || ar_now != ar_last))
        tb_fail("master AR dropped or changed before ARREADY");
      aw_hold = vif.cb.awvalid === 1'b1 && !awready_q;
      w_hold  = vif.cb.wvalid === 1'b1 && !wready_q;
      ar_hold = vif.cb.arvalid === 1'b1 && !arready_q;
      aw_last = aw_now;
      w_last  = w_now;
      ar_last = ar_now;
    endfunction

    function void step_aw();
      if (vif.cb.awvalid === 1'b1 && awready_q) begin
        kz_cold_write write = new();
        bit [31:0] ring_end = tracker.ring_base + COLD_BLOCK_BYTES * tracker.ring_blocks;
        write.id = vif.cb.awid;
        write.addr = vif.cb.awaddr;
        write.len = vif.cb.awlen;
        write.size = vif.cb.awsize;
        write.burst = vif.cb.awburst;
        write.aw_cycle = tb_cycle;
        write.number = write_number++;
        if ($isunknown({vif.cb.awid, vif.cb.awaddr, vif.cb.awlen, vif.cb.awsize, vif.cb.awburst}))
          tb_fail("master AW with unknown bits");
        if (write.id != 0) tb_fail($sformatf("AWID %0d, expected 0", write.id));
        if (write.burst != BURST_INCR) tb_fail($sformatf("AWBURST %0d, expected INCR", write.burst));
        if (write.size != 3) tb_fail($sformatf("AWSIZE %0d, expected 3", write.size));
        if (write.len > 31) tb_fail($sformatf("AWLEN %0d is longer than a block", write.len));
        if (write.addr[7:0] != 0)
          tb_fail($sformatf("AWADDR 0x%08h is not on a 256-byte block", write.addr));
        if (int'(write.addr[11:0]) + 8 * (int'(write.len) + 1) > 4096)
          tb_fail($sformatf("burst at 0x%08h, AWLEN %0d crosses 4 KiB", write.addr, write.len));
        write.in_ring = write.addr >= tracker.ring_base && write.addr < ring_end;
        if (!write.in_ring)
          tb_fail($sformatf(
                  "AWADDR 0x%08h outside the ring 0x%08h to 0x%08h",
                  write.addr,
                  tracker.ring_base,
                  ring_end
                  ));
        write.block = (write.addr - tracker.ring_base) / COLD_BLOCK_BYTES;
        aw_pending.push_back(write);
        in_flight++;
        if (in_flight > max_in_flight) max_in_flight = in_flight;
        if (in_flight > COLD_MAX_IN_FLIGHT)
          tb_fail($sformatf("%0d write bursts in flight, at most %0d", in_flight, COLD_MAX_IN_FLIGHT));
        aw_wait = aw_delay_max == 0 ? 0 : $urandom_range(aw_delay_max);
      end
      if (aw_wait != 0) begin
        aw_wait = aw_wait - 1;
        awready_q = 0;
      end else begin
        awready_q = draw_ready(ready_percent);
      end
      vif.cb.awready <= awready_q;
    endfunction

    // W beats are kept in bursts ended by WLAST, and a burst may finish before its AW arrives
    function void step_w();
      if (vif.cb.wvalid === 1'b1 && wready_q) begin
        bit [7:0] strb = vif.cb.wstrb;
        bit last = vif.cb.wlast === 1'b1;
        int unsigned waiting = w_done.size();
        // lanes without a strobe carry no data, so only strobed lanes must be known
        if ($isunknown({vif.cb.wstrb, vif.cb.wlast})) tb_fail("master WSTRB or WLAST unknown");
        for (int lane = 0; lane < 8; lane++)
        if (strb[lane] && $isunknown(vif.cb.wdata[8*lane+:8])) begin
          tb_fail($sformatf("master W beat with unknown bits in strobed lane %0d", lane));
          break;
        end
        if (strb != 8'hFF && !(last && strb != 0 && ((strb + 8'h01) & strb) == 0))
          tb_fail($sformatf("WSTRB 0x%02h on a beat that is not the last of a frame", strb));
        w_open.data.push_back(vif.cb.wdata);
        w_open.strb.push_back(strb);

        // against the AW that this burst pairs with, once it is known
        if (waiting < aw_pending.size()) begin
          int unsigned beats = int'(aw_pending[waiting].len) + 1;
          if (w_open.data.size() > beats || (last && w_open.data.size() != beats))
            tb_fail($sformatf(
                    "W burst of %0d%s beats for AWLEN %0d",
                    w_open.data.size(),
                    last ? "" : " or more",
                    aw_pending[waiting].len
                    ));
        end
        if (last) begin
          w_done.push_back(w_open);
          w_open = new();
          w_wait = w_delay_max == 0 ? 0 : $urandom_range(w_delay_max);
        end
      end
      if (w_wait != 0) begin
        w_wait = w_wait - 1;
        wready_q = 0;
      end else begin
        wready_q = draw_ready(ready_percent);
      end
      vif.cb.wready <= wready_q;
    endfunction

    // An AW and its finished W burst make a write, answered in AW order
    function void pair();
      while (aw_pending.size() != 0 && w_done.size() != 0) begin
        kz_cold_write write = aw_pending.pop_front();
        kz_cold_beats beats = w_done.pop_front();
        write.data = beats.data;
        write.strb = beats.strb;
        if (write.data.size() != int'(write.len) + 1)
          tb_fail($sformatf(
                  "WLAST after %0d beats for AWLEN %0d at 0x%08h",
                  write.data.size(),
                  write.len,
                  write.addr
                  ));
        tracker.issued(write);
        complete(write);
      end
    endfunction

    // The response is drawn, and the bytes are stored: bit-inverted for SLVERR, not at all for
    // DECERR, so that a burst that is not re-issued leaves a wrong image behind.
    function void complete(kz_cold_write write);
      write.resp = RESP_OKAY;
      foreach (rules[i])
      if (rules[i].matches_write(write)) begin
        rules[i].hits++;
        write.resp = rules[i].resp;
        break;
      end
      if (write.resp == RESP_OKAY) write.resp = draw_resp();
      if (write.resp != RESP_DECERR) begin
        foreach (write.data[beat])
        for (int lane = 0; lane < 8; lane++)
        if (write.strb[beat][lane]) begin
          byte unsigned value = write.data[beat][8*lane+:8];
          if (write.resp != RESP_OKAY) value = ~value;
          memory[write.addr+8*beat+lane] = value;
        end
      end
      write.due = tb_cycle + draw_latency(latency, latency_max);
      b_pending.push_back(write);
      writes++;
    endfunction

    function void step_b();
      int unsigned retries;
      if (bvalid_q && vif.cb.bready === 1'b1) begin
        kz_cold_write write = b_pending.pop_front();
        bvalid_q = 0;
        in_flight = in_flight - 1;
        responses[write.resp]++;
        last_b_cycle = tb_cycle;
        retries = write.attempt == null ? 0 : write.attempt.failures;
        tracker.answered(write);
        tb_cov.write_answered(write.resp, retries,
                              write.attempt != null && write.attempt.state == ATTEMPT_FAULTED);
      end
      if (!bvalid_q && b_pending.size() != 0 && b_pending[0].due <= tb_cycle &&
          draw_ready(valid_percent)) begin
        vif.cb.bvalid <= 1'b1;
        vif.cb.bid <= b_pending[0].id;
        vif.cb.bresp <= b_pending[0].resp;
        bvalid_q = 1;
      end else if (!bvalid_q) begin
        vif.cb.bvalid <= 1'b0;
      end
    endfunction

    // READ CHANNELS
    // The last beat is taken before a new AR is judged, so a burst that ends in the cycle of an
    // AR handshake no longer counts as outstanding.
    function void step_read();
      if (rvalid_q && vif.cb.rready === 1'b1) begin
        kz_cold_read read = r_pending[0];
        read.beat++;
        rvalid_q = 0;
        if (read.beat == int'(read.len) + 1) begin
          read.last_cycle = tb_cycle;
          void'(r_pending.pop_front());
          if (read.attempt != null &&
              read.block == read.attempt.start_block + read.attempt.pages - 1)
            fetch_ended(read);
        end
      end

      if (vif.cb.arvalid === 1'b1 && arready_q) accept_read();
      if (ar_wait != 0) begin
        ar_wait  = ar_wait - 1;
        arready_q = 0;
      end else begin
        arready_q = draw_ready(ar_ready_percent);
      end
      vif.cb.arready <= arready_q;

      if (!rvalid_q && r_pending.size() != 0 && r_pending[0].due <= tb_cycle &&
          draw_ready(valid_percent)) begin
        kz_cold_read read = r_pending[0];
        bit [31:0] base = read.addr + 8 * read.beat;
        bit [1:0] resp = read.resp;
        bit [63:0] word;
        if (read.error_beat >= 0 && read.error_beat != int'(read.beat)) resp = RESP_OKAY;
        for (int lane = 0; lane < 8; lane++)
        word[8*lane+:8] = memory.exists(base + lane) ? memory[base+lane] : 8'h00;
        if (read.corrupt && read.beat == read.corrupt_beat) word ^= read.corrupt_mask;
        // data of an error beat is noise, which the block must not use
        if (resp != RESP_OKAY) word = {$urandom(), $urandom()};
        vif.cb.rvalid <= 1'b1;
        vif.cb.rid <= read.id;
        vif.cb.rdata <= word;
        vif.cb.rresp <= resp;
        vif.cb.rlast <= read.beat == int'(read.len);
        rvalid_q = 1;
      end else if (!rvalid_q) begin
        vif.cb.rvalid <= 1'b0;
      end
    endfunction

    function void accept_read();
      kz_cold_read read = new();
      bit [31:0] ring_end = tracker.ring_base + COLD_BLOCK_BYTES * tracker.ring_blocks;
      read.id = vif.cb.arid;
      read.addr = vif.cb.araddr;
      read.len = vif.cb.arlen;
      read.size = vif.cb.arsize;
      read.burst = vif.cb.arburst;
      read.ar_cycle = tb_cycle;
      read.number = read_number++;
      read.resp = RESP_OKAY;

      // burst legality
      if ($isunknown({vif.cb.arid, vif.cb.araddr, vif.cb.arlen, vif.cb.arsize, vif.cb.arburst}))
        tb_fail("master AR with unknown bits");
      if (read.id != 0) tb_fail($sformatf("ARID %0d, expected 0", read.id));
      if (read.burst != BURST_INCR) tb_fail($sformatf("ARBURST %0d, expected INCR", read.burst));
      if (read.size != 3) tb_fail($sformatf("ARSIZE %0d, expected 3", read.size));
      if (read.len != 31) tb_fail($sformatf("ARLEN %0d, expected 31 for a whole block", read.len));
      if (read.addr[7:0] != 0)
        tb_fail($sformatf("ARADDR 0x%08h is not on a 256-byte block", read.addr));
      if (int'(read.addr[11:0]) + 8 * (int'(read.len) + 1) > 4096)
        tb_fail($sformatf("burst at 0x%08h, ARLEN %0d crosses 4 KiB", read.addr, read.len));
      if (r_pending.size() >= COLD_MAX_READS)
        tb_fail($sformatf(
                "AR at 0x%08h with %0d read bursts outstanding, at most %0d",
                read.addr,
                r_pending.size(),
                COLD_MAX_READS
                ));
      read.in_ring = read.addr >= tracker.ring_base && read.addr < ring_end;
      if (!read.in_ring)
        tb_fail($sformatf(
                "ARADDR 0x%08h outside the ring 0x%08h to 0x%08h",
                read.addr,
                tracker.ring_base,
                ring_end
                ));
      else begin
        read.block = (read.addr - tracker.ring_base) / COLD_BLOCK_BYTES;
        follow_fetch(read);
      end

      // injection: rules first, then the random rates
      foreach (rules[i])
      if (rules[i].matches_read(read)) begin
        rules[i].hits++;
        read.resp = rules[i].resp;
        read.error_beat = rules[i].beat;
        read.corrupt = rules[i].corrupt;
        read.corrupt_beat = rules[i].corrupt_beat;
        read.corrupt_mask = rules[i].corrupt_mask;
        break;
      end
      if (!read.failed()) begin
        int unsigned draw = $urandom_range(999);
        if (draw < read_slverr_per_mille) read.resp = RESP_SLVERR;
        else if (draw < read_slverr_per_mille + read_decerr_per_mille) read.resp = RESP_DECERR;
        else if (draw < read_slverr_per_mille + read_decerr_per_mille + corrupt_per_mille) begin
          // One flip in three on a frame's first block lands in the header, which is three
          // beats of 32
          bit first = read.attempt != null && read.block == read.attempt.start_block;
          read.corrupt = 1;
          read.corrupt_beat = first && $urandom_range(2) == 0 ? $urandom_range(0, 2) :
              $urandom_range(0, 31);
          read.corrupt_mask = 64'h1 << $urandom_range(63);
        end
      end
      if (read.failed()) read_faults++;
      if (read.attempt != null && read.resp != RESP_OKAY) read.attempt.fetch_error = 1;

      read.due = tb_cycle + draw_latency(read_latency, read_latency_max);
      r_pending.push_back(read);
      read_log.push_back(read);
      if (r_pending.size() > max_reads_outstanding) max_reads_outstanding = r_pending.size();
      reads++;
      ar_wait = ar_delay_max == 0 ? 0 : $urandom_range(ar_delay_max);
    endfunction

    // A fetch reads every block of one migrated frame in block order. A frame that left the
    // table may have its prefetch cut short, and a fetch that met an error response may stop.
    function void follow_fetch(kz_cold_read read);
      kz_cold_attempt attempt = tracker.owner(read.block);
      int unsigned offset;
      // a prefetch that goes on after its frame was evicted reads blocks that a later frame owns
      foreach (tracker.completed[i]) begin
        kz_cold_attempt other = tracker.completed[i];
        if ((other.evicted || other.retired) && other.fetch_next != 0 &&
            tb_cycle - other.fetch_cycle < 2000 &&
            read.block == other.start_block + other.fetch_next)
          attempt = other;
      end
      read.attempt = attempt;
      if (attempt == null) begin
        tb_fail($sformatf(
                "AR to block %0d (0x%08h), which holds no migrated frame", read.block, read.addr));
        return;
      end
      // A fetch may start again at the first block: a demand miss of another frame drops a
      // prefetch after any of its bursts.
      offset = read.block - attempt.start_block;
      if (offset != attempt.fetch_next && !attempt.evicted && !attempt.retired && offset != 0)
        tb_fail($sformatf(
                "%s: AR to its block %0d while block %0d of its fetch is due",
                attempt.name(),
                read.block,
                attempt.start_block + attempt.fetch_next
                ));
      if (offset == 0) begin
        attempt.fetches++;
        attempt.fetch_error = 0;
      end
      attempt.fetch_next = offset + 1 == attempt.pages ? 0 : offset + 1;
      attempt.fetch_cycle = tb_cycle;
    endfunction

    // PREDICTION OF A FETCH
    // Why a fetch of the frame in blocks block .. block + pages - 1 would fail now, or "" when it
    // passes every check: a read rule that fails each burst of one of its blocks, then the
    // header against the entry and the CRC of the stored image.
    function string fetch_fault(int unsigned block, int unsigned pages, bit [5:0] stream,
                                bit [13:0] seq, int unsigned raw_len);
      byte unsigned image[$];
      read_image(block, COLD_BLOCK_BYTES * pages, image);
      for (int unsigned i = 0; i < pages; i++)
      foreach (rules[r]) begin
        kz_cold_rule rule = rules[r];
        if (!rule.holds_block(block_address(block + i))) continue;
        if (rule.resp != RESP_OKAY) return $sformatf("read error on block %0d", block + i);
        if (rule.corrupt)
          for (int lane = 0; lane < 8; lane++)
          image[COLD_BLOCK_BYTES*i+8*rule.corrupt_beat+lane] ^= rule.corrupt_mask[8*lane+:8];
        break;
      end
      return image_fault(image, pages, stream, seq, raw_len);
    endfunction

    // The header and CRC checks of a fetch on the image it brought in
    function string image_fault(const ref byte unsigned image[$], input int unsigned pages,
                                input bit [5:0] stream, input bit [13:0] seq,
                                input int unsigned raw_len);
      byte unsigned payload[$];
      int unsigned payload_len;
      bit [31:0] crc;
      if ({image[1], image[0]} != MODEL_MAGIC) return "magic";
      if (image[2][5:0] != stream) return "stream";
      if ({image[5][5:0], image[4]} != seq || image[5][7:6] != 0) return "sequence";
      if (32'({image[7], image[6]}) != raw_len) return "raw length";
      payload_len = 32'({image[17], image[16]});
      if (ceil_div(MODEL_HEADER_BYTES + payload_len, COLD_BLOCK_BYTES) != pages)
        return "payload length against the block count";
      if ({image[19], image[18]} != kz_crc::header16(image, MODEL_HEADER_CHECKED))
        return "header check";
      if (image[3][7:2] != 0) return "byte 3 bits 7:2";
      if (image[3][1:0] == 2'd3) return "window code 3";
      if (!image[2][7] && {image[15], image[14], image[13], image[12]} != 0)
        return "starting delta in a RAW or LZSS frame";
      for (int unsigned i = 0; i < payload_len; i++)
      payload.push_back(image[MODEL_HEADER_BYTES+i]);
      crc = kz_crc::zlib(payload);
      if (crc != {image[23], image[22], image[21], image[20]}) return "CRC";
      return "";
    endfunction

    // The last block of a fetch has arrived: its outcome for the cover point, from the bursts
    // of this fetch and the image they carried
    function void fetch_ended(kz_cold_read last);
      kz_cold_attempt attempt = last.attempt;
      kz_fetch_outcome_e outcome = FETCH_GOOD;
      byte unsigned image[$];
      int first = -1;
      for (int i = read_log.size() - 1; i >= 0; i--)
      if (read_log[i].attempt == attempt && read_log[i].block == attempt.start_block) begin
        first = i;
        break;
      end
      if (first < 0 || attempt.image.size() < MODEL_HEADER_BYTES) return;
      read_image(attempt.start_block, COLD_BLOCK_BYTES * attempt.pages, image);
      for (int i = first; i < read_log.size(); i++) begin
        kz_cold_read read = read_log[i];
        if (read.attempt != attempt) continue;
        if (read.resp == RESP_SLVERR) outcome = FETCH_SLVERR;
        else if (read.resp == RESP_DECERR && outcome != FETCH_SLVERR) outcome = FETCH_DECERR;
        if (read.corrupt)
          for (int lane = 0; lane < 8; lane++)
          image[COLD_BLOCK_BYTES*(read.block-attempt.start_block)+8*read.corrupt_beat+lane] ^=
              read.corrupt_mask[8*lane+:8];
      end
      if (outcome == FETCH_GOOD) begin
        string fault = image_fault(image, attempt.pages, attempt.stream, attempt.seq,
                                   32'({attempt.image[7], attempt.image[6]}));
        if (fault == "CRC") outcome = FETCH_CRC;
        else if (fault != "") outcome = FETCH_HEADER;
      end
      fetch_outcomes[outcome]++;
      cold_fetch.sample(outcome);
      tb_cov.fetch_ended(outcome, attempt.stream, attempt.seq);
    endfunction

    // A frame that a prefetch brought in, read without a fetch of its own
    function void prefetch_used();
      fetch_outcomes[FETCH_PREFETCH_USED]++;
      cold_fetch.sample(FETCH_PREFETCH_USED);
      tb_cov.prefetch(1);
    endfunction

    function string outcome_summary();
      return $sformatf("good %0d, CRC %0d, header %0d, SLVERR %0d, DECERR %0d, prefetch used %0d",
                       fetch_outcomes[FETCH_GOOD], fetch_outcomes[FETCH_CRC],
                       fetch_outcomes[FETCH_HEADER], fetch_outcomes[FETCH_SLVERR],
                       fetch_outcomes[FETCH_DECERR], fetch_outcomes[FETCH_PREFETCH_USED]);
    endfunction

    // A read burst that breaks a fetch of its frame: an error response, or a flipped bit inside
    // the frame's image
    function bit spoils_fetch(kz_cold_read read);
      int unsigned offset;
      if (read.attempt == null) return 0;
      if (read.resp != RESP_OKAY) return 1;
      if (!read.corrupt) return 0;
      offset = COLD_BLOCK_BYTES * (read.block - read.attempt.start_block) + 8 * read.corrupt_beat;
      for (int lane = 0; lane < 8; lane++)
      if (read.corrupt_mask[8*lane+:8] != 0 && offset + lane < read.attempt.frame_bytes) return 1;
      return 0;
    endfunction

    // Outcome of the latest fetch of a frame that started in [from_cycle, until_cycle) and had
    // its first block back by then: -1 when there was none, 1 when one of its bursts broke it,
    // else 0. The fetch of the next burst can start a few cycles before this burst's first beat
    // leaves the port, and it cannot have answered this burst.
    function int last_fetch_fault(kz_cold_attempt attempt, longint unsigned from_cycle,
                                  longint unsigned until_cycle);
      int start = -1;
      int fault = 0;
      for (int i = read_log.size() - 1; i >= 0; i--)
      if (read_log[i].attempt == attempt && read_log[i].block == attempt.start_block &&
          read_log[i].ar_cycle >= from_cycle && read_log[i].ar_cycle < until_cycle &&
          read_log[i].last_cycle != 0 && read_log[i].last_cycle < until_cycle) begin
        start = i;
        break;
      end
      if (start < 0) return -1;
      for (int i = start, seen = 0; i < read_log.size() && seen < int'(attempt.pages); i++)
      if (read_log[i].attempt == attempt) begin
        fault |= spoils_fetch(read_log[i]);
        seen++;
      end
      return fault;
    endfunction

    // AR bursts to the first block of a frame from a cycle on
    function int unsigned fetches_since(kz_cold_attempt attempt, longint unsigned from);
      int unsigned count = 0;
      for (int i = read_log.size() - 1; i >= 0 && read_log[i].ar_cycle >= from; i--)
      if (read_log[i].attempt == attempt && read_log[i].block == attempt.start_block) count++;
      return count;
    endfunction

    function int unsigned reads_since(longint unsigned from);
      int unsigned count = 0;
      for (int i = read_log.size() - 1; i >= 0 && read_log[i].ar_cycle >= from; i--) count++;
      return count;
    endfunction

    function bit read_idle();
      return r_pending.size() == 0 && !ar_hold && vif.cb.arvalid !== 1'b1;
    endfunction

    // The first `bytes` bytes from block `block` as they are stored now
    function void read_image(input int unsigned block, input int unsigned bytes,
                        output byte unsigned data[$]);
      bit [31:0] base = block_address(block);
      data.delete();
      for (int i = 0; i < bytes; i++)
      data.push_back(memory.exists(base + i) ? memory[base+i] : 8'h00);
    endfunction

    function bit idle();
      return in_flight == 0 && aw_pending.size() == 0 && w_done.size() == 0 &&
          w_open.data.size() == 0 && b_pending.size() == 0;
    endfunction
  endclass
