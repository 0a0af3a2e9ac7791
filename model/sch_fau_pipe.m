-- Schooner-CHE far-atomic unit allocation pipeline

const
  NL: 3;
  SETS: 1;
  WAYS: 2;
  NW: 2;
  NE: 3;
  HOST_RESERVE: 1;
  QD: 6;
  OUT: 2;
  HOST_OUT: 2;
  ENG_OUT: 1;
  HOST_REQS: 2;
  ENG1_REQS: 1;
  ENG2_REQS: 2;
  ENDLESS: false;
  DATA_LINE: 0;
  WQ: 2;
  MAXLAT: 2;
  VALS: 4;
  WAIT_BOUND: 24;
  IDLE_BOUND: 12;
  DRAIN: true;
  CLAIM: true;

  -- Sources
  SRC_HOST: 0;
  SRC_ENG1: 1;
  SRC_ENG2: 2;
  NSRC: 3;

type
  line_t: 0..NL-1;
  way_t: 0..NW-1;
  entry_t: 0..NE-1;
  src_t: 0..NSRC-1;
  rid_t: 0..NSRC*OUT-1;
  val_t: 0..VALS-1;
  lat_t: 0..MAXLAT;
  qpos_t: 0..QD-1;
  qlen_t: 0..QD;
  wpos_t: 0..WQ-1;
  wlen_t: 0..WQ;

  op_t: enum { OP_READ, OP_WRITE, OP_WRF, OP_RD2, OP_MOVE };

  present_t: record
    valid: boolean;
    op: op_t;
    l0: line_t;
    l1: line_t;
  end;

  request_t: record
    valid: boolean;
    op: op_t;
    l0: line_t;
    l1: line_t;
    exp0: val_t;
    exp1: val_t;
    issued: boolean;
    clearing: boolean;
  end;

  entry_rec_t: record
    valid: boolean;
    line: line_t;
    way: way_t;
    n: qlen_t;
    q: array [qpos_t] of rid_t;
  end;

  way_state_t: enum { W_FREE, W_FILLING, W_NOFILL, W_RESIDENT };

  write_t: record
    data: val_t;
    due: lat_t;
    owner: rid_t;
    last: boolean;
  end;

  way_rec_t: record
    st: way_state_t;
    line: line_t;
    data: val_t;
    fill_due: lat_t;
    nw: wlen_t;
    w: array [wpos_t] of write_t;
    draining: boolean;
    claimed: boolean;
  end;

var
  pres: array [src_t] of present_t;
  remaining: array [src_t] of 0..3;
  inflight: array [src_t] of 0..OUT;
  rq: array [rid_t] of request_t;
  lct: array [entry_t] of entry_rec_t;
  way: array [way_t] of way_rec_t;
  mem: array [line_t] of val_t;
  arrival: array [line_t] of val_t;

  -- Arbitration and claims
  alloc_rr: src_t;
  issue_rr: entry_t;
  waitq: array [0..NSRC-1] of src_t;
  nwait: 0..NSRC;
  claim_entries: 0..2;
  head_wait: 0..WAIT_BOUND;
  idle: 0..IDLE_BOUND;
  choosing: boolean;

-- Address map

function set_of(l: line_t): 0..SETS-1;
begin
  return l % SETS;
end;

function way_set(w: way_t): 0..SETS-1;
begin
  return w / WAYS;
end;

function two_line(op: op_t): boolean;
begin
  return op = OP_RD2 | op = OP_MOVE;
end;

function out_limit(s: src_t): 1..OUT;
begin
  if s = SRC_HOST then
    return HOST_OUT;
  end;
  return ENG_OUT;
end;

function is_engine(s: src_t): boolean;
begin
  return s != SRC_HOST;
end;

-- Table lookups

function entry_of(l: line_t): 0..NE;
begin
  for e: entry_t do
    if lct[e].valid & lct[e].line = l then
      return e;
    end;
  end;
  return NE;
end;

function way_of(l: line_t): 0..NW;
begin
  for w: way_t do
    if way[w].st != W_FREE & way[w].line = l then
      return w;
    end;
  end;
  return NW;
end;

