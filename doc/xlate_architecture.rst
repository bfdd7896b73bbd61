Tilefish-KVPA translation unit microarchitecture
================================================

The translation unit runs every lookup through one short pipeline that takes
at most one item per cycle and never stalls. A lookup reads the directory and
one TLB set, compares, and then either completes in its port's response entry
(a hit or an immediate error) or waits there for a table read. Reads are held
in MSHRs, and the R beat of a read completes every lookup waiting on it in one
cycle. Invalidations enter the same pipeline ahead of lookups, so their order
against lookups is simply the order of the pick.

What is seen at the ports and registers is specified in
``xlate_interface.rst``. This page describes how the units split the work,
where they meet, and the bypasses that keep their views consistent.

Block diagram
-------------

::

   i_lk[p] --> port FIFOs --> pick -----> read ------> compare -----> resolve --+--> response entries --> o_lr[p]
               (2 each,      (inv first,  (directory,  (ways, gen,    (hit,     |    (RSP_DEPTH per port,
                registered    round robin  TLB set,     range, MSHR   attach,   |     oldest pick first)
                ready)        with credit) gen flops)   match, bypass) allocate)|            ^
                                ^                                               |            | R beat broadcast
   i_inv ------> invalidation --+                                               +--> MSHRs --+-- AXI4 AR/R
   APB4 <------> register block (directory commands, counters, error log) --+       (AR queue)
   o_irq <------+

The unit reuses three modules of the allocator: ``tkv_fifo`` for the port
FIFOs, ``tkv_rr_arb`` for the round robin and ``tkv_ram`` for every RAM.
Everything else is in ``rtl/tkv_xlate_*.sv``, with its types and register map
in ``tkv_xlate_pkg``.

Units
-----

=====================  ====================================================  ==========================
Unit                   Job                                                   State
=====================  ====================================================  ==========================
Port front end         Input FIFOs with registered ready, round robin with   FIFOs, arbiter priority
                       response-entry credit, pick register
Lookup pipeline        Read, compare and resolve stages, TLB ways,           Way RAMs, valid and
                       pseudo-LRU, fill port                                 pseudo-LRU flops
Miss unit              MSHRs, unissued queue, AR queue, R beat decode,       MSHRs, AR queue, unissued
                       broadcast and fill decision                           queue
Response buffers       RSP_DEPTH entries per port, completion, age order,    Entries, age matrices,
                       output registers                                      output registers
Invalidation control   One invalidation or command at a time, epoch bit,     Command register, epoch
                       old-epoch count, PAIR guard, done                     counters
Directory and          Directory RAM, enable and generation flops, APB4      Directory RAM, flops,
register block         slave, commands, counters, error log, interrupt       registers, error log
=====================  ====================================================  ==========================

Unit ports
----------

The units meet through the structures of ``tkv_xlate_pkg``, all sized for
the largest build. Every unit takes the reset that the top registers once,
and the parameters it needs from the top's list under the same names. A
signal marked *reg* comes from a flop of its unit, one marked *comb* is
decided in the cycle it is used. A slot is ``port * RSP_DEPTH + entry``, the
number of a response entry over the whole unit.

The invalidation control drives the item bus. ``xl_inv_item_t`` is valid in
exactly one cycle, the one that ends at the item's pick edge, and every unit
applies the item's state change at that edge. RSVD reaches the bus as ALL. In
the same cycle the directory tells whether a SEQ or WRITE wraps the
generation (``o_wrap``), and every unit that clears on ALL also clears on
``i_item.item`` SEQ or WRITE with ``i_wrap`` high.

``tkv_xlate_front`` (port FIFOs, round robin, pick register):

==================  ===  =================================  ========  ==========================================
Port                Dir  Type                               Timing    Meaning
==================  ===  =================================  ========  ==========================================
``i_lk_*``          in   the top's lookup channel                     Lookup valid, tag, seq, block
``o_lk_ready``      out  NUM_PORTS                          reg       Ready, before the top's reset gate
``i_enable``        in   1                                  reg       CTRL.ENABLE
``i_item``          in   ``xl_inv_item_t``                  reg       Item to pick, ahead of every lookup
``i_epoch``         in   1                                  reg       Current epoch bit
``i_entry_free``    in   NUM_PORTS x RSP_DEPTH, slot order  reg       Free response entries
``o_take``          out  ``xl_take_t``                      comb      Lookup picked at this edge, with its
                                                                      port's lowest free entry
