Grenoble-FIB top-level test plan
================================

The top-level testbench drives the route build of ``gr_fib`` (``ACL_EN =
0``) through its ports only and checks every result, completion and
register read against a transaction-level reference model. The model and
the tests are written from the interface specification. Nothing in the
testbench reads the design's package or its internal state, except the
backdoor that loads a generated table image into the table RAMs.

Every test runs from one binary and is picked with ``+test=<name>``. A run
prints its progress and ends with the line ``N passed, M failed``, where N
and M count single checks (one result, one completion, one register read,
one port rule). The exit status is 1 when any check fails, when nothing was
checked, or when the watchdog fires.

Testbench
---------

The testbench top (``gr_fib_tb``) holds the instance ``dut``, a 10 ns
clock, the reset and the plusargs below.

======================  ==========================================================
Plusarg                 Meaning
======================  ==========================================================
``+test=<name>``        Test to run (default ``registers``)
``+seed=<n>``           Seed of every random stream (default 1)
``+watchdog=<n>``       Cycles without a transfer on any port before the run fails
                        (default 200,000)
``+routes=<file>``      Route list for the lookup test, loaded into the model
``+image=<file>``       Table image for the lookup test, loaded by the backdoor
``+groups=<file>``      ECMP members for the lookup test, added by command
``+keys=<n>``           Key count of the lookup and perf tests
``+edges=<n>``          Routes whose edges get directed keys in the lookup test
``+commands=<n>``       Command count of the random test
``+load=<n>``           Routes loaded by command before the perf churn
``+churn=<n>``          Churn commands in the perf test without a trace file
``+table=<file>``       Route list that the perf test installs by command
``+churn_file=<file>``  Churn trace that the perf test sends after the table
``+routes_count=<n>``   Routes added by the fill test
``+trace``              Print every command and completion as the model sees it
``+print_limit=<n>``    Failures printed in full (default 40)
``+finish``             End a passing run with ``$finish`` (needed for coverage)
``+max_latency=<n>``    At the end, check one fixed latency of at most n cycles per
                        lane and family, with results on both lanes
``+both_families``      With ``+max_latency``, also require results of both
                        families on each lane
======================  ==========================================================

Run every binary with ``+verilator+rand+reset+2`` so that the design starts
from random state.

Bus-functional models
~~~~~~~~~~~~~~~~~~~~~

Drivers change their outputs on the falling clock edge. Monitors sample on
the rising edge, in the same way as the design, and feed the model in port
order. Each model has its own seeded generator, so a seed gives the same
stimulus whatever the thread order.

==================  ==========================================================
Model               Behaviour
==================  ==========================================================
Key source          One per lane. Valid rate in percent, or bursts with idle
                    gaps of random length. Holds valid and data until ready
Result sink         One per lane. Ready rate in percent, random long stalls
                    (chance per mille and maximum length), and a pause switch
Command source      Beats with TLAST, builders for every opcode, and raw
                    commands of any beat count for framing errors
Completion sink     As the result sink
Register master     AXI4-Lite reads and writes with strobes and random
                    channel delays. The test checks each response
Watchdog            Fails the run when no port transfers for the set number
                    of cycles
==================  ==========================================================

Reference model
~~~~~~~~~~~~~~~

The model keeps the installed prefix list per VRF and family in a hash
keyed by VRF, family, length and masked prefix. A lookup probes the
populated lengths from the longest down, so it is plain longest-prefix match
and shares nothing with the trie. It also keeps the next-hop data, the 128
buckets and the member count of every group, the registers that software
can predict, and the commands in flight.

A delete reports no change when its route is absent, and also when longer
routes cover every address of it, because its length then marks no trie
entry. The model finds such a hidden route by splitting the prefix until
every half is covered by an installed longer route or is found empty.

The model decodes commands from the beats seen at the port. It predicts the
completion of each command (opcode, frame and field checks in that order,
the no-change flag, the ECMP member rules) and applies the change to its
newest state when the last beat is accepted. The ECMP member add, remove
and replace rules are coded as the specification states them, from the
bucket counts.

Every change is kept with its old value until no lookup in flight can
still see it. For a result, every change whose completion had not left the
port when the key was accepted is uncertain. Route changes of the key's VRF
and family are undone newest first, giving one candidate match per prefix of
the changes, and the result must equal one of them. For ECMP and next-hop
data, the old and the new value of each entry are both accepted, except
that a result which returns a route as it was before a completed change
must carry data and buckets written before that completion. A change is
certain for a key accepted in or after the cycle in which its completion left
the port. A key may use the old or the new value of HASH_SEED and
HASH_ROTATE when it is taken between the cycle in which the write's address
and data have both been taken and the write response, and so may the two
youngest keys of each lane at the start of that window, which can still wait
in the intake buffer. A pool-full error cannot be predicted. Where a test
allows capacity errors, the model withdraws the change when the completion
arrives, and otherwise the error fails the run. Code 4 (Too large) is
reserved and never returned, so it fails the run in every test.

Completions are matched by tag, which the tests keep unique. Route
commands must complete in order among themselves, and so must next-hop and
ECMP commands. A barrier must complete after every earlier command and
before every later one. Completions of bad opcode, bad frame and
unsupported commands may come in any order otherwise.

The tests also keep a second copy of the model (the plan) that is updated
as commands are queued, not as they are sent. The plan supplies the
covering target and length of each delete, and the model checks that the
covering route given matches its own table.

Port checker
~~~~~~~~~~~~

``gr_fib_chk`` is bound to every ``gr_fib`` and checks the following.

* Every stream and AXI4-Lite channel holds valid and its payload until
  ready.
* No port transfers while ``rst`` is high.
* No key or command transfer and no result or completion valid in the first
  1,000 cycles after reset, and none before a STATUS read that still shows
  initialization running.
* A result is valid exactly 86 cycles after its key when the lane's earlier
  results have all left, never earlier, and never without a key in flight.
* At most 130 keys are in flight per lane, the 128 entries of the result
  queue and the two of the intake buffer.
* A key port's ``tready`` does not follow its ``tvalid``. The checker samples
  ``tready`` 2 ns after each rising and each falling edge. When the lane's
  ``tvalid`` changed on the falling edge and no other input moved (the lane's
  data may change where ``tvalid`` rises), the two samples must be equal.

Reset window
~~~~~~~~~~~~

Cycle 0 is the first rising edge at which ``rst`` is sampled low. The
reset passes ``RESET_STAGES`` register stages (4, from ``gr_pkg``) before it
reaches the units, so the units run from cycle 4. The testbench itself
checks at every rising edge while ``rst`` is high and in cycles 0 to 3 that
``key0_tready``, ``key1_tready``, ``cmd_tready``, ``res0_tvalid``,
``res1_tvalid``, ``cpl_tvalid``, ``awready``, ``wready``, ``arready``,
``bvalid`` and ``rvalid`` are all low, in every test and after every reset.
Only the first rising edge of a run is skipped, because the design starts
from random register values. The ``reset`` and ``acl_reset`` tests count
these checks and require exactly one per cycle of the reset plus four.

The ports open when initialization ends. ``cmd_tready`` must first be high
in cycle ``RESET_STAGES`` + 4,097 (4,101) and ``key0_tready`` and
``key1_tready`` in cycle ``RESET_STAGES`` + 4,098 (4,102), as the
specification gives them for the route build with the shipped pool sizes,
and one cycle later in the route-ACL build (4,102 and 4,103). The ``reset``,
``acl_reset``, ``init_time`` and ``reset_command`` tests check these
cycles after each of their resets. The ``reset`` test runs in both builds,
so both are checked.

Tests
-----

===============  ====================================================  ================================
Test             What it checks                                        Stimulus
===============  ====================================================  ================================
``smoke``        One route change at a time with keys sent only after  Directed
                 its completion: a /16, a /24 below it and their
                 deletes in both orders, an IPv6 /32, the VRF default
``fill``         A growing table in one VRF, every installed route     Random /16 to /24 and /32 to /48
                 probed after each batch of 50 adds                    routes on the fixed seed
``registers``    Reset values, identity, strobes, unmapped addresses   Directed
                 (0 and SLVERR), ERR_LOG, ERR_COUNT, IRQ_STATUS
                 write-one-to-clear, ``irq`` against IRQ_ENABLE,
                 lookup and completion counters
``lookup``       Longest match, defaults, ECMP and next-hop data on a  Generated medium table loaded by
                 loaded table. Keys at both ends of routes, random     the backdoor, its groups added
                 keys on both lanes at full rate, random and long      by command, random keys on the
                 result stalls, one lane stalled with its queue and    fixed seed
                 intake full (130 keys) while the other runs, bursty
                 sources. Latency per lane and family
``route``        Add and delete with covering routes, /0 add and       Directed, with keys streaming on
                 delete in a loaded VRF, root swaps, a result stall    both lanes at the prefixes under
                 held across 24 swaps, deletes that change nothing,    change and random backpressure
                 the node collapse of 10.1.0.0/17 and 10.1.128.0/17,
                 a /8 delete with about 190 longer routes below it,
                 next-hop reuse right after a delete, a lane paused
                 while routes change, a /0 add followed at once by a
                 /128 delete in a VRF without a default
``errors``       Every error code the route build can reach (1, 2, 3,  Directed, keys streaming at the
                 6, 10, 11, 12) with no effect on the tables, the      installed routes
                 order of the checks, ERR_LOG and ERR_COUNT, and the
                 stream back in step after discarded beats
``ecmp``         Member commands right after initialization, bucket    Directed. One key per bucket,
                 write to an empty and a non-empty group, member add,  found by the flow hash, so every
                 remove and replace with every bucket checked through  bucket is checked after every
                 lookups, HASH_SEED and HASH_ROTATE, next-hop and      change
                 bucket writes under lookups, lookups through empty
                 and never populated groups
``barrier``      Barrier ordering across the two engines, the command  Directed and random commands,
                 port stopping while completions are held, completion  completion sink paused and
                 backpressure                                          throttled
``reset``        A reset alone and one with keys, commands and         Four rounds: alone and in
                 results in flight, each of one cycle and of 2 to 8    traffic with a one-cycle reset,
                 cycles. A key on each lane, a next-hop write, a       then in traffic and alone with
                 HASH_SEED write and an ID read are offered in cycle   2 to 8 cycles. In traffic, reset
                 4. Both register channels must be taken in that       is sampled four cycles after a
                 cycle, and the keys and the command wait for          route add is taken, after 500 to
                 initialization. Tables and registers return to        3,500 cycles of keys
                 their initial state
``random``       Random route, next-hop, ECMP, barrier and malformed   Fixed seeds, backpressure on
                 commands with keys on both lanes                      every output
``perf``         Measured targets (see below)                          Generated small table installed
                                                                       by command, then its generated
                                                                       churn trace, or a random table
                                                                       and churn without the files
``churn_worst``  Route changes above hundreds of covered nodes, each   Generated small table installed
                 timed alone, then spread through the churn trace      by command, 384 IPv6 /48s and 256
                 with keys at two per clock (see below)                IPv4 /28s in VRF 100, then the
                                                                       small table's churn trace
``fanout``       28 IPv4 routes under 27 first bytes of one VRF,       Directed, a minimal failing
                 added one at a time, then every route probed          subset of the fill test (seed 1)
``dense``        Single route adds and deletes into a node of 256      Directed. An IPv4 /16 holding 256
                 runs, with every result checked, and the time of      /24s and an IPv6 /40 holding 256
                 each change (see below). The changes are /24 and      /48s, with alternating next hops,
                 /20 routes in the IPv4 node and /48 and /44 routes    keys streaming on both lanes and
                 in the IPv6 node, including a /20 and a /44 that the  random result backpressure
                 longer routes hide
``replay``       A command file in the churn trace format, sent one    Any trace, used to shrink
                 command at a time, then every route probed            failing cases
===============  ====================================================  ================================

Port rule tests
~~~~~~~~~~~~~~~

These tests check rules of the interface specification at the ports. Besides
the model, each test keeps its own record of the keys, results, commands and
register writes seen at the ports and checks the results against answers it
computes from its own routes and the flow hash rule.

=================  ===================================================  ================================
Test               What it checks                                       Stimulus
=================  ===================================================  ================================
``ecmp_race``      Member add to an empty group and remove of its last  Keys for the group on both lanes
                   member while lookups hit the group. Every result is  at two per clock, six changes,
                   the answer before or after the change it overlaps    four of them with one result
                   (a miss for the empty group), and keys taken in or   port paused from before the
                   after the completion cycle get only the new one.     command until 400 cycles after
                   Each add names a new next hop, so a stale bucket     its completion
                   shows. Both lanes take a key in every cycle around
                   an unstalled change
``hash_change``    HASH_SEED and HASH_ROTATE writes, some with partial  Keys on both lanes at two per
                   strobes, while keys flow. A group with a distinct    clock through one /8, eight
                   next hop in every bucket shows the bucket of each    writes at random gaps
                   result. Keys taken from two cycles before a write
                   until its response may use either value, all
                   others only the value in force
