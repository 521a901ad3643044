# Kazachok-LZSS

Kazachok-LZSS is a sensor-log compression and tiering controller for
industrial edge gateways, written in SystemVerilog for IHP SG13G2 at 80 MHz.
It takes records of 64 streams on an AXI4-Stream port, codes each stream
into self-contained frames (RAW, LZSS with a 128, 256 or 512-byte window,
delta-of-delta time series, or time series followed by LZSS), keeps the
frames in a 64 KiB on-chip hot tier, moves older frames to a cold tier over
an AXI4 master, and returns any frame's bytes, hot or cold, to the host
over an AXI4 read slave.

This is release 1.0 with the second match lane of release 1.1 built: the
encode path codes two bytes a cycle in every mode. Every feature of the
specification is built and every unit and top-level test passes on the
two-lane design. The two-lane design is laid out at 80 MHz with slack at
both corners, and its synthesized and routed netlists pass the gate-level
tests. Its routed netlist is proved equal to the synthesized one and every
unit but the CAM is proved equal to its RTL. The CAM's proof gave no
answer, so release 1.1 is not declared. The PDK's DRC, LVS and density
checks ran on release 1.0's first layout only, which was not ready for
tape-out: it fails the PDK's density rules, and no DRC or LVS run finished
on the whole chip. These, the other missed targets and the checks that did
not finish are listed under Known issues.

```
 AXIS records ─► kz_ingest ─► kz_ts_enc ─► kz_cam ─► kz_frame_build ─► kz_hot ◄─► kz_migrate ─► AXI4 master
                 buffer,      TS codes     LZSS      token groups,      pages         │    cold ring
                 classifier                matches   words, CRC,          │       kz_tier
                                                     header, commit       ▼    table, queue, pins
 AXI4 slave ◄── kz_read_port ◄── kz_decomp ◄── hot pages or staging buffer ◄── kz_cold_fetch ◄── AXI4 master
 APB ◄─► kz_regs                 kz_power (Q-Channel, clock gates)
```

The documents in doc/ are the interface specification, the
microarchitecture, the design review and the verification plan. Software
uses the register header in sw/.

## What works

- AXI4-Stream ingest of records of 4 to 256 bytes, with the arrival checks,
  a 2 KiB buffer of 64 chunks, backpressure or drop-oldest overflow, and
  per-stream frames closed by the limit, the age timeout, APB flush, a
  Q-Channel flush and pressure.
- Every coding mode and window, switched per stream at a frame boundary,
  at two bytes a cycle: dispatch of a record every two cycles, the
  time-series encoder with per-stream contexts in SRAM, the CAM match
  finder (two match lanes over four 128-byte banks with a compare stage
  ahead of the decision, a two-stage priority encoder, an output queue of
  decided tokens, two window sets loaded from per-stream history in SRAM,
  banks outside the window gated in both lanes), the frame builder taking
  two tokens or two bytes a cycle, the LZSS token packer, CRC-32 of every payload
  through generated XOR-tree networks and the 24-byte header with its
  16-bit header check.
- Hot-tier page reservation per record, the tier table with its init sweep,
  commit, retirement, hot queue and two read pins.
- Migration to the cold ring: watermark, urgent, drain and migrate-all
  triggers, up to 8 write bursts in flight, retries, FAULTED frames and
  requeue, swap after every OKAY response, free after the swap, and the
  allocation-order list that evicts only the frames whose blocks are reused.
  A read pin holds back the free and the eviction of its own frame alone.
- Cold fetch: a COLD frame is read back whole into one of two 8 KiB
  staging buffers, with the payload CRC checked at 64 bits per cycle and
  every header field checked (header check, entry fields, zero fields),
  tagged so that later bursts fetch nothing. The stream's next COLD frame is
  prefetched into the other buffer, and a demand miss of another frame goes
  ahead of a running prefetch.
- Host reads of frames in every state and mode over AXI4 with narrow and
  unaligned INCR bursts, up to six taken ahead of their last beat, resume on
  sequential bursts, and every error response of the specification.
