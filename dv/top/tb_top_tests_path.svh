// Path search and displacement tests

// Hold the writes of a line in the memory model, or only move log writes with VALID set
function automatic void path_arm(line_addr_t line, bit valid_only = 0);
  u_mem.hold_writes(line, 0, line_data_t'(valid_only), line_data_t'(valid_only));
endfunction

function automatic void path_arm_log();
  for (int i = 0; i < PATH_LOG_LINES; i++) path_arm(line_of(MOVE_LOG_BASE) + 42'(i), 1);
endfunction

// Let the writes held so far go, and keep holding later ones
function automatic void path_release(line_addr_t line);
  u_mem.release_writes(line);
endfunction

function automatic void path_release_log();
  for (int i = 0; i < PATH_LOG_LINES; i++) path_release(line_of(MOVE_LOG_BASE) + 42'(i));
endfunction

function automatic void path_disarm_all();
  u_mem.end_holds();
endfunction

function automatic bit path_log_held();
  for (int i = 0; i < PATH_LOG_LINES; i++)
  if (u_mem.held_writes(line_of(MOVE_LOG_BASE) + 42'(i)) != 0) return 1;
  return 0;
endfunction

// Wait for a condition set by the watch, or give up
task automatic path_wait_held(line_addr_t line, int timeout, output bit seen);
  int waited;
  waited = 0;
  while (u_mem.held_writes(line) == 0 && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  seen = u_mem.held_writes(line) != 0;
endtask

task automatic path_wait_log(int count, int timeout, output bit seen);
  int waited;
  waited = 0;
  while (!(path_log_seen.size() >= count && path_log_held()) && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  seen = path_log_seen.size() >= count && path_log_held();
endtask

// Read the case file of these tests once, keeping the other tests' tables
task automatic path_load();
  table_setup_t saved[TABLES];
  int first;
  string file;
  if (path_loaded) return;
  if (!$value$plusargs("PATH_CASES=%s", file)) file = "dv/tests/cases/path_cases.txt";
  saved = setups;
  first = case_keys.size();
  load_cases(file);
  path_setups = setups;
  while (case_keys.size() > first) path_keys.push_front(case_keys.pop_back());
  setups = saved;
  path_loaded = 1;
endtask

function automatic void path_group(string group, output sch_case_key found[$], input int number = -1);
  found.delete();
  foreach (path_keys[i]) begin
    if (path_keys[i].group == group && (number < 0 || path_keys[i].table_number == number))
      found.push_back(path_keys[i]);
  end
endfunction

task automatic path_start(string name);
  path_load();
  path_saved = setups;
  setups = path_setups;
  path_disarm_all();
  start_test(name);
  path_log_seen.delete();
  path_writes.delete();
  path_reads.delete();
  for (int t = 0; t < TABLES; t++) path_images[t] = null;
endtask

task automatic path_end(string name);
  path_disarm_all();
  end_test(name);
  setups = path_saved;
endtask

function automatic line_addr_t path_bucket_line(int number, int bucket);
  return line_of(setups[number].base) + line_addr_t'(bucket);
endfunction

function automatic bit [47:0] path_slot_addr(int number, int bucket, int slot);
  return setups[number].base | (48'(bucket) << 6) | 48'(setups[number].mode ? 8 * slot : 16 * slot);
endfunction

// Place a group's keys through the backdoor, in the image and in the set model
task automatic path_place(string group, int number);
  sch_case_key keys[$];
  sch_expect unused;
  path_group(group, keys, number);
  if (path_images[number] == null)
    path_images[number] = new(number, setups[number].mode, setups[number].log2);
  if (models[number] == null) models[number] = new(number, setups[number].mode, 8);
  foreach (keys[i]) begin
    if (setups[number].mode) write_record(keys[i].value[47:0], keys[i].length, keys[i].key);
    if (keys[i].place_bucket < 0) begin
      path_images[number].add_key(keys[i]);
      continue;
    end
    place_key(keys[i], keys[i].place_bucket, keys[i].place_slot);
    path_images[number].put(keys[i], keys[i].place_bucket, keys[i].place_slot);
    unused = new();
    models[number].apply(OP_INSERT, keys[i].length, keys[i].key, keys[i].value, unused);
  end
  $display("  placed %0d keys of %s in table %0d", keys.size(), group, number);
endtask

// Image of a table as card memory holds it now
function automatic sch_path_image path_read_image(int number, sch_path_image like);
  sch_path_image image;
  image = new(number, setups[number].mode, setups[number].log2);
  image.by_id = like.by_id;
  for (int b = 0; b < image.buckets; b++)
    image.load_line(b, u_mem.peek(path_bucket_line(number, b)));
  return image;
endfunction

// Compare card memory with the image taken before an insert: every key still in one
// of its buckets, exactly 'kicks' of them in their other bucket, and the new
// key in one of its own buckets when it was placed there
function automatic sch_path_image path_check_moves(int number, sch_path_image prior,
                                                   sch_case_key placed, int kicks);
  sch_path_image later;
  int moved;
  int count_before;
  int count_after;
  int bucket;
  int slot;
  if (placed != null) prior.add_key(placed);
  later = path_read_image(number, prior);
  moved = 0;
  count_before = 0;
  count_after = 0;
  foreach (prior.slot_id[b, s]) begin
    sch_case_key key;
    if (prior.slot_id[b][s] == 0) continue;
    count_before++;
    key = prior.key_at(b, s);
    later.locate(key, bucket, slot);
    if (bucket < 0) begin
      dv_error($sformatf("key %0h left bucket %0h and is in no bucket", key.key[63:0], b));
    end else if (bucket != b) begin
      moved++;
      if (bucket != prior.other_bucket(b, s))
        dv_error($sformatf(
                 "key %0h moved from bucket %0h to %0h, not its other bucket",
                 key.key[63:0],
                 b,
                 bucket
                 ));
    end
  end
  foreach (later.slot_id[b, s]) if (later.slot_id[b][s] != 0) count_after++;
  if (placed != null) begin
    later.locate(placed, bucket, slot);
    if (bucket != int'(placed.primary) && bucket != int'(placed.alternate))
      dv_error($sformatf("new key %0h not in its buckets (found in %0d)", placed.key[63:0], bucket));
    count_before++;
  end
  if (count_after != count_before)
    dv_error($sformatf("%0d keys in the buckets, expected %0d", count_after, count_before));
  if (moved != kicks) dv_error($sformatf("%0d keys changed bucket, expected %0d", moved, kicks));
  return later;
endfunction

// Check a move log line against the image the search saw
function automatic void path_check_log(line_data_t log, sch_path_image image, int number,
                                       sch_case_key key, int kicks);
  int length;
  int buckets_on[$];
  int slots_on[$];
  bit seen[int];
  length = int'(log[19:16]);
  if (!log[0] || int'(log[13:8]) != number)
    dv_error($sformatf("move log: VALID %0d TABLE %0d, expected 1 and %0d", log[0], log[13:8],
                       number));
  if (length != kicks + 1) begin
    dv_error($sformatf("move log: LENGTH %0d for a path of %0d kicks", length, kicks));
    return;
  end
  for (int n = 0; n < length; n++) begin
    buckets_on.push_back(int'(log[64+48*n+:30]));
    slots_on.push_back(int'(log[64+48*n+32+:3]));
    if (seen.exists(buckets_on[n]))
      dv_error($sformatf("move log: bucket %0h appears twice in the path", buckets_on[n]));
    seen[buckets_on[n]] = 1;
  end
  if (buckets_on[0] != int'(key.primary) && buckets_on[0] != int'(key.alternate))
    dv_error($sformatf("move log: node 0 bucket %0h is not a bucket of the new key", buckets_on[0]));
  for (int n = 0; n + 1 < length; n++) begin
    if (image.other_bucket(buckets_on[n], slots_on[n]) != buckets_on[n+1])
      dv_error($sformatf(
               "move log: the key at node %0d (bucket %0h slot %0d) cannot move to bucket %0h",
               n,
               buckets_on[n],
               slots_on[n],
               buckets_on[n+1]
               ));
  end
  if (image.at(buckets_on[length-1], slots_on[length-1]) != 0)
    dv_error($sformatf("move log: free end bucket %0h slot %0d is not empty", buckets_on[length-1],
                       slots_on[length-1]));
endfunction

// Statistics of one table against the counts the test expects (-1 skips one)
task automatic path_check_stats(int number, int lookups, int inserts, int upserts, int deletes,
                                int kicks[9], int retries, int stash);
  int expected[16];
  string names[16];
  bit [31:0] data;
  bit [1:0] resp;
  expected[0] = lookups;
  expected[1] = inserts;
  expected[2] = upserts;
  expected[3] = deletes;
  for (int n = 0; n < 9; n++) expected[4+n] = kicks[n];
  expected[13] = retries;
  expected[14] = stash;
  expected[15] = setups[number].mode ? -1 : 0;
  names = '{"LOOKUPS", "INSERTS", "UPSERTS", "DELETES", "KICKS_0", "KICKS_1", "KICKS_2", "KICKS_3",
            "KICKS_4", "KICKS_5", "KICKS_6", "KICKS_7", "KICKS_8", "RETRIES", "STASH_INSERTS",
            "FALSE_POS"};
  for (int r = 0; r < 16; r++) begin
    u_reg.read(stat(number, 16'(4 * r)), data, resp);
    if (expected[r] < 0) continue;
    if (resp != 0 || data != 32'(expected[r]))
      dv_error($sformatf(
               "table %0d %s reads %0d (response %0d), expected %0d",
               number,
               names[r],
               data,
               resp,
               expected[r]
               ));
  end
endtask

function automatic void path_no_kicks(output int kicks[9]);
  for (int n = 0; n < 9; n++) kicks[n] = 0;
endfunction

// The resize request bit of a table, and the first stash entry. Callers pass
// a handle variable and never a ?: of handles, because the compiled model
// frees such a temporary twice when it is passed to a task that waits.
task automatic path_check_stashed(int number, sch_case_key key, bit expected);
  bit [31:0] data;
  bit [1:0] resp;
  line_data_t stash;
  u_reg.read(SCH_REG_RESIZE_REQ_LO, data, resp);
  if (data[number] != expected)
    dv_error($sformatf("RESIZE_REQ bit %0d is %0d, expected %0d", number, data[number], expected));
  if (!expected || key == null) return;
  stash = u_mem.peek(line_of(setups[number].stash));
  if (setups[number].mode ? stash[47:0] != key.value[47:0] :
      stash[63:0] != key.key[63:0] || stash[127:64] != key.value)
    dv_error($sformatf("stash entry 0 holds %0h, expected key %0h", stash[127:0], key.key[63:0]));
endtask

// Look up every key of the image and the new key, as the set model expects
task automatic path_lookup_all(int number, sch_path_image image, sch_case_key extra[$],
                               output int count);
  bit [31:0] id;
  bit ok;
  count = 0;
  foreach (image.by_id[i]) begin
    sch_case_key key;
    key = image.by_id[i];
    submit(count % 4, OP_LOOKUP, number, key.length, key.key, 0, 0, id);
    count++;
  end
  foreach (extra[i]) begin
    submit(count % 4, OP_LOOKUP, number, extra[i].length, extra[i].key, 0, 0, id);
    count++;
  end
  for (int q = 0; q < 4; q++) ring(q);
  wait_idle(40000, ok);
endtask

// Lay a table out again as a layout line of the case file gives it, and zero it
task automatic path_apply_layout(string layout, int number);
  string file;
  string text;
  string word;
  string name;
  int fd;
  int found;
  if (!$value$plusargs("PATH_CASES=%s", file)) file = "dv/tests/cases/path_cases.txt";
  fd = $fopen(file, "r");
  found = 0;
  while (fd != 0 && !$feof(fd) && $fgets(text, fd) != 0) begin
    int table_number;
    int mode;
    int log2;
    bit [31:0] seed1;
    bit [31:0] seed2;
    bit [47:0] base;
    bit [47:0] stash;
    if (text.len() < 6 || text.substr(0, 5) != "layout") continue;
    void'($sscanf(text, "%s %s %d %d %d %h %h %h %h", word, name, table_number, mode, log2, seed1,
                  seed2, base, stash));
    if (name != layout || table_number != number) continue;
    setups[number] = '{1, mode[0], log2, seed1, seed2, base, stash};
    found = 1;
  end
  if (fd != 0) $fclose(fd);
  if (!found) dv_error($sformatf("no layout %s for table %0d in %s", layout, number, file));
  clear_table(number);
  $display("  table %0d laid out as %s: %0d buckets at %0h", number, layout,
           1 << setups[number].log2, setups[number].base);
endtask

// One insert on a quiet table image, checked against the model's own search
task automatic path_quiet_insert(string name, string group, string new_group, int number,
                                 int kick, int budget, string layout = "");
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
  string only;
  if ($value$plusargs("PATH_ONLY=%s", only) && only != name) return;
  path_start(name);
  if (layout != "") path_apply_layout(layout, number);
  path_place(group, number);
  path_group(new_group, target);
  key = target[0];
  path_images[number].add_key(key);
  if (setups[number].mode) write_record(key.value[47:0], key.length, key.key);
  prior = path_read_image(number, path_images[number]);
  enable_table(number, kick, budget, 0);
  for (int q = 0; q < 4; q++) enable_queue(q);
  verdict = prior.verdict(key.primary, key.alternate, kick, budget, expected_kicks);
  $display("  kick limit %0d, budget %0d: model expects %s (nearest room at %0d kicks)", kick,
           budget, verdict.name(), expected_kicks);

  path_reads.delete();
  submit(0, OP_INSERT, number, key.length, key.key, key.value, 0, id);
  case (verdict)
    PATH_FOUND: pending[id].allowed = st(ST_INSERTED);
    PATH_NONE: pending[id].allowed = st(ST_INSERTED_STASH);
    default: pending[id].allowed = st(ST_INSERTED) | st(ST_INSERTED_STASH);
  endcase
  ring(0);
  wait_idle(40000, ok);
  if (!ok) begin
    path_end(name);
    return;
  end
  status = last_status[id];
  $display("  insert: %s with %0d kicks, %0d paths logged", status_name(status), last_kicks[id],
           path_log_seen.size());

  // Path, moves and search reads
  table_reads = 0;
  foreach (path_reads[line]) begin
    if (line >= path_bucket_line(number, 0) && line < path_bucket_line(number, prior.buckets))
      table_reads++;
  end
  $display("  %0d bucket lines read, budget %0d", table_reads, budget);
  if (table_reads > budget + 2)
    dv_error($sformatf("%0d bucket lines read for a budget of %0d", table_reads, budget));
  path_no_kicks(kicks);
  if (status == ST_INSERTED) begin
    if (int'(last_kicks[id]) != expected_kicks)
      dv_error($sformatf("%0d kicks, the shortest path has %0d", last_kicks[id], expected_kicks));
    if (path_log_seen.size() != 1)
      dv_error($sformatf("%0d paths logged for one insert on a quiet table", path_log_seen.size()));
    else path_check_log(path_log_seen[0], prior, number, key, int'(last_kicks[id]));
    path_images[number] = path_check_moves(number, prior, key, int'(last_kicks[id]));
    kicks[last_kicks[id]] = 1;
  end else if (status == ST_INSERTED_STASH) begin
    if (path_log_seen.size() != 0)
      dv_error($sformatf("%0d paths logged, and the key went to the stash", path_log_seen.size()));
    void'(path_check_moves(number, prior, null, 0));
  end
  path_check_stashed(number, key, status == ST_INSERTED_STASH);

  path_lookup_all(number, prior, none, lookups);
  path_check_stats(number, lookups, 1, 0, 0, kicks, 0, status == ST_INSERTED_STASH);
  path_end(name);
endtask

// Paths of exactly k moves, then the same image with a lower kick limit and budget
task automatic test_path_kicks();
  for (int k = 1; k <= 8; k++) begin
    path_quiet_insert($sformatf("path_kicks_%0d", k), $sformatf("chain%0d", k),
                      $sformatf("new%0d", k), 0, 8, 256);
    if (k > 1)
      path_quiet_insert($sformatf("path_kicks_%0d_limit", k), $sformatf("chain%0d", k),
                        $sformatf("new%0d", k), 0, k - 1, 256);
    path_quiet_insert($sformatf("path_kicks_%0d_budget", k), $sformatf("chain%0d", k),
                      $sformatf("new%0d", k), 0, 8, 16);
  end
  path_quiet_insert("path_kicks_pointer", "pchain4", "pnew4", 5, 8, 256);
  path_quiet_insert("path_kicks_pointer_limit", "pchain4", "pnew4", 5, 3, 256);
endtask

// A bucket with two parents, a cycle and a longer second route
task automatic test_path_graph();
  path_quiet_insert("path_graph", "graph", "graphnew", 1, 8, 16);
  path_quiet_insert("path_graph_limit", "graph", "graphnew", 1, 2, 16);
endtask

// Chain image of two kicks with its spare keys, ready for one insert
task automatic path_chain_setup(string name, int retry, output sch_case_key key,
                                output sch_case_key spares[$], output int route[$]);
  sch_case_key target[$];
  path_start(name);
  path_place("chain2", 0);
  path_group("new2", target);
  path_group("chain2spare", spares);
  key = target[0];
  path_images[0].add_key(key);
  foreach (spares[i]) path_images[0].add_key(spares[i]);
  path_images[0].shortest_path(key.primary, key.alternate, 8, route);
  enable_table(0, 8, 256, retry);
  for (int q = 0; q < 4; q++) enable_queue(q);
endtask

// Node n of a logged path
function automatic void path_node(line_data_t log, int n, output int bucket, output int slot);
  bucket = int'(log[64+48*n+:30]);
  slot = int'(log[64+48*n+32+:3]);
endfunction

function automatic void path_model_rename(int number, sch_case_key old_key, sch_case_key new_key,
                                          bit [63:0] value);
  string old_name;
  string new_name;
  old_name = sch_table_model::name(old_key.length, old_key.key);
  new_name = sch_table_model::name(new_key.length, new_key.key);
  models[number].entries.delete(old_name);
  models[number].entries[new_name]  = value;
  models[number].length_of[new_name] = new_key.length;
  models[number].key_of[new_name] = new_key.key;
endfunction

function automatic void path_check_far(string what, far_beat_t beats[$], bit [2:0] status,
                                       bit applied, bit [63:0] old);
  if (beats.size() != 1 || beats[0].status != status || beats[0].applied != applied ||
      beats[0].data != {448'h0, old})
    dv_error($sformatf(
             "%s: %0d beats, status %0d applied %0d old %0h, expected %0d %0d %0h",
             what,
             beats.size(),
             beats.size() != 0 ? beats[0].status : 3'd7,
             beats.size() != 0 ? beats[0].applied : 1'b0,
             beats.size() != 0 ? beats[0].data[63:0] : 64'h0,
             status,
             applied,
             old
             ));
endfunction

// Write a 64-bit word of a table line from the host, by far atomic or AXI store
task automatic path_host_write(int op, bit [47:0] addr, bit [63:0] old, bit [63:0] value,
                               string what);
  far_beat_t beats[$];
  bit [511:0] data;
  bit [1:0] resp;
  case (op)
    0: begin
      u_host.far(6'd10, FAR_CAS64, addr, '0, {64'h0, old}, {64'h0, value}, beats);
      path_check_far({what, " CAS64"}, beats, FAR_OK, 1, old);
    end
    1: begin
      u_host.far(6'd11, FAR_SWAP64, addr, '0, '0, {64'h0, value}, beats);
      path_check_far({what, " SWAP64"}, beats, FAR_OK, 1, old);
    end
    2: begin
      u_host.far(6'd12, FAR_FAA64, addr, '0, '0, {64'h0, value - old}, beats);
      path_check_far({what, " FAA64"}, beats, FAR_OK, 1, old);
    end
    default: begin
      data = '0;
      data[64*addr[5:3]+:64] = value;
      u_host.store({addr[47:6], 6'h0}, 8'd13, data, 64'hFF << (8 * addr[5:3]), resp);
      if (resp != 0) dv_error($sformatf("%s store: BRESP %0d", what, resp));
    end
  endcase
endtask

// A host write landing on the free slot of each logged path while its log
// write waits for its acknowledgment
task automatic path_host_case(string name, int op, int retry, bit [7:0] expected,
                              int expected_retries);
  string op_names[4];
  sch_case_key key;
  sch_case_key spares[$];
  sch_case_key none[$];
  int route[$];
  int kicks[9];
  int broken;
  int lookups;
  bit [31:0] id;
  bit done;
  bit ok;
  op_names = '{"CAS64", "SWAP64", "FAA64", "AXI store"};
  path_chain_setup(name, retry, key, spares, route);
  $display("  %s on the free slot, retry limit %0d", op_names[op], retry);
  path_arm_log();
  submit(0, OP_INSERT, 0, key.length, key.key, key.value, 0, id);
  pending[id].allowed = st(expected);
  ring(0);
  done = 0;
  broken = 0;
  fork
    begin
      wait_idle(40000, ok);
      done = 1;
    end
    while (!done) begin
      int length;
      int bucket;
      int slot;
      bit seen;
      path_wait_log(broken + 1, 1, seen);
      if (!seen) begin
        @(posedge clk);
        continue;
      end
      length = int'(path_log_seen[broken][19:16]);
      path_node(path_log_seen[broken], length - 1, bucket, slot);
      path_host_write(op, path_slot_addr(0, bucket, slot), 64'h0, spares[0].key[63:0], "free slot");
      path_images[0].put(spares[0], bucket, slot);
      models[0].entries[sch_table_model::name(8, spares[0].key)] = 64'h0;
      models[0].length_of[sch_table_model::name(8, spares[0].key)] = 8;
      models[0].key_of[sch_table_model::name(8, spares[0].key)] = spares[0].key;
      $display("  path %0d: host write on bucket %0h slot %0d", broken, bucket, slot);
      broken++;
      path_release_log();
    end
  join
  path_disarm_all();
  if (!ok) begin
    path_end(name);
    return;
  end
  $display("  insert: %s with %0d kicks after %0d paths", status_name(last_status[id]),
           last_kicks[id], path_log_seen.size());
  path_no_kicks(kicks);
  if (last_status[id] == ST_INSERTED) kicks[last_kicks[id]] = 1;
  path_check_stashed(0, key, expected == ST_INSERTED_STASH);
  path_lookup_all(0, path_read_image(0, path_images[0]), none, lookups);
  path_check_stats(0, lookups, 1, 0, 0, kicks, expected_retries, expected == ST_INSERTED_STASH);
  path_end(name);
endtask

// Host CAS, SWAP, FAA and stores on the free slot between the search and the move step
task automatic test_path_host_free();
  path_host_case("path_host_free_cas", 0, 2, ST_INSERTED_STASH, 1);
  path_host_case("path_host_free_swap", 1, 0, ST_INSERTED_STASH, 0);
  path_host_case("path_host_free_faa", 2, 2, ST_INSERTED_STASH, 1);
  path_host_case("path_host_free_store", 3, 2, ST_INSERTED_STASH, 1);
endtask

typedef enum int {
  VICTIM_SAME,
  VICTIM_OTHER,
  VICTIM_CLEAR,
  VICTIM_VALUE
} path_victim_change_e;

// Clear a whole inline slot from the host, by CAS128 or a 16-byte store
task automatic path_host_clear(int op, bit [47:0] addr, bit [127:0] old);
  far_beat_t beats[$];
  bit [1:0] resp;
  if (op == 0) begin
    u_host.far(6'd14, FAR_CAS128, addr, '0, old, '0, beats);
    if (beats.size() != 1 || beats[0].status != FAR_OK || !beats[0].applied ||
        beats[0].data[127:0] != old)
      dv_error($sformatf("victim slot CAS128: status %0d applied %0d old %0h, expected %0h",
                         beats.size() != 0 ? beats[0].status : 3'd7,
                         beats.size() != 0 ? beats[0].applied : 1'b0,
                         beats.size() != 0 ? beats[0].data[127:0] : 128'h0, old));
  end else begin
    u_host.store({addr[47:6], 6'h0}, 8'd13, '0, 64'hFFFF << (16 * addr[5:4]), resp);
    if (resp != 0) dv_error($sformatf("victim slot clearing store: BRESP %0d", resp));
  end
endtask

// A host change of the victim's slot while the path's log write waits for its
// acknowledgment, before the first step reads the slot. The change of each
// broken path is one of: another key of the same two buckets (carried along), a
// key whose other bucket is off the path or a cleared slot (the path is
// abandoned), or a new value word (carried along).
task automatic path_victim_case(string name, path_victim_change_e change, int op, int retry,
                                int breaks, bit [7:0] expected, int expected_kicks,
                                int expected_retries);
  string op_names[4];
  sch_case_key key;
  sch_case_key target[$];
  sch_case_key spares[$];
  sch_case_key same[$];
  sch_case_key other[$];
  sch_case_key none[$];
  sch_case_key changed;
  sch_path_image prior;
  sch_path_image later;
  int changed_to;
  bit [63:0] changed_value;
  int paths;
  int kicks[9];
  int broken;
  int lookups;
  int bucket;
  int slot;
  bit [31:0] id;
  bit done;
  bit ok;
  op_names = '{"CAS", "SWAP64", "FAA64", "AXI store"};
  path_start(name);
  path_place("victim", 0);
  path_group("victimnew", target);
  path_group("victimspare", spares);
  key = target[0];
  path_images[0].add_key(key);

  // Spares of the pair on the path, and of a pair back to the new key's bucket
  foreach (spares[i]) begin
    path_images[0].add_key(spares[i]);
    if (spares[i].primary == key.primary || spares[i].alternate == key.primary)
      other.push_back(spares[i]);
    else same.push_back(spares[i]);
  end
  enable_table(0, 8, 256, retry);
  for (int q = 0; q < 4; q++) enable_queue(q);
  $display("  %s of the victim slot by %s, retry limit %0d, %s broken", change.name(),
           op_names[op], retry, breaks < 0 ? "every path" : "the first path");

  path_arm_log();
  submit(0, OP_INSERT, 0, key.length, key.key, key.value, 0, id);
  pending[id].allowed = st(expected);
  ring(0);
  done = 0;
  broken = 0;
  changed = null;
  changed_to = -1;
  changed_value = '0;
  fork
    begin
      wait_idle(40000, ok);
      done = 1;
    end
    while (!done) begin
      int length;
      bit [47:0] addr;
      sch_case_key victim;
      bit seen;
      path_wait_log(broken + 1, 1, seen);
      if (!seen) begin
        @(posedge clk);
        continue;
      end
      length = int'(path_log_seen[broken][19:16]);
      if (breaks < 0 || broken < breaks) begin
        path_node(path_log_seen[broken], length - 2, bucket, slot);
        addr = path_slot_addr(0, bucket, slot);
        victim = path_images[0].key_at(bucket, slot);
        if (victim == null) begin
          dv_error($sformatf("path %0d: no key of the image at bucket %0h slot %0d", broken,
                             bucket, slot));
          broken++;
          path_release_log();
          continue;
        end
        case (change)
          VICTIM_SAME, VICTIM_OTHER: begin
            changed = change == VICTIM_SAME ? same[broken] : other[broken];
            path_host_write(op, addr, victim.key[63:0], changed.key[63:0], "victim key");
            path_images[0].put(changed, bucket, slot);
            path_model_rename(0, victim, changed, victim.value);
            changed_value = victim.value;
          end
          VICTIM_CLEAR: begin
            path_host_clear(op, addr, {victim.value, victim.key[63:0]});
            path_images[0].slot_id[bucket][slot] = '0;
            models[0].entries.delete(sch_table_model::name(victim.length, victim.key));
          end
          default: begin
            changed = victim;
            changed_value = victim.value ^ 64'h0123_4567_89AB_CDEF;
            path_host_write(op, addr + 48'd8, victim.value, changed_value, "victim value");
            models[0].entries[sch_table_model::name(victim.length, victim.key)] = changed_value;
          end
        endcase
        if (changed != null)
          changed_to = bucket == int'(changed.primary) ? int'(changed.alternate) :
              int'(changed.primary);
        $display("  path %0d of %0d kicks: host change on bucket %0h slot %0d", broken,
                 length - 1, bucket, slot);
      end
      broken++;
      path_release_log();
    end
  join
  path_disarm_all();
  if (!ok) begin
    path_end(name);
    return;
  end
  $display("  insert: %s with %0d kicks after %0d paths", status_name(last_status[id]),
           last_kicks[id], path_log_seen.size());

  // Paths, moves and the changed key in card memory
  paths = expected_retries + 1 - int'(expected == ST_INSERTED && expected_kicks == 0);
  if (path_log_seen.size() != paths)
    dv_error($sformatf("%0d paths logged, expected %0d", path_log_seen.size(), paths));
  path_no_kicks(kicks);
  if (expected == ST_INSERTED) begin
    if (last_kicks[id] != expected_kicks)
      dv_error($sformatf("%0d kicks, expected %0d", last_kicks[id], expected_kicks));
    kicks[expected_kicks] = 1;
  end
  prior = path_images[0];
  later = path_check_moves(0, prior, expected == ST_INSERTED ? key : null,
                           expected == ST_INSERTED ? expected_kicks : 0);
  if (change inside {VICTIM_SAME, VICTIM_VALUE} && changed != null && expected == ST_INSERTED) begin
    line_data_t data;
    later.locate(changed, bucket, slot);
    data = bucket < 0 ? '0 : u_mem.peek(path_bucket_line(0, bucket));
    $display("  changed key %0h now in bucket %0h with value %0h", changed.key[63:0], bucket,
             data[128*slot+64+:64]);
    if (bucket != changed_to)
      dv_error($sformatf("changed key %0h in bucket %0h, expected it moved to %0h",
                         changed.key[63:0], bucket, changed_to));
    else if (data[128*slot+64+:64] != changed_value)
      dv_error($sformatf("changed key %0h holds value %0h, expected %0h", changed.key[63:0],
                         data[128*slot+64+:64], changed_value));
  end
  path_images[0] = later;
  path_check_stashed(0, key, expected == ST_INSERTED_STASH);
  path_lookup_all(0, later, none, lookups);
  path_check_stats(0, lookups, 1, 0, 0, kicks, expected_retries, expected == ST_INSERTED_STASH);
  path_end(name);
endtask

// Host changes of the victim slot before the first step reads it
task automatic test_path_host_victim();
  path_victim_case("path_host_victim_same_cas", VICTIM_SAME, 0, 2, -1, ST_INSERTED, 2, 0);
  path_victim_case("path_host_victim_same_swap", VICTIM_SAME, 1, 0, -1, ST_INSERTED, 2, 0);
  path_victim_case("path_host_victim_same_faa", VICTIM_SAME, 2, 2, -1, ST_INSERTED, 2, 0);
  path_victim_case("path_host_victim_same_store", VICTIM_SAME, 3, 1, -1, ST_INSERTED, 2, 0);
  path_victim_case("path_host_victim_other_cas", VICTIM_OTHER, 0, 2, -1, ST_INSERTED_STASH, 0, 2);
  path_victim_case("path_host_victim_other_swap", VICTIM_OTHER, 1, 0, -1, ST_INSERTED_STASH, 0,
                   0);
  path_victim_case("path_host_victim_other_first", VICTIM_OTHER, 3, 2, 1, ST_INSERTED, 2, 1);
  path_victim_case("path_host_victim_clear_cas", VICTIM_CLEAR, 0, 0, -1, ST_INSERTED_STASH, 0, 0);
  path_victim_case("path_host_victim_clear_first", VICTIM_CLEAR, 0, 2, 1, ST_INSERTED, 1, 1);
  path_victim_case("path_host_victim_clear_store", VICTIM_CLEAR, 3, 2, -1, ST_INSERTED, 0, 2);
  path_victim_case("path_host_victim_value_faa", VICTIM_VALUE, 2, 2, -1, ST_INSERTED, 2, 0);
  path_victim_case("path_host_victim_value_store", VICTIM_VALUE, 3, 0, -1, ST_INSERTED, 2, 0);
endtask

// A delete of the first victim while its path waits, either for the move log
// acknowledgment or for the copying write of the first step
task automatic path_delete_case(string name, bit in_step);
  sch_case_key key;
  sch_case_key victim;
  sch_case_key spares[$];
  sch_case_key none[$];
  int route[$];
  int kicks[9];
  int lookups;
  int bucket;
  int slot;
  line_addr_t destination;
  bit [31:0] insert_id;
  bit [31:0] delete_id;
  bit seen;
  bit ok;
  path_chain_setup(name, 4, key, spares, route);
  destination = path_bucket_line(0, route[route.size()-1]);
  if (in_step) path_arm(destination);
  else path_arm_log();
  submit(0, OP_INSERT, 0, key.length, key.key, key.value, 0, insert_id);
  pending[insert_id].allowed = st(ST_INSERTED);
  ring(0);
  if (in_step) path_wait_held(destination, 40000, seen);
  else path_wait_log(1, 40000, seen);
  if (!seen) begin
    dv_error(in_step ? "no copying write of the first step" : "no path logged");
    path_end(name);
    return;
  end

  // Delete the key of the first step while it waits
  path_node(path_log_seen[0], route.size() - 2, bucket, slot);
  victim = path_images[0].key_at(bucket, slot);
  $display("  delete of key %0h while the %s waits", victim.key[63:0],
           in_step ? "copying write" : "move log write");
  submit(1, OP_DELETE, 0, victim.length, victim.key, 0, 0, delete_id);
  ring(1);
  repeat (600) @(posedge clk);
  if (!pending.exists(delete_id) && in_step)
    dv_error("the delete completed while the move step of its key was held");
  if (in_step) path_release(destination);
  else path_release_log();
  path_disarm_all();
  wait_idle(40000, ok);
  if (!ok) begin
    path_end(name);
    return;
  end
  $display("  insert: %s with %0d kicks, delete: %s", status_name(last_status[insert_id]),
           last_kicks[insert_id], status_name(last_status[delete_id]));

  // A delete in the step leaves the path whole, one before it may cut it short
  if (in_step ? last_kicks[insert_id] != 2 : !(last_kicks[insert_id] inside {1, 2}))
    dv_error($sformatf("%0d kicks", last_kicks[insert_id]));
  path_no_kicks(kicks);
  kicks[last_kicks[insert_id]] = 1;
  path_lookup_all(0, path_images[0], none, lookups);
  path_check_stats(0, lookups, 1, 0, 1, kicks, in_step ? 0 : -1, 0);
  path_end(name);
endtask

task automatic test_path_delete_moving();
  path_delete_case("path_delete_logged", 0);
  path_delete_case("path_delete_in_step", 1);
endtask

// Errors on the writes and the fill of a move step
task automatic path_error_case(string name, int kind);
  string kinds[5];
  sch_case_key key;
  sch_case_key spares[$];
  sch_case_key none[$];
  int route[$];
  int kicks[9];
  int lookups;
  line_addr_t source;
  line_addr_t destination;
  bit [63:0] records[$];
  bit [7:0] expected;
  bit [31:0] id;
  bit ok;
  kinds = '{"SLVERR on the copying write", "SLVERR on the first clearing write",
            "SLVERR on the clearing write and its three rewrites",
            "SLVERR on every clearing write and on the revert", "poison on the victim's line"};
  path_chain_setup(name, 2, key, spares, route);
  source = path_bucket_line(0, route[route.size()-2]);
  destination = path_bucket_line(0, route[route.size()-1]);
  $display("  %s (source line %0h, destination line %0h)", kinds[kind], source, destination);
  case (kind)
    0: u_mem.inject_wr_slverr(destination, 1);
    1: u_mem.inject_wr_slverr(source, 1);
    2, 3: u_mem.inject_wr_slverr(source, 4);
    default: u_mem.inject_poison(source, 1);
  endcase
  expected = kind == 1 ? ST_INSERTED : kind == 4 ? ST_INSERTED_STASH : ST_MEM_ERROR;
  if (expected == ST_MEM_ERROR) submit_forced(0, OP_INSERT, key, key.value, st(expected), id);
  else begin
    submit(0, OP_INSERT, 0, key.length, key.key, key.value, 0, id);
    pending[id].allowed = st(expected);
  end
  ring(0);

  // Fail the revert's write of the destination once the copy has been written
  if (kind == 3) begin
    int waited;
    waited = 0;
    while (!path_writes.exists(source) && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    u_mem.inject_wr_slverr(destination, 1);
  end
  wait_idle(40000, ok);
  if (!ok) begin
    path_end(name);
    return;
  end
  $display("  insert: %s with %0d kicks", status_name(last_status[id]), last_kicks[id]);

  // Card memory: the moved keys as the outcome says, nothing lost
  path_no_kicks(kicks);
  if (last_status[id] == ST_INSERTED) begin
    kicks[last_kicks[id]] = 1;
    path_images[0] = path_check_moves(0, path_images[0], key, 2);
  end else begin
    void'(path_check_moves(0, path_images[0], null, 0));
  end
  read_errlog(records);
  foreach (records[i]) $display("  error log: unit %0d code %02h info %0h", records[i][59:56],
                                records[i][55:48], records[i][47:0]);
  case (kind)
    0:
    if (!has_record(records, 4'd2, 8'h03, {destination, 6'h0}) &&
        !has_record(records, 4'd8, 8'h03, {destination, 6'h0}))
      dv_error("no WRITE_SLVERR record for the copying write");
    // The step writes the destination again before it answers
    3: begin
      if (!has_record(records, 4'd2, 8'h03, {destination, 6'h0}))
        dv_error("no WRITE_SLVERR record for the revert's destination write");
      if (has_record(records, 4'd2, 8'h0C, {destination, 6'h0}))
        dv_error("MOVE_CLEAR_LOST recorded although the destination's rewrite landed");
    end
    4:
    if (!has_record(records, 4'd2, 8'h02, {source, 6'h0}))
      dv_error("no FILL_POISON record for the victim's line");
    default: ;
  endcase
  path_check_stashed(0, key, kind == 4);
  path_lookup_all(0, path_images[0], none, lookups);
  path_check_stats(0, lookups, 1, 0, 0, kicks, 0, kind == 4);
  path_end(name);
endtask

task automatic test_path_move_errors();
  path_error_case("path_error_copy", 0);
  path_error_case("path_error_clear_once", 1);
  path_error_case("path_error_clear_revert", 2);
  path_error_case("path_error_clear_lost", 3);
  path_error_case("path_error_poison", 4);
endtask

// Reset with the drivers stopped, keeping card memory and the move log
task automatic path_cut();
  int taken;
  poll_on = 0;
  for (int q = 0; q < QUEUES; q++) if (queue_on[q]) drain_cq(q, taken);
  @(negedge clk);
  rst_n = 0;
  u_host.abort();
  u_reg.abort();

  // Drop the holds only once the reset has emptied the memory model, so that a
  // held write is never performed
  repeat (5) @(posedge clk);
  path_disarm_all();
  u_host.flush();
  pending.delete();
  for (int q = 0; q < QUEUES; q++) begin
    queue_on[q] = 0;
    outstanding[q] = 0;
  end
  @(negedge clk);
  rst_n = 1;
endtask

// Copies of a key in the table's buckets, from card memory
function automatic int path_copies(int number, sch_case_key key, output int bucket,
                                   output int slot, output bit [63:0] value);
  sch_path_image image;
  int count;
  image = path_read_image(number, path_images[number]);
  count = 0;
  bucket = -1;
  slot = -1;
  value = '0;
  foreach (image.slot_id[b, s]) begin
    if (image.slot_id[b][s] == image.id_of(key)) begin
      line_data_t data;
      count++;
      bucket = b;
      slot = s;
      data = u_mem.peek(path_bucket_line(number, b));
      value = data[128*s+64+:64];
    end
  end
  return count;
endfunction

// A reset between the copy and the clear of a move step, then the repair on
// enable, a host update of the surviving copy, and every write op on the key
task automatic test_path_repair();
  sch_case_key key;
  sch_case_key victim;
  sch_case_key spares[$];
  sch_case_key none[$];
  int route[$];
  int kicks[9];
  int lookups;
  int bucket;
  int slot;
  int copies;
  line_addr_t source;
  bit [63:0] value;
  bit [63:0] host_value;
  bit [63:0] new_value;
  bit [31:0] id;
  far_beat_t beats[$];
  line_data_t log;
  bit seen;
  bit ok;
  path_chain_setup("path_repair", 2, key, spares, route);
  source = path_bucket_line(0, route[route.size()-2]);
  victim = null;
  for (int s = 0; s < 4; s++) begin
    if (path_images[0].other_bucket(route[route.size()-2], s) == route[route.size()-1])
      victim = path_images[0].key_at(route[route.size()-2], s);
  end

  // Hold the clearing write of the first step, then cut
  path_arm(source);
  submit(0, OP_INSERT, 0, key.length, key.key, key.value, 0, id);
  ring(0);
  path_wait_held(source, 40000, seen);
  if (!seen) dv_error("no clearing write of the first step");
  copies = path_copies(0, victim, bucket, slot, value);
  $display("  clearing write held, key %0h in %0d slots of card memory", victim.key[63:0], copies);
  if (copies != 2) dv_error($sformatf("%0d copies of the moving key before the cut", copies));
  path_cut();
  models[0].entries.delete(sch_table_model::name(8, key.key));
  table_repaired[0] = 0;
  write_dump("path_repair_cut");

  // Enable runs the repair from the move log
  setup_block_keep_log();
  enable_table(0, 8, 256, 2);
  copies = path_copies(0, victim, bucket, slot, value);
  $display("  after the repair the key is in %0d slot (bucket %0h slot %0d)", copies, bucket, slot);
  if (copies != 1 || bucket != route[route.size()-1])
    dv_error($sformatf("repair left %0d copies, the last in bucket %0h", copies, bucket));
  for (int i = 0; i < PATH_LOG_LINES; i++) begin
    log = u_mem.peek(line_of(MOVE_LOG_BASE) + 42'(i));
    if (log[0]) dv_error($sformatf("move log line %0d still VALID after the repair", i));
  end

  // Host update of the surviving copy, then the engine's ops on the key
  host_value = {$urandom, $urandom};
  u_host.far(6'd20, FAR_CAS64, path_slot_addr(0, bucket, slot) + 48'd8, '0, {64'h0, victim.value},
             {64'h0, host_value}, beats);
  path_check_far("host CAS64 on the surviving copy", beats, FAR_OK, 1, victim.value);
  models[0].entries[sch_table_model::name(8, victim.key)] = host_value;
  for (int q = 0; q < 4; q++) enable_queue(q);
  poll_on = 1;
  new_value = {$urandom, $urandom} | 64'h1;
  submit(0, OP_LOOKUP, 0, 8, victim.key, 0, 0, id);
  submit(0, OP_UPSERT, 0, 8, victim.key, new_value, 0, id);
  submit(0, OP_LOOKUP, 0, 8, victim.key, 0, 0, id);
  submit(0, OP_DELETE, 0, 8, victim.key, 0, 0, id);
  submit(0, OP_LOOKUP, 0, 8, victim.key, 0, 0, id);
  ring(0);
  wait_idle(40000, ok);
  path_images[0] = path_read_image(0, path_images[0]);
  path_lookup_all(0, path_images[0], none, lookups);
  path_no_kicks(kicks);
  path_check_stats(0, lookups + 3, 0, 1, 1, kicks, 0, 0);
  path_end("path_repair");
endtask

// A host CAS on the victim whose write is still in flight must keep the first
// step from copying, so that a reset leaves no two different copies
task automatic test_path_repair_cas();
  sch_case_key key;
  sch_case_key victim;
  sch_case_key spares[$];
  sch_case_key none[$];
  int route[$];
  int kicks[9];
  int lookups;
  int bucket;
  int slot;
  int copies;
  line_addr_t source;
  line_addr_t destination;
  bit [63:0] value;
  bit [31:0] id;
  bit seen;
  bit ok;
  path_chain_setup("path_repair_cas", 2, key, spares, route);
  source = path_bucket_line(0, route[route.size()-2]);
  destination = path_bucket_line(0, route[route.size()-1]);
  victim = null;
  for (int s = 0; s < 4; s++) begin
    if (path_images[0].other_bucket(route[route.size()-2], s) == route[route.size()-1]) begin
      victim = path_images[0].key_at(route[route.size()-2], s);
      slot = s;
    end
  end

  // Host CAS on the victim's value with its write held, then the insert
  path_arm(source);
  fork : path_held_cas
    begin
      far_beat_t beats[$];
      u_host.far(6'd21, FAR_CAS64, path_slot_addr(0, route[route.size()-2], slot) + 48'd8, '0,
                 {64'h0, victim.value}, {64'h0, ~victim.value}, beats);
    end
  join_none
  path_wait_held(source, 40000, seen);
  if (!seen) dv_error("the host CAS wrote nothing");
  submit(0, OP_INSERT, 0, key.length, key.key, key.value, 0, id);
  ring(0);
  repeat (3000) @(posedge clk);
  $display("  %0d writes of the destination line while the host CAS write is held",
           path_writes.exists(destination) ? path_writes[destination] : 0);

  // Cut with the host write still outstanding
  path_cut();
  disable path_held_cas;
  models[0].entries.delete(sch_table_model::name(8, key.key));
  setup_block_keep_log();
  enable_table(0, 8, 256, 2);
  copies = path_copies(0, victim, bucket, slot, value);
  $display("  after the repair the key is in %0d slot with value %0h", copies, value);
  if (copies != 1)
    dv_error($sformatf("%0d copies of the victim after the repair, values differ", copies));
  if (copies == 1 && value != victim.value)
    dv_error($sformatf("victim value %0h, the host CAS was never acknowledged", value));
  for (int q = 0; q < 4; q++) enable_queue(q);
  poll_on = 1;
  path_images[0] = path_read_image(0, path_images[0]);
  path_lookup_all(0, path_images[0], none, lookups);
  path_no_kicks(kicks);
  path_check_stats(0, lookups, 0, 0, 0, kicks, 0, 0);
  path_end("path_repair_cas");
endtask

// Shape of a logged path whose search ran beside other changes
function automatic void path_check_log_shape(line_data_t log, int number, int kick_limit);
  int length;
  bit seen[int];
  length = int'(log[19:16]);
  if (int'(log[13:8]) != number || length < 2 || length > kick_limit + 1)
    dv_error($sformatf("move log: TABLE %0d LENGTH %0d", log[13:8], length));
  for (int n = 0; n < length && n < 9; n++) begin
    int bucket;
    int slot;
    path_node(log, n, bucket, slot);
    if (seen.exists(bucket)) dv_error($sformatf("move log: bucket %0h appears twice", bucket));
    seen[bucket] = 1;
  end
endfunction

// Kick histogram and stash count of the inserts and upserts a test sent
function automatic void path_tally(bit [31:0] ids[$], output int kicks[9], output int stash);
  path_no_kicks(kicks);
  stash = 0;
  foreach (ids[i]) begin
    if (!last_status.exists(ids[i])) continue;
    if (last_status[ids[i]] == ST_INSERTED) kicks[last_kicks[ids[i]]]++;
    if (last_status[ids[i]] == ST_INSERTED_STASH) stash++;
  end
endfunction

// Eight inserts whose searches share buckets, and one key's commands queued
// behind an insert that displaces
task automatic test_path_shared();
  sch_case_key targets[$];
  sch_case_key none[$];
  bit [31:0] ids[$];
  bit [31:0] id;
  bit [63:0] value;
  int kicks[9];
  int stash;
  int lookups;
  bit ok;
  path_start("path_shared");
  path_place("shared", 2);
  path_group("sharednew", targets);
  foreach (targets[i]) path_images[2].add_key(targets[i]);
  enable_table(2, 8, 64, 4);
  for (int q = 0; q < 8; q++) enable_queue(q);
  foreach (targets[i]) begin
    submit(i, OP_INSERT, 2, 8, targets[i].key, targets[i].value, 0, id);
    ids.push_back(id);
  end
  value = {$urandom, $urandom} | 64'h1;
  submit(0, OP_INSERT, 2, 8, targets[0].key, targets[0].value, 0, id);
  submit(0, OP_LOOKUP, 2, 8, targets[0].key, 0, 0, id);
  submit(0, OP_UPSERT, 2, 8, targets[0].key, value, 0, id);
  submit(0, OP_DELETE, 2, 8, targets[0].key, 0, 0, id);
  for (int q = 0; q < 8; q++) ring(q);
  wait_idle(60000, ok);
  path_tally(ids, kicks, stash);
  $display("  %0d paths logged; kicks 1 to 3: %0d %0d %0d, %0d stashed", path_log_seen.size(),
           kicks[1], kicks[2], kicks[3], stash);
  foreach (path_log_seen[i]) path_check_log_shape(path_log_seen[i], 2, 8);
  path_lookup_all(2, path_read_image(2, path_images[2]), none, lookups);
  path_check_stats(2, lookups + 1, 9, 1, 1, kicks, -1, stash);
  path_end("path_shared");
endtask

// Host streams of the conflict-table test, kept static because forked processes write them
int path_lct_worst;
int path_lct_streams_done;

// Engine pair reads fill the conflict table while host atomics run on other lines
task automatic test_path_lct_full();
  sch_case_key keys[$];
  sch_case_key chosen[$];
  bit [31:0] id;
  int fills;
  int per_set[32];
  bit lines_used[line_addr_t];
  int kicks[9];
  bit ok;
  path_start("path_lct_full");
  u_mem.set_latency(120, 120);
  path_place("stress", 3);
  enable_table(3, 8, 64, 2);
  for (int q = 0; q < QUEUES; q++) enable_queue(q);

  // Present keys whose buckets fall in buffer sets 0 to 23, at most six lines a set
  path_group("stress", keys, 3);
  foreach (keys[i]) begin
    line_addr_t first;
    line_addr_t second;
    int added;
    if (keys[i].place_bucket < 0 || chosen.size() == 128) continue;
    first  = path_bucket_line(3, keys[i].primary);
    second = path_bucket_line(3, keys[i].alternate);
    if (first[4:3] == 2'b11 || second[4:3] == 2'b11) continue;
    if (!lines_used.exists(first) && per_set[first[4:0]] == 6) continue;
    if (!lines_used.exists(second) && per_set[second[4:0]] >= 6 - int'(first[4:0] == second[4:0] &&
                                                                   !lines_used.exists(first)))
      continue;
    if (!lines_used.exists(first)) per_set[first[4:0]]++;
    lines_used[first] = 1;
    if (!lines_used.exists(second)) per_set[second[4:0]]++;
    lines_used[second] = 1;
    chosen.push_back(keys[i]);
  end
  $display("  %0d lookups on %0d bucket lines", chosen.size(), lines_used.size());
  for (int b = 0; b < 256; b++) u_mem.hold_reads(path_bucket_line(3, b));
  foreach (chosen[i]) submit(i % QUEUES, OP_LOOKUP, 3, 8, chosen[i].key, 0, 0, id);
  for (int q = 0; q < QUEUES; q++) ring(q);
  repeat (3000) @(posedge clk);

  // Every held fill belongs to a line with a conflict-table entry
  fills = 0;
  for (int b = 0; b < 256; b++) fills += u_mem.held_reads(path_bucket_line(3, b));
  $display("  %0d lookups waiting on %0d held bucket fills", pending.size(), fills);

  // Host atomics on lines of buffer sets 24 to 31, from four streams
  path_lct_worst = 0;
  path_lct_streams_done = 0;
  for (int stream = 0; stream < 4; stream++) begin
    fork
      automatic int s = stream;
      begin
        for (int n = 0; n < 12; n++) begin
          far_beat_t beats[$];
          bit [47:0] addr;
          longint start;
          addr  = SCRATCH + 48'h1000 + 48'((24 + 2 * s + n % 2) * 64) + 48'(64 * 32 * (n / 2));
          start = cycle;
          if (n % 2 == 0) u_host.far(6'(30 + s), FAR_FAA64, addr, '0, '0, 128'h1, beats);
          else u_host.far(6'(30 + s), FAR_CAS64, addr, '0, '0, 128'h5, beats);
          if (beats.size() != 1 || !(beats[0].status inside {FAR_OK, FAR_CMP_FAIL}))
            dv_error($sformatf("host request on %0h: %0d beats, status %0d", addr, beats.size(),
                               beats.size() != 0 ? beats[0].status : 3'd7));
          if (int'(cycle - start) > path_lct_worst) path_lct_worst = int'(cycle - start);
        end
        path_lct_streams_done++;
      end
    join_none
  end
  wait (path_lct_streams_done == 4);
  $display("  slowest host request %0d cycles, bound 2L + 256 = 496", path_lct_worst);
  if (path_lct_worst > 496) dv_error($sformatf("host request took %0d cycles, over the bound of 496", path_lct_worst));
  if (pending.size() == 0) dv_error("the lookups did not wait for their fills");
  path_disarm_all();
  wait_idle(60000, ok);
  path_no_kicks(kicks);
  path_check_stats(3, chosen.size(), 0, 0, 0, kicks, 0, 0);
  path_end("path_lct_full");
endtask

// Host requests that change no slot, on random lines of the stress tables
task automatic path_stress_host(sch_case_key keys[$], int stream, ref bit stop, ref int sent);
  while (!stop) begin
    sch_case_key key;
    far_beat_t beats[$];
    bit [47:0] addr;
    bit [63:0] guess;
    bit [511:0] data;
    bit [1:0] resp;
    bit poison;
    int number;
    key = keys[$urandom_range(keys.size() - 1)];
    number = key.table_number;
    addr = path_slot_addr(number, $urandom_range((1 << setups[number].log2) - 1),
                          $urandom_range(setups[number].mode ? 7 : 3));
    guess = {$urandom, $urandom};
    case ($urandom_range(4))
      0: begin
        u_host.far(6'(40 + stream), FAR_FAA64, addr, '0, '0, '0, beats);
        if (beats.size() != 1 || beats[0].status != FAR_OK || !beats[0].applied)
          dv_error($sformatf("FAA64 of zero on %0h: status %0d", addr, beats[0].status));
      end
      1: begin
        u_host.far(6'(44 + stream), FAR_CAS64, addr, '0, {64'h0, guess}, {64'h0, guess}, beats);
        if (beats.size() != 1 || (beats[0].status == FAR_OK) != (beats[0].data[63:0] == guess) ||
            !(beats[0].status inside {FAR_OK, FAR_CMP_FAIL}))
          dv_error($sformatf("CAS64 of a value over itself on %0h: status %0d", addr,
                             beats[0].status));
      end
      2: begin
        int copies;
        u_host.far(6'(48 + stream), FAR_READ2, path_slot_addr(number, key.primary, 0),
                   path_slot_addr(number, key.alternate, 0), '0, '0, beats);
        copies = 0;
        for (int b = 0; b < beats.size(); b++) begin
          for (int s = 0; s < (setups[number].mode ? 8 : 4); s++) begin
            if (setups[number].mode == 0 && beats[b].data[128*s+:64] == key.key[63:0]) copies++;
          end
        end
        if (beats.size() != 2 || copies > 1)
          dv_error($sformatf("READ2 of the pair of key %0h: %0d beats, %0d copies",
                             key.key[63:0], beats.size(), copies));
      end
      3: begin
        u_host.load({addr[47:6], 6'h0}, 8'(40 + stream), data, resp, poison);
        if (resp != 0 || poison) dv_error($sformatf("host load of %0h: RRESP %0d", addr, resp));
      end
      default: begin
        u_host.store({addr[47:6], 6'h0}, 8'(44 + stream), {16{32'hFFFF_FFFF}}, '0, resp);
        if (resp != 0) dv_error($sformatf("empty host store to %0h: BRESP %0d", addr, resp));
      end
    endcase
    sent++;
  end
endtask

// Random commands from 16 queues on a full inline and pointer table, with host
// requests on the same lines, memory reordering and port backpressure
task automatic test_path_stress();
  sch_case_key keys[2][$];
  sch_case_key all_keys[$];
  bit [31:0] ids[2][$];
  int counts[2][4];
  int kicks[9];
  int stash;
  int total;
  int host_sent;
  bit stop;
  bit ok;
  longint start;
  if (!$value$plusargs("PATH_STRESS_OPS=%d", total)) total = 20480;
  path_start("path_stress");
  u_mem.set_backpressure(20, 20, 20);
  path_place("stress", 3);
  path_place("stress", 4);
  path_group("stress", keys[0], 3);
  path_group("stress", keys[1], 4);
  foreach (keys[t, i]) all_keys.push_back(keys[t][i]);
  enable_table(3, 8, 64, 2);
  enable_table(4, 8, 64, 2);
  for (int q = 0; q < QUEUES; q++) enable_queue(q);
  start = cycle;
  stop = 0;
  host_sent = 0;
  fork
    path_stress_host(all_keys, 0, stop, host_sent);
    path_stress_host(all_keys, 1, stop, host_sent);
    path_stress_host(all_keys, 2, stop, host_sent);
    path_stress_host(all_keys, 3, stop, host_sent);
    begin
      for (int n = 0; n < total; n++) begin
        int t;
        int q;
        int pick;
        int pick_op;
        bit [7:0] op;
        bit [63:0] value;
        bit [31:0] id;
        t = n % 2;
        q = (n / 2) % QUEUES;
        pick = q + QUEUES * $urandom_range(keys[t].size() / QUEUES - 1);
        // Deletes are rarer so that the tables stay near 90% load
        pick_op = $urandom_range(99);
        op = pick_op < 47 ? OP_LOOKUP : pick_op < 72 ? OP_INSERT : pick_op < 92 ? OP_UPSERT : OP_DELETE;
        new_value(keys[t][pick], op == OP_UPSERT, value);
        submit(q, op, keys[t][pick].table_number, keys[t][pick].length, keys[t][pick].key, value, 0,
               id);
        counts[t][op-1]++;
        if (op == OP_INSERT || op == OP_UPSERT) ids[t].push_back(id);
        if (n % 256 == 255) begin
          for (int r = 0; r < QUEUES; r++) ring(r);
          $display("  %0d of %0d commands sent, %0d host requests, cycle %0d", n + 1, total,
                   host_sent, cycle - start);
        end
      end
      for (int r = 0; r < QUEUES; r++) ring(r);
      wait_idle(60000, ok);
      stop = 1;
    end
  join
  $display("  %0d commands and %0d host requests in %0d cycles", total, host_sent, cycle - start);
  foreach (path_log_seen[i]) path_check_log_shape(path_log_seen[i], path_log_seen[i][13:8], 8);
  u_mem.set_backpressure(0, 0, 0);
  for (int t = 0; t < 2; t++) begin
    path_tally(ids[t], kicks, stash);
    $display("  table %0d: kicks 0 to 8 %0d %0d %0d %0d %0d %0d %0d %0d %0d, %0d stashed", 3 + t,
             kicks[0], kicks[1], kicks[2], kicks[3], kicks[4], kicks[5], kicks[6], kicks[7],
             kicks[8], stash);
    path_check_stats(3 + t, counts[t][0], counts[t][1], counts[t][2], counts[t][3], kicks, -1,
                     stash);
  end
  path_end("path_stress");
endtask

// Same-key commands queued behind an insert that must go to the stash
task automatic test_path_stash_chain();
  sch_case_key key;
  sch_case_key spares[$];
  sch_case_key none[$];
  int route[$];
  int kicks[9];
  int lookups;
  bit [31:0] id;
  bit [63:0] value;
  bit ok;
  path_start("path_stash_chain");
  path_place("chain2", 0);
  path_group("new2", spares);
  key = spares[0];
  path_images[0].add_key(key);
  enable_table(0, 1, 256, 2);
  enable_queue(0);
  value = {$urandom, $urandom} | 64'h1;
  submit(0, OP_INSERT, 0, 8, key.key, key.value, 0, id);
  pending[id].allowed = st(ST_INSERTED_STASH);
  submit(0, OP_LOOKUP, 0, 8, key.key, 0, 0, id);
  submit(0, OP_INSERT, 0, 8, key.key, value, 0, id);
  submit(0, OP_UPSERT, 0, 8, key.key, value, 0, id);
  submit(0, OP_LOOKUP, 0, 8, key.key, 0, 0, id);
  submit(0, OP_DELETE, 0, 8, key.key, 0, 0, id);
  submit(0, OP_LOOKUP, 0, 8, key.key, 0, 0, id);
  submit(0, OP_INSERT, 0, 8, key.key, value, 0, id);
  pending[id].allowed = st(ST_INSERTED_STASH);
  ring(0);
  wait_idle(40000, ok);
  enable_queue(1);
  enable_queue(2);
  enable_queue(3);
  path_check_stashed(0, null, 1);
  path_lookup_all(0, path_images[0], none, lookups);
  path_no_kicks(kicks);
  path_check_stats(0, lookups + 3, 3, 1, 1, kicks, 0, 2);
  path_end("path_stash_chain");
endtask
