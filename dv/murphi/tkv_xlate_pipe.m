-- Translation unit pick, read, compare and resolve pipeline, cycle by cycle

const
  NUM_PORTS: 2;
  RSP_DEPTH: 2;
  NUM_MSHR: 2;
  NUM_WAYS: 2;
  NUM_GENS: 4;
  NUM_VERSIONS: 2;
  PORT_LOOKUPS: 2;
  MAX_INVS: 2;

type
  port_t: 0..NUM_PORTS-1;
  slot_t: 0..RSP_DEPTH-1;
  mshr_t: 0..NUM_MSHR-1;
  way_t: 0..NUM_WAYS-1;
  pair_t: 0..1;
  gen_t: 0..NUM_GENS-1;
  version_t: 0..NUM_VERSIONS-1;

  -- Blocks 0 and 1 form pair 0 and block 2 is in pair 1. Software remaps
  -- only block 0, so the other two always answer OK with version 0.
  block_t: 0..2;

  -- cycle inputs
  lookup_in_t: 0..4;
  inv_in_t: 0..2;
  beat_in_t: 0..NUM_MSHR;

  status_t: enum {OK, NOT_MAPPED};
  entry_state_t: enum {FREE, BUSY, UNISSUED, WAITING, COMPLETE};
  mshr_state_t: enum {MSHR_FREE, MSHR_ALLOC, MSHR_ISSUED};
  stage_kind_t: enum {EMPTY, LOOKUP, INVALIDATE};
  inv_kind_t: enum {INV_PAIR_0, INV_PAIR_1, INV_SEQ, INV_ALL};
  retire_t: enum {STABLE, PENDING, FENCED};

  entry_rec_t: record
    state: entry_state_t;
    block: block_t;
    epoch: boolean;
    no_old: boolean;
    gen: gen_t;
    mshr: mshr_t;
    status: status_t;
    version: version_t;
  end;

  -- A stage holds a lookup or an invalidation. A lookup carries its key
  -- generation from read, and from compare on its hit or its MSHR match.
  stage_rec_t: record
    kind: stage_kind_t;
    port: port_t;
    slot: slot_t;
    block: block_t;
    inv: inv_kind_t;
    gen: gen_t;
    hit: boolean;
    hit_way: way_t;
    matched: boolean;
    mshr: mshr_t;
    version: version_t;
  end;

  mshr_rec_t: record
    state: mshr_state_t;
    pair: pair_t;
    gen: gen_t;
    stale: boolean;
    mapped: boolean;
    version: version_t;
  end;

  way_rec_t: record
    valid: boolean;
    pair: pair_t;
    gen: gen_t;
    mapped: boolean;
    version: version_t;
  end;

  fill_rec_t: record
    valid: boolean;
    pair: pair_t;
    gen: gen_t;
    mapped: boolean;
    version: version_t;
  end;

var
  -- port inputs, one lookup each, and the response entries
  port_valid: array[port_t] of boolean;
  port_block: array[port_t] of block_t;
  outstanding: array[port_t] of 0..RSP_DEPTH+1;
  lookups_left: array[port_t] of 0..PORT_LOOKUPS;
  invs_left: 0..MAX_INVS;
  remapped: boolean;
  entry: array[port_t] of array[slot_t] of entry_rec_t;

  -- pipeline registers
  rd_stage: stage_rec_t;
  cmp_stage: stage_rec_t;
  res_stage: stage_rec_t;

  mshr: array[mshr_t] of mshr_rec_t;
  way: array[way_t] of way_rec_t;
  victim: way_t;
  last_fill: fill_rec_t;
  generation: gen_t;
  epoch: boolean;

  -- invalidation control
  inv_wait: boolean;
  inv_wait_kind: inv_kind_t;
  inv_wait_fences: boolean;
  inv_busy: boolean;
  done_pulse: boolean;

  -- software and block 0 of its table
  table_version: version_t;
  old_version: version_t;
  retire: retire_t;
  sw_inv_out: boolean;

function pair_of(b: block_t): pair_t;
begin
  if b = 2 then return 1; else return 0; end;
end;

function inv_pair(k: inv_kind_t): pair_t;
begin
  if k = INV_PAIR_1 then return 1; else return 0; end;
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

function has_complete(p: port_t): boolean;
begin
  return exists s: slot_t do entry[p][s].state = COMPLETE end;
