Kazachok-LZSS verification plan
===============================

Kazachok-LZSS is checked at its ports against one transaction-level
reference model. The model and the tests are written from the interface
specification by engineers who do not read the RTL, and where the model and
the RTL disagree, the specification decides which one is fixed. This
release builds the whole block: every coding mode, the hot tier, migration
to the cold ring, cold fetch, the read port for frames in either tier, the
registers, the Q-Channel and the clock gates. Tests still marked *planned*
below do not exist yet.

Testbench
---------

The top-level testbench (``kz_tb``) is class based and constrained random.
It runs in the simulator for every test and in Verilator for line and
branch coverage, so it keeps to the language subset that both accept. One
agent sits on each port of ``kz_top``, and a scoreboard compares what the
agents see with the model.

.. table:: Agents

   =====================  ===========================================================================
   agent                  role
   =====================  ===========================================================================
   AXIS record source     records of random stream, length and gap, bad ``TKEEP``, ``TID`` changes
   APB driver             register accesses, commands, directory reads, unmapped and illegal writes
   AXI4 host reader       bursts of every type, size and alignment, four outstanding, refused writes
   AXI4 cold memory       latency and stalls per channel, SLVERR, DECERR and read corruption at a set
                          rate, by address, by burst count or by frame, every write and read burst
                          checked, the outcome of a fetch predicted from the stored image
   Q-Channel driver       ``qreqn_i`` asynchronous to ``clk_i``, handshake and answer delay
   =====================  ===========================================================================

Reference model
~~~~~~~~~~~~~~~

The model is written in SystemVerilog classes. It follows each stream's
frames from the register writes and the records, and encodes every mode and
window bit-exactly, then decodes its own output back and compares it with
the input. The CRC of every frame comes from zlib's ``crc32`` over DPI-C.
The header check in bytes 18-19 comes from the model's own bitwise CRC-16,
which every test first checks against the published check value 0x29B1 of
the string "123456789".
The model also holds the tier table, the hot queue and the cold ring, and
predicts counters and interrupt bits. Where the specification leaves an
order free (a ``MODE`` write in the cycle of an open, records in the buffer
at a flush), the model accepts each allowed outcome and follows the one that
the hardware showed.

Scoreboard
~~~~~~~~~~

The scoreboard holds the three invariants of the requirements in every test.


- Every OKAY read beat carries the original record bytes of its frame and
  offset, and every SLVERR beat is one that the specification makes SLVERR.
- Every frame that the hardware writes matches the model bit for bit,
  header and CRC included, in every mode and window. A passive monitor
  keeps a shadow of the pages that the frame builder writes into the hot
  tier and, at every commit to the tier table, rebuilds the frame from its
  page chain. It checks the header, the payload and the tier entry against
  the model's frame of the same records, the CRC field against zlib
  over the payload and the header check against a CRC-16 of header bytes
  0 to 17. It runs in every test. Frames are also compared where
  they leave the block on the cold port.
- Every committed frame is owned by exactly one tier, and no frame is lost
  or duplicated across commit, migration, fault, requeue and eviction. The
  check reads the tier entries through ``DIR_INDEX`` and compares the cold
  memory image with the model's ring.

At the end of a test the block is drained and every counter and status
register is compared with the model.

Assertions
~~~~~~~~~~

Each unit has a checker module under ``rtl/sva``, bound to it in every
run. It must hold the handshake rules of the unit's ports, FIFO overflow and
underflow, and the unit's own invariants. Sequences are written without
``or``, ``within`` and ``[->N]``, which Verilator does not check, so that
the coverage run checks the same properties.

Unit testbenches
~~~~~~~~~~~~~~~~

Only the hardest units get a testbench of their own. Most of them drive
the unit's ports at random against a small model of the unit.

.. table:: Unit testbenches

   =============  ==============================================================  ========
   name           checks                                                           status
   =============  ==============================================================  ========
   regs           register map, legal ranges, counters, interrupts, Q_STOPPED     exists
   ingest         chunked buffer, overflow policies, record checks, reservations  exists
   frame_build    packed words, page chains, header words, CRC, commit            exists
   hot            page banks, link table, free list, reservation counters         exists
   tier           every port of the table at random, init sweep, hot queue        exists
   read_port      read path over a behavioral hot tier, pins, resume, SLVERR      exists
   crc            8-bit and 64-bit CRC-32 networks against zlib                   exists
   model          model self-test against hand-written frames and a bitwise CRC   exists
   common         FIFO, RAM wrappers, reset synchronizer and clock gate           exists
   ram_macro      RAM wrappers with the PDK's SRAM macro models behind them       exists
   tier_cases     the tiering model's commit-against-lookup and resume cases      exists
   ts_enc         timestamp and value codes, context across frames and at wrap    exists
   cam            match choice against a brute-force search, window sets, swap    exists
   migrate        bursts in flight, retries, FAULTED, ring allocation, eviction   exists
   power          Q-Channel policies, deny causes, time-outs, reset in handshake  exists
   cold_fetch     staging buffers, tags, CRC and header checks, prefetch          exists
   =============  ==============================================================  ========

Running the tests
~~~~~~~~~~~~~~~~~

Top-level tests are listed in ``dv/tests/tests.list``, each with a fixed
seed. A test marked ``random-start`` starts every flop and memory of
``kz_top`` from random values. The cycle watchdog fails a test that stops
making progress. A test that fails stays in the list, is named with its
reason in ``dv/known_issues.list``, and does not fail ``make test``.

Seed regression
~~~~~~~~~~~~~~~

``make regress SEEDS=N`` runs the random top-level tests on N seeds each
that the tests list does not use, ``JOBS`` at a time. It is not part of CI.
The tests are named in the Makefile (``REGRESS_TESTS``):

- ``raw_random`` and ``random_init``, the second from a random start drawn
  from the same seed,
- ``modes_random``, every mode and window with a reset in traffic,
- ``tiering_random``, migration with write errors, faults and requeues,
- ``cold_read`` and ``cold_errors``, cold reads and random read faults,
- ``q_deny``, Q-Channel requests under random policies and traffic,
- ``reset_traffic``.

Seed k of a test is 100000 * k plus a hash of the test name below 100000,
so the same N always gives the same runs. Each run has its own folder
``build/regress/<test>/<seed>``. The runs go seed by seed, so a regression
that is stopped early has still run every test. The summary gives per test
the runs and passes, the failing seeds with the first error line of each,
and ends with ``N passed, N failed``. ``make regress-report`` sums up the
runs that have ended while a regression is still going. A failing seed is
run again alone with ``make build/regress/<test>/<seed>/result``.

Clock gate check
~~~~~~~~~~~~~~~~

Every unit except the power controller runs on a gated clock, and a wake
term missing from an enable would show only in a functional test that
happens to need it. ``make gate-check`` runs each top-level test twice on
its seed, once with the design as it is and once with an always-open model
of the clock gate wrapper (``dv/gate/kz_icg_open.sv``, the same module
name and ports) in place of ``rtl/kz_icg.sv``. A recorder bound into the
testbench (``dv/gate/kz_gate_rec.sv``) writes every output port of
``kz_top`` at each falling clock edge to a text trace, one line per cycle
in which a port changed. The two traces must agree in every cycle and end
in the same cycle. The check fails at the first cycle where they differ,
and names the cycle and the ports with both values. A test that fails in
either run and a trace that is missing, unreadable or cut short fail it
too.

``GATE_TESTS`` selects the tests and defaults to every top-level test.
CI runs ``raw_random``, ``cold_read``, ``q_accept``, ``tiering_random``,
``ts_codes`` and ``irq_sources`` (``make gate-check-ci``). ``GATE_RTL``
names a copy of ``rtl/`` instead of the design, for a deliberate fault.

The first run over every top-level test found two wake terms missing from
the read path clock, both seen only in ``qactive_o``. The decompressor's
fetch went on reading ahead after a burst, and its stages went on decoding
ahead, while the unit reported itself idle (``cold_errors`` and
``rate_decode_cold_ts``). Both now keep the read clock running. A later
run over 99 tests found three more differences in ``qactive_o``
(``tiering_random_2``, ``ts_read_offsets`` and ``ts_read_cold``). The
decoders also make steps that take no payload byte (a time-series step
or an LZSS copy) and then take again. The decompressor now reports idle only
after a cycle in which neither decoder was busy, and all 103 top-level
tests agree in every cycle (``make gate-check``).

