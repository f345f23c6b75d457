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
the read port and its registered hazard check, read records, restarts, the
header push with its read, and the read-modify-write at the bank.

Both models carry a switch for each ordering rule. With a switch set to false
the rule is dropped, and the model must then fail. ``make model`` checks the
full models, every such variant and the planted faults of section 4.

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
the child chunk, so the two words also stand for two arrays. Every cycle, one
access is granted in this order of priority: a lookup, the write half of a
read-modify-write, the oldest planner read that has passed its hazard check,
the oldest eligible queued write, and a scrub read of word 1. This is the
order of the architecture's bank scheduler. Word 0 takes only partial
writes, which wait for any read-modify-write, so a scrub of word 0 could
only delay them and is left out. A planner read's word is used two cycles
after the grant in the full run. In the design it is used four cycles after
the grant, three for the array read and one in the read port's response
head register, from which the front decides the walk's next read. The
latency runs use those four cycles.

Three command kinds carry the access patterns of the real commands. They are
listed below.

============  ================================================================
Kind          Access pattern
============  ================================================================
set           reads word 0 and, if lane 0 differs, writes it, after which the
              push engine reads word 1 and writes it in full, lane 0 with the
              new value and lane 1 as read (a route change with its header
              push)
walk          reads word 0, follows the pointer in its lane 0 to a lane of
              word 1, reads word 1 and sets that lane (a single-entry command
              below a pivot)
copy          reads both words and writes word 1 in full with lane 0 of word 0
              placed in one lane (a split, or any command that the front does
              not walk ahead)
============  ================================================================

The push engine's write stands for the header writes that the engine
derives from the words it reads, so a push read that misses an older write
to word 1 loses that write.

Every planner read goes through the read port. The port takes one read when
no read waits there for its check, the push engine's first, then the back's,
then the front's. The front offers the read that follows the word presented
in that cycle, unless another walk waits with a read of the last read's word,
and otherwise the oldest waiting read of that word ahead of the oldest
waiting read, as the design's front does. A younger walk's read can
therefore reach the check before an older one's. The check is made in the
cycle the read enters the port, one cycle earlier than in the design, where
the request is registered first. Nothing enters a record in that cycle, so
the added cycle only delays the read. A read clears the check when no write
to its word is queued, counting the write queued in the same cycle and a
write that the bank performs in that cycle. The result is registered, so the
read is offered to the bank from the next cycle. It passes in that cycle,
and the word of a front read then enters the command's read record. The port
holds one read waiting for its check, where the design's port has three
slots, and reads that have passed are granted oldest command first. A queued
write is performed no earlier than the cycle after it is queued, because a
write queue registers its head's eligibility.

A walk reads with its own command's tag, as the design tags walk reads with
the command slot and a generation bit. Walks start oldest command first at
the end of a cycle while fewer than the walk limit run. A walk ends once its
last word has come back, or once it is marked stale with no read left in the
port. A stale walk's read goes on through the port, and its word is dropped
when it comes back, so the stale walk counts against the limit until then.

The back takes the oldest command that is not yet planned, once no read of
its walk is in the port or in flight. A command walked ahead is decided from
the front's words once every older command has queued all of its writes. A
copy, a command marked stale, and a command whose walk the front has not
started are walked again by the back itself, starting once every older
command has queued all of its writes, and these reads make no record. A
decision commits the command and queues its main write. A set then waits for
its push engine read, and its push write leaves after any number of cycles
from then, chosen by the cycle input, because the engine also reads chunk
records. Every queued write is compared with the records of younger commands,
and with the read that passes in the same cycle. A hit marks the command
stale, which drops its words and its record. A decision compares the planned
writes with those that the same planner rule gives on a reference image
updated in sequence order.

The sizes of the pipeline model are given in the following table.

=============================  ===============================================
Item                           Size
=============================  ===============================================
Banks                          1
Words                          2 words of 2 lanes of 1 bit, lane 1 of word 0
                               never written
Commands in flight             3, the back and up to two walks ahead, and 4
                               in the wide run (8 in the design)
Walks                          2, and 3 in the wide run (6 in the design)
Read record                    2 words
Read port                      1 read waiting for its check (3 in the design)
Hazard check                   registered, read offered from the next cycle
Read latency                   2 cycles, and 4 in the latency runs
Push write delay               any number of cycles after its read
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
``READ_WAITS``          a planner read of the front or the back waits while
                        a write to its word is queued, an operation staying
                        queued until the write half of its read-modify-write
``RESTART_ON_WRITE``    a queued write to a word in a younger command's
                        record marks that command stale
``SAME_CYCLE_COMPARE``  a queued write is also compared with the read that
                        passes in the same cycle
``PUSH_IN_CHECK``       the hazard check also covers the write queued in the
                        cycle of the check
