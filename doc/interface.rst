=================================
Henna-FIB interface specification
=================================

.. sectnum::

Overview
========

Henna-FIB is a longest-prefix-match engine for IPv4 and IPv6 forwarding. It
holds four route tables, accepts one lookup in every clock cycle and returns
each result exactly 32 cycles later. Lookups are never stalled or dropped.
Route commands arrive through an AXI4 window, are applied in the memory bank
cycles that lookups leave free, and complete through a FIFO read over
AXI4-Lite. A lookup always returns the longest match of a table version that
existed during its flight, so route changes are hitless.

This document specifies everything seen at the ports and registers. The
microarchitecture is described in the Henna-FIB architecture document.

Configurations
--------------

The same RTL builds three configurations, selected by a define at
elaboration. The sizes that software and tests see are given below.

=========================== ============ ============== ======================
Item                        Full         Reduced        Formal
=========================== ============ ============== ======================
Define                      (none)       HF_CFG_REDUCED HF_CFG_FORMAL
Tables                      4            4              4
Key width (bits)            128          128            4
Levels                      7            7              2
Level-24 chunks             8,192        512            4 (second level)
Level-32 chunks             4,096        256            (none)
Level-40 chunks             2,048        128            (none)
Level-48 chunks             4,096        256            (none)
Level-56 chunks             512          32             (none)
Level-64 chunks             512          32             (none)
Next-hop entries            32,768       4,096          16
ECMP groups                 4,096        512            8
ECMP buckets                262,144      16,384         16
Command FIFO entries        512          512            4
Completion FIFO entries     256          256            4
=========================== ============ ============== ======================

The formal configuration exists for proofs and has no register port behaviour
of its own. Its first level indexes two key bits and its second level is a
pool of four-entry chunks indexed by the next two bits, so a chunk is one
word. The key is ``lookup_key_i[3:0]`` and a command's prefix is bits 63 to 60
of its prefix field. IPv4 and IPv6 tables both hold prefixes of 0 to 4 bits,
and a longer length gives BAD_ARG. A READBACK index is the 2-bit key value at
the first level, and chunk × 4 + entry at the second. The lookup still leaves
the resolver and the result port at the cycles of the full configuration, so a
result is returned exactly 32 cycles after its lookup. The part proofs of the
planner's split and push engine add the define HF_FORMAL_LEVELS=3, which gives
a third level of four-entry chunks, 6-bit keys and IPv6 prefixes of up to 6
bits. The block is never built that way.

Every lookup-visible array has eight banks in every configuration. An entry
word has a linear number made of its table (first level) or chunk ID above
the word's index in that table or chunk. The bank of the word is bits 2 to 0
of this number and its row the remaining bits. A chunk of 64 words is
therefore spread across all eight banks. A chunk of fewer words than banks,
as in the formal configuration, takes its bank from the low chunk-ID bits, in
the same way as a chunk header. An array of fewer words than banks has one
row in every bank and leaves the upper banks unused, and the scrubber walks
only the banks that hold words.

Clock and reset
===============

The block has one clock and one asynchronous active-low reset.

============ ===== ===== ===================================================
Port         Dir   Width Description
============ ===== ===== ===================================================
``clk_i``    in    1     Clock for every port, 600 MHz
``rst_ni``   in    1     Asynchronous reset, active low
============ ===== ===== ===================================================

Reset behaviour
---------------

``rst_ni`` may be asserted at any time and must stay low for at least two
``clk_i`` periods. While it is low, every output that signals a transfer is
low (``result_valid_o``, every AXI ``*ready`` and ``*valid`` output, and
``irq_o``). Lookups and bus transfers presented during reset are ignored.
Every lookup and command in flight is lost, the command and completion FIFOs
are emptied, the error log and counters are cleared, and all registers return
to their reset values. The route tables, next-hop table and ECMP tables are
cleared by the initialization sweep that follows every reset, so every route
is lost and software must reload the tables.

The block has a single clock domain, so no reset of a part of the block alone
exists.

Let edge R be the first rising edge of ``clk_i`` at which ``rst_ni`` is
sampled high. The release is synchronized through two stages, and the first
transfers are accepted as follows.

=================== ========================================================
Port                First transfer accepted
=================== ========================================================
Lookup port         a lookup sampled at edge R+2 or later
Command window      a handshake sampled at edge R+3 or later (every
                    ``*ready`` output is low before that)
Register port       a handshake sampled at edge R+3 or later
=================== ========================================================

``cmd_awready_o``, ``cmd_arready_o``, ``csr_awready_o``, ``csr_wready_o`` and
``csr_arready_o`` are high at edge R+3, so a request presented by then is
accepted at R+3. The first write beat of the window is accepted at R+4 at the
earliest, after its burst's address (Command window).

Initialization
--------------

After reset the block writes the clean pattern into every word of every array
and fills the chunk free lists. Every next-hop, group and bucket entry is
then 0. The sweep takes one cycle per row of the deepest bank (8,192 cycles
in the reduced configuration and 65,536 in the full configuration, plus a few
cycles). The end is shown by ``INIT_DONE`` in the ``STATUS`` register and by
the ``INIT_DONE`` interrupt cause. During initialization lookups are accepted
and return ``DROP`` with length 0 and adjacency 0, exactly 32 cycles later.
Commands are accepted into the command FIFO and are executed after
initialization ends.

Lookup and result ports
=======================

The lookup port has no backpressure. A lookup is presented by asserting
``lookup_valid_i`` for one cycle with its fields.

====================== ===== ===== =========================================
Port                   Dir   Width Description
====================== ===== ===== =========================================
``lookup_valid_i``     in    1     A lookup is present in this cycle
``lookup_table_i``     in    2     Route table, 0 to 3
``lookup_key_i``       in    128   Key, left aligned (IPv4 address in bits
                                   127 to 96, upper 64 bits of an IPv6
                                   address in bits 127 to 64)
``lookup_hash_i``      in    16    Flow hash for ECMP member selection
``lookup_tag_i``       in    12    Tag returned with the result
====================== ===== ===== =========================================

Every accepted lookup produces exactly one result. A lookup sampled at edge t
has its result sampled at edge t+32, so results leave in lookup order with
the same spacing as the lookups.

