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
     - gr_build_syn, with the rebuilder modules ``gr_build_*``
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
   * - gr_levels
     - gr_levels_syn, the level stages of both lanes with their pools at ``POOL_LEVEL`` and the level below it (2 and 3 by default)
   * - gr_level
     - gr_level_syn, the walks of both lanes with the pools of one level (``POOL_LEVEL``, 8 by default)
   * - gr_fib_formal
     - gr_fib, route build (ACL_EN = 0) with ``GR_FORMAL_CFG``
   * - gr_fib_acl_formal
     - gr_fib, route-ACL build (ACL_EN = 1) with ``GR_FORMAL_CFG``, from ``rtl/gr_fib_acl.f``
   * - gr_ram_rf_group, gr_ram_sp_group
     - One tile-group shape of a block run, with its parameters in ``SHAPE_PARAMS``. ``syn/block_synth.sh`` runs these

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

The port delays are counted from a virtual clock (``port_clk``) with the period of ``clk``. The register at the other end of a port sits on the unit's own clock tree, so once the tree is built the port clock must carry the tree's insertion delay. Until clock tree synthesis both clocks are ideal, and ``make synth`` gives the same slack as with ``clk``.

In the routed runs of ``make pnr``, ``syn/port_clock.tcl`` reads the earliest and the latest rising arrival of ``clk`` at the sinks of the tree at each corner. The earliest of any corner becomes the early source latency of ``port_clk``, and the latest of any corner its late source latency. This is done before the repairs after clock tree synthesis and after global route (``syn/hold_repair.tcl``), and the SDC that each stage writes carries the latencies on. The final report sets them again from the routed tree before it reports the slack. The flow's own final report (``6_finish.rpt``) keeps the latencies of the last repair, which the global-route parasitics put above those of the routed tree. It therefore times a register on the routed tree against a port clock of the estimated tree, and its port slacks differ from those of the summary. With these latencies an output's hold check captures no earlier, and an input's hold check launches no later, than the register at the far end of the port, at both corners. Setup checks are bounded the other way. Note that the SDC uses ``set_clock_latency -source``, because OpenROAD drops the network latency of a virtual clock after clock tree synthesis.

One SDC serves both corners, so the latencies are pessimistic by the difference between the corners' trees. An output's hold check at BC waits for the latest sink at WC, an input's hold check at WC launches at the earliest sink at BC, and a path from an input to an output is charged the whole spread between the two. Hold repair makes up the difference with buffers.

The layout summary fails a run whose ``6_final.sdc`` gives ``port_clk`` no early and late latency, because its repairs then saw an ideal port clock. The routed runs gave the following latencies, in picoseconds.

.. list-table::
   :header-rows: 1

   * - Run
     - Sinks at WC
     - Sinks at BC
     - ``port_clk`` early, late
     - Origin
   * - gr_cmd_decode
     - 127.0 to 147.3
     - 63.9 to 75.5
     - 63.9, 147.3
     - The routed tree of ``make pnr UNIT=gr_cmd_decode``. The repair after global route used 71.9 and 156.8, from the tree with global-route parasitics
   * - gr_fib_formal
     - 256.3 to 317.9
     - 154.2 to 211.8
     - 154.2, 317.9
     - The routed tree of ``make pnr UNIT=gr_fib_formal``. The repair after global route used 192.6 and 374.4
   * - gr_lkfe
     - 156.0 to 189.0
     - 89.1 to 110.6
     - 89.1, 189.0
     - The routed tree of ``make pnr UNIT=gr_lkfe``. The repair after global route used 105.0 and 208.2
   * - gr_nhop_lane
     - 115.6 to 153.0
     - 66.4 to 95.4
     - 66.4, 153.0
     - The routed tree of ``make pnr UNIT=gr_nhop_lane``. The repair after global route used 77.7 and 168.8
   * - gr_acl_table
     - 189.8 to 231.0
     - 115.0 to 150.9
     - 115.0, 231.0
     - The routed tree of ``make pnr UNIT=gr_acl_table``. The repair after global route used 155.6 and 285.0
   * - gr_cmd
     - 224.6 to 270.9
     - 135.1 to 170.0
     - 135.1, 270.9
     - The routed tree of ``make pnr UNIT=gr_cmd``. The repair after global route used 175.3 and 316.5


At the top (``gr_fib``) every port is of the first two kinds: the key and result streams of both lanes, the command and completion streams, the AXI4-Lite port, ``irq`` and ``rst``. They all get the 30% budget.

Results
-------

Slack is in picoseconds, and depth counts the cells on the worst path. Every row was produced by ``make synth UNIT=<unit>`` on the sources from before the RAM latencies (see "RAM latencies"), and the RTL of every unit but ``gr_crc32`` has changed since.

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
   * - gr_build (before the module split and the RAM latencies)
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

Every unit above meets setup and hold. The worst setup paths of ``gr_lkfe``, ``gr_nhop_lane``, ``gr_cmd_decode``, ``gr_cmd`` and ``gr_cnt`` pass from an input port to an output port, where the 30% budgets of both neighbours apply together, and those of ``gr_walk``, ``gr_crc32`` and ``gr_build`` start at a register. An earlier ``gr_cnt`` failed setup by 14.2 ns, because one multiplexer on the sweep state drove the address of all 1,024 counter tiles. Each lane's counters are now cut into slices of 512 identifiers, and every slice registers its own address, enable and write data, so no register drives more than 16 tile pins. The extra write stage makes a counter read take 6 cycles from dispatch instead of 5. The table below records the runs that were stopped. The first run of each was made in the unit flow on flat tile arrays, before the tile-group trees, and the later ones in the block flow. These units now take the block flow (see "Whole block and sub-blocks"), where only ``gr_nhop`` has a figure of its own so far. ``gr_pool`` at levels 2 and 3 has the figures of its instances in the ``gr_levels`` run. The runs of ``gr_nhop`` and ``gr_alloc`` were made by ``make synth UNIT=<unit>`` with ``NUM_CORES=2`` on a machine shared with other builds.

.. list-table::
   :header-rows: 1

   * - UNIT
     - State when it stopped
   * - gr_nhop
     - Stopped by its 45-minute limit after 31 minutes in ABC technology mapping, at about 1.3 GB, with the buckets packed. Coarse synthesis, with its check passes, took 14 minutes. It now has a figure from the block flow (see "Whole block and sub-blocks" below)
   * - gr_acl
     - The latest run (``make synth UNIT=gr_acl`` under ``timeout 60m``, 256 groups and 64 kept ``gr_acl_table`` instances in 2 shapes) was stopped by its 60-minute limit after 20 minutes of block timing, in ``repair_design -pre_placement``. Before the repair, ``buffer_ports`` had placed 219,366 input and 140 output buffers, because the unit then took the whole rule stash of ``gr_aclupd`` (216,576 bits) as ports. The stash has since moved into ``gr_acl``, and neither unit has been synthesized since. OpenROAD held 4.8 GB when it was sampled 11 minutes into the timing. Every step before it ended. The block synthesis took 34 min 34 s at a peak of 1.88 GB, and ABC took 24 minutes of it on 266 kept modules: about 5 minutes on the 64 copies of ``gr_acl_hash``, 5 minutes on the two lanes and their six reduce trees, 12 minutes on the 64 copies of ``gr_crc32`` and 2 minutes on the 129 RAM wrappers. The table shape has 35,404 cells, +1,667.2 ps on its worst internal path at WC (``stash_half_q`` to ``cand``, 18 cells) and +50.5 ps at BC. The bucket tile group (1 row of 27 tiles) has 8,059 cells, +1,310.9 ps at WC and -2.0 ps at BC, from a write data register straight into a tile data pin. Two earlier runs on flat arrays stopped in the SHARE pass of coarse synthesis, one ended by signal 9 after 20 minutes while the machine's memory was exhausted and one by the 45-minute limit at 4.4 GB. In the block flow, a run with 256 groups in one shape was ended by the out-of-memory killer at 10.5 GB, and a run with the tables kept as one shape was stopped after 18 min 43 s of ABC. The block has not been timed
   * - gr_aclupd
     - Stopped at the deadline after 20 minutes in ABC technology mapping. In the block flow, with the hierarchy kept, it was stopped by its 45-minute limit after 37 minutes in ABC, on the rule stash module (``gr_aclupd_stash``), which then held the whole stash and now holds only the state of each entry. A version that read the stash and the control copy through one-hot AND-OR trees instead of indexed selects was taken back, because the tile-model testbench could not be compiled in the time of ``make ci`` with it. Its block-flow run (64 groups in one shape) was also stopped by its 45-minute limit, at most 6 minutes after ABC had started on ``gr_aclupd_stash``. ABC had already mapped the top module and the control copy, hash, insert, normalization, path and staged-list modules. Reading the block took 3 minutes and coarse synthesis most of the rest. The machine ran at a load average of 14 to 17 on 8 cores, and the Yosys process got a fifth to a third of a core when sampled. The peak resident memory was 617 MB (``/usr/bin/time -v``). A second version split the stash into one module per rule table. It is not in the repository, because its rule engine tests were not run. In its block-flow run (``make synth UNIT=gr_aclupd``) ABC mapped the stash module in 3 minutes, and the run was then stopped after 40 minutes in ABC, on the 32-way read of 3,384 bits in the control copy
   * - gr_alloc
     - Stopped by its 45-minute limit in the optimization after the generic technology mapping of step 1_2 (pass 4.5), before ABC, at about 3 GB. The SHARE pass of coarse synthesis took about 25 of the 45 minutes. In the block flow (112 groups in one shape) it was stopped by its 45-minute limit in the same place, the optimization after the generic synthesis (pass 8), before ABC
   * - gr_pool (LEVEL = 2)
     - Stopped by its 45-minute limit after 18 minutes in ABC technology mapping, at a sampled peak of 5.9 GB for Yosys and ABC together. The two check passes around the flattening took about 10 and 9 minutes, and coarse synthesis ended after 27 minutes. The level holds 17,920 fakeregfile_128x64 and 1,056 fakeram7_2048x39 tiles. ``gr_pool`` at levels 8 and 1 has flat-array figures (see "Node and run pools" below)

The earlier run of ``gr_alloc_buddy`` failed setup by 11,062 ps on the address pins of its 400-tile chunk map, with the nets unbuffered. The chunk map is now split into banks of 256 chunks, each with its own registered address, so no register drives more than 16 tiles. ``make synth UNIT=gr_alloc_buddy`` then gave 81,114 cells and 409 macros, +727.5 ps setup at WC (``alloc_valid`` to ``alloc_ready``, 5 cells) and +14.7 ps hold at BC, with +1,273.8 ps on its register-to-register paths. That run started before the buffering step of ``syn/timing.tcl`` was added, so its buffer count is not recorded. ``gr_build`` did not finish technology mapping in 20 minutes in an earlier run. With the eight-entry stream it keeps one rebuilt run buffer instead of one per level, and its synthesis ended in 34 minutes. The figure in the table is for the rebuilder that writes a head and a tail block per dense node. Its synthesis took 17 minutes (25 minutes with the timing step, at a peak of 1.1 GB), and it has 9,820 more cells and 50.8 ps less setup slack than the rebuilder that wrote one block.

Whole block and sub-blocks
--------------------------

The synthesis front end makes a module of every instance, so a full-size block becomes tens of thousands of modules, and each of them is mapped on its own. The route build elaborates to 34,167 modules, of which 31,460 are pieces of read trees and 1,842 are register-file tile groups. The units that hold deep tables (``gr_nhop``, ``gr_pool``, ``gr_acl``, ``gr_aclupd``, ``gr_alloc`` and the two adjacent level stages of ``gr_levels``) are therefore synthesized around their tile groups. They form ``BLOCK_UNITS`` in the Makefile, and ``make synth UNIT=<unit>`` runs ``syn/block_synth.sh`` for them, which works as follows. The whole block (``gr_fib`` and ``gr_fib_acl``) is split further into its units, as described in "Hierarchical timing of the whole block".