``o_pick``          out  ``xl_pick_t``                      reg       Pick register, the read stage's item
``o_empty``         out  1                                  reg       Every FIFO empty
==================  ===  =================================  ========  ==========================================

The pick register holds an invalidation or command with its kind, sequence,
block and set (a PAIR needs the set of its pair), and a lookup with its port,
entry, sequence, block and set. ``o_pick.valid`` is low in a cycle with
nothing in the read stage.

``tkv_xlate_dir`` (directory RAM, enable and generation flops):

==================  ===  =================================  ========  ==========================================
Port                Dir  Type                               Timing    Meaning
==================  ===  =================================  ========  ==========================================
``i_pick``          in   ``xl_pick_t``                      reg       Read stage. A lookup, PAIR or READ reads
                                                                      ``seq``, a WRITE writes it
``i_item``          in   ``xl_inv_item_t``                  reg       SEQ and WRITE step the generation, WRITE
                                                                      sets the enable, at the pick edge
``i_write``         in   ``xl_dir_write_t``                 reg       Word and enable of the WRITE in progress
``o_wrap``          out  1                                  comb      ``i_item`` is a SEQ or WRITE of a sequence
                                                                      whose generation is 2^GEN_W - 1
``o_read``          out  ``xl_dir_read_t``                  reg       Compare stage. RAM word, and the enable
                                                                      and generation registered in read
``o_read_done``     out  1                                  reg       The compare stage holds a READ, so the
                                                                      register block loads ``o_read`` at the
                                                                      end of this cycle
``i_fill_seq``      in   ``xl_seq_t``                       comb      Sequence of this cycle's beat
``o_fill_gen``      out  ``xl_gen_t``                       comb      Its current generation
==================  ===  =================================  ========  ==========================================

``tkv_xlate_lookup`` (read, compare and resolve stages, TLB ways, valid and
pseudo-LRU flops, fill port):

==================  ===  =================================  ========  ==========================================
Port                Dir  Type                               Timing    Meaning
==================  ===  =================================  ========  ==========================================
``i_pick``          in   ``xl_pick_t``                      reg       Read stage
``i_dir``           in   ``xl_dir_read_t``                  reg       Directory read of the compare stage
``i_item``          in   ``xl_inv_item_t``                  reg       ALL clears every valid bit at the pick
                                                                      edge
``i_wrap``          in   1                                  comb      The item's SEQ or WRITE wraps
``i_mshr_busy``     in   NUM_MSHR                           reg       MSHR holds a read, until its beat's
                                                                      broadcast cycle ends
``i_mshr_stale``    in   NUM_MSHR                           reg       MSHR is stale
``i_mshr_key``      in   NUM_MSHR x ``xl_mshr_key_t``       reg       Keys of the MSHRs
``i_mshr_free``     in   NUM_MSHR                           comb      MSHR can be allocated in this cycle,
                                                                      counting the one this cycle's beat frees
``i_unissued``      in   1                                  reg       The unissued queue holds a miss, so
                                                                      resolve must not allocate
``i_taker``         in   ``xl_taker_t``                     comb      Unissued miss taking an MSHR now
``i_bcast``         in   ``xl_bcast_t``                     comb      Beat ending a read in this cycle
``i_fill``          in   ``xl_fill_t``                      comb      Fill to write at the end of this cycle
``o_resolve``       out  ``xl_resolve_t``                   comb      Lookup leaving resolve at this edge
``o_hit``           out  1                                  comb      Counter events of that lookup: answered
``o_miss``          out  1                                  comb      from the TLB, from a table read (WAIT,
``o_merge``         out  1                                  comb      UNISSUED or the beat), and merged
==================  ===  =================================  ========  ==========================================

Resolve allocates the lowest MSHR of ``i_mshr_free`` (``o_resolve.alloc``
with ``mshr``, ``key``, ``addr`` and the way hint) only when ``i_unissued``
is low and ``i_taker.valid`` is low, and it attaches to ``i_taker.mshr`` when
its key equals the taker's. A lookup answered from the beat leaves as DONE
with its status and page. Invalidations and commands never leave resolve on
``o_resolve``.

``tkv_xlate_miss`` (MSHRs, unissued queue, AR queue and register, R register,
decode, broadcast and fill decision):

