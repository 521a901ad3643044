Design review
=============

The plan was reviewed before any RTL by reviewers who had no part in it,
each working concrete cases through it step by step. A second reading of
the plan against the requirements added four cases (R-1 to R-4). Each
finding below holds a failing case against the plan as it stood, the fix
taken into the plan and the specification, and the test or run that covers
it.

A code review of the landed RTL and testbench found cases C-1 to C-6 of
the second table, the first runs of the clock gate check found C-7 and
C-8, and the held-command tests found C-9. A later review of release 1.0 found
C-10 to C-12, and a reading of the migration unit's free path against the
specification found C-13. They were fixed in the specification, the RTL
and the testbench, each with a test or run that fails on the design as it
stood.

.. table:: Findings

   =====  ========  ===============================================  ===============================================  ================================
   id     severity  failing case                                     fix                                              covered by
   =====  ========  ===============================================  ===============================================  ================================
   DR-1   serious   Plain delta-of-delta gives three nonzero codes   Nominal grid with the previous timestamp and     timestamp simulation
                    per jittered sample, about 2.3 bits per          residual in the context, re-anchor from the      (``make ts-bits``), ``model``
                    timestamp. A grid kept with only a reference     actual interval, two equal residuals move the    unit test, ``ts_bits``,
                    and a delta cycles after an early jitter.        grid, a ramp of residuals re-anchors, starting   ``ts_bits_streams``,
                                                                     delta in the header.                             ``ts_ramps``, ``ts_codes``
   DR-2   serious   A 16-cycle window reload per stream switch       Two CAM window sets, the next stream's history   ``rate_lzss`` (one stream, and a
                    gives 0.83 B/cycle at 80-byte records.           loaded in free SRAM cycles, one-cycle swap.      stream switch every record),
                                                                                                                      ``cam`` unit test
   DR-3   serious   The flag byte precedes its tokens, so a CRC fed  The packer emits whole groups in payload order,  frame monitor on every commit,
                    in emission order is wrong, and an 8-bit CRC     CRC on 64-bit words with an 8-bit step for       ``lzss_windows``,
                    caps literal runs at 0.89 B/cycle.               tails.                                           ``lzss_matches``,
                                                                                                                      ``modes_random``,
                                                                                                                      ``frame_build`` unit test
   DR-4   serious   A sequential burst resumes in a hot page that    Two pins compared by commit, free and eviction;  ``read_race``, ``tier_cases``,
                    was freed and reused after migration.            resume state tagged with its location and        ``migrate_read_resume``
                                                                     cleared by events.
   DR-5   serious   Eviction without block counts empties a good     Allocation records with block count and wrap,    tiering model (``make model``),
                    copy or a HOT entry after a failed migration.    eviction only of a COLD entry with the same      ``eviction``, ``tiering_random``
                                                                     sequence and start block.
   DR-6   serious   A frame that always fails migration blocks its   FAULTED state, requeue command, drains end at    tiering model,
                    slot and then all 64 streams.                    it, only its stream is blocked.                  ``migrate_fault``,
                                                                                                                      ``fault_one_stream``
   DR-7   serious   Pressure closes with every page held by open     Every open frame holds its close tail from open  ``pressure``, ``pressure_modes``
                    frames need an unreserved close tail.            to commit.
   DR-8   serious   A Q-Channel request waits forever on a full hot  Only watermark and APB migration are held,       ``q_full_hot``, ``q_timeout``,
                    tier with no port activity.                      drains run, deny after ``Q_TIMEOUT``.            ``q_bursts``
   DR-9   serious   Drop oldest behind a stalled dispatching record  Chunked buffer with a free list, dropped         ``overflow_drop``
                    leaves holes, so TREADY falls anyway.            records free their chain at once.
   DR-10  serious   One staging buffer serializes cold fetch and     Two staging buffers with prefetch, RAW frames    ``rate_cold``, ``cold_prefetch``
                    decode below 0.95 B/cycle.                       seek by page.
   DR-11  minor     A record checked at arrival against LZSS         Length and enable checks at dispatch, against    ``malformed``, ``mode_change``,
                    reaches the TS encoder after a mode change.      the mode of the frame the record enters.         ``mode_size``
   DR-12  minor     Interleaved TID fills the buffer with partial    TID must not change before TLAST, a change       ``malformed``
                    records that cannot be dropped.                  drops the partial record.
   DR-13  minor     A waiting reservation does not start migration,  Waiting reservation raises an urgent request;    ``pressure``,
                    and legal register values can hang.              fields have legal ranges, illegal writes are     ``urgent_migration``, ``regs``
                                                                     ignored with CFG_ERROR.                          unit test
   DR-14  minor     A sequence repeat or CRC failure leaves a stale  Staging tag of frame, sequence and block, set    ``cold_stale_tag``, ``cold_errors``,
                    staging tag.                                     only on a good fetch, cleared by events.         ``cold_fetch`` unit test
   DR-15  minor     Reset in mid-burst leaves the interconnect       The specification resets the interconnect and    ``reset_traffic``,
                    waiting for W beats.                             cold memory with the block.                      ``reset_mid_frames``,
                                                                                                                      ``reset_migration``
   DR-16  minor     Interleaved bursts of two frames restart decode  RAW frames seek by page; the rate target covers  ``rate_read``,
                    from the frame start.                            sequential bursts.                               ``read_interleave``
   R-1    serious   A frame faults after its successor opened, and   A frame opens only when its entry is EMPTY or    tiering model,
                    the commit retires it, losing its only copy.     COLD, otherwise the stream waits or is blocked;  ``fault_after_open``
                                                                     the drain is asked one frame early.
   R-2    serious   A full eviction FIFO evicts a slow stream's      The cold ring keeps a list of COLD entries in    tiering model, ``slow_stream``
                    frame while the ring is nearly empty.            allocation order, evicts only on overlap.
   R-3    serious   Drop oldest discards an announced and reserved   Open, reservation and announce are one step,     ``drop_announced``, ingest unit
                    record, so the CAM codes the next record         after which the record cannot be dropped.        test
                    against the wrong history and the reservation
                    leaks.
   R-4    serious   A flush at every Q-Channel accept leaves one     Q policy 2 accepts with frames left open;        ``q_accept`` (clock stopped and
                    reading per frame, so a stream keeps only 16     accept permits stopping the clock, not removing  restarted, frames continue)
                    readings.                                        power.
   =====  ========  ===============================================  ===============================================  ================================

