-- Bzura-AWC range-lock pipeline, cycle by cycle

const
  NSLOT: 2;
  NMU: 2;
  NLOCK: 2;
  NWIN: 2;

  -- Configuration switches. run.sh edits these lines to build the variants.
  PATCH_AHEAD: true;
  EVENTS_IN_STAGE2: true;
  WAIT_BLOCKS_PREFETCH: true;
  HOST_FULL_ONLY: true;

type
  slot_t: scalarset(NSLOT);
  mu_t: 0..NMU-1;
  lock_t: 0..NLOCK-1;
  win_t: 0..NWIN-1;
  mask_t: array [mu_t] of boolean;
  qlen_t: 0..NSLOT;

  kind_t: enum {K_ALLOC, K_LOCK, K_UNLOCK, K_WIN, K_WUNLOCK};
  src_t: enum {Q_IN, Q_RD, Q_AP};
  class_t: enum {C_HOST, C_PF};
  event_t: enum {V_NONE, V_DONE, V_ABORT, V_SEQ, V_DURABLE, V_FREE_AP, V_FREE_JW};
  pfjob_t: enum {J_IDLE, J_WAIT, J_BUSY, J_HELD, J_DONE};
  rdjob_t: enum {D_IDLE, D_WAIT, D_BUSY, D_HELD};
  apjob_t: enum {A_NONE, A_BUSY, A_HELD};

  req_r: record
    valid: boolean;
    kind: kind_t;
    src: src_t;
    mask: mask_t;
    slot: slot_t;
    cls: class_t;
    lock: lock_t;
    win: win_t;
  end;

  stage2_r: record
    req: req_r;
    ms: array [slot_t] of boolean;
    ml: array [lock_t] of boolean;
    mw: array [win_t] of boolean;
    mwait: boolean;
  end;

  ahead_r: record
    slot_valid: boolean;
    slot: slot_t;
    lock_valid: boolean;
    lock: lock_t;
    win_valid: boolean;
    win: win_t;
    wait: boolean;
  end;

  slot_r: record
    valid: boolean;
    mask: mask_t;
    done: boolean;
    abort: boolean;
    seq: boolean;
    durable: boolean;
    applying: boolean;
    pfdone: boolean;
    dep: array [slot_t] of boolean;
  end;

  lock_r: record
    valid: boolean;
    cls: class_t;
    mask: mask_t;
    slot: slot_t;
  end;

  win_r: record
    valid: boolean;
    mask: mask_t;
    slot: slot_t;
  end;

var
  -- range-lock tables
  slot: array [slot_t] of slot_r;
  lock: array [lock_t] of lock_r;
  win: array [win_t] of win_r;
  wait_valid: boolean;
  wait_mask: mask_t;

  -- pipeline
  s1: req_r;
  s2: stage2_r;
  ahead: ahead_r;
  rr: src_t;
  phase: 0..4;

  -- out-of-pipeline event of the current cycle
  ev: event_t;
  ev_slot: slot_t;

  -- requesters
  in_req: req_r;
  rd_req: req_r;
  ap_req: req_r;
  busy: array [slot_t] of boolean;
  older: array [slot_t] of array [slot_t] of boolean;
  pfjob: array [slot_t] of pfjob_t;
  pflock: array [slot_t] of lock_t;
  rdjob: rdjob_t;
  rdmask: mask_t;
  rdlock: lock_t;
  apjob: array [slot_t] of apjob_t;
  apwin: array [slot_t] of win_t;
  unlock_due: array [win_t] of boolean;

  -- sequence order of sequenced slots, oldest first
  order: array [0..NSLOT-1] of slot_t;
  nseq: qlen_t;
  ndur: qlen_t;

function overlap(a: mask_t; b: mask_t): boolean;
begin
  return exists m: mu_t do a[m] & b[m] endexists;
end;

