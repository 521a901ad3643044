Design review
=============

The plan was reviewed before any RTL by reviewers who had no part in it,
each working concrete cases through it step by step. A second reading of
the plan against the requirements added four cases (R-1 to R-4). Each
finding below holds a failing case against the plan as it stood, the fix
taken into the plan and the specification, and the test or run that covers
it. A test marked *planned* does not exist yet, because the unit it needs
is not built.

.. table:: Findings

   =====  ========  ===============================================  ===============================================  ================================
   id     severity  failing case                                     fix                                              covered by
   =====  ========  ===============================================  ===============================================  ================================
   DR-1   serious   Plain delta-of-delta gives three nonzero codes   Nominal grid with the previous timestamp and     timestamp simulation
                    per jittered sample, about 2.3 bits per          residual in the context, re-anchor from the      (``make ts-bits``), model
                    timestamp. A grid kept with only a reference     actual interval, two equal residuals move the    self-test, ``ts_bits``,
                    and a delta cycles after an early jitter.        grid, a ramp of residuals re-anchors, starting   ``ts_bits_streams``,
                                                                     delta in the header.                             ``ts_ramps``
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
   DR-11  minor     A record checked at arrival against LZSS         Length and enable checks at dispatch, against    ``malformed``
                    reaches the TS encoder after a mode change.      the mode of the frame the record enters.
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
   DR-16  minor     Interleaved bursts of two frames restart decode  RAW frames seek by page; the rate target covers  ``rate_read``
                    from the frame start.                            sequential bursts.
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
