Trie format
===========

The route tables are a leaf-pushed multibit trie of stride 8. IPv4 uses
levels 0 to 3 and IPv6 levels 0 to 15. Every level has a run pool, and
levels 1 to 15 also have a node pool. Level 0 has no node pool, because its
node words are held in the root table, one entry per {family, VRF}. You
need this page to write a table image for the testbench backdoor, or to
read the pools in a debugger.

Levels and entries
------------------

A node at level l stands for a prefix of length 8 l and has 256 entries.
The key byte of level l is address bits ``[127 - 8 l : 120 - 8 l]`` for
IPv6 and ``[31 - 8 l : 24 - 8 l]`` for IPv4. A prefix of length p ends at
level ``(p - 1) / 8`` and covers an aligned range of ``2 ** (8 (l + 1) - p)``
entries there.

Each entry is one 26-bit run word:

=======  =========  ========================================================
Bits     Field      Notes
=======  =========  ========================================================
25       Child      1 for a child pointer, 0 for a leaf
24:17    Length     Leaf only. Source prefix length, 0 for an empty leaf
16       ECMP       Leaf only. Target is an ECMP group
15:0     Target     Leaf only. Next-hop index, or group in bits 11:0
17:0     Node       Child only. Node index at level l + 1
=======  =========  ========================================================

Every entry holds the longest prefix that covers it (leaf pushing) or a
pointer to the next level. An empty leaf means that no prefix longer than
/0 covers the entry, and the lookup then uses the VRF default. A child
pointer at the last level of a family is treated as an empty leaf.

A node whose 256 entries are one leaf is replaced by that leaf in its
parent only when the leaf's length is at most 8 l, the length that the
parent's entry stands for. A longer leaf keeps its node, so that it can
still be deleted by length.

Every leaf of a node at level l whose length is at most 8 l was pushed
down from the same prefix, the longest one of at most 8 l bits that covers
the node. Such leaves therefore all hold one word, and a change of that
prefix replaces them without moving a run boundary. The rebuilder relies
on this to rewrite them in place.

Node words
----------

Runs are maximal ranges of equal entries. A node word is 303 bits, and bit
302 selects the format.

A dense node (bit 302 = 0) holds the following fields:

=======  ==========  =======================================================
Bits     Field       Notes
=======  ==========  =======================================================
255:0    Bitmap      Bit e is set where a run starts at entry e. Bit 0 is
                     always set
276:256  Head base   Run pool address of the head block
280:277  Head order  The head block holds ``2 ** order`` words
301:281  Tail base   Run pool address of the tail block, zero when the node
                     has no tail
=======  ==========  =======================================================

Entry e uses run index ``i = popcount(bitmap[e:0]) - 1``. The run array of
R runs is split over at most two blocks of the same level's run pool. The
head block holds ``2 ** k`` words, where ``2 ** k`` is the largest power of
two not above R. When R is not a power of two, the tail block holds the
other ``R - 2 ** k`` runs and is the smallest power of two that holds them.
Run index i is at ``head + i`` when ``i < 2 ** k`` and at
``tail + i - 2 ** k`` otherwise. Every block is aligned to its size.

A dense node has more than 8 runs, so the head block holds at least 8
words. The eight runs of a run group (indexes 8 g to 8 g + 7) therefore lie
in one block and in one pool row. Only a tail of 1, 2 or 4 words is
smaller than a row. For example, a node of 245 runs has a 128-word head
and a 128-word tail, and a node of 130 runs has a 128-word head and a
2-word tail. Both blocks of a node are allocated, written, retired and
rolled back together.

A sparse node (bit 302 = 1) holds up to 8 runs inline. Run word i is in
bits ``[26 i + 25 : 26 i]`` for i = 0 to 7. The start entry of run i, for
i = 1 to 7, is in bits ``[208 + 8 (i - 1) + 7 : 208 + 8 (i - 1)]``, and
run 0 starts at entry 0. Bits 266:264 hold the index of the last run. Entry
e uses the run with the largest index i, up to the last run, whose start is
at most e. Bits 301:267 are zero. A sparse node uses no run pool.

A node of up to 8 runs should be sparse and a node of more runs must be
dense.

Root entries
------------

The root entry of {family, VRF} is at index ``family * 1024 + VRF`` in the
root table. It holds the level-0 node word and 19 more bits:

=======  ===============  ==================================================
Bits     Field            Notes
=======  ===============  ==================================================
16:0     Default target   ECMP flag in bit 16, index in bits 15:0
17       Default valid    The VRF has a /0 route
18       Node valid       The level-0 node word is in use
=======  ===============  ==================================================

A lookup in a VRF whose root node is not valid uses the default or misses.

Lookup at one level
-------------------

Each level has one stage per lane (``gr_walk``), which reads one node word
and at most one run word for every token. The stage length follows the
read latencies of its pools, so every level takes 5 cycles at full size.
Counted from the cycle in which the token enters the stage, the steps are:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - -1, levels 1 and up
     - Node read presented from the previous stage's decoded run word, ahead of its output register
   * - 0
     - Token arrives. Level 0 presents its root read
   * - ``NODE_RD_LAT - 1`` (``NODE_RD_LAT`` at level 0)
     - Node word arrives
   * - P
     - First popcount part (16 counts of 16 masked bitmap bits), sparse starts compared
   * - P + 1
     - Parts added, head or tail address formed, run read presented
   * - P + 1 + ``RUN_RD_LAT``
     - Run word decoded into the outgoing token
   * - P + 2 + ``RUN_RD_LAT``
     - Token leaves the stage

