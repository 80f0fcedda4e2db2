Table model
===========

The route tables, churn traces and key streams that the testbench uses are
generated on named seeds. A generated table stands for the FIB of a
core-router line card with one large Internet VRF, a few large VPN VRFs and
about a thousand small ones, 1,048,576 IPv4 and 262,144 IPv6 routes in all.
An encoding model builds the stride-8 trie of such a table exactly as the
Trie format specification lays it out, counts the pool words per level
against the run-memory target, and writes table images for backdoor-loaded
tests. A pure-Python lookup over the image checks the encoder against plain
longest-prefix match.

You run the scripts with ``python3`` from the repository root. They need
NumPy and nothing else and print their progress as they run. The commands
on this page write every output under ``build/gen``. Large files are
generated at test time and are never committed.

Two make targets run the scripts for figures on this page. ``make
encoding`` generates and encodes ``full_table_a``, and ``make perf_loaded``
generates the same table with its image, allocation file and churn trace
for the loaded-table run. The key generator, the statistics script, the
self-check and every other seed or option are run by no make target. Each
figure below that comes from such a run gives the script and its
arguments.

=========================  ==============================================  =================================
Script                     Purpose                                         Output
=========================  ==============================================  =================================
``dv/gen/table.py``        Route tables                                    Route list, group list
``dv/gen/churn.py``        Route add and delete traces                     Command list, final route list
``dv/gen/keys.py``         Lookup key streams                              Key file, expected results
``dv/gen/encode.py``       Trie encoding, pool sizes and table images      Report, table image
``dv/gen/check_image.py``  Self-check of the encoder                       Pass and fail counts
``dv/gen/routes.py``       Statistics of a route list                      Report
=========================  ==============================================  =================================

Every script exits with a non-zero status when it fails.

Seeds
-----

A seed is a readable name, such as ``full_table_a`` or ``churn_a``. The
NumPy generator is seeded with the first eight bytes of the SHA-256 digest
of the name, read little endian. A name therefore gives the same output on
every machine with the same NumPy release.

Route tables
------------

.. code-block:: sh

   python3 dv/gen/table.py --seed full_table_a --out build/gen/full_table_a.routes

``--size`` selects one of the sizes below, and ``--ipv4``, ``--ipv6`` and
``--vrfs`` override them. Three further options vary the placement model for
sensitivity runs. They default to the values given in this section.

==========  ===========  ===========  ======
Size        IPv4 routes  IPv6 routes  VRFs
==========  ===========  ===========  ======
``full``    1,048,576    262,144      1,024
``medium``  65,536       16,384       64
``small``   2,048        512          16
==========  ===========  ===========  ======

Basis
~~~~~

The figures below are taken from public BGP table reports. Every other
figure in this section is an assumption of the model.

==============================================  =========================================  =========================================
Source (title)                                  Figure used                                Use in the model
==============================================  =========================================  =========================================
AS6447 BGP Routing Table Analysis Report        1,034,991 FIB entries, average prefix      IPv4 length mix, and about 22 routes per
(bgp.potaroo.net)                               length 22.92, 72.5% of the IPv4 address    advertised /16 (1,034,991 entries over
                                                space advertised                           0.725 x 65,536 /16s)
AS6447 IPv6 BGP Table Data (bgp.potaroo.net)    226,415 FIB entries, average prefix        IPv6 length mix, and a reference for
                                                length 43.24, 58.2% of the entries are     how nested the generated tables are
                                                more-specifics of an aggregate
Visibility of Prefix Lengths in IPv4 and IPv6   /24 is the majority IPv4 length, and /32   Shape of both length mixes
(RIPE Labs)                                     and /48 are the huge majority in IPv6
IPv4 Address Allocation and the Evolution of    70% of the prefixes come from 10% of the   Uneven route counts per block
the BGP Routing Table                           allocated blocks
==============================================  =========================================  =========================================

Note that the public tables are the global Internet table. A line card also
carries VPN routes, so the generated tables have more routes longer than /24
(IPv4) and /48 (IPv6), and their mean lengths are slightly longer.

VRF spread
~~~~~~~~~~

VRFs 0 to 5 are large and hold 40%, 12%, 8%, 6%, 5% and 4% of the routes of
each family. VRF 0 stands for the Internet table. The other 1,018 VRFs share
the remaining 25% with log-normal weights (sigma 1.0), so most of them hold a
few hundred routes and some a few thousand. Every VRF has at least one IPv4
route, and about 20% of the small VRFs have no IPv6 routes. In the sizes
with fewer VRFs, one VRF in eight is large, up to six.

