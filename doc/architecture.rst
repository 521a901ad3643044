Kazachok-LZSS microarchitecture
===============================

The block runs on one 80 MHz clock with one reset. Records enter on the
AXI4-Stream port, wait whole in the ingest buffer, and are dispatched one at
a time down a byte-serial encode pipeline that ends in the frame builder.
The frame builder writes frames into pages of the hot tier and commits them
to the tier table. Migration moves committed frames to the cold ring over
the AXI4 master, and the read port serves host reads from hot pages or from
a staging buffer filled by the cold fetch unit.

.. code-block:: text

   AXIS ─► kz_ingest ─► kz_ts_enc ─► kz_cam ─► kz_frame_build ─► kz_hot ◄─► kz_migrate ─► AXI4 master
           buffer,      (TS modes)   (LZSS)    groups, CRC,       pages       ▲                  │
           classifier                           header, commit    │           │                  │
                                                   │              │       kz_tier ◄──────────────┤
                                                   └──────────────┼──────► table,                │
                                                                  ▼        hot queue, pins       │
   AXI4 slave ◄── kz_read_port ◄── kz_decomp ◄── hot pages or staging buffer ◄── kz_cold_fetch ◄─┘
   APB ◄─► kz_regs                 kz_power (clock enables, Q-Channel)

Units
-----

.. table:: Units

   ================  ==================================================  ==============================
   module            role                                                memories
   ================  ==================================================  ==============================
   kz_regs           APB slave, configuration, mode table, counters,     flops
                     interrupts
   kz_ingest         AXIS slave, record checks, chunked buffer,          2P 512x32, 1P 64x64
                     overflow policy, classifier, reservations
   kz_ts_enc         timestamp and value codes, bit packing              1P 64x64 x3
   kz_cam            match finder with two window sets                   1P 1024x64 x4
   kz_frame_build    token groups, word packing, CRC, pages, header,     1P 64x64 x4
                     commit
   kz_hot            four page banks, link table, free list,             1P 2048x64 x4
                     reservation counters, arbitration
   kz_tier           tier table, init sweep, hot queue, events           1P 1024x64
   kz_migrate        watermark policy, AXI4 writes, retries, cold ring   1P 1024x32
   kz_cold_fetch     AXI4 reads, staging buffers, CRC, header check      1P 1024x64 x2
   kz_decomp         header check, page walk, decode, resume state       flops
   kz_read_port      AXI4 slave, lookups, pins, beat assembly            flops
   kz_power          Q-Channel, unit clock enables                       flops
   kz_top            wiring only
   ================  ==================================================  ==============================

Shared pieces sit beside the units: the package ``kz_pkg`` with every type
and constant that crosses a unit boundary, the RAM wrappers
(``kz_ram_1p``, ``kz_ram_2p``), a FIFO, the two-entry register slice of the
record port (``kz_axis_slice``), the reset synchronizer, the two-flop
synchronizer of ``qreqn_i`` (``kz_sync``), the clock gate wrapper and the
CRC-32 and header check networks with their generated tables.

Encode pipeline
---------------

The units of the encode path pass ``kz_beat_t`` beats with a valid and
ready handshake. A frame appears on the link as an OPEN beat, the DATA
beats of its records and a CLOSE beat. The beats of one record are
contiguous, so the stream changes only at record boundaries and many
frames can be open at once. OPEN carries the frame's stream, mode, window
and sequence. CLOSE carries the raw length, the first timestamp and the
pages reserved for the frame. Units that do not own a mode pass its beats
through.

The path moves two bytes a cycle. A DATA beat has two lanes, each a byte
or an LZSS token with its record marks, and ``lane_valid`` is 2'b01 or
2'b11, lane 0 first in position. OPEN and CLOSE beats fill no lane. Every
unit takes a beat in every cycle in which its output is not held back.

- From the ingest unit into the CAM a beat holds bytes of one record, or
  of one segment after the time-series encoder. A record or segment of n
  bytes is ceil(n / 2) beats, and only its last beat may hold one byte, so
  the byte at offset i of a record or segment is always in lane i mod 2.
  Lane 0 of the first beat has ``rec_first``, and the last filled lane of
  the last beat has ``rec_last``.
