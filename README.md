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
per-table occupancy and churn telemetry, measured on 2026-12-22. It is not
named a new release, because `make synth` on the final RTL misses 600 MHz by
19.6 ps on five endpoints of the write queues, on a path whose RTL the
telemetry did not change (known issues, `timing.full_setup`). Every other
release condition of release 1.0 was measured again on the final RTL and
holds, as the table below shows, and no data corruption or hang is known.

| Condition | Measured by | Result |
|---|---|---|
| Every test passes and every target figure is met | `make test` (inside `.ci/run`), the long list, `make sweep` | passed (figures under Measured results) |
| 600 MHz at full size | `make synth` | missed: worst setup slack -19.6 ps on 5 endpoints of the write queues, every other one of the 24 path groups at +53.9 ps or more |
| Layout unit by unit, routed at both corners, routed netlist equal to the RTL | `make pnr` | every one of the 34 units passes, the units that the telemetry changed laid out again |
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
  the wiring between units. It reached global routing, and its findings
  (planner to level-16 array wires, the level-16 read multiplexer, the
  clock-tree latency at the ports and one reset synchronizer for 35,000
  registers) are notes for the floorplan of the block (`pnr.block` and the
  rows after it).
- A /0 change with one level-16 bank hammered takes about 262,000 cycles, for
  which the specification sets no limit (`sweep.hammered_default`).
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
with line and branch coverage of the RTL and the test plan's cover points,
90% of lines and branches and every reachable cover point bin required),
`make formal` (proofs of the write queue, sequencer with ordering rule 7,
reclaim wait and allocator, the unit proofs that the three block invariants
are split into, and the contracts of the bank scheduler, banked RAM,
completion FIFO and free map that those proofs take as given, and the read
rule of the split counters)
and `make mutants` (40 deliberate one-line faults, each applied to a copy of
the RTL and run against its test, or proved equivalent). `make test` is `make test-sim` plus
the random-start runs in Verilator.

Outside CI, `make formal-deep` runs the longer proofs (the sequencer's
k-induction and the bounded runs of the block harness among them), `make model` runs the ordering models (it needs the
`rumur` package), `make synth` synthesizes the full-size design flat and
times the written netlist at the slow corner (it fails on a negative setup
slack),
`make synth-units` reports cells and registers per unit, `make pnr` lays out
the reduced configuration unit by unit and checks each routed unit for
equivalence with its RTL (`make eqcheck`), `make pnr-block` lays out the
whole reduced block stage by stage (it needs more than 10 GB), `make gls` runs the synthesized
netlist of the reduced configuration in the simulator, and
`python3 dv/run_tests.py --list dv/tests/tests_long.list` runs the long
tests (add `--sim verilator` to run them in Verilator). The seed sweep,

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

Figures are given only where a make target measured them, and every figure
below was measured on the current RTL unless its row says otherwise. The
targets are those of the specification (interface specification, section on
timing budgets). The lookup-rate figures use uniformly random lookups at one
per clock, and the modify rates also the specification's minimum idle
pattern. Simulator figures are from the regression simulator, and a figure
from Verilator names it.

`make ci` (lint, elab, test-sim, coverage, formal and mutants) passed on a
clean clone of the final RTL with an empty home folder in 14 min 44 s on
eight cores (`.ci/run`), beside the last long runs. Its steps took 91 s
(lint), 5 s (elab), 724 s (test-sim), 883 s (coverage), 255 s (formal) and
530 s (mutants) side by side.

The update figures of the short runs below moved from release 1.0 by up to
0.15 cycles per command and 33 cycles, every one within its target. The
testbench now holds its command stream behind every barrier until the
telemetry check is done, and the planner front's head select was rebuilt,
so the command timing of those runs differs.

