# Tilefish-KVPA

Tilefish-KVPA is a hardware buddy allocator for the paged KV cache of an
inference accelerator. It hands out page indices for a pool of up to 2^20
pages of 64 KiB in up to ten power-of-two orders, serves up to eight request
streams, merges freed buddies as they come back, and rejects double and
wrong-order frees without changing state. HBM itself is outside the block.

```
 i_req[s] --> front end --> issue queue --> issue slot --+--> split engine -------+
 o_rsp[s] <-- (registered   (4 entries)     (plan, fire, +--> coalescing engine --+
              port holds,                    counts,                              |
              round robin,  <----- slot writes -------------------------------------+
              response slots)                early reads)                         |
                                                             micro-ops, in order  |
                      +-----------------------------------------------------------+
                      v
      free map [0 .. MAX_ORDER-1]            order table
      (sorted queue, bitmap,                 (allocated bitmaps,
       summary levels, refill walker)         mark buffer, drain stages)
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
- Requests that would wait inside the engine are held at the port, decided
  from registers only, and allocations take fair round-robin turns, so a large
  batch is never starved.
- Allocations are planned one cycle ahead of their fire into an issue slot,
  and large leaf and order-table arrays are read two cycles ahead from the
  free's early read, so the 2^14-page build meets 533 MHz before
  placement.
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
[doc/architecture.rst](doc/architecture.rst), the reviews of the plan in
[doc/design_review.rst](doc/design_review.rst), and what each check covers in
[doc/verification.rst](doc/verification.rst).

## Parameters

| Parameter | Default | Range |
| --- | --- | --- |
| NUM_PAGES | 2^20 | powers of two, 2^12 to 2^20 |
| MAX_ORDER | 10 | 4 to 10 |
| NUM_STREAMS | 8 | 1 to 8 |
| TAG_W | 8 | 1 to 16 |
| RSP_SLOTS | 6 for one stream, 3 for two, 2 from three on | 1 to 8 |
| NUM_RSV | 4 | 1 to 8 |
| RSV_BASE, RSV_COUNT | all 0 | 32 bits per range |

## Layout

| Path | Contents |
| --- | --- |
| `rtl/` | SystemVerilog sources, `tkv_rtl.f` for synthesis and `tkv_sim.f` with the macro models |
| `rtl/models/` | Behavioral models of the ASAP7 register-file macros, for simulation only |
| `sw/include/` | C register header |
| `dv/model/` | Python reference models of the allocator and the registers, and the interval-overlap statistic |
| `dv/tb/`, `dv/tests/` | cocotb environment, bounds, known misses, cover points, coverage scripts and the top-level tests |
| `dv/unit/` | Unit testbenches of the storage, free map, refill walker, order table, planner, initializer and register block |
| `dv/formal/` | SymbiYosys harnesses and their `.sby` files |
| `dv/mutants/` | The table of deliberate test bugs and the runner that applies each to a copy |
| `syn/` | Elaboration, the ASAP7 flow set-up, the layout table script and the gate-level run |
| `doc/` | Specification, design, review and verification documents |

## Testing

The test command is `make -k -j8 ci`. `.ci/run` installs cocotb and pytest in
a virtual environment and then runs it. The default, small, mid and chain
builds each run as several simulations of one compiled model, split by test
module (`SHARDS_<build>` in `dv/Makefile`), and their results are merged.
Every mutant run takes a job slot of make, at most `MUTANT_JOBS` (4) at
once. `.ci/run` took 23 minutes (1,387 s) on commit 6647837, on a clean clone
with an empty HOME, on this 8-core machine with no other run beside it.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default, small and mid builds, and the C header through the C compiler |
| `make test` | Unit tests, the model's own tests, the top-level cocotb tests on eight builds, and the table of measured figures (`make -C dv targets`) |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make coverage` | Line and branch coverage of every unit over the runs of `make test`, then the cover points of the test plan |
| `make formal` | Ten SymbiYosys proofs over six units and the top level, which fail on a failed, undecided or timed-out proof |
| `make mutants` | Thirty deliberate one-line faults, each on its own copy of the RTL against the test that must catch it |
| `make synth-pnr`, `make synth-default` | Synthesis and timing on ASAP7 at 2^14 pages and at full size, outside CI (`synth-hier-pnr` for the per-unit table, `synth-unit-<module>` for one unit) |
| `make synth-resized-pnr`, `make synth-resized-default` | The same builds timed after global placement and the flow's resizer, with the macros placed in columns by `syn/macro_place.tcl`, outside CI |
| `make pnr` | Place and route at 2^14 pages, one run a unit, and the table of their figures (`pnr-<unit>`, `pnr-table`), outside CI |
| `make gls` | The small build synthesized by the flow and one top-level test on its netlist in Icarus, outside CI |
| `make -C dv sweep` | The 27 corners of the parameter ranges, outside CI (`make -C dv -k -j2 sweep COMPILE_JOBS=1`, then `make -C dv sweep-targets`) |

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with bitwuzla and
yices, a C compiler and the ASAP7 Liberty files of OpenROAD-flow-scripts
(`FLOW_HOME`) must be on the machine. `make pnr`, `make synth*` and
`make gls` need the whole flow, and `make gls` needs Icarus Verilog 13.

