Formal proofs
=============

The lookup path, the result credits and the epoch reclamation are proved
with SymbiYosys on the small parameter set that the package selects with
the define ``GR_FORMAL_CFG``. At that size the trie has stride 2, 4-bit
addresses, two levels (one for IPv4), one VRF bit, node pools of 4 entries
and run pools of 32 words per level. The result queues keep their full
depth of 128 entries, and the allocator keeps its full retire, pending and
limbo lists. Yosys reads the RTL and the harnesses through ``read_slang``.

Every proof but the two allocator proofs also defines ``GR_FORMAL_LAT``.
In the proofs that contain the level stages or the pools (``gr_order``,
``gr_credit``, ``gr_epoch``, ``gr_overlap`` and ``gr_walk_addr``) it gives
the pools unequal read and write latencies: at level 0 the root table
reads and writes in 1 cycle and the run pool reads in 3 and writes in 2,
and at level 1 the node pool reads in 3 and writes in 2 and the run pool
reads and writes in 1. The level stages are then 6 and 5 cycles long. In
the cuckoo proof (``gr_cuckoo``) it gives the ACL bucket tables a write
latency of 2 and a read latency of 3 in the lane copies (see "Cuckoo
moves").

Each proof has a harness in ``formal/`` that drives the design from free
inputs, states its assumptions with ``assume`` and checks with immediate
assertions. The same properties are written as concurrent assertions in
checkers that the Verilator testbenches can bind, so that every run of the
tests checks them too.

Running the proofs
------------------

Run every proof from the repository root with ``make formal``. The target
runs each task of each ``.sby`` file below into ``build/formal/`` and fails
unless every task ends in PASS. A task that ends undecided or runs past
its time limit fails as well. The limit is 3,600 s (``FORMAL_TIMEOUT`` in
the Makefile), set for a ``make ci`` run on two cores. To run one task, give its file and task name, for
example::

   make formal-gr_order.lane0

This runs ``sby -f -d build/formal/gr_order.lane0 formal/gr_order.sby
lane0`` under the same limit.

=================  =====================  ====================================  =============================  =================  ======================
File               Task                   Checks                                Engine and depth               Result             Time in ``make ci``
=================  =====================  ====================================  =============================  =================  ======================
gr_order.sby       lane0                  Order, loss, duplication, latency     smtbmc yices, k-induction 6    PASS, unbounded    16 s
gr_order.sby       lane1                  As lane0, on lane 1                   smtbmc yices, k-induction 6    PASS, unbounded    14 s
gr_order.sby       cover                  Watched key returns through the RAM   smtbmc yices, cover 32         PASS               2 s
gr_credit.sby      lane0                  Queue bounds and credit balance       smtbmc yices, k-induction 6    PASS, unbounded    1 s
gr_credit.sby      lane1                  As lane0, on lane 1                   smtbmc yices, k-induction 6    PASS, unbounded    1 s
gr_credit.sby      ready                  Key ready only with intake room       smtbmc yices, k-induction 6    PASS, unbounded    1 s
gr_epoch.sby       (none)                 Epoch counters match the tags         smtbmc yices, k-induction 6    PASS, unbounded    12 s
gr_alloc.sby       prove                  Publish rule and block ownership      smtbmc bitwuzla, BMC 34        PASS, 34 cycles    316 s
gr_alloc.sby       cover                  Block reclaimed and handed out again  smtbmc yices, cover 40         PASS               32 s
gr_alloc_node.sby  prove                  Free list grants, counts and waits    smtbmc bitwuzla, BMC 36        PASS, 36 cycles    105 s
gr_alloc_node.sby  cover                  Node granted back through the RAM     smtbmc yices, cover 40         PASS               9 s
gr_overlap.sby     prove                  Old or new longest match              smtbmc yices, BMC 32           PASS, 32 cycles    21 s
gr_overlap.sby     cover                  Both answers seen across the write    smtbmc yices, cover 32         PASS               28 s
gr_cuckoo.sby      prove                  Rules stay reachable, from reset      smtbmc yices, BMC 20           PASS, 20 cycles    36 s
gr_cuckoo.sby      moves                  As prove, through a cuckoo insert     smtbmc yices, BMC 160          PASS, 160 cycles   48 s
gr_cuckoo.sby      cover                  Committed rule moved                  smtbmc yices, cover 150        PASS               125 s
gr_walk_addr.sby   level0                 Level stage tokens at level 0         smtbmc yices, k-induction 8    PASS, unbounded    2 s
gr_walk_addr.sby   level1                 As level0, at level 1                 smtbmc yices, k-induction 8    PASS, unbounded    1 s
gr_walk_addr.sby   cover                  Head, tail and sparse reads           smtbmc yices, cover 12         PASS               1 s
gr_ram_tree.sby    one_copy               Tree reads against a flat array       smtbmc yices, k-induction 10   PASS, unbounded    4 s
gr_ram_tree.sby    per_cluster            As one_copy, one copy per cluster     smtbmc yices, k-induction 10   PASS, unbounded    4 s
gr_ram_tree.sby    one_copy_late          As one_copy, write 4 and read 6       smtbmc yices, k-induction 10   PASS, unbounded    10 s
gr_ram_tree.sby    per_cluster_late       As per_cluster, write 4 and read 6    smtbmc yices, k-induction 10   PASS, unbounded    8 s
gr_ram_tree.sby    cover                  Checked reads in both clusters        smtbmc yices, cover 16         PASS               1 s
gr_ram_tree.sby    pack_one_copy          As one_copy, on gr_ram_1r1w_pack      smtbmc yices, k-induction 10   PASS, unbounded    4 s
gr_ram_tree.sby    pack_per_cluster       As per_cluster, on gr_ram_1r1w_pack   smtbmc yices, k-induction 10   PASS, unbounded    4 s
gr_ram_tree.sby    pack_one_copy_late     As one_copy_late, packed              smtbmc yices, k-induction 10   PASS, unbounded    4 s
gr_ram_tree.sby    pack_per_cluster_late  As per_cluster_late, packed           smtbmc yices, k-induction 10   PASS, unbounded    4 s
gr_ram_tree.sby    pack_cover             As cover, with a one-bank write       smtbmc yices, cover 16         PASS               2 s
gr_ram_tree.sby    sp                     As one_copy, on gr_ram_sp             smtbmc yices, k-induction 10   PASS, unbounded    2 s
gr_ram_tree.sby    sp_late                As sp, write 4 and read 6             smtbmc yices, k-induction 10   PASS, unbounded    4 s
gr_ram_tree.sby    sp_cover               As cover, on gr_ram_sp                smtbmc yices, cover 16         PASS               1 s
=================  =====================  ====================================  =============================  =================  ======================

The run times are those of the formal steps of one clean-clone run of
``make ci`` (``bash .ci/run``) on the current sources, on 8 cores, where
each step shared the machine with the other steps of ``make ci``. Each time
is the wall time of one step in whole seconds, from reading the sources to
the result. The two allocator cover tasks were timed with ``make
formal-<file>.<task>`` alone, on a machine shared with other builds, after
they moved from bitwuzla to yices. The tasks of ``gr_ram_tree`` were not part of
that run. They were timed the same way, alone, with ``make
formal-gr_ram_tree.<task>``. With bitwuzla the allocator cover task
reached its first cover statement after 13 s and then spent about seven
minutes reading back the values of its trace. Every task of ``gr_order``,
``gr_credit``, ``gr_epoch``, ``gr_overlap`` and ``gr_walk_addr`` also passes without ``GR_FORMAL_LAT``,
as shown by running sby by hand on copies of their ``.sby`` files with the
define removed. These runs are not part of ``make formal``. A k-induction
proof holds for every reachable state. A BMC result holds only for the
stated number of cycles after reset. A cover task passes when every cover
statement is reached, which shows that the assumptions of its proof still
leave the interesting cases open.

Lookup order
------------

The harness ``gr_order_harness`` contains the key intake, both walk stages
of both lanes, the pools of both levels, the resolve stages and the result
queues (``gr_lookup_path``). One accepted key is picked freely and its
priority bit 0 is remembered, because the route build returns the key
priority as the traffic class. The harness counts the results owed on the
lane and the results ahead of the watched key. The proof shows that:

* ``res_tvalid`` is never high while no result is owed;
* the result that the watched key's turn brings has its traffic class;
* a key that finds the lane empty returns exactly ``LATENCY`` cycles after
  it is accepted, and no result is presented before that.

Because every key can be the watched one and the other keys carry free
data, no key is lost, duplicated or reordered. The k-induction is
strengthened with the bookkeeping of the path: the tokens between intake
and queue equal the valid stage bits, the credits plus the tokens in flight
plus the queue occupancy equal 128, the RAM pointers agree with the RAM
count, and the watched key sits at the position that its count gives (head
slot, pending RAM read, RAM word, stage or skid buffer).

The harness assumes a key source that holds ``tvalid`` and the key until
``tready``, and a reset in the first cycle. The result sink, the second
key lane, the pool write ports, the next-hop command port, the hash
settings and the initialization flag are free in every cycle, so the proof
covers any table contents and any result backpressure. Resets after the
first cycle are free as well.

The proof leaves out the table contents of the result. That a key which
waits behind a stalled sink eventually returns is a liveness property and
is not proved. It follows from the invariants above and from the fact that
the stages never stall, but no engine checked it.

Credits and queue
-----------------

The harness ``gr_credit_harness`` uses the same path and the same
assumptions. It proves for each lane that the queue occupancy never
exceeds 128, that the RAM is never written while it holds 128 entries,
that the two head slots and a pending read never exceed two entries, and
that credits, tokens in flight and queue entries always add up to 128.

The task ``ready`` checks that ``key_tready`` is high only while the
two-entry intake buffer has room. With the credit balance above, a lane
therefore holds at most 130 keys beyond the results it has returned, as the
interface specification states.

Epoch counters
--------------

The harness ``gr_epoch_harness`` adds the epoch counters of the allocator
(``gr_alloc_epoch``) to the lookup path, with the real admit and release
signals of both lanes and a free epoch advance. For a freely chosen epoch
it proves that the in-flight count equals the number of stage tokens of
that epoch up to the next-hop read, so the counter never underflows and
never passes 255.

Reclamation
-----------

The harness ``gr_alloc_harness`` drives ``gr_alloc`` alone. A model of the
lookup pipeline, three stages deep on each lane, tags every admitted lookup
with the current epoch and releases it at its end. The rebuilder side is
free within these rules:

* a node or run request is held with its level and order until its
  acknowledge, and only one is open at a time;
* a publish request is held until its grant and an abort until its done,
  and neither is open together with a request;
* a retired block is one that an earlier acknowledge handed out and that a
  publish or a new command made part of the tree;
* no request is made while the shadow table below is full.

A shadow table of four slots records each block handed out, with its state
(pending, live, retired or in limbo), its epoch tag and the number of
cycles until every lookup admitted up to its publish has made its last
read. The proof checks that:

* a publish is granted only while no lookup of the next epoch is in flight
  and no block in limbo carries the next epoch's tag;
* no block is handed out that overlaps a block in the table;
* no live or retired block is returned to the free structures;
* no block leaves limbo before the lookups that could hold it have left;
* a node request of level 1 never waits for its free list.

This is a bounded proof of 34 cycles after reset. The cover task shows a
block that is allocated, retired, published, reclaimed and handed out
again within 20 cycles, so the bound spans at least one full reuse. The
proof leaves out lookups that stay longer than three cycles, more than four
blocks at once, and the ordering of the rebuilder's writes into the pools.

Node free list
--------------

The harness ``gr_alloc_node_harness`` drives one ``gr_alloc_node`` of eight
nodes with a delete reserve of one, at a write latency of 2 and a read
latency of 3, so that its stack RAM and its two head registers are both in
use. The requests follow ``gr_alloc``: a request is held until it is taken,
the next one comes at least four cycles after a take, and only a node that
was granted is returned. A shadow bit per node records whether it is taken.
The proof checks that:

* every granted node was free;
* a request is granted exactly when more nodes than the reserve are free,
  or when it may take the reserve and a node is free;
* ``used`` equals the nodes granted and not returned;
* a request is never held waiting for a refill;
* a returned node is accepted whenever no request is open.

This is a bounded proof of 36 cycles after reset. The cover task shows the
stack three deep within 23 cycles, a node that came back through the stack
being granted, and a refused request.

Level stage addresses
---------------------

The harness ``gr_walk_addr_harness`` drives one level stage (``gr_walk``)
alone, at level 0 in the task ``level0`` and at level 1 in ``level1``. The
harness holds the node table, with the root extensions at level 0, and the
run pool. Their contents are free in the first cycle and held from then
on. Every read returns its word after the read latency of its pool, as the
RAM wrappers do, and the read data is free in every cycle in which no read
is due. The tokens are free in every cycle, so they arrive back
to back, and each is shown on the ahead signals one cycle before it
arrives, as a previous stage shows it. Resets after the first cycle are
free as well.

The harness computes every outgoing token from the incoming token and the
tables. The reference follows the trie format and the field positions of
the package, and it shares no code with the stage:

* a dense node gives run index i, one less than the number of bitmap bits
  set at or below the key slice, and run i is read at ``head + i`` when
  i < 2 ** order and at ``tail + i - 2 ** order`` otherwise;
* a sparse node gives the inline run with the highest start at or below
  the key slice, up to its last run;
* level 0 reads the node and the extension of {family, VRF}, copies the
  VRF default into the token and ends the lookup on an empty leaf when the
  node is not valid;
* a child found at the family's last level ends the lookup on an empty
  leaf;
* at level 1 a token that is done passes unchanged, and a token of a
  family that has no level 1 (IPv4) ends on an empty leaf.

The proof shows that the stage presents a token exactly ``level_cycles``
cycles after each input token (6 at level 0 and 5 at level 1 with the
latencies of ``GR_FORMAL_LAT``) and that every field of it equals the
reference. Node words are kept to the defined encoding, which means that
every dense word has bitmap bit 0 set and an order of at most
``MAX_ORDER`` (2 at this size). The bases are free and need not be aligned to their blocks. Level 0
receives tokens with ``done`` clear, as the intake sends them. The harness
also checks the package function ``dense_run_addr``, which the rebuilder
uses, against its own address for every dense lookup.

The cover task reaches a head read, a tail read, a read from a one-word
tail block, a sparse node, a child at the last level and a tail read
directly behind a head read, all by step 9.

A copy of the stage with one of the faults below fails both proof tasks.
The faults were applied by hand to copies, because the mutant runner runs
only simulation steps, so they are not rows of the mutation table.

=================================================  =========================
Fault                                              Result
=================================================  =========================
Tail base used in place of the head base           FAIL, ``token_run``
Tail chosen one run early (``>=`` for ``>``)        FAIL, ``token_run``
Order ignored (head size taken as 4)               FAIL, ``token_run``
Order ignored (head size taken as 1)               FAIL, ``token_run``
=================================================  =========================

A copy of the stage that presents the level-1 node read with the token
instead of one cycle ahead of it fails ``level1`` on ``token_run`` and
``token_whole``, with the latencies of ``GR_FORMAL_LAT``.

Lookup during a publish
-----------------------

The harness ``gr_overlap_harness`` installs one IPv6 table in VRF 0 after
the root sweep. It holds the VRF default to next hop 1, and 1100/4 to next
hop 3 and 110/3 to next hop 0 below root entry 11. The update adds or
deletes 1/1 to next hop 2, which takes three writes:

* the root word is published once, sparse without 1/1 and dense with it
  (three runs, a head block of two words and a tail block of one word);
* the leaf of 1/1 in the dense root's head block (run address 1 of level
  0) is rewritten in place by one run write, and is an empty leaf without
  1/1;