Each small VRF has a default route in each family with probability 0.3. The
large VRFs have none.

Prefix lengths
~~~~~~~~~~~~~~

Lengths are drawn per route from the mix below. The exact shares per length
are in ``IPV4_SHARE`` and ``IPV6_SHARE`` of the generator.

=============  =======  =============  =======
IPv4 lengths   Share    IPv6 lengths   Share
=============  =======  =============  =======
/8 to /15      0.41%    /19 to /31     5.32%
/16            1.32%    /32            12.81%
/17 to /18     2.13%    /33 to /39     8.87%
/19            2.54%    /40            5.91%
/20            4.06%    /41 to /43     1.97%
/21            4.56%    /44            7.88%
/22            11.66%   /45 to /47     6.40%
/23            9.63%    /48            41.38%
/24            57.80%   /49 to /63     3.65%
/25 to /31     5.27%    /64            3.94%
/32            0.61%    /65 to /128    1.87%
Mean           23.18    Mean           45.09
=============  =======  =============  =======

Placement
~~~~~~~~~

Routes are placed under allocated blocks rather than uniformly. A block is a
/16 for IPv4 and a /32 for IPv6. Each VRF gets one block per 22 IPv4 routes
or per 8 IPv6 routes of block length or longer. Blocks get log-normal weights
(sigma 1.2, capped at ten times the mean), and each route of block length or
longer picks a block by weight. Blocks of the large VRFs lie in allocated
unicast space (IPv4 first bytes 1 to 223 except 10 and 127, IPv6 under
2001::/16 and the first sixteen /16s of 2400::/12, 2600::/12, 2800::/12,
2a00::/12 and 2c00::/12). Blocks of the small VRFs lie in private space
(10.0.0.0/8 for 80% of them, 172.16.0.0/12 for 15%, 192.168.0.0/16 for 5%,
and fd00::/8 for IPv6).

Inside a block, routes sit in windows, so that neighbouring prefixes are
adjacent. A block has one window plus one more per 12 expected routes on
average (Poisson), each starting at a random slot. A slot is a /24 (IPv4) or
a /48 (IPv6). A route picks a window and lies a random distance from its
start, exponential with a mean of 6 slots, aligned down to its length.
Routes longer than a slot lie in that slot, close to its start (exponential
with a mean of 3 units of their own size). Routes longer than /64 lie in one
/64 in the same way.

Half of the IPv4 /16 routes and 40% of the IPv6 /32 routes are the aggregate
of a block, and the others are standalone blocks elsewhere. Half of the
routes between block and slot length (/17 to /23, /33 to /47) lie in a window
and cover the routes near them. The other half lie anywhere in their block.
Routes shorter than a block cover one of the VRF's blocks with probability
0.2 and lie elsewhere in allocated space otherwise. Duplicate routes are
redrawn with their VRF and length.

Next hops and ECMP
~~~~~~~~~~~~~~~~~~

Each VRF has its own next hops, about the square root of its route count
(2 to 512), numbered from 0 upward VRF by VRF. Within a VRF a next hop of
rank r is chosen with a weight of about 1/r, so a few next hops carry most
routes. Each VRF has one ECMP group per 4,000 routes (at most 64), the large
VRFs at least one, and 30% of the small VRFs one. A group has 2 to 8 member
next hops of its VRF.

Every block has a home target, an ECMP group with probability 0.15 when its
VRF has groups. A route in a block takes the home target with probability
0.85, and otherwise a target drawn as above (a group with probability 0.1).
Routes shorter than a block always draw their target. A VRF default takes
the VRF's first next hop.

Measured properties
~~~~~~~~~~~~~~~~~~~

The generator prints the statistics of the table it writes, so ``make
encoding`` gives every row below but the last. The last row is printed
only by ``python3 dv/gen/routes.py build/gen/full_table_a.routes``, which
reads a route list and prints the same statistics without the blocks. No
make target runs it.

