Timing on ASAP7
===============

Timing is checked after synthesis by the stock OpenROAD flow for ASAP7, from one configuration (``syn/config.mk``) and one constraint file (``syn/constraint.sdc``). Setup is checked at the slow corner (WC) and hold at the fast corner (BC), with the clock at 2.604 ns (384 MHz). The same flow takes a unit, a RAM tile tree or the whole block as top.

To synthesize and time one unit, run::

   make synth UNIT=gr_walk

To place the unit as well and time it after placement, run ``make place-unit UNIT=gr_walk``. The flow needs ``FLOW_HOME`` to point at the OpenROAD flow scripts and writes into ``build/syn/`` (``BUILD=<folder>`` moves it). The summary and the worst paths are in ``build/syn/reports/asap7/<unit>/base/1_synth_timing.rpt``, or ``3_place_timing.rpt`` after placement. For a unit that contains RAM tiles, the summary also gives the worst setup slack into each kind of tile pin (lines that begin with ``tile``).

Before the synthesized netlist is timed, a buffer is placed on every port, and ``repair_design`` resizes the drivers that break the slew, capacitance or fan-out limit (24), with no wire load. The buffers column of the results counts the port buffers. Without placement the repair builds no buffer tree, so a net that reaches thousands of pins keeps its full load and shows a slack that placement would change. Wire delay is not included either, so the figures are optimistic for long nets.

Tops
----

A unit whose ports are interfaces is taken as top directly, and its interface signals become flat ports. The other tops are thin wrappers in ``syn/``.

.. list-table::
   :header-rows: 1

   * - UNIT
     - Top
   * - gr_walk
     - gr_walk_syn, LEVEL = 1
   * - gr_crc32
     - gr_crc32_syn, DATA_W = 320, with registered inputs and output
   * - gr_lkfe
     - gr_lkfe_syn
   * - gr_nhop_lane
     - gr_nhop_lane
   * - gr_nhop
     - gr_nhop
   * - gr_cmd_decode
     - gr_cmd_decode
   * - gr_cmd
     - gr_cmd
   * - gr_alloc_buddy
     - gr_alloc_buddy_syn, sized for the deepest run pool
   * - gr_alloc
     - gr_alloc
   * - gr_build
     - gr_build_syn
   * - gr_pool
     - gr_pool, LEVEL from ``POOL_LEVEL`` (2 by default)
   * - gr_acl, gr_aclupd, gr_cnt
     - the unit of the same name, from ``rtl/gr_fib_acl.f``
   * - gr_run_pair
     - gr_ram_1r1w_pack, two banks of the level-2 run pool (210,944 rows of 26 bits each)
   * - gr_node_lane
     - gr_ram_1r1w, one lane copy of the level-8 node pool (8,192 words of 303 bits)
   * - gr_run_pool, gr_run_pool_banks
     - gr_run_pool_syn, one lane copy of the level-2 run pool, packed or one wrapper per bank
   * - gr_fib
     - gr_fib, route build (ACL_EN = 0)
   * - gr_fib_acl
     - gr_fib, route-ACL build (ACL_EN = 1), from ``rtl/gr_fib_acl.f``
   * - gr_fib_small
     - gr_fib, route build with ``GR_SMALL_POOLS``

Port constraints
----------------

Every port has a minimum and a maximum delay, and no path is excluded from timing. A port between two units leaves 30% of the cycle to the other unit. A port that faces a RAM outside the unit is modeled with the figures of the ASAP7 fakeram and fakeregfile models, which are the same at every corner.

.. list-table::
   :header-rows: 1

   * - Port
     - Maximum delay
     - Minimum delay
   * - Input from another unit
     - 781 ps
     - 40 ps
   * - Output to another unit
     - 781 ps
     - 0 ps
   * - Input from a RAM read port
     - 220 ps
     - 220 ps
   * - Output to a RAM address, enable or write data
     - 50 ps
     - -50 ps

The 40 ps minimum is the clock-to-output of a register at the fast corner. The 220 ps is the RAM clock-to-output, and the 50 ps figures are its setup and hold times. Inputs are driven by a BUFx2 cell.

At the top (``gr_fib``) every port is of the first two kinds: the key and result streams of both lanes, the command and completion streams, the AXI4-Lite port, ``irq`` and ``rst``. They all get the 30% budget.

Results
-------

Slack is in picoseconds, and depth counts the cells on the worst path. Every row was produced by ``make synth UNIT=<unit>``.

