// Register, error log, far tag and table disable tests

// Record a key that the model could not predict
function automatic void model_put(sch_case_key key, bit [63:0] value);
  string name;
  name = sch_table_model::name(key.length, key.key);
  models[key.table_number].entries[name] = models[key.table_number].stored(value);
  models[key.table_number].length_of[name] = key.length;
  models[key.table_number].key_of[name] = key.key;
endfunction

// Write a read-only register and check that it answered SLVERR and kept its value
task automatic check_read_only(bit [15:0] addr, bit [31:0] value, bit [31:0] mask = '1);
  u_reg.write_expect(addr, ~value, 2'b10);
  u_reg.read_expect(addr, value, mask);
endtask

// Write all ones and read back the implemented fields
task automatic check_read_write(bit [15:0] addr, bit [31:0] fields, bit [31:0] zeros = '0);
  u_reg.write_expect(addr, 32'hFFFF_FFFF);
  u_reg.read_expect(addr, fields, fields | zeros);
  u_reg.write_expect(addr, 32'h0);
  u_reg.read_expect(addr, 32'h0, fields);
endtask

task automatic check_unmapped(bit [15:0] addr);
  bit [31:0] data;
  bit [1:0] resp;
  u_reg.read(addr, data, resp);
  if (resp != 2'b10 || data != 0)
    dv_error($sformatf("unmapped 0x%04h reads 0x%08h with response %0d", addr, data, resp));
  u_reg.write_expect(addr, 32'hFFFF_FFFF, 2'b10);
endtask

// Reset values, access types and the SLVERR cases of the register map
task automatic test_regs();
  bit [15:0] zero_regs[$];
  bit [15:0] unmapped[$];
  int sample_tables[$] = '{0, 37, 63};
  int sample_queues[$] = '{0, 9, 15};
  int bad_fields[$][4];
  bit [31:0] cfg;
  bit [31:0] data;
  bit [1:0] resp;
  start_queue_test("regs");
  apply_reset();

  // Read reset values
  $display("  reset values");
  u_reg.read_expect(SCH_REG_ID, 32'h5343_4845);
  u_reg.read_expect(SCH_REG_VERSION, 32'h0001_0000);
  u_reg.read_expect(SCH_REG_PARAMS, 32'h0000_1040);
  u_reg.read_expect(SCH_REG_STATUS, 32'h1, 32'h7);
  zero_regs = '{SCH_REG_MOVE_LOG_BASE_LO, SCH_REG_MOVE_LOG_BASE_HI, SCH_REG_EVENT_ROUTE,
                SCH_REG_ECC_INJECT, SCH_REG_ECC_CORR_COUNT, SCH_REG_ECC_UNCORR_COUNT,
                SCH_REG_ERRLOG_COUNT, SCH_REG_ERRLOG_OVERFLOW, SCH_REG_ERRLOG_INFO_LO,
                SCH_REG_ERRLOG_INFO_HI, SCH_REG_ERRLOG_POP, SCH_REG_RESIZE_REQ_LO,
                SCH_REG_RESIZE_REQ_HI, SCH_REG_TABLE_READY_LO, SCH_REG_TABLE_READY_HI};
  foreach (zero_regs[i]) u_reg.read_expect(zero_regs[i], 32'h0);
  foreach (sample_tables[i]) begin
    int number;
    number = sample_tables[i];
    for (int offset = 0; offset < 'h1C; offset += 4) u_reg.read_expect(tdesc(number, 16'(offset)), 0);
    u_reg.read_expect(tctl(number, SCH_REG_TCTL_CTRL), 0);
    u_reg.read_expect(tctl(number, SCH_REG_TCTL_STATUS), 0);
    for (int offset = 0; offset < 'h40; offset += 4) u_reg.read_expect(stat(number, 16'(offset)), 0);
  end
  foreach (sample_queues[i]) begin
    int queue;
    queue = sample_queues[i];
    for (int offset = 0; offset < 'h30; offset += 4) begin
      if (offset == SCH_REG_Q_STATUS) u_reg.read_expect(qreg(queue, SCH_REG_Q_STATUS), 32'h18, 32'hFF1F);
      else u_reg.read_expect(qreg(queue, 16'(offset)), 0);
    end
  end

  // Write read-only registers
  $display("  read-only registers");
  check_read_only(SCH_REG_ID, 32'h5343_4845);
  check_read_only(SCH_REG_VERSION, 32'h0001_0000);
  check_read_only(SCH_REG_PARAMS, 32'h0000_1040);
  check_read_only(SCH_REG_STATUS, 32'h1, 32'h7);
  check_read_only(SCH_REG_ERRLOG_COUNT, 32'h0);
  check_read_only(SCH_REG_ERRLOG_INFO_LO, 32'h0);
  check_read_only(SCH_REG_ERRLOG_INFO_HI, 32'h0);
  check_read_only(SCH_REG_TABLE_READY_LO, 32'h0);
  check_read_only(SCH_REG_TABLE_READY_HI, 32'h0);
  check_read_only(tctl(5, SCH_REG_TCTL_STATUS), 32'h0);
  check_read_only(qreg(5, SCH_REG_Q_STATUS), 32'h18, 32'hFF1F);
  check_read_only(qreg(5, SCH_REG_Q_SQ_HEAD), 32'h0);
  check_read_only(qreg(5, SCH_REG_Q_CQ_TAIL), 32'h0);

  // Read back read-write fields
  $display("  read-write registers");
  check_read_write(SCH_REG_MOVE_LOG_BASE_LO, 32'hFFFF_FC00, 32'h0000_03FF);
  check_read_write(SCH_REG_MOVE_LOG_BASE_HI, 32'h0000_FFFF);
  check_read_write(SCH_REG_EVENT_ROUTE, 32'h0000_8F8F);
  check_read_write(tdesc(37, SCH_REG_TDESC_BASE_LO), 32'hFFFF_FFC0, 32'h0000_003F);
  check_read_write(tdesc(37, SCH_REG_TDESC_BASE_HI), 32'h0000_FFFF);
  check_read_write(tdesc(37, SCH_REG_TDESC_STASH_LO), 32'hFFFF_FE00, 32'h0000_01FF);
  check_read_write(tdesc(37, SCH_REG_TDESC_STASH_HI), 32'h0000_FFFF);
  check_read_write(tdesc(37, SCH_REG_TDESC_CFG), 32'h01FF_7F9F);
  check_read_write(tdesc(37, SCH_REG_TDESC_SEED1), 32'hFFFF_FFFF);
  check_read_write(tdesc(37, SCH_REG_TDESC_SEED2), 32'hFFFF_FFFF);
  check_read_write(qreg(9, SCH_REG_Q_SQ_BASE_LO), 32'hFFFF_FE00, 32'h0000_01FF);
  check_read_write(qreg(9, SCH_REG_Q_SQ_BASE_HI), 32'h0000_FFFF);
  check_read_write(qreg(9, SCH_REG_Q_CQ_BASE_LO), 32'hFFFF_FFC0, 32'h0000_003F);
  check_read_write(qreg(9, SCH_REG_Q_CQ_BASE_HI), 32'h0000_FFFF);
  check_read_write(qreg(9, SCH_REG_Q_SIZE), 32'h0000_1F1F);
  check_read_write(qreg(9, SCH_REG_Q_COAL), 32'hFFFF_00FF);

  // Write write-only and write-to-clear registers
  u_reg.write_expect(SCH_REG_ECC_INJECT, 32'h0);
  u_reg.read_expect(SCH_REG_ECC_INJECT, 32'h0);
  u_reg.write_expect(SCH_REG_ECC_CORR_COUNT, 32'h1);
  u_reg.write_expect(SCH_REG_ERRLOG_OVERFLOW, 32'h1);
  u_reg.write_expect(stat(5, SCH_REG_STAT_LOOKUPS), 32'h1);
  u_reg.write_expect(SCH_REG_ERRLOG_POP, 32'h1);
  u_reg.read_expect(SCH_REG_ERRLOG_COUNT, 32'h0);
  u_reg.read_expect(SCH_REG_ERRLOG_POP, 32'h0);

  // Access unmapped addresses and write partial strobes
  $display("  unmapped addresses");
  unmapped = '{16'h001C, 16'h0044, 16'h0060, 16'h0FFC, 16'h101C, 16'h1808, 16'h2030, 16'h2430,
               16'h5000, 16'h8000, 16'hFFFC};
  foreach (unmapped[i]) check_unmapped(unmapped[i]);
  u_reg.write_expect(tdesc(37, SCH_REG_TDESC_SEED1), 32'h1234_5678);
  u_reg.write(tdesc(37, SCH_REG_TDESC_SEED1), 32'hFFFF_FFFF, resp, 4'h7);
  if (resp != 2'b10) dv_error($sformatf("write with WSTRB 0x7: response %0d", resp));
  u_reg.read_expect(tdesc(37, SCH_REG_TDESC_SEED1), 32'h1234_5678);

  // Refuse descriptor and move log writes while a table is enabled
  $display("  writes refused while a table is enabled");
  setup_block();
  enable_table(0);
  u_reg.write_expect(tdesc(0, SCH_REG_TDESC_SEED1), ~setups[0].seed1, 2'b10);
  u_reg.read_expect(tdesc(0, SCH_REG_TDESC_SEED1), setups[0].seed1);
  u_reg.write_expect(tdesc(0, SCH_REG_TDESC_BASE_LO), 32'h0, 2'b10);
  u_reg.read_expect(tdesc(0, SCH_REG_TDESC_BASE_LO), setups[0].base[31:0]);
  u_reg.write_expect(SCH_REG_MOVE_LOG_BASE_LO, 32'h0, 2'b10);
  u_reg.read_expect(SCH_REG_MOVE_LOG_BASE_LO, MOVE_LOG_BASE[31:0]);
  u_reg.read_expect(SCH_REG_TABLE_READY_LO, 32'h1);
  u_reg.write_expect(tctl(0, SCH_REG_TCTL_CTRL), 32'h1);
  u_reg.read_expect(tctl(0, SCH_REG_TCTL_STATUS), 32'h1, 32'h7);

  // Refuse enables with fields out of range
  $display("  enable refused for bad descriptors");
  u_reg.write_expect(tdesc(37, SCH_REG_TDESC_BASE_LO), 32'h0200_0000);
  u_reg.write_expect(tdesc(37, SCH_REG_TDESC_BASE_HI), 32'h0);
  u_reg.write_expect(tdesc(37, SCH_REG_TDESC_STASH_LO), 32'h0201_0000);
  u_reg.write_expect(tdesc(37, SCH_REG_TDESC_STASH_HI), 32'h0);
  bad_fields = '{'{3, 8, 1, 16}, '{4, 0, 1, 16}, '{4, 9, 1, 16}, '{4, 8, 1, 15}, '{4, 8, 1, 257},
                 '{4, 8, 5, 16}, '{31, 8, 1, 16}, '{20, 8, 1, 16}};
  foreach (bad_fields[i]) begin
    cfg = 32'(bad_fields[i][0]) | (32'(bad_fields[i][1]) << SCH_REG_TCFG_KICK_LSB) |
        (32'(bad_fields[i][2]) << SCH_REG_TCFG_RETRY_LSB) |
        (32'(bad_fields[i][3]) << SCH_REG_TCFG_BUDGET_LSB);
    u_reg.write_expect(tdesc(37, SCH_REG_TDESC_CFG), cfg);
    u_reg.write_expect(tctl(37, SCH_REG_TCTL_CTRL), 32'h1, 2'b10);
    u_reg.read(tctl(37, SCH_REG_TCTL_STATUS), data, resp);
    if (data[SCH_REG_TSTATUS_READY] || data[SCH_REG_TSTATUS_REPAIR])
      dv_error($sformatf("table 37 enabled with CFG 0x%08h", cfg));
  end
  u_reg.read_expect(SCH_REG_TABLE_READY_HI, 32'h0);
  end_queue_test("regs");
endtask

// Error log order, overflow count and the empty log
task automatic test_errlog();
  bit [63:0] records[$];
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;
  start_queue_test("errlog");
  for (int i = 0; i < 40; i++) begin
    u_host.load(SCRATCH + 48'(64 * i), 8'd2, data, resp, poison, 8'd1);
    if (resp != 2'b10) dv_error($sformatf("two-beat load %0d: RRESP %0d", i, resp));
  end
  repeat (50) @(posedge clk);
  u_reg.read_expect(SCH_REG_ERRLOG_COUNT, 32'd32, 32'h3F);
  u_reg.read_expect(SCH_REG_ERRLOG_OVERFLOW, 32'd8);
  u_reg.read_expect(SCH_REG_STATUS, 32'h1 << SCH_REG_STATUS_ERR_PENDING,
                    32'h1 << SCH_REG_STATUS_ERR_PENDING);
  read_errlog(records);
  if (records.size() != 32) dv_error($sformatf("%0d records read, expected 32", records.size()));
  foreach (records[i]) begin
    if (records[i][59:56] != 4'd2 || records[i][55:48] != 8'h07 ||
        records[i][47:0] != SCRATCH + 48'(64 * i))
      dv_error($sformatf("record %0d: unit %0d code %02h information %0h, expected %0h", i,
                         records[i][59:56], records[i][55:48], records[i][47:0],
                         SCRATCH + 48'(64 * i)));
  end
  u_reg.read_expect(SCH_REG_ERRLOG_COUNT, 32'd0, 32'h3F);
  u_reg.read_expect(SCH_REG_ERRLOG_INFO_LO, 32'd0);
  u_reg.read_expect(SCH_REG_ERRLOG_INFO_HI, 32'd0);
  u_reg.read_expect(SCH_REG_STATUS, 32'h0, 32'h1 << SCH_REG_STATUS_ERR_PENDING);
  u_reg.write_expect(SCH_REG_ERRLOG_POP, 32'h0);
  u_reg.read_expect(SCH_REG_ERRLOG_COUNT, 32'd0, 32'h3F);
  u_reg.read_expect(SCH_REG_ERRLOG_OVERFLOW, 32'd8);
  u_reg.write_expect(SCH_REG_ERRLOG_OVERFLOW, 32'h0);
  u_reg.read_expect(SCH_REG_ERRLOG_OVERFLOW, 32'd0);
  table_traffic(0);
  end_queue_test("errlog");
endtask

// A far tag reused while in flight: logged, held, and both answered in order
task automatic test_far_tag();
  bit [63:0] records[$];
  bit [47:0] first;
  bit [47:0] second;
  far_beat_t beats[$];
  bit ok;
  start_queue_test("far_tag");
  u_mem.set_latency(400, 400);
  first  = SCRATCH + 48'h400;
  second = SCRATCH + 48'h440;
  u_mem.backdoor_write(first[47:6], {8{64'h1000}});
  u_mem.backdoor_write(second[47:6], {8{64'h2000}});
  far_watch = 1;

  // The third request is presented only once the reusing one is, so it is behind it. The
  // outer fork keeps the disable away from the queue poller.
  ok = 0;
  fork
    begin
      fork
        begin
          fork
            u_host.far(6'd5, FAR_FAA64, first, '0, '0, 128'h1, beats);
            begin
              @(posedge clk);
              u_host.far(6'd5, FAR_FAA64, first, '0, '0, 128'h2, beats);
            end
            begin
              wait (far_req_valid && far_req_tag == 6'd5 && far_req_swp[63:0] == 64'h2);
              @(posedge clk);
              u_host.far(6'd6, FAR_FAA64, second, '0, '0, 128'h4, beats);
            end
          join
          ok = 1;
        end
        repeat (20000) @(posedge clk);
      join_any
      disable fork;
    end
  join
  if (!ok) begin
    dv_error("far requests with a reused tag not answered within 20,000 cycles");
    u_host.abort();
  end
  repeat (20) @(posedge clk);
  far_watch = 0;
  if (far_seen.size() != 3) begin
    dv_error($sformatf("%0d far responses, expected 3", far_seen.size()));
  end else begin
    int reused[$];
    int other;
    other = -1;
    foreach (far_seen[i]) begin
      if (far_seen[i].tag == 6'd5) reused.push_back(i);
      else other = i;
    end
    if (reused.size() != 2 || other < 0) dv_error("far responses: wrong tags");
    else begin
      if (far_seen[reused[0]].word != 64'h1000 || far_seen[reused[1]].word != 64'h1001)
        dv_error($sformatf("reused tag answered with %0h then %0h, expected 1000 then 1001",
                           far_seen[reused[0]].word, far_seen[reused[1]].word));
      if (far_seen[other].word != 64'h2000 || other < reused[0])
        dv_error("request behind the held one answered before the earlier request with the tag");
    end
  end
  if (u_mem.peek(first[47:6]) != {{7{64'h1000}}, 64'h1003} ||
      u_mem.peek(second[47:6]) != {{7{64'h2000}}, 64'h2004})
    dv_error("far results not in card memory");
  read_errlog(records);
  if (!has_record(records, 4'd2, 8'h06, 48'd5)) dv_error("no FAR_TAG_REUSE record for tag 5");
  u_mem.set_latency(60, 400);
  table_traffic(0);
  end_queue_test("far_tag");
endtask

// Disable a table with inserts in flight, then enable it again with a new budget
task automatic test_table_disable();
  sch_case_key keys[$];
  sch_case_key more[$];
  sch_case_key absent[$];
  bit [31:0] ids[$];
  bit [31:0] lookup_ids[$];
  bit [31:0] id;
  bit [31:0] status;
  bit [1:0] resp;
  bit ok;
  int inserted;
  int refused;
  int looked_up;
  int waited;
  start_queue_test("table_disable");
  keys_of("ops", 0, keys);
  keys_of("reset", 0, more);
  foreach (more[i]) keys.push_back(more[i]);
  enable_table(0, 8, 64, 2);
  for (int q = 0; q < QUEUES; q++) enable_queue(q);
  keys_of("perf", 4, absent);
  foreach (keys[i]) begin
    submit_forced(i % QUEUES, OP_INSERT, keys[i], keys[i].value,
                  st(ST_INSERTED) | st(ST_INSERTED_STASH) | st(ST_TABLE_DISABLED), id);
    ids.push_back(id);
  end

  // Lookups of keys that table 0 never holds, so that some are still in their SQ at the disable
  for (int i = 0; i < 240; i++) begin
    absent[i].table_number = 0;
    submit_forced(i % QUEUES, OP_LOOKUP, absent[i], 0, st(ST_NOT_FOUND) | st(ST_TABLE_DISABLED),
                  id);
    lookup_ids.push_back(id);
    absent[i].table_number = 4;
  end
  for (int q = 0; q < QUEUES; q++) ring(q);
  waited = 0;
  while (pending.size() > keys.size() + 240 - 30 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end

  // Disable the table and send more commands
  u_reg.write_expect(tctl(0, SCH_REG_TCTL_CTRL), 32'h0);
  u_reg.read_expect(tctl(0, SCH_REG_TCTL_STATUS), 32'h0, 32'h1);
  for (int q = 0; q < QUEUES; q++) begin
    submit_forced(q, OP_LOOKUP, keys[q], 0, st(ST_TABLE_DISABLED), id);
    ring(q);
  end
  wait_idle(20000, ok);
  waited = 0;
  do begin
    repeat (8) @(posedge clk);
    waited += 8;
    u_reg.read(tctl(0, SCH_REG_TCTL_STATUS), status, resp);
  end while (status[SCH_REG_TSTATUS_INFLIGHT_LSB+:SCH_REG_TSTATUS_INFLIGHT_W] != 0 &&
             waited < 20000);
  if (status[SCH_REG_TSTATUS_INFLIGHT_LSB+:SCH_REG_TSTATUS_INFLIGHT_W] != 0)
    dv_error("in-flight count of the disabled table never reached zero");

  // Update the model with the inserts that ran
  inserted = 0;
  refused  = 0;
  foreach (keys[i]) begin
    if (last_status[ids[i]] == ST_TABLE_DISABLED) refused++;
    else begin
      model_put(keys[i], keys[i].value);
      inserted++;
    end
  end
  looked_up = 0;
  foreach (lookup_ids[i]) if (last_status[lookup_ids[i]] == ST_NOT_FOUND) looked_up++;

  // Check that refusals follow SQ order, since commands reach the engine in it
  for (int q = 0; q < QUEUES; q++) begin
    bit [31:0] in_order[$];
    bit refusing;
    foreach (ids[i]) if (i % QUEUES == q) in_order.push_back(ids[i]);
    foreach (lookup_ids[i]) if (i % QUEUES == q) in_order.push_back(lookup_ids[i]);
    refusing = 0;
    foreach (in_order[i]) begin
      if (last_status[in_order[i]] == ST_TABLE_DISABLED) refusing = 1;
      else if (refusing)
        dv_error($sformatf("queue %0d: id 0x%0h ran after an earlier command was refused", q,
                           in_order[i]));
    end
  end
  $display("  %0d inserts ran, %0d refused; %0d of 240 lookups ran", inserted, refused, looked_up);
  u_reg.read_expect(stat(0, SCH_REG_STAT_INSERTS), 32'(inserted));
  u_reg.read_expect(stat(0, SCH_REG_STAT_LOOKUPS), 32'(looked_up));

  // Enable again with a new budget and look up every key
  enable_table(0, 8, 128, 2);
  foreach (keys[i]) submit(i % QUEUES, OP_LOOKUP, 0, 8, keys[i].key, 0, 0, id);
  for (int q = 0; q < QUEUES; q++) ring(q);
  wait_idle(20000, ok);
  u_reg.read_expect(stat(0, SCH_REG_STAT_LOOKUPS), 32'(looked_up + keys.size()));
  end_queue_test("table_disable");
endtask
