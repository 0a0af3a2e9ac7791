// Memory interface tests

sch_mem_ref model;
line_addr_t pool[$];
line_addr_t owner_fau[$];
line_addr_t owner_cpl[$];
line_addr_t owner_mov[$];
int unsigned passed = 0;
int unsigned failed = 0;
int unsigned errors_at_start = 0;
longint cycle = 0;
string only_test = "";
bit mover_idle = 0;
string dump_path;

always @(posedge clk) cycle++;

// Check that nothing is accepted or offered in reset
always @(posedge clk) begin
  if (!rst_n) begin
    if ((sch_mem_fau_rd_ready || sch_mem_qm_rd_ready || sch_mem_cmp_rd_ready ||
         sch_mem_mov_rd_ready || sch_mem_fau_wr_ready || sch_mem_cpl_wr_ready ||
         sch_mem_mov_wr_ready || sch_mem_fau_rdrsp_valid || sch_mem_qm_rdrsp_valid ||
         sch_mem_cmp_rdrsp_valid || sch_mem_mov_rdrsp_valid || sch_mem_fau_wrrsp_valid ||
         sch_mem_cpl_wrrsp_valid || sch_mem_mov_wrrsp_valid || m0_axi_arvalid || m0_axi_awvalid || m0_axi_wvalid ||
         m0_axi_bready || m0_axi_rready || m1_axi_arvalid || m1_axi_awvalid || m1_axi_wvalid ||
         m1_axi_bready || m1_axi_rready) !== 1'b0) begin
      dv_error("a ready or valid output of sch_mem is not low in reset");
    end
  end
end

// Bound the memory-side requests in flight
always @(posedge clk) begin
  if (rst_n) begin
    if (u_mem.u_port0.rd_inflight > 128 || u_mem.u_port1.rd_inflight > 128) begin
      dv_error($sformatf(
               "more than 128 reads in flight on a port (%0d, %0d)",
               u_mem.u_port0.rd_inflight,
               u_mem.u_port1.rd_inflight
               ));
    end
    if (u_mem.u_port0.wr_inflight > 64 || u_mem.u_port1.wr_inflight > 64) begin
      dv_error($sformatf(
               "more than 64 writes in flight on a port (%0d, %0d)",
               u_mem.u_port0.wr_inflight,
               u_mem.u_port1.wr_inflight
               ));
    end
  end
end

// Check the AXI IDs: one per read in flight, and one per line for writes
bit read_id_busy[2][256];
bit [7:0] write_id_of[2][line_addr_t];

function automatic void check_ids(int port, bit ar_fire, bit [7:0] arid, bit r_fire, bit [7:0] rid,
                                  bit aw_fire, bit [7:0] awid, bit [47:0] awaddr);
  line_addr_t port_line;
  if (r_fire) read_id_busy[port][rid] = 0;
  if (ar_fire) begin
    if (read_id_busy[port][arid]) begin
      dv_error($sformatf("port %0d: read ID %0d reused while in flight", port, arid));
    end
    read_id_busy[port][arid] = 1;
  end
  if (aw_fire) begin
    port_line = line_addr_t'(awaddr[47:6]);
    if (write_id_of[port].exists(port_line) && write_id_of[port][port_line] != awid) begin
      dv_error($sformatf(
               "port %0d: writes to line %h use IDs %0d and %0d",
               port,
               port_line,
               write_id_of[port][port_line],
               awid
               ));
    end
    write_id_of[port][port_line] = awid;
  end
endfunction

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < 256; i++) read_id_busy[p][i] = 0;
    end
  end else begin
    check_ids(0, m0_axi_arvalid && m0_axi_arready, m0_axi_arid, m0_axi_rvalid && m0_axi_rready,
              m0_axi_rid, m0_axi_awvalid && m0_axi_awready, m0_axi_awid, m0_axi_awaddr);
    check_ids(1, m1_axi_arvalid && m1_axi_arready, m1_axi_arid, m1_axi_rvalid && m1_axi_rready,
              m1_axi_rid, m1_axi_awvalid && m1_axi_awready, m1_axi_awid, m1_axi_awaddr);
  end
end

function automatic line_data_t random_line();
  line_data_t data;
  for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom();
  return data;
endfunction

