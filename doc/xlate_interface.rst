Tilefish-KVPA translation unit interface specification
======================================================

The translation unit turns a KV page name into a physical page index. An
attention engine names a page by its sequence and its logical block number,
and the unit answers with the 20-bit page index that the sequence's block
table holds for that block. Block tables live in HBM, so the unit reads them
through an AXI4 read port and keeps recent entries in a TLB of its own. The
unit is a block of its own, with its own top level (``tkv_xlate_top``),
registers and interrupt. It never talks to the allocator and only carries its
page indices.

This page is everything that can be seen at the ports and registers. It is
written so that a testbench and a reference model can be built from it alone.
Any answer allowed by `Legal answers`_ is correct, whatever the TLB held, so
a model does not need to predict hits, misses or evictions.

Parameters
----------

==============  =======  =====================================================
Parameter       Default  Range and meaning
==============  =======  =====================================================
NUM_PORTS       8        Lookup request and response channel pairs, 1 to 8
TAG_W           8        Lookup tag width, 1 to 16
SEQ_W           8        Sequence index width, 4 to 10, so there are
                         2^SEQ_W sequences
BLOCK_W         16       Logical block index width, 8 to 20
TLB_SETS        64       TLB sets, a power of two from 16 to 256
TLB_WAYS        4        TLB ways, 2 or 4
NUM_MSHR        8        Table reads that can be outstanding, 2 to 16
RSP_DEPTH       8        Response entries per port, 4 to 16
ADDR_W          40       AXI address width, 32 to 48
GEN_W           4        Width of a sequence's generation, 2 to 4
==============  =======  =====================================================

The AXI data width is 64 bits, the AXI ID width is 4 bits and a page index is
20 bits, in every build. We write ``SET_W`` for log2(TLB_SETS) and ``PAIR_W``
for BLOCK_W - 1.

Block tables
------------

Sequence ``s`` owns a block table of 32-bit entries that starts at byte
address ``BASE_s``, a multiple of 64. Entry ``b`` translates logical block
``b``.

=======  ========  ====================================================
Bits     Name      Meaning
=======  ========  ====================================================
31       MAPPED    1 when the entry holds a translation
30:20    --        Ignored by the unit
19:0     PAGE      Physical page index
=======  ========  ====================================================

The unit reads entries in pairs. Blocks ``2i`` and ``2i+1`` form pair ``i``,
and the pair is read with one AXI transfer of 8 bytes at
``BASE_s + 8*i``, taken modulo 2^ADDR_W. The data is little-endian:
``RDATA[31:0]`` is entry ``2i`` and ``RDATA[63:32]`` is entry ``2i+1``. For
example, block 11 of a sequence with ``BASE`` 0x1000 lies in pair 5, the read
goes to 0x1028 and the entry is ``RDATA[63:32]``.

A directory in the unit holds, for every sequence, its ``BASE``, its
``CAPACITY`` (the number of blocks in its table) and an enable bit. Software
writes the directory through the registers (see `Directory and commands`_).

Software may append entries to a table, turning MAPPED from 0 to 1, without
telling the unit, because the unit never answers from a cached entry whose
MAPPED bit is 0. A lookup that joins a read already on its way may still see
the old entry, and an invalidation of the pair after the append rules that
out. Software that changes or clears a mapped entry must
invalidate it afterwards, and it may reuse the old page only after that
invalidation is done.

Ports
-----

Every signal is sampled on the rising edge of ``i_clk``. Per-port signals are
packed arrays with port ``p`` in the ``p``-th field, so ``i_lk_seq`` holds
port ``p`` in bits ``SEQ_W*p+SEQ_W-1`` to ``SEQ_W*p``.

====================  ===  =====================  ===================================
Port                  Dir  Width                  Meaning
====================  ===  =====================  ===================================
``i_clk``             in   1                      Clock
``i_rst_n``           in   1                      Synchronous reset, active low
``i_lk_valid``        in   NUM_PORTS              Lookup valid
``o_lk_ready``        out  NUM_PORTS              Lookup ready
``i_lk_tag``          in   NUM_PORTS x TAG_W      Tag, returned in the response
``i_lk_seq``          in   NUM_PORTS x SEQ_W      Sequence
``i_lk_block``        in   NUM_PORTS x BLOCK_W    Logical block
``o_lr_valid``        out  NUM_PORTS              Response valid
``i_lr_ready``        in   NUM_PORTS              Response ready
``o_lr_tag``          out  NUM_PORTS x TAG_W      Tag of the lookup
``o_lr_status``       out  NUM_PORTS x 3          Status code
``o_lr_page``         out  NUM_PORTS x 20         Page index, zero unless OK
``i_inv_valid``       in   1                      Invalidation valid
``o_inv_ready``       out  1                      Invalidation ready
``i_inv_kind``        in   2                      Invalidation kind
``i_inv_seq``         in   SEQ_W                  Sequence of a PAIR or SEQ kind
``i_inv_block``       in   BLOCK_W                A block of the pair of a PAIR kind
``o_inv_done``        out  1                      One-cycle pulse per invalidation
``o_axi_arvalid``     out  1                      AR valid
``i_axi_arready``     in   1                      AR ready
``o_axi_arid``        out  4                      AR ID, the MSHR index
``o_axi_araddr``      out  ADDR_W                 AR address
``o_axi_arlen``       out  8                      Constant 0 (one beat)
``o_axi_arsize``      out  3                      Constant 3 (8 bytes)
``o_axi_arburst``     out  2                      Constant 1 (INCR)
``o_axi_arlock``      out  1                      Constant 0 (normal access)
``o_axi_arcache``     out  4                      CTRL.ARCACHE
``o_axi_arprot``      out  3                      CTRL.ARPROT
``i_axi_rvalid``      in   1                      R valid
``o_axi_rready``      out  1                      Constant 1
``i_axi_rid``         in   4                      R ID
``i_axi_rdata``       in   64                     R data
``i_axi_rresp``       in   2                      R response
``i_axi_rlast``       in   1                      R last
``i_psel``            in   1                      APB4 select
``i_penable``         in   1                      APB4 enable
``i_pwrite``          in   1                      APB4 write
``i_paddr``           in   12                     APB4 byte address
``i_pwdata``          in   32                     APB4 write data
``i_pstrb``           in   4                      APB4 write strobes
``i_pprot``           in   3                      APB4 protection, ignored
``o_pready``          out  1                      APB4 ready
``o_prdata``          out  32                     APB4 read data
``o_pslverr``         out  1                      APB4 error
``o_irq``             out  1                      Interrupt, active high
====================  ===  =====================  ===================================

