# Tilefish-KVPA

Tilefish-KVPA is a hardware buddy allocator for the paged KV cache of an
inference accelerator. It hands out page indices for a pool of up to 2^20
pages of 64 KiB in up to ten power-of-two orders, serves up to eight request
streams, merges freed buddies as they come back, and rejects double and
wrong-order frees without changing state. HBM itself is outside the block.

```
 i_req[s] --> front end --> issue queue --> issue unit --+--> split engine -------+
 o_rsp[s] <-- (round robin,                 (counts,     +--> coalescing engine --+
              port holds,   <----- slot writes ------------------------------------+
              response slots)               plan, waits)                          |
                                                             micro-ops, in order  |
                      +-----------------------------------------------------------+
                      v
      free map [0 .. MAX_ORDER-1]            order table
      (sorted queue, bitmap,                 (allocated bitmaps,
       summary levels, refill walker)         mark buffer)
                      ^                           ^
                      +------- initializer -------+
 APB4 <--> register block <-- free counts, errors, status
 o_irq <--+  (watermarks, error log, interrupt, reserved ranges, REINIT)
```

## Features

- Allocate, batch allocate (1 to 16 blocks, all or nothing) and free, on
  NUM_STREAMS valid/ready request and response channel pairs with tags.
- Deterministic policy: the lowest free block of the smallest order that has
  one, split as needed. A batch returns exactly what the same number of single
  allocations would.
- Every request takes effect in acceptance order, so the response of every
  request can be predicted by a transaction-level model.
- Frees are checked against an order table and merged upward with every free
  buddy. Frees fire back to back.
- Requests that would wait inside the engine are held at the port, and
  allocations take fair round-robin turns, so a large batch is never starved.
- Reserved ranges, which may be unaligned, overlapping, empty or beyond the
  pool. The initializer builds the maximal free blocks around them after reset
  and on CTRL.REINIT.
- Per-order free maps keep their 16 lowest free blocks in a sorted register
  queue and the rest in 64-ary bitmaps on ASAP7 1R1W register-file macros.
- APB4 register block with ID, build parameters, status, control, the free
  count and exact available capacity of every order, low watermarks, an error
  log, the reserved ranges and an interrupt. The C register header is
  `sw/include/tkv_regs.h`.

The ports, registers and behaviour are specified in
[doc/interface.rst](doc/interface.rst). The microarchitecture is described in
[doc/architecture.rst](doc/architecture.rst), and the reviews of the plan in
[doc/design_review.rst](doc/design_review.rst).

## Parameters

| Parameter | Default | Range |
| --- | --- | --- |
| NUM_PAGES | 2^20 | powers of two, 2^12 to 2^20 |
| MAX_ORDER | 10 | 4 to 10 |
| NUM_STREAMS | 8 | 1 to 8 |
| TAG_W | 8 | 1 to 16 |
| RSP_SLOTS | 2 | 1 to 4 |
| NUM_RSV | 4 | 1 to 8 |
| RSV_BASE, RSV_COUNT | all 0 | 32 bits per range |

## Layout

| Path | Contents |
| --- | --- |
| `rtl/` | SystemVerilog sources, `tkv_rtl.f` for synthesis and `tkv_sim.f` with the macro models |
| `rtl/models/` | Behavioral models of the ASAP7 register-file macros, for simulation only |
| `sw/include/` | C register header |
| `dv/model/` | Python reference models of the allocator and the registers, and the interval-overlap statistic |
| `dv/tb/`, `dv/tests/` | cocotb environment, the bounds and the known-miss table, and the top-level tests |
| `dv/unit/` | Unit testbenches of the storage, free map, refill walker, order table, planner and split engine, initializer and register block |
| `syn/` | Elaboration script and the ASAP7 synthesis set-up and report scripts |
| `doc/` | Specification and design documents |

## Testing

The test command is `make -k -j4 ci`, which runs three targets. `.ci/run`
installs cocotb and pytest in a virtual environment and then runs it.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default, small and mid builds, and the C header through the C compiler |
| `make test` | Unit tests, the model's own tests, the top-level cocotb tests on eight builds, and the table of measured figures (`make -C dv targets`) |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make synth` | Synthesis and post-synthesis timing on ASAP7, outside CI (`synth-pnr` at 2^14 pages, `synth-default` at full size, `synth-hier-pnr` for the per-unit table) |
| `make -C dv sweep` | Every corner of the parameter ranges (2^12, 2^16, 2^20 pages x MAX_ORDER 4, 7, 10 x 1, 5, 8 streams), outside CI. Run it as `make -C dv -k -j2 sweep COMPILE_JOBS=1` on two cores, and print its table with `make -C dv sweep-targets` |

