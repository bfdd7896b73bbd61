Tilefish-KVPA interface specification
=====================================

Tilefish-KVPA hands out page indices from a pool of NUM_PAGES pages of
64 KiB. A block of order ``m`` is ``2^m`` contiguous pages whose first page is
a multiple of ``2^m``, for ``m`` from 0 to MAX_ORDER-1. Clients on up to eight
streams ask for blocks and give them back, and the block merges freed buddies
so that the pool never fragments for good. The block only manages indices. It
never touches HBM.

This page is everything that can be seen at the ports and registers. It is
written so that a testbench and a reference model can be built from it alone.

Parameters
----------

===============  =========  ===============================================
Parameter        Default    Range and meaning
===============  =========  ===============================================
NUM_PAGES        2^20       Pool size in pages, a power of two from 2^12
                            to 2^20
MAX_ORDER        10         Number of orders, 4 to 10. Orders are
                            0 to MAX_ORDER-1
NUM_STREAMS      8          Request and response channel pairs, 1 to 8
TAG_W            8          Tag width, 1 to 16
RSP_SLOTS        6, 3, 2    Responses that one stream can have outstanding,
                            1 to 8. The default follows NUM_STREAMS (6 for
                            one stream, 3 for two, 2 from three on, see
                            Performance)
NUM_RSV          4          Reserved ranges, 1 to 8
RSV_BASE         all 0      First page of each reserved range, 32 bits each
RSV_COUNT        all 0      Pages in each reserved range, 32 bits each
===============  =========  ===============================================

``RSV_BASE`` and ``RSV_COUNT`` are packed arrays of NUM_RSV 32-bit fields,
range ``i`` in bits ``32*i+31`` to ``32*i``.

Ports
-----

Every signal is sampled on the rising edge of ``i_clk``. Per-stream signals
are packed arrays with stream ``s`` in the ``s``-th field, so ``i_req_order``
holds stream ``s`` in bits ``4*s+3`` to ``4*s``. In ``o_rsp_page`` the field
of stream ``s`` and entry ``e`` starts at bit ``20*(16*s+e)``.

==================  ======  =====================  ===============================
Port                Dir     Width                  Meaning
==================  ======  =====================  ===============================
``i_clk``           in      1                      Clock
``i_rst_n``         in      1                      Synchronous reset, active low
``i_req_valid``     in      NUM_STREAMS            Request valid
``o_req_ready``     out     NUM_STREAMS            Request ready
``i_req_tag``       in      NUM_STREAMS x TAG_W    Tag, returned in the response
``i_req_op``        in      NUM_STREAMS x 2        Operation code
``i_req_order``     in      NUM_STREAMS x 4        Order
``i_req_count``     in      NUM_STREAMS x 5        Block count of a batch
``i_req_page``      in      NUM_STREAMS x 32       First page of a free
``o_rsp_valid``     out     NUM_STREAMS            Response valid
``i_rsp_ready``     in      NUM_STREAMS            Response ready
``o_rsp_tag``       out     NUM_STREAMS x TAG_W    Tag of the request
``o_rsp_status``    out     NUM_STREAMS x 3        Status code
``o_rsp_count``     out     NUM_STREAMS x 5        Valid entries in ``o_rsp_page``
``o_rsp_page``      out     NUM_STREAMS x 16 x 20  First pages of the blocks
``i_psel``          in      1                      APB4 select
``i_penable``       in      1                      APB4 enable
``i_pwrite``        in      1                      APB4 write
``i_paddr``         in      12                     APB4 byte address
``i_pwdata``        in      32                     APB4 write data
``i_pstrb``         in      4                      APB4 write strobes
``i_pprot``         in      3                      APB4 protection, ignored
``o_pready``        out     1                      APB4 ready
``o_prdata``        out     32                     APB4 read data
``o_pslverr``       out     1                      APB4 error
``o_irq``           out     1                      Interrupt, active high
==================  ======  =====================  ===============================

Handshakes
----------

