-- Translation unit invalidation and fill protocol, message level

const
  NUM_PORTS: 2;
  RSP_DEPTH: 2;
  FIFO_DEPTH: 1;
  NUM_MSHR: 2;
  NUM_WAYS: 2;
  NUM_GENS: 4;
  NUM_VERSIONS: 2;
  MAX_LOOKUPS: 4;
  MAX_INVS: 4;
  MAX_CHANGES: 1;

type
  port_t: 0..NUM_PORTS-1;
  slot_t: scalarset(RSP_DEPTH);
  fifo_index_t: 0..FIFO_DEPTH-1;
  fifo_count_t: 0..FIFO_DEPTH;
  count_t: 0..FIFO_DEPTH+RSP_DEPTH;
  mshr_t: scalarset(NUM_MSHR);
  way_t: 0..NUM_WAYS-1;
  pair_t: 0..2;
  gen_t: 0..NUM_GENS-1;
  version_t: 0..NUM_VERSIONS-1;

  -- Blocks 0 and 1 form pair 0, block 2 is in pair 1 and block 3 in pair 2.
  -- Software changes only block 0, so the others always answer OK with
  -- version 0. All three pairs share the one set.
  block_t: 0..3;

  status_t: enum {OK, NOT_MAPPED};
  entry_state_t: enum {FREE, READ, UNISSUED, WAITING, COMPLETE};
  mshr_state_t: enum {MSHR_FREE, MSHR_ISSUED};
  inv_kind_t: enum {INV_PAIR, INV_SEQ, INV_ALL, INV_DIR};
  retire_t: enum {STABLE, PENDING, FENCED};
  mode_t: enum {WRAP, STOP, HOLD};

  entry_rec_t: record
    state: entry_state_t;
    block: block_t;
    epoch: boolean;
    no_old: boolean;
    gen: gen_t;
    hit: boolean;
    mshr: mshr_t;
    status: status_t;
    version: version_t;
  end;

  mshr_rec_t: record
    state: mshr_state_t;
    pair: pair_t;
    gen: gen_t;
    stale: boolean;
  end;

  -- the table as the subordinate read it, and a TLB way or fill
  pair_data_t: record
    valid: boolean;
    pair: pair_t;
    gen: gen_t;
    mapped: boolean;
    version: version_t;
  end;

var
  -- requesters
  outstanding: array[port_t] of count_t;
  lookups_left: 0..MAX_LOOKUPS;
  invs_left: 0..MAX_INVS;
  changes_left: 0..MAX_CHANGES;
  stopped: boolean;

  -- unit
  fifo: array[port_t] of array[fifo_index_t] of block_t;
  fifo_count: array[port_t] of fifo_count_t;
  entry: array[port_t] of array[slot_t] of entry_rec_t;
  mshr: array[mshr_t] of mshr_rec_t;
  way: array[way_t] of pair_data_t;
  victim: way_t;
  generation: gen_t;
  epoch: boolean;
  enable: boolean;
  inv_busy: boolean;
  inv_from_apb: boolean;
  enable_held: boolean;
  mode: mode_t;

  -- AXI subordinate
  rd: array[mshr_t] of pair_data_t;

  -- software and block 0 of its table
  table_mapped: boolean;
  table_version: version_t;
  old_mapped: boolean;
  old_version: version_t;
  retire: retire_t;
  sw_inv_out: boolean;
  sw_inv_apb: boolean;

function pair_of(b: block_t): pair_t;
begin
  if b >= 2 then return b - 1; else return 0; end;
end;

function way_hits(w: way_t; b: block_t; g: gen_t): boolean;
begin
  return way[w].valid & way[w].pair = pair_of(b) & way[w].gen = g
         & (b != 0 | way[w].mapped);
end;

function tlb_hit(b: block_t; g: gen_t): boolean;
begin
  return exists w: way_t do way_hits(w, b, g) end;
end;

function mshr_live(m: mshr_t; p: pair_t; g: gen_t): boolean;
begin
  return mshr[m].state != MSHR_FREE & !mshr[m].stale
         & mshr[m].pair = p & mshr[m].gen = g;
end;

function any_unissued(): boolean;
begin
  return exists p: port_t do exists s: slot_t do
    entry[p][s].state = UNISSUED
  end end;
end;

function old_epoch_left(): boolean;
begin
  return exists p: port_t do exists s: slot_t do
    entry[p][s].state != FREE & entry[p][s].epoch != epoch
  end end;
end;

function port_idle(p: port_t): boolean;
begin
  return outstanding[p] = 0;
end;

procedure clear_entry(p: port_t; s: slot_t);
begin
  entry[p][s].state := FREE;
  entry[p][s].block := 0;
  entry[p][s].epoch := false;
  entry[p][s].no_old := false;
  entry[p][s].gen := 0;
  entry[p][s].hit := false;
  undefine entry[p][s].mshr;
  entry[p][s].status := OK;
  entry[p][s].version := 0;