#. Yosys elaborates the block with ``gr_ram_rf_group`` and ``gr_ram_sp_group`` as black boxes (``syn/block_read.tcl``). ``syn/block_shapes.py`` renames every group instance after its shape (rows, columns, write mask and read register) and declares one black box per shape with its own port widths.
#. A unit can also name modules to keep as shapes in ``SHAPE_MODULES`` (``syn/config.mk``). ``gr_acl`` and ``gr_fib_acl`` name ``gr_acl_table``. Each such module is elaborated alone first and reduced to a black box, so its port list is that of its elaborated definition. Its instances keep the module name and become one shape, and ``syn/block_shapes.py`` stops the run if they differ in their parameters.
#. The flow synthesizes each shape once, as a unit of its own. A kept module is synthesized by its own ``UNIT`` entry.
#. The flow synthesizes the block around the shapes, with every module above 2,000 gate equivalents kept (``SYNTH_MINIMUM_KEEP_SIZE``).
#. OpenSTA writes a timing model of every shape at WC and at BC (``syn/shape_model.tcl``, with ``write_timing_model``), and ``syn/shape_lef.py`` writes an abstract of it for OpenROAD. The same run reports the worst path inside the shape, between its own registers and tiles, and counts its cells and tiles.
#. OpenROAD reads the block netlist with every group as one cell of its shape's model and times it as synthesized, at WC for setup and at BC for hold (``syn/block_timing.tcl``). The report is ``build/syn/reports/asap7/<unit>/base/block_timing.rpt``, and ``syn/block_summary.py`` prints its figures. A run whose report lacks a line that it must hold fails.

The block timing builds no buffer tree before placement, and it buffers no port. Each input is driven by the cell that ``syn/constraint.sdc`` gives it. The request trees bound the load of every register, and the report shows it in its ``fanout`` line: the net with the most cell inputs that a register drives, with its driver and its load count. A net counts every cell input that it reaches across the kept hierarchy. The unit runs of the plain flow still repair the drivers without ``-pre_placement``, which resizes cells but inserts no buffer before placement. Wires are not modeled in either run.

A model holds the paths from the group's input pins to its registers and tiles and from its clock to its read data, so every path that crosses a group boundary is timed as before, and the paths inside a group are given by its shape line (``shape <name> internal``). A kept module is timed the same way. The cell and macro counts of the report include the groups and the kept modules. The block synthesis marks a kept module as kept hierarchy, because its hierarchy pass needs a cost for every black box, and the gates of a kept module then count toward no parent. The models were added because the two adjacent levels of ``gr_levels`` (2,364,343 cells) were ended by the out-of-memory killer at 15.8 GB when OpenROAD read every group as a netlist. With the models the same timing took 4 min 33 s at a peak of 1.8 GB, plus about a minute for the sixteen models.

The reset port is timed like any other input, with no timing exception. In the whole block it drives only the root stage of the registered reset tree (``gr_reset_tree``) and the gates that close the ports, and each register of the tree drives at most 32 registers of the next stage. Within a unit, a leaf of the tree still reaches every control register of that unit, so the leaves do not meet the rule of about 32 loads. In the route build at the small parameter set (the ``1_2_yosys.v`` netlist of ``make gates UNIT=gr_fib_formal``), counting the cell inputs that each tree register reaches through the buffers and inverters of synthesis, the leaf of ``gr_cmd`` reaches 308, that of ``gr_alloc`` 289 and that of ``gr_nhop`` 88, while no stage before the leaves drives more than 12. In a unit run the ``rst`` port is such a leaf. It is a port, not a register, so the ``fanout`` line of a unit does not count its loads. The report gives the worst paths of the block, the three paths between tables and a line per unit instance, as described in "Reports of the whole block".

Full-size figures without buffer trees
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below were made with ``make synth UNIT=<unit>`` on a copy of the sources named in each row, one at a time, and timed without buffer trees and without port buffers. The ``gr_nhop`` and ``gr_levels`` rows were timed again with ``syn/block_timing.tcl`` of this release on the same netlists, which gave the same slacks. ``gr_aclupd`` was timed with an earlier form of the same script, which listed every driver above 32 loads instead of the ``fanout`` line. Slacks are in picoseconds.

.. list-table::
   :header-rows: 1

   * - UNIT and sources
     - Cells, macros
     - Setup slack (WC)
     - Hold slack (BC)
     - Largest load of a register
   * - gr_nhop, sources before the flat packed arrays took two write cycles
     - 267,553, 3,334
     - +114.8, ``rst`` to ``cmd.cmd_ready`` (port to port)
     - -1.6, ``out_result`` of the resolve stage straight into a result queue tile
     - 513, a write mask bit of a cluster register of the ECMP bucket lane copy
   * - gr_levels, the same sources
     - 1,861,404, 30,896
     - -20,526.2, the rebuilder's run write enable of one bank through one AND gate of 522 loads to the write enables and masks of a level-3 run lane copy. The ``rst`` port fails by 8,922.8
     - +12.7
     - Not reported by that run
   * - gr_levels, with the flat packed arrays writing in two cycles
     - 1,862,473, 30,896
     - -9,001.9, the ``rst`` port (1,057 loads) to a group read flag of the level-3 node control copy. Every failing endpoint (2,347) starts at ``rst``
     - -2.3, a write address register of a level-3 run control copy straight into its tile
     - 833, a write mask bit of a cluster register of a level-2 run lane copy
   * - gr_aclupd, sources before the flat packed arrays took two write cycles
     - 920,064, 2,832
     - -509.0, ``rst`` (298 loads) to ``cmd.cmd_ready`` (port to port). The worst path that does not start at ``rst`` is +11.5, in ``u_stage``
     - -2.3, inside a control tile group of 1 row and 44 columns (write data register straight into the tile)
     - Drivers above 32 loads: the ``rst`` port and 16 gates of 65 loads each

In the first ``gr_levels`` run each level-3 run lane copy was a flat array of ten tile rows with two banks packed in each tile word. The packed write mask repeats a bank's write enable over its 26 bits in every row, so one gate reached 522 pins in the two lane copies. A flat packed array of more than one tile row now registers its bank enables once per tile row, and its write latency is 2 (section "Level stage timing"). The second run shows no failing path other than those from ``rst``.

The ``rst`` port of a unit run stands for all of the unit's reset leaves, which the test wrapper of ``gr_levels`` and the unit runs tie together. In the block each leaf is a register, but the leaf of a pool also resets every group and cluster flag of its RAM wrappers, so it still reaches several hundred flip-flops (see "Known issues" in the README). The hold misses are registers that drive a tile pin with no cell between, where the fast-corner clock-to-output of the register is shorter than the hold time of the tile model. They are left to the hold repair of a layout. The write mask bits of a cluster register load alike in every bit of a bank, and synthesis merged them into one register per bank despite the keep attribute on the register block, so that register reaches the mask pins of every group of the cluster.

The runs took 5 min (``gr_nhop``, peak 0.8 GB), 9 and 10 min (``gr_levels``, peak 2.1 GB) and 18 min 22 s (``gr_aclupd``, peak 4.6 GB), on a machine shared with test builds. A run of ``make synth UNIT=gr_acl`` on the sources before the stash bank module (the same logic) synthesized its two shapes and was ended by the out-of-memory killer after 1 h 28 min at 8.75 GB, in ABC on the 362nd module of the block, while a clean-clone test run shared the machine. ``gr_alloc`` was not run.

Earlier figures, with buffer trees
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below were taken while the block timing still built buffer trees (``repair_design -pre_placement``) and buffered the ports.

.. list-table::
   :header-rows: 1

   * - UNIT
     - Cells
     - Macros
     - Setup slack (WC)
     - Hold slack (BC)
     - Worst setup path
   * - gr_nhop (104 groups in 3 shapes)
     - 293,263
     - 3,334
     - +759.8
     - -1.6
     - ``csr.init_done`` to ``cmd.cmd_ready``, 5 cells, port to port
   * - gr_levels, levels 2 and 3 of both lanes (1,008 groups in 8 shapes)
     - 2,387,830
     - 30,896
     - +539.1
     - +34.0
     - A popcount part register of the level-3 walk (``c3_partial``) through the run address to the read enable of a level-3 run tile, 44 cells
   * - gr_pool at level 2, the ``g_stage[0].u_pool`` instance of gr_levels
     - 1,419,431
     - 19,720
     - +779.6
     - +50.0
     - The report gives the slack of each instance, not its path
   * - gr_pool at level 3, the ``g_stage[1].u_pool`` instance of gr_levels
     - 927,596
     - 11,176
     - +539.1
     - +34.0
     - As for gr_levels

The ``gr_nhop`` row was timed with every group read as a netlist, before the shape models. The first run of ``gr_nhop``, from reading the block to its timing, took 48 minutes on a machine shared with eight other builds, and its three shapes a few minutes each. The figures above come from the timing of that netlist with the driver repair. The hold miss of -1.6 ps is from a register of the resolve stage (``out_result``) straight to a data pin of a result queue tile (``wdata_in``), with no cell between. The fast-corner clock-to-output of the register is shorter than the hold time of the tile model. The miss is left to the hold repair of a layout, which has not been run on ``gr_nhop``. The route build at the proof parameter set shows the same kind of miss (-1.7 ps, ``read_ptr`` to ``raddr_in`` of the same queue). Every unit instance of ``gr_nhop`` meets setup by +912.9 ps or more, and every one but the two result queues meets hold by +19.5 ps or more.

The paths between tables that the tile trees made longer have the following figures at full depth.

.. list-table::
   :header-rows: 1

   * - Path
     - Setup slack (WC)
     - Hold slack (BC)
     - From ``make synth UNIT=...``
   * - ``bucket_to_next_hop``, a bucket tile through its 1,024-row read tree and the four-bucket select to a group register of the next-hop table
     - +1,558.3, 19 cells
     - +361.1, 11 cells
     - gr_nhop
   * - ``next_hop_to_queue``, a next-hop tile through its 512-row read tree to the result queue
     - +1,887.7, 10 cells
     - +243.7, 5 cells
     - gr_nhop
   * - ``run_to_node``, a run tile of level 2 through its read tree and the run decode to the node group registers of level 3
     - +1,327.3, 19 cells
     - +387.6, 9 cells
     - gr_levels

The rows of ``gr_levels`` come from ``make synth UNIT=gr_levels`` (levels 2 and 3, the deepest run pool and the deepest node pool) on the current sources, which took 26 minutes in all: 17 minutes 33 s for the shapes and the block at a peak of 1.2 GB, then the models and the timing at a peak of 2.0 GB. The timing inserted 23,451 buffers on 18,084 nets. The worst path inside a group is +1,914.4 ps at WC (a write enable register to the chip enable of a control tile, in ``gr_ram_sp_group`` of 4 rows and 8 columns) and +1.4 ps at BC (a write data register straight into a control tile of 2 rows and 8 columns). The worst hold path of the block is +34.0 ps, from the control port's run write mask to the chip enable of a level-3 run control tile, 3 cells.

Before the timing built buffer trees, both pools failed setup, level 3 by 4,224.2 ps and level 2 by 1,540.5 ps (2,364,343 cells, on sources that differ only in three package functions rewritten with the same behaviour). The rebuilder's write enable of one run bank (``ctl_run_we``) is ANDed with the bank's enable and mask into one net that reaches every tile row of that bank in both lane copies. At level 3 the lane copies are flat arrays (write latency 1), so that net drove 522 gate inputs that lead straight to the tile write enables and masks, and the AND gate alone took 4,234 ps. At level 2 the same net feeds the write compare of every group of both lane copies, ahead of the group registers. With the trees the same nets meet, and no register stage was added. Wire delay on these nets is not in the figures and will be seen only after placement.

The whole route build (``make synth UNIT=gr_fib``) was tried twice on the tile-group wrappers. Read with one module per instance, it was stopped after 46 minutes in the first coarse pass. Read with the group shapes, it has 1,966 groups in 14 shapes, and the shapes took 17 minutes. The block's own synthesis was then stopped after 29 minutes, still in the first coarse pass (``wreduce``), to leave the machine to the test run. A third run on the current sources read 2,078 groups in 14 shapes, and its block synthesis passed coarse synthesis and was stopped after 2 h 4 min, at 7.1 GB, in the optimization that follows the generic technology mapping (pass 7.5), before ABC. It shared the machine with unit syntheses, testbench builds and the test run. The route-ACL build was not started. All of these runs synthesized the whole block as one design, before it was split into units.

