Tilefish-KVPA microarchitecture
===============================

Tilefish-KVPA keeps the free state in one free map per order and the allocated
state in one order table, and runs every accepted request through a short
in-order engine pipeline. The front end accepts at most one request per cycle
and holds at the port any request that would otherwise wait inside the engine.
The issue unit moves the head of its queue into a one-entry issue slot and
fires at most one operation per cycle from there, in acceptance order. Once
fired, an operation moves through the split engine or the coalescing engine
with a fixed timing and never stalls. Every micro-op therefore reaches a free
map or the order table in acceptance order, and the issue slot is the only
place inside the engine that decides to wait.

What is seen at the ports and registers is specified in ``interface.rst``, and
this page describes how the design meets it. Every unit runs on ``i_clk`` with
a synchronous active-low reset, widths and structures come from ``tkv_pkg``,
and a block index is always given in the numbering of its own order
(``page >> order``).

Block diagram
-------------

::

   i_req[s] --> front end --> issue queue --> issue slot --+--> split engine -------+
   o_rsp[s] <-- (registered   (4 entries)     (plan, fire, +--> coalescing engine --+
                port holds,                    counts,                              |
                round robin,  <----- slot writes -----------------------------------+
                response slots)                early reads)                         |
                                                               micro-ops, in order  |
                        +-----------------------------------------------------------+
                        v
        free map [0 .. MAX_ORDER-1]            order table
        (sorted queue, pending buffer,         (allocated bitmaps,
         bitmap, summary levels, walker)        mark buffer, drain stages)
                        ^                           ^
                        +------- initializer -------+
   APB4 <--> register block <-- free counts, errors, status
   o_irq <--+  (watermarks, error log, interrupt, reserved ranges, REINIT)

Engine pipeline
---------------

The stages are named after the cycle in which an operation occupies them. An
allocation is planned in PL, while it is the head of the issue queue, and moves
into the issue slot at the end of that cycle. It fires from the slot in IS with
the plan registered in PL, so no plan arithmetic sits in front of the fire
decision. A free needs no plan. It moves into the slot in the same way, and its
early read reaches the maps and the order table in the cycle before it fires
(IS-1).

=====  ===================================  ===================================
Stage  Allocation and batch                 Free
=====  ===================================  ===================================
PL     Head of the issue queue. Planned on  Head of the issue queue, moved into
       the counts that every older          the slot. Early read at the maps
       operation leaves, and moved into     and the table when it fires in the
       the slot                             next cycle (IS-1)
IS     In the slot. Fires when its          In the slot. Fires one cycle after
       registered plan is current and no    its early read unless a map from
       wait rule holds it, and is planned   its order up is busy
       again otherwise
X1     Queue pops and split tails in every  Order-table check, and a buddy
       map of the plan                      probe at every order from the
                                            free's order to MAX_ORDER-2
X2     Pages assembled, marks handed to     Check status and probe answers
       the order table, response written    return, answers patched with the
       to the slot                          older free's X3 updates, merge
                                            depth computed
X3     none                                 Buddy removes and merged insert,
                                            count change, response written to
                                            the slot
=====  ===================================  ===================================

An allocation accepted in cycle ``a`` is planned in ``a+1``, fires in ``a+2``
at the earliest, and its response is valid at the port in ``a+5``. A free
accepted in ``a`` into an empty issue queue has its early read at the maps in
``a+1``, fires in ``a+2`` and is answered in ``a+6``. An operation that is
already queued behind another loses none of these cycles, so allocations behind
allocations and frees behind frees fire one per cycle.

Ordering rules
~~~~~~~~~~~~~~

A free map sees at most one X1 micro-op in a cycle (a pop with its optional
tail insert, or one probe) and one X3 update. The X3 update is the older one
and is applied first. A probe presented in cycle ``c`` answers in ``c+1``
whether the block is free after every micro-op presented up to and including
cycle ``c``. The issue unit keeps the following rules, so the maps and the
order table need no global knowledge. Every rule is evaluated in IS, on the
plan registered in the slot.

1. An allocation fires only when no free in X1, X2 or X3 has an order at or
   below ``read_top``, the highest order that the registered plan reads. While
   the free is in X1 or X2 its merge depth is unknown. In X3 the depth is known
   but the registered plan was made without it, so the allocation is planned
   again in that cycle, with the merge folded in, and fires in the next one. A
   plan that is proof against the merge (``slot_proof_r``, see the issue unit)
   fires in the free's X3 directly. A free above ``read_top`` holds nothing,
   because its merge changes no count that the plan reads and only raises
   capacities.
2. Frees fire back to back. A free in X2 whose probes were presented one cycle
   after an older free's probes can miss only that free's X3 updates, which
   reach the maps in the younger free's X2. The coalescing engine applies them
   to its probe answers: a buddy that the older free inserts counts as free,
   and one that it removes as not free. A free two or more cycles behind
   presents its probes in or after the older free's X3 and needs no patch.
3. An allocation fires only when every map it pops from will hold enough queue
   entries in X1. The issue unit compares the registered plan's takes with the
   registered queue count, less the net pops of the allocation in X1, and with
   a buddy removed in X3 counted as gone from the queue.
4. A busy map holds only the operations that touch it. An allocation touches
   the maps from its order to ``read_top``, a plan that does not fit touches
   none, and a free touches every map from its order up. A map that keeps
   ``o_busy`` low absorbs every micro-op of the following four cycles. The
   order table never holds an operation inside the engine, because the front
   end holds allocations at the port while the table's ``o_busy`` is high, and
   a free adds no mark.

Here is rule 2 at work. Pages 1 and 3 are free at order 0, pages 0 and 2 are
live at order 0, and the order-2 block at page 4 is live. Free A of page 0
merges with page 1 and stops at order 1, because its order-1 buddy (pages 2 and
3) is not free. In its X3 it removes page 1 at order 0 and inserts block 0 at
order 1. Free B of page 2 probes page 3 at order 0, block 0 at order 1 and
block 1 at order 2.

- Back to back, B probes in A's X2, so map 1 answers that block 0 is not free.
  In B's X2, A's insert of block 0 at order 1 matches B's order-1 probe and the
  engine patches the answer to free. B removes page 3 and block 0 at order 1
  and inserts block 0 at order 2, which is pages 0 to 3, as a free of page 0
  and then of page 2 must leave.
- One cycle apart, B probes in A's X3, so map 1 already answers free for block
  0, and there is nothing to patch.

A check arriving at the order table in the same cycle as a mark is younger than
the mark, because the mark comes from the X2 stage of an older allocation. A
free's probe in X1 sees every pop and tail of an allocation that fired one
cycle earlier, because those were applied in that allocation's X1. An
allocation in X1 and a free in X3 never share an order, because the allocation
fired while the free was in X2 only if the free's order is above ``read_top``.

Budgets
~~~~~~~

These are the cycle counts that the pipeline is built to. The bounds are those
of the interface ("Performance"), and the measured figures are in the README.

============================  ==============================  =============
Case                          Budget                          Bound
============================  ==============================  =============
ALLOC or BATCH, idle engine   answered 5 cycles after         20
                              acceptance
ALLOC behind a FREE it reads  fires 3 cycles after the free   delay of 4
                              with the proof bit and 4
                              without, a delay of 3
FREE, empty issue queue       answered 6 cycles after         2*MAX_ORDER+8
                              acceptance
FREEs or ALLOCs back to back  one fire per cycle
ALLOC and FREE alternating    4 cycles a pair at one order    1 per 2 cycles
ALLOC in the slot             fires within 3 cycles once its
                              queues and maps allow it
FREE in the slot              fires within 4 cycles once no
                              map from its order up is busy
============================  ==============================  =============

Every stage holds one 64-bit find-first-set, one queue compare and shift, or
one small adder at the 533 MHz clock, never two in series. Flags and decisions
that fan out across the die are registered beside their consumers: the early
read copies, the reset and clear copies, the busy flags and the refill register
of every free map.

Stream front end (``tkv_frontend``, ``tkv_port_hold``)
------------------------------------------------------

The front end grants at most one stream per cycle with a registered ready, so a
request granted in cycle ``g`` is accepted in ``g+1``. At acceptance it takes a
slot in the stream's response ring (``tkv_rsp_slots``). A request with a decode
error (BAD_REQUEST, BAD_RANGE or MISALIGNED) is answered into that slot at
once, with a record for the error log, and never enters the engine. Every other
request is pushed into the four-entry issue queue (``tkv_fifo``), whose head
and second entry the issue unit reads.

The grant of a cycle reads registers only. Every stream's payload is decoded
into ``dec_r`` in the cycle it is presented, and the request accepted in cycle
``t`` was present in ``t-1``, so its claim is already in a register in ``t``.
No path runs from ``i_req_valid`` through the claim arithmetic into the
arbiter. Only the two lone-stream grants below see the fresh payload, through a
short decode.

The front end is two modules, split at the payload decode. ``tkv_frontend``
grants, accepts and answers: the arbiter and the turn, the lone grants, the
one-hot select of the accepted request, the issue queue, the response rings,
the decode error record and the idle flag. ``tkv_port_hold`` decides what may
be granted: it registers every stream's decode, keeps the claims, the spare
room, the stocked flags and the stocked limit of every order, works out the
hold of every known request, the orders that the turn owner waits for and the
lone-grant tables, and says whether a repeat may be given. Every rule that
reads the claims is in ``tkv_port_hold``, and every rule that reads a grant,
the valids or the slot counts is in ``tkv_frontend``. The owner is computed in
the front end from ``o_turn`` and fed back, a path from register to register
through the turn with no loop.

===================  ==========================================================
Port hold port       Meaning
===================  ==========================================================
``i_req_*``          Payload of this cycle, with ``i_req_ok`` when it decodes
                     without error
``i_acc_select``     One-hot stream whose claim is in acceptance
``i_acc_charged``    The claim in acceptance is charged
``i_owner``          Stream that owns the allocation turn
``o_turn``           Per stream, ``dec_r`` takes the turn, and with
                     ``o_enters`` enters the engine
``o_hold``           The known request of the stream must wait
``o_fresh_ok``       The fresh payload of the stream may be granted alone
``o_repeat_ok``      Any next request could go ahead
===================  ==========================================================

====================  ========================================================
Register              Contents
====================  ========================================================
``dec_r[s]``          Decode of the payload of the previous cycle: claim per
                      order, turn, enters the engine, orders touched, orders
                      where a buddy can be removed
``known_r[s]``        Valid and not accepted in the previous cycle, so
                      ``dec_r[s]`` is the decode of the request now valid
``ready_r``           The grant of the previous cycle, one-hot
``repeat_r``          That grant is a repeat
``claim_r[j]``        Claims that the room does not count yet
``spare_r[j]``        ``i_room[j]`` less the claims, saturated at -17
``stocked_r[j]``      ``i_stocked[j]``, the queue holds the whole order
``wait_r``            Orders that the turn owner waited for
``wait_table_r``      The turn owner waited for the order table
``turn_above_r``      Streams above the last allocation grant, the turn
``stalled_r[s]``      Oldest response valid and not taken in the cycle before
``outstanding_r[s]``  Requests accepted and not yet taken
====================  ========================================================

``o_req_ready`` is ``ready_r`` ANDed with ``i_accept_en``. A spare of -17 holds
every request as surely as any lower value, so six bits suffice.

The hold of a cycle
~~~~~~~~~~~~~~~~~~~

