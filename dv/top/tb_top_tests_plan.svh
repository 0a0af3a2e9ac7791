// Memory errors, maintenance, far channel and host shape tests

// Byte address of a line on its memory port, with the interleave bit taken out
function automatic bit [47:0] plan_port_addr(line_addr_t line);
  return 48'({line[41:1], 6'b0});
endfunction

// Line of a key's bucket
function automatic line_addr_t plan_bucket(sch_case_key key, bit alternate);
  return line_of(setups[key.table_number].base) + 42'(alternate ? key.alternate : key.primary);
endfunction

// Address of an inline key's value word in card memory, or zero when absent
function automatic bit [47:0] plan_value_addr(sch_case_key key);
  for (int b = 0; b < 2; b++) begin
    line_addr_t line;
    line_data_t data;
    line = plan_bucket(key, b);
    data = u_mem.peek(line);
    for (int s = 0; s < 4; s++)
    if (data[128*s+:64] == key.key[63:0]) return {line, 6'(16 * s + 8)};
  end
  return '0;
endfunction

// Check the error log against the records a case must leave
task automatic plan_expect_record(bit [63:0] records[$], bit [3:0] unit, bit [7:0] code,
                                  bit [47:0] info, string what);
  if (!has_record(records, unit, code, info))
    dv_error($sformatf("no %s record (unit %0d code %02h info %0h)", what, unit, code, info));
endtask

task automatic plan_show_records(bit [63:0] records[$]);
  foreach (records[i])
  $display("  error log: unit %0d code %02h info %0h", records[i][59:56], records[i][55:48],
           records[i][47:0]);
endtask

// Start a flush or invalidate and wait for it, or give up
task automatic plan_maint(int number, int bit_index, int timeout, output int waited);
  u_reg.write_expect(tctl(number, SCH_REG_TCTL_CTRL), 32'h1 | (32'h1 << bit_index));
  plan_maint_wait(number, bit_index, timeout, waited);
endtask

task automatic plan_maint_wait(int number, int bit_index, int timeout, output int waited);
  bit [31:0] data;
  bit [1:0] resp;
  waited = 0;
  do begin
    repeat (8) @(posedge clk);
    waited += 8;
    u_reg.read(tctl(number, SCH_REG_TCTL_CTRL), data, resp);
  end while (data[bit_index] && waited < timeout);
  if (data[bit_index])
    dv_error($sformatf("table %0d: %s still running after %0d cycles", number,
                       bit_index == SCH_REG_TCTRL_FLUSH ? "flush" : "invalidate", waited));
  u_reg.read(tctl(number, SCH_REG_TCTL_STATUS), data, resp);
  if (data[SCH_REG_TSTATUS_MAINT])
    dv_error($sformatf("table %0d: TABLE_STATUS.MAINT set after the request ended", number));
endtask

// Replace the response code of the first read or write of a line on its port.
// The code is forced on the bench net for the one beat, so the memory model
// still performs the access as it would.
task automatic plan_bad_response(line_addr_t line, bit is_write, bit [1:0] code, int timeout,
                                 output bit done);
  bit [47:0] addr;
  bit [7:0] id;
  bit found;
  int port;
  int waited;
  addr = plan_port_addr(line);
  port = int'(line[0]);
  plan_forced_code = code;
  found = 0;
  done = 0;
  waited = 0;

  // Catch the request's ID
  while (!found && waited < timeout) begin
    @(posedge clk);
    waited++;
    if (!is_write && port == 0 && m0_axi_arvalid && m0_axi_arready && m0_axi_araddr == addr) begin
      id = m0_axi_arid;
      found = 1;
    end
    if (!is_write && port == 1 && m1_axi_arvalid && m1_axi_arready && m1_axi_araddr == addr) begin
      id = m1_axi_arid;
      found = 1;
    end
    if (is_write && port == 0 && m0_axi_awvalid && m0_axi_awready && m0_axi_awaddr == addr) begin
      id = m0_axi_awid;
      found = 1;
    end
    if (is_write && port == 1 && m1_axi_awvalid && m1_axi_awready && m1_axi_awaddr == addr) begin
      id = m1_axi_awid;
      found = 1;
    end
  end
  if (!found) return;

  // Force the code while the response with that ID is presented
  while (!done && waited < timeout) begin
    @(negedge clk);
    waited++;
    if (!is_write && port == 0 && m0_axi_rvalid && m0_axi_rid == id) begin
      plan_force_on[0] = 1;
      do @(posedge clk); while (!m0_axi_rready);
      #0.1 plan_force_on[0] = 0;
      done = 1;
    end else if (!is_write && port == 1 && m1_axi_rvalid && m1_axi_rid == id) begin
      plan_force_on[1] = 1;
      do @(posedge clk); while (!m1_axi_rready);
      #0.1 plan_force_on[1] = 0;
      done = 1;
    end else if (is_write && port == 0 && m0_axi_bvalid && m0_axi_bid == id) begin
      plan_force_on[2] = 1;
      do @(posedge clk); while (!m0_axi_bready);
      #0.1 plan_force_on[2] = 0;
      done = 1;
    end else if (is_write && port == 1 && m1_axi_bvalid && m1_axi_bid == id) begin
      plan_force_on[3] = 1;
      do @(posedge clk); while (!m1_axi_bready);
      #0.1 plan_force_on[3] = 0;
      done = 1;
    end
  end
endtask

