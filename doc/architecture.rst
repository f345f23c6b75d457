==============================
Henna-FIB microarchitecture
==============================

.. sectnum::

Design
======

Henna-FIB has two halves that meet only at the memory banks. The lookup
pipeline is a fixed chain of 32 register stages that never stalls. The update
engine turns route commands into word writes, orders them, and places them
into bank cycles that lookups leave free. Every lookup-visible array is split
into eight banks, and in every cycle a lookup wins its bank.

The block runs on one clock (``clk_i``, 600 MHz) with one asynchronous
active-low reset, released through a two-stage synchronizer. The data flow is
shown below.

.. code-block:: text

   lookup ─► front end ─► L16 ─► L24 ─► L32 ─► L40 ─► L48 ─► L56 ─► L64 ─► resolver ─► ECMP ─► result
                           │      │      │      │      │      │      │        │ next hop  │ group, bucket
                     ┌─────┴──────┴──────┴──────┴──────┴──────┴──────┴────────┴───────────┴──────┐
                     │  banked arrays, one scheduler each; a lookup always wins its bank          │
                     └─────▲───────────────────▲──────────────────────▲───────────────────▲──────┘
                           │ write queues      │ planner reads        │ cleaning          │ scrub
   AXI4 ─► command FIFO ─► planner ─► sequencer ◄── chunk allocators          scrubber ◄── ECC reports
                                         │
                                         ▼
                             completion FIFO ─► AXI4-Lite registers, interrupt

The units and their modules are listed below.

======================================= ============================= ==========================================
Unit                                    Modules                       Function
======================================= ============================= ==========================================
Command and register interface          ``hf_cmd_axi``, ``hf_csr``    AXI4 window, command FIFO, registers,
                                                                      completion FIFO, error log, interrupt
Update planner                          ``hf_planner``                validation, walk, range reads, entry
                                                                      rules, splits, header rewrites
Chunk allocator                         ``hf_chunk_alloc``,           free lists, chunk metadata, deferred
                                        ``hf_chunk_meta``,            reclamation and cleaning
                                        ``hf_reclaim_wait``
Write queues and sequencer              ``hf_write_queue``,           per-level queues, commit and abort,
                                        ``hf_sequencer``,             ordering, in-order completion, root
                                        ``hf_root_hdr``               headers
Bank scheduler                          ``hf_bank_sched``,            one per array: lookup priority,
                                        ``hf_array``                  read-modify-write, planner reads,
                                                                      initialization, cleaning, scrub
Lookup front end                        ``hf_lookup_fe``              registers the lookup, family, miss
                                                                      action and bypass
Level stage                             ``hf_level_stage``            one per level: entry and header read,
                                                                      correction, walk decision
Result resolver                         ``hf_resolver``               next-hop read, action, result register
ECMP resolver                           ``hf_ecmp``                   group read, bucket index, bucket read
ECC and scrubber                        ``hf_secded_enc``,            encode, correct, report, repair and walk
                                        ``hf_secded_dec``,
                                        ``hf_scrubber``
Memory wrappers                         ``hf_ram_sp``,                macro tiling, eight banks with a lookup
                                        ``hf_ram_1r1w``,              read path and an update path
                                        ``hf_banked_ram``
Telemetry                               ``hf_telemetry``,             per-table occupancy and churn figures,
                                        ``hf_event_counter``          block-wide counts, snapshot shadows
Reset synchronizer                      ``hf_rst_sync``               two-stage release
======================================= ============================= ==========================================

Data structures
===============

Levels
------

The key is left aligned. A table in IPv4 mode uses key bits 127 to 96 and a
table in IPv6 mode bits 127 to 64. Level 16 is indexed directly by the table
and the top 16 key bits. Every deeper level is a pool of 256-entry chunks,
indexed by a chunk ID and the next key byte. A prefix is stored at the first
level whose depth reaches its length, expanded over the entries it covers in
its chunk. The levels are listed below.

======= ==================== ====================== ============== ==========
Level   Index                Lengths stored         Full pool      Words
======= ==================== ====================== ============== ==========
16      table, key[127:112]  1 to 16 (0 is the      direct,        65,536
                             root header)           4 x 65,536
24      chunk, key[111:104]  17 to 24               8,192          524,288
32      chunk, key[103:96]   25 to 32               4,096          262,144
40      chunk, key[95:88]    33 to 40               2,048          131,072
48      chunk, key[87:80]    41 to 48               4,096          262,144
56      chunk, key[79:72]    49 to 56               512            32,768
64      chunk, key[71:64]    57 to 64               512            32,768
======= ==================== ====================== ============== ==========

The reduced configuration divides every pool by 16, the next-hop table by 8
and the ECMP tables by 8 and 16, and keeps the level-16 table.

Entry, word and header
----------------------

An entry is 22 bits, four entries form an 88-bit word, and the word is stored
with 8 SECDED check bits. Lane ``i`` of a word holds the entry whose two low
index bits are ``i``. The entry fields are given below.

============= ===== ==========================================================
Field         Bits  Meaning
============= ===== ==========================================================
``child``     21    Longer prefixes exist below, ``payload`` is a child chunk
``inherited`` 20    No prefix of this level covers the entry, the route is
                    the chunk header (or the root header at level 16)
``length``    19:15 Length within the level, 1 to 16 at level 16, 1 to 8
                    below
``payload``   14:0  Next-hop index of an own route, or child chunk ID
============= ===== ==========================================================

A pivot (``child`` set) keeps its own route in the child's header, so it
needs no route field. On a pivot, ``inherited`` set means that the child's
header copies this chunk's header.

A chunk header is 23 bits (``valid``, a 7-bit absolute length, a 15-bit next
hop) with 6 check bits. It holds the route the chunk inherits from its parent
entry, or ``valid`` 0. The four root headers (one per table, the /0 route)
are registers in ``hf_root_hdr``. A clean chunk has every entry
``inherited`` with other fields 0 and a header with ``valid`` 0.

Resolver tables
---------------

A next-hop entry is 20 bits with 6 check bits: a type (FORWARD, ECMP, DROP,
PUNT) and an 18-bit value (adjacency or group). A group number is checked in
all 18 bits when it is written, so the resolver reads only the low 12. A group
entry is 29 bits with 7 check bits: an 11-bit count (0, or 16 to 1,024) and
an 18-bit base. A bucket is an 18-bit adjacency with 6 check bits. The bucket
of a lookup is ``base + ((hash * count) >> 16)``, which shares the hash space
evenly among the buckets without a divider.

Banks
-----

Every lookup-visible array has eight banks. The bank of an access follows
from its address as given below.

=========================== ======= ======================= ==================
Array                       Word    Bank                    Rows per bank
=========================== ======= ======================= ==================
Level-16 entries            96      key[116:114]            8,192
Level 24 to 64 entries      96      key byte [4:2]          chunks x 8
Level 24 to 64 headers      29      chunk ID [2:0]          chunks / 8
Next-hop table              26      index [2:0]             4,096
ECMP groups                 36      group [2:0]             512
ECMP buckets                24      index [2:0]             32,768
=========================== ======= ======================= ==================

The row of a level-16 entry word is ``{table, key[127:117]}`` and that of a
deeper entry word ``{chunk, byte[7:5]}``, so a chunk's 64 words spread over
all eight banks. Each bank is a grid of single-port macros behind
``hf_ram_sp``, which uses flops for arrays of 4,096 bits or less.

Both rules are one mapping, which the package functions ``entry_addr``,
``chunk_word``, ``word_bank``, ``word_row`` and ``word_chunk`` implement for
every unit. An entry word's linear number is the table or chunk ID above the
word's index in it. Its low three bits select the bank and the rest the row.
In the formal configuration a chunk is one word, so its bank is chunk ID
[2:0] and its row chunk ID [14:3], as for headers, and the four words of the
first level sit in banks 0 to 3 of row 0. An array with fewer words than
banks gets one row per bank (``bank_rows``). The level-16 sweep then starts
only the bank that holds the table's word, and the scrubber walks only the
banks that hold words. A one-row flop memory keeps a spare row because its
address is one bit wide. The formal configuration also shortens every write
queue to four operations.

Lookup pipeline
===============

Stage map
---------

A lookup sampled at edge t is registered by the front end (cycle 0) and its
result register is written at the end of cycle 31, so the result is sampled
at edge t+32. Each level takes three cycles. The cycle map is given below.

======== ================== ==================================================
Cycle    Module             Work
======== ================== ==================================================
0        ``hf_lookup_fe``   register valid, table, key, hash, tag, family,
                            miss action and bypass
1-3      level 16           entry access, output mux register, correct and
                            decide (root header as the inherited route)
4-6      level 24           entry and header access, mux register, correct
                            and decide
7-21     levels 32 to 64    three cycles each
22       ``hf_resolver``    final decision, next-hop access
23       ``hf_resolver``    next-hop mux and correction, decode
24       ``hf_ecmp``        group access
25       ``hf_ecmp``        group mux and correction
26       ``hf_ecmp``        partial products of hash and count, with the base
                            as an extra carry-save row, and the empty or
                            uncorrectable group check from registers