The AXI port has no write channels, and ``o_axi_rready`` is high in every
cycle, reset included, because every read has an MSHR waiting for it.

Lookups and responses
---------------------

A lookup is accepted on a rising edge where ``i_lk_valid`` and ``o_lk_ready``
of its port are both high. Once ``i_lk_valid`` is raised it must stay high,
with the payload unchanged, until the lookup is accepted. Each port has an
input FIFO of two lookups. ``o_lk_ready`` comes from a register and does not
depend on ``i_lk_valid``. It is high in a cycle when the port's FIFO holds at
most one lookup after the pick and the acceptance of the edge before, so a
port whose lookups are picked at once is accepted in every cycle.

A response is taken on a rising edge where ``o_lr_valid`` and ``i_lr_ready``
of its port are both high. It holds its payload until it is taken. Every
accepted lookup gets exactly one response, on its own port. Responses of one
port can leave in any order and are matched to lookups by tag, so a requester
must keep its tags unique among its lookups that have not been answered. The
unit does not check tags.

Status codes
~~~~~~~~~~~~

The first matching row decides the status.

=====  ============  ============================================================
Code   Name          When
=====  ============  ============================================================
3      SEQ_OFF       The sequence's directory entry is disabled
2      RANGE         ``block`` is at or beyond the sequence's CAPACITY
4      BUS_ERROR     The table read returned SLVERR or DECERR, or broke the AXI
                     protocol (see `Bus and protocol errors`_)
1      NOT_MAPPED    The entry's MAPPED bit is 0
0      OK            Otherwise, and ``o_lr_page`` holds the entry's PAGE
=====  ============  ============================================================

Codes 5 to 7 are never returned. SEQ_OFF and RANGE are decided from the
directory without a memory read.

Pipeline and pick
~~~~~~~~~~~~~~~~~

All ports share one pipeline, which takes at most one item per cycle at its
pick. An item is a lookup, an invalidation or an APB command. The pick takes
a waiting invalidation or command first. Otherwise, while CTRL.ENABLE is 1, it
takes the oldest lookup of one port's FIFO, among the ports whose FIFO holds a
lookup and which have a free response entry. The port is the first such port
after the port of the last lookup picked, in increasing order and wrapping
around. After reset the lowest-numbered such port goes first.

A lookup accepted at edge ``a`` can be picked at edge ``a+1`` at the
earliest. It waits in its FIFO behind older lookups of its port, behind
lookups of other ports that the round robin takes first, behind invalidations
and commands, while its port has no free response entry, and while
CTRL.ENABLE is 0. A lookup is picked at edge ``p`` only if CTRL.ENABLE is 1 in
the cycle that ends at ``p``. An invalidation or command accepted at edge
``t`` is picked at exactly ``t+1``.

Each port owns RSP_DEPTH response entries. A lookup takes one at its pick and
gives it back at its response handshake, and a pick at the edge after that
handshake can take it again. Hits, errors and misses all wait in their own
entry, so no answer ever waits for space. A port whose consumer stops taking
responses runs out of entries and stops being picked. It holds back no other
port, only invalidations that wait for its older lookups.

Each lookup completes at a fixed point after its pick:

- A TLB hit, SEQ_OFF and RANGE complete 3 edges after the pick.
- A lookup that waits for a table read (a miss) completes at the edge after
  the R handshake of that read, or 3 edges after its pick if that is later.
  The second case is a lookup that reaches its read's MSHR in the cycle of
  the R beat.

Responses of a port are shown one at a time. Whenever the port's channel is
free, the completed response of the oldest pick is shown next. A completed
response is valid from 2 edges after its completion at the earliest, and it
waits only for completed responses of older picks of its own port. With
``i_lr_ready`` high a port shows a new response in every cycle in which one is
ready to go.

Latency is counted in cycles from the rising edge that accepts a lookup to the
first rising edge at which its response is valid. No response is valid
before ``a+6``, and a hit or an immediate error that is picked at the edge
after its acceptance, and that finds no completed response of an older pick
of its port waiting, has a latency of exactly 6 cycles.

TLB organization
~~~~~~~~~~~~~~~~

The TLB holds TLB_SETS sets of TLB_WAYS ways, and a way holds one pair of one
sequence with both halves, each with its own MAPPED bit. A lookup hits when a
valid way of its set holds its sequence and pair in the sequence's current
generation and the looked-up half is mapped. A lookup of a half that is not
mapped is a miss and reads the pair again.

