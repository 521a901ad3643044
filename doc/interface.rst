Kazachok-LZSS interface specification
=====================================

.. This is the working draft. Every number here is binding for the RTL, the
.. reference model and the tests.

Ports
-----

One clock ``clk_i`` (80 MHz) and one active-low asynchronous reset ``rst_ni``,
synchronized inside the block (assertion asynchronous, release after two
clock edges). After release the tier table is cleared by a 1,024-cycle
sweep. Until that sweep ends ``s_axis_tready_o``, ``s_axi_awready_o``,
``s_axi_wready_o`` and ``s_axi_arready_o`` are low and APB accesses wait
with ``pready_o`` low. The specification assumes that the interconnect and
the cold memory are reset together with the block.

Ingest, AXI4-Stream slave: ``s_axis_tdata_i[31:0]``, ``s_axis_tkeep_i[3:0]``,
``s_axis_tlast_i``, ``s_axis_tid_i[5:0]``, ``s_axis_tvalid_i``,
``s_axis_tready_o``.

Host read slave, AXI4, 32-bit data, 32-bit address, 4-bit ID: AW (id, addr,
len, size, burst, valid, ready), W (data, strb, last, valid, ready), B (id,
resp, valid, ready), AR (id, addr, len, size, burst, valid, ready), R (id,
data, resp, last, valid, ready). Lock, cache, prot, qos, region and user
signals are not present.

Cold tier master, AXI4, 64-bit data, 32-bit address, 4-bit ID, the same
signal set.

APB4 slave: ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i[11:0]``,
``pwdata_i[31:0]``, ``pstrb_i[3:0]``, ``pprot_i[2:0]``, ``prdata_o``,
``pready_o``, ``pslverr_o``. ``pstrb_i`` and ``pprot_i`` are ignored (every
write writes the whole register). Reads and writes of unmapped offsets
complete with ``pslverr_o`` high, reads return zero.

Q-Channel: ``qreqn_i``, ``qacceptn_o``, ``qdeny_o``, ``qactive_o``.

``irq_o``: level, high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero.

Records
-------

A record is one AXIS packet of stream ``TID``. Bytes are little-endian in
``TDATA`` (byte 0 in bits 7:0). ``TKEEP`` must be 4'b1111 on every beat but
the last, and on the last beat one of 4'b0001, 4'b0011, 4'b0111, 4'b1111.
The first four bytes of a record are its 32-bit timestamp, little-endian.

Checks at arrival (record dropped, ``DROP_FORMAT`` counts it): bad
``TKEEP``, length over 256 bytes, length under 4 bytes. A beat whose
``TID`` differs from the record in progress drops the partial record
(``DROP_TID``) and starts a new record.

Checks at dispatch, after the close and open decision, against the mode of
the frame the record enters: a disabled stream (``DROP_DISABLED``); a RAW or
LZSS record of 4 to 256 bytes and a TS or TS+LZSS record of exactly 8 bytes
pass, other lengths are dropped (``DROP_MODE``); a mode not built in this
release is dropped (``DROP_MODE``).

Frames
------

A frame holds whole records of one stream, at most ``FRAME_LIMIT`` raw
bytes. A record that would take the open frame past the limit closes it
first. Frames close on: the limit, the age timeout, an APB flush command, a
Q-Channel flush, and pressure. Frames of one stream get consecutive 14-bit
sequence numbers starting at 0 after reset.

A frame is a 24-byte header and a payload. Header, little-endian:

===========  ======================================================
bytes        field
===========  ======================================================
0-1          magic 0x5A4B (bytes 0x4B, 0x5A)
2            bits 5:0 stream, bits 7:6 mode (0 RAW, 1 LZSS, 2 TS, 3 TS+LZSS)
3            bits 1:0 window (0: 128, 1: 256, 2: 512), bits 7:2 zero
4-5          bits 13:0 sequence, bits 15:14 zero
6-7          raw length in bytes (1 to 4096)
8-11         first timestamp (first four bytes of the first record)
12-15        starting delta (TS modes), zero otherwise
16-17        payload length in bytes
18-19        zero
20-23        CRC-32 of the payload as zlib computes it
===========  ======================================================

The window field holds the stream's window at open in every mode and is
ignored by RAW and TS decode.

RAW payload
~~~~~~~~~~~

