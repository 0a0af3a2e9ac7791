// Move step whose destination line is lost

localparam bit [7:0] LOST_CODE = 8'h0C;
localparam int LOST_FAILS = 1 + REVERT_REWRITES;
localparam int LOST_INSERTS = 48;
localparam int LOST_LATER = 4;
localparam bit [7:0] LOST_LINE_LOST = 8'h04;

// Valid move log lines in card memory
function automatic void lost_valid_logs(output int indexes[$]);
  indexes.delete();
  for (int i = 0; i < PATH_LOG_LINES; i++) if (u_mem.peek(open_log_line(i)) & line_data_t'(1))
    indexes.push_back(i);
endfunction

// Send path inserts on table 3 with the log held, and give the most paths that
// waited at once. A log line given as parked must never be written.
task automatic lost_fill_mover(sch_case_key spares[$], int first, int parked, output int peak);
  bit [31:0] id;
  int held;
  int waited;
  int settle;
  bit ok;
  path_log_seen.delete();
  path_arm_log();
  for (int i = first; i < first + LOST_INSERTS && i < spares.size(); i++)
    submit(i % QUEUES, OP_INSERT, 3, 8, spares[i].key, spares[i].value, 0, id);
  for (int q = 0; q < QUEUES; q++) ring(q);

  // Watch the held log lines until the count has stayed put for a while
  peak = 0;
  waited = 0;
  settle = 0;
  while (waited < 20000 && settle < 3000) begin
    @(posedge clk);
    waited++;
    settle++;
    held = 0;
    for (int i = 0; i < PATH_LOG_LINES; i++) if (u_mem.held_writes(open_log_line(i)) != 0) held++;
    if (held > peak) begin
      peak = held;
      settle = 0;
    end
    if (parked >= 0 && u_mem.held_writes(open_log_line(parked)) != 0) begin
      dv_error($sformatf("a path took the parked move log line %0d", parked));
      parked = -1;
    end
  end
  $display("  %0d of %0d move log lines held at once, %0d inserts still open", peak,
           PATH_LOG_LINES, pending.size());

  // Let the paths go
  path_disarm_all();
  wait_idle(60000, ok);
  $display("  inserts done at cycle %0d, %0d paths logged", cycle, path_log_seen.size());
  foreach (path_log_seen[i]) path_check_log_shape(path_log_seen[i], 3, 8);
endtask

task automatic lost_check_load(line_addr_t line, string what);
  bit [511:0] loaded;
  bit [1:0] resp;
  bit poison;
  u_host.load({line, 6'h0}, 8'd91, loaded, resp, poison);
  if (resp != 0 || poison || loaded != u_mem.peek(line))
    dv_error($sformatf("host load of the %s line: response %0d, %s card memory", what, resp,
                       loaded == u_mem.peek(line) ? "matches" : "differs from"));
endtask

// The destination's clearing write and its three rewrites fail after the
// source's did, so the step reverts and loses the destination line. With
// keep_copy the later writes of that line fail too, so card memory keeps the
// victim's copy there until the repair.
task automatic lost_case(string name, bit keep_copy);
  sch_case_key key;
  sch_case_key victim;
  sch_case_key spares[$];
  sch_case_key stress[$];
  sch_case_key none[$];
  sch_path_image prior;
  int route[$];
  int logs[$];
  int lookups;
  int source_bucket;
  int dest_bucket;
  int bucket;
  int slot;
  int copies;
  int peak;
  int parked;
  int dest_records;
  int later_records;
  line_addr_t source;
  line_addr_t destination;
  line_data_t source_before;
  line_data_t dest_before;
  line_data_t data;
  line_data_t log;
  bit [63:0] records[$];
  bit [63:0] value;
  bit [31:0] insert_id;
  bit two_copies;
  bit ok;
  path_chain_setup(name, 2, key, spares, route);
  source_bucket = route[route.size()-2];
  dest_bucket = route[route.size()-1];
  source = path_bucket_line(0, source_bucket);
  destination = path_bucket_line(0, dest_bucket);
  source_before = u_mem.peek(source);
  dest_before = u_mem.peek(destination);
  prior = path_read_image(0, path_images[0]);
  $display("  source line %0h, destination line %0h", source, destination);

  // Fail the clear and its rewrites, then the destination's after its copy
  u_mem.fail_writes(source, LOST_FAILS);
  u_mem.fail_writes(destination, keep_copy ? LOST_FAILS + LOST_LATER : LOST_FAILS, 1);
  submit_forced(0, OP_INSERT, key, key.value, st(ST_MEM_ERROR), insert_id);
  ring(0);
  wait_idle(40000, ok);
  repeat (1500) @(posedge clk);
  if (!ok) begin
    path_end(name);
    return;
  end
  $display("  insert: %s; %0d writes of the source line, %0d of the destination line",
           status_name(last_status[insert_id]), path_writes.exists(source) ? path_writes[source] : 0,
           path_writes.exists(destination) ? path_writes[destination] : 0);
  if (u_mem.fail_writes_left(source) != 0 ||
      u_mem.fail_writes_left(destination) > (keep_copy ? LOST_LATER : 0))
    dv_error($sformatf("failures left unused: %0d of the source, %0d of the destination",
                       u_mem.fail_writes_left(source), u_mem.fail_writes_left(destination)));
  u_mem.clear_errors();

  // Check the path's log line, still valid
  lost_valid_logs(logs);
  if (logs.size() != 1) begin
    dv_error($sformatf("%0d valid move log lines after the lost step, expected 1", logs.size()));
    path_end(name);
    return;
  end
  parked = logs[0];
  log = u_mem.peek(open_log_line(parked));
  path_check_log(log, prior, 0, key, route.size() - 1);
  path_node(log, int'(log[19:16]) - 2, bucket, slot);
  victim = prior.key_at(bucket, slot);
  if (bucket != source_bucket || victim == null) begin
    dv_error($sformatf("first step's source is bucket %0h slot %0d, expected a key of bucket %0h",
                       bucket, slot, source_bucket));
    path_end(name);
    return;
  end
  $display("  log line %0d parked, victim %0h", parked, victim.key[63:0]);

  // Check the error records: four for the source's clears, at least the first
  // failure of the destination, and the lost destination line. A failed
  // later write of that line can add its own records.
  read_errlog(records);
  plan_show_records(records);
  later_records = 0;
  if (keep_copy) begin
    later_records = open_records(records, OPEN_UNIT_FAU, LOST_LINE_LOST, {destination, 6'h0}, '1);
    if (later_records > 1) dv_error($sformatf("%0d LINE_LOST records", later_records));
  end
  if (open_records(records, OPEN_UNIT_FAU, OPEN_WRITE_SLVERR, {source, 6'h0}, '1) != LOST_FAILS)
    dv_error($sformatf("%0d WRITE_SLVERR records of the source line, expected %0d",
                       open_records(records, OPEN_UNIT_FAU, OPEN_WRITE_SLVERR, {source, 6'h0}, '1),
                       LOST_FAILS));
  dest_records = open_records(records, OPEN_UNIT_FAU, OPEN_WRITE_SLVERR, {destination, 6'h0}, '1);
  if (dest_records < 1 || dest_records > (keep_copy ? LOST_FAILS + LOST_LATER : LOST_FAILS))
    dv_error($sformatf("%0d WRITE_SLVERR records of the destination line", dest_records));
  if (open_records(records, OPEN_UNIT_FAU, LOST_CODE, {destination, 6'h0}, '1) != 1)
    dv_error("no single MOVE_CLEAR_LOST record with the destination line");
  if (records.size() != LOST_FAILS + dest_records + later_records + 1)
    dv_error($sformatf("%0d error records, expected %0d", records.size(),
                       LOST_FAILS + dest_records + later_records + 1));

  // The revert's source write landed. The destination keeps the copy or, if
  // the line was written again later, lost it.
  if (u_mem.peek(source) != source_before)
    dv_error("the source line differs from its content before the step");
  data = u_mem.peek(destination);
  copies = 0;
  for (int s = 0; s < 4; s++) begin
    if (data[128*s+:64] == victim.key[63:0]) begin
      copies++;
      data[128*s+:128] = '0;
    end
  end
  if (data != dest_before || copies > 1)
    dv_error("the destination line holds more than the old content and the victim's copy");
  $display("  destination line in card memory %s the victim's copy", copies != 0 ? "holds" : "lost");

  // Look every key up, the victim where the buffer has it
  path_lookup_all(0, path_images[0], none, lookups);

  // Check that the mover runs with one slot fewer
  if (!keep_copy) begin
    path_place("stress", 3);
    path_group("stress", stress, 3);
    spares.delete();
    foreach (stress[i]) if (stress[i].place_bucket < 0) spares.push_back(stress[i]);
    enable_table(3, 8, 64, 2);
    for (int q = 4; q < QUEUES; q++) enable_queue(q);
    lost_fill_mover(spares, 0, parked, peak);
    if (peak != PATH_LOG_LINES - 1)
      dv_error($sformatf("%0d paths waited at once beside the parked one, expected %0d", peak,
                         PATH_LOG_LINES - 1));
  end
  lost_valid_logs(logs);
  if (logs.size() != 1 || logs[0] != parked)
    dv_error($sformatf("%0d valid move log lines before the repair", logs.size()));

  // Disable and enable the table, which repairs from card memory
  u_reg.write_expect(tctl(0, SCH_REG_TCTL_CTRL), 32'h0);
  wait_table_empty(0);
  copies = path_copies(0, victim, bucket, slot, value);
  two_copies = copies == 2;
  $display("  victim in %0d slots of card memory before the repair", copies);
  table_repaired[0] = 0;
  enable_table(0, 8, 256, 2);
  open_no_valid_log("after the repair");
  copies = path_copies(0, victim, bucket, slot, value);
  if (copies != 1 || bucket != (two_copies ? dest_bucket : source_bucket))
    dv_error($sformatf("after the repair the victim is in %0d slots, the last in bucket %0h",
                       copies, bucket));
  path_images[0] = path_read_image(0, path_images[0]);
  path_lookup_all(0, path_images[0], none, lookups);

  if (keep_copy) begin
    if (!two_copies) dv_error("card memory lost the victim's second copy before the repair");

    // A line that left the buffer is loaded as card memory holds it
    lost_check_load(destination, "destination");
    lost_check_load(source, "source");
    path_end(name);
    return;
  end

  // Check that every slot is back
  lost_fill_mover(spares, LOST_INSERTS, -1, peak);
  if (peak != PATH_LOG_LINES)
    dv_error($sformatf("%0d paths waited at once after the repair, expected %0d", peak,
                       PATH_LOG_LINES));

  // Look up the keys that the paths inserted
  for (int i = 0; i < 2 * LOST_INSERTS && i < spares.size(); i++) begin
    bit [31:0] id;
    submit(i % QUEUES, OP_LOOKUP, 3, 8, spares[i].key, 0, 0, id);
  end
  for (int q = 0; q < QUEUES; q++) ring(q);
  wait_idle(40000, ok);
  path_end(name);
endtask

task automatic test_move_clear_lost();
  lost_case("move_clear_lost", 0);
endtask

task automatic test_move_clear_lost_kept();
  lost_case("move_clear_lost_kept", 1);
endtask