function free_entries(): 0..NE;
var n: 0..NE;
begin
  n := 0;
  for e: entry_t do
    if !lct[e].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function entry_holds_way(w: way_t): boolean;
begin
  return exists e: entry_t do lct[e].valid & lct[e].way = w end;
end;

function pinned(w: way_t): boolean;
begin
  return entry_holds_way(w) | way[w].nw > 0 | way[w].claimed
         | way[w].st = W_FILLING | way[w].st = W_NOFILL;
end;

function evictable(w: way_t): boolean;
begin
  return !pinned(w) & !way[w].draining;
end;

function draining_line(l: line_t): boolean;
var w: 0..NW;
begin
  w := way_of(l);
  return w != NW & way[w].draining;
end;

-- Oldest waiting source

function oldest(): 0..NSRC;
begin
  if nwait = 0 then
    return NSRC;
  end;
  return waitq[0];
end;

function is_waiting(s: src_t): boolean;
begin
  return exists i: 0..NSRC-1 do i < nwait & waitq[i] = s end;
end;

procedure wait_push(s: src_t);
begin
  if !is_waiting(s) then
    waitq[nwait] := s;
    nwait := nwait + 1;
  end;
end;

procedure wait_remove(s: src_t);
var
  found: boolean;
  was_head: boolean;
begin
  found := false;
  was_head := nwait > 0 & waitq[0] = s;
  for i: 0..NSRC-1 do
    if i < nwait then
      if waitq[i] = s then
        found := true;
      end;
      if found & i < nwait - 1 then
        waitq[i] := waitq[i + 1];
      end;
    end;
  end;
  if found then
    nwait := nwait - 1;
    undefine waitq[nwait];
    if was_head then
      head_wait := 0;
    end;
  end;
end;

-- Needs of a presented request

function lines_of(s: src_t): 1..2;
begin
  if two_line(pres[s].op) & pres[s].l0 != pres[s].l1 then
    return 2;
  end;
  return 1;
end;

function need_entries(s: src_t): 0..2;
var n: 0..2;
begin
  n := 0;
  if entry_of(pres[s].l0) = NE then
    n := n + 1;
  end;
  if lines_of(s) = 2 & entry_of(pres[s].l1) = NE then
    n := n + 1;
  end;
  return n;
end;

function need_ways_in(s: src_t; set: 0..SETS-1): 0..2;
var n: 0..2;
begin
  n := 0;
  if entry_of(pres[s].l0) = NE & way_of(pres[s].l0) = NW
     & set_of(pres[s].l0) = set then
    n := n + 1;
  end;
  if lines_of(s) = 2 & entry_of(pres[s].l1) = NE & way_of(pres[s].l1) = NW
     & set_of(pres[s].l1) = set then
    n := n + 1;
  end;
  return n;
end;

function free_ways_in(set: 0..SETS-1; s: src_t): 0..NW;
var n: 0..NW;
begin
  n := 0;
  for w: way_t do
    if way_set(w) = set then
      if (way[w].st = W_FREE & !way[w].claimed) | evictable(w)
         | (way[w].claimed & oldest() = s) then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- Resident ways that the request itself needs cannot serve as its victims
function own_resident_in(set: 0..SETS-1; s: src_t): 0..2;
var
  n: 0..2;
  w: 0..NW;
begin
  n := 0;
  w := way_of(pres[s].l0);
  if w != NW & entry_of(pres[s].l0) = NE & way_set(w) = set & evictable(w) then
    n := n + 1;
  end;
  if lines_of(s) = 2 then
    w := way_of(pres[s].l1);
    if w != NW & entry_of(pres[s].l1) = NE & way_set(w) = set
       & evictable(w) then
      n := n + 1;
    end;
  end;
  return n;
end;

function can_allocate(s: src_t): boolean;
var
  avail: 0..NE+2;
