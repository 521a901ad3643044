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
   AXI4 host reader       bursts of every type, size and alignment, four outstanding (one to six in
                          ``raw_random``), refused writes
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

Every unit has a testbench of its own, except the decompressor, which runs
with the read port and the tier table in ``read_port``. Most of them drive
the unit's ports at random against a small model of the unit.

.. table:: Unit testbenches

   =============  ==============================================================  ========
   name           checks                                                           status
   =============  ==============================================================  ========
   regs           register map, legal ranges, counters, interrupts, Q_STOPPED     exists
   ingest         chunked buffer, overflow policies, record checks, reservations  exists
                  and two-byte beats, lane rules, dispatch rate
   frame_build    two-lane beats, group flags at every place, packed words,       exists
                  page chains, header words, CRC, commit, beat rates
   hot            page banks, link table, free list, reservation counters         exists
   tier           every port of the table at random, init sweep, hot queue        exists
   read_port      read port and decompressor over a behavioral hot tier, pins,    exists
                  resume, SLVERR
   crc            8-bit and 64-bit CRC-32 networks against zlib                   exists
   model          model self-test against hand-written frames and a bitwise CRC   exists
   common         FIFO, RAM wrappers, reset synchronizer and clock gate           exists
   ram_macro      RAM wrappers with the PDK's SRAM macro models behind them       exists
   tier_cases     the tiering model's commit-against-lookup and resume cases      exists
   ts_enc         timestamp and value codes, context across frames and at wrap,   exists
                  two-byte beats in and out, input rate
   cam            two-lane beats, match choice against a brute-force search,      exists
                  window sets, output queue, pass-through, input rate
   migrate        bursts in flight, retries, FAULTED, ring allocation, eviction,  exists
                  frees in any order, pins against frees and evictions
   power          Q-Channel policies, deny causes, time-outs, reset in handshake  exists
   cold_fetch     staging buffers, tags, CRC and header checks, prefetch          exists
   =============  ==============================================================  ========

Every unit testbench prints a line that starts with ``PASS`` and its
unit's name after its final checks, and top-level tests print ``TEST <name>
PASSED``. A run passes in either simulator only with its own line, exit
status 0 and no failure report. Copies of ``raw_random`` and of the
cold_fetch bench that call ``$finish`` early passed before this rule and
fail with it.

The cam bench runs two CAMs side by side, the full-size CAM (four banks of
128 bytes, 64 streams) and the CAM of the choice proof (four banks of 4
bytes, one stream, windows of 4, 8 and 16 bytes). It drives each as the
ingest unit and the time-series encoder do. A record or segment of n bytes
goes in as ceil(n / 2) beats with the byte at offset i in lane i mod 2,
streams change only between records, and the announce is right, off or
wrong. The expected tokens come from the bench's own search, which tries
every distance of the window at each position and takes the longest match
of 3 to 34 bytes, the nearest on a tie, cut at the record or segment end.
The proof-size CAM is also watched by the choice checker of the CAM proof.
Every beat that leaves the CAM is checked:

- a token beat holds one or two tokens of one frame in payload order, with
  ``lane_valid`` 2'b01 or 2'b11 and the frame's stream,
- each token is the reference's literal byte or match distance and length,
  with ``rec_first`` on the token that starts a record or segment and
  ``rec_last`` on the one that ends it, and the tokens decoded again must
  rebuild the frame,
- OPEN and CLOSE beats leave in input order with their info unchanged and
  no lane filled,
- RAW and TS beats leave byte for byte in the beats they came in,
- a beat held by ``beat_ready_i`` low keeps its kind, stream, info,
  ``lane_valid`` and filled lanes until it is taken,
- ``power_idle_o`` rises within 100 cycles of the last beat and is never
  high with a beat on the output.

Each directed case draws its records until the bench's own coding of them
holds the feature that the case is named for, and it fails when its
stimulus did not reach that feature. Features are counted from the
reference coding and the input beats, never from the design. Every case
runs on both CAMs twice, once with a beat offered in every cycle and
``beat_ready_i`` high, and once with 25% gaps, 25% stalls and a wrong
announce. In the table, the largest window is 512 bytes on the full-size
CAM and 16 on the other, and the smallest is 128 and 4.

.. table:: CAM bench directed cases

   ==============================  ============  ===========================================
   case                            windows       the stimulus must reach
   ==============================  ============  ===========================================
   distance W in each lane         all three     a match at distance W starting in each lane
   window wrap and bank            all three     at every bank boundary and at the wrap, a
   straddles                                     beat, a match and a match source across it
   one-byte last beats             largest       records and TS+LZSS segments whose one-byte
                                                 last beat is a literal or ends a match
   distance 1 in each lane         smallest,     a match at distance 1 from each lane, and
                                   largest       one in the first three bytes of a frame
   2-byte failure and restart      largest       a 2-byte token that dies with its second
   at p-1                                        byte in each lane, a restart at p-1 that
                                                 matches from each lane, and four literals
                                                 in one cycle
   DR-17 record                    largest       Q A x A B C Q A B C, whose reference coding
                                                 must be literal Q at 6 and a match of
                                                 distance 4 and length 3 at 7, and the same
                                                 shape later in a frame ending in each lane
   length-34 stops                 smallest,     a 34-byte match ending in each lane
                                   largest
   record and segment ends         largest       matches cut at a record end and at a
                                                 segment end in each lane, and literals
                                                 ending records and segments in each lane
   frame start                     largest       a stream's next frame repeating its last
                                                 record, on two streams
   RAW and TS beats passed         largest       one-byte RAW and TS beats followed by the
   unchanged                                     next record, between LZSS records
   stream switch every record      largest       four streams in turn, each record a copy of
   with copies at W                              its own frame at W, with the announce
                                                 right, off and wrong
   full output queue               all           ``beat_ready_i`` low three times for 3,000
                                                 cycles and in random stretches of up to 200
                                                 cycles, with the input refused meanwhile
   ==============================  ============  ===========================================

The random phases of release 1.0 run on two-lane beats: mixed traffic of
every mode and window, back-to-back records of one stream, a stream switch
at every record with the announce off and on, 4,096-byte frames, 128-byte
windows only (where ``bank_enable`` must never show banks 1 to 3), and a
reset in mixed traffic. The rate runs send 600 text-like records of 80
bytes into LZSS frames at the 512-byte window, on one stream and with a
stream switch at every record among 16 streams, with a beat offered in
every cycle and ``beat_ready_i`` high. A run below 1.9 B/cycle fails. On
seed 1 the bench measures 1.997 B/cycle on one stream and 1.996 switching,
and 0.208 of the comparator banks enabled with 128-byte windows only.

The ingest, ts_enc and frame_build benches drive and check two-lane beats
too, and each measures its own rate with no backpressure, which the
microarchitecture gives per unit. The ingest bench fails when records of
80 bytes or more fall below 1.9 B/cycle, and the frame_build bench below
0.95 beats a cycle on long runs of one stream.

The model bench checks every malformed frame and payload for the error that
the model must report, by the rule of the Frame format and Host reads
sections of the interface specification that the frame breaks. A field that
the model checks after the header check is written with the header check
resealed by the bench's own bitwise CRC-16, and a changed payload with a
matching CRC-32, so that the field's own rule must reject it. In the fuzz
loop, a flipped payload bit must give the CRC-32 error, a flipped header bit
the rule of its field or else the header check or the CRC-32, and a cut or
added byte the payload length error. A changed payload behind a matching
CRC may fail only on a payload rule. A RAW payload has an exact outcome,
because it fails only when one of its first four bytes changed. Every
changed payload that no rule can reject (a RAW payload with its first four
bytes kept, or bytes that came out unchanged) must decode, and the number
of rejected payloads must stay within the rest of the 200. In the simulator
on seed 1 this bound is 149, and 90 are rejected (``make test``, unit
``model``). Verilator draws other data from the same seed, and there the
bound is 154 with 106 rejected (``make coverage``).

The ingest bench forms tier entry indices with its own function, as
``{stream, sequence[3:0]}`` from the Tier table section, and no longer calls
``kz_pkg::frame_idx``. Only the types and struct layouts of the unit's
ports still come from the package, because the package is what defines
these internal interfaces.

No port of the ingest unit shows whether a tier event was a SWAP or a
FAULT. The unit answers every event for a waiting record's entry with an
entry check and acts on the state it reads. The Tier table and Tiering
protocol model sections of the interface specification also describe the
wait by the entry state alone. We ran copies of the bench that sent SWAP
for both the COLD and the FAULTED change, FAULT for both, FREE for both,
and EVICT for the COLD change with RETIRE for the FAULTED one. Each passed,
and in each the record was dropped 8 cycles after the FAULTED change. A
FAULT event for an entry left HOT dropped nothing. The bench therefore
checks the kind on its own side. A monitor fails every event whose kind is
not the one that the table sends for the entry's new state (SWAP with COLD,
FAULT with FAULTED). A FAULT event that trails a requeue, and so finds the
entry HOT again, must leave the record waiting and the stream unblocked. The kind that the table itself sends is checked by the tier
bench, which predicts the kind and index of each event from the update that
raises it.

The cold_fetch bench first checks the model's CRC-16 against the published
check value 0x29B1 of the string "123456789", as the frame_build bench does,
because it seals every header with that function. It holds every fetch that
no open request waits for to one burst in flight, and every fetch to four.
Under Verilator this check once failed for a demand fetch. The cause was a
race in the bench, whose reset step cleared the open request in the same
time step in which the memory model took an AR of that request's fetch.
The request is now cleared once the reset is seen. The memory model can
also end the first burst of a named frame's fetch after 20 or 40 beats.
That fetch must be answered with an error, and the next fetch of another
frame and the frame's own refetch must pass.

The faults below are deliberate test bugs, each applied to a copy of the
repository and run in the simulator with the bench before and after its
change.

.. table:: Deliberate test bugs of the unit testbenches

   ==========================================================  ===================================================
   fault                                                       outcome
   ==========================================================  ===================================================
   model bench without the CRC-32 reseal of a changed payload  passed before (10,680 checks, 200 of 200 changed
                                                               payloads rejected). Fails now on the four TS
                                                               cases, on every fuzz case behind a matching CRC
                                                               and on the fuzz bound (200 rejected, at most 149)
   model without its range check of the raw length             passed before, because the header check rejected
                                                               the case. Fails now on raw length 0
   ``kz_pkg::frame_idx`` taking sequence bits 4:1              passed before. Fails now at the first OPEN, with
                                                               no drain of the next entry
   ingest bench sending SWAP for an entry going FAULTED        passed before, at the call and inside the task.
                                                               Fails now at the event monitor in both
   trailing FAULT event of the ingest bench writing FAULTED    fails on the ``STREAM_BLOCKED`` pulse and on
                                                               ``STREAM_STATUS.BLOCKED``
   CRC-16 initial value 0x0000 in the model and the design     the model's CRC-16 and the header check constant
                                                               of the CRC table package. Passed before, because
                                                               the two agreed. Fails now on the check value
                                                               (0x31C3)
   CAM bench reference taking the farthest distance on a tie   fails at the first tie
   CAM bench reference searching one distance past the window  fails at the first match at distance W + 1
   CAM bench expecting ``rec_first`` on no token               fails on the first token of the first record
   CAM bench reference without the cut at the record end       passes, and is equivalent, because the reference
                                                               codes each record when it is sent, before the next
                                                               record's bytes exist
   cold fetch engine with a prefetch limit of two bursts       fails on the bench's prefetch-limit check and on
                                                               the checker
   cold fetch engine with five bursts outstanding              fails on the bench's four-burst check and on the
                                                               checker
   release 1.0 cold fetch (burst ends counted modulo 32)       20-beat burst: no answer within 20,000 cycles.
   with the burst-length step                                  40-beat burst: five bursts outstanding
   release 1.0 migration with the refused-REQUEUE steps        migrate bench: a FAULTED frame left FAULTED with no
                                                               CFG_ERROR. ``q_requeue_refused``: CFG_ERROR 0 with
                                                               2 refused
   register bench without an edge between stop periods         204 periods driven, 193 rises (194 in Verilator)
   migration freeing swapped chains in swap order, with the    migrate bench: ``pin_order`` 5 of 8 frames COLD,
   client held on a free pinned after its pick                 none freed, 8 pages used; ``pin_after_pick`` the
                                                               pinned free still presented 5 cycles on, no swap
                                                               or free of another frame in 400 cycles.
                                                               ``pin_free_order``: 3 frames MIGRATING and 8 pages
                                                               used with the burst held. ``pin_free_sweep``:
                                                               later frames MIGRATING with all writes answered
   migration with the client held on an eviction pinned after  migrate bench ``evict_after_pick``: the pinned
   its pick                                                    eviction still presented 5 cycles on, no swap or
                                                               free under the pin with frames waiting
   ==========================================================  ===================================================

Running the tests
~~~~~~~~~~~~~~~~~

Top-level tests are listed in ``dv/tests/tests.list``, each with a fixed
seed. A test marked ``random-start`` starts every flop and memory of
``kz_top`` from random values. The cycle watchdog fails a test that stops
making progress. A test that fails stays in the list, is named with its
reason in ``dv/known_issues.list``, and does not fail ``make test``. That
file holds nothing else, so it is empty while no test fails, and ``make
test`` stops on a line of it that names no test or gives no reason. Every
known issue, a failing test or not, is written with its reason under Known
issues in the README.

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
- ``reset_traffic``,
- ``read_wide_unaligned``, ``migrate_decerr``, ``q_bursts_count`` and
  ``pressure_closes``, whose sizes, offsets, frame lengths and answer delays
  are drawn from the seed.

Seed k of a test is 100000 * k plus a hash of the test name below 100000,
so the same N always gives the same runs. Each run has its own folder
``build/regress/<test>/<seed>``. The runs go seed by seed, so a regression
that is stopped early has still run every test. The summary gives per test
the runs and passes, the failing seeds with the first error line of each,
and ends with ``N passed, N failed``. ``make regress-report`` sums up the
runs that have ended while a regression is still going. A failing seed is
run again alone with ``make build/regress/<test>/<seed>/result``.