27       ``hf_ecmp``        final add, bucket address register
28-30    ``hf_ecmp``        bucket access, mux register, correction
31       ``hf_resolver``    result formation into the result register
======== ================== ==================================================

In the formal configuration, which has two levels, a delay line of 15
registers (``LEVEL_PAD``, three cycles for each missing level) sits between
the last level and the resolver, so the resolver, ECMP stages and result keep
the cycles above.

The access of a stage is driven combinationally from its input register, and
the scheduler of that array keeps the bank free of update accesses in that
cycle. A lookup occupies the entry bank selected by its key at every level,
whether or not it still walks there, so the grant never waits for data. The
exception is a lookup in an IPv4 table, which occupies no bank at levels 40
to 64. Header, next-hop, group and bucket banks are occupied only when the
lookup reads them. Lookups that enter before initialization ends make no
access and return DROP with length 0.

Walk and result
---------------

At each level a walking lookup continues when its corrected entry is a pivot.
Otherwise the level gives its route: the entry's own route when
``inherited`` is clear, else the chunk header (the root header at level 16).
The deepest route reached is the longest match, so no lengths are compared.
A route with ``valid`` 0 is a miss and returns the table's miss action with
length 0. A pivot at level 64, or at level 32 in an IPv4 table, and any
uncorrectable word that the lookup uses, give ERROR.

Update engine
=============

Commands
--------

Commands arrive as four 64-bit beats through the AXI4 window and wait in a
512-entry FIFO built on single-port macros, written once per command. The
planner takes one when initialization is done and the completion FIFO has
room for every command in flight. Each command gets a sequence number and
completes exactly once, in sequence order. Three head slots hold the next
commands read from the RAM. The planner's take arrives late in the cycle, so
the slots and the FIFO level are formed for both outcomes of a pop from
registers, and the take only selects between them.

The 256-entry completion FIFO is built on two single-port RAM banks, with
even positions in one and odd positions in the other, so a push and a read
that fall in one bank are rare. When they do, the push is written and the
read waits one cycle. The next push then goes to the other bank, so no read
waits longer. A read takes three cycles to a head slot, because its data is
registered before the SECDED decode. Pops come at least two cycles apart, so
four head slots keep the head valid whenever the FIFO holds a record, as the
registers require. A push into a FIFO whose records are all in the head slots
goes straight to a slot. A push that finds the RAM empty while older records
are still in the read stages follows them through those stages, because a
trip through the RAM could leave the head slots empty. Records enter the RAM
only while the slots and read stages are full or the RAM already holds
records. A record read back uncorrectable is reported with its bank (the low
position bit) and row. A register read of the completion data pops the FIFO
one cycle after the read is accepted, from a register of the register port,
so the read address reaches no counter of the FIFO. The next read is
accepted only after the response has left, so it always finds the new head.
The free count that the planner reads and the completion interrupt follow
the pop one cycle later than the read.

Planner
-------

The planner validates a command, walks from level 16 along pivots to the
level that holds the prefix, reads every word of the prefix's range, and
queues writes. The entry rules for a prefix P of within-level length l are
listed below.

=========== ================================= ================================
Command     Entry that is not a pivot         Pivot (route in the child header)
=========== ================================= ================================
add P       becomes P when ``inherited`` or   child header becomes P when it
            its length is below l             ranks below P
delete P    with length l, becomes the        child header of P's length
            replacement (own when it lies     becomes the replacement
            within the level, else
            ``inherited``)
modify P    with length l, gets the new next  child header of P's length gets
            hop                               the new next hop
=========== ================================= ================================

Headers rank by length, and ``valid`` 0 ranks below every length, so adding a
/0 fills headers that had no route. The status of a route command follows
what is visible. EXISTS and NOT_FOUND are decided from the range, and a
prefix whose whole range is held by longer routes is stored nowhere, so add,
modify and delete of it complete OK with no change. A change of a /0 route
is decided from the root header alone.

An add whose walk ends on a leaf above P's level splits. It takes one chunk
per level from below the leaf down to P's level. Every new chunk gets the
leaf's route as its header, each new chunk above P's level gets one pivot to
the next, and the last gets P's entries. A new chunk is clean when popped, so
only its header and the words that hold the pivot or P's entries are written
(as FRESH operations), before the leaf is rewritten as a pivot (a LIVE
operation). An add that splits under an inheriting leaf takes the
leaf's route from the header of the leaf's chunk (the root header at level
16), read through the read port, because the metadata record keeps no copy of
it. When a pool is short but chunks being reclaimed would cover the
need, the add waits for them, and NO_SPACE is returned only when free and
reclaiming chunks together fall short.

Header rewrites keep every chunk header equal to the route its parent entry
resolves to. The children of pivots in P's range are rewritten directly. A
/0 change rewrites the root header and then sweeps the table's 16,384
level-16 words for inheriting pivots. In the sweep each of the eight
level-16 banks walks its 2,048 rows of the table on its own, in every cycle
that neither a lookup nor the update access takes that bank, corrects each
word in its own decoder, and keeps only words with an inheriting pivot in a
four-word FIFO. The FIFOs refill a two-entry output stage from its registered
state, and the planner takes one word per cycle from the stage's offer
register, so the planner's pop only moves words within the stage.

A word with an error is reported by the sweep itself, three cycles after its
read, through a holding register of its own in the scrubber, and an
uncorrectable word is not kept. The sweep's reports leave at least one round
of the scrubber's arbiter (48 cycles) apart, so the holding register is always
free when the next one arrives. When several banks find an error in the same
cycle, or a bank finds one before the round has passed, the lowest such bank
reports it. Every bank with a failing word, the reporting bank included,
discards the words it has read since and reads the failing word again, so the
choice of the reporting bank is registered and reaches neither the FIFOs nor
the row pointers. The reporting bank's next read is quiet: it keeps a
corrected word, skips an uncorrectable one and reports nothing. The other
banks read their word again once a report can leave. A word counts as failing
when its syndrome is not zero, which is known before the decoder's single and
double flags. The sweep stays busy
until its last report has left. It makes no hazard check per word, so it
starts only once every queued write has been performed. No level-16 entry
write can be queued by the /0 change itself.

A command commits once it can no longer fail, after validation, the walk, the
range reads and allocation. A range of more than one word is checked in one
read pass and written in a second pass after commit, so queued writes of an
uncommitted command never fill a queue. A /0 change commits after reading the
root header, and its scan skips and logs any uncorrectable word.

Every planner read first checks the write queues and waits while a queued or
in-flight write to the same word exists, so it always sees earlier commands.

The planner has a walk front and a plan back, so that up to eight commands
are in flight, as many as the sequencer has slots. The front takes commands
in order, gives each its sequence number and decodes it. A command counts
against the sequencer's slots and the completion FIFO from the cycle it is
taken until its completion is posted. The front counts it until its first
commit or abort, and from then on the sequencer counts its slot as active,
so the front takes a command only while fewer than eight are held, however
long a committed command's writes wait. For a single-entry add, delete or
modify whose range is one word, and for a readback of any array word, the
front issues the walk reads and the range read at once, with up to six such
commands walking side by side and their reads interleaved on the read port.
Each walk has at most one read in flight, its next read is offered to the
read port in the cycle the word it follows leaves the port's response head
register, one cycle after the word arrives, and its words are kept in the
command's slot. A walk read waiting for the port whose array is that of the
front's last read is offered first, ahead of a new one. This order once let
reads of one array follow each other on consecutive cycles, and the
schedulers now grant reads of different arrays on consecutive cycles as well
(Bank scheduler). A readback of a root header is not
walked ahead, because the root headers are registers that neither the hazard
check nor the records cover. The back plans one command at a time, oldest first. It checks,
commits and queues the writes of a walked command from the words the front
read, and it waits for that command's completion room, allocation and header
rewrites as before. Next-hop, group and bucket writes need no read and go
straight to the back.

The numbers of slots and walks are sized from the cycles of one IPv6 /64
modify, the longest single-entry walk, under IPv6 lookups at one per clock
with the minimum idle pattern. The breakdown below was traced in the test
``meas_modify_rate64_short`` with four slots and three walks, which gave
16.69 cycles per command. Each figure is the mean over 1,400 modifies.

=========================================== =========== =====================
Step                                        Cycles      Notes
=========================================== =========== =====================
Intake to the walk's first read             2.2
One walk read, offered to word returned     6.0         5 to 13; hazard
                                                        check, scheduler
                                                        grant, three-cycle
                                                        array read
Word returned to the next read offered      0
Walk of seven reads, levels 16 to 64        42.9
Last word to the back taking the command    1.2
Back, taken to commit                       10.0        replay of six walk
                                                        words, range word
Back, taken to end                          11.0
Range write pushed to performed             7.3
End to completion                           8.3
Intake to completion (slot held)            65.6
=========================================== =========== =====================