- From the CAM into the frame builder a beat holds one or two tokens of
  one frame, or one or two bytes of a RAW or TS frame, in payload order.
  Two tokens of one beat may belong to two records of the stream, and
  ``rec_last`` marks a token or byte that ends its record or segment. The
  frame builder does not use the record marks.

Before a record leaves the ingest buffer, the classifier makes one step of
the close and open decision, the tier-entry check, the dispatch checks and
the reservation. After that step the record is dispatched and cannot be
dropped, and its stream is announced to the later units so that they can
fetch the stream's context while the previous record is still streaming.
Back-to-back records of one stream forward the context instead of reading
it again.

Each unit on the path keeps a per-stream context in SRAM and swaps it at a
stream change. The frame builder keeps a frame's first and current page,
write position, page count, CRC state and the bytes of a partial word.

Time-series encoder
~~~~~~~~~~~~~~~~~~~

The encoder turns the 8-byte records of TS and TS+LZSS frames into jobs
and codes each job in three stages. The first subtracts the residual and
the value difference, the second picks the code classes and joins the
timestamp and value codes, and the third shifts them behind the stream's
pending bits and cuts off the whole bytes. Beats of RAW and LZSS frames
pass through the same stages untouched, so the order of all beats is kept.
The bytes of each record leave as one segment from a queue of four
segments.

The first stage also forms t - prev_t and ref + delta for the state update
of the second, so the second stage has no 32-bit adder. All four sums are
split at bit 16. The low halves are added as the record moves from the job
queue into the head register, and the issue cycle adds the high halves.
After a swap or a state update the low halves of a waiting record are
added again from the head register, in the cycle in which the record
waits for the new state anyway, so no record issues later than with
single-cycle adders.

A stream's state (reference, delta, previous timestamp, the last two
residuals with their re-anchor flags, previous value, the frame's start
delta, the pending bits) is 187 bits in three 64x64 RAMs. The ramp test
sits beside the class decode in the code stage as an 8-bit sum and compare
(r + prev2_r = 2 prev_r) and reuses the re-anchor's t - prev_t from the
first stage, so the state still moves in one cycle. One stream is held in a
working register set. The announce fills a second set, which is swapped in
at the stream change once no job in the pipeline still updates the first,
so back-to-back records of one stream never touch the RAMs. A missed
announce costs a demand read of three cycles. A flag per stream marks the
contexts written since reset, so the RAMs need no sweep.

CAM match finder
~~~~~~~~~~~~~~~~

The window is 512 bytes of registers in four banks of 128. The byte at
frame position p sits at index p mod W, so a 128-byte window lives in bank
0 alone and nothing shifts. Positions not yet written in the frame are
masked by a thermometer of the index.

Bit j of the running match vector says that the latest byte matched window
byte j and that the match through it is still alive. Each cycle the new
byte is compared with every window byte, and the vector becomes the old
vector moved up one index AND the compare. The OR of the vector tells
whether the pending token grows. When it dies, a token of 3 bytes or more
is a match and a shorter one a literal, and the next token starts at this
byte, or after a 2-byte failure at the byte before, from the kept compare
vector of that byte. The restart is taken in the same cycle, so no byte
waits. The loop is compare, AND, a 512-input OR and the restart
multiplexer. The vector of a decided match goes to a priority encoder in
two stages (highest bit per group of 16 below and above the index, then
the group), which gives the nearest distance, so tokens leave two cycles
after their byte.

Each stream's window is kept in four 1024x64 RAMs, one per bank, written
through a word at a time. There are two window sets. While one serves the
current stream, the other loads the announced stream's history in the RAM
cycles that write-through leaves free, all banks of its window in
parallel, and the two swap in one cycle. A 512-byte window loads in 18
cycles. A bank outside the frame's window keeps its set clocks stopped by
its own clock gate and its comparator inputs still, and ``bank_enable``
shows the banks that compare in each cycle.