A request is accepted on a rising edge where ``i_req_valid`` and
``o_req_ready`` of its stream are both high. Once ``i_req_valid`` is raised it
must stay high, with the payload unchanged, until the request is accepted.
The block decodes the payload in the cycles before acceptance and relies on
this. ``o_req_ready`` comes from a register and may depend on
``i_req_valid`` and the payload of earlier cycles only. At most one request is accepted per cycle over all
streams, so acceptance defines one total order of all requests.

A response is taken on a rising edge where ``o_rsp_valid`` and
``i_rsp_ready`` of its stream are both high. The response holds its payload
until it is taken. Responses on one stream leave in the order in which their
requests were accepted. A response is written in one cycle and is valid from
the next cycle if no older response of its stream is left to take by then. A
written response that waits behind an older one is valid from the cycle that
starts at the edge that takes the older one. A request is outstanding from its
acceptance until its response is taken, and a stream stops being accepted
while it has RSP_SLOTS requests outstanding. Other streams go on without delay.

The block can hold a valid request at the port, with ``o_req_ready`` low,
whenever accepting it would make it wait inside the engine. This happens to an
ALLOC or BATCH whose blocks are not yet in the free map's queues, to a FREE
that could take a queued block away from an allocation that holds the turn
(see below), to a request behind a chain of FREEs whose merges are still
unresolved, and to any request while internal buffers are full. A held
request is not timed, because latency starts at acceptance.

The holds count queue entries. The queue of every order holds up to 16 of
the lowest free blocks of that order. An accepted request claims entries
until it has left the engine: an ALLOC or BATCH of ``N`` blocks at order ``k``
claims ``ceil(N / 2^(j-k))`` entries at each order ``j`` from ``k`` to
``k+3`` and one at every order above, and a FREE claims one at each order
from its own to MAX_ORDER-2, for the buddy that it may take out of the queue.
A FREE is claimed whether or not it merges, because its buddy is only seen
when it probes. The spare entries of an order are its queued blocks less all
claims. An order whose queue holds every free block of the order is stocked.
A stocked order has room for any request while its queue also has room for
one more block for every FREE in flight at or below its order, because then
no FREE can push a queued block out to the bitmap. Otherwise it has 17 spare
entries less the claims (16 at the top order, where FREEs claim nothing). A
FREE counts here from its acceptance until its response is valid. For
example, with the order-0 queue full and holding every free block, one FREE
of order 0 in flight leaves room for a BATCH of 16 at order 0, and two leave
room for 15, so such a batch waits at the port until the FREEs are answered
and the walker has brought a pushed block back.

Holding is fair. Between the cycle after the first cycle in which a stream
presents an ALLOC or BATCH and the cycle that accepts it, at most
NUM_STREAMS - 1 ALLOC or BATCH requests of other streams are accepted. A
request accepted in that first cycle was granted before the new request could
be seen and is not counted. A large batch therefore cannot be
starved by smaller allocations that keep emptying the queues. Cycles in which
the waiting stream's oldest response is valid and not taken do not count,
because other streams must not wait for a stream that holds back its own
responses. The count starts again in the cycle after the one that takes that
response. A request accepted in the cycle that takes it was granted while the
response still waited and is not counted, like one accepted in the first
cycle. FREEs of other streams can still be accepted in that time.

The ready of a stream is registered, and the block decides it from the
payload of the cycle before. A request that rises while another stream is
valid is therefore accepted two cycles after its valid rises at the
earliest. A request of a stream that is alone (no other ``i_req_valid``
high) is accepted in the cycle after its valid rises when it needs no more
queue entries than are spare, it has a free response slot, the issue queue
has room and no free map from its order up is busy. An allocation also
waits for a busy order table and for a free map from its order up, below
the top order, that is about to become busy, and a FREE waits for a request
held at an order that it probes. A lone stream also keeps its ready after
an acceptance when any next request could go ahead, that is when every order
has 16 spare entries after the request just accepted or is stocked with room
for any request, no free map or order table is busy, no free map below the
top order is about to become busy, and the stream still has a free response
slot after that request. For example, a FREE of order 0 into a full order-0
queue with more free blocks in the bitmap leaves 15 spare entries there, so
the stream gets no repeat. The request accepted on a repeat is followed by a
gap of one cycle. A lone stream is never held for another stream.