With four slots at most one command can start every 65.6 / 4 = 16.4 cycles,
and three walks of about 45 cycles allow one every 15 cycles, so both bound
the rate close to the measured figure. The read round trip was not shortened
instead, because the grant and the array read take five of its six cycles.
Eight slots and six walks raise the two bounds to about 8.2 and 7.5 cycles.

With eight slots and six walks alone the same test gave 15.08 cycles. The
read port was then offered a read in every cycle but granted 0.47 reads per
cycle. A scheduler registers its candidates, so it grants a read one cycle
after the read is offered, and at that time only the scheduler that had just
granted a read took the port's next read as its following candidate.
Consecutive reads of different arrays therefore went out one every other
cycle, and the seven reads of a /64 modify took at least 14 cycles of the
port. With the front offering a waiting read of its last read's array first,
a third of the grants followed a grant of the same array and the port
granted 0.56 reads per cycle. Every scheduler now also takes the next read
while another array holds the head (Bank scheduler). The figures below were
traced in the same test before that change.

=========================================== =========== =====================
Step                                        Cycles      Notes
=========================================== =========== =====================
One walk read, offered to word returned     7.2 to 11.2 mean per level, waits
                                                        in the read port
Walk of seven reads, levels 16 to 64        66.6
Last word to the back taking the command    9.4
Back, taken to end                          11.3
Intake to completion (slot held)            99.8
Command to command                          12.6
=========================================== =========== =====================

The back, at 11.3 cycles per command, and the slots, at 99.8 / 8 = 12.5
cycles, now bound the rate together. Registering the emitter's loads later
added one cycle to the back, and the same test then gave 12.89 cycles per
command. The read port's response head register then added a cycle to every
planner read, seven to a /64 walk, and the same test gave 13.32 cycles per
command. With the schedulers also taking the next read for another array's
head, and without the head register, it gave 11.34 cycles per command
(``make test``). Each slot keeps the eight words and
eight read records of its walk, so a push is compared with up to 56 records
of the seven younger commands. What restarts is unchanged. A stale command
is walked again by the back alone, as are the commands that are not walked
ahead.

The back takes a command only once no read of its walk is in flight. Its
walk logic is the one used for a serial walk, and the first reads it issues
for a walked command are answered from the front's words in order, one per
cycle, without using the read port. The port holds the word it answers with
in a register, which takes the command's first word in the cycle after the
back takes the command and the next word whenever one is popped, so the
front's word select does not reach the back. The words the front read are exactly
the words that walk asks for, because both follow the same pivots from the
same words. Any later read of the command, such as the header read of a
split, goes to the read port. A walk that the front has not started when the
back reaches its command is walked by the back.

A walk of a younger command can read a word that an older command has not
yet written. Each walking command therefore keeps a read record of every word
it has read (array, bank and row), written in the cycle its read passes. A
read passes in the cycle after its hazard check, when it is first offered to
its scheduler. Every operation pushed into a write queue is compared in that
cycle with the records of all younger commands and with the read passing in
the same cycle. A hit marks the younger command stale, and a stale walk
issues no further read, except the read that was already waiting to be
offered in the cycle of the hit, or that follows the word presented by the
response head register in it. The front offers that read from the word
alone, so that no push reaches the read port's request in the same cycle,
and the back discards the word it returns with the rest of the walk. A modify decides only from the pivot lane
of each walk word and from the lanes of its range, and its write is merged
into the word by lane, so its records keep those lanes and a write to other
lanes of the word does not hit them. Adds and deletes update chunk records
from whole words, so their records cover every lane. A read that passes the
hazard check after the push waits for the write as before, so between the two
checks no write can be missed.

A walk word is used one cycle after it arrives, when the read port's head
register presents it, or later when older responses wait ahead of it. A
push can therefore fall between the array read of a walk word and the
decision taken from it. The cases are listed below for a walk read R whose
word arrives in cycle A and is presented in cycle P (A+1 at the earliest),
and for the next read R' that the front decides from that word.

=============================== =============================================
Push                            Outcome
=============================== =============================================
to R's word, after R passed     R's record holds the word from the cycle after
and before P                    R passed, so the walk is marked stale by cycle
                                P at the latest, and the decision in P offers
                                no R'
to R's word, in the cycle R     compared with the passing read, which marks
passes                          the walk stale as before
to R's word, in cycle P         the record is hit and the walk is marked stale
                                from P+1; R' is still offered from the word,
                                the one read a stale walk may still issue,
                                its word starts no further read, and the back
                                walks the command again (it also sees a hit
                                in the cycle it takes the command)
to R''s word, in P or earlier   R' reaches the port's slots in P+1 at the
                                earliest, so its hazard check finds the push
                                in its queue and R' passes only after the
                                write is performed
to R''s word, in the cycle of   counted by the check itself, as for every
R''s check                      planner read
to R''s word, in the cycle R'   compared with the passing read, which the
passes                          slot's request register holds from P+1
to R's word, in P, while R'     the walk is marked stale from P+1, and a stale
waits in the front for the      walk's waiting read is never issued
port
=============================== =============================================

A response that a walk left behind is recognised by its generation bit in
the cycle the head register presents it. The walk slot cannot have moved on,
because the slot waits for the response and the front takes it from the head
register in that cycle. A walk slot is given to the next command only
after every read of its last walk has returned, and each response carries its
slot and a generation bit, so a response of a discarded walk is dropped and
never taken for a word of the next one. The back discards the words of a
stale command and walks it again from level 16 itself. It does the same for
every command that the front does not walk ahead: an add that splits, a range
of more than one word, a change of the /0 route, a readback of a root header
and a barrier. The back
starts such a walk only after every older command has queued all of its
writes, so the hazard check alone protects it, and these commands in effect
run alone. Restarts are counted in ``PLAN_RESTARTS``.

The back decides from the front's words only after every older command has
queued its last write, including the header writes of its push. A push in
the cycle the back takes the command is compared as well. A word read by the
front is then either newer than every older write to it, or its record has
been hit. Chunk metadata is read by the back only, for the oldest command,
so metadata counts need no record. A word read ahead can arrive before the
record of its chunk, so the back applies a range word only once that record
has been read. The record holds no copy of the chunk header. A collapse reads
the header of the collapsing chunk from the header array through the read
port instead, as a split under an inheriting leaf reads the header of the
leaf's chunk (the root header for a leaf at level 16), so a header push never
has to write a record. Completions stay in sequence order and are posted
once, a failed command still queues nothing, and a barrier waits in the back
until every older command has completed, the lookups that could see their
last write have left the pipeline and every chunk they freed is back in its
free list.

The walk registers each evaluated range or sweep word, together with its
write lanes, header lanes, address, index and the word as read, and the back
registers each emitter load and each range record update. The emitter
therefore loads a range word from registers in the cycle after its answer,
and the chunk record takes the update in the same cycle. A load that finds
the emitter still busy waits in the back's register, and the walk keeps the
word in place because it takes a new word only in a cycle in which that
register can take a load. The back closes a range record only after its last
update has been applied, and it takes the next command only once the waiting
load has left.

The read port keeps a three-slot queue that holds each read until its hazard
check clears. The check is made on the oldest read not yet cleared, compares
it with every queued operation and with the operation pushed in the same
cycle, and is registered in the read's slot. The head read is offered to its
array from the cycle after its check, and the read behind it is offered as
the next read, so one array can grant reads on consecutive cycles. Both
offers leave the read port from flops. The check adds one cycle to every
planner read, and no push can fall between the check and the offer, because
the push of the check's own cycle is part of the check.
Responses return in order with a tag naming the push engine, the back or one
of the front's walk slots. They leave the port from a head register, which
takes the oldest word of an eight-entry FIFO, or the arriving word when the
FIFO is empty, and which is loaded whenever it is empty or popped. Every
consumer therefore decides from a register one cycle after the word arrives,
and none sees the FIFO's read pointer. The front works out the step of each
walk (the lane it follows, the next level and the next index) from its own
registers before the word is presented, so the response tag only selects
among slots. A walk tag also carries a generation bit that
changes each time the slot takes a command, and a response whose slot has
moved on is dropped.

The planner is split into the following modules.

============================= ==================================================
Module                        Function
============================= ==================================================
``hf_planner``                front, read port, split, records and push
                              engine around the plan back
``hf_planner_port``           read port sharing, tags, replay of walked words
                              to the back
``hf_planner_front``          command intake, sequence numbers, walks read
                              ahead, read records and restarts
``hf_planner_plan``           command handed to the back, decode, walk and
                              emitter
``hf_planner_back``           phase register, emitter load and record read
                              registers
``hf_planner_back_command``   decode, walk, readback, barrier and end phases
``hf_planner_back_range``     range passes, default route and level-16 sweep
``hf_planner_back_split``     split phases, from the pool wait to the link
``hf_planner_back_collapse``  record close, collapse and rebuild phases
``hf_planner_end``            commit, abort and end, status, completion record
                              and error report