On release 1.0, ``make regress SEEDS=3`` ran 36 runs and 35 passed.
``tiering_random`` seed 243166 failed on a read that the testbench expected
OKAY and the block answered SLVERR after a fetch that met an injected read
fault. The testbench had taken the fetch of the next burst, which started
two cycles before this burst's first beat left the port, as the one that
answered it. The cold memory model now counts only a fetch whose first
block was back before the burst's first beat, and the seed passes. Earlier
states of the release passed 399 of 400 runs of ``make regress SEEDS=50``
(the failure, ``q_deny`` seed 3273730, was a test expectation, fixed since).
With the store of held commands taking a write in the cycle one leaves,
``make regress SEEDS=2`` ran 24 runs and all passed.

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
tests agree in every cycle (``make gate-check``). The four held-command
tests, added later, agree too.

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
   slots_rollover          20 frames of one stream, each read as soon as it      every frame commits, the 17th once the first
                           commits                                               went COLD, bytes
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
   rate_write              RAW records at full rate, one stream and a stream     write rate against release 1.0's figures
                           switch every record                                   (Targets)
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
   rate_lzss               text-like logs at window 512, one stream, then a      LZSS input rate against 1.9 bytes per
                           stream switch every 80-byte record                    cycle (Targets)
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
   pressure_closes         a hot tier full of FAULTED frames and of open         closes one at a time, from the number of
                           frames that each reserve a page more than they use,   records waiting to at most one closed frame
                           then records that each need one page more, while      waiting behind 8 bursts, no page lost, every
                           write responses are held back                         frame read back after the responses
   rate_sweep              RAW and LZSS records of 4, 8, 16, 32, 80 and 256      frames bit for bit, RAW rate against
                           bytes at window 512, one stream and a stream switch   release 1.0's figures, LZSS rate printed
                           every record                                          with no target
   closes_in_traffic       RAW and LZSS records back to back on two streams at   limit closes and age closes committed while
                           ``FRAME_LIMIT`` 1024, and one record every few        the port still takes the traffic, each
                           timeouts on an LZSS and a TS+LZSS stream, with        quiet record alone in its frame, committed
                           ``TIMEOUT`` 1200                                      no earlier than ``TIMEOUT`` after its
                                                                                 first beat, frames bit for bit
   lzss_lanes              LZSS at each window and TS+LZSS records laid out so   frames bit for bit, each case reached in
                           that each two-lane case of the CAM falls in lane 0    both lanes, counted from the model's tokens
                           and in lane 1
   q_requeue_refused       eight REQUEUEs of FAULTED frames back to back in      CFG_ERROR set exactly when a REQUEUE left
                           Q_RUN while the watermark keeps migration busy, and   its frame FAULTED, requeued frames COLD,
                           four held REQUEUEs and a fifth in the first cycle     refusals of both kinds reached, counts and
                           with ``qacceptn_o`` high under each ``Q_POLICY``      interrupts after each round
   read_interleave         bursts alternating between two frames of LZSS,        bytes against the committed frames, rate
                           TS+LZSS and RAW; ``read_interleave_2`` on a second    printed with no target
                           seed
   read_wide_unaligned     INCR bursts of ``ARSIZE`` 3 to 7 from unaligned       every wide beat SLVERR with zero data, one
                           addresses, 1 to 256 beats, outstanding among legal    ``READ_ERRORS`` count per burst, ``READ_ERROR``
                           bursts of the same frame, on hot and then COLD        interrupt, the legal bursts' bytes exact
                           frames of every mode, eight bursts presented with
                           ``RREADY`` low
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
                           (``ts_ramp_streams_random``)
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
   rate_ts_input           TS+LZSS and TS records on one stream and with a       frames bit for bit, input rate against
                           switch every record, sensor-like and random           release 1.0's figures (Targets)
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
   migrate_decerr          DECERR after two and three earlier failures of a    FAULTED after the last re-issue, re-issues    exists
                           frame, a frame faulted by DECERR at                 per frame, a re-issue owed within the limit
                           ``RETRY_LIMIT`` 3, 1 and 0, three bursts failing    still made, the entries go COLD and FAULTED
                           together with a good frame behind them, DECERR      in the order taken, the re-written image,
                           within the limit, wide and legal reads of a         the FAULTED frame's bytes, counters,
                           FAULTED frame, then the faulted frames requeued     ``MIG_FAULT`` interrupt
   migrate_read_slverr     host reads of frames whose migration gets SLVERR,   bytes from the hot pages and then the cold    exists
                           until the frame is COLD                             ring, OKAY beats
   migrate_read_resume     a burst held across the swap, sequential bursts     no byte from a reused page, bursts after the  exists
                           while the frame migrates and its pages are reused   swap served from the cold ring
   pin_free_order          a read burst of the oldest of eight migrated        the other seven COLD with their pages free    exists
                           frames held with RREADY low through                 while it is held, its own page kept to its
                           ``MIGRATE_ALL``                                     last beat, every frame read back from the
                                                                               cold ring
   pin_free_sweep          a held read of a stream's first frame, its AR       no later frame left MIGRATING and no page     exists
                           one cycle later each step across the frame's        kept, the steps whose pin lands while the
                           swap and free                                       free waits counted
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
CRC included. Further seeds of ``tiering_random`` run under the names
``tiering_random_2`` and ``tiering_random_3``.

The Q-Channel tests count edges from the first edge that samples
``qreqn_i`` low, as edge 1, and see an answer at the edge after the one that
the interface specification names in section Judging a request. An accept
in the first judged cycle is therefore seen on edge 4, and a time-out on
edge ``Q_TIMEOUT`` + 3.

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
   q_bursts_count          ``qreqn_i`` falls with 1, 2, 4, 5, 6 and 7 write    accept only after the last response, deny on    exists
                           bursts in flight: ``Q_POLICY`` 2, 0 with a frame    edge 4 for the open frame and on edge
                           open, 1 with frames open, ``Q_TIMEOUT`` 40, an      ``Q_TIMEOUT`` + 3, deny one edge after the AR,
                           SLVERR re-issued while pending, an AR while         flushed frames HOT, every frame COLD after
                           pending                                             each answer, the read's bytes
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
taken beat or holds an open burst. The watch samples the ``q_outcome``
cover point at every answer.

Held commands
~~~~~~~~~~~~~

A ``CMD`` write that finds the block stopped is held, and up to four held
commands act after the exit, one every second cycle. That is faster than
software can write them, since an APB write takes three cycles, so the
replay is where the migration unit's queue of four requeues fills fastest.
The tests below write four commands while stopped and then place a fifth
``CMD`` write at a chosen offset from the first cycle with ``qacceptn_o``
high. An offset of -1 is the last stopped cycle, and offsets 0 to 3 find
the block running with commands still held. The access is placed by
counting edges from the one that drives ``qreqn_i`` high, and
``q_held_requeue`` first reads ``STATUS`` at each offset, which must read
``Q_STOPPED`` 1 at -1 and 0 from 0 on.

We expect the fifth write to be refused with ``CFG_ERROR`` at offset -1,
and from offset 0 on to act after the four held commands, with
``CFG_ERROR`` only if it finds four requeues waiting for the table. FAULTED frames are made by failing the first write burst of
each frame at ``RETRY_LIMIT`` 0, and the watermarks are set to 189 and 190,
so only a command starts migration. A requeued frame must therefore stay
HOT until a ``MIGRATE_ALL``, and its entry may change only in its state
field. Every entry is first compared with the model frame of its commit.
In two kinds of round a ``HOT_WM`` write of 1 and 2 while stopped sets the
watermark state, so that migration takes frames from the exit on and keeps
the migration unit's table client busy while the requeues arrive.

The specification does not bound how long a requeue waits for the table,
so a fifth REQUEUE that follows four requeues within eight cycles may be
refused because four wait, and the refusal sets ``CFG_ERROR``.
``q_held_requeue`` accepts a refusal only behind four requeues and only
with ``CFG_ERROR``, requires ``CFG_ERROR`` clear when the fifth REQUEUE
acted, and counts the refusals and prints the count. Where at most three requeues precede it, the
fifth REQUEUE must act. Each round ends by flushing, requeuing what is
still FAULTED and migrating everything, and then checks
``FRAMES_MIGRATED``, ``MIG_FAULTS``, ``Q_ACCEPTS``, the interrupt bits and
``qactive_o`` low. Every frame is read back at the end of the test from the
tier that holds it. Offset 0 runs last, because Verilator stops a test at
its first error.

.. table:: Tests of held commands

   ======================  ==================================================  ==============================================  ========
   test                    drives                                              checks                                          status
   ======================  ==================================================  ==============================================  ========
   q_held_requeue          four REQUEUEs of FAULTED frames held, then a fifth  ``Q_STOPPED`` at each offset, ``CFG_ERROR``     exists
                           REQUEUE or a ``MIGRATE_ALL`` at offsets -1 to 3,    at -1 and for a fifth REQUEUE refused behind
                                                                               four, the four frames HOT with their
                           under each ``Q_POLICY``, with frames open under 1   entries unchanged, the fifth REQUEUE FAULTED
                           and 2, and the same with the watermark set while    at -1 and later HOT unless four requeues wait,
                           stopped, behind four and behind three REQUEUEs      no migration without a trigger, every frame
                                                                               COLD after the ``MIGRATE_ALL`` or the
                                                                               watermark, none moved by a refused one
   q_held_mixed            held REQUEUE, FLUSH, FLUSH_ALL and ``MIGRATE_ALL``  the fifth REQUEUE acts behind three, a          exists
                           in three orders, a fifth REQUEUE or                 ``MIGRATE_ALL`` on an empty hot queue moves
                           ``MIGRATE_ALL`` at offsets -1 to 3, under each      nothing, one behind a requeue moves it, held
                           ``Q_POLICY``                                        flushes close only after the exit and only the
                                                                               frames they name
   q_held_twice            one FAULTED frame named by three held REQUEUEs and  each frame migrated once, a second              exists
                           another by a held one and a fifth after the exit,   ``MIGRATE_ALL`` moves nothing, a fresh frame
                           under each ``Q_POLICY``, then the same written at   migrates behind them
                           the APB's own pace
   q_held_reset            reset while stopped with four FLUSHes held, and     no held command acts after the sweep,           exists
                           again just after the exit while they drain          ``qactive_o`` low, no ``CFG_ERROR``, the next
                                                                               stop holds four again and refuses the fifth
   ======================  ==================================================  ==============================================  ========

``q_held_twice`` covers a race that only the replay makes likely. The
second REQUEUE of a frame reaches the migration unit two cycles after the
first, which has by then made the entry HOT or is still on its way to the
table. The specification says the second one does nothing, so a frame
queued twice would be taken twice, which the ring model reports. The
fifth command there is placed at offsets 0 and 3.

``q_held_reset`` checks that the four-entry store of held commands is
emptied by a reset. Each held FLUSH names a stream that has an open frame
again after the sweep, so a command kept through the reset would close it.

``q_held_requeue`` and ``q_held_mixed`` failed on release 1.0 as first
laid out. A ``CMD`` write whose first access cycle was the first cycle with
``qacceptn_o`` high (offset 0) was refused with ``CFG_ERROR`` and never
acted, because the store of held commands counted the command leaving in
that cycle as still held. The store now takes a write in the cycle a held
command leaves, the specification says so (Registers), and both tests pass
in the simulator on their own seeds. The regs unit testbench's command
model had the same rule as the design and passed, and it now follows the
specification. Its stimulus never placed a ``CMD`` write in the cycle the
first held command leaves, so it now also drops ``Q_STOPPED`` in the setup
phase of a fifth write behind four held ones, and fails when no write met
that cycle. With migration idle no fifth REQUEUE was dropped. With
the watermark set, the fifth REQUEUE behind four was dropped at offsets 1
to 3 under every policy, in 9 of 9 such rounds on each of four seeds in
both simulators, and behind three it always acted. Now that offset 0 acts,
it is dropped there too, in 12 of 12 such rounds on each of six new seeds
in the simulator and five in Verilator. That is allowed, but software learns of it
only by reading the entry back.

The faults below are deliberate test bugs. Each was applied to a copy of
``dv/`` and run on the test's own seed in the simulator, and none is in
the testbench.

.. table:: Deliberate test bugs of the held-command tests

   ==========================================================  ==========================================================
   fault                                                       outcome
   ==========================================================  ==========================================================
   a store of three held commands in the test's command        each of the four tests fails, first where the fourth
   model, so that the fourth held write is expected to set     command is held
   ``CFG_ERROR``
   the ring model counting every requeued frame's migration    ``q_held_requeue``, ``q_held_mixed`` and ``q_held_twice``
   twice                                                       fail on ``FRAMES_MIGRATED`` from their first round
   a command model that keeps held commands through a reset    ``q_held_reset`` fails on the four streams that the held
                                                               FLUSHes name
   a model in which every REQUEUE of a frame that was FAULTED  ``q_held_twice`` fails in every round on the frames
   when written takes the frame again                          migrated
   a requeue queue of three in the model, so that the fifth    ``q_held_requeue`` fails in all nine rounds behind three
   REQUEUE behind three is expected to be dropped              REQUEUEs at offsets 1 to 3
   ==========================================================  ==========================================================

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
   ``qreqn_i`` falling with bursts in flight             ``q_bursts``, ``q_bursts_count``
   ``qreqn_i`` falling while a cold fetch is open        ``q_cold_fetch``
   ====================================================  ========================

Reset of the block alone in mid-traffic is tested in ``reset_traffic``,
``reset_mid_frames`` and ``reset_migration``, and ``reset_random`` is
planned. The AXIS source and the APB driver are not reset and keep
their requests up through it. The host reader and the cold memory are reset
with the block, as the interface specification assumes in section Reset.
An access is presented in the first cycle after reset ends and again in the
first cycle after the sweep.

The tests and runs that cover each finding of the design review, and of
the code review of the landed design, are named in the tables of the
Design review.

Targets
-------

The figures are the targets of the requirements. The tests that measure
them print each figure with its make target and fail when it is missed.

.. table:: Targets and how they are measured

   ==========================  ===============  ======================================================================
   target                      figure           measurement
   ==========================  ===============  ======================================================================
   LZSS input at window 512    >= 1.9 B/cycle   record bytes from the first beat to the last commit, text-like logs,
                                                free pages throughout, one stream and a stream switch every 80-byte
                                                record
   RAW, TS and TS+LZSS input   release 1.0      the same count, one stream and a stream switch every record, each
                                                figure at or above release 1.0's figure on the same seed
   decode                      >= 0.95 B/cycle  bytes from the first AR handshake to the last ``RLAST``, sequential
                                                bursts of one frame after another
   bits per timestamp          <= 1.5           timestamp code bits per record in the hardware's payload, periods 1 to
                                                10^6 ticks, 128 to 512 records per frame, 5% of samples off by 1 to
                                                60 ticks either way
   idle flop activity          <= 2%            flop bits enabled per cycle, ingest idle and no migration due
   128-byte window             <= 1/4           CAM comparators of both lanes enabled per cycle at window code 0
   ==========================  ===============  ======================================================================