The kz_power checker restates each enable of the power controller, so a
term deleted there also fails an assertion. Wake terms inside a unit's idle
output are seen by this check alone. The decompressor's checker also
asserts that no decoder flags itself busy while the unit reports idle,
which catches a decoder flag left out of the idle output, but not a step
left out of a decoder's own flag. The faults below are deliberate test
bugs, each applied to a copy of ``rtl/`` and run with ``GATE_RTL``.

.. table:: Deliberate test bugs of the clock gate check

   ==========================================================  ==========================================================
   fault                                                       outcome
   ==========================================================  ==========================================================
   ``regs_event_i`` deleted from the register block enable     fails in all six CI tests, first at ``prdata_o``, and the
                                                               kz_power checker fires
   decompressor fetch ``quiet_o`` without its read-ahead term  ``cold_errors`` fails at ``qactive_o`` (the design before
                                                               the fix)
   guard term deleted from the cold fetch's idle output        not seen by ``cold_read`` or ``tiering_random``
   decompressor idle output with the take term in place of     ``tiering_random_2`` fails at ``qactive_o`` in cycle
   the decoder activity flag (the design before the fix)       131,740, and ``a_idle_still`` fires in both runs
   ==========================================================  ==========================================================

Tests
-----

.. table:: Top-level tests that exist

   ======================  ====================================================  ==============================================
   test                    drives                                                checks
   ======================  ====================================================  ==============================================
   raw_random              RAW records on many streams, random reads             read bytes, tier entries, counters
   frame_limit             frames exactly full at ``FRAME_LIMIT`` 256 and 4096   close by the limit, raw lengths, sequences
   timeout_flush           age timeout, ``TIMEOUT`` 0, flush of one and of all   close window, flush order, empty flush
   overflow_backpressure   a full buffer behind a waiting record                 ``TREADY`` low, nothing dropped
   overflow_drop           the same with drop oldest                             oldest undispatched record dropped, counted
   malformed               bad records, ``TID`` changes, disabled streams        every drop counter, ``DROP`` interrupt
   read_errors             every SLVERR case of the read slave, writes           beat responses, ``READ_ERRORS``, B response
   read_race               bursts held open while their stream commits more      pinned entries unchanged, bytes exact, a
                                                                                 missed lookup pins nothing
   slots_rollover          a stream's 17th frame while its first is read         17th frame opens, fails until migration exists
   pressure                every page held by open frames, illegal writes        pressure close, ``HOT_USAGE``, ``CFG_ERROR``
   hot_high                used pages crossing ``HOT_HIGH``                      ``HOT_HIGH`` interrupt
   register_map            every register, reset values, illegal writes          values, ``CFG_ERROR``, ``PSLVERR``
   dispatch_drop           records dropped at dispatch after a mode change       close before the drop, no open by a drop
   drop_announced          drop oldest while the next record is announced        announced record kept, no leaked
                                                                                 reservation
   reset_mid_frames        reset with frames open and reads held                 empty table, zero counters, fresh run exact
   reset_traffic           reset in mid-traffic, accesses right after it         no transfer in reset or sweep, ``INIT_DONE``
   random_init             raw_random from a random state of every flop          same as raw_random
   q_deny                  Q-Channel requests with and without traffic           answers by the rules, ``Q_STOPPED``, ``Q_DENY``
   rate_write              RAW records at full rate                              write rate against 0.95 bytes per cycle
   rate_read               sequential 1 KiB bursts over hot RAW frames           read rate against 0.95 bytes per cycle
   modes_random            16 streams in every mode and window, interleaved,     every frame bit for bit, CRC by zlib, bytes,
                           record errors, reads, a reset in traffic              counters, each mode and window seen
   lzss_windows            LZSS at each window on text, binary, repetitive       frames bit for bit, repeats at 200 and 400
                           data and blocks repeated at 200 and 400 bytes         bytes matched only inside the window
   lzss_matches            runs, short periods, distances ``W`` and ``W + 1``,   longest and nearest choice, cut at record
                           ties, length 34, records that continue a match        end, each case reached in the tokens
   ts_codes                residuals and zigzag values at every class edge       codes, grid kept, moved and re-anchored,
                                                                                 every class coded
   ts_wrap                 timestamps across 2^32, escapes across the wrap,      escape at the wrap, context across frames
                           negative and random steps, equal timestamps
   ts_lzss_segments        TS+LZSS records whose codes repeat                    no match past a segment, a match cut at a
                                                                                 segment end
   mode_change             ``MODE`` writes while frames are open and while       frame keeps its mode and window, checks use
                           records arrive                                        that mode, ``STREAM_STATUS``
   mode_size               TS and TS+LZSS records of the wrong size, open and    ``DROP_MODE``, no open by a drop, frames
                           closed frames                                         around the drops bit for bit
   rate_lzss               text-like logs at window 512, one stream, then a      LZSS input rate (Targets)
                           stream switch every 80-byte record
   rate_decode             sequential 1 KiB bursts over hot LZSS, TS and         decode rate per mode (Targets), bytes
                           TS+LZSS frames
   ts_bits                 fixed-period streams with exactly 5% of the samples   bits per timestamp parsed from the payloads
                           moved by 1 to 60 ticks either way, frames of 128,     the design wrote, every stream and the mean
                           256 and 512 records                                   of each frame size (Targets)
   ts_bits_streams         the same on 128 streams of periods 1 to 10^6 ticks,   every stream and the mean (Targets)
                           52 of them across 2^32
   cam_quarter             LZSS at each window                                   comparators enabled per cycle (Targets)
   pressure_modes          LZSS and TS+LZSS frames whose worst cases fill the    pressure close, waiting record goes on, the
                           hot tier                                              frame it enters closed last, no deadlock
   read_interleave         bursts alternating between two frames of LZSS,        bytes against the committed frames, rate
                           TS+LZSS and RAW; ``read_interleave_2`` on a second    printed with no target
                           seed
   ======================  ====================================================  ==============================================

The time-series corner tests drive residuals chosen through the model's own
state on a TS and a TS+LZSS stream at once. They check every frame bit for
bit and every byte read back, and each fails when the model did not take
the rule that its case names.

.. table:: Time-series corner tests

   ======================  ====================================================
   test                    cases
   ======================  ====================================================
   ts_jitter_pair          jitter on two samples in a row, inside a frame, across
                           an open and on a frame's first two records
   ts_reanchor_jitter      jitter just before, at and after a re-anchor by a
                           period change or a gap
   ts_period_change        steps of 1, 63, 64 and 65 ticks either way, tenfold,
                           to zero, on a frame's first and second record
   ts_class_edges          every residual class edge from the grid, after a
                           re-anchor and after isolated jitter
   ts_value_edges          every zigzag edge, values across 2^32, 70-bit records
   ts_time_back            timestamps going back a little, a lot, across 2^32,
                           twice in a row and at an open
   ts_open_reanchor        frames that open right after a re-anchor (zero,
                           negative, escaped and jittered start delta)
   ts_wrap_mid_frame       the wrap inside a frame on the grid, jittered, at a
                           re-anchor, and with the grid base below zero at open
   ts_ramps                19 ramp and near-ramp sequences worked out by hand
   ts_ramp_streams         ramps from learned deltas on many streams, and again
                           from a random start of every flop and memory
   ts_read_resume          time-series frames read back in short sequential
                           bursts that resume the decode
   ts_mode_switch          TS, RAW, TS+LZSS, LZSS and TS again on one stream,
                           with dropped records, the delta carried across
   ======================  ====================================================

The decode tests read frames coded from random records, whose time-series
codes are longer than the records, and text-like ones, through every window.
Each byte and response is checked against the model.