Hierarchical timing of the whole block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth UNIT=gr_fib`` and ``make synth UNIT=gr_fib_acl`` time the whole block hierarchically. The two builds at the proof parameter set take the same flow when you add ``HIER=1``::

   make synth UNIT=gr_fib_formal HIER=1
   make synth UNIT=gr_fib_acl_formal HIER=1

``syn/block_synth.sh`` runs the following steps.

#. Yosys elaborates the whole block once, with its tile groups as shapes (``syn/block_read.tcl`` and ``syn/block_shapes.py``, as above).
#. ``syn/hier_units.py`` takes every instance at the top of the elaborated design as a unit and groups the instances whose elaborated modules are equal, apart from the names that the front end numbers. Each group is one distinct unit. It is named after its module, with a number where the module has several parameter sets (``gr_walk_0`` and ``gr_walk_1`` are the walks of levels 0 and 1). The script writes each distinct unit with its submodules, and the top with one black box per distinct unit. The ports of an interface array (``ctl[0].node_addr``) are renamed (``ctl_0.node_addr``), because a liberty reader does not take brackets in a bus name. The units and their instances are listed in ``build/syn/units/<UNIT>/units.txt``.
#. Every shape, every distinct unit and the top are synthesized, each in its own process and ``SYNTH_JOBS`` at a time. A unit starts from its part of the elaboration, so it has the parameters that it has in the block. It is synthesized like a unit of ``make synth``, with its modules above 2,000 gate equivalents kept and its tile groups left as black boxes.
#. OpenSTA writes the model of every shape at WC and at BC, then that of every distinct unit, read with the models of the unit's shapes (``syn/shape_model.tcl``). The same run counts the cells and tiles of the unit, those of its shapes included, and reports the worst setup path at WC and the worst hold path at BC inside the unit, and its largest register load.
#. OpenROAD reads the top netlist with every unit instance as one cell of its unit's model and times it (``syn/block_timing.tcl``), with no buffer tree and no port buffer, as above.

``SYNTH_JOBS`` is one job per 4 GB of available memory and at most half the cores, at least one. You can set it on the command line. With ``HIER=1`` and ``SYNTH_JOBS=2`` the runs below stayed under 0.5 GB.

A unit model holds, at its corner, the setup and hold check of each input, taken from the paths from that input to the unit's registers, tiles and shapes, the clock-to-output delay of each output and the delay of each path from an input through the unit to an output. A path that leaves one unit and ends in another is therefore timed in full, from the launching register through the top to the capturing register. The following are not timed across a model.

* The paths between two registers, tiles or shapes of one unit. The unit's own model run reports the worst of them, and the ``build`` lines take them into account.
* The paths inside a shape, which its own run reports, as in the block flow.
* The effect of the load outside a unit on the cells inside it. A model output drives with the delay tables of the unit's last cell, and no cell inside a unit is sized for its load in the block.
* The register loads beyond a unit port. A net that reaches a unit input counts as one load at the top, and the unit's ``fanout`` line counts only nets driven by its own registers.

Synthesis of a unit cannot use what the top does with its ports. A constant that the top ties to a unit input is not carried into the unit, and logic that drives only an unused output is kept, so the whole build has more cells than a flat synthesis of the same design.

The report holds these lines, which ``syn/block_summary.py`` checks and prints. The path and ``inst`` lines of "Reports of the whole block" find no register or tile at the top of a hierarchical run, because all of them lie inside the unit models. Its ``path`` lines print ``none``, and it prints no ``inst`` line.

.. list-table::
   :header-rows: 1

   * - Line
     - Content
   * - ``unit <top> cells <n> macros <n>``
     - Cells and tiles of the whole build, the sum over the top and every unit instance with its shapes
   * - ``block max WC``, ``block min BC``
     - Worst setup and hold path of the top netlist timed with the unit models
   * - ``build max WC``, ``build min BC``
     - Worst of the ``block`` line and of every path inside a unit or shape, followed by ``inside <name>`` when it lies in one
   * - ``fanout``
     - Largest register load at the top, where a unit model output counts as a register output
   * - ``module <unit> internal max WC``, ``min BC``
     - Worst path inside one distinct unit
   * - ``module <unit> fanout``
     - Largest register load inside one distinct unit
   * - ``boundary <instance> <unit> max WC``, ``min BC``
     - Worst path that leaves an output of any unit and ends at an input of one unit instance, through the top, or ``none`` when no unit drives the instance

``make synth UNIT=gr_fib_formal FLAT=1`` synthesizes the same build flat, with the flow of ``make gates``, and times its netlist with the same script and no models, for a comparison. The two runs of the route build at the proof parameter set gave the following.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``HIER=1``
     - ``FLAT=1``
   * - Distinct units (instances)
     - 10 (12)
     - None
   * - Cells, macros
     - 57,293, 26
     - 35,684, 26
   * - Registers
     - 10,095
     - 6,355
   * - Setup slack (WC)
     - +933.1, ``rst`` to ``cmd_tready``, 3 cells
     - +805.9, ``rst`` to ``s_axil_wready``, 6 cells
   * - Hold slack (BC)
     - -1.7, inside ``gr_nhop`` (``read_ptr`` to ``raddr_in`` of a result queue tile), +35.1 at the top
     - -1.9, ``out_result`` to ``wdata_in`` of a result queue tile
   * - Largest register load
     - 33, a stage register of ``gr_reset_tree``, 5 at the top
     - 33, the same register
   * - Run time, peak memory
     - 4 min 5 s, 0.32 GB
     - 2 min 17 s, 0.50 GB

The peak memory is that of the largest process. With two jobs, two such processes ran side by side. The differences have the following reasons.

* The cells and registers differ because every unit is synthesized with all its ports in use, as explained above. The route build ties the ACL result, the readiness of the ACL and counter engines and their completions to zero at the top, and these constants reach ``gr_cmd`` and ``gr_nhop`` only in the flat run. Most of the difference is in ``gr_cmd``, which has 5,717 registers in its own run and 2,220 registers under ``u_cmd`` in the flat netlist. The flat netlist names too few of its cells to split the rest by unit, and the registers that make the difference were not traced one by one.
* Both worst setup paths run from ``rst`` through the port gate of the top (``port_open``, which is low while ``rst`` is high) to a ready output of the block. In the hierarchical run the path passes the combinational arc of the reset tree model, a buffer and an AND gate, and reaches the port about 108 ps after its input delay. In the flat run synthesis merged the gate with the ready logic of ``gr_axil`` and drove the port through two BUFx2 cells, and the path takes 235.7 ps. The same logic is timed in both, but it is mapped differently.
* Both hold figures are the result-queue tile paths of ``gr_nhop`` described above, a register straight into a tile pin with no cell between. They differ by 0.2 ps.
* The largest register load is the same net in both runs. In the hierarchical run it is inside ``gr_reset_tree``, so the top shows only the 5 loads of ``port_open``.

The route-ACL build at the proof parameter set (``make synth UNIT=gr_fib_acl_formal HIER=1 SYNTH_JOBS=2``) has 15 unit instances in 13 distinct units and took 8 min 0 s, with 0.34 GB in its largest process. It has 121,206 cells and 26 macros. Its worst setup path is the same as that of the route build (+933.1 ps), and its worst hold path is the same ``gr_nhop`` path (-1.7 ps). Every register load is 33 or less. The flat run of this build has not been made.

The full-size builds (``UNIT=gr_fib`` and ``UNIT=gr_fib_acl``) have not been run this way.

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
     - 1 for a flop array or a flat array of at most 32 tiles, 2 for a flat array of packed banks with more than one tile row, and 3 for a tree of tile groups (``ram_1r1w_lat``, ``ram_pack_lat`` and ``ram_sp_lat`` in ``gr_ram_pkg``)
     - A write presented in cycle t updates the array at the end of cycle t + WR_LAT - 1
   * - ``RD_LAT``
     - ``WR_LAT`` in ``gr_ram_sp``. In the two-port wrappers 1 for a flop or flat array, and for a tree 2, or 3 where a read given as one copy reaches more than one cluster (``ram_1r1w_rd_lat`` and ``ram_pack_rd_lat``)
     - The data of a read presented in cycle t is on ``rdata`` in cycle t + RD_LAT. A two-port read may be shorter than the write. ``gr_ram_sp`` needs at least ``WR_LAT``, because its reads share the write pipe

The writes that a read returns follow from the two latencies, as the interface specification gives them (section "Table RAMs"). ``rdata`` holds until the data of the next read arrives. Give every copy of a table the same ``WR_LAT``, so that all copies are written in the same cycle.

With a ``WR_LAT`` of 1 or 2 the tiles form one flat array. The write and read enables select one tile row, every tile shares the address pins, and a register of the read row steers one read multiplexer in the next cycle. The default latencies keep such an array within 32 tiles.

With a ``WR_LAT`` of 3 or more the tiles are built as a tree of tile groups, so that no register drives more than about 32 tile pins. A group holds as many tile rows as fit in 32 tiles (at least one), and the last group takes the rows that remain. The groups are modules of their own (``gr_ram_rf_group`` and ``gr_ram_sp_group``) whose parameters depend only on their shape, so a tree has at most two group shapes. A request passes the tree as follows.

#. In the cycle before the cluster registers, the wrapper compares the tile row of a write with the rows of every cluster. Only the cluster that holds the row loads the write address, write data and, in ``gr_ram_1r1w_pack``, write mask into its cluster registers. A two-port read given as one copy to a wrapper of more than one cluster passes a cluster read address register that loads in the same way. Any other two-port read skips this cycle, and each cluster takes its own read copy, or the one copy, to its groups. Every group loads its own copy of the write enable in every cycle, and of the read enables where the read passes the cluster registers. In ``gr_ram_sp`` every access loads the address register of its cluster, and only a write loads the data register.
#. In the next cycle each group compares the row from its cluster, or of its read copy, with its own rows and numbers the row from the group's first row. Each group registers its own copy of the request. The read address and row load only on a read hit, because synthesis would merge copies that load every cycle from one source back into one register. The write address, row, data and mask load in every cycle from the cluster registers, which change only on writes to the cluster, and the ``keep`` attribute holds the copies of the groups apart. The read and write enables also load in every cycle. In ``gr_ram_sp`` the shared address and row load on a read or write hit, and the write data in every cycle.
#. In the next cycle each group decodes its row, and the tiles are read and written. A read also loads the group's one-hot row select, and a read that falls in another group clears it.
#. The read data is the AND of every tile row with its select bit, ORed over the rows of each group and then over the groups. ``gr_ram_or_tree`` writes both ORs out as balanced trees of two-input ORs, so Yosys maps the multiplexer to cells with no ``$shiftx`` or ``$bmux``.

The cluster and group registers take the place of the last two input stages, so a tree has WR_LAT - 3 write input stages before them and a flat array WR_LAT - 1. A two-port read passes min(RD_LAT, WR_LAT) - 2 input stages in a tree, one fewer where it goes through the cluster registers, and min(RD_LAT, WR_LAT) - 1 in a flat array. A two-port wrapper whose read is too short for its tree (below 2 cycles, or 3 through the cluster registers) builds a flat array instead. When ``RD_LAT`` is greater than ``WR_LAT``, a tree registers the read data of each group before the OR across the groups and places any further registers after it. A flat array or a flop array places all of them after the read multiplexer.

At full size the node pools, the root table, the run pools of levels 1, 2, 4 and 5, the next-hop table, the ECMP bucket copies and the ACL bucket tables derive a write latency of 3, and their lane copies a read latency of 2. A level-8 node lane copy (303 bits by 8,192) has 64 tile rows of five columns in 11 groups, ten of six rows and one of four. A level-2 run pool pair (two 26-bit banks by 210,944) has 1,648 tile rows of one column in 52 groups, 51 of 32 rows and one of 16. The RAMs inside ``gr_alloc_buddy``, ``gr_alloc_pending``, ``gr_alloc_limbo``, ``gr_build_runbuf`` and ``gr_resq`` derive 1 and use the default. The node free lists of ``gr_alloc_node`` (13 to 18 bits by 8,192 to 135,168) derive 3 and use it for reads as well. ``syn/gr_run_pool_syn.sv`` builds its banks at the latencies of ``gr_pool``, which are 3 for writes and 2 for reads at level 2. It gives each bank pair one read copy where the pool gives two, so at level 2 its pairs are flat arrays, not trees.