=============================================  ==========  ==========
Property                                       IPv4        IPv6
=============================================  ==========  ==========
Routes                                         1,048,576   262,144
VRF defaults                                   294         315
Mean prefix length                             23.18       45.09
Routes in the largest VRF                      419,182     110,228
Share of routes in the 8 largest VRFs          75.4%       79.5%
VRFs with routes                               1,024       822
Routes with an ECMP target                     11.6%       12.0%
Blocks in use                                  49,127      50,200
Routes that share their block with another     99.3%       89.8%
Share of routes in the top 10% of blocks       42.5%       48.4%
More-specifics of another route in the VRF     74.3%       68.5%
=============================================  ==========  ==========

The tables are more nested than the public IPv6 table (58.2%
more-specifics), and the top 10% of blocks hold less than the 70% reported
for allocations. The blocks here are /16s and /32s, which cannot hold as
many routes as the largest allocations, so the two figures are not directly
comparable.

Route list
~~~~~~~~~~

The route list has one route per line, in decimal fields except the prefix.
Lines that start with ``#`` are comments. A VRF default is a route of length
0 with a zero prefix. The testbench reads a line with
``$fscanf(fd, "%d %d %h %d %d %d", ...)``.

=====  ==========  ===========================================================
Field  Name        Contents
=====  ==========  ===========================================================
1      vrf         0 to 1,023
2      family      0 for IPv4, 1 for IPv6
3      prefix      8 hex digits (IPv4) or 32 hex digits (IPv6), bits beyond
                   the length zero
4      length      0 to 32 or 0 to 128
5      ecmp        1 when the target is an ECMP group
6      target      Next-hop index, or group number below 4,096
=====  ==========  ===========================================================

The generator also writes a group list beside the route list, with the same
name and the extension ``.groups``. Each line holds a group number and one
member next hop, in decimal.

Churn traces
------------

.. code-block:: sh

   python3 dv/gen/churn.py --routes build/gen/full_table_a.routes --seed churn_a \
       --count 20000 --out build/gen/full_churn_a.cmds --final build/gen/full_churn_a.final.routes

A trace is a sequence of route commands on the loaded table. Every command
concerns an installed route of length /16 to /24 (IPv4) or /32 to /48
(IPv6), picked uniformly, so large VRFs get most of the churn.

=============  ======  ======================================================
Command        Share   Construction
=============  ======  ======================================================
New add        40%     A prefix in the block of the picked route, within 8
                       slots of it, with its length or a length drawn
                       uniformly from the churn range. It takes the picked
                       route's target with probability 0.7, and otherwise
                       another target of the VRF. When the prefix is already
                       installed, the add replaces it
Replacing add  20%     The picked route with another target of its VRF
Delete         40%     The picked route
=============  ======  ======================================================

The generator keeps the route set as the trace goes, so every delete removes
a route that is installed at that point. A delete carries the target and
length of the longest installed route in the same VRF that covers the
deleted one, found by plain longest-prefix match. When only the VRF default
or nothing covers it, the covering length is 0 and the covering target
fields are 0, because an empty leaf carries no target. A delete whose route
is completely hidden under longer routes finds no entry of its length, so
its completion must have the no-change bit set. The trace marks these
deletes. ``--final`` writes the route list after the last command.

Each line is one command, and the testbench reads it with
``$fscanf(fd, "%h %d %d %h %d %d %d %d %d", ...)``.

=====  ============  =======================================================
Field  Name          Contents
=====  ============  =======================================================
1      opcode        ``01`` route add, ``02`` route delete (hex)
2      vrf           0 to 1,023
3      family        0 for IPv4, 1 for IPv6
4      prefix        8 or 32 hex digits
5      length        Prefix length
6      ecmp          Add: target ECMP flag. Delete: covering ECMP flag
7      target        Add: target index. Delete: covering target index
8      cover_length  Delete: covering length. Add: 0
9      no_change     Delete: 1 when the completion must report no change.
                     Add: 0
=====  ============  =======================================================

Key streams
-----------

.. code-block:: sh

   python3 dv/gen/keys.py --routes build/gen/full_table_a.routes --seed keys_a \
       --count 200000 --out build/gen/full_keys_a.keys --expect build/gen/full_keys_a.expect

A key stream mixes IPv4 (60%) and IPv6 (40%) keys of three kinds.

==========  ======  ==========================================================
Kind        Share   Construction
==========  ======  ==========================================================
Route hit   70%     A route chosen either in a uniformly chosen VRF or at a
                    uniformly chosen length (half each), so every length of
                    the table and every VRF is reached. The destination is in
                    the route with random host bits, its first address (10%)
                    or its last address (10%)