.. table:: Decode tests

   ======================  ====================================================  ==============================================
   test                    drives                                                checks
   ======================  ====================================================  ==============================================
   rate_decode_random      hot LZSS, TS and TS+LZSS frames of random records,    decode rate per mode (Targets), bytes
                           sequential bursts, ``RREADY`` high
   rate_decode_cold_ts     the same for cold TS and TS+LZSS frames after         decode rate per mode (Targets), bytes
                           ``MIGRATE_ALL``
   ts_read_offsets         reads at random offsets and lengths, narrow and       bytes, responses
                           unaligned bursts, ends at record and frame ends
   ts_read_resume_match    sequential bursts that stop inside a record and       bytes, resume reached inside a match
                           inside a match
   ts_read_interleave      bursts of several streams' frames interleaved, with   bytes, responses
                           R backpressure
   ts_read_cold            time-series frames read back from the cold tier       bytes, responses
   rate_ts_input           TS+LZSS records on one stream and with a switch       frames bit for bit, input rate printed with
                           every record, sensor-like and random                  no target
   ======================  ====================================================  ==============================================

``idle_activity`` has a testbench of its own, which drives the ports of a
netlist copy of the design instead of ``kz_top`` itself, because it must see
every flop bit and its enable (see Targets).

.. table:: Test of the idle activity target

   ======================  ====================================================  ==============================================
   test                    drives                                                checks
   ======================  ====================================================  ==============================================
   idle_activity           records in every mode, flushes, ``MIGRATE_ALL``       enabled flop bits per cycle in four idle
                           against an OKAY memory, host reads, then idle with    windows (Targets), flop bits against
                           frames open, with frames open and the age timeout     synthesis, bytes of hot and cold frames
                           on, with every frame committed, and after a           read back, no frame closed by age
                           migration and a cold read
   ======================  ====================================================  ==============================================

.. table:: Tests of the tiers

   ======================  ==================================================  ============================================  =======
   test                    drives                                              checks                                        status
   ======================  ==================================================  ============================================  =======
   migrate_basic           used pages past ``HOT_HIGH``, random memory         commit order, swap after every OKAY, then     exists
                           latency                                             free, no frame started below ``HOT_LOW``
   urgent_migration        a waiting reservation below ``HOT_HIGH`` (TS        urgent request starts migration, used pages   exists
                           frames reserve more than they write)                stay below ``HOT_HIGH``
   migrate_drain           every stream past its 16th frame, ``MIGRATE_ALL``   slots roll over, stall of a 17th frame        exists
                                                                               printed
   migrate_bursts          ``MIGRATE_ALL`` with write responses 300 to 400     8 bursts in flight reached, never more        exists
                           cycles late
   migrate_retry           SLVERR and DECERR on single bursts, one block       same blocks re-written, ``MIG_RETRIES``       exists
                           failing twice
   migrate_fault           a frame that always gets SLVERR, then ``REQUEUE``   FAULTED, read back hot, only its stream       exists
                           on it and on other entries                          blocked, ``DROP_BLOCKED``, interrupts
   migrate_read_slverr     host reads of frames whose migration gets SLVERR,   bytes from the hot pages and then the cold    exists
                           until the frame is COLD                             ring, OKAY beats
   migrate_read_resume     a burst held across the swap, sequential bursts     no byte from a reused page, bursts after the  exists
                           while the frame migrates and its pages are reused   swap served from the cold ring
   fault_after_open        the record of frame 16 waiting while frame 0        record dropped as blocked, no copy lost       exists
                           migrates and faults
   slow_stream             one slow and many fast streams on a large ring      no eviction while the ring has free blocks    exists
   eviction                ring wrap at ``COLD_BLOCKS`` 20, skipped blocks,    placement, overlap rule, pinned frame waits,  exists
                           a pin held by a read of a COLD frame, a failed      the pinned read's bytes, ``EVICTIONS``
                           attempt, retired copies
   fault_one_stream        one frame always failing while others migrate       only its stream blocked, others roll over     exists
   reset_migration         reset with write bursts in flight and a read held,  no master request in reset, ring restarts at  exists
                           memory reset with the block                         block 0, fresh run exact
   tiering_random          long random traffic on 24 streams in every mode     all three invariants, every eviction, every   exists
                           and window, with write errors, faults, requeues,    frame read back from the cold ring at the
                           hot and cold reads, random read faults on the cold  end, each burst of a failed fetch SLVERR and
                           port and a ring of 40 to 200 blocks,                counted in ``CRC_ERRORS``
                           ``MIGRATE_ALL`` at the end
   cold_read               COLD frames of every mode and window read in        bytes, beat answers past the raw length, a    exists
                           stream order and at random, beat sizes 0 to 2,      staged frame read again without a fetch,
                           unaligned starts, reads racing other migrations     every AR burst legal
   cold_errors             SLVERR and DECERR on every beat or on one, flipped  all beats SLVERR, one fetch per burst,        exists
                           payload, magic, CRC and last bits, headers of       exact ``CRC_ERRORS`` and ``READ_ERRORS``,
                           another sequence, raw length, stream or page        ``CRC_ERROR`` interrupt, the frame good once
                           count, faults past the frame's image, then random   the fault is gone, faults past it unseen,
                           read faults on single bursts, a flip anywhere in    each random burst judged by the latest fetch
                           the frame, header included                          of its frame before its first beat
   cold_header_bytes       one bit of each header byte 0 to 23 flipped on      SLVERR on the burst, ``CRC_ERRORS`` up by     exists
                           its way from the cold ring, the bit moving with     one, ``CRC_ERROR`` interrupt, the frame good
                           the byte, on COLD frames of every mode              once the flip is gone
   cold_stale_tag          a staged frame retired by sequence + 16, which      old sequence SLVERR with no fetch, new one    exists
                           then goes COLD in the same block, a staged frame    fetched and exact, evicted entry EMPTY and
                           evicted, repeated reads of a corrupted frame, a     SLVERR, a fetch on every read after a
                           prefetch whose frame is evicted and overwritten     failure, the racing prefetch counts nothing
                           while it runs
   cold_prefetch           sequential cold reads of RAW and LZSS streams, a    next frame fetched before its first burst, a  exists
                           corrupted next frame, back-to-back frames           failed prefetch counts nothing, same answers
   rate_cold               sequential 1 KiB bursts over COLD RAW and LZSS      cold decode rate against 0.95 bytes per       exists
                           frames of random data, read latency 30 to 50        cycle, bytes
   q_cold_fetch            ``qreqn_i`` falling with a demand fetch open, with  accept only after the fetch's last read       exists
                           a prefetch running, and with a fetch longer than    beat, no master read while stopped, deny on
                           ``Q_TIMEOUT``                                       the time-out, every read exact
   cold_demand_priority    a demand miss on a COLD frame while the prefetch    AR handshake to first R beat at most one      exists
                           of a 19-block frame runs, and the same miss         burst's time (read latency and 32 beats)
                           alone, cold read latency 40 cycles                  above the miss alone, bytes
   ======================  ==================================================  ============================================  =======

Every tiering test ends by closing all frames and, except where it checks
the watermark alone, with ``MIGRATE_ALL``. Each frame is then checked in the
tier that owns it: through the slave while it is HOT or FAULTED, and
through its cold image once it went COLD, was evicted or was retired. A
cold image is compared byte for byte with the model's frame, header and
CRC included. A test that needs a unit that is not built stays in the list
and is named in ``dv/known_issues.list``. Further seeds of ``tiering_random``
run under the names ``tiering_random_2`` and ``tiering_random_3``.

