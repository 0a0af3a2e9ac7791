-- Schooner-CHE table protocol

const
  NB: 4;
  NS: 2;
  NK: 6;
  KICKS: 2;
  RETRIES: 1;
  CLEAR_RETRIES: 1;
  ERRORS: 0;
  RESETS: 1;
  HOST_OPS: 1;
  WQ: 4;
  SLVERR_MAY_APPLY: false;
  MOVE_RUNS_DIRTY: false;
  DIRTY_REWRITE_ANYTIME: false;
  REVERT_COPY_FIRST: false;
  RELEASE_BEFORE_REWRITE: false;
  ACK_WITH_WRITE: false;
  MOVE_ERRORS_ONLY: false;

  -- Agents
  MOV0: 0;
  MOV1: 1;
  HOST: 2;
  DEL: 3;
  NA: 4;

  -- Keys
  KEY_A: 5;
  KEY_B: 6;
  HOST_KEY: 2;
  DEL_KEY: 2;

type
  bucket_t: 0..NB-1;
  slot_t: 0..NS-1;
  key_t: 0..NK;
  val_t: 0..1;
  agent_t: 0..NA-1;
  mover_t: 0..1;
  step_t: 0..KICKS;
  qpos_t: 0..NA-1;
  qlen_t: 0..NA;
  wpos_t: 0..WQ-1;
  wlen_t: 0..WQ;

  cell_t: record
    key: key_t;
    val: val_t;
  end;

  line_t: array [slot_t] of cell_t;

  op_t: enum { OP_RD1, OP_RD2, OP_CAS, OP_KCC, OP_MOVE, OP_HCAS };

  status_t: enum { ST_OK, ST_CMP_FAIL, ST_MEM_ERROR };

  request_t: record
    busy: boolean;
    exec: boolean;
    op: op_t;
    l0: bucket_t;
    l1: bucket_t;
    s0: slot_t;
    s1: slot_t;
    cmp: cell_t;
    new: cell_t;
    probe: key_t;
  end;

  response_t: record
    valid: boolean;
    st: status_t;
    applied: boolean;
    lost: boolean;
    d0: line_t;
    d1: line_t;
  end;

  queue_t: record
    n: qlen_t;
    e: array [qpos_t] of agent_t;
  end;

  move_phase_t: enum { MV_NONE, MV_COPY, MV_CLEAR, MV_REVERT_SRC, MV_REVERT, MV_RESTORE, MV_REWRITE };

  wkind_t: enum { W_OP, W_COPY, W_CLEAR, W_REVERT_SRC, W_REVERT, W_RESTORE, W_REWRITE, W_BACK };

  write_t: record
    data: line_t;
    kind: wkind_t;
    owner: agent_t;
    acked: boolean;
    err: boolean;
  end;

  wqueue_t: record
    n: wlen_t;
    e: array [wpos_t] of write_t;
  end;

  path_t: record
    len: step_t;
    b: array [step_t] of bucket_t;
    s: array [step_t] of slot_t;
  end;

  log_t: record
    valid: boolean;
    path: path_t;
  end;

  log_write_t: record
    rec: log_t;
    wait: boolean;
    acked: boolean;
    err: boolean;
  end;

  log_queue_t: record
    n: 0..2;
    e: array [0..1] of log_write_t;
  end;

  mover_state_t: enum { M_PAIR, M_SEARCH, M_LOG, M_READ, M_MOVE, M_CAS, M_DONE };

  mover_rec_t: record
    st: mover_state_t;
    tries: 0..RETRIES;
    has_path: boolean;
    path: path_t;
    step: step_t;
  end;

  host_state_t: enum { H_IDLE, H_READ, H_CAS, H_DONE };

  delete_state_t: enum { D_IDLE, D_READ, D_KCC, D_DONE };

  insert_state_t: enum { INS_NO, INS_BUF, INS_YES };

  delete_result_t: enum { DR_NONE, DR_OK, DR_ERROR };

var
  -- Buffer and card memory
  buf: array [bucket_t] of line_t;
  mem: array [bucket_t] of line_t;
  stash: array [key_t] of boolean;
  dirty: array [bucket_t] of boolean;
  wq: array [bucket_t] of wqueue_t;
  logmem: array [mover_t] of log_t;
  logq: array [mover_t] of log_queue_t;

  -- Serialization point
  req: array [agent_t] of request_t;
  rsp: array [agent_t] of response_t;
  lq: array [bucket_t] of queue_t;
  phase: array [mover_t] of move_phase_t;
  clear_tries: array [mover_t] of 0..CLEAR_RETRIES;
  rewrite_line: array [mover_t] of bucket_t;
  rewrite_applied: array [mover_t] of boolean;
  keylock: array [key_t] of 0..NA;

  -- Agents
  mover: array [mover_t] of mover_rec_t;
  host_st: host_state_t;
  host_ops: 0..HOST_OPS;
  host_slot: cell_t;
  host_line: bucket_t;
  host_pos: slot_t;
  del_st: delete_state_t;
  del_cell: array [0..1] of bucket_t;
  del_slot: array [0..1] of slot_t;
  del_copies: 0..2;

  -- Budgets and ghosts
  errors_left: 0..ERRORS;
  resets_left: 0..RESETS;
  ins: array [key_t] of insert_state_t;
  del_result: delete_result_t;
  host_val: val_t;

-- Hash pairs