.. list-table::
   :header-rows: 1

   * - UNIT
     - Cells
     - Macros
     - Buffers
     - Setup slack (WC)
     - Hold slack (BC)
     - Worst setup path
   * - gr_walk
     - 7,914
     - 0
     - 765
     - +1,010.8
     - +33.3
     - ``c3_partial`` to ``run_addr``, 29 cells. Register to register +1,345.6, ``c2_node`` to ``c3_tail``
   * - gr_crc32
     - 2,915
     - 0
     - 384
     - +1,670
     - +66.0
     - ``crc`` register to its port. The hash network itself has +2,055 (``data_q`` to ``crc``, 10 cells)
   * - gr_lkfe
     - 13,876
     - 0
     - 1,942
     - +184
     - +49.7
     - ``hash_seed`` to ``out0_token`` (bucket), 17 cells
   * - gr_nhop_lane
     - 7,701
     - 0
     - 4,429
     - +718
     - +25.1
     - ``in_token`` to ``bkt_re``, 22 cells
   * - gr_cmd_decode
     - 3,239
     - 0
     - 773
     - +471
     - +51.0
     - ``beat_data`` to ``dec_cmd``, 12 cells
   * - gr_cmd
     - 41,555
     - 0
     - 4,500
     - +817
     - +49.2
     - ``rst`` to ``cmd_tready``, 6 cells
   * - gr_build
     - 163,847
     - 0
     - 17,770
     - +218.1
     - +36.7
     - A register that ABC renamed, through a chain of 23 buffers, to ``alloc_retire_blk``, 30 cells. Register to register +787.2, into the run buffer
   * - gr_cnt
     - 231,431
     - 2,096
     - 213
     - +726.9
     - +13.5
     - ``rst`` to ``cmd_ready``, 5 cells. Register to register +1,679.6, 16 cells

Every unit above meets setup and hold, and their worst setup paths pass from an input port to an output port, where the 30% budgets of both neighbours apply together. An earlier ``gr_cnt`` failed setup by 14.2 ns, because one multiplexer on the sweep state drove the address of all 1,024 counter tiles. Each lane's counters are now cut into slices of 512 identifiers, and every slice registers its own address, enable and write data, so no register drives more than 16 tile pins. The extra write stage makes a counter read take 6 cycles from dispatch instead of 5. The following units have no figure yet. The runs of ``gr_nhop`` and ``gr_alloc`` were made by ``make synth UNIT=<unit>`` with ``NUM_CORES=2`` on a machine shared with other builds.

.. list-table::
   :header-rows: 1

   * - UNIT
     - State when it stopped
   * - gr_nhop
     - Stopped by its 45-minute limit after 31 minutes in ABC technology mapping, at about 1.3 GB, with the buckets packed. Coarse synthesis, with its check passes, took 14 minutes
   * - gr_acl
     - Stopped by its 45-minute limit in the SHARE pass of coarse synthesis, at 4.4 GB. An earlier run was ended by signal 9 after 20 minutes in the same pass, while the machine's memory was exhausted
   * - gr_aclupd
     - Stopped at the deadline after 20 minutes in ABC technology mapping
   * - gr_alloc
     - Stopped by its 45-minute limit in the optimization after the generic technology mapping of step 1_2 (pass 4.5), before ABC, at about 3 GB. The SHARE pass of coarse synthesis took about 25 of the 45 minutes
   * - gr_pool (LEVEL = 2)
     - Stopped by its 45-minute limit after 18 minutes in ABC technology mapping, at a sampled peak of 5.9 GB for Yosys and ABC together. The two check passes around the flattening took about 10 and 9 minutes, and coarse synthesis ended after 27 minutes. The level holds 17,920 fakeregfile_128x64 and 1,056 fakeram7_2048x39 tiles. ``gr_pool`` at levels 8 and 1 has a figure (see "Node and run pools" below)

The earlier run of ``gr_alloc_buddy`` failed setup by 11,062 ps on the address pins of its 400-tile chunk map, with the nets unbuffered. The chunk map is now split into banks of 256 chunks, each with its own registered address, so no register drives more than 16 tiles. ``make synth UNIT=gr_alloc_buddy`` then gave 81,114 cells and 409 macros, +727.5 ps setup at WC (``alloc_valid`` to ``alloc_ready``, 5 cells) and +14.7 ps hold at BC, with +1,273.8 ps on its register-to-register paths. That run started before the buffering step of ``syn/timing.tcl`` was added, so its buffer count is not recorded. ``gr_build`` did not finish technology mapping in 20 minutes in an earlier run. With the eight-entry stream it keeps one rebuilt run buffer instead of one per level, and its synthesis ended in 34 minutes. The figure in the table is for the rebuilder that writes a head and a tail block per dense node. Its synthesis took 17 minutes (25 minutes with the timing step, at a peak of 1.1 GB), and it has 9,820 more cells and 50.8 ps less setup slack than the rebuilder that wrote one block.

