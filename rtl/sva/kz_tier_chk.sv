// Assertions of the tier table ports, port arbiter and ownership rules.
module kz_tier_chk
  import kz_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 init_done_o,
    input logic                 commit_valid_i,
    input kz_commit_t           commit_i,
    input logic                 commit_ready_o,
    input logic                 check_valid_i,
    input kz_frame_idx_t        check_idx_i,
    input logic                 check_ready_o,
    input logic                 check_rsp_valid_o,
    input logic                 lookup_valid_i,
    input kz_lookup_t           lookup_i,
    input logic                 lookup_ready_o,
    input logic                 lookup_rsp_valid_o,
    input logic                 pf_lookup_valid_i,
    input kz_frame_idx_t        pf_lookup_idx_i,
    input logic                 pf_lookup_ready_o,
    input logic                 pf_lookup_rsp_valid_o,
    input kz_pin_t        [1:0] pins_i,
    input logic                 dir_rsp_valid_o,
    input logic                 migrate_head_valid_o,
    input logic                 migrate_pop_i,
    input logic                 migrate_upd_valid_i,
    input kz_frame_idx_t        migrate_upd_idx_i,
    input kz_tier_entry_t       migrate_upd_entry_i,
    input logic                 migrate_upd_ready_o,
    input logic                 migrate_push_i,
    input logic                 migrate_read_valid_i,
    input kz_frame_idx_t        migrate_read_idx_i,
    input logic                 migrate_read_ready_o,
    input logic                 migrate_read_rsp_valid_o,
    input logic                 migrate_evict_valid_i,
    input kz_commit_t           migrate_evict_i,
    input logic                 migrate_evict_ready_o,
    input logic                 migrate_evict_hit_o,
    input logic                 migrate_free_valid_i,
    input kz_frame_idx_t        migrate_free_idx_i,
    input logic                 migrate_free_ready_o,
    input logic                 evict_grant,
    input logic                 evict_hold_q,
    input logic                 evict_write_q,
    /* verilator lint_off UNUSEDSIGNAL */  // state, sequence and location are compared
    input kz_tier_entry_t       evict_old_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input kz_tier_evt_t         evt_o,
    input logic                 commit_write_q,
    input logic                 commit_read_grant,
    input logic                 dir_grant,
    input logic                 queue_in_ready,
    input logic           [8:0] queue_count,
    input kz_tier_state_e       old_state
);

  function automatic logic pinned(input kz_pin_t [1:0] pins, input kz_frame_idx_t idx);
    return (pins[0].valid && pins[0].idx == idx) || (pins[1].valid && pins[1].idx == idx);
  endfunction

  // Writes of the previous cycle, for the event checks
  logic          last_commit_write;
  kz_frame_idx_t last_commit_idx;
  logic          last_upd_write;
  kz_frame_idx_t last_upd_idx;
  logic          last_evict_hit;
  kz_frame_idx_t last_evict_idx;
  logic          last_free;
  kz_frame_idx_t last_free_idx;

  always_ff @(posedge clk_i) begin
    last_commit_write <= commit_write_q;
    last_commit_idx   <= commit_i.idx;
    last_upd_write    <= migrate_upd_ready_o;
    last_upd_idx      <= migrate_upd_idx_i;
    last_evict_hit    <= migrate_evict_hit_o;
    last_evict_idx    <= migrate_evict_i.idx;
    last_free         <= migrate_free_ready_o;
    last_free_idx     <= migrate_free_idx_i;
  end

  // ==========================================================================
  // INIT
  // ==========================================================================
  a_init_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_o |=> init_done_o)
  else $error("kz_tier: init_done_o fell");

  a_no_grant_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done_o |-> !(commit_ready_o || check_ready_o || lookup_ready_o || migrate_upd_ready_o
                       || commit_read_grant || pf_lookup_ready_o || dir_grant))
  else $error("kz_tier: port granted during the init sweep");

  // ==========================================================================
  // HANDSHAKES
  // ==========================================================================
  a_commit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_valid_i && !commit_ready_o |=> commit_valid_i && $stable(
      commit_i
  ))
  else $error("kz_tier: commit request changed before completion");

  a_check_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_valid_i && !check_ready_o |=> check_valid_i && $stable(
      check_idx_i
  ))
  else $error("kz_tier: check request changed before grant");

  a_lookup_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_valid_i && !lookup_ready_o |=> lookup_valid_i && $stable(
      lookup_i
  ))
  else $error("kz_tier: lookup request changed before grant");

  a_upd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    migrate_upd_valid_i && !migrate_upd_ready_o
    |=> migrate_upd_valid_i && $stable(
      migrate_upd_idx_i
  ) && $stable(
      migrate_upd_entry_i
  ))
  else $error("kz_tier: update request changed before grant");

  a_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    migrate_read_valid_i && !migrate_read_ready_o |=> migrate_read_valid_i && $stable(
      migrate_read_idx_i
  ))
  else $error("kz_tier: migration read changed before grant");

  // An eviction refused for a pin may be let go before its grant. Once
  // granted it runs to its write.
  a_evict_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    migrate_evict_valid_i && !migrate_evict_ready_o
    && (evict_grant || evict_hold_q || !pinned(
      pins_i, migrate_evict_i.idx
  )) |=> migrate_evict_valid_i && $stable(
      migrate_evict_i
  ))
  else $error("kz_tier: eviction changed before completion");

  // A free refused for a pin may be let go, so that the client can serve
  // its other owners. An unpinned free waits for its grant.
  a_free_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    migrate_free_valid_i && !migrate_free_ready_o && !pinned(
      pins_i, migrate_free_idx_i
  ) |=> migrate_free_valid_i && $stable(
      migrate_free_idx_i
  ))
  else $error("kz_tier: free changed before grant");

  a_push_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    migrate_upd_valid_i && !migrate_upd_ready_o |=> $stable(
      migrate_push_i
  ))
  else $error("kz_tier: requeue flag changed before grant");

  a_ready_with_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!commit_ready_o || commit_valid_i) && (!check_ready_o || check_valid_i)
    && (!lookup_ready_o || lookup_valid_i) && (!migrate_upd_ready_o || migrate_upd_valid_i)
    && (!pf_lookup_ready_o || pf_lookup_valid_i)
    && (!migrate_read_ready_o || migrate_read_valid_i)
    && (!migrate_evict_ready_o || migrate_evict_valid_i)
    && (!migrate_free_ready_o || migrate_free_valid_i))
  else $error("kz_tier: ready without a request");

  // ==========================================================================
  // ARBITER
  // ==========================================================================
  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        commit_read_grant,
        commit_write_q,
        migrate_upd_ready_o,
        migrate_read_ready_o,
        migrate_free_ready_o,
        evict_grant,
        evict_hold_q,
        evict_write_q,
        check_ready_o,
        lookup_ready_o,
        pf_lookup_ready_o,
        dir_grant
      }
  ))
  else $error("kz_tier: two accesses granted in one cycle");

  a_commit_write_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_read_grant |=> commit_write_q)
  else $error("kz_tier: commit read without its write");

  a_check_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_rsp_valid_o == $past(check_ready_o))
  else $error("kz_tier: check response not one cycle after the grant");

  a_lookup_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_rsp_valid_o == $past(
      lookup_ready_o
  ))
  else $error("kz_tier: lookup response not one cycle after the grant");

  a_pf_lookup_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pf_lookup_valid_i && !pf_lookup_ready_o |=> pf_lookup_valid_i && $stable(
      pf_lookup_idx_i
  ))
  else $error("kz_tier: prefetch lookup changed before grant");

  a_pf_lookup_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_lookup_rsp_valid_o == $past(
      pf_lookup_ready_o
  ))
  else $error("kz_tier: prefetch lookup response not one cycle after the grant");

  a_read_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) migrate_read_rsp_valid_o == $past(
      migrate_read_ready_o
  ))
  else $error("kz_tier: migration read response not one cycle after the grant");

  a_evict_phases :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evict_grant |=> evict_hold_q ##1 evict_write_q && migrate_evict_ready_o)
  else $error("kz_tier: eviction phases out of order");

  a_dir_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dir_rsp_valid_o == $past(dir_grant))
  else $error("kz_tier: directory response not one cycle after the grant");

  // ==========================================================================
  // OWNERSHIP
  // ==========================================================================
  a_commit_not_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_read_grant |-> !pinned(
      pins_i, commit_i.idx
  ))
  else $error("kz_tier: commit of pinned frame index %0d", commit_i.idx);

  a_commit_writes_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_write_q |-> commit_i.entry.state == TIER_HOT)
  else $error("kz_tier: commit of an entry that is not HOT");

  a_commit_old_occupant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_write_q |-> old_state inside {TIER_EMPTY, TIER_COLD})
  else
    $error(
        "kz_tier: commit at index %0d found its old occupant in state %0d", commit_i.idx, old_state
    );

  a_empty_not_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    migrate_upd_ready_o && migrate_upd_entry_i.state == TIER_EMPTY
    |-> !pinned(
      pins_i, migrate_upd_idx_i
  ))
  else $error("kz_tier: pinned entry %0d emptied", migrate_upd_idx_i);

  a_evict_not_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evict_grant |-> !pinned(
      pins_i, migrate_evict_i.idx
  ))
  else $error("kz_tier: eviction of pinned entry %0d", migrate_evict_i.idx);

  a_evict_only_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    migrate_evict_hit_o |-> evict_old_q.state == TIER_COLD
                          && evict_old_q.seq == migrate_evict_i.entry.seq
                          && evict_old_q.loc == migrate_evict_i.entry.loc)
  else $error("kz_tier: eviction of entry %0d that holds another frame", migrate_evict_i.idx);

  a_free_not_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) migrate_free_ready_o |-> !pinned(
      pins_i, migrate_free_idx_i
  ))
  else $error("kz_tier: free of pinned entry %0d", migrate_free_idx_i);

  a_retire_after_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_o.valid && evt_o.kind == TIER_EVT_RETIRE |-> last_commit_write && last_commit_idx == evt_o.idx)
  else $error("kz_tier: RETIRE of index %0d without its commit", evt_o.idx);

  a_update_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_o.valid && evt_o.kind == TIER_EVT_SWAP |-> last_upd_write && last_upd_idx == evt_o.idx)
  else $error("kz_tier: SWAP of index %0d without its update", evt_o.idx);

  a_fault_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_o.valid && evt_o.kind == TIER_EVT_FAULT |-> last_upd_write && last_upd_idx == evt_o.idx)
  else $error("kz_tier: FAULT of index %0d without its update", evt_o.idx);

  // A waiting record re-checks its entry only on an event, so a FAULTED
  // write must never go unannounced.
  a_fault_announced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    migrate_upd_ready_o && migrate_upd_entry_i.state == TIER_FAULTED
    |=> evt_o.valid && evt_o.kind == TIER_EVT_FAULT && evt_o.idx == last_upd_idx)
  else $error("kz_tier: FAULTED write of entry %0d without its event", last_upd_idx);

  a_evict_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_o.valid && evt_o.kind == TIER_EVT_EVICT
    |-> (last_upd_write && last_upd_idx == evt_o.idx)
        || (last_evict_hit && last_evict_idx == evt_o.idx))
  else $error("kz_tier: EVICT of index %0d without its update", evt_o.idx);

  a_free_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_o.valid && evt_o.kind == TIER_EVT_FREE |-> last_free && last_free_idx == evt_o.idx)
  else $error("kz_tier: FREE of index %0d without its request", evt_o.idx);

  a_requeue_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    migrate_upd_ready_o && migrate_push_i |-> queue_in_ready
                                           && migrate_upd_entry_i.state == TIER_HOT)
  else
    $error("kz_tier: requeue of entry %0d while the queue is full or not HOT", migrate_upd_idx_i);

  // ==========================================================================
  // HOT-FRAME QUEUE
  // ==========================================================================
  a_queue_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_write_q |-> queue_in_ready)
  else $error("kz_tier: hot-frame queue push while full");

  a_queue_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) migrate_pop_i |-> migrate_head_valid_o)
  else $error("kz_tier: hot-frame queue pop while empty");

  a_queue_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count <= 9'(HOT_QUEUE_DEPTH))
  else $error("kz_tier: hot-frame queue count %0d", queue_count);