A node free list is a stack in its RAM with a few head registers in front of it. A request is granted from the head registers, or above the high-water mark once the list is empty, and is answered one cycle later at any RAM latency. Whenever the head registers and the reads under way leave room, the list reads the top of its stack, and the data fills a head register when it returns. A returned node is placed in a head register while there is room and written to the stack otherwise. ``gr_alloc`` gives every list RD_LAT / 4 + 2 head registers, with the quotient rounded down (two at full size), because its node requests are at least four cycles apart, so a request never waits for a refill. The bound checker ``gr_alloc_chk`` asserts this, and it also asserts that every granted node was free and that ``NODE_USED`` equals the nodes granted and not returned. The free list proof (``formal/gr_alloc_node.sby``) runs one list at a write latency of 2 and a read latency of 3.

A run word is 26 bits wide, so ``gr_ram_1r1w`` would leave 38 bits of every 64-bit tile unused. ``gr_ram_1r1w_pack`` holds several banks that share the write row and the read address, as many to a tile as fit in its 64 bits. Each bank writes its own slice of the tile word through the tile's write mask, so a write to one bank keeps the others. A read returns every bank of the row. Its default read latency is derived as in ``gr_ram_1r1w``, and at equal latencies a read returns the same writes. Without ``GR_ASAP7_MACROS``, or for words wider than half a tile, it is built from one ``gr_ram_1r1w`` per bank.

Two units use it for their lane copies:

* ``gr_pool`` places the eight run banks of each lane copy in four pairs of 26-bit banks. A pair is read when the lane addresses either of its banks, and the bank register of the lane picks the word it asked for, so the pool behaves as before.
* ``gr_nhop`` places four 16-bit buckets in each tile word, and the two low bits of the bucket address choose the bank. These bits are carried along with the read and pick the bucket when its data returns.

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

``make test-ram`` builds its testbench twice, once with the tile models of ``dv/unit/ram/`` and ``GR_ASAP7_MACROS`` and once with the flop arrays, and runs both in one step. Each of its 39 cases drives one wrapper and keeps its own model of the array. A case writes the first, the last and two other words of every tile row, reads and writes one word in the same cycle and reads it again in the next, reads back to back from the first and the last rows inward, writes a packed wrapper under every bank mask, and then mixes random reads, writes and idle cycles. The read data is compared in every cycle with the last read that is due, so a read that arrives a cycle early or late, or data that does not hold, is counted as a mismatch. A case that makes no check fails. Three faults were planted once by hand, each in a copy of the wrappers, and each made the macro build of the test fail: the register inside the tree left out (38,983 mismatches in the 12 cases with that register), the tile writes taken from the group inputs a cycle early (15,822 mismatches), and the row select of a single-port group not cleared by a read to another group (24,911 mismatches).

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
   * - five
     - ``gr_ram_1r1w_pack`` 26 x 3,000, five banks
     - Three groups of 10, 10 and 4 rows of three columns
     - Default (2, 2)

``make test-ram_tree`` checks the request trees of the three wrappers against a flat array with the same latencies. Its testbench is built with ``GR_RAM_GROUP_TILES=1`` and ``GR_RAM_CLUSTER_GROUPS=2``, so that wrappers of a few tile rows have two or three clusters of up to two groups, once with the tile models and ``GR_ASAP7_MACROS`` and once with the flop arrays. Both builds run the same 16 cases and must give the same results, because the flop build updates and samples its array in the same cycles as the tile build. A case whose shape has fewer than two clusters fails, so the test cannot pass at the shipped geometry.

The model applies a write presented in cycle t at the clock edge that ends cycle t + WR_LAT - 1. A read presented in cycle t samples the array at the edge that ends cycle t + min(RD_LAT, WR_LAT) - 1, before the write of that edge, and its data must show from cycle t + RD_LAT until the data of the next read arrives. Words are compared in every cycle, so a read that is early, late, issued twice or served from another cluster is counted as a mismatch. The two-port wrappers get the same request on every read copy.

Every case fills the array and then runs six phases of traffic, each reported as it ends with its read, check and error counts:

* random reads and writes in three cycles of four, with random bank masks, at the first and last words of every group, at recently written words and at any word
* bursts that write and read one word in every cycle, followed by one or two idle cycles
* bursts that alternate between clusters and between the groups of one cluster, each reading the word written in the cycle before
* writes and reads on both sides of every group boundary, and between the last and the first word
* a write followed one, two or three cycles later by a read of the same word, of a word in another cluster or of a word in another group of the same cluster
* a read followed by up to RD_LAT + 3 cycles without a read, with writes to the same word, during which the data must hold

A single-port case keeps one of the two requests where a phase plans both in one cycle. Every case counts the reads that sample a word at the edge of its write and one, two and three edges after it, and fails if any of these counts is zero (the first is not counted for a single-port case, where it cannot occur). The run stops on a cycle watchdog at 60,000 cycles and, because a loop that never advances time is not seen by the watchdog, after ``RAM_TREE_TIMEOUT`` seconds (300 by default).

.. list-table::
   :header-rows: 1

   * - Cases
     - Wrapper and shape
     - Tree at the test geometry
     - Read copies and latencies
   * - narrow
     - ``gr_ram_1r1w`` 40 x 512
     - Four groups of one row, two clusters
     - One copy and one per cluster, each at the natural latencies and at a larger pair
   * - wide
     - ``gr_ram_1r1w`` 70 x 600
     - Five groups of one row of two columns, three clusters, the last row and cluster short
     - As narrow
   * - pair
     - ``gr_ram_1r1w_pack`` 26 x 400, two banks
     - Four groups of one row, two clusters, the last row short
     - As narrow
   * - narrow and wide single-port
     - ``gr_ram_sp`` 39 x 8,192 and 50 x 5,000
     - Four groups in two clusters, and three groups of two columns in two clusters
     - Natural latency and a larger pair

The natural latencies are those of ``ram_1r1w_lat``, ``ram_1r1w_rd_lat``, ``ram_pack_lat``, ``ram_pack_rd_lat`` and ``ram_sp_lat``. The larger pair takes the natural write latency plus one for writes and plus three for reads.

With the cluster registers in the wrappers, where every tree has a natural write latency of 3 and a natural read latency of 2 or 3, both builds pass with 85,714 checks each. The whole step took 23 s and 40 CPU seconds with an empty compiler cache. Each case draws its traffic from a generator of its own, so the two builds drive the same requests in the same cycles. The wrappers before the cluster level, at their natural latencies of 2, passed too. Three faults were planted in the wrappers with cluster registers, each in a copy of the sources through a module that takes the name and ports of a wrapper and feeds the renamed wrapper, and the tile build of the test failed on each.

.. list-table::
   :header-rows: 1

   * - Fault
     - Result
   * - ``gr_ram_1r1w`` serves every read of the second cluster from the same word of the first
     - 18,569 mismatches in the 8 narrow and wide cases
   * - ``gr_ram_1r1w`` issues a read again in the next cycle when no read follows it
     - 883 mismatches in the 8 narrow and wide cases
   * - ``gr_ram_1r1w_pack`` and ``gr_ram_sp`` present every write one cycle late, and ``gr_ram_sp`` drops a read that meets the late write
     - 10,771 mismatches in the 4 pair and the 4 single-port cases

A read issued again is not visible at the ports of ``gr_ram_sp``, because no write can reach its array between the two samples.

Two trees of the full-size design are timed on their own, with the wrapper ports budgeted like the ports of a unit. ``make synth UNIT=gr_node_lane`` takes one lane copy of the level-8 node pool, and ``make synth UNIT=gr_run_pair`` one bank pair of the level-2 run pool, both at their default latencies. The figures below were taken before the wrappers had cluster registers, when both defaults were 2. At the current defaults ``gr_node_lane`` writes in 3 cycles and reads in 2, and ``gr_run_pair``, read as one copy across its two clusters, writes and reads in 3.

.. list-table::
   :header-rows: 1

   * - Figure
     - gr_node_lane, ``make synth``
     - Synthesis step of the third ``make place-unit`` run
   * - Cells, macros and port buffers
     - 26,932, 320 and 628
     - 26,849, 320 and 632
   * - Setup slack (WC), worst
     - +1,334.3 ps, from a tile's read data to ``rdata``, 5 cells
     - +1,245.1 ps, ``waddr`` to a group's write data register, 11 cells
   * - Setup slack (WC), tile read data to ``rdata``
     - +1,334.3 ps, as the worst
     - +1,280.7 ps, 6 cells
   * - Setup slack (WC), inputs to group registers
     - +1,374.9 ps, ``waddr`` to a group's write address register, 9 cells
     - +1,245.1 ps, as the worst
   * - Setup slack (WC), register to register
     - +2,129.5 ps
     - +2,150.5 ps
   * - Setup slack (WC) into the tile pins
     - +2,208.7 ps or more
     - +2,209.4 ps or more
   * - Hold slack (BC), worst
     - +7.5 ps, a group's write data register to its tiles, no cell between
     - +7.5 ps, the same path

Synthesis took 3 min 34 s at a peak of 0.3 GB. Every tile pin is driven from a register of its own group, which loads at most 30 pins. In an earlier run of this tree the group registers loaded in every cycle, and Yosys merged the copies of all 11 groups into one register per bit, which drove all 2,240 read address pins and missed setup by 117.6 ps. The read address registers now load only on a hit, and the write registers, which load in every cycle from their cluster register, carry the ``keep`` attribute.

The other figures are missing. ``make place-unit UNIT=gr_node_lane`` was tried three times. The first run was stopped after 42 minutes in macro placement (step 2_2, 320 macros), on a machine shared with other runs. For the second, ``syn/tile_macros.tcl`` placed the tiles in rows of 39 from the top of the 486 um die in 8 seconds, in name order so that the tiles of each group sit together, with the 2 um halo around each tile. Global placement and the resizer then ran (41% and, after repair, 45% utilization), but detailed placement failed after 48 minutes on 7,486 instances (DPL-0036). Of the 1,000 that the log names, 998 are buffers that the resizer added on the group nets and 2 are write data registers of a group. The tiles leave only 4 um channels between them, which their halos block, and the likely cause is that the cells which global placement put beside their tiles could not be moved to free rows within the legalizer's reach. This was not checked in the failed database.

For the third run the die was enlarged and the tile rows were spread down the core. ``CORE_UTILIZATION`` is 35 for this unit instead of 40, which gives a 519.8 um die in which the tiles take 34% of the core (517.7 by 517.6 um). ``syn/tile_macros.tcl`` places eight rows of 41 tiles, still in name order with the halos of neighboring tiles touching, and leaves a 27.1 um channel of free cell rows between tile rows. Its synthesis step gave the figures in the second column of the table above.

In the first attempt of the third run the top tile row lay against the top of the core. Global placement passed (8 min 25 s without the pins and 10 min 31 s with them, 5,663 um² of cells), and the resizer inserted 29,648 buffers on 6,722 nets and resized 2,554 cells, which raised the utilization from 35% to 38%. Detailed placement was stopped by hand after 11 minutes, at 39 min 7 s of the run and a peak of 1.0 GB, because a check of the resized database (step 3_4) showed cells beyond its reach. Of its 89,099 cells, 28,377 lay inside the tile rows, where the rows are cut, and 764 of them, all in the top 11 um of the core, were more than 100 rows from a free row, the vertical limit that the legalizer reports (``DPL-0005``). The script now centers every tile row in its pitch, so that the top row also has half a channel above it and no point of a tile row is more than 70 rows from a channel.