``hf_planner_decode``         decode, argument checks, readback addresses,
                              resolver-table writes
``hf_planner_walk``           walk and range passes, next walk address
``hf_planner_eval``           entry rules for one word
``hf_planner_emit``           range-word operations, write-queue pushes and
                              child header rewrites
``hf_planner_split``          pool checks, pops, new chunks and the link
``hf_planner_meta``           metadata upkeep, record rebuild, collapse
``hf_planner_read``           read port with hazard check and tagged responses
``hf_push``                   header push engine
============================= ==================================================

Pushes through deeper chunks are made by the push engine (``hf_push``), which
has one unit per chunk level (``hf_push_level``). A chunk whose header the
planner rewrites is queued as a seed for the unit of the level below the
range. A unit reads the chunk's metadata record and queues the chunk when its
inheriting-pivot mask is not empty. It then reads the words named by the mask,
one per cycle. Each word read reserves an entry in the level's frontier buffer
(``hf_push_frontier``), and the response fills the entry with the word's
inheriting pivots. The unit of the next level takes these children one per
cycle, issuing the child's header write in the same cycle and its record read
in the next one. The frontier buffer keeps the lanes of its head entry in a
register of its own. That register is loaded with the lanes of the entry
behind the head, or of the word filled in the same cycle, when the head
leaves, so the offer of a child starts from registers and the grant of the
header writes across the levels passes no pointer select.
The buffers of the engine are listed below.

=================== ======================== ==================================
Buffer              Entries                  Contents
=================== ======================== ==================================
Seed queue          32                       seed chunk and its entry index
Record pipeline     4 per level              chunks whose record read is in
                                             flight or whose record is
                                             registered
Chunk queue         4 per level              chunks with words left to read
Frontier buffer     ``CHILD_DEPTH`` per      one word read each, then the
                    level (8)                word's inheriting children
Header write buffer 2                        level and chunk of each header
                                             write
=================== ======================== ==================================

Record reads are pipelined, one per cycle and level, and in order, so a chunk
with no inheriting pivots costs one cycle. A record read leaves the engine
from a register in the cycle after its chunk is taken, and its answer comes
two cycles later. The answer is registered before it reaches the chunk queue,
and a chunk is taken only while the queue has a place for every chunk in the
pipeline. A push writes no record, so the record port of a level is left to
reads. The header writes of all levels together leave the engine at up to one
per cycle. Reads and header writes go to the deepest level first. Every word
read has its frontier entry reserved, so the engine always accepts its
responses, and the shared response stream is held only while an error report
waits. A read leaves the engine from a register, which takes the next read of
the deepest level whenever it is empty or the port takes its read.
Responses enter a one-entry stage, which pops the stream whenever the stage
is empty or emptied in that cycle, and the level units take each response
from the stage one cycle after the read port gives it. Rebuild requests are
registered on entry in the same way. An entry is held for the read latency,
which includes the two registers, and then one cycle per child. The engine has priority on the read port and tags
its responses with the level and the word.

The word reads of a chunk are issued from a frame that holds the chunk, the
mask of the words left after its next read, the index of that read, and two
flags (a word is left, the next read is the last). The chunk queue holds each
chunk in this form, worked out from the registered record before the chunk
enters the queue, so a frame load only copies the queue head. When a read is
granted, the next set is formed from the held mask. The grant then only
selects between prepared values, and no compare over the 64-bit mask lies
between the queue, the grant and the next frame, or between the frame and the
record port. The frame, the record stage and the chunk queue also keep a
flag per group of eight words that hold a set word. The lowest word of a mask
is found from these registered flags, first the group and then the word
within it, because synthesis built every search worked out from the mask
alone (a subtract of one, a prefix OR, a grouped search) as one chain through
the 64 words.

A chunk reached through an uncorrectable metadata record is taken alone at
its level. Once every earlier read of the level has returned, all 64 words are
read, the children of its inheriting pivots are pushed as usual, the counts and
mask are rebuilt, and every word is marked dirty. The record is then rewritten
with its header copy clear and the error is reported. The write is decided in
a cycle with no record read of the level in flight and leaves from a register
in the next cycle, while the frame still holds the chunk and the counts. The
push continues, because the command can no longer fail. A rebuild requested
by the planner is made in the same way, with no push.

A push never changes a pivot, and every header it writes carries the one new
route, so a lookup in flight reads either the old or the new route from the
single word that gives its result. The headers of the chunks it walks
through are read but not used.

A delete that leaves a chunk with no own entries and no pivots collapses it.
The parent entry becomes a leaf holding the chunk's header route, which the
back reads from the header array through the read port, the parent
is checked in turn, and each collapsed chunk is handed to its allocator
after the unlink has been queued.

Chunk allocator
---------------

Each level from 24 down has a free list of clean chunk IDs and a metadata
record per chunk: allocated flag, table, path, pivot and own
counts, the mask of words holding inheriting pivots and the mask of words
written since the chunk was clean. Both carry SECDED. Free plus allocated
chunks always equal the pool, where allocated includes chunks awaiting
reclamation. A popped ID whose record is not marked free fails its command
with ECC_ERROR and is logged. A chunk unlinked by a command is cleaned only
after that command has completed and 32 more cycles have passed, by
rewriting its dirty words and header at a priority below command writes, and
it returns to its free list after its last cleaning write.

The metadata port (``hf_chunk_meta``) gives planner reads the port first, so
their answer always comes two cycles after the request. The back sends its
record reads from a register, one cycle after it decides them, and holds its
copy of the record unit's ready flag low while the read is in that register.
A record write is first taken into a stage register, then into a port
register, where it is encoded, and is written from there in the next cycle
that has no read. A write that finds the port register taken waits in a
four-entry buffer, one entry per chunk. The port register holds the code of
a free record while it is empty, which the initialization and cleaning
writes use, so the RAM's write data pins are driven from flops and a write's
address and enable come from flops chosen only by the reads of the cycle.
Reads are answered from the stage register, the buffer and the port
register, newest first, so a read sees every write of the cycles before it.
The allocator's own reads wait until every write has reached the RAM. The
free list's write data also comes from registers, and its requests only
choose between encoded words.

The allocator also keeps a free map, one flop per chunk (19,456 in the full
configuration and 1,216 in the reduced one), set while the chunk is in the
free list. The initialization sweep sets it one chunk per cycle, a chunk that
is pushed back or released after cleaning is set again, and a pop clears its
chunk when its metadata check starts. The map has one write port, fed from a
register with one change per cycle. The pop check and the release wait out a
cycle with a push, so no two changes meet.

The map answers the scrub read-modify-write in flight on the level's entry
and header arrays with the free bit of its chunk, from a register, two cycles
after the read-modify-write appears. One read port serves both arrays and is
steered by registers only. It reads for the entry array from the cycle after
the entry scrub appears and for the header array otherwise, and a header
scrub that appears while an entry scrub is already in flight is read in the
next cycle. A read sees the change still waiting in the write register. The
pop's metadata check waits while such a read-modify-write is on the popped
chunk, so a chunk cannot leave the free list between the read and the
write-back.

The reasons that keep each port of the map in flops are given below. Maps of
4,096 bits or less, which are every level but level 24 in the full
configuration and every level in the reduced one, would be flops in the RAM
wrappers in any case.

=========== ========================== ==========================================
Port        Use                        Reason for flops
=========== ========================== ==========================================
Write       initialization, push,      A RAM word holds the bits of many chunks
            release, pop check         and the wrappers' macros have no write
                                       mask, so every change would need a read
                                       of its word first, which is a third port
Read        entry and header scrub     A RAM read and the answer register would
                                       take both cycles, so each array would
                                       need a port of its own in the cycle its
                                       scrub appears. A flop read fits in either
                                       cycle, so one port serves both arrays.
                                       The metadata RAM cannot answer, because
                                       planner reads own its port with a fixed
                                       two-cycle latency.
=========== ========================== ==========================================

Write queues and ordering
-------------------------

Each level has a 32-operation write queue feeding its entry and header
arrays, and one more queue serves the next-hop, group and bucket arrays. The
head, its valid and full flags and the head's eligibility leave a queue from
flops. The queue registers the sequencer's eligibility of its head, so a head
is performed no earlier than the cycle after the sequencer finds it eligible.
Across a pop, a new head of the same command, class and array keeps the
registered eligibility, because the sequencer decides from those three
alone, and any other new head waits a cycle for its own. The queue also
offers the operation behind its head, from a register of its own, when that
operation has the head's command, class and array, so it is eligible
whenever the head is. Each slot records, as its operation is written,
whether that operation shares the command, class and array of the one in
the slot before, so the offer after a pop reads a flag instead of comparing
entries behind the read pointer. An operation carries its array, bank, row, lanes, data, sequence number and
class. FRESH operations write chunks no lookup can reach yet, and LIVE
operations write reachable state. The ordering rules are the following.

