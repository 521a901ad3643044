Kazachok-LZSS microarchitecture
===============================

The block runs on one 80 MHz clock with one reset. Records enter on the
AXI4-Stream port, wait whole in the ingest buffer, and are dispatched one at
a time down an encode pipeline, two bytes a cycle, that ends in the frame
builder.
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
it again. Records of open frames are dispatched one every two cycles, the time
that the shortest record of 4 bytes takes on the link.

Each unit on the path keeps a per-stream context in SRAM and swaps it at a
stream change. The frame builder keeps a frame's first and current page,
write position, page count, CRC state and the bytes of a partial word.

Ingest and dispatch
~~~~~~~~~~~~~~~~~~~

The receiver writes up to four bytes a cycle into the 2 KiB buffer and
chains a record's 32-byte chunks as it arrives. When its last beat is in,
the record's descriptor (stream, length, first and last chunk) is queued.
The oldest descriptor is held in a register in front of a 63-entry queue,
so the classifier sees the head record and the one behind it. A descriptor
goes straight into the register only when the register and the queue are
both empty at the start of the cycle, which keeps the classifier's pop out
of the queue's write enables.

The classifier takes a record in three steps of one cycle. The select step
reads the stream's frame context from its RAM. The load step
(``kz_ingest_eval``) forms every sum and check of the record and registers
them. The evaluate step dispatches, drops or closes from those flops. A
dispatch in the evaluate step, or the dispatch of a record that opened a
frame, selects the record behind it in the same cycle, so records of open
frames are dispatched every two cycles. The overlap is handled as follows:

- The next record's read takes the RAM port in the dispatch cycle, so the
  dispatch's context write waits one cycle in a register and goes to the RAM
  in the next record's load step.
- A next record of the same stream has read the context from before that
  write. Its sums are formed from the read data and from the write register
  side by side, and a registered select picks the result. This keeps the
  multiplexer off the read data's path into the adders.
- The hot tier shows a reservation in its available pages one cycle after
  it is sent, so a record loaded right behind a dispatch subtracts that
  dispatch's pages itself.
- A record behind the open of its own stream takes the new frame's mode
  from the classifier, because the stream table shows it a cycle later.
- The next record is started only when no close is pending. Its evaluate
  step checks the work queue for room again, and when the queue is full it
  returns to the select step, which gives the head record back to drop
  oldest while the beat path is held.

A frame open still waits for the tier-entry check and its registered
answer. Room for the reservation is tested with the answer, so an open with
room is dispatched four cycles after the evaluation that decided it when
the tier table grants the check at once.

The beat path reads one buffer word a cycle into a queue of four words and
the OPEN and CLOSE facts, and sends each word as one or two beats, bytes 0
and 1 and then bytes 2 and 3. A record starts at a chunk boundary, so byte
i of the record is in lane i mod 2 and only its last word can leave a
one-byte beat. Lane 1 of a one-byte beat is zero.

.. table:: Ingest beat rate in bytes per cycle, no backpressure (``make test``, ingest unit test)

   ==================  ==========  ==============================
   record length       one stream  stream switch at every record
   ==================  ==========  ==============================
   4                   1.997       2.000
   8, TS and TS+LZSS   1.999       2.000
   16                  1.998       2.000
   32                  1.998       1.999
   80                  1.998       1.997
   256                 1.998       1.997
   19                  1.899       1.900
   21                  1.908
   ==================  ==========  ==============================

Records of even length leave at two bytes a cycle from 4 bytes on. A
record of n bytes takes ceil(n / 2) beats, so for odd lengths 1.9 B/cycle
holds from 21 bytes. Records of 4 bytes leave exactly as fast as they are
dispatched, so nothing queues ahead of the beat path, and a frame open
after a limit close shows as up to two idle beat cycles per frame.

Time-series encoder
~~~~~~~~~~~~~~~~~~~

The encoder turns the 8-byte records of TS and TS+LZSS frames into jobs
and codes each job in three stages. The first subtracts the residual and
the value difference, the second picks the code classes and joins the
timestamp and value codes, and the third shifts them behind the stream's
pending bits and cuts off the whole bytes. Beats of RAW and LZSS frames
pass through the same stages untouched at one beat a cycle, so the order
of all beats is kept.