RAM tile trees
--------------

The RAM wrappers map an array of more than 4,096 bits to ASAP7 macros when ``GR_ASAP7_MACROS`` is defined: fakeregfile_128x64 tiles for ``gr_ram_1r1w`` and ``gr_ram_1r1w_pack``, and fakeram7_2048x39 tiles for ``gr_ram_sp``. Each tile row answers for 128 (or 2,048) words. Without ``GR_ASAP7_MACROS`` the wrappers are flop arrays with the same latencies, and every simulation uses them.

Each wrapper has two latency parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``WR_LAT``
     - 1 for a flop array or at most 32 tiles, 2 above (``ram_1r1w_lat``, ``ram_pack_lat`` and ``ram_sp_lat`` in ``gr_pkg``)
     - A write presented in cycle t updates the array at the end of cycle t + WR_LAT - 1
   * - ``RD_LAT``
     - ``WR_LAT``
     - The data of a read presented in cycle t is on ``rdata`` in cycle t + RD_LAT. It must not be less than ``WR_LAT``

Counted in the cycles in which you present them, a read and a write of one word in the same cycle return the old data, and a write is seen by every read presented in a later cycle. ``rdata`` holds until the data of the next read arrives. Give every copy of a table the same ``WR_LAT``, so that all copies are written in the same cycle.

With ``WR_LAT`` = 1 the tiles form one flat array. The write and read enables select one tile row, every tile shares the address pins, and a register of the read row steers one read multiplexer in the next cycle. The default latencies keep such an array within 32 tiles.

With a larger ``WR_LAT`` the tiles are built as a tree of tile groups, so that no register drives more than about 32 tile pins. A group holds as many tile rows as fit in 32 tiles (at least one), and the last group takes the rows that remain. The groups are modules of their own (``gr_ram_rf_group`` and ``gr_ram_sp_group``) whose parameters depend only on their shape, so a tree has at most two group shapes. A request passes the tree as follows.

#. In the cycle before the group registers, the wrapper compares the tile row of the request with the rows of every group and numbers the row from the group's first row.
#. Each group registers its own read address and row, write address and row, write enable per tile column, write data and, in ``gr_ram_1r1w_pack``, write mask. These registers load only when the request falls in the group, because synthesis would merge copies that load every cycle from one source back into one register.
#. In the next cycle each group decodes its row, and the tiles are read and written. A read also loads the group's one-hot row select, and a read that falls in another group clears it.
#. The read data is the AND of every tile row with its select bit, ORed over the rows of each group and then over the groups. ``gr_ram_or_tree`` writes both ORs out as balanced trees of two-input ORs, so Yosys maps the multiplexer to cells with no ``$shiftx`` or ``$bmux``.

The group registers take the place of the last input stage, so a tree has WR_LAT - 2 input stages before them and a flat array WR_LAT - 1. When ``RD_LAT`` is greater than ``WR_LAT``, a tree registers the read data of each group before the OR across the groups and places any further registers after it. A flat array or a flop array places all of them after the read multiplexer.

At full size the node pools, the root table, the run pools of levels 1, 2, 4 and 5, the next-hop table, the ECMP bucket copies and the ACL bucket tables derive a write latency of 2. A level-8 node lane copy (303 bits by 8,192) has 64 tile rows of five columns in 11 groups, ten of six rows and one of four. A level-2 run pool pair (two 26-bit banks by 210,944) has 1,648 tile rows of one column in 52 groups, 51 of 32 rows and one of 16. The RAMs inside ``gr_alloc_buddy``, ``gr_alloc_pending``, ``gr_alloc_limbo``, ``gr_build_runbuf`` and ``gr_resq`` derive 1 and use the default. The node free lists of ``gr_alloc_node`` (13 to 18 bits by 8,192 to 135,168) and ``syn/gr_run_pool_syn.sv`` derive 2 and are still held at 1 until their logic follows the longer latency.

