======================================
Henna-FIB Ordering Protocol Models
======================================

1 Design
========

The update engine must change the tables while lookups run, and every lookup
must return a route that one version of the table gave during its flight. The
ordering rules that achieve this are set out in the Henna-FIB architecture
specification, section 4.4. They are checked here by two Murphi models, which
are run with Rumur before the planner, write queue and sequencer RTL is
written.

The message model (``model/ordering_msg.m``) covers the protocol between the
planner, the write queues, the bank schedulers, the chunk allocator and the
lookup pipeline. Every step is one message or one array access, and steps of
different units interleave freely. The pipeline model (``model/ordering_pipe.m``)
covers the planner itself cycle by cycle, with its walk front and plan back,
walk slots and their response tags, read records, restarts, the wait on
queued writes, the header push and the read-modify-write at the bank.

Both models carry a switch for each ordering rule. With a switch set to false
the rule is dropped, and the model must then fail. ``make model`` checks the
full models and every such variant.

2 Message Model
===============

2.1 Structure
-------------

The table has two levels and a next-hop table. The root level holds one entry
(the key bit that selects it is fixed), which is a leaf or a pivot to a level-2
chunk. A chunk has a header and two entries in one word. Lookups read the root
entry when they enter, the chunk entry and header in a second step, and the
next-hop table in a third step, and they leave the pipeline in that step.

The planner takes one command at a time and plans it against a view of the
arrays with every queued write applied, which is what the plan back sees once
its reads wait on queued writes and the walks ahead restart on a record hit
(the pipeline model checks that part). A split pops a chunk and stays uncommitted until a
commit or abort step. Every other command commits at once. Queued operations
are performed one at a time, in any order that the rules allow. A collapse
unlinks its chunk with the parent write, and the allocator cleans the chunk and
returns it to the free list after the drain. The free list is a stack, so the
chunk freed last is reused first.

The sizes of the message model are given in the following table.

=============================  ===============================================
Item                           Size
=============================  ===============================================
Levels                         root entry, level-2 chunks of two entries
Chunk pool                     2
Prefixes                       0*/1 and 00/2, next hop 0 or 1
Next-hop table                 2 entries, adjacencies 0 to 2, entry 0
                               writable with adjacency 0 or 2
Commands in flight             2
Operations per command         3 (FRESH entry, FRESH header, LIVE link)
Lookups in flight              1, three steps
=============================  ===============================================

2.2 Properties
--------------

The reference is an abstract route table. It takes a command when the
command's LIVE write is performed, because that write makes the command
visible. Each lookup collects the reference result at entry and after every
command that becomes visible during its flight. The properties are listed in
the following table.

=====================================================  =======================
Property                                               Kind
=====================================================  =======================
lookup result matches a version in its flight window   assertion at exit
no chunk is reclaimed while a lookup can reach it      invariant
linked chunk is in use                                 invariant
free plus allocated equals the pool                    invariant
free list holds only free chunks, once each            invariant
arrays resolve to the reference with no LIVE pending   invariant
completions in sequence order                          assertion at post
every command completes                                liveness
message that the receiver does not expect              error in each handler
=====================================================  =======================

Unexpected messages include a link to a chunk that is not in use, an entry or
header write to a chunk that is not in use, an unlink of a leaf or of another
chunk, a popped chunk that is not clean, an abort that returns a written chunk,
and an add, delete or modify that reaches the arrays against the reference.

2.3 Rule Switches
-----------------

The switches of the message model are listed below.

=================  ===========================================================
Switch             Rule
=================  ===========================================================
``NEXTHOP_WAIT``   a LIVE next-hop write waits until every lookup in flight at
                   the last LIVE level write of an earlier command has left
``DRAIN_WAIT``     an unlinked chunk is cleaned only after every lookup in
                   flight at the unlink write has left
``FRESH_FIRST``    the LIVE operations of a command wait for its FRESH ones
``LIVE_IN_ORDER``  a LIVE operation waits for every LIVE operation of earlier
                   commands
=================  ===========================================================

Rules 1, 2 and 6 of the ordering rules are always on.

3 Pipeline Model
================

3.1 Structure
-------------

The pipeline model has two words of two one-bit lanes in one bank, so that
every access competes for the same port. Word 0 stands for a level word that
walks read, and word 1 for a word below it, such as an entry or the header of
the child chunk. Every cycle, one access is granted in this order of
priority: a lookup, the write half of a read-modify-write, the oldest planner
read that has passed its hazard check, the oldest eligible queued write, and
a scrub read. This is the order of the architecture's bank scheduler. A
planner read's word is used two cycles after the grant in the full run. In
the design it is used four cycles after the grant, three for the array read
and one in the read port's response head register, from which the front
decides the walk's next read. The latency run uses those four cycles.