.. table:: Tests of power control and reset

   ======================  ==================================================  ==============================================  ========
   test                    drives                                              checks                                          status
   ======================  ==================================================  ==============================================  ========
   q_accept                ``Q_POLICY`` 2 with frames of every mode open on a  accept on edge 4, ports closed, ``Q_STOPPED``,    exists
                           quiet block, the clock stopped while accepted,      ``QACTIVE`` with the clock stopped, the same
                           records presented while stopped                     frames go on and decode exactly
   q_accept_age            ``Q_POLICY`` 2 accept with the age timeout set and  no close and ``QACTIVE`` low while stopped,     exists
                           the clock left running for three timeouts           every frame closed by age after the exit
   q_stopped_still         ``Q_POLICY`` 2 accept with frames open,             no output port moves, ``QACTIVE`` low, no       exists
                           ``TIMEOUT`` 200, the clock running for twenty       commit, counters kept, the age close later by
                           timeouts, and a run of the same records without     the stopped cycles, within two cycles
                           the stop
   q_wvalid_deny           ``WVALID`` with ``AWVALID`` low while a held read   deny one edge after ``WVALID``                  exists
                           keeps a request pending
   q_wvalid_active         ``WVALID`` alone while stopped, with the clock      ``QACTIVE`` high at once and while the beat     exists
                           stopped and running                                 waits, the beat taken after the exit
   q_apb_stopped           ``MODE``, ``CTRL``, ``TIMEOUT``, an illegal write   writes in force at once, ``irq_o`` follows,     exists
                           and ``IRQ_STATUS`` clears while stopped, then       commands held with ``QACTIVE`` high, nothing
                           ``FLUSH``, ``FLUSH_ALL``, ``MIGRATE_ALL``,          closed or moved while stopped, the fifth
                           ``REQUEUE`` of a FAULTED frame and a fifth          ignored with ``CFG_ERROR``, the four run in
                           command                                             order after the exit
   q_flush                 ``Q_POLICY`` 1 with 24 streams open, then records   every frame closed and committed before the     exists
                           still in the buffer at the request, then a short    accept, ``NEXT_SEQ`` kept
                           frame open on each of the 64 streams
   q_flush_deny            ``Q_POLICY`` 1 with 24 streams open, denied by an   frames open at the deny stay open, closed       exists
                           APB access while the flush runs                     ones stay closed, the next record opens a new
                                                                               frame only where one was closed
   q_deny_open             ``Q_POLICY`` 0 with a frame open, with none, and    deny on edge 4, accept with no frame open,      exists
                           with a frame opened by a buffered record            frames kept open after a deny
   q_deny_activity         ingest, AR, AW and APB activity while a held read   deny one edge after the valid, the transfer     exists
                           keeps a request pending, then write responses of    taken while denied, no deny on responses
                           migration while pending
   q_bursts                ``qreqn_i`` falls with 8 write bursts in flight,    accept only after the last B response, at most  exists
                           B responses 300 to 400 cycles late                  eight frames started ahead, frames still HOT,
                                                                               nothing moves while stopped
   q_timeout               a held read with ``Q_TIMEOUT`` 1, 2, 37, 300, a     deny on edge ``Q_TIMEOUT`` + 3, none at 0,      exists
                           random value and 4096, then 0                       accept once the read ends
   q_timeout_policy        a held read under ``Q_POLICY`` 0 and 1 with every   deny on edge ``Q_TIMEOUT`` + 3 under both       exists
                           frame closed, ``Q_TIMEOUT`` 20 to 400
   q_drop                  ``qreqn_i`` raised while a held read keeps the      no answer, run state kept, the next request     exists
                           request pending                                     accepted on edge 4
   q_full_hot              a 17th frame waiting for its slot, then a full hot  deny on the time-out, with ``Q_TIMEOUT`` 0      exists
                           tier with a record waiting for space, each with     the drains run and the request is accepted
                           the cold port stalled, then moving
   q_reset                 reset while stopped, denied, in the exit and        outputs return at once, accesses on every       exists
                           pending, ``qreqn_i`` kept low through one reset     port after the sweep, the kept request
                                                                               accepted after the sweep
   q_counters              accepts, denies, accesses around the answer's       ``Q_ACCEPTS``, ``Q_DENIES``, ``Q_DENY``         exists
                           cycle, ``IRQ_ENABLE`` and W1C writes                masked, set and cleared, read and clear in
                                                                               the answer's cycle
   irq_sources             each source of ``IRQ_STATUS`` raised twice by its   status bits, ``irq_o`` with ``IRQ_ENABLE`` on   exists
                           own event: drops, a deny, watermarks, a ring of     and off, cleared by one, kept by zero and by
                           20 blocks wrapping, a corrupted cold fetch, a       the other bits, the counter of each event
                           frame always failing, its stream blocked, illegal
                           writes, reads of an empty entry
   first_access            AXIS, AR, AW, APB and ``qreqn_i`` in the first      no transfer in the sweep, each access answered  exists
                           cycle after reset, then ``qreqn_i`` alone, then     after it, deny for the waiting APB access on
                           a quiet reset and traffic                           the block's edge 4, accept at the end of the
                                                                               sweep, ``QACTIVE`` high through the sweep
   reset_random            reset at random cycles of tiering_random            as reset_traffic, in every unit                 planned
   netlist_reset           the synthesized netlist started from X              control outputs known, one test passes          ``make gls``
   ======================  ==================================================  ==============================================  ========

Every Q-Channel test runs a watch that follows each request from the first
edge that samples ``qreqn_i`` low. It checks that no answer comes before the
first judged cycle has ended or after ``Q_TIMEOUT``, that a port valid in a
judged cycle is denied in the next one, that an accept leaves no read, slave
write or master burst open, and that the ports and the master requests stay
low while ``qacceptn_o`` is low. It also checks that ``qactive_o`` is high
within a picosecond of any port valid and in every cycle that follows a
taken beat or holds an open burst. The watch samples the ``q_outcome`` cover point at
every answer.

Corner cases and design review
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The corner cases of the requirements each have a test of their own.

.. table:: Corner cases

   ====================================================  ========================
   case                                                  test
   ====================================================  ========================
   matches that overlap the bytes being written          ``lzss_matches``
   a window or mode change requested mid-frame           ``mode_change``
   a delta-of-delta escape at timestamp wrap             ``ts_wrap``
   a host read of a frame whose migration gets SLVERR    ``migrate_read_slverr``
   ``qreqn_i`` falling with bursts in flight             ``q_bursts``
   ``qreqn_i`` falling while a cold fetch is open        ``q_cold_fetch``
   ====================================================  ========================

Reset of the block alone in mid-traffic is tested in ``reset_traffic`` and
``reset_random``. The AXIS source and the APB driver are not reset and keep
their requests up through it. The host reader and the cold memory are reset
with the block, as the interface specification assumes in section Reset.
An access is presented in the first cycle after reset ends and again in the
first cycle after the sweep.

.. table:: Design review findings and their tests

   =====  ======================================================================
   id     tests
   =====  ======================================================================
   DR-1   ``ts_bits``, ``ts_codes``, model self-test
   DR-2   ``rate_lzss`` with a stream switch every record
   DR-3   ``lzss_windows``, ``lzss_matches``, ``modes_random``
   DR-4   ``read_race``, ``migrate_read_resume``
   DR-5   ``eviction``, tiering model
   DR-6   ``migrate_fault``, tiering model
   DR-7   ``pressure``, ``pressure_modes``
   DR-8   ``q_full_hot``
   DR-9   ``overflow_drop``
   DR-10  ``cold_prefetch``, ``rate_cold``
   DR-11  ``malformed``, ``mode_change``, ``mode_size``
   DR-12  ``malformed``
   DR-13  ``pressure``, ``urgent_migration``, regs unit test
   DR-14  ``cold_stale_tag``, ``cold_errors``
   DR-15  ``reset_traffic``, ``reset_migration``
   DR-16  ``rate_read``, ``read_interleave``
   R-1    ``fault_after_open``, tiering model
   R-2    ``slow_stream``
   R-3    ``drop_announced``, ingest unit test
   R-4    ``q_accept``
   =====  ======================================================================

Targets
-------

The figures are the targets of the requirements. The tests that measure
them print each figure with its make target and fail when it is missed.

.. table:: Targets and how they are measured

   ==========================  ===============  ======================================================================
   target                      figure           measurement
   ==========================  ===============  ======================================================================
   LZSS input at window 512    >= 0.95 B/cycle  record bytes from the first beat to the last commit, text-like logs,
                                                free pages throughout
   decode                      >= 0.95 B/cycle  bytes from the first AR handshake to the last ``RLAST``, sequential
                                                bursts of one frame after another
   bits per timestamp          <= 1.5           timestamp code bits per record in the hardware's payload, periods 1 to
                                                10^6 ticks, 128 to 512 records per frame, 5% of samples off by 1 to
                                                60 ticks either way
   idle flop activity          <= 2%            flop bits enabled per cycle, ingest idle and no migration due
   128-byte window             <= 1/4           CAM comparators enabled per cycle at window code 0
   ==========================  ===============  ======================================================================

