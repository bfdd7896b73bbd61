Design review
=============

The plan has been reviewed six times, each time by reviewers who had no
part in the design and read only the requirements and the plan, never the RTL
or the tests. Their job was to break it. They worked concrete cases through
the plan step by step and reported only faults they could show with a failing
case.

- The first review read the plan before any RTL was written (rows R1 to R9).
  Rows R10 and R11 were found while the engine pipeline was written down, by
  tracing the same kind of cases through it.
- The second review read the plan and the requirements again once the
  pipeline, the free map queue and the flow control were written down (rows S1
  to S6).
- The third review read the reworked plan after the storage, free map, order
  table and engine changes that cut the design's area and let frees fire back
  to back (rows T1 to T13).
- The fourth review read the timing rework before its RTL was written: the
  registered port hold, the plan and fire stages of the issue unit, the
  staged bank reads with early reads, and the fixes of the third review that
  had not been reviewed on their own (free claims and holds, walker bubble,
  repeat grant, mark buffer reserve). Rows U1 to U5.
- The fifth review read the rework for placed timing before its RTL was
  written: the reset pipeline, the registered busy and idle flags, the early
  read decided two cycles ahead of its probe, the plan refresh copies and the
  refill register. Rows V1 to V4. It also worked a reset and a REINIT in the
  cycle of an acceptance and during the rebuild, an early read meeting a
  walker take and a pending write, a refill racing inserts and removes below
  its word, back-to-back frees and the chain build's free bound, and found
  them covered.
- The sixth review read the stocked-order limit and the busy-soon hold of
  the port, written for row W10, before their RTL was written (rows Y1 to
  Y4).

Rows W1 to W4 came from the top-level tests and from the checks that moved
to the ports, after the fifth review's fixes were built. Rows W5 to W9 came
from a review of the RTL written for rows W1 and W2 and of the top's copy
loops, read against the interface and this document, with runs of the
merging case on two sweep builds. Row W11 came from reading the initializer
and the register block against the interface's text on reinitialization.
Row W10 came from a directed test of a batch behind a queue that a FREE had
just spilled. Rows W12 to W14 came from a review of the held ranges and the
registered map clear, which read the interface and the design text but not
the RTL, and row W15 from a reading of this change's RTL.