==================  ===  =================================  ========  ==========================================
Port                Dir  Type                               Timing    Meaning
==================  ===  =================================  ========  ==========================================
``i_resolve``       in   ``xl_resolve_t``                   comb      An ``alloc`` writes its MSHR, an UNISSUED
                                                                      joins the queue at its slot
``i_item``          in   ``xl_inv_item_t``                  reg       ALL marks every MSHR stale, PAIR those of
                                                                      its pair, at the pick edge
``i_wrap``          in   1                                  comb      The item's SEQ or WRITE wraps
``i_ctrl``          in   ``xl_ctrl_reg_t``                  reg       ARCACHE and ARPROT
``o_axi_ar*``       out  the top's AR channel               reg       ARVALID before the top's reset gate
``i_axi_r*``        in   the top's R channel                          Registered at the pins
``o_mshr_busy``     out  NUM_MSHR                           reg       As ``tkv_xlate_lookup`` takes them
``o_mshr_stale``    out  NUM_MSHR                           reg
``o_mshr_key``      out  NUM_MSHR x ``xl_mshr_key_t``       reg
``o_mshr_free``     out  NUM_MSHR                           comb
``o_unissued``      out  1                                  reg
``o_taker``         out  ``xl_taker_t``                     comb
``o_attach``        out  NUM_PORTS x RSP_DEPTH, slot order  comb      Entries that wait on ``o_taker.mshr`` from
                                                                      the end of this cycle, the taker's own
                                                                      entry included
``o_bcast``         out  ``xl_bcast_t``                     comb      Beat of this cycle, a read's last
``o_fill``          out  ``xl_fill_t``                      comb      Fill decided with the item of this cycle
``o_fill_seq``      out  ``xl_seq_t``                       comb      Sequence of the beat's MSHR
``i_fill_gen``      in   ``xl_gen_t``                       comb      Its current generation
``o_err``           out  1 and ``xl_err_rec_t``             comb      Record of this cycle's beat (``o_err_valid``,
                                                                      ``o_err_rec``)
``o_take_merges``   out  SLOT_W + 1                         comb      Entries attached by the take, less the
                                                                      taker
``o_outstanding``   out  ``TKV_XL_OUTSTANDING_W``           reg       Reads outstanding in the cycle before
``o_busy``          out  1                                  reg       An MSHR is busy or a miss is unissued
==================  ===  =================================  ========  ==========================================

``tkv_xlate_rsp`` (response entries, age order, output registers):

==================  ===  =================================  ========  ==========================================
Port                Dir  Type                               Timing    Meaning
==================  ===  =================================  ========  ==========================================
``i_take``          in   ``xl_take_t``                      comb      The entry becomes PIPE with tag, half and
                                                                      epoch, and is younger than every entry in
                                                                      use of its port
``i_resolve``       in   ``xl_resolve_t``                   comb      The entry becomes DONE, WAIT on ``mshr``
                                                                      or UNISSUED
``i_bcast``         in   ``xl_bcast_t``                     comb      Every entry waiting on ``mshr`` becomes
                                                                      DONE with its half or BUS_ERROR
``i_attach``        in   NUM_PORTS x RSP_DEPTH              comb      These entries wait on ``i_attach_mshr``
``i_attach_mshr``   in   ``xl_mshr_t``                      comb
``o_lr_*``          out  the top's response channel         reg       Valid before the top's reset gate
``i_lr_ready``      in   NUM_PORTS
``o_entry_free``    out  NUM_PORTS x RSP_DEPTH, slot order  reg       Entries a pick can take
``o_hs``            out  NUM_PORTS                          comb      Response handshake at this edge
``o_hs_epoch``      out  NUM_PORTS                          comb      Epoch bit of that response's lookup
``o_pending``       out  1                                  reg       An entry is PIPE, WAIT or UNISSUED
==================  ===  =================================  ========  ==========================================

``tkv_xlate_inval`` (one invalidation or command at a time, epoch, done):

==================  ===  =================================  ========  ==========================================
Port                Dir  Type                               Timing    Meaning
==================  ===  =================================  ========  ==========================================
``i_inv_*``         in   the top's invalidation channel               Valid, kind, seq, block
``o_inv_ready``     out  1                                  reg       Before the top's reset gate
``o_inv_done``      out  1                                  reg       Before the top's reset gate
``i_cmd_setup``     in   1                                  comb      Setup cycle of an APB write to CMD, so
                                                                      ready is low in its access cycle