The text-like logs of ``rate_lzss`` are generated by the testbench from a
fixed vocabulary of event words, numbers and timestamps on a fixed seed.

A flop bit counts as enabled in a cycle when its clock rises and its
register enable is asserted. No probe sits in the design. The synthesis
front end (yosys with its slang reader) reads the RTL as synthesis does,
flattens it and turns each register's load condition into a flop enable.
The SRAM macros and the clock gate cells stay black boxes, and the smaller
arrays become flops. A script adds a counter beside each group of flops
that shares a clock net and an enable, and the simulator runs this netlist
with the PDK's SRAM models and a model of the clock gate cell, so a stopped
gated clock counts nothing. An unknown enable counts as asserted. After the
traffic, the testbench waits until ``qactive_o`` has been low for 64 cycles,
and 256 cycles later it measures 4,096 cycles. It does so in four windows:

- ``open``, with frames open on seven streams and ``TIMEOUT`` at 0,
- ``timeout``, the same frames open with ``TIMEOUT`` at 1,000,000 cycles, so
  that the age epoch counts through the window but closes no frame,
- ``committed``, after a flush, with every frame committed and ``TIMEOUT``
  at 0,
- ``cold``, after ``MIGRATE_ALL`` has moved every frame and two cold reads,
  one of them with a prefetch, have ended.

Each window is held to the target on its own, by its worst cycle, taken over
the smaller of the counted and the synthesized flop bits. The mean of each
window, each unit's share and the registers that were enabled are printed
too. The test also fails when the age epoch did not count in the
``timeout`` window, when a frame closed in it, or when hot pages are still
in use in the ``cold`` window.

The flop bits counted are checked against a whole-design synthesis that the
test runs beside the simulation. For each unit the count must lie between
the flops that synthesis kept, less the bits that it merged, and the
register bits that it read from the RTL. The front end removes constant,
unread and duplicate bits less thoroughly than synthesis and may merge
another choice of equal bits, so the counts differ a little, while a unit or
an array left out falls below the lower bound. A failed synthesis, netlist
build or simulation fails the test. Comparators are counted from the CAM's
bank enables.

Cover points
------------

The covergroups of the top-level testbench are members of one class
(``kz_coverage`` in ``dv/tb/kz_tb_cov.svh``). They are sampled only from the
testbench's own classes, never from the RTL: the frame monitor and the
model's frame at each commit, the APB driver at the end of each access, the
host reader at the last beat of each burst, the cold memory at each write
response and fetch, the Q-Channel driver at each edge, and the record
source at the end of each stall. They use plain coverpoints and crosses,
because Verilator ignores ``binsof`` and returns 0 from ``get_coverage()``.
Bins are therefore read one by one from the coverage data, not as a
percentage.

.. table:: Covergroups

   ================  ===================================  ==============================================================
   covergroup        sampled                              bins
   ================  ===================================  ==============================================================
   frame_cg          each committed frame                 mode crossed with window (128, 256, 512), close cause: limit,
                                                          age, flush, Q-Channel flush, pressure
   match_cg          each match of an LZSS or TS+LZSS     length 3, 4 to 8, 9 to 16, 17 to 33, 34, distance 1, 2 to 15,
                     frame, from the model's payload      16 to W - 1 and W, each crossed with the window
   literal_cg        each run of literals                 1, 2 to 7, 8 and more
   boundary_cg       each match that ends on a record     record end (LZSS), segment end (TS+LZSS)
                     or segment end
   ts_cg             each record of a TS or TS+LZSS       residual class 0, 7, 9, 12 and 32 bits, value class 0, 8, 16
                     frame, replayed through the model    and 32 bits, a 32-bit wrap, a timestamp below the previous one
   change_cg         each legal ``MODE`` write            mode, window or enable changed while the stream has records
                                                          not yet in a committed frame
   overflow_cg       each stall of the record port and    stall of 1, 2 to 15 and 16 or more cycles, under either
                     each read of ``DROP_OVERFLOW``       ``OVF_DROP``, drop-oldest seen
   read_cg           each burst on the read slave         type, size, aligned or not, 1, 2 to 15, 16, 17 to 255 and 256
                                                          beats, all OKAY, all SLVERR or mixed, size crossed with
                                                          alignment, type crossed with the answer
   read_cause_cg     each checked burst with an error     illegal type or size, entry miss, bytes past the raw length
   bresp_cg          each write response on the master    OKAY, SLVERR and DECERR, each crossed with the failures of the
                                                          frame before it (0, 1, 2, 3 or more) and with FAULTED after it
   fetch_cg          the last block of each cold fetch    good, CRC, header, SLVERR, DECERR
   prefetch_cg       each read in ``cold_prefetch`` of    hit, miss
                     a frame already staged, each cold
                     fetch
   q_cg              each Q-Channel answer                ``Q_POLICY`` 0, 1 and 2 crossed with accept, deny and time-out
   q_bursts_cg       each fall of ``qreqn_i``             0 to 8 master write bursts in flight
   irq_cg            each read of ``IRQ_STATUS``          every one of the nine sources set
   ================  ===================================  ==============================================================

Some points cannot be seen at the ports and are derived from what the
testbench does see:

- The close cause of a frame is taken from the record log. It is the limit
  when the stream's next record would not have fitted, a flush when a flush
  command named the stream while it had records waiting, a Q-Channel flush
  when ``qreqn_i`` is low under ``Q_POLICY`` 1, the age timeout when
  ``TIMEOUT`` is set and the stream has no record waiting, and pressure when a
  record of any stream waits. A frame that fits none of these has no bin
  and is counted as unexplained in the line that the common final check
  prints. The order is a heuristic, so a timeout close that races a new
  record of its stream can count as pressure.
- A prefetch hit is a read in ``cold_prefetch`` of a later COLD frame for
  which the cold memory saw no AR. A miss is a cold fetch that ends while a
  host burst of the same frame is still outstanding, so that the read found
  no staged copy.
- A drop-oldest event is a read of the ``DROP_OVERFLOW`` counter that has
  moved since the last read.
- A time-out deny is a deny on edge ``Q_TIMEOUT + 3``, counted from the
  first edge that samples ``qreqn_i`` low. Any other deny counts as a deny.
- A ``MODE`` change is mid-frame when the stream has records taken at the
  port that no committed frame holds yet.

A match never runs past a record end in LZSS or a segment end in TS+LZSS,
so a boundary inside a match is a fault that the comparison with the model
catches. The boundary bins therefore count matches that end exactly on one.

``make cover-points`` builds the testbench in Verilator with
``--coverage-user``, runs the cover set of tests (``COVER_TESTS``), each
with its own data file, merges the files and lists every bin as hit or
missed with ``util/cover_bins.py``. The listing is kept in
``build/cover/bins.txt`` and ends with the count of bins hit. The target
fails when a test fails that is not a known issue, the data cannot be read,
a covergroup of ``kz_coverage`` has no data, or a bin is missed without its
reason in the table below. The cover set of 38 tests hits 164 of the 181
bins (``make cover-points``), and the other 17 are listed below.
``make coverage`` lists the bins of its own merged data, from every test,
in the same way. The covergroups also build and sample in the simulator in
every test, which writes no coverage data.

The bins below are missed by the cover set. The first group cannot be hit,
because the specification rules the case out. The second group is a gap in
the tests, which we leave open for now.

