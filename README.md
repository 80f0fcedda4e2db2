# Grenoble-FIB

Grenoble-FIB is a two-lane IPv4 and IPv6 longest-prefix-match engine for a
core-router line card, written in SystemVerilog. Each lane takes one 400-bit
key per clock and returns one 128-bit result per clock, in order, after a
fixed latency of 86 cycles. The route tables are a leaf-pushed multibit trie
of stride 8 in 1,024 VRFs per family, with 65,536 next hops and 4,096
resilient ECMP groups. Route, next-hop and ECMP changes arrive as commands
and never stall or disturb a lookup in flight.

The route build (`ACL_EN = 0`, file list `rtl/gr_fib_route.f`) is the one
that ships. The route-ACL build (ACL tuple tables, rule updates and rule
counters) is not written yet, so there is no ACL file list. In the route
build every lookup is permitted and ACL commands complete as unsupported.

```
 key lane 0 ──►┐                                                  ┌──► result lane 0
 key lane 1 ──►┤ gr_lkfe ─► gr_walk L0 ─► ... ─► gr_walk L15 ─► gr_nhop ├──► result lane 1
               │ (hash,       │  ▲                 │  ▲        (ECMP, next hop,
               │  credits,    ▼  │                 ▼  │         result queues)
               │  epoch)    gr_pool L0   ...    gr_pool L15        ▲
               │                ▲ write and control ports          │ update side
 command ─────►│ gr_cmd ────────┼──► gr_build ◄──► gr_alloc        │
 completion ◄──│ (queues,       │                    ▲ epoch release
 AXI4-Lite ◄──►│  registers,    └────────────────────┼─────────────┘
 irq ◄─────────┘  drain)                             │
```

## Features

- Two lookups per clock, one per lane, with credit flow control. A lane
  never drops a key, and a stalled result port only stops its own lane.
- Fixed latency of 86 cycles for both families and both lanes: intake 1,
  sixteen level stages of 5 cycles, resolve 4 and the result queue 1.
- Dense trie nodes (256-bit run bitmap, two-cycle popcount) and sparse nodes
  of up to eight inline runs. IPv4 leaves early and is carried to the same
  latency as IPv6.
- VRF default routes in the root entry, read once with the level-0 node.
- CRC-32 flow hash with a seed and a rotation register, 4,096 ECMP groups of
  128 buckets with member add, remove and replace that move only that
  member's buckets.
- Route add and delete by shadow copy: the rebuilder writes new nodes into
  free memory and publishes them with one write. Replaced blocks wait in
  limbo until every lookup that could hold them has made its last read.
- Buddy allocation of run blocks, node free lists, a delete reserve per
  level and complete rollback of a failed rebuild.
- A command that changes what lookups see completes only after every older
  lookup has made its last table read, so software can reuse a next hop or
  group as soon as the completion arrives.
- 128-bit command and completion streams, AXI4-Lite registers, one
  interrupt. The register header for software is `sw/gr_fib_regs.h`.

The ports, formats, commands, error codes and registers are specified in
`doc/interface.rst`. The trie format is in `doc/trie_format.rst`, the update
protocol and its models in `doc/update_protocol.rst`, the table generator
and encoding model in `doc/table_model.rst`, the verification plan in
`doc/test_plan.rst` and the design review in `doc/design_review.rst`.

## Using the repository

| Command | What it runs |
|---|---|
| `bash .ci/run` | The test command: installs what is missing, then `make ci` |
| `make ci` | `lint`, `elab`, `test`, `formal` and `mutants`, with a closing summary line |
| `make lint` | Verilator `-Wall` and slang on the route build, and slang on the formal parameter set |
| `make elab` | Yosys reads the whole design through read_slang and checks for latches, loops, undriven and multiply driven nets |
| `make test` | Every unit and top-level test and the performance run, with a summary line |
| `make perf` | The performance run alone: keys at two per clock while the churn runs |
| `make formal` | The SymbiYosys proofs at the small parameter set (doc/formal.rst) |
| `make mutants` | The mutation table's one-line faults of the units whose tests pass |
| `make model` | The Murphi models of the update protocol (needs rumur, outside CI) |
| `make encoding` | The run-memory budget of the generated full-size table (outside CI) |
| `make synth UNIT=...` | ASAP7 synthesis and timing of one unit (outside CI, doc/timing.rst) |

Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Python 3 with
NumPy and, for `make model`, rumur are needed, and `make synth` needs the
OpenROAD flow scripts in `FLOW_HOME`. The RTL is in `rtl/`, testbenches in
`dv/`, scripts for synthesis in `syn/`.