Every beat is registered at the port before its stream is looked up. A
record arrives as four full beats and becomes one job when its last beat
is taken. The bytes that a record completes (0 to 9) leave as one segment
from a queue of four segments, two bytes a beat with lane 0 first, so only
the segment's last beat can hold one byte. A record that completes no
byte gives no segment. A CLOSE with pending bits is preceded by a one-byte
segment that holds the pad byte.

The first stage also forms t - prev_t and ref + delta for the state update
of the second, so the second stage has no 32-bit adder. All four sums are
split at bit 16. The low halves are added as the record moves from the job
queue into the head register, and the issue cycle adds the high halves.
After a state update the low halves of a waiting record are added again
from the head register, in the cycle in which the record waits for the new
state anyway. A record that waits for a stream swap also has its low
halves added from the prefetched context. Both sets are registered and the
issue stage picks one, so the record issues in the cycle after its swap.

A stream's state (reference, delta, previous timestamp, the last two
residuals with their re-anchor flags, previous value, the frame's start
delta, the pending bits) is 187 bits in three 64x64 RAMs. The ramp test
sits beside the class decode in the code stage as an 8-bit sum and compare
(r + prev2_r = 2 prev_r) and reuses the re-anchor's t - prev_t from the
first stage, so the state still moves in one cycle. One stream is held in
a working register set. A prefetch register holds the next stream that
needs a context. It is swapped in at the stream change once no job in the
pipeline still updates the working set, so back-to-back records of one
stream never touch the RAMs. A flag per stream marks the contexts written
since reset, so the RAMs need no sweep.

The prefetch takes the first stream other than the working one from this
list:

- the job at the queue's head, behind the head register
- the record being gathered
- a record, OPEN or CLOSE of a time-series frame in the input register,
  then one at the port
- the announce, unless the stream has a RAW or LZSS frame open

At four beats a record the announce already names the record after the
one being gathered, so it is taken last. A context that is still missing
when its job is next is read on demand, which costs three cycles.

The record rate has these limits:

- On one stream a record can issue every three cycles (the state update,
  then the low halves again), so the link's four beats a record set the
  rate.
- With a stream switch at every record, the swap waits until the code and
  packing stages are empty, and records issue every four cycles, which is
  the link rate.
- The output sends one beat a cycle. A record that codes to nine bytes
  takes five beats, so long codes hold the input back.

.. table:: Input rate of the encoder in its unit test (``make test``, ts_enc unit test)

   =========================================  ===================
   traffic, output always ready               input bytes a cycle
   =========================================  ===================
   TS, one stream                             1.997
   TS, 16 streams, switch every record        1.925
   TS, 16 streams, switching, no announce     1.922
   TS and RAW or LZSS frames, switching       1.927
   RAW and LZSS records of 4 to 256 bytes     1.983
   TS, 70-bit records, 8 streams switching    1.681 (output-bound)
   =========================================  ===================

CAM match finder
~~~~~~~~~~~~~~~~

The CAM codes two bytes a cycle. Lane 0 takes the byte at frame position p
and lane 1 the byte at p + 1, and both belong to one record or segment. The
window is 512 bytes of registers in four banks of 128. The byte at position
p sits at index p mod W, so a 128-byte window lives in bank 0 alone and
nothing shifts. Positions not yet written in the frame are masked by a
thermometer of the index.

A beat passes seven stages. It waits only in the input and context stages,
for its stream's window or for room in the output queue, and from the
compare stage on it moves every cycle.

.. table:: CAM stages

   ========  ================================================================
   stage     work
   ========  ================================================================
   input     beat registered, stream context read
   context   window set checked, compare lanes of the window's banks loaded
   compare   both lanes compared, both bytes written into the window
   decide    running vector and the tokens of both lanes
   d1        distance candidate picked, highest bit per group of 16
   d2        group picked, distance registered
   d3        bundle written into the output queue
   ========  ================================================================

