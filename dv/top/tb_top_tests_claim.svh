// Queue and move log enables with host writes of the region pending

localparam int CLAIM_HOLD_CYCLES = 1500;
localparam bit [7:0] ERR_LINE_LOST = 8'h04;

bit claim_answered;
bit [1:0] claim_resp;

// Program a queue's rings without enabling it
task automatic claim_program_queue(int queue);
  bit [47:0] sq;
  bit [47:0] cq;
  sq = sq_base(queue);
  cq = cq_base(queue);
  sq_log2[queue] = SQ_LOG2;
  cq_log2[queue] = CQ_LOG2;
  for (int i = 0; i < (1 << CQ_LOG2) / 4; i++) u_mem.backdoor_write(line_of(cq) + 42'(i), '0);
  u_reg.write_expect(qreg(queue, SCH_REG_Q_SQ_BASE_LO), sq[31:0]);
  u_reg.write_expect(qreg(queue, SCH_REG_Q_SQ_BASE_HI), {16'h0, sq[47:32]});
  u_reg.write_expect(qreg(queue, SCH_REG_Q_CQ_BASE_LO), cq[31:0]);
  u_reg.write_expect(qreg(queue, SCH_REG_Q_CQ_BASE_HI), {16'h0, cq[47:32]});
  u_reg.write_expect(qreg(queue, SCH_REG_Q_SIZE), 32'(SQ_LOG2) | (32'(CQ_LOG2) << 8));
  u_reg.write_expect(qreg(queue, SCH_REG_Q_COAL), 32'h0040_0004);
endtask

// Mark a queue enabled in the driver once its enable write was answered OKAY
function automatic void claim_queue_on(int queue);
  sq_tail[queue] = 0;
  cq_head[queue] = 0;
  cq_phase[queue] = 1;
  outstanding[queue] = 0;
  completed[queue] = 0;
  queue_on[queue] = 1;
endfunction

// Start a register write that the block may answer late
task automatic claim_write_start(bit [15:0] addr);
  claim_answered = 0;
  fork
    begin
      bit [1:0] resp;
      u_reg.write(addr, 32'h1, resp);
      claim_resp = resp;
      claim_answered = 1;
    end
  join_none
endtask

// Wait for the answer of the write started above
task automatic claim_write_wait(string what, int timeout);
  int waited;
  waited = 0;
  while (!claim_answered && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  if (!claim_answered) dv_error($sformatf("%s: enable write never answered", what));
endtask

// Host store to a line whose write is answered SLVERR after it was applied,
// with the buffer's rewrite of the line held in the memory model
task automatic claim_failed_store(string what, bit [47:0] addr, output bit held);
  bit [511:0] data;
  bit [1:0] resp;
  bit answered;
  int waited;
  line_addr_t line;
  line = line_of(addr);
  data = '0;

  // Hold the store's write, then let it go and hold the next one instead
  u_mem.hold_writes(line, 1);
  u_mem.inject_wr_slverr_applied(line, 1);
  answered = 0;
  fork
    begin
      u_host.store(addr, 8'd50, data, 64'h0000_0000_FFFF_FFFF, resp);
      answered = 1;
    end
  join_none
  waited = 0;
  while (u_mem.held_writes(line) == 0 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  u_mem.release_writes(line);
  u_mem.hold_writes(line, 1);
  while (!answered && waited < 10000) begin
    @(posedge clk);
    waited++;
  end
  if (!answered || resp != RESP_CODE_SLVERR)
    dv_error($sformatf("%s: store got BRESP %0d, expected SLVERR", what, resp));

  // The buffer writes the line again, and that write waits in the model
  waited = 0;
  while (u_mem.held_writes(line) == 0 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  held = u_mem.held_writes(line) != 0;
  if (!held) dv_error($sformatf("%s: no rewrite of the line after the failed store", what));
  $display("  %s: store answered SLVERR, rewrite of line %0h held", what, line);
endtask

// The enable must wait while a host write of its region is pending
task automatic claim_check_waits(string what);
  repeat (CLAIM_HOLD_CYCLES) @(posedge clk);
  if (claim_answered)
    dv_error($sformatf("%s: enable answered while a host write of the region was pending", what));
  else $display("  %s: enable still waiting after %0d cycles", what, CLAIM_HOLD_CYCLES);
endtask

// Wait for READY after an enable written without waiting
task automatic claim_wait_ready(int number);
  bit [31:0] status;
  bit [1:0] resp;
  int waited;
  waited = 0;
  do begin
    repeat (8) @(posedge clk);
    u_reg.read(tctl(number, SCH_REG_TCTL_STATUS), status, resp);
    waited += 8;
  end while (!status[SCH_REG_TSTATUS_READY] && waited < 20000);
  if (!status[SCH_REG_TSTATUS_READY]) dv_error($sformatf("table %0d never became ready", number));
  else table_repaired[number] = 1;
endtask

// Lookups on a queue, each completion checked against the model
task automatic claim_traffic(int queue, sch_case_key keys[$]);
  bit [31:0] id;
  bit ok;
  for (int i = 0; i < 4; i++) begin
    sch_case_key key;
    key = keys[(queue + 16 * i) % keys.size()];
    submit(queue, OP_LOOKUP, 0, key.length, key.key, 0, 0, id);
  end
  ring(queue);
  wait_idle(20000, ok);
  if (ok) $display("  queue %0d: four completions checked", queue);
endtask

task automatic test_claim_queue();
  sch_case_key keys[$];
  bit [63:0] records[$];
  bit [31:0] value;
  bit [1:0] resp;
  bit [47:0] cq0;
  bit held;
  start_test("claim_queue");
  keys_of("ops", 0, keys);
  enable_table(0);

  // Failed store to a CQ line, its rewrite pending at the enable
  $display("  queue 2: CQ line store answered SLVERR, then the enable");
  claim_program_queue(2);
  cq0 = cq_base(2);
  claim_failed_store("queue 2 CQ line 0", cq0, held);
  claim_write_start(qreg(2, SCH_REG_Q_CTRL));
  claim_check_waits("queue 2");
  u_mem.release_writes(line_of(cq0));
  claim_write_wait("queue 2", 5000);
  if (claim_resp != 2'b00) dv_error($sformatf("queue 2: enable got %0d, expected OKAY", claim_resp));
  claim_queue_on(2);
  claim_traffic(2, keys);

  // The rewrite fails during the enable: SLVERR, a record, the queue stays off
  $display("  queue 3: the rewrite of the CQ line fails during the enable");
  read_errlog(records);
  claim_program_queue(3);
  cq0 = cq_base(3);
  claim_failed_store("queue 3 CQ line 0", cq0, held);
  claim_write_start(qreg(3, SCH_REG_Q_CTRL));
  claim_check_waits("queue 3");
  u_mem.inject_wr_slverr(line_of(cq0), 1);
  u_mem.release_writes(line_of(cq0));
  claim_write_wait("queue 3", 5000);
  if (claim_resp != RESP_CODE_SLVERR)
    dv_error($sformatf("queue 3: enable got %0d, expected SLVERR", claim_resp));
  u_reg.read(qreg(3, SCH_REG_Q_CTRL), value, resp);
  if (value[0]) dv_error("queue 3: enabled after a refused enable");
  read_errlog(records);
  if (!has_record(records, UNIT_FAU, ERR_LINE_LOST, {line_of(cq0), 6'h0}))
    dv_error("queue 3: no LINE_LOST record for the CQ line");
  $display("  queue 3: enable refused, then enabled again");
  u_reg.write_expect(qreg(3, SCH_REG_Q_CTRL), 32'h1);
  claim_queue_on(3);
  claim_traffic(3, keys);

  // A partial store that waits for its fill when the enable arrives
  $display("  queue 4: partial store to a CQ line waiting for its fill");
  claim_program_queue(4);
  cq0 = cq_base(4);
  u_mem.hold_reads(line_of(cq0), 1);
  begin
    bit [511:0] data;
    bit answered;
    int waited;
    data = '0;
    answered = 0;
    fork
      begin
        bit [1:0] store_resp;
        u_host.store(cq0, 8'd51, data, 64'h0000_0000_0000_FF00, store_resp);
        if (store_resp != 2'b00) dv_error($sformatf("queue 4: store got BRESP %0d", store_resp));
        answered = 1;
      end
    join_none
    waited = 0;
    while (u_mem.held_reads(line_of(cq0)) == 0 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (u_mem.held_reads(line_of(cq0)) == 0) dv_error("queue 4: the store's fill was not held");
    claim_write_start(qreg(4, SCH_REG_Q_CTRL));
    claim_check_waits("queue 4");
    if (answered) dv_error("queue 4: store answered while its fill was held");
    u_mem.release_reads(line_of(cq0));
    claim_write_wait("queue 4", 5000);
    if (!answered) dv_error("queue 4: enable answered before the store");
  end
  if (claim_resp != 2'b00) dv_error($sformatf("queue 4: enable got %0d, expected OKAY", claim_resp));
  claim_queue_on(4);
  claim_traffic(4, keys);
  u_mem.end_holds();
  end_test("claim_queue");
endtask

// Failed host store to move log line 0 before the first table enable, then a
// path whose record in that line is checked while its clear is held
task automatic test_claim_log();
  sch_case_key key;
  sch_case_key target[$];
  sch_case_key spares[$];
  int route[$];
  line_data_t log;
  line_data_t clear_mask;
  line_addr_t log0;
  bit [31:0] id;
  bit held;
  bit seen;
  bit ok;
  path_start("claim_log");
  path_place("chain2", 0);
  path_group("new2", target);
  path_group("chain2spare", spares);
  key = target[0];
  path_images[0].add_key(key);
  foreach (spares[i]) path_images[0].add_key(spares[i]);
  path_images[0].shortest_path(key.primary, key.alternate, 8, route);
  log0 = line_of(MOVE_LOG_BASE);

  $display("  move log line 0: store answered SLVERR, then the first table enable");
  claim_failed_store("move log line 0", MOVE_LOG_BASE, held);
  claim_answered = 0;
  fork
    begin
      enable_table(0, 8, 256, 2, 0);
      claim_answered = 1;
    end
  join_none
  claim_check_waits("table 0");
  u_mem.release_writes(log0);
  claim_write_wait("table 0", 5000);
  claim_wait_ready(0);
  for (int q = 0; q < 4; q++) enable_queue(q);

  // Run the path with the clear of its log line held
  clear_mask = '0;
  clear_mask[0] = 1'b1;
  u_mem.hold_writes(log0, 1, clear_mask, '0);
  submit(0, OP_INSERT, 0, key.length, key.key, key.value, 0, id);
  ring(0);
  path_wait_held(log0, 40000, seen);
  if (!seen) dv_error("no clear of move log line 0");
  log = u_mem.peek(log0);
  $display("  path record in line 0: VALID %0d TABLE %0d LENGTH %0d, route of %0d nodes", log[0],
           log[13:8], log[19:16], route.size());
  if (!log[0] || log[13:8] != 6'd0 || int'(log[19:16]) != route.size())
    dv_error($sformatf("move log line 0 holds %0h, expected the path record", log[127:0]));
  for (int n = 0; n < route.size(); n++) begin
    int bucket;
    int slot;
    path_node(log, n, bucket, slot);
    if (bucket != route[n]) dv_error($sformatf("node %0d bucket %0h, expected %0h", n, bucket,
                                               route[n]));
  end
  u_mem.release_writes(log0);
  wait_idle(40000, ok);
  if (ok) $display("  insert: %s with %0d kicks", status_name(last_status[id]), last_kicks[id]);
  log = u_mem.peek(log0);
  if (log[0]) dv_error("move log line 0 still VALID after the path");
  path_end("claim_log");
endtask