====================== ===== ===== =========================================
Port                   Dir   Width Description
====================== ===== ===== =========================================
``result_valid_o``     out   1     A result is present in this cycle
``result_tag_o``       out   12    Tag of the lookup
``result_action_o``    out   2     0 FORWARD, 1 DROP, 2 PUNT, 3 ERROR
``result_adj_o``       out   18    Adjacency index
``result_length_o``    out   8     Matched prefix length, 0 to 64
====================== ===== ===== =========================================

When ``result_valid_o`` is low, the other result outputs hold no meaning.

Match rule
----------

A table in IPv4 mode matches on key bits 127 to 96 and holds prefixes of
length 0 to 32. A table in IPv6 mode matches on key bits 127 to 64 and holds
prefixes of length 0 to 64. Key bits below the family's width are ignored.
The route taken is the longest prefix of the table that covers the key. The
result is formed from that route as follows.

======================== ============== ========== ===========================
Route found              Action         Adjacency  Length
======================== ============== ========== ===========================
None (miss)              table's miss   0          0
                         action (DROP
                         or PUNT)
Next hop type FORWARD    FORWARD        value      prefix length
Next hop type ECMP       FORWARD        bucket     prefix length
Next hop type DROP       DROP           0          prefix length
Next hop type PUNT       PUNT           0          prefix length
ECMP group with count 0  ERROR          0          0
Uncorrectable word used  ERROR          0          0
Before ``INIT_DONE``     DROP           0          0
======================== ============== ========== ===========================

For an ECMP next hop with group g, count n and base b, the bucket read is
``b + ((hash * n) >> 16)``, where hash is the 16-bit flow hash, and the
adjacency is the bucket's content.

An uncorrectable (double-bit) error in any word that the lookup used gives
ERROR. The words used are the entry word at each level walked, the chunk
header that gave the route, and the next-hop, group and bucket words read.
Single-bit errors are corrected and never change a result.

Hitless updates
---------------

Let version k be the table after commands 1 to k, in command order. Version k
exists from the edge at which command k leaves the command FIFO until the
completion record of command k+1 enters the completion FIFO. A lookup can
therefore see a change before its completion, and every lookup sampled after
the completion sees it. Every result equals the longest match of a version
that existed between the lookup's sampling edge and its result edge, and it is
never older than the result of a lookup of the same table, key and flow hash
sampled before it. A result never mixes two versions, for example the entry of
one version with the next-hop content of another.

Command window
==============

Commands are written through an AXI4 subordinate port with 64-bit data.

==================== ===== ===== ============================================
Port                 Dir   Width Description
==================== ===== ===== ============================================
``cmd_awid_i``       in    4     Write burst ID
``cmd_awaddr_i``     in    12    Write address (ignored)
``cmd_awlen_i``      in    8     Beats minus one
``cmd_awsize_i``     in    3     Beat size, must be 3 (8 bytes)
``cmd_awburst_i``    in    2     FIXED, INCR or WRAP, all handled alike
``cmd_awvalid_i``    in    1
``cmd_awready_o``    out   1
``cmd_wdata_i``      in    64    Command beat
``cmd_wstrb_i``      in    8     Byte strobes, all must be set
``cmd_wlast_i``      in    1
``cmd_wvalid_i``     in    1
``cmd_wready_o``     out   1
``cmd_bid_o``        out   4
``cmd_bresp_o``      out   2     OKAY, or SLVERR after a partial-strobe beat
``cmd_bvalid_o``     out   1
``cmd_bready_i``     in    1
``cmd_arid_i``       in    4     Read bursts are answered with errors
``cmd_araddr_i``     in    12
``cmd_arlen_i``      in    8
``cmd_arsize_i``     in    3
``cmd_arburst_i``    in    2
``cmd_arvalid_i``    in    1
``cmd_arready_o``    out   1
``cmd_rid_o``        out   4
``cmd_rdata_o``      out   64    Always 0
``cmd_rresp_o``      out   2     Always SLVERR
``cmd_rlast_o``      out   1
``cmd_rvalid_o``     out   1
``cmd_rready_i``     in    1
==================== ===== ===== ============================================

The window is a push port. Each accepted beat with all eight strobes set is
the next beat of the command being assembled, whatever its address, burst
type or position in its burst. The fourth beat completes the command and
places it into the command FIFO (512 entries). A command may span bursts and a
burst may carry several commands.

A beat with any strobe low is accepted but not used, and the burst's write
response is SLVERR. A burst with ``cmd_awsize_i`` other than 3 is handled as
if every beat had a strobe low. Every other burst gets OKAY. ``cmd_bid_o``
returns the burst's ID.

One write burst is handled at a time, so the next write address is accepted
after the previous write response has been accepted. A write beat is accepted
only after the address of its burst has been accepted. When the command FIFO
is full and three beats of the next command are held, ``cmd_wready_o`` is
low until an entry frees, so no beat is ever lost. Read bursts are answered
with ``cmd_arlen_i`` + 1 beats of data 0 with SLVERR, the last with
``cmd_rlast_o`` set.

Command format
==============

A command is 256 bits, sent as four 64-bit beats. Beat 0 carries bits 63 to
0. Fields that a command does not use are ignored, and so are all bits marked
reserved.

========= ======= ================= ==========================================
Beat      Bits    Field             Use
========= ======= ================= ==========================================
0         7:0     ``opcode``        Command type
0         9:8     ``table``         Route table
0         31:16   ``tag``           Software tag, returned in the completion
0         38:32   ``length``        Prefix length
0         45:40   ``array``         Readback array code
1         63:0    ``prefix``        Key bits 127 to 64 of the prefix
2         14:0    ``nh``            Next-hop index (add, modify), replacement
                                    next hop (delete)
2         15      ``repl_valid``    Delete: a replacement route exists
2         22:16   ``repl_length``   Delete: replacement prefix length
3         23:0    ``index``         Table index for writes and readback
3         63:32   ``data``          Data for next-hop, group and bucket writes
========= ======= ================= ==========================================

The opcodes are listed below.