``ipv4_upper``     IPv4 keys with random upper bits in the              Directed addresses, then group
                   destination, the source or both. The match uses      keys whose bucket the upper bits
                   bits 31:0 only (/32, /24, group /8, default and a    move, with a nonzero seed and
                   miss), and the bucket comes from the hash of every   rotation
                   address bit as presented
``ready_valid``    Exercises the checker's rule on ``tready`` and       One lane at a time, result port
                   ``tvalid`` with the result queue full, and requires  paused, keys at 30 percent, one
                   at least 50 such checks with ``tready`` low per      or two results released every 7
                   lane                                                 to 26 cycles
``init_time``      Ports opening in the cycles of the reset window      Two resets in traffic at random
                   section, within 6,500, after the first reset and     points, with the result port of
                   after two resets raised while keys and commands      lane 1 throttled
                   are offered. A key on each lane and a
                   command are offered from the first cycle after
                   reset, and a STATUS read is offered in the cycle in
                   which the first reset's initialization ended. The
                   keys must be taken in that cycle and the read must
                   show initialization done
``unsupported``    Every ACL and counter opcode, with its own beat      Directed, keys streaming at the
                   count and with others, completes as unsupported in   installed routes
                   the route build. ERR_LOG, ERR_COUNT, IRQ_STATUS and
                   COMMANDS follow the errors, every other register
                   reads as before, lookups are unchanged, and route
                   and member commands sent after them complete
``field_limits``   Commands at the ends of their fields: next hops 0    Directed, one key at a time,
                   and 65535, groups 0 and 4095, bucket 127, VRFs 0,    then one key for every bucket of
                   1022 and 1023, IPv4 /32, /1 and /0, IPv6 /128, /1    groups 0 and 4095
                   and /0. Beat 0 and the next-hop data beat carry
                   ones in every reserved bit, prefixes carry ones
                   beyond their length, and deletes with a covering
                   length of 0 carry a group of 4,096 or more as
                   covering target. All of them succeed. Each answer
                   is compared field by field with the result that the
                   test derives from its own routes, which also checks
                   that VRFs and families are kept apart
``reset_values``   Every register value that the specification gives    Two rounds of register writes,
                   after initialization (ID, VERSION, BUILD, SIZES,     an error, routes and groups in
                   STATUS 0x6F, zero counters and logs, ACL_STATE and   VRFs 0 and 1023, then a reset at
                   ACL_TUPLE 0, RESERVE full), with NODE_USED,          a random point with keys and a
                   RUN_USED and EPOCH as after the first                route command in flight
                   initialization and ``irq`` low, at the start and
                   after each reset. After a reset every route misses,
                   member remove and replace fail with Not member, and
                   the first bucket write fills all 128 buckets
``held_beats``     A completion leaves only after the last beat of its  Directed, keys streaming on both
                   command, also when beat 0 already fails. Bad         lanes at the routes under change
                   opcode, bad field, bad frame, unsupported and valid
                   commands are each sent with 200 to 600 cycles
                   between beats. Every command gets one completion,
                   and lookups during a held next-hop write and route
                   change are checked by the model
``group_limits``   Group 4095 grown to 128 members one add at a time    Directed, one key for every
                   and emptied by removes in a scattered order. After   bucket after each command
                   each command every bucket is read through lookups.
                   An add to n members gives the new member exactly
                   floor(128 / (n + 1)) buckets and leaves every old
                   member with that number or one more, and a remove
                   or replace changes only the buckets of its member.
                   Group full, Member exists, Not member, an add of a
                   member already present, bucket writes that retire a
                   member and a remove after the member order changed
``reset_command``  Reset inside an IPv6 route add (two beats), raised   Six rounds in VRF 12, a /48 or a
                   in the cycle after beat 0 is taken, at a random      /128 cut, two rounds per point,
                   cycle of a gap in which beat 1 is held back, or in   resets of 1 to 6 cycles, keys
                   the cycle in which beat 1 is offered. The cut        streaming on both lanes and the
                   command never completes. ``cmd_tready`` rises at     results of lane 0 throttled when
                   the same time after reset as after the first         the reset rises
                   reset, every register reads as in
                   ``reset_values``, and the cut route and every
                   route from before the reset miss on both lanes.
                   Next-hop writes, a barrier and route adds of both
                   families sent after the reset complete and their
                   lookups on both lanes give the routes and data
                   the model predicts. The cut route still misses
                   after them and is found when it is sent again
=================  ===================================================  ================================

Measured targets
~~~~~~~~~~~~~~~~

==========================================  =============  ==================================
Target                                      Limit          Measured by
==========================================  =============  ==================================
Keys at two per clock with no bubble while  0 bubbles      ``make perf``: ``perf`` test, 200,000
route commands run                                         keys over both lanes during churn
Fixed latency, both lanes and families      86 cycles      ``make test``: every test, printed
                                            (88 or less)   per lane and family and checked by
                                                           the port checker
Order per lane                              Kept           ``make test``: the model matches
                                                           results to keys in order
Average route command time over the churn   960 cycles     ``make perf``: ``perf`` test
Average route command time over the churn   960 cycles     ``make test-top_churn_worst``: the
with changes above hundreds of covered                     trace with 12 such changes, the
nodes                                                      worst single command printed
Time of one route change into a node of     960 cycles     ``make test``: ``dense`` test, from
256 runs, with the completion port ready                   the first beat to the completion,
                                                           each printed with the average
==========================================  =============  ==================================

Churn above covered nodes
~~~~~~~~~~~~~~~~~~~~~~~~~

A route change above a subtree rebuilds every node of it that holds a
pushed leaf, and it reads each of those nodes and their runs from the
control copies first. The ``churn_worst`` test measures this cost. It
installs the small table of ``make perf`` by command and then builds two
subtrees in VRF 100. Under 2001:db8::/32 it adds a /48 in each of the 256
/40s, and a second /48 in every other one, so the /32 lies above 256
level-5 nodes. Under 10.200.0.0/16 it adds a /28 in each of the 256 /24s,
so the /16 lies above 256 level-3 nodes. The NODE_USED counts of levels 3
and 5 must each grow by at least 256.

The heavy set has 12 commands inside the churn length ranges: the /32 and
the /16 are added, given a new target and deleted, and a /33, a /36 and a
/20 below them are added and deleted. Each command is first timed alone,
from its first beat to its completion. The churn trace of ``make perf``
(500 commands) then runs with keys at two per clock on both lanes, and one
heavy command follows every 40th trace command. Each route command of this
stream is timed from its last beat, or from the previous completion if that
is later, to its own completion. The test prints the average over the
whole stream, which must be 960 cycles or less, the average of the heavy
commands and the worst single command. One key port bubble fails the run.
Every key result is checked by the model, and the routes of VRF 100 are
probed on both lanes after every heavy command alone and after the stream.

=======================================  ===========================  ===========================
Figure (route build, flop arrays)        One request register         Request trees
=======================================  ===========================  ===========================
Route commands of the stream             143 cycles on average        153 cycles on average
                                         over 512                     over 512
Heavy commands of the stream             1,853 cycles on average      2,031 cycles on average
                                         over 12                      over 12
Worst single command of the stream       3,023 cycles (the /32 add)   3,316 cycles (the /32 add)
/32 add, target change or delete alone   3,111 cycles                 3,404 cycles
/16 add, target change or delete alone   3,097 cycles                 3,388 cycles
/33 add or delete alone                  1,651 cycles                 1,801 cycles
/36 add or delete alone                  349 cycles                   373 cycles
/20 add or delete alone                  335 cycles                   357 cycles
Key port bubbles over 200,000 keys       0 on either lane             0 on either lane
Checks                                   424,208 passed, 0 failed     424,208 passed, 0 failed
=======================================  ===========================  ===========================

The first column comes from the sources whose wrappers serve every tile
group from one request register. The second comes from the same test on
the sources with the request trees, where every tree write and the
single-copy reads of a multi-cluster wrapper pass a cluster register. Each
heavy change timed alone took 1.1 to 1.5 cycles more per covered node
there.

Head and tail block tests
~~~~~~~~~~~~~~~~~~~~~~~~~

These tests grow and shrink dense nodes one route command at a time and
aim at the run groups that straddle the head and the tail block of a node.
Random keys run on both lanes during every command, focused on the node
under change. After each completion the test looks up every entry of that
node from both lanes. It then waits until the EPOCH register shows limbo
empty and compares every NODE_USED, RUN_USED and RESERVE register with its
value at the start of the test plus what the installed routes need.

The expected occupancy is computed in the test from its own route list. A
node of R runs is sparse (no run words) for R up to 8. Above that it holds
either one block of the next power of two, or a head block of the largest
power of two not above R and a tail block of the smallest power of two
that holds the other runs. You select the layout with ``+run_blocks=1`` or
``+run_blocks=2`` (default 2). The Makefile passes 2, which is the layout
that the rebuilder writes. Layout 1 matches the older rebuilder that wrote
one block per node. A node exists while a route longer than its own
prefix lies below it. At the end every route is deleted and the registers
must read their start values again, which shows that no block leaked.

================  ===================================================  ================================
Test              What it checks                                       Stimulus
================  ===================================================  ================================
``blocks_v4``     The level-2 node of 10.1.0.0/16 in VRF 21 from one   A /16, one route each of /17 to
                  run to 256 and back. The run count passes 8, 9, 15,  /24 at entries 128, 64, ... 1,
                  16, 17, 18, 20, 24, 31, 32, 33, 36, 40, 48, 63, 64,  then a /24 at the first entry of
                  65, 127, 128, 129, 255 and 256 on the way up and on  each remaining run from entry 0
                  the way down, which the test checks                  up, each with its own next hop.
                                                                       Deletes in reverse order
``blocks_v6``     The level-5 node of 2001:db8:aa00::/40 in VRF 22     /41 to /48 routes from entry 0
                  grown to 256 runs through the same counts. The       up, then /48s from entry 253
                  inherited /40 leaf stays the last run, and at 9,     down and entry 255 last. Deletes
                  10, 12, 17, 18, 20, 33, 34, 36, 65, 66, 68, 129,     in a random order
                  130 and 132 runs the /40 is changed and restored,
                  so it is rewritten in tails of 1, 2 and 4 words
``blocks_cover``  Short prefixes over twelve level-2 nodes in VRF 23   /24s under 10.1 to 10.12 with
                  of 9, 10, 12, 17, 18, 20, 33, 34, 36, 65, 66 and 68  two gaps of the empty leaf, one
                  runs, whose empty leaves lie in the last run and     of them the last run. Then a /8
                  three runs before it. Every entry of every node is   added and changed, a /12 and a
                  looked up after each short prefix. A reset inside    /16 added and all three deleted.
                  the second half of a /8 add leaves empty tables and  The /8 added again and reset at
                  every register at its start value, and the reload    a random cycle in the second
                  behaves as the first load                            half of its measured time
================  ===================================================  ================================

Small-pool tests
~~~~~~~~~~~~~~~~

The small-pool testbench is built from the same RTL with the define
``GR_SMALL_POOLS``, which gives level 1 64 nodes and 1,024 run words and
level 2 32 nodes and 1,024 run words. You run each test with ``make
test-top_pool_<name>``. Every test keeps keys flowing on both lanes and
probes every route it installed from both lanes at the end. The model
withdraws a change refused with Pool full, so every result is still
checked. Unlike the other tests, these read the pool depths from the
design package and watch the allocator port inside the design, where they
count node grants of adds and refusals that send the rebuilder to wait for
limbo.

=============  ====================================================  ================================
Test           What it checks                                        Stimulus
=============  ====================================================  ================================
``exhaust``    Level 1 refuses the add that would take its reserve   One /16 under each /8 until an
               node, with NODE_USED[1] at 63 and RESERVE[1] at 1     add is refused, then a /24 and
               node and 511 words. A /24 and a /32 add that take     a /32 below an existing /16, two
               nodes at levels 2 and 3 before level 1 refuses them   deletes, an add, a delete that
               leave every occupancy register and lookup as before.  frees a level-1 node and the add
               Deletes still copy level-1 nodes through the          again
               reserve, which limbo refills, and an add succeeds
               once a delete has freed a node
``limbo``      An add refused while limbo holds the node that a      One /24 under each /16 of 1/8
               delete just freed waits for limbo, retries and        until level 2 refuses, then a
               succeeds while lane 0 is stalled with results         delete and an add queued
               queued. NODE_USED[2] reads 31 at pool-full            together with lane 0 paused
