=========================
Henna-FIB top-level tests
=========================

.. sectnum::

Testbench
=========

The top-level testbench drives ``hf_top`` through its ports only and checks
every result and completion against a transaction-level reference model. It
is a plain class-based SystemVerilog testbench with one top module
(``tb_top``). The test is chosen with ``+TEST=name`` and the seed with the
simulator's seed option and ``+SEED=n``. The same sources build in Verilator
for line and branch coverage.

The components are listed below.

======================= ======================== ===============================================
Component               File                     Job
======================= ======================== ===============================================
Signal bundle           ``hf_dut_if.sv``         Top-level signals, cycle count, edges since
                                                 reset release
Packet source           ``hf_lookup_src.svh``    One lookup per clock with uniform, targeted,
                                                 zero-low-bit and bank-hammering keys,
                                                 idle-slot patterns, and one probe key at a
                                                 chosen edge
Control CPU             ``hf_cpu_bfm.svh``       Command bursts on the window, register reads
                                                 and writes, completion drain on the interrupt
Register map            ``hf_tb_regs.svh``,      Every offset, field and code read from the
                        ``hf_regs_dpi.c``        software header through DPI-C
Route tables            ``hf_route_gen.svh``     Backbone-like IPv4 and IPv6 prefix mixes from
                                                 the seed
Reference model         ``hf_ref_model.svh``     Per-length prefix sets with one version per
                                                 command, next hops, ECMP, statuses, pool use,
                                                 readback values, interrupt causes, error
                                                 records and counts of injected upsets, and the
                                                 bank and row of each level-16 word
Scoreboard              ``hf_scoreboard.svh``    Results against the versions inside each
                                                 lookup's flight window
Assertions              ``hf_top_sva.sv``        Handshakes, reset, latency and idle slots
Cover points            ``hf_coverage.svh``      Covergroups of the test plan, sampled from
                                                 monitored transactions
Tests                   ``hf_tests.svh``         Directed, random, reset and measurement tests
Overlap tests           ``hf_tests_overlap.svh`` Dependent commands in flight together, walk
                                                 restarts, modify rates below /24, /8 change,
                                                 pool and free-chunk cases
Error log tests         ``hf_tests_errors.svh``  Upsets behind a queued repair, double-bit
                                                 records of command reads and read-modify-writes
Hammer and train tests  ``hf_tests_hammer.svh``  Idle slots of a hammered bank against reads of
                                                 other banks, trains of queued writes to one
                                                 array
Bound tests             ``hf_tests_bounds.svh``  A hammered head behind a range's reads, sweep
                                                 reports and repairs in flight, timed from the
                                                 memory models' access monitor
Update path tests       ``hf_tests_update.svh``  Walks through chunks that the previous
                                                 command created, chunks reused as soon as they
                                                 are reclaimed, a full command FIFO behind a
                                                 hammered range change, level-16 upsets swept
                                                 and rewritten together
======================= ======================== ===============================================

Running
=======

``dv/run_tests.py`` runs every test in ``dv/tests/tests.list`` and the unit
tests in ``dv/tests/unit.list``. Each line of the test list gives the name,
the configuration (``full`` or ``reduced``), the seed and an optional time
limit in seconds. A name may carry a suffix after a dot (``random_mixed.2``)
to run one test with several seeds. The simulator command is taken from the
``HF_SIM`` environment variable, which the build's make include sets (see
``tools/``). Logs are written to ``build/dv/<name>/sim.log``.

A test passes only when the simulator exits with 0, its log contains the
line ``TEST PASSED``, and the log contains no error, fatal or assertion
report. A time-out, a crash or a missing pass line is a failure. A unit test
passes on ``TEST PASSED`` or on a line ``PASS`` with the same conditions.

Failing tests that are understood are listed in ``dv/known_issues.list``,
one per line with the reason. They do not fail the run, and a listed test
that passes is reported so that the list can be trimmed. Any other failure
makes the runner exit with 1.

The same lists run in Verilator with ``--sim verilator``. The runner builds
one model per testbench and configuration under
``build/dv/verilator/models/`` and runs each test from it in
``build/dv/verilator/<name>/``. A failure of Verilator alone is listed as
``verilator.<name>``, and a failure listed under the test's own name stands
in both simulators. A Verilator run that passes while its test is listed
under its own name is reported as such, because the listing may still hold
for the other simulator. A bench listed as ``verilator.<name>`` with a reason that
starts with "not built" is neither built nor run in Verilator. Verilator simulates in two states, with every
register and memory starting at 0.

The runs of ``dv/tests/random_start.list`` start every register and memory of
the design at random values instead, with ``--random-start``. The regression
simulator then runs ``hf_top`` in two states from a random state drawn from
the seed (``HF_SIM_RANDOM_START`` in ``tools/``), and Verilator runs with
``+verilator+rand+reset+2`` and the seed. The testbench asserts ``rst_ni``
with a falling edge before the first clock edge, so these runs check that no
output and no result depends on a value that reset does not set. ``make
test`` runs this list in both simulators. ``--random-start-list`` adds the
runs of such a list to the runs of the test list, in one pool.

The runner starts the longest runs first, by the time of their last run or
else by their limit. ``--config`` sets the configuration of every run in
place of the one its list gives. When make starts the runner with several
jobs (``make -j``), each build and each run takes one of make's job slots,
so that runners started side by side share the cores.

The seed sweep runs the random and hammer tests of ``dv/tests/sweep.list``
on further seeds, outside CI. ``--seeds N`` runs each test of a list on the
N seeds that follow its list seed in steps of 1,000, as ``<name>.s<seed>``.
``make sweep`` runs ten such seeds of each test in Verilator and three in the
regression simulator, three runs at a time (``SWEEP_JOBS``). A failing sweep
run is listed under its own name, such as ``verilator.random_hammer.s2103``.