The second attempt, with the centered rows, ran on a heavily loaded machine, where its steps got about a third of a core each. It was stopped by hand after 34 min 3 s at a peak of 0.7 GB, in global placement without the pins (step 3_1), at iteration 220 of the 416 that the first attempt needed, because it could not have reached detailed placement before the results were due. It has no placed figure, and whether the centered rows legalize has not been seen.

The hold slack of +7.5 ps into the tile data pins is therefore not yet confirmed after placement, and wire delay on the address fan-out and the read tree has not been seen. ``make synth UNIT=gr_run_pair`` was stopped after 49 minutes, 39 of them in ABC technology mapping (step 1_2), so the level-2 run pool tree has no figure.

RAM latencies
-------------

A wrapper's write latency is the number of cycles from a write presented at its ports to the array update, counted so that a latency of 1 updates the array at the end of the presenting cycle. Its read latency is the number of cycles from a read presented to its data on ``rdata``. A wrapper of more than 32 tiles is a tree of tile groups. It has a write latency of 3 (cluster register, group register, tile) and a lane read latency of 2, and a single-port tree has 3 for both, because its reads share the write pipe. Every copy of one table has the same write latency. The latencies below are those of the full-size build, worked out from the wrapper geometry in ``gr_pkg``.

.. list-table::
   :header-rows: 1

   * - RAM
     - Wrapper and shape
     - Tiles per copy
     - Write latency
     - Read latency
   * - Next-hop table, one copy per lane
     - ``gr_ram_1r1w``, 65,536 x 64
     - 512
     - 3
     - 2
   * - ECMP buckets, one lane copy per lane
     - ``gr_ram_1r1w_pack``, 131,072 x 4 x 16
     - 1,024
     - 3
     - 2
   * - ECMP buckets, control copy
     - ``gr_ram_sp``, eight banks of 65,536 x 16
     - 32 per bank
     - 3 (that of the lane copies)
     - 3
   * - Result queue, one per lane
     - ``gr_ram_1r1w``, 128 x 128
     - 2
     - 1
     - 1
   * - ECMP member counts (next-hop engine)
     - ``gr_ram_sp``, 4,096 x 8
     - 2
     - 1
     - 1
   * - Bucket member indexes (next-hop engine)
     - ``gr_ram_1r1w``, 128 x 7
     - Flops
     - 1
     - 1
   * - ACL bucket tables, one lane copy per table, way and lane
     - ``gr_ram_1r1w``, 144 x 1,692
     - 54
     - 3
     - 2
   * - ACL bucket tables, control copy per table and way
     - ``gr_ram_sp``, 144 x 1,692
     - 44
     - 3 (that of the lane copies)
     - 3
   * - ACL result delay ring
     - ``gr_ram_1r1w``, 68 x 76
     - 2
     - 1
     - 1
   * - Rule directory, eight banks
     - ``gr_ram_sp``, 4,096 x 20
     - 2
     - 1
     - 1
   * - Counter slice and its replica, 64 slices per lane
     - ``gr_ram_1r1w``, 512 x 80
     - 8
     - 1
     - 1
   * - Counter snapshot, eight banks
     - ``gr_ram_sp``, 4,096 x 80
     - 6
     - 1
     - 1

The resolve stage keeps its four cycles with these latencies. The bucket read is presented from the ACL merge and the next-hop read from the bucket data as it leaves the read tree, so the tile-group registers of both tables stand where the stage registers stood. The next hop's data passes the result format into the result queue in the cycle it returns. Two paths are therefore longer than before: from a bucket tile through its 1,024-row read tree and the four-bucket select to the group registers of the next-hop table, and from a next-hop tile through its 512-row read tree to the head of the result queue and its RAM. Both meet setup and hold in the block run of ``gr_nhop`` (see "Whole block and sub-blocks").

The classifier takes the bucket index of each table from the hash's CRC register into the group registers of the lane copies, which stand in for its own address register, so the tiles are sampled four cycles after the key, as with flat tiles, and the stash and the committed generation are compared in that cycle. The result is ready 11 cycles after the key and waits in the delay line until the resolve stage. The rule engine waits one more cycle for each control-copy read, and it switches the committed generation only after the last staged bucket write has landed in the lane copies. The counters keep one-cycle RAMs, so a counter read still takes 6 cycles from dispatch.

Node and run pools
------------------

``gr_pool`` now builds its deep copies as tile-group trees and takes the block flow. To synthesize one level, run::

   make synth UNIT=gr_pool POOL_LEVEL=8

Levels 8 to 15 have the smallest pools below the root: two node lane copies of 64 tile rows and five columns, a node control copy of four fakeram7_2048x39 rows and eight columns, four run bank pairs per lane of four tile rows each, and eight run control banks of one tile each. This gives 672 fakeregfile_128x64 and 40 fakeram7_2048x39 tiles. Level 1 has node lane copies of 128 tile rows and run bank pairs of 160 rows, 2,560 fakeregfile_128x64 and 144 fakeram7_2048x39 tiles in all. The block-flow figures of ``gr_pool`` go in the table of "Whole block and sub-blocks". That table has the level-2 and level-3 pools as instances of ``gr_levels``, and no run of ``make synth UNIT=gr_pool`` in the block flow has a figure yet.

Flat-array figures
~~~~~~~~~~~~~~~~~~

The figures below were taken by the unit flow with flat tile arrays, before the tile-group trees, and do not describe the current RTL.

.. list-table::
   :header-rows: 1

   * - Figure
     - LEVEL = 8
     - LEVEL = 1
   * - Cells, macros and port buffers
     - 83,780, 712 and 1,761
     - 328,834, 2,704 and 1,777
   * - Setup slack (WC), worst
     - -9,009.5 ps, ``ctl.node_addr`` to the write address of a node tile, 1 cell
     - -88,040.6 ps, ``ctl.run_we`` to the write enable of a run tile, 8 cells
   * - Setup slack (WC), read side
     - +1,251.9 ps, read row register to ``rd1.node_rdata``, 12 cells
     - +1,078.4 ps, run tile to ``rd1.run_rdata``, 12 cells
   * - Setup slack (WC), register to register
     - +2,167.3 ps
     - +2,080.5 ps
   * - Hold slack (BC), worst
     - +32.4 ps
     - +63.0 ps
   * - Synthesis time
     - 4 min 31 s, peak 0.8 GB
     - 13 min 21 s

The read side met setup. Every failing path started at a port that drove one pin of every tile of a copy (672 write address pins at level 8), and the synthesized netlist kept each such net on one BUFx2. The tile-group wrappers now register the read and write addresses, the write enables, the write data and the write mask once per group of tile rows, so no register drives more than about 32 tile pins.

Level stage timing
------------------

The RAM wrappers take their write and read latencies from their depth
(section "RAM tile trees"). A flop array or a flat array of at most 32
tiles takes 1 cycle either way, except a flat array of packed banks with
more than one tile row, which takes 2 cycles to write. Its write mask
repeats each bank's enable over the bank's bits, so one enable would reach
every tile row. The array therefore registers the enables once per tile
row, and each copy reaches the mask bits of one tile. A tree of tile groups takes 3 cycles to
write, because every write passes a cluster register and a group
register, and 2 cycles to read, because a lane read reaches the group
registers either directly (one cluster) or as one copy per cluster. The
single-port control copies send reads through the same pipe as writes, so
they read at their write latency, 3 cycles in a tree and 2 in the flat
copies of levels 0, 3 and 6 to 15. The package turns these into one table per pool
(``NODE_WR_LAT``, ``NODE_RD_LAT``, ``RUN_WR_LAT``, ``RUN_RD_LAT``,
``NODE_CTL_RD_LAT`` and ``RUN_CTL_RD_LAT``). Every copy of a table has the
table's write latency, so the lane and control copies are written in the
same cycle, and a lane read of a tree samples its array one cycle before a
write presented with it would land.

A lane read that would reach more than 32 tile groups through one request
is given as one copy per cluster (``node_read_copies`` and
``run_read_copies`` in ``gr_pkg``). The level stage registers the operands
of the run address once per copy, and the stage above it forms one copy of
the next level's node request from its own copy of the run select.

The level stage (section "Lookup at one level" of the trie format page)
presents the node read of levels 1 and up one cycle ahead of the token and
takes the first popcount part on the node word in the cycle it arrives. A
stage that would be shorter than 5 cycles holds the node word in pad
registers. At full size this gives:

.. list-table::
   :header-rows: 1

   * - Level
     - Node or root table, lane copies (read, write)
     - Node or root table, control copy (read, write)
     - Run pool, lane copies (read, write)
     - Run pool, control copies (read, write)
     - Lane read copies (node, run)
     - Node pad registers
     - Stage cycles
   * - 0 (root table)
     - 2, 3
     - 3, 3
     - 1, 2
     - 2, 2
     - 1, 1
     - 0
     - 5
   * - 1
     - 2, 3
     - 3, 3
     - 2, 3
     - 3, 3
     - 1, 1
     - 0
     - 5
   * - 2
     - 2, 3
     - 3, 3
     - 2, 3
     - 3, 3
     - 3, 8
     - 0
     - 5
   * - 3
     - 2, 3
     - 3, 3
     - 1, 2
     - 2, 2
     - 6, 1
     - 1
     - 5
   * - 4
     - 2, 3
     - 3, 3
     - 2, 3
     - 3, 3
     - 2, 1
     - 0
     - 5
   * - 5
     - 2, 3
     - 3, 3
     - 2, 3
     - 3, 3
     - 4, 1
     - 0
     - 5
   * - 6
     - 2, 3
     - 3, 3
     - 1, 2
     - 2, 2
     - 2, 1
     - 1
     - 5
   * - 7
     - 2, 3
     - 3, 3
     - 1, 2
     - 2, 2
     - 1, 1
     - 1
     - 5
   * - 8
     - 2, 3
     - 3, 3
     - 1, 2
     - 2, 2
     - 1, 1
     - 1
     - 5
   * - 9
     - 2, 3
     - 3, 3
     - 1, 2
     - 2, 2
     - 1, 1
     - 1
     - 5
   * - 10
     - 2, 3
     - 3, 3
     - 1, 2
     - 2, 2
     - 1, 1
     - 1
     - 5
   * - 11
     - 2, 3
     - 3, 3
     - 1, 2
     - 2, 2
     - 1, 1
     - 1
     - 5
   * - 12
     - 2, 3
     - 3, 3
     - 1, 2
     - 2, 2
     - 1, 1
     - 1
     - 5
   * - 13
     - 2, 3
     - 3, 3
     - 1, 2
     - 2, 2
     - 1, 1
     - 1
     - 5
   * - 14
     - 2, 3
     - 3, 3
     - 1, 2
     - 2, 2
     - 1, 1
     - 1
     - 5
   * - 15
     - 2, 3
     - 3, 3
     - 1, 2
     - 2, 2
     - 1, 1
     - 1
     - 5

Every stage takes 5 cycles, so the lookup latency stays at 86 cycles
(intake 1, levels 80, resolve 4, result queue 1). The level-0 root table
reads in 2 cycles from the token's own cycle, and the deeper node pools
read in 2 cycles from one cycle ahead, so every level below the root with
a one-cycle run pool has one pad register, which is where the node word
register was before. The path into the first popcount part starts at the node read
data register of the wrapper at levels 0, 1, 2, 4 and 5, and at the pad
register elsewhere. The node read address of levels 1 and up comes from
the previous level's run word through its decode, into the node tile
group registers, in place of the previous stage's output register.

With ``GR_FORMAL_CFG`` and ``GR_FORMAL_LAT`` the proofs use unequal
latencies. Level 0 reads its root table in 1 cycle and its run pool in 3
cycles (write 2), which gives a stage of 6 cycles, and level 1 reads its
node pool in 3 cycles (write 2) and its run pool in 1, which gives 5
cycles.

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

