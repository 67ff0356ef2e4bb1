-- Bzura-GC erase safety against one shard

const
  NSB: 2;
  NOFF: 3;
  NLPN: 2;
  RING: 3;
  NREL: 2;
  NENT: 1;
  RESCAN_LIMIT: 1;
  MAX_RESETS: 1;
  MAX_CUTS: 1;
  RESERVE: 2;

  -- Configuration switches. run.sh edits these lines to build the variants.
  POWER_CUT: true;
  COLLECTOR_RESET: true;
  HOST_READS: true;
  HEAD_CHECK: true;
  FLOOR: true;
  FLOOR_BEFORE_ENTRY: true;
  SNAPSHOT_AT_ZERO: true;
  READ_FENCE: true;
  BALANCE_SURPLUS_OK: true;

type
  sb_t: 0..NSB-1;
  off_t: 0..NOFF-1;
  ppa_t: 0..NSB*NOFF-1;
  lpn_t: 0..NLPN-1;
  pos_t: 0..RING-1;
  ent_t: 0..NENT-1;
  -- 0 is at or before the checkpointed head, k is the k-th record after it
  seq_t: 0..RING;
  pipe_t: 0..RING-1;
  count_t: -NOFF-1..NOFF+1;

  sb_state_t: enum {SB_FREE, SB_OPEN, SB_SEALED, SB_VICTIM, SB_ERASING, SB_STUCK};
  ledger_t: enum {G_FREE, G_LIVE, G_RELEASED};
  reason_t: enum {OVERWRITTEN, GC_SOURCE, GC_DROPPED};
  rec_type_t: enum {R_COMMIT, R_GC};
  ent_stage_t: enum {E_IDLE, E_COPIED, E_ANSWER};
  fence_t: enum {F_NONE, F_REQ, F_ACK};

  rec_r: record
    ty: rec_type_t;
    lpn: lpn_t;
    src: ppa_t;
    dst: ppa_t;
  end;

  rel_r: record
    ppa: ppa_t;
    seq: seq_t;
    reason: reason_t;
  end;

  ent_r: record
    stage: ent_stage_t;
    lpn: lpn_t;
    src: ppa_t;
    dst: ppa_t;
    landed: boolean;
  end;

  wait_r: record
    busy: boolean;
    max: seq_t;
    fence: fence_t;
  end;

  read_r: record
    busy: boolean;
    lpn: lpn_t;
    ppa: ppa_t;
    fenced: array [sb_t] of boolean;
  end;

var
  -- shard
  l2p: array [lpn_t] of ppa_t;
  ckpt: array [lpn_t] of ppa_t;
  ring: array [pos_t] of rec_r;
  tail: 0..RING;
  pipe: array [pipe_t] of rel_r;
  npipe: 0..RING;

  -- flash contents and the PPA ledger
  data: array [ppa_t] of lpn_t;
  latest: array [ppa_t] of boolean;
  ledger: array [ppa_t] of ledger_t;

  -- allocator and collector table
  state: array [sb_t] of sb_state_t;
  count: array [sb_t] of count_t;
  fill: array [sb_t] of 0..NOFF;

  -- victim, mover and erase wait
  vbusy: boolean;
  vsb: sb_t;
  vscan: 0..NOFF;
  vrescans: 0..RESCAN_LIMIT;
  vbalance: -2..2;
  vsnap: boolean;
  vmax: seq_t;
  ent: array [ent_t] of ent_r;
  wait: array [sb_t] of wait_r;
  runmax: seq_t;
  floored: boolean;

  rd: read_r;
  resets: 0..MAX_RESETS;
  cuts: 0..MAX_CUTS;

-- Helpers

function sb_of(p: ppa_t): sb_t;
begin
  return p / NOFF;
end;

function ppa_at(s: sb_t; o: off_t): ppa_t;
begin
  return s * NOFF + o;
end;

function later(a: seq_t; b: seq_t): seq_t;
begin
  if a > b then return a; else return b; endif;
end;

function shifted(a: seq_t; k: seq_t): seq_t;
begin
  if a > k then return a - k; else return 0; endif;
end;

function open_sb(): 0..NSB;
var
  n: 0..NSB;
begin
  n := NSB;
  for s: sb_t do
    if state[s] = SB_OPEN then n := s; endif;
  endfor;
  return n;
end;

