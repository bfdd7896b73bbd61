Design review
=============

The plan was reviewed before any RTL was written, by reviewers who saw only the
requirements and the plan. Each row below is a fault that they showed with a
concrete case, together with the fix that the design now carries. Rows R10 and
R11 were found while the engine pipeline in ``architecture.rst`` was worked
out, by tracing the same kind of cases through it. The pipeline itself has not
yet had a separate review by people outside the design. The last column names
the test or run that covers the case, or says plainly that nothing covers it
yet.

Tests named ``test_*`` are top-level cocotb tests under ``dv/tests`` and run in
``make test`` on every build. Unit tests are under ``dv/unit``.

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
       place. Probes and removes look at the queue, the walker staging and the
       bitmap.
     - ``test_free_below_queue_head``, ``test_free_meets_alloc_of_buddy``,
       ``test_random_mixed``, free map unit test
   * - R2
     - Probes held a whole map. Every free of order 8 or below probes map 8, so
       frees ran one per 4 to 5 cycles, and with eight streams freeing back to
       back the 32nd free was coalesced 33 to 97 cycles after acceptance
       against a bound of 28.
     - High
     - Holds are per probed word. The issue unit keeps the frees in X1 and X2
       in its scoreboard and holds a younger free only when the two share a
       probed word, so frees to different words fire one per cycle.
     - ``test_frees_back_to_back_all_streams`` and ``test_frees_behind_batch``
       check the results and print the free latency. The latency bound is not
       asserted yet.
   * - R3
     - Wait rules chained unrelated operations. A batch, then a free of an
       unrelated order-3 block, then an order-1 allocation answered the
       allocation about 24 cycles after acceptance, and alternating
       allocation and free pairs took 4 to 7 cycles per pair.
     - High
     - An allocation waits for an older free only when the free's order is at
       or below the highest order that the allocation's plan reads. A free
       waits for no allocation, because the order table looks up pending marks.
     - ``test_batch_free_alloc_sequence`` (the three-request sequence, latency
       printed), ``test_alternating_alloc_free`` (throughput printed, below
       the target, see the README)
   * - R4
     - A batch of 16 blocks scattered one per leaf word (pages 64i+1) or one per
       summary word (pages 4096i) needed 23 to 40 cycles through one leaf RAM,
       and a second batch behind it about 35.
     - High
     - Each map keeps its 16 lowest free blocks in a sorted register queue, so
       a batch pops its share in one cycle. The refill walker restores the
       queue in the background.
     - ``test_batch_scattered`` checks the results. Back-to-back batches still
       wait for refills and miss the latency bound (see the known issues in
       the README).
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
     - Marks are kept per allocation in a mark buffer, written one table word
       at a time with a mask, and looked up by every check. Checks take the
       RAM port first. Tables over 4,096 bits have two banks with write
       buffers.
     - Order table unit test (burst of frees behind marks),
       ``test_batch_capacity``, ``test_frees_behind_batch``. The throughput of
       a batch-heavy mix is not measured yet.
   * - R7
     - A watermark built on the capacity saturated at 16 could never clear.
       With 2048 free order-9 blocks and an order-9 threshold of 64 the
       interrupt stayed asserted.
     - Medium
     - The watermark uses the exact capacity, summed from the exact counts in
       its own pipelined adder tree.
     - Not covered yet. The watermarks come with the full register block.
   * - R8
     - Building every array up to 4,096 bits from flops put the 2^14-page build
       at 75,000 to 90,000 cells, about twice what routes in reasonable time.
     - Medium
     - Arrays of 1,024 to 4,096 bits use ``fakeregfile_64x64``. Place and route
       runs whole only if the netlist stays near 40,000 cells.
     - Not measured yet. ``make synth-pnr`` has not finished. An RTL
       elaboration counts about 51,100 flop bits at 2^14 pages, mostly in the
       RAM write buffers, so the build is already above the size that routes
       whole.
   * - R9
     - The batch capacity check as a ten-operand adder tree after the choice of
       the order is about 1.9 to 2.0 ns against a 1.876 ns cycle.
     - Medium
     - The issue unit keeps the capacity of every order, saturated at 16, in
       registers. An allocation that could see a stale capacity waits one
       cycle instead.
     - Not timed yet, because ``make synth`` has not finished. The
       ``fired_cap_is_current`` assertion in the issue unit
       checks in every simulation that a fired plan used the exact capacity.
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
       order that gets a tail is empty at that point, so the insert needs no
       search.
     - ``test_free_merges_with_split_tails``