1. Operations on one word are performed in sequence order.
2. No operation is performed before its command commits. An aborted
   command's operations are discarded and its chunks returned.
3. A command's LIVE operations wait for all of its FRESH operations.
4. A LIVE operation waits for every LIVE operation of earlier commands.
5. A chunk unlinked by a LIVE write is reclaimed only 32 cycles after that
   write, so no lookup in flight can still reach it.
6. Completions are posted in sequence order, each after all of the command's
   operations have been performed.
7. A LIVE write to the next-hop, group or bucket array waits until 32 cycles
   have passed since the last LIVE write of any earlier command to an array
   that lookups read sooner. Without this rule, a lookup that read an old
   next-hop index could meet that entry already rewritten by a later
   command and return a value of no version.

The sequencer keeps one slot per command in flight, eight in all, indexed by
the low bits of the sequence number. A slot counts the command's queued FRESH
and LIVE operations. The pushes and pops of a cycle are registered and
applied to the counts in the next cycle, because a count that took them at
once put the push or the grant, the slot match and two adders on one path.
A count is read as zero when no push is pending and it equals its pending
pops, so head eligibility and completion see every push and pop in the cycle
after it, as before. The in-flight count sent to the planner is the number
of slots started by the end of the cycle, taken before the completion clears
the oldest one, because a completion on its way to the FIFO still counts.

For ordering rule 7 the sequencer keeps, per array rank (levels, next hop,
group, bucket), the age of the newest LIVE write, its writer's sequence
number, and the age of the newest LIVE write by an older command. Ages count
up to 32 and stop, and they take the LIVE pops of a cycle at once. Each LIVE
queue head's rank and its compare with the rank's writer are formed from
registers before the pops arrive, so a pop only selects among them. The LIVE
pops of one cycle are always of one command, so the writer is taken from any
of them.

Boundaries between update units
-------------------------------

Every signal that passes from one update unit to another is driven from a
register of the unit that sends it. A path that starts in one unit therefore
ends at a register of the next one and never crosses a second boundary in the
same cycle. The update units are the planner parts, the push engine, the
chunk allocators and drain waits, the write queues, the sequencer, the update
side of each bank scheduler, the scrubber, the command window and the
registers. The lookup pipeline keeps its own stage map and is outside the
rule.

A register added at a boundary costs a cycle of update latency. The rule
accepts that cost wherever no ordering rule depends on the signal being
current. Where a signal must be current, the receiver repeats the part of
the decision that the added cycle could make stale, from registers of its
own, with a small check instead of the full one. The hazard check of a
planner read compares the read with the one operation pushed in the cycle of
the check as well as with the queues, and its result is registered, so the
read is offered to its scheduler one cycle later from a register and a push
in the added cycle cannot be missed. The sequencer's rule 7 ages take each
write-queue pop in the cycle it is performed, which the table below lists as
an exception. The level-16 sweep offers its words (valid, index and data) from
the offer register of a two-entry output stage, so the sweep's FIFO counts
and bank select end at that stage and do not reach the planner's back, read
port or front in the same cycle.

Signals that cannot leave a register on their way to the next unit are
listed below, with the share of the 1,667 ps cycle that each side may use.
The last eight rows are paths that were cut by a register or by moving
logic off them, and a side whose logic the path no longer enters is marked
none.

.. _boundary-exceptions:

=============================== ===================== ========== ========== ==========================================
Signal                          From, to              Sender     Receiver   Reason
=============================== ===================== ========== ========== ==========================================
lookup access bank and valid    level stage, lookup   700 ps     900 ps     a lookup always wins its bank in the
                                front end, resolver                         cycle it arrives, so the scheduler can
                                and ECMP to bank                            only choose between candidates it
                                scheduler                                   registered in the cycle before
grants of the update access     bank scheduler to     1,000 ps   600 ps     a grant depends on the lookup bank of
(``op_done_o``, ``rd_gnt_o``)   write queues and                            its own cycle, and the granted head
                                planner read port                           must leave its queue or the read port
                                                                            in that cycle, or it is offered again
hazard hit (``hz_hit``)         write queues, from    1,267 ps   400 ps     the check must see each queue and the
                                the read port's                             push of its own cycle, so the hit is
                                request register,                           used in its own cycle. The request
                                back to the read                            leaves a register that is loaded a
                                port and back                               cycle ahead for both outcomes of the
                                                                            hit, and the hit only selects the
                                                                            slots' clearance and the next request
walk read started by a          planner read port's   1,067 ps   600 ps     a walk offers its next read in the
response (``rsp_o`` to          head register,                              cycle the head register presents its
``rd_req_o``)                   through the planner                         word, and a register after the
                                front, to the read                          decision would add a second cycle to
                                port's slots                                each of the seven reads of a /64 walk
stale mark of the command that  planner emitter's     1,000 ps   600 ps     a push in the cycle the back takes a
the back takes                  push through the                            command must mark it stale, because
(``next_stale_o``, and          planner front to the                        the back decides from the front's
``next_replay_o``)              plan back and the                           words only after every older write,
                                read port's replay                          and the port replays the front's
                                count                                       words only for a command not stale.
                                                                            The front selects the head's records
                                                                            and older sequence numbers from
                                                                            registers beforehand and compares
                                                                            only the push with them
write-queue push and operation  planner emitter to    600 ps     1,000 ps   the emitter pushes against the full flag
                                write queues                                of the same cycle, so a queue keeps no
                                                                            place for an operation in flight. The
                                                                            head op, its queue as a one-hot
                                                                            register and the next header address
                                                                            are registers of the emitter, so the
                                                                            full flags and the seed room alone
                                                                            decide the push
emitter free and idle           planner emitter to    500 ps     1,100 ps   the back takes a word only when the
                                planner back                                emitter can take it, and the load then
                                                                            waits in a register of the back, whose
                                                                            op fields the free flag also enables
read valid, request and ready   planner walk and      700 ps     900 ps     a read is offered in the cycle its
                                push engine to read                         address is known and its grant is used
                                port, and back                              in the same cycle, so a range or a
                                                                            chunk keeps one read per cycle
read taken and word popped      read port and planner 1,267 ps   400 ps     a read is counted in the cycle it is
into the walk's counts          back to the planner                         taken, so the walk forms each count one
(``read_ready_i``,              walk's issue, word                          up and one down from its registers, and
``eval_pop_i``)                 and room counts                             the ready and pop drive only the final
                                                                            select
response pop                    planner back and      600 ps     700 ps     a response is popped in the cycle it is
                                push engine to read                         offered, so the shared stream moves one
                                port                                        response per cycle. The pop also
                                                                            selects the next replay flag and the
                                                                            back's response register
record read and write requests  planner back's read   400 ps     1,200 ps   the record unit only selects which
of the back                     register and the                            registered request of the back, the
                                record unit's write                         split or the push engine takes each
                                register, through the                       level's metadata port, and a second
                                record unit's port                          register would add a cycle to every
                                select, to chunk                            record read. In the metadata port the
                                allocators                                  request steers only the RAM's address
                                                                            and enable, the port register's load
                                                                            and the write buffer's valid flags
seed push, seed room, header    planner emitter and   600 ps     600 ps     a child header rewrite and its seed
write valid and ready           push engine, both                           leave in the same cycle, and the
                                ways                                        engine's header writes share the
                                                                            emitter's pushes
command take (``cmd_ready``)    planner front to      900 ps     700 ps     a command is taken in the cycle the
                                command FIFO                                FIFO offers it, so one command a cycle
                                                                            can enter the planner, and the FIFO
                                                                            forms both outcomes of the pop ahead
command take, sweep pop         planner back to       600 ps     1,000 ps   the back takes the next command in the
                                planner front and                           cycle the current one ends, and a sweep
                                the level-16 sweep's                        word in the cycle the emitter frees,
                                output stage                                where the pop only moves words between
                                                                            the stage's two entries
write-queue head eligible       sequencer to the      700 ps     900 ps     eligibility is worked out from the
                                write queues'                               sequencer's counts and ages and the
                                eligibility                                 queue heads of the same cycle, and
                                registers and the                           the queue registers it, so a head is
                                root header                                 offered one cycle after it becomes
                                                                            eligible
drained                         sequencer to planner  500 ps     1,100 ps   it reads the write-queue heads of the
                                back end                                    cycle, so a write pushed in the cycle
                                                                            before is never missed
write-queue pop                 bank scheduler,       1,000 ps   600 ps     the rule 7 ages take each LIVE write in
                                through the write                           the cycle it is performed, because
                                queue, to the                               eligibility applying a registered pop
                                sequencer                                   put the age select on the path to the
                                                                            schedulers' candidates
operation pushed in the cycle   planner emitter,      600 ps     1,067 ps   the push is in no queue yet and the
of a hazard check               through each write                          read's record is written only when it
(``hz_push``)                   queue's compare, to                         passes, so the check must count it
                                the planner read port
