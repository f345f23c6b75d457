===========================
Henna-FIB design review
===========================

.. sectnum::

Result
======

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and later by a second reading of the plan against
the requirements. The change to overlapped planning and to the push engine
rate was reviewed the same way before it was relied on. Every fault that
could be shown with a failing case is listed below with its severity, the
fix taken into the architecture, and the test or run that covers it. Tests
named here are in the regression (``make test``) unless another target is
named. A test that still fails is marked so, and is listed with its reason
in the known-issues list. The seven rows after the first seventeen come from
the review of that change, and their fixes are in the architecture. The two
rows after those come from the review of the change to eight commands in
flight with six walks, and their fixes are in the architecture. The eight
rows after those come from the review of the boundary rule between update
units and of the registered hazard check, head eligibility, emitter load,
push-engine inputs and completion FIFO that follow it. That review worked
reordered writes, a hazard in the added cycle, a drain counted short and a
full queue met a cycle late through the change cycle by cycle and could show
none of them. Its findings are paths and statements that the rule did not
yet cover. The last four rows come from the review of the read port's
response head register, which presents each planner read response a cycle
after it arrives and from which the front decides the walk's next read. That
review worked through the RTL cycle by cycle a write pushed in the added
cycle and the cycles around it, for the walk word and for the next read's
word, a response of a discarded walk, the back's replay and take, and writes
of the push engine and of cleaning, and it compared the ordering model's
read timing with the design. It found no failing case. The six tests of the
first of those rows pass on the change, one run each. Counted with a trace
in a copy of the RTL, those runs gave 33 pushes that marked a walk stale in
the cycle its word was presented, one of them with the next read followed
from that word (``random_overlap``). Two more marked a walk whose next read
waited in the front (``random_dense6``), and eight hit only the read passing
in their cycle. No directed test places a push in an exact cycle of these
cases, and a longer wait in the head register was argued from the records
and not traced. The last three rows are faults found after that change: the
first by tracing a stall of ``random_hammer``, the second by the unbounded
proof of the bank scheduler's contract, and the third by reading the
scrubber. Their fixes are in the architecture and the specification. The
last two rows were found by reasoning, and each now has a test that failed
before its fix (132,096 cycles against the 1,200 allowed, and 264 cycles
against 64) and passes after it. The three rows after those come from the
review of the telemetry plan, whose fixes are in the architecture (Telemetry)
and the specification (Telemetry). The five rows after those come from the
review of the reset branches and of the constraints that time the release of
the reset, whose fixes are in the architecture (Reset and initialization),
the specification (Reset behaviour) and the constraints. The reviewer checked
the release edges, assertion in every state of the synchronizer, removal at
the fast corner and the port drive and load, and found no fault there.

================================= ======== =============================== ===============================
Failing case                      Severity Fix                             Test or run
================================= ======== =============================== ===============================
A next-hop write in a free bank   high     LIVE writes wait for every LIVE ``nh_reuse_hammer``,
performed before an earlier                write of earlier commands       ``ecmp_resize``
delete's level-16 write in a
hammered bank, giving an
adjacency of no version
Adding /0 left chunk headers      high     headers rank by length, with    ``default_flap``,
without a route unfilled                   ``valid`` 0 below every length  ``default_modify_deep``
A range read missed a queued      high     planner reads wait on queued    ``dependent_pairs``,
link, so a modify overwrote a              and in-flight writes to the     ``read_inside_window``
new pivot                                  same word
Overlapped walks copied a stale   high     each walk keeps a read record   ordering pipeline model
leaf into a new chunk header               of the words it read, a queued  (``make model``);
                                           write that meets a younger      ``copy_behind_read`` with
                                           record restarts that command,   overlapped commands
                                           and the back walks it again
                                           alone
Whole-pool sweeps broke the       high     pushes follow inheriting-pivot  ``meas_modify_rate_short``,
modify rate                                word masks with a frontier      ``default_modify_deep``
                                           FIFO