// Build a pool of lines over both ports, with known contents
task automatic make_pool(int count);
  pool.delete();
  owner_fau.delete();
  owner_cpl.delete();
  owner_mov.delete();
  model.clear();
  for (int i = 0; i < count; i++) begin
    line_addr_t line;
    line_data_t data;
    line = {$urandom(), $urandom()};
    line[IL_BIT] = i[0];
    data = random_line();
    u_mem.backdoor_write(line, data);
    model.init_line(line, data);
    pool.push_back(line);
    if (i % 6 < 2) owner_fau.push_back(line);
    else if (i % 6 < 4) owner_cpl.push_back(line);
    else owner_mov.push_back(line);
  end
endtask

function automatic line_addr_t pick(ref line_addr_t lines[$]);
  return lines[$urandom_range(lines.size()-1)];
endfunction

// Load every client with random work on the pool
function automatic void load_random(int reads, int writes);
  for (int i = 0; i < reads; i++) begin
    u_rd_fau.add(pick(pool));
    u_rd_qm.add(pick(pool));
    u_rd_cmp.add(pick(pool));
    u_rd_mov.add(pick(pool));
  end
  for (int i = 0; i < writes; i++) begin
    u_wr_fau.add(pick(owner_fau));
    u_wr_cpl.add(pick(owner_cpl));
    u_wr_mov.add(pick(owner_mov));
  end
endfunction

function automatic void set_clients(int unsigned issue_pct, int unsigned stall_pct);
  u_rd_fau.issue_pct = issue_pct;
  u_rd_qm.issue_pct = issue_pct;
  u_rd_cmp.issue_pct = issue_pct;
  u_rd_mov.issue_pct = issue_pct;
  u_wr_fau.issue_pct = issue_pct;
  u_wr_cpl.issue_pct = issue_pct;
  u_wr_mov.issue_pct = issue_pct;
  u_rd_fau.stall_pct = stall_pct;
  u_rd_qm.stall_pct = stall_pct;
  u_rd_cmp.stall_pct = stall_pct;
  u_rd_mov.stall_pct = stall_pct;
  u_wr_fau.stall_pct = stall_pct;
  u_wr_cpl.stall_pct = stall_pct;
  u_wr_mov.stall_pct = stall_pct;
  u_rd_fau.hold = 0;
  u_rd_qm.hold = 0;
  u_rd_cmp.hold = 0;
  u_rd_mov.hold = 0;
  u_wr_fau.hold = 0;
  u_wr_cpl.hold = 0;
  u_wr_mov.hold = 0;
endfunction

function automatic bit all_idle();
  return u_rd_fau.idle() && u_rd_qm.idle() && u_rd_cmp.idle() && u_rd_mov.idle() &&
      u_wr_fau.idle() && u_wr_cpl.idle() && u_wr_mov.idle();
endfunction

function automatic longint done_count();
  return u_rd_fau.completed + u_rd_qm.completed + u_rd_cmp.completed + u_rd_mov.completed +
      u_wr_fau.completed + u_wr_cpl.completed + u_wr_mov.completed;
endfunction

function automatic void drop_work();
  u_rd_fau.todo.delete();
  u_rd_qm.todo.delete();
  u_rd_cmp.todo.delete();
  u_rd_mov.todo.delete();
  u_wr_fau.todo.delete();
  u_wr_fau.todo_strb.delete();
  u_wr_cpl.todo.delete();
  u_wr_cpl.todo_strb.delete();
  u_wr_mov.todo.delete();
  u_wr_mov.todo_strb.delete();
endfunction

function automatic void flush_monitors();
  u_mon_rd_fau.channel.flush();
  u_mon_rd_qm.channel.flush();
  u_mon_rd_cmp.channel.flush();
  u_mon_rd_mov.channel.flush();
  u_mon_wr_fau.channel.flush();
  u_mon_wr_cpl.channel.flush();
  u_mon_wr_mov.channel.flush();
endfunction

