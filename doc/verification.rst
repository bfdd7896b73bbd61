Tilefish-KVPA verification and sign-off
=======================================

The allocator is verified against one transaction-level reference model,
``dv/model/tkv_model.py``, written from ``interface.rst``. Every response
of every top-level test is compared with the model, and the model's
invariants (no two live allocations overlap, free plus live capacity is the
pool, and a pool freed whole returns to its initial maximal blocks) are
checked after every request. The bounds of the requirements are checked by
every test that can measure them, and a miss fails the test unless it is
listed with its reason in the known-miss table of ``dv/tb/tkv_targets.py``.
A test module can add rows of its own to that table with
``add_known_misses``. The measured figures are in the README.

Top-level and unit tests
------------------------

``make test`` runs the unit testbenches under ``dv/unit``, the model's own
tests and the cocotb tests under ``dv/tests`` on the eight builds of
``dv/tb/tkv_config.py``, with every RTL assertion on. The builds cover the
corners of the parameter ranges that CI can afford: the full size with eight
streams, the layout size of 2^14 pages with four streams and overlapping
ranges, one stream with the default and with a single slot, the shortest
maps with eight streams, sixteen-bit tags with eight reserved ranges at the
edges, a pool that is reserved whole, and a build compiled and run from a
random initial state. ``make -C dv targets`` prints every figure with its
bound. Latency is counted from the accepting edge to the first cycle with the
response valid, leaving out the cycles in which an older response of its
stream is valid and not taken. Every FREE and every ALLOC or BATCH answered
OK is timed against the bounds of ``interface.rst`` ("Performance"), and an
ALLOC or BATCH answered NO_SPACE against the allocation bound as a figure of
its own (``no space latency``). The scoreboard checks that every decode error
first shows valid in the cycle after its acceptance, or in the cycle after
the older response of its stream is taken. The tests also measure the wait at the port and the time from
the first cycle of ``i_req_valid`` to the response, for frees as well as
allocations. They check the hold of the allocation turn against ``H`` of
``interface.rst`` for the state that the test builds, and the time from valid
to response of a request that holds the turn from its first valid cycle
against ``H`` plus 20. ``test_batch_scattered`` builds one free page in every
leaf word, and on the default build one free block in each of 32 level-1
words. ``test_free_behind_spilled_refill`` reports the time of its batch from
the first valid cycle as a figure of its own (``batch valid to response``,
against ``H`` plus 20) next to the batch latency from acceptance, so the
part of the wait that the port hold takes over can be read off.

The top-level tests are grouped into modules by what they exercise.

=========================  ===================================================
Module                     Tests
=========================  ===================================================
``test_tkv_regs``          Register map, counts, watermarks, error log,
                           interrupt, STATUS and CTRL.REINIT through APB
``test_tkv_alloc``         Allocation at every order, splitting, batches and
                           their capacity, malformed requests
``test_tkv_free``          Frees, merging at every order, rejected frees and
                           merge chains
``test_tkv_hazard``        Requests that meet on one block, buddy pair or
                           order inside the engine
``test_tkv_refill``        Queue refills by the walker and the requests that
                           wait for them or meet them
``test_tkv_port``          Allocation turn, holds at the port, response slots,
                           lone-stream grants and the turn across a REINIT
``test_tkv_reset``         Resets alone, under traffic and at every age of a
                           request inside
``test_tkv_reinit``        CTRL.REINIT, rebuilds and the initial pool around
                           the reserved ranges
``test_tkv_traffic``       Random mixed traffic, sustained load and throughput
=========================  ===================================================

