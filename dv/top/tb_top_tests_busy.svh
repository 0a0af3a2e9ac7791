// Busy slots and moving keys

localparam int CONFLICT_STREAMS = 4;
localparam int CONFLICT_COMMANDS = 24;
localparam int MOVER_INSERTS = 48;

// Host store streams of the conflict test
bit conflict_stop = 0;
int conflict_streams = 0;
int conflict_stores = 0;

// Swap the first two slots of a bucket line over and over with 32-byte stores.
// The key stays in the bucket, so every read of it finds it present, but its
// slot keeps changing.
task automatic conflict_stream(int stream, bit [47:0] addr, bit [255:0] image_a,
                               bit [255:0] image_b);
  int count;
  count = 0;
  while (!conflict_stop) begin
    bit [1:0] resp;
    u_host.store(addr, 8'(60 + stream), {256'h0, count % 2 == 0 ? image_a : image_b},
                 64'h0000_0000_FFFF_FFFF, resp);
    if (resp != 0) dv_error($sformatf("slot swap store %0d: BRESP %0d", count, resp));
    count++;
    conflict_stores++;
  end
  conflict_streams--;
endtask

// Count the statuses of a list of commands, and check their results
function automatic void conflict_tally(string what, bit [31:0] ids[$], bit [63:0] values[$],
                                       output int counts[bit [7:0]]);
  counts.delete();
  foreach (ids[i]) begin
    bit [7:0] status;
    bit [63:0] result;
    bit known;
    if (!last_status.exists(ids[i])) continue;
    status = last_status[ids[i]];
    if (counts.exists(status)) counts[status]++;
    else counts[status] = 1;
    if (!(status inside {ST_UPDATED, ST_DELETED})) continue;
    result = path_result(0, ids[i]);
    known = 0;
    foreach (values[v]) if (values[v] == result) known = 1;
    if (!known) dv_error($sformatf("%s %0d: result %0h was never the key's value", what, i, result));
  end
endfunction