replayed walk word              read port's replay    1,000 ps   667 ps     the port asks for the word after the
(``replay_rsp_o``)              index, through the                          one it holds and loads it when that
                                front's word select,                        one is popped, and a register in the
                                to the port's replay                        front would have to ask two words
                                register and the                            ahead
                                back's response
                                register
front read ready                planner back's read   700 ps     967 ps     a walk read of the front yields the
                                valid, through the                          port to a back read of the same cycle
                                read port, to the
                                planner front
emitter free, chained           planner emitter,      800 ps     867 ps     of the sender's share the back takes
                                through the back, to                        300 ps, because a response, a sweep
                                the read port, the                          word or a command is taken only in a
                                level-16 array, the                         cycle the emitter can take its load
                                front and the emitter
sweep start                     sequencer's drained,  700 ps     967 ps     of the sender's share the back takes
                                through the back, to                        200 ps, because the sweep starts in
                                the level-16 array                          the cycle the last queued write is
                                                                            performed
child valid and take between    push engine level's   400 ps     1,267 ps   a child is taken in the cycle its level
push engine levels              frontier, through the                       offers it, with its header write, so one
(``child_valid_o``,             header write grant,                         child per cycle and level moves. The offer
``child_take_i``)               to the next level and                       leaves the frontier's register of the head
                                back                                        entry's lanes, so no pointer select lies
                                                                            on the path
write-queue pop into the        bank scheduler to     1,000 ps   600 ps     the flags are registered for the next
queue's own flags (``pop_i``    write queues                                cycle's push and candidates, so the queue
to ``full_o``, head valid,                                                  forms each one for both outcomes of the
eligible and next valid)                                                    pop from its count without the pop, and
                                                                            the pop drives only the final select
record write to the metadata    chunk allocator's     1,667 ps   none       the buffer head or the staged write is
RAM                             buffer, through its                         encoded into the port register a cycle
                                port register, to the                       ahead, so only a read of the same
                                RAM macro                                   cycle chooses the macro's address and
                                                                            enable
in-flight count                 sequencer's slots,    1,667 ps   none       the count is taken from the started
(``inflight_o``)                through its count                           slots before the completion clears
                                register, to the                            one, so the next pointer's select
                                planner front                               stays out of it
plan restart (``restart_o``)    planner plan to the   none       none       registered at the border and counted
                                register block's                            in the next cycle, which software
                                restart count                               cannot see
level of the pending child      planner emitter, to   1,667 ps   none       the queue one-hot and the next header
header rewrites                 the push queue select                       address are formed when the word is
(``hdr_level_q``)               and the push op's                           loaded or the previous header leaves,
                                header address                              so the level reaches neither the write
                                                                            queues nor the hazard check
emitted op of the back          planner back's phase  none       none       each phase offers its op before its
(``emit_op_data_q``)            parts, through the                          load decision and the register takes it
                                walk's evaluation, to                       whenever the load slot is free, so the
                                the back's load                             response and the evaluated word set
                                register                                    only the load flag
sweep select (``sweeping_o``)   planner back to the   none       1,667 ps   registered from the range part's next
                                walk's word select                          sweep phase instead of decoded from
                                                                            the phase register
back's response and valid       read port's replay    1,667 ps   none       the port registers the word it offers
(``back_rsp_o``,                count and head, to                          the back, loaded for each outcome of
``back_rsp_valid_o``)           the planner back,                           the pop from the replay register or
                                front and walk                              the next head, and a flag replaces
                                                                            the compare of the replay count
drain-wait ready                drain wait's ready    300 ps     1,367 ps   each slot's flag is set in the cycle
(``ready_o``, ``ready_id_o``)   flags, through the                          before its timer runs out, so the pick
                                allocator's list                            starts from flops and the drain time is
                                operation, to the                           unchanged
                                list RAM and counts
=============================== ===================== ========== ========== ==========================================

Bank scheduler
--------------

Each array has one scheduler and one update access per cycle, which never
uses the bank of the lookup in that cycle. The update access goes, in order
of priority, to the initialization sweep, the write half of a
read-modify-write, a planner read, the oldest eligible queued operation, a
cleaning write and a scrub read. A queued operation that has lost an idle
slot of its bank to a planner read ranks above planner reads (see the rules
for hammering below). A partial entry word is written by
read-modify-write, one in flight per array, with later writes to that word
held. A read-modify-write that meets an uncorrectable word writes it back
still failing and reports it, so lookups keep returning ERROR. The level-16
entry array also carries the sweep described under the planner.

The scheduler registers two candidates each cycle, the best request and the
best request in another bank, and grants the first unless the lookup takes
its bank, so the lookup access only drives two 3-bit compares. The planner's
read offers and the queue head's eligibility arrive from registers of their
units, so the lookup is the only late input. Next cycle's candidates are
worked out for each grant outcome of this cycle (none, first, second) as
one-hot picks of the requests, and the outcome selects one set at the end.
Each set is also worked out for both values of the allocator's free flag of
a scrubbed chunk (``scrub_free_i``), which drives only the last select. The
scheduler forms each bank's update hit from compares of its two candidates,
and the banked RAM takes it from there, so the grant selects a bank's
update row and no longer decodes it. Each candidate also carries a flag, set when it is chosen, that tells
whether it starts a read-modify-write. The read-modify-write register takes
its grant outcome from these flags after every other update, so the lookup
bank drives only the final select of its fields.

The planner's read port offers its head read and the read behind it (the
next read), both from flops, and keeps the head until a scheduler grants it.
The candidates take planner reads as follows.

=================================== ============================================
Port state in the choosing cycle    Read candidate for the next cycle
=================================== ============================================
head in this array, granted         the next read, when it is in this array
head in this array, not granted     the head
head in another array               the next read, when it is in this array,
                                    as a speculative read
=================================== ============================================

A scheduler cannot see in time whether another array grants the head,
because that grant depends on the other array's lookup bank in the same
cycle. It therefore loads the next read in every outcome and grants it only
in a cycle in which the port offers it as the head, which it sees from the
port's registered head. Behind a speculative read the second candidate is
the best other request in any bank, so a head that stays in place (its bank
taken by a lookup) costs the other requests of this array nothing. Reads of
any arrays, and queued operations between them, are therefore granted in
consecutive free bank cycles, and each granted read or head leaves the port
or its queue in the cycle of its grant.