Each row gives the failing case, its severity, the fix that the design now
carries or the reason for none, and the test or run that covers it. Tests
named ``test_*`` are top-level cocotb tests under ``dv/tests`` and run in
``make test``. Unit tests are under ``dv/unit``. A bound that a test still
misses is listed as a known issue in the README and in the known-miss table of
``dv/tb/tkv_targets.py``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A cached copy of the lowest map word went stale. Freeing page 2 below
       the cached word made the next allocation return page 129 instead of 2,
       and a pop from the cache was invisible to a later probe, so a free of
       page 4 merged with page 5 while page 5 was live.
     - High
     - The cache is gone. Each free map keeps a sorted queue of its lowest free
       blocks, taken out of the bitmap, so every free block is in exactly one
       place. Probes and removes look at the queue, the walker staging, the
       pending bitmap writes and the bitmap.
     - ``test_free_below_queue_head``, ``test_free_meets_bitmap_head``,
       ``test_free_meets_alloc_of_buddy``, ``test_random_mixed``, free map
       unit test
   * - R2
     - Probes held a whole map. Every free of order 8 or below probes map 8, so
       frees ran one per 4 to 5 cycles, and with eight streams freeing back to
       back the 32nd free was coalesced 33 to 97 cycles after acceptance
       against a bound of 28.
     - High
     - Frees fire back to back. A probe answers for the map after every
       micro-op up to its own cycle, and the coalescing engine corrects its
       answers with the update of the free one stage ahead.
     - ``test_frees_back_to_back_all_streams``, ``test_chained_frees``,
       ``test_frees_distinct_words_with_allocs`` (free latency checked),
       free map unit test (back-to-back frees)
   * - R3
     - Wait rules chained unrelated operations. A batch, then a free of an
       unrelated order-3 block, then an order-1 allocation answered the
       allocation about 24 cycles after acceptance, and alternating
       allocation and free pairs took 4 to 7 cycles per pair.
     - High
     - An allocation waits for an older free only while the free is in X1 or
       X2 and its order is at or below the highest order that the plan reads.
       The counts that the free leaves in X3 are folded into the plan.
     - ``test_batch_free_alloc_sequence``, ``test_alternating_alloc_free``,
       ``test_full_pool_free_then_alloc`` (latency, delay and throughput
       checked)
   * - R4
     - A batch of 16 blocks scattered one per leaf word (pages 64i+1) or one per
       summary word (pages 4096i) needed 23 to 40 cycles through one leaf RAM,
       and a second batch behind it about 35.
     - High
     - Each map keeps its 16 lowest free blocks in a sorted register queue, so
       a batch pops its share in one cycle. The refill walker restores the
       queue in the background, and the front end holds a request at the port
       while its blocks are not yet queued.
     - ``test_batch_scattered`` (both layouts, two batches back to back).
       Batches behind batches at one order are a listed miss, see the README.
   * - R5
     - Check and clear of the allocated bit were separate steps. Two frees of
       the same top-order block in cycles 0 and 1 both passed, the order-9
       count rose by two for one block, and a later allocation popped an
       empty map.
     - High
     - The order table checks and clears in one read-modify-write and forwards
       its pending writes, so the second check sees the first one's clear.
     - ``test_double_free_back_to_back`` at every order, order table unit test
   * - R6
     - The single-port order table needed 16 read-modify-writes for one batch,
       a free's check queued behind them and answered about 32 cycles after
       acceptance, and a batch-heavy mix ran at 2.6 to 3.8 cycles per
       operation.
     - High
     - Marks are kept per allocation in a mark buffer, drained one table word
       per cycle and looked up by every check. Every table is now a 1R1W
       register file or flops, so a check and a drain share no port.
     - Order table unit test, ``test_frees_behind_batch``,
       ``test_batch_heavy_throughput``
   * - R7
     - A watermark built on the capacity saturated at 16 could never clear.
       With 2048 free order-9 blocks and an order-9 threshold of 64 the
       interrupt stayed asserted.
     - Medium
     - The watermark uses the exact capacity, summed from the exact counts in
       its own pipelined adder tree.
     - ``test_reg_watermark_thresholds`` (0, 1, capacity and one either side,
       maximum), register unit test
   * - R8
     - Building every array up to 4,096 bits from flops put the 2^14-page build
       at 75,000 to 90,000 cells, about twice what routes in reasonable time.
     - Medium
     - Arrays over 512 bits sit on ``fakeregfile_64x64`` or
       ``fakeregfile_128x64`` macros with no write buffer. Place and route runs
       whole only if the netlist stays near 40,000 cells.
     - ``make synth-pnr`` reports the cell count, see the README
   * - R9
     - The batch capacity check as a ten-operand adder tree after the choice of
       the order is about 1.9 to 2.0 ns against a 1.876 ns cycle.
     - Medium
     - The issue unit keeps the capacity of every order, saturated at 16, in
       registers.
     - ``fired_cap_is_current`` in the issue unit checks every fired plan in
       simulation. Timing of the issue path is reported by ``make synth``.
   * - R10
     - A failed check that reads the other orders later sees younger marks. A
       free of page 8 at order 0 that is not allocated, followed in the next
       cycle by an allocation of the order-1 block at page 8, answered
       WRONG_ORDER instead of NOT_ALLOCATED.
     - Medium
     - A check reads the page's word at every aligned order in the same cycle
       and decides on that one snapshot.
     - ``test_free_judged_before_younger_alloc``, order table unit test
   * - R11
     - Split tails written one cycle after the pops are invisible to the next
       free's probes. An order-0 allocation from a free order-2 block at page
       0, followed by a free of page 0, missed its free buddy at page 1 and
       left two free buddies unmerged.
     - Medium
     - The split engine inserts the tails in the same cycle as the pops. Every
       order that gets a tail is empty at that point, so the tail goes into
       the first queue entry.
     - ``test_free_merges_with_split_tails``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A queue eviction races a younger free's merge. The order-0 queue is full
       and ends at page 20001, and page 11 is live. A free of page 10 evicts
       20001 toward the bitmap while a free of 20000, one cycle younger,
       probes 20001 and later removes it. If the remove finds 20001 in neither
       the queue nor the bitmap, the block ends up free at two orders.
     - High
     - None needed. An evicted block waits in the pending buffer, probes see
       it there, and a remove cancels the pending write. The design already
       handled the case when it was run.
     - ``test_queue_tail_pair_merge`` (three timings), free map unit test
       ``test_eviction_race``
   * - S2
     - Blocks in the walker's staging register are missed. Page 41 is staged
       and page 40 is freed, so the probe finds no buddy. With the queue
       ending at 30 and 41 staged, a free of 34 goes to the bitmap and 41 is
       handed out first.
     - High
     - None needed. Probes, removes and inserts already compare with the staged
       word and the word being fetched, and an insert below them goes to the
       queue.
     - ``test_free_meets_bitmap_head``, free map unit tests
       ``test_staged_buddy_merges`` and ``test_insert_below_staged``
   * - S3
     - A block freed into an empty order goes to the bitmap, so an allocation
       accepted next waits for the walker and is delayed by more than 4
       cycles.
     - High
     - None needed. An insert into a queue with room and an empty bitmap goes
       straight into the queue.
     - ``test_full_pool_free_then_alloc`` (delay checked against 4), free map
       unit test ``test_free_into_empty_bitmap``
   * - S4
     - A batch of 16 held at the port is starved. With one order-0 page free
       in each leaf word, streams 0 to 6 keep asking for batches of 8 and the
       queue never reaches 16, so stream 7 waits thousands of cycles.
     - High
     - ALLOC and BATCH requests take round-robin turns of their own. Once the
       turn reaches a held allocation, no other allocation is accepted until
       it is. The bound is in ``interface.rst``.
     - ``test_batch_not_starved``, and the fairness figure in every test
   * - S5
     - Chained frees are accepted faster than they resolve. With MAX_ORDER 4
       and eight streams freeing pages of one 256-page region, each free
       waited two cycles for the one before and the 16th took about 22 cycles
       against 16.
     - High
     - Frees fire back to back (see R2), so a chain of frees adds no wait.
     - ``test_chained_frees`` on the ``chain`` build
   * - S6
     - A wrong-order free could report NOT_ALLOCATED. A live order-2 block
       starts at page 64, and a free of (64, order 0) is followed one cycle
       later by a free of (64, order 2). A late read of the other orders
       would find the block already cleared.
     - Medium
     - None needed. The check reads every aligned order in one snapshot (see
       R10). The design already handled the case and its mirror.
     - ``test_free_wrong_order_pair``, order table unit test
       ``order_table_live_block_other_order``

