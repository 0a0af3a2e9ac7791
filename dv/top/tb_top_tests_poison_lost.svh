// Move step whose poisoned destination cannot be written

localparam bit [7:0] POISON_ECC_UNCORR = 8'h05;
localparam int POISON_FAILS = 2 + REVERT_REWRITES;

// Every failed write but the third rewrite's is a WRITE_SLVERR, and the
// write with no byte after the step succeeds
localparam int POISON_WRITE_SLVERRS = POISON_FAILS - 1;

// Read the error log until a record shows up, keeping every record read
task automatic poison_wait_record(ref bit [63:0] records[$], input bit [7:0] code,
                                  bit [47:0] info, int timeout);
  bit [63:0] more[$];
  int waited;
  waited = 0;
  while (open_records(records, OPEN_UNIT_FAU, code, info, '1) == 0 && waited < timeout) begin
    repeat (50) @(posedge clk);
    waited += 50;
    read_errlog(more);
    foreach (more[i]) records.push_back(more[i]);
  end
endtask

// The copy of the first step is poisoned in the buffer and its line write
// fails, so the restore writes the destination slot alone. That slot write
// and its three rewrites fail too, and the write that repeats the line
// after the step carries no byte.
task automatic test_move_poison_lost();
  sch_case_key key;
  sch_case_key spares[$];
  sch_case_key none[$];
  sch_case_key placed[$];
  sch_path_image prior;
  int route[$];
  int logs[$];
  int lookups;
  int dest_bucket;
  int dest_slot;
  int copies;
  int bucket;
  int slot;
  int write_slverrs;
  int uncorr;
  int clear_lost_at;
  int line_lost_at;
  line_addr_t source;
  line_addr_t destination;
  line_data_t source_before;
  line_data_t dest_before;
  line_data_t log;
  bit [63:0] slot_strb;
  bit [63:0] records[$];
  bit [63:0] value;
  bit [47:0] dest_addr;
  bit [31:0] insert_id;
  bit [31:0] count;
  bit [1:0] resp;
  bit [511:0] loaded;
  bit poisoned;
  bit seen;
  bit ok;
  path_chain_setup("move_poison_lost", 2, key, spares, route);
  source = path_bucket_line(0, route[route.size()-2]);
  destination = path_bucket_line(0, route[route.size()-1]);
  dest_addr = {destination, 6'h0};
  source_before = u_mem.peek(source);
  dest_before = u_mem.peek(destination);
  prior = path_read_image(0, path_images[0]);
  foreach (prior.by_id[i]) if (path_copies(0, prior.by_id[i], bucket, slot, value) == 1)
    placed.push_back(prior.by_id[i]);
  $display("  source line %0h, destination line %0h", source, destination);

  // Hold the path at its log write, with every write of the destination failing
  path_arm_log();
  u_mem.inject_wr_slverr(destination, POISON_FAILS);
  submit_forced(0, OP_INSERT, key, key.value, st(ST_MEM_ERROR), insert_id);
  ring(0);
  path_wait_log(1, 40000, seen);
  if (!seen) begin
    dv_error("no move log write of the path");
    path_end("move_poison_lost");
    return;
  end
  log = path_log_seen[0];
  path_node(log, int'(log[19:16]) - 1, dest_bucket, dest_slot);
  if (dest_bucket != route[route.size()-1])
    dv_error($sformatf("last node in bucket %0h, expected %0h", dest_bucket, route[route.size()-1]));
  slot_strb = 64'hFFFF << (16 * dest_slot);
  $display("  path logged, destination slot %0d", dest_slot);

  // Poison the next buffer line write, which is the copy of the first step
  read_errlog(records);
  u_reg.write_expect(SCH_REG_ECC_INJECT, 32'h1 << SCH_REG_ECC_INJECT_DOUBLE);
  start_write_watch();
  path_disarm_all();
  wait_idle(40000, ok);
  if (ok) $display("  insert: %s", status_name(last_status[insert_id]));

  // Wait for the lost line's record, which can follow the completion
  records.delete();
  poison_wait_record(records, OPEN_LINE_LOST, dest_addr, 5000);
  write_watch = 0;
  plan_show_records(records);

  // Check the records of the destination line and their order
  write_slverrs = open_records(records, OPEN_UNIT_FAU, OPEN_WRITE_SLVERR, dest_addr, '1);
  uncorr = open_records(records, OPEN_UNIT_FAU, POISON_ECC_UNCORR, dest_addr, '1);
  if (write_slverrs != POISON_WRITE_SLVERRS)
    dv_error($sformatf("%0d WRITE_SLVERR records of the destination, expected %0d",
                       write_slverrs, POISON_WRITE_SLVERRS));
  if (uncorr != 1)
    dv_error($sformatf("%0d ECC_UNCORR records of the destination, expected 1", uncorr));
  if (open_records(records, OPEN_UNIT_FAU, LOST_CODE, dest_addr, '1) != 1)
    dv_error("no single MOVE_CLEAR_LOST record of the destination");
  if (open_records(records, OPEN_UNIT_FAU, OPEN_LINE_LOST, dest_addr, '1) != 1)
    dv_error("no single LINE_LOST record of the destination");
  if (records.size() != POISON_WRITE_SLVERRS + 3)
    dv_error($sformatf("%0d records, expected %0d of the destination line", records.size(),
                       POISON_WRITE_SLVERRS + 3));
  clear_lost_at = -1;
  line_lost_at = -1;
  foreach (records[i]) begin
    if (records[i][55:48] == LOST_CODE) clear_lost_at = i;
    if (records[i][55:48] == OPEN_LINE_LOST) line_lost_at = i;
  end
  if (line_lost_at < clear_lost_at) dv_error("LINE_LOST placed before MOVE_CLEAR_LOST");
  u_reg.read(SCH_REG_ECC_UNCORR_COUNT, count, resp);
  if (count == 0) dv_error("ECC_UNCORR_COUNT reads 0");
  $display("  %0d WRITE_SLVERR and %0d ECC_UNCORR records, ECC_UNCORR_COUNT %0d", write_slverrs,
           uncorr, count);

  // Check the destination's writes: the copy, the slot writes, then no byte
  if (writes_to(source, source) != 0)
    dv_error($sformatf("%0d writes of the source line", writes_to(source, source)));
  begin
    mem_write_t dest_writes[$];
    foreach (mem_writes[i]) if (mem_writes[i].line == destination) dest_writes.push_back(mem_writes[i]);
    if (dest_writes.size() != POISON_FAILS + 1)
      dv_error($sformatf("%0d writes of the destination line, expected %0d", dest_writes.size(),
                         POISON_FAILS + 1));
    foreach (dest_writes[i]) begin
      bit [63:0] expected;
      expected = i == 0 ? '1 : i == dest_writes.size() - 1 ? '0 : slot_strb;
      if (dest_writes[i].strb != expected)
        dv_error($sformatf("destination write %0d has WSTRB %016h, expected %016h", i,
                           dest_writes[i].strb, expected));
    end
  end
  if (u_mem.peek(source) != source_before) dv_error("the source line changed in card memory");
  if (u_mem.peek(destination) != dest_before) dv_error("the destination line changed in card memory");
  u_mem.clear_errors();

  // A load after the record fills the line again from card memory
  u_host.load(dest_addr, 8'd92, loaded, resp, poisoned);
  if (resp != 2'b00 || poisoned || loaded != dest_before)
    dv_error($sformatf("load of the destination: RRESP %0d RUSER %0d, %s card memory", resp,
                       poisoned, loaded == dest_before ? "matches" : "differs from"));

  // Every key where it was, and the path's log line still valid
  path_lookup_all(0, prior, none, lookups);
  lost_valid_logs(logs);
  if (logs.size() != 1) dv_error($sformatf("%0d valid move log lines, expected 1", logs.size()));

  // Disable and enable the table, which repairs from card memory
  u_reg.write_expect(tctl(0, SCH_REG_TCTL_CTRL), 32'h0);
  wait_table_empty(0);
  table_repaired[0] = 0;
  enable_table(0, 8, 256, 2);
  open_no_valid_log("after the repair");
  foreach (placed[i]) begin
    copies = path_copies(0, placed[i], bucket, slot, value);
    if (copies != 1)
      dv_error($sformatf("key %0h in %0d slots after the repair", placed[i].key[63:0], copies));
  end
  $display("  %0d keys each in one slot after the repair", placed.size());
  path_end("move_poison_lost");
endtask