``BACK_WAITS_OLDER``    the back decides from the front's words only after
                        every older command has queued its last write, push
                        included
``ALONE_WAITS_OLDER``   the back starts its own walk of a copy, a stale
                        command or a command the front has not walked, only
                        after every older command has queued its last write,
                        push included
``SAME_WORD_HOLD``      a write to the word of a read-modify-write in flight,
                        scrub included, is held until its write half is done
``PUSH_READ_WAITS``     a push engine read waits on queued writes like every
                        other planner read
======================  ======================================================

4 Results
=========

The rows below were measured by one run of ``make model`` with two verifier
threads. The time is the verifier run, which includes the liveness pass where
the model has one, and does not include the C compile. The machine was
shared, with a load average between about 20 and 50 on eight cores, and
every run stayed within its five-minute limit.

The runs are given in the following table. A variant is named by the switch
that it sets to false, and its steps are the rules fired in its
counterexample.

===============================================  ==========  ============  =====  ========
Run                                              States      Rules fired   Time   Steps
===============================================  ==========  ============  =====  ========
message model                                    2,511,964   10,644,518    169 s  no error
pipeline model                                   548,352     2,834,280     182 s  no error
pipeline, read latency 4, safety only            1,348,150   6,299,430     127 s  no error
pipeline, read latency 4, no scrub reads         702,146     2,148,852     118 s  no error
pipeline, four commands and three walks, safety  1,922,320   6,584,096     163 s  no error
only, no copies or scrub reads
pipeline, check after the bank access, safety    517,696     2,652,456     54 s   no error
only
pipeline, waiting reads oldest first, safety     540,356     2,805,612     50 s   no error
only
message, ``NEXTHOP_WAIT``                        3,126       8,384         0 s    13
message, ``DRAIN_WAIT``                          7,198       20,324        0 s    14
message, ``FRESH_FIRST``                         176         336           0 s    3
message, ``LIVE_IN_ORDER``                       1,168       2,816         0 s    5
pipeline, ``READ_WAITS``                         53,489      228,510       4 s    9
pipeline, ``RESTART_ON_WRITE``                   15,270      52,680        2 s    11
pipeline, ``SAME_CYCLE_COMPARE``                 56,942      245,895       5 s    9
pipeline, ``PUSH_IN_CHECK``                      69,016      286,671       6 s    13
pipeline, ``BACK_WAITS_OLDER``                   288,434     1,418,158     32 s   20
pipeline, ``ALONE_WAITS_OLDER``                  174,323     788,457       18 s   20
pipeline, ``SAME_WORD_HOLD``                     24,049      83,683        1 s    12
pipeline, ``PUSH_READ_WAITS``                    294,448     1,450,906     29 s   24
===============================================  ==========  ============  =====  ========

Both full models also prove their liveness property, and so does the run at
a read latency of 4 without scrub reads. The run at a read latency of 4 with
the scrubber, the wide run and the two order runs check the invariants and
assertions only. The state counts of the variants change from
run to run, because two threads share the search.

Each property of the pipeline model that no rule switch breaks is shown to
fail on a copy of the model with one fault planted, by ``make model-planted``,
which ``make model`` includes. The faults and their runs, made by that target
after the run above, are given below.

========================  =========================  =======  =======  =====  =====
Fault                     Property that fails        States   Rules    Time   Steps
========================  =========================  =======  =======  =====  =====
``youngest_first``: the   planned in sequence order  7,548    22,978   1 s    8
back takes the youngest
command and waits for no
older one
``left_in_front``: a      writes queued only by      2,012    5,077    0 s    5
decided command with a    planned commands
push stays in the front
``push_never_leaves``:    every command completes    145,906  777,390  91 s   18
the push write is never
queued
========================  =========================  =======  =======  =====  =====

Each variant stops at its first error. The search is breadth first, so the
counterexample is short, although the two threads can report different ones
of about the same length. Sections 5.4 to 5.12 describe patterns found with
earlier forms of the pipeline model, and the traces of the run above were
not compared with them one by one. Sections 5.13 and 5.14 describe the
traces of ``PUSH_READ_WAITS`` and ``BACK_WAITS_OLDER`` in single-thread runs
of the current model.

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

Found without ``RESPONSE_GUARD`` in an earlier form of the pipeline model, in
which a read carried the tag of a walk slot that a stale walk gave up at once,
at a read latency of 3. A set changes lane
0 of word 0 to 1, and a walk behind it reads word 0, finds the pointer 1 and
reads word 1. While that read is in flight, the set's push write into word 1
is queued and hits the walk's record, so the walk is discarded and its slot
goes at once to a younger set of lane 0 back to 0, which reads word 0. The
discarded walk's response comes back first and is taken as the younger set's
word 0, so that set finds lane 0 already at 0 and plans nothing, and lane 0
stays at 1. In the run of section 4 the older command was a walk that wrote
word 1, with the same outcome. This is the case that the top-level test
``restart_slot_reuse`` drives, with a level-16 word taken from the previous
walk. The model now tags each read with its command, as the design tags walk
reads with the command slot, and a stale walk keeps its read until the word
returns, so the case cannot arise there and the switch was removed.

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

