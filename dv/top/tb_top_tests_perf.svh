// Insert rate at fixed loads

localparam int PERF_INSERTS = 16 * 40;
localparam int PERF_WINDOWS = 5;

// The case file lists the image by bucket. Taking the keys with this prime
// stride spreads both the placed part and the window over the whole table.
localparam int PERF_STRIDE = 7919;

// Place part of the 90% image, then time a window of inserts of absent keys
task automatic perf_insert_window(sch_case_key keys[$], int placed, output longint cycles,
                                  output int stashed, output int kicked, output int retries);
  sch_expect unused;
  bit [31:0] ids[$];
  bit [31:0] id;
  bit [31:0] data;
  bit [1:0] resp;
  bit ok;
  longint start;

  // Start from a reset with the table loaded through the backdoor
  poll_on = 0;
  apply_reset();
  clear_table(4);
  setup_block();
  table_repaired[4] = 0;
  models[4] = new(4, 0, 8);
  for (int i = 0; i < placed; i++) begin
    place_key(keys[i], keys[i].place_bucket, keys[i].place_slot);
    unused = new();
    models[4].apply(OP_INSERT, 8, keys[i].key, keys[i].value, unused);
  end
  poll_on = 1;
  enable_table(4, 8, 256, 2);
  for (int q = 0; q < QUEUES; q++) enable_queue(q, SQ_LOG2, SQ_LOG2, 32'h0);

  // Time the inserts from all queues
  for (int i = placed; i < placed + PERF_INSERTS; i++) begin
    submit(i % QUEUES, OP_INSERT, 4, 8, keys[i].key, keys[i].value, 0, id);
    ids.push_back(id);
  end
  start = cycle;
  for (int q = 0; q < QUEUES; q++) ring(q);
  wait_idle(40000, ok);
  cycles = cycle - start;
  stashed = 0;
  kicked = 0;
  foreach (ids[i]) begin
    if (!last_status.exists(ids[i])) continue;
    if (last_status[ids[i]] == ST_INSERTED_STASH) stashed++;
    if (last_status[ids[i]] == ST_INSERTED && last_kicks[ids[i]] != 0) kicked++;
  end
  u_reg.read(stat(4, 16'(4 * 13)), data, resp);
  retries = int'(data);
  if (!ok) cycles = -1;
endtask

// Insert rate on a 2,048-bucket inline table at loads from 0 to 80%
task automatic test_perf_insert();
  sch_case_key ordered[$];
  sch_case_key keys[$];
  longint cycles;
  longint total_cycles;
  int total_inserts;
  int stashed;
  int kicked;
  int retries;
  int slots;
  int count;
  real rate;
  real floor_rate;
  start_test("perf_insert");
  u_mem.set_latency(120, 120);
  keys_of("perf", 4, ordered);
  slots = 4 << setups[4].log2;
  count = ordered.size();
  for (int i = 0; i < count; i++) begin
    int pick;
    pick = int'((longint'(i) * PERF_STRIDE) % longint'(count));
    keys.push_back(ordered[pick]);
  end
  if (keys.size() < slots * 8 / 10 + PERF_INSERTS) begin
    dv_error($sformatf("%0d keys of the perf group, too few for the windows", keys.size()));
    end_test("perf_insert");
    return;
  end

  // Run one window at every fifth of the slots
  total_cycles = 0;
  total_inserts = 0;
  for (int w = 0; w < PERF_WINDOWS; w++) begin
    int placed;
    placed = slots * 2 * w / 10;
    perf_insert_window(keys, placed, cycles, stashed, kicked, retries);
    if (cycles < 0) begin
      dv_error($sformatf("insert window at %0d%% load incomplete, no rate measured", 20 * w));
      end_test("perf_insert");
      return;
    end
    $display("  load %2d%% to %2d%%: %0d inserts in %0d cycles, %.3f per cycle", 100 * placed / slots,
             100 * (placed + PERF_INSERTS) / slots, PERF_INSERTS, cycles,
             real'(PERF_INSERTS) / real'(cycles));
    $display("    %0d inserted with kicks, %0d stashed, %0d retries", kicked, stashed, retries);
    total_cycles += cycles;
    total_inserts += PERF_INSERTS;
  end

  // Compare the rate over all windows with the floor
  rate = real'(total_inserts) / real'(total_cycles);
  if (!$value$plusargs("PERF_FLOOR=%f", floor_rate)) floor_rate = 0.1;
  $display("  %0d inserts in %0d cycles: %.3f per cycle, %.1f M/s at 400 MHz", total_inserts,
           total_cycles, rate, rate * 400.0);
  if (rate < floor_rate)
    dv_error($sformatf("insert rate %.3f per cycle below %.3f", rate, floor_rate));
  end_test("perf_insert");
endtask
