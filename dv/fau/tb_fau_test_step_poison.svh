// Lines poisoned inside a move step

typedef enum int {
  STEP_POISON_ONE_LINE,
  STEP_POISON_COPY,
  STEP_POISON_RESTORE,
  STEP_POISON_CLEAR,
  STEP_POISON_REVERT_SRC,
  STEP_POISON_REVERT
} step_poison_e;

// Count the victim in the source and destination slots of card memory
function automatic int step_copies(line_t source, line_t dest, slot_t victim);
  int copies;
  copies = 0;
  if (slot_get(u_card_mem.peek(source), 0, 1'b1) == victim) copies++;
  if (slot_get(u_card_mem.peek(dest), 1, 1'b1) == victim) copies++;
  return copies;
endfunction

function automatic bit step_victim_or_empty(slot_t value, slot_t victim);
  return value == victim || slot_empty(value, 1'b1);
endfunction

// Every byte of a line but two slots, as it was
function automatic bit step_rest_same(data_t seen, data_t prior, int slot, int other = -1);
  if (other >= 0) begin
    seen  = slot_set(seen, other, 1'b1, '0);
    prior = slot_set(prior, other, 1'b1, '0);
  end
  return slot_set(seen, slot, 1'b1, '0) == slot_set(prior, slot, 1'b1, '0);
endfunction

// One MOVE whose double-bit inject lands on the buffer write named by the case:
//   ONE_LINE     the copy of a MOVE within one line, met by the clear
//   COPY         the copy into the destination, which the step never reads again
//   RESTORE      the copy, whose line write fails, met by the restore
//   CLEAR        the first clear, whose line write fails, met by its rewrite
//   REVERT_SRC   the last rewrite of the clear, met by the revert's source pass
//   REVERT       the copy, met by the revert once the clear and its rewrites fail
task automatic step_poison_case(string what, step_poison_e kind, line_t source, line_t dest,
                                bit drop = 1'b0);
  result_t got;
  result_t exp;
  longint issued;
  longint done;
  longint unsigned rd_errors;
  longint unsigned wr_before;
  longint unsigned wr_errors;
  longint unsigned poisons;
  data_t before_source;
  data_t before_dest;
  data_t card_source;
  data_t card_dest;
  slot_t victim;
  line_t poisoned_line;
  int mark;
  int uncorr_before;
  int copies;
  bit one_line;
  bit [2:0] exp_status;
  bit exp_applied;
  bit exp_in_dest;
  one_line = (kind == STEP_POISON_ONE_LINE);
  poisoned_line = (kind == STEP_POISON_CLEAR || kind == STEP_POISON_REVERT_SRC ||
                   one_line) ? source : dest;
  victim = model_slot(source, 0, 1'b1);
  before_source = model.get(source);
  before_dest = model.get(dest);
  $display("move_step_poison: %s", what);

  // Warm both lines and arm the write errors of the case
  eng_checked({what, ", warm"}, 0, SCH_EOP_RD1, source, source, 0, 0, 1'b1, '0, '0, got);
  if (!one_line) eng_checked({what, ", warm"}, 0, SCH_EOP_RD1, dest, dest, 0, 0, 1'b1, '0, '0, got);
  case (kind)
    STEP_POISON_RESTORE: u_card_mem.inject_wr_slverr(dest, 1);
    STEP_POISON_CLEAR: u_card_mem.inject_wr_slverr(source, 1);
    STEP_POISON_REVERT_SRC, STEP_POISON_REVERT:
    u_card_mem.inject_wr_slverr(source, 1 + SCH_FAU_CLEAR_RETRIES);
    default: ;
  endcase
  if (kind == STEP_POISON_CLEAR) u_card_mem.hold_writes(dest, 1);
  u_card_mem.get_error_counts(rd_errors, wr_before, poisons);
  mark = err_codes.size();
  uncorr_before = ecc_uncorr_count;

  // Poison the copy's buffer write, or hold the inject until the pass before
  // the one that is to take it has written the buffer
  if (kind != STEP_POISON_CLEAR && kind != STEP_POISON_REVERT_SRC) ecc_inject(2'b10);
  fork
    eng_op(2, SCH_EOP_MOVE, source, dest, 0, 1, 1'b1, victim, '0, got, exp, issued, done);
    begin
      if (kind == STEP_POISON_CLEAR) begin
        while (u_card_mem.held_writes(dest) == 0) @(posedge clk);
        ecc_inject(2'b10);
        u_card_mem.release_writes(dest);
      end
      if (kind == STEP_POISON_REVERT_SRC) begin
        wr_errors = wr_before;
        while (wr_errors < wr_before + SCH_FAU_CLEAR_RETRIES) begin
          @(posedge clk);
          u_card_mem.get_error_counts(rd_errors, wr_errors, poisons);
        end
        ecc_inject(2'b10);
      end
    end
  join
  card_source = u_card_mem.peek(source);
  card_dest = u_card_mem.peek(dest);
  copies = step_copies(source, dest, victim);
  $display("move_step_poison: %s: MOVE got %s applied %0d, %0d copies in card memory", what,
           status_name(got.status), got.applied, copies);

  // Answer of the step
  score.check(!got.lost && got.beats == 1 && got.data0[0] == 1'b0, $sformatf(
              "%s: MOVE answered once without the lost flag (beats %0d, flag %0d)", what,
              got.beats, got.data0[0]));
  // Expect the answer and the victim's slot that the specification's table gives
  case (kind)
    STEP_POISON_COPY: begin
      exp_status = SCH_FST_OK;
      exp_applied = 1'b1;
      exp_in_dest = 1'b1;
    end
    STEP_POISON_ONE_LINE, STEP_POISON_CLEAR: begin
      exp_status = SCH_FST_POISONED;
      exp_applied = 1'b1;
      exp_in_dest = 1'b1;
    end
    STEP_POISON_REVERT_SRC: begin
      exp_status = SCH_FST_MEM_ERROR;
      exp_applied = 1'b1;
      exp_in_dest = 1'b1;
    end
    default: begin
      exp_status = SCH_FST_MEM_ERROR;
      exp_applied = 1'b0;
      exp_in_dest = 1'b0;
    end
  endcase
  score.check(got.status == exp_status && got.applied == exp_applied, $sformatf(
              "%s: MOVE got %s applied %0d, expected %s applied %0d", what,
              status_name(got.status), got.applied, status_name(exp_status), exp_applied));

  // Card memory: the victim in exactly the slot of the table, every other byte as it was
  score.check(copies == 1, $sformatf("%s: the victim is in %0d slots of card memory", what,
                                     copies));
  score.check(one_line ? step_rest_same(card_source, before_source, 0, 1) :
              step_rest_same(card_source, before_source, 0) &&
              step_rest_same(card_dest, before_dest, 1),
              $sformatf("%s: card memory changed outside the two slots", what));
  if (exp_in_dest)
    score.check(slot_get(card_source, 0, 1'b1) == '0 && slot_get(card_dest, 1, 1'b1) == victim,
                $sformatf("%s: card memory holds the victim in its destination only", what));
  else
    score.check(slot_get(card_source, 0, 1'b1) == victim && slot_get(card_dest, 1, 1'b1) == '0,
                $sformatf("%s: card memory holds the victim in its source only", what));

  // The poisoned line reads POISONED, with the uncorrectable error counted and logged
  model.poison(poisoned_line);
  eng_checked({what, ", poisoned line"}, 0, SCH_EOP_RD1, poisoned_line, poisoned_line, 0, 0, 1'b1,
              '0, '0, got);
  wait_cycles(20);
  score.check(ecc_uncorr_count > uncorr_before, $sformatf(
              "%s: ECC_UNCORR_COUNT did not rise", what));
  expect_log(what, SCH_ERR_ECC_UNCORR, mark);
  score.check(err_count(SCH_ERR_MOVE_CLEAR_LOST, mark) == 0, $sformatf(
              "%s: MOVE_CLEAR_LOST recorded", what));
  u_card_mem.clear_errors();
  u_card_mem.end_holds();

  // Drop the poisoned line, so that both lines are read again from card
  // memory, and read the pair: the victim must be found exactly once
  if (drop) begin
    longint took;
    data_t pair_line;
    maintenance(SCH_MNT_INVALIDATE, source, one_line ? 42'h0 : 42'h1, took);
    eng_op(0, SCH_EOP_RD2, source, dest, 0, 0, 1'b1, '0, '0, got, exp, issued, done);
    pair_line = one_line ? got.data0 : got.data1;
    copies = (slot_get(got.data0, 0, 1'b1) == victim) + (slot_get(pair_line, 1, 1'b1) == victim);
    $display("move_step_poison: %s: %0d copies after the poisoned line is dropped", what, copies);
    score.check(!got.lost && got.status0 == SCH_FST_OK && got.status1 == SCH_FST_OK &&
                copies == 1, $sformatf(
                "%s: pair read after the drop got %s/%s with %0d copies of the victim, expected one",
                what, status_name(got.status0), status_name(got.status1), copies));
    score.check(step_victim_or_empty(slot_get(got.data0, 0, 1'b1), victim) &&
                step_victim_or_empty(slot_get(pair_line, 1, 1'b1), victim), $sformatf(
                "%s: after the drop the slots hold %h and %h, neither the victim nor empty", what,
                slot_get(got.data0, 0, 1'b1), slot_get(pair_line, 1, 1'b1)));
    score.check(one_line ? step_rest_same(got.data0, before_source, 0, 1) :
                step_rest_same(got.data0, before_source, 0) &&
                step_rest_same(got.data1, before_dest, 1), $sformatf(
                "%s: a line read again from card memory changed outside the two slots", what));
    model.set(source, u_card_mem.peek(source));
    if (!one_line) model.set(dest, u_card_mem.peek(dest));
  end

  // Store both lines whole, which clears the poison, and move again
  host_write_checked({what, ", full store"}, 8'd5, source, slot_set(
                     slot_set(random_line(), 0, 1'b1, victim), 1, 1'b1, '0), '1);
  if (!one_line)
    host_write_checked({what, ", full store"}, 8'd6, dest, slot_set(random_line(), 1, 1'b1,
                                                                    '0), '1);
  eng_checked({what, ", MOVE after the stores"}, 2, SCH_EOP_MOVE, source, dest, 0, 1, 1'b1,
              victim, '0, got);
  eng_checked({what, ", source after"}, 0, SCH_EOP_RD1, source, source, 0, 0, 1'b1, '0, '0, got);
  eng_checked({what, ", destination after"}, 0, SCH_EOP_RD1, dest, dest, 0, 0, 1'b1, '0, '0, got);
endtask

// Double-bit injects timed onto the buffer writes of move steps
task automatic test_move_step_poison();
  longint took;
  u_card_mem.set_latency(100, 160);
  for (int i = 0; i < 12; i++) begin
    preload(REGION + 32 + i, slot_set(
            slot_set(
                random_line(), 0, 1'b1, {$urandom(), $urandom(), $urandom(), $urandom() | 1}
            ),
            1,
            1'b1,
            '0
            ));
  end
  step_poison_case("copy poisoned", STEP_POISON_COPY, REGION + 32, REGION + 33);
  step_poison_case("copy poisoned within one line", STEP_POISON_ONE_LINE, REGION + 34,
                   REGION + 34);
  step_poison_case("copy write fails, restore meets the poison", STEP_POISON_RESTORE,
                   REGION + 36, REGION + 37);
  step_poison_case("clear write fails, rewrite meets the poison", STEP_POISON_CLEAR, REGION + 38,
                   REGION + 39);
  step_poison_case("clears fail, revert source pass meets the poison", STEP_POISON_REVERT_SRC,
                   REGION + 40, REGION + 41);
  step_poison_case("clears fail, revert meets the poisoned copy", STEP_POISON_REVERT,
                   REGION + 42, REGION + 43);
  maintenance(SCH_MNT_FLUSH, REGION + 32, 42'hF, took);
  check_card_memory("move step poison, card memory", REGION + 32, 12);
endtask

// The same steps with the poisoned line dropped afterwards, then a pair read
task automatic test_move_step_poison_copies();
  longint took;
  u_card_mem.set_latency(100, 160);
  for (int i = 0; i < 12; i++) begin
    preload(REGION + 48 + i, slot_set(
            slot_set(
                random_line(), 0, 1'b1, {$urandom(), $urandom(), $urandom(), $urandom() | 1}
            ),
            1,
            1'b1,
            '0
            ));
  end
  step_poison_case("copy poisoned, dropped", STEP_POISON_COPY, REGION + 48, REGION + 49, 1'b1);
  step_poison_case("copy within one line poisoned, dropped", STEP_POISON_ONE_LINE, REGION + 50,
                   REGION + 50, 1'b1);
  step_poison_case("restore meets the poison, dropped", STEP_POISON_RESTORE, REGION + 52,
                   REGION + 53, 1'b1);
  step_poison_case("clear rewrite meets the poison, dropped", STEP_POISON_CLEAR, REGION + 54,
                   REGION + 55, 1'b1);
  step_poison_case("revert source pass meets the poison, dropped", STEP_POISON_REVERT_SRC,
                   REGION + 56, REGION + 57, 1'b1);
  step_poison_case("revert meets the poisoned copy, dropped", STEP_POISON_REVERT, REGION + 58,
                   REGION + 59, 1'b1);
  maintenance(SCH_MNT_FLUSH, REGION + 48, 42'hF, took);
  check_card_memory("move step poison copies, card memory", REGION + 48, 12);
endtask

// Index of the first record of a code and line from a mark, or -1
function automatic int record_index(logic [7:0] code, line_t line, int from);
  for (int i = from; i < err_codes.size(); i++)
  if (err_codes[i] == code && err_infos[i] == {line, 6'd0}) return i;
  return -1;
endfunction

// Records of a code and line from a mark
function automatic int record_count(logic [7:0] code, line_t line, int from);
  int n;
  n = 0;
  for (int i = from; i < err_codes.size(); i++)
  if (err_codes[i] == code && err_infos[i] == {line, 6'd0}) n++;
  return n;
endfunction

// After the LINE_LOST record a line is filled again from card memory, whose
// content the poisoned write-back left as it was
task automatic poison_lost_after(string what, line_t line, data_t card_before, int mark);
  result_t got;
  result_t exp;
  longint issued;
  longint done;
  int waited;
  waited = 0;
  while (record_count(
      SCH_ERR_LINE_LOST, line, mark
  ) == 0 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  score.check(record_count(SCH_ERR_LINE_LOST, line, mark) == 1, $sformatf(
              "%s: %0d LINE_LOST records of line %h, expected 1",
              what,
              record_count(
                  SCH_ERR_LINE_LOST, line, mark
              ),
              line
              ));
  score.check(u_card_mem.peek(line) == card_before, $sformatf(
              "%s: card memory of the poisoned line changed", what));
  model.set(line, u_card_mem.peek(line));
  eng_op(0, SCH_EOP_RD1, line, line, 0, 0, 1'b1, '0, '0, got, exp, issued, done);
  $display("poison_wrback: %s: LINE_LOST after %0d cycles, read after it got %s", what, waited,
           status_name(got.status));
  score.check(got.status == SCH_FST_OK && got.data0 == card_before, $sformatf(
              "%s: read after the LINE_LOST record got %s, expected OK with card memory",
              what,
              status_name(
                  got.status
              )
              ));
endtask

// The write that repeats a failed write of a poisoned line carries no byte,
// so the line is lost and recorded as such
task automatic test_poison_wrback();
  result_t got;
  result_t exp;
  longint issued;
  longint done;
  logic [1:0] bresp;
  logic [1:0] exp_resp;
  line_t line;
  line_t source;
  line_t dest;
  slot_t victim;
  data_t card_before;
  int mark;
  int uncorr_before;
  int clear_lost_at;
  int lost_at;
  u_card_mem.set_latency(100, 160);
  for (int i = 0; i < 4; i++) begin
    preload(REGION + 64 + i, slot_set(
            slot_set(
                random_line(), 0, 1'b1, {$urandom(), $urandom(), $urandom(), $urandom() | 1}
            ),
            1,
            1'b1,
            '0
            ));
  end

  // A host store whose buffer copy is poisoned and whose write fails
  $display("poison_wrback: host store, poisoned in the buffer, write fails");
  line = REGION + 64;
  host_read_checked("poison_wrback warm", 8'd1, line);
  card_before = u_card_mem.peek(line);
  mark = err_codes.size();
  uncorr_before = ecc_uncorr_count;
  u_card_mem.inject_wr_slverr(line, 1);
  ecc_inject(2'b10);
  host_write(8'd2, line, random_line(), 64'h0000_0000_0000_FFFF, bresp, exp_resp, issued, done);
  score.check(bresp === SCH_AXI_SLVERR, $sformatf(
              "poison_wrback: store with a failed write got BRESP %0d, expected SLVERR", bresp));
  poison_lost_after("store", line, card_before, mark);
  score.check(ecc_uncorr_count > uncorr_before && record_count(SCH_ERR_ECC_UNCORR, line, mark) == 1,
              "poison_wrback: store: uncorrectable error counted and recorded once");
  score.check(record_count(SCH_ERR_WRITE_SLVERR, line, mark) == 1,
              "poison_wrback: store: one WRITE_SLVERR record");

  // A move step whose destination is poisoned by the copy, and whose copy,
  // restore and three rewrites all fail
  $display("poison_wrback: MOVE, copy poisoned, copy and restore writes fail");
  source = REGION + 66;
  dest   = REGION + 67;
  victim = model_slot(source, 0, 1'b1);
  eng_checked("poison_wrback warm", 0, SCH_EOP_RD1, source, source, 0, 0, 1'b1, '0, '0, got);
  eng_checked("poison_wrback warm", 0, SCH_EOP_RD1, dest, dest, 0, 0, 1'b1, '0, '0, got);
  card_before = u_card_mem.peek(dest);
  mark = err_codes.size();
  u_card_mem.inject_wr_slverr(dest, 2 + SCH_FAU_CLEAR_RETRIES);
  ecc_inject(2'b10);
  eng_op(2, SCH_EOP_MOVE, source, dest, 0, 1, 1'b1, victim, '0, got, exp, issued, done);
  $display("poison_wrback: MOVE got %s applied %0d lost flag %0d", status_name(got.status),
           got.applied, got.data0[SCH_MOVE_RSP_LOST_BIT]);
  score.check(got.status == SCH_FST_MEM_ERROR && !got.applied && got.data0[SCH_MOVE_RSP_LOST_BIT],
              $sformatf(
              "poison_wrback: MOVE got %s applied %0d lost flag %0d, expected MEM_ERROR, 0, 1",
              status_name(
                  got.status
              ),
              got.applied,
              got.data0[SCH_MOVE_RSP_LOST_BIT]
              ));
  score.check(slot_get(u_card_mem.peek(source), 0, 1'b1) == victim,
              "poison_wrback: MOVE left the victim in its source slot of card memory");
  poison_lost_after("MOVE", dest, card_before, mark);
  clear_lost_at = record_index(SCH_ERR_MOVE_CLEAR_LOST, dest, mark);
  lost_at = record_index(SCH_ERR_LINE_LOST, dest, mark);
  score.check(clear_lost_at >= 0 && clear_lost_at < lost_at, $sformatf(
              "poison_wrback: MOVE_CLEAR_LOST at record %0d, LINE_LOST at %0d, expected before it",
              clear_lost_at,
              lost_at
              ));
  score.check(record_count(SCH_ERR_WRITE_SLVERR, dest, mark) + record_count(
              SCH_ERR_MOVE_CLEAR_LOST, dest, mark) == 2 + SCH_FAU_CLEAR_RETRIES, $sformatf(
              "poison_wrback: MOVE: %0d WRITE_SLVERR and %0d MOVE_CLEAR_LOST records for %0d failed writes",
              record_count(
                  SCH_ERR_WRITE_SLVERR, dest, mark
              ),
              record_count(
                  SCH_ERR_MOVE_CLEAR_LOST, dest, mark
              ),
              2 + SCH_FAU_CLEAR_RETRIES
              ));
  u_card_mem.clear_errors();
  model.set(source, u_card_mem.peek(source));
  eng_checked("poison_wrback source after", 0, SCH_EOP_RD1, source, source, 0, 0, 1'b1, '0, '0,
              got);
endtask