``i_cmd_valid``     in   1                                  comb      Access cycle of a CMD write that starts a
                                                                      command (accepted at its end)
``i_cmd_op``        in   ``xl_cmd_op_e``                    comb      WRITE, READ or INVALIDATE
``i_cmd_kind``      in   ``xl_inv_kind_e``                  comb      Kind of an INVALIDATE, never RSVD
``i_cmd_seq``       in   ``xl_seq_t``                       reg       DIR_INDEX
``i_cmd_block``     in   ``xl_block_t``                     reg       INV_BLOCK
``i_cmd_write``     in   ``xl_dir_write_t``                 reg       The data registers
``i_take``          in   ``xl_take_t``                      comb      Lookups picked, counted in their epoch
``i_hs``            in   NUM_PORTS                          comb      Response handshakes, from
``i_hs_epoch``      in   NUM_PORTS                          comb      ``tkv_xlate_rsp``
``o_item``          out  ``xl_inv_item_t``                  reg       Item for the pick
``o_write``         out  ``xl_dir_write_t``                 reg       Held from the WRITE's acceptance
``o_epoch``         out  1                                  reg       Epoch bit of lookups picked now
``o_busy``          out  1                                  reg       STATUS.BUSY
``o_cmd_done``      out  1                                  comb      BUSY falls after a command at the end of
                                                                      this cycle, the CMD_DONE event
==================  ===  =================================  ========  ==========================================

``tkv_xlate_regs`` (APB4 slave, registers, counters, error log, interrupt):

==================  ===  =================================  ========  ==========================================
Port                Dir  Type                               Timing    Meaning
==================  ===  =================================  ========  ==========================================
``i_p*``, ``o_p*``  --   the top's APB4 port                          ``o_pready`` and ``o_pslverr`` reset low
``o_irq``           out  1                                  reg
``o_ctrl``          out  ``xl_ctrl_reg_t``                  reg       CTRL
``o_cmd_*``         out  as ``tkv_xlate_inval`` takes them            Command and its data registers
``i_busy``          in   1                                  reg       STATUS.BUSY, and the refusal of writes
``i_cmd_done``      in   1                                  comb      CMD_DONE event
``i_read_done``     in   1                                  reg       Load the data registers and DIR_GEN from
``i_read``          in   ``xl_dir_read_t``                  reg       ``i_read`` at the end of this cycle
``i_events``        in   ``xl_events_t``                    comb      Counter events of this cycle
``i_err_valid``     in   1                                  comb      Error record of this cycle's beat, into
``i_err_rec``       in   ``xl_err_rec_t``                   comb      the log and the interrupt at its end
``i_outstanding``   in   ``TKV_XL_OUTSTANDING_W``           reg       STATUS.OUTSTANDING of a read in its
                                                                      setup cycle
``i_idle``          in   1                                  reg       The units are idle: every FIFO empty, no
                                                                      entry pending, no MSHR busy, no item held
                                                                      or in progress
==================  ===  =================================  ========  ==========================================

``tkv_xlate_top`` registers ``i_rst_n``, connects the units by name and gates
``o_lk_ready``, ``o_lr_valid``, ``o_inv_ready``, ``o_inv_done`` and
``o_axi_arvalid`` with the registered reset. ``o_axi_rready`` is a constant 1.

Port front end
--------------

