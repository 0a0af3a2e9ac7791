// Every move log line parked by a lost move step

localparam int LOG_FULL_SLOTS = 4;
localparam int LOG_FULL_TARGET = 246;
localparam int LOG_FULL_KICKS = 8;
localparam int LOG_FULL_BUDGET = 256;
localparam int LOG_FULL_RETRIES = 2;
localparam int LOG_FULL_IDLE = 20000;
localparam bit [7:0] LOG_FULL_CLEAR_LOST = 8'h0C;

// The copying write, the restore and the restore's three rewrites
localparam int LOG_FULL_FAILS = 2 + REVERT_REWRITES;

bit log_full_loaded = 0;

task automatic log_full_load();
  string path;
  if (log_full_loaded) return;
  if (!$value$plusargs("LOG_FULL_CASES=%s", path)) path = "dv/tests/cases/log_full_cases.txt";
  load_cases(path);
  log_full_loaded = 1;
endtask

function automatic int log_full_placed(sch_path_image image);
  int count;
  count = 0;
  for (int b = 0; b < image.buckets; b++) count += image.used(b);
  return count;
endfunction

// Next new key whose buckets are both full and whose search finds a path
function automatic sch_case_key log_full_pick(sch_path_image image, sch_case_key fresh[$],
                                              ref int next, output int kicks);
  sch_case_key key;
  while (next < fresh.size()) begin
    key = fresh[next];
    next++;
    if (image.used(key.primary) < LOG_FULL_SLOTS || image.used(key.alternate) < LOG_FULL_SLOTS)
      continue;
    if (image.verdict(
            key.primary, key.alternate, LOG_FULL_KICKS, LOG_FULL_BUDGET, kicks
        ) == PATH_FOUND)
      return key;
  end
  kicks = -1;
  return null;
endfunction