Third review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A mark-buffer take-out races the next check or the drain. A free takes
       block X out of its mark entry one cycle after its lookup, and a second
       free of X, or a drain of X's word, in that cycle still sees X in the
       entry.
     - High
     - None needed. A take-out is already seen by a lookup and a drain in its own cycle, so the design handled all three timings when they were run. Two assertions now check that no block is both in the mark buffer and set in its table.
     - Order table unit test ``order_table_take_out_races``, assertions ``a_hit_not_in_ram`` and ``a_drain_not_in_ram``
   * - T2
     - The order table's busy held accepted requests inside the engine. Four
       batches of 16 scattered blocks fill the mark buffer, and a request
       accepted just before busy rose waits until the drain catches up, about
       32 cycles for an allocation and 33 for a free.
     - High
     - The mark buffer keeps a reserve of eight marks after a cycle with ``o_busy`` low. Allocations are held at the port while the table is busy, nothing is held inside the engine for it, and frees are never held for it, because a check adds no entry.
     - Order table unit test ``order_table_batches_after_busy_low``, ``test_batch_heavy_throughput`` and ``test_frees_behind_batch`` (latencies checked)
   * - T3
     - A repeated grant to a lone stream admits a batch of 16 right after a
       batch of 15, and the second waits inside for the walker, about 25
       cycles.
     - High
     - A lone stream keeps its ready only when every order's queue can still give a full batch or holds every free block of its order.
     - ``test_batch_heavy_throughput`` and ``test_random_mixed`` on the one-stream builds (latencies checked). ``test_lone_stream_back_to_back`` checks that an idle lone stream is accepted at most one cycle late.
   * - T4
     - A walker take protects only the cycle of its read. A remove or probe
       that arrives in the cycle the word loads into staging could miss it.
     - High
     - None needed. Removes and probes in the load cycle already see the
       arriving word.
     - Free map unit tests ``test_staged_buddy_merges`` and
       ``test_insert_below_staged``
   * - T5
     - A staging append meets an update in the same cycle. An insert below the
       end of a 15-entry queue, or a remove of the block being appended, could
       lose or duplicate a block.
     - High
     - None needed for the block. The append is suppressed in a cycle whose
       update lands in the queue or the staging. A write-back of staged blocks
       can be delayed by an update in every cycle (see T9).
     - Free map unit tests ``test_insert_below_staged`` and
       ``test_staged_buddy_merges``
   * - T6
     - A pending bitmap write in flight meets a remove of the same block, so
       the block could end up both in the bitmap and inside a merged block.
     - High
     - None needed. An entry leaves the pending buffer at its read, and a
       remove after that goes through the direct write.
     - Free map unit test ``test_eviction_race``
   * - T7
     - A re-initialization could start while marks, pending writes or a walk
       are still in flight, or leave queue entries from before it.
     - High
     - None needed. The initializer waits until the whole engine, every map
       and the order table included, has been idle for five cycles, and the
       clear empties every queue, staging register, pending buffer and mark
       buffer.
     - ``test_reg_reinit``, free map unit test ``test_clear_under_traffic``,
       order table unit test ``order_table_clear_with_marks``, initializer
       unit test
   * - T8
     - A free delays an allocation by more than 4 cycles through the queue. A
       free removes the only queued block of an order as its buddy, and an
       allocation accepted right after it waits for the walker, 6 cycles
       later than in an idle engine.
     - Medium
     - Every accepted free claims one queue entry at each order it probes until its merge is known, so the port sees the buddy remove ahead of time. A free is also held at the port while the allocation holding the turn waits for entries that the free could take away.
     - ``test_full_pool_free_then_alloc`` (delay checked against 4), ``test_batch_not_starved``
   * - T9
     - Sustained frees starve every walker. A walker take needs a cycle with no
       probe of its map, and an order-0 free probes every map but the top one,
       so frees on three streams in every cycle keep short queues short and
       the allocations held for them wait for the whole burst.
     - Medium
     - The issue unit leaves a bubble. After five frees that probe a map that the allocation holding the turn waits for, no such free fires for three cycles, which gives the walker a take cycle in every eight. The front end also holds every FREE that probes an order at which the allocation holding the turn waits, so at most the five operations past the port can fire while a map is hungry and the bubble, which starts after five such fires, has not been seen to start. It stays as a backup of the port hold, and no top-level test fails without it.
     - Free map unit test ``test_walker_under_probes`` (no refill in 200
       cycles with a probe in every cycle), and ``test_refill_under_frees``
       for the port hold, which fails on a copy without the hold
   * - T10
     - A stale capacity was exempted from the capacity wait below the order
       of the allocation in X1. With 8 order-0 and 4 order-3 blocks, a batch
       of 4 at order 3 in X1 and a batch of 16 at order 0 behind it, the
       second fitted on the stale capacity of 40.
     - Medium
     - None needed. Below the order of the allocation in X1, the wait already uses the copy saturated at 32 at that allocation's own order, so the batch waits a cycle and is answered NO_SPACE. The plan text was wrong and is corrected.
     - ``fired_cap_is_current`` and ``fits_matches_capacity`` in the issue unit, in every simulation, and ``test_batch_refused_behind_higher_batch`` with this case and two more layouts
   * - T11
     - The fairness exception for a stream that does not take its own
       responses was in the plan only, so a testbench written from the
       interface would fail.
     - Medium
     - The exception is in ``interface.rst``.
     - The fairness figure in every test
   * - T12
     - The storage section still described write buffers and a two-port mode
       that no unit uses.
     - Low
     - The buffered mode and its text are gone.
     - Bank RAM unit test
   * - T13
     - The initialization time in ``interface.rst`` matched neither its own
       formula nor the new storage, and the busy handshake with the
       initializer contradicted the flop mapping.
     - Low
     - The interface gives the time derived from the clear, two cycles a
       walk step and the fixed handshakes, and the initializer waits for
       busy low after its settle cycles. The earlier figure of at most 128
       cycles of clear was short by the handshakes and was found by the
       port checks at 2^13 pages and up.
     - Every initialization and REINIT of every test, timed against that
       figure on both sides