Each port has a ``tkv_fifo`` of two lookups (tag, sequence and block at the
build's widths). The ready register is loaded at every edge with
``count + push - pop <= 1``, so it depends on the FIFO only and a port whose
lookups are picked at once sees ready in every cycle. A port is eligible when
its FIFO is not empty and its response entries are not all in use, both read
from registers.

The pick is one cycle. If the invalidation control holds an invalidation or a
command, it is taken and no lookup leaves a FIFO. Otherwise, while
CTRL.ENABLE is 1, ``tkv_rr_arb`` grants one eligible port and advances past
it. The granted FIFO is popped, its head is muxed into the pick register
together with the port, the index of the port's lowest free response entry
(computed for every port in parallel with the arbiter), the set index from
``xl_set_index`` and the current epoch bit. The pick also marks the entry in
use and counts the lookup.

We register the pick before the RAMs are addressed. A pick that drove the
macro address pins directly would save a cycle, but it puts the arbiter, the
payload mux and the hash in series with the macro inputs, so this register is
the stage that gives the hit path its margin at 533 MHz.

Lookup pipeline
---------------

Stages are named after the cycle a lookup spends in them. A lookup accepted at
edge ``a`` and picked at once is in the pick register from ``a+1``.

========  ===================  ===============================================================
Stage     Cycle                Work
========  ===================  ===============================================================
Pick      ``a`` to ``a+1``     Round robin, payload mux, set index, entry, epoch. An
                               invalidation applies its state change at the pick edge
Read      ``a+1`` to ``a+2``   Set index to every way RAM and sequence to the directory RAM.
                               Enable and generation flops of the sequence read and
                               registered
Compare   ``a+2`` to ``a+3``   RAM words out. Per way: tag and generation compare, valid
                               flop (read now), half mapped. Fill bypass, PAIR guard, enable
                               and range checks, MSHR match with the allocation of this cycle
                               and the broadcast of this cycle
Resolve   ``a+3`` to ``a+4``   Hit or immediate error completes the entry. A miss attaches,
                               allocates an MSHR or goes unissued. Pair address add,
                               pseudo-LRU update of a hit, counters
Response  ``a+4`` to ``a+5``   Oldest completed pick of each port into its output register
--        edge ``a+6``         ``o_lr_valid`` sampled high
========  ===================  ===============================================================

The hit latency is therefore 6 cycles, and SEQ_OFF and RANGE take the same
path. The tag of a way is ``{seq, pair >> SET_W}`` at the build's widths, so
the compare needs no decode of the hash.

A way word holds the tag, the generation and both halves (MAPPED and PAGE).
At the default build that is 17 + 4 + 42 = 63 bits, one RAM word. Builds whose
word is wider than 64 bits (large SEQ_W and BLOCK_W with few sets) put two
``tkv_ram`` side by side for each way.

The valid bits (TLB_SETS x TLB_WAYS) and the pseudo-LRU bits
(TLB_SETS x (TLB_WAYS - 1)) are flops, so an ALL clears every way at once and
nothing relies on RAM contents after reset. The compare stage reads the valid
bits of its set in its own cycle, not in the read stage, so a clear at any
edge before the compare is seen.

Resolve takes exactly one of these paths:

- Hit: the entry completes with OK and the page, and the set's pseudo-LRU
  bits move away from the hit way.
- SEQ_OFF or RANGE: the entry completes with that status.
- Miss with a match: the entry waits on the matched MSHR (merged).
- Miss with the broadcast of its MSHR in this cycle, or data captured from a
  broadcast in compare: the entry completes with that data, like a hit.
- Miss, no unissued miss waiting and an MSHR free, counting the one that this
  cycle's beat frees: the lowest such MSHR takes the key, the pair address
  and the way hint, and the read is queued for AR.
- Otherwise the entry goes unissued with its key, address and way hint, and
  its index is pushed into the unissued queue.

The way hint is the way whose valid tag matched the lookup's sequence and
pair in any generation, if there was one. A fill writes that way, which keeps
one way per pair without a second RAM read at fill time.

Miss unit
---------

An MSHR holds a key (sequence, pair, generation), the pair address, the way
hint and the flags busy, issued, outstanding and stale. Its index is the ARID.

Allocation
~~~~~~~~~~

At most one MSHR is allocated per cycle, either by the miss in resolve or by
the unissued queue, never both. While the unissued queue holds a miss, a new
miss in resolve never allocates, so misses that found every MSHR busy cannot
be overtaken forever by newer ones.

The unissued queue orders keys rather than misses. Each key that has
unissued misses owns one group in a FIFO of NUM_PORTS x RSP_DEPTH groups, in
the order of its oldest miss, and the group holds the key with the pair
address and way hint of that oldest miss. Each unissued miss is kept at its
response entry's slot (port x RSP_DEPTH + entry) with a live bit and the
index of its group. A miss that resolve leaves unissued joins the live group
of its key, or opens a new group at the tail. The head group's key is kept in
the taker register. In a cycle with a free MSHR and a valid taker, the taker
gets the lowest free MSHR, and every miss of the head group attaches to the
same MSHR and is counted as merged, less the first. The head group dies, and
the taker register is refreshed in the same cycle from the group behind it,
or loaded with the group that resolve opens in that cycle. A push into an
empty queue loads it as well. No unissued miss is therefore left beside a
free MSHR at the end of a cycle.

This is exactly the take rule of the specification, because the oldest
unissued miss is always the oldest miss of the head group, and the misses of
its key are exactly that group. Groups only ever leave at the head, so the
FIFO never has holes, and since every live group has at least one live miss
and there is one slot per response entry, NUM_PORTS x RSP_DEPTH groups always
suffice. For example, with unissued misses of keys A, B, A, C in that order,
the groups are A (two misses), B and C. A freed MSHR goes to A with both of
its misses, one merge, and B becomes the taker.

The free mask that both allocators use includes the MSHR whose beat is
decoded in this cycle, so an MSHR freed by a beat can be taken again in the
same cycle. The entries that wait on its old read are completed by the
broadcast, and the entries that attach to its new read are written by the
allocation, so the two never touch the same entry.

AR issue
~~~~~~~~

Allocated MSHRs enter an AR queue of NUM_MSHR indices in allocation order.
The AR output register holds the head read with ARADDR, ARID and the CTRL
attributes. When the queue is empty and the register is empty or being taken,
the allocation loads the register directly at the end of resolve, so an idle
miss presents ARVALID from edge ``a+4`` and is taken at ``a+5``. The register
holds its payload while ARREADY is low. An MSHR is outstanding from its AR
handshake to its beat.

R beat
~~~~~~

The R channel is registered at the pins, and the registered beat is decoded
in the next cycle, the broadcast cycle. Let the beat be taken at edge ``R``.

- Decode: BAD_ID unless the RID's MSHR is outstanding, then NO_LAST, SLVERR,
  DECERR and EXOKAY in that order (the error log gets one record).
- Broadcast: every response entry waiting on the MSHR completes with its half
  of RDATA, or with BUS_ERROR, and the entries complete at edge ``R+1``.
- Fill: for a clean beat with a mapped half, the MSHR writes the way word and
  sets the valid bit at ``R+1``, unless it is stale, its generation differs
  from the sequence's, or either of these becomes true at that same edge.
- The MSHR is free for allocation in the broadcast cycle itself, and a new
  occupant is written at ``R+1``. Its read can be presented from ``R+1``.

The fill way is the hint, then the lowest invalid way, then the pseudo-LRU
victim, all from flops. The output registers take the broadcast entries from
``R+2``, so a miss answered by its own read is valid at ``R+3``, and with AR
at ``a+5`` the miss latency is ``M + 8``.

Hazards and bypasses
--------------------

The pipeline reads state in one stage and the miss unit and the invalidation
control change it at other times. These are all the places where two views of
one pair can differ, and what closes each of them. The design has no other
bypass.

===============================================  ================================================
Case                                             What the design does
===============================================  ================================================
A fill is written at edge ``R+1`` while a        A fill register holds the last fill (set, way,
lookup latches its set at the same edge, and     word) during ``R+1`` to ``R+2``. The lookup in
the macro returns the old word                   compare then takes the fill's word for that way
                                                 instead of the RAM's. The RAM's word is never
                                                 used in that case, whatever the macro returns
A lookup in compare or resolve matches an MSHR   The lookup takes the broadcast data, captured
in the cycle of its broadcast, so the MSHR is    in compare or written in resolve, and completes
free, or already holds a new read, by the time   as if it had waited on the MSHR. A compare
the lookup would attach                          match in that cycle is never carried to resolve
                                                 as an MSHR index
A miss in compare sees no MSHR, while the miss   Compare matches against the key being
ahead of it allocates one in resolve in the      allocated in this cycle, by resolve or by the
same cycle (two reads of one pair)               unissued taker, as well as every busy MSHR
A miss in resolve that found every MSHR busy in  Resolve matches against the taker's key of this
compare, while an unissued miss of the same      cycle and attaches to the MSHR it takes
pair takes a freed MSHR
A PAIR invalidation clears its way at the end    While the PAIR is in resolve, a lookup of the
of its resolve stage, while the lookup behind    same sequence and pair in compare treats every
it compares a cycle earlier                      way as a miss
An invalidation makes an MSHR stale, or wraps a  The fill checks staleness and generation as
generation, at the edge of that MSHR's fill      they will be after the edge, so the fill is
                                                 dropped and the ALL clear is never undone
A PAIR clears the way that a fill of another     The fill wins, because the pair it cleared was
pair writes at the same edge                     overwritten
A directory WRITE and a lookup of the sequence   The WRITE steps the generation and the enable
                                                 bit at its pick, and writes the RAM word at the
                                                 end of its own read stage. It owns that slot,
                                                 so no lookup reads the RAM at that edge
A response entry frees at a handshake            The entry can be picked from the next edge, so
                                                 the free mask is a plain register
===============================================  ================================================

No lookup ever starts a second read of a pair that has a read outstanding and
not stale, and no pair is ever valid in two ways in its current generation.

Response buffers
----------------

Each port has RSP_DEPTH entries. An entry is FREE, PIPE (between pick and
resolve), WAIT (on an MSHR), UNISSUED or DONE, and it holds the tag, the half
bit, the epoch bit, the MSHR index, and the status and page once done. The
key, pair address and way hint of an unissued miss wait in the miss unit's
queue, not in the entry. Per port, one bit for each pair of entries (the
lower triangle of an age matrix) records which of the two was picked first,
and a pick rewrites every bit of its own entry.

Entries are written at four places at once, always different entries: the
pick (FREE to PIPE), resolve (its own PIPE entry), the broadcast (WAIT entries
of one MSHR) and the unissued take (UNISSUED entries of one key). The output
stage of a port picks the DONE entry that has no older DONE entry, loads it
into the output register when the register is empty or being taken, and the
entry frees at the handshake.

At the default build an entry holds 36 bits beside its state (tag 8, status
3, page 20, half, epoch, MSHR 3), so the 64 entries are about 2.3 kbit of
flops.

Invalidation control
--------------------

The invalidation control holds one item, from the channel or from a CMD write.
``o_inv_ready`` is a register, low while an item is held or in progress and in
the access cycle of an APB write to CMD, which the register block sees in the
setup cycle before. The held item is picked at the next edge ahead of every
lookup.

The pick of an invalidation toggles the epoch bit. Every lookup carries the
bit of its own pick, and two counters count the lookups in flight of each
epoch, incremented at the pick and decremented at the response handshake. The
handshakes of all ports are registered for a cycle and then subtracted as a
popcount. The old epoch's counter cannot wrap, because the next toggle waits
for it to reach zero. A READ leaves the epoch alone, because it is done
without that wait, and a toggle there would put lookups of two epochs into
the count that the next invalidation takes as new.

State changes are applied at the edge that picks the item:

- ALL clears every valid bit and marks every MSHR stale.
- SEQ adds 1 to the generation. On the wrap to 0 it also does what ALL does.
- PAIR marks the MSHRs of its pair stale. It then reads its set, compares its
  tag in compare (any generation, with the same fill bypass as a lookup) and
  clears the matching valid bit at the end of resolve, and its guard covers
  the lookup behind it in the meantime.
- WRITE sets the enable bit and steps the generation like SEQ, and it writes
  the directory RAM word at the end of its read stage.
- READ reads the directory word, the enable and the generation, and loads the
  data registers at the end of compare.

An MSHR allocated at the edge that picks an ALL or PAIR is not made stale. Its
read is presented after that edge, so it reads the table as software left it
before the invalidation was accepted.

Done is registered at the first edge after the pick at which the old epoch's
counter is zero and no handshake waits in the count pipeline. With nothing
old in flight, an invalidation accepted at ``t`` is picked at ``t+1`` and done
is seen at ``t+3``. After the last old handshake at ``h`` the count reaches
zero at ``h+1`` and done is seen at ``h+3``. The bound is ``max(t, h) + 4``.
A READ clears BUSY once its data registers are loaded, at ``t+3``.

One invalidation at a time is what keeps the fill's generation compare exact.
A miss picked before a SEQ or WRITE is of the old epoch, so the invalidation
cannot be done while it is outstanding, and the generation cannot step again
before that miss's read has answered and dropped its fill.

Directory and register block
----------------------------

The directory is a ``tkv_ram`` of 2^SEQ_W words, each the ``xl_dir_entry_t``
of BASE bits ADDR_W-1:6 and CAPACITY, 63 bits at the largest build. The
enable bits and generations are flops, both reset, so a sequence reads as
disabled after reset whatever the RAM holds. The RAM is never cleared. The
read stage reads it, and only WRITE writes it.

The register block is an APB4 slave with the decode, the CTRL and IRQ
registers, the directory data registers, INV_BLOCK and CMD. A CMD write goes
to the invalidation control in its access cycle, and the register block
refuses it with PSLVERR while BUSY is set. The five counters take their events
through a registered event vector and an adder, so they lag by two cycles, and
STATUS.IDLE includes that pipeline being empty. The merge counter adds a
popcount of the entries that attach at a take.

The error log is an 8-record circular buffer of its own rather than a
``tkv_fifo``. The interface lets a pop make room for a record in the same
cycle, and ``tkv_fifo`` asserts against a push while full even when a pop is
in the same cycle. ERR_DROPPED saturates at 255.

Reset
-----

``i_rst_n`` is registered once, and the registered copy resets the logic and
gates the five handshake outputs, so those are low from the cycle after the
first low sample. Every control flop is reset: FIFO counts, arbiter priority,
pipeline valid bits, entry states, MSHR flags, queues, valid and pseudo-LRU
bits, enables, generations, epoch counters and registers. RAM words and
payload registers are not reset, because a valid bit or a state always guards
them.

Budgets
-------

Latency and throughput, in cycles from the acceptance edge:

=====================================  ========  ================================
Path                                   Design    Specification
=====================================  ========  ================================
Hit, SEQ_OFF, RANGE                    6         6 exactly, at most 6 in the
                                                 requirements
Miss, first response of its port       M + 8     at most M + 8
Merged miss from the R beat            3         3
Invalidation done, idle                3         at most 4
Invalidation done after the last old   3         at most 4
handshake
READ command                           3         at most 6
Lookups per cycle                      1         1
=====================================  ========  ================================

One port alone sustains one lookup per cycle when it has 6 entries, because
an entry is taken at the pick ``a+1`` and is free for a pick again at ``a+7``.
The default RSP_DEPTH of 8 leaves two spare, so a port can have two misses
outstanding and still hit at the full rate.

At 533 MHz a cycle is 1.876 ns. The worst stages, with the slow-corner figures
of the allocator's flow (0.22 ns macro clock to output, about 1.1 ns for a
32-bit add):

