// Tests of later design review rows

// Half of the 64-command fetch buffer of the microarchitecture is 32
localparam int BUFFER_SHARE = 32;

// Count the commands of queue 0 from a slot on whose lines have been requested
function automatic int share_count(int first, int count);
  int seen;
  seen = 0;
  for (int s = first; s < first + count; s++) if (share_slot_read.exists(s % (1 << SQ_LOG2))) seen++;
  return seen;
endfunction

// Fetch buffer share of one queue
task automatic test_queue_share();
  sch_case_key keys[$];
  sch_case_key pointer_keys[$];
  sch_case_key held;
  bit [31:0] id;
  bit [31:0] first_id;
  bit [31:0] earlier[$];
  bit [31:0] later[$];
  bit [31:0] fenced;
  bit [31:0] data;
  bit [1:0] resp;
  bit [41:0] record;
  bit ok;
  int fence_slot;
  int most;
  int worst_excess;
  int others_left;
  int earlier_left;
  longint others_done;
  longint fenced_done;
  longint window_end;
  bit busy_idle;
  start_queue_test("queue_share");
  share_slot_read.delete();
  share_watch = 0;
  keys_of("ops", 0, keys);
  keys_of("ops", 1, pointer_keys);
  held = pointer_keys[0];
  write_records(1);
  enable_table(0);
  enable_table(1);
  for (int q = 0; q < QUEUES; q++) enable_queue(q);

  // Fill both tables
  for (int i = 0; i < 64; i++) submit(i % QUEUES, OP_INSERT, 0, 8, keys[i].key, keys[i].value, 0, id);
  submit(1, OP_INSERT, 1, held.length, held.key, held.value, 0, id);
  for (int q = 0; q < QUEUES; q++) ring(q);
  wait_idle(20000, ok);

  // Hold the record read of the first lookup, then queue the fence behind it
  record = held.value[47:6];
  u_mem.hold_reads(record, 0);
  share_watch = 1;
  submit(0, OP_LOOKUP, 1, held.length, held.key, 0, 0, id);
  first_id = id;
  earlier.push_back(id);
  for (int i = 1; i < 7; i++) begin
    submit(0, OP_LOOKUP, 0, 8, keys[QUEUES*(i%4)+2].key, 0, 0, id);
    earlier.push_back(id);
  end
  fence_slot = sq_tail[0];
  submit(0, OP_LOOKUP, 0, 8, keys[QUEUES].key, 0, 1, id);
  fenced = id;
  for (int i = 0; i < 60; i++) begin
    submit(0, OP_LOOKUP, 0, 8, keys[QUEUES*(i%4)+16].key, 0, 0, id);
    later.push_back(id);
  end
  ring(0);

  // Run other queues while queue 0 waits
  for (int q = 2; q < QUEUES; q++) begin
    for (int i = 0; i < 6; i++) submit(q, OP_LOOKUP, 0, 8, keys[q+QUEUES*(i%4)].key, 0, 0, id);
    ring(q);
  end

  // Check the share and the queue registers while the record read is held
  most = 0;
  busy_idle = 0;
  worst_excess = 0;
  others_done = 0;
  fenced_done = 0;
  window_end = 0;
  last_progress = cycle;
  while (pending.size() != 0 && cycle - last_progress < 40000) begin
    int drained;
    int inflight;
    int fetched;

    // Leave the register port free for the queue poller between reads
    repeat (32) @(posedge clk);
    drained = completed[0];
    u_reg.read(qreg(0, SCH_REG_Q_STATUS), data, resp);
    inflight = int'(data[SCH_REG_QSTATUS_INFLIGHT_LSB+:SCH_REG_QSTATUS_INFLIGHT_W]);
    u_reg.read(qreg(0, SCH_REG_Q_SQ_HEAD), data, resp);
    fetched = int'(data[15:0]);
    if (inflight - (fetched - drained) > worst_excess) worst_excess = inflight - (fetched - drained);
    if (pending.exists(fenced)) begin
      u_reg.read(SCH_REG_STATUS, data, resp);
      if (data[SCH_REG_STATUS_IDLE]) busy_idle = 1;
    end

    // Count the fenced command and those after it only while the hold is on
    if (window_end == 0) begin
      if (share_count(fence_slot, 61) > most) most = share_count(fence_slot, 61);
      if (!pending.exists(first_id))
        dv_error("the lookup with the held record read completed while the read was held");
    end
    others_left = 0;
    foreach (pending[i]) if (pending[i].queue >= 2) others_left++;
    if (others_left == 0 && others_done == 0) others_done = cycle;
    if (!pending.exists(fenced) && fenced_done == 0) fenced_done = cycle;

    // Release the record once the other queues and the free earlier lookups are done, and
    // queue 0 has had time to fetch
    earlier_left = 0;
    foreach (earlier[i]) if (i != 0 && pending.exists(earlier[i])) earlier_left++;
    if (window_end == 0 && others_done != 0 && earlier_left == 0 && cycle - others_done > 3000)
    begin
      $display("  queue 0 asked for %0d commands at or past its fence while it was held", most);
      u_mem.end_holds();
      window_end = cycle;
    end
  end
  u_mem.end_holds();
  share_watch = 0;
  wait_idle(1000, ok);
  if (window_end == 0) dv_error("the record read was never released");
  if (busy_idle) dv_error("STATUS.IDLE set while queue 0 had commands in flight");
  repeat (600) @(posedge clk);
  u_reg.read_expect(SCH_REG_STATUS, 32'h1 << SCH_REG_STATUS_IDLE, 32'h1 << SCH_REG_STATUS_IDLE);
  u_reg.read_expect(qreg(0, SCH_REG_Q_STATUS), 32'h1 << SCH_REG_QSTATUS_IDLE,
                    32'h1 << SCH_REG_QSTATUS_IDLE);
  $display("  others done at %0d, fenced at %0d, hold ended at %0d", others_done, fenced_done,
           window_end);
  if (most > BUFFER_SHARE)
    dv_error($sformatf("queue 0 held %0d fetched commands, more than half of the buffer (%0d)",
                       most, BUFFER_SHARE));
  if (worst_excess > 0)
    dv_error($sformatf("Q_STATUS.INFLIGHT exceeded the commands passed by SQ_HEAD less those completed by %0d",
                       worst_excess));
  if (others_done == 0 || fenced_done == 0 || others_done > fenced_done)
    dv_error("other queues did not finish while queue 0 waited at its fence");

  // Check the fence in CQ order
  begin
    int position[bit [31:0]];
    foreach (completion_log[i]) position[completion_log[i]] = i;
    foreach (earlier[i]) begin
      if (!position.exists(earlier[i]) || !position.exists(fenced)) continue;
      if (position[earlier[i]] > position[fenced])
        dv_error($sformatf("id 0x%0h completed after the fenced id 0x%0h", earlier[i], fenced));
      foreach (later[j])
        if (position.exists(later[j]) && position[later[j]] < position[earlier[i]])
          dv_error($sformatf("id 0x%0h after the fence completed before id 0x%0h", later[j],
                             earlier[i]));
    end
  end
  end_queue_test("queue_share");
endtask

// Read SQ_HEAD and Q_STATUS.INFLIGHT of a queue and compare them with exact values
task automatic expect_sq_head(int queue, int head, int inflight, string when);
  bit [31:0] data;
  bit [1:0] resp;
  u_reg.read(qreg(queue, SCH_REG_Q_SQ_HEAD), data, resp);
  if (resp != 0 || data[15:0] != 16'(head))
    dv_error($sformatf("%s: SQ_HEAD reads %0d (response %0d), expected %0d", when, data[15:0],
                       resp, head));
  u_reg.read(qreg(queue, SCH_REG_Q_STATUS), data, resp);
  if (resp != 0 ||
      data[SCH_REG_QSTATUS_INFLIGHT_LSB+:SCH_REG_QSTATUS_INFLIGHT_W] != SCH_REG_QSTATUS_INFLIGHT_W'(inflight))
    dv_error($sformatf("%s: Q_STATUS.INFLIGHT reads %0d (response %0d), expected %0d", when,
                       data[SCH_REG_QSTATUS_INFLIGHT_LSB+:SCH_REG_QSTATUS_INFLIGHT_W], resp,
                       inflight));
  $display("  %s: SQ_HEAD %0d, INFLIGHT %0d checked", when, head, inflight);
endtask

// Wait until every line of a list has a held read
task automatic wait_reads_held(bit [41:0] first, int count, int timeout, output bit seen);
  int waited;
  waited = 0;
  do begin
    seen = 1;
    for (int i = 0; i < count; i++) if (u_mem.held_reads(first + 42'(i)) == 0) seen = 0;
    if (!seen) @(posedge clk);
    waited++;
  end while (!seen && waited < timeout);
endtask

// SQ_HEAD and INFLIGHT with held SQ reads
task automatic test_sq_head_held();
  localparam int QUEUE = 3;
  sch_case_key keys[$];
  sch_case_key pointer_keys[$];
  sch_case_key held;
  bit [31:0] id;
  bit [31:0] lookups[2];
  bit [41:0] sq_line;
  bit [41:0] record;
  bit [31:0] data;
  bit [1:0] resp;
  bit seen;
  bit ok;
  int waited;
  start_queue_test("sq_head_held");
  keys_of("ops", 0, keys);
  keys_of("ops", 1, pointer_keys);
  held = pointer_keys[QUEUE];
  write_records(1);
  enable_table(0);
  enable_table(1);
  enable_queue(QUEUE, 4);
  submit(QUEUE, OP_INSERT, 1, held.length, held.key, held.value, 0, id);
  for (int i = 0; i < 2; i++)
    submit(QUEUE, OP_INSERT, 0, 8, keys[QUEUE+QUEUES*i].key, keys[QUEUE+QUEUES*i].value, 0, id);
  ring(QUEUE);
  wait_idle(20000, ok);
  expect_sq_head(QUEUE, 3, 0, "after three inserts");

  // Hold the four SQ slots from 3 on, and the record read of the key
  sq_line = line_of(sq_base(QUEUE)) + 42'(2 * sq_tail[QUEUE]);
  for (int i = 0; i < 8; i++) u_mem.hold_reads(sq_line + 42'(i), 0);
  record = held.value[47:6];
  u_mem.hold_reads(record, 1);
  submit(QUEUE, OP_LOOKUP, 1, held.length, held.key, 0, 0, lookups[0]);
  submit(QUEUE, OP_LOOKUP, 1, held.length, held.key, 0, 0, lookups[1]);
  for (int i = 0; i < 2; i++) submit(QUEUE, OP_LOOKUP, 0, 8, keys[QUEUE+QUEUES*i].key, 0, 0, id);
  ring(QUEUE);
  wait_reads_held(sq_line, 8, 3000, seen);
  if (!seen) dv_error("the block did not read the four new commands");
  repeat (300) @(posedge clk);
  expect_sq_head(QUEUE, 3, 0, "every SQ read held");

  // Let the second command arrive before the first
  u_mem.release_reads(sq_line + 2);
  u_mem.release_reads(sq_line + 3);
  repeat (400) @(posedge clk);
  expect_sq_head(QUEUE, 3, 0, "second command arrived, first held");

  // Let the first arrive; both wait at the record read
  u_mem.release_reads(sq_line);
  u_mem.release_reads(sq_line + 1);
  waited = 0;
  do begin
    repeat (16) @(posedge clk);
    waited += 16;
    u_reg.read(qreg(QUEUE, SCH_REG_Q_SQ_HEAD), data, resp);
  end while (data[15:0] != 16'd5 && waited < 2000);
  repeat (300) @(posedge clk);
  expect_sq_head(QUEUE, 5, 2, "two commands arrived, record held");
  if (u_mem.held_reads(record) == 0) dv_error("the lookup never asked for its record");

  // Let the record go, then the last two commands
  u_mem.release_reads(record);
  waited = 0;
  while ((pending.exists(lookups[0]) || pending.exists(lookups[1])) && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000) dv_error("the two lookups did not complete after their record came back");
  expect_sq_head(QUEUE, 5, 0, "two commands completed, two held");
  u_mem.end_holds();
  wait_idle(20000, ok);
  repeat (600) @(posedge clk);
  expect_sq_head(QUEUE, 7, 0, "every command completed");
  u_reg.read_expect(qreg(QUEUE, SCH_REG_Q_STATUS), 32'h1 << SCH_REG_QSTATUS_IDLE,
                    32'h1 << SCH_REG_QSTATUS_IDLE);
  end_queue_test("sq_head_held");
endtask

// Issue a far request without waiting for its response
task automatic far_post(bit [5:0] tag, bit [2:0] op, bit [47:0] addr0, bit [47:0] addr1,
                        bit [127:0] swp);
  fork
    begin
      far_beat_t got[$];
      u_host.far(tag, op, addr0, addr1, '0, swp, got);
      far_got[tag] = got;
    end
  join_none
endtask

// Bounds of a CAS64 on a held set and a READ2 behind it
localparam int BOUND_FULL_SET = 1744;
localparam int BOUND_PAIR = 992;
localparam int CHAIN_FAA = 4;
localparam int CHAIN_CAS_TAG = 8 * CHAIN_FAA;
localparam int CHAIN_PAIR_TAG = CHAIN_CAS_TAG + 1;

// Host load streams beside the chain
bit chain_stop = 0;
int chain_streams = 0;
int chain_loads = 0;
bit [47:0] chain_addr[8];
line_data_t chain_start[8];

// Load one line of the set over and over until told to stop. Word 0 must be one of the values
// the line's FAA64s leave, and the rest of the line unchanged.
task automatic chain_load_stream(int k);
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;
  chain_streams++;
  while (!chain_stop) begin
    bit known;
    u_host.load(chain_addr[k], 8'(100 + k), data, resp, poison);
    chain_loads++;
    known = 0;
    for (int j = 0; j <= CHAIN_FAA; j++) if (data[63:0] == chain_start[k][63:0] + 64'(j * (k + 1))) known = 1;
    if (resp != 0 || poison || !known || data[511:64] != chain_start[k][511:64])
      dv_error($sformatf("host load of set line %0d: response %0d poison %0d word 0 %0h", k, resp,
                         poison, data[63:0]));
  end
  chain_streams--;
endtask

task automatic test_far_bound_chain();
  line_data_t contents[bit [41:0]];
  bit [47:0] base;
  bit [47:0] cas_addr;
  bit [47:0] pair_addr[2];
  int accepted;
  int worst_cas;
  int worst_pair;
  start_queue_test("far_bound_chain");
  u_mem.set_latency(120, 120);
  worst_cas  = 0;
  worst_pair = 0;
  for (int round = 0; round < 4; round++) begin
    int waited;
    bit loading;

    // Give every line of the round its own contents
    base = SCRATCH + 48'(64 * 32 * 16 * round) + 48'(64 * round);
    contents.delete();
    for (int k = 0; k < 9; k++) contents[line_of(base + 48'(64 * 32 * k))] = {16{$urandom}};
    pair_addr[0] = base + 48'(64 * 5);
    pair_addr[1] = base + 48'(64 * 9);
    contents[line_of(pair_addr[0])] = {16{$urandom}};
    contents[line_of(pair_addr[1])] = {16{$urandom}};
    foreach (contents[line]) u_mem.backdoor_write(line, contents[line]);
    for (int t = 0; t < 64; t++) begin
      far_got[t].delete();
      far_accepted_at[t] = -1;
      far_answered_at[t] = -1;
    end

    // Occupy the eight ways of the set
    for (int n = 0; n < CHAIN_FAA; n++) begin
      for (int k = 0; k < 8; k++) begin
        far_post(6'(8 * n + k), FAR_FAA64, base + 48'(64 * 32 * k), '0, 128'(k + 1));
        @(posedge clk);
      end
    end
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      accepted = 0;
      for (int t = 0; t < CHAIN_CAS_TAG; t++) if (far_accepted_at[t] >= 0) accepted++;
    end while (accepted < CHAIN_CAS_TAG && waited < 4000);
    if (accepted < CHAIN_CAS_TAG)
      dv_error($sformatf("round %0d: only %0d FAA64 accepted", round, accepted));

    // From round 2 on, keep host loads going on the eight lines while the CAS64 waits
    loading = round >= 2;
    chain_stop = 0;
    chain_loads = 0;
    if (loading) begin
      for (int k = 0; k < 8; k++) begin
        chain_addr[k]  = base + 48'(64 * 32 * k);
        chain_start[k] = contents[line_of(chain_addr[k])];
      end
      for (int k = 0; k < 8; k++) begin
        fork
          automatic int stream = k;
          chain_load_stream(stream);
        join_none
      end
    end

    // A ninth line of the set, and the pair right behind it
    cas_addr = base + 48'(64 * 32 * 8) + 48'(8);
    far_post(6'(CHAIN_CAS_TAG), FAR_CAS64, cas_addr, '0, 128'(64'hC0DE_0000 + 64'(round)));
    @(posedge clk);
    far_post(6'(CHAIN_PAIR_TAG), FAR_READ2, pair_addr[0], pair_addr[1], '0);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      accepted = 0;
      for (int t = 0; t <= CHAIN_PAIR_TAG; t++) if (far_got[t].size() != 0) accepted++;
    end while (accepted <= CHAIN_PAIR_TAG && waited < 20000);
    chain_stop = 1;
    waited = 0;
    while (chain_streams != 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end

    // Each line's FAA64s return the old words of a chain of additions, in acceptance order
    for (int k = 0; k < 8; k++) begin
      bit [63:0] start;
      int order[$];
      start = contents[line_of(base+48'(64*32*k))][63:0];
      for (int n = 0; n < CHAIN_FAA; n++) order.push_back(8 * n + k);
      order.sort() with (far_accepted_at[item]);
      foreach (order[j]) begin
        bit [63:0] old;
        int tag;
        tag = order[j];
        old = start + 64'(j * (k + 1));
        if (far_got[tag].size() != 1 || far_got[tag][0].status != FAR_OK ||
            !far_got[tag][0].applied || far_got[tag][0].data != 512'(old))
          dv_error($sformatf("round %0d FAA64 tag %0d: %0d beats, status %0d, old word %0h, expected %0h",
                             round, tag, far_got[tag].size(),
                             far_got[tag].size() ? far_got[tag][0].status : 0,
                             far_got[tag].size() ? far_got[tag][0].data[63:0] : 0, old));
      end
    end
    if (far_got[CHAIN_CAS_TAG].size() != 1 || far_got[CHAIN_CAS_TAG][0].status != FAR_CMP_FAIL ||
        far_got[CHAIN_CAS_TAG][0].applied ||
        far_got[CHAIN_CAS_TAG][0].data != 512'(contents[line_of(cas_addr)][127:64]))
      dv_error($sformatf("round %0d CAS64: %0d beats, expected CMP_FAIL with old word %0h", round,
                         far_got[CHAIN_CAS_TAG].size(), contents[line_of(cas_addr)][127:64]));
    if (far_got[CHAIN_PAIR_TAG].size() != 2 || far_got[CHAIN_PAIR_TAG][0].status != FAR_OK ||
        far_got[CHAIN_PAIR_TAG][1].status != FAR_OK || far_got[CHAIN_PAIR_TAG][0].applied ||
        far_got[CHAIN_PAIR_TAG][1].applied || far_got[CHAIN_PAIR_TAG][0].last ||
        !far_got[CHAIN_PAIR_TAG][1].last ||
        far_got[CHAIN_PAIR_TAG][0].data != contents[line_of(pair_addr[0])] ||
        far_got[CHAIN_PAIR_TAG][1].data != contents[line_of(pair_addr[1])])
      dv_error($sformatf("round %0d READ2: %0d beats, or a beat with the wrong status or data",
                         round, far_got[CHAIN_PAIR_TAG].size()));

    // Bounds from acceptance to the last beat
    $display("  round %0d: CAS64 answered after %0d cycles, READ2 after %0d, %0d host loads",
             round, far_answered_at[CHAIN_CAS_TAG] - far_accepted_at[CHAIN_CAS_TAG],
             far_answered_at[CHAIN_PAIR_TAG] - far_accepted_at[CHAIN_PAIR_TAG], chain_loads);
    if (far_answered_at[CHAIN_CAS_TAG] - far_accepted_at[CHAIN_CAS_TAG] > worst_cas)
      worst_cas = int'(far_answered_at[CHAIN_CAS_TAG] - far_accepted_at[CHAIN_CAS_TAG]);
    if (far_answered_at[CHAIN_PAIR_TAG] - far_accepted_at[CHAIN_PAIR_TAG] > worst_pair)
      worst_pair = int'(far_answered_at[CHAIN_PAIR_TAG] - far_accepted_at[CHAIN_PAIR_TAG]);
  end
  if (worst_cas > BOUND_FULL_SET)
    dv_error($sformatf("CAS64 to a full set answered after %0d cycles, bound %0d", worst_cas,
                       BOUND_FULL_SET));
  if (worst_pair > BOUND_FULL_SET + BOUND_PAIR)
    dv_error($sformatf("READ2 behind it answered after %0d cycles, bound %0d", worst_pair,
                       BOUND_FULL_SET + BOUND_PAIR));
  end_queue_test("far_bound_chain");
endtask

// Budget edge images of path table 0, read into the path keys once
bit budget_loaded = 0;

task automatic budget_load();
  table_setup_t saved[TABLES];
  int first;
  string file;
  path_load();
  if (budget_loaded) return;
  if (!$value$plusargs("BUDGET_CASES=%s", file)) file = "dv/tests/cases/budget_cases.txt";
  saved = setups;
  first = case_keys.size();
  load_cases(file);
  while (case_keys.size() > first) path_keys.push_front(case_keys.pop_back());
  setups = saved;
  budget_loaded = 1;
endtask

// One insert on a quiet budget image. The model's verdict must be the one the image was drawn
// for, and the search must read exactly the starting buckets and BUDGET nodes.
task automatic budget_case(string name, string group, int budget, path_verdict_e drawn,
                           int drawn_kicks);
  localparam int NUMBER = 0;
  sch_case_key target[$];
  sch_case_key none[$];
  sch_case_key key;
  sch_path_image prior;
  path_verdict_e verdict;
  int expected_kicks;
  int kicks[9];
  int lookups;
  int table_reads;
  bit [31:0] id;
  bit [7:0] status;
  bit ok;
  path_start(name);
  path_place(group, NUMBER);
  path_group({group, "new"}, target);
  key = target[0];
  path_images[NUMBER].add_key(key);
  prior = path_read_image(NUMBER, path_images[NUMBER]);
  verdict = prior.verdict(key.primary, key.alternate, 8, budget, expected_kicks);
  $display("  budget %0d: model expects %s (nearest room at %0d kicks)", budget, verdict.name(),
           expected_kicks);
  if (verdict != drawn || (drawn == PATH_FOUND && expected_kicks != drawn_kicks))
    dv_error($sformatf("image %s gives %s at %0d kicks, drawn for %s at %0d", group,
                       verdict.name(), expected_kicks, drawn.name(), drawn_kicks));
  enable_table(NUMBER, 8, budget, 0);
  for (int q = 0; q < 4; q++) enable_queue(q);

  path_reads.delete();
  submit(0, OP_INSERT, NUMBER, key.length, key.key, key.value, 0, id);
  pending[id].allowed = drawn == PATH_FOUND ? st(ST_INSERTED) : st(ST_INSERTED_STASH);
  ring(0);
  wait_idle(40000, ok);
  if (!ok) begin
    path_end(name);
    return;
  end
  status = last_status[id];
  $display("  insert: %s with %0d kicks", status_name(status), last_kicks[id]);

  // Distinct bucket lines read by the search and the move
  table_reads = 0;
  foreach (path_reads[line])
  if (line >= path_bucket_line(NUMBER, 0) && line < path_bucket_line(NUMBER, prior.buckets))
    table_reads++;
  $display("  %0d bucket lines read, budget %0d", table_reads, budget);
  if (table_reads != budget + 2)
    dv_error($sformatf("%0d bucket lines read, expected the 2 starting buckets and %0d nodes",
                       table_reads, budget));
  path_no_kicks(kicks);
  if (status == ST_INSERTED) begin
    if (int'(last_kicks[id]) != drawn_kicks)
      dv_error($sformatf("%0d kicks, expected %0d", last_kicks[id], drawn_kicks));
    if (path_log_seen.size() != 1)
      dv_error($sformatf("%0d paths logged for one insert", path_log_seen.size()));
    else path_check_log(path_log_seen[0], prior, NUMBER, key, int'(last_kicks[id]));
    path_images[NUMBER] = path_check_moves(NUMBER, prior, key, int'(last_kicks[id]));
    kicks[last_kicks[id]] = 1;
  end else begin
    if (path_log_seen.size() != 0)
      dv_error($sformatf("%0d paths logged, and the key went to the stash", path_log_seen.size()));
    void'(path_check_moves(NUMBER, prior, null, 0));
  end
  path_check_stashed(NUMBER, key, status == ST_INSERTED_STASH);
  path_lookup_all(NUMBER, prior, none, lookups);
  path_check_stats(NUMBER, lookups, 1, 0, 0, kicks, 0, status == ST_INSERTED_STASH);
  path_end(name);
endtask

// The free bucket as the last node within BUDGET, and as the first past it
task automatic test_budget_edge();
  budget_load();
  budget_case("budget_edge_16", "budget16", 16, PATH_FOUND, 3);
  budget_case("budget_edge_17", "budget17", 16, PATH_NONE, 0);
  budget_case("budget_edge_17_wide", "budget17", 17, PATH_FOUND, 3);
endtask
