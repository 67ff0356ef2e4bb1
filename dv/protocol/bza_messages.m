-- Bzura-AWC message-level protocol

const
  NSLOT: 2;
  NMU: 2;
  NPPA: 5;
  NWIN: 2;
  NLOCK: 2;
  RING: 4;
  SEQM: 8;
  BACKLOG: 2;
  RESERVE: 1;
  RETRY: 1;
  NRET: 1;

  -- Configuration switches. run.sh edits these lines to build the variants.
  POWER_FAIL: true;
  HOST_READS: true;
  GC_REMAPS: true;
  PROGRAM_FAILS: true;
  CHECKPOINTS: true;
  GC_ANY_MU: true;
  GC_ONE_AT_A_TIME: false;
  REPLAY_CHECK: true;
  AXI_ERRORS: true;
  EARLY_UNLOCK: false;
  GC_PIN: true;
  ABORT_WAITS_PREFETCH: true;
  GRANT_IN_ORDER: true;

type
  slot_t: scalarset(NSLOT);
  ppa_t: scalarset(NPPA);
  mu_t: 0..NMU-1;
  pos_t: 0..SEQM-1;
  win_t: scalarset(NWIN);
  ret_t: 0..NRET;
  fail_t: 0..RETRY+1;
  mask_t: array [mu_t] of boolean;

  slot_state_t: enum {S_FREE, S_PENDING, S_ABORTING, S_SEQUENCED, S_DURABLE,
                      S_APPLYING, S_ROLLBACK, S_SUMMARY};
  entry_state_t: enum {E_IDLE, E_NEED, E_PROG, E_DONE, E_VOID};
  prefetch_t: enum {P_WAIT, P_LOCKED, P_DONE};
  old_state_t: enum {O_NONE, O_READ, O_STORED};
  win_stage_t: enum {W_WRITE, W_RSP};
  rec_type_t: enum {R_COMMIT, R_GC, R_RELEASE, R_SUMMARY};
  host_state_t: enum {H_IDLE, H_WAIT, H_LOCKED};

  slot_r: record
    st: slot_state_t;
    mask: mask_t;
    ent: array [mu_t] of entry_state_t;
    new: array [mu_t] of ppa_t;
    fails: fail_t;
    pf: prefetch_t;
    ost: array [mu_t] of old_state_t;
    old: array [mu_t] of ppa_t;
    stale: mask_t;
    wr: mask_t;
    res: array [mu_t] of ppa_t;
    dep: array [slot_t] of boolean;
    older: array [slot_t] of boolean;
    posted: boolean;
  end;

  win_r: record
    busy: boolean;
    pos: pos_t;
    stage: win_stage_t;
  end;

  rec_r: record
    ty: rec_type_t;
    slot: slot_t;
    mask: mask_t;
    new: array [mu_t] of ppa_t;
    mu: mu_t;
    src: ppa_t;
    dst: ppa_t;
    land: boolean;
    moved: boolean;
    wrote: boolean;
    rel: array [ppa_t] of boolean;
    abort: boolean;
  end;

  host_r: record
    st: host_state_t;
    mask: mask_t;
    snap: array [mu_t] of ppa_t;
    got: mask_t;
  end;

  gc_r: record
    moved: boolean;
    valid: boolean;
    mu: mu_t;
    src: ppa_t;
    dst: ppa_t;
  end;

var
  slot: array [slot_t] of slot_r;
  win: array [win_t] of win_r;
  ring: array [0..RING-1] of rec_r;
  head: pos_t;
  applied: pos_t;
  issued: pos_t;
  durable: pos_t;
  tail: pos_t;
  sumpos: pos_t;
  apwait: boolean;
  host: host_r;
  gcq: gc_r;
  retq: array [0..NRET-1] of ppa_t;
  retn: ret_t;
  l2p: array [mu_t] of ppa_t;
  ref: array [mu_t] of ppa_t;
  ckpt: array [mu_t] of ppa_t;
  content: array [ppa_t] of ppa_t;
  free: array [ppa_t] of boolean;
  relpend: array [ppa_t] of boolean;
  pfown: array [ppa_t] of boolean;
  pf: boolean;

-- Ring pointers

function nxt(p: pos_t): pos_t;
begin
  return (p + 1) % SEQM;