======== ================ ===================================================
Opcode   Command          Effect
======== ================ ===================================================
0x01     ADD              Add prefix/length with next hop ``nh``
0x02     DELETE           Delete prefix/length, replacing it with the
                          replacement route where it was held
0x03     MODIFY           Give prefix/length the next hop ``nh``
0x04     NH_WRITE         Write next-hop entry ``index``
0x05     GROUP_WRITE      Write ECMP group ``index``
0x06     BUCKET_WRITE     Write ECMP bucket ``index``
0x07     READBACK         Read one word of one array
0x08     BARRIER          Complete after all earlier work has settled
other    (none)           Completes with BAD_OPCODE
======== ================ ===================================================

Route commands
--------------

ADD, DELETE and MODIFY name a prefix by ``table``, ``prefix`` and
``length``. Prefix bits beyond ``length`` are ignored. The replacement of a
DELETE is the longest remaining prefix of the table that covers the deleted
one, as kept by the control plane. The block stores only held prefixes, so
software must give the correct replacement. The replacement is applied as
given, and ``nh`` is checked only when ``repl_valid`` is set.

The block keeps routes by level, at depths 16, 24, 32, 40, 48, 56 and 64
bits. A prefix of length L is stored at the level of depth D, the smallest
depth not below L (the root route, length 0, is kept apart). Every D-bit
value that the prefix covers is one entry of that level, and the entry holds
the longest prefix of the table, among those no longer than D, that covers
it. A prefix is held when it holds at least one entry of its range, and the
root route is held whenever it is present. Prefixes longer than D do not
affect what is held at depth D. The status of a route command is decided by
what is held.

============ ============================================ ===================
Command      Condition                                    Status and effect
============ ============================================ ===================
ADD          the prefix is held                           EXISTS, no change
ADD          every entry of its range is held by a        OK, no change
             longer prefix
ADD          otherwise                                    OK, the prefix
                                                          becomes held where
                                                          it is the longest
DELETE       the prefix is held                           OK, its entries
                                                          take the
                                                          replacement (or
                                                          miss)
DELETE       every entry of its range is held by a        OK, no change
             longer prefix
DELETE       otherwise                                    NOT_FOUND
MODIFY       the prefix is held                           OK, next hop
                                                          changed
MODIFY       every entry of its range is held by a        OK, no change
             longer prefix
MODIFY       otherwise                                    NOT_FOUND
============ ============================================ ===================

For example, after 10.1.1.0/25 and 10.1.1.128/25 are added, 10.1.1.0/24 is
still held at level 24 although no key matches it, so a second ADD of it
returns EXISTS. After 10.0.0.0/24 and 10.0.1.0/24 are added, 10.0.0.0/23 is
held by neither of its two entries, so ADD, MODIFY and DELETE of it return OK
and change nothing. The control plane keeps such a prefix in its own table
and gives it as the replacement when a longer prefix over it is deleted.

A route command is rejected with BAD_ARG, and changes nothing, when any of
the following holds.

* ``length`` exceeds 32 in an IPv4 table or 64 in an IPv6 table.
* ADD or MODIFY has ``nh`` at or above the number of next-hop entries.
* DELETE has ``repl_valid`` set, and either ``repl_length`` is not below
  ``length`` or ``nh`` is at or above the number of next-hop entries.

An ADD that needs new chunks and finds a chunk pool too small fails with
NO_SPACE and changes nothing. Chunks that are being reclaimed count as free,
so such an ADD waits for them rather than failing. A route command whose
path or range contains an uncorrectable word fails with ECC_ERROR and changes
nothing, except for a change of a /0 route, whose status is decided by the
root route alone. Such a change skips an uncorrectable level-16 word, which
keeps returning ERROR to lookups, and logs it.

Table writes
------------

NH_WRITE, GROUP_WRITE and BUCKET_WRITE write one entry of the next-hop, ECMP
group and ECMP bucket tables. Their fields are given below.

============== ==================== ==========================================
Command        ``index``            ``data``
============== ==================== ==========================================
NH_WRITE       next-hop index       [19:18] type (0 FORWARD, 1 ECMP, 2 DROP,
                                    3 PUNT), [17:0] adjacency, or for ECMP
                                    the group
GROUP_WRITE    group number         [28:18] bucket count, [17:0] base
BUCKET_WRITE   bucket index         [17:0] adjacency
============== ==================== ==========================================

A table write is rejected with BAD_ARG when ``index`` is at or above the
table's size, when an ECMP next hop names a group at or above the number of
groups, or when a group's count is neither 0 nor 16 to 1,024, or its base plus
count exceeds the number of buckets. A group with count 0 is unprogrammed and
gives ERROR to lookups that reach it.

Readback
--------

READBACK returns one item in the completion's data field. The item is named
by ``array`` and ``index`` as below. Any other array code, or an index beyond
the array, gives BAD_ARG.

========= ======================= ======================== ===================
Code      Array                   ``index``                Data bits
========= ======================= ======================== ===================
0x00      level-16 entries        [15:0] key bits 127-112, 21:0 entry
                                  table from ``table``
0x01-0x06 level 24 to 64 entries  [22:8] chunk, [7:0]      21:0 entry
                                  entry
0x08      root route              table from ``table``     22:0 header
0x09-0x0E level 24 to 64 headers  chunk                    22:0 header
0x10      next-hop table          entry                    19:0 next hop
0x11      ECMP groups             group                    28:0 group
0x12      ECMP buckets            bucket                   17:0 adjacency
========= ======================= ======================== ===================

An entry is ``{child, inherited, length[4:0], payload[14:0]}`` and a header
is ``{valid, length[6:0], next_hop[14:0]}``, most significant bit first.
``child`` means that longer prefixes exist below, and ``payload`` is then the
child chunk. ``inherited`` means that no prefix of the level covers the
entry, so its route is the chunk header (the root route at level 16).
``length`` is the length of the entry's own route less the depth of the level
above (at level 16, the prefix length), and ``payload`` of a leaf is its next
hop. A pivot keeps the ``inherited`` flag of its own route, and its length
when it has one. The length of an inherited entry and the payload of an
inherited leaf hold no meaning.