// Inline CONFLICT from a key that keeps changing slot
task automatic test_inline_conflict();
  sch_case_key keys[$];
  sch_case_key key;
  sch_case_key other;
  bit [31:0] upsert_ids[$];
  bit [31:0] delete_ids[$];
  bit [63:0] values[$];
  int counts[bit [7:0]];
  int conflicts;
  bit [255:0] image_a;
  bit [255:0] image_b;
  line_addr_t line;
  line_data_t data;
  sch_expect unused;
  bit [31:0] id;
  bit ok;
  start_test("inline_conflict");
  u_mem.set_latency(60, 60);
  keys_of("ops", 0, keys);
  models[0] = new(0, 0, 8);

  // Find two keys of one bucket
  key = null;
  foreach (keys[i]) begin
    foreach (keys[j]) begin
      if (j > i && key == null && keys[j].primary == keys[i].primary) begin
        key = keys[i];
        other = keys[j];
      end
    end
  end
  if (key == null) begin
    dv_error("no two keys of the case file share a primary bucket");
    end_test("inline_conflict");
    return;
  end
  place_key(key, key.primary, 0);
  place_key(other, key.primary, 1);
  unused = new();
  models[0].apply(OP_INSERT, 8, key.key, key.value, unused);
  unused = new();
  models[0].apply(OP_INSERT, 8, other.key, other.value, unused);
  line = line_of(setups[0].base) + 42'(key.primary);
  image_a = {other.value, other.key[63:0], key.value, key.key[63:0]};
  image_b = {key.value, key.key[63:0], other.value, other.key[63:0]};
  enable_table(0, 8, 64, 0);
  enable_queue(0);
  $display("  key %0h swapped between slots 0 and 1 of bucket %0h", key.key[63:0], key.primary);

  // Start the swaps
  conflict_stop = 0;
  conflict_stores = 0;
  conflict_streams = CONFLICT_STREAMS;
  for (int s = 0; s < CONFLICT_STREAMS; s++) begin
    fork
      automatic int stream = s;
      conflict_stream(stream, {line, 6'h0}, image_a, image_b);
    join_none
  end
  repeat (200) @(posedge clk);

  // Send the upserts
  values.push_back(key.value);
  for (int i = 0; i < CONFLICT_COMMANDS; i++) begin
    bit [63:0] value;
    value = {$urandom, $urandom} | 64'h1;
    submit_forced(0, OP_UPSERT, key, value, st(ST_UPDATED) | st(ST_CONFLICT), id);
    pending[id].check_result = 0;
    upsert_ids.push_back(id);
    values.push_back(value);
  end
  ring(0);
  wait_idle(40000, ok);
  conflict_tally("upsert", upsert_ids, values, counts);
  conflicts = counts.exists(ST_CONFLICT) ? counts[ST_CONFLICT] : 0;
  $display("  %0d upserts: %0d UPDATED, %0d CONFLICT, %0d host stores so far", CONFLICT_COMMANDS,
           counts.exists(ST_UPDATED) ? counts[ST_UPDATED] : 0, conflicts, conflict_stores);
  if (conflicts == 0) dv_error("no upsert ran out of retries");

  // Send the deletes. The next store puts a deleted key back.
  for (int i = 0; i < CONFLICT_COMMANDS; i++) begin
    submit_forced(0, OP_DELETE, key, 0, st(ST_DELETED) | st(ST_CONFLICT) | st(ST_NOT_FOUND), id);
    pending[id].check_result = 0;
    delete_ids.push_back(id);
  end
  ring(0);
  wait_idle(40000, ok);
  conflict_tally("delete", delete_ids, values, counts);
  conflicts = counts.exists(ST_CONFLICT) ? counts[ST_CONFLICT] : 0;
  $display("  %0d deletes: %0d DELETED, %0d CONFLICT, %0d NOT_FOUND", CONFLICT_COMMANDS,
           counts.exists(ST_DELETED) ? counts[ST_DELETED] : 0, conflicts,
           counts.exists(ST_NOT_FOUND) ? counts[ST_NOT_FOUND] : 0);
  if (conflicts == 0) dv_error("no delete ran out of retries");

  // Stop the swaps and take the bucket as the last write left it
  conflict_stop = 1;
  while (conflict_streams != 0) @(posedge clk);
  repeat (100) @(posedge clk);
  data = u_mem.peek(line);
  models[0].entries.delete(sch_table_model::name(8, key.key));
  for (int s = 0; s < 4; s++)
    if (data[128*s+:64] == key.key[63:0])
      models[0].entries[sch_table_model::name(8, key.key)] = data[128*s+64+:64];
  $display("  %0d host stores; the key is %s", conflict_stores,
           models[0].entries.exists(sch_table_model::name(8, key.key)) ? "present" : "absent");

  // Look both keys up
  submit(0, OP_LOOKUP, 0, 8, key.key, 0, 0, id);
  submit(0, OP_LOOKUP, 0, 8, other.key, 0, 0, id);
  ring(0);
  wait_idle(40000, ok);
  end_test("inline_conflict");
endtask

// Every mover slot holding a waiting path
task automatic test_mover_full();
  sch_case_key keys[$];
  sch_case_key spares[$];
  bit [31:0] id;
  int held;
  int peak;
  int waited;
  bit ok;
  path_start("mover_full");
  path_place("stress", 3);
  path_group("stress", keys, 3);
  foreach (keys[i]) if (keys[i].place_bucket < 0 && spares.size() < MOVER_INSERTS) spares.push_back(keys[i]);
  enable_table(3, 8, 64, 2);
  for (int q = 0; q < QUEUES; q++) enable_queue(q);

  // Send the inserts with the log held
  path_arm_log();
  foreach (spares[i]) submit(i % QUEUES, OP_INSERT, 3, 8, spares[i].key, spares[i].value, 0, id);
  for (int q = 0; q < QUEUES; q++) ring(q);
  peak = 0;
  waited = 0;
  while (peak < PATH_LOG_LINES && waited < 20000) begin
    @(posedge clk);
    waited++;
    held = 0;
    for (int i = 0; i < PATH_LOG_LINES; i++)
      if (u_mem.held_writes(line_of(MOVE_LOG_BASE) + 42'(i)) != 0) held++;
    if (held > peak) peak = held;
  end
  $display("  %0d of %0d move log lines held at once, %0d inserts still open", peak,
           PATH_LOG_LINES, pending.size());
  if (peak < PATH_LOG_LINES) dv_error($sformatf("only %0d paths waited at once", peak));
  repeat (200) @(posedge clk);

  // Let the paths go
  path_disarm_all();
  wait_idle(60000, ok);
  foreach (path_log_seen[i]) path_check_log_shape(path_log_seen[i], 3, 8);
  path_end("mover_full");
endtask