The set of pair ``i`` of sequence ``s`` is ``i[SET_W-1:0]`` XOR ``h(s)``. Bit
``j`` of ``h(s)`` is the XOR of every bit ``s[k]`` with
``SET_W-1 - (k mod SET_W) = j``, so the sequence is bit-reversed and folded
into SET_W bits. The tag is ``s`` together with ``i >> SET_W``. For example,
at SET_W 6, sequence 3 has ``h = 0b110000`` (48), and its pair 5 (blocks 10
and 11) goes to set ``5 ^ 48 = 53``.

A fill takes the way that held the same sequence and pair, in any generation,
when the miss that started the read looked at the set, if there was one. It
otherwise takes the lowest-numbered invalid way, and otherwise the victim of
the set's pseudo-LRU state. With two ways the state is
one bit that names the way not used last. With four ways it is a tree of three
bits, where the root names the pair of ways not used last and the bit of each
pair names its way not used last. Every hit and every fill points the bits on
its way's path away from that way. The policy is given so that a model can
estimate hit rates. No legal answer depends on it.

Misses and table reads
----------------------

A miss is served by an MSHR, a register that holds one outstanding pair read
with its key (sequence, pair and generation). The compare stage matches every
miss against the MSHRs, so lookups of the same pair share one read.

- A miss whose key has an MSHR that is not stale attaches to it and waits for
  its R beat. Such a miss is a merged miss.
- Otherwise, when an MSHR is free, the miss takes it, and the MSHR presents
  its read on AR.
- Otherwise, when every MSHR is busy, or when older unissued misses wait, the
  miss stays unissued in its response entry with its key. Unissued misses take
  MSHRs as they become free, oldest first, one per cycle. When one takes an
  MSHR, every other unissued miss with the same key attaches to it in the same
  cycle.

What the AR port shows:

- ``o_axi_arid`` is the index of the MSHR, so at most NUM_MSHR reads are
  outstanding and the IDs of outstanding reads differ. An MSHR is outstanding
  from its AR handshake until its R beat, and it presents no new read before
  its beat. An ID whose read ended with the R handshake at edge ``r`` is
  presented again from the cycle that starts at ``r+1`` at the earliest.
- Every read is one beat of 8 bytes: ARLEN 0, ARSIZE 3, ARBURST INCR, ARLOCK
  0, with ``o_axi_araddr`` the pair address (`Block tables`_) under the BASE
  that the lookup read at its pick.
- ARCACHE and ARPROT are the CTRL fields. A read presented from the second
  cycle after the access cycle of a CTRL write carries the new values. The AR
  payload holds while ARVALID waits for ARREADY.
- Reads are presented in the order of their MSHR allocation.
- Without an invalidation that covers a pair (`Invalidation`_), the unit never
  has two reads of that pair of one sequence outstanding at once. Every miss
  of the pair in the meantime waits on the read that is outstanding.

When an R beat arrives with the ID of an outstanding MSHR, OKAY and RLAST
high, every lookup waiting on that MSHR takes its half of the data in the
same cycle. The MSHR then writes the pair into the TLB (a fill), except when:

- the MSHR is stale (see `Invalidation`_),
- the key's generation differs from the sequence's current generation,
- neither half is mapped.

The MSHR frees at its beat, whether or not it fills. A beat taken at edge
``r`` writes its fill at edge ``r+1``, so the fill of a beat taken at the
acceptance edge of an ALL, or of a SEQ that wraps, falls on that
invalidation's pick and is dropped.

Take a read of a pair whose beat is at edge ``r``, and a lookup of the same
pair picked at edge ``p``. If ``r <= p`` the lookup finds the fill (a hit), or
it misses and reads again when there was no fill or its half is unmapped. If
the read's MSHR already held it at ``p`` and ``r >= p+1``, the lookup is
answered from the beat as a merged miss.

A lookup that is picked at the edge after its acceptance and misses while an
MSHR is free, and whose read finds ARREADY high and no older read waiting for
AR, is presented on AR from the edge 4 cycles after its acceptance, so the AR
handshake is at edge ``a+5``. With the read's
memory latency ``M`` counted from the AR handshake to the R handshake, its
response is valid at edge ``a + M + 8``.

Bus and protocol errors
~~~~~~~~~~~~~~~~~~~~~~~

Each R beat is checked in this order, and the first match decides. Every
match is one record for the error log, and the beat's data is never used.

=====  ===========  ============================================================
Kind   Name         Beat
=====  ===========  ============================================================
3      BAD_ID       RID names no outstanding MSHR. The beat is dropped and no
                    lookup is answered by it
4      NO_LAST      RLAST is low
1      SLVERR       RRESP is SLVERR
2      DECERR       RRESP is DECERR
5      EXOKAY       RRESP is EXOKAY, which a normal read must not return
=====  ===========  ============================================================

For kinds 1, 2, 4 and 5 the beat ends the read. Every lookup waiting on its
MSHR is answered BUS_ERROR, nothing is filled and the MSHR frees, so no lookup
waits for a beat that may never come. The next miss of that pair reads it
again. Kind 3 beats are only logged. Note that a subordinate that sent RLAST
low and then sends the rest of its burst breaks the protocol further. The
unit cannot tell those beats from real ones, so each is taken as the response
of whatever read its ID names by then, or logged as BAD_ID.

A beat can only name an MSHR whose AR handshake was at or before the beat's
handshake.

Invalidation
------------

An invalidation removes translations from the TLB and makes outstanding reads
stale. There are three kinds.

=====  ======  =================================================================
Code   Name    Covers
=====  ======  =================================================================
0      PAIR    The pair of ``i_inv_block`` of sequence ``i_inv_seq``, so blocks
               ``b`` and ``b ^ 1``