``churn``      The level-1 run pool filled after churn has           Sparse nodes under 10, 20 and 30,
               fragmented it, with RESERVE[1] at 1 node and 511      dense nodes under 40 to 55, every
               words. Deletes that keep a dense node's order         third node emptied and some
               succeed through the reserve. The deletes of           regrown, then nodes of nine runs
               10.2/16, 20.2/16 and 30.2/16 each split the run       under 60 and up until an add is
               shared with the /16 on either side and turn a         refused
               sparse node of eight runs into a dense node of
               ten. All three succeed
``refill``     A delete whose 16-word reserve block is still in      Dense nodes of 16 runs (x.1/16
               limbo after the previous delete waits for limbo and   to x.14/16) under 40 to 51 and a
               succeeds. A node of 16 runs is one head block of      full level-1 run pool, then two
               16 words, and the delete of its middle /16 keeps      deletes of x.7/16 back to back
               16 runs, so each delete takes one block and gives     and three queued together
               one back. RESERVE[1] reads 511 words again after
               each group of deletes
``drain``      Deletes that turn a sparse node of eight runs into    Sparse nodes of eight runs
               a dense node of ten take a head and a tail from the   under 100 to 153, nodes under
               reserve at pool-full, and the first one lowers        160 and up grown by odd /16s
               RESERVE[1] below 511 words. They succeed at least as  until one cannot turn dense,
               often as a full reserve holds ten-run arrays, as one  then the delete of x.2/16 under
               block or as head and tail, whichever is fewer. The    each sparse node in turn until
               delete that finds the reserve drained completes with  one is refused
               Pool full at level 1 with fewer than 16 words held,
               and leaves every occupancy register and RESERVE[1]
               as they were
=============  ====================================================  ================================

Three more small-pool tests read nothing inside the design. They take the
pool depths from the paragraph above and check only completions, lookups and
registers.

================  ===================================================  ================================
Test              What it checks                                       Stimulus
================  ===================================================  ================================
``v6_path``       IPv6 adds of a /40, a /32 and a /24 in a VRF with    One IPv4 /24 under each /16 of
                  a /16, and a /48 in an empty VRF, are refused with   1/8 until level 2 refuses, then
                  Pool full at level 2 once IPv4 routes hold every     the IPv6 adds with keys at the
                  level-2 node. Every occupancy register, RESERVE[1]   IPv6 prefixes. An IPv6 /8 add
                  and RESERVE[2] read as before (both reserves full),  follows
                  and every lookup is unchanged
``split32``       A delete that splits a run of a 30-run node into     The 30-run node under 90/8,
                  32 runs, which needs one 32-word block, is refused   sparse nodes of eight runs under
                  with Pool full at level 1 once the reserve holds     100 to 153, the level-1 run pool
                  less than 32 words, and leaves every occupancy       filled, then deletes of x.2/16
                  register, RESERVE[1], RESERVE[2] and every lookup    under the sparse nodes until
                  as they were                                         RESERVE[1] holds less than 32
                                                                       words
``drain_level2``  A delete that needs two blocks of 128 words is       Dense nodes of 191, 95, 95, 47,
                  refused with Pool full at level 2 once the level-2   23, 23 and 11 runs under 2.1/16
                  run pool cannot hold them even with every reserve    to 2.7/16 and sparse nodes of
                  word. It leaves every occupancy register,            eight runs under 2.8/16 to
                  RESERVE[1], RESERVE[2] and every lookup as they      2.30/16, each with x.1/24 to
                  were, and the blocks that RESERVE[2] shows cannot    x.3/24 on one next hop. Then the
                  hold the new array. Every earlier delete adds        delete of x.2/24 from 2.2/16 up
                  exactly its growth to RUN_USED[2]. After every       until fewer than 256 words are
                  route is deleted, the occupancy registers read       not in use, and last in 2.1/16
                  their start values and both reserves are full
================  ===================================================  ================================

Level 2 has too few nodes to drain its reserve with deletes that turn sparse
nodes dense, which would take about 51 of them. A dense node of 3 x 2^k - 1
runs grows by a third of its run words when a delete splits one of its runs,
because its tail block doubles. ``drain_level2`` therefore fills most of the
pool with such nodes. In its run, 18 of its 23 sparse nodes were turned
dense before the pool could no longer hold the new array of 2.1/16.

Tile-model tests
~~~~~~~~~~~~~~~~

Every other top-level build uses the flop arrays of the RAM wrappers. The
tile-model testbench is the route-ACL testbench built with
``GR_ASAP7_MACROS`` and the tile models of ``dv/unit/ram``, so that each
array of more than 4,096 bits is made of fakeregfile_128x64 and
fakeram7_2048x39 tiles, and deep tables are trees of tile groups (section
"RAM tile trees" of the timing page). At full size this build would hold
far more tiles than a simulation can carry, so it also defines
``GR_TREE_POOLS``. That define changes only the depths of the node and run
pools, and keeps the tile and group sizes of the shipped build. It also adds
one cycle to the read latency of the level-1 node lane copies, so that one
table has a register inside its read tree. The latencies follow from the
geometry. That register lengthens the level-1 stage by one cycle, so the
fixed latency of this build is 87 cycles, which the Makefile passes to the
testbench as ``GR_TB_LATENCY``.

The build also sets ``GR_RAM_CLUSTER_GROUPS`` to 1, so every tile group of
a tree is a cluster of its own. With the shipped 32 groups per cluster,
every tree of this geometry would be a single cluster. The group size stays
at 32 tiles, because groups of 16 tiles (with clusters of two groups) give
the level-0 run pool a group register, which makes the lookup latency 87
cycles against the 86 of the port checker. With one group per cluster, each
run read reaches more groups than a cluster holds, so the package gives
every level four run read copies (one per bank pair) and the level-2 run
reads 12. The level-1 node reads get 11 copies and the root table reads 4.

When a run starts, the testbench prints the tiles per group and the groups
per cluster, and for each level the lane and control clusters, the read
copies and the write and read latencies of the node and run pools, followed
by the lookup latency. All of them come from the package functions.

=====================  ===================================  ================  ========================
Table                  Lane copy                            Control copy      Lane latency (read, write)
=====================  ===================================  ================  ========================
Root table             96 tiles in 4 groups and 4 clusters  9 tiles, 1 group  2, 3
Level-1 node pool      325 tiles in 11 groups and 11        40 tiles, 2       4, 3
(8,320 nodes)          clusters, with the group read        groups and 2
                       register                             clusters
Level-2 run pool       Per bank pair, 96 tiles in 3 groups  Per bank, 6       2, 3
(98,304 words)         and 3 clusters                       tiles, 1 group
Next-hop table         512 tiles in 16 groups and 16        None              2, 3
                       clusters
ECMP buckets           1,024 tiles in 32 groups and 32      Per bank, 32      2, 3
                       clusters                             tiles, 1 group
ACL buckets (each      54 tiles in 2 groups and 2 clusters  44 tiles,         2, 3
table and way)                                              1 group
=====================  ===================================  ================  ========================

The level-1 node pool holds 8,320 nodes, so that its control copy has five
tile rows of eight columns and is a tree of two groups, of four rows and
one. Its node free list (14 bits by 8,320) is then a tree of
``gr_ram_1r1w`` tile groups with a latency of 3. The other node pools are flat tile arrays or flop arrays
with a latency of 1, and the other run pools write in 2 cycles and read in 1, because their lane copies are flat arrays of packed banks. The level-0 run pool keeps its 32,768 words. The other
node pools hold 256 to 768 nodes and the other run pools 2,048 or 4,096
words.

Every other control copy of a tree table takes the table's write latency
of 3, and reads in 3 cycles through the same pipe, but it has one group
only. The root table and
ACL bucket copies have a single tile row, and the level-2 run and ECMP
bucket banks have at most 32 rows of one column. The ECMP bucket control
copy cannot have more groups, because the 4,096 groups of 128 buckets fix
each of its eight banks at 65,536 words, exactly 32 tile rows. An ACL
bucket control copy would need more than 2,048 buckets, and each lane copy
of a table and way would then grow from 54 to 459 tiles.

Level-1 nodes are allocated from index 0 up, and the ``lookup``,
``random`` and ``acl_commit`` tests use far fewer than the 8,192 nodes of
the first group. The second group of the level-1 node control copy
therefore sees only reads that miss it, which clear its row select and
leave zero on its share of the read tree.

The ``node_group`` test places its level-1 nodes in the second group.
Before any command, the backdoor moves the allocator's level-1 node mark
to node 8,192 (``set_node_mark``) and the allocator checker's record of
taken nodes with it. The mark is a register of the allocator, not a tile,
so this backdoor call also works in the tile-model build. Every level-1
node that the rebuilder then takes comes from nodes 8,192 to 8,319, and
the nodes below the mark stay taken and are never read, as in a table
that already holds 8,192 level-1 nodes. The 128 nodes of the second group
are enough for the 12 level-1 nodes of the test and their shadow copies.

The bound checker ``gr_fib_tile_chk`` prints the groups of every control
copy tree when a run starts. It takes each count from the read data array
of the built tree, and it asserts that the level-1 node control copy has
at least two groups. It places the second group at the first index past
the tile rows that fit in one group of 32 tiles (node 8,192), and asserts
that this split gives the group count of the built tree. After the pool's
initialization sweep, it counts the reads and writes of the level-1 node
control copy in two places: at the wrapper port for indexes of 8,192 and
up, and at the chip enable of the first tile of the second group, which a
read of the first group leaves low. ``node_group`` fails unless its churn
adds to all four counts.

The backdoor cannot reach the tiles, so in this build it stops any test
that loads a table image, and every test here builds its tables by command.
You run each test with ``make test-tiles_<name>``. Each run passes
``+max_latency=88``.

==============  ====================================================  ================================
Test            What it checks                                        Stimulus
==============  ====================================================  ================================
``lookup``      The ``lookup`` test on a table of 400 routes in 8     As in the route build, with
                VRFs built by command, with a fixed latency on both   ``+both_families``
                lanes and both families
``random``      The ``random`` test: route adds and deletes, next-    150 commands, keys on both
                hop writes, ECMP member add, remove and replace,      lanes, backpressure on every
                barriers and malformed commands with lookups running  output
``acl_commit``  The ``acl_commit`` test: rule inserts, deletes and    As in the route-ACL build
                commits with keys on both lanes
``churn``       The ``perf_acl`` test: route churn and rule           A table of 320 routes in 16
                inserts, deletes and commits while both lanes take    VRFs built by command, then
                a key in every cycle. Every result is checked, and    route churn from a trace of 200
                one key bubble on either lane fails the run. The      commands and rule commands
                average route command time must be 960 cycles or      until 30,000 keys have been
                less (``+route_time``)                                taken
``ecmp_race``   The ``ecmp_race`` test of the route build             As in the route build
``node_group``  Route adds and deletes under level-1 nodes of the     Level-1 node mark at 8,192, 64
                second group of their control copy. Every route is    routes under 12 level-1 nodes
                probed on both lanes before and after the churn, and  in 4 VRFs and both families,
                keys run on both lanes during it. The checker's       then 120 route commands with
                counts of second-group reads and writes must grow     keys on both lanes and
                during the churn                                      backpressure on both result
                                                                      ports
==============  ====================================================  ================================

The churn runs through ``perf_acl``, because the route-ACL testbench leaves
out ``perf``. Its rule commands arrive between the route commands, so the
route command time cannot be the length of the churn divided by the route
commands, as in ``perf``. With ``+route_time``, each route command of the
churn is timed from its admission at the command port, or from the
completion of the route command before it if that is later, to its own
completion. The average of these times over every route command of the
churn is checked against 960 cycles. It still includes any time a route
command waits behind rule commands inside the block. It loads its own table (``$(BUILD)/top_tiles/tables``),
because the small table of ``make perf`` would take about half an hour to
load by command at the simulation speed of this build. ``ecmp_race`` is
compiled into both the route and the route-ACL testbenches.

Results
^^^^^^^

The build and the runs below were made with ``TOP_JOBS=2`` and three tests
at a time on the shared machine, with a load of 10 to 12 on its 8 cores.

==========================  ====================================================
Item                        Result
==========================  ====================================================
Testbench build             29 min after a wait of 272 s for a build slot
Simulation speed            About 140 to 170 cycles per second of wall time
``lookup``                  47,979 checks passed, 0 failed, 593 s
``random``                  9,681 checks passed, 0 failed, 102 s
``acl_commit``              47,199 checks passed, 0 failed, 244 s
``churn``                   62,451 checks passed, 0 failed, 364 s. 0 key
                            bubbles on either lane over 30,000 keys, while 177
                            route and 188 rule commands ran in 15,191 cycles.
                            14,884 results had a rule hit. With
                            ``+route_time``, 62,453 checks passed, 0 failed,
                            348 s, and the route commands took 91 cycles each
                            on average
``ecmp_race``               21,448 checks passed, 0 failed, 78 s. 4,253
                            results checked on each lane, 562 old and 676 new
                            answers inside a change
``node_group``              24,204 checks passed, 0 failed, 130 s. The churn
                            of 120 route commands made 172 reads and 182
                            writes in the second group of the level-1 node
                            control copy, the same at the port and at the tile