The request in acceptance is the stream with ``ready_r``, or after a repeat the
stream that the repeat accepted one cycle earlier. Its claim ``acc_claim`` is
that stream's ``dec_r`` through a one-hot select, and the room left at order
``j`` is ``spare_r[j] - acc_claim[j]``. The claim is charged to ``claim_r``
only when ``i_accept_en`` is high, but the holds count it either way, which
keeps the enable off the arbiter's path and only holds a request one cycle
longer. For every other stream that is known:

- It is short at order ``j`` when it is an allocation with a claim at ``j``,
  the order is not stocked and the claim is above the room left.
- It is held when a map that it touches is busy, when it is an allocation and
  the order table is busy or a map from its order up, below the top order,
  shows ``o_busy_soon`` high, when it is short anywhere, when it is a FREE that
  can remove a buddy at an order of ``wait_r``, or when it is a FREE and
  ``wait_table_r`` is set. Every free's check reads order table 0 early, and a
  mark drain is proposed only in a cycle without such a read, so frees in every
  cycle would otherwise keep the table busy for as long as they last (review
  row U2).
- The turn owner is the first stream from ``turn_above_r`` that is known,
  presents an ALLOC or BATCH, and has a free slot or no stalled response. Only
  the owner may be granted an allocation. Its short orders go out as
  ``o_short``, and its short, busy and busy-soon orders collect in ``wait_r``
  for as long as the same request holds the turn. The bits fall one cycle after
  it leaves, and they are frozen while ``i_accept_en`` is low, because the
  rebuild of a REINIT keeps every map busy and clearing them would let an order
  of the owner's wait come back (review row W6).

A stream is eligible when it is known, not held, has a free slot, its turn rule
allows it, and the issue queue has room, counted without the pop and with the
request in acceptance taken as accepted. Nothing is granted in a cycle that
accepts a repeat, because the repeat's claim is not known yet. ``tkv_rr_arb``
picks one eligible stream. It keeps its priority as a mask of the streams above
the last grant, so the grant is a lowest-set-bit select with no index decode,
and the turn is kept the same way.

Lone grants
~~~~~~~~~~~

A request that rises while another stream is valid is accepted two cycles after
its valid rises at the earliest. Two grants keep a lone stream faster, and both
need every other ``i_req_valid`` low, so no waiting stream is passed.

*Fresh grant.* A stream that is valid, not known and alone is granted in the
cycle its valid rises when its slot and the queue room allow it, no map from
its order up is busy, an allocation finds the table not busy and no map from
its order up below the top order about to turn busy, a FREE can remove no buddy
at an order of ``wait_r`` and ``wait_table_r`` is clear, and its block count is
at most ``fit[order]``. ``fit[k]`` is the largest batch at order ``k`` whose
need fits the room left, or an open order (see "Stocked limit"), at every order
from ``k`` up, saturated at 16. It comes from registers only, and the per-order
limits meet in a balanced tree rather than a chain. The fresh payload sees only
the op decode, the order select and a 5-bit compare. A BATCH with a count above
16 fails the compare and is granted from its decode a cycle later, which
answers it BAD_REQUEST just the same.

*Repeat grant.* A stream accepted in ``t`` on any other grant keeps its ready
for ``t+1`` while it is still valid and alone, every order has at least 16
entries of room left after the request in acceptance or is open, no map or
table is busy and no map below the top order is about to turn busy, a response
slot is still free after that request, and the issue queue with that request
holds at most three. Sixteen entries are the most any request takes at one
order, so the unknown next request cannot wait inside for the walker. A FREE in
acceptance counts its claim, because the front end cannot know whether it will
take a queued buddy. Without it a merging FREE could take a queued block from a
batch accepted on the repeat and delay it by more than 4 cycles (review row
W5), so a FREE into a full queue with more blocks in the bitmap is followed by
no repeat, as the interface states. The request accepted on the repeat is
charged in ``t+2``, when its decode is in ``dec_r``. A repeat is never
repeated, and the turn moves past the stream on a repeat, because the request
is not known when it is granted.

Claims
~~~~~~

Every allocation claims its worst-case need at every order at acceptance,
``ceil(N / 2^(j-k))`` for ``j-k`` up to 3 and one entry above, and gives it
back two cycles after it fires. Every free claims one entry at each order from
its own to MAX_ORDER-2, one for each buddy it can remove, and gives it back at
the end of its X3 (review row T8). Both are released in the cycle after
``i_room`` first counts the take or the remove, because ``spare_r`` sees
``i_room`` one cycle late. The claims are empty whenever the issue queue, the
slot, the fired allocation and the frees in X1 to X3 are (``a_claim_empty``).
``CLAIM_W`` covers four queued batches, one in the slot, one fired, one in
acceptance and three frees (7 * 16 + 3 = 115, seven bits).

For example, stream 0 presents an ALLOC of order 0 and stream 1 a FREE of order
0 in cycle 10, order 0 has 2 spare entries and is not stocked, and the turn is
at stream 0. Both are decoded in 10 and known in 11, where stream 0 owns the
turn and is granted. It is accepted in 12, while the FREE is granted, and the
FREE is accepted in 13 with a claim of one entry at every order it probes. A
BATCH of 2 that stream 0 presents in 13 is known in 14, sees a spare of
``2 - 1 - 1 = 0`` at order 0, is short there, and sets bit 0 of ``o_short`` and
``wait_r``, so a FREE of order 0 that stream 1 presents in 14 is held from 15.
The batch is granted in the first cycle in which ``spare_r`` shows 2 again,
after the ALLOC's take, the FREE's X3 and the walker's refill.

Every input of the hold is at most one cycle old, and a stale input may only
hold a request longer. ``spare_r`` is never above the true spare, because room
falls only by the takes of allocations and by buddy removes in X3, and both
stay claimed until the cycle after the room shows them. Refills, inserts and
freed response slots show one cycle late. ``stocked_r`` falls only when an
older free's X3 insert at that order goes to the bitmap, which the stocked
limit below keeps from surprising an allocation. There is one exception. A free
granted in the cycle in which the turn owner starts to wait gets in, which
delays the owner by one free latency and one drain at most, and ``H`` in
``interface.rst`` covers it.

Stocked limit
~~~~~~~~~~~~~

A stocked queue holds every free block of its order, but a FREE that is already
accepted can still insert below the last entry of a full queue and push that
entry out to the bitmap, after which another FREE's merge can take a queued
block away. An allocation granted on the stocked flag alone would then wait in
the issue slot for the walker, and every FREE behind it with it (review row
W10). For every order ``j`` the port hold therefore keeps:

====================  =========================================================
Register              Contents
====================  =========================================================
``inserts_r[j]``      FREEs in flight whose order is at or below ``j``, charged
                      and released like their claims
``headroom_r[j]``     ``16 - o_room[j]`` less the FREEs in flight at or below
                      ``j`` before this cycle's release. Resets to -1
``limit_r[j]``        17 (16 at the top order) less the claims before this
                      cycle's release of a FREE's claim, saturated like
                      ``spare_r``
====================  =========================================================

Both count a FREE through its X3, one cycle longer than the claims that
``spare_r`` reads, because in the cycle after the X3 ``o_room`` does not yet
show the FREE's insert. The issue unit's ``o_stocked`` is also low in every
cycle with a merged insert at its order, so ``stocked_r`` is low in that cycle,
and the two rules cover each other (review rows Y1 and Y2).

A FREE inserts exactly one block, at its merge depth, so ``inserts_r[j]``
bounds the inserts that can still reach order ``j``. A stocked order is open,
with room for any request, only while ``headroom_r[j]`` also covers the FREE in
acceptance. Then no insert can meet a full queue, nothing is pushed out, and
the queue still holds every free block when the allocation pops. Otherwise its
room is ``limit_r[j]`` less the claim in acceptance. After the first push the
queue is full, and every block that later leaves it is a buddy remove or a pop
that holds a claim, except the pushing FREE's own claim, which that FREE cannot
use at the order where it inserts. An order that is not stocked keeps the room
rule. A request held by the limit is short there, sets ``o_short`` and joins
``wait_r`` like any short request. The hold on ``o_busy_soon`` keeps an
allocation out that would otherwise be admitted just before a map turns busy
with evictions and then wait in the slot for the drain. The flag covers only
the two cycles after the grant, and FREEs accepted before the allocation can
still evict after that, so a FREE queued behind the allocation can still wait
for a drain (review row Y3, open). Closing it needs each map's pending count at
the port.

Here is the case of row W10 on the small build. The order-0 queue holds 16
blocks, every free block of the order, from 129 up to 1153, and pages 66, 67
and 128 are live.

==================  ===========================================================
Cycle               What happens
==================  ===========================================================
``a``               ``FREE(0, 67)`` accepted. Order 0 is stocked with 16
                    queued, ``inserts`` is 1 and the limit 16
``a+1`` or ``a+2``  ``FREE(0, 128)`` accepted, and the limit is 15
``a+2`` on          A BATCH of 16 at order 0 presents and is held, short at
                    order 0 with ``fit[0]`` 15
X3 of both FREEs    1153 is pushed out and 129 removed. The order is no longer
                    stocked, and its room is 15
then                The walker brings 1153 back, the room reaches 16, and the
                    batch is granted and accepted
acceptance + 5      The batch is answered as in a quiet engine
==================  ===========================================================

Nothing changes from acceptance on. A request that could have waited inside for
a pushed block waits at the port instead, within ``H``, whose ``L_old`` covers
the older requests' claims, ``R`` the refill and the drain term the wait on
``o_busy_soon``. A FREE does not queue behind an allocation that waits for a
refill, and behind one that waits for a drain only in the case of row Y3. The
limit holds only large requests behind FREEs into nearly full stocked queues,
and allocations while a map below the top is about to turn busy.

Fairness
~~~~~~~~

ALLOC and BATCH requests, with or without a decode error, take turns in a
round-robin order of their own, and the turn moves past every stream granted an
allocation. Only the owner can be granted one, so a held owner holds every
other allocation while FREEs of other streams still go, and at most
NUM_STREAMS-1 allocations of other streams are accepted while a stream waits
(``a_fair_acceptance``). A stream whose oldest response was left waiting in the
previous cycle loses its turn, so its own backpressure never stalls another.

A grant whose ready is dropped by ``i_accept_en`` in the next cycle, when a
CTRL.REINIT write stops acceptance, was never taken (``grant_dropped``). The
turn then goes back to its value of the cycle before (``turn_before_r``, row
U7), and so does the arbiter's own pointer (``above_before_r``, row W2), so the
stream keeps its turn and its place among the FREEs across the rebuild. Nothing
is granted or accepted while acceptance is stopped or the arbiter restores
(``a_stopped_grants_nothing``, row W8).

The mark buffer's reserve
~~~~~~~~~~~~~~~~~~~~~~~~~

The table's ``o_busy`` is a register output and is read as it is. If it is low
in ``t``, the allocations that can still hand marks to the table from ``t`` on
are the ones in X2, in X1 and in the issue slot, and at most four that are in
the issue queue, in acceptance or granted in ``t``, because the queue-room rule
counts the request in acceptance and a repeat is given only with room for it.
That is seven, so the order table is built with ``MARK_RESERVE`` 7 (review row
U5).

Every cycle that the registered decisions add lies before acceptance, so the
front end adds nothing to the latency bounds. A freed response slot is used one
cycle later, so a request holds its slot for its latency plus two cycles, which
sets the default RSP_SLOTS (``interface.rst``, "Performance").