begin
  if draining_line(pres[s].l0)
     | (lines_of(s) = 2 & draining_line(pres[s].l1)) then
    return false;
  end;

  -- Entries, with the host reserve kept free of engine requests
  avail := free_entries();
  if oldest() != s & avail >= claim_entries then
    avail := avail - claim_entries;
  end;
  if is_engine(s) then
    if avail < need_entries(s) + HOST_RESERVE then
      return false;
    end;
  elsif avail < need_entries(s) then
    return false;
  end;

  -- Ways in each set
  for set: 0..SETS-1 do
    if free_ways_in(set, s) < need_ways_in(s, set) + own_resident_in(set, s) then
      return false;
    end;
  end;
  return true;
end;

-- Allocation of one line

procedure take_way(s: src_t; l: line_t; var w: way_t; var hit: boolean);
var
  found: boolean;
  x: 0..NW;
begin
  x := way_of(l);
  if x != NW then
    w := x;
    hit := true;
    return;
  end;
  hit := false;
  found := false;

  -- Prefer a way claimed for this source, then an empty way, then a victim
  for v: way_t do
    if !found & way_set(v) = set_of(l) & way[v].claimed & oldest() = s then
      found := true;
      w := v;
    end;
  end;
  for v: way_t do
    if !found & way_set(v) = set_of(l) & way[v].st = W_FREE & !way[v].claimed then
      found := true;
      w := v;
    end;
  end;
  for v: way_t do
    if !found & way_set(v) = set_of(l) & evictable(v)
       & way[v].line != pres[s].l0
       & !(lines_of(s) = 2 & way[v].line = pres[s].l1) then
      found := true;
      w := v;
    end;
  end;
  assert found "allocation found no way";
  way[w].claimed := false;
  way[w].draining := false;
  way[w].line := l;
  way[w].nw := 0;
  undefine way[w].w;
  undefine way[w].data;
  undefine way[w].fill_due;
end;

procedure join(r: rid_t; l: line_t; full_store: boolean; lat: lat_t);
var
  e: 0..NE;
  w: way_t;
  hit: boolean;
  s: src_t;
begin
  s := r / OUT;
  e := entry_of(l);
  if e = NE then
    for x: entry_t do
      if e = NE & !lct[x].valid then
        e := x;
      end;
    end;
    assert e != NE "allocation found no entry";
    take_way(s, l, w, hit);
    lct[e].valid := true;
    lct[e].line := l;
    lct[e].way := w;
    lct[e].n := 0;
    undefine lct[e].q;
    if !hit then
      if full_store then
        way[w].st := W_NOFILL;
      else
        way[w].st := W_FILLING;
        way[w].fill_due := lat;
      end;
    end;
  end;
  assert lct[e].n < QD "line queue overflow";
  lct[e].q[lct[e].n] := r;
  lct[e].n := lct[e].n + 1;
end;

-- Only one line carries data values, which keeps the state space small
procedure bump(l: line_t);
begin
  if l = DATA_LINE then
    arrival[l] := (arrival[l] + 1) % VALS;
  end;
end;

procedure accept(s: src_t; lat: lat_t);
var
  r: 0..NSRC*OUT;
begin
  r := NSRC * OUT;
  for k: 0..OUT-1 do
    if r = NSRC * OUT & !rq[s * OUT + k].valid then
      r := s * OUT + k;
    end;
  end;
  assert r != NSRC * OUT "source has no free request slot";

  -- Expected data in arrival order
  rq[r].valid := true;
  rq[r].op := pres[s].op;
  rq[r].l0 := pres[s].l0;
  rq[r].l1 := pres[s].l1;
  rq[r].issued := false;
  rq[r].clearing := false;
  if pres[s].op != OP_READ & pres[s].op != OP_RD2 then
    bump(pres[s].l0);
  end;
  rq[r].exp0 := arrival[pres[s].l0];
  if lines_of(s) = 2 then
    if pres[s].op = OP_MOVE then
      bump(pres[s].l1);
    end;
    rq[r].exp1 := arrival[pres[s].l1];
  else
    undefine rq[r].exp1;
  end;

  -- Join every queue in the same cycle
  if oldest() = s then
    claim_entries := 0;
  end;
  join(r, pres[s].l0, pres[s].op = OP_WRF, lat);
  if lines_of(s) = 2 then
    join(r, pres[s].l1, false, lat);
  end;
  inflight[s] := inflight[s] + 1;
  if !ENDLESS then
    remaining[s] := remaining[s] - 1;
  end;
  wait_remove(s);
  undefine pres[s];
  pres[s].valid := false;