* the level-1 node below entry 11 is dense, with three runs in a head
  block of two words and a tail block of one word (run address 3, bank 1),
  and the leaf pushed down from 1/1 is its run 2, the only word of the
  tail, which one run write rewrites in place.

The writes come in any order at freely chosen cycles. The watched key's
result must equal the longest match before or after the update, and a key
accepted in or after the cycle of the last write must see the new table.
A level-0 run read presented in the cycle after the root run write must
return the new word (``window_new_word``). With the level-0 run pool at a
write latency of 2 (``GR_FORMAL_LAT``), that write lands after the read is
presented and before the read samples its tile. The comparison covers the status, the default flag, the length and
the next-hop index. Keys are offered on lane 0 only, every result is
taken at once and there is no reset after the first cycle, because order,
backpressure and reset are covered above.

This is a bounded proof of 32 cycles, which lets keys accepted in the
first eight cycles after the table is installed return. The cover task
shows a key that was in flight across the writes returning the old answer
and another returning the new one, a key below entry 11 that sees the new
tail word before the publish, one that returns the old tail word after
the rewrite, and a level-0 run read in the cycle after the root run write
(``rewrite_in_read_window``). The proof leaves out ECMP routes, the next-hop data and
updates that write more than one node word and one run word.

Cuckoo moves
------------