The compare has a stage of its own, ahead of the decision. Each window byte
has two comparators, and both lanes compare against the window as it stood
before the cycle. Lane 1 sees lane 0's byte at index p mod W (distance 1)
through a 2:1 select per byte, driven by the registered one-hot of that
index, and its mask of written positions is one longer than lane 0's. At
the end of the stage the two bytes are written at indices p mod W and
(p + 1) mod W, which can fall in two banks or wrap to index 0. The window's
contents depend only on input bytes. The compare vectors E0 and E1 are
registered, so no comparator is in the decision loop.

Bit j of a vector says that the latest byte matched window byte j and that
the token through it is alive. The decision stage keeps the pending length
and the vectors X1, X2, X3 and E1 of the beat before, with a 2-bit choice
of which of them is the running vector V. E1 of the beat before is also K,
the compare vector of the byte before p. From E0, E1, V and K we form five
vectors, each with its 512-input OR:

- V0c = shift(V) & E0, the pending token through lane 0
- V0r = shift(K) & E0, the token restarted at p - 1 through lane 0
- X1 = shift(V0c) & E1, the pending token through both lanes
- X2 = shift(E0) & E1, a token started at p, which also serves lane 1's own
  restart after a 2-byte failure
- X3 = shift(V0r) & E1, the restarted token through lane 1

Lane 0 decides from the OR of V0c and the pending length. Lane 1 takes the
OR of X1, X3 or X2 by lane 0's outcome and decides the same way. The next V
is X1, X2, X3, or E1 for a token that starts at p + 1, and only the choice
is registered. The ORs of V0c and X1 are formed for each of the four kept
vectors in parallel and the choice picks one bit of each, so neither the
512-bit select nor its fan-out is in the loop. The loop is two ANDs, a
512-input OR, a bit select, the two decisions and the 2-bit choice. This
departs from the plan, which selected V inside the loop: with the 512-bit
select in the loop the first build kept only +0.55 ns, and keeping the four
vectors costs about 1,024 more gated flops.

A token that dies after 3 to 34 bytes, or reaches 34 bytes or its record or
segment end, is a match. A shorter one gives literals, and after a 2-byte
failure the next token restarts at the byte before. At most one match is
decided in a cycle, because a match that ends in lane 0 leaves lane 1 a
token of at most two bytes. The bundle of a cycle has a literal slot for
each position from p - 2 to p + 1 and a match slot for each lane. In
position order the literal at p - 2 comes first, then the matches, then the
other literals. Up to four tokens are decided in one cycle (a 2-byte
failure, a failed restart and a record end give four literals). A literal
can precede a match in one bundle. In the record Q A x A B C Q A B C the
literal at 6 comes before the match of distance 4 and length 3 that ends
the record in lane 1 (DR-17). With a match slot per lane a second match
could be represented, so the rule of one match a bundle is an assertion.

The nearest distance is taken from one of four vectors, each with the index
of the match's last byte as its pointer:

- V when the match died in lane 0
- V0c when it stopped at 34 or at the record end in lane 0, or died in lane 1
- X1 when it ran through lane 0 and stopped in lane 1
- X3 when a token restarted at p - 1 reaches three bytes at a record or
  segment end in lane 1

V or V0c and X1 or X3 are picked by lane 0's OR, and both picks are
registered with their pointers in every decision cycle. In the next cycle
the registered choice takes one of them, so the late decision drives one
flop. The priority encoder then works as before in two stages, and its
distance is registered before the output queue. With no wait and an empty
queue, the tokens decided by a beat taken in cycle t are offered in cycle
t + 8.

The output queue has 24 entries, one per token, per RAW or TS byte, or per
OPEN or CLOSE. An output beat holds two tokens of one stream, the two bytes
of one passing beat, or one entry, and a beat that waits keeps its lanes.
RAW and TS beats leave as they came. A beat enters the compare stage only
while the queue has room for two entries for every beat between it and the
queue, and two more for a pending token (14 in all). The decision stage
therefore never stalls, and the lanes are held back only when the frame
builder falls behind. The frame facts of OPEN and CLOSE wait in an 8-entry
queue beside the pipeline.