Frame builder
~~~~~~~~~~~~~

The frame builder keeps, per stream, a 22-byte buffer that starts at the
first payload word not yet written. RAW and TS bytes join it as finished
bytes. In LZSS and TS+LZSS frames a token is added at the buffer end, and
the first token of a group leaves a byte free in front of it for the flag
byte. The flag byte is filled in when the eighth token arrives or the frame
closes, and only then do the group's bytes count as finished, so words
leave in payload order and the CRC sees the bytes in order. Whenever eight
finished bytes are at the front, one word is written to the hot tier and
the buffer moves on by a word, so a group of up to 17 bytes drains in the
cycle of its last token and the next two tokens. The CRC-32 runs on whole
words through the 64-bit network. At CLOSE the last 0 to 7 bytes pass two a
cycle through two 8-bit networks in a row, so that a close ends within the
six beats that separate two limit closes at the shortest.

The buffer, the group state, the position, the pages and the CRC make a
255-bit context, held in two register sets and written back to four 64x64
RAMs at a stream switch, so a partial group survives the switch. The first
page is taken at OPEN and the payload starts at its byte 24. At CLOSE the
builder writes the three header words into the first page, commits the
frame to the tier table and releases the frame's unused reservation. The
header check is formed from the closed frame's registered fields in one
144-bit network and registered in the first cycle of the close. The third
header word, which carries both checks, is written after the other two and
after the tail bytes have passed the CRC-32, so the extra register costs no
cycle.

Hot tier
--------

The 256 pages sit in four banks of 64 pages, page p in bank p mod 4, each
bank one 2048x64 macro with a bit mask. A bank is selected only in cycles
that access it. In every bank the frame builder's write goes first, then
the decompressor's read, then migration's read. A frame's pages form a
chain in a 256-entry link table held in flops, and the free list is linked
through the same table, so a whole chain is freed by one splice. The unit
also keeps the reservation counters, so the classifier sees free pages less
reserved pages from registers that already include every earlier request.

Tier table
----------

The table is one 1024x64 macro behind a single port. A fixed-priority
arbiter serializes, in this order, commits, migration's evictions, updates,
frees and reads, the classifier's entry checks, the read port's lookups,
the cold fetch unit's prefetch lookups and the APB directory view. After
reset a sweep writes EMPTY into every entry and every port waits until it
ends. Commits push their frame index onto a 256-entry hot queue that gives
migration its order. Retirement, swaps, frees, evictions and an entry going
FAULTED are broadcast as events. The decompressor drops any state it holds
for that frame, the cold fetch unit drops a staged copy on a retirement or
eviction, and a record waiting in the classifier on that entry checks it
again, so a FAULTED entry drops its record within a few cycles.

Read path
---------

The read port takes up to four AR requests into a queue, behind the two
slots that it serves in order. While one burst streams in one slot, the
next one is looked up in the other, and each lookup pins its frame in the
grant cycle. The two pins are compared by commits, frees and evictions. The
read port asks the decompressor for the byte range of the burst below the
raw length and assembles beats from its byte stream, one byte per cycle.

The decompressor has four stages joined by short queues. The fetch stage
reads the header and walks the page chain into a four-word buffer, with the
SRAM data landing in a register. Its read credit releases a word a cycle
after the word leaves the buffer, which keeps the LZSS take out of the
credit. The LZSS stage parses one token a cycle, or two literals of one
group, and takes a group's flag byte together with its first token, so flag
bytes cost no output cycle. Its copy engine keeps its own 512-byte history
in flops, split into an even and an odd bank of 256 bytes with one read and
one write each, and copies a match two bytes a cycle. The history is
written a cycle after its bytes leave the engine, and a match at distance 1
to 3 takes its newest bytes from two registers, so overlapping copies need
no special case. Up to two bytes a cycle leave through a four-entry queue.
This matters in TS+LZSS mode, where the codes of irregular records are
longer than the records, so one coded byte a cycle would hold the output
near 0.91 B/cycle. The time-series stage fills a 64-bit bit accumulator
with up to two bytes a cycle, decodes a record's timestamp and value codes
in steps, and hands the eight bytes on while it decodes the next record. In
TS+LZSS mode the LZSS output feeds the time-series stage. The top checks
the header, drops decoded bytes before the requested offset and keeps the
resume state, tagged with the frame index, sequence and first page, so a
sequential burst continues where the last one stopped. RAW frames seek
straight to the page that holds the first wanted byte. Tier events for the
frame clear the resume state, also while a request waits on its way from
the lookup. A COLD frame is decoded the same way from its staging buffer,
where cold page i is buffer words 32i to 32i + 31. The decompressor's
staging client (``kz_decomp_stage``) sends the stage request before the
first read and turns an error answer into error bytes for the whole job.