An outcome that performs the queue head (a whole-word write, or the write
half of the head's read-modify-write) takes the operation that the queue
offers behind the head as its next candidate, in the same way as a granted
read is followed by the next read. Queued writes of one command to one array
are therefore performed in consecutive cycles whose lookups leave their banks
free. An operation of another command, class or array becomes a candidate
in the cycle after its queue shows it as the head, because the queue
registers its eligibility first. The array unit bench (``make test``,
``unit_array``) performs 16 whole-word writes of one command to one array in
16 cycles.

The read grant rates below were measured by the array unit bench
(``make test``, ``unit_array``) on the entry, header and next-hop arrays,
with the read port's offers driven as the port drives them.

==================================== ========================= ==========
Reads                                Lookups                   Cycles
==================================== ========================= ==========
64 reads of one array                none                      65
96 reads of the three arrays in turn none                      97
256 reads of the three arrays in     random, in 60% of cycles  282
turn                                 per array
==================================== ========================= ==========

Under hammering a bank is free of lookups in one cycle in 128, and every
access to it waits for that idle slot. Two rules keep a queue head from
losing these slots to other requests without end.

The first rule ages the head. When a planner read of the array is granted
in a cycle in which the bank of an eligible head of the array is free of
lookups, the head has lost an idle slot, and it ranks above planner reads
until it is performed. A read then takes a cycle only where the head cannot
(its bank taken by a lookup, or its word held by a read-modify-write). The
age is kept in one register, set from the grant and the lookup bank, and
the candidates take it from that register alone, so the lookup bank stays
off their path. The candidates for the cycle after the lost slot were
chosen before the age was set, so a head whose bank is free in two
consecutive cycles can lose both, and no head loses more than two idle slots
of its bank to reads. Under hammering the idle slots of a bank are far apart
and the head loses one. Without the rule a younger command's range read of
about a thousand rows of a hammered bank would take each of those idle slots
ahead of an older command's head in that bank. A new head starts without the
age.

The second rule lets the head pass the first candidate. The first
candidate is granted whenever its bank is free, with one exception. When
the second candidate is the queue head in a bank other than the first
candidate's, and the lookups of the two previous cycles both took the
head's bank, the head is granted if
its bank is now free, and the first candidate keeps its place for the next
cycle. Without this rule a request whose bank is free in every cycle (a
planner read in another bank) would take each idle slot of the head's bank
in turn. Two lookups are required rather than one, because under uniformly
random lookups a rule on the last lookup alone holds back a planner read in
one cycle of eight, which made IPv6 /48 modifies in key order 3% slower. The
rule compares the candidates with registered lookup banks, so it adds one
gate to the grant path.

The array unit bench checks both rules with the lookups of the entry array
on one bank and an idle slot in every 128 cycles. A head in that bank,
beside a stream of reads of its array in the other banks, must be performed
within 136 cycles, and is performed at the first idle slot (93 cycles).
Beside a stream of 64 reads of its own bank it must be performed within 264
cycles, and is performed at the second idle slot (178 cycles). Before the
first rule it waited for all 64 reads (8,177 cycles).

The update path makes progress only if no access that a command waits on
can lose the idle slot of its bank without end to a requester that asks
again as soon as it is served. The scrub walk is
such a requester, because it always has one read waiting and reaches every
bank within a few cycles. It ranks below every command access, which
therefore takes the slot. The level-16 sweep, however, reads a bank only in
cycles that no update access takes, so the scrub would take every idle slot
of a hammered bank and the /0 change would never complete. The scheduler of
the level-16 entry array therefore takes no scrub read while the sweep runs.
A scrub repair granted before the sweep started can still be waiting for its
write, and a sweep read of its word before that write would see the upset and
report it a second time, so the sweep reads no row of that bank until the
repair's write is performed.

A scrub also waits while an eligible queued operation of its array is the
head. Otherwise a scrub in another bank could be granted as the second
candidate whenever a lookup takes the head's bank, and its read-modify-write
would then hold back a partial write and take the next idle slot with its
write half, so a scrub stream could keep the head waiting indefinitely. The
rule uses the same registered head signals as the head's own request, so it
adds nothing to the lookup path. A cleaning write needs no such rule,
because it ranks below the head and holds no read-modify-write.

The bounds on progress follow from these rules. An access waiting for a
hammered bank is granted at the bank's next idle slot unless a request of
higher priority in the same bank takes it, or a read-modify-write holds it
back. The longest chain of idle slots that pass without a command access is
four: a scrub read and its write-back, then the read and
the write of a read-modify-write operation. Four slots take 512 cycles, and
the planner's own steps between accesses, the 32-cycle drain before a
reclaim and the 32-cycle wait of ordering rule 7 stay within another 512, so
some command access follows within 1,024 cycles. Writes can pause much
longer, because a /0 change reads the 2,048 rows of its table in the hammered
level-16 bank one per idle slot, and a rewrite of a short prefix reads its
whole range before its first write. The sweep sets the longer bound of
2,048 × 128 + 1,024 = 263,168 cycles.

A queue head in a hammered bank is performed by the fifth idle slot of its
wait: a scrub read chosen before the head and its write-back, one planner
read, then the read and the write of the head's own read-modify-write.
Five slots take 640 cycles.

Errors and scrubbing
====================

Every memory carries SECDED. Lookups correct single-bit errors on the fly and
report the address. Each reader of a memory has one holding register in the
scrubber, and a round-robin arbiter passes one held report per cycle to the
filter, so a report waits at most one round of the readers (48 in the full and
reduced configurations). A report that finds its register taken by a report of
another word or kind is counted as lost. The filter compares each report with
the pending repairs and the last logged record, logs the rest, and issues a
correcting read-modify-write through the array's scrub slot. A full repair
queue does not hold a report back. The record is logged and the word is left
to the walk or a later report.

The scrubber watches each array's scrub read-modify-write (the word, its scrub
report and the chunk's free bit) to tell when a word is repaired or found
clean. It also watches each array's command and cleaning writes, from the
scheduler's done and cleaning grant with the write-queue head and cleaning
address of the same cycle, and registers them, so a write is seen in the
cycle after it, like the end of a repair. The write half of a command's
read-modify-write whose read reported a double-bit error is left out, because
it writes the word back still failing. The scrubber marks that read by the
update port's report, which comes before the write half, and one
read-modify-write is in flight per array.

Each of these events marks every held report of the word stale, because its
read came first. Reports of the word that arrive in the two cycles after a
write are marked stale as well. Lookup and update reads report two or three
cycles after their read, and no read of the bank takes place in the cycle of
the write, so this window separates reads before the write from reads after it
exactly. A level-16 sweep report also arrives three cycles after its read. A
clean scrub read is seen four cycles after its read, so a report that arrived
in the cycle before comes from a later read and is left unmarked. A stale lookup or command-read report of a
repaired word is dropped at once. A stale report of a rewritten word is kept,
because its upset may not have been logged, and it is passed to the filter
without a repair. A report that is not stale and matches a stale held report
of its reader takes the holding register. The planner's reader repeats, some
cycles later, the update port's report of a command or push-engine read of a
lookup-visible array, without sight of the writes in between, so those reports
are dropped on arrival.

The first event of its word moves a repair entry to its hold and starts the
hold of the last logged record, for 64 cycles, and later events leave the
hold as it is. Events are ordered by an 8-bit stamp of the cycle in which
they are seen. A stale report keeps the stamp of the first event after its
read, and each hold the stamp of the event that started it. During its hold a
repair entry or the last record filters a report only when the report's stamp
is not later than its own, so a report from a read between two events of the
word is a new upset, and a new upset of the word is logged and repaired at
once. A report waits at most one round of the arbiter and a hold lasts 64
cycles, so compared stamps are always less than 128 cycles apart.

A stamp register is read only during its hold. The stamp register of a repair
entry and that of the last record therefore follow the cycle stamp outside
their holds, and the cycle that starts a hold leaves the stamp of that cycle
in place without a load enable. The candidate's stamp is registered in every
cycle and stands for the record's stamp in the cycle after the record is
logged, after which the record's register keeps it. No stamp register waits
for the filter's decision or for the end of a scrub read-modify-write, which
settle late in the cycle, and the filter sees the same stamps as it would
with loads on those events. The round-robin grant settles late as well, so each
holding register's next state is formed for both outcomes of its grant and the
grant only selects one. A repair
entry is loaded only into the scrub request of its own array, which holds it
until the grant, so the array's scrub grant issues the loaded entry from the
entry's registered state without an address compare. A repair entry that was
already loaded into the array's scrub request when its word was rewritten
still runs, and its read reports like a walk read. A live
double-bit error is left in place, so its record keeps filtering and the word
is logged once. The FIFOs read each stored record once, so their reports are
never compared with the last record. The scrubber sees no writes of the free
lists and metadata arrays, and their records filter until another record is
logged.

The scrubber also walks every word of every array at the rate set in
``SCRUB_RATE``, bank first and then row, with one walk position per array.
Each scrub read is a read-modify-write in the bank scheduler. A single-bit
error is written back corrected. A double-bit error is written back as the
clean pattern when the allocator reports the word's chunk free, and left
failing otherwise. The scheduler takes the free bit two cycles after the scrub
grant, and the allocator holds any pop of that chunk from the cycle after the
grant until the write-back, so a pop either left the free map before the read
or waits for the clean word. A double-bit error in a live word stays until the
tables are reloaded after a reset, because the command set has no raw repair
write.

ERR_OVFL adds the scrubber's count of reports that it could not take one
cycle after they are lost, from a register of the register block, because
the scrubber forms that count from its own registers in the same cycle.

The scrubber is split into the modules listed below. Its shared types,
constants and array classes are in the package ``hf_scrubber_pkg``. The watch
of each array gives the other parts one registered view of its events, and
every part that compares a word with those events uses the same word match.

=========================== =========== ==============================================
Module                      Instances   Function
=========================== =========== ==============================================
``hf_scrubber_watch``       one per     scrub read-modify-write, command and cleaning
                            array       writes, repair and rewrite events
``hf_scrubber_report``      1           holding registers, stale marks, round-robin
                                        arbiter, candidate register, lost count
``hf_scrubber_filter``      1           repeat filter, error log outputs, last
                                        logged record and its hold
``hf_scrubber_repair``      1           repair queue entries and their holds
``hf_scrubber_walk``        1           walk rate and positions, scrub requests
``hf_scrubber_match``       two, and    events of the array watches at one word (the
                            one per     candidate, the last record, a repair entry)
                            repair
                            entry
=========================== =========== ==============================================

Telemetry
=========

The telemetry unit sits beside the register block and keeps the figures of
the interface specification (Telemetry). It sees no array. Every figure is
formed from what the update engine already knows when a command completes,
and from the counts of the chunk allocators.

Command summaries
-----------------

The planner hands the sequencer a summary with each command's end: the
table, one bit per level for a chunk popped and kept, and one bit per level
for a chunk unlinked and handed to reclamation. A split pops at most one
chunk per level and a collapse unlinks at most one, so one bit each is
enough. A failed command has returned what it popped and queued nothing, so
its masks are zero. The planner also marks the cycle in which it takes each
command, with the sequence number it gives it.

The sequencer keeps, in each of its eight slots, the take stamp, the summary,
and the numbers of entry-word and header writes of the command. These write
counts are formed in the sequencer from the pushes themselves. Every push
carries its command's sequence number, and the sequencer already counts each
slot's pushes by class, so the counts are exact whichever engine (emitter,
split, collapse or push engine) queued the write, and the planner's emit path
gains no adder. An abort clears them with the slot's op counts. The cleaning
writes of a released chunk reach the bank schedulers without a push, so no
command counts them. A DELETE's writes of its range and of each unlink are
pushes, so the DELETE counts them, also where they lie in a chunk that it then
releases. The record of a slot leaves the sequencer in the same
register stage as the completion record, so it is valid exactly when the
completion is pushed into the completion FIFO.