.. table:: Missed bins

   ===================================================  ====================================================================
   bin                                                  reason
   ===================================================  ====================================================================
   ``read_cg.size_alignment.one_byte_x_unaligned``      a one-byte beat is always aligned
   ``read_cg.type_result.fixed_x_okay``                 every beat of a FIXED burst is SLVERR
   ``read_cg.type_result.fixed_x_part``                 every beat of a FIXED burst is SLVERR
   ``read_cg.type_result.wrap_x_okay``                  every beat of a WRAP burst is SLVERR
   ``read_cg.type_result.wrap_x_part``                  every beat of a WRAP burst is SLVERR
   ``read_cg.type_result.reserved_x_okay``              every beat of a burst of type 3 is SLVERR
   ``read_cg.type_result.reserved_x_part``              every beat of a burst of type 3 is SLVERR
   ``read_cg.size_alignment.above_x_unaligned``         gap: no test issues an ``ARSIZE`` above 2 at an unaligned address
   ``bresp_cg.resp_retries.decerr_x_two``               gap: no frame takes a DECERR after two earlier failures
   ``bresp_cg.resp_retries.decerr_x_three_up``          gap: as above
   ``bresp_cg.resp_faulted.decerr_x_yes``               gap: the tests that fault a frame use SLVERR
   ``q_bursts_cg.bursts.count[1]``                      gap: requests fall with 0, 3 or 8 write bursts in flight
   ``q_bursts_cg.bursts.count[2]``                      gap: as above
   ``q_bursts_cg.bursts.count[4]``                      gap: as above
   ``q_bursts_cg.bursts.count[5]``                      gap: as above
   ``q_bursts_cg.bursts.count[6]``                      gap: as above
   ``q_bursts_cg.bursts.count[7]``                      gap: as above
   ===================================================  ====================================================================

The ``q_outcome`` and ``cold_fetch`` covergroups of the Q-Channel watch and
the cold memory predate these. They sample an enumeration with automatic
bins, so most of their bins are values that are never drawn, and the listing
leaves them out of the count.

The cover points below are planned and not built yet.

.. table:: Planned cover points

   ====================  ==============================================  ===================================================
   name                  sampled                                         bins
   ====================  ==============================================  ===================================================
   record_length         record length and frame mode at dispatch        4, 5 to 7, 8, 9 to 31, 32, 33 to 255, 256, per mode
   tkeep                 ``TKEEP`` of the last beat                      each legal pattern, illegal, on a middle beat
   tid_change            ``TID`` change before ``TLAST``                 after the first beat, later
   drop_reason           every record drop                               format, TID, mode, disabled, overflow, blocked
   frames_per_stream     frames committed per stream                     0, 1, 2 to 15, 16, 17 and more
   frame_pages           pages of a committed frame                      1, 2 to 4, 5 to 16, 17 to 20
   straddle              a beat across the raw length                    one, two and three bytes inside
   ar_outstanding        AR requests held by the read port               0 to 4
   reservation_wait      a record waiting for pages                      short, long, ended by commit, by pressure close
   pressure_close        frames closed by pressure in a row              1, 2 to 4, more
   stream_switch         stream of consecutive dispatched records        same, different, different every record
   illegal_write         register and cause of a ``CFG_ERROR``           every checked field, low and high side
   migration             outcome of each frame's migration               clean, retried, faulted, requeued
   eviction              cause of each eviction                          overlap, wrap, waited for a pin
   ====================  ==============================================  ===================================================

The ``cover-points`` target does not read these yet.

Line and branch coverage
------------------------

The simulator counts no coverage, so line and branch coverage are measured
in Verilator. ``make coverage`` builds the top-level testbench and each unit
testbench with ``--coverage-line`` and ``--coverage-user``, with the checkers
bound as in the simulator, and runs every top-level test of the tests list
and every unit test once on its fixed seed. Top-level tests start from random
flop and memory values as in ``test-verilator``, and unit tests from zero.
Each run writes its own data file. ``util/coverage.py`` merges them
with ``verilator_coverage`` into ``build/coverage/merged.dat``, which the
cover point report reads too, and writes an lcov file beside it.

Verilator places a line point on each block of statements in a procedural
block or a function, and a branch point on each arm of an ``if`` and of a
conditional operator. We count:

- a line as covered when a point that spans it was hit, in any instance and
  in any test,
- as branches, both arms of every ``if`` (the first arm of an ``else if``
  chain, which Verilator marks as a line point, included), both arms of every
  conditional operator and every case item.

Continuous assignments carry no point, so the 1,254 ``assign`` statements
of the design are measured by neither figure. Nor is code that no
elaborated instance holds, such as a generate branch that no parameter set
selects. A unit is the set of files
``rtl/kz_<unit>*.sv`` of a unit in the Makefile's ``RTL_UNITS``. The shared
blocks and ``kz_top`` form one more group. The checkers and the testbench
are not counted.

The target is 90% of the lines and 90% of the branches of every unit. The
report prints each unit, the whole design and the number of excluded
points. It fails when a test fails or leaves no data file, when a unit has
no points in the data, when an RTL file belongs to no unit, when an
exclusion does not hold and when a unit misses the target. The lines that no
test reached are shown by ``verilator_coverage --annotate`` on the merged
file.

Exclusions
~~~~~~~~~~

A point is excluded only when no input can reach it. Each one is listed
with its reason in ``dv/coverage_exclusions.list``, by file, line or range,
kind of point and a piece of the source line. The report fails when that
piece is not on the line, when there is no such point and when an excluded
point was hit, so an entry must be rewritten when the RTL moves. The list
holds three kinds of point:

- the handling of unknown controls in the behavioral RAM models, which a
  two-state simulator never enters,
- the default arm of a case whose states fill the state register,
- the idle arm of a register behind a clock gate that is enabled by the
  register's own load condition.

Figures
~~~~~~~

.. table:: Line and branch coverage, measured by ``make coverage``

   ===========  ==============  ======  ==============  ======
   group        lines           hit     branches        hit
   ===========  ==============  ======  ==============  ======
   shared       36 of 36        100.0%  50 of 50        100.0%
   regs         119 of 119      100.0%  123 of 123      100.0%
   power        36 of 36        100.0%  26 of 26        100.0%
   ingest       462 of 462      100.0%  280 of 282      99.3%
   ts_enc       186 of 186      100.0%  131 of 131      100.0%
   cam          214 of 214      100.0%  159 of 159      100.0%
   frame_build  166 of 166      100.0%  144 of 144      100.0%
   hot          42 of 42        100.0%  50 of 50        100.0%
   tier         101 of 101      100.0%  46 of 46        100.0%
   migrate      354 of 354      100.0%  289 of 289      100.0%
   read_port    112 of 112      100.0%  89 of 89        100.0%
   decomp       543 of 543      100.0%  425 of 425      100.0%
   cold_fetch   198 of 198      100.0%  182 of 182      100.0%
   design       2,569 of 2,569  100.0%  1,994 of 1,996  99.9%
   ===========  ==============  ======  ==============  ======

The run excluded 14 lines and 12 branches. The figures are from the data of
one ``make coverage`` run on this release, in which all 115 tests passed.
The report of that run stopped on two exclusions whose lines had moved, and
it was run again on the same data once the exclusion file was updated.

Two branches stay open. One arm of the nested conditional that forms
``load_space_ok`` in ``kz_ingest_class`` was not taken and has not been
analysed. The other stays open on purpose. The arm of the record length check in
``kz_ingest_class`` that handles the TS modes returns from its function, and
Verilator 5.052 does not count an ``if`` arm that ends in a ``return`` (a
small case counted 0 for an arm taken 8 times). ``mode_size`` can only pass
when that arm runs, so the hole is a counting fault. It is left in the
figure rather than excluded. The fault can only hide hits, never add them.

Tests in Verilator
~~~~~~~~~~~~~~~~~~

Every unit test and every top-level test runs in Verilator and passes
there. ``idle_activity`` is left out, because it simulates a synthesized
netlist and has no RTL lines to count. Two differences from the simulator
shape the testbench:

- Of two non-blocking writes to one variable in a time step with an event
  control between them, Verilator 5.052 keeps the first. A valid that one
  beat lowers and the next raises again in the same step therefore stays
  low, so a driver sets each signal once per time step. The migration unit
  test was changed this way.
- Verilator has two states only. The RAM scoreboards of the ``common`` and
  ``ram_macro`` unit tests expect the X of a word never written, and of the
  read data after a write, to match an X of their own. The unit tests are
  therefore built with every X as zero, where these checks hold but test
  nothing.

