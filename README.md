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
  and on CTRL.REINIT. A REINIT written while STATUS.INIT_BUSY reads 1 is
  ignored, so booting with other ranges costs the build after reset first.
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
| `dv/unit/` | Unit testbenches of the storage, free map, refill walker, order table, planner, issue unit, initializer and register block |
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
once. `.ci/run` on commit 0c8a05d, on a clean clone with an empty HOME and
an 8-core machine that ran one unit layout beside it for its first 35
minutes, passed every target in 43 minutes (2,560 s): lint, elab, the unit
tests, the top-level tests of the allocator's eight builds and the
translation unit's five, the figures, code coverage of both blocks, the
cover points, eleven proofs and 46 mutants (45 killed, one waived).

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default, small and mid builds, and both C headers through the C compiler |
| `make test` | Unit tests, the reference models' own tests, the top-level cocotb tests on eight builds, and the table of measured figures (`make -C dv targets`) |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make coverage` | Line and branch coverage of every unit over the top-level runs of `make test`, then the cover points of the test plan |
| `make formal` | Ten SymbiYosys proofs over six units and the top level of the allocator and one over the translation unit's pick, response entries and invalidation control, which fail on a failed, undecided or timed-out proof |
| `make mutants` | Thirty deliberate one-line faults in the allocator and sixteen in the translation unit, each on its own copy of the RTL against the test that must catch it |
| `make synth-pnr`, `make synth-default` | Synthesis and timing on ASAP7 at 2^14 pages and at full size, outside CI (`synth-hier-pnr` for the per-unit table, `synth-unit-<module>` for one unit) |
| `make synth-resized-pnr`, `make synth-resized-default` | The same builds timed after global placement and the flow's resizer, with the macros placed in columns by `syn/macro_place.tcl`, outside CI |
| `make synth-placed-pnr`, `make synth-placed-default` | The same builds placed, repaired by the flow's post-placement timing repair and timed, outside CI (`PLACED_CORES` sets the cores) |
| `make pnr` | Place and route at 2^14 pages, one run a unit (`pnr-<unit>`, `PNR_CORES` sets the cores), and the table of their figures (`pnr-table`), which fails when a unit misses a target, outside CI |
| `make gls` | The small build synthesized by the flow and one top-level test on its netlist in Icarus, outside CI |
| `make model` | The two Murphi models of the translation unit's protocol, outside CI |
| `make -C dv soak-xlate BUILD=<xl build> SEEDS=first:count` | The translation unit's random tests on other seeds (`LENGTH=n` makes each run n times longer), outside CI |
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

The simulation figures come from one run of the top-level tests of
`make test` (`make -k -j8 top-sim`, then `make -C dv coverage` and
`make -C dv targets`) on a clean clone of commit 2369d36, whose allocator
RTL is this commit's. The run of `.ci/run` on 122f423 gave the same worst
values in the latency, throughput and fairness rows, which were read again from it, and
adds the free latency of `test_free_behind_alloc_among_evicting_frees` on
the chain build (review row Y3). Each is the worst value over every test of the
build that measures it. Latency is counted from the accepting clock edge to
the first cycle with the response valid, leaving out the cycles in which an
older response of its stream waits to be taken. The bounds are those of the
requirements. The NO_SPACE row comes from the run of `.ci/run` on 0c8a05d,
whose RTL is this commit's.