The record bytes in order.

LZSS payload
~~~~~~~~~~~~

Groups of one flag byte followed by up to eight tokens. Flag bit i (bit 0
first) describes token i of the group: 0 literal, 1 match. The last group of
a frame may hold fewer than eight tokens; its unused flag bits are zero. A
literal is one byte. A match is two bytes holding the 16-bit little-endian
value ``{2'b00, length-3 [4:0], distance-1 [8:0]}`` (distance-1 in bits 8:0,
length-3 in bits 13:9).

The encoder is greedy and fixed. At input position p (bytes of this frame,
counting from 0), it considers every distance d from 1 to W (W the window
size: 128, 256 or 512) with d <= p, and the match length is the number of
bytes with ``in[p+k] == in[p+k-d]`` for k = 0, 1, ... up to 34, stopping at the
end of the record (segment) that contains p. Source bytes may overlap the
bytes being coded (d < length). The longest length of at least 3 is taken,
and among equal lengths the smallest d. Without such a match, a literal.
After a match of length L the next position is p+L. The window holds only
this frame's bytes.

TS payload
~~~~~~~~~~

Each record (8 bytes: timestamp t, value v, both 32-bit little-endian) adds
a timestamp code then a value code, written MSB first into the payload bit
stream (the first code bit is bit 7 of payload byte 0). The frame ends with
zero bits up to the next byte boundary. The decoder knows the record count
as raw length / 8.

The stream keeps, across frames, the reference ``ref``, the delta ``delta``,
the previous timestamp ``prev_t`` and the previous residual ``prev_r``; after
reset all are zero. At frame open the header gets ``first_ts`` = t of the
first record and ``start_delta`` = the stream's delta, and the coder sets
``delta = start_delta``, ``ref = first_ts - delta``,
``prev_t = first_ts - delta``, ``prev_r = 0`` and ``prev_v = 0``. All
arithmetic is modulo 2^32.

Per record: ``r = t - (ref + delta)`` as a signed 32-bit value.

=====================  ===========================  ==================
r                      code                         bits
=====================  ===========================  ==================
0                      ``0``                        1
-64 to 63              ``10`` + r[6:0]              9
-256 to 255            ``110`` + r[8:0]             12
-2048 to 2047          ``1110`` + r[11:0]           16
otherwise              ``1111`` + r[31:0]           36
=====================  ===========================  ==================

Fields are two's complement, MSB first. Then the state moves:

- r = 0: ``ref = t``.
- r in the 7-bit class and r != prev_r: ``ref = ref + delta`` (isolated
  jitter, delta kept).
- r in the 7-bit class and r == prev_r: ``ref = t`` (grid moved).
- r in the 9-, 12- or 32-bit class: ``delta = t - prev_t``, ``ref = t``.

Finally ``prev_t = t`` and ``prev_r = r``.

The value code: ``d = v - prev_v``, ``z = (d << 1) ^ (d >>> 31)`` (zigzag, 32
bits), then a 2-bit prefix and z: ``00`` when z = 0 (no more bits), ``01``
and z[7:0] when z < 2^8, ``10`` and z[15:0] when z < 2^16, ``11`` and
z[31:0] otherwise. Then ``prev_v = v``.

TS+LZSS payload
~~~~~~~~~~~~~~~