A run word is 26 bits wide, so ``gr_ram_1r1w`` would leave 38 bits of every 64-bit tile unused. ``gr_ram_1r1w_pack`` holds several banks that share the write row and the read address, as many to a tile as fit in its 64 bits. Each bank writes its own slice of the tile word through the tile's write mask, so a write to one bank keeps the others. A read returns every bank of the row, and the read latency and the old-data rule are those of ``gr_ram_1r1w``. Without ``GR_ASAP7_MACROS``, or for words wider than half a tile, it is built from one ``gr_ram_1r1w`` per bank.

Two units use it for their lane copies:

* ``gr_pool`` places the eight run banks of each lane copy in four pairs of 26-bit banks. A pair is read when the lane addresses either of its banks, and the bank register of the lane picks the word it asked for, so the pool behaves as before.
* ``gr_nhop`` places four 16-bit buckets in each tile word, and the two low bits of the bucket address choose the bank. A register of these bits picks the bucket one cycle later.

The control copies use single-port tiles, which have no write mask, and stay as they are. The packing changes the tile count of the full-size route build as follows.

.. list-table::
   :header-rows: 1

   * - RAM
     - fakeregfile_128x64 unpacked
     - fakeregfile_128x64 packed
   * - Run pool lane copies, 16 levels and both lanes
     - 35,200
     - 17,600
   * - Bucket lane copies, both lanes
     - 8,192
     - 2,048
   * - Route build in total
     - 87,544
     - 63,800

The counts are worked out from the wrapper geometry. For ``gr_nhop`` they agree with the tile count that Yosys reports after elaboration (9,220 tiles unpacked and 3,076 packed, including the next-hop and result queue tiles). The route build has 3,347 fakeram7_2048x39 tiles.

The node word is 303 bits since dense nodes hold a head and a tail block. A node entry of levels 1 to 15 still takes five tile columns in a lane copy and eight in the control copy. A root entry (node word and root extension, 322 bits) takes six columns in each of the two lane copies and nine in the control copy, one more than the 297-bit entry of the single-block word. This adds 32 fakeregfile_128x64 tiles and one fakeram7_2048x39 tile to level 0. Yosys reports the same counts for ``gr_pool`` after elaboration, at level 0 (448 and 25 tiles, against 416 and 24 before) and at level 1 (2,560 and 144, unchanged).

``make test-ram`` builds its testbench twice, once with the tile models of ``dv/unit/ram/`` and ``GR_ASAP7_MACROS`` and once with the flop arrays, and runs both in one step. Each of its 38 cases drives one wrapper and keeps its own model of the array. A case writes the first, the last and two other words of every tile row, reads and writes one word in the same cycle and reads it again in the next, reads back to back from the first and the last rows inward, writes a packed wrapper under every bank mask, and then mixes random reads, writes and idle cycles. The read data is compared in every cycle with the last read that is due, so a read that arrives a cycle early or late, or data that does not hold, is counted as a mismatch. A case that makes no check fails. Three faults were planted once by hand, each in a copy of the wrappers, and each made the macro build of the test fail: the register inside the tree left out (38,983 mismatches in the 12 cases with that register), the tile writes taken from the group inputs a cycle early (15,822 mismatches), and the row select of a single-port group not cleared by a read to another group (24,911 mismatches).

.. list-table::
   :header-rows: 1

   * - Cases
     - Wrapper and shape
     - Tiles in the macro mapping
     - Latencies (write, read)
   * - wide, single-port, packed, quad
     - ``gr_ram_1r1w`` 70 x 300, ``gr_ram_sp`` 50 x 2,500, ``gr_ram_1r1w_pack`` 26 x 300 with three banks and 16 x 300 with four
     - Flat, 3 to 6 tiles
     - Default (1, 1)
   * - deep
     - ``gr_ram_1r1w`` 140 x 3,000
     - Three groups of 10, 10 and 4 rows of three columns
     - Write 1 to 3, read equal to write up to write + 2 (nine pairs)
   * - triple
     - ``gr_ram_1r1w_pack`` 26 x 2,500, three banks
     - Two groups of 16 and 4 rows of two columns
     - The nine pairs
   * - deep single-port
     - ``gr_ram_sp`` 200 x 14,000
     - Two groups of 5 and 2 rows of six columns
     - The nine pairs
   * - narrow
     - ``gr_ram_1r1w`` 40 x 12,288
     - Three groups of 32 rows
     - Default (2, 2) and (2, 3)
   * - pair
     - ``gr_ram_1r1w_pack`` 26 x 4,500, two banks
     - Two groups of 32 and 4 rows
     - Default (2, 2), (2, 3) and (3, 4)
   * - deep quad
     - ``gr_ram_1r1w_pack`` 16 x 4,500, four banks
     - Two groups of 32 and 4 rows
     - Default (2, 2) and (2, 3)