Three command kinds carry the access patterns of the real commands. They are
listed below.

============  ================================================================
Kind          Access pattern
============  ================================================================
set           reads word 0 and, if lane 0 differs, writes it and then pushes
              the new value into lane 0 of word 1 (a route change with its
              header push)
walk          reads word 0, follows the pointer in its lane 0 to a lane of
              word 1, reads word 1 and sets that lane (a single-entry command
              below a pivot)
copy          reads both words and writes word 1 in full with lane 0 of word 0
              placed in one lane (a split, or any command that the front does
              not walk ahead)
============  ================================================================

The front walks sets and walks as soon as they arrive. One read per cycle
goes through the hazard check, oldest command first, and a read that fails
the check holds the reads behind it. A read clears the check when no older
command has a queued write to its word, a write queued in the same cycle
included, and no read-modify-write is in flight on it. The result is
registered, so the read is offered to the bank from the next cycle. It passes
in that cycle, and its word then enters the command's read record. The
model offers a read of a command that the back walks alone in the cycle of
its check, which is safe because with every older write queued no push can
fall in the added cycle. The design registers every check alike, so the
model runs that path a cycle faster than the design does.
A queued write is performed no earlier than the cycle after it is queued,
because a write queue registers its head's eligibility.

A walk needs one of the front's walk slots for its reads. Slots are handed
out oldest command first at the end of a cycle, and a walk gives its slot up
once its last word has come back. A walk that is marked stale gives its slot
up at once, but a read it has in flight still returns on the slot's tag.
With the response guard the slot is handed on only after that response has
come back, and the response is dropped.

The back takes the oldest command that is not yet planned. A command walked
ahead is decided from the front's words once every older command has queued
all of its writes. A copy, and a command marked stale, is walked again by the
back itself, starting once every older command has queued all of its writes,
and its reads make no record. A decision commits the command and queues its
main write. The push write of a set leaves after any number of cycles, chosen
by the cycle input, because the push engine reads before it writes. Every
queued write is compared with the records of younger commands, and with the
read that passes the hazard check in the same cycle. A hit marks the command
stale, which drops its words, its record and any read it has in the port. A
decision compares the planned writes with those that the same planner rule
gives on a reference image updated in sequence order.

The sizes of the pipeline model are given in the following table.

=============================  ===============================================
Item                           Size
=============================  ===============================================
Banks                          1
Words                          2 words of 2 lanes of 1 bit, lane 1 of word 0
                               never written
Commands in flight             3, the back and up to two walks ahead (8 in
                               the design)
Walk slots                     2 (6 in the design)
Read record                    2 words
Hazard check                   registered, read offered from the next
                               cycle
Read latency                   2 cycles, and 4 in the latency run
Push write delay               any number of cycles
Read-modify-writes in flight   1 per bank
Inputs per cycle               bank taken by a lookup or a scrub read, push
                               write ready, arriving command
=============================  ===============================================

3.2 Properties
--------------

The properties of the pipeline model are listed below.

=====================================================  =======================
Property                                               Kind
=====================================================  =======================
command planned from the data that sequence order      assertion at decision
gives
arrays match the reference once writes are performed   invariant
planned in sequence order                              invariant
writes queued only by planned commands                 invariant
every command completes                                liveness
=====================================================  =======================

3.3 Rule Switches
-----------------

The switches of the pipeline model are listed below.

======================  ======================================================
Switch                  Rule
======================  ======================================================
``READ_WAITS``          a planner read waits on older queued writes and on
                        any read-modify-write in flight to the word
``RESTART_ON_WRITE``    a queued write to a word in a younger command's
                        record marks that command stale
``SAME_CYCLE_COMPARE``  a queued write is also compared with the read that
                        passes the hazard check in the same cycle
``PUSH_IN_CHECK``       the hazard check also covers the write queued in the
                        cycle of the check
``BACK_WAITS_OLDER``    the back decides from the front's words only after
                        every older command has queued its last write, push
                        included
``ALONE_WAITS_OLDER``   the back starts its own walk of a copy or a stale
                        command only after every older command has queued
                        its last write, push included
``SAME_WORD_HOLD``      a write to the word of a read-modify-write in flight,
                        scrub included, is held until its write half is done