The text-like logs of ``rate_lzss`` are generated by the testbench from a
fixed vocabulary of event words, numbers and timestamps on a fixed seed.

The floors of release 1.0 were measured by the same tests, on the same
seeds, on release 1.0's design. A figure passes when it is at or above its
floor once both are rounded to the three printed decimals.

.. table:: Release 1.0 figures held as floors

   ==============================================================  =====================  ==================
   input                                                           release 1.0 (B/cycle)  test
   ==============================================================  =====================  ==================
   RAW, 256-byte records, one stream / a switch every record       0.994 / 0.990          ``rate_write``
   RAW, 4, 8, 16, 32, 80 and 256-byte records, one stream          0.996, 0.996, 0.996,   ``rate_sweep``
                                                                   0.995, 0.994, 0.988
   the same with a stream switch every record                      0.661, 0.793, 0.988,   ``rate_sweep``
                                                                   0.987, 0.986, 0.981
   TS+LZSS, sensor-like records, one stream / a switch every       0.997 / 0.637          ``rate_ts_input``
   record over 8 streams
   TS+LZSS, random records, the same                               0.910 / 0.300          ``rate_ts_input``
   TS, sensor-like records, the same                               0.998 / 0.996          ``rate_ts_input``
   TS, random records, the same                                    0.910 / 0.743          ``rate_ts_input``
   ==============================================================  =====================  ==================

The LZSS rate at short records with a stream switch at every record has no
target. The CAM loads the next stream's window there (about 22 cycles a
switch at the 512-byte window), so ``rate_sweep`` prints it only.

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
bank enables. A bank's enable gates both lanes' comparators of that bank,
so the fraction counts both lanes.

Cover points
------------

The covergroups of the top-level testbench are members of one class
(``kz_coverage`` in ``dv/tb/kz_tb_cov.svh``). They are sampled only from the
testbench's own classes, never from the RTL: the frame monitor and the
model's frame at each commit, the APB driver at the end of each access, the
host reader at each AR it presents and the last beat of each burst, the
burst check at each beat, the cold memory and its ring model at each write
response, fetch, eviction and end of a frame's migration, the Q-Channel
driver at each edge, the record source at each beat taken and at the end of
each stall, and the test at its end. They use plain coverpoints and crosses,
because Verilator ignores ``binsof`` and returns 0 from ``get_coverage()``.
Bins are therefore read one by one from the coverage data, not as a
percentage.

The CAM and the frame builder carry covergroups of their own for the two
lanes, in the probes that the testbench binds into them
(``dv/tb/kz_tb_cam_probe.sv`` and ``dv/tb/kz_tb_build_probe.sv``). They
sample the units' ports and registers, because the lane of a match end,
the tokens of a bundle and the group place of a beat are not visible at the
block's ports. The bin check reads the covergroups of ``kz_tb_cov.svh`` and
of both probes. A missing file, a file with no covergroup or a covergroup
name used twice fails the check, as does a covergroup with no data.

.. table:: Lane covergroups

   =======================  ===================================  ==============================================
   covergroup               sampled                              bins
   =======================  ===================================  ==============================================
   match_end_lane_cg        each match of a CAM bundle           lane of its last byte
   bundle_tokens_cg         each bundle the CAM decides          0, 1, 2, 3 and 4 tokens
   literal_before_match_cg  each bundle with a match             a literal ahead of the match in the bundle
   short_beat_cg            each DATA beat into the CAM          one and two bytes, crossed with the mode
   record_end_lane_cg       each record or segment end into      lane of the end, crossed with the mode
                            the CAM
   queue_full_cg            each cycle the CAM's output queue    the queue full
                            is full
   build_lane_cg            each two-token LZSS beat of the      group place of lane 0 (inside a group, a group
                            frame builder                        ending at lane 1, a group boundary between the
                                                                 lanes) crossed with the lanes holding a match
   build_single_cg          each one-token LZSS beat of the      group place 0 to 7, literal or match
                            frame builder
   =======================  ===================================  ==============================================

.. table:: Covergroups

   ====================  ===================================  ==============================================================
   covergroup            sampled                              bins
   ====================  ===================================  ==============================================================
   frame_cg              each committed frame                 mode crossed with window (128, 256, 512), close cause: limit,
                                                              age, flush, Q-Channel flush, pressure
   match_cg              each match of an LZSS or TS+LZSS     length 3, 4 to 8, 9 to 16, 17 to 33, 34, distance 1, 2 to 15,
                         frame, from the model's payload      16 to W - 1 and W, each crossed with the window
   literal_cg            each run of literals                 1, 2 to 7, 8 and more
   boundary_cg           each match that ends on a record     record end (LZSS), segment end (TS+LZSS)
                         or segment end
   ts_cg                 each record of a TS or TS+LZSS       residual class 0, 7, 9, 12 and 32 bits, value class 0, 8, 16
                         frame, replayed through the model    and 32 bits, a 32-bit wrap, a timestamp below the previous one
   change_cg             each legal ``MODE`` write            mode, window or enable changed while the stream has records
                                                              not yet in a committed frame
   overflow_cg           each stall of the record port and    stall of 1, 2 to 15 and 16 or more cycles, under either
                         each read of ``DROP_OVERFLOW``       ``OVF_DROP``, drop-oldest seen
   read_cg               each burst on the read slave         type, size, aligned or not, 1, 2 to 15, 16, 17 to 255 and 256
                                                              beats, all OKAY, all SLVERR or mixed, size crossed with
                                                              alignment, type crossed with the answer
   read_cause_cg         each checked burst with an error     illegal type or size, entry miss, bytes past the raw length
   bresp_cg              each write response on the master    OKAY, SLVERR and DECERR, each crossed with the failures of the
                                                              frame before it (0, 1, 2, 3 or more) and with FAULTED after it
   fetch_cg              the last block of each cold fetch    good, CRC, header, SLVERR, DECERR
   prefetch_cg           each read in ``cold_prefetch`` of    hit, miss
                         a frame already staged, each cold
                         fetch
   q_cg                  each Q-Channel answer                ``Q_POLICY`` 0, 1 and 2 crossed with accept, deny and time-out
   q_bursts_cg           each fall of ``qreqn_i``             0 to 8 master write bursts in flight
   irq_cg                each read of ``IRQ_STATUS``          every one of the nine sources set
   record_cg             each record of a committed frame,    4, 5 to 7, 8, 9 to 31, 32, 33 to 255 and 256 bytes in RAW and
                         from the model's frame               in LZSS frames, 8 bytes in TS and in TS+LZSS frames
   pages_cg              each committed frame                 1, 2 to 4, 5 to 16 and 17 to 20 pages
   frames_per_stream_cg  each stream that took records, at    0, 1, 2 to 15, 16, 17 and more frames committed
                         the end of a test
   pressure_cg           each run of pressure closes, in      1, 2 to 4, 5 and more frames in a row
                         commit order
   tkeep_cg              each beat taken on the record port   the four legal ``TKEEP`` values of a last beat, an illegal last
                                                              beat, an illegal middle beat
   tid_change_cg         the first beat of a record after a   after the record's first beat, later
                         record ended without ``TLAST``
   stream_switch_cg      the last beat of each record         same stream as the record before, another, another for the
                                                              eighth record in a row or more
   drop_reason_cg        each read of a drop counter          format, ``TID``, mode, disabled, overflow, blocked
   straddle_cg           each checked beat that holds the     1, 2 or 3 of its active bytes below the raw length
                         end of its frame
   ar_outstanding_cg     each AR that the host reader         0 to 6 bursts accepted by the slave and not yet ended
                         presents
   illegal_write_cg      each APB write of an illegal value   ``FRAME_LIMIT`` low and high, ``HOT_WM`` low mark 0, low mark
                                                              not below the high one, high mark above 190, ``COLD_BLOCKS``
                                                              low and high, window code 3, ``Q_POLICY`` 3, ``CMD`` op 0 and
                                                              above 4
   migration_cg          each frame's migration as the ring   clean, retried, faulted, requeued
                         model ends it
   eviction_cg           each eviction of the ring model      the pointer passing over a frame's blocks, a wrap
   ====================  ===================================  ==============================================================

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
- A drop is counted by reason when a read of its counter has moved since
  the last read, so several drops between two reads count once.
- A ``TID`` change is a record that the source ends without ``TLAST``,
  followed by a beat of another stream. Records switch streams in port
  order, which is the order of dispatch.
- A migration is requeued when it ends COLD after an earlier attempt of the
  same frame went FAULTED, and retried when it ends COLD after a failure.
  An eviction is a wrap when the frame that caused it started at block 0
  after the pointer passed the ring's end.

A match never runs past a record end in LZSS or a segment end in TS+LZSS,
so a boundary inside a match is a fault that the comparison with the model
catches. The boundary bins therefore count matches that end exactly on one.

``make cover-points`` runs the cover set of tests (``COVER_TESTS``) in
Verilator, from the build that ``make coverage`` uses, merges their data
files and lists every bin as hit or missed with ``util/cover_bins.py``. The
listing is kept in ``build/verilator/cover-bins.txt`` and ends with the count
of bins hit. The target
fails when a test fails that is not a known issue, the data cannot be read,
a covergroup of ``kz_coverage`` has no data, or a bin is missed without its
reason in the table below. The cover set of 42 tests hits 246 of the 253
bins (``make cover-points``), and the other 7 are listed below.
``make coverage`` lists the bins of its own merged data, from every test,
in the same way. The covergroups also build and sample in the simulator in
every test, which writes no coverage data.

The bins below are missed by the cover set. None of them can be hit,
because the specification rules the case out.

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
   ===================================================  ====================================================================

The ``q_outcome`` and ``cold_fetch`` covergroups of the Q-Channel watch and
the cold memory predate these. They sample an enumeration with automatic
bins, so most of their bins are values that are never drawn, and the listing
leaves them out of the count.

Two cover points are planned and not built yet, because what they count
cannot be told at the ports: a record that waits for pages shows only as
``s_axis_tready_o`` low, as a full buffer does, and an eviction that waits
for a read pin shows only as a later AW. They need a probe of the ingest and
migration units first.

.. table:: Planned cover points

   ====================  ==============================================  ===================================================
   name                  sampled                                         bins
   ====================  ==============================================  ===================================================
   reservation_wait      a record waiting for pages                      short, long, ended by commit, by pressure close
   eviction pin wait     an eviction held by a read pin                  the pinned read ending, the eviction after it
   ====================  ==============================================  ===================================================

Line and branch coverage
------------------------

The simulator counts no coverage, so line and branch coverage are measured
in Verilator. ``make coverage`` builds the top-level testbench and each unit
testbench with ``--coverage-line`` and ``--coverage-user``, with the checkers
bound as in the simulator, and runs every top-level test of the tests list
and every unit test once on its fixed seed. Top-level tests start from random
flop and memory values, and unit tests from zero. The same builds serve
``test-verilator`` and ``cover-points``. Each run writes its own data file
in ``build/verilator/run``. ``util/coverage.py`` merges them with
``verilator_coverage`` into ``build/verilator/merged.dat``, which the cover
point report reads too, and writes an lcov file beside it.

Verilator places a line point on each block of statements in a procedural
block or a function, and a branch point on each arm of an ``if`` and of a
conditional operator. We count:

- a line as covered when a point that spans it was hit, in any instance and
  in any test,
- as branches, both arms of every ``if`` (the first arm of an ``else if``
  chain, which Verilator marks as a line point, included), both arms of every
  conditional operator and every case item.

Continuous assignments carry no point, so the 1,305 ``assign`` statements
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

A point is excluded only when no input can reach it. Each one is listed with
its reason in ``dv/coverage_exclusions.list``, by file, line or range, kind
of point (``line``, ``if``, ``elsif``, ``else``, ``cond_then``,
``cond_else`` or ``case``) and a piece of the source line. The report fails
when that piece is not on the line, when there is no such point and when an
excluded point was hit, so an entry must be rewritten when the RTL moves.
The list holds four kinds of point:

- the handling of unknown controls in the behavioral RAM models, which a
  two-state simulator never enters,
- the default arm of a case whose states fill the state register,
- the idle arm of a register behind a clock gate that is enabled by the
  register's own load condition,
- an arm that the arithmetic of its condition rules out.

Figures
~~~~~~~

.. table:: Line and branch coverage, measured by ``make coverage``

   ===========  ==============  ======  ==============  ======
   group        lines           hit     branches        hit
   ===========  ==============  ======  ==============  ======
   shared       36 of 36        100.0%  50 of 50        100.0%
   regs         119 of 119      100.0%  123 of 123      100.0%
   power        36 of 36        100.0%  26 of 26        100.0%
   ingest       483 of 483      100.0%  312 of 313      99.7%
   ts_enc       220 of 220      100.0%  156 of 156      100.0%
   cam          293 of 293      100.0%  252 of 254      99.2%
   frame_build  204 of 204      100.0%  171 of 171      100.0%
   hot          42 of 42        100.0%  42 of 42        100.0%
   tier         101 of 101      100.0%  46 of 46        100.0%
   migrate      356 of 356      100.0%  289 of 289      100.0%
   read_port    112 of 112      100.0%  89 of 89        100.0%
   decomp       546 of 546      100.0%  428 of 428      100.0%
   cold_fetch   198 of 198      100.0%  184 of 184      100.0%
   design       2,746 of 2,746  100.0%  2,168 of 2,171  99.9%
   ===========  ==============  ======  ==============  ======

The run excluded 14 lines and 13 branches. The figures are from the
``make coverage`` stage of a full ``make ci`` run on the two-lane design,
in which all 127 Verilator runs passed.

One arm of the nested conditional that forms ``source_space_ok`` in
``kz_ingest_eval`` is excluded: it is taken only when the frame's count
has a zero low byte and adding the record's low byte still carries, which
cannot happen. One branch stays
open on purpose. The arm of the record length check in
``kz_ingest_eval`` that handles the TS modes returns from its function, and
Verilator 5.052 does not count an ``if`` arm that ends in a ``return`` (a
small case counted 0 for an arm taken 8 times). ``mode_size`` can only pass
when that arm runs, so the hole is a counting fault. It is left in the
figure rather than excluded. The fault can only hide hits, never add them.

Tests in Verilator
~~~~~~~~~~~~~~~~~~

Every unit test and every top-level test runs in Verilator and passes
there, except the tests named in ``dv/known_issues.list``. ``idle_activity`` is left out, because it simulates a synthesized
netlist and has no RTL lines to count. Two differences from the simulator
shape the testbench:

- Of two non-blocking writes to one variable in one time step by one
  process, Verilator 5.052 applies them in source order, so a write that
  runs after a later-placed one is lost. A typical case is a valid lowered
  after an edge and raised again by the next loop pass or task call. We
  listed, by script, every variable written by nonblocking assignments at
  two or more places of code that can wait, in every unit and top-level
  testbench, and read each place. The migrate bench now sends commands from
  one process, and the register bench keeps an exit and the next stop an
  edge apart and checks that every stop period shows. The search is by
  pattern, so a write through another name would not be listed.
- Verilator has two states only. The RAM scoreboards of the ``common`` and
  ``ram_macro`` unit tests expect the X of a word never written, and of the
  read data after a write, to match an X of their own. The unit tests are
  therefore built with every X as zero, where these checks hold but test
  nothing.

Formal proofs
-------------

SymbiYosys proves two properties, at the smallest sizes that each unit's
parameters allow, where simulation misses most easily:

- tier-table ownership with the migration unit as the table's client, in
  which every table write is a step of the entry states of the
  specification, a COLD entry follows an OKAY answer to every burst of the
  frame, and hot pages are freed only after that swap and are never held by
  two entries (by k-induction, see below),
- the CAM's longest and nearest choice with two lanes against a
  brute-force search of a 16-byte window (bounded until its lemmas are
  written, see below).

Order, no loss and no duplication in the ingest and hot-tier free lists,
the hot queue and the read port's AR queue, and the answer to every
Q-Channel request, are checked by their concurrent assertions in simulation
only. No proof has been written for them.

Yosys reads only immediate assertions and clocked properties of one
expression, so each formal property is written that way in a harness beside
the checker, with its history held in harness flops. The same property is
also written as concurrent SVA in the unit's checker and runs in every
simulation. A bounded proof states its depth, which must cover a full pass
of the state it checks. An undecided or timed-out proof fails.

The CAM choice proof runs on a CAM of four 4-byte banks (a 16-byte window,
with windows of 4, 8 and 16 bytes in place of 128, 256 and 512) with one
stream and bytes of two bits. The harness offers two-lane beats and makes
them legal rather than assuming them: a beat holds two bytes of one record,
only a record's last beat may hold one byte, and an offer that was not
taken is offered again unchanged. Modes, windows, OPEN and CLOSE, the
announce and the output's ready are free.

A register that is never written holds a free position and another a free
distance, so a check of the token at that position against that distance
holds for every token and every distance. The harness keeps its own copy of
the window by running position and follows the run of equal bytes at the
chosen distance from the picked byte, up to 34 bytes and the end of the
record, lane 0 before lane 1. Lane 1 at distance 1 compares with lane 0's
byte of the same beat. The token that starts at the picked byte must meet
these rules:

- a match at the chosen distance has exactly the run's length,
- a match farther back than the chosen distance is longer than the run
  there, and a nearer one is at least as long, which is the nearest of
  the longest,
- a literal carries the picked byte, and the run at the chosen distance is
  shorter than 3,
- a distance counts only within the window and the bytes of the frame
  before the picked byte, and the token is decided only once the run has
  ended.

The token is checked where its bundle enters the output queue and again
where it leaves the CAM. At the queue the harness walks the bundle's sources
in the order the queue packs them (the literal at p - 2, the match of lane
0, the match of lane 1, then the literals at p - 1, p and p + 1), so a
bundle out of position order fails there. A bundle holds at most one match
and at most four tokens. At the output, lane 1's token starts where lane
0's ends, and a token beat fills lane 0 or both lanes.

The choice is not yet proved for two lanes. The prove task is 1-step
induction (``smtbmc`` with bitwuzla, depth 2), and its induction step fails
because no lemmas yet tie the two-lane CAM's window, compare registers,
candidate vectors, priority encoder and output queue to the harness. The
task stays in ``make formal`` and is listed in the known issues, so it is
reported as failed in every run without failing CI.

A bounded task (``bmc``, ``smtbmc`` with bitwuzla) checks the same
properties from reset to depth 16 and passed in 533 s in the last ``make
ci`` run. That depth does not cover a full pass of the state. The first
tokens reach the checks at about step 10, and a 34-byte match needs more
than 20 cycles from reset, so length-34 stops are checked only in
simulation. The cover task (depth 16, 523 s) reaches a checked match and a
checked literal in each output lane, a checked match at distance 1 and at
the full window, a match that ends in lane 1, a 3-byte match restarted at
p - 1 that ends in lane 1 at a record end (DR-17), a literal before a match
in one bundle, a record end in each lane, a match decided at a one-byte
beat, lane 1 written across the window end and across a bank boundary, and
input held back by the output queue. The history memory outputs are cut
free, which only adds behaviour. The frame facts of OPEN and CLOSE, passing
beats, the record marks of tokens and a second stream are left out. The
clock gate cell is a wire in this proof, which is exact because every
register behind it has its own enable.

Copies of the design with these deliberate test bugs fail the bounded task
at the queue-entry check (``dv/formal/cam/planted.py`` applies each bug to
a copy under the build folder and runs the task there):

.. table:: Planted bugs of the CAM choice proof

   ======================  ===============================================  ============
   bug                     change in the copy                               bounded run
   ======================  ===============================================  ============
   farther_on_tie          the priority encoder takes the farther half on   step 12
                           a tie
   lane1_without_patch     lane 1 compares with the window at distance 1    step 11
                           instead of lane 0's byte
   select_without_restart  a match that ends in lane 1 takes its distance   step 13
                           from X1 only, never X3
   ======================  ===============================================  ============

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

The proof is unbounded. It is k-induction (``smtbmc`` with bitwuzla,
depth 2) over these properties and a set of lemmas in
``kz_tier_lemma.svh``, each of which is asserted and proved with the rest.
None of them is assumed. The lemmas state that:

- after the sweep the table RAM equals the harness's copy, and during it
  every entry is EMPTY,
- the hot queue holds distinct HOT entries, the frame the ring works on is
  the queue's head, and from its read on the ring's copy equals the entry,
- every frame slot in use holds the frame of a MIGRATING entry, no two
  slots name one entry, and slots, pointers and counts agree,
- the migration unit holds its lock on the table while its read or
  eviction is in the table's pipeline, an eviction there was presented
  unpinned and so cannot be let go, a locked free names a held free slot,
  the RAM output in those pipelines
  and in a commit's write phase is the entry asked for, a registered
  request equals its owner's offer, and a read answer for a live entry
  equals the entry,
- each burst in flight or waiting for its re-issue belongs to a page that
  the engine has started, each slot's open count is the number of them, a
  block has at most one, and a started page of a frame that has not failed,
  with nothing in flight or waiting, was answered OKAY,
- the frames in flight lie in allocation order behind the ring pointer and
  apart from each other and from a frame placed past the room check, and
  the room check's late distance to the oldest frame is never more than the
  room ahead of the pointer now,
- every hot page is free, owned by a live entry or a pending commit that
  holds it in its chain, or swapped and in exactly one of the migration
  unit's free slots,
- the allocation list names only nodes that a link has written, an unlink
  waits behind the link of its frame, and its queue cannot overflow,
  because each swap adds one link and asks for room when it is picked and
  each retire or eviction turns one COLD entry into one unlink.

