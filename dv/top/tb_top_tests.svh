// Top-level tests

// Submit with a fixed set of allowed statuses, leaving the model as it is
task automatic submit_forced(int queue, bit [7:0] op, sch_case_key key, bit [63:0] value,
                             status_set_t allowed, output bit [31:0] id);
  sch_table_model model;
  model = models[key.table_number];
  models[key.table_number] = null;
  submit(queue, op, key.table_number, key.length, key.key, value, 0, id);
  models[key.table_number] = model;
  pending[id].allowed = allowed;
  pending[id].key = sch_table_model::name(key.length, key.key);
  pending[id].kick_limit = 8;
endtask

task automatic start_test(string name);
  $display("test %s: start", name);
  errors_at_start = int'(error_count);
  poll_on = 0;
  apply_reset();
  u_mem.clear_errors();
  u_mem.set_latency(60, 400);
  u_mem.set_reorder(1);
  u_mem.set_backpressure(0, 0, 0);
  u_host.rsp_hold_pct = 0;
  u_host.hold_b = 0;
  u_host.hold_r = 0;
  u_host.hold_far = 0;
  u_reg.rsp_hold_pct  = 0;
  host_word.delete();
  lines = new();
  for (int t = 0; t < TABLES; t++) begin
    models[t] = null;
    table_used[t] = 0;
    table_repaired[t] = 0;
    clear_table(t);
  end
  for (int q = 0; q < QUEUES; q++) irq_rises[q] = 0;
  u_mon_far.channel.flush();
  u_mon_r.channel.flush();
  u_mon_b.channel.flush();
  setup_block();
  poll_on = 1;
endtask

