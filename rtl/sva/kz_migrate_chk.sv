// Assertions of the migration unit: master port rules, burst limit, frame slots and the tier client.
module kz_migrate_chk
  import kz_pkg::*;
  import kz_migrate_pkg::*;
(
    input logic                                                    clk_i,
    // The reset is sampled by disable iff here and is asynchronous in the design.
    /* verilator lint_off SYNCASYNCNET */
    input logic                                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input kz_pin_t          [              1:0]                    pins_i,
    input logic             [       M_ID_W-1:0]                    m_axi_awid_o,
    input logic             [     M_ADDR_W-1:0]                    m_axi_awaddr_o,
    input logic             [              7:0]                    m_axi_awlen_o,
    input logic             [              2:0]                    m_axi_awsize_o,
    input logic             [              1:0]                    m_axi_awburst_o,
    input logic                                                    m_axi_awvalid_o,
    input logic                                                    m_axi_awready_i,
    input logic             [     M_DATA_W-1:0]                    m_axi_wdata_o,
    input logic             [     M_STRB_W-1:0]                    m_axi_wstrb_o,
    input logic                                                    m_axi_wlast_o,
    input logic                                                    m_axi_wvalid_o,
    input logic                                                    m_axi_wready_i,
    input logic                                                    m_axi_bvalid_i,
    input logic                                                    m_axi_bready_o,
    input logic                                                    hot_rd_valid_o,
    input logic                                                    hot_rd_ready_i,
    input logic                                                    hot_rdata_valid_i,
    input logic                                                    hot_free_valid_o,
    input logic                                                    hot_free_ready_i,
    input kz_hot_free_t                                            hot_free_o,
    input logic                                                    tier_pop_o,
    input logic                                                    tier_upd_valid_o,
    input logic                                                    tier_upd_ready_i,
    input kz_tier_entry_t                                          tier_upd_entry_o,
    input logic                                                    tier_head_valid_i,
    input logic                                                    take_done,
    input kz_tier_entry_t                                          front_entry_q,
    input logic                                                    swap_done,
    input logic                                                    fault_done,
    input logic                                                    head_done,
    input logic                                                    head_failed,
    input logic             [              3:0]                    slot_count_q,
    input logic                                                    resp_valid,
    input logic             [ FRAME_SLOT_W-1:0]                    resp_slot,
    input logic             [  FRAME_SLOTS-1:0][OUTSTANDING_W-1:0] slot_open_q,
    input logic                                                    start_valid,
    input logic             [ FRAME_SLOT_W-1:0]                    start_slot,
    input logic             [  FRAME_SLOTS-1:0]                    slot_issued_q,
    input logic                                                    lock_q,
    input kz_mig_tier_req_t                                        req_q,
    input kz_mig_tier_req_t                                        locked_offer,
    input logic                                                    pin_withdraw,
    input logic                                                    lock_ack,
    input logic                                                    axi_burst_push,
    input logic                                                    axi_burst_room,
    input logic                                                    axi_retry_push,
    input logic                                                    axi_retry_room,
    input logic             [              3:0]                    axi_burst_count,
    input logic             [              3:0]                    axi_retry_count,
    input logic                                                    axi_w_push,
    input logic                                                    axi_w_room,
    input logic                                                    axi_p1_valid_q,
    input logic                                                    axi_page_take,
    input logic                                                    axi_cur_last,
    input logic             [FRAME_BYTES_W-1:0]                    axi_cur_bytes_q,
    input logic             [              3:0]                    axi_aw_ahead_q,
    input logic                                                    list_local_push,
    input logic                                                    list_retire_push,
    input logic             [              4:0]                    list_count_q,
    input logic                                                    list_engine_idle,
    input logic                                                    list_head_valid_q,
    input logic                                                    list_tail_valid_q,
    input logic             [ FRAME_SLOT_W-1:0]                    head_ptr_q,
    input logic             [ FRAME_SLOT_W-1:0]                    tail_ptr_q,
    input logic                                                    resp_ok,
    input kz_tier_entry_t                                          head_entry,
    input logic             [   COLD_BLOCK_W:0]                    cold_blocks
);

  function automatic logic pinned(input kz_pin_t [1:0] pins, input kz_frame_idx_t idx);
    return (pins[0].valid && pins[0].idx == idx) || (pins[1].valid && pins[1].idx == idx);
  endfunction

  // ==========================================================================
  // MASTER PORT
  // ==========================================================================
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o
      && $stable(
      {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o}
  ))
  else $error("kz_migrate: AW changed before AWREADY");

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o
      && $stable(
      {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}
  ))
  else $error("kz_migrate: W changed before WREADY");

  a_aw_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o |-> (m_axi_awid_o == '0) && (m_axi_awsize_o == 3'd3)
                     && (m_axi_awburst_o == AXI_BURST_INCR) && (m_axi_awaddr_o[7:0] == '0)
                     && (m_axi_awlen_o < 8'(PAGE_WORDS)))
  else $error("kz_migrate: illegal burst at 0x%08h length %0d", m_axi_awaddr_o, m_axi_awlen_o);

  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_wvalid_o |-> axi_aw_ahead_q != '0)
  else $error("kz_migrate: W beat ahead of its AW");

  a_strobe_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_wvalid_o |-> (m_axi_wstrb_o != '0) && ((m_axi_wstrb_o & (m_axi_wstrb_o + 1'b1)) == '0))
  else $error("kz_migrate: WSTRB 0x%02h is not a run from byte 0", m_axi_wstrb_o);

  a_bready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_bready_o)
  else $error("kz_migrate: BREADY low");

  // Bursts whose AW was taken and whose B has not come
  int unsigned open_bursts;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_bursts <= 0;
    end else begin
      open_bursts <= open_bursts + ((m_axi_awvalid_o && m_axi_awready_i) ? 1 : 0)
                   - ((m_axi_bvalid_i && m_axi_bready_o) ? 1 : 0);
    end
  end

  a_bursts_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_bursts <= BURSTS_MAX)
  else $error("kz_migrate: %0d bursts in flight", open_bursts);

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_bvalid_i |-> (open_bursts != 0) || (m_axi_awvalid_o && m_axi_awready_i))
  else $error("kz_migrate: B response with no burst in flight");

  // ==========================================================================
  // BURST ENGINE
  // ==========================================================================
  a_burst_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_burst_push |-> axi_burst_room)
  else $error("kz_migrate: burst table overflow");

  a_bursts_and_retries :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_burst_count + axi_retry_count <= 4'(BURSTS_MAX))
  else
    $error(
        "kz_migrate: %0d bursts in flight and %0d re-issues waiting",
        axi_burst_count,
        axi_retry_count
    );

  a_retry_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_retry_push |-> axi_retry_room)
  else $error("kz_migrate: re-issue queue overflow");

  a_w_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_w_push |-> axi_w_room)
  else $error("kz_migrate: W buffer overflow");

  a_read_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_p1_valid_q |-> hot_rdata_valid_i)
  else $error("kz_migrate: hot-tier read data not one cycle after the grant");

  a_read_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hot_rdata_valid_i |-> axi_p1_valid_q)
  else $error("kz_migrate: hot-tier read data without a request");

  a_page_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_page_take |-> (axi_cur_last ? (axi_cur_bytes_q != '0)
                                      && (axi_cur_bytes_q <= FRAME_BYTES_W'(PAGE_BYTES))
                                    : (axi_cur_bytes_q > FRAME_BYTES_W'(PAGE_BYTES))))
  else $error("kz_migrate: frame length %0d disagrees with its page count", axi_cur_bytes_q);

  // ==========================================================================
  // TIER CLIENT
  // ==========================================================================
  // The table is given the offer copied at the pick, so the locked owner must
  // not move its offer before its grant or answer.
  a_offer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_q |-> req_q == locked_offer)
  else $error("kz_migrate: owner %0d changed its offer while locked", req_q.owner);

  // Only a free or an eviction that the table refuses for a pin is let go.
  a_withdraw_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pin_withdraw |-> lock_q && !lock_ack
    && ((req_q.op == TIER_OP_FREE) || (req_q.op == TIER_OP_EVICT)))
  else $error("kz_migrate: request of owner %0d let go without a pin", req_q.owner);

  // ==========================================================================
  // FRAMES
  // ==========================================================================
  a_take_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_done |-> (front_entry_q.state == TIER_HOT) && tier_pop_o && tier_head_valid_i)
  else $error("kz_migrate: take of an entry in state %0d", front_entry_q.state);

  a_pop_with_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tier_pop_o |-> take_done)
  else $error("kz_migrate: queue popped outside a take");

  a_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_count_q <= 4'(FRAME_SLOTS))
  else $error("kz_migrate: %0d frame slots", slot_count_q);

  a_swap_good :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    swap_done || fault_done |-> head_done && (fault_done == head_failed))
  else $error("kz_migrate: frame left its slot before every burst answered");

  a_resp_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_valid |-> (slot_open_q[resp_slot] != '0) || (start_valid && start_slot == resp_slot))
  else $error("kz_migrate: response for slot %0d with no burst open", resp_slot);

  a_start_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_valid |-> !slot_issued_q[start_slot])
  else $error("kz_migrate: page started for slot %0d after its last page", start_slot);

  a_free_unpinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hot_free_valid_o |-> hot_free_ready_i && (hot_free_o.pages != '0))
  else $error("kz_migrate: free refused or empty");

  // the pages on their way out take one of these a cycle
  a_leaving_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {take_done, fault_done, hot_free_valid_o}
  ))
  else $error("kz_migrate: take, fault and free in one cycle");

  // ==========================================================================
  // SWAP AND FREE
  // ==========================================================================
  // OKAY answers per frame slot. A page's burst is re-issued only after an
  // error, so a frame whose OKAY count equals its pages had every burst end
  // OKAY. The first page of each frame written COLD is kept until its free.
  // Only the oldest slot's frame is ever written COLD.
  logic        [FRAME_SLOTS-1:0][5:0] slot_okay_q;
  logic        [      PAGES-1:0]      swapped_q;
  kz_hot_loc_t                        head_loc;
  logic                               cold_write;

  assign head_loc   = kz_hot_loc_t'(head_entry.loc);
  assign cold_write = tier_upd_valid_o && tier_upd_ready_i && tier_upd_entry_o.state == TIER_COLD;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_okay_q <= '0;
    end else begin
      if (resp_valid && resp_ok) begin
        slot_okay_q[resp_slot] <= slot_okay_q[resp_slot] + 1'b1;
      end
      if (take_done) begin
        slot_okay_q[tail_ptr_q] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swapped_q <= '0;
    end else begin
      if (hot_free_valid_o) begin
        swapped_q[hot_free_o.first_page] <= 1'b0;
      end
      if (cold_write) begin
        swapped_q[head_loc.first_page] <= 1'b1;
      end
    end
  end

  a_swap_all_okay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cold_write |-> swap_done && slot_okay_q[head_ptr_q] == 6'(head_entry.pages))
  else
    $error(
        "kz_migrate: frame written COLD outside a swap or after %0d OKAY answers for %0d pages",
        slot_okay_q[head_ptr_q],
        head_entry.pages
    );

  a_swap_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cold_write |-> (COLD_BLOCK_W + 1)'(tier_upd_entry_o.loc)
                   + (COLD_BLOCK_W + 1)'(tier_upd_entry_o.pages) <= cold_blocks)
  else $error("kz_migrate: COLD frame at block %0d runs past the ring", tier_upd_entry_o.loc);

  a_free_after_swap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hot_free_valid_o |-> swapped_q[hot_free_o.first_page])
  else
    $error("kz_migrate: pages from %0d freed before their frame went COLD", hot_free_o.first_page);

  // ==========================================================================
  // ALLOCATION LIST
  // ==========================================================================
  a_list_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    list_count_q + 5'(list_local_push) + 5'(list_retire_push) <= 5'd16)
  else $error("kz_migrate: allocation list queue overflow");

  a_list_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    list_engine_idle |-> list_head_valid_q == list_tail_valid_q)
  else $error("kz_migrate: allocation list has a head without a tail");

  logic unused_chk;
  assign unused_chk = ^{pins_i, hot_rd_valid_o, hot_rd_ready_i, hot_free_o.last_page,
                        head_loc.pad, head_loc.last_page, head_entry.spare, head_entry.raw_len,
                        head_entry.seq, head_entry.state, tier_upd_entry_o.seq,
                        tier_upd_entry_o.raw_len, tier_upd_entry_o.spare, front_entry_q[$bits(
      kz_tier_entry_t
  )-1:3]};

