# Kazachok-LZSS

Kazachok-LZSS is a sensor-log compression and tiering controller for
industrial edge gateways, written in SystemVerilog for IHP SG13G2 at 80 MHz.
It takes records of 64 streams on an AXI4-Stream port, codes each stream
into self-contained frames, keeps the frames in a 64 KiB on-chip hot tier,
moves older frames to a cold tier over an AXI4 master, and returns any
tracked frame's bytes to the host over an AXI4 read slave.

```
 AXIS records ─► kz_ingest ─► [kz_ts_enc] ─► [kz_cam] ─► kz_frame_build ─► kz_hot ◄─► [kz_migrate] ─► AXI4 master
                 buffer,                                 words, CRC,        pages          │
                 classifier                              header, commit       │        kz_tier
                                                                              ▼     table, queue, pins
 AXI4 slave ◄── kz_read_port ◄── kz_decomp ◄── hot pages  [or staging buffer ◄── kz_cold_fetch]
 APB ◄─► kz_regs                 kz_power (Q-Channel)                  [ ] = not in this release
```

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the design review `doc/design_review.rst` and the
verification plan `doc/verification.rst`. Software uses `sw/kz_regs.h`.

## What works

This release has the RAW path from end to end:

- AXI4-Stream ingest of records of 4 to 256 bytes, with the arrival checks,
  a 2 KiB buffer of 64 chunks, backpressure or drop-oldest overflow, and
  per-stream frames closed by the limit, the age timeout, APB flush and
  pressure.
- Hot-tier page reservation per record, a page chain per frame, CRC-32 of
  every payload through generated XOR-tree networks, the 24-byte header.
- The tier table with its init sweep, commit and retirement, the hot queue
  and two read pins.
- Host reads of hot RAW frames over AXI4 with narrow and unaligned INCR
  bursts, four outstanding, resume on sequential bursts, and every error
  response of the specification.
- The whole register map, counters and interrupts, and a Q-Channel that
  denies every request.

## Measured results

| figure | result | target | measured by |
|---|---|---|---|
| RAW write rate, one stream | 0.995 B/cycle | | `make test` (rate_write) |
| RAW write rate, stream switch every record | 0.992 B/cycle | | `make test` (rate_write) |
| sequential read of hot RAW frames | 0.998 B/cycle | 0.95 | `make test` (rate_read) |
| bits per timestamp, worst stream, periods 1 to 10^6, 128 to 512 records a frame | 1.472 | 1.5 | `make ts-bits` |
| CRC-32 network, 64 data bits | 505 XORs, depth 6 | | `make crc-tables` |
| CRC-32 network, 8 data bits | 70 XORs, depth 4 | | `make crc-tables` |
| tiering protocol model | 4.0 million states, no error | | `make model` |
| whole design, slow corner | 55,366 cells, 9,699 flops, 9 SRAM macros, setup slack +0.76 ns in netlist timing | 80 MHz | `make synth` |
| layout at 80 MHz, slow and fast corners | setup slack +1.62 ns (minimum period 10.88 ns), no hold violation, no route DRC violation | no negative slack | `make pnr` |
| mutants of the eight built units (22 rows) | 19 killed, 1 proved equivalent, 2 waived with a proof | at most 2 waived | `make mutants` |

## Building and testing

The test command is `make ci`, which runs `make lint` (Verilator `-Wall`
and slang on the shipped file list, with and without the checkers),
`make elab` (the synthesis tool's structural checks on the whole design),
`make crc-tables` (the generated CRC tables are current), `make ts-bits`
(the timestamp study), `make mutants` (the mutation table) and `make test`
(every unit test and top-level test on fixed seeds, assertions on). It
takes about eight minutes on eight cores. `.ci/run`
installs what it needs and runs it. `make model` runs the Murphi model
(Debian package rumur) outside CI. The tools and the step each one runs are
listed in `tools/README.rst`.

| folder | contents |
|---|---|
| rtl/ | the design, `kz_top.f`, and bound checkers in `rtl/sva/` |
| dv/ | reference model, top-level testbench, unit tests, tests list, known issues, mutation table |
| doc/ | specification, architecture, design review, verification plan |
| syn/ | constraints and layout settings |
| sw/ | register header |
| util/ | CRC table generator, timestamp simulation, mutation script |
| model/ | Murphi model of the tiering protocol |
| tools/ | bindings of the synthesis, layout, simulation and equivalence tools |

## Known issues

Features not built yet:

- LZSS, TS and TS+LZSS modes are not built: records of streams set to them
  are dropped at dispatch and counted in `DROP_MODE`, and host reads of
  such frames are answered SLVERR.
- Migration and the cold tier are not built: the master port stays idle,
  `HOT_HIGH` and the migrate-all and requeue commands have no effect, and a
  stream's 17th frame waits forever for its first frame's entry, which
  stops dispatch for every stream (test `slots_rollover` fails as listed).
- Power control is not built: the Q-Channel denies every request, and
  units have no clock gates yet.
- Coverage, formal proofs and the layout run are not yet part of CI.
  Equivalence checking of the netlists, DRC and LVS of the layout, and a
  gate-level simulation have not been run.

Weaknesses found by tests, helpers' probes and reading:

- A close that the classifier does not announce (flush, pressure, timeout)
  costs the frame builder a context read, 2 to 3 stall cycles, and a close
  within 6 beats of the previous one waits. Announced record traffic has no
  stall.
- The hot-tier SRAM takes about 9 ns from the clock to read data at the slow
  corner, so the read clients must register its data with almost no logic in
  front. The layout met timing, but the margin there is thin.
- The decompressor sees a tier event for a queued request only in the cycle
  that request starts, so a swap that arrives while a request waits does not
  clear its resume state, and nothing sends the FREE event yet. Both matter
  only once migration exists and must be closed with it.
- The Murphi model still models the plan's eviction FIFO, not the
  specification's allocation list, and has one stream.
- Both mutant waivers allowed by the sign-off rules are used by two reset
  values of the decompressor that are never read; a formal proof backs them.
- The testbench reads a few internal signals of the decompressor in the
  `tier_cases` unit test and of the register block in the `regs` unit test.
- About 2,600 register bits of the hot-frame queue are never read until migration
  exists, so synthesis removes them and the flop count will grow.