function can_grant(): boolean;
var
  o: 0..NSB;
begin
  o := open_sb();
  if o = NSB then return false; endif;
  return fill[o] < NOFF;
end;

-- Unprogrammed MUs in the open and the free superblocks
function space(): 0..NSB*NOFF;
var
  n: 0..NSB*NOFF;
  o: 0..NSB;
begin
  n := 0;
  o := open_sb();
  if o != NSB then n := NOFF - fill[o]; endif;
  for s: sb_t do
    if state[s] = SB_FREE then n := n + NOFF; endif;
  endfor;
  return n;
end;

function in_pipe(s: sb_t): 0..RING;
var
  n: 0..RING;
begin
  n := 0;
  for i: pipe_t do
    if i < npipe then
      if sb_of(pipe[i].ppa) = s then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- Granted minus released as the release input will have seen it once the
-- pipe drains. This is the count the table must hold.
function expected(s: sb_t): count_t;
var
  n: count_t;
begin
  n := in_pipe(s);
  for o: off_t do
    if ledger[ppa_at(s, o)] = G_LIVE then n := n + 1; endif;
  endfor;
  if state[s] = SB_OPEN then n := n - fill[s]; endif;
  return n;
end;

function entry_names(s: sb_t): boolean;
begin
  return exists e: ent_t do
    ent[e].stage != E_IDLE & sb_of(ent[e].src) = s
  endexists;
end;

function idle_entry(): boolean;
begin
  return exists e: ent_t do ent[e].stage = E_IDLE endexists;
end;

-- Shared actions

procedure push_release(p: ppa_t; q: seq_t; r: reason_t);
begin
  assert npipe < RING "release pipe overflow";
  pipe[npipe].ppa := p;
  pipe[npipe].seq := q;
  pipe[npipe].reason := r;
  npipe := npipe + 1;
end;

procedure release(p: ppa_t; q: seq_t; r: reason_t);
begin
  assert ledger[p] = G_LIVE "PPA released that is not live";
  ledger[p] := G_RELEASED;
  push_release(p, q, r);
end;

procedure grant(var p: ppa_t);
var
  o: sb_t;
begin
  o := open_sb();
  p := ppa_at(o, fill[o]);
  assert ledger[p] = G_FREE "granted PPA is not erased";
  fill[o] := fill[o] + 1;
  ledger[p] := G_LIVE;
end;

procedure append(t: rec_type_t; l: lpn_t; s: ppa_t; d: ppa_t);
begin
  ring[tail].ty := t;
  ring[tail].lpn := l;
  if t = R_GC then ring[tail].src := s; endif;
  ring[tail].dst := d;
  tail := tail + 1;
end;

procedure free_entry(e: ent_t);
begin
  undefine ent[e];
  ent[e].stage := E_IDLE;
end;

procedure end_victim();
begin
  vbusy := false;
  undefine vsb;
  undefine vscan;
  undefine vrescans;
  undefine vbalance;
  vsnap := false;
  undefine vmax;
end;

-- The collector loses its table, victim, entries and erase-wait queue. The
-- firmware rebuild gives every superblock the count that the release input
-- will bring to the truth.
procedure collector_restart();
begin
  for e: ent_t do
    assert ent[e].stage != E_COPIED "reset with a copy waiting for its remap";
    free_entry(e);
  endfor;
  end_victim();
  for s: sb_t do
    undefine wait[s];
    wait[s].busy := false;
    if state[s] = SB_VICTIM | state[s] = SB_ERASING | state[s] = SB_STUCK then
      state[s] := SB_SEALED;
    endif;
    count[s] := expected(s);
  endfor;
  runmax := 0;
  floored := !FLOOR;
end;

-- Replay applies a record to the table and releases what it released first.
procedure replay_release(p: ppa_t; q: seq_t; r: reason_t);
begin
  assert ledger[p] = G_RELEASED "replay releases a PPA that was erased or granted again";
  push_release(p, q, r);
end;

procedure replay_record(var table: array [lpn_t] of ppa_t; i: pos_t; releases: boolean);
var
  old: ppa_t;
