// Claims beside a busy error-log merge and behind held host responses

localparam int MERGE_STORES = 26;
localparam int MERGE_FILLS = 1;
localparam int MERGE_REFUSED = 2;
localparam int MERGE_FILL_LEAD = 40;
localparam bit [47:0] MERGE_STORE_BASE = SCRATCH + 48'h1000;
localparam bit [47:0] MERGE_FILL_BASE = SCRATCH + 48'h2000;

localparam int STALL_LOADS = 8;
localparam int STALL_STORES = 8;
localparam int STALL_FAR = 8;
localparam int STALL_CYCLES = 4000;
localparam int STALL_STAGE_CYCLES = 1000;
localparam bit [47:0] STALL_BASE = SCRATCH + 48'h3000;

// Claim answer bound after the last waited-for response, L + 544
localparam int CLAIM_LATENCY = 120;
localparam int CLAIM_ANSWER_LIMIT = CLAIM_LATENCY + 544;

// A later load with R held is outside the conditions of that bound, so the
// later-held case keeps a bound of four cycles, one single-line host request
// at the model's longest latency (2L + 256) and the register answer.
localparam int STALL_ANSWER_LIMIT = 4 + 2 * 400 + 256 + 16;

int merge_done;
bit stall_watch_on;
int stall_ar;
int stall_aw;
int stall_far_req;
int stall_r;
int stall_b;
int stall_far_rsp;
longint stall_last_r;
longint stall_last_b;
longint stall_claim_at;

function automatic bit [59:0] merge_key(bit [3:0] unit, bit [7:0] code, bit [47:0] info);
  return {unit, code, info};
endfunction

// Compare the log with the expected records as a multiset
task automatic merge_check_log(string what, bit [59:0] expected[$]);
  bit [63:0] records[$];
  bit [59:0] left[$];
  bit [31:0] overflow;
  bit [1:0] resp;
  int errors;
  int waited;

  // Read until every expected record is in, because a lost line's record
  // can reach the log after the enable is answered
  records.delete();
  waited = 0;
  while (records.size() < expected.size() && waited < 3000) begin
    bit [63:0] more[$];
    read_errlog(more);
    foreach (more[i]) records.push_back(more[i]);
    if (records.size() < expected.size()) begin
      repeat (50) @(posedge clk);
      waited += 50;
    end
  end
  plan_show_records(records);
  left = expected;
  errors = 0;
  foreach (records[i]) begin
    int found[$];
    found = left.find_first_index(k) with (k == records[i][59:0]);
    if (found.size() != 0) begin
      left.delete(found[0]);
      continue;
    end
    dv_error($sformatf("%s: unexpected record unit %0d code %02h info %0h", what,
                       records[i][59:56], records[i][55:48], records[i][47:0]));
    errors++;
  end
  foreach (left[i]) begin
    dv_error($sformatf("%s: missing record unit %0d code %02h info %0h", what, left[i][59:56],
                       left[i][55:48], left[i][47:0]));
    errors++;
  end
  u_reg.read(SCH_REG_ERRLOG_OVERFLOW, overflow, resp);
  if (overflow != 0) dv_error($sformatf("%s: ERRLOG_OVERFLOW reads %0d", what, overflow));
  else if (errors == 0) $display("  %s: %0d records as expected", what, records.size());
endtask