end;

-- Queues

function head_of(l: line_t; r: rid_t): boolean;
var e: 0..NE;
begin
  e := entry_of(l);
  return e != NE & lct[e].n > 0 & lct[e].q[0] = r;
end;

procedure pop(l: line_t; r: rid_t);
var e: 0..NE;
begin
  e := entry_of(l);
  assert e != NE & head_of(l, r) "request leaves a queue it does not head";
  for i: qpos_t do
    if i < lct[e].n - 1 then
      lct[e].q[i] := lct[e].q[i + 1];
    end;
  end;
  lct[e].n := lct[e].n - 1;
  undefine lct[e].q[lct[e].n];
  if lct[e].n = 0 then
    undefine lct[e];
    lct[e].valid := false;
  end;
end;

procedure retire(r: rid_t);
begin
  inflight[r / OUT] := inflight[r / OUT] - 1;
  undefine rq[r];
  rq[r].valid := false;
end;

procedure post(w: way_t; r: rid_t; last: boolean; lat: lat_t);
begin
  assert way[w].nw < WQ "write queue overflow";
  way[w].w[way[w].nw].data := way[w].data;
  way[w].w[way[w].nw].due := lat;
  way[w].w[way[w].nw].owner := r;
  way[w].w[way[w].nw].last := last;
  way[w].nw := way[w].nw + 1;
end;

-- A request heads its queues and its lines are usable

function ready(r: rid_t): boolean;
var
  w0: 0..NW;
  w1: 0..NW;
begin
  if !rq[r].valid | rq[r].issued then
    return false;
  end;
  if !head_of(rq[r].l0, r) then
    return false;
  end;
  w0 := lct[entry_of(rq[r].l0)].way;
  if !(way[w0].st = W_RESIDENT | (way[w0].st = W_NOFILL & rq[r].op = OP_WRF)) then
    return false;
  end;
  if way[w0].nw = WQ | (rq[r].op = OP_MOVE & way[w0].nw > 0) then
    return false;
  end;
  if two_line(rq[r].op) & rq[r].l0 != rq[r].l1 then
    if !head_of(rq[r].l1, r) then
      return false;
    end;
    w1 := lct[entry_of(rq[r].l1)].way;
    if way[w1].st != W_RESIDENT | way[w1].nw = WQ then
      return false;
    end;
  end;
  return true;
end;

procedure execute(r: rid_t; lat: lat_t);
var
  w0: way_t;
  w1: way_t;
begin
  w0 := lct[entry_of(rq[r].l0)].way;
  switch rq[r].op
  case OP_READ:
    assert way[w0].data = rq[r].exp0 "a read misses the last write in arrival order";
    pop(rq[r].l0, r);
    retire(r);
  case OP_WRITE, OP_WRF:
    way[w0].data := rq[r].exp0;
    way[w0].st := W_RESIDENT;
    post(w0, r, true, lat);
    pop(rq[r].l0, r);
    rq[r].issued := true;
  case OP_RD2:
    assert way[w0].data = rq[r].exp0 "a pair read misses the last write to line 0";
    if rq[r].l0 != rq[r].l1 then
      w1 := lct[entry_of(rq[r].l1)].way;
      assert way[w1].data = rq[r].exp1 "a pair read misses the last write to line 1";
      pop(rq[r].l1, r);
    end;
    pop(rq[r].l0, r);
    retire(r);
  case OP_MOVE:
    -- Copy into the destination first and hold both lines
    w1 := lct[entry_of(rq[r].l1)].way;
    way[w1].data := rq[r].exp1;
    post(w1, r, false, lat);
    rq[r].issued := true;
  end;
end;

procedure move_acknowledged(r: rid_t; lat: lat_t);
var w0: way_t;
begin
  if !rq[r].clearing then
    w0 := lct[entry_of(rq[r].l0)].way;
    way[w0].data := rq[r].exp0;
    post(w0, r, true, lat);
    rq[r].clearing := true;
  else
    pop(rq[r].l0, r);
    pop(rq[r].l1, r);
    retire(r);
  end;