The TS payload bytes are the LZSS input. The bytes completed by one record
(whole bytes of the bit stream written after that record's codes) form that
record's segment; the final pad byte, if any, is a segment of its own. A
match never runs past the end of its segment.

Hot tier space and reservations
-------------------------------

A frame occupies whole 256-byte pages: ``ceil((24 + payload_len) / 256)``.
The header sits at bytes 0-23 of the first page, the payload follows from
byte 24 across the page chain.

Reservation is counted in pages. The classifier keeps, per open frame, the
worst-case coded size ``wc``: 24 + 4 (close tail) at open, plus per record
the worst case of its mode (RAW L, LZSS L + ceil(L/8), TS 9, TS+LZSS 11). A
frame reserves ``ceil(wc / 256)`` pages in total. A record whose extra pages
are not available waits. Each page the frame builder allocates uses one
reserved page; at commit the frame's unused reserved pages are released.

Register map
------------

All registers are 32 bits, byte offsets. Reset values zero unless given.

==========  ===================  ====  =====================================
offset      name                 type  fields
==========  ===================  ====  =====================================
0x000       ID                   RO    0x4B5A0100
0x004       CTRL                 RW    [0] OVF_DROP, [2:1] Q_POLICY (0 deny,
                                       1 flush, 2 retain)
0x008       STATUS               RO    [0] INIT_DONE, [1] Q_STOPPED
0x00C       FRAME_LIMIT          RW    [12:0], reset 4096, legal 256-4096
0x010       TIMEOUT              RW    cycles, 0 disables
0x014       HOT_WM               RW    [8:0] HOT_LOW, [24:16] HOT_HIGH,
                                       reset LOW 96 HIGH 160, legal
                                       1 <= LOW < HIGH <= 190
0x018       COLD_BASE            RW    [31:8] base address, [7:0] zero
0x01C       COLD_BLOCKS          RW    [24:0] blocks, reset 20, legal
                                       20-16777216
0x020       RETRY_LIMIT          RW    [3:0], reset 3
0x024       Q_TIMEOUT            RW    cycles, reset 4096, 0 means no limit
0x028       CMD                  WO    [2:0] op (1 flush stream, 2 flush
                                       all, 3 migrate all, 4 requeue),
                                       [25:16] argument (stream in [25:20]
                                       for flush, frame index for requeue)
0x030       IRQ_STATUS           W1C   one bit per source
0x034       IRQ_ENABLE           RW
0x03C       HOT_USAGE            RO    [8:0] used pages, [24:16] reserved
0x040       DIR_INDEX            RW    [9:0] frame index; a write reads the
                                       entry into DIR_LO/DIR_HI (pready waits)
0x044       DIR_LO               RO    entry bits 31:0
0x048       DIR_HI               RO    entry bits 63:32
0x080-0x0BC COUNTER[16]          RO    32-bit wrapping event counters
0x100-0x1FC MODE[64]             RW    [0] ENABLE, [2:1] MODE, [4:3] WINDOW
0x200-0x2FC STREAM_STATUS[64]    RO    [0] OPEN, [2:1] MODE, [4:3] WINDOW,
                                       [5] BLOCKED, [21:8] NEXT_SEQ
==========  ===================  ====  =====================================

A write of a value outside a field's legal range is ignored and sets
IRQ_STATUS.CFG_ERROR.

Counters in offset order: REC_ACCEPTED, DROP_FORMAT, DROP_TID, DROP_MODE,
DROP_DISABLED, DROP_OVERFLOW, DROP_BLOCKED, FRAMES_COMMITTED,
FRAMES_MIGRATED, MIG_RETRIES, MIG_FAULTS, EVICTIONS, READ_ERRORS,
CRC_ERRORS, Q_ACCEPTS, Q_DENIES.

IRQ bits: [0] DROP, [1] STREAM_BLOCKED, [2] MIG_FAULT, [3] EVICTION,
[4] READ_ERROR, [5] CRC_ERROR, [6] CFG_ERROR, [7] HOT_HIGH, [8] Q_DENY.

Tier table entry (DIR_HI:DIR_LO): [2:0] state (0 EMPTY, 1 HOT,
2 MIGRATING, 3 FAULTED, 4 COLD), [16:3] sequence, [29:17] raw length,
[34:30] pages, [58:35] location (HOT: [42:35] first page, [50:43] last
page; COLD: cold block), [63:59] zero.

Read address
------------

``{stream[31:26], sequence[25:12], offset[11:0]}``: each frame owns a 4 KiB
window of its stream's logical byte range.

A read burst is served when its entry (frame index ``{stream, seq[3:0]}``)
holds that sequence in state HOT, MIGRATING, FAULTED or COLD. Each beat's
active bytes follow AXI4 rules for INCR bursts of ARSIZE 0, 1 or 2,
including an unaligned start address. A beat is OKAY when every active byte
lies below the frame's raw length, and then carries those bytes in their
lanes (other lanes zero). Otherwise the beat is SLVERR with zero data; so
is every beat of a burst whose entry does not hold the sequence, of a FIXED
or WRAP burst, of ARSIZE over 2, and of a burst whose frame fails a check.
Every beat is still sent, RLAST on the last. Bursts are served in AR order,
up to four outstanding.

Writes: AW and all W beats are accepted, then one B with SLVERR and the AW's
ID.