function pair0(k: key_t): bucket_t;
begin
  switch k
  case 1: return 0;
  case 2: return 0;
  case 3: return 1;
  case 4: return 1;
  case 5: return 0;
  case 6: return 0;
  else return 0;
  end;
end;

function pair1(k: key_t): bucket_t;
begin
  switch k
  case 1: return 1;
  case 2: return 2;
  case 3: return 3;
  case 4: return 2;
  case 5: return 1;
  case 6: return 1;
  else return 1;
  end;
end;

function other_bucket(k: key_t; b: bucket_t): bucket_t;
begin
  if pair0(k) = b then
    return pair1(k);
  else
    return pair0(k);
  end;
end;

function mover_key(m: mover_t): key_t;
begin
  if m = 0 then
    return KEY_A;
  else
    return KEY_B;
  end;
end;

-- Counting helpers

function count_buf(k: key_t): 0..NB*NS;
var n: 0..NB*NS;
begin
  n := 0;
  for b: bucket_t do
    for s: slot_t do
      if buf[b][s].key = k then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function count_mem(k: key_t): 0..NB*NS;
var n: 0..NB*NS;
begin
  n := 0;
  for b: bucket_t do
    for s: slot_t do
      if mem[b][s].key = k then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function line_has(l: line_t; k: key_t): boolean;
begin
  return exists s: slot_t do l[s].key = k end;
end;

function moving_victim(k: key_t): boolean;
begin
  return exists m: mover_t do
    phase[m] != MV_NONE & req[m].cmp.key = k
  end;
end;

function queue_pos(b: bucket_t; r: agent_t): 0..NA;
begin
  for i: qpos_t do
    if i < lq[b].n then
      if lq[b].e[i] = r then
        return i;
      end;
    end;
  end;
  return NA;
end;

function two_line(r: agent_t): boolean;
begin
  return req[r].busy & (req[r].op = OP_RD2 | req[r].op = OP_MOVE);
end;

-- Only two two-line requests on the same pair of lines can disagree
function orders_agree(): boolean;
begin
  for x: agent_t do
    for y: agent_t do
      if x < y & two_line(x) & two_line(y) then
        if queue_pos(req[x].l0, x) != NA & queue_pos(req[x].l0, y) != NA
           & queue_pos(req[x].l1, x) != NA & queue_pos(req[x].l1, y) != NA then
          if (queue_pos(req[x].l0, x) < queue_pos(req[x].l0, y))
             != (queue_pos(req[x].l1, x) < queue_pos(req[x].l1, y)) then
            return false;
          end;
        end;
      end;
    end;
  end;
  return true;
end;

-- Checks that run in every state, with one pass over each copy of the table

function table_ok(): boolean;
var
  nbuf: array [key_t] of 0..NB*NS;
  nmem: array [key_t] of 0..NB*NS;
  k: key_t;
begin
  for x: key_t do
    nbuf[x] := 0;
    nmem[x] := 0;
  end;
  for b: bucket_t do
    for s: slot_t do
      k := buf[b][s].key;
      nbuf[k] := nbuf[k] + 1;
      if k = HOST_KEY & buf[b][s].val != host_val then
        error "a host update to the key is lost";
      end;
      k := mem[b][s].key;
      nmem[k] := nmem[k] + 1;
    end;
  end;
  for x: key_t do
    if x != 0 & !stash[x] then
      if ins[x] != INS_NO & nbuf[x] = 0 then
        error "an inserted key is absent from the buffer";
      end;
      if ins[x] = INS_YES & nmem[x] = 0 then
        error "an inserted key is absent from card memory";
      end;
    end;
    if x != 0 & nbuf[x] > 1 & !(nbuf[x] = 2 & moving_victim(x)) then
      error "a key is in two buffer slots outside its own move step";
    end;
  end;
  if del_st = D_DONE & del_result != DR_NONE & nbuf[DEL_KEY] != 0
     & !(del_result = DR_ERROR & resets_left < RESETS) then
    -- A delete whose write failed can see its key come back from card
    -- memory after a reset, because that write never landed.
    error "a finished delete leaves a copy in the buffer";
  end;
  return true;
end;

-- Empty cells

procedure clear_cell(var c: cell_t);
begin
  c.key := 0;
  c.val := 0;
end;

function empty_cell(): cell_t;
var c: cell_t;
begin
  c.key := 0;
  c.val := 0;
  return c;
end;

-- Line queues

function at_head(r: agent_t; b: bucket_t): boolean;
begin
  return lq[b].n > 0 & lq[b].e[0] = r;
end;

procedure enqueue(r: agent_t; b: bucket_t);
begin
  assert lq[b].n < NA "line queue overflow";
  lq[b].e[lq[b].n] := r;
  lq[b].n := lq[b].n + 1;
end;

procedure dequeue(r: agent_t; b: bucket_t);
begin
  assert at_head(r, b) "request leaves a line queue out of order";
  for i: qpos_t do
    if i < lq[b].n - 1 then
      lq[b].e[i] := lq[b].e[i + 1];
    end;
  end;
  lq[b].n := lq[b].n - 1;
  undefine lq[b].e[lq[b].n];
end;

-- Requests and responses

procedure issue(r: agent_t; op: op_t; l0: bucket_t; s0: slot_t; l1: bucket_t;
                s1: slot_t; cmp: cell_t; new: cell_t; probe: key_t);