function ready(s: slot_t): boolean;
begin
  return slot[s].valid & !slot[s].seq & !slot[s].abort & slot[s].done & slot[s].pfdone &
         forall t: slot_t do !slot[s].dep[t] endforall;
end;

function ev_is(k: event_t; s: slot_t): boolean;
begin
  return EVENTS_IN_STAGE2 & ev = k & ev_slot = s;
end;

function ev_frees(s: slot_t): boolean;
begin
  return ev_is(V_FREE_AP, s) | ev_is(V_FREE_JW, s);
end;

function requester_idle(q: src_t): boolean;
begin
  return (q = Q_IN & !in_req.valid) | (q = Q_RD & !rd_req.valid) | (q = Q_AP & !ap_req.valid);
end;

function in_pipe(q: src_t): boolean;
begin
  return (s1.valid & s1.src = q) | (s2.req.valid & s2.req.src = q);
end;

-- Effective match vectors in stage 2: registered in stage 1, plus the entry
-- that the request one ahead wrote at the end of the last cycle.

function em_slot(t: slot_t): boolean;
begin
  return s2.ms[t] | (PATCH_AHEAD & ahead.slot_valid & ahead.slot = t);
end;

function em_lock(l: lock_t): boolean;
begin
  return s2.ml[l] | (PATCH_AHEAD & ahead.lock_valid & ahead.lock = l);
end;

function em_win(w: win_t): boolean;
begin
  return s2.mw[w] | (PATCH_AHEAD & ahead.win_valid & ahead.win = w);
end;

function em_wait(): boolean;
begin
  return s2.mwait | (PATCH_AHEAD & ahead.wait);
end;

function live(t: slot_t): boolean;
begin
  return slot[t].valid & !ev_frees(t);
end;

function window_conflict(m: mask_t): boolean;
begin
  return exists w: win_t do em_win(w) & win[w].valid & overlap(win[w].mask, m) endexists;
end;

function lock_conflict(m: mask_t): boolean;
begin
  return exists l: lock_t do em_lock(l) & lock[l].valid & overlap(lock[l].mask, m) endexists;
end;

function wait_conflict(m: mask_t): boolean;
begin
  return em_wait() & wait_valid & overlap(wait_mask, m);
end;

function durable_conflict(m: mask_t): boolean;
begin
  return exists t: slot_t do
    em_slot(t) & live(t) & overlap(slot[t].mask, m) &
    (slot[t].durable | slot[t].applying | ev_is(V_DURABLE, t))
  endexists;
end;

function free_lock_exists(): boolean;
begin
  return exists l: lock_t do !lock[l].valid endexists;
end;

function free_win_exists(): boolean;
begin
  return exists w: win_t do !win[w].valid endexists;
end;

startstate "reset"
begin
  undefine slot;
  for s: slot_t do
    slot[s].valid := false;
    busy[s] := false;
    pfjob[s] := J_IDLE;
    apjob[s] := A_NONE;
  endfor;
  undefine lock;
  for l: lock_t do
    lock[l].valid := false;
  endfor;
  undefine win;
  for w: win_t do
    win[w].valid := false;
    unlock_due[w] := false;
  endfor;
  wait_valid := false;
  undefine wait_mask;
  undefine s1;
  s1.valid := false;
  undefine s2;
  s2.req.valid := false;
  undefine ahead;
  ahead.slot_valid := false;
  ahead.lock_valid := false;
  ahead.win_valid := false;
  ahead.wait := false;
  rr := Q_IN;
  phase := 0;
  ev := V_NONE;
  undefine ev_slot;
  undefine in_req;
  in_req.valid := false;
  undefine rd_req;
  rd_req.valid := false;
  undefine ap_req;
  ap_req.valid := false;
  undefine older;
  undefine pflock;
  rdjob := D_IDLE;
  undefine rdmask;
  undefine rdlock;
  undefine apwin;
  undefine order;
  nseq := 0;
  ndur := 0;
endstartstate;

-- Requesters raise requests between clock edges

