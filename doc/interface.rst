Kazachok-LZSS interface specification
=====================================

Kazachok-LZSS takes sensor records on an AXI4-Stream port, codes each of 64
streams into self-contained frames, keeps the frames in a 64 KiB hot tier of
on-chip SRAM, moves older frames to a cold tier in external memory over an
AXI4 master, and returns any tracked frame's bytes to the host over an AXI4
read slave. This document fixes everything that is seen at the ports and
registers. The reference model and the tests are written from it.

Ports
-----

Every port except ``rst_ni`` and ``qreqn_i`` is synchronous to ``clk_i``
(see Reset and Q-Channel).

.. table:: Clock, reset and interrupt

   ============  ====  =====  ==================================================
   port          dir   width  meaning
   ============  ====  =====  ==================================================
   clk_i         in    1      80 MHz clock
   rst_ni        in    1      asynchronous reset, active low
   irq_o         out   1      level interrupt, high while
                              ``IRQ_STATUS & IRQ_ENABLE`` is nonzero
   ============  ====  =====  ==================================================

.. table:: Record ingest, AXI4-Stream slave

   ==================  ====  =====  ============================================
   port                dir   width  meaning
   ==================  ====  =====  ============================================
   s_axis_tdata_i      in    32     record bytes, byte 0 in bits 7:0
   s_axis_tkeep_i      in    4      valid bytes of the last beat
   s_axis_tlast_i      in    1      last beat of a record
   s_axis_tid_i        in    6      stream
   s_axis_tvalid_i     in    1
   s_axis_tready_o     out   1
   ==================  ====  =====  ============================================

The host read slave is AXI4 with 32-bit data, 32-bit addresses and 4-bit IDs.
It has the five channels with these signals: AW (``awid``, ``awaddr``,
``awlen``, ``awsize``, ``awburst``, ``awvalid``, ``awready``), W (``wdata``,
``wstrb``, ``wlast``, ``wvalid``, ``wready``), B (``bid``, ``bresp``,
``bvalid``, ``bready``), AR (``arid``, ``araddr``, ``arlen``, ``arsize``,
``arburst``, ``arvalid``, ``arready``) and R (``rid``, ``rdata``, ``rresp``,
``rlast``, ``rvalid``, ``rready``). Port names are ``s_axi_<signal>_i`` or
``_o``. Lock, cache, protection, QoS, region and user signals are not
present, so the interconnect must not depend on them.

The cold-tier master is AXI4 with 64-bit data, 32-bit addresses and 4-bit
IDs, with the same signal set named ``m_axi_<signal>_o`` or ``_i``.

.. table:: Configuration, APB4 slave

   ============  ====  =====  ==================================================
   port          dir   width  meaning
   ============  ====  =====  ==================================================
   psel_i        in    1
   penable_i     in    1
   pwrite_i      in    1
   paddr_i       in    12     byte address, word-aligned
   pwdata_i      in    32
   pstrb_i       in    4      ignored: every write writes the whole register
   pprot_i       in    3      ignored
   prdata_o      out   32
   pready_o      out   1      low to extend an access
   pslverr_o     out   1      high for an access to an unmapped or unaligned
                              offset
   ============  ====  =====  ==================================================

.. table:: Q-Channel to the power controller

   ============  ====  =====  ==================================================
   port          dir   width  meaning
   ============  ====  =====  ==================================================
   qreqn_i       in    1      quiescence request, active low
   qacceptn_o    out   1      request accepted, active low
   qdeny_o       out   1      request denied
   qactive_o     out   1      the block has work or a port has a request
   ============  ====  =====  ==================================================

Reset
-----

``rst_ni`` is asserted asynchronously and released through a two-flop
synchronizer, so the logic leaves reset on the second rising edge of
``clk_i`` after ``rst_ni`` rises. There is one reset for the whole block. We
assume that the interconnect and the cold memory are reset together with
the block, so no transfer is left half done on either AXI4 port.

After reset the tier table is cleared by a sweep. The sweep takes the first
1,024 cycles after the logic leaves reset, so the AXI4-Stream and AXI4 ports
take their first transfer on the 1,027th rising edge after ``rst_ni`` rises,
and an APB access waiting then completes on the 1,028th. While the block
is in reset or in that sweep, no port accepts a transfer:
``s_axis_tready_o``, ``s_axi_awready_o``, ``s_axi_wready_o`` and
``s_axi_arready_o`` are low, and an APB access waits with ``pready_o`` low
until the sweep ends. ``STATUS.INIT_DONE`` reads 1 from then on. Every
register, counter, open frame, buffered record and tier entry is lost in a
reset, and every stream's sequence restarts at 0.

Records
-------

A record is one AXI4-Stream packet of stream ``TID``. Its bytes are
little-endian in ``TDATA``. ``TKEEP`` must be 4'b1111 on every beat but the
last, and on the last beat one of 4'b0001, 4'b0011, 4'b0111 and 4'b1111.
The first four bytes of a record are its 32-bit timestamp, little-endian. In
the time-series modes the next four bytes are its 32-bit value.

A record is checked twice. At arrival it is dropped for a bad ``TKEEP``, for
more than 256 bytes or for fewer than 4 bytes (``DROP_FORMAT``). ``TID`` must
not change before ``TLAST``; a beat whose ``TID`` differs from the record in
progress drops the partial record (``DROP_TID``) and starts a new record.
Every other record counts in ``REC_ACCEPTED`` when its last beat is taken.

At dispatch the record is checked against the frame it would enter. That
is the stream's open frame when the record fits under ``FRAME_LIMIT``, and
otherwise a new frame with the stream's current ``MODE`` register (enable,
mode and window). The checks are:

- a disabled stream drops the record (``DROP_DISABLED``),
- RAW and LZSS take records of 4 to 256 bytes, TS and TS+LZSS take records
  of exactly 8 bytes, and any other length is dropped (``DROP_MODE``),
- a blocked stream drops the record (``DROP_BLOCKED``, see the tier table).

The close decision comes first: a record that does not fit closes the
stream's open frame even when the checks then drop it. A dropped record
never opens a frame.

Ingest buffer and overflow
~~~~~~~~~~~~~~~~~~~~~~~~~~

Records are stored whole in a 2 KiB buffer of 64 chunks of 32 bytes before
dispatch, and dispatched in arrival order. A record holds
``ceil(bytes / 32)`` chunks. The overflow policy is ``CTRL.OVF_DROP``:

- 0, backpressure: ``s_axis_tready_o`` falls while the buffer cannot take
  the next beat. The port registers every beat before the buffer, so up to
  two beats more than the buffer holds can be taken before it falls. They
  wait in that register and are never lost.
- 1, drop oldest: when the next beat does not fit, the oldest whole record
  that has not been dispatched is discarded (``DROP_OVERFLOW``) until it
  fits. A dispatched record, and the record still arriving, are never
  dropped. If nothing can be dropped, ``s_axis_tready_o`` falls.