| Figure | Bound | default | mid | small | chain | edge |
| --- | --- | --- | --- | --- | --- | --- |
| Allocation latency (cycles) | 20 | 15 | 14 | 11 | 16 | 16 |
| Batch latency (cycles) | 20 | 13 | 12 | 8 | 13 | 15 |
| Batch right behind a batch (cycles) | 20 | 12 | 13 | 12 | 13 | 14 |
| ALLOC or BATCH answered NO_SPACE (cycles) | 20 | 12 | 15 | 10 | 12 | 12 |
| Free latency (cycles) | 2*MAX_ORDER+8 | 15 of 28 | 15 of 28 | 12 of 16 | 17 of 16 (listed, row Y3) | 15 of 22 |
| Delay of an allocation by a free, `test_full_pool_free_then_alloc` (cycles) | 4 | not run | 3 | 3 | 3 | not run |
| Delay of an allocation by a free, `test_free_behind_spilled_refill` (cycles) | 4 | not run | 3 | 0 | 0 | not run |
| Batch latency of `test_free_behind_spilled_refill`, from acceptance and from its first valid cycle (cycles) | 20, and H + 20 | not run | 8, and 27 of 645 | 5, and 23 of 337 | 5, and 24 of 344 | not run |
| Cycles per accepted request, worst test | 2 | 1.438 | 1.624 | 2.249 (listed) | 1.930 | not judged |
| Accepted requests per cycle, alternating allocate and free, `test_alternating_alloc_free` | 0.5 | 0.592 | 0.618 | 0.500 | 0.592 | not run |
| Allocations of other streams accepted while one waits | NUM_STREAMS-1 | 7 | 3 | 0 | 7 | 2 |
| Hold of the allocation turn at the port, worst test (cycles) | H of `interface.rst` | 36 of 234 | 32 of 229 | 26 of 209 | 34 of 216 | 27 of 216 |
| Hold of the turn, one free block in each of 32 level-1 words, `test_batch_scattered` (cycles) | H | 43 of 249 | not run | not run | not run | not run |
| Valid to response of a request that holds the turn from its first valid cycle, worst test (cycles) | H + 20 | 41 of 254 | 33 of 249 | 31 of 229 | 39 of 236 | 30 of 236 |

The edge build has RSP_SLOTS 4 and the narrow build 1, so throughput is
judged on the default slots only. The xinit, narrow and nopool builds meet
every bound they measure. Run filtered outside CI on the default build at
commit c5239fc, before the REINIT gate and the later assertion changes,
`test_free_behind_spilled_refill` answers its batch after 5 cycles with no
delay from the FREEs (`make -C dv test-default
COCOTB_TEST_FILTER=test_free_behind_spilled_refill`). The longest latency of
any request in these runs is 16 cycles.

Synthesis runs the stock OpenROAD flow on ASAP7 and times the netlist at the
slow corner, 1,876 ps, with a quarter of the period on every port. Before
placement the reset input is left out, because it has no buffer tree yet.
After placement every port is timed, the reset included. The placed
result at 2^14 pages is `make synth-placed-pnr`: the stock flow through
timing-driven global placement, the resizer, detailed placement and the
flow's post-placement timing repair (`3_6_place_repair_timing.odb`), with
the macros placed by `syn/macro_place.tcl`, timed with placement
parasitics. Both runs below are on this commit's allocator RTL (commit
ddfc049, whose allocator files are this commit's).

| Build | Cells | Macros | Area (um^2) | Flops | WNS reg to reg (ps) | WNS input to reg (ps) | WNS reg to output (ps) |
| --- | --- | --- | --- | --- | --- | --- | --- |
| 2^14 pages, before placement (`make synth-pnr`, 9 minutes) | 204,271 | 12 (6 fakeregfile_128x64, 6 fakeregfile_64x64) | 28,275 | 23,146 | +253.2 | +490.7 | +960.6 |
| 2^14 pages, placed and repaired (`make synth-placed-pnr`, three cores, 56 minutes) | 202,587 placed | 12 | 28,275 | 23,146 | -8.2 (3 endpoints, TNS -14.8) | +36.3 | +564.9 |

The placed design misses 533 MHz by 8.2 ps between registers. The two worst
endpoints run from the refill flag of the order-2 free map into its leaf
walker's lead address register (36 cells), and the third from the order-2
map's probe cache into the order-6 map's stage register (-0.6 ps). The
input paths, which failed before from `i_req_page` into the front end's
idle register, now meet it, and so does the order-0 map's busy-soon flag.
The full-size build (`make synth-default`) and the resizer-only runs
(`synth-resized-*`) have not been run on this RTL, so their figures are no
longer given.