endmodule

bind kz_migrate kz_migrate_chk u_migrate_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .pins_i(pins_i),
    .m_axi_awid_o(m_axi_awid_o),
    .m_axi_awaddr_o(m_axi_awaddr_o),
    .m_axi_awlen_o(m_axi_awlen_o),
    .m_axi_awsize_o(m_axi_awsize_o),
    .m_axi_awburst_o(m_axi_awburst_o),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_wdata_o(m_axi_wdata_o),
    .m_axi_wstrb_o(m_axi_wstrb_o),
    .m_axi_wlast_o(m_axi_wlast_o),
    .m_axi_wvalid_o(m_axi_wvalid_o),
    .m_axi_wready_i(m_axi_wready_i),
    .m_axi_bvalid_i(m_axi_bvalid_i),
    .m_axi_bready_o(m_axi_bready_o),
    .hot_rd_valid_o(hot_rd_valid_o),
    .hot_rd_ready_i(hot_rd_ready_i),
    .hot_rdata_valid_i(hot_rdata_valid_i),
    .hot_free_valid_o(hot_free_valid_o),
    .hot_free_ready_i(hot_free_ready_i),
    .hot_free_o(hot_free_o),
    .tier_pop_o(tier_pop_o),
    .tier_upd_valid_o(tier_upd_valid_o),
    .tier_upd_ready_i(tier_upd_ready_i),
    .tier_upd_entry_o(tier_upd_entry_o),
    .tier_head_valid_i(tier_head_valid_i),
    .take_done(take_done),
    .front_entry_q(take_entry),
    .swap_done(swap_done),
    .fault_done(fault_done),
    .head_done(head_done),
    .head_failed(head_failed),
    .slot_count_q(slot_count_q),
    .resp_valid(resp_valid),
    .resp_slot(resp_slot),
    .slot_open_q(slot_open_q),
    .start_valid(start_valid),
    .start_slot(start_slot),
    .slot_issued_q(slot_issued_q),
    .lock_q(lock_q),
    .req_q(req_q),
    .locked_offer(offer[owner_q]),
    .pin_withdraw(pin_withdraw),
    .lock_ack(ack),
    .axi_burst_push(u_axi.burst_push),
    .axi_burst_room(u_axi.burst_room),
    .axi_retry_push(u_axi.b_fire && u_axi.m_axi_bresp_i[1] && u_axi.resp_retry_i),
    .axi_retry_room(u_axi.retry_room),
    .axi_burst_count(u_axi.burst_count),
    .axi_retry_count(u_axi.retry_count),
    .axi_w_push(u_axi.p2_valid_q && !u_axi.p2_hdr_q),
    .axi_w_room(u_axi.w_room),
    .axi_p1_valid_q(u_axi.p1_valid_q),
    .axi_page_take(u_axi.page_take),
    .axi_cur_last(u_axi.cur_last),
    .axi_cur_bytes_q(u_axi.cur_bytes_q),
    .axi_aw_ahead_q(u_axi.aw_ahead_q),
    .list_local_push(u_list.local_push),
    .list_retire_push(u_list.retire_push),
    .list_count_q(u_list.count_q),
    .list_engine_idle (u_list.state_q == 3'd0),  // ST_IDLE, by value because the list is parameterized
    .list_head_valid_q(u_list.head_valid_q),
    .list_tail_valid_q(u_list.tail_valid_q),
    .head_ptr_q(head_ptr_q),
    .tail_ptr_q(tail_ptr_q),
    .resp_ok(resp_ok),
    .head_entry(head_entry),
    .cold_blocks(cfg_i.cold_blocks)
);