begin
  assert !req[r].busy "agent issues with a request in flight";
  req[r].busy := true;
  req[r].exec := false;
  req[r].op := op;
  req[r].l0 := l0;
  req[r].l1 := l1;
  req[r].s0 := s0;
  req[r].s1 := s1;
  req[r].cmp := cmp;
  req[r].new := new;
  req[r].probe := probe;
  enqueue(r, l0);
  if op = OP_RD2 | op = OP_MOVE then
    enqueue(r, l1);
  end;
end;

procedure finish(r: agent_t);
begin
  undefine req[r];
  req[r].busy := false;
  req[r].exec := false;
end;

procedure respond(r: agent_t; st: status_t; applied: boolean);
begin
  assert !rsp[r].valid "second response to one request";
  rsp[r].valid := true;
  rsp[r].st := st;
  rsp[r].applied := applied;
  rsp[r].lost := false;
  finish(r);
end;

-- Post a line write whose data is not the buffer's line
procedure post_data(b: bucket_t; data: line_t; kind: wkind_t; owner: agent_t);
begin
  assert wq[b].n < WQ "write queue overflow";
  wq[b].e[wq[b].n].data := data;
  wq[b].e[wq[b].n].kind := kind;
  wq[b].e[wq[b].n].owner := owner;
  wq[b].e[wq[b].n].acked := false;
  wq[b].e[wq[b].n].err := false;
  wq[b].n := wq[b].n + 1;
end;

procedure post_write(b: bucket_t; kind: wkind_t; owner: agent_t);
begin
  post_data(b, buf[b], kind, owner);
end;

-- Move log

procedure post_log(m: mover_t; valid: boolean; wait: boolean);
var n: 0..2;
begin
  n := logq[m].n;
  assert n < 2 "move log queue overflow";
  logq[m].e[n].rec.valid := valid;
  if valid then
    logq[m].e[n].rec.path := mover[m].path;
  else
    undefine logq[m].e[n].rec.path;
  end;
  logq[m].e[n].wait := wait;
  logq[m].e[n].acked := false;
  logq[m].e[n].err := false;
  logq[m].n := n + 1;
end;

-- Breadth-first search over the buffer

procedure search(m: mover_t);
var
  nb: array [0..NB-1] of bucket_t;
  parent: array [0..NB-1] of 0..NB-1;
  pslot: array [0..NB-1] of slot_t;
  depth: array [0..NB-1] of step_t;
  visited: array [bucket_t] of boolean;
  count: 0..NB;
  head: 0..NB;
  found: boolean;
  node: 0..NB-1;
  free_slot: slot_t;
  k: key_t;
  c: bucket_t;
  len: step_t;
begin
  for b: bucket_t do
    visited[b] := false;
  end;
  k := mover_key(m);
  nb[0] := pair0(k);
  depth[0] := 0;
  nb[1] := pair1(k);
  depth[1] := 0;
  visited[nb[0]] := true;
  visited[nb[1]] := true;
  count := 2;
  head := 0;
  found := false;
  while head < count & !found do
    node := head;
    head := head + 1;
    for s: slot_t do
      if !found & buf[nb[node]][s].key = 0 then
        found := true;
        free_slot := s;
      end;
    end;
    if !found & depth[node] < KICKS then
      for s: slot_t do
        c := other_bucket(buf[nb[node]][s].key, nb[node]);
        if !visited[c] then
          visited[c] := true;
          nb[count] := c;
          parent[count] := node;
          pslot[count] := s;
          depth[count] := depth[node] + 1;
          count := count + 1;
        end;
      end;
    end;
  end;

  undefine mover[m].path;
  mover[m].has_path := found;
  if found then
    len := depth[node];
    mover[m].path.len := len;
    mover[m].path.b[len] := nb[node];
    mover[m].path.s[len] := free_slot;
    while len > 0 do
      mover[m].path.s[len - 1] := pslot[node];
      node := parent[node];
      len := len - 1;
      mover[m].path.b[len] := nb[node];
    end;
  end;
end;

-- Mover actions

procedure mover_pair_read(m: mover_t);
var k: key_t;
begin
  k := mover_key(m);
  mover[m].st := M_PAIR;
  undefine mover[m].path;
  mover[m].has_path := false;
  undefine mover[m].step;
  issue(m, OP_RD2, pair0(k), 0, pair1(k), 0, empty_cell(), empty_cell(), 0);
end;

procedure mover_end(m: mover_t);
begin
  if mover[m].has_path then
    post_log(m, false, false);
  end;
  keylock[mover_key(m)] := NA;
  mover[m].st := M_DONE;
  undefine mover[m].path;
  undefine mover[m].step;
  undefine mover[m].tries;
  mover[m].has_path := false;
end;

procedure mover_abandon(m: mover_t);
begin
  if mover[m].has_path then
    post_log(m, false, false);
  end;
  if mover[m].tries < RETRIES then
    mover[m].tries := mover[m].tries + 1;
    mover_pair_read(m);
  else
    stash[mover_key(m)] := true;
    ins[mover_key(m)] := INS_YES;
    mover[m].has_path := false;
    mover_end(m);
  end;
end;

procedure mover_next_step(m: mover_t);
var
  step: step_t;
  new: cell_t;
