// Outcomes of log, repair, lost-line and region cases

localparam bit [3:0] OPEN_UNIT_FAU = 4'd2;
localparam bit [3:0] OPEN_UNIT_BFS = 4'd7;
localparam bit [3:0] OPEN_UNIT_MOV = 4'd8;
localparam bit [7:0] OPEN_FILL_SLVERR = 8'h01;
localparam bit [7:0] OPEN_FILL_POISON = 8'h02;
localparam bit [7:0] OPEN_WRITE_SLVERR = 8'h03;
localparam bit [7:0] OPEN_LINE_LOST = 8'h04;
localparam bit [7:0] OPEN_STASH_READ = 8'h0E;
localparam bit [7:0] OPEN_SEARCH_READ = 8'h0F;
localparam bit [7:0] OPEN_HOST_REGION = 8'h10;

// Count the records of one unit and code whose masked information matches
function automatic int open_records(bit [63:0] records[$], bit [3:0] unit, bit [7:0] code,
                                    bit [47:0] info, bit [47:0] mask);
  int count;
  count = 0;
  foreach (records[i])
  if (records[i][59:56] == unit && records[i][55:48] == code &&
      (records[i][47:0] & mask) == (info & mask))
    count++;
  return count;
endfunction

function automatic line_addr_t open_log_line(int index);
  return line_of(MOVE_LOG_BASE) + line_addr_t'(index);
endfunction

// Log line that holds a write now, or -1
function automatic int open_held_log();
  for (int i = 0; i < PATH_LOG_LINES; i++) if (u_mem.held_writes(open_log_line(i)) != 0) return i;
  return -1;
endfunction

task automatic open_wait_held_log(int timeout, output int index);
  int waited;
  waited = 0;
  index  = open_held_log();
  while (index < 0 && waited < timeout) begin
    @(posedge clk);
    waited++;
    index = open_held_log();
  end
endtask

// Wait for a table's enable to end, ready or failed
task automatic open_wait_enable(int number, output bit [31:0] status);
  bit [1:0] resp;
  int waited;
  waited = 0;
  do begin
    repeat (8) @(posedge clk);
    waited += 8;
    u_reg.read(tctl(number, SCH_REG_TCTL_STATUS), status, resp);
  end while ((status[SCH_REG_TSTATUS_REPAIR] ||
              !(status[SCH_REG_TSTATUS_READY] || status[SCH_REG_TSTATUS_STASH_ERROR])) &&
             waited < 20000);
  if (status[SCH_REG_TSTATUS_REPAIR])
    dv_error($sformatf("enable of table %0d never ended", number));
endtask

// Check that an enable keeps running for a number of cycles
task automatic open_still_repairing(int number, int cycles, string what);
  bit [31:0] status;
  bit [ 1:0] resp;
  for (int c = 0; c < cycles; c += 50) begin
    repeat (50) @(posedge clk);
    u_reg.read(tctl(number, SCH_REG_TCTL_STATUS), status, resp);
    if (status[SCH_REG_TSTATUS_READY] || status[SCH_REG_TSTATUS_STASH_ERROR] ||
        !status[SCH_REG_TSTATUS_REPAIR]) begin
      dv_error($sformatf(
               "table %0d status %08h with %s held, expected REPAIR alone", number, status, what));
      return;
    end
  end
endtask

function automatic void open_no_valid_log(string when, int except = -1);
  line_data_t log;
  for (int i = 0; i < PATH_LOG_LINES; i++) begin
    if (i == except) continue;
    log = u_mem.peek(open_log_line(i));
    if (log[0]) dv_error($sformatf("move log line %0d VALID %s", i, when));
  end
endfunction

