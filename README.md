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
completion FIFO and free map that those proofs take as given)
and `make mutants` (33 deliberate one-line faults, each applied to a copy of
the RTL and run against its test, or proved equivalent). `make test` is `make test-sim` plus
the random-start runs in Verilator.

Outside CI, `make formal-deep` runs the longer proofs (the sequencer's
k-induction and the bounded runs of the block harness among them), `make model` runs the ordering models (it needs the
`rumur` package), `make synth` synthesizes the full-size design and times the
written netlist at the slow corner (it fails on a negative setup slack),
`make synth-units` reports cells and registers per unit, `make pnr` lays out
the reduced configuration unit by unit and checks each routed unit for
equivalence with its RTL (`make eqcheck`), `make gls` runs the synthesized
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

Figures are given only where a make target measured them. The targets are
those of the specification (interface specification, section on timing
budgets). The lookup-rate figures use uniformly random lookups at one per
clock, and the modify rates also the specification's minimum idle pattern.

The tests of `make test` named in the table (but `sweep_hammered_scrub`),
the unit tests of the allocator, planner, command window and registers, and
the runs of `make formal` on the sequencer, allocator count and pool, and
the planner's three bounded runs of `make formal-deep` (contract to depth 14,
write discipline to depth 21 and its steady-state run), were repeated on the
current RTL, and all pass. The current RTL registers the back's record reads, prepares
the push engine's chunk queue entries, and forms the allocator counts and
the sequencer's rule 7 compare ahead of their late inputs. The long-list
figures, the seed sweep, the mutants, coverage, the ordering models and the
other formal runs are of the RTL before these changes and were not run
again.

