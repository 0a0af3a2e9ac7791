// Long bad-shape reads ahead of loads

localparam line_t BURST_BASE = REGION + 42'h1000;
localparam int BURST_LOADS = 8;

logic [511:0] burst_raw[HOST_SLOTS];
logic [1:0] burst_rresp[HOST_SLOTS];
logic burst_ruser[HOST_SLOTS];
int burst_beats[HOST_SLOTS];
int burst_okay[HOST_SLOTS];
bit burst_lost[HOST_SLOTS];
data_t burst_load_data[BURST_LOADS];
logic [1:0] burst_load_rresp[BURST_LOADS];
logic burst_load_ruser[BURST_LOADS];
result_t burst_load_exp[BURST_LOADS];
longint burst_load_done[BURST_LOADS];

// Bad read of 4-byte beats, ID 1 for the first and 4 upward for the rest
task automatic burst_bad_read(int index, logic [47:0] addr, logic [7:0] len);
  result_t exp;
  longint issued;
  longint done;
  logic [7:0] id;
  id = index == 0 ? 8'd1 : 8'(3 + index);
  host_read_raw(id, addr, len, 3'd2, burst_raw[index], burst_rresp[index], burst_ruser[index],
                burst_beats[index], exp, issued, done, burst_lost[index]);
  burst_okay[index] = host_last_okay_beats;
endtask

// Load of one line, IDs 2 and 3 in turn
task automatic burst_load(int index, line_t line);
  longint issued;
  host_read(8'(2 + index % 2), line, burst_load_data[index], burst_load_rresp[index],
            burst_load_ruser[index], burst_load_exp[index], issued, burst_load_done[index]);
endtask

// Send the bad reads and the loads, all queued in one cycle and accepted back
// to back in that order
task automatic burst_round(string what, int bad_reads, logic [7:0] len, int load_count,
                           bit loads_first, line_t loads);
  int first;
  int mark;
  bit order_ok;
  mark = err_codes.size();
  for (int i = 0; i < load_count; i++) preload(loads + i, random_line());

  // Queue every read in the same cycle
  for (int pass = 0; pass < 2; pass++) begin
    if ((pass == 0) == loads_first) begin
      for (int i = 0; i < load_count; i++) begin
        first = host_rd_next;
        fork
          automatic int index = i;
          burst_load(index, loads + index);
        join_none
        wait (host_rd_next == first + 1);
      end
    end else begin
      for (int i = 0; i < bad_reads; i++) begin
        first = host_rd_next;
        fork
          automatic int index = i;
          burst_bad_read(index, addr_of(BURST_BASE + 64 * index), len);
        join_none
        wait (host_rd_next == first + 1);
      end
    end
  end
  wait fork;

  // Check the bad reads
  for (int i = 0; i < bad_reads; i++) begin
    $display("%s: bad read %0d got %0d beats, %0d of them OKAY", what, i, burst_beats[i],
             burst_okay[i]);
    score.check(!burst_lost[i] && burst_beats[i] == int'(len) + 1 && burst_okay[i] == 0 &&
                burst_rresp[i] === SCH_AXI_SLVERR && burst_ruser[i] === 1'b0 &&
                burst_raw[i] === '0, $sformatf(
                "%s: ARLEN %0d read got %0d beats, %0d OKAY, RRESP %0d RUSER %0d, data %s", what,
                len, burst_beats[i], burst_okay[i], burst_rresp[i], burst_ruser[i],
                burst_raw[i] === '0 ? "zero" : "not zero"));
  end

  // Check the loads and their order per ID
  order_ok = 1'b1;
  for (int i = 0; i < load_count; i++) begin
    check_host_read($sformatf("%s load %0d", what, i), burst_load_data[i], burst_load_rresp[i],
                    burst_load_ruser[i], burst_load_exp[i]);
    if (i >= 2 && burst_load_done[i] <= burst_load_done[i-2]) order_ok = 1'b0;
  end
  $display("%s: loads answered from cycle %0d to %0d", what, burst_load_done[0],
           burst_load_done[load_count-1]);
  score.check(order_ok, $sformatf("%s: loads of one ID answered out of order", what));

  // Check one record per bad read
  wait_cycles(20);
  score.check(err_count(SCH_ERR_HOST_BAD_SHAPE, mark) == bad_reads, $sformatf(
              "%s: %0d bad shape records, expected %0d", what,
              err_count(SCH_ERR_HOST_BAD_SHAPE, mark), bad_reads));
endtask

task automatic test_shape_burst();
  u_card_mem.set_latency(60, 120);

  $display("shape_burst: ARLEN 255 of 4-byte beats, then %0d loads, RREADY high", BURST_LOADS);
  rsp_stall_pct = 0;
  burst_round("shape_burst one", 1, 8'd255, BURST_LOADS, 1'b0, BURST_BASE + 16);

  $display("shape_burst: two reads of ARLEN 99, then %0d loads, RREADY toggling", BURST_LOADS);
  rsp_stall_pct = 50;
  burst_round("shape_burst two", 2, 8'd99, BURST_LOADS, 1'b0, BURST_BASE + 32);
  rsp_stall_pct = 0;

  $display("shape_burst: one load, then %0d reads of ARLEN 255 that pass it", HOST_SLOTS - 1);
  burst_round("shape_burst pass", HOST_SLOTS - 1, 8'd255, 1, 1'b1, BURST_BASE + 48);
endtask