``RESPONSE_GUARD``      a walk slot given up by a stale walk is handed on only
                        after that walk's response has come back, and the
                        response is dropped
======================  ======================================================

The variant without ``RESPONSE_GUARD`` runs with a read latency of 3, because
with 2 the response of a stale walk is back before the next command's read
can be granted.

4 Results
=========

The rows below were measured by one run of ``make model`` with two verifier
threads, after the read port's response head register moved the latency run
from 3 to 4 cycles. The time is the verifier run, which includes the
liveness pass where the model has one, and does not include the C compile.
The machine was shared, with a load average of about 20 on eight cores, and
every run stayed within its five-minute limit. The states, rules and steps
of the variant rows are from the run before the latency change. In this run
every variant failed again with the same error.

The runs are given in the following table. A variant is named by the switch
that it sets to false, and its steps are the rules fired in its
counterexample.

========================================  ==========  ============  =====  ========
Run                                       States      Rules fired   Time   Steps
========================================  ==========  ============  =====  ========
message model                             2,511,964   10,644,518    151 s  no error
pipeline model                            315,893     2,250,900     79 s   no error
pipeline, read latency 4, safety only     1,164,925   7,304,068     67 s   no error
message, ``NEXTHOP_WAIT``                 6,837       17,699        0 s    15
message, ``DRAIN_WAIT``                   1,218       2,858         0 s    10
message, ``FRESH_FIRST``                  127         249           0 s    3
message, ``LIVE_IN_ORDER``                1,791       4,348         0 s    11
pipeline, ``READ_WAITS``                  21,315      110,332       6 s    11
pipeline, ``RESTART_ON_WRITE``            7,622       40,668        2 s    7
pipeline, ``SAME_CYCLE_COMPARE``          11,935      64,392        3 s    10
pipeline, ``PUSH_IN_CHECK``               11,614      69,104        7 s    8
pipeline, ``BACK_WAITS_OLDER``            166,775     1,133,916     45 s   24
pipeline, ``ALONE_WAITS_OLDER``           38,665      242,132       19 s   13
pipeline, ``SAME_WORD_HOLD``              88,941      532,181       17 s   15
pipeline, ``RESPONSE_GUARD``              360,763     2,326,312     85 s   26
========================================  ==========  ============  =====  ========

Both full models also prove their liveness property. The run at a read
latency of 4 checks the invariants and assertions only, because the liveness
pass at a latency of 3, run once by hand, was stopped with 615,000 of its
637,000 liveness constraints still open, well past the time limit. Each
property of the pipeline model that no rule switch breaks was seen to fail on
a copy of the model with one fault planted (the back taking the youngest
command, a planned command left in the front, and a push write that never
leaves), before the walk slots were added. Those planted faults were not run
again. The state counts of the variants change from run to run, because two
threads share the search.

Each variant stops at its first error. The search is breadth first, so the
counterexample is short, although the two threads can report different ones
of about the same length. Sections 5.4 to 5.9 describe the pattern of each
pipeline counterexample as it was found before the walk slots were added.
The traces of the run above were not compared with them one by one, except
for section 5.11, whose pattern was found in two runs with different older
commands.

5 Counterexamples
=================

Each counterexample below was found by dropping one rule, and is the reason for
that rule. Sections 5.1, 5.5 and 5.8 led to rules that were not in the
architecture specification when they were found.

5.1 Next-Hop Write Overtakes a Lookup
-------------------------------------

Found without ``NEXTHOP_WAIT``. The route 0*/1 points to next hop 0
(adjacency 0), a modify moves it to next hop 1 (adjacency 1), and a next-hop
write then sets next hop 0 to adjacency 2. A lookup of 00 reads the root leaf
before the modify is performed, both writes are performed, and the lookup then
reads next hop 0 and returns adjacency 2. The versions in its window give 0,
1 and 1. Rule 4 alone does not prevent this, because the lookup reads the
next-hop table later than the levels. The rule adopted is that a LIVE write to
the next-hop, group or bucket arrays waits until 32 cycles have passed since
the last LIVE write of any earlier command to a level array.

5.2 Chunk Cleaned Under a Lookup
--------------------------------

Found without ``DRAIN_WAIT``. An add of 00/2 splits into chunk 1 and a delete
of 00/2 collapses it. A lookup of 00 reads the root pivot to chunk 1, the
unlink is performed, and chunk 1 is cleaned and returned to the free list
before the lookup reads it. This is rule 5 of the ordering rules.

5.3 Link Before Fill
--------------------