A request that holds the allocation turn (it is the first ALLOC or BATCH from
the turn pointer) is accepted at most ``H`` cycles after it takes the turn,
not counting cycles in which its stream's oldest response is valid and not
taken::

   H = 3 + (NUM_STREAMS - 1) + sum over e of (L_old + W_e) + t * (L_old + 144)

``L_old = max(20, 2*MAX_ORDER+8)`` is the longest latency bound of the
requests accepted before it, which covers its own response slots and the
claims of those requests. The sum runs over the orders ``e`` at which it
waits, at most the orders from its own up, each counted once. ``W_e`` is
``R``, the refill time of 16 blocks at that order for the pool's layout
(the microarchitecture, section "Refill time"), when it waits for a refill there,
and 16 when it waits for the free map of that order to drain. With one free
block in every leaf word, or up to 16 in one word, ``R = 16 + S + 5``, where
``S`` is the number of summary levels above the order-0 leaf of
NUM_PAGES/64 words (divided by 64, rounding up, until one word is left).
``S`` is 1 at 2^12 pages, 2 from 2^13 to 2^18 and 3 at 2^19 and 2^20, so
``R`` is 22, 23 and 24 cycles. With one free block in every level-1 word (a
word of the first summary level, which covers 64 leaf words or 4,096 pages at
order 0) the walker takes two cycles a block (39 cycles at 2^20 pages). ``t`` is 1
when it waits for the order table, whose mark buffer of at most 9 entries
of 16 words drains one word per cycle. Once the block holds the request at an
order it accepts no FREE that probes that order until the request is
accepted, so no order comes back. ``3`` covers the registered inputs, the
grant and one FREE granted in the cycle in which the wait starts, and
``NUM_STREAMS - 1`` the FREEs of other streams that the arbiter may grant
before it once it can go. A request that waits for nothing is accepted within
``3 + (NUM_STREAMS - 1)`` cycles of taking the turn, and a request that holds
the turn from its first valid cycle is answered within ``H + 20`` cycles of
it.

An ALLOC or BATCH that waits for the turn is accepted after at most
NUM_STREAMS - 1 allocations of other streams have held the turn, each for at
most its own ``H``, and then within its own ``H``, not counting the cycles
that the fairness rule above leaves out. There is no closed form for that
sum, because each ``H`` counts what its holder waits for in the state that it
meets. A FREE takes no turn, and its wait at the port has no bound. It is held
from the cycle after the allocation that holds the turn first waits at an
order that the FREE probes, or for the order table, until that allocation is
accepted, and while a free map from its order up is busy. A run of
allocations that each wait for a refill can therefore hold it for many of
their turns.

A REINIT does not restart the allocation turn. A request that still presents
when acceptance stops keeps its place, and the count of ALLOC or BATCH
acceptances of other streams carries on after the pool is built. Cycles from
the CTRL.REINIT write until acceptance resumes are not counted in ``H``.

Latency is counted in cycles from the rising edge that accepts a request to
the first rising edge at which its response is valid, leaving out the cycles
in which an older response of its stream is valid and not taken. Response
backpressure is not part of the latency, because a response that was valid
and not taken counts as answered.

Operations
----------

=======  ======  ===========================================================
Code     Name    Meaning
=======  ======  ===========================================================
0        ALLOC   Allocate one block of order ``order``
1        FREE    Free the block of order ``order`` that starts at ``page``
2        BATCH   Allocate ``count`` blocks of order ``order``, all or none
3        --      Reserved, answered ``BAD_REQUEST``
=======  ======  ===========================================================

``i_req_count`` is read by BATCH only and ``i_req_page`` by FREE only.

Every accepted request produces exactly the response that it would produce
if all requests ran one at a time in acceptance order. The policy is
deterministic, so the response of every request can be predicted from the
sequence of accepted requests.

Allocation policy
~~~~~~~~~~~~~~~~~

An ALLOC of order ``k`` takes the lowest free block of the smallest order
``j >= k`` that has a free block. If ``j > k``, the block is split. The
allocation keeps its lowest ``2^k`` pages, and the upper halves at orders
``j-1`` down to ``k`` become free blocks. For example, with only the order-3
block at page 8 free, an ALLOC of order 0 returns page 8 and leaves free the
blocks of page 9 (order 0), page 10 (order 1) and page 12 (order 2).

