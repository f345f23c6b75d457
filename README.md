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
90% of lines and branches required), `make formal` (proofs of the write
queue, sequencer with ordering rule 7, reclaim wait and allocator, and a
bounded run of the block harness at the formal size) and `make mutants`
(33 deliberate one-line faults, each applied to a copy of the RTL and run
against its test, or proved equivalent). `make test` is `make test-sim` plus
the random-start runs in Verilator.

Outside CI, `make formal-deep` runs the longer proofs (the sequencer's
k-induction among them), `make model` runs the ordering models (it needs the
`rumur` package), `make synth` synthesizes the full-size design and times the
written netlist at the slow corner (it fails on a negative setup slack),
`make synth-units` reports cells and registers per unit, `make pnr` lays out
the reduced configuration unit by unit and checks each routed unit for
equivalence with its RTL (`make eqcheck`), `make gls` runs the synthesized
netlist of the reduced configuration in the simulator, and
`python3 dv/run_tests.py --list dv/tests/tests_long.list` runs the long
tests (add `--sim verilator` to run them in Verilator). The tools behind each
step and their versions are listed in `tools/README.rst`.

## Measured results

Figures are given only where a make target measured them. The targets are
those of the specification (interface specification, section on timing
budgets). The lookup-rate figures use uniformly random lookups at one per
clock, and the modify rates also the specification's minimum idle pattern.

| Figure | Target | Measured | By |
|---|---|---|---|
| Lookup latency | exactly 32 cycles | 32 in every test | `make test` |
| /24 insert with a new level-24 chunk | 400 cycles | 42 cycles | `make test` (`meas_insert24`) |
| The same, one bank of every level hammered | 1,200 cycles | 515 cycles | `make test` (`meas_insert24_hammer`) |
| /0 change with inheriting chunks, reduced pools | 20,000 cycles | 2,424 cycles | `make test` (`meas_default_change`) |
| The same, full-size pools (8,176 inheriting level-24 chunks with level-32 children) | 20,000 cycles | 16,745 cycles | long list in the simulator (`meas_default_change.full`) |
| /8 change with inheriting level-24 and level-32 chunks, reduced pools | 20,000 cycles | 627 cycles | `make test` (`meas_change8`) |
| The same, full-size pools (256 level-24 and 3,584 level-32 chunks) | 20,000 cycles | 7,322 cycles | long list in the simulator (`meas_change8.full`) |
| Single-entry modify, IPv4 /24 | 16 cycles each | 7.35 cycles | `make test` (`meas_modify_rate_short`) |
| Single-entry modify, IPv4 /32 | 16 cycles each | 7.45 cycles | `make test` (`meas_modify_rate32_short`) |
| Single-entry modify, IPv6 /48 (IPv4 lookups, IPv6 lookups, key order) | 16 cycles each | 9.20, 9.49, 9.53 cycles | `make test` (`meas_modify_rate_v6_short`, `meas_modify_rate48_short`, `meas_modify_rate_v6_sorted`) |
| Single-entry modify, IPv6 /64 (IPv6 lookups, IPv4 lookups) | 16 cycles each | 12.68, 12.10 cycles | `make test` (`meas_modify_rate64_short`, `meas_modify_rate_v6_64_short`) |
| 100,000 single-entry modifies, IPv4 /24, /32, IPv6 /48 (IPv6 and IPv4 lookups), /64 | 16 cycles each | 7.37, 7.42, 9.41 and 9.20, 12.50 cycles | long list in Verilator (`meas_modify_rate`, `meas_modify_rate32`, `meas_modify_rate48`, `meas_modify_rate_v6`, `meas_modify_rate64`) |
| Full-size synthesis, netlist timed at the slow corner | worst setup slack of 0 or more at 1,667 ps | 697,358 cells (137,163 registers); worst setup slack -238.3 ps, 2,360 endpoints failing (missed) | `make synth` |
| Mutants | every one caught or proved equivalent, at most 2 waived | 33 drawn: 27 caught, 4 proved equivalent (m33 by a sequential miter), 2 waived with their reasons (m28, m36) | `make mutants` |
| Formal proofs | every property proved | 13 checks pass in `make formal` (337 s with two jobs), the block harness bounded to depth 16; 5 runs pass in `make formal-deep` (1,322 s), the sequencer's k-induction among them and the block to depth 20 (engines and depths in `formal/README.rst`); the block invariants are not proved on the block (missed) | `make formal`, `make formal-deep` |
| Ordering models | every run passes and every one-rule variant fails, each within 5 minutes | message model 2,511,964 states in 249 s; pipeline model (3 of 8 commands, 2 of 6 walks) 310,866 states in 99 s; read-latency-3 safety run 636,970 states in 72 s; 11 variants fail as expected | `make model` |
| Line and branch coverage of the RTL | 90% each | 98.1% of lines (3,318 of 3,381) and 93.3% of branches (18,412 of 19,736) over 94 Verilator runs in the reduced configuration; test plan cover point bins 87.1% (561 of 644) | `make coverage` |

The cells and registers of each unit of the full-size design, from a
synthesis run that keeps module borders, are given below. A row includes its
submodules. The 16 arrays dominate because each is split into eight banks
with a lookup port and an update port, and every bank of 4,096 bits or less
is built from flops with its read multiplexers. The six chunk allocators come
next, mostly for their free maps and list logic.