- The register map, with every counter and interrupt driven by its event,
  and the Q-Channel with its three policies (deny, flush, retain). After an
  accept the block holds still until the exit, with the clock stopped or
  running: age timers hold, W beats count as port activity, and CMD writes
  are held and run after the exit. Every unit except the power controller
  runs on a gated clock that wakes on its own inputs, and the outputs of
  the top-level tests are the same with the gates held open (`make
  gate-check`, see Measured results for which tests ran on which design).

## Measured results

Every row was measured on the two-lane design by the make target named
beside it, except the seed and PDK rows and the rows that say so, which
were measured on release 1.0 and have not been repeated. The synthesis,
layout, equivalence and gate-level rows are of the two-lane design with
the migration unit's fix of read pins (a pin holds back its own frame's
free and eviction alone). The rows of the PDK's DRC, LVS and density
checks of the whole chip are of release 1.0's first layout.

| figure | result | target | measured by |
|---|---|---|---|
| LZSS input at the 512-byte window, text-like logs, one stream | 1.977 B/cycle | 1.9 | `make test` (rate_lzss) |
| the same with a stream switch every 80-byte record | 1.972 B/cycle | 1.9 | `make test` (rate_lzss) |
| RAW write rate, 256-byte records, one stream / stream switch every record | 1.974 / 1.963 B/cycle | release 1.0: 0.994 / 0.990 | `make test` (rate_write) |
| RAW input by record length 4 / 8 / 16 / 32 / 80 / 256 bytes, one stream | 1.982 / 1.982 / 1.981 / 1.979 / 1.974 / 1.953 B/cycle | release 1.0 at each length (0.988 to 0.996) | `make test` (rate_sweep) |
| the same with a stream switch every record | 1.943 / 1.574 / 1.750 / 1.829 / 1.950 / 1.930 B/cycle | release 1.0 at each length (0.661 to 0.988) | `make test` (rate_sweep) |
| LZSS input at the 512-byte window by record length, one stream | 1.980 / 1.981 / 1.980 / 1.978 / 1.973 / 1.952 B/cycle | | `make test` (rate_sweep) |
| the same with a stream switch every record | 0.206 / 0.370 / 0.624 / 1.516 / 1.950 / 1.930 B/cycle | | `make test` (rate_sweep) |
| TS input, sensor-like / random records, one stream | 1.990 / 1.671 B/cycle | release 1.0: 0.998 / 0.910 | `make test` (rate_ts_input) |
| the same with a stream switch every 8-byte record | 1.987 / 1.387 B/cycle | release 1.0: 0.996 / 0.743 | `make test` (rate_ts_input) |
| decode of sequential bursts, hot RAW / LZSS / TS / TS+LZSS frames | 0.998 / 0.997 / 0.996 / 0.996 B/cycle | 0.95 | `make test` (rate_read, rate_decode) |
| decode of sequential bursts of hot frames of random records, LZSS / TS / TS+LZSS | 0.997 / 0.996 / 0.995 B/cycle | 0.95 | `make test` (rate_decode_random) |
| decode of sequential bursts of a stream's cold frames, RAW / LZSS, read latency 30 to 50 cycles | 0.973 / 0.969 B/cycle | 0.95 | `make test` (rate_cold) |
| the same for cold frames of random records, TS / TS+LZSS | 0.958 / 0.953 B/cycle | 0.95 | `make test` (rate_decode_cold_ts) |
| demand miss of a COLD frame, AR to first R beat at read latency 40, alone / behind a 19-block prefetch | 133 / 143 cycles | at most 32 beats plus the read latency more than alone | `make test` (cold_demand_priority) |
| TS+LZSS input at the 512-byte window, sensor-like / random records, one stream | 1.990 / 1.670 B/cycle | release 1.0: 0.997 / 0.910 | `make test` (rate_ts_input) |
| the same with a stream switch every 8-byte record | 0.664 / 0.353 B/cycle | release 1.0: 0.637 / 0.300 | `make test` (rate_ts_input) |
| frame-limit and age closes while the port takes two-byte traffic | 11 LZSS and 11 RAW limit closes and 4 age closes, every frame equal to the model's coding of its records | | `make test` (closes_in_traffic) |
| bits per timestamp in frames the design wrote, mean over streams at 128 / 256 / 512 records a frame (worst stream) | 1.413 / 1.412 / 1.410 (1.430) | 1.5 | `make test` (ts_bits) |
| the same over 128 streams of periods 1 to 10^6 ticks, mean (worst stream) | 1.413 (1.434) | 1.5 | `make test` (ts_bits_streams) |
| bits per timestamp of the rule, worst of 1,050 streams of 2,048 records at any frame size | 1.439 | 1.5 | `make ts-bits` |
| CAM comparators of both lanes enabled per cycle at the 128-byte window, most / mean | 0.250 / 0.235 | 0.25 | `make test` (cam_quarter) |
| write bursts in flight on the master port, most reached | 8 | at most 8 | `make test` (migrate_bursts) |
| a stream's 17th frame opens after its record was taken | 13 cycles | | `make test` (migrate_drain) |
| first age close after a policy-2 accept, frames opened 250 cycles before the request, TIMEOUT 200, without a stop / with 4,005 stopped cycles | 439 / 4,444 cycles after the first beat | | `make test` (q_stopped_still) |
| flop bits enabled per cycle with ingest idle and no migration due, worst cycle of each idle window | 0.011% with frames open / 0.047% with frames open and the age timeout on (mean 0.029%) / 0.011% with every frame committed / 0.011% after a migration and cold reads (of 44,748 flop bits, the smaller of the counted bits and the test's own synthesis) | at most 2% | `make test` (idle_activity) |
| refused REQUEUEs, each with `CFG_ERROR` | 12 in Q_RUN and 6 in the first cycle after an exit | | `make test` (q_requeue_refused) |
| a host holding a read burst of the oldest of eight migrated frames | the other seven COLD and freed while it is held, 1 page in use, freed within 5 cycles of the burst's last beat | | `make test` (pin_free_order) |
| CRC networks, 64 / 8 payload bits, 144 header bits | 505 XORs depth 6 / 70 XORs depth 4 / 518 XORs depth 7 | | `make crc-tables` |
| whole design, slow corner, with the ports of the 12 units kept | 282,819 cells, 45,587 flops, 21 SRAM macros, setup slack +1.010 ns in netlist timing (0 failing endpoints, 5 of 70,304 under 1.5 ns, all in the decompressor's fetch buffer count), +0.029 ns in the layout estimate | 80 MHz, 1.5 ns slack on every endpoint | `make synth` |
| layout of the whole design as one block, slow / fast corner, after detailed routing with extracted parasitics | setup slack +2.096 / +3.952 ns (TNS 0), hold slack +0.165 / +0.095 ns, clock skew 1.80 ns, 317,974 cells and 21 macros on a core of 16.22 mm² at 56.7% utilization, 0.127 W by the flow's estimate, 0 router DRC violations, all 319,384 signal nets routed and connected, 1,061 s on four cores of a loaded machine | setup and hold slack at least 0 at both corners, no router DRC violation, every net routed | `make pnr` |
| routed netlist against the RTL: each of the 12 units of the synthesized netlist against its RTL, the top's own module (reset synchronizer, clock gates, wiring) with the units as black boxes, and the routed netlist against the synthesized one | 13 of 14 jobs proved (the routed netlist in 40 s, the decompressor in 50 s, the others in 1 to 23 s). The CAM job gave no answer in two runs (711 s with a budget of 3,600 s, 591 s alone with 9,000 s): the checker found no relation between the registers of the two sides | every job proved | `make eq` |
| routed netlist from unknown values beside an RTL copy, 8 top-level tests (RAW, LZSS windows, TS+LZSS, migration retry, cold read, Q-Channel under each policy) | 8 passed, 34 s to 314 s a test two at a time on a loaded machine, every control output equal to the RTL copy in every cycle after reset, every bus while the copy marks it valid, none unknown | | `make gls-routed` |
| synthesized netlist with the units' ports kept, from unknown values, the same 8 tests | 8 passed, 22 s to 316 s a test on a loaded machine | | `make gls` |
| line / branch coverage of the RTL, whole design (lowest unit) | 2,760 of 2,760 lines / 2,183 of 2,186 branches (cam, 99.2% of branches), over 129 tests | 90% per unit | `make coverage` |
| covergroup bins of the verification plan's cover points, the lane covergroups of the CAM and frame builder probes included | 312 of 319 hit over every test, the 7 others ruled out by the specification and listed in the plan | every bin hit or listed | `make coverage` |
| CAM longest-nearest choice with two lanes at a 16-byte window, one stream | not proved: the 1-step induction fails for want of two-lane lemmas (listed). Bounded from reset to depth 16 with no failure, 533 s, and the cover task reaches all 15 cover points, 523 s; three planted bugs fail the bounded task at steps 11 to 13 | proved | `make formal` |
| tier-table ownership, 2 entries, 4 hot pages, 4 cold blocks, with the migration unit as client | proved by k-induction (depth 2, 18 lemmas, none assumed, the read pins free), 120 s, and its cover task 46 s | | `make formal` |
| clock gates as designed against always open, outputs compared cycle by cycle, two-lane design | the four new tests (rate_sweep, closes_in_traffic, lzss_lanes, q_requeue_refused) and rate_lzss, rate_ts_input, rate_write and cam_quarter agree in every cycle, and the six tests of `make ci` agree; the other top-level tests were not run through it on this design | every cycle equal | `make gate-check` with `GATE_TESTS` naming the eight, `make gate-check-ci` |
| the same on release 1.0 | all 103 top-level tests of the release before the held-command tests agree in every cycle, and the four held-command tests agree on the fixed design | every cycle equal | `make gate-check`, the second with `GATE_TESTS` naming the four |
| random top-level tests on new seeds | not run on the two-lane design. On release 1.0, 36 runs (12 tests, 3 seeds each), 35 passed: `tiering_random` seed 243166 failed because the testbench took the next burst's fetch, started two cycles before the burst's first beat, as the one that answered it; the testbench is fixed and the seed passes. After the held-command fix, seven held-command and stop tests on 6 new seeds each and the 12 random tests on 4 (90 runs, `SEEDS=2` and seeds given by hand) all passed, and 47 of them again in Verilator. On earlier states, 400 runs (8 tests, 50 seeds each), 399 passed (a test expectation, `q_deny` seed 3273730, fixed since), and the four tests added in this release, 10 seeds each, 40 passed | | `make regress SEEDS=3`, `SEEDS=50`, `SEEDS=10` |
| main DRC deck (590 rules), whole chip, two hours | not finished: first rule NW.b still running at the limit, no result written, 15.7 GB | no violation | `make drc` |
| LVS, whole chip, two hours | not finished: device derivations at the limit, nothing compared, 7.5 GB | layout and netlist match | `make lvs` |
| main DRC deck in tiles over the whole chip (6x6 cores, 30 µm halo, 581 rules: every table but nwell and nbulay) | on the first layout, 24 of 36 tiles judged in two runs (the second on the layout rebuilt by `make pnr`, with the same cells, slacks and nets), 11.6 to 71.5 min and at most 1.7 GB each: the only violation is metal1_pin_Offgrid, 15,502 placements of 4 off-grid pin shapes inside the PDK cell `RM_IHPSG13_1P_BLDRV`; 12 tiles not run in our time | no violation | `make drc-tiles` |
| main DRC deck on the tier unit laid out whole (14,680 cells, one SRAM macro), all 590 rules | 22.8 min, 8 violations, all metal1_pin_Offgrid inside the PDK cell `RM_IHPSG13_1P_BLDRV` | no violation | `make drc LAYOUT_TOP=kz_tier PNR_TOP=kz_tier` |
| LVS of the tier unit with its SRAM macro in full / reduced to its signal pins | netlists match, every circuit including the macro and the top, 103 min and 1.3 GB on a loaded machine / netlists match in 37.2 min | match | `make lvs LAYOUT_TOP=kz_tier PNR_TOP=kz_tier` / the same with `LVS_MACROS=abstract` |
| the five SRAM macro types alone, main DRC deck | 8 off-grid pin shapes in each single-port type, the two-port clean | no violation | the kit's deck with the options of `make drc` |
| the SRAM macro types alone, LVS against the kit's CDL as the project prepares it | the four single-port types match (0.4 to 31.0 min, at most 0.8 GB); the two-port type was stopped at two hours in its compare; a planted short, open, missing resistor and changed resistor in copies of the 64x64 type each fail | match | `make lvs-macro LVS_MACRO=...` |
| density, Metal5 / TopMetal1 / TopMetal2 over the whole chip | 28.7% (fails, minimum 35%, 18 of 81 windows under 25%) / 36.2% / 36.2% | 35% / 25% / 25% | `make density-map` |
| density of the tier unit after `make fill`, Activ / Metal1 to Metal5 / GatPoly, TopMetal1 and 2 | 33.14% (fails AFil.g) / 36.6 to 45.5% / 18.7%, 35.7%, 35.8%, every other density rule of the deck passes, and the filler and metal tables find nothing new | 35% and the deck's rules | `make fill`, then `make drc DRC_DECKS=density` |
| Metal5 density over the whole first layout after `make fill` | 43.0%, no window under 25% | 35% | `make fill`, then `make density-map` |
| mutants of the table (30 rows, two CAM rows drawn again for the two-lane CAM) | 26 killed, 4 proved equivalent, none waived | at most 2 waived | `make mutants` |

Line and branch coverage per unit is given in the verification plan, section
Line and branch coverage.

## Building and testing

The test command is `make ci`. It runs these stages side by side under one
make, sharing its job slots, and fails when any stage fails:

- `make lint`: Verilator `-Wall` and slang on the shipped file list, with
  and without the checkers, and the RTL's format against Verible's output
  with `rtl/verible_format.flags`.
- `make elab`: the synthesis tool's structural checks on the whole design.
- `make crc-tables` and `make ts-bits`: the generated CRC tables are
  current, and the timestamp study holds.
- `make mutants`: the mutation table.
- `make formal`: the CAM choice proof (prove, bounded and cover tasks) and
  the tier-table ownership proof with its cover task. A failed task named
  in the known-issues list is reported and does not fail the stage.
- `make coverage`: one Verilator build of the top-level testbench and one
  of each unit testbench, with line, branch and covergroup coverage, every
  test run in it, and the report per unit. It fails below 90% in a unit,
  on a stale exclusion, on missing data or on a bin missed without its
  reason. `make test-verilator` reports twelve of these runs, started from
  a random state.
- `make gate-check-ci`: six top-level tests with the clock gates as
  designed and held open, outputs compared cycle by cycle.
- `make test`: every unit test and top-level test on fixed seeds,
  assertions on, and the idle flop-activity measurement, which runs its own
  whole-design synthesis.

A clean-clone run of `.ci/run` took about 20 minutes on eight cores that
also ran an equivalence job (1,135 s for `make ci`: 130 tests of `make
test`, 129 runs in Verilator, five proof tasks with the listed CAM prove
task failing as known). `.ci/run` installs what it needs and runs `make ci`.

Outside CI: `make cover-points` (the covergroup bins of a smaller test
set), `make gate-check` (the clock-gate check over every top-level test),
`make regress SEEDS=N` (the random top-level tests on new seeds),
`make model` (the Murphi model, Debian package rumur), `make lint-tb`
(every testbench built in Verilator), `make synth`, `make synth-units`,
`make pnr` (layout to GDS at the slow and fast corners), `make eq` (after
`make synth` and `make pnr`), `make eq-units`, `make gls` and
`make gls-routed` (gate-level tests of the synthesized and the routed
netlist), `make drc` and `make lvs` (the PDK's decks on the layout, LVS
with the SRAM macros in full or, with `LVS_MACROS=abstract`, reduced to
their pins), `make lvs-macro` (one SRAM macro type alone), `make drc-tables` (chosen tables of the main deck),
`make drc-tiles` (the main deck in tiles), `make density-map` (metal
density over the whole chip) and `make fill` (a filled copy of the GDS).
The tools and the step each one runs are listed in `tools/README.rst`.

| folder | contents |
|---|---|
| rtl/ | the design, `kz_top.f`, and bound checkers in `rtl/sva/` |
| dv/ | reference model, top-level testbench, unit tests, idle activity measurement, clock-gate check, gate-level models, tests list, known issues, coverage exclusions, mutation table, formal harnesses |
| doc/ | specification, architecture, design review, verification plan |
| syn/ | constraints, layout settings, the layout sign-off check and the DRC and LVS scripts |
| sw/ | register header |
| util/ | CRC table generator, timestamp simulation, mutation script, coverage reports |
| model/ | Murphi model of the tiering protocol |
| tools/ | bindings of the synthesis, layout, simulation and equivalence tools |

## Known issues

One line and its reason each. The verification plan gives the detail.

Missed targets and checks that did not finish:

- DRC and LVS with the PDK's KLayout decks did not finish on the whole
  chip in their two hours (`make drc`, `make lvs`, first layout of release
  1.0). DRC
  spent an hour on derivations and well connectivity and the second hour in
  its first rule, NW.b, at 15.7 GB; LVS was still deriving devices at
  7.5 GB. The decks write results only at the end, so neither gave one.
  In tiles with a 30 µm halo (`make drc-tiles`), the main deck without its
  two well tables judged 24 of the 36 tiles and found nothing but the SRAM
  driver cell's off-grid pins; the other 12 tiles, the well rules, the
  density rules and the extra rule set were not run on the whole chip.
  None of the PDK's decks ran on the layout with the held-command fix.
- The kit's SRAM macros do not match their own CDL as shipped (metal
  resistors written as `lvsres`, the macro size in the cell names, and 16
  cells cut differently in the two views), so the LVS targets prepare the
  CDL first. The preparation drops no device and joins no net, and it
  writes the bit cell's resistor width as drawn (0.2 µm), where the CDL
  gives 0.26 µm, the one real difference between the views. With it the
  four single-port types and the tier unit with its macro match; the
  two-port type was stopped at two hours in its compare, and 23 of the 28
  macro CDL files of the kit were prepared but never run. The compare pairs
  the interchangeable inner nets of the macros' fill capacitors, so a swap
  of two such nets would not be seen, and an open right at a macro pin is
  caught only by the deck's port check.
- The layout of `make pnr` fails the kit's density rules, because the flow
  never fills Activ or GatPoly and its metal fill shapes are too large for
  the gaps between routes: Metal5 28.7% over the whole chip (`make
  density-map`, minimum 35%), and on two clips Activ 30.0 and 32.8%, Metal1
  31.8 and 28.5% and, among the standard cells, Metal2 to Metal4 16 to 19%
  (`make drc DRC_DECKS=density`). `make fill` writes a filled copy with
  Activ and Metal1 to Metal5 squares. On the tier unit every density rule
  then passes except the global Activ rule AFil.g, at 33.14% against 35%,
  because no fill square fits inside a row beside the fill cells' own
  Activ. Over the whole chip only Metal5 was measured after fill (43.0%,
  every window above 25%); the other layers and the density deck were not
  run on the filled chip. The fill's effect on timing and LVS is not
  measured.
- The main DRC deck reports 8 off-grid pin shapes (metal1_pin_Offgrid, 1 nm)
  inside the PDK's SRAM driver cell `RM_IHPSG13_1P_BLDRV` wherever a
  single-port macro is placed, so `make drc` cannot pass as the macros ship.
- The extra DRC rule set ran clean on three macro types alone but was not
  run on a layout of the design.
- The CAM's equivalence job (`make eq`) gives no answer on the two-lane
  design. In two runs the checker found no relation between the registers
  of the RTL and the netlist and stopped after 711 s and 591 s, well inside
  its budgets of 3,600 and 9,000 s, and a trial copy of the job with the
  reset named ran out of its search time. The checker left without a
  partner the 174 RTL register bits that synthesis removed as unused,
  merged or constant. The one-lane CAM of release 1.0 was proved in
  2,636 s. So the
  routed netlist is tied to the RTL in every unit but the CAM, whose
  netlist is checked only by the gate-level tests.
- Netlist timing misses the 1.5 ns setup margin on 5 of 70,304 endpoints
  (`make synth`: +1.010 ns in the decompressor's fetch buffer count). The
  figure moves with small changes elsewhere: a netlist that differed only
  in the migration unit had 22 endpoints under 1.5 ns, worst +0.765 ns in
  the classifier's age epoch, and release 1.0 had 17. A
  registered compare and a packer per context set were tried on release
  1.0 and made it worse. The layout meets timing with +2.096 ns after
  routing. The CAM's decision loop was synthesized alone first (`make
  synth-unit-cam`) with +4.842 ns.
- The layout's hold slack at the fast corner is +0.095 ns, from a CAM
  history register into its SRAM, below the 0.2 ns the flow's hold repair
  aims for, though at least 0 as required.

Limits of the checks:

- The layout's power figure uses the flow's default switching activity,
  because no activity file from the tests is read by the flow.
- Verilator puts no point on continuous assignments, so the 1,305 `assign`
  statements of `rtl/` (counted by grep) are in neither coverage figure.
- The tier-table ownership proof runs at 2 entries and frames of at most 2
  pages, with the write-burst engine as a model of its contract. The ring's
  wrap and the allocation list's relink were not shown reachable at that
  size, and a COLD frame's hold on its cold blocks is checked in simulation
  only.
- Order, no loss and no duplication in the free lists, the hot queue and the
  read port's AR queue, and the answer to every Q-Channel request, are
  checked by assertions in simulation only, because no proof was written
  for them.
- `make eq` compares clock gates as library cells and SRAM macros at their
  pins, so glitches and the macros' insides are outside it.
- The routed gate-level runs see a fault inside the netlist only where it
  reaches an output, because the flat netlist has no unit ports for the
  frame monitor.
- A wake term deleted from the cold fetch's idle output is not seen by the
  clock-gate check in `cold_read` or `tiering_random`, and the LZSS busy
  flag's completeness rests on reasoning.
- The ownership checker sees only the first and last page of each chain,
  and its check that migration frees no page ending a live chain has not
  been shown to fire.
- The testbench enforces no limit on the read bursts the slave takes
  ahead, and the model does not check that pages not yet sent are skipped
  after `RETRY_LIMIT`.
- Verilator applies two nonblocking writes made by one process in one time
  step in source order, so a write that runs after a later-placed one is
  lost. Every unit and top-level testbench was searched for the pattern by
  script and each place it listed was read, but a write through another
  name would be missed.
- The Murphi model has one stream, because two streams did not finish in
  the five minutes of `make model`. The second model, of the tier-table
  port cycle by cycle, is not written.
- `reset_random` is planned and not written, because reset in mid-traffic is
  covered by `reset_traffic`, `reset_mid_frames`, `reset_migration` and
  `q_reset` so far.
- Two cover points (a record waiting for pages, an eviction held by a read
  pin) are not built, because the ports do not show them.
- In the first stopped cycle after an accept the register block and ingest
  clocks still run, and the hot tier is left out of the quiescence check on
  reasoning alone, because it serves only units that are checked.
- `q_bursts_count` holds an accept only to after the last write response
  and before the time-out.
- Four RTL files pass the requirements' guide of about 600 lines of logic
  (non-blank, non-comment lines: `kz_top` 813, mostly wiring, `kz_migrate`
  722, `kz_ingest_class` 703, `kz_decomp` 629), and 60 lines are longer than
  100 columns, which the formatter does not wrap. They were left because
  splitting them would change the signed-off design.
- The flow's GDS merge lays the same-named cells of different SRAM macros
  on top of each other (four copies of `RM_IHPSG13_1P_BLDRV`). Their shapes
  are identical in this PDK, so nothing changes, but a PDK whose macro files
  disagreed would corrupt those cells without a warning.
- Some tests read internal signals (the CAM's bank enables, the
  decompressor, the register block, the link counters).
- The two-lane CAM choice proof is not proved: its induction step fails
  because the lemmas that tie the two-lane CAM's state to the harness are
  not written, so only its bounded task (depth 16) and cover task pass
  (`make formal`, kz_cam_prove listed in `dv/known_issues.list`).
- A cold read burst whose RLAST never comes stalls the cold fetch until
  reset. That is a protocol fault of the slave, and no test sends one.
- The frame builder takes a CLOSE that follows the previous one by fewer
  than five beats only after the close path has finished (1 cycle in
  130,175 in the frame_build unit test's 64-stream RAW phase in Verilator),
  which a 4-byte record between two limit closes can cause.
- q_apb_stopped no longer checks that a frame committed while a held
  MIGRATE_ALL's queue is still non-empty is migrated by it, because the
  close path's timing decides whether the commit comes first. No test sets
  up that order on purpose.
- The frame_build, cold_fetch and migrate unit testbenches form tier-table
  indices with the design's own package function, so an error in it would
  be shared. The ingest testbench has its own.
- No port of the ingest unit tells a tier SWAP event from a FAULT event,
  so the ingest testbench checks only the kinds it sends itself, and the
  kinds the table sends are checked by the tier testbench.
- The FIFO mode that takes a word in the cycle one leaves is used by the
  register unit's held commands alone and is tested only there.
- The elaboration check reports race warnings on the gated clocks and the
  command queue, because it takes the clock gate as a black box.

Behaviour a user should know:

- LZSS input with a stream switch at every record waits at each switch for
  the next stream's window to load (19 to 23 cycles), so at the 512-byte
  window it holds 1.9 B/cycle at 80-byte records (1.950) but not at 32
  bytes (1.516), and at 16-byte records it runs at 0.624 B/cycle, below
  release 1.0's 0.804 (`make test`, rate_sweep). No target is set below
  80 bytes.
- The frame builder reloads a stream's context in one RAM cycle, so LZSS
  records of one or two tokens with a stream switch at every record run at
  about 0.6 beats a cycle in its unit test.
- RAW input with a stream switch at every 8 or 16-byte record runs at 1.574
  and 1.750 B/cycle, below the 1.943 of 4-byte records (`make test`,
  rate_sweep). The cause was not analysed.
- Records of odd length n leave the ingest unit in ceil(n / 2) beats, so
  1.9 B/cycle holds for odd records from 21 bytes, and records of 4 bytes
  leave up to two idle beat cycles at each frame opened after a limit
  close.

- TS+LZSS input with a stream switch at every 8-byte record runs at 0.664
  B/cycle on sensor-like records and 0.353 on random ones, against 1.990
  and 1.670 on one stream (`make test`, rate_ts_input), because the CAM
  loads up to 512 bytes of the next stream's history at each switch. No
  target is set for it.
- The 1.5 bits per timestamp hold when 5% of the samples are jittered, as
  the tests make them. More than 6.25% jittered samples in a frame cannot
  stay under 1.5, because each costs at least a 9-bit code.
- A prefetch keeps one read burst outstanding, so it stays ahead of decode
  only below about 170 cycles of read latency (by arithmetic), and a
  prefetch stopped by a demand miss is not retried.
- A close the classifier does not announce costs the frame builder 2 to 3
  stall cycles, and an LZSS close up to 2 more.