Formal proofs
-------------

SymbiYosys proves, at the smallest sizes that each unit's parameters
allow, what simulation misses most easily:

- tier-table ownership with the migration unit as the table's client, in
  which every table write is a step of the entry states of the
  specification, a COLD entry follows an OKAY answer to every burst of the
  frame, and hot pages are freed only after that swap and are never held by
  two entries,
- the CAM's longest and nearest choice against a brute-force search of a
  16-byte window,
- order, no loss and no duplication in the ingest and hot-tier free lists,
  the hot queue and the read port's AR queue,
- an answer to every Q-Channel request within a nonzero ``Q_TIMEOUT`` plus
  the synchronizer delay.

Yosys reads only immediate assertions and clocked properties of one
expression, so each formal property is written that way in a harness beside
the checker, with its history held in harness flops. The same property is
also written as concurrent SVA in the unit's checker and runs in every
simulation. A bounded proof states its depth, which must cover a full pass
of the state it checks. An undecided or timed-out proof fails.

The CAM choice proof runs on a CAM of four 4-byte banks (a 16-byte window,
with windows of 4, 8 and 16 bytes in place of 128, 256 and 512) with one
stream and bytes of two bits. The harness does not search every distance
at once. A free input picks one coded byte, and a register that is never
written holds a free distance, so a proof for the picked byte and that
distance holds for every byte and every distance. The harness keeps its
own copy of the window, follows the run of equal bytes at the chosen
distance from the picked byte (up to 34 bytes and the end of the record),
and checks the token that starts at the picked byte:

- a match at the chosen distance has exactly the run's length,
- a match farther back than the chosen distance is longer than the run
  there, and a nearer one is at least as long, which is the nearest of
  the longest,
- a literal carries the picked byte, and the run at the chosen distance is
  shorter than 3,
- a distance counts only within the window and the bytes of the frame
  before the picked byte, and the token is decided only once the run has
  ended.

The same token is checked again where it leaves the CAM, after the output
queue. The proof is 1-step induction (``smtbmc`` with bitwuzla, depth 2)
over the choice and a set of asserted lemmas that tie the CAM's window,
match vectors, pipeline and output queue to the harness's copy, and it
took 21 s. None of them is assumed. A cover task reaches a checked match,
a longest match, a literal and a checked beat at the output. The history
memory outputs are cut free, which only adds behaviour, and the frame facts
of OPEN and CLOSE, passing beats and a second stream are left out. The
clock gate cell is a wire in this proof, which is exact because every
register behind it has its own enable. Copies of the design with a
priority encoder that takes the farther half on a tie, or with a match
stage that never extends a match (deliberate test bugs), fail the
induction, and bounded runs give their traces at steps 13 and 9.

The tier ownership proof runs the tier table and the migration unit
together, at a table of 2 entries with a 2-deep hot queue and an allocation
list of 2 nodes (the parameters ``TABLE_FRAMES`` and ``QUEUE_DEPTH``), a
cold ring of 4 blocks, 4 hot pages and frames of one or two pages. The
burst engine (``kz_migrate_axi``) is cut out. In its place the harness keeps
a model of the engine's contract with the frame slots, and that model is
the proof's only assumption:

- the engine takes one frame at a time and starts its pages in order, one
  burst each, to consecutive blocks from the frame's first block,
- it answers bursts in start order, and a burst that failed within the
  retry limit is re-issued before another page starts,
- at most 8 bursts are in flight or waiting, and a frame whose slot has
  failed past the limit is skipped.

The other clients are models whose inputs are made legal rather than
assumed. The frame builder commits a frame of free pages into an EMPTY or
COLD entry, as the classifier opens a frame only then. The read pins take
any value in every cycle. Requeue and MIGRATE_ALL commands, urgent
requests, drains and the Q-Channel hold are free. The retry limit is 0 or 1
and the watermark is off, so migration starts on the other triggers. The
ring of 4 blocks is below the register's lower limit of 20, and every frame
here has one or two pages, so a frame still fits the ring twice over.

The harness keeps a copy of the table from the RAM's write port, the state
of each hot page (free, owned by an entry, or swapped and waiting for its
free) and, for each cold block, whether the newest burst to it since the
frame's take was answered OKAY. It asserts:

- every table write after the sweep lands in the table and is one step of
  the specification (HOT from EMPTY, COLD or FAULTED, MIGRATING from HOT,
  COLD or FAULTED from MIGRATING, EMPTY from COLD),
- a HOT, MIGRATING or FAULTED write names a chain of pages that the entry
  owns, and a write by migration keeps the frame's sequence, length, pages
  and, except for COLD, its chain,
- a COLD write places the frame inside the ring, every block of the frame
  was answered OKAY and none has a burst open, and the entry still owns its
  pages, which then count as swapped,
- the migration unit frees only a chain of swapped pages of one frame,
- in every cycle each live entry owns its own chain, so no page is held by
  two entries.

The proof is bounded model checking (``abc bmc3``) to a depth of 26 cycles
from reset, and ``make formal`` took 237 s and 293 s for it in two runs on
the shared machine. Within that depth the cover task (``smtbmc`` with yices,
149 s to 165 s) reaches a
take at step 16, a COLD swap and a FAULTED write at step 21, and a free and
a commit that retires a COLD frame at step 24. Covers of an eviction and of
a requeue were not reached by step 25 and were taken out, so the bound
holds one frame's way from commit to free. Eviction, the allocation list, a
second frame's swap and the ring's wrap are left to the simulation and the
Murphi model. The hot tier's link table, the page reads and the master port
are outside the proof. Deeper runs grow quickly (step 25 alone took about
two minutes), so a proof by induction would be needed for a full pass of
the ring. With the CAM proof, ``make formal`` took 8 to 9 minutes.

The same rules run in every top-level simulation as concurrent assertions.
``kz_tier_own_chk`` is bound at the top, because the unit benches drive the
table with any entries. It checks the state steps, the chain shape of live
writes, the frame kept by migration writes, and that no page ends the
chains of two live entries (pages inside a chain are not seen at the
table). ``kz_migrate_chk`` checks that every COLD write is the swap of the
oldest slot with one OKAY answer for each page and lies inside the ring,
and that only the pages of a frame written COLD are freed.

Copies of the design with these deliberate test bugs fail the proof:

.. table:: Planted bugs of the tier ownership proof

   ======================  =================================================  ==========================
   bug                     change in the copy                                 first failing check
   ======================  =================================================  ==========================
   cold_on_fault           a frame that failed past its retries goes COLD     step 21, COLD write
   retry_counted_done      a failed burst that will be re-issued counts as    step 21, COLD write
                           answered
   free_before_swap        the frame's chain is queued for its free at the    step 19, free
                           take
   free_on_fault           a FAULTED frame's pages are freed                  step 24, free
   ======================  =================================================  ==========================

``dv/formal/tier/planted.py`` applies each bug to a copy under ``build`` and
runs the proof there. In simulation, the eviction test on the
``cold_on_fault`` copy stops at the migration checker's COLD write check, as
well as at the scoreboard.

The tiering protocol has a Murphi model of one stream with two entries,
sequences modulo 4, three hot pages, frames of up to two pages, three cold
blocks, two pins and a retry limit of 1. It checks that every committed
frame is held by its tier, that no page is lost or shared, that HOT entries
and the hot queue agree, that pinned frames stay in place and that the
stream can always open another frame. Its cover statements ask that a
fault, an eviction, a wait for a pin and the ring wrap be reachable, so that
no check passes for lack of a case. ``make model`` runs it outside CI with
a limit of five minutes, and it explored 3,662,689 states in 70 s on eight
threads. It leaves out more than one stream, the records inside a frame and
the timing of the tier-table port. A second model, of that port cycle by
cycle, is planned with the migration unit, because migration and eviction
read an entry and write it later. Each counterexample that a model finds
becomes a test.

We tried a version with two streams, with streams and pages as scalarsets so
that symmetric states are explored once, and with the drain targets kept per
entry as the migration unit keeps them. Run by hand on two threads of the
shared machine, none of its sizes finished within five minutes, so the model
keeps one stream:

