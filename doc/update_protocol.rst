Update protocol
===============

Route changes reach the lookups through the rebuilder (gr_build), the
allocator (gr_alloc) and the epoch counters. The rebuilder copies the nodes
on the path to the prefix into free memory, rewrites the covered leaves
below the prefix in place, and makes the copied path visible with one
publish write. The blocks that the publish replaced wait in limbo until no
lookup that could hold a pointer to them is left in the pipeline. This page
gives the rules that keep that safe. Two Murphi models check them (run
``make model``), and the results are listed at the end.

Route rebuild
-------------

A command walks the path from the root entry to the depth node, the node
at level ``(length - 1) / 8`` whose entries the prefix covers. It streams
the depth node and then every node above it on the path, applies the
change, recompresses the runs and writes each rebuilt node with its run
block into newly allocated memory, bottom up. One publish write then
swaps the rebuilt subtree in. A depth node whose entries do not change is
not copied.

A dense node is expanded eight entries per cycle. For each group of eight
entries the rebuilder reads the control-copy row that holds the run of the
last entry, and keeps the row it read for the group before. Eight
consecutive entries span at most eight consecutive runs, so every run of
the group is found in one of the two rows. The change is applied to each
entry by the source length of its old leaf, and a run starts at every
entry whose new word differs from the entry before it. Up to eight new
runs per cycle are packed into the rebuilt run buffer, one in each of its
eight banks. A node of 256 entries therefore takes 32 cycles plus a
pipeline fill of four, whatever its run count. A sparse node, and a node
of the path that does not exist yet, is changed on its run list at one run
per cycle.

The row reads assume that every dense run block starts on an eight-word
row, as the in-place rewrite below does.

The nodes below the prefix's range are covered by it wholly, and a change
there never moves a run boundary. Every leaf in such a node that is no
longer than the prefix comes from one covering prefix, so these leaves
form whole runs between leaves of longer prefixes and child pointers.
Replacing them all with one new leaf word merges and splits nothing. The
rebuilder therefore rewrites them in place, depth first through the child
pointers in the range of the depth node:

* A dense node is read from its control copy one row of eight run words at
  a time, and the changed words of the row go back with one masked row
  write.
* A sparse node is rewritten with one node-word write.
* An add replaces every leaf whose length is at most its own with its new
  leaf. A delete replaces every leaf whose length equals its own with the
  covering leaf. Longer leaves are kept and child pointers are followed.

Covered nodes need no memory, no publish and no reclamation, and they keep
their places, so the copied depth node and path point to the same
children. The copy is bounded by the path, at most sixteen nodes with
their run blocks. Every covered word is written once, and the lane copies
take the row write in the same cycle as the control copy, so each lookup
sees the old or the new leaf for its own address. The in-place writes
start only after the whole path has been allocated and written, so a
pool-full error still leaves the tables unchanged. The command completes
after its last write, in place or published, and the drain that follows
it.

The rebuilder is split into the modules below. The control module holds
the command state machine and the level in work, and the others follow its
state.

=====================  ====================================================
Module                 Contents
=====================  ====================================================
``gr_build``           Connections of the modules below, the per-level
                       control-copy ports and the allocator port
``gr_build_ctrl``      Command state machine, command fields and completion
``gr_build_walk``      Path walk and the captured node, pointer and path
                       entry of every level
``gr_build_stream``    Node stream, the change to each entry and the
                       rebuilt runs (``gr_build_fetch``,
                       ``gr_build_lanes``, ``gr_build_collect``)
``gr_build_shadow``    Allocated blocks, copy of the rebuilt runs, new node
                       word, retired blocks and publish word
``gr_build_cover``     In-place rewrite of the covered descendants
``gr_build_port``      Control-copy requests and their read and write
                       latencies
=====================  ====================================================

Epochs
------

Every lookup is tagged at intake with the current epoch (3 bits, eight
values). A counter per epoch counts the lookups in flight. It goes up at
intake and down when the lookup makes its last table read, the next-hop
read, as it enters the result queue. A result waiting in the queue holds no
table pointer, so a stalled result port never holds up reclamation.

Rules
-----

The allocator and the rebuilder must keep these rules.

1. The publish write, the epoch advance and the move of the replaced blocks
   into limbo happen in one cycle, the grant cycle. The replaced blocks are
   tagged with the epoch that the grant closes.
