// Path steps, ECC, maintenance and reset

// A host atomic between two move steps makes the next step fail
task automatic test_move_cas();
  line_t root;
  line_t middle;
  line_t tail;
  slot_t key;
  slot_t victim;
  slot_t pointer;
  result_t got;
  longint took;
  bit quiet;
  u_card_mem.set_latency(60, 400);
  u_card_mem.set_reorder(1);
  root = REGION + 1;
  middle = REGION + 2;
  tail = REGION + 3;
  key = {$urandom(), $urandom(), $urandom(), $urandom() | 1};
  victim = {$urandom(), $urandom(), $urandom(), $urandom() | 1};
  preload(root, slot_set(random_line(), 0, 1'b1, key));
  preload(middle, slot_set(random_line(), 2, 1'b1, victim));
  preload(tail, slot_set(random_line(), 3, 1'b1, '0));

  $display("move_cas: first step of the path, middle slot 2 to tail slot 3");
  eng_checked("path step 1", 2, SCH_EOP_MOVE, middle, tail, 2, 3, 1'b1, victim, '0, got);
  score.check(got.status == SCH_FST_OK && got.applied, "path step 1 applied");

  $display("move_cas: host CAS64 fills the freed destination slot");
  far_checked("host CAS64 on the destination key", SCH_FAR_CAS64, word_addr(middle, 4), 0, '0,
              128'h1234_5678, got);
  score.check(got.status == SCH_FST_OK, "host CAS64 on the destination applied");

  $display("move_cas: second step must fail and write nothing");
  u_wr_mon.channel.flush();
  eng_checked("path step 2 after host CAS", 2, SCH_EOP_MOVE, root, middle, 0, 2, 1'b1, key, '0,
              got);
  score.check(got.status == SCH_FST_CMP_FAIL && !got.applied, "path step 2 refused");
  sch_elastic_pkg::expect_quiet(u_wr_mon.channel, 200, quiet);
  score.check(quiet, "no line write after the refused step");
  eng_checked("path lines after the refused step", 0, SCH_EOP_RD2, root, middle, 0, 0, 1'b1, '0, '0,
              got);

  // Host CAS on the source value between steps
  root = REGION + 5;
  tail = REGION + 6;
  key  = {$urandom(), $urandom(), $urandom(), $urandom() | 1};
  preload(root, slot_set(random_line(), 1, 1'b1, key));
  preload(tail, slot_set(random_line(), 0, 1'b1, '0));
  $display("move_cas: host CAS64 on the source value, then the step");
  eng_checked("source warm", 2, SCH_EOP_RD2, root, tail, 0, 0, 1'b1, '0, '0, got);
  far_checked("host CAS64 on the source value", SCH_FAR_CAS64, word_addr(root, 3), 0, {
              64'd0, key[127:64]}, {64'd0, ~key[127:64]}, got);
  wait_cycles(400);
  u_wr_mon.channel.flush();
  eng_checked("step after host CAS on source", 2, SCH_EOP_MOVE, root, tail, 1, 0, 1'b1, key, '0,
              got);
  score.check(got.status == SCH_FST_CMP_FAIL && !got.applied, "step refused after source change");
  sch_elastic_pkg::expect_quiet(u_wr_mon.channel, 200, quiet);
  score.check(quiet, "no line write after the step refused on its source");

  // Pointer slots, host SWAP64 on the source slot
  root = REGION + 7;
  tail = REGION + 8;
  pointer = {64'd0, 16'hBEEF, 48'h0000_1234_5678};
  preload(root, slot_set(random_line(), 4, 1'b0, pointer));
  preload(tail, slot_set(random_line(), 7, 1'b0, '0));
  $display("move_cas: pointer slot, host SWAP64 between steps");
  far_checked("host SWAP64 on the pointer slot", SCH_FAR_SWAP64, word_addr(root, 4), 0, '0, {
              64'd0, 16'hBEEF, 48'h0000_9999_0000}, got);
  eng_checked("pointer step after host SWAP", 2, SCH_EOP_MOVE, root, tail, 4, 7, 1'b0, pointer, '0,
              got);
  score.check(got.status == SCH_FST_CMP_FAIL && !got.applied, "pointer step refused");
  eng_checked("pointer step with the new content", 2, SCH_EOP_MOVE, root, tail, 4, 7, 1'b0,
              model_slot(root, 4, 1'b0), '0, got);
  score.check(got.status == SCH_FST_OK && got.applied, "pointer step with the new content applied");

  maintenance(SCH_MNT_FLUSH, REGION, 42'hF, took);
  check_card_memory("move_cas card memory", REGION, 9);
endtask

task automatic test_ecc();
  line_t line;
  result_t got;
  result_t exp;
  longint issued;
  longint done;
  int corr_before;
  int uncorr_before;
  int mark;
  u_card_mem.set_latency(60, 120);
  for (int i = 0; i < 8; i++) preload(REGION + i, random_line());

  $display("ecc: single-bit inject on a buffer write");
  line = REGION + 0;
  host_read_checked("ecc single warm", 8'd1, line);
  corr_before = ecc_corr_count;
  ecc_inject(2'b01);
  far_checked("ecc single SWAP64", SCH_FAR_SWAP64, word_addr(line, 3), 0, '0, 128'h1111, got);
  far_checked("ecc single read back", SCH_FAR_CAS64, word_addr(line, 3), 0, 128'h1111, 128'h2222,
              got);
  host_read_checked("ecc single load", 8'd1, line);
  wait_cycles(10);
  score.check(ecc_corr_count > corr_before, $sformatf(
              "corrected count %0d, was %0d", ecc_corr_count, corr_before));

  $display("ecc: double-bit inject on a buffer write");
  line = REGION + 1;
  host_read_checked("ecc double warm", 8'd1, line);
  uncorr_before = ecc_uncorr_count;
  mark = err_codes.size();
  ecc_inject(2'b10);
  far_checked("ecc double SWAP64", SCH_FAR_SWAP64, word_addr(line, 6), 0, '0, 128'h3333, got);
  model.poison(line);
  far_checked("ecc double CAS64 gets POISONED", SCH_FAR_CAS64, word_addr(line, 6), 0, 128'h3333,
              128'h4444, got);
  eng_checked("ecc double RD1 gets POISONED", 0, SCH_EOP_RD1, line, line, 0, 0, 1'b1, '0, '0, got);
  host_read_checked("ecc double load has poison", 8'd1, line);
  wait_cycles(10);
  score.check(ecc_uncorr_count > uncorr_before, "uncorrectable count rises");
  expect_log("ecc double", SCH_ERR_ECC_UNCORR, mark);
  host_write_checked("partial store to a poisoned buffer line", 8'd2, line, random_line(), 64'hFF);
  host_write_checked("full store clears the poison", 8'd2, line, random_line(), '1);
  host_read_checked("load after the full store", 8'd1, line);
  far_checked("CAS64 after the full store", SCH_FAR_CAS64, word_addr(line, 6), 0, {
              64'd0, model_word(line, 6)}, 128'h5, got);

  $display("ecc: full-line store to a line poisoned in card memory");
  line = REGION + 2;
  u_card_mem.inject_poison(line, 1000);
  host_write_checked("full store over card poison", 8'd3, line, random_line(), '1);
  host_read_checked("load after the full store over card poison", 8'd3, line);
  far_checked("FAA64 after the full store over card poison", SCH_FAR_FAA64, word_addr(line, 0), 0,
              '0, 128'd9, got);

  $display("ecc: partial store to a line poisoned in card memory");
  line = REGION + 3;
  u_card_mem.inject_poison(line, 1000);
  model.poison(line);
  host_write_checked("partial store over card poison", 8'd4, line, random_line(), 64'hFF00);
  host_read_checked("load of a line poisoned in card memory", 8'd4, line);
  u_card_mem.clear_errors();
endtask

task automatic test_maint();
  line_t region;
  line_t line;
  data_t value;
  longint took;
  int done_before;
  result_t got;
  int pending;
  region = REGION + 128;
  u_card_mem.set_latency(60, 400);
  u_card_mem.set_reorder(1);
  for (int i = 0; i < 64; i++) preload(region + i, random_line());
  for (int i = 0; i < 4; i++) preload(REGION + 256 + i, random_line());

  $display("maint: writes in and outside the region, then flush");
  for (int i = 0; i < 8; i++) begin
    far_checked("maint SWAP64", SCH_FAR_SWAP64, word_addr(region + i, i), 0, '0, 128'(i + 1), got);
    host_write_checked("maint store", 8'(i), region + i + 8, random_line(), random_strb());
  end
  host_write_checked("maint store outside", 8'd9, REGION + 256, random_line(), random_strb());
  done_before = mnt_done_count;
  maintenance(SCH_MNT_FLUSH, region, 42'h3F, took);
  $display("maint: flush took %0d cycles", took);
  score.check(mnt_done_count == done_before + 1, "flush gives one done pulse");
  check_card_memory("flush", region, 16);

  $display("maint: flush while stores and atomics are in flight");
  pending = 0;
  for (int n = 0; n < 32; n++) begin
    automatic line_t target = region + 32 + (n % 16);
    pending++;
    fork
      begin
        automatic result_t r;
        if (n % 2 == 0)
          far_checked("SWAP64 under flush", SCH_FAR_SWAP64, word_addr(target, 1), 0, '0,
                      128'(n + 100), r);
        else host_write_checked("store under flush", 8'(20 + n % 16), target, random_line(), '1);
        pending--;
      end
    join_none
  end
  wait_cycles(30);
  done_before = mnt_done_count;
  maintenance(SCH_MNT_FLUSH, region, 42'h3F, took);
  $display("maint: flush under traffic took %0d cycles, %0d requests still waiting", took, pending);
  while (pending != 0) @(posedge clk);
  maintenance(SCH_MNT_FLUSH, region, 42'h3F, took);
  check_card_memory("flush under traffic", region + 32, 16);

  $display("maint: invalidate drops lines so the next access refills");
  value = random_line();
  u_card_mem.backdoor_write(region + 0, value);
  model.set(region + 0, value);
  maintenance(SCH_MNT_INVALIDATE, region, 42'h3F, took);
  $display("maint: invalidate took %0d cycles", took);
  host_read_checked("load after invalidate sees card memory", 8'd1, region + 0);

  $display("maint: invalidate while FAA64 requests run on the region");
  pending = 0;
  fork
    begin
      for (int n = 0; n < 120; n++) begin
        automatic line_t target = region + 1 + (n % 4);
        pending++;
        fork
          begin
            automatic result_t r;
            far_checked("maint FAA64 under invalidate", SCH_FAR_FAA64, word_addr(target, 0), 0, '0,
                        128'd1, r);
            pending--;
          end
        join_none
        @(posedge clk);
        wait_cycles($urandom_range(6));
      end
      while (!(pending == 0)) @(posedge clk);
    end
    begin
      for (int k = 0; k < 3; k++) begin
        wait_cycles(100);
        maintenance(SCH_MNT_INVALIDATE, region, 42'h3F, took);
        $display("maint: invalidate under traffic took %0d cycles", took);
      end
    end
  join
  maintenance(SCH_MNT_FLUSH, region, 42'h3F, took);
  check_card_memory("after invalidate under traffic", region, 16);

  $display("maint: invalidate drops a poisoned line");
  line = region + 20;
  host_read_checked("poisoned line warm", 8'd1, line);
  ecc_inject(2'b10);
  far_checked("SWAP64 with double inject", SCH_FAR_SWAP64, word_addr(line, 0), 0, '0, 128'h99, got);
  model.poison(line);
  host_read_checked("poisoned buffer line", 8'd1, line);
  maintenance(SCH_MNT_INVALIDATE, line, 42'h0, took);
  model.set(line, u_card_mem.peek(line));
  host_read_checked("load after invalidating the poisoned line", 8'd1, line);
  score.check(u_card_mem.peek(line) == slot_set(u_card_mem.peek(line), 0, 1'b0, 128'h99),
              "card memory holds the SWAP64 value");
endtask

// Traffic that only checks what comes back, for the reset test
bit traffic_on = 0;

// The streams issue at a fixed rate. The reduced unit takes a fill for
// almost every request, since 24 lines pass through its 8 buffer lines, and
// serves about one request per 60 cycles, so the streams issue 12 times less
// often there to keep the backlog within the drain limit.
localparam int RESET_PACE = LINES >= 64 ? 1 : 12;

task automatic reset_traffic();
  fork
    for (int n = 0; traffic_on; n++) begin
      automatic line_t line = REGION + (n % 8);
      fork
        begin
          automatic result_t got;
          automatic result_t exp;
          automatic longint  issued;
          automatic longint  done;
          if (traffic_on) begin
            far_op(SCH_FAR_FAA64, word_addr(line, 0), 0, '0, 128'd1, got, exp, issued, done);
            if (!got.lost) check_far("reset traffic FAA64", SCH_FAR_FAA64, got, exp);
          end
        end
      join_none
      wait_cycles(3 * RESET_PACE);
    end
    for (int n = 0; traffic_on; n++) begin
      automatic int index = n % 8;
      fork
        begin
          automatic logic [1:0] bresp;
          automatic logic [1:0] exp_resp;
          automatic longint issued;
          automatic longint done;
          automatic bit lost;
          if (traffic_on) begin
            host_write_raw(8'(index), addr_of(REGION + 8 + index), 8'd0, 3'd6, random_line(),
                           random_strb(), bresp, exp_resp, issued, done, lost);
            if (!lost) score.check(bresp === exp_resp, "reset traffic store BRESP");
          end
        end
      join_none
      wait_cycles(5 * RESET_PACE);
    end
    for (int n = 0; traffic_on; n++) begin
      automatic line_t line = REGION + 16 + (n % 8);
      fork
        begin
          automatic result_t got;
          automatic result_t exp;
          automatic longint  issued;
          automatic longint  done;
          if (traffic_on) begin
            eng_op(2, SCH_EOP_CAS, line, line, 1, 0, 1'b1, model_slot(line, 1, 1'b1), {
                   $urandom(), $urandom(), $urandom(), $urandom()}, got, exp, issued, done);
            if (!got.lost) check_eng("reset traffic CAS", SCH_EOP_CAS, 1'b1, got, exp);
          end
        end
      join_none
      wait_cycles(4 * RESET_PACE);
    end
  join
endtask

task automatic test_reset();
  result_t got  [3];
  longint  took;
  u_card_mem.set_latency(60, 400);
  u_card_mem.set_reorder(1);
  for (int i = 0; i < 24; i++) preload(REGION + i, random_line());

  $display("reset: traffic on far, host and engine ports");
  traffic_on = 1;
  fork
    reset_traffic();
    begin
      wait_cycles(1500);
      $display("reset: reset in mid-traffic at cycle %0d, %0d requests in flight", cycle,
               outstanding());
      traffic_on = 0;
      bench_reset(8);

      // Card memory is the truth after a reset; present requests on the first edge
      for (int i = 0; i < 24; i++) model.set(REGION + i, u_card_mem.peek(REGION + i));
      $display("reset: access in the first cycle after reset");
      fork
        far_checked("first-cycle CAS64", SCH_FAR_CAS64, word_addr(REGION + 0, 0), 0, {
                    64'd0, model_word(REGION + 0, 0)}, 128'h42, got[0]);
        host_read_checked("first-cycle host load", 8'd1, REGION + 8);
        eng_checked("first-cycle engine RD1", 2, SCH_EOP_RD1, REGION + 16, REGION + 16, 0, 0, 1'b1,
                    '0, '0, got[2]);
      join
    end
  join
  wait_cycles(200);

  $display("reset: traffic again");
  traffic_on = 1;
  fork
    reset_traffic();
    begin
      wait_cycles(2000);
      traffic_on = 0;
    end
  join
  $display("reset: drain %0d requests", outstanding());
  drain(20000);
  maintenance(SCH_MNT_FLUSH, REGION, 42'h1F, took);
  check_card_memory("after reset traffic", REGION, 24);
endtask

// Far responses held: the channel stops, host and engine traffic on its lines goes on
task automatic test_far_hold();
  line_t line;
  bit [63:0] start_value;
  int accepted_before;
  int pending;
  result_t got;
  result_t exp;
  longint issued;
  longint done;
  bit in_range;
  u_card_mem.set_latency(BOUND_L, BOUND_L);
  line = REGION + 12;
  preload(line, random_line());
  host_read_checked("far_hold warm", 8'd1, line);
  start_value = model_word(line, 0);

  $display("far_hold: far_rsp_ready held low, 64 FAA64 on one line");
  far_hold = 1;
  accepted_before = far_accepted;
  pending = 0;
  for (int n = 0; n < 64; n++) begin
    pending++;
    fork
      begin
        automatic result_t r;
        far_checked("far_hold FAA64", SCH_FAR_FAA64, word_addr(line, 0), 0, '0, 128'd1, r);
        pending--;
      end
    join_none
    @(posedge clk);
  end
  wait_cycles(1500);
  $display("far_hold: %0d of 64 requests accepted while held", far_accepted - accepted_before);
  score.check(far_accepted - accepted_before > 0, "far channel accepts requests while held");

  // Host and engine requests on the same line complete meanwhile
  host_write_checked("store while far responses are held", 8'd2, line, random_line(), word_mask(5));
  eng_op(1, SCH_EOP_RD1, line, line, 0, 0, 1'b1, '0, '0, got, exp, issued, done);
  in_range = 0;
  for (int k = 0; k <= 64; k++) if (got.data0[63:0] == start_value + k) in_range = 1;
  score.check(got.status == SCH_FST_OK && in_range && got.data0[383:320] == model_word(line, 5),
              "engine read while far responses are held");
  host_read(8'd3, line, got.data0, got.status[1:0], got.poison, exp, issued, done);
  score.check(got.status[1:0] == SCH_AXI_OKAY, "host load while far responses are held");

  $display("far_hold: release");
  far_hold = 0;
  while (pending != 0) @(posedge clk);
  host_read_checked("far_hold final load", 8'd1, line);
endtask