The environment also checks the port rules of the interface at every
acceptance: the ready is registered, a request that rises beside another
valid stream is accepted two cycles later at the earliest, only a repeat is
accepted in the first cycle of a request, a repeat is followed by a gap, and
no stream is taken twice in three cycles unless it was alone in between.
Fairness is counted as the interface states it, with the cycles in which the
waiting stream holds back its own response left out. Every initialization
and every REINIT is timed against the interface's exact figure, on both
sides, from the STATUS reads of the test and a poll of its own. The idle wait
``W`` of a REINIT is bounded from the ports alone (``reinit_wait_bounds`` in
``dv/tb/tkv_env.py``). It is exact when the engine was idle before the
write. The tests that place a REINIT on quiet streams next to the fall of
INIT_BUSY give the environment the ``W`` of the interface instead, which is 0
there. Under traffic the upper bound adds 16 + (31 + S + 5) + 144 cycles of
drain to the last response, where 31 + S + 5 is the refill of 16 blocks that
sit one per level-1 word, far more than the 1 to 11 cycles above the lower
bound that the runs of the chain, mid and default builds saw
(``make -C dv test-chain``, ``test-mid`` and ``test-default``).
``test_reg_reinit_under_traffic`` writes CTRL.REINIT while an ALLOC, a BATCH
and a FREE of several streams are in flight or held at the ports. It checks
that the older requests are answered on the old pool and the held ones on the
new, frees every block that was live at the write, and drains the new pool
against the model (13,168 cycles on the default build).

``dv/tb/tkv_cover.py`` counts the cover points of the test plan: every
operation, order and status at the port, batch counts 1 to 16, a batch
refused after a partial find, each corner case of the requirements, one
point for each row of ``design_review.rst``,
the start of the issue unit's walker bubble (read through a probe of
``bubble_r``, which no top-level test reaches, although the issue unit
testbench starts it), contention of 1 to NUM_STREAMS
requests in flight from the interval-overlap statistic of *Development of
Scenario-Based Fault Injection Platform and Its Application Study*,
Section 3, a response held back on each stream, and a reset or REINIT with a
request inside at every age up to the longest latency seen. A point that no
build hits fails ``make coverage`` unless it is listed in the file's
known-issue table with its reason.

The points of rows U1 to W9 are taken from the request ports, the STATUS
reads and the model only, and most of them are found when the test
finishes, once every response time is known. Row V4, for example, is hit
when a lone stream's FREE with a live buddy lands among the 16 lowest free
blocks of an order that has 16 or more, an allocation of that order is
presented in the next cycle, and a FREE is accepted while that allocation
is still unanswered. The queue is taken to be the 16 lowest free blocks of
the model, which it holds once the walker has caught up, so such a point
shows the situation that the test builds and not the state inside. A hold
at the port looks the same whatever the request waits for, so W4 is also
hit by random traffic. Rows U5, U6, W7, W8 and W9 have no situation at the
ports and are listed as never hit. Every test that reaches its end logs the
review points that it hit.

Code coverage
-------------

Every top-level build is compiled with Verilator's ``--coverage-line``, so
``make test`` and ``make coverage`` share one compile and one run per build.
``dv/tb/tkv_coverage.py`` merges the eight ``coverage.dat`` files and adds up
the points of every instance and parameter set of a module in its source
file. A line counts when a point spans it. The branches are both arms of
every ``if`` and ``?:``, every ``case`` item and every ``else if``. The bound
is 90% of lines and of branches in every unit, and the target fails below it,
on a build without a coverage file, on a record it cannot parse and on an
exclusion that matches nothing.

