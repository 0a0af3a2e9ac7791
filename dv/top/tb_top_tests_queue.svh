// Stash, completion and queue tests

`include "tb_top_tests_regs.svh"
`include "tb_top_tests_stash_err.svh"

bit queue_cases_loaded = 0;
localparam int RESIZE_QUEUE = 9;
localparam int ERR_QUEUE = 11;

task automatic start_queue_test(string name);
  start_test(name);
  if (!queue_cases_loaded) begin
    string path;
    if (!$value$plusargs("QUEUE_CASES=%s", path)) path = "dv/tests/cases/queue_cases.txt";
    load_cases(path);
    queue_cases_loaded = 1;
  end
  for (int t = 0; t < TABLES; t++) stash_models[t] = null;
  completion_log.delete();
  mem_writes.delete();
  write_watch = 0;
  far_seen.delete();
  far_watch = 0;
endtask

task automatic end_queue_test(string name);
  write_watch = 0;
  far_watch = 0;
  end_test(name);
  for (int t = 0; t < TABLES; t++) stash_models[t] = null;
endtask

// Fill every slot of a table through the backdoor, so new keys can only go to the stash
task automatic fill_full_table(int number);
  sch_case_key keys[$];
  sch_expect unused;
  keys_of("full", number, keys);
  if (setups[number].mode == 1) write_records(number);
  models[number] = new(number, setups[number].mode, 1);
  stash_models[number] = new(number, setups[number].mode);
  foreach (keys[i]) begin
    place_key(keys[i], keys[i].place_bucket, keys[i].place_slot);
    unused = new();
    models[number].apply(OP_INSERT, keys[i].length, keys[i].key, keys[i].value, unused);
  end
  $display("  table %0d filled with %0d keys", number, keys.size());
endtask

// An absent key on a full table can only be stashed
task automatic submit_stash(int queue, sch_case_key key, bit [63:0] value, output bit [31:0] id);
  submit(queue, OP_INSERT, key.table_number, key.length, key.key, value, 0, id);
  if (pending[id].allowed[ST_INSERTED]) pending[id].allowed = st(ST_INSERTED_STASH);
endtask

