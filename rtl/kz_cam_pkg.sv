// Types shared by the modules of the CAM match finder.
package kz_cam_pkg;

  import kz_pkg::*;

  localparam int unsigned BANKS = 4;
  localparam int unsigned LEN_FULL_W = 6;  // 0 to 34 bytes of a pending token
  localparam int unsigned SLOTS = 4;  // tokens decided by one beat

  // Per-stream context
  typedef struct packed {
    kz_mode_e   mode;
    kz_window_e window;
    logic       full;    // frame position at least the window size
    logic [8:0] ring;    // frame position modulo the window size
  } kz_cam_ctx_t;

  // Tokens decided by one beat whose lane 0 holds position p: literals of
  // the bytes at p - 2 to p + 1 (bit 0 for p - 2) and a match decided by
  // either lane, of which the design allows one. In position order the
  // literal at p - 2 comes first, then lane 0's match, lane 1's match and
  // the other literals.
  typedef struct packed {
    logic [LANES-1:0]            match;
    logic [LANES-1:0][LEN_W-1:0] len_m3;
    logic [LANES-1:0]            match_first;
    logic [LANES-1:0]            match_last;
    logic [SLOTS-1:0]            lit;
    logic [SLOTS-1:0][7:0]       lit_byte;
    logic [SLOTS-1:0]            lit_first;
    logic [SLOTS-1:0]            lit_last;
  } kz_cam_tokens_t;

  // One byte or token inside the CAM
  typedef struct packed {
    logic [7:0]        data;
    logic              is_match;
    logic [DIST_W-1:0] dist_m1;
    logic [LEN_W-1:0]  len_m3;
    logic              rec_first;
    logic              rec_last;
  } kz_cam_lane_t;

  // Beat inside the CAM. The frame facts of OPEN and CLOSE wait in a queue of
  // their own, and an OPEN keeps only its mode and window here.
  typedef struct packed {
    kz_beat_kind_e            kind;
    logic [STREAM_W-1:0]      stream;
    kz_mode_e                 mode;
    kz_window_e               window;
    logic [LANES-1:0]         lane_valid;
    kz_cam_lane_t [LANES-1:0] lane;
  } kz_cam_beat_t;

  // Entry of the output queue: an OPEN or CLOSE, or one byte or token.
  // Tokens leave in pairs of one stream, and passing bytes leave in the
  // beats they came in.
  typedef struct packed {
    kz_beat_kind_e       kind;
    logic [STREAM_W-1:0] stream;
    logic                token;
    logic                joined;  // lane 1 of a passing beat
    kz_cam_lane_t        lane;
  } kz_cam_entry_t;

  // Stage entry after the decision: a token bundle or a beat that passes
  typedef struct packed {
    logic           passes;
    kz_cam_beat_t   beat;
    kz_cam_tokens_t tokens;
  } kz_cam_stage_t;

endpackage