Found without ``FRESH_FIRST``. An add of 00/2 splits, and the LIVE link is
performed before the FRESH entry write, so 00 resolves through the clean chunk
to a miss although no LIVE write is pending. This is rule 3.

5.4 Read Passes a Read-Modify-Write
-----------------------------------

Found without ``READ_WAITS``. A set changes lane 0 of word 0 to 1 and queues
its partial write. A younger set of the same lane back to 0 reads word 0
before that write is performed (in one run while the write waited in the
queue, in another between the read and write halves of its
read-modify-write), finds the lane at 0 and plans nothing, so the lane ends
at 1. This is an add followed at once by a delete of the same prefix.

5.5 Copy Reads Below a Pending Push
-----------------------------------

Found without ``ALONE_WAITS_OLDER``. A set changes lane 0 of word 0 to 1, and
its push write into word 1 is not yet queued. A copy behind it is walked by
the back at once, reads word 0 after the set's write and word 1 before the
push, and writes word 1 in full without the pushed value. The back's own
walks make no record, so the later push cannot restart the copy. This is a
split under a route whose change is still being pushed into the chunk that
the split copies from.

5.6 Read Before the Older Write Is Queued
-----------------------------------------

Found without ``RESTART_ON_WRITE``. A set of lane 0 of word 0 to 1 is walked
ahead and decided while a younger set of the same lane back to 0 reads word 0.
The younger read passes its hazard check no later than the cycle in which the
older write is queued, so it finds the lane at 0 and the younger set plans
nothing. The hazard check cannot catch this, because nothing was queued when
the read passed, and the record hit does.

5.7 Read in the Cycle of the Write
----------------------------------

Found without ``SAME_CYCLE_COMPARE``. The commands are those of section 5.6,
but the younger read passes in exactly the cycle in which the older set
queues its write. Its hazard check was made a cycle earlier, and the record
holds the word only from the next cycle, so only the compare with the passing
read catches it. Planner reads rank ahead of queued writes, so the read is
granted in the same cycle and returns the old word.

5.8 Walk Decided Below a Pending Push
-------------------------------------

Found without ``BACK_WAITS_OLDER``. A set changes lane 0 of word 0 to 0, and
its push of 0 into lane 0 of word 1 is not yet queued. A walk behind it reads
word 0 after the set's write (pointer 0) and word 1 before the push, and the
back decides it at once from the old lane 0 of word 1. The push then hits
the walk's record too late, because the walk is already planned. In the trace
found, the walk queues a write that the push makes redundant. With the
opposite value, the walk finds the lane already set, plans nothing, and the
push then leaves the lane wrong.

5.9 Scrub Write-Back Over a Full Write
--------------------------------------

Found without ``SAME_WORD_HOLD``. A scrub reads word 1 and, in the cycle
between its read and write halves, a copy writes word 1 in full. The scrub
write half then restores the old word.

5.10 Later LIVE Write Overtakes an Earlier One
----------------------------------------------

Found without ``LIVE_IN_ORDER``. An add of 00/2 splits and commits, and a
modify of 00/2 is planned against the view that holds the add's queued link.
The add's FRESH entry write is performed, and the modify's LIVE entry write
is performed before the add's LIVE link, so the modify reaches the arrays
while the prefix is not yet visible. This is rule 4 of the ordering rules.

5.11 Response of a Discarded Walk Taken by the Next Command
-----------------------------------------------------------

Found without ``RESPONSE_GUARD``, at a read latency of 3. A set changes lane
0 of word 0 to 1, and a walk behind it reads word 0, finds the pointer 1 and
reads word 1. While that read is in flight, the set's push write into word 1
is queued and hits the walk's record, so the walk is discarded and its slot
goes at once to a younger set of lane 0 back to 0, which reads word 0. The
discarded walk's response comes back first and is taken as the younger set's
word 0, so that set finds lane 0 already at 0 and plans nothing, and lane 0
stays at 1. In the run of section 4 the older command was a walk that wrote
word 1, with the same outcome. This is the case that the top-level test
``restart_slot_reuse`` drives, with a level-16 word taken from the previous
walk.

5.12 Write Queued in the Cycle of the Check
-------------------------------------------

Found without ``PUSH_IN_CHECK``. A set of lane 0 of word 0 to 1 is decided
and queues its write in the cycle in which a younger set of the same lane
back to 0 has the hazard check of its read of word 0. The check misses the
write, the read passes in the next cycle and is granted ahead of the write,
and the younger set finds lane 0 at 0 and plans nothing. The write was
compared with the records in its own cycle, before the younger read's word
entered its record, so only a check that covers the write queued in its own
cycle catches this.