A readback sees every earlier command. An uncorrectable item gives ECC_ERROR
with data 0.

Barrier
-------

A BARRIER completes once every earlier command has completed, every lookup
sampled before the last write of an earlier command has left the pipeline,
and every chunk freed by an earlier command is back in its free list.

Completions
===========

Every command completes exactly once, in command order, with a 64-bit record
placed into the completion FIFO (256 entries).

======== =========== =========================================================
Bits     Field       Description
======== =========== =========================================================
15:0     ``tag``     Software tag of the command
23:16    ``opcode``  Opcode as received
27:24    ``status``  Status code
31:28    (zero)
63:32    ``data``    Readback data, 0 for every other command
======== =========== =========================================================

The status codes are listed below.

====== ============ ==========================================================
Code   Name         Meaning
====== ============ ==========================================================
0      OK           Done
1      EXISTS       ADD of a held prefix
2      NOT_FOUND    DELETE or MODIFY of a prefix that is not held
3      NO_SPACE     A chunk pool is too small for the ADD
4      BAD_ARG      A field is out of range
5      ECC_ERROR    An uncorrectable word on the command's path
6      BAD_OPCODE   Undefined opcode
====== ============ ==========================================================

A completion record found uncorrectable in the completion FIFO is returned
with its stored tag and opcode, status ECC_ERROR and data 0.

A command that fails changes nothing that lookups or readback can see, and
the pool free counts return to their earlier values. A command completes only
after every write it makes has been performed, so a lookup sampled after its
record enters the completion FIFO sees the change.

Register port
=============

The registers are read and written through an AXI4-Lite subordinate port
with 32-bit data.

=================== ===== ===== ==============================================
Port                Dir   Width Description
=================== ===== ===== ==============================================
``csr_awaddr_i``    in    12    Byte address, bits 1:0 ignored
``csr_awvalid_i``   in    1
``csr_awready_o``   out   1
``csr_wdata_i``     in    32
``csr_wstrb_i``     in    4     Byte strobes, honoured on writable fields
``csr_wvalid_i``    in    1
``csr_wready_o``    out   1
``csr_bresp_o``     out   2     OKAY, or SLVERR for an unmapped address
``csr_bvalid_o``    out   1
``csr_bready_i``    in    1
``csr_araddr_i``    in    12
``csr_arvalid_i``   in    1
``csr_arready_o``   out   1
``csr_rdata_o``     out   32
``csr_rresp_o``     out   2     OKAY, or SLVERR for an unmapped address
``csr_rvalid_o``    out   1
``csr_rready_i``    in    1
``irq_o``           out   1     Interrupt, active high level
=================== ===== ===== ==============================================

One read and one write are handled at a time. The write address and data may
arrive in either order or together. A write takes effect at the edge after
both have been accepted, and ``csr_bvalid_o`` is high from that edge. A read
is answered in the cycle after its address is accepted, and returns the value
that the register held in the cycle in which its address is accepted. A read
of an unmapped address returns 0 with SLVERR, and a write to one is ignored
with SLVERR. A write to a read-only register is ignored with OKAY. Bits that
act on a write of 1 (in ``CTRL``, ``INT_STATUS`` and ``SNAPSHOT``) act only
when byte strobe 0 is set.

Register map
------------

The registers are listed below. Reset values are 0 unless given.

============ ============== ========== =======================================
Offset       Name           Access     Fields
============ ============== ========== =======================================
0x000        ID             RO         0x4846_0100
0x004        CONFIG         RO         [1:0] configuration (0 full, 1
                                       reduced, 2 formal), [7:4] levels
0x008        CTRL           WO         [0] COUNTER_CLEAR, [1] ERRLOG_CLEAR,
                                       act when written with 1, read 0
0x00C        STATUS         RO         [0] INIT_DONE, [1] CMD_FIFO_FULL,
                                       [2] CMD_FIFO_EMPTY, [3]
                                       CPL_FIFO_EMPTY, [4] CPL_FIFO_FULL,
                                       [5] ERRLOG_EMPTY
0x010        TABLE_CFG      RW         table t: [8t] IPV6, [8t+1] MISS_PUNT
0x014        INT_STATUS     RO/W1C     [0] CPL_AVAIL, [1] ERRLOG, [2]
                                       CMD_ERROR, [3] INIT_DONE, [4]
                                       WIN_ERROR
0x018        INT_ENABLE     RW         [4:0] one enable per cause
0x01C        FIFO_LEVEL     RO         [9:0] command FIFO level, [24:16]
                                       completion FIFO level
0x020        CPL_LO         RO         head completion: [31] VALID, [27:24]
                                       status, [23:16] opcode, [15:0] tag
0x024        CPL_HI         RO, pops   head completion data
0x028        ERRLOG_LO      RO         head error record: [31] VALID, [27]
                                       DOUBLE, [26:25] source, [24:19]
                                       array, [18:16] bank, [15:0] row
0x02C        ERRLOG_HI      RO, pops   [7:0] syndrome of the head record
0x030        ERR_SINGLE     RO         single-bit errors, saturating
0x034        ERR_DOUBLE     RO         double-bit errors, saturating
0x038        ERR_OVFL       RO         error records lost, saturating
0x03C        SCRUB_RATE     RW         [15:0] cycles between scrub reads of
                                       each array, 0 stops the walk
0x040        CMD_DONE       RO         completions posted, wrapping
0x044        CMD_FAILED     RO         completions with a status other than
                                       OK, wrapping
0x048        LOOKUPS        RO         lookups accepted, wrapping
0x04C        PLAN_RESTARTS  RO         walks of younger commands restarted
                                       because an older command queued a
                                       write to a word they had read,
                                       wrapping
0x050        POOL_FREE_L24  RO         [15:0] free level-24 chunks
0x054        POOL_FREE_L32  RO         [15:0] free level-32 chunks
0x058        POOL_FREE_L40  RO         [15:0] free level-40 chunks
0x05C        POOL_FREE_L48  RO         [15:0] free level-48 chunks
0x060        POOL_FREE_L56  RO         [15:0] free level-56 chunks
0x064        POOL_FREE_L64  RO         [15:0] free level-64 chunks
0x068        SNAPSHOT       WO         [0] SNAPSHOT, acts when written with
                                       1, reads 0