// Wait until every client is idle, reporting progress
task automatic drain(int unsigned limit);
  int unsigned waited;
  waited = 0;
  while (!all_idle() && waited < limit) begin
    @(posedge clk);
    waited++;
    if (waited % 10000 == 0) begin
      $display("  cycle %0d: %0d requests done", cycle, done_count());
    end
  end
  if (!all_idle()) begin
    dv_error($sformatf(
             "not idle after %0d cycles: in flight fau rd %0d qm %0d cmp %0d mov %0d, fau wr %0d cpl wr %0d mov %0d",
             limit,
             u_rd_fau.outstanding,
             u_rd_qm.outstanding,
             u_rd_cmp.outstanding,
             u_rd_mov.outstanding,
             u_wr_fau.outstanding,
             u_wr_cpl.outstanding,
             u_wr_mov.outstanding
             ));
  end
endtask

// Reset the unit and the memory together; memory keeps its contents
task automatic apply_reset(int unsigned cycles, bit arm_first = 0);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  drop_work();
  model.clear();
  foreach (pool[i]) model.init_line(pool[i], u_mem.peek(pool[i]));
  u_mem.set_write_log(0);
  if (arm_first) begin
    u_rd_fau.present_now(pool[1]);
    u_rd_qm.present_now(pool[3]);
    u_rd_cmp.present_now(pool[5]);
    u_rd_mov.present_now(pool[7]);
    u_wr_fau.present_now(owner_fau[0]);
    u_wr_cpl.present_now(owner_cpl[0]);
    u_wr_mov.present_now(owner_mov[0]);
    @(posedge clk);
  end
  @(negedge clk);
  flush_monitors();
  rst_n = 1'b1;
endtask

// Compare the values each line received in memory with its issue order
function automatic void check_write_order();
  int lines_checked;
  lines_checked = 0;
  foreach (pool[i]) begin
    line_data_t expected[$];
    model.applied(pool[i], expected);
    if (expected.size() != u_mem.write_log_size(pool[i])) begin
      dv_error($sformatf(
               "line %h: %0d writes reached memory, expected %0d",
               pool[i],
               u_mem.write_log_size(
                   pool[i]
               ),
               expected.size()
               ));
    end else begin
      foreach (expected[k]) begin
        if (u_mem.write_log_entry(pool[i], k) != expected[k]) begin
          dv_error($sformatf("line %h: write %0d reached memory out of order", pool[i], k));
          break;
        end
      end
      if (expected.size() != 0 && u_mem.peek(pool[i]) != expected[expected.size()-1]) begin
        dv_error($sformatf("line %h: memory does not hold the last write", pool[i]));
      end
    end
    lines_checked++;
  end
  $display("  write order checked on %0d lines", lines_checked);
endfunction

task automatic report_ports();
  for (int p = 0; p < 2; p++) begin
    longint transfers;
    longint cycles;
    int rd_max;
    int wr_max;
    longint lat_min;
    longint lat_max;
    u_mem.get_stats(p, transfers, cycles, rd_max, wr_max);
    u_mem.get_latency_seen(p, lat_min, lat_max);
    $display(
        "  port %0d: %0d lines in %0d cycles (%0d%%), reads in flight max %0d, writes %0d, latency %0d to %0d",
        p, transfers, cycles, cycles == 0 ? 0 : transfers * 100 / cycles, rd_max, wr_max, lat_min,
        lat_max);
  end
endtask

task automatic begin_test(string name);
  errors_at_start = error_count;
  $display("[%0d] test %s", cycle, name);
  u_mem.clear_errors();
  u_mem.set_latency(60, 400);
  u_mem.set_reorder(1);
  u_mem.set_backpressure(0, 0, 0);
  set_clients(100, 0);
  apply_reset(4);
  make_pool(64);
  u_mem.set_write_log(1);
  u_mem.reset_stats();
  u_rd_fau.reset_stats();
  u_rd_qm.reset_stats();
  u_rd_cmp.reset_stats();
  u_rd_mov.reset_stats();
  u_rd_fau.outstanding_max = 0;
  u_rd_qm.outstanding_max  = 0;
  u_rd_cmp.outstanding_max = 0;
  u_rd_mov.outstanding_max = 0;
endtask

task automatic end_test(string name);
  if (error_count == errors_at_start) begin
    passed++;
    $display("[%0d] test %s passed", cycle, name);
  end else begin
    failed++;
    $display("[%0d] test %s FAILED (%0d errors)", cycle, name, error_count - errors_at_start);
    drop_work();
    apply_reset(4);
  end
endtask