end;

function dist(a: pos_t; b: pos_t): pos_t;
begin
  return (b + SEQM - a) % SEQM;
end;

function inside(x: pos_t; a: pos_t; b: pos_t): boolean;
begin
  return dist(a, x) < dist(a, b);
end;

function ri(p: pos_t): 0..RING-1;
begin
  return p % RING;
end;

-- Range helpers

function overlap(a: mask_t; b: mask_t): boolean;
begin
  return exists m: mu_t do a[m] & b[m] endexists;
end;

function live(s: slot_t): boolean;
begin
  return slot[s].st != S_FREE;
end;

function rec_has(p: pos_t; m: mu_t): boolean;
begin
  return (ring[ri(p)].ty = R_COMMIT & ring[ri(p)].mask[m]) |
         (ring[ri(p)].ty = R_GC & ring[ri(p)].mu = m);
end;

function holds_lock(s: slot_t): boolean;
begin
  return live(s) & slot[s].pf = P_LOCKED &
         (!EARLY_UNLOCK |
          exists m: mu_t do slot[s].mask[m] & slot[s].ost[m] = O_NONE endexists);
end;

function locks_held(): 0..NSLOT+1;
var
  n: 0..NSLOT+1;
begin
  n := 0;
  for s: slot_t do
    if holds_lock(s) then
      n := n + 1;
    endif;
  endfor;
  if host.st = H_LOCKED then
    n := n + 1;
  endif;
  return n;
end;

function lock_on(k: mu_t): boolean;
begin
  return (exists s: slot_t do holds_lock(s) & slot[s].mask[k] endexists) |
         (host.st = H_LOCKED & host.mask[k]);
end;

function window_on(k: mu_t): boolean;
begin
  return exists w: win_t do win[w].busy & rec_has(win[w].pos, k) endexists;
end;

function lock_overlaps(m: mask_t): boolean;
begin
  return exists k: mu_t do m[k] & lock_on(k) endexists;
end;

function window_overlaps(m: mask_t): boolean;
begin
  return exists k: mu_t do m[k] & window_on(k) endexists;
end;

function rec_overlaps_lock(p: pos_t): boolean;
begin
  return exists k: mu_t do rec_has(p, k) & lock_on(k) endexists;
end;

function rec_overlaps_window(p: pos_t): boolean;
begin
  return exists k: mu_t do rec_has(p, k) & window_on(k) endexists;
end;

function rec_overlaps_mask(p: pos_t; m: mask_t): boolean;
begin
  return exists k: mu_t do rec_has(p, k) & m[k] endexists;
end;

function window_free(): boolean;
begin
  return exists w: win_t do !win[w].busy endexists;
end;

function durable_overlaps(m: mask_t): boolean;
begin
  return exists s: slot_t do
    (slot[s].st = S_DURABLE | slot[s].st = S_APPLYING) & overlap(slot[s].mask, m)
  endexists;
end;

function waiting_apply_overlaps(m: mask_t): boolean;
begin
  return apwait & issued != durable & rec_overlaps_mask(issued, m);
end;

function programs_done(s: slot_t): boolean;
begin
  return forall m: mu_t do slot[s].ent[m] != E_PROG endforall;
end;

function slot_ready(s: slot_t): boolean;
begin
  return slot[s].st = S_PENDING & slot[s].pf = P_DONE &
         (forall m: mu_t do !slot[s].mask[m] | slot[s].ent[m] = E_DONE endforall) &
         (forall t: slot_t do !slot[s].dep[t] endforall);
end;

function abort_ready(s: slot_t): boolean;
begin
  return slot[s].st = S_ABORTING & programs_done(s) &
         (!ABORT_WAITS_PREFETCH | slot[s].pf != P_LOCKED);
end;

function release_due(): boolean;
begin
  return retn > 0 | exists s: slot_t do abort_ready(s) endexists;
end;

function can_start(): boolean;
begin
  return !pf & dist(applied, tail) < BACKLOG &
         dist(head, tail) + 1 + RESERVE <= RING;
end;

function gc_pinned(p: ppa_t): boolean;
begin
  return GC_PIN &
         ((gcq.valid & gcq.src = p) |
          exists q: pos_t do
            inside(q, applied, tail) & ring[ri(q)].ty = R_GC & ring[ri(q)].src = p
          endexists);
