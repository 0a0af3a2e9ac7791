// Crowded searches beside running paths

// Live keys of the crowded table are kept between these counts, about 97% and
// 98% of its 1,024 slots. Deletes in flight can leave more keys in the table
// than the model holds, and the margin below 1,056 keeps the stash from
// filling.
localparam int LANDING_LOW = 990;
localparam int LANDING_HIGH = 1004;

// Inserts and deletes on one crowded inline table from all 16 queues, with
// lookups and updates, at a fixed latency without reordering. The child reads
// of a node then land back to back while the mover hashes the victims of
// its steps.
task automatic test_search_landing();
  sch_case_key keys[$];
  bit [31:0] ids[$];
  int counts[4];
  int kicks[9];
  int stash;
  int total;
  bit ok;
  longint start;
  if (!$value$plusargs("SEARCH_LANDING_OPS=%d", total)) total = 4096;
  path_start("search_landing");
  u_mem.set_latency(60, 60);
  u_mem.set_reorder(0);
  path_place("stress", 3);
  path_group("stress", keys, 3);
  enable_table(3, 8, 256, 2);
  for (int q = 0; q < QUEUES; q++) enable_queue(q);
  foreach (counts[i]) counts[i] = 0;
  start = cycle;

  // Send commands, keeping the table crowded
  for (int n = 0; n < total; n++) begin
    int q;
    int pick;
    int live;
    bit here;
    bit [7:0] op;
    bit [63:0] value;
    bit [31:0] id;
    q = n % QUEUES;
    pick = q + QUEUES * $urandom_range(keys.size() / QUEUES - 1);
    here = models[3].present(sch_table_model::name(keys[pick].length, keys[pick].key));
    live = models[3].entries.size();
    if (!here) op = live < LANDING_HIGH ? OP_INSERT : OP_LOOKUP;
    else if (live >= LANDING_LOW && $urandom_range(9) < 6) op = OP_DELETE;
    else op = $urandom_range(3) == 0 ? OP_UPSERT : OP_LOOKUP;
    new_value(keys[pick], op == OP_UPSERT, value);
    submit(q, op, 3, keys[pick].length, keys[pick].key, value, 0, id);
    counts[op-1]++;
    if (op == OP_INSERT || op == OP_UPSERT) ids.push_back(id);
    if (n % 64 == 63) for (int r = 0; r < QUEUES; r++) ring(r);
    if (n % 1024 == 1023)
      $display("  %0d of %0d commands sent, %0d keys, cycle %0d", n + 1, total, live,
               cycle - start);
  end
  for (int r = 0; r < QUEUES; r++) ring(r);
  wait_idle(60000, ok);
  $display("  %0d commands in %0d cycles: %0d lookups, %0d inserts, %0d upserts, %0d deletes",
           total, cycle - start, counts[0], counts[1], counts[2], counts[3]);

  // Check the paths and the statistics
  foreach (path_log_seen[i]) path_check_log_shape(path_log_seen[i], 3, 8);
  path_tally(ids, kicks, stash);
  $display("  kicks 0 to 8 %0d %0d %0d %0d %0d %0d %0d %0d %0d, %0d stashed", kicks[0], kicks[1],
           kicks[2], kicks[3], kicks[4], kicks[5], kicks[6], kicks[7], kicks[8], stash);
  path_check_stats(3, counts[0], counts[1], counts[2], counts[3], kicks, -1, stash);

  // Look up every key of the table's group
  foreach (keys[i]) begin
    bit [31:0] id;
    submit(i % QUEUES, OP_LOOKUP, 3, keys[i].length, keys[i].key, 0, 0, id);
    if (i % 64 == 63) for (int r = 0; r < QUEUES; r++) ring(r);
  end
  for (int r = 0; r < QUEUES; r++) ring(r);
  wait_idle(40000, ok);
  $display("  %0d keys looked up", keys.size());
  path_end("search_landing");
endtask