Cold fetch
----------

``kz_cold_fetch`` has one fetch engine (``kz_cold_fetch_axi``) and two
staging buffers, each a 1024x64 macro that holds a whole frame image at
word w of the image. The engine issues one 32-beat read burst per cold
block, at most every other cycle and at most four outstanding, keeps RREADY
high and registers every beat before it looks at it. The header is checked
as its three words arrive: the entry fields, the zero bits and the window
code on the first, the starting delta on the second, and the block count
and header check on the third. The header check network is linear apart
from its constant, so each header word is steered into its own 64 or 16
input bits of the one 144-bit network with the others held at zero, and a
16-bit sum is kept between the words. The payload words go through the
64-bit CRC network as they arrive, with the tail bytes through the 8-bit
network two per cycle after the last beat. The result is known a few
cycles after the last beat of the last block.

The decompressor asks for a frame with one stage request at a time. The
request is compared with both tags in its first cycle. A hit answers at
once, and a miss waits for the engine and a buffer that the decompressor
does not hold. The answer names the buffer, and the decompressor holds that
buffer from the cycle after the answer until it starts a job of another
frame. Because the hold is registered on both sides, the unit keeps an
answered buffer from reuse for two cycles by itself.

Each good answer starts a lookup of the stream's next sequence through the
tier table's prefetch client, which pins nothing. A COLD answer that is not
staged starts a fetch into the buffer that is not held. A retirement or
eviction of that frame index, from the lookup on, leaves the result
untagged, and a demand request takes the engine first.

A prefetch runs with a limit of one burst outstanding. A demand miss of
another frame raises a stop for one cycle, in which the prefetch issues
nothing more and goes idle, and the demand starts from the idle engine in
the next cycle as it would on an idle bus. The engine counts the beats of
every burst on the bus, whatever job issued it, so at the stop it takes
the number of bursts still open as bursts to drop, and their beats are
neither written nor checked. A demand of the frame being prefetched lifts
the limit instead and waits for the result. With one burst at a time a
prefetch still brings 256 bytes every read latency plus about 35 cycles,
some three times the decode rate at a latency of 50 cycles, so it stays
ahead of the read that follows it. The staging read
port takes one read per cycle from the decompressor, and the data come two
cycles later from a register behind the macro, because the macro's read
time leaves no room for logic.

Migration
---------

Migration takes frames from the head of the hot queue while a trigger
holds, reads each frame's entry, places it in the cold ring, evicts the
oldest COLD frames in its way and then writes MIGRATING, which pops the
queue. Up to eight frames wait in slots between the take and the swap. The
burst engine (``kz_migrate_axi``) reads each frame's length from its
header, walks the page chain, reads the pages ahead through the hot tier's
migration client into an eight-word buffer and sends one INCR burst per
page, at most eight in flight, re-issuing failed ones from the hot pages.
The oldest slot goes COLD or FAULTED once all its bursts have answered, so
frames finish in the order they were taken. A COLD frame joins the
allocation list (``kz_migrate_list``, a 1024x32 RAM linked by frame index,
with head and tail in flops) and its hot pages are freed once no pin holds
it. Every access to the tier table goes through one client at a time, and a
read keeps the client until its answer is used, so no other update falls
between a read and its write. Eviction is a compare-and-empty in the table,
so a commit that retires the frame first wins.