``dv/tests/unit.list`` gives the name, top module and file list of each unit
test, and optionally its configuration. ``dv/tests/tests_long.list`` holds
the runs that are too long for every landing, such as the modify rate over
100,000 commands, and is run with ``--list``.

Checking
========

Results
-------

Every accepted lookup is recorded with its sampling edge. Each result must
arrive exactly 32 edges later, in order and with the lookup's tag. The
result's action, adjacency and length must equal the longest match of a
table version that existed inside the lookup's flight window, resolved
through the next hop, group and bucket of that same version.

Version k is the table after command k. Its earliest start is the edge at
which the command's fourth beat was accepted, and its end is no later than
the read of the next command's completion. For a lookup sampled at edge t,
the candidates run from the newest version whose completion was read by t to
the newest version whose command was accepted by t+32. Only versions changed
by a command whose prefix covers the key, or by a table write, are evaluated
again. Lookups sampled before ``INIT_DONE`` was seen may also return DROP
with length 0, and a ``TABLE_CFG`` write is taken as in force from its first
handshake up to the edge after its write response.

Completions
-----------

Every command completes once, in command order. The tag, opcode and status
must equal the model's prediction, and so must the data of a readback. Where
the value of a readback depends on which chunk the block chose (chunk IDs in
pivot entries), the field is masked and the ID is checked to lie inside the
pool. Window write responses are matched by burst ID, and read bursts must
return ``cmd_arlen_i`` + 1 SLVERR beats with data 0 and ``cmd_rlast_o`` on
the last. A write address accepted while an earlier burst still waits for its
write response is reported, because the window handles one burst at a time.
On the register port, a read must be answered in the cycle after its address
is accepted, and a write response must follow within two cycles of the later
of its address and data handshakes.

Waits
-----

No test waits a fixed number of cycles for its commands. A wait for a
completion or for the testbench to go idle fails only when no completion has
arrived for four times the longest budget among the commands queued or
outstanding. Every command has the budget of a /0 change (Henna-FIB interface
specification, section "Timing budgets"), and a route change shorter than the
level-16 stride has 8 cycles more for each level-16 word that its prefix
covers. Completions arrive in command order, so a long queue passes as long as
its commands keep completing.

Assertions
----------

The concurrent assertions bound into ``tb_top`` are listed below.

======================== =====================================================
Assertion                Rule
======================== =====================================================
``a_reset_quiet``        Every transfer output and ``irq_o`` low while
                         ``rst_ni`` is low
``a_window_ready_late``  No window ready before edge R+3
``a_csr_handshake_late`` No register handshake before edge R+3
``a_known_*``            ``irq_o``, every handshake output and a valid result
                         are never X
``a_result_latency``     ``result_valid_o`` equals the lookup accepted 32
                         edges earlier, counting lookups from edge R+2
``a_result_tag``         The result tag equals that lookup's tag
``a_idle_slot``          The packet source leaves an idle slot in every 128
                         cycles
``a_update_access``      While a command is pending, a command access
                         (planner read, queued, cleaning or root header
                         write, sweep read, completion) within 1,024 cycles
``a_update_write``       While a command is pending, a write or completion
                         within 263,168 cycles
``a_cmd_*``, ``a_csr_*`` Subordinate responses held until their handshake,
                         response codes OKAY or SLVERR, window reads SLVERR
``a_tb_*``               The testbench's own requests held until accepted
======================== =====================================================

Tests
=====

Each test ends with the scoreboard totals and the lookup latency. The tests
and their cover points are listed below.

========================== ============================================ ===============================
Test                       Checks                                       Cover points
========================== ============================================ ===============================
``smoke``                  Initialization, one next hop, one /8, one    First command, first hit
                           lookup stream
``prefix_lengths``         Every length /0 to /32 and /33 nested on     Every length added, modified
                           one base in an IPv4 table, /0 to /64 and     and deleted in each family and
                           /65 in an IPv6 table, and lengths at and     table, BAD_ARG one bit past
                           one past each level spread in the other two  the width
                           tables, added, modified and deleted
``split_deep``             /32 added under a /16 leaf with lookups      Split over two levels, collapse
                           streaming through the /16                    back to level 16
``delete_replacement``     Deletes whose replacement lies inside and    Replacement inside, above,
                           above the level, at levels 24, 32 and 48     none
``modify_pivot``           Modify of routes held in child headers       Pivot routes at levels 16, 24
                           (/24 over a /32, /16 over a /24, /8)         and IPv6 /32
``status_codes``           Duplicate add, absent delete and modify      EXISTS, NOT_FOUND
``hidden_prefix``          /23 hidden by two /24s, then add, modify     OK with no change, uncovering
                           and delete of the /23                        by delete
``hidden_deep``            /24 hidden by two /25s, added, modified and  Replacement above level 32
                           deleted twice, then uncovered at level 32
``dependent_pairs``        Add then delete, add /32 then modify its     Commands on one word and one
                           /24, add-modify-delete, in one burst         path back to back
``nh_reuse_hammer``        Next-hop rewrite right after the route       Old index never seen with new
                           moves off it, level-16 bank hammered         content, delete then reuse
``ecmp_resize``            New buckets, then group switch, ten times,   Bucket selection by hash,
                           then count 0                                 ERROR for count 0
``default_flap``           Delete and add /0 with level-24, 32 and 48   Headers with no route filled
                           chunks present, IPv4 and IPv6                by a /0 add