1      SEQ     Every entry of sequence ``i_inv_seq``
2      ALL     Every entry
3      --      Reserved. The unit treats it as ALL
=====  ======  =================================================================

``i_inv_block`` is read by PAIR only and ``i_inv_seq`` by PAIR and SEQ only.
An invalidation is accepted on the rising edge where ``i_inv_valid`` and
``o_inv_ready`` are both high, and its payload must hold from the rise of
``i_inv_valid`` until then. APB commands are invalidations too: a WRITE of a
directory entry invalidates its sequence like SEQ, and an INVALIDATE command
acts like the channel with the kind it names. A command is accepted at the end
of the access cycle of its CMD write.

Only one invalidation or command is in progress at a time. ``o_inv_ready``
comes from a register. It is low while an invalidation or command is in
progress (STATUS.BUSY reads 1), in the access cycle of every APB write to
CMD, and in reset up to the cycle that starts at edge ``H`` (see "Reset"),
and it is high otherwise. An invalidation and a command can
therefore never be accepted at the same edge.

An invalidation is done when every lookup picked before it has been answered,
its response handshake included. Lookups that are still in their FIFOs when
it is picked are ordered after it and are not waited for. The channel then
pulses ``o_inv_done`` high for one cycle, and a command clears STATUS.BUSY.
``o_inv_done`` pulses only for the channel, once per accepted invalidation,
and ``o_inv_ready`` is high in the cycle of the pulse unless a CMD write is in
its access cycle.

Effect on the TLB and the MSHRs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every sequence has a generation of GEN_W bits, 0 after reset.

- ALL makes every TLB way invalid and every MSHR stale.
- SEQ, and a directory WRITE, add 1 to the sequence's generation, so no way
  or MSHR of an older generation matches again. When the generation wraps
  from ``2^GEN_W - 1`` to 0, the unit also does everything that ALL does.
- PAIR makes the way that holds the pair invalid and every MSHR of the pair
  stale.

A stale MSHR keeps its read and still answers the lookups that wait on it,
but it never fills, and no lookup picked after the invalidation attaches to
it.
The generation can be read back with the READ command, and nothing else
depends on it outside the unit.

Legal answers
~~~~~~~~~~~~~

An invalidation covers a lookup of sequence ``s`` and block ``b`` when it is
an ALL, a SEQ or directory WRITE of ``s``, a SEQ or directory WRITE of any
sequence that wraps that sequence's generation to 0 (it does what ALL does),
or a PAIR of ``s`` and a block whose pair is ``b >> 1``. Let a lookup ``L`` be accepted at edge ``a``, with
its response first valid at edge ``v`` and taken at edge ``h``. Number the
covering invalidations in acceptance order, invalidation ``k`` accepted at
edge ``t_k`` and done at edge ``d_k``, the edge that samples ``o_inv_done``
high, or for a command the edge that starts the first cycle in which BUSY
reads 0. A testbench that sees a command's done only through the registers
can take as ``d_k`` any later edge at which it has seen BUSY at 0: the end of
the setup cycle of a STATUS read that returns BUSY 0, the end of the access
cycle of a write that BUSY would have refused, or the acceptance of the next
invalidation. Reset counts as invalidation 0, with ``t_0`` and ``d_0`` the
first edge at which ``i_rst_n`` is sampled high.

``L`` may be answered under any invalidation ``k`` from ``first`` to ``last``:

- ``first`` is the last ``k`` with ``t_k <= a`` or ``d_k <= h``. A lookup
  accepted in the same cycle as an invalidation, or later, is ordered after
  it, and no response taken at or after an invalidation's done carries an
  older translation.
- ``last`` is the last ``k`` with ``t_k < v``.

Under invalidation ``k``, with the directory entry of ``s`` as the last WRITE
of ``s`` at or before it left it (disabled after reset), the legal answers
are:

- SEQ_OFF if the entry is disabled, otherwise RANGE if ``b`` is at or beyond
  its CAPACITY.
- Otherwise the half ``b & 1`` of a read of the pair address of ``b`` under
  that entry's BASE, whose AR handshake is after ``t_k`` and whose R beat is
  before ``v``. A beat with OKAY and RLAST high gives OK with the entry's PAGE
  when MAPPED is 1. NOT_MAPPED and BUS_ERROR come only from a beat after
  ``a``, because neither is ever cached: a beat with OKAY and RLAST high gives
  NOT_MAPPED when MAPPED is 0, and a beat of kind 1, 2, 4 or 5 gives
  BUS_ERROR.

The unit does not tell sequences apart by address, and tables may overlap. A
read of the same address made for another sequence is then as good a source
as one made for ``s``.

In words: a lookup accepted before an invalidation may see the old or the new
translation, a lookup accepted in or after the invalidation's acceptance cycle
sees only the new one, and once the invalidation is done no old translation
leaves the unit. A TLB hit counts as the read that filled the way. Because an
unmapped half is never cached, an appended entry is seen by every lookup whose
read starts after the entry reached memory.

For example, suppose block 7 of sequence 2 maps to page 0x100 and is cached.
Software writes page 0x200 into the entry and sends a PAIR invalidation of
(2, 6), accepted at edge 1000. A lookup of (2, 7) accepted at edge 998 may
return 0x100 or 0x200. A lookup accepted at edge 1000 must return 0x200, from
a read presented after edge 1000. If the invalidation is done at edge 1009,
any response taken at edge 1009 or later carries 0x200.

Where operations meet on one pair or sequence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rules above decide every case. These are the ones a testbench should
expect.

