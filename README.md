# Tilefish-KVPA

Tilefish-KVPA is a hardware buddy allocator for the paged KV cache of an
inference accelerator. It hands out page indices for a pool of up to 2^20
pages of 64 KiB in up to ten power-of-two orders, serves up to eight request
streams, merges freed buddies as they come back, and rejects double and
wrong-order frees without changing state. HBM itself is outside the block.

```
 i_req[s] --> front end --> issue queue --> issue unit --+--> split engine -------+
 o_rsp[s] <-- (round robin,                 (counts,     +--> coalescing engine --+
              response slots) <------ slot writes -------------------------------+
                                             plan, waits)                        |
                                                             micro-ops, in order |
                      +----------------------------------------------------------+
                      v
      free map [0 .. MAX_ORDER-1]            order table
      (sorted queue, bitmap,                 (allocated bitmaps,
       summary levels, refill walker)         mark buffer)
                      ^                           ^
                      +------- initializer -------+
 APB4 <--> register block <-- free counts, status
 o_irq <--+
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
  buddy.
- Reserved ranges from parameters, which may be unaligned, overlapping,
  empty or beyond the pool. The initializer builds the maximal free blocks
  around them after reset.
- Per-order free maps keep their 16 lowest free blocks in a sorted register
  queue, and the rest in 64-ary bitmaps in ASAP7 SRAM macros.
- APB4 port with ID, build parameters, status and the free count of every
  order.

The ports, registers and behaviour are specified in
[doc/interface.rst](doc/interface.rst). The microarchitecture is described in
[doc/architecture.rst](doc/architecture.rst), and the review of the plan in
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
| `rtl/models/` | Behavioral models of the ASAP7 macros, for simulation only |
| `dv/model/` | Python reference model and the interval-overlap statistic |
| `dv/tb/`, `dv/tests/` | cocotb environment and top-level tests |
| `dv/unit/` | Unit testbenches of the storage, free map, order table, planner and initializer |
| `syn/` | Elaboration script and the ASAP7 synthesis set-up |
| `doc/` | Specification and design documents |

## Testing

The test command is `make -k -j4 ci`, which runs three targets. `.ci/run`
installs cocotb and pytest in a virtual environment and then runs it.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default, small and mid builds |
| `make test` | Unit tests, the model's own tests, and the top-level cocotb tests on four builds |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make synth` | Synthesis and post-synthesis timing on ASAP7, outside CI (`synth-pnr` at 2^14 pages, `synth-default` at full size) |

Verilator 5.052, slang, Yosys with `read_slang` and the ASAP7 Liberty files of
OpenROAD-flow-scripts (`FLOW_HOME`) must be on the machine. The top-level
builds are listed in `dv/tb/tkv_config.py`.

| Build | NUM_PAGES | MAX_ORDER | NUM_STREAMS | Reserved ranges |
| --- | --- | --- | --- | --- |
| default | 2^20 | 10 | 8 | none |
| small | 2^12 | 4 | 1 | unaligned |
| mid | 2^14 | 10 | 4 | unaligned and overlapping |
| xinit | 2^14 | 10 | 4 | as mid, compiled and run from a random initial state |

Every response is checked against the reference model, and the model's
invariants are checked after every request. The random tests print the
share of time with 1 to 8 requests in flight, the interval-overlap statistic
of *Development of Scenario-Based Fault Injection Platform and Its
Application Study*, Section 3.

## Measured results

All figures come from one run of `make test` (the cocotb tests print them).
Latency is counted from the accepting clock edge to the first cycle with the
response valid. The targets are those of the requirements.