// Reads and writes from every client, all settings random
task automatic test_random();
  begin_test("random");
  u_mem.set_backpressure(20, 20, 20);
  set_clients(70, 20);
  load_random(2000, 1500);

  // Add partial stores, as completion entries are
  for (int i = 0; i < 300; i++) begin
    line_strb_t strb;
    strb = '0;
    strb[16*$urandom_range(3)+:16] = '1;
    if (i % 3 == 0) strb = {$urandom(), $urandom()};
    u_wr_cpl.add(pick(owner_cpl), strb);
  end
  drain(400000);
  $display("  reads answered out of issue order: fau %0d, qm %0d, cmp %0d, mov %0d",
           u_rd_fau.reordered, u_rd_qm.reordered, u_rd_cmp.reordered, u_rd_mov.reordered);
  if (u_rd_fau.reordered == 0 || u_rd_qm.reordered == 0 || u_rd_cmp.reordered == 0 ||
      (u_rd_mov.reordered == 0 && !mover_idle)) begin
    dv_error("memory reordering never reached a client");
  end
  check_write_order();
  report_ports();
  end_test("random");
endtask

// One client fills both ports. Its requests wait in order, so they alternate
// between the ports to let both reach 128 reads in flight.
task automatic test_one_client();
  int rd_max[2];
  int wr_max[2];
  longint transfers;
  longint cycles;
  begin_test("one_client");
  u_mem.set_latency(400, 400);
  // Alternate the ports so both reach their limit whatever the draw
  for (int i = 0; i < 800; i++) begin
    u_rd_qm.add(pool[2 * $urandom_range(pool.size() / 2 - 1) + i % 2]);
  end
  drain(100000);
  for (int p = 0; p < 2; p++) u_mem.get_stats(p, transfers, cycles, rd_max[p], wr_max[p]);
  $display("  qm reads in flight, most seen: %0d (port 0 %0d, port 1 %0d)",
           u_rd_qm.outstanding_max, rd_max[0], rd_max[1]);
  if (rd_max[0] != 128 || rd_max[1] != 128 || u_rd_qm.outstanding_max > 256) begin
    dv_error("one client did not fill both ports");
  end
  report_ports();
  end_test("one_client");
endtask

// Keep 128 reads in flight per port at the longest latency
task automatic test_inflight();
  int rd_max[2];
  int wr_max[2];
  longint transfers;
  longint cycles;
  begin_test("inflight");
  make_pool(512);
  u_mem.set_latency(400, 400);
  for (int i = 0; i < 450; i++) begin
    u_rd_fau.add(pick(pool));
    u_rd_qm.add(pick(pool));
    u_rd_cmp.add(pick(pool));
    u_rd_mov.add(pick(pool));
  end
  drain(100000);
  for (int p = 0; p < 2; p++) u_mem.get_stats(p, transfers, cycles, rd_max[p], wr_max[p]);
  $display("  reads in flight, most seen: port 0 %0d, port 1 %0d", rd_max[0], rd_max[1]);
  if (rd_max[0] != 128 || rd_max[1] != 128) begin
    dv_error($sformatf(
             "reads in flight reached %0d and %0d, expected 128 on each port", rd_max[0], rd_max[1]
             ));
  end
  u_mem.reset_stats();
  for (int i = 0; i < 300; i++) begin
    u_wr_fau.add(pick(owner_fau));
    u_wr_cpl.add(pick(owner_cpl));
    u_wr_mov.add(pick(owner_mov));
  end
  drain(100000);
  for (int p = 0; p < 2; p++) u_mem.get_stats(p, transfers, cycles, rd_max[p], wr_max[p]);
  $display("  writes in flight, most seen: port 0 %0d, port 1 %0d", wr_max[0], wr_max[1]);
  check_write_order();
  report_ports();
  end_test("inflight");
endtask

// A burst of writes to one line per client keeps its order
task automatic test_write_order();
  line_addr_t line_a;
  line_addr_t line_b;
  line_addr_t line_c;
  begin_test("write_order");
  line_a = owner_fau[0];
  line_b = owner_cpl[1];
  line_c = owner_mov[0];
  u_mem.set_backpressure(0, 30, 30);
  set_clients(100, 30);
  for (int i = 0; i < 200; i++) begin
    u_wr_fau.add(line_a);
    u_wr_cpl.add(line_b);
    u_wr_mov.add(line_c);
    if (i % 4 == 0) begin
      u_rd_fau.add(line_a);
      u_rd_qm.add(line_b);
      u_rd_cmp.add(i % 8 == 0 ? line_a : line_b);
      u_rd_mov.add(i % 8 == 0 ? line_c : line_a);
    end
  end
  drain(200000);
  check_write_order();
  report_ports();
  end_test("write_order");
