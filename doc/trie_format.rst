Trie format
===========

The route tables are a leaf-pushed multibit trie of stride 8. IPv4 uses
levels 0 to 3 and IPv6 levels 0 to 15. Each level has a node pool and a run
pool. The level-0 nodes are the root entries, one per {family, VRF}, so the
root table is the level-0 node pool. You need this page to write a table
image for the testbench backdoor, or to read the pools in a debugger.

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

Runs are maximal ranges of equal entries. A node word is 278 bits, and bit
277 selects the format.

Dense node (bit 277 = 0)
   Bits 255:0 are the run bitmap. Bit e is set where a run starts at entry
   e, and bit 0 is always set. Bits 276:256 are the base address of the
   node's run block in the same level's run pool. The run word of entry e
   is at ``base + popcount(bitmap[e:0]) - 1``. The run block holds
   ``2 ** ceil(log2(runs))`` words and is aligned to its size.

Sparse node (bit 277 = 1), for up to 8 runs
   Run word i is in bits ``[26 i + 25 : 26 i]`` for i = 0 to 7. The start
   entry of run i, for i = 1 to 7, is in bits ``[208 + 8 (i - 1) + 7 :
   208 + 8 (i - 1)]``, and run 0 starts at entry 0. Bits 266:264 hold the
   index of the last run. Entry e uses the run with the largest index i,
   up to the last run, whose start is at most e. Bits 276:267 are zero. A
   sparse node uses no run pool.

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

Pool sizes
----------

The pool depths per level are set in the package (NODE_DEPTH and
RUN_DEPTH) from the encoding model of the full-size table. Run pools are
stored in eight interleaved banks, with word address a in bank ``a mod 8``
at row ``a / 8``. The run memory adds up to 56 Mbit per lane copy.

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

Lines that start with ``#`` are comments. A table loaded this way is not
known to the allocator, so a test that loads an image must not send route
commands afterwards.