// Log write made in card memory and answered SLVERR, with no retry left
task automatic test_log_abandon();
  sch_case_key key;
  sch_case_key spares[$];
  sch_case_key none[$];
  sch_path_image prior;
  int route[$];
  int kicks[9];
  int lookups;
  int index;
  bit [63:0] records[$];
  bit [31:0] id;
  bit ok;
  path_chain_setup("log_abandon", 0, key, spares, route);
  prior = path_read_image(0, path_images[0]);
  read_errlog(records);

  // Hold the path's log write, then let it land with SLVERR
  path_arm_log();
  submit(0, OP_INSERT, 0, key.length, key.key, key.value, 0, id);
  pending[id].allowed = st(ST_INSERTED_STASH);
  ring(0);
  open_wait_held_log(40000, index);
  if (index < 0) begin
    dv_error("no move log write seen");
    path_end("log_abandon");
    return;
  end
  $display("  log line %0d written and answered SLVERR", index);
  u_mem.inject_wr_slverr_applied(open_log_line(index), 1);
  path_disarm_all();
  wait_idle(40000, ok);
  if (!ok) begin
    path_end("log_abandon");
    return;
  end
  if (u_mem.applied_slverr_count() != 1)
    dv_error($sformatf("%0d applied write SLVERRs given, expected 1", u_mem.applied_slverr_count()
             ));

  // Check that the abandoned path cleared the line card memory took
  open_no_valid_log("after the abandoned path");
  read_errlog(records);
  plan_show_records(records);
  plan_expect_record(records, OPEN_UNIT_MOV, OPEN_WRITE_SLVERR, {open_log_line(index), 6'h0},
                     "WRITE_SLVERR of the log write");

  // Check that nothing moved and the key went to the stash
  void'(path_check_moves(0, prior, null, 0));
  path_check_stashed(0, key, 1);
  path_lookup_all(0, path_images[0], none, lookups);
  path_no_kicks(kicks);
  path_check_stats(0, lookups, 1, 0, 0, kicks, 0, 1);
  path_end("log_abandon");
endtask

// SLVERR on the write that clears VALID, then a reset and the repair
task automatic test_log_clear_error();
  sch_case_key key;
  sch_case_key spares[$];
  sch_case_key none[$];
  sch_path_image prior;
  line_data_t bucket_lines[$];
  line_data_t log;
  int route[$];
  int kicks[9];
  int lookups;
  int index;
  bit [63:0] records[$];
  bit [31:0] id;
  bit ok;
  path_chain_setup("log_clear_error", 2, key, spares, route);
  prior = path_read_image(0, path_images[0]);
  read_errlog(records);

  // Hold only the writes that clear VALID
  for (int i = 0; i < PATH_LOG_LINES; i++)
    u_mem.hold_writes(open_log_line(i), 0, line_data_t'(1), line_data_t'(0));
  submit(0, OP_INSERT, 0, key.length, key.key, key.value, 0, id);
  pending[id].allowed = st(ST_INSERTED);
  ring(0);
  open_wait_held_log(40000, index);
  if (index < 0) begin
    dv_error("no write clearing VALID seen");
    path_end("log_clear_error");
    return;
  end
  $display("  VALID clear of log line %0d answered SLVERR", index);
  u_mem.inject_wr_slverr(open_log_line(index), 1);
  path_disarm_all();
  wait_idle(40000, ok);
  if (!ok) begin
    path_end("log_clear_error");
    return;
  end

  // Check the insert's outcome and the path kept in the line
  path_no_kicks(kicks);
  if (last_status[id] != ST_INSERTED || last_kicks[id] != 4'd2)
    dv_error($sformatf(
             "insert %s with %0d kicks, expected INSERTED with 2",
             status_name(
                 last_status[id]
             ),
             last_kicks[id]
             ));
  kicks[2] = 1;
  path_images[0] = path_check_moves(0, prior, key, 2);
  read_errlog(records);
  plan_show_records(records);
  plan_expect_record(records, OPEN_UNIT_MOV, OPEN_WRITE_SLVERR, {open_log_line(index), 6'h0},
                     "WRITE_SLVERR of the VALID clear");
  repeat (2000) @(posedge clk);
  log = u_mem.peek(open_log_line(index));
  if (!log[0]) dv_error("log line written again after its failed VALID clear");
  else path_check_log(log, prior, 0, key, 2);
  open_no_valid_log("beside the failed clear", index);
  path_lookup_all(0, path_images[0], none, lookups);
  path_check_stats(0, lookups, 1, 0, 0, kicks, 0, 0);

  // Reset, and check that the repair only clears the stale line
  $display("  reset and enable with the stale log line");
  for (int b = 0; b < prior.buckets; b++)
    bucket_lines.push_back(u_mem.peek(path_bucket_line(0, b)));
  path_cut();
  table_repaired[0] = 0;
  setup_block_keep_log();
  enable_table(0, 8, 256, 2);
  for (int b = 0; b < prior.buckets; b++)
    if (u_mem.peek(path_bucket_line(0, b)) != bucket_lines[b])
      dv_error($sformatf("repair changed bucket %0h of a path that had ended", b));
  open_no_valid_log("after the repair");
  path_end("log_clear_error");
endtask

// Insert on the chain image and reset between the first step's copy and clear
task automatic open_cut_step(string name, output sch_case_key victim, output int route[$],
                             output line_addr_t source);
  sch_case_key key;
  sch_case_key spares[$];
  int bucket;
  int slot;
  int copies;
  bit [63:0] value;
  bit [31:0] id;
  bit seen;
  path_chain_setup(name, 2, key, spares, route);
  source = path_bucket_line(0, route[route.size()-2]);
  victim = null;
  for (int s = 0; s < 4; s++)
    if (path_images[0].other_bucket(route[route.size()-2], s) == route[route.size()-1])
      victim = path_images[0].key_at(route[route.size()-2], s);
  path_arm(source);
  submit(0, OP_INSERT, 0, key.length, key.key, key.value, 0, id);
  ring(0);
  path_wait_held(source, 40000, seen);
  if (!seen) dv_error("no clearing write of the first step");
  copies = path_copies(0, victim, bucket, slot, value);
  if (copies != 2) dv_error($sformatf("%0d copies of the moving key before the cut", copies));
  path_cut();
  models[0].entries.delete(sch_table_model::name(8, key.key));
  table_repaired[0] = 0;
endtask

// A cut step, a log line of another table and an unreadable log line, with
// the repair's writes held
task automatic test_repair_acks();
  sch_case_key victim;
  int route[$];
  int bucket;
  int slot;
  int copies;
  int used;
  int foreign;
  int unreadable;
  int waited;
  line_addr_t source;
  line_data_t log;
  line_data_t foreign_log;
  line_data_t unreadable_log;
  bit [63:0] value;
  bit [63:0] records[$];
  bit [31:0] status;
  bit seen;
  open_cut_step("repair_acks", victim, route, source);

  // Copy the cut line under table 1, and make another copy unreadable
  used = -1;
  for (int i = 0; i < PATH_LOG_LINES; i++) begin
    log = u_mem.peek(open_log_line(i));
    if (log[0]) used = i;
  end
  if (used < 0) begin
    dv_error("no VALID move log line after the cut");
    path_end("repair_acks");
    return;
  end
  foreign = (used + 1) % PATH_LOG_LINES;
  unreadable = (used + 2) % PATH_LOG_LINES;
  foreign_log = u_mem.peek(open_log_line(used));
  foreign_log[13:8] = 6'd1;
  u_mem.backdoor_write(open_log_line(foreign), foreign_log);
  unreadable_log = u_mem.peek(open_log_line(used));
  u_mem.backdoor_write(open_log_line(unreadable), unreadable_log);
  u_mem.inject_poison(open_log_line(unreadable), 1);
  $display("  cut path in log line %0d, table 1 copy in %0d, poisoned copy in %0d", used, foreign,
           unreadable);
  read_errlog(records);

  // Enable with the repair's slot clear and VALID clears held
  u_mem.hold_writes(source, 0);
  for (int i = 0; i < PATH_LOG_LINES; i++)
    u_mem.hold_writes(open_log_line(i), 0, line_data_t'(1), line_data_t'(0));
  setup_block_keep_log();
  enable_table(0, 8, 256, 2, 0);
  path_wait_held(source, 20000, seen);
  if (!seen) dv_error("the repair wrote nothing to the source line");
  open_still_repairing(0, 400, "the slot clear");

  $display("  slot clear let go, VALID clear held");
  u_mem.release_writes(source);
  waited = 0;
  while (u_mem.held_writes(
      open_log_line(used)
  ) == 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (u_mem.held_writes(open_log_line(used)) == 0)
    dv_error($sformatf("the repair never cleared VALID of log line %0d", used));
  open_still_repairing(0, 400, "the VALID clear");
  u_mem.end_holds();
  open_wait_enable(0, status);
  if ((status & 32'hF) != (32'h1 << SCH_REG_TSTATUS_READY))
    dv_error($sformatf("table 0 status %08h after the repair, expected READY", status));
  table_repaired[0] = 1;

  // Check one copy, the cut line cleared and the other two untouched
  copies = path_copies(0, victim, bucket, slot, value);
  $display("  after the repair the key is in %0d slot (bucket %0h)", copies, bucket);
  if (copies != 1 || bucket != route[route.size()-1])
    dv_error($sformatf("repair left %0d copies, the last in bucket %0h", copies, bucket));
  log = u_mem.peek(open_log_line(used));
  if (log[0]) dv_error("the repaired log line is still VALID");
  if (u_mem.peek(open_log_line(foreign)) != foreign_log)
    dv_error("the repair of table 0 changed a log line of table 1");
  if (u_mem.peek(open_log_line(unreadable)) != unreadable_log)
    dv_error("the repair changed a log line it could not read");
  read_errlog(records);
  plan_show_records(records);
  plan_expect_record(records, OPEN_UNIT_MOV, OPEN_FILL_POISON, {open_log_line(unreadable), 6'h0},
                     "FILL_POISON of the log read");

  // Clear the leftover lines so that later enables see an empty log
  u_mem.backdoor_write(open_log_line(foreign), '0);
  u_mem.backdoor_write(open_log_line(unreadable), '0);
  path_end("repair_acks");
endtask

// A repair whose pair read or slot clear fails
task automatic open_repair_error_case(string name, bit clear_fails);
  sch_case_key victim;
  sch_case_key none[$];
  int route[$];
  int bucket;
  int slot;
  int copies;
  int lookups;
  line_addr_t source;
  line_addr_t destination;
  bit [63:0] value;
  bit [63:0] records[$];
  bit [31:0] status;
  bit [31:0] id;
  bit ok;
  open_cut_step(name, victim, route, source);
  read_errlog(records);

  // The source line is also in the pair before the cut one, so the read
  // error goes on the destination line, which only the cut pair reads
  destination = path_bucket_line(0, route[route.size()-1]);
  if (clear_fails) u_mem.inject_wr_slverr(source, 1);
  else u_mem.inject_rd_slverr(destination, 1);
  if (clear_fails) $display("  repair with SLVERR on the clear of the source line");
  else $display("  repair with SLVERR on the pair read of the destination line");
  setup_block_keep_log();
  enable_table(0, 8, 256, 2, 0);
  open_wait_enable(0, status);
  if ((status & 32'hF) != (32'h1 << SCH_REG_TSTATUS_READY))
    dv_error($sformatf("table 0 status %08h after the repair, expected READY", status));
  table_repaired[0] = 1;
  open_no_valid_log("after the repair");
  read_errlog(records);
  plan_show_records(records);
  foreach (records[i])
    if (records[i][59:56] == OPEN_UNIT_MOV)
      dv_error($sformatf("mover record %02h for a failed repair access", records[i][55:48]));
  for (int q = 0; q < 4; q++) enable_queue(q);
  poll_on = 1;

  if (clear_fails) begin
    // Check the cleared slot, written again by the invalidate
    plan_expect_record(records, OPEN_UNIT_FAU, OPEN_WRITE_SLVERR, {source, 6'h0},
                       "WRITE_SLVERR of the repair's clear");
    submit(0, OP_LOOKUP, 0, 8, victim.key, 0, 0, id);
    ring(0);
    wait_idle(20000, ok);
    invalidate_table(0);
    copies = path_copies(0, victim, bucket, slot, value);
    if (copies != 1 || bucket != route[route.size()-1])
      dv_error($sformatf("%0d copies after the rewrite, the last in bucket %0h", copies, bucket));
  end else begin
    // Check both copies, then delete the key
    plan_expect_record(records, OPEN_UNIT_FAU, OPEN_FILL_SLVERR, {destination, 6'h0},
                       "FILL_SLVERR of the repair's pair read");
    copies = path_copies(0, victim, bucket, slot, value);
    if (copies != 2) dv_error($sformatf("%0d copies after a skipped pair, expected 2", copies));
    submit(0, OP_LOOKUP, 0, 8, victim.key, 0, 0, id);
    submit(0, OP_DELETE, 0, 8, victim.key, 0, 0, id);
    submit(0, OP_LOOKUP, 0, 8, victim.key, 0, 0, id);
    ring(0);
    wait_idle(20000, ok);
    copies = path_copies(0, victim, bucket, slot, value);
    if (copies != 0) dv_error($sformatf("%0d copies after the delete", copies));
    path_images[0] = path_read_image(0, path_images[0]);
  end
  path_lookup_all(0, path_read_image(0, path_images[0]), none, lookups);
  path_end(name);
endtask

task automatic test_repair_errors();
  open_repair_error_case("repair_read_error", 0);
  open_repair_error_case("repair_clear_error", 1);
endtask

// A path of table 0 while the enable of table 5 reads the log
task automatic test_repair_beside_path();
  sch_case_key key;
  sch_case_key spares[$];
  sch_case_key none[$];
  sch_path_image prior;
  line_addr_t held;
  int route[$];
  int kicks[9];
  int lookups;
  int waited;
  bit [31:0] status;
  bit [31:0] id;
  bit [1:0] resp;
  bit ok;
  path_chain_setup("repair_beside_path", 2, key, spares, route);
  prior = path_read_image(0, path_images[0]);
  held  = open_log_line(PATH_LOG_LINES - 1);
  u_mem.hold_reads(held, 0);
  enable_table(5, 8, 64, 2, 0);
  waited = 0;
  while (u_mem.held_reads(
      held
  ) == 0 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000) dv_error("the enable of table 5 never read the last log line");

  // Let the path start, or give it 3,000 cycles, then let the log read go
  submit(0, OP_INSERT, 0, key.length, key.key, key.value, 0, id);
  pending[id].allowed = st(ST_INSERTED);
  ring(0);
  waited = 0;
  while (path_log_seen.size() == 0 && waited < 3000) begin
    @(posedge clk);
    waited++;
  end
  $display("  path %s while table 5 repairs", path_log_seen.size() != 0 ? "logged" : "not logged");
  u_reg.read(tctl(5, SCH_REG_TCTL_STATUS), status, resp);
  if (!status[SCH_REG_TSTATUS_REPAIR] || status[SCH_REG_TSTATUS_READY])
    dv_error($sformatf("table 5 status %08h with a log read held", status));
  u_mem.end_holds();
  open_wait_enable(5, status);
  if ((status & 32'hF) != (32'h1 << SCH_REG_TSTATUS_READY))
    dv_error($sformatf("table 5 status %08h after its enable, expected READY", status));
  wait_idle(40000, ok);

  // Check the path as on a quiet table
  path_no_kicks(kicks);
  if (last_kicks[id] != 4'd2) dv_error($sformatf("%0d kicks, the path has 2", last_kicks[id]));
  kicks[2] = 1;
  if (path_log_seen.size() != 1)
    dv_error($sformatf("%0d paths logged for one insert", path_log_seen.size()));
  else path_check_log(path_log_seen[0], prior, 0, key, 2);
  path_images[0] = path_check_moves(0, prior, key, 2);
  open_no_valid_log("after the path");
  path_lookup_all(0, path_images[0], none, lookups);
  path_check_stats(0, lookups, 1, 0, 0, kicks, 0, 0);
  path_end("repair_beside_path");
endtask

// A failed bucket read of the path search
task automatic open_search_case(string name, bit poisoned);
  sch_case_key key;
  sch_case_key spares[$];
  sch_case_key none[$];
  sch_path_image prior;
  sch_path_image searched;
  path_verdict_e verdict;
  line_addr_t line;
  int route[$];
  int kicks[9];
  int expected_kicks;
  int lookups;
  int found;
  bit [63:0] records[$];
  bit [31:0] id;
  bit ok;
  path_chain_setup(name, 2, key, spares, route);
  prior = path_read_image(0, path_images[0]);
  read_errlog(records);
  line = path_bucket_line(0, route[1]);
  if (poisoned) u_mem.inject_poison(line, 1);
  else u_mem.inject_rd_slverr(line, 1);
  $display("  bucket %0h at distance 1 %s", route[1], poisoned ? "poisoned" : "returns SLVERR");

  // Predict the insert from the model's search without the failed bucket
  searched = path_read_image(0, path_images[0]);
  searched.fail_read(route[1]);
  verdict = searched.verdict(key.primary, key.alternate, 8, 256, expected_kicks);
  $display("  model search without bucket %0h: %s", route[1],
           verdict == PATH_FOUND ? $sformatf("a path of %0d kicks", expected_kicks) :
           verdict == PATH_NONE ? "no path" : "either outcome");
  if (verdict == PATH_FREE) dv_error("the setup leaves the outcome of the search open");
  submit(0, OP_INSERT, 0, key.length, key.key, key.value, 0, id);
  pending[id].allowed = verdict == PATH_FOUND ? st(ST_INSERTED) :
      verdict == PATH_NONE ? st(ST_INSERTED_STASH) : st(ST_INSERTED) | st(ST_INSERTED_STASH);
  ring(0);
  wait_idle(40000, ok);
  if (!ok) begin
    path_end(name);
    return;
  end
  $display("  insert: %s with %0d kicks", status_name(last_status[id]), last_kicks[id]);
  if (verdict == PATH_FOUND && int'(last_kicks[id]) != expected_kicks)
    dv_error($sformatf("insert took %0d kicks, expected %0d", last_kicks[id], expected_kicks));

  // Check the search record's status in bits 10:8 and the fill record
  read_errlog(records);
  plan_show_records(records);
  found = open_records(
      records,
      OPEN_UNIT_BFS,
      OPEN_SEARCH_READ,
      {
        37'd0, read_error_status(poisoned), 8'd0
      },
      SEARCH_READ_INFO_MASK
  );
  if (found != 1)
    dv_error($sformatf("%0d SEARCH_READ records with status %0d", found, read_error_status(poisoned)
             ));
  plan_expect_record(records, OPEN_UNIT_FAU, poisoned ? OPEN_FILL_POISON : OPEN_FILL_SLVERR, {
                     line, 6'h0}, "fill record of the search read");

  // Check the table as the search left it
  path_no_kicks(kicks);
  if (last_status[id] == ST_INSERTED) begin
    kicks[last_kicks[id]] = 1;
    path_images[0] = path_check_moves(0, prior, key, int'(last_kicks[id]));
  end else begin
    void'(path_check_moves(0, prior, null, 0));
  end
  path_check_stashed(0, key, last_status[id] == ST_INSERTED_STASH);
  path_lookup_all(0, path_images[0], none, lookups);
  path_end(name);
endtask

task automatic test_search_read_error();
  open_search_case("search_read_slverr", 0);
  open_search_case("search_read_poison", 1);
endtask

// Store whose writes all fail, and what card memory and a later load hold
task automatic open_lost_case(string what, line_addr_t line, bit first_applied, bit second_applied,
                              bit [31:0] pattern);
  line_data_t older;
  line_data_t data;
  line_data_t card;
  line_data_t failed[$];
  bit [511:0] loaded;
  bit [63:0] records[$];
  bit [1:0] resp;
  bit poison;
  $display("  %s", what);
  read_errlog(records);
  older = u_mem.peek(line);
  data  = {16{pattern}};
  if (first_applied) u_mem.inject_wr_slverr_applied(line, 1);
  else u_mem.inject_wr_slverr(line, 1);
  u_host.store({line, 6'h0}, 8'd9, data, '1, resp);
  if (resp != RESP_CODE_SLVERR)
    dv_error($sformatf("%s: store BRESP %0d, expected SLVERR", what, resp));
  if (second_applied) u_mem.inject_wr_slverr_applied(line, 1);
  else u_mem.inject_wr_slverr(line, 1);
  invalidate_table(5);

  // Check card memory against the allowed lines and the one the memory took
  card   = u_mem.peek(line);
  failed = '{data, data};
  if (!lost_line_ok(older, failed, card))
    dv_error(
        $sformatf(
        "%s: card memory holds %0h, neither the older line nor a failed write", what, card[63:0]));
  if (card != ((first_applied || second_applied) ? data : older))
    dv_error($sformatf(
             "%s: card memory holds %0h, the memory model took %s",
             what,
             card[63:0],
             (first_applied || second_applied) ? "a failed write" : "none"
             ));
  u_host.load({line, 6'h0}, 8'd10, loaded, resp, poison);
  if (resp != 0 || poison || loaded != card)
    dv_error($sformatf(
             "%s: load after the lost line got RRESP %0d data %0h, card holds %0h",
             what,
             resp,
             loaded[63:0],
             card[63:0]
             ));
  read_errlog(records);
  plan_expect_record(records, OPEN_UNIT_FAU, OPEN_WRITE_SLVERR, {line, 6'h0}, "WRITE_SLVERR");
  plan_expect_record(records, OPEN_UNIT_FAU, OPEN_LINE_LOST, {line, 6'h0}, "LINE_LOST");
  u_mem.clear_errors();
endtask

task automatic test_line_lost();
  line_addr_t line;
  bit [1:0] resp;
  start_test("line_lost");
  enable_table(5);
  line = line_of(setups[5].base) + 42'd5;
  u_host.store({line, 6'h0}, 8'd8, {16{32'h0BAD_0001}}, '1, resp);
  if (resp != 0) dv_error($sformatf("first store: BRESP %0d", resp));
  open_lost_case("first write made, rewrite refused", line, 1, 0, 32'h1111_2222);
  open_lost_case("first write refused, rewrite made", line, 0, 1, 32'h3333_4444);
  open_lost_case("both writes made", line, 1, 1, 32'h5555_6666);
  open_lost_case("both writes refused", line, 0, 0, 32'h7777_8888);

  // Empty the line for the dump check
  u_host.store({line, 6'h0}, 8'd8, '0, '1, resp);
  if (resp != 0) dv_error($sformatf("last store: BRESP %0d", resp));
  end_test("line_lost");
endtask

// Pointer stash after a reset: the first enable fails on line 2, the host
// writes that line, and the next enable is ready. Lines 4 to 7 are never read.
task automatic test_pointer_stash_lines();
  localparam int NUMBER = 1;
  line_addr_t stash;
  bit [63:0] records[$];
  bit [31:0] status;
  bit [511:0] loaded;
  bit [1:0] resp;
  bit poison;
  int found;
  int waited;
  start_test("pointer_stash_lines");
  stash = line_of(setups[NUMBER].stash);
  read_errlog(records);

  // Poison lines 2 and 6, fail lines 4, 5 and 7, and hold line 3
  $display("  first enable with line 2 poisoned and errors on lines 4 to 7");
  u_mem.inject_poison(stash + 42'd2, 1);
  u_mem.inject_poison(stash + 42'd6, 1);
  u_mem.inject_rd_slverr(stash + 42'd4, 1);
  u_mem.inject_rd_slverr(stash + 42'd5, 1);
  u_mem.inject_rd_slverr(stash + 42'd7, 1);
  u_mem.hold_reads(stash + 42'd3, 0);
  path_reads.delete();
  enable_table(NUMBER, 8, 64, 2, 0);
  waited = 0;
  while (u_mem.held_reads(
      stash + 42'd3
  ) == 0 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000) dv_error("the enable never read stash line 3");
  region_store("stash line 2 during the enable", {stash + 42'd2, 6'h0}, 1);
  u_mem.end_holds();
  open_wait_enable(NUMBER, status);
  if ((status & 32'hF) != (32'h1 << SCH_REG_TSTATUS_STASH_ERROR))
    dv_error($sformatf("table %0d status %08h, expected STASH_ERROR", NUMBER, status));
  u_reg.read_expect(tctl(NUMBER, SCH_REG_TCTL_CTRL), 32'h0, 32'h1);
  read_errlog(records);
  plan_show_records(records);
  found = open_records(records, 4'd5, OPEN_STASH_READ, stash_read_info(NUMBER, 2, 1),
                       STASH_READ_INFO_MASK);
  if (found != 1) dv_error($sformatf("%0d STASH_READ records for poisoned line 2", found));
  if (open_records(records, 4'd5, OPEN_STASH_READ, '0, '0) != 1)
    dv_error("STASH_READ records for lines other than line 2");
  plan_expect_record(records, OPEN_UNIT_FAU, OPEN_HOST_REGION, {stash + 42'd2, 6'h0},
                     "HOST_REGION of the store during the enable");

  // Write the failed line from the host, then enable again
  $display("  store to line 2 after the failed enable, then the next enable");
  repeat (8) @(posedge clk);
  u_host.store({stash + 42'd2, 6'h0}, 8'd12, '0, '1, resp);
  if (resp != 0) dv_error($sformatf("store after the failed enable: BRESP %0d", resp));
  u_host.load({stash + 42'd2, 6'h0}, 8'd13, loaded, resp, poison);
  if (resp != 0 || poison || loaded != '0)
    dv_error($sformatf("load of the written line: RRESP %0d RUSER %0d", resp, poison));
  if (u_mem.peek(stash + 42'd2) != '0) dv_error("the store is not in card memory");
  enable_table(NUMBER);
  read_errlog(records);
  if (open_records(records, 4'd5, OPEN_STASH_READ, '0, '0) != 0)
    dv_error("STASH_READ records from the second enable");

  // Check that the enables read lines 0 to 3 and never lines 4 to 7
  for (int l = 0; l < 8; l++) begin
    int reads;
    reads = path_reads.exists(stash + 42'(l)) ? path_reads[stash+42'(l)] : 0;
    if ((l < 4) != (reads != 0))
      dv_error($sformatf("stash line %0d read %0d times by the enables", l, reads));
  end
  u_mem.clear_errors();
  end_test("pointer_stash_lines");
endtask

// Host stores to a queue's SQ around the time IDLE sets
task automatic test_queue_idle_window();
  localparam int QUEUE = 2;
  localparam int COMMANDS = 4;
  sch_case_key keys[$];
  line_addr_t cq_line;
  line_addr_t sq_line;
  line_data_t data;
  line_data_t held_before;
  bit [31:0] status;
  bit [31:0] id;
  bit [1:0] resp;
  int refused;
  far_beat_t beats[$];
  bit [63:0] records[$];
  int served;
  int taken;
  int waited;
  start_test("queue_idle_window");
  u_mem.set_latency(20, 40);
  keys_of("ops", 0, keys);
  enable_table(0);
  enable_queue(QUEUE);
  cq_line = line_of(cq_base(QUEUE));
  for (int i = 0; i < (1 << cq_log2[QUEUE]) / 4; i++) u_mem.hold_writes(cq_line + 42'(i), 0);
  for (int i = 0; i < COMMANDS; i++)
    submit(QUEUE, OP_INSERT, 0, keys[QUEUE+16*i].length, keys[QUEUE+16*i].key,
           keys[QUEUE+16*i].value, 0, id);
  ring(QUEUE);
  waited = 0;
  while (u_mem.held_writes(
      cq_line
  ) == 0 && waited < 10000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 10000) dv_error("no CQ line write was held");

  // Disable the queue and store while IDLE is clear
  queue_on[QUEUE] = 0;
  u_reg.write_expect(qreg(QUEUE, SCH_REG_Q_CTRL), 32'h0);
  u_reg.read(qreg(QUEUE, SCH_REG_Q_STATUS), status, resp);
  if (status[SCH_REG_QSTATUS_IDLE]) dv_error("IDLE set with the CQ line write held");
  sq_line = line_of(sq_base(QUEUE)) + 42'(2 * COMMANDS);
  read_errlog(records);
  region_store("SQ line before IDLE", {sq_line, 6'h0}, 1);
  u_host.far(6'd30, FAR_READ2, {sq_line, 6'h0}, setups[0].base, '0, '0, beats);
  if (!far_refusal_ok(beats))
    dv_error($sformatf(
             "READ2 of an SQ line in use: %0d beats, first status %0d",
             beats.size(),
             beats.size() != 0 ? beats[0].status : 3'd7
             ));

  // Store one line after another while the CQ write is let go. Each store
  // is either refused with nothing written or served and in card memory.
  $display("  stores across the CQ write and IDLE");
  refused = 0;
  served  = 0;
  fork
    begin
      repeat (30) @(posedge clk);
      u_mem.end_holds();
    end
    begin
      for (int i = 1; i < 24; i++) begin
        held_before = u_mem.peek(sq_line + 42'(i));
        for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom;
        u_host.store({sq_line + 42'(i), 6'h0}, 8'd14, data, '1, resp);
        if (resp == 0) begin
          served++;
          if (u_mem.peek(sq_line + 42'(i)) != data)
            dv_error($sformatf("store %0d answered OKAY and not in card memory", i));
        end else begin
          refused++;
          if (served != 0) dv_error($sformatf("store %0d refused after a store was served", i));
          if (u_mem.peek(sq_line + 42'(i)) != held_before)
            dv_error($sformatf("refused store %0d changed card memory", i));
        end
      end
    end
  join
  $display("  %0d stores refused, %0d served", refused, served);
  if (refused == 0) dv_error("no store refused while the CQ write was held");
  wait_queue_idle(QUEUE);
  drain_cq(QUEUE, taken);
  if (taken != COMMANDS) dv_error($sformatf("%0d entries taken, expected %0d", taken, COMMANDS));

  // Store well after IDLE
  repeat (8) @(posedge clk);
  region_store("SQ line after IDLE", {sq_line, 6'h0}, 0);
  region_store("CQ line after IDLE", {cq_line, 6'h0}, 0);

  // Check one record for each refused store and none for the READ2
  read_errlog(records);
  if (open_records(records, OPEN_UNIT_FAU, OPEN_HOST_REGION, '0, '0) != refused + 1)
    dv_error($sformatf(
             "%0d HOST_REGION records for %0d refused stores",
             open_records(
                 records, OPEN_UNIT_FAU, OPEN_HOST_REGION, '0, '0
             ),
             refused + 1
             ));
  end_test("queue_idle_window");
endtask