begin
  step := mover[m].step;
  if step = 0 then
    new.key := mover_key(m);
    new.val := 0;
    mover[m].st := M_CAS;
    issue(m, OP_CAS, mover[m].path.b[0], mover[m].path.s[0], 0, 0,
          empty_cell(), new, 0);
  else
    mover[m].st := M_READ;
    issue(m, OP_RD1, mover[m].path.b[step - 1], 0, 0, 0,
          empty_cell(), empty_cell(), 0);
  end;
end;

-- Write acknowledgments at the serialization point

-- End a step whose last write failed. The step keeps both lines, and the
-- mover its key lock and log line, until card memory has taken the failed
-- line, so that no copy outlives the log line that covers it.
procedure step_failed(m: mover_t; b: bucket_t; applied: boolean);
var r: request_t;
begin
  r := req[m];
  if RELEASE_BEFORE_REWRITE then
    -- The order before DR-29: answer at once and leave the line dirty
    phase[m] := MV_NONE;
    dequeue(m, r.l0);
    dequeue(m, r.l1);
    respond(m, ST_MEM_ERROR, applied);
  else
    rewrite_line[m] := b;
    rewrite_applied[m] := applied;
    clear_tries[m] := 0;
    post_write(b, W_REWRITE, m);
    phase[m] := MV_REWRITE;
  end;
end;

procedure move_ack(m: mover_t; kind: wkind_t; err: boolean);
var
  r: request_t;
  l: line_t;
begin
  r := req[m];
  switch phase[m]
  case MV_COPY:
    if kind != W_COPY then
      error "move step: unexpected acknowledgment while copying";
    end;
    if !err then
      clear_cell(buf[r.l0][r.s0]);
      post_write(r.l0, W_CLEAR, m);
      phase[m] := MV_CLEAR;
      clear_tries[m] := 0;
    else
      clear_cell(buf[r.l1][r.s1]);
      post_write(r.l1, W_RESTORE, m);
      phase[m] := MV_RESTORE;
    end;
  case MV_CLEAR:
    if kind != W_CLEAR then
      error "move step: unexpected acknowledgment while clearing";
    end;
    if !err then
      phase[m] := MV_NONE;
      undefine clear_tries[m];
      dequeue(m, r.l0);
      dequeue(m, r.l1);
      respond(m, ST_OK, true);
    elsif clear_tries[m] < CLEAR_RETRIES then
      clear_tries[m] := clear_tries[m] + 1;
      post_write(r.l0, W_CLEAR, m);
    elsif REVERT_COPY_FIRST then
      -- The order before DR-22: put the victim back and clear the copy
      buf[r.l0][r.s0] := r.cmp;
      clear_cell(buf[r.l1][r.s1]);
      post_write(r.l1, W_REVERT, m);
      phase[m] := MV_REVERT;
      undefine clear_tries[m];
    else
      -- Write the victim back to its source line, leaving the buffer as it
      -- is, and clear the copy only once that write is acknowledged
      l := buf[r.l0];
      l[r.s0] := r.cmp;
      post_data(r.l0, l, W_REVERT_SRC, m);
      phase[m] := MV_REVERT_SRC;
      undefine clear_tries[m];
    end;
  case MV_REVERT_SRC:
    if kind != W_REVERT_SRC then
      error "move step: unexpected acknowledgment while writing the victim back";
    end;
    if !err then
      -- Card memory holds the victim in its source slot again
      buf[r.l0][r.s0] := r.cmp;
      clear_cell(buf[r.l1][r.s1]);
      post_write(r.l1, W_REVERT, m);
      phase[m] := MV_REVERT;
    else
      -- The copy stays: the key is in its destination slot, and the source
      -- line, still clear in the buffer, must reach card memory
      step_failed(m, r.l0, true);
    end;
  case MV_REVERT, MV_RESTORE:
    if (phase[m] = MV_REVERT & kind != W_REVERT)
       | (phase[m] = MV_RESTORE & kind != W_RESTORE) then
      error "move step: unexpected acknowledgment while undoing";
    end;
    if err then
      step_failed(m, r.l1, false);
    else
      phase[m] := MV_NONE;
      dequeue(m, r.l0);
      dequeue(m, r.l1);
      respond(m, ST_MEM_ERROR, false);
    end;
  case MV_REWRITE:
    if kind != W_REWRITE then
      error "move step: unexpected acknowledgment while rewriting";
    end;
    if err & clear_tries[m] < CLEAR_RETRIES then
      clear_tries[m] := clear_tries[m] + 1;
      post_write(rewrite_line[m], W_REWRITE, m);
    else
      -- Card memory equals the buffer once a rewrite succeeds
      if !err then
        dirty[rewrite_line[m]] := false;
      end;
      phase[m] := MV_NONE;
      dequeue(m, r.l0);
      dequeue(m, r.l1);
      respond(m, ST_MEM_ERROR, rewrite_applied[m]);
      rsp[m].lost := err;
      undefine clear_tries[m];
      undefine rewrite_line[m];
      undefine rewrite_applied[m];
    end;
  else
    error "move step: acknowledgment with no step in progress";
  end;
end;

-- Ghost updates at execution

procedure ghost_apply(r: agent_t);
begin
  if r = HOST then
    host_val := req[r].new.val;
  elsif r = DEL then
    ins[DEL_KEY] := INS_NO;
  end;
end;

-- Quiet state

function quiet(): boolean;
begin
  return (forall m: mover_t do mover[m].st = M_DONE & logq[m].n = 0 end)
         & (host_st = H_DONE) & (del_st = D_DONE)
         & (forall r: agent_t do !req[r].busy & !rsp[r].valid end)
         & (forall b: bucket_t do wq[b].n = 0 & !dirty[b] end);