end;

startstate "empty unit"
begin
  for s: src_t do
    undefine pres[s];
    pres[s].valid := false;
    inflight[s] := 0;
  end;
  remaining[SRC_HOST] := HOST_REQS;
  remaining[SRC_ENG1] := ENG1_REQS;
  remaining[SRC_ENG2] := ENG2_REQS;
  for r: rid_t do
    undefine rq[r];
    rq[r].valid := false;
  end;
  for e: entry_t do
    undefine lct[e];
    lct[e].valid := false;
  end;
  for w: way_t do
    undefine way[w];
    way[w].st := W_FREE;
    way[w].nw := 0;
    way[w].draining := false;
    way[w].claimed := false;
  end;
  for l: line_t do
    mem[l] := 0;
    arrival[l] := 0;
  end;
  alloc_rr := 0;
  issue_rr := 0;
  undefine waitq;
  nwait := 0;
  claim_entries := 0;
  head_wait := 0;
  idle := 0;
  choosing := true;
end;

-- Sources present requests

ruleset s: src_t; op: op_t; l0: line_t; l1: line_t do
  rule "present"
    choosing & !pres[s].valid & inflight[s] < out_limit(s) & remaining[s] > 0
    & ((s = SRC_ENG2) = two_line(op))
    & (s = SRC_HOST | op != OP_WRF)
    & (two_line(op) | l1 = 0)
    & (!two_line(op) | l0 < l1)
  ==>
  begin
    pres[s].valid := true;
    pres[s].op := op;
    pres[s].l0 := l0;
    pres[s].l1 := l1;
  end;
end;

-- Sources present as soon as they can, so the clock waits for them
rule "inputs settled"
  choosing
  & forall s: src_t do
      pres[s].valid | inflight[s] = out_limit(s) | remaining[s] = 0
    end
==>
begin
  choosing := false;
end;

-- One clock cycle