// A fetch error on the second line of a command, the key half
task automatic plan_fetch_error(int queue, int failing, bit poison, sch_case_key keys[$]);
  bit [31:0] ids[$];
  bit [31:0] id;
  bit [63:0] records[$];
  bit [41:0] line;
  longint seen;
  int errors_seen;
  bit ok;
  $display("  %s on the key half of SQ slot %0d", poison ? "poison" : "SLVERR", failing);
  enable_queue(queue, SQ_LOG2, CQ_LOG2, 32'h0);
  hold_cq[queue] = 1;
  for (int i = 0; i < 4; i++) begin
    submit(queue, OP_LOOKUP, 0, 8, keys[i].key, 0, 0, id);
    ids.push_back(id);
  end
  line = line_of(sq_base(queue)) + 42'(2 * failing + 1);
  if (poison) u_mem.inject_poison(line, 1);
  else u_mem.inject_rd_slverr(line, 1);
  ring(queue);
  wait_stopped(queue, 32'h1 << SCH_REG_QSTATUS_FETCH_ERR);
  u_reg.read_expect(qreg(queue, SCH_REG_Q_SQ_HEAD), 32'(failing), 32'hFFFF);

  // Entries up to the failed command, then nothing
  wait_entries(queue, failing + 1, 5000, seen);
  errors_seen = 0;
  for (int e = 0; e < failing + 1; e++) begin
    bit [47:0] addr;
    line_data_t entry_line;
    bit [127:0] entry;
    addr = cq_base(queue) + 48'(16 * cq_head[queue]);
    entry_line = u_mem.peek(addr[47:6]);
    entry = entry_line[128*addr[5:4]+:128];
    if (entry[39:32] == ST_FETCH_ERROR) begin
      errors_seen++;
      cover_hit("cmd.FETCH_ERROR");
      if (entry[31:0] != 0 || entry[63:48] != 16'(failing) || entry[127:64] != 0)
        dv_error($sformatf("FETCH_ERROR entry %032h, expected id 0 and SQ slot %0d", entry,
                           failing));
      cq_head[queue]++;
    end else begin
      take_entries(queue, 1);
    end
  end
  if (errors_seen != 1) dv_error($sformatf("%0d FETCH_ERROR entries, expected 1", errors_seen));
  repeat (500) @(posedge clk);
  if (entries_ready(queue) != 0)
    dv_error($sformatf("queue %0d: %0d entries after the failed command", queue,
                       entries_ready(queue)));
  for (int i = 0; i < 4; i++) begin
    if (i < failing && pending.exists(ids[i]))
      dv_error($sformatf("command in SQ slot %0d before the failed one never completed", i));
    if (i >= failing) pending.delete(ids[i]);
  end
  read_errlog(records);
  plan_expect_record(records, 4'd3, poison ? 8'h09 : 8'h08, {line, 6'h0}, "fetch error");
  restart_queue(queue);
  for (int i = 0; i < 4; i++) submit(queue, OP_LOOKUP, 0, 8, keys[i].key, 0, 0, id);
  ring(queue);
  wait_idle(10000, ok);
endtask

// Record fetch, bucket fill, command fetch and response code errors
task automatic test_mem_errors();
  sch_case_key inline_keys[$];
  sch_case_key pointer_keys[$];
  bit [63:0] records[$];
  bit [31:0] id;
  bit [63:0] value;
  line_addr_t record_lines[4];
  line_addr_t fill_slverr;
  line_addr_t fill_poison;
  line_addr_t exokay_line;
  line_addr_t decerr_line;
  bit [47:0] written_addr;
  line_data_t written;
  bit done;
  bit ok;
  start_queue_test("mem_errors");
  keys_of("ops", 0, inline_keys);
  keys_of("ops", 1, pointer_keys);
  write_records(1);
  enable_table(0);
  enable_table(1);
  enable_queue(0);
  enable_queue(1);
  for (int i = 0; i < 8; i++) begin
    submit(0, OP_INSERT, 0, 8, inline_keys[i].key, inline_keys[i].value, 0, id);
    submit(1, OP_INSERT, 1, pointer_keys[i].length, pointer_keys[i].key, pointer_keys[i].value, 0,
           id);
  end
  ring(0);
  ring(1);
  wait_idle(10000, ok);
  read_errlog(records);

  // Record fetch SLVERR and poison on lookup, upsert and delete
  $display("  record fetch errors");
  for (int i = 0; i < 4; i++) record_lines[i] = pointer_keys[i].value[47:6];
  u_mem.inject_rd_slverr(record_lines[0], 1);
  submit_forced(1, OP_LOOKUP, pointer_keys[0], 0, st(ST_MEM_ERROR), id);
  ring(1);
  wait_idle(10000, ok);
  u_mem.inject_poison(record_lines[1], 1);
  submit_forced(1, OP_LOOKUP, pointer_keys[1], 0, st(ST_POISONED), id);
  ring(1);
  wait_idle(10000, ok);
  spare_record(pointer_keys[2].length, pointer_keys[2].key, value);
  u_mem.inject_rd_slverr(record_lines[2], 1);
  submit_forced(1, OP_UPSERT, pointer_keys[2], value, st(ST_MEM_ERROR), id);
  ring(1);
  wait_idle(10000, ok);
  u_mem.inject_poison(record_lines[3], 1);
  submit_forced(1, OP_DELETE, pointer_keys[3], 0, st(ST_POISONED), id);
  ring(1);
  wait_idle(10000, ok);

  // The failed commands left their keys as they were
  for (int i = 0; i < 4; i++)
  submit(1, OP_LOOKUP, 1, pointer_keys[i].length, pointer_keys[i].key, 0, 0, id);
  ring(1);
  wait_idle(10000, ok);
  read_errlog(records);
  plan_show_records(records);
  for (int i = 0; i < 4; i++)
  plan_expect_record(records, 4'd6, 8'h0B, {record_lines[i], 6'h0}, "RECORD_ERROR");

  // Bucket fill errors on an upsert and a delete
  $display("  bucket fill errors on upsert and delete");
  invalidate_table(0);
  fill_slverr = plan_bucket(inline_keys[0], 0);
  fill_poison = plan_bucket(inline_keys[1], 1);
  if (fill_poison == fill_slverr) fill_poison = plan_bucket(inline_keys[1], 0);
  u_mem.inject_rd_slverr(fill_slverr, 1);
  submit_forced(0, OP_UPSERT, inline_keys[0], 64'h0BAD_0BAD_0000_0001, st(ST_MEM_ERROR), id);
  ring(0);
  wait_idle(10000, ok);
  u_mem.inject_poison(fill_poison, 1);
  submit_forced(0, OP_DELETE, inline_keys[1], 0, st(ST_POISONED), id);
  ring(0);
  wait_idle(10000, ok);
  u_mem.clear_errors();
  submit(0, OP_LOOKUP, 0, 8, inline_keys[0].key, 0, 0, id);
  submit(0, OP_LOOKUP, 0, 8, inline_keys[1].key, 0, 0, id);
  ring(0);
  wait_idle(10000, ok);
  read_errlog(records);
  plan_show_records(records);
  plan_expect_record(records, 4'd2, 8'h01, {fill_slverr, 6'h0}, "FILL_SLVERR");
  plan_expect_record(records, 4'd2, 8'h02, {fill_poison, 6'h0}, "FILL_POISON");

  // Command fetch errors on the key half of a command
  plan_fetch_error(2, 1, 0, inline_keys);
  plan_fetch_error(3, 3, 1, inline_keys);
  read_errlog(records);

  // EXOKAY on a bucket fill is taken as SLVERR
  $display("  EXOKAY on a bucket fill");
  invalidate_table(0);
  exokay_line = plan_bucket(inline_keys[2], 0);
  fork
    plan_bad_response(exokay_line, 0, RESP_CODE_EXOKAY, 10000, done);
    begin
      submit_forced(0, OP_LOOKUP, inline_keys[2], 0, st(ST_MEM_ERROR), id);
      ring(0);
      wait_idle(10000, ok);
    end
  join
  if (!done) dv_error($sformatf("no fill of line %0h seen", exokay_line));

  // DECERR on the write of an upsert: the change is made and kept
  $display("  DECERR on the write of an upsert");
  decerr_line = plan_value_addr(inline_keys[3]) >> 6;
  if (decerr_line == 0) dv_error("key 3 not found in card memory");
  value = 64'hDEC0_0000_0000_0003;
  fork
    plan_bad_response(decerr_line, 1, RESP_CODE_DECERR, 10000, done);
    begin
      submit(0, OP_UPSERT, 0, 8, inline_keys[3].key, value, 0, id);
      pending[id].allowed = st(ST_MEM_ERROR);
      pending[id].check_result = 0;
      ring(0);
      wait_idle(10000, ok);
    end
  join
  if (!done) dv_error($sformatf("no write of line %0h seen", decerr_line));
  submit(0, OP_LOOKUP, 0, 8, inline_keys[2].key, 0, 0, id);
  submit(0, OP_LOOKUP, 0, 8, inline_keys[3].key, 0, 0, id);
  ring(0);
  wait_idle(10000, ok);

  // The buffer writes the line again before it leaves
  invalidate_table(0);
  written_addr = plan_value_addr(inline_keys[3]);
  written = u_mem.peek(decerr_line);
  if (written_addr[47:6] != decerr_line || written[64*written_addr[5:3]+:64] != value)
    dv_error("the upsert whose write got DECERR is not in card memory after the invalidate");
  read_errlog(records);
  plan_show_records(records);
  plan_expect_record(records, 4'd2, 8'h01, {exokay_line, 6'h0}, "FILL_SLVERR from EXOKAY");
  plan_expect_record(records, 4'd2, 8'h03, {decerr_line, 6'h0}, "WRITE_SLVERR from DECERR");
  end_queue_test("mem_errors");
endtask

// SLVERR on the move log write, with and without retries left
task automatic plan_log_error_case(string name, int retry);
  sch_case_key key;
  sch_case_key spares[$];
  sch_case_key none[$];
  sch_path_image prior;
  int route[$];
  int kicks[9];
  int lookups;
  line_addr_t log_line;
  bit [63:0] records[$];
  bit [31:0] id;
  bit seen;
  bit ok;
  path_chain_setup(name, retry, key, spares, route);
  prior = path_read_image(0, path_images[0]);
  $display("  SLVERR on the move log write, retry limit %0d", retry);
  read_errlog(records);
  path_arm_log();
  submit(0, OP_INSERT, 0, key.length, key.key, key.value, 0, id);
  pending[id].allowed = st(retry == 0 ? ST_INSERTED_STASH : ST_INSERTED);
  ring(0);
  path_wait_log(1, 40000, seen);
  if (!seen) begin
    dv_error("no move log write seen");
    path_end(name);
    return;
  end

  // Fail the held log write, then let every later one through
  log_line = '0;
  for (int i = 0; i < PATH_LOG_LINES; i++)
  if (u_mem.held_writes(line_of(MOVE_LOG_BASE) + 42'(i)) != 0)
    log_line = line_of(MOVE_LOG_BASE) + 42'(i);
  u_mem.inject_wr_slverr(log_line, 1);
  path_disarm_all();
  wait_idle(40000, ok);
  if (!ok) begin
    path_end(name);
    return;
  end
  $display("  insert: %s with %0d kicks after %0d paths", status_name(last_status[id]),
           last_kicks[id], path_log_seen.size());

  // The failed path moved nothing, and a retry runs the whole path
  path_no_kicks(kicks);
  if (last_status[id] == ST_INSERTED) begin
    if (last_kicks[id] != 4'd2) dv_error($sformatf("%0d kicks, the path has 2", last_kicks[id]));
    kicks[last_kicks[id]] = 1;
    path_images[0] = path_check_moves(0, prior, key, int'(last_kicks[id]));
    if (path_log_seen.size() != 2)
      dv_error($sformatf("%0d paths logged, expected the failed one and its retry",
                         path_log_seen.size()));
  end else begin
    void'(path_check_moves(0, prior, null, 0));
  end
  for (int i = 0; i < PATH_LOG_LINES; i++) begin
    line_data_t log;
    log = u_mem.peek(line_of(MOVE_LOG_BASE) + 42'(i));
    if (log[0]) dv_error($sformatf("move log line %0d still VALID", i));
  end
  read_errlog(records);
  plan_show_records(records);
  plan_expect_record(records, 4'd8, 8'h03, {log_line, 6'h0}, "WRITE_SLVERR from the mover");
  path_check_stashed(0, key, retry == 0);
  path_lookup_all(0, path_images[0], none, lookups);
  path_check_stats(0, lookups, 1, 0, 0, kicks, retry == 0 ? 0 : 1, retry == 0);
  path_end(name);
endtask

task automatic test_move_errors();
  plan_log_error_case("move_errors_log", 2);
  plan_log_error_case("move_errors_log_no_retry", 0);
endtask

// Hold the writes of a key's buckets, post an upsert, and run a maintenance request over it
task automatic plan_maint_held(sch_case_key key, int bit_index);
  line_data_t data;
  bit [31:0] id;
  bit [1:0] resp;
  bit [63:0] value;
  bit [47:0] addr;
  line_addr_t line;
  int waited;
  bit ok;
  string what;
  what = bit_index == SCH_REG_TCTRL_FLUSH ? "flush" : "invalidate";
  $display("  %s over a held upsert write", what);
  addr = plan_value_addr(key);
  line = addr[47:6];
  u_mem.hold_writes(line, 0);
  value = {$urandom, $urandom} | 64'h1;
  submit(0, OP_UPSERT, 0, 8, key.key, value, 0, id);
  ring(0);
  waited = 0;
  while (u_mem.held_writes(line) == 0 && waited < 10000) begin
    @(posedge clk);
    waited++;
  end
  if (u_mem.held_writes(line) == 0) dv_error("the upsert wrote nothing");

  // Start the request, and check it runs until the write is acknowledged
  u_reg.write_expect(tctl(0, SCH_REG_TCTL_CTRL), 32'h1 | (32'h1 << bit_index));
  u_reg.read_expect(tctl(0, SCH_REG_TCTL_STATUS), 32'h1 << SCH_REG_TSTATUS_MAINT,
                    32'h1 << SCH_REG_TSTATUS_MAINT);
  u_reg.write_expect(tctl(0, SCH_REG_TCTL_CTRL), 32'h1 | (32'h1 << SCH_REG_TCTRL_FLUSH), 2'b10);
  u_reg.write_expect(tctl(0, SCH_REG_TCTL_CTRL), 32'h1 | (32'h1 << SCH_REG_TCTRL_INVALIDATE),
                     2'b10);
  repeat (600) @(posedge clk);
  u_reg.read_expect(tctl(0, SCH_REG_TCTL_CTRL), 32'h1 << bit_index, 32'h1 << bit_index);
  data = u_mem.peek(line);
  if (data[64*addr[5:3]+:64] == value) dv_error("the held write is already in card memory");
  u_mem.end_holds();
  plan_maint_wait(0, bit_index, 4000, waited);
  $display("  %s ended %0d cycles after the release", what, waited);
  data = u_mem.peek(line);
  if (data[64*addr[5:3]+:64] != value)
    dv_error($sformatf("after the %s, card memory holds %0h, expected %0h", what,
                       data[64*addr[5:3]+:64], value));
  wait_idle(10000, ok);
endtask

// Flush and invalidate under traffic, over held writes and after a backdoor change
task automatic test_maint();
  sch_case_key keys[$];
  bit [31:0] id;
  bit [47:0] addr;
  line_data_t data;
  bit [63:0] value;
  int waited;
  int requests;
  bit traffic_done;
  bit ok;
  start_test("maint");
  keys_of("ops", 0, keys);
  enable_table(0);
  for (int q = 0; q < 4; q++) enable_queue(q);
  for (int i = 0; i < 16; i++) submit(i % 4, OP_INSERT, 0, 8, keys[i].key, keys[i].value, 0, id);
  for (int q = 0; q < 4; q++) ring(q);
  wait_idle(10000, ok);

  // Requests one after another while the queues run
  $display("  flush and invalidate under traffic");
  traffic_done = 0;
  requests = 0;
  fork
    begin
      for (int round = 0; round < 8; round++) begin
        for (int i = 0; i < 24; i++) begin
          bit [7:0] op;
          op = (round % 2 == 0) ? OP_LOOKUP : (i % 3 == 0) ? OP_DELETE : OP_UPSERT;
          value = {$urandom, $urandom} | 64'h1;
          submit(i % 4, op, 0, 8, keys[i].key, value, 0, id);
        end
        for (int q = 0; q < 4; q++) ring(q);
        repeat (150) @(posedge clk);
      end
      wait_idle(20000, ok);
      traffic_done = 1;
    end
    while (!traffic_done) begin
      plan_maint(0, requests % 2 == 0 ? SCH_REG_TCTRL_FLUSH : SCH_REG_TCTRL_INVALIDATE, 20000,
                 waited);
      requests++;
      repeat (50) @(posedge clk);
    end
  join
  $display("  %0d requests ran beside the traffic", requests);
  for (int i = 0; i < 16; i++) submit(i % 4, OP_UPSERT, 0, 8, keys[i].key, keys[i].value, 0, id);
  for (int q = 0; q < 4; q++) ring(q);
  wait_idle(10000, ok);

  // Requests over an unacknowledged write
  plan_maint_held(keys[4], SCH_REG_TCTRL_FLUSH);
  plan_maint_held(keys[8], SCH_REG_TCTRL_INVALIDATE);

  // Change card memory behind the block, then invalidate
  $display("  invalidate after a backdoor change");
  submit(0, OP_LOOKUP, 0, 8, keys[5].key, 0, 0, id);
  submit(2, OP_LOOKUP, 0, 8, keys[6].key, 0, 0, id);
  ring(0);
  ring(2);
  wait_idle(10000, ok);
  addr = plan_value_addr(keys[5]);
  value = 64'h5EED_0000_0000_0005;
  data = u_mem.peek(addr[47:6]);
  data[64*addr[5:3]+:64] = value;
  u_mem.backdoor_write(addr[47:6], data);
  models[0].entries[sch_table_model::name(8, keys[5].key)] = value;
  addr = plan_value_addr(keys[6]);
  data = u_mem.peek(addr[47:6]);
  data[64*addr[5:3]-64+:128] = '0;
  u_mem.backdoor_write(addr[47:6], data);
  models[0].entries.delete(sch_table_model::name(8, keys[6].key));
  plan_maint(0, SCH_REG_TCTRL_INVALIDATE, 20000, waited);
  submit(1, OP_LOOKUP, 0, 8, keys[5].key, 0, 0, id);
  submit(2, OP_LOOKUP, 0, 8, keys[6].key, 0, 0, id);
  submit(2, OP_INSERT, 0, 8, keys[6].key, keys[6].value, 0, id);
  ring(1);
  ring(2);
  wait_idle(10000, ok);
  plan_maint(0, SCH_REG_TCTRL_FLUSH, 20000, waited);
  end_test("maint");
endtask

// Expect one single-beat far response
function automatic void plan_far_check(string what, far_beat_t beats[$], bit [2:0] status,
                                       bit applied, bit check_data, bit [511:0] data);
  if (beats.size() != 1 || beats[0].status != status || beats[0].applied != applied ||
      !beats[0].last || (check_data && beats[0].data != data))
    dv_error($sformatf(
             "%s: %0d beats, status %0d applied %0d data %0h, expected status %0d applied %0d %0h",
             what,
             beats.size(),
             beats.size() != 0 ? beats[0].status : 3'd7,
             beats.size() != 0 ? beats[0].applied : 1'b0,
             beats.size() != 0 ? beats[0].data[127:0] : 128'h0,
             status,
             applied,
             data[127:0]
             ));
endfunction

function automatic void plan_read2_error(string what, far_beat_t beats[$]);
  string text;
  text = $sformatf("%s: %0d beats", what, beats.size());
  foreach (beats[i])
  text = {
    text,
    $sformatf(
        ", beat %0d status %0d applied %0d last %0d data %0h",
        i,
        beats[i].status,
        beats[i].applied,
        beats[i].last,
        beats[i].data[63:0]
    )
  };
  dv_error(text);
endfunction

// Far atomics on one key's slot, predicted from the line model
task automatic plan_far_slot(int tag, sch_case_key key, bit [47:0] addr);
  far_beat_t beats[$];
  bit [63:0] old;
  bit [63:0] next;
  bit [127:0] slot;

  // CAS128 over the whole slot, failing then matching
  old = lines.word(addr);
  slot = {old, key.key[63:0]};
  next = old + 64'h100;
  u_host.far(6'(tag), FAR_CAS128, addr - 48'd8, '0, ~slot, {next, key.key[63:0]}, beats);
  plan_far_check("CAS128 with a stale slot", beats, FAR_CMP_FAIL, 0, 1, {384'h0, slot});
  u_host.far(6'(tag), FAR_CAS128, addr - 48'd8, '0, slot, {next, key.key[63:0]}, beats);
  plan_far_check("CAS128 of the slot", beats, FAR_OK, 1, 1, {384'h0, slot});
  lines.put_word(addr, next);

  // FAA64 and SWAP64 on the value
  u_host.far(6'(tag), FAR_FAA64, addr, '0, '0, 128'h7, beats);
  plan_far_check("FAA64 of the value", beats, FAR_OK, 1, 1, {448'h0, next});
  lines.put_word(addr, next + 64'h7);
  u_host.far(6'(tag), FAR_SWAP64, addr, '0, '0, {64'h0, key.value}, beats);
  plan_far_check("SWAP64 of the value", beats, FAR_OK, 1, 1, {448'h0, next + 64'h7});
  lines.put_word(addr, key.value);
endtask

// Far atomics and READ2 beside engine traffic, bad requests, and far errors
task automatic test_far();
  sch_case_key keys[$];
  bit [47:0] value_addr[$];
  far_beat_t beats[$];
  bit [63:0] records[$];
  bit [31:0] id;
  bit [47:0] addr;
  bit [47:0] other;
  line_data_t data;
  line_addr_t line;
  int waited;
  bit traffic_done;
  bit ok;
  start_test("far");
  keys_of("host", 5, keys);
  enable_table(5);
  for (int q = 0; q < 4; q++) enable_queue(q);
  foreach (keys[i]) submit(i % 4, OP_INSERT, 5, 8, keys[i].key, keys[i].value, 0, id);
  for (int q = 0; q < 4; q++) ring(q);
  wait_idle(20000, ok);
  for (int i = 0; i < 8; i++) begin
    value_addr.push_back(plan_value_addr(keys[i]));
    if (value_addr[i] == 0) dv_error($sformatf("key %0d not found in card memory", i));
    lines.set(value_addr[i][47:6], u_mem.peek(value_addr[i][47:6]));
  end

  // Far requests on keys 0 to 7 while the queues look up and rewrite keys 8 on
  $display("  far atomics and READ2 beside engine traffic");
  traffic_done = 0;
  fork
    begin
      for (int round = 0; round < 6; round++) begin
        for (int i = 8; i < keys.size(); i++) begin
          bit [63:0] value;
          value = {$urandom, $urandom} | 64'h1;
          submit(i % 4, round % 2 ? OP_UPSERT : OP_LOOKUP, 5, 8, keys[i].key, value, 0, id);
        end
        for (int q = 0; q < 4; q++) ring(q);
        repeat (200) @(posedge clk);
      end
      wait_idle(20000, ok);
      traffic_done = 1;
    end
    begin
      for (int round = 0; round < 3; round++) begin
        for (int i = 0; i < 8; i++) plan_far_slot(i, keys[i], value_addr[i]);

        // One line twice, and both buckets of a key
        for (int i = 0; i < 8; i++) begin
          addr = {value_addr[i][47:6], 6'h0};
          u_host.far(6'(10 + i), FAR_READ2, addr, addr, '0, '0, beats);
          if (beats.size() != 2 || beats[0].data != beats[1].data || beats[0].last ||
              !beats[1].last || beats[0].status != FAR_OK || beats[1].status != FAR_OK ||
              beats[0].applied || beats[1].applied ||
              beats[0].data[64*value_addr[i][5:3]+:64] != keys[i].value)
            dv_error($sformatf("READ2 of line %0h twice: wrong beats", addr[47:6]));
          u_host.far(6'(20 + i), FAR_READ2, setups[5].base | (48'(keys[i].primary) << 6),
                     setups[5].base | (48'(keys[i].alternate) << 6), '0, '0, beats);
          if (beats.size() != 2 || beats[0].status != FAR_OK || beats[1].status != FAR_OK ||
              beats[0].last || !beats[1].last)
            dv_error($sformatf("READ2 of key %0d: wrong beats", i));
        end
      end
    end
  join
  foreach (value_addr[i])
  if (i < 8) models[5].entries[sch_table_model::name(8, keys[i].key)] = keys[i].value;

  // Requests answered BAD_REQUEST reach no line
  $display("  bad far requests");
  addr = value_addr[0];
  u_host.far(6'd40, FAR_SWAP64, addr + 48'd2, '0, '0, 128'h5, beats);
  plan_far_check("misaligned SWAP64", beats, FAR_BAD_REQUEST, 0, 1, '0);
  u_host.far(6'd41, FAR_CAS128, addr, '0, '0, 128'h5, beats);
  plan_far_check("CAS128 on an 8-byte boundary", beats, FAR_BAD_REQUEST, 0, 1, '0);
  u_host.far(6'd42, FAR_READ2, {addr[47:6], 6'h0}, {addr[47:6], 6'h0} + 48'h48, '0, '0, beats);
  plan_far_check("READ2 with addr1 misaligned", beats, FAR_BAD_REQUEST, 0, 1, '0);
  u_host.far(6'd43, 3'd6, addr, '0, '0, 128'h5, beats);
  plan_far_check("opcode 6", beats, FAR_BAD_REQUEST, 0, 1, '0);
  u_host.far(6'd44, 3'd7, addr, '0, '0, 128'h5, beats);
  plan_far_check("opcode 7", beats, FAR_BAD_REQUEST, 0, 1, '0);
  u_host.far(6'd45, FAR_FAA64, addr, '0, '0, 128'h0, beats);
  plan_far_check("FAA64 of zero after the bad requests", beats, FAR_OK, 1, 1,
                 {448'h0, keys[0].value});

  // Fill SLVERR, fill poison and write SLVERR on far atomics
  $display("  far atomics on failing lines");
  invalidate_table(5);
  read_errlog(records);
  line = value_addr[1][47:6];
  u_mem.inject_rd_slverr(line, 1);
  u_host.far(6'd46, FAR_FAA64, value_addr[1], '0, '0, 128'h1, beats);
  plan_far_check("FAA64 on a fill SLVERR", beats, FAR_MEM_ERROR, 0, 0, '0);
  u_host.far(6'd46, FAR_FAA64, value_addr[1], '0, '0, 128'h1, beats);
  plan_far_check("FAA64 after the fill SLVERR", beats, FAR_OK, 1, 1, {448'h0, keys[1].value});
  models[5].entries[sch_table_model::name(8, keys[1].key)] = keys[1].value + 64'h1;
  line = value_addr[2][47:6];
  u_mem.inject_poison(line, 1);
  u_host.far(6'd47, FAR_CAS64, value_addr[2], '0, {64'h0, keys[2].value}, 128'h9, beats);
  plan_far_check("CAS64 on a poisoned fill", beats, FAR_POISONED, 0, 0, '0);
  u_host.far(6'd47, FAR_CAS64, value_addr[2], '0, {64'h0, keys[2].value}, {64'h0, keys[2].value},
             beats);
  plan_far_check("CAS64 after the poisoned fill", beats, FAR_OK, 1, 1, {448'h0, keys[2].value});
  line = value_addr[3][47:6];
  u_mem.inject_wr_slverr(line, 1);
  u_host.far(6'd48, FAR_SWAP64, value_addr[3], '0, '0, 128'h3333, beats);
  plan_far_check("SWAP64 whose write fails", beats, FAR_MEM_ERROR, 1, 1, {448'h0, keys[3].value});
  u_host.far(6'd48, FAR_SWAP64, value_addr[3], '0, '0, {64'h0, keys[3].value}, beats);
  plan_far_check("SWAP64 back", beats, FAR_OK, 1, 1, {448'h0, 64'h3333});

  // READ2 with one failing line, in either position
  invalidate_table(5);
  addr = setups[5].base | (48'(keys[4].primary) << 6);
  other = setups[5].base | (48'(keys[4].alternate) << 6);
  if (other != addr) begin
    u_mem.inject_rd_slverr(other[47:6], 1);
    u_host.far(6'd49, FAR_READ2, addr, other, '0, '0, beats);
    if (beats.size() != 2 || beats[0].status != FAR_OK || beats[1].status != FAR_MEM_ERROR ||
        beats[0].data != u_mem.peek(addr[47:6]) || beats[0].last || !beats[1].last)
      plan_read2_error("READ2 with its second line failing", beats);
    u_mem.inject_poison(addr[47:6], 1);
    invalidate_table(5);
    u_host.far(6'd50, FAR_READ2, addr, other, '0, '0, beats);
    if (beats.size() != 2 || beats[0].status != FAR_POISONED || beats[1].status != FAR_OK ||
        beats[1].data != u_mem.peek(other[47:6]) || beats[0].last || !beats[1].last)
      plan_read2_error("READ2 with its first line poisoned", beats);
  end
  u_mem.clear_errors();
  read_errlog(records);
  plan_show_records(records);
  plan_expect_record(records, 4'd2, 8'h01, {value_addr[1][47:6], 6'h0}, "FILL_SLVERR");
  plan_expect_record(records, 4'd2, 8'h02, {value_addr[2][47:6], 6'h0}, "FILL_POISON");
  plan_expect_record(records, 4'd2, 8'h03, {value_addr[3][47:6], 6'h0}, "WRITE_SLVERR");
  if (other != addr) begin
    plan_expect_record(records, 4'd2, 8'h01, {other[47:6], 6'h0}, "FILL_SLVERR of READ2");
    plan_expect_record(records, 4'd2, 8'h02, {addr[47:6], 6'h0}, "FILL_POISON of READ2");
  end
  for (int i = 0; i < 4; i++) submit(i, OP_LOOKUP, 5, 8, keys[i].key, 0, 0, id);
  for (int q = 0; q < 4; q++) ring(q);
  wait_idle(10000, ok);
  plan_maint(5, SCH_REG_TCTRL_FLUSH, 20000, waited);
  end_test("far");
endtask

// One load or store of the limit case, counted when answered
task automatic plan_limit_access(int number, line_addr_t line, line_data_t expected);
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;
  if (number % 4 == 3) begin
    u_host.store({line, 6'h0}, 8'(100 + number), '0, 64'h0, resp);
    if (resp != 0) dv_error($sformatf("held store %0d: BRESP %0d", number, resp));
  end else begin
    u_host.load({line, 6'h0}, 8'(100 + number), data, resp, poison);
    if (resp != 0 || poison || data != expected)
      dv_error($sformatf("held load %0d: RRESP %0d poison %0d", number, resp, poison));
  end
  plan_done++;
endtask

// Bad shapes, partial stores, a failing write of an applied store, and the limit
task automatic test_host_shapes();
  bit [63:0] records[$];
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;
  line_data_t expected;
  line_data_t older;
  line_data_t written;
  line_addr_t line;
  line_addr_t held_lines[4];
  bit [63:0] strobes[$];
  int bad;
  int accepted;
  int waited;
  start_test("host_shapes");
  enable_table(5);
  line = line_of(setups[5].base) + 42'd3;
  expected = {16{32'hA5A5_0000}};
  u_host.store({line, 6'h0}, 8'd1, expected, '1, resp);
  if (resp != 0) dv_error($sformatf("full-line store: BRESP %0d", resp));
  read_errlog(records);

  // Every bad shape gets SLVERR and a record, and never reaches the line
  $display("  bad host shapes");
  bad = 0;
  u_host.load({line, 6'h0}, 8'd2, data, resp, poison, 8'd3);
  if (resp != RESP_CODE_SLVERR || data != 0 || poison) dv_error("four-beat load not refused");
  u_host.load({line, 6'h0} + 48'h40, 8'd2, data, resp, poison, 8'd0, 3'd5);
  if (resp != RESP_CODE_SLVERR || data != 0 || poison) dv_error("32-byte load not refused");
  u_host.load({line, 6'h0} + 48'h80, 8'd2, data, resp, poison, 8'd1, 3'd5);
  if (resp != RESP_CODE_SLVERR || data != 0 || poison) dv_error("two 32-byte beats not refused");
  u_host.load({line, 6'h0} + 48'h20, 8'd2, data, resp, poison);
  if (resp != RESP_CODE_SLVERR || data != 0 || poison) dv_error("misaligned load not refused");
  u_host.store({line, 6'h0} + 48'h100, 8'd3, '1, '1, resp, 8'd2);
  if (resp != RESP_CODE_SLVERR) dv_error("three-beat store not refused");
  u_host.store({line, 6'h0} + 48'h140, 8'd3, '1, '1, resp, 8'd0, 3'd3);
  if (resp != RESP_CODE_SLVERR) dv_error("8-byte store not refused");
  u_host.store({line, 6'h0} + 48'h10, 8'd3, '1, '1, resp);
  if (resp != RESP_CODE_SLVERR) dv_error("misaligned store not refused");
  u_host.store({line, 6'h0}, 8'd3, '1, '1, resp, 8'd1, 3'd5);
  if (resp != RESP_CODE_SLVERR) dv_error("two 32-byte store beats not refused");
  u_host.load({line, 6'h0}, 8'd2, data, resp, poison);
  if (resp != 0 || data != expected) dv_error("a bad store changed the line");
  read_errlog(records);
  plan_show_records(records);
  foreach (records[i]) if (records[i][55:48] == 8'h07) bad++;
  if (bad != 8) dv_error($sformatf("%0d HOST_BAD_SHAPE records for 8 bad transactions", bad));
  plan_expect_record(records, 4'd2, 8'h07, {line, 6'h0} + 48'h20, "HOST_BAD_SHAPE of the load");
  plan_expect_record(records, 4'd2, 8'h07, {line, 6'h0} + 48'h10, "HOST_BAD_SHAPE of the store");

  // Partial stores write only their strobed bytes
  $display("  partial stores");
  strobes = '{64'h1, 64'h8000_0000_0000_0000, 64'h00FF_00FF_00FF_00FF, 64'h0,
              {$urandom, $urandom}, {$urandom, $urandom}};
  foreach (strobes[s]) begin
    for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom;
    u_host.store({line, 6'h0}, 8'd4, data, strobes[s], resp);
    for (int b = 0; b < 64; b++) if (strobes[s][b]) expected[8*b+:8] = data[8*b+:8];
    if (resp != 0) dv_error($sformatf("partial store %0d: BRESP %0d", s, resp));
    u_host.load({line, 6'h0}, 8'd5, data, resp, poison);
    if (resp != 0 || poison || data != expected)
      dv_error($sformatf("after partial store %0d with strobes %016h the line is wrong", s,
                         strobes[s]));
    if (u_mem.peek(line) != expected)
      dv_error($sformatf("partial store %0d answered OKAY but not in card memory", s));
  end

  // An applied store whose write fails once, then twice
  $display("  applied stores whose writes fail");
  older = expected;
  data = {16{32'h1234_5678}};
  u_mem.inject_wr_slverr(line, 1);
  u_host.store({line, 6'h0}, 8'd6, data, 64'hFFFF, resp);
  expected[127:0] = data[127:0];
  if (resp != RESP_CODE_SLVERR) dv_error($sformatf("store with a failing write: BRESP %0d", resp));
  u_host.load({line, 6'h0}, 8'd7, data, resp, poison);
  if (resp != 0 || data != expected) dv_error("the buffer lost an applied store");
  if (u_mem.peek(line) != older) dv_error("card memory changed by a write answered SLVERR");
  invalidate_table(5);
  if (u_mem.peek(line) != expected) dv_error("the applied store was not written again");
  older = expected;
  data = {16{32'h9ABC_DEF0}};
  u_mem.inject_wr_slverr(line, 2);
  u_host.store({line, 6'h0}, 8'd6, data, 64'hFF00, resp);
  if (resp != RESP_CODE_SLVERR) dv_error($sformatf("store with two failing writes: BRESP %0d", resp));
  expected[127:64] = data[127:64];
  u_host.load({line, 6'h0}, 8'd7, data, resp, poison);
  if (resp != 0 || data != expected) dv_error("the buffer lost the second applied store");
  invalidate_table(5);
  if (u_mem.peek(line) != older) dv_error("card memory lost its older content");
  read_errlog(records);
  plan_show_records(records);
  plan_expect_record(records, 4'd2, 8'h03, {line, 6'h0}, "WRITE_SLVERR");
  plan_expect_record(records, 4'd2, 8'h04, {line, 6'h0}, "LINE_LOST");
  u_mem.clear_errors();
  u_host.store({line, 6'h0}, 8'd1, '0, '1, resp);

  // Accepted transactions while every fill is held
  $display("  accepted host transactions with every fill held");
  for (int i = 0; i < 4; i++) begin
    held_lines[i] = line_of(SCRATCH) + 42'(32 + i);
    u_mem.backdoor_write(held_lines[i], {16{32'(i + 1)}});
    u_mem.hold_reads(held_lines[i], 0);
  end
  plan_done = 0;
  plan_accepted = 0;
  plan_loads_accepted = 0;
  plan_data_accepted = 0;
  plan_counting = 1;
  for (int i = 0; i < 40; i++) begin
    automatic int n = i;
    fork
      plan_limit_access(n, held_lines[n%4], {16{32'(n % 4 + 1)}});
    join_none
  end
  repeat (3000) @(posedge clk);
  accepted = plan_accepted;
  $display("  %0d transactions accepted with the fills held, %0d of them loads, %0d W beats",
           accepted, plan_loads_accepted, plan_data_accepted);
  if (accepted != 32)
    dv_error($sformatf("%0d host transactions accepted while none could be answered, limit 32",
                       accepted));
  if (plan_done != 0) dv_error($sformatf("%0d accesses answered while held", plan_done));
  u_mem.end_holds();
  waited = 0;
  while (plan_done < 40 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  plan_counting = 0;
  accepted = plan_accepted;
  if (plan_done != 40) dv_error($sformatf("%0d of 40 held accesses answered", plan_done));
  if (accepted != 40) dv_error($sformatf("%0d of 40 accesses accepted in all", accepted));
  end_test("host_shapes");
endtask