The whole block has no timing figure, and it is a listed miss. Two full-size runs of the route build (``make synth UNIT=gr_fib``) were made, both on sources from before the packing of the pools, which held 87,512 fakeregfile_128x64 and 3,346 fakeram7_2048x39 instances. Almost all of the logic of that design was the tile selection and read multiplexers of these RAMs. The first, flat, was ended by signal 9 after 1 h 27 min in the SHARE pass of coarse synthesis, at a peak of 11.5 GB, while parallel testbench builds took up the machine's 23 GB. The second, with ``SYNTH_HIERARCHICAL=1``, was stopped after 2 h 24 min in the check pass that follows coarse synthesis (pass 6.6 of step 1_2), at 1.3 GB, to free the machine for the test runs. The packed route build has 63,800 fakeregfile_128x64 tiles, and its check passes are far shorter (see above). Its two later runs on the tile-group wrappers were stopped as well (see "Whole block and sub-blocks"). A full-size run will need a machine of its own for several hours.

A flat run of the route build with the small pools of the pool tests (``make synth UNIT=gr_fib_small``), on the same unpacked sources, passed coarse synthesis and reached ABC technology mapping after 2 h 35 min, at a peak of about 9.8 GB, and was still in ABC after 3 h 30 min, when it was stopped. The route-ACL build (``make synth UNIT=gr_fib_acl``) was not started, because it contains the whole route build. Timing of the block is therefore given unit by unit, and the full-size RAM tile trees are timed on their own.

Reports of the whole block
~~~~~~~~~~~~~~~~~~~~~~~~~~

When you synthesize the whole block, two kinds of lines are added to the report, and ``make synth`` prints them with the others. The block flow writes them in ``syn/block_timing.tcl``. The unit flow, which times the block at the proof parameter set (``gr_fib_formal``), writes them in ``syn/timing.tcl``. Both scripts take the path lines from ``syn/report_paths.tcl``. A ``path`` line gives the worst setup path at WC or the worst hold path at BC between two tables, in the format of the other path lines. The paths start at the clock pins of the tiles and end at the registers named below.

.. list-table::
   :header-rows: 1

   * - Path
     - From
     - To
   * - ``bucket_to_next_hop``
     - The ECMP bucket lane tiles (``u_bkt_ram``), through their read tree and the four-bucket select
     - The tile-group registers of the next-hop table (``u_nh_ram``)
   * - ``next_hop_to_queue``
     - The next-hop tiles (``u_nh_ram``), through their read tree
     - The registers and tiles of the result queue (``u_resq``)
   * - ``run_to_node``
     - The run pool tiles of every level (``g_run_pair``), through their read tree and the run decode
     - The tile-group registers of the node lane copies of every level (``g_node_lane``)

A design without the tiles or the registers of a path prints ``path <name> none``, and a design that has both but no path between them prints ``none`` in place of the figures. An ``inst`` line gives the worst setup slack at WC and the worst hold slack at BC of the paths that end at a register or tile of one unit instance: ``u_lkfe``, ``u_walk0``, ``u_walk1`` and ``u_pool`` of every level, ``u_nhop``, ``u_cmd``, ``u_build``, ``u_alloc``, and in the route-ACL build ``u_acl``, ``u_aclupd`` and ``u_cnt``. A path between two units counts for the unit that captures it, and paths into output ports are left out. In the unit flow an instance with no register prints ``inst <name> none``. The block flow prints a line for every instance at the top of the design that holds a register or tile, so it also serves the other units of ``BLOCK_UNITS``. Hierarchical synthesis flattens a unit below its keep size into the block, and the script finds its cells by the instance path in their names.

The route build at the proof parameter set (``make synth UNIT=gr_fib_formal``) has no tile tree, so all three paths print ``none``. Its units gave the following.

.. list-table::
   :header-rows: 1

   * - Instance
     - Setup slack (WC)
     - Hold slack (BC)
   * - u_lkfe
     - +1,147.0
     - +51.2
   * - g_level[0].u_walk0, u_walk1, u_pool
     - +1,307.4, +1,368.2, +1,286.4
     - +45.5, +45.5, +49.4
   * - g_level[1].u_walk0, u_walk1, u_pool
     - +1,620.0, +1,620.0, +1,603.4
     - +48.0, +49.6, +50.2
   * - u_nhop
     - +1,243.3
     - -1.7
   * - u_cmd
     - +1,078.6
     - +46.9
   * - u_build
     - +1,197.6
     - +36.7
   * - u_alloc
     - +945.8
     - +17.8

The -1.7 ps of ``u_nhop`` is a read address register of a result queue tile with no cell between them (``read_ptr`` to ``raddr_in``). The block run of ``gr_nhop`` printed figures for ``bucket_to_next_hop`` and ``next_hop_to_queue`` (see "Whole block and sub-blocks"). Only ``run_to_node`` has not been seen with figures, because the timing of ``gr_levels`` was stopped. Its tile and register patterns were checked with a separate script on the netlist of ``make synth UNIT=gr_level`` (level 8), where they find the 640 node tiles, the 32 run tiles and the group registers of both node lane copies, and report paths from those tiles into the walk registers.

Routed layouts
--------------

``make pnr`` takes a design through the whole flow, from synthesis to detailed routing and the final report, with the same configuration and constraints as ``make synth``. A run passes when every signal net is routed, the detailed router leaves no violation, and setup and hold slack are at least zero at both corners (WC and BC) with the clock at 2.604 ns. To lay out one run, give its name::

   make pnr UNIT=gr_cmd_decode

Without ``UNIT`` the target lays out every run of ``PNR_RUNS`` in turn and then prints one summary line per run. It writes into ``build/pnr/`` (``PNR_WORK=<folder>`` moves it), uses 4 threads (``PNR_CORES``), and resumes a stopped run from its last finished stage. The target is not part of ``make ci``.

Layout settings
~~~~~~~~~~~~~~~

``make pnr`` sets ``LAYOUT=1``, which adds the following to ``syn/config.mk``. The reason for each is given there.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Purpose
   * - ``PLACE_DENSITY``
     - 0.55
     - Room for the pin access of the detailed router
   * - ``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT``, ``CELL_PAD_IN_SITES_DETAIL_PLACEMENT``
     - 1
     - One free site on each side of a cell, for the same reason
   * - ``GPL_ROUTABILITY_DRIVEN``
     - 1
     - Spreads cells out of congested bins during global placement
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps
     - Hold is repaired before routing, and the routed wires change it
   * - ``MACRO_PLACE_HALO``
     - 5 µm
     - A channel around each macro for buffers and its pin escape
   * - ``PRE_CTS_TCL``, ``PRE_GLOBAL_ROUTE_TCL``
     - ``syn/hold_repair.tcl``
     - Gives ``port_clk`` the latencies of the clock tree before each repair (see "Port constraints"), and lets hold repair insert as many buffers as the design has cells, instead of 20%
   * - ``CORE_UTILIZATION``
     - 6 for gr_nhop_lane, 5 for gr_acl_table
     - A die whose edges hold the unit's pins
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/layout.tcl``
     - Writes the figures of the summary

Summary line
~~~~~~~~~~~~

``syn/pnr_summary.py`` reads the reports of each run and prints one line. It takes each figure from one source, as follows.

.. list-table::
   :header-rows: 1

   * - Figure
     - Source
   * - Cells, macros and cell area (fill and tap cells left out), die area
     - ``reports/.../6_layout.rpt``, written by ``syn/layout.tcl`` in the final report step
   * - Signal nets with two or more pins, and how many of them have wires
     - The same report
   * - Earliest and latest sink of the clock tree at WC and at BC, and the ``port_clk`` latencies taken from them
     - The same report, from the routed tree with the extracted parasitics
   * - Worst setup and hold slack at WC and at BC, and the worst hold slack from an input and to an output
     - The same report, from the final report's timing, which uses the extracted parasitics and the latencies above
   * - The ``port_clk`` latencies of the last repair
     - ``results/.../6_final.sdc``
   * - Detailed-router violations after the last iteration
     - ``detailedroute__route__drc_errors`` in ``logs/.../5_2_route.json``
   * - Ports with both a minimum and a maximum delay
     - ``results/.../6_final.sdc`` against the ports of ``results/.../6_final.v``, clock ports left out

A missing file, a missing figure, a line that the script cannot parse or an SDC without both ``port_clk`` latencies fails the run, and the script exits with 2. A run that misses (an unrouted net, a violation, negative slack or a port without both delays) prints ``MISSED`` with the reasons, and the script exits with 1.

Runs
~~~~

The whole block is laid out at the small parameter set of the proofs (``GR_FORMAL_CFG``, see doc/formal.rst), because the full-size route build holds 63,800 fakeregfile_128x64 tiles. At that size the trie has stride 2 and two levels, but the result queues, the completion queue and the allocator's lists keep their full depth, so 26 fakeregfile_128x64 tiles remain: 16 in the allocator's limbo ring, 8 in its pending list and one in each lane's result queue. The units are laid out at full size where they have fewer than about 40,000 cells.

.. list-table::
   :header-rows: 1

   * - Run
     - Top
   * - gr_fib_formal
     - gr_fib, route build, ``GR_FORMAL_CFG``
   * - gr_fib_acl_formal
     - gr_fib, route-ACL build, ``GR_FORMAL_CFG`` (synthesized, not in ``PNR_RUNS``, see below)
   * - gr_cmd_decode, gr_nhop_lane, gr_lkfe, gr_cmd
     - As for ``make synth``
   * - gr_acl_table
     - gr_acl_table, the bucket-slot compare and first pick of one ACL table in one lane, full size
   * - gr_level
     - gr_level_syn, the walks of both lanes with the pools of one level (``POOL_LEVEL``, 8 by default). Not in ``PNR_RUNS``, because its layout has not been tried

A run resumes from its last finished stage, but a source file or a file in ``syn/`` that is newer than its synthesis restarts it from synthesis. Do not add or touch files in ``syn/`` while a layout runs.

Results
~~~~~~~

Every run of ``PNR_RUNS`` has ended on the current sources, and all six met. The route build at the small parameter set was laid out by the flow call of ``make pnr UNIT=gr_fib_formal``, with 4 threads up to global route and 5 in detailed routing, and printed::

   pnr gr_fib_formal: cells 43206 macros 26 area 13025.0 um2 die 31553.5 um2 nets 43425/43425 routed drc 0 setup WC +36.2 setup BC +479.6 hold WC +55.1 hold BC +20.4 port hold WC in +56.0 out +318.3 BC in +82.5 out +26.8 ps ports 543/543 min+max, sinks WC 256.3-317.9 BC 154.2-211.8 ps port_clk 154.2/317.9 ps (repair 192.6/374.4), met

Its stages took 48 minutes, of which detailed routing took 27 minutes at a peak of 16.7 GB with no other large job on the machine. Hold repair inserted 136 buffers after clock tree synthesis and 349 after global route. The detailed router needed 6 iterations, which left 9,423, 1,155, 774, 20, 4 and 0 violations. The worst setup path at WC runs from ``rst`` to ``key1_tready``, from an input to an output, which is charged the whole spread of the port clock. The worst hold path at BC runs from a register of the allocator's pending list into its tile. The flow's own final report, with the latencies of the last repair, gives -29.7 ps of hold slack at BC on ``cpl_tdata[4]``, because it waits for a latest sink of 374.4 ps that the routed tree does not have.

``make pnr UNIT=gr_cmd_decode PNR_CORES=2`` took 16 minutes at a peak of 2.0 GB and printed::

   pnr gr_cmd_decode: cells 4979 macros 0 area 528.8 um2 die 1121.5 um2 nets 5092/5092 routed drc 0 setup WC +366.4 setup BC +693.3 hold WC +26.7 hold BC +15.9 port hold WC in +26.7 out +83.6 BC in +17.0 out +15.9 ps ports 919/919 min+max, sinks WC 127.0-147.3 BC 63.9-75.5 ps port_clk 63.9/147.3 ps (repair 71.9/156.8), met

Hold repair inserted 493 buffers after clock tree synthesis and 42 after global route. The worst hold slack at BC is that of an output.

``make pnr UNIT=gr_lkfe`` ran with 2 threads up to global route and 6 in detailed routing. Its stages took 17 minutes at a peak of 7.1 GB, and it printed::

   pnr gr_lkfe: cells 21461 macros 0 area 2572.9 um2 die 5238.4 um2 nets 22226/22226 routed drc 0 setup WC +116.1 setup BC +561.6 hold WC +14.8 hold BC +16.6 port hold WC in +14.8 out +137.9 BC in +32.2 out +16.6 ps ports 2048/2048 min+max, sinks WC 156.0-189.0 BC 89.1-110.6 ps port_clk 89.1/189.0 ps (repair 105.0/208.2), met