end;

procedure clear_data(var d: pair_data_t);
begin
  d.valid := false;
  d.pair := 0;
  d.gen := 0;
  d.mapped := false;
  d.version := 0;
end;

procedure clear_mshr(m: mshr_t);
begin
  mshr[m].state := MSHR_FREE;
  mshr[m].pair := 0;
  mshr[m].gen := 0;
  mshr[m].stale := false;
end;

procedure clear_no_old();
begin
  for p: port_t do for s: slot_t do entry[p][s].no_old := false; end; end;
end;

-- MSHR allocation and its AR, which the subordinate takes at once and
-- where it samples the table
procedure take_mshr(m: mshr_t; p: pair_t; g: gen_t);
begin
  mshr[m].state := MSHR_ISSUED;
  mshr[m].pair := p;
  mshr[m].gen := g;
  mshr[m].stale := false;

  if rd[m].valid then
    error "ARID reused while its read is outstanding";
  end;
  rd[m].valid := true;
  rd[m].pair := p;
  if p = 0 then
    rd[m].mapped := table_mapped;
    rd[m].version := table_version;
  else
    rd[m].mapped := true;
    rd[m].version := 0;
  end;
end;

-- MSHRs that an invalidation covers turn stale
procedure make_stale(all_pairs: boolean; p: pair_t);
begin
  for m: mshr_t do
    if mshr[m].state != MSHR_FREE
       & (all_pairs | (mshr[m].pair = p & mshr[m].gen = generation)) then
      mshr[m].stale := true;
    end;
  end;
end;

procedure clear_all_ways();
begin
  for w: way_t do clear_data(way[w]); end;
end;

-- Every answer is checked against the table as software wrote it. The old
-- entry stays legal until its invalidation is done, except for a lookup
-- picked after that invalidation.
procedure check_answer(p: port_t; s: slot_t);
var
  old_ok: boolean;
begin
  old_ok := retire != STABLE & !entry[p][s].no_old;
  if entry[p][s].status = OK then
    if entry[p][s].block = 0 then
      assert (table_mapped & entry[p][s].version = table_version)
             | (old_ok & old_mapped & entry[p][s].version = old_version)
             "answer carries a freed or fenced translation";
    else
      assert entry[p][s].version = 0 "answer of a fixed entry changed";
    end;
  elsif entry[p][s].status = NOT_MAPPED then
    assert entry[p][s].block = 0 "fixed entry answered as not mapped";
    assert !table_mapped | (old_ok & !old_mapped)
           "not mapped after the append was fenced";
  end;
end;

-- Response handshake
procedure respond(p: port_t; s: slot_t);
begin
  if outstanding[p] = 0 then
    error "response with no lookup outstanding on the port";
  end;
  check_answer(p, s);
  outstanding[p] := outstanding[p] - 1;
  clear_entry(p, s);
end;

-- Port 1 takes every response at once, and so does port 0 in the WRAP runs
procedure complete(p: port_t; s: slot_t; status: status_t; v: version_t);
begin
  entry[p][s].state := COMPLETE;
  entry[p][s].status := status;
  entry[p][s].version := v;
  entry[p][s].gen := 0;
  entry[p][s].hit := false;
  undefine entry[p][s].mshr;
  if p = 1 | mode = WRAP then
    respond(p, s);
  end;
end;

-- Resolve as a hit, an attached or new miss, or an unissued miss, in the
-- step of the pick, so the pipeline's bypasses have nothing to cover here
procedure resolve(p: port_t; s: slot_t);
var
  key_pair: pair_t;
  g: gen_t;
  placed: boolean;
begin
  key_pair := pair_of(entry[p][s].block);
  g := entry[p][s].gen;
  placed := false;

  if entry[p][s].hit then
    complete(p, s, OK, entry[p][s].version);
    placed := true;
  end;

  for m: mshr_t do
    if !placed & mshr_live(m, key_pair, g) then
      entry[p][s].state := WAITING;
      entry[p][s].mshr := m;
      placed := true;
    end;
  end;

  for m: mshr_t do
    if !placed & mshr[m].state = MSHR_FREE then
      take_mshr(m, key_pair, g);
      entry[p][s].state := WAITING;
      entry[p][s].mshr := m;
      placed := true;
    end;
  end;

  if !placed then
    entry[p][s].state := UNISSUED;
  end;
end;

-- Fill into the way of its key, else an invalid way, else the victim
procedure fill_way(m: mshr_t);
var
  target: way_t;
  found: boolean;
