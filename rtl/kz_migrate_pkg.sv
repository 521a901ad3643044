// Types shared by the submodules of the migration unit.
package kz_migrate_pkg;

  import kz_pkg::*;

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int unsigned BURSTS_MAX = 8;  // bursts in flight on the master port
  localparam int unsigned BURST_COUNT_W = 4;  // 0 to 8
  localparam int unsigned FRAME_SLOTS = 8;  // frames between allocation and swap
  localparam int unsigned FRAME_SLOT_W = 3;
  localparam int unsigned BEAT_W = 6;  // 1 to 32 beats
  localparam int unsigned OUTSTANDING_W = 6;  // bursts of a frame not yet answered OKAY
  localparam int unsigned BLOCK_W = COLD_BLOCK_W;
  localparam int unsigned BLOCK_COUNT_W = COLD_BLOCK_W + 1;  // up to 2^24 blocks
  localparam int unsigned FRAME_BYTES_W = 17;  // header and payload of one frame
  localparam int unsigned W_DEPTH = 8;  // read-ahead words for the W channel

  // ==========================================================================
  // FRAMES AND BURSTS
  // ==========================================================================
  // Frame handed to the burst engine
  typedef struct packed {
    logic [FRAME_SLOT_W-1:0]  slot;
    logic [PAGE_W-1:0]        first_page;
    logic [FRAME_PAGES_W-1:0] pages;
    logic [BLOCK_W-1:0]       block;
  } kz_mig_frame_t;

  // One page burst, new or re-issued
  typedef struct packed {
    logic [FRAME_SLOT_W-1:0] slot;
    logic [PAGE_W-1:0]       page;
    logic [BLOCK_W-1:0]      block;
    logic [BEAT_W-1:0]       beats;
    logic [WORD_BYTES-1:0]   last_strb;  // strobe of the burst's last beat
  } kz_mig_job_t;

  // Word on its way to the W channel
  typedef struct packed {
    logic [WORD_W-1:0]     data;
    logic [WORD_BYTES-1:0] strb;
    logic                  last;
  } kz_mig_wbeat_t;

  // ==========================================================================
  // ALLOCATION LIST
  // ==========================================================================
  // Node of a COLD entry in the list RAM, at the frame's index
  typedef struct packed {
    logic [8:0]    spare;
    logic          linked;
    logic          prev_valid;
    kz_frame_idx_t prev;
    logic          next_valid;
    kz_frame_idx_t next;
  } kz_mig_node_t;

  localparam int unsigned NODE_W = $bits(kz_mig_node_t);

  // ==========================================================================
  // TIER TABLE CLIENTS
  // ==========================================================================
  typedef enum logic [1:0] {
    TIER_OP_READ  = 2'd0,
    TIER_OP_UPD   = 2'd1,
    TIER_OP_EVICT = 2'd2,
    TIER_OP_FREE  = 2'd3
  } kz_mig_tier_op_e;

  typedef enum logic [2:0] {
    OWNER_BACK    = 3'd0,  // swap or fault of a finished frame
    OWNER_FREE    = 3'd1,
    OWNER_REQUEUE = 3'd2,
    OWNER_DRAIN   = 3'd3,
    OWNER_FRONT   = 3'd4   // head read, eviction and take of the next frame
  } kz_mig_owner_e;

  typedef struct packed {
    kz_mig_owner_e   owner;
    kz_mig_tier_op_e op;
    logic            pop;    // the update takes the queue head
    logic            push;   // the update queues the frame again
    kz_frame_idx_t   idx;
    kz_tier_entry_t  entry;
  } kz_mig_tier_req_t;

endpackage