Figures
-------

The telemetry unit registers a completion and its record at the edge that
puts the completion into the FIFO, decodes the class, table and latency
there, and changes every figure at the next edge. All figures of one
completion, CMD_DONE and CMD_FAILED among them, therefore change at one
edge, and a snapshot or a clear at any edge sees a completion whole or not
at all. CMD_DONE and CMD_FAILED moved from the register block into the
telemetry unit for this, so that ``COUNTER_CLEAR`` removes the same
completions from them and from the table figures.

The take stamp is the value of a free-running 32-bit cycle count in the
planner's take cycle, and the latency is that count at the completion's push
minus the stamp. A slot that has been open for 2^32 cycles sets a flag when
the count comes round to its stamp, and the latency then saturates. Chunks
held change by the summary masks, ROUTES by one per add or delete with
``OK``, and the write counts by the registered counts of the record.

Counters
--------

Every counter that steps by one, new and old, is built from one module,
``hf_event_counter``. Its high part steps on a registered flag that says the
low part is all ones, formed a cycle ahead from the low part and the event,
and a saturating counter knows it is full a step ahead in the same way. The
value is exact in every cycle, so a read or a snapshot never meets a high
part waiting for its carry, and the take stamp needs no correction. Each
increment enters the register block or the telemetry unit through a
register, and ``COUNTER_CLEAR`` and ``SNAPSHOT`` act an edge after their
write, so the counter's own cycle holds only the low step, the flag and a
registered clear.

Synthesis builds a wide add as a ripple of full adders, so no figure has an
add or subtract across all 32 bits in one cycle, and the one full-width
compare, of LATENCY_MAX, runs between two registers. ROUTES counts up
and down in two 16-bit halves, the high half stepping on wrap flags formed
a cycle ahead. The write counts add a command's 16-bit count to the low
half and select the high half or its increment by the carry. The latency
subtract is split at its middle with both high results formed beside the
low half's borrow. CHURN_MAX follows a flag that says the running count is
above it, kept step by step, because the running count rises by one at most
and passes the maximum only from equality.

Snapshot and read
-----------------

Every figure has a shadow, loaded from it an edge after a ``SNAPSHOT``
write, and the telemetry page reads only the shadows. The read path is a
multiplexer tree over the word index of the read address, between the
register port's address input and the read data register of the register
block.

Pool identity
-------------

At every level the free count, the chunks awaiting reclamation, the retired
chunks and the chunks held by the four tables add up to the pool size while
nothing is between two of these counts. That is the case when the planner
holds no command, the sequencer's slots are empty and no completion is on its
way into the FIFO, the telemetry unit has no record in its pipeline, and no
allocator has a popped chunk on its way to the planner or a cleaned chunk on
its way into its free list. ``hf_top`` asserts the identity under exactly
that condition. A chunk whose free-list entry is uncorrectable leaves the
free count and enters the retired count of its allocator.

Reset and initialization
========================

Control state is reset and the arrays are not. After every reset each
scheduler writes the clean pattern into every row of its array, one row of
all eight banks per cycle because lookups make no accesses until then, and
each allocator fills its free list and metadata. ``INIT_DONE`` is set when
all of them finish.

``rst_ni`` asserts every reset at once and is released through two register
stages. The first stage is one register. The second stage is one register per
reset branch, and every unit instance of ``hf_top`` has a branch of its own
(47 in the full configuration), so no register drives the set and clear pins
of the whole block across the die. Every copy loads the first stage at the
same edge, so all units leave reset together and the release edges at the
ports are those of a single two-stage synchronizer. The copies are kept apart
in synthesis by an attribute, because they are equal registers. The first
stage's path to the copies is timed, and its slack is the time that a
metastable first stage has to settle.

Recovery and removal of the set and clear pins are timed as setup and hold
are, in the netlist timing and in every layout. The arcs from ``rst_ni`` to
the synchronizer's own registers are the exception. The first register may
go metastable there by design, and a copy loads the first register's low
output at the edge after the release, so its own release cannot change its
value. Removal is therefore not timed there, and a delay limit of half a
period from the port replaces recovery, so that no copy is still held when
the first register's 1 reaches it. A unit laid out alone takes its
``rst_ni`` as a branch of the synchronized reset, with the input delay of
every other port. ``rst_ni`` must stay low for at least two clock periods,
because a shorter pulse could clear some copies and not others.

Budgets
=======

The estimates below assume uniformly random lookups, which keep every bank
busy one cycle in eight, and one update access per array per cycle.

=============================== ===================================== ==========
Target                          How it is met                         Estimate
=============================== ===================================== ==========
Lookup in exactly 32 cycles     fixed stage map, lookups always win   32
/24 insert, 400 cycles          walk read, pop, one full-word write   about 40
                                and a header write, commit, level-16
                                read-modify-write, completion
Same, hammered, 1,200 cycles    at most five accesses in hammered     under 700
                                banks, each waiting up to 128 cycles
/0 change, 20,000 cycles        root header from its register, a      about
                                sweep of 2,048 rows in each of the    2,400 plus
                                eight level-16 banks, header writes   2 cycles per
                                and pushes through inheriting         inheriting
                                children; the scheduler grants        chunk of the
                                queued writes of one command to one   largest
                                array in consecutive free cycles,     level
                                and each level has its own header
                                array
Single-entry modify, 16 cycles  walks of up to six younger            IPv4 /24
                                commands overlap the plan of the      and /32
                                oldest, one range read and one        about 8,
                                read-modify-write each. The slowest   IPv6 /48
                                of the back (6 cycles and one per     about 9.5,
                                replayed walk word), the read port    /64 about
                                (0.56 reads per cycle, one read per   13.5
                                level, each offered a cycle after
                                its registered hazard check), the
                                eight slots and the chain of LIVE
                                read-modify-writes (one per command,
                                each started a cycle after its queue
                                registers the eligibility that the
                                previous one's write gives) gives the
                                estimate
=============================== ===================================== ==========

Ordering model
==============

The ordering rules were model-checked before the planner, queues and
sequencer were written, with two small Murphi models described in the
Henna-FIB ordering protocol models, and the pipeline model was later brought
to the planner as built. Both run clean, and each rule dropped from them
gives a counterexample. The findings taken into this design are listed
below.

=============================================== ==============================
Finding                                         Where it stands
=============================================== ==============================
A next-hop, group or bucket write of a later    rule 7 of the write queue
command must wait out lookups that read an      ordering
earlier array first
A chunk is reclaimed only after the drain that  allocator waits for its
follows its unlink write                        command's completion plus 32
                                                cycles, which is later
A command that runs alone must not start        holds, because the back walks
reading until every older command has queued    it only after every older
its writes, header pushes included              command has queued all of its
                                                writes
The back must not decide from the front's words holds, because the back waits
until every older command has queued its last   for the last write of every
write, header pushes included                   older command
A planner read waits only on queued writes of   holds, because only the back
older commands, an operation staying queued     queues writes, in command
until the write half of its read-modify-write   order
A walk of a younger command must restart when   read records compared with
an older command writes a word it has read      every queued operation
A queued write must also be compared with the   holds, the compare covers the
read that passes the hazard check in the same   passing read as well as the
cycle                                           records
A registered hazard check must also cover the   holds, each write queue counts
write queued in its own cycle, which neither    the operation pushed in the
the queues nor the records hold yet             cycle of the check as queued
The same-word hold covers full-word command and scheduler holds every write to
cleaning writes as well as partial ones         a word with a
                                                read-modify-write in flight
Planner reads need a rank in the scheduler      placed after the write half of
                                                a read-modify-write and before
                                                queued operations, which the
                                                pipeline model runs
A push engine read must wait on queued writes   holds, push engine reads go
like every planner read, because the header     through the read port and its
writes it derives from the words read would     hazard check
otherwise undo an older write
=============================================== ==============================

The message model lets an add fail with NO_SPACE while a chunk drains,
because draining chunks count as allocated there. The design instead holds
such an add until the chunk is clean, which the model does not cover.

The pipeline model registers the hazard check as the planner does, and its
push engine reads through the read port before it writes. It tags each read
with its command, as the design tags walk reads with the command slot. A
stale walk keeps its read until the word returns, and the back takes the
command only then, so in the model no response can reach the next command of
a slot. The generation bit therefore has no case to guard there, and a
variant without it could not fail, which is argued and was not run. The rules
also hold with the hazard check made after the bank access of its cycle,
which lets a read clear beside a write performed in that cycle, and with the
front offering its waiting reads oldest first instead of those of its last
read's array first (``make model``). Chunk metadata is not modelled. It is
read by the back only, for the oldest command, once every older command has
queued all of its writes, and the metadata port answers a read with every
earlier write.