endmodule

bind kz_tier kz_tier_chk u_tier_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .init_done_o             (init_done_o),
    .commit_valid_i          (commit_valid_i),
    .commit_i                (commit_i),
    .commit_ready_o          (commit_ready_o),
    .check_valid_i           (check_valid_i),
    .check_idx_i             (check_idx_i),
    .check_ready_o           (check_ready_o),
    .check_rsp_valid_o       (check_rsp_valid_o),
    .lookup_valid_i          (lookup_valid_i),
    .lookup_i                (lookup_i),
    .lookup_ready_o          (lookup_ready_o),
    .lookup_rsp_valid_o      (lookup_rsp_valid_o),
    .pf_lookup_valid_i       (pf_lookup_valid_i),
    .pf_lookup_idx_i         (pf_lookup_idx_i),
    .pf_lookup_ready_o       (pf_lookup_ready_o),
    .pf_lookup_rsp_valid_o   (pf_lookup_rsp_valid_o),
    .pins_i                  (pins_i),
    .dir_rsp_valid_o         (dir_rsp_valid_o),
    .migrate_head_valid_o    (migrate_head_valid_o),
    .migrate_pop_i           (migrate_pop_i),
    .migrate_upd_valid_i     (migrate_upd_valid_i),
    .migrate_upd_idx_i       (migrate_upd_idx_i),
    .migrate_upd_entry_i     (migrate_upd_entry_i),
    .migrate_upd_ready_o     (migrate_upd_ready_o),
    .migrate_push_i          (migrate_push_i),
    .migrate_read_valid_i    (migrate_read_valid_i),
    .migrate_read_idx_i      (migrate_read_idx_i),
    .migrate_read_ready_o    (migrate_read_ready_o),
    .migrate_read_rsp_valid_o(migrate_read_rsp_valid_o),
    .migrate_evict_valid_i   (migrate_evict_valid_i),
    .migrate_evict_i         (migrate_evict_i),
    .migrate_evict_ready_o   (migrate_evict_ready_o),
    .migrate_evict_hit_o     (migrate_evict_hit_o),
    .migrate_free_valid_i    (migrate_free_valid_i),
    .migrate_free_idx_i      (migrate_free_idx_i),
    .migrate_free_ready_o    (migrate_free_ready_o),
    .evict_grant             (evict_grant),
    .evict_hold_q            (evict_hold_q),
    .evict_write_q           (evict_write_q),
    .evict_old_q             (evict_old_q),
    .evt_o                   (evt_o),
    .commit_write_q          (commit_write_q),
    .commit_read_grant       (commit_read_grant),
    .dir_grant               (dir_grant),
    .queue_in_ready          (queue_in_ready),
    .queue_count             (queue_count),
    .old_state               (ram_rdata.state)
);