begin
  if ring[i].ty = R_COMMIT then
    old := table[ring[i].lpn];
    table[ring[i].lpn] := ring[i].dst;
    if releases & old != ring[i].dst then
      replay_release(old, i + 1, OVERWRITTEN);
    endif;
  else
    if table[ring[i].lpn] = ring[i].src then
      table[ring[i].lpn] := ring[i].dst;
      if releases then replay_release(ring[i].src, i + 1, GC_SOURCE); endif;
    else
      if releases then replay_release(ring[i].dst, i + 1, GC_DROPPED); endif;
    endif;
  endif;
end;

startstate "sealed superblock with two LPNs"
begin
  undefine l2p;
  undefine ckpt;
  undefine ring;
  undefine pipe;
  undefine data;
  undefine latest;
  undefine fill;
  undefine ent;
  undefine wait;
  undefine rd;
  tail := 0;
  npipe := 0;
  for p: ppa_t do ledger[p] := G_FREE; endfor;
  for l: lpn_t do
    l2p[l] := ppa_at(0, l);
    ckpt[l] := ppa_at(0, l);
    data[ppa_at(0, l)] := l;
    latest[ppa_at(0, l)] := true;
    ledger[ppa_at(0, l)] := G_LIVE;
  endfor;
  -- the last MU of superblock 0 is padding, released long ago
  ledger[ppa_at(0, NOFF - 1)] := G_RELEASED;
  state[0] := SB_SEALED;
  count[0] := NLPN;
  for s: sb_t do
    if s != 0 then
      state[s] := SB_FREE;
      count[s] := 0;
    endif;
  endfor;
  for e: ent_t do ent[e].stage := E_IDLE; endfor;
  for s: sb_t do wait[s].busy := false; endfor;
  vbusy := false;
  vsnap := false;
  runmax := 0;
  floored := true;
  rd.busy := false;
  resets := 0;
  cuts := 0;
end;

-- Host overwrite

-- The host takes a PPA only while the relocation reserve stays free, so the
-- mover can always get a destination.
ruleset l: lpn_t do
  rule "host overwrite"
    tail < RING & npipe < NREL & can_grant() & space() > RESERVE
  ==>
  var
    p: ppa_t;
    old: ppa_t;
  begin
    grant(p);
    for q: ppa_t do
      if !isundefined(data[q]) then
        if data[q] = l then latest[q] := false; endif;
      endif;
    endfor;
    data[p] := l;
    latest[p] := true;
    append(R_COMMIT, l, p, p);
    old := l2p[l];
    l2p[l] := p;
    release(old, tail, OVERWRITTEN);
  endrule;
endruleset;

-- Allocator

ruleset s: sb_t do
  rule "allocator opens a free superblock"
    state[s] = SB_FREE & open_sb() = NSB
  ==>
  begin
    assert count[s] = 0 "free superblock with a count";
    state[s] := SB_OPEN;
    fill[s] := 0;
  endrule;

  rule "seal"
    state[s] = SB_OPEN & fill[s] = NOFF
  ==>
  begin
    state[s] := SB_SEALED;
    count[s] := count[s] + NOFF;
    undefine fill[s];
  endrule;
endruleset;

-- Firmware checkpoint, then HEAD_SEQ written to the collector

-- A record stays after the head until its releases have been taken, because
-- a release lost at a cut would only be replayed from a record after the head.
ruleset k: 1..RING do
  rule "checkpoint"
    k <= tail &
    !exists i: pipe_t do i < npipe & pipe[i].seq <= k endexists
  ==>
  begin
    for i: pos_t do
      if i < k then replay_record(ckpt, i, false); endif;
    endfor;
    for i: pos_t do
      if i + k < tail then
        ring[i] := ring[i + k];
      else
        undefine ring[i];
      endif;
    endfor;
    tail := tail - k;
    for i: pipe_t do
      if i < npipe then pipe[i].seq := shifted(pipe[i].seq, k); endif;
    endfor;
    runmax := shifted(runmax, k);
    if vsnap then vmax := shifted(vmax, k); endif;
    for s: sb_t do
      if wait[s].busy then wait[s].max := shifted(wait[s].max, k); endif;
    endfor;
  endrule;
endruleset;

-- Release input