Verilator 5.052, slang, Yosys with `read_slang`, a C compiler and the ASAP7
Liberty files of OpenROAD-flow-scripts (`FLOW_HOME`) must be on the machine.
The top-level builds are listed in `dv/tb/tkv_config.py`.

| Build | NUM_PAGES | MAX_ORDER | NUM_STREAMS | Other |
| --- | --- | --- | --- | --- |
| default | 2^20 | 10 | 8 | no reserved range, a subset of the tests |
| small | 2^12 | 4 | 1 | unaligned reserved ranges |
| mid | 2^14 | 10 | 4 | unaligned and overlapping ranges |
| xinit | 2^14 | 10 | 4 | as mid, compiled and run from a random initial state |
| chain | 2^12 | 4 | 8 | short maps, so merges chain |
| edge | 2^13 | 7 | 3 | TAG_W 16, RSP_SLOTS 4, eight ranges at the edges |
| narrow | 2^14 | 10 | 1 | TAG_W 1, RSP_SLOTS 1 |
| nopool | 2^12 | 4 | 2 | the whole pool reserved |

Every response is checked against the reference model, and the model's
invariants are checked after every request. Every test checks the bounds of
the specification and fails on a miss, unless the miss is listed in
`dv/tb/tkv_targets.py`. The random tests print the share of time with 1 to 8
requests in flight, the interval-overlap statistic of *Development of
Scenario-Based Fault Injection Platform and Its Application Study*, Section 3.

## Measured results

The simulation figures come from one run of `make test`, which prints them
with `make -C dv targets`. Each is the worst value over every test of the
build that measures it. Latency is counted from the accepting clock edge to
the first cycle with the response valid. The bounds are those of the
requirements.

| Figure | Bound | default | mid | small | chain | edge |
| --- | --- | --- | --- | --- | --- | --- |
| Allocation latency (cycles) | 20 | 10 | 12 | 7 | 11 | 12 |
| Batch latency (cycles) | 20 | 14 | 9 | 6 | 11 | 9 |
| Batch right behind a batch at one order (cycles) | 20 | 14 | 11 | 6 | 13 | 12 |
| Free latency (cycles) | 2*MAX_ORDER+8 | 13 of 28 | 13 of 28 | 5 of 16 | 13 of 16 | 13 of 22 |
| Delay of an allocation by a free, `test_full_pool_free_then_alloc` (cycles) | 4 | not run | 3 | 3 | 3 | not run |
| Cycles per accepted request, worst test | 2 | 1.26 | 1.50 | 2.84 (listed) | 1.59 | not judged |
| Accepted requests per cycle, alternating allocate and free, `test_alternating_alloc_free` | 0.5 | 0.701 | 0.622 | 0.334 (listed) | 0.701 | not run |
| Allocations of other streams accepted while one waits | NUM_STREAMS-1 | 7 | 3 | 0 | 7 | 2 |
| Initialization after reset (cycles) | | 4,252 | | 1,124 | | |

Small has one stream with two response slots, which limits it to two
requests per allocation latency plus one cycle (see the known issues). The
edge build has RSP_SLOTS 4, and throughput is judged at two slots only. The
random tests print the share of time with 1 to 8 requests in flight.

The parameter sweep (`make -C dv sweep`, then `make -C dv sweep-targets`)
builds the 27 corners of 2^12, 2^16 and 2^20 pages, MAX_ORDER 4, 7 and 10,
and 1, 5 and 8 streams, all with RSP_SLOTS 2, TAG_W 8 and no reserved range.
In its last run every test of every build passed, and every bound was met
except the throughput of the nine one-stream builds, 2.62 to 2.68 cycles per
request in `test_random_mixed` and 2.98 to 2.99 in
`test_lone_stream_back_to_back`, which are listed misses for the same reason
as on small. A build whose pool starts with more than 8,192 top-order blocks
runs only the tests that never drain the pool. The 2^20-page builds with
MAX_ORDER 4 start with 131,072 blocks and take 262,312 cycles to initialize,
so they run `test_random_mixed` alone, about 14 minutes each with the
compile. The whole sweep takes about 90 minutes on two cores, half of it in
compiles of 2 to 6 minutes each.

