// Case file, block setup and queue driver

// Read the tables and keys of the case file
task automatic load_cases(string path);
  int fd;
  string text;
  string word;
  sch_case_key last;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    dv_error($sformatf("cannot open case file %s", path));
    return;
  end
  last = null;
  while (!$feof(
      fd
  )) begin
    if ($fgets(text, fd) == 0) break;
    if (text.len() < 4 || text[0] == "#") continue;
    void'($sscanf(text, "%s", word));
    if (word == "table") begin
      int number;
      int mode;
      int log2;
      bit [31:0] seed1;
      bit [31:0] seed2;
      bit [47:0] base;
      bit [47:0] stash;
      void'($sscanf(
          text, "table %d %d %d %h %h %h %h", number, mode, log2, seed1, seed2, base, stash
      ));
      setups[number].valid = 1;
      setups[number].mode  = mode[0];
      setups[number].log2  = log2;
      setups[number].seed1 = seed1;
      setups[number].seed2 = seed2;
      setups[number].base  = base;
      setups[number].stash = stash;
    end else if (word == "key") begin
      string group;
      int number;
      int length;
      bit [511:0] key;
      bit [63:0] value;
      bit [31:0] primary;
      bit [31:0] alternate;
      bit [15:0] tag;
      void'($sscanf(
          text,
          "key %s %d %d %h %h %h %h %h",
          group,
          number,
          length,
          key,
          value,
          primary,
          alternate,
          tag
      ));
      last = new();
      last.group = group;
      last.table_number = number;
      last.length = length;
      last.key = key;
      last.value = value;
      last.primary = primary[29:0];
      last.alternate = alternate[29:0];
      last.tag = tag;
      case_keys.push_back(last);
    end else if (word == "place" && last != null) begin
      int number;
      bit [31:0] bucket;
      int slot;
      void'($sscanf(text, "place %d %h %d", number, bucket, slot));
      last.place_bucket = int'(bucket);
      last.place_slot   = slot;
    end
  end
  $fclose(fd);
  $display("case file: %0d keys", case_keys.size());
endtask

function automatic void keys_of(string group, int number, ref sch_case_key found[$]);
  found.delete();
  foreach (case_keys[i]) begin
    if (case_keys[i].group == group && case_keys[i].table_number == number)
      found.push_back(case_keys[i]);
  end
endfunction

// Registers of tables and queues
function automatic bit [15:0] tdesc(int number, bit [15:0] offset);
  return SCH_REG_TDESC_BASE + SCH_REG_TDESC_STRIDE * 16'(number) + offset;
endfunction

function automatic bit [15:0] tctl(int number, bit [15:0] offset);
  return SCH_REG_TCTL_BASE + SCH_REG_TCTL_STRIDE * 16'(number) + offset;
endfunction

function automatic bit [15:0] qreg(int queue, bit [15:0] offset);
  return SCH_REG_QUEUE_BASE + SCH_REG_QUEUE_STRIDE * 16'(queue) + offset;
endfunction

function automatic bit [15:0] stat(int number, bit [15:0] offset);
  return SCH_REG_STAT_BASE + SCH_REG_STAT_STRIDE * 16'(number) + offset;
endfunction


// Hold reset for a while and restart every driver
task automatic apply_reset(int cycles = 20);
  @(negedge clk);
  rst_n = 0;
  u_host.abort();
  u_reg.abort();
  repeat (cycles) @(posedge clk);
  u_host.flush();
  pending.delete();
  for (int q = 0; q < QUEUES; q++) begin
    outstanding[q] = 0;
    queue_on[q] = 0;
    hold_cq[q] = 0;
  end
  @(negedge clk);
  rst_n = 1;
endtask

// Zero a table's buckets and stash through the backdoor
task automatic clear_table(int number);
  bit [41:0] base;
  bit [41:0] stash;
  base  = line_of(setups[number].base);
  stash = line_of(setups[number].stash);
  for (int b = 0; b < (1 << setups[number].log2); b++) u_mem.backdoor_write(base + 42'(b), '0);
  for (int s = 0; s < 8; s++) u_mem.backdoor_write(stash + 42'(s), '0);
endtask