Fixed latency               86 cycles on each lane and family that returned
                            results (in ``lookup``, 4,091 to 4,933 IPv4 and
                            2,111 to 2,523 IPv6 results per lane)
Coverage of this build      ``rtl/prim`` 35 of 35 lines and 47 of 48 branches,
                            ``rtl/pkg`` 103 of 107 lines and 6 of 8 branches,
                            all RTL 1,698 of 1,831 lines and 914 of 993
                            branches, over the five tests
==========================  ====================================================

The ``node_group`` run and the second ``churn`` run were made later, on a
testbench built again in 1,847 s with ``TOP_JOBS=2`` while other builds
shared the machine. On that build ``lookup``, ``random``, ``acl_commit``
and ``ecmp_race`` passed again with the check counts above, and its
coverage was not measured. A run of ``node_group`` with ``+commands=0``
failed both churn checks (0 reads and 0 writes in the second group), so the
checks cannot pass without a churn that reaches that group.

The coverage figures come from ``dv/coverage.py`` on the data of this build
alone. The merge with the route, route-ACL and small-pool builds was not
run. The branch of ``gr_ram_sp_group`` that clears the row select after a
read in another group is not reached, because every single-port copy in
this geometry is a tree of one group. In ``gr_pkg.sv`` the tail block arm
of ``dense_run_addr()``, the slice beyond the family's last level in
``level_slice()`` and the arms of ``acl_slot_visible()`` are shown unhit.
Both holes are treated under Shared folders below.

The six tests were run again after the build took one tile group per
cluster, two at a time on the shared machine, on sources whose wrappers
still serve every group of a tree from one request register. Every run
printed a lookup latency of 86 cycles and three lane and one control table
with clusters, and measured 86 cycles on both lanes and families.

==============  ==============================================================
Test            Result
==============  ==============================================================
``lookup``      47,971 checks passed, 0 failed, 631 s
``random``      11,341 checks passed, 0 failed, 416 s
``acl_commit``  47,703 checks passed, 0 failed, 208 s
``churn``       62,455 checks passed, 0 failed, 343 s. 0 key bubbles, 91 cycles
                per route command over 177 route commands
``ecmp_race``   21,450 checks passed, 0 failed, 300 s
``node_group``  22,979 checks passed, 0 failed, 691 s. 172 reads and 182 writes
                in the second group of the level-1 node control copy
==============  ==============================================================

Cover points
------------

The following should be seen at least once in the regression. Each run
prints the ones that the model counts (results with a change in flight,
old and new answers where they differ, completions by code and no-change
completions by opcode) on lines that begin with ``cover:``.

* A result that matched an uncertain route change, for both the old and the
  new answer.
* A key accepted in the cycle a completion leaves.
* A result queue at 128 entries with ``key_tready`` low, on each lane.
* The completion queue full with ``cmd_tready`` low.
* Each error code 1, 2, 3, 6, 10, 11 and 12, and the no-change flag on a
  route delete, a /0 delete and a member add.
* A route command while the VRF default changes in the same VRF.
* An ECMP member add with a first-pass move and one with a second-pass move.
* A member remove that hands buckets to a member holding exactly the quota.
* A result stall longer than a route command.
* A reset while a multi-beat command is half sent.

``make coverage`` counts every one of them over the route tests and
reports it as hit or missed (see Code coverage below). The cover points of
the route-ACL build are listed with that build's coverage.

Not covered
-----------

* Pool full on the shipped pool sizes, and Too large. Pool full is reached
  only in the small-pool build, and only at levels 1 and 2 of IPv4 routes.
* Codes 7, 8 and 9 belong to the route-ACL build.
* A backdoor-loaded table takes no route commands, so the route tests build
  their tables by command.

Code coverage
-------------

The route and route-ACL testbenches are built once, with Verilator line and
user coverage (``--coverage-line --coverage-user``) and the cover properties
of ``dv/cover``, and that build serves both ``make test`` and ``make
coverage``. Coverage adds counters and cover properties only, so every test
runs with the same assertions and checkers and ends with the same status as
on a build without it. ``dv/cover/coverage.vlt`` turns line coverage off in
the testbench, the checkers and the proofs, which are not counted. That
removed a third of the counters, but a route test ran only about 8% faster.

Each top-level test passes ``+finish``, so that a passing run ends through
``$finish`` and writes its data file to ``$(BUILD)/top/cov/<test>.dat`` or
``$(BUILD)/top_acl/cov/<test>.dat``. A test that fails ends without
``$finish``, leaves no data file and fails the target. ``make coverage`` runs
the tests of ``COV_TESTS`` (``TOP_TESTS``, ``COVER_TOP_TESTS`` and ``perf``)
and of ``ACL_COV_TESTS`` (``ACL_TOP_TESTS`` and ``perf_acl``), which you can
run in parallel with ``make -j4 coverage``. In ``make ci`` the coverage step
waits for those test steps and runs no test itself. ``dv/coverage.py`` then
merges the data files of each build with ``verilator_coverage``, places the
exclusions of each build, and merges the builds per source file. A line
or branch counts when one build counts it after its exclusions, and it is
hit when any build hit it. The script prints the figures of each build,
of each file under ``rtl/`` and of each unit folder (``rtl/<unit>/``).

The RAM unit test (``make test-ram``) is merged as a further build named
``ram``. Both of its runs, on the tile models and on flop arrays, are built
with ``--coverage-line`` and write ``$(BUILD)/ram/cov/ram_macro.dat`` and
``ram_flop.dat``, which the test merges into ``ram.dat``. It is the only
test that takes the wrappers through write latencies of 3, two stages after
a tile tree and a read that misses a single-port tile group, so without it
the input stages of ``gr_ram_sp.sv`` and ``gr_ram_1r1w.sv`` stay unhit. Its
exclusions are in ``dv/coverage_ram_exclusions.txt``, which lists no code
today, because the build counts no point of ``rtl/pkg``.

=============  ================================================================
Measure        Counted as
=============  ================================================================
Line           A source line inside a statement block. It is hit when the
               block ran in any instance
Branch         One arm of an ``if`` (with its implicit ``else``) or of a
               ``?:``. It is hit when the arm was taken in any instance
Cover point    One of the cover points above. It is hit when its cover
               property or the model counted it at least once
=============  ================================================================

The target passes when lines and branches each reach 90% (``COV_MIN``) over
the RTL and in each of the shared folders ``rtl/pkg`` and ``rtl/prim`` after
exclusions, every test passed, every exclusion has a reason and finds its
code, and every cover point of both builds was hit. A shared folder with no
counted line fails as well. Any other unit folder below 90% is named in the
report without failing the target. The script also lists the largest unhit
line ranges, and ``$(BUILD)/cov/annotate`` holds the sources annotated with
the counts of every build.

Most cover points are cover properties in ``dv/cover``, bound to
``gr_fib`` (port events), ``gr_cmd`` (the completion queue) and
``gr_nhop_upd_members`` (member moves). The old and new answers of an
uncertain change are taken from the model's ``cover:`` lines. A result
queue counts as full when 128 keys of the lane are in flight at the ports
and ``key_tready`` is low while a key is offered.

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.txt`` lists the code that the route build cannot
reach, ``dv/coverage_acl_exclusions.txt`` the code that the route-ACL
build cannot reach, and ``dv/coverage_ram_exclusions.txt`` the code that the
RAM unit test cannot reach. Each line gives the file, the code and the reason. The
code is named by its source text, so that an exclusion follows the code when
the lines around it move:

========================================  ============================================
Code                                      Lines excluded
========================================  ============================================
``"<text>"``                              The one line that contains the text (spaces
                                          collapsed, comments ignored), and if that
                                          line opens ``begin``, ``case``, ``function``
                                          or ``task``, everything up to the matching
                                          end. An ``end else`` line is left to the arm
                                          that it begins
``line "<text>"``                         The one line that contains the text
``then "<text>"``, ``else "<text>"``      That arm of the ``?:`` operators on the one
                                          line that contains the text
``function <name>``, ``task <name>``      The whole function or task
``<code> in <code>``                      The first code, looked up only inside the
                                          second, when its text is not unique
========================================  ============================================

The text must match exactly one line of the file (or of the blocks that the
``in`` part names). An exclusion whose text matches no line, or several,
fails the target, as does one without a reason. The script notes an
exclusion that removes no counted point, and excluded code that a test
ran, without failing.

The following kinds of code are listed:

* functions that only set a localparam at elaboration,
* ACL and counter logic that remains when ``ACL_EN`` is 0,
* arms of parameter conditions that the shipped parameters never take,
* default arms of state registers that are reset and assigned only named
  states.

Code that a test could reach is never excluded, even when no test reaches
it yet. The route build's exclusions of ACL code do not remove that code
from the merged figures, because the route-ACL build counts it.

Results
~~~~~~~

The figures below are from the earlier route-only target, before the two
builds were merged and before the exclusions named their code. ``make
coverage`` in CI gave them on the 17 tests of ``TOP_TESTS``, with head and
tail blocks. The build and run times in the table are from an earlier run
of 14 tests. An earlier run of all route tests, with the four tests of
``COVER_TOP_TESTS`` added, reached exactly the same lines and branches. The
target now counts those four and ``perf`` as well, because their runs in
``make test`` write the data files anyway.

==========================  ====================================================
Item                        Result
==========================  ====================================================
Lines                       1,252 of 1,286 (97.4%) after 21 exclusions
Branches                    605 of 633 (95.6%) after exclusions
Cover points                22 of 22 hit
Testbench build             7 min 40 s with ``-j 2`` on a shared machine
Test runs                   222 s with ``-j4``, from 8 s to 141 s per test
                            (``route`` is the longest)
Short-prefix tests          357 s to 2,053 s each (``cover_v6`` is the
                            longest) when they are added
==========================  ====================================================

The reset inside a half-sent multi-beat command was hit once, by the
``reset`` test, at a random reset point. The earlier run missed it, because
that test does not aim at it. The ``reset_command`` test now raises the
reset with a route add half sent in each of its six rounds, and in a run of
``make test-top_reset_command`` the cover point was hit six times.

The small-pool tests (``make test-top_pool_exhaust`` and the other
``top_pool`` tests) reach pool full, the limbo retry and the abort that
follows it. In the coverage data of a ``make ci`` run on the current
sources the pool-full completion was taken 27 times and the limbo retry 4
times.

The following code can be reached by a test, but no test reaches it yet.

=================================================  ==============================================
Code                                               Test that would reach it
=================================================  ==============================================
``gr_cmd_decode.sv`` 368 to 369                    An ECMP command with a group or next hop beyond
                                                   the tables, which the wire fields of the
                                                   full-size build are too narrow to carry
``gr_cmd_decode.sv`` 268 to 270                    An ACL rule insert with the redirect action,
                                                   which the route build completes as unsupported
``gr_csr.sv`` 271                                  A read of ACL_STATE in the route build, which
                                                   must return 0
``gr_walk.sv`` 253                                 A child entry at the family's last level. The
                                                   builder never writes one, so only a crafted
                                                   backdoor image reaches it