Figures of each unit alone come from the layouts below. `make
synth-unit-<module>` still synthesizes one unit with the same SDC, but its
table is no longer kept, because its rows were from older RTL.

Code coverage (`make coverage`, merged over the top-level runs of the eight
builds of `make test`, on a clean clone of 2369d36) is at or above the bound
of 90% in every unit.

| Unit | Lines | Branches |
| --- | --- | --- |
| `tkv_frontend` | 98.6% (142 of 144) | 95.0% (19 of 20) |
| `tkv_issue` | 99.5% (203 of 204) | 96.7% (58 of 60) |
| `tkv_init` | 100.0% (122 of 122) | 93.2% (41 of 44) |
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
| `tkv_frontend` (`frontend_order`) | Responses leave oldest first per stream with exactly their answer, slots are written once, the issue queue keeps acceptance order, and nothing is granted or accepted while acceptance is stopped | full, 4-step induction |
| `tkv_frontend` (`frontend_claim`) | Every claim count equals the claims of the requests that hold it, so it never wraps | full, 3-step induction, one stream |
| `tkv_frontend` (`frontend_fair`) | The allocation turn passes at most NUM_STREAMS-1 others, across a REINIT too | bounded, 20 steps |
| `tkv_issue` | Once what it waits for has cleared, an allocation in the slot fires within 3 cycles and a free within 4 | full, induction |
| `tkv_top` (`top_own`) | No page is in two free blocks or free and allocated at once, through initialization and one request at 4,096 pages | bounded, 66 simulated cycles and 52 steps |
| `tkv_top` (`top_own_traffic`) | The same rules from the rise of INIT_DONE through an allocation or batch and a free that may be in flight together, so a free can pass, clear its table bit and merge | bounded, 95 simulated cycles and 26 steps |
| Translation unit (`xlate_done`) | An invalidation or command is done only after every lookup taken before its pick has been answered, exactly once and within 4 edges, and every response carries the tag its take wrote | full, 6-step induction |

The harnesses, their depths and what they leave out are described in
`doc/verification.rst`. The ownership proofs cover initialization with one
request, and then an allocation followed by a free at 4,096 pages, with every
free block in the queues (see the known issues).

Mutants (`make mutants`): of the thirty deliberate one-line faults in
`dv/mutants/mutants.tsv`, all 15 control faults and 14 of the 15 data faults
are killed, 14 by unit tests and 15 by one top-level test each on the small
or chain build (`make mutants` inside `.ci/run` on 122f423, with the
translation unit's rows, 45 killed and 1 waived, and the same count on
0c8a05d). The five rows whose lines the rework for placed timing
rewrote were drawn again with `shuf`, as the table's header records, and
four of them are killed by an RTL assertion rather than by a check of the
test itself. One data fault is waived with its reason in the table: a
reset value that is never read (d02). d01, waived before, is killed by
`test_lone_batch_in_spare_room`, which checks that a lone request that fits
the spare queue entries is accepted in the cycle after its valid rises.
The translation unit's sixteen faults in `dv/mutants/xlate_mutants.tsv`
are all killed by one top-level test each on the xl_small or xl_mid build,
seven by a check of the test and nine by an RTL assertion, in the same run
and again on 0c8a05d.
Three of them (x07, x09, x14) are caught only by the assertion that one key
holds one valid way, and no test shows that the scoreboard would see the old
page such a second way returns.

Place and route (`make pnr`) runs unit by unit at 2^14 pages. The whole
2^14-page build is synthesized and placed for timing but not routed, because
it is about five times the 40,000 cells that the flow takes in one run.
Figures of the units (`make pnr-table` over the runs below, one detailed
route at a time, with the cores named). Slack is in ps, and every TNS is
zero.