end;

-- Repair from the move log

procedure repair();
var
  p: path_t;
begin
  for m: mover_t do
    if logmem[m].valid then
      p := logmem[m].path;
      for i: step_t do
        if i < p.len then
          -- Step i + 1 moved the slot at node i into node i + 1
          if mem[p.b[i]][p.s[i]].key != 0
             & mem[p.b[i]][p.s[i]] = mem[p.b[i + 1]][p.s[i + 1]] then
            clear_cell(mem[p.b[i]][p.s[i]]);
          end;
        end;
      end;
      logmem[m].valid := false;
      undefine logmem[m].path;
    end;
  end;
end;

function logged_pair(b0: bucket_t; s0: slot_t; b1: bucket_t; s1: slot_t): boolean;
begin
  return exists m: mover_t do
    logmem[m].valid
    & exists i: step_t do
        i < logmem[m].path.len
        & ((logmem[m].path.b[i] = b0 & logmem[m].path.s[i] = s0
            & logmem[m].path.b[i + 1] = b1 & logmem[m].path.s[i + 1] = s1)
           | (logmem[m].path.b[i] = b1 & logmem[m].path.s[i] = s1
              & logmem[m].path.b[i + 1] = b0 & logmem[m].path.s[i + 1] = s0))
      end
  end;
end;

procedure check_reset_image();
var
  n: 0..NB*NS;
  fb: bucket_t;
  fs: slot_t;
  first: boolean;
begin
  for k: key_t do
    if k != 0 then
      n := count_mem(k);
      assert ins[k] != INS_YES | n > 0 | stash[k] "reset: an inserted key is absent from card memory";
      assert n <= 2 "reset: a key has more than two copies";
      if n = 2 then
        first := true;
        for b: bucket_t do
          for s: slot_t do
            if mem[b][s].key = k then
              if first then
                fb := b;
                fs := s;
                first := false;
              else
                assert mem[fb][fs] = mem[b][s] "reset: two copies of a key differ";
                assert fb != b & (fb = pair0(k) | fb = pair1(k))
                       & (b = pair0(k) | b = pair1(k))
                       "reset: two copies outside the key's own pair";
                assert logged_pair(fb, fs, b, s) "reset: a second copy that no move log line covers";
              end;
            end;
          end;
        end;
      end;
    end;
  end;
end;

startstate "table of four keys"
begin
  for b: bucket_t do
    for s: slot_t do
      clear_cell(buf[b][s]);
    end;
    dirty[b] := false;
    wq[b].n := 0;
    undefine wq[b].e;
    lq[b].n := 0;
    undefine lq[b].e;
  end;
  buf[0][0].key := 1;
  buf[0][1].key := 2;
  buf[1][0].key := 3;
  buf[1][1].key := 4;
  mem := buf;

  for k: key_t do
    stash[k] := false;
    keylock[k] := NA;
    if k >= 1 & k <= 4 then
      ins[k] := INS_YES;
    else
      ins[k] := INS_NO;
    end;
  end;

  for r: agent_t do
    undefine req[r];
    req[r].busy := false;
    req[r].exec := false;
    undefine rsp[r];
    rsp[r].valid := false;
  end;

  for m: mover_t do
    logmem[m].valid := false;
    undefine logmem[m].path;
    logq[m].n := 0;
    undefine logq[m].e;
    phase[m] := MV_NONE;
    undefine clear_tries[m];
    undefine rewrite_line[m];
    undefine rewrite_applied[m];
    undefine mover[m];
    mover[m].tries := 0;
    mover[m].has_path := false;
    keylock[mover_key(m)] := m;
    mover_pair_read(m);
  end;

  host_st := H_IDLE;
  host_ops := HOST_OPS;
  undefine host_slot;
  undefine host_line;
  undefine host_pos;
  del_st := D_IDLE;
  undefine del_cell;
  undefine del_slot;
  undefine del_copies;

  errors_left := ERRORS;
  resets_left := RESETS;
  del_result := DR_NONE;
  host_val := 0;
end;

-- Serialization point: execute a request at the head of its queues

-- A move step waits until its source line has no write in flight and is
-- clean, so a copy that reaches card memory matches the source there.
ruleset r: agent_t do
  rule "execute"
    req[r].busy & !req[r].exec
    & at_head(r, req[r].l0)
    & (!(req[r].op = OP_RD2 | req[r].op = OP_MOVE) | at_head(r, req[r].l1))
    & (req[r].op != OP_MOVE | MOVE_RUNS_DIRTY
       | (wq[req[r].l0].n = 0 & !dirty[req[r].l0]))
  ==>
  var
    o: request_t;
  begin
    o := req[r];
    switch o.op
    case OP_RD1:
      rsp[r].d0 := buf[o.l0];
      dequeue(r, o.l0);
      respond(r, ST_OK, false);
    case OP_RD2:
      if o.probe != 0 & ins[o.probe] != INS_NO then
        assert line_has(buf[o.l0], o.probe) | line_has(buf[o.l1], o.probe)
               "pair read misses a present key";
      end;
      rsp[r].d0 := buf[o.l0];
      rsp[r].d1 := buf[o.l1];
      dequeue(r, o.l0);
      dequeue(r, o.l1);
      respond(r, ST_OK, false);
    case OP_CAS, OP_HCAS:
      dequeue(r, o.l0);
      if buf[o.l0][o.s0] = o.cmp then
        buf[o.l0][o.s0] := o.new;
        ghost_apply(r);
        post_write(o.l0, W_OP, r);
        req[r].exec := true;
      else
        respond(r, ST_CMP_FAIL, false);
      end;
    case OP_KCC:
      dequeue(r, o.l0);
      if buf[o.l0][o.s0].key = o.cmp.key then
        clear_cell(buf[o.l0][o.s0]);
        ghost_apply(r);
        post_write(o.l0, W_OP, r);
        req[r].exec := true;
      else
        respond(r, ST_CMP_FAIL, false);
      end;
    case OP_MOVE:
      if buf[o.l0][o.s0] = o.cmp & buf[o.l1][o.s1].key = 0 then
        buf[o.l1][o.s1] := o.cmp;
        post_write(o.l1, W_COPY, r);
        phase[r] := MV_COPY;
        req[r].exec := true;
      else
        dequeue(r, o.l0);
        dequeue(r, o.l1);
        respond(r, ST_CMP_FAIL, false);
      end;
    end;
  end;