task automatic end_test(string name);
  write_dump(name);
  if (int'(error_count) == errors_at_start) begin
    tests_passed++;
    $display("test %s: pass", name);
  end else begin
    tests_failed++;
    $display("test %s: FAIL, %0d errors", name, int'(error_count) - errors_at_start);
  end
endtask

// Write the record lines of a table's pointer keys
task automatic write_records(int number);
  foreach (case_keys[i]) begin
    if (case_keys[i].table_number == number && setups[number].mode == 1)
      write_record(case_keys[i].value[47:0], case_keys[i].length, case_keys[i].key);
  end
endtask

// Value for an insert or upsert: a fresh value, or a fresh record for pointer keys
task automatic new_value(sch_case_key key, bit fresh, output bit [63:0] value);
  if (setups[key.table_number].mode == 0) value = fresh ? {$urandom, $urandom} | 64'h1 : key.value;
  else if (fresh) spare_record(key.length, key.key, value);
  else value = key.value;
endtask

// One insert then one lookup from one queue
task automatic test_smoke();
  sch_case_key keys[$];
  bit [31:0] id;
  bit ok;
  start_test("smoke");
  keys_of("ops", 0, keys);
  enable_table(0);
  enable_queue(0);
  submit(0, OP_INSERT, 0, keys[0].length, keys[0].key, keys[0].value, 0, id);
  ring(0);
  wait_idle(5000, ok);
  $display("  insert completed: %s", ok ? status_name(last_status[id]) : "no");
  submit(0, OP_LOOKUP, 0, keys[0].length, keys[0].key, 0, 0, id);
  ring(0);
  wait_idle(5000, ok);
  $display("  lookup completed: %s", ok ? status_name(last_status[id]) : "no");
  end_test("smoke");
endtask

// Random operations of all four kinds from all 16 queues, each queue owning its keys
task automatic run_ops(int number, int per_queue);
  sch_case_key keys[$];
  bit [31:0] id;
  keys_of("ops", number, keys);
  for (int round = 0; round < per_queue; round++) begin
    for (int q = 0; q < QUEUES; q++) begin
      int pick;
      bit [7:0] op;
      bit [63:0] value;
      pick = q + QUEUES * $urandom_range(keys.size() / QUEUES - 1);
      op   = 8'($urandom_range(4, 1));
      new_value(keys[pick], op == OP_UPSERT, value);
      submit(q, op, number, keys[pick].length, keys[pick].key, value, 0, id);
    end
    if (round % 8 == 7) for (int q = 0; q < QUEUES; q++) ring(q);
  end
  for (int q = 0; q < QUEUES; q++) ring(q);
endtask

task automatic test_ops();
  bit ok;
  start_test("ops");
  write_records(1);
  enable_table(0, 8, 64, 2);
  enable_table(1, 8, 64, 2);
  for (int q = 0; q < QUEUES; q++) enable_queue(q);
  run_ops(0, 40);
  run_ops(1, 40);
  wait_idle(20000, ok);
  $display("  %0d commands completed", next_id - 32'h100);
  for (int q = 0; q < QUEUES; q++) begin
    if (completed[q] != 0 && irq_rises[q] == 0)
      dv_error($sformatf("queue %0d: %0d completions and no interrupt", q, completed[q]));
  end
  end_test("ops");
endtask

// Inline alternates equal to the primary, and pointer tag hashes masking to zero
task automatic test_hash_corner();
  sch_case_key inline_keys[$];
  sch_case_key pointer_keys[$];
  bit [31:0] id;
  bit [63:0] value;
  bit ok;
  start_test("hash_corner");
  keys_of("corner", 2, inline_keys);
  keys_of("corner", 3, pointer_keys);
  write_records(3);
  enable_table(2);
  enable_table(3);
  enable_queue(0);
  enable_queue(1);
  foreach (inline_keys[i]) begin
    submit(0, OP_INSERT, 2, 8, inline_keys[i].key, inline_keys[i].value, 0, id);
    submit(0, OP_LOOKUP, 2, 8, inline_keys[i].key, 0, 0, id);
  end
  foreach (pointer_keys[i]) begin
    submit(1, OP_INSERT, 3, pointer_keys[i].length, pointer_keys[i].key, pointer_keys[i].value, 0,
           id);
    submit(1, OP_LOOKUP, 3, pointer_keys[i].length, pointer_keys[i].key, 0, 0, id);
  end
  ring(0);
  ring(1);
  wait_idle(10000, ok);
  foreach (inline_keys[i]) begin
    new_value(inline_keys[i], 1, value);
    submit(0, OP_UPSERT, 2, 8, inline_keys[i].key, value, 0, id);
    if (i % 2 == 0) submit(0, OP_DELETE, 2, 8, inline_keys[i].key, 0, 0, id);
    submit(0, OP_LOOKUP, 2, 8, inline_keys[i].key, 0, 0, id);
  end
  foreach (pointer_keys[i]) begin
    if (i % 2 == 1) submit(1, OP_DELETE, 3, pointer_keys[i].length, pointer_keys[i].key, 0, 0, id);
    submit(1, OP_LOOKUP, 3, pointer_keys[i].length, pointer_keys[i].key, 0, 0, id);
  end
  ring(0);
  ring(1);
  wait_idle(10000, ok);
  end_test("hash_corner");
endtask

// Both buckets of a key full, each resident key free to move one step
task automatic test_displace();
  sch_case_key placed[$];
  sch_case_key target[$];
  sch_expect unused;
  bit [31:0] id;
  bit ok;
  start_test("displace");
  keys_of("place", 2, placed);
  keys_of("displace", 2, target);
  models[2] = new(2, 0, 1);
  foreach (placed[i]) begin
    place_key(placed[i], placed[i].place_bucket, placed[i].place_slot);
    unused = new();
    models[2].apply(OP_INSERT, 8, placed[i].key, placed[i].value, unused);
  end
  enable_table(2, 1, 16, 0);
  enable_queue(0);
  submit(0, OP_INSERT, 2, 8, target[0].key, target[0].value, 0, id);
  pending[id].allowed = st(ST_INSERTED);
  ring(0);
  wait_idle(10000, ok);
  if (ok && last_kicks[id] != 1)
    dv_error($sformatf("one-step insert reported %0d kicks, expected 1", last_kicks[id]));
  foreach (placed[i]) submit(0, OP_LOOKUP, 2, 8, placed[i].key, 0, 0, id);
  submit(0, OP_LOOKUP, 2, 8, target[0].key, 0, 0, id);
  ring(0);
  wait_idle(10000, ok);
  u_reg.read_expect(stat(2, SCH_REG_STAT_KICKS0 + 4), 32'd1);
  end_test("displace");
endtask

// Far atomics from one stream on the value words of its own keys
task automatic far_stream(int s, sch_case_key keys[$]);
  for (int round = 0; round < 12; round++) begin
    for (int k = s; k < 16; k += 4) begin
      far_beat_t beats[$];
      bit [47:0] addr;
      bit [63:0] old;
      bit [63:0] operand;
      bit [63:0] compare;
      bit [2:0] status;
      bit applied;
      bit [2:0] op;
      string name;
      name = sch_table_model::name(8, keys[k].key);
      if (!host_word.exists(name)) continue;
      addr = host_word[name];
      op = (round % 3 == 0) ? FAR_CAS64 : (round % 3 == 1) ? FAR_FAA64 : FAR_SWAP64;
      operand = {$urandom, $urandom};
      compare = (round % 2 == 0) ? lines.word(addr) : ~lines.word(addr);

      // Predict first, since engine lookups may see the new value before the response
      lines.far_op(op, addr, compare, operand, old, status, applied);
      u_host.far(6'(8 + s), op, addr, '0, {64'h0, compare}, {64'h0, operand}, beats);
      if (beats.size() != 1 || beats[0].status != status ||
          beats[0].applied != applied || beats[0].data != {448'h0, old})
        dv_error($sformatf(
                 "far op %0d on %0h: status %0d applied %0d data %0h, expected %0d %0d %0h",
                 op,
                 addr,
                 beats[0].status,
                 beats[0].applied,
                 beats[0].data[63:0],
                 status,
                 applied,
                 old
                 ));
    end
  end
endtask

// Far atomics and AXI loads and stores on the lines of engine keys
task automatic host_traffic(sch_case_key keys[$]);
  bit [31:0] id;
  bit ok;

  // Locate every key with READ2 of its two buckets
  $display("  locating %0d keys with READ2", keys.size());
  foreach (keys[i]) begin
    far_beat_t beats[$];
    bit [47:0] addr0;
    bit [47:0] addr1;
    int copies;
    addr0 = setups[5].base | (48'(keys[i].primary) << 6);
    addr1 = setups[5].base | (48'(keys[i].alternate) << 6);
    u_host.far(6'(i % 64), FAR_READ2, addr0, addr1, '0, '0, beats);
    if (beats.size() != 2 || beats[0].last || !beats[1].last) begin
      dv_error($sformatf("READ2 of key %0d: %0d beats", i, beats.size()));
      continue;
    end
    copies = 0;
    for (int b = 0; b < 2; b++) begin
      if (beats[b].status != FAR_OK || beats[b].applied)
        dv_error($sformatf(
                 "READ2 beat %0d: status %0d applied %0d", b, beats[b].status, beats[b].applied));
      lines.set(b == 0 ? addr0[47:6] : addr1[47:6], beats[b].data);
      for (int s = 0; s < 4; s++) begin
        if (beats[b].data[128*s+:64] == keys[i].key[63:0]) begin
          copies++;
          if (i < 32)
            host_word[sch_table_model::name(
                8, keys[i].key
            )] = (b == 0 ? addr0 : addr1) + 48'(16 * s + 8);
        end
      end
    end
    if (copies != 1) dv_error($sformatf("READ2 found key %0h %0d times", keys[i].key, copies));
  end

  $display("  host and engine traffic on the same lines");
  fork
    // Far atomics on the values of keys 0 to 15, four streams on their own words
    fork
      far_stream(0, keys);
      far_stream(1, keys);
      far_stream(2, keys);
      far_stream(3, keys);
    join

    // AXI stores and loads on the values of keys 16 to 31
    begin
      for (int round = 0; round < 6; round++) begin
        for (int k = 16; k < 32; k++) begin
          bit [47:0] addr;
          bit [511:0] data;
          bit [63:0] strb;
          bit [63:0] value;
          bit [1:0] resp;
          bit poison;
          string name;
          name = sch_table_model::name(8, keys[k].key);
          if (!host_word.exists(name)) continue;
          addr = host_word[name];
          value = {$urandom, $urandom};
          data = '0;
          data[64*addr[5:3]+:64] = value;
          strb = 64'hFF << (8 * addr[5:3]);
          lines.store(addr[47:6], data, strb);
          u_host.store({addr[47:6], 6'h0}, 8'(k), data, strb, resp);
          if (resp != 0) dv_error($sformatf("host store to %0h: BRESP %0d", addr, resp));
          u_host.load({addr[47:6], 6'h0}, 8'(k), data, resp, poison);
          if (resp != 0 || poison || data[64*addr[5:3]+:64] != value ||
              data[64*addr[5:3]-64+:64] != keys[k].key[63:0])
            dv_error($sformatf(
                     "host load of %0h: resp %0d poison %0d word %0h key %0h",
                     addr,
                     resp,
                     poison,
                     data[64*addr[5:3]+:64],
                     data[64*addr[5:3]-64+:64]
                     ));
        end
      end
    end

    // Engine commands on the same lines
    begin
      for (int round = 0; round < 6; round++) begin
        for (int k = 0; k < keys.size(); k++) begin
          bit [ 7:0] op;
          bit [63:0] value;
          op = (k < 32) ? OP_LOOKUP : 8'($urandom_range(4, 1));
          value = {$urandom, $urandom} | 64'h1;
          submit(k % QUEUES, op, 5, 8, keys[k].key, value, 0, id);
        end
        for (int q = 0; q < QUEUES; q++) ring(q);
        repeat (200) @(posedge clk);
      end
      wait_idle(20000, ok);
    end
  join

  $display("  host traffic done");

  // The model takes the host's last values
  foreach (host_word[name]) models[5].entries[name] = lines.word(host_word[name]);
endtask

// Misaligned far requests, bad opcodes, READ2 of one line twice, and bad host shapes
task automatic far_corners(bit [47:0] addr);
  far_beat_t beats[$];
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;

  // Requests answered BAD_REQUEST with data zero
  u_host.far(6'd60, FAR_CAS64, addr + 48'd4, '0, '0, '0, beats);
  check_bad_request("misaligned CAS64", beats);
  u_host.far(6'd60, FAR_CAS128, {addr[47:4], 4'h8}, '0, '0, '0, beats);
  check_bad_request("misaligned CAS128", beats);
  u_host.far(6'd61, FAR_FAA64, addr + 48'd1, '0, '0, 128'h1, beats);
  check_bad_request("misaligned FAA64", beats);
  u_host.far(6'd61, FAR_READ2, {addr[47:6], 6'h0}, {addr[47:6], 6'h20}, '0, '0, beats);
  check_bad_request("misaligned READ2", beats);
  u_host.far(6'd62, 3'd5, {addr[47:6], 6'h0}, '0, '0, '0, beats);
  check_bad_request("opcode 5", beats);

  // One line twice gives that line in both beats
  u_host.far(6'd63, FAR_READ2, {addr[47:6], 6'h0}, {addr[47:6], 6'h0}, '0, '0, beats);
  if (beats.size() != 2 || beats[0].data != beats[1].data ||
      beats[0].data[64*addr[5:3]+:64] != lines.word(
          addr
      ) || beats[0].status != FAR_OK || beats[1].status != FAR_OK || beats[0].last ||
          !beats[1].last)
    dv_error("READ2 of one line twice: wrong beats");

  // Bad host shapes get SLVERR and never reach the line
  u_host.load({addr[47:6], 6'h0}, 8'd90, data, resp, poison, 8'd1);
  if (resp != 2'b10) dv_error($sformatf("two-beat host load: RRESP %0d", resp));
  u_host.load({addr[47:6], 6'h0}, 8'd90, data, resp, poison, 8'd0, 3'd3);
  if (resp != 2'b10) dv_error($sformatf("8-byte host load: RRESP %0d", resp));
  u_host.load({addr[47:6], 6'h8}, 8'd90, data, resp, poison);
  if (resp != 2'b10) dv_error($sformatf("misaligned host load: RRESP %0d", resp));
  u_host.store({addr[47:6], 6'h0}, 8'd91, '1, '1, resp, 8'd1);
  if (resp != 2'b10) dv_error($sformatf("two-beat host store: BRESP %0d", resp));
  u_host.load({addr[47:6], 6'h0}, 8'd90, data, resp, poison);
  if (resp != 0 || data[64*addr[5:3]+:64] != lines.word(addr))
    dv_error("a bad store changed the line");
endtask

function automatic void check_bad_request(string what, far_beat_t beats[$]);
  if (beats.size() != 1 || beats[0].status != FAR_BAD_REQUEST || beats[0].applied ||
      beats[0].data != '0 || !beats[0].last)
    dv_error($sformatf(
             "%s: expected one BAD_REQUEST beat, status %0d",
             what,
             beats.size() != 0 ? beats[0].status : 3'd7
             ));
endfunction

task automatic far_one(int tag, bit [47:0] addr);
  far_beat_t beats[$];
  u_host.far(6'(tag), FAR_FAA64, addr, '0, '0, 128'h1, beats);
endtask

// A burst of FAA64 on one word, answered in any order
task automatic far_burst(bit [47:0] addr);
  sch_elastic_seq far_seq;
  sch_elastic_seq b_seq;
  sch_elastic_seq group[$];
  bit [63:0] start;
  bit [1:0] resp;
  bit ok;
  start = lines.word(addr);
  u_mon_far.channel.flush();
  u_mon_b.channel.flush();
  far_seq = new(u_mon_far.channel, 2000, 0, "far FAA burst");
  b_seq   = new(u_mon_b.channel, 2000, 1, "host store beside the burst");
  for (int i = 0; i < 8; i++) begin
    xfer_t value;
    xfer_t mask;
    value = '0;
    mask = '0;
    value[516:514] = FAR_OK;
    value[513] = 1'b1;
    value[512] = 1'b1;
    value[511:0] = {448'h0, start + 64'(i)};
    mask[516:0] = '1;
    far_seq.add(value, mask);
  end
  b_seq.add(xfer_t'({8'd77, 2'b00}));
  group.push_back(far_seq);
  group.push_back(b_seq);
  fork
    expect_concurrent(group, ok);
    far_one(48, addr);
    far_one(49, addr);
    far_one(50, addr);
    far_one(51, addr);
    far_one(52, addr);
    far_one(53, addr);
    far_one(54, addr);
    far_one(55, addr);
    begin
      bit [511:0] data;
      data = '0;
      u_host.store(SCRATCH, 8'd77, data, '1, resp);
    end
  join
  if (!ok) dv_error("far burst expectations failed");
  for (int i = 0; i < 8; i++) lines.put_word(addr, lines.word(addr) + 64'h1);
  void'(check_drained(u_mon_far.channel));
endtask

task automatic test_host(int hold_pct);
  sch_case_key keys[$];
  bit [31:0] id;
  bit ok;
  string name;
  name = hold_pct == 0 ? "host" : "backpressure";
  start_test(name);
  if (hold_pct != 0) begin
    u_mem.set_backpressure(hold_pct, hold_pct, hold_pct);
    u_host.rsp_hold_pct = hold_pct;
    u_reg.rsp_hold_pct  = hold_pct;
  end
  keys_of("host", 5, keys);
  enable_table(5);
  for (int q = 0; q < QUEUES; q++) enable_queue(q);
  foreach (keys[i]) submit(i % QUEUES, OP_INSERT, 5, 8, keys[i].key, keys[i].value, 0, id);
  for (int q = 0; q < QUEUES; q++) ring(q);
  wait_idle(20000, ok);
  $display("  %0d keys inserted", keys.size());
  host_traffic(keys);
  $display("  far and host corner cases");
  far_corners(host_word[sch_table_model::name(8, keys[1].key)]);
  $display("  FAA64 burst on one word");
  far_burst(host_word[sch_table_model::name(8, keys[0].key)]);
  models[5].entries[sch_table_model::name(8, keys[0].key)] =
      lines.word(host_word[sch_table_model::name(8, keys[0].key)]);

  // Engine traffic beside the host, with every port held at random
  if (hold_pct != 0) begin
    write_records(1);
    enable_table(0);
    enable_table(1);
    run_ops(0, 16);
    run_ops(1, 16);
    wait_idle(40000, ok);
  end

  // Flush so that every change is in card memory for the dump
  u_reg.write_expect(tctl(5, SCH_REG_TCTL_CTRL), 32'h3);
  repeat (2000) @(posedge clk);
  end_test(name);
endtask

// SLVERR and poison on engine fills and writes
task automatic test_errors();
  sch_case_key keys[$];
  bit [31:0] id;
  bit [63:0] records[$];
  bit [41:0] line_a;
  bit [41:0] line_b;
  bit [41:0] line_c;
  bit ok;
  bit [31:0] status;
  bit [1:0] resp;
  start_test("errors");
  keys_of("ops", 0, keys);
  enable_table(0);
  enable_queue(0);
  for (int i = 0; i < 8; i++) submit(0, OP_INSERT, 0, 8, keys[i].key, keys[i].value, 0, id);
  ring(0);
  wait_idle(10000, ok);

  // Drop the resident lines so that the next accesses fill again
  u_reg.write_expect(tctl(0, SCH_REG_TCTL_CTRL), 32'h5);
  do begin
    repeat (16) @(posedge clk);
    u_reg.read(tctl(0, SCH_REG_TCTL_CTRL), status, resp);
  end while (status[SCH_REG_TCTRL_INVALIDATE]);
  read_errlog(records);

  // Fill SLVERR, then the same lookup again
  line_a = line_of(setups[0].base) + 42'(keys[0].primary);
  u_mem.inject_rd_slverr(line_a, 1);
  submit_forced(0, OP_LOOKUP, keys[0], 0, st(ST_MEM_ERROR), id);
  ring(0);
  wait_idle(10000, ok);
  submit(0, OP_LOOKUP, 0, 8, keys[0].key, 0, 0, id);
  ring(0);
  wait_idle(10000, ok);

  // Fill poison
  line_b = line_of(setups[0].base) + 42'(keys[1].primary);
  if (line_b == line_a) line_b = line_of(setups[0].base) + 42'(keys[1].alternate);
  u_mem.inject_poison(line_b, 1);
  submit_forced(0, OP_LOOKUP, keys[1], 0, st(ST_POISONED), id);
  ring(0);
  wait_idle(10000, ok);
  submit(0, OP_LOOKUP, 0, 8, keys[1].key, 0, 0, id);
  ring(0);
  wait_idle(10000, ok);

  // Insert whose fill fails leaves the key absent
  line_c = line_of(setups[0].base) + 42'(keys[20].primary);
  u_mem.inject_rd_slverr(line_c, 1);
  submit_forced(0, OP_INSERT, keys[20], keys[20].value, st(ST_MEM_ERROR), id);
  ring(0);
  wait_idle(10000, ok);
  submit(0, OP_LOOKUP, 0, 8, keys[20].key, 0, 0, id);
  ring(0);
  wait_idle(10000, ok);
  u_mem.clear_errors();

  // Host loads and stores on lines whose fills fail
  host_fill_errors();

  // Error log records from the fills
  read_errlog(records);
  if (!has_record(records, 4'd2, 8'h01, {line_a, 6'h0}))
    dv_error($sformatf("no FILL_SLVERR record for line %0h", line_a));
  if (!has_record(records, 4'd2, 8'h02, {line_b, 6'h0}))
    dv_error($sformatf("no FILL_POISON record for line %0h", line_b));
  if (!has_record(records, 4'd2, 8'h01, {line_c, 6'h0}))
    dv_error($sformatf("no FILL_SLVERR record for line %0h", line_c));
  $display("  %0d error log records", records.size());
  end_test("errors");
endtask

// Host responses to fill errors: SLVERR, poison, and a full-line store that clears them
task automatic host_fill_errors();
  sch_elastic_seq r_seq;
  sch_elastic_seq b_seq;
  sch_elastic_seq group[$];
  xfer_t value;
  xfer_t mask;
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;
  bit ok;
  u_mon_r.channel.flush();
  u_mon_b.channel.flush();
  r_seq = new(u_mon_r.channel, 3000, 1, "loads of failing lines");
  b_seq = new(u_mon_b.channel, 3000, 1, "stores to failing lines");
  mask = '0;
  mask[522:512] = '1;
  value = '0;
  value[522:512] = {8'd20, 2'b10, 1'b0};
  r_seq.add(value, mask);
  value[522:512] = {8'd21, 2'b00, 1'b1};
  r_seq.add(value, mask);
  b_seq.add(xfer_t'({8'd22, 2'b10}));
  b_seq.add(xfer_t'({8'd23, 2'b00}));
  group.push_back(r_seq);
  group.push_back(b_seq);
  u_mem.backdoor_write(line_of(SCRATCH) + 8, {16{32'h5A5A5A5A}});
  u_mem.backdoor_write(line_of(SCRATCH) + 9, {16{32'h3C3C3C3C}});
  u_mem.inject_rd_slverr(line_of(SCRATCH) + 8, 1);
  u_mem.inject_poison(line_of(SCRATCH) + 9, 1);
  fork
    expect_concurrent(group, ok);
    begin
      u_host.load(SCRATCH + 48'h200, 8'd20, data, resp, poison);
      u_host.load(SCRATCH + 48'h240, 8'd21, data, resp, poison);
      u_mem.inject_rd_slverr(line_of(SCRATCH) + 10, 1);
      u_mem.inject_poison(line_of(SCRATCH) + 11, 1);
      u_host.store(SCRATCH + 48'h280, 8'd22, {16{32'h11111111}}, 64'hFF, resp);
      u_host.store(SCRATCH + 48'h2C0, 8'd23, {16{32'h22222222}}, '1, resp);
    end
  join
  if (!ok) dv_error("host responses to fill errors did not match");
  if (u_mem.peek(line_of(SCRATCH) + 11) != {16{32'h22222222}})
    dv_error("full-line store over a poisoned fill is not in card memory");
endtask

// Accesses presented in the first cycle after reset, on every port
task automatic first_cycle_accesses();
  bit [31:0] data;
  bit [1:0] resp;
  bit [511:0] line;
  bit [511:0] read_back;
  bit poison;
  longint start;
  sch_elastic_seq r_seq;
  sch_elastic_seq b_seq;
  sch_elastic_seq far_seq;
  sch_elastic_seq group[$];
  bit ok;
  line = {16{32'hC0DE0000 + 32'(cycle[15:0])}};
  u_mem.backdoor_write(line_of(SCRATCH) + 1, line);
  u_mem.backdoor_write(line_of(SCRATCH) + 2, '0);
  u_mon_r.channel.flush();
  u_mon_b.channel.flush();
  u_mon_far.channel.flush();
  r_seq = new(u_mon_r.channel, 1500, 1, "first-cycle load");
  r_seq.add(xfer_t'({8'd3, 2'b00, 1'b0, line}));
  b_seq = new(u_mon_b.channel, 1500, 1, "first-cycle store");
  b_seq.add(xfer_t'({8'd4, 2'b00}));
  far_seq = new(u_mon_far.channel, 1500, 1, "first-cycle CAS64");
  far_seq.add(xfer_t'({6'd1, FAR_OK, 1'b1, 1'b1, 512'h0}));
  group.push_back(r_seq);
  group.push_back(b_seq);
  group.push_back(far_seq);
  start = cycle;
  fork
    expect_concurrent(group, ok);
    u_reg.read(SCH_REG_ID, data, resp);
    u_host.load(SCRATCH + 48'h40, 8'd3, read_back, resp, poison);
    begin
      far_beat_t beats[$];
      u_host.far(6'd1, FAR_CAS64, SCRATCH + 48'h80, '0, '0, 128'h1234, beats);
      if (beats.size() != 1 || beats[0].status != FAR_OK || !beats[0].applied)
        dv_error("far CAS64 in the first cycle after reset not applied");
    end
    begin
      bit [1:0] store_resp;
      u_host.store(SCRATCH + 48'hC0, 8'd4, {16{32'h600DF00D}}, '1, store_resp);
      if (store_resp != 0) dv_error("store in the first cycle after reset failed");
    end
  join
  if (!ok) dv_error("first-cycle responses did not match");
  if (data != 32'h53434845) dv_error($sformatf("ID after reset reads %08h", data));
  if (read_back != line || poison) dv_error("load in the first cycle after reset: wrong data");
  if (cycle - start > 3000)
    dv_error($sformatf("first-cycle accesses took %0d cycles", cycle - start));
  if (u_mem.peek(line_of(SCRATCH) + 3) != {16{32'h600DF00D}})
    dv_error("store in the first cycle after reset not in card memory");
  $display("  first-cycle accesses done in %0d cycles", cycle - start);
endtask

// Reset in mid-traffic, repair on enable, then rewrite every key
task automatic test_reset();
  sch_case_key keys[$];
  sch_case_key more[$];
  bit [31:0] id;
  bit ok;
  int taken;
  start_test("reset");
  keys_of("reset", 0, keys);
  keys_of("ops", 0, more);
  foreach (more[i]) keys.push_back(more[i]);
  enable_table(0, 8, 128, 2);
  for (int q = 0; q < QUEUES; q++) enable_queue(q);
  foreach (keys[i]) submit(i % QUEUES, OP_INSERT, 0, 8, keys[i].key, keys[i].value, 0, id);
  for (int q = 0; q < QUEUES; q++) ring(q);

  // Cut once some inserts have completed and most are still in flight
  begin
    int left;
    longint waited;
    left   = keys.size() - $urandom_range(40, 10);
    waited = 0;
    while (pending.size() > left && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
  end

  // Take what was written, then cut the rest
  poll_on = 0;
  for (int q = 0; q < QUEUES; q++) drain_cq(q, taken);
  $display("  reset with %0d of %0d inserts pending", pending.size(), keys.size());
  foreach (pending[i]) models[0].make_uncertain(pending[i].key, keys[0].value);
  foreach (keys[i]) begin
    string name;
    name = sch_table_model::name(8, keys[i].key);
    if (models[0].maybe.exists(name)) models[0].set_maybe_value(name, keys[i].value);
  end
  @(negedge clk);
  rst_n = 0;
  u_host.abort();
  u_reg.abort();
  repeat (5) @(posedge clk);
  u_host.flush();
  pending.delete();
  for (int q = 0; q < QUEUES; q++) queue_on[q] = 0;
  @(negedge clk);
  rst_n = 1;
  first_cycle_accesses();

  // Dump before the table is enabled again
  table_repaired[0] = 0;
  write_dump("reset_cut");

  setup_block_keep_log();
  enable_table(0, 8, 128, 2);
  for (int q = 0; q < QUEUES; q++) enable_queue(q);
  poll_on = 1;
  foreach (keys[i]) submit(i % QUEUES, OP_UPSERT, 0, 8, keys[i].key, keys[i].value + 1, 0, id);
  for (int q = 0; q < QUEUES; q++) ring(q);
  wait_idle(30000, ok);
  foreach (keys[i]) if (i % 3 == 0) submit(i % QUEUES, OP_DELETE, 0, 8, keys[i].key, 0, 0, id);
  for (int q = 0; q < QUEUES; q++) ring(q);
  wait_idle(30000, ok);
  end_test("reset");
endtask

// Set the move log base again without clearing the log
task automatic setup_block_keep_log();
  u_reg.write_expect(SCH_REG_MOVE_LOG_BASE_LO, MOVE_LOG_BASE[31:0]);
  u_reg.write_expect(SCH_REG_MOVE_LOG_BASE_HI, {16'h0, MOVE_LOG_BASE[47:32]});
endtask

// One queue's CQ held full while the others run
task automatic test_cq_full();
  sch_case_key keys[$];
  bit [31:0] id;
  bit ok;
  int held_ids;
  start_test("cq_full");
  keys_of("ops", 0, keys);
  enable_table(0);
  enable_queue(0, SQ_LOG2, 2);
  for (int q = 1; q < QUEUES; q++) enable_queue(q);
  hold_cq[0] = 1;
  for (int i = 0; i < 12; i++) submit(0, OP_LOOKUP, 0, 8, keys[QUEUES*(i%6)].key, 0, 0, id);
  ring(0);
  for (int round = 0; round < 20; round++) begin
    for (int q = 1; q < QUEUES; q++) begin
      int pick;
      pick = q + QUEUES * $urandom_range(keys.size() / QUEUES - 1);
      submit(q, 8'($urandom_range(4, 1)), 0, 8, keys[pick].key, {$urandom, $urandom} | 64'h1, 0,
             id);
    end
  end
  for (int q = 1; q < QUEUES; q++) ring(q);

  // Others finish while queue 0 holds at most three entries
  last_progress = cycle;
  while (cycle - last_progress < 20000) begin
    held_ids = 0;
    foreach (pending[i]) if (pending[i].queue != 0) held_ids++;
    if (held_ids == 0) break;
    @(posedge clk);
  end
  if (held_ids != 0)
    dv_error($sformatf("%0d commands of other queues stuck behind queue 0", held_ids));
  begin
    int taken;
    int written;
    written = 0;
    for (int e = 0; e < 4; e++) begin
      bit [47:0] addr;
      line_data_t data;
      addr = cq_base(0) + 48'(16 * e);
      data = u_mem.peek(addr[47:6]);
      if (data[128*addr[5:4]+40] == 1'b1) written++;
    end
    if (written > 3) dv_error($sformatf("queue 0 CQ of 4 entries holds %0d", written));
    $display("  others done, queue 0 holds %0d entries", written);
  end
  hold_cq[0] = 0;
  wait_idle(20000, ok);
  end_test("cq_full");
endtask

// Next state of a 32-bit xorshift generator
function automatic bit [31:0] xorshift32(bit [31:0] state);
  state ^= state << 13;
  state ^= state >> 17;
  state ^= state << 5;
  return state;
endfunction

// Lookup rate on a 90% inline table placed through the backdoor
task automatic test_perf_lookup();
  sch_case_key keys[$];
  sch_expect unused;
  bit [31:0] id;
  bit ok;
  longint start;
  longint cycles;
  int lookups;
  real rate;
  real floor_rate;
  bit [31:0] draw;
  start_test("perf_lookup");
  u_mem.set_latency(120, 120);
  keys_of("perf", 4, keys);
  models[4] = new(4, 0, 8);
  foreach (keys[i]) begin
    place_key(keys[i], keys[i].place_bucket, keys[i].place_slot);
    unused = new();
    models[4].apply(OP_INSERT, 8, keys[i].key, keys[i].value, unused);
  end
  enable_table(4);
  for (int q = 0; q < QUEUES; q++) enable_queue(q, SQ_LOG2, SQ_LOG2, 32'h0);
  lookups = 16 * 240;

  // Draw the keys from the bench's own generator, because the two simulators
  // give different $urandom streams for one seed and would time other lookups
  if (!$value$plusargs("PICK_SEED=%d", draw)) draw = 32'd1;
  for (int i = 0; i < lookups; i++) begin
    int pick;
    draw = xorshift32(draw);
    pick = int'(draw % 32'(keys.size()));
    if (trace_on) $display("trace pick %0d", pick);
    submit(i % QUEUES, OP_LOOKUP, 4, 8, keys[pick].key, 0, 0, id);
  end
  u_mem.reset_stats();
  cq_line_writes = 0;
  start = cycle;
  for (int q = 0; q < QUEUES; q++) ring(q);
  wait_idle(20000, ok);
  cycles = cycle - start;
  if (!ok) begin
    dv_error($sformatf(
             "lookup window incomplete, no rate measured (%0d of %0d done)",
             lookups - pending.size(),
             lookups
             ));
    end_test("perf_lookup");
    return;
  end
  rate = real'(lookups) / real'(cycles);
  if (!$value$plusargs("PERF_FLOOR=%f", floor_rate)) floor_rate = 0.375;
  $display("  %0d lookups in %0d cycles: %.3f per cycle, %.1f M/s at 400 MHz", lookups, cycles,
           rate, rate * 400.0);
  for (int p = 0; p < 2; p++) begin
    longint transfers;
    longint port_cycles;
    int rd_max;
    int wr_max;
    u_mem.get_stats(p, transfers, port_cycles, rd_max, wr_max);
    $display("  port %0d: utilization %.2f, %0d reads in flight at most", p,
             real'(transfers) / real'(port_cycles > 0 ? port_cycles : 1), rd_max);
  end
  $display("  %0d CQ line writes, %.3f per completion", cq_line_writes,
           real'(cq_line_writes) / real'(lookups));
  if (rate < floor_rate)
    dv_error($sformatf("lookup rate %.3f per cycle below %.3f", rate, floor_rate));
  end_test("perf_lookup");
endtask

// Operations at the shortest and longest memory latency
task automatic test_latency();
  bit ok;
  start_test("latency");
  write_records(1);
  enable_table(0);
  enable_table(1);
  for (int q = 0; q < QUEUES; q++) enable_queue(q);
  u_mem.set_latency(60, 60);
  run_ops(0, 16);
  wait_idle(20000, ok);
  u_mem.set_latency(400, 400);
  u_mem.set_reorder(0);
  run_ops(1, 16);
  wait_idle(40000, ok);
  u_mem.set_latency(60, 400);
  u_mem.set_reorder(1);
  run_ops(0, 16);
  run_ops(1, 16);
  wait_idle(40000, ok);
  end_test("latency");
endtask

`include "tb_top_tests_mut.svh"

// Run the test that +TEST names, or every test
task automatic run();
  string test;
  string path;

  rst_n = 0;
  for (int t = 0; t < TABLES; t++) setups[t].valid = 0;
  if (!$value$plusargs("CASES=%s", path)) path = "dv/tests/cases/top_cases.txt";
  load_cases(path);
  if (!$value$plusargs("TEST=%s", test)) test = "all";
  fork
    poll_queues();
  join_none

  if (test == "all" || test == "smoke") test_smoke();
  if (test == "all" || test == "ops") test_ops();
  if (test == "all" || test == "latency") test_latency();
  if (test == "all" || test == "hash_corner") test_hash_corner();
  if (test == "all" || test == "displace") test_displace();
  if (test == "all" || test == "host") test_host(0);
  if (test == "all" || test == "backpressure") test_host(30);
  if (test == "all" || test == "errors") test_errors();
  if (test == "all" || test == "cq_full") test_cq_full();
  if (test == "all" || test == "reset") test_reset();
  if (test == "all" || test == "stash_fill") test_stash_fill();
  if (test == "all" || test == "perf_lookup") test_perf_lookup();
  if (test == "all" || test == "perf_insert") test_perf_insert();
  if (test == "all" || test == "mem_stray") test_mem_stray();
  if (test == "all" || test == "params_il") test_params_il();
  if (test == "all" || test == "host_bad_long") test_host_bad_long();
`ifndef TB_TOP_NO_QUEUE_TESTS
  if (test == "all" || test == "stash") test_stash(2);
  if (test == "all" || test == "stash_pointer") test_stash(3);
  if (test == "all" || test == "stash_burst") test_stash_burst();
  if (test == "all" || test == "stash_chain") test_stash_chain(2);
  if (test == "all" || test == "stash_chain_pointer") test_stash_chain(3);
  if (test == "all" || test == "stash_enable") test_stash_enable();
  if (test == "all" || test == "stash_slverr") test_stash_read_error(2, 0, "stash_slverr");
  if (test == "all" || test == "stash_poison") test_stash_read_error(3, 1, "stash_poison");
  if (test == "all" || test == "coalesce") test_coalesce();
  if (test == "all" || test == "cq_writes") test_cq_writes();
  if (test == "all" || test == "wrap") test_wrap();
  if (test == "all" || test == "events") test_events();
  if (test == "all" || test == "ecc") test_ecc();
  if (test == "all" || test == "fence") test_fence();
  if (test == "all" || test == "queue_share") test_queue_share();
  if (test == "all" || test == "queue_ctrl") test_queue_ctrl();
  if (test == "all" || test == "queue_errors") test_queue_errors();
  if (test == "all" || test == "regs") test_regs();
  if (test == "all" || test == "errlog") test_errlog();
  if (test == "all" || test == "far_tag") test_far_tag();
  if (test == "all" || test == "table_disable") test_table_disable();
`endif
`ifndef TB_TOP_NO_PATH_TESTS
  if (test == "all" || test == "path_kicks") test_path_kicks();
  if (test == "all" || test == "path_graph") test_path_graph();
  if (test == "all" || test == "path_host_free") test_path_host_free();
  if (test == "all" || test == "path_host_victim") test_path_host_victim();
  if (test == "all" || test == "path_delete_moving") test_path_delete_moving();
  if (test == "all" || test == "path_move_errors") test_path_move_errors();
  if (test == "all" || test == "path_move_revert") test_path_move_revert();
  if (test == "all" || test == "path_repair") test_path_repair();
  if (test == "all" || test == "path_repair_cas") test_path_repair_cas();
  if (test == "all" || test == "path_shared") test_path_shared();
  if (test == "all" || test == "path_stash_chain") test_path_stash_chain();
  if (test == "all" || test == "path_lct_full") test_path_lct_full();
  if (test == "all" || test == "path_stress") test_path_stress();
  if (test == "all" || test == "path_crowd") test_path_crowd();
  if (test == "all" || test == "path_upsert_hot") test_path_upsert_hot();
  if (test == "all" || test == "path_poison_store") test_path_poison_store();
  if (test == "all" || test == "path_step_fills") test_path_step_fills();
  if (test == "all" || test == "sq_head_held") test_sq_head_held();
  if (test == "all" || test == "far_bound_chain") test_far_bound_chain();
  if (test == "all" || test == "budget_edge") test_budget_edge();
  if (test == "all" || test == "pair_bound_chain") test_pair_bound_chain();
  if (test == "all" || test == "same_key_queues") test_same_key_queues(0, "same_key_queues");
  if (test == "all" || test == "same_key_queues_pointer")
    test_same_key_queues(1, "same_key_queues_pointer");
  if (test == "all" || test == "read2_moving") test_read2_moving();
  if (test == "all" || test == "far_held") test_far_held();
  if (test == "all" || test == "command_checks") test_command_checks();
  if (test == "all" || test == "mem_errors") test_mem_errors();
  if (test == "all" || test == "move_errors") test_move_errors();
  if (test == "all" || test == "maint") test_maint();
  if (test == "all" || test == "far") test_far();
  if (test == "all" || test == "host_shapes") test_host_shapes();
  if (test == "all" || test == "regions") test_regions();
  if (test == "all" || test == "log_base_busy") test_log_base_busy();
  if (test == "all" || test == "queue_base_busy") test_queue_base_busy();
  if (test == "all" || test == "enable_running") test_enable_running();
  if (test == "all" || test == "log_abandon") test_log_abandon();
  if (test == "all" || test == "log_clear_error") test_log_clear_error();
  if (test == "all" || test == "repair_acks") test_repair_acks();
  if (test == "all" || test == "repair_errors") test_repair_errors();
  if (test == "all" || test == "repair_beside_path") test_repair_beside_path();
  if (test == "all" || test == "search_read_error") test_search_read_error();
  if (test == "all" || test == "line_lost") test_line_lost();
  if (test == "all" || test == "pointer_stash_lines") test_pointer_stash_lines();
  if (test == "all" || test == "queue_idle_window") test_queue_idle_window();
  if (test == "all" || test == "claim_queue") test_claim_queue();
  if (test == "all" || test == "claim_log") test_claim_log();
  if (test == "all" || test == "claim_stream") test_claim_stream();
  if (test == "all" || test == "step_fail_reset") test_step_fail_reset();
  if (test == "all" || test == "log_clear_held") test_log_clear_held();
  if (test == "all" || test == "reset_open") test_reset_open();
  if (test == "all" || test == "w_first") test_w_first();
  if (test == "all" || test == "far_space") test_far_space();
  if (test == "all" || test == "inline_conflict") test_inline_conflict();
  if (test == "all" || test == "mover_full") test_mover_full();
  if (test == "all" || test == "far_status") test_far_status();
  if (test == "all" || test == "move_clear_lost") test_move_clear_lost();
  if (test == "all" || test == "move_clear_lost_kept") test_move_clear_lost_kept();
  if (test == "all" || test == "search_landing") test_search_landing();
  if (test == "all" || test == "claim_busy_merge") test_claim_busy_merge();
  if (test == "all" || test == "claim_held_responses") test_claim_held_responses();
  if (test == "all" || test == "claim_later_held") test_claim_later_held();
  if (test == "all" || test == "move_poison_lost") test_move_poison_lost();
  if (test == "all" || test == "mixed") test_mixed();
  if (test == "all" || test == "far_claim") test_far_claim();
  if (test == "all" || test == "log_full") test_log_full();
  if (test == "all" || test == "mover_parked") test_mover_parked();
`endif

  dv_summary(tests_passed, tests_failed);
  $finish;
endtask