Each stream's window is kept in four 1024x64 RAMs, one per bank, written
through a word at a time. A word is written when its last byte arrives, and
a partial word when the active stream changes. Lane 0 can close a word in
the cycle in which lane 1 opens the next one, and a stream switch in that
cycle flushes the new partial word too. Each bank therefore keeps two
writes in order and writes one a cycle, and a switch waits until no bank
holds two. A load reads a bank only while it has no write waiting, so it
never reads a word ahead of its write.

There are two window sets. While one serves the current stream, the other
loads the announced stream's history in the RAM cycles that write-through
leaves free, all banks of its window in parallel, and the two swap in one
cycle. A bank holds 16 words of a stream, so a load takes 16 reads at every
window size, plus the cycles that write-through takes from the bank being
written (one in four while one stream is coded), 19 to 23 cycles in all.
Two streams that alternate stay in the two sets and load nothing. A record
shorter than the load, with another stream's load ahead of it, waits for
the rest of the load. With three or more streams in turn at the 512-byte
window, records of 48 bytes keep 2.00 B/cycle, 44 bytes give 1.87, 32
bytes 1.40 and 16 bytes 0.77, so 48 bytes is the shortest record at which
a stream switch at every record holds 1.9 B/cycle.

A bank outside the frame's window keeps its set clocks, both compare lanes
and its compare registers gated, so both lanes' comparators see still
inputs. Its compare registers are cleared once, on the first beat that
compares without the bank, so the decision stage needs no window mask.
Their clock gates are also opened in reset and in the cycle after it, as
the unit clocks are, because a reset that is already low at power-up gives
the registers no edge in simulation.
``bank_enable`` shows the banks whose comparators, both lanes of them,
compare in each cycle.

Frame builder
~~~~~~~~~~~~~

The frame builder keeps, per stream, a 22-byte buffer that starts at the
first payload word not yet written. A DATA beat brings one or two tokens,
or one or two RAW or TS bytes, in payload order, and the record marks are
not read. RAW and TS bytes join the buffer as finished bytes. In LZSS and
TS+LZSS frames each token is added at the buffer end, and the first token
of a group leaves a byte free in front of it for the flag byte. The flag
byte is filled in when the eighth token arrives or the frame closes, and
only then do the group's bytes count as finished, so words leave in payload
order and the CRC sees the bytes in order.

Two tokens cross at most one group boundary, so a beat adds at most four
token bytes and one free flag byte, and fills in at most one flag byte. The
places of both tokens are the decoded fill shifted by small offsets, so
lane 1 does not wait for lane 0. Whenever eight finished bytes are at the
front, one word is written to the hot tier and the buffer moves on by a
word. That test compares the stored counts with constants picked by the
beat's own bits, because it selects the shift of the whole buffer. After
any beat at most 22 bytes stay in the buffer, as with one token a beat, and
the working copy in the beat stage holds 27. The CRC-32 runs on whole words
through the 64-bit network. At CLOSE the last 0 to 7 bytes pass two a cycle
through two 8-bit networks in a row.

The buffer, the group state, the position, the pages and the CRC make a
255-bit context, held in two register sets and written back to four 64x64
RAMs at a stream switch, so a partial group survives the switch. A dirty
set that must make room is copied into a spill register in the cycle in
which the next context is read, and the spill register is written to the
RAMs in the next cycle, ahead of any further read. A set is therefore
reloaded in one RAM cycle, and streams that switch at every 4-byte record
cost no cycle. The loader reads the context of the beat in the stage first,
then that of the beat at the input, then that of the announced record. It
never takes for a prefetch the set that the beat at the input needs,
because the announce has already moved on to the record after it.

The first page is taken at OPEN and the payload starts at its byte 24. At
CLOSE the builder writes the three header words into the first page,
commits the frame to the tier table and releases the frame's unused
reservation. The header check is formed from the closed frame's registered
fields in one 144-bit network and registered in the first cycle of the
close. The third header word, which carries both checks, is written after
the other two and after the tail bytes have passed the CRC-32, so the extra
register costs no cycle.