The harness ``gr_cuckoo_harness`` drives the rule engine ``gr_aclupd``
together with the classifier's stash bank (``gr_acl_stash_bank``, one
``gr_acl_stash`` per table and the merge of their read data), which the
engine writes and reads as in the classifier. At the small parameter set it has 2 tables, 2 buckets per way, 2
slots per bucket, a stash of 2 entries, paths of at most 4 moves, 4 staged
changes and 3-bit rule identifiers. The harness starts in reset and never
resets again. The command input is free within these rules:

* only the five ACL opcodes are sent, and a command is held until it is
  taken;
* the fields that neither the hash nor the tuple check reads are 0, and so
  are the ports and every protocol bit but bit 0;
* ``cpl_ready`` is free.

The proof is compiled with ``GR_FORMAL_LAT``, which gives the bucket
tables a write latency of 2, with a read latency of 3 in the lane copies
and of 2 in the control copy, which has no read tree register, while the
rule directory keeps 1 and 1. The rule engine therefore waits two cycles
for each control-copy read, and a write lands in the tiles one cycle after
it is presented.

The harness follows the lane copies as the lanes see them. It keeps the
identifier, state and generation of every bucket slot from the bucket
writes (``wr_all`` included), applied ``ACL_WR_LAT`` cycles after they are
presented, when they land in the tiles. It reads the stash entries from
the ``gr_acl_stash`` of each table, where stash writes land with the same latency, and the
generation from ``tbl.committed_gen`` in the cycle in which a lookup would
sample the tiles, and forms the set of identifiers
that a lookup finds (visible) and the set that any slot holds (held). The
slots hold arbitrary values until the initialization sweep writes them.
In every cycle in which ``acl_init_done`` is high and was high in the
cycle before, that is from the second cycle in which it is high, the proof
checks that:

* ``rule_stays_visible``: an identifier that is visible in one cycle is
  visible in the next;
* ``moved_rule_stays_held``: an identifier that a slot holds in one cycle
  is held by some slot in the next, so a move writes the new place before
  it overwrites the old one.

Neither check applies to the identifier of a delete, to the staged deletes
during a commit or to the staged inserts during a discard. Each of these
exemptions lasts from the command's dispatch to the dispatch of the next
command, which covers the rewrite of the staged slots after a commit or
discard.

A bound that starts from reset with free commands cannot reach a cuckoo
move. Both buckets of a rule must be full first, which takes six inserts
and a commit, and the solver slows down sharply after about 20 free
cycles. The tasks ``moves`` and ``cover`` therefore open with a fixed
sequence that is run without backpressure. It sets the tuple of table 0
to IPv4 with a 2-bit source prefix, under which VRF 0 with source 0 hashes
to bucket 0 of both ways and source 1 to bucket 1 of way 0 and bucket 0 of
way 1. It then inserts four rules, commits them, stages two more, which
fills the six slots that these keys can use, and inserts a seventh rule.
That insert moves rules along a path that ends in the stash. With one
cycle of read latency the opening was taken by step 77 and the seventh
insert wrote from step 113. The longer reads of ``GR_FORMAL_LAT`` move both
later, so the bounds are 160 and 150. After the
opening the identifier, the VRF and the source bits of each command are
free. These two tasks also start every register and memory at 0, because
arbitrary power-up contents make the opening too slow to solve. The task
``prove`` and the unit testbench check the initialization sweep from
arbitrary contents.