ruleset s: slot_t; m0: boolean; m1: boolean do
  rule "intake requests an allocation"
    phase <= 1 &
    !in_req.valid & !in_pipe(Q_IN) & !busy[s] & (m0 | m1)
  ==>
  begin
    phase := 2;
    in_req.valid := true;
    in_req.kind := K_ALLOC;
    in_req.src := Q_IN;
    in_req.slot := s;
    in_req.mask[0] := m0;
    in_req.mask[1] := m1;
  endrule;
endruleset;

ruleset s: slot_t do
  rule "reader requests a prefetch lock"
    phase <= 2 &
    !rd_req.valid & !in_pipe(Q_RD) & pfjob[s] = J_WAIT & slot[s].valid & !slot[s].abort
  ==>
  begin
    phase := 3;
    rd_req.valid := true;
    rd_req.kind := K_LOCK;
    rd_req.src := Q_RD;
    rd_req.cls := C_PF;
    rd_req.slot := s;
    rd_req.mask := slot[s].mask;
    pfjob[s] := J_BUSY;
  endrule;

  rule "reader unlocks a prefetch lock"
    phase <= 2 &
    !rd_req.valid & !in_pipe(Q_RD) & pfjob[s] = J_HELD
  ==>
  begin
    phase := 3;
    rd_req.valid := true;
    rd_req.kind := K_UNLOCK;
    rd_req.src := Q_RD;
    rd_req.lock := pflock[s];
    pfjob[s] := J_BUSY;
  endrule;
endruleset;

ruleset m0: boolean; m1: boolean do
  rule "reader requests a host read lock"
    phase <= 2 &
    !rd_req.valid & !in_pipe(Q_RD) & (rdjob = D_IDLE | rdjob = D_WAIT) & (m0 | m1) &
    (!HOST_FULL_ONLY | (m0 & m1)) &
    (rdjob = D_IDLE | (rdmask[0] = m0 & rdmask[1] = m1))
  ==>
  begin
    phase := 3;
    rd_req.valid := true;
    rd_req.kind := K_LOCK;
    rd_req.src := Q_RD;
    rd_req.cls := C_HOST;
    rd_req.mask[0] := m0;
    rd_req.mask[1] := m1;
    rdmask := rd_req.mask;
    rdjob := D_BUSY;
  endrule;
endruleset;

rule "reader unlocks the host read lock"
  phase <= 2 &
  !rd_req.valid & !in_pipe(Q_RD) & rdjob = D_HELD
==>
begin
  phase := 3;
  rd_req.valid := true;
  rd_req.kind := K_UNLOCK;
  rd_req.src := Q_RD;
  rd_req.lock := rdlock;
  rdjob := D_BUSY;
endrule;

-- Window requests go in sequence order: the oldest durable slot without a window.
function ap_next(s: slot_t): boolean;
var
  found: boolean;
  pick: boolean;
begin
  found := false;
  pick := false;
  for i: 0..NSLOT-1 do
    if !found & i < ndur then
      if apjob[order[i]] = A_NONE then
        found := true;
        pick := order[i] = s;
      endif;
    endif;
  endfor;
  return pick;
end;

ruleset s: slot_t do
  rule "apply requests a window"
    phase <= 3 &
    !ap_req.valid & !in_pipe(Q_AP) & ap_next(s) &
    !exists t: slot_t do apjob[t] = A_BUSY endexists
  ==>
  begin
    phase := 4;
    ap_req.valid := true;
    ap_req.kind := K_WIN;
    ap_req.src := Q_AP;
    ap_req.slot := s;
    ap_req.mask := slot[s].mask;
    apjob[s] := A_BUSY;
  endrule;
endruleset;

ruleset w: win_t do
  rule "apply unlocks a window"
    phase <= 3 &
    !ap_req.valid & !in_pipe(Q_AP) & unlock_due[w]
  ==>
  begin
    phase := 4;
    ap_req.valid := true;
    ap_req.kind := K_WUNLOCK;
    ap_req.src := Q_AP;
    ap_req.win := w;
    unlock_due[w] := false;
  endrule;