``default_modify_deep``    Modify of /0 seen through the headers of     Header push below inheriting
                           level-24 and 32 chunks (IPv4) and of every   pivots
                           level to 64 (IPv6)
``no_space``               Level-56 pool filled, then an add that       NO_SPACE, pool counts
                           needs level 48 and 56, then a free chunk     restored, retry OK
``bad_args``               Every BAD_ARG case and undefined opcodes     BAD_ARG, BAD_OPCODE,
                                                                        CMD_FAILED
``readback``               Level-16 to level-64 entries and headers     Every array code
                           along a /64 path, root, next hop, group,
                           bucket
``barrier``                Adds and deletes then a barrier, pool        Reclaim finished at the
                           counts read at once                          barrier
``window_backpressure``    600 commands written during initialization   CMD_FIFO_FULL, ``cmd_wready_o``
                                                                        low, nothing lost
``cpl_fifo_full``          300 commands with the completion FIFO not    CPL_FIFO_FULL, planner holds
                           drained                                      commands
``window_protocol``        Commands across bursts, partial strobes,     SLVERR, WIN_ERROR, read
                           beat size 2, read bursts                     bursts
``cpl_pop_empty``          CPL_LO and CPL_HI reads on an empty FIFO     Empty pop removes nothing
``csr_regs``               Reset values, read-write fields, byte        Every register offset of the
                           strobes, unmapped addresses, counters and    header read and written,
                           COUNTER_CLEAR, then two writes to each       every register unchanged and
                           read-only register with completions waiting  neither FIFO popped by a write
                           and an error record logged                   to a read-only register
``irq_causes``             Each cause set, masked, written with 1       Every cause in ``INT_STATUS``
                           with and without byte strobe 0, and raised   and ``irq_o`` against the model
                           again (INIT_DONE by a second reset, ERRLOG
                           by upsets in a hot level-16 word)
``irq_win_error_read``     Read bursts on the command window, with      WIN_ERROR set by each read
                           WIN_ERROR enabled and cleared between them   burst, against the model
``ecc_double_chunk``       Double-bit upset in a level-16 chunk-ID      ERROR action in both families,
                           entry of an IPv4 table, then of an IPv6      ECC_ERROR status, error log
                           table
``ecc_single``             Single-bit upsets in entries, headers and    Correction, ERR_SINGLE,
                           next hops                                    one log record per word
``ecc_log_overflow``       Twenty single-bit upsets found by the        ERR_OVFL, 16 records, source
                           scrubber with the log not read               and array fields
``collapse_reuse``         Level-24 pool filled but one chunk, then     ADD waits for a reclaimed chunk
                           delete of the /24 holding it and an add of   and never gives NO_SPACE, no
                           a /24 under another /16 in one burst, 20     key of the old /16 reaches the
                           times                                        new route
``link_before_fill``       Splits to level 24 and 32, one or two        No result of a chunk linked
                           levels per command, with the new entry's     before its entries are written
                           banks hammered
``read_inside_window``     Modify away and back in one burst at levels  Second command inside the first
                           16, 24 and 32, with the lookup port idle     one's read latency, original
                           and busy, then add and delete of one /32 in  next hop and no /32 left, read
                           one burst with ``SCRUB_RATE`` 1              back against the model
``copy_behind_read``       Single-entry modify of a /24 followed in     Modified lane kept by the
                           the same burst by a split of another lane    split's word write
                           of that word, bank hammered on odd rounds
``scrub_churn``            2,000 mixed commands on loaded IPv4 and      One record per upset word,
                           IPv6 tables with ``SCRUB_RATE`` 1 and a      ERR_SINGLE bounded by the upsets,
                           single-bit upset every 20 commands in the    every quiet word repaired, no
                           entry, header and resolver arrays            repaired word logged again
``hammered_upset``         Single-bit upset in a level-16 word, then    One record and ERR_SINGLE of 1,
                           in a level-24 word, that every lookup reads  word repaired, no record from a
                                                                        later readback or scrub
``errlog`` (listed as       Single-bit upset in a hammered level-16      One record and one count per
``errlog.repeat_upset``)   word, and again 64 cycles after its repair,  upset, the persistent error
                           then a double-bit upset in an unused group   logged once over several passes
                           word under ``SCRUB_RATE`` 1, a single-bit    and again after another record,
                           upset in another group word, a group write   a new error logged once the
                           over the failing word and a new double-bit   rewritten word was scrubbed
                           upset in it                                  clean
``errlog_rewrite``         Single-bit upset of a hammered level-16      The record and one count in the
                           word at a random point of a modify that      log 72 cycles after the upset,
                           rewrites the word, then a further modify,    against the model, no record
                           16 rounds or more, until the command's       after the further modify
                           write has removed the upset before its
                           repair in four of them
``errlog_hold_upset``      Single-bit upset of a hammered level-16      Two records and ERR_SINGLE of 2
                           word and a second one 1 to 63 cycles (one    against the model in every
                           round 100) after the first one's repair,     round
                           16 rounds
``errlog_queued_rewrite``  Single-bit upset of a hammered level-16      Two records and ERR_SINGLE of 2
                           word at a random point of a modify, and a    against the model when the
                           second upset of another bit in the cycle     command's write came first, one
                           after the command's write whenever that      record otherwise, 16 rounds or
                           write came before the first upset's repair   more until four such rounds
``errlog_double_sources``  Double-bit upset in a level-16 word that no  ECC_ERROR, a double-bit record
                           lookup reads, walked by an add, then         of source 1 (command read), then
                           double-bit upsets at random points of        one record per upset that a read
                           modifies of /16 routes, in the lane beside   found, of source 1 or 3, a
                           the route, each in a fresh word, with the    source-3 record in some round,
                           word's bank hammered in another row          ERROR from lookups of both lanes