// Place a key in a bucket slot through the backdoor
task automatic place_key(sch_case_key key, int bucket, int slot);
  bit [41:0] line;
  line_data_t data;
  line = line_of(setups[key.table_number].base) + 42'(bucket);
  data = u_mem.peek(line);
  if (setups[key.table_number].mode == 0) begin
    data[128*slot+:64] = key.key[63:0];
    data[128*slot+64+:64] = key.value;
  end else begin
    data[64*slot+:64] = {key.tag, key.value[47:0]};
  end
  u_mem.backdoor_write(line, data);
endtask

// Write a pointer key's record line
task automatic write_record(bit [47:0] pointer, int length, bit [511:0] key);
  line_data_t data;
  data = '0;
  for (int b = 0; b < length; b++) data[8*b+:8] = key[8*b+:8];
  u_mem.backdoor_write(pointer[47:6], data);
endtask

// A second record for an upsert of a pointer key
task automatic spare_record(int length, bit [511:0] key, output bit [63:0] pointer);
  bit [41:0] line;
  line = RECORD_SPARE_LINE + 42'(record_spare);
  record_spare++;
  pointer = {16'h0, line, 6'(length - 1)};
  write_record(pointer, length, key);
endtask

// Global setup after a reset
task automatic setup_block();
  for (int i = 0; i < SCH_REG_MOVE_LOG_LINES; i++) u_mem.backdoor_write(line_of(MOVE_LOG_BASE) + 42'(i), '0);
  u_reg.write_expect(SCH_REG_MOVE_LOG_BASE_LO, MOVE_LOG_BASE[31:0]);
  u_reg.write_expect(SCH_REG_MOVE_LOG_BASE_HI, {16'h0, MOVE_LOG_BASE[47:32]});
endtask

// Write a table's descriptor registers
task automatic program_table(int number, int kick = 8, int budget = 64, int retry = 2);
  bit [31:0] cfg;
  cfg = 32'(setups[number].log2) | (32'(setups[number].mode) << SCH_REG_TCFG_MODE) |
      (32'(kick) << SCH_REG_TCFG_KICK_LSB) | (32'(retry) << SCH_REG_TCFG_RETRY_LSB) |
      (32'(budget) << SCH_REG_TCFG_BUDGET_LSB);
  u_reg.write_expect(tdesc(number, SCH_REG_TDESC_BASE_LO), setups[number].base[31:0]);
  u_reg.write_expect(tdesc(number, SCH_REG_TDESC_BASE_HI), {16'h0, setups[number].base[47:32]});
  u_reg.write_expect(tdesc(number, SCH_REG_TDESC_STASH_LO), setups[number].stash[31:0]);
  u_reg.write_expect(tdesc(number, SCH_REG_TDESC_STASH_HI), {16'h0, setups[number].stash[47:32]});
  u_reg.write_expect(tdesc(number, SCH_REG_TDESC_CFG), cfg);
  u_reg.write_expect(tdesc(number, SCH_REG_TDESC_SEED1), setups[number].seed1);
  u_reg.write_expect(tdesc(number, SCH_REG_TDESC_SEED2), setups[number].seed2);
endtask

// Program a table's descriptor, enable it and wait for READY
task automatic enable_table(int number, int kick = 8, int budget = 64, int retry = 2,
                            bit wait_ready = 1);
  bit [31:0] status;
  bit [1:0] resp;
  int waited;
  program_table(number, kick, budget, retry);
  repair_lines.delete();
  repair_copies.delete();
  repair_copy_slots.delete();
  if (!table_repaired[number]) repair_expect(number);
  u_reg.write_expect(tctl(number, SCH_REG_TCTL_CTRL), 32'h1);
  table_used[number] = 1;
  if (models[number] == null) models[number] = new(number, setups[number].mode, kick);
  models[number].kick_limit = kick;
  if (!wait_ready) return;
  waited = 0;
  do begin
    repeat (8) @(posedge clk);
    u_reg.read(tctl(number, SCH_REG_TCTL_STATUS), status, resp);
    waited += 8;
  end while (!status[SCH_REG_TSTATUS_READY] && waited < 20000 && resp != 2'b11);
  if (!status[SCH_REG_TSTATUS_READY]) dv_error($sformatf("table %0d never became ready", number));
  else begin
    table_repaired[number] = 1;
    repair_check(number);
  end
endtask

// Log lines of a table and the copies that its repair must clear: the slot
// of node n wherever nodes n and n + 1 hold identical content that is not
// empty. Only an enable with none of the table's commands in flight is
// checked, because only then does card memory hold what the repair reads.
line_addr_t repair_lines[$];
line_addr_t repair_copies[$];
int repair_copy_slots[$];

function automatic bit [127:0] repair_slot(int number, int bucket, int slot);
  line_data_t data;
  data = u_mem.peek(line_of(setups[number].base) + line_addr_t'(bucket));
  return setups[number].mode ? 128'(data[64*slot+:64]) : data[128*slot+:128];
endfunction

function automatic void repair_expect(int number);
  foreach (pending[id]) if (pending[id].table_number == number) return;
  for (int i = 0; i < SCH_REG_MOVE_LOG_LINES; i++) begin
    line_addr_t line;
    line_data_t log;
    line = line_of(MOVE_LOG_BASE) + line_addr_t'(i);
    log  = u_mem.peek(line);
    if (!log[0] || int'(log[13:8]) != number) continue;
    repair_lines.push_back(line);
    for (int n = 0; n + 1 < int'(log[19:16]) && n < 8; n++) begin
      int bucket[2];
      int slot[2];
      bit [127:0] content[2];
      for (int k = 0; k < 2; k++) begin
        bucket[k]  = int'(log[64+48*(n+k)+:30]);
        slot[k]    = int'(log[64+48*(n+k)+32+:3]);
        content[k] = repair_slot(number, bucket[k], slot[k]);
      end
      if (content[0] != 0 && content[0] == content[1]) begin
        repair_copies.push_back(line_of(setups[number].base) + line_addr_t'(bucket[0]));
        repair_copy_slots.push_back(slot[0]);
      end
    end
  end
endfunction

function automatic void repair_check(int number);
  foreach (repair_lines[i]) begin
    if (u_mem.peek(repair_lines[i]) & line_data_t'(1))
      dv_error($sformatf("table %0d ready with log line %0h still VALID", number, repair_lines[i]));
    else cover_hit("table.repair.log_line");
  end
  foreach (repair_copies[i]) begin
    line_data_t data;
    bit [127:0] content;
    data = u_mem.peek(repair_copies[i]);
    content = setups[number].mode ? 128'(data[64*repair_copy_slots[i]+:64]) :
        data[128*repair_copy_slots[i]+:128];
    if (content != 0)
      dv_error($sformatf("table %0d: repair left the copy in line %0h slot %0d", number,
                         repair_copies[i], repair_copy_slots[i]));
    else cover_hit("table.repair.copy_cleared");
  end
endfunction

// Program and enable a queue
task automatic enable_queue(int queue, int sq_size_log2 = SQ_LOG2, int cq_size_log2 = CQ_LOG2,
                            bit [31:0] coal = 32'h0040_0004);
  bit [47:0] sq;
  bit [47:0] cq;
  sq = sq_base(queue);
  cq = cq_base(queue);
  sq_log2[queue] = sq_size_log2;
  cq_log2[queue] = cq_size_log2;
  for (int i = 0; i < (1 << cq_size_log2) / 4; i++) u_mem.backdoor_write(line_of(cq) + 42'(i), '0);
  u_reg.write_expect(qreg(queue, SCH_REG_Q_SQ_BASE_LO), sq[31:0]);
  u_reg.write_expect(qreg(queue, SCH_REG_Q_SQ_BASE_HI), {16'h0, sq[47:32]});
  u_reg.write_expect(qreg(queue, SCH_REG_Q_CQ_BASE_LO), cq[31:0]);
  u_reg.write_expect(qreg(queue, SCH_REG_Q_CQ_BASE_HI), {16'h0, cq[47:32]});
  u_reg.write_expect(qreg(queue, SCH_REG_Q_SIZE), 32'(sq_size_log2) | (32'(cq_size_log2) << 8));
  u_reg.write_expect(qreg(queue, SCH_REG_Q_COAL), coal);
  u_reg.write_expect(qreg(queue, SCH_REG_Q_CTRL), 32'h1);
  sq_tail[queue] = 0;
  cq_head[queue] = 0;
  cq_phase[queue] = 1;
  outstanding[queue] = 0;
  completed[queue] = 0;
  queue_on[queue] = 1;
endtask

// Place one command in a queue's SQ; ring() publishes it
task automatic submit(int queue, bit [7:0] op, int number, int length, bit [511:0] key,
                      bit [63:0] value, bit fence = 0, output bit [31:0] id);
  bit [1023:0] command;
  bit [41:0] line;
  sch_expect exp;
  while (outstanding[queue] >= (1 << sq_log2[queue]) - 1) @(posedge clk);
  id = next_id;
  next_id++;
  exp = new();
  exp.queue = queue;
  exp.table_number = number;
  exp.id = id;
  exp.op = op;
  exp.slot = 16'(sq_tail[queue]);
  if (number < TABLES && models[number] != null) models[number].apply(op, length, key, value, exp);
  pending[id] = exp;

  command = '0;
  command[7:0] = op;
  command[8] = fence;
  command[23:16] = 8'(number);
  command[31:24] = 8'(length);
  command[63:32] = id;
  command[127:64] = value;
  for (int b = 0; b < length && b < 64; b++) command[512+8*b+:8] = key[8*b+:8];
  line = line_of(sq_base(queue)) + 42'(2 * sq_tail[queue]);
  u_mem.backdoor_write(line, command[511:0]);
  u_mem.backdoor_write(line + 1, command[1023:512]);
  sq_tail[queue] = (sq_tail[queue] + 1) % (1 << sq_log2[queue]);
  if (fence && outstanding[queue] != 0) cover_fence_open[id] = 1;
  cover_cmd_key[id] = key[63:0];
  cover_cmd_length[id] = length;
  cover_cmd_sent[id] = cycle;
  outstanding[queue]++;
  cover_unrung[queue]++;
endtask

task automatic ring(int queue);
  cover_unrung[queue] = 0;
  u_reg.write_expect(qreg(queue, SCH_REG_Q_SQ_TAIL), 32'(sq_tail[queue]));
endtask

// Check one CQ entry against its expectation
function automatic void check_entry(int queue, bit [127:0] entry);
  bit [31:0] id;
  bit [7:0] status;
  bit [3:0] kicks;
  bit [15:0] slot;
  bit [63:0] result;
  sch_expect exp;
  id = entry[31:0];
  status = entry[39:32];
  kicks = entry[47:44];
  slot = entry[63:48];
  result = entry[127:64];
  if (!pending.exists(id)) begin
    dv_error($sformatf(
             "queue %0d: completion for unknown command id 0x%0h status %s",
             queue,
             id,
             status_name(
                 status
             )
             ));
    return;
  end
  exp = pending[id];
  pending.delete(id);
  completion_log.push_back(id);
  last_status[id] = status;
  last_kicks[id]  = kicks;
  last_result[id] = result;
  if (exp.queue != queue)
    dv_error($sformatf("id 0x%0h completed on queue %0d, sent on %0d", id, queue, exp.queue));
  if (slot != exp.slot)
    dv_error($sformatf("id 0x%0h: SQ slot %0d, expected %0d", id, slot, exp.slot));
  if (status > 8'h3F || !exp.allowed[status[5:0]]) begin
    dv_error($sformatf(
             "id 0x%0h op %0d table %0d key %s: status %s, allowed mask 0x%0h",
             id,
             exp.op,
             exp.table_number,
             exp.key,
             status_name(
                 status
             ),
             exp.allowed
             ));
    return;
  end
  if (status == ST_INSERTED) begin
    if (int'(kicks) > exp.kick_limit)
      dv_error($sformatf("id 0x%0h: %0d kicks over limit %0d", id, kicks, exp.kick_limit));
  end else if (kicks != 0) begin
    dv_error($sformatf("id 0x%0h: kicks %0d with status %s", id, kicks, status_name(status)));
  end
  cover_completion(queue, id, exp.table_number, exp.op, status, kicks, slot);
  if (host_word.exists(
          exp.key
      ) && status inside {ST_FOUND, ST_EXISTS, ST_UPDATED, ST_DELETED}) begin
    if (!lines.was(host_word[exp.key], result))
      dv_error($sformatf(
               "id 0x%0h key %s: result %0h was never the host-updated value", id, exp.key, result
               ));
  end else if (exp.check_result && result != exp.result) begin
    dv_error(
        $sformatf(
        "id 0x%0h op %0d key %s: result %0h, expected %0h", id, exp.op, exp.key, result, exp.result
        ));
  end
endfunction

// Take every CQ entry of a queue whose phase is current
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
    if (!entry[40]) cover_hit("queue.cq_wrap");
    taken++;
    outstanding[queue]--;
    completed[queue]++;
    cq_head[queue]++;
    if (cq_head[queue] == (1 << cq_log2[queue])) begin
      cq_head[queue]  = 0;
      cq_phase[queue] = !cq_phase[queue];
    end
  end
endtask

// Poll every queue's CQ and release what was taken
task automatic poll_queues();
  int taken;
  forever begin
    repeat (4) @(posedge clk);
    if (!poll_on || !rst_n) continue;
    for (int q = 0; q < QUEUES; q++) begin
      if (!poll_on || !rst_n || !queue_on[q] || hold_cq[q]) continue;
      drain_cq(q, taken);
      if (taken != 0) begin
        last_progress = cycle;
        u_reg.write_expect(qreg(q, SCH_REG_Q_CQ_HEAD), 32'(cq_head[q]));
      end
    end
  end
endtask

// Wait until every command has completed, or no progress for a while
task automatic wait_idle(int unsigned timeout, output bit ok);
  last_progress = cycle;
  while (pending.size() != 0 && cycle - last_progress < longint'(timeout)) @(posedge clk);
  ok = (pending.size() == 0);
  if (!ok) begin
    int shown;
    shown = 0;
    dv_error($sformatf("%0d commands not completed after %0d idle cycles", pending.size(), timeout
             ));
    foreach (pending[id]) begin
      if (shown < 8)
        $display(
            "  pending id 0x%0h queue %0d op %0d table %0d key %s",
            id,
            pending[id].queue,
            pending[id].op,
            pending[id].table_number,
            pending[id].key
        );
      shown++;
    end
  end
endtask

// Read and pop the error log
task automatic read_errlog(ref bit [63:0] records[$]);
  bit [31:0] low;
  bit [31:0] high;
  bit [ 1:0] resp;
  records.delete();
  for (int i = 0; i < 40; i++) begin
    u_reg.read(SCH_REG_ERRLOG_INFO_HI, high, resp);
    if (!high[SCH_REG_ERRLOG_VALID]) break;
    u_reg.read(SCH_REG_ERRLOG_INFO_LO, low, resp);
    records.push_back({high, low});
    cover_error_record({high, low});
    u_reg.write_expect(SCH_REG_ERRLOG_POP, 32'h0);
  end
endtask

function automatic bit has_record(bit [63:0] records[$], bit [3:0] unit, bit [7:0] code,
                                  bit [47:0] info);
  foreach (records[i]) begin
    if (records[i][59:56] == unit && records[i][55:48] == code && records[i][47:0] == info)
      return 1;
  end
  return 0;
endfunction

// Write the dump, table setup and model for the memory checker
task automatic write_dump(string name);
  string dir;
  int fd;
  int count;
  if (!$value$plusargs("DUMP_DIR=%s", dir)) begin
    $display("  no +DUMP_DIR given, memory dump of %s skipped", name);
    return;
  end
  u_mem.dump({dir, "/", name, ".mem"}, count);
  fd = $fopen({dir, "/", name, ".setup"}, "w");
  if (fd == 0) begin
    dv_error($sformatf("cannot write %s/%s.setup", dir, name));
    return;
  end
  for (int t = 0; t < TABLES; t++) begin
    if (!table_used[t]) continue;
    $fdisplay(fd, "table %0d %0d %0d %08h %08h %012h %012h %0d", t, setups[t].mode, setups[t].log2,
              setups[t].seed1, setups[t].seed2, setups[t].base, setups[t].stash, table_repaired[t]);
  end
  $fclose(fd);
  fd = $fopen({dir, "/", name, ".model"}, "w");
  for (int t = 0; t < TABLES; t++) if (table_used[t] && models[t] != null) models[t].write(fd);
  for (int t = 0; t < TABLES; t++) if (table_used[t] && stash_models[t] != null) stash_models[t].write(fd);
  $fclose(fd);
  $display("  dumped %0d card lines to %s/%s.mem", count, dir, name);
endtask