| Unit | Instances | Cells | Registers |
|---|---|---|---|
| Arrays `hf_array` (banked RAMs 175,859 cells and schedulers 30,663 among them) | 16 | 221,618 | 43,024 |
| Chunk allocators `hf_chunk_alloc` | 6 | 198,943 | 30,758 |
| Write queues `hf_write_queue` | 8 | 113,020 | 31,338 |
| Planner `hf_planner` (push engine 34,856 cells among them) | 1 | 68,887 | 17,955 |
| Scrubber `hf_scrubber` | 1 | 10,769 | 2,152 |
| Level stages `hf_level_stage` | 7 | 9,328 | 2,313 |
| Registers `hf_csr` (completion FIFO and error log among them) | 1 | 5,047 | 1,104 |
| Reclaim waits `hf_reclaim_wait` | 6 | 4,830 | 1,257 |
| Command window `hf_cmd_axi` (command FIFO among them) | 1 | 4,567 | 896 |
| Sequencer `hf_sequencer` | 1 | 1,984 | 451 |
| ECMP `hf_ecmp` | 1 | 1,853 | 493 |
| Resolver `hf_resolver` | 1 | 650 | 186 |
| Root headers `hf_root_hdr` | 1 | 228 | 93 |
| Lookup front end `hf_lookup_fe` | 1 | 108 | 99 |

The table was measured by `make synth-units` before the planner's eight-slot
change, the allocator's metadata port and the last write-queue change were
merged, so the planner, allocator and write-queue rows are those of the
earlier RTL.

The reduced configuration synthesizes to over 600,000 cells, past what the
layout flow places in a reasonable time, so `make pnr` lays it out unit by
unit, each unit synthesized on its own from one config (`pnr/config.mk`, with
the parameters of each laid-out unit in `pnr/units.mk`) and the block's
constraints. Large units are laid out as their parts: the planner as its
front, walk, read port, back, plan, end, emitter, split and metadata parts,
and the push engine as one level. The units are given in the table below.
Every one has every net routed and no router DRC violation, and its routed
netlist is proved equal to its RTL by `make eqcheck`. Slacks are those of the
final report at 1,667 ps, measured by `make pnr-UNIT`. Two later edits, the
scrubber's selection of a repair outcome and the register blocks of the
planner front's read records, were made after these runs and are not laid
out again.

| Unit | Cells | Slow corner setup / hold (ps) | Fast corner setup / hold (ps) |
|---|---|---|---|
| `hf_array`, level-56 entries (8 macros) | 4,670 | 86.8 / 51.4 | 329.6 / 18.7 |
| `hf_bank_sched`, level-16 entries | 2,615 | 136.3 / 28.5 | 340.2 / 4.9 |
| `hf_write_queue` | 17,233 | 87.0 / 28.2 | 326.0 / 25.9 |
| `hf_sequencer` | 4,779 | 109.5 / 45.3 | 332.6 / 5.4 |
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
| `hf_chunk_alloc`, level 24 | 13,949 | 264.6 / 53.9 | 661.4 / 19.6 |
| `hf_reclaim_wait`, level 24 | 889 | 417.3 / 42.0 | 728.4 / 25.5 |
| `hf_scrubber` | 19,077 | 146.8 / 38.1 | 641.2 / 28.4 |
| `hf_errlog` | 2,213 | 413.6 / 53.7 | 475.6 / 12.8 |
| `hf_cmd_axi` | 5,784 | 208.0 / 51.2 | 496.4 / 18.2 |
| `hf_cmd_fifo` | 4,735 | 165.5 / 39.8 | 625.4 / 20.9 |
| `hf_planner_front` | 42,379 | -73.1 / 27.1 (missed) | 228.2 / 23.8 |
| `hf_planner_walk` | 3,304 | 58.2 / 49.6 | 303.5 / 4.9 |
| `hf_planner_port` | 4,813 | 102.7 / 48.6 | 333.9 / 10.3 |
| `hf_planner_back` | 762 | 83.1 / 58.8 | 317.5 / 42.4 |
| `hf_planner_plan` | 7,030 | 42.8 / 34.9 | 301.0 / 31.2 |
| `hf_planner_end` | 491 | 442.4 / 30.5 | 493.2 / 5.6 |
| `hf_planner_emit` | 948 | 119.7 / 19.3 | 332.5 / 4.9 |
| `hf_planner_split` | 3,515 | 34.0 / 10.0 | 293.1 / 4.3 |
| `hf_planner_meta` | 6,819 | 122.4 / 10.0 | 350.8 / 10.0 |
| `hf_push_level`, level 24 | 6,032 | 210.4 / 10.0 | 500.5 / 10.0 |

The planner front misses setup at the slow corner on paths from its
write-queue input to its read-request output, which take both 500 ps port
delays in a unit layout. The planner and the push engine as whole units, the
register file `hf_csr` and the completion FIFO `hf_cpl_fifo` were laid out
on the RTL before the current planner and FIFO changes and failed a check
(planner -26.0 ps and push engine -113.1 ps setup at the slow corner, and
router DRC violations at the register-file macro pins of the completion
FIFO); they are listed with their figures in the known issues. The level-56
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