// Name of the key in one stash entry, read from card memory, or "" when empty
function automatic string stash_entry_name(int number, int entry);
  int line;
  int slot;
  line_data_t data;
  stash_models[number].place(entry, line, slot);
  data = u_mem.peek(line_of(setups[number].stash) + 42'(line));
  if (setups[number].mode == 0) begin
    if (data[128*slot+:64] == 0) return "";
    return sch_table_model::name(8, key_t'(data[128*slot+:64]));
  end else begin
    bit [63:0] word;
    line_data_t record;
    word = data[64*slot+:64];
    if (word[47:0] == 0) return "";
    record = u_mem.peek(word[47:6]);
    return sch_table_model::name(int'(word[5:0]) + 1, key_t'(record));
  end
endfunction

// Find where each of the given keys was stashed; each must be there exactly once
task automatic learn_stash(int number, sch_case_key keys[$]);
  foreach (keys[i]) begin
    string name;
    int found;
    name  = sch_table_model::name(keys[i].length, keys[i].key);
    found = 0;
    for (int e = 0; e < 32; e++) begin
      if (stash_entry_name(number, e) == name) begin
        found++;
        stash_models[number].put(e, keys[i].length, keys[i].key);
      end
    end
    if (found != 1) dv_error($sformatf("key %s in %0d stash entries", name, found));
  end
endtask

task automatic check_stash_entry(int number, int entry, sch_case_key key);
  string name;
  name = sch_table_model::name(key.length, key.key);
  if (stash_entry_name(number, entry) != name)
    dv_error($sformatf("key %s not in stash entry %0d, which holds '%s'", name, entry,
                       stash_entry_name(number, entry)));
  else stash_models[number].put(entry, key.length, key.key);
endtask

function automatic bit [15:0] resize_reg(int number);
  return number < 32 ? SCH_REG_RESIZE_REQ_LO : SCH_REG_RESIZE_REQ_HI;
endfunction

task automatic check_resize(int number, bit expected);
  bit [31:0] data;
  bit [1:0] resp;
  u_reg.read(resize_reg(number), data, resp);
  if (resp != 0 || data[number%32] != expected)
    dv_error($sformatf("table %0d resize request %0d, expected %0d", number, data[number%32],
                       expected));
  u_reg.read_expect(SCH_REG_STATUS, 32'(expected) << SCH_REG_STATUS_RESIZE_PENDING,
                    32'h1 << SCH_REG_STATUS_RESIZE_PENDING);
endtask

// Wait a few cycles for an interrupt level
task automatic expect_irq(int queue, bit level, int cycles, string what);
  int waited;
  waited = 0;
  while (irq[queue] !== level && waited < cycles) begin
    @(posedge clk);
    waited++;
  end
  if (irq[queue] !== level)
    dv_error($sformatf("%s: irq[%0d] is %b after %0d cycles", what, queue, irq[queue], cycles));

  // Let the edge recorder see the change before its time is read
  @(posedge clk);
endtask

// A few inserts and lookups on table 0, so that the dump check has keys to place
task automatic table_traffic(int queue);
  sch_case_key keys[$];
  bit [31:0] id;
  bit ok;
  keys_of("ops", 0, keys);
  enable_table(0);
  if (!queue_on[queue]) enable_queue(queue);
  for (int i = 0; i < 8; i++) submit(queue, OP_INSERT, 0, 8, keys[i].key, keys[i].value, 0, id);
  for (int i = 0; i < 8; i++) submit(queue, OP_LOOKUP, 0, 8, keys[i].key, 0, 0, id);
  ring(queue);
  wait_idle(10000, ok);
endtask

task automatic expect_irq_held(int queue, bit level, int cycles, string what);
  for (int c = 0; c < cycles; c++) begin
    @(posedge clk);
    if (irq[queue] !== level) begin
      dv_error($sformatf("%s: irq[%0d] changed to %b", what, queue, irq[queue]));
      return;
    end
  end
endtask

// Print what the registers say about a queue and a table, after a hang
task automatic show_state(int queue, int number);
  bit [31:0] data[4];
  bit [1:0] resp;
  u_reg.read(qreg(queue, SCH_REG_Q_STATUS), data[0], resp);
  u_reg.read(qreg(queue, SCH_REG_Q_SQ_HEAD), data[1], resp);
  u_reg.read(qreg(queue, SCH_REG_Q_CQ_TAIL), data[2], resp);
  u_reg.read(tctl(number, SCH_REG_TCTL_STATUS), data[3], resp);
  $display("  queue %0d: Q_STATUS %08h SQ_HEAD %0d CQ_TAIL %0d, table %0d: TABLE_STATUS %08h",
           queue, data[0], data[1], data[2], number, data[3]);
endtask

// Insert, look up, update and delete stashed keys, then fill the stash
task automatic test_stash(int number);
  sch_case_key extra[$];
  sch_case_key batch[$];
  bit [31:0] id;
  bit [63:0] value;
  bit ok;
  string name;
  name = number == 2 ? "stash" : "stash_pointer";
  start_queue_test(name);
  fill_full_table(number);
  keys_of("stash", number, extra);
  u_reg.write_expect(SCH_REG_EVENT_ROUTE, (32'h1 << SCH_REG_EVENT_RESIZE_EN) |
                                         (32'(RESIZE_QUEUE) << SCH_REG_EVENT_RESIZE_QUEUE_LSB));
  enable_table(number, 1, 16, 0);
  enable_queue(0);
  check_resize(number, 0);
  expect_irq(RESIZE_QUEUE, 0, 1, "no resize request yet");

  // Stash 32 keys in batches of eight
  $display("  32 inserts into a full table");
  for (int i = 0; i < 32; i++) begin
    submit_stash(0, extra[i], extra[i].value, id);
    batch.push_back(extra[i]);
    if (i % 8 == 7) begin
      ring(0);
      wait_idle(20000, ok);
      if (!ok) show_state(0, number);
    end
  end
  learn_stash(number, batch);
  if (stash_models[number].used() != 32)
    dv_error($sformatf("%0d stash entries used, expected 32", stash_models[number].used()));
  check_resize(number, 1);
  expect_irq(RESIZE_QUEUE, 1, 16, "resize request routed");
  u_reg.read_expect(stat(number, SCH_REG_STAT_STASH_INSERTS), 32);
  u_reg.read_expect(stat(number, SCH_REG_STAT_INSERTS), 32);

  // Find, update and delete stashed keys
  $display("  lookups, upserts and deletes of stashed keys");
  for (int i = 0; i < 32; i++)
    submit(0, OP_LOOKUP, number, extra[i].length, extra[i].key, 0, 0, id);
  for (int i = 0; i < 8; i++) begin
    new_value(extra[i], 1, value);
    submit(0, OP_UPSERT, number, extra[i].length, extra[i].key, value, 0, id);
    submit(0, OP_LOOKUP, number, extra[i].length, extra[i].key, 0, 0, id);
  end
  foreach (extra[i]) begin
    if (i == 3 || i == 17 || i == 30) begin
      submit(0, OP_DELETE, number, extra[i].length, extra[i].key, 0, 0, id);
      submit(0, OP_LOOKUP, number, extra[i].length, extra[i].key, 0, 0, id);
      stash_models[number].remove(sch_table_model::name(extra[i].length, extra[i].key));
    end
  end
  ring(0);
  wait_idle(20000, ok);
  for (int e = 0; e < 32; e++) begin
    if (stash_models[number].holder[e] == "" && stash_entry_name(number, e) != "")
      dv_error($sformatf("deleted stash entry %0d still holds %s", e, stash_entry_name(number, e)));
  end

  // Refill the lowest free entries one at a time
  $display("  refill of the freed entries");
  for (int i = 32; i < 35; i++) begin
    int entry;
    entry = stash_models[number].lowest_free();
    if (i < 34) begin
      submit_stash(0, extra[i], extra[i].value, id);
    end else begin

      // Make the last refill an upsert, which must raise the resize request itself
      u_reg.write_expect(resize_reg(number), 32'h1 << (number % 32));
      check_resize(number, 0);
      submit(0, OP_UPSERT, number, extra[i].length, extra[i].key, extra[i].value, 0, id);
      pending[id].allowed = st(ST_INSERTED_STASH);
    end
    ring(0);
    wait_idle(10000, ok);
    check_stash_entry(number, entry, extra[i]);
  end
  check_resize(number, 1);

  // Fail inserts and upserts on a full stash
  $display("  inserts with the stash full");
  u_reg.write_expect(resize_reg(number), 32'h1 << (number % 32));
  check_resize(number, 0);
  expect_irq(RESIZE_QUEUE, 0, 16, "resize request cleared");
  start_write_watch();
  submit_forced(0, OP_INSERT, extra[35], extra[35].value, st(ST_TABLE_FULL), id);
  new_value(extra[36], 1, value);
  submit_forced(0, OP_UPSERT, extra[36], value, st(ST_TABLE_FULL), id);
  value = setups[number].mode ? extra[0].value : extra[35].value;
  submit(0, OP_INSERT, number, extra[0].length, extra[0].key, value, 0, id);
  ring(0);
  wait_idle(10000, ok);
  write_watch = 0;
  begin
    int table_writes;
    bit [41:0] base;
    bit [41:0] stash;
    base = line_of(setups[number].base);
    stash = line_of(setups[number].stash);
    table_writes = writes_to(base, base + (42'd1 << setups[number].log2) - 1) +
        writes_to(stash, stash + 7);
    if (table_writes != 0)
      dv_error($sformatf("%0d table line writes while the stash was full", table_writes));
  end
  submit(0, OP_LOOKUP, number, extra[35].length, extra[35].key, 0, 0, id);
  submit(0, OP_LOOKUP, number, extra[36].length, extra[36].key, 0, 0, id);
  ring(0);
  wait_idle(10000, ok);
  check_resize(number, 1);
  expect_irq(RESIZE_QUEUE, 1, 16, "resize request after TABLE_FULL");

  // Raise the resize request from a failed upsert alone
  u_reg.write_expect(resize_reg(number), 32'h1 << (number % 32));
  check_resize(number, 0);
  new_value(extra[37], 1, value);
  submit_forced(0, OP_UPSERT, extra[37], value, st(ST_TABLE_FULL), id);
  ring(0);
  wait_idle(10000, ok);
  check_resize(number, 1);
  u_reg.read_expect(stat(number, SCH_REG_STAT_STASH_INSERTS), 35);
  u_reg.read_expect(stat(number, SCH_REG_STAT_UPSERTS), 11);
  end_queue_test(name);
endtask

// Many inserts into a full table at once
task automatic test_stash_burst();
  sch_case_key extra[$];
  bit [31:0] id;
  bit ok;
  start_queue_test("stash_burst");
  fill_full_table(2);
  keys_of("stash", 2, extra);
  enable_table(2, 1, 16, 0);
  for (int q = 0; q < 4; q++) enable_queue(q);
  for (int i = 0; i < 32; i++) submit_stash(i % 4, extra[i], extra[i].value, id);
  for (int q = 0; q < 4; q++) ring(q);
  wait_idle(20000, ok);
  if (!ok) show_state(0, 2);
  extra = extra[0:31];
  learn_stash(2, extra);
  foreach (extra[i]) submit(i % 4, OP_LOOKUP, 2, 8, extra[i].key, 0, 0, id);
  for (int q = 0; q < 4; q++) ring(q);
  wait_idle(20000, ok);
  end_queue_test("stash_burst");
endtask

// Same-key commands queued behind an insert that goes to the stash
task automatic test_stash_chain(int number);
  sch_case_key extra[$];
  sch_case_key kept[$];
  bit [31:0] id;
  bit [31:0] first_id;
  bit [63:0] value;
  bit [63:0] other;
  bit ok;
  string name;
  name = number == 2 ? "stash_chain" : "stash_chain_pointer";
  start_queue_test(name);
  fill_full_table(number);
  keys_of("stash", number, extra);
  enable_table(number, 1, 16, 0);
  for (int q = 0; q < 4; q++) enable_queue(q);
  first_id = next_id;
  for (int q = 0; q < 4; q++) begin
    sch_case_key key;
    key = extra[q];

    // An insert of a present key must carry a valid record pointer on a pointer table
    other = setups[number].mode ? key.value : key.value ^ 64'h5;
    submit_stash(q, key, key.value, id);
    submit(q, OP_LOOKUP, number, key.length, key.key, 0, 0, id);
    submit(q, OP_INSERT, number, key.length, key.key, other, 0, id);
    new_value(key, 1, value);
    submit(q, OP_UPSERT, number, key.length, key.key, value, 0, id);
    submit(q, OP_LOOKUP, number, key.length, key.key, 0, 0, id);
    submit(q, OP_DELETE, number, key.length, key.key, 0, 0, id);
    submit(q, OP_LOOKUP, number, key.length, key.key, 0, 0, id);
    submit(q, OP_DELETE, number, key.length, key.key, 0, 0, id);
    new_value(key, 1, value);
    submit_stash(q, key, value, id);
    other = setups[number].mode ? value : value ^ 64'h5;
    submit(q, OP_INSERT, number, key.length, key.key, other, 0, id);
    if (q % 2 == 0) submit(q, OP_DELETE, number, key.length, key.key, 0, 0, id);
    else kept.push_back(key);
  end
  $display("  %0d chained commands on 4 keys", next_id - first_id);
  for (int q = 0; q < 4; q++) ring(q);
  wait_idle(20000, ok);
  learn_stash(number, kept);
  if (stash_models[number].used() != kept.size())
    dv_error($sformatf("%0d stash entries used, expected %0d", stash_models[number].used(),
                       kept.size()));
  u_reg.read_expect(stat(number, SCH_REG_STAT_STASH_INSERTS), 8);
  end_queue_test(name);
endtask

// Enabling a table again writes nothing but the move-log repair
task automatic test_stash_enable();
  sch_case_key extra[$];
  sch_case_key kept[$];
  bit [31:0] id;
  bit [31:0] status;
  bit [1:0] resp;
  bit ok;
  int entry;
  int other_writes;
  start_queue_test("stash_enable");
  fill_full_table(2);
  keys_of("stash", 2, extra);
  enable_table(2, 1, 16, 0);
  enable_queue(0);
  for (int i = 0; i < 6; i++) submit_stash(0, extra[i], extra[i].value, id);
  ring(0);
  wait_idle(10000, ok);
  submit(0, OP_DELETE, 2, 8, extra[1].key, 0, 0, id);
  submit(0, OP_DELETE, 2, 8, extra[4].key, 0, 0, id);
  ring(0);
  wait_idle(10000, ok);
  foreach (extra[i]) if (i < 6 && i != 1 && i != 4) kept.push_back(extra[i]);
  learn_stash(2, kept);

  // Disable, drain and watch the enable
  u_reg.write_expect(tctl(2, SCH_REG_TCTL_CTRL), 32'h0);
  do begin
    repeat (8) @(posedge clk);
    u_reg.read(tctl(2, SCH_REG_TCTL_STATUS), status, resp);
  end while (status[SCH_REG_TSTATUS_INFLIGHT_LSB+:SCH_REG_TSTATUS_INFLIGHT_W] != 0);
  $display("  enable with 4 stashed keys and 28 empty entries");
  start_write_watch();
  enable_table(2, 1, 16, 0);
  write_watch = 0;
  other_writes = 0;
  foreach (mem_writes[i]) begin
    if (mem_writes[i].line >= line_of(MOVE_LOG_BASE) && mem_writes[i].line < line_of(MOVE_LOG_BASE) + SCH_REG_MOVE_LOG_LINES)
      continue;
    if (other_writes < 8)
      $display("  write to line %0h strobes %0h during enable", mem_writes[i].line,
               mem_writes[i].strb);
    other_writes++;
  end
  if (other_writes != 0)
    dv_error($sformatf("%0d card memory writes during the enable, none expected", other_writes));

  // Look up through the rebuilt directory
  foreach (extra[i]) if (i < 6) submit(0, OP_LOOKUP, 2, 8, extra[i].key, 0, 0, id);
  ring(0);
  wait_idle(10000, ok);
  entry = stash_models[2].lowest_free();
  submit_stash(0, extra[6], extra[6].value, id);
  ring(0);
  wait_idle(10000, ok);
  check_stash_entry(2, entry, extra[6]);
  end_queue_test("stash_enable");
endtask

// Number of CQ entries of the current phase waiting at a queue's head
function automatic int entries_ready(int queue);
  int index;
  bit phase;
  int count;
  index = cq_head[queue];
  phase = cq_phase[queue];
  count = 0;
  while (count < (1 << cq_log2[queue]) - 1) begin
    bit [47:0] addr;
    line_data_t data;
    addr = cq_base(queue) + 48'(16 * index);
    data = u_mem.peek(addr[47:6]);
    if (data[128*addr[5:4]+40] != phase) break;
    count++;
    index++;
    if (index == (1 << cq_log2[queue])) begin
      index = 0;
      phase = !phase;
    end
  end
  return count;
endfunction

task automatic wait_entries(int queue, int count, int timeout, output longint seen);
  int waited;
  waited = 0;
  while (entries_ready(queue) < count && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  seen = cycle;
  if (entries_ready(queue) < count)
    dv_error($sformatf("queue %0d: %0d CQ entries after %0d cycles, expected %0d", queue,
                       entries_ready(queue), timeout, count));
endtask

// Take entries from a queue's CQ without ringing the doorbell
task automatic take_entries(int queue, int count);
  for (int i = 0; i < count; i++) begin
    bit [47:0] addr;
    line_data_t data;
    bit [127:0] entry;
    addr  = cq_base(queue) + 48'(16 * cq_head[queue]);
    data  = u_mem.peek(addr[47:6]);
    entry = data[128*addr[5:4]+:128];
    if (entry[40] != cq_phase[queue]) begin
      dv_error($sformatf("queue %0d: CQ entry %0d not written", queue, cq_head[queue]));
      return;
    end
    check_entry(queue, entry);
    outstanding[queue]--;
    completed[queue]++;
    cq_head[queue]++;
    if (cq_head[queue] == (1 << cq_log2[queue])) begin
      cq_head[queue]  = 0;
      cq_phase[queue] = !cq_phase[queue];
    end
  end
endtask

task automatic ring_cq_head(int queue, output longint start, output longint answered);
  start = cycle;
  u_reg.write_expect(qreg(queue, SCH_REG_Q_CQ_HEAD), 32'(cq_head[queue]));
  answered = cycle;
endtask

// Interrupt coalescing by count and by timer, and the CQ head doorbell
task automatic test_coalesce();
  sch_case_key keys[$];
  bit [31:0] id;
  bit ok;
  longint seen;
  longint start;
  longint answered;
  localparam int TIMER = 300;
  start_queue_test("coalesce");
  keys_of("ops", 0, keys);
  enable_table(0);
  enable_queue(0);
  for (int i = 0; i < 16; i++) submit(0, OP_INSERT, 0, 8, keys[i].key, keys[i].value, 0, id);
  ring(0);
  wait_idle(10000, ok);

  // Count four entries
  $display("  COAL_COUNT 4");
  enable_queue(3, SQ_LOG2, 4, 32'h0000_0004);
  hold_cq[3] = 1;
  for (int i = 0; i < 3; i++) submit(3, OP_LOOKUP, 0, 8, keys[i].key, 0, 0, id);
  ring(3);
  wait_entries(3, 3, 5000, seen);
  expect_irq_held(3, 0, 600, "three entries under a count of four");
  submit(3, OP_LOOKUP, 0, 8, keys[3].key, 0, 0, id);
  ring(3);
  wait_entries(3, 4, 5000, seen);
  expect_irq(3, 1, 64, "fourth entry");

  // Release two of four entries
  take_entries(3, 2);
  ring_cq_head(3, start, answered);
  repeat (4) @(posedge clk);
  if (irq[3] !== 0 || irq_fall_at[3] < start)
    dv_error("irq[3] not lowered within 4 cycles of the CQ head doorbell");
  expect_irq_held(3, 0, 600, "two entries left under a count of four");

  // Leave four entries after a doorbell
  for (int i = 4; i < 7; i++) submit(3, OP_LOOKUP, 0, 8, keys[i].key, 0, 0, id);
  ring(3);
  wait_entries(3, 5, 5000, seen);
  expect_irq(3, 1, 64, "five entries");
  take_entries(3, 1);
  ring_cq_head(3, start, answered);
  repeat (4) @(posedge clk);
  if (irq_fall_at[3] < start || irq_fall_at[3] > answered + 4)
    dv_error("irq[3] not lowered by a doorbell that left four entries");
  expect_irq(3, 1, 64, "four entries left after the doorbell");
  take_entries(3, 4);
  ring_cq_head(3, start, answered);
  repeat (4) @(posedge clk);
  expect_irq_held(3, 0, 600, "every entry released");

  // Time the first entry and the last doorbell
  $display("  COAL_TIMER %0d", TIMER);
  enable_queue(4, SQ_LOG2, 4, 32'(TIMER) << SCH_REG_QCOAL_TIMER_LSB);
  hold_cq[4] = 1;
  submit(4, OP_LOOKUP, 0, 8, keys[8].key, 0, 0, id);
  ring(4);
  wait_entries(4, 1, 5000, seen);
  expect_irq(4, 1, TIMER + 64, "timer");
  $display("  entry seen at %0d, irq at %0d", seen, irq_rise_at[4]);
  if (irq_rise_at[4] < seen + TIMER - 2 || irq_rise_at[4] > seen + TIMER + 64)
    dv_error($sformatf("timer interrupt %0d cycles after the entry, expected %0d",
                       irq_rise_at[4] - seen, TIMER));
  for (int i = 9; i < 11; i++) submit(4, OP_LOOKUP, 0, 8, keys[i].key, 0, 0, id);
  ring(4);
  wait_entries(4, 3, 5000, seen);
  take_entries(4, 1);
  ring_cq_head(4, start, answered);
  repeat (4) @(posedge clk);
  if (irq_fall_at[4] < start || irq_fall_at[4] > answered + 4)
    dv_error("irq[4] not lowered within 4 cycles of the CQ head doorbell");
  expect_irq(4, 1, TIMER + 64, "timer after a doorbell");
  if (irq_rise_at[4] < start + TIMER - 4 || irq_rise_at[4] > answered + TIMER + 64)
    dv_error($sformatf("timer interrupt %0d cycles after the doorbell, expected %0d",
                       irq_rise_at[4] - start, TIMER));
  take_entries(4, 2);
  ring_cq_head(4, start, answered);
  repeat (4) @(posedge clk);
  expect_irq_held(4, 0, 600, "every entry released");

  // Turn coalescing off
  $display("  no coalescing");
  enable_queue(5, SQ_LOG2, CQ_LOG2, 32'h0);
  for (int i = 0; i < 12; i++) submit(5, OP_LOOKUP, 0, 8, keys[i].key, 0, 0, id);
  ring(5);
  wait_idle(10000, ok);
  repeat (600) @(posedge clk);
  if (irq_rises[5] != 0) dv_error($sformatf("irq[5] rose %0d times with coalescing off",
                                            irq_rises[5]));
  hold_cq[3] = 0;
  hold_cq[4] = 0;
  end_queue_test("coalesce");
endtask

// Two absent keys of table 0, one with both buckets on each memory port
task automatic port_keys(output sch_case_key on_port0, output sch_case_key on_port1);
  sch_case_key keys[$];
  bit [41:0] base;
  keys_of("reset", 0, keys);
  base = line_of(setups[0].base);
  on_port0 = null;
  on_port1 = null;
  foreach (keys[i]) begin
    int first;
    int second;
    first  = u_mem.port_of(base + 42'(keys[i].primary));
    second = u_mem.port_of(base + 42'(keys[i].alternate));
    if (first == 0 && second == 0 && on_port0 == null) on_port0 = keys[i];
    if (first == 1 && second == 1 && on_port1 == null) on_port1 = keys[i];
  end
endtask

// CQ writes of one queue's line since the watch began, in order
function automatic void cq_writes_of(int queue, int line, ref mem_write_t found[$]);
  found.delete();
  foreach (mem_writes[i])
    if (mem_writes[i].line == line_of(cq_base(queue)) + 42'(line)) found.push_back(mem_writes[i]);
endfunction

function automatic bit [63:0] entry_strobes(int first, int count);
  bit [63:0] strb;
  strb = '0;
  for (int e = first; e < first + count; e++) strb[16*(e%4)+:16] = 16'hFFFF;
  return strb;
endfunction

// CQ lines are written at their fourth entry, when the queue has nothing left to complete,
// or 256 cycles after their first unwritten entry
task automatic test_cq_writes();
  sch_case_key fast;
  sch_case_key slow;
  sch_case_key keys[$];
  mem_write_t found[$];
  bit [31:0] id;
  bit ok;
  start_queue_test("cq_writes");
  keys_of("ops", 0, keys);
  port_keys(fast, slow);
  if (fast == null || slow == null) begin
    dv_error("no key with both buckets on one port");
    end_queue_test("cq_writes");
    return;
  end
  enable_table(0);
  enable_queue(7, SQ_LOG2, CQ_LOG2, 32'h0);
  start_write_watch();

  // Write a fast entry before a slow one of its fetch
  $display("  fast and slow lookup, port 1 at 1,200 cycles");
  u_mem.set_latency(60, 60, 0);
  u_mem.set_latency(1200, 1200, 1);
  submit(7, OP_LOOKUP, 0, 8, fast.key, 0, 0, id);
  submit(7, OP_LOOKUP, 0, 8, slow.key, 0, 0, id);
  ring(7);
  wait_idle(20000, ok);
  cq_writes_of(7, 0, found);
  if (found.size() != 2 || found[0].strb != entry_strobes(0, 1) ||
      found[1].strb != entry_strobes(1, 1))
    dv_error($sformatf("CQ line 0: %0d writes, first strobes %0h, expected two of one entry each",
                       found.size(), found.size() > 0 ? found[0].strb : 64'h0));
  else if (found[1].cycle - found[0].cycle < 600)
    dv_error($sformatf("fast entry written only %0d cycles before the slow one",
                       found[1].cycle - found[0].cycle));
  else
    $display("  fast entry written %0d cycles before the slow one",
             found[1].cycle - found[0].cycle);
  u_mem.set_latency(120, 120);

  // Write single entries with their own strobes
  $display("  single lookups");
  for (int e = 2; e < 4; e++) begin
    submit(7, OP_LOOKUP, 0, 8, keys[e].key, 0, 0, id);
    ring(7);
    wait_idle(10000, ok);
  end
  cq_writes_of(7, 0, found);
  if (found.size() != 4 || found[2].strb != entry_strobes(2, 1) ||
      found[3].strb != entry_strobes(3, 1))
    dv_error($sformatf("CQ line 0: %0d writes after two single lookups, expected 4",
                       found.size()));

  // Fill a line from one fetch
  $display("  four lookups in one fetch");
  for (int e = 4; e < 8; e++) submit(7, OP_LOOKUP, 0, 8, keys[e].key, 0, 0, id);
  ring(7);
  wait_idle(10000, ok);
  cq_writes_of(7, 1, found);
  if (found.size() != 1 || found[0].strb != '1)
    dv_error($sformatf("CQ line 1: %0d writes, first strobes %0h, expected one full write",
                       found.size(), found.size() > 0 ? found[0].strb : 64'h0));
  u_mem.set_latency(60, 400);
  end_queue_test("cq_writes");
endtask

// Phase bit across CQ wraps and SQ wraps on rings of four
task automatic test_wrap();
  sch_case_key keys[$];
  bit [31:0] id;
  bit ok;
  localparam int COMMANDS = 30;
  start_queue_test("wrap");
  keys_of("ops", 0, keys);
  enable_table(0);
  enable_queue(6, 2, 2, 32'h0000_0001);
  for (int i = 0; i < COMMANDS; i++) begin
    submit(6, i % 3 == 0 ? OP_INSERT : OP_LOOKUP, 0, 8, keys[6+QUEUES*(i%6)].key,
           keys[6+QUEUES*(i%6)].value, 0, id);
    ring(6);
  end
  wait_idle(20000, ok);
  $display("  %0d commands through an SQ and a CQ of four, %0d interrupts", completed[6],
           irq_rises[6]);
  if (completed[6] != COMMANDS)
    dv_error($sformatf("%0d of %0d commands completed", completed[6], COMMANDS));
  u_reg.read_expect(qreg(6, SCH_REG_Q_SQ_HEAD), COMMANDS % 4, 32'hFFFF);
  u_reg.read_expect(qreg(6, SCH_REG_Q_CQ_TAIL), COMMANDS % 4, 32'hFFFF);
  u_reg.read_expect(qreg(6, SCH_REG_Q_STATUS), 32'((COMMANDS / 4) % 2 == 0) <<
                    SCH_REG_QSTATUS_PHASE, 32'h1 << SCH_REG_QSTATUS_PHASE);
  if (irq_rises[6] == 0) dv_error("no interrupt with a count of one");
  end_queue_test("wrap");
endtask

// Error-log events routed to a queue interrupt
task automatic test_events();
  bit [63:0] records[$];
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;
  start_queue_test("events");
  enable_queue(ERR_QUEUE, SQ_LOG2, CQ_LOG2, 32'h0000_0001);
  u_reg.write_expect(SCH_REG_EVENT_ROUTE, (32'h1 << SCH_REG_EVENT_ERR_EN) | 32'(ERR_QUEUE));
  expect_irq_held(ERR_QUEUE, 0, 50, "empty error log");

  // Raise the routed interrupt with a bad host shape
  u_host.load(SCRATCH, 8'd1, data, resp, poison, 8'd1);
  expect_irq(ERR_QUEUE, 1, 200, "error record routed");
  for (int q = 0; q < QUEUES; q++)
    if (q != ERR_QUEUE && irq[q]) dv_error($sformatf("irq[%0d] raised by an error record", q));

  // Keep it through a doorbell, clear it by a pop
  u_reg.write_expect(qreg(ERR_QUEUE, SCH_REG_Q_CQ_HEAD), 32'h0);
  expect_irq_held(ERR_QUEUE, 1, 100, "doorbell with a record pending");
  u_reg.write_expect(SCH_REG_ERRLOG_POP, 32'h0);
  expect_irq(ERR_QUEUE, 0, 16, "error log emptied");

  // Mask the event with ERR_EN
  u_reg.write_expect(SCH_REG_EVENT_ROUTE, 32'(ERR_QUEUE));
  u_host.load(SCRATCH + 48'h40, 8'd1, data, resp, poison, 8'd0, 3'd2);
  expect_irq_held(ERR_QUEUE, 0, 200, "record with ERR_EN clear");
  u_reg.write_expect(SCH_REG_EVENT_ROUTE, (32'h1 << SCH_REG_EVENT_ERR_EN) | 32'(ERR_QUEUE));
  expect_irq(ERR_QUEUE, 1, 16, "ERR_EN set with a record pending");
  read_errlog(records);
  expect_irq(ERR_QUEUE, 0, 16, "error log emptied");
  table_traffic(ERR_QUEUE);
  end_queue_test("events");
endtask

// Uncorrectable and correctable ECC in a bucket line, and SLVERR on a bucket write
task automatic test_ecc();
  sch_case_key keys[$];
  bit [63:0] records[$];
  bit [31:0] id;
  bit [31:0] status;
  bit [1:0] resp;
  bit [41:0] primary;
  bit [41:0] alternate;
  bit [41:0] second_primary;
  bit [41:0] second_alternate;
  sch_case_key second;
  bit ok;
  start_queue_test("ecc");
  keys_of("ops", 0, keys);
  enable_table(0);
  enable_queue(0);
  for (int i = 0; i < 8; i++) submit(0, OP_INSERT, 0, 8, keys[i].key, keys[i].value, 0, id);
  ring(0);
  wait_idle(10000, ok);
  invalidate_table(0);
  read_errlog(records);
  primary = line_of(setups[0].base) + 42'(keys[0].primary);
  alternate = line_of(setups[0].base) + 42'(keys[0].alternate);

  // Poison a lookup with a double-bit error
  $display("  double-bit error");
  u_reg.write_expect(SCH_REG_ECC_INJECT, 32'h1 << SCH_REG_ECC_INJECT_DOUBLE);
  submit_forced(0, OP_LOOKUP, keys[0], 0, st(ST_POISONED), id);
  ring(0);
  wait_idle(10000, ok);
  submit_forced(0, OP_LOOKUP, keys[0], 0, st(ST_POISONED), id);
  ring(0);
  wait_idle(10000, ok);
  u_reg.read_expect(SCH_REG_ECC_UNCORR_COUNT, 32'd1);
  read_errlog(records);
  if (!has_record(records, 4'd2, 8'h05, {primary, 6'h0}) &&
      !has_record(records, 4'd2, 8'h05, {alternate, 6'h0}))
    dv_error("no ECC_UNCORR record for the key's buckets");
  u_reg.write_expect(SCH_REG_ECC_UNCORR_COUNT, 32'h0);
  u_reg.read_expect(SCH_REG_ECC_UNCORR_COUNT, 32'd0);

  // Drop the poisoned line and read the key again
  invalidate_table(0);
  submit(0, OP_LOOKUP, 0, 8, keys[0].key, 0, 0, id);
  ring(0);
  wait_idle(10000, ok);

  // Correct a single-bit error
  $display("  single-bit error");
  second = null;
  for (int i = 1; i < 8 && second == null; i++) begin
    second_primary = line_of(setups[0].base) + 42'(keys[i].primary);
    second_alternate = line_of(setups[0].base) + 42'(keys[i].alternate);
    if (second_primary != primary && second_primary != alternate &&
        second_alternate != primary && second_alternate != alternate)
      second = keys[i];
  end
  u_reg.write_expect(SCH_REG_ECC_INJECT, 32'h1 << SCH_REG_ECC_INJECT_SINGLE);
  submit(0, OP_LOOKUP, 0, 8, second.key, 0, 0, id);
  ring(0);
  wait_idle(10000, ok);
  u_reg.read_expect(SCH_REG_ECC_CORR_COUNT, 32'd1);
  u_reg.read_expect(SCH_REG_ECC_UNCORR_COUNT, 32'd0);

  // Fail the write that places a key
  $display("  write SLVERR on an insert");
  primary = line_of(setups[0].base) + 42'(keys[20].primary);
  alternate = line_of(setups[0].base) + 42'(keys[20].alternate);
  u_mem.inject_wr_slverr(primary, 1);
  u_mem.inject_wr_slverr(alternate, 1);
  submit_forced(0, OP_INSERT, keys[20], keys[20].value, st(ST_MEM_ERROR), id);
  ring(0);
  wait_idle(10000, ok);
  u_mem.clear_errors();
  model_put(keys[20], keys[20].value);
  submit(0, OP_LOOKUP, 0, 8, keys[20].key, 0, 0, id);
  ring(0);
  wait_idle(10000, ok);
  read_errlog(records);
  if (!has_record(records, 4'd2, 8'h03, {primary, 6'h0}) &&
      !has_record(records, 4'd2, 8'h03, {alternate, 6'h0}))
    dv_error("no WRITE_SLVERR record for the key's buckets");

  // Rewrite the line before it leaves the buffer
  invalidate_table(0);
  u_reg.read(SCH_REG_ERRLOG_INFO_HI, status, resp);
  if (status[SCH_REG_ERRLOG_VALID]) dv_error("error record after the rewrite");
  end_queue_test("ecc");
endtask

task automatic invalidate_table(int number);
  bit [31:0] status;
  bit [1:0] resp;
  int waited;
  u_reg.write_expect(tctl(number, SCH_REG_TCTL_CTRL), 32'h1 | (32'h1 << SCH_REG_TCTRL_INVALIDATE));
  waited = 0;
  do begin
    repeat (16) @(posedge clk);
    waited += 16;
    u_reg.read(tctl(number, SCH_REG_TCTL_CTRL), status, resp);
  end while (status[SCH_REG_TCTRL_INVALIDATE] && waited < 20000);
  if (status[SCH_REG_TCTRL_INVALIDATE]) dv_error($sformatf("invalidate of table %0d never ended",
                                                            number));
endtask

// A long same-key chain on queue 1 holds queue 0 behind a fence while the other queues run
task automatic test_fence();
  sch_case_key keys[$];
  sch_case_key hot;
  bit [31:0] id;
  bit [31:0] earlier[$];
  bit [31:0] later[$];
  bit [31:0] fenced;
  bit [31:0] data;
  bit [1:0] resp;
  bit [63:0] value;
  bit ok;
  int others_left;
  longint others_done;
  longint fenced_done;
  bit busy_idle;
  start_queue_test("fence");
  keys_of("ops", 0, keys);
  hot = keys[0];
  enable_table(0);
  for (int q = 0; q < QUEUES; q++) enable_queue(q);
  for (int i = 0; i < 64; i++) submit(i % QUEUES, OP_INSERT, 0, 8, keys[i].key, keys[i].value, 0, id);
  for (int q = 0; q < QUEUES; q++) ring(q);
  wait_idle(20000, ok);

  // Chain upserts of one key on queue 1
  for (int i = 0; i < 60; i++) begin
    value = {$urandom, $urandom} | 64'h1;
    submit(1, OP_UPSERT, 0, 8, hot.key, value, 0, id);
  end
  ring(1);
  repeat (400) @(posedge clk);

  // Queue a lookup behind that chain, fast lookups, the fence and more lookups
  submit_forced(0, OP_LOOKUP, hot, 0, st(ST_FOUND), id);
  earlier.push_back(id);
  for (int i = 1; i < 7; i++) begin
    submit(0, OP_LOOKUP, 0, 8, keys[QUEUES*(i%6)+2].key, 0, 0, id);
    earlier.push_back(id);
  end
  submit(0, OP_LOOKUP, 0, 8, keys[QUEUES].key, 0, 1, id);
  fenced = id;
  for (int i = 0; i < 60; i++) begin
    submit(0, OP_LOOKUP, 0, 8, keys[QUEUES*(i%4)+16].key, 0, 0, id);
    later.push_back(id);
  end
  ring(0);
  repeat (200) @(posedge clk);

  // Run other queues while queue 0 waits
  for (int q = 2; q < QUEUES; q++) begin
    for (int i = 0; i < 6; i++) submit(q, OP_LOOKUP, 0, 8, keys[q+QUEUES*(i%4)].key, 0, 0, id);
    ring(q);
  end
  busy_idle = 0;
  others_done = 0;
  fenced_done = 0;
  last_progress = cycle;
  while (pending.size() != 0 && cycle - last_progress < 40000) begin
    repeat (32) @(posedge clk);
    if (pending.exists(fenced)) begin
      u_reg.read(SCH_REG_STATUS, data, resp);
      if (data[SCH_REG_STATUS_IDLE]) busy_idle = 1;
    end
    others_left = 0;
    foreach (pending[i]) if (pending[i].queue >= 2) others_left++;
    if (others_left == 0 && others_done == 0) others_done = cycle;
    if (!pending.exists(fenced) && fenced_done == 0) fenced_done = cycle;
  end
  wait_idle(1000, ok);
  if (busy_idle) dv_error("STATUS.IDLE set while queue 0 had commands in flight");
  repeat (600) @(posedge clk);
  u_reg.read_expect(SCH_REG_STATUS, 32'h1 << SCH_REG_STATUS_IDLE, 32'h1 << SCH_REG_STATUS_IDLE);
  u_reg.read_expect(qreg(0, SCH_REG_Q_STATUS), 32'h1 << SCH_REG_QSTATUS_IDLE,
                    32'h1 << SCH_REG_QSTATUS_IDLE);
  $display("  others done at %0d, fenced at %0d", others_done, fenced_done);
  if (others_done == 0 || fenced_done == 0 || others_done > fenced_done)
    dv_error("other queues did not finish while queue 0 waited at its fence");

  // Check the fence in CQ order
  begin
    int position[bit [31:0]];
    foreach (completion_log[i]) position[completion_log[i]] = i;
    foreach (earlier[i]) begin
      if (!position.exists(earlier[i]) || !position.exists(fenced)) continue;
      if (position[earlier[i]] > position[fenced])
        dv_error($sformatf("id 0x%0h completed after the fenced id 0x%0h", earlier[i], fenced));
      foreach (later[j])
        if (position.exists(later[j]) && position[later[j]] < position[earlier[i]])
          dv_error($sformatf("id 0x%0h after the fence completed before id 0x%0h", later[j],
                             earlier[i]));
    end
  end
  end_queue_test("fence");
endtask

// Queue disable and enable in mid-traffic, and doorbells that the specification refuses
task automatic test_queue_ctrl();
  sch_case_key keys[$];
  bit [31:0] id;
  bit [31:0] first_id;
  bit [31:0] data;
  bit [47:0] base;
  bit [1:0] resp;
  bit ok;
  int taken;
  int head;
  int waited;
  start_queue_test("queue_ctrl");
  keys_of("ops", 0, keys);
  enable_table(0);
  for (int q = 0; q < 4; q++) enable_queue(q);

  // Refuse doorbells out of range
  u_reg.write_expect(qreg(2, SCH_REG_Q_SQ_TAIL), 32'(1 << SQ_LOG2), 2'b10);
  u_reg.write_expect(qreg(2, SCH_REG_Q_SQ_TAIL), 32'h0000_FFFF, 2'b10);
  u_reg.write_expect(qreg(2, SCH_REG_Q_CQ_HEAD), 32'(1 << CQ_LOG2), 2'b10);
  u_reg.write_expect(qreg(2, SCH_REG_Q_CQ_HEAD), 32'h1, 2'b10);
  u_reg.read_expect(qreg(2, SCH_REG_Q_SQ_TAIL), 32'h0, 32'hFFFF);
  u_reg.read_expect(qreg(2, SCH_REG_Q_CQ_HEAD), 32'h0, 32'hFFFF);
  u_reg.write_expect(qreg(2, SCH_REG_Q_SQ_BASE_LO), 32'h0, 2'b10);
  u_reg.write_expect(qreg(2, SCH_REG_Q_SIZE), 32'h0404, 2'b10);
  u_reg.write_expect(qreg(2, SCH_REG_Q_COAL), 32'h0040_0004);

  // Disable queue 2 while 200 lookups run
  $display("  disable in mid-traffic");
  first_id = next_id;
  for (int i = 0; i < 200; i++) submit(2, OP_LOOKUP, 0, 8, keys[i%96].key, 0, 0, id);
  for (int i = 0; i < 40; i++) submit(3, OP_LOOKUP, 0, 8, keys[i%96].key, 0, 0, id);
  ring(2);
  ring(3);
  while (completed[2] < 30) @(posedge clk);
  queue_on[2] = 0;
  u_reg.write_expect(qreg(2, SCH_REG_Q_CTRL), 32'h0);
  waited = 0;
  do begin
    repeat (8) @(posedge clk);
    waited += 8;
    u_reg.read(qreg(2, SCH_REG_Q_STATUS), data, resp);
  end while (!data[SCH_REG_QSTATUS_IDLE] && waited < 20000);
  if (!data[SCH_REG_QSTATUS_IDLE]) dv_error("queue 2 never idle after the disable");
  u_reg.read(qreg(2, SCH_REG_Q_SQ_HEAD), data, resp);
  head = int'(data[15:0]);
  drain_cq(2, taken);
  $display("  queue 2 stopped at SQ slot %0d with %0d completions", head, completed[2]);
  if (completed[2] != head)
    dv_error($sformatf("queue 2: %0d completions, SQ_HEAD %0d", completed[2], head));
  for (int i = 0; i < 200; i++) begin
    bit [31:0] dropped;
    dropped = first_id + 32'(i);
    if (i < head && pending.exists(dropped))
      dv_error($sformatf("fetched id 0x%0h of queue 2 never completed", dropped));
    pending.delete(dropped);
  end

  // Refuse doorbells to a disabled queue
  u_reg.write_expect(qreg(2, SCH_REG_Q_SQ_TAIL), 32'h1, 2'b10);
  u_reg.write_expect(qreg(2, SCH_REG_Q_CQ_HEAD), 32'h0, 2'b10);
  u_reg.write_expect(qreg(2, SCH_REG_Q_SIZE), 32'(SQ_LOG2) | (32'(CQ_LOG2) << 8));

  // Refuse enables with bad sizes and bases
  u_reg.write_expect(qreg(2, SCH_REG_Q_SIZE), 32'h0101, 2'b00);
  u_reg.write_expect(qreg(2, SCH_REG_Q_CTRL), 32'h1, 2'b10);
  u_reg.write_expect(qreg(2, SCH_REG_Q_SIZE), 32'(17) | (32'(CQ_LOG2) << 8));
  u_reg.write_expect(qreg(2, SCH_REG_Q_CTRL), 32'h1, 2'b10);
  u_reg.write_expect(qreg(2, SCH_REG_Q_SIZE), 32'(SQ_LOG2) | (32'(CQ_LOG2) << 8));
  base = sq_base(2);
  u_reg.write_expect(qreg(2, SCH_REG_Q_SQ_BASE_LO), base[31:0] | 32'h200);
  u_reg.write_expect(qreg(2, SCH_REG_Q_CTRL), 32'h1, 2'b10);
  u_reg.write_expect(qreg(2, SCH_REG_Q_SQ_BASE_LO), base[31:0]);
  base = cq_base(2);
  u_reg.write_expect(qreg(2, SCH_REG_Q_CQ_BASE_LO), base[31:0] | 32'h40);
  u_reg.write_expect(qreg(2, SCH_REG_Q_CTRL), 32'h1, 2'b10);
  u_reg.read_expect(qreg(2, SCH_REG_Q_CTRL), 32'h0, 32'h1);

  // Enable again with every index at zero
  $display("  enable again");
  enable_queue(2);
  u_reg.read_expect(qreg(2, SCH_REG_Q_SQ_HEAD), 32'h0, 32'hFFFF);
  u_reg.read_expect(qreg(2, SCH_REG_Q_SQ_TAIL), 32'h0, 32'hFFFF);
  u_reg.read_expect(qreg(2, SCH_REG_Q_CQ_HEAD), 32'h0, 32'hFFFF);
  u_reg.read_expect(qreg(2, SCH_REG_Q_CQ_TAIL), 32'h0, 32'hFFFF);
  u_reg.read_expect(qreg(2, SCH_REG_Q_STATUS), 32'h1 << SCH_REG_QSTATUS_PHASE,
                    (32'h1 << SCH_REG_QSTATUS_PHASE) | 32'h7);
  for (int i = 0; i < 20; i++) submit(2, OP_LOOKUP, 0, 8, keys[i].key, 0, 0, id);
  ring(2);
  wait_idle(20000, ok);
  if (completed[2] != 20) dv_error($sformatf("%0d of 20 lookups after the enable", completed[2]));
  end_queue_test("queue_ctrl");
endtask

// Wait for a queue to stop with its error bits and to become idle
task automatic wait_stopped(int queue, bit [31:0] error_bits);
  bit [31:0] data;
  bit [1:0] resp;
  int waited;
  waited = 0;
  do begin
    repeat (8) @(posedge clk);
    waited += 8;
    u_reg.read(qreg(queue, SCH_REG_Q_STATUS), data, resp);
  end while (!(data[SCH_REG_QSTATUS_STOPPED] && data[SCH_REG_QSTATUS_IDLE]) && waited < 20000);
  if ((data & 32'hF) != (error_bits | (32'h1 << SCH_REG_QSTATUS_STOPPED) |
                         (32'h1 << SCH_REG_QSTATUS_IDLE)))
    dv_error($sformatf("queue %0d: Q_STATUS %08h, expected stopped and idle with %0h", queue,
                       data, error_bits));
endtask

// Disable a stopped queue, wait for idle and enable it again
task automatic restart_queue(int queue);
  bit [31:0] data;
  bit [1:0] resp;
  int waited;
  queue_on[queue] = 0;
  u_reg.write_expect(qreg(queue, SCH_REG_Q_CTRL), 32'h0);
  waited = 0;
  do begin
    repeat (8) @(posedge clk);
    waited += 8;
    u_reg.read(qreg(queue, SCH_REG_Q_STATUS), data, resp);
  end while (!data[SCH_REG_QSTATUS_IDLE] && waited < 20000);
  hold_cq[queue] = 0;
  enable_queue(queue, SQ_LOG2, CQ_LOG2, 32'h0);
  u_reg.read_expect(qreg(queue, SCH_REG_Q_STATUS), 32'h18, 32'h19);
endtask

// Four commands in one fetch, the line of one of them failing
task automatic fetch_error(int queue, int failing, bit poison, sch_case_key keys[$]);
  bit [31:0] ids[$];
  bit [31:0] id;
  bit [31:0] data;
  bit [1:0] resp;
  bit [63:0] records[$];
  bit [41:0] line;
  longint seen;
  int errors_seen;
  bit ok;
  $display("  %s on the fetch of SQ slot %0d", poison ? "poison" : "SLVERR", failing);
  enable_queue(queue, SQ_LOG2, CQ_LOG2, 32'h0);
  hold_cq[queue] = 1;
  for (int i = 0; i < 4; i++) begin
    submit(queue, OP_LOOKUP, 0, 8, keys[i].key, 0, 0, id);
    ids.push_back(id);
  end
  line = line_of(sq_base(queue)) + 42'(2 * failing);
  if (poison) u_mem.inject_poison(line, 1);
  else u_mem.inject_rd_slverr(line, 1);
  ring(queue);
  wait_stopped(queue, 32'h1 << SCH_REG_QSTATUS_FETCH_ERR);
  u_reg.read_expect(qreg(queue, SCH_REG_Q_SQ_HEAD), 32'(failing), 32'hFFFF);

  // Take the entries up to the FETCH_ERROR entry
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
      if (entry[31:0] != 0 || entry[63:48] != 16'(failing) || entry[127:64] != 0 ||
          entry[47:41] != 0)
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
  if (!has_record(records, 4'd3, poison ? 8'h09 : 8'h08, {line, 6'h0}))
    dv_error($sformatf("no fetch error record for line %0h", line));
  restart_queue(queue);
  for (int i = 0; i < 4; i++) submit(queue, OP_LOOKUP, 0, 8, keys[i].key, 0, 0, id);
  ring(queue);
  wait_idle(10000, ok);
endtask

// Command fetch and CQ write errors stop their queue and no other
task automatic test_queue_errors();
  sch_case_key keys[$];
  bit [63:0] records[$];
  bit [31:0] ids[$];
  bit [31:0] id;
  bit [31:0] data;
  bit [1:0] resp;
  bit ok;
  int head;
  start_queue_test("queue_errors");
  keys_of("ops", 0, keys);
  enable_table(0);
  enable_queue(0);
  for (int i = 0; i < 8; i++) submit(0, OP_INSERT, 0, 8, keys[i].key, keys[i].value, 0, id);
  ring(0);
  wait_idle(10000, ok);

  fetch_error(2, 2, 0, keys);
  fetch_error(3, 0, 1, keys);

  // Fail a CQ line write
  $display("  SLVERR on a CQ line write");
  enable_queue(5, SQ_LOG2, CQ_LOG2, 32'h0);
  hold_cq[5] = 1;
  u_mem.inject_wr_slverr(line_of(cq_base(5)), 1);
  for (int i = 0; i < 8; i++) begin
    submit(5, OP_LOOKUP, 0, 8, keys[i].key, 0, 0, id);
    ids.push_back(id);
  end
  ring(5);
  for (int i = 0; i < 8; i++) submit(0, OP_LOOKUP, 0, 8, keys[i].key, 0, 0, id);
  ring(0);
  wait_stopped(5, 32'h1 << SCH_REG_QSTATUS_CQ_ERR);
  u_reg.read(qreg(5, SCH_REG_Q_SQ_HEAD), data, resp);
  head = int'(data[15:0]);
  $display("  queue 5 stopped with %0d commands fetched", head);
  cq_head[5] = 4;
  if (head > 4) begin
    longint seen;
    wait_entries(5, head - 4, 2000, seen);
    take_entries(5, head - 4);
  end
  foreach (ids[i]) pending.delete(ids[i]);
  read_errlog(records);
  if (!has_record(records, 4'd9, 8'h0A, cq_base(5)))
    dv_error("no CQ_SLVERR record for line 0 of queue 5");
  restart_queue(5);
  for (int i = 0; i < 4; i++) submit(5, OP_LOOKUP, 0, 8, keys[i].key, 0, 0, id);
  ring(5);
  wait_idle(10000, ok);
  end_queue_test("queue_errors");
endtask
