Tilefish-KVPA microarchitecture
===============================

Tilefish-KVPA keeps one free map per order and one allocated bitmap per order,
and runs every accepted request through a short in-order engine pipeline. The
front end accepts at most one request per cycle, the issue unit fires at most
one operation per cycle, and after it fires an operation moves through the
engine with a fixed timing and never stalls. Every micro-op therefore reaches a
free map or the order table in acceptance order, and the issue unit is the
only place that decides to wait.

The externally visible behaviour is specified in ``interface.rst``. This page
describes how the units split the work and what each unit promises to its
neighbours.

Block diagram
-------------

::

   i_req[s] --> front end --> issue queue --> issue unit --+--> split engine ------+
   o_rsp[s] <-- (arbiter,                     (counts,     +--> coalescing engine -+
                 slots)  <--------- slot writes ---------------------------------+
                                              plan, waits)                        |
                                                                   micro-ops      |
                          +-------------------------------------------------------+
                          v
          free map [0 .. MAX_ORDER-1]          order table
          (queue, bitmap, summaries,           (allocated bitmaps,
           refill walker)                       mark buffer)
                          ^                         ^
                          +----- initializer -------+
   APB4 <--> register block <-- counts, errors
   o_irq <--+

Engine pipeline
---------------

The stages are named after the cycle in which an operation occupies them.
An allocation is planned in PL, while it is the head of the issue queue, and
moves into the issue unit's one-entry issue slot at the end of that cycle.
It fires from the slot in IS with the plan registered in PL, so no plan
arithmetic sits in front of the fire decision. A free needs no plan. It
moves into the slot in the same way, presents its early read in that cycle
(IS-1) and fires from the slot in IS, so frees still fire back to back.

========  ==============================  ========================================
Stage     Allocation and batch            Free
========  ==============================  ========================================
PL        Head of the issue queue, plan   --
          from the counts that every
          older operation leaves, moved
          into the issue slot
IS        In the slot. Fires when its     In the slot, one cycle after its early
          registered plan is current and  read. Fires unless a map it touches is
          no wait rule holds it, and is   busy, and is read early again when
          planned again otherwise         nothing holds its next fire
X1        Queue pops and split tails in   Order-table check, buddy probes at every
          every map of the plan, count    order from the free's order to
          change                          MAX_ORDER-2
X2        Pages assembled, marks handed   Check status and probe results return,
          to the order table, response    probe results patched with the older
          written to the slot             free's X3 updates, merge depth computed
X3        --                              Buddy removes and merged insert, count
                                          change, response written to the slot
========  ==============================  ========================================

An allocation accepted in cycle ``a`` is planned in ``a+1``, fires in
``a+2`` at the earliest and its response is valid at the port in ``a+5``. A
free accepted in ``a`` into an empty issue queue presents its early read
(``i_ahead``, see the storage) in ``a+1``, fires in ``a+2`` and is answered
in ``a+6``. A free that is already behind another operation has its early
read in the cycle before its fire and loses nothing. An
allocation right behind a free at or below the orders it reads is planned
again while the free is in X3 and fires one cycle later, four cycles after
the free. It is answered two cycles later than in an idle engine, as before
the plan stage, because the idle allocation pays the PL cycle as well.

Ordering rules
~~~~~~~~~~~~~~

A free map can see in one cycle at most one X1 micro-op (a pop with its
optional tail insert, or one probe) and one X3 update. The X3 update is older
and is applied first. A probe presented in cycle ``c`` answers in ``c+1``
whether the block is free after every micro-op presented up to and including
cycle ``c``. The issue unit guarantees the following, so the maps and the order
table need no global knowledge. Every rule is evaluated in IS, on the plan
registered in the slot.

1. An allocation fires only when no free in X1, X2 or X3 has an order at or
   below ``read_top``, the highest order that the registered plan reads.
   While the free is in X1 or X2 its merge depth is unknown. In X3 the depth
   is known, but the registered plan was made one cycle earlier without it,
   so the allocation is planned again in that cycle, with the free's count
   change and capacity increase folded in, and fires in the next one, unless
   its plan is proof against the merge (see the issue unit). The
   free's updates reach the maps in its X3, two cycles before the
   allocation's pops. A free above ``read_top`` holds nothing, because its
   merge changes no count that the plan reads and only raises capacities.
2. Frees fire back to back. A free in X2 whose probes were presented one
   cycle after an older free's probes can miss only that free's X3 updates,
   which reach the maps in the younger free's X2. The coalescing engine
   applies them to its probe answers: a buddy that the older free inserts
   counts as free, and one that it removes as not free. A free two or more
   cycles behind presents its probes in or after the older free's X3 and
   needs no patch. This holds only while every map keeps the probe contract
   above, whatever its bank reads are staged into.
3. An allocation fires only when every map it pops from will hold enough
   queue entries in X1. The issue unit compares the registered plan's takes
   with the registered queue count, less the pops of the allocation in X1,
   plus its tail inserts, and with a buddy removed in X3 counted as gone
   from the queue.
4. A busy map holds only the operations that touch it. An allocation
   touches the maps from its order to ``read_top``, a plan that does not fit
   touches nothing, and a free touches every map from its order up. A map
   that keeps ``o_busy`` low absorbs every micro-op of the following four
   cycles. The order table never holds an operation in the engine. The
   front end holds allocations at the port while the table's ``o_busy`` is
   high, and the mark buffer keeps a reserve for every allocation that can
   still be accepted once ``o_busy`` was seen low (see the front end). A
   free adds no mark, so it is never held for the table.

Here is rule 2 at work. Pages 1 and 3 are free at order 0, pages 0 and 2 are
live at order 0 and the order-2 block at page 4 is live. Free A of page 0
merges with page 1 and stops at order 1, because its order-1 buddy (pages 2
and 3) is not free. It removes page 1 at order 0 and inserts block 0 at
order 1 in its X3. Free B of page 2 probes page 3 at order 0, block 0 at
order 1 and block 1 at order 2.

- Back to back, B probes in A's X2, so map 1 answers that block 0 is not
  free. In B's X2, A's insert of block 0 at order 1 matches B's order-1
  probe and the engine patches the answer to free. B removes page 3 and
  block 0 at order 1 and inserts block 0 at order 2, which is pages 0 to 3,
  as a free of page 0 and then of page 2 must leave.
- One cycle apart, B probes in A's X3, so the map already answers free for
  block 0 at order 1, and there is nothing to patch.

A check arriving at the order table in the same cycle as a mark is younger
than the mark, because the mark comes from the X2 stage of an older
allocation. A free's probe in X1 sees every pop and tail of an allocation that
fired one cycle earlier, because those were applied at the end of that
allocation's X1. An allocation in X1 and a free in X3 never share an order,
because the allocation fired while the free was in X2 only if the free's
order is above ``read_top``.

Allocation plan
---------------

The plan is a pure function of the request and the exact free counts.
Order ``k`` gives up its lowest blocks first, up to the count ``N``. The
remaining need ``r`` is then taken from the next nonempty order ``j`` as
``ceil(r / 2^(j-k))`` whole blocks, capped by that order's count, and so on
upward. The last source block may be partly used. Its unused tail is the
binary decomposition of the unused parts and holds at most one block per
order between ``k`` and the source order. Every one of those orders is empty
at that point, so the tail goes straight into the queues.

With ``n = src_order - k``, ``u = src_used`` parts of the last block
``B`` used and ``v = 2^n - u``, the tail has a block at order ``k+i`` for
every set bit ``i`` of ``v``, and that block starts at page
``B*2^src_order + (u + (v mod 2^i)) * 2^k``.

The response lists the order-``k`` blocks in queue order, then the parts of
every larger source block in address order, block by block. This is the
sequence that ``N`` single allocations in a row would return.

==============  =========================================================
Plan field      Meaning
==============  =========================================================
``fits``        The free capacity at order ``k`` reaches ``N``
``order``       Requested order ``k``
``count``       Requested number of blocks ``N`` (1 for a single allocation)
``take[j]``     Blocks popped from order ``j``, at most 16, 8, 4, 2 and 1
                for ``j = k, k+1, k+2, k+3`` and above
``src_order``   Highest order popped, or ``order`` when the plan does not fit
``src_used``    Order-``k`` parts used of the last block popped there
``read_top``    ``src_order`` when the plan fits, MAX_ORDER-1 otherwise
==============  =========================================================

Placed timing
-------------

Both builds meet 533 MHz before placement and miss it once placed, because
five families of paths carry one flag or one search result across the die in
the cycle in which it is used (see "Full-size timing" below). This section
gives the cut of each family: registered busy and idle flags with per-map
copies of the initializer's outputs, a reset pipeline, an early read decided
two cycles ahead of its probe, a plan refresh without the slot's allocation
valid, and a refill register between the leaf search and the queue. Every
latency and throughput bound stands.

Handshake and reset pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two of the placed failing families start at a flag that one net spreads over
the whole die in the same cycle in which it is used. The busy flags of the
maps and the order table were ORed at the top, gated the initializer's block
and went on into every map's insert (-1,310 ps). The reset input fanned out
through its buffer tree into the same logic and into the maps' ``quiet``
term (-1,074 ps, and -1,808.9 ps from ``i_rst_n`` after placement). We cut
both with registers that are placed near their loads. Nothing on the path of
an operation after its acceptance changes, so every latency and throughput
figure stays as it is. Only the initialization takes longer, by 7 cycles
after a reset and by 5 after a REINIT.

Reset pipeline
^^^^^^^^^^^^^^

``i_rst_n`` reaches one flop, ``rst_in_r`` in ``tkv_top``. Each unit that
``tkv_top`` instantiates, and each free map, gets its own copy of
``rst_in_r`` one cycle later, and its ``i_rst_n`` port is tied to that copy.
The copies are the bits of ``rst_copy``, and each is a flop of its own in
one block of the generate loop ``g_rst_copy`` (``g_rst_copy[c].rst_n_r``).
Submodules take the copy of their unit through their own ``i_rst_n`` port,
so no unit changes its ports.

=============================  ===================  ======  ==========================================
Copy                           Bit of ``rst_copy``  Count   Drives
=============================  ===================  ======  ==========================================
``rst_copy[RST_MAP+m]``        8 + ``m``            10      ``tkv_free_map`` of order ``m`` with its
                                                            queue, pending buffer, levels, walker and
                                                            RAMs
``rst_table_n``                0 (``RST_TABLE``)    1       ``tkv_order_table``, mark buffer, RAMs
``rst_front_n``                1 (``RST_FRONT``)    1       ``tkv_frontend``, response slots, FIFO,
                                                            arbiter
``rst_issue_n``                2 (``RST_ISSUE``)    1       ``tkv_issue``
``rst_split_n``                3 (``RST_SPLIT``)    1       ``tkv_split_engine``
``rst_merge_n``                4 (``RST_MERGE``)    1       ``tkv_coalesce``
``rst_init_n``                 5 (``RST_INIT``)     1       ``tkv_init``
``rst_regs_n``                 6 (``RST_REGS``)     1       ``tkv_regs``, watermark, error log
``rst_top_n``                  7 (``RST_TOP``)      1       The copies of the initializer's block and
                                                            clear below
=============================  ===================  ======  ==========================================

Every copy loads ``rst_in_r`` and nothing else, so every unit is reset at the
same edge and leaves reset at the same edge. The reset is still synchronous
and active low. Counted in rising edges, the logic is reset at every edge
from the second after the first one that samples ``i_rst_n`` low up to the
second after the last one that samples it low. One edge with ``i_rst_n`` low
is enough.

=====  ===========================  ===========================================
Edge   ``i_rst_n`` sampled          Logic
=====  ===========================  ===========================================
E      low (first)                  runs, ``rst_in_r`` falls
E+1    low or high                  runs, the unit copies fall
E+2    any                          every control register takes its reset
                                    value
F      high (first after the low    still reset while the copies are low,
       run)                         ``rst_in_r`` rises
F+1    high                         reset, the copies rise
F+2    high                         first edge out of reset. The initializer
                                    starts its clear
=====  ===========================  ===========================================

In the two cycles after edge E the block runs on, but ``tkv_top`` ANDs
every ``o_req_ready`` and ``o_rsp_valid`` with ``rst_in_r``, so from the cycle
after E the ports accept nothing and show no response, as before this change.
Without that gate a request with a decode error accepted at E or E+1 would be
answered at the port before the reset reaches the front end. What the front
end accepts or answers internally in those cycles is discarded at E+2 and is
never seen. Every operation still inside the engine at E+2 is
discarded, because its response slot, queue and stage valids are reset at
that edge. An allocation whose X1 falls on E+2 pops nothing, since the queue
counts are reset at the same edge, and a RAM write that lands at E+2 is
harmless because the initializer clears every RAM afterwards.

Reset in every unit is used only as the reset branch of an ``always_ff``
(``if (!i_rst_n)``, or ``if (!i_rst_n || i_clear)`` where a clear resets the
same state), never in an ``assign`` or ``always_comb`` and never as data on
the right of a load. Outside the assertion blocks these three places break
that rule today, and they change as follows:

================================  ==============================================
Place                             Change
================================  ==============================================
``tkv_free_map``, ``quiet``       ``!i_clear && !clearing_r``. In reset every
                                  micro-op valid and every proposal comes from
                                  reset state, so nothing needs the extra term
``tkv_free_levels``, ``rd_en``    The ``i_rst_n`` term goes. The stage valids
and ``wr_en`` of a level RAM      that drive them are reset
``tkv_ram``, macro ``rd_en`` and  The ``i_rst_n`` term goes. The callers'
``wr_en``                         enables are low after the first reset edge,
                                  and a write from the unknown state before it
                                  lands in a RAM that the initializer clears
================================  ==============================================

A grep for ``i_rst_n`` outside ``always_ff`` reset branches and assertion
blocks finds nothing once these are done.

Synthesis would merge the copies into one flop, because they load the same
net. Each copy is therefore its own ``always_ff`` with ``(* keep *)`` on the
process, in its own block of a generate loop: ``g_rst_copy`` for the reset
copies, ``g_clear_copy`` for the clear copies and ``g_map`` for the copies of
the initializer's block. A scratch run of Yosys with ``read_slang`` and the
flow's ``synth -flatten -run :fine`` and ``synth -run fine:`` (plus
``opt -full`` and ``opt_merge -share_all``) kept four separate processes
with ``(* keep *)`` as four flops, and merged four without it into one. A
single process that loads a vector of copies is merged bit by bit even with
the attribute, so every copy needs its own process. The flow maps flops one
for one after that and OpenROAD does not merge them. ``make gls`` checks the
flow's netlist (``1_2_yosys.v``) with ``syn/check_copies.py`` before it
simulates it: every copy (``g_rst_copy[c].rst_n_r``,
``g_clear_copy[c].clear_r``, ``g_map[m].init_valid_r`` and every bit of
``g_map[m].init_block_r``) must be a flop of its own, the D pin of
``rst_in_r`` must be ``i_rst_n`` and that of every reset copy ``rst_in_r``.
The small build has 65 copies.

RTL simulation starts the pipeline registers low (declaration initial values,
under ``ifndef SYNTHESIS`` only), because the concurrent assertions of every
unit are disabled by the unit's own copy, and from a random initial state
(the xinit build) they would otherwise run on random state in the two edges
before the held-low input arrives. The logic under test is unchanged by this.
The gate-level run has no initial values, so it covers the two edges from X.
There every control output is known from the third cycle after the first
edge with ``i_rst_n`` low (see the interface text), because every control
flop of the netlist sees a known reset term at edge E+2 and the ASAP7 gates
pass a 0 on an AND input through an unknown other input.

Busy and idle flags
^^^^^^^^^^^^^^^^^^^

Every unit's ``o_busy`` and ``o_idle`` is a flop output. The two flags take
different timing on purpose.

``o_busy`` keeps exactly its current value in every cycle. It is a register
loaded with the next-cycle value of today's expression, so it adds no lag.
The issue unit's fire rule leaves no cycle for a lag: a free fired in ``t``
on a map whose ``o_busy`` is low in ``t`` sends its X3 update in ``t+3``, the
last cycle of the four that the low ``o_busy`` covers.

``o_idle`` is a register loaded with today's idle expression, so it shows the
idle of the cycle before. The front end is the exception: its ``o_idle`` is
loaded with the next-cycle value, like ``o_busy``, because STATUS.IDLE reads
it and must go to 0 in the cycle after an acceptance, and ``tkv_top`` delays
it by one more register for the engine's AND. Every input of that AND then
lags by exactly one cycle, so it is the old AND delayed by one cycle, and a
handoff between two units that was covered before stays covered.

=================  ==============================  ===============================
Unit               ``o_busy``                      ``o_idle``
=================  ==============================  ===============================
``tkv_free_map``   ``busy_r`` alone. ``clearing_r``  ``idle_r``, loaded with the
                   is high in every cycle in which  current expression
                   a level or leaf RAM clears, so
                   the OR with ``leaf_busy`` and
                   ``levels_busy`` adds nothing
``tkv_order_table``  ``busy_r``, loaded with          ``idle_r``, loaded with the
                   ``clear_busy_nxt`` OR the mark   current expression
                   buffer's full condition of the
                   next cycle
``tkv_issue``      --                              ``idle_r``, loaded with
                                                   ``fire_history_r == 0 &&
                                                   !slot_valid_r``
``tkv_frontend``   --                              ``idle_r``, loaded with the
                                                   empty issue queue and no
                                                   pending slot of the next
                                                   cycle (no lag)
``tkv_bank_ram``,  ``o_busy`` and ``o_empty`` from  --
``tkv_ram``        one clearing register (the
                   grouped file folds its sweep
                   and tail bits into it)
=================  ==============================  ===============================

The mark buffer's ``full_r`` and the table's ``clear_busy_r`` merge into
the table's one ``busy_r``, which the front end and the initializer read.
Because it is the same value cycle for cycle, ``MARK_RESERVE`` stays 7.

=======================================  =========  ===========================
Consumer of ``o_busy``                   Lag        Margin
=======================================  =========  ===========================
Issue unit, free fire and early read     none       as today: an update in
(rule 4, four cycles from a low flag)               ``t+3`` of a fire in ``t``
                                                    is the last covered cycle
Front end, holds on a busy map           none       as today (a hold only keeps
                                                    a request out of the
                                                    engine)
Front end, table hold and the mark       none       ``MARK_RESERVE`` 7 as today.
buffer reserve                                      A cycle of lag would need 8
Initializer, clear settle                2 cycles   1 cycle (table below)
Initializer, block into a pending        2 cycles   1 cycle (table below)
buffer
=======================================  =========  ===========================
STATUS.IDLE comes from the front end's ``o_idle`` and reads exactly as
before. The initializer sees the engine's idle state two cycles late (the
delayed front-end copy or the unit's own lag, then ``engine_idle_r``), which
the interface's definition of ``W`` for a REINIT states.