- Two lookups of one pair, on any ports, accepted while neither has a read
  outstanding share one read, however close together they are, including
  lookups of the two halves.
- A lookup that reads its set while a fill of its pair is on its way to the
  TLB finds either the fill or the MSHR, and starts no second read.
- A read outstanding when a PAIR, SEQ or ALL invalidation of its pair is
  picked answers the lookups already waiting on it with its data and fills
  nothing. A lookup accepted after the invalidation starts a read of its own,
  so two reads of one pair can then be outstanding together.
- A miss left unissued when its sequence's generation wraps takes an MSHR
  later with its old generation. It is answered from that read, which fills
  nothing because the generation is no longer current.
- A directory WRITE that disables a sequence or lowers its CAPACITY while
  reads of it are outstanding answers the lookups already waiting with their
  read's data. Lookups picked after the WRITE are answered SEQ_OFF or RANGE.
- A read that ends with an error answers all its waiting lookups BUS_ERROR,
  and a lookup that misses after it starts a new read.
- A read whose pair has both halves unmapped answers NOT_MAPPED and fills
  nothing, so the next lookup of the pair reads it again.
- An invalidation accepted while CTRL.ENABLE is 0 completes, because lookups
  that are still in their FIFOs are picked after it and are not waited for.
- An invalidation waits for an older lookup whose response is valid and not
  taken, so a port that stops taking responses delays every invalidation
  behind its older lookups.

Protocol models
---------------

Fills that race invalidations are where this unit could hand out a freed
page, so the invalidation and fill protocol has two Murphi models in
``dv/murphi``. ``make model`` runs both with rumur, outside CI. Both are at
two ports, one set of two ways, two MSHRs, GEN_W 2 and one sequence, and
software changes only block 0, whose page is modelled as one of a few
versions. Every answer is checked at its response handshake:

- An OK answer of block 0 carries the version that software last wrote, or
  the one before while the invalidation that covers the change is not done,
  and never the one before for a lookup picked after that invalidation.
- Blocks that software never changes answer OK with their only version.
- NOT_MAPPED is legal only while block 0 is unmapped, or while its unmap is
  not yet covered by a done invalidation.

Both also check that there is at most one non-stale MSHR and one valid way
per key, that every lookup waiting on an MSHR has its read outstanding, and
that no message arrives that its state does not expect: an AR on an ID that
is outstanding, an R beat for no outstanding read, a response on a port with
no lookup outstanding, or a done with no invalidation outstanding.

The message model lets lookups, picks, resolves, reads, beats, responses,
invalidations of every kind, directory WRITEs, CTRL.ENABLE and a stalling
consumer interleave freely. To finish within five minutes each run takes one
of three small scenarios: a generation that wraps and comes back, a consumer
that stalls or stops, and a spell of CTRL.ENABLE at 0 with a directory WRITE.
It leaves out BUS_ERROR, appended entries and the pipeline's timing, because
a resolve there is one step with its pick, and it takes unissued misses in
any order rather than oldest first. It proves liveness: every lookup of a port
whose consumer keeps taking responses is answered.

The pipeline model steps the pick, read, compare and resolve stages one
cycle at a time, with exactly the bypasses of the microarchitecture, so it
covers the races of review rows X2 and X5. It runs four lookups and two
invalidations (PAIR and SEQ, with ALL only as the wrap of a SEQ) on two
pairs, with a one-lookup input register per port, a fixed priority in place
of the round robin, consumers that are always ready, and no CTRL.ENABLE,
BUS_ERROR or unmap. Its progress is checked by invariants, because rumur's
liveness proof did not finish at this size: every picked lookup is in a stage
or an entry, and no unissued miss is left beside a free MSHR at the end of a
cycle. Neither model checks starvation between ports or between unissued
misses.

The last run of ``make model`` (rumur with its C compiled at ``-O2 -mcx16``,
two threads, a limit of 300 s) gave:

==================  ==========  =======  =====================================
Model               States      Time     Result
==================  ==========  =======  =====================================
Message model       3,734,005   224 s    No error, liveness proved
Pipeline model      4,160,015   186 s    No error, invariants only
==================  ==========  =======  =====================================

The message model took 283 s on one thread, so on a busy machine it comes
close to the limit.

Copies of the models with one fix removed (deliberate test faults, never
switches in the models) reach the cases of the review rows. Without the port's
own response entries the message model fails liveness (row X1). Without the
generation compare of the fill it answers a freed page after 15 steps (X3).
Without the match on the allocation of the same cycle, or on the taker of the
same cycle, the pipeline model has two live MSHRs of one key after 6 and 10
cycles (X2, X5). Without the beat reaching a lookup in resolve or in compare,
it leaves a lookup waiting on a freed MSHR after 7 and 8 cycles. The run with
the epoch set at acceptance (X4) has no recorded result.

Writing the models fixed these rules, which the text above now states:

- A lookup that reaches its read's MSHR in the cycle of the R beat, in compare
  or in resolve, takes the beat's data.
- An MSHR freed by a beat taken at edge ``r`` can be taken again at edge
  ``r+1``, so its ID can be presented again from the cycle that starts at
  ``r+1`` at the earliest.
- A fill at the edge that picks an ALL, or a SEQ that wraps, is dropped.
- An MSHR allocated at the edge that picks an invalidation is not made stale,
  because its read goes out after the edge.
- A lookup picked before an invalidation may still attach to an MSHR that the
  invalidation made stale.