Fourth review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - A free behind the issue slot kept presenting its early read. At 2^12
       pages and MAX_ORDER 4 with 16 free order-0 pages, all queued, a FREE
       whose buddy is live goes to a full queue's bitmap, an ALLOC takes one
       entry, a BATCH of 16 at order 0 waits in the slot for the walker, and
       a second FREE behind it read map 0 early in every cycle, so the walker
       never took the word and the engine hung.
     - High
     - Frees pass through the slot. Only the free moving into the slot, or a
       free in the slot that the registers show can fire next, presents its
       early read. A free behind the slot presents nothing.
     - ``test_free_behind_waiting_batch``, free map unit test (early reads
       that no probe follows)
   * - U2
     - Frees on six streams in every cycle starve the mark drain, because
       every check reads order table 0 early and a drain is proposed only in
       a cycle without such a read. The table stays busy and every ALLOC is
       held at the port for as long as the frees last.
     - High
     - The turn owner records that it waits for the table, and FREEs are
       held at the port while it does, so the drain gets the port.
     - ``test_alloc_among_free_flood``
   * - U3
     - The repeat grant tested neither the response slots nor the issue
       queue. One stream with six slots and its responses not taken was
       accepted a seventh time, and a fresh grant followed by a repeat could
       push a fifth entry into the issue queue.
     - High
     - A repeat is given only while a response slot is still free after the
       request accepted in the cycle and the issue queue with that request
       holds at most three.
     - ``test_lone_stream_slots_full``, assertion ``a_repeat_has_room`` of
       the front end in every simulation
   * - U4
     - One stream reached exactly one request per two cycles, because the
       lone fresh grant required no claim in acceptance, and alternating
       allocation and free at one order took five cycles a pair, 0.4
       requests per cycle.
     - High
     - The lone grant compares against the spare room less the claim in
       acceptance. A registered plan that takes only from its own order,
       with more blocks there than it needs, stays current through an older
       merge, so the allocation fires three cycles after the free as before.
     - ``test_lone_batch_after_repeat`` (a batch right behind a repeat),
       ``test_lone_batch_in_spare_room`` (a batch right behind a repeat
       that leaves part of the top order's queue spare),
       ``test_alternating_alloc_free``, and ``test_random_mixed`` and
       ``test_batch_heavy_throughput`` on the one-stream builds, where one
       stream still misses the throughput bound and is listed (see the
       README)
   * - U5
     - The mark reserve was counted as nine. The issue slot was counted as a
       fire stage and again as a slot, and the grant on top of a queue-room
       rule that already counts it. Seven marks can arrive once ``o_busy``
       was low.
     - Medium
     - ``MARK_RESERVE`` is 7 and the mark buffer has 9 entries. Row T2's
       reserve of eight is replaced by it.
     - Order table unit test ``order_table_batches_after_busy_low``,
       assertion ``a_no_overflow`` in every simulation
   * - U6
     - The issue unit added the split tails of the head's plan to ``o_room``
       in the next cycle even when that plan did not fire, so a waiting
       allocation with a tail at an empty order showed one queue entry there
       that did not exist.
     - Low
     - The tails of the allocation in X1 count only while it is valid.
     - ``stocked_is_exact`` checks ``o_stocked`` against the room; no check
       compares ``o_room`` with the queue directly
   * - U7
     - A CTRL.REINIT written in the cycle that accepted one stream's ALLOC,
       while the arbiter granted the next stream, moved the turn pointer
       past that next stream although the enable dropped its ready in the
       next cycle. After the rebuild the turn started one stream later, and
       with all eight streams presenting, eight ALLOCs of other streams were
       accepted ahead of it against the limit of NUM_STREAMS - 1.
     - Medium
     - The front end keeps the turn pointer of the previous cycle, and a
       ready dropped by ``i_accept_en`` puts the pointer back to it, so a
       grant that is never taken uses up no turn. The grant is still decided
       from registers only (``make synth-unit-tkv_frontend``, reg to reg
       +341.1 ps).
     - ``test_port_reinit_behind_requests`` on the chain and mid builds, the
       proof ``formal-frontend_fair``, and ``a_fair_acceptance`` in every
       simulation

Fifth review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - With the reset registered, the front end runs for two cycles after the
       first edge with ``i_rst_n`` low. A request with a bad operation code
       accepted at that edge has its response written at acceptance, so it
       could be taken at the next edge, and a second one accepted then at the
       edge after. The plan said that no request accepted at or after the
       first low edge is ever answered.
     - Medium
     - ``tkv_top`` ANDs ``o_req_ready`` and ``o_rsp_valid`` with the
       registered reset and the front end's own copy, so the ports accept
       nothing and show no response from the cycle after the first low edge.
       The interface says so.
     - ``test_reset_on_decode_error``
   * - V2
     - A reset of one edge resets the logic at one edge only, two edges
       later. ``STATUS.INIT_BUSY`` keeps its old value in the first cycles
       with ``i_rst_n`` high, so "reads 1 for exactly C + 2(B+J) + 17 cycles
       after the first cycle with ``i_rst_n`` high" was two cycles too long
       for it.
     - Medium
     - The interface gives the cycle in which ``INIT_BUSY`` falls, counted
       from the first cycle with ``i_rst_n`` high, and the cycle from which
       it reads 1, counted from the first low edge.
     - ``test_reset_lengths_init_time`` (resets of one, two and three
       cycles)
   * - V3
     - With a registered front-end idle flag, an APB read of STATUS whose
       setup phase falls in the cycle after an acceptance returned IDLE = 1
       while the request waited. The initializer, which sees the idle flags
       two cycles late, started a REINIT's rebuild two cycles later than the
       interface's ``W`` gave whenever the engine had been busy just before.
     - Medium
     - The front end's ``o_idle`` is a register of its next-cycle value, so
       STATUS.IDLE reads exactly as before, and ``tkv_top`` delays it once for
       the engine's AND. The interface defines ``W`` with the two-cycle lag.
     - ``test_status_idle_after_acceptance``,
       ``test_reinit_with_alloc_in_write_cycle``
   * - V4
     - A FREE queued right behind an allocation that waits inside the slot
       for a refill (a lone stream, FREE F0 whose insert pushes the last entry
       of a full, stocked queue out, an ALLOC on the repeat grant, FREE F1 two
       cycles later) has the allocation's latency, and the refill register
       adds one cycle to both. The plan's budget said that no free is
       delayed.
     - Medium
     - No change in the design. The budget says so, and at MAX_ORDER 4 the
       case is measured against the free bound of 16. The repeat rule of the
       interface now counts the FREE's claim (row W1). Here the queue holds
       every free block of the order, so the repeat after F0 is still given,
       and the test checks that.
     - ``test_free_behind_refill_wait``

Findings of the tests
---------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A lone stream, a full queue at order 0 with three more free blocks in
       the bitmap, FREE F0 of a block whose buddy is live, then an ALLOC.
       F0's claim counted one entry at order 0, so the queue showed 15 spare
       entries and the repeat that the interface gives a lone stream was
       refused. The ALLOC was accepted two cycles after F0 instead of in the
       next one.
     - Medium
     - The interface changed to the rule that the RTL applies. The repeat
       needs 16 spare entries at every order after the claims of every
       request in flight, the FREE just accepted included, which claims one
       entry at each order from its own to MAX_ORDER-2. The front end cannot
       see at acceptance whether the FREE takes a queued buddy, and judging
       the repeat from the entries before the FREE broke the delay bound
       (row W5). The interface now gives this case as an example of no
       repeat.
     - ``test_free_behind_refill_wait`` (six variants below the queue and
       four merging ones), which checks the repeat where the interface gives
       it (the queue holds every free block) and its absence where it does
       not
   * - W2
     - Chain build, seed 902: CTRL.REINIT written in the cycle after an
       ALLOC of stream 6 rose, with the seven other streams flooding FREEs
       that fail decoding. The arbiter's own pointer had moved past the
       dropped grant, so all seven FREEs went first after the rebuild (8 of
       the 10 cycles that ``3 + (NUM_STREAMS - 1)`` allows).
     - Low
     - A grant dropped by the write takes the arbiter's pointer back too,
       so the stream keeps its place among the FREEs.
     - ``test_reinit_turn_among_free_flood``, ``test_reinit_turn_fairness``,
       the arbiter's unit test in ``dv/unit/bank_ram``
   * - W3
     - The testbench read the start of a REINIT's rebuild from the
       initializer inside the design, so a design that waited too long or too
       little for an idle engine was timed against its own wait.
     - Medium
     - The idle wait is bounded from the ports alone and the rebuild time is
       checked against that range. The interface says that ``W`` can only be
       bounded at the ports.
     - Every REINIT of ``make test``, ``test_reinit_with_alloc_in_write_cycle``
   * - W4
     - A copy of the design without the walker bubble passed every test that
       loads the walker, and no test starts the bubble.
     - Low
     - The bubble stays as a backup of the port hold, because the bound
       that would make it unneeded does not hold. The hold stops new frees
       that probe a hungry map, but not the ones already past the port. A
       probe added to a scratch copy of the issue unit saw two starving reads
       in one wait that only order 0 had joined, in a run of
       ``test_refill_meets_low_inserts`` on the chain build. By reasoning,
       not by a test, frees accepted while an allocation in the slot waits
       for an older free's merge depth can add more, since they are read back
       to back once it fires. The issue unit testbench drives the bubble
       directly and checks every read against a model of the rule. It fails
       on copies without the bubble, with a bubble of two decisions and with
       a start on the sixth read. The top-level cover point stays listed as
       never hit.
     - Issue unit testbench ``dv/unit/issue``
       (``test_bubble_under_starving_frees``,
       ``test_bubble_among_mixed_frees``, ``test_no_bubble_without_hunger``,
       ``test_no_bubble_for_unprobed_map``), ``test_refill_behind_early_frees``
       and ``test_refill_wait_grows`` at the top level
   * - W5
     - With the FREE's claim left out of the repeat test, a lone stream's
       FREE F0 whose buddy is free and queued, then a BATCH of 16 at order 0
       on the repeat. F0 takes the buddy from the full queue, so the batch
       waits inside for one block of refill: 15 cycles at 2^16 pages and 16
       at 2^20 with MAX_ORDER 7, against 7 to 8 after a FREE that takes no
       queued block. The free delays the allocation by 7 to 11 cycles, past
       the bound of 4. The FREE behind it took 16 of its 16 at MAX_ORDER 4
       by inference from the same runs.
     - High
     - The claim of the FREE in acceptance counts in the repeat test again.
     - ``test_free_behind_refill_wait`` (merging variants), run on
       ``sweep_p16_o4_s1`` and ``sweep_p20_o7_s1`` with the claim left out
   * - W6
     - Clearing the turn owner's wait bits while acceptance is stopped let a
       FREE of another stream probe an order of the owner's wait in the
       first cycle after a rebuild, so that order could come back, which the
       single count of each order in ``H`` does not allow.
     - Medium
     - The bits are frozen while ``i_accept_en`` is low, so the rebuild adds
       nothing and nothing is dropped.
     - ``test_reinit_turn_fairness``, ``test_reinit_turn_among_free_flood``
       (both check ``H`` only, far above the holds seen)
   * - W7
     - The bits of the reset and clear copy vectors in ``tkv_top`` were
       named ``rst_table_r`` to ``rst_top_r``, ``table_clear_r`` and
       ``issue_clear_r``, although they are not registers.
     - Low
     - They are named ``rst_table_n`` to ``rst_top_n``, ``table_clear``
       and ``issue_clear``. The copy registers keep their names, and the
       elaborated logic of the small, mid and default builds is unchanged.
     - ``make lint``, ``make elab``
   * - W8
     - The arbiter's restore takes priority over a grant in the same cycle.
       The front end never grants while acceptance is stopped, but no
       assertion stated it.
     - Low
     - ``a_stopped_grants_nothing`` in ``tkv_frontend`` asserts that
       nothing is granted or accepted while ``i_accept_en`` is low or the
       arbiter restores, and the ``frontend_order`` and
       ``frontend_claim`` harnesses assert the same. With the grant not
       stopped by ``i_accept_en`` in a scratch copy, the assertion stops
       both REINIT tests at their first write and ``frontend_order``
       fails at step 2.
     - ``test_reinit_turn_fairness``, ``test_reinit_turn_among_free_flood``,
       ``make formal-frontend_order``
   * - W9
     - The unit test of the storage and arbiter left ``o_empty_nxt`` of
       ``tkv_fifo`` unconnected, which stopped its build, and a comment of the FIFO claims where the
       push enters the gates, which the RTL does not control.
     - Low
     - The unit bench connects ``o_empty_nxt`` and its FIFO test checks it
       against the model in every cycle. The comment now says only that the
       push is kept outermost in the expression.
     - ``fifo_random`` in ``dv/unit/bank_ram``, and the FIFO's assertions in
       every top-level test
   * - W10
     - Small build, seed 714. The order-0 queue holds every free order-0
       block (129, 193 and so on to 1153). One stream sends FREE(0, 67),
       which inserts below the full queue and pushes 1153 out to the
       bitmap, FREE(0, 128), which merges with the queued 129, and a BATCH
       of 16 at order 0. The batch is accepted in the cycle after its valid
       rises while the queue is one block short, waits inside for the
       walker and is answered after 18 cycles (5 without the FREEs). The
       two FREEs behind it take 19 and 18 cycles against the free bound of
       16. At 2^20 pages the batch takes 24 cycles against the bound of 20.
     - High
     - A stocked order now has room for any request only while its queue
       has room for a block of every FREE in flight at or below its order.
       Otherwise it has 17 spare entries less the claims (16 at the top
       order), because after the first push the queue is full and every
       later loss of a queued block is a pop or a remove that holds a claim,
       the pusher's own claim excepted. Allocations are also held while a
       map from their order up, below the top order, is about to turn busy,
       so that none enters the issue slot just before a drain, as a batch
       admitted by the room rule did with the limit alone. The batch waits
       at the port until the walker has brought the pushed block back and
       is answered as on a quiet engine. The worst free latency of the
       chain build is now 15 of 16 (``make -C dv test-chain``). Reviewed as
       rows Y1 to Y4.
     - ``test_free_behind_spilled_refill``, in ``make test`` on the small,
       mid and chain builds and run filtered on the default, edge, narrow
       and xinit builds: the batch is answered after 5 cycles (8 on mid and
       xinit), 0 cycles over the quiet layout (3 on mid and xinit), and the
       FREEs behind it take 6 cycles (10 on mid and xinit). The nopool build
       has no free page for it.
       ``test_batch_behind_queue_filling_free`` covers the same rule
   * - W11
     - Software moves reserved range 0 while a REINIT build runs. It writes
       CTRL.REINIT, then RSV_BASE_0 and RSV_COUNT_0. The initializer took
       the ranges in every cycle outside its walk, so the build used the
       values of a cycle just before the walk began, after the idle wait
       ``W`` and the clear, which cannot be seen at the ports. A walk that
       began between the two writes built the pool around the new base with
       the old count, which matches neither range set, and which set a
       build used could not be told from the ports.
     - Medium
     - The initializer samples the ranges once a build, in the first cycle
       after reset and in the cycle of the REINIT write, and holds them to
       the end of the build. A write while STATUS.INIT_BUSY reads 1 changes
       the register and its readback at once and takes effect at the next
       REINIT, as the interface now states. The initializer's check that no
       emitted block touches a range reads the held ranges.
     - ``test_reg_rsv_write_during_reset_build`` and
       ``test_reg_rsv_write_during_reinit_build`` on the small and mid
       builds, and ``test_ranges_held_per_run`` in ``dv/unit/init``
   * - W12
     - The design text still described the old initializer and map after
       the ranges were held per build. It said the ranges are latched
       whenever the walk is not running, took the maps' copy of the clear
       from ``o_clear`` and had no ``o_clear_ahead``. Mid build with one
       ALLOC outstanding: CTRL.REINIT written in access cycle ``w``, then
       RSV_BASE_0 = 2000 at ``w+2`` and RSV_COUNT_0 = 100 at ``w+4``. The
       interface builds the four ranges of ``w`` (53 blocks, 4 jumps), while
       a model written from the design text takes (2000, 100) and predicts
       another pool, ``B`` and ``J``.
     - Medium
     - The design document now describes the sampling at reset and at the
       REINIT write (``rsv_fresh_r`` and the load at ``i_start``),
       ``o_clear_ahead`` and the maps' copy of it, ``quiet`` and the map's
       rule that nothing arrives while ``i_clear``, ``clear_r`` or
       ``clearing_r`` is high. The RTL and the interface already agreed.
     - No test covers a document. The case's RTL behaviour is covered by
       ``test_reg_rsv_write_during_reinit_build`` on the small and mid
       builds, which writes every range register from right after the
       REINIT write, with other values than the case
   * - W13
     - A CTRL.REINIT written during the build after a reset had no rule and
       no INIT_BUSY time in the interface, and holding the ranges per build
       made it the way to boot with other ranges. Default build, range 0
       written as (0, 4096) in the access of cycle 4 and CTRL.REINIT in that
       of cycle 6, inside the RAM clear. The register block passed the write
       on, the initializer restarted, and its idle wait could not start
       before the clear had ended, about 130 cycles by the review's
       reasoning. In the walk and the drain the wait depended on how far the
       build had got, so ``W`` could be neither stated nor bounded from the
       ports.
     - Medium
     - A CTRL.REINIT write is taken only if STATUS.INIT_BUSY reads 0 in its
       access cycle, and is ignored in every part of every build. The build
       after reset keeps the parameters and its time. Software boots with
       other ranges by writing CTRL.REINIT once INIT_BUSY reads 0, and the
       interface gives the times of that sequence. A taken REINIT never
       meets a clear or a walk, so ``W`` and the testbench's bound on it
       need no term for them.
     - ``test_reinit_in_reset_clear``, ``test_reinit_in_reset_walk`` and
       ``test_reinit_in_reset_drain`` on the small and mid builds, and
       ``test_reinit_while_building`` in ``dv/unit/regs``
   * - W14
     - The interface did not say which cycle of a CTRL.REINIT transfer
       decides whether a build is running. Mid build, a REINIT build runs
       and RSV_BASE_0 is written during it. CTRL.REINIT is then written in a
       transfer whose setup cycle is the last with INIT_BUSY at 1 and whose
       access cycle is the first with it at 0. Read by the setup cycle the
       write is ignored, and read by the access cycle it rebuilds around the
       new base, with another pool, INIT_BUSY time and INIT_DONE event.
     - Low
     - The access cycle decides, which is what the register block already
       did. The interface now says so, with the transfers one cycle either
       side of the fall.
     - ``test_reinit_across_busy_fall`` on the small and mid builds, after
       the reset build and after a REINIT build, and
       ``test_reinit_while_building`` in ``dv/unit/regs``
   * - W15
     - Three checks of the initializer's early clear and one of the free
       map's probe cache restated the assignments they sat beside, so no
       fault could fail them, and nothing checked that every map's
       registered clear lines up with the clears of the issue unit and the
       order table. A clear copy loaded a cycle late in one map would have
       been caught only through the model's answers.
     - Medium
     - The four checks are gone. ``a_map_clear_aligned`` in ``tkv_top``
       compares the clear register of every map with the issue unit's and
       the table's clear in every cycle out of reset.
     - Every top-level test (assertions on)

Sixth review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Y1
     - The headroom of a stocked order missed the insert of a FREE in the
       cycle after its X3, because ``o_room`` shows an X3 insert a cycle
       late and the FREE had already left the insert count. Small build,
       order 0 stocked with 15 queued blocks and its orders above empty, a
       lone stream's FREE(0, 62) that fills the queue, FREE(0, 2) that
       pushes 62 out, an ALLOC and a BATCH of 16: the batch could be granted
       in the cycle after the first FREE's X3, with the order read as open,
       and would wait inside for the walker.
     - High
     - As built the case does not fail, because the issue unit's
       ``o_stocked`` is low in every cycle with a merged insert at its order,
       so ``stocked_r`` is low in the cycle after that X3 and the order
       cannot read as open there. The assertion ``stocked_is_exact``
       compares the flag with the queue against the count after the cycle's
       changes in every simulation. The headroom now counts a FREE through
       its X3 anyway, so the rule does not rest on that timing.
     - ``test_batch_behind_queue_filling_free`` (the sequence with gaps of 0
       to 2 cycles before the ALLOC and before the batch)
   * - Y2
     - The limit ``17 - C`` dropped the pushing FREE's claim in the cycle
       after its X3, one block too high if ``stocked_r`` still showed the
       order stocked there. In W10 the batch could be granted on a limit of
       16 with 15 blocks queued.
     - High if the flag trails
     - The stocked flag does not trail (row Y1). The limit now also counts a
       FREE's claim through its X3, one cycle longer than the spare room
       does.
     - ``test_free_behind_spilled_refill``,
       ``test_batch_behind_queue_filling_free``
   * - Y3
     - The busy-soon flag covers the two cycles after a grant, but the
       allocation fires three or more cycles after it, and FREEs already
       past the port can still evict into the map's pending buffer. Chain
       build: seven streams' order-0 FREEs below a full queue, each of which
       evicts, and an ALLOC granted while the estimate was three. Worked by
       hand, the FREE accepted after the ALLOC is answered after 17 cycles
       against 16, and 18 behind an ALLOC of order 1 whose plan is not proof
       against the merge. The window is older than the hold, which only
       narrows it.
     - High
     - None in this change. Closing the window needs each map's pending
       count at the port, next to the evictions that FREEs in flight can
       still cause, which belongs to a change of the free map. A sweep of
       the ALLOC over the first nine cycles of such a flood at orders 0 and
       1 takes at most 14 of 16 cycles on the chain build, 11 of 28 on the
       mid build, 9 of 22 on the edge build and 14 of 28 at 2^20 pages. All
       its FREEs are of order 0. At most offsets the round robin accepts
       the ALLOC right after the seventh FREE, before any FREE waits for
       the drain, and where the ALLOC of order 1 comes after the FREEs that
       wait for it, the port holds the order-0 FREEs behind the ALLOC until
       map 0 is no longer busy. A FREE of order 1 is not held there and
       reaches the case. That ALLOC is of order 1, which map 0's flags do
       not hold, so the fix must also cover an allocation that waits behind
       FREEs held by a map below its order. The case stays open in the
       README's known issues and in the known-miss table.
     - ``test_alloc_among_evicting_frees`` (the sweep), and
       ``test_free_behind_alloc_among_evicting_frees`` (seed 717): ten
       order-0 FREEs accepted back to back, of which the last three wait
       for map 0's drain, an ALLOC of order 1 in the next cycle and a FREE
       of order 1 in the cycle after. That FREE takes 17 cycles against 16
       on the chain build (``make -C dv test-chain``, a listed miss) and 17
       of 28 at 2^20 pages (``make -C dv test-default
       COCOTB_TEST_FILTER=test_free_behind_alloc_among_evicting_frees``),
       one less than the hand-worked 18. The port holds an ALLOC of order 0
       in that place until the drain ends, so the hand-worked 17 behind it
       is not reached, and the FREE after it takes 10 cycles. The test is
       not run on builds with fewer than eight streams.
   * - Y4
     - After a reset the headroom register read 0, which counts a stocked
       order as open, although the design text said that the reset values
       only hold requests.
     - Low
     - ``headroom_r`` resets to -1, so a stocked order is not open before
       the register is first loaded. ``stocked_r`` resets low as well, and
       nothing is accepted before the pool is built.
     - Every reset of ``make test``

Seventh review
--------------

A read of the port hold against the interface's rules for requests that do
not hold the allocation turn found the row below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Z1
     - A FREE takes no turn, and the port holds it while the allocation that
       holds the turn waits at an order that the FREE probes, so allocations
       that each wait for a refill can keep it out. Default build, one free
       order-0 block in each of 256 level-1 words, streams 1 to 3 sending
       ALLOCs of order 0 back to back and stream 0 sending FREEs of order 0:
       one FREE was held 97 cycles at the port while 49 ALLOCs were accepted
       past it.
     - Medium
     - None in this change. Every latency bound counts from acceptance and
       is met, and the interface now says that a FREE's wait at the port has
       no bound. A bound would need an age limit on a held FREE that stops
       the turn from passing to a new allocation. The wait is listed in the
       README's known issues.
     - ``test_free_held_behind_refilling_allocations`` (``make -C dv
       test-default``), which records the wait as a figure with no bound

Translation unit
----------------

The plan of the translation unit was reviewed before any of its RTL was
written, by reviewers who had no part in it and read only the requirements and
the plan. Rows X1 to X5 are their findings, and each fix is described in
``xlate_architecture.rst``. Rows X6 on were found once the RTL ran, by a
review of the RTL against the interface and by the top-level tests. The
directed tests named below are in ``dv/tests/test_xlate_*.py`` and run in
``make test`` on the translation unit's builds.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X1
     - Port 0's consumer holds its response ready low while ports 0 and 1
       send hits. The round robin looked only at a shared park buffer, so
       port 0 kept being picked and its hits were parked. After about 16
       picks the buffer held only port 0's answers and no port could send.
       Woken misses of port 0 that found its FIFO full kept their MSHRs, and
       eight of them held every MSHR. Eight cold pairs at the default sizes
       also filled the 16 park entries and stopped hits while NUM_MSHR reads
       were outstanding.
     - High
     - Each port owns RSP_DEPTH response entries, taken at the pick and
       freed at the response handshake, and the round robin only picks a
       port with a free entry. Hits, errors and misses complete in their own
       entry, and the R beat completes every waiting entry in one cycle, so
       an MSHR frees at its beat and no answer waits for space. There is no
       shared park buffer.
     - ``test_xlate_x1_slow_consumer_beside_fast_ports`` and
       ``test_xlate_x1_lone_port_stall``
   * - X2
     - Blocks 2i and 2i+1 accepted on consecutive cycles. L1 allocated MSHR
       M1 in resolve while L2 was in compare and saw no MSHR, so L2
       allocated M2. Two identical reads went out and two ways of one set
       filled with the same key.
     - High
     - Compare matches against the MSHR being allocated in the same cycle.
       A lookup that latched its set at the edge of a fill takes the fill's
       word from the fill register, and a lookup that matches an MSHR in the
       cycle of its broadcast takes the broadcast data. A fill writes the way
       that held its pair when the miss looked. At most one non-stale MSHR
       and one valid way of the current generation per pair.
     - ``test_xlate_x2_two_misses_to_one_pair`` and
       ``test_xlate_x2_fill_meets_lookup``
   * - X3
     - GEN_W 2, generation 3, every MSHR busy, lookup U of (s, 10) unissued
       with key generation 3. A sequence invalidation wraps the generation
       to 0 and invalidates everything, but U is in no MSHR. U then takes a
       fresh MSHR and fills a way with generation 3. Software remaps block
       10, frees page X and invalidates s three more times, so the
       generation reaches 3 again without a wrap, and a later lookup hits the
       old way and gets X.
     - High
     - A fill is written only when its key's generation equals the
       sequence's current generation, checked as it will be after the edge
       of the fill. Only one invalidation is in progress at a time, and an
       invalidation is not done while a lookup picked before it is
       outstanding, so the generation cannot come back to U's value before
       U's read has answered and dropped its fill.
     - ``test_xlate_x3_generation_wrap_with_unissued_miss``
   * - X4
     - CTRL.ENABLE is cleared to reprogram the directory while accepted
       lookups sit in the input FIFOs. A directory write is an invalidation
       of its sequence, and its old-epoch count included those lookups,
       which cannot leave while ENABLE is 0. BUSY never cleared, every later
       command returned PSLVERR and the invalidation channel hung.
     - Medium
     - The epoch bit is taken at the pick, and a waiting invalidation or
       command is picked ahead of every lookup. Lookups still in their FIFOs
       are of the new epoch and are not waited for, so an invalidation
       completes while the FIFOs are held.
     - ``test_xlate_x4_enable_cleared_with_full_fifos``
   * - X5
     - Every MSHR busy, blocks 20 and 21 of s on consecutive cycles, both in
       one pair. L1 goes unissued in resolve while L2 compares. Next cycle
       an R beat frees MSHR 3 and L1 takes it, but L2, now in resolve, did
       not see that allocation and goes unissued too. It later takes
       another MSHR and reads the same pair again.
     - Medium
     - Compare and resolve both match against the key that the unissued
       queue's taker allocates in the same cycle, so L2 attaches to MSHR 3.
       A miss in resolve never allocates while an unissued miss waits, so
       at most one MSHR is allocated per cycle.
     - ``test_xlate_x5_pair_while_every_mshr_busy``

The rows below come from a review of the unit's RTL against
``xlate_interface.rst`` and the hazard table of ``xlate_architecture.rst``,
by a reviewer who had no part in the RTL. The unissued queue and its handling
in the miss unit were left out, because they are being rewritten. The tests
named here are in ``dv/tests/test_xlate_review.py`` and were run on the
``xl_small`` and ``xl_mid`` builds only.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X6
     - The unit is idle and a BAD_ID beat is taken at edge ``r``. A STATUS
       read whose setup cycle starts at ``r`` returns IDLE 1, although
       CNT_BUS_ERROR only holds the beat from edge ``r+2``. The interface
       counts every counter holding its events as part of IDLE. Nothing the
       unit waits for is busy, and the counter event of that cycle is not
       yet in the registered event stage that IDLE looks at. Software cannot
       read the counter in that same cycle, so the counter is exact again by
       any later read.
     - Low
     - IDLE also requires the counter events of the read's own setup cycle
       to be zero, beside the registered event stage.
     - ``test_xlate_idle_after_bad_id_beat``
   * - X7
     - The interface lets a beat name an MSHR whose AR handshake is at the
       same edge, but the testbench's subordinate picks its beat before it
       samples AR, so no test ever sent one. The RTL sets the outstanding
       flag at the AR edge and decodes the registered beat a cycle later, so
       it takes such a beat, but that path had never run.
     - Low
     - No RTL change. The test answers reads at their AR edge, checks a cold
       miss at exactly 8 cycles with a read latency of 0, and runs 1,500
       random lookups with invalidations racing those beats.
     - ``test_xlate_beat_at_its_ar_edge``, passes on both builds
   * - X8
     - The drop of a fill at the pick of a directory WRITE that wraps the
       generation had no test. The ALL, the reserved kind and a wrapping SEQ
       were covered, but the WRITE's wrap reaches the fill decision through
       its own term.
     - Low
     - No RTL change. The test places the CMD write so that the beat falls
       from two edges before the WRITE's acceptance to three after, then
       brings the generation back and looks the pair up again.
     - ``test_xlate_write_wrap_against_fill``, passes on both builds
   * - X9
     - Several assertions restate the logic that drives the signal they
       check, so they cannot fail in the top level. ``a_take_current_epoch``
       compares the take's epoch with the register it is wired from.
       ``a_take_only_when_open`` and ``a_no_take_at_item`` check a term of
       ``lookup_go``. ``a_one_alloc``, ``a_resolve_alloc_order`` and
       ``a_resolve_alloc_wait`` check terms of ``res_alloc``.
       ``a_command_not_refused``, ``a_command_kind_defined``,
       ``a_cmd_not_busy``, ``a_cmd_starts_something`` and
       ``a_cmd_kind_defined`` check terms of the CMD decode.
       ``a_no_fill_at_clear_all`` checks the same expression that gates the
       fill, and ``a_pick_set`` compares the set with the same function that
       made it.
     - Low
     - None needed for function. They guard against a wiring change only,
       and they should not be counted as checks of the rules they name,
       which rest on the scoreboard tests. The top level's copies of the
       pick and allocation checks, and its check that a handshake has a
       valid response, which the response unit's wiring makes always true,
       were removed, because the units carry the same checks.
     - Reasoning only, since no test can make them fail
   * - X10
     - Logic that no test can reach: the restore path of ``tkv_rr_arb``
       (``i_restore`` is tied low in the front end) and the clear sweep of
       ``tkv_ram`` (``i_clear`` is tied low in the directory and the ways).
     - Low
     - None needed. Synthesis removes both, and a line-coverage exclusion
       should give this reason.
     - Reasoning only
   * - X11
     - No simulation build reaches the top of the parameter ranges: TAG_W 1
       and 16, SEQ_W 10, BLOCK_W 20, TLB_SETS 256, RSP_DEPTH 16, and the way
       word of more than 64 bits that uses two RAMs per way. The
       ``xl_small``, ``xl_mid`` and ``xl_default`` builds stop short of them.
     - Medium
     - The ``xl_wide`` build runs eleven of the tests at the top of every
       range (8 ports, TAG_W 16, SEQ_W 10, BLOCK_W 20, 256 sets of 4 ways, 16
       MSHRs, RSP_DEPTH 16, ADDR_W 48, GEN_W 4), where a way word is 67 bits
       and takes two RAMs. TAG_W 1 is still only linted, because one port
       can then hold only two unanswered tags.
     - ``make -C dv test-xl_wide``, ``make lint-xl_wide``
   * - X12
     - The unissued queue kept one position per miss in resolve order. The
       misses that attach at a take die wherever they sit, so dead positions
       stayed between live ones until the head passed them, and the span
       from head to tail could outgrow the NUM_PORTS x RSP_DEPTH positions
       while fewer misses were live. Default build, reads of 50 to 200
       cycles and rare ARREADY: a miss was pushed over a live position after
       about 470 cycles.
     - High
     - The queue holds one group per key in order of its oldest miss, and
       each miss sits at its own slot with the index of its group. A take
       removes the head group whole, so groups leave only at the head, and
       every live group has a live miss, so one place per response entry
       is always enough.
     - ``test_xlate_random_slow_memory`` on ``xl_default`` (seed 43), and
       ``test_unissued_every_slot_with_merges`` in ``dv/unit/xlate_miss``
   * - X13
     - Many-seed runs of the random tests saw a pair read a second time
       while its first read was outstanding, after a SEQ of another
       sequence. That SEQ had wrapped its sequence's generation, which does
       what ALL does and makes every MSHR stale, so the second read is the
       unit's designed behaviour. The interface's rule of covering
       invalidations left the wrap out, so the testbench took the read for a
       fault (xl_small seeds 1003 and 1011, xl_mid seeds 1012 and 1029).
     - Low
     - The interface counts a SEQ or WRITE that wraps a generation as
       covering every pair, and the reference model does the same. No RTL
       change.
     - ``test_xlate_second_read_after_wrap_*`` (one per seed),
       ``test_wrap_allows_second_read`` and
       ``test_sequence_invalidation_of_another_sequence_keeps_one_read`` in
       ``dv/model/test_xlate_model.py``