5.13 Push Read Ahead of an Older Write
--------------------------------------

Found without ``PUSH_READ_WAITS``. A walk queues its write of lane 1 of word
1, and a set behind it is decided and its push engine reads word 1 while that
write is still queued. The push write carries the old lane 1 and is
performed after the walk's write, so the walk's change is lost.

5.14 Older Push Over a Younger Write
------------------------------------

Found without ``BACK_WAITS_OLDER`` in the current model, beside the pattern of
section 5.8. A set's push engine reads word 1, and a walk behind it is decided
before the push write is queued. The walk's write to lane 1 of word 1 is
performed first, because nothing older is queued on the word, and the push
write then restores the lane that the push read found. Either error can be
the first one that a run reports.

6 Decisions
===========

The writer of the models had to decide the points below. Each one is needed by
the RTL and belongs in the specification.

1. A LIVE write to the next-hop, group or bucket arrays waits for 32 cycles
   after the last LIVE write of an earlier command to any level entry or header
   array (section 5.1).
2. The back walks a copy, a stale command or a command that the front has not
   walked only after every older command has queued its last write, push
   included (section 5.5).
3. The back decides a command walked ahead only after every older command has
   queued its last write, push included, and reads the stale mark as it
   stands after the compares of those writes (sections 5.8 and 5.14).
4. Every queued write is compared with the read that passes the hazard check
   in the same cycle, because the read's word enters its record only from
   the next cycle (section 5.7). The check is registered, and a read passes
   in the cycle it is first offered. The check therefore covers the write
   queued in its own cycle, which neither the queues nor the record hold
   yet (section 5.12).
5. Commands are planned, committed and queued in sequence order by the back,
   which alone queues writes, so a restart discards only words, a record and
   a read in the port.
6. A planner read waits only on writes queued by older commands, an
   operation staying queued until the write half of its read-modify-write. A
   scrub read-modify-write writes back the word it read, so a read beside it
   finds the same data and does not wait. The writes of a younger command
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
12. A read carries its command's tag. A stale walk keeps its read until the
    word returns and then drops it, and the back takes the command only once
    no read of its walk is in the port or in flight. No response can then
    reach another command, so the generation bit of the design's tags has no
    case to guard in the model (section 5.11).
13. The full model runs at a read latency of 2, and two runs at 4, one for
    safety with the scrubber and one for liveness without it. A scrub
    read-modify-write finishes in the next cycle that no lookup takes, so it
    cannot stop progress.
14. Walks start oldest command first at the end of a cycle. The read port
    takes the push engine's read first, then the back's, then the front's, and
    the front offers reads in the order of the design (section 3.1).
15. A push engine read waits on queued writes like every planner read
    (section 5.13).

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
* The pipeline model has three commands in flight and two walks, where the
  design keeps eight commands with six walks. The wide run has four
  commands and three walks and checks safety only, without copy commands and
  scrub reads. With copy commands, run by hand, it had passed about 2.8
  million states unfinished when the five-minute limit stopped it. Five
  commands with four walks, without copies and scrub reads, had passed about
  2.6 million states in a search bounded to 16 cycles, and 2.8 million in one
  bounded to 20 cycles, both unfinished at the same limit. Rumur has
  no hash compaction that would trade completeness for size. The rules
  checked here relate an older writer, a younger reader and the command in
  the back, and a further walk adds one more record to compare, but that no
  rule depends on the number of walks is argued, not checked. Full windows of
  eight are driven by the top-level tests ``random_overlap``,
  ``random_overlap6`` and ``slot_wrap_hammer``.
* The read port holds one read waiting for its check, where the design's
  port has three slots, and reads that have passed are granted oldest command
  first rather than in the order they passed. The check is made in the cycle
  the read enters the port, a cycle earlier than in the design.
* A walk hit by a push is marked stale before the front offers a read in
  that cycle, so the model never issues the one read that the design still
  offers in the cycle of the hit. The design drops that read's word, and the
  back walks the command again in both.
* The pipeline model has one bank, two words and abstract commands in place
  of the planner's walk. The push engine is one read of word 1 and one full
  write, in place of its record reads, word reads and header writes. Chunk
  metadata, allocation and abort are not modelled, and the last two are left
  to the message model. Chunk metadata is read by the back only, for the
  oldest command, once every older command has queued all of its writes,
  and the metadata port answers a read with every earlier write, so it needs
  no record, which is argued, not checked.
* Errors, initialization, the completion FIFO space check and barriers are
  not modelled.