A BATCH of ``N`` blocks returns exactly the ``N`` blocks, in the same order,
that ``N`` ALLOC requests of order ``k`` accepted back to back would return.
If fewer than ``N`` could be allocated it returns NO_SPACE and changes
nothing. A batch never leaves part of its work behind.

Free and coalescing
~~~~~~~~~~~~~~~~~~~

A FREE of ``(page, k)`` is valid when a live block of order ``k`` starts at
``page``. A live block is one returned by an ALLOC or BATCH and not freed
since. A valid FREE makes the block free and then merges it with its buddy,
the block of the same order whose index differs in the lowest bit
(``(page >> m) ^ 1`` at order ``m``), as long as the buddy is free, up to
order MAX_ORDER-1. An invalid FREE changes nothing.

A FREE's response is valid once the merge is complete for every request
accepted after it.

Status codes
~~~~~~~~~~~~

The first matching row decides the status.

=====  ===============  =========================================================
Code   Name             When
=====  ===============  =========================================================
2      BAD_REQUEST      Operation code 3, ``order`` at or above MAX_ORDER, or a
                        BATCH with ``count`` 0 or above 16
3      BAD_RANGE        FREE with ``page`` at or above NUM_PAGES
4      MISALIGNED       FREE with ``page`` not a multiple of ``2^order``
5      NOT_ALLOCATED    FREE where no live block starts at ``page``
6      WRONG_ORDER      FREE where a live block of another order starts at
                        ``page``
1      NO_SPACE         ALLOC or BATCH that cannot be satisfied
0      OK               Otherwise
=====  ===============  =========================================================

A response with a status other than OK changes no state. ``o_rsp_count`` is
1 for an ALLOC with OK, ``count`` for a BATCH with OK and 0 otherwise. The
entries of ``o_rsp_page`` at and beyond ``o_rsp_count`` read as zero.

Requests that meet on one block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Because requests take effect in acceptance order, two requests that meet on
one block or buddy pair behave as if the earlier one had finished before the
later one was accepted, even when they are accepted in consecutive cycles on
different streams. The cases that a testbench should expect are these.

- A FREE of block ``X`` accepted right after an ALLOC that returned ``X``'s
  buddy does not merge with it. Accepted right before that ALLOC, the FREE
  merges with the buddy, and the ALLOC then splits the merged block, so the
  ALLOC may return ``X`` itself.
- Two FREEs of one block: the first returns OK and the second NOT_ALLOCATED.
- A FREE of a block followed by a FREE of its buddy: the second merges with
  the first.
- A FREE followed by an ALLOC that can only be satisfied by the merged block:
  the ALLOC returns the merged block's lowest pages, never NO_SPACE.
- A FREE of a page that a younger request allocates: the FREE is judged on
  the state before the younger request.

Reserved ranges and the initial pool
------------------------------------

Range ``i`` reserves the pages from ``RSV_BASE[i]`` to
``RSV_BASE[i] + RSV_COUNT[i] - 1``, with the sum taken without wrap-around,
so a range never reaches back to page 0. A range with a count of zero is empty,
ranges may overlap and be unaligned, and pages at or beyond NUM_PAGES are
ignored. A reserved page is never handed out, and a FREE of it returns
NOT_ALLOCATED.

After reset the pool is the set of maximal free blocks around the reserved
ranges. They are found by walking from page 0 upward. At each unreserved page
``p`` the block is the largest order ``m`` below MAX_ORDER for which ``p`` is a
multiple of ``2^m`` and all of ``p`` to ``p + 2^m - 1`` are unreserved and
below NUM_PAGES. The walk then continues at ``p + 2^m``. With NUM_PAGES 2^12,
MAX_ORDER 4 and one range of base 5 and count 6, the pool starts with page 0
(order 2), page 4 (order 0), page 11 (order 0), page 12 (order 2), page 16
(order 3), and so on in blocks of order 3.

Reset and initialization
------------------------