The list RAM has no reset, so the written nodes are tracked by the harness.
``abc pdr`` was tried first on the same harness without lemmas and had not
converged after 20 minutes, so the lemmas were written for k-induction.
``make build/formal/kz_tier_prove/status`` proved it in 120 s of wall time
(113 s of process time) on the shared machine under a load of about 20.
The read pins stay free inputs, so a pin that appears between the client's
pick and the table's grant, and the client letting that free or eviction
go, are inside the proof. The proof does not say that a pinned frame is
never freed or evicted (the table's refusal) nor that the client keeps
making progress, so the pin term of the slot pick and the let-go itself
are checked in simulation only (``migrate`` unit test, ``pin_free_order``,
``pin_free_sweep``).

The cover task runs a directed environment (the define
``KZ_TIER_COVER``): no pins, drains or commands, urgent migration, and an
engine that starts a page whenever it may and answers one burst in every
cycle. Its traces are traces of the proof's environment too. With
``btor btormc`` to depth 26 it reaches a take at step 16, the first page
burst at step 18, a COLD swap and a FAULTED write at step 21, a free at
step 23 and a commit that retires a COLD frame at step 24, and ``make
build/formal/kz_tier_cover/status`` took 46 s (38 s of process time). With the CAM proof, ``time make formal`` took 8 min 27 s
with the four tasks one after the other (4 min 15 s of user time), and
``make -j`` runs them side by side.

The deep task (``deep``, the define ``KZ_TIER_DEEP``, depth 56, outside CI)
adds the covers of a second swap, a placement that wraps to block 0, an
eviction, and a link of a list node that was linked and unlinked before. In
one run of these covers with ``btor btormc`` the second swap was reached at
step 32, and the other three were not reached by step 35 after 20 minutes,
when the run was stopped. With the free slots a run was stopped at
40 minutes with the same three unreached at step 39. Their shortest traces take two frames through
their swaps and place a third over one of them. The ``evict`` task (the
define ``KZ_TIER_REACH``, outside CI) writes the eviction as a failing
assertion for ``abc bmc3``, with every answer OKAY and the other assertions
removed, and it ends in FAIL when it reaches one. In its run ``abc bmc3``
reached an eviction at step 54 after 768 s (881 s with the free slots), and SymbiYosys was still
replaying the trace to write it out 5 minutes later. The wrap and the
relink are not shown reachable in this configuration.

The hot tier's link table, the page reads and the master port are outside
the proof, and so is the cold frames' ownership of their blocks once they
are COLD (eviction of a frame whose blocks a new frame passes over), which
the eviction tests and the Murphi model check.

The same rules run in every top-level simulation as concurrent assertions.
``kz_tier_own_chk`` is bound at the top, because the unit benches drive the
table with any entries. It checks the state steps, the chain shape of live
writes, the frame kept by migration writes, and that no page ends the
chains of two live entries or is freed by migration while it ends a live
entry's chain (pages inside a chain are not seen at the table). This last
check held over the 88 frees of ``tiering_random_3`` and in
``tiering_random``. ``kz_migrate_chk`` checks
that every COLD write is the swap of the oldest slot with one OKAY answer
for each page and lies inside the ring, and that only the pages of a frame
written COLD are freed. The proof's lemmas have no counterparts in
simulation, and neither has the write index check, because the table of
the block covers every frame index.

Copies of the design with these deliberate test bugs fail the proof. The
bounded task (``bugs``, ``abc bmc3`` to depth 26) gives a trace from reset,
and the induction of the prove task fails at a lemma:

.. table:: Planted bugs of the tier ownership proof

   ======================  ==============================================  =====================  ============
   bug                     change in the copy                              bounded run            induction
   ======================  ==============================================  =====================  ============
   cold_on_fault           a frame that failed past its retries goes COLD  step 21, COLD write    COLD write
   retry_counted_done      a failed burst that will be re-issued counts    step 20, engine lemma  engine lemma
                           as answered
   free_before_swap        the frame's chain is put in a free slot at the  step 17, page lemma    page lemma
                           take
   free_on_fault           a FAULTED frame's pages are freed               step 22, page lemma    page lemma
   withdraw_drops_chain    a free let go for a pin also empties its slot   step 24, page lemma    page lemma
   ======================  ==============================================  =====================  ============

``dv/formal/tier/planted.py`` applies each bug to a copy under ``build`` and
runs the ``bugs`` task there, or the task named by ``--task``. In
simulation, the eviction test on the ``cold_on_fault`` copy stops at the
migration checker's COLD write check, as well as at the scoreboard.

The tiering protocol has a Murphi model of one stream with two entries,
sequences modulo 4, three hot pages, frames of up to two pages, three cold
blocks, two pins and a retry limit of 1. It checks that every committed
frame is held by its tier, that no page is lost or shared, that HOT entries
and the hot queue agree, that pinned frames stay in place and that the
stream can always open another frame. Its cover statements ask that a
fault, an eviction, a wait for a pin and the ring wrap be reachable, so
that no check passes for lack of a case. ``make model`` runs it outside CI
with a limit of five minutes, and it explored 3,662,689 states in 70 s on
eight threads. It leaves out more than one stream, the records inside a
frame, the timing of the tier-table port, the watermark and MIGRATE_ALL
triggers, two frames in flight at once, cold read errors, the staging
buffers, resume on cold frames, the reservation counters (a frame takes
free pages up to its size) and the Q-Channel. A second model, of that port
cycle by cycle, is planned, because migration and eviction read an entry
and write it later. Each counterexample that a model finds becomes a test.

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
draws the lines once with ``shuf`` across the units, half of them in
control logic, and picks each fault from a fixed list of operators (an
inverted condition, a swapped comparison, a constant off by one, a stuck
enable). One table holds the old text, the new text and the test that must
catch it, and says that these are deliberate test bugs. The table is
committed before any run, a row leaves it only if it does not build or its
line is gone, and later draws only add rows. Each unit has a fixed share of
the rows, set by its expected size, and the share lines at the top of the
table give each unit's rows, its control rows and its test.
``util/mutants.py draw`` draws the rows that a share lacks, and ``make
mutants`` runs every row.

A fault is killed when its test fails by an assertion, a scoreboard
mismatch or the cycle watchdog, never by a build error or a wall-clock
time-out. A survivor gets a new test or is proved equivalent with eqy or
mcy, or by a SymbiYosys proof from reset that the mutated value never
reaches an output, and its status then reads ``equivalent:`` followed by
the reason. At most two are waived, each with the status ``waived:`` and a
reason. The proof of M26 reads its unit's RAM as a black box
(``dv/mutants/ram_1p_blackbox.sv``), so that its read data are free inputs.
A unit's share joins CI in the change where the unit's own tests first
pass.

The two-lane CAM replaced the match stage, so the CAM's rows M31 and M32
left the table with their lines. The CAM drew M41 and M42 in their place,
and M42 once more because its first draw indexed past a mask and did not
build. Both are killed by the cam unit test. The other rows of the ingest
unit, the time-series encoder and the frame builder still find their lines
and are killed as before.

Netlist checks
--------------

The synthesized netlist is checked twice outside CI, by a proof and by
simulation.

``make synth`` builds the whole design once, with the ports of the twelve
units kept as written, and ``make pnr`` lays out that netlist. Inside a unit
the netlist is optimized as usual, but no logic crosses a unit's ports.
``make eq`` proves it equal to the RTL in a chain of fourteen jobs:

- each unit module of the netlist against the RTL of that unit alone,
- the module ``kz_top`` of the netlist against the RTL of ``kz_top`` with the
  twelve units as black boxes, which covers the reset synchronizer, the ten
  unit clock gates, the wake terms and the wiring, and compares every pin of
  every unit,
- the routed netlist of ``make pnr`` against the whole synthesized netlist.

The SRAM macros are library cells without a function and are compared at
their pins. Registers are not paired by name, and every start state of the
netlist must act as some start state of the RTL. Where the RTL reads past the
end of an array (two reads in ``kz_cam_out`` and one in ``kz_migrate``), its
value is left free. The clock gates are the library's cell in both designs
and are compared as cells, and each unit's own clock port is a clock of its
job. The checker's guard against pulses on clocks and clears is best effort
only, and no clock-crossing check is made. Every module of the
netlist must be the subject of a job. Only a proof passes. A difference, no
answer within the budget or a missing input fails the target, and the reason
is printed beside the job.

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

``make gls-routed`` runs the same eight tests on the routed netlist of
``make pnr``, or on the one that ``GLS_ROUTED_NETLIST`` names. That netlist
is flat, with the clock tree and the buffers of the layout, and has no unit
ports. A stand-in for ``kz_top`` (``dv/gls/kz_gls_routed_top.sv``) drives
the ports from the netlist and runs a copy of the RTL beside it on the same
inputs. The frame monitor and the rate counters read the unit ports of that
copy. After the reset, every control output of the netlist is compared with
the copy in every cycle, and every bus while the copy marks it valid. A bit
that the copy leaves unknown is not compared. The watch is bound to the
stand-in, so an unknown output of the netlist still fails the test, and the
read-back checks against the reference model read the netlist's slave port
as before. The frame monitor's checks of the hot tier's write port and the
tier table's commit port then apply to the RTL copy, not to the netlist. A
fault inside the routed netlist is found only where it reaches an output.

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
   the twelve unit modules of the         all proved, ``kz_cam`` in 2,636 s,              ``make eq``
   netlist, each against its RTL          ``kz_decomp`` in 212 s, others within 55 s
   ``kz_top`` of the netlist against its  proved in 1 s                                   ``make eq``
   RTL, units boxed
   routed netlist against the netlist of  proved in 109 s                                 ``make eq``
   synthesis
   each unit's own netlist against its    all twelve proved, ``kz_tier`` in 148 s,        ``make eq-units``
   RTL                                    ``kz_cam`` in 56 s, the others within 25 s
   eight gate-level tests                 all passed, 102 s (``q_deny_open``) to 1,452 s  ``make gls``
                                          (``cold_read``) each, two at a time
   eight gate-level tests on the routed   all passed, 19 s (``q_accept``) to 1,650 s      ``make gls-routed``
   netlist beside the RTL                 (``raw_random``) each, two at a time
   =====================================  ==============================================  ================

The times were taken on a loaded machine, three equivalence jobs at a
time beside both sets of gate-level tests and other layout runs. The chain
and both sets of gate-level tests were run on the netlists of release 1.0
with the register unit's held-command fix, and ``eq-units`` on an earlier
state of the release. Two faults planted by hand in copies of
the netlist (deliberate test bugs: a unit's clock pin moved to another
unit's gated clock in ``kz_top``, and one gate of ``kz_power`` changed)
were both reported as differences.

An earlier whole-design job, on the flat netlist that was laid out before,
gave no answer within 3,600 s, and a run from four cycles of reset reported
a difference at ``s_axi_rresp_o[0]``. The flat job is no longer run. The
difference is not a fault, by our reading of the RTL and of the register
record of synthesis (the job itself was not run again). Bit 0 of the read
response is only ever written as 0, because the
slave answers OKAY or SLVERR alone, so synthesis removes those bits of the
R queue as constant. In the RTL they have no reset and show their power-up
value while ``s_axi_rvalid_o`` is low. A comparison from reset that does not
let these bits power up as the netlist needs sees a difference there, which
the bus allows. The 1,176 registers of the RTL that were left without a
partner are exactly the bits that the register record of the flat run
lists as merged into a twin (124) or removed as constant (751) or unused
(301).

The unit netlists of ``make synth-units`` are built from each unit's files
alone, so ``eq-units`` does not prove the netlist that is laid out.
A copy of the gate netlist with one read data bit of the slave driven
unknown failed ``q_deny_open`` on the watch, so the watch can fail.
A copy of the routed netlist with the drivers of ``s_axi_rdata_o[0]`` and
``s_axi_rdata_o[1]`` swapped (a deliberate test bug) failed ``q_deny_open``
on the port comparison with the RTL copy, so that comparison can fail too.
The routed netlist holds no
antenna diodes, fill or tap cells, because the flow leaves them out of its
Verilog.

Tests that read a net inside a unit cannot run on the netlist:
``cam_quarter`` counts the CAM's enabled comparator banks through a probe
bound into ``kz_cam``, and the unit tests drive units alone. The bound
checkers of ``rtl/sva`` name internal signals too and are left out.

Layout checks
-------------

``make drc`` and ``make lvs`` run the PDK's KLayout decks on the GDS of
``make pnr``, or on the layout that ``LAYOUT_GDS`` names (with
``LAYOUT_NETLIST`` and ``LAYOUT_DEF`` for LVS). They run once per release,
outside CI, and each deck is stopped after two hours
(``LAYOUT_CHECK_TIMEOUT``).

Before DRC, ``syn/gds_check.py`` checks that the merged GDS holds a layout
for every cell and macro that the top cell places, because a cell that the
flow knew only from its LEF view arrives empty and gives false opens in LVS.
The flow writes pin shapes on datatype 2, where the deck reads pins. DRC runs
the main rule set in deep mode in one process, because a run split by table
(``--mp``) derives the layers again in every part. ``DRC_DECKS`` adds the
density rules (``density``) and the extra rule set (``sg13g2_maximal``).
``syn/layout_check.py`` prints the violations per rule and fails on a
violation, a missing report or a deck that did not finish. The deck writes
its report only at the end, so for a deck that was stopped the script can
name only the rules that the log shows as computed.

LVS compares the layout with a CDL netlist that ``syn/lvs_netlist.py``
writes from the routed Verilog netlist and the kit's CDL views of the cells
and SRAM macros. The antenna diodes that the router added are only in the
DEF, so they are taken from there. Every power pin goes to VDD or VSS, and
internal nets get plain names. Fill cells hold no devices and are left out.

A probe layout of one inverter and a Metal1 line 0.1 um wide failed
``make drc`` on rule M1.a alone, so the check can fail.

The first layout that was checked is the one of ``make pnr`` on an earlier
state of this release (250,082 cells, 21 SRAM macros, a die of 3,863 um
square). Its GDS
holds the layouts of all 95 cell types and all five SRAM macro types that the
top cell places. Counted flat, Metal1 holds 122 million shapes and Metal3
20 million. No deck finished on the whole chip within the time we had, on a
machine whose load average stayed between 30 and 90. The whole-chip runs of
the main deck and of LVS were started by hand, with the options and the
netlist that the targets now use:

- The full main deck in deep mode was stopped after 43 minutes, still in its
  layer derivations, because its nwell rules NW.b and NW.b1 extract the well
  connectivity through every metal layer of the chip. On a region of 3% of
  the die those two rules later took 20 minutes each.
- Every main table except nwell and nbulay, which skips that connectivity
  (``make drc-tables``), read the layers and derived them in 58 minutes. It
  was stopped after 80 minutes, at rule AFil.c1, having computed six rules
  (PWB.e, PWB.e1, PWB.f, PWB.f1, Act.a and Act.b). The deck writes its
  report at the end, so their results are lost.
- LVS in deep mode was stopped after 86 minutes, to keep memory free for the
  other runs, while it was still in the deck's general derivations. It
  compared nothing.

The full main deck finished on one region, from (0, 1000) to (700, 1700) um,
which holds the die's left edge, three SRAM macros and standard cells
(``syn/gds_clip.py``, then ``make drc`` with ``LAYOUT_GDS``). All 590 rules
ran, in 74 minutes, and found 473 violations of 16 rules. Of these, 457 lie
on the clip boundary or in cells that the clip cut, where the cut leaves
narrow shapes and half contacts (Act.a, Gat.a, pSD.c1, Cnt.c, Cnt.d, Cnt.g2,
CntB.h1, M1.a, M2.a, M3.a, M5.a, V1.a, V1.c, V2.a and V2.c). The other 16 are
metal1_pin_Offgrid on pin shapes inside the SRAM macros' own bit line driver
cell (``RM_IHPSG13_1P_BLDRV``), as the PDK ships it. Nothing was found in
the routing or in an uncut cell of the region. A run of the extra rule set
on the same region was stopped after 72 minutes, 64 of them in the extra
rules, without a result. The density rules were not run on that region.

.. table:: Layout check results

   ==================================  ============================================  ==========================
   check                               result                                        measured by
   ==================================  ============================================  ==========================
   cell and macro layouts in the GDS   all 95 cell types and 5 macro types present   ``make drc``
   main DRC deck, whole chip           stopped after 43 min in its derivations,      by hand, with the
                                       no rule result                                options of ``make drc``
   main tables without nwell and       stopped after 80 min, six rules computed,     ``make drc-tables``
   nbulay, whole chip                  no result written
   main DRC deck, one region of 3%     590 rules in 74 min, 16 violations inside     ``make drc`` on a clip
                                       the PDK's SRAM macro, 457 at the clip edge
   extra rule set, the same region     stopped after 72 min, no result               ``make drc`` on a clip
   LVS, whole chip                     stopped after 86 min in its derivations       by hand, with the
                                                                                     steps of ``make lvs``
   ==================================  ============================================  ==========================

Whole-chip runs on release 1.0
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs, and those of the subsections below, were made on the first
layout of release 1.0, before the register unit's held-command store was
fixed. The fix changed one unit's logic by a few gates, and the layout
that ``make pnr`` gives now was not put through the PDK's decks.

The first layout of release 1.0 has 254,411 cells, 21 SRAM macros and a die of
3,874 um square, and its GDS holds 757 million polygons counted flat. The
GDS check passed: all 96 cell types and 5 macro types that the top cell
places have their layouts. ``make drc`` (main deck) and ``make lvs`` ran
side by side for their full two hours on eight cores, beside smaller
layout runs of ours that were niced. Memory was full for the last 40
minutes, and 0.6 GB went to swap. Neither finished. The stages below are
read from the decks' own logs.

.. table:: Whole-chip DRC and LVS on release 1.0, two hours each

   ====================================  ============  ============  ========
   stage                                 DRC started   LVS started   memory
   ====================================  ============  ============  ========
   layers read                           0:00          0:00          2.1 GB
   general derivations                   0:08          0:12          2-10 GB
   device derivations (LVS)                            1:05          7.4 GB
   connectivity setup (DRC)              0:37                        10 GB
   first rule, NW.b (DRC)                1:02                        11 GB
   stopped                               2:00, in      2:00, in ESD  15.7 GB
                                         NW.b          derivations   / 7.5 GB
   ====================================  ============  ============  ========

DRC spent its first hour deriving layers and setting up the well
connectivity, and its second hour in NW.b, the first of its 590 rules,
which checks nwell spacing by the potential of each well and so extracts the
connectivity of every well through every metal layer of the chip. The deck
writes its report only when it ends, so no rule result came out of the run.
LVS spent its two hours deriving layers and devices and stopped before
extraction, so nothing was compared.

KLayout ignores the stop signal while it computes, and the first DRC run
went on after its runner had been stopped, until it was killed by hand
three minutes later. The targets now send the kill signal itself when
``LAYOUT_CHECK_TIMEOUT`` runs out.

What was checked instead is given in the subsections below: the PDK's SRAM
macros alone through both decks, one unit of the design laid out and
checked whole, the density rules, and the main deck over the whole chip in
tiles.


SRAM macros as shipped
~~~~~~~~~~~~~~~~~~~~~~

The chip places 21 SRAM macros of five types from the PDK. To tell what the
whole-chip reports find inside a macro from what they find in our own
layout, we ran each type alone through the same decks, from the PDK's GDS
and CDL views, with the macro as top cell. DRC used the runner options of
``make drc`` for the main deck and for the extra rule set, and LVS used those
of ``make lvs`` (deep mode) with the macro's own CDL as the schematic. The
DRC runner was given two threads (``--density_thr=2``) instead of all cores,
which changes how the work is spread but not which rules run. The DRC runs
and the LVS runs of the macros as shipped were made by hand, and the LVS runs
with our CDL preparation by ``make lvs-macro``. They ran one to three at a
time on a machine shared with other layout runs (load average 25 to 30 on
eight cores), so the times are only a guide:

.. code-block:: sh

   tech=$PDK_ROOT/ihp-sg13g2/libs.tech/klayout/tech
   sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram
   python3 $tech/drc/run_drc.py --path=$sram/gds/MACRO.gds --topcell=MACRO \
     --run_dir=DIR --density_thr=2 OPTIONS   # OPTIONS as drc_deck in the Makefile
   python3 syn/layout_check.py drc DIR --deck main    # or sg13g2_maximal
   python3 syn/drc_cells.py DIR/REPORT.lyrdb --gds $sram/gds/MACRO.gds --top MACRO
   python3 $tech/lvs/run_lvs.py --layout=$sram/gds/MACRO.gds --netlist=$sram/cdl/MACRO.cdl \
     --topcell=MACRO --run_dir=DIR --run_mode=deep     # as shipped
   python3 syn/layout_check.py lvs DIR
   python3 syn/lvs_report.py DIR/MACRO.lvsdb
   make lvs-macro LVS_MACRO=MACRO                      # with the CDL prepared

``syn/drc_cells.py`` lists the report's items per rule and cell, with the
number of placements of that cell. ``syn/lvs_report.py`` lists the circuits
that do not match, with their unmatched devices, nets and pins, and the
device counts of both sides counted flat.

The macros draw their top-level pins on Metal2 and Metal4 with datatype 2
and put the labels on the text datatype 25, which is where the LVS deck
reads labels. Inside the macro, most cell labels are on datatype 2, which the
deck does not read as labels, so many pins of the macro's own cells are
unnamed in the extracted netlist. The comparison does not need those names.
In the 64x64, 1024x32, 1024x64 and dual-port macros, each top-level pin of
the CDL, including ``VDD!``, ``VDDARRAY!`` and ``VSS!``, was found in the
layout under its own name, and the layout had no other named pin.

The main deck ran all 590 rules on every macro. Its only finding is
metal1_pin_Offgrid in the bit line driver cell ``RM_IHPSG13_1P_BLDRV``, which
the four single-port types place. The cell's ``VDD!`` pin rectangle on
Metal1 datatype 2 spans x = 0.001 to 0.601 um in the cell's own
coordinates, so its left and right edges lie 1 nm off the 5 nm grid. The
drawn Metal1 of the cell is on grid. The deep-mode report names each corner
once per orientation in which the cell is placed (r0 and m90), which gives 8
items per macro, while the shape occurs once in each placement of the cell.
The dual-port macro does not use this cell and is clean.

The flow's GDS merge reads the five macro GDS files into one layout and
adds the contents of cells of the same name together. In the release GDS,
``RM_IHPSG13_1P_BLDRV`` holds four copies of its shapes and
``RSC_IHPSG13_INVX2`` five. The five files share 89 cell names, and each of
these cells has the same geometry in every file (compared flat, layer by
layer after merging, with label texts and positions), so the merged cells
are geometrically those of each macro and the results above carry over to
the chip.

When the whole-chip report is read, items of metal1_pin_Offgrid in
``RM_IHPSG13_1P_BLDRV`` (or in a renamed copy of it in the merged GDS) come
from the PDK as shipped. Every other item, including one at the edge of a
macro, comes from our layout or from the way it meets the macro.

With the options of the extra rule set, the runner first runs the main
deck's forbidden-layer and pin tables and then the extra rules. The runner
merges the two reports of such a run into one file (ending in
``_full.lyrdb``), so ``syn/layout_check.py`` finds no report of the extra
rule set and fails the run even when it is clean. For these runs we read
the merged report with ``syn/drc_cells.py`` and the deck's own count
(``Number of DRC errors for maximum rule set``) instead. On the 64x64, 1024x32 and dual-port macros the
extra rule set ran all 284 of its rules, in 3.5, 10.1 and 11.2 minutes, and
found nothing, and the forbidden-layer and pin tables passed as well. On
the 1024x64 macro it was stopped at our time limit after 10 minutes, with
no rule result written, and it was not run on the 2048x64 macro.

.. table:: SRAM macros alone through the kit's DRC decks (names without ``RM_IHPSG13_`` and ``_c2_bm_bist``)

   ==========  ======  ============================  ====================
   macro       placed  main deck                     extra rule set
   ==========  ======  ============================  ====================
   1P_64x64    8       590 rules in 0.8 min,         284 rules in 3.5
                       8 items metal1_pin_Offgrid    min, clean
                       in 1P_BLDRV (256 placed)
   1P_1024x32  1       590 rules in 2.1 min,         284 rules in 10.1
                       8 items metal1_pin_Offgrid    min, clean
                       in 1P_BLDRV (128 placed)
   1P_1024x64  7       590 rules in 6.5 min,         stopped at 10 min,
                       8 items metal1_pin_Offgrid    no result
                       in 1P_BLDRV (256 placed)
   1P_2048x64  4       590 rules in 7.4 min,         not run
                       8 items metal1_pin_Offgrid
                       in 1P_BLDRV (256 placed)
   2P_512x32   1       590 rules in 2.6 min,         284 rules in 11.2
                       clean                         min, clean
   ==========  ======  ============================  ====================

As shipped, no macro matches its own CDL. Counted flat, both sides hold the
same number of sg13_lv_nmos and sg13_lv_pmos devices and the same number of
resistors, layer by layer once the resistors are named alike (table below).
With the preparation described next, the four single-port types match, and
the compare of the dual-port macro did not finish in two hours. The two
views differ in how they write the same circuit:

- The CDL writes every metal resistor with the model ``lvsres``, which the
  deck reads as a device class of its own (``LVSRES``, R = 0). The layout
  side extracts the same resistors from the resistor marker (datatype 29) as
  ``res_metal1``, ``res_metal2`` and ``res_metal3``, and the classes never
  pair.
- The CDL gives every ``lvsres`` the size 0.26 by 0.6 um. The deck compares W
  and L of a metal resistor, and the bit cells draw their three resistors on
  wires 0.2 um wide.
- The CDL puts the macro's size into the names of its array and periphery
  cells (``RM_IHPSG13_64x64_c2_1P_CTRL``), where the GDS has
  ``RM_IHPSG13_1P_CTRL``. Only the top cell and the ``RSC_IHPSG13_*`` leaf
  cells share their names, so the compare flattens the rest, the array
  included. Such a compare of the 64x64 macro had not finished after 28
  minutes.
- Some cells are cut differently in the two views, as listed in the next
  table. Where neighbouring cells overlap, the deck extracts the devices
  that they share in the parent. Some cells draw a supply rail as two nets
  that only their parent joins, and some parents draw a library cell flat.
- Because a subcircuit does not match, the deck skips every circuit above
  it, up to the macro's top, so the array and periphery are never compared.

``syn/lvs_netlist.py`` now translates these differences when it reads the
kit's SRAM CDL views, both for ``make lvs`` and for ``make lvs-macro``, which
checks one macro alone against its own CDL:

- The size is taken out of each cell name, except in the four pcells
  (``COLUMN``, ``MATRIX`` and two ``DLY``), whose contents depend on it and
  which the compare still flattens.
- Each ``lvsres`` is written as the metal resistor of the layer that the GDS
  draws it on: Metal1 in ``RSC_IHPSG13_CDLYX1_DUMMY``, Metal2 in
  ``RSC_IHPSG13_MET2RES`` and for the bit line segments of the bit cells,
  Metal3 in ``RSC_IHPSG13_MET3RES`` and for the word line segments. The bit
  cells' resistors are written 0.2 um wide, as drawn. A resistor that falls
  under no rule stops the script.
- The cells of the table are written into their parents, so that the
  compare flattens their layout cells too and compares their devices one
  level up.

No device is left out and no two nets are joined by this preparation. A cell
written into its parent brings all of its devices, and its supply nets meet
only where the parent's layout joins them. The script reads all 28 CDL views
of the kit for ``make lvs`` and stops if a cell name that two macros share
after the renaming stands for two different circuits, which happens for none
of them.

.. table:: Cells written into their parents for LVS (names without ``RM_IHPSG13_`` and ``RSC_IHPSG13_``)

   ======================  =====================================  =====================
   cell                    difference of the GDS                  found on
   ======================  =====================================  =====================
   WLDRVX8                 nmos extracted in the parent           64x64, 1024x64,
                                                                  2048x64
   1P_BITKIT_CELL          transistors extracted in the parent    64x64
   2P_BITKIT_CELL          transistors extracted in the parent    dual-port
   2P_COLCTRL2             devices extracted in the parent        dual-port
   DFPQD_MSAFFX2P          supply rail drawn as two nets          dual-port
   1P_BLDRV                supply rail drawn as two nets          64x64
   2P_BLDRV                supply rail drawn as two nets          dual-port
   1P_COLDEC2              supply rail drawn as two nets          64x64
   2P_COLDEC2              supply rail drawn as two nets          dual-port
   2P_CTRL                 supply rail drawn as two nets          dual-port
   1P_DLY_MUX              supply rail drawn as two nets          64x64
   1P_COLDRV13X4           supply rail drawn as four nets         1024x32
   1P_BITKIT_16x2_EDGE_LR  unlabelled dummy gates                 64x64
   CINVX4, in DEC04 only   drawn flat in the parent               64x64, dual-port
   NAND2X2, in BLDRV only  drawn flat in the parent               64x64, dual-port
   INVX2, in BLDRV only    drawn flat in the parent               64x64, dual-port
   ======================  =====================================  =====================

``RSC_IHPSG13_WLDRVX8`` is placed at a pitch of 3.06 um, less than its width
of 3.57 um, so the nmos diffusions of neighbouring drivers merge. The
transistors of the bit cells are likewise extracted in the block of 16 by 2
cells. The edge cell
``RM_IHPSG13_1P_BITKIT_16x2_EDGE_LR`` holds 32 dummy gates, half on the word
lines and half on floating nets. Its pins carry no label that the deck
reads, so the compare cannot tell the two halves apart and pairs them with
the word line pins at random.

.. table:: LVS of each macro type against its own CDL (names as above)

   ==========  ==========================  ===============================
   macro       as shipped, by hand         ``make lvs-macro``
   ==========  ==========================  ===============================
   1P_64x64    no match, 0.4 min,          match, 0.4 min, 0.4 GB
               CDLYX1_DUMMY and WLDRVX8
   1P_1024x32  no match, 1.5 min,          match, 4.3 min, 0.5 GB
               CDLYX1_DUMMY
   1P_1024x64  no match, 5.9 min,          match, 9.9 min, 0.6 GB
               CDLYX1_DUMMY and WLDRVX8
   1P_2048x64  no match, 5.0 min,          match, 31.0 min, 0.8 GB
               CDLYX1_DUMMY and WLDRVX8
   2P_512x32   no match, 3.8 min,          not finished, stopped at the
               CDLYX1_DUMMY and            limit of 120 min, 118 of them
               DFPQD_MSAFFX2P              in the compare
   ==========  ==========================  ===============================

The times are those of the deck, and the memory is the peak resident size of
the run. Most of the time of the larger types goes into the compare of the
macro's top circuit (25 of the 31 minutes of the 2048x64 macro). The dual-
port compare had run for 118 minutes at 0.5 GB when the time limit of ``make
lvs-macro`` (``LAYOUT_CHECK_TIMEOUT``, two hours) stopped it, so that type
is not shown to match. Its top circuit holds the contents of the 32
placements of ``RM_IHPSG13_2P_COLCTRL2``, which are written into it, beside
512 bit cell blocks. Every matched compare paired some nets with a warning
(152 on the 64x64 macro, 1,180 on the 1024x32 one). These are the internal
nets of the fill capacitor cells, which are alike and can be swapped.

Counted flat, the layout and the CDL hold the same devices in every macro:

.. table:: Devices counted flat, layout and CDL

   ==========  ============  ============  ===========================  ==============
   macro       sg13_lv_nmos  sg13_lv_pmos  layout res_metal1 / 2 / 3    CDL ``lvsres``
   ==========  ============  ============  ===========================  ==============
   1P_64x64    23,737        16,505        15 / 4,354 / 4,480           8,849
   1P_1024x32  139,795       72,755        10 / 32,928 / 32,960         65,898
   1P_1024x64  274,193       142,161       10 / 65,824 / 65,920         131,754
   1P_2048x64  541,301       276,149       6 / 131,392 / 131,456        262,854
   2P_512x32   109,692       44,220        32 / 33,056 / 33,152         66,240
   ==========  ============  ============  ===========================  ==============

The only difference between the two views that is more than a matter of
writing is the width of the bit cells' resistors, 0.26 um in the CDL and
0.2 um in the GDS. These resistors are LVS separators of no resistance that
keep the bit line and word line segments apart, so the difference does not
change the circuit. We record it as a fault of the kit's CDL. The
preparation writes the drawn width, because otherwise no bit cell block
can match.

The faults below are deliberate test faults, each planted in a copy of the
64x64 macro's GDS by ``syn/sram_plant.py`` or in a copy of its CDL, and
checked by ``make lvs-macro`` with ``LVS_MACRO_GDS`` or ``LVS_MACRO_CDL``.
Each of the four fails.

.. table:: Deliberate test faults in a copy of the 64x64 macro

   ===========================================  ==============================================
   fault                                        outcome of ``make lvs-macro``
   ===========================================  ==============================================
   short: Metal2 bar from (194.5, 1.63) to      fails in 1.1 min, the macro's top circuit does
   (195.355, 1.83) um joining the wires of      not match (nets ``A_DIN<17>`` and
   pins ``A_DIN<17>`` and ``A_BIST_DIN<17>``    ``A_BIST_DIN<17>`` unmatched), its 34 cell
                                                circuits match
   open: 0.5 um cut across the wire of pin      fails in 1.2 min. Every circuit matches, but
   ``A_BIST_DIN<16>`` from (183.985, 1.63) to   the pin is left on the stub below the cut, and
   (184.245, 2.13) um                           the deck's strict port check fails the run
   resistor taken out: the Metal2 resistor      fails in 1.0 min, ``RM_IHPSG13_1P_DEC04`` does
   marker removed from the resistor cell that   not match (two res_metal2 missing, each of
   ``RM_IHPSG13_1P_DEC04`` places twice         their net pairs joined)
   resistor changed: ``RSC_IHPSG13_MET2RES``    fails in 0.8 min, ``RM_IHPSG13_1P_DEC04`` does
   0.6 um changed to 1.2 um long in the CDL     not match (its two res_metal2 are unmatched)
   ===========================================  ==============================================

Checks on a unit layout
~~~~~~~~~~~~~~~~~~~~~~~

Because no deck has finished on the whole chip, we ran both targets to the
end on the layout of one unit, ``kz_tier``, which places one SRAM macro
(``RM_IHPSG13_1P_1024x64_c2_bm_bist``, the tier table). Its netlist from
``make synth-unit-tier`` holds 12,737 cells. ``make pnr PNR_TOP=kz_tier
PNR_CORES=2`` laid it out in 95 s: 14,680 standard cells and the macro on a
die of 974 um square (core 0.876 mm² at 56.9% utilization), no router DRC
violation, and setup slack +0.765 / +3.800 ns and hold slack +0.249 /
+0.198 ns at the slow and fast corners under the top's constraints. Counted
flat, its GDS holds 14.2 million polygons, nearly all of them inside the
macro. Both targets take the top cell from ``LAYOUT_TOP``, and
``DRC_CORES`` sets the thread count of every DRC deck (the main deck used to
take every core of the machine).

``make drc LAYOUT_TOP=kz_tier PNR_TOP=kz_tier DRC_DECKS=main DRC_CORES=2``
ran all 590 rules of the main deck in 22.8 minutes and found 8 violations,
all of rule metal1_pin_Offgrid on pin shapes inside the macro's bit line
driver cell (``RM_IHPSG13_1P_BLDRV``) as the PDK ships it. Nothing was found
in our routing, in a standard cell or at the macro's edge.
``syn/layout_check.py`` places each violation by the cell that the deck
reports it in and, at the top, by its position against the macros. An
earlier run of the same command, with ``sg13g2_maximal`` added, was stopped
by the kernel for lack of memory while the whole-chip runs were going, and
the extra rule set has not been run on the unit.

LVS compares the unit with its macro in full, from the macro's CDL as
``syn/lvs_netlist.py`` prepares it (see SRAM macros as shipped). ``make lvs
LAYOUT_TOP=kz_tier PNR_TOP=kz_tier`` ran to the end in 103 minutes, 101.6 of
them in the deck, with a peak of 1.3 GB, and the netlists matched. Every
circuit matched: the standard cells, the macro's cells, the macro and the
top cell ``kz_tier``. Counted flat, both sides hold 347,006 sg13_lv_nmos,
214,974 sg13_lv_pmos and 135,594 metal resistors. The deck read the layers
in 1.5 minutes, derived them in 28 minutes (18 of them in its ESD
derivations), extracted the devices and the netlist in 68 minutes and
compared them in 4. The machine's load average stayed between 25 and 30 on
eight cores during the run. Before the preparation, the same command ran in
54 minutes and did not match: two cells inside the macro,
``RSC_IHPSG13_CDLYX1_DUMMY`` and ``RSC_IHPSG13_WLDRVX8``, did not match the
macro's CDL, so the deck skipped the macro and with it the top cell, and
nothing of our design was compared.

``LVS_MACROS=abstract`` compares the design with each macro reduced to its
signal pins, in a copy of the layout (``syn/lvs_abstract.py``) and in the
CDL, so that every wire to a macro pin is compared but neither the macro's
inside nor its power pins are. ``LVS_MACROS=none`` takes the macros out of
both. ``make lvs LAYOUT_TOP=kz_tier PNR_TOP=kz_tier LVS_MACROS=abstract`` ran
to the end in 37.2 minutes and the netlists matched: every standard cell,
every wire of the unit and every wire to the macro's signal pins agree with
the routed netlist. That run and the planted faults below were made before
the preparation, which does not change the abstract mode.

The faults below are deliberate test faults, each planted in a copy of the
unit's GDS by ``syn/gds_plant.py``, which picks the shape from the layout
and the DEF and prints it. The spacing fault was checked on a clip of
40 um square around it (``syn/gds_clip.py``), beside the same clip of the
unchanged layout, because the full deck takes 23 minutes on the unit.

.. table:: Deliberate test faults of the layout checks

   ============================================  =========================================  =========================
   fault                                         outcome                                    measured by
   ============================================  =========================================  =========================
   Metal2 rectangle of 0.64 by 0.2 um joining    fails in 36.6 min: the top circuit         ``make lvs`` with
   nets ``_1511_`` and ``_2783_`` at             ``kz_tier`` does not match, its 46 cell    ``LAYOUT_GDS`` and
   (504.1, 479.74) um                            circuits match                             ``LVS_MACROS=abstract``
   0.5 um cut out of the Metal2 wire of the      fails in 36.6 min: the top circuit         the same
   two-pin net ``u_hot_queue._04166_`` at        ``kz_tier`` does not match, its 46 cell
   (492.56, 476.63) um                           circuits match
   Metal2 rectangle of 0.2 by 1 um placed        fails on M2.b alone, 1 violation at the    ``make drc`` with
   0.1 um from the wire of net                   rectangle, while the unchanged clip gives  ``LAYOUT_GDS`` on the
   ``u_hot_queue._04185_`` at                    the same 102 clip-edge violations of 8     clips, ``DRC_DECKS=main``
   (490.76, 479.5) um                            other rules as the faulty one
   ============================================  =========================================  =========================


Density rules
~~~~~~~~~~~~~

The kit's density rules run as a deck of their own (``make drc
DRC_DECKS=density``). A layer counts its drawn and filler (datatype 22)
shapes, less its slits. The deck checks the density of Activ, GatPoly, Metal1
to Metal5, TopMetal1 and TopMetal2 over the whole chip, and that of Activ and
Metal1 to Metal5 in every window of 800 um square, stepped by 400 um, with one
more row and column of windows flush with the top and right edges. The layout
holds no prBoundary and no seal ring, so the chip area is the layout's extent,
the die of 3,873.75 um square. ``syn/layout_check.py`` counts every rule that
the deck's log shows as run, and prints each layer's global density and each
failing window with its density.

The flow fills Metal1 to TopMetal2 by the platform's fill rules, which place
one shape size per layer (2 by 5 um on Metal1, Metal3 and Metal5, 5 by 2 um on
Metal2 and Metal4, 10 by 5 um and 5 by 10 um on the top metals) at 1.2 um from
other fill and 1 um from any other shape (3 and 4.9 um on the top metals). They
have no entry for Activ or GatPoly. The release layout's DEF holds 881,724
fill shapes, which cover the die as follows:

.. table:: Metal fill of the release layout, from its DEF

   ==========  ==========  ==============
   layer       shapes      share of die
   ==========  ==========  ==============
   Metal1      1,903       0.13%
   Metal2      175,788     11.7%
   Metal3      155,392     10.4%
   Metal4      168,987     11.3%
   Metal5      200,294     13.4%
   TopMetal1   89,680      29.9%
   TopMetal2   89,680      29.9%
   ==========  ==========  ==============

We ran the deck on two clips of the release layout, each 1225 um square
(10% of the die), with ``DRC_CORES=2``: the top-left corner, which holds two
hot-tier macros, parts of two more and the die's left and top edges, and the
centre, which holds standard cells only. The centre clip cuts via cells at
its edge into empty cells, which the GDS check of ``make drc`` refuses, so
there the kit's runner was started by hand with the target's options. A clip
has windows of its own, so its window results describe the region, not the
chip's windows there.

.. table:: Density deck on two clips of the release layout

   ==================  =============  ===============  ===============  ==========================================
   rule                limit          corner clip      centre clip      cause
   ==================  =============  ===============  ===============  ==========================================
   AFil.g, Activ       35% to 55%     30.00%, fails    32.82%, fails    Activ is never filled
   GFil.g, GatPoly     at least 15%   20.34%           19.10%
   M1.j, Metal1        35% to 60%     31.84%, fails    28.52%, fails    the Metal1 fill shape is taller than a row
   M2.j, Metal2        35% to 60%     36.40%           15.98%, fails    few gaps take the fill shape (see below)
   M3.j, Metal3        35% to 60%     38.18%           17.90%, fails    as Metal2
   M4.j, Metal4        35% to 60%     42.07%           19.47%, fails    as Metal2
   M5.j, Metal5        35% to 60%     31.52%, fails    20.81%, fails    as Metal2, and nothing inside the macros
   TM1.c, TopMetal1    25% to 70%     36.18%           36.48%
   TM2.c, TopMetal2    25% to 70%     36.19%           36.53%
   AFil.g2, AFil.g3    25% to 65%     no window fails  no window fails
   M1Fil.h, M1Fil.k    25% to 75%     no window fails  no window fails
   M2Fil.h to M5Fil.h  at least 25%   no window fails  9 of 9 windows   Metal2 14.4% to 16.8%, Metal3 16.7% to
                                                       fail             18.6%, Metal4 18.4% to 19.8%, Metal5
                                                                        18.1% to 21.9%
   Slt.i               slits          none             none
   run                                15.2 min,        16.1 min,
                                      1.2 GB           1.2 GB
   ==================  =============  ===============  ===============  ==========================================

The SRAM macros as the kit ships them hold Activ at 33% to 41%, GatPoly at 19%
to 21%, Metal1 to Metal4 at 35% to 49% and nothing on Metal5 and the top
metals, so a window over a macro column is close to the Activ limit and needs
Metal5 fill over the macro. The Metal1 fill shape is 5 um tall and a cell row
3.78 um, so Metal1 is filled only outside the rows. A 5 by 2 um shape on
Metal2 to Metal5 needs a free gap of 7 by 4 um, and in the standard-cell area
the flow's fill covers only 6.9% of Metal2 (10,373 shapes in the centre clip),
so we take it that few such gaps are left between the routes.

The whole-chip run (``make drc DRC_DECKS=density DRC_CORES=2`` with
``LAYOUT_CHECK_TIMEOUT=1700``) read the layers in 5 minutes (76 million Activ
and 122 million Metal1 polygons) and then spent more than 5 minutes on the
global Activ area, which took 24 s on the centre clip. We stopped it after
11 minutes, at 3.9 GB, because the machine's memory ran short. It computed no
rule. The deck also intersects the whole layer with every failing window once
more, so we expect a whole-chip run to need several hours on a machine of its
own.

``make density-map`` computes the same densities without the deck. It keeps
each layer in a deep region, in a process of its own (``DRC_CORES`` at once),
reads the layer's area in every tile between window edges and sums the tiles
of each window. On both clips it gave the deck's global densities and the
same failing windows to within 0.01% (3 violations on the corner clip, 42 on
the centre clip), in 4.5 and 4.3 minutes on one process at 0.2 and 0.55 GB.
On the whole chip (``make density-map DENSITY_LAYERS="Metal5 TopMetal1
TopMetal2" DRC_CORES=3 LAYOUT_EXTENT=0,0,3873.75,3873.75``) it ran 4.4 minutes
at 1.9 GB per process. Metal5 is at 28.71% (M5.j fails, at least 35%), and 18
of the 81 Metal5 windows are under 25% (M5Fil.h fails, 17.9% to 25.0%), all
in the standard-cell area between the macro columns (four of them reach up to
13% of their area into the right column), none at the die edge. TopMetal1 (36.18%) and TopMetal2 (36.19%) pass. A first run of
all nine layers with four processes was stopped after 12 minutes at 11 GB,
because the machine's memory ran short, so Activ, GatPoly and Metal1 to Metal4
have no whole-chip figure.

The release layout was not changed. From these figures, a layout that meets
the rules needs Activ and GatPoly fill and more fill on Metal1 to Metal5 in
the standard-cell area, which we expect to need smaller shapes than the
platform's fill rules place. The kit ships a KLayout filler with
3.4 um Activ squares, 5 by 1.4 um GatPoly bars and 1 um metal squares, 0.42 um
from other metal, but it fills only inside the holes of the EdgeSeal layer,
and this layout has no seal ring. We did not get to try it on a clip, because
memory was short.

Fill
~~~~

``make fill`` writes a copy of the GDS of ``make pnr``, or of the layout that
``LAYOUT_GDS`` names (top cell ``LAYOUT_TOP``), with fill added on Activ and
Metal1 to Metal5. The copy is ``FILL_GDS``, by default beside the layout with
``_fill`` added to its name, and the density and DRC targets read it through
``LAYOUT_GDS``. The layout and the reports of ``make pnr`` are not changed,
and the router's own metal fill is kept. GatPoly and the top metals already
meet their density rules and get no fill. We did not use the kit's filler,
because it fills only inside a seal ring and works on the whole layout flat
in one process.

``syn/gds_fill.py`` places squares on the filler datatype (22) of each layer,
largest first. Each size is placed on a grid whose pitch and origin lie on
the 5 nm manufacturing grid, then again on that grid shifted by half a
pitch, always in the room that the larger squares left. The die is cut into
tiles of 100 um, filled ``FILL_JOBS`` at a time. A tile reads the shapes
within 4 um of its core and fills only its core shrunk by half the fill
space, so squares of neighbouring tiles keep that space. The script takes
its rule values from the filler tables of the main deck and from the extra
rule set, which checks the fill's own width and spacing.

.. table:: Fill squares and clearances

   ===========  ==================================  ==============================================  =====================
   layer        squares                             clearance                                       rules
   ===========  ==================================  ==============================================  =====================
   Activ        5, 2 and 1 um, 0.42 um apart        0.42 um to Activ, 1.1 um to Cont and GatPoly,   AFil.a, a1, b, c, c1,
                                                    1.0 um to either side of an NWell or nBuLay     d, e, i, j
                                                    edge, 1.0 um to TRANS, 1.5 um to PWell:block
                                                    and none inside it
   Metal1 to    5 um, 1.2 um apart, then 2 and      0.42 um to drawn and pin shapes and to the      MFil.a1, a2, b, c, d
   Metal5       1 um, 0.42 um apart                 router's fill, 1.0 um to TRANS, none on the
                                                    nofill, slit or NoMetFiller layers
   ===========  ==================================  ==============================================  =====================

The 5 um metal squares keep the 1.2 um gap of the kit's fill pattern, so an
open area such as the top of an SRAM macro is filled to 65% and not 85%,
to keep the layer under its 60% maximum. Fill is kept off each SRAM macro
on every layer that the macro draws (Activ to Metal4), so that the macro
keeps the parasitics of its timing views. The kit does not ask for this,
because the macros hold no nofill layer. Metal5 is filled over the macros.

On the tier unit (``make fill PNR_TOP=kz_tier DRC_CORES=2``, 2.5 minutes on
two processes) the fill added 6,975 Activ squares and 39,905 to 61,827 squares
on each metal layer. The densities before fill are from ``make
density-map``, which agreed with the deck on the clips above, and those
after it from ``make drc DRC_DECKS=density`` on the filled copy (37 rules
in 13.2 minutes):

.. table:: Global density of the tier unit before and after fill

   ==========  ========  ========  =============  =======
   layer       before    after     limit          rule
   ==========  ========  ========  =============  =======
   Activ       27.99%    33.14%    35% to 55%     AFil.g fails
   GatPoly     18.69%    18.69%    at least 15%   GFil.g
   Metal1      25.97%    39.69%    35% to 60%     M1.j
   Metal2      25.46%    36.57%    35% to 60%     M2.j
   Metal3      27.70%    36.93%    35% to 60%     M3.j
   Metal4      30.77%    41.39%    35% to 60%     M4.j
   Metal5      29.07%    45.54%    35% to 60%     M5.j
   TopMetal1   35.74%    35.74%    25% to 70%     TM1.c
   TopMetal2   35.78%    35.78%    25% to 70%     TM2.c
   ==========  ========  ========  =============  =======

The unit has four windows of 800 um. Before fill, two windows failed M2Fil.h
(22.3% and 22.6%) and two failed M3Fil.h (24.9%). After fill no window rule
fails, and the only violation of the density deck is AFil.g.

The main deck's filler and metal tables (``make drc-tables
DRC_TABLES="activfiller gatpolyfiller metalnfiller topmetal1filler
topmetal2filler metal1 metaln offgrid"``) ran all 245 of their rules on the
unit before and after fill, in 6.9 and 12.9 minutes on one thread. Both runs
found the same 8 items of metal1_pin_Offgrid inside the SRAM macro's bit
line driver cell as shipped, and nothing else, so the fill added no
violation.

Activ misses AFil.g after two attempts: the kit's pattern of 3.4 um squares
1.6 um apart gave 31.63% (``make density-map``), and 5 um squares 0.42 um
apart 33.14%. No square fits inside a row, because the fill cells carry
Activ and GatPoly of their own and the band of AFil.d along every NWell edge
leaves less than the 1 um minimum width. Of the 48,801 um² of Activ fill,
47,163 um² lie in the die margin outside the core, and the rows in the
macro halo take almost none.
The block can meet AFil.g only with more Activ inside the rows, for example
in fill cells that carry more of it, which changes the layout of
``make pnr`` and was not done.

On the whole chip (``make fill`` with ``FILL_JOBS=2``, on a rebuilt release
layout) the fill took 55 minutes on a machine with a load average of about
34, at 1.8 GB for its three processes early in the run. It added 37,858 Activ
squares (1.34% of the die) and 547,390 to 961,174 squares on each metal
layer (6.95% to 14.34% of the die), and the GDS grew from 493 to 544 MB.
``make density-map`` then ran one layer to a process, because Activ and
Metal1 take more than 3 GB each. Metal5 finished in 10.4 minutes. Metal1
and Metal2 were stopped after 35 and 24 minutes at the end of our time, and
Activ, GatPoly, Metal3, Metal4 and the top metals were not started, so only
Metal5 has a whole-chip figure after fill:

.. table:: Whole-chip density after fill

   ==========  ============  ==============  =======================
   layer       added         after fill      windows under 25%
   ==========  ============  ==============  =======================
   Metal5      14.34%        43.04%          none of 81
   ==========  ============  ==============  =======================

Fill squares never overlap other shapes of their layer, so a layer's
density before fill is the figure after it less the share added. For
Metal5 that gives 28.70%, against the 28.71% that ``make density-map``
measured on the release layout before (see Density rules). Activ gained
only 1.34% of the die, because the die margin is a smaller share of the
chip than of the unit, so we expect AFil.g to fail on the chip as well, but
that was not measured. The density deck was not run on the filled chip or
on its clips, for lack of time.

What the checks above do not cover:

- Timing with fill was not measured. The parasitics of ``make pnr`` are
  extracted without fill, and a metal square may lie 0.42 um from a signal
  wire, so its coupling is not in the slack figures.
- LVS was not run on the filled copy.
- The extra rule set, which holds the fill's width and spacing rules
  (AFil.a, AFil.a1, AFil.b and MFil.a1, MFil.b, MFil.d), was not run on it.
  A short KLayout script outside the repository found no filler shape of the
  unit under 1 um or over 5 um wide and none under 0.42 um from another
  (the router's fill included), on each filled layer. The layout draws no
  TRANS, so MFil.d and AFil.e have nothing to check.

Main deck in tiles
~~~~~~~~~~~~~~~~~~

``make drc-tiles`` runs the main deck over the whole chip as a grid of tiles
that each finish and write their own report. ``syn/gds_tiles.py`` reads the
GDS once and cuts it into ``DRC_TILES`` cores (6x6 by default, 645.6 um
square on this die), each grown by a halo of ``DRC_TILE_HALO`` um (30) on
every side and clipped with its top cell renamed ``kz_top``. Each tile runs
the main deck in deep mode on one thread with the switches of
``drc-tables``, ``DRC_TILE_JOBS`` tiles at a time, and each is stopped after
``LAYOUT_CHECK_TIMEOUT`` seconds. The tiles run in an order that alternates
tiles holding SRAM macros with tiles of standard cells, so that a run
stopped early has judged both. ``DRC_TILE_ONLY`` runs the tiles it names
again and keeps the reports of the others.

Every table runs except nwell and nbulay, because their rules follow the
well connectivity of the whole chip and no tile can judge them. The density
rules and the extra rule set are not run here. That leaves 581 rules.

The halo is set by the longest reach among the rules that run and have
shapes to act on. That reach is 20 um, in LU.a and LU.b (distance from a
transistor to its well tie), and the 10 um of the wide metal rules (M1.f,
Mn.f). 30 um covers it with room for a tie that the clip cuts. The layout
holds no pad, passivation, MIM, seal ring, LBE or slit shapes (the layer
counts of the whole-chip run), so the rules with a longer reach find
nothing to check. TM2.bR (a parallel run of 50 um) and the metal slit rules
(metal wider than 35 um) reach further than the halo, so a violation of
theirs close to a core edge can be missed.

``syn/layout_check.py tiles`` merges the reports. A marker counts only in
the tile whose core holds its centre. The cores are half-open and cover the
die without overlap (the border cores reach outward), so every location is
judged by exactly one tile, and the markers in the halo band, where the clip
cuts shapes, are dropped. The deck reports a marker once in the cell that
holds it, with one example placement, so the script looks up every
placement of that cell (of the same orientation for a marker in an oriented
variant) in the tile's own GDS and judges each. A long marker that crosses a
core edge can be counted once in each tile. A tile without a finished log
and a report fails the check, as does any marker in a core. Every marker,
kept or dropped, is listed in ``violations.txt`` beside the tiles.

A deliberate test fault showed the merge: a copy of tile x2y2 with four
TopMetal1 rectangles 1 um wide (rule TM1.a asks 1.64 um), two drawn in the
top cell and two as placements of one new cell, one of each in the core and
one of each in the halo. The topmetal1 table on that copy kept the two in
the core, at (1331.75, 1332.75) and (1331.75, 1372.75), and dropped the two
in the halo. The copy and its script are not part of the repository.

The first runs of ``make drc-tiles`` were made on the layout of release 1.0,
seven tiles at a time, and were stopped at the end of our time with 13 of 36
tiles finished. Cutting the tiles took 1 min 51 s and 1.6 GB. The machine's
load average was 13 to 21 on 8 cores, because other layout runs shared it.

.. table:: Tiles that finished on the layout of release 1.0

   ========================================  ===============  ==========  ===================
   tiles                                     time per tile    memory      markers in the core
   ========================================  ===============  ==========  ===================
   x0y1, x0y4, x0y5, x1y5, x5y1 to x5y4      11.6 to 29.9     0.7 to      6,362 of
   (SRAM macros and standard cells)          min              0.9 GB      metal1_pin_Offgrid
   x2y1, x2y2, x2y3, x3y2, x3y3              40.9 to 56.3     1.6 to      none
   (standard cells)                          min              1.7 GB
   ========================================  ===============  ==========  ===================

That GDS and its tile reports were lost when the machine was restored. We
rebuilt the layout from the unchanged RTL with ``make synth`` and ``make pnr``
(four cores, 1,731 s at a load average of 18 to 32). ``make pnr-report`` gave
exactly the figures of release 1.0: 254,411 cells and 21 macros, setup slack
+1.950 / +3.762 ns and hold slack +0.162 / +0.141 ns at the slow and fast
corners, a skew of 1.56 ns, 255,749 signal nets with none unrouted or open,
and no router violation. We take it to be the same layout. The first GDS is
gone, so the two files could not be compared.

On the rebuilt layout, ``make drc-tiles`` ran the 23 tiles that the first runs
had not judged (``DRC_TILE_ONLY``), five at a time, in the order of the
manifest. Cutting took 1.5 minutes (its memory was not measured). The load
average was 22 to 50 on 8 cores, from other runs on the machine. Once the
tiles still waiting could no longer finish in our time, no further tile was
started. The one started after that point (x4y3) was killed after 7 minutes.

.. table:: Tiles that finished on the rebuilt layout

   ======  =============================  =======  =========  ===========================
   tile    holds                          minutes  memory GB  markers in the core
   ======  =============================  =======  =========  ===========================
   x0y0    SRAM macros (43% of the core)  35.9     1.1        1,314 of metal1_pin_Offgrid
   x0y2    SRAM macros (37%)              34.3     1.1        3,208 of metal1_pin_Offgrid
   x0y3    SRAM macros (62%)              42.8     0.9        1,604 of metal1_pin_Offgrid
   x1y1    SRAM macros (24%)              35.8     1.4        222 of metal1_pin_Offgrid
   x2y0    standard cells                 42.8     1.5        none
   x2y5    SRAM macros (45%)              40.2     1.1        428 of metal1_pin_Offgrid
   x3y0    standard cells                 61.4     1.6        none
   x3y1    standard cells                 70.3     1.6        none
   x3y4    standard cells                 71.5     1.7        none
   x3y5    standard cells                 59.0     1.5        none
   x5y5    SRAM macros (66%)              30.4     0.8        2,364 of metal1_pin_Offgrid
   ======  =============================  =======  =========  ===========================

In both runs the only violation in the finished cores is metal1_pin_Offgrid on
the four off-grid Metal1 pin shapes of the SRAM macros' bit line driver cell
(``RM_IHPSG13_1P_BLDRV``), as the PDK ships it, with 6,362 markers on the
layout of release 1.0 and 9,140 on the rebuilt one. The clip run above found
the same cell's markers. Nothing was found in the routing, in a standard cell
or at a macro edge. The markers dropped in the halo bands (580 to 6,723 per
tile in the second run) are the same BLDRV markers, which the neighbouring
core judges where that tile has run, and clip artefacts, every one within 2.2
um of the clip edge. The memory is the largest figure that the deck logged.

Of the 36 tiles, 24 have been judged, 13 on the layout of release 1.0 and 11
on the rebuilt one. The other 12 were never judged and fail the check:
x1y0, x1y2, x1y3, x1y4, x2y4, x4y0 to x4y5 and x5y0. ``make drc-tiles`` on
the rebuilt layout fails for these and also for the 13 tiles judged only on
the first GDS, whose reports are gone.

Sign-off
--------

.. table:: Make targets

   ==============  ==================================================================  ================
   target          checks                                                              when
   ==============  ==================================================================  ================
   lint            Verilator ``-Wall`` and slang, with and without the checkers        CI, now
   format-check    every file of rtl/ and rtl/sva/ as the formatter writes it          CI (lint), now
   elab            no unintended latch, loop, undriven or multiply driven net          CI, now
   test            unit and top-level tests, assertions on, targets measured           CI, now
   test-verilator  twelve top-level tests run in Verilator from a random start         CI, now
   crc-tables      the committed CRC tables are what the generator writes              CI, now
   ts-bits         the timestamp rule at 1.5 bits per timestamp or less                CI, now
   gate-check-ci   six top-level tests with the clock gates as designed and held open  CI, now
   gate-check      the same over every top-level test                                  outside CI, now
   regress         the random top-level tests on new seeds                             outside CI, now
   coverage        90% of lines and branches, required cover point bins hit            CI, now
   cover-points    covergroup bins of the cover set, each hit or missed with a reason  outside CI, now
   formal          the SymbiYosys proofs above (the CAM choice, bounded for two        CI, now
                   lanes, and tier ownership)
   mutants         every fault of the table killed, proved equivalent or waived        CI, now
   model           the Murphi model of the tiering protocol                            outside CI, now
   lint-tb         every testbench builds in Verilator (warnings shown, not failed)    outside CI, now
   synth           the full design synthesized and timed                               outside CI, now
   synth-units     each unit synthesized alone and timed                               outside CI, now
   eq              synthesized netlist equal to the RTL, routed netlist equal to it    outside CI, now
   eq-units        each unit's own netlist equal to its RTL                            outside CI, now
   gls             eight top-level tests on the gate netlist from unknown values       outside CI, now
   gls-routed      the same tests on the routed netlist, outputs held to the RTL       outside CI, now
   drc             the PDK's DRC deck on the GDS, no violation                         outside CI, once
   drc-tables      chosen tables of the main deck, no violation                        outside CI, now
   drc-tiles       the main deck without its well tables, tile by tile over the whole  outside CI, once
                   chip, every tile judged and no violation in a core
   density-map     metal density of every window over the whole chip within the        outside CI, once
                   deck's limits
   lvs             the PDK's LVS deck, layout and routed netlist match                 outside CI, once
   lvs-macro       one SRAM macro type alone matches the kit's CDL as prepared         outside CI, once
   pnr             every net routed and connected, no router DRC violation, setup      outside CI, now
                   and hold slack of at least 0 at the slow and the fast corner with
                   extracted parasitics
   ==============  ==================================================================  ================

``make pnr`` ends with ``make pnr-report``, which prints the sign-off
figures and fails on a missed target or a missing report. Unrouted nets are
counted by the final report step, and open nets also by the router's last
violation count. The first layout of release 1.0 predates that count, so
it was taken from its final database with the same commands: 255,749
signal nets, none unrouted or open. The layout with the register unit's
held-command fix was counted by ``make pnr`` itself: 253,728 signal nets,
none unrouted or open. Copies of its reports with a negative setup or hold
slack at either corner, a router violation, an open net or an unrouted net
each failed the sign-off check.

Every lint waiver and coverage exclusion carries its reason. Every unit
now runs at the top level. A release has every feature built and no known
data corruption or hang. The tools that run each target are listed under
``tools/``.

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

``make ci`` runs ``lint``, ``elab``, ``crc-tables``, ``ts-bits``,
``mutants``, ``formal``, ``coverage``, ``test-verilator``,
``gate-check-ci`` and ``test``, and fails when any of them fails. The
stages run side by side under one make with ``JOBS`` job slots (the number
of cores unless set), and the makes below it and the mutation runs take
their slots from it, so the machine is never asked for more than ``JOBS``
jobs, apart from the threads of a synthesis or proof tool. No check is
dropped or shortened to save time. ``cover-points`` is not run, because
``coverage`` lists the bins of every test.

The longest work starts first. ``formal`` and ``coverage`` are started
ahead of ``test``, and ``test`` starts the tests named in ``TEST_SLOW``
first, longest first by CPU time. Each test leaves its wall and CPU seconds
in the file ``time`` of its folder, from which the list is kept. Inside
``coverage``, the Verilator build of the top-level testbench comes first and
``VL_SLOW`` orders its runs. ``test-verilator`` waits for ``coverage`` and
reports its twelve tests from the runs of that stage, which ran every test
from the same build.

Each stage writes its output to ``build/ci/<stage>.log``. Once every stage
has ended, the logs are printed in the order above, then a table of the
result, wall time and CPU time of each stage, and the test summary last, so
that its closing line ends the CI log. Every stage can still be run alone.

We timed each stage alone on an earlier state of this release, with 99
top-level tests, on the shared build machine, with the shell's ``time``
around its own make target. Other work held the load average
between 25 and 90, so only the CPU times below mean something.

.. table:: CPU time of the CI stages, each measured by its own make target

   ==============  ===========  =====================================================
   stage           CPU time     note
   ==============  ===========  =====================================================
   lint            23 s
   elab            1 s
   crc-tables      28 s
   ts-bits         65 s
   mutants         553 s
   formal          255 s        four proof tasks
   coverage        3,340 s      the top-level build about 550 s, the 115 runs 822 s,
                                the unit builds at ``-Os`` and the report the rest
   gate-check-ci   272 s
   test            2,317 s      116 tests, the longest ``ts_bits_streams`` with 167 s
                                and ``idle_activity`` with about 250 s
   ==============  ===========  =====================================================

The unit testbenches have since been compiled without optimization, and
their builds and runs then took 1,505 s instead of about 2,000 s, with the
same coverage report. Together the stages take about 106 minutes of CPU
time, so CI needs at least 14 minutes on eight cores of its own and about an
hour on two. The longest
chain of jobs is in ``coverage``: 26 s to write the C++ of the top-level
testbench, its compilation, and then ``ts_bits_streams``, which takes 209 s
of CPU time in Verilator. That chain is far shorter than the total divided
by eight, so the sum of the jobs, not their order, sets the time of CI.
