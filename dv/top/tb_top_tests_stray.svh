// Memory responses that answer nothing

localparam bit [3:0] STRAY_UNIT_MEM = 4'd1;
localparam bit [7:0] STRAY_CODE = 8'h0D;
localparam int STRAY_ROUNDS = 3;

// Strays sent so far, and how many went out with commands open
bit [47:0] stray_infos[$];
int stray_busy;
bit stray_done;

// Send one stray of each kind on each port per round, one at a time
task automatic stray_send_all();
  stray_busy = 0;
  for (int round = 0; round < STRAY_ROUNDS; round++) begin
    for (int kind = 0; kind < 4; kind++) begin
      int port;
      bit is_write;
      int taken_before;
      int waited;
      port = kind % 2;
      is_write = kind >= 2;
      taken_before = u_mem.strays_taken(port, is_write);
      u_mem.send_stray(port, is_write);
      waited = 0;
      while (u_mem.strays_taken(port, is_write) == taken_before && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      if (u_mem.strays_taken(port, is_write) == taken_before) begin
        dv_error($sformatf("stray %s response on port %0d never taken", is_write ? "B" : "R", port
                 ));
      end else begin
        stray_infos.push_back(48'(1) << kind);
        if (pending.size() != 0) stray_busy++;
      end

      // Keep strays apart so that each makes a record of its own
      repeat (40) @(posedge clk);
    end
  end
  stray_done = 1;
endtask

// Stray R beats and B responses on both ports amid traffic
task automatic test_mem_stray();
  bit [63:0] records[$];
  bit [31:0] id;
  bit ok;
  int index;
  start_test("mem_stray");
  write_records(1);
  enable_table(0, 8, 64, 2);
  enable_table(1, 8, 64, 2);
  for (int q = 0; q < QUEUES; q++) enable_queue(q);
  read_errlog(records);
  stray_infos.delete();
  stray_done = 0;

  // Start the traffic, then the strays beside it
  run_ops(0, 24);
  fork
    stray_send_all();
  join_none
  run_ops(1, 24);
  wait_idle(30000, ok);
  while (!stray_done) @(posedge clk);
  $display("  %0d strays sent, %0d of them with commands open", stray_infos.size(), stray_busy);
  if (stray_busy != stray_infos.size())
    dv_error("some strays went out after the traffic had ended");

  // Check the traffic after the strays
  run_ops(0, 8);
  run_ops(1, 8);
  wait_idle(30000, ok);

  // Check one record per stray, in order, with its port and channel
  read_errlog(records);
  foreach (records[i])
  $display("  error log: unit %0d code %02h info %0h", records[i][59:56], records[i][55:48],
           records[i][47:0]);
  if (records.size() != stray_infos.size())
    dv_error($sformatf("%0d error records for %0d strays", records.size(), stray_infos.size()));
  index = 0;
  foreach (records[i]) begin
    if (index >= stray_infos.size()) break;
    if (records[i][59:56] != STRAY_UNIT_MEM || records[i][55:48] != STRAY_CODE ||
        records[i][47:0] != stray_infos[index])
      dv_error($sformatf(
               "record %0d: unit %0d code %02h info %0h, expected unit 1 code 0D info %0h",
               i,
               records[i][59:56],
               records[i][55:48],
               records[i][47:0],
               stray_infos[index]
               ));
    index++;
  end
  end_test("mem_stray");
endtask