A free-list upset let two parents high     SECDED on free lists, popped    ``alloc`` unit test,
share one chunk                            IDs checked against metadata    ``freelist_upset``
A double-bit error in a free      medium   the scrubber rewrites double    ``free_chunk_double``,
chunk could never be cleared               errors in free chunks, live     ``free_chunk_double_last``
                                           ones stay until reload
A scrub write-back restored an    high     writes to a word with a         ``array`` unit test,
older word over a cleaning write           read-modify-write in flight     ``scrub_churn``
                                           are held
Reclamation cleaning was not      high     dirty-word masks, cleaning      ``collapse_reuse``; the
budgeted under hammering                   below command writes            hammered insert right after a
                                                                           collapse is not measured
FIFOs assumed two-port RAMs       medium   single-port macros with         ``cmd_axi`` unit test,
                                           arbitrated push and pop         ``window_backpressure``,
                                                                           ``cpl_fifo_full``,
                                                                           ``make synth``
A hammered single-bit error       medium   reports compared with pending   ``scrubber`` unit test,
flooded the error log                      repairs and the last logged     ``hammered_upset``
                                           address
A lookup combined an old          high     next-hop, group and bucket      ``nh_reuse_hammer``, ordering
next-hop index with a reused               writes wait 32 cycles after     message model
next-hop entry                             earlier LIVE writes to arrays   (``make model``)
                                           read sooner
An add failed with NO_SPACE while medium   the add waits when free plus    ``collapse_reuse``, ``planner``
a freed chunk was still being              reclaiming chunks suffice       unit test
cleaned
The /0 change needed two passes   high     the /0 status is decided from   ``meas_default_change``;
of 16,384 reads, over 32,000               the root header, and a sweep    ``meas_default_change.full``
cycles against 20,000                      reads the eight level-16 banks  (long list)
                                           at once
A prefix hidden by longer         medium   status follows held prefixes,   ``hidden_prefix``,
prefixes was reported absent               a prefix held by no entry       ``hidden_deep``
                                           changes nothing and returns OK