end;

function lowest_grant(p: ppa_t): boolean;
begin
  return free[p] & !gc_pinned(p);
end;

function win_earlier(v: win_t; w: win_t): boolean;
begin
  return win[v].busy & v != w & inside(win[v].pos, applied, win[w].pos);
end;

-- Ownership count of every PPA over every place that can hold it. The count
-- is taken in one pass because the invariant runs on every new state.

function owned_once(): boolean;
var
  n: array [ppa_t] of 0..63;
  q: pos_t;
begin
  for p: ppa_t do
    n[p] := 0;
    if free[p] then n[p] := n[p] + 1; endif;
    if relpend[p] then n[p] := n[p] + 1; endif;
    if pfown[p] then n[p] := n[p] + 1; endif;
  endfor;
  for m: mu_t do
    n[l2p[m]] := n[l2p[m]] + 1;
  endfor;

  -- new PPAs of slots and old PPAs held by applies
  for s: slot_t do
    for m: mu_t do
      if !isundefined(slot[s].new[m]) then
        if slot[s].st = S_PENDING | slot[s].st = S_ABORTING |
           slot[s].st = S_SEQUENCED | slot[s].st = S_DURABLE |
           (slot[s].st = S_APPLYING & !slot[s].wr[m]) then
          n[slot[s].new[m]] := n[slot[s].new[m]] + 1;
        endif;
      endif;
      if slot[s].st = S_APPLYING & slot[s].wr[m] & !isundefined(slot[s].res[m]) then
        n[slot[s].res[m]] := n[slot[s].res[m]] + 1;
      endif;
    endfor;
  endfor;

  -- retire queue and GC request
  for i: 0..NRET-1 do
    if i < retn then
      n[retq[i]] := n[retq[i]] + 1;
    endif;
  endfor;
  if gcq.valid then
    n[gcq.dst] := n[gcq.dst] + 1;
  endif;

  -- records not yet applied
  q := applied;
  while q != tail do
    alias r: ring[ri(q)] do
      if r.ty = R_GC then
        if r.wrote then
          n[r.src] := n[r.src] + 1;
        else
          n[r.dst] := n[r.dst] + 1;
        endif;
      elsif r.ty = R_RELEASE | r.ty = R_SUMMARY then
        for p: ppa_t do
          if r.rel[p] then n[p] := n[p] + 1; endif;
        endfor;
      endif;
    endalias;
    q := nxt(q);
  endwhile;
  return forall p: ppa_t do n[p] = 1 endforall;
end;

-- Actions shared by several rules

procedure release(p: ppa_t; q: pos_t);
var
  k: pos_t;
begin
  -- note a GC request whose source has been released since it was made
  if gcq.valid then
    if gcq.src = p then gcq.moved := true; endif;
  endif;
  k := applied;
  while k != tail do
    if ring[ri(k)].ty = R_GC then
      if ring[ri(k)].src = p then ring[ri(k)].moved := true; endif;
    endif;
    k := nxt(k);
  endwhile;
  if pf then
    pfown[p] := true;
  else
    relpend[p] := true;
  endif;
end;

procedure clear_column(s: slot_t);
begin
  for t: slot_t do
    if live(t) & t != s then
      slot[t].dep[s] := false;
    endif;
  endfor;
end;

procedure post_completion(s: slot_t; ok: boolean);
begin
  -- A PROGRAM_FAIL completion changes no mapping and may pass an older write.
  if !pf & ok then
    for t: slot_t do
      if slot[s].older[t] & live(t) & overlap(slot[s].mask, slot[t].mask) then
        assert slot[t].posted "completion overtakes an older overlapping write";
      endif;
    endfor;
  endif;
  slot[s].posted := true;
end;

procedure free_slot(s: slot_t);
begin
  assert slot[s].pf != P_LOCKED "slot freed while its prefetch is in flight";
  clear_column(s);
  for t: slot_t do
    if live(t) & t != s then
      slot[t].older[s] := false;
    endif;
  endfor;
  undefine slot[s];
  slot[s].st := S_FREE;
end;

procedure start_record(t: rec_type_t);
begin
  undefine ring[ri(tail)];
  ring[ri(tail)].ty := t;
  ring[ri(tail)].abort := false;
  ring[ri(tail)].wrote := false;
  for p: ppa_t do
    ring[ri(tail)].rel[p] := false;
  endfor;