The exclusions are listed with their reasons in
``dv/tb/tkv_coverage_list.py`` and match the source text, not line numbers.
They are the macro models, every ```ifndef SYNTHESIS`` section, two
functions that only size localparams, the default arms of the walker and
initializer state machines, and the ``if`` arms that return from a function,
which Verilator 5.052 never counts although they run. The points of the
functions and default arms are held at zero, so the target fails when one is
hit. Verilator has no point in a continuous assignment without ``?:``, and no
expression or toggle coverage is measured, so a unit at 100% can still hold a
condition that no test exercised.

The translation unit's builds (``xl_default``, ``xl_small``, ``xl_mid`` and
``xl_xinit``) are compiled the same way, and ``make -C dv coverage-xlate``,
which ``make coverage`` also runs, merges their four ``coverage.dat`` files
into a table of its own. It judges every ``tkv_xlate_*`` source of
``rtl/tkv_xlate_rtl.f`` against the same bounds and fails on the same faults.
The RAM wrapper, FIFO and arbiter that the unit shares with the allocator are
shown in that table but judged only with the allocator's builds, where every
mode of them is used. The unit's own exclusions are the two small functions
of ``tkv_xlate_inval`` whose ``case`` items return, which Verilator 5.052
never counts although they run (a scratch module that calls such a function
shows the items at zero and the same items without ``return`` counted), and
the default arm of its state machine, which no reset or arm can reach. Both
are held at zero. A unit can also be listed as not judged, with its reason,
and a build whose last run failed tests is named under the table, because
its points then come from a partial run.

Two points were reached only by directed tests written for them. The victim
in the upper half of the four-way pseudo-LRU tree is taken in
``test_xlate_pseudo_lru_victims``, which looks up six pairs of one set with a
hit between the fills and checks every hit and every read against a model of
the set written from the policy in the interface. The random tests rarely
evict twice from one set, because their pairs spread over the sets. A
DIR_CTRL write without strobe bit 0 is made by
``test_xlate_register_strobes``, which writes every RW field register under
all sixteen strobe patterns and then shows that such a write leaves the
sequence disabled through a WRITE command.

Formal proofs
-------------

``make formal`` runs one SymbiYosys job per proof from ``dv/formal``, each
with one solver process. Every harness drives its unit through the ports
under the rules that the neighbours keep and checks it against a small model
written from the documents. Each property is also an assertion at the end of
the RTL module, so it runs in every Verilator test, except for the harness
checks named below that no RTL assertion carries. A proof that reaches its
wall-clock limit fails. The limit is 600 s, and 1,200 s for the two ownership
proofs and the free queue's, which took 193 to 307 s alone and ran past
600 s in a run of ``make -k -j8 ci`` on a machine busy with other work.

=====================  ===============================================  ==================
Proof                  Property                                         Kind
=====================  ===============================================  ==================
split_plan             The plan equals the allocation policy for every  full (no state)
                       order, count and free count at MAX_ORDER 4
free_queue             Entries stay sorted without duplicates, and no   full, 2-step
                       insert, eviction, remove, pop, append or tail    induction
                       loses or creates a block
rsp_slots              Responses leave oldest first with exactly what   bounded, 10 steps
                       was written, and the oldest filled slot is
                       always offered
order_table            A check of a tracked block passes exactly when   bounded, 10 steps
                       it is live, so no pending mark or clear is
                       missed and a failed check clears nothing
frontend_order         Every response is the oldest accepted request    full, 4-step
                       of its stream, offered as soon as it is          induction
                       answered and carrying exactly its answer. Only
                       requests that fail decoding are written at
                       acceptance, no stream takes more slot writes
                       than acceptances, and the issue queue head is
                       the oldest pushed request, unchanged
frontend_claim         Every claim count equals the claims of the       full, 3-step
                       requests that hold it, so it never wraps and     induction
                       is empty once nothing holds a claim
frontend_fair          From the cycle after a stream presents an        bounded, 20 steps
                       allocation, at most NUM_STREAMS-1 allocations
                       of other streams are accepted before it, in
                       both forms described below
issue                  An allocation in the slot fires within 3         full, induction
                       cycles and a free within 4 cycles once the       (depth 10)
                       initializer, the maps and the queues let it go
top_own                One tracked page is never in two free blocks     bounded, 66
                       or free and live at once, never on a reserved    simulated cycles
                       page, taken or released only at the order that   and 52 steps
                       holds it, and held by queues, staging and
                       refill registers only at its free order. The
                       pool is exactly the maximal blocks when
                       INIT_DONE rises. Through initialization and
                       one request
top_own_traffic        The same rules from the rise of INIT_DONE        bounded, 95
                       through an allocation or batch and a free that   simulated cycles
                       may be in flight together, so a free can pass,   and 26 steps
                       clear its table bit and merge with its buddy
xlate_done             Translation unit: an invalidation or command is  full, 6-step
                       done only after every lookup taken before its    induction
                       pick has had its response handshake, exactly
                       once, within 4 edges of the later of its
                       acceptance and that handshake, and every
                       response shown carries the tag its take wrote
=====================  ===============================================  ==================

The slot ring runs at three slots with narrow pages and tags, and the order
table at 256 pages and MAX_ORDER 4 with marks of up to two blocks. Every slot,
page bit and mark block is built by the same loop in the RTL, so the parts
left out are copies of those proved. Each ``.sby`` file states why its depth
covers the property. The order-table proof starts traffic at step 4 and so
does not reach a full mark buffer or a check right behind a check that
cleared a RAM bit, because depth 11 timed out.

The translation unit's proof wires its front end, response entries and
invalidation control together at two ports and RSP_DEPTH 4, and leaves the
lookup pipeline, the miss unit and the register block as free inputs under
the rules of their port tables. In simulation its first rule is carried by
``a_done_after_older_answers`` in ``tkv_xlate_top``, and the 4-edge bound by
the top-level tests only, since no RTL assertion carries it. The proof has
no progress property for responses, so a completed response that is never
shown is caught only through the harness's link to the shown flags.
``make formal-xlate_done`` took 145 s on one core on a shared machine. Five
deliberate faults applied to copies of the RTL (done one handshake early,
the old epoch's counter swapped, one port's handshake not counted, a lookup
taken at an item's pick, a shown flag kept after its handshake) each fail
it.

In simulation the new proofs are carried by these assertions: response order
and single writes by ``a_response_in_order``, ``a_response_after_accept`` and
``a_written_once`` in ``tkv_top`` and by the ring's own assertions, claims by
``a_claim_no_wrap`` and ``a_claim_empty``, fairness by ``a_fair_acceptance``
and ``a_fair_since_stall`` in ``tkv_frontend``, and progress by
``a_alloc_progress``, ``a_alloc_wait_bound``, ``a_free_progress`` and
``a_free_wait_bound`` in ``tkv_issue``. The proofs check more than those
assertions in three places. The front-end harness compares every decode
status and every issue queue entry with its own decode, which simulation
leaves to the reference model, and it requires every claim count to equal the
claims of the requests that hold it, where the RTL assertions only check that
no count wraps and that the counts are empty once nothing holds a claim. The
``top_own`` harness checks that the pool is exactly the initial maximal
blocks when INIT_DONE rises and that no block is ever inserted or marked
over a reserved page, which simulation leaves to the reference model and the
free-count reads.

Note that the issue harness takes the conditions that the slot waits for
(``engine_open``, ``queue_short``, ``alloc_busy`` and ``slot_busy``) from the
unit itself, as ``a_alloc_progress`` and ``a_free_progress`` do. Its bounds
therefore hold from the unit's own view of what it waits for, and a slot
that the RTL holds back without cause (a busy or short flag that stays high)
would not fail the proof.

The front-end harness runs at 4,096 pages, MAX_ORDER 4, two streams with two
slots each and 2-bit tags. It plays the issue slot and both engines. The head
is popped and fired at any time the issue unit could, and every fired request
is answered once, at any later cycle, by the engine of its kind, with any
status and count and no pages, whose contents the ``rsp_slots`` proof covers.
The room, stocked and busy inputs are free in every cycle, and request pages
are limited to their four alignment bits and the bit at NUM_PAGES. The
induction also asserts how the harness record lines up with the ring, queue
and grant registers (``links_hold``), so it needs no assumption about state
that reset never reaches. The claim proof runs at one stream, because at two
the sum over four requests took the induction past the time-out. Its claim
logic is the same for every stream, and one stream still takes fresh, repeat
and arbiter grants. The fairness proof is bounded, because the induction
fails on turn pointer states that reset never reaches.

Fairness is checked in two forms. In ``a_fair_acceptance`` a stream whose
oldest response was left waiting while it had no free slot is exempt until it
is accepted. In ``a_fair_since_stall`` the count starts again after every
cycle in which the stream's oldest response is valid and not taken, as
``interface.rst`` states it. Both counts carry on when ``i_accept_en``
falls for a REINIT. The proof and ``test_port_reinit_behind_requests`` found
that a REINIT that dropped a granted ready had already moved the turn past
that stream, which could then be passed NUM_STREAMS times. The front end now
puts the turn pointer back when ``i_accept_en`` drops a grant (review row
U7).

The issue harness runs at MAX_ORDER 4. The issue queue is modelled as a
three-entry queue fed by the pushed request, which also drives the entry
behind the head, and a low ``i_busy_soon`` keeps ``o_busy`` low for two
cycles. The queue head holds until it is
popped and passes the front end's decode, a merge comes only in X3 of a fired
free with masks decoded from its order and depth, clears and initializer
blocks come only while the unit is idle with no head, and queue counts stay
at or below 16. The slot is clear when the initializer has finished, no map
that it reads is busy and, for an allocation, its queues hold its takes. The
bounds count the cycles that the slot waits while clear, and both are tight,
because a proof with either bound one lower fails.

Each of the four front-end and issue proofs was seen to fail on the changes
below. They are deliberate test bugs, planted in a scratch copy of the RTL or
the harness and never in the design. The four older proofs were each seen to fail on a one-line fault in a
scratch copy when they were written, and those faults are not recorded here.

==============  ==================================================  =======================
Proof           Planted change                                      Result
==============  ==================================================  =======================
frontend_order  ``push_op.slot`` set to 0                           link fails, step 4 (bmc)
frontend_order  Decode writer valid on every acceptance             fails at step 2
frontend_order  Ring offers its head slot before it is filled       fails at step 3
frontend_claim  ``free_release`` taken from X2 instead of X3        fails at step 6 (bmc)
frontend_order  Arbiter grant not stopped by ``i_accept_en``        fails at step 2
frontend_fair   ``turn_above_nxt`` held at ``turn_above_r``         both forms fail, step 7
issue           ``free_valid_r`` made sticky                        fails at step 6
issue           Waiting free's early read needs ``slot_busy``       fails at step 5
issue           Either bound in the harness one lower               fails
==============  ==================================================  =======================

Where a planted change only broke the induction step, the same copy was run
as a bounded proof to get a trace from reset, marked bmc above.

The times below were recorded with the commit that added these four proofs
(068c446), from one run of ``make formal`` on a machine shared with layout
runs, when the target held eight proofs. All eight took 6 min 5 s in that
run. The RTL and the harnesses have changed since, and the times have not
been taken again.

==============  ==========
Proof           Time
==============  ==========
frontend_order  14 s
frontend_claim  33 s
frontend_fair   38 s
issue           7 s
==============  ==========

The ownership proof (``top_own``) runs the whole ``tkv_top`` at 4,096
pages, MAX_ORDER 4 and one stream, with the ranges (5, 2) and (24, 4072), so
the pool is five blocks and initialization takes 64 + 2 * 7 + 17 = 95
cycles. Yosys simulates the first 66 cycles from unknown registers, which
covers the RAM clear, and the BMC starts from the state they leave with
every unknown bit free. The harness follows one tracked page through the
micro-ops at the map and table ports and checks the rules of the table
above from cycle 8 until 22 cycles after INIT_DONE rises, which covers the
longest response bound of the one request it allows. The request may come
at any time up to INIT_DONE, and its page keeps only bits 5 to 0, 12 and
31. A split tail with its low bit cleared, planted in a scratch copy, fails
at step 27.

The traffic proof (``top_own_traffic``) starts where ``top_own`` ends, with
the same parameters. No request is presented before INIT_DONE, so Yosys
simulates the first 95 cycles, RAM clear and pool build included, and the
BMC starts in the cycle before INIT_DONE rises, with every bit that the
simulation left unknown free. The harness fails unless INIT_DONE first
rises in cycle 96 with the engine idle. In that cycle the shadow of the
tracked page is set to the initial pool, which is what ``top_own`` asserts
for every page at the rise of INIT_DONE. Two requests follow, an allocation
or a batch of one or two blocks and then a free, each first presented in
one of the three cycles from INIT_DONE, so the free can be accepted while
the allocation is still in flight. The rules are checked for 25 cycles. In
the last of them the harness asserts that the engine is idle and the port
has been quiet for four cycles, so no micro-op of either request falls
after the window. For
example, an order-1 allocation takes pages 0 and 1 from the order-2 block
at 0 and leaves pages 2 and 3 free at order 1. A free of page 0 at order 1
then passes its check, clears the table bit, removes the buddy at 2 and
inserts page 0 at order 2, where it stops because pages 5 and 6 are
reserved.

The traffic proof replaces the leaf and table macros by a model that stores
word 0 only, which holds the whole pool at every order. The harness
asserts that no macro reads or writes another word once the proof has
started, so the model behaves exactly like the macro there. Request pages
keep bits 4 to 0, which reach every pool page and the reserved pages 5, 6
and 24 to 31. Orders stay below MAX_ORDER, because the front end rejects
the others at acceptance, as ``frontend_order`` proves. A buddy remove
aimed at the freed block itself, planted in a scratch copy of
``tkv_coalesce``, fails at step 8. Its trace is a batch of two order-2
blocks (pages 0 and 8, with 12 left free at order 2) and a free of page 8
at order 2, accepted while the batch is in flight, that merges with 12.
``make formal-top_own_traffic`` took 3 min 35 s on a machine shared with
layout runs. The engine is abc bmc3, because smtbmc with bitwuzla on the
same harness reached only step 22 of 26 in ten minutes.

Both proofs together still cover much less than traffic. At most two free
blocks lie in any order, so everything stays in the queues, and the
bitmaps, walker, pending buffers and refill registers never hold a block.
The traffic proof leaves out a free above page 31, batches of more than two
blocks, a request before INIT_DONE, REINIT and APB writes. With one stream
the port accepts at most every other cycle, and with two requests the
hazards of a third operation behind a free are not reached. A version with
requests presented in the first four cycles and 27 checked cycles reached
the ten-minute limit after step 24 of 28. Three requests of any kind within
eight cycles took 61 seconds for step 10 of 41, nearly three times as long
as step 9, and were stopped there. Ownership under traffic is checked by
``a_free_blocks_apart``, ``a_free_not_live``, ``a_owned_on_release``,
``a_blocks_land_apart``, ``a_held_blocks_free`` and ``a_refill_block_free``
in ``tkv_top`` in every simulation.

Mutants
-------

``make mutants`` runs ``dv/mutants/run.py`` over ``dv/mutants/mutants.tsv``.
The table holds thirty one-line faults that are deliberate test bugs, each
with its file, line, old text, new text and the test that catches it. The
lines were drawn once with ``shuf``, half from control logic, as the table's
header records. Rows were later moved, with their text unchanged, to the
lines where the turn fix of review row U7 and the rework for placed timing
shifted them, and the five rows whose lines that rework rewrote were drawn
again with ``shuf`` on the reworked RTL. The
runner copies ``rtl/`` and ``dv/`` for every fault,
applies it to the copy, checks that the copy still elaborates, and runs the
named test there. A fault counts as killed only when the cocotb summary
shows a failed test, or when the log shows a failed test or an RTL assertion
that stopped the simulation before the summary was printed. The testbench's
cycle watchdog is such a failure. A build error, a crash that shows neither,
or a run past the wall-clock limit of 1,500 s is no kill and fails the
target, as does a test that fails on the unmodified copy, a line that no
longer holds its old text, or more than two waived faults.

The translation unit has a table of its own, ``dv/mutants/xlate_mutants.tsv``,
with sixteen faults drawn the same way from its own files, eight in control
logic and eight in data. ``candidates.py`` lists the allocator's files and the
translation unit's apart, so lines added to one block never move the draw of
the other. Each row names one top-level test on ``xl_small`` or ``xl_mid``,
and the runner elaborates and simulates ``tkv_xlate_top`` from
``rtl/tkv_xlate_sim.f`` for it. Every row is killed
(``dv/mutants/run.py --only x01 ... x16`` with two jobs, 434 s), seven by a
check of the test and nine by an RTL assertion that stopped the simulation,
none by the watchdog. Three of the assertion kills (x07, x09 and x14) come
from ``a_one_way_per_key`` alone, so we do not know whether the scoreboard
would see the old page that a second valid way of one key can return. With
the fill bypass of ``tkv_xlate_ways`` removed (x09),
``test_xlate_x2_fill_meets_lookup`` still passes on ``xl_small``. Both
tables together ran in ``make mutants`` inside ``.ci/run`` on 122f423, with
45 rows killed and the one waived row of the allocator's table.

Parameter sweep
---------------

``make -C dv sweep`` builds the 27 corners of 2^12, 2^16 and 2^20 pages,
MAX_ORDER 4, 7 and 10 and 1, 5 and 8 streams, with the default RSP_SLOTS, and
``make -C dv sweep-targets`` prints their figures. A build whose pool starts
with more than 8,192 top-order blocks runs only the tests that never drain
the pool, and the 2^20-page builds with MAX_ORDER 4 run ``test_random_mixed``
alone, because every reset builds 131,072 blocks and takes
129 + 2 * 131,072 + 17 = 262,290 cycles. The sweep runs outside CI
(``make -C dv -k -j3 sweep COMPILE_JOBS=1``). On the RTL of e31c227 every
corner passed, in about 2 hours 12 minutes on three jobs of a machine shared
with two layouts. A 2^20-page corner takes 19 to 41 minutes of that.

Synthesis and layout
--------------------

``make synth-pnr`` and ``make synth-default`` run the stock OpenROAD flow's
synthesis on ASAP7 and time the netlist at the slow corner with the 1,876 ps
clock and a quarter of the period on every port. Before placement no net
carries a buffer, so the full-size figure is taken after the flow's resizer
step instead (``make synth-resized-default``, which runs up to
``3_4_place_resized`` with the floorplan and placement settings of the
Makefile and times the placed netlist with the same SDC).

``make pnr`` places and routes the design unit by unit at 2^14 pages, from
one ``syn/config.mk`` and one ``syn/constraints.sdc``, because the whole
2^14-page build is about five times the 40,000 cells that the flow takes in
one run. The whole build is synthesized and timed but not placed. Every
unit's ports get the quarter period of input or output delay, so each half
of a path that crosses two units is timed against three quarters of the
period, and units that meet their targets do not close such a path by
themselves. A unit meets its targets when every net is routed, the router
reports no DRC violation, and neither setup nor hold slack is negative at the
WC or BC corner. ``make pnr-table`` prints one row a unit from the flow's
reports and fails on a missing report or figure or on figures older than the
unit's netlist.

=========================  ==================================================
Target                     Contents
=========================  ==================================================
``pnr-tkv_free_map_0``     Free map of order 0 with its two register files
``pnr-tkv_free_map_9``     Free map of the top order, in flops
``pnr-tkv_issue``          Issue unit with its two planners
``pnr-tkv_split_engine``   Split engine
``pnr-tkv_coalesce``       Coalescing engine
``pnr-tkv_order_table``    Order table with its mark buffer and macros
``pnr-tkv_frontend``       Front end with the response slots of all streams
``pnr-tkv_init``           Initializer
``pnr-tkv_regs``           Register block with its watermark and error log
=========================  ==================================================

``make gls`` synthesizes the small build with the flow's synth step and runs
``test_alloc_every_order`` on the netlist in Icarus, with the ASAP7 cell
models and the macro models of ``rtl/models``. Every flop and macro word
starts from X, and the environment checks that ``o_req_ready``,
``o_rsp_valid``, ``o_irq``, ``o_pready`` and ``o_pslverr`` are known in every
reset cycle after the first and in the first cycle out of reset.

Translation unit
----------------

The translation unit's tests are written from ``xlate_interface.rst`` alone.
The reference model keeps the set of legal answers of every lookup, the
AXI4 subordinate checks every AR and R cycle and injects the faults of the
interface, and each figure is judged in the test that measures it. The
random tests run on fixed seeds in ``make test``. ``make -C dv soak-xlate
BUILD=<build> SEEDS=first:count`` runs them on other seeds outside CI, each
run in a folder of its own with its seed in every failure message, and
``LENGTH=n`` makes every run n times longer. A run also fails when its
traffic misses what the test is for (unissued misses, merges, invalidations
racing reads, error beats of every kind, lookups discarded by reset).

Thirty seeds of each random test on ``xl_small`` and ``xl_mid`` and fifteen
on ``xl_default``, and two seeds five times longer on each, found one fault
of the testbench's subordinate (a stray beat on an ID whose AR was in the
same cycle), fixed, and four runs in which a pair was read a second time
after a SEQ of another sequence wrapped its generation. That read is
allowed, because a wrap does what ALL does, and the interface and the model
now say so (review row X13). Three runs with other seeds did not reach every
kind of error beat, so their traffic check failed. The fixed seeds do reach
every kind.