| Build | NUM_PAGES | MAX_ORDER | NUM_STREAMS | Other |
| --- | --- | --- | --- | --- |
| default | 2^20 | 10 | 8 | no reserved range, a subset of the tests |
| small | 2^12 | 4 | 1 | unaligned reserved ranges, six response slots by default |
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

The simulation figures come from one run of `make test` inside `.ci/run`
on commit 6647837, whose RTL is this commit's, printed by
`make -C dv targets`. Each is the worst value over every
test of the build that measures it. Latency is counted from the accepting
clock edge to the first cycle with the response valid. The bounds are those
of the requirements.

| Figure | Bound | default | mid | small | chain | edge |
| --- | --- | --- | --- | --- | --- | --- |
| Allocation latency (cycles) | 20 | 15 | 15 | 11 | 13 | 15 |
| Batch latency (cycles) | 20 | 11 | 18 | 15 | 15 | 15 |
| Batch right behind a batch (cycles) | 20 | 16 | 13 | 13 | 15 | 14 |
| Free latency (cycles) | 2*MAX_ORDER+8 | 15 of 28 | 19 of 28 | 16 of 16 | 16 of 16 | 16 of 22 |
| Delay of an allocation by a free, `test_full_pool_free_then_alloc` (cycles) | 4 | not run | 3 | 3 | 3 | not run |
| Cycles per accepted request, worst test | 2 | 1.438 | 1.624 | 2.247 (listed) | 1.930 | not judged |
| Accepted requests per cycle, alternating allocate and free, `test_alternating_alloc_free` | 0.5 | 0.592 | 0.618 | 0.500 | 0.592 | not run |
| Allocations of other streams accepted while one waits | NUM_STREAMS-1 | 7 | 3 | 0 | 7 | 2 |
| Hold of the allocation turn at the port, worst test (cycles) | H of `interface.rst` | 36 of 234 | 32 of 229 | 26 of 209 | 34 of 216 | 27 of 216 |
| Hold of the turn, one free block in each of 32 level-1 words, `test_batch_scattered` (cycles) | H | 43 of 249 | not run | not run | not run | not run |
| Valid to response of a request that holds the turn from its first valid cycle, worst test (cycles) | H + 20 | 41 of 254 | 33 of 249 | 31 of 229 | 39 of 236 | 30 of 236 |

The edge build has RSP_SLOTS 4 and the narrow build 1, so throughput is
judged on the default slots only. The xinit, narrow and nopool builds meet
every bound they measure.

Synthesis runs the stock OpenROAD flow on ASAP7 and times the netlist at the
slow corner, 1,876 ps, with a quarter of the period on every port. Before
placement the reset input is left out, because it has no buffer tree yet.
After placement every port is timed, the reset included. The placed
result at 2^14 pages is `make synth-placed-pnr`: the stock flow through
timing-driven global placement, the resizer, detailed placement and the
flow's post-placement timing repair (`3_6_place_repair_timing.odb`), with
the macros placed by `syn/macro_place.tcl`, timed with placement
parasitics. The resizer rows (`synth-resized-*`) stop after the resizer on
unsized gates and are kept as a second figure.