6 Decisions
===========

The writer of the models had to decide the points below. Each one is needed by
the RTL and belongs in the specification.

1. A LIVE write to the next-hop, group or bucket arrays waits for 32 cycles
   after the last LIVE write of an earlier command to any level entry or header
   array (section 5.1).
2. The back walks a copy or a stale command only after every older command
   has queued its last write, push included (section 5.5).
3. The back decides a command walked ahead only after every older command has
   queued its last write, push included, and reads the stale mark as it
   stands after the compares of those writes (section 5.8).
4. Every queued write is compared with the read that passes the hazard check
   in the same cycle, because the read's word enters its record only from
   the next cycle (section 5.7). The check is registered, and a read passes
   in the cycle it is first offered. The check therefore covers the write
   queued in its own cycle, which neither the queues nor the record hold
   yet (section 5.12).
5. Commands are planned, committed and queued in sequence order by the back,
   which alone queues writes, so a restart discards only words, a record and
   a read in the port.
6. A planner read waits only on writes queued by older commands and on a
   read-modify-write in flight to the word. The writes of a younger command
   cannot be performed before the older command commits, so waiting on them
   would deadlock. The models implement this rule, and no variant drops it.
7. An operation is LIVE when its word is reachable in the planner view, which
   includes every earlier command's queued writes. A chunk is FRESH only to the
   command that popped it.
8. The unlink is the performed parent write of a collapse, not its queueing,
   and the drain count starts from it.
9. A split that finds the pool empty fails with ``NO_SPACE`` even while a chunk
   drains, because draining chunks count as allocated.
10. The bank ranks planner reads after the write half of a read-modify-write
    and ahead of queued writes, as the architecture's scheduler does. Section
    5.7 depends on this order.
11. The same-word hold covers full-word command writes and cleaning writes as
    well as partial ones (section 5.9).
12. A walk gives up its slot when its last word has come back, and a stale
    walk gives it up at once. A slot whose stale walk still has a read in
    flight is handed on only after that response has come back (section
    5.11). The design also tags each response with a generation bit, which
    the model leaves out. With the guard a slot never moves on while a
    response is out, and without it the model lets the next command take the
    response, as a design without the generation bit would.
13. A read latency of 3 cycles is the least at which a response outlives a
    discarded walk while the next command's read is granted. The design's
    round trip is at least five cycles. The full model runs at 2, where its
    liveness pass fits in the time limit, and a second run at 3 checks the
    safety properties only.
14. Walk slots are handed out oldest command first at the end of a cycle, and
    reads go to the hazard check oldest command first.

7 Limits
========

The models leave out the points below. The top-level tests must cover them.

* The message model has one root entry, one /2 prefix and one lookup in
  flight. Lookups do not interact with each other, so a second lookup adds no
  new ordering between a lookup and the writes. A version with two lookups and
  a second /2 prefix ran past five minutes.
* Next hop 0 is never written with adjacency 1, the value of next hop 1.
  Such a write only makes two versions look alike, and leaving it out halves
  the message model, whose full run otherwise took more than five minutes on
  a loaded machine.
* Each command has at most one LIVE write in the message model, so no command
  is partly visible. Range writes, header pushes and /0 changes are not
  modelled. ECMP groups and buckets are not modelled beyond the next-hop rule.
* Cleaning is one step in the message model, and it is not in the pipeline
  model.
* The pipeline model has three commands in flight and two walk slots, where
  the design keeps eight commands with six walks. Larger windows ran past
  the five-minute limit on the loaded build machine. Without walk slots,
  four commands had passed 2.2 million states after 380 s of their safety
  search, and six commands in a search bounded to 14 cycles had 3.1 million
  states after 600 s, neither finished. The rules checked here relate an
  older writer, a younger reader and the command in the back, and a further
  walk adds one more record to compare, but that no rule depends on the
  number of walks is argued, not checked. Full windows of eight are driven
  by the top-level tests ``random_overlap``, ``random_overlap6`` and
  ``slot_wrap_hammer``.
* The front's choice of a waiting read of its last read's array ahead of
  others is not modelled. With one bank the model sends reads to the hazard
  check oldest command first, so a younger walk's read never overtakes an
  older one's.
* The pipeline model has one bank, two words and abstract commands in place
  of the planner's walk. The push engine's reads, the generation bit of the
  response tags (decision 12), chunk metadata, allocation and abort are not
  modelled, and the last three are left to the message model.
* Errors, initialization, the completion FIFO space check and barriers are
  not modelled.