endruleset;

-- Out-of-pipeline events, at most one per cycle, from the state at the start of the cycle

ruleset s: slot_t do
  rule "event: programs done"
    phase <= 0 &
    ev = V_NONE & slot[s].valid & !slot[s].done & !slot[s].abort
  ==>
  begin
    phase := 1;
    ev := V_DONE;
    ev_slot := s;
  endrule;

  rule "event: abort"
    phase <= 0 &
    ev = V_NONE & slot[s].valid & !slot[s].done & !slot[s].abort
  ==>
  begin
    phase := 1;
    ev := V_ABORT;
    ev_slot := s;
  endrule;

  rule "event: sequenced"
    phase <= 0 &
    ev = V_NONE & ready(s)
  ==>
  begin
    phase := 1;
    ev := V_SEQ;
    ev_slot := s;
  endrule;

  rule "event: rollback freed"
    phase <= 0 &
    ev = V_NONE & slot[s].valid & slot[s].abort &
    pfjob[s] != J_BUSY & pfjob[s] != J_HELD
  ==>
  begin
    phase := 1;
    ev := V_FREE_JW;
    ev_slot := s;
  endrule;
endruleset;

rule "event: durable"
  phase <= 0 &
  ev = V_NONE & ndur < nseq
==>
begin
  phase := 1;
  ev := V_DURABLE;
  ev_slot := order[ndur];
endrule;

rule "event: applied and freed"
  phase <= 0 &
  ev = V_NONE & nseq > 0 & apjob[order[0]] = A_HELD
==>
begin
  phase := 1;
  ev := V_FREE_AP;
  ev_slot := order[0];
endrule;

-- Clock edge

procedure respond(r: req_r; grant: boolean; l: lock_t; w: win_t);
begin
  if r.src = Q_RD then
    if r.kind = K_LOCK & r.cls = C_PF then
      if grant then
        pfjob[r.slot] := J_HELD;
        pflock[r.slot] := l;
      else
        pfjob[r.slot] := J_WAIT;
      endif;
    elsif r.kind = K_LOCK then
      if grant then
        rdjob := D_HELD;
        rdlock := l;
      else
        rdjob := D_WAIT;
      endif;
    elsif lock[r.lock].cls = C_PF then
      pfjob[lock[r.lock].slot] := J_DONE;
    else
      rdjob := D_IDLE;
      undefine rdmask;
      undefine rdlock;
    endif;
  elsif r.src = Q_AP then
    if r.kind = K_WIN then
      if grant then
        apjob[r.slot] := A_HELD;
        apwin[r.slot] := w;
      else
        apjob[r.slot] := A_NONE;
      endif;
    endif;
  endif;
end;

rule "clock"
  true
==>
var
  r: req_r;
  grant: boolean;
  l: lock_t;
  w: win_t;
  found: boolean;
  next_ahead: ahead_r;
  row: array [slot_t] of boolean;
  q: src_t;
  taken: boolean;
  alloc: boolean;
  ms: array [slot_t] of boolean;
  ml: array [lock_t] of boolean;
  mw: array [win_t] of boolean;
  mwait: boolean;