``i_rst_n`` is registered once before it reaches the logic, so the block
acts on it two cycles late. The logic is reset at the second rising edge
after the first edge at which ``i_rst_n`` is low, at every edge after that
while it stays low, and at the second edge after the last edge at which it is
low. One edge with ``i_rst_n`` low is enough for a reset.

From the cycle after the first edge with ``i_rst_n`` low, and until
initialization completes, ``o_req_ready`` and ``o_rsp_valid`` are low. No
request is accepted and no response is given in that time. Every other output
takes its reset value from the third cycle after that first edge, and
``STATUS.INIT_BUSY`` reads 1 from then until initialization completes. A
reset discards every outstanding request and every live allocation,
including any request that the stream saw accepted in the cycle before the
first low edge. A stream may drop ``i_req_valid`` from the first edge with
``i_rst_n`` low, and a request that it presented then is discarded. The first APB transfer after a reset may start its setup phase
in the third cycle with ``i_rst_n`` high.

Initialization first clears every RAM. The clear takes ``C`` cycles, the
depth of the order-0 free leaves and allocated bits (``NUM_PAGES / 64``
words) up to the 128 rows of a register file macro, plus one cycle from 2^18
pages on, where those RAMs are grouped grids that write through one central
register.

============  =====
NUM_PAGES     ``C``
============  =====
2^12          64
2^13 to 2^17  128
2^18 to 2^20  129
============  =====

The initializer then walks the pool as described above, one step every two
cycles. A step either emits one block of the initial pool or, at a reserved
page, jumps to the end of the lowest-numbered range that holds the page,
clipped to NUM_PAGES. Overlapping ranges therefore cost one jump each. With
``B`` blocks and ``J`` jumps, ``STATUS.INIT_BUSY`` falls exactly
``C + 2 * (B + J) + 17`` cycles after the first cycle with ``i_rst_n`` high. The 17 cycles are two in
which the logic leaves reset, two that issue the clear, four in which the
busy flags of the RAMs reach the initializer after it, the cycle that ends the
walk and eight in which the last blocks settle and the engine must be idle
before ``INIT_BUSY`` falls.

At 2^20 pages with no reserved range the walk emits 2,048 blocks of order 9
and no jump, so initialization takes 129 + 4,096 + 17 = 4,242 cycles
(``make -C dv test-default`` prints it). At
2^14 pages and MAX_ORDER 10 with the ranges (700, 300), (900, 1000),
(8191, 2) and (16000, 1000) the walk emits 53 blocks and jumps four times,
from page 700 to 1000, from 1000 to 1900, from 8191 to 8193 and from 16000 to
the end of the pool, so it takes 128 + 2 * 57 + 17 = 259 cycles
(``make -C dv test-mid``).

After a ``CTRL.REINIT`` write that is taken the initializer first waits until
the engine is idle, which means that no accepted request waits for its response to be
written, no update is pending in a free map or the order table, and every
free map's queue holds its lowest free blocks. It must see the engine idle
for five cycles in a row, and it sees the idle state of the engine two cycles
late. ``STATUS.INIT_BUSY`` then reads 1 for
``W + C + 2 * (B + J) + 20`` cycles from the cycle after the write, where
``W`` counts the cycles after the write before the initializer's run of five
idle cycles begins. ``W`` is 0 when the engine was idle in the write cycle and
the two cycles before it and accepts no request in the write cycle other
than one answered at acceptance (a decode error), and otherwise two more than
the cycles until the engine is idle. A REINIT on an idle block of 2^20 pages
with no reserved range therefore takes 4,245 cycles.
A REINIT is taken only while INIT_BUSY reads 0 (see "Reinitialization" below),
so no RAM clear or walk is in progress when ``W`` is counted, and ``W`` counts
only the work that accepted requests left in the engine.

The top-level testbench checks every initialization against this time, after
reset and after every REINIT, and fails if ``STATUS.INIT_BUSY`` falls earlier
or later. Pending map and table updates and queue refills are not visible at
the ports, so there ``W`` can only be bounded. The engine is busy in the cycle
before a response first shows valid, unless that response waited behind an
older one of its stream or was written at acceptance, which gives the lower
bound. The upper bound allows the drain of a free map, a refill and a full
mark buffer after the last response.