.. table:: Findings in the landed design

   =====  ========  ===============================================  ===============================================  ================================
   id     severity  failing case                                     fix                                              covered by
   =====  ========  ===============================================  ===============================================  ================================
   C-1    serious   A bit flipped in the cold ring in the mode,      A CRC-16 of header bytes 0 to 17 in bytes 18     ``cold_errors``,
                    window, first timestamp or starting delta of a   and 19, written at commit. The fetch checks it,  ``cold_header_bytes``,
                    header passes the fetch, so a TS frame reads     the fields fixed to zero and the window code,    ``frame_build`` and
                    back OKAY with wrong values.                     and fails like a CRC error.                      ``cold_fetch`` unit tests
   C-2    serious   Under Q policy 2 with the clock left running     The age epoch, its end flag and the pressure     ``q_stopped_still``,
                    after an accept, frames age, close and commit    gap hold while the ports are blocked. A pending  ``q_accept_age``, ingest unit
                    while the block is stopped, and qactive_o        age close or flush keeps the classifier busy.    test, stopped-clock assertions
                    rises.
   C-3    serious   A FLUSH, FLUSH_ALL or REQUEUE written while the  CMD writes while stopped are held, up to four    ``q_apb_stopped``, ``regs`` unit
                    block is stopped acts at once, so frames close   in write order, and sent after the exit. Held    test
                    and entries change while stopped.                commands raise qactive_o and block an accept.
   C-4    minor     A W beat alone neither denies a request nor      s_axi_wvalid_i is port activity like             ``q_wvalid_deny``,
                    raises qactive_o, so an accept can stop the      s_axi_awvalid_i.                                 ``q_wvalid_active``, ``power``
                    block with a write burst on the slave port.                                                       unit test
   C-5    minor     A tier event just after migration's last table   The tier table and the decompressor count        stopped-clock assertions in
                    update moves the decompressor's event history    towards quiescence.                              ``q_deny_activity`` and
                    in the first stopped cycles.                                                                      ``q_bursts``
   C-6    minor     A demand miss of a COLD frame waits behind a     A prefetch keeps one burst outstanding and       ``cold_demand_priority``,
                    running prefetch of another frame of up to 20    stops at its burst boundary for a demand miss    ``cold_fetch`` unit test
                    blocks (575 to 765 cycles against 133 alone at   of another frame.
                    a read latency of 40).
   C-7    minor     The decompressor's fetch goes on reading ahead   Both keep the read clock running. A check runs   ``make gate-check``
                    after a burst, and a decoder stage goes on       the top-level tests with the gates as designed   (``cold_errors``,
                    taking input, while the unit reports itself      and held open and compares every output cycle    ``rate_decode_cold_ts``)
                    idle, so its clock can stop with work left.      by cycle.
                    Only qactive_o showed it.
   C-8    minor     The decompressor's decoders go on decoding       The unit reports idle only after a cycle with    ``make gate-check``
                    ahead after a burst, and a time-series step or   no job, a quiet fetch and neither decoder busy.  (``tiering_random_2``,
                    an LZSS copy takes no payload byte in its        The flag is a register, which also takes the     ``ts_read_offsets``,
                    cycle, so the unit reported itself idle while    decoders' late take off qactive_o.               ``ts_read_cold``), assertion
                    they still moved and took bytes again. Only                                                       ``a_idle_still``
                    qactive_o showed it (3 of 99 tests).
   C-9    minor     With four commands held across a stop, a CMD     The store of held commands takes a write in the  ``q_held_requeue``,
                    write in the first cycle after the exit was      cycle a held command leaves, and the             ``q_held_mixed``, ``regs``
                    refused with CFG_ERROR and never acted, because  specification says so. The regs unit             unit test
                    the command leaving in that cycle still counted  testbench's command model had the same rule as
                    as held.                                         the design and now follows the specification.
   C-10   minor     A run passed on exit 0 with no failure report,   Every run in both simulators needs its own       planted early-finish copies of
                    so a test that called ``$finish`` early passed   closing pass line after the final checks.        ``raw_random`` and the
                    without its final checks.                                                                         cold_fetch bench
   C-11   minor     The cold fetch counted beats modulo 32 over      Burst ends come from RLAST. A burst of the       ``cold_fetch`` unit test (bursts
                    every burst, so one burst with RLAST early or    wrong length fails its own fetch.                of 20 and 40 beats)
                    late shifted every later fetch until reset.
   C-12   minor     A REQUEUE given while four wait for the table    A refused REQUEUE sets ``CFG_ERROR``, in Q_RUN   ``q_requeue_refused``,
                    was dropped and nothing told software.           and after an exit.                               ``q_held_requeue``, ``migrate``
                                                                                                                      unit test
   C-13   serious   A host holds one read burst of a migrated        Swapped chains wait in four slots, and any slot  ``pin_free_order``,
                    frame. Its pin held the oldest chain waiting     whose frame is not pinned asks for the table.    ``pin_free_sweep``,
                    for its free, no later chain was freed, the      A free or an eviction that a pin makes the       ``migrate`` unit test
                    four-entry queue filled and every later frame    table refuse lets the client go in the same      (``pin_order``,
                    stayed MIGRATING, so the hot tier filled. A pin  cycle.                                           ``pin_after_pick``,
                    taken after the client picked a free or an                                                        ``evict_after_pick``), tier
                    eviction held the client, and every other                                                         ownership proof
                    migration access to the table, until its
                    release.
   =====  ========  ===============================================  ===============================================  ================================

Release 1.1 adds a second match lane. One reviewer who had no part in its
plan read the requirements, the plan and the release 1.0 specification and
microarchitecture, and worked cases of ordinary operation, limits and
budgets through it.

.. table:: Findings in the plan of the second match lane

   =====  ========  ===============================================  ===============================================  ================================
   id     severity  failing case                                     fix                                              covered by
   =====  ========  ===============================================  ===============================================  ================================
   DR-17  serious   Record ``Q A x A B C Q A B C`` in beats (0,1)    Distance select over V, V0c, X1 and X3 with the  ``cam`` unit test (DR-17 case
                    to (8,9): at p = 8 the pending token fails in    lane's pointer, and a bundle of tokens in        in each lane), ``lzss_lanes``,
                    lane 0, and the restart at 7 reaches three       position order, each literal or match.           CAM choice proof (bounded task
                    bytes at the record end in lane 1. The plan                                                       and cover)
                    took the distance from V, V0c or X1 only, all
                    empty here, and put the match before literal 6.
   DR-18  serious   The CAM loop of release 1.0 kept +1.339 ns,      A compare stage ahead of the decision, E0 and    ``make synth-unit-cam``
                    and the second lane added a distance-1 patch,    E1 registered, parallel candidate vectors, and   (+4.84 ns at the decision
                    a second AND and a second decision in series,    the distance choice registered before its        loop)
                    about +0.3 to 0.5 ns left.                       select.
   DR-19  moderate  Frames equal to release 1.0's output fail        Each committed frame equals the model's coding   frame monitor in every top-level
                    under an age timeout, pressure or a Q-Channel    of exactly the records it holds.                 test, ``closes_in_traffic``,
                    flush, because records arrive twice as fast.                                                      ``q_apb_stopped``
   =====  ========  ===============================================  ===============================================  ================================