=========  =====================================================================
Stage      Worst path
=========  =====================================================================
Pick       Eligibility flags to the arbiter, grant to the payload mux and the
           hash, about 0.7 ns
Read       Pick register to the macro address pins, and the generation mux of
           up to 1,024 sequences (ten mux levels) into its register
Compare    Macro output (0.22 ns), tag compare of up to 29 bits and the way
           select, in parallel with the MSHR key compares from registers
Resolve    Pair address add of up to 48 bits, about 1.3 ns from registers, in
           parallel with the MSHR pick and the entry write decode
Broadcast  Registered RID decode, compare with up to 128 entries' MSHR index,
           half select and entry write enable, with its fanout
Take       Compare of up to 128 slots' group index with the head pointer for
           the attach, and the key of the group behind the head through a
           one-hot AND-OR mux into the taker register. No search over the
           slots is left on this path
Push       Compare of the resolve key with up to 128 group keys, then the
           one-hot OR of the match into the slot's group index, in parallel
           with the resolve stage's own work. Neither path has been timed yet,
           and the push is the first place to look in the miss unit if the
           unit misses 533 MHz
=========  =====================================================================

The address add is in resolve rather than in compare so that it never follows
the macro's clock to output.

Storage on ASAP7
----------------

Every RAM goes through ``tkv_ram``, which builds fakeregfile_64x64 for up to
64 words and fakeregfile_128x64 above, and reads in one cycle at every size
the unit uses.

=====================  ===================  ======================  ==================================
Array                  Default build        Macros at the default   Largest build
=====================  ===================  ======================  ==================================
TLB way, one per way   64 x 63 bits         4 x fakeregfile_64x64   16 x fakeregfile_128x64 (256 sets,
                                                                    4 ways, two words a way)
Directory              256 x 51 bits        2 x fakeregfile_128x64  8 x fakeregfile_128x64 (SEQ_W 10)
=====================  ===================  ======================  ==================================

Flops at the default build:

=========================================  ==========
Array                                      Bits
=========================================  ==========
Response entries and output registers      about 2,900
Generations and enables                    1,280
Valid and pseudo-LRU bits                  448
Age order bits                             224
Port FIFOs                                 512
MSHRs                                      about 570
Unissued queue                             about 4,840
Pipeline, AR queue, AR and R registers     about 600
Registers and error log                    about 600
=========================================  ==========

The cell count has not been estimated yet. It must come from a synthesis run
of the RTL.
