# Henna-FIB

Henna-FIB is a hitless IPv4 and IPv6 longest-prefix-match engine in
SystemVerilog. It accepts one lookup per clock and returns each result exactly
32 cycles later, never stalling, while route commands arriving over AXI4 are
applied in the memory bank cycles that lookups leave free. It targets 600 MHz
in ASAP7.

```
 lookup ─► front end ─► L16 ─► L24 ─► L32 ─► L40 ─► L48 ─► L56 ─► L64 ─► resolver ─► ECMP ─► result
                         │      │      │      │      │      │      │        │            │
                   ┌─────┴──────┴──────┴──────┴──────┴──────┴──────┴────────┴────────────┴─────┐
                   │   banked arrays (8 banks each), one scheduler per array, lookups first    │
                   └─────▲────────────────────────▲─────────────────────────▲──────────────────┘
                         │ level write queues      │ planner reads           │ scrub, cleaning
 AXI4 window ─► command FIFO ─► planner ◄─► chunk allocators ─► sequencer ─► completion FIFO ─► AXI4-Lite, irq
```

## Status

This revision is release 1.0 with the first feature of the later work added,
per-table occupancy and churn telemetry, measured on 2026-12-22. The release
of the reset is timed in the netlist timing and in every unit layout, and
every port has a drive and a load. Every release condition of release 1.0 but
the long list was measured again on this RTL, as the table below shows, and
holds. No data corruption or hang is known.

| Condition | Measured by | Result |
|---|---|---|
| Every test passes and every target figure is met | `make test` (inside `.ci/run`), `make sweep`, the long list | passed. The long list was run on the RTL before the reset branches and the allocator's registered read select, and not on this RTL. |
| 600 MHz at full size, setup, hold, recovery and removal | `make synth` | met: worst setup +62.1 ps, hold +17.2 ps, recovery +721.0 ps, removal +141.7 ps, every one of the 24 path groups met |
| Layout unit by unit, routed, setup, hold, recovery and removal at both corners, routed netlist equal to the RTL | `make pnr` | every one of the 34 units passes, each laid out on this RTL and constraints |
| Synthesized netlist in the simulator | `make gls` | passed |
| Lint, elaboration, tests, coverage, proofs and mutants | `.ci/run` on a clean clone with an empty home folder | passed |

The limitations below are not release conditions. Each is listed with its
reason in `dv/known_issues.list`.

- Some properties are proved only to a bound. The three block invariants are
  split into unit proofs without a depth bound, but some of the planner
  contracts that those proofs take as given are checked by bounded runs: the
  write discipline that a chunk handed out is not linked, `p_live`,
  `p_reclaim_unlinked` and the last level's pivot rule to depth 21 (planner
  write) and 20 (steady write), `p_start` to depth 40 on the plan and 14 on
  the whole planner, and the part of `p_reclaim` that a reclaimed chunk is
  one handed out and not returned to depth 14 (`formal.ag_discipline`,
  `formal.ag_open`). The sequencer's progress bound is proved to depth 68,
  the block harness runs to depth 16 and 20 (`feature.formal_bounds`), and
  the push engine's `p_push_wake` is proved at two levels and checked at
  three only by its testbench. The bounded runs are in `make formal-deep`.
- The whole reduced block is laid out by `make pnr-block` only as a probe of
  the wiring between units. Its last run, on an RTL before release 1.0,
  reached global routing, and its findings
  (planner to level-16 array wires, the level-16 read multiplexer, the
  clock-tree latency at the ports) are notes for the floorplan of the block
  (`pnr.block` and the rows after it). Laid out unit by unit, the block times
  the reset's top-level segments only without wires (`pnr.reset_branches`).
- The specification expects a /0 change with one level-16 bank hammered to
  take about 262,000 cycles and sets no limit for it
  (`sweep.hammered_default`).