begin
  -- stage 1 compare, on the tables as they stand before this edge
  for t: slot_t do
    ms[t] := slot[t].valid;
  endfor;
  for k: lock_t do
    ml[k] := lock[k].valid;
  endfor;
  for k: win_t do
    mw[k] := win[k].valid;
  endfor;
  mwait := wait_valid;
  alloc := false;

  undefine next_ahead;
  next_ahead.slot_valid := false;
  next_ahead.lock_valid := false;
  next_ahead.win_valid := false;
  next_ahead.wait := false;

  -- stage 2 decision and table writes
  if s2.req.valid then
    r := s2.req;
    grant := false;
    undefine l;
    undefine w;
    switch r.kind
    case K_ALLOC:
      for t: slot_t do
        row[t] := t != r.slot & em_slot(t) & live(t) & overlap(slot[t].mask, r.mask) &
                  !slot[t].seq & !ev_is(V_SEQ, t);
      endfor;
      alloc := true;
      next_ahead.slot_valid := true;
      next_ahead.slot := r.slot;

    case K_LOCK:
      if free_lock_exists() & !window_conflict(r.mask) &
         (r.cls = C_PF | !durable_conflict(r.mask)) &
         (!(r.cls = C_HOST | WAIT_BLOCKS_PREFETCH) | !wait_conflict(r.mask)) then
        found := false;
        for k: lock_t do
          if !found & !lock[k].valid then
            l := k;
            found := true;
          endif;
        endfor;
        grant := true;
        if r.cls = C_HOST then
          -- a host read is never granted into a durable or applying range
          for t: slot_t do
            if slot[t].valid & !ev_frees(t) & overlap(slot[t].mask, r.mask) then
              assert !(slot[t].durable | slot[t].applying | ev_is(V_DURABLE, t))
                "host read lock granted into a range being applied";
            endif;
          endfor;
        endif;
        lock[l].valid := true;
        lock[l].cls := r.cls;
        lock[l].mask := r.mask;
        if r.cls = C_PF then
          lock[l].slot := r.slot;
        endif;
        next_ahead.lock_valid := true;
        next_ahead.lock := l;
      endif;

    case K_UNLOCK:
      assert lock[r.lock].valid "unlock of a lock that is not held";
      if lock[r.lock].cls = C_PF then
        slot[lock[r.lock].slot].pfdone := true;
      endif;

    case K_WIN:
      assert slot[r.slot].durable & !slot[r.slot].applying "window request for a slot not durable";
      if free_win_exists() & !window_conflict(r.mask) & !lock_conflict(r.mask) then
        found := false;
        for k: win_t do
          if !found & !win[k].valid then
            w := k;
            found := true;
          endif;
        endfor;
        grant := true;
        win[w].valid := true;
        win[w].mask := r.mask;
        win[w].slot := r.slot;
        slot[r.slot].applying := true;
        wait_valid := false;
        undefine wait_mask;
        next_ahead.win_valid := true;
        next_ahead.win := w;
      else
        wait_valid := true;
        wait_mask := r.mask;
        next_ahead.wait := true;
      endif;

    case K_WUNLOCK:
      assert win[r.win].valid "unlock of a window that is not held";
    endswitch;

    respond(r, grant, l, w);
    if r.kind = K_UNLOCK then
      undefine lock[r.lock];
      lock[r.lock].valid := false;
    elsif r.kind = K_WUNLOCK then
      undefine win[r.win];
      win[r.win].valid := false;
    endif;
  endif;

  -- out-of-pipeline event writes
  if ev != V_NONE then
    alias e: slot[ev_slot] do
      switch ev
      case V_DONE:
        e.done := true;
      case V_ABORT:
        e.abort := true;
        if pfjob[ev_slot] = J_WAIT then
          pfjob[ev_slot] := J_DONE;
        endif;
      case V_SEQ:
        for t: slot_t do
          if e.valid & slot[t].valid & t != ev_slot & older[ev_slot][t] &
             overlap(slot[t].mask, e.mask) & !slot[t].abort then
            assert slot[t].seq "overlapping writes sequenced out of submission order";
          endif;
        endfor;
        e.seq := true;
        order[nseq] := ev_slot;
        nseq := nseq + 1;
        for t: slot_t do
          if slot[t].valid then
            slot[t].dep[ev_slot] := false;
          endif;
        endfor;
      case V_DURABLE:
        e.durable := true;
        ndur := ndur + 1;
      case V_FREE_AP, V_FREE_JW:
        if ev = V_FREE_AP then
          assert order[0] = ev_slot "apply freed out of order";
          if nseq > 1 then
            order[0] := order[1];
          endif;
          undefine order[nseq - 1];
          nseq := nseq - 1;
          ndur := ndur - 1;
          unlock_due[apwin[ev_slot]] := true;
        endif;
        apjob[ev_slot] := A_NONE;
        undefine apwin[ev_slot];
        undefine slot[ev_slot];
        slot[ev_slot].valid := false;
        busy[ev_slot] := false;
        pfjob[ev_slot] := J_IDLE;
        undefine pflock[ev_slot];
        for t: slot_t do
          if slot[t].valid then
            slot[t].dep[ev_slot] := false;
          endif;
          undefine older[t][ev_slot];
        endfor;
        undefine older[ev_slot];
      endswitch;
    endalias;
    ev := V_NONE;
    undefine ev_slot;
  endif;

  -- The new slot entry is written after the event writes, so a column
  -- cleared by this edge's event survives only if stage 2 left it out.
  if alloc then
    slot[r.slot].valid := true;
    slot[r.slot].mask := r.mask;
    slot[r.slot].done := false;
    slot[r.slot].abort := false;
    slot[r.slot].seq := false;
    slot[r.slot].durable := false;
    slot[r.slot].applying := false;
    slot[r.slot].pfdone := false;
    slot[r.slot].dep := row;
    pfjob[r.slot] := J_WAIT;
  endif;

  -- stage 1 moves to stage 2 with its match vectors
  if s1.valid then
    s2.req := s1;
    s2.ms := ms;
    s2.ml := ml;
    s2.mw := mw;
    s2.mwait := mwait;
  else
    undefine s2;
    s2.req.valid := false;
  endif;
  ahead := next_ahead;
  if !ahead.slot_valid then undefine ahead.slot; endif;
  if !ahead.lock_valid then undefine ahead.lock; endif;
  if !ahead.win_valid then undefine ahead.win; endif;

  phase := 0;

  -- round-robin arbiter into stage 1
  undefine s1;
  s1.valid := false;
  taken := false;
  q := rr;
  for i: 0..2 do
    if !taken then
      if (q = Q_IN & in_req.valid) | (q = Q_RD & rd_req.valid) | (q = Q_AP & ap_req.valid) then
        taken := true;
        if q = Q_IN then
          s1 := in_req;
          busy[in_req.slot] := true;
          for t: slot_t do
            older[in_req.slot][t] := busy[t] & t != in_req.slot;
            if t != in_req.slot & busy[t] then
              older[t][in_req.slot] := false;
            endif;
          endfor;
          undefine in_req;
          in_req.valid := false;
        elsif q = Q_RD then
          s1 := rd_req;
          undefine rd_req;
          rd_req.valid := false;
        else
          s1 := ap_req;
          undefine ap_req;
          ap_req.valid := false;
        endif;
      endif;
      if q = Q_IN then q := Q_RD; elsif q = Q_RD then q := Q_AP; else q := Q_IN; endif;
    endif;
  endfor;
  if taken then
    rr := q;
  endif;
endrule;

-- Invariants

invariant "overlapping windows are never held at once"
  forall v: win_t do forall w: win_t do
    v = w | !win[v].valid | !win[w].valid | !overlap(win[v].mask, win[w].mask)
  endforall endforall;

invariant "no read lock overlaps a held window"
  forall l: lock_t do forall w: win_t do
    !lock[l].valid | !win[w].valid | !overlap(lock[l].mask, win[w].mask)
  endforall endforall;

invariant "dependency rows never keep a sequenced or freed slot"
  forall s: slot_t do forall t: slot_t do
    !slot[s].valid | !slot[s].dep[t] | (slot[t].valid & !slot[t].seq)
  endforall endforall;

liveness "every request drains"
  (forall s: slot_t do !slot[s].valid endforall) &
  (forall l: lock_t do !lock[l].valid endforall) &
  (forall w: win_t do !win[w].valid endforall) &
  !s1.valid & !s2.req.valid & !wait_valid;