endtask

// Expect a set of read responses on one client, error data ignored
function automatic sch_elastic_seq read_set(sch_elastic_channel channel, line_addr_t lines[$],
                                            bit [1:0] errs[$]);
  sch_elastic_seq seq;
  seq = new(channel, 3000, 0);
  foreach (lines[i]) begin
    xfer_t value;
    xfer_t mask;
    value = '0;
    mask = '0;
    value[521:520] = errs[i];
    mask[521:520] = 2'b11;
    if (errs[i] == MEM_OK) begin
      value[511:0] = u_mem.peek(lines[i]);
      mask[511:0]  = '1;
    end
    seq.add(value, mask);
  end
  return seq;
endfunction

function automatic sch_elastic_seq write_set(sch_elastic_channel channel, bit [1:0] errs[$]);
  sch_elastic_seq seq;
  seq = new(channel, 3000, 0);
  foreach (errs[i]) begin
    xfer_t value;
    xfer_t mask;
    value = '0;
    mask = '0;
    value[9:8] = errs[i];
    mask[9:8] = 2'b11;
    seq.add(value, mask);
  end
  return seq;
endfunction

// SLVERR and poison reach the client that owns the request and no other
task automatic test_errors();
  sch_elastic_seq group[$];
  line_addr_t lines[$];
  bit [1:0] errs[$];
  bit ok;
  int next;
  begin_test("errors");

  // Read lines from 12 on, which the write clients leave alone here
  next = 12;

  // Directed phase, one read per line so each injected error has one owner
  for (int c = 0; c < (mover_idle ? 3 : 4); c++) begin
    lines.delete();
    errs.delete();
    for (int k = 0; k < 6; k++) begin
      line_addr_t line;
      bit [1:0] err;
      line = pool[next];
      next++;
      err = (k == 0) ? MEM_SLVERR : (k == 1) ? MEM_POISON : MEM_OK;
      if (err == MEM_SLVERR) u_mem.inject_rd_slverr(line, 1);
      if (err == MEM_POISON) u_mem.inject_poison(line, 1);
      if (err != MEM_OK) model.expect_read_error(line, err);
      lines.push_back(line);
      errs.push_back(err);
      if (c == 0) u_rd_fau.add(line);
      if (c == 1) u_rd_qm.add(line);
      if (c == 2) u_rd_cmp.add(line);
      if (c == 3) u_rd_mov.add(line);
    end
    group.push_back(read_set(
                    c == 0 ? u_mon_rd_fau.channel :
                             c == 1 ? u_mon_rd_qm.channel :
                                      c == 2 ? u_mon_rd_cmp.channel : u_mon_rd_mov.channel,
                    lines,
                    errs
                    ));
  end
  for (int c = 0; c < (mover_idle ? 2 : 3); c++) begin
    errs.delete();
    for (int k = 0; k < 4; k++) begin
      line_addr_t line;
      line = (c == 0) ? owner_fau[k] : (c == 1) ? owner_cpl[k] : owner_mov[k];
      errs.push_back(k == 0 ? MEM_SLVERR : MEM_OK);
      if (k == 0) begin
        u_mem.inject_wr_slverr(line, 1);
        model.expect_write_error(line);
      end
      if (c == 0) u_wr_fau.add(line);
      else if (c == 1) u_wr_cpl.add(line);
      else u_wr_mov.add(line);
    end
    group.push_back(write_set(
                    c == 0 ? u_mon_wr_fau.channel :
                             c == 1 ? u_mon_wr_cpl.channel : u_mon_wr_mov.channel,
                    errs
                    ));
  end
  expect_concurrent(group, ok);
  drain(20000);
  ok = check_drained(u_mon_rd_fau.channel);
  ok = check_drained(u_mon_rd_qm.channel);
  ok = check_drained(u_mon_rd_cmp.channel);
  ok = check_drained(u_mon_rd_mov.channel);
  ok = check_drained(u_mon_wr_fau.channel);
  ok = check_drained(u_mon_wr_cpl.channel);
  ok = check_drained(u_mon_wr_mov.channel);
  $display("  directed errors: reads %0d %0d %0d %0d, writes %0d %0d %0d", u_rd_fau.errors_seen,
           u_rd_qm.errors_seen, u_rd_cmp.errors_seen, u_rd_mov.errors_seen, u_wr_fau.errors_seen,
           u_wr_cpl.errors_seen, u_wr_mov.errors_seen);

  // Random phase, error lines read once amid traffic on the other lines
  u_mem.set_backpressure(10, 10, 10);
  set_clients(80, 10);
  for (int i = 0; i < 24; i++) begin
    line_addr_t line;
    line = {$urandom(), $urandom()};
    u_mem.backdoor_write(line, random_line());
    if (i % 2 == 0) begin
      u_mem.inject_rd_slverr(line, 1);
      model.expect_read_error(line, MEM_SLVERR);
    end else begin
      u_mem.inject_poison(line, 1);
      model.expect_read_error(line, MEM_POISON);
    end
    model.init_line(line, u_mem.peek(line));
    case (i % 4)
      0: u_rd_fau.add(line);
      1: u_rd_qm.add(line);
      2: u_rd_cmp.add(line);
      default: u_rd_mov.add(line);
    endcase
    load_random(10, 10);
  end

  // Give every write client an injected SLVERR amid the traffic
  for (int c = 0; c < 3; c++) begin
    line_addr_t line;
    line = (c == 0) ? owner_fau[4] : (c == 1) ? owner_cpl[4] : owner_mov[4];
    u_mem.inject_wr_slverr(line, 1);
    model.expect_write_error(line);
    if (c == 0) u_wr_fau.add(line);
    else if (c == 1) u_wr_cpl.add(line);
    else u_wr_mov.add(line);
    load_random(10, 10);
  end
  drain(200000);
  check_write_order();
  $display("  errors seen: reads %0d %0d %0d %0d, writes %0d %0d %0d", u_rd_fau.errors_seen,
           u_rd_qm.errors_seen, u_rd_cmp.errors_seen, u_rd_mov.errors_seen, u_wr_fau.errors_seen,
           u_wr_cpl.errors_seen, u_wr_mov.errors_seen);
  report_ports();
  end_test("errors");