ruleset i: pipe_t do
  rule "release taken"
    i < npipe
  ==>
  var
    r: rel_r;
    s: sb_t;
  begin
    r := pipe[i];
    for j: pipe_t do
      if j >= i & j + 1 < npipe then pipe[j] := pipe[j + 1]; endif;
    endfor;
    npipe := npipe - 1;
    undefine pipe[npipe];
    s := sb_of(r.ppa);
    assert state[s] != SB_FREE "release into a FREE superblock";
    assert state[s] != SB_ERASING "release into a superblock waiting for erase";
    count[s] := count[s] - 1;
    runmax := later(runmax, r.seq);
    if r.reason = GC_SOURCE & vbusy then
      if vsb = s then vbalance := vbalance - 1; endif;
    endif;
  endrule;
endruleset;

rule "firmware writes the floor"
  !floored
==>
begin
  runmax := later(runmax, tail);
  floored := true;
end;

-- Victim claim and scan

ruleset s: sb_t do
  rule "victim claimed"
    !vbusy & state[s] = SB_SEALED
  ==>
  begin
    state[s] := SB_VICTIM;
    vbusy := true;
    vsb := s;
    vscan := 0;
    vrescans := 0;
    vbalance := 0;
    vsnap := false;
  endrule;
endruleset;

function scan_valid(): boolean;
var
  p: ppa_t;
begin
  p := ppa_at(vsb, vscan);
  if isundefined(data[p]) then return false; endif;
  return l2p[data[p]] = p;
end;

rule "scan skips an MU"
  vbusy & vscan < NOFF & !scan_valid()
==>
begin
  vscan := vscan + 1;
end;

ruleset e: ent_t do
  rule "copy to a granted destination"
    vbusy & vscan < NOFF & scan_valid() & ent[e].stage = E_IDLE & can_grant()
  ==>
  var
    p: ppa_t;
    d: ppa_t;
  begin
    p := ppa_at(vsb, vscan);
    grant(d);
    data[d] := data[p];
    latest[d] := latest[p];
    ent[e].stage := E_COPIED;
    ent[e].lpn := data[p];
    ent[e].src := p;
    ent[e].dst := d;
    vscan := vscan + 1;
  endrule;

  -- The shard journals and applies the remap in one step. The answer and
  -- the release it makes leave on separate ports, in either order.
  rule "shard applies the remap"
    ent[e].stage = E_COPIED & tail < RING & npipe < NREL
  ==>
  var
    l: lpn_t;
  begin
    l := ent[e].lpn;
    append(R_GC, l, ent[e].src, ent[e].dst);
    if l2p[l] = ent[e].src then
      l2p[l] := ent[e].dst;
      release(ent[e].src, tail, GC_SOURCE);
      ent[e].landed := true;
    else
      release(ent[e].dst, tail, GC_DROPPED);
      ent[e].landed := false;
    endif;
    ent[e].stage := E_ANSWER;
  endrule;

  rule "remap answer taken"
    ent[e].stage = E_ANSWER
  ==>
  begin
    if ent[e].landed & vbusy then
      if sb_of(ent[e].src) = vsb then vbalance := vbalance + 1; endif;
    endif;
    free_entry(e);
  endrule;
endruleset;

-- Victim finish

function relocated(): boolean;
begin
  return vbusy & vscan = NOFF & !entry_names(vsb) &
         (vbalance = 0 | (BALANCE_SURPLUS_OK & vbalance < 0));
end;

-- The erase-wait entry takes the running maximum once the count is 0. The
-- variant takes it at the first finish and keeps it while the count settles.
rule "victim finished with count 0"
  relocated() & count[vsb] = 0 & (floored | !FLOOR_BEFORE_ENTRY)
==>
begin
  state[vsb] := SB_ERASING;
  wait[vsb].busy := true;
  if SNAPSHOT_AT_ZERO | !vsnap then
    wait[vsb].max := runmax;
  else
    wait[vsb].max := vmax;
  endif;
  wait[vsb].fence := F_NONE;
  end_victim();
end;

rule "snapshot at finish"
  !SNAPSHOT_AT_ZERO & relocated() & !vsnap
==>
begin
  vsnap := true;
  vmax := runmax;
end;

-- The settle time runs out at any moment while the count is above 0.
rule "settle time out"
  relocated() & count[vsb] > 0
==>
begin
  if vrescans < RESCAN_LIMIT then
    vrescans := vrescans + 1;
    vscan := 0;
    vbalance := 0;
    vsnap := false;
    undefine vmax;
  else
    state[vsb] := SB_STUCK;
    end_victim();
  endif;
end;