Synthesis runs the stock OpenROAD flow on ASAP7 (`make synth-pnr`,
`make synth-default`) and times the netlist at the slow corner, 1,876 ps,
with a quarter of the period on every port, before placement. Neither build
meets 533 MHz.

| Build | RTL | Cells | Macros | Area (um^2) | Flops | WNS reg to reg (ps) | WNS input to reg (ps) | WNS reg to output (ps) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| 2^14 pages (`make synth-pnr`) | final | 210,914 | 12 (6 fakeregfile_128x64, 6 fakeregfile_64x64) | 29,020 | 23,463 | -703.5 (2,288 of 24,387 ends) | -877.1 | +945.6 |
| 2^14 pages (`make synth-pnr`) | before the port holds | 202,486 | 12 | 27,335 | 20,294 | -17.6 (1 end) | +542.5 | +964.8 |
| 2^20 pages (`make synth-default`) | before the port holds | 300,276 | 520 (513 fakeregfile_128x64, 7 fakeregfile_64x64) | 176,926 | 22,415 | -5,003.7 | +483.6 | +967.1 |

The worst paths of the final RTL run from `i_req_valid` and from the RAM
clear state through the front end's port holds and allocation turns
(`alloc_turn_r`, `ready_r`, `claim_r`), 56 to 68 cells deep. At 2^20 pages
most of the slack is lost on unbuffered nets that fan out to the read
address pins of the 128 order-0 register-file rows. The full-size build has
not been synthesized again on the final RTL.

## Known issues

- The 533 MHz clock is not met after two whole-design attempts. The best
  figure of the final RTL is -877.1 ps from an input and -703.5 ps between
  registers at 2^14 pages (`make synth-pnr`), through the front end's port
  holds and allocation turns. The issue unit also plans and fires an
  allocation in one cycle, and alone it missed by 642 ps from the
  initializer's block input to the allocation fire
  (`make synth-unit-tkv_issue`, on an earlier commit of the same rework).
- The 2^14-page build is about five times the 40,000 cells that place and
  route can take whole, so place and route will go unit by unit at 2^14
  pages. `make pnr` is not set up and has not been run, and neither has the
  gate-level simulation of a routed netlist.
- The synthesis figures come from ABC's area script, because its speed script
  did not finish within 28 minutes at 2^14 pages. They are before placement
  and without wires, with no buffering toward the macro pins.
- One stream with the default two response slots is bound by its slots. The
  small build reaches 2.64 cycles per request in `test_random_mixed`, 2.84 in
  `test_batch_heavy_throughput`, 2.99 in `test_lone_stream_back_to_back` and
  0.334 accepted per cycle in `test_alternating_alloc_free`, against a bound
  of 2 (0.5). One stream needs RSP_SLOTS 3, as the specification says. These
  are listed misses.
- The fixes made for the third review (free claims and holds at the port,
  the walker bubble, the repeat-grant rule and the reserve of the mark
  buffer) have not yet had a review of their own.
- The coverage, formal and mutant targets are not set up, although every unit
  now runs at the top level.
- The walker bubble that keeps sustained frees from starving a refill is not
  shown by a test at the top level. The free map unit test shows that a map
  probed in every cycle never refills.
- No RTL assertion checks across the free maps and the order table that no
  block is both free and allocated. The testbench checks it through the
  model's invariants after every request.
- The mark buffer alone misses its unit timing by 12 ps from `i_check` to
  `o_hit` with the unit's port budgets (`make synth-unit-tkv_mark_buffer`).
  Inside the order table that output is registered and meets timing.
- A run of scattered 16-word batches keeps the order table busy for over 120
  cycles, which holds allocations at the port and costs throughput.
- The sweep builds run with no reserved range and only the default TAG_W,
  RSP_SLOTS and NUM_RSV. Their random traffic never runs out of space at
  2^16 and 2^20 pages. The 2^20-page builds with MAX_ORDER 4 and 7 never
  drain the pool, and those with MAX_ORDER 4 never reset under traffic.
- The default build simulates at about 1,000 cycles per second, so CI runs
  a subset of its tests there. A re-initialization is tested on small and mid
  only.
- `dv/Makefile` waives Verilator's UNOPTFLAT warning, raised by a chain
  through the bits of one vector in `tkv_split_plan`. It costs simulation
  speed only, and Yosys finds no combinational loop in `make elab`.
- The front end has no unit testbench. It is covered by the top-level tests.