endtask

// Client response backpressure, heavy and then one client held
task automatic test_backpressure();
  begin_test("backpressure");
  set_clients(100, 70);
  load_random(1000, 800);
  drain(400000);
  load_random(100, 100);
  u_rd_qm.hold  = 1;
  u_wr_cpl.hold = 1;
  repeat (3000) @(posedge clk);
  $display("  qm reads and cpl writes held: %0d and %0d in flight", u_rd_qm.outstanding,
           u_wr_cpl.outstanding);
  u_rd_qm.hold  = 0;
  u_wr_cpl.hold = 0;
  load_random(100, 100);
  u_rd_mov.hold = 1;
  u_wr_mov.hold = 1;
  repeat (3000) @(posedge clk);
  $display("  mov reads and writes held: %0d and %0d in flight", u_rd_mov.outstanding,
           u_wr_mov.outstanding);
  u_rd_mov.hold = 0;
  u_wr_mov.hold = 0;
  drain(400000);
  check_write_order();
  report_ports();
  end_test("backpressure");
endtask

// Fixed memory latency
task automatic test_latency(int unsigned latency);
  string name;
  name = $sformatf("latency%0d", latency);
  begin_test(name);
  u_mem.set_latency(latency, latency);
  load_random(1000, 1000);
  drain(200000);
  check_write_order();
  report_ports();
  end_test(name);
endtask

