// Types shared by the submodules of the ingest unit.
package kz_ingest_pkg;

  import kz_pkg::*;

  // ==========================================================================
  // RECORD BUFFER
  // ==========================================================================
  localparam int unsigned CHUNKS = 64;
  localparam int unsigned CHUNK_W = 6;
  localparam int unsigned CHUNK_COUNT_W = 7;  // 0 to 64
  localparam int unsigned CHUNK_WORDS = 8;
  localparam int unsigned CHUNK_WORD_W = 3;
  localparam int unsigned BUF_WORDS = CHUNKS * CHUNK_WORDS;
  localparam int unsigned BUF_ADDR_W = CHUNK_W + CHUNK_WORD_W;
  localparam int unsigned REC_CHUNKS_W = 4;  // 1 to 8 chunks per record
  localparam int unsigned REC_BEATS_W = 7;  // 0 to 64 beats
  localparam int unsigned DESC_DEPTH = CHUNKS;

  // ==========================================================================
  // CLASSIFIER
  // ==========================================================================
  localparam int unsigned WC_W = 13;  // worst-case coded bytes of a frame
  localparam int unsigned WC_OPEN = HDR_BYTES + TAIL_BYTES;
  localparam int unsigned WORK_DEPTH = 2;
  localparam int unsigned TOKEN_DEPTH = 4;

  typedef logic [CHUNK_W-1:0] kz_chunk_t;

  // Complete record waiting in the descriptor queue
  typedef struct packed {
    logic [STREAM_W-1:0]     stream;
    logic [RECORD_LEN_W-1:0] len;
    kz_chunk_t               first;
    kz_chunk_t               last;
  } kz_ingest_desc_t;

  // Chain of chunks handed back to the free list
  typedef struct packed {
    logic                    valid;
    kz_chunk_t               first;
    kz_chunk_t               last;
    logic [REC_CHUNKS_W-1:0] count;
  } kz_ingest_splice_t;

  // Dispatched work for the beat path: a CLOSE, or a record with an optional
  // OPEN in front of it
  typedef struct packed {
    logic                    close;
    logic                    open;
    kz_frame_info_t          info;
    logic [STREAM_W-1:0]     stream;
    logic [RECORD_LEN_W-1:0] len;
    kz_chunk_t               first;
  } kz_ingest_work_t;

  localparam int unsigned INFO_W = $bits(kz_frame_info_t);

  // One OPEN, CLOSE or buffer word on its way to the beat register. The
  // payload holds the frame facts, or the word in its low bits.
  typedef struct packed {
    kz_beat_kind_e       kind;
    logic [STREAM_W-1:0] stream;
    logic [INFO_W-1:0]   payload;
    logic [1:0]          last_byte;
    logic                rec_first;
    logic                rec_last;
  } kz_ingest_token_t;

  // A record's sums and checks, registered for the dispatch decision: the
  // append to the stream's open frame, and the open of a new frame with the
  // stream's settings
  typedef struct packed {
    logic                     open;          // the stream's frame is open
    logic                     limit_ok;
    logic [RAW_LEN_W-1:0]     raw;
    logic [WC_W-1:0]          wc;
    logic [FRAME_PAGES_W-1:0] resv;
    logic [FRAME_PAGES_W-1:0] need;
    logic                     mode_bad;
    logic                     space_ok;
    logic                     new_enable;
    kz_mode_e                 new_mode;
    kz_window_e               new_window;
    logic [WC_W-1:0]          new_wc;
    logic [FRAME_PAGES_W-1:0] new_resv;
    logic                     new_mode_bad;
  } kz_ingest_eval_t;

  // Open frame context, one RAM word per stream
  typedef struct packed {
    logic                     spare;
    logic [31:0]              first_ts;
    logic [RAW_LEN_W-1:0]     raw_len;
    logic [WC_W-1:0]          wc;
    logic [FRAME_PAGES_W-1:0] resv;
  } kz_ingest_ctx_t;

  // ==========================================================================
  // PRIORITY ENCODERS
  // ==========================================================================
  function automatic logic [2:0] lowest8(input logic [7:0] bits);
    lowest8 = 3'd0;
    for (int i = 7; i >= 0; i--) begin
      if (bits[i]) begin
        lowest8 = 3'(i);
      end
    end
  endfunction

  // Two-level priority encoder over a stream bitmap
  function automatic logic [STREAM_W-1:0] lowest64(input logic [STREAMS-1:0] bits);
    logic [7:0] group_any;
    logic [2:0] group;
    for (int g = 0; g < 8; g++) begin
      group_any[g] = |bits[8*g+:8];
    end
    group = lowest8(group_any);
    return {group, lowest8(bits[8*group+:8])};
  endfunction

endpackage