| Figure | Target | Measured | By |
|---|---|---|---|
| Lookup latency | exactly 32 cycles | 32 in every test | `make test` |
| /24 insert with a new level-24 chunk | 400 cycles | 49 cycles | `make test` (`meas_insert24`) |
| The same, one bank of every level hammered | 1,200 cycles | 514 cycles | `make test` (`meas_insert24_hammer`) |
| The same, one level-16 and one level-24 bank hammered, with level-16 and level-24 reads of seven later commands offered just before each idle slot | 1,200 cycles | 503 cycles in every round | `make test` (`hammer_insert24_reads_before_slot`) |
| Single-word /16 modify in a hammered level-16 bank, with reads of seven later commands offered just before each idle slot | 784 cycles (400, and one idle period for each of its three accesses in the hammered bank) | 378 cycles in every round | `make test` (`hammer_modify16_reads_before_slot`) |
| /0 change with inheriting chunks, reduced pools | 20,000 cycles | 2,450 cycles | `make test` (`meas_default_change`) |
| The same, full-size pools (8,176 inheriting level-24 chunks with level-32 children) | 20,000 cycles | 9,055 cycles, on the RTL before the sweep's registered error report and repair wait; the run on the current RTL stopped at its 1,800 s wall-clock limit on a loaded machine (known issues, `long.default_change_limit`) | long list in the simulator (`meas_default_change.full`) |
| /8 change with inheriting level-24 and level-32 chunks, reduced pools | 20,000 cycles | 640 cycles | `make test` (`meas_change8`) |
| The same, full-size pools (256 level-24 and 3,584 level-32 chunks) | 20,000 cycles | 5,251 cycles | long list in the simulator (`meas_change8.full`) |
| /1 change with 64 inheriting level-24 chunks, and a /8 change in the same run, reduced pools (no target for /1 to /15; the specification gives an expected time) | none; expected 32,077 and 730 cycles | 29,312 and 628 cycles | `make test` (`meas_change_short`) |
| The same at full size, 1,024 inheriting chunks under the /1 | none; expected 33,997 and 7,418 cycles | 32,441 and 5,249 cycles (known issues, `range.short_prefix_time`) | long list in the simulator (`meas_change_short.full`) |
| /0 change with one level-16 bank hammered (no target; the specification gives the expected time under Progress under hammering) | none; about 262,000 cycles | passes within the testbench's hammered budget; 262,069 and 262,114 cycles for a modify and a delete on the RTL before the merge (known issues, `sweep.hammered_default`) | `make test` (`sweep_hammered_scrub`) |
| Single-entry modify, IPv4 /24 and /32 | 16 cycles each | 8.37 and 8.39 cycles | `make test` (`meas_modify_rate_short`, `meas_modify_rate32_short`) |
| Single-entry modify, IPv6 /48 (IPv4 lookups, IPv6 lookups, key order) | 16 cycles each | 9.21, 9.28, 11.59 cycles | `make test` (`meas_modify_rate_v6_short`, `meas_modify_rate48_short`, `meas_modify_rate_v6_sorted`) |
| Single-entry modify, IPv6 /64 (IPv6 lookups, IPv4 lookups) | 16 cycles each | 11.35, 11.26 cycles | `make test` (`meas_modify_rate64_short`, `meas_modify_rate_v6_64_short`) |
| 100,000 single-entry modifies, IPv4 /24, /32, IPv6 /48 (IPv6 and IPv4 lookups), /64 | 16 cycles each | 8.37, 8.39, 9.22 and 9.21, 11.22 cycles, on the RTL before the scheduler, write-queue and planner timing changes (not run again; known issues, `rerun.timing_changes`) | long list in Verilator (`meas_modify_rate`, `meas_modify_rate32`, `meas_modify_rate48`, `meas_modify_rate_v6`, `meas_modify_rate64`) |
| Seed sweep of the random and hammer tests (ten further seeds in Verilator, three in the simulator) | every run passes | not run in full on the current RTL; on the RTL before the scheduler and write-queue changes, 96 of the 120 Verilator runs finished and passed and the simulator runs were not started (known issues, `sweep.unfinished`) | `make sweep` |
| Full-size synthesis, netlist timed at the slow corner | worst setup slack of 0 or more at 1,667 ps | 677,091 cells (144,325 registers); worst setup slack -113.1 ps over 88 endpoints in 10 of 23 path groups (missed, table below); the best figure of this round was -63.9 ps over 56 endpoints, on the RTL before the last write-queue change | `make synth` |
| Mutants | every one caught or proved equivalent, at most 2 waived | 34 in the table: 28 caught, 4 proved equivalent (m33 by a sequential miter, and m33 and m36 also by miters that leave unknown values free), 2 waived with their reasons (m28, m36) | `make mutants` |
| Formal proofs | every property proved | every run of `make formal` passes (527 s and 804 s in two whole CI runs beside the other steps on a loaded machine, 415 s alone with four jobs): the unit proofs; the three block invariants split into unit proofs without a depth bound (the walk, decoder, bank-port and snapshot proofs for the longest match; the pool, drain-wait, sequencer, write-queue, lookup-latency and FIFO-order proofs for chunk reuse, pool count and command order); the contracts of the bank scheduler (including a bound on an eligible head under any lookup pattern and scrub stream, and on a hammered head at four idle slots), banked RAM, completion FIFO (order at 8 entries without a bound) and free map that those proofs take as given; the update progress of a scheduler with its write queue (an access by the 7th lookup-free cycle); and the planner's front, push engine, split and records parts at their own ports. The plan part's proofs of p_end, p_status, p_push and p_root_entry (856 to 995 s each) are in `make formal-deep`; p_start is bounded to depth 40, and p_live, p_reclaim_unlinked, the last-level rule of p_pivot and the owner part of p_reclaim are checked by bounded runs to depth 14 to 21 on the whole planner, so the invariants are not proved in full (missed; `formal/README.rst`, known issues `formal.ag_discipline` and `formal.ag_open`); `make formal-deep` was not run as a whole on the current RTL, and two of its covers fail because the formal size cannot reach them | `make formal`, `make formal-deep` |
| Ordering models | every run passes and every one-rule variant fails, each within 5 minutes | message model 2,511,964 states in 169 s; pipeline model (3 of 8 commands, 2 of 6 walks, registered hazard check, push engine read) 548,352 states in 182 s; read latency 4 (the design's grant to use, with the response head register): safety 1,348,150 states in 127 s, liveness without scrub reads 702,146 states in 118 s; 4 commands with 3 walks, safety without copies or scrub reads, 1,922,320 states in 163 s; 12 variants and 3 planted faults fail as expected (known issues, `model.pipe_in_flight`, `model.pipe_slots`) | `make model` |
| Line and branch coverage of the RTL | 90% each | 97.9% of lines (3,760 of 3,839) and 93.4% of branches (21,645 of 23,179) over 106 Verilator runs in the reduced configuration; test plan cover point bins 100% (627 of 627) | `make coverage` |

The /24 insert, /0, /8 and /1 change and short modify-rate rows above, and
the scheduler and write-queue proofs, were run again after the bank
schedulers began to take the op behind a queue head and to give a hammered
head its idle slot. The three full-size change rows were measured while that
rule still took the last lookup alone rather than the last two, which
changed the reduced /1 change from 29,068 to 29,312 cycles. The
100,000-command modify runs, the seed sweep, coverage, the mutants and
`make formal-deep` were not run again on that RTL.

The cells and registers of each unit of the full-size design, from a
synthesis run that keeps module borders, are given below. A row includes its
submodules. The 16 arrays dominate because each is split into eight banks
with a lookup port and an update port, and every bank of 4,096 bits or less
is built from flops with its read multiplexers. The six chunk allocators come
next, for their list logic, metadata ports and free maps. The free maps stay
in flops, for the reasons given in the architecture (Chunk allocator), with
one registered write port and one read port each.

| Unit | Instances | Cells | Registers |
|---|---|---|---|
| Arrays `hf_array` (banked RAMs 175,468 cells and schedulers 28,509 among them) | 16 | 219,057 | 43,105 |
| Chunk allocators `hf_chunk_alloc` (metadata ports 44,524 cells among them) | 6 | 149,358 | 31,023 |
| Write queues `hf_write_queue` | 8 | 112,942 | 31,362 |
| Planner `hf_planner` (push engine 37,057 and front 31,541 cells among them) | 1 | 97,522 | 24,115 |
| Scrubber `hf_scrubber` | 1 | 18,478 | 2,829 |
| Level stages `hf_level_stage` | 7 | 9,188 | 2,313 |
| Registers `hf_csr` (completion FIFO and error log among them) | 1 | 5,828 | 1,387 |
| Reclaim waits `hf_reclaim_wait` | 6 | 4,901 | 1,257 |
| Command window `hf_cmd_axi` (command FIFO among them) | 1 | 4,573 | 897 |
| Sequencer `hf_sequencer` | 1 | 3,395 | 847 |
| ECMP `hf_ecmp` | 1 | 1,824 | 493 |
| Resolver `hf_resolver` | 1 | 640 | 186 |
| Root headers `hf_root_hdr` | 1 | 283 | 93 |
| Lookup front end `hf_lookup_fe` | 1 | 108 | 99 |

The table was measured by `make synth-units` on the RTL before the
changes of the last two rounds to the bank scheduler, write queue, scrubber, planner, push engine, allocators, sequencer and
FIFOs (644,254 cells and 138,751 registers in all), and was not run again
(known issues, `synth.units_table`). The whole full-size netlist of the
current RTL has 677,091 cells and 144,325 registers (`make synth`).

The reduced configuration synthesizes to over 600,000 cells, past what the
layout flow places in a reasonable time, so `make pnr` lays it out unit by
unit, each unit synthesized on its own from one config (`pnr/config.mk`, with
the parameters of each laid-out unit in `pnr/units.mk`) and the block's
constraints. The planner is laid out as its front, walk, read port, back,
plan, end, emitter, split and metadata parts, and the push engine both as a
whole and as one level. The units are given in the table below. Each one had
every net routed, no router DRC violation and a routed netlist proved equal
to its RTL by `make eqcheck`, whose reference had no unknown value left.
Slacks are those of the final report at 1,667 ps, measured by
`make pnr-UNIT`, every one on the current RTL.

| Unit | Cells | Slow corner setup / hold (ps) | Fast corner setup / hold (ps) |
|---|---|---|---|
| `hf_array`, level-56 entries (8 macros) | 4,767 | 62.4 / 40.8 | 322.8 / 18.6 |
| `hf_bank_sched`, level-16 entries | 2,667 | 113.1 / 26.1 | 334.4 / 4.8 |
| `hf_write_queue` | 17,968 | 93.1 / 24.4 | 323.2 / 24.1 |
| `hf_sequencer` | 4,787 | 102.0 / 46.1 | 329.0 / 4.3 |
| `hf_ecmp` | 2,084 | 273.7 / 22.4 | 496.3 / 3.3 |
| `hf_lookup_fe` | 376 | 910.8 / 25.5 | 947.0 / 6.2 |
| `hf_resolver` | 603 | 316.8 / 15.7 | 450.0 / 4.9 |
| `hf_level_stage`, level 16 | 2,109 | 218.4 / 27.6 | 493.9 / 3.4 |
| `hf_level_stage`, level 24 | 2,124 | 190.5 / 12.2 | 480.2 / 3.3 |
| `hf_level_stage`, level 32 | 2,187 | 206.5 / 16.2 | 475.3 / 2.9 |
| `hf_level_stage`, level 40 | 2,125 | 197.7 / 27.6 | 473.8 / 2.5 |
| `hf_level_stage`, level 48 | 2,120 | 200.6 / 16.8 | 472.7 / 2.2 |
| `hf_level_stage`, level 56 | 2,116 | 212.4 / 28.3 | 474.3 / 2.1 |
| `hf_level_stage`, level 64 | 2,127 | 209.0 / 25.5 | 474.1 / 3.0 |
| `hf_chunk_alloc`, level 24 | 12,686 | 240.4 / 54.9 | 645.2 / 20.2 |
| `hf_reclaim_wait`, level 24 | 889 | 417.3 / 42.0 | 728.4 / 25.5 |
| `hf_scrubber` | 29,594 | 223.5 / 41.6 | 622.2 / 24.4 |
| `hf_errlog` | 2,213 | 413.6 / 53.7 | 475.6 / 12.8 |
| `hf_csr` (two single-port RAM macros) | 6,165 | 220.0 / 45.4 | 629.0 / 20.7 |
| `hf_cpl_fifo` (two single-port RAM macros) | 2,192 | 349.1 / 39.2 | 693.6 / 15.6 |
| `hf_cmd_axi` | 6,065 | 229.7 / 53.2 | 667.4 / 13.8 |
| `hf_cmd_fifo` | 5,045 | 119.5 / 54.9 | 586.1 / 23.1 |
| `hf_planner_front` | 41,617 | 32.9 / 21.3 | 285.4 / 24.5 |
| `hf_planner_walk` | 3,962 | 91.4 / 29.1 | 321.3 / 17.2 |
| `hf_planner_port` | 5,191 | 438.5 / 28.4 | 489.1 / 3.6 |
| `hf_planner_back` | 1,118 | 99.2 / 29.9 | 323.8 / 4.2 |
| `hf_planner_plan` | 8,021 | 39.5 / 34.1 | 296.6 / 27.7 |
| `hf_planner_end` | 491 | 442.4 / 30.5 | 493.2 / 5.6 |
| `hf_planner_emit` | 948 | 119.7 / 19.3 | 332.5 / 4.9 |
| `hf_planner_split` | 3,477 | 36.4 / 10.0 | 297.5 / 4.5 |
| `hf_planner_meta` | 7,041 | 151.6 / 10.0 | 335.5 / 10.0 |
| `hf_push_level`, level 24 | 6,694 | 300.7 / 10.0 | 537.0 / 10.0 |
| `hf_push`, the whole push engine | 43,548 | 228.4 / 10.0 | 381.6 / 10.0 |

The completion FIFO sits on two single-port RAM macros split by address
parity, with its read data registered before the decoder, because the
register-file macros it used before left router DRC violations at their
pins. The planner as a whole unit was laid out only on the RTL before the
eight-slot change, where it missed (known issues, `pnr.planner`). The
level-56 array places its eight macros, which shows the RAM wrapper working
with the ASAP7 macros. `make gls` runs the test `smoke` and a reset from an
unknown state on the synthesized netlist of the whole reduced configuration,
and both pass on the current RTL. The netlist run leaves out the top-level assertions, which name RTL signals
inside the block, and relies on the scoreboard.

The full-size netlist is timed by `make synth`, which prints the worst setup
slack and the failing endpoints of each path group, one group per update
unit and one for the lookup pipeline, named by the unit of the capturing
register. The groups of the current RTL are given below. Synthesis met its
own estimate in this run, so the clock was not relaxed, but groups whose RTL
did not change moved by up to about 150 ps between runs of this round (the
planner plan group met with 53.6 ps on the RTL before the last write-queue
change, whose run gave the best figure of -63.9 ps). The worst paths start
at the level-16 sweep's FIFO count and run through the sweep's offer into
the planner's back, read port and walk registers. The failing paths are
listed in the known issues (`timing.full_setup`).

| Path group | Worst setup slack (ps) | Failing endpoints |
|---|---|---|
| `planner_plan` | -113.1 | 47 |
| `allocators` | -58.5 | 25 |
| `planner_front` | -53.5 | 6 |
| `sequencer` | -50.9 | 3 |
| `planner_port` | -50.7 | 7 |
| `write_queues` | -15.1 | 1 |
| `push_engine` | -13.4 | 1 |
| `registers` | -13.1 | 2 |
| `scrubber` | -7.2 | 3 |
| `lookup` | -3.2 | 1 |
| `arrays` | 14.8 | 0 |
| `cpl_fifo` | 18.6 | 0 |
| `cmd_window` | 95.0 | 0 |
| `sched_header` | 122.2 | 0 |
| `planner_split` | 132.1 | 0 |
| `planner_meta` | 134.2 | 0 |
| `sched_nexthop` | 149.0 | 0 |
| `sched_group` | 152.5 | 0 |
| `sched_entry` | 156.0 | 0 |
| `errlog` | 170.8 | 0 |
| `sched_bucket` | 190.1 | 0 |
| `outputs` | 734.0 | 0 |
| `reset_sync` | 1,467.2 | 0 |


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