Two trees of the full-size design are timed on their own, with the wrapper ports budgeted like the ports of a unit. ``make synth UNIT=gr_node_lane`` takes one lane copy of the level-8 node pool, and ``make synth UNIT=gr_run_pair`` one bank pair of the level-2 run pool, both at their default latencies of 2.

.. list-table::
   :header-rows: 1

   * - Figure
     - gr_node_lane, ``make synth``
   * - Cells, macros and port buffers
     - 26,932, 320 and 628
   * - Setup slack (WC), worst
     - +1,334.3 ps, from a tile's read data to ``rdata``, 5 cells
   * - Setup slack (WC), inputs to group registers
     - +1,374.9 ps, ``waddr`` to a group's write address register, 9 cells
   * - Setup slack (WC), register to register
     - +2,129.5 ps
   * - Setup slack (WC) into the tile pins
     - +2,208.7 ps or more
   * - Hold slack (BC), worst
     - +7.5 ps, a group's write data register to its tiles, no cell between

Synthesis took 3 min 34 s at a peak of 0.3 GB. Every tile pin is driven from a register of its own group, which loads at most 30 pins. In an earlier run of this tree the group registers loaded in every cycle, and Yosys merged the copies of all 11 groups into one register per bit, which drove all 2,240 read address pins and missed setup by 117.6 ps. The registers now load only on a hit.

The other figures are missing. ``make place-unit UNIT=gr_node_lane`` was stopped after 42 minutes in macro placement (step 2_2, 320 macros), on a machine shared with other runs, so wire delay on the address fan-out and the read tree has not been seen, and the hold slack of +7.5 ps into the tile data pins is not yet confirmed after placement. ``make synth UNIT=gr_run_pair`` was stopped after 49 minutes, 39 of them in ABC technology mapping (step 1_2), so the level-2 run pool tree has no figure.

Node and run pools
------------------

The first figure of ``gr_pool`` is for level 8, the smallest level below the root (``make synth UNIT=gr_pool POOL_LEVEL=8``). Every RAM of the level is built from tiles as in the deeper levels: two node lane copies of 64 tile rows and five columns, a node control copy of four fakeram7_2048x39 rows and eight columns, four run bank pairs per lane of four tile rows each, and eight run control banks of one tile each. This gives 672 fakeregfile_128x64 and 40 fakeram7_2048x39 tiles. Levels 8 to 15 have the same geometry. Synthesis took 4 min 31 s at a peak of 0.8 GB, and the run at level 2 did not end (see above).

.. list-table::
   :header-rows: 1

   * - gr_pool, LEVEL = 8
     - Figure
   * - Cells, macros and port buffers
     - 83,780, 712 and 1,761
   * - Setup slack (WC), worst
     - -9,009.5 ps, ``ctl.node_addr`` to the write address of a node tile, 1 cell
   * - Setup slack (WC), read row register to ``rd1.node_rdata``
     - +1,251.9 ps, 12 cells
   * - Setup slack (WC), register to register
     - +2,167.3 ps, 7 cells
   * - Hold slack (BC), worst
     - +32.4 ps, ``rd1.run_addr`` to the read enable of a run tile

The read side meets setup. The failing paths all start at a port that drives one pin of every tile of a copy, and the synthesized netlist keeps each such net on one BUFx2. For every kind of tile pin ``syn/timing.tcl`` reports the worst setup slack at WC, as follows.

.. list-table::
   :header-rows: 1

   * - Tile pins
     - Worst setup slack (WC)
     - Start and load of the worst net
   * - Write address (``waddr_in``, ``addr_in``)
     - -9,009.5 ps
     - ``ctl.node_addr``, 672 pins (both node lane copies and the control copy)
   * - Read address (``raddr_in``)
     - -3,374.9 ps
     - ``rd0.node_addr``, 320 pins (one node lane copy)
   * - Write enable (``wen_in``)
     - -897.4 ps
     - ``ctl.run_we``
   * - Write data (``wdata_in``, ``wd_in``)
     - -365.4 ps
     - ``ctl.node_wdata``
   * - Write mask (``wmask_in``)
     - -208.7 ps
     - ``ctl.run_we``
   * - Read enable, chip enable and write enable of the control tiles
     - +1,332.3 ps or more
     - Row decoders

