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

which runs `make lint` (Verilator and slang on the full and reduced
configurations), `make test` (unit and top-level tests in the simulator, and
runs from a random start state in the simulator and in Verilator),
`make elab` (the synthesis front end checks for latches, loops, undriven and
multiply driven nets), `make formal` (proofs of the write queue, sequencer,
reclaim wait and allocator counts), `make mutants` (30 deliberate one-line
faults, each applied to a copy of the RTL and run against its test) and
`make coverage` (every unit and top-level test in Verilator, with line and
branch coverage of the RTL and the test plan's cover points). Outside
CI, `make model` runs the ordering models (it needs the `rumur` package),
`make synth` synthesizes the full-size design and times the written netlist
at the slow corner (it fails on a negative setup slack), `make pnr` lays out
the reduced configuration unit by unit and checks each routed unit for
equivalence with its RTL (`make eqcheck`), `make gls` runs the synthesized
netlist of the reduced configuration in the simulator, and
`python3 dv/run_tests.py --list dv/tests/tests_long.list` runs the long
tests. The tools behind each step and their versions are listed in
`tools/README.rst`.

## Measured results

Figures are given only where a make target measured them. The targets are
those of the specification (interface specification, section on timing
budgets).

| Figure | Target | Measured | By |
|---|---|---|---|
| Lookup latency | exactly 32 cycles | 32 in every test | `make test` |
| /24 insert with a new level-24 chunk, random lookups | 400 cycles | 41 cycles | `make test` (`meas_insert24`) |
| The same, one bank of every level hammered | 1,200 cycles | 519 cycles | `make test` (`meas_insert24_hammer`) |
| /0 change with inheriting chunks, reduced pools | 20,000 cycles | 2,411 cycles | `make test` (`meas_default_change`) |
| The same, full-size pools (8,176 inheriting level-24 chunks) | 20,000 cycles | 24,583 cycles (missed) | long list (`meas_default_change.full`) |
| Single-entry IPv4 /24 modify rate | 16 cycles each | 13.32 cycles | `make test` (`meas_modify_rate_short`, 5,000 commands) |
| The same over 100,000 commands | 16 cycles each | 13.31 cycles | long list (`meas_modify_rate`) |
| Single-entry IPv6 /48 modify rate | 16 cycles each | 28.4 cycles (missed) | `make test` (`meas_modify_rate_v6_short`, 4,000 commands) |
| Full-size synthesis, netlist timed at the slow corner | 600 MHz (worst setup slack of 0 or more at 1,667 ps) | 650,558 cells (125,408 registers); worst setup slack -191.9 ps, 1,986 endpoints failing (missed) | `make synth` |
| Mutants | every one caught or proved equivalent, at most 2 waived | 26 caught, 3 proved equivalent, 1 waived | `make mutants` |
| Formal proofs | every property proved | 9 runs pass, 3 of them bounded (depths in `formal/README.rst`) | `make formal` |
| Line and branch coverage | 90% | not yet measured over the whole suite | `make coverage` |

The reduced configuration synthesizes to over 500,000 cells, past what the
layout flow places in a reasonable time, so `make pnr` lays it out unit by
unit, each unit synthesized on its own with its default parameters, from one
config (`pnr/config.mk`) and the block's constraints. The units laid out so
far are given in the table below, each with every net routed, no router DRC
violation, and its routed netlist proved equal to its RTL by `make eqcheck`.
Slacks are those of the final report at 1,667 ps.

| Unit | Cells | Slow corner setup / hold (ps) | Fast corner setup / hold (ps) |
|---|---|---|---|
| `hf_write_queue` | 16,795 | 70.8 / 31.1 | 312.2 / 24.8 |
| `hf_sequencer` | 2,681 | 106.9 / 37.5 | 331.2 / 4.4 |
| `hf_level_stage` (level 16) | 2,109 | 218.4 / 27.6 | 493.9 / 3.4 |
| `hf_cmd_axi` | 5,784 | 220.5 / 59.6 | 496.2 / 21.4 |
| `hf_ecmp` | 2,055 | 244.3 / 18.4 | 499.3 / 4.6 |
| `hf_resolver` | 603 | 316.8 / 15.7 | 450.0 / 4.9 |
| `hf_lookup_fe` | 376 | 907.8 / 21.6 | 945.3 / 6.9 |

The other units (planner, push engine, chunk allocators, arrays, register
file, scrubber and error log) have not been laid out, nor the level stages of
levels 24 to 64.
`make gls` runs the test `smoke` and a reset from an unknown state on the
synthesized netlist of the whole reduced configuration. The netlist run
leaves out the top-level assertions, which name RTL signals inside the block,
and relies on the scoreboard. Tests that fail,
targets missed and
features not yet built are listed, each with its reason, in
`dv/known_issues.list`.

## Limitations

- A double-bit error in a live word stays until the block is reset and its
  tables are reloaded. The word's data cannot be recovered, and the command
  set has no raw write that could replace it. Until then every lookup that
  uses the word returns ERROR and every command whose path or range contains
  it fails with ECC_ERROR. The error log names the word, so software can tell
  which prefixes are affected. A double-bit error in a word of a free chunk is
  rewritten by the scrubber (interface specification, section on error
  handling).