Default     15%     A random destination in a VRF with a default, retried up
                    to 8 times until no route covers it
Miss        15%     A random destination in a VRF without a default, retried
                    in the same way
==========  ======  ==========================================================

The key file has one 400-bit key per line as 100 hex digits, in the key
format of the interface specification. The source address, ports, protocol
(6, 17, 1, 47, 50 or 58), DSCP, priority and packet length (64 to 9,000) are
random, and the reserved bits are zero. ``--expect`` writes the expected
route result of each key as five decimal fields: status, length, ECMP flag,
target and default flag. For an ECMP target the result names the group, and
the testbench resolves the bucket.

Trie encoding model
-------------------

``make encoding`` measures the full-size table with these two commands:

.. code-block:: sh

   python3 dv/gen/table.py --seed full_table_a --out build/gen/full_table_a.routes
   python3 dv/gen/encode.py --routes build/gen/full_table_a.routes

The model builds the trie of each family for all VRFs at once, level by
level, with NumPy. A node of level l exists for every VRF and value of the
top 8 l address bits under which a route longer than 8 l lies. This is the
state that the collapse rule leaves after any sequence of commands, because
a node without such a route is one leaf of length 8 l or less. At every
level the model expands the nodes to 256 entries, paints the routes that end
at the level, shortest first, over the leaf pushed down from the parent
entry, then records the leaf under each child entry as the child's pushed
leaf and replaces it with the child pointer. A node of up to 8 runs is
sparse. A node of more runs is dense and takes the head and tail blocks of
the Trie format specification (section Node words), in whole buddy blocks.
IPv4 and IPv6 nodes share the pools of each level.

The report lists per level the nodes, the dense nodes and those of them
with a tail block, the largest run count, the runs of dense nodes, the run
words in head and tail blocks, and the run words that one block of
``2 ** ceil(log2(runs))`` per node would take. Beside them are the package
depths (NODE_DEPTH and RUN_DEPTH, read from ``rtl/pkg/gr_pkg.sv``) and the
depths that the model proposes for this table by the rule of the Trie
format specification (section Pool sizes). The totals are per lane copy,
with run words of 26 bits, node words of 303 bits and root entries of
322 bits. A line names every level whose nodes or run words exceed the
package depths, and the run pools of the package are checked against
56 Mbit. The last line is PASS when the run memory is at most 85% of
56 Mbit (49,912,217 bits) and MISS otherwise. The script exits with 0 when
the run memory passes and the table fits the package pools, 2 otherwise,
and 1 on an error.

Results
~~~~~~~

``make encoding`` gives these counts for ``full_table_a``. The last two
columns are the run words with head and tail blocks and with one block per
node.

=====  =======  ======  ======  ====  ==========  =========  =========
Level  Nodes    Dense   Tails   Max   Dense runs  Run words  One block
                                runs
=====  =======  ======  ======  ====  ==========  =========  =========
0      1,846    1,035   1,030   225   14,893      16,504     20,880
1      9,374    3,062   2,961   166   104,163     111,859    158,288
2      55,688   36,274  34,508  245   1,254,673   1,361,948  1,788,208
3      106,510  798     797     17    7,697       7,906      12,784
4      27,473   7,718   7,398   68    117,276     125,384    170,048
5      66,052   10,604  10,432  30    115,754     121,539    173,600
6      23,938   0       0       6     0           0          0
7      15,856   0       0       6     0           0          0
8      4,941    0       0       2     0           0          0
9      4,941    0       0       2     0           0          0
10     4,941    0       0       2     0           0          0
11     4,941    0       0       4     0           0          0
12     4,397    0       0       2     0           0          0
13     4,397    0       0       3     0           0          0
14     3,894    0       0       4     0           0          0
15     3,343    0       0       4     0           0          0
Total  342,532  59,491  57,126        1,614,456   1,745,140  2,323,808
=====  =======  ======  ======  ====  ==========  =========  =========

The same run gives the memory per lane copy below.

================================================  ===============  ===================
Per lane copy                                     Bits             Share of 56 Mbit
================================================  ===============  ===================
Run memory used (head and tail blocks)            45,373,640       77.3%
Run memory target (85% of 56 Mbit)                49,912,217       85.0%
Run memory with one block per node                60,419,008       102.9%
Run memory without buddy rounding                 41,975,856       71.5%
Node memory used (root table 659,456)             103,887,314
Total memory used                                 149,260,954
Run pools at the package depths                   58,406,400       99.5%
Node pools at the package depths                  139,661,312
================================================  ===============  ===================

