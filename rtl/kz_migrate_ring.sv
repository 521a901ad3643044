// Cold ring allocation: head frame read, placement, eviction of the oldest COLD frames in the way, and the take.
module kz_migrate_ring
  import kz_pkg::*;
  import kz_migrate_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic    [BLOCK_COUNT_W-1:0] cold_blocks_i,
    input kz_pin_t [              1:0] pins_i,

    input logic                        start_i,
    input kz_frame_idx_t               head_idx_i,
    input logic                        slots_empty_i,
    input logic          [BLOCK_W-1:0] oldest_block_i,

    output logic             want_o,
    output kz_mig_tier_req_t offer_o,
    input  logic             owned_i,
    input  logic             ack_i,
    input  logic             rsp_i,
    input  kz_tier_entry_t   rsp_entry_i,
    input  logic             evict_hit_i,

    input logic          list_idle_i,
    input logic          list_head_valid_i,
    input kz_frame_idx_t list_head_i,
    input logic          list_room_i,
    input logic          list_head_moved_i,

    output logic                         take_o,
    output kz_frame_idx_t                take_idx_o,
    output kz_tier_entry_t               take_entry_o,
    output logic           [BLOCK_W-1:0] take_block_o,
    output logic                         evict_o,
    output kz_frame_idx_t                victim_idx_o,
    output logic                         idle_o
);

  typedef enum logic [3:0] {
    FRONT_IDLE,
    FRONT_HEAD,
    FRONT_ALLOC,
    FRONT_PLACE,
    FRONT_ROOM,
    FRONT_EVICT,
    FRONT_VICTIM,
    FRONT_DISTANCE,
    FRONT_COMPARE,
    FRONT_KILL,
    FRONT_TAKE
  } kz_front_state_e;

  function automatic logic pinned(input kz_pin_t [1:0] pins, input kz_frame_idx_t idx);
    return (pins[0].valid && pins[0].idx == idx) || (pins[1].valid && pins[1].idx == idx);
  endfunction

  // ==========================================================================
  // STATE
  // ==========================================================================
  kz_front_state_e                     front_state_q;
  kz_front_state_e                     front_state_d;
  kz_tier_entry_t                      front_entry_q;  // head frame, HOT
  kz_frame_idx_t                       front_idx_q;
  logic            [      BLOCK_W-1:0] ring_ptr_q;  // next block
  logic            [      BLOCK_W-1:0] alloc_block_q;  // first block of the frame
  logic            [      BLOCK_W-1:0] alloc_next;  // ring pointer after the frame
  logic            [BLOCK_COUNT_W-1:0] alloc_span_q;  // blocks the pointer passes over
  logic                                alloc_en;
  kz_frame_idx_t                       victim_idx_q;
  kz_tier_entry_t                      victim_entry_q;
  logic                                victim_hit;
  logic                                victim_cold;
  logic                                room_ok;
  logic            [BLOCK_COUNT_W-1:0] ptr_wide;
  logic            [BLOCK_COUNT_W-1:0] cold_blocks;

  // Ring distance from the pointer to a block, in two steps. The difference,
  // the sum with the blocks left to the end (to_end_q, taken at the
  // allocation) and the order are registered apart and chosen a cycle later.
  // Chosen at once, synthesis merges them into one slow carry chain. The sum
  // equals the difference plus the ring size modulo the width, also on a
  // shrunk ring.
  //
  // Every register fed by a sum or a compare also loads in FRONT_HEAD, where
  // none of them is read yet, and reloads before its first use. Enables that
  // were exclusive let synthesis share one adder between such registers
  // behind an operand multiplexer selected by the state, with the state
  // decode in front of the carry chain.
  typedef struct packed {
    logic                     behind;   // block before the pointer
    logic [BLOCK_COUNT_W-1:0] diff;
    logic [BLOCK_COUNT_W-1:0] wrapped;
  } kz_ring_dist_t;

  function automatic kz_ring_dist_t distance(input logic [BLOCK_W-1:0] block,
                                             input logic [BLOCK_W-1:0] ptr,
                                             input logic [BLOCK_COUNT_W-1:0] to_end);
    kz_ring_dist_t result;
    result.behind  = block < ptr;
    result.diff    = {1'b0, block} - {1'b0, ptr};
    result.wrapped = {1'b0, block} + to_end;
    return result;
  endfunction

  function automatic logic [BLOCK_COUNT_W-1:0] ahead(input kz_ring_dist_t value);
    return value.behind ? value.wrapped : value.diff;
  endfunction

  assign cold_blocks = cold_blocks_i;
  assign ptr_wide    = {1'b0, ring_ptr_q};

  // A frame that does not fit before the end starts at block 0, and the
  // blocks it skips count as passed over. The placement takes two cycles,
  // first the end as if the frame did not wrap, then the wrap test, the
  // first block, the end and the span, so the adder and the compare fall in
  // different cycles.
  logic [BLOCK_COUNT_W-1:0] sum_q;  // pointer plus pages
  logic                     wrap;
  logic                     past_q;  // pointer at or past the end of a shrunk ring
  logic [BLOCK_COUNT_W-1:0] to_end_q;  // blocks from the pointer to the end
  logic [BLOCK_COUNT_W-1:0] alloc_end_q;
  logic [BLOCK_COUNT_W-1:0] pages_wide;
  logic                     place_en;
  logic                     head_en;
  logic                     sum_en;
  logic                     span_en;

  assign pages_wide = BLOCK_COUNT_W'(front_entry_q.pages);
  assign head_en    = front_state_q == FRONT_HEAD;
  assign alloc_en   = front_state_q == FRONT_ALLOC;
  assign place_en   = front_state_q == FRONT_PLACE;
  assign sum_en     = head_en || alloc_en;
  assign span_en    = sum_en || place_en;

  // The blocks to the end are subtracted in two halves, the low one a cycle
  // ahead. Pointer and ring size hold from FRONT_HEAD on, so the value
  // loaded in FRONT_ALLOC is whole before FRONT_PLACE reads it.
  localparam int unsigned END_LOW_W = BLOCK_COUNT_W / 2;

  logic [END_LOW_W:0] to_end_low_q;  // low half with its borrow in the top bit
  logic [BLOCK_COUNT_W-END_LOW_W-1:0] to_end_high;

  assign to_end_high = cold_blocks[BLOCK_COUNT_W-1:END_LOW_W] - ptr_wide[BLOCK_COUNT_W-1:END_LOW_W]
                     - (BLOCK_COUNT_W - END_LOW_W)'(to_end_low_q[END_LOW_W]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q        <= '0;
      past_q       <= 1'b0;
      to_end_low_q <= '0;
      to_end_q     <= '0;
    end else if (sum_en) begin
      sum_q        <= ptr_wide + pages_wide;
      past_q       <= ptr_wide >= cold_blocks;
      to_end_low_q <= {1'b0, cold_blocks[END_LOW_W-1:0]} - {1'b0, ptr_wide[END_LOW_W-1:0]};
      to_end_q     <= {to_end_high, to_end_low_q[END_LOW_W-1:0]};
    end
  end

  assign wrap = sum_q > cold_blocks;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_block_q <= '0;
      alloc_end_q   <= '0;
      alloc_span_q  <= '0;
    end else if (span_en) begin
      alloc_block_q <= wrap ? '0 : ring_ptr_q;
      alloc_end_q   <= wrap ? pages_wide : sum_q;
      alloc_span_q  <= (wrap && !past_q) ? to_end_q + pages_wide : pages_wide;
    end
  end

  assign alloc_next = (alloc_end_q >= cold_blocks) ? '0 : alloc_end_q[BLOCK_W-1:0];

  // Frames between take and swap are not in the list yet. Their blocks lie
  // behind the pointer from the oldest one's first block, so a new frame
  // waits until it passes over none of them. The distance is registered; it
  // lags a slot's release by a cycle, which only makes the wait longer.
  // The oldest block is registered first, a further cycle of lag that only
  // makes the wait longer, so the slot read is not in front of the sums.
  // Both distances load in every busy state, so each is fresh in the state
  // that reads it.
  logic          [BLOCK_W-1:0] oldest_block_q;
  kz_ring_dist_t               oldest_dist_q;
  logic                        dist_en;

  assign dist_en = front_state_q != FRONT_IDLE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_block_q <= '0;
    end else if (alloc_en || place_en || (front_state_q == FRONT_ROOM)) begin
      oldest_block_q <= oldest_block_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_dist_q <= '0;
    end else if (dist_en) begin
      oldest_dist_q <= distance(oldest_block_q, ring_ptr_q, to_end_q);
    end
  end

  assign room_ok = slots_empty_i || (ahead(oldest_dist_q) >= alloc_span_q);

  assign victim_cold = victim_entry_q.state == TIER_COLD;

  // The COLD entry read for the list head stays known until the head moves,
  // so later frames check it without reading it again. An entry retired in
  // the meantime fails the eviction's compare, which then looks again.
  logic head_known_q;
  logic head_known_en;
  logic head_known;

  assign head_known = head_known_q && (victim_idx_q == list_head_i);
  assign head_known_en = list_head_moved_i || (front_state_q == FRONT_COMPARE)
                      || (front_state_q == FRONT_KILL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_known_q <= 1'b0;
    end else if (head_known_en) begin
      head_known_q <= !list_head_moved_i && (front_state_q == FRONT_COMPARE) && victim_cold;
    end
  end

  always_comb begin
    front_state_d = front_state_q;
    unique case (front_state_q)
      FRONT_IDLE: begin
        if (start_i) begin
          front_state_d = FRONT_HEAD;
        end
      end
      FRONT_HEAD: begin
        if (rsp_i) begin
          front_state_d = FRONT_ALLOC;
        end
      end
      FRONT_ALLOC: begin
        front_state_d = FRONT_PLACE;
      end
      FRONT_PLACE: begin
        front_state_d = FRONT_ROOM;
      end
      FRONT_ROOM: begin
        if (room_ok) begin
          front_state_d = FRONT_EVICT;
        end
      end
      // The list head is looked at only while the list is idle, so every
      // swap and retire before this point is in it.
      FRONT_EVICT: begin
        if (list_idle_i && !list_head_valid_i) begin
          front_state_d = FRONT_TAKE;
        end else if (list_idle_i && head_known) begin
          front_state_d = FRONT_COMPARE;
        end else if (list_idle_i) begin
          front_state_d = FRONT_VICTIM;
        end
      end
      FRONT_VICTIM: begin
        if (rsp_i) begin
          front_state_d = FRONT_DISTANCE;
        end
      end
      FRONT_DISTANCE: begin
        front_state_d = FRONT_COMPARE;
      end
      // A head that is no longer COLD was retired, and its unlink is queued.
      FRONT_COMPARE: begin
        if (!victim_cold) begin
          front_state_d = FRONT_EVICT;
        end else if (victim_hit) begin
          front_state_d = FRONT_KILL;
        end else begin
          front_state_d = FRONT_TAKE;
        end
      end
      FRONT_KILL: begin
        if (ack_i) begin
          front_state_d = FRONT_EVICT;
        end
      end
      FRONT_TAKE: begin
        if (ack_i) begin
          front_state_d = FRONT_IDLE;
        end
      end
      default: begin
        front_state_d = FRONT_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_state_q <= FRONT_IDLE;
    end else if (front_state_d != front_state_q) begin
      front_state_q <= front_state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_entry_q <= '0;
      front_idx_q   <= '0;
    end else if ((front_state_q == FRONT_IDLE) && start_i) begin
      front_idx_q <= head_idx_i;
    end else if (rsp_i && (front_state_q == FRONT_HEAD)) begin
      front_entry_q <= rsp_entry_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_idx_q <= '0;
    end else if ((front_state_q == FRONT_EVICT) && list_idle_i) begin
      victim_idx_q <= list_head_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_entry_q <= '0;
    end else if (rsp_i && (front_state_q == FRONT_VICTIM)) begin
      victim_entry_q <= rsp_entry_i;
    end
  end

  // The victim's blocks are passed over when its first block lies within
  // the span ahead of the pointer. Its distance is taken from the registered
  // entry, last in FRONT_DISTANCE or in FRONT_EVICT for a known head, and
  // compared in FRONT_COMPARE.
  kz_ring_dist_t victim_dist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_dist_q <= '0;
    end else if (dist_en) begin
      victim_dist_q <= distance(victim_entry_q.loc, ring_ptr_q, to_end_q);
    end
  end

  assign victim_hit = ahead(victim_dist_q) < alloc_span_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_ptr_q <= '0;
    end else if (take_o) begin
      ring_ptr_q <= alloc_next;
    end
  end

  always_comb begin
    offer_o = '{
        owner: OWNER_FRONT,
        op: TIER_OP_READ,
        pop: 1'b0,
        push: 1'b0,
        idx: front_idx_q,
        entry: '0
    };
    if (front_state_q == FRONT_VICTIM) begin
      offer_o.idx = victim_idx_q;
    end else if (front_state_q == FRONT_KILL) begin
      offer_o.op    = TIER_OP_EVICT;
      offer_o.idx   = victim_idx_q;
      offer_o.entry = victim_entry_q;
    end else if (front_state_q == FRONT_TAKE) begin
      offer_o.op          = TIER_OP_UPD;
      offer_o.pop         = 1'b1;
      offer_o.entry       = front_entry_q;
      offer_o.entry.state = TIER_MIGRATING;
    end
  end

  assign want_o = !owned_i
                          && ((front_state_q == FRONT_HEAD) || (front_state_q == FRONT_VICTIM)
                              || (front_state_q == FRONT_TAKE)
                              || ((front_state_q == FRONT_KILL) && list_room_i
                                  && !pinned(
      pins_i, victim_idx_q
  )));

  assign take_o = ack_i && (front_state_q == FRONT_TAKE);
  assign take_idx_o = front_idx_q;
  assign take_entry_o = front_entry_q;
  assign take_block_o = alloc_block_q;
  assign evict_o = ack_i && (front_state_q == FRONT_KILL) && evict_hit_i;
  assign victim_idx_o = victim_idx_q;
  assign idle_o = front_state_q == FRONT_IDLE;

endmodule