- The error log sees no writes of the free lists and metadata arrays, so a
  repeated upset of such a word can go unlogged (`errlog.unwatched_words`,
  `errlog.holder_pair`), and an upset that lands on a word the sweep has
  just reported is left to the scrubber's walk (`sweep.quiet_reread`).
- The telemetry's 32-bit wraps and the saturation of its latency maximum
  are out of reach of the top-level tests and are checked by its unit test,
  and three of its figures are checked against bounds rather than exact
  values (`tel.top_wrap`, `tel.bounded_checks`).
- A double-bit error in a live word stays until the tables are reloaded
  (see Limitations below).

## Features

- Four route tables, each IPv4 (/0 to /32) or IPv6 (/0 to /64), in a
  split-level array: a direct level-16 table and pools of 256-entry chunks
  at levels 24 to 64, with chunk headers that carry inherited routes.
- 32,768 next hops (forward, ECMP, drop, punt) and 4,096 ECMP groups of 16 to
  1,024 buckets over a 262,144-bucket pool, selected by multiply-shift of a
  16-bit flow hash.
- Copy-on-write route changes, per-level write queues ordered by command
  sequence numbers, deferred chunk reclamation, in-order completions.
- AXI4 64-bit command window with a 512-entry command FIFO, AXI4-Lite
  registers, a 256-entry completion FIFO and an interrupt.
- SECDED on every memory, a scrubber and an error log.
- Per-table telemetry: route count, chunks held at each level, adds,
  deletes, modifies and failures, entry-word and header writes, the longest
  update latency and route changes per churn interval, with block-wide
  command, next-hop and ECMP write counts and each pool's free, awaiting,
  retired and low-water figures, all copied at one instant by a snapshot
  register.

The specification of the ports and registers is `doc/interface.rst`, the
microarchitecture `doc/architecture.rst`, and the review of the plan
`doc/design_review.rst`. The software register header is
`include/hf_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, the package `hf_pkg.sv`, file list `hf.f` |
| `dv/` | testbench, tests, unit tests, memory models, known issues |
| `doc/` | specification, architecture, design review, test plan |
| `include/` | register header |
| `syn/` | timing constraints, netlist timing script |
| `pnr/` | layout config, report check |
| `model/` | ordering protocol models |
| `tools/` | tool commands and their versions (see `tools/README.rst`) |

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make ci
```

which runs six steps side by side, one job slot per core: `make lint` (the
formatter's check, Verilator and slang on the full, reduced and formal
configurations), `make elab` (the synthesis front end checks the full and
formal configurations for latches, loops, undriven and multiply driven nets,
and reads past the end of an array), `make test-sim` (every unit, top-level
and random-start test in the simulator), `make coverage` (every unit,
top-level and random-start test in Verilator on the reduced configuration,
with line and branch coverage of the RTL and the test plan's cover points, 90%
of lines and branches and every reachable cover point bin required), `make
formal` (proofs of the write queue, sequencer with ordering rule 7, reclaim
wait and allocator, the unit proofs that the three block invariants are split
into, and the contracts of the bank scheduler, banked RAM, completion FIFO and
free map that those proofs take as given, and the read rule of the split
counters) and `make mutants` (40 deliberate one-line faults, each applied to a
copy of the RTL and run against its test, or proved equivalent). `make test`
is `make test-sim` plus the random-start runs in Verilator.

Outside CI, `make formal-deep` runs the longer proofs (the sequencer's
k-induction and the bounded runs of the block harness among them), `make
model` runs the ordering models (it needs the `rumur` package), `make synth`
synthesizes the full-size design flat and times the written netlist at the
slow corner (it fails on a negative setup, hold, recovery or removal slack),
`make synth-units` reports cells and registers per unit, `make pnr` lays out
the reduced configuration unit by unit and checks each routed unit for
equivalence with its RTL (`make eqcheck`), `make pnr-block` lays out the whole
reduced block stage by stage (it needs more than 10 GB), `make gls` runs the
synthesized netlist of the reduced configuration in the simulator, and
`python3 dv/run_tests.py --list dv/tests/tests_long.list` runs the long tests
(add `--sim verilator` to run them in Verilator). The seed sweep,