0x06C        CHURN_INTERVAL RW         [15:0] churn interval in units of
                                       1,024 cycles, 0 stops it
0x100-0x27F  telemetry page RO         shadow copies of the telemetry
                                       figures (Telemetry)
============ ============== ========== =======================================

A ``POOL_FREE`` register of a level that the configuration lacks is unmapped.

``COUNTER_CLEAR`` clears CMD_DONE, CMD_FAILED, LOOKUPS, PLAN_RESTARTS,
ERR_SINGLE, ERR_DOUBLE and ERR_OVFL and the telemetry figures named in the
Telemetry section. It acts at the edge after the one at which its write takes
effect. LOOKUPS counts a lookup at the second edge after the one at which it
is sampled, so a lookup sampled at or after the edge at which the clearing
write's address and data have both been accepted is counted after the clear,
and an earlier one before it. ERR_SINGLE, ERR_DOUBLE, ERR_OVFL and
PLAN_RESTARTS count an event at the edge after the one at which it happens, so
an event in the cycle of the write is counted after the clear and an event of
any earlier cycle before it. Every counter holds a value that it held in one
cycle whenever it is read or copied. CMD_DONE and CMD_FAILED change at the
edge after the one at which the completion's record enters the completion
FIFO, together with the telemetry figures of that completion. ``ERRLOG_CLEAR``
empties the error log, and a record logged in the same cycle is kept. A record
that arrives while the log is full is lost and counted in ERR_OVFL, even when
a pop happens in the same cycle. ERR_OVFL also counts error reports that the
scrubber could not take in their cycle.

``CPL_LO`` shows the head completion without removing it, and reads 0 when
the FIFO is empty. A read of ``CPL_HI`` returns the head's data and removes
the head. When the FIFO is empty it returns 0 and removes nothing. Software
reads ``CPL_LO`` and then ``CPL_HI`` for each record. ``ERRLOG_LO`` and
``ERRLOG_HI`` work the same way on the error log.

A ``TABLE_CFG`` write applies to lookups sampled and commands started after
the edge at which the write takes effect. Lookups in flight keep the
configuration they were sampled with. The family of a table must be changed
only while the table holds no route. A lookup in an IPv4 table that meets a
chunk pointer below level 32 returns ERROR.

Interrupt
---------

``irq_o`` is a registered level, the OR of the causes in ``INT_STATUS`` that
are enabled in ``INT_ENABLE``. The causes are listed below.

===== ============ ====== ====================================================
Bit   Cause        Kind   Set when
===== ============ ====== ====================================================
0     CPL_AVAIL    level  the completion FIFO is not empty
1     ERRLOG       level  the error log is not empty
2     CMD_ERROR    W1C    a completion with a status other than OK is posted
3     INIT_DONE    W1C    initialization ends
4     WIN_ERROR    W1C    at the edge after the handshake of a window
                          write response with SLVERR or of the last beat
                          of a window read burst
===== ============ ====== ====================================================

Level causes follow their condition and ignore writes. Writing 1 to a W1C
bit clears it. A cause that is set again in the cycle of the clearing write
stays set.

Telemetry
=========

The block counts what each table holds and how fast it changes. The figures
are kept as live counters inside the block. A write of 1 to ``SNAPSHOT``
copies every figure, of all four tables and of the whole block, into a
shadow register at one clock edge, and the telemetry page reads only the
shadows. A set of reads after one snapshot is therefore coherent, however
long it takes.

Figures
-------

Each figure of a table changes when a command of that table completes. The
figures of a completion change at the edge after the one at which its record
enters the completion FIFO, and so do CMD_DONE and CMD_FAILED. Figures
change in completion order. The route commands are ADD, DELETE and MODIFY,
and a command with an undefined opcode counts as a failed route command of
the table named by its ``table`` field. The effect of each completion is
given below.

=============================== ==============================================
Completion                      Effect on the figures
=============================== ==============================================
ADD with OK                     ROUTES + 1, ADDS + 1, churn + 1
DELETE with OK                  ROUTES - 1, DELETES + 1, churn + 1
MODIFY with OK                  MODIFIES + 1, churn + 1
Any route command with OK       ENTRY_WRITES and HEADER_WRITES + the command's
                                writes, CHUNKS_Lx + 1 at each level where it
                                took a new chunk and - 1 at each level where
                                it released one, LATENCY_MAX updated
Route command or undefined      FAILED + 1, nothing else of the table
opcode, any other status
NH_WRITE, GROUP_WRITE,          NH_WRITES, GROUP_WRITES or BUCKET_WRITES + 1
BUCKET_WRITE with OK
Every completion                CMD_DONE + 1, and CMD_FAILED + 1 when the
                                status is not OK
=============================== ==============================================

ROUTES is the net of route commands completed with OK, not a count of
entries. A prefix whose every entry is held by longer prefixes is in no
entry, yet its ADD and its DELETE each complete with OK and each count
(Route commands). ROUTES therefore equals the number of prefixes that the
control plane holds in the table, as long as software never adds a prefix
that it already holds.

A table holds one chunk at the level of depth D (24 to 64) for every (D -
8)-bit value that begins at least one prefix of the table longer than D - 8
bits, counting only prefixes added with OK and not deleted since. An ADD
that makes such a value new takes one chunk at each level where it is new,
and a DELETE that removes the last prefix under such a value releases its
chunk. The chunk figures are exact. A command that fails takes no chunk and
releases none.

An entry-word write is a write of one 88-bit entry word of any level, and a
header write is a write of one chunk header or of a table's root route. A
command's writes are the words it queued. A word that the command leaves as
it was is not queued, except that a MODIFY rewrites every header that carries
its route (the root route of a /0, and each chunk header that holds or
inherits the route) even when the next hop is unchanged. A MODIFY to the next
hop that the route already has therefore counts no entry write, and one
header write for each such header. A new chunk is written only where it
differs from a clean chunk, which is its header and the words that hold its
pivot or the command's entries. The writes that clean a released chunk are
counted for no command. A DELETE counts the writes of its range and of each
unlink, also where they lie in a chunk that it then releases. An unlink is one
entry-word write, which turns the parent's pivot to the released chunk into a
leaf.