``sweep_upsets_together``  Single-bit upsets in two rows of every       One record per upset and
                           level-16 bank of table 0 that no lookup      ERR_SINGLE of 16 against the
                           reads, found together by the sweep of a /0   model, ERR_OVFL 0
                           add
``freelist_upset``         Single-bit, then double-bit upset in the     Correction, ECC_ERROR or another
                           level-24 free-list entry that a split pops   chunk, no chunk linked twice
``free_chunk_double``      Double-bit upsets in two entry words of the  One double-bit scrubber record
                           next free level-24 chunk, ``SCRUB_RATE`` 1,  per word, no ERR result, clean
                           and a split that takes the chunk once the    readback of the chunk's words
                           scrubber has logged both words
``random_mixed``           Loaded IPv4 and IPv6 tables, 3,000 mixed     Every opcode under load
                           commands, random keys with idle bursts
``random_hammer``          1,000 mixed commands with one bank per       Updates in hammered banks
                           level hammered
``sweep_hammered_scrub``   A modify and a delete of /0 with one         Both complete, and a /24 add
                           level-16 bank hammered and ``SCRUB_RATE``    queued behind each after it;
                           1, over 24 level-24 chunks that inherit the  the sweep is not starved by
                           default                                      the scrub
``sweep_report_bound``     Single-bit upset in a level-16 word that no  Error interrupt within 64
                           lookup reads, then a /0 modify over 448      cycles of the sweep's read of
                           inheriting level-24 chunks, with every       the word (``sweep_report_delay``
                           lookup through the chunks of one header      gives the worst), one record
                           bank, four rounds                            and one count, word corrected
``sweep_scrub_in_flight``  Single-bit upset in level-16 word 0 of       Sweep started between the
                           table 0, found by one probe lookup, and a    repair's read and write in some
                           /0 modify, moved against the probe each      round, no access of the bank
                           round from the delays seen until the sweep   in that time, one record and
                           starts while the repair is in flight         one count per round, word
                                                                        corrected and read back
``random_dense``           Every prefix under one /16, so commands      Restarts of overlapped
                           meet on the same words                       commands
``random_dense6``          Every prefix under one IPv6 /32, lengths 33  Header pushes through several
                           to 64                                        levels
``random_scrub``           The mixed stream with the scrubber at its    Repair beside command writes
                           highest rate and single-bit upsets in live
                           entry words
``reset_traffic``          Reset with commands and lookups in flight,   Reset in mid-command, reset
                           a second reset during initialization         in initialization
``reset_first_access``     Reset asserted between clock edges in mid-   Outputs low at the next edge,
                           traffic, first requests from edges R+1, R+2  no result for the R+1 lookup,
                           and R+3, a register read and a register      the R+2 lookup's result at R+34
                           write                                        as the model gives, handshakes
                                                                        at R+3 and the first write
                                                                        beat after its address
``meas_*``                 Budgets under Measured targets               MEASURE lines
========================== ============================================ ===============================

Overlapped commands
===================

The planner keeps up to eight commands in flight, so the tests below send
dependent commands back to back, in one burst or in a continuous stream, and
check every lookup against its flight window and every status and readback
against the model. They are kept in ``hf_tests_overlap.svh``.

The window of ``random_overlap`` and ``random_overlap6`` is a parameter, the
number of commands in flight, which is 8 unless ``+PLAN_DEPTH=n`` is given.
The tests keep 64 beats per command in flight queued at the window, so the
command FIFO stays fed between the periodic path checks, and their trains of
walked commands are as long as the window, so every walk slot is filled by
each train and taken again by the next. Slot use is not observed at the ports, so this holds by the
construction of the stream.

Each directed restart test repeats its case in 8 rounds. In every second
round a modify of a /16 pivot over 40 inheriting level-32 chunks goes first,
so that the plan of the oldest command is held by its header push while the
younger commands are walked. The older command writes the entry lane that the
younger one decides from, so the case forces a restart whether read records
are kept per word or per lane, and the test fails when ``PLAN_RESTARTS``
rises by less than the number of such rounds. The tests are listed below.

================================ ============================================ ===============================
Test                             Commands                                     Checks
================================ ============================================ ===============================
``random_overlap``               300 groups of dependent commands under four  Every status and readback,
                                 /16s of one level-16 word, streamed: lanes   lookups, pool counts against
                                 of one word, parent and child, a split then  the specification's pools
                                 a modify under the new chunk, modify then
                                 delete, next-hop writes behind modifies,
                                 failing commands behind one that succeeds,
                                 readback behind a modify of the same word, a
                                 barrier in the middle, a multi-word range
                                 ahead of commands inside it, and in one
                                 group of four a train of walked commands as
                                 long as the planner's window, in which
                                 command i and command i + d meet on one
                                 word, d stepping from 1 to the window less
                                 one
``random_overlap6``              The same in an IPv6 table, with /40, /48 and Header pushes under overlapped
                                 /56 in place of /16, /24 and /32             commands
``restart_walk16``               /16 route added over, or deleted from, a     Restart on the level-16 walk
                                 pivot, then a modify and an add that walk    word, paths read back
                                 through that pivot
``restart_walk24``               The same one level down, a /24 over a        Restart on a deeper walk word
                                 level-32 pivot and /32 commands below it
``restart_range``                Three commands on one /24 entry (modify,     Restart on the range word, last
                                 modify, modify or modify, delete, add), then next hop kept
                                 a neighbour in the word