## Measured results

Each figure names the make target whose run printed it.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Lookup rate | Two per clock with no bubble over 200,000 mixed keys while commands run | 0 bubbles on either lane over 200,000 IPv4 and IPv6 keys while 500 churn commands run | `make perf` |
| Fixed latency | 88 cycles or less, both lanes and families | 86 cycles on both lanes and both families, every result with an empty queue | `make test` (top_lookup) |
| Per-lane order | Kept | No violation in any top-level test | `make test` |
| Route command time | 960 cycles on average over /16 to /24 and /32 to /48 churn on a loaded table | 101 cycles over 500 churn commands on a 2,568-route table, 148.5 cycles over 600 on a 1,550-route table | `make perf`, `make test` (build) |
| Run memory | Generated full-size table at 85% of 56 Mbit or less per lane copy | 102.9%, missed | `make encoding` |
| Node memory | Reported beside the run memory | 95.3 Mbit per lane copy for the generated table | `make encoding` |
| Completion wait | After the last table read of every older lookup | 86 cycles from the engine to the completion port | `make test` (cmd) |
| Clock | 384 MHz on ASAP7, every stage | Met after synthesis by gr_walk, gr_nhop_lane and gr_cmd_decode; see doc/timing.rst for the units that are not met or not run | `make synth UNIT=...` |

The unit tests, the 14 top-level tests and the performance run pass, the
formal proofs pass (see doc/formal.rst for which are bounded), and the
mutation run kills every mutant of the units in CI. The counts are printed
by `make ci`.

## Known issues

- The generated full-size table needs 102.9% of 56 Mbit of run memory per
  lane copy against the target of 85%. Buddy rounding adds 44% to the runs
  of dense nodes, and level 2 holds 77% of the run words. The pools are
  sized to 56 Mbit in all, so the generated full-size table does not fit
  its level-2 run pool. Measured by `make encoding`.
- Deleting or adding a short prefix below which a loaded VRF holds many
  routes copies every node that the prefix was pushed into before its one
  publish. Past the replaced-block bound (1,024 blocks) it fails with the
  too-large error, whatever the pool occupancy. Publishing such a change as
  a series of bounded subtrees is not built.
- The rebuilder streams one run per cycle rather than eight entries per
  cycle. A single /24 or /48 change into a node of 256 runs takes 423 to
  441 cycles, inside the 960-cycle budget but not at the planned rate
  (`make test`, top_dense).
- The route command time was measured on tables of 1,550 and 2,568
  routes, not on the loaded full-size table.
- Pool exhaustion, the wait for limbo and the too-large error are tested
  in the rebuilder's unit test against an allocator model with small
  pools, not at the top level, because the shipped pools cannot be filled
  by commands within a test run.
- Timing at 384 MHz is not closed for every unit. The allocator's chunk-map
  address drives up to 400 macro tiles from one gate and fails setup by
  11 ns before placement at the deepest pool, the rebuilder's synthesis did
  not finish in 20 minutes, and several units have not been synthesized.
  See `doc/timing.rst`.
- The ASAP7 platform has no one-read one-write macro deeper than 128 words
  or narrower than 64 bits, so the RAM wrapper maps the full-size design to
  87,512 fakeregfile_128x64 and 3,346 fakeram7_2048x39 tiles, about 984 Mbit
  of macro capacity for about 630 Mbit of data. The full-size design has
  not been synthesized (`make synth` runs one unit at a time), and `make
  pnr` is not written.
- The allocator returns run blocks from limbo at one per five cycles per
  level, and its delete reserve counts words, so fragmentation can still
  leave a delete without a block large enough.
- The allocator proofs and the overlap proof are bounded (34 and 32
  cycles). Coverage is not measured yet.
- The route-ACL build (gr_acl, gr_aclupd, gr_cnt) is not built.