Clock tree synthesis inserted 531 hold buffers and left -19.5 ps at BC on ``acl_key[190]``, an output, and the repair after global route inserted 123 more and left no hold failure. The detailed router needed 5 iterations (2,369, 247, 108, 3 and 0 violations). The worst hold slack at WC is that of an input and at BC that of an output. The flow's own final report gives -2.6 ps at BC on ``acl_key[558]``, with the latest sink of 208.2 ps that the repair used.

``make pnr UNIT=gr_nhop_lane`` ran with 2 threads up to global route and 8 in detailed routing. Its stages took 19 minutes at a peak of 10.6 GB, and it printed::

   pnr gr_nhop_lane: cells 14297 macros 0 area 1360.3 um2 die 14159.8 um2 nets 18558/18558 routed drc 0 setup WC +761.2 setup BC +1215.3 hold WC +25.5 hold BC +13.8 port hold WC in +25.5 out +147.8 BC in +38.5 out +13.8 ps ports 4781/4781 min+max, sinks WC 115.6-153.0 BC 66.4-95.4 ps port_clk 66.4/153.0 ps (repair 77.7/168.8), met

Clock tree synthesis inserted 110 hold buffers, and global route found no hold failure. The detailed router needed 7 iterations (3,109, 588, 347, 4, 1, 1 and 0 violations). The flow's own final report gives -2.0 ps at BC on ``out_result[8]``, with the latest sink of 168.8 ps that the repair used.

``make pnr UNIT=gr_acl_table`` ran with 3 threads up to global route and 6 in detailed routing. Its stages took 32 minutes at a peak of 19.8 GB, of which detailed routing took 20 minutes, and it printed::

   pnr gr_acl_table: cells 22031 macros 0 area 2379.5 um2 die 33731.4 um2 nets 25690/25690 routed drc 0 setup WC +706.2 setup BC +1201.2 hold WC +26.3 hold BC +35.3 port hold WC in +26.3 out +285.6 BC in +62.3 out +47.1 ps ports 3917/3917 min+max, sinks WC 189.8-231.0 BC 115.0-150.9 ps port_clk 115.0/231.0 ps (repair 155.6/285.0), met

Clock tree synthesis inserted 433 hold buffers, and global route found no hold failure. The detailed router needed 7 iterations (5,896, 1,016, 670, 27, 1, 1 and 0 violations). The unit no longer holds its table's stash, so it has 22,031 cells and 3,917 ports. The flow's own final report gives -6.9 ps at BC on ``cand[41]``, with the latest sink of 285.0 ps that the repair used.

``make pnr UNIT=gr_cmd`` ran with 2 threads up to global route and 6 in detailed routing, with ``CORE_UTILIZATION = 25`` because 5,954 pins did not fit the edge of the die at 40%. Its stages took 42 minutes at a peak of 19.4 GB, of which detailed routing took 25 minutes, and it printed::

   pnr gr_cmd: cells 56418 macros 0 area 6853.6 um2 die 22718.6 um2 nets 57752/57752 routed drc 0 setup WC +267.8 setup BC +585.5 hold WC +13.6 hold BC +25.1 port hold WC in +13.6 out +240.6 BC in +65.0 out +25.1 ps ports 5953/5953 min+max, sinks WC 224.6-270.9 BC 135.1-170.0 ps port_clk 135.1/270.9 ps (repair 175.3/316.5), met

Clock tree synthesis inserted 1,370 hold buffers, and global route found no hold failure. The detailed router needed 7 iterations (10,910, 1,482, 778, 20, 2, 2 and 0 violations). The flow's own final report gives -20.5 ps at BC on ``route.cmd_data[762]``, with the latest sink of 316.5 ps that the repair used.

The following are not laid out.

.. list-table::
   :header-rows: 1

   * - Design
     - Reason
   * - gr_fib_acl_formal
     - 96,441 cells with 19,090 registers, from ``make gates``. The rule counters (4,348 registers), the ACL lanes (3,299), the rule engine (2,284) and the completion queue (1,837) keep much of their width at the small parameter set. No smaller parameter set exists, and 60,000 cells already take 18 GB on this machine
   * - gr_alloc_buddy
     - 81,114 cells and 409 macros (``make synth``)
   * - gr_level
     - Not tried. At level 8 its pools hold 712 macros (see "Node and run pools")
   * - Full-size block
     - 63,800 fakeregfile_128x64 tiles in the route build (see above)

Gate-level check
----------------

The top-level testbench (``dv/tb``) cannot run on a netlist. It is built by Verilator with classes, reads and writes the tables by backdoor through the RTL hierarchy, binds checkers to internal signals, and its reference model and table generators are written for the full-size package. ``make gates`` therefore runs a small testbench of its own, ``dv/gates/gr_fib_gates_tb.sv`` with the files it includes from ``dv/gates``, on the synthesized netlist of each build at the small parameter set, in Icarus Verilog. The netlist is the one that ``make pnr`` lays out (``1_2_yosys.v``), with the ASAP7 cell models (``*RVT*.v`` and ``empty.v`` of the platform) and the tile models of ``dv/unit/ram``. ``GATES_NETLIST=final`` simulates the routed netlist (``6_final.v``) instead. Icarus gives every register an unknown value at time zero, and the testbench sets no initial value.

The testbench computes every expected value itself, from the field layout of the small parameter set, a longest-prefix search over its own route list, its own copy of the ECMP buckets and the flow hash of the specification, its own copy of the ACL rules and their staged changes, and its own copy of the error and interrupt registers. Every command must complete with the tag, opcode, code and data that the testbench expects, and a completion that no command is waiting for is an error. It prints the checks and errors of each part as it goes. It checks the following:

* From the first cycle after reset to the end, every control output is known: both key ready signals, both result valid signals, command ready, completion valid, the ready and valid signals of the five AXI4-Lite channels and ``irq``. A result, completion or read response that is valid has no unknown bit. A result, completion, write response or read response that its sink refuses must still be offered, unchanged, in the next cycle, unless ``rst`` is high in that cycle.
* In every cycle in which ``rst`` is high, from the first cycle of the run, and in cycles 0 to 3 after each reset, both key ready signals, command ready, both result valid signals, completion valid, ``awready``, ``wready``, ``arready``, ``bvalid``, ``rvalid`` and ``irq`` must all be low.
* In every cycle after the first reset in which ``rst`` is low, the testbench inverts each key valid for 0.1 ns just before the clock edge and then restores it. The key ready of that lane must not change.
* A read of ID and a key on each lane are offered from the first cycle after reset. No port may take or present a transfer in cycles 0 to 3 after reset, which the reset tree holds closed (see "Reset and initialization" in the interface specification). The read must be taken in cycle 4 and return 0x47524642 with OKAY. The keys must not be taken then, must be taken once initialization is done, and must return a miss with the key's traffic class.
* STATUS bit 0 rises, and ID, VERSION, BUILD and SIZES read the values of the small parameter set (BUILD 0x01020200 in the route build and 0x01020201 in the route-ACL build, SIZES 0x02010102).
* Four next-hop writes, a barrier and eight route adds (IPv4 and IPv6, both VRFs, defaults and prefixes of every level) each complete with their tag, opcode and code 0. Every command after them must complete as the testbench expects as well.
* Every destination address of both VRFs and both families is looked up on both lanes, 64 keys per lane, IPv4 keys with nonzero upper address bits. Every result must equal the expected result in every bit. The whole table is looked up again after each of the later changes. During these table sweeps and the group sweeps below, both sinks are always ready, so every result of a sweep must be taken the same number of cycles after its key as the first result of the first sweep.
* Three member adds fill group 1 with next hops 1, 3 and 2, and an IPv6 /2 and an IPv4 /1 point at it, while an IPv6 /3 points at the empty group 0. A lookup through group 1 must return the member of the bucket that the flow hash picks, with the ECMP flag and the group number, and a lookup through group 0 must miss. The group routes are looked up with 64 keys per lane of different source addresses and ports after the adds, after next hop 1 is removed, and after HASH_SEED is written with 0x9E3779B9 and HASH_ROTATE with 9. Each time every bucket of group 1 must have been picked at least once.
* Four route deletes are sent, each with the covering route that the testbench finds. A prefix that was never added must complete with the no-change bit set. The others are an IPv6 /4 that falls back to its /3, the group route /2 that falls back to the VRF default and a /2 with no cover, whose addresses then miss.
* Lane 0's result ready is held low for 300 cycles while a key is offered on both lanes in every cycle. Lane 0 must take exactly 130 keys and lane 1 a key in every cycle, and once lane 1's first result has been taken, lane 1 must return a result in every later cycle of the stall. For the next 300 cycles lane 1's result ready is high in two cycles of every five while lane 0 drains. Every result must arrive once and in order.
* In the route-ACL build one rule is inserted into table 0 (identifier 5, rank 1, redirect to next hop 2, VRF 1, IPv4, source prefix 10/1, destination ports 1 to 2, protocol 6). Until the commit no lookup may change. After it, every lookup that matches must carry the ACL hit flag, the rule identifier and next hop 2 with the route's length and default flag. A counter read must then return the matching lookups and 64 bytes for each, and a second read 0. In the route build an ACL commit must complete with code 6 (unsupported).
* The group route /2 is added again, and next hop 3 of group 1 is replaced by next hop 0, so the buckets of 3 must return 0. A replace of a next hop that is not a member must complete with code 10 (not member), a replace whose new next hop is already a member with code 12 (member exists), and a remove of a next hop that is not a member with code 10. A bucket write then gives bucket 2 of group 1 to next hop 1, which becomes a third member, and a bucket write to the empty group 0 fills all of its buckets, so the IPv6 /3 that points at group 0 now hits. The group routes and the whole table are looked up after these changes, and every bucket of group 1 must be picked.
* In the route-ACL build a tuple command on table 0, which holds rule 5, must complete with code 14 (table busy), and one with a destination length of 200 with code 3 (bad field). A tuple command then sets table 1 to IPv6 with source length 1, destination length 2 and an exact protocol, and ACL_TUPLE must show it while table 0 stays 0.
* Four rules are staged, one for each action. They are a deny in table 1 (IPv6, VRF 0), a remark to traffic class 7 at rank 3 that overlaps rule 5, a permit at rank 1 that wins over rule 5 by its lower identifier, and a redirect to group 1 for keys of priority 5 only. An insert of the present identifier 5 must fail with code 13 (rule exists), and inserts with a source port range from 3 to 1 and an IPv4 rule in the IPv6 table must fail with code 3. No lookup may change before the commit. After it, every lookup must carry the winning rule's action, and each of the four actions must have decided at least one lookup.
* A staged insert of a deny over all of VRF 1 and a staged delete of the remark rule must leave every lookup unchanged, and a discard must drop both. A discard and a commit with nothing staged must complete with the no-change bit set.
* Two rules are deleted, and a third is inserted and deleted again while its insert is staged. A second delete of one identifier and the delete of an absent one must fail with code 7 (not found). Before the commit the deleted rules must still match, and after it they must not. ACL_STATE must show the committed generation, the staged changes and the identifiers present after each commit, each discard and each group of staged commands.
* A counter read of each identifier from 1 to 7 must return the lookups that the rule decided since its previous read, with 64 bytes for each, and a counter read of identifier 65,535 must fail with code 3. In the route build the ACL insert (in four beats and in one), delete, discard, tuple and counter commands must complete with code 6, and ACL_STATE and ACL_TUPLE must read 0.
* In the route-ACL build rules 4 and 6 are deleted, so that seven identifiers are free, and four IPv6 rules of VRF 0 are staged into table 1. At the small parameter set at most four changes can be staged, and a table has two buckets of two slots for each set of hashed fields and a stash of two entries. The four rules give the same hashed fields (source 1/1, destination 01/2, protocol 6), so they share one pair of buckets. With four changes staged, an insert must fail with code 9 (stage full), and so must the delete of rule 5. After the commit two more rules of that pair must still be taken, which fills the stash, and a third must fail with code 8 (table full). ERR_COUNT and ERR_LOG are read after each of these errors, and ACL_STATE must show neither refused change. No lookup may change before a commit. The refused identifier must then be taken by table 0. Each of the eight identifiers must decide at least one lookup, and its counter must return the lookups it decided.
* ERR_COUNT, ERR_LOG, IRQ_STATUS and IRQ_ENABLE must match the testbench's copies, which every error completion and every completion update, and ``irq`` must equal the OR of the enabled status bits two cycles after each change. The errors sent are a bad opcode (0x7F), three bad frames (a barrier in two beats and route adds in one and in three beats) and three bad fields (IPv4 and IPv6 route adds of length 200 and a route delete whose covering length equals its length). A barrier after the bad frames must succeed. Writing 1 to one IRQ_STATUS bit must clear that bit only, and both registers are read back after every write. An unmapped address (0x01C) must read 0 with SLVERR and answer a write with SLVERR, and a write to ID must answer OKAY and change nothing. The whole table is then looked up again.
* The completion sink is then held low for 200 cycles while next-hop writes that repeat the data of next hop 0 are offered in every cycle. At least 16 writes, the depth of the completion queue, must be taken, and no beat may be taken in the last 50 of these cycles. Once the sink is ready again, the write on offer is finished, and every write must complete in order with its tag and code 0.
* LOOKUPS0, LOOKUPS1 and COMMANDS must equal the keys and completions that the testbench counted.
* Last, keys are offered on both lanes in every cycle for 40 cycles while the completion sink is stalled and a route add and a next-hop write that repeat installed values are sent. Reset is then held for 4 cycles with a key on each lane, a barrier and an ID read offered, and no transfer may be taken while it is high. Results that leave before the reset must be correct, and no result or completion of the earlier traffic may appear after it. After reset no transfer may be taken in cycles 0 to 3. In cycle 4 the ID read must be taken and the keys and the barrier must not. Once initialization is done the barrier and the keys must go in, the keys must miss and STATUS must read 0x6F. ERR_COUNT, ERR_LOG, IRQ_STATUS (only the barrier's completion bit), IRQ_ENABLE, HASH_SEED, HASH_ROTATE, ACL_STATE and ACL_TUPLE must read their reset values, every lookup must miss, and in the route-ACL build the counters of rules 5 and 6 must read 0. The next hops and the first eight routes are then installed again and looked up, and LOOKUPS0, LOOKUPS1 and COMMANDS must count from the reset.
* A register write to HASH_SEED and an ID read are then left with their responses waiting (``s_axil_bready`` and ``s_axil_rready`` low), and a write address of HASH_ROTATE without data and a read of STATUS are offered behind them. Reset is asserted for 4 cycles with every request dropped. Both response valid signals must be low after the first reset edge. Write data offered alone from the first cycle after reset must not be taken in cycles 0 to 3 and must be taken in cycle 4, and no response may come in the next 8 cycles. A write address of HASH_SEED then completes the write with OKAY. ID, HASH_SEED (the new data) and HASH_ROTATE (0) are read back. A write of 0xAABBCCDD to HASH_SEED with byte strobes 0110 must change its two middle bytes only. The error and interrupt registers must read their reset values, every lookup must miss, and LOOKUPS0, LOOKUPS1 and COMMANDS must count from this reset.

Pool full and group full are not reached. When a pool runs out depends on how the allocator and the delete reserve share the small pools (``NODE_DEPTH`` and ``RUN_DEPTH`` in ``gr_pkg``), and the interface specification gives no command at which it must happen, so a check could only compare with the netlist. Group full needs a fifth member in a group of four buckets, but the small parameter set has only four next hops, and the add of a next hop that is already a member completes with the no-change bit set. The rules use ranks 1 to 3 only. On the route-ACL netlist, inserts at ranks 4, 5 and 7 complete with code 3 (bad field), while ranks 1 to 3 are taken. This is expected, because the rank field of the small parameter set is 2 bits wide (``RULE_PRIO_W`` in ``gr_pkg``), and a rank that does not fit the field is a bad field.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Cells
     - ``make gates``
   * - Route build, ``GR_FORMAL_CFG``
     - 35,684, of which 26 are macros and 6,355 are registers
     - PASS, 18,573 checks and 0 errors in 4,445 cycles
   * - Route-ACL build, ``GR_FORMAL_CFG``
     - 96,915, of which 26 are macros and 19,325 are registers
     - PASS, 28,741 checks and 0 errors in 6,780 cycles

Both netlists were synthesized by ``make gates`` from the sources of commit c098f0d, with the registered reset tree, and simulated with the testbench as committed, which adds the completion stall and byte strobe checks to those of commit 258f655 (``make gates``, both builds, 17,622 and 27,790 checks with the testbench of commit 258f655). On these netlists the testbench of commit c098f0d, which lacks the checks of held completions and register responses, closed ports, key ready and the lane 1 flow and latency, passed 7,543 checks in 4,199 cycles on the route build and 11,505 checks in 6,534 cycles on the route-ACL build, with 0 errors in each (``make gates UNIT=gr_fib_formal`` and ``make gates UNIT=gr_fib_acl_formal``). Most of the added checks are the two key ready checks of every cycle. The route build took 1 min 27 s and the route-ACL build 5 min 33 s, synthesis included, with the largest process at 0.39 GB and 1.00 GB (Icarus on the route-ACL netlist). Synthesis peaked at 0.38 GB and 0.53 GB. The machine was shared with other jobs (load average about 2 to 12 on 8 cores).

In both builds ID is answered in cycle 4 after the first reset, which is cycle 16 of the run (after 8 cycles of reset), and initialization is done by cycle 28. Every result of the sweeps is taken 16 cycles after its key in both builds (1,664 results in the route build and 3,200 in the route-ACL build), and lane 1 returns a result in every cycle of the stall from cycle 16 on.

An earlier route-build netlist failed this test. Bit 1 of the rebuilder's node count (``u_build.u_stream.u_collect.count``) was cleared only at the start of a command, and the gates of that clear kept the unknown value of the bit at time zero, which then reached completion valid and both key ready outputs after the first route add (222 checks, 50 errors). The node count and the rest of the collected node are now cleared at reset as well.

The following checks were shown to fail on an earlier route-ACL netlist, with one expected value changed in a throwaway copy of the testbench.

.. list-table::
   :header-rows: 1

   * - Expected value changed
     - First message
     - Errors
   * - Member picked from the bucket next to the hashed one
     - ``lane 1 result 1a0001245, expected 620001a45``
     - 50, run stopped
   * - Deleted routes kept in the expected table
     - ``lane 0 result 000000020, expected 280000221``
     - 50, run stopped
   * - No-change bit of every delete inverted
     - ``completion 000000000000000000000001000201f4 for opcode 02 tag 500, expected code 0 upper 000000000000000000000000``
     - 4
   * - 131 keys expected on lane 0 during the stall
     - ``keys taken during the stall: lane 0 130, expected 131, lane 1 300, expected 300``
     - 1
   * - Two expected lane 0 results swapped during the stall
     - ``lane 0 result 6000018b1, expected 6000018c1``
     - 2
   * - Redirect to next hop 3 instead of 2
     - ``lane 0 result 18000b0a9, expected 60000b8a9``
     - 12
   * - One packet more in the first counter read
     - ``completion 0000000003000000000c00000040025a for opcode 40 tag 602, expected code 0 upper 0000000003000000000d0000``
     - 1

The check that a refused result stays offered, the check that every bucket was picked and the reads of LOOKUPS0, LOOKUPS1 and COMMANDS were not shown to fail.

The checks added next were shown to fail in the same way, each on an earlier netlist of the build named in its row.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Expected value changed
     - First message
     - Errors
   * - Route
     - Buckets of a replaced member kept
     - ``lane 0 result 2a0000205, expected 620001a05``
     - 50, run stopped
   * - Route
     - Bucket write left out of the expected buckets
     - ``lane 1 result 520000925, expected 1a0001125``
     - 48
   * - Route
     - ``irq`` expected from IRQ_STATUS alone
     - ``irq 0, expected 1 with status 11 and enable 00``
     - 3
   * - Route
     - Each error counted twice in ERR_COUNT
     - ``register 0x018 read 0000000a resp 0, expected 00000014 OKAY``
     - 5
   * - Route
     - Discard in the route build expected to fail with code 7
     - ``completion 000000000000000000000000063302c9 for opcode 33 tag 713, expected code 7 upper 000000000000000000000000``
     - 1
   * - Route
     - Completion sink ready during the traffic before the reset
     - ``unexpected completion 00000000000000000000000000100385``
     - 2
   * - Route
     - A key on lane 0 expected to be taken in every reset cycle
     - ``transfer taken during reset: keys 0 0, command 0, read 0``
     - 4
   * - Route
     - ID read expected to be refused in the first cycle after reset
     - ``first cycle after reset: keys 0 0, command 0 taken, read 1 taken``
     - 1
   * - Route
     - Routes kept in the expected table across the reset
     - ``lane 0 result 000000060, expected 500000961``
     - 50, run stopped
   * - Route-ACL
     - Staged inserts visible at once
     - ``lane 0 result 2800000e1, expected 18000b0e9``
     - 50, run stopped
   * - Route-ACL
     - Deny taken as permit
     - ``lane 0 result 00000605a, expected 6000078d9``
     - 15
   * - Route-ACL
     - Remark taken as permit
     - ``lane 1 result 2a000c17d, expected 2a000c14d``
     - 50, run stopped
   * - Route-ACL
     - Equal ranks won by the higher identifier
     - ``lane 0 result 2800040a9, expected 18000b0a9``
     - 11
   * - Route-ACL
     - Discard taken as a commit
     - ``register 0x060 read 00050000 resp 0, expected 00050001 OKAY``
     - 50, run stopped
   * - Route-ACL
     - One packet more in every counter read
     - ``completion 000000000000000000000000004002ef for opcode 40 tag 751, expected code 0 upper 000000000000000000010000``
     - 9

The tuple and table-busy checks, the error codes of the ECMP and ACL commands other than the one above, the unmapped-address checks and the reset values read after the reset were not shown to fail.

The checks added since commit c098f0d were shown to fail in the same way on the route netlist of that commit. A message prints the value that the unchanged testbench expects.

.. list-table::
   :header-rows: 1

   * - Expected value changed
     - First message
     - Errors
   * - Latency one cycle above that of the first result
     - ``lane 1 result after 16 cycles, expected 16``
     - 50, run stopped
   * - Refused completion expected to change
     - ``completion 00000000000000000000000000100385 withdrawn or changed to 00000000000000000000000000100385 while refused``
     - 16
   * - Refused write response expected to change
     - ``write response 0 withdrawn or changed to 0 while refused``
     - 2
   * - Refused read response expected to change
     - ``read response 047524642 withdrawn or changed to 047524642 while refused``
     - 1
   * - ``irq`` expected high in reset and in cycles 0 to 3
     - ``reset high: port open, key ready 00 command ready 0 result valid 00 completion valid 0 AXI4-Lite aw w ar b r 00000 irq 0``
     - 28
   * - Key ready expected to follow its key valid
     - ``lane 0 key ready 0 follows key valid 0 in the same cycle, 0 before``
     - 50, run stopped
   * - A cycle without a lane 1 result expected during the stall
     - ``lane 1 results during the stall: first in cycle 17, 0 cycles without one``
     - 1
   * - 30 next-hop writes expected to be taken with the completion sink stalled
     - ``29 next-hop writes taken with completions refused, the last beat in cycle 78 of 200``
     - 1
   * - Tags of each pair of completions after the stall swapped
     - ``completion 000000000000000000000000001003e8 after the stall, expected next-hop write tag 1000``
     - 30
   * - HASH_SEED expected to take every byte of a write with strobes 0110
     - ``register 0x030 read 00bbcc15 resp 0, expected aabbccdd OKAY``
     - 1

The last message counts the stall cycles from 1, and the pass message from 0.