``restart_split_link``           An add that splits under a /16 leaf, then a  Restart on the link write, one
                                 modify of the /16 and a readback of its      chunk linked
                                 entry or a second add under it
``restart_collapse_unlink``      A delete that collapses the only chunk under Restart on the unlink write,
                                 a /16, then a modify of the /16 and a        leaf with the new next hop
                                 readback of its entry or an add under it
``restart_slot_reuse``           Add of 10.1/16 ahead of a modify that walks  Bystander routes unchanged,
                                 through it and four modifies under another   ``PLAN_RESTARTS`` rises
                                 /16, 200 rounds, lookup port idle then busy
``copy_behind_read_stream``      The modify and split pairs of                Modified lanes kept, paths read
                                 ``copy_behind_read`` on 16 /16s streamed,    back
                                 then modifies with collapses, then splits
                                 ahead of modifies
``read_inside_window_stream``    The away-and-back modifies and the /32 add   Original next hops, no /32 left
                                 and delete pairs of ``read_inside_window``,
                                 streamed
``collapse_after_cover_modify``  Cover (/8 or /0) added, a /24 added under    Level-16 entry and root header
                                 it, the cover modified and the /24 deleted,  against the model
                                 then a barrier, in one burst
``split_after_cover_modify``     The same with a /32 add that splits instead  Header of the new level-32
                                 of the delete                                chunk
``root_readback_behind_change``  Modify, delete or add of /0, up to three     Root header data
                                 single-entry modifies and a root header
                                 readback in one burst
``push_fanout_deep``             /24 over 64 inheriting level-40 chunks, each Every level-32, 40 and 48
                                 over an inheriting level-48 chunk, changed   header on the paths
                                 under uniform then hammered lookups, then
                                 the same under /0
``add_delete_rmw_window``        Add and delete of one /24 in one burst, 200  Entry inherited after every
                                 rounds, the bank of its word hammered on odd round
                                 rounds
``read_inside_window_restart``   The away-and-back modifies of                Original next hops,
                                 ``read_inside_window`` at levels 16, 24 and  ``PLAN_RESTARTS`` rises
                                 32
``same_cycle_restart``           Modify away and back of a /16, a /24 and a   Final next hop every round
                                 /32 with 0 to 40 dropped window beats
                                 between the two, three times each, lookup
                                 port idle then busy
``readback_behind_push``         Modify of a /8 (then /0) over an inheriting  Header data of the pushed chunk
                                 level-32 chunk, up to two modifies elsewhere
                                 and a readback of that chunk's header, in
                                 one burst
``split_behind_push``            Modify of an IPv6 /24 over chunks at levels  Routes through the new chunks,
                                 32 to 48 and a /56 add that splits under an  paths read back
                                 inheriting level-40 leaf, then the IPv4 form
                                 with /0 and a /32
``split_then_modify_hammer``     An add that splits under 10.1/16 and a       Statuses in order, lookups of
                                 modify of the new /24 in one burst, every    the /24 in their flight window
                                 key under 10.1/16 so that its level-16 bank
                                 is hammered, 100 rounds
``restart_fanout``               With the back held by a header push, an add  ``PLAN_RESTARTS`` rises by at
                                 or delete of a /16 in lane 0 of one level-16 least two in every round, one
                                 word and six /24 adds under pivots in lanes  count per restarted walk, paths
                                 1 to 3 of that word, 8 rounds                read back
``slot_wrap_hammer``             A modify of 10.70/16 whose level-16 bank     Statuses and completions in
                                 every lookup hammers, then 10 to 13 modifies order, level-16 readback
                                 of /16s in other banks, a readback of the    against the model, paths read
                                 held entry and a second modify of it, 24     back
                                 rounds, so the commands behind the held
                                 write wrap every slot of the window
``no_space_inflight``            Level-56 pool exhausted, then /64 adds that  NO_SPACE, pool counts after
                                 need chunks at levels 32 or 24 to 56,        each add, retry OK after a
                                 between modifies, with half the lookups      delete
                                 under the same /16s
``free_chunk_double_last``       Double-bit upset in a word of the only free  No ERR result, clean readback,
                                 level-64 chunk, ``SCRUB_RATE`` 1, and an add one double-bit scrubber record
                                 that takes the chunk 0, 5 or 30 cycles after per upset, none on a later pass
                                 the scrubber's record, its route in another
                                 word
================================ ============================================ ===============================

Hammered banks and write trains
===============================

The idle-slot tests hammer one level-16 bank, and in the /24 form one
level-24 bank as well, with a lookup in every cycle but one idle slot in 128.
A target command writes the hammered banks, and the seven commands behind it
read other banks of the same arrays. Each command behind the target is sent as
a burst of its own, and the packet source places an idle slot a fixed offset
after its last beat and 125 cycles after the slot before. The offset
steps from 3 to 50 cycles over 48 rounds, so that in some round the walk read
of every command behind is offered in the cycle before an idle slot, whatever
the walk's read latency. The target's time runs from its last beat to the
interrupt.

An access that waits for a hammered bank is granted at the bank's next idle
slot (Henna-FIB microarchitecture, Bank scheduler), so each access in a
hammered bank may add one idle period of 128 cycles to the time of a command.
A /16 modify makes three accesses in its bank (the walk read, and the read
and write of its read-modify-write). Its limit is therefore the 400 cycles of
a single-word change (Henna-FIB interface specification, Timing budgets) plus
3 × 128 cycles, 784 cycles. The /24 insert is held to the specification's
hammered limit of 1,200 cycles.