- An invalidation covers only the table changes made before its acceptance.
- NOT_MAPPED can come from a read that was presented before the lookup was
  accepted, so a lookup accepted after an append can still be answered
  NOT_MAPPED by a read already outstanding. Software that needs every later
  lookup to see the append invalidates the pair after it.

Each counterexample that the models found, with a fix removed or in an
earlier version of a model, is replayed on the unit by a directed test:

=============================================  ====================================================
Counterexample                                 Directed test
=============================================  ====================================================
Two misses of one pair on consecutive picks    ``test_xlate_x2_two_misses_to_one_pair``
(row X2)
An unissued miss takes a freed MSHR while a    ``test_xlate_x5_pair_while_every_mshr_busy``
miss of its pair is in resolve (row X5)
A generation wraps with an unissued miss,      ``test_xlate_x3_generation_wrap_with_unissued_miss``
which fills a way of the old generation (X3)
A beat while a merged lookup is in resolve,    ``test_xlate_beat_at_each_stage_of_a_merged_lookup``
or in compare, leaves that lookup waiting on
a freed MSHR
A freed MSHR taken again in its beat's cycle   ``test_xlate_freed_mshr_taken_in_its_beat_cycle``
while a lookup in compare matches its old
read, which would then get the new read's
data
A fill into a second way of its pair after a   ``test_xlate_fill_keeps_the_way_of_its_pair``
lookup of its unmapped half
A fill at the edge that picks an ALL           ``test_xlate_fill_at_the_pick_of_an_all``
=============================================  ====================================================

The pipeline model never needs the rule of the second-way fill, because no
half is unmapped there, and neither model reaches the case of the fill at an
ALL's pick at its size, so that rule rests on reasoning. A further slip, an
invalidation accepted before a table change and picked after it, was in a
model's software side and not in the unit. It is why a change is covered only
by invalidations accepted after it, and the reference model must tie a change
to acceptance in the same way.

Reset
-----

``i_rst_n`` is registered once before it reaches the logic. Let ``L`` be the
first edge at which ``i_rst_n`` is sampled low. From the cycle after ``L``,
``o_lk_ready``, ``o_lr_valid``, ``o_inv_ready``, ``o_inv_done`` and
``o_axi_arvalid`` are low, and from the cycle after ``L + 1`` ``o_irq`` and
``o_pslverr`` are low and ``o_pready`` is known. ``o_prdata`` is undefined
outside the access cycle of a read. The logic is reset at every edge from ``L
+ 1`` to the first edge after the last edge at which ``i_rst_n`` is low. One
edge with ``i_rst_n`` low is enough for a reset. ``o_lr_tag``,
``o_lr_status``, ``o_lr_page`` and the AR payload have no reset value and are
undefined while their valid is low.

A reset discards every lookup, response, invalidation, command and read in
flight, every TLB way and every directory entry's enable and generation. The
directory's BASE and CAPACITY are kept in a RAM that is not cleared, so they
are undefined until a WRITE command sets them, but no lookup can see them
while the entry is disabled. The AXI subordinate must be reset with the unit.
A beat that still arrives from a read of before the reset is a BAD_ID error.

Let ``H`` be the first edge at which ``i_rst_n`` is sampled high after a
reset. A lookup or an invalidation can be accepted at edge ``H + 2`` at the
earliest, and the first APB transfer may start its setup phase in the second
cycle after ``H``.

Performance
-----------

These are the specification's targets. They hold at every build in the
parameter ranges, except where the default RSP_DEPTH is named, and the
top-level tests measure them and fail on a miss.

==================================================  =============================================
Target                                              Bound
==================================================  =============================================
Lookups accepted per cycle while every lookup hits  1, for one port alone and for all ports, at
and every response is taken at once                 the default RSP_DEPTH
Hit latency, from acceptance to response valid,     6 cycles, the same for every hit, for a
with the response channel ready                     lookup picked at the edge after its
                                                    acceptance
Miss latency while an MSHR is free                  The memory's read latency (AR handshake to R
                                                    handshake) plus at most 8 cycles
Hits while NUM_MSHR reads are outstanding           Answered at the rate that the ports with free
                                                    response entries leave
Invalidation done after the last answer of a        At most 4 cycles
lookup accepted before it
==================================================  =============================================

The figures are defined as follows.

- Throughput: in any window of ``W`` consecutive cycles of sustained hits,
  with ``i_lk_valid`` high on the ports under test and ``i_lr_ready`` high,
  at least ``W - 2 * NUM_PORTS`` lookups are accepted. One port alone is
  accepted in every cycle. A port needs 6 response entries for this, because
  an entry is held from the pick to the handshake 5 edges later and can be
  picked again at the edge after.
- Hit latency: as defined in `Pipeline and pick`_. Every hit and every
  SEQ_OFF or RANGE answer of a port that runs alone at the default RSP_DEPTH
  has it, and so has every hit of several ports when each lookup is picked at
  the edge after its acceptance.
- Miss latency: for a lookup picked at the edge after its acceptance whose
  miss finds a free MSHR, with ARREADY high and no older read waiting for AR,
  the response is valid at most ``M + 8`` cycles after acceptance, and
  exactly ``M + 8`` when no completed response of an older pick of its port
  is waiting.
  Cycles in which ARVALID waits for ARREADY add to it. A merged miss is valid
  3 edges after the R handshake of its read when no completed response of an
  older pick of its port is waiting.
- Hits while reads are outstanding: no stage stalls for a miss. A hit picked
  while every MSHR is busy has the hit latency of a hit picked at the same
  edge with every MSHR free.
