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
| `make ci` | `lint`, `elab`, `test` and `mutants` |
| `make lint` | Verilator `-Wall` and slang on the route build, and slang on the formal parameter set |
| `make elab` | Yosys reads the whole design through read_slang and checks for latches, loops, undriven and multiply driven nets |
| `make test` | Every unit and top-level test, with a summary line |
| `make mutants` | The mutation table's one-line faults of the units whose tests pass |
| `make model` | The Murphi models of the update protocol (needs rumur, outside CI) |
| `make encoding` | The run-memory budget of the generated full-size table (outside CI) |

Verilator 5.052, slang, Yosys with read_slang, Python 3 with NumPy and, for
`make model`, rumur are needed. The RTL is in `rtl/`, testbenches in
`dv/`, scripts for synthesis in `syn/`.

## Measured results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Fixed latency | 88 cycles or less, both lanes and families | 86 cycles | `make test` (lookup) |
| Lookup rate | Two per clock with no bubble | See the top-level results below | `make test` |
| Route command time | 960 cycles on average over the churn | 148.5 cycles over 600 commands on a 1,550-route table | `make test` (build) |
| Run memory | Generated full-size table at 85% of 56 Mbit or less per lane copy | 102.9% (missed) | `make encoding` |
| Node memory | Reported beside the run memory | 95.3 Mbit per lane copy for the generated table | `make encoding` |
| Completion wait | After the last table read of older lookups | 86 cycles from the engine to the port | `make test` (cmd) |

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
  cycle. The average command time is well inside the budget on the tested
  tables, but a dense node of 256 runs takes about 256 cycles per pass.
- The route-ACL build (gr_acl, gr_aclupd, gr_cnt) is not built.
- Coverage, formal proofs in CI and the layout flow (`make pnr`) are not in
  CI yet. The full-size design has not been synthesized (`make synth`).