``gr_axil.sv`` 145, ``gr_pkg.sv`` 460 to 461       Not yet analysed (a read answered without
                                                   register data, and a key slice beyond the
                                                   family's last level). The key slice is run
                                                   by every IPv4 token at the deeper levels, see
                                                   Shared folders below
=================================================  ==============================================

Coverage of the route-ACL build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The route-ACL testbench (``-DGR_TB_ACL``, with the ACL and counter checkers)
is built with coverage into ``$(BUILD)/top_acl``, and its tests are the
``top_acl_*`` tests and ``perf_acl`` with the arguments of ``make test``.
``make coverage`` counts them together with the route tests. ``make
coverage_acl`` runs and reports this build alone, with the same rules: every
test passed, 90% (``COV_MIN``) of lines and of branches in every unit folder
of the build after the exclusions in ``dv/coverage_acl_exclusions.txt``, and
every cover point below hit.

This build binds the route cover properties as well as its own, which are in
``dv/cover/gr_acl_cover.sv`` and ``dv/cover/gr_cnt_cover.sv`` and are counted
like the route cover points:

=========================================  ===========================================
Cover point (label)                        Hit when
=========================================  ===========================================
Code 7, 8 and 9 (``code_not_found``,       A completion with that code leaves the
``code_table_full``, ``code_stage_full``)  completion port
``path_several_moves``                     The rule engine ends a displacement path of
                                           three moves or more at a free slot or in the
                                           stash
``path_to_stash``                          A displacement path ends in a free stash
                                           entry
``table_full``                             A displacement path ends with the stash of
                                           the table full
``commit_with_lookups``                    The committed generation changes while a key
                                           is in the classifier pipeline of the lane
``discard``                                A discard starts on a non-empty staged list
``normalize_after_commit``                 A commit rewrites a staged slot
``hit_from_stash``, ``hit_from_way0``,     The winning rule of a key comes from a stash
``hit_from_way1``                          entry, from way 0 or from way 1
``rank_tie_by_id``                         A key matches rules of equal rank in two
                                           tables, and the lower identifier wins
``double_increment``                       Both lanes increment the same rule counter in
                                           one cycle
``read_during_increments``                 Both lanes increment the rule that a counter
                                           read is reading, between its dispatch and
                                           the load of its replicas
=========================================  ===========================================

The winner's origin and the tie are found in the cover module from the
candidates that the tables hand to the lane's pick tree. Every one of these
points was hit by the existing tests in a partial run of eight of the
route-ACL tests (``smoke``, ``lookup``, ``stash``, ``priority``, ``stage``,
``discard``, ``commit`` and ``counters``), so no test was extended. The
displacement paths are hit by ``acl_stash``, the codes 7 and 9 by
``acl_stage``, the discard by ``acl_discard``, the commit points by
``acl_commit``, and the counter read during increments by ``acl_counters``. Codes 13 and 14, a
result with a rule hit, and a result with a commit in flight, with the old
view and with the new view where the two differ, are still taken from the
model's ``cover:`` lines.

The exclusion list has the same rules as that of the route build. It names
elaboration-time functions, package functions that no unit of the build
calls, the arms that only ``ACL_EN = 0`` takes, checks of the rule engine
and the next-hop engine that the decoder always makes first, parameter
branches that the shipped parameters never take, and default arms of state
registers. Note that the route build's exclusions of ACL code do not apply
here.

Two tests were added for holes of the rule engine, the decoder and the
counter engine. They are written from the interface specification, run in
the route-ACL testbench like the other ACL tests, and are part of
``ACL_TOP_TESTS``.

================  ====================================================  ==============================
Test              What it checks                                        Stimulus
================  ====================================================  ==============================
``acl_fill``      One table filled to 1,052 rules (90% of its 1,168     Random /24 rules under 10/8 in
                  slots) with no refused insert, so that displacement   batches of 60 with a commit
                  paths end in free slots. Every rule is then probed    each, keys on both lanes during
                  and deleted, and ACL_STATE must show none left        the batches
``acl_edges``     Rule inserts of one and two beats (Bad frame). A      Directed
                  commit and a discard whose staged list begins with
                  an insert withdrawn by its delete. Counter reads
                  queued while the completion port is held, which must
                  all complete and add up to the keys sent
================  ====================================================  ==============================

An earlier ``make -j4 coverage_acl``, on its own coverage build and before
the cover points above were bound, gave the figures below on the 19 tests of
``ACL_COV_TESTS``. ``top_acl_lookup`` failed in that run, because the
generated table image still gave dense nodes the layout from before the
head and tail run blocks, so its data file is missing and the target failed.
The figures are those of the other 18 tests, counted by the same script.

==========================  ====================================================
Item                        Result
==========================  ====================================================
``rtl/acl``                 Lines 318 of 318 and branches 150 of 150 (100%)
                            after exclusions, lines 318 of 325 (97.8%)
                            without them
``rtl/cnt``                 Lines 66 of 66 and branches 40 of 40 (100%) after
                            exclusions, lines 66 of 67 (98.5%) without them
Whole build                 Lines 1,610 of 1,671 (96.3%) and branches 781 of
                            831 (94.0%) after 21 exclusions, lines 1,610 of
                            1,725 (93.3%) and branches 782 of 838 (93.3%)
                            without them
Cover points                9 of 9 hit
Testbench build             1,197 s and 1,338 s in two builds with ``-j 2`` on a
                            shared machine
Test runs                   1,515 s with ``-j4``, from 26 s to 1,027 s per test.
                            ``perf_acl`` is the longest and was started last
                            in that run, so ``ACL_COV_TESTS`` now starts it
                            first
==========================  ====================================================

The unhit code outside ``rtl/acl`` and ``rtl/cnt`` is almost all on the route
side (register writes and reads in ``gr_csr.sv``, the frame and field checks
of ECMP and barrier commands in ``gr_cmd_decode.sv``, and the pool-full and
limbo paths of the rebuilder and the allocator). The route tests that reach
it in ``make coverage`` do not run on this build. The four case arms of
``acl_slot_visible()`` in ``gr_pkg.sv`` are shown unhit, although
``acl_compare()`` calls that function for every slot of every lookup and
rule hits need its SLOT_LIVE arm. The cause is a counting fault of
Verilator, described under Shared folders below.

Shared folders
~~~~~~~~~~~~~~

The package (``rtl/pkg``) and the RAM wrappers with their helpers
(``rtl/prim``) serve every unit, so each of the two folders must reach 90%
of lines and of branches on its own. Functions that only set parameters at
elaboration stay excluded by name, as in the other lists. The remaining
holes of the merged top-level builds had three causes:

* The input stages after the first (the loops of ``g_in_stage`` in
  ``gr_ram_sp.sv`` and ``g_wr_stage`` in ``gr_ram_1r1w.sv``) exist only
  where a wrapper has two input stages or more, as a flop array has at a
  write latency of 3 or more. The RAM unit test sweeps write latencies up
  to 3 in ``gr_ram_sp`` and up to 4 in the two-port wrappers. The top-level
  builds had no such copy while the trees wrote in 2 cycles, and their flop
  copies of the trees now write in 3.
* The arm of ``gr_ram_sp_group.sv`` that clears the row select after a read
  in another group needs a single-port copy of two groups or more. The
  deep single-port case of the RAM unit test has two.
* Verilator 5.052 places the counter of a branch after the branch's last
  statement. When that statement is a ``return``, the counter never runs,
  and the branch is shown unhit however often it is taken. This hid the tail
  block arm of ``dense_run_addr()``, the slice beyond the family's last level
  in ``level_slice()`` and the four arms of ``acl_slot_visible()``. The three
  functions now assign their result and return it once at the end.

Merging the RAM unit test addresses the first two holes. Its latency sweep
also gained the pair of write latency 2 and read latency 5, so that the loop
of ``g_tail_stage`` (two stages after a tile tree) runs as well. The
function change alters no value. The old and new functions were compared on
random inputs, 5,880,000 comparisons in the shipped parameter set and as
many with ``GR_SMALL_POOLS``, with no difference, and ``make lint`` passed.

The figures below come from ``dv/coverage.py``. The Before column is the
data of a CI run before these changes, with the four top-level builds. The
After column is ``make coverage`` inside a clean-clone ``bash .ci/run`` with
both changes and both runs of the RAM unit test merged as the ``ram`` build.

============  ===================================  ===================================
Folder        Before (four top-level builds)       After (RAM unit test merged)
============  ===================================  ===================================
``rtl/prim``  47 of 58 lines (81.0%), 55 of 56     93 of 99 lines (93.9%), 76 of 76
              branches (98.2%)                     branches (100%)
``rtl/pkg``   103 of 107 lines (96.3%), 6 of 8     111 of 111 lines (100%), 8 of 8
              branches (75.0%)                     branches (100%)
============  ===================================  ===================================

The RAM unit test adds 41 lines and 20 branches of ``rtl/prim`` that no
top-level build instantiates. The six lines still unhit are the input-stage
loops of ``gr_ram_1r1w_pack.sv`` (lines 86 to 88 and 98 to 100), which run
only in a packed wrapper with two input stages or more, and no case of the
RAM unit test builds one.

Route-ACL build
---------------

The same testbench drives the route-ACL build (``ACL_EN = 1``, file list
``rtl/gr_fib_acl.f``). The Makefile builds it with ``-DGR_TB_ACL`` into
``$(BUILD)/top_acl`` and adds the checkers under ``dv/chk`` whose names begin
with ``gr_acl`` or ``gr_cnt``, which the route build leaves out. You run one
test with ``make test-top_acl_<name>``. The list ``ACL_TOP_TESTS`` holds the
ACL tests and the route tests ``smoke``, ``lookup``, ``random1`` and
``reset``, which run unchanged on this build. Its tests are part of
``make test`` and ``make ci``, and ``make acl_top`` runs them alone.

ACL reference model
~~~~~~~~~~~~~~~~~~~

The model keeps the 32 tuples, every present rule with its state (live,
staged insert or staged delete), the list of staged changes, the committed
generation and the committed view, which holds the rules of each VRF and
family. A lookup takes the matching rule of that view with the highest rank
and then the lowest identifier, by a linear search written from the match
rules of the specification, and the action is merged into the route result.
The model shares nothing with the hashed tables.

Each commit is kept with the rules it added and removed until no lookup in
flight can see it. A lookup accepted before the completion of a commit may
return the view before or after it, and a lookup accepted in or after the
cycle in which that completion left the port sees only the newer view. With
several such commits the lookup must match the view after some prefix of
them, so a lookup that sees part of one commit fails.

Table full cannot be predicted by a linear model. An insert is refused for
certain when 24 present rules of its table already share its hashed key,
and it succeeds for certain while its table has fewer than 24 occupied
slots (present rules and deleted staged inserts). In between, the model
accepts success or Table full, and after Table full it withdraws the staged
insert. Tests that can meet Table full wait for each batch to complete
before they queue rule commands that depend on it. The model gives an
insert the first failing code in the order of the specification (Bad
field, Rule exists, Stage full, Table full), and a delete Not found ahead
of Stage full. The specification leaves Bad field against Not found open
for a delete of an identifier of 32,768 or more, so both codes are
accepted there.

Counter reads are checked against bounds. A read must hold at least the
increments of the results that left the port before the read was accepted,
and at most those of every result that left or is still in flight when the
read completes, less what earlier reads returned. Once nothing is in flight
the bounds meet, so the final read of each rule must make the sum of all
its reads equal to what the model counted.

ACL tests
~~~~~~~~~

===================  ====================================================  ==============================
Test                 What it checks                                        Stimulus
===================  ====================================================  ==============================
``acl_registers``    BUILD bit 0, STATUS bits 5 and 6, ACL_STATE after     Directed
                     inserts, commits, deletes and empty commits and
                     discards, ACL_TUPLE read-back and read-only writes
``acl_actions``      Permit, deny, redirect to a next hop, to a group      Directed, IPv4 and IPv6, keys on
                     and to an empty group, and remark, with and without   both lanes, counters read at the
                     a matching route                                      end
``acl_priority``     Rank, then the lower identifier, across five tables,  Directed, then 3,000 random keys
                     ranks 65,535 and 0, and the runner-up after the
                     winner is deleted
``acl_ranges``       Port ranges at low, high, low - 1, high + 1, 0 and    Directed edge keys, then 2,000
                     65,535, exact protocol, DSCP and priority, /32,       random keys
                     /25, /128, /65 and /1 prefixes, IPv4 rules and keys
                     with upper address bits set
``acl_tuple``        Tuple command on empty tables, Bad field for          Directed
                     lengths, Table busy with only a staged insert, with
                     a live rule and with a staged delete, rules that do
                     not fit the tuple, insert fields out of range,
                     framing of the ACL commands
``acl_stash``        Nine rules of one hashed key (a displacement path     Directed, keys streaming during
                     that ends in the stash), 24 rules of one key, the     the inserts and commits
                     25th refused with Table full and nothing changed,
                     the slot freed by a committed delete
``acl_commit``       Eight commits of 32 changes each, with lookups on     Keys on both lanes at the
                     both lanes across every commit. Each key matches a    changed prefixes, result
                     rule that only a partial view returns                 backpressure
``acl_discard``      Staged inserts gone and staged deletes live again,    Directed, keys streaming
                     identifiers after the discard, empty discard
``acl_generation``   40 commits, each followed by a staged change to the   Directed
                     committed rules and a discard, every committed rule
                     probed after each cycle
``acl_stage``        Stage full at 64 for an insert and a delete, Rule     Directed
                     exists, Not found, delete of a staged insert, and a
                     deny rule whose replacement is refused until a
                     discard
``acl_counters``     Counter read-and-clear with two hits per clock on     50,000 keys at full rate, reads
                     one rule and on 64 rules, reads during traffic. The   every 20 to 450 cycles
                     reads must add up to the keys and bytes sent
``acl_reset``        Reset with rule commands, keys and counts in flight,  Two rounds, resets of one
                     then a key on each lane, a rule insert, a HASH_SEED   cycle and of 2 to 8 cycles,
                     write and an ACL_STATE read offered in cycle 4, the   each sampled four cycles after
                     register channels taken in that cycle. Rules,         a rule insert is taken, after
                     tuples and counters are cleared                       500 to 3,500 cycles of keys
``acl_exact``        Tuples that hash the protocol and both ports, IPv4    Directed edge keys, then 3,000
                     and IPv6 tuples with both lengths set, rules longer   random keys with one field
                     than their tuple in one hashed key, and prefix bits   moved by one
                     beyond the lengths and above bit 31. Each hashed
                     field is sent at its value and one off, also
                     against twelve rules of one hashed key, so that
                     some sit in the stash
``acl_counter_ids``  Counts kept by an identifier across a staged delete,  Keys on both lanes between the
                     its commit and a new rule of the same identifier.     commands, reads once nothing
                     A staged or discarded insert counts nothing. Reads    is in flight
                     are compared with the keys and bytes the test sent
``acl_limits``       Identifiers 0, 32,765 to 32,767, ranks 0 and 65,535,  Directed, IPv4 and IPv6, keys
                     VRFs 0 and 1,023, table 31, redirect to group 4,095   on both lanes, every counter
                     and next hop 65,535, class 7 and 0. Target and class  read at the end
                     fields that the action ignores, and VRF and family
                     mismatches. Deletes of identifiers 32,768 and
                     65,535 fail with Bad field and leave rules 0 and
                     32,767 in place
``acl_order``        Codes at the stage limit in the order of the insert   Directed
                     and delete clauses, a full key with a staged delete,
                     32 inserts withdrawn by their deletes filling the
                     stage, a tuple change and a commit and a discard of
                     withdrawn entries only. With the stage full, a
                     second delete of one identifier gets Not found and
                     a first delete of another gets Stage full
``acl_stash_race``   An insert into a full bucket pair whose moves end in  Directed, two keys per clock
                     the stash, with a key on a rule of the pair in each   on the ten rules of one key
                     lane and cycle, so that keys meet every move and the
                     stash write in their cycle and the next. Five rounds
                     in fresh tables with one history shift the order of
                     the keys by two rules each, so every rule is looked
                     up in every cycle of the writes
``acl_stash_moves``  16 inserts of one hashed key after its two buckets    Keys at two per clock on the
                     are full, each ending a path of moves in the stash,   rules of the table
                     beside 32 rules of other keys in the table. No key
                     port bubble is allowed while they run
``acl_commit_race``  A commit queued right behind staged deletes of rules  Eight rounds of 1 to 8
                     in a full bucket pair and staged inserts that land    inserts, a key on each lane in
                     in the stash, some on the hosts of the deleted        every cycle
                     rules. A live rule of rank 1 covers every key, so a
                     lookup that saw the deletes without the inserts
                     returns it
===================  ====================================================  ==============================

The three stash tests passed on the RTL of the commit that added them, with
one seed each (``make test-top_acl_<name>``). ``acl_stash_race`` checked
4,470 keys and 72 commands (9,974 checks), ``acl_stash_moves`` 3,768 keys
and 76 commands with no key port bubble (8,577 checks), and
``acl_commit_race`` 10,200 keys and 149 commands (21,672 checks), of which
2,916 returned the view before a commit and 807 the view after it where the
two differ. The cover point ``path_to_stash`` counted 10, 16 and 36 paths in
these runs, one for each insert that the tests send into a full bucket pair.

Measured targets of the route-ACL build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make perf`` also runs ``perf_acl``. It loads the small route table and
300 rules over 16 tuple tables, then sends 200,000 keys at two per clock
while the route churn trace and a stream of rule inserts, deletes and
commits run. It prints the key port bubbles per lane, the share of results
with a rule hit and the latency per lane and family. Order per lane is
checked by the model as in every test.

``make acl_load`` runs outside CI, because it sends more than 34,000 rule
commands. It generates 1,052 rules per table (90% of the 1,168 slots, rounded up) with distinct
hashed keys and a tuple per table (``dv/gen/acl_rules.py``, NumPy, seed
``acl_load``), and inserts them by command in batches of 60, each followed
by a commit. Because 32 tables of 1,052 rules need more than the 32,768
identifiers, tables 0 to 30 are filled in a first pass. The rules of table
0 are then deleted, and table 31 is filled with their identifiers. The test
prints, per table, the rules inserted and the first failure, and closes with
the minimum load reached.

Not covered in the route-ACL build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Counter wrap at 2^32 packets and 2^48 bytes.
* The cycle of each move and of the stash write cannot be seen at the ports.
  ``acl_stash_race`` looks up every rule in every cycle of the insert only if
  the engine takes the same cycles in each of its rounds, which are run from
  one history in fresh tables to make that so.
* The 16-cycle bound on a counter read and the cycle bounds of the rule
  engine are not measured.

Rebuilder unit test at unequal latencies
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test-build_lat`` builds the rebuilder testbench (``dv/unit/build``) with
the define ``GR_TB_LAT`` into ``$(BUILD)/build/obj_lat`` and runs the same
cases as ``test-build``. The define gives each level its own node and run
pool latency, between 1 and 9 cycles, with read and write equal per pool.
Several write latencies are longer than the gaps between the rebuilder's
own steps. No other build uses the define, and the step is part of
``UNIT_TESTS``.

Rule engine unit test at three write latencies
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit testbench of the rule engine (``dv/unit/aclupd``) is built three
times, each into its own folder, and all three runs are part of
``UNIT_TESTS``.

=====================  ===============  ==========================================
Target                 Bucket latency   Build folder
=====================  ===============  ==========================================
``test-aclupd``        2 (shipped)      ``$(BUILD)/h_aclupd_tb``
``test-aclupd_lat1``   1                ``$(BUILD)/h_aclupd_lat1_tb``
``test-aclupd_lat5``   5                ``$(BUILD)/h_aclupd_lat5_tb``
=====================  ===============  ==========================================

The two other latencies come from the define ``GR_TB_ACL_LAT``, which the
testbench makefile sets from ``ACL_LAT`` and which gives ``ACL_WR_LAT`` and
``ACL_RD_LAT`` that one value. No other build uses it. The cases are the same
at every latency, and the expected command times follow the latency.

A bucket or stash write presented in cycle t lands at the end of cycle
t + ``ACL_WR_LAT`` - 1. The testbench holds the classifier's stash bank
(``gr_acl_stash_bank``), so the engine writes and reads the stash as it
does in the block. Besides the model checks, the testbench fails a run
when a completion is first offered in a cycle at whose end the last bucket
or stash write has not landed, when a command is accepted in or before the cycle in
which that write lands, and when the committed generation flips before every
earlier write has landed. The
rule engine's checker (``dv/chk/gr_aclupd_chk.sv``) asserts the same three
rules in the smoke test and the route-ACL build. The checker is also
bound in the three unit runs, where its assertion a_path_slot_once checks
every executed move, including those of the 64-move paths. Its bounds of
1,200 cycles on an insert and 300 cycles on the other commands are the
figures of the shipped latency. Above a write latency of 2 each bound
grows by 64 cycles for every extra cycle, one for each of the up to 64
staged or moved writes, because at latency 5 a discard of 64 staged
changes took longer than 300 cycles.

Error count unit test
---------------------

ERR_COUNT is a 32-bit saturating count of error completions, and no
top-level run can produce 2^32 of them. ``make test-csr`` therefore builds
the register block ``gr_csr`` alone in the testbench of ``dv/unit/csr``. The
testbench drives the completion inputs of the block as the completion queue
and the port would (``cpl_push`` with the completion, then ``cpl_sent`` two
cycles later) and reads ERR_COUNT and ERR_LOG through the register port. The
block has no parameter or port that presets the count, so the testbench
writes a start value straight into the count register (``u_dut.err_count``)
at a falling edge and reads it back before it counts on.

=====================  ============================================================
Case                   What it checks
=====================  ============================================================
Reset value            ERR_COUNT and ERR_LOG read 0
Count from zero        Three errors count 1, 2 and 3, and a successful completion
                       leaves the count and ERR_LOG as they are
Carry                  From 0x0000FFFE two errors give 0x0000FFFF and 0x00010000,
                       and from 0xFFFEFFFF one error gives 0xFFFF0000
Saturation             From 0xFFFFFFFB sixteen errors, each read back. The count
                       reaches 0xFFFFFFFF after four and stays there, ERR_LOG
                       shows every error, and successful completions change
                       nothing
Saturation in a burst  From 0xFFFFFFFD sixteen errors in consecutive cycles, with
                       ERR_COUNT read in every cycle. No read falls below the
                       start value or below the read before it, and the count ends
                       at 0xFFFFFFFF
Reset                  A reset after saturation returns the count to 0, and the
                       next error counts 1
=====================  ============================================================

The run ends with the line ``N passed, M failed`` over single checks, and it
fails when a check failed or none was made. A run of ``make test-csr`` on the
current sources gave 111 passed and 0 failed. A cycle watchdog of 20,000
cycles stops a hung run. The test is built without coverage, and ``make
coverage`` merges only the top-level builds and the RAM unit test, so its
figures do not count this run.

FIFO and skid buffer unit test
------------------------------

``make test-prim`` builds the testbench of ``dv/unit/prim`` once and runs
six cases side by side, each on one instance of ``gr_fifo`` or ``gr_skid``
with its own reset. The depths are those of every FIFO instance in the RTL,
and the widths follow the instances.

=====================  ==========  =====  =====  ==========================================
Case                   Module      Width  Depth  Instance it stands for
=====================  ==========  =====  =====  ==========================================
free queue             gr_fifo     25     4      Free queue of ``gr_alloc_buddy``
beat queue             gr_fifo     129    4      Command beat queue of ``gr_cmd``
drain queue            gr_fifo     145    8      Completion queues of ``gr_cmd_drain``
completion queue       gr_fifo     128    16     Completion queue of ``gr_cmd``
key skid               gr_skid     400    -      Key buffer of each ``gr_lkfe`` lane
narrow skid            gr_skid     9      -      Command head of ``gr_cmd`` (a narrow word)
=====================  ==========  =====  =====  ==========================================

Each case keeps the accepted beats in a queue and drives both sides from
the falling clock edge. It streams through the empty buffer with both sides
always ready, fills it with the output stalled, streams through the full
buffer, stays near full, drains it and resets it while full. Then 256
phases of 64 cycles follow, each with its own input and output rates (10,
50, 90 or 100%) and with the input beat either held until it is taken or
replaced every cycle. Every fourth phase asserts the reset for one to three
cycles at a random point, with the input quiet as in every instance, and the
queue is emptied. A last drain ends the case. Every beat carries a serial
number in its low bits, so a lost or repeated beat shows as a mismatch.

The case checks these rules in every cycle out of reset:

* Every beat offered with ``out_valid`` equals the oldest beat in the
  queue, and ``out_valid`` is never asserted with the queue empty.
* ``out_valid`` is asserted whenever the queue holds a beat.
* A beat that was not taken stays on ``out_valid`` and ``out_data``
  unchanged in the next cycle.
* ``count`` of the FIFO equals the number of beats held, ``in_ready`` is
  asserted while fewer than the depth are held, and the queue never holds
  more than the depth.
* ``in_ready`` of the skid buffer is asserted while it is empty, and it
  does not change within a cycle when both sides change their inputs, so it
  comes from a register.

Each case also requires that the fill stops at exactly the depth (at two
beats or more for the skid buffer), that both streams move a beat on both
sides in every cycle after a start of two cycles from empty and three from
full, that both drains leave the queue empty, that the accepted beats equal
the delivered ones plus those dropped by resets, and that the random phases
offered a beat on both sides at empty and at full and reset the buffer with
beats in it more than once. A cycle watchdog of 200,000 cycles stops a
hung run.

Gate-level test
---------------

The top-level testbench cannot run on a netlist, so ``make gates`` runs a
small testbench with its own reference model on the synthesized netlist of
each build at the small parameter set, in Icarus Verilog and outside CI. Its
top module is ``dv/gates/gr_fib_gates_tb.sv``, which includes the reference
model and checks (``gr_fib_gates_model.svh``) and the register, command and
key tasks (``gr_fib_gates_tasks.svh``) from the same folder. It checks lookups
on both lanes after route and next-hop commands, through ECMP groups changed
by member adds, removes and replaces and by bucket writes, under result
back-pressure, after a reset in the middle of traffic, and after a reset
with a register write and a read waiting for their responses. In the
route-ACL build it also checks ACL tuples and rules of every action through
inserts, commits, discards, deletes and counter reads, and fills the staged
list and one table until inserts fail with Stage full and Table full. In
both builds it sends commands that fail and checks their codes against
ERR_LOG, ERR_COUNT, IRQ_STATUS, IRQ_ENABLE and ``irq``. You will find each
check and the latest results in Timing on ASAP7, section "Gate-level check".

Mutation table
--------------

The mutation table (``dv/mutants/table.tsv``) holds 59 one-line faults. Each
row gives the file, the line, the old and the new text, the operator, the
class (control or datapath), the catching test, the test it runs against
and a status of active, waived or gone. Ten rows are gone, because their
line has gone or the fault does not build, so 49 rows are run.
``make mutants-<test>`` applies each active row of that catching test to a
copy of the RTL under ``build/mutants`` and runs the make target of the
row's run test in the copy. Once a mutant has its verdict, its copy of the
sources and its model builds are deleted. Its folder keeps the test logs
(``test.log`` and ``step.log``), the change as a patch (``mutant.diff``)
and the verdict line (``verdict``), so the mutant steps need disk only for
the mutants in flight. In a run of ``make mutants-walk mutants-ram`` with
two mutants at a time and one build slot, ``build/mutants`` peaked at 270 MB
and ended at 30 MB. Before the clean-up, and with the walk rows still run
against all three parameter sets, the same run peaked at 4.5 GB, the size
it ended at. A new row starts with its catching test as
its run test. The run test may be changed to a shorter unit test once that
test has been seen to kill the row on its own. The step starts
after the steps of its run tests, whose results on the unmodified RTL are
its baselines, so a row is only run against a test that has passed.

A step runs one mutant per core by default (``MUTANT_JOBS``), and inside
``make ci`` it takes these jobs from the make job pool. A mutant build that
waits for a Verilator build slot hands its job back to the pool until it
holds the slot. Each mutant is stopped after ``MUTANTS_TIMEOUT`` seconds
(5,400, as for a test step), and a time-out fails the step and is never
counted as a kill. A kill is a failed check or a testbench watchdog. A
build error fails the step too.

New rows are drawn by ``dv/mutants/draw.py``, which only appends to the
table. It draws lines with a fixed random source and takes each fault from
``dv/mutants/operators.txt``. The route units share 15 control and 15
datapath rows, each ACL unit (classifier, rule engine and counters) has
three rows, and the RAM wrappers (``rtl/prim/gr_ram_*.sv``) have six, half
of them control. The wrapper lines are shuffled apart from those of the
other units, so their draw left every earlier draw as it was. The FIFO and
the skid buffer (``gr_fifo.sv`` and ``gr_skid.sv`` in ``rtl/prim``) draw as
the unit ``buffer`` with six rows of their own, shuffled apart in the same
way. Their two files give 19 candidate lines, and only one of them is
datapath, so five of the six rows are control. To draw for some units only,
name them, for example ``python3 dv/mutants/draw.py buffer``.

The trie level rows (``rtl/walk/gr_walk.sv``) run against the default
parameter set of the walk test alone (run test ``walk/default``, which sets
``WALK_SETS=default``). The whole test builds all three parameter sets
before it runs any of them, and in a run against the whole test each of the
six rows was killed by the first run of the default set (seed 1). The
``walk`` step of CI still builds and runs all three sets.

The wrapper rows are caught by the RAM test, and ``make mutants-ram`` runs
each of them through ``make test-ram``. The test stops at its tile-model
half when that half fails, so each of the six kills built and ran that half
only. Every row changes tile-group code, which the flop build does not
elaborate (``USE_MACRO`` is 0 without ``GR_ASAP7_MACROS``), so a run of the
flop half alone could not kill them. The test drives a fixed number of
cycles in every case and never waits on the wrapper, so a fault cannot hang
it. The six rows were drawn while the test had 38 cases.

=====  ================================  ===================================  ===========================================
Row    Line                              Fault                                Result
=====  ================================  ===================================  ===========================================
M48    ``gr_ram_1r1w.sv`` 141            The first tree group also claims     Killed, 96 mismatches in the two narrow
                                         the first row of the next group      cases
M49    ``gr_ram_1r1w.sv`` 155            A group adds its first row to the    Killed, 10,577 mismatches in the six deep
                                         write row instead of subtracting it  cases with a tree
M50    ``gr_ram_sp_group.sv`` 52         The group registers load only on a   Killed, 24,981 mismatches in the six deep
                                         read and a write together            single-port cases with a tree
M51    ``gr_ram_1r1w_pack.sv`` 114       Write row shifted left               Killed, 65,413 mismatches in every packed
                                                                              case of the macro build
M52    ``gr_ram_1r1w_pack.sv`` 169       A middle group of packed banks       Survived the 38 cases, killed by the case
                                         drops its first row                  ``five`` with 164 mismatches
M53    ``gr_ram_1r1w.sv`` 119            Read row shifted left                Killed, 33,239 mismatches in the deep and
                                                                              narrow cases with a tree
=====  ================================  ===================================  ===========================================

M48 only shows in the groups of 32 rows. In the deep cases the first group
has 10 rows, and the row it wrongly claims decodes to no row of its own, so
the group returns zero as it does on a miss. Every packed case of the 38
had at most two groups, so M52 survived them. The case ``five`` (five
26-bit banks of 3,000 words) has three groups of 10, 10 and 4 rows of three
tile columns, and it kills M52 with 164 mismatches while the other 38 cases
pass.

With ccache, the C++ build of a mutant's tile-model testbench took 10 to 18
seconds, against 297 seconds for the unmodified sources. M51 and M53 were
the exceptions (536 and 409 seconds). Both make a row number a constant
zero, so Verilator drops logic and writes fewer C++ files. This changes the
precompiled header, and every file then misses the cache.

The FIFO and skid buffer rows are caught by ``make test-prim``, and
``make mutants-prim`` runs each of them through it. The test runs a fixed
number of cycles in every case and never waits on the buffer, so a fault
cannot hang it. Each kill below failed every case of the faulty module and
passed the cases of the other one.

=====  ==========================  ===================================  ===========================================
Row    Line                        Fault                                Result
=====  ==========================  ===================================  ===========================================
M54    ``gr_skid.sv`` 33           The park flag is set instead of      Killed, 65,270 failed checks in the two
                                   cleared when the output stage loads  skid cases
M55    ``gr_skid.sv`` 43           The output stage loads the input     Killed, 23,787 failed checks in the two
                                   while a beat is parked, and the      skid cases
                                   park register otherwise
M56    ``gr_fifo.sv`` 28           ``out_valid`` asserted when empty    Killed, 121,854 failed checks in the four
                                                                        FIFO cases
M57    ``gr_fifo.sv`` 48           The write pointer wraps on every     Killed, 49,814 failed checks in the four FIFO
                                   entry but the last                   cases
M58    ``gr_fifo.sv`` 30           A push on ``in_valid`` or            Killed, 160,831 failed checks in the four
                                   ``in_ready`` alone                   FIFO cases
M59    ``gr_skid.sv`` 32           The output stage fills only when     Killed, 32,683 failed checks in the two
                                   a parked and an input beat meet      skid cases
=====  ==========================  ===================================  ===========================================

Planted faults in the edge tests
--------------------------------

The field-limit, reset-value, held-beat and group-limit tests of the route
build, the tests ``acl_exact``, ``acl_counter_ids``, ``acl_limits`` and
``acl_order`` of the route-ACL build, and ``node_group`` of the tile-model
build were run against designs with one fault each, planted by hand. These
are deliberate test bugs. Each fault was applied to a copy of the sources
outside the repository, never to a committed file and never behind a switch
or a define, and each was run once. In the copy, the test's own make target
built the testbench in the copy's ``build`` folder and ran the test, for
example ``nice -n 10 make VERILATOR_SLOTS=2 test-top_field_limits``, with a
slot folder (``VERILATOR_SLOT_DIR``) shared by every build on the machine.
The route-ACL and tile-model tests ran through ``test-top_acl_<name>`` and
``test-tiles_node_group``. P11 and P12 are faults for the two newest tests,
the unit test ``csr`` (``make test-csr``) and ``reset_command`` of the route
build, run the same way. A fault counts as caught only when the run failed
through a check of the testbench, one of its bound checkers or its cycle
watchdog. These faults are not part of ``make ci``.

The same targets passed on the unmodified sources: ``field_limits`` with
1,707 checks, ``reset_values`` 4,650, ``held_beats`` 26,564, ``group_limits``
69,043, ``acl_exact`` 7,316, ``acl_counter_ids`` 10,973, ``acl_limits``
1,929, ``acl_order`` 1,216 and ``node_group`` 24,204, each with 0 failed.

=====  ===================================  ======================  ===================  =======================================
Row    Fault                                File                    Test                 Result
=====  ===================================  ======================  ===================  =======================================
P1     The prefix length check rejects      ``gr_cmd_decode.sv``    ``field_limits``     Caught, 21 failed checks. The /32 and
       the full length of the family, so                                                 /128 adds and deletes complete with
       IPv4 /32 and IPv6 /128 fail with                                                  Bad field, and their lookups miss
       Bad field
P2     IRQ_ENABLE is left out of the        ``gr_csr.sv``           ``reset_values``     Caught, 3 failed checks. IRQ_ENABLE
       reset                                                                             reads 3 at the start, from its
                                                                                         random initial value, and after both
                                                                                         resets
P3     The group-count clear after reset    ``gr_nhop_upd.sv``      ``reset_values``     Caught, 959 failed checks, from the
       stops one group short, so group                                                   first lookups through group 4095 on
       4095 keeps its count
P4     An error found at a body beat is     ``gr_cmd_decode.sv``    ``held_beats``       Caught. The model reports a completion
       no longer held for the last beat,                                                 without a command for the route add
       only one found at beat 0                                                          of three beats, and the command
                                                                                         checker's assertion
                                                                                         ``a_no_extra_completion`` stops the
                                                                                         run at its second completion
P5     The member add reports Group full    ``gr_nhop_upd.sv``      ``group_limits``     Caught, 7,761 failed checks, from the
       at 127 members instead of 128                                                     add of member 128 on
P6     The slot compare leaves out the      ``gr_acl_pkg.sv``       ``acl_exact``        Survived the test as it was, with
       protocol                                                                          7,002 passed and 0 failed. Caught by
                                                                                         the added stash step, where the ACL
                                                                                         checker's assertion ``a_count_rule``
                                                                                         stops the run after every earlier
                                                                                         step has passed
P7     A counter read takes its snapshot    ``gr_cnt.sv``           ``acl_counter_ids``  Caught, 10 failed checks, every
       bank from identifier bits 3 to 1                                                  counter read from the first on
       instead of 2 to 0
P8     A rule insert checks its identifier  ``gr_cmd_decode.sv``    ``acl_limits``       Caught, 130 failed checks. The inserts
       against 14 bits instead of 15, so                                                 of 32,765 to 32,767 complete with Bad
       16,384 and up fail with Bad field                                                 field, and the keys and counter reads
                                                                                         at those rules fail
P9     A delete checks Stage full before    ``gr_aclupd.sv``        ``acl_order``        Survived the test as it was, with
       it finds that the identifier's                                                    1,076 passed and 0 failed. Caught by
       delete is already staged                                                          the added step with 2 failed checks,
                                                                                         because the second delete completes
                                                                                         with Stage full
P10    The last group of a single-port      ``gr_ram_sp.sv``        ``node_group``       Caught, 4,514 failed checks. The
       tile tree leaves out its first row                                                lookups under the second group of the
                                                                                         level-1 node control copy miss
P11    ERR_COUNT wraps to 0 instead of      ``gr_csr.sv``           ``csr`` (unit)       Caught, 18 failed checks from the
       holding at 0xFFFFFFFF                                                             saturation cases on
P12    The decoder's frame state is left    ``gr_cmd_decode.sv``    ``reset_command``    Caught, 10 failed checks and then the
       out of the reset                                                                  cycle watchdog. The first command
                                                                                         after reset completes out of order
                                                                                         and a completion arrives without a
                                                                                         command. ``top_reset`` fails on the
                                                                                         same copy with 4 failed checks
=====  ===================================  ======================  ===================  =======================================

The files are in ``rtl/cmd`` (``gr_cmd_decode.sv``, ``gr_csr.sv``),
``rtl/nhop``, ``rtl/acl``, ``rtl/cnt`` and ``rtl/prim``. P3 already fails in
the first round, because group 4095 starts with the random count of its RAM
word, and it fails again after each reset.

P6 and P9 showed two gaps, and each test gained a step at its end. In
``acl_exact``, a key one off in a hashed field hashes to other buckets, so
apart from a hash collision it can meet a rule of the field's value only in
the stash, which every key of the table is compared with. The test had at
most two rules of one hashed key, too few to need the stash. Its new
last step inserts twelve rules of one hashed key, of which at least four
must sit in the stash, and sends each rule's key with the protocol, the
source port or the destination port one off. In ``acl_order``, the delete of
a withdrawn insert fails when its identifier is looked up, before the stage
is checked, so the test never reached the order of Not found and Stage full
for an identifier that is still present. Its new last step stages the
deletes of two live rules, fills the stage with withdrawn inserts, and
expects Not found for a second delete of one of them and Stage full for the
first delete of another. Both survivals are runs of the tests as they were,
and both kills are runs of the tests with their new steps. The passing
counts of ``acl_exact`` and ``acl_order`` given above include the new steps.

Continuous integration
----------------------

``bash .ci/run`` installs what is missing and then runs ``make ci``. Every
check is a make target of its own: lint, elab, every unit and top-level
test, every SymbiYosys task (``formal-<file>.<task>``, for example
``formal-gr_alloc.prove``), the mutants of each catching test
(``mutants-<test>``, for example ``mutants-build``) and the coverage report.
``make ci`` runs them with ``CI_JOBS`` jobs on one make jobserver.

The steps form chains. Each top-level testbench variant with its tests is
one chain (``ci-chain-top_tiles``, ``ci-chain-top_acl``, ``ci-chain-top``,
``ci-chain-top_pool``), and so is each catching unit test with its mutant
step (``ci-chain-unit_build``, for example). Every chain runs in a make of
its own, so a test starts as soon as its testbench is built and a mutant
step as soon as its baseline test has ended. A single make would pass over
a goal whose prerequisites were still being built and take it up only when
its scan of the goal list came round to it again, after it had started
every later goal. The chains start longest first: the tile-model,
route-ACL and route chains, the rebuilder chain, the other two rebuilder
tests and the allocator proofs. The other chains and the short steps fill
the cores that remain. Before the chains start, ``make ci`` generates the
route tables that several chains read. The coverage step runs once every
chain has ended, because it only merges the data files of the test steps.
The mutant runner takes further jobs from the make jobserver as they come
free. Without a jobserver it runs ``MUTANT_JOBS`` at a time.

Each top-level testbench variant (route, route-ACL, small pools and tile
models) is built once and shared by all of its tests. Every variant is
built with coverage, so their test runs are also the coverage runs and no
top-level test runs twice. A unit testbench is built once by its
test target and reused by the seeds and parameter sets of that target. A
mutant step starts when the steps of the tests that its rows run against
(the table's run column) have ended, and takes their results as its
baselines, so no unit test runs twice on the unmodified sources. Each mutant runs the same make target in a copy of the sources, so
its build and run commands are exactly those of the baseline. Every mutant
needs its own model build, because its RTL differs, but ccache serves every
generated C++ file that the fault leaves unchanged. The cache is kept in
``build/ccache``, so a run on a clean clone starts with an empty cache.

A mutant is killed only when its test fails through its own checks or its
cycle watchdog. A build error, a crash, or a run stopped by the
``MUTANTS_TIMEOUT`` limit is no kill, and it fails the mutant step like an
unwaived survivor does. The limit is a safety net, and every unit testbench
must end a hung run with its own watchdog well before it.

A step passes only when its command exits with status 0. A missing tool, a
crash, a time-out or a proof that ends undecided makes the command exit with
another status, so the step fails. A step that cannot start because the
testbench it needs failed to build leaves no status and is reported as
failed. Each step writes its log, its exit status and its run time to
``build/results/<step>.log``, ``.status`` and ``.time``. You will see one line
per step as it ends, then one line per step from the summary, and a closing
line with the counts, for example ``64 passed, 1 failed``. ``make ci`` fails
when any step failed, apart from tests listed in ``dv/known_failures.txt``.

Verilator builds are the largest users of memory. The wrapper
``.ci/bin/verilator``, which the makefile puts first on the path, lets only
``VERILATOR_SLOTS`` builds run at a time and holds the slot until the C++
build of the model is done. One top-level model built with ``-j 2`` needs
2.5 GB at its peak. A build that waits for a slot hands its make job back to
the jobserver of the calling make, so that another step runs meanwhile, and
takes a job again once it holds the slot. The wrapper builds the model code
at ``-O1`` unless the recipe names its own level. At ``-O0`` the rebuilder
testbench compiles about twice as fast but runs several times slower, so
``-O1`` is kept. The rebuilder testbench is verilated with
``-fno-inline-funcs-eager`` instead, which cuts its generated C++ from
129 MB to 75 MB and its compile time by about a third. The tile-model
testbench is built at ``-Og``, which saves more compile time than its tests
lose, because the build of its 375 MB of model C++ takes most of its CPU
time. The four top-level testbenches and the RAM unit test compile their
model code in 8 files (``--output-groups``), because each generated file
would otherwise load the precompiled header of about 190 MB on its own. The
top-level testbenches compile the
code that runs only once, at the start of a run (``OPT_SLOW``), at ``-O0``.
A recipe that names its own levels must keep ``OPT_SLOW`` different from
``OPT_FAST``, because the two precompiled headers would otherwise share one
ccache entry and a mutant would miss on every object. In ``make ci`` the
wrapper deletes the object files and precompiled headers of each model once
it is linked (``VERILATOR_PRUNE``), because a run would otherwise leave
several GB of them and nothing links them again. Unless the recipe names
its own grouping, the wrapper passes ``--output-groups 0``. Without it Verilator concatenates the generated C++ into one file per
build job, which leaves one compiler busy with most of a large testbench and
defeats the compiler cache.

``make ci`` sizes its job counts from the cores that it may use
(``nproc``, which follows ``taskset``) and the available memory
(``MemAvailable`` in ``/proc/meminfo``). The time limits of the tests and
proofs are set for a run on two cores. You can change each of these
figures on the make command line.

===================  ==================  =====================================
Variable             Default             Meaning
===================  ==================  =====================================
``CI_CORES``         ``nproc``           Cores of ``make ci``
``CI_MEM_GB``        MemAvailable        Available memory of ``make ci``, in
                                         whole GB
``CI_JOBS``          ``CI_CORES``        Jobs of ``make ci``
``VERILATOR_SLOTS``  ``CI_MEM_GB`` / 3,  Verilator builds at a time, at least 1
                     at most
                     ``CI_CORES``
``JOBS``             2                   C++ compile jobs of one Verilator
                                         build
``TOP_JOBS``         ``JOBS``            C++ compile jobs of each top-level
                                         testbench build
``CI_TOP_JOBS``      ``CI_CORES`` / 2,   ``TOP_JOBS`` in ``make ci``
                     at least 2
``TEST_TIMEOUT``     7200                Seconds before a test is stopped and
                                         fails
``FORMAL_TIMEOUT``   3600                Seconds before a proof is stopped and
                                         fails
``MUTANTS_TIMEOUT``  ``TEST_TIMEOUT``    Seconds per mutant, its wait for a
                                         build slot included
``MUTANT_JOBS``      ``CI_JOBS``         Mutants run at a time by one mutant
                                         step
===================  ==================  =====================================

To rerun a single step, call its target, for example
``make formal-gr_order.lane0`` or ``make test-top_random1``. ``make formal``
runs every proof, and ``make -j8 formal`` runs them in parallel.

Run times
~~~~~~~~~

The table gives the wall and CPU seconds of every step and of the four
top-level testbench builds (``build-<variant>``) from two clean-clone runs
of ``bash .ci/run`` with an empty HOME on the same sources, one on eight
cores with nothing else running and one held to two cores with ``taskset -c
0,1``. ``make ci`` prints these columns as its closing table. A unit test's
time includes its own model build. The wall time of a step includes its
wait for a Verilator build slot, and the CPU time counts only the
processes of the step. The same step took more CPU time on eight busy
cores than on two (``tiles_lookup`` used 288 CPU seconds in the eight-core
run and 234 in the two-core run), and the cause was not measured. Steps are sorted by their CPU time on eight cores.

==============================  =============  =============  =============  =============
Step                            Wall, 8 cores  CPU, 8 cores   Wall, 2 cores  CPU, 2 cores
==============================  =============  =============  =============  =============
``build-top_tiles``             870            857            787            785
``build-top_acl``               791            809            743            742
``mutants-build``               586            604            503            503
``build_model``                 525            513            427            428
``build_lat``                   503            496            415            417
``build``                       501            486            422            421
``mutants-alloc``               373            454            439            434
``build-top``                   425            425            380            385
``top_cover_v6``                423            404            373            373
``perf_acl``                    445            397            333            332
``formal-gr_alloc.prove``       401            387            330            330
``acl``                         359            352            298            289
``mutants-acl``                 151            303            239            256
``tiles_lookup``                327            288            234            234
``build-top_pool``              236            282            251            239
``cmd``                         244            277            246            227
``top_cover_v4``                250            232            218            217
``mutants-ram``                 168            230            220            240
``elab``                        196            225            182            196
``mutants-cmd``                 136            206            165            168
``lookup``                      217            205            174            175
``tiles_churn``                 219            191            119            119
``aclupd``                      187            179            162            159
``aclupd_lat5``                 174            178            170            170
``alloc``                       166            167            203            182
``mutants-walk``                119            167            135            148
``top_cover_stall``             172            163            156            155
``formal-gr_cuckoo.cover``      142            151            119            123
``aclupd_lat1``                 154            149            135            136
``top_blocks_v6``               151            147            133            133
``top_blocks_v4``               148            141            118            118
``walk``                        133            131            129            128
``formal-gr_alloc_node.prove``  128            128            113            112
``ram``                         133            128            116            115
``perf``                        163            123            107            107
``top_acl_lookup``              121            115            104            104
``tiles_acl_commit``            132            113            93             93
``mutants-lookup``              88             112            88             95
``mutants-aclupd``              103            109            114            105
``tiles_node_group``            80             77             55             55
``aclupd_smoke``                77             75             70             70
``formal-gr_cuckoo.moves``      56             55             49             49
``mutants-prim``                39             54             33             37
``tiles_random``                64             53             37             36
``top_blocks_cover``            48             48             48             48
``top_acl_random1``             47             43             42             42
``lint``                        39             39             29             29
``mutants-nhop_upd``            35             39             26             27
``nhop_upd``                    38             37             29             30
``tiles_ecmp_race``             42             37             18             19
``top_pool_drain_level2``       36             36             29             28
``top_lookup``                  38             35             26             26
``formal-gr_overlap.cover``     34             34             29             29
``top_acl_fill``                34             34             32             32
``top_cover_reset``             35             34             36             36
``top_group_limits``            34             33             30             30
``formal-gr_cuckoo.prove``      32             32             26             26
``top_acl_commit``              34             32             24             23
``cnt``                         30             29             25             25
``prim``                        27             28             23             22
``top_acl_counters``            28             28             23             23
``top_pool_drain``              29             28             22             21
``top_pool_split32``            25             25             18             18
``top_route``                   26             25             20             20
``formal-gr_overlap.prove``     25             24             22             21
``top_acl_reset``               20             20             19             20
``top_acl_commit_race``         17             17             13             13
``top_acl_limits``              17             17             17             17
``top_dense``                   18             17             16             16
``formal-gr_order.lane0``       16             16             16             16
``formal-gr_order.lane1``       15             16             16             16
``top_acl_generation``          18             16             17             15
``top_acl_reset_traffic``       16             16             14             13
``top_fill``                    15             15             13             13
``top_pool_churn``              14             15             11             12
``top_acl_exact``               14             14             13             12
``top_errors``                  14             14             12             12
``formal-gr_alloc.cover``       14             13             10             10
``formal-gr_epoch``             13             13             12             13
``top_random2``                 15             13             12             11
``top_reset_command``           13             13             12             12
``top_acl_stage``               12             12             10             10
``top_acl_stash_race``          12             12             11             11
``top_pool_refill``             12             12             10             10
``top_random1``                 12             12             10             11
``top_random3``                 14             12             9              9
``top_acl_order``               10             10             8              8
``top_acl_stash``               11             10             9              9
``top_acl_stash_moves``         11             10             9              9
``mutants-cnt``                 7              9              7              6
``top_acl_ranges``              10             9              7              7
``top_acl_counter_ids``         9              8              6              6
``top_acl_actions``             7              7              7              7
``top_acl_edges``               6              7              5              5
``top_acl_priority``            7              7              6              6
``top_acl_smoke``               7              7              6              5
``top_acl_discard``             6              6              5              5
``top_ipv4_upper``              7              6              5              5
``top_reset``                   6              6              6              6
``top_acl_tuple``               5              5              5              4
``top_barrier``                 5              5              5              5
``top_hash_change``             6              5              6              5
``top_pool_exhaust``            5              5              4              4
``top_reset_values``            4              5              5              4
``csr``                         5              4              3              3
``formal-gr_alloc_node.cover``  4              4              4              4
``top_acl_registers``           4              4              5              4
``top_ecmp``                    4              4              4              4
``top_fanout``                  4              4              3              3
``top_init_time``               4              4              3              3
``coverage``                    3              3              3              3
``formal-gr_order.cover``       3              3              3              3
``formal-gr_walk_addr.level0``  3              3              2              2
``top_ecmp_race``               3              3              2              3
``top_held_beats``              3              3              3              3
``top_pool_limbo``              3              3              2              2
``top_pool_v6_path``            3              3              2              2
``top_ready_valid``             4              3              3              3
``formal-gr_credit.lane1``      2              2              2              1
``formal-gr_walk_addr.cover``   2              2              1              1
``formal-gr_walk_addr.level1``  2              2              2              2
``top_field_limits``            2              2              2              2
``top_registers``               2              2              2              1
``top_smoke``                   2              2              2              2
``top_unsupported``             2              2              2              2
``formal-gr_credit.lane0``      1              1              1              2
``formal-gr_credit.ready``      1              1              1              1
Total                           12298          12534          10955          10949
==============================  =============  =============  =============  =============
