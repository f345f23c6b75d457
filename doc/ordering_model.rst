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
covers the planner itself cycle by cycle, with its command table, read records,
restarts, the wait on queued writes and the read-modify-write at the bank.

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
arrays with every queued write applied, which is what the planner sees once its
reads wait on queued writes. A split pops a chunk and stays uncommitted until a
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
Next-hop table                 2 entries, adjacencies 0 to 2, entry 0 writable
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

================  ============================================================
Switch            Rule
================  ============================================================
``NEXTHOP_WAIT``  a LIVE next-hop write waits until every lookup in flight at
                  the last LIVE level write of an earlier command has left
``DRAIN_WAIT``    an unlinked chunk is cleaned only after every lookup in
                  flight at the unlink write has left
``FRESH_FIRST``   the LIVE operations of a command wait for its FRESH ones
================  ============================================================

Rules 1, 2, 4 and 6 of the ordering rules are always on. Dropping rule 4
reorders versions, which the reference cannot express, so it has no switch.

3 Pipeline Model
================

3.1 Structure
-------------

The pipeline model has two words of two one-bit lanes in one bank, so that
every access competes for the same port. Word 0 stands for a level word that
walks read and word 1 for a word below it. Every cycle, one access is granted
in this order of priority: a lookup, the write half of a read-modify-write, the
oldest eligible command write, the oldest eligible planner read, and a scrub
read. A planner read returns its word two cycles after the grant.

Two command kinds carry the access patterns of the real commands. A set
(``SET``) reads one word and, if the lane differs, queues a partial write,
which the bank performs as a read-modify-write. It stands for a single-entry
add, delete or modify. A copy (``COPY``) reads word 0 and then word 1, and
queues a full write of word 1 built from both reads. It stands for a split that
copies a leaf into a new chunk, and for any command that rewrites a word in
full from its own read. The read record holds one word, so a copy overflows it
and runs alone.

A command queues its write when its reads return, and a command that queues a
write to a word in a younger command's record restarts the younger command,
which drops its reads and its queued write. Commands commit in sequence order,
and the commit compares the planned write with the write that the same planner
rule gives on a reference image updated in sequence order.

The sizes of the pipeline model are given in the following table.

=============================  ===============================================
Item                           Size
=============================  ===============================================
Banks                          1
Words                          2 words of 2 lanes of 1 bit
Commands in flight             3 (4 in the design)
Read record                    1 word
Read latency                   2 cycles
Read-modify-writes in flight   1 per bank
Inputs per cycle               lookup, scrub word, arriving command
=============================  ===============================================

3.2 Properties
--------------

The properties of the pipeline model are listed below.

=====================================================  =======================
Property                                               Kind
=====================================================  =======================
command planned from the data that sequence order      assertion at commit
gives
arrays match the reference once writes are performed   invariant
committed in sequence order                            invariant
every command completes                                liveness
=====================================================  =======================

3.3 Rule Switches
-----------------

The switches of the pipeline model are listed below.

=====================  =======================================================
Switch                 Rule
=====================  =======================================================
``READ_WAITS``         a planner read waits on older queued writes and on any
                       read-modify-write in flight to the word
``RESTART_ON_WRITE``   a queued write to a word in a younger command's record
                       restarts that command
``ALONE_WAITS_OLDER``  a command that runs alone starts its reads only after
                       every older command has queued its writes
``SAME_WORD_HOLD``     a write to the word of a read-modify-write in flight,
                       scrub included, is held until its write half is done
=====================  =======================================================

4 Results
=========

The results below were measured by ``make model`` with two verifier threads.
The time is the verifier run, which includes the liveness pass, and does not
include the C compile, which takes about 40 s for the message model.

The runs of ``make model`` are given in the following table. A variant is
named by the switch that it sets to false, and its steps are the rules fired
in its counterexample.

========================================  ==========  ============  =====  ========
Run                                       States      Rules fired   Time   Steps
========================================  ==========  ============  =====  ========
message model                             5,004,330   20,623,141    199 s  no error
pipeline model                            516,112     6,894,816     121 s  no error
message, ``NEXTHOP_WAIT``                 11,178      28,987        0 s    9
message, ``DRAIN_WAIT``                   9,946       26,855        0 s    8
message, ``FRESH_FIRST``                  146         281           0 s    3
pipeline, ``READ_WAITS``                  12,917      58,086        0 s    6
pipeline, ``RESTART_ON_WRITE``            9,379       39,234        0 s    5
pipeline, ``ALONE_WAITS_OLDER``           54,417      487,968       3 s    7
pipeline, ``SAME_WORD_HOLD``              139,008     1,247,893     6 s    16
========================================  ==========  ============  =====  ========