```
nice -n 10 make sweep
```

runs each random and hammer test of `dv/tests/sweep.list` on ten further
seeds in Verilator and three in the simulator, three runs at a time
(`SWEEP_JOBS`), and lists every run with its time. One test runs on further
seeds with `--only NAME --seeds N`, for example
`python3 dv/run_tests.py --only random_write_train --seeds 3 --sim verilator`.
The runner takes the simulator's commands from the environment, which make
sets from `tools/tools.mk`. The tools behind each step and their versions are
listed in `tools/README.rst`.

## Measured results

Figures are given only where a make target or the long-list runner measured
them. Every figure below was measured on this RTL, except the long-list rows
and the whole-block layout, whose RTL is named where they appear. The
targets are those of the specification (interface specification, section on
timing budgets). The lookup-rate figures use uniformly random lookups at one
per clock, and the modify rates also the specification's minimum idle
pattern. Simulator figures are from the regression simulator, and a figure
from Verilator names it.

`make ci` (lint, elab, test-sim, coverage, formal and mutants) passed on a
clean clone of this RTL with an empty home folder in 20 min 58 s on
eight cores (`.ci/run`), beside the seed sweep. Its steps took 151 s
(lint), 5 s (elab), 1,036 s (test-sim), 1,245 s (coverage), 329 s (formal)
and 793 s (mutants) side by side.

The long-list rows were measured on the RTL before the reset branches and the
allocator's registered read select, and not on this RTL.

