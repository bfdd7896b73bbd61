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

The test command is `make -k -j4 ci`, which runs `lint`, `test`, `elab`,
`coverage`, `formal` and `mutants`. `.ci/run`
installs cocotb and pytest in a virtual environment and then runs it.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default, small and mid builds, and the C header through the C compiler |
| `make test` | Unit tests, the model's own tests, the top-level cocotb tests on eight builds, and the table of measured figures (`make -C dv targets`) |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make coverage` | Line and branch coverage of every unit over the top-level runs of `make test`, then the cover points of the test plan |
| `make formal` | SymbiYosys proofs of four units (see below), which fail on a failed, undecided or timed-out proof |
| `make mutants` | Thirty deliberate one-line faults, each on its own copy of the RTL against the test named for it, which fails on a survivor (see below) |
| `make synth` | Synthesis and post-synthesis timing on ASAP7, outside CI (`synth-pnr` at 2^14 pages, `synth-default` at full size, `synth-hier-pnr` for the per-unit table) |
| `make -C dv sweep` | Every corner of the parameter ranges (2^12, 2^16, 2^20 pages x MAX_ORDER 4, 7, 10 x 1, 5, 8 streams), outside CI |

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

## Coverage

Every top-level build is compiled with Verilator's `--coverage-line` next to
`--assert`, so `make test` and `make coverage` share one compile and one run
per build. The coverage figures are therefore those of the tests in the table
of measured results, with the assertions on. Each run writes
`build/sim_<build>/coverage.dat`, and `dv/tb/tkv_coverage.py` merges the
files of the eight builds with `verilator_coverage`, which also writes
`build/coverage/merged.info` for lcov. The points of every instance and
parameter set of a module are added up in its source file, which holds one
unit. A failing test still counts because it exercised the RTL, but a build
whose simulation did not finish has no coverage file and fails the target.

Verilator places its points on procedural code only. A line is counted when
a point spans it, and it is hit when any point that spans it was hit, which
gives the same lines as the lcov file. The branches are both arms of every
`if` and every `?:` (continuous assignments included), every `case` item and
every `else if`. The bound is 90% of lines and 90% of branches in every unit.
Below it the target fails unless the miss is listed in
`dv/tb/tkv_coverage_list.py`, and it also fails when a build has no coverage
file, a record cannot be parsed or an exclusion matches nothing. It then runs
the cover-point check of the test plan (`dv/tb/tkv_cover.py check`), and it
fails when that script is missing. Every point never hit is written to
`build/coverage/report.txt`. `make -C dv coverage` reports on the last run of
each build without running it again.

