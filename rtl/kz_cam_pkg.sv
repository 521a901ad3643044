// Types shared by the modules of the CAM match finder.
package kz_cam_pkg;

  import kz_pkg::*;

  localparam int unsigned BANKS = 4;
  localparam int unsigned LEN_FULL_W = 6;  // 0 to 34 bytes of a pending token
  localparam int unsigned TOKENS_MAX = 3;  // tokens decided by one byte

  // Per-stream context
  typedef struct packed {
    kz_mode_e   mode;
    kz_window_e window;
    logic       full;    // frame position at least the window size
    logic [8:0] ring;    // frame position modulo the window size
  } kz_cam_ctx_t;

  // Tokens decided by one byte at position q: an optional match of the
  // pending token, then literals of the bytes at q - 2, q - 1 and q.
  typedef struct packed {
    logic                       match;
    logic [LEN_W-1:0]           len_m3;
    logic                       match_first;
    logic                       match_last;
    logic [TOKENS_MAX-1:0]      lit;          // bit 0 for q, bit 2 for q - 2
    logic [TOKENS_MAX-1:0][7:0] lit_byte;
    logic [TOKENS_MAX-1:0]      lit_first;
    logic                       lit_last;     // of the literal at q
  } kz_cam_tokens_t;

  // Beat inside the CAM. The frame facts of OPEN and CLOSE wait in a queue of
  // their own, and an OPEN keeps only its mode and window here.
  typedef struct packed {
    kz_beat_kind_e       kind;
    logic [STREAM_W-1:0] stream;
    kz_mode_e            mode;
    kz_window_e          window;
    logic [7:0]          data;
    logic                is_match;
    logic [DIST_W-1:0]   dist_m1;
    logic [LEN_W-1:0]    len_m3;
    logic                rec_first;
    logic                rec_last;
  } kz_cam_beat_t;

  // Stage entry after the match loop: a token bundle or a beat that passes
  typedef struct packed {
    logic           passes;
    kz_cam_beat_t   beat;
    kz_cam_tokens_t tokens;
  } kz_cam_stage_t;

endpackage
