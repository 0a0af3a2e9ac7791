// Lookup, insert and load-factor runs

localparam int QUEUES = 16;
localparam int SLOTS = 4;
localparam int SQ_LOG2 = 12;
localparam int CQ_LOG2 = 12;
localparam bit [47:0] MOVE_LOG_BASE = 48'h0000_0008_0000;
localparam bit [47:0] STASH_BASE = 48'h0000_0010_0000;
localparam bit [47:0] SQ_BASE = 48'h0000_0100_0000;
localparam bit [47:0] CQ_BASE = 48'h0000_0200_0000;
localparam int LATENCY = 120;
localparam int KICK_LIMIT = 8;
localparam int BUDGET = 256;
localparam int PERIOD = 64;
localparam int RING_BATCH = 256;
localparam int RELEASE_BATCH = 1024;
localparam int MAX_WALK = 1000;
localparam int IDLE_LIMIT = 100000;
localparam real CLOCK_MHZ = 400.0;

localparam int LOOKUP_TABLE = 0;
localparam int INSERT_TABLE = 1;

int log2_buckets;
int retry_limit;
int tests_passed = 0;
int tests_failed = 0;
int errors_at_start;

// Queue driver state
int sq_tail[QUEUES];
int cq_head[QUEUES];
bit cq_phase[QUEUES];
int cq_released[QUEUES];
int sq_rung[QUEUES];
longint submitted[QUEUES];
longint completed[QUEUES];
int slot_key[QUEUES][1 << SQ_LOG2];
bit [31:0] slot_id[QUEUES][1 << SQ_LOG2];
bit slot_busy[QUEUES][1 << SQ_LOG2];
bit [7:0] slot_op[QUEUES][1 << SQ_LOG2];
bit [31:0] next_id = 1;

// Completion counts of the current run
longint total_done;
longint status_count[256];
longint kick_count[16];
longint cycles_at[101];

// Keys of a run are drawn from their own stream, and a lookup run picks
// from the keys placed in its image
int key_stream;
longint next_key;
longint key_total;
bit key_placed[];
int placed_index[$];

function automatic bit [63:0] mix64(bit [63:0] x);
  bit [63:0] z;
  z = x + 64'h9E37_79B9_7F4A_7C15;
  z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
  z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
  return z ^ (z >> 31);
endfunction

// Give every index its own nonzero key, because mix64 is a bijection
function automatic bit [63:0] key_of(int stream, longint index);
  bit [63:0] key;
  key = mix64({8'(stream), 56'(index)});
  return (key == 0) ? 64'h1 << 63 : key;
endfunction

function automatic bit [63:0] value_of(bit [63:0] key);
  return ~key ^ 64'h0123_4567_89AB_CDEF;
endfunction

function automatic bit [47:0] table_base(int number);
  return 48'(number + 1) << 36;
endfunction

function automatic bit [47:0] stash_base(int number);
  return STASH_BASE + 48'h1000 * 48'(number);
endfunction

function automatic bit [15:0] qreg(int queue, bit [15:0] offset);
  return SCH_REG_QUEUE_BASE + SCH_REG_QUEUE_STRIDE * 16'(queue) + offset;
endfunction

function automatic bit [15:0] stat(int number, bit [15:0] offset);
  return SCH_REG_STAT_BASE + SCH_REG_STAT_STRIDE * 16'(number) + offset;
endfunction

