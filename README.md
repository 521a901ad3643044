# Kazachok-LZSS

Kazachok-LZSS is a sensor-log compression and tiering controller for
industrial edge gateways, written in SystemVerilog for IHP SG13G2 at 80 MHz.
It takes records of 64 streams on an AXI4-Stream port, codes each stream
into self-contained frames (RAW, LZSS with a 128, 256 or 512-byte window,
delta-of-delta time series, or time series followed by LZSS), keeps the
frames in a 64 KiB on-chip hot tier, moves older frames to a cold tier over
an AXI4 master, and returns any hot frame's bytes to the host over an AXI4
read slave.

```
 AXIS records ─► kz_ingest ─► kz_ts_enc ─► kz_cam ─► kz_frame_build ─► kz_hot ◄─► kz_migrate ─► AXI4 master
                 buffer,      TS codes     LZSS      token groups,      pages         │    cold ring
                 classifier                matches   words, CRC,          │       kz_tier
                                                     header, commit       ▼    table, queue, pins
 AXI4 slave ◄── kz_read_port ◄── kz_decomp ◄── hot pages  [or staging buffer ◄── kz_cold_fetch]
 APB ◄─► kz_regs                 kz_power (Q-Channel, clock gates)      [ ] = not in this release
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
- Host reads of HOT, MIGRATING and FAULTED frames of every mode over AXI4
  with narrow and unaligned INCR bursts, four outstanding, resume on
  sequential bursts, and every error response of the specification.
- The register map, counters and interrupts, and the Q-Channel with its
  three policies (deny, flush, retain). The time-series encoder, the CAM and
  the frame builder run on gated clocks.

## Measured results

Each figure was measured on this release by the make target named beside it.

| figure | result | target | measured by |
|---|---|---|---|
| RAW write rate, one stream / stream switch every record | 0.994 / 0.990 B/cycle | | `make test` (rate_write) |
| LZSS input at the 512-byte window, text-like logs, one stream | 0.997 B/cycle | 0.95 | `make test` (rate_lzss) |
| the same with a stream switch every 80-byte record | 0.995 B/cycle | 0.95 | `make test` (rate_lzss) |
| decode of sequential bursts, hot RAW / LZSS / TS / TS+LZSS frames | 0.998 / 0.997 / 0.996 / 0.995 B/cycle | 0.95 | `make test` (rate_read, rate_decode) |
| bits per timestamp in frames the design wrote, mean over streams at 128 / 256 / 512 records a frame (worst stream) | 1.410 / 1.394 / 1.431 (1.479) | 1.5 | `make test` (ts_bits) |
| bits per timestamp of the rule, worst of 126 streams of 8,192 records | 1.472 | 1.5 | `make ts-bits` |
| CAM comparators enabled per cycle at the 128-byte window, most / mean | 0.250 / 0.245 | 0.25 | `make test` (cam_quarter) |
| write bursts in flight on the master port, most reached | 8 | at most 8 | `make test` (migrate_bursts) |
| a stream's 17th frame opens after its record was taken | 13 cycles | | `make test` (slots_rollover) |
| CRC-32 network, 64 / 8 data bits | 505 XORs depth 6 / 70 XORs depth 4 | | `make crc-tables` |
| whole design, slow corner | 206,549 cells, 37,038 flops, 19 SRAM macros, setup slack -0.876 ns in netlist timing (71 failing endpoints), +0.025 ns in the layout estimate | 80 MHz | `make synth` |
| mutants of the table (28 rows, the 2 of cold fetch not drawn yet) | 24 killed, 4 proved equivalent, none waived | at most 2 waived | `make mutants` |

## Building and testing

The test command is `make ci`, which runs `make lint` (Verilator `-Wall`
and slang on the shipped file list, with and without the checkers),
`make elab` (the synthesis tool's structural checks on the whole design),
`make crc-tables` (the generated CRC tables are current), `make ts-bits`
(the timestamp study), `make mutants` (the mutation table),
`make test-verilator` (six top-level tests built and run in Verilator from
a random start) and `make test` (every unit test and top-level test on
fixed seeds, assertions on). It takes about seven minutes on eight cores.
`.ci/run` installs what it needs and runs it.
`make model` runs the Murphi model (Debian package rumur), `make formal`
the CAM choice proof and `make synth` the synthesis, all outside CI. The
tools and the step each one runs are listed in `tools/README.rst`.

| folder | contents |
|---|---|
| rtl/ | the design, `kz_top.f`, and bound checkers in `rtl/sva/` |
| dv/ | reference model, top-level testbench, unit tests, tests list, known issues, mutation table, formal harness |
| doc/ | specification, architecture, design review, verification plan |
| syn/ | constraints and layout settings |
| sw/ | register header |
| util/ | CRC table generator, timestamp simulation, mutation script |
| model/ | Murphi model of the tiering protocol |
| tools/ | bindings of the synthesis, layout, simulation and equivalence tools |

## Known issues

Features not built yet:

- Cold fetch is not built: host reads of COLD frames are answered SLVERR,
  and `CRC_ERRORS` never counts.
- The idle flop-activity target (2% of flop bits enabled per cycle) is not
  measured yet, and only the time-series encoder, the CAM and the frame
  builder have clock gates.
- Coverage and the formal proofs are not part of CI. Equivalence checking
  of the netlists, the layout of this release, DRC and LVS, and a
  gate-level simulation have not been run.

Failing checks and missed targets:

- Whole-design synthesis misses 80 MHz in netlist timing by 0.876 ns
  (`make synth`), on the decompressor's payload count (`left_q`) and the
  ingest buffer's chunk links. The read path, migration, the CAM, the
  time-series encoder and the frame builder meet the clock when built alone
  (`make synth-units`), and two rounds of fixes on the read path and
  migration brought the whole design from -1.874 ns to this figure. The layout of this release has not
  been run.
- The CAM choice proof (`make formal`, bounded to depth 64 at a 16-byte
  window with 2-bit bytes) is undecided: abc bmc3 reached step 16 in 33
  minutes with no counterexample, and each step costs two to four times the
  last. Other solvers, PDR and k-induction did no better. A planted
  farther-on-tie choice fails it at step 13.

Weaknesses found by tests, probes and reading:

- Single time-series streams can exceed 1.5 bits per timestamp (up to 1.64
  in reference model runs of 2,048-record streams). The target is met as the
  mean over streams. The rule keeps a delta learned from a jittered sample
  until the residuals leave the 7-bit class.
- TS+LZSS frames of random timestamps and values decode at 0.938 B/cycle,
  because the LZSS stage gives one coded byte a cycle. TS+LZSS streams that
  switch every record stall the CAM on history loads (0.847 B/cycle in the
  CAM unit test).
- Under `Q_POLICY` 2 the age timeout keeps counting if the clock is not
  stopped after an accept, so a frame can close while the block is stopped.
  `s_axi_wvalid_i` is neither Q-Channel activity nor a source of `qactive_o`.
  The outcome of CMD writes while the block is stopped is not specified.
- A close that the classifier does not announce costs the frame builder 2
  to 3 stall cycles, and an LZSS close up to 2 cycles more.
- The hot-tier SRAM takes about 9 ns from the clock to read data at the slow
  corner, so its read clients register it with almost no logic in front.
- The Murphi model has one stream.
- The elaboration check reports race warnings on the gated clocks, because
  it takes the clock gate as a black box.
- Some tests read internal signals: the CAM's bank enables (`cam_quarter`),
  the decompressor in `tier_cases` and `read_port`, and the register block in
  `regs`.