// Card lines of table 0, its stash and the move log
function automatic void log_full_lines(output line_addr_t lines[$]);
  lines.delete();
  for (int b = 0; b < (1 << setups[0].log2); b++) lines.push_back(path_bucket_line(0, b));
  for (int s = 0; s < 8; s++) lines.push_back(line_of(setups[0].stash) + line_addr_t'(s));
  for (int i = 0; i < PATH_LOG_LINES; i++) lines.push_back(open_log_line(i));
endfunction

function automatic void log_full_snapshot(output line_data_t image[line_addr_t]);
  line_addr_t lines[$];
  image.delete();
  log_full_lines(lines);
  foreach (lines[i]) image[lines[i]] = u_mem.peek(lines[i]);
endfunction

// Compare card memory with a snapshot, leaving out one line
function automatic void log_full_same(string when, line_data_t image[line_addr_t],
                                      line_addr_t except = '1);
  int changed;
  changed = 0;
  foreach (image[line]) begin
    if (line == except || u_mem.peek(line) == image[line]) continue;
    if (changed < 4) dv_error($sformatf("%s: card line %0h changed", when, line));
    changed++;
  end
  if (changed != 0) $display("  %s: %0d card lines changed", when, changed);
endfunction

task automatic log_full_end();
  path_disarm_all();
  u_mem.clear_errors();
  end_test("log_full");
endtask

// Fill the table by commands until the target number of keys sits in its buckets
task automatic log_full_fill(sch_case_key fill[$], ref sch_path_image image, output bit ok);
  bit [31:0] id;
  int next;
  int placed;
  next = 0;
  placed = 0;
  ok = 1;
  while (placed < LOG_FULL_TARGET) begin
    if (next + LOG_FULL_TARGET - placed > fill.size()) begin
      dv_error($sformatf("fill keys used up with %0d keys in the buckets", placed));
      ok = 0;
      return;
    end
    for (int i = placed; i < LOG_FULL_TARGET; i++) begin
      submit(0, OP_INSERT, 0, 8, fill[next].key, fill[next].value, 0, id);
      next++;
    end
    ring(0);
    wait_idle(LOG_FULL_IDLE, ok);
    if (!ok) return;
    image  = path_read_image(0, image);
    placed = log_full_placed(image);
    $display("  %0d fill inserts sent, %0d keys in the buckets", next, placed);
  end
endtask

// One path insert whose first step loses its destination line: MEM_ERROR,
// one parked log line, and card memory as before once the table is invalidated
task automatic log_full_lost_path(int round, sch_case_key key, int kicks, sch_path_image image,
                                  ref int parked[$], output bit ok);
  line_data_t saved[line_addr_t];
  line_data_t log;
  line_data_t held;
  line_addr_t destination;
  bit [63:0] records[$];
  bit [31:0] id;
  int index;
  int bucket;
  int slot;
  int write_records;
  int lost_records;
  log_full_snapshot(saved);
  path_log_seen.delete();
  path_arm_log();
  submit_forced(0, OP_INSERT, key, key.value, st(ST_MEM_ERROR), id);
  ring(0);

  // Find the path's log line while its write is held, then fail the destination
  open_wait_held_log(LOG_FULL_IDLE, index);
  if (index < 0 || path_log_seen.size() != 1) begin
    dv_error($sformatf("insert %0d: %0d log writes seen, none held", round, path_log_seen.size()));
    ok = 0;
    return;
  end
  log = path_log_seen[0];
  path_check_log(log, image, 0, key, kicks);
  path_node(log, int'(log[19:16]) - 1, bucket, slot);
  destination = path_bucket_line(0, bucket);
  foreach (parked[i])
    if (parked[i] == index)
      dv_error($sformatf("insert %0d took parked log line %0d", round, index));
  u_mem.fail_writes(destination, LOG_FULL_FAILS);
  path_disarm_all();
  wait_idle(LOG_FULL_IDLE, ok);
  if (!ok) return;
  invalidate_table(0);
  $display("  insert %0d: %s, log line %0d, %0d kicks, destination bucket %0h slot %0d", round,
           status_name(last_status[id]), index, kicks, bucket, slot);
  if (u_mem.fail_writes_left(destination) != 0)
    dv_error($sformatf(
             "insert %0d: %0d failures of the destination left",
             round,
             u_mem.fail_writes_left(
                 destination
             )
             ));
  u_mem.clear_errors();

  // Check the four failed writes and the lost line of the destination
  read_errlog(records);
  write_records = open_records(records, OPEN_UNIT_FAU, OPEN_WRITE_SLVERR, {destination, 6'h0}, '1);
  lost_records = open_records(records, OPEN_UNIT_FAU, LOG_FULL_CLEAR_LOST, {destination, 6'h0}, '1);
  if (records.size() != LOG_FULL_FAILS || write_records != LOG_FULL_FAILS - 1 ||
      lost_records != 1) begin
    dv_error($sformatf(
             "insert %0d: %0d error records, expected %0d WRITE_SLVERR and %s %0h",
             round,
             records.size(),
             LOG_FULL_FAILS - 1,
             "one MOVE_CLEAR_LOST of line",
             destination
             ));
    plan_show_records(records);
  end

  // Check that the log line stays valid and nothing else changed
  held = u_mem.peek(open_log_line(index));
  if (held != log)
    dv_error($sformatf(
             "insert %0d: log line %0d holds %0h in card memory, written %0h",
             round,
             index,
             held[19:0],
             log[19:0]
             ));
  log_full_same($sformatf("insert %0d", round), saved, open_log_line(index));
  parked.push_back(index);
endtask

// Look up every key of the case file from queue 0
task automatic log_full_lookups(sch_case_key fill[$], sch_case_key fresh[$], output bit ok);
  sch_case_key keys[$];
  bit [31:0] id;
  keys = {fill, fresh};
  foreach (keys[i]) begin
    submit(0, OP_LOOKUP, 0, 8, keys[i].key, 0, 0, id);
    if (i % 64 == 63) ring(0);
  end
  ring(0);
  wait_idle(LOG_FULL_IDLE, ok);
  if (ok) $display("  %0d lookups done", keys.size());
endtask

task automatic test_log_full();
  sch_case_key fill[$];
  sch_case_key fresh[$];
  sch_case_key key;
  sch_path_image image;
  line_data_t saved[line_addr_t];
  line_addr_t lines[$];
  bit [63:0] records[$];
  bit [31:0] id;
  int parked[$];
  int logs[$];
  int next;
  int kicks;
  bit ok;
  start_test("log_full");
  log_full_load();
  keys_of("logfill", 0, fill);
  keys_of("lognew", 0, fresh);
  u_mem.set_latency(4, 12);
  enable_table(0, LOG_FULL_KICKS, LOG_FULL_BUDGET, LOG_FULL_RETRIES);
  enable_queue(0);
  image = new(0, setups[0].mode, setups[0].log2);
  foreach (fill[i]) image.add_key(fill[i]);
  foreach (fresh[i]) image.add_key(fresh[i]);

  // Fill to 96% of the slots
  log_full_fill(fill, image, ok);
  if (!ok) begin
    log_full_end();
    return;
  end

  // Park every log line with a path that loses its destination line
  next = 0;
  for (int round = 0; round < PATH_LOG_LINES; round++) begin
    key = log_full_pick(image, fresh, next, kicks);
    if (key == null) begin
      dv_error($sformatf("no new key needs a path for insert %0d", round));
      log_full_end();
      return;
    end
    log_full_lost_path(round, key, kicks, image, parked, ok);
    if (!ok) begin
      log_full_end();
      return;
    end
  end
  lost_valid_logs(logs);
  $display("  %0d move log lines valid in card memory", logs.size());
  if (logs.size() != PATH_LOG_LINES)
    dv_error($sformatf("%0d valid move log lines, expected %0d", logs.size(), PATH_LOG_LINES));

  // Check that lookups still complete
  log_full_lookups(fill, fresh, ok);
  if (!ok) begin
    log_full_end();
    return;
  end

  // Send a path insert with no log line free, which must end in MEM_ERROR
  // and write nothing
  key = log_full_pick(image, fresh, next, kicks);
  if (key == null) begin
    dv_error("no new key needs a path for the insert with every line parked");
    log_full_end();
    return;
  end
  log_full_snapshot(saved);
  log_full_lines(lines);
  start_write_watch();
  submit_forced(0, OP_INSERT, key, key.value, st(ST_MEM_ERROR), id);
  ring(0);
  wait_idle(LOG_FULL_IDLE, ok);
  write_watch = 0;
  if (!ok) begin
    dv_error("the path insert with every log line parked never completed");
    log_full_end();
    return;
  end
  $display("  insert with every line parked: %s", status_name(last_status[id]));
  foreach (lines[i])
    if (writes_to(lines[i], lines[i]) != 0)
      dv_error($sformatf("the insert with every line parked wrote card line %0h", lines[i]));
  log_full_same("insert with every line parked", saved);
  read_errlog(records);
  if (records.size() != 0) begin
    dv_error($sformatf("%0d error records from the insert with every line parked", records.size()));
    plan_show_records(records);
  end

  // Disable, wait for the table to empty, and enable, which repairs
  $display("  disable and enable table 0");
  u_reg.write_expect(tctl(0, SCH_REG_TCTL_CTRL), 32'h0);
  wait_table_empty(0);
  log_full_snapshot(saved);
  table_repaired[0] = 0;
  enable_table(0, LOG_FULL_KICKS, LOG_FULL_BUDGET, LOG_FULL_RETRIES);
  open_no_valid_log("after the repair");

  // Expect no slot cleared, because every lost line was written back with
  // its old content before the repair and holds no second copy
  if (repair_copies.size() != 0)
    dv_error($sformatf("%0d slots for the repair to clear, expected none", repair_copies.size()));
  for (int i = 0; i < PATH_LOG_LINES; i++) saved.delete(open_log_line(i));
  log_full_same("repair", saved);

  // Run a path again
  image = path_read_image(0, image);
  key   = log_full_pick(image, fresh, next, kicks);
  if (key == null) begin
    dv_error("no new key needs a path after the repair");
    log_full_end();
    return;
  end
  path_log_seen.delete();
  submit(0, OP_INSERT, 0, 8, key.key, key.value, 0, id);
  pending[id].allowed = st(ST_INSERTED);
  ring(0);
  wait_idle(LOG_FULL_IDLE, ok);
  if (ok) begin
    $display("  path insert after the repair: %s with %0d kicks, %0d expected", status_name(
             last_status[id]), last_kicks[id], kicks);
    if (int'(last_kicks[id]) != kicks)
      dv_error($sformatf("%0d kicks, the shortest path has %0d", last_kicks[id], kicks));
    if (path_log_seen.size() != 1)
      dv_error($sformatf("%0d paths logged for one insert", path_log_seen.size()));
    else path_check_log(path_log_seen[0], image, 0, key, kicks);
    void'(path_check_moves(0, image, key, kicks));
    open_no_valid_log("after the last path");
  end
  log_full_end();
endtask
