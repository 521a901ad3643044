// Types shared by the submodules of the cold fetch unit.
package kz_cold_fetch_pkg;

  import kz_pkg::*;

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int unsigned BURST_BEATS = PAGE_WORDS;  // one cold block per burst
  localparam int unsigned BURST_BEAT_W = PAGE_WORD_W;
  localparam int unsigned BURSTS_MAX = 4;  // AR bursts outstanding
  localparam int unsigned BURST_COUNT_W = 3;  // 0 to 4
  localparam int unsigned GUARD_CYCLES = 2;  // answered buffer kept until the hold shows

  // ==========================================================================
  // JOBS AND TAGS
  // ==========================================================================
  // Frame that a fetch brings into a staging buffer
  typedef struct packed {
    kz_frame_idx_t    idx;
    logic [SEQ_W-1:0] seq;
    kz_tier_entry_t   entry;
    logic             buf_sel;
  } kz_fetch_job_t;

  // Frame held by a staging buffer after a good fetch
  typedef struct packed {
    logic                    valid;
    kz_frame_idx_t           idx;
    logic [SEQ_W-1:0]        seq;
    logic [COLD_BLOCK_W-1:0] block;
  } kz_stage_tag_t;

  // ==========================================================================
  // STATES
  // ==========================================================================
  typedef enum logic [1:0] {
    CF_REQ_IDLE   = 2'd0,
    CF_REQ_WAIT   = 2'd1,  // no tag matches yet, waiting for the engine or a buffer
    CF_REQ_FETCH  = 2'd2,
    CF_REQ_ANSWER = 2'd3
  } kz_cf_req_state_e;

  typedef enum logic [2:0] {
    CF_PF_IDLE   = 3'd0,
    CF_PF_LOOKUP = 3'd1,
    CF_PF_RSP    = 3'd2,
    CF_PF_WAIT   = 3'd3,  // entry fits, waiting for the engine and the buffer
    CF_PF_FETCH  = 3'd4
  } kz_cf_pf_state_e;

  typedef enum logic [1:0] {
    CF_ENG_IDLE = 2'd0,
    CF_ENG_RUN  = 2'd1,
    CF_ENG_DONE = 2'd2
  } kz_cf_engine_state_e;

endpackage
