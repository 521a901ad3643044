// ==========================================================================
// LEMMAS
// ==========================================================================
localparam int unsigned SLOTS = 8;
localparam int unsigned FREES = 4;  // free slots of the migration unit
localparam int unsigned QUEUED = 8;  // places of each burst queue of the model

typedef logic [2:0] slot_ptr_t;

function automatic kz_tier_entry_t with_state(input kz_tier_entry_t entry,
                                              input kz_tier_state_e state);
  kz_tier_entry_t result;
  result       = entry;
  result.state = state;
  return result;
endfunction

function automatic logic in_chain(input kz_tier_entry_t entry, input slot_t page);
  kz_hot_loc_t loc;
  loc = kz_hot_loc_t'(entry.loc);
  return loc.first_page == PAGE_W'(page) || loc.last_page == PAGE_W'(page);
endfunction

// Ring pointer after a frame, and the first block of a frame placed at a
// pointer, as the ring has them
function automatic logic [COLD_BLOCK_W:0] ring_next(input logic [COLD_BLOCK_W-1:0] block,
                                                  input logic [FRAME_PAGES_W-1:0] pages);
  logic [COLD_BLOCK_W:0] sum;
  sum = (COLD_BLOCK_W + 1)'(block) + (COLD_BLOCK_W + 1)'(pages);
  return sum >= (COLD_BLOCK_W + 1)'(RING) ? '0 : sum;
endfunction

function automatic logic [COLD_BLOCK_W:0] ring_place(input logic [COLD_BLOCK_W-1:0] ptr,
                                                   input logic [FRAME_PAGES_W-1:0] pages);
  logic [COLD_BLOCK_W:0] sum;
  sum = (COLD_BLOCK_W + 1)'(ptr) + (COLD_BLOCK_W + 1)'(pages);
  return sum > (COLD_BLOCK_W + 1)'(RING) ? '0 : (COLD_BLOCK_W + 1)'(ptr);
endfunction

function automatic logic apart(input logic [COLD_BLOCK_W-1:0] first_a,
                               input logic [FRAME_PAGES_W-1:0] pages_a,
                               input logic [COLD_BLOCK_W-1:0] first_b,
                               input logic [FRAME_PAGES_W-1:0] pages_b);
  return (COLD_BLOCK_W + 1)'(first_a) + (COLD_BLOCK_W + 1)'(pages_a)
             <= (COLD_BLOCK_W + 1)'(first_b)
      || (COLD_BLOCK_W + 1)'(first_b) + (COLD_BLOCK_W + 1)'(pages_b)
             <= (COLD_BLOCK_W + 1)'(first_a);
endfunction

function automatic logic in_ring(input logic [COLD_BLOCK_W-1:0] first,
                                 input logic [FRAME_PAGES_W-1:0] pages);
  return (pages == FRAME_PAGES_W'(1) || pages == FRAME_PAGES_W'(2))
      && (COLD_BLOCK_W + 1)'(first) + (COLD_BLOCK_W + 1)'(pages) <= (COLD_BLOCK_W + 1)'(RING);
endfunction

// ==========================================================================
// TABLE RAM AND HOT QUEUE
// ==========================================================================
kz_tier_entry_t ram_word    [ENTRIES];
kz_tier_entry_t ram_out;
logic           table_lemma;

for (genvar i = 0; i < ENTRIES; i++) begin : g_ram_word
  assign ram_word[i] = u_tier.u_table.g_flops.mem_q[i];
end

assign ram_out = u_tier.u_table.g_flops.rdata_q;