end;

procedure replay_record(var table: array [mu_t] of ppa_t; q: pos_t);
begin
  alias r: ring[ri(q)] do
    if r.ty = R_COMMIT then
      for m: mu_t do
        if r.mask[m] then table[m] := r.new[m]; endif;
      endfor;
    elsif r.ty = R_GC then
      assert (table[r.mu] = r.src) = r.land "checkpoint copy takes a different GC decision";
      if table[r.mu] = r.src then table[r.mu] := r.dst; endif;
    endif;
  endalias;
end;

-- The replayed table is checked before a restart, so the model restarts from
-- the one canonical state, two PPAs mapped and the others free.
procedure restart();
var
  table: array [mu_t] of ppa_t;
begin
  undefine table;
  for p: ppa_t do
    if isundefined(table[0]) then
      table[0] := p;
    elsif isundefined(table[1]) then
      table[1] := p;
    endif;
  endfor;
  undefine slot;
  for s: slot_t do
    slot[s].st := S_FREE;
  endfor;
  undefine win;
  for w: win_t do
    win[w].busy := false;
  endfor;
  undefine ring;
  head := 0;
  applied := 0;
  issued := 0;
  durable := 0;
  tail := 0;
  undefine sumpos;
  apwait := false;
  undefine host;
  host.st := H_IDLE;
  undefine gcq;
  gcq.valid := false;
  undefine retq;
  retn := 0;
  l2p := table;
  ref := table;
  undefine ckpt;
  if REPLAY_CHECK then
    ckpt := table;
  endif;
  for p: ppa_t do
    free[p] := !exists m: mu_t do table[m] = p endexists;
    if free[p] then
      undefine content[p];
    else
      content[p] := p;
    endif;
    relpend[p] := false;
    pfown[p] := false;
  endfor;
  pf := false;
end;

startstate "reset"
begin
  restart();
endstartstate;

procedure replay(var table: array [mu_t] of ppa_t; var freed: array [ppa_t] of 0..3);
var
  q: pos_t;
begin
  table := ckpt;
  for p: ppa_t do
    freed[p] := 0;
  endfor;
  q := head;
  while q != durable do
    alias r: ring[ri(q)] do
      if r.ty = R_COMMIT then
        for m: mu_t do
          if r.mask[m] then
            freed[table[m]] := freed[table[m]] + 1;
            table[m] := r.new[m];
          endif;
        endfor;
      elsif r.ty = R_GC then
        if table[r.mu] = r.src then
          freed[r.src] := freed[r.src] + 1;
          table[r.mu] := r.dst;
        else
          freed[r.dst] := freed[r.dst] + 1;
        endif;
      else
        for p: ppa_t do
          if r.rel[p] then freed[p] := freed[p] + 1; endif;
        endfor;
      endif;
    endalias;
    q := nxt(q);
  endwhile;
end;

procedure fatal_reset();
var
  table: array [mu_t] of ppa_t;
  freed: array [ppa_t] of 0..3;
begin
  replay(table, freed);
  assert table = ref "replay of the durable records differs from the reference";
  restart();
end;

-- Positions only matter relative to the head, so the model keeps the head at 0
-- and shifts the ring and every pointer when the head moves.
procedure renumber(k: pos_t);
var
  copy: array [0..RING-1] of rec_r;
begin
  copy := ring;
  for i: 0..RING-1 do
    ring[i] := copy[(i + k) % RING];
  endfor;
  head := dist(k, head);
  applied := dist(k, applied);
  issued := dist(k, issued);
  durable := dist(k, durable);
  tail := dist(k, tail);
  for w: win_t do
    if win[w].busy then
      win[w].pos := dist(k, win[w].pos);
    endif;
  endfor;
end;

-- Host writes and program issue