Initializer handshake
^^^^^^^^^^^^^^^^^^^^^

``tkv_top`` registers the OR of every map's and the table's ``o_busy``
(``engine_busy_r``) and the AND of every ``o_idle`` (``engine_idle_r``) and
gives these to the initializer's ``i_busy`` and ``i_idle``. Their only load
is the initializer, so the placer puts them beside it, and the OR tree and
its wires have a cycle of their own. The testbench watches
``u_init.i_idle``, which is now the registered signal.

The initializer's block and clear go to every map through its own copy,
loaded one cycle after the initializer presents them and kept from merging
like the reset copies:

=============================  ===================================================
Copy of map ``m``              Contents
=============================  ===================================================
``clear_copy[CLEAR_MAP+m]``    ``o_clear`` of the initializer, reset 0, in
                               ``g_clear_copy``
``g_map[m].init_valid_r``      ``o_blk.valid`` with ``o_blk.order == m``, reset 0
``g_map[m].init_block_r``      The low ``log2(NUM_PAGES) - m`` bits of
                               ``o_blk.block``, zero-extended on the update port
=============================  ===================================================

The order table and the issue unit get their own clear copies
(``table_clear`` and ``issue_clear``, bits ``CLEAR_TABLE`` and
``CLEAR_ISSUE`` of ``clear_copy``, which ``CLEAR_MAP + m`` follows for the
maps). The issue unit keeps taking
``o_blk`` straight from the initializer into its own input register. A
map's update port takes the copy in place of the merge update whenever
``init_valid_r`` is set, as it takes ``o_blk`` today.

The initializer presents a held block while ``i_busy`` is low, as today, so
``o_blk.valid`` is one AND of two flops. What changes is when things arrive:

==========================================  ==========  ==========  ==========
Step                                        Today       New         Margin
==========================================  ==========  ==========  ==========
Clear pulse ``o_clear``                     ``t``       ``t``
Clear at a map or the table                 ``t``       ``t+1``
Its ``o_busy`` high                         ``t+1``     ``t+2``
Busy seen by the initializer                ``t+1``     ``t+3``
First cycle the initializer trusts busy     ``t+4``     ``t+4``     1 cycle
Block presented, ``i_busy`` low in ``s``    ``s``       ``s``
Busy state that allowed it                  ``s``       ``s-1``
Insert at the map                           ``s``       ``s+1``
Last cycle covered by that busy state       ``s+3``     ``s+2``     1 cycle
Last block presented in ``x``, insert       ``x``       ``x+1``
Its effect on the map's current idle        ``x+1``     ``x+2``
Seen by the initializer                     ``x+1``     ``x+4``
Initializer trusts idle                     ``x+5``     ``x+8``     4 cycles
==========================================  ==========  ==========  ==========

The clear settle stays 4 cycles. The drain settle grows from 4 to 7
(``DRAIN_CYCLES``), so the initializer looks at the same state of the engine
after the last insert (five cycles after it) as today, and the end of the
drain stays set by the settle count rather than by the idle flags. The idle
wait before a REINIT's clear keeps its 5 cycles in a row. An acceptance in
the access cycle ``w`` of the CTRL.REINIT write is seen in the old idle AND
from ``w+1``, so in the new one from ``w+3``, and the five cycles that the
initializer counts from ``w+1`` reach ``w+5``, a margin of two cycles.

The block into a map's pending buffer is covered by the busy state of the
cycle before its presentation: the insert lands in ``s+1`` and that state
covers ``s-1`` to ``s+2``. The initializer presents at most one block every
two cycles and nothing else reaches a map during a walk, so the buffer never
holds more than the two entries that it holds today.

Hazards
^^^^^^^

- A REINIT written while a block is in a map's copy. ``i_start`` drops the
  initializer's held block, but the one presented in the cycle before still
  lands one cycle later. Its insert makes the map not idle from two cycles
  later, the idle wait sees it and restarts, and the following clear wipes
  it. The issue unit counted it and its clear copy zeroes the count.
- A REINIT in the cycle of a clear pulse or in the walk. The clear copies
  still arrive and the maps clear. The idle wait covers the clear, because a
  clearing map or table is not idle.
- A reset in the cycle of an acceptance or of any fire. The operation runs
  for at most two more cycles and is discarded at E+2. Its response is never
  seen, even that of a decode error, which is written at acceptance, because
  the port gate closes ``o_rsp_valid`` from the cycle after E. The gate is
  ``rst_in_r && rst_front_n``, because after a reset of one edge
  ``rst_in_r`` is high again in the last cycle in which the front end still
  runs.
- A reset during the rebuild. The initializer is reset at E+2 with every
  unit and starts again with its clear at F+2. A block in a map's copy at
  E+2 is dropped, because the copy valids are reset by ``rst_top_n``.
- A clear meets a ``LEAD`` 2 read in flight. Unchanged. The read is dropped
  before it reaches the array, and the unit is quiet during the clear.
- Units leaving reset at different edges. None do, because every copy has
  the same depth. A unit copy may never be given a third register.

Budgets
^^^^^^^

The reset pipeline and the handshake copies act only around reset and
initialization, and the idle lag only on the drain before a REINIT. Every
bound counts from an acceptance, and no cycle from acceptance to response
changes. The figures stay the worst of the README, measured by ``make
test`` before this change, and must be measured again on the merged RTL:

========================================  =========  ==========================
Bound                                     Worst      Build and test
========================================  =========  ==========================
Allocation, 20 cycles                     14         mid and chain
Batch, 20 cycles                          17         mid
Batch behind a batch, 20 cycles           16         default
Free, ``2*MAX_ORDER+8``                   16 of 16   chain
                                                     (``test_batch_not_starved``)
Delay of an allocation by a free, 4       3          small, mid, chain
Cycles per accepted request, at most 2    1.902      chain (the one-stream small
                                                     build stays a listed miss)
Alternating allocate and free, 0.5        0.592      default and chain
========================================  =========  ==========================

The chain build's free bound is untouched by this section, which adds no
cycle to a free's path. Whatever the other sections add there must be won
back on that path.

Requirements on other units
^^^^^^^^^^^^^^^^^^^^^^^^^^^

- ``tkv_free_map`` drives ``o_busy`` from ``busy_r`` alone and ``o_idle``
  from a register loaded with its current idle expression. ``quiet`` loses
  its ``i_rst_n`` term, and so do the level RAM enables in
  ``tkv_free_levels``. No port changes.
- ``tkv_issue`` drives ``o_idle`` from a register loaded with its current
  idle expression. Its ``i_clear`` and ``i_rst_n`` now come from registers
  of the top, one cycle later than the initializer's ``o_clear``. No port
  changes.
- Every unit keeps ``i_rst_n`` in ``always_ff`` reset branches only.
- ``tkv_pkg`` gains nothing.

Interface text
^^^^^^^^^^^^^^

The section "Reset and initialization" of ``interface.rst`` states the
registered reset, the port gate and the new times: ``INIT_BUSY`` falls
``C + 2 * (B + J) + 17`` cycles after the first cycle with ``i_rst_n`` high
(4,242 at 2^20 pages with no reserved range, 259 on the mid build), and a
REINIT takes ``W + C + 2 * (B + J) + 20`` cycles (4,245 on an idle 2^20-page
block). The 17 are the 10 of before, two reset cycles, one for the clear
copy, one for the busy register and three more of drain settle, and the 20
are the 15 of before and the same five. The top-level testbench checks both
exactly (``INIT_RESET_CYCLES`` and ``INIT_REINIT_CYCLES``), with resets of
one, two and three cycles.

Early read two cycles ahead
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The early read (``o_ahead``) was worked out in IS-1 from the head of the
issue queue, the fire decision of the slot and the busy flags, and went
straight from there into the mark buffer's drain select and into every map's
walker and pending buffer proposals. After placement that is the early read
family of the study (-928 ps). We now decide the early read one cycle
earlier, in IS-2, register it in the issue unit, and give every map and the
order table its own registered copy in IS-1. The maps and the table see the
read in the same cycle as before, two cycles ahead of its probe and check, so
their ``LEAD`` 2 reads, their port rules and their hazards keep their timing.
What changes is that the decision leads the probe by three cycles, so the
issue unit must tell one cycle earlier which free will fire two cycles later.

A free still fires only in the cycle right after its read reached the maps
(``slot_ahead_r``), and the fire itself still checks the registered busy
flags. A read whose free does not fire costs the leaf port cycle in which it
is presented and nothing else (see the map rule below).

Which free is read
^^^^^^^^^^^^^^^^^^

In every cycle ``t`` the issue unit knows exactly what the slot will hold in
``t+1``: the head if it moves in (``load``), the slot's own operation if it
stays, or nothing. It then guesses whether that operation fires in ``t+1``,
and picks the free that will fire in ``t+2``:

- If the slot's next operation is a free that will not fire in ``t+1``, the
  read is for that free (target ``SLOT``). This is the free that waits in the
  slot, and it is read only when its maps are calm (below) and no walker
  bubble holds it.
- If the slot will be empty in ``t+1`` or its operation is guessed to fire
  there, the read is for the operation that will be the head of the issue
  queue in ``t+1`` (target ``HEAD``), if that is a free whose maps are calm
  and no bubble holds it.
- Otherwise nothing is read. In particular a free behind an allocation that
  is guessed to wait is never read, so the walker and the pending buffer that
  the allocation waits for keep the leaf port, as before.

The head of ``t+1`` comes from one of three places, none of which is a
decision of ``t+1``:

=====================================  =========================================
Case in ``t``                          Head in ``t+1``
=====================================  =========================================
``load``, two or more entries queued   The entry behind the head
                                       (``i_op_next``)
``load``, one entry queued             The request accepted in ``t``
                                       (``i_push_op``), if it is a FREE
No ``load``, the queue holds entries   The head (``i_op``)
No ``load``, the queue is empty        The request accepted in ``t``
=====================================  =========================================

The accepted request is the one that the front end pushes at the end of
``t``. Taking it lets a free that meets an empty issue queue be read in the
cycle after its acceptance, as today, instead of one cycle later.

Calm maps
"""""""""

A map is calm in ``t`` when its ``o_busy`` is low, or when its new
registered output ``o_busy_soon`` is low, which promises that ``o_busy`` is
low in ``t+1`` and ``t+2``. The first term is a guess that a map that is not
busy stays so for two more cycles. The second is a promise, and it ends a
wait for a busy map without a lost cycle: in a drain with no probes the map
knows in ``t-1`` that its pending buffer will have dropped to three entries
by ``t``, so the read goes out in ``t+1`` and the free fires in ``t+2``, the
cycle after ``o_busy`` falls, as today.

Guessing the slot's fire
""""""""""""""""""""""""

For a free the guess is the fire rule one cycle early: the read of ``t`` is
for it and every map from its order up is calm.

For an allocation the guess takes each term of ``alloc_go`` in ``t+1`` from
what the registers of ``t`` show. An allocation that stays in the slot knows
its registered plan, so the guess is nearly exact. One that moves in during
``t`` has no plan yet (it comes out of the lookahead planner at the end of
``t``), so the guess uses only its order and is optimistic where the plan
would be needed.

=================  ================================  ===============================
Term in ``t+1``    Allocation that stays             Allocation moving in
=================  ================================  ===============================
Rule 1, free in    A free in X1 of ``t`` at or       A free fired in ``t`` or in X1
X1 to X3           below ``plan_r.read_top``, or     or X2 of ``t``, at or below the
                   one in X2 of ``t`` there without  allocation's order. The one in
                   ``slot_proof_r``                  X2 holds only without the proof
                                                     bit that moves in with it
``slot_stale_r``   Low, as it is after a refresh     Taken as low
Rule 3, queue      ``take`` against                  Taken as met
room               ``i_queue_count + i_refill -
                   removed`` less the pops of the
                   allocation in X1, with one more
                   needed
                   at every order that the free in
                   X2 of ``t`` probes
Rule 4, busy map   Every map of ``slot_mask_r``      The map of its own order calm
                   calm
=================  ================================  ===============================

``i_refill`` is each map's new registered ``o_refill``, the refill register
that is appended to the queue in that cycle, so the queue count of ``t+1`` is
at least ``i_queue_count + i_refill`` less the buddy removed in ``t``.

A wrong guess either way is safe, because the fire decides on its own. A
guess that an operation waits when it fires costs the free behind it one
cycle, and a guess that it fires when it waits presents one read that nobody
follows.

Reads that nobody follows
"""""""""""""""""""""""""

A read with no probe after it must not starve the walker or the pending
buffer, so we bound them. While an allocation waits in the slot, only three
things make the guess of "fires" wrong: the first cycle after it moved in, a
merge of an older free that changes its registered plan, and an eviction of
an older free that raises a busy flag. At most three frees are older than it
and in X1 to X3 when it moves in, and no free fires while it waits. So an
allocation costs at most seven such reads, and since all of them come within
four cycles of its moving in, at most four, none while it waits for a refill
or a drain. ``a_wasted_reads_early`` checks the four cycles and
``a_wasted_reads_bound`` the seven in every simulation. Neither is in the
proof, because its induction did not close. A free that waits for a
busy map is read again only when the maps are calm, and a read of a free
that then does not fire needs a busy flag to rise in that cycle, which takes
an eviction of an older free. The front end's port hold is therefore not
lengthened by this, because the refill window that it counts starts after
the older operations have left.

The map rule that makes such reads cheap
""""""""""""""""""""""""""""""""""""""""

