# Kazachok-LZSS

Kazachok-LZSS is a sensor-log compression and tiering controller for
industrial edge gateways, written in SystemVerilog for IHP SG13G2 at 80 MHz.
It takes records of 64 streams on an AXI4-Stream port, codes each stream
into self-contained frames (RAW, LZSS with a 128, 256 or 512-byte window,
delta-of-delta time series, or time series followed by LZSS), keeps the
frames in a 64 KiB on-chip hot tier, moves older frames to a cold tier over
an AXI4 master, and returns any frame's bytes, hot or cold, to the host
over an AXI4 read slave.

```
 AXIS records ─► kz_ingest ─► kz_ts_enc ─► kz_cam ─► kz_frame_build ─► kz_hot ◄─► kz_migrate ─► AXI4 master
                 buffer,      TS codes     LZSS      token groups,      pages         │    cold ring
                 classifier                matches   words, CRC,          │       kz_tier
                                                     header, commit       ▼    table, queue, pins
 AXI4 slave ◄── kz_read_port ◄── kz_decomp ◄── hot pages or staging buffer ◄── kz_cold_fetch ◄── AXI4 master
 APB ◄─► kz_regs                 kz_power (Q-Channel, clock gates)
```

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the design review `doc/design_review.rst` and the
verification plan `doc/verification.rst`. Software uses `sw/kz_regs.h`.

## What works

- AXI4-Stream ingest of records of 4 to 256 bytes, with the arrival checks,
  a 2 KiB buffer of 64 chunks, backpressure or drop-oldest overflow, and
  per-stream frames closed by the limit, the age timeout, APB flush, a
  Q-Channel flush and pressure.
- Every coding mode and window, switched per stream at a frame boundary:
  the time-series encoder with per-stream contexts in SRAM, the CAM match
  finder (four 128-byte banks, running match vector, two-stage priority
  encoder, two window sets loaded from per-stream history in SRAM, banks
  outside the window gated), the LZSS token packer, CRC-32 of every payload
  through generated XOR-tree networks and the 24-byte header.
- Hot-tier page reservation per record, the tier table with its init sweep,
  commit, retirement, hot queue and two read pins.
- Migration to the cold ring: watermark, urgent, drain and migrate-all
  triggers, up to 8 write bursts in flight, retries, FAULTED frames and
  requeue, swap after every OKAY response, free after the swap, and the
  allocation-order list that evicts only the frames whose blocks are reused.
- Cold fetch: a COLD frame is read back whole into one of two 8 KiB
  staging buffers with its CRC checked at 64 bits per cycle and its header
  checked against the tier entry, tagged so that later bursts fetch nothing,
  and the stream's next COLD frame is prefetched into the other buffer.
- Host reads of frames in every state and mode over AXI4 with narrow and
  unaligned INCR bursts, four outstanding, resume on sequential bursts, and
  every error response of the specification.
- The register map, with every counter and interrupt driven by its event,
  and the Q-Channel with its three policies (deny, flush, retain). Every
  unit except the power controller runs on a gated clock that wakes on its
  own inputs.

## Measured results

Each figure was measured on this release by the make target named beside it.

| figure | result | target | measured by |
|---|---|---|---|
| RAW write rate, one stream / stream switch every record | 0.994 / 0.990 B/cycle | | `make test` (rate_write) |
| LZSS input at the 512-byte window, text-like logs, one stream | 0.998 B/cycle | 0.95 | `make test` (rate_lzss) |
| the same with a stream switch every 80-byte record | 0.995 B/cycle | 0.95 | `make test` (rate_lzss) |
| decode of sequential bursts, hot RAW / LZSS / TS / TS+LZSS frames | 0.998 / 0.997 / 0.996 / 0.996 B/cycle | 0.95 | `make test` (rate_read, rate_decode) |
| decode of sequential bursts of hot frames of random records, LZSS / TS / TS+LZSS | 0.997 / 0.996 / 0.995 B/cycle | 0.95 | `make test` (rate_decode_random) |
| decode of sequential bursts of a stream's cold frames, RAW / LZSS, read latency 30 to 50 cycles | 0.972 / 0.969 B/cycle | 0.95 | `make test` (rate_cold) |
| the same for cold frames of random records, TS / TS+LZSS | 0.957 / 0.953 B/cycle | 0.95 | `make test` (rate_decode_cold_ts) |
| TS+LZSS input at the 512-byte window, sensor-like / random records, one stream | 0.997 / 0.910 B/cycle | | `make test` (rate_ts_input) |
| the same with a stream switch every 8-byte record | 0.627 / 0.300 B/cycle | | `make test` (rate_ts_input) |
| bits per timestamp in frames the design wrote, mean over streams at 128 / 256 / 512 records a frame (worst stream) | 1.416 / 1.410 / 1.410 (1.434) | 1.5 | `make test` (ts_bits) |
| the same over 128 streams of periods 1 to 10^6 ticks, mean (worst stream) | 1.412 (1.439) | 1.5 | `make test` (ts_bits_streams) |
| bits per timestamp of the rule, worst of 1,050 streams of 2,048 records at any frame size | 1.439 | 1.5 | `make ts-bits` |
| CAM comparators enabled per cycle at the 128-byte window, most / mean | 0.250 / 0.241 | 0.25 | `make test` (cam_quarter) |
| write bursts in flight on the master port, most reached | 8 | at most 8 | `make test` (migrate_bursts) |
| a stream's 17th frame opens after its record was taken | 13 cycles | | `make test` (migrate_drain) |
| flop bits enabled per cycle with ingest idle and no migration due, worst cycle | 0.013% (5 of 39,361 counted flop bits, 38,529 flops in synthesis) | at most 2% | `make test` (idle_activity) |
| CRC-32 network, 64 / 8 data bits | 505 XORs depth 6 / 70 XORs depth 4 | | `make crc-tables` |
| whole design, slow corner | 216,526 cells, 38,529 flops, 21 SRAM macros, setup slack +0.272 ns in netlist timing (0 failing endpoints), +0.046 ns in the layout estimate | 80 MHz | `make synth` |
| CAM longest-nearest choice at a 16-byte window, one stream | proved by 1-step induction in 16 to 21 s | | `make formal` |
| mutants of the table (30 rows) | 26 killed, 4 proved equivalent, none waived | at most 2 waived | `make mutants` |

