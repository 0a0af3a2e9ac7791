// Memory errors, bad requests and move-step errors

task automatic expect_log(string what, logic [7:0] code, int from);
  // Give the log a few cycles, records are pulses after the response
  wait_cycles(20);
  score.check(err_count(code, from) != 0, $sformatf(
              "%s: no error log record with code %h", what, code));
endtask

// Fill error seen by host, far and engine requests queued on one line
task automatic fill_error_case(string what, line_t line, bit poison);
  result_t far_got;
  result_t eng_got;
  result_t exp;
  data_t saved;
  data_t data;
  logic [1:0] rresp;
  logic [1:0] bresp;
  logic [1:0] exp_resp;
  logic ruser;
  longint issued;
  longint done;
  int mark;
  bit [2:0] error_status;
  saved = model.get(line);
  mark = err_codes.size();
  error_status = poison ? SCH_FST_POISONED : SCH_FST_MEM_ERROR;
  if (poison) u_card_mem.inject_poison(line, 1);
  else u_card_mem.inject_rd_slverr(line, 1);

  $display("errors: %s, four requests queued on one fill", what);
  fork
    host_read(8'd1, line, data, rresp, ruser, exp, issued, done);
    begin
      wait_cycles(2);
      far_op(SCH_FAR_CAS64, word_addr(line, 0), 0, {64'd0, model_word(line, 0)}, 128'h77, far_got,
             exp, issued, done);
    end
    begin
      wait_cycles(4);
      eng_op(0, SCH_EOP_RD1, line, line, 0, 0, 1'b0, '0, '0, eng_got, exp, issued, done);
    end
    begin
      wait_cycles(6);
      host_write(8'd2, line, random_line(), 64'h00FF, bresp, exp_resp, issued, done);
    end
  join
  model.set(line, saved);
  if (poison)
    score.check(rresp === SCH_AXI_OKAY && ruser === 1'b1, $sformatf(
                "%s: host load RRESP %0d RUSER %0d, expected OKAY with poison", what, rresp, ruser
                ));
  else
    score.check(rresp === SCH_AXI_SLVERR, $sformatf(
                "%s: host load RRESP %0d, expected SLVERR", what, rresp));
  score.check(far_got.status == error_status && !far_got.applied, $sformatf(
              "%s: far CAS64 got %s applied %0d", what, status_name(far_got.status), far_got.applied
              ));
  score.check(
      eng_got.status == error_status && !eng_got.applied, $sformatf(
      "%s: engine RD1 got %s applied %0d", what, status_name(eng_got.status), eng_got.applied));
  score.check(bresp === SCH_AXI_SLVERR, $sformatf(
              "%s: host store BRESP %0d, expected SLVERR", what, bresp));
  expect_log(what, poison ? SCH_ERR_FILL_POISON : SCH_ERR_FILL_SLVERR, mark);

  // A later request starts a new fill
  host_read_checked({what, ", next load"}, 8'd1, line);
endtask

task automatic test_errors();
  line_t line;
  result_t got;
  result_t exp;
  data_t data;
  data_t first;
  logic [511:0] raw;
  logic [1:0] rresp;
  logic [1:0] bresp;
  logic [1:0] exp_resp;
  logic ruser;
  int beats;
  bit lost;
  longint issued;
  longint done;
  longint took;
  int mark;
  result_t first_got;
  longint first_done;
  u_card_mem.set_latency(200, 200);
  u_card_mem.set_reorder(0);
  for (int i = 0; i < 32; i++) preload(REGION + i, random_line());

  fill_error_case("fill SLVERR", REGION + 0, 1'b0);
  fill_error_case("fill poison", REGION + 1, 1'b1);

  // Poisoned fill with a full-line store among the queued stores
  $display("errors: poisoned fill with a full-line store queued between partial stores");
  line = REGION + 2;
  u_card_mem.inject_poison(line, 1);
  model.poison(line);
  first = random_line();
  fork
    host_write_checked("poison queue, partial store before", 8'd3, line, random_line(), 64'hF0);
    begin
      wait_cycles(1);
      host_write_checked("poison queue, full store", 8'd3, line, first, '1);
    end
    begin
      wait_cycles(2);
      host_write_checked("poison queue, partial store after", 8'd3, line, random_line(), 64'hF000);
    end
  join
  host_read_checked("poison queue, load after", 8'd4, line);

  // Line write SLVERR on a resident line
  $display("errors: write SLVERR on far, host and engine writes");
  line = REGION + 3;
  host_read_checked("write error warm", 8'd1, line);
  mark = err_codes.size();
  u_card_mem.inject_wr_slverr(line, 1);
  far_op(SCH_FAR_SWAP64, word_addr(line, 2), 0, '0, 128'hABCD, got, exp, issued, done);
  score.check(
      got.status == SCH_FST_MEM_ERROR && got.applied && got.data0[63:0] == exp.data0[63:0],
      $sformatf(
      "far SWAP64 with write SLVERR got %s applied %0d", status_name(got.status), got.applied));
  expect_log("far write SLVERR", SCH_ERR_WRITE_SLVERR, mark);
  host_read_checked("load after a failed write", 8'd1, line);

  // The dirty line is written again before it leaves the buffer
  maintenance(SCH_MNT_INVALIDATE, line, 42'h0, took);
  check_card_memory("dirty line written back", line, 1);

  line = REGION + 4;
  host_read_checked("host write error warm", 8'd1, line);
  u_card_mem.inject_wr_slverr(line, 1);
  host_write(8'd5, line, random_line(), 64'hFF00, bresp, exp_resp, issued, done);
  score.check(bresp === SCH_AXI_SLVERR, $sformatf("host store with write SLVERR BRESP %0d", bresp));
  host_read_checked("host load after a failed store", 8'd5, line);

  line = REGION + 5;
  eng_checked("engine write error warm", 1, SCH_EOP_RD1, line, line, 0, 0, 1'b1, '0, '0, got);
  u_card_mem.inject_wr_slverr(line, 1);
  eng_op(1, SCH_EOP_CAS, line, line, 1, 0, 1'b1, model_slot(line, 1, 1'b1), 128'h55, got, exp,
         issued, done);
  score.check(
      got.status == SCH_FST_MEM_ERROR && got.applied, $sformatf(
      "engine CAS with write SLVERR got %s applied %0d", status_name(got.status), got.applied));
  eng_checked("engine read after a failed write", 1, SCH_EOP_RD1, line, line, 0, 0, 1'b1, '0, '0,
              got);

  // Both the write and its rewrite fail
  $display("errors: write and rewrite both fail");
  line = REGION + 6;
  host_read_checked("lost line warm", 8'd1, line);
  mark = err_codes.size();
  u_card_mem.inject_wr_slverr(line, 2);
  far_op(SCH_FAR_FAA64, word_addr(line, 0), 0, '0, 128'd5, got, exp, issued, done);
  score.check(got.status == SCH_FST_MEM_ERROR && got.applied, "FAA64 with write SLVERR");
  maintenance(SCH_MNT_INVALIDATE, line, 42'h0, took);
  expect_log("write and rewrite fail", SCH_ERR_LINE_LOST, mark);
  u_card_mem.clear_errors();
  model.set(line, u_card_mem.peek(line));

  // Host requests of the wrong shape
  $display("errors: host bursts, narrow and unaligned accesses");
  line = REGION + 7;
  mark = err_codes.size();
  host_write_raw(8'd6, addr_of(line), 8'd1, 3'd6, random_line(), '1, bresp, exp_resp, issued, done,
                 lost);
  score.check(bresp === SCH_AXI_SLVERR, "two-beat host store gets SLVERR");
  host_write_raw(8'd6, addr_of(line), 8'd0, 3'd5, random_line(), '1, bresp, exp_resp, issued, done,
                 lost);
  score.check(bresp === SCH_AXI_SLVERR, "32-byte host store gets SLVERR");
  host_write_raw(8'd6, addr_of(line) + 8, 8'd0, 3'd6, random_line(), '1, bresp, exp_resp, issued,
                 done, lost);
  score.check(bresp === SCH_AXI_SLVERR, "unaligned host store gets SLVERR");
  host_read_raw(8'd6, addr_of(line), 8'd1, 3'd6, raw, rresp, ruser, beats, exp, issued, done, lost);
  score.check(rresp === SCH_AXI_SLVERR && beats == 2 && raw === '0 && ruser === 1'b0, $sformatf(
              "two-beat host load got RRESP %0d RUSER %0d in %0d beats", rresp, ruser, beats));
  host_read_raw(8'd6, addr_of(line), 8'd0, 3'd3, raw, rresp, ruser, beats, exp, issued, done, lost);
  score.check(rresp === SCH_AXI_SLVERR && beats == 1, "8-byte host load gets SLVERR");
  expect_log("host bad shape", SCH_ERR_HOST_BAD_SHAPE, mark);
  host_read_checked("line untouched by refused stores", 8'd6, line);

  // Far requests that are not aligned
  $display("errors: misaligned far requests");
  line = REGION + 8;
  far_checked("CAS64 at +4", SCH_FAR_CAS64, addr_of(line, 4), 0, '0, '1, got);
  far_checked("FAA64 at +2", SCH_FAR_FAA64, addr_of(line, 2), 0, '0, 128'd1, got);
  far_checked("SWAP64 at +1", SCH_FAR_SWAP64, addr_of(line, 1), 0, '0, 128'd1, got);
  far_checked("CAS128 at +8", SCH_FAR_CAS128, addr_of(line, 8), 0, '0, '1, got);
  far_checked("READ2 line1 at +8", SCH_FAR_READ2, addr_of(line), addr_of(line + 1, 8), '0, '0, got);
  far_checked("READ2 line0 at +32", SCH_FAR_READ2, addr_of(line, 32), addr_of(line + 1), '0, '0,
              got);
  for (int op = 5; op < 8; op++)
    far_checked($sformatf("opcode %0d", op), op[2:0], addr_of(line), addr_of(line + 1), '0, '1,
                got);

  // A store with no byte enabled changes nothing
  host_write_checked("store with WSTRB zero", 8'd6, line, random_line(), '0);
  host_read_checked("line untouched by refused atomics", 8'd6, line);

  // A reused far tag is held until the first request is answered
  $display("errors: far tag reused while in flight");
  line = REGION + 9;
  mark = err_codes.size();
  fork
    begin
      far_op(SCH_FAR_FAA64, word_addr(line, 1), 0, '0, 128'd3, first_got, exp, issued, first_done,
             5);
      check_far("first request on tag 5", SCH_FAR_FAA64, first_got, exp);
    end
    begin
      wait_cycles(1);
      far_op(SCH_FAR_FAA64, word_addr(line, 1), 0, '0, 128'd4, got, exp, issued, done, 5);
      check_far("second request on tag 5", SCH_FAR_FAA64, got, exp);
      score.check(done > first_done, "reused tag answered after the first request");
    end
  join
  expect_log("far tag reuse", SCH_ERR_FAR_TAG_REUSE, mark);

  // Two-line requests naming one line twice
  $display("errors: READ2 and RD2 of one line twice, MOVE within one line");
  line = REGION + 10;
  far_checked("READ2 of one line twice", SCH_FAR_READ2, addr_of(line), addr_of(line), '0, '0, got);
  eng_checked("RD2 of one line twice", 0, SCH_EOP_RD2, line, line, 0, 0, 1'b1, '0, '0, got);
  data = slot_set(model.get(line), 3, 1'b1, '0);
  host_write_checked("clear slot 3", 8'd8, line, data, '1);
  eng_checked("MOVE within one line", 2, SCH_EOP_MOVE, line, line, 0, 3, 1'b1, model_slot(
              line, 0, 1'b1), '0, got);
  eng_checked("RD1 after the move", 2, SCH_EOP_RD1, line, line, 0, 0, 1'b1, '0, '0, got);
endtask

// Expected line write: the line address and one slot of its data
function automatic void expect_write(sch_elastic_pkg::sch_elastic_seq seq, line_t line, int slot,
                                     slot_t value);
  sch_elastic_pkg::xfer_t xfer;
  sch_elastic_pkg::xfer_t mask;
  xfer = '0;
  mask = '0;
  xfer[SCH_DATA_W+:SCH_LINE_W] = line;
  mask[SCH_DATA_W+:SCH_LINE_W] = '1;
  xfer[128*slot+:128] = value;
  mask[128*slot+:128] = '1;
  seq.add(xfer, mask);
endfunction

// Move steps whose copying or clearing write fails. With 'wrote' set the
// memory model writes each failed line all the same.
task automatic move_case(string what, line_t source, line_t dest, int source_errors,
                         int dest_errors, bit [2:0] status, bit applied, bit wrote = 1'b0);
  sch_elastic_pkg::sch_elastic_seq writes;
  bit writes_ok;
  result_t got;
  result_t exp;
  longint issued;
  longint done;
  data_t saved_source;
  data_t saved_dest;
  slot_t victim;
  victim = model_slot(source, 0, 1'b1);
  saved_source = model.get(source);
  saved_dest = model.get(dest);
  eng_checked({what, ", warm"}, 0, SCH_EOP_RD2, source, dest, 0, 0, 1'b1, '0, '0, got);
  if (wrote) begin
    if (source_errors != 0) u_card_mem.inject_wr_slverr_applied(source, source_errors);
    if (dest_errors != 0) u_card_mem.inject_wr_slverr_applied(dest, dest_errors);
  end else begin
    if (source_errors != 0) u_card_mem.inject_wr_slverr(source, source_errors);
    if (dest_errors != 0) u_card_mem.inject_wr_slverr(dest, dest_errors);
  end

  // Copy, then the clear and its rewrites, then the revert's write of the
  // victim back to the source, and the restoring write if the step fails
  // after that
  writes = new(u_wr_mon.channel, 2000, 1, what);
  expect_write(writes, dest, 1, victim);
  if (dest_errors == 0) begin
    for (int k = 0; k <= source_errors && k <= SCH_FAU_CLEAR_RETRIES; k++)
    expect_write(writes, source, 0, '0);
    if (source_errors > SCH_FAU_CLEAR_RETRIES) expect_write(writes, source, 0, victim);
  end
  if (!applied) expect_write(writes, dest, 1, '0);
  u_wr_mon.channel.flush();
  fork
    eng_op(2, SCH_EOP_MOVE, source, dest, 0, 1, 1'b1, victim, '0, got, exp, issued, done);
    sch_elastic_pkg::expect_seq(writes, writes_ok);
  join
  score.check(writes_ok, $sformatf("%s: line writes of the step in the expected order", what));
  score.check(got.status == status && got.applied == applied, $sformatf(
              "%s: MOVE got %s applied %0d, expected %s applied %0d",
              what,
              status_name(
                  got.status
              ),
              got.applied,
              status_name(
                  status
              ),
              applied
              ));
  if (!applied) begin
    model.set(source, saved_source);
    model.set(dest, saved_dest);
  end
  eng_checked({what, ", lines after"}, 2, SCH_EOP_RD2, source, dest, 0, 0, 1'b1, '0, '0, got);
  u_card_mem.clear_errors();

  // Let the rewrite of a line whose last write failed go out
  repeat (200) @(posedge clk);
endtask

task automatic test_move_errors();
  line_t source;
  line_t dest;
  data_t saved_source;
  data_t saved_dest;
  longint took;
  int mark;
  result_t got;
  result_t exp;
  longint issued;
  longint done;
  slot_t victim;
  u_card_mem.set_latency(100, 160);
  for (int i = 0; i < 16; i++) begin
    preload(REGION + i, slot_set(
            slot_set(
                random_line(), 0, 1'b1, {$urandom(), $urandom(), $urandom(), $urandom() | 1}
            ),
            1,
            1'b1,
            '0
            ));
  end

  $display("move_errors: SLVERR on the copying write");
  move_case("copy SLVERR", REGION + 0, REGION + 1, 0, 1, SCH_FST_MEM_ERROR, 1'b0);
  $display("move_errors: one SLVERR on the clearing write, the rewrite succeeds");
  move_case("clear SLVERR once", REGION + 2, REGION + 3, 1, 0, SCH_FST_OK, 1'b1);
  $display("move_errors: three SLVERRs on the clearing write, the last rewrite succeeds");
  move_case("clear SLVERR three times", REGION + 4, REGION + 5, 3, 0, SCH_FST_OK, 1'b1);
  $display("move_errors: clearing write and every rewrite fail, the step reverts");
  move_case("clear SLVERR four times", REGION + 6, REGION + 7, 1 + SCH_FAU_CLEAR_RETRIES, 0,
            SCH_FST_MEM_ERROR, 1'b0);
  maintenance(SCH_MNT_FLUSH, REGION, 42'hF, took);
  check_card_memory("move errors, card memory", REGION, 8);

  // Failed writes that the memory model wrote all the same, and the revert's
  // own write failing: the key stays in card memory in every case
  $display("move_errors: the copying write written and answered SLVERR");
  move_case("copy SLVERR written", REGION + 10, REGION + 11, 0, 1, SCH_FST_MEM_ERROR, 1'b0, 1'b1);
  $display("move_errors: clearing write and every rewrite written and answered SLVERR");
  move_case("clear SLVERR written four times", REGION + 12, REGION + 13,
            1 + SCH_FAU_CLEAR_RETRIES, 0, SCH_FST_MEM_ERROR, 1'b0, 1'b1);
  $display("move_errors: the revert's source write fails, not written");
  move_case("revert source SLVERR", REGION + 14, REGION + 15, 2 + SCH_FAU_CLEAR_RETRIES, 0,
            SCH_FST_MEM_ERROR, 1'b1);
  $display("move_errors: the revert's source write written and answered SLVERR");
  move_case("revert source SLVERR written", REGION + 6, REGION + 7, 2 + SCH_FAU_CLEAR_RETRIES,
            0, SCH_FST_MEM_ERROR, 1'b1, 1'b1);
  repeat (1000) @(posedge clk);
  maintenance(SCH_MNT_FLUSH, REGION, 42'hF, took);
  check_card_memory("move errors written, card memory", REGION, 16);

  // The revert's destination write fails once: the step writes that line
  // again before it answers, so card memory is left with one copy
  $display("move_errors: the reverting write fails once, its rewrite lands");
  source = REGION + 8;
  dest   = REGION + 9;
  victim = model_slot(source, 0, 1'b1);
  mark   = err_codes.size();
  eng_checked("clear rewritten, warm", 0, SCH_EOP_RD2, source, dest, 0, 0, 1'b1, '0, '0, got);
  u_card_mem.inject_wr_slverr(source, 1 + SCH_FAU_CLEAR_RETRIES);
  fork
    eng_op(2, SCH_EOP_MOVE, source, dest, 0, 1, 1'b1, victim, '0, got, exp, issued, done);
    begin
      // Fail the next write of the destination once the copy has landed
      while (slot_get(u_card_mem.peek(dest), 1, 1'b1) != victim) @(posedge clk);
      u_card_mem.inject_wr_slverr(dest, 1);
    end
  join
  score.check(got.status == SCH_FST_MEM_ERROR && !got.applied && got.data0[0] == 1'b0,
              $sformatf("clear rewritten: MOVE got %s applied %0d, lost flag %0d",
                        status_name(got.status), got.applied, got.data0[0]));
  score.check(err_count(SCH_ERR_MOVE_CLEAR_LOST, mark) == 0,
              "clear rewritten: no MOVE_CLEAR_LOST record");
  score.check(slot_get(u_card_mem.peek(source), 0, 1'b1) == victim && slot_get(
              u_card_mem.peek(dest), 1, 1'b1) == '0,
              "clear rewritten: card memory holds the key in its source slot only");
  u_card_mem.clear_errors();

  // The revert's destination write and all of its rewrites fail: the step
  // answers with the line lost, and two copies stay in card memory
  $display("move_errors: the reverting write and its rewrites fail");
  source = REGION + 10;
  dest   = REGION + 11;
  victim = model_slot(source, 0, 1'b1);
  mark   = err_codes.size();
  eng_checked("clear lost, warm", 0, SCH_EOP_RD2, source, dest, 0, 0, 1'b1, '0, '0, got);
  u_card_mem.inject_wr_slverr(source, 1 + SCH_FAU_CLEAR_RETRIES);
  fork
    eng_op(2, SCH_EOP_MOVE, source, dest, 0, 1, 1'b1, victim, '0, got, exp, issued, done);
    begin
      while (slot_get(u_card_mem.peek(dest), 1, 1'b1) != victim) @(posedge clk);
      u_card_mem.inject_wr_slverr(dest, 1 + SCH_FAU_CLEAR_RETRIES);
    end
  join
  score.check(got.status == SCH_FST_MEM_ERROR && !got.applied && got.data0[0] == 1'b1,
              $sformatf("clear lost: MOVE got %s applied %0d, lost flag %0d",
                        status_name(got.status), got.applied, got.data0[0]));
  expect_log("clear lost", SCH_ERR_MOVE_CLEAR_LOST, mark);
  score.check(slot_get(u_card_mem.peek(source), 0, 1'b1) == victim && slot_get(
              u_card_mem.peek(dest), 1, 1'b1) == victim,
              "clear lost: card memory holds both copies");
  u_card_mem.clear_errors();

  // The copying write and the restoring write fail: the restore is written
  // again before the answer, so card memory keeps the key in its source only
  $display("move_errors: the copying and the restoring write fail, the restore's rewrite lands");
  source = REGION + 0;
  dest   = REGION + 1;
  victim = model_slot(source, 0, 1'b1);
  saved_source = model.get(source);
  saved_dest = model.get(dest);
  mark   = err_codes.size();
  eng_checked("restore rewritten, warm", 0, SCH_EOP_RD2, source, dest, 0, 0, 1'b1, '0, '0, got);
  u_card_mem.inject_wr_slverr(dest, 2);
  eng_op(2, SCH_EOP_MOVE, source, dest, 0, 1, 1'b1, victim, '0, got, exp, issued, done);
  model.set(source, saved_source);
  model.set(dest, saved_dest);
  score.check(got.status == SCH_FST_MEM_ERROR && !got.applied && got.data0[0] == 1'b0,
              $sformatf("restore rewritten: MOVE got %s applied %0d, lost flag %0d",
                        status_name(got.status), got.applied, got.data0[0]));
  expect_log("restore rewritten", SCH_ERR_WRITE_SLVERR, mark);
  score.check(err_count(SCH_ERR_MOVE_CLEAR_LOST, mark) == 0,
              "restore rewritten: no MOVE_CLEAR_LOST record");
  score.check(slot_get(u_card_mem.peek(source), 0, 1'b1) == victim && slot_get(
              u_card_mem.peek(dest), 1, 1'b1) == '0,
              "restore rewritten: card memory holds the key in its source slot only");
  u_card_mem.clear_errors();
endtask

// Error records from several sources at once
task automatic test_err_burst();
  localparam int HOST_BAD = 48;
  localparam int FILL_BAD = 8;
  localparam int TAG_REUSE = 4;
  line_t fill_line;
  line_t far_line;
  int mark;
  mark = err_codes.size();
  fill_line = REGION + 64;
  far_line = REGION + 96;
  u_card_mem.set_latency(60, 60);
  for (int i = 0; i < FILL_BAD; i++) u_card_mem.inject_rd_slverr(fill_line + i, 1);

  $display("err_burst: %0d failed fills, %0d reused far tags and %0d refused host loads at once",
           FILL_BAD, TAG_REUSE, HOST_BAD);
  fork
    for (int i = 0; i < FILL_BAD; i++) begin
      fork
        automatic int index = i;
        begin
          result_t got;
          result_t exp;
          longint issued;
          longint done;
          eng_op(1, SCH_EOP_RD1, fill_line + index, fill_line + index, 0, 0, 1'b0, '0, '0, got,
                 exp, issued, done);
          score.check(got.status == SCH_FST_MEM_ERROR && !got.applied, $sformatf(
                      "err_burst: read of failing line %0d got %s applied %0d", index,
                      status_name(got.status), got.applied));
        end
      join_none
    end
    for (int i = 0; i < TAG_REUSE; i++) begin
      result_t first_got;
      result_t got;
      result_t exp;
      longint issued;
      longint first_done;
      longint done;
      fork
        begin
          far_op(SCH_FAR_FAA64, word_addr(far_line + i, 0), 0, '0, 128'd1, first_got, exp, issued,
                 first_done, 40 + i);
          check_far("err_burst: first request on a reused tag", SCH_FAR_FAA64, first_got, exp);
        end
        begin
          wait_cycles(2);
          far_op(SCH_FAR_FAA64, word_addr(far_line + i, 0), 0, '0, 128'd2, got, exp, issued, done,
                 40 + i);
          check_far("err_burst: second request on a reused tag", SCH_FAR_FAA64, got, exp);
        end
      join
    end
    begin
      wait_cycles(50);
      for (int i = 0; i < HOST_BAD; i++) begin
        fork
          automatic int index = i;
          begin
            logic [511:0] raw;
            logic [1:0] rresp;
            logic ruser;
            int beats;
            result_t exp;
            longint issued;
            longint done;
            bit lost;
            host_read_raw(8'(64 + index), addr_of(REGION + 120), 8'd0, 3'd3, raw, rresp, ruser,
                          beats, exp, issued, done, lost);
            score.check(rresp === SCH_AXI_SLVERR && beats == 1, $sformatf(
                        "err_burst: 8-byte host load %0d got RRESP %0d", index, rresp));
          end
        join_none
      end
    end
  join
  wait fork;
  wait_cycles(50);

  // Check every record arrived
  score.check(err_count(SCH_ERR_FILL_SLVERR, mark) == FILL_BAD, $sformatf(
              "err_burst: %0d fill SLVERR records, expected %0d",
              err_count(SCH_ERR_FILL_SLVERR, mark), FILL_BAD));
  score.check(err_count(SCH_ERR_FAR_TAG_REUSE, mark) == TAG_REUSE, $sformatf(
              "err_burst: %0d tag reuse records, expected %0d",
              err_count(SCH_ERR_FAR_TAG_REUSE, mark), TAG_REUSE));
  score.check(err_count(SCH_ERR_HOST_BAD_SHAPE, mark) == HOST_BAD, $sformatf(
              "err_burst: %0d host bad shape records, expected %0d",
              err_count(SCH_ERR_HOST_BAD_SHAPE, mark), HOST_BAD));
  u_card_mem.clear_errors();
endtask