A record counts as dispatched once its frame is open for it and its space is
reserved. Records that wait for space, for their tier entry, or behind such
a record can still be dropped.

Records of open frames are dispatched one every two cycles, and a record's
bytes enter the encode path two a cycle, so a record of n bytes takes
ceil(n / 2) cycles there. A frame open adds the tier entry check. In the
LZSS modes a record of another stream than the record before it waits, if
needed, until the CAM has loaded that stream's window, which takes 19 to
23 cycles from the start of the load. With a stream switch at every record
the input therefore keeps 1.9 B/cycle at the 512-byte window only from
records of about 46 bytes on.

Frames
------

A frame holds whole records of one stream, at most ``FRAME_LIMIT`` raw
bytes, where the limit is the value in force when each record is
dispatched. The stream's first record opens a frame, taking the stream's
``MODE`` register (enable, mode and window) at that moment. A later write
of ``MODE``, including a disable, applies to the stream's next frame. The frames of a stream get
consecutive 14-bit sequence numbers, from 0 after reset, wrapping.

A frame is closed by:

- the limit: a record that would take the open frame past ``FRAME_LIMIT``
  closes it first and opens the next frame,
- the age timeout (``TIMEOUT``),
- an APB flush command for the stream or for all streams,
- a Q-Channel request under ``Q_POLICY`` 1 (see Q-Channel),
- pressure, when a record cannot reserve space (see below).

The timeout is coarse. While any frame is open, an epoch counter counts
``TIMEOUT`` cycles, restarting from zero each time the set of open frames
becomes non-empty. At each epoch end, every frame that was already open at
the previous epoch end is closed. A frame therefore closes between
``TIMEOUT`` and ``2 * TIMEOUT`` cycles after it opened, plus at most 300 cycles
for the close itself. ``TIMEOUT`` of 0 disables it.

Only cycles with ``qacceptn_o`` high count. From the edge that lowers
``qacceptn_o`` until the edge that raises it (Q_STOPPED and Q_EXIT), the
epoch counter holds its value and no age close starts, whether or not the
clock runs. The counter goes on from the held value in the first cycle with
``qacceptn_o`` high, so an age close after the exit comes in the cycle it
would have come in had the stopped cycles not been there.

A flush command closes the stream's open frame, or every open frame. A
record whose last beat is taken in or before the cycle in which ``CMD`` is
written (the first cycle of the access phase) may fall on either side of the
close. A later record never joins the closed frame.

Frame format
------------

A frame is a 24-byte header followed by its payload.

.. table:: Frame header, little-endian fields

   =======  =========================================================
   bytes    field
   =======  =========================================================
   0-1      magic, 0x5A4B (byte 0 is 0x4B)
   2        bits 5:0 stream, bits 7:6 mode
   3        bits 1:0 window, bits 7:2 zero
   4-5      bits 13:0 sequence, bits 15:14 zero
   6-7      raw length in bytes, 4 to 4096
   8-11     first timestamp, the first four bytes of the first record
   12-15    starting delta in the time-series modes, zero otherwise
   16-17    payload length in bytes
   18-19    header check, the CRC-16 of bytes 0-17
   20-23    CRC-32 of the payload, as zlib's ``crc32`` computes it
   =======  =========================================================

Mode codes are 0 RAW, 1 LZSS, 2 TS and 3 TS+LZSS. Window codes are 0 for
128 bytes, 1 for 256 and 2 for 512. The window field holds the stream's
window at open in every mode and is ignored when a RAW or TS frame is
decoded.

The header check is the CRC-16 with polynomial x^16 + x^12 + x^5 + 1
(0x1021), initial value 0xFFFF, no reflection and no final XOR, which are
the CRC-16/CCITT-FALSE parameters (check value 0x29B1 for the ASCII string
"123456789"). It is computed over header bytes 0 to 17 in byte order, each
byte most significant bit first, and stored little-endian, so byte 18 holds
bits 7:0. The frame builder writes it at commit. It is checked only when a
COLD frame is fetched (see Cold fetch). A hot frame is decoded whatever
bytes 18-19 hold.

RAW payload
~~~~~~~~~~~

The record bytes in order.

LZSS payload
~~~~~~~~~~~~