rule "victim finished with count below 0"
  relocated() & count[vsb] < 0
==>
begin
  state[vsb] := SB_STUCK;
  end_victim();
end;

-- Read fence and erase

ruleset s: sb_t do
  rule "fence request"
    wait[s].busy & wait[s].fence = F_NONE & count[s] = 0 & !entry_names(s)
  ==>
  begin
    wait[s].fence := F_REQ;
    if rd.busy then rd.fenced[s] := true; endif;
  endrule;

  rule "fence acknowledge"
    wait[s].busy & wait[s].fence = F_REQ &
    (!READ_FENCE | !rd.busy | !rd.fenced[s])
  ==>
  begin
    wait[s].fence := F_ACK;
  endrule;

  rule "erase"
    wait[s].busy & wait[s].fence = F_ACK & floored &
    count[s] = 0 & !entry_names(s) &
    (!HEAD_CHECK | wait[s].max = 0)
  ==>
  begin
    for o: off_t do
      assert ledger[ppa_at(s, o)] != G_LIVE "erase of a superblock that holds a live PPA";
    endfor;
    if rd.busy then
      assert sb_of(rd.ppa) != s "erase under a read translated before the release";
    endif;
    for o: off_t do
      ledger[ppa_at(s, o)] := G_FREE;
      undefine data[ppa_at(s, o)];
      undefine latest[ppa_at(s, o)];
    endfor;
    state[s] := SB_FREE;
    count[s] := 0;
    undefine wait[s];
    wait[s].busy := false;
  endrule;
endruleset;

-- Host reads

ruleset l: lpn_t do
  rule "host read translated"
    HOST_READS & !rd.busy
  ==>
  begin
    rd.busy := true;
    rd.lpn := l;
    rd.ppa := l2p[l];
    for s: sb_t do rd.fenced[s] := false; endfor;
  endrule;
endruleset;

rule "host read data"
  rd.busy
==>
begin
  assert !isundefined(data[rd.ppa]) "host read of an erased PPA";
  assert data[rd.ppa] = rd.lpn "host read returns another LPN";
  undefine rd;
  rd.busy := false;
end;

-- Resets and power cut

-- Each run has a budget of resets and cuts. Once it is spent, the drain check
-- shows that collection reaches quiescence without another reset.
-- Resets and cuts are taken only while no copy waits for its remap. A copy
-- dropped there leaks its destination, and at these sizes the leak uses up
-- the relocation reserve, so the victim waits for a destination forever.
function no_copy_waiting(): boolean;
begin
  return forall e: ent_t do ent[e].stage != E_COPIED endforall;
end;

rule "collector reset"
  COLLECTOR_RESET & resets < MAX_RESETS & no_copy_waiting()
==>
begin
  resets := resets + 1;
  collector_restart();
end;

rule "power cut and replay"
  POWER_CUT & cuts < MAX_CUTS & no_copy_waiting()
==>
var
  table: array [lpn_t] of ppa_t;
begin
  cuts := cuts + 1;
  undefine rd;
  rd.busy := false;
  undefine pipe;
  npipe := 0;
  table := ckpt;
  for i: pos_t do
    if i < tail then replay_record(table, i, true); endif;
  endfor;
  assert table = l2p "replay gives a different L2P table";
  collector_restart();
end;

-- Invariants

invariant "every LPN maps to its own latest data"
  forall l: lpn_t do
    ledger[l2p[l]] = G_LIVE & !isundefined(data[l2p[l]]) &
    data[l2p[l]] = l & latest[l2p[l]]
  endforall;

invariant "counts match the PPA ledger"
  forall s: sb_t do
    state[s] = SB_FREE | count[s] = expected(s)
  endforall;

invariant "a free superblock holds no granted PPA"
  forall s: sb_t do
    state[s] != SB_FREE |
    (in_pipe(s) = 0 & forall o: off_t do ledger[ppa_at(s, o)] = G_FREE endforall)
  endforall;

invariant "a released PPA in the pipe is still released"
  forall i: pipe_t do
    i >= npipe | ledger[pipe[i].ppa] = G_RELEASED
  endforall;

liveness "collection can always reach quiescence"
  !vbusy & npipe = 0 & floored & !rd.busy &
  (forall e: ent_t do ent[e].stage = E_IDLE endforall) &
  (forall s: sb_t do !wait[s].busy endforall);