- two entries a stream: 5.7 million states after eight minutes, with more
  than 420,000 still queued in each thread,
- one entry a stream: 7.2 million states after eight minutes, with more
  than 300,000 queued in each thread,
- one entry a stream and two hot pages: 3.7 million states at the
  five-minute limit, with more than 110,000 queued in each thread.

The one-stream model checks its liveness property only after the last state,
which took 48 of its 70 s, so the two-stream runs were further from the end
than their counts suggest. None of these runs found an error before it was
stopped.

.. table:: Counterexamples of the tiering model and their tests

   =====  ========================================================================  =======================
   case   what went wrong before the rule was fixed                                 test
   =====  ========================================================================  =======================
   C1     a frame faulted after its successor opened and was retired                ``fault_after_open``
   C2     a requeue while a stream waited on its drain left no trigger              ``migrate_fault``
   C3     the full eviction FIFO evicted a COLD frame whose blocks were not reused  ``slow_stream``
   C4     a wrap skipped a FIFO record and overwrote a COLD frame                   ``eviction``
   C5     a lookup pinned the occupant between a commit's read and write            ``tier_cases`` (exists)
   C6     resume state served another frame after a sequence wrap                   ``tier_cases`` (exists)
   C7     a requeue of a HOT frame queued it twice                                  ``migrate_fault``
   C8     a free released the pages of a pinned frame                               ``migrate_read_resume``
   C9     an eviction emptied a pinned COLD entry                                   ``eviction``
   C10    an eviction without the start-block compare removed a good copy           ``eviction``
   =====  ========================================================================  =======================


Mutation testing
----------------

Thirty one-line faults are planted, each in a copy of the RTL. A script
draws the lines once with ``shuf`` across the units, half of them in control
logic, and picks each fault from a fixed list of operators (an inverted
condition, a swapped comparison, a constant off by one, a stuck enable). One
table holds the old text, the new text and the test that must catch it, and
says that these are deliberate test bugs. The table is committed before any
run, a row leaves it only if it does not build or its line is gone, and
later draws only add rows.

A fault is killed when its test fails by an assertion, a scoreboard
mismatch or the cycle watchdog, never by a build error or a wall-clock
time-out. A survivor gets a new test or is proved equivalent with eqy or
mcy, and at most two are waived, each with a reason. A unit's share joins
CI in the change where the unit's own tests first pass.

Netlist checks
--------------

The synthesized netlist is checked twice outside CI, by a proof and by
simulation.

``make eq`` proves the netlist of ``make synth`` equal to the RTL with the
equivalence checker, guided by the inner stages of the same synthesis run.
The SRAM macros are compared at their pins. The proof takes the whole
design at once, so every unit is in it. Registers are not paired by name,
and every start state of the netlist must act as some start state of the
RTL. Where
the RTL reads past the end of an array (two reads in ``kz_cam_out`` and one
in ``kz_migrate``), its value is left free. The routed netlist of
``make pnr`` is proved against the synthesized one in a second job. Only a
proof passes. A difference, no answer within the budget or a missing input
fails the target, and the reason is printed beside the job.

``make gls`` runs eight top-level tests on a gate netlist with the PDK's
cell models, without timing. The netlist comes from a second synthesis run
in which every unit keeps its ports as written, because the frame monitor
of the testbench reads the write port of the hot tier and the commit port
of the tier table, and the rate counters read the links of the encode path.
Inside a unit the netlist is optimized as usual. The SRAM macros run on our
own behavioural models at their pins, which spoil the data on an unknown
control and on a read of the word that the other port writes. Every flop
and memory starts unknown, and only the reset port clears them. A watch
bound to the top fails the test when a control output is unknown after the
reset, or a bus is unknown while its valid is high.

.. table:: Gate-level tests

   ==================  ======================================
   test                case
   ==================  ======================================
   raw_random          RAW frames
   lzss_windows        LZSS at each window
   ts_lzss_segments    TS+LZSS
   migrate_retry       a migration with a retry
   cold_read           a cold read
   q_deny_open         Q-Channel accept under ``Q_POLICY`` 0
   q_flush             Q-Channel accept under ``Q_POLICY`` 1
   q_accept            Q-Channel accept under ``Q_POLICY`` 2
   ==================  ======================================

.. table:: Netlist results of this release

   =====================================  ==============================================  ================
   check                                  result                                          measured by
   =====================================  ==============================================  ================
   routed netlist against the netlist of  proved in 29 s                                  ``make eq``
   synthesis
   whole design against the RTL           no answer within the 3,600 s budget, on the     ``make eq``
                                          design before the last changes of this release
   the same from 4 cycles of reset        a difference at ``s_axi_rresp_o[0]`` after 9    run by hand
                                          cycles (1,993 s), and again with clock edges
                                          at the end of a clear left out (1,110 s), on
                                          the same earlier design
   each unit's own netlist against its    all twelve proved, ``kz_tier`` in 148 s,        ``make eq-units``
   RTL                                    ``kz_cam`` in 56 s, the others within 25 s
   eight gate-level tests                 all passed, 8 s (``q_deny_open``) to 154 s      ``make gls``
                                          (``cold_read``) each
   =====================================  ==============================================  ================

The times were taken on a shared machine. The whole-design
job of ``make eq`` was run with the job that the target writes, but by hand
in its own folder, and once more with both designs compared from four cycles
of reset. The difference from reset is not explained yet. The checker left
1,176 registers of the RTL without a partner in the netlist and gives only a
partial trace, and the gate-level tests, which read back every frame through
the slave, pass on the netlist with unit borders kept. Until the difference
is understood, the netlist that is laid out is not proved equal to the RTL.
The unit netlists of ``make synth-units`` are built from each unit's files
alone, so ``eq-units`` does not prove the netlist that is laid out, and the
reset synchronizer and clock gates that ``kz_top`` holds itself are in no
unit. A copy of the gate netlist with one read data bit of the slave driven
unknown failed ``q_deny_open`` on the watch, so the watch can fail.

Tests that read a net inside a unit cannot run on the netlist:
``cam_quarter`` counts the CAM's enabled comparator banks through a probe
bound into ``kz_cam``, and the unit tests drive units alone. The bound
checkers of ``rtl/sva`` name internal signals too and are left out.

Sign-off
--------

.. table:: Make targets

   ==============  ==================================================================  ================
   target          checks                                                              when
   ==============  ==================================================================  ================
   lint            Verilator ``-Wall`` and slang, with and without the checkers        CI, now
   elab            no unintended latch, loop, undriven or multiply driven net          CI, now
   test            unit and top-level tests, assertions on, targets measured           CI, now
   test-verilator  twelve top-level tests run in Verilator from a random start         CI, now
   coverage        90% of lines and branches, required cover point bins hit            outside CI, now
   cover-points    covergroup bins of the cover set, each hit or missed with a reason  outside CI, now
   formal          the SymbiYosys proofs above (the CAM choice and tier ownership      CI, now
                   proofs exist)
   mutants         every fault of the table killed, proved equivalent or waived        CI, now
   model           the Murphi models                                                   outside CI, now
   synth           the full design synthesized and timed                               outside CI, now
   eq              synthesized netlist equal to the RTL, routed netlist equal to it    outside CI, now
   gls             eight top-level tests on the gate netlist from unknown values       outside CI, now
   pnr             routed, setup slack of at least 0 at the slow corner and hold       outside CI, now
                   slack of at least 0 at the fast corner with extracted parasitics,
                   no router DRC violation
   ==============  ==================================================================  ================

Every lint waiver and coverage exclusion carries its reason. Every unit
now runs at the top level, and CI runs ``lint``, ``elab``, ``test``,
``test-verilator``, ``mutants`` and ``formal``. ``coverage`` stays outside
CI for now, because a run from scratch at four jobs took 28 minutes on the
eight-core build machine, while other work held its load average between 30
and 50. CI aims at half an hour. A release has every feature built and
no known data corruption or hang. The tools that run each target are
listed under ``tools/``.