end;

-- Serialization point: take a write acknowledgment

procedure take_ack(b: bucket_t);
var
  w: write_t;
begin
  w := wq[b].e[0];
  for i: wpos_t do
    if i < wq[b].n - 1 then
      wq[b].e[i] := wq[b].e[i + 1];
    end;
  end;
  wq[b].n := wq[b].n - 1;
  undefine wq[b].e[wq[b].n];

  if w.err & wq[b].n = 0 then
    dirty[b] := true;
  end;

  switch w.kind
  case W_OP:
    if !req[w.owner].busy | !req[w.owner].exec then
      error "acknowledgment for a request that is not waiting";
    end;
    if w.err then
      respond(w.owner, ST_MEM_ERROR, true);
    else
      respond(w.owner, ST_OK, true);
    end;
  case W_BACK:
  else
    if w.owner > 1 then
      error "move acknowledgment for an agent that is not a mover";
    end;
    move_ack(w.owner, w.kind, w.err);
  end;
end;

ruleset b: bucket_t do
  rule "write acknowledgment"
    wq[b].n > 0 & wq[b].e[0].acked
  ==>
  begin
    take_ack(b);
  end;
end;

-- Card memory: apply the oldest write of a line

function oldest_unacked_is_move(b: bucket_t): boolean;
begin
  for i: wpos_t do
    if i < wq[b].n then
      if !wq[b].e[i].acked then
        return wq[b].e[i].kind != W_OP & wq[b].e[i].kind != W_BACK;
      end;
    end;
  end;
  return false;
end;

ruleset b: bucket_t; fail: boolean; lands: boolean do
  rule "memory write"
    wq[b].n > 0 & !wq[b].e[wq[b].n - 1].acked
    & (!fail | errors_left > 0)
    & (!fail | !MOVE_ERRORS_ONLY | oldest_unacked_is_move(b))
    & (lands | fail)
    & (!fail | !lands | SLVERR_MAY_APPLY)
  ==>
  var i: wlen_t;
  begin
    i := 0;
    while wq[b].e[i].acked do
      i := i + 1;
    end;
    if lands then
      mem[b] := wq[b].e[i].data;
    end;
    if fail then
      errors_left := errors_left - 1;
    end;
    wq[b].e[i].acked := true;
    wq[b].e[i].err := fail;
    if ACK_WITH_WRITE & i = 0 then
      take_ack(b);
    end;
  end;
end;

-- Serialization point: rewrite a dirty line

-- A line held by a move step is written only by the step, because a rewrite
-- that lands would clear the source before the step decides to revert.
ruleset b: bucket_t do
  rule "rewrite dirty line"
    dirty[b] & wq[b].n < WQ
    & (!(lq[b].n > 0 & req[lq[b].e[0]].exec) | DIRTY_REWRITE_ANYTIME)
  ==>
  begin
    dirty[b] := false;
    post_write(b, W_BACK, 0);
  end;
end;

-- Move log in card memory

ruleset m: mover_t; fail: boolean do
  rule "memory log write"
    logq[m].n > 0 & !logq[m].e[logq[m].n - 1].acked
    & (!fail | errors_left > 0 & !MOVE_ERRORS_ONLY)
  ==>
  var i: 0..2;
  begin
    i := 0;
    while logq[m].e[i].acked do
      i := i + 1;
    end;
    if !fail then
      logmem[m] := logq[m].e[i].rec;
    else
      errors_left := errors_left - 1;
    end;
    logq[m].e[i].acked := true;
    logq[m].e[i].err := fail;
  end;
end;

ruleset m: mover_t do
  rule "log acknowledgment"
    logq[m].n > 0 & logq[m].e[0].acked
  ==>
  var
    w: log_write_t;
  begin
    w := logq[m].e[0];
    logq[m].e[0] := logq[m].e[1];
    undefine logq[m].e[1];
    logq[m].n := logq[m].n - 1;
    if w.wait then
      if mover[m].st != M_LOG then
        error "log acknowledgment that the mover does not expect";
      end;
      if w.err then
        -- No step has been taken, so the path is abandoned as a retry
        mover_abandon(m);
      else
        mover[m].step := mover[m].path.len;
        mover_next_step(m);
      end;
    end;
  end;