always_comb begin
  table_lemma = 1'b1;
  for (int i = 0; i < ENTRIES; i++) begin
    if ((u_tier.init_done_q || kz_frame_idx_t'(i) < u_tier.init_idx_q)
        && ram_word[i] != shadow_q[i]) begin
      table_lemma = 1'b0;
    end
    if (!u_tier.init_done_q && shadow_q[i] != '0) begin
      table_lemma = 1'b0;
    end
  end
  if (!u_tier.init_done_q && u_tier.init_idx_q > kz_frame_idx_t'(ENTRIES - 1)) begin
    table_lemma = 1'b0;
  end
end

logic [1:0]    hq_count;
logic          hq_rd;
kz_frame_idx_t hq_head;
kz_frame_idx_t hq_next;
logic          hq_lemma;

assign hq_count = u_tier.u_hot_queue.count_q;
assign hq_rd    = u_tier.u_hot_queue.rd_ptr_q;
assign hq_head  = u_tier.u_hot_queue.mem_q[hq_rd];
assign hq_next  = u_tier.u_hot_queue.mem_q[!hq_rd];
assign hq_lemma = hq_count <= 2'd2 && u_tier.u_hot_queue.wr_ptr_q == (hq_rd ^ hq_count[0])
    && (hq_count == '0 || (hq_head < kz_frame_idx_t'(ENTRIES)
                           && shadow_q[hq_head[0]].state == TIER_HOT))
    && (hq_count != 2'd2 || (hq_next < kz_frame_idx_t'(ENTRIES) && hq_next != hq_head
                             && shadow_q[hq_next[0]].state == TIER_HOT));

// ==========================================================================
// TABLE PORT AND CLIENT LOCK
// ==========================================================================
logic client_lemma;
logic evict_lemma;
logic commit_lemma;
idx_t req_idx;
idx_t evict_idx;
logic front_owned;

assign req_idx     = u_mig.req.idx[0];
assign evict_idx   = u_mig.tier_evict_o.idx[0];
assign front_owned = u_mig.lock_q && u_mig.owner_q == OWNER_FRONT;

assign client_lemma = u_mig.owner_q <= OWNER_FRONT
    && (!u_mig.lock_q || u_mig.req == u_mig.offer[u_mig.owner_q])
    && (!u_mig.read_wait_q || (u_mig.lock_q && u_mig.req.op == TIER_OP_READ && !u_mig.rsp_valid_q
                               && u_tier.init_done_q && ram_out == shadow_q[req_idx]))
    && (!u_mig.rsp_valid_q || (u_mig.lock_q && u_mig.req.op == TIER_OP_READ
                               && (!live(u_mig.rsp_q.state) || u_mig.rsp_q == shadow_q[req_idx])))
    && (!front_owned || u_mig.u_ring.front_state_q inside {4'd1, 4'd6, 4'd9, 4'd10})
    && (!(u_mig.rsp_valid_q && front_owned && u_mig.u_ring.front_state_q == 4'd1)
        || u_mig.rsp_q.state == TIER_HOT)
    && (!(u_mig.lock_q && u_mig.owner_q == OWNER_REQUEUE) || u_mig.requeue_state_q != 2'd0)
    && (!(u_mig.lock_q && u_mig.owner_q == OWNER_FREE) || u_mig.free_held_q[u_mig.free_sel_q])
    && (!(u_mig.lock_q && u_mig.owner_q == OWNER_DRAIN) || u_mig.drain_fifo_valid)
    && u_mig.u_drain_fifo.count_q <= 3'd4
    && u_mig.u_drain_fifo.wr_ptr_q
       == 2'(u_mig.u_drain_fifo.rd_ptr_q + 2'(u_mig.u_drain_fifo.count_q))
    && (!(u_mig.lock_q && u_mig.owner_q == OWNER_BACK)
        || (u_mig.head_done && (u_mig.head_failed || u_mig.free_room)));

// An eviction running in the table was presented unpinned, so the client
// holds it to its answer whatever the pins do.
assign evict_lemma = !(u_tier.evict_hold_q && u_tier.evict_write_q)
    && (!u_tier.evict_hold_q || (front_owned && u_mig.u_ring.front_state_q == 4'd9
                                 && !u_tier.commit_write_q && ram_out == shadow_q[evict_idx]
                                 && u_mig.evict_open_q))
    && (!u_tier.evict_write_q || (front_owned && u_mig.u_ring.front_state_q == 4'd9
                                  && !u_tier.commit_write_q
                                  && u_tier.evict_old_q == shadow_q[evict_idx]
                                  && u_mig.evict_open_q))
    && (!u_mig.evict_open_q || (front_owned && u_mig.req.op == TIER_OP_EVICT));

assign commit_lemma = (!u_tier.commit_write_q
                      || (commit_valid && u_tier.init_done_q && ram_out == shadow_q[commit.idx[0]]))
    && (!commit_valid
        || (commit.idx < kz_frame_idx_t'(ENTRIES) && commit.entry.state == TIER_HOT
            && shadow_q[commit.idx[0]].state inside {TIER_EMPTY, TIER_COLD}
            && chain_owned(page_state_q, page_owner_q, page_link_q, commit.entry, commit.idx[0])));

// ==========================================================================
// PAGES AND THE FREE SLOTS
// ==========================================================================
typedef struct packed {
  kz_frame_idx_t idx;
  kz_hot_free_t  chain;
} free_t;  // as a free slot holds it

free_t [FREES-1:0] free_chain;
logic  [FREES-1:0] free_held;
logic              page_lemma;
logic              free_lemma;

for (genvar k = 0; k < FREES; k++) begin : g_free_slot
  assign free_chain[k] = free_t'(u_mig.free_slot_q[k]);
end

assign free_held = u_mig.free_held_q;

always_comb begin
  free_lemma = 1'b1;
  for (int k = 0; k < FREES; k++) begin
    if (free_held[k]) begin
      if (free_chain[k].idx >= kz_frame_idx_t'(ENTRIES)
          || free_chain[k].chain.first_page >= PAGE_W'(POOL)
          || free_chain[k].chain.last_page >= PAGE_W'(POOL)
          || page_owner_q[free_chain[k].chain.first_page[1:0]]
             != page_owner_q[free_chain[k].chain.last_page[1:0]]) begin
        free_lemma = 1'b0;
      end
      if (free_chain[k].chain.pages == FRAME_PAGES_W'(1)) begin
        if (free_chain[k].chain.first_page != free_chain[k].chain.last_page) begin
          free_lemma = 1'b0;
        end
      end else if (free_chain[k].chain.pages == FRAME_PAGES_W'(2)) begin
        if (free_chain[k].chain.first_page == free_chain[k].chain.last_page
            || page_link_q[free_chain[k].chain.first_page[1:0]]
               != free_chain[k].chain.last_page[1:0]) begin
          free_lemma = 1'b0;
        end
      end else begin
        free_lemma = 1'b0;
      end
    end
  end
end

// A page is owned by a live entry or a pending commit that holds it in its
// chain, or it is swapped and in exactly one chain waiting for its free.
always_comb begin
  page_lemma = 1'b1;
  for (int p = 0; p < POOL; p++) begin
    int unsigned waiting;
    waiting = 0;
    for (int k = 0; k < FREES; k++) begin
      if (free_held[k] && (free_chain[k].chain.first_page == PAGE_W'(p)
                           || free_chain[k].chain.last_page == PAGE_W'(p))) begin
        waiting++;
      end
    end
    if ((page_state_q[p] == PAGE_SWAPPED) != (waiting == 1) || waiting > 1) begin
      page_lemma = 1'b0;
    end
    if (page_state_q[p] == PAGE_OWNED
        && !(live(shadow_q[page_owner_q[p]].state)
             && in_chain(shadow_q[page_owner_q[p]], slot_t'(p)))
        && !(commit_valid && commit.idx[0] == page_owner_q[p]
             && in_chain(commit.entry, slot_t'(p)))) begin
      page_lemma = 1'b0;
    end
    if (!(page_state_q[p] inside {PAGE_FREE, PAGE_OWNED, PAGE_SWAPPED})) begin
      page_lemma = 1'b0;
    end
  end
end

// ==========================================================================
// FRAME SLOTS
// ==========================================================================
logic           [SLOTS-1:0] slot_used;
logic           [SLOTS-1:0] slot_taken;  // handed to the engine
logic           [SLOTS-1:0] eng_on;
logic           [SLOTS-1:0] first_started;
logic           [SLOTS-1:0] second_started;
logic           [SLOTS-1:0] slot_two;
slot_ptr_t                  slot_head;
slot_ptr_t                  slot_newest;
logic                       slot_lemma;

assign slot_head   = u_mig.head_ptr_q;
assign slot_newest = u_mig.tail_ptr_q - 1'b1;

for (genvar s = 0; s < SLOTS; s++) begin : g_slot_use
  slot_ptr_t age;
  assign age                = slot_ptr_t'(s) - slot_head;
  assign slot_used[s]       = 4'(age) < u_mig.slot_count_q;
  assign slot_taken[s]      = 4'(age) < u_mig.slot_count_q - u_mig.issue_count_q;
  assign slot_two[s]        = u_mig.slot_entry_q[s].pages == FRAME_PAGES_W'(2);
  assign eng_on[s]          = eng_valid_q && eng_slot_q == slot_ptr_t'(s);
  assign first_started[s]   = !eng_on[s] || (slot_two[s] && eng_last_q);
  assign second_started[s]  = slot_two[s] && !eng_on[s];
end

always_comb begin
  slot_lemma = u_mig.slot_count_q <= 4'd2 && u_mig.issue_count_q <= u_mig.slot_count_q
      && u_mig.tail_ptr_q == slot_head + 3'(u_mig.slot_count_q)
      && u_mig.issue_ptr_q == slot_head + 3'(u_mig.slot_count_q - u_mig.issue_count_q)
      && (u_mig.slot_count_q != 4'd2
          || u_mig.slot_idx_q[slot_head] != u_mig.slot_idx_q[slot_head+1'b1]);
  for (int s = 0; s < SLOTS; s++) begin
    if (slot_used[s]) begin
      if (u_mig.slot_idx_q[s] >= kz_frame_idx_t'(ENTRIES)
          || u_mig.slot_entry_q[s].state != TIER_HOT
          || shadow_q[u_mig.slot_idx_q[s][0]] != with_state(u_mig.slot_entry_q[s], TIER_MIGRATING)) begin
        slot_lemma = 1'b0;
      end
    end
    if (slot_used[s] && !slot_taken[s]) begin
      if (u_mig.slot_issued_q[s] || u_mig.slot_failed_q[s] || u_mig.slot_open_q[s] != '0) begin
        slot_lemma = 1'b0;
      end
    end
    if (slot_taken[s] && (u_mig.slot_issued_q[s] == eng_on[s])) begin
      slot_lemma = 1'b0;
    end
  end
end

// ==========================================================================
// ENGINE MODEL
// ==========================================================================
// Bursts in flight and re-issues waiting belong to frames the engine took,
// each to a block of a page already started, and at most one to a block.
burst_t [2*QUEUED-1:0] queued;
logic   [2*QUEUED-1:0] queued_valid;
logic                  engine_lemma;

always_comb begin
  for (int k = 0; k < QUEUED; k++) begin
    queued[k]                = bursts_q[3'(burst_rd_q + 3'(k))];
    queued_valid[k]          = 4'(k) < burst_count_q;
    queued[QUEUED+k]         = retries_q[3'(retry_rd_q + 3'(k))];
    queued_valid[QUEUED+k]   = 4'(k) < retry_count_q;
  end
end

always_comb begin
  slot_ptr_t eng_newest;
  eng_newest = u_mig.issue_ptr_q - 1'b1;
  engine_lemma = 5'(burst_count_q) + 5'(retry_count_q) <= 5'd4
      && burst_wr_q == 3'(burst_rd_q + 3'(burst_count_q))
      && retry_wr_q == 3'(retry_rd_q + 3'(retry_count_q));
  if (eng_valid_q) begin
    if (!slot_taken[eng_slot_q] || eng_slot_q != eng_newest) begin
      engine_lemma = 1'b0;
    end
    if (slot_two[eng_slot_q]) begin
      if (eng_block_q != u_mig.slot_block_q[eng_slot_q][1:0] + slot_t'(eng_last_q)) begin
        engine_lemma = 1'b0;
      end
    end else if (!eng_last_q || eng_block_q != u_mig.slot_block_q[eng_slot_q][1:0]) begin
      engine_lemma = 1'b0;
    end
  end
  for (int k = 0; k < 2 * QUEUED; k++) begin
    if (queued_valid[k]) begin
      if (!slot_taken[queued[k].slot]) begin
        engine_lemma = 1'b0;
      end
      if (!((first_started[queued[k].slot]
             && queued[k].block == u_mig.slot_block_q[queued[k].slot][1:0])
            || (second_started[queued[k].slot]
                && queued[k].block == u_mig.slot_block_q[queued[k].slot][1:0] + 1'b1))) begin
        engine_lemma = 1'b0;
      end
    end
  end
  for (int s = 0; s < SLOTS; s++) begin
    int unsigned here;
    here = 0;
    for (int k = 0; k < 2 * QUEUED; k++) begin
      if (queued_valid[k] && queued[k].slot == slot_ptr_t'(s)) begin
        here++;
      end
    end
    if (slot_used[s] && u_mig.slot_open_q[s] != OUTSTANDING_W'(here)) begin
      engine_lemma = 1'b0;
    end
  end
end

// Each block's newest burst: open count, and OKAY once a started page of a
// frame that has not failed has nothing in flight or waiting.
logic [RING-1:0] block_busy;
logic            block_lemma;

always_comb begin
  block_lemma = 1'b1;
  for (int b = 0; b < RING; b++) begin
    int unsigned flying;
    int unsigned waiting;
    flying  = 0;
    waiting = 0;
    for (int k = 0; k < QUEUED; k++) begin
      if (queued_valid[k] && queued[k].block == slot_t'(b)) begin
        flying++;
      end
      if (queued_valid[QUEUED+k] && queued[QUEUED+k].block == slot_t'(b)) begin
        waiting++;
      end
    end
    block_busy[b] = flying + waiting != 0;
    if (block_open_q[b] != 4'(flying) || flying + waiting > 1) begin
      block_lemma = 1'b0;
    end
  end
  for (int s = 0; s < SLOTS; s++) begin
    if (slot_taken[s] && !u_mig.slot_failed_q[s]) begin
      if (first_started[s] && !block_busy[u_mig.slot_block_q[s][1:0]]
          && !block_ok_q[u_mig.slot_block_q[s][1:0]]) begin
        block_lemma = 1'b0;
      end
      if (second_started[s] && !block_busy[u_mig.slot_block_q[s][1:0]+1'b1]
          && !block_ok_q[u_mig.slot_block_q[s][1:0]+1'b1]) begin
        block_lemma = 1'b0;
      end
    end
  end
end

// ==========================================================================
// COLD RING
// ==========================================================================
// Frames in flight lie in allocation order behind the ring pointer, apart
// from each other and from a frame placed past the room check.
logic           [3:0] front_state;
kz_tier_entry_t       front_entry;
logic                 ring_lemma;

assign front_state = u_mig.u_ring.front_state_q;
assign front_entry = u_mig.u_ring.front_entry_q;

always_comb begin
  logic [COLD_BLOCK_W-1:0] ptr;
  slot_ptr_t               second;
  ptr    = u_mig.u_ring.ring_ptr_q;
  second = slot_head + 1'b1;
  ring_lemma = ptr < COLD_BLOCK_W'(RING)
      && (u_mig.slot_count_q == '0
          || (COLD_BLOCK_W + 1)'(ptr) == ring_next(u_mig.slot_block_q[slot_newest],
                                                   u_mig.slot_entry_q[slot_newest].pages))
      && (u_mig.slot_count_q != 4'd2
          || ((COLD_BLOCK_W + 1)'(u_mig.slot_block_q[second])
                  == ring_place(COLD_BLOCK_W'(ring_next(u_mig.slot_block_q[slot_head],
                                                        u_mig.slot_entry_q[slot_head].pages)),
                                u_mig.slot_entry_q[second].pages)
              && apart(u_mig.slot_block_q[slot_head], u_mig.slot_entry_q[slot_head].pages,
                       u_mig.slot_block_q[second], u_mig.slot_entry_q[second].pages)));
  for (int s = 0; s < SLOTS; s++) begin
    if (slot_used[s] && !in_ring(u_mig.slot_block_q[s], u_mig.slot_entry_q[s].pages)) begin
      ring_lemma = 1'b0;
    end
  end
  if (front_state inside {4'd2, 4'd3, 4'd4, 4'd5, 4'd6, 4'd7, 4'd8, 4'd9, 4'd10}
      && u_mig.u_ring.to_end_low_q != 13'(RING) - 13'(ptr)) begin
    ring_lemma = 1'b0;
  end
  if (front_state inside {4'd3, 4'd4, 4'd5, 4'd6, 4'd7, 4'd8, 4'd9, 4'd10}) begin
    if (u_mig.u_ring.sum_q != (COLD_BLOCK_W + 1)'(ptr) + (COLD_BLOCK_W + 1)'(front_entry.pages)
        || u_mig.u_ring.to_end_q != (COLD_BLOCK_W + 1)'(RING) - (COLD_BLOCK_W + 1)'(ptr)
        || u_mig.u_ring.past_q) begin
      ring_lemma = 1'b0;
    end
  end
  if (front_state inside {4'd4, 4'd5, 4'd6, 4'd7, 4'd8, 4'd9, 4'd10}) begin
    if ((COLD_BLOCK_W + 1)'(u_mig.u_ring.alloc_block_q) != ring_place(ptr, front_entry.pages)
        || u_mig.u_ring.alloc_end_q
           != (COLD_BLOCK_W + 1)'(u_mig.u_ring.alloc_block_q) + (COLD_BLOCK_W + 1)'(front_entry.pages)
        || u_mig.u_ring.alloc_span_q
           != ((COLD_BLOCK_W + 1)'(u_mig.u_ring.alloc_block_q) == (COLD_BLOCK_W + 1)'(ptr)
               ? (COLD_BLOCK_W + 1)'(front_entry.pages)
               : (COLD_BLOCK_W + 1)'(RING) - (COLD_BLOCK_W + 1)'(ptr)
                 + (COLD_BLOCK_W + 1)'(front_entry.pages))) begin
      ring_lemma = 1'b0;
    end
  end
  if (front_state inside {4'd5, 4'd6, 4'd7, 4'd8, 4'd9, 4'd10}) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_used[s] && !apart(u_mig.slot_block_q[s], u_mig.slot_entry_q[s].pages,
                                 u_mig.u_ring.alloc_block_q, front_entry.pages)) begin
        ring_lemma = 1'b0;
      end
    end
  end
end

// ==========================================================================
// FRONT AND REQUEUE
// ==========================================================================
logic front_lemma;
logic requeue_lemma;

assign front_lemma = front_state <= 4'd10
    && (front_state == 4'd0 || (hq_count != '0 && hq_head == u_mig.u_ring.front_idx_q))
    && (front_state < 4'd2 || front_entry == shadow_q[u_mig.u_ring.front_idx_q[0]]);

always_comb begin
  logic [2:0] count;
  logic [1:0] rd;
  count = u_mig.u_requeue_fifo.count_q;
  rd    = u_mig.u_requeue_fifo.rd_ptr_q;
  requeue_lemma = count <= 3'd4 && u_mig.requeue_state_q <= 2'd2
      && u_mig.u_requeue_fifo.wr_ptr_q == 2'(rd + 2'(count))
      && (u_mig.requeue_state_q == 2'd0 || count != '0)
      && (u_mig.requeue_state_q != 2'd2
          || (u_mig.requeue_entry_q.state == TIER_HOT
              && shadow_q[u_mig.requeue_fifo_idx[0]]
                 == with_state(u_mig.requeue_entry_q, TIER_FAULTED)));
  for (int k = 0; k < 4; k++) begin
    if (3'(k) < count
        && u_mig.u_requeue_fifo.mem_q[2'(rd + 2'(k))] >= kz_frame_idx_t'(ENTRIES)) begin
      requeue_lemma = 1'b0;
    end
  end
end

table_l :
assert property (@(posedge clk_i) !rst_ni || table_lemma);
hot_queue_l :
assert property (@(posedge clk_i) !rst_ni || hq_lemma);
client_l :
assert property (@(posedge clk_i) !rst_ni || client_lemma);
evict_l :
assert property (@(posedge clk_i) !rst_ni || evict_lemma);
commit_l :
assert property (@(posedge clk_i) !rst_ni || commit_lemma);
free_l :
assert property (@(posedge clk_i) !rst_ni || free_lemma);
page_l :
assert property (@(posedge clk_i) !rst_ni || page_lemma);
slot_l :
assert property (@(posedge clk_i) !rst_ni || slot_lemma);
engine_l :
assert property (@(posedge clk_i) !rst_ni || engine_lemma);
block_l :
assert property (@(posedge clk_i) !rst_ni || block_lemma);
ring_l :
assert property (@(posedge clk_i) !rst_ni || ring_lemma);
front_l :
assert property (@(posedge clk_i) !rst_ni || front_lemma);
requeue_l :
assert property (@(posedge clk_i) !rst_ni || requeue_lemma);

// ==========================================================================
// ALLOCATION LIST
// ==========================================================================
// The list RAM starts unknown. A node counts as written once a link has
// written it whole, and only written nodes are linked to, unlinked or named
// as the head, the tail or the victim. An unlink waits behind the link of
// its frame when that link has not run yet.
typedef struct packed {
  logic          valid;
  logic          link;
  kz_frame_idx_t idx;
} list_op_t;

localparam int unsigned LIST_OPS = 18;  // the running one, 16 queued, the registered one

logic     [ENTRIES-1:0]  node_written_q;
list_op_t [LIST_OPS-1:0] list_ops;
kz_mig_node_t            node_word [ENTRIES];

for (genvar i = 0; i < ENTRIES; i++) begin : g_node_word
  assign node_word[i] = u_mig.u_list.u_nodes.g_flops.mem_q[i];
end

always_ff @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    node_written_q <= '0;
  end else if (u_mig.u_list.ram_cs && u_mig.u_list.ram_we && u_mig.u_list.ram_wmask == '1) begin
    node_written_q[u_mig.u_list.ram_addr[0]] <= 1'b1;
  end
end

function automatic logic node_ok(input kz_mig_node_t node, input logic [ENTRIES-1:0] written);
  return !node.linked
      || ((!node.prev_valid || (node.prev < kz_frame_idx_t'(ENTRIES) && written[node.prev[0]]))
          && (!node.next_valid || (node.next < kz_frame_idx_t'(ENTRIES) && written[node.next[0]])));
endfunction

function automatic logic link_ahead(input list_op_t [LIST_OPS-1:0] ops, input int unsigned limit,
                                    input kz_frame_idx_t idx);
  logic found;
  found = 1'b0;
  for (int j = 0; j < LIST_OPS; j++) begin
    if (j < limit && ops[j].valid && ops[j].link && ops[j].idx == idx) begin
      found = 1'b1;
    end
  end
  return found;
endfunction

always_comb begin
  list_ops[0].valid = u_mig.u_list.state_q != 3'd0;
  list_ops[0].link  = u_mig.u_list.state_q == 3'd1;
  list_ops[0].idx   = u_mig.u_list.cur_q;
  for (int k = 0; k < 16; k++) begin
    list_op_t op;
    op.valid          = 5'(k) < u_mig.u_list.count_q;
    op.link           = u_mig.u_list.ops_q[4'(u_mig.u_list.rd_ptr_q + 4'(k))].link;
    op.idx            = u_mig.u_list.ops_q[4'(u_mig.u_list.rd_ptr_q + 4'(k))].idx;
    list_ops[1+k]     = op;
  end
  list_ops[LIST_OPS-1].valid = u_mig.u_list.local_valid_q;
  list_ops[LIST_OPS-1].link  = u_mig.u_list.local_op_q.link;
  list_ops[LIST_OPS-1].idx   = u_mig.u_list.local_op_q.idx;
end

logic list_ends_lemma;
logic list_node_lemma;
logic list_order_lemma;

assign list_ends_lemma = u_mig.u_list.state_q <= 3'd5 && u_mig.u_list.count_q <= 5'd16
    && u_mig.u_list.wr_ptr_q == 4'(u_mig.u_list.rd_ptr_q + 4'(u_mig.u_list.count_q))
    && (!u_mig.u_list.head_valid_q
        || (u_mig.u_list.head_q < kz_frame_idx_t'(ENTRIES) && node_written_q[u_mig.u_list.head_q[0]]))
    && (!u_mig.u_list.tail_valid_q
        || (u_mig.u_list.tail_q < kz_frame_idx_t'(ENTRIES) && node_written_q[u_mig.u_list.tail_q[0]]))
    && (u_mig.u_list.state_q != 3'd1
        || (u_mig.u_list.tail_valid_q && u_mig.u_list.tail_q == u_mig.u_list.cur_q
            && u_mig.u_list.old_tail_q < kz_frame_idx_t'(ENTRIES)
            && node_written_q[u_mig.u_list.old_tail_q[0]]))
    && (!(front_state inside {4'd6, 4'd7, 4'd8, 4'd9})
        || (u_mig.u_ring.victim_idx_q < kz_frame_idx_t'(ENTRIES)
            && node_written_q[u_mig.u_ring.victim_idx_q[0]]));

always_comb begin
  list_node_lemma = (!(u_mig.u_list.state_q inside {3'd3, 3'd4, 3'd5})
                     || node_ok(u_mig.u_list.node_q, node_written_q))
      && (!(u_mig.u_list.state_q inside {3'd4, 3'd5}) || u_mig.u_list.node_q.linked)
      && (u_mig.u_list.state_q != 3'd2
          || u_mig.u_list.ram_rdata == node_word[u_mig.u_list.cur_q[0]]);
  for (int i = 0; i < ENTRIES; i++) begin
    if (node_written_q[i] && !node_ok(node_word[i], node_written_q)) begin
      list_node_lemma = 1'b0;
    end
  end
end

always_comb begin
  list_order_lemma = (!u_tier.evt_q.valid || u_tier.evt_q.idx < kz_frame_idx_t'(ENTRIES))
      && (!(u_tier.evt_q.valid && u_tier.evt_q.kind == TIER_EVT_RETIRE)
          || node_written_q[u_tier.evt_q.idx[0]]
          || link_ahead(list_ops, LIST_OPS, u_tier.evt_q.idx));
  for (int i = 0; i < ENTRIES; i++) begin
    if (shadow_q[i].state == TIER_COLD && !node_written_q[i]
        && !link_ahead(list_ops, LIST_OPS, kz_frame_idx_t'(i))) begin
      list_order_lemma = 1'b0;
    end
  end
  for (int k = 0; k < LIST_OPS; k++) begin
    if (list_ops[k].valid) begin
      if (list_ops[k].idx >= kz_frame_idx_t'(ENTRIES)) begin
        list_order_lemma = 1'b0;
      end
      if (!list_ops[k].link && !node_written_q[list_ops[k].idx[0]]
          && !link_ahead(list_ops, k, list_ops[k].idx)) begin
        list_order_lemma = 1'b0;
      end
    end
  end
end

list_ends_l :
assert property (@(posedge clk_i) !rst_ni || list_ends_lemma);
list_node_l :
assert property (@(posedge clk_i) !rst_ni || list_node_lemma);
list_order_l :
assert property (@(posedge clk_i) !rst_ni || list_order_lemma);


// The list queue does not overflow. Every swap adds a link and a COLD
// entry, and asks for room when it is picked. A retire or an eviction turns
// a COLD entry into one unlink, and the list takes one operation at a time.
logic list_room_lemma;

always_comb begin
  int unsigned load;
  load = int'(u_mig.u_list.count_q) + int'(u_mig.u_list.local_valid_q)
       + int'(u_tier.evt_q.valid && u_tier.evt_q.kind == TIER_EVT_RETIRE);
  for (int i = 0; i < ENTRIES; i++) begin
    load += int'(shadow_q[i].state == TIER_COLD);
  end
  list_room_lemma = load <= ((u_mig.lock_q && u_mig.owner_q == OWNER_BACK && !u_mig.head_failed)
                             ? 11 : 13);
end

list_room_l :
assert property (@(posedge clk_i) !rst_ni || list_room_lemma);

// The room check reads the oldest frame's block two cycles late. A frame
// released meanwhile lies farther behind the pointer, so the late distance
// is never more than the room ahead of the pointer now.
logic room_lemma;

always_comb begin
  logic [1:0]            ptr;
  logic [1:0]            room;
  logic [COLD_BLOCK_W:0] late;
  ptr  = u_mig.u_ring.ring_ptr_q[1:0];
  room = u_mig.slot_block_q[slot_head][1:0] - ptr;
  late = u_mig.u_ring.oldest_dist_q.behind ? u_mig.u_ring.oldest_dist_q.wrapped
                                           : u_mig.u_ring.oldest_dist_q.diff;
  room_lemma = u_mig.slot_count_q == '0
      || ((!(front_state inside {4'd3, 4'd4})
           || (u_mig.u_ring.oldest_block_q < COLD_BLOCK_W'(RING)
               && 2'(u_mig.u_ring.oldest_block_q[1:0] - ptr) <= room))
          && (front_state != 4'd4 || late <= (COLD_BLOCK_W + 1)'(room)));
end

room_l :
assert property (@(posedge clk_i) !rst_ni || room_lemma);