Performance
-----------

These bounds hold at every build in the parameter ranges. They are measured
by the top-level tests, which fail on a miss.

=================================  ==========================================
Target                             Bound
=================================  ==========================================
ALLOC or BATCH latency             20 cycles, whenever a block of the
                                   requested order or larger exists (for a
                                   BATCH, whenever it fits), at any
                                   fragmentation
FREE latency                       2*MAX_ORDER+8 cycles, so the free is fully
                                   coalesced when its response is valid
Delay of an ALLOC by a FREE        4 cycles, against the latency of the same
                                   ALLOC in an otherwise idle engine
Aggregate throughput               One accepted request every 2 cycles under
                                   sustained mixed traffic on every stream,
                                   with responses taken at once
=================================  ==========================================

An ALLOC or BATCH answered NO_SPACE is answered within the same 20 cycles. A
decode error (BAD_REQUEST, BAD_RANGE or MISALIGNED) is written in the cycle
that accepts it, so its response is valid from the cycle that starts at the
accepting edge, a latency of 1, unless it waits behind an older response of
its stream (see "Handshakes").

The throughput bound holds for the default RSP_SLOTS, which follows
NUM_STREAMS::

   RSP_SLOTS = max(2, ceil(6 / NUM_STREAMS))

that is 6 slots for one stream, 3 for two and 2 from three streams on. A
request holds its slot from acceptance until the cycle after its response is
taken, which is its latency plus two cycles: 7 for an ALLOC in an idle engine
(answered after 5 cycles), 8 for a FREE and up to 10 for an ALLOC delayed by
a FREE. NUM_STREAMS streams with S slots each accept at most
``NUM_STREAMS * S`` requests per 10 cycles in the worst mix, so
``NUM_STREAMS * S >= 6`` keeps one request every 2 cycles with a margin. The
port adds its own limit. One stream alone is accepted at most once every two
cycles, or twice every three where repeats are given, and each of several
streams at most once every three cycles. A build with fewer slots than the
default is limited by latency instead.

Registers
---------

The register block is an APB4 slave on ``i_clk``. Every access completes with
``o_pready`` in its first access cycle, so an access takes two cycles. An
access returns ``o_pslverr`` high and changes nothing when its address is not
in the table below, when ``i_paddr`` is not a multiple of 4, or when it writes
a register marked RO. A write changes only the bytes whose ``i_pstrb`` bit is
set. A write takes effect at the end of its access cycle, and a read returns
the value in its setup cycle. Bits not listed in a register read as zero and
ignore writes. ``i_pprot`` is ignored.

==================  ===============  ======  ====================================
Address             Name             Access  Contents
==================  ===============  ======  ====================================
0x000               ID               RO      Bits 31:16 BLOCK 0x544B, bits 15:8
                                             MAJOR, bits 7:0 MINOR
0x004               PARAMS           RO      Build parameters, see below
0x008               STATUS           RO      Bit 0 INIT_BUSY, bit 1 IDLE
0x00C               CTRL             RW      Bit 0 REINIT
0x010               IRQ_STATUS       W1C     Interrupt events, see below
0x014               IRQ_ENABLE       RW      Same bits as IRQ_STATUS, reset 0
0x018               WMARK_STATUS     RO      Bit ``m`` set while AVAIL_m is
                                             below WMARK_m
0x020               ERR_LEVEL        RO      Bits 3:0, records in the error log
0x024               ERR_DROPPED      RW      Bits 7:0, rejected requests that
                                             found the log full, saturating at
                                             255. Any write with ``i_pstrb``
                                             bit 0 set clears it
0x028               ERR_INFO         RO      Oldest record, see below
0x02C               ERR_PAGE         RO      ``i_req_page`` of the oldest record
0x030               ERR_POP          RW      A write with bit 0 set and
                                             ``i_pstrb`` bit 0 set removes the
                                             oldest record. Reads as zero
0x040 + 4*i         RSV_BASE_i       RW      First page of reserved range ``i``
0x060 + 4*i         RSV_COUNT_i      RW      Pages in reserved range ``i``
0x100 + 4*m         FREE_m           RO      Free blocks of order ``m``
0x140 + 4*m         WMARK_m          RW      Low watermark of order ``m``, bits
                                             log2(NUM_PAGES):0, reset 0