Both full models also prove their liveness property, which takes about half
of their run time. The state counts of the variants change a little from run
to run, because two threads share the search.

Each variant stops at its first error. The search is breadth first, so the
counterexample is short, although the two threads can report different ones of
the same length.

5 Counterexamples
=================

Each counterexample below was found by dropping one rule, and is the reason for
that rule. Sections 5.1 and 5.5 led to rules that were not in the architecture
specification.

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

5.4 Read Passes a Queued Write
------------------------------

Found without ``READ_WAITS``. A set of a lane to 1 is queued, but its
read-modify-write cannot start because a scrub read-modify-write holds the
bank's one slot. A younger set of the same lane back to 0 reads the word before
the older write is performed, finds the lane already 0 and queues nothing, so
the lane ends at 1. This is the case of an add followed at once by a delete of
the same prefix.

5.5 Copy Reads Behind an Older Read
-----------------------------------

Found without ``ALONE_WAITS_OLDER``. A set of a lane in word 0 has read the
word and its read is returning. A copy that arrives behind it reads word 0
before the set queues its write. The copy's reads are not in a record, so
that write does not restart it, and the copy's full write of word 1 is built
from the old lane. The rule adopted is that a command that runs alone
issues its first read only after every older command in flight has queued its
writes.

5.6 Read Inside the Latency Window
----------------------------------

Found without ``RESTART_ON_WRITE``. A set of a lane to 1 and a set of the same
lane back to 0 arrive in consecutive cycles. The younger reads the word one
cycle after the older, while the older read is returning, so it sees the old
value and queues nothing. The wait on queued writes cannot catch this, because
nothing is queued yet, and the restart on the older's queued write does.

5.7 Scrub Write-Back Over a Full Write
--------------------------------------

Found without ``SAME_WORD_HOLD``. A scrub reads word 1 and, in the cycle
between its read and write halves, a committed copy writes word 1 in full. The
scrub write half then restores the old word.

6 Decisions
===========

The writer of the models had to decide the points below. Each one is needed by
the RTL and belongs in the specification.

1. A LIVE write to the next-hop, group or bucket arrays waits for 32 cycles
   after the last LIVE write of an earlier command to any level entry or header
   array (section 5.1).
2. A command that runs alone issues no read until every older command in
   flight has queued its writes, and younger commands issue no read until it
   has queued its own (section 5.5).
3. Commands commit in sequence order. A younger command can have writes queued
   before an older one commits, and a restart discards them.
4. A planner read waits only on writes queued by older commands and on a
   read-modify-write in flight to the word. The writes of a younger command
   cannot be performed before the older command commits, so waiting on them
   would deadlock. The models implement this rule, and no variant drops it.
5. An operation is LIVE when its word is reachable in the planner view, which
   includes every earlier command's queued writes. A chunk is FRESH only to the
   command that popped it.
6. The unlink is the performed parent write of a collapse, not its queueing,
   and the drain count starts from it.
7. A split that finds the pool empty fails with ``NO_SPACE`` even while a chunk
   drains, because draining chunks count as allocated.
8. The bank ranks planner reads after command writes and before scrub reads.
   The architecture specification does not place them in its priority list.
9. The same-word hold covers full-word command writes and cleaning writes as
   well as partial ones (section 5.7).

7 Limits
========

The models leave out the points below. The top-level tests must cover them.

* The message model has one root entry, one /2 prefix and one lookup in
  flight. Lookups do not interact with each other, so a second lookup adds no
  new ordering between a lookup and the writes. A version with two lookups and
  a second /2 prefix ran past five minutes.
* Each command has at most one LIVE write in the message model, so no command
  is partly visible. Range writes, header pushes and /0 changes are not
  modelled. ECMP groups and buckets are not modelled beyond the next-hop rule.
* Cleaning is one step in the message model, and it is not in the pipeline
  model.
* The pipeline model has three commands in flight instead of four, one bank,
  and abstract commands in place of the planner's walk. Allocation and abort
  are left to the message model.
* Errors, initialization, the completion FIFO space check and barriers are
  not modelled.