The run-memory target is met. IPv4 takes 1,406,871 run words and IPv6
338,269. Level 2, which holds mostly IPv4 /16 nodes, takes 78% of the run
words. Head and tail blocks add 8% to the runs of the dense nodes, where
one block per node added 44%. Node memory is larger than run memory,
because most nodes are sparse. The largest groups are the IPv4 /24 nodes
of level 3 and the IPv6 /40 nodes of level 5, which hold one or a few
longer routes each.

The table fits the package depths at every level. The package depths
match what the model proposes for ``full_table_a``, and level 2 holds
1.24 times the run words of the table.

No make target encodes a second seed. The two commands of ``make
encoding`` run by hand with ``--seed full_table_b`` and the file name
``build/gen/full_table_b.routes`` give 1,747,009 run words for
``full_table_b``, 45,422,234 bits (77.4%), also a pass. With one block per
node it gives 2,322,528 words (102.8%).

Sensitivity
~~~~~~~~~~~

The fit depends on the placement model, for which no public figure exists.
The runs below change one option of the generator on seed ``full_table_a``
and encode the result. No make target runs them. Each row comes from the
two commands of ``make encoding`` run by hand, with the option added to the
``table.py`` command, for example:

.. code-block:: sh

   python3 dv/gen/table.py --seed full_table_a --window-spread 3 \
       --out build/gen/full_table_a_window-spread_3.routes
   python3 dv/gen/encode.py --routes build/gen/full_table_a_window-spread_3.routes

The encoder exits with 2 for the row that misses the target.

==========================  ===============  ================  =========  ======
Generator option            Run memory bits  Share of 56 Mbit  One block  Result
==========================  ===============  ================  =========  ======
None (model above)          45,373,640       77.3%             102.9%     PASS
``--window-spread 3``       39,524,264       67.3%             89.4%      PASS
``--window-spread 12``      50,662,638       86.3%             114.8%     MISS
``--block-sigma 2.0``       39,977,132       68.1%             91.2%      PASS
``--home-share 0.95``       44,182,138       75.2%             99.8%      PASS
``--home-share 0.7``        46,970,690       80.0%             106.6%     PASS
==========================  ===============  ================  =========  ======

With ``--block-sigma 2.0`` the generator reports that the top 10% of
blocks hold 58.0% of the IPv4 routes and 64.1% of the IPv6 routes, closer
to the figure reported for allocations. Only the widest placement window
misses the target. Every variant fits the package depths.

Table images
------------

.. code-block:: sh

   python3 dv/gen/encode.py --routes build/gen/medium_table_a.routes \
       --image build/gen/medium_table_a.image

With ``--image`` the encoder also writes the table in the image format of
the Trie format specification. Nodes get indices from 0 upward per level,
IPv4 nodes first, and the level-0 node of {family, VRF} is its root entry.
Dense nodes get their head and tail blocks from a simple allocator that
places all blocks of a level largest first, one after another, so that
every block is aligned to its size without gaps. The image holds an ``R``
record for every one of the 2,048 root entries, an ``N`` record per node
of levels 1 to 15, a ``U`` record per run word in use, and an ``H`` record
per next hop that a route, a default or a group member uses. The next-hop
data are a hash of the index and the seed name ``next_hop_data_a``
(``--data-seed``). The image holds no ECMP buckets, so a test that loads it
adds the members of the group list with ECMP commands. With ``--alloc``
the encoder also writes the allocation file of the image, a ``C`` record
per level and a ``B`` record per head and per tail block. ``make
perf_loaded`` writes the full-size image and its allocation file in this
way, which takes about 12 s (``python3 dv/gen/encode.py --routes
build/gen/full_table_a.routes --image build/gen/full_table_a.image --alloc
build/gen/full_table_a.alloc``, timed as in Run times).

Loaded table
~~~~~~~~~~~~

``make perf_loaded`` generates ``full_table_a`` with its churn trace
(2,000 commands on seed ``loaded_churn_a``), loads the image and its
allocation file by backdoor and runs the churn with keys at two per clock.
The figures below are from a run on the sources with the RAM latencies
of the tile-group wrappers, the node free lists at their derived latency
and the rebuilder waiting for each control read by its level's latency.

