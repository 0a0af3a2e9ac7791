// Stash placement and a quiet error log

// Fail on any error log record when no fault was injected
task automatic check_quiet_log(string what);
  bit [63:0] records[$];
  read_errlog(records);
  foreach (records[i]) begin
    if (i < 4)
      $display("  error record unit %0d code %02h info %h", records[i][59:56], records[i][55:48],
               records[i][47:0]);
  end
  if (records.size() != 0)
    dv_error($sformatf("%s: %0d error log records with no fault injected", what, records.size()));
  u_reg.read_expect(SCH_REG_ERRLOG_OVERFLOW, 32'd0);
  u_reg.read_expect(SCH_REG_ECC_CORR_COUNT, 32'd0);
  u_reg.read_expect(SCH_REG_ECC_UNCORR_COUNT, 32'd0);
endtask

// Fail unless a stash slot holds exactly this inline key and value
task automatic check_stash_slot(int number, int entry, bit [63:0] key, bit [63:0] value);
  bit [41:0] line;
  line_data_t data;
  line = line_of(setups[number].stash) + 42'(entry / 4);
  data = u_mem.peek(line);
  if (data[128*(entry%4)+:128] != {value, key})
    dv_error($sformatf(
             "stash entry %0d (line %0h slot %0d) holds %h, expected key %h value %h",
             entry,
             line,
             entry % 4,
             data[128*(entry%4)+:128],
             key,
             value
             ));
endtask

// Inserts one at a time past the room of a 16-bucket table, so each stashed
// key must land in the lowest free entry, then lookups and deletes of them
task automatic test_stash_fill();
  localparam int NUMBER = 2;
  localparam int KEYS = 80;
  bit [63:0] keys[KEYS];
  bit [63:0] values[KEYS];
  int stashed_key[$];
  bit [31:0] id;
  bit ok;
  start_test("stash_fill");
  u_mem.set_latency(60, 120);
  enable_table(NUMBER, 8, 64, 1);
  enable_queue(0);
  for (int i = 0; i < KEYS; i++) begin
    keys[i]   = {$urandom, $urandom} | 64'h1;
    values[i] = {$urandom, $urandom};
  end

  $display("  %0d inserts into %0d bucket slots", KEYS, 4 << setups[NUMBER].log2);
  for (int i = 0; i < KEYS; i++) begin
    submit(0, OP_INSERT, NUMBER, 8, 512'(keys[i]), values[i], 0, id);
    ring(0);
    wait_idle(20000, ok);
    if (!ok) break;
    if (last_status[id] == ST_INSERTED_STASH) begin
      check_stash_slot(NUMBER, stashed_key.size(), keys[i], values[i]);
      stashed_key.push_back(i);
    end
  end
  $display("  %0d keys went to the stash", stashed_key.size());
  if (stashed_key.size() < 5)
    dv_error($sformatf("only %0d stash entries used, the test needs a second stash line",
                       stashed_key.size()));
  u_reg.read_expect(SCH_REG_RESIZE_REQ_LO, 32'(1) << NUMBER);

  $display("  lookups of every key");
  for (int i = 0; i < KEYS; i++) submit(0, OP_LOOKUP, NUMBER, 8, 512'(keys[i]), 0, 0, id);
  ring(0);
  wait_idle(20000, ok);

  // Delete the keys of the first two stash lines, then look them up again
  $display("  deletes of the first %0d stashed keys", stashed_key.size() < 8 ? stashed_key.size() : 8);
  foreach (stashed_key[e]) begin
    if (e >= 8) break;
    submit(0, OP_DELETE, NUMBER, 8, 512'(keys[stashed_key[e]]), 0, 0, id);
  end
  ring(0);
  wait_idle(20000, ok);
  foreach (stashed_key[e]) begin
    if (e >= 8) break;
    check_stash_slot(NUMBER, e, 64'd0, 64'd0);
    submit(0, OP_LOOKUP, NUMBER, 8, 512'(keys[stashed_key[e]]), 0, 0, id);
  end
  ring(0);
  wait_idle(20000, ok);
  check_quiet_log("stash_fill");
  end_test("stash_fill");
endtask