begin
  found := false;
  for w: way_t do
    if !found & way[w].valid & way[w].pair = mshr[m].pair
       & way[w].gen = mshr[m].gen then
      target := w;
      found := true;
    end;
  end;
  for w: way_t do
    if !found & !way[w].valid then
      target := w;
      found := true;
    end;
  end;
  if !found then
    target := victim;
  end;

  way[target] := rd[m];
  way[target].gen := mshr[m].gen;
  if mshr[m].pair = 1 then
    way[target].mapped := false;
  end;
  victim := (target + 1) % NUM_WAYS;
end;

-- Pick and read of the generation and the TLB set
procedure pick(p: port_t; s: slot_t);
var
  b: block_t;
begin
  b := fifo[p][0];
  for i: fifo_index_t do
    if i < FIFO_DEPTH - 1 then
      fifo[p][i] := fifo[p][i + 1];
    end;
  end;
  fifo[p][FIFO_DEPTH - 1] := 0;
  fifo_count[p] := fifo_count[p] - 1;

  entry[p][s].state := READ;
  entry[p][s].block := b;
  entry[p][s].epoch := epoch;
  entry[p][s].no_old := b = 0 & retire = FENCED;
  entry[p][s].gen := generation;
  entry[p][s].hit := tlb_hit(b, generation);
  if entry[p][s].hit & b = 0 then
    for w: way_t do
      if way_hits(w, 0, generation) then
        entry[p][s].version := way[w].version;
      end;
    end;
  end;
end;

-- Each run takes one of three environments: four invalidations, so that the
-- generation wraps and comes back, or two with a consumer of port 0 that
-- stops for good, or two with one spell of CTRL.ENABLE at 0.
ruleset start_mode: mode_t do
startstate "reset"
begin
  mode := start_mode;
  for p: port_t do
    outstanding[p] := 0;
    for i: fifo_index_t do fifo[p][i] := 0; end;
    fifo_count[p] := 0;
    for s: slot_t do clear_entry(p, s); end;
  end;
  stopped := false;
  lookups_left := (start_mode = WRAP ? MAX_LOOKUPS : MAX_LOOKUPS - 1);
  invs_left := (start_mode = WRAP ? MAX_INVS : 2);
  changes_left := MAX_CHANGES;
  for m: mshr_t do
    clear_mshr(m);
    clear_data(rd[m]);
  end;
  clear_all_ways();
  victim := 0;
  generation := NUM_GENS - 1;
  epoch := false;
  enable := true;
  inv_busy := false;
  inv_from_apb := false;
  enable_held := false;
  table_mapped := true;
  table_version := 0;
  old_mapped := false;
  old_version := 0;
  retire := STABLE;
  sw_inv_out := false;
  sw_inv_apb := false;
end;
end;

-- Lookup request. A port is picked at its acceptance, except port 0 in the
-- HOLD runs and port 1 in the STOP runs, which wait in a one-lookup FIFO.
-- Block 3 is looked up only in the WRAP runs, where it keeps an MSHR busy
-- beside pair 1.
function may_send(b: block_t): boolean;
begin
  return lookups_left > 0 & (b != 3 | mode = WRAP);
end;

function queued(p: port_t): boolean;
begin
  return (p = 0 & mode = HOLD) | (p = 1 & mode = STOP);
end;

ruleset p: port_t; b: block_t; s: slot_t do
  rule "lookup and pick"
    !queued(p) & enable & may_send(b) & entry[p][s].state = FREE
  ==>
  begin
    lookups_left := lookups_left - 1;
    outstanding[p] := outstanding[p] + 1;
    fifo[p][0] := b;
    fifo_count[p] := 1;
    pick(p, s);
    resolve(p, s);
  end;
end;

ruleset p: port_t; b: block_t do
  rule "lookup"
    queued(p) & fifo_count[p] < FIFO_DEPTH & may_send(b)
  ==>
  begin
    lookups_left := lookups_left - 1;
    outstanding[p] := outstanding[p] + 1;
    fifo[p][fifo_count[p]] := b;
    fifo_count[p] := fifo_count[p] + 1;
  end;
end;

-- Pick into a free response entry of the port
ruleset p: port_t; s: slot_t do
  rule "pick"
    enable & fifo_count[p] > 0 & entry[p][s].state = FREE
  ==>
  begin
    pick(p, s);
    resolve(p, s);
  end;
end;

-- R beat: broadcast, fill and free
procedure r_beat(m: mshr_t);
begin
  if mshr[m].state != MSHR_ISSUED | mshr[m].pair != rd[m].pair then
    error "R beat for no outstanding read";
  end;

  for p: port_t do for s: slot_t do
    if entry[p][s].state = WAITING & entry[p][s].mshr = m then
      if entry[p][s].block = 0 & !rd[m].mapped then
        complete(p, s, NOT_MAPPED, 0);
      elsif entry[p][s].block = 0 then
        complete(p, s, OK, rd[m].version);
      else
        complete(p, s, OK, 0);
      end;
    end;
  end; end;

  if !mshr[m].stale & mshr[m].gen = generation then
    fill_way(m);
  end;

  clear_mshr(m);
  clear_data(rd[m]);