The update latency of a command is the number of clock edges from the edge
at which the command leaves the command FIFO to the edge at which its
completion record enters the completion FIFO. LATENCY_MAX holds the largest
latency of the table's route commands completed with OK, and saturates at
0xFFFF_FFFF.

The figures of each table are listed below, at their offset in the table's
window. The window of table t starts at 0x100 + 0x40 × t.

====== ================= ======= =============================================
Offset Name              Bits    Figure
====== ================= ======= =============================================
0x00   ROUTES            [31:0]  route count, two's complement, wrapping
0x04   ADDS              [31:0]  ADDs completed with OK, wrapping
0x08   DELETES           [31:0]  DELETEs completed with OK, wrapping
0x0C   MODIFIES          [31:0]  MODIFYs completed with OK, wrapping
0x10   FAILED            [31:0]  failed route commands, wrapping
0x14   ENTRY_WRITES      [31:0]  entry-word writes, wrapping
0x18   HEADER_WRITES     [31:0]  header writes, wrapping
0x1C   LATENCY_MAX       [31:0]  longest update latency, saturating
0x20   CHURN_LAST        [31:0]  route changes in the last whole interval
0x24   CHURN_MAX         [31:0]  most route changes in any interval
0x28   CHUNKS_L24        [15:0]  chunks held at level 24
0x2C   CHUNKS_L32        [15:0]  chunks held at level 32
0x30   CHUNKS_L40        [15:0]  chunks held at level 40
0x34   CHUNKS_L48        [15:0]  chunks held at level 48
0x38   CHUNKS_L56        [15:0]  chunks held at level 56
0x3C   CHUNKS_L64        [15:0]  chunks held at level 64
====== ================= ======= =============================================

The block-wide figures follow at 0x200, and the figures of each chunk pool
in a window of 0x10 bytes per level, from 0x220 for level 24 to 0x270 for
level 64.

====== ================= ======= =============================================
Offset Name              Bits    Figure
====== ================= ======= =============================================
0x200  CMD_DONE          [31:0]  completions posted, wrapping
0x204  CMD_FAILED        [31:0]  completions with a status other than OK,
                                 wrapping
0x208  NH_WRITES         [31:0]  NH_WRITEs completed with OK, wrapping
0x20C  GROUP_WRITES      [31:0]  GROUP_WRITEs completed with OK, wrapping
0x210  BUCKET_WRITES     [31:0]  BUCKET_WRITEs completed with OK, wrapping
+0x0   FREE              [15:0]  free chunks of the level
+0x4   AWAITING          [15:0]  chunks released and not yet back in the
                                 free list
+0x8   RETIRED           [15:0]  chunks taken out of the pool because their
                                 free-list entry or metadata could not be
                                 used (Free-list entries)
+0xC   LOW_WATER         [15:0]  lowest FREE since INIT_DONE or the last
                                 clear
====== ================= ======= =============================================

A level window and a CHUNKS register exist only for the levels of the
configuration, and a read of any other address of the page returns 0 with
SLVERR. FREE, AWAITING and RETIRED are sampled from the chunk allocators in
every cycle, one cycle late, and the snapshot copies the sampled values.

Pool identity
-------------

At every level, FREE + AWAITING + RETIRED + the sum of CHUNKS of the four
tables equals the pool size whenever no command is between leaving the
command FIFO and the change of its figures, and no chunk is being taken from
or returned to a free list. A BARRIER completes only after every released
chunk is back in its free list, so a snapshot taken after a BARRIER's
completion, while no later command has left the command FIFO, satisfies the
identity with every AWAITING at 0.

Churn intervals
---------------

The churn count of a table counts its route commands completed with OK.
``CHURN_INTERVAL`` sets the interval length in units of 1,024 cycles. A
write to it restarts the interval timer and clears every table's running
count at the edge at which the write takes effect. An interval then ends at
every multiple of the interval length after that edge. At the end of an
interval, CHURN_LAST takes the running count, CHURN_MAX takes the larger of
itself and the running count, and the running count restarts from 0. A route
change whose figures change at the edge that ends an interval counts in the
next interval. While ``CHURN_INTERVAL`` is 0 no interval ends, the running
counts stay at 0, and CHURN_LAST and CHURN_MAX keep their values. Every
write restarts the timer, one with no byte strobe set included. When a write
and the end of an interval land at one edge, the interval still ends as
above and the timer then restarts from the write.

Snapshot, clear and reset
-------------------------

A snapshot takes effect at the edge after the one at which its write takes
effect. Each shadow takes the value that its figure held in the cycle before
that edge, so a completion or clear whose change lands at the same edge is
not in the snapshot and is in the next one. A read of the page accepted in
the cycle that ends at that edge returns the shadow before the snapshot.

``COUNTER_CLEAR`` clears every event count of the tables (ADDS, DELETES,
MODIFIES, FAILED, ENTRY_WRITES, HEADER_WRITES), LATENCY_MAX, CHURN_LAST,
CHURN_MAX and the running churn counts, and the block-wide counts. Each
LOW_WATER restarts from its level's sampled FREE. The clear acts at the same
edge as on the other counters, and a completion whose figures change at that
edge is counted after the clear. When a clear and the end of an interval
land at one edge, CHURN_LAST and CHURN_MAX read 0 after it, and a route
change at that edge counts in the new running count. The clear does not
change ROUTES, CHUNKS, FREE, AWAITING or RETIRED, the interval timer or the
shadows. A clear before ``INIT_DONE`` leaves LOW_WATER at the pool size.

A reset sets every figure and every shadow to 0, except LOW_WATER, which
holds its level's pool size until ``INIT_DONE`` is set and then follows FREE
down. A snapshot written as the first transfer that the register port
accepts after reset therefore copies 0 into every shadow but those of
LOW_WATER, and a page read as the first transfer returns 0.

Error handling
==============

