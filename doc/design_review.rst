Design review
=============

The plan of Grenoble-FIB was reviewed in three rounds by reviewers who had
only the requirements and the plan. The first round came before design
work. The second came after the route build had missed its run-memory
target, and it read the amendments for two-block run arrays, the per-order
delete reserve, RAM tile timing and large route changes. The third came
after full-size synthesis had shown that flat tile arrays cannot close at
384 MHz, and it read the amendment for tile-group trees. A fourth round
read the amendment for request trees, the rule stash inside the
classifier and hierarchical timing. The document "Design review of the
architecture plan" numbers these findings DR-1 to DR-27.

The table below gives every finding with the case that fails, its
severity, the fix that the sources carry and the test or run that covers
it. The review number stands beside the ID of each row. Rows R-1 to R-6,
R-9 and R-15 have no review number. R-1 is the failure of the route build
that led to the second round, R-15 comes from a reading of the layout
flow, and the others come from the project's own later readings of the
plan. Two findings of the fourth round (T-3 and T-5) are
fixed only in part, and their rows say what is missing. Each test is named by the target that you give to
``make`` (for example test-top_route), with a step or case of it in
parentheses. Every target named here runs in ``make ci`` unless the row
says that it runs outside CI.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 33 7 27 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D-1 (DR-1)
     - 10.1.0.0/17 and 10.1.128.0/17 to one next hop make a level-2 node
       uniform. If it collapsed into its parent as a /17 leaf, a later
       delete of 10.1.128.0/17 would meet a leaf above level 2, change
       nothing, and the /17 would keep forwarding.
     - High
     - A node collapses only when its single leaf is no longer than 8
       times its level. At level 0 only an all-empty node collapses, and
       the root's node-valid bit is cleared.
     - test-build (case collapse), test-top_route (step node collapse).
       The encoder self-check ``dv/gen/check_image.py`` reads the case
       ``collapse_rule``, but no make target runs it, so it runs outside
       CI.
   * - D-2 (DR-2)
     - A /23 hidden under two /24s and a /23 never added leave identical
       tables, so a block without a route store cannot report not-found.
     - Low
     - A route delete that changes nothing succeeds with the no-change
       flag.
     - test-build (case no_change), test-top_route (step delete that
       changes nothing), test-perf (hidden deletes in the churn). Every
       top-level test compares the no-change flag of each completion with
       the reference model.
   * - D-3 (DR-3)
     - A lookup that read a leaf before a delete reads the next hop after
       software has rewritten it, and returns an adjacency that was never
       valid. ECMP groups and ACL next-hop overrides behave the same way.
     - High
     - A command that changes what lookups see completes only after every
       lookup admitted before its last table write has made its last table
       read. The command block holds each such completion for 85 cycles
       (``DRAIN_CYCLES``, the latency less the result queue), and a barrier
       waits at dispatch until every earlier completion is queued.
     - test-cmd (drain measured at 86 cycles to the port), test-top_route
       (step next-hop reuse right after a route delete), test-top_barrier
   * - D-4 (DR-4)
     - Rules sharing one hashed ACL key fill two buckets and the stash at
       low load.
     - High
     - The tuple selects exact or wildcard protocol and ports, which enter
       the hashes, and the specification states the per-key limit of 8
       bucket slots and the stash.
     - test-aclupd (case per_key_limit: 24 rules with one hashed key fit,
       the 25th completes table full and changes nothing),
       test-top_acl_stash (the same at the top, with keys streaming)
   * - D-5 (DR-5)
     - ACL generation tags flip visibility when the generation wraps.
     - High
     - After a commit or a discard the rule engine rewrites every slot of
       its staged list to a plain live or free state before it takes the
       next command, and the list follows a staged entry that a move
       relocates. A change beyond the 64-entry list completes with Stage
       full. The generation flips only after the last staged bucket write
       has landed in every copy.
     - test-aclupd, test-aclupd_lat1 and test-aclupd_lat5 (bucket
       latencies 2, 1 and 5, case generation and case stage_full, a check
       in every cycle that no slot stays staged past the normalization
       bound, and that no generation flip comes before the last bucket
       write has landed), test-aclupd_smoke, test-top_acl_generation (40
       commits, each followed by a staged change and a discard),
       test-top_acl_stage
   * - D-6 (DR-6)
     - A paused result port held lookups of an old epoch and stopped every
       update.
     - Medium
     - A lookup releases its epoch in the cycle in which the next-hop tile
       samples its read, its last table read, before the result queue.
     - test-lookup (release cycle in tb_gr_fib_lookup and tb_gr_nhop),
       test-top_route (step paused lane while route commands run)
   * - D-7 (DR-7)
     - A large delete filled limbo with current-epoch blocks and the
       rebuilder waited for ever.
     - High
     - The epoch advances in the publish cycle, and the replaced blocks
       carry the epoch just closed. A shadow copy is the path, at most
       sixteen nodes with their run blocks, so it never fills the
       replaced-block list or limbo.
     - test-alloc (bounds, limbo_delay), allocator proof
       (formal-gr_alloc.prove, bounded at 34 cycles), message model
       (``make model``, outside CI)
   * - D-8 (DR-8)
     - A cuckoo path that visits a slot twice overwrites a moved rule.
     - High
     - The path search never picks a slot already on the path, and the
       rule engine's checker asserts it for every executed path.
     - Assertion a_path_slot_once of the rule engine's checker in
       test-aclupd_smoke, every route-ACL top-level test, and test-aclupd
       and test-aclupd_lat1 (paths of 64 moves, with the cuckoo assertions
       that no rule disappears), cuckoo-move proofs (formal-gr_cuckoo.prove
       and formal-gr_cuckoo.moves, bounded at 20 and 160 cycles).
       test-aclupd_lat5 binds the checker too and runs the same cases.
   * - D-9 (DR-9)
     - After reset, ECMP member commands count stale bucket contents as
       members.
     - High
     - A member count per group, cleared by the initialization sweep. A
       group without members misses.
     - test-nhop_upd, test-top_ecmp (step member commands right after
       initialization)
   * - D-10 (DR-10)
     - Run memory does not fit with dense nodes only.
     - High
     - Sparse nodes of up to eight runs use no run memory. A dense node
       holds its runs in a head block of the largest power of two not
       above its run count and a tail block of the smallest power of two
       that holds the rest. The level stage selects head or tail in its
       second popcount cycle. The encoding model measures the fit.
     - ``make encoding`` (outside CI, 77.3% of 56 Mbit, 102.9% with one
       block per node), level-stage address proofs
       (formal-gr_walk_addr.level0 and formal-gr_walk_addr.level1), overlap
       proof (formal-gr_overlap.prove, a covered run rewritten in a
       one-word tail), test-build (grow_shrink through every tail size,
       cover_tail), test-build_model (tail_pool_full), test-top_blocks_v4,
       test-top_blocks_v6 and test-top_blocks_cover
   * - D-11 (DR-11)
     - 32,768 ACL rules fill the tables only at 100% load.
     - High
     - 144 buckets per way, 36,864 slots in all. Several tables may share
       one tuple.
     - test-aclupd (case fill: one table to 1,052 of 1,168 slots),
       ``make acl_load`` (outside CI, all 32 tables to 1,052 of 1,168
       slots by command)
   * - D-12 (DR-12)
     - A /24 in a node of 256 runs, or a /32 change over 64 /48s, is far
       over the command budget at one run word per cycle.
     - Medium
     - Run reads and writes move eight words per cycle, a dense node is
       expanded and recompressed eight entries per cycle, and sparse nodes
       are edited on their run lists.
     - Each of these fails above 960 cycles: test-build (average over its
       churn), test-top_dense (every timed IPv4 and IPv6 command into a
       node of 256 runs), test-perf (average over the churn of a
       2,568-route table), test-tiles_churn (average over the route
       commands of a churn with rule commands between them, on the tile
       models) and ``make perf_loaded`` (outside CI, average on the loaded
       full-size table). The figures are in the README's measured results.
   * - D-13 (DR-13)
     - Node memory is not in any budget.
     - Medium
     - The encoding model reports node and total memory beside the run
       memory.
     - ``make encoding`` (outside CI, 103,887,314 bits or 99.1 Mbit of
       node memory per lane copy for the generated table, the root table
       included)
   * - R-1
     - A /3 added to an empty VRF, then 262,144 routes below it, then the
       /3 deleted. Leaf pushing has put the /3 into nearly every node, so
       the delete must copy them all before its one publish. It fails with
       the too-large or pool-full error on every retry, and so does adding
       the /3 after the load.
     - High
     - Nodes wholly covered by the prefix are rewritten in place, one leaf
       word at a time, and only the path is copied. The too-large error no
       longer applies to route commands (rows R-13 and R-14).
     - test-build (cover_directed, cover_large with a /8 over 1,024 /32
       routes), test-build_model (cover_pool_full), overlap proof
       (formal-gr_overlap.prove, a covered node rewritten in place),
       test-top_cover_v6 (/3 over 3,291 nodes), test-top_cover_v4,
       test-top_cover_stall and test-top_cover_reset
   * - R-2
     - A lookup reads the root entry with no default, a /0 is added, and a
       delete of the /128 it would match publishes before the lookup
       reaches the leaf. The lookup finds an empty leaf and returns a
       miss, an answer that never held.
     - High
     - After a write to a VRF default, the rebuilder holds its next table
       write (a publish or an in-place rewrite) for the pipeline depth
       plus the root table's write latency.
     - test-top_route (step default add then an immediate /128 delete),
       pipeline model (``make model``, outside CI, its no-hold and
       short-hold variants find the case)
   * - R-3
     - After an add hits pool-full on a level, every delete on that level
       also fails, because its shadow copy needs a node that is not there.
     - High
     - Each level keeps a delete reserve that adds cannot take: one node
       (none at level 0, whose root table has a fixed entry per VRF) and
       one run block of each size from 1 to 256 words (511 words).
       The blocks are held outside the buddy free structure, so that
       fragmentation cannot leave a delete without a block of its order,
       and reclaimed blocks refill the reserve first. The node reserve is
       kept by each level's node free list, which runs at its derived RAM
       latency behind prefetched head registers. RESERVE[L] shows what
       each level holds.
     - test-alloc (node_exhaust, run_exhaust, reserve_refill), free list
       proof (formal-gr_alloc_node.prove, bounded at 36 cycles, and
       formal-gr_alloc_node.cover, which reaches a refused reserve
       request), test-build_model (pool_full with the
       allocator model), test-build (delete_reserve with the shipped
       allocator), small-pool tests test-top_pool_exhaust,
       test-top_pool_limbo, test-top_pool_churn, test-top_pool_refill,
       test-top_pool_drain, test-top_pool_drain_level2 and
       test-top_pool_v6_path
   * - R-4
     - A staged ACL change that hits the staging bound cannot be
       abandoned, so the next commit removes a deny rule without its
       replacement.
     - High
     - An ACL discard command returns staged inserts to free and staged
       deletes to live, needs no free entry and ends before the next
       command is taken.
     - test-aclupd (discard in case errors and the random mixes),
       test-aclupd_smoke, test-top_acl_discard and test-top_acl_stage (a
       deny rule whose replacement is refused until a discard)
   * - R-5
     - A bucket write to a group without members either leaves the group
       missing for ever or exposes 127 stale buckets, and a later member
       add then drops the written members.
     - Medium
     - A bucket write to an empty group fills all 128 buckets and sets one
       member. Any other bucket write recounts the distinct members.
     - test-nhop_upd, test-top_ecmp (step empty groups, which ends with a
       bucket write to an emptied group)
   * - R-6
     - The CRC input has a fixed length, so a different seed only XORs a
       constant into the hash. Two routers in series then pick the same
       bucket bit for every flow, and one link stays idle.
     - Medium
     - The CRC is rotated by a programmable amount (HASH_ROTATE) before
       the bucket bits are taken, and the specification tells users to
       give successive routers windows that do not overlap.
     - test-lookup (tb_gr_lkfe, eight rounds of random seeds and
       rotations, one of them 31, against a byte-wise CRC model),
       test-top_hash_change (seed and rotation writes while keys run).
       No test steps through every rotation.
   * - R-7 (DR-16)
     - 10.1/16, 10.2/16 and 10.3/16 share one leaf word and one run.
       Deleting 10.2/16 under its /8 cover splits that run into three, so
       a delete can need more run words than it frees, and repeated
       deletes drain a fixed reserve.
     - Medium
     - The delete reserve of R-3 is held by block order and refilled first
       from reclaimed memory, so a delete that grows a node takes a block
       of the order it needs. A delete completes pool-full only after
       deletes have drained the reserve, and RESERVE[L] shows its level.
     - Small-pool tests test-top_pool_churn (RESERVE[1] read after each
       run-splitting delete on a fragmented pool), test-top_pool_drain
       (deletes that turn sparse nodes dense until the reserve is drained
       and one is refused with nothing changed), test-top_pool_drain_level2
       (the same at level 2), test-top_pool_split32 (a run-splitting
       delete that needs a 32-word head) and test-top_pool_refill (deletes
       that wait for limbo to refill the reserve), test-alloc
   * - R-8 (DR-17)
     - A packing rule written the wrong way round packs 26-bit words into
       32-bit tiles and leaves 64-bit tiles unpacked. Counted in tile
       bits, 56 Mbit holds 1.84 M run words instead of 2.26 M.
     - Medium
     - Two run banks share one 64-bit tile row through its write mask, and
       four 16-bit ECMP buckets share one, wherever the tile is at least
       twice the word wide. The budget and its occupancy are counted in
       run-word bits, so the packing changes only the macro count
       (63,800 fakeregfile_128x64 tiles instead of 87,544).
     - test-ram (packed wrappers of two to five banks, flat and as
       tile-group trees, on the tile models and as flops), ``make
       encoding`` (outside CI, occupancy in run-word bits), and the six
       tile-model tests test-tiles_lookup, test-tiles_random,
       test-tiles_acl_commit, test-tiles_churn, test-tiles_ecmp_race and
       test-tiles_node_group (the packed tile mapping in the top-level
       testbench). The other top-level tests build every packed wrapper as
       one flop array per bank.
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
     - test-alloc (run_exhaust with head and tail orders against a
       model), test-top_pool_drain, test-top_pool_split32
   * - R-10 (DR-19)
     - The fixed latency of 86 cycles leaves 2 spare. A register in the
       read tree of the level-2 run pool, the ECMP buckets, the next-hop
       table and the deepest node pool adds four cycles in series, 90 in
       all.
     - High
     - The read tree has no register unless timing needs one. The tile
       group registers take the request from the logic before the user's
       own register: the next level's node read is presented from the
       previous level's run word through its decode, the first popcount
       part is taken on the node word as it arrives, the bucket read is
       presented from the ACL merge and the next-hop read from the bucket
       data. The level stage table of "Timing on ASAP7" (section "Level
       stage timing") adds up to 86 cycles at full size.
     - In every top-level test (``test-top_*``, ``test-tiles_*`` and the
       perf targets) the port checker asserts that a result whose queue is
       empty is presented exactly 86 cycles after its key. The six tile-model
       tests (test-tiles_lookup, test-tiles_random, test-tiles_acl_commit,
       test-tiles_churn, test-tiles_ecmp_race and test-tiles_node_group)
       run the route-ACL testbench on the tile models with tile-group
       trees and one read tree register at level 1. test-walk (stage
       lengths from the latency tables), test-ram (write latencies 1 to 3
       with read latencies up to three more), level-stage address proofs
       (formal-gr_walk_addr.level0 and formal-gr_walk_addr.level1). The
       three paths between tables that the trees lengthened meet setup and
       hold after synthesis in ``make synth UNIT=gr_nhop`` and ``make synth
       UNIT=gr_levels`` (outside CI, without wire delay, "Timing on ASAP7"
       section "Whole block and sub-blocks").
   * - R-11 (DR-20)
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
       The rule engine also holds each completion until its last bucket
       write has landed.
     - test-lookup (tb_gr_nhop, member added to an empty group and last
       member removed under lookups every cycle), test-nhop_upd (every
       guard change checked against the bucket writes in flight, and the
       nhop_upd checker), test-top_ecmp_race, test-aclupd,
       test-aclupd_lat1 and test-aclupd_lat5 (no completion, next command
       or generation flip before the last bucket write has landed),
       test-acl (case snapshot), test-tiles_acl_commit and
       test-tiles_ecmp_race (the ecmp_race test on the tile models).
   * - R-12 (DR-21)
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
     - Every proof and cover task read with GR_FORMAL_LAT:
       formal-gr_order.lane0, formal-gr_order.lane1, formal-gr_order.cover,
       formal-gr_credit.lane0, formal-gr_credit.lane1,
       formal-gr_credit.ready, formal-gr_epoch, formal-gr_overlap.prove,
       formal-gr_overlap.cover (cover rewrite_in_read_window, a rewrite in
       a read's window), formal-gr_walk_addr.level0,
       formal-gr_walk_addr.level1, formal-gr_walk_addr.cover,
       formal-gr_cuckoo.prove, formal-gr_cuckoo.moves and
       formal-gr_cuckoo.cover (cover write_lands_after_read). The free
       list proof formal-gr_alloc_node.prove runs its list at write 2 and
       read 3. test-walk (also built with GR_FORMAL_LAT), test-build_lat
       (the rebuilder testbench with unequal full-size latencies of 1 to 9
       cycles, GR_TB_LAT).
   * - R-13 (DR-14)
     - Adding 2000::/3 as a series of shadow pieces on a fragmented
       level-5 pool: piece A is published, piece B finds no 256-word block
       and fails, and a partial change is left live.
     - High
     - There are no pieces. Covered descendants are rewritten in place,
       which needs no memory. The shadow path is allocated and written
       before the first in-place write, so a pool-full changes nothing.
     - test-build_model (cover_pool_full: pool-full on the path leaves
       every covered node and every lookup as it was), small-pool tests
       test-top_pool_exhaust and test-top_pool_v6_path
   * - R-14 (DR-18)
     - An IPv6 /32 add over 600 dense nodes frees more blocks than the
       1,024-block limbo bound, and the plan gave it both the too-large
       error and a piece series.
     - Low
     - The shadow copy is bounded by the path, so no route command can
       exceed the limbo bound. The rebuilder never returns code 4, which
       the specification lists as reserved.
     - No test is aimed at it. test-top_cover_v6, test-top_cover_v4 and
       test-build (cover_large) fail on any capacity error, and the route
       rebuilder has no path that sets code 4. The top-level model fails
       code 4 on every command, also in the tests that allow pool-full
       errors (test-top_route and the small-pool tests).
   * - R-15
     - In a routed run the virtual port clock stays ideal while the
       registers see the propagated tree. A register that drives an output
       launches at its insertion delay, so the output's hold check passes
       by about that delay whatever the path, and the hold figures of the
       routed runs could not include an output. Inputs are off by the same
       delay the other way.
     - Medium
     - Before each repair after clock tree synthesis and global route, and
       again in the final report, the layout flow gives ``port_clk`` the
       earliest clock sink of either corner as its early latency and the
       latest of either corner as its late latency (doc/timing.rst, "Port
       constraints"). The layout summary fails a run whose SDC carries no
       port clock latency.
     - make pnr (outside CI): every run of PNR_RUNS met. The worst port
       hold slacks are +15.9 ps (gr_cmd_decode), +16.6 ps (gr_lkfe) and
       +13.8 ps (gr_nhop_lane) on an output at BC, +26.3 ps (gr_acl_table)
       and +13.6 ps (gr_cmd) on an input at WC, and +26.8 ps on an output
       at BC in the route build at the small parameter set. The summary fails the
       gr_cmd_decode layout made with an ideal port clock.
   * - M-1 (DR-15)
     - A large delete leaves many blocks in limbo, then seven quick
       changes wrap the epoch onto their tag. They look current, are never
       reclaimed, and a rebuilder waiting for limbo waits for ever.
     - High
     - A publish is granted only when no limbo entry carries the next
       epoch's tag.
     - test-alloc (limbo_delay, epoch_wrap), allocator proof
       (formal-gr_alloc.prove, assertion grant_next_tag_clear, bounded at
       34 cycles), message model (``make model``, outside CI, its variant
       without the check fails liveness)
   * - T-1 (DR-22)
     - The level-2 run lane copy has at least 50 tile groups. Registering
       the computed address once per cluster puts the group registers one
       cycle later, and with the level-3 run read as well the fixed
       latency reaches 88. Any third deep copy passes it.
     - High
     - A lane read behind more than one cluster is given as one copy per
       cluster, and each copy reaches only the groups of its own cluster.
       The run address operands are registered once per copy and each
       copy adds its own address. The node read copies come from copies
       of the previous stage's run select. The copies reach the group
       registers in the cycle of the single request, so the stage lengths
       and the fixed latency of 86 cycles are unchanged (doc/timing.rst,
       "Level stage timing").
     - test-walk and the top-level tests at full size, where a_run_copies
       and a_node_copies of the walk and pool checkers compare every copy
       with the first (levels 2 to 6), the fixed-latency check of every
       top-level test, and test-ram_tree (reads given as one copy per
       cluster). The small formal set has one copy per read.
   * - T-2 (DR-23)
     - The level-5 run control copy is written through four stages and
       read through two. A row write at t and a read of another row at
       t+2 reach the port together, and either the write or the read is
       lost.
     - High
     - Every single-port wrapper passes reads and writes through one
       request pipe of equal depth (gr_ram_sp and its groups), so the
       port sees requests in the order they were presented. A bound
       checker (dv/chk/gr_ram_sp_chk.sv) asserts that no cycle carries a
       read and a write, at the inputs of every single-port tile group and
       at its tile port.
     - test-ram (single-port cases: a write followed two cycles later by a
       read of another row and of the same row, 64 trials, in the
       tile-model and flop builds), and the checker in every top-level
       testbench
   * - T-3 (DR-24)
     - The load enable of an eight-word control run write cluster drives
       about 235 flip-flops from one decode gate, and of an ACL slot write
       about 470. Group registers that load the same value every cycle can
       be merged back into one by synthesis.
     - Medium
     - Partly fixed. The group write registers load in every cycle from
       their cluster register, with no enable, and a keep attribute holds
       one copy per group. A cluster write register still loads through
       one enable, which drives its whole width (up to about 300
       flip-flops for a node word). Copies of that enable per 32 bits were
       tried as gates and Yosys merged them back into one net. Registered
       copies with the keep attribute on their register block survive
       Yosys, but they are not in the wrappers yet. The full-size runs of
       ``gr_nhop`` and ``gr_levels`` without buffer trees report a write
       mask bit of a packed cluster register as the largest register load
       (513 and 833), because synthesis merged the mask bits of one bank
       into one register. A flat packed array of more than one tile row
       now registers its bank enables once per tile row, which removed a
       gate of 522 loads at level 3.
     - test-ram and test-ram_tree for the function. The ``fanout`` line
       of ``make synth`` for a block unit counts the loads (doc/timing.rst,
       "Full-size figures without buffer trees").
   * - T-4 (DR-25)
     - An IPv6 /32 add above a /32 with 256 level-5 nodes beneath it reads
       each covered node from the control copies, and each request stage
       of those reads costs about two cycles per node.
     - Low
     - The control copies now read and write through a cluster register,
       so their latency is 3. The churn figures were measured again on the
       sources with the request trees: 108 cycles per route command in
       make perf (102 before), 113 in make perf_loaded (106 before), and
       153 on average with a worst single command of 3,316 cycles in
       top_churn_worst (143 and 3,023 before), against the limit of 960.
     - make perf, make perf_loaded (outside CI) and test-top_churn_worst,
       which adds the /32 over 256 level-5 nodes and over 256 level-3
       nodes to the churn trace
   * - T-5 (DR-26)
     - Every group and cluster enable is reset, so the synchronous reset
       has thousands of loads across the macro field. Distributed through
       registers, it would release some logic later than the ports, and a
       register write accepted in the first cycle after reset would be
       lost.
     - Medium
     - Partly fixed. The reset passes a registered tree of RESET_STAGES
       = 4 stages (gr_reset_tree) to every unit, every ready and valid of
       the block is low until the leaves have left reset, and the block
       timing has no exception on the reset port. Each unit takes one leaf
       per group of reset registers, and the registers that a block holds
       through reset sit in always blocks with no reset term, so no leaf
       reaches hold logic. The loads were counted with Yosys after proc on
       each unit at full size, with the tile macros as black boxes, because
       the whole route design takes more than 2 GB to elaborate. The run
       buddy copies were counted apart from gr_alloc. No leaf that stays
       out of the RAM wrappers resets more than 32 flip-flops. The leaves
       that also reach RAM wrappers reset their group and cluster
       registers as well and stay far above 32 (up to 1,732 in gr_nhop, 1,440 in the pool of level 4,
       1,278 in a gr_alloc node copy and 112 in gr_aclupd). gr_acl and the
       pools of levels 2, 3 and 5 were not counted, because each took more
       than 2 GB to elaborate.
     - The top-level smoke, route, reset, reset_values, reset_command and
       init_time tests, the route-ACL reset and reset_traffic tests, the
       allocator, rebuilder and rule engine unit tests and the gr_alloc
       and gr_alloc_node proofs.
       make gates was not run after the leaves were split.
   * - T-6 (DR-27)
     - At stride 2 with two levels every wrapper has one group and one
       cluster, so the cluster enables, stale requests in unloaded clusters
       and the cluster select are in no proof.
     - Low
     - A k-induction proof checks gr_ram_1r1w, gr_ram_1r1w_pack and
       gr_ram_sp in their tile builds, at one tile per group and two
       groups per cluster (two clusters of two groups), against a flat
       array of the same latencies at a watched address. Reads come as
       one copy and as one copy per cluster, at the natural latencies and
       at a write latency of 4 with a read latency of 6. A random unit
       test checks every wrapper against a flat array model at the same
       tree settings, in the tile-model and flop builds.
     - formal-gr_ram_tree (every task) and test-ram_tree