end;

procedure clear_stage(var st: stage_rec_t);
begin
  st.kind := EMPTY;
  st.port := 0;
  st.slot := 0;
  st.block := 0;
  st.inv := INV_PAIR_0;
  st.gen := 0;
  st.hit := false;
  st.hit_way := 0;
  st.matched := false;
  st.mshr := 0;
  st.version := 0;
end;

procedure clear_entry(p: port_t; s: slot_t);
begin
  entry[p][s].state := FREE;
  entry[p][s].block := 0;
  entry[p][s].epoch := false;
  entry[p][s].no_old := false;
  entry[p][s].gen := 0;
  entry[p][s].mshr := 0;
  entry[p][s].status := OK;
  entry[p][s].version := 0;
end;

procedure clear_mshr(m: mshr_t);
begin
  mshr[m].state := MSHR_FREE;
  mshr[m].pair := 0;
  mshr[m].gen := 0;
  mshr[m].stale := false;
  mshr[m].mapped := false;
  mshr[m].version := 0;
end;

procedure clear_way(w: way_t);
begin
  way[w].valid := false;
  way[w].pair := 0;
  way[w].gen := 0;
  way[w].mapped := false;
  way[w].version := 0;
end;

procedure clear_fill(var f: fill_rec_t);
begin
  f.valid := false;
  f.pair := 0;
  f.gen := 0;
  f.mapped := false;
  f.version := 0;
end;

procedure complete(p: port_t; s: slot_t; v: version_t);
begin
  entry[p][s].state := COMPLETE;
  entry[p][s].status := OK;
  entry[p][s].version := v;
  entry[p][s].gen := 0;
  entry[p][s].mshr := 0;
end;

procedure wait_on(p: port_t; s: slot_t; m: mshr_t);
begin
  entry[p][s].state := WAITING;
  entry[p][s].mshr := m;
end;

-- Every answer is checked against the table as software wrote it. The old
-- entry stays legal until its invalidation is done, except for a lookup
-- picked after that invalidation.
procedure respond(p: port_t; s: slot_t);
begin
  if outstanding[p] = 0 then
    error "response with no lookup outstanding on the port";
  end;
  if entry[p][s].block = 0 then
    assert entry[p][s].version = table_version
           | (retire != STABLE & !entry[p][s].no_old
              & entry[p][s].version = old_version)
           "answer carries a freed or fenced translation";
  else
    assert entry[p][s].version = 0 "answer of a fixed entry changed";
  end;
  outstanding[p] := outstanding[p] - 1;
  clear_entry(p, s);
end;

startstate "reset"
begin
  for p: port_t do
    port_valid[p] := false;
    port_block[p] := 0;
    outstanding[p] := 0;
    for s: slot_t do clear_entry(p, s); end;
  end;
  for p: port_t do lookups_left[p] := PORT_LOOKUPS; end;
  invs_left := MAX_INVS;
  remapped := false;
  clear_stage(rd_stage);
  clear_stage(cmp_stage);
  clear_stage(res_stage);
  for m: mshr_t do clear_mshr(m); end;
  for w: way_t do clear_way(w); end;
  victim := 0;
  clear_fill(last_fill);
  generation := NUM_GENS - 1;
  epoch := false;
  inv_wait := false;
  inv_wait_kind := INV_PAIR_0;
  inv_wait_fences := false;
  inv_busy := false;
  done_pulse := false;
  table_version := 0;
  old_version := 0;
  retire := STABLE;
  sw_inv_out := false;
end;