0x180 + 4*m         AVAIL_m          RO      Order-``m`` blocks that could still
                                             be allocated
==================  ===============  ======  ====================================

Registers indexed by ``i`` exist for ``i`` below NUM_RSV and those indexed by
``m`` for ``m`` below MAX_ORDER. Any other address in their ranges is
unmapped.

BLOCK is the code of the block ("TK" in ASCII), and MAJOR and MINOR give its
release. This build is version 0.9, ahead of the first release, and reads
ID as 0x544B0009.

PARAMS holds log2(NUM_PAGES) in bits 4:0, MAX_ORDER in bits 11:8,
NUM_STREAMS - 1 in bits 15:12, NUM_RSV in bits 19:16 and RSP_SLOTS in bits
23:20.

STATUS.INIT_BUSY reads 1 from reset, and from a CTRL.REINIT write that is
taken, until the pool is built. STATUS.IDLE reads 1 in a cycle exactly when
every request accepted by the edge that starts that cycle has had its response
written in an earlier cycle, so that the response is valid in that cycle
unless an older response of its stream is left to take (see "Handshakes"). A
response that is valid and not yet taken does not count. No request is
accepted during a build, so IDLE can read 1 while INIT_BUSY reads 1.

Free counts and watermarks
~~~~~~~~~~~~~~~~~~~~~~~~~~

``FREE_m`` is the number of free blocks of order ``m``. It is exact whenever
STATUS.IDLE reads 1 and STATUS.INIT_BUSY reads 0. During a build it is not,
because the reset or the RAM clear sets it to 0 and it then counts the blocks
that the walk has emitted so far.

``AVAIL_m`` is the number of order-``m`` blocks that the free pool could
still hand out, the sum of ``FREE_j * 2^(j-m)`` over every ``j`` from ``m``
to MAX_ORDER-1. It is exact, never saturated, and follows the free counts with
a lag of at most 8 cycles. WMARK_STATUS bit ``m`` is 1 while ``AVAIL_m`` is
below ``WMARK_m`` and follows ``AVAIL_m`` in the same cycle. A threshold of 0
never reports, and a threshold above ``NUM_PAGES >> m`` always reports.

Error log
~~~~~~~~~

Every request answered BAD_REQUEST, BAD_RANGE, MISALIGNED, NOT_ALLOCATED or
WRONG_ORDER leaves one record in the error log, a FIFO of 8 records. NO_SPACE
is not an error and is not logged. A record that finds the log full is dropped
and counted in ERR_DROPPED. A pop that takes effect in the cycle in which a
record arrives makes room for it first, and a record dropped in the cycle of
a write to ERR_DROPPED is counted after the clear.

ERR_INFO shows the oldest record: the status code in bits 2:0, the stream in
bits 6:4, the order in bits 11:8 and the tag in bits 31:16. ERR_PAGE holds the
32-bit ``i_req_page`` of the same request as it was at acceptance. Both read
as zero when the log is empty, and a pop (see ERR_POP) moves on to the next
record.

Records are logged in the order in which they arrive. BAD_REQUEST,
BAD_RANGE and MISALIGNED are found at acceptance, NOT_ALLOCATED and
WRONG_ORDER in the engine a few cycles later. A decode error's record arrives
in the cycle that starts at the edge that accepts its request, and a check
error's in the cycle in which its FREE's response is written. A record's
ERROR or DROPPED event is in the cycle in which it arrives, and a record that
is kept counts in ERR_LEVEL and can be read from the next cycle. A decode
error can therefore be logged ahead of the check error of an older FREE.
Records of one kind keep acceptance order, and a check error whose record
arrives in the same cycle as a decode error's is logged first.

Interrupt
~~~~~~~~~

IRQ_STATUS collects events. A bit is set at the end of the cycle of its
event, so a read whose setup is in the next cycle returns it. The bit stays
set until software writes 1 to it. An event in the same cycle as the write
wins, and the bit stays set.