// Reset with traffic in flight, then requests in the first cycle after it
task automatic test_reset();
  sch_elastic_seq group[$];
  bit [1:0] one_ok[$];
  line_addr_t lines[$];
  bit ok;
  begin_test("reset");
  u_mem.set_latency(60, 200);
  set_clients(100, 10);
  load_random(200, 200);
  repeat (400) @(posedge clk);
  $display("  reset with %0d reads and %0d writes in flight",
           u_rd_fau.outstanding + u_rd_qm.outstanding + u_rd_cmp.outstanding +
               u_rd_mov.outstanding,
           u_wr_fau.outstanding + u_wr_cpl.outstanding + u_wr_mov.outstanding);
  apply_reset(3, 1);
  one_ok = {MEM_OK};
  lines  = {pool[1]};
  group.push_back(read_set(u_mon_rd_fau.channel, lines, one_ok));
  lines = {pool[3]};
  group.push_back(read_set(u_mon_rd_qm.channel, lines, one_ok));
  lines = {pool[5]};
  group.push_back(read_set(u_mon_rd_cmp.channel, lines, one_ok));
  lines = {pool[7]};
  if (!mover_idle) group.push_back(read_set(u_mon_rd_mov.channel, lines, one_ok));
  group.push_back(write_set(u_mon_wr_fau.channel, one_ok));
  group.push_back(write_set(u_mon_wr_cpl.channel, one_ok));
  if (!mover_idle) group.push_back(write_set(u_mon_wr_mov.channel, one_ok));
  expect_concurrent(group, ok);
  drain(5000);
  $display("  first-cycle requests answered");
  u_mem.set_write_log(1);
  load_random(100, 100);
  drain(200000);
  report_ports();
  end_test("reset");
endtask

// Unloaded read latency through the unit at a fixed memory latency of 60
task automatic test_idle_latency();
  longint most;
  begin_test("idle_latency");
  u_mem.set_latency(60, 60);
  for (int i = 0; i < 20; i++) read_alone(i);
  most = u_rd_fau.latency_max;
  if (u_rd_qm.latency_max > most) most = u_rd_qm.latency_max;
  if (u_rd_cmp.latency_max > most) most = u_rd_cmp.latency_max;
  if (u_rd_mov.latency_max > most) most = u_rd_mov.latency_max;

  // The memory model itself takes 61 cycles from AR to the R transfer
  $display("  read latency at the client %0d to %0d cycles, %0d added by the unit",
           u_rd_fau.latency_min, most, most - 61);
  if (most - 61 > 15) dv_error($sformatf("unit adds %0d cycles to a read, budget 15", most - 61));
  end_test("idle_latency");
endtask

// Issue one read at a time from each client in turn
task automatic read_alone(int index);
  line_addr_t line;
  line = pick(pool);
  case (index % 4)
    0: u_rd_fau.add(line);
    1: u_rd_qm.add(line);
    2: u_rd_cmp.add(line);
    default: u_rd_mov.add(line);
  endcase
  drain(2000);
endtask

function automatic bit selected(string name);
  return only_test == "" || only_test == name;
endfunction

// Start with a falling reset edge so that asynchronous resets take effect
initial begin
  rst_n = 1'b1;
  #1 rst_n = 1'b0;
end

initial begin
  model = new();
  u_rd_fau.model = model;
  u_rd_qm.model = model;
  u_rd_cmp.model = model;
  u_rd_mov.model = model;
  u_wr_fau.model = model;
  u_wr_cpl.model = model;
  u_wr_mov.model = model;
  if (!$value$plusargs("TEST=%s", only_test)) only_test = "";

  // Leave the mover's clients without work, as the test ran before they were driven
  mover_idle = $test$plusargs("MOVER_IDLE");
  u_rd_mov.muted = mover_idle;
  u_wr_mov.muted = mover_idle;
  $display("sch_mem test, IL_BIT %0d%s", IL_BIT, mover_idle ? ", mover clients idle" : "");
  make_pool(64);

  if (selected("reset_first")) begin
    // The very first reset, from the simulator's initial state
    begin_test("reset_first");
    apply_reset(2, 1);
    drain(5000);
    end_test("reset_first");
  end
  if (selected("random")) test_random();
  if (selected("inflight")) test_inflight();
  if (selected("one_client")) test_one_client();
  if (selected("write_order")) test_write_order();
  if (selected("errors")) test_errors();
  if (selected("backpressure")) test_backpressure();
  if (selected("latency60")) test_latency(60);
  if (selected("latency400")) test_latency(400);
  if (selected("reset")) test_reset();
  if (selected("idle_latency")) test_idle_latency();

  // Write card memory out for offline checks when asked
  if ($value$plusargs("DUMP=%s", dump_path)) begin
    int lines;
    u_mem.dump(dump_path, lines);
    $display("card memory: %0d lines written to %s", lines, dump_path);
  end

  dv_summary(passed, failed);
  $finish;
end
