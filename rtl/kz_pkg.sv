// Shared constants, types and interface structs of the Kazachok-LZSS block.
package kz_pkg;

  // Constants here serve every unit and the checkers, so no single build uses them all.
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int unsigned STREAMS = 64;
  localparam int unsigned STREAM_W = 6;
  localparam int unsigned SEQ_W = 14;
  localparam int unsigned SLOT_W = 4;  // sequence bits in the frame index
  localparam int unsigned FRAME_IDX_W = STREAM_W + SLOT_W;  // {stream, seq[3:0]}
  localparam int unsigned FRAMES = 1 << FRAME_IDX_W;
  localparam int unsigned OFFSET_W = 12;  // byte offset inside a frame's read window

  localparam int unsigned RAW_LEN_W = 13;  // 0 to 4096
  localparam int unsigned FRAME_LIMIT_MAX = 4096;
  localparam int unsigned FRAME_LIMIT_MIN = 256;  // one maximum record
  localparam int unsigned PAYLOAD_LEN_W = 16;

  localparam int unsigned RECORD_MIN = 4;
  localparam int unsigned RECORD_MAX = 256;
  localparam int unsigned RECORD_TS = 8;
  localparam int unsigned RECORD_LEN_W = 9;  // 0 to 256

  localparam int unsigned HDR_BYTES = 24;
  localparam int unsigned HDR_WORDS = 3;
  localparam logic [15:0] HDR_MAGIC = 16'h5A4B;  // bytes "K", "Z"
  localparam int unsigned TAIL_BYTES = 4;  // close tail counted in every reservation

  localparam int unsigned PAGES = 256;
  localparam int unsigned PAGE_W = 8;
  localparam int unsigned PAGE_COUNT_W = 9;  // 0 to 256
  localparam int unsigned PAGE_BYTES = 256;
  localparam int unsigned WORD_BYTES = 8;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned PAGE_WORDS = PAGE_BYTES / WORD_BYTES;
  localparam int unsigned PAGE_WORD_W = 5;
  localparam int unsigned HOT_BANKS = 4;
  localparam int unsigned FRAME_PAGES_W = 5;  // pages of one frame, at most 23

  localparam int unsigned COLD_BLOCK_W = 24;
  localparam int unsigned COLD_BLOCKS_MIN = 20;
  localparam int unsigned RETRY_W = 4;

  localparam int unsigned HOT_QUEUE_DEPTH = 256;

  // AXI widths
  localparam int unsigned AXIS_DATA_W = 32;
  localparam int unsigned AXIS_KEEP_W = AXIS_DATA_W / 8;
  localparam int unsigned S_ADDR_W = 32;
  localparam int unsigned S_DATA_W = 32;
  localparam int unsigned S_STRB_W = S_DATA_W / 8;
  localparam int unsigned S_ID_W = 4;
  localparam int unsigned M_ADDR_W = 32;
  localparam int unsigned M_DATA_W = 64;
  localparam int unsigned M_STRB_W = M_DATA_W / 8;
  localparam int unsigned M_ID_W = 4;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // AXI response codes
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  // ==========================================================================
  // MODES
  // ==========================================================================
  typedef enum logic [1:0] {
    MODE_RAW     = 2'd0,
    MODE_LZSS    = 2'd1,
    MODE_TS      = 2'd2,
    MODE_TS_LZSS = 2'd3
  } kz_mode_e;

  typedef enum logic [1:0] {
    WINDOW_128 = 2'd0,
    WINDOW_256 = 2'd1,
    WINDOW_512 = 2'd2
  } kz_window_e;

  // Per-stream mode table entry (shadow in the registers, active copy latched
  // at frame open)
  typedef struct packed {
    logic       enable;
    kz_window_e window;
    kz_mode_e   mode;
  } kz_stream_cfg_t;

  // ==========================================================================
  // FRAME HEADER (24 bytes, little-endian, bit 8*i+j is bit j of byte i)
  // ==========================================================================
  typedef struct packed {
    logic [31:0]         crc;          // bytes 20-23, zlib CRC-32 of the payload
    logic [15:0]         check;        // bytes 18-19, CRC-16 of bytes 0-17
    logic [15:0]         payload_len;  // bytes 16-17
    logic [31:0]         start_delta;  // bytes 12-15, zero outside TS modes
    logic [31:0]         first_ts;     // bytes 8-11
    logic [15:0]         raw_len;      // bytes 6-7
    logic [1:0]          seq_pad;      // byte 5 bits 7:6, zero
    logic [SEQ_W-1:0]    seq;          // bytes 4-5
    logic [5:0]          window_pad;   // byte 3 bits 7:2, zero
    kz_window_e          window;       // byte 3 bits 1:0
    kz_mode_e            mode;         // byte 2 bits 7:6
    logic [STREAM_W-1:0] stream;       // byte 2 bits 5:0
    logic [15:0]         magic;        // bytes 0-1
  } kz_hdr_t;

  // ==========================================================================
  // LZSS TOKENS
  // ==========================================================================
  localparam int unsigned MATCH_MIN = 3;
  localparam int unsigned MATCH_MAX = 34;
  localparam int unsigned DIST_W = 9;  // distance - 1
  localparam int unsigned LEN_W = 5;  // length - 3

  // Match token as a 16-bit little-endian value
  typedef struct packed {
    logic [1:0]        pad;      // zero
    logic [LEN_W-1:0]  len_m3;
    logic [DIST_W-1:0] dist_m1;
  } kz_match_t;

  // ==========================================================================
  // TIME-SERIES CODES
  // ==========================================================================
  localparam int unsigned TS_CODE_MAX_BITS = 36 + 34;  // timestamp then value code
  localparam int unsigned TS_RECORD_BYTES_MAX = 9;  // bytes completed by one record

  // ==========================================================================
  // TIER TABLE
  // ==========================================================================
  typedef enum logic [2:0] {
    TIER_EMPTY     = 3'd0,
    TIER_HOT       = 3'd1,
    TIER_MIGRATING = 3'd2,
    TIER_FAULTED   = 3'd3,
    TIER_COLD      = 3'd4
  } kz_tier_state_e;

  // Location: first and last hot page while HOT, MIGRATING or FAULTED; cold
  // block index while COLD
  typedef struct packed {
    logic [7:0]        pad;
    logic [PAGE_W-1:0] last_page;
    logic [PAGE_W-1:0] first_page;
  } kz_hot_loc_t;

  typedef struct packed {
    logic [4:0]               spare;
    logic [COLD_BLOCK_W-1:0]  loc;      // kz_hot_loc_t or cold block
    logic [FRAME_PAGES_W-1:0] pages;
    logic [RAW_LEN_W-1:0]     raw_len;
    logic [SEQ_W-1:0]         seq;
    kz_tier_state_e           state;
  } kz_tier_entry_t;

  typedef logic [FRAME_IDX_W-1:0] kz_frame_idx_t;

  // Read pin, held by the read port and compared by commit, free and eviction
  typedef struct packed {
    logic             valid;
    kz_frame_idx_t    idx;
    logic [SEQ_W-1:0] seq;
  } kz_pin_t;

  // Frame events broadcast by the tier table so that cached state is dropped
  typedef enum logic [2:0] {
    TIER_EVT_RETIRE = 3'd0,  // entry overwritten by a commit
    TIER_EVT_FREE   = 3'd1,  // hot pages of the frame freed
    TIER_EVT_EVICT  = 3'd2,  // COLD entry emptied by the ring
    TIER_EVT_SWAP   = 3'd3,  // entry went COLD
    TIER_EVT_FAULT  = 3'd4   // entry went FAULTED
  } kz_tier_evt_e;

  typedef struct packed {
    logic          valid;
    kz_tier_evt_e  kind;
    kz_frame_idx_t idx;
  } kz_tier_evt_t;

  // ==========================================================================
  // ENCODE PIPELINE (ingest -> time-series encoder -> CAM -> frame builder)
  // ==========================================================================
  typedef enum logic [1:0] {
    BEAT_DATA  = 2'd0,
    BEAT_OPEN  = 2'd1,
    BEAT_CLOSE = 2'd2
  } kz_beat_kind_e;

  // Frame facts carried by OPEN and CLOSE beats. OPEN fills stream, mode,
  // window and seq; the time-series encoder fills start_delta. CLOSE fills
  // every field.
  typedef struct packed {
    logic [STREAM_W-1:0]      stream;
    kz_mode_e                 mode;
    kz_window_e               window;
    logic [SEQ_W-1:0]         seq;
    logic [31:0]              first_ts;
    logic [31:0]              start_delta;
    logic [RAW_LEN_W-1:0]     raw_len;
    logic [FRAME_PAGES_W-1:0] resv_pages;   // pages reserved for the frame in total
  } kz_frame_info_t;

  localparam int unsigned LANES = 2;  // bytes or tokens of one DATA beat

  // One lane of a DATA beat: a raw byte, a coded byte or an LZSS token
  // (is_match with dist_m1 and len_m3). rec_first and rec_last mark the first
  // and last byte of a record, or of a record's segment after the time-series
  // encoder. On a token, rec_last marks a token that ends its record or
  // segment.
  typedef struct packed {
    logic [7:0]        data;
    logic              is_match;
    logic [DIST_W-1:0] dist_m1;
    logic [LEN_W-1:0]  len_m3;
    logic              rec_first;
    logic              rec_last;
  } kz_lane_t;

  // One pipeline beat. A DATA beat fills lane 0, or lanes 0 and 1, in
  // position order. Into the CAM a beat holds bytes of one record or segment,
  // and only the beat that ends it may hold one byte. Out of the CAM a beat
  // holds one or two tokens or bytes of one frame, and two tokens may belong
  // to two records. OPEN and CLOSE beats fill no lane.
  typedef struct packed {
    kz_beat_kind_e        kind;
    logic [STREAM_W-1:0]  stream;
    kz_frame_info_t       info;
    logic [LANES-1:0]     lane_valid;
    kz_lane_t [LANES-1:0] lane;
  } kz_beat_t;

  // Early announce of the stream whose record dispatches next
  typedef struct packed {
    logic                valid;
    logic [STREAM_W-1:0] stream;
  } kz_announce_t;

  // ==========================================================================
  // HOT TIER CLIENT PORTS
  // ==========================================================================
  typedef struct packed {
    logic [PAGE_W-1:0]      page;
    logic [PAGE_WORD_W-1:0] word;
    logic [WORD_W-1:0]      data;
    logic [WORD_BYTES-1:0]  mask;  // byte mask
  } kz_hot_wr_t;

  typedef struct packed {
    logic [PAGE_W-1:0]      page;
    logic [PAGE_WORD_W-1:0] word;
  } kz_hot_rd_t;

  // Whole-chain free (one splice onto the free list)
  typedef struct packed {
    logic [PAGE_W-1:0]        first_page;
    logic [PAGE_W-1:0]        last_page;
    logic [FRAME_PAGES_W-1:0] pages;
  } kz_hot_free_t;

  // ==========================================================================
  // TIER TABLE PORTS
  // ==========================================================================
  // Commit of a closed frame by the frame builder
  typedef struct packed {
    kz_frame_idx_t  idx;
    kz_tier_entry_t entry;
  } kz_commit_t;

  // Read port lookup; the granted lookup sets pin slot pin_slot
  typedef struct packed {
    kz_frame_idx_t    idx;
    logic [SEQ_W-1:0] seq;
    logic             pin_slot;
  } kz_lookup_t;

  // ==========================================================================
  // DECODE REQUEST (read port -> decompressor)
  // ==========================================================================
  typedef struct packed {
    kz_frame_idx_t        idx;
    logic [SEQ_W-1:0]     seq;
    kz_tier_entry_t       entry;
    logic [OFFSET_W-1:0]  offset;  // first byte wanted
    logic [RAW_LEN_W-1:0] count;   // bytes wanted
  } kz_dec_req_t;

  // ==========================================================================
  // COLD STAGING (decompressor <-> cold fetch)
  // ==========================================================================
  localparam int unsigned STAGE_WORD_W = 10;  // words of one staging buffer
  localparam int unsigned STAGE_BUFS = 2;

  typedef struct packed {
    kz_frame_idx_t    idx;
    logic [SEQ_W-1:0] seq;
    kz_tier_entry_t   entry;
  } kz_stage_req_t;

  typedef struct packed {
    logic                    buf_sel;
    logic [STAGE_WORD_W-1:0] word;
  } kz_stage_rd_t;

  // ==========================================================================
  // CONFIGURATION AND EVENTS (registers <-> units)
  // ==========================================================================
  typedef enum logic [1:0] {
    Q_POLICY_DENY   = 2'd0,  // deny while a frame is open
    Q_POLICY_FLUSH  = 2'd1,  // close open frames, then accept
    Q_POLICY_RETAIN = 2'd2   // accept with frames left open
  } kz_q_policy_e;

  typedef struct packed {
    logic                    ovf_drop;     // overflow policy: drop oldest
    kz_q_policy_e            q_policy;
    logic [RAW_LEN_W-1:0]    frame_limit;
    logic [31:0]             timeout;      // cycles, zero disables
    logic [PAGE_COUNT_W-1:0] hot_high;
    logic [PAGE_COUNT_W-1:0] hot_low;
    logic [23:0]             cold_base;    // address bits 31:8
    logic [COLD_BLOCK_W:0]   cold_blocks;
    logic [RETRY_W-1:0]      retry_limit;
    logic [31:0]             q_timeout;
  } kz_cfg_t;

  // Commands from the CMD register, one-cycle pulses
  typedef enum logic [2:0] {
    CMD_NONE        = 3'd0,
    CMD_FLUSH       = 3'd1,  // close the stream's open frame
    CMD_FLUSH_ALL   = 3'd2,
    CMD_MIGRATE_ALL = 3'd3,
    CMD_REQUEUE     = 3'd4   // put a FAULTED frame back in the queue
  } kz_cmd_e;

  typedef struct packed {
    kz_cmd_e       op;
    kz_frame_idx_t arg;  // stream in arg[9:4] for the flushes
  } kz_cmd_t;

  // Counter increments, one-cycle pulses
  typedef struct packed {
    logic rec_accepted;
    logic drop_format;
    logic drop_tid;
    logic drop_mode;
    logic drop_disabled;
    logic drop_overflow;
    logic drop_blocked;
    logic frame_committed;
    logic frame_migrated;
    logic mig_retry;
    logic mig_fault;
    logic eviction;
    logic read_error;
    logic crc_error;
    logic q_accept;
    logic q_deny;
  } kz_count_t;

  localparam int unsigned COUNTERS = $bits(kz_count_t);

  // Interrupt sources, one-cycle pulses
  typedef struct packed {
    logic q_deny;
    logic hot_high;
    logic cfg_error;
    logic crc_error;
    logic read_error;
    logic eviction;
    logic mig_fault;
    logic stream_blocked;
    logic drop;
  } kz_irq_t;

  localparam int unsigned IRQS = $bits(kz_irq_t);

  // Per-stream status, read through the registers
  typedef struct packed {
    logic [SEQ_W-1:0] next_seq;
    logic [1:0]       pad;
    logic             blocked;
    kz_window_e       window;
    kz_mode_e         mode;
    logic             open;
  } kz_stream_status_t;

  // ==========================================================================
  // REGISTER MAP (byte offsets)
  // ==========================================================================
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_LIMIT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_TIMEOUT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_HOT_WM = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_COLD_BASE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_COLD_BLOCKS = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_RETRY_LIMIT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_Q_TIMEOUT = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_CMD = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_HOT_USAGE = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_DIR_INDEX = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_DIR_LO = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_DIR_HI = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_BASE = 12'h080;  // 16 words
  localparam logic [APB_ADDR_W-1:0] REG_MODE_BASE = 12'h100;  // 64 words
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_STATUS_BASE = 12'h200;  // 64 words

  localparam logic [31:0] KZ_ID = 32'h4B5A_0100;

  // ==========================================================================
  // HELPERS
  // ==========================================================================
  // The index takes only the low SLOT_W bits of the sequence number, so the
  // upper bits of seq are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic kz_frame_idx_t frame_idx(input logic [STREAM_W-1:0] stream,
                                              input logic [SEQ_W-1:0] seq);
    return {stream, seq[SLOT_W-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Worst-case coded bytes of one record of len raw bytes in the given mode
  function automatic logic [RECORD_LEN_W+1:0] record_worst_bytes(
      input kz_mode_e mode, input logic [RECORD_LEN_W-1:0] len);
    logic [RECORD_LEN_W+1:0] flags;
    flags = ({2'b00, len} + 11'd7) >> 3;
    unique case (mode)
      MODE_RAW:  return {2'b00, len};
      MODE_LZSS: return {2'b00, len} + flags;
      MODE_TS:   return 11'(TS_RECORD_BYTES_MAX);
      default:   return 11'(TS_RECORD_BYTES_MAX + 2);
    endcase
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