- Invalidation done: with ``t`` the invalidation's acceptance edge and ``h``
  the last response handshake of a lookup picked before it, the done edge
  ``d`` is at most ``max(t, h) + 4``. A testbench cannot see picks, but every
  lookup picked before the invalidation was accepted before ``t``, so it can
  take ``h`` as the last handshake of those lookups. With none unanswered,
  ``d`` is at most ``t + 4``, and so it is while CTRL.ENABLE is 0 once every
  picked lookup has been answered, whatever the FIFOs hold. ``d`` is always
  later than the response handshake of every lookup picked before the
  invalidation.

Registers
---------

The register block is an APB4 slave on ``i_clk``. Every access completes with
``o_pready`` high in its first access cycle, so an access takes two cycles. An
access returns ``o_pslverr`` high and changes nothing when its address is not
in the table below, when ``i_paddr`` is not a multiple of 4, when it writes a
register marked RO, and in the cases given with CMD and the directory
registers. A write changes only the bytes whose ``i_pstrb`` bit is set, takes
effect at the end of its access cycle, and a read returns the value in its
setup cycle. Bits not listed read as zero and ignore writes. ``i_pprot`` is
ignored.

=======  ==============  ======  ============================================
Address  Name            Access  Contents
=======  ==============  ======  ============================================
0x000    ID              RO      Bits 31:16 BLOCK 0x5458, bits 15:8 MAJOR,
                                 bits 7:0 MINOR
0x004    PARAMS          RO      Interface parameters, see below
0x008    TLB_PARAMS      RO      TLB and buffer parameters, see below
0x00C    CTRL            RW      Enable and AXI attributes, see below
0x010    STATUS          RO      Bit 0 IDLE, bit 1 BUSY, bits 12:8
                                 OUTSTANDING
0x014    IRQ_STATUS      W1C     Interrupt events, see below
0x018    IRQ_ENABLE      RW      Same bits as IRQ_STATUS, reset 0
0x020    DIR_INDEX       RW      Bits SEQ_W-1:0, the sequence of the next
                                 command, reset 0
0x024    DIR_BASE_LO     RW      Bits 31:6 of BASE, reset 0
0x028    DIR_BASE_HI     RW      Bits ADDR_W-33:0 hold bits ADDR_W-1:32 of
                                 BASE, reset 0. At ADDR_W 32 it has no
                                 bits and reads 0, and a write is not an
                                 error
0x02C    DIR_CAPACITY    RW      Bits BLOCK_W:0, CAPACITY, reset 0
0x030    DIR_CTRL        RW      Bit 0 ENABLE, reset 0
0x034    DIR_GEN         RO      Bits GEN_W-1:0, the generation returned by
                                 the last READ, reset 0
0x038    INV_BLOCK       RW      Bits BLOCK_W-1:0, the block of a PAIR
                                 command, reset 0
0x03C    CMD             RW      Bits 1:0 OP, bits 5:4 KIND. Reads as zero
0x040    CNT_LOOKUP      RW      Lookups picked
0x044    CNT_HIT         RW      Hits
0x048    CNT_MISS        RW      Misses
0x04C    CNT_MERGE       RW      Merged misses
0x050    CNT_BUS_ERROR   RW      R beats of an error kind
0x060    ERR_LEVEL       RO      Bits 3:0, records in the error log
0x064    ERR_DROPPED     RW      Bits 7:0, records that found the log full,
                                 saturating at 255
0x068    ERR_INFO        RO      Oldest record: bits 2:0 KIND, bits 7:4 ID,
                                 bits 25:16 SEQ
0x06C    ERR_BLOCK       RO      Oldest record: bits 19:0, the even block of
                                 the pair
0x070    ERR_POP         RW      A write with bit 0 set removes the oldest
                                 record. Reads as zero
=======  ==============  ======  ============================================

ID and parameters
~~~~~~~~~~~~~~~~~

BLOCK is the code of the translation unit ("TX" in ASCII), and MAJOR and
MINOR give its release. This is version 0.1, so ID reads 0x54580001.

PARAMS holds NUM_PORTS - 1 in bits 3:0, TAG_W - 1 in bits 7:4, SEQ_W in bits
11:8, BLOCK_W in bits 20:16 and ADDR_W in bits 29:24. TLB_PARAMS holds
log2(TLB_SETS) in bits 3:0, TLB_WAYS in bits 7:4, NUM_MSHR - 1 in bits 11:8,
RSP_DEPTH - 1 in bits 15:12 and GEN_W in bits 19:16.

Control and status
~~~~~~~~~~~~~~~~~~

=====  =========  =====  ==========================================================
Bits   Field      Reset  Meaning
=====  =========  =====  ==========================================================
0      ENABLE     0      Lookups leave their FIFOs only while ENABLE is 1
7:4    ARCACHE    0x3    ARCACHE of every read (0x3 is normal, non-cacheable,
                         bufferable)
10:8   ARPROT     0x0    ARPROT of every read
=====  =========  =====  ==========================================================

While CTRL.ENABLE is 0 the FIFOs still accept lookups until they are full, and
no lookup is picked. Lookups already picked are answered as usual, and
invalidations and commands are picked and complete. ENABLE is 0 after reset,
so that engines that start before the directory is written are held rather
than answered SEQ_OFF.

STATUS.IDLE reads 1 when every input FIFO is empty, no picked lookup is
waiting for its response entry to complete, no MSHR is busy, no invalidation
or command is waiting or in progress, and every counter holds all its events.
A completed response that has not been taken does not count. STATUS.BUSY is 1
from the cycle after the acceptance of an invalidation or command to the cycle
before the ``o_inv_done`` pulse (for a command, to the cycle before the edge at
which it is done), and it reads 0 in the cycle of the pulse.
STATUS.OUTSTANDING is the number of reads outstanding (AR handshake done, R
beat not yet taken), sampled in the cycle before the setup cycle of the read.