Today a map proposes a take or a read-modify-write in ``p`` only without an
early read in ``p`` (the port) and without one in ``p-2``, which stands for
a probe in ``p``. We replace the second term with the probe of ``p`` itself
(``i_probe_valid``, which comes from the coalescing engine's X1 registers).
The rule in the nominal cycle is unchanged: no probe in ``c`` or ``c-2`` and
no update in ``c`` below the top order, which the confirm already checks
with ``i_probe_valid`` and ``cache_valid_r``. A read that nobody follows then
blocks only its own port cycle. This also wins back a cycle at the start of
every wait for a busy map, because the read of the free that was stopped by
the busy flag no longer blocks the proposal two cycles later.

Walker bubbles
""""""""""""""

The bubble now counts reads instead of fires, because a read takes the port
and blocks takes whether its free fires or not. ``starve_r`` counts the
registered reads of frees that probe a hungry map. When a decision presents
the fifth such read, ``bubble_r`` is set to 3 and the next three decisions
hold every free that probes a hungry map.

=====  =============================  ================  =====================
Cycle  Decision                       Read at the maps  Fire
=====  =============================  ================  =====================
d-4    1st starving read              --                --
d      5th, ``bubble_r`` set to 3     4th               3rd
d+1    held                           5th               4th
d+2    held                           --                5th
d+3    held                           --                --
d+4    allowed again                  --                --
d+5    --                             next read         --
d+6    --                             --                next fire
=====  =============================  ================  =====================

A take proposed in ``d+4`` sees no read in ``d+4`` and no probe there (the
fifth fire of ``d+2`` probes in ``d+3``), and in its nominal cycle ``d+6``
no probe and no update, so it is confirmed. A bubble holds a free for at
most three decisions, and a map that a held allocation waits for gets a take
cycle in every eight. If the fifth read was the slot free's own and a busy
flag that rose in that cycle stopped its fire, the bubble then holds its
read again, so that free fires four cycles after its maps are clear, one
more than before.

Registers and ports
^^^^^^^^^^^^^^^^^^^

=======================  =======================================================
Register                 Contents
=======================  =======================================================
``ahead_r``              The read presented in this cycle: valid, page, order
``ahead_slot_r``         Its target. 1 for the slot's free, 0 for the head
``ahead_map_r[m]``       Copy for map ``m``: valid only when the order is at
                         or below ``m`` and ``m`` is below the top order, and
                         the page bits from ``m`` up (the order field of the
                         port reads ``m``). Own process with ``(* keep *)``.
                         The top order's copy is a constant 0
``ahead_table_r``        Copy for the order table: valid, page and order. Own
                         process with ``(* keep *)``
``slot_ahead_r``         The slot's free was read in the cycle before. Loaded
                         with ``ahead_r.valid`` and a target that names the
                         operation in the slot in the next cycle
``starve_r``             Reads of frees that probe a hungry map
``bubble_r``             Decisions left that hold such frees
=======================  =======================================================

Every copy loads the same decision, so synthesis would merge them. Each copy
is its own ``always_ff`` process carrying ``(* keep *)``, as for the reset
and handshake copies, which Yosys with ``read_slang`` keeps as separate
flops. A scratch run of ``synth -flatten`` with four such processes on one D
gave four flops and without the attribute one. The map copies hold only the
page bits of their own blocks, so most of them are narrow.

Ports of ``tkv_issue`` that change:

=====================  ===================================================
Port                   Meaning
=====================  ===================================================
``o_ahead_map[m]``     Registered. The early read for map ``m``, valid in
                       IS-1 of a free whose order is at or below ``m``,
                       for ``m`` below the top order
``o_ahead_table``      Registered. The early read for the order table, in
                       IS-1 of every free
``i_op_next_valid``,   The entry behind the head of the issue queue
``i_op_next``
``i_push_free``,       The request that the front end accepts in this cycle
``i_push_op``          and pushes into the issue queue at its end, when it
                       is a FREE
``i_busy_soon[m]``     ``o_busy_soon`` of map ``m``
``i_refill[m]``        ``o_refill`` of map ``m``
=====================  ===================================================

``o_ahead`` goes away. The meaning of the early read at a map and at the
table is unchanged: an ``i_ahead`` in ``c-2`` of the page and order of every
probe and check in ``c``, and possibly without a probe after it.

Requirements on other units
^^^^^^^^^^^^^^^^^^^^^^^^^^^

- ``tkv_top`` connects ``o_ahead_map[m]`` to ``i_ahead`` of map ``m`` and
  ``o_ahead_table`` to the order table, and each map's ``o_busy_soon`` and
  ``o_refill`` to the issue unit. ``a_ahead_in_pool`` checks every copy.
- ``tkv_frontend`` gives ``o_op_next_valid`` and ``o_op_next``, the second
  entry of the issue queue (``tkv_fifo`` gets a second read of
  ``mem_r[ptr_next(rd_ptr_r)]``, valid when the count is two or more), and
  ``o_push_free`` and ``o_push_op``: ``push`` with ``push_op.op`` equal to
  ``OP_FREE``, and ``push_op``, the same values that the FIFO is written
  with. This is a path from the request ports into the issue unit's early
  read registers, as long as the one into the FIFO plus a 3-to-1 select and
  a few gates.
- ``tkv_free_map`` proposes a take or a read-modify-write in ``p`` only
  without an early read in ``p`` and without a probe in ``p``
  (``i_probe_valid``), in place of the early read of ``p-2``. The order
  compare on ``i_ahead`` becomes redundant with the qualified copy and may
  stay.
- ``tkv_free_map`` drives ``o_refill`` from ``refill_valid_r``: high in a
  cycle in which the refill register is appended to the queue, and also in a
  clear cycle in which the append is suppressed.
- ``tkv_free_map`` drives ``o_busy_soon`` from a register, low in ``t``
  only if ``o_busy`` is low in ``t+1`` and ``t+2``. In ``t-1`` it is loaded
  high while a clear runs in ``t``, and otherwise with a compare against the
  threshold of ``o_busy`` of an estimate of the entries after ``t+1``. The
  estimate is the entries after the changes of ``t-1``, plus one if an update
  can arrive in ``t`` (a probe in ``t-2``), plus one if one can arrive in
  ``t+1`` (a probe in ``t-1``), less one if a read-modify-write in flight
  with nominal cycle ``t`` is sure to start. That is an entry proposed two
  cycles before and not cancelled since, because the proposal rule already
  leaves no early read and no probe in its cycle. The compare sits in
  ``tkv_free_pending``. At the top order, which is never probed, both update terms
  count one, which costs nothing because a run of merges to the top drains
  one entry per cycle and keeps ``o_busy`` low there. Below the top order it
  must equal the next cycle's ``o_busy`` in a cycle whose two previous cycles
  had no probe of the map and whose cycle two before had no early read,
  and in which no clear runs, because the chain build's free bound relies on
  it. The promise holds because every update below the top order follows a
  probe two cycles before. The initializer's inserts do not, but they never
  fill the pending buffer past two entries. At the end of a clear the flag
  stays high one cycle longer than ``o_busy``. It resets to 1.
- The order table needs no change. Its drain proposal is blocked only by the
  early read and the check of the same cycle, which is already the exact
  rule. ``tkv_bank_ram``, ``tkv_refill_walker`` and ``tkv_mark_buffer`` see
  their inputs in the same cycles as before and do not change either.

Cycle by cycle
^^^^^^^^^^^^^^

A free accepted in ``a`` into an empty issue queue and an empty or firing
slot:

=====  =================================  ================================
Cycle  Issue unit                         Maps and table
=====  =================================  ================================
a      Accepted. Decision from            --
       ``i_push_op``, target head
a+1    Head, moves into the slot          Early read (IS-1)
a+2    Fires (IS)                         --
a+3    X1                                 Probes and check (nominal)
a+6    Response valid                     --
=====  =================================  ================================

That is ``a+6`` as today. Back-to-back frees F1, F2 and F3, with F2 and F3
queued behind F1 while F1 moves into the slot in cycle 0:

=====  ==========  ===========  ================  =====================
Cycle  Slot        Fires        Read at the maps  Decision, for
=====  ==========  ===========  ================  =====================
-1     --          --           --                F1 (head)
0      F1 moves    --           F1                F2 (entry behind)
       in
1      F2 moves    F1           F2                F3 (entry behind)
       in
2      F3 moves    F2           F3                next
       in
3      --          F3           --                --
=====  ==========  ===========  ================  =====================

They fire back to back, as today. The decision of cycle 0 guesses that F1
fires in cycle 1, which it does unless a map turns busy.

A free that waits in the slot for a busy map. This is the worst free of the
chain build, ``test_batch_not_starved``: order-0 frees from every stream
arrive one per cycle and are answered 7 cycles after acceptance, until the
order-0 queue is full and their evictions fill the pending buffer. In a run
of today's RTL the free accepted in cycle 9807 (cycle 0 below) was answered
in 9823, 16 cycles, the bound. F6 and F8 are the frees just ahead and behind.

=====  ====================================  ====================================
Cycle  Today                                 With the early read in IS-2
=====  ====================================  ====================================
1      --                                    Decision: F7 (entry behind F6)
2      F6 fires, F7 moves in, read F7        Same, read F7. Decision: F8, as
                                             map 0 is not busy
3      Map 0 busy, F7 held, F6 probes        Same, and F8 is read with nobody
                                             after it
4      Proposal blocked by the read of 2     First drain proposal
5      First drain proposal                  --
6      --                                    First drain starts
7      First drain starts                    --
9      --                                    ``o_busy_soon`` low. Decision: F7
                                             (slot)
10     --                                    ``o_busy`` low, read F7
11     ``o_busy`` low, read F7               F7 fires
12     F7 fires                              --
15     --                                    F7 answered, 15 cycles
16     F7 answered, 16 cycles                --
=====  ====================================  ====================================

The evictions arrive in the same cycles in both columns. The drain starts one
cycle earlier because the read of F7 in cycle 2 no longer stands for a probe
in cycle 4, and ``o_busy_soon`` removes the cycle that the earlier decision
would otherwise add at the end. We expect 15 of 16 at this point, and the
test measures it.

Allocation and free alternating at one order, with plenty of order-0 blocks.
Every allocation waits while the free ahead of it is in X1 and X2 and fires
in its X3 on the proof bit.

=====  ==========  ====  ====  ====  =====  =======  ===============================
Cycle  Slot        X1    X2    X3    Fires  Read     Decision
=====  ==========  ====  ====  ====  =====  =======  ===============================
0      A1, F1      --    --    --    A1     F1       F1 fires in 1, A2 behind it is
       moves in                                      not a free: nothing
1      F1, A2      A1    --    --    F1     --       A2 moves in behind F1, which
       moves in                                      is at its order: held in 2
2      A2 waits    F1    A1    --    --     --       F1 in X2 in 3: held
3      A2 waits    --    F1    --    --     --       F1 in X3 in 4 with the proof
                                                     bit, room met: A2 fires, so
                                                     read F2 (head)
4      A2, F2      --    --    F1    A2     F2       F2 fires in 5, A3 is not a
       moves in                                      free: nothing
5      F2, A3      A2    --    --    F2     --       As in cycle 1
       moves in
=====  ==========  ====  ====  ====  =====  =======  ===============================

A3 fires in 8, so a pair still takes four cycles. The read of F2 in cycle 4
was decided in cycle 3 from A2's registered plan, ``slot_proof_r`` and the
queue room, so the free behind an allocation that fires loses nothing.

An early read meeting a walker take and a pending write on one word ``w`` of
map ``m``. A take of ``w`` is proposed in ``p-1``, free F reads ``w`` in
``p`` and fires in ``p+1``, and in ``p`` an older free's X3 insert evicts a
block of ``w`` into the pending buffer (entry ``e``).

=====  =========================================================================
Cycle  Map ``m``
=====  =========================================================================
p-1    Take of ``w`` proposed (pending buffer empty, no read, no probe in
       ``p-1``)
p      F's early read has the port. ``e`` enters the pending buffer
p+1    The take's nominal cycle. The pending buffer is not empty, so the take
       is dropped and the walker starts again from the top, as today. ``e`` is
       proposed (no read and no probe in ``p+1``)
p+2    F's probe reads ``w`` as it is after the writes of ``p+2`` and finds
       ``e`` in the pending buffer
p+3    ``e``'s nominal cycle. No probe in ``p+3`` or ``p+1`` and no update, so
       it starts
p+4    ``e`` is written. F's update of ``w`` arrives, and the word that the map
       kept from F's probe is corrected by ``e``'s write
p+5    F's update is written from the kept word
=====  =========================================================================

Nothing here depends on when the read was decided. If F is stopped in
``p+1``, no probe comes in ``p+2``, and a proposal in ``p+2`` is no longer
blocked by the read of ``p``, which the old rule would have done.

Hazards
^^^^^^^

Guess and fire disagree
  The fire reads only its own registers, so a wrong guess never fires a free
  without its read or fires one twice. A free whose read went to the maps
  but which does not fire is read again under the target ``SLOT``, as today.
Head of ``t+1`` taken from the accepted request
  The front end gives exactly what it pushes, and a request with a decode
  error is never pushed. ``a_head_read_matches`` checks that a read for the
  head names the page and order of ``i_op`` in the cycle it is presented.
Reset and clear
  ``ahead_r``, its copies, ``slot_ahead_r``, ``starve_r`` and ``bubble_r``
  are control state and take the issue unit's reset and clear. The engine
  is empty when the initializer clears it, so no read is in flight then.
Walker and pending buffer on one word
  Unchanged, as the example shows, because the read reaches the map in the
  same cycle relative to its probe.

Budgets
^^^^^^^

=================================  ==========================================
Bound                              Effect of the early read in IS-2
=================================  ==========================================
Allocation and batch, 20 cycles    None. Allocations read nothing early
Batch behind a batch, 20 cycles    None
Free, ``2*MAX_ORDER+8``            Idle engine 6 and back to back 7, as
                                   today. A wait for a busy map ends in the
                                   same cycle as today, and starts draining
                                   one cycle earlier. Worst known case
                                   (chain, ``test_batch_not_starved``) 15 of
                                   16 expected, against 16 today. A free
                                   behind an allocation can lose one cycle
                                   where the guess is cautious: an older
                                   merge that changes the allocation's plan,
                                   a counted buddy remove that does not come,
                                   or a busy flag that falls while older
                                   frees are still in X1 to X3
Delay of an allocation by a free   None, 3
Alternating allocate and free      Four cycles a pair, as today
Throughput                         Frees back to back and behind a firing
                                   allocation as today
Port hold ``H``                    None
=================================  ==========================================

Every build runs this logic the same way, because every leaf and table uses
``LEAD`` 2 at every size. Per build, with today's worst figures from the
README (``make test``) and what we expect after both changes of this
section and the next, to be measured again on the merged RTL:

==============================  =======  =======  =======  =======  =======
Figure (bound)                  default  mid      small    chain    edge
==============================  =======  =======  =======  =======  =======
Allocation (20)                 12       14       11       14       13
Batch (20)                      12       17       14       14       14
Free (``2*MAX_ORDER+8``)        16 of    18 of    15 of    16 of    14 of
                                28       28       16       16       22
Delay by a free (4)             not run  3        3        3        not run
Alternating, per cycle (0.5)    0.592    0.618    0.500    0.592    not run
==============================  =======  =======  =======  =======  =======

None of these figures should move because of the early read or the refresh,
except the chain build's free figure, which we expect at 15. The xinit,
narrow and nopool builds are not in the README table and are measured the
same way. The small build's 15 of 16 has not been traced. If it is a free
behind an allocation that waits inside for a refill, the refill stage of the
free map adds one cycle to that allocation and so to the free behind it,
which leaves 16 of 16. The early read itself adds nothing there, because the
guess sees the refill register one cycle before the queue count.

Plan refresh without the slot valid
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``alloc_valid_r`` marks the allocation in X1. It selected, for every order,
whether the planners add that allocation's change to the registered levels,
and it gated the count change, the capacity sums, the queue room and the
stocked flags, 376 loads in all. The refresh planner saw it through an adder
and the level saturation, so the study found it at the start of a path
through the refresh into ``plan_r`` (-896 ps). We take it off both the fanout
and the refresh path. Nothing is added in cycles.

Per-order copies
^^^^^^^^^^^^^^^^

``alloc_hit_r[m]`` is loaded with ``alloc_go && plan_r.fits &&
slot_mask_r[m]``, one flop per order. It is set exactly when the allocation
in X1 can change order ``m``, because its takes and tails lie between its
order and ``read_top``. Every use of ``alloc_valid_r`` for order ``m``
takes ``alloc_hit_r[m]`` instead, so each copy drives only its own order.
The copies differ by their mask bit, so synthesis has nothing to merge.
``alloc_valid_r`` stays for the assertions only.

The fired allocation's levels a cycle early
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The planners needed the count after the allocation in X1, which was the
registered count plus ``alloc_delta_r``, then plus or minus one for the merge,
then saturated. We compute that in the cycle before, when the allocation is
in the slot and its change is ``slot_delta`` of the registered plan, and
register it for every order, whether or not the slot fires:

======================  ===================================================
Register                Loaded with
======================  ===================================================
``fire_small_r[m]``     The small count after the changes of this cycle
                        plus ``slot_delta[m]``, saturated like ``small_r``
``fire_down_r[m]``,     The planners' level of ``fire_small`` for a merge
``fire_keep_r[m]``,     change of -1, 0 and +1
``fire_up_r[m]``
``alloc_hit_r[m]``      See above
======================  ===================================================

In the next cycle the refresh planner takes the ``fire_*_r`` levels where
``alloc_hit_r[m]`` is set and ``level_*_r`` elsewhere, and the merge bits
select among the three. So the refresh planner's inputs are registers
through a 2-to-1 and a 3-to-1 select, with no adder. The lookahead planner
adds the slot's change to ``fire_small_r[m]`` or ``small_r[m]``, selected
by ``alloc_hit_r[m]``, which removes one adder from its path. The fire
decision is not on any of these loads, because the registers load in every
cycle and only ``alloc_hit_r`` says whether they apply.

Counts and capacities stay exact
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The table of "Counts seen by the planners" keeps its rows. The only new
thing is where the allocation in X1 is folded in. ``fire_small_r`` is
``small_r`` of the next cycle plus the fired change, computed from the same
terms (the merge and the initializer's block of this cycle, the allocation
in X1 of this cycle, and ``slot_delta``), so where ``alloc_hit_r`` is set it
equals the old ``small_r + alloc_delta_r``. The saturation at 65 still
leaves it exact up to 33 after the takes of the allocations in X1 and in the
slot. Orders without ``alloc_hit_r`` have no change from the allocation in
X1, so the registered levels are the old ones. The capacities are not
touched: ``cap_r`` already folds the fired allocation in its own cycle, and
the planners add both merges as before. ``refresh_counts_are_current``,
``lookahead_counts_are_current``, ``fresh_cap_is_current`` and
``fired_plan_is_current`` check all of this against the exact counts in
every simulation.

Cost in cycles
^^^^^^^^^^^^^^

None. An allocation behind a free of its order still fires three cycles
after the free, the free delays an allocation by 3 at most, and alternating
allocation and free at one order still takes four cycles a pair, because the
refresh stays a one-cycle stage and the proof bit still lets the allocation
fire in the free's X3.

If the refresh planner alone still misses the placed clock, the next cut is a
refresh of two stages, with the counts of ``t-1`` planned in ``t``. A plan
would then miss the merges of two cycles, the proof bit covers only one, and
an allocation behind a free whose merge its plan reads would fire one cycle
later (a delay of 4, the bound). Alternating pairs would keep four cycles,
because they fire on the proof bit. We do not plan that now.

``tkv_split_plan`` does not change. ``tkv_split_engine`` and
``tkv_coalesce`` do not change for either family.

Tests and proofs
^^^^^^^^^^^^^^^^

- ``make formal-issue``: the harness drives the new inputs (the entry behind
  the head, the accepted request, ``i_busy_soon`` and ``i_refill`` under
  their contracts) and keeps the progress proofs. The issue queue is
  modelled as a three-entry queue fed by the pushed request. The free wait
  bound is four cycles once the maps are calm (``BUBBLE_CYCLES + 1``, see
  the walker bubbles above). The bound on reads that nobody follows stays a
  concurrent assertion, because the induction did not close with it.
- New concurrent assertions in ``tkv_issue``: every fired free was read in
  the cycle before (kept), a read for the head names ``i_op`` and one for the
  slot names ``slot_op_r`` (``a_head_read_matches``, ``a_slot_read_matches``),
  every copy equals ``ahead_r`` qualified for its consumer, and no read is
  presented while the slot's allocation is short in ``t`` and ``t+1``.
- ``make -C dv/unit/split_plan test`` is unchanged, as the planner is.
- Top-level: the figures of ``make -C dv test-small``, ``test-chain`` and
  ``test-mid`` for the free latency, the delay by a free and
  ``test_alternating_alloc_free``, measured again.

Interface text
^^^^^^^^^^^^^^

Nothing seen at the ports changes: no latency, throughput or hold figure
moves, and the early read is internal. ``interface.rst`` keeps its text.

Refill stage in the free map
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The refill register
^^^^^^^^^^^^^^^^^^^

Before this change a leaf word that the walker took was read, searched for
its lowest set bit and appended to the back of the queue in one cycle, the
load cycle ``T+1``. The same cycle drained every further staged block from
``stage_bits_r`` through the search into the queue. After placement this is
the refill family of the study (-828 ps): the leaf read data, the six levels of
``first_set``, the append select of every entry, the log shifter and the
entry load, with the found block fanned out to all 16 entries.

We cut it with one new register in ``tkv_free_map``, the refill register
(``refill_valid_r``, ``refill_block_r``). The search result is registered
there instead of going into the queue, and in the next cycle the register is
appended to the back of the queue. The search now ends in a flop, and the
queue sees only registers on its append input. The register holds the lowest
block outside the queue, so it is one more place that a free block can be in,
beside the queue, the staging, the pending buffer and the bitmap. It is
counted in ``rest_r`` until it is appended.

=========  ==========================================  =========================
Cycle      Before                                      With the refill register
=========  ==========================================  =========================
``T-2``    Take proposed on the leaf port              Same
``T``      Take confirmed                              Same
``T+1``    Word loaded, lowest block appended, rest    Word loaded, lowest block
           staged                                      into ``refill_block_r``,
                                                       rest staged
``T+2``    Block counted in ``o_queue_count``, next    Refill block appended,
           staged block appended                       next staged block into
                                                       the register
``T+3``    --                                          Block counted in
                                                       ``o_queue_count``
=========  ==========================================  =========================

A word still loads in every cycle when every word holds one block, because
the load needs only an empty staging, and the staging is empty once its last
block has moved into the refill register. A word of many blocks still hands
one block per cycle to the queue. Every refill therefore ends exactly one
cycle later than before, whatever the layout, and no other timing changes.

Queue append with an update
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A refill register that is loaded must be appended in the next cycle, whatever
update arrives then, because there is no second register behind it. The map
therefore loads it in cycle ``t`` only when the queue will have room for it in
``t+1`` (``queue_after`` of ``t`` below 16, where ``queue_after`` already
counts the append of ``t``), and ``tkv_free_queue`` takes an append in the
same cycle as an insert or a remove. The append is applied first: the
appended block is written at index ``count_r``, and the sorted insert, the
remove, ``o_op_within`` and the eviction all work on the queue with that block
as its last entry. We call this the queue's view. An insert into a full view
evicts the last entry of the view, which may be the appended block itself.
The compares meet the appended block through a select on registers only
(``count_r`` and the refill register), so the update's path from ``i_upd`` is
as long as before.

================  ==========================================================
Queue port        Meaning, changed rows only
================  ==========================================================
``i_app_valid``   Append ``i_app_block`` at the back. It may now come with an
                  insert or a remove but never with a tail, and it requires
                  ``o_count`` below 16
``o_op_within``   Some entry of the view is at or above ``i_op_block``
``i_ins_valid``   Sorted insert into the view. A full view evicts its last
                  entry
``i_rem_valid``   Remove a block of the view, the appended block included
``o_evict_block`` Last entry of the view
================  ==========================================================

The count follows ``count_r + app + ins - evict - rem - pop``, and a tail
still sets it to one. A pop never meets an insert or remove, as before.

Placement with the refill register
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The placement rules keep their form, with the view in place of the queue:

- An insert joins the queue when some entry of the view is at or above it,
  or when the view has room and either everything outside the queue is the
  refill block (``rest_r`` equals ``refill_valid_r``) or the staging is ordered
  and the insert lies in a word below the staged one. The room of the view is
  ``count_r + refill_valid_r`` below 16.
- An insert into the staged word joins the staging, and any other insert goes
  to the bitmap.
- A remove of the refill block is a remove from the view. It cancels nothing
  else, and the block leaves the map in that cycle.
- An evicted refill block goes where any evicted entry goes, to the staging
  when it is in the staged word and to the pending buffer otherwise.
- A new refill block is taken from the staging only in a cycle with no
  insert, remove or eviction on the staged word (as the drain before), with
  a tail never possible because ``rest_r`` is not zero.

The walker starts only when something outside the queue is not the refill
block (``rest_r`` above ``refill_valid_r``). ``walk_drop`` tests
``rest_r == refill_valid_r`` where it tested ``rest_r == 0``, and the room
checks of the walker use the room of the view. A map is idle only with the
refill register empty. While the refill register is
loaded the staging is never in ``S_BACK``, because a refill block is taken only
when the queue keeps room, and ``S_BACK`` is entered only when it fills.

For example, the queue holds 15 blocks ending at 30 and leaf word 1 holds
blocks 69 and 73. In ``T+1`` the word loads, 69 goes into the refill register
and 73 stays staged. In ``T+2`` a free inserts 50. It is below 69, so it joins
the view of 16 entries and evicts 69, which is in the staged word and goes
back to the staging. The queue now holds 16 blocks ending at 50, the staging
holds 69 and 73 and is written back. Had the free inserted 71 instead, 71 would
be above the full view and would join the staging, while 69 is appended.

Hazards
^^^^^^^

Each of these was worked through the rules above.

Refill racing an insert below its word
  An insert below a take in flight, from its proposal to ``T``, still kills
  the take, and the walker restarts from the top. In the load cycle an insert
  below the loaded word joins the queue (the staging is ordered), after the
  refill block if it is above it and before it otherwise. In ``T+2`` and
  later an insert below the refill block joins the view and, with 16 in the
  view, evicts the refill block back to the staging. None of these needs the
  search result, so the insert paths do not grow.
Refill racing a remove below its word
  A remove of a queue entry or of the refill block is a remove from the view,
  and the append of the same cycle still goes in. A remove of the staged
  block that would be searched next holds the refill register empty for one
  cycle, as it held the drain before. A remove in the bitmap below the walker
  leaves a zero word that the walker reads or takes and passes, as before.
Probe of the word being taken
  A probe in the load cycle still reads the loaded word through
  ``probe_take``. From ``T+2`` on the block is in the refill register, the
  staging or the queue, and the probe answer adds a compare with
  ``refill_block_r`` to the places it checks. ``a_probe_one_place`` and
  ``a_probe_matches`` cover it.
Early read meeting a walker take and a pending write on one word
  The leaf port rules do not change. An early read still has the port before
  a take and a read-modify-write, a take or pending write still needs no
  probe in its nominal cycle and two cycles before, and both are confirmed
  again in their nominal cycle. The refill register is filled after the word
  has been read and zeroed, so it never meets the port. If the early read
  reaches the map at another cycle relative to its probe (see the early read
  section), ``ahead_read_r`` is lengthened to keep "two cycles before the
  nominal cycle" exact, and nothing in the refill stage depends on it.
REINIT or a clear in mid-take
  A clear drops the refill register with the staging, the takes in flight and
  the walker, and the queue and ``rest_r`` are cleared in the same cycle. A
  clear in the cycle in which the register would be appended appends nothing,
  because the append is gated with ``quiet``.

New assertions: the refill block is above the last queue entry and below
every staged and pending block, is not staged, is not loaded while the
staging is in ``S_BACK``, and is always appended or removed in the cycle after
it is loaded. ``a_rest_covers`` also covers the refill register.

Refill time and the port hold
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The refill time ``R`` of the port hold ``H`` grows by one cycle for every
layout. With one free block in every leaf word, or up to 16 in one word, it
becomes ``R = 16 + S + 5``, that is 22 cycles at 2^12 pages, 23 from 2^13 to
2^18 and 24 at 2^19 and 2^20. With one free block in every level-1 word the
walker still takes two cycles a block, and the refill at 2^20 pages takes 39
cycles. ``H`` grows by one for every order at which a request waits for a
refill. The testbench figure ``leaf_word_refill`` must follow (its start term
becomes 5).

The latency bounds do not change. A batch right behind a batch, and the
scattered batches of ``test_batch_scattered``, are held at the port until the
refill is complete, so the younger batch is accepted one cycle later and its
latency, counted from acceptance, is the same. The one case that waits inside
for a refill, a request accepted on a stocked order just before a free pushes
the last entry out (``test_lone_batch_behind_free_insert``), takes one cycle
more, 12 to 14 cycles against 20. A free queued right behind such an
allocation fires only after it, so its latency equals the allocation's and
grows by the same cycle. On a lone stream at MAX_ORDER 4 a FREE accepted two
cycles after that allocation is answered in 12 to 14 cycles against its bound
of 16, a margin that shrinks with every summary level of a larger pool. A free
that waits for nothing is not delayed, because its merged insert enters the
view in its X3 and shows in ``o_queue_count`` in the next cycle, as before,
and the delay of an allocation by a free is unchanged. The throughput runs lose at
most one cycle for every refill that holds a request. They rarely wait for a
refill, and the figures are measured again in the build.

=================================  ============================================
Bound                              Effect of the refill stage
=================================  ============================================
Allocation and batch, 20 cycles    None from acceptance. A held request is
                                   accepted one cycle later per refill
Batch behind a batch, 20 cycles    None from acceptance
Free, ``2*MAX_ORDER+8``            One cycle more for a free queued behind an
                                   allocation that waits inside for a refill,
                                   none otherwise
Delay of an allocation by a free   None
Port hold ``H``                    One cycle more per order waited for
Throughput                         At most one cycle per refill that holds a
                                   request
=================================  ============================================

Interface text for the refill
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The port hold paragraph of ``interface.rst`` gives ``R = 16 + S + 5``
(22, 23 and 24 cycles, and 39 at 2^20 pages with one free block in every
level-1 word). The refill table of the walker section gets one more cycle in
its free map column, measured again by ``make -C dv/unit/free_map test``. The
walker column stays, because the walker testbench models the leaf port and
the queue without the map.

The map side of the other families
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The map, the walker, the levels and the pending buffer will take the
registered ``o_busy`` and ``o_idle``, the reset out of ``quiet`` and of the
levels' enables, and the early read's new timing exactly as the handshake,
reset and early read sections state them. What the map can give today:
``busy_r`` already covers the clear, so ``o_busy`` from ``busy_r`` alone
falls one cycle after the leaf and summary RAMs finish, and a registered
``o_idle`` rises and falls one cycle after the present one.

Tests
^^^^^

``make -C dv/unit/free_map test`` gets directed cases for the refill
register: an insert below it and one above it in its append cycle with 15
entries queued, a remove of the refill block in its append cycle, a probe of
it, and a clear in the cycle in which it is loaded and in the one in which it
is appended. The refill layouts print the new figures. The free queue proof
(``make formal-free_queue``) is extended to an append beside an insert or a
remove, with the eviction of the appended block.

Results after placement
~~~~~~~~~~~~~~~~~~~~~~~

``make synth-placed-pnr`` runs the 2^14-page build through timing-driven
global placement, the resizer, detailed placement and the flow's timing
repair, and times ``3_6_place_repair_timing.odb`` with placement parasitics
at the slow corner. Every run below used two cores.

=====================================  ==========  ==========  ==========
RTL                                    Reg to reg  In to reg   Reg to out
=====================================  ==========  ==========  ==========
752d4c9, before the rework             -20.9 ps    -7.4 ps     +601.4 ps
f72b843, all but the refill register   -15.9 ps    +48.7 ps    +428.2 ps
394840d, the whole rework              -2.7 ps     -1.9 ps     +458.8 ps
=====================================  ==========  ==========  ==========

The timing repair closes most of what the resizer figures of "Full-size
timing" showed: the RTL before the rework fails by 20.9 ps here against
1,356.9 ps after the resizer alone. On the reworked RTL two register endpoints
and one input endpoint still fail. The register paths run from the order-0
map's queue count, or from a map's probe cache through the coalescing
engine's merge, into a map's ``o_busy_soon`` register (about 40 cells),
because the busy-soon estimate counts the update of the same cycle. The
input path runs from ``i_req_page`` through the decode and the push into the
front end's next-cycle idle register. Both are left as the listed miss of
the README, and no further cut has been tried. The full-size build has not been
run through this flow.

Units and their contracts
-------------------------

Every unit runs on ``i_clk`` with the synchronous active-low reset
``i_rst_n``. Widths and structures come from ``tkv_pkg``. Block indices are
given in the numbering of their own order (``page >> order``).

Storage (``tkv_bank_ram``, ``tkv_ram``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every leaf bitmap, summary level of more than one word and order table sits
in a ``tkv_bank_ram`` of 64-bit words. The caller picks one of two read
timings with the parameter ``LEAD``, and the wrapper picks the array mapping
from the size.

With ``LEAD`` 0 a read presented in cycle ``t`` returns in ``t+1`` the word
as it is after every write of cycle ``t``, so a read-modify-write can read a
word in the cycle in which the previous change of the same word is written.
The summary levels use it at every size.

With ``LEAD`` 2 the address is presented two cycles before the cycle that the
read stands for, which we call its nominal cycle. A read presented in ``t``
returns in ``t+3`` the word as it is after every write of cycle ``t+2``.
Seen from the nominal cycle this is the ``LEAD`` 0 contract unchanged, and
writes are still presented in the cycle in which they happen. Every leaf
bitmap and order table uses ``LEAD`` 2 at every size, so the free maps and
the order table behave the same in every build, and every CI build runs the
logic that presents reads early, not only the full-size one.

``o_rd_data`` is only defined in the cycle in which a read returns.
``i_clear`` zeroes every word, and no read or write may arrive in the clear
cycle or while ``o_busy`` is high from it. A ``LEAD`` 2 read still in
flight when a clear starts returns an undefined word, which its unit drops
because it is quiet during the clear. Nothing relies on initial contents,
because the initializer clears every RAM after reset.

=============  ====================================================================
Port           Meaning
=============  ====================================================================
``i_clear``    Zero every word. No access in this cycle or while the clear runs
``o_busy``     Registered. A clear is running
``o_empty``    No clear is running, so the macro contents are final
``i_rd_en``    Read ``i_rd_addr``, data in ``o_rd_data`` ``LEAD+1`` cycles later
``i_wr_en``    Write ``i_wr_data`` to ``i_wr_addr``
=============  ====================================================================

Every array in the allocator has one write port. A flop array can also take
a second write port (``WR_PORTS`` 2), where the higher port wins when both
write one word, but no unit uses it. Lint and simulation reject a larger
array with two write ports.

==================  ===========================  ================================
Mapping             Used for                     Clear takes
==================  ===========================  ================================
Flops               Up to 512 bits (8 words)     The clear cycle
Register file       Up to 16 macros              ``min(DEPTH, M)`` cycles
Grouped file        More than 16 macros          ``M + 1`` cycles
==================  ===========================  ================================

Here ``M`` is the depth of one macro. A clear writes the same row of every
macro at once.

Flops are written directly and read through a registered address, so the
write of the read cycle is in the word when it is read out. The register file
uses ``fakeregfile_64x64`` for up to 64 words and ``fakeregfile_128x64``
above, stacked behind a registered row select. Its read port and write port
both work every cycle, so no write ever waits. The only hazard is a write to
the word that is read in the same cycle, for which the macro returns the old
word, and the wrapper keeps that write in a one-word bypass. For ``LEAD`` 2
both mappings first pass the read address and enable through two registers
and then read as above, so the bypass still covers the nominal cycle.
Neither mapping can overflow, which is why ``o_busy`` only shows a clear.

Areas per bit, from the Liberty areas and the LEF sizes of the platform, set
the thresholds. The flow places a 2 um halo around every macro.

======================  ===========  ==================  =========================
Macro                   Area (um2)   With halo (um2)     um2 per bit, bare / halo
======================  ===========  ==================  =========================
``fakeregfile_64x64``   229.3        395.5               0.056 / 0.097
``fakeregfile_128x64``  275.2        464.7               0.034 / 0.057
``fakeram7_128x64``     344.0        530.0               0.042 / 0.065
``fakeram_256x64``      688.0        953.1               0.042 / 0.058
======================  ===========  ==================  =========================

``fakeregfile_128x64`` is the smallest per bit of every 64-bit macro and has
two ports, so every array of more than 64 words goes on it. A flop bit costs
about 0.55 um2 with its write and read multiplexers (``DFFHQNx1`` and two
``AO22x1``), which puts eight words of flops (about 280 um2) between one bare
``fakeregfile_64x64`` and one with its halo, and sixteen words (about 560 um2)
above both. The single-port ``fakeram`` macros are therefore not used, and
neither is ``fakeram7_2048x39``, because a pair stores 78 bits for every
64-bit word. Sixteen ``fakeregfile_128x64`` with their halos cover about
7,400 um2, a square of about 86 um, which a one-cycle select crosses easily,
so grouping starts above 16 macros.

Array mapping
^^^^^^^^^^^^^

The free map of order ``m`` has a leaf of ``(NUM_PAGES >> m) / 64`` words
(at least one) and as many summary levels as the order-0 map needs to reach
one word, each 64 times smaller than the level below. The order table of
order ``m`` has the same size as the leaf. At 2^14 pages there are two
summary levels and at 2^20 pages three.

At 2^14 pages (two summary levels):

======  ======================================  ==========  ==============
Order   Leaf, and order table of the same size  Level 1     Level 2       
======  ======================================  ==========  ==============
0       256 w, 2 x RF128                        4 w, flops  1 w, flops
1       128 w, 1 x RF128                        2 w, flops  1 w, flops
2       64 w, 1 x RF64                          1 w, flops  1 w, flops
3       32 w, 1 x RF64                          1 w, flops  1 w, flops
4       16 w, 1 x RF64                          1 w, flops  1 w, flops
5 to 9  8, 4, 2, 1 and 1 w, flops               1 w, flops  1 w, flops
======  ======================================  ==========  ==============

At 2^20 pages (three summary levels):

=====  ======================================  ================  ==================
Order  Leaf, and order table of the same size  Level 1           Levels 2 and 3
=====  ======================================  ================  ==================
0      16,384 w, 128 x RF128                   256 w, 2 x RF128  4 w and 1 w, flops
1      8,192 w, 64 x RF128                     128 w, 1 x RF128  2 w and 1 w, flops
2      4,096 w, 32 x RF128                     64 w, 1 x RF64    1 w each, flops
3      2,048 w, 16 x RF128                     32 w, 1 x RF64    1 w each, flops
4      1,024 w, 8 x RF128                      16 w, 1 x RF64    1 w each, flops
5      512 w, 4 x RF128                        8 w, flops        1 w each, flops
6      256 w, 2 x RF128                        4 w, flops        1 w each, flops
7      128 w, 1 x RF128                        2 w, flops        1 w each, flops
8      64 w, 1 x RF64                          1 w, flops        1 w each, flops
9      32 w, 1 x RF64                          1 w, flops        1 w each, flops
=====  ======================================  ================  ==================

In the table ``w`` is a 64-bit word, RF64 is ``fakeregfile_64x64`` and RF128
is ``fakeregfile_128x64``. A summary level of one word is kept by
``tkv_free_levels`` in a register of its live bits rather than in a RAM
wrapper. At 2^14 pages the design holds 6 ``fakeregfile_128x64`` and 6
``fakeregfile_64x64`` (``make elab-mid`` lists them). At 2^20 pages it holds
513 ``fakeregfile_128x64`` and 7 ``fakeregfile_64x64`` (``make
elab-default``).

At 2^20 pages the leaves and order tables of orders 0, 1 and 2 (128, 64 and
32 macros) are grouped files of 8, 4 and 2 groups. Every other array, and
every array of the smaller builds, is flops or a register file of at most 16
macros. The summary levels keep ``LEAD`` 0 at every size, because the largest
(256 words at order 0) is two macros.

Grouped reads
^^^^^^^^^^^^^

At 2^20 pages the order-0 leaf is 128 macros, and a single address net to
every read pin and a 128-to-1 select back would cross most of the die twice
in one cycle. A grouped file splits the macros into groups of 16 and gives
each group its own read address register, placed with the group, and its
own read data register behind a 16-to-1 select. Only the group index and a
64-bit word per group then travel across the array, and each in a cycle of
its own. A grouped file always runs with ``LEAD`` 2.

====================  ==========================================================
Cycle                 Grouped file, read presented in ``t``
====================  ==========================================================
``t``                 Address and enable into the address register of the
                      addressed group, word address into the forward chain
``t+1``               The group's register drives its macros, which read at the
                      end of the cycle
``t+2`` (nominal)     16-to-1 select of the macro outputs into the group's data
                      register
``t+3``               Group select, then the forward word if a write hit,
                      to ``o_rd_data``
====================  ==========================================================

Writes go through one central register of address, data and enable, and
reach the macros one cycle after they are presented. After that register a
write carries only the row compare of each macro's write enable, so the
resizer can buffer its nets to all the macros. If the buffered figure shows
these nets failing, the register is copied per group like the read address.

A read presented in ``t`` therefore finds in the macro every write presented
up to ``t-1``. The writes of ``t``, ``t+1`` and ``t+2`` are forwarded. The
read carries a forward register and a hit bit down its stages. In each of
those three cycles the presented write address is compared with the read's
word address, and a match loads the write data and sets the hit. Writes are
whole words, so the youngest match is the word. In ``t+3`` the hit selects
the forward register over the group data. The compare and the forward
register sit at the write port, away from the macros.

The clear sweep uses the central write register like any write, so it takes
one cycle more than a macro has words, and ``o_busy`` covers that cycle.

The added registers of one grouped file are ``G`` read address registers of
12 bits (7 address, 4 row, enable), ``G`` data registers of 64 bits, the
write register of 79 bits, and three stages of 14 address, 64 forward and
one hit bits, where ``G`` is the number of groups. That is about 920 flops
at order 0 of 2^20 pages (8 groups), 620 at order 1 and 470 at order 2, or
about 4,000 for the leaves and tables of orders 0 to 2 together.

Here is a probe at 2^20 pages. The free of page 0xB1234 at order 0 probes its
buddy, page 0xB1235, in leaf word 11,336 (bit 53). That word is address 72
of macro 88, which is row 8 of group 5. The free fires in cycle 11 and its
early read is presented in cycle 10.

======  ===========================================  ===========================
Cycle   Order-0 leaf                                 Free map
======  ===========================================  ===========================
10      Address 72 and row 8 into group 5's          Early read of the free that
        register                                     fires in 11
11      Macro 88 reads address 72                    --
12      Its output into group 5's data register. A   Probe of block 0xB1235,
        direct write of word 11,336 in this cycle    queue, staging and pending
        loads the forward register                   lookups
13      Group 5's word, or the forward word, to      ``o_probe_free`` from bit
        ``o_rd_data``                                53
======  ===========================================  ===========================

Full-size timing
^^^^^^^^^^^^^^^^

Before placement no net carries a buffer, so an unbuffered full-size figure
is not the timing result. In the stock flow the step that buffers
high-fanout nets is the resizer step of placement (``3_4_place_resized``,
``scripts/resize.tcl``), which runs ``repair_design`` after global placement.
The floorplan step only sizes gates and removes buffers
(``repair_timing -sequence unbuffer,sizeup,swap,vt_swap``, or
``remove_buffers``). The make targets ``synth-resized-pnr`` and
``synth-resized-default`` run the flow to ``3_4_place_resized`` and time
``3_4_place_resized.odb`` after ``estimate_parasitics -placement``, at the
same corner and SDC as ``make synth-pnr`` and ``make synth-default``, with
the table of ``syn/report.tcl`` and the placed cell count added. After
placement the reset input is timed too, because it now has its buffer tree.

The macros are placed by ``syn/macro_place.tcl`` rather than by the
automatic macro placer, which ran for more than an hour on the 520 macros of
the full size without finishing. The script cuts every RAM grid into its
read groups, the macros behind one registered read address, and stands each
group in a column of its own. The free maps take the left core edge and the
order table the right, with their pins towards the logic in the middle, and
the grids read in one cycle take the columns nearest the logic. With every
macro fixed the automatic placer has nothing left to do. The pins go on the
top and bottom edges. To keep a run of about 300,000 cells on one core
short, the floorplan removes the synthesis buffers (``REMOVE_ABC_BUFFERS``)
instead of repairing timing, global placement runs without its
timing-driven and routability-driven passes, and the flow's metric reports
are skipped. The figure therefore shows buffered nets on unsized gates. At
the full size the floorplan takes about 5 minutes, the macro placement 1,
the two global placements about 35 and the resizer about 25 on one core.

At 2^14 pages the placed build misses the clock by 1,356.9 ps between
registers and by 1,808.9 ps from the reset input (``make
synth-resized-pnr``), against +201.7 ps before placement. Placement adds
0.6 to 1.1 ns of wire and load to every failing family, because the RAM
columns at the core edges pull the paths across a die of 265 um. The
families below, worst first, come from a study of the placed database of an
earlier run of the same flow, timed with the reset left out:

=====================================  =========  ==========================================
Family                                 Worst      Path
=====================================  =========  ==========================================
Clear and busy handshake               -1,310 ps  a map's clear or busy flag, the OR of every
                                                  unit's busy, the initializer's block valid,
                                                  every map's insert and busy flag
Reset and initializer clear            -1,074 ps  ``i_rst_n`` and ``u_init.o_clear`` merged into
                                                  one net of 601 loads, then the maps' quiet
Early read                             -928 ps    issue queue head, ``o_ahead``, the mark
                                                  buffer and every map's walker
Slot allocation valid                  -896 ps    ``alloc_valid_r`` (376 loads) into the plan
                                                  refresh
Refill                                 -828 ps    leaf read, find-first-set and the sorted
                                                  queue insert in one cycle
=====================================  =========  ==========================================

The handshake and reset families can be registered at no cost in the
latency bounds, because the initializer's settle cycles cover a cycle more.
The early read, the plan refresh and the refill each need a cycle more, and
the early read's change to the bank leads needs a review of the pipeline.
With the handshake, initializer and reset paths left out, the register
paths still fail by 920 ps, so every family must be cut.

Cost in cycles
^^^^^^^^^^^^^^

The engine keeps its view of the maps and the table: a probe or check in X1
answers in X2, updates come in X3, and the walker takes one leaf word per
cycle. What the staging adds is the early read in IS-1 (the cycle before
IS, which is PL for an allocation) and a later start
for the work that the maps and the table schedule themselves.

=============================  ==============================================
Where                          Added
=============================  ==============================================
Free into an empty issue       One cycle. Its early read needs a cycle in the
queue                          queue, so it fires in ``a+2`` and is answered
                               in ``a+6`` (bound ``2*MAX_ORDER+8``)
Free behind another operation  None. It is in the queue in the cycle before
                               its fire
Allocation, delay by a free    None. Allocations read no leaf or table, and
                               the free's answers stay in X2
Back-to-back frees             None. The early read of the next free is
                               presented in the cycle in which the head fires
Walker refill                  Two cycles per walk, for the first take
Pending buffer and mark drain  Two cycles before an idle buffer's first
                               write, then one per cycle as before
Clear                          One cycle per grouped file, so initialization
                               takes one cycle more
=============================  ==============================================

The issue unit drives ``i_ahead`` (valid, page, order) in the cycle before
every free fires, and never fires a free without it. A free moves into the
issue slot like an allocation and presents its early read in that cycle. A
free that stays in the slot presents it again only in a cycle in which no
map that it touches shows ``o_busy`` and no walker bubble holds its next
fire, and a free behind the slot presents nothing. A free that kept
presenting while it waits would take the leaf port in every cycle from the
walker and the pending buffer that the operation ahead of it waits for, and
the engine would hang.

Free map (``tkv_free_map``, one per order)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every free block of the order is in exactly one place: the sorted queue of up
to 16 entries (``tkv_free_queue``), the leaf bitmap, the refill walker's
staging register, or a bit operation that waits for its bitmap write
(``tkv_free_pending``). Every block outside the queue is above every queue
entry. The map counts the blocks outside the queue itself, so it knows when
the bitmap and staging are empty without reading them.

====================  =========  ==============================================
Port                  Stage      Meaning
====================  =========  ==============================================
``o_queue_block``     any        Queue entries, ascending, registered
``o_queue_count``     any        Valid queue entries, registered
``i_ahead``           IS-1       Page and order of the free that fires in the
                                 next cycle. The map reads its probe word when
                                 ``ORDER`` lies from that order to MAX_ORDER-2
``i_pop_n``           X1         Remove the first ``i_pop_n`` queue entries
``i_tail``            X1         Split tail, queued after the pop of the same
                                 cycle, which must empty the map
``i_probe_valid``     X1         Probe ``i_probe_block``
``o_probe_free``      X2         The probed block is free, see below
``i_upd``             X3         Insert or remove one block
``i_clear``           --         Start clearing every level
``o_busy``            --         See flow control below
``o_idle``            --         Nothing pending and the queue holds the lowest
                                 ``min(count, 16)`` free blocks
====================  =========  ==============================================

In one cycle the queue either pops up to 16 entries through a log shifter or
takes one sorted insert or remove, never both, because a pop and an update
never meet on one map. The walker's append goes to the back of the queue
ahead of the pop of the same cycle, and a split tail, whose pop empties the
queue, is written into the first entry. Because everything outside the
queue is above its last entry, a single compare per entry tells where an
update belongs. An update block at or below some queue entry is a queued
block when removed and joins the queue when inserted, evicting the last entry
of a full queue. An insert above the last entry also joins a queue that has
room when nothing is outside the queue, or when it lies in a word below the
one being staged. An insert into the staged word joins the staging, and any
other insert goes to the bitmap. A remove takes the block out of wherever it
is. For example, with the queue ending at 30 and 41 staged, a free of 34 joins
the staging and leaves it before 41, and a free of 4000 into an order with an
empty bitmap is in the queue in the cycle after its update.

The refill walker runs while the queue is short and the bitmap is not empty.
It keeps one summary word per level as a cursor, streams leaf words in
address order and hands one block per cycle to the queue. It reads the next
leaf word while the current one is being taken, so a take is speculative. The
walker restarts from the top level when an insert lands below the word it is
about to take or when a speculative take is cancelled, because its cursor no
longer points at the lowest block. If the queue fills while blocks are
staged, the staged word is written back, in the first cycle without another
leaf write, and found again later. A take starts only in a cycle without a
probe or an update, two cycles after the last probe and with an empty
pending buffer, so no bit operation on the taken word can fall between its
read and its load. These cycles are the nominal cycles of the leaf reads
(see the leaf port below).

Under back-to-back frees this decides how fast a map refills. An order-0
free probes every map below the top, and an update comes two cycles after
its probe, so a map that is probed in every cycle never takes a leaf word.
A take needs a cycle ``T`` with no probe in ``T`` or ``T-2``, and every
pending entry needs one such cycle before it. Staged blocks that go back
need a cycle ``W`` after a cycle ``W-1`` without an update. After its take a
word's blocks join the queue one per cycle whatever the traffic, except in
cycles where an update lands in the queue or the staging. The unit test
``test_walker_under_probes`` (``make -C dv/unit/free_map test``) measures no
refill in 200 cycles with a probe in every cycle, and one leaf word per eight
cycles when cycles ``T-2`` and ``T`` of every eight have no probe. The summary levels are exact: a leaf word that turns zero or
nonzero updates the level above by read-modify-write.

Bitmap writes
^^^^^^^^^^^^^

Every update of the coalescing engine is in the word that the same free
probed two cycles earlier. The map keeps that word, corrected by every write
to it since the read, and writes the update into it directly in the next
cycle without a second read. Two updates to one word in consecutive cycles
chain through the same correction, because the younger one takes the older
one's write as it goes to the RAM. Any other bit operation (an evicted queue
entry, an insert at the top order or from the initializer) waits in the
pending buffer of eight entries. An entry starts its read-modify-write only
in a cycle that has no probe and had none two cycles before, so its write
never meets a direct write on the write port. Below the top order it also
waits for a cycle without an update, so the placement of an update never
reaches the leaf read address. An evicted block that waits
there is still free state: a probe finds it, and a remove of it cancels the
pending insert.

Leaf port
^^^^^^^^^

The leaf RAM runs with ``LEAD`` 2, so every leaf read is presented in cycle
``p``, two cycles before its nominal cycle ``c = p+2``, and the port is
arbitrated in ``p``. Everything else in the map still works on the nominal
cycle, so the rules above read as before with "a read in ``c``" meaning a
read whose nominal cycle is ``c``.

=======================  ===================  ========================================
Client                   Presented in         Then
=======================  ===================  ========================================
Probe                    IS-1, from           Probe in X1 (nominal), answer in X2,
                         ``i_ahead``          update in X3, all as before
Take                     ``T-2``              Confirmed in ``T``, loaded in ``T+1``
Read-modify-write        ``c-2``              Confirmed in ``c``, written in ``c+1``
Direct write             --                   Written in X3 as before
=======================  ===================  ========================================

In ``p`` an early probe read comes first, then a take, then a
read-modify-write, the same order as on the nominal cycle before the
staging. A probe in ``c`` was an
early read in ``p`` and a probe in ``c-2`` one in ``p-2``, so a proposal in
``p`` already knows both. It does not know whether an update or a pending
entry will arrive before ``c``, so in ``c`` a take or read-modify-write is
confirmed under the full rules of the nominal cycle, and one that fails is
dropped. A dropped proposal only costs the port cycle. An early read whose
free does not fire is never followed by a probe, and it too only costs the
cycle.

The pending buffer keeps up to two entries in flight. In each cycle it
proposes its lowest valid entry that is not in flight, so it still drains one
entry per cycle. An in-flight entry stays in the buffer, is counted for
``o_busy`` and is found by probes until its read-modify-write starts in ``c``.
A remove that cancels a pending insert also drops that insert's proposal.
Entries are single-bit operations, so dropping one out of order is harmless,
and two in flight on one word chain through the RAM's forwarding.

The walker also keeps up to two takes in flight and moves its level-1 cursor
when it proposes. The insert check runs at the proposal and again in ``T``
against every insert since the proposal, wherever it goes, because that
keeps the compare off the placement of the update. Evictions need no check,
because the walker is dropped while the queue is full. A dropped take drops the
younger one in flight and restarts the walker from the top, as a speculative
take that is not loaded does. The summary reads keep ``LEAD`` 0, so the
walk down is unchanged and only the first take of a walk lands two cycles
later.

The issue unit's walker bubble keeps working. A take in ``T`` needs no probe
in ``T`` or ``T-2``, that is no early read in ``T-2`` or ``T-4``, and the
bubble that holds fires ``c`` to ``c+2`` also holds their early reads in
``c-1`` to ``c+1``, which leaves the port free for a take proposed in
``c+1``.

Probe answers
^^^^^^^^^^^^^

A probe presented in cycle ``c`` answers in cycle ``c+1`` whether the block
is free once every micro-op presented up to and including cycle ``c`` has
been applied. This includes an ``i_upd`` of cycle ``c``, whether it is for the
probed block or for any other block of the same word. The answer combines the
queue, the staging, the pending buffer and the direct write in flight at the
probe with the leaf word read in the same cycle, and the update of cycle
``c`` overrides it when it is for the same block.

Frees therefore fire back to back. For frees A, B and C fired in consecutive
cycles, C's probe meets A's update in the same cycle and sees it, while B's
update arrives one cycle after C's probe. The coalescing engine corrects C's
answer for B's update itself.

Rules the map relies on
^^^^^^^^^^^^^^^^^^^^^^^

The map checks each of these with an assertion.

1. A pop or a tail never comes with an update, and a probe never with a pop
   or a tail.
2. A tail comes only with a pop that empties the map. The plan puts tails
   only into orders that the allocation empties.
3. An insert is of a block that is not free, and a remove of a block that is.
4. No micro-op and no ``i_ahead`` arrives during a clear.
5. A probe in cycle ``c`` follows an ``i_ahead`` in ``c-2`` of the same
   page and order. An ``i_ahead`` may come without a probe. The top order
   reads no early word and is never probed.

An update whose word was not probed two cycles earlier is still correct, but
it waits in the pending buffer. After reset the map must be cleared before
use, because RAM contents are unknown. The initializer does this.

Flow control
^^^^^^^^^^^^

``o_busy`` is high while a clear runs, and otherwise only when more than
three bit operations wait in the pending buffer after the cycle's changes.
The leaf and summary RAMs have one write port each, so they sit on flops or
1R1W macros and raise their own ``o_busy`` only during a clear. Below the top
order the pending buffer drains one entry in every cycle ``c`` with no update
in ``c`` and no probe in ``c`` or ``c-2``. It fills only when frees evict
queue entries (inserts below the last entry of a full queue) while frees of
the same or a lower order probe the map in nearly every cycle. For example,
order-0 frees of even pages in descending order, one per cycle, with every
odd buddy live and a full queue, add one entry per cycle and raise ``o_busy``
after the fourth eviction.

The top order is never probed, and there an entry may also start in the
cycle of an update, so a run of merges to the top drains one entry per cycle
and does not raise ``o_busy``. The initializer sends one insert every two
cycles and no probes, so each of its inserts is proposed in the cycle after
it and starts its read-modify-write two cycles later, between two inserts,
and the buffer never holds more than two of them.

Assertions
^^^^^^^^^^

The assertions at the end of ``tkv_free_map`` keep a reference set of the
free blocks, one bit per block, built from the micro-ops alone. They check
that every probe answer agrees with it, that the set holds exactly the queue
count plus the blocks outside the queue, that every queue entry is free, that
the queue is sorted and below every staged and pending block, that no block
is both queued and staged, that no pending operation touches the staged word,
and that a probed block is never both set in the bitmap and queued or staged.
The bitmap itself is only seen through probe reads, so a block found there
is also checked to lie above the last queue entry. ``a_probe_after_ahead``
and ``a_top_not_probed`` check rule 5, ``a_block_range`` checks that the
upper bits of every incoming block are zero, and ``a_one_leaf_writer`` also
covers confirmed proposals.

Refill walker and summary levels
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Summary level L holds one bit per word of level L-1, set while that word is
nonzero, and level 0 is the leaf bitmap. ``tkv_free_levels`` keeps every level
current by read-modify-write. A leaf write that turns a word zero or nonzero
sends one change up, level 1 reads its word in the next cycle and writes it in
the one after, and a level whose own word turns zero or nonzero passes the
change on. Each level takes one change per cycle. A level of a single word is
a register of its live bits (4 bits at order 0 for both 2^14 and 2^20 pages),
so it never waits for a port. Larger levels sit in the RAM wrapper, and there
a change read has the port before the walker.

``tkv_refill_walker`` holds one word per summary level and always works on the
lowest level that still has a set bit. At level 1 the lowest bit names the
next leaf word, which the walker takes. At a higher level it names a child
word, which the walker reads, and the bit is cleared as it goes down, so the
leaf words come out in address order. When a take uses the last bit of the
level-1 word, the walker reads the next level-1 word in the same cycle. For
example, with one free block in each of leaf words 5, 6 and 70 at 2^14 pages,
the walker reads the top word, then level-1 word 0 (bits 5 and 6) and takes
words 5 and 6 in consecutive cycles, reading level-1 word 1 beside the take of
word 6, and takes word 70 in the next cycle.

Each held word carries only the bits that its level can set, and every cycle
contains exactly one lowest-bit search per held word, all in parallel. The
insert check against the candidate is split at the held level-1 word, so only
a six-bit compare follows the search.

The walker starts only when no set change is moving up, so the levels show
every nonzero word when it reads the top. A clear that is still moving up is
harmless: the walker reads or takes a word that has emptied and goes on. An
insert into the bitmap after the start may not be in the words the walker
holds, so the walker keeps the lowest inserted word since its start. It never
takes a word above that word or above an insert of the same cycle, and goes
back to the top instead. The free map drops the walker when its queue is full,
when staged blocks go back to the bitmap and when a speculative take is not
loaded, and each of these restarts it from the top.

=====================  ===================================================
Walker port            Meaning
=====================  ===================================================
``i_quiet``            No clear in progress. Low forces the walker idle
``i_start_ok``         A new walk may read the top word
``i_take_ok``          The leaf port may take ``o_take_word`` in this cycle
``i_drop``             Give up the held words and go idle
``i_insert_valid``     A block goes into the bitmap in leaf word
                       ``i_insert_word``
``o_rd_en``            Read summary word ``o_rd_addr`` of level
                       ``o_rd_level``, data in the next cycle
``i_rd_grant``         The read of this cycle was accepted
``o_take``             Take leaf word ``o_take_word`` in this cycle
``o_idle``             No walk in progress
=====================  ===================================================

The refill figures below are the cycles from the walker's start until the
queue holds 16 blocks again. The free map column comes from ``make -C
dv/unit/free_map test`` (a pop of 16 out of a full queue, worst of up to eight
rounds), and the walker column from ``make -C dv/unit/walker test``, which
runs the walker and the levels around a model of the leaf port, the staging
and the queue.

=======================================  ====================  ===============
Layout                                   Free map test         Walker test
                                         (2^14 / 2^20 pages)   (2^14 / 2^20)
=======================================  ====================  ===============
One block in each leaf word              22 / 23               19 / 20
One block in each level-1 word           not run (4 words)     22 (a) / 35
                                         / 38
16 blocks in one leaf word               21 at 2^12 (dense)    19 / 20
=======================================  ====================  ===============

(a) 2^14 pages have only four level-1 words at order 0, so this run has four
blocks one per level-1 word followed by 12 one per leaf word.

The free map column is measured with the leaf at ``LEAD`` 2, and every
figure is two cycles above the one before the change, the later first take.
The walker testbench models a leaf port without the lead, so its column is
unchanged and shows the walker alone. With one block per leaf word
the walker takes one word per cycle, and the rest is the walk down from the
top. With one block per level-1 word every
block costs a walker read and a change read of level 1, and both use the one
port of that level, so the refill runs at two cycles per block. Blocks in one
leaf word come out of the staging one per cycle.

The walker checks its own rules with concurrent assertions: takes and the
reads of each level ascend within a walk, no held bit lies at or below the
walker's path, no take is above an insert since the start or of the same
cycle, and a read beside a take is always at level 1. The walker testbench
also keeps a shadow of the leaf words and asserts that every take is the
lowest live leaf word at the time of the take.

Queue and pending buffer widths
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A block of order ``m`` has ``log2(NUM_PAGES) - m`` bits, but the queue, the
pending buffer and the map's compares keep every block at the 20 bits of
``block_t`` in every build and order. A hierarchical synthesis cannot see
that the upper bits are zero, and ``make synth-hier-pnr`` counts 64,030 cells
for the ten queues and 19,478 for the ten pending buffers at 2^14 pages.
``tkv_free_map`` therefore passes ``BLOCK_W`` to the queue and the pending
buffer, which store, compare and shift blocks at that width, and narrows its
own probe compare against the queue entries, the direct write block and the
staged and taken word registers with them. The ports keep ``block_t``.
``o_queue_block`` is zero-extended, and ``a_block_range`` checks that the
upper bits of every incoming block are zero before they are dropped.

Before the change ``make synth-unit-tkv_free_queue`` gave 6,390 cells for
20-bit blocks, and scratch runs with ``block_t`` set to 14 and to 9 bits gave
4,643 and 3,117 cells, about 300 cells per bit on top of about 450. The
pending buffer gave 1,988 cells at 20 bits and 1,500 at 14, about 80 cells
per bit on top of about 370. This puts the ten queues at about 33,000 cells
for the widths 14 down to 5 of the 2^14-page build and about 51,000 for 20
down to 11 at 2^20 pages, and the ten pending buffers at about 11,400 and
16,200. The queue's valid mask is now a registered thermometer, updated with
the count, in place of 16 compares of the count.

The unit targets now run both at the 14 bits of order 0 at 2^14 pages.

================================  =====  =====  ==============================
Target                            Cells  Flops  Worst slack (ps): reg to reg,
                                                in to reg, reg to out, in to
                                                out
================================  =====  =====  ==============================
``synth-unit-tkv_free_queue``     4,676  244    1,267.8, 900.4, 896.0, 480.1
``synth-unit-tkv_free_pending``   1,666  160    1,257.3, 881.5, 799.6, 423.8
================================  =====  =====  ==============================

The queue keeps its behaviour and its timing, and the pending buffer's in
flight marks add about 170 cells to the estimate.

Order table (``tkv_order_table``, ``tkv_mark_buffer``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The order table holds one allocated bit per block of every order, one
``tkv_bank_ram`` with ``LEAD`` 2 per order. A mark carries up to 16 blocks of
one order and waits in the mark buffer until its bits are written. The
table reads the page's word at every order to which the page is aligned in
IS-1, from ``i_ahead``, which makes X1 the nominal cycle of the reads. The
check in X1 looks up the mark buffer, including the mark of its own cycle,
which is older, and the drain stages described below. In X2 it decides its
status from that one snapshot and, if the bit of its own order is set,
clears it by writing the word back. A bit found in the mark buffer is taken
out of its entry instead. The RAM's forwarding hands the write-back to a
check of the same word in the cycle right behind, whose nominal cycle is the
write's, so two frees of one block can never both pass. A check in X1
follows an ``i_ahead`` of the same page and order in IS-1, and
``a_check_after_ahead`` checks it.

Deciding every order from one snapshot matters when checks meet. Take a live
order-2 block at page 64 and a check of (64, order 0) followed one cycle
later by a check of (64, order 2). The first check sees the order-2 bit and
answers WRONG_ORDER, and the second clears it and answers OK. Had the first
check read the other orders later, it would have found the bit already
cleared and answered NOT_ALLOCATED. In the mirror case a failed check is
followed one cycle later by the mark of a younger allocation, and the failed
check still answers NOT_ALLOCATED because the mark arrived after its
snapshot. The unit test ``order_table_live_block_other_order`` runs both
cases with the older mark in the RAM, in the mark buffer and in the cycle of
the first check.

The mark buffer is a FIFO of ``MARK_RESERVE + 2`` entries. Its head drains
one table word per cycle: the word of its lowest remaining block, with
every block of the entry in that word merged into one read-modify-write. A
drain is proposed in cycle ``p`` only to a table that no early check read
takes in ``p`` and no check of ``p`` looks at. Its blocks leave the entry in
``p`` and move into the drain stages, which hold the order,
the word and the 64 bits in the cycles ``p+1``, ``p+2`` and ``p+3``. The
table reads the word with nominal cycle ``p+2`` and writes it in ``p+3``,
OR'ed with the bits of the last stage. No check's write-back meets that
write on the write port, because the check would have been read in ``p``
and blocked the proposal.
Since blocks leave the entry at the proposal, one-word marks still drain one
per cycle and the next entry is proposed in the cycle after.

A check in X1 looks up the stage of ``p+1`` like an entry: the word of the
stage's order is compared with the stage word and the bit tested. The stage
of ``p+2`` needs no lookup. The check's early read took every table that the
check looks at two cycles before, so no drain of those tables was proposed
in that cycle, and ``a_stage_two_unseen`` checks this. A block proposed in
the check's own cycle is still found in its entry, one proposed one cycle
earlier in the drain stage, and one proposed three or more cycles earlier in
the RAM, whose nominal read sees the drain write of that cycle. A block is
thus in exactly one of the three places at every check.

``o_busy`` is registered and rises once more than two entries will be in
use. If it is low in cycle ``t``, the table takes the marks of cycle ``t``
and of the cycles after it, up to ``MARK_RESERVE`` marks in all, however
many words each one holds and whatever ``o_busy`` does meanwhile. The drain
stages hold blocks outside the entries, so they do not count. ``MARK_RESERVE`` is a parameter of ``tkv_order_table``, set in ``tkv_top``
to the front end's count of every mark that can still arrive
once the port sees ``o_busy`` high (see the front end), which is 7. A check adds no entry, so frees need not wait for
``o_busy`` at all. The two entries on top of the reserve are working room.
An entry of one word leaves in the cycle after it arrives, so one-word marks
on every cycle use one entry, or two while an early check holds the table
port, and do not raise ``o_busy``. A batch whose blocks sit in many words
holds its entry for one cycle per word, so a run of such batches raises
``o_busy`` for as long as the drain needs. The unit test
``order_table_batches_after_busy_low`` sends ``MARK_RESERVE`` marks of 16
words from every cycle in which it sees ``o_busy`` low, starting with
batches at orders 0 to 3 two cycles apart, and the assertion
``a_no_overflow`` checks that no mark is lost.

Checks and the drain race in three ways, all of which the design resolves in
the cycle of the event.

* A passed check takes its block out of the entry or drain stage in which it
  finds it, in its own cycle, so a second free of the same block in the next
  cycle no longer finds it there and answers NOT_ALLOCATED.
* No drain is proposed to a table that a check of the same cycle looks at,
  and a drain stage writes its bits after the take-out of the same cycle, so
  a drain never writes a freed block back. The check had its early read two
  cycles before, so this costs a lone free one more cycle of the drain and
  back-to-back frees nothing. Masking the proposal with the take-out instead
  put the check lookup in front of the drain bits and made the mark buffer
  larger (``make synth-unit-tkv_mark_buffer``, 22,802 cells against 21,727)
  and left 42 ps of slack from the check to the drain bits.
* A block proposed three cycles before a check is found only in the RAM,
  where the forwarding already shows the drain's write, and the check clears
  the RAM bit.

The unit test ``order_table_take_out_races`` sweeps the cycle of the first
free over the drain of a two-entry buffer so that each of these timings
occurs, with the first free in the proposal cycle, one cycle after it and
three cycles after it, and counts them. The assertions
``a_hit_not_in_ram`` and ``a_drain_not_in_ram`` check that no block is in
the mark buffer or a drain stage and set in its table at once. They compare
the RAM word with the buffer and the stages at every check lookup and every
drain write, and a block in both would stay so until one of them reads its
word.

``i_clear`` empties the mark buffer and the drain stages and zeroes every
table, and ``o_idle`` stays low while any entry or stage is left, so the
initializer must wait for it before a clear.
``order_table_clear_with_marks`` clears a buffer that still holds marks of
48 words, also in the cycle right after the last mark, and then expects
NOT_ALLOCATED for every one of those blocks.

==================  =====  =====================================================
Port                Stage  Meaning
==================  =====  =====================================================
``i_ahead``         IS-1   Page and order of the free that fires in the next
                           cycle. The table reads every aligned order's word
``i_mark``          X2     Blocks of one allocation, all of one order
``i_check``         X1     Check and clear ``page`` at ``order``
``o_check_status``  X2     ``ST_OK``, ``ST_WRONG_ORDER`` or ``ST_NOT_ALLOCATED``
``i_clear``         --     Start clearing every table
``o_busy``          --     Registered. A clear runs, or more than two mark
                           buffer entries will be in use. ``MARK_RESERVE``
                           marks from a cycle in which it is low always fit
``o_idle``          --     Mark buffer and drain stages empty, no check or
                           drain write pending, and every table RAM reports
                           ``o_empty``
==================  =====  =====================================================

Mark buffer area
^^^^^^^^^^^^^^^^

Before the rework ``make synth-unit-tkv_mark_buffer`` (2^14 pages) gave
21,375 cells with 2,453 flops. Most of it is the entries themselves: 160
block slots of 14 bits, the load multiplexer in front of each stored bit (an
``AND3`` and an ``AO21`` per bit in the netlist), the 160 block compares of
the check lookup and the buffers that spread the check page and the mark to
them. The lookup needs every slot in parallel, so these stay. Each entry
costs about 2,100 cells, and every mark that the front end's count takes off
``MARK_RESERVE`` removes one. The rework made these cuts, which keep the
behaviour:

* The head and tail pointers are one-hot rings of ``MARK_RESERVE + 2``
  bits. The tail bit enables the entry load and the head bit selects the
  head's blocks and mask through an AND-OR, in place of the binary pointer
  compares of every entry and the 10-to-1 multiplexer of 224 bits.
* The lowest remaining block of the head is picked with a one-hot select
  (the mask AND its two's complement), in place of a priority encoder and a
  16-to-1 multiplexer of word addresses.
* The drain stages of the order table replace the old drain registers.

With them and the reserve of seven the same target gives 21,727 cells with
2,465 flops. Going from ten entries to nine should have saved about 2,100
cells, so the rings and the one-hot pick cost about 2,400 cells more than
the pointer compares and multiplexers they replaced. Binary pointers are
likely the smaller choice, but that has not been synthesized. The timing
has at least 103 ps of slack in every path group.

Split engine (``tkv_split_plan``, ``tkv_split_engine``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tkv_split_plan`` is combinational and builds a ``plan_t`` from the request,
the exact counts and the saturated capacities. The issue unit instantiates
it twice, once for the head of the issue queue and once for the allocation
waiting in its issue slot, and registers the plan before the fire.
``tkv_split_engine`` takes the fired plan into X1 from that register, drives
``i_pop_n`` and ``i_tail`` of every map, captures the popped entries, and in
X2 hands the marks to the order table and writes the response. A plan that
does not fit touches no map and answers ``ST_NO_SPACE``.

In X1 the popped entries are captured in order-``k`` numbering into 31
positions: 16 blocks taken at ``k``, 8 at ``k+1``, 4 at ``k+2``, 2 at ``k+3``
and one from any higher order. Each group is a segment, and segment ``d``
holds ``2^d`` parts per block. Where each of the 16 response entries comes
from depends on the plan alone, so X1 also works it out, beside the pops:
the segment starts are running sums of the takes, and entry ``e`` takes the
block at position ``(e - start) >> d`` of the last segment that starts at or
below ``e``, plus the part number ``(e - start) mod 2^d``. This layout is
registered as a one-hot select per entry. X2 is then an AND-OR of at most 31
captured blocks and a shift by ``k`` for the page, so the marks and the
response leave X2 through a short path. The mark buffer's check against the
mark of its own cycle and the slot write both sit behind it in the same
cycle.

The split tail cannot wait for X2, because it enters the queues in the same
cycle as the pops. Its last popped block is therefore read straight from the
queue registers. Every order picks its last popped entry with its own take as
a binary mux select, and ``src_order`` then picks one order, so the tail
leaves X1 about 0.7 ns after the clock at the slow corner (unit run of
``make synth-unit-tkv_split_engine ABC_AREA=0``).

For example, a batch of 5 at order 0 with one free block at order 0 (page 7)
and the rest at order 2 (block 3) takes 1 block at order 0 and 1 at order 2.
The segment starts are 0, 1, 1, 5 and 5, so entry 0 is page 7 and entries 1
to 4 fall in segment 2 as parts 0 to 3 of block 3, which are pages 12 to 15. Nothing is
left over, so no tail is inserted.

The response slots (``tkv_rsp_slots``) store the pages of a write only when
its count is nonzero, and mask the pages at and beyond the count on the way
out. Free responses and early errors carry no pages, so they never reach the
page registers, and the slot write is a one-hot AND-OR of the writers.

Coalescing engine (``tkv_coalesce``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tkv_coalesce`` takes a fired free into X1 and sends the check and the buddy
probes, ``((page >> m) ^ 1)`` at every order ``m`` from the free's order to
MAX_ORDER-2. In X2 the probe answers are patched with the X3 updates of the
free one stage ahead (rule 2), and the merge depth ``d`` is the first order
whose buddy is not free, or MAX_ORDER-1. In X3 a passed check removes the
buddy at every order from the free's order to ``d-1``, inserts ``page >> d`` at
order ``d``, reports the count change and writes ``ST_OK``. The count change
(``merge_t``) carries the removed and inserted orders as masks, so the issue
unit does not decode them. A failed check changes nothing and writes its
status and an error record.

Issue unit (``tkv_issue``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

The issue unit holds the exact free count of every order and the capacity of
every order in its own blocks, saturated at 16. The head of the issue queue
moves into a one-entry issue slot, and every operation fires from the slot,
at most one per cycle and in queue order. An allocation is planned while it
is the head (PL) and fires from the slot (IS) with the plan registered there.
Planning and firing are two stages because together they do not fit in one
cycle: the plan on counts corrected by the merge of the same cycle, followed
by the queue, free and busy tests into ``o_op_pop``, missed the clock by
741 ps from the initializer's block input to ``o_op_pop`` in ``make
synth-unit-tkv_issue``, with a quarter of the period on every port. With the
slot the same target meets the clock in every path group (see the figures
below).

PL and IS
^^^^^^^^^

In PL the lookahead planner plans the allocation at the head of the issue
queue as if the allocation in the slot fired in this cycle. The head moves
into the slot when the slot is empty or its operation fires, and the
lookahead plan is registered with it. An allocation that stays in the slot is
planned again every cycle by a second planner, the refresh planner, on the
counts of that cycle, and its registered plan is replaced by the new one.
Both planners are instances of ``tkv_split_plan``, which also gives the
orders that receive a split tail and the orders from the requested order to
``read_top``.

A free moves into the slot in the same way, without a plan, and fires from
there one cycle later at the earliest. Its early read reaches the maps and
the order table in the cycle in which it moves in, and a free that stays in
the slot is read again in every cycle in which it can fire next: its maps
are calm and no walker bubble holds it. The read is decided one cycle
earlier, in IS-2, and registered in the issue unit with one copy per map
and one for the table (see "Early read two cycles ahead" under "Placed
timing"). ``free_go`` requires the read of the same free in the cycle before
(``slot_ahead_r``). A free behind an allocation that is guessed to wait is
never read, so a map's walker and pending buffer keep the leaf port while the
slot waits for them. Frees still fire back to back, because the head moves
into the slot in the cycle in which the free ahead of it fires.

=====================  ===================================================
Slot register          Contents
=====================  ===================================================
``slot_valid_r``       The slot holds an operation
``slot_free_r``        The operation is a free
``slot_op_r``          The operation, as popped from the issue queue
``plan_r``             Its plan, from the lookahead or the refresh planner
``slot_tail_r``        Orders that receive a split tail of the plan
``slot_mask_r``        Orders the plan reads, from the order to ``read_top``
``slot_stale_r``       The capacity that the plan read may be stale
``slot_proof_r``       The plan stays current through an older merge
``slot_ahead_r``       The slot's free was read at the maps in the cycle
                       before
=====================  ===================================================

The count change of the slot's plan (tails less takes) and the pops that the
queue-room rule charges to the allocation in X1 are worked out from these
registers, so the correction that the next lookahead plan needs and the X1
registers of the split engine both come from registers.

=====================  ===================================================
Signal                 Value
=====================  ===================================================
``alloc_go``           The slot holds an allocation, engine open, plan
                       current, rules 1, 3 and 4 met, capacity not stale
``free_go``            The slot holds a free, ``slot_ahead_r``, engine
                       open, no busy map from its order up
``load``               Head valid, engine open, and the slot is empty or
                       fires
``o_op_pop``           ``load``
``o_alloc_fire``       ``alloc_go``
``o_free_fire``        ``free_go``
``o_fire_op``          ``slot_op_r``
``o_fire_plan``        ``plan_r``
``o_ahead_map[m]``,    Registered copies of ``ahead_r``, the read decided
``o_ahead_table``      in the cycle before for the free that can fire in
                       the next cycle
=====================  ===================================================

Every input of ``alloc_go`` and ``free_go`` is a register or a registered
output of another unit, and ``load`` adds the head of the issue queue, so
the fire decision and ``o_op_pop`` are a few levels of logic. Rule 3 compares
the queue count of every order with a need formed from registers (the
plan's take plus the net pops of the allocation in X1, one more where X3
removes a buddy), so the queue count meets a single compare.
``o_fire_plan`` is a register output, which also shortens the split
engine's X1 paths.

``make synth-unit-tkv_issue`` (default build, 1,876 ps, a quarter period on
every port) gave these worst slacks on the RTL before the early read moved
to IS-2, which has not been run again since:

==========  =========  ===============================================
Group       WNS (ps)   Worst path
==========  =========  ===============================================
reg2reg     231.7      ``small_r`` to ``slot_mask_r``
in2reg      119.0      ``i_merge`` to ``slot_mask_r``
reg2out     139.5      ``alloc_valid_r`` to ``o_room``
in2out      250.5      ``i_merge`` to ``o_ahead``
==========  =========  ===============================================

Counts seen by the planners
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The count registers take every change one cycle late, as before: the
allocation's change from its X1 registers, and the merge from the coalescing
engine's X3. Nothing that a plan computes feeds a count register. The
planners fold in the changes that the registers do not hold yet.

=====================  ===========================  ======================
Change not yet in the  Refresh planner (slot)       Lookahead planner
count registers                                     (head)
=====================  ===========================  ======================
Merge of the free in   Folded in                    Folded in
X3
Allocation in X1       Folded in                    Folded in
Allocation in the      --                           Folded in
slot, firing now
=====================  ===========================  ======================

Each planner sees every order at one of three levels, for a merge change of
-1, 0 and +1, and the merge bits only select among them. For an order that
no allocation touches the levels are registers. For an order that the
allocation in X1 or the one in the slot touches, the levels are the
registered copy plus those allocations' changes, which come from registers
as well, so no adder follows ``i_merge``. The copy saturates at 65, so after
the takes of both allocations it is still exact up to 33, above the 17 that
a planner reads and the 33 that the wide capacity copy below reads.

``cap_r`` holds the capacity after every change up to the cycle before,
including the allocation that fired there and is in X1 now, but not the
merge of the cycle before, which ``merge_cap_r`` keeps. It is loaded from one
of two sums, with and without the change of the slot's allocation, and the
fire selects. The planners add both merges. A merge raises the capacity of
every order up to the freed one by ``2^(order-m)`` and of the orders above
it, up to the depth, by one. A saturated capacity can take a raise one cycle
late because a raise is never negative.

The refresh planner therefore reads the exact capacity, and only the
lookahead plan can miss a change, the slot's allocation, which can lower a
capacity that the plan reads. The wide copy of the capacities saturates at
32. For an order ``m`` the capacity cannot have moved below 16 when the wide
copy at ``max(m, k)`` reads 32, where ``k`` is the order of the slot's
allocation, because that allocation takes at most 16 blocks of that order
and every block there is ``2^(max-m)`` blocks of order ``m``. Otherwise
``slot_stale_r`` is set with a plan that fits (a plan that does not fit is
right whatever the allocation takes). The wide copy misses the merges too,
which only sets ``slot_stale_r`` more often. For example, with 8 free blocks
at order 0 and 4 at order 3, a BATCH of 4 at order 3 in the slot and a BATCH
of 16 at order 0 at the head, the wide copy at order 3 reads 4. The batch at
the head moves into the slot with ``slot_stale_r`` set, and in the next cycle
the refresh planner sees a capacity of 8 and the batch answers
``ST_NO_SPACE``. A stale capacity costs one cycle, as before the plan stage,
and never gives a wrong plan.

The initializer's block is registered at the issue unit's input and counted
one cycle later than before, which takes ``i_init_blk`` off the planners'
paths. The engine stays closed for two cycles after the last block instead
of one, which costs nothing because the initializer runs alone
(``init_runs_alone`` checks that no operation is queued meanwhile).

Keeping the registered plan current
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A plan registered in cycle ``t-1`` is fired in ``t``. Only two things can
change what it read in between, and the slot checks both in ``t``:

- the merge of a free that was in X2 in ``t-1`` and is in X3 in ``t``. The
  plan is stale when that free's order is at or below ``plan_r.read_top``,
  which rule 1 states together with the frees in X1 and X2. A free above
  ``read_top`` leaves every count the plan read as it was.
- an allocation that fired in ``t-1``. Only the slot fires, and the
  lookahead plan already counts the slot's allocation of ``t-1``, so nothing
  is missed. Its capacity effect is covered by ``slot_stale_r``.

When the check fails, the allocation stays in the slot, the refresh plan of
``t`` replaces ``plan_r``, and the allocation fires in ``t+1`` at the
earliest.

The check does not fail for a plan whose own order ``k`` held more blocks
than the request needs when it was planned (``slot_proof_r``). Such a plan
takes every block from order ``k``. A merge changes the count of ``k`` by
one at most, removing a buddy there or inserting the merged block there, so
the plan is the same whatever the merge depth. The block that the
allocation gets still comes from the queue in X1, after the free's X3
update, so it is the lowest one. This keeps an allocation right behind a
free of its order at three cycles after the free, and alternating allocation
and free at one order at four cycles a pair, as before the plan stage. The
refresh plan of ``t`` sees the merge of the free in X3, so the check fails
at most once for every older free at or below ``read_top``.
``fired_plan_is_current`` compares every fired plan, with its tail and read
masks, against a third planner fed with the exact counts and capacities.

Walker bubbles
^^^^^^^^^^^^^^

A map's refill walker can take a leaf word only in a cycle ``T`` with no
probe of that map in ``T`` or ``T-2``, and an order-0 free probes every map up
to MAX_ORDER-2. Frees fired back to back could therefore keep a map from
refilling for as long as they last, while an allocation waits at the port
for that map. The front end reports the maps that the allocation holding
the allocation turn waits for (``o_short``), and the issue unit registers
them (``hungry_r``). A free probes a hungry map when the map's order is at or
above the free's order and below MAX_ORDER-1. The issue unit counts the
early reads of frees that probe a hungry map (``starve_r``), and when a
decision presents the fifth one it holds every free that probes a hungry map
for the next three decisions (``bubble_r``). The count restarts when no map
is hungry or a bubble runs. The cycle table under "Walker bubbles" of
"Placed timing" shows the take cycle that this leaves. Every map that a held
allocation waits for thus gets a take cycle in every eight cycles at least.
A bubble holds a free for at most three decisions, and a free whose own read
started the bubble while a busy flag stopped its fire waits four cycles
after its maps are clear (``a_free_wait_bound``, ``make formal-issue``). A free behind an allocation in the slot is held by
the slot, not by the bubble. The front end also stops accepting frees that
reach such a map (see the front end), so the bubbles only matter for the few
frees accepted before the allocation was held.

What the front end sees
^^^^^^^^^^^^^^^^^^^^^^^

``o_op_pop`` pops an operation when it moves into the slot, normally one
cycle before it fires and earlier when it waits there. Up to five
operations are therefore past the port and not yet fired, four in the issue
queue and one in the slot. For the front end's port hold the issue unit
exports ``o_room``, the queue entries of every order after the allocation in
X1 and the buddies removed in X3, and ``o_stocked``, set where the queue
holds every free block of the order. ``o_room`` counts a take from the
cycle after the fire on. ``i_clear`` comes from the initializer after the
engine has drained on ``CTRL.REINIT`` and zeroes the counts, capacities, the
slot and the stage valids, so the new pool is counted from zero. ``o_idle``
stays low while the slot holds an operation, so the drain waits for it to
fire.

Requirements on other units
^^^^^^^^^^^^^^^^^^^^^^^^^^^

- The front end gives an allocation's queue claim back two cycles after it
  fires (``o_alloc_fire`` with ``o_fire_op``) and a free's claim at the end
  of its X3, not when either is popped, and counts the slot with the issue
  queue wherever it relies on the claims being empty. With a front end that
  still releases at the pop, the port accepts a batch while the one in the
  slot waits for its refill, and the batch latency behind a batch misses
  its bound.
- The mark buffer's reserve covers every allocation that can still hand
  marks to the table once ``o_busy`` was seen low (``MARK_RESERVE``, see the
  front end).
- Every free map gives ``o_queue_count`` and ``o_busy`` from registers, keeps
  the probe contract of the ordering rules with staged bank reads, and shows
  a merged insert that enters the queue in X3 in ``o_queue_count`` in the
  next cycle.
- The order table returns the check status in X2, and the coalescing engine
  gives ``merge_t`` straight from its X3 registers. If a free's X2 moved
  later, the free budget below loses that many cycles and rule 1 holds
  allocations that much longer.

Example: a free, then an allocation that needs its merged block
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Page 1 is the only free block, at order 0, and page 0 is live at order 0.
The front end accepts a FREE of page 0 in cycle 0 and an ALLOC of order 1 in
cycle 1. The free merges with page 1 and stops at order 1, because pages 2
and 3 are not free.

=====  ==========================================  ==========================
Cycle  ALLOC of order 1                            FREE of page 0
=====  ==========================================  ==========================
1      Accepted                                    Moved into the slot,
                                                   early read
2      PL, order 1 empty, no fit, ``read_top`` 9,  IS, fires
       moved into the slot
3      IS, free in X1 at order 0: waits,           X1, check and probes
       refresh still sees no fit
4      IS, free in X2: waits                       X2, depth 1
5      IS, free in X3: plan stale, waits. Refresh  X3, page 1 removed, block
       sees order-1 count 1, fits, ``take[1]`` 1,  0 inserted at order 1,
       ``read_top`` 1                              count change
6      IS, fires, block 0 in the order-1 queue     Response valid
7      X1, pops block 0
8      X2, pages 0 and 1, response written
9      Response valid, 8 cycles after acceptance
=====  ==========================================  ==========================

In an idle engine the same ALLOC would be answered in 5 cycles, so the free
delays it by 3, within the bound of 4.

Example: allocation and free alternating at one order
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The issue queue holds ALLOC, FREE, ALLOC, FREE, all at order 0, with plenty of
free blocks at order 0. Every free's order is at or below the ``read_top`` of
the next allocation, so rule 1 holds every allocation while the free ahead
of it is in X1 or X2, and the merge-proof plan lets it fire while the free
is in X3.

=====  ==========  ==========  ====  ====  ====  ======
Cycle  Queue head  Slot        X1    X2    X3    Fires
=====  ==========  ==========  ====  ====  ====  ======
0      F1          A1          --    --    --    A1
1      A2 (PL)     F1          A1    --    --    F1
2      F2          A2, waits   F1    A1    --    --
3      F2          A2, waits   --    F1    --    --
4      F2          A2          --    --    F1    A2
5      A3 (PL)     F2          A2    --    --    F2
6      F3          A3, waits   F2    A2    --    --
=====  ==========  ==========  ====  ====  ====  ======

A3 fires in cycle 8, so the pair takes four cycles, as before the plan
stage. This is the tightest pattern for throughput, and it gives 0.5
operations per cycle if the queue presents it without a break.

Budgets
^^^^^^^

The second column comes from ``make test`` on the RTL before the slot, the
third from ``make -C dv test-small``, ``test-mid`` and ``test-chain`` with
the slot and a front end that keeps an allocation's claim until after its
fire. Each entry is the worst figure of any test of that build.

=================================  ==============  ======================
Bound                              Before (small,  With the slot (small,
                                   mid, chain)     mid, chain)
=================================  ==============  ======================
Allocation, 20 cycles              7, 12, 11       8, 14, 14
Batch, 20 cycles                   6, 9, 11        7, 15, 14
Batch behind a batch, 20 cycles    6, 11, 13       7, 15, 15
Free, 2*MAX_ORDER+8                5 of 16, 13 of  6 of 16, 13 of 28,
                                   28, 13 of 16    16 of 16
Delay of an allocation by a free,  3, 3, 3         3, 3, 3
4 cycles
Cycles per accepted request,       2.84, 1.50,     3.83, 1.55, 1.76
at most 2                          1.59
Alternating allocate and free,     0.334, 0.622,   0.251, 0.619, 0.731
at least 0.5 per cycle             0.701
=================================  ==============  ======================

Every allocation pays the PL cycle once, and a free pays one cycle in the
slot when it enters an empty issue queue. Allocations that follow
allocations still fire back to back, because the lookahead plan counts the
allocation in the slot, and frees fire back to back through the slot. The
free bound at MAX_ORDER 4 has no margin left in the chain build
(``test_batch_not_starved``). The small build has one stream with two
response slots, so every cycle of latency costs it throughput, and its
throughput rows stay listed known misses, now further below the bound.

Front end (``tkv_frontend``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The front end grants at most one stream per cycle with a registered ready, so
a request granted in cycle ``g`` is accepted in ``g+1``. Requests with a
decode error (``ST_BAD_REQUEST``, ``ST_BAD_RANGE``, ``ST_MISALIGNED``) are
answered from the front end and never enter the engine. Each stream keeps
RSP_SLOTS slots as a ring, so its responses leave in acceptance order.

The per-stream holds, the turn owner, its wait mask and the free-starve test
read registers only, so no path runs from ``i_req_valid`` through the
accepted request's claim and the spare room into the arbiter. The grant of a
cycle never depends on that cycle's acceptance through the claim arithmetic:
the request accepted in cycle ``t`` was present at the port in ``t-1``, so
its claim is already in a register in ``t``. Only the two lone-stream grants
below read ``i_req_valid`` and a short decode of the payload.

Registered state
^^^^^^^^^^^^^^^^

``dec_r[s]``
  The decode of stream ``s``'s payload of the previous cycle: its need at
  every order (``need_of``, 5 bits per order), whether it takes the
  allocation turn (ALLOC or BATCH, with or without a decode error), whether
  it enters the engine, and the masks of the orders it touches and of the
  orders where it can remove a buddy. It is loaded in every cycle.
``known_r[s]``
  ``i_req_valid[s]`` was high in the previous cycle and stream ``s`` was not
  accepted in it. Because the payload holds while valid is high
  (``interface.rst``), ``known_r[s]`` implies that the request is still
  valid and that ``dec_r[s]`` is its decode. Reset clears it.
``claim_r[j]``
  Queue entries at order ``j`` claimed by accepted requests, as today, but an
  allocation's claim is released two cycles after it fires from the issue
  slot instead of one cycle after its pop (a registered copy of the fired
  need), and a free's claim is released at the
  end of its X3 instead of X2. Both follow the room register below by one
  cycle, and both keep ``i_op_pop`` off the claim adders.
``spare_r[j]``
  ``o_room[j]`` of the issue unit less the claims after this cycle's changes,
  ``o_room - claim_nxt``, registered. It includes the request accepted in the
  cycle before. It is saturated at -17, which holds every request as surely
  as any lower value, so it fits in six bits.
``stocked_r[j]``
  ``o_stocked[j]`` of the issue unit, registered.
``wait_r``
  The orders that the allocation holding the turn waited for in the previous
  cycle: its short mask (``o_short``) and the busy maps it touches, ORed
  into the register for as long as the same request holds the turn, and
  cleared when it is accepted or loses the turn. In every cycle with
  ``i_accept_en`` low it is frozen, so a REINIT's rebuild, which keeps every
  map busy, adds nothing to it and no order of the wait comes back. A registered copy of the
  turn owner tells that the same request still holds it, because a request
  can only change after a cycle in which its stream is not known. A separate
  bit records that it waited for the order table. The free-starve test reads
  it. ``o_short`` to the issue unit stays the current short mask.
``stalled_r[s]``
  Stream ``s``'s oldest response was valid and not taken in the previous
  cycle, which the turn rule reads instead of ``i_rsp_ready``.
``outstanding_r[s]``
  As today. The slot test no longer adds the release of the current cycle,
  so a slot that is freed in ``t`` is granted from ``t+1``.

The order table's ``o_busy`` and the maps' ``o_busy`` are register outputs
and are read as they are.

The hold of a cycle ``t``
^^^^^^^^^^^^^^^^^^^^^^^^^

The request in acceptance is the one of the stream with ``ready_r`` and
``i_accept_en``. Its claim ``acc_claim[j]`` is ``dec_r`` of that stream
(one-hot select, registers only), or, after a repeat grant, ``dec_r`` of the
repeat-accepted stream one cycle later (see below). The room left at order
``j`` is ``spare_r[j] - acc_claim[j]``. The stream in acceptance takes no
part in the holds and the turn, because its own claim is already in
``acc_claim``. For every other stream ``s`` with ``known_r[s]``:

- ``short[s][j]``: ``need[s][j] != 0``, ``!stocked_r[j]`` and the need is
  above the room left;
- ``hold[s]``: the request enters the engine and a map it touches is busy,
  or it takes the turn and the order table is busy, or ``short[s]`` is not
  zero, or it is a FREE that can remove a buddy (and so probes) at an order
  of ``wait_r``, or it is a FREE entering the engine while ``wait_r`` has its
  table bit. Every free's check reads order table 0 early, and a mark drain
  is proposed only in a cycle without such a read, so frees in every cycle
  would keep the table busy and the turn owner waiting for as long as they
  last;
- the turn owner is the first stream from ``alloc_turn_r`` with
  ``known_r``, the turn flag of ``dec_r`` and a free slot or no stalled
  response (``stalled_r``). Only it may be granted an allocation. Its
  ``short`` is ``o_short`` of this cycle, which the issue unit registers, and
  with its busy maps it is registered as ``wait_r``.

A stream is eligible when it is known, not held, has a free slot and its turn
rule allows it, and the issue queue has room (counted without the pop and
with the request in acceptance assumed accepted). The round-robin
arbiter picks one. It keeps its priority as a mask of the streams above the
last grant, so the grant is a lowest-set-bit select with no index decode, and
the turn pointer is kept the same way.

A new request is therefore decoded in the cycle in which it appears and is
granted at the earliest in the next, so it is accepted two cycles after its
valid rises instead of one. Two exceptions keep a lone stream fast, both only
while no other stream's ``i_req_valid`` is high, so no waiting stream is
passed and the fairness rule does not apply:

- *Lone fresh grant.* A stream that is valid, not known and alone is granted
  in the cycle its valid rises if its slot and the queue room allow it, no map at or
  above its order is busy, the table is not busy for an allocation, a FREE
  can remove no buddy at an order of ``wait_r``, and its block count is at
  most ``fit[order]``. ``fit`` is, per order ``k``,
  the largest batch at ``k`` whose need fits ``spare_r - acc_claim`` (or a
  stocked queue) at every order at or above ``k``, saturated at 16, computed
  from registers only. Only the op decode, the order mux and a 5-bit compare see the
  fresh payload. A BATCH with a count above 16 fails the compare and is
  granted from its decode a cycle later, which answers it BAD_REQUEST just
  the same. An allocation granted so moves the turn pointer. The
  accepted request's claim is ``dec_r`` in its acceptance cycle, like any
  other.
- *Repeat grant.* A stream accepted in ``t`` on a grant that was not a
  repeat keeps its ready for ``t+1`` while no other stream is valid, nothing
  is busy, every order has 16 spare entries after the accepted request or
  is stocked, a response slot of the stream is still free after the request
  accepted in ``t``, and the issue queue with the request in acceptance
  holds at most three. Sixteen entries are the most any request takes at one order,
  so the unknown next request does not wait inside for the walker, with one
  exception. A stocked order counts as never short, and a FREE in flight
  whose insert pushes the last entry of a full, stocked queue out to the
  bitmap leaves that order one block short, which the FREE's claim does not
  cover. A request then waits inside for the refill (11 to 13 cycles instead
  of 5 to 7 in ``test_lone_batch_behind_free_insert``), within its latency
  bound. The claim of a FREE in acceptance counts although the FREE takes a
  queued block only when its buddy is free and queued, so with a full queue
  the repeat after a FREE is refused where the interface would give it.
  Leaving the claim out gave that repeat, but then a merging FREE delayed a
  batch taken on the repeat by 7 to 11 cycles, past the 4 cycles that a free
  may delay an allocation. The cycle
  ``t+1`` that accepts it grants nothing, because its claim is not known
  yet. In ``t+2`` ``dec_r`` of that stream holds the accepted request's
  decode: it is ``acc_claim`` of ``t+2`` and joins ``claim_r`` at the end of
  ``t+2``. If the stream did not present a request in ``t+1``, nothing is
  charged. A repeat is never repeated. The turn pointer moves past the
  stream on a repeat, because the request is not known when it is granted.

``fit`` takes the smallest of the ten per-order limits in a balanced tree,
because a chain through the orders was the longest path of the unit. A repeat
stream that presents nothing in ``t+1`` leaves that cycle open to a fresh
grant of another stream, which needs every other valid low and so cannot
meet a repeat acceptance.

A lone stream therefore takes one request every two cycles on fresh grants,
and two every three cycles where repeats are given.

The holds select ``acc_claim`` by ``ready_r`` alone and charge it to
``claim_r`` only when ``i_accept_en`` is high, so a cycle in which the
enable drops the ready holds requests one cycle longer and the enable stays
off the arbiter's path. ``make synth-unit-tkv_frontend`` (2^20 pages, 10
orders, 8 streams, RSP_SLOTS 2, a quarter period on every port) meets the
clock on every path group:

===========  ==========  =============================================
Path group   WNS (ps)    Worst path
===========  ==========  =============================================
reg to reg   +341.1      ``ready_r`` to ``turn_above_r``, 43 cells
in to reg    +463.9      ``i_map_busy`` to ``turn_above_r``
reg to out   +474.0      ``ready_r`` to ``o_short``
in to out    +659.7      ``i_accept_en`` to ``o_req_ready``
===========  ==========  =============================================

The unit has 36,541 cells and 6,544 flops, the response slots of its eight
streams included. These figures are for the unit alone, and the whole design
has not been synthesized again on this RTL.

Cycles added
^^^^^^^^^^^^

All of them lie before acceptance, so the front end adds nothing to the
latency bounds, which count from acceptance:

- a request that rises while another stream is valid waits one cycle more
  for its decode (two cycles from valid to acceptance);
- a refill or an insert that ends a hold is seen one cycle later
  (``spare_r``, ``stocked_r``), and so is an allocation's take, whose claim
  is kept one cycle longer;
- a freed response slot is used one cycle later, so a request holds its slot
  for its latency plus two cycles;
- a held allocation's frees stay held one cycle longer after it leaves
  (``wait_r``), and a stream that stalls its responses loses its turn one
  cycle later;
- after a repeat the next grant waits one cycle.

The delay of an allocation by a free and the free latency are set in the
issue unit and the engines. The aggregate throughput is checked against the
slot turnaround above in ``interface.rst``.

Staleness of the hold inputs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The inputs are at most one cycle old. A stale input may only hold a request
longer, with the two exceptions marked below, which carry a bound.

==================  ========  ===============================================
Input               Age       Why it is safe
==================  ========  ===============================================
``dec_r``           exact     The payload holds while valid is high
``acc_claim``       exact     The accepted request was present a cycle before
``claim_r``         exact     Charged at acceptance, released only once the
                              room register counts the take or the remove
``spare_r`` (room)  1 cycle   Room falls only by takes of allocations and by
                              buddy removes in X3. Both are still claimed
                              until the cycle after the room shows them, so
                              ``spare_r`` is never above the true spare.
                              Refills and inserts show a cycle late, which
                              only holds a request a cycle longer
``stocked_r``       1 cycle   Falls only when a free's X3 insert at that
                              order goes to the bitmap. That free is older
                              than the request, and today's unregistered bit
                              misses it in the same way while the free is in
                              the issue queue, X1 or X2. (a)
``wait_r``          1 cycle   A free granted in the cycle in which the turn
                              owner starts to wait gets in. (b)
``stalled_r``       1 cycle   The turn passes one cycle later. Other streams
                              wait one more cycle, no request waits inside
map, table busy     exact     Register outputs
slot count          1 cycle   A freed slot is used a cycle later
==================  ========  ===============================================

(a) An allocation admitted on a stocked order can need one block more than
the queue then holds only when older frees inserted into the bitmap of a full
queue. It then waits inside for one refill of that order, as it can today.
(b) At most one free per order that the turn owner starts to wait for is
accepted that probes that order. Its claim drains by its X3 and its evictions
by the map's drain, so it delays the turn owner by its free latency and one
drain at most, which the port-hold bound in ``interface.rst`` covers. Once an
order is in ``wait_r`` it stays there until the owner is accepted, so no
later free probes it.

Example
^^^^^^^

Stream 0 presents an ALLOC of order 0 in cycle 10, stream 1 a FREE of order
0 in cycle 10, order 0 has 2 spare entries and is not stocked, and the turn
pointer is at stream 0.

=====  ==================================================================
Cycle  What happens
=====  ==================================================================
10     Both valid, neither known, two streams valid so no lone grant.
       ``dec_r`` loads both decodes
11     Both known. Stream 0 owns the turn, need 1 against 2 spare, not
       held. The free is not held (``wait_r`` is 0). Round robin grants
       stream 0
12     Stream 0 accepted, ``acc_claim[0]`` is 1. The free, which checks
       no room, is granted (it will claim 1 at orders 0 to MAX_ORDER-2)
13     Free accepted. ``spare_r[0]`` now counts the ALLOC's claim; stream 0
       presents a BATCH of 2 at order 0 (valid since 13)
14     Batch known: spare 2 - 1 (ALLOC) - 1 (free) = 0, short at order 0.
       It owns the turn, ``o_short`` bit 0 is set. A FREE of order 0 on
       stream 1 presented in 14 is known in 15 and held by ``wait_r``
       from then on
...    The ALLOC fires (its claim leaves two cycles after the fire), the free
       passes X3, the walker refills, and the batch is granted in the
       first cycle in which ``spare_r`` shows 2, and accepted in the next
=====  ==================================================================

Free claims and free holds
^^^^^^^^^^^^^^^^^^^^^^^^^^

Every allocation claims its worst-case need at every order at acceptance
(``ceil(N / 2^(j-k))`` for ``j-k`` up to 3 and one above) and gives it back
two cycles after it fires from the issue slot. Every free claims one entry at each order from
its own to MAX_ORDER-2, one for each buddy it can remove, and gives it back
at the end of its X3, when ``spare_r`` starts counting the removes through
``o_room``. The claims are empty whenever the issue queue, the issue slot,
the fired-need register and the frees in X1 to X3 are. ``CLAIM_W`` covers
four queued batches, one in the slot, one fired, one in acceptance and three
frees (7 * 16 + 3 = 115, seven bits).

While frees keep coming their claims alone can keep a batch short, so a FREE
that can remove a buddy at an order in ``wait_r`` is held until the turn
owner is accepted. The same holds a free off a busy map that the owner
waits for, so the map drains without new probes or evictions. Already accepted frees drain by their X3, no new probes of
that map arrive, and the walker refills it. A FREE never waits for the order
table, because a check adds no mark.

Fairness
^^^^^^^^

ALLOC and BATCH requests, with or without a decode error, take turns in a
round-robin order of their own. The turn pointer moves past every stream
granted an allocation. Only the turn owner can be granted one, so a held
owner holds every other allocation while FREEs of other streams still go.
Every other stream takes its turn at most once before the pointer reaches a
waiting stream, so from the cycle after the waiting stream first presents
(when it becomes known) until its acceptance at most NUM_STREAMS-1
allocations of other streams are accepted. An acceptance in the first cycle
was granted before the request was seen and is not counted. The assertion
starts counting one cycle after valid rises. A stream whose oldest response
was valid and not taken in the previous cycle loses its turn.

A grant whose ready is dropped by ``i_accept_en`` in the next cycle, when a
CTRL.REINIT write stops acceptance, was never taken. The turn pointer then
goes back to its value from before that grant (``turn_before_r``), so the
granted stream keeps its turn across the rebuild, and so does the arbiter's
own pointer (``above_before_r`` in ``tkv_rr_arb``), so the stream also keeps
its place among the FREEs.

The mark buffer's reserve
^^^^^^^^^^^^^^^^^^^^^^^^^

The table's ``o_busy`` is read unregistered. If it is low in ``t``, the
allocations that can still hand marks to the table from ``t`` on are the
ones in X2, X1 and the issue slot in ``t``, and at most four that are in the
issue queue, in acceptance or granted in ``t``, because the queue-room rule
counts the request in acceptance and the repeat grant is given only with
room for it. That is seven, so the order table is built with
``MARK_RESERVE`` 7 and a buffer of 9 entries. A registered copy of
``o_busy`` would add one more.

Requirements on the issue unit
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

- ``o_room`` counts the take of an allocation popped in cycle ``c`` from
  ``c+1`` on and the removes of a free in its X3, as today. If the plan stage
  moves the take one cycle later, the two release delays above grow by the
  same amount (one parameter, ``POP_TO_X1``).
- ``o_room`` and ``o_stocked`` come from registers through at most the
  current adder and compare; the front end registers them.
- ``o_short`` is registered by the issue unit as today (``hungry_r``), and
  the walker bubble keeps its rule.

Response slots (``tkv_rsp_slots``)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Only the split engine writes pages. The page registers of a slot have that
one writer and are loaded on its write with a nonzero count; the decode and
merge writers reach only the status and the count. Each slot keeps one bit,
``pages_r``, set by a page load and cleared by any other write. The head
select of the pages uses ``head == j && pages_r[j]`` as its one-hot term, so
a response without pages reads zero without masking each entry by the count.
Entries at and beyond the count are zero because the split engine selects
nothing for them (``tkv_split_engine``). The per-entry count compare and the
three-writer AND-OR on 320 page bits per slot go away; what remains per
stream is a load enable per slot and one AND-OR over the slots per page bit.
Assertions check in every simulation that no other writer writes a nonzero
count and that the split engine writes no page at or beyond its count.
``make synth-hier-pnr`` reports the cells of ``tkv_rsp_slots``. Alone with
two slots (``make synth-unit-tkv_rsp_slots``) it has 3,403 cells and 680
flops and meets the clock with +1,561.8 ps between registers, +1,120.7 ps
from an input and +1,069.5 ps to an output.

The default of RSP_SLOTS follows NUM_STREAMS (``interface.rst``,
Performance), up to 6 slots for one stream, so ``TKV_SLOT_W`` grows to 3 and
the range of RSP_SLOTS to 1 to 8. A one-stream build keeps more slots but
has no other stream's rings, so its slot flops stay below those of the
eight-stream default.

Initializer (``tkv_init``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

After reset the initializer clears every RAM, then walks the pool in address
order and emits, one every two cycles, every maximal aligned block that
avoids the reserved ranges. It starts watching ``i_busy`` four cycles after
the clear pulse, so every map and the order table must raise ``o_busy``
within four cycles of ``i_clear``. Each emitted block is inserted into its
map through the X3 update port and counted by the issue unit. When every map
and the order table are idle, ``o_done`` rises, and with it the front end's
acceptance enable.

The ranges are latched whenever the walk is not running. We clip each one to
the pool first: a range with a count of zero or a base at or beyond
NUM_PAGES becomes the empty range at NUM_PAGES, and an end past the pool
(the 33-bit sum of base and count) is cut to NUM_PAGES. A walk step then
compares the current page with every range. If some range covers the page,
the walk jumps to that range's end. Otherwise the block is the largest order
to which the page is aligned and that no range starting ahead of the page
reaches into. Overlapping ranges cost one extra jump each, and a range that
covers the whole pool ends the walk at once with an empty pool. For example,
with ranges (64, 40) and (100, 50) the walk jumps from page 64 to 104 and
then to 150, where it emits page 150 at order 1.

A re-initialization starts with ``i_start``, which the register block raises
in the access cycle of the CTRL.REINIT write. ``o_done`` falls at the end of
that cycle, so ``o_req_ready`` is low from the next cycle. Requests accepted
up to then still run. The initializer waits until ``i_idle`` has been high
for five cycles in a row, because the idle flags are registered and one
acceptance in the cycle of the write shows up a cycle later. It then clears
and walks as after reset. An ``i_start`` in the middle of a walk drops the
block it holds and starts over the same way.

Register block (``tkv_regs``, ``tkv_watermark``, ``tkv_err_log``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The APB slave decodes ``i_paddr`` in the setup cycle and registers
``o_pready``, ``o_pslverr`` and ``o_prdata`` there, so the bus sees only
flops. A write is registered in the same cycle with its data and strobes and
takes effect at the end of the access cycle, which is the edge at which the
master completes the transfer. The address space is split into groups of 16
words on ``i_paddr[11:6]``: control and error log, reserved ranges, and then
the free counts, thresholds and available counts of every order. Within a
group the word index selects the register, and indices beyond NUM_RSV or
MAX_ORDER decode as unmapped.

The available count of every order comes from ``tkv_watermark``, a suffix
scan over the issue unit's free counts. Level ``L`` adds the value of order
``m + 2^(L-1)``, shifted left by ``2^(L-1)``, to the value of order ``m``,
so after ``ceil(log2(MAX_ORDER))`` levels order ``m`` holds
``count[m] + 2*count[m+1] + 4*count[m+2] + ...`` up to the top order. Each
level is one adder per order followed by a register. The sums are
``log2(NUM_PAGES)+1`` bits wide (21 at the default size), which is exact
because the free pages never exceed the pool. With one register per level,
AVAIL_m lags FREE_m by exactly ``ceil(log2(MAX_ORDER))`` cycles: 2 at
MAX_ORDER 4, 3 at 5 to 8, and 4 at 9 and 10. Every value seen in AVAIL_m is
that of one earlier cycle's counts, never a mix of two. WMARK_STATUS compares the scan's output registers with
the thresholds without a further register, and the LOW_WATER event is the OR
of its bits.

``tkv_err_log`` is a ring of eight records that takes up to two records per
cycle. The check error from the coalescing engine's X3 stage goes in ahead
of the decode error from the front end. A pop written in the same cycle
frees its place first, so a full log that is popped in the cycle a record
arrives keeps that record. Records that find no place are dropped and
counted, saturating at 255, and a drop in the cycle in which ERR_DROPPED is
cleared still counts as one. The storage is not reset, and the head reads as
zero while the log is empty.

IRQ_STATUS sets a bit in every cycle that has its event, and a W1C write
clears only the bits with no event in that cycle. ``o_irq`` is a register
loaded with the OR over the bits set in both IRQ_STATUS and IRQ_ENABLE, so
it follows them by one cycle. The INIT_DONE event is the rising edge of the initializer's
``o_done``, after reset and after every REINIT.

CTRL.REINIT reads 1 from the write until ``o_done`` rises again, so it
reads the same as STATUS.INIT_BUSY after a REINIT. A write of 1 while it
reads 1 is ignored. A REINIT written during the initialization that follows
a reset is taken and restarts it. A write to a single-bit control (CTRL,
IRQ_STATUS, IRQ_ENABLE, ERR_DROPPED, ERR_POP) acts only when ``i_pstrb``
bit 0 is set, because all of their bits live in byte 0.

Software sees the map through ``sw/include/tkv_regs.h``, which holds every
address, field position and mask and the constant reset values. It is written
by hand from the register table in the interface specification.

The unit testbench in ``dv/unit/regs`` runs the register block alone against
the register table at three builds (``make unit-regs``). It reads every word
of the address space, writes every RO and unmapped word, checks random strobes
on the RSV, WMARK and IRQ_ENABLE registers and byte 0 on the single-bit
controls, the lag and value of AVAIL_m against a sum written from the table,
threshold compares at 0, at the value and either side of it and above
``NUM_PAGES >> m``, the order, drops and saturation of the error log, and the
interrupt and REINIT sequencing.

Area by unit
------------

Cells of each unit without its submodules, from ``make synth-hier-pnr`` at
2^14 pages and 8 streams. A unit with several
instances is given with the sum over them. The hierarchical run keeps every
module boundary, so its total of 228,040 cells is above the 198,589 of the
flat ``make synth-pnr``. Before the rework the free queues took 64,030
cells, the response slots 57,445, the pending buffers 19,478 and the mark
buffer 21,257.

==========================  =========  ========  ========  ======
Unit                        Instances  Cells     Flops     Macros
==========================  =========  ========  ========  ======
``tkv_free_map``            10         41,153    2,716     0
``tkv_free_queue``          10         32,168    1,720     0
``tkv_rsp_slots``           8          27,282    5,440     0
``tkv_mark_buffer``         1          19,896    2,219     0
``tkv_bank_ram``            22         18,518    3,288     0
``tkv_split_engine``        1          14,070    754       0
``tkv_issue``               1          13,686    937       0
``tkv_free_pending``        10         12,851    1,195     0
``tkv_frontend``            1          10,938    907       0
``tkv_refill_walker``       10         5,558     383       0
``tkv_watermark``           1          5,200     600       0
``tkv_order_table``         1          4,852     271       0
``tkv_init``                1          4,148     541       0
``tkv_regs``                1          3,513     499       0
``tkv_free_levels``         10         3,375     324       0
``tkv_err_log``             1          3,315     490       0
``tkv_split_plan``          2          2,693     0         0
``tkv_ram``                 10         1,622     76        12
``tkv_fifo``                1          1,242     221       0
``tkv_coalesce``            1          1,189     169       0
``tkv_top``                 1          681       0         0
``tkv_rr_arb``              1          90        8         0
==========================  =========  ========  ========  ======