| Build | Cells | Macros | Area (um^2) | Flops | WNS reg to reg (ps) | WNS input to reg (ps) | WNS reg to output (ps) |
| --- | --- | --- | --- | --- | --- | --- | --- |
| 2^14 pages, before placement (`make synth-pnr`) | 198,589 | 12 (6 fakeregfile_128x64, 6 fakeregfile_64x64) | 27,519 | 22,327 | +201.7 | +561.1 | +968.0 |
| 2^14 pages, after the resizer (`make synth-resized-pnr`) | 197,610 placed | 12 | 27,588 | 22,335 | -1,356.9 | -1,808.9 | +449.4 |
| 2^14 pages, placed and repaired (`make synth-placed-pnr`), RTL of 752d4c9 before the rework | 206,817 placed | 12 | 27,631 | 22,335 | -20.9 | -7.4 | +601.4 |
| 2^14 pages, placed and repaired, first attempt of the rework (f72b843, no refill register) | 197,589 placed | 12 | 27,660 | 22,814 | -15.9 | +48.7 | +428.2 |
| 2^14 pages, placed and repaired, second attempt (394840d, the whole rework) | 205,328 placed | 12 | 28,198 | 22,883 | -2.7 | -1.9 | +458.8 |
| 2^20 pages, before placement (`make synth-default`) | 327,545 | 520 (513 fakeregfile_128x64, 7 fakeregfile_64x64) | 181,782 | 30,451 | +26.6 | +540.9 | +962.6 |
| 2^20 pages, after the resizer (`make synth-resized-default`) | 430,303 placed | 520 | 181,782 | 30,451 | -2,863.4 | -3,681.4 | +168.6 |

The placed and repaired runs used two cores each on a machine shared with
other runs (60 to 88 minutes each). The second attempt's RTL differs from
this commit's only in assertions, comments and the valid term of the front
end's repeat grant. Its two failing register endpoints end at the busy-soon
flag of the order-0 free map, from its queue count (41 cells), and the
failing input path runs from `i_req_page` into the front end's idle
register. Before the rework the same run failed 34 endpoints, led by the
busy flag of one free map back into itself (49 cells), and its input path
ran from `i_rst_n`.

The full-size figures, before and after the resizer, and the 2^14-page
figures before placement and after the resizer were taken on RTL before the
rework for placed timing, and the full-size ones also before the front end's
turn fix (review row U7, one 8-bit register) and the ID register's version
fields. They have not been run again on this commit's RTL. The placed
full-size count includes 33,280 tie cells on the macros' write masks. Both
builds meet 533 MHz before placement. At 2^14 pages the placed and repaired
design misses it by 2.7 ps (see the known issues).

Unit runs (`make synth-unit-<module>`, each unit alone with the same SDC):

| Unit | Size | Cells | WNS reg to reg | WNS input to reg | WNS reg to output | WNS input to output (ps) |
| --- | --- | --- | --- | --- | --- | --- |
| `tkv_frontend` | 2^20 pages, 8 streams | 36,541 | +341.1 | +463.9 | +474.0 | +659.7 |
| `tkv_rsp_slots` | 2 slots | 3,403 | +1,561.8 | +1,120.7 | +1,069.5 | no paths |
| `tkv_issue` | 2^20 pages | 15,303 | +231.7 | +119.0 | +139.5 | +250.5 |
| `tkv_free_map` | 2^14 pages, order 0 | 13,794 | +612.7 | +255.7 | +634.5 | +673.8 |
| `tkv_order_table` | 2^14 pages | 30,926 | +728.0 | +406.5 | +618.6 | no paths |
| `tkv_mark_buffer` | 2^14 pages | 21,727 | +783.4 | +500.9 | +388.1 | +103.5 |
| `tkv_free_queue` | 14-bit blocks | 4,676 | +1,267.8 | +900.4 | +896.0 | +480.1 |
| `tkv_free_pending` | 14-bit blocks | 1,666 | +1,257.3 | +881.5 | +799.6 | +423.8 |

Code coverage (`make coverage`, merged over the eight builds of `make test`)
is at or above the bound of 90% in every unit.

| Unit | Lines | Branches |
| --- | --- | --- |
| `tkv_frontend` | 99.3% (287 of 289) | 98.2% (56 of 57) |
| `tkv_issue` | 99.7% (372 of 373) | 98.3% (113 of 115) |
| `tkv_init` | 100.0% (112 of 112) | 92.5% (37 of 40) |
| every other unit | 100.0% | 100.0% |

Every cover point of the test plan is hit except the ones listed in
`dv/tb/tkv_cover.py` with their reasons (see the known issues).

Formal proofs (`make formal`, one core a proof):