=======  ===================================  =====  =======================================
Task     Start                                Depth  What the bound contains
=======  ===================================  =====  =======================================
prove    Reset, free commands                 20     The sweep, the first insert and the
                                                     start of the next command
moves    Reset, fixed opening, free commands  160    The opening with its moves, and the
                                                     free commands that follow it
cover    As moves                             150    A committed rule leaves a bucket slot
                                                     while another slot holds it (step
                                                     132), and a control-copy read meets
                                                     a write that lands before its tile
                                                     sample (step 53)
=======  ===================================  =====  =======================================

You can follow the moves in the trace that the cover task writes for
``live_rule_moved`` (``engine_0/trace3.vcd`` in its folder).

The proof leaves out resets after the first cycle, which the unit
testbench covers, the contents of the rules apart from their identifiers,
and paths longer than the bound allows. Every move in the bound belongs
to the seventh insert of the opening, so the bound checks the write order
of that one path, for every command that follows within it. That the
engine eventually completes every command is not proved.

RAM tile trees
--------------

The harness ``gr_ram_tree_harness`` drives one RAM wrapper in its tile
build, as ``make test-ram_tree`` compiles it: with ``GR_ASAP7_MACROS``, the
tile models ``fakeregfile_128x64`` and ``fakeram7_2048x39`` of the unit
testbenches at their full depth, one tile per group and two groups per
cluster (``GR_RAM_GROUP_TILES=1`` and ``GR_RAM_CLUSTER_GROUPS=2``). Each
wrapper has one tile column, four tile rows, four groups and two clusters:

* ``gr_ram_1r1w``, 512 words of 16 bits;
* ``gr_ram_1r1w_pack``, 512 words of two 9-bit banks, written with a
  free bank mask;
* ``gr_ram_sp``, 8,192 words of 8 bits.

The proof does not use ``GR_FORMAL_CFG``, and the harness refuses to
elaborate any other shape. The tasks differ in the wrapper, the read copies
and the latencies:

=======================================  ===========  =============  ============
Task                                     Read copies  Write latency  Read latency
=======================================  ===========  =============  ============
one_copy, pack_one_copy                  1            3              3
per_cluster, pack_per_cluster            2            3              2
one_copy_late, pack_one_copy_late        1            4              6
per_cluster_late, pack_per_cluster_late  2            4              6
sp                                       1            3              3
sp_late                                  1            4              6
=======================================  ===========  =============  ============

The tasks without ``late`` use the latencies that ``gr_ram_pkg`` gives the
shape (``ram_1r1w_lat`` and ``ram_1r1w_rd_lat``, their ``pack`` forms and
``ram_sp_lat``). The late tasks add one cycle to the write and give the
read two more cycles than the write. The two copies of a read always carry
the same request, as the wrappers require. The single-port wrapper gets a
read or a write in a cycle, never both.

The reference is a flat array of the same latencies, followed at one
address. The address is picked freely in the first cycle and held, and the
harness keeps the last word written there. A write presented in cycle t
updates the array at the end of cycle t + ``WR_LAT`` - 1. A read presented
in cycle t samples the array at the end of cycle t + min(``RD_LAT``,
``WR_LAT``) - 1, before the write of that edge, and its data is on
``rdata`` from cycle t + ``RD_LAT`` until the data of the next read is due.
The proof checks that:

* ``read_data``: a read of the watched address returns the word that the
  flat array holds there, once a write to it has landed;
* ``held_data``: that word stays on ``rdata`` until the data of the next
  read, of any address, is due.

Both are checked for each bank of the packed wrapper on its own, once a
write of that bank has landed.

Writes, reads, addresses and data are free in every cycle, so reads and
writes of both clusters come back to back. The harness starts in reset,
with no request in the reset cycle, and never resets again.

The k-induction also asserts ``tile_holds_word``: the tile word at the
watched address equals the reference word once a write has landed. The
tile contents outlast any number of steps, so the induction cannot succeed
without it. The harness reaches the tiles through the names of the
wrapper's generate blocks and instances
(for example
``u_ram.g_tree.g_cluster[c].g_group[g].u_group.g_row[0].g_col[0].u_tile``),
and it takes the banks of a packed word side by side from bit 0 of the
tile,
so a change of these names stops the proof from elaborating, and the paths
must be updated with it.

The three cover tasks, at the natural latencies with one read copy, reach
a checked read in each cluster (step 5), a read of the watched word
directly behind a write of new data to it and directly behind a read of
the other cluster (step 4), and a held word across a write of other data to
its address (step 6). On the two-port wrappers a read also samples the
watched word at the edge where a write of other data lands (step 4), and
``pack_cover`` reaches a write of one bank beside a known word (step 4).
The single-port wrapper cannot reach a read in the edge of a write,
because it takes one request a cycle.

A copy of a wrapper with one of the faults below gives the results shown. The faults were applied by hand to copies of the wrapper and run
with copies of the ``.sby`` file. The tasks fail first on
``tile_holds_word`` where a write is lost. With that assertion removed from
a copy of the harness, a bounded check of 12 cycles of the same four tasks
fails on the port assertions named in brackets.

.. list-table::
   :header-rows: 1

   * - Fault
     - one_copy, one_copy_late
     - per_cluster, per_cluster_late
   * - Cluster write register loads on the writes of the other cluster
       (cluster enable inverted)
     - FAIL, ``tile_holds_word`` (``read_data``)
     - FAIL, ``tile_holds_word`` (``read_data``)
   * - Writes sent to the other cluster (wrong cluster select)
     - FAIL, ``tile_holds_word`` (``read_data``)
     - FAIL, ``tile_holds_word`` (``read_data``)
   * - Single-copy reads sent to the other cluster (wrong cluster select)
     - FAIL, ``read_data``
     - PASS, the path is not built
   * - Group read flags set by a read of either cluster, so that the other
       cluster reads at its stale address (stale cluster request)
     - FAIL, ``read_data``
     - PASS, the path is not built
   * - Read enable of each copy held high
     - PASS, the path is not built
     - FAIL, ``held_data``