The write trains send many commands that write one chunk's array in one
burst, so that the queued writes of that array are granted back to back.
Four focus chunks are used: IPv4 level 24 (under 10.1/16) and level 32
(under 10.2.0/24), and IPv6 level 40 (under 2001:db8::/32) and level 48
(under 2001:db8:7700::/40). Each holds an anchor route in its last entry, so
the chunk and its ID stay in place. A train draws its commands from lanes of
one word, the next words of the chunk, a modify followed at once by a
readback of the same entry, ranges of two to eight entries, the pivot route,
commands that fail with EXISTS or NOT_FOUND, and range changes of /1 to /15
in the focus table (70% of them /12 to /15, 4% /1 to /5), over the focus or
elsewhere. Lookups of tables 0 (IPv4) and 1
(IPv6) run in every cycle but the idle slot, 90% of them under the pivots.

The tests below are kept in ``hf_tests_hammer.svh``, except
``hammer_insert24_behind_range``, which is kept in ``hf_tests_bounds.svh``.
That test has no offsets. It sends the insert and the /1 behind it in one
burst after an idle slot, and logs the reads of the /1's rows that the access
monitor sees in the hammered bank before the insert's level-16 write.

===================================== ============================================ ===============================
Test                                  Commands                                     Checks
===================================== ============================================ ===============================
``hammer_modify16_reads_before_slot`` A /16 modify in the hammered level-16 bank,  Every target within 784 cycles
                                      then seven /16 modifies in other banks, one  (``modify16_reads_before_slot``
                                      round per offset                             gives the worst), paths read
                                                                                   back
``hammer_insert24_reads_before_slot`` A /24 insert that takes a new level-24       Every insert within 1,200
                                      chunk, its level-16 and level-24 words in    cycles
                                      the hammered banks, then seven /24 modifies  (``insert24_reads_before_slot``
                                      in other banks of both arrays, one round per gives the worst), paths read
                                      offset                                       back
``write_train``                       Eight rounds of one 24-command train per     Every status and readback
                                      focus chunk, with range changes from the     against the model, lookups,
                                      fifth round                                  entries of each focus read
                                                                                   back after each round
``random_write_train``                150 trains of 8 to 32 commands on a random   The same, the focus read back
                                      focus with range changes, a quarter of them  every 16 trains and at the end
                                      followed by an 8-command train on another
``hammer_insert24_behind_range``      A /24 insert that splits under a /16 leaf in The insert within 1,200 cycles
                                      the hammered level-16 word, and an add of    (``insert24_behind_range``),
                                      128.0.0.0/1, whose range holds 1,024 rows of paths read back
                                      that bank, in one burst
===================================== ============================================ ===============================

Update path
===========

The tests below stress the update side of the block where its stages hand
work to each other in back-to-back cycles: the child header rewrites of one
command against the walk of the next, the reclaim of collapsed chunks against
the adds that pop them, the window's writes into a full command FIFO, and the
level-16 sweep against commands that write the words it reports. Every status,
readback and lookup is checked against the model as in the other tests. Each
test takes ``+ROUNDS=n`` to shorten or lengthen its random part, and the
hammered phases use one random bank of every level. They are kept in
``hf_tests_update.svh``.

================================ ============================================ ===============================
Test                             Commands                                     Checks
================================ ============================================ ===============================
``chain_split_walks``            24 rounds. An IPv6 /64 that builds a chain   Entries and headers along every
                                 of new chunks to level 64, then in the same  path against the model, pool
                                 burst a sibling /64, a /60 range, a modify,  counts every fourth round and
                                 a /56, a /48 and a /44 over the chain, and a at the end
                                 /64 under another /48 entry. An IPv4 /32
                                 under a /16 leaf that splits two levels,
                                 with a /28, a second /32, a /24 and a /16
                                 modify behind it. Every route then deleted
                                 in one burst, deepest first, and in two
                                 rounds of three a new chain built at once
                                 in the chunks just freed. Odd rounds
                                 hammered
``collapse_refill_tight``        Level-56 pool filled with /56 and /64 routes Status of each add against the
                                 until one chunk is free, then 40 bursts of   model (OK when a chunk is being
                                 one to six deletes, each followed at once by reclaimed, NO_SPACE when the add
                                 an add (one in eight placed ahead of it) and goes first), paths and pool
                                 a modify of the new route. Every fourth      counts every fifth burst, more
                                 burst starts with two adds that take the     adds on reclaimed chunks than
                                 last chunk and find the pool empty, and      bursts, NO_SPACE at least once
                                 every third burst is hammered
``fifo_fill_hammer``             Two batches of a /6 add, modify or delete    CMD_FIFO_FULL with a level of
                                 followed by 600 commands on one /16 in the   512, ``cmd_wready_o`` low in
                                 hammered level-16 bank (route commands of    every batch, every completion
                                 /17 to /32, /16 modifies, readbacks,         in order, path and pool counts
                                 next-hop writes, barriers), in bursts of 1   read back
                                 to 256 beats with write responses taken
                                 late. The hammer is lifted about 3,000
                                 cycles after the FIFO is seen full
``sweep_upset_rewrite``          Eight rounds on their own /8. Single-bit     Statuses (ECC_ERROR for a /8
                                 upsets in two level-16 words that hot keys   change or a command on a
                                 read, and in odd rounds a double-bit upset   double-bit word), ERROR results
                                 in a third word, then a /8 change or a /0    of that word, every record
                                 modify, delete or add, followed in the same  naming an upset word, each
                                 burst by modifies, adds, a split, a delete   single-bit upset logged or lost
                                 and a readback in each upset word            and counted at most once, and a
                                                                              final /0 sweep that logs no
                                                                              single-bit error
================================ ============================================ ===============================

Telemetry
=========