ruleset lat: 1..MAXLAT do
  rule "clock"
    !choosing
  ==>
  var
    progress: boolean;
    done: boolean;
    s: src_t;
    e: entry_t;
    r: rid_t;
    w: write_t;
    victim: 0..NW;
    o: 0..NSRC;
    n: 0..NE;
  begin
    progress := false;

    -- Fill returns
    for v: way_t do
      if way[v].st = W_FILLING then
        if way[v].fill_due <= 1 then
          assert forall u: way_t do
                   way[u].st = W_FREE | way[u].line != way[v].line
                   | way[u].nw = 0
                 end "a fill races a write of its line";
          way[v].data := mem[way[v].line];
          way[v].st := W_RESIDENT;
          undefine way[v].fill_due;
          progress := true;
        else
          way[v].fill_due := way[v].fill_due - 1;
        end;
      end;
    end;

    -- Write acknowledgments, in order per line
    for v: way_t do
      if way[v].nw > 0 then
        if way[v].w[0].due <= 1 then
          w := way[v].w[0];
          mem[way[v].line] := w.data;
          for i: wpos_t do
            if i < way[v].nw - 1 then
              way[v].w[i] := way[v].w[i + 1];
            end;
          end;
          way[v].nw := way[v].nw - 1;
          undefine way[v].w[way[v].nw];
          progress := true;
          if rq[w.owner].op = OP_MOVE then
            move_acknowledged(w.owner, lat);
          else
            retire(w.owner);
          end;
        end;
        for i: wpos_t do
          if i < way[v].nw then
            if way[v].w[i].due > 1 then
              way[v].w[i].due := way[v].w[i].due - 1;
            end;
          end;
        end;
      end;
    end;

    -- Issue one ready request, round robin over entries
    done := false;
    for k: entry_t do
      e := (issue_rr + k) % NE;
      if !done & lct[e].valid then
        if lct[e].n > 0 then
          r := lct[e].q[0];
          if ready(r) then
            execute(r, lat);
            issue_rr := (e + 1) % NE;
            done := true;
            progress := true;
          end;
        end;
      end;
    end;

    -- Victim drain for the oldest waiting request
    o := oldest();
    if DRAIN & o != NSRC then
      for set: 0..SETS-1 do
        if need_ways_in(o, set) + own_resident_in(set, o) > free_ways_in(set, o)
           & !(exists v: way_t do way_set(v) = set & way[v].draining end) then
          victim := NW;
          for v: way_t do
            if victim = NW & way_set(v) = set & !way[v].claimed
               & way[v].st = W_RESIDENT
               & way[v].line != pres[o].l0
               & !(lines_of(o) = 2 & way[v].line = pres[o].l1) then
              victim := v;
            end;
          end;
          if victim != NW then
            way[victim].draining := true;
          end;
        end;
      end;
    end;

    -- Drained ways go to the oldest waiting request
    for v: way_t do
      if way[v].draining & !entry_holds_way(v) & way[v].nw = 0 then
        way[v].draining := false;
        undefine way[v].data;
        undefine way[v].line;
        way[v].st := W_FREE;
        way[v].claimed := o != NSRC;
      end;
    end;

    -- The oldest waiting two-line request claims entries and ways
    if CLAIM & o != NSRC then
      if lines_of(o) = 2 then
        n := free_entries();
        if n > HOST_RESERVE & claim_entries < need_entries(o) then
          claim_entries := claim_entries + 1;
        end;
        -- A claimed resident way is evicted at once, so later requests
        -- for its line miss instead of joining a way that is promised away.
        for v: way_t do
          if !way[v].claimed & need_ways_in(o, way_set(v)) > 0 then
            if way[v].st = W_FREE
               | (evictable(v) & way[v].line != pres[o].l0
                  & way[v].line != pres[o].l1) then
              way[v].claimed := true;
              way[v].st := W_FREE;
              undefine way[v].line;
              undefine way[v].data;
            end;
          end;
        end;
      end;
    end;

    -- Allocate one request, round robin over sources
    done := false;
    for k: src_t do
      s := (alloc_rr + k) % NSRC;
      if !done & pres[s].valid then
        if can_allocate(s) then
          accept(s, lat);
          alloc_rr := (s + 1) % NSRC;
          done := true;
          progress := true;
        end;
      end;
    end;
    for k: src_t do
      if pres[k].valid then
        wait_push(k);
      end;
    end;

    -- Release claims that the oldest request no longer needs
    o := oldest();
    for v: way_t do
      if way[v].claimed & (o = NSRC | need_ways_in(o, way_set(v)) = 0) then
        way[v].claimed := false;
        if way[v].st = W_FREE then
          undefine way[v].line;
        end;
      end;
    end;
    if o = NSRC | lines_of(o) = 1 then
      claim_entries := 0;
    end;

    -- Progress bounds
    if nwait > 0 & ENDLESS then
      assert head_wait < WAIT_BOUND - 1 "the oldest waiting request starves at allocation";
      head_wait := head_wait + 1;
    end;
    if progress | (forall q: src_t do inflight[q] = 0 & !pres[q].valid end)
       | !ENDLESS then
      idle := 0;
    else
      assert idle < IDLE_BOUND - 1 "no request moves for too long";
      idle := idle + 1;
    end;

    choosing := true;
  end;
end;

-- Properties

invariant "a line has at most one entry"
  forall a: entry_t do
    forall b: entry_t do
      a >= b | !lct[a].valid | !lct[b].valid | lct[a].line != lct[b].line
    end
  end;

invariant "a way belongs to one line and one entry"
  (forall a: way_t do
     forall b: way_t do
       a >= b | way[a].st = W_FREE | way[b].st = W_FREE
       | way[a].line != way[b].line
     end
   end)
  & (forall a: entry_t do
       forall b: entry_t do
         a >= b | !lct[a].valid | !lct[b].valid | lct[a].way != lct[b].way
       end
     end);

invariant "an entry's way holds its line"
  forall e: entry_t do
    !lct[e].valid
    | (way[lct[e].way].st != W_FREE & way[lct[e].way].line = lct[e].line)
  end;

liveness "every request is answered"
  ENDLESS
  | forall s: src_t do remaining[s] = 0 & inflight[s] = 0 & !pres[s].valid end;