The part cycle P is the cycle in which the node word arrives. A level whose
stage would be shorter than 5 cycles (``LEVEL_CYCLES_MIN``) holds the node
word in a register for the missing cycles, so P comes later.
The package derives the stage length (``level_cycles``), the sum of all
stages (``WALK_CYCLES``) and the lookup latency from the latency tables.
The figures per level are in the timing page (section "Level stage
timing").

Which pool writes a read returns follows from the write and read latencies
of the pool (interface specification, section "Table RAMs"). At full size
the node read of levels 1 and up is presented one cycle ahead of the
token, so it returns the writes presented three or more cycles before the
token enters the stage.

Where a lane copy has more tile groups behind one request than a cluster
holds (``RAM_CLUSTER_GROUPS``, 32 groups), the stage presents the read as
one copy per cluster, and each copy reaches the groups of one cluster only.
The copies are formed a cycle before the read, so they add no cycle. For a
run read, the stage registers the popcount parts, the block bases and the
head order once per copy, and each copy adds its own address and carries
its own enable. Bank pair p of a level with C clusters per pair wrapper
takes copies p C to p C + C - 1. For a node read, the stage above repeats
its run select and child decode once per copy and passes the copies to
the next stage with the token (``ahead_node_en`` and ``ahead_node_addr``
of ``gr_lookup_if``). Every copy carries the same request in every cycle,
and the walk and pool checkers assert it. At full size the copies are:

.. list-table::
   :header-rows: 1

   * - Level
     - Node read copies
     - Run read copies
   * - 2
     - 3
     - 8 (2 per bank pair)
   * - 3
     - 6
     - 1
   * - 4
     - 2
     - 1
   * - 5
     - 4
     - 1
   * - 6
     - 2
     - 1

Every other level reads through one copy. The package gives the counts
(``node_read_copies``, ``run_read_copies``).

Pool sizes
----------

The pool depths per level are set in the package (NODE_DEPTH and
RUN_DEPTH). Run pools are stored in eight interleaved banks, with word
address a in bank ``a mod 8`` at row ``a / 8``. A run depth must be a whole
multiple of 16,384 words (64 buddy chunks of 256 words) or a multiple of
256 below 16,384, because the buddy allocator keeps one availability bit
per chunk in words of up to 64 bits.

The full-size depths come from the encoding model of the generated
full-size table (``make encoding``). Every level gets 1.25 times the nodes
and run words that this table uses, rounded up to a multiple of 4,096 nodes
and to the run depth rule above, with at least 4,096 of each. Level 2, the
largest run pool, is then cut to what keeps the run pools within 56 Mbit
(2,258,483 words) per lane copy.

=====  ==========  =========  ===============  ==================
Level  NODE_DEPTH  RUN_DEPTH  Nodes in table   Run words in table
=====  ==========  =========  ===============  ==================
0      2,048       32,768     1,846            16,504
1      12,288      147,456    9,374            111,859
2      69,632      1,687,552  55,688           1,361,948
3      135,168     9,984      106,510          7,906
4      36,864      163,840    27,473           125,384
5      86,016      163,840    66,052           121,539
6      32,768      4,096      23,938           0
7      20,480      4,096      15,856           0
8-11   8,192       4,096      4,941 each       0
12-13  8,192       4,096      4,397 each       0
14     8,192       4,096      3,894            0
15     8,192       4,096      3,343            0
=====  ==========  =========  ===============  ==================

The run pools add up to 2,246,400 words (58,406,400 bits, 99.5% of
56 Mbit) per lane copy, which leaves level 2 with 1.24 times the words of
the table. At level 0 the NODE_DEPTH column gives the 2,048 entries of the
root table, which holds the level-0 node words in place of a node pool.

Image files
-----------

The table generator writes a trie as a text image that the testbench
backdoor loads into every copy of each table. Each line is one record with
hexadecimal fields:

=========================================  ===================================
Record                                     Meaning
=========================================  ===================================
``R <family> <vrf> <node> <ext>``          Root entry: node word and the
                                           19-bit extension
``N <level> <index> <node>``               Node word at level 1 to 15
``U <level> <address> <run>``              Run word
``H <index> <data>``                       Next-hop data
=========================================  ===================================

Lines that start with ``#`` are comments. Node words are written as 76 hex
digits.

A test that sends route commands after the load also needs the allocator
state of the image. The encoder writes it as an allocation file with
decimal fields:

=============================  ==============================================
Record                         Meaning
=============================  ==============================================
``C <level> <count>``          Level 1 to 15 uses node indexes 0 to count - 1
``B <level> <base> <words>``   A run block in use, one record for the head
                               and one for the tail of every dense node
=============================  ==============================================

The backdoor marks these nodes and blocks as taken, writes the buddy chunk
maps and availability words to match, and clears the delete reserves so
that they refill from the loaded maps.