Every memory carries SECDED. Single-bit errors are corrected wherever they
are read and the stored word is repaired. Double-bit errors cannot be
corrected. A lookup that uses such a word returns ERROR, and a command whose
path or range contains it fails with ECC_ERROR, until the tables are reloaded
after a reset, because the command set has no raw repair write. A double-bit
error in a word of a free chunk is rewritten with the clean pattern by the
scrubber, as given under free chunks below.

Errors are logged in a 16-entry error log read through ``ERRLOG_LO`` and
``ERRLOG_HI``. A record names the
array (codes as in the readback table, plus 0x14 command FIFO, 0x15
completion FIFO, 0x19 to 0x1E level-24 to level-64 free lists and 0x21 to
0x26 chunk metadata), the bank and row, the syndrome, whether it was a
double-bit error, and who found it (0 a lookup, 1 a command read, 2 the
scrubber, 3 a read-modify-write). The scrubber reads every word of every
array in turn when ``SCRUB_RATE`` is not 0, one word of each array every
``SCRUB_RATE`` cycles at most, in cycles that lookups and commands leave
free, so a pass over an array of W words takes at least W times
``SCRUB_RATE`` cycles.

Repeated reports
----------------

One upset can be reported many times. A hammered word is reported by a
lookup in every cycle, and command reads and scrub reads can report the same
word. The scrubber logs and counts each upset once and drops the other
reports of it, which are neither logged nor counted. The two cases at the
end of the rules, a full repair queue and a live double-bit error, can log
an error that stays in its word again. Every error that a read
finds is logged and counted, dropped under the rules below, or counted in
``ERR_OVFL`` no later than 64 cycles after that read. No report waits for a
later report of its word, so an error is logged even when a command rewrites
its word before the record is written.

Two reports match when they name the same array, bank, row and kind (single
or double). Whether a report of a word belongs to an upset that has already
been logged, or to a new upset, follows from the writes and scrub reads of
the word. Three events end the upsets that a word of a lookup-visible array
(an entry, header, next-hop, group or bucket array) holds:

* the scrubber's repair write (the correcting write-back of a single-bit
  error, or the clean-pattern rewrite of a free chunk's word),
* a rewrite, which is any other write of the word: a command's write of the
  whole word (route, header, next-hop, group and bucket writes alike), the
  write half of a command's read-modify-write, or a cleaning write of a
  reclaimed chunk,
* a scrub read that finds the word clean.

The write-back of a read-modify-write whose read found a double-bit error in
a live word leaves the word failing, so it is no end event, whether the
read-modify-write is the scrubber's or a command's. No read of a bank takes
place in the cycle in which an update writes it, so every read of a word
comes before or after each of these events. A report from a read
that took place after an end event of its word is a new upset with respect
to every record and repair that came before that event.

A report is dropped in the following cases.

* It matches a report of the same reader that is still waiting to be
  logged, and no end event of the word lies between their reads.
* It is a single-bit report that matches a queued repair of its word, and
  its read took place before the start of the repair's hold.
* It matches the last logged record, and its read took place before the
  start of the record's hold.
* It is a lookup or command-read report from a read that took place before
  the scrubber's repair write of its word, whatever its kind. The report that
  queued the repair, or the scrubber's own report of the repair read, logs
  that upset.
* It is the planner's own report of a word of a lookup-visible array. The
  planner reports a double-bit word that a command read again, some cycles
  after the update port of the array has reported the same read, and the
  update port's report stands for that read.

The hold of the last logged record starts at the first end event of its word
that follows the read of the logged report, and lasts 64 cycles. Until then
the record filters every matching report. During the hold it filters only
reports from reads that took place before the event, and after the hold it
filters nothing. A queued repair has a hold of its own, started in the same
way by the first end event that follows the read of the report that queued
it. A report from a read after that event is therefore a new upset. It is
logged and counted once, and a repair is queued for it, even within 64 cycles
of the previous repair or rewrite of the word.

A rewrite ends the queued repair of its word in the same way as the repair
write. The repair is not issued after the rewrite, except when it was
already waiting for its bank at the rewrite. It then still reads and writes
back the word, and its read reports like any scrub read, so a new upset that
it finds is logged and counted with source 2. A new upset that a lookup or
command read finds first is logged from that report, and a repair is queued
for it as for any new upset.

Up to four single-bit repairs are queued at a time, and each stays queued
until the end of its hold. A single-bit report that finds the queue full is
logged and counted without a repair. Its word is repaired by a later report
that finds room or by the scrub walk, and that later report is logged again
unless it matches the last logged record.

A double-bit error in a live word is written back unchanged and is never
repaired, so it is logged once and not again on each scrub pass while it is
the last logged record. When another error is logged in between, the
persistent error is logged again at its next report. A rewrite of the word
starts the record's hold like any end event, so a double-bit error that
appears in the rewritten word is a new upset.

The scrubber sees no writes of the free lists and metadata arrays, so a record
of one of their words filters every matching report until another record is
logged. A new upset of such a word in that time is neither logged nor
counted. The command and completion FIFOs read each stored record once, so
every report of a FIFO word is a new upset and is never dropped as a match of
the last logged record.

Every reader of a memory passes its reports through one holding register of
the scrubber, and the holding registers are served in turn. The readers are
the lookup stage and the update port of each array, each free list, each
metadata array, the two FIFOs, the planner and the level-16 sweep of a /0
change. The sweep reports a failing word when it reads it, with source 1, and
the planner does not report that word again. The sweep then reads that word
once more without a report, so a new upset that reaches it in between is
reported by the scrubber's walk, not by the sweep. A report that finds its
reader's register taken by a report that does not match is counted in
``ERR_OVFL`` and is not logged. When the new report comes from a scrub read
or a read-modify-write and the waiting one from a lookup or a command read,
the new report takes the register and the waiting one is counted instead.
When an end event of the word lies between the reads of a waiting report and
a new matching one, the new report takes the register and the waiting one is
dropped without a count. The waiting report is then usually a repeat of a
logged upset. When it was not, the two upsets give one record and one count.
``ERR_SINGLE`` and ``ERR_DOUBLE`` count every report that the rules pass,
whether or not the log has room for its record.

Free chunks
-----------