Response slots (``tkv_rsp_slots``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each stream has RSP_SLOTS slots used in ring order. A slot is taken at
acceptance, written once by whichever unit answers (the decode, the split
engine in X2 or the coalescing engine in X3), and leaves when it is the oldest
slot and written, so responses leave in acceptance order while the engine may
answer them in any order. Only the split engine writes pages. A slot's
``pages_r`` bit is set by a page load and cleared by any other write, and the
head select uses it as its one-hot term, so a response without pages reads zero
without a compare against the count. The split engine selects nothing for
entries at and beyond the count, so they are zero too.

The front end's ``o_idle`` is ``idle_r`` ANDed with the issue queue's empty
flag of the same cycle. ``idle_r`` is loaded with "no response slot taken
before this cycle is pending in the next one", which ``tkv_rsp_slots`` gives as
``o_pending`` over the slots already in use and without the writer that answers
at acceptance (``ALLOC_WRITER``). A request accepted in ``t`` is either in the
issue queue in ``t+1`` or has its slot written at acceptance, so the flag is
the empty queue and no pending slot of the current cycle, with no lag, and the
decode of the accepted payload does not reach its register.

Issue queue and issue slot (``tkv_issue``, ``tkv_issue_count``)
---------------------------------------------------------------

The issue unit holds the exact free count of every order and the capacity of
every order in its own blocks, saturated at 16. The head of the issue queue
moves into a one-entry issue slot, and every operation fires from the slot, at
most one per cycle and in queue order. Planning and firing are two stages
because together they do not fit in one cycle: the plan on counts corrected by
the merge of the same cycle, followed by the queue, free and busy tests, would
sit in front of ``o_op_pop``. ``tkv_issue`` holds the slot, the frees in X1 to
X3, the allocation in X1, the wait decisions, the early read with its copies
and the walker bubble. Its count unit ``tkv_issue_count`` (instance
``u_count``) holds everything that follows the free counts.

Planning and the slot
~~~~~~~~~~~~~~~~~~~~~

In PL the lookahead planner plans the allocation at the head of the issue queue
as if the allocation in the slot fired in this cycle. The head moves into the
slot when the slot is empty or its operation fires (``load``), and the
lookahead plan is registered with it in ``plan_r``, with the orders that
receive a split tail (``slot_tail_r``) and the orders that the plan reads
(``slot_mask_r``, empty when it does not fit). An allocation that stays in the
slot is planned again in every cycle by the refresh planner on the counts of
that cycle, and the new plan replaces the registered one. Both planners are
instances of ``tkv_split_plan``. A free moves into the slot in the same way,
without a plan.

The count change of the slot's plan (tails less takes) and the pops that the
queue-room rule charges to the allocation in X1 are formed from the slot
registers, so the correction that the next lookahead plan needs and the X1
registers of the split engine both come from registers.

Counts seen by the planners
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The count registers take every change one cycle late, the allocation's change
from its X1 registers and the merge from the coalescing engine's X3, and
nothing that a plan computes feeds a count register. Both planners fold in the
merge in X3 and the allocation in X1, and the lookahead planner also the slot's
allocation, which fires as the head moves in.

The count unit holds the exact counts, the levels that the planners read, the
saturated and wide capacities, the capacity raise of the merge in X3, and the
``o_room`` and ``o_stocked`` flags of the port hold. Because the counts change
only from registers, and the slot only selects between levels loaded with and
without its own change, every signal that crosses the boundary is a register of
``tkv_issue`` or a planner input. The signed count change of one order is the
package type ``count_delta_t``.

===================  ===  =====================================================
Count unit port      Dir  Contents
===================  ===  =====================================================
``i_init_*``         in   The initializer's block of the cycle before
``i_merge``          in   Merge of the free in X3
``i_fired_*``        in   The allocation in X1: the orders it changes
                          (``alloc_hit_r``), its count change, takes and tails
``i_slot_*``         in   The allocation in the slot: it waits, it fires
                          (``alloc_go``), the orders it reads, its count change
``i_queue_count``    in   Queue entries of every map
``o_count``          out  ``count_r`` (``o_free_count``), and ``o_count_next``
                          after this cycle's changes, for the assertions
``o_refresh_count``  out  Planner inputs, with ``o_look_count``, ``o_plan_cap``
                          and ``o_big`` (``big_r``)
``o_room``           out  The port hold's ``o_room`` and ``o_stocked``
===================  ===  =====================================================

``count_never_wraps``, ``count_within_pool`` and ``stocked_is_exact`` sit in
the count unit beside the logic that they check. The assertions that compare a
planner input or a fired plan with the exact counts stay in ``tkv_issue``,
because the cycle in which each must hold is a property of the slot, and they
read the counts through ``o_count_next``.

A planner reads a count only up to 17, one above a batch, and sees every order
at one of three registered levels, for a merge change of -1, 0 and +1, so the
merge bits only select and no adder follows ``i_merge``. ``level_*_r`` serve an
order that the allocation in X1 leaves alone, and ``fire_*_r``, loaded a cycle
early with the slot's change whether or not the slot fires, an order where
``alloc_hit_r[m]`` is set. Each bit of ``alloc_hit_r`` drives only its own
order, so the fire decision is not on the loads of the levels. The lookahead
planner also adds the slot's change of this cycle at the orders that the slot's
plan reads. ``small_r`` is the count saturated at 65, still exact up to 33
after the takes of the allocations in X1 and in the slot.

``cap_r`` holds the capacity after every change up to the cycle before,
including the allocation that fired there and is in X1 now, but not the merge
of that cycle, which ``merge_cap_r`` keeps. It is loaded from one of two sums,
with and without the change of the slot's allocation, and the fire selects. The
planners add both merges. A merge raises the capacity of every order up to the
freed one by ``2^(order-m)`` and of the orders above it, up to the depth, by
one, and a saturated capacity can take a raise one cycle late because a raise
is never negative (review row R9).

The refresh planner therefore reads the exact capacity, and only the
lookahead plan can miss a change, the slot's allocation, which can lower a
capacity that the plan reads. A wide copy (``big_r``) tells whether a
capacity is at least 32. An order ``m`` cannot have dropped below 16 when the
wide copy at ``max(m, k)`` is set, where ``k`` is the order of the slot's
allocation, because that allocation takes at most 16 blocks there. Otherwise
a plan that fits moves into the slot with ``slot_stale_r`` set, waits one
cycle and is planned again (review row T10). For example, with 8 free blocks
at order 0 and 4 at order 3, a BATCH of 4 at order 3 in the slot and a BATCH
of 16 at order 0 at the head, the wide copy at order 3 is not set. The batch
at the head moves in with ``slot_stale_r``, and in the next cycle the refresh
planner sees a capacity of 8 and the batch answers NO_SPACE.

The initializer's block is registered at the issue unit's input and counted one
cycle later, which keeps ``i_init_blk`` off the planners' paths.

Keeping the registered plan current
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A plan registered in ``t-1`` fires in ``t``. In between, only the merge of a
free that moved from X2 to X3 can change what it read, and only when that
free's order is at or below ``plan_r.read_top``, which rule 1 states together
with the frees in X1 and X2. An allocation that fired in ``t-1`` is already
counted by the lookahead plan, and its effect on the capacities is covered by
``slot_stale_r``. When the plan is stale, the allocation stays in the slot, the
refresh plan of ``t`` replaces ``plan_r``, and it fires in ``t+1`` at the
earliest.

A plan whose own order ``k`` held more blocks than the request needs when it
was planned (``slot_proof_r``) takes every block from order ``k``. A merge
changes the count of ``k`` by one at most, so the plan is the same whatever the
merge depth, and such a plan fires in the X3 of the free ahead of it. The block
that the allocation gets still comes from the queue in X1, after the free's X3
update, so it is the lowest one. This keeps an allocation right behind a free
of its order at three cycles after the free (review row U4).
``fired_plan_is_current`` compares every fired plan, with its tail and read
masks, against a third planner fed with the exact counts and capacities.

Fire
~~~~

``alloc_go`` is set when the slot holds an allocation, the engine is open, the
capacity is not stale and rules 1, 3 and 4 let it go, with ``slot_mask_r`` as
the maps it touches. ``free_go`` is set when the slot holds a free that was
read at the maps in the cycle before (``slot_ahead_r``), the engine is open and
no map from its order up is busy. ``load``, which is also ``o_op_pop``, is set
when the head is valid, the engine is open and the slot is empty or fires.
Every input of the two fire terms is a register or a registered output of
another unit, and ``load`` adds only the head of the issue queue, so the fire
decision and ``o_op_pop`` are a few levels of logic. Rule 3 compares the queue
count of every order with a need formed from registers (the take plus the net
pops of the allocation in X1, one more where X3 removes a buddy), so the queue
count meets a single compare. ``o_fire_op`` and ``o_fire_plan`` are the slot
registers themselves. The engine is closed during a clear and while the
initializer's block is in the input register or was there in the cycle before.

Once its queues hold its takes and no map that it touches is busy, an
allocation waits at most 3 cycles, for the frees ahead of it. Once no map from
its order up is busy, a free waits at most 4, the extra cycle being a walker
bubble that holds its read (``a_alloc_wait_bound``, ``a_free_wait_bound``,
``make formal-issue``).

Early read
~~~~~~~~~~

Every free map below the top order and the order table read the word of a
free's probe and check two cycles before them (see the storage), so the issue
unit presents the page and order of the free that fires in the next cycle. We
decide that read one cycle earlier still, in IS-2, register it in ``ahead_r``,
and give every map and the order table its own registered copy, which reaches
them in IS-1. The decision therefore leads the probe by three cycles, and the
issue unit must tell in ``t`` which free will fire in ``t+2``.

In every cycle ``t`` the issue unit knows what the slot will hold in ``t+1``:
the head if it moves in, the slot's own operation if it stays, or nothing. It
guesses whether that operation fires in ``t+1`` and picks the read:

- If the slot's next operation is a free that will not fire in ``t+1``, the
  read is for that free (``ahead_slot_r`` set).
- If the slot will be empty in ``t+1``, or its operation is guessed to fire
  there, the read is for the head of the issue queue of ``t+1``, if that is a
  free.
- Otherwise nothing is read. A free behind an allocation that is guessed to
  wait is never read, so the walker and the pending buffer that the allocation
  waits for keep the leaf port (review row U1).

The head of ``t+1`` is the entry behind the head (``i_op_next``) when the head
moves in and another entry is queued, the head itself (``i_op``) when it does
not move, and otherwise the request that the front end pushes at the end of
``t`` (``i_push_op``), so a free that meets an empty issue queue is read in the
cycle after its acceptance. A read goes out only when every map from the free's
order up is calm and no walker bubble holds the free.

A map is calm in ``t`` when its ``o_busy`` is low, a guess that it stays so for
two more cycles, or when its ``o_busy_soon`` is low, a promise that ``o_busy``
is low in ``t+1`` and ``t+2``. The promise ends a wait for a busy map without a
lost cycle: the read goes out in the cycle in which ``o_busy`` falls and the
free fires in the next.

For a free in the slot, the guess of its fire is the fire rule one cycle early:
the read of ``t`` is for it and every map from its order up is calm. For an
allocation the guess takes each term of ``alloc_go`` in ``t+1`` from the
registers of ``t``:

======  ==================================  ==================================
Term    Allocation that stays               Allocation moving in, which has no
                                            plan yet
======  ==================================  ==================================
Rule 1  A free in X1 at or below            A free firing now or in X1 at or
        ``plan_r.read_top``, or one in X2   below its order, or one in X2
        there without ``slot_proof_r``      there without the proof bit that
                                            moves in with it
Stale   Low, as after a refresh             Taken as low
Rule 3  ``take`` against ``i_queue_count +  Taken as met
        i_refill``, less the pops in X1
        and a buddy removed in X3, and one
        more at every order that the free
        in X2 probes
Rule 4  Every map of ``slot_mask_r`` calm   The map of its own order calm
======  ==================================  ==================================

``i_refill`` is each map's ``o_refill``, set when the refill register is
appended in that cycle.

A wrong guess either way is safe, because the fire reads only its own registers
and never fires a free without its read. A guess that an operation waits when
it fires costs the free behind it one cycle, and a guess that it fires when it
waits presents a read that no probe follows, which costs only that cycle of the
leaf port (see the free map). While an allocation waits in the slot, only three
things make the guess of "fires" wrong: the first cycle after it moved in, a
merge of an older free that changes its plan, and an eviction of an older free
that raises a busy flag. At most three frees are older than it and in X1 to X3
when it moves in, and no free fires while it waits, so it costs at most seven
such reads, all within four cycles of its moving in (``a_wasted_reads_bound``,
``a_wasted_reads_early``).

Each copy of the read is its own ``always_ff`` process with ``(* keep *)``,
because synthesis would merge copies that load the same decision. The copy of
map ``m`` (``g_ahead[m]``) is valid only for a free at or below order ``m``,
holds only the page bits of order-``m`` blocks, and is a constant 0 at the top
order (``a_ahead_copies_match``).

Walker bubbles
~~~~~~~~~~~~~~

A map's walker can take a leaf word only in a cycle ``T`` with no probe of that
map in ``T`` or ``T-2``, and an order-0 free probes every map up to
MAX_ORDER-2, so frees fired back to back could keep a map from refilling while
an allocation waits at the port for it. The issue unit registers the front
end's ``o_short`` as ``hungry_r``. ``starve_r`` counts the reads of frees that
probe a hungry map, and when a decision presents the fifth one, ``bubble_r`` is
set to 3 and the next three decisions hold every free that probes a hungry map.
The count restarts when no map is hungry or a bubble runs (review row T9).

If the fifth read is decided in ``d``, it reaches the maps in ``d+1`` and its
free fires in ``d+2`` and probes in ``d+3``. A take proposed in ``d+4`` then
sees no read and no probe, and in its nominal cycle ``d+6`` no probe and no
update, so it is confirmed. A map that a held allocation waits for thus gets a
take cycle in every eight. The front end's hold keeps new frees that probe such
a map out of the engine, but frees already past the port can still make more
than one starving read in one wait, so the bubble stays as a backup of the hold
(review row W4). No top-level test starts it. The issue unit's testbench
(``dv/unit/issue``) puts ``tkv_issue`` behind a four-entry issue queue, feeds
it only frees whose checks fail, so that no count changes, and checks every
decision against a model of the rule. With one hungry map and order-0 frees
back to back, the reads run five in every eight decisions.

What the front end sees
~~~~~~~~~~~~~~~~~~~~~~~

``o_op_pop`` pops an operation when it moves into the slot, so up to five
operations are past the port and not yet fired. For the port hold the issue
unit exports ``o_room[m]``, the queue entries of order ``m`` after the
allocation in X1 and less a buddy removed in X3, and ``o_stocked[m]``, set
where the queue holds every free block of the order (``stocked_is_exact``).
``o_room`` counts a take from the cycle after the fire. An insert in X3 is not
counted, because it may land in the bitmap.

``i_clear`` comes from the initializer after the engine has drained and zeroes
the counts, capacities, slot, stage valids and early read state, so the new
pool is counted from zero. ``o_idle`` is low while the slot holds an operation
or one fired in the last four cycles, so the drain before a REINIT waits for
the slot.

Example: a free, then an allocation that needs its merged block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Page 1 is the only free block, at order 0, and page 0 is live at order 0. The
front end accepts a FREE of page 0 in cycle 0 and an ALLOC of order 1 in
cycle 1. The free merges with page 1 and stops at order 1, because pages 2
and 3 are not free.

=====  ==========================================  =========================
Cycle  ALLOC of order 1                            FREE of page 0
=====  ==========================================  =========================
1      Accepted                                    Moved into the slot,
                                                   early read at the maps
2      PL, no fit, ``read_top`` 9, into the slot   IS, fires
3      IS, free in X1 at order 0, waits            X1, check and probes
4      IS, free in X2, waits                       X2, depth 1
5      IS, free in X3, plan stale, waits. The      X3, page 1 removed, block
       refresh sees one block at order 1 and fits  0 inserted at order 1
6      IS, fires                                   Response valid
7      X1, pops block 0
8      X2, pages 0 and 1, response written
9      Response valid, 8 cycles after acceptance
=====  ==========================================  =========================

In an idle engine the same ALLOC would be answered in 5 cycles, so the free
delays it by 3, within the bound of 4.

Example: allocation and free alternating at one order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The issue queue holds ALLOC, FREE, ALLOC, FREE, all at order 0, with plenty of
free blocks at order 0. Every free's order is at or below the next allocation's
``read_top``, so rule 1 holds every allocation while the free ahead of it is in
X1 or X2, and the proof bit lets it fire while the free is in X3.

=====  ===============  ====  ====  ====  =====  ============
Cycle  Slot             X1    X2    X3    Fires  Read at maps
=====  ===============  ====  ====  ====  =====  ============
0      A1, F1 moves in                    A1     F1
1      F1, A2 moves in  A1                F1
2      A2 waits         F1    A1
3      A2 waits               F1
4      A2, F2 moves in              F1    A2     F2
5      F2, A3 moves in  A2                F2
=====  ===============  ====  ====  ====  =====  ============

A3 fires in cycle 8, so a pair takes four cycles, 0.5 requests per cycle, the
tightest pattern for throughput. The read of F2 in cycle 4 was decided in cycle
3 from A2's registered plan, ``slot_proof_r`` and the queue room, so the free
behind an allocation that fires loses nothing. In cycle 0 the decision sees
that A2 behind F1 is not a free and reads nothing.

Split engine (``tkv_split_plan``, ``tkv_split_engine``)
-------------------------------------------------------

The plan
~~~~~~~~

``tkv_split_plan`` is combinational and builds a ``plan_t`` from the request,
the counts and the saturated capacities. It plans ``N`` blocks of order ``k``
the way ``N`` single allocations in a row would take them. Order ``k`` gives up
its lowest blocks first. The remaining need ``r`` is then taken from the next
nonempty order ``j`` as ``ceil(r / 2^(j-k))`` whole blocks, capped by that
order's count, and so on upward. A batch takes at most 16, 8, 4 and 2 blocks
from orders ``k`` to ``k+3`` and one from any order above, so every share fits
in its queue, and orders from ``k+4`` up only need a nonempty flag. Every step
works from the parts still needed in front of it, which is ``N`` less a prefix
sum of the counts below it, so the steps are evaluated side by side and not in
a chain.

====================  =========================================================
Plan field            Meaning
====================  =========================================================
``fits``              The capacity at order ``k`` reaches ``N``
``order``, ``count``  Requested order ``k`` and number of blocks ``N`` (1 for
                      an ALLOC)
``take[j]``           Blocks popped from order ``j``
``src_order``         Highest order popped, or ``order`` when the plan does not
                      fit
``src_used``          Order-``k`` parts used of the last block popped there
``read_top``          ``src_order`` when the plan fits, MAX_ORDER-1 otherwise
====================  =========================================================

The last source block may be partly used. Its unused tail is the binary
decomposition of the unused parts and holds at most one block per order between
``k`` and the source order. Every one of those orders is empty at that point,
so the tail goes straight into the queues. The response lists the order-``k``
blocks in queue order, then the parts of every larger source block in address
order, block by block, which is the sequence that ``N`` single allocations
would return. ``a_plan_policy`` checks every plan against a plain model of the
policy, and ``make formal-split_plan`` proves the planner equal to the policy.

X1 and X2
~~~~~~~~~

``tkv_split_engine`` takes the fired plan into X1, drives ``i_pop_n`` and
``i_tail_*`` of every map and captures the popped entries. In X2 it hands the
marks to the order table and writes the response. A plan that does not fit
touches no map and answers NO_SPACE.

In X1 the popped entries are captured in order-``k`` numbering into 31
positions, 16 blocks taken at ``k``, 8 at ``k+1``, 4 at ``k+2``, 2 at ``k+3``
and one from any higher order. Each group is a segment, and segment ``d`` holds
``2^d`` parts per block. Where each of the 16 response entries comes from
depends on the plan alone, so X1 works it out beside the pops: the segment
starts are running sums of the takes, and entry ``e`` takes the block at
position ``(e - start) >> d`` of the last segment that starts at or below
``e``, plus the part ``(e - start) mod 2^d``. This layout is registered as a
one-hot select per entry. X2 is then an AND-OR of at most 31 captured blocks
and a shift by ``k`` for the page, so the marks and the response leave X2 on a
short path, with the mark buffer's lookup and the slot write behind it.

The split tail cannot wait for X2, because it enters the queues in the same
cycle as the pops (review row R11). Its last popped block is read straight from
the queue registers. Every order picks its last popped entry with its own take
as a binary mux select, and ``src_order`` then picks one order. The last
allocated part is page ``W = B*2^src + (used-1)*2^k``, and every order ``j``
from ``k`` to ``src-1`` where bit ``j`` of ``W`` is clear gets block
``(W >> j) | 1``.

For example, a batch of 5 at order 0 with one free block at order 0 (page 7)
and the rest at order 2 (block 3) takes one block at order 0 and one at order
2. The segment starts are 0, 1, 1, 5 and 5, so entry 0 is page 7 and entries
1 to 4 fall in segment 2 as parts 0 to 3 of block 3, which are pages 12 to
15. Nothing is left over, so no tail is inserted.

The mark carries up to 16 blocks of one order with a mask, and the order
table's mark buffer merges them per table word.

Coalescing engine (``tkv_coalesce``)
------------------------------------

``tkv_coalesce`` takes a fired free into X1 and sends the check to the order
table and the buddy probes ``(page >> m) ^ 1`` to every map ``m`` from the
free's order to MAX_ORDER-2. The top order has no buddy and is never probed.

In X2 the probe answers are patched with the X3 updates of the free one stage
ahead (rule 2), which the engine reads from its own X3 outputs. Orders below
the free's own order count as merged, so the merge depth ``d`` is a prefix AND
over the answers, the first order whose buddy is not free, or MAX_ORDER-1. In
X3 a passed check removes the buddy at every order from the free's order to
``d-1``, inserts ``page >> d`` at order ``d``, reports the count change and
writes OK into the slot. The count change (``merge_t``) carries the removed and
inserted orders as masks, so the issue unit does not decode them. A failed
check changes nothing and writes its status and an error record. The response
is written in X3, when the updates enter the maps, which is when the block is
fully coalesced for every later operation.

The order table answers in X2, and ``merge_t`` leaves straight from the X3
registers. If either moved a cycle later, the free budget would lose that cycle
and rule 1 would hold allocations that much longer.

Free map and queue (``tkv_free_map``, ``tkv_free_queue``, ``tkv_free_probe``)
-----------------------------------------------------------------------------

There is one free map per order. Every free block of the order is in exactly
one place: the sorted queue of up to 16 entries (``tkv_free_queue``), the
refill register, the walker's staging register, the pending buffer
(``tkv_free_pending``) or the leaf bitmap (review row R1). Every block outside
the queue is above every queue entry, so the queue holds the lowest free blocks
and a pop is a shift with no search and no RAM access. The map counts the
blocks outside the queue itself (``rest_r``), so it knows when everything
outside the queue is gone without reading the bitmap.

=================  =====  ==================================================
Port               Stage  Meaning
=================  =====  ==================================================
``o_queue_block``  any    Queue entries in ascending order, registered
``o_queue_count``  any    Valid queue entries, registered
``i_ahead``        IS-1   Early read of the free that fires in the next
                          cycle, qualified for this order by the issue unit
``i_pop_n``        X1     Remove the first ``i_pop_n`` queue entries
``i_tail_*``       X1     Split tail, written with a pop that empties the map
``i_probe_*``      X1     Probe of a buddy
``o_probe_free``   X2     The probed block is free
``i_upd``          X3     Insert or remove one block, from the coalescing
                          engine or the initializer
``i_clear``        any    Clear everything, acted on one cycle later
``o_busy``         any    Registered, see "Flow control"
``o_busy_soon``    any    Registered, ``o_busy`` stays low for two cycles
``o_refill``       any    The refill register is appended in this cycle
``o_idle``         any    Registered, one cycle late. Nothing pending, and
                          the queue holds the lowest ``min(count, 16)`` free
                          blocks
=================  =====  ==================================================

Queue, view and placement
~~~~~~~~~~~~~~~~~~~~~~~~~

In one cycle the queue either pops up to 16 entries through a log shifter or
takes one sorted insert or remove, never both, because a pop and an update
never meet on one map. The refill register's append goes to the back first, and
the insert, the remove, ``o_op_within`` and the eviction all work on the queue
with the appended block as its last entry, which we call the view. An insert
into a full view evicts the view's last entry, which may be the appended block
itself. The append only selects between registers at one index, so the update
block meets the view through the same compares as the queue itself. A split
tail comes with a pop that empties the queue, so it is written straight into
the first entry.

Because everything outside the view is above its last entry, a single compare
per entry tells where an update belongs:

- An insert joins the queue when some entry of the view is at or above it, or
  when the view has room and either everything outside the queue is the refill
  block or the staging is ordered and the insert lies in a word below the
  staged one (review row S3). An insert into the staged word joins the staging,
  and any other insert goes to the bitmap.
- A remove of a block in the view is a remove from the view, and an append in
  the same cycle still goes in. A remove in the staged word takes the bit out
  of the staging, and any other remove goes to the bitmap.
- An evicted block goes to the staging when it is in the staged word, and
  otherwise to the bitmap through the pending buffer (review rows S1 and S2).

For example, with the queue ending at 30 and 41 staged, a free of 34 joins the
staging and leaves it before 41, and a free of 4000 into an order with an empty
bitmap is in the queue in the cycle after its update.

The queue, the pending buffer and the map's compares keep blocks at
``BLOCK_W = log2(NUM_PAGES) - ORDER`` bits rather than the 20 bits of
``block_t``, which a hierarchical synthesis could not narrow on its own. The
ports keep ``block_t``, and ``a_block_range`` checks that the upper bits of
every incoming block are zero.

Staging and the refill register
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The walker takes a whole leaf word at a time. A take proposed in ``T-2`` and
confirmed in ``T`` loads the word into the staging register in ``T+1``, and the
RAM word is zeroed in the same cycle. The lowest block goes into the refill
register (``refill_valid_r``, ``refill_block_r``) in that cycle, is appended to
the queue in ``T+2`` while the next staged block moves into the register, and
is counted in ``o_queue_count`` in ``T+3``. The leaf search therefore ends in a
flop, and the queue sees only registers on its append input. A word still loads
in every cycle when every word holds one block, because the staging is empty
once its last block has moved into the refill register.

A loaded refill register must be appended in the next cycle whatever update
arrives, because nothing behind it can hold it. The map therefore loads it only
when the view keeps room for it after this cycle's changes, and never in a
cycle with an insert, remove or eviction on the staged word or with a tail. The
register counts in ``rest_r`` until its append. If the queue fills while blocks
are staged, the staging goes to ``S_BACK``, its word is written back in the
first cycle without another leaf write, and it is found again later. ``S_BACK``
is entered only when the queue fills, so the refill register is never loaded
then.

For example, the queue holds 15 blocks ending at 30 and leaf word 1 holds
blocks 69 and 73. In ``T+1`` the word loads, 69 goes into the refill register
and 73 stays staged. In ``T+2`` a free inserts 50, which is below 69, so it
joins the view of 16 entries and evicts 69, which goes back to the staging. The
queue now holds 16 blocks ending at 50, and the staging holds 69 and 73 and is
written back. Had the free inserted 71 instead, 71 would be above the full view
and would join the staging, while 69 is appended.

Bitmap writes
~~~~~~~~~~~~~

Every update of the coalescing engine is in the word that the same free probed
two cycles earlier. The map keeps that word (``u_probe.cache_data_r``),
corrected by every write to it since the read, and writes the update into it
directly in the next cycle without a second read. Two updates to one word in
consecutive cycles chain through the same correction. Any other bit operation
(an evicted queue entry, an insert at the top order, an insert from the
initializer) waits in the pending buffer for a read-modify-write. An evicted
block that waits there is still free state: a probe finds it, and a remove of
it cancels the pending insert.

The leaf has one write port, used in this order of priority: the zeroing of a
loaded take, a read-modify-write or direct write, and a write-back of the
staging. A direct write never meets a read-modify-write, because none is
confirmed while the probe's word is kept. A leaf write that turns a word zero
or nonzero sends one change to the summary levels.

Leaf port
~~~~~~~~~

The leaf RAM runs with ``LEAD`` 2 (see the storage), so every leaf read is
presented in cycle ``p``, two cycles before its nominal cycle ``c = p+2``, and
the port is arbitrated in ``p``. Everything else in the map works on the
nominal cycle. A probe's read is the early read of IS-1, a take is presented in
``T-2`` and a read-modify-write in ``c-2``. In ``p`` an early read comes first,
then a take, then a read-modify-write. A take or read-modify-write is proposed
only without an early read and without a probe in ``p``. The probe of ``p``
stands for the probe two cycles before the nominal cycle, and using it rather
than the early read of ``p-2`` means that an early read whose free never fires
blocks only its own port cycle. In ``c`` the proposal is confirmed under the
full rules of the nominal cycle, and one that fails is dropped, which costs
only the port cycle:

- a take needs no probe in ``T`` or ``T-2``, no update in ``T``, an empty
  staging and an empty pending buffer, so no bit operation on the taken word
  can fall between its read and its load;
- a read-modify-write needs no probe in ``c`` or ``c-2``, and below the top
  order no update in ``c``, so the placement of an update never reaches the
  leaf read address.

A map that is probed in every cycle therefore never takes a leaf word, which is
why the issue unit has walker bubbles. After its take a word's blocks join the
queue one per cycle whatever the traffic, except in cycles where an update
lands in the queue or the staging.

Here an early read meets a walker take and a pending write on one word ``w``. A
take of ``w`` is proposed in ``p-1``. Free F reads ``w`` early in ``p`` and
fires in ``p+1``, and in ``p`` an older free's X3 insert evicts a block of
``w`` into the pending buffer as entry ``e``. In ``p+1``, the take's nominal
cycle, the pending buffer is not empty, so the take is dropped and the walker
starts again from the top, while ``e`` is proposed. In ``p+2`` F's probe reads
``w`` as it is after the writes of ``p+2`` and finds ``e`` in the pending
buffer. ``e`` starts in its nominal cycle ``p+3``, which has no probe, nor has
``p+1``, and no update, and is written in ``p+4``. F's update of ``w`` arrives
in ``p+4``, the word kept from F's probe is corrected by ``e``'s write, and F's
update is written from it in ``p+5``.

Probe answers
~~~~~~~~~~~~~

A probe presented in cycle ``c`` answers in ``c+1`` whether the block is free
once every micro-op presented up to and including cycle ``c`` has been applied,
including an ``i_upd`` of cycle ``c`` for the probed block or another block of
its word. The answer is formed in ``tkv_free_probe``. In the probe cycle it
checks the queue, the refill register, the staging, the word that a take is
loading, the pending buffer and the direct write, and registers the result. In
the next cycle it answers with the leaf word of the free's early read, and the
update of cycle ``c`` overrides the answer when it is for the same block. The
word stays in the submodule's one-word cache for the free's update, and the
submodule also gives the two cache hits that the pending buffer takes and the
cached word, corrected by the leaf write of the cycle, for the direct write. So
for frees A, B and C fired in consecutive cycles, C's probe meets A's update in
its own cycle and sees it, while B's update arrives one cycle after C's probe,
and the coalescing engine patches C's answer for it (review row R2).

The map asserts the rules it relies on: a pop or tail never comes with an
update and a probe never with a pop or tail, a tail comes only with a pop that
empties the map, an insert is of a block that is not free and a remove of one
that is, nothing arrives during a clear, and a probe in ``c`` follows an early
read in ``c-2`` of the same page and order (``a_probe_after_ahead``). An early
read may come without a probe, and the top order is never probed
(``a_top_not_probed``).

Clear
~~~~~

Every map registers its ``i_clear`` port into ``clear_r`` and acts on the clear
one cycle later. ``quiet`` is ``!clear_r && !clearing_r``, and the clear of the
leaf, the summary levels, the queue and the rest count all come from
``clear_r``, so the port drives one flop and its input delay reaches neither
the placement, nor the pending buffer, nor the busy-soon flag. Nothing may
arrive at the map while ``i_clear``, ``clear_r`` or ``clearing_r`` is high, and
the busy-soon promise leaves out the cycles with ``clear_r`` high. A testbench
that drives the map alone sees the clear act one cycle after the port. In
``tkv_top`` the map copies of the clear load the initializer's
``o_clear_ahead``, one cycle ahead of ``o_clear``, so every map still clears in
the same cycle as the order table and the issue unit.

Flow control
~~~~~~~~~~~~

``o_busy`` is a register. It is high while a clear runs (``clearing_r``, which
covers the leaf and summary RAMs until they finish), and otherwise when more
than three bit operations will wait in the pending buffer after the cycle's
changes. The buffer has eight entries, so a low ``o_busy`` leaves room for
every operation that the four cycles it covers can bring (rule 4). Below the
top order the buffer drains one entry in every cycle with no update and no
probe in that cycle or two before, so it fills only when frees evict queue
entries while frees probe the map in nearly every cycle. For example, order-0
frees of even pages in descending order, one per cycle, with every odd buddy
live and a full queue, add one entry per cycle and raise ``o_busy`` after the
fourth eviction. At the top order, which is never probed, an entry may also
start in the cycle of an update, so a run of merges to the top drains one entry
per cycle.

``o_busy_soon`` is a register that is low in ``t`` only if ``o_busy`` is low in
``t+1`` and ``t+2``. It is loaded in ``t-1`` high while a clear runs in ``t``,
and otherwise from the buffer's fill level after the changes of ``t-1`` against
the threshold of ``o_busy``, with one added for an update that can arrive in
``t`` (a probe in ``t-2``), one for an update that can arrive in ``t+1`` (a
probe in ``t-1``), and one taken off when an entry proposed in the cycle before
is sure to start. The top order counts both updates. The promise holds because
every update below the top order follows a probe two cycles before, and the
initializer's inserts, which do not, never fill the buffer past two entries.
The flag resets to 1 and stays high one cycle longer than ``o_busy`` at the end
of a clear. ``a_busy_soon_promise`` checks the promise, and
``a_busy_soon_exact`` checks that below the top order the flag equals the next
cycle's ``o_busy`` in a drain without probes, which the free bound of the short
maps (MAX_ORDER 4) relies on.

The assertions of ``tkv_free_map`` keep a reference set of the free blocks,
built from the micro-ops alone, and check every probe answer, the block count
(``a_rest_covers``) and the order of the places against it.
``make formal-free_queue`` proves that the queue stays sorted without
duplicates and that no operation loses or creates a block.

Pending buffer (``tkv_free_pending``)
-------------------------------------

The pending buffer holds up to eight single-bit operations (an insert or a
remove of one block) that wait for a read-modify-write of their leaf word. A
remove that meets a pending insert of the same block, or an insert that meets a
pending remove, cancels both. An operation on the word that the map keeps from
a probe goes out as a direct write (``o_direct``), and any other takes the
lowest free entry.

In each cycle that the map allows, the buffer proposes its lowest valid entry
that is neither in flight nor cancelled in that cycle, with its read address.
Two cycles later the map confirms it and its read-modify-write starts, or the
proposal is dropped. Up to two entries are in flight, marked one-hot, and they
stay in the buffer, count for the fill level and are found by probes until
their read-modify-write starts, so the buffer still drains one entry per cycle.
A cancel drops the flight mark of its entry, so a slot that is freed and loaded
again is never started from an older proposal (review row T6). Entries are
single-bit operations, so dropping one out of order is harmless, and two in
flight on one word chain through the RAM's forwarding. Below the top order the
confirmation never comes in a cycle with a new operation, so a start does not
wait for the cancel compare. At the top order (``EXEC_WITH_OPS``) it may, and
the cancel compare masks the due entry.

``o_high`` and ``o_high_soon`` are the two compares of "Flow control" above.
Whether the map's update, its eviction or neither becomes the pending operation
is settled late in the cycle, because it depends on the queue compare, the view
count and the staging. The buffer therefore takes one input per candidate and
applies the selects last:

===================  ==========================================================
Port                 Meaning
===================  ==========================================================
``i_op_insert``      The update is an insert bound for the bitmap
``i_op_remove``      The update is a remove from the bitmap
``i_op_evict``       The update's queue insert evicts a block to the bitmap
``i_upd_block``      The update's block, compared with every entry up front
``i_upd_cached``     The update falls in the word of the probe cache
``i_evict_block``    The block that an eviction would push out, the last
                     entry of the view, compared with every entry up front
``i_evict_cached``   That block falls in the word of the probe cache
===================  ==========================================================

At most one select is high. For each candidate, and for no operation, the
buffer works out from its registered entries whether the operation cancels an
entry, enqueues or goes direct, whether it cancels the entry proposed in the
cycle before (which takes away the sure start) and, at the top order, the entry
due to start. From these and the registered level it forms both flags for every
candidate, and the selects pick one pair at the end, so the placement does not
run through a count and a compare into ``busy_soon_r``. The same selects form
the cancel vector and the enqueue. Assertions check in every cycle that at most
one select is high and that the selected flags equal the level counted from the
next valid vector.

Bitmap levels and refill walker (``tkv_free_levels``, ``tkv_refill_walker``)
----------------------------------------------------------------------------

Summary levels
~~~~~~~~~~~~~~

Summary level L holds one bit per word of level L-1, set while that word is
nonzero, and level 0 is the leaf bitmap. Every order uses as many levels as the
order-0 map needs to reach one word, so a refill reads a fixed number of words
per block. ``tkv_free_levels`` keeps every level current by read-modify-write.
A leaf write that turns a word zero or nonzero sends one change up, level 1
reads its word in the next cycle and writes it in the one after, and a level
whose own word turns zero or nonzero passes the change on. Each level takes one
change per cycle. A level of a single word is a register of its live bits (4
bits at order 0 for both 2^14 and 2^20 pages), so it never waits for a port.
Larger levels sit in the RAM wrapper with ``LEAD`` 0, and there a change read
has the port before the walker.

Walker
~~~~~~

``tkv_refill_walker`` runs while the view has room and something outside the
queue is not the refill block. It holds one word per summary level and always
works on the lowest level that still has a set bit. At level 1 the lowest bit
names the next leaf word, which the walker takes. At a higher level it names a
child word, which the walker reads, and the bit is cleared as it goes down, so
the leaf words come out in address order. When a take uses the last bit of the
level-1 word, the walker reads the next level-1 word in the same cycle. Each
held word carries only the bits that its level can set, and every cycle has
exactly one lowest-bit search per held word, all in parallel.

For example, with one free block in each of leaf words 5, 6 and 70 at 2^14
pages, the walker reads the top word, then level-1 word 0 (bits 5 and 6), takes
words 5 and 6 in consecutive cycles while it reads level-1 word 1 beside the
take of word 6, and takes word 70 in the next cycle.

The walker starts only when no set change is moving up, so the levels show
every nonzero word when it reads the top, and only with no insert pending in
the pending buffer or in a direct write. A clear change still moving up is
harmless, because the walker then reads or takes a word that has emptied and
goes on. An insert into the bitmap after the start may not be in the words that
the walker holds, so the walker keeps the lowest inserted word since its start
and never takes a word above it. Inserts reach the walker one cycle late, which
keeps the read address off the placement, and no take starts in the cycle of an
update, so every insert is checked before the next take.

A take is speculative, because the walker reads the next leaf word while the
current one is still being taken. Up to two takes are in flight between the
proposal and the load. The insert check runs at the proposal and again in ``T``
against every insert since the proposal, wherever it goes. A take that an
insert below its word kills, or that is not confirmed, drops the younger take
in flight and restarts the walker from the top, because its cursor no longer
points at the lowest block. The map also drops the walker when the view is
full, when the staging goes back to the bitmap, and when everything outside the
queue is the refill block. A dropped take costs cycles only.

The map drives the walker with ``i_start_ok``, ``i_take_ok`` and ``i_drop``,
grants its summary reads (``i_rd_grant``) and passes it the bitmap inserts of
the cycle before (``i_insert_*``), and the walker proposes takes on ``o_take``.
Its assertions check that takes and reads ascend within a walk, that no held
bit lies at or below its path, that no take is above an insert since the start,
and that a read beside a take is at level 1.

Refill time
~~~~~~~~~~~

The refill time ``R`` is the number of cycles from the walker's start until the
queue holds 16 blocks again. With one free block in every leaf word the walker
takes one word per cycle after the walk down from the top, and 16 blocks in one
leaf word come out of the staging one per cycle, so both layouts give
``R = 16 + S + 5``, where ``S`` is the number of summary levels
(``interface.rst``, "Handshakes"). With one free block in every level-1 word,
every block costs a walker read and a change read of level 1, and both use the
one port of that level, so the refill runs at two cycles per block. The front
end holds a request at the port until its blocks are queued, so the refill time
enters ``H`` and not the latency of an accepted request.

Order table (``tkv_order_table``, ``tkv_mark_buffer``)
------------------------------------------------------

The order table holds one allocated bit per block of every order, in one
``tkv_bank_ram`` with ``LEAD`` 2 per order. A mark carries up to 16 blocks of
one order and waits in the mark buffer until its bits are written. A passed
check clears the bit of its own block, so a free is judged against the table
before it changes anything, and two frees of one block can never both pass.

==================  =====  ===================================================
Port                Stage  Meaning
==================  =====  ===================================================
``i_ahead``         IS-1   Early read of the word at every aligned order
``i_check``         X1     Check and clear ``page`` at ``order``
``o_check_status``  X2     OK, WRONG_ORDER or NOT_ALLOCATED
``i_mark``          X2     Blocks of one allocation at one order, with a mask
``i_clear``         any    Empty the mark buffer and stages, clear every table
``o_busy``          any    Registered, a clear or more than two entries in use
``o_idle``          any    Registered, one cycle late. Nothing buffered, staged
                           or pending, and every table RAM reports ``o_empty``
==================  =====  ===================================================

Checks
~~~~~~

The early read makes X1 the nominal cycle of the reads. The check in X1 looks
up the mark buffer, including the mark of its own cycle, which is older, and
the first drain stage. In X2 it decides its status from that one snapshot of
every aligned order: OK when its own order's bit is set, WRONG_ORDER when
another order's bit is set, and NOT_ALLOCATED otherwise. If the bit of its own
order is in the RAM word, it clears it by writing the word back in X2. A bit
found in the mark buffer or a drain stage is taken out there instead. The RAM's
forwarding hands the write-back to a check of the same word in the cycle right
behind, whose nominal cycle is the write's (review row R5).

Deciding every order from one snapshot matters when checks meet (review rows
R10 and S6). Take a live order-2 block at page 64 and a check of (64, order 0)
followed one cycle later by a check of (64, order 2). The first check sees the
order-2 bit and answers WRONG_ORDER, and the second clears it and answers OK.
Had the first check read the other orders later, it would have found the bit
already cleared and answered NOT_ALLOCATED. In the mirror case a failed check
is followed one cycle later by the mark of a younger allocation, and the failed
check still answers NOT_ALLOCATED because the mark arrived after its snapshot.

Mark buffer and drain
~~~~~~~~~~~~~~~~~~~~~

The mark buffer is a FIFO of ``MARK_RESERVE + 2`` entries of 16 block slots.
Its head and tail pointers are one-hot rings, so the tail bit enables the entry
load and the head bit selects the head's blocks through an AND-OR. The head
drains one table word per cycle: the word of its lowest remaining block, picked
with a one-hot select (the mask AND its two's complement), with every block of
the entry in that word merged into one read-modify-write. An entry leaves when
its mask is empty, so one-word marks drain one per cycle.

A drain is proposed in cycle ``p`` only to a table that no early read takes in
``p`` and no check of ``p`` looks at. Its blocks leave the entry in ``p`` and
move into the drain stages, which hold the order, the word and the 64 bits in
``p+1``, ``p+2`` and ``p+3``. The table reads the word with nominal cycle
``p+2`` and writes it in ``p+3``, ORed with the bits of the last stage. No
check's write-back meets that write on the write port, because the check would
have read the table in ``p`` and blocked the proposal.

A check in X1 looks up the stage of ``p+1`` like an entry. The stage of ``p+2``
needs no lookup, because the check's early read took every table that the check
looks at two cycles before, so no drain of those tables was proposed in that
cycle (``a_stage_two_unseen``). A block proposed in the check's own cycle is
still found in its entry, one proposed one cycle earlier in the first drain
stage, and one proposed three or more cycles earlier in the RAM, whose nominal
read sees the drain write of that cycle. A block is thus in exactly one of the
three places at every check, and a check that finds it in the RAM clears the
RAM bit. Checks and the drain race in three ways, all resolved in the cycle of
the event (review row T1):

- A passed check takes its block out of the entry or drain stage in which it
  finds it, in its own cycle, so a second free of the same block in the next
  cycle no longer finds it there and answers NOT_ALLOCATED.
- No drain is proposed to a table that a check of the same cycle looks at, and
  a drain stage writes its bits after the take-out of the same cycle, so a
  drain never writes a freed block back. The check had its early read two
  cycles before, so this costs a lone free one cycle of the drain and
  back-to-back frees nothing.


``a_hit_not_in_ram`` and ``a_drain_not_in_ram`` check that no block is in the
mark buffer or a drain stage and set in its table at once. They compare the RAM
word with the buffer and the stages at every check lookup and every drain
write.

Flow control and clear
~~~~~~~~~~~~~~~~~~~~~~

``o_busy`` is one register, loaded with the clear and with the mark buffer's
full condition of the next cycle, so the front end and the initializer read one
flop. It rises once more than two entries will be in use. If it is low in
``t``, the table takes the marks of ``t`` and of the cycles after it, up to
``MARK_RESERVE`` marks in all, however many words each one holds and whatever
``o_busy`` does meanwhile (``a_no_overflow``). The drain stages hold blocks
outside the entries, so they do not count. ``MARK_RESERVE`` is 7, the front
end's count of the marks that can still arrive (see "The mark buffer's
reserve"). A check adds no entry, so frees never wait for ``o_busy``. The two
entries on top of the reserve are working room: one-word marks on every cycle
use one entry, or two while an early read holds the table port, and do not
raise ``o_busy``. A batch whose blocks sit in many words holds its entry for
one cycle per word, so a run of such batches keeps ``o_busy`` high for as long
as the drain needs.

``i_clear`` empties the mark buffer and the drain stages and zeroes every
table, and ``o_idle`` stays low while any entry or stage is left, so the
initializer waits for it before a clear (review row T7).

Storage and RAM wrapper (``tkv_bank_ram``, ``tkv_ram``)
-------------------------------------------------------

Every leaf bitmap, summary level of more than one word and order table sits in
a ``tkv_bank_ram`` of 64-bit words with one read port and one write port. The
caller picks one of two read timings with ``LEAD``, and the wrapper picks the
array mapping from the size.

With ``LEAD`` 0 a read presented in cycle ``t`` returns in ``t+1`` the word as
it is after every write of cycle ``t``, so a read-modify-write can read a word
in the cycle in which the previous change of the same word is written. The
summary levels use it at every size.

With ``LEAD`` 2 the address is presented two cycles before the cycle that the
read stands for, its nominal cycle. A read presented in ``t`` returns in
``t+3`` the word as it is after every write of cycle ``t+2``. Seen from the
nominal cycle this is the ``LEAD`` 0 contract unchanged, and writes are still
presented in the cycle in which they happen. Every leaf bitmap and order table
uses ``LEAD`` 2 at every size, so the free maps and the order table behave the
same in every build, and every CI build runs the logic that presents reads
early.

==============  ==========================================================
Port            Meaning
==============  ==========================================================
``i_clear``     Zero every word. No access in this cycle or during the clear
``o_busy``      Registered. A clear is running
``o_empty``     No clear is running, so the contents are final
``i_rd_*``      Read, data in ``o_rd_data`` ``LEAD+1`` cycles later
``i_wr_*``      Write a whole word
==============  ==========================================================

``o_rd_data`` is defined only in the cycle in which a read returns. A read
still in flight when a clear starts is dropped before it reaches the array, and
nothing relies on initial contents, because the initializer clears every RAM
after reset. A flop array can take a second write port (``WR_PORTS`` 2), but no
unit uses it.

Array mapping
~~~~~~~~~~~~~

=============  ==================================  ===========================
Mapping        Used for                            Clear takes
=============  ==================================  ===========================
Flops          Up to 512 bits (8 words)            The clear cycle
Register file  Up to 16 macros,                    ``min(DEPTH, M)`` cycles
               ``fakeregfile_64x64`` up to 64
               words and ``fakeregfile_128x64``
               above
Grouped grid   More than 16                        ``M + 1`` cycles
               ``fakeregfile_128x64``
=============  ==================================  ===========================

Here ``M`` is the depth of one macro, and a clear writes the same row of every
macro at once. Flops are written directly and read through a registered
address, so the write of the read cycle is in the word when it is read out. The
register file stacks its macros behind a registered row select, and its read
and write ports both work in every cycle, so no write ever waits. The only
hazard is a write to the word that is read in the same cycle, for which the
macro returns the old word, and the wrapper keeps that write in a one-word
bypass. For ``LEAD`` 2 both mappings first pass the read address and enable
through two registers and then read as above, so the bypass covers the nominal
cycle. Neither mapping can overflow, so ``o_busy`` only shows a clear.

The thresholds come from the platform's Liberty areas and LEF sizes, with the
2 um halo that the flow places around every macro. ``fakeregfile_128x64`` is
the smallest 64-bit macro per bit and has two ports, so no single-port
``fakeram`` is used. Eight words of flops, at about 0.55 um2 a bit with their
multiplexers, fall between one ``fakeregfile_64x64`` without and with its halo,
and sixteen ``fakeregfile_128x64`` with halos cover a square of about 86 um,
which a one-cycle select crosses easily.

The free map of order ``m`` has a leaf of ``(NUM_PAGES >> m) / 64`` words (at
least one), and the order table of order ``m`` has the same size. At 2^14 pages
there are two summary levels and at 2^20 pages three.

At 2^14 pages, with ``w`` for a 64-bit word:

======  ====================================  ==============  ============
Order   Leaf, and order table of that size    Level 1         Level 2
======  ====================================  ==============  ============
0       256 w, 2 x RF128                      4 w, flops      1 w
1       128 w, 1 x RF128                      2 w, flops      1 w
2 to 4  64, 32 and 16 w, 1 x RF64 each        1 w             1 w
5 to 9  8, 4, 2, 1 and 1 w, flops             1 w             1 w
======  ====================================  ==============  ============

At 2^20 pages:

======  ====================================  ==============  ============
Order   Leaf, and order table of that size    Level 1         Levels 2, 3
======  ====================================  ==============  ============
0       16,384 w, 128 x RF128, grouped        256 w, 2 RF128  4 w and 1 w
1       8,192 w, 64 x RF128, grouped          128 w, 1 RF128  2 w and 1 w
2       4,096 w, 32 x RF128, grouped          64 w, 1 RF64    1 w each
3, 4    2,048 and 1,024 w, 16 and 8 x RF128   32, 16 w, RF64  1 w each
5 to 7  512, 256, 128 w, 4, 2, 1 x RF128      8, 4, 2 w       1 w each
8, 9    64 and 32 w, 1 x RF64                 1 w             1 w each
======  ====================================  ==============  ============

RF64 is ``fakeregfile_64x64`` and RF128 is ``fakeregfile_128x64``. Arrays of 8
words or fewer are flops, and a level of one word is a register of
``tkv_free_levels``, not a RAM. At 2^14 pages the design holds 6 RF128 and 6
RF64 (``make elab-mid`` lists them), and at 2^20 pages 513 RF128 and 7 RF64
(``make elab-default``).

Grouped reads
~~~~~~~~~~~~~

At 2^20 pages the order-0 leaf is 128 macros, and a single address net to every
read pin with a 128-to-1 select back would cross most of the die twice in one
cycle. A grouped grid splits the macros into groups of 16, and each group has
its own read address register, placed with the group, and its own read data
register behind a 16-to-1 select. Only the group index and one 64-bit word per
group travel across the array, each in a cycle of its own. A grouped grid
always runs with ``LEAD`` 2. The placed timing runs stand each group in a
column of its own (``syn/macro_place.tcl``), with the free maps at the left
core edge and the order table at the right.

A read presented in ``t`` loads the address register of its group, with its
word address entering the forward chain. In ``t+1`` that register drives the
group's macros, in ``t+2``, the nominal cycle, a 16-to-1 select of their
outputs loads the group's data register, and in ``t+3`` the group select, or
the forward word if a write hit, drives ``o_rd_data``.

Writes go through one central register of address, data and enable, and reach
the macros one cycle after they are presented. A read presented in ``t``
therefore finds in the macro every write presented up to ``t-1``, and the
writes of ``t``, ``t+1`` and ``t+2`` are forwarded: the read carries a forward
register and a hit bit down its stages, and a write to its word in those cycles
loads the register and sets the hit. Writes are whole words, so the youngest
match is the word. The compares sit at the write port, away from the macros.
The clear sweep uses the central write register like any write, so it takes one
cycle more than a macro has words, and ``o_busy`` covers that cycle. This is
the extra cycle of ``C`` from 2^18 pages on in ``interface.rst``.

Here is a probe at 2^20 pages. The free of page 0xB1234 at order 0 probes its
buddy, page 0xB1235, in leaf word 11,336 (bit 53), which is address 72 of macro
88, row 8 of group 5. The free's early read in cycle 10 loads address 72 and
row 8 into group 5's register, macro 88 reads in cycle 11, its output enters
group 5's data register in cycle 12 (the probe's nominal cycle, in which a
write of word 11,336 would load the forward register instead), and in cycle 13
the word reaches the map, which answers from bit 53.

Initializer (``tkv_init``)
--------------------------

After reset the initializer pulses ``o_clear``, with ``o_clear_ahead`` one
cycle before it for the free maps' copies, waits for every RAM to finish its
clear, then walks the pool in address order and emits every maximal aligned
block that avoids the reserved ranges, one step every two cycles. Each emitted
block is inserted into its map through the update port and counted by the issue
unit. Once the last block has settled and the engine is idle, ``o_done`` rises,
and with it the front end's acceptance enable.

The initializer samples the reserved ranges once a build and holds them to its
end. The first stage of its range set-up (``rsv_live_r``, ``rsv_base_r``,
``rsv_end_r``) loads in the first cycle after reset (``rsv_fresh_r``) and in
the cycle of ``i_start``, which is the access cycle of the CTRL.REINIT write,
so a write of RSV_BASE_i or RSV_COUNT_i during a build takes effect at the next
REINIT (review row W11). The second stage loads outside the walk from the held
first stage, and each range is clipped to the pool there. A range with a count
of zero or a base at or beyond NUM_PAGES becomes the empty range at NUM_PAGES,
and an end past the pool (the 33-bit sum of base and count) is cut to
NUM_PAGES. The first cycle of a step compares the current page with every
range. In the second, if some range covers the page, the walk jumps to the end
of the lowest-numbered such range. Otherwise the block is the largest order to
which the page is aligned and that no range starting ahead of the page reaches
into, which is a compare of the gap to that range with ``2^m``. Overlapping
ranges cost one extra jump each, and a range that covers the whole pool ends
the walk at once with an empty pool. For example, with ranges (64, 40) and
(100, 50) the walk jumps from page 64 to 104 and then to 150, where it emits
page 150 at order 1.

A held block is presented in the first cycle in which ``i_busy`` is low, so
``o_blk.valid`` is one AND of two flops and nothing reaches a map that is still
clearing. The initializer's clear and block reach the maps through the top's
copies one cycle later, and ``i_busy`` and ``i_idle`` come back through the
units' registered flags and a register of the top, so the initializer counts
settle cycles of its own. It trusts ``i_busy`` from the fourth cycle after its
clear pulse (``CLEAR_CYCLES``): a pulse in ``t`` is at the units in ``t+1``,
their ``o_busy`` is high in ``t+2`` and ``engine_busy_r`` in ``t+3``. It trusts
``i_idle`` seven cycles after the end of the walk (``DRAIN_CYCLES``): the last
block presented in ``x`` is inserted in ``x+1``, and its effect on the map's
idle reaches the initializer in ``x+4``. Before a REINIT's clear it waits for
five cycles of ``i_idle`` in a row (``IDLE_CYCLES``).

A block presented in ``s`` was allowed by the busy state of ``s-1`` and is
inserted in ``s+1``, and that state covers the map up to ``s+2``, which leaves
one cycle of margin. The initializer presents at most one block every two
cycles and nothing else reaches a map during a walk, so a pending buffer never
holds more than two of its inserts.

A re-initialization starts with ``i_start``, which the register block raises in
the access cycle of the CTRL.REINIT write. ``o_done`` falls at the end of that
cycle, so ``o_req_ready`` is low from the next cycle, and requests accepted up
to then still run. The initializer waits until ``i_idle`` has been high for
five cycles in a row, because the idle flags are registered and an acceptance
in the write cycle shows up in the engine's idle AND only from the third cycle
after it. A request answered at acceptance (a decode error) never shows up
there, because its slot is written in the cycle that accepts it. The
initializer then clears and walks as after reset. The register block raises
``i_start`` only while ``o_done`` is high, so a re-initialization always
starts from ``INIT_DONE`` on an engine that the last build left idle. The initializer still takes ``i_start`` in any state and
drops the block it holds, and its unit test restarts it in the clear and in
the walk, but no such start reaches it inside the block.
``interface.rst`` ("Reset and initialization") gives the resulting times
exactly.

Register block (``tkv_regs``, ``tkv_watermark``, ``tkv_err_log``)
-----------------------------------------------------------------

The APB slave decodes ``i_paddr`` in the setup cycle and registers
``o_pready``, ``o_pslverr`` and ``o_prdata`` there, so the bus sees only flops.
A write is registered in the same cycle with its data and strobes. The address
space is split into groups of 16 words on ``i_paddr[11:6]``: control and error
log, reserved ranges, and then the free counts, thresholds and available counts
of every order. Within a group the word index selects the register, and indices
beyond NUM_RSV or MAX_ORDER decode as unmapped. A write to a single-bit control
(CTRL, IRQ_STATUS, IRQ_ENABLE, ERR_DROPPED, ERR_POP) acts only when ``i_pstrb``
bit 0 is set, because all of their bits live in byte 0.

The available count of every order comes from ``tkv_watermark``, a suffix scan
over the issue unit's free counts. Level ``L`` adds the value of order
``m + 2^(L-1)``, shifted left by ``2^(L-1)``, to the value of order ``m``, so
after ``ceil(log2(MAX_ORDER))`` levels order ``m`` holds
``count[m] + 2*count[m+1] + 4*count[m+2] + ...`` up to the top order. Each
level is one adder per order followed by a register. The sums are
``log2(NUM_PAGES)+1`` bits wide, which is exact because the free pages never
exceed the pool (review row R7). AVAIL_m lags FREE_m by exactly
``ceil(log2(MAX_ORDER))`` cycles (2 at MAX_ORDER 4, 3 at 5 to 8 and 4 at 9 and
10), and every value seen in AVAIL_m is that of one earlier cycle's counts,
never a mix of two. WMARK_STATUS compares the scan's output registers with the
thresholds without a further register, and the LOW_WATER event is the OR of its
bits.

``tkv_err_log`` is a ring of eight records that takes up to two records per
cycle, the coalescing engine's check error from X3 ahead of the front end's
decode error, which the front end registers at acceptance (the cycles are
in ``interface.rst``, "Error log"). A pop in the same cycle frees its place
first. Its storage is not
reset, and the head reads as zero while the log is empty. ``o_irq`` is a
register loaded with the OR over the bits set in both IRQ_STATUS and
IRQ_ENABLE, and the INIT_DONE event is the rising edge of the initializer's
``o_done``. CTRL.REINIT reads 1 only from a REINIT write until ``o_done`` rises
again. A write of 1 is passed on as ``i_start`` only if ``o_done`` is high in
its access cycle, so it is ignored during every build, the one after a reset
included. As for every write of the block the access cycle decides, and a
transfer whose setup cycle still reads INIT_BUSY at 1 is taken when
``o_done`` is high in its access cycle. A REINIT taken during the build after
reset would restart it with an idle wait that depends on how far the build
had got, which cannot be given at the ports (review row W13).

Software sees the map through ``sw/include/tkv_regs.h``, which holds every
address, field position and mask and the constant reset values. It is written
by hand from the register table of ``interface.rst``.

Reset and clear copies of the top (``tkv_top``)
-----------------------------------------------

The reset and the initializer's clear reach nearly every unit of the die in the
cycle in which they are used, and the busy flags of the maps and the order
table are needed just as widely in the other direction. ``tkv_top`` registers
all of them near their loads. Nothing on the path of an accepted operation
changes, and the initialization cycles that this adds are in the interface's
times.

Reset pipeline
~~~~~~~~~~~~~~

``i_rst_n`` reaches one flop, ``rst_in_r``. Each unit that ``tkv_top``
instantiates, and each free map, gets its own copy of ``rst_in_r`` one cycle
later on its ``i_rst_n`` port, and its submodules take that copy.

=========================  ===================  ==============================
Copy                       Bit of ``rst_copy``  Drives
=========================  ===================  ==============================
``rst_table_n``            0 (``RST_TABLE``)    order table
``rst_front_n``            1 (``RST_FRONT``)    front end, slots, issue queue
``rst_issue_n``            2 (``RST_ISSUE``)    issue unit
``rst_split_n``            3 (``RST_SPLIT``)    split engine
``rst_merge_n``            4 (``RST_MERGE``)    coalescing engine
``rst_init_n``             5 (``RST_INIT``)     initializer
``rst_regs_n``             6 (``RST_REGS``)     register block
``rst_top_n``              7 (``RST_TOP``)      the top's own registers
``rst_copy[RST_MAP+m]``    8 + ``m``            free map ``m``
=========================  ===================  ==============================

Every copy loads ``rst_in_r`` and nothing else, so every unit is reset at the
same edge and leaves reset at the same edge. Counted in rising edges, the logic
is reset from the second edge after the first one that samples ``i_rst_n`` low
up to the second edge after the last one that samples it low, so one edge with
``i_rst_n`` low is enough.

=====  =======================  ============================================
Edge   ``i_rst_n`` sampled      Logic
=====  =======================  ============================================
E      low, the first time      runs, ``rst_in_r`` falls
E+1    low or high              runs, the unit copies fall
E+2    any                      every control register takes its reset value
F      high, the first again    still reset, ``rst_in_r`` rises
F+1    high                     reset, the copies rise
F+2    high                     out of reset, the initializer starts its clear
=====  =======================  ============================================

In the two cycles after edge E the block runs on, so ``tkv_top`` ANDs every
``o_req_ready`` and ``o_rsp_valid`` with ``rst_in_r && rst_front_n``, and from
the cycle after E the ports accept nothing and show no response (review row
V1). Without the gate a request with a decode error accepted at E or E+1 would
be answered at the port. The front end's copy is in the gate because after a
reset of one edge ``rst_in_r`` is high again in the last cycle in which the
front end still runs. Every operation still inside the engine at E+2 is
discarded, because its response slot, queue and stage valids are reset at that
edge, an allocation whose X1 falls on E+2 pops nothing, and a RAM write that
lands then is harmless because the initializer clears every RAM.

Reset is used only as the reset branch of an ``always_ff`` (``if (!i_rst_n)``,
or ``if (!i_rst_n || i_clear)`` where a clear resets the same state), never in
an ``assign`` or ``always_comb`` and never as data, outside the assertion
blocks.

Synthesis merges flops that load the same net, and it merges a vector loaded by
one process bit by bit even with a keep attribute. Every copy is therefore its
own ``always_ff`` with ``(* keep *)``, in its own block of a generate loop:
``g_rst_copy`` (``rst_n_r``), ``g_clear_copy`` (``clear_r``) and ``g_map``
(``init_valid_r``, ``init_block_r``). ``make gls`` checks the flow's netlist
with ``syn/check_copies.py`` before it simulates it: every copy must be a flop
of its own, the D pin of ``rst_in_r`` must be ``i_rst_n`` and that of every
reset copy ``rst_in_r``.

RTL simulation starts the reset pipeline low (initial values under
``ifndef SYNTHESIS`` only), because every unit's assertions are disabled by its
own copy and would otherwise run on random state in the two edges before the
held-low input arrives. The logic does not depend on it. The gate-level run has
no initial values, and there every control output is known from the third cycle
after the first low edge, because every control flop sees a known reset term at
E+2 and the ASAP7 gates pass a 0 on an AND input through an unknown other
input.

Clear and block copies
~~~~~~~~~~~~~~~~~~~~~~

The initializer's clear and block go to every map through copies loaded one
cycle after the initializer presents them. ``table_clear`` and ``issue_clear``
are copies of ``o_clear`` for the order table and the issue unit.
``clear_copy[CLEAR_MAP+m]`` is a copy of ``o_clear_ahead`` (high while the
initializer is in ``INIT_CLEAR``, one cycle ahead of ``o_clear``) for map
``m``, which registers it once more at its port. ``g_map[m].init_valid_r`` is
``o_blk.valid`` with ``o_blk.order == m``, and ``g_map[m].init_block_r`` the
low ``log2(NUM_PAGES) - m`` bits of the block. A map's update port takes the
block copy in place of the coalescing engine's update whenever ``init_valid_r``
is set. The issue unit registers ``o_blk`` at its own input, so a map's insert
and the count change of the block fall in the same cycle.

Busy and idle flags
~~~~~~~~~~~~~~~~~~~

Every unit's ``o_busy`` and ``o_idle`` comes from flops, with different timing
on purpose. ``o_busy`` is a register loaded with the next-cycle value, so it
has no lag. The issue unit's fire rule leaves no cycle for one: a free fired in
``t`` on a map whose ``o_busy`` is low in ``t`` sends its X3 update in ``t+3``,
the last of the four cycles that a low ``o_busy`` covers, and a cycle of lag
would raise ``MARK_RESERVE`` to 8. ``o_idle`` is a register loaded with the
current idle state, so it shows the idle of the cycle before. The front end is
the exception, because STATUS.IDLE reads its ``o_idle`` and must go to 0 in the
cycle after the acceptance of any request not answered at acceptance (review
row V3, and ``interface.rst``, "Registers"). Its flag has no lag (a register
ANDed with the issue queue's empty flag), and ``tkv_top`` delays it once
(``front_idle_r``) for the engine's AND.

``tkv_top`` registers the OR of every map's and the table's ``o_busy``
(``engine_busy_r``) and the AND of every ``o_idle`` (``engine_idle_r``) for the
initializer, their only load, so the placer puts them beside it. The
initializer therefore sees the engine's idle state two cycles late, which the
interface's definition of ``W`` for a REINIT states.

Hazards around reset and clear
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- A REINIT during a build. The register block ignores it, so no build is cut
  short, no held block is dropped and no restart meets a clear. A REINIT whose
  access cycle is the first with ``o_done`` high is taken. The drain left the
  engine idle, and no request can be accepted in that cycle because the front
  end grants its ready a cycle ahead and ``i_accept_en`` was low in the cycle
  before, so the idle wait starts at once.
- A reset in the cycle of an acceptance or of a fire. The operation runs for at
  most two more cycles and is discarded at E+2, and its response is never seen
  because the port gate is closed from the cycle after E.
- A reset during the rebuild. The initializer is reset at E+2 with every unit
  and starts again with its clear at F+2. A block in a map's copy at E+2 is
  dropped, because the copy valids are reset by ``rst_top_n``.
- Units leaving reset at different edges. None do, because every copy has the
  same depth, and no unit's copy may be given a third register.

Beside the assertions of every unit, ``tkv_top`` follows every page through the
micro-ops at the map and table ports (free from its insert to its pop or
remove, live from its mark to its passed check) and asserts that no page is in
two blocks or free and live at once, and that every accepted request is
answered once and in order. The ``top_own`` and ``top_own_traffic`` proofs of
``make formal`` assert the same ownership rules at 4,096 pages.

