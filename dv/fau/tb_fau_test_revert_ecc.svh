// Correctable error in a reverted source line

// A bit of the source line is flipped in the buffer by the last clearing
// pass, and the revert's source write then fails. The error is read on the
// revert's source pass and again on the rewrite that follows, and it must be
// counted once.
task automatic test_revert_ecc();
  line_t source;
  line_t dest;
  result_t got;
  result_t exp;
  longint issued;
  longint done;
  longint unsigned applied_start;
  slot_t victim;
  int corr_before;
  int mark;
  u_card_mem.set_latency(100, 160);
  source = REGION + 0;
  dest = REGION + 1;
  preload(source, slot_set(random_line(), 0, 1'b1, {$urandom(), $urandom(), $urandom(),
                                                   $urandom() | 1}));
  preload(dest, slot_set(random_line(), 1, 1'b1, '0));
  victim = model_slot(source, 0, 1'b1);

  // Warm both lines, then fail the clear, its rewrites and the revert's
  // source write, each written all the same
  $display("revert_ecc: clears and the revert's source write fail, a bit flipped by the last clear");
  eng_checked("revert ecc, warm", 0, SCH_EOP_RD2, source, dest, 0, 0, 1'b1, '0, '0, got);
  applied_start = u_card_mem.applied_slverr_count();
  u_card_mem.inject_wr_slverr_applied(source, 2 + SCH_FAU_CLEAR_RETRIES);
  mark = err_codes.size();
  corr_before = ecc_corr_count;
  fork
    eng_op(2, SCH_EOP_MOVE, source, dest, 0, 1, 1'b1, victim, '0, got, exp, issued, done);
    begin
      // Flip a bit in the buffer write of the last clearing pass
      while (u_card_mem.applied_slverr_count() < applied_start + SCH_FAU_CLEAR_RETRIES)
        @(posedge clk);
      ecc_inject(2'b01);
    end
  join
  score.check(got.status == SCH_FST_MEM_ERROR && got.applied, $sformatf(
              "revert ecc: MOVE got %s applied %0d, expected MEM_ERROR applied",
              status_name(got.status), got.applied));
  score.check(u_card_mem.applied_slverr_count() - applied_start == 2 + SCH_FAU_CLEAR_RETRIES,
              $sformatf("revert ecc: %0d failed writes served",
                        u_card_mem.applied_slverr_count() - applied_start));

  // The step stays made, and the source line is clean in card memory
  eng_checked("revert ecc, lines after", 2, SCH_EOP_RD2, source, dest, 0, 0, 1'b1, '0, '0, got);
  wait_cycles(10);
  $display("revert_ecc: %0d corrections counted", ecc_corr_count - corr_before);
  score.check(ecc_corr_count - corr_before == 1, $sformatf(
              "revert ecc: %0d corrections counted for one flipped bit",
              ecc_corr_count - corr_before));
  score.check(slot_get(u_card_mem.peek(source), 0, 1'b1) == '0 && slot_get(
              u_card_mem.peek(dest), 1, 1'b1) == victim,
              "revert ecc: card memory holds the key in its destination slot only");
  score.check(err_count(SCH_ERR_LINE_LOST, mark) == 0, "revert ecc: no line lost");
  u_card_mem.clear_errors();
endtask