Every figure of the telemetry page is checked against figures that the
reference model forms from its own completions, in completion order. The
environment's ``tel_check`` writes ``SNAPSHOT``, reads the whole page and
compares every table's ROUTES, CHUNKS and event counts, CMD_DONE,
CMD_FAILED and the next-hop, group and bucket write counts with the model,
RETIRED with the upsets the test has injected, FREE with ``POOL_FREE``, and
checks the pool identity with every AWAITING at 0. Entry-word and header
writes and LATENCY_MAX are held to bounds the model can state. The random
and hammer tests call it behind every barrier, with no later command sent
until it is done, and ``hf_top`` asserts the pool identity in every test
while the block is idle. The directed tests below are kept in
``hf_tests_telemetry.svh``.

================================ ============================================ ===============================
Test                             Commands                                     Checks
================================ ============================================ ===============================
``tel_failed_status``            Commands failing with NO_SPACE, ECC_ERROR    FAILED of the command's table
                                 (poisoned level-16 word), BAD_ARG (three     rises by one, CMD_DONE and
                                 kinds), EXISTS, NOT_FOUND (two kinds) and    CMD_FAILED as the model, every
                                 BAD_OPCODE in each table, each between two   other figure unchanged, pool
                                 snapshots and followed by a barrier          identity
``tel_covered_aggregate``        10.0.0.0/23 with its two /24s in three       ROUTES, ADDS, DELETES,
                                 orders, deletes of each, and a DELETE of a   CHUNKS_L24 and FAILED against
                                 /23 never added, a barrier after each        the test's own count after
                                                                              every barrier, ROUTES negative
``tel_freelist_retire``          A double-bit upset two free-list entries     ECC_ERROR, RETIRED + 1, FREE
                                 ahead, then ADDs that pop it and the next    - 1, LOW_WATER not above FREE,
                                 entry                                        FAILED + 1, pool identity
``tel_counter_carry``            Lookups counted through 256, 512, 4,096 and  Every LOOKUPS read fits one
                                 65,536 with reads landing on each cycle      fixed count and read delay,
                                 around each carry, and 600 NH_WRITEs with    every snapshot of CMD_DONE is
                                 snapshots around CMD_DONE 256 and 512        coherent with NH_WRITES and
                                                                              never goes down
``tel_snapshot_race``            SNAPSHOT and COUNTER_CLEAR writes swept      Every snapshot shows a
                                 over 17 cycles around a completion's entry   completion whole or not at
                                 into the completion FIFO, for an ADD and a   all, and the snapshot and the
                                 DELETE                                       clear change sides at one offset
``tel_churn``                    Route commands in batches inside churn       CHURN_LAST and CHURN_MAX
                                 intervals of 2 to 4 steps, an empty          against the test's own count
                                 interval, a rewrite while running, 0 while   per interval
                                 running, and a clear inside an interval
``tel_reset``                    Resets in mid-traffic and alone, a page      0 in every figure and shadow
                                 read or a SNAPSHOT as the first transfer     but LOW_WATER (the pool size),
                                 after each                                   SLVERR on the page's holes
``tel_latency_modify_short``     5,000 single-entry modifies as               LATENCY_MAX between the
                                 ``meas_modify_rate_short``, and 100,000 in   longest take-to-completion
                                 ``tel_latency_modify`` (long list)           time the command FIFO level
                                                                              shows and the longest time from
                                                                              a last beat to the pop
================================ ============================================ ===============================

A 32-bit event count cannot wrap, and LATENCY_MAX cannot saturate, within
simulation time at the top level. The unit test ``unit_telemetry`` drives
the unit's ports directly and checks both against its own model, with every
rule of the specification's table of effects, the churn edges, LOW_WATER,
the page map and the cycle count across a carry of its low part.

Coverage
========

``make coverage``, a step of ``make ci``, runs the test list, the unit tests
and the random start runs in Verilator, in the reduced configuration, and
reports the line and branch coverage of ``rtl/`` and the bins of the cover
points. Line and branch coverage must each reach 90%, and every bin of the
cover points must be hit. The method, the
exclusions and the outputs are described in ``dv/coverage/README.rst``.

The cover points of the tests above are the covergroups of
``dv/tb/hf_coverage.svh``, sampled from monitored transactions. They are
listed below.

=================== =========================================== ===================
Covergroup          Bins                                        Sampled from
=================== =========================================== ===================
``cg_command``      Every opcode, every status, and the         Completion matched
                    outcomes each opcode can have (for example  to its command
                    ADD with EXISTS, NO_SPACE, BAD_ARG)
``cg_route_ipv4``   ADD, DELETE and MODIFY crossed with every   Completion, OK or
                    length 0 to 32, and length 33               BAD_ARG
``cg_route_ipv6``   The same with lengths 0 to 64, and 65       Completion, OK or
                                                                BAD_ARG
``cg_route_table``  ADD, DELETE and MODIFY crossed with each     Completion, OK
                    table
``cg_readback``     Every array code                            READBACK with OK
``cg_result_ipv4``  Action, matched length by level to 32, one  Lookup result of an
                    or several candidate versions               IPv4 table that
                                                                matched the model
``cg_result_ipv6``  Action, matched length by level to 64, one  Lookup result of an
                    or several candidate versions               IPv6 table that
                                                                matched the model
``cg_register``     Every register offset, an unmapped one and  Register transfer
                    the telemetry page, crossed with read and
                    write, OKAY and SLVERR
``cg_interrupt``    Every interrupt cause                       INT_STATUS read
                                                                with the cause set
``cg_window``       Burst length, write with OKAY and SLVERR,   Window burst
                    read with SLVERR (a read is never answered
                    OKAY), ``cmd_wready_o`` low in a burst
