// Tests of ordering and progress rules

// The CQ line write may wait 256 cycles after the last entry of the line is added
localparam int CQ_GATHER = 256;
localparam int PAIR_ROUNDS = 5;
localparam int PAIR_QUEUE = 0;

// Pick a lookup pair for each round from the inline keys of table 0. The first key has its
// buckets in two sets, and the second shares the first key's alternate bucket and has its
// other bucket in a third set. No set is used by two rounds.
task automatic pair_pick(output sch_case_key first[$], output sch_case_key second[$]);
  sch_case_key keys[$];
  bit taken[int];
  keys_of("ops", 0, keys);
  first.delete();
  second.delete();
  foreach (keys[i]) begin
    int primary;
    int alternate;
    if (first.size() == PAIR_ROUNDS) break;
    primary   = int'(keys[i].primary);
    alternate = int'(keys[i].alternate);
    if (primary % 32 == alternate % 32 || taken.exists(primary % 32) || taken.exists(alternate % 32))
      continue;
    foreach (keys[j]) begin
      int other;
      if (j == i) continue;
      if (int'(keys[j].primary) == alternate) other = int'(keys[j].alternate);
      else if (int'(keys[j].alternate) == alternate) other = int'(keys[j].primary);
      else continue;
      if (other % 32 == primary % 32 || other % 32 == alternate % 32 || taken.exists(other % 32))
        continue;
      first.push_back(keys[i]);
      second.push_back(keys[j]);
      taken[primary%32] = 1;
      taken[alternate%32] = 1;
      taken[other%32] = 1;
      break;
    end
  end
  if (first.size() != PAIR_ROUNDS)
    dv_error($sformatf("only %0d key pairs with separate buffer sets", first.size()));
endtask

// Cycle of the last CQ line write of a queue since the write watch began
function automatic longint last_cq_write(int queue);
  longint last;
  last = -1;
  foreach (mem_writes[i]) begin
    if (mem_writes[i].line >= line_of(cq_base(queue)) &&
        mem_writes[i].line < line_of(cq_base(queue)) + 42'((1 << cq_log2[queue]) / 4))
      last = mem_writes[i].cycle;
  end
  return last;
endfunction

// Chained pair reads against their bound
task automatic test_pair_bound_chain();
  sch_case_key first[$];
  sch_case_key second[$];
  sch_expect unused;
  longint idle;
  longint worst;
  start_queue_test("pair_bound_chain");
  u_mem.set_latency(120, 120);
  pair_pick(first, second);
  models[0] = new(0, 0, 8);
  foreach (first[r]) begin
    place_key(first[r], int'(first[r].primary), 0);
    place_key(second[r], int'(first[r].alternate), 1);
    unused = new();
    models[0].apply(OP_INSERT, 8, first[r].key, first[r].value, unused);
    unused = new();
    models[0].apply(OP_INSERT, 8, second[r].key, second[r].value, unused);
  end
  enable_table(0);
  enable_queue(PAIR_QUEUE);
  idle  = 0;
  worst = 0;

  for (int r = 0; r < first.size(); r++) begin
    bit [41:0] sq_line;
    bit [41:0] set_line[8];
    bit [41:0] primary_line;
    bit [41:0] other_line;
    bit [31:0] id;
    int set;
    int accepted;
    int waited;
    longint arrival;
    longint finish;
    longint primary_read;
    longint other_read;
    bit loading;
    bit seen;
    bit ok;

    // Hold the SQ reads of the two commands until the set is full
    set = int'(first[r].primary) % 32;
    primary_line = line_of(setups[0].base) + 42'(first[r].primary);
    sq_line = line_of(sq_base(PAIR_QUEUE)) + 42'(2 * sq_tail[PAIR_QUEUE]);
    for (int i = 0; i < 4; i++) begin
      u_mem.hold_reads(sq_line + 42'(i), 1);
      rules_data_at.delete(sq_line + 42'(i));
    end
    other_line = line_of(setups[0].base) + 42'(second[r].primary == first[r].alternate ?
                                               second[r].alternate : second[r].primary);
    rules_read_at.delete(primary_line);
    rules_read_at.delete(other_line);
    submit(PAIR_QUEUE, OP_LOOKUP, 0, 8, first[r].key, 0, 0, id);
    submit(PAIR_QUEUE, OP_LOOKUP, 0, 8, second[r].key, 0, 0, id);
    ring(PAIR_QUEUE);
    wait_reads_held(sq_line, 4, 4000, seen);
    if (!seen) dv_error($sformatf("round %0d: SQ reads of the two lookups never seen", r));

    // Occupy the eight ways of the first key's primary set
    for (int t = 0; t < 64; t++) begin
      far_got[t].delete();
      far_accepted_at[t] = -1;
      far_answered_at[t] = -1;
    end
    for (int k = 0; k < 8; k++) begin
      set_line[k] = line_of(SCRATCH) + 42'(32'h400 * (r + 1)) + 42'(32 * k + set);
      chain_addr[k] = {set_line[k], 6'h0};
      chain_start[k] = {16{$urandom}};
      u_mem.backdoor_write(set_line[k], chain_start[k]);
    end
    loading = r >= 3;
    if (r > 0) begin
      for (int n = 0; n < CHAIN_FAA; n++) begin
        for (int k = 0; k < 8; k++) begin
          far_post(6'(8 * n + k), FAR_FAA64, chain_addr[k], '0, 128'(k + 1));
          @(posedge clk);
        end
      end
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        accepted = 0;
        for (int t = 0; t < CHAIN_CAS_TAG; t++) if (far_accepted_at[t] >= 0) accepted++;
      end while (accepted < CHAIN_CAS_TAG && waited < 4000);
      if (accepted < CHAIN_CAS_TAG)
        dv_error($sformatf("round %0d: only %0d FAA64 accepted", r, accepted));
      chain_stop = 0;
      chain_loads = 0;
      if (loading) begin
        for (int k = 0; k < 8; k++) begin
          fork
            automatic int stream = k;
            chain_load_stream(stream);
          join_none
        end
      end
    end

    // Let the commands in and wait for both completions
    start_write_watch();
    for (int i = 0; i < 4; i++) u_mem.release_reads(sq_line + 42'(i));
    wait_idle(40000, ok);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      accepted = 0;
      for (int t = 0; t < CHAIN_CAS_TAG; t++) if (far_got[t].size() != 0) accepted++;
    end while (r > 0 && accepted < CHAIN_CAS_TAG && waited < 20000);
    chain_stop = 1;
    waited = 0;
    while (chain_streams != 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    repeat (2 * CQ_GATHER) @(posedge clk);
    write_watch = 0;

    // Check each line's FAA64 old words in acceptance order
    for (int k = 0; k < 8 && r > 0; k++) begin
      int order[$];
      for (int n = 0; n < CHAIN_FAA; n++) order.push_back(8 * n + k);
      order.sort() with (far_accepted_at[item]);
      foreach (order[j]) begin
        bit [63:0] old;
        int tag;
        tag = order[j];
        old = chain_start[k][63:0] + 64'(j * (k + 1));
        if (far_got[tag].size() != 1 || far_got[tag][0].status != FAR_OK ||
            !far_got[tag][0].applied || far_got[tag][0].data != 512'(old))
          dv_error($sformatf("round %0d FAA64 tag %0d: %0d beats, old word %0h, expected %0h", r,
                             tag, far_got[tag].size(),
                             far_got[tag].size() ? far_got[tag][0].data[63:0] : 0, old));
      end
    end

    // Measure from the commands' data to the last CQ line write
    arrival = -1;
    for (int i = 0; i < 4; i++) begin
      if (!rules_data_at.exists(sq_line + 42'(i)))
        dv_error($sformatf("round %0d: SQ line %0d never returned", r, i));
      else if (rules_data_at[sq_line+42'(i)] > arrival) arrival = rules_data_at[sq_line+42'(i)];
    end
    finish = last_cq_write(PAIR_QUEUE);
    primary_read = rules_read_at.exists(primary_line) ? rules_read_at[primary_line] - arrival : -1;
    other_read = rules_read_at.exists(other_line) ? rules_read_at[other_line] - arrival : -1;
    if (arrival < 0 || finish < arrival) begin
      dv_error($sformatf("round %0d: no CQ write after the commands arrived", r));
      continue;
    end
    $display("  round %0d (%s): CQ written %0d cycles after the commands, bucket reads at %0d and %0d, %0d host loads",
             r, r == 0 ? "idle sets" : "full set", finish - arrival, primary_read, other_read,
             chain_loads);
    if (r == 0) idle = finish - arrival;
    else if (finish - arrival > worst) worst = finish - arrival;
  end

  $display("  idle %0d cycles, worst %0d, bound %0d", idle, worst,
           idle + BOUND_FULL_SET + BOUND_PAIR + CQ_GATHER);
  if (idle == 0) dv_error("idle round not measured");
  else if (worst > idle + BOUND_FULL_SET + BOUND_PAIR + CQ_GATHER)
    dv_error($sformatf("pair read behind a full-set pair read completed after %0d cycles, bound %0d",
                       worst, idle + BOUND_FULL_SET + BOUND_PAIR + CQ_GATHER));
  end_queue_test("pair_bound_chain");
endtask

// Commands of all 16 queues on the same keys
localparam int SAME_KEYS = 4;

// Value of one command, unique per phase, key, queue and position
function automatic bit [63:0] same_value(int phase, int k, int queue, int position);
  return {8'hA5, 8'(phase), 8'(k), 8'(queue), 16'(position), 16'h5A01};
endfunction

// New value of one command, a unique inline value or a new record of a pointer key
task automatic same_new_value(int number, sch_case_key key, int phase, int k, int queue,
                              int position, output bit [63:0] value);
  if (setups[number].mode == 0) value = same_value(phase, k, queue, position);
  else spare_record(key.length, key.key, value);
endtask

// Copies of a key in its two buckets and the stash lines. A pointer slot is counted when it
// holds one of the key's own records.
function automatic int key_copies(int number, sch_case_key key, bit records[bit [63:0]]);
  int copies;
  int slots;
  slots  = setups[number].mode ? 8 : 4;
  copies = 0;
  for (int l = 0; l < 10; l++) begin
    line_data_t data;
    if (l < 2)
      data = u_mem.peek(line_of(setups[number].base) + 42'(l == 0 ? key.primary : key.alternate));
    else data = u_mem.peek(line_of(setups[number].stash) + 42'(l - 2));
    for (int s = 0; s < slots; s++) begin
      if (setups[number].mode == 0 && data[128*s+:64] == key.key[63:0]) copies++;
      if (setups[number].mode == 1 && records.exists({16'h0, data[64*s+:48]})) copies++;
    end
  end
  return copies;
endfunction

// Same keys from every queue
task automatic test_same_key_queues(int number, string name);
  sch_case_key keys[$];
  bit [31:0] ids[SAME_KEYS][$];
  bit [63:0] values[SAME_KEYS][$];
  int queues[SAME_KEYS][$];
  bit [63:0] current[SAME_KEYS];
  bit present[SAME_KEYS];
  bit records[SAME_KEYS][bit [63:0]];
  bit [63:0] value;
  sch_expect unused;
  bit [31:0] id;
  bit ok;
  start_queue_test(name);
  keys_of("ops", number, keys);
  enable_table(number);
  for (int q = 0; q < QUEUES; q++) enable_queue(q);

  // Insert each key once from every queue
  for (int k = 0; k < SAME_KEYS; k++) begin
    ids[k].delete();
    values[k].delete();
    queues[k].delete();
  end
  for (int q = 0; q < QUEUES; q++) begin
    for (int k = 0; k < SAME_KEYS; k++) begin
      same_new_value(number, keys[k], 1, k, q, 0, value);
      submit_forced(q, OP_INSERT, keys[k], value, st(ST_INSERTED) | st(ST_EXISTS), id);
      ids[k].push_back(id);
      values[k].push_back(value);
      records[k][value] = 1;
      queues[k].push_back(q);
    end
  end
  for (int q = 0; q < QUEUES; q++) ring(q);
  wait_idle(40000, ok);
  for (int k = 0; k < SAME_KEYS; k++) begin
    int winners;
    winners = 0;
    for (int i = 0; i < ids[k].size(); i++) begin
      if (last_status[ids[k][i]] == ST_INSERTED) begin
        winners++;
        current[k] = values[k][i];
      end
    end
    if (winners != 1) dv_error($sformatf("key %0d: %0d of 16 inserts gave INSERTED", k, winners));
    for (int i = 0; i < ids[k].size(); i++) begin
      bit [63:0] result;
      result = path_result(queues[k][i], ids[k][i]);
      if (last_status[ids[k][i]] == ST_EXISTS && result != current[k])
        dv_error($sformatf("key %0d: EXISTS with value %0h, the winning insert stored %0h", k,
                           result, current[k]));
    end
    $display("  key %0d: one insert of 16 won, value %0h", k, current[k]);
  end

  // Upsert each key twice from every queue
  for (int k = 0; k < SAME_KEYS; k++) begin
    ids[k].delete();
    values[k].delete();
    queues[k].delete();
  end
  for (int q = 0; q < QUEUES; q++) begin
    for (int j = 0; j < 2; j++) begin
      for (int k = 0; k < SAME_KEYS; k++) begin
        same_new_value(number, keys[k], 2, k, q, j, value);
        submit_forced(q, OP_UPSERT, keys[k], value, st(ST_UPDATED), id);
        ids[k].push_back(id);
        values[k].push_back(value);
        records[k][value] = 1;
        queues[k].push_back(q);
      end
    end
  end
  for (int q = 0; q < QUEUES; q++) ring(q);
  wait_idle(40000, ok);
  for (int k = 0; k < SAME_KEYS; k++) begin
    int position[$];
    bit used[int];
    int placed;
    for (int i = 0; i < ids[k].size(); i++) position.push_back(-1);

    // Follow each old value to the upsert that returned it
    placed = 0;
    while (placed < ids[k].size()) begin
      int next;
      next = -1;
      for (int i = 0; i < ids[k].size(); i++) begin
        if (!used.exists(i) && path_result(queues[k][i], ids[k][i]) == current[k]) begin
          if (next >= 0) dv_error($sformatf("key %0d: two upserts returned %0h", k, current[k]));
          next = i;
        end
      end
      if (next < 0) break;
      used[next] = 1;
      position[next] = placed;
      placed++;
      current[k] = values[k][next];
    end
    if (placed != ids[k].size())
      dv_error($sformatf("key %0d: only %0d of %0d upserts form one chain of values", k, placed,
                         ids[k].size()));
    for (int i = 0; i < ids[k].size(); i++) begin
      if (i % 2 == 1 && position[i-1] >= 0 && position[i] >= 0 && position[i] < position[i-1])
        dv_error($sformatf("key %0d: the upserts of queue %0d took effect out of SQ order", k,
                           queues[k][i]));
    end
    $display("  key %0d: 32 upserts in one chain, last value %0h", k, current[k]);
  end

  // Race deletes from queues 0 to 7 against inserts from queues 8 to 15
  for (int k = 0; k < SAME_KEYS; k++) begin
    ids[k].delete();
    values[k].delete();
    queues[k].delete();
  end
  for (int q = 0; q < QUEUES; q++) begin
    for (int k = 0; k < SAME_KEYS; k++) begin
      same_new_value(number, keys[k], 3, k, q, 0, value);
      if (q < QUEUES / 2)
        submit_forced(q, OP_DELETE, keys[k], 0, st(ST_DELETED) | st(ST_NOT_FOUND), id);
      else
        submit_forced(q, OP_INSERT, keys[k], value, st(ST_INSERTED) | st(ST_EXISTS), id);
      ids[k].push_back(id);
      values[k].push_back(value);
      records[k][value] = 1;
      queues[k].push_back(q);
    end
  end
  for (int q = 0; q < QUEUES; q++) ring(q);
  wait_idle(40000, ok);
  for (int k = 0; k < SAME_KEYS; k++) begin
    bit span[bit [63:0]];
    bit [63:0] deleted[$];
    bit [63:0] existing[$];
    int inserted;
    int missing;
    span[current[k]] = 1;
    inserted = 0;
    missing = 0;
    for (int i = 0; i < ids[k].size(); i++) begin
      case (last_status[ids[k][i]])
        ST_INSERTED: begin
          span[values[k][i]] = 1;
          inserted++;
        end
        ST_DELETED: deleted.push_back(path_result(queues[k][i], ids[k][i]));
        ST_EXISTS: existing.push_back(path_result(queues[k][i], ids[k][i]));
        default: missing++;
      endcase
    end

    // Every delete ends a span of its own, and only the last span may stay open
    foreach (deleted[i]) begin
      if (!span.exists(deleted[i]) || span[deleted[i]] == 0)
        dv_error($sformatf("key %0d: DELETED returned %0h, which no present span held", k,
                           deleted[i]));
      else span[deleted[i]] = 0;
    end
    foreach (existing[i]) begin
      if (!span.exists(existing[i]))
        dv_error($sformatf("key %0d: EXISTS returned %0h, which no present span held", k,
                           existing[i]));
    end
    if (missing != 0 && deleted.size() == 0)
      dv_error($sformatf("key %0d: NOT_FOUND although no delete removed the key", k));
    if (deleted.size() == inserted) present[k] = 1;
    else if (deleted.size() == inserted + 1) present[k] = 0;
    else begin
      dv_error($sformatf("key %0d: %0d deletes and %0d inserts cannot alternate", k,
                         deleted.size(), inserted));
      present[k] = 1;
    end
    foreach (span[v]) if (span[v]) current[k] = v;
    $display("  key %0d: %0d deleted, %0d inserted, %0d found it, %0d missed it, ends %s", k,
             deleted.size(), inserted, existing.size(), missing, present[k] ? "present" : "absent");

    // Keep the set model and check card memory
    unused = new();
    if (present[k])
      models[number].apply(OP_UPSERT, keys[k].length, keys[k].key, current[k], unused);
    else models[number].apply(OP_DELETE, keys[k].length, keys[k].key, 0, unused);
    if (key_copies(number, keys[k], records[k]) != int'(present[k]))
      dv_error($sformatf("key %0d: %0d copies in card memory, expected %0d", k,
                         key_copies(number, keys[k], records[k]), present[k]));
  end

  // Look the keys up from every queue
  for (int q = 0; q < QUEUES; q++)
    for (int k = 0; k < SAME_KEYS; k++)
      submit(q, OP_LOOKUP, number, keys[k].length, keys[k].key, 0, 0, id);
  for (int q = 0; q < QUEUES; q++) ring(q);
  wait_idle(40000, ok);
  end_queue_test(name);
endtask

// READ2 streams on the keys of a path while an insert moves eight of them
bit read2_stop;
bit read2_insert_done;
int read2_streams;
int read2_count;
int read2_moved;
sch_case_key read2_victims[$];
sch_path_image read2_prior;

task automatic read2_stream(int stream, int number, sch_case_key keys[$]);
  read2_streams++;
  while (!read2_stop) begin
    sch_case_key key;
    far_beat_t beats[$];
    int copies;
    int where;
    bit during;
    if (read2_victims.size() != 0) key = read2_victims[$urandom_range(read2_victims.size() - 1)];
    else key = keys[$urandom_range(keys.size() - 1)];
    during = !read2_insert_done;
    u_host.far(6'(stream), FAR_READ2, path_slot_addr(number, key.primary, 0),
               path_slot_addr(number, key.alternate, 0), '0, '0, beats);
    copies = 0;
    where  = -1;
    foreach (beats[b]) begin
      for (int s = 0; s < 4; s++) begin
        if (beats[b].data[128*s+:64] == key.key[63:0]) begin
          copies++;
          where = b;
          if (beats[b].data[128*s+64+:64] != key.value)
            dv_error($sformatf("READ2: key %0h with value %0h, expected %0h", key.key[63:0],
                               beats[b].data[128*s+64+:64], key.value));
        end
      end
    end
    if (beats.size() != 2 || beats[0].status != FAR_OK || beats[1].status != FAR_OK ||
        beats[0].last || !beats[1].last || copies != 1)
      dv_error($sformatf("READ2 of the pair of key %0h: %0d beats, %0d copies", key.key[63:0],
                         beats.size(), copies));
    read2_count++;
    if (copies == 1 && during && !read2_insert_done) begin
      int bucket;
      int slot;
      read2_prior.locate(key, bucket, slot);
      if (int'(where == 0 ? key.primary : key.alternate) != bucket) read2_moved++;
    end
  end
  read2_streams--;
endtask

// READ2 streams beside an eight-kick insert
task automatic test_read2_moving();
  localparam int NUMBER = 0;
  sch_case_key placed[$];
  sch_case_key target[$];
  sch_case_key key;
  path_verdict_e verdict;
  int expected_kicks;
  int waited;
  bit [31:0] id;
  bit ok;
  path_start("read2_moving");
  path_place("chain8", NUMBER);
  path_group("chain8", placed, NUMBER);
  for (int i = placed.size() - 1; i >= 0; i--) if (placed[i].place_bucket < 0) placed.delete(i);
  path_group("new8", target);
  key = target[0];
  path_images[NUMBER].add_key(key);
  read2_prior = path_read_image(NUMBER, path_images[NUMBER]);
  enable_table(NUMBER, 8, 256, 0);
  enable_queue(0);
  verdict = read2_prior.verdict(key.primary, key.alternate, 8, 256, expected_kicks);
  if (verdict != PATH_FOUND || expected_kicks != 8)
    dv_error($sformatf("image gives %s at %0d kicks, expected a path of 8", verdict.name(),
                       expected_kicks));

  // Start the streams, then the insert
  read2_stop = 0;
  read2_insert_done = 0;
  read2_count = 0;
  read2_moved = 0;
  read2_victims.delete();
  path_log_seen.delete();
  for (int s = 0; s < 6; s++) begin
    fork
      automatic int stream = s;
      read2_stream(stream, NUMBER, placed);
    join_none
  end
  repeat (200) @(posedge clk);
  submit(0, OP_INSERT, NUMBER, key.length, key.key, key.value, 0, id);
  pending[id].allowed = st(ST_INSERTED);
  ring(0);

  // Aim the streams at the keys on the logged path
  waited = 0;
  while (path_log_seen.size() == 0 && waited < 40000) begin
    @(posedge clk);
    waited++;
  end
  if (path_log_seen.size() == 0) dv_error("no move log line written");
  else begin
    for (int n = 0; n + 1 < int'(path_log_seen[0][19:16]); n++) begin
      int bucket;
      int slot;
      sch_case_key victim;
      path_node(path_log_seen[0], n, bucket, slot);
      victim = read2_prior.key_at(bucket, slot);
      if (victim != null) read2_victims.push_back(victim);
    end
    $display("  path logged with %0d keys to move", read2_victims.size());
  end
  wait_idle(40000, ok);
  read2_insert_done = 1;
  repeat (500) @(posedge clk);
  read2_stop = 1;
  waited = 0;
  while (read2_streams != 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  $display("  %0d READ2, %0d of them saw a key of the path in its new bucket during the insert",
           read2_count, read2_moved);
  if (read2_moved == 0) dv_error("no READ2 saw a moved key while the insert ran");
  if (ok && last_kicks[id] != 8) dv_error($sformatf("insert made %0d kicks, expected 8", last_kicks[id]));
  void'(path_check_moves(NUMBER, read2_prior, key, 8));

  // Find the new key by READ2 as well
  read2_victims.delete();
  read2_victims.push_back(key);
  read2_stop = 0;
  fork
    read2_stream(0, NUMBER, placed);
  join_none
  repeat (20) @(posedge clk);
  read2_stop = 1;
  while (read2_streams != 0) @(posedge clk);
  path_end("read2_moving");
endtask

// Far responses held while the engine and host AXI use the same lines
localparam int HELD_SCRATCH_LINES = 12;
localparam int HELD_CYCLES = 3000;

// Far responses held on all 64 tags
task automatic test_far_held();
  sch_case_key keys[$];
  sch_case_key placed[$];
  sch_case_key pair_keys[$];
  sch_case_key cas_keys[$];
  int upserted[$];
  bit frozen[int];
  int used[int];
  line_data_t pair_lines[8][2];
  bit [47:0] scratch[HELD_SCRATCH_LINES];
  line_data_t scratch_start[HELD_SCRATCH_LINES];
  sch_expect unused;
  bit [31:0] id;
  int accepted;
  int last_count;
  int quiet;
  int waited;
  int loads;
  bit ok;
  start_queue_test("far_held");
  keys_of("ops", 0, keys);
  models[0] = new(0, 0, 8);

  // Place up to four keys in each primary bucket
  foreach (keys[i]) begin
    int bucket;
    bucket = int'(keys[i].primary);
    if (!used.exists(bucket)) used[bucket] = 0;
    if (used[bucket] == 4 || placed.size() == 48) continue;
    place_key(keys[i], bucket, used[bucket]);
    used[bucket]++;
    unused = new();
    models[0].apply(OP_INSERT, 8, keys[i].key, keys[i].value, unused);
    placed.push_back(keys[i]);
  end

  // Keep the engine's writes off the lines of the far requests
  foreach (placed[i]) begin
    if (pair_keys.size() < 8) begin
      pair_keys.push_back(placed[i]);
      frozen[int'(placed[i].primary)] = 1;
      frozen[int'(placed[i].alternate)] = 1;
    end else if (cas_keys.size() < 8) begin
      cas_keys.push_back(placed[i]);
      frozen[int'(placed[i].primary)] = 1;
    end
  end
  foreach (placed[i]) if (!frozen.exists(int'(placed[i].primary))) upserted.push_back(i);
  foreach (pair_keys[p]) begin
    pair_lines[p][0] = u_mem.peek(line_of(setups[0].base) + 42'(pair_keys[p].primary));
    pair_lines[p][1] = u_mem.peek(line_of(setups[0].base) + 42'(pair_keys[p].alternate));
  end
  for (int k = 0; k < HELD_SCRATCH_LINES; k++) begin
    scratch[k] = SCRATCH + 48'(64 * 7 * k);
    scratch_start[k] = {16{$urandom}};
    u_mem.backdoor_write(line_of(scratch[k]), scratch_start[k]);
  end
  enable_table(0);
  for (int q = 0; q < 4; q++) enable_queue(q);
  $display("  %0d keys placed, %0d upserted while the far responses wait", placed.size(),
           upserted.size());

  // Hold the far responses and fill the channel
  u_host.timeout = 200000;
  far_rsp_held = 1;
  for (int t = 0; t < 64; t++) begin
    far_got[t].delete();
    far_accepted_at[t] = -1;
    far_answered_at[t] = -1;
  end
  foreach (pair_keys[p])
    far_post(6'(p), FAR_READ2, path_slot_addr(0, pair_keys[p].primary, 0),
             path_slot_addr(0, pair_keys[p].alternate, 0), '0);
  foreach (cas_keys[c]) begin
    bit [47:0] addr;
    line_data_t line;
    int bucket;
    int slot;
    bucket = int'(cas_keys[c].primary);
    line = u_mem.peek(line_of(setups[0].base) + 42'(bucket));
    slot = -1;
    for (int s = 0; s < 4; s++) if (line[128*s+:64] == cas_keys[c].key[63:0]) slot = s;
    addr = path_slot_addr(0, bucket, slot) + 48'd8;
    fork
      automatic int tag = 8 + c;
      automatic bit [47:0] word = addr;
      automatic bit [63:0] value = cas_keys[c].value;
      begin
        far_beat_t got[$];
        u_host.far(6'(tag), FAR_CAS64, word, '0, {64'h0, ~value}, '0, got);
        far_got[tag] = got;
      end
    join_none
  end
  for (int t = 16; t < 64; t++)
    far_post(6'(t), FAR_FAA64, scratch[t%HELD_SCRATCH_LINES], '0, 128'(t % HELD_SCRATCH_LINES + 1));
  last_count = -1;
  quiet = 0;
  while (quiet < 500) begin
    @(posedge clk);
    accepted = 0;
    for (int t = 0; t < 64; t++) if (far_accepted_at[t] >= 0) accepted++;
    if (accepted == last_count) quiet++;
    else quiet = 0;
    last_count = accepted;
  end
  $display("  far channel took %0d requests with its responses held", accepted);
  if (accepted == 0) dv_error("far channel accepted nothing");

  // Run engine commands and host loads on the same lines
  foreach (upserted[u])
    submit(upserted[u] % 4, OP_UPSERT, 0, 8, placed[upserted[u]].key,
           same_value(4, 0, upserted[u] % 4, u), 0, id);
  foreach (placed[i]) submit(i % 4, OP_LOOKUP, 0, 8, placed[i].key, 0, 0, id);
  for (int q = 0; q < 4; q++) ring(q);
  loads = 0;
  foreach (pair_keys[p]) begin
    for (int b = 0; b < 2; b++) begin
      bit [511:0] data;
      bit [1:0] resp;
      bit poison;
      u_host.load(path_slot_addr(0, b == 0 ? pair_keys[p].primary : pair_keys[p].alternate, 0),
                  8'(p), data, resp, poison);
      loads++;
      if (resp != 0 || poison || data != pair_lines[p][b])
        dv_error($sformatf("host load of pair %0d line %0d: response %0d, data changed", p, b, resp));
    end
  end
  for (int k = 0; k < HELD_SCRATCH_LINES; k++) begin
    bit [511:0] data;
    bit [1:0] resp;
    bit poison;
    u_host.load(scratch[k], 8'(20 + k), data, resp, poison);
    loads++;
    if (resp != 0 || poison || data[511:64] != scratch_start[k][511:64])
      dv_error($sformatf("host load of scratch line %0d: response %0d", k, resp));
  end
  wait_idle(40000, ok);
  $display("  %0d commands and %0d host loads done with the far responses held",
           upserted.size() + placed.size(), loads);
  repeat (HELD_CYCLES) @(posedge clk);
  foreach (far_got[t])
    if (far_got[t].size() != 0) dv_error($sformatf("far tag %0d answered while held", t));

  // Let the responses go and check each one
  far_rsp_held = 0;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
    accepted = 0;
    for (int t = 0; t < 64; t++) if (far_got[t].size() != 0) accepted++;
  end while (accepted < 64 && waited < 40000);
  u_host.timeout = 20000;
  if (accepted < 64) dv_error($sformatf("only %0d of 64 far requests answered", accepted));
  foreach (pair_keys[p]) begin
    if (far_got[p].size() != 2 || far_got[p][0].status != FAR_OK ||
        far_got[p][1].status != FAR_OK || far_got[p][0].data != pair_lines[p][0] ||
        far_got[p][1].data != pair_lines[p][1] || far_got[p][0].last || !far_got[p][1].last)
      dv_error($sformatf("READ2 tag %0d: %0d beats, or a beat with the wrong status or data", p,
                         far_got[p].size()));
  end
  foreach (cas_keys[c])
    path_check_far($sformatf("CAS64 tag %0d", 8 + c), far_got[8+c], FAR_CMP_FAIL, 0,
                   cas_keys[c].value);
  for (int k = 0; k < HELD_SCRATCH_LINES; k++) begin
    int order[$];
    for (int t = 16; t < 64; t++) if (t % HELD_SCRATCH_LINES == k) order.push_back(t);
    order.sort() with (far_accepted_at[item]);
    foreach (order[j])
      path_check_far($sformatf("FAA64 tag %0d", order[j]), far_got[order[j]], FAR_OK, 1,
                     scratch_start[k][63:0] + 64'(j * (k + 1)));
  end

  // Check the table as the commands left it
  foreach (placed[i]) submit(i % 4, OP_LOOKUP, 0, 8, placed[i].key, 0, 0, id);
  for (int q = 0; q < 4; q++) ring(q);
  wait_idle(40000, ok);
  end_queue_test("far_held");
endtask

// Submit a command that the set model must not see, with one expected status and result zero
task automatic submit_refused(int queue, bit [7:0] op, int number, int length, bit [511:0] key,
                              bit [63:0] value, bit [7:0] status);
  sch_table_model model;
  bit [31:0] id;
  model = number < TABLES ? models[number] : null;
  if (number < TABLES) models[number] = null;
  submit(queue, op, number, length, key, value, 0, id);
  if (number < TABLES) models[number] = model;
  pending[id].allowed = st(status);
  pending[id].check_result = 1;
  pending[id].result = '0;
  pending[id].kick_limit = 8;
endtask

// Whether a line lies in the buckets or stash of a table
function automatic bit table_line(int number, bit [41:0] line);
  bit [41:0] base;
  bit [41:0] stash;
  base  = line_of(setups[number].base);
  stash = line_of(setups[number].stash);
  return (line >= base && line < base + (42'd1 << setups[number].log2)) ||
      (line >= stash && line < stash + 42'd8);
endfunction

// Command checks in order of precedence
task automatic test_command_checks();
  sch_case_key inline_keys[$];
  sch_case_key pointer_keys[$];
  sch_case_key key;
  bit [63:0] good_pointer;
  int expected[3][4];
  int touched;
  bit [31:0] id;
  bit ok;
  start_queue_test("command_checks");
  keys_of("ops", 0, inline_keys);
  keys_of("ops", 1, pointer_keys);
  write_records(1);
  enable_table(0);
  enable_table(1);
  enable_queue(0);
  key = pointer_keys[0];
  good_pointer = key.value;

  // Send the refused commands with no table line read or written
  rules_read_at.delete();
  start_write_watch();
  submit_refused(0, 8'h00, 0, 8, inline_keys[0].key, 1, ST_INVALID_COMMAND);
  submit_refused(0, 8'h05, 0, 8, inline_keys[0].key, 1, ST_INVALID_COMMAND);
  submit_refused(0, 8'hFF, 2, 3, inline_keys[0].key, 1, ST_INVALID_COMMAND);
  submit_refused(0, OP_LOOKUP, 64, 8, inline_keys[0].key, 0, ST_INVALID_COMMAND);
  submit_refused(0, OP_INSERT, 64, 8, inline_keys[1].key, 64'h77, ST_INVALID_COMMAND);
  submit_refused(0, OP_INSERT, 65, 8, inline_keys[1].key, 64'h77, ST_INVALID_COMMAND);
  submit_refused(0, OP_INSERT, 2, 3, inline_keys[1].key, 64'h77, ST_TABLE_DISABLED);
  submit_refused(0, OP_INSERT, 0, 7, inline_keys[2].key, 64'h77, ST_INVALID_KEY);
  submit_refused(0, OP_LOOKUP, 0, 0, inline_keys[2].key, 0, ST_INVALID_KEY);
  submit_refused(0, OP_INSERT, 0, 8, '0, 64'h77, ST_INVALID_KEY);
  submit_refused(0, OP_UPSERT, 1, 0, key.key, good_pointer, ST_INVALID_KEY);
  submit_refused(0, OP_INSERT, 1, 65, key.key, good_pointer, ST_INVALID_KEY);
  submit_refused(0, OP_INSERT, 1, 0, key.key, {good_pointer[63:6], 6'h3F}, ST_INVALID_KEY);
  submit_refused(0, OP_INSERT, 1, key.length, key.key, {good_pointer[63:48], 42'h0, good_pointer[5:0]},
                 ST_INVALID_COMMAND);
  submit_refused(0, OP_UPSERT, 1, key.length, key.key, good_pointer ^ 64'h1, ST_INVALID_COMMAND);
  submit_refused(0, OP_INSERT, 1, key.length, key.key, good_pointer ^ 64'h20, ST_INVALID_COMMAND);
  ring(0);
  wait_idle(20000, ok);
  repeat (400) @(posedge clk);
  write_watch = 0;
  touched = 0;
  foreach (rules_read_at[line]) if (table_line(0, line) || table_line(1, line) || table_line(2, line)) touched++;
  foreach (mem_writes[i])
    if (table_line(0, mem_writes[i].line) || table_line(1, mem_writes[i].line) ||
        table_line(2, mem_writes[i].line))
      touched++;
  $display("  16 refused commands completed, %0d table line reads and writes", touched);
  if (touched != 0) dv_error($sformatf("refused commands touched %0d table lines", touched));

  // Count only the INVALID_KEY completions, by opcode
  expected = '{'{1, 2, 0, 0}, '{0, 2, 1, 0}, '{0, 0, 0, 0}};
  for (int t = 0; t < 3; t++)
    for (int r = 0; r < 4; r++)
      u_reg.read_expect(stat(t, SCH_REG_STAT_LOOKUPS + 16'(4 * r)), 32'(expected[t][r]));

  // Check that a delete ignores the record pointer and that both tables still work
  submit(0, OP_DELETE, 1, key.length, key.key, {48'h0, 16'hFFFF}, 0, id);
  submit(0, OP_INSERT, 0, 8, inline_keys[1].key, inline_keys[1].value, 0, id);
  submit(0, OP_INSERT, 1, key.length, key.key, good_pointer, 0, id);
  submit(0, OP_LOOKUP, 0, 8, inline_keys[1].key, 0, 0, id);
  submit(0, OP_LOOKUP, 1, key.length, key.key, 0, 0, id);
  ring(0);
  wait_idle(20000, ok);
  end_queue_test("command_checks");
endtask
