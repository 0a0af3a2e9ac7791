// Port edge cases

localparam bit [47:0] OPEN_LINES = SCRATCH + 48'h1000;
localparam bit [47:0] LEAD_LINES = SCRATCH + 48'h2000;
localparam int SPACE_QUIET = 500;

// Reset with one request open
task automatic reset_open_case(int kind);
  string names[3];
  line_addr_t line;
  line_data_t original;
  line_data_t stored;
  line_data_t left;
  int waited;
  names = '{"host load", "host store", "far CAS64"};
  line = line_of(OPEN_LINES) + line_addr_t'(kind);
  original = {16{$urandom}};
  stored = {16{$urandom}};
  u_mem.backdoor_write(line, original);
  if (kind == 1) u_mem.hold_writes(line);
  else u_mem.hold_reads(line);

  // Start the request
  fork
    begin
      bit [511:0] data;
      bit [1:0] resp;
      bit poison;
      far_beat_t beats[$];
      case (kind)
        0: u_host.load({line, 6'h0}, 8'd40, data, resp, poison);
        1: u_host.store({line, 6'h0}, 8'd41, stored, '1, resp);
        default:
        u_host.far(6'd40, FAR_CAS64, {line, 6'h0}, '0, {64'h0, original[63:0]},
                   {64'h0, stored[63:0]}, beats);
      endcase
    end
  join_none

  // Wait until card memory holds its access
  waited = 0;
  while ((kind == 1 ? u_mem.held_writes(line) : u_mem.held_reads(line)) == 0 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if ((kind == 1 ? u_mem.held_writes(line) : u_mem.held_reads(line)) == 0)
    dv_error($sformatf("%s never reached card memory", names[kind]));
  repeat (20) @(posedge clk);
  $display("  reset with a %s open", names[kind]);

  // Cut it with a reset
  @(negedge clk);
  rst_n = 0;
  u_host.abort();
  u_reg.abort();
  repeat (5) @(posedge clk);
  u_host.flush();
  u_mem.end_holds();
  pending.delete();
  for (int q = 0; q < QUEUES; q++) begin
    outstanding[q] = 0;
    queue_on[q] = 0;
  end
  @(negedge clk);
  rst_n = 1;
  first_cycle_accesses();

  // Check that the cut request got no response and left either line value
  repeat (500) @(posedge clk);
  if (u_host.read_beats.exists(40) && u_host.read_beats[40].size() != 0)
    dv_error("the cut load was answered after the reset");
  if (u_host.write_resps.exists(41) && u_host.write_resps[41].size() != 0)
    dv_error("the cut store was answered after the reset");
  if (u_host.far_beats.exists(40) && u_host.far_beats[40].size() != 0)
    dv_error("the cut far request was answered after the reset");
  left = u_mem.peek(line);
  case (kind)
    0: if (left != original) dv_error("line of the cut load changed");
    1: if (left != original && left != stored) dv_error("line of the cut store holds neither value");
    default:
    if (left != original && left != {original[511:64], stored[63:0]})
      dv_error("line of the cut CAS64 holds neither value");
  endcase
  setup_block();
endtask

task automatic test_reset_open();
  start_test("reset_open");
  for (int kind = 0; kind < 3; kind++) reset_open_case(kind);
  end_test("reset_open");
endtask

// Stores with W before AW
task automatic test_w_first();
  bit [63:0] records[$];
  start_test("w_first");
  for (int i = 0; i < 16; i++) begin
    line_addr_t line;
    line_data_t original;
    line_data_t data;
    line_data_t expected;
    bit [511:0] read_back;
    bit [63:0] strb;
    bit [1:0] resp;
    bit poison;
    line = line_of(LEAD_LINES) + line_addr_t'(i);
    original = {16{$urandom}};
    data = {16{$urandom}};
    strb = i == 0 ? '1 : {$urandom, $urandom};
    u_mem.backdoor_write(line, original);
    expected = original;
    for (int b = 0; b < 64; b++) if (strb[b]) expected[8*b+:8] = data[8*b+:8];

    // Send the store with W first
    u_host.store({line, 6'h0}, 8'(50 + i % 4), data, strb, resp, 0, 3'd6, 1 + i % 8);
    if (resp != 0) dv_error($sformatf("store %0d with W first: BRESP %0d", i, resp));
    if (u_mem.peek(line) != expected)
      dv_error($sformatf("store %0d with W first: card memory does not hold the merge", i));

    // Load it back
    u_host.load({line, 6'h0}, 8'(54 + i % 4), read_back, resp, poison);
    if (resp != 0 || poison || read_back != expected)
      dv_error($sformatf("load after store %0d with W first: RRESP %0d, data differs", i, resp));
  end
  $display("  16 stores with W first checked");

  // Send a two-beat store with W first
  begin
    line_addr_t line;
    line_data_t original;
    bit [1:0] resp;
    line = line_of(LEAD_LINES) + 32;
    original = u_mem.peek(line);
    u_host.store({line, 6'h0}, 8'd58, {16{32'hBAD0BAD0}}, '1, resp, 1, 3'd6, 4);
    if (resp != 2'b10) dv_error($sformatf("two-beat store with W first: BRESP %0d", resp));
    if (u_mem.peek(line) != original) dv_error("two-beat store with W first changed card memory");
    read_errlog(records);
    if (!has_record(records, 4'd2, 8'h07, {line, 6'h0}))
      dv_error("no HOST_BAD_SHAPE record for the two-beat store with W first");
  end
  end_test("w_first");
endtask

// Far channel stopped by its response space
task automatic test_far_space();
  sch_case_key keys[$];
  sch_case_key placed[$];
  line_data_t pair_lines[64][2];
  int used[int];
  sch_expect unused;
  bit [31:0] id;
  int accepted;
  int last_count;
  int quiet;
  int waited;
  bit ok;
  start_test("far_space");
  keys_of("ops", 0, keys);
  models[0] = new(0, 0, 8);

  // Place up to four keys in each primary bucket
  foreach (keys[i]) begin
    int bucket;
    bucket = int'(keys[i].primary);
    if (!used.exists(bucket)) used[bucket] = 0;
    if (used[bucket] == 4 || placed.size() == 64) continue;
    place_key(keys[i], bucket, used[bucket]);
    used[bucket]++;
    unused = new();
    models[0].apply(OP_INSERT, 8, keys[i].key, keys[i].value, unused);
    placed.push_back(keys[i]);
  end
  enable_table(0);
  for (int q = 0; q < 4; q++) enable_queue(q);
  for (int t = 0; t < 64; t++) begin
    sch_case_key key;
    key = placed[t%placed.size()];
    pair_lines[t][0] = u_mem.peek(line_of(setups[0].base) + 42'(key.primary));
    pair_lines[t][1] = u_mem.peek(line_of(setups[0].base) + 42'(key.alternate));
  end

  // Hold the responses and offer a READ2 on every tag
  u_host.timeout = 200000;
  far_rsp_held = 1;
  for (int t = 0; t < 64; t++) begin
    far_got[t].delete();
    far_accepted_at[t] = -1;
  end
  for (int t = 0; t < 64; t++) begin
    sch_case_key key;
    key = placed[t%placed.size()];
    far_post(6'(t), FAR_READ2, path_slot_addr(0, key.primary, 0),
             path_slot_addr(0, key.alternate, 0), '0);
  end
  last_count = -1;
  quiet = 0;
  while (quiet < SPACE_QUIET) begin
    @(posedge clk);
    accepted = 0;
    for (int t = 0; t < 64; t++) if (far_accepted_at[t] >= 0) accepted++;
    if (accepted == last_count) quiet++;
    else quiet = 0;
    last_count = accepted;
  end
  $display("  far channel took %0d READ2 of 64 with its responses held", accepted);
  if (accepted == 0) dv_error("far channel took no READ2");

  // Run lookups and loads of the held lines, and stores elsewhere
  foreach (placed[i]) submit(i % 4, OP_LOOKUP, 0, 8, placed[i].key, 0, 0, id);
  for (int q = 0; q < 4; q++) ring(q);
  for (int t = 0; t < 16; t++) begin
    bit [511:0] data;
    bit [1:0] resp;
    bit poison;
    line_data_t stored;
    u_host.load(path_slot_addr(0, placed[t].primary, 0), 8'(t), data, resp, poison);
    if (resp != 0 || poison || data != pair_lines[t][0])
      dv_error($sformatf("host load of the first line of READ2 tag %0d: RRESP %0d", t, resp));
    stored = {16{$urandom}};
    u_host.store(LEAD_LINES + 48'(64 * (40 + t)), 8'(16 + t), stored, '1, resp);
    if (resp != 0 || u_mem.peek(line_of(LEAD_LINES) + 42'(40 + t)) != stored)
      dv_error($sformatf("host store %0d with the far channel stopped: BRESP %0d", t, resp));
  end
  wait_idle(40000, ok);
  $display("  %0d lookups, 16 loads and 16 stores done with the far channel stopped",
           placed.size());
  foreach (far_got[t]) if (far_got[t].size() != 0) dv_error($sformatf("far tag %0d answered while held", t));

  // Let the responses go
  far_rsp_held = 0;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
    accepted = 0;
    for (int t = 0; t < 64; t++) if (far_got[t].size() != 0) accepted++;
  end while (accepted < 64 && waited < 40000);
  u_host.timeout = 20000;
  if (accepted < 64) dv_error($sformatf("only %0d of 64 READ2 answered", accepted));
  for (int t = 0; t < 64; t++) begin
    if (far_got[t].size() != 2 || far_got[t][0].status != FAR_OK ||
        far_got[t][1].status != FAR_OK || far_got[t][0].data != pair_lines[t][0] ||
        far_got[t][1].data != pair_lines[t][1] || far_got[t][0].last || !far_got[t][1].last)
      dv_error($sformatf("READ2 tag %0d: %0d beats, or a beat with the wrong status or data", t,
                         far_got[t].size()));
  end
  end_test("far_space");
endtask

// Far atomics on failing lines
localparam bit [47:0] STATUS_LINES = SCRATCH + 48'h3000;

task automatic far_status_case(int index, bit [2:0] op, int fault, bit [2:0] status, bit applied);
  string ops[4];
  string faults[3];
  line_addr_t line;
  line_data_t original;
  line_data_t expected;
  bit [511:0] data;
  bit [127:0] compare;
  bit [127:0] swap;
  bit [1:0] resp;
  bit poison;
  far_beat_t beats[$];
  ops = '{"CAS64", "CAS128", "FAA64", "SWAP64"};
  faults = '{"fill SLVERR", "write SLVERR", "poisoned fill"};
  line = line_of(STATUS_LINES) + line_addr_t'(index);
  original = {16{$urandom}};
  u_mem.backdoor_write(line, original);
  compare = op == FAR_CAS128 ? original[127:0] : {64'h0, original[63:0]};
  swap = {$urandom, $urandom, $urandom, $urandom};
  if (op != FAR_CAS128) swap[127:64] = '0;
  expected = original;
  if (op == FAR_CAS128) expected[127:0] = swap;
  else expected[63:0] = swap[63:0];

  // Inject the fault and send the request
  case (fault)
    0: u_mem.inject_rd_slverr(line, 1);
    1: u_mem.inject_wr_slverr(line, 1);
    default: u_mem.inject_poison(line, 1);
  endcase
  u_host.far(6'(index), op, {line, 6'h0}, '0, compare, swap, beats);
  plan_far_check({ops[op], " on a ", faults[fault]}, beats, status, applied, 0, '0);

  // Check what the line holds now
  if (fault == 1) begin
    u_host.load({line, 6'h0}, 8'(index), data, resp, poison);
    if (resp != 0 || poison || data != expected)
      dv_error($sformatf("%s after a failed write: load does not return the new value", ops[op]));
  end else if (u_mem.peek(line) != original) begin
    dv_error($sformatf("%s on a %s changed card memory", ops[op], faults[fault]));
  end
endtask

task automatic test_far_status();
  start_test("far_status");
  far_status_case(0, FAR_CAS64, 0, FAR_MEM_ERROR, 0);
  far_status_case(1, FAR_CAS64, 1, FAR_MEM_ERROR, 1);
  far_status_case(2, FAR_CAS128, 0, FAR_MEM_ERROR, 0);
  far_status_case(3, FAR_CAS128, 1, FAR_MEM_ERROR, 1);
  far_status_case(4, FAR_CAS128, 2, FAR_POISONED, 0);
  far_status_case(5, FAR_SWAP64, 2, FAR_POISONED, 0);
  $display("  six far atomics on failing lines checked");
  end_test("far_status");
endtask