2. A publish is granted only when the next epoch can be entered. That needs
   two things: no lookup of the next epoch is in flight, and no limbo entry
   still carries the next epoch's tag.
3. A limbo entry tagged e returns to the free structures only when e is not
   the current epoch and no lookup of epoch e or of an older epoch is in
   flight.
4. The replaced-block list holds the blocks of one copied path: sixteen
   nodes, each with up to a head and a tail block. A route command never
   replaces more, however many nodes lie below its prefix.
5. When an allocation fails while limbo is not empty, the rebuilder waits
   until limbo is empty and retries once. Rules 2 and 3 guarantee that limbo
   empties within the pipeline depth once no publish is pending.
6. After a write to a VRF default, every table write of the next route
   command, in place or published, waits until every lookup admitted
   before the default write has made its last table read.
7. A command completes only after every lookup admitted before its last
   table write, in place or published, has made its last table read.

Rule 2 was found by the message model. Without the limbo check, the epoch
can wrap onto a tag that limbo still holds, for example after a large
delete followed by seven quick changes. The old entries then look as if
they belong to the current epoch and are never reclaimed, and a rebuilder
waiting for limbo to empty waits forever.

Rule 1 was also checked by the message model. If the publish write comes
after the epoch advance, a lookup admitted in between reads the old
pointer under the new epoch. Its block is tagged with the closed epoch and
can be reclaimed and reused while the lookup still reads it.

Delete reserve
--------------

When an add has used up a level, a delete on that level must still be able
to build its shadow copy, or the table could never shrink again. Every
level therefore keeps a delete reserve that only deletes and next-hop
changes can take. The allocator tells them apart by the add flag of the
allocator port, which the rebuilder holds for the whole of an add.

A delete copies one node on every level of its path, and the copy can hold
two more runs than the node it replaces. For example, when 10.1/16, 10.2/16
and 10.3/16 share one run of the level-1 node, deleting 10.2/16 splits that
run into three, and a sparse node of eight runs becomes a dense node of ten.
A node of up to eight runs is sparse and needs no run block. A dense node of
R runs (9 to 256) keeps its runs in a head block of the largest power of two
not above R and, when R is not a power of two, a tail block of the smallest
power of two that holds the rest. The copy therefore needs a head of order 3
to 8 and a tail of order 0 up to the head order. The tail can have the order
of the head (13 runs take 8 and 8 words). The reserve holds one block of
every order.

=====================  ===========================================
Reserve of one level   Size
=====================  ===========================================
Nodes                  1 (none at level 0, which has no node pool)
Run blocks             One each of 1, 2, 4, 8, 16, 32, 64, 128 and
                       256 words
Run words              511
=====================  ===========================================

Reserve blocks are taken out of the buddy allocator's free structure, so
adds cannot fragment them. The node reserve is a count, because all nodes of
a level have one size. A request of a delete is served from the free
structure first. When the free structure has no block of that order or
larger, the delete gets the reserve block of its order. If the head has
already taken that block, the allocator splits the smallest larger reserve
block, hands out its low end and keeps the upper buddies at the orders
below it, so a full reserve serves any head and tail pair. One block of 256
words alone would be enough for that, but a reserve of every order can be
refilled by the blocks that deletes replace, which have similar sizes.

A split is made only while limbo is empty. Otherwise the delete is refused
with limbo_empty held low, waits for limbo to empty and retries, as rule 5
describes. This lets a replaced block of the same order refill the reserve
before a larger block is broken up.

Blocks come back to the reserve before anyone else can have them. A block
that returns from limbo or from an aborted command goes straight into the
reserve when the reserve lacks a block of its order. When a missing order can
only be filled by splitting a larger free block, for example after small
blocks have merged, the run allocator makes that split before it serves the
next request. It makes at most one such refill ahead of each request, so a
run request is answered within 32 cycles, and a returned run block takes
six cycles.

After an add has failed with Pool full on a level, deletes on that level
keep succeeding while the reserve can serve them, and each one's replaced
blocks refill the reserve through limbo. A delete completes with Pool full
only when earlier deletes have drained the reserve, so that no held block
is as large as the head or the tail it needs, and nothing in limbo refills
it. Deletes that turn sparse nodes dense replace no run block, so each of
them drains the reserve by its head and tail.

You can read what each level holds in RESERVE[L] (0x180 + 4 L). Bits 15:0
give the reserve nodes held and bits 31:16 the reserve run words held. A
full reserve reads 511 run words and 1 node, or 0 nodes at level 0.