IPv4 lookups blocked bank 0 of    medium   IPv4 tables occupy no bank at   ``lookup`` unit test;
the IPv6 levels, breaking the              levels 40 to 64                 ``meas_modify_rate_v6_short``
IPv6 modify rate
An uncorrectable metadata record  high     the push rebuilds the record    ``planner`` unit test (record
met during a header push left              from the chunk's 64 words and   rebuild cases)
stale routes                               continues
A stale walk's read returned      high     responses carry their walk slot ``restart_slot_reuse``
after its walk slot was given to           and a generation bit, responses
the next command, which took it            of a discarded walk are
as its own level-16 word                   dropped, and a slot is reused
                                           only after its reads have
                                           returned
A header rewrite left the header  high     the record keeps no header copy ``collapse_after_cover_modify``,
copy in the chunk's metadata               and a collapse reads the chunk  ``split_after_cover_modify``,
record stale, so a later collapse          header through the read port,   ``meas_default_change.full``
or split under an inheriting leaf          so a push needs one record
used the old route                         access per chunk
Push word reads returned up to    high     every word read reserves a      ``push_fanout_deep``
four children each against one             frontier entry for its children
header write per cycle and                 before it issues, and deeper
overran a frontier FIFO sized for          levels go first
the read latency
A root-route readback walked      medium   a root-route readback is not    ``root_readback_behind_change``
ahead read the root header                 walked ahead, and the back
register before an older /0                reads the root header after
change wrote it                            every older command has queued
                                           its writes
Modifies of neighbouring prefixes medium   the records of a modify keep    ``meas_modify_rate_v6_sorted``
in one word restarted two or               the lanes it decides from, so a
three commands in four, and IPv6           write to other lanes of the
/48 modifies in key order took             word does not restart it
about 19 to 24 cycles each
The modify budget left out the    low      budget given per length: IPv4   ``meas_modify_rate_short``;
sequencer slot held until the              /24 about 5, /32 about 6.5,     ``meas_modify_rate_v6_short``,
write is performed, and an IPv6            IPv6 /48 about 9 and /64 about  ``meas_modify_rate_v6_64_short``
/64 modify needs about 12 cycles,          12 cycles                       (fails at 16.18 cycles)
not 8 to 10
The /0 budget row counts two      low      count each header array on its  ``meas_default_change.full``
cycles for every inheriting                own: 8,192 level-24 header      with level-32 children
chunk, which gives 26,976 cycles           writes at one every other cycle
for 8,192 level-24 chunks and              take about 16,400 cycles, with
4,096 level-32 children                    the sweep and the level-32
                                           writes overlapped
A command stops counting against  medium   a command holds its sequencer   ``slot_wrap_hammer``
the sequencer's slots at its               slot and its completion FIFO
first commit, but the sequencer            entry from intake until its
keeps its slot, indexed by the             completion is posted, and the
low three bits of the sequence             front takes a command only
number, until completion. A                while fewer than eight are
modify n commits and its write             held. The design did so before
waits up to 128 cycles in a                the review, because the front
hammered bank, the front counts            counts a command until its
seven and takes command n + 8,             first commit or abort and the
whose operations land in the               sequencer counts its slot as
held command's slot                        active from then until its
                                           completion, so the front counts
                                           eight in the failing case. The
                                           architecture now says so
The modify budget has the back    low      the back takes 5 cycles and one ``meas_modify_rate_short``,
take 11 cycles per walked                  per replayed walk word, the     ``meas_modify_rate32_short``,
command, which no length can               read port grants 0.56 reads per ``meas_modify_rate48_short``,
then beat because the back plans           cycle and one read per level,   ``meas_modify_rate64_short``
one command at a time, yet it              and each estimate is the        (7.35, 7.45, 9.49 and 12.68
estimates about 5 cycles for an            slowest of the back, the read   cycles)
IPv4 /24 and 6.5 for a /32. The            port and the slots, which gives
11 cycles are those of a /64               about 6 cycles for an IPv4 /24,
(six walk words and the range              7 for a /32, 9 for an IPv6 /48
word replayed), and four slots             and 12.5 for a /64
gave 7.79 and 9.28 cycles
The emitter's push of the cycle   low      exception row for the push of   ``make synth`` (planner read
of a hazard check enters each              the check cycle, with its own   port group), ``same_cycle_restart``,
queue's compare and ends in the            shares                          ``read_inside_window``
read port's slot registers, and
no exception row held that path
Read responses reach the back and low      exception rows for the response ``make synth`` (planner groups),
the push engine, and the front's           to the back and push engine and ``meas_modify_rate64_short``
ready is formed from the back's            for the front's ready
read valid, with no exception row
A grant reaches the sequencer's   low      exception row for the           ``make synth`` (sequencer
pop counts in its own cycle, and           write-queue pop into the        group), ``nh_reuse_hammer``
the grant row named only the               sequencer
queues and the read port
The emitter's free flag chains    low      one chained exception row with  ``make synth`` (planner groups),
through the back into the                  shares that add up to the       ``meas_modify_rate_short``
response pop, the sweep pop, the           cycle
take and the emitter's load, and
the rows left the back 100 ps
The sweep start runs from the     low      chained exception row for the   ``meas_default_change``,
sequencer's drained flag through           sweep start                     ``default_flap``
the back into the level-16 array
with no row
Head eligibility was stated both  low      the queue registers it, and the ``make synth`` (write queue and
as reaching the schedulers in its          row budgets the sequencer's     scheduler groups), ``smoke``
own cycle and as leaving the               eligibility into that register
queue from a register
The /64 modify estimate kept      low      estimates restated with the     ``meas_modify_rate64_short``,
12.5 cycles although each walk             registered check and            ``meas_modify_rate_v6_64_short``
read, the range write and the              eligibility
range load gain a cycle, about
13.6 by the slot bound
The ordering-model document said  low      the document says that the      ``make model``
a read of a command walked alone           model runs that path a cycle
is offered in the cycle of its             faster than the design, which
check, while the design registers          is the safe direction
every check
A push in the cycles around the   none     none needed, no failing case:   ``unit_planner``,
response head register's added             the record or the same-cycle    ``random_overlap``,
cycle: to a walk word between its          compare marks the walk stale by ``random_overlap6``,
pass and its use, in its pass              the cycle the word is           ``random_dense``,
cycle or in the cycle it is                presented, a push in that cycle ``random_dense6``,
presented, to the next read's              lets out only the read that     ``dependent_pairs``
word up to that read's pass, or            follows the word, whose word
while that read waits in the               ends the walk, and the next
front                                      read is checked from the cycle
                                           after, with its request held in
                                           the walk slot
A response left behind by a       none     none needed, no failing case: a ``unit_planner`` (replay of a
discarded walk, the back's                 walk waits for its one read in  stale walk),
replayed words, or the back's              flight and the back takes only  ``random_overlap``,
take in the cycle of a push                a command with none, so no      ``random_overlap6``
                                           response outlives its walk and
                                           the generation bit drops
                                           nothing, and the take compares
                                           the push of its cycle with the
                                           records and waits for every
                                           older command's writes, push
                                           engine included
A push-engine or cleaning write   none     none needed, no failing case:   reasoned from the RTL, no test
meeting a walk word                        engine writes leave through the was seen to meet either case
                                           emitter's push and are compared
                                           like its own, and a cleaning
                                           write reaches only a chunk
                                           whose unlink, pushed by a
                                           completed command, hit every
                                           walk that read the parent word
The ordering model's read latency none     none needed: the model uses the ``make model-pipe-latency4``
of 4 against the design                    word four cycles after its      (1,164,925 states, 67 s)
                                           grant, as the design does at
                                           the earliest, but passes the
                                           next read at once, two cycles
                                           before the design, drops the
                                           read a stale walk still issues
                                           and has no longer wait in the
                                           head register, each of which
                                           the records cover
Under one-bank hammering the      high     the level-16 scheduler takes no ``sweep_hammered_scrub``,
scrub walk took every idle slot            scrub read while the sweep runs ``random_hammer`` at four
of the hammered level-16 bank,             (architecture, Bank scheduler)  seeds, progress assertions
and the /0 sweep, which reads                                              ``a_update_access`` and
only in cycles no update access                                            ``a_update_write`` in every
takes, never ended                                                         test
A scrub granted as the second     high     no scrub starts while an        scheduler ``starve`` and
candidate while a lookup took the          eligible head of the array      ``idle`` proofs (make
bank of the queue head held the            waits (architecture, Bank       formal)
read-modify-write slot, and a              scheduler)
scrub stream held a partial-write
head back without end
A new upset of a rewritten word   medium   a command or cleaning rewrite   ``errlog_queued_rewrite``,
whose earlier upset was still              ends the queued repair and the  ``unit_scrubber``
queued for repair was corrected            last record's filter (interface
by that repair with no record and          specification, Repeated
no count                                   reports)
A hammered queue head lost every  medium   a queue head whose bank the     the two
idle slot of its bank to a read            last two lookups took goes      ``hammer_*_reads_before_slot``
of another bank of its array               first in a lookup-free cycle    tests, ``array`` unit test,
offered just before it, so one             (architecture, Bank scheduler)  scheduler ``hammer`` proof
write waited for each later                                                (``p_sched_slot``)
command's read
The planner's own report of a     medium   a planner report of a word that ``unit_scrubber`` and
word that the update port had              lookups read is dropped on      ``unit_scrubber.open``
already reported could arrive              arrival (interface              (``test_planner_late``)
after the write window and was             specification, Repeated
counted twice                              reports)
A scrub repair in flight when the low      the sweep reads no row of the   ``sweep_scrub_in_flight``
level-16 sweep started could               repair's bank until its write
write its word back after a sweep          is performed (architecture,
read, and the sweep reported the           Bank scheduler)
upset again
A hammered queue head lost every  high     a head that loses an idle slot  ``hammer_insert24_behind_range``,
idle slot of its own bank to a             of its bank to a planner read   ``array`` unit test, scheduler
younger command's planner reads            ranks above planner reads       ``hammer`` and ``reads`` proofs,
of that bank, so a /24 insert              until it is performed           progress ``head`` proof
behind the range read of a /1              (architecture, Bank scheduler)
waited 132,096 cycles
A level-16 sweep word with an     medium   the sweep reports a failing     ``sweep_report_bound``,
error was reported only when the           word three cycles after its     ``sweep_upsets_together``
planner took it, which waits on            read, through a holding
write-queue room, so with the              register of its own (interface
header arrays hammered the                 specification, Repeated
report came up to 264 cycles               reports)
after the read
A route figure counted from entry  high     ROUTES is the net of ADDs and   ``tel_covered_aggregate``, the
changes drifted from the route             DELETEs completed with OK, as   snapshot check behind every
count: a /23 covered by two /24s           the reference model forms it;   barrier of the random and
is in no entry, so its later               the chunk figures stay exact    hammer tests
DELETE changed nothing and an
empty table read 1 for ever
The pool identity was asserted    medium   the identity is asserted only   ``a_pool_identity`` in every
where it fails: a /24 insert pops          with the planner, sequencer,    top-level test, the snapshot
its chunk before its first push,           telemetry pipeline, pops and    check behind every barrier,
so with the sequencer empty free           cleaning idle, and counts       ``tel_freelist_retire``,
is one short and nothing is held,          retired chunks; a snapshot      ``unit_alloc``
and a chunk with an uncorrectable          copies every table at one edge
free-list word was in no figure
A counter split into a low part   medium   every counter steps its high    ``tel_counter_carry``,
and a registered carry read                part at the same edge as the    ``tel_latency_modify`` (long
65,536 low for one cycle after             low part's wrap, so every read  list), ``tel_latency_modify_short``,
its low part wrapped, and a take           and snapshot sees a value it    ``unit_telemetry``, counter
stamp taken then gave a latency            held; the take stamp comes      proofs ``hf_event_counter``
near 2^32 that stuck in the                from such a count                (make formal)
maximum
A netlist that keeps hierarchy    medium   the registers are matched under ``make synth``, ``make pnr``
names the synchronizer's cells             flat and hierarchical names,    (units take no exception)
``u_rst_sync/...``, so the                 and the block's constraints
constraints found none, set no             stop with an error when none
exception and timed the release            is found
into the first register against
the port clock
The netlist timing's reset trees  medium   every set and clear net but a   ``make synth``
passed over a net driven through           tied one gets its tree, and a   (``reset_wide_nets`` 0)
a hierarchical port, so one                net still over the fan-out
inverter drove 2,000 clear pins            limit afterwards fails the
and recovery failed by 8.4 ns              check
where layout would buffer it
A ``rst_ni`` pulse near the clear medium   ``rst_ni`` must stay low for at ``reset_first_access``; a
pins' minimum width could clear            least two clock periods         partial clear cannot be shown
some branch copies and not                 (interface specification,       in simulation
others, so part of the block               Reset behaviour)
restarted while the planner kept
its chunks
With the release into the         low      a delay limit brings the        ``make synth`` (path group
synchronizer untimed, a copy far           release to every synchronizer   ``reset_sync``)
from the first register could be           register within half a period
released a period late and                 of the port; only removal into
release its unit a cycle after             them is untimed
the others
Laid out unit by unit, the block  medium   none in the units: the whole    known issues
places no top-level reset                  block's layout is the check     ``pnr.reset_branches``
segment, so the path from the              that covers it, and it is not
first register to each copy and            finished
the 500 ps that each unit
assumes on ``rst_ni`` are timed
only without wires
================================= ======== =============================== ===============================
