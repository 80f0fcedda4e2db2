Timing on ASAP7
===============

The full-size block holds far more RAM than the open flow can take in one run here, so timing is checked unit by unit. Each unit is synthesized as top by the stock OpenROAD flow for ASAP7 from one configuration (``syn/config.mk``) and one constraint file (``syn/constraint.sdc``). Setup is checked at the slow corner (WC) and hold at the fast corner (BC), with the clock at 2.604 ns (384 MHz).

To synthesize and time one unit, run::

   make synth UNIT=gr_walk

To place the unit as well and time it after placement, run ``make place-unit UNIT=gr_walk``. The flow needs ``FLOW_HOME`` to point at the OpenROAD flow scripts and writes into ``build/syn/``. The summary and the worst paths are in ``build/syn/reports/asap7/<unit>/base/1_synth_timing.rpt``, or ``3_place_timing.rpt`` after placement.

A unit with interface ports is synthesized through a wrapper in ``syn/`` that only brings the interface signals out as flat ports. The ``gr_crc32`` wrapper also registers the hash inputs and output, so that the report gives the delay of the hash network alone. The ``gr_alloc_buddy`` wrapper sizes the allocator for the deepest run pool of the package.

.. list-table::
   :header-rows: 1

   * - UNIT
     - Top
   * - gr_walk
     - gr_walk_syn, LEVEL = 1
   * - gr_crc32
     - gr_crc32_syn, DATA_W = 320
   * - gr_lkfe
     - gr_lkfe_syn
   * - gr_nhop_lane
     - gr_nhop_lane
   * - gr_cmd_decode
     - gr_cmd_decode
   * - gr_alloc_buddy
     - gr_alloc_buddy_syn
   * - gr_build
     - gr_build_syn

Port constraints
----------------

Every port has a minimum and a maximum delay. A port between two units leaves 30% of the cycle to the other unit. A port that faces a RAM outside the unit is modeled with the figures of the ASAP7 fakeram and fakeregfile models, which are the same at every corner.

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

The 40 ps minimum is the clock-to-output of a register at the fast corner. The 220 ps is the RAM clock-to-output, and the 50 ps figures are its setup and hold times. Inputs are driven by a BUFx2 cell. Before placement the reset port is not timed, because it reaches every register without buffers until placement repairs the net.

Results
-------

The figures come from the synthesized netlist with ideal clocks and no wire parasitics. Slack is in picoseconds, and depth counts the cells on the worst setup path.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Setup slack (WC)
     - Hold slack (BC)
     - Worst setup path
     - Depth
   * - gr_walk
     - 7,378
     - +1,469
     - -3.9
     - ``c3_partial`` to ``run_addr``
     - 22
   * - gr_crc32, serial form
     - 3,902
     - -2,358
     - +33.7
     - ``data_q`` to ``crc``
     - 81
   * - gr_lkfe, serial CRC
     - 14,138
     - -4,132
     - +45.7
     - ``hash_seed`` to ``out1_token`` (bucket)
     - 86
   * - gr_lkfe, shipped CRC
     - 12,202
     - +362
     - +45.7
     - ``hash_seed`` to ``out1_token`` (bucket)
     - 16
   * - gr_nhop_lane
     - 13,433
     - +1,017
     - -0.1
     - ``in_token`` to ``bkt_re``
     - 18
   * - gr_cmd_decode
     - 1,362
     - +690
     - +48.8
     - ``beat_data`` to ``dec_cmd``
     - 8
   * - gr_alloc_buddy
     - 73,466 (409 macros)
     - -11,062
     - +14.9
     - ``found_q`` to a ``u_map`` tile ``raddr_in``
     - 20
   * - gr_build
     - not finished
     - 
     - 
     - 
     - 

The negative hold slacks of ``gr_walk`` and ``gr_nhop_lane`` are on ports that pass straight from another unit to a RAM enable. After placement ``gr_walk`` has 8,699 cells, +1,371 ps setup slack and +15.6 ps hold slack, with the worst setup path unchanged. ``gr_nhop_lane`` has not been placed.

The hash in ``gr_crc32`` was first written as one shift per data bit. Synthesis kept that chain of 320 XOR stages 81 cells deep, and in ``gr_lkfe`` it drives the bucket field of the outgoing token. The shipped ``gr_crc32`` computes each CRC bit as one XOR reduction over a constant mask of seed and data bits, which is 10 cells deep. ``gr_lkfe`` with it meets setup with +362 ps. The wrapper of ``gr_crc32`` alone was timed only in a trial of the same reduction (+2,055 ps), not on the shipped file.

Every failing endpoint of ``gr_alloc_buddy`` is an address pin of the chunk map (``u_map``). At the deepest pool (1,638,400 words) the map is 400 fakeregfile_128x64 tiles, and each address bit drives all of them from one gate. Placement buffers these nets. For a pool of 524,288 words (128 map tiles, 137 macros) the placed netlist meets setup with +142 ps and hold with +24 ps, but the address reaches the farthest tile through 26 repeaters. Placement of the deepest pool has not been completed.

``gr_build`` was stopped after 20 minutes in technology mapping, with about 291,000 generic gates. Its per-level node array (16 entries of 278 bits) is larger than the 4,096-bit memory limit of the flow, which is raised for this unit in ``syn/config.mk``.

The full-size design is elaborated with the macro mapping but not synthesized. It contains 87,512 fakeregfile_128x64 and 3,346 fakeram7_2048x39 instances, about 984 Mbit of macro capacity.