| Figure | Target | Measured | By |
|---|---|---|---|
| Lookup latency | exactly 32 cycles | 32 in every test | `make test` |
| /24 insert with a new level-24 chunk | 400 cycles | 49 cycles | `make test` (`meas_insert24`) |
| The same, one bank of every level hammered | 1,200 cycles | 500 cycles | `make test` (`meas_insert24_hammer`) |
| The same, one level-16 and one level-24 bank hammered, with level-16 and level-24 reads of seven later commands offered just before each idle slot | 1,200 cycles | 503 cycles | `make test` (`hammer_insert24_reads_before_slot`) |
| The same, level-16 bank hammered, with a later /1 change whose range read covers 1,024 rows of that bank | 1,200 cycles | 512 cycles (132,096 before the scheduler's aging rule) | `make test` (`hammer_insert24_behind_range`) |
| Single-word /16 modify in a hammered level-16 bank, with reads of seven later commands offered just before each idle slot | 784 cycles (400, and one idle period for each of its three accesses in the hammered bank) | 378 cycles | `make test` (`hammer_modify16_reads_before_slot`) |
| Error report of a level-16 word read by the sweep, header arrays hammered | 64 cycles from the read | 8 cycles (up to 264 before the sweep reported at its read) | `make test` (`sweep_report_bound`) |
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
| Seed sweep of the random and hammer tests (ten further seeds in Verilator, three in the simulator) | every run passes | every run passes, with the telemetry check behind every barrier: 160 of 160 in Verilator (ten seeds each of 16 tests, the longest 177 s) and 48 of 48 in the simulator (the longest 66 s) | the two runs of `make sweep`, side by side, four and two runs at a time |
| Full-size synthesis, netlist timed at the slow corner | worst setup slack of 0 or more at 1,667 ps | missed: 701,005 cells (149,682 registers), worst setup slack -19.6 ps on 5 endpoints of the write queues, every other group at +53.9 ps or more (table below; known issues, `timing.full_setup`) | `make synth` |
| Mutants | every one caught or proved equivalent, at most 2 waived | 40 in the table (two rows left with the register-block counters they named, eight drawn on the telemetry's new and changed lines): 33 caught, 5 proved equivalent, 2 waived with their reasons (m28, m36) | `make mutants` |
| Formal proofs | every property proved | `make formal` passes in 255 s inside `make ci`, the split counter's read rule among its proofs (`hf_event_counter`, wrapping and saturating); `make formal-deep` passes as a whole, every one of its 27 runs, in 2,192 s with two jobs beside other long runs, among them the progress head proof (354 s, known issues `formal.progress_head_time`), the sequencer k-induction (341 s), the plan part's runs (454 to 573 s), the block runs of depth 16 and 20, and the split and push engine proofs at three levels, whose covers `c_return` and `c_op` are reached, so `p_return`, `p_return_unlinked` and `p_push_op` hold with returns and header ops taking place; `p_push_wake` is proved at two levels only; the three block invariants are split into unit proofs, some of whose planner contracts are still bounded (known issues `formal.ag_discipline`, `formal.ag_open`) | `make formal`, `make formal-deep` |
| Ordering models | every run passes and every one-rule variant fails, each within 5 minutes | message model 2,511,964 states in 71 s; pipeline model (3 of 8 commands, 2 of 6 walks) 548,352 states in 112 s; read latency 4: safety 1,348,150 states in 74 s, liveness without scrub reads 702,146 states in 105 s; 4 commands with 3 walks, safety without copies or scrub reads, 1,922,320 states in 136 s; every variant and planted fault fails as expected (known issues, `model.pipe_in_flight`, `model.pipe_slots`) | `make model` |
| Line and branch coverage of the RTL | 90% each | 99.1% of lines (4,293 of 4,331) and 94.4% of branches (23,825 of 25,246) over 123 Verilator runs in the reduced configuration; test plan cover point bins 100% (647 of 647, the telemetry's among them) | `make coverage` |
| Synthesized netlist in the simulator | the smoke test passes and every control output is known after reset from an unknown state | both pass on the reduced netlist (705,858 cells) | `make gls` |

The cells and registers of each unit of the full-size design, from a
synthesis run that keeps module borders (`make synth-units`, 699,731 cells
and 149,792 registers in all), are given below. A row includes its
submodules. The 16 arrays dominate because each is split into eight banks
with a lookup port and an update port, and every bank of 4,096 bits or less
is built from flops with its read multiplexers. The six chunk allocators come
next, for their list logic, metadata ports and free maps. The free maps stay
in flops, for the reasons given in the architecture (Chunk allocator), with
one registered write port and one read port each.

| Unit | Instances | Cells | Registers |
|---|---|---|---|
| Arrays `hf_array` (banked RAMs 175,702 cells and schedulers 33,779 among them) | 16 | 226,376 | 43,151 |
| Chunk allocators `hf_chunk_alloc` (metadata ports 46,470 cells among them) | 6 | 150,289 | 33,044 |
| Write queues `hf_write_queue` | 8 | 122,471 | 32,564 |
| Planner `hf_planner` (push engine 42,334 and front 34,884 cells among them) | 1 | 107,700 | 25,297 |
| Scrubber `hf_scrubber` | 1 | 28,215 | 4,136 |
| Telemetry `hf_telemetry` | 1 | 15,909 | 4,543 |
| Level stages `hf_level_stage` | 7 | 9,478 | 2,314 |
| Registers `hf_csr` (completion FIFO and error log among them) | 1 | 7,245 | 1,353 |
| Sequencer `hf_sequencer` | 1 | 6,697 | 1,620 |
| Reclaim waits `hf_reclaim_wait` | 6 | 5,277 | 1,305 |
| Command window `hf_cmd_axi` (command FIFO among them) | 1 | 4,908 | 897 |
| ECMP `hf_ecmp` | 1 | 1,853 | 493 |
| Resolver `hf_resolver` | 1 | 640 | 186 |
| Root headers `hf_root_hdr` | 1 | 271 | 93 |
| Lookup front end `hf_lookup_fe` | 1 | 107 | 99 |

The full-size netlist is timed by `make synth`, which prints the worst setup
slack and the failing endpoints of each path group, one group per update
unit and one for the lookup pipeline, named by the unit of the capturing
register. The design is synthesized flat. A run that kept every module border
(the `make synth-units` netlist, timed the same way with the synthesis
estimate used before the one described below) missed the clock by 93.9 ps on
paths that cross unit borders, such as the header schedulers' candidates into
the sequencer's pop counts, which a flat run optimises across, so `make synth`
stays flat.

Synthesis charges each further reader of a net the wire that the netlist
timing's load model gives it (`tools/README.rst`). Even so, the slack of a
path group whose RTL did not change moves by up to about 150 ps between runs
of different RTL, because synthesis sizes the whole netlist anew. In this
work the planner front's head select (-1.4 ps), the telemetry's ROUTES
count (-93.1 ps) and its churn maximum (-33.2 ps) missed in turn and were
cut in the RTL, and the revision before the last register-block, sequencer
and telemetry changes met the clock in every group, the smallest by +35.0
ps. The final RTL gives the groups below (701,005 cells, 149,682
registers). It misses the clock by 19.6 ps on five endpoints of the write
queues, on the abort path from the planner's sequence register to the
queue counts, whose RTL the telemetry did not change (known issues,
`timing.full_setup`). Every other group meets the clock, and the register
block's 32-bit counters, whose clear and snapshot are now registered, have
+164.1 ps.

| Path group | Worst setup slack (ps) | Failing endpoints |
|---|---|---|
| `write_queues` | -19.6 | 5 |
| `telemetry` | 53.9 | 0 |
| `planner_front` | 79.2 | 0 |
| `planner_port` | 80.1 | 0 |
| `allocators` | 90.1 | 0 |
| `errlog` | 118.5 | 0 |
| `sequencer` | 148.7 | 0 |
| `cmd_window` | 150.6 | 0 |
| `sched_header` | 151.6 | 0 |
| `push_engine` | 154.9 | 0 |
| `sched_entry` | 158.4 | 0 |
| `arrays` | 159.5 | 0 |
| `registers` | 164.1 | 0 |
| `cpl_fifo` | 189.7 | 0 |
| `planner_plan` | 194.8 | 0 |
| `scrubber` | 216.9 | 0 |
| `lookup` | 264.0 | 0 |
| `sched_nexthop` | 296.6 | 0 |
| `sched_group` | 314.9 | 0 |
| `planner_split` | 385.6 | 0 |
| `sched_bucket` | 396.6 | 0 |
| `planner_meta` | 404.8 | 0 |
| `outputs` | 750.9 | 0 |
| `reset_sync` | 1,467.2 | 0 |

### Layout

The reduced configuration synthesizes to 705,858 cells. `make pnr` lays it
out unit by unit, each unit synthesized on its own from one config
(`pnr/config.mk`, with the parameters of each laid-out unit in
`pnr/units.mk`) and the block's constraints. The planner is laid out as its
front, walk, read port, back, plan, end, emitter, split and metadata parts,
and the push engine both as a whole and as one level. Each unit below had
every net routed and no router DRC violation, met both corners, and had its
routed netlist proved equal to its RTL by `make eqcheck`, whose reference had
no unknown value left. Slacks are those of the final report at 1,667 ps,
measured by `make pnr-UNIT`. The units whose RTL the telemetry changed were
laid out again on the final RTL (the telemetry unit, register block,
sequencer, level-24 allocator, and planner front, back, plan and end); the
other rows are of earlier RTL that the telemetry did not touch.

| Unit | Cells | Slow corner setup / hold (ps) | Fast corner setup / hold (ps) |
|---|---|---|---|
| `hf_array`, level-56 entries (8 macros) | 5,034 | 42.8 / 49.6 | 302.8 / 16.5 |
| `hf_bank_sched`, level-16 entries | 2,933 | 120.1 / 23.7 | 332.5 / 4.7 |
| `hf_write_queue` | 18,633 | 68.9 / 29.5 | 313.8 / 26.3 |
| `hf_sequencer` | 8,122 | 108.5 / 41.5 | 331.8 / 20.5 |
| `hf_ecmp` | 2,085 | 301.3 / 34.9 | 498.9 / 2.1 |
| `hf_lookup_fe` | 376 | 910.8 / 25.5 | 947.0 / 6.2 |
| `hf_resolver` | 603 | 316.8 / 15.7 | 450.0 / 4.9 |
| `hf_level_stage`, level 16 | 2,109 | 218.4 / 27.6 | 493.9 / 3.4 |
| `hf_level_stage`, level 24 | 2,124 | 190.5 / 12.2 | 480.2 / 3.3 |
| `hf_level_stage`, level 32 | 2,187 | 206.5 / 16.2 | 475.3 / 2.9 |
| `hf_level_stage`, level 40 | 2,125 | 197.7 / 27.6 | 473.8 / 2.5 |
| `hf_level_stage`, level 48 | 2,120 | 200.6 / 16.8 | 472.7 / 2.2 |
| `hf_level_stage`, level 56 | 2,116 | 212.4 / 28.3 | 474.3 / 2.1 |
| `hf_level_stage`, level 64 | 2,127 | 209.0 / 25.5 | 474.1 / 3.0 |
| `hf_chunk_alloc`, level 24 | 13,453 | 178.7 / 55.4 | 606.6 / 19.7 |
| `hf_reclaim_wait`, level 24 | 905 | 468.6 / 42.8 | 739.2 / 8.6 |
| `hf_scrubber` | 30,178 | 262.3 / 30.8 | 640.5 / 22.8 |
| `hf_errlog` | 2,213 | 413.6 / 53.7 | 475.6 / 12.8 |
| `hf_csr` (two single-port RAM macros) | 6,080 | 383.4 / 32.6 | 505.7 / 19.1 |
| `hf_telemetry` | 18,394 | 72.2 / 54.8 | 307.5 / 24.8 |
| `hf_cpl_fifo` (two single-port RAM macros) | 2,192 | 349.1 / 39.2 | 693.6 / 15.6 |
| `hf_cmd_axi` | 6,065 | 229.7 / 53.2 | 667.4 / 13.8 |
| `hf_cmd_fifo` | 5,045 | 119.5 / 54.9 | 586.1 / 23.1 |
| `hf_planner_front` | 43,358 | 45.7 / 29.4 | 292.3 / 23.1 |
| `hf_planner_walk` | 3,936 | 94.6 / 38.7 | 319.9 / 5.2 |
| `hf_planner_port` | 5,616 | 422.1 / 36.6 | 481.4 / 3.4 |
| `hf_planner_back` | 1,154 | 92.2 / 34.9 | 323.3 / 3.6 |
| `hf_planner_plan` | 8,407 | 91.5 / 26.6 | 318.3 / 24.8 |
| `hf_planner_end` | 541 | 442.4 / 26.4 | 493.1 / 5.2 |
| `hf_planner_emit` | 1,069 | 165.7 / 25.6 | 352.6 / 6.1 |
| `hf_planner_split` | 3,477 | 36.4 / 10.0 | 297.5 / 4.5 |
| `hf_planner_meta` | 7,041 | 151.6 / 10.0 | 335.5 / 10.0 |
| `hf_push_level`, level 24 | 6,725 | 410.7 / 10.0 | 537.0 / 10.0 |
| `hf_push`, the whole push engine | 43,590 | 284.1 / 10.0 | 408.1 / 10.0 |

The whole reduced block (679,489 cells and 262 RAM macros) is laid out by
`make pnr-block`, one flow stage per make call on the block's netlist as
written, with the same config and constraints, NUM_CORES set from `nproc`,
and timing repair left out after the clock tree and global routing to save
memory. Both attempts were stopped by the kernel for want of memory while
other jobs held 12 to 13 GB of the machine's 24 GiB, the first in the
timing repair after the clock tree and the second in detailed routing, so
the block has no finished layout (known issues, `pnr.block`). The stages of
the second attempt, which kept the first one's placement, are given below
with their wall-clock time and peak memory (`make pnr-block`, re-read by
`make pnr-block-report`).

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
parity, with its read data registered before the decoder, because the
register-file macros it used before left router DRC violations at their
pins. The level-56 array places its eight macros, which shows the RAM
wrapper working with the ASAP7 macros. `make gls` runs the test `smoke` and
a reset from an unknown state on the synthesized netlist of the whole
reduced configuration. The netlist run leaves out the top-level assertions,
which name RTL signals inside the block, and relies on the scoreboard.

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