| Unit | RTL | Cells | Setup WNS WC | Hold WNS WC | Setup WNS BC | Hold WNS BC | DRC | Unrouted |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tkv_frontend` (`make pnr-tkv_frontend`, four cores, 1 h 22 min) | this commit's | 40,029 | +39.6 | +72.5 | +510.8 | +36.5 | 0 | 0 |
| `tkv_order_table` (`make pnr-tkv_order_table`, four cores, 1 h 54 min) | 00dc5f1, the same logic | 31,841 | +69.0 | +49.7 | +686.7 | +20.7 | 0 | 0 |
| `tkv_issue` (`make pnr-tkv_issue`, three cores, 27 min) | this commit's | 18,714 | +75.6 | +70.4 | +559.6 | +33.7 | 0 | 0 |
| `tkv_split_engine` (`make pnr-tkv_split_engine`, four cores, 1 h 23 min) | this commit's | 15,817 | +195.1 | +100.2 | +616.5 | +49.4 | 0 | 0 |
| `tkv_free_map_0` (`make pnr-tkv_free_map_0`, 2 macros, three cores, 55 min) | 6cb9c83, the same logic | 14,560 | +94.9 | +65.4 | +808.9 | +23.6 | 0 | 0 |
| `tkv_regs` (`make pnr-tkv_regs`, three cores, 26 min) | this commit's | 10,567 | +717.7 | +78.0 | +884.9 | +37.7 | 0 | 0 |
| `tkv_free_map_9` (`make pnr-tkv_free_map_9`, three cores, 14 min) | this commit's | 6,082 | +282.7 | +72.7 | +912.9 | +36.9 | 0 | 0 |
| `tkv_init` (`make pnr-tkv_init`, three cores, 11 min) | this commit's | 4,325 | +838.5 | +92.8 | +892.0 | +45.0 | 0 | 0 |
| `tkv_coalesce` (`make pnr-tkv_coalesce`, 60 um square die, three cores, 6 min) | this commit's | 1,401 | +1,005.2 | +65.3 | +1,201.3 | +31.4 | 0 | 0 |

Every unit is clean at both corners on this RTL, but `make pnr` has not run
as one job over all nine. The split engine's run came on a later machine
than the other eight, so `make pnr-table` gave its row from a report folder
of its own. Its time is wall clock with simulations and a CI run beside it.

The order table and the order-0 free map were laid out on earlier commits
whose synthesizable code of those units is this commit's: since then the
package gained one type that the order table does not use, and one
assertion was dropped from the free map's probe. The order table and the
front end get a core of 25% utilization and a placement density 0.10 above
the flow's lower bound (`PNR_ARGS_<unit>` in the Makefile), because at 40%
the detailed router still had over 6,000 violations after its first pass.
With that floorplan the front end's router began at 10,695 violations, was
down to 30 after three repair iterations and finished with none. The order-0
free map registers `i_clear` at its port and routes clean without the setup
margin that its earlier attempts carried.

The flow warns (STA-1111) that the XOR, XNOR and half-adder cells of the
fast library have arcs with no match in the slow library. The BC figures
time those cells with the fast library's conditional arcs. The unmatched
arcs are unconditional copies of them, so dropping them changes no BC
figure. This was read in OpenSTA's corner mapping and seen with
`report_dcalc` on an XOR2 cell of the register block after clock-tree
synthesis.

The gate-level run (`make gls`) synthesizes the small build (96,322 cells,
six fakeregfile_64x64, on the RTL of ca1d118), checks that its 65 reset and
clear copies are flops of their own, and passes `test_alloc_every_order` in
Icarus against the reference model, started from X, with every control
output known in reset and in the first cycle after it. The netlist is the
synthesized one, not a routed one. The run has not been repeated, and it does
not cover this RTL. The allocator's synthesizable code has changed since
ca1d118 in these ways:

- The front end took back its repeat change and freezes the turn owner's
  wait bits through a rebuild.
- The initializer samples the reserved ranges once a build, at reset and at
  the REINIT write.
- Each free map registers its clear at its port, from an early clear of the
  initializer, and its pending buffer selects the fill flags late. The probe
  moved into `tkv_free_probe`.
- The issue unit's free counts and capacities moved into `tkv_issue_count`,
  and the front end's port hold into `tkv_port_hold`.
- The front end's idle register and the response slots' pending flag no
  longer read the decode of the payload accepted in the cycle.
- Allocations are held at a stocked order while a FREE in flight can push a
  block out (review row W10).
- A CTRL.REINIT write is taken only if the initializer is done in its access
  cycle.

Assertions and the names of the top's reset and clear copies changed as
well.

The parameter sweep (`make -C dv -k -j3 sweep COMPILE_JOBS=1`, then
`make -C dv sweep-targets`) passed every test in all 27 corners on the RTL
of e31c227. It has not been repeated and does not cover this RTL either,
because every change listed above but the first came after e31c227. Its
only misses are the listed one-stream throughput misses. The worst figures
are 16 of 20 cycles for an allocation, 14 of 20 for a batch behind a
batch, 3 of 4 for the delay of an allocation by a free and 16 of 16 for a
free (`test_lone_stream_back_to_back` at MAX_ORDER 4 and 2^12 and 2^16
pages). The 2^20-page corners run only `test_random_mixed` at MAX_ORDER 4
and four tests at MAX_ORDER 7, so they never drain the pool or measure the
delay of an allocation by a free.
The sweep took about 2 hours 12 minutes on three jobs of a shared machine.

## Translation unit

The KV block-table translation unit is the first companion block. It is a
block of its own, with top `tkv_xlate_top`, and it never needs the
allocator. An attention engine names a KV page by sequence and logical block,
and the unit returns the physical page index from that sequence's block table
in HBM, read over AXI4 and cached in its own TLB.

```
 i_lk[p] --> port FIFOs --> pick --> read --> compare --> resolve --+--> response entries --> o_lr[p]
 i_inv  ---> invalidation --^        (directory, TLB set,           |    (RSP_DEPTH per port)
 APB4 <----> register block          MSHR match, fill bypass)       +--> MSHRs <--> AXI4 AR/R
 o_irq <---+