The exclusions are listed with their reasons in
`dv/tb/tkv_coverage_list.py`. They match the source text, not line numbers,
so they follow the code as it moves, and a row whose code is rewritten
matches nothing and fails the target until it is refreshed. They are the
macro models, every `` `ifndef SYNTHESIS `` section (the assertions and the
shadow state that only they read), two functions that size localparams and
never run in simulation, and the default arms of the walker and initializer
state machines. Verilator 5.052 never counts an `if` arm that returns from a
function, although the arm runs, so the seven such arms are left out too.
The points of the two functions, the default arms and the uncounted arms are
held at zero, so the target fails when one of them is hit. No miss is
listed.

| Unit | Lines | Branches |
| --- | --- | --- |
| `tkv_ram` | 100.0% (19 of 19) | 100.0% (10 of 10) |
| `tkv_bank_ram` | 100.0% (26 of 26) | 100.0% (17 of 17) |
| `tkv_fifo` | 100.0% (19 of 19) | 100.0% (13 of 13) |
| `tkv_rr_arb` | 100.0% (18 of 18) | 100.0% (13 of 13) |
| `tkv_free_queue` | 100.0% (51 of 51) | 100.0% (22 of 22) |
| `tkv_free_pending` | 100.0% (67 of 67) | 100.0% (22 of 22) |
| `tkv_free_levels` | 100.0% (43 of 43) | 100.0% (11 of 11) |
| `tkv_refill_walker` | 100.0% (106 of 106) | 100.0% (32 of 32) |
| `tkv_free_map` | 100.0% (196 of 196) | 98.4% (61 of 62) |
| `tkv_mark_buffer` | 100.0% (77 of 77) | 100.0% (24 of 24) |
| `tkv_order_table` | 100.0% (53 of 53) | 100.0% (21 of 21) |
| `tkv_rsp_slots` | 100.0% (54 of 54) | 100.0% (18 of 18) |
| `tkv_frontend` | 100.0% (169 of 169) | 100.0% (39 of 39) |
| `tkv_split_plan` | 100.0% (53 of 53) | 100.0% (10 of 10) |
| `tkv_issue` | 98.1% (158 of 161) | 94.4% (51 of 54) |
| `tkv_split_engine` | 100.0% (95 of 95) | 100.0% (32 of 32) |
| `tkv_coalesce` | 100.0% (59 of 59) | 100.0% (10 of 10) |
| `tkv_init` | 100.0% (112 of 112) | 92.5% (37 of 40) |
| `tkv_watermark` | 100.0% (5 of 5) | 100.0% (2 of 2) |
| `tkv_err_log` | 100.0% (22 of 22) | 100.0% (14 of 14) |
| `tkv_regs` | 100.0% (164 of 164) | 100.0% (63 of 63) |
| `tkv_top` | 100.0% (7 of 7) | 100.0% (2 of 2) |

These figures come from `make coverage` over the eight builds. `tkv_pkg`
holds no statement. The arms never hit are the starvation bubble of the
issue unit (three points), an eviction into the staged word of the free map,
and three `else` arms of the initializer's walk and drain states. The
default build adds no point that the other seven miss, and it stays in the
merge because the bound covers every CI build.

Coverage costs time mostly in the C++ compile of each build. On one core,
with the other build of each pair compiled and run beside it, the default
build took 536 s with coverage and 467 s without (compile 287 s against
223 s), and the small build 443 s against 404 s. The merge and the report
take about 2 s. Coverage therefore adds about 15% to each top-level build.
Spread over the four jobs of `make -k -j4 ci`, with the default build as the
longest, we estimate that at one to one and a half minutes. That estimate
was not taken from a run of the whole CI command.
### Formal proofs

`make formal` runs one SymbiYosys job per unit from `dv/formal/`, each with a
single solver process and a time-out of 280 seconds. Every harness drives
the unit through its ports under the rules that its neighbours keep, and
checks it against a model of its own written from the documents, so the
proofs do not depend on the unit's internal signals. Each property is also
an assertion at the end of the RTL module concerned, so it runs in every
Verilator test. The times are from one run of `make formal` on one core,
5 minutes in all.

| Unit | Property | Engine | Kind | Time |
| --- | --- | --- | --- | --- |
| `tkv_split_plan` | The plan equals the allocation policy for every order, count and free count | smtbmc bitwuzla | full (the planner has no state) | 7 s |
| `tkv_free_queue` | Entries stay sorted without duplicates, the count follows every insert, eviction, remove, pop, append and tail, and a tracked block is queued exactly when it should be | smtbmc bitwuzla | full, 2-step induction | 137 s |
| `tkv_rsp_slots` | Responses leave oldest first with exactly the tag, status, count and pages written, the oldest filled slot is always offered, and the free slot and pending flags agree with the record | smtbmc yices | bounded, 10 steps | 81 s |
| `tkv_order_table` | A check of a tracked block passes exactly when the block is live, so no pending mark or clear is missed and no failed check clears anything | smtbmc bitwuzla | bounded, 9 steps | 71 s |

The slot ring runs at three slots, TAG_W 4 and two data bits per page, and
the order table at 256 pages and MAX_ORDER 4 with marks of up to two
blocks, which keeps the solvers fast. We rely on every slot, page bit and
mark block being built by the same loop in the RTL, so the paths left out
are copies of those proved. Each `.sby` file states why its depth covers the
property. Every proof was seen to fail on a one-line fault planted in a
copy of the RTL.

The following are not proved. They are checked by RTL assertions in
simulation only.

- The front end's claim counts and the allocation turn (`a_claim_no_wrap`,
  `a_fair_acceptance` in `tkv_frontend`) and the order and single write of
  every response at the top level (`a_response_in_order`, `a_written_once`
  in `tkv_top`).
- Exclusive ownership across the free maps and the order table
  (`a_free_blocks_apart`, `a_free_not_live` and `a_owned_on_release` in
  `tkv_top`). The smallest top level has 2^12 pages and takes 1,124 cycles
  to initialize, far beyond what a bounded proof from reset can reach.
- Progress of a free at the head of the issue queue (`a_free_progress` in
  `tkv_issue`). Once no map from its order up is busy and the initializer
  sends nothing, it fires within four cycles, because a walker bubble holds
  it for at most three. No bound is asserted for an allocation at the head,
  whose wait for a refill depends on the pool.

## Mutants

`make mutants` plants thirty deliberate one-line faults, one at a time, each
on its own copy of `rtl/` and `dv/` under `build/mutants`, and runs the test
named for it in `dv/mutants/mutants.tsv`. The table gives the old and new
text of every fault, and its header says how the lines were drawn with
`shuf` from the candidates that `dv/mutants/candidates.py` lists, 15 control
lines and 15 data lines, so the draw can be repeated. Before any fault is
applied, every test named in the table must pass on an unmodified copy.

A fault is killed only when the cocotb summary shows a failed test, which
includes the testbench's cycle watchdog and an RTL assertion that stops the
simulation. A copy that does not elaborate, a crash without a summary or a
wall-clock time-out (1,500 s) is no kill. The target fails on any survivor,
on a stale row whose line no longer holds the old text, and unless the table
holds exactly 30 rows with at most two waived, each with its reason.
`MUTANT_JOBS` (3 by default) sets how many copies run side by side.

The one run of `make mutants` on this table took 26 min 25 s with
MUTANT_JOBS 3 on a machine shared with other jobs, baseline included, and it
failed. Of the 15 control faults 14 were killed and one survived (c08). Of
the 15 data faults 10 were killed and three survived (d01, d02, d13), and two
(d12, d15) failed their first test on the scoreboard but then ended in an
abort without a cocotb summary, which does not count as a kill. Eleven kills
came from unit tests and thirteen from top-level tests on the small and chain
builds, most of them through an RTL assertion. After that run c08 and d02
were waived with the reasons in the table, so the next run still fails on
d01, d13, d12 and d15 (see the known issues). Eleven rows still name a list
of top-level tests rather than the single fastest one, which makes the target
slower than it needs to be.

## Known issues

- `make mutants` fails. d01 (the fit of a batch taken from the spare room
  before the request's own claim) survives every test tried on the chain
  build, and d13 (the source order of a plan that does not fit) survives the
  planner's unit test. Neither has a directed test or an equivalence proof
  yet. d12 and d15 are caught by the scoreboard, but the RTL assertion that
  fires next aborts Verilator without a cocotb summary. The waivers of c08
  and d02 rest on reading the RTL and are not proved with eqy.
- `test_random_mixed` fails on the small build at 2.023 cycles per request
  against 2 in its back-to-back phase, with no row in the known-miss table.
- An RTL assertion stops the simulation with `$stop`, so every later test of
  the same run fails too, and a top-level failure says nothing about those
  tests.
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
  `test_batch_heavy_throughput` and 0.334 accepted per cycle in
  `test_alternating_alloc_free`, against a bound of 2 (0.5). One stream needs
  RSP_SLOTS 3, as the specification says. These are listed misses.
- `test_lone_stream_back_to_back` expects every idle stream to be accepted in
  consecutive cycles. The specification now keeps a lone stream's ready only
  when every order's queue can still give a full batch, which the test's pools
  never have, so it is a listed miss on the mid, small, chain and edge builds.
- The fixes made for the third review (free claims and holds at the port,
  the walker bubble, the repeat-grant rule and the reserve of the mark
  buffer) have not yet had a review of their own.
- Line coverage in Verilator has no point in a continuous assignment without
  a `?:`, and `make coverage` measures no expression, condition or toggle
  coverage, so a unit at 100% can still hold a condition that no test
  exercised. The seven `if` arms that return from a function are not
  measured at all.
- The top-level tests never evict into the free map's staged word and never
  take three `else` arms of the initializer's walk and drain states
  (`make coverage`). Both units are above the bound.
- The walker bubble that keeps sustained frees from starving a refill is not
  shown by a test at the top level, and `make coverage` finds that the
  top-level tests never start it (three points of `tkv_issue`). The free map
  unit test shows that a map probed in every cycle never refills.
- No RTL assertion checks across the free maps and the order table that no
  block is both free and allocated. The testbench checks it through the
  model's invariants after every request.
- The formal target leaves
  out the front end, the issue unit's progress and the ownership across the
  free maps and the order table, which run as assertions in simulation only.
- The slot ring and order table proofs are bounded. The order table proof
  does not reach a full mark buffer.
- The walker bubble that keeps sustained frees from starving a refill is not
  shown by a test at the top level. The free map unit test shows that a map
  probed in every cycle never refills.
- The mark buffer alone misses its unit timing by 12 ps from `i_check` to
  `o_hit` with the unit's port budgets (`make synth-unit-tkv_mark_buffer`).
  Inside the order table that output is registered and meets timing.
- A run of scattered 16-word batches keeps the order table busy for over 120
  cycles, which holds allocations at the port and costs throughput.
- The full sweep (`make -C dv sweep`) has misses with no rows in the
  known-miss table, so it fails. Only 3 of its 27 builds have been run.
- The default build simulates at about 1,000 cycles per second, so CI runs
  a subset of its tests there. A re-initialization is tested on small and mid
  only.
- `dv/Makefile` waives Verilator's UNOPTFLAT warning, raised by a chain
  through the bits of one vector in `tkv_split_plan`. It costs simulation
  speed only, and Yosys finds no combinational loop in `make elab`.
- The front end has no unit testbench. It is covered by the top-level tests.