The builder takes a beat in every cycle except in these cases:

- the hot tier holds back a page,
- a CLOSE writes out the whole words left in its buffer, one a cycle,
- a CLOSE that follows the previous one by fewer than five beats waits for
  the close path, which can happen at a 4-byte record between two limit
  closes,
- a stream switch after a record of one beat waits for the context load,
  so such records take about two cycles each.

.. table:: Frame builder input rates without backpressure (``make test``, frame_build unit test)

   ===================================================  ====================
   input                                                data beats per cycle
   ===================================================  ====================
   RAW, one stream                                      0.999
   RAW, 16 streams switching every 4-byte record        0.997
   LZSS literals / matches / mixed, one stream          0.999 / 0.979 / 0.992
   TS / TS+LZSS, one stream                             0.999 / 0.997
   LZSS records of one or two beats, switching          0.605
   ===================================================  ====================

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
the next cycle as it would on an idle bus. The engine ends every burst on the
bus at its RLAST, whatever job issued it, so at the stop it takes the
number of bursts still open as bursts to drop, and their beats are neither
written nor checked. A beat count that restarts at each RLAST serves only
the length check, so a burst of the wrong length fails its own fetch and
leaves later fetches alone. A demand of the frame being prefetched lifts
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
it. The chains of swapped frames wait for their free in four slots, and any
slot whose frame is not pinned may ask for the table, so a pin holds back
its own frame's free and no other. The read port pins at most two frames,
which leaves two slots to the rest. Every access to the tier table goes through one client at a time, and a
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
it off. A free or an eviction refused that way leaves the client before its
grant. The client lets it go in the cycle the pin shows, the chain waits in
its slot or the ring asks for the eviction again once the pin is released,
so a pin never holds the table from migration's other owners. An eviction
runs three cycles in the table, so one that was presented unpinned is held
to its answer. With the read port's pins this costs nothing, because the
table grants no lookup while migration presents an unpinned request.

A REQUEUE that finds the four-entry queue full is dropped and raises
CFG_ERROR through the unit's registered event outputs, which keep the
unit's clock running for the cycle in which the pulse clears.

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
sets, compare lanes, compare registers, vector slices and distance
candidates have clock gates of their own. The
gates' test enables are tied off until scan is added.

Budgets
-------

.. table:: Targets and how the design meets them

   ==========================================  ========================================================
   target                                      how it is met
   ==========================================  ========================================================
   80 MHz in IHP SG13G2                        short paths between registers, two-stage priority encode
                                               in the CAM, level-balanced CRC trees
   LZSS input 1.9 B/cycle at 512 window, one   two match lanes, two bytes a cycle with no stall at
   stream and a switch every 80-byte record    token, record or stream boundaries, shadow window set
                                               in the CAM, an output queue of decided tokens, and a
                                               frame builder that takes two tokens a cycle
   RAW, TS and TS+LZSS input at least release  two-byte beats on every path
   1.0's rates
   decode 0.95 B/cycle                         one output byte per cycle from up to two coded bytes,
                                               lookup overlapped with data, resume on sequential bursts
   1.5 bits per timestamp                      nominal-grid delta-of-delta with the starting delta in
                                               the header
   2% of flop bits enabled when idle           unit clock gates, explicit register enables, no
                                               free-running counters
   128-byte window: quarter of comparators     only bank 0 compares, in both lanes
   1.5 ns netlist slack on the CAM loop        compare stage ahead of the decision, parallel
                                               candidate vectors, registered distance choice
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
   kz_ingest       records waiting for dispatch, head register and   1 + 63
                   queue
   kz_ingest       announces of dispatched records                   8
   kz_ingest       dispatched work, buffer words on their way out    2, 4
   kz_ts_enc       input beat, jobs behind the head, coded segments  1, 4, 4
   kz_cam          entries out, OPEN and CLOSE facts in flight       24, 8
   kz_cam          history writes waiting, per bank                  2
   kz_tier         hot queue                                         256
   kz_migrate      drain requests, requeues                          4 each
   kz_migrate      chains to free, slots in any order                4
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