The same faults in ``gr_ram_1r1w_pack`` give the same results in the four
``pack`` tasks. In ``gr_ram_sp`` both ``sp`` and ``sp_late`` fail on
``tile_holds_word`` (``read_data``) with the cluster address register
loaded on the accesses of the other cluster or with the accesses sent to
the other cluster, and on ``read_data`` with the group read flags set by a
read of either cluster. The bounded check of the unchanged ``gr_ram_sp``
without ``tile_holds_word`` ran out of its 600 s limit in the task ``sp``
and passed in ``sp_late``, so the port assertions alone are not shown to
hold there.

A wrong choice among the read copies cannot be seen, because every copy
carries the same request. The proof leaves out the flop build, resets
after the first cycle and wrappers of more than one tile column or with a
short last group. The random unit test (``make test-ram_tree``) covers
these.

What is not proved
------------------

No proof contains the rebuilder (``gr_build``), the command path or the
whole ``gr_fib``, so the publish that a real route command makes, the hold
after a VRF default write and the completion rule are checked on the RTL
by simulation only. The reclamation proof uses a model of the pipeline
instead of the real one, and the epoch proof ties the real pipeline to the
counters. The cuckoo proof contains the rule engine alone, so no proof
covers the ACL lanes of ``gr_acl``, the counters or progress of a key that
waits behind a stalled result port.

The publish and the default-write hold are also checked at the protocol
level by the two Murphi models of ``make model``, which needs rumur and is
not part of ``make ci``. The models and their results are described in
doc/update_protocol.rst. The message model (``model/update_protocol.m``)
checks that exactly one block is live, that a lookup never reads a block
that is free or being built and reads the data it saw when it took the
pointer, that the in-flight counts match the lookups, and that every
command ends and limbo drains. The pipeline model
(``model/lookup_pipeline.m``) checks, cycle by cycle, that every lookup
returns an answer that held in some cycle of its flight while a publish
waits 6 cycles after a default write (``DEFAULT_HOLD``). The target also
runs four faulty copies, which must each report an error: a publish write
after the grant, no limbo tag check, and a hold of 0 and of 2 cycles.
``make model`` passes on the current sources, with no error in either
model and one or more in each faulty copy.

Simulation checkers
-------------------

The file ``formal/gr_lookup_sva.sv`` holds ``gr_lookup_sva`` and a bind
into ``gr_fib``. It checks the order, latency, queue and credit properties
on both lanes, keeping the priority of every key in flight rather than one
watched key. The file ``formal/gr_epoch_sva.sv`` binds ``gr_epoch_sva``
into ``gr_alloc_epoch`` to check the epoch counters, and
``formal/gr_alloc_sva.sv`` binds ``gr_alloc_sva`` into ``gr_alloc``, which
follows every block that is handed out in an associative array. Its checks
report one cycle after the event. Compile the three files after the RTL
with ``--assert``. No checker restates the overlap proof, because its
table is particular to the harness. The top-level testbench compares every
result with its reference model instead.

The traffic class check (``watched_in_turn``) skips every result with a
rule hit, because a Remark rule replaces the class, so it is checked in
the route-ACL build as well as in the route build. Both top-level
testbenches compile it.

The file ``formal/gr_cuckoo_sva.sv`` binds ``gr_cuckoo_sva`` into
``gr_aclupd`` and states the two cuckoo properties as concurrent
assertions at the full size. It keeps a count of the visible and holding
slots of every identifier, and follows the stash from the engine's stash
writes, applied with the bucket write latency. The rule engine's unit
testbench (``make test-aclupd``) compiles it, so every move made there is
checked.

Findings
--------

``key_tready`` is high without a free queue slot
   Hold ``res0_tready`` low from reset and offer a key on lane 0 in every
   cycle. At step 130 of the trace one credit is left and a key waits in
   the intake buffer to take it, yet ``key0_tready`` is high, so two more
   keys are accepted without a queue slot. No key is lost, because the
   extra keys wait in the intake buffer for credits. The specification
   first said that ``key_tready`` is high only while a queue slot is
   reserved for the key. It now describes the two-entry intake buffer, and
   the property checks that buffer instead.