| Unit | Property | Kind |
| --- | --- | --- |
| `tkv_split_plan` | The plan equals the allocation policy for every order, count and free count | full |
| `tkv_free_queue` | Sorted without duplicates, and no operation loses or creates a block | full, 2-step induction |
| `tkv_rsp_slots` | Responses leave oldest first with exactly what was written | bounded, 10 steps |
| `tkv_order_table` | A check passes exactly when its block is live, and a failed check changes nothing | bounded, 10 steps |
| `tkv_frontend` (`frontend_order`) | Responses leave oldest first per stream with exactly their answer, slots are written once, and the issue queue keeps acceptance order | full, 4-step induction |
| `tkv_frontend` (`frontend_claim`) | Every claim count equals the claims of the requests that hold it, so it never wraps | full, 3-step induction, one stream |
| `tkv_frontend` (`frontend_fair`) | The allocation turn passes at most NUM_STREAMS-1 others, across a REINIT too | bounded, 20 steps |
| `tkv_issue` | Once what it waits for has cleared, an allocation in the slot fires within 3 cycles and a free within 4 | full, induction |
| `tkv_top` (`top_own`) | No page is in two free blocks or free and allocated at once, through initialization and one request at 4,096 pages | bounded, 66 simulated cycles and 52 steps |
| `tkv_top` (`top_own_traffic`) | The same rules from the rise of INIT_DONE through an allocation or batch and a free that may be in flight together, so a free can pass, clear its table bit and merge | bounded, 95 simulated cycles and 26 steps |

The harnesses, their depths and what they leave out are described in
`doc/verification.rst`. The ownership proofs cover initialization with one
request, and then an allocation followed by a free at 4,096 pages, with every
free block in the queues (see the known issues).

Mutants (`make mutants`): of the thirty deliberate one-line faults in
`dv/mutants/mutants.tsv`, all 15 control faults and 14 of the 15 data faults
are killed, 14 by unit tests and 15 by one top-level test each on the small
or chain build (`make mutants` on the mutants branch before its merge, 29
killed and 1 waived). The five rows whose lines the rework for placed timing
rewrote were drawn again with `shuf`, as the table's header records, and
four of them are killed by an RTL assertion rather than by a check of the
test itself. One data fault is waived with its reason in the table: a
reset value that is never read (d02). d01, waived before, is killed by
`test_lone_batch_in_spare_room`, which checks that a lone request that fits
the spare queue entries is accepted in the cycle after its valid rises.

Place and route (`make pnr`) runs unit by unit at 2^14 pages. The whole
2^14-page build is synthesized and placed for timing but not routed, because
it is about five times the 40,000 cells that the flow takes in one run.
Figures of the units that have finished (`make pnr-table`):

| Unit | Cells | Setup WNS WC | Hold WNS WC | Setup WNS BC | Hold WNS BC | DRC | Unrouted |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `tkv_init` (`make pnr-tkv_init`) | 4,281 | +861.6 | +98.6 | +901.9 | +47.9 | 0 | 0 |
| `tkv_free_map_9` (`make pnr-tkv_free_map_9`) | 5,895 | +141.1 | +62.4 | +834.1 | +31.4 | 0 | 0 |
| `tkv_issue` (`make pnr-tkv_issue`) | 18,567 | +81.9 | +75.9 | +558.9 | +37.1 | 0 | 0 |
| `tkv_free_map_0` (`make pnr-tkv_free_map_0`, 2 macros) | 15,958 | -41.2 (TNS -57.4) | +57.3 | +731.9 | +8.7 | 0 | 0 |
| `tkv_coalesce` (`make pnr-tkv_coalesce`, 60 um square die) | 1,401 | +1,005.2 | +65.3 | +1,201.3 | +31.4 | 0 | 0 |
| `tkv_regs` (`make pnr-tkv_regs`) | 10,610 | +612.4 | +87.5 | +886.4 | +40.5 | 0 | 0 |
| `tkv_split_engine` (`make pnr-tkv_split_engine`) | 15,817 | +195.1 | +100.2 | +616.5 | +49.4 | 0 | 0 |

Slack is in ps, and every TNS not given is zero. Every row is on this
commit's RTL of its unit. The order-0 free map misses
setup at WC by 41.2 ps on one path, from `i_clear` (a port, with a quarter
of the period of input delay) into its busy-soon flag. In `tkv_top` that
input comes from a register copy of the initializer's clear, so the path
there has the whole period. The split engine's run took 2.9 hours on two
cores and the order-0 free map's 2.5 hours, most of it in the detailed
router, on a machine shared with other runs. The front end and the order table have no
finished layout (see the known issues).