When the scrubber reads a word of a chunk that is in its level's free list
(an entry word or the chunk's header) and finds a double-bit error, it writes
the clean pattern back instead of the failing word. The rewrite is the
word's repair. The error is logged once, as a double-bit record with source
2, and counted once in ERR_DOUBLE.

A chunk is not popped while a scrub read of one of its words is between its
read and its write-back, and a chunk popped before the read is no longer free
for it. A word that the scrubber has passed while its chunk was free is
therefore clean before the chunk can be popped, and no lookup through the
chunk returns ERROR for that upset after a command links it. An upset that
the scrubber has not reached when its chunk is popped is not rewritten, and
once the chunk is linked it acts as an error in a live word.

The scrubber walks each array on its own. Each scrub read is a
read-modify-write that holds the array's read-modify-write slot for 4
cycles, so an array of W words is passed in

    T = W × max(SCRUB_RATE, 4) cycles

when lookups and commands leave its banks free. The pass is longer by every
cycle in which the scrub read's bank is taken by a lookup, by update traffic
of higher priority or by a repair of the same array. A free chunk can hold
an upset for at most one pass before the scrubber reaches it. With
``SCRUB_RATE`` at 0 the walk stops and no upset in a free chunk is rewritten.
The word counts of the chunk arrays are given below.

======= ================= ================= ================= =================
Level   Entry words, full Header words,     Entry words,      Header words,
                          full              reduced           reduced
======= ================= ================= ================= =================
24      524,288           8,192             32,768            512
32      262,144           4,096             16,384            256
40      131,072           2,048             8,192             128
48      262,144           4,096             16,384            256
56      32,768            512               2,048             32
64      32,768            512               2,048             32
======= ================= ================= ================= =================

For example, at ``SCRUB_RATE`` 1 to 4 one pass over the level-24 entry words
takes 131,072 cycles in the reduced configuration and 2,097,152 cycles in the
full configuration, and at ``SCRUB_RATE`` 16 it takes four times as long.

Free-list entries
-----------------

A free-list entry that cannot be corrected names no usable chunk. The
command that popped it fails with ECC_ERROR, and that chunk stays out of its
pool until the next reset, so the level's ``POOL_FREE`` reads one lower than
before the command and its RETIRED figure one higher. The same holds for a
popped chunk whose metadata record is uncorrectable or does not mark the
chunk free. This is the one case in which a failed command changes a pool
count. An uncorrectable entry that has not yet been popped still counts in
``POOL_FREE`` and FREE.

Concurrency and ordering
========================

The outcome of every case in which requests meet on one address or resource
is given below.

=========================================== ==================================
Case                                        Outcome
=========================================== ==================================
A lookup and a command write on one word    The lookup gets the word before or
in one cycle                                after the write, and its result is
                                            the match of a version inside its
                                            flight window
Two commands on one word                    Applied in command order, the
                                            later one sees the earlier one's
                                            effect
A next-hop, group or bucket write after a   The write takes effect only after
route change that stops using the entry     every lookup that could still
                                            reach the old entry has left
A window beat when the command FIFO is full Held by ``cmd_wready_o`` low, so
                                            nothing is lost
A partial-strobe beat                       Accepted, not used, SLVERR for
                                            the burst
A completion pop when the FIFO is empty     Returns 0 and removes nothing
A CSR write during traffic                  Takes effect at the edge after
                                            its address and data have both
                                            been accepted
A lookup during initialization              Returns DROP, length 0
A command during initialization             Held in the FIFO until
                                            initialization ends
A snapshot and a completion's figure change The snapshot shows the figures
at one edge                                 before the completion
A ``COUNTER_CLEAR`` and a completion's      The completion is counted after
figure change at one edge                   the clear
A page read accepted at a snapshot's edge   Returns the shadow before the
                                            snapshot
A counter read or copied in the cycle its   Returns a value the counter held
low bits carry                              in one cycle, never a high part
                                            without its carry
A ``CHURN_INTERVAL`` write and a route      The change counts in the new
change at one edge                          interval
=========================================== ==================================

Timing budgets
==============

The targets below are measured with uniformly random lookups at one per
clock.

======================================================== =================
Case                                                     Limit
======================================================== =================
Lookup to result                                         exactly 32 cycles
/24 insert allocating one level-24 chunk, to completion  400 cycles
The same with lookups hammering one bank of each level   1,200 cycles
Change of the /0 route, including every inheriting       20,000 cycles
header
Single-entry next-hop modifications, average over        16 cycles each
100,000 commands
======================================================== =================

The table sets no limit for a change of a route of length 1 to 15, and the
time of such a change is given here as expected behaviour. A /p route with p
of 1 to 13 covers W = 2^(14-p) level-16 words, four entries to a word. The
change reads every word of that range twice, once to decide its status and
once to write it, and rewrites each word that changes. With uniformly random
lookups it is expected to take about

    T = 3.9 × W + 2 × C cycles

where C is the number of inheriting chunks of the largest level below the
route whose headers change. A /1 (8,192 words) therefore takes about 32,000
cycles and a /6 (256 words) about 1,000. A /14 or /15 route lies within one
level-16 word and changes like a longer route of one word.

Progress under hammering
------------------------

The worst lookup pattern that the lookup port allows is one lookup per clock
with one idle slot in every 128, every lookup on the same bank of each array.
Updates then reach a hammered bank only in its idle slot. A /0 change reads
the 2,048 rows of its table in the hammered level-16 bank one per idle slot,
so it takes about 2,048 × 128 = 262,144 cycles, and a change of a route of
length 1 to 15 takes about 3 × 128 cycles for each word of its range in the
hammered bank. Of the table of limits above, only the hammered /24 insert
applies to this pattern, because its 1,200 cycles already allow one idle slot
in 128 for each of its accesses in a hammered bank. The other limits hold for
uniformly random lookups only.

The update path still makes progress. While a command is in flight, or waits
in the command FIFO with room for its completion in the completion FIFO, the
block gives the bounds below under every lookup pattern. A command access is
a planner read, a queued or cleaning write, a row read of the level-16 sweep,
or a posted completion.

========================================================= ================
Event                                                     Bound
========================================================= ================
Next command access                                       1,024 cycles
Next queued, cleaning or root header write, or completion 263,168 cycles
========================================================= ================