The client copies the request of the owner it picks into a register in the
pick cycle and presents that copy to the table from the next cycle, as it
presented the live request before. The table's arbiter, and through its
grant the read port's slot update, therefore starts from flops and not from
the frame slots behind the owner multiplexer, which had made it the longest
path of the design (34 levels, +0.78 ns in ``make synth`` before the copy
was added). No access takes a cycle longer. The copy is only correct while
every owner holds its request from its pick to its grant or answer. A frame
slot leaves only on the grant of its swap or fault, a queue head or chain
only on its answer or free, and the eviction and take requests only on
their grants, so none moves earlier. The checker ``kz_migrate_chk`` asserts
in every locked cycle that the copy equals the live request. The pins are
still compared in the table in the grant cycle against the registered
index, so a pin taken in the cycle before a free or an eviction still holds
it off.

Power
-----

``kz_power`` runs the Q-Channel. It judges a request once a cycle from the
idle flags of every unit, the port valids, the held commands, the open
frames and the time-out, holds migration's watermark and migrate-all starts
while a request is pending or accepted, asks the classifier to close the
open frames under policy 1, and blocks the ingest and slave ports after an
accept.

The controller has four states: Q_RUN, Q_REQUEST, Q_STOPPED and Q_DENIED.
The first judged cycle is spent in Q_RUN, so the migration hold and the
policy 1 flush start in the second. The protocol's Q_EXIT and Q_CONTINUE
are not states of their own. They are the cycles of Q_STOPPED and Q_DENIED
after ``qreqn_i`` has risen, until the synchronizer passes the rise.

After an accept nothing may change on its own, so every timer and trigger
that could run in the stopped state is held or waited for:

- The ingest's age epoch counter, its end flag and the pressure gap hold
  while the ports are blocked, and their wake terms are off then. An epoch
  end that would close an old frame, and a flush command not yet marked in
  the bitmaps, keep the classifier busy, so no close is left to start after
  the accept.
- ``kz_regs`` keeps CMD writes made in the stopped state in a four-entry
  FIFO and sends them after the exit, one every second cycle so that every
  command stays a one-cycle pulse. A write that finds commands still queued
  goes behind them. A held command and a command pulse count as work.
- The tier table and the decompressor count towards quiescence, because a
  table update and the event it raises can trail migration by a cycle or
  two, and the decompressor keeps a short history of events. The hot tier
  serves only units that already count, so it is left out.
- The decompressor's decoders go on decoding ahead of the next burst after
  a job ends. A time-series step or an LZSS copy takes no payload byte, but
  it makes room for the next take, which in turn starts a read-ahead. The
  decompressor therefore reports itself idle only after a cycle in which it
  ran no job, its fetch was quiet and neither decoder was busy (the LZSS
  parse counts from the cycle it tries a token). That flag is a register,
  so the late take of the decoders stays off ``qactive_o`` and the read
  clock enable. The lag loses no wake cycle, because after such a cycle
  the decoders stand still until a request, a read return or a tier event
  comes, and each of those has a wake term of its own. The checker
  ``kz_decomp_chk`` asserts that no decoder is busy while the unit reports
  itself idle.

The checker ``kz_power_chk`` asserts that in the stopped state, with no
port valid, no APB select and no held command, every unit clock enable is
low. In the first stopped cycle only the register block, which counts the
accept, and the ingest, whose receiver takes the closed port, may run.

The units in the table below run on clocks gated by ``kz_icg`` in
``kz_top``, and ``kz_power`` forms the enables. Only ``kz_power`` itself
and the reset synchronizer stay on the free clock. The latch of the
gate takes the enable during the low phase, so an enable formed from a valid
in a cycle lets through the edge at the end of that cycle, and the unit
takes the beat or command at that edge. No unit needs a warning ahead of its
work, and no enable has to be registered.

A unit's clock runs while the unit is busy, while a valid, command or tier
event is at its inputs, and while one of its own pulses (a count, an
interrupt, a one-cycle request) is still high, because a pulse whose clock
stops stays high. Every register has an explicit enable, so a unit whose
clock runs for any of these reasons holds the flops that have nothing to do.