function automatic bit [47:0] sq_base(int queue);
  return SQ_BASE + (48'(queue) << (SQ_LOG2 + 7));
endfunction

function automatic bit [47:0] cq_base(int queue);
  return CQ_BASE + (48'(queue) << (CQ_LOG2 + 4));
endfunction

// Both buckets of an inline key, after the hash rules
function automatic void buckets_of(bit [63:0] key, output int primary, output int alternate);
  key_hash_t hash;
  hash = hash_key(1'b0, log2_buckets, seed1_of(LOOKUP_TABLE), seed2_of(LOOKUP_TABLE), {448'd0, key},
                  8);
  primary = int'(hash.primary);
  alternate = int'(hash.alternate);
endfunction

function automatic bit [31:0] seed1_of(int number);
  return 32'h1234_5678 + 32'(number);
endfunction

function automatic bit [31:0] seed2_of(int number);
  return 32'h9ABC_DEF0 - 32'(number);
endfunction

task automatic start_test(string name);
  $display("test %s: start at cycle %0d", name, cycle);
  errors_at_start = int'(error_count);
endtask

task automatic end_test(string name, bit target_met);
  if (int'(error_count) == errors_at_start && target_met) begin
    tests_passed++;
    $display("test %s: pass", name);
  end else begin
    tests_failed++;
    $display("test %s: FAIL (%0d errors, target %s)", name, int'(error_count) - errors_at_start,
             target_met ? "met" : "missed");
  end
endtask

// Reset with a falling edge, so every flop sees its asynchronous reset. The
// pulse high comes before the first clock edge, where the memory model does
// not take it for the end of reset.
task automatic apply_reset();
  rst_n = 0;
  #0.25 rst_n = 1;
  #0.25 rst_n = 0;
  repeat (20) @(posedge clk);
  @(negedge clk);
  rst_n = 1;
  repeat (4) @(posedge clk);
endtask

task automatic setup_block();
  for (int i = 0; i < SCH_REG_MOVE_LOG_LINES; i++) u_mem.backdoor_write(MOVE_LOG_BASE[47:6] + 42'(i), '0);
  u_reg.write_expect(SCH_REG_MOVE_LOG_BASE_LO, MOVE_LOG_BASE[31:0]);
  u_reg.write_expect(SCH_REG_MOVE_LOG_BASE_HI, {16'h0, MOVE_LOG_BASE[47:32]});
endtask

// Program a table's descriptor and wait for READY
task automatic enable_table(int number);
  bit [47:0] base;
  bit [47:0] stash;
  bit [31:0] cfg;
  bit [31:0] status;
  bit [1:0] resp;
  int waited;
  base = table_base(number);
  stash = stash_base(number);
  for (int s = 0; s < 8; s++) u_mem.backdoor_write(stash[47:6] + 42'(s), '0);
  cfg = 32'(log2_buckets) | (32'(KICK_LIMIT) << SCH_REG_TCFG_KICK_LSB) |
      (32'(retry_limit) << SCH_REG_TCFG_RETRY_LSB) | (32'(BUDGET) << SCH_REG_TCFG_BUDGET_LSB);
  u_reg.write_expect(SCH_REG_TDESC_BASE + SCH_REG_TDESC_STRIDE * 16'(number) +
                         SCH_REG_TDESC_BASE_LO, base[31:0]);
  u_reg.write_expect(SCH_REG_TDESC_BASE + SCH_REG_TDESC_STRIDE * 16'(number) +
                         SCH_REG_TDESC_BASE_HI, {16'h0, base[47:32]});
  u_reg.write_expect(SCH_REG_TDESC_BASE + SCH_REG_TDESC_STRIDE * 16'(number) +
                         SCH_REG_TDESC_STASH_LO, stash[31:0]);
  u_reg.write_expect(SCH_REG_TDESC_BASE + SCH_REG_TDESC_STRIDE * 16'(number) +
                         SCH_REG_TDESC_STASH_HI, {16'h0, stash[47:32]});
  u_reg.write_expect(SCH_REG_TDESC_BASE + SCH_REG_TDESC_STRIDE * 16'(number) +
                         SCH_REG_TDESC_CFG, cfg);
  u_reg.write_expect(SCH_REG_TDESC_BASE + SCH_REG_TDESC_STRIDE * 16'(number) +
                         SCH_REG_TDESC_SEED1, seed1_of(number));
  u_reg.write_expect(SCH_REG_TDESC_BASE + SCH_REG_TDESC_STRIDE * 16'(number) +
                         SCH_REG_TDESC_SEED2, seed2_of(number));
  u_reg.write_expect(SCH_REG_TCTL_BASE + SCH_REG_TCTL_STRIDE * 16'(number) + SCH_REG_TCTL_CTRL,
                     32'h1);
  waited = 0;
  do begin
    repeat (16) @(posedge clk);
    u_reg.read(SCH_REG_TCTL_BASE + SCH_REG_TCTL_STRIDE * 16'(number) + SCH_REG_TCTL_STATUS,
               status, resp);
    waited += 16;
  end while (!status[SCH_REG_TSTATUS_READY] && waited < 100000);
  if (!status[SCH_REG_TSTATUS_READY]) dv_error($sformatf("table %0d never became ready", number));
endtask

// Program and enable every queue, polled with no coalescing
task automatic enable_queues();
  for (int q = 0; q < QUEUES; q++) begin
    bit [47:0] sq;
    bit [47:0] cq;
    sq = sq_base(q);
    cq = cq_base(q);
    for (int i = 0; i < (1 << CQ_LOG2) / 4; i++) u_mem.backdoor_write(cq[47:6] + 42'(i), '0);
    u_reg.write_expect(qreg(q, SCH_REG_Q_SQ_BASE_LO), sq[31:0]);
    u_reg.write_expect(qreg(q, SCH_REG_Q_SQ_BASE_HI), {16'h0, sq[47:32]});
    u_reg.write_expect(qreg(q, SCH_REG_Q_CQ_BASE_LO), cq[31:0]);
    u_reg.write_expect(qreg(q, SCH_REG_Q_CQ_BASE_HI), {16'h0, cq[47:32]});
    u_reg.write_expect(qreg(q, SCH_REG_Q_SIZE), 32'(SQ_LOG2) | (32'(CQ_LOG2) << 8));
    u_reg.write_expect(qreg(q, SCH_REG_Q_COAL), 32'h0);
    u_reg.write_expect(qreg(q, SCH_REG_Q_CTRL), 32'h1);
    sq_tail[q] = 0;
    sq_rung[q] = 0;
    for (int i = 0; i < (1 << SQ_LOG2); i++) slot_busy[q][i] = 0;
    cq_head[q] = 0;
    cq_released[q] = 0;
    cq_phase[q] = 1;
    submitted[q] = 0;
    completed[q] = 0;
  end
endtask

// Write one command into a queue's SQ through the backdoor
task automatic place_command(int queue, bit [7:0] op, int table_number, int key_index);
  bit [1023:0] command;
  bit [63:0] key;
  bit [41:0] line;
  key = key_of(key_stream, longint'(key_index));
  command = '0;
  command[7:0] = op;
  command[23:16] = 8'(table_number);
  command[31:24] = 8'd8;
  command[63:32] = next_id;
  command[127:64] = value_of(key);
  command[575:512] = key;
  line = sq_base(queue) >> 6;
  line = line + 42'(2 * sq_tail[queue]);
  u_mem.backdoor_write(line, command[511:0]);
  u_mem.backdoor_write(line + 1, command[1023:512]);
  slot_key[queue][sq_tail[queue]] = key_index;
  slot_id[queue][sq_tail[queue]] = next_id;
  slot_busy[queue][sq_tail[queue]] = 1;
  slot_op[queue][sq_tail[queue]] = op;
  next_id++;
  sq_tail[queue] = (sq_tail[queue] + 1) % (1 << SQ_LOG2);
  submitted[queue]++;
endtask

int mismatches_shown = 0;

// Print both buckets of a key whose lookup went wrong, and where the
// returned value is stored
function automatic void show_buckets(bit [63:0] key, bit [63:0] result);
  int buckets[2];
  line_data_t line;
  buckets_of(key, buckets[0], buckets[1]);
  for (int i = 0; i < 2; i++) begin
    line = u_mem.peek((table_base(LOOKUP_TABLE) >> 6) + 42'(buckets[i]));
    for (int s = 0; s < SLOTS; s++)
      $display("    bucket %05h slot %0d: key %016h value %016h%s%s", buckets[i], s,
               line[128*s+:64], line[128*s+64+:64], (line[128*s+:64] == key) ? ", the key" : "",
               (line[128*s+64+:64] == result) ? ", the returned value" : "");
  end
endfunction

// Check a completion against the command in its SQ slot
function automatic void check_entry(int queue, bit [127:0] entry);
  bit [7:0] status;
  bit [3:0] kicks;
  int slot;
  bit [63:0] key;
  status = entry[39:32];
  kicks = entry[47:44];
  slot = int'(entry[63:48]);
  key = key_of(key_stream, longint'(slot_key[queue][slot]));
  status_count[status]++;
  if (!slot_busy[queue][slot]) begin
    dv_error($sformatf("queue %0d slot %0d: completion id %0d for a slot with no command", queue,
                       slot, entry[31:0]));
    return;
  end
  slot_busy[queue][slot] = 0;
  if (entry[31:0] != slot_id[queue][slot])
    dv_error($sformatf("queue %0d slot %0d: completion has command id %0d, the slot holds id %0d",
                       queue, slot, entry[31:0], slot_id[queue][slot]));
  case (slot_op[queue][slot])
    OP_LOOKUP: begin
      if (status != ST_FOUND || entry[127:64] != value_of(key)) begin
        dv_error($sformatf("queue %0d slot %0d: lookup of %016h gave %s %016h, expected FOUND %016h",
                           queue, slot, key, status_name(status), entry[127:64], value_of(key)));
        if (mismatches_shown < 4) show_buckets(key, entry[127:64]);
        mismatches_shown++;
      end
    end
    OP_INSERT: begin
      if (status == ST_INSERTED) begin
        kick_count[kicks]++;
        if (int'(kicks) > KICK_LIMIT)
          dv_error($sformatf("queue %0d slot %0d: %0d kicks", queue, slot, kicks));
      end else if (status != ST_INSERTED_STASH && status != ST_TABLE_FULL) begin
        dv_error($sformatf("queue %0d slot %0d: insert of new key %016h gave %s", queue, slot, key,
                           status_name(status)));
      end
    end
    default: dv_error($sformatf("queue %0d slot %0d: completion for no command", queue, slot));
  endcase
endfunction

// Take every new CQ entry of a queue
task automatic drain_cq(int queue, output int taken);
  bit [47:0] addr;
  line_data_t data;
  bit [127:0] entry;
  taken = 0;
  forever begin
    addr  = cq_base(queue) + 48'(16 * cq_head[queue]);
    data  = u_mem.peek(addr[47:6]);
    entry = data[128*addr[5:4]+:128];
    if (entry[40] != cq_phase[queue]) break;
    check_entry(queue, entry);
    taken++;
    completed[queue]++;
    cq_head[queue]++;
    if (cq_head[queue] == (1 << CQ_LOG2)) begin
      cq_head[queue]  = 0;
      cq_phase[queue] = !cq_phase[queue];
    end
  end
endtask

// Keep every queue fed until count commands of one opcode have completed.
// Commands are written in bulk and doorbells rung in batches, and the
// bench looks at the queues only every PERIOD cycles.
task automatic pump(longint count, bit [7:0] op, int table_number, string label,
                    output bit ok, input int report_pct = 10);
  longint issued;
  longint share;
  longint last_done;
  longint last_progress;
  longint done_before;
  int next_report;
  int taken;
  longint start;
  ok = 0;
  issued = 0;
  done_before = total_done;
  last_done = total_done;
  last_progress = cycle;
  next_report = report_pct;
  start = cycle;
  cycles_at[0] = cycle;
  while (total_done - done_before < count) begin
    // Top up the SQs in turns, so the queues stay even
    share = (count - issued) / QUEUES + 1;
    for (int q = 0; q < QUEUES; q++) begin
      int room;
      int added;
      room = (1 << SQ_LOG2) - 1 - int'(submitted[q] - completed[q]);
      if (longint'(room) > share) room = int'(share);
      added = 0;
      // A slot is reused only once its command has completed, because
      // completions come out of SQ order
      while (added < room && issued < count && !slot_busy[q][sq_tail[q]]) begin
        int key_index;
        if (op == OP_LOOKUP) key_index = placed_index[$urandom_range(placed_index.size() - 1)];
        else key_index = int'(next_key++);
        place_command(q, op, table_number, key_index);
        added++;
        issued++;
      end
      if (int'(submitted[q] - longint'(sq_rung[q])) >= RING_BATCH ||
          (issued == count && submitted[q] != longint'(sq_rung[q]))) begin
        u_reg.write_expect(qreg(q, SCH_REG_Q_SQ_TAIL), 32'(sq_tail[q]));
        sq_rung[q] = int'(submitted[q]);
      end
    end

    repeat (PERIOD) @(posedge clk);

    // Take completions and release CQ entries in batches
    for (int q = 0; q < QUEUES; q++) begin
      drain_cq(q, taken);
      total_done += taken;
      if (int'(completed[q]) - cq_released[q] >= RELEASE_BATCH ||
          (taken != 0 && total_done - done_before >= count)) begin
        u_reg.write_expect(qreg(q, SCH_REG_Q_CQ_HEAD), 32'(cq_head[q]));
        cq_released[q] = int'(completed[q]);
      end
    end

    // Report progress
    while (next_report <= 100 && (total_done - done_before) * 100 >= longint'(next_report) * count)
    begin
      cycles_at[next_report] = cycle;
      $display("  %s: %0d%% (%0d of %0d) at cycle %0d, %.3f per cycle since the start", label,
               next_report, total_done - done_before, count, cycle - start,
               real'(total_done - done_before) / real'(cycle - start));
      next_report += report_pct;
    end
    // Stop a run that makes no progress
    if (total_done != last_done) begin
      last_done = total_done;
      last_progress = cycle;
    end else if (cycle - last_progress > IDLE_LIMIT) begin
      dv_error($sformatf("%s: no completion for %0d cycles, %0d of %0d done, stopped", label,
                         IDLE_LIMIT, total_done - done_before, count));
      return;
    end
  end
  ok = 1;
endtask

// Place keys of the lookup stream in the table through the backdoor,
// moving earlier keys along a random walk where both buckets are full
task automatic place_image(longint keys);
  int slots[];
  int placed;
  int dropped;
  line_data_t line;
  slots = new[SLOTS << log2_buckets];
  key_placed = new[keys];
  placed = 0;
  dropped = 0;
  for (longint i = 0; i < keys; i++) begin
    int moving;
    int bucket;
    int steps;
    bit done;
    moving = int'(i);
    key_placed[i] = 1;
    done = 0;
    steps = 0;
    begin
      int primary;
      int alternate;
      buckets_of(key_of(key_stream, longint'(moving)), primary, alternate);
      bucket = ($urandom_range(1) == 0) ? primary : alternate;
      for (int s = 0; s < SLOTS && !done; s++) begin
        if (slots[SLOTS*primary+s] == 0) begin
          slots[SLOTS*primary+s] = moving + 1;
          done = 1;
        end
      end
      for (int s = 0; s < SLOTS && !done; s++) begin
        if (slots[SLOTS*alternate+s] == 0) begin
          slots[SLOTS*alternate+s] = moving + 1;
          done = 1;
        end
      end
    end
    while (!done && steps < MAX_WALK) begin
      int victim_slot;
      int victim;
      int primary;
      int alternate;
      victim_slot = SLOTS * bucket + $urandom_range(SLOTS - 1);
      victim = slots[victim_slot] - 1;
      slots[victim_slot] = moving + 1;
      moving = victim;
      buckets_of(key_of(key_stream, longint'(moving)), primary, alternate);
      bucket = (bucket == primary) ? alternate : primary;
      for (int s = 0; s < SLOTS && !done; s++) begin
        if (slots[SLOTS*bucket+s] == 0) begin
          slots[SLOTS*bucket+s] = moving + 1;
          done = 1;
        end
      end
      steps++;
    end
    if (!done) begin
      key_placed[moving] = 0;
      dropped++;
    end
  end

  // Write the bucket lines
  for (int b = 0; b < (1 << log2_buckets); b++) begin
    line = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slots[SLOTS*b+s] != 0) begin
        bit [63:0] key;
        key = key_of(key_stream, longint'(slots[SLOTS*b+s] - 1));
        line[128*s+:64] = key;
        line[128*s+64+:64] = value_of(key);
      end
    end
    u_mem.backdoor_write((table_base(LOOKUP_TABLE) >> 6) + 42'(b), line);
  end
  placed_index.delete();
  for (int i = 0; i < keys; i++) if (key_placed[i]) placed_index.push_back(i);
  $display("  image: %0d keys in %0d buckets (%.1f%% load), %0d left out", placed_index.size(),
           1 << log2_buckets, 100.0 * real'(placed_index.size()) / real'(SLOTS << log2_buckets),
           dropped);
  if (dropped != 0) dv_error($sformatf("%0d keys could not be placed in the image", dropped));
endtask

task automatic clear_counts();
  for (int i = 0; i < 256; i++) status_count[i] = 0;
  for (int i = 0; i < 16; i++) kick_count[i] = 0;
endtask

function automatic string rate_text(real per_cycle);
  return $sformatf("%.3f per cycle, %.1f M/s at %.0f MHz", per_cycle, per_cycle * CLOCK_MHZ,
                   CLOCK_MHZ);
endfunction

// Lookups of present keys on a table image at the fill load
task automatic run_lookups(int fill_pct, longint lookups);
  longint slots_total;
  longint window;
  real rate;
  real sustained;
  bit ok;
  start_test("lookup");
  slots_total = longint'(SLOTS) << log2_buckets;
  key_stream = 1;
  place_image(slots_total * fill_pct / 100);
  enable_table(LOOKUP_TABLE);
  clear_counts();
  total_done = 0;
  u_mem.reset_stats();
  probe_reset();
  probe_on = 1;
  pump(lookups, OP_LOOKUP, LOOKUP_TABLE, "lookups", ok);
  probe_on = 0;
  if (!ok) begin
    probe_report(total_done);
    $display("perf: lookups not measured, the run stopped [make perf]");
    end_test("lookup", 0);
    return;
  end
  rate = real'(lookups) / real'(cycles_at[100] - cycles_at[0]);
  window = cycles_at[90] - cycles_at[10];
  sustained = real'(lookups) * 0.8 / real'(window);
  $display("  lookups: %0d in %0d cycles, %s", lookups, cycles_at[100] - cycles_at[0],
           rate_text(rate));
  $display("  lookups: sustained (10%% to 90%% of the run) %s", rate_text(sustained));
  probe_report(lookups);
  if (status_count[ST_FOUND] != lookups)
    dv_error($sformatf("%0d of %0d lookups found their key", status_count[ST_FOUND], lookups));
  $display("perf: lookups %.1f M/s (target 150 M/s), 2^%0d buckets at %0d%% load [make perf]",
           sustained * CLOCK_MHZ, log2_buckets, fill_pct);
  end_test("lookup", sustained >= 0.375);
endtask

// Read one statistics counter of the insert table
task automatic read_stat(bit [15:0] offset, output bit [31:0] value);
  bit [1:0] resp;
  u_reg.read(stat(INSERT_TABLE, offset), value, resp);
  if (resp != 0) dv_error($sformatf("statistics register 0x%04h: response %0d", offset, resp));
endtask

// Fill an empty table to the fill load, then on to the stretch load
task automatic run_fill(int fill_pct, int stretch_pct);
  longint slots_total;
  longint fill_keys;
  longint stretch_keys;
  longint fill_cycles;
  longint stash_seen;
  longint full_seen;
  bit [31:0] inserts_reg;
  bit [31:0] stash_reg;
  bit [31:0] retries_reg;
  bit [31:0] kicks_reg;
  bit stats_ok;
  bit ok;
  real rate;
  start_test("insert");
  slots_total = longint'(SLOTS) << log2_buckets;
  fill_keys = slots_total * fill_pct / 100;
  stretch_keys = slots_total * stretch_pct / 100 - fill_keys;
  key_stream = 2;
  next_key = 0;
  enable_table(INSERT_TABLE);
  clear_counts();
  total_done = 0;
  u_mem.reset_stats();
  probe_reset();
  probe_on = 1;
  pump(fill_keys, OP_INSERT, INSERT_TABLE, "inserts", ok, 5);
  probe_on = 0;
  if (!ok) begin
    $display("  inserts: kicks 0..8: %0d %0d %0d %0d %0d %0d %0d %0d %0d", kick_count[0],
             kick_count[1], kick_count[2], kick_count[3], kick_count[4], kick_count[5],
             kick_count[6], kick_count[7], kick_count[8]);
    probe_report(total_done);
    $display("perf: inserts not measured, the fill stopped at %0d of %0d inserts [make perf]",
             total_done, fill_keys);
    end_test("insert", 0);
    $display("perf: load factor not measured, the fill did not finish [make perf]");
    tests_failed++;
    return;
  end
  fill_cycles = cycles_at[100] - cycles_at[0];
  rate = real'(fill_keys) / real'(fill_cycles);
  $display("  inserts: %0d from empty to %0d%% load in %0d cycles, %s", fill_keys, fill_pct,
           fill_cycles, rate_text(rate));
  for (int pct = 10; pct <= 100; pct += 10)
    $display("  inserts: %3d%% to %3d%% of the fill at %s", pct - 10, pct,
             rate_text(real'(fill_keys) / 10.0 / real'(cycles_at[pct] - cycles_at[pct-10])));
  $display("  inserts: kicks 0..8: %0d %0d %0d %0d %0d %0d %0d %0d %0d", kick_count[0],
           kick_count[1], kick_count[2], kick_count[3], kick_count[4], kick_count[5],
           kick_count[6], kick_count[7], kick_count[8]);
  probe_report(fill_keys);
  $display("perf: inserts %.1f M/s (target 40 M/s), 2^%0d buckets filled to %0d%% [make perf]",
           rate * CLOCK_MHZ, log2_buckets, fill_pct);
  end_test("insert", rate >= 0.1);

  // Go on to the stretch load
  start_test("load_factor");
  probe_reset();
  probe_on = 1;
  pump(stretch_keys, OP_INSERT, INSERT_TABLE, "stretch", ok, 20);
  probe_on = 0;
  stash_seen = status_count[ST_INSERTED_STASH];
  full_seen = status_count[ST_TABLE_FULL];

  // Cross-check the statistics registers with the completions
  read_stat(SCH_REG_STAT_INSERTS, inserts_reg);
  read_stat(SCH_REG_STAT_STASH_INSERTS, stash_reg);
  read_stat(SCH_REG_STAT_RETRIES, retries_reg);
  stats_ok = 1;
  if (longint'(inserts_reg) != fill_keys + stretch_keys) begin
    dv_error($sformatf("INSERTS reads %0d, %0d inserts completed", inserts_reg,
                       fill_keys + stretch_keys));
    stats_ok = 0;
  end
  if (longint'(stash_reg) != stash_seen) begin
    dv_error($sformatf("STASH_INSERTS reads %0d, %0d completions gave INSERTED_STASH", stash_reg,
                       stash_seen));
    stats_ok = 0;
  end
  for (int n = 0; n <= KICK_LIMIT; n++) begin
    read_stat(SCH_REG_STAT_KICKS0 + 16'(4 * n), kicks_reg);
    if (longint'(kicks_reg) != kick_count[n]) begin
      dv_error($sformatf("KICKS_%0d reads %0d, %0d completions had %0d kicks", n, kicks_reg,
                         kick_count[n], n));
      stats_ok = 0;
    end
  end
  $display("  load factor: %0d inserts to %0d%% load, %0d to the stash, %0d TABLE_FULL, %0d retries",
           fill_keys + stretch_keys, stretch_pct, stash_reg, full_seen, retries_reg);
  if (stats_ok) $display("  load factor: statistics registers match the completions");
  else $display("  load factor: statistics registers do not match the completions");
  probe_report(stretch_keys);
  $display("perf: stash inserts %0d in %0d (%.3f per 1,000, target under 1), 2^%0d buckets filled to %0d%% [make perf]",
           stash_seen + full_seen, fill_keys + stretch_keys,
           1000.0 * real'(stash_seen + full_seen) / real'(fill_keys + stretch_keys),
           log2_buckets, stretch_pct);
  end_test("load_factor", ok && (stash_seen + full_seen) * 1000 < fill_keys + stretch_keys);
endtask

initial begin
  string runs;
  int fill_pct;
  int stretch_pct;
  longint lookups;
  if (!$value$plusargs("LOG2_BUCKETS=%d", log2_buckets)) log2_buckets = 20;
  if (!$value$plusargs("RUNS=%s", runs)) runs = "lookup,insert";
  if (!$value$plusargs("FILL_PCT=%d", fill_pct)) fill_pct = 90;
  if (!$value$plusargs("STRETCH_PCT=%d", stretch_pct)) stretch_pct = 93;
  if (!$value$plusargs("RETRY_LIMIT=%d", retry_limit)) retry_limit = 2;
  if (!$value$plusargs("LOOKUPS=%d", lookups)) lookups = 200000;
  $display("perf bench: 2^%0d buckets, runs %s, memory latency %0d cycles", log2_buckets, runs,
           LATENCY);

  apply_reset();
  u_mem.set_latency(LATENCY, LATENCY);
  setup_block();
  enable_queues();

  if (runs == "lookup" || runs == "lookup,insert") run_lookups(fill_pct, lookups);
  if (runs == "insert" || runs == "lookup,insert") run_fill(fill_pct, stretch_pct);

  dv_summary(tests_passed, tests_failed);
  $finish;
end
