module tb;
  import kz_pkg::*;
  import kz_model_pkg::kz_crc;

  // One byte a call, because Verilator passes no dynamic array to an open
  // array argument.
  import "DPI-C" function int unsigned kz_zlib_crc32_byte(
    input int unsigned  crc,
    input byte unsigned data
  );

  localparam longint unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned REQUEST_LIMIT = 20_000;  // cycles a request may wait for its answer
  localparam int unsigned STREAMS_USED = 6;
  localparam int unsigned BURSTS_OUTSTANDING = 4;
  localparam int unsigned PAYLOAD_MAX = 20 * PAGE_BYTES - HDR_BYTES;

  // ==========================================================================
  // CLOCK AND RESET
  // ==========================================================================
  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // DEVICE UNDER TEST
  // ==========================================================================
  kz_cfg_t                       cfg;
  kz_tier_evt_t                  evt;
  logic                          req_valid;
  kz_stage_req_t                 req;
  logic                          req_ready;
  logic                          rsp_valid;
  logic                          rsp_error;
  logic                          rsp_buf;
  logic           [         1:0] hold;
  logic                          rd_valid;
  kz_stage_rd_t                  rd;
  logic                          rdata_valid;
  logic           [  WORD_W-1:0] rdata;
  logic                          lookup_valid;
  kz_frame_idx_t                 lookup_idx;
  logic                          lookup_ready;
  logic                          lookup_rsp_valid;
  kz_tier_entry_t                lookup_rsp;
  logic           [  M_ID_W-1:0] arid;
  logic           [M_ADDR_W-1:0] araddr;
  logic           [         7:0] arlen;
  logic           [         2:0] arsize;
  logic           [         1:0] arburst;
  logic                          arvalid;
  logic                          arready;
  logic           [  M_ID_W-1:0] rid;
  logic           [M_DATA_W-1:0] rdata_m;
  logic           [         1:0] rresp;
  logic                          rlast;
  logic                          rvalid;
  logic                          rready;
  logic                          idle;
  kz_count_t                     count;
  kz_irq_t                       irq;

  kz_cold_fetch u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .cfg_i                (cfg),
      .tier_evt_i           (evt),
      .stage_req_valid_i    (req_valid),
      .stage_req_i          (req),
      .stage_req_ready_o    (req_ready),
      .stage_rsp_valid_o    (rsp_valid),
      .stage_rsp_error_o    (rsp_error),
      .stage_rsp_buf_o      (rsp_buf),
      .stage_hold_i         (hold),
      .stage_rd_valid_i     (rd_valid),
      .stage_rd_i           (rd),
      .stage_rdata_valid_o  (rdata_valid),
      .stage_rdata_o        (rdata),
      .pf_lookup_valid_o    (lookup_valid),
      .pf_lookup_idx_o      (lookup_idx),
      .pf_lookup_ready_i    (lookup_ready),
      .pf_lookup_rsp_valid_i(lookup_rsp_valid),
      .pf_lookup_rsp_i      (lookup_rsp),
      .m_axi_arid_o         (arid),
      .m_axi_araddr_o       (araddr),
      .m_axi_arlen_o        (arlen),
      .m_axi_arsize_o       (arsize),
      .m_axi_arburst_o      (arburst),
      .m_axi_arvalid_o      (arvalid),
      .m_axi_arready_i      (arready),
      .m_axi_rid_i          (rid),
      .m_axi_rdata_i        (rdata_m),
      .m_axi_rresp_i        (rresp),
      .m_axi_rlast_i        (rlast),
      .m_axi_rvalid_i       (rvalid),
      .m_axi_rready_o       (rready),
      .power_idle_o         (idle),
      .count_o              (count),
      .irq_o                (irq)
  );

  // ==========================================================================
  // CHECK HELPERS
  // ==========================================================================
  int unsigned errors;
  int unsigned checks;

  function automatic void expect_true(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("tb: %s", message);
    end
  endfunction

  // ==========================================================================
  // FRAMES
  // ==========================================================================
  typedef enum int {
    FAULT_NONE,
    FAULT_MAGIC,
    FAULT_STREAM,
    FAULT_SEQ,
    FAULT_RAW_LEN,
    FAULT_PAGES,
    FAULT_PAYLOAD,
    FAULT_CRC,
    FAULT_CHECK,  // a header bit that only the header check covers
    FAULT_WINDOW_PAD,
    FAULT_SEQ_PAD,
    FAULT_DELTA,  // starting delta in a RAW or LZSS frame
    FAULT_WINDOW_3
  } fault_e;

  localparam fault_e FAULT_LAST = FAULT_WINDOW_3;
  localparam int unsigned CHECKED_BYTES = 18;  // header bytes under the header check

  task automatic check_header_reference();
    byte unsigned text[$];
    string        digits;
    logic  [15:0] check;
    digits = "123456789";
    for (int index = 0; index < digits.len(); index++) text.push_back(digits[index]);
    check = kz_crc::header16(text, text.size());
    expect_true(check == 16'h29B1, $sformatf("CRC-16 of the check string is %04h, not 29B1", check));
  endtask

  function automatic void seal_header(ref byte unsigned image[]);
    logic [15:0] check;
    check = kz_crc::header16(image, CHECKED_BYTES);
    image[18] = check[7:0];
    image[19] = check[15:8];
  endfunction

  class frame_c;
    int unsigned                id;
    kz_frame_idx_t              idx;
    logic           [SEQ_W-1:0] seq;
    kz_tier_entry_t             entry;
    fault_e                     fault;
    int unsigned                payload_len;
    byte unsigned               image                                          [];
    int unsigned                fetches;  // fetches whose bursts all returned
    bit                         last_tainted;  // outcome of the latest of them
    int unsigned                fetch_starts;  // first bursts seen

    function int unsigned image_words();
      return (image.size() + WORD_BYTES - 1) / WORD_BYTES;
    endfunction
  endclass

  int unsigned next_id;
  int unsigned next_block;

  // cold memory, one 64-bit word per key (byte address / 8)
  logic [63:0] memory[int unsigned];
  frame_c block_owner[int unsigned];  // block counted from the cold base, first block of a frame

  function automatic logic [63:0] junk_word(input int unsigned word_addr);
    return {word_addr ^ 32'hA5C3_0F1E, ~word_addr};
  endfunction

  function automatic logic [63:0] memory_word(input int unsigned word_addr);
    return memory.exists(word_addr) ? memory[word_addr] : junk_word(word_addr);
  endfunction

  function automatic int unsigned block_word(input int unsigned block);
    return ((cfg.cold_base + block) & 24'hFF_FFFF) * PAGE_WORDS;
  endfunction

  // Builds a frame image with its CRC from zlib, for the cold memory at
  // block.
  function automatic frame_c make_frame(input kz_frame_idx_t idx, input logic [SEQ_W-1:0] seq,
                                        input int unsigned block, input fault_e fault,
                                        input int unsigned pages_wanted = 0);
    frame_c              frame;
    byte unsigned        payload [];
    int unsigned         crc;
    int unsigned         pages;
    int unsigned         bytes;
    logic         [15:0] raw_len;

    frame = new();
    frame.id = next_id++;
    frame.idx = idx;
    frame.seq = seq;
    frame.fault = fault;
    case ($urandom_range(
        0, 3
    ))
      0: frame.payload_len = $urandom_range(0, 20);
      1: frame.payload_len = $urandom_range(0, 600);
      2: frame.payload_len = $urandom_range(0, 4500);
      default: frame.payload_len = $urandom_range(4000, PAYLOAD_MAX);
    endcase
    if (pages_wanted != 0) begin
      frame.payload_len = $urandom_range(
          pages_wanted == 1 ? 0 : (pages_wanted - 1) * PAGE_BYTES - HDR_BYTES + 1,
          pages_wanted * PAGE_BYTES - HDR_BYTES
      );
    end
    payload = new[frame.payload_len];
    foreach (payload[i]) payload[i] = byte'($urandom);
    crc = 0;
    foreach (payload[i]) crc = kz_zlib_crc32_byte(crc, payload[i]);
    raw_len = 16'($urandom_range(1, FRAME_LIMIT_MAX));

    bytes = HDR_BYTES + frame.payload_len;
    pages = (bytes + PAGE_BYTES - 1) / PAGE_BYTES;
    frame.image = new[bytes];
    frame.image[0] = HDR_MAGIC[7:0];
    frame.image[1] = HDR_MAGIC[15:8];
    frame.image[2] = {2'($urandom), idx[FRAME_IDX_W-1-:STREAM_W]};
    frame.image[3] = 8'($urandom_range(0, 2));
    frame.image[4] = seq[7:0];
    frame.image[5] = {2'b00, seq[SEQ_W-1:8]};
    frame.image[6] = raw_len[7:0];
    frame.image[7] = raw_len[15:8];
    for (int i = 8; i < 12; i++) frame.image[i] = byte'($urandom);
    for (int i = 12; i < 16; i++) frame.image[i] = frame.image[2][7] ? byte'($urandom) : 8'h00;
    frame.image[16] = frame.payload_len[7:0];
    frame.image[17] = frame.payload_len[15:8];
    seal_header(frame.image);
    for (int i = 0; i < 4; i++) frame.image[20+i] = crc[8*i+:8];
    foreach (payload[i]) frame.image[HDR_BYTES+i] = payload[i];

    frame.entry = '0;
    frame.entry.state = TIER_COLD;
    frame.entry.seq = seq;
    frame.entry.raw_len = RAW_LEN_W'(raw_len);
    frame.entry.pages = FRAME_PAGES_W'(pages);
    frame.entry.loc = COLD_BLOCK_W'(block);

    // one fault of the image or the entry, or none
    case (fault)
      FAULT_MAGIC: frame.image[$urandom_range(0, 1)] ^= 8'(1 << $urandom_range(0, 7));
      FAULT_STREAM: frame.image[2] ^= 8'(1 << $urandom_range(0, 5));
      FAULT_SEQ: frame.image[4+$urandom_range(0, 1)] ^= 8'(1 << $urandom_range(0, 5));
      FAULT_RAW_LEN: frame.image[6+$urandom_range(0, 1)] ^= 8'(1 << $urandom_range(0, 7));
      FAULT_PAGES:
      frame.entry.pages =
          FRAME_PAGES_W'((pages > 1 && $urandom_range(0, 1)) ? pages - 1 : pages + 1);
      FAULT_PAYLOAD: begin
        if (frame.payload_len == 0) begin
          frame.image[20] ^= 8'h01;
        end else begin
          frame.image[HDR_BYTES+$urandom_range(0, frame.payload_len-1)] ^=
              8'(1 << $urandom_range(0, 7));
        end
      end
      FAULT_CRC: frame.image[20+$urandom_range(0, 3)] ^= 8'(1 << $urandom_range(0, 7));
      FAULT_CHECK: begin
        int unsigned byte_index;
        case ($urandom_range(0, 3))
          0: byte_index = $urandom_range(8, 11);
          1: byte_index = $urandom_range(18, 19);
          2: byte_index = frame.image[2][7] ? $urandom_range(12, 15) : $urandom_range(8, 11);
          default: byte_index = 2;
        endcase
        // a mode bit flip keeps the mode class, so that only the check sees it
        frame.image[byte_index] ^= 8'(1 << (byte_index == 2 ? 6 : $urandom_range(0, 7)));
      end
      FAULT_WINDOW_PAD: begin
        frame.image[3] ^= 8'(1 << $urandom_range(2, 7));
        seal_header(frame.image);
      end
      FAULT_SEQ_PAD: begin
        frame.image[5] ^= 8'(1 << $urandom_range(6, 7));
        seal_header(frame.image);
      end
      FAULT_DELTA: begin
        frame.image[2][7] = 1'b0;
        for (int i = 12; i < 16; i++) frame.image[i] = 8'h00;
        frame.image[12+$urandom_range(0, 3)] = 8'(1 << $urandom_range(0, 7));
        seal_header(frame.image);
      end
      FAULT_WINDOW_3: begin
        frame.image[3][1:0] = 2'd3;
        seal_header(frame.image);
      end
      default: ;
    endcase

    return frame;
  endfunction

  // Writes the image into the cold memory, then other bytes up to the end of
  // every block that the entry names.
  function automatic void place_frame(input frame_c frame);
    int unsigned block;
    block = frame.entry.loc;
    for (int unsigned word = 0; word < frame.entry.pages * PAGE_WORDS; word++) begin
      logic [63:0] value;
      value = {$urandom, $urandom};
      for (int unsigned lane = 0; lane < WORD_BYTES; lane++) begin
        if (word * WORD_BYTES + lane < frame.image.size())
          value[8*lane+:8] = frame.image[word*WORD_BYTES+lane];
      end
      memory[block_word(block)+word] = value;
    end
    block_owner[block] = frame;
  endfunction

  function automatic int unsigned alloc_blocks(input int unsigned pages);
    int unsigned block;
    block = next_block;
    next_block += pages + 1 + $urandom_range(0, 2);
    return block;
  endfunction

  function automatic fault_e draw_fault(input int unsigned bad_percent);
    if ($urandom_range(0, 99) >= bad_percent) return FAULT_NONE;
    return fault_e'($urandom_range(int'(FAULT_MAGIC), int'(FAULT_LAST)));
  endfunction

  // ==========================================================================
  // TIER TABLE MODEL
  // ==========================================================================
  kz_tier_entry_t table_entry    [FRAMES];
  frame_c         table_frame    [FRAMES];
  int unsigned    pin_count      [FRAMES];  // open request or held buffer of the frame
  int unsigned    lookup_percent;
  int unsigned    event_percent;
  int unsigned    events_sent;
  longint unsigned evt_cycle[kz_frame_idx_t];  // latest event of each index

  // Table changes take a cycle in which no lookup is granted, and their event
  // follows a cycle later, as in the tier table.
  typedef struct {
    kz_frame_idx_t  idx;
    kz_tier_entry_t entry;
    frame_c         frame;
    kz_tier_evt_e   kind;
    bit             has_event;
    bit             place;      // write the frame into its blocks now
  } table_change_t;

  table_change_t change_queue[$];
  logic          grant_q;
  kz_frame_idx_t grant_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt              <= '0;
      lookup_ready     <= 1'b0;
      lookup_rsp_valid <= 1'b0;
      lookup_rsp       <= '0;
    end else begin
      evt              <= '0;
      lookup_rsp_valid <= 1'b0;
      lookup_ready     <= 1'b0;
      if (lookup_valid && lookup_ready) begin
        lookup_rsp_valid <= 1'b1;
        lookup_rsp       <= table_entry[lookup_idx];
      end else if (change_queue.size() != 0 && $urandom_range(0, 1)) begin
        table_change_t change;
        change = change_queue.pop_front();
        table_entry[change.idx] = change.entry;
        table_frame[change.idx] = change.frame;
        if (change.place) place_frame(change.frame);
        if (change.has_event) begin
          evt.valid <= 1'b1;
          evt.kind  <= change.kind;
          evt.idx   <= change.idx;
          evt_cycle[change.idx] = cycle;
          events_sent++;
        end
      end else begin
        lookup_ready <= $urandom_range(0, 99) < lookup_percent;
      end
    end
  end

  // ==========================================================================
  // COLD MEMORY MODEL
  // ==========================================================================
  // Fetches are tracked from the addresses. The first burst of a fetch must
  // be a frame's first block, and the others follow it.
  class fetch_c;
    frame_c      frame;
    bit          demand;  // its frame's request was open at its first burst
    longint unsigned answer_cycle;  // latest answer before its first burst
    int unsigned bursts;
    bit          tainted;
    bit          slverr;
    bit          decerr;
    bit          flipped;
  endclass

  typedef struct {
    int unsigned word_addr;
    fetch_c      fetch;
    bit          last_of_fetch;
    int          error_beat;
    logic [1:0]  error_code;
    int          flip_beat;
    int          flip_bit;
    int unsigned beats;
    longint unsigned due;  // first beat not before this cycle
  } burst_t;

  burst_t      burst_queue         [$];
  fetch_c      issue_fetch;
  int unsigned issue_left;
  int unsigned issue_next_block;
  fetch_c      last_completed;
  int unsigned ar_percent;
  int unsigned r_gap_percent;
  int unsigned latency_max;
  int unsigned read_latency;  // from the AR handshake to the first beat, at least
  int unsigned resp_error_permille;
  int unsigned flip_permille;
  int unsigned bursts_seen;
  int unsigned fetches_seen;
  int unsigned tainted_fetches;
  int unsigned cut_fetches;
  frame_c      demand_frame;  // frame of the open stage request
  frame_c      length_frame;  // frame whose next fetch gets a first burst of length_beats
  int unsigned length_beats;
  longint unsigned last_answer_cycle;

  // Picks a bit whose flip the checks must see: any header bit or a payload
  // bit.
  function automatic void draw_flip(input frame_c frame, input int unsigned block_in_frame,
                                    output int beat, output int bit_index);
    int unsigned first;
    int unsigned last;
    int unsigned byte_index;
    first = block_in_frame * PAGE_BYTES;
    last  = first + PAGE_BYTES;
    if (last > frame.image.size()) last = frame.image.size();
    if (first < HDR_BYTES) first = HDR_BYTES;
    if (first < last && $urandom_range(0, 3) != 0) begin
      byte_index = $urandom_range(first, last - 1) - block_in_frame * PAGE_BYTES;
    end else if (block_in_frame == 0) begin
      byte_index = $urandom_range(0, HDR_BYTES - 1);
    end else begin
      beat = -1;
      bit_index = 0;
      return;
    end
    beat = byte_index / WORD_BYTES;
    bit_index = 8 * (byte_index % WORD_BYTES) + $urandom_range(0, 7);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // The cold memory and its interconnect are reset with the block.
      arready <= 1'b0;
      burst_queue.delete();
      issue_left = 0;
    end else begin
      if (arvalid && arready) begin
        burst_t      burst;
        int unsigned block;
        block = ((araddr >> 8) - cfg.cold_base) & 24'hFF_FFFF;
        bursts_seen++;

        // Only a prefetch may stop short, and only for a demand of another
        // frame, or of its own frame when a tier event of its index since the
        // answer that started it has made its result void.
        if (issue_left != 0 && block != issue_next_block && block_owner.exists(block)) begin
          bit voided;
          voided = issue_fetch.frame != null && evt_cycle.exists(issue_fetch.frame.idx)
                && evt_cycle[issue_fetch.frame.idx] >= issue_fetch.answer_cycle;
          expect_true((voided || (!issue_fetch.demand && issue_fetch.frame != demand_frame))
                      && demand_frame != null && block_owner[block] == demand_frame,
                      $sformatf("fetch of frame %0d (demand %0d) stopped after %0d bursts for block %0d of frame %0d, open request of frame %0d",
                                issue_fetch.frame == null ? -1 : int'(issue_fetch.frame.id),
                                issue_fetch.demand, issue_fetch.bursts, block,
                                block_owner[block].id,
                                demand_frame == null ? -1 : int'(demand_frame.id)));
          cut_fetches++;
          issue_left = 0;
        end

        if (issue_left == 0) begin
          issue_fetch = new();
          if (!block_owner.exists(block)) begin
            expect_true(0, $sformatf("read burst at block %0d, which starts no frame", block));
            issue_fetch.frame = null;
            issue_left = 1;
          end else begin
            issue_fetch.frame = block_owner[block];
            issue_fetch.frame.fetch_starts++;
            issue_fetch.demand = issue_fetch.frame == demand_frame;
            issue_fetch.answer_cycle = last_answer_cycle;
            issue_left = issue_fetch.frame.entry.pages;
          end
          issue_next_block = block;
          fetches_seen++;
        end
        expect_true(block == issue_next_block, $sformatf(
                    "read burst at block %0d, expected %0d", block, issue_next_block));

        // At most four bursts are in flight, and a prefetch that no demand
        // waits for has one at most.
        expect_true(burst_queue.size() < BURSTS_OUTSTANDING, $sformatf(
                    "read burst issued with %0d in flight", burst_queue.size()));
        if (issue_fetch.frame != demand_frame) begin
          foreach (burst_queue[i]) begin
            expect_true(burst_queue[i].fetch != issue_fetch, $sformatf(
                        "prefetch of frame %0d issues a burst with another in flight",
                        issue_fetch.frame == null ? -1 : int'(issue_fetch.frame.id)));
          end
        end
        issue_fetch.bursts++;
        burst.due = cycle + read_latency;
        burst.word_addr = araddr >> 3;
        burst.fetch = issue_fetch;
        burst.last_of_fetch = issue_left == 1;
        burst.error_beat = -1;
        burst.error_code = AXI_RESP_OKAY;
        burst.flip_beat = -1;
        burst.flip_bit = 0;
        burst.beats = PAGE_WORDS;
        if (length_frame != null && issue_fetch.frame == length_frame && issue_fetch.bursts == 1) begin
          burst.beats = length_beats;
          issue_fetch.tainted = 1'b1;
          length_frame = null;
        end
        if ($urandom_range(0, 999) < resp_error_permille) begin
          burst.error_beat = $urandom_range(0, PAGE_WORDS - 1);
          burst.error_code = $urandom_range(0, 1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
          issue_fetch.tainted = 1'b1;
          if (burst.error_code == AXI_RESP_SLVERR) issue_fetch.slverr = 1'b1;
          else issue_fetch.decerr = 1'b1;
        end
        if (issue_fetch.frame != null && $urandom_range(0, 999) < flip_permille) begin
          draw_flip(issue_fetch.frame, block - issue_fetch.frame.entry.loc, burst.flip_beat,
                    burst.flip_bit);
          if (burst.flip_beat >= 0) begin
            issue_fetch.tainted = 1'b1;
            issue_fetch.flipped = 1'b1;
          end
        end
        burst_queue.push_back(burst);
        issue_left--;
        issue_next_block = block + 1;
      end
      arready <= $urandom_range(0, 99) < ar_percent;
    end
  end

  // read data, in burst order, with a random first latency and gaps
  int unsigned r_beat;
  int unsigned r_wait;
  bit          r_started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid  <= 1'b0;
      rdata_m <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
      rid     <= '0;
      r_beat    = 0;
      r_started = 0;
    end else begin
      if (rvalid && rready) begin
        if (rlast) begin
          burst_t done;
          done = burst_queue.pop_front();
          if (done.last_of_fetch) begin
            last_completed = done.fetch;
            if (done.fetch.frame != null) begin
              done.fetch.frame.fetches++;
              done.fetch.frame.last_tainted = done.fetch.tainted;
            end
            if (done.fetch.tainted) tainted_fetches++;
          end
          r_beat    = 0;
          r_started = 0;
        end else begin
          r_beat++;
        end
      end
      rvalid <= 1'b0;
      rlast  <= 1'b0;
      if (burst_queue.size() != 0) begin
        if (!r_started) begin
          r_started = 1;
          r_wait = $urandom_range(0, 3) == 0 ? $urandom_range(0, latency_max) : 0;
        end
        if (r_wait != 0) begin
          r_wait--;
        end else if (burst_queue[0].due <= cycle && $urandom_range(0, 99) >= r_gap_percent) begin
          burst_t        head;
          logic   [63:0] value;
          head  = burst_queue[0];
          value = memory_word(head.word_addr + r_beat);
          if (int'(r_beat) == head.flip_beat) value[head.flip_bit] = !value[head.flip_bit];
          rvalid  <= 1'b1;
          rdata_m <= value;
          rresp   <= (int'(r_beat) == head.error_beat) ? head.error_code : AXI_RESP_OKAY;
          rlast   <= r_beat == head.beats - 1;
        end
      end
    end
  end

  // ==========================================================================
  // STAGING READER (the decompressor's part)
  // ==========================================================================
  typedef struct {
    logic [63:0] value;
    logic [63:0] mask;
    int unsigned word;
  } expect_word_t;

  expect_word_t read_queue[$];
  int unsigned words_checked;

  always @(posedge clk) begin
    if (rst_n && rdata_valid) begin
      expect_word_t want;
      if (read_queue.size() == 0) begin
        expect_true(0, "staging data without a read");
      end else begin
        want = read_queue.pop_front();
        words_checked++;
        expect_true((rdata & want.mask) == (want.value & want.mask), $sformatf(
                    "staged word %0d is %016h, expected %016h (mask %016h)",
                    want.word,
                    rdata,
                    want.value,
                    want.mask
                    ));
      end
    end
  end

  // Reads every word of the frame image from the buffer, with gaps.
  task automatic read_buffer(input frame_c frame, input logic buf_sel);
    for (int unsigned word = 0; word < frame.image_words(); word++) begin
      expect_word_t want;
      want.value = '0;
      want.mask  = '0;
      want.word  = word;
      for (int unsigned lane = 0; lane < WORD_BYTES; lane++) begin
        if (word * WORD_BYTES + lane < frame.image.size()) begin
          want.value[8*lane+:8] = frame.image[word*WORD_BYTES+lane];
          want.mask[8*lane+:8]  = 8'hFF;
        end
      end
      // One assignment of the valid per cycle, so that no simulator has to
      // order two of them in one time step.
      while ($urandom_range(
          0, 3
      ) == 0) begin
        rd_valid <= 1'b0;
        @(posedge clk);
      end
      read_queue.push_back(want);
      rd_valid <= 1'b1;
      rd.buf_sel <= buf_sel;
      rd.word <= STAGE_WORD_W'(word);
      @(posedge clk);
    end
    rd_valid <= 1'b0;
    repeat (3) @(posedge clk);
    expect_true(read_queue.size() == 0, "staged reads left without data");
  endtask

  // ==========================================================================
  // REQUESTS
  // ==========================================================================
  int unsigned answers_ok;
  int unsigned answers_error;
  int unsigned crc_counts;
  int unsigned crc_irqs;
  int unsigned fast_answers;
  int unsigned late_releases;
  int unsigned error_causes[int'(FAULT_LAST)+1];  // error answers by frame fault
  int unsigned bus_slverr_errors;  // error answers of good frames by bus fault
  int unsigned bus_decerr_errors;
  int unsigned bus_flip_errors;
  int unsigned resets_done;
  int unsigned stale_repeats;
  logic held_buf;
  bit holding;
  frame_c held_frame;

  always @(posedge clk) begin
    if (rst_n && count.crc_error) crc_counts++;
    if (rst_n && irq.crc_error) crc_irqs++;
  end

  // Sends one request and checks its answer. Returns the answer and the
  // cycles from acceptance to the answer.
  task automatic stage_request(input frame_c frame, output bit ok, output logic buf_sel,
                               output int unsigned latency);
    longint unsigned start;
    pin_count[frame.idx]++;
    req_valid <= 1'b1;
    req.idx   <= frame.idx;
    req.seq   <= frame.seq;
    req.entry <= frame.entry;
    @(posedge clk);
    while (!req_ready) @(posedge clk);
    req_valid <= 1'b0;
    demand_frame = frame;
    start = cycle;
    while (!rsp_valid) begin
      @(posedge clk);
      if (cycle - start > REQUEST_LIMIT)
        $fatal(1, "tb: no answer for frame %0d after %0d cycles", frame.id, REQUEST_LIMIT);
    end
    latency = int'(cycle - start);
    demand_frame = null;
    last_answer_cycle = cycle;
    ok = !rsp_error;
    buf_sel = rsp_buf;
    if (ok) begin
      answers_ok++;
      expect_true(frame.fault == FAULT_NONE, $sformatf(
                  "frame %0d with fault %s answered good", frame.id, frame.fault.name()));
      expect_true(frame.fetches != 0 && !frame.last_tainted, $sformatf(
                  "frame %0d answered good after %0d fetches, the last one tainted %0d",
                  frame.id,
                  frame.fetches,
                  frame.last_tainted
                  ));
    end else begin
      answers_error++;
      if (last_completed != null) begin
        error_causes[int'(frame.fault)]++;
        if (frame.fault == FAULT_NONE && last_completed.slverr) bus_slverr_errors++;
        if (frame.fault == FAULT_NONE && last_completed.decerr) bus_decerr_errors++;
        if (frame.fault == FAULT_NONE && last_completed.flipped) bus_flip_errors++;
      end
      expect_true(
          last_completed != null && last_completed.frame == frame
                  && (frame.fault != FAULT_NONE || last_completed.tainted),
          $sformatf(
          "frame %0d (fault %s) answered error without a failed fetch of it",
          frame.id,
          frame.fault.name()
          ));
    end
    pin_count[frame.idx]--;
  endtask

  // Takes the answered buffer like the decompressor: hold from the next
  // cycle, read the image, drop the hold now or keep it for a repeat.
  task automatic serve(input frame_c frame, input bit keep);
    bit          ok;
    logic        buf_sel;
    int unsigned latency;
    int unsigned starts;
    starts = frame.fetch_starts;

    // The old hold may stay up for a while after the request of another
    // frame, so the unit must leave that buffer alone.
    if (holding && held_frame != frame) begin
      if ($urandom_range(0, 1)) begin
        release_hold();
      end else begin
        logic   old_buf;
        frame_c old_frame;
        old_buf = held_buf;
        old_frame = held_frame;
        holding = 0;
        held_frame = null;
        fork
          begin
            repeat ($urandom_range(1, 80)) @(posedge clk);
            hold[old_buf] <= 1'b0;
            pin_count[old_frame.idx]--;
            late_releases++;
          end
        join_none
      end
    end

    // Table changes queued before the pin land first, as a pin would wait
    // for them in the tier table.
    pin_count[frame.idx]++;
    settle();
    pin_count[frame.idx]--;
    if (table_frame[frame.idx] != frame) return;
    stage_request(frame, ok, buf_sel, latency);
    if (holding && held_frame == frame) begin
      expect_true(ok && buf_sel == held_buf && frame.fetch_starts == starts, $sformatf(
                  "repeat of held frame %0d: answer %0d buffer %0d, %0d new fetches",
                  frame.id,
                  ok,
                  buf_sel,
                  frame.fetch_starts - starts
                  ));
      release_hold();
    end
    if (!ok) return;
    if (latency <= 3) fast_answers++;
    pin_count[frame.idx]++;
    hold[buf_sel] <= 1'b1;
    holding = 1;
    held_buf = buf_sel;
    held_frame = frame;
    @(posedge clk);
    read_buffer(frame, buf_sel);
    if (!keep) release_hold();
  endtask

  task automatic release_hold();
    if (!holding) return;
    hold[held_buf] <= 1'b0;
    pin_count[held_frame.idx]--;
    holding = 0;
    held_frame = null;
    @(posedge clk);
  endtask

  // ==========================================================================
  // STREAMS OF COLD FRAMES
  // ==========================================================================
  logic [SEQ_W-1:0] stream_seq[STREAMS_USED];  // newest sequence of each stream

  // Commits a new frame into the entry after the stream's newest one. The old
  // occupant retires and the new frame is COLD at once in fresh blocks.
  function automatic frame_c advance_stream(
      input int unsigned stream, input int unsigned bad_percent, input fault_e fault = FAULT_NONE,
      input int unsigned pages = 0);
    logic          [SEQ_W-1:0] seq;
    kz_frame_idx_t             idx;
    frame_c                    frame;
    table_change_t             change;
    int unsigned               block;
    seq   = stream_seq[stream] + 1'b1;
    idx   = frame_idx(STREAM_W'(stream), seq);
    block = alloc_blocks(21);
    frame = make_frame(idx, seq, block, fault != FAULT_NONE ? fault : draw_fault(bad_percent), pages);
    place_frame(frame);
    stream_seq[stream] = seq;
    change.idx = idx;
    change.entry = frame.entry;
    change.frame = frame;
    change.kind = TIER_EVT_RETIRE;
    change.has_event = table_entry[idx].state != TIER_EMPTY;
    change.place = 0;
    change_queue.push_back(change);
    return frame;
  endfunction

  function automatic frame_c pick_cold(input int unsigned stream);
    frame_c candidates[$];
    for (int unsigned slot = 0; slot < 16; slot++) begin
      kz_frame_idx_t idx;
      idx = kz_frame_idx_t'(stream * 16 + slot);
      if (table_entry[idx].state == TIER_COLD && table_frame[idx] != null)
        candidates.push_back(table_frame[idx]);
    end
    if (candidates.size() == 0) return null;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  function automatic frame_c next_of(input frame_c frame);
    kz_frame_idx_t idx;
    logic [SEQ_W-1:0] seq;
    seq = frame.seq + 1'b1;
    idx = frame_idx(frame.idx[FRAME_IDX_W-1-:STREAM_W], seq);
    if (table_entry[idx].state == TIER_COLD && table_frame[idx] != null && table_frame[idx].seq == seq)
      return table_frame[idx];
    return null;
  endfunction

  task automatic settle();
    while (change_queue.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // Sequence repeat: the same sequence again with new content, in the same
  // blocks if asked, so that only the retirement tells the two frames apart.
  // Those blocks are rewritten with the table change. A frame in the same
  // blocks keeps the block count, because a prefetch of the old entry may
  // still read them and the bursts are told apart by their blocks only.
  function automatic void queue_repeat(input kz_frame_idx_t idx, input bit same);
    frame_c        frame;
    table_change_t change;
    fault_e        fault;
    fault = draw_fault(10);
    if (same && fault == FAULT_PAGES) fault = FAULT_NONE;
    frame = make_frame(
        idx,
        table_entry[idx].seq,
        same ? int'(table_entry[idx].loc) : alloc_blocks(
            21
        ),
        fault,
        same ? int'(table_entry[idx].pages) : 0
    );
    if (!same) place_frame(frame);
    change.idx = idx;
    change.entry = frame.entry;
    change.frame = frame;
    change.kind = TIER_EVT_RETIRE;
    change.has_event = 1;
    change.place = same;
    change_queue.push_back(change);
  endfunction

  // Random evictions, retirements and sequence repeats of frames nobody pins
  bit events_on;

  initial begin
    events_on = 0;
    forever begin
      @(posedge clk);
      if (events_on && $urandom_range(0, 999) < event_percent) begin
        int unsigned   stream;
        kz_frame_idx_t idx;
        table_change_t change;
        stream = $urandom_range(0, STREAMS_USED - 1);
        idx = kz_frame_idx_t'(stream * 16 + $urandom_range(0, 15));
        if (pin_count[idx] == 0 && table_entry[idx].state == TIER_COLD && change_queue.size() == 0) begin
          case ($urandom_range(
              0, 2
          ))
            0: begin
              change.idx = idx;
              change.entry = '0;
              change.frame = null;
              change.kind = TIER_EVT_EVICT;
              change.has_event = 1;
              change.place = 0;
              change_queue.push_back(change);
            end
            1: begin
              kz_frame_idx_t target;
              target = frame_idx(STREAM_W'(stream), stream_seq[stream] + 1'b1);
              if (pin_count[target] == 0) void'(advance_stream(stream, 10));
            end
            default: queue_repeat(idx, $urandom_range(0, 1));
          endcase
        end
      end
    end
  end

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic reset_all();
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    hold = '0;
    rd_valid = 1'b0;
    rd = '0;
    holding = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic fill_streams(input int unsigned frames, input int unsigned bad_percent);
    for (int unsigned stream = 0; stream < STREAMS_USED; stream++) begin
      repeat (frames) void'(advance_stream(stream, bad_percent));
    end
    settle();
  endtask

  // Sequential reads with the memory quiet: after the first frame, each
  // frame must be staged by the prefetch before its request comes.
  task automatic test_prefetch();
    frame_c frame;
    int unsigned fast_before;
    int unsigned served;
    bit ok;
    logic buf_sel;
    int unsigned latency;
    int unsigned starts;
    fast_before = fast_answers;
    served = 0;
    // oldest of the twelve frames of stream 0
    frame = table_frame[frame_idx(STREAM_W'(0), stream_seq[0]-11)];
    while (frame != null && frame.fault == FAULT_NONE && served < 8) begin
      starts = frame.fetch_starts;
      serve(frame, 0);
      served++;
      if (served > 1) begin
        expect_true(frame.fetch_starts == starts, $sformatf(
                    "prefetch: frame %0d fetched on demand", frame.id));
      end
      repeat (1500) @(posedge clk);
      frame = next_of(frame);
    end
    expect_true(served >= 3, $sformatf("prefetch: only %0d good frames in sequence", served));
    expect_true(fast_answers - fast_before >= served - 1, $sformatf(
                "prefetch: %0d of %0d answers fast", fast_answers - fast_before, served));

    // A request right behind the answer waits for the prefetch, which is the
    // only fetch of that frame.
    frame = null;
    for (int unsigned slot = 0; slot < 16 && frame == null; slot++) begin
      frame_c candidate;
      candidate = table_frame[16+slot];
      if (candidate != null && candidate.fault == FAULT_NONE && next_of(
              candidate
          ) != null && next_of(
              candidate
          ).fault == FAULT_NONE) begin
        frame = candidate;
      end
    end
    if (frame != null) begin
      frame_c next;
      next = next_of(frame);
      stage_request(frame, ok, buf_sel, latency);
      starts = next.fetch_starts;
      stage_request(next, ok, buf_sel, latency);
      expect_true(ok && next.fetch_starts - starts <= 1, $sformatf(
                  "prefetch: frame %0d answer %0d after %0d fetches",
                  next.id,
                  ok,
                  next.fetch_starts - starts
                  ));
    end else begin
      expect_true(0, "prefetch: no pair of good frames in stream 1");
    end
    repeat (800) @(posedge clk);
  endtask

  // The next frame is replaced in its own blocks while its prefetch runs.
  // Its request must then fetch the new content.
  task automatic test_stale_prefetch(input int unsigned rounds);
    resp_error_permille = 0;
    flip_permille = 0;
    fill_streams(16, 0);
    for (int unsigned round = 0; round < rounds; round++) begin
      frame_c      frame;
      frame_c      next;
      bit          ok;
      logic        buf_sel;
      int unsigned latency;
      frame = pick_cold($urandom_range(0, STREAMS_USED - 1));
      if (frame == null || frame.fault != FAULT_NONE) continue;
      next = next_of(frame);
      if (next == null) continue;
      stage_request(frame, ok, buf_sel, latency);
      if (!ok) continue;
      repeat ($urandom_range(2, 40)) @(posedge clk);
      if (pin_count[next.idx] != 0) continue;
      queue_repeat(next.idx, 1);
      stale_repeats++;
      settle();
      next = table_frame[next.idx];
      if (next == null) continue;
      stage_request(next, ok, buf_sel, latency);
      repeat ($urandom_range(0, 200)) @(posedge clk);
    end
    settle();
  endtask

  // One frame of every fault kind, each read twice on a quiet bus: every
  // read answers an error and counts.
  task automatic test_faults();
    for (int kind = int'(FAULT_MAGIC); kind <= int'(FAULT_LAST); kind++) begin
      frame_c      frame;
      int unsigned errors_before;
      frame = advance_stream(STREAMS_USED - 1, 0, fault_e'(kind));
      settle();
      errors_before = answers_error;
      serve(frame, 0);
      serve(frame, 0);
      expect_true(answers_error == errors_before + 2, $sformatf(
                  "fault %0d: %0d error answers for two reads", kind, answers_error - errors_before
                  ));
    end
  endtask

  // The first burst of a fetch ends with RLAST on the wrong beat, once early
  // and once late. That fetch must fail like any other bad burst, and the
  // next fetch, of another frame, must pass.
  task automatic test_burst_length();
    int unsigned lengths[2] = '{PAGE_WORDS - 12, PAGE_WORDS + 8};
    foreach (lengths[i]) begin
      frame_c      bad_frame;
      frame_c      good_frame;
      int unsigned ok_before;
      int unsigned errors_before;
      bad_frame  = advance_stream(STREAMS_USED - 1, 0, FAULT_NONE, 6);
      good_frame = advance_stream(STREAMS_USED - 2, 0, FAULT_NONE, 3);
      settle();
      errors_before = answers_error;
      length_frame = bad_frame;
      length_beats = lengths[i];
      serve(bad_frame, 0);
      expect_true(answers_error == errors_before + 1 && length_frame == null, $sformatf(
                  "first burst of %0d beats: %0d error answers", lengths[i],
                  answers_error - errors_before));
      ok_before = answers_ok;
      serve(good_frame, 0);
      expect_true(answers_ok == ok_before + 1, $sformatf(
                  "fetch after a burst of %0d beats answered error", lengths[i]));
      ok_before = answers_ok;
      serve(bad_frame, 0);
      expect_true(answers_ok == ok_before + 1, $sformatf(
                  "second fetch of the frame after a burst of %0d beats answered error", lengths[i]));
    end
  endtask

  // A demand miss that comes while a long prefetch of another frame runs may
  // wait for the prefetch's burst in flight, and no longer: its latency is at
  // most one burst's time (read latency and 32 beats) above that of the same
  // miss on an idle bus. A demand of the frame being prefetched takes that
  // prefetch and is no slower than a fetch of its own.
  int unsigned priority_rounds;
  int unsigned priority_worst;  // most cycles above the idle-bus latency

  task automatic test_demand_priority(input int unsigned latency, input int unsigned rounds);
    localparam int unsigned LONG_STREAM = STREAMS_USED - 2;
    localparam int unsigned SHORT_STREAM = STREAMS_USED - 3;
    frame_c      frame;
    bit          ok;
    logic        buf_sel;
    int unsigned idle_short;
    int unsigned idle_long;
    int unsigned took;
    int unsigned cuts;
    int unsigned starts;

    read_latency = latency;
    ar_percent = 100;
    r_gap_percent = 0;
    latency_max = 0;
    resp_error_permille = 0;
    flip_permille = 0;

    // latencies on an idle bus, from frames that are the newest of their
    // stream, so that no prefetch follows them
    frame = advance_stream(SHORT_STREAM, 0, FAULT_NONE, 6);
    settle();
    stage_request(frame, ok, buf_sel, idle_short);
    expect_true(ok, "priority: idle-bus frame answered error");
    frame = advance_stream(LONG_STREAM, 0, FAULT_NONE, 20);
    settle();
    stage_request(frame, ok, buf_sel, idle_long);
    expect_true(ok, "priority: idle-bus long frame answered error");
    repeat (20) @(posedge clk);

    for (int unsigned round = 0; round < rounds; round++) begin
      frame_c long_frame;
      frame_c long_next;
      frame_c target;
      int unsigned delay;
      long_frame = advance_stream(LONG_STREAM, 0, FAULT_NONE, 20);
      long_next = advance_stream(LONG_STREAM, 0, FAULT_NONE, 20);
      target = advance_stream(SHORT_STREAM, 0, FAULT_NONE, 6);
      settle();

      // demand of another frame at some point of the prefetch
      starts = long_next.fetch_starts;
      stage_request(long_frame, ok, buf_sel, took);
      while (long_next.fetch_starts == starts) @(posedge clk);
      delay = $urandom_range(0, 3 * (latency + 32));
      repeat (delay) @(posedge clk);
      cuts = cut_fetches;
      stage_request(target, ok, buf_sel, took);
      expect_true(ok && cut_fetches == cuts + 1, $sformatf(
                  "priority: demand %0d cycles into the prefetch: answer %0d, %0d prefetches stopped",
                  delay, ok, cut_fetches - cuts));
      expect_true(took <= idle_short + latency + 32, $sformatf(
                  "priority: demand %0d cycles into the prefetch took %0d cycles, %0d on an idle bus, read latency %0d",
                  delay, took, idle_short, latency));
      if (took > idle_short && took - idle_short > priority_worst) priority_worst = took - idle_short;
      priority_rounds++;

      // The stopped prefetch left no tag, so its frame is fetched again.
      starts = long_next.fetch_starts;
      stage_request(long_next, ok, buf_sel, took);
      expect_true(ok && long_next.fetch_starts == starts + 1, $sformatf(
                  "priority: frame after a stopped prefetch: answer %0d, %0d fetches",
                  ok, long_next.fetch_starts - starts));

      // demand of the frame being prefetched
      long_frame = advance_stream(LONG_STREAM, 0, FAULT_NONE, 20);
      long_next = advance_stream(LONG_STREAM, 0, FAULT_NONE, 20);
      settle();
      starts = long_next.fetch_starts;
      stage_request(long_frame, ok, buf_sel, took);
      while (long_next.fetch_starts == starts) @(posedge clk);
      repeat ($urandom_range(0, 3 * (latency + 32))) @(posedge clk);
      stage_request(long_next, ok, buf_sel, took);
      expect_true(ok && long_next.fetch_starts == starts + 1 && took <= idle_long, $sformatf(
                  "priority: demand of the prefetched frame: answer %0d, %0d fetches, %0d cycles, %0d on an idle bus",
                  ok, long_next.fetch_starts - starts, took, idle_long));
      repeat (20) @(posedge clk);
    end
    read_latency = 0;
  endtask

  // Random requests, holds and tier events under memory errors
  task automatic test_random(input int unsigned requests);
    frame_c frame;
    frame = null;
    events_on = 1;
    for (int unsigned i = 0; i < requests; i++) begin
      int unsigned choice;
      choice = $urandom_range(0, 9);
      if (frame != null && choice < 4) frame = next_of(frame);
      else if (frame != null && holding && choice < 6) frame = held_frame;
      else frame = pick_cold($urandom_range(0, STREAMS_USED - 1));
      if (frame == null) frame = pick_cold($urandom_range(0, STREAMS_USED - 1));
      if (frame == null) begin
        @(posedge clk);
        continue;
      end
      serve(frame, $urandom_range(0, 2) == 0);
      repeat ($urandom_range(
          0, 3
      ) == 0 ? $urandom_range(
          0, 600
      ) : $urandom_range(
          0, 5
      ))
      @(posedge clk);
    end
    release_hold();
    events_on = 0;
    settle();
  endtask

  // Reset in the middle of fetches, then a request in the first cycle after
  // the reset. Tags are gone after the reset, so every frame fetches again.
  task automatic test_reset(input int unsigned rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      frame_c frame;
      frame = pick_cold($urandom_range(0, STREAMS_USED - 1));
      if (frame == null) continue;
      fork
        begin : traffic
          serve(frame, 0);
        end
        begin
          repeat ($urandom_range(3, 300)) @(posedge clk);
        end
      join_any
      disable traffic;
      rst_n <= 1'b0;
      req_valid <= 1'b0;
      hold <= '0;
      rd_valid <= 1'b0;
      holding = 0;
      held_frame = null;
      foreach (pin_count[i]) pin_count[i] = 0;
      // The request is dropped only once the reset is seen, because a burst
      // of its fetch can still be taken at this edge.
      repeat ($urandom_range(1, 3)) @(posedge clk);
      demand_frame = null;
      read_queue.delete();
      rst_n <= 1'b1;
      frame = pick_cold($urandom_range(0, STREAMS_USED - 1));
      if (frame != null) serve(frame, 0);
      resets_done++;
    end
  endtask

  task automatic test_idle();
    int unsigned waited;
    waited = 0;
    while (!idle && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    expect_true(idle, "unit not idle after the traffic");
    expect_true(burst_queue.size() == 0, "read bursts left open");
  endtask

  initial begin
    #1;
    forever begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  initial begin
    errors = 0;
    checks = 0;
    next_id = 0;
    next_block = $urandom_range(0, 100);
    events_sent = 0;
    bursts_seen = 0;
    fetches_seen = 0;
    tainted_fetches = 0;
    cut_fetches = 0;
    demand_frame = null;
    length_frame = null;
    last_answer_cycle = 0;
    read_latency = 0;
    priority_rounds = 0;
    priority_worst = 0;
    answers_ok = 0;
    answers_error = 0;
    crc_counts = 0;
    crc_irqs = 0;
    fast_answers = 0;
    late_releases = 0;
    foreach (error_causes[i]) error_causes[i] = 0;
    bus_slverr_errors = 0;
    bus_decerr_errors = 0;
    bus_flip_errors = 0;
    resets_done = 0;
    stale_repeats = 0;
    words_checked = 0;
    issue_left = 0;
    last_completed = null;
    foreach (table_entry[i]) table_entry[i] = '0;
    foreach (pin_count[i]) pin_count[i] = 0;
    foreach (stream_seq[i]) stream_seq[i] = SEQ_W'($urandom);
    cfg = '0;
    cfg.cold_base = 24'($urandom_range(0, 24'hF0_0000));
    lookup_percent = 60;
    event_percent = 0;
    check_header_reference();

    // quiet memory first
    ar_percent = 100;
    r_gap_percent = 0;
    latency_max = 4;
    resp_error_permille = 0;
    flip_permille = 0;
    reset_all();
    fill_streams(12, 0);
    test_prefetch();
    test_faults();
    test_burst_length();
    test_demand_priority(8, 8);
    test_demand_priority(30, 8);
    test_demand_priority(50, 8);

    // then faults in frames and on the bus, slow memory, events
    ar_percent = 50;
    r_gap_percent = 20;
    latency_max = 60;
    resp_error_permille = 15;
    flip_permille = 15;
    lookup_percent = 30;
    event_percent = 20;
    fill_streams(4, 35);
    test_random(600);
    event_percent = 0;
    test_stale_prefetch(80);
    resp_error_permille = 15;
    flip_permille = 15;
    test_reset(20);
    test_idle();

    expect_true(answers_error == crc_counts && crc_irqs == crc_counts, $sformatf(
                "%0d error answers, CRC_ERRORS counted %0d, interrupt %0d",
                answers_error,
                crc_counts,
                crc_irqs
                ));
    expect_true(answers_ok > 100 && answers_error > 10 && tainted_fetches > 5 && events_sent > 20
                && cut_fetches >= priority_rounds && priority_rounds == 24,
                $sformatf(
                "thin run: %0d good and %0d error answers, %0d tainted fetches, %0d events",
                answers_ok,
                answers_error,
                tainted_fetches,
                events_sent
                ));

    // every kind of failed check answered at least once
    for (int kind = int'(FAULT_MAGIC); kind <= int'(FAULT_LAST); kind++) begin
      fault_e fault;
      fault = fault_e'(kind);
      expect_true(error_causes[kind] != 0, $sformatf(
                  "no error answer for a frame with fault %s", fault.name()));
    end
    expect_true(bus_slverr_errors != 0 && bus_decerr_errors != 0 && bus_flip_errors != 0, $sformatf(
                "error answers by bus fault: SLVERR %0d, DECERR %0d, corrupted data %0d",
                bus_slverr_errors,
                bus_decerr_errors,
                bus_flip_errors
                ));

    $display("tb: %0d fetches, %0d bursts, %0d tainted fetches, %0d events", fetches_seen,
             bursts_seen, tainted_fetches, events_sent);
    $display("tb: %0d prefetches stopped for a demand, %0d priority rounds, worst %0d cycles above an idle bus",
             cut_fetches, priority_rounds, priority_worst);
    $display("tb: %0d good answers (%0d fast), %0d error answers, %0d staged words checked",
             answers_ok, fast_answers, answers_error, words_checked);
    $display(
        "tb: %0d holds dropped after the next request, %0d frames replaced in their blocks, %0d resets",
        late_releases, stale_repeats, resets_done);
    $display("tb: error answers by frame fault %p, by bus fault SLVERR %0d DECERR %0d data %0d",
             error_causes, bus_slverr_errors, bus_decerr_errors, bus_flip_errors);
    $display("tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS cold_fetch");
    else $error("tb: FAIL");
    $finish;
  end

endmodule