## Building and testing

The test command is `make ci`, which runs `make lint` (Verilator `-Wall`
and slang on the shipped file list, with and without the checkers),
`make elab` (the synthesis tool's structural checks on the whole design),
`make crc-tables` (the generated CRC tables are current), `make ts-bits`
(the timestamp study), `make mutants` (the mutation table),
`make formal` (the CAM choice proof), `make test-verilator` (twelve
top-level tests built and run in Verilator from a random start) and
`make test` (every unit test and top-level test on fixed seeds, assertions
on, and the idle flop-activity measurement, which runs its own whole-design
synthesis). It took 22 minutes on eight cores that other jobs shared. `.ci/run` installs
what it needs and runs it. `make model` runs the Murphi model (Debian
package rumur) and `make synth` the synthesis, both outside CI. The tools
and the step each one runs are listed in `tools/README.rst`.

| folder | contents |
|---|---|
| rtl/ | the design, `kz_top.f`, and bound checkers in `rtl/sva/` |
| dv/ | reference model, top-level testbench, unit tests, idle activity measurement, tests list, known issues, mutation table, formal harness |
| doc/ | specification, architecture, design review, verification plan |
| syn/ | constraints and layout settings |
| sw/ | register header |
| util/ | CRC table generator, timestamp simulation, mutation script |
| model/ | Murphi model of the tiering protocol |
| tools/ | bindings of the synthesis, layout, simulation and equivalence tools |

## Known issues

Checks not run or not in CI:

- Coverage is not built. Equivalence checking of the netlists, the layout
  of this release, DRC and LVS, and a gate-level simulation have not been
  run. Of the proofs that the verification plan lists, only the CAM choice
  proof exists. Tier-table ownership is checked by the Murphi model and in
  simulation, not by a SymbiYosys proof.

Failing checks and missed targets:

- None in this release.

Weaknesses found by tests, probes and reading:

- The fetch of a COLD frame checks the header's magic, stream, sequence,
  raw length and payload length and the CRC of the payload, as the
  specification sets them. A bit flipped in the cold ring in the mode,
  window, first timestamp or starting delta passes the fetch, so a TS frame
  can read back OKAY with wrong values. Closing it needs the CRC over the
  header in the frame format.
- TS+LZSS input slows down when streams switch at every 8-byte record
  (0.627 B/cycle on sensor-like records, 0.300 on random ones), because the
  CAM loads up to 512 bytes of the next stream's history at each switch and
  the records give it only a few coded bytes to overlap the load with. No
  target is set for this case. Random records on one stream run at 0.910,
  because their codes are longer than the records and the CAM takes one
  byte a cycle.
- The 1.5 bits per timestamp hold for every stream when exactly 5% of the
  samples are jittered, as the tests generate them. A stream whose samples
  are jittered with a 5% chance each can get more than 6.25% jittered
  samples, and then no rule stays under 1.5, because each costs at least a
  9-bit code.
- Under `Q_POLICY` 2 the age timeout keeps counting if the clock is not
  stopped after an accept, so a frame can close while the block is stopped.
  `s_axi_wvalid_i` is neither Q-Channel activity nor a source of `qactive_o`.
  The outcome of CMD writes while the block is stopped is not specified.
- The idle flop-activity figure comes from one traffic scenario and seed,
  with the age timeout off, so the ingest's age counter (about 8 bits a
  cycle while a frame is open) is not in it. Only the functional tests
  would show a wake term missing from a unit's clock gate.
- One fetch engine serves both staging buffers, so a demand miss waits
  behind a running prefetch of another frame (up to about 20 blocks).
- A close that the classifier does not announce costs the frame builder 2
  to 3 stall cycles, and an LZSS close up to 2 cycles more.
- The hot-tier SRAM takes about 9 ns from the clock to read data at the slow
  corner, so its read clients register it with almost no logic in front.
- Whole-design timing is thin (+0.272 ns netlist, +0.046 ns in the layout
  estimate) and moves by several tenths of a nanosecond between runs of
  near-identical RTL, because synthesis trades spare time for area and
  shares adders behind state multiplexers. In this release the hot tier's
  page counters, fed by the frame builder's late allocation request, missed
  the clock by 0.85 ns after changes elsewhere, until the RTL formed both
  sums ahead of the request. The tier table's grant reaches its clients
  about 7 ns after the clock, so adders that follow a grant stay marginal.
- The Murphi model has one stream, because runs with two streams did not
  finish within the five-minute limit of `make model`.
- The elaboration check reports race warnings on the gated clocks, because
  it takes the clock gate as a black box.
- Some tests read internal signals: the CAM's bank enables (`cam_quarter`),
  the decompressor in `tier_cases` and `read_port`, and the register block in
  `regs`.