Directory and commands
~~~~~~~~~~~~~~~~~~~~~~

Software reaches the directory through DIR_INDEX, the data registers
(DIR_BASE_LO, DIR_BASE_HI, DIR_CAPACITY, DIR_CTRL) and CMD. A CMD write
starts the command named by OP on the sequence in DIR_INDEX.

===  ==========  ==================================================================
OP   Name        Action
===  ==========  ==================================================================
0    --          Nothing. BUSY stays 0, and there is no CMD_DONE event
1    WRITE       Copy BASE, CAPACITY and ENABLE from the data registers into the
                 entry, and invalidate the sequence (its generation steps)
2    READ        Load the data registers and DIR_GEN from the entry
3    INVALIDATE  Invalidate with KIND (0 PAIR, 1 SEQ, 2 ALL). A PAIR takes its
                 block from INV_BLOCK
===  ==========  ==================================================================

A command is accepted at the end of its access cycle and takes the data
registers as they are then. A CMD write with ``i_pstrb`` bit 0 low starts
nothing. STATUS.BUSY is 1 from the next cycle until the command is done. WRITE
and INVALIDATE are done like any invalidation, and READ is done at most 6
cycles after its access cycle, with the data registers loaded by the time BUSY
reads 0. Software polls BUSY, or waits for the CMD_DONE interrupt.

These writes return ``o_pslverr`` high and change nothing:

- a write to CMD, DIR_INDEX, the data registers or INV_BLOCK while BUSY is 1
  in its access cycle,
- a write to CMD with ``i_pstrb`` bit 0 set, OP 3 and KIND 3.

A CAPACITY above 2^BLOCK_W acts as 2^BLOCK_W. A READ of an entry that was not
written since reset returns ENABLE 0, the entry's generation, and undefined
BASE and CAPACITY.

Counters
~~~~~~~~

CNT_LOOKUP counts every lookup at its pick. CNT_HIT counts the lookups
answered from the TLB. CNT_MISS counts the lookups answered from a table read,
merged or not, and CNT_MERGE those of them that started no read of their own,
including a lookup that reached its read's MSHR in the cycle of the R beat.
CNT_BUS_ERROR counts the R beats of kinds 1 to 5, whether or not the error log
had room.

The five counters are 32 bits wide and wrap. They are exact whenever
STATUS.IDLE reads 1, and otherwise may lag their events by a few cycles. A
write with ``i_pstrb`` bit 0 set clears a counter, whatever the data. A
counter should be cleared while STATUS.IDLE reads 1, because events that are
still on their way to the counter at the write may be counted after the clear.

At idle the counters satisfy these identities, which a testbench can check:

- CNT_LOOKUP equals CNT_HIT plus CNT_MISS plus the lookups answered SEQ_OFF
  or RANGE.
- CNT_MISS minus CNT_MERGE equals the number of AR handshakes.
- CNT_BUS_ERROR equals the number of R beats of kinds 1 to 5. Until a record
  is popped, a counter is cleared or ERR_DROPPED saturates, that is also
  ERR_LEVEL plus ERR_DROPPED.

Error log
~~~~~~~~~

Every R beat that matches a row of `Bus and protocol errors`_ leaves one
record in the error log, a FIFO of 8 records. The record of a beat taken at
edge ``r`` arrives at edge ``r+1``, so a read whose setup cycle starts at
``r+1`` sees it. A record that finds the log full is dropped and counted in
ERR_DROPPED. A pop whose access cycle ends at the edge at which a record
arrives makes room for it first, and a record dropped at the edge of a write
to ERR_DROPPED is counted after the clear. A write to ERR_DROPPED with
``i_pstrb`` bit 0 set clears it, whatever the data.

ERR_INFO shows the oldest record's kind, the RID of the beat and the sequence
of its MSHR, and ERR_BLOCK the even block of the MSHR's pair. A BAD_ID record
has SEQ and BLOCK zero. Both registers read as zero when the log is empty. A
write of ERR_POP with ``i_pstrb`` bit 0 and data bit 0 set moves on to the
next record, and on an empty log it does nothing and returns no error.
Records keep the order of their beats.

Interrupt
~~~~~~~~~

IRQ_STATUS collects events. A bit is set at the edge of its event and stays
set until software writes 1 to it. An event at the edge that ends the write's
access cycle wins, and the bit stays set. The event of an R beat taken at edge
``r`` is at ``r+1``, with its record, so a read whose setup cycle starts at
``r+1`` sees the bit. CMD_DONE is set at the edge that starts the first cycle
in which BUSY reads 0 after a command.

===  ==========  ==============================================================
Bit  Name        Event
===  ==========  ==============================================================
0    BUS_ERROR   An R beat of kind SLVERR or DECERR
1    PROTOCOL    An R beat of kind BAD_ID, NO_LAST or EXOKAY
2    DROPPED     A record found the error log full
3    CMD_DONE    An APB command was done (BUSY cleared after a command)
===  ==========  ==============================================================

The error bits are set by the beat whether or not the log has room.
``o_irq`` comes from a register and is high in the cycle after a cycle in
which some bit is set in both IRQ_STATUS and IRQ_ENABLE. For the beat above,
``o_irq`` is high from the cycle that starts at ``r+2``, and after a clear
whose access cycle ends at ``w`` it is low from the cycle that starts at
``w+1``, unless another bit is still enabled and set.