ruleset s: slot_t; m0: boolean; m1: boolean do
  rule "intake write"
    !pf & slot[s].st = S_FREE & (m0 | m1)
  ==>
  begin
    undefine slot[s];
    slot[s].st := S_PENDING;
    slot[s].mask[0] := m0;
    slot[s].mask[1] := m1;
    for m: mu_t do
      if slot[s].mask[m] then
        slot[s].ent[m] := E_NEED;
      else
        slot[s].ent[m] := E_IDLE;
      endif;
      slot[s].ost[m] := O_NONE;
      slot[s].stale[m] := false;
      slot[s].wr[m] := false;
    endfor;
    slot[s].fails := 0;
    slot[s].pf := P_WAIT;
    slot[s].posted := false;
    for t: slot_t do
      if t != s & live(t) then
        assert !slot[t].dep[s] "dependency column of a free slot left set";
        slot[t].older[s] := false;
      endif;
      slot[s].dep[t] := t != s & (slot[t].st = S_PENDING | slot[t].st = S_ABORTING |
                                  slot[t].st = S_ROLLBACK) &
                        overlap(slot[t].mask, slot[s].mask);
      slot[s].older[t] := t != s & live(t);
    endfor;
  endrule;
endruleset;

ruleset s: slot_t; p: ppa_t do
  rule "program issue"
    !pf & slot[s].st = S_PENDING & lowest_grant(p) &
    (exists m: mu_t do slot[s].ent[m] = E_NEED endexists) &
    -- the tracker serves its jobs in allocation order
    (!GRANT_IN_ORDER |
     forall t: slot_t do
       !slot[s].older[t] | slot[t].st != S_PENDING |
       forall k: mu_t do slot[t].ent[k] != E_NEED endforall
     endforall)
  ==>
  var
    done: boolean;
  begin
    done := false;
    for m: mu_t do
      if !done & slot[s].ent[m] = E_NEED then
        free[p] := false;
        content[p] := p;
        slot[s].new[m] := p;
        slot[s].ent[m] := E_PROG;
        done := true;
      endif;
    endfor;
  endrule;
endruleset;

ruleset s: slot_t; m: mu_t; pass: boolean do
  rule "program completion"
    live(s) & slot[s].ent[m] = E_PROG & (pass | pf | (PROGRAM_FAILS & retn < NRET))
  ==>
  begin
    assert slot[s].st = S_PENDING | slot[s].st = S_ABORTING | slot[s].st = S_SUMMARY
      "program completion for a slot that expects none";
    if pf | pass then
      -- after the freeze a completion is taken and dropped
      slot[s].ent[m] := E_DONE;
    else
      retq[retn] := slot[s].new[m];
      retn := retn + 1;
      undefine slot[s].new[m];
      if slot[s].st = S_ABORTING then
        slot[s].ent[m] := E_VOID;
      else
        slot[s].fails := slot[s].fails + 1;
        if slot[s].fails > RETRY then
          slot[s].st := S_ABORTING;
          slot[s].ent[m] := E_VOID;
          for k: mu_t do
            if slot[s].ent[k] = E_NEED then
              slot[s].ent[k] := E_VOID;
            endif;
          endfor;
        else
          slot[s].ent[m] := E_NEED;
        endif;
      endif;
    endif;
  endrule;
endruleset;

-- Prefetch of the old entries

-- The read lock is granted and the burst returns in one step. No overlapping
-- apply can start while the lock is held, so nothing is lost by joining them.
ruleset s: slot_t do
  rule "prefetch lock and data"
    !pf & slot[s].st = S_PENDING & slot[s].pf = P_WAIT &
    locks_held() < NLOCK & !window_overlaps(slot[s].mask)
  ==>
  begin
    slot[s].pf := P_LOCKED;
    for m: mu_t do
      if slot[s].mask[m] then
        slot[s].old[m] := l2p[m];
        slot[s].ost[m] := O_READ;
      endif;
    endfor;
  endrule;

  rule "prefetch store"
    live(s) & slot[s].pf = P_LOCKED &
    exists m: mu_t do slot[s].ost[m] = O_READ endexists
  ==>
  begin
    for m: mu_t do
      if slot[s].mask[m] then
        slot[s].ost[m] := O_STORED;
      endif;
    endfor;
    slot[s].pf := P_DONE;
  endrule;
endruleset;

-- Commit sequencer

rule "sequence retire release"
  can_start() & retn > 0
==>
begin
  start_record(R_RELEASE);
  for i: 0..NRET-1 do
    if i < retn then
      ring[ri(tail)].rel[retq[i]] := true;
    endif;
  endfor;
  undefine retq;
  retn := 0;
  tail := nxt(tail);