===========================================  ======================================
Step                                         Result
===========================================  ======================================
Load                                         1,311,329 routes, 1,972,855 image
                                             records, 340,686 nodes and 1,745,140
                                             run words in the allocator
Allocator use counts read back               Match the allocation file at every
                                             level
Route command time over the churn            106 cycles on average (target 960)
Key port bubbles over 212,001 churn cycles   0 on either lane
Sample lookups                               20,000 before and 20,000 after the
                                             churn
Checks                                       935,098 passed, 0 failed
Latency                                      86 cycles on both lanes and families
Run time and memory                          40 minutes (35 minutes of CPU time
                                             on a shared machine), 0.3 GB resident
===========================================  ======================================

Self-check
----------

.. code-block:: sh

   python3 dv/gen/table.py --seed small_table_a --size small --out build/gen/small_table_a.routes
   python3 dv/gen/table.py --seed medium_table_a --size medium --out build/gen/medium_table_a.routes
   python3 dv/gen/check_image.py dv/tests/cases/*.routes build/gen/small_table_a.routes \
       build/gen/medium_table_a.routes

No make target runs the self-check. It encodes each route list into an
image under ``build/gen`` (or reads the image given with ``--image``) and
parses it back. It walks the image the way a lookup does: the root entry,
then per level the sparse run starts or the dense popcount and the run
word, until a leaf. It compares the
result with plain longest-prefix match over the route list for 20,000
destinations per table (``--count``), 60% of them inside a route (including
its first and last address), 20% random in a VRF with routes and 20% random
in any VRF. It also checks that every dense node has more than 8 runs, a set
bitmap bit 0, the head order of its run count, aligned head and tail blocks
and a zero tail base when it has no tail, that sparse starts increase and the
unused bits are zero, that every next hop has an ``H`` record, and the node
counts stated in a route list as ``# expect nodes <level> <count>`` or
``# expect dense <level> <count>``. With ``--alloc`` it checks that the
allocation file names exactly the head and tail blocks of the image, without
overlap, and node indexes from 0 up. The block sizes and run addresses are
worked out in the self-check itself, not taken from the encoder. It ends
with ``N passed, M failed`` and exits with 1 when anything failed.

These runs of the self-check end as follows.

================================================  =========================
Route lists given to ``check_image.py``           Result
================================================  =========================
The four cases, ``small_table_a`` and             120,000 passed, 0 failed
``medium_table_a`` (the command above)
``build/gen/full_table_a.routes`` and             40,000 passed, 0 failed
``build/gen/full_churn_a.final.routes`` (the
churn trace example above)
``build/gen/full_table_a.routes`` with            20,000 passed, 0 failed
``--image`` and ``--alloc`` of its full-size
image (the Table images section)
================================================  =========================

The committed cases cover the corners of the format.

==========================  ===================================================
Case                        Contents
==========================  ===================================================
``collapse_rule``           Two /17 halves of a /16 with one next hop, a /16
                            with an equal /24 and with equal /17 halves, and
                            the IPv6 equivalent. Every such node must remain
``default_routes``          A VRF with only a default, a default with two /1
                            routes, an IPv6 default with ::1/128 (a node at
                            every level), and a /1 without a default
``run_limits``              Nodes of 8 runs (sparse), 9, 256 and 18 runs
                            (dense), next hop 65,535 and group 4,095
``nested_lengths``          Prefixes nested across every level boundary in
                            VRF 1,023, with a default
==========================  ===================================================

Run times
---------

No make target times the scripts. The times below were measured by running
each command of this page under ``/usr/bin/time``, limited to two cores
with ``taskset``, while other jobs kept the load average of the 8-core
machine at 3 to 5. They are for the full size unless noted. ``make
encoding`` runs the first two steps.

===========================================================  ==========
Step                                                         Time
===========================================================  ==========
Table generation                                             10 s
Encoding model                                               8 s
Encoding with the table image and its allocation file        12 s
Statistics of a route list (``routes.py``)                   16 s
Churn trace of 20,000 commands                               16 s
Key stream of 200,000 keys                                   23 s
Self-check of the cases and the small and medium tables      4 s
Self-check of the full-size table and its churned version    38 s
===========================================================  ==========
