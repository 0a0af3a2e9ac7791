// Interleave parameter and long bad-shape host reads

localparam bit [7:0] PARAMS_BAD_SHAPE = 8'h07;
localparam bit [3:0] PARAMS_UNIT_FAU = 4'd2;
localparam int PARAMS_LOADS = 8;

// Port and port byte address of a card line
function automatic int params_port(line_addr_t line);
  return int'(line[IL_BIT]);
endfunction

function automatic bit [47:0] params_port_addr(line_addr_t line);
  line_addr_t low_mask;
  line_addr_t port_line;
  low_mask  = (line_addr_t'(1) << IL_BIT) - 1;
  port_line = ((line >> (IL_BIT + 1)) << IL_BIT) | (line & low_mask);
  return {port_line[41:0], 6'h0};
endfunction

// PARAMS, and host fills on the port that bit IL_BIT of the line picks
task automatic test_params_il();
  sch_case_key keys[$];
  line_addr_t lines[$];
  line_data_t pattern;
  bit [511:0] data;
  bit [47:0] addr;
  bit [31:0] id;
  bit [1:0] resp;
  bit poison;
  bit ok;
  int port;
  start_test("params_il");
  $display("  interleave bit %0d", IL_BIT);
  u_reg.read_expect(SCH_REG_PARAMS, 32'h0000_1040 | (32'(IL_BIT) << SCH_REG_PARAMS_IL_BIT_LSB));

  // Place two lines on each port, told apart by the interleave bit alone
  lines.push_back(line_of(SCRATCH) + 42'd8);
  lines.push_back(line_of(SCRATCH) + 42'd8 | (line_addr_t'(1) << IL_BIT));
  lines.push_back(line_of(SCRATCH) + 42'd12);
  lines.push_back(line_of(SCRATCH) + 42'd12 | (line_addr_t'(1) << IL_BIT));
  foreach (lines[i]) u_mem.backdoor_write(lines[i], {16{32'hA11E_0000 + 32'(i)}});

  // Load each line alone and find its fill on one port only
  foreach (lines[i]) begin
    port_reads[0].delete();
    port_reads[1].delete();
    port_watch = 1;
    u_host.load({lines[i], 6'h0}, 8'(i + 1), data, resp, poison);
    port_watch = 0;
    pattern = {16{32'hA11E_0000 + 32'(i)}};
    port = params_port(lines[i]);
    addr = params_port_addr(lines[i]);
    $display("  line %0h: %0d reads on port 0, %0d on port 1, expected port %0d address %0h",
             lines[i], port_reads[0].size(), port_reads[1].size(), port, addr);
    if (resp != 0 || poison || data != pattern)
      dv_error($sformatf(
               "load of line %0h: response %0d, poison %0d, data %s",
               lines[i],
               resp,
               poison,
               data == pattern ? "right" : "wrong"
               ));
    if (port_reads[port].size() != 1 || port_reads[1-port].size() != 0)
      dv_error($sformatf(
               "line %0h: %0d reads on port %0d and %0d on port %0d, expected one on %0d",
               lines[i],
               port_reads[port].size(),
               port,
               port_reads[1-port].size(),
               1 - port,
               port
               ));
    else if (port_reads[port][0] != addr)
      dv_error(
          $sformatf(
          "line %0h read at port address %0h, expected %0h", lines[i], port_reads[port][0], addr));
  end

  // Run one insert and one lookup through the engine
  keys_of("ops", 0, keys);
  enable_table(0);
  enable_queue(0);
  submit(0, OP_INSERT, 0, keys[0].length, keys[0].key, keys[0].value, 0, id);
  submit(0, OP_LOOKUP, 0, keys[0].length, keys[0].key, 0, 0, id);
  ring(0);
  wait_idle(5000, ok);
  end_test("params_il");
endtask

// Check the beats of one bad-shape read: SLVERR, data zero, RLAST on the last
function automatic void params_check_refused(string what, read_beat_t beats[$], int count);
  int bad;
  bad = 0;
  if (beats.size() != count)
    dv_error($sformatf("%s: %0d beats, expected %0d", what, beats.size(), count));
  foreach (beats[i]) begin
    if (beats[i].resp != RESP_CODE_SLVERR || beats[i].data != '0 || beats[i].poison ||
        beats[i].last != (i == count - 1)) begin
      if (bad < 4)
        dv_error($sformatf(
                 "%s beat %0d: RRESP %0d, RUSER %0d, RLAST %0d, data %s",
                 what,
                 i,
                 beats[i].resp,
                 beats[i].poison,
                 beats[i].last,
                 beats[i].data == '0 ? "zero" : "not zero"
                 ));
      bad++;
    end
  end
  $display("  %s: %0d beats, %0d wrong", what, beats.size(), bad);
endfunction

// Check the single-beat loads of one ID, in the order they were sent
function automatic void params_check_loads(bit [7:0] id, read_beat_t beats[$],
                                           line_data_t expected[$]);
  $display("  ID %0d: %0d load beats for %0d loads", id, beats.size(), expected.size());
  if (beats.size() != expected.size())
    dv_error($sformatf("ID %0d: %0d load beats, expected %0d", id, beats.size(), expected.size()));
  foreach (beats[i]) begin
    if (i >= expected.size()) break;
    if (beats[i].resp != 0 || beats[i].poison || !beats[i].last || beats[i].data != expected[i])
      dv_error($sformatf(
               "ID %0d load %0d: RRESP %0d, RUSER %0d, RLAST %0d, data %s",
               id,
               i,
               beats[i].resp,
               beats[i].poison,
               beats[i].last,
               beats[i].data == expected[i] ? "right" : "wrong"
               ));
  end
endfunction

// Bad-shape reads of many beats, each followed at once by single-line loads
// with two other IDs. The loads run beside the refused beats.
task automatic params_bad_reads(string what, int reads, int beats, bit [47:0] first_addr,
                                int line_offset);
  read_beat_t got[$];
  line_data_t expected[2][$];
  bit [63:0] records[$];
  bit accepted;
  for (int r = 0; r < reads; r++) begin
    u_host.read_issue(first_addr + 48'(r * 'h1000), 8'd1, 8'(beats - 1), 3'd2, accepted);
    if (!accepted) dv_error($sformatf("%s: bad read %0d not accepted", what, r));
  end
  for (int i = 0; i < PARAMS_LOADS; i++) begin
    line_addr_t line;
    line = line_of(SCRATCH) + line_addr_t'(line_offset + i);
    u_host.read_issue({line, 6'h0}, 8'(2 + i % 2), 8'd0, 3'd6, accepted);
    if (!accepted) dv_error($sformatf("%s: load %0d not accepted", what, i));
    expected[i%2].push_back(u_mem.peek(line));
  end
  $display("  %s: every AR taken at cycle %0d", what, cycle);

  // Take the refused beats of every bad read in order, then the loads of each ID
  u_host.read_take(8'd1, reads * beats, got);
  for (int r = 0; r < reads; r++)
    params_check_refused($sformatf("%s, bad read %0d", what, r), got[r*beats:(r+1)*beats-1], beats);
  for (int n = 0; n < 2; n++) begin
    u_host.read_take(8'(2 + n), PARAMS_LOADS / 2, got);
    params_check_loads(8'(2 + n), got, expected[n]);
  end

  // Expect one record for each bad read, with its address
  read_errlog(records);
  foreach (records[i])
    $display(
        "  error log: unit %0d code %02h info %0h",
        records[i][59:56],
        records[i][55:48],
        records[i][47:0]
    );
  if (records.size() != reads)
    dv_error($sformatf("%s: %0d error records, expected %0d", what, records.size(), reads));
  for (int r = 0; r < reads; r++)
    if (!has_record(records, PARAMS_UNIT_FAU, PARAMS_BAD_SHAPE, first_addr + 48'(r * 'h1000)))
      dv_error($sformatf("%s: no HOST_BAD_SHAPE record of %0h", what, first_addr + 48'(r * 'h1000)
               ));
endtask

task automatic test_host_bad_long();
  start_test("host_bad_long");

  // Use the shortest latency of the memory controllers, so that the loads
  // are answered inside the block while refused beats are still being sent
  u_mem.set_latency(60, 60);
  for (int i = 0; i < 2 * PARAMS_LOADS; i++)
    u_mem.backdoor_write(line_of(SCRATCH) + line_addr_t'(64 + i), {16{32'h10AD_0000 + 32'(i)}});

  // Send 256 beats with RREADY high, right after reset
  $display("  one read of 256 beats of 4 bytes, then %0d loads", PARAMS_LOADS);
  params_bad_reads("256 beats", 1, 256, SCRATCH + 48'h4000, 64);

  // Send two reads of 100 beats back to back with RREADY toggling
  $display("  two reads of 100 beats, then %0d loads, RREADY toggling", PARAMS_LOADS);
  u_host.rsp_hold_pct = 50;
  params_bad_reads("100 beats", 2, 100, SCRATCH + 48'h8000, 64 + PARAMS_LOADS);
  u_host.rsp_hold_pct = 0;
  end_test("host_bad_long");
endtask