endrule;

ruleset s: slot_t do
  rule "sequence abort release"
    can_start() & abort_ready(s)
  ==>
  begin
    start_record(R_RELEASE);
    ring[ri(tail)].abort := true;
    ring[ri(tail)].slot := s;
    for m: mu_t do
      if !isundefined(slot[s].new[m]) then
        ring[ri(tail)].rel[slot[s].new[m]] := true;
      endif;
    endfor;
    slot[s].st := S_ROLLBACK;
    tail := nxt(tail);
  endrule;

  rule "sequence commit"
    can_start() & !release_due() & slot_ready(s)
  ==>
  begin
    start_record(R_COMMIT);
    ring[ri(tail)].slot := s;
    ring[ri(tail)].mask := slot[s].mask;
    for m: mu_t do
      if slot[s].mask[m] then
        ring[ri(tail)].new[m] := slot[s].new[m];
      endif;
    endfor;
    slot[s].st := S_SEQUENCED;
    clear_column(s);
    tail := nxt(tail);
  endrule;
endruleset;

rule "sequence gc"
  can_start() & !release_due() & gcq.valid
==>
begin
  start_record(R_GC);
  ring[ri(tail)].mu := gcq.mu;
  ring[ri(tail)].src := gcq.src;
  ring[ri(tail)].dst := gcq.dst;
  ring[ri(tail)].moved := gcq.moved;
  undefine gcq;
  gcq.valid := false;
  tail := nxt(tail);
endrule;

-- Journal write responses, in order on one AXI ID

ruleset ok: boolean do
  rule "journal write response"
    durable != tail & (ok | AXI_ERRORS)
  ==>
  begin
    if !ok then
      -- A write error is fatal. The block waits for reset, so restart from replay here.
      fatal_reset();
    else
      alias r: ring[ri(durable)] do
        if r.ty = R_COMMIT then
          assert slot[r.slot].st = S_SEQUENCED "durable response for a slot not sequenced";
          slot[r.slot].st := S_DURABLE;
          post_completion(r.slot, true);
          for m: mu_t do
            if r.mask[m] then ref[m] := r.new[m]; endif;
          endfor;
        elsif r.ty = R_GC then
          r.land := ref[r.mu] = r.src;
          if r.land then ref[r.mu] := r.dst; endif;
        elsif r.ty = R_RELEASE & r.abort then
          assert slot[r.slot].st = S_ROLLBACK "rollback record durable for a slot not rolling back";
          post_completion(r.slot, false);
          free_slot(r.slot);
        endif;
        if r.ty = R_RELEASE then
          undefine r.slot;
          undefine r.abort;
        endif;
      endalias;
      durable := nxt(durable);
    endif;
  endrule;
endruleset;

-- Apply engine

function window_grantable(): boolean;
begin
  return window_free() & !rec_overlaps_window(issued) & !rec_overlaps_lock(issued);
end;

-- The waiting flag only holds back host reads, so it is set only when they run.
rule "apply window request"
  issued != durable & ring[ri(issued)].ty != R_SUMMARY &
  (ring[ri(issued)].ty = R_RELEASE | window_grantable() | (HOST_READS & !apwait))
==>
var
  w: win_t;
  found: boolean;
begin
  if ring[ri(issued)].ty = R_RELEASE then
    issued := nxt(issued);
  elsif window_grantable() then
    found := false;
    for v: win_t do
      if !found & !win[v].busy then
        w := v;
        found := true;
      endif;
    endfor;
    win[w].busy := true;
    win[w].pos := issued;
    win[w].stage := W_WRITE;
    if ring[ri(issued)].ty = R_COMMIT then
      assert slot[ring[ri(issued)].slot].st = S_DURABLE "window request for a slot not durable";
      slot[ring[ri(issued)].slot].st := S_APPLYING;
    endif;
    if !pf then
      for t: slot_t do
        if live(t) & slot[t].pf = P_DONE &
           !(ring[ri(issued)].ty = R_COMMIT & ring[ri(issued)].slot = t) then
          for k: mu_t do
            if rec_has(issued, k) & slot[t].mask[k] then
              slot[t].stale[k] := true;
            endif;
          endfor;
        endif;
      endfor;
    endif;
    apwait := false;
    issued := nxt(issued);
  else
    apwait := true;
  endif;