end;

-- Mover: insert of KEY_A or KEY_B

ruleset m: mover_t do
  rule "mover response"
    rsp[m].valid
  ==>
  var
    k: key_t;
    d: response_t;
    c: cell_t;
    step: step_t;
    free_line: bucket_t;
    free_pos: slot_t;
    free_found: boolean;
    new: cell_t;
  begin
    d := rsp[m];
    undefine rsp[m];
    rsp[m].valid := false;
    k := mover_key(m);
    switch mover[m].st
    case M_PAIR:
      free_found := false;
      if line_has(d.d0, k) | line_has(d.d1, k) then
        mover_end(m);
      else
        for s: slot_t do
          if !free_found & d.d0[s].key = 0 then
            free_found := true;
            free_line := pair0(k);
            free_pos := s;
          end;
        end;
        for s: slot_t do
          if !free_found & d.d1[s].key = 0 then
            free_found := true;
            free_line := pair1(k);
            free_pos := s;
          end;
        end;
        if free_found then
          new.key := k;
          new.val := 0;
          mover[m].st := M_CAS;
          issue(m, OP_CAS, free_line, free_pos, 0, 0, empty_cell(), new, 0);
        else
          mover[m].st := M_SEARCH;
        end;
      end;
    case M_READ:
      step := mover[m].step;
      c := d.d0[mover[m].path.s[step - 1]];
      if c.key = 0
         | other_bucket(c.key, mover[m].path.b[step - 1]) != mover[m].path.b[step]
         | keylock[c.key] != NA then
        mover_abandon(m);
      else
        keylock[c.key] := m;
        mover[m].st := M_MOVE;
        issue(m, OP_MOVE, mover[m].path.b[step - 1], mover[m].path.s[step - 1],
              mover[m].path.b[step], mover[m].path.s[step], c, empty_cell(), 0);
      end;
    case M_MOVE:
      step := mover[m].step;
      -- The victim is the key the step was sent with
      for x: key_t do
        if x != 0 & keylock[x] = m & x != k then
          keylock[x] := NA;
        end;
      end;
      switch d.st
      case ST_OK:
        mover[m].step := step - 1;
        mover_next_step(m);
      case ST_CMP_FAIL:
        mover_abandon(m);
      case ST_MEM_ERROR:
        -- A line that was never rewritten leaves its log line valid
        if d.lost then
          mover[m].has_path := false;
        end;
        mover_end(m);
      end;
    case M_CAS:
      switch d.st
      case ST_OK:
        ins[k] := INS_YES;
        mover_end(m);
      case ST_CMP_FAIL:
        mover_abandon(m);
      case ST_MEM_ERROR:
        ins[k] := INS_BUF;
        mover_end(m);
      end;
    else
      error "mover: response it does not expect";
    end;
  end;

  rule "mover search"
    mover[m].st = M_SEARCH & !req[m].busy
  ==>
  begin
    search(m);
    if !mover[m].has_path then
      mover_abandon(m);
    elsif mover[m].path.len = 0 then
      mover[m].has_path := false;
      mover[m].step := 0;
      mover_next_step(m);
    else
      mover[m].st := M_LOG;
      post_log(m, true, true);
    end;
  end;
end;

-- Host agent: READ2 of a key's pair, then CAS on its value

rule "host read2"
  host_st = H_IDLE & host_ops > 0 & !req[HOST].busy & !rsp[HOST].valid
==>
begin
  host_st := H_READ;
  issue(HOST, OP_RD2, pair0(HOST_KEY), 0, pair1(HOST_KEY), 0,
        empty_cell(), empty_cell(), HOST_KEY);
end;

rule "host response"
  rsp[HOST].valid
==>
var
  d: response_t;
  found: boolean;
  new: cell_t;
begin
  d := rsp[HOST];
  undefine rsp[HOST];
  rsp[HOST].valid := false;
  switch host_st
  case H_READ:
    found := false;
    for s: slot_t do
      if !found & d.d0[s].key = HOST_KEY then
        found := true;
        host_line := pair0(HOST_KEY);
        host_pos := s;
        host_slot := d.d0[s];
      end;
    end;
    for s: slot_t do
      if !found & d.d1[s].key = HOST_KEY then
        found := true;
        host_line := pair1(HOST_KEY);
        host_pos := s;
        host_slot := d.d1[s];
      end;
    end;
    if found then
      new.key := HOST_KEY;
      new.val := 1 - host_slot.val;
      host_st := H_CAS;
      issue(HOST, OP_HCAS, host_line, host_pos, 0, 0, host_slot, new, 0);
      undefine host_slot;
      undefine host_line;
      undefine host_pos;
    else
      host_ops := host_ops - 1;
      host_st := (host_ops = 0) ? H_DONE : H_IDLE;
    end;
  case H_CAS:
    host_ops := host_ops - 1;
    host_st := (host_ops = 0) ? H_DONE : H_IDLE;
  else
    error "host: response it does not expect";
  end;
end;

-- Delete agent: waits for the key lock, then clears every copy

rule "delete start"
  del_st = D_IDLE & keylock[DEL_KEY] = NA & !req[DEL].busy & !rsp[DEL].valid
==>
begin
  keylock[DEL_KEY] := DEL;
  del_st := D_READ;
  issue(DEL, OP_RD2, pair0(DEL_KEY), 0, pair1(DEL_KEY), 0,
        empty_cell(), empty_cell(), DEL_KEY);