The allocator's unit testbench checks the sizes, the splits and the refill
order (run_exhaust and reserve_refill). The top-level pool tests fill levels
1 and 2 through route commands on a build with small pools, selected by the
define GR_SMALL_POOLS of the testbench build (make test-top_pool_exhaust,
test-top_pool_limbo, test-top_pool_churn, test-top_pool_refill and
test-top_pool_drain). A delete refused because the reserve is drained is
run at level 1 by test-top_pool_drain and at level 2 by
test-top_pool_drain_level2.

Models
------

Message model (model/update_protocol.m)
   One rebuilder, one allocator, three blocks, two lookups and two epochs.
   The rebuilder and the allocator talk through one request and one answer
   slot, and a message that a state does not expect is an error. The
   lookups are admitted, read the published pointer at any later time and
   make their last read at any later time. The model checks that exactly
   one block is live, that a lookup never reads a block that is free or
   being built, that a lookup reads the data it saw when it took the
   pointer, that the in-flight counts match the lookups, and that every
   command ends and limbo drains from every reachable state.

Pipeline model (model/lookup_pipeline.m)
   One lane, cycle by cycle. Stage 0 reads the root entry with the VRF
   default, a later stage reads the pointer to the leaf node, and the next
   stage reads the leaf node, which is the lookup's last table read. The
   stages in between stand for the levels in between. The pipeline never
   stalls, which is what the plan states up to the result queue. Every RAM
   of the model is written at the end of the cycle of the write, so a read
   returns the old contents only when it is read and written in one cycle.
   The model leaves out the longer write latencies of the design's RAMs
   (interface specification, section "Table RAMs"). The
   rebuilder either flips the VRF default with one root write, or flips
   the route by allocating a free leaf block, writing it and publishing the
   pointer. Epochs, limbo and reclamation follow rules 1 to 3, one block
   reclaimed per cycle. Each lookup carries the set of answers (route,
   default or miss) that held at some cycle of its flight, and the answer
   it returns must be in that set.

Decisions taken in writing the model
   The replaced blocks are handed to the allocator before the publish
   request. An abort gives the replaced blocks back to the live tree. The
   allocator answers one request at a time.

What the models leave out
   The message model has two epochs rather than eight, one level of
   pointers and a single block per rebuild. Multi-block subtrees, the
   buddy allocator, the delete reserve and the replaced-block bound are not
   modelled. Lookups are not ordered among themselves in the message model,
   which is more freedom than the real pipeline has. The pipeline model
   has one lane, one VRF, one route under the default and one level of
   pointers below the root, so a root swap, multi-level pushes and the
   in-place rewrite of covered nodes are left to simulation and to the
   overlap proof. It does not model the result queue, because a result in
   the queue holds no table pointer.

Results
-------

================================  ==========  ==================  =========
Model                             Variant     Result              States
================================  ==========  ==================  =========
update_protocol.m                 As built    No error            29,250
update_protocol.m                 Publish     Counterexample:     Found
                                  after       lookup reads a
                                  grant       reused block
update_protocol.m                 No limbo    Liveness fails:     Found
                                  tag check   limbo never drains
lookup_pipeline.m                 As built    No error            250,602
lookup_pipeline.m                 No hold     Counterexample:     Found
                                  after       lookup returns a
                                  default     miss
                                  write
lookup_pipeline.m                 Hold of 2   Counterexample, as  Found
                                  cycles      above
================================  ==========  ==================  =========

The pipeline model's counterexample is the case of rule 6. A lookup reads
the root entry while the VRF has no default. The default is added in the
next cycle, and the route that the lookup would have matched is deleted
and published two cycles later. The lookup then follows the new pointer,
finds an empty leaf and applies the old "no default", so it returns a miss,
an answer that never held. With the publish held until the older lookups
have made their last read, the model finds no error. In this model a hold
of three cycles is the shortest that passes, which depends on how far
apart its stages are, so the design holds for the whole pipeline depth.

Each counterexample is a directed test. The top-level tests add a /0 and
at once delete a /128 in a VRF without a default while lookups for it are
in flight, and check that none of them returns a miss. The allocator's
unit testbench
drives a large retire followed by quick publishes with a lane whose
releases are delayed, and checks that no block is handed out while a
lookup of its epoch is in flight and that limbo drains.