===  ==========  ============================================================
Bit  Name        Event
===  ==========  ============================================================
0    ERROR       A record entered the error log
1    DROPPED     A rejected request found the error log full
2    LOW_WATER   Some bit of WMARK_STATUS is 1 (set in every such cycle)
3    INIT_DONE   Initialization finished, after reset or after REINIT (the
                 first cycle in which STATUS.INIT_BUSY reads 0)
===  ==========  ============================================================

``o_irq`` comes from a register and is high when any bit is set in both
IRQ_STATUS and IRQ_ENABLE, one cycle after that is true.

Reinitialization
~~~~~~~~~~~~~~~~

Writing 1 to CTRL.REINIT while STATUS.INIT_BUSY reads 0 rebuilds the pool
from the reserved ranges in RSV_BASE_i and RSV_COUNT_i. ``o_req_ready`` falls
in the cycle after the write, and every request accepted before it runs to
completion and is answered as usual. Once the engine is idle (see "Reset and
initialization"), every live allocation is discarded and the initializer runs
as after reset. CTRL.REINIT and STATUS.INIT_BUSY read 1 from the write until
the pool is built, and acceptance then resumes. CTRL.REINIT reads 0 during
the build after a reset. Writing 0 has no effect.
Responses that are valid and not yet taken stay valid. The error log,
ERR_DROPPED, the thresholds, IRQ_ENABLE and the reserved-range registers keep
their values. A reset sets the reserved-range registers back to the
RSV_BASE and RSV_COUNT parameters.

A build keeps the reserved ranges of its start. The build after a reset uses
the RSV_BASE and RSV_COUNT parameters, and a build started by a CTRL.REINIT
write uses the values that RSV_BASE_i and RSV_COUNT_i hold in the access cycle
of that write, which include every earlier write. A write of RSV_BASE_i or
RSV_COUNT_i while STATUS.INIT_BUSY reads 1 is accepted as at any other time.
It returns ``o_pslverr`` low and changes the register, and what it reads back,
at the end of its access cycle, but it does not change the pool that is being
built or the ``B`` and ``J`` that time the build. It takes effect at the next
CTRL.REINIT, unless a reset sets the register back to its parameter first.

A write of 1 to CTRL.REINIT is taken only if STATUS.INIT_BUSY reads 0 in its
access cycle. A write whose access cycle finds INIT_BUSY at 1 is ignored, in
the RAM clear, the walk and the drain alike, and in the build after a reset as
well as in one started by a REINIT. It returns ``o_pslverr`` low and leaves
CTRL.REINIT as it was, and the running build keeps its ranges, its pool and its
time and raises the INIT_DONE event once, at its end. Note that the access
cycle decides and not the setup cycle. If INIT_BUSY first reads 0 in cycle
``d``, a transfer with its setup in ``d-1`` and its access in ``d`` is taken,
although a read of STATUS in that setup cycle returns INIT_BUSY = 1, while a
transfer with its access in ``d-1`` is ignored.

To boot with ranges other than the parameters, software writes the ranges,
waits until STATUS.INIT_BUSY reads 0 and then writes CTRL.REINIT. Take the
default build with no reserved range in the parameters and range 0 written as
(0, 4096) right after reset. The build after the reset uses the parameters,
so INIT_BUSY first reads 0 in cycle ``d``, 4,242 cycles after the first cycle
with ``i_rst_n`` high, and a REINIT written before ``d`` is lost. A REINIT with
its access in ``d`` is taken. ``o_req_ready`` is still low in ``d``, because a
ready is granted one cycle ahead, so the engine is idle and ``W`` is 0
whatever the streams present. The walk jumps once, from page 0 to 4096, and
emits 2,040 blocks of order 9, so INIT_BUSY reads 1 again from ``d+1`` for
129 + 2 * (2,040 + 1) + 20 = 4,231 cycles and reads 0 from ``d+4,232``.
INIT_BUSY reads 0 in cycle ``d`` alone in between, and the INIT_DONE event
comes in ``d`` and again in ``d+4,232``. IRQ_STATUS.INIT_DONE therefore reads
1 from ``d+1``, and with the bit enabled ``o_irq`` is high from ``d+2``.