end;

ruleset m: mshr_t do
  rule "r"
    rd[m].valid & !any_unissued()
  ==>
  begin
    r_beat(m);
  end;
end;

-- The freed MSHR goes to an unissued miss, and every unissued miss of the
-- same key attaches to it at once.
ruleset m: mshr_t; up: port_t; us: slot_t do
  rule "r and promote"
    rd[m].valid & entry[up][us].state = UNISSUED
  ==>
  var
    key_pair: pair_t;
    g: gen_t;
  begin
    r_beat(m);

    key_pair := pair_of(entry[up][us].block);
    g := entry[up][us].gen;
    take_mshr(m, key_pair, g);
    for p: port_t do for s: slot_t do
      if entry[p][s].state = UNISSUED & pair_of(entry[p][s].block) = key_pair
         & entry[p][s].gen = g then
        entry[p][s].state := WAITING;
        entry[p][s].mshr := m;
      end;
    end; end;
  end;
end;

-- Response handshake of port 0
ruleset s: slot_t do
  rule "response"
    entry[0][s].state = COMPLETE & !stopped
  ==>
  begin
    respond(0, s);
  end;
end;

-- Invalidation, accepted and picked ahead of every waiting lookup
ruleset k: inv_kind_t do
  rule "invalidate"
    !sw_inv_out & !inv_busy & invs_left > 0 & (k != INV_DIR | !enable)
  ==>
  begin
    invs_left := invs_left - 1;
    sw_inv_out := true;
    sw_inv_apb := k = INV_DIR;
    inv_busy := true;
    inv_from_apb := k = INV_DIR;
    epoch := !epoch;

    switch k
    case INV_PAIR:
      for w: way_t do
        if way[w].valid & way[w].pair = 0 & way[w].gen = generation then
          clear_data(way[w]);
        end;
      end;
      make_stale(false, 0);
    case INV_SEQ, INV_DIR:
      if generation = NUM_GENS - 1 then
        clear_all_ways();
        make_stale(true, 0);
      end;
      generation := (generation + 1) % NUM_GENS;
    case INV_ALL:
      clear_all_ways();
      make_stale(true, 0);
    end;

    if retire = PENDING then
      retire := FENCED;
    end;
  end;
end;

-- Done once no lookup of the old epoch is left
rule "done"
  inv_busy & !old_epoch_left()
==>
begin
  if !sw_inv_out | sw_inv_apb != inv_from_apb then
    error "done with no invalidation outstanding on its path";
  end;
  inv_busy := false;
  inv_from_apb := false;
  sw_inv_out := false;
  sw_inv_apb := false;
  if retire = FENCED then
    retire := STABLE;
  end;
end;

-- Software changes to block 0
rule "remap"
  retire = STABLE & changes_left > 0 & table_mapped
==>
begin
  old_mapped := true;
  old_version := table_version;
  table_version := (table_version + 1) % NUM_VERSIONS;
  retire := PENDING;
  changes_left := changes_left - 1;
  clear_no_old();
end;

rule "unmap"
  mode != WRAP & retire = STABLE & changes_left > 0 & table_mapped
==>
begin
  old_mapped := true;
  old_version := table_version;
  table_mapped := false;
  retire := PENDING;
  changes_left := changes_left - 1;
  clear_no_old();
end;

rule "enable off"
  mode = HOLD & enable & !enable_held
==>
begin
  enable := false;
  enable_held := true;
end;

rule "enable on"
  !enable & !sw_inv_out
==>
begin
  enable := true;
end;

rule "stop port 0"
  mode = STOP & !stopped
==>
begin
  stopped := true;
end;

invariant "one live MSHR per key"
  forall m1: mshr_t do forall m2: mshr_t do
    m1 = m2 | mshr[m1].state = MSHR_FREE | mshr[m1].stale
    | !mshr_live(m2, mshr[m1].pair, mshr[m1].gen)
  end end;

invariant "one valid way per key"
  forall w1: way_t do forall w2: way_t do
    w1 = w2 | !way[w1].valid | !way[w2].valid
    | way[w1].pair != way[w2].pair | way[w1].gen != way[w2].gen
  end end;

invariant "waiting lookups have an outstanding MSHR"
  forall p: port_t do forall s: slot_t do
    entry[p][s].state != WAITING | mshr[entry[p][s].mshr].state != MSHR_FREE
  end end;

invariant "no free MSHR beside an unissued miss"
  !any_unissued() | forall m: mshr_t do mshr[m].state != MSHR_FREE end;

liveness "every lookup of a running port is answered"
  port_idle(1) & (stopped | port_idle(0));

liveness "every invalidation is done unless it waits on a stopped port"
  !inv_busy | stopped;