The flow warns (STA-1111) that the XOR, XNOR and half-adder cells of the
fast library have arcs with no match in the slow library. The BC figures
time those cells with the fast library's conditional arcs. The unmatched
arcs are unconditional copies of them, so dropping them changes no BC
figure. This was read in OpenSTA's corner mapping and seen with
`report_dcalc` on an XOR2 cell of the register block after clock-tree
synthesis.

The gate-level run (`make gls`) synthesizes the small build (96,322 cells,
six fakeregfile_64x64, on the RTL of ca1d118, which is this commit's RTL),
checks that its 65 reset and clear copies are flops of their own, and passes
`test_alloc_every_order` in Icarus against the reference model, started from
X, with every control output known in reset and in the first cycle after it.
The netlist is the synthesized one, not a routed one.

## Release

This is version 0.9, and ID reads 0x544B0009. Release 1.0 is not claimed,
because the front end and the order table have no finished layout, the
order-0 free map's layout misses setup by 41.2 ps, the nine 2^20-page
corners of the parameter sweep have not run on the final RTL, and the placed
design misses 533 MHz by 2.7 ps at 2^14 pages and has not been placed at
full size (see the known issues). No data corruption or hang is known. What was run
for each figure is named beside it above.

## Known issues

- 533 MHz is not met once the design is placed. After the rework for
  placed timing (registered busy, idle and reset, the early read decided in
  IS-2, the plan refresh copies and the refill register) and two
  whole-design attempts at the placed clock, this is a listed miss. The best
  figure at 2^14 pages is -2.7 ps between registers (2 failing endpoints,
  TNS -3.7 ps) and -1.9 ps from the inputs (1 endpoint), placed and
  repaired by `make synth-placed-pnr` on the RTL of 394840d. The first
  attempt gave -15.9 ps and +48.7 ps, and the RTL before the rework -20.9
  and -7.4 ps in the same run. The remaining paths run from a free map's
  queue count or probe cache through the merge into another map's busy-soon
  flag, and from the request payload into the front end's idle register. At
  the full size no placed run has been made on the reworked RTL, and the last
  figures, on the RTL before the rework and on unsized gates after the
  resizer, missed by 2,863.4 ps between registers and 3,681.4 ps from the
  inputs (`make synth-resized-default`), against +26.6 ps before placement
  (`make synth-default`). `make synth-placed-default` has not been run.
  Before the rework, after the resizer, the failing paths came in the five
  families that the rework cut (clear and busy handshake, reset, early read,
  the slot's allocation valid and the refill), which `doc/architecture.rst`
  describes.
- One stream misses the aggregate throughput of one request every two
  cycles. The port decides every grant from the payload registered a cycle
  earlier, so a lone stream is accepted at most every other cycle unless a
  repeat grant is given, and every cycle in which it is held for queue
  entries or a busy map puts it below the bound. The small build reaches 2.025 cycles per request in `test_random_mixed` and 2.247 in `test_batch_heavy_throughput`, and the one-stream corners of the sweep 2.008 to 2.034 in `test_random_mixed` (1.660 at MAX_ORDER 10 and 2^12 pages, which meets it) and 2.874 to 2.884 in `test_lone_stream_back_to_back` (its phase that alternates ALLOC and FREE, whose allocations alone take 2.00). The corner at 2^12 pages and MAX_ORDER 4 gave the same 2.884 on the RTL of a4a668d.
  These are listed misses. Builds with two or more streams meet the bound.
- Place and route is not complete. Finished, clean layouts on this
  commit's RTL exist for the initializer, the issue unit, the top-order free
  map, the coalescing engine, the split engine and the register block. The order-0 free
  map's first layout on this RTL misses setup at WC by 41.2 ps (TNS -57.4 ps), from
  its `i_clear` input into `o_busy_soon`. Its layout before the rework was
  clean (+101.0 ps), and a second attempt on this RTL has not run. The other
  units, with the figures of their global route at WC (cells, setup and hold
  WNS in ps, from the flow's metrics):
  - The front end (38,568 cells, +1.5 and +27.6, on its RTL before the
    rework) was still in the detailed router at the stop of its first
    attempt.
  - The order table (32,539 cells with 6 macros, +3.2 and +10.9) was
    stopped in the detailed router of its first attempt to free memory.
- The full parameter sweep has not been run to its end on the final RTL.
  The nine corners at 2^12 pages passed every test on this commit's RTL
  (`make -C dv -k test-sweep_p12_...`, then `dv/tb/tkv_results.py` on those
  builds), and the nine at 2^16 pages on the RTL of 8fc53fa, whose front end
  left the claim of a FREE out of the repeat test and cleared the owner's
  wait bits in a rebuild, and whose top had its copies written out. Their
  only misses are the one-stream throughput misses above, and their worst
  figures are 16 of 20 cycles for an allocation, 14 of 20 for a batch behind
  a batch, 3 of 4 for the delay of an allocation by a free and 16 of 16 for
  a free (`test_lone_stream_back_to_back` at MAX_ORDER 4, at its bound). The
  nine 2^20-page corners have not run on the reworked RTL: at MAX_ORDER 4
  every reset builds 131,072 blocks, and two of them ran for 85 minutes on a
  loaded machine without finishing before they were stopped for the RTL
  changes. The sweep builds use no reserved range and only the default
  TAG_W, RSP_SLOTS and NUM_RSV, never run out of space at 2^16 and 2^20
  pages, and at 2^20 pages with MAX_ORDER 4 and 7 never drain the pool.
- The top-level ownership proofs are bounded and small (`make
  formal-top_own`, `make formal-top_own_traffic`). `top_own` covers
  initialization and one request. `top_own_traffic` covers, from INIT_DONE,
  an allocation or a batch of up to two blocks and then a free that may
  overlap it, checked for 25 cycles until the engine is idle. At most two
  blocks are free per order, so the bitmaps, refill walker, pending buffers
  and refill registers never hold a block. Frees above page 31, larger
  batches, a third request, REINIT and APB writes are left out, so hazards
  between more operations are checked by the `tkv_top` assertions in
  simulation only. Three requests ran past the ten-minute time-out.
  The issue unit's free wait bound is four cycles, one more than before the
  early read moved to IS-2, and its bound of seven reads that no fire
  follows per allocation is an assertion only, because the induction did
  not close with it. The fairness proof is bounded at 20
  steps, the claim proof runs with one stream (at two the induction timed
  out), and the slot ring and order-table proofs are bounded, the latter
  reaching neither a full mark buffer nor a check right behind a check that
  cleared a RAM bit.
- Cover points of the test plan that are never hit at the top level are
  listed in `dv/tb/tkv_cover.py`: the area and documentation findings R8 and
  T12, which have no simulation situation, the races T1, T4, T5 and T6,
  which only the unit tests can place, and resets at 18 cycles or more after
  an acceptance, because no request in `make test` is answered later than
  19 cycles after it, and the start of the walker bubble (see below).
- The rows of `doc/design_review.rst` have cover points for the first three
  reviews only (R, S and T). Rows U1 to U5, V1 to V4 and W1 to W9 are
  covered by the tests named in their rows, with no cover point that shows
  their situation was reached.
- One of the thirty mutants, d02, is waived rather than killed. It changes
  a reset value that is never read, a reason from reading the RTL, not from
  a proof.
- No top-level test fails with the walker bubble removed, and no test starts
  it. Its two tests run on the chain build only. On mid,
  `test_refill_behind_early_frees` finds reserved pages in the half of the
  pool that its frees use and `test_refill_wait_grows` has no layout for
  the build, and both log that they did not run. The bubble starts on the fifth early read, within one hold, of a FREE
  that probes an order at which the allocation holding the turn waits. The
  front end stops granting such FREEs in the cycle after the order joins the
  wait, so each order that joins lets through only the FREE granted in that
  cycle, or the five operations past the port when the engine is stalled.
  `test_refill_behind_early_frees` sees one such read and
  `test_refill_wait_grows`, in which orders 1 and 2 join the wait of a batch
  at order 0, sees two (`make -C dv test-chain`). Five would need a stall
  that leaves five unread FREEs past the port as an order joins, or five
  orders joining one hold, which needs MAX_ORDER 6 or more. Neither was
  built. A copy without the bubble passed both tests,
  `test_refill_under_frees`, `test_batch_not_starved` and
  `test_free_behind_refill_wait` on the chain build with the same figures.
  The bubble stays as a backup of the port hold, and its cover point
  `walker.bubble` is listed as never hit in `dv/tb/tkv_cover.py`.
- A FREE in flight whose insert pushes the last entry of a full, stocked
  queue out to the bitmap leaves that order one block short, which neither
  a stocked order nor the FREE's claim accounts for. A lone request accepted
  then waits inside for the walker (12 to 13 cycles instead of 5 to 7 in
  `test_lone_batch_behind_free_insert` on the small build, one more than
  before the refill register), within its bound. A FREE queued right behind
  such an allocation has its latency. `test_free_behind_refill_wait` checks
  that case against the free bound on the small and chain builds, but its
  allocations waited at most 8 cycles, so it does not reach the 12 to 13
  cycles of the test above, and at MAX_ORDER 4 the free bound is 16. In one
  of the six variants of that test with F0 below the queue, with the queue
  full and three more blocks in the bitmap, the allocation is not accepted
  on the repeat grant that the interface's rule for a lone stream gives it,
  because the front end counts the claim of the FREE in acceptance. The test
  lists this as a known miss. Leaving that claim out gave the repeat, but a
  merging FREE then delayed a batch taken on the repeat by 7 to 11 cycles
  (15 cycles at 2^16 pages and 16 at 2^20 against 7 to 8 otherwise, in the
  merging variants of `test_free_behind_refill_wait` on `sweep_p16_o4_s1`
  and `sweep_p20_o7_s1`), past the 4 cycles that a free may delay an
  allocation, so the change was taken back.
- A grant dropped by a CTRL.REINIT write now takes the arbiter's pointer
  back as well as the turn pointer, and the turn owner's wait bits are
  frozen while acceptance is stopped. `test_reinit_turn_among_free_flood`
  checks the hold of an allocation whose grant the write dropped among FREEs
  of every other stream (2 of 10 cycles on chain, 8 before the fix), and
  `test_reinit_turn_fairness` checks fairness and `H` across REINIT writes
  on the small, chain and mid builds. No test looks at the frozen wait bits
  on their own.
- The idle wait `W` of a REINIT cannot be seen at the ports, so the
  testbench bounds it from the responses. The check is exact on an engine
  that was idle before the write. Under traffic it allows about 200 cycles
  of drain above the lower bound, where at most 11 were seen.
- `make coverage` measures lines and branches only. Verilator has no point
  in a continuous assignment without `?:`, and the `if` arms that return from
  a function are not counted at all.
- `i_pprot` is always driven 0, and the delay of an allocation by a FREE is
  measured only by `test_full_pool_free_then_alloc`.
- The interface gives the refill time for one free block in every level-1
  word at 2^20 pages only, so `H` for that layout is checked on the default
  build alone (`test_batch_scattered`). Below 2^17 pages a pool has fewer
  than 32 level-1 words, too few for two batches of 16. `H` is loose: the
  holds seen are 26 to 43 cycles against bounds of 209 to 254, mostly from
  the order-table term.
- The time from `i_req_valid` to the response has a bound only for a request
  that holds the allocation turn from its first valid cycle, `H` plus 20
  cycles. Other requests also wait for the turns of other streams, and their
  time is measured without a bound.
- The mark buffer cuts saved no area: 21,727 cells against 21,375 before,
  with one entry fewer (`make synth-unit-tkv_mark_buffer`).
- A run of scattered 16-word batches keeps the order table busy for over 120
  cycles, which holds allocations at the port and costs throughput.
- An in-flight walker take is dropped by any insert below its word, even one
  that goes to the queue, and a free that moves into the issue slot while a
  map it touches is busy is read early only once the map is idle, a cycle
  later. Both cost cycles only.
- The chain and small builds' free latency is at its bound, 16 of 16
  cycles, on the chain build in `test_batch_not_starved` and
  `test_reset_at_every_age` and on the small build in
  `test_reset_at_long_ages`. The early read in IS-2 brought it to 15, and the
  refill register took that cycle back: the worst free waits behind a batch
  that waits inside for a refill, which the refill register makes one cycle
  longer.
- The default build simulates at about 1,000 cycles per second, so CI runs a
  subset of its tests there.
- `dv/Makefile` waives Verilator's UNOPTFLAT warning, raised by a chain
  through the bits of one vector in `tkv_split_plan`. It costs simulation
  speed only, and Yosys finds no combinational loop in `make elab`.
- The front end has no unit testbench. It is covered by the top-level tests
  and by the formal harness of `dv/formal/tkv_frontend_fv.sv`.