``cg_errlog``       Record source crossed with single and       ERRLOG_LO read
                    double, array group
``cg_telemetry``    ROUTES negative, zero and positive, FAILED, Page read whole
                    LATENCY_MAX and CHURN_LAST zero and         after a snapshot,
                    nonzero, a retired chunk or none            once per table
``cg_reset``        Reset during initialization and with        Reset assertion
                    commands pending
=================== =========================================== ===================

Measured targets
================

The measurements are printed as ``MEASURE name value unit`` and fail their
test when the limit of the Henna-FIB interface specification, section
"Timing budgets", is missed. Unless the method says otherwise, the lookups
are uniformly random keys in the measured table at one per clock with one
idle slot in every 128 cycles, and the commands are sent back to back. The
measurements are listed below.

================================ ================================= =============== ==================================
Measurement                      Test                              Limit           Method
================================ ================================= =============== ==================================
``lookup_latency_min``, _max     every test                        32 cycles       Result edge minus lookup edge
``insert24_new_chunk``           ``meas_insert24``                 400 cycles      Last beat accepted to ``irq_o``,
                                                                                   worst of 20, uniform lookups
``insert24_new_chunk_hammered``  ``meas_insert24_hammer``          1,200 cycles    The same with the banks of the
                                                                                   insert hammered, one idle slot in
                                                                                   128
``default_route_change``         ``meas_default_change``           20,000 cycles   Delete, add and modify of /0 over
                                                                                   496 level-24 and 240 level-32
                                                                                   chunks
``change1_route``                ``meas_change_short``             none            Modify, delete down to /0 and add
                                                                                   of a /1 over a /8 and 64
                                                                                   inheriting level-24 chunks, worst
                                                                                   of three, a quarter of the
                                                                                   uniform lookups moved under the
                                                                                   /8 (``.full``: 1,024 chunks, long
                                                                                   list)
``change8_route_short``          ``meas_change_short``             20,000 cycles   Modify, delete down to the /1 and
                                                                                   add of the /8 of that run, over
                                                                                   120 level-24 and 240 level-32
                                                                                   chunks (``.full``: 256 and 3,584
                                                                                   chunks, long list)
``change8_route``                ``meas_change8``                  20,000 cycles   Modify, delete down to /0 and add
                                                                                   of a /8, worst of six, over 120
                                                                                   inheriting level-24 and 240
                                                                                   level-32 chunks, half the uniform
                                                                                   lookups under the /8 (``.full``:
                                                                                   256 and 3,584 chunks, long list)
``modify_rate_short``            ``meas_modify_rate_short``        16 cycles       5,000 single-entry modifies of
                                                                                   IPv4 /24 routes, mean
``modify_rate``                  ``meas_modify_rate``              16 cycles       100,000 single-entry modifies of
                                                                                   IPv4 /24 routes, mean (long list)
``modify_rate32_short``          ``meas_modify_rate32_short``      16 cycles       2,000 single-entry modifies of
                                                                                   IPv4 /32 routes, mean
``modify_rate32``                ``meas_modify_rate32``            16 cycles       100,000 of the same (long list)
``modify_rate48_short``          ``meas_modify_rate48_short``      16 cycles       1,500 single-entry modifies of
                                                                                   IPv6 /48 routes, mean, uniform
                                                                                   lookups in the IPv6 table
``modify_rate48``                ``meas_modify_rate48``            16 cycles       100,000 of the same (long list)
``modify_rate64_short``          ``meas_modify_rate64_short``      16 cycles       1,500 single-entry modifies of
                                                                                   IPv6 /64 routes, mean, uniform
                                                                                   lookups in the IPv6 table
``modify_rate64``                ``meas_modify_rate64``            16 cycles       100,000 of the same (long list)
``modify_rate_v6_short``         ``meas_modify_rate_v6_short``     16 cycles       4,000 single-entry modifies of
                                                                                   IPv6 /48 routes, mean, uniform
                                                                                   IPv4 lookups in another table
``modify_rate_v6``               ``meas_modify_rate_v6``           16 cycles       100,000 of the same (long list)
``modify_rate_v6_64_short``      ``meas_modify_rate_v6_64_short``  16 cycles       4,000 single-entry modifies of
                                                                                   IPv6 /64 routes, mean, uniform
                                                                                   IPv4 lookups in another table
``modify_rate_v6_sorted``        ``meas_modify_rate_v6_sorted``    16 cycles       4,000 single-entry modifies of
                                                                                   IPv6 /48 routes in key order, four
                                                                                   neighbours to a level-48 word,
                                                                                   uniform IPv4 lookups in another
                                                                                   table
``insert24_behind_range``        ``hammer_insert24_behind_range``  1,200 cycles    Last beat accepted to ``irq_o``,
                                                                                   a /24 insert ahead of a /1 add in
                                                                                   one burst, every lookup in the
                                                                                   insert's level-16 word
================================ ================================= =============== ==================================

The specification sets no limit for a change of a /1 to /15 route and gives
its expected time instead, T = 3.9 W + 2 C cycles for W level-16 words and C
inheriting chunks. ``meas_change_short`` prints T beside each of its two
figures (``change1_route_expected``, ``change8_route_short_expected``) and
fails only on the /8, which it holds to the /0 budget as ``meas_change8``
does.

A modify-rate run of 100,000 commands stops sending after 2,400,000 cycles,
so that it ends before the testbench watchdog. It then prints the rate over
the commands completed and fails, because a design that meets the limit needs
no more than 1,600,000 cycles.

The insert times are measured to the interrupt rather than to the
completion's entry into the FIFO, so they include the registered interrupt
delay and are an upper bound.
