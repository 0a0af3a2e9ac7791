// Error log and counters on clean traffic

// Fail on any error record or ECC count seen so far
task automatic check_clean_log(string what);
  foreach (err_codes[i]) begin
    if (i < 4) $display("  error record code %02h info %h", err_codes[i], err_infos[i]);
  end
  score.check(err_codes.size() == 0, $sformatf(
              "%s: %0d error records with no fault injected", what, err_codes.size()));
  score.check(ecc_corr_count == 0 && ecc_uncorr_count == 0, $sformatf(
              "%s: ECC counts %0d corrected, %0d uncorrected with no fault injected", what,
              ecc_corr_count, ecc_uncorr_count));
endtask

// One request of every kind on the test region
task automatic clean_requests(string what);
  result_t got;
  line_t   line;
  line = REGION + 2;
  host_write_checked({what, " store"}, 8'd3, line, random_line(), random_strb());
  host_read_checked({what, " load"}, 8'd4, line);
  far_checked({what, " CAS64"}, SCH_FAR_CAS64, word_addr(line, 1), 0, {64'd0, model_word(line, 1)},
              128'h77, got);
  far_checked({what, " FAA64"}, SCH_FAR_FAA64, word_addr(line, 2), 0, '0, 128'd5, got);
  far_checked({what, " SWAP64"}, SCH_FAR_SWAP64, word_addr(line, 3), 0, '0, 128'hBEEF, got);
  far_checked({what, " CAS128"}, SCH_FAR_CAS128, word_addr(line, 4), 0, {
              model_word(line, 5), model_word(line, 4)}, {$urandom(), $urandom(), $urandom(),
                                                          $urandom()}, got);
  far_checked({what, " READ2"}, SCH_FAR_READ2, addr_of(line), addr_of(line + 1), '0, '0, got);
  eng_checked({what, " RD1"}, 0, SCH_EOP_RD1, line + 4, line + 4, 0, 0, 1'b1, '0, '0, got);
  eng_checked({what, " RD2"}, 1, SCH_EOP_RD2, line + 4, line + 5, 0, 0, 1'b1, '0, '0, got);
  eng_checked({what, " CAS"}, 2, SCH_EOP_CAS, line + 5, line + 5, 2, 0, 1'b1, model_slot(
              line + 5, 2, 1'b1), {$urandom(), $urandom(), $urandom(), $urandom()}, got);
endtask

// No fault is injected, so the log must stay empty across traffic and resets
task automatic test_clean_log();
  longint took;
  u_card_mem.set_latency(60, 300);
  u_card_mem.set_reorder(1);
  for (int i = 0; i < 24; i++) preload(REGION + i, random_line());

  $display("clean_log: one request of each kind after the first reset");
  clean_requests("first");
  drain(20000);
  check_clean_log("after the first reset");

  $display("clean_log: traffic, then a reset in mid-traffic");
  traffic_on = 1;
  fork
    reset_traffic();
    begin
      wait_cycles(1200);
      traffic_on = 0;
      $display("clean_log: reset at cycle %0d, %0d requests in flight", cycle, outstanding());
      bench_reset(8);
    end
  join

  // Take card memory as the truth after the reset
  for (int i = 0; i < 24; i++) model.set(REGION + i, u_card_mem.peek(REGION + i));
  $display("clean_log: one request of each kind after the reset");
  clean_requests("again");
  drain(20000);
  maintenance(SCH_MNT_FLUSH, REGION, 42'h1F, took);
  check_card_memory("clean_log", REGION, 24);
  check_clean_log("after a reset in mid-traffic");
endtask