endrule;

-- The L2P reads of an apply (stale re-read, GC check) and its write burst are
-- one step. Overlapping applies are exclusive, so nothing can come between them.
ruleset w: win_t do
  rule "L2P write"
    win[w].busy & win[w].stage = W_WRITE &
    !exists v: win_t do win_earlier(v, w) & win[v].stage = W_WRITE endexists
  ==>
  var
    x: ppa_t;
  begin
    alias r: ring[ri(win[w].pos)] do
      if r.ty = R_COMMIT then
        alias s: slot[r.slot] do
          for m: mu_t do
            if s.mask[m] then
              x := l2p[m];
              if pf then
                pfown[x] := true;
              else
                if s.stale[m] then
                  -- forwarding history or re-read, both give the table entry
                  s.res[m] := x;
                else
                  assert s.ost[m] = O_STORED "apply uses an old entry that is not stored";
                  assert s.old[m] = x "released old PPA differs from the overwritten entry";
                  s.res[m] := s.old[m];
                endif;
              endif;
              l2p[m] := s.new[m];
              s.wr[m] := true;
            endif;
          endfor;
        endalias;
      else
        x := l2p[r.mu];
        assert (x = r.src) = r.land "GC decision differs from the reference";
        if x = r.src then
          assert !r.moved "GC lands over a source PPA that was released and granted again";
          l2p[r.mu] := r.dst;
          r.wrote := true;
        endif;
      endif;
    endalias;
    win[w].stage := W_RSP;
  endrule;
endruleset;

rule "L2P write response and apply complete"
  applied != issued &
  (ring[ri(applied)].ty = R_RELEASE |
   exists w: win_t do win[w].busy & win[w].pos = applied & win[w].stage = W_RSP endexists)
==>
begin
  alias r: ring[ri(applied)] do
    if r.ty = R_COMMIT then
      for m: mu_t do
        if r.mask[m] & !isundefined(slot[r.slot].res[m]) then
          release(slot[r.slot].res[m], applied);
        endif;
      endfor;
      free_slot(r.slot);
    elsif r.ty = R_GC then
      if r.wrote then
        release(r.src, applied);
      else
        release(r.dst, applied);
      endif;
    else
      for p: ppa_t do
        if r.rel[p] then release(p, applied); endif;
      endfor;
    endif;
    undefine r.slot;
    undefine r.moved;
    undefine r.wrote;
  endalias;
  for w: win_t do
    if win[w].busy & win[w].pos = applied then
      undefine win[w];
      win[w].busy := false;
    endif;
  endfor;
  applied := nxt(applied);
endrule;

-- Host reads

rule "host read request"
  HOST_READS & !pf & host.st = H_IDLE
==>
begin
  undefine host;
  host.st := H_WAIT;
  for m: mu_t do
    host.mask[m] := true;
    host.got[m] := false;
  endfor;
endrule;

rule "host read lock"
  !pf & host.st = H_WAIT & locks_held() < NLOCK &
  !window_overlaps(host.mask) & !durable_overlaps(host.mask) &
  !waiting_apply_overlaps(host.mask)
==>
begin
  host.st := H_LOCKED;
  for m: mu_t do
    if host.mask[m] then
      host.snap[m] := content[ref[m]];
    endif;
  endfor;
endrule;

rule "host read data"
  host.st = H_LOCKED
==>
begin
  for m: mu_t do
    if host.mask[m] then
      assert content[l2p[m]] = host.snap[m] "read sees part of a command";
    endif;
  endfor;
  undefine host;
  host.st := H_IDLE;
endrule;

-- GC remaps

ruleset m: mu_t; d: ppa_t do
  rule "gc request"
    GC_REMAPS & !pf & !gcq.valid & lowest_grant(d) & (GC_ANY_MU | m = 0) &
    (!GC_ONE_AT_A_TIME |
     !exists q: pos_t do inside(q, applied, tail) & ring[ri(q)].ty = R_GC endexists)
  ==>
  begin
    free[d] := false;
    content[d] := content[l2p[m]];
    gcq.moved := false;
    gcq.valid := true;
    gcq.mu := m;
    gcq.src := l2p[m];
    gcq.dst := d;
  endrule;
endruleset;

