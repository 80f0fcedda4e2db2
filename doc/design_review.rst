Design review
=============

The plan of Grenoble-FIB was reviewed before design work by reviewers who
had only the requirements and the plan. Each finding below comes with the
case that fails, its severity, the fix that the design carries or the
reason for none, and the test or run that covers it. Findings D-1 to D-13
come from the first review, R-1 to R-12 from later readings of the plan,
and M-1 from the protocol models. Tests named here are the make targets
and unit testbenches listed in the README.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D-1
     - 10.1.0.0/17 and 10.1.128.0/17 to one next hop make a level-2 node
       uniform. If it collapsed into its parent as a /17 leaf, a later
       delete of 10.1.128.0/17 would meet a leaf above level 2, change
       nothing, and the /17 would keep forwarding.
     - High
     - A node collapses only when its single leaf is no longer than 8
       times its level. At level 0 only an all-empty node collapses and
       the root's node-valid bit is cleared.
     - gr_build unit test (collapse cases), top-level route test, encoding
       model case collapse_rule.routes
   * - D-2
     - A /23 hidden under two /24s and a /23 never added leave identical
       tables, so a block without a route store cannot report not-found.
     - Low
     - A route delete that changes nothing succeeds with the no-change
       flag.
     - gr_build unit test, top-level route test, churn trace flags
   * - D-3
     - A lookup that read a leaf before a delete reads the next hop after
       software has rewritten it, and returns an adjacency that was never
       valid.
     - High
     - A command that changes what lookups see completes only after every
       lookup admitted before its last table write has made its last table
       read. The command block holds each such completion for the pipeline
       depth (85 cycles).
     - gr_cmd unit test (drain measured at 86 cycles to the port),
       top-level next-hop reuse test
   * - D-4
     - Rules sharing one hashed ACL key fill two buckets and the stash at
       low load.
     - High
     - The tuple selects exact or wildcard protocol and ports, which enter
       the hashes, and the specification states the per-key limit of 8
       bucket slots and the stash.
     - gr_aclupd unit test (case_per_key_limit: 24 rules with one hashed
       key fit, the 25th completes table full and changes nothing),
       top-level acl_stash test (the same at the top, with keys streaming)
   * - D-5
     - ACL generation tags flip visibility when the generation wraps.
     - High
     - After a commit or a discard the rule engine rewrites every slot of
       its staged list to a plain live or free state before it takes the
       next command, and the list follows a staged entry that a move
       relocates.
     - gr_aclupd unit test (case_generation and the per-cycle check that
       no slot stays staged after a commit or discard), gr_aclupd smoke
       test, top-level acl_generation test (40 commits, each followed by a
       staged change and a discard)
   * - D-6
     - A paused result port held lookups of an old epoch and stopped every
       update.
     - Medium
     - A lookup releases its epoch at its last table read, the next-hop
       read, before the result queue.
     - Lookup unit tests (release cycle), top-level paused-lane test
   * - D-7
     - A large delete filled limbo with current-epoch blocks and the
       rebuilder waited for ever.
     - High
     - The epoch advances in the publish cycle, replaced blocks carry the
       closed epoch, and a rebuild over the replaced-block bound fails
       before it publishes.
     - Message model, gr_alloc unit test (bounds, limbo_delay)
   * - D-8
     - A cuckoo path that visits a slot twice overwrites a moved rule.
     - High
     - The path search never picks a slot already on the path, and the
       rule engine's checker asserts it for every executed path.
     - Assertion a_path_slot_once in the rule engine's checker (it fires on
       a copy with the exclusion removed), gr_aclupd unit test (paths of
       64 moves), cuckoo-move proof (bounded)
   * - D-9
     - After reset, ECMP member commands count stale bucket contents as
       members.
     - High
     - A member count per group, cleared by the initialization sweep. A
       group without members misses.
     - gr_nhop_upd unit test, top-level ECMP test (member commands right
       after initialization)
   * - D-10
     - Run memory does not fit with dense nodes only.
     - High
     - Sparse nodes of up to eight runs use no run memory. A dense node
       holds its runs in a head block of the largest power of two not
       above its run count and a tail block of the smallest power of two
       that holds the rest. The level stage selects head or tail in its
       second popcount cycle. The encoding model measures the fit.
     - make encoding (77.3% of 56 Mbit, 102.9% with one block per node),
       level-stage address proof (gr_walk_addr), overlap proof (a covered
       run rewritten in a one-word tail), gr_build unit tests (grow_shrink
       through every tail size, cover_tail, tail_pool_full), top-level
       tests blocks_v4, blocks_v6 and blocks_cover
   * - D-11
     - 32,768 ACL rules fill the tables only at 100% load.
     - High
     - 144 buckets per way, 36,864 slots in all.
     - gr_aclupd unit test (case_fill: one table to 1,052 of 1,168 slots),
       make acl_load (all 32 tables to 1,052 of 1,168 slots by command)
   * - D-12
     - A /24 in a node of 256 runs, or a /32 change over 64 /48s, is far
       over the command budget at one run word per cycle.
     - Medium
     - Run reads and writes move eight words per cycle, a dense node is
       expanded and recompressed eight entries per cycle, and sparse nodes
       are edited on their run lists.
     - gr_build unit test (cycles per command), top-level dense test
       (a /24 into a node of 256 runs in 203 cycles), make perf (on a
       2,568-route table and on the loaded full-size table)
   * - D-13
     - Node memory is not in any budget.
     - Medium
     - The encoding model reports node and total memory beside the run
       memory.
     - make encoding (95.3 Mbit of node words per lane copy for the
       generated table)
   * - R-1
     - A /3 added to an empty VRF, then 262,144 routes below it, then the
       /3 deleted. Leaf pushing has put the /3 into nearly every node, so
       the delete must copy them all before its one publish. It fails with
       the too-large or pool-full error on every retry, and so does adding
       the /3 after the load.
     - High
     - Nodes wholly covered by the prefix are rewritten in place, one leaf
       word at a time, and only the path is copied. The too-large error no
       longer applies to route commands.
     - gr_build unit tests (cover_directed, cover_large with a /8 over
       1,024 /32 routes, cover_pool_full), overlap proof (a covered node
       rewritten in place), top-level tests cover_v6 (/3 over 3,291
       nodes), cover_v4, cover_stall and cover_reset
   * - R-2
     - A lookup reads the root entry with no default, a /0 is added, and a
       delete of the /128 it would match publishes before the lookup
       reaches the leaf. The lookup finds an empty leaf and returns a
       miss, an answer that never held.
     - High
     - After a write to a VRF default, the rebuilder holds its next
       publish for the pipeline depth.
     - Pipeline model (its no-hold variant finds the case), top-level
       route test that adds a /0 and deletes a /128 at once
   * - R-3
     - After an add hits pool-full on a level, every delete on that level
       also fails, because its shadow copy needs a node that is not there.
     - High
     - Each level keeps a delete reserve that adds cannot take: one node
       and one run block of each size from 1 to 256 words (511 words).
       The blocks are held outside the buddy free structure, so that
       fragmentation cannot leave a delete without a block of its order,
       and reclaimed blocks refill the reserve first. RESERVE[L] shows what
       each level holds.
     - gr_alloc unit test (node_exhaust, run_exhaust, reserve_refill),
       gr_build unit tests (pool_full with the allocator model,
       delete_reserve with the shipped allocator). The small-pool
       top-level tests (pool_exhaust, pool_limbo, pool_churn, pool_refill,
       pool_drain) pass
   * - R-4
     - A staged ACL change that hits the staging bound cannot be
       abandoned, so the next commit removes a deny rule without its
       replacement.
     - High
     - An ACL discard command returns staged inserts to free and staged
       deletes to live, needs no free entry and ends before the next
       command is taken.
     - gr_aclupd unit test (discard in case_error_codes and the random
       mixes), gr_aclupd smoke test, top-level acl_discard and acl_stage
       tests (a deny rule whose replacement is refused until a discard)
   * - R-5
     - A bucket write to a group without members either leaves the group
       missing for ever or exposes 127 stale buckets, and a later member
       add then drops the written members.
     - Medium
     - A bucket write to an empty group fills all 128 buckets and sets one
       member. Any other bucket write recounts the distinct members.
     - gr_nhop_upd unit test, top-level ECMP test
   * - R-6
     - The CRC input has a fixed length, so a different seed only XORs a
       constant into the hash. Two routers in series then pick the same
       bucket bit for every flow, and one link stays idle.
     - Medium
     - The CRC is rotated by a programmable amount (HASH_ROTATE) before
       the bucket bits are taken, and the specification tells users to
       give successive routers windows that do not overlap.
     - gr_lkfe unit test (every rotation against a bit-serial model)
   * - R-7
     - 10.1/16, 10.2/16 and 10.3/16 share one leaf word and one run.
       Deleting 10.2/16 under its /8 cover splits that run into three, so
       a delete can need more run words than it frees, and repeated
       deletes drain a fixed reserve.
     - Medium
     - The delete reserve of R-3 is held by block order and refilled first
       from reclaimed memory, so a delete that grows a node takes a block
       of the order it needs. A delete completes pool-full only after
       deletes have drained the reserve, and RESERVE[L] shows its level.
     - Small-pool top-level tests pool_churn (RESERVE[1] read after each
       run-splitting delete on a fragmented pool), pool_drain (deletes
       that turn sparse nodes dense until the reserve is drained and one
       is refused with nothing changed) and pool_refill (deletes that
       wait for the limbo to refill the reserve), gr_alloc unit test
   * - R-8
     - A packing rule written the wrong way round packs 26-bit words into
       32-bit tiles and leaves 64-bit tiles unpacked. Counted in tile
       bits, 56 Mbit holds 1.84 M run words instead of 2.26 M.
     - Medium
     - Two run banks share one 64-bit tile row through its write mask, and
       four 16-bit ECMP buckets share one, wherever the tile is at least
       twice the word wide. The budget and its occupancy are counted in
       run-word bits, so the packing changes only the macro count
       (63,800 fakeregfile_128x64 tiles instead of 87,544).
     - RAM wrapper unit test (packed shapes of two and four banks), make
       encoding (occupancy in run-word bits), top-level lookup and route
       tests on the packed pools
   * - R-9
     - A dense node of 13 runs needs a head of 8 words and a tail of 8
       words. A reserve of one block per order cannot serve a delete
       whose copy needs two blocks of the same order.
     - Medium
     - The reserve holds one block of every order, and a delete whose
       order is taken is served from the low end of the smallest larger
       reserve block, whose upper buddies refill the empty orders below
       it. The split waits until limbo is empty, so that a reclaimed block
       of the exact order refills the reserve first.
     - gr_alloc unit test (run_exhaust with head and tail orders against a
       model), small-pool top-level test pool_drain
   * - R-10
     - The fixed latency of 86 cycles leaves 2 spare. A register in the
       read tree of the level-2 run pool, the ECMP buckets, the next-hop
       table and the deepest node pool adds four cycles in series, 90 in
       all.
     - High
     - The read tree has no register unless timing needs one. The tile
       group registers take the request from the logic before the user's
       own register: the next level's node read is presented from the
       previous stage's output register inputs, the first popcount part
       is taken on the node word as it arrives, the bucket read is
       presented from the ACL merge and the next-hop read from the bucket
       data. The latency table in doc/timing.rst adds up to 86 cycles at
       full size.
     - Fixed latency check of top_lookup, top_acl_actions and
       top_acl_priority (86 cycles), walk unit test (stage lengths from
       the latency tables), gr_walk_addr proof
   * - R-11
     - An ECMP member add to an empty group writes its last bucket row at
       cycle c-1 and the member count at c. With a bucket write latency of
       2 the row reaches the array at c+1. A lookup that sampled the
       bucket tile at c reads the stale member, sees a count of 1 and
       forwards to a reused next hop.
     - High
     - A write that makes other contents valid (a group's live bit and
       count, the committed ACL generation, a publish) is made only after
       the array update of every write that it guards, and a lookup
       samples such a guard in the cycle in which its table is sampled.
     - Next-hop unit bench (member added to an empty group and last member
       removed under lookups every cycle, with a fault of one cycle shown
       to fail it), nhop_upd checker, top-level test ecmp_race, rule
       engine and classifier unit tests (snapshot test)
   * - R-12
     - At the small parameter set every pool is tiny, so every derived
       latency is 1. An RTL that pads a sparse node's path by the node
       pool latency instead of the run pool latency passes every proof,
       and at full size a sparse and a dense lookup collide.
     - Medium
     - The latencies are parameters with defaults from depth that can be
       overridden. With GR_FORMAL_LAT the proofs run with the node pool at
       read 1 and write 1 on level 0 and read 3 and write 2 on level 1,
       the run pools the other way round, and the ACL tables at read 3
       and write 2.
     - Proofs gr_order, gr_credit, gr_epoch, gr_overlap (cover of a write
       that lands between a read's address and its tile sample),
       gr_walk_addr and gr_cuckoo (cover write_lands_after_read), walk
       unit test built with GR_FORMAL_LAT
   * - M-1
     - A large delete leaves many blocks in limbo, then seven quick
       changes wrap the epoch onto their tag. They look current, are never
       reclaimed, and a rebuilder waiting for limbo waits for ever.
     - High
     - A publish is granted only when no limbo entry carries the next
       epoch's tag.
     - Message model (its variant without the check fails liveness),
       gr_alloc unit test (limbo_delay, epoch_wrap)
