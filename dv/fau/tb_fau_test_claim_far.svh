// Region claim across far-atomic requests on the region

localparam line_t FAR_CLAIM_BASE = REGION + 42'hC00;
localparam int FAR_CLAIM_HOLD = 1500;
localparam int FAR_CLAIM_RSP_HOLD = 800;
localparam int FAR_WINDOW_FREE = 4;
localparam int FAR_CLAIM_DELAYS[3] = '{0, 5, 16};
localparam line_t FAR_CLAIM_OTHER = REGION + 42'hD00;
localparam int FAR_READ2_SLOTS = 16;

longint far_claim_done_cycle = 0;

always @(posedge clk) begin
  if (sch_fau_reg_mnt_done) far_claim_done_cycle = cycle;
end

// Refuse the claimed region as the register block does for queue 0
task automatic far_claim_refuse(bit on);
  sch_reg_q_sqbase[0+:42] = FAR_CLAIM_BASE;
  sch_reg_q_cqbase[0+:42] = FAR_CLAIM_BASE;
  sch_reg_q_sqlog2[0+:5] = 5'd3;
  sch_reg_q_cqlog2[0+:5] = 5'd2;
  sch_reg_fau_queue_busy[0] = on;
endtask

function automatic result_t far_refused();
  result_t r;
  r = '{default: '0};
  r.status = SCH_FST_BAD_REQUEST;
  return r;
endfunction

