// Tests of ordering and progress rules

// Read IDs of both memory ports to card lines, and the cycle each watched line's data returned
bit [41:0] rules_read_line0[bit [7:0]];
bit [41:0] rules_read_line1[bit [7:0]];
longint rules_data_at[bit [41:0]];
longint rules_read_at[bit [41:0]];

always @(posedge clk) begin
  if (!rst_n) begin
    rules_read_line0.delete();
    rules_read_line1.delete();
  end else begin
    if (m0_axi_arvalid && m0_axi_arready) begin
      rules_read_line0[m0_axi_arid] = card_line(0, m0_axi_araddr);
      rules_read_at[card_line(0, m0_axi_araddr)] = cycle;
    end
    if (m1_axi_arvalid && m1_axi_arready) begin
      rules_read_line1[m1_axi_arid] = card_line(1, m1_axi_araddr);
      rules_read_at[card_line(1, m1_axi_araddr)] = cycle;
    end
    if (m0_axi_rvalid && m0_axi_rready && rules_read_line0.exists(m0_axi_rid))
      rules_data_at[rules_read_line0[m0_axi_rid]] = cycle;
    if (m1_axi_rvalid && m1_axi_rready && rules_read_line1.exists(m1_axi_rid))
      rules_data_at[rules_read_line1[m1_axi_rid]] = cycle;
  end
end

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

// Two lookups in one fetch of queue 0. The first has its primary bucket in a buffer set whose
// eight ways hold lines with four FAA64s each waiting for their fills, and the second shares
// the first's alternate bucket, so its pair read must wait behind the first one's. Round 0
// runs the same lookups on idle sets and measures the stages outside the serialization
// point. From the second lookup's command data to the CQ write, a later round may add at most
// the bound of the first pair read and its own, and the CQ line's gather time.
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

    // Each line's FAA64s return the old words of a chain of additions, in acceptance order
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

    // Time from the second command's data to the last CQ line write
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