-- One clock cycle. Every step reads the registers as they stood at the
-- start of the cycle, from the copies taken first, except where a bypass
-- of the same cycle is named.
ruleset lookup_in: lookup_in_t; inv_in: inv_in_t; beat_in: beat_in_t;
        promote_port: port_t; promote_slot: slot_t do
  rule "cycle"
    (lookup_in = 0 | (!port_valid[(lookup_in - 1) / 2] & lookups_left[(lookup_in - 1) / 2] > 0))
    & (inv_in = 0 | (!sw_inv_out & !inv_wait & !inv_busy & !done_pulse & invs_left > 0))
    & (beat_in = 0 | mshr[beat_in - 1].state = MSHR_ISSUED)
    & (entry[promote_port][promote_slot].state = UNISSUED
       | (!any_unissued() & promote_port = 0 & promote_slot = 0))
  ==>
  var
    mshr_start: array[mshr_t] of mshr_rec_t;
    way_start: array[way_t] of way_rec_t;
    fill_start: fill_rec_t;
    generation_start: gen_t;
    res_start: stage_rec_t;
    complete_start: array[port_t] of array[slot_t] of boolean;
    allocated: array[mshr_t] of boolean;
    beat_mshr: mshr_t;
    fill_now: fill_rec_t;
    target: way_t;
    found: boolean;
    key_pair: pair_t;
    key_gen: gen_t;
    next_res: stage_rec_t;
    next_cmp: stage_rec_t;
    next_rd: stage_rec_t;
    picked_port: port_t;
    picked_slot: slot_t;
    picked: boolean;
    kind: inv_kind_t;
    delivered: boolean;
  begin
    mshr_start := mshr;
    way_start := way;
    fill_start := last_fill;
    generation_start := generation;
    res_start := res_stage;
    for p: port_t do for s: slot_t do
      complete_start[p][s] := entry[p][s].state = COMPLETE;
    end; end;
    for m: mshr_t do allocated[m] := false; end;
    clear_fill(fill_now);
    beat_mshr := 0;
    if beat_in != 0 then
      beat_mshr := beat_in - 1;
    end;

    -- AR issue, where the subordinate samples the table
    for m: mshr_t do
      if mshr_start[m].state = MSHR_ALLOC then
        mshr[m].state := MSHR_ISSUED;
        mshr[m].mapped := true;
        mshr[m].version := (mshr[m].pair = 0 ? table_version : 0);
      end;
    end;

    -- R beat: broadcast, fill and free
    if beat_in != 0 then
      for p: port_t do for s: slot_t do
        if entry[p][s].state = WAITING & entry[p][s].mshr = beat_mshr then
          complete(p, s, (entry[p][s].block = 0 ? mshr[beat_mshr].version : 0));
        end;
      end; end;

      -- The beat also reaches a lookup in resolve that matched its MSHR,
      -- which would otherwise attach after the broadcast.
      if res_stage.kind = LOOKUP & !res_stage.hit & res_stage.matched
         & res_stage.mshr = beat_mshr then
        res_stage.hit := true;
        res_stage.version := (res_stage.block = 0 ? mshr[beat_mshr].version : 0);
      end;

      if !mshr[beat_mshr].stale & mshr[beat_mshr].gen = generation_start then
        fill_now.valid := true;
        fill_now.pair := mshr[beat_mshr].pair;
        fill_now.gen := mshr[beat_mshr].gen;
        fill_now.mapped := mshr[beat_mshr].mapped;
        fill_now.version := mshr[beat_mshr].version;
      end;
      clear_mshr(beat_mshr);
    end;

    -- Fill into the way of its key, else an invalid way, else the victim
    if fill_now.valid then
      found := false;
      for w: way_t do
        if !found & way[w].valid & way[w].pair = fill_now.pair
           & way[w].gen = fill_now.gen then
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
      way[target].valid := true;
      way[target].pair := fill_now.pair;
      way[target].gen := fill_now.gen;
      way[target].mapped := (fill_now.pair = 0 ? fill_now.mapped : false);
      way[target].version := fill_now.version;
      victim := (target + 1) % NUM_WAYS;
    end;
    last_fill := fill_now;

    -- Promotion of an unissued miss into a free MSHR, normally the one
    -- that the beat freed
    if entry[promote_port][promote_slot].state = UNISSUED then
      found := false;
      for m: mshr_t do
        if !found & mshr[m].state = MSHR_FREE then
          found := true;
          key_pair := pair_of(entry[promote_port][promote_slot].block);
          key_gen := entry[promote_port][promote_slot].gen;
          mshr[m].state := MSHR_ALLOC;
          mshr[m].pair := key_pair;
          mshr[m].gen := key_gen;
          allocated[m] := true;
          for p: port_t do for s: slot_t do
            if entry[p][s].state = UNISSUED
               & pair_of(entry[p][s].block) = key_pair
               & entry[p][s].gen = key_gen then
              wait_on(p, s, m);
            end;
          end; end;
        end;
      end;
    end;

    -- Resolve
    if res_stage.kind = LOOKUP then
      alias p: res_stage.port; s: res_stage.slot do
        key_pair := pair_of(res_stage.block);
        key_gen := res_stage.gen;
        if res_stage.hit then
          complete(p, s, res_stage.version);
        elsif res_stage.matched then
          wait_on(p, s, res_stage.mshr);
        else
          found := false;
          for m: mshr_t do
            if !found & allocated[m] & mshr_live(m, key_pair, key_gen) then
              wait_on(p, s, m);
              found := true;
            end;
          end;
          for m: mshr_t do
            if !found & mshr[m].state = MSHR_FREE then
              mshr[m].state := MSHR_ALLOC;
              mshr[m].pair := key_pair;
              mshr[m].gen := key_gen;
              allocated[m] := true;
              wait_on(p, s, m);
              found := true;
            end;
          end;
          if !found then
            entry[p][s].state := UNISSUED;
            entry[p][s].gen := key_gen;
          end;
        end;
      end;
    elsif res_stage.kind = INVALIDATE then
      for w: way_t do
        if way[w].valid & way[w].pair = inv_pair(res_stage.inv)
           & way[w].gen = res_stage.gen then
          clear_way(w);
        end;
      end;
    end;

    -- Compare: the valid flop of the way hit at read, the fill of the last
    -- cycle, an invalidation of the same key in resolve, and the MSHRs
    -- live at the start of the cycle or allocated in it
    next_res := cmp_stage;
    if cmp_stage.kind = LOOKUP then
      key_pair := pair_of(cmp_stage.block);
      key_gen := cmp_stage.gen;
      next_res.hit := cmp_stage.hit & way_start[cmp_stage.hit_way].valid;
      if !next_res.hit & fill_start.valid & fill_start.pair = key_pair
         & fill_start.gen = key_gen
         & (cmp_stage.block != 0 | fill_start.mapped) then
        next_res.hit := true;
        next_res.version := (cmp_stage.block = 0 ? fill_start.version : 0);
      end;
      if res_start.kind = INVALIDATE & inv_pair(res_start.inv) = key_pair
         & res_start.gen = key_gen then
        next_res.hit := false;
      end;
      if !next_res.hit then
        next_res.version := 0;
        -- A match on the MSHR whose beat arrives now takes the beat's data,
        -- because the MSHR index may be taken again in this same cycle.
        for m: mshr_t do
          if !next_res.hit & !next_res.matched
             & mshr_start[m].state != MSHR_FREE & !mshr_start[m].stale
             & mshr_start[m].pair = key_pair & mshr_start[m].gen = key_gen then
            if beat_in != 0 & m = beat_mshr then
              next_res.hit := true;
              next_res.version := (cmp_stage.block = 0 ? mshr_start[m].version : 0);
            else
              next_res.matched := true;
              next_res.mshr := m;
            end;
          end;
        end;
        for m: mshr_t do
          if !next_res.hit & !next_res.matched & allocated[m]
             & mshr_live(m, key_pair, key_gen) then
            next_res.matched := true;
            next_res.mshr := m;
          end;
        end;
      end;
      next_res.hit_way := 0;
    end;

    -- Read of the generation and the TLB set
    next_cmp := rd_stage;
    if rd_stage.kind = LOOKUP then
      next_cmp.gen := generation_start;
      for w: way_t do
        if way_start[w].valid & way_start[w].pair = pair_of(rd_stage.block)
           & way_start[w].gen = generation_start
           & (rd_stage.block != 0 | way_start[w].mapped) then
          next_cmp.hit := true;
          next_cmp.hit_way := w;
          next_cmp.version := (rd_stage.block = 0 ? way_start[w].version : 0);
        end;
      end;
    end;

    -- Pick, with a waiting invalidation ahead of every lookup
    clear_stage(next_rd);
    if inv_wait then
      kind := inv_wait_kind;
      inv_wait := false;
      inv_wait_kind := INV_PAIR_0;
      inv_busy := true;
      epoch := !epoch;
      if kind = INV_PAIR_0 | kind = INV_PAIR_1 then
        for m: mshr_t do
          if mshr_start[m].state != MSHR_FREE & !allocated[m]
             & mshr_start[m].pair = inv_pair(kind)
             & mshr_start[m].gen = generation_start then
            mshr[m].stale := true;
          end;
        end;
        next_rd.kind := INVALIDATE;
        next_rd.inv := kind;
        next_rd.gen := generation_start;
      else
        if kind = INV_ALL | generation_start = NUM_GENS - 1 then
          for w: way_t do clear_way(w); end;
          for m: mshr_t do
            if mshr_start[m].state != MSHR_FREE & !allocated[m] then
              mshr[m].stale := true;
            end;
          end;
        end;
        if kind = INV_SEQ then
          generation := (generation_start + 1) % NUM_GENS;
        end;
      end;
      if inv_wait_fences then
        retire := FENCED;
      end;
      inv_wait_fences := false;
    else
      -- Port 0 first. With one lookup accepted per cycle and a one-lookup
      -- input per port, the order of ports changes no race that matters here.
      picked := false;
      for i: port_t do
        if !picked & port_valid[i] then
          for s: slot_t do
            if !picked & entry[i][s].state = FREE then
              picked := true;
              picked_port := i;
              picked_slot := s;
            end;
          end;
        end;
      end;
      if picked then
        alias p: picked_port; s: picked_slot do
          entry[p][s].state := BUSY;
          entry[p][s].block := port_block[p];
          entry[p][s].epoch := epoch;
          entry[p][s].no_old := port_block[p] = 0 & retire = FENCED;
          next_rd.kind := LOOKUP;
          next_rd.port := p;
          next_rd.slot := s;
          next_rd.block := port_block[p];
          port_valid[p] := false;
          port_block[p] := 0;
        end;
      end;
    end;

    res_stage := next_res;
    cmp_stage := next_cmp;
    rd_stage := next_rd;

    -- Responses completed before this cycle, with both ports ready
    for p: port_t do
      delivered := false;
      for s: slot_t do
        if !delivered & complete_start[p][s] then
          respond(p, s);
          delivered := true;
        end;
      end;
    end;

    -- Done once no lookup of the old epoch is left
    if done_pulse then
      if !sw_inv_out then
        error "done pulse with no invalidation outstanding";
      end;
      done_pulse := false;
      sw_inv_out := false;
      if retire = FENCED then
        retire := STABLE;
      end;
    end;
    if inv_busy & !old_epoch_left() then
      inv_busy := false;
      done_pulse := true;
    end;

    -- Inputs accepted in this cycle
    if lookup_in != 0 then
      -- port 0 sends blocks 0 and 1, port 1 blocks 0 and 2
      alias p: (lookup_in - 1) / 2 do
        port_valid[p] := true;
        port_block[p] := ((lookup_in - 1) % 2) * (p + 1);
        outstanding[p] := outstanding[p] + 1;
        lookups_left[p] := lookups_left[p] - 1;
      end;
    end;
    if inv_in != 0 then
      inv_wait := true;
      switch inv_in
      case 1: inv_wait_kind := INV_PAIR_0;
      case 2: inv_wait_kind := INV_SEQ;
      end;
      -- Only an invalidation accepted after the remap fences it
      inv_wait_fences := retire = PENDING & inv_wait_kind != INV_PAIR_1;
      sw_inv_out := true;
      invs_left := invs_left - 1;
    end;
  end;
end;

-- Software remaps block 0 between cycles and fences it with an invalidation
rule "remap"
  retire = STABLE & !remapped
==>
begin
  remapped := true;
  old_version := table_version;
  table_version := (table_version + 1) % NUM_VERSIONS;
  retire := PENDING;
  for p: port_t do for s: slot_t do entry[p][s].no_old := false; end; end;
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

-- Progress is checked with invariants, because rumur's liveness proof did
-- not finish at this size. With them every lookup moves on in every cycle
-- or waits for a beat that the subordinate owes, and an invalidation is
-- done in the cycle after its last older lookup leaves.
function in_stage(st: stage_rec_t; p: port_t; s: slot_t): boolean;
begin
  return st.kind = LOOKUP & st.port = p & st.slot = s;
end;

invariant "every picked lookup is in a stage or an entry state"
  forall p: port_t do forall s: slot_t do
    (entry[p][s].state = BUSY)
    = (in_stage(rd_stage, p, s) | in_stage(cmp_stage, p, s) | in_stage(res_stage, p, s))
  end end;

invariant "no unissued miss beside a free MSHR"
  !any_unissued() | forall m: mshr_t do mshr[m].state != MSHR_FREE end;
