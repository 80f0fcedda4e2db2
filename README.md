# Grenoble-FIB

Grenoble-FIB is a two-lane IPv4 and IPv6 longest-prefix-match and ACL
lookup engine for a core-router line card, written in SystemVerilog. Each
lane takes one 400-bit key per clock and returns one 128-bit result per
clock, in order, after a fixed latency of 86 cycles. The route tables are a
leaf-pushed multibit trie of stride 8 in 1,024 VRFs per family, with 65,536
next hops and 4,096 resilient ECMP groups. Route, next-hop, ECMP and rule
changes arrive as commands and never stall or disturb a lookup in flight.

Two builds come from one source, with the same ports. The route build
(`ACL_EN = 0`, file list `rtl/gr_fib_route.f`) does route lookups only. The
route-ACL build (`ACL_EN = 1`, file list `rtl/gr_fib_acl.f`) adds 32 tuple
tables of ACL rules, their update engine and per-rule counters.

```
 key lane 0 ──►┐                                                  ┌──► result lane 0
 key lane 1 ──►┤ gr_lkfe ─► gr_walk L0 ─► ... ─► gr_walk L15 ─► gr_nhop ├──► result lane 1
               │ (hash,  │    │  ▲                 │  ▲        (ECMP, next hop,
               │ credits,│    ▼  │                 ▼  │         result queues)
               │ epoch)  │  gr_pool L0   ...    gr_pool L15        ▲  ▲
               │         └──► gr_acl ── result delay line ─────────┘  │
               │                ▲ tables    └──► gr_cnt (rule counters)
 command ─────►│ gr_cmd ────────┼──► gr_aclupd   ▲                     │
 completion ◄──│ (queues,       ├──► gr_build ◄──► gr_alloc            │
 AXI4-Lite ◄──►│  registers,    ├──► gr_nhop update side ──────────────┘
 irq ◄─────────┘  drain)        └──► counter reads ──┘
```

## Features

- Two lookups per clock, one per lane, with credit flow control. A lane
  never drops a key, and a stalled result port only stops its own lane.
- Fixed latency of 86 cycles for both families, both lanes and both builds:
  intake 1, sixteen level stages of 5 cycles, resolve 4 and the result
  queue 1.
- Dense trie nodes (256-bit run bitmap, two-cycle popcount) and sparse nodes
  of up to eight inline runs. IPv4 leaves early and is carried to the same
  latency as IPv6.
- VRF default routes in the root entry, read once with the level-0 node.
- Every RAM sits behind a wrapper that builds a deep array as a tree of
  tile groups, each with its own request registers, under cluster
  registers of at most 32 groups each, and returns its data through a
  balanced AND-OR tree. The wrappers' read and write latencies follow
  from their depth. The level and resolve stages present their reads one
  cycle early where a table has group registers, and the deep lane reads
  come as one copy per cluster from replicated operand registers, so the
  fixed latency stays at 86 cycles.
- CRC-32 flow hash with a seed and a rotation register, 4,096 ECMP groups of
  128 buckets with member add, remove and replace that move only that
  member's buckets.
- Route add and delete by shadow copy of the path, published with one
  write. Nodes wholly covered by the changed prefix are rewritten in place,
  one leaf word at a time, so a short prefix over a loaded VRF needs memory
  only for its path.
- Buddy allocation of run blocks, node free lists, a delete reserve per
  level held by block order, epoch reclamation and complete rollback of a
  failed rebuild.
- Route-ACL build: 32 tuple tables, each a two-way cuckoo table of 144
  four-slot buckets per way with a 16-entry stash, full rules with port
  ranges and wildcards, the highest rank winning across every table, and
  permit, deny, next-hop redirect and traffic-class remark. Each table's
  stash flip-flops sit in the classifier (gr_acl) in a module of their own
  (gr_acl_stash), together with the compares of both lanes' keys, and a
  lane receives only the stash candidates of each table. The rule engine
  (gr_aclupd) writes the entries one at a time with the bucket write
  latency, keeps only the state of each entry, and reads a whole entry
  through a registered read port of gr_acl.