end;

rule "delete response"
  rsp[DEL].valid
==>
var
  d: response_t;
  c: cell_t;
begin
  d := rsp[DEL];
  undefine rsp[DEL];
  rsp[DEL].valid := false;
  switch del_st
  case D_READ:
    del_copies := 0;
    for s: slot_t do
      if d.d0[s].key = DEL_KEY then
        del_cell[del_copies] := pair0(DEL_KEY);
        del_slot[del_copies] := s;
        del_copies := del_copies + 1;
      end;
    end;
    for s: slot_t do
      if d.d1[s].key = DEL_KEY then
        del_cell[del_copies] := pair1(DEL_KEY);
        del_slot[del_copies] := s;
        del_copies := del_copies + 1;
      end;
    end;
    if del_copies = 0 then
      del_st := D_DONE;
      keylock[DEL_KEY] := NA;
      undefine del_copies;
    else
      c.key := DEL_KEY;
      c.val := 0;
      del_copies := del_copies - 1;
      del_st := D_KCC;
      issue(DEL, OP_KCC, del_cell[del_copies], del_slot[del_copies], 0, 0,
            c, empty_cell(), 0);
    end;
  case D_KCC:
    if d.st = ST_MEM_ERROR then
      del_result := DR_ERROR;
    elsif d.st = ST_OK & del_result = DR_NONE then
      del_result := DR_OK;
    end;
    if del_copies > 0 then
      c.key := DEL_KEY;
      c.val := 0;
      del_copies := del_copies - 1;
      issue(DEL, OP_KCC, del_cell[del_copies], del_slot[del_copies], 0, 0,
            c, empty_cell(), 0);
    else
      del_st := D_DONE;
      keylock[DEL_KEY] := NA;
      undefine del_cell;
      undefine del_slot;
      undefine del_copies;
    end;
  else
    error "delete: response it does not expect";
  end;
end;

-- Reset that can cut a move step

rule "reset"
  resets_left > 0
==>
var
  n: 0..NB*NS;
begin
  resets_left := resets_left - 1;

  -- Drop writes that have not reached card memory
  for b: bucket_t do
    wq[b].n := 0;
    undefine wq[b].e;
    dirty[b] := false;
    lq[b].n := 0;
    undefine lq[b].e;
  end;
  for m: mover_t do
    logq[m].n := 0;
    undefine logq[m].e;
  end;

  check_reset_image();
  repair();

  -- Check the repaired image
  for k: key_t do
    if k != 0 then
      n := count_mem(k);
      assert n <= 1 "repair leaves a key in two slots";
      assert ins[k] != INS_YES | n = 1 | stash[k] "repair loses an inserted key";
      assert k != DEL_KEY | del_result != DR_OK | n = 0 "a deleted key is back after reset";
      if n = 1 | stash[k] then
        ins[k] := INS_YES;
      else
        ins[k] := INS_NO;
      end;
    end;
  end;

  -- Restart from card memory with every table line refilled
  buf := mem;
  for r: agent_t do
    undefine req[r];
    req[r].busy := false;
    req[r].exec := false;
    undefine rsp[r];
    rsp[r].valid := false;
  end;
  for k: key_t do
    keylock[k] := NA;
  end;
  for m: mover_t do
    phase[m] := MV_NONE;
    undefine clear_tries[m];
    undefine rewrite_line[m];
    undefine rewrite_applied[m];
    undefine mover[m];
    mover[m].st := M_DONE;
    mover[m].has_path := false;
  end;

  if host_st != H_DONE then
    host_st := H_IDLE;
    undefine host_slot;
    undefine host_line;
    undefine host_pos;
  end;
  for b: bucket_t do
    for s: slot_t do
      if buf[b][s].key = HOST_KEY then
        host_val := buf[b][s].val;
      end;
    end;
  end;
  if del_st != D_DONE then
    del_st := D_IDLE;
    undefine del_cell;
    undefine del_slot;
    undefine del_copies;
  end;
end;

-- Properties

invariant "buffer and card memory hold every inserted key"
  table_ok();

invariant "line queues agree on arrival order"
  orders_agree();

invariant "quiet: every key in exactly one slot and memory equals the buffer"
  !quiet()
  | ((forall b: bucket_t do buf[b] = mem[b] end)
     & (forall k: key_t do
          k = 0
          | (ins[k] = INS_NO & count_buf(k) = 0)
          | (ins[k] != INS_NO & stash[k] & count_buf(k) = 0)
          | (ins[k] != INS_NO & !stash[k] & count_buf(k) = 1)
        end));

liveness "every run quiets"
  quiet();

-- Cases of DR-22 that a run with enough errors must reach. A run with too
-- few errors, or without applied SLVERRs, has them hit in its first state.

cover "a revert starts with the source cleared in card memory"
  !SLVERR_MAY_APPLY | REVERT_COPY_FIRST | ERRORS < CLEAR_RETRIES + 1
  | (exists m: mover_t do
       phase[m] = MV_REVERT_SRC & mem[req[m].l0][req[m].s0].key = 0
     end);

cover "the revert's write of the source fails and the step stays made"
  REVERT_COPY_FIRST | ERRORS < CLEAR_RETRIES + 2
  | (exists m: mover_t do
       rsp[m].valid & mover[m].st = M_MOVE & rsp[m].st = ST_MEM_ERROR & rsp[m].applied
     end);