.. table:: Clock wake rules

   ==================  =============================================================
   unit                its clock runs in a cycle with
   ==================  =============================================================
   kz_ingest           a record beat, a command, a stream status request, a tier
                       check answer, the Q-Channel flush, its own wake (busy, a
                       frame open while the age epoch runs outside the stopped
                       state, a TIMEOUT write or port block change still to take,
                       its pulses)
   kz_ts_enc           work in flight, a beat at its input, an announce in this
   kz_cam              cycle or the last one (the CAM acts on its registered copy
   kz_frame_build      of the announce)
   kz_regs             ``psel_i``, an access in progress, a directory, status or
                       command pulse out, a held command outside the stopped
                       state, a HOT_HIGH crossing still to register, a count or
                       interrupt pulse of any unit
   kz_hot              a request at any port (reservation, release, allocation,
                       write, decompressor or migration read), a freed chain
                       waiting in migration, a read returning
   kz_migrate          work in flight or a frame due to start, a command, a drain
                       request, a tier event (the allocation list unlinks retired
                       frames), a watermark or MIGRATE_ALL state change, a drain
                       target left over from an emptied hot queue, its own count
                       pulse
   kz_tier             a request at any port (commit, check, the two lookups,
                       directory, the four migration requests), the init sweep, a
                       response or event pulse
   kz_read_port,       the read port, the cold fetch or the decompressor busy (its
   kz_decomp           decoders working ahead, and the cycle after), an AR, AW or
                       W valid, a tier event (the decompressor keeps a short
                       history of them), the read error pulse
   kz_cold_fetch       work in flight or a staging hold change, a stage request or
                       staging read, a tier event (it clears a staged frame's tag)
   ==================  =============================================================

Every gated clock also runs while the block is in reset and in the first
cycle after it, so each unit and its checker see clock edges while the
reset holds them.

With every unit gated, ``make build/test/idle_activity/result`` counts at
most 5 of 38,875 flop bits enabled in a cycle (0.013%) in three of its four
idle windows, against the 2% target. They are the two Q-Channel
synchronizer flops, the two reset synchronizer flops and the reset wake flop
of ``kz_power``, which synthesis builds without an enable because its only
load value is 0. With frames open and the age timeout on, the ingest's
epoch counter adds up to 16 bits, for a worst cycle of 21 bits (0.054%).

Timers are kept off the idle path. The Q-Channel time-out counts only while
a request is pending, and the ingest's age epoch counts only while a frame
is open and the block is not stopped. Inside the CAM each bank's window
sets, compare lane and vector slice have clock gates of their own. The
gates' test enables are tied off until scan is added.

Budgets
-------

.. table:: Targets and how the design meets them

   ==========================================  ========================================================
   target                                      how it is met
   ==========================================  ========================================================
   80 MHz in IHP SG13G2                        short paths between registers, two-stage priority encode
                                               in the CAM, level-balanced CRC trees
   LZSS input 0.95 B/cycle at 512 window       one byte per cycle with no stall at token, record or
                                               stream boundaries, shadow window set in the CAM
   decode 0.95 B/cycle                         one output byte per cycle from up to two coded bytes,
                                               lookup overlapped with data, resume on sequential bursts
   1.5 bits per timestamp                      nominal-grid delta-of-delta with the starting delta in
                                               the header
   2% of flop bits enabled when idle           unit clock gates, explicit register enables, no
                                               free-running counters
   128-byte window: quarter of comparators     only bank 0 compares
   ==========================================  ========================================================

.. table:: Memories

   ===========================  =================================  =====
   use                          macro                              count
   ===========================  =================================  =====
   hot tier, 64 KiB             RM_IHPSG13_1P_2048x64_c2_bm_bist   4
   CAM history                  RM_IHPSG13_1P_1024x64_c2_bm_bist   4
   tier table                   RM_IHPSG13_1P_1024x64_c2_bm_bist   1
   cold staging buffers         RM_IHPSG13_1P_1024x64_c2_bm_bist   2
   cold allocation list         RM_IHPSG13_1P_1024x32_c2_bm_bist   1
   ingest buffer, 2 KiB         RM_IHPSG13_2P_512x32_c2_bm_bist    1
   classifier frame contexts    RM_IHPSG13_1P_64x64_c2_bm_bist     1
   time-series contexts         RM_IHPSG13_1P_64x64_c2_bm_bist     3
   frame builder contexts       RM_IHPSG13_1P_64x64_c2_bm_bist     4
   ===========================  =================================  =====

The wrappers place every array whose shape matches an SRAM macro of the PDK
in that macro, the 64x64 context RAMs among them, and build the other
arrays from flops.

The queues between and inside the units are built from flops.

.. table:: Queues

   ==============  ================================================  ===========
   unit            queue                                             depth
   ==============  ================================================  ===========
   kz_ingest       beats taken at the record port                    2
   kz_ingest       records waiting for dispatch                      64
   kz_ingest       announces of dispatched records                   8
   kz_ingest       dispatched work, beats on their way out           2, 4
   kz_ts_enc       jobs behind the head register, coded segments     4, 4
   kz_cam          tokens out, OPEN and CLOSE facts in flight        12, 4
   kz_tier         hot queue                                         256
   kz_migrate      drain requests, requeues, chains to free          4 each
   kz_migrate      frames between the take and the swap              8
   kz_migrate_axi  words read ahead, bursts in flight, re-issues     8 each
   kz_read_port    AR requests, R beats                              4, 2
   kz_decomp       fetched words, LZSS output bytes                  4, 4
   kz_cold_fetch   read bursts outstanding                           4
   kz_regs         commands held while stopped                       4
   ==============  ================================================  ===========

Physical design
---------------

The block is laid out as one hard block by OpenROAD-flow-scripts on the
netlist of ``make synth``, at the slow corner (1.08 V, 125 °C) for setup and
the fast corner (1.32 V, -40 °C) for hold. The PDK characterizes the SRAM
macros' fast views at -55 °C, and the fast corner reads those.

- The core is sized for 55% utilization with the macros counted, which
  gives a square die of 15.01 mm² (3,874 µm a side). The flow's macro
  placer puts the 21 SRAM macros with a 20 µm halo, most of them along the
  core edges.
- The standard cells take the platform's power grid. The macros bring
  ``VDD!``, ``VDDARRAY!`` and ``VSS!`` out as Metal4 rails. Both supplies of
  a macro are joined to ``VDD``, and horizontal Metal5 stripes over each
  macro (2 µm wide, 12 µm pitch) connect its rails to the TopMetal1 stripes
  of the core grid.
- Inputs and outputs are timed with 30% of the period outside the block
  (5% for hold). The reset tree is not buffered before placement, so
  recovery and removal are left out until the clock tree is built and are
  timed from then on, which lets the repair after global routing buffer it.
- Hold is repaired with a margin of 0.2 ns. The rows are filled with plain
  fill cells only, because the PDK's decap cells break rule M1.b.

.. table:: Layout of this release (``make pnr``)

   ==========================================  ==============================
   figure                                      result
   ==========================================  ==============================
   setup worst slack, slow / fast corner       +1.376 / +3.640 ns (TNS 0)
   hold worst slack, slow / fast corner        +0.132 / +0.069 ns
   clock skew                                  1.63 ns
   die, core                                   15.01 mm², 14.73 mm²
   utilization with the macros                 56.7%
   standard cells (without fill), macros       252,334, 21
   power estimate of the flow                  133 mW
   router DRC violations                       0
   ==========================================  ==============================

Slack is measured after detailed routing with extracted parasitics. The
skew is the flow's figure. The power estimate takes the flow's default
activity, not a simulation. The layout took 42 minutes on four cores of an
eight-core machine loaded by other runs (``make synth``, then ``make pnr``).

The PDK's DRC and LVS decks run by ``make drc`` and ``make lvs``. What they
checked on this layout is given in the verification plan, section Layout
checks.