| Figure | Target | default | mid | small |
| --- | --- | --- | --- | --- |
| Allocation latency, worst in `test_random_mixed` (cycles) | 20 | 19 | 21 | 7 |
| Batch latency, worst in `test_random_mixed` (cycles) | 20 | 19 | 19 | 6 |
| Batch latency, worst over all tests (cycles) | 20 | 109 | 30 | 43 |
| Free latency behind a batch, worst in `test_frees_behind_batch` (cycles) | 2*MAX_ORDER+8 | 14 | 15 | 6 |
| Free latency, worst in `test_random_mixed` (cycles) | 2*MAX_ORDER+8 (28, 16 on small) | 20 | 19 | 9 |
| Cycles per accepted request, back-to-back phase of `test_random_mixed` | 2 | 1.90 | 1.91 | 2.70 (one stream) |
| Cycles per accepted request, random phase of `test_random_mixed` | 2 | 1.91 | 1.79 | 4.06 (one stream) |
| Accepted requests per cycle, alternating allocate and free at order 0 (`test_alternating_alloc_free`) | 0.5 | 0.426 | 0.476 | 0.334 (one stream) |
| Initialization after reset (cycles) | | 12,310 | | 1,124 |

In `test_random_mixed` on the default build, 4 requests were in flight for
34.7% of the time and 5 for 62.7%. Two response slots per stream and a
latency near 9 cycles keep the number in flight at about five.

`make synth` (synthesis and timing on ASAP7 with OpenROAD-flow-scripts, at
2^14 pages for place and route and at full size) is set up but has not yet
produced a figure. At 2^14 pages Yosys's SAT-based sharing pass ran for 15
minutes without finishing, and with it skipped ABC ran for over 68 minutes on
478,333 generic gates without a result. An RTL elaboration counts about
51,100 flop bits at 2^14 pages and 72,600 at full size, with 12 and 270 RAM
macros.

## Known issues

- Batches that follow each other at one order miss the 20-cycle bound (109
  cycles at 2^20 pages in `test_batch_scattered`), because the issue unit waits
  for the free map's refill walker and the front end does not yet hold such
  requests at the port.
- One allocation took 21 cycles on the mid build in `test_random_mixed`,
  against the bound of 20.
- Alternating allocate and free at one order on every stream reaches 0.476
  accepted requests per cycle on mid and 0.426 on default
  (`test_alternating_alloc_free`), below the target of 0.5, because an
  allocation waits until an older free at or below the orders it reads has
  left the engine.
- The 4-cycle bound on how long a free may delay an allocation is not measured
  yet.
- The register block holds ID, PARAMS, STATUS and FREE_m only. Watermarks,
  the error log, the interrupt (`o_irq` is held low), the reserved-range
  registers, CTRL.REINIT and the C register header are not built yet.
- Synthesis has not finished on either build, so cell count, area and the
  533 MHz target are unmeasured, and place and route has not been run. The
  write buffers of the banked RAMs hold about 28,800 flop bits at 2^14 pages,
  which alone puts that build far above the 40,000 cells that place and route
  was planned for.
- Timing risks found by reading the RTL: the free queue does a pop, a sorted
  insert and an append in one cycle, the planner feeds the fire decision in
  the same cycle, and the split engine's marks and response leave its last
  stage through about 25 gate levels.
- The coverage, formal and mutant targets are not set up yet.
- A NO_SPACE answer waits for every free in flight, and frees that share a
  word at the highest probed order fire at most one every three cycles.
- One stream is accepted at most every other cycle, so the one-stream build
  cannot reach one request every two cycles once responses take longer.
- The default build simulates at about 1,000 cycles per second, so CI runs 6
  of its 25 top-level tests there and all of them on small and mid.
- Random traffic at 2^20 pages never comes near exhaustion, so NO_SPACE under
  random traffic is exercised on small and mid only.
- `dv/Makefile` waives Verilator's UNOPTFLAT warning, raised by a chain
  through the bits of one vector in `tkv_split_plan`. It costs simulation
  speed only, and Yosys finds no combinational loop in `make elab`.
- The front end and the register block have no unit testbench. They are
  covered by the top-level tests only.
- The order table reports idle after ten cycles without access, because the
  banked RAM has no write-buffers-empty output.