-- Firmware checkpoint at the applied pointer

-- Firmware moves the head only when the ring or the PPA pool runs dry.
rule "checkpoint"
  CHECKPOINTS & !pf & head != applied &
  (dist(head, tail) + 1 + RESERVE > RING | !exists p: ppa_t do free[p] endexists)
==>
begin
  while head != applied do
    if REPLAY_CHECK then
      replay_record(ckpt, head);
    endif;
    undefine ring[ri(head)];
    head := nxt(head);
  endwhile;
  renumber(head);
  -- every pending release names a record before the applied pointer
  for p: ppa_t do
    if relpend[p] then
      relpend[p] := false;
      free[p] := true;
      undefine content[p];
    endif;
  endfor;
endrule;

-- Power failure, quiesce and replay

rule "power fail"
  POWER_FAIL & !pf
==>
begin
  pf := true;
  assert dist(head, tail) + 1 <= RING "summary does not fit in the ring";
  start_record(R_SUMMARY);
  for s: slot_t do
    if slot[s].st = S_PENDING | slot[s].st = S_ABORTING then
      for m: mu_t do
        if !isundefined(slot[s].new[m]) then
          ring[ri(tail)].rel[slot[s].new[m]] := true;
        endif;
      endfor;
      slot[s].st := S_SUMMARY;
    endif;
  endfor;
  for i: 0..NRET-1 do
    if i < retn then
      ring[ri(tail)].rel[retq[i]] := true;
    endif;
  endfor;
  undefine retq;
  retn := 0;
  if gcq.valid then
    ring[ri(tail)].rel[gcq.dst] := true;
    undefine gcq;
    gcq.valid := false;
  endif;
  if host.st = H_WAIT then
    undefine host;
    host.st := H_IDLE;
  endif;
  sumpos := tail;
  tail := nxt(tail);
endrule;

rule "quiesce done and replay"
  pf & durable = tail & applied = sumpos &
  (forall w: win_t do !win[w].busy endforall)
==>
var
  table: array [mu_t] of ppa_t;
  freed: array [ppa_t] of 0..3;
  mapped: 0..3;
  held: 0..7;
begin
  assert l2p = ref "L2P table differs from the durable records applied in order";
  replay(table, freed);
  assert table = ref "replay gives a different L2P table";
  for p: ppa_t do
    mapped := 0;
    for m: mu_t do
      if table[m] = p then mapped := mapped + 1; endif;
    endfor;
    held := 0;
    if free[p] then held := held + 1; endif;
    assert freed[p] <= 1 "replay releases a PPA twice";
    assert !(relpend[p] | pfown[p]) | freed[p] = 1 "a released PPA is missing from the journal";
    assert mapped + freed[p] + held = 1 "PPA lost or held twice after replay";
  endfor;
  restart();
endrule;

-- Invariants

invariant "every PPA in exactly one place"
  owned_once();

invariant "overlapping applies never run at once"
  forall v: win_t do forall w: win_t do
    v = w | !win[v].busy | !win[w].busy |
    !exists k: mu_t do rec_has(win[v].pos, k) & rec_has(win[w].pos, k) endexists
  endforall endforall;

invariant "no read lock overlaps an apply"
  forall w: win_t do
    !win[w].busy | !rec_overlaps_lock(win[w].pos)
  endforall;

invariant "ring pointers in order"
  dist(head, applied) <= dist(head, issued) &
  dist(head, issued) <= dist(head, durable) &
  dist(head, durable) <= dist(head, tail) &
  dist(head, tail) <= RING;

invariant "apply backlog bounded"
  dist(applied, tail) <= BACKLOG + 1;

invariant "dependency rows name only unsequenced slots"
  forall s: slot_t do forall t: slot_t do
    !live(s) | !slot[s].dep[t] |
    (slot[t].st = S_PENDING | slot[t].st = S_ABORTING | slot[t].st = S_ROLLBACK |
     slot[t].st = S_SUMMARY)
  endforall endforall;

-- Idle means no power failure taken, so with power failures enabled the block
-- drains through quiesce and replay.
liveness "the block can always drain"
  (!pf & (forall s: slot_t do slot[s].st = S_FREE endforall) & applied = tail &
   retn = 0 & !gcq.valid & host.st = H_IDLE);