// Show that the buffer holds no copy of a line: change it in card memory,
// as the engine does, then release the region and load it
task automatic far_claim_line_gone(string what, line_t line);
  preload(line, random_line());
  host_read_checked(what, 8'd50, line);
endtask

// A CAS64 and a READ2 on region lines, accepted before the claim and held
// either behind their fills in the line queue or in the far request queue.
// The far queue holds them while every READ2 landing slot (16) waits for
// its response to be taken.
task automatic far_claim_held(bit in_far_queue);
  line_t line0;
  line_t line1;
  line_t line2;
  result_t cas_got;
  result_t cas_exp;
  result_t pair_got;
  result_t pair_exp;
  result_t late_got;
  result_t late_exp;
  result_t fill_got[FAR_READ2_SLOTS];
  result_t fill_exp[FAR_READ2_SLOTS];
  longint cas_issued;
  longint cas_done;
  longint pair_issued;
  longint pair_done;
  longint late_issued;
  longint late_done;
  longint start;
  longint took;
  longint last_answer;
  int accepted_mark;
  int done_mark;
  int pending;
  bit finished;
  string where;
  line0 = FAR_CLAIM_BASE + (in_far_queue ? 6 : 3);
  line1 = line0 + 1;
  line2 = line0 + 2;
  where = in_far_queue ? "far queue" : "line queue";
  far_hold = 1;
  pending = 0;

  // Fill every READ2 landing slot with pairs outside the region
  if (in_far_queue) begin
    $display("claim_far: %0d READ2 outside the region with their responses held", FAR_READ2_SLOTS);
    for (int i = 0; i < FAR_READ2_SLOTS; i++) begin
      pending++;
      fork
        begin
          automatic int index = i;
          longint issued;
          longint done;
          far_op(SCH_FAR_READ2, addr_of(FAR_CLAIM_OTHER + 2 * index),
                 addr_of(FAR_CLAIM_OTHER + 2 * index + 1), '0, '0, fill_got[index],
                 fill_exp[index], issued, done);
          pending--;
        end
      join_none
      wait_cycles(1);
    end
    wait_cycles(2 * BOUND_L + 200);
  end else begin
    u_card_mem.set_backpressure(100, 0, 0);
  end

  // Send the region requests, the CAS64 last in the far queue case so that
  // it waits there behind the READ2
  $display("claim_far (%s): CAS64 on line %h and READ2 of %h and %h", where, line0, line0, line1);
  accepted_mark = far_accepted;
  for (int k = 0; k < 2; k++) begin
    pending++;
    if ((k == 0) != in_far_queue) begin
      fork
        begin
          far_op(SCH_FAR_CAS64, word_addr(line0, 2), 0, {64'd0, model_word(line0, 2)},
                 {64'd0, $urandom(), $urandom()}, cas_got, cas_exp, cas_issued, cas_done);
          pending--;
        end
      join_none
    end else begin
      fork
        begin
          far_op(SCH_FAR_READ2, addr_of(line0), addr_of(line1), '0, '0, pair_got, pair_exp,
                 pair_issued, pair_done);
          pending--;
        end
      join_none
    end
    wait_cycles(1);
  end
  while (far_accepted - accepted_mark < 2) @(posedge clk);
  wait_cycles(10);

  // Refuse the region and start the claim, with a far request on it later
  start = cycle;
  done_mark = mnt_done_count;
  far_claim_refuse(1);
  finished = 0;
  $display("claim_far (%s): claim at cycle %0d", where, start);
  pending++;
  fork
    begin
      maintenance(SCH_MNT_CLAIM, FAR_CLAIM_BASE, CLAIM_MASK, took);
      finished = 1;
    end
    begin
      wait_cycles(20);
      far_op(SCH_FAR_CAS64, word_addr(line2, 0), 0, {64'd0, ~model_word(line2, 0)}, 128'd1,
             late_got, late_exp, late_issued, late_done);
      pending--;
    end
  join_none

  // Release the fills, then the responses, checking the claim still waits
  wait_cycles(FAR_CLAIM_HOLD);
  score.check(mnt_done_count == done_mark, $sformatf(
              "claim_far (%s): claim answered while far requests waited", where));
  if (!in_far_queue) begin
    $display("claim_far (%s): fills released at cycle %0d", where, cycle);
    u_card_mem.set_backpressure(0, 0, 0);
    wait_cycles(FAR_CLAIM_RSP_HOLD);
    score.check(mnt_done_count == done_mark, $sformatf(
                "claim_far (%s): claim answered while far responses were held", where));
  end
  $display("claim_far (%s): far responses released at cycle %0d", where, cycle);
  far_hold = 0;
  while (!(finished || cycle - start > 20000)) @(posedge clk);
  score.check(finished, $sformatf("claim_far (%s): claim finished", where));
  while (pending != 0) @(posedge clk);

  // Exact far results, and the claim answered after both
  check_far("claim_far CAS64", SCH_FAR_CAS64, cas_got, cas_exp);
  check_far("claim_far READ2", SCH_FAR_READ2, pair_got, pair_exp);
  check_far("claim_far CAS64 after the refusal", SCH_FAR_CAS64, late_got, far_refused());
  if (in_far_queue)
    for (int i = 0; i < FAR_READ2_SLOTS; i++)
      check_far("claim_far READ2 outside the region", SCH_FAR_READ2, fill_got[i], fill_exp[i]);
  last_answer = cas_done > pair_done ? cas_done : pair_done;
  $display("claim_far (%s): far answers at %0d and %0d, claim answered at %0d", where,
           cas_done - start, pair_done - start, far_claim_done_cycle - start);
  score.check(far_claim_done_cycle > last_answer, $sformatf(
              "claim_far (%s): claim answered at %0d, before the far answer at %0d", where,
              far_claim_done_cycle, last_answer));
  score.check(far_claim_done_cycle - last_answer <= CLAIM_END_CYCLES + CLAIM_SWEEP_BOUND,
              $sformatf("claim_far (%s): claim answered %0d cycles after the last far answer, bound %0d",
                        where, far_claim_done_cycle - last_answer,
                        CLAIM_END_CYCLES + CLAIM_SWEEP_BOUND));

  // Card memory holds the far results and the buffer no copy
  check_card_memory($sformatf("claim_far (%s) region after the claim", where), FAR_CLAIM_BASE,
                    CLAIM_LINES);
  far_claim_refuse(0);
  far_claim_line_gone($sformatf("claim_far (%s) load of the CAS64 line", where), line0);
  far_claim_line_gone($sformatf("claim_far (%s) load of the READ2 line", where), line1);
endtask

// One far request per claim, accepted at a given offset from the refusal,
// with the claim sent a given number of cycles after the refusal
task automatic far_claim_window(int offset, int delay, line_t line);
  result_t got;
  result_t exp;
  longint issued;
  longint done;
  longint refused_at;
  longint took;
  longint relation;
  bit answered;
  u_card_mem.set_backpressure(100, 0, 0);
  answered = 0;
  refused_at = 0;
  fork
    begin
      wait_cycles(8 + offset);
      far_op(SCH_FAR_CAS64, word_addr(line, 1), 0, {64'd0, ~model_word(line, 1)}, 128'd7, got, exp,
             issued, done);
      answered = 1;
    end
    begin
      wait_cycles(8);
      refused_at = cycle;
      far_claim_refuse(1);
      wait_cycles(delay);
      fork
        maintenance(SCH_MNT_CLAIM, FAR_CLAIM_BASE, CLAIM_MASK, took);
        begin
          wait_cycles(300);
          u_card_mem.set_backpressure(0, 0, 0);
        end
      join
    end
  join
  while (!answered) @(posedge clk);

  // Refused or executed as the window allows, and if executed, waited for
  relation = issued - refused_at;
  if (relation < -FAR_WINDOW_FREE) begin
    check_far($sformatf("claim_far window %0d", relation), SCH_FAR_CAS64, got, exp);
  end else if (relation > FAR_WINDOW_FREE) begin
    check_far($sformatf("claim_far window %0d", relation), SCH_FAR_CAS64, got, far_refused());
  end else if (got.status != SCH_FST_BAD_REQUEST) begin
    check_far($sformatf("claim_far window %0d", relation), SCH_FAR_CAS64, got, exp);
  end
  if (got.status != SCH_FST_BAD_REQUEST)
    score.check(done < far_claim_done_cycle, $sformatf(
                "claim_far window %0d: executed far request answered at %0d, after the claim at %0d",
                relation, done, far_claim_done_cycle));
  $display("claim_far: request accepted %0d cycles from the refusal, %s", relation, status_name(
           got.status));
  far_claim_refuse(0);
  far_claim_line_gone($sformatf("claim_far window %0d load after the claim", relation), line);

  // Drop the loaded line, so the next request waits for its fill again
  maintenance(SCH_MNT_INVALIDATE, line, 42'h0, took);
endtask

task automatic test_claim_far();
  u_card_mem.set_latency(BOUND_L, BOUND_L);
  u_card_mem.set_reorder(0);
  for (int i = 0; i < CLAIM_LINES; i++) preload(FAR_CLAIM_BASE + i, random_line());
  for (int i = 0; i < 2 * FAR_READ2_SLOTS; i++) preload(FAR_CLAIM_OTHER + i, random_line());
  far_claim_held(0);
  far_claim_held(1);

  // Offsets around the refusal and the epoch change that follows the claim
  foreach (FAR_CLAIM_DELAYS[i]) begin
    $display("claim_far: one far request per claim around the refusal, claim %0d cycles after it",
             FAR_CLAIM_DELAYS[i]);
    for (int offset = -8; offset <= FAR_CLAIM_DELAYS[i] + 16; offset++)
      far_claim_window(offset, FAR_CLAIM_DELAYS[i], FAR_CLAIM_BASE + 8);
  end
endtask