The payload is a sequence of groups. A group is one flag byte followed by
up to eight tokens, and flag bit i (bit 0 first) describes token i: 0 for a
literal, 1 for a match. Only the frame's last group may hold fewer than
eight tokens, and its unused flag bits are zero. A literal is one byte. A
match is two bytes holding the 16-bit little-endian value
``{2'b00, length - 3 [4:0], distance - 1 [8:0]}``.

The encoder is greedy and fully determined. At input position p (counting
the frame's bytes from 0) it considers every distance d from 1 to the window
size W with d <= p. The match length at d is the number of consecutive
bytes with ``in[p + k] == in[p + k - d]`` for k = 0, 1, ..., at most 34, and
it stops at the end of the record that contains p. The source may overlap
the bytes being coded (d smaller than the length). The encoder takes the
longest length of at least 3 and, among equal lengths, the smallest d, and
then continues at p + length. Without such a match it emits a literal and
continues at p + 1. Only the frame's own bytes are ever matched.

TS payload
~~~~~~~~~~

Each record (timestamp t, value v) adds a timestamp code and then a value
code to a bit stream, which is packed MSB first (the first bit is bit 7 of
payload byte 0). The frame ends with zero bits up to the next byte
boundary. The decoder knows the number of records from the raw length.

Each stream keeps a reference ``ref``, a delta ``delta``, the previous
timestamp ``prev_t``, and the residuals of the two previous records,
``prev_r`` and ``prev2_r``, each with a flag (``prev_a`` and ``prev2_a``)
that marks a re-anchored record. They carry across
frames, are changed only by records coded in a time-series mode, and are
zero after reset. When a frame opens, its header takes the
first record's timestamp as ``first_ts`` and the stream's delta as
``start_delta``, and the coder starts from ``delta = start_delta``,
``ref = prev_t = first_ts - delta``, ``prev_r = prev2_r = 0``, both flags
clear and ``prev_v = 0``, so the frame decodes alone. Of the carried state
only ``delta`` therefore reaches the next frame, as its ``start_delta``, and
the first record of a frame always has r = 0. Arithmetic is modulo 2^32.

For each record the residual is ``r = t - (ref + delta)``, taken as a signed
32-bit number, and is coded as:

.. table:: Timestamp codes

   =====================  ==============================  ======
   residual               code, MSB first                 bits
   =====================  ==============================  ======
   0                      ``0``                           1
   -64 to 63              ``10``, r[6:0]                  9
   -256 to 255            ``110``, r[8:0]                 12
   -2048 to 2047          ``1110``, r[11:0]               16
   any other              ``1111``, r[31:0]               36
   =====================  ==============================  ======

The smallest class that holds r is used, and a decoder may reject a
timestamp or value code of a larger class than needed, and nonzero padding.
The state then moves as follows:

- r = 0: ``ref = t``.
- r nonzero while ``delta`` is 0, r in the 9-, 12- or 32-bit class, or r
  on a ramp: ``delta = t - prev_t`` and ``ref = t`` (re-anchor).
- r in the 7-bit class and different from ``prev_r``: ``ref = ref + delta``
  (isolated jitter, the grid is kept).
- r in the 7-bit class and equal to ``prev_r``: ``ref = t`` (the grid has
  moved).

The rules are taken in this order. A residual r of the 7-bit class is on a
ramp when ``prev_r`` is nonzero, r differs from ``prev_r``,
``r - prev_r = prev_r - prev2_r``, and ``prev2_r`` is nonzero or
``prev2_a`` is set.

Finally ``prev_t = t``, ``prev2_r = prev_r`` and ``prev2_a = prev_a``. A
re-anchored record then sets ``prev_r = 0`` and ``prev_a = 1``, and every
other record sets ``prev_r = r`` and ``prev_a = 0``, so ``prev_r`` and
``prev2_r`` always lie in -64 to 63.

The re-anchor at a zero delta learns a short period at the stream's second
record instead of after 64 growing residuals. A delta learned from a
jittered timestamp is off by the jitter e, and the residuals after it grow
by e at every record (e, 2e, 3e), so none equals the last and the grid would
be kept until they leave the 7-bit class. On such a ramp the previous
record kept the grid, so ``t - prev_t`` is the true interval. The ramp is
caught at its second residual unless a jittered sample falls on it. A record with r = 0 does not start a
ramp, which keeps two jittered samples (o then 2o) after a clean one from
being taken for one.

The value code takes ``d = v - prev_v`` and its zigzag
``z = (d << 1) ^ (d >>> 31)`` (arithmetic shift). It is ``00`` alone when
z is 0, ``01`` and z[7:0] when z is below 2^8, ``10`` and z[15:0] when z is
below 2^16, and ``11`` and z[31:0] otherwise. Then ``prev_v = v``.

Timestamp cost
~~~~~~~~~~~~~~

We coded generated fixed-period streams with this rule (``make ts-bits``).
Each cell of the first table is 6 streams of 8,192 records from reset, with
5% of the samples moved by 1 to 60 ticks either way and random start times,
so that 41 of the 126 streams cross the 32-bit wrap. Every frame decodes
back exactly.

.. table:: Bits per timestamp, mean over streams

   ==============  ===========  ===========  ===========
   period, ticks   128 records  256 records  512 records
   ==============  ===========  ===========  ===========
   1               1.404        1.403        1.403
   10              1.405        1.404        1.403
   100             1.405        1.404        1.403
   1,000           1.406        1.405        1.403
   10,000          1.409        1.407        1.407
   100,000         1.408        1.406        1.406
   1,000,000       1.411        1.406        1.407
   worst stream    1.414        1.410        1.411
   ==============  ===========  ===========  ===========

The target of 1.5 bits per timestamp holds for every single stream, not
only for the mean. To find the worst stream, ``make ts-bits`` also codes
1,050 streams of 2,048 records from reset at each frame size, with the same
jitter (102 samples a stream), periods spread evenly over the decades from
1 to 10^6 ticks, and 295 of them crossing the wrap.

.. table:: Bits per timestamp over 1,050 streams of 2,048 records

   ===========  =====  ============  ====================
   frame size   mean   worst stream  streams above 1.5
   ===========  =====  ============  ====================
   128 records  1.413  1.439         0
   256 records  1.411  1.439         0
   512 records  1.411  1.434         0
   ===========  =====  ============  ====================

Without the ramp rule the same streams gave a worst stream of 1.592 and
means of 1.414, 1.412 and 1.411, and the worst of the 8,192-record streams
was 1.472. Without the re-anchor at a zero delta, a period-1 stream paid 500
to 1,200 bits in its first frame.

A jittered sample costs at least a 9-bit code, so a stream of N records with
J jittered samples costs at least (N + 8J) / N bits per timestamp. A
generator that jitters each sample with a chance of 5% gives some
2,048-record streams more than 128 jittered samples (6.25%), and those
exceed 1.5 under any rule. The top-level tests therefore move exactly 5% of
each stream's samples. ``ts_bits`` holds every stream and the mean of each
frame size to the target, counted from the frames that the design wrote,
and ``ts_bits_streams`` does the same over 128 streams of random period,
frame size and start.

TS+LZSS payload
~~~~~~~~~~~~~~~

The TS payload bytes are the LZSS input. The whole bytes that a record's
codes complete form that record's segment, and the final pad byte, if any,
is a segment of its own. A record that completes no whole byte has no
segment. A match never runs past the end of its segment. Pending bits of
at most 7 plus a record's 70 bits complete at most 9 bytes, so a segment
holds 0 to 9 bytes.

Worst cases
~~~~~~~~~~~

A record's codes take at most 70 bits, so a record completes at most 9
bytes in TS and at most 11 in TS+LZSS. A 4,096-byte frame codes to at most
5,040 payload bytes, so it spans at most 20 pages of 256 bytes.

CRC networks
~~~~~~~~~~~~

The frame builder and the cold fetch update the CRC-32 with one 64-bit word
per cycle, and with the last 0 to 7 bytes of a payload two per cycle, through
two 8-bit networks in a row. Each update is a GF(2) matrix over the 32 state
bits and the data bits. The header check is one matrix over the 144 bits of
header bytes 0 to 17, with the initial value folded in as a constant. Every output bit is
built as a level-balanced XOR tree, and subterms
are shared between output bits by the pairing method of Imaña, "High-Speed
Polynomial Basis Multipliers Over GF(2^m) for Special Pentanomials",
section III and III-A. XORs are counted as in the thesis chapter on the
XOR count of modular reduction (Conta-XOR), section 4.3. The tables are
generated by ``util/crc_gen.py`` and the trees are built from them. The
figures below are printed by ``make crc-tables``.

.. table:: CRC networks

   =====================  ==========  =================  ======================  =====
   network                data bits   XORs when shared   XORs as separate trees  depth
   =====================  ==========  =================  ======================  =====
   CRC-32 update          8           70                 220                     4
   CRC-32 update          64          505                1,390                   6
   header check (CRC-16)  144         518                1,056                   7
   =====================  ==========  =================  ======================  =====

Hot tier
--------

The hot tier holds 256 pages of 256 bytes. A frame occupies
``ceil((24 + payload length) / 256)`` pages linked in a chain. Its header is
at bytes 0 to 23 of the first page and the payload follows from byte 24
across the chain.

Space is reserved in pages before a record is dispatched. For each open
frame the classifier keeps a worst-case coded size, which starts at 28 (the
header and a 4-byte close tail) and grows by each record's worst case:
L bytes for RAW, ``L + ceil(L / 8)`` for LZSS, 9 for TS and 11 for TS+LZSS.
The frame holds ``ceil(worst / 256)`` reserved pages in total. A record
whose additional pages are not free waits. Each page that the frame takes
uses up one of its reserved pages, and the rest is released when the frame
is committed. ``HOT_USAGE`` shows the pages in use and the pages reserved.

A record that cannot reserve raises an urgent migration request. If in
addition no committed frame is waiting to migrate, open frames are closed
one at a time so that their unused reservation returns, the frame that the
waiting record would enter last of all. Each pressure close waits until the
frame closed before it has been committed, and none is made once the
waiting record can reserve. These rules keep open frames from
deadlocking the hot tier.

Tier table
----------

The tier table has 1,024 entries. The frame with stream s and sequence n
lives in entry ``{s, n[3:0]}``, so each stream keeps its newest 16 frames.

.. table:: Tier entry, as read through ``DIR_HI:DIR_LO``

   =======  ==========  ==================================================
   bits     field       meaning
   =======  ==========  ==================================================
   2:0      state       0 EMPTY, 1 HOT, 2 MIGRATING, 3 FAULTED, 4 COLD
   16:3     sequence    the frame's full 14-bit sequence
   29:17    raw_len     raw bytes
   34:30    pages       hot pages of the frame
   58:35    location    HOT, MIGRATING, FAULTED: first page in 42:35, last
                        page in 50:43, bits 58:51 zero; COLD: first cold
                        block, counted from ``COLD_BASE`` (0 to
                        ``COLD_BLOCKS`` - 1)
   63:59    zero
   =======  ==========  ==================================================

An EMPTY entry reads zero in every field.

Every frame is owned by exactly one tier at every commit point:

- A frame may open only when its entry is EMPTY or COLD. If the entry is
  HOT or MIGRATING, the record waits at the head of dispatch and a drain
  of the hot queue up to that frame is requested. If the entry is FAULTED,
  the stream is blocked: its records are dropped at dispatch
  (``DROP_BLOCKED``, interrupt ``STREAM_BLOCKED``) until the entry leaves
  FAULTED. When frame n opens, a drain up to frame n + 1's entry is
  requested at once, so that entry is normally COLD when frame n + 1 opens.
- Commit writes HOT with the frame's sequence, raw length, pages and
  location. The previous occupant, which can only be EMPTY or COLD, is
  retired. Its cold copy stays in the cold ring until overwritten.
- Migration writes MIGRATING, then COLD with the cold block after
  every write response of the frame was OKAY, and only then frees the hot
  pages. A frame whose writes fail ``RETRY_LIMIT`` times goes FAULTED and
  keeps its hot pages.
- A committed frame enters the hot queue, which gives migration its order.

Read pins
~~~~~~~~~

Each read burst looks up its entry, and a lookup that finds the burst's
sequence pins the frame from the cycle it is granted until the burst's last
beat. A lookup that misses pins nothing. Two pins exist, for the
burst being served and the next one. A commit into a pinned entry waits
until the pin is released; migration's free and the cold ring's eviction
wait the same way. A pin holds back the free and the eviction of its own
frame alone, so other frames are swapped and freed while it is held, and
frees need not come in swap order. A lookup that finds a COLD frame pins it too, so its
blocks are not reused while its fetch and decode run.

Migration and the cold ring
---------------------------

Migration moves committed frames from the hot tier to the cold ring over
the AXI4 master, in commit order, from the head of the hot queue. Writing
MIGRATING into a frame's entry pops it from the queue. Migration starts
frames while any of these holds:

- the watermark state is set. It is set when the used pages reach
  ``HOT_HIGH`` and cleared when the used pages, not counting the pages of
  frames already taken for migration, fall to ``HOT_LOW`` or below,
- a record waits for space (the urgent request),
- a drain request is pending. A drain up to frame index X ends once X's
  entry is no longer HOT, and also when the hot queue is empty. A drain
  that reaches a FAULTED frame therefore ends there,
- a ``MIGRATE_ALL`` command was given and the hot queue is not yet empty.

A frame of P pages takes the P consecutive cold blocks b to b + P - 1. The
ring pointer is 0 after reset. When the pointer plus P would pass
``COLD_BLOCKS``, the frame starts at block 0 instead and the blocks up to
the end are skipped for this lap. Block k is at byte address
``COLD_BASE + 256 * k``, modulo 2^32, where ``COLD_BASE`` is the register's
value with bits 7:0 at zero.

Page i of the frame, in chain order, is written as one INCR burst to block
b + i with ``AWID`` 0 and ``AWSIZE`` 3. The burst has 32 beats, except on
the frame's last page, where it has as many beats as needed to hold the
rest of the frame. ``WSTRB`` is 0xFF except on the frame's last beat, which
strobes only the frame's own bytes, and the data lanes without a strobe
are zero. The cold copy of a frame is therefore
its 24-byte header and payload, contiguous from the start of block b. At
most 8 bursts are in flight, and they may belong to two or more frames.
Because one ID is used, the responses return in order.

.. list-table:: Outcome of a frame's migration
   :header-rows: 1
   :widths: 35 65

   * - responses
     - outcome
   * - every burst OKAY
     - entry COLD with location b and the page count as block count,
       ``FRAMES_MIGRATED`` counts, then the hot pages are freed once no read
       pin holds the frame
   * - a burst SLVERR or DECERR
     - the page is read again and the burst re-issued to the same block,
       ``MIG_RETRIES`` counts
   * - a failure after ``RETRY_LIMIT`` re-issues of the frame
     - once every burst of the frame has answered, the entry goes FAULTED and
       keeps its pages, ``MIG_FAULTS`` counts and interrupt ``MIG_FAULT`` is
       raised, and migration moves on

Each failed response is judged against the ``RETRY_LIMIT`` in force when it
arrives. A failure within the limit always gets its re-issue, even when a later
burst of the same frame has already failed beyond it. Once a failure passes
the limit, the pages of the frame not yet sent are skipped. A FAULTED frame stays readable from the hot tier. Its cold blocks are given
up, and a later attempt allocates new ones. ``REQUEUE`` with the frame
index of a FAULTED entry makes it HOT and appends it to the hot queue. On
any other entry the command does nothing. Up to four REQUEUE commands wait
for the table. One given while four wait is ignored and sets
``IRQ_STATUS.CFG_ERROR``, whether it was written in Q_RUN or acts after an
exit as a held command or behind them. A ``MIGRATE_ALL``
given while the hot queue is empty does nothing, unless a requeue written
before it is still on its way to the queue. A frame committed after the hot
queue has emptied is not migrated by an earlier ``MIGRATE_ALL``, even when
a ``FLUSH`` written just before the ``MIGRATE_ALL`` closed it. Commands take effect in
the order they are written. Frames go COLD or FAULTED in the order they
were taken, even when a later frame's responses arrive first.

A record that finds its entry FAULTED sets ``STREAM_STATUS.BLOCKED``, which
stays set until the stream's next entry check finds another state. After a
requeue the stream's next record finds the entry HOT, waits with a drain
request, clears ``BLOCKED`` and opens its frame once the requeued frame is
COLD.

The ring keeps the COLD entries in allocation order in a list linked
through their frame indices. A frame joins the list's tail when it goes
COLD, which happens in the order the frames were taken, and leaves the list when it is retired by a commit or evicted.
Before a frame's blocks are written, every frame at the head of the list
whose blocks lie in the stretch that the ring pointer passes over (from the
pointer up to b + P - 1, skipped blocks included) is evicted: its entry
goes EMPTY, ``EVICTIONS`` counts and interrupt ``EVICTION`` is raised. An
eviction waits while a read pin holds the frame. No frame is evicted while
the ring has free blocks, whatever the number of frames. A frame that left
the table stays in the ring with its header until it is overwritten.

A write of ``COLD_BASE`` or ``COLD_BLOCKS`` applies to later allocations.
Software must write them only while no entry is COLD or MIGRATING, because
the blocks of such entries are counted from the base in force when they are
read.

Cold fetch
----------

A read of a COLD frame is served from one of two staging buffers of 8 KiB.
The frame is first fetched whole into a buffer and checked, and only then
decoded like a hot frame. The entry's location gives the first cold block b
and its page field the block count P.

A fetch reads the blocks b to b + P - 1 in order, one INCR burst per block
with ``ARID`` 0, ``ARSIZE`` 3 and ``ARLEN`` 31, so the whole block is read
also where the frame ends inside it, and the bytes past the frame are
ignored. Up to four read bursts are outstanding, and ``RREADY`` may stay
high. A fetch passes when all of these hold:

- every beat answered OKAY,
- every burst had 32 beats, with ``RLAST`` on the 32nd and on no other,
- the header's magic is 0x5A4B, its stream is the stream of the frame
  index, and its sequence and raw length are the entry's,
- the header's payload length needs exactly P blocks, that is
  ceil((24 + payload length) / 256) = P,
- bytes 18-19 equal the header check of bytes 0-17,
- every field that the frame format fixes to zero is zero: byte 3 bits 7:2,
  bytes 4-5 bits 15:14, and bytes 12-15 of a RAW or LZSS frame,
- the window code is not 3,
- the CRC-32 of the payload equals header bytes 20-23.

A fetch made for a read burst that fails any check answers every beat of
that burst SLVERR. ``CRC_ERRORS`` counts it and interrupt ``CRC_ERROR`` is
raised, once per failed fetch. Nothing of a failed fetch is kept, so the
next burst of the same frame fetches it again.

The unit takes the end of each burst from ``RLAST``. A burst whose
``RLAST`` comes early or late fails the fetch it belongs to, and the
fetches after it read and check their blocks as usual.

A fetch always reads its P blocks and answers once the last beat of its
last block has arrived, also when a beat or a header field has already
failed it. No burst of a fetch is therefore issued after its answer, and no
fetch starts for a frame that a buffer holds, because a burst that matches
a tag fetches nothing. Reading on after a failure costs bus time only when
the cold tier or its bus is faulty, and it keeps one answer per fetch at a
fixed point.

Each buffer carries a tag of frame index, sequence and first cold block.
The tag is set when a fetch passes and cleared when a fetch starts to
refill the buffer, and by a retirement or eviction of that frame index. A
burst whose frame matches a tag fetches nothing. When a read of stream s
and sequence q gets its buffer, the stream's next frame (s, q + 1) is
looked up without a pin and, when its entry is COLD and not staged, is
fetched into the other buffer if no read still uses that buffer. A failed
prefetch counts nothing and leaves no tag, and a retirement or eviction of
that frame during the prefetch discards it. Prefetch changes when data
arrive, never what a read answers.

One fetch engine serves both buffers. A demand fetch, made for a read
burst, does not wait for a prefetch of another frame to finish:

- A prefetch keeps at most one read burst outstanding. A demand fetch keeps
  up to four.
- When a burst misses both tags while a prefetch of another frame runs, the
  prefetch issues no further burst and is dropped. Its buffer stays
  untagged, it counts nothing, and the beats of its burst in flight are
  taken from the bus and ignored. The demand fetch starts a cycle later and
  issues its bursts behind that one.
- When the burst asks for the frame that the prefetch is fetching, the
  prefetch goes on with up to four bursts outstanding and the burst is
  answered from its result. If a retirement or eviction of that frame has
  already discarded the result, the prefetch is dropped as above instead.
- A dropped prefetch is not started again. Its frame is fetched when a
  burst asks for it, or prefetched after a read of the frame before it.

At most one prefetch burst is therefore ahead of the first burst of a
demand fetch. The time from the AR handshake of a read burst that misses
to its first R beat is at most one burst's time longer than the same miss
with no prefetch running, where one burst's time is the cold memory's read
latency plus 32 beats.

Host reads
----------

A read address is ``{stream[31:26], sequence[25:12], offset[11:0]}``, so
each frame owns a 4 KiB window of its stream's logical byte range and an
AXI4 burst, which cannot cross a 4 KiB boundary, stays inside one frame.

A burst is served when its entry holds that sequence in state HOT,
MIGRATING, FAULTED or COLD. Bursts are served in AR order, and their beats
return in that order with the burst's ID. The slave takes up to six bursts
ahead of their last beat, two in service and four waiting in its address
queue. ``ARREADY`` is low only while the queue is full or the port refuses
transfers (reset, the init sweep, Q_STOPPED and Q_EXIT). For an INCR burst
of ``ARSIZE`` 0, 1 or 2 the active bytes of each beat follow the AXI4
rules, including an unaligned start address. A beat is OKAY when
every one of its active bytes lies below the frame's raw length. It then
carries those bytes in their lanes, and the other lanes are zero.

Every other beat is SLVERR with zero data:

- a beat with an active byte at or beyond the raw length (a beat that
  straddles the end is SLVERR as a whole),
- every beat of a burst whose entry is EMPTY or holds another sequence,
- every beat of a FIXED or WRAP burst, of the reserved burst type 3, or of
  ``ARSIZE`` above 2,
- every beat of a frame whose header disagrees with its entry: magic,
  stream, sequence or raw length differ, the payload length of a RAW frame
  is not the raw length, the payload length needs another page count than
  the entry holds, an LZSS or TS+LZSS frame has window code 3, or a TS or
  TS+LZSS frame has a raw length that is not a multiple of 8,
- every beat of a burst of a COLD frame whose fetch fails (see Cold fetch).

A payload that breaks its format makes the first byte that cannot be
decoded, and every later byte of the request, an error byte, so the beats
that hold them answer SLVERR. In LZSS mode that byte is the first output
byte of the faulty token: a match whose distance exceeds the bytes decoded
so far or the window, a match with bits 15:14 set, a token that would run
past the raw length, or a token cut short by the end of the payload or
missing from it. Decoding stops at the raw length, so payload bytes after
it are not checked. In the TS modes it is the first byte of the faulty
record: a timestamp or value code that runs past the end of the coded bytes
or is of a larger class than needed. A fault found after the last record's
codes (nonzero padding, coded bytes left over, or an LZSS fault after the
last needed byte in TS+LZSS) fails the frame's last record. A later request
of the same frame that continues the decode gets only error bytes from there
on.

Every beat of a burst is sent, with ``RLAST`` on the last. A burst with at
least one SLVERR beat counts once in ``READ_ERRORS`` and raises interrupt
``READ_ERROR`` after its last beat. An illegal INCR burst that crosses a
4 KiB boundary treats the bytes past offset 4,095 as beyond the end.
Refused writes are not counted.

The slave takes no writes. AW and every W beat up to ``WLAST`` are
accepted, then one B response with SLVERR and the AW's ID.

Decode is sequential: a burst that starts at or after the point where the
previous burst of the same frame ended continues the decode, and any other
burst decodes its frame again from the start. The read rate target covers
sequential bursts of one frame after another.

Registers
---------

All registers are 32 bits wide at word-aligned byte offsets. Fields not
listed read as zero and ignore writes. Writes to read-only registers are
ignored.

.. table:: Register map

   ===========  ==============  ====  ==========================================
   offset       name            type  fields (reset value)
   ===========  ==============  ====  ==========================================
   0x000        ID              RO    0x4B5A0100
   0x004        CTRL            RW    [0] OVF_DROP (0), [2:1] Q_POLICY (0)
   0x008        STATUS          RO    [0] INIT_DONE, [1] Q_STOPPED
   0x00C        FRAME_LIMIT     RW    [12:0] (4096), legal 256 to 4096
   0x010        TIMEOUT         RW    [31:0] cycles (0), 0 disables
   0x014        HOT_WM          RW    [8:0] HOT_LOW (96), [24:16] HOT_HIGH
                                      (160), legal 1 <= LOW < HIGH <= 190
   0x018        COLD_BASE       RW    [31:8] base address (0)
   0x01C        COLD_BLOCKS     RW    [24:0] blocks (20), legal 20 to
                                      16,777,216
   0x020        RETRY_LIMIT     RW    [3:0] (3)
   0x024        Q_TIMEOUT       RW    [31:0] cycles (4096), 0 means none
   0x028        CMD             WO    [2:0] op, [25:16] argument, reads zero
   0x030        IRQ_STATUS      W1C   one bit per source (0)
   0x034        IRQ_ENABLE      RW    one bit per source (0)
   0x03C        HOT_USAGE       RO    [8:0] used pages, [24:16] reserved
   0x040        DIR_INDEX       RW    [9:0] frame index (0)
   0x044        DIR_LO          RO    tier entry bits 31:0
   0x048        DIR_HI          RO    tier entry bits 63:32
   0x080-0x0BC  COUNTER[0:15]   RO    32-bit event counters, wrapping
   0x100-0x1FC  MODE[0:63]      RW    [0] ENABLE, [2:1] MODE, [4:3] WINDOW
                                      (0x10: disabled, RAW, 512)
   0x200-0x2FC  STREAM_STATUS   RO    [0] OPEN, [2:1] MODE, [4:3] WINDOW,
                [0:63]                [5] BLOCKED, [21:8] NEXT_SEQ
   ===========  ==============  ====  ==========================================

An access to any other offset, or to an address that is not word-aligned,
completes with ``pslverr_o`` high, and a read of it returns zero. An
access takes one wait state: the register is read or written in the first
cycle of the access phase and ``pready_o`` is high in the next. An access
during the init sweep waits longer (see Reset). A read of ``STREAM_STATUS``
takes three wait states. A write of ``DIR_INDEX`` takes four while the tier
table is idle and longer while other units use the table, which go first,
so its wait has no fixed bound.

A write that puts a field outside its legal range is ignored as a whole
(the register keeps its value) and sets ``IRQ_STATUS.CFG_ERROR``. This
holds for ``FRAME_LIMIT``, ``HOT_WM`` (both fields are checked together),
``COLD_BLOCKS``, a window code of 3 in ``MODE``, ``Q_POLICY`` of 3, and a
``CMD`` op of 0 or above 4. A ``REQUEUE`` refused because four wait for
the tier table also sets ``CFG_ERROR`` (see Migration and the cold ring).

``CTRL.Q_POLICY`` chooses what a Q-Channel request does with open frames:
0 denies while a frame is open, 1 closes them and then accepts, 2 accepts
with frames left open.

``STATUS.Q_STOPPED`` reads 1 while the block is in the Q-Channel's stopped state, that is from the
cycle after ``qacceptn_o`` falls until ``qacceptn_o`` rises again. It reads 0 while a request is pending
or denied. The APB port stays open while the block is stopped, but an APB access is port activity and
raises ``qactive_o`` while ``psel_i`` is high.

Writes while the block is stopped take effect at once, as in Q_RUN. A ``MODE`` write applies to the
stream's next frame, a write of 1 to an ``IRQ_STATUS`` bit clears it and ``irq_o`` follows, and an
illegal value is ignored and sets ``IRQ_STATUS.CFG_ERROR``. Commands are the exception. A legal
``CMD`` write whose access finds ``STATUS.Q_STOPPED`` at 1 completes normally on APB, but its command
is held:

- up to four commands are held, in write order,
- a ``CMD`` write that finds four commands held, none of them leaving in that cycle, is ignored and
  sets ``IRQ_STATUS.CFG_ERROR``,
- ``qactive_o`` is high while any command is held,
- after the exit, the held commands act in write order, one every second cycle, as if written to
  ``CMD`` in the first, third, fifth and seventh cycle with ``qacceptn_o`` high,
- a ``CMD`` write made while commands are still held after the exit queues behind them and acts in
  its turn.

So ``FLUSH`` and ``FLUSH_ALL`` close their frames, ``MIGRATE_ALL`` starts migration and ``REQUEUE``
requeues its frame only after the exit. ``CMD`` writes outside Q_STOPPED act at once.

A write of ``DIR_INDEX`` reads that tier entry into ``DIR_LO`` and
``DIR_HI``, and the write's access phase waits until the entry is there.
``STREAM_STATUS`` shows whether the stream has an open frame, the mode and
window of its open frame (or of its last frame, or zero before its first
frame), whether it is blocked, and the sequence its next frame will take.

.. table:: Commands (``CMD``)

   ====  =============  ==============================================
   op    name           argument
   ====  =============  ==============================================
   1     FLUSH          stream in bits 25:20, bits 19:16 ignored
   2     FLUSH_ALL      ignored
   3     MIGRATE_ALL    ignored
   4     REQUEUE        frame index of a FAULTED frame
   ====  =============  ==============================================

.. table:: Counters

   ======  ================  ================================================
   offset  name              counts
   ======  ================  ================================================
   0x080   REC_ACCEPTED      records taken whole at the port
   0x084   DROP_FORMAT       records dropped at arrival (TKEEP, length)
   0x088   DROP_TID          partial records dropped for a TID change
   0x08C   DROP_MODE         records dropped for length against mode
   0x090   DROP_DISABLED     records of a disabled stream
   0x094   DROP_OVERFLOW     records dropped by the drop-oldest policy
   0x098   DROP_BLOCKED      records of a blocked stream
   0x09C   FRAMES_COMMITTED  frames committed to the hot tier
   0x0A0   FRAMES_MIGRATED   frames that went COLD
   0x0A4   MIG_RETRIES       bursts re-issued
   0x0A8   MIG_FAULTS        frames that went FAULTED
   0x0AC   EVICTIONS         COLD entries emptied by the ring
   0x0B0   READ_ERRORS       read bursts with an SLVERR beat
   0x0B4   CRC_ERRORS        cold fetches that failed a check
   0x0B8   Q_ACCEPTS         Q-Channel requests accepted
   0x0BC   Q_DENIES          Q-Channel requests denied
   ======  ================  ================================================

A counter read in the cycle of an increment returns the value before it,
and the increment is kept.

.. table:: Interrupt sources (``IRQ_STATUS``, ``IRQ_ENABLE``)

   ===  ==============  ==============================================
   bit  name            set by
   ===  ==============  ==============================================
   0    DROP            any record drop
   1    STREAM_BLOCKED  a record dropped for a blocked stream
   2    MIG_FAULT       a frame going FAULTED
   3    EVICTION        an eviction
   4    READ_ERROR      a read burst with an SLVERR beat
   5    CRC_ERROR       a cold fetch failing a check
   6    CFG_ERROR       an illegal register write, a ``CMD`` write
                        refused with four commands held, or a
                        ``REQUEUE`` refused with four waiting
   7    HOT_HIGH        used pages going from below ``HOT_HIGH`` to
                        ``HOT_HIGH`` or more, because pages were taken or
                        because a ``HOT_WM`` write lowered the mark
   8    Q_DENY          a denied Q-Channel request
   ===  ==============  ==============================================

A source event and a write of 1 to the same bit in one cycle leave the bit
set.

Q-Channel
---------

The block follows the AMBA Q-Channel protocol. ``qactive_o`` is driven
combinationally from the port valids (``s_axis_tvalid_i``,
``s_axi_arvalid_i``, ``s_axi_awvalid_i``, ``s_axi_wvalid_i``, ``psel_i``),
from held commands and from the units' busy state, so it works while clocks
are gated.

``qreqn_i`` may be asynchronous to ``clk_i`` and passes a two-flop synchronizer. The block's answer to a
change of ``qreqn_i`` shows at the earliest after the third rising edge of ``clk_i`` that samples the new
level, counting the first edge that samples it as edge 1.

A request is accepted only when the block is quiescent, and ``CTRL.Q_POLICY`` decides what happens to
open frames. The states follow the AMBA Q-Channel names.

.. table:: Q-Channel states

   ==========  ========  ==========  =======  ==============================================
   state       qreqn_i   qacceptn_o  qdeny_o  block
   ==========  ========  ==========  =======  ==============================================
   Q_RUN       1         1           0        normal operation
   Q_REQUEST   0         1           0        request pending: normal operation, migration
                                              held, open frames flushed under policy 1
   Q_STOPPED   0         0           0        ingest and slave ports refuse transfers,
                                              migration, age epoch and commands held,
                                              ``STATUS.Q_STOPPED`` 1
   Q_EXIT      1         0           0        as Q_STOPPED until the synchronizer passes
                                              ``qreqn_i``
   Q_DENIED    0         1           1        normal operation
   Q_CONTINUE  1         1           1        normal operation
   ==========  ========  ==========  =======  ==============================================

An accepted request runs Q_RUN, Q_REQUEST, Q_STOPPED, Q_EXIT, Q_RUN: ``qreqn_i`` falls, ``qacceptn_o``
falls, ``qreqn_i`` rises, ``qacceptn_o`` rises. A denied request runs Q_RUN, Q_REQUEST, Q_DENIED,
Q_CONTINUE, Q_RUN: ``qreqn_i`` falls, ``qdeny_o`` rises, ``qreqn_i`` rises, ``qdeny_o`` falls.
``qacceptn_o`` and ``qdeny_o`` are never asserted together, ``qacceptn_o`` falls and ``qdeny_o`` rises
only while ``qreqn_i`` is low, and both return only after ``qreqn_i`` has risen. The controller may lower
``qreqn_i`` only in Q_RUN and raise it only in Q_STOPPED or Q_DENIED.

Judging a request
~~~~~~~~~~~~~~~~~

The block judges a request once per cycle from the cycle after the second edge that samples
``qreqn_i`` low, until it answers. In each judged cycle the first of these rules that applies decides:

1. A port valid is high (``s_axis_tvalid_i``, ``s_axi_arvalid_i``, ``s_axi_awvalid_i``,
   ``s_axi_wvalid_i`` or ``psel_i``): the request is denied.
2. ``Q_POLICY`` is 0 and a frame is open: the request is denied.
3. The block is quiescent: the request is accepted.
4. This is the ``Q_TIMEOUT``-th judged cycle: the request is denied. ``Q_TIMEOUT`` of 0 means no time-out.

Otherwise the request stays pending. The answer shows after the edge that ends the judged cycle, so an
answer in the first judged cycle shows after edge 3, and a time-out shows after edge ``Q_TIMEOUT + 2``
(counting from the first edge that samples ``qreqn_i`` low). Responses on the master port are not
activity, and neither are the block's own frame closes, commits and migration.

The block is quiescent in a cycle when all of these hold:

- the tier table's init sweep has ended (``STATUS.INIT_DONE`` reads 1),
- no command is held and no command written to ``CMD`` is still on its way to its unit,
- the ingest buffer holds no record, and the receiver, the classifier and the output stage of the
  ingest unit are idle, with no close pending (a flush command not yet applied and an age epoch end
  that closes a frame count as pending closes),
- the time-series encoder, the CAM and the frame builder hold no beat and no work, so every closed frame
  has been committed to the tier table,
- migration has no frame in progress, no free or eviction pending and no trigger that the hold does
  not block, and every burst it issued on the master port has had its write response,
- the read port has no read burst accepted and not completed and no write burst in progress,
- the tier table and the decompressor have no request, update, event or job in flight, and in the
  cycle before, the decompressor ran no job, had no read to issue or in flight, and its decoders,
  which go on decoding ahead of the next burst after a job, made no step,
- no cold fetch or prefetch is pending or running, and every read burst it issued on the master port
  has had its last beat,
- no port valid is high,
- no frame is open, unless ``Q_POLICY`` is 2.

Policies
~~~~~~~~

Under ``Q_POLICY`` 0 a request is denied as soon as a judged cycle finds a frame open, including a frame
opened meanwhile by a record that was already in the ingest buffer.

Under ``Q_POLICY`` 1 the block closes every open frame while the request is pending, starting with the
second judged cycle. Frames opened meanwhile by buffered records are closed too. These closes are not
activity, so the request stays pending while the frames close and commit, and it is accepted once the
block is quiescent, or denied by a rule above. A frame closed this way stays closed when the request is
denied, and the stream's next record opens a new frame with the next sequence.

Under ``Q_POLICY`` 2 the request is accepted with frames left open. Every stream context stays in place,
and the open frames continue when the block runs again. Accept permits the clock to stop, not the power
to be removed. The age timeout (``TIMEOUT``) does not count while the block is stopped (see Frames). With
the clock left running after the accept for any number of ``TIMEOUT`` periods, no frame closes and
``qactive_o`` does not rise by itself.

From the second judged cycle of a request until the block leaves Q_STOPPED or the request is denied,
migration starts no frame for the watermark or for ``MIGRATE_ALL``. A frame starts when MIGRATING is
written, and up to eight frames may have started ahead of their write responses. A frame that started
in the first judged cycle or earlier runs on, and the request waits for it as for any migration in
progress. A start held back waits until the block leaves Q_STOPPED or the request is denied. Drains
asked for by a waiting commit or reservation still run. Bursts already issued on the master port
complete, and the request waits for their responses, up to the time-out.

After accept
~~~~~~~~~~~~

From the edge that lowers ``qacceptn_o`` until the edge that raises it, ``s_axis_tready_o``,
``s_axi_arready_o``, ``s_axi_awready_o`` and ``s_axi_wready_o`` are low. A valid raised in this time
waits and makes ``qactive_o`` high. The APB port keeps working, and commands written meanwhile are
held (see Registers). ``Q_ACCEPTS`` counts each accept and ``Q_DENIES`` each deny, both in the cycle the
answer shows. Each deny sets ``IRQ_STATUS.Q_DENY`` at the end of that cycle, so the bit reads 1 and
``irq_o`` rises from the next cycle. The release is exact:
``qacceptn_o`` rises, or ``qdeny_o`` falls, after the third edge that samples ``qreqn_i`` high.

After an accept, nothing in the block changes state on its own while ``qreqn_i`` stays low, whether or
not the clock is stopped. The age epoch holds, migration starts no frame and no frame closes. Only the
``Q_ACCEPTS`` count of the accept itself and what an APB access writes change.

``qactive_o`` is driven combinationally, so it works while clocks are gated. It is high while a port
valid is high or any of the unit conditions of quiescence above does not hold (init sweep and held
commands included). Open frames alone do not raise it.

Reset during a handshake
~~~~~~~~~~~~~~~~~~~~~~~~

A reset drives ``qacceptn_o`` high and ``qdeny_o`` low at once, opens the ports and ends the migration
hold. The request that was pending, accepted or denied is lost, as is every counter. A controller that is
reset with the block drives ``qreqn_i`` high during the reset. A controller that keeps ``qreqn_i`` low
through the reset sees Q_REQUEST, and the block judges the request as a new one once the synchronizer
passes it after the reset. It is not quiescent before the init sweep ends, so such a request is
accepted after the sweep (1,024 cycles, below the reset value of ``Q_TIMEOUT``), or denied by activity
or the time-out. A controller that raises ``qreqn_i`` while a request is pending breaks the protocol.
The block then drops the request without an answer and returns to Q_RUN.
An answer that was already on its way when the rise reached the
synchronizer can show for one cycle before that.

Tiering protocol model
~~~~~~~~~~~~~~~~~~~~~~

A Murphi model of the tier rules (``make model``, outside CI) checks at
one stream, two entries, three hot pages and three cold blocks that every
committed frame has exactly one owner, that a pinned frame's pages and
entry are kept, that a read returns its own frame's bytes, and that the
block makes progress. It fixed these rules:

- A commit reads the old entry and writes the new one with no other access
  to the table in between, so a lookup cannot pin the occupant half way.
- The hot queue is popped when migration writes MIGRATING, so a FAULTED
  frame is no longer queued. A requeue acts only on a FAULTED entry, which
  it makes HOT and queues again.
- A stream that waits for its entry checks again whenever the entry
  changes or its drain ends, and asks for a new drain while the entry is
  HOT.
- The decoder's resume state is cleared by every retire, free, swap,
  eviction and fault of its frame. Its location tag alone does not protect a frame
  whose sequence has wrapped.
- Free and eviction wait for both pins, and eviction compares the start
  block.

The model does not cover the watermark and migrate-all triggers, bursts of
two frames in flight, cold read errors, staging buffers, reservations and
the Q-Channel, and it has a single stream. It models the cold ring's
allocation list, which evicts the list head only when the ring pointer
passes over its blocks.

Requests that meet
------------------

.. list-table:: Outcome where two requests meet on one resource
   :header-rows: 1
   :widths: 35 65

   * - requests
     - outcome
   * - MODE write and the stream's frame opening in one cycle
     - the frame takes the value the register held in the cycle of the open
       decision, so the order is free; the next frame takes the new value
   * - flush command and an arriving record
     - a record whose last beat is taken in or before the cycle in which
       ``CMD`` is written (the first cycle of the access phase) may fall on
       either side of the close. A later record never joins the closed frame
   * - host read and a commit to the same entry
     - the commit waits until the pin is released
   * - host read and migration's swap
     - the read keeps decoding from the hot pages, which are not freed while
       pinned
   * - host read and eviction
     - the eviction waits for the pin
   * - commit retiring a COLD frame and the ring evicting it
     - either may come first. The frame leaves the allocation list once, and
       ``EVICTIONS`` counts it only if the eviction came first
   * - counter read and increment
     - the read returns the value before the increment
   * - IRQ_STATUS clear and a new event
     - the bit stays set
   * - CMD write and the stopped state
     - the command is held until the exit, and other register writes act at
       once
   * - two streams' records
     - dispatched in arrival order