| Figure | Target | Measured | By |
|---|---|---|---|
| Lookup latency | exactly 32 cycles | 32 in every test | `make test` |
| /24 insert with a new level-24 chunk | 400 cycles | 49 cycles | `make test` (`meas_insert24`) |
| The same, one bank of every level hammered | 1,200 cycles | 500 cycles | `make test` (`meas_insert24_hammer`) |
| The same, one level-16 and one level-24 bank hammered, with level-16 and level-24 reads of seven later commands offered just before each idle slot | 1,200 cycles | 503 cycles | `make test` (`hammer_insert24_reads_before_slot`) |
| The same, level-16 bank hammered, with a later /1 change whose range read covers 1,024 rows of that bank | 1,200 cycles | 512 cycles | `make test` (`hammer_insert24_behind_range`) |
| Single-word /16 modify in a hammered level-16 bank, with reads of seven later commands offered just before each idle slot | 784 cycles (400, and one idle period for each of its three accesses in the hammered bank) | 378 cycles | `make test` (`hammer_modify16_reads_before_slot`) |
| Error report of a level-16 word read by the sweep, header arrays hammered | 64 cycles from the read | 8 cycles | `make test` (`sweep_report_bound`) |
| /0 change with inheriting chunks, reduced pools | 20,000 cycles | 2,417 cycles | `make test` (`meas_default_change`) |
| The same, full-size pools (8,176 inheriting level-24 chunks with level-32 children) | 20,000 cycles | 9,063 cycles | long list in the simulator (`meas_default_change.full`) |
| /8 change with inheriting level-24 and level-32 chunks, reduced pools | 20,000 cycles | 640 cycles | `make test` (`meas_change8`) |
| The same, full-size pools (256 level-24 and 3,584 level-32 chunks) | 20,000 cycles | 5,250 cycles | long list in the simulator (`meas_change8.full`) |
| /1 change with 64 inheriting level-24 chunks, and a /8 change in the same run, reduced pools (no target for /1 to /15; the specification gives an expected time) | none; expected 32,077 and 730 cycles | 29,057 and 639 cycles | `make test` (`meas_change_short`) |
| The same at full size, 1,024 inheriting chunks under the /1 | none; expected 33,997 and 7,418 cycles | 32,084 and 5,281 cycles (known issues, `range.short_prefix_time`) | long list in the simulator (`meas_change_short.full`) |
| /0 change with one level-16 bank hammered (no target; the specification gives the expected time under Progress under hammering) | none; about 262,000 cycles | passes within the testbench's hammered budget (known issues, `sweep.hammered_default`) | `make test` (`sweep_hammered_scrub`) |
| Single-entry modify, IPv4 /24 and /32 | 16 cycles each | 8.35 and 8.54 cycles | `make test` (`meas_modify_rate_short`, `meas_modify_rate32_short`) |
| Single-entry modify, IPv6 /48 (IPv4 lookups, IPv6 lookups, key order) | 16 cycles each | 9.28, 9.39, 11.57 cycles | `make test` (`meas_modify_rate_v6_short`, `meas_modify_rate48_short`, `meas_modify_rate_v6_sorted`) |
| Single-entry modify, IPv6 /64 (IPv6 lookups, IPv4 lookups) | 16 cycles each | 11.43, 11.28 cycles | `make test` (`meas_modify_rate64_short`, `meas_modify_rate_v6_64_short`) |
| 100,000 single-entry modifies, IPv4 /24, /32, IPv6 /48 (IPv6 and IPv4 lookups), /64 | 16 cycles each | 8.36, 8.39, 9.22 and 9.23, 11.24 cycles | long list in Verilator (`meas_modify_rate`, `meas_modify_rate32`, `meas_modify_rate48`, `meas_modify_rate_v6`, `meas_modify_rate64`) |
| Longest update latency of 5,000 and 100,000 single-entry modifies (LATENCY_MAX), against the bounds the testbench measures at the ports | within the bounds | 80 and 95 cycles, within both bounds | `make test` (`tel_latency_modify_short`), long list in the simulator (`tel_latency_modify`) |
| Seed sweep of the random and hammer tests (ten further seeds in Verilator, three in the simulator) | every run passes | every run passes: 160 of 160 in Verilator (ten seeds each of 16 tests, the longest 447 s beside `.ci/run`) and 48 of 48 in the simulator (the longest 288 s) | the two runs of `make sweep`, side by side, three and two runs at a time |
| Full-size synthesis, netlist timed at the slow corner | worst setup, hold, recovery and removal slack of 0 or more at 1,667 ps | met: 702,929 cells (150,064 registers), worst setup +62.1 ps (`sched_entry`), hold +17.2 ps, recovery +721.0 ps (the delay limit into the synchronizer; +1,159.3 ps at the branches' clear pins), removal +141.7 ps over 124,016 set and clear pins, with the reset trees that the timing script builds (table below; known issues, `timing.reset_tree_estimate`) | `make synth` |
| Mutants | every one caught or proved equivalent, at most 2 waived | 40 in the table (eight of them on the telemetry's lines): 33 caught, 5 proved equivalent, 2 waived with their reasons (m28, m36) | `make mutants` |
| Formal proofs | every property proved | `make formal` passes in 329 s inside `make ci`, the split counter's read rule among its proofs (`hf_event_counter`, wrapping and saturating); `make formal-deep` passes as a whole, every one of its 27 runs, in 2,192 s with two jobs beside other long runs, among them the progress head proof (354 s, known issues `formal.progress_head_time`), the sequencer k-induction (341 s), the plan part's runs (454 to 573 s), the block runs of depth 16 and 20, and the split and push engine proofs at three levels, whose covers `c_return` and `c_op` are reached, so `p_return`, `p_return_unlinked` and `p_push_op` hold with returns and header ops taking place; `p_push_wake` is proved at two levels only; the three block invariants are split into unit proofs, some of whose planner contracts are bounded (known issues `formal.ag_discipline`, `formal.ag_open`) | `make formal`, `make formal-deep` |
| Ordering models | every run passes and every one-rule variant fails, each within 5 minutes | message model 2,511,964 states in 71 s; pipeline model (3 of 8 commands, 2 of 6 walks) 548,352 states in 112 s; read latency 4: safety 1,348,150 states in 74 s, liveness without scrub reads 702,146 states in 105 s; 4 commands with 3 walks, safety without copies or scrub reads, 1,922,320 states in 136 s; every variant and planted fault fails as expected (known issues, `model.pipe_in_flight`, `model.pipe_slots`) | `make model` |
| Line and branch coverage of the RTL | 90% each | 99.1% of lines (4,297 of 4,335) and 94.4% of branches (23,840 of 25,262) over 123 Verilator runs in the reduced configuration; test plan cover point bins 100% (647 of 647, the telemetry's among them) | `make coverage` |
| Synthesized netlist in the simulator | the smoke test passes and every control output is known after reset from an unknown state | both pass on the reduced netlist (698,524 cells) | `make gls` |

The cells and registers of each unit of the full-size design, from a
synthesis run that keeps module borders (`make synth-units`, 701,654 cells
and 150,087 registers in all), are given below. A row includes its
submodules. The 16 arrays dominate because each is split into eight banks
with a lookup port and an update port, and every bank of 4,096 bits or less
is built from flops with its read multiplexers. The six chunk allocators come
next, for their list logic, metadata ports and free maps. The free maps stay
in flops, for the reasons given in the architecture (Chunk allocator), with
one registered write port and one read port each.

| Unit | Instances | Cells | Registers |
|---|---|---|---|
| Arrays `hf_array` (banked RAMs 176,159 cells and schedulers 34,363 among them) | 16 | 227,531 | 43,250 |
| Chunk allocators `hf_chunk_alloc` (metadata ports 46,510 cells and the reclaim waits among them) | 6 | 150,516 | 33,143 |
| Write queues `hf_write_queue` | 8 | 122,760 | 32,564 |
| Planner `hf_planner` (push engine 42,011 and front 34,423 cells among them) | 1 | 106,952 | 25,292 |
| Scrubber `hf_scrubber` | 1 | 28,646 | 4,172 |
| Telemetry `hf_telemetry` | 1 | 16,051 | 4,551 |
| Level stages `hf_level_stage` | 7 | 9,633 | 2,319 |
| Registers `hf_csr` (completion FIFO and error log among them) | 1 | 7,030 | 1,355 |
| Sequencer `hf_sequencer` | 1 | 6,581 | 1,622 |
| Reclaim waits `hf_reclaim_wait`, inside the allocators | 6 | 5,372 | 1,350 |
| Command window `hf_cmd_axi` (command FIFO among them) | 1 | 4,973 | 898 |
| ECMP `hf_ecmp` | 1 | 1,851 | 494 |
| Resolver `hf_resolver` | 1 | 619 | 187 |
| Root headers `hf_root_hdr` | 1 | 201 | 93 |
| Reset synchronizer `hf_rst_sync` (47 branch registers) | 1 | 97 | 48 |
| Lookup front end `hf_lookup_fe` | 1 | 107 | 99 |

The full-size netlist is timed by `make synth`, which prints the worst setup
slack and the failing endpoints of each path group, one group per update
unit and one for the lookup pipeline, named by the unit of the capturing
register. The design is synthesized flat so that synthesis can optimize
paths that cross unit borders, such as the header schedulers' candidates into
the sequencer's pop counts. The `make synth-units` netlist gives only the
counts above and is not timed.

Synthesis charges each further reader of a net the wire that the netlist
timing's load model gives it (`tools/README.rst`). Because synthesis sizes
the whole netlist anew, the slack of a path group can move when other parts
of the RTL change. `make synth` on this RTL gives the groups below (702,929
cells, 150,064 registers), every one met.

Synthesis leaves the nets of the register set and clear pins unbuffered, so
the timing script first builds on each a balanced tree of BUFx4 at the
constraints' fan-out limit of 24, as layout's repair does (49 nets, 2,702
buffers), and then times recovery and removal at all 124,016 set and clear
pins (recovery +1,159.3 ps at the branches' clear pins, removal +141.7 ps).
Only removal from `rst_ni` into the synchronizer's own registers is untimed,
and a delay limit of half a period replaces recovery there (+721.0 ps in the
`reset_sync` group). Every output carries 4.0 fF, and its paths form the
`outputs` group.

| Path group | Worst setup slack (ps) | Failing endpoints |
|---|---|---|
| `sched_entry` | 62.1 | 0 |
| `telemetry` | 66.5 | 0 |
| `allocators` | 69.8 | 0 |
| `push_engine` | 79.8 | 0 |
| `registers` | 95.4 | 0 |
| `sequencer` | 100.2 | 0 |
| `sched_header` | 101.8 | 0 |
| `arrays` | 104.0 | 0 |
| `planner_split` | 121.0 | 0 |
| `planner_plan` | 126.5 | 0 |
| `write_queues` | 133.9 | 0 |
| `lookup` | 136.4 | 0 |
| `errlog` | 157.6 | 0 |
| `planner_port` | 169.9 | 0 |
| `cmd_window` | 179.1 | 0 |
| `planner_front` | 181.5 | 0 |
| `cpl_fifo` | 239.1 | 0 |
| `scrubber` | 241.9 | 0 |
| `planner_meta` | 297.4 | 0 |
| `sched_group` | 311.2 | 0 |
| `sched_bucket` | 318.6 | 0 |
| `sched_nexthop` | 358.2 | 0 |
| `outputs` | 559.1 | 0 |
| `reset_sync` | 721.0 | 0 |

### Layout

The reduced configuration synthesizes to 698,524 cells (`make gls`). `make
pnr` lays it out unit by unit, each unit synthesized on its own from one
config (`pnr/config.mk`, with the parameters of each laid-out unit in
`pnr/units.mk`) and the block's constraints. The planner is laid out as its
front, walk, read port, back, plan, end, emitter, split and metadata parts,
and the push engine both as a whole and as one level. Every port of a unit has
the block's input or output delay, every input but the clock is driven by a
BUFx2 and every output carries 4.0 fF. A unit's `rst_ni` is a branch of the
synchronized reset and is timed like any other input, so recovery and removal
are timed at every set and clear pin. Each unit below had every net routed and
no router DRC violation, met setup, hold, recovery and removal at both
corners, and had its routed netlist proved equal to its RTL by `make eqcheck`,
whose reference had no unknown value left. Cells are those of the unit's
synthesis, and slacks those of the final report at 1,667 ps, measured by `make
pnr-UNIT`. Every unit was laid out on this RTL and these constraints, and the
report check fails a layout that leaves recovery or removal untimed.

| Unit | Cells | Slow corner setup / hold / recovery / removal (ps) | Fast corner setup / hold / recovery / removal (ps) |
|---|---|---|---|
| `hf_array`, level-56 entries (8 macros) | 5,023 | 42.4 / 46.7 / 668.8 / 107.8 | 340.5 / 19.5 / 837.4 / 100.4 |
| `hf_bank_sched`, level-16 entries | 2,934 | 105.9 / 37.2 / 789.0 / 60.9 | 327.7 / 6.7 / 897.6 / 76.4 |
| `hf_write_queue` | 18,039 | 46.9 / 31.3 / 947.1 / 56.6 | 302.9 / 24.5 / 969.0 / 74.4 |
| `hf_sequencer` | 8,135 | 92.7 / 28.8 / 764.5 / 35.3 | 323.6 / 25.4 / 890.5 / 61.9 |
| `hf_ecmp` | 2,082 | 319.1 / 12.0 / 883.8 / 44.9 | 488.9 / 5.2 / 939.2 / 68.9 |
| `hf_lookup_fe` | 376 | 898.3 / 7.6 / 995.9 / 38.7 | 941.0 / 7.6 / 990.4 / 69.8 |
| `hf_resolver` | 597 | 250.4 / 9.9 / 976.3 / 59.2 | 435.0 / 5.2 / 981.8 / 78.3 |
| `hf_level_stage`, level 16 | 2,092 | 213.8 / 14.5 / 769.2 / 40.3 | 484.7 / 5.8 / 886.9 / 66.3 |
| `hf_level_stage`, level 24 | 2,119 | 205.4 / 17.4 / 755.5 / 75.5 | 470.8 / 2.2 / 884.7 / 82.1 |
| `hf_level_stage`, level 32 | 2,208 | 203.8 / 17.8 / 870.5 / 48.6 | 471.1 / 5.2 / 935.3 / 68.9 |
| `hf_level_stage`, level 40 | 2,145 | 194.0 / 17.9 / 726.5 / 41.3 | 461.8 / 6.0 / 865.2 / 64.4 |
| `hf_level_stage`, level 48 | 2,101 | 204.8 / 15.6 / 814.2 / 38.9 | 465.0 / 6.8 / 911.2 / 62.1 |
| `hf_level_stage`, level 56 | 2,114 | 191.6 / 18.2 / 852.6 / 74.3 | 463.8 / 5.1 / 925.9 / 82.7 |
| `hf_level_stage`, level 64 | 2,138 | 186.0 / 16.2 / 772.5 / 101.4 | 463.7 / 7.3 / 890.6 / 94.2 |
| `hf_chunk_alloc`, level 24 | 13,399 | 169.8 / 52.0 / 505.7 / 141.2 | 603.9 / 18.9 / 766.1 / 112.1 |
| `hf_reclaim_wait`, level 24 | 903 | 459.3 / 45.6 / 959.9 / 67.7 | 732.4 / 11.1 / 974.4 / 81.0 |
| `hf_scrubber` | 29,810 | 297.3 / 33.6 / 642.1 / 64.0 | 656.6 / 26.4 / 826.1 / 71.0 |
| `hf_errlog` | 2,218 | 388.9 / 63.5 / 975.5 / 63.5 | 465.3 / 21.2 / 982.2 / 78.6 |
| `hf_csr` (two single-port RAM macros) | 6,086 | 420.8 / 18.8 / 745.5 / 64.8 | 497.1 / 12.9 / 884.1 / 62.2 |
| `hf_telemetry` | 18,419 | 62.7 / 39.5 / 462.6 / 68.9 | 299.7 / 24.8 / 747.6 / 77.3 |
| `hf_cpl_fifo` (two single-port RAM macros) | 2,216 | 301.4 / 61.5 / 806.7 / 67.9 | 672.2 / 9.6 / 902.6 / 78.1 |
| `hf_cmd_axi` | 6,145 | 115.6 / 56.1 / 714.2 / 140.4 | 626.5 / 20.8 / 861.0 / 101.6 |
| `hf_cmd_fifo` | 5,073 | 171.0 / 41.5 / 688.5 / 74.7 | 651.3 / 22.9 / 862.1 / 61.0 |
| `hf_planner_front` | 43,076 | 21.1 / 36.7 / 361.1 / 62.8 | 279.0 / 24.3 / 703.9 / 73.5 |
| `hf_planner_walk` | 3,903 | 90.9 / 41.2 / 868.4 / 41.8 | 314.4 / 13.8 / 940.5 / 58.9 |
| `hf_planner_port` | 5,615 | 391.0 / 39.6 / 927.6 / 85.1 | 466.3 / 9.0 / 967.8 / 78.2 |
| `hf_planner_back` | 1,175 | 100.9 / 40.0 / 957.3 / 64.1 | 332.8 / 10.3 / 975.2 / 78.7 |
| `hf_planner_plan` | 8,403 | 74.7 / 26.4 / 675.4 / 41.1 | 312.9 / 26.2 / 836.2 / 66.4 |
| `hf_planner_end` | 541 | 423.1 / 32.5 / 973.8 / 48.0 | 483.9 / 7.5 / 980.4 / 74.5 |
| `hf_planner_emit` | 1,074 | 148.4 / 32.6 / 937.3 / 86.6 | 350.8 / 7.3 / 964.3 / 87.4 |
| `hf_planner_split` | 3,467 | 40.0 / 33.1 / 938.6 / 88.5 | 293.5 / 10.3 / 965.2 / 89.5 |
| `hf_planner_meta` | 7,026 | 106.7 / 44.2 / 495.6 / 79.5 | 303.4 / 21.5 / 759.7 / 82.7 |
| `hf_push_level`, level 24 | 6,766 | 400.9 / 22.3 / 739.7 / 24.8 | 530.6 / 16.1 / 876.7 / 58.1 |
| `hf_push`, the whole push engine | 43,496 | 235.1 / 22.6 / 440.8 / 106.2 | 387.2 / 12.1 / 736.7 / 95.2 |

The whole reduced block is laid out by `make pnr-block`, one flow stage per
make call on the block's netlist as written, with the same config and
constraints, NUM_CORES set from `nproc`, and timing repair left out after the
clock tree and global routing to save memory. It was last run on an RTL before
release 1.0 (679,489 cells and 262 RAM macros), and both attempts were stopped
by the kernel for want of memory while other jobs held 12 to 13 GB of the
machine's 24 GiB, the first in the timing repair after the clock tree and the
second in detailed routing, so the block has no finished layout (known issues,
`pnr.block`). The stages of the second attempt, which kept the first one's
placement, are given below with their wall-clock time and peak memory (`make
pnr-block`, re-read by `make pnr-block-report`).

| Stage | Wall clock | Peak memory |
|---|---|---|
| netlist load | 20 s | 1,169 MB |
| floorplan | 162 s | 4,263 MB |
| placement | 1,019 s | 8,659 MB |
| clock tree (no repair) | 217 s | 5,054 MB |
| global route | 174 s | 9,862 MB |
| detailed route | stopped after 562 s (445 violations after its first pass) | 10,384 MB |
| final | not reached | not reached |

The worst slacks of the block after the clock tree and after global routing,
the last stage that finished, are given below. They come from the wires
between units and from the clock tree's latency at the ports, which the unit
layouts do not show. After global routing 11,126 setup and 1,493 hold
endpoints fail, and the router's DRC count and routed nets are not known
because detailed routing did not finish.

| Corner | After clock tree, setup / hold (ps) | After global route, setup / hold (ps) |
|---|---|---|
| Slow (WC) | -4,863.7 / -1,427.1 | -2,811.2 / -1,587.9 |
| Fast (BC) | -3,796.9 / -876.5 | -1,065.4 / -1,000.6 |

The completion FIFO sits on two single-port RAM macros split by address
parity, with its read data registered before the decoder, because
register-file macros leave router DRC violations at their pins. The level-56
array places its eight macros, which shows the RAM wrapper working with the
ASAP7 macros. `make gls` runs the test `smoke` and a reset from an unknown
state on the synthesized netlist of the whole reduced configuration. The
netlist run leaves out the top-level assertions, which name RTL signals inside
the block, and relies on the scoreboard.

Tests that fail, targets missed and features not yet built are listed, each
with its reason, in `dv/known_issues.list`.

## Limitations

- A double-bit error in a live word stays until the block is reset and its
  tables are reloaded. The word's data cannot be recovered, and the command
  set has no raw write that could replace it. Until then every lookup that
  uses the word returns ERROR and every command whose path or range contains
  it fails with ECC_ERROR. The error log names the word, so software can tell
  which prefixes are affected. A double-bit error in a word of a free chunk is
  rewritten by the scrubber (interface specification, section on error
  handling).