```

Its ports, registers, ordering and invalidation rules and figures are
specified in [doc/xlate_interface.rst](doc/xlate_interface.rst), and its
design in [doc/xlate_architecture.rst](doc/xlate_architecture.rst). It is
feature complete: port FIFOs with round robin over ports that hold a free
response entry, a lookup pipeline with one RAM per way behind the RAM
wrapper, MSHRs with same-key merging, an unissued queue served oldest first,
the R beat broadcast to every waiting entry, fills guarded by the generation,
invalidation of a pair, a sequence or everything from the channel and from
APB, and the register block with its directory commands, counters, error log
and interrupt. The C header is `sw/include/tkv_xlate_regs.h`.

| Parameter | Default | Range |
| --- | --- | --- |
| NUM_PORTS | 8 | 1 to 8 lookup and response channel pairs |
| TAG_W | 8 | 1 to 16 |
| SEQ_W | 8 | 4 to 10, so 2^SEQ_W sequences |
| BLOCK_W | 16 | 8 to 20 |
| TLB_SETS | 64 | a power of two from 16 to 256 |
| TLB_WAYS | 4 | 2 or 4 |
| NUM_MSHR | 8 | 2 to 16 table reads outstanding |
| RSP_DEPTH | 8 | 4 to 16 response entries a port |
| ADDR_W | 40 | 32 to 48 |
| GEN_W | 4 | 2 to 4 |

| Build | NUM_PORTS | TLB | NUM_MSHR | RSP_DEPTH | Other |
| --- | --- | --- | --- | --- | --- |
| `xl_default` | 8 | 64 sets x 4 ways | 8 | 8 | SEQ_W 8, BLOCK_W 16, ADDR_W 40, GEN_W 4 |
| `xl_small` | 1 | 16 x 2 | 2 | 4 | SEQ_W 4, BLOCK_W 8, ADDR_W 32, GEN_W 2 |
| `xl_mid` | 4 | 32 x 2 | 16 | 12 | TAG_W 5, SEQ_W 6, BLOCK_W 12, ADDR_W 48, GEN_W 3 |
| `xl_xinit` | 8 | 64 x 4 | 8 | 8 | as default, from a random initial state, five tests |
| `xl_wide` | 8 | 256 x 4 | 16 | 16 | TAG_W 16, SEQ_W 10, BLOCK_W 20, ADDR_W 48, two RAMs a way, eleven tests |

`make test` runs 55 to 57 top-level tests on each of the first three builds and
the subsets on the other two (`make -C dv test-xlate`). Every response is
checked against the set of legal answers of the reference model
(`dv/model/tkv_xlate_model.py`), every AR and R cycle against the AXI4 rules,
and the AXI4 subordinate answers with random latency, out of order across
IDs, with back-pressure on AR and injected SLVERR, DECERR, unknown RID and
RLAST low. The tests include back-pressure on every response channel, a
consumer that never takes its responses, reset under traffic and one
directed test for each case that the protocol models found. Each figure is
judged in the test that measures it:

| Figure | Bound | `xl_default` | `xl_small` | `xl_mid` | `xl_wide` |
| --- | --- | --- | --- | --- | --- |
| Cycles without an acceptance in the worst window, one port alone hitting | 0 | 0 | not judged (RSP_DEPTH 4) | 0 | not run |
| The same, all ports hitting | 2 x NUM_PORTS | 0 | not judged | 0 | 0 |
| Hit latency, and its spread | 6, 0 | 6, 0 | 6, 0 | 6, 0 | 6, 0 |
| Hit latency with every MSHR busy | 6 | 6 | 6 | 6 | not run |
| Miss latency beyond the read, with an MSHR free | 8 | 8 | 8 | 8 | not run |
| Invalidation done after the last older answer | 4 | 3 | 3 | 3 | 3 |

These come from the runs of `make -C dv test-xl_default`, `test-xl_small`,
`test-xl_mid` and `test-xl_wide` inside `.ci/run` on 122f423, whose RTL is
this commit's apart from three assertions since dropped from
`tkv_xlate_top`.
Code coverage of the translation unit (`make -C dv coverage-xlate`, part of
`make coverage`, merged over the same runs and `xl_xinit`) is 100% of lines
and branches in every `tkv_xlate_*` unit after the exclusions in
`dv/tb/tkv_coverage_list.py`, each with its reason. Unit benches of the
pick and invalidation control, the lookup pipeline, the miss unit, the
response entries and the register block run in `make test` as well.

Synthesis of the default build on ASAP7 (`make synth-xlate`) and the same
build placed and repaired by the flow's post-placement timing repair
(`make synth-placed-xlate`, two cores), timed at the slow corner with the
allocator's SDC (1,876 ps, a quarter of the period on every port), on the
RTL of 89e158f, whose synthesizable code is this commit's:

| Run | Cells | Macros | Area (um^2) | Flops | WNS reg to reg (ps) | WNS input to reg (ps) | WNS reg to output (ps) |
| --- | --- | --- | --- | --- | --- | --- | --- |
| Before placement (`make synth-xlate`) | 77,256 | 6 (2 fakeregfile_128x64, 4 fakeregfile_64x64) | 11,882 | 11,804 | +509.9 | +876.8 | +1,035.4 |
| Placed and repaired (`make synth-placed-xlate`) | 76,231 placed | 6 | 11,882 | 11,804 | +6.4 | +501.0 | +853.7 |

The unit meets 533 MHz in both. Once placed, the worst path runs from the
registered R beat's ID through the fill decision into the write enable of a
way RAM, 27 cells deep, and the pseudo-LRU update of a fill follows it by
about 36 ps. The run took 4 minutes before placement and 20 minutes placed.

`make model` (apt package rumur, its C compiled with `-O2 -mcx16`) checks
that no response after an invalidation's done carries an old translation,
that no key has two live MSHRs or two valid ways, that every lookup is
answered exactly once, and that nothing deadlocks, at two ports, one set of
two ways, two MSHRs, GEN_W 2 and two pairs of one sequence. The message model
reached 3,734,005 states in 224 s and the pipeline model 4,160,015 states in
186 s on two threads. Each finds the failing case of its review rows (X1, X3
and X4 in the message model, X2 and X5 in the pipeline model) when that row's
fix is left out of a scratch copy. The models are cut down to finish within
five minutes, and `doc/xlate_interface.rst` says what they leave out.

## Release

This is version 0.9, and ID reads 0x544B0009. Release 1.0 of the allocator
is not claimed yet. On this RTL the spilled-queue batch (review row W10)
meets every bound, the repeat rule is one rule in the interface and the RTL,
every module is under 600 lines of logic, and the front end, the issue unit,
the initializer, the order-9 free map, the register block and the
coalescing engine have clean layouts beside the order table, the order-0
free map and the split engine. Still to do on this RTL before 1.0:
`make synth-default`, `make gls` and the 27-corner sweep. Two targets stay missed after their attempts and are
listed below with their best figures: 533 MHz once the whole 2^14-page
design is placed, and the FREE queued behind an allocation of review row
Y3. No data corruption or hang is known. The companion blocks are later
work, each a block of its own, and do not hold the allocator's release back.
The first of them, the translation unit, is described above.

## Known issues

Each item gives what is missing or missed and why.

- The translation unit meets 533 MHz once placed by only 6.4 ps
  (`make synth-placed-xlate`), on the path from the R beat's ID through the
  fill decision into a way RAM's write enable. It has not been routed. TAG_W
  1 is linted but never simulated. Its code coverage counts no point in a
  continuous assignment, which holds much of the unit's logic, so its 100%
  leaves those conditions unmeasured. The done rule's 4-edge bound is
  checked by the tests and the proof but by no RTL assertion. The
  reference-count and copy-on-write engine and the page-migration DMA are
  not started.
- 533 MHz is missed once placed at 2^14 pages: -8.2 ps between registers
  on this RTL, on three endpoints (`make synth-placed-pnr`), from the
  order-2 free map's refill flag into its leaf walker and from its probe
  cache into the order-6 map. This is the third placed run. The two before
  it, on older RTL, missed by 15.9 and 2.7 ps between registers, on paths
  that are now cut. The units meet timing in their own layouts, so the miss
  comes from the whole design's placement. The full-size build has not
  been synthesized on this RTL (`make synth-default`).
- `make pnr` has not run as one job on this RTL. Each of its nine units has
  a clean layout of its own on this RTL, and the split engine's row comes
  from a run on a later machine than the other eight.
- A FREE queued behind an allocation can still wait for a free map's drain
  when FREEs accepted before the allocation evict into that map after the two
  cycles that its busy-soon flag covers at the allocation's grant (review row
  Y3). `test_free_behind_alloc_among_evicting_frees` puts an order-1 ALLOC
  right behind order-0 FREEs that wait for map 0's drain and an order-1 FREE
  right behind the ALLOC, and that FREE is answered after 17 cycles against
  16 on the chain build (`make -C dv test-chain`, a listed miss). The port
  limit and the busy-soon hold that closed review row W10 were the two
  attempts at this bound. Closing it needs each map's pending count at the
  port, and a hold that also covers an allocation behind FREEs that wait for
  a map below its order.
- One stream alone misses one request every two cycles (2.025 cycles per
  request in `test_random_mixed` and 2.249 in `test_batch_heavy_throughput`
  on the small build (`make -C dv test-small`), up to 2.884 in the one-stream
  sweep corners), because
  the port decides every grant from the payload of the cycle before. These
  are listed misses. Two or more streams meet the bound.
- The top-level ownership proofs are bounded and small (52 and 26 steps at
  4,096 pages), and no block in them reaches a bitmap, the walker or a
  pending buffer, because at most two blocks are free per order.
- Three properties of the front-end and ownership proofs exist only in their
  harnesses (decode and queue-entry equality, exact claim counts, the initial
  pool and reserved pages). Simulation checks them through the reference
  model, not as RTL assertions.
- The issue unit's progress proof takes the conditions that the slot waits
  for from the unit itself, so a wait without cause would not fail it.
- The fairness proof is bounded at 20 steps, the claim proof runs with one
  stream (the induction timed out at two), and the slot-ring and order-table
  proofs are bounded at 10 steps.
- Cover points that no top-level test can hit are listed in
  `dv/tb/tkv_cover.py` with their reasons: the area, documentation, naming
  and assertion findings R8, T12, W7, W8 and W9, the races T1, T4, T5 and T6
  and the findings U5 and U6 that only unit tests and assertions can place,
  resets 14 cycles or more after an acceptance, the walker bubble, and row
  U1. Since the port holds of row W10 the batch of U1's sequence waits at the
  port, and no request lives long enough for a reset at age 14, so
  `test_reset_at_long_ages` reports itself as skipped on every build. No test
  has been found that makes either situation on this RTL.
- A read of this commit's RTL found check-only logic in synthesizable code
  (`fired_valid_r` and two inputs of `tkv_port_hold` are read by assertions
  only, so synthesis removes them), limits and types declared twice in
  `tkv_issue` and `tkv_issue_count`, and a few unnamed widths. None changes
  behaviour, and none is fixed yet.
- The cover points of review rows U1 to W10 see the ports and the model
  only. They take a free queue to be the model's 16 lowest free blocks, and a
  hold at the port looks the same whatever the request waits for, so W4 is
  hit by random traffic too and W6 does not show at which order the turn
  owner waited.
- Mutant d02 is waived: it changes a reset value that is never read, which
  was found by reading the RTL, not by a proof.
- The walker bubble has never started in a top-level test, and a copy
  without it passes the refill tests, because they reach at most two
  starving reads past the port hold where the bubble needs five. It stays as
  a backup of the hold. The issue unit testbench (`dv/unit/issue`) starts it
  and checks its reads against a model of the rule.
- The idle wait `W` of a REINIT is not visible at the ports. The testbench
  bounds it from the responses, exactly on an idle engine and with about 200
  cycles of drain allowance under traffic.
- `H` is loose (holds of 12 to 43 cycles against bounds of 209 to 640), and
  the one-block-per-level-1-word layout is checked at 2^14 and 2^20 pages
  only, because smaller pools have too few level-1 words.
- The time from `i_req_valid` to the response has a closed form only for a
  request that holds the allocation turn from its first valid cycle (`H` +
  20). An allocation that waits for the turn is bounded by the `H` of the
  holders ahead of it, and a FREE's wait at the port has no bound. A run of
  allocations that each wait for a refill holds a FREE that probes their
  order. With one free order-0 block in each of 256 level-1 words and three
  streams allocating at order 0, `test_free_held_behind_refilling_allocations`
  saw an order-0 FREE held 97 cycles at the port while 49 allocations were
  accepted past it (`make -C dv test-default`). Most of its FREEs waited 2
  to 12 cycles, because the hold depends on the cycle in which the FREE
  rises. Its latency from acceptance stays within the bound.
- `i_pprot` is always driven 0, and the delay of an allocation by a free is
  measured by `test_full_pool_free_then_alloc` and the refill tests only.
- `make coverage` measures lines and branches only, and Verilator counts no
  point in a continuous assignment without `?:`.
- A run of scattered 16-word batches keeps the order table busy for over 120
  cycles, and an in-flight walker take is dropped by any insert below its
  word. Both cost cycles only.
- The default build simulates at about 1,000 cycles per second, so CI runs a
  subset of its tests there.
- `dv/Makefile` waives Verilator's UNOPTFLAT warning on a chain through one
  vector in `tkv_split_plan`. Yosys finds no combinational loop.
- The front end has no unit testbench. The top-level tests and its formal
  harness cover it.
- The gate-level run and the sweep are on older RTL, named beside each, and
  have not been repeated, so neither covers this RTL.