Level 1 (``POOL_LEVEL=1``) has deeper trees: node lane copies of 128 tile rows and run bank pairs of 160 rows, 2,560 fakeregfile_128x64 and 144 fakeram7_2048x39 tiles in all. Its synthesis took 13 min 21 s. It gave 328,834 cells, 2,704 macros and 1,777 port buffers. The read side meets setup (+1,078.4 ps from a run tile to ``rd1.run_rdata``, 12 cells), register to register has +2,080.5 ps and hold has +63.0 ps at BC. The worst setup slack is -88,040.6 ps, from ``ctl.run_we`` to the write enable of a run tile (8 cells), with -66,859.2 ps into the write masks, -20,022.7 ps into the write addresses (``ctl.run_row``), -8,497.3 ps into the read addresses (``rd0.node_addr``) and -3,535.0 ps into the write data.

This is a failing figure at both levels, and it is not yet fixed in the RTL. A buffer tree of fan-out 16 over 672 pins is three levels deep, and the paths are expected to fit after placement, but this has not been shown. If they do not, the write side can be fixed in ``gr_pool`` by registering the write address, enable and data once per group of tile rows, as was done in ``gr_cnt`` and ``gr_alloc_buddy``. A control write then reaches the lane copies one cycle later, and the epoch and drain logic must allow for that cycle. The read address is formed by the walk and needs a copy per group of tile rows there, as for ``run_addr``.

Read multiplexers in the check pass
-----------------------------------

The Yosys check pass runs three times during coarse synthesis, and its time grows with the read multiplexers of the tile trees. Each multiplexer is one ``$bmux`` cell whose input holds every tile word of the tree, and the pass builds the combinational edges of every such cell before it looks for loops. You will see the flow sit in ``CHECK pass`` for minutes when a unit contains a deep tile tree.

The earlier ``gr_nhop`` run stopped in this pass. Its bucket lane copies had 4,096 tile rows each, so each of the two multiplexers took 262,144 input bits. With the buckets packed four to a tile word they have 1,024 rows. The pass was then measured alone on the netlist after ``proc``, with this result:

.. list-table::
   :header-rows: 1

   * - gr_nhop netlist
     - One check pass
   * - Unpacked buckets, 9,220 tiles
     - Not ended after 3 minutes, stopped
   * - Packed buckets, 3,076 tiles
     - 110 s
   * - Packed buckets with every ``$bmux`` cell removed
     - 4 s

A unit with several deep trees (``gr_pool`` at level 2, or the whole block) spends correspondingly longer in this pass before technology mapping starts. At level 2, the first two check passes of ``gr_pool`` took about 10 and 9 minutes.

These figures were taken with flat tile arrays. A tile tree reads through an AND-OR tree and has no ``$bmux`` cell, and only a flat array of at most 32 tiles keeps one.

Whole block
-----------

The whole block has no timing figure, and it is a listed miss. Two full-size runs of the route build (``make synth UNIT=gr_fib``) were made, both on sources from before the packing of the pools, which held 87,512 fakeregfile_128x64 and 3,346 fakeram7_2048x39 instances. Almost all of the logic of that design was the tile selection and read multiplexers of these RAMs. The first, flat, was ended by signal 9 after 1 h 27 min in the SHARE pass of coarse synthesis, at a peak of 11.5 GB, while parallel testbench builds took up the machine's 23 GB. The second, with ``SYNTH_HIERARCHICAL=1``, was stopped after 2 h 24 min in the check pass that follows coarse synthesis (pass 6.6 of step 1_2), at 1.3 GB, to free the machine for the test runs. The packed route build has 63,800 fakeregfile_128x64 tiles, and its check passes are far shorter (see above), but it has not been run as a whole. A full-size run will need a machine of its own for several hours.

A flat run of the route build with the small pools of the pool tests (``make synth UNIT=gr_fib_small``), on the same unpacked sources, passed coarse synthesis and reached ABC technology mapping after 2 h 35 min, at a peak of about 9.8 GB, and was still in ABC after 3 h 30 min, when it was stopped. The route-ACL build (``make synth UNIT=gr_fib_acl``) was not started, because it contains the whole route build. Timing of the block is therefore given unit by unit, and the full-size RAM tile trees are timed on their own.