task automatic merge_store(int index, line_data_t data);
  bit [1:0] resp;
  u_host.store(MERGE_STORE_BASE + 48'(64 * index), 8'(120 + index), data, '1, resp);
  if (resp != RESP_CODE_SLVERR)
    dv_error($sformatf("merge store %0d: BRESP %0d, expected SLVERR", index, resp));
  merge_done++;
endtask

task automatic merge_fill(int index);
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;
  u_host.load(MERGE_FILL_BASE + 48'(64 * index), 8'(160 + index), data, resp, poison);
  if (resp != RESP_CODE_SLVERR || poison)
    dv_error($sformatf("merge fill %0d: RRESP %0d RUSER %0d, expected SLVERR", index, resp,
                       poison));
  merge_done++;
endtask

task automatic merge_refused(bit [47:0] addr, int index);
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;
  u_host.load(addr, 8'(170 + index), data, resp, poison);
  if (resp != RESP_CODE_SLVERR || poison || data != '0)
    dv_error($sformatf("refused load of %0h: RRESP %0d RUSER %0d, expected SLVERR and zero data",
                       addr, resp, poison));
  merge_done++;
endtask

// Claim a region whose line rewrite is released in the middle of a burst of
// records from other sources, and lose the line when asked. A queue enable
// claims the SQ and CQ of the queue, a first table enable the move log.
task automatic merge_case(string what, bit log_region, int queue, bit lose, sch_case_key keys[$]);
  line_data_t store_data[MERGE_STORES];
  bit [59:0] expected[$];
  bit [63:0] records[$];
  bit [47:0] lost_addr;
  bit [47:0] refused_addr;
  bit [15:0] enable_reg;
  bit [31:0] value;
  bit [1:0] resp;
  int total;
  int waited;
  bit held;
  $display("  %s", what);
  if (log_region) begin
    lost_addr = MOVE_LOG_BASE;
    refused_addr = MOVE_LOG_BASE + 48'h40;
    enable_reg = tctl(0, SCH_REG_TCTL_CTRL);
    program_table(0);
  end else begin
    claim_program_queue(queue);
    lost_addr = cq_base(queue);
    refused_addr = sq_base(queue);
    enable_reg = qreg(queue, SCH_REG_Q_CTRL);
  end

  // Leave the rewrite of the region line held and empty the log
  read_errlog(records);
  claim_failed_store(what, lost_addr, held);
  read_errlog(records);
  if (records.size() != 1 || !has_record(records, OPEN_UNIT_FAU, OPEN_WRITE_SLVERR, lost_addr))
    dv_error($sformatf("%s: %0d records after the failed store, expected one WRITE_SLVERR", what,
                       records.size()));

  // Arm the other sources, at a fixed latency so that every held write is due
  // when it is released
  u_mem.set_latency(60, 60);
  for (int i = 0; i < MERGE_STORES; i++) begin
    line_addr_t line;
    line = line_of(MERGE_STORE_BASE) + line_addr_t'(i);
    for (int w = 0; w < 16; w++) store_data[i][32*w+:32] = $urandom;
    u_mem.hold_writes(line, 1);
    u_mem.inject_wr_slverr(line, 1);
  end
  for (int j = 0; j < MERGE_FILLS; j++) begin
    line_addr_t line;
    line = line_of(MERGE_FILL_BASE) + line_addr_t'(j);
    u_mem.inject_rd_slverr(line, 1);
    u_mem.hold_reads(line, 1);
  end

  // Start the claim, then the stores and fills behind it
  claim_write_start(enable_reg);
  repeat (100) @(posedge clk);
  merge_done = 0;
  for (int i = 0; i < MERGE_STORES; i++) begin
    fork
      automatic int index = i;
      merge_store(index, store_data[index]);
    join_none
  end
  for (int j = 0; j < MERGE_FILLS; j++) begin
    fork
      automatic int index = j;
      merge_fill(index);
    join_none
  end

  // Wait until every write and fill is held in the memory model and due
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
    total = 0;
    for (int i = 0; i < MERGE_STORES; i++)
      if (u_mem.held_writes(line_of(MERGE_STORE_BASE) + line_addr_t'(i)) != 0) total++;
    for (int j = 0; j < MERGE_FILLS; j++)
      if (u_mem.held_reads(line_of(MERGE_FILL_BASE) + line_addr_t'(j)) != 0) total++;
  end while (total < MERGE_STORES + MERGE_FILLS && waited < 3000);
  if (total < MERGE_STORES + MERGE_FILLS)
    dv_error($sformatf("%s: only %0d of %0d writes and fills held", what, total,
                       MERGE_STORES + MERGE_FILLS));
  else $display("  %s: %0d store writes and %0d fills held", what, MERGE_STORES, MERGE_FILLS);
  repeat (100) @(posedge clk);
  if (claim_answered) dv_error($sformatf("%s: enable answered with the line rewrite held", what));

  // Let the fills fail first, so that their records have left the scheduler
  // before the lost line's record, which then waits in the merge itself
  for (int j = 0; j < MERGE_FILLS; j++)
    u_mem.release_reads(line_of(MERGE_FILL_BASE) + line_addr_t'(j));
  repeat (MERGE_FILL_LEAD) @(posedge clk);

  // Release the rewrite and the failing writes together. The rewrite has
  // waited longest, so the memory model serves it first on its port.
  if (lose) u_mem.inject_wr_slverr(line_of(lost_addr), 1);
  u_mem.release_writes(line_of(lost_addr));
  for (int i = 0; i < MERGE_STORES; i++)
    u_mem.release_writes(line_of(MERGE_STORE_BASE) + line_addr_t'(i));
  for (int k = 0; k < MERGE_REFUSED; k++) begin
    fork
      automatic int index = k;
      merge_refused(refused_addr + 48'(64 * index), index);
    join_none
  end

  // Check the answer of the enable
  claim_write_wait(what, 5000);
  if (claim_resp != (lose ? RESP_CODE_SLVERR : 2'b00))
    dv_error($sformatf("%s: enable got %0d, expected %s", what, claim_resp,
                       lose ? "SLVERR" : "OKAY"));
  else begin
    $display("  %s: enable answered %s", what, lose ? "SLVERR" : "OKAY");
    if (lose && log_region) cover_hit("claim.lost_busy_merge");
  end
  waited = 0;
  while (merge_done < MERGE_STORES + MERGE_FILLS + MERGE_REFUSED && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (merge_done < MERGE_STORES + MERGE_FILLS + MERGE_REFUSED)
    dv_error($sformatf("%s: %0d host requests not answered", what,
                       MERGE_STORES + MERGE_FILLS + MERGE_REFUSED - merge_done));
  u_mem.set_latency(60, 400);

  // Check the records of every source
  for (int i = 0; i < MERGE_STORES; i++)
    expected.push_back(merge_key(OPEN_UNIT_FAU, OPEN_WRITE_SLVERR, MERGE_STORE_BASE + 48'(64 * i)));
  for (int j = 0; j < MERGE_FILLS; j++)
    expected.push_back(merge_key(OPEN_UNIT_FAU, OPEN_FILL_SLVERR, MERGE_FILL_BASE + 48'(64 * j)));
  for (int k = 0; k < MERGE_REFUSED; k++)
    expected.push_back(merge_key(OPEN_UNIT_FAU, OPEN_HOST_REGION, refused_addr + 48'(64 * k)));
  if (lose) begin
    expected.push_back(merge_key(OPEN_UNIT_FAU, OPEN_WRITE_SLVERR, lost_addr));
    expected.push_back(merge_key(OPEN_UNIT_FAU, OPEN_LINE_LOST, lost_addr));
  end
  merge_check_log(what, expected);

  // Loads return what the failed stores left in the buffer
  for (int i = 0; i < MERGE_STORES; i++) begin
    bit [511:0] data;
    bit poisoned;
    u_host.load(MERGE_STORE_BASE + 48'(64 * i), 8'd119, data, resp, poisoned);
    if (resp != 2'b00 || poisoned || data != store_data[i])
      dv_error($sformatf("%s: load of store line %0d got RRESP %0d, data %s", what, i, resp,
                         data == store_data[i] ? "as stored" : "not as stored"));
  end

  // A lost line leaves the region unclaimed until it is written again
  u_reg.read(enable_reg, value, resp);
  if (value[0] != !lose)
    dv_error($sformatf("%s: ENABLE reads %0d after the enable", what, value[0]));
  if (lose) begin
    u_host.store(lost_addr, 8'd118, '0, '1, resp);
    if (resp != 2'b00) dv_error($sformatf("%s: store of the lost line got BRESP %0d", what, resp));
  end
  if (log_region) begin
    if (lose) u_reg.write_expect(enable_reg, 32'h1);
    claim_wait_ready(0);
    table_used[0] = 1;
    models[0] = new(0, setups[0].mode, 8);
    enable_queue(queue);
  end else begin
    if (lose) u_reg.write_expect(enable_reg, 32'h1);
    claim_queue_on(queue);
  end
  claim_traffic(queue, keys);
endtask

task automatic test_claim_busy_merge();
  sch_case_key keys[$];
  start_test("claim_busy_merge");
  keys_of("ops", 0, keys);
  merge_case("move log line lost beside a busy merge", 1, 6, 1, keys);
  merge_case("queue 7, CQ line lost beside a busy merge", 0, 7, 1, keys);
  merge_case("queue 8, no line lost beside a busy merge", 0, 8, 0, keys);

  // Free the move log and claim it again without a loss
  u_reg.write_expect(tctl(0, SCH_REG_TCTL_CTRL), 32'h0);
  wait_table_empty(0);
  merge_case("move log, no line lost beside a busy merge", 1, 10, 0, keys);
  u_mem.end_holds();
  end_test("claim_busy_merge");
endtask

// Count host transfers, sampled between edges
task automatic stall_watch();
  stall_ar = 0;
  stall_aw = 0;
  stall_far_req = 0;
  stall_r = 0;
  stall_b = 0;
  stall_far_rsp = 0;
  stall_last_r = -1;
  stall_last_b = -1;
  stall_claim_at = -1;
  while (stall_watch_on) begin
    @(negedge clk);
    if (s_axi_arvalid && s_axi_arready) stall_ar++;
    if (s_axi_awvalid && s_axi_awready) stall_aw++;
    if (far_req_valid && far_req_ready) stall_far_req++;
    if (s_axi_rvalid && s_axi_rready && s_axi_rlast) begin
      stall_r++;
      stall_last_r = cycle;
    end
    if (s_axi_bvalid && s_axi_bready) begin
      stall_b++;
      stall_last_b = cycle;
    end
    if (far_rsp_valid && far_rsp_ready && far_rsp_last) stall_far_rsp++;
    if (s_axil_bvalid && s_axil_bready && stall_claim_at < 0 && !claim_answered)
      stall_claim_at = cycle;
  end
endtask

task automatic stall_load(int index, line_data_t expected);
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;
  u_host.load(STALL_BASE + 48'(64 * index), 8'(130 + index), data, resp, poison);
  if (resp != 2'b00 || poison || data != expected)
    dv_error($sformatf("held load %0d: RRESP %0d RUSER %0d, data %s", index, resp, poison,
                       data == expected ? "as in card memory" : "differs from card memory"));
endtask

task automatic stall_store(int index, line_data_t data);
  bit [1:0] resp;
  u_host.store(STALL_BASE + 48'(64 * (STALL_LOADS + index)), 8'(140 + index), data, '1, resp);
  if (resp != 2'b00) dv_error($sformatf("held store %0d: BRESP %0d", index, resp));
endtask

task automatic stall_far_add(int index, bit [63:0] old);
  far_beat_t beats[$];
  bit [47:0] addr;
  addr = STALL_BASE + 48'(64 * (STALL_LOADS + STALL_STORES + index));
  u_host.far(6'(20 + index), FAR_FAA64, addr, '0, '0, 128'(index + 1), beats);
  plan_far_check($sformatf("held FAA64 %0d", index), beats, FAR_OK, 1, 1, 512'(old));
endtask

// Wait some cycles and check that the enable is still waiting
task automatic stall_expect_waiting(int cycles, string stage);
  for (int c = 0; c < cycles; c++) begin
    @(posedge clk);
    if (c % 1000 == 999) $display("  %s: %0d cycles, enable waiting", stage, c + 1);
  end
  if (claim_answered || stall_claim_at >= 0)
    dv_error($sformatf("enable answered while %s", stage));
endtask

task automatic stall_wait_count(ref int count, input int target, string what);
  int waited;
  waited = 0;
  while (count < target && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (count < target) dv_error($sformatf("%0d of %0d %s", count, target, what));
endtask

task automatic test_claim_held_responses();
  sch_case_key keys[$];
  line_data_t loads[STALL_LOADS];
  line_data_t stores[STALL_STORES];
  bit [63:0] olds[STALL_FAR];
  bit [47:0] cq0;
  bit [1:0] resp;
  int unsigned reg_timeout;
  int queue;
  longint last;
  start_test("claim_held_responses");
  keys_of("ops", 0, keys);

  // Fix the memory latency, which the answer bound assumes
  u_mem.set_latency(CLAIM_LATENCY, CLAIM_LATENCY);
  $display("  memory latency %0d cycles, answer limit %0d cycles", CLAIM_LATENCY,
           CLAIM_ANSWER_LIMIT);
  enable_table(0);
  queue = 9;
  claim_program_queue(queue);
  cq0 = cq_base(queue);

  // Make CQ line 0 resident, so the drain has a line to drop
  u_host.store(cq0, 8'd129, '0, '1, resp);
  if (resp != 2'b00) dv_error($sformatf("store to CQ line 0: BRESP %0d", resp));

  // Place the lines of the held requests
  for (int i = 0; i < STALL_LOADS; i++) begin
    for (int w = 0; w < 16; w++) loads[i][32*w+:32] = $urandom;
    u_mem.backdoor_write(line_of(STALL_BASE) + line_addr_t'(i), loads[i]);
  end
  for (int i = 0; i < STALL_STORES; i++) for (int w = 0; w < 16; w++) stores[i][32*w+:32] = $urandom;
  for (int i = 0; i < STALL_FAR; i++) begin
    line_data_t line;
    for (int w = 0; w < 16; w++) line[32*w+:32] = $urandom;
    olds[i] = line[63:0];
    u_mem.backdoor_write(line_of(STALL_BASE) + line_addr_t'(STALL_LOADS + STALL_STORES + i), line);
  end

  // Hold every response channel and send the requests
  u_host.hold_b = 1;
  u_host.hold_r = 1;
  u_host.hold_far = 1;
  stall_watch_on = 1;
  fork
    stall_watch();
  join_none
  repeat (2) @(posedge clk);
  for (int i = 0; i < STALL_LOADS; i++) begin
    fork
      automatic int index = i;
      stall_load(index, loads[index]);
    join_none
  end
  for (int i = 0; i < STALL_STORES; i++) begin
    fork
      automatic int index = i;
      stall_store(index, stores[index]);
    join_none
  end
  for (int i = 0; i < STALL_FAR; i++) begin
    fork
      automatic int index = i;
      stall_far_add(index, olds[index]);
    join_none
  end
  stall_wait_count(stall_ar, STALL_LOADS, "loads accepted");
  stall_wait_count(stall_aw, STALL_STORES, "stores accepted");
  stall_wait_count(stall_far_req, STALL_FAR, "far requests accepted");
  $display("  %0d loads, %0d stores and %0d FAA64 accepted, responses held", stall_ar, stall_aw,
           stall_far_req);

  // Claim, and keep the responses held for long
  reg_timeout = u_reg.timeout;
  u_reg.timeout = 20000;
  claim_write_start(qreg(queue, SCH_REG_Q_CTRL));
  stall_expect_waiting(STALL_CYCLES, "all responses held");
  if (stall_r + stall_b + stall_far_rsp != 0) dv_error("a response was taken while held");

  // Let the far responses go, then R, then B
  u_host.hold_far = 0;
  stall_wait_count(stall_far_rsp, STALL_FAR, "far responses");
  stall_expect_waiting(STALL_STAGE_CYCLES, "R and B are held");
  u_host.hold_r = 0;
  stall_wait_count(stall_r, STALL_LOADS, "load responses");
  stall_expect_waiting(STALL_STAGE_CYCLES, "B is held");
  u_host.hold_b = 0;
  stall_wait_count(stall_b, STALL_STORES, "store responses");
  claim_write_wait("held responses", CLAIM_ANSWER_LIMIT + 1000);
  stall_watch_on = 0;
  u_reg.timeout = reg_timeout;

  // The answer follows the last earlier response, within the bound
  last = stall_last_b > stall_last_r ? stall_last_b : stall_last_r;
  if (stall_claim_at < 0) dv_error("no answer of the enable seen at the register port");
  else if (stall_claim_at <= last)
    dv_error($sformatf("enable answered %0d cycles before the last host response",
                       last - stall_claim_at));
  else if (stall_claim_at - last > CLAIM_ANSWER_LIMIT)
    dv_error($sformatf("enable answered %0d cycles after the last host response, limit %0d",
                       stall_claim_at - last, CLAIM_ANSWER_LIMIT));
  else begin
    $display("  enable answered %0d cycles after the last host response", stall_claim_at - last);
    cover_hit("claim.after_held_responses");
  end
  if (claim_resp != 2'b00) dv_error($sformatf("enable got %0d, expected OKAY", claim_resp));

  // Check what the held stores and atomics left
  for (int i = 0; i < STALL_STORES; i++)
    if (u_mem.peek(line_of(STALL_BASE) + line_addr_t'(STALL_LOADS + i)) != stores[i])
      dv_error($sformatf("held store %0d not in card memory", i));
  for (int i = 0; i < STALL_FAR; i++) begin
    bit [511:0] data;
    bit poison;
    u_host.load(STALL_BASE + 48'(64 * (STALL_LOADS + STALL_STORES + i)), 8'd128, data, resp, poison);
    if (resp != 2'b00 || poison || data[63:0] != olds[i] + 64'(i + 1))
      dv_error($sformatf("FAA64 %0d: word holds %0h, expected %0h", i, data[63:0],
                         olds[i] + 64'(i + 1)));
  end
  claim_queue_on(queue);
  claim_traffic(queue, keys);
  end_test("claim_held_responses");
endtask

// Loads accepted after a queue enable began, with R held, must not delay
// its answer once the earlier store is answered
task automatic test_claim_later_held();
  sch_case_key keys[$];
  line_data_t loads[STALL_LOADS];
  line_data_t early;
  line_addr_t early_line;
  bit [1:0] early_resp;
  bit early_done;
  int unsigned reg_timeout;
  int queue;
  int waited;
  start_test("claim_later_held");
  keys_of("ops", 0, keys);
  enable_table(0);
  queue = 11;
  claim_program_queue(queue);
  for (int i = 0; i < STALL_LOADS; i++) begin
    for (int w = 0; w < 16; w++) loads[i][32*w+:32] = $urandom;
    u_mem.backdoor_write(line_of(STALL_BASE) + line_addr_t'(i), loads[i]);
  end
  for (int w = 0; w < 16; w++) early[32*w+:32] = $urandom;
  early_line = line_of(STALL_BASE) + line_addr_t'(STALL_LOADS);

  // An earlier store whose write the memory model holds
  u_mem.hold_writes(early_line, 1);
  early_done = 0;
  fork
    begin
      u_host.store({early_line, 6'h0}, 8'd150, early, '1, early_resp);
      early_done = 1;
    end
  join_none
  waited = 0;
  while (u_mem.held_writes(early_line) == 0 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (u_mem.held_writes(early_line) == 0) dv_error("the earlier store's write was not held");

  // Enable, then send loads with R held
  stall_watch_on = 1;
  fork
    stall_watch();
  join_none
  reg_timeout = u_reg.timeout;
  u_reg.timeout = 20000;
  claim_write_start(qreg(queue, SCH_REG_Q_CTRL));
  repeat (100) @(posedge clk);
  u_host.hold_r = 1;
  for (int i = 0; i < STALL_LOADS; i++) begin
    fork
      automatic int index = i;
      stall_load(index, loads[index]);
    join_none
  end
  stall_wait_count(stall_ar, STALL_LOADS, "later loads accepted");
  $display("  %0d later loads accepted with R held", stall_ar);
  stall_expect_waiting(STALL_STAGE_CYCLES, "the earlier store waits for its write");

  // Answer the earlier store and keep R held
  u_mem.release_writes(early_line);
  stall_wait_count(stall_b, 1, "earlier store answered");
  waited = 0;
  while (!claim_answered && waited < STALL_CYCLES) begin
    @(posedge clk);
    waited++;
  end
  if (stall_r != 0) dv_error("a load response was taken while R was held");
  if (!claim_answered || stall_claim_at < 0)
    dv_error($sformatf("enable not answered %0d cycles after the earlier store, with later loads held",
                       waited));
  else if (stall_claim_at - stall_last_b > STALL_ANSWER_LIMIT)
    dv_error($sformatf("enable answered %0d cycles after the earlier store, limit %0d",
                       stall_claim_at - stall_last_b, STALL_ANSWER_LIMIT));
  else $display("  enable answered %0d cycles after the earlier store, later loads still held",
                stall_claim_at - stall_last_b);

  // Let the loads go
  u_host.hold_r = 0;
  stall_wait_count(stall_r, STALL_LOADS, "load responses");
  claim_write_wait("later loads", 1000);
  stall_watch_on = 0;
  u_reg.timeout = reg_timeout;
  if (!early_done || early_resp != 2'b00)
    dv_error($sformatf("earlier store: BRESP %0d", early_resp));
  if (u_mem.peek(early_line) != early) dv_error("earlier store not in card memory");
  if (claim_resp != 2'b00) dv_error($sformatf("enable got %0d, expected OKAY", claim_resp));
  claim_queue_on(queue);
  claim_traffic(queue, keys);
  end_test("claim_later_held");
endtask