- Rule inserts with a displacement path of at most 64 moves, each rule
  written to its new place before its old place is overwritten. Inserts and
  deletes are staged and made visible by one commit write, or dropped by a
  discard.
- A packet and a byte counter per rule identifier, two increments per
  clock, with a read-and-clear that loses no increment.
- A command that changes what lookups see completes only after every older
  lookup has made its last table read, so software can reuse a next hop or
  group as soon as the completion arrives.
- 128-bit command and completion streams, AXI4-Lite registers, one
  interrupt. The register header for software is `sw/gr_fib_regs.h`.

The ports, formats, commands, error codes and registers are specified in
`doc/interface.rst`. The trie format is in `doc/trie_format.rst`, the update
protocol and its models in `doc/update_protocol.rst`, the table generator
and encoding model in `doc/table_model.rst`, the verification plan in
`doc/test_plan.rst`, the proofs in `doc/formal.rst`, timing in
`doc/timing.rst` and the design review in `doc/design_review.rst`.

## Using the repository

| Command | What it runs |
|---|---|
| `bash .ci/run` | The test command: installs what is missing, then `make ci` |
| `make ci` | Every step of `lint`, `elab`, `test`, `formal`, `mutants` and `coverage` on one make job server, with one line per step, a table of the wall and CPU seconds of every step and testbench build, the disk use of the build folder, and a closing summary line. Each top-level testbench with its tests, and each catching unit test with its mutant step, runs as a chain in a make of its own, so a test starts as soon as its testbench is built, and the longest chains start first. It runs one job per core (`nproc`), one Verilator build per 3 GB of MemAvailable, at most one per core, and compiles each top-level testbench with half the cores, at least two. A build that waits for its slot lends its make job to another step, and the object files of each linked model are deleted. The time limits of the tests and proofs are set for a run on two cores. `CI_CORES`, `CI_MEM_GB`, `CI_JOBS`, `CI_TOP_JOBS` and `VERILATOR_SLOTS` override them. Each test runs once, and the coverage step merges the data files that the top-level test steps wrote |
| `make lint` | Verilator `-Wall` and slang on both builds, and slang on both builds at the formal parameter set (`GR_FORMAL_CFG`) |
| `make elab` | Yosys reads both builds through read_slang and checks for latches, loops, undriven and multiply driven nets |
| `make test` | Every unit and top-level test and both performance runs, with a summary line. The route and route-ACL top-level tests run on testbenches built with coverage, which also give `make coverage` its data |
| `make test-<name>` | One test, for example `make test-aclupd` or `make test-top_route` |
| `make test-tiles_<name>` | One test on the route-ACL testbench built on the tile models with the `GR_TREE_POOLS` depths (`lookup`, `random`, `acl_commit`, `churn`, `ecmp_race`, `node_group`), with the fixed-latency check |
| `make perf` | The performance runs alone: keys at two per clock while commands run, on a small table in both builds and on the loaded full-size table (perf_loaded, outside CI) |
| `make coverage` | The route, route-ACL, small-pool and tile-model top-level tests on their coverage builds and the RAM unit test, merged per file, against 90% of lines and of branches over the RTL and in each of rtl/pkg and rtl/prim after the exclusions in `dv/coverage_exclusions.txt`, `dv/coverage_acl_exclusions.txt` and `dv/coverage_ram_exclusions.txt`, with every cover point of both builds hit. Each other unit folder's figure is printed beside it |
| `make coverage_acl` | The same for the route-ACL build alone |
| `make formal` | The SymbiYosys proofs at the small parameter set (doc/formal.rst); `make formal-<file>.<task>` runs one |
| `make mutants` | The mutation table's one-line faults, one step per catching test (`make mutants-build` runs the rebuilder's). Each row runs against the shortest unit test that kills it (the table's run column), and each step starts after those tests, whose results are the baselines. `MUTANT_JOBS` mutants run at a time, one per core by default |
| `make acl_load` | Inserts by command into every tuple table up to 90% load (outside CI) |
| `make model` | The Murphi models of the update protocol (needs rumur, outside CI) |
| `make encoding` | The run-memory budget of the generated full-size table (outside CI) |
| `make synth UNIT=...` | ASAP7 synthesis and timing of one unit or of the whole block (outside CI, doc/timing.rst) |
| `make pnr` | ASAP7 layouts to detailed routing, of the whole block at the small parameter set and of the units that route on one machine, with one summary line per run (`UNIT=...` for one run, outside CI, doc/timing.rst) |
| `make gates` | The gate-level top test on the synthesized block at the small parameter set, both builds, in Icarus Verilog (outside CI, doc/timing.rst) |

Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Python 3 with
NumPy and, for `make model`, rumur are needed. `make synth` and `make pnr`
need the OpenROAD flow scripts in `FLOW_HOME`, and `make gates` needs them
and Icarus Verilog. Install ccache too (`bash .ci/run` does), because a
mutant build without it compiles its whole model again. The RTL is in
`rtl/`, testbenches in `dv/`, proofs in `formal/`, scripts for synthesis
and layout in `syn/`.

## Measured results

Each figure names the make target whose run printed it.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Lookup rate, route build | Two per clock with no bubble over 200,000 mixed keys while commands run | 0 bubbles on either lane over 200,000 IPv4 and IPv6 keys while 500 churn commands run | `make perf` |
| Lookup rate, route-ACL build | The same | 0 bubbles on either lane over 200,000 IPv4 and IPv6 keys while 500 route commands and 5,327 rule commands run, with a rule hit in 131,093 results | `make perf` (perf_acl) |
| Fixed latency | 88 cycles or less, both lanes, families and builds | 86 cycles on both lanes and both families, in the route build and in the route-ACL build, with the RAM latencies of the tile-group wrappers and their cluster registers, and 87 cycles in the route-ACL build on the tile models with the `GR_TREE_POOLS` depths, whose level-1 node read tree holds a register | `make test` (top_lookup, top_acl_actions, top_acl_priority, tiles_lookup) |
| Route command time | 960 cycles on average over /16 to /24 and /32 to /48 churn on a loaded table | 108 cycles over 500 churn commands on a 2,568-route table (102 before the cluster registers); 91 cycles over 177 route commands with rule commands between them on the tile models; 138.2 cycles over the rebuilder's own churn with the shipped allocator; 113 cycles over 2,000 churn commands (106 before the cluster registers), with 0 key bubbles on either lane, on the generated full-size table of 1,311,329 routes in 1,024 VRFs, loaded by backdoor into the pools and the allocator, with 991,370 checks and 0 failed; 143 cycles over the 500 churn commands of the 2,568-route table with 12 changes above 16 to 256 covered level-3 or level-5 nodes spread among them (worst single command 3,023 cycles, 0 key bubbles), and 153 cycles (worst 3,316) on the sources with the request trees | `make perf` (perf), `make test-tiles_churn`, `make test-build`, `make perf_loaded`, `make test` (top_churn_worst) |
| Recompression | Eight entries per cycle | A dense node of 256 entries is streamed in 32 cycles plus a fill of 4, whatever its run count. A /24 change into a node of 256 runs completes in 208 cycles, a /48 in 229 | `make test` (top_dense) |
| Short prefix over a loaded VRF | Succeeds | A /3 added, replaced and deleted over an IPv6 VRF of 2,000 routes in 3,291 nodes in 34,070 cycles each, with lookups running; a /8 added over 1,024 /32 routes in 12,956 cycles and deleted in 12,951 | `make test` (top_cover_v6), `make test-build` |
| Run memory | Generated full-size table at 85% of 56 Mbit or less per lane copy | 77.3% with a head and a tail block per dense node (102.9% with one block per node), and the table fits the package's pool depths at every level | `make encoding` |
| Node memory | Reported beside the run memory | 103,887,314 bits per lane copy for the generated table, with node words of 303 bits and a root table of 659,456 bits | `make encoding` |
| ACL insert | At most 64 moves | 717 cycles for an insert with 64 moves, 457 cycles for a refused insert | `make test-aclupd` |
| ACL load | Inserts succeed up to 90% load in every tuple table | Every one of the 32 tables filled by command to 1,052 of 1,168 slots (90%) with no refused insert, and lookups of a sample of each table's rules checked (34 minutes). In the unit test one table reached its first table-full at 1,138 rules | `make acl_load`, `make test-aclupd` |
| Counter read | Bounded with two increments per clock | 6 cycles from dispatch, with both lanes incrementing every cycle | `make test-cnt` |
| Completion wait | After the last table read of every older lookup | 86 cycles from the engine to the completion port | `make test-cmd` |
| Clock | 384 MHz on ASAP7 | Met after synthesis, before placement, by gr_walk, gr_crc32, gr_lkfe, gr_nhop_lane, gr_cmd_decode, gr_cmd, gr_alloc_buddy, gr_cnt and gr_build (on the sources before the RAM latencies), and by one lane copy of the level-8 node pool as a tile-group tree on the sources before the cluster registers (+1,334.3 ps setup, +7.5 ps hold, `make synth UNIT=gr_node_lane`). gr_nhop and gr_levels are timed at full size in the block flow, without buffer trees or port buffers. gr_nhop (267,553 cells, 3,334 macros, on the sources before the flat packed arrays wrote in two cycles) meets setup by 114.8 ps (`rst` to the command ready, port to port) and misses hold by 1.6 ps (a register straight into a result queue tile), `make synth UNIT=gr_nhop`. Levels 2 and 3 of both lanes (gr_levels, the deepest run pool and the deepest node pool, 1,862,473 cells, 30,896 macros) miss setup by 9,001.9 ps, and every one of the 2,347 failing endpoints is reached from the `rst` port (1,057 loads). They miss hold by 2.3 ps (a write address register of a level-3 run control copy straight into its tile), `make synth UNIT=gr_levels`. The whole block has no figure. See doc/timing.rst | `make synth UNIT=<unit>` for the listed units, `make synth UNIT=gr_node_lane`, `UNIT=gr_nhop` and `UNIT=gr_levels` |
| Layout | Every net routed, no router DRC violation, no negative setup or hold slack at WC and BC at 384 MHz, minimum and maximum delays on every port; the whole block at a reduced size, the units below 40,000 cells at full size | gr_cmd_decode met on its current sources, with the port clock taken from its own clock tree: 4,979 cells, 5,092 of 5,092 nets routed, 0 DRC, setup +366.4 ps (WC) and +693.3 ps (BC), hold +26.7 ps (WC) and +15.9 ps (BC, on an output), 919 of 919 ports with both delays. The route build at the small parameter set met on its current sources in the same way: 43,206 cells and 26 macros, 43,425 of 43,425 nets routed, 0 DRC, setup +36.2 ps (WC, from `rst` to `key1_tready`) and +479.6 ps (BC), hold +55.1 ps (WC) and +20.4 ps (BC), +26.8 ps at BC on its worst output, 543 of 543 ports with both delays. gr_lkfe met in the same way: 21,461 cells, 22,226 of 22,226 nets routed, 0 DRC, setup +116.1 ps (WC) and +561.6 ps (BC), hold +14.8 ps (WC, on an input) and +16.6 ps (BC, on an output), 2,048 of 2,048 ports with both delays. gr_nhop_lane met in the same way: 14,297 cells, 18,558 of 18,558 nets routed, 0 DRC, setup +761.2 ps (WC) and +1,215.3 ps (BC), hold +25.5 ps (WC) and +13.8 ps (BC, on an output), 4,781 of 4,781 ports with both delays. gr_acl_table met in the same way: 22,031 cells, 25,690 of 25,690 nets routed, 0 DRC, setup +706.2 ps (WC) and +1,201.2 ps (BC), hold +26.3 ps (WC) and +35.3 ps (BC), 3,917 of 3,917 ports with both delays. gr_cmd met in the same way: 56,418 cells after layout, 57,752 of 57,752 nets routed, 0 DRC, setup +267.8 ps (WC) and +585.5 ps (BC), hold +13.6 ps (WC) and +25.1 ps (BC), 5,953 of 5,953 ports with both delays. The route-ACL build at the small parameter set (96,441 cells) is not laid out. See doc/timing.rst | `make pnr` (its flow call, on a copy of the sources) |
| Gate-level test | The synthesized netlist passes one top-level test and, from X in Icarus, leaves reset with every control output known | At the small parameter set, on netlists synthesized from the sources of commit c098f0d (with the reset tree) and the testbench as committed, the route build passes 18,573 checks and the route-ACL build 28,741, with 0 errors in each (the testbench of commit c098f0d passed 7,543 and 11,505 on the same netlists). Every control output is known from the first cycle after reset, every ready and valid and `irq` are low while `rst` is high and in cycles 0 to 3 after reset, ID is read in cycle 4, a refused result, completion or register response stays offered unchanged, key ready stays the same when its own key valid is flipped just before a clock edge, every swept result arrives 16 cycles after its key, lane 1 returns a result in every cycle while lane 0's results are refused, at least 16 next-hop writes are taken while completions are refused and complete in order afterwards, a register write with partial byte strobes changes only its strobed bytes, and lookups on both lanes are checked after next-hop and route commands, through ECMP groups after member adds, a member remove, a member replace, bucket writes and new hash settings, after route deletes, across 300 cycles of refused results on one lane, after a reset in the middle of traffic and after a reset with a register write and read waiting for their responses. In the route-ACL build rules of every action are checked through tuple, insert, commit, discard, delete and counter commands, and inserts and a delete are refused with stage full and table full. Failing commands are checked against their codes, ERR_LOG, ERR_COUNT, IRQ_STATUS and `irq`. Pool full and group full are not reached | `make gates` |
| CI run time | 30 minutes on eight cores, 100 minutes on two, passing | On these sources, 1,786 s (29.8 min) for the whole `.ci/run` on eight cores with nothing else running, 138 of 138 steps passed (the steps ended after 1,782 s), 3.3 GB left in the build folder. The two-core time was not measured on these sources. The sources before this release's last changes took 5,877 s (98.0 min) on two cores with `taskset -c 0,1` (125 of 125 steps) | `bash .ci/run` (`make ci`), clean clone, empty HOME |
| Code coverage | 90% of lines and branches | Merged over the route, route-ACL, small-pool and tile-model builds and the RAM unit test: 99.2% of lines (1,969 of 1,985) and 99.5% of branches (1,032 of 1,037) after the listed exclusions, every cover point of both builds hit, every test passed. The shared folders, which the gate also holds at 90%, have rtl/pkg 100% of lines and branches and rtl/prim 93.5% of lines and 100% of branches. Every unit folder is at 90% or more | `make coverage` (in `make ci`) |

## Known issues

- The whole block has no timing figure at full size, after five runs of
  `make synth UNIT=gr_fib`. Two on flat tile arrays did not end (out of
  memory after 87 minutes, and stopped after 2 h 24 min). On the
  tile-group wrappers, a run read with one module per instance (34,167
  modules) was stopped after 46 minutes in its first coarse pass, a run
  read with the group shapes was stopped after 29 minutes of the block's
  own synthesis, and the latest (2,078 groups in 14 shapes) was stopped
  after 2 h 4 min of it, at 7.1 GB, in the optimization after its generic
  technology mapping, before ABC, on a machine shared with unit
  syntheses and the test run. The route-ACL build was not started.
- gr_alloc and gr_acl have no full-size figure from `make synth
  UNIT=...`, and neither has either whole build. gr_aclupd, with the
  stash moved out, finished its block-flow run in 18 minutes at 4.6 GB
  (figures under the gr_nhop item below). In the block flow gr_alloc was
  run once and stopped at the 45-minute limit before ABC, and its RTL has
  not been restructured. gr_acl, with the stash inside it, was run on the
  sources before the stash bank module (the same logic): its shapes were
  synthesized, and the block's synthesis was ended by the out-of-memory
  killer at 8.75 GB after 1 h 28 min, in ABC on its 362nd module (the
  bucket lane copies), while the clean-clone test run of this release
  shared the machine. Three earlier runs on older versions did not end
  either. `make synth UNIT=gr_fib` and `UNIT=gr_fib_acl` now time the whole
  builds through unit models (doc/timing.rst, "Hierarchical timing of the
  whole block"). That flow has run at the small parameter set only
  (`make synth UNIT=gr_fib_formal HIER=1` and `UNIT=gr_fib_acl_formal
  HIER=1`), not at full size, and none of its runs had a tile-group
  shape.
- The rule stash (then in gr_aclupd) and the control copy of gr_aclupd
  are read through indexed selects, on which ABC spent most of the 45 minutes of each
  block-flow run (`make synth UNIT=gr_aclupd`). A version that read them
  through one-hot AND-OR trees was taken back, because its Verilator model
  of the tile-model testbench had one C++ file that compiled for more than
  79 minutes, which put `make ci` past its time limit. Its own block-flow
  run had also been stopped at the 45-minute limit, on a heavily loaded
  machine, at most 6 minutes after ABC had started on the rule stash. A
  version with one stash module per rule table, which is not in this
  release because its rule engine tests were not run, mapped that module
  in 3 minutes, and its block-flow run was then stopped after 40 minutes
  in ABC on the control copy's 32-way read of 3,384 bits.
- Levels 2 and 3 at full size (`make synth UNIT=gr_levels`), timed
  without buffer trees or port buffers, fail setup by 9,001.9 ps, and
  every failing path starts at the `rst` port, which in the unit run ties
  together the reset leaves of both pools and reaches 1,057 loads. A
  first run failed by 20,526.2 ps on the packed write mask of the flat
  level-3 run lane copies (one gate of 522 loads). Those arrays now
  register their bank enables once per tile row and write in two cycles,
  and the second run shows no other failing path. Hold misses by 2.3 ps
  before placement, from a stage register of a level-3 run control copy
  straight into its tile. No placement of these pools has been run, so
  wire delay has not been seen. See doc/timing.rst, "Full-size figures
  without buffer trees".
- One lane copy of the level-8 node pool has no placed figure after three
  runs of `make place-unit UNIT=gr_node_lane`. The first was stopped in
  macro placement after 42 minutes. In the second the tiles were placed
  in rows by syn/tile_macros.tcl, and detailed placement failed after 48
  minutes on 7,486 cells, most likely because the channels between the
  tiles are too narrow for the cells that sit beside them. For the third
  the die was enlarged to 519.8 um, so that the tiles take 34% of the
  core, with a 27.1 um channel of free rows between tile rows. Its first
  attempt passed global placement and the resizer (29,648 buffers, 38%
  utilization), and its detailed placement was stopped after 11 minutes,
  because 764 cells in the top tile row lay more than 100 rows from a free
  row. The tile rows are now centered in their pitch. A run with them was
  stopped in global placement after 34 minutes on a loaded machine, so
  whether they legalize has not been seen.
- gr_nhop meets setup at full size without buffer trees (+114.8 ps, `make
  synth UNIT=gr_nhop`) and misses hold by 1.6 ps before layout, from a
  register of the resolve stage straight into a data pin of a result
  queue tile. The route build at the proof parameter set misses by
  1.7 ps on the same queue's read address (`make synth
  UNIT=gr_fib_formal`). gr_aclupd at full size (`make synth
  UNIT=gr_aclupd`) misses setup by 509.0 ps on its `rst` port (298 loads)
  to its command ready, port to port, and meets it by +11.5 ps on every
  path that does not start at `rst`. Its control tile group (one row of
  44 tiles) misses hold by 2.3 ps inside its own shape. These hold misses
  are left to the hold repair of a layout, which has not been run on
  these designs at full size.
- The request side of every RAM wrapper is a tree of cluster registers,
  group registers and tiles, and the lane reads of levels 2 to 6 are
  given as one copy per cluster, so the fixed latency stays at 86 cycles.
  Two parts of the fan-out rule are not met. The load enable of a cluster
  write register drives the whole register (up to about 300 flip-flops for
  a node word). Registered copies per 32 bits with the keep attribute on
  their register block do survive Yosys, but they are not yet in the
  wrappers. The write mask bits of a packed cluster register load alike
  for every bit of a bank, and synthesis merged them into one register
  per bank, which then reaches the mask pins of every group of its
  cluster: 513 loads in the ECMP bucket lane copy and 833 in a level-2
  run lane copy, the largest register loads that the full-size runs
  report. The reset leaf of a pool or of gr_nhop also reaches every group
  and cluster flag of its RAM wrappers. The writes of the engines pass no
  pipeline stage for distance, because no placement of the pools exists
  to size one.
- The tile-model testbench builds every tile group as a cluster of its
  own (`GR_RAM_CLUSTER_GROUPS=1`), so the root table, the level-1 nodes,
  the level-2 runs, the next hops, the ECMP buckets and the ACL buckets
  are read as one copy per cluster, and the level-1 node control copy has
  two clusters. Its fixed latency is 87 cycles, because the register
  inside its level-1 node read tree follows a write latency of 3. The
  read copies of the next-hop, ECMP bucket and ACL bucket tables are
  built only where a table has several clusters, which no table of the
  full-size build has, so only the tile-model tests run them.
- The reset passes a registered tree of RESET_STAGES (four) stages, every
  ready and valid of the block stays low until its last stage has left
  reset, and the block timing has no false path on the `rst` port. The
  registers that a block holds through reset take no reset term, so no
  leaf reaches hold logic. The leaves that also reset the group and
  cluster registers of RAM wrappers reach far more than 32 flip-flops (up
  to 1,732 in gr_nhop), and gr_acl and the pools of levels 2, 3 and 5 were
  not counted. `make gates` passed on both builds on netlists of the
  sources before the held registers were split from the reset blocks, and
  has not been run since.
- The stash compares do not yet meet the rule of about 32 loads. The
  snapshot key of each lane reaches the compares of all 512 stash entries,
  and the write enable of an entry reaches all 423 of its flip-flops. The
  per-table stash has not been synthesized.
- The tile-model testbench runs the lookup, random, rule-commit, churn,
  ECMP race and level-1 node group tests. Its churn with keys at two per
  clock runs `perf_acl` on a table of 320 routes with 30,000 keys, lighter
  than `make perf`. Its route command time (91 cycles, `make
  test-tiles_churn`) is taken with rule commands between the route
  commands, so it can include time that a route command waits behind them.
  Of the single-port control copies of the tile-model geometry only the
  level-1 node copy is a tree of two groups. Only `node_group` addresses
  its second group, with the level-1 node mark moved there by backdoor and
  a table of 64 routes, not a table that fills the first group. The ECMP
  bucket control copy stays one group, because the 4,096 groups of 128
  buckets fix each of its banks at exactly 32 tile rows. The ACL bucket
  control copies stay one group as well, because one would need more than
  2,048 buckets to split, and each lane copy of a table and way would then
  grow from 54 to 459 tiles.
- The run pool synthesis top (syn/gr_run_pool_syn.sv, `make synth
  UNIT=gr_run_pool`) builds its banks at the latencies that gr_pool
  derives (3 for writes and 2 for reads at level 2). It gives each bank
  pair one read copy where gr_pool gives two, so its level-2 pairs are
  flat arrays and not tile trees. It has no timing figure.
- The request registers of the trees cost area. The read registers of a
  group load only on a hit, and its write registers load in every cycle
  from their cluster register, so that synthesis keeps one copy per group:
  about 3,500 write-data registers for a lane copy of the level-8 node
  pool, and about 56,000 for one of the level-3 node pool, with one
  cluster register of the same width for every 32 groups.
- The rebuilder waits for each control read by its level's latency and
  holds every publish and completion until its earlier writes have reached
  their arrays, so its own churn test (`make test-build`) averaged
  160.0 cycles per command (128.5 before, and the requirement is 960).
  The prefetched node free lists brought it to 138.2. On the loaded table
  (`make perf_loaded`) the figure rose from 99 to 106 cycles per command, and to 113 with the cluster registers of the request trees.
- Every run of `PNR_RUNS` met on the current sources, timed with the port
  clock taken from the run's own clock tree. The route build at the small
  parameter set has the least setup slack, +36.2 ps at WC on a path from
  `rst` to `key1_tready`. The flow's own final report keeps the port
  clock latencies of the repair after global route, whose parasitics put
  the tree's latest sink later than the routed tree has it (374.4 ps against 317.9 ps in the route
  build), and for that reason it shows hold slacks at BC of -29.7 ps on
  `cpl_tdata[4]` in the route build, -2.6 ps on `acl_key[558]` in
  gr_lkfe, -2.0 ps on `out_result[8]` in gr_nhop_lane, -6.9 ps on
  `cand[41]` in gr_acl_table and -20.5 ps on `route.cmd_data[762]` in
  gr_cmd. The summary times the ports from the routed tree.
- One SDC serves both corners, so the port clock of a routed run takes
  the earliest clock sink of either corner as its early latency and the
  latest sink of either corner as its late latency. Every port hold check
  and every path from an input to an output is charged the spread between
  the corners' trees (in the route build at the small parameter set,
  192.6 ps at BC to 374.4 ps at WC after global route), which costs hold
  buffers and setup margin that constraints per corner would not.
- The route-ACL build at the small parameter set (96,441 cells),
  gr_alloc_buddy (81,114 cells) and the level stage with the pools of
  level 8 (`gr_level`, whose pools alone had 83,780 cells as flat arrays)
  are above the 40,000-cell line of `make pnr`, are not in `PNR_RUNS`, and
  keep their synthesis figures.
- The cuckoo proofs of `make formal` are bounded: 20 cycles from reset
  with free commands, and 160 cycles from reset through a scripted
  opening that makes the moves, whose cover task runs to 150 cycles. The
  allocator proofs, the free list proofs and the overlap proof are
  bounded as well (34, 36 and 32 cycles).
- The rebuilder keeps its per-level node words (16 x 303 bits) and cover
  row words (16 x 208 bits) in flip-flops rather than RAM wrappers.
- The ASAP7 platform has no one-read one-write macro deeper than 128 words
  or narrower than 64 bits. The run pools and the ECMP bucket lane copies
  use the packed RAM wrapper (two 26-bit banks or four 16-bit buckets per
  64-bit tile), so the full-size route build maps to 63,800
  fakeregfile_128x64 tiles (87,544 unpacked) and 3,347 fakeram7_2048x39
  tiles, counted from the wrapper geometry.
- The RAM wrappers have mutation rows M48 to M53 and M60 to M64, which
  `make mutants-ram` runs through both builds of the RAM test. Four of the
  first six (M48, M49, M52, M53) are gone, because the cluster level
  replaced their lines, and M60 is gone because it does not build. M50,
  M51, M61, M63 and M64 are killed. M62, a read flag of a packed wrapper
  that is set instead of cleared by reset, is waived, because it differs
  only in the first cycle after reset and its stale read returns before
  any read presented after reset. gr_fifo.sv and gr_skid.sv in rtl/prim have
  six rows of their own (M54 to M59), which `make mutants-prim` runs
  through their unit test (`make test-prim`), and all six were killed.
- `make ci` meets its two-core time aim with little margin. A clean-clone
  run of the sources before this release's last changes (with
  test-ram_tree and test-top_churn_worst) on two cores (`taskset -c 0,1`,
  the other work of the machine kept off those cores) passed 125 of 125
  steps in 5,877 s of the 6,000 s aim. This release adds the thirteen
  tasks of the RAM tree proof (about a minute of CPU time in all), so a
  slower machine can take it over. The largest items are the tile-model
  and route-ACL testbench builds, the three rebuilder testbench builds
  and the rebuilder and allocator mutants. doc/test_plan.rst ("Run
  times") gives the time of every step of the earlier runs.
