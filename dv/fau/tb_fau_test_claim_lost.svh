// Lost lines of a claimed region behind a busy error-log merge

localparam line_t LOST_BASE = REGION + 42'hC00;
localparam line_t LOST_MASK = 42'hF;
localparam line_t OTHER_BASE = REGION + 42'hE00;
localparam line_t NOISE_BASE = REGION + 42'hD00;
localparam int NOISE_WRITES = 24;
localparam int NOISE_FILLS = 8;
localparam int NOISE_HOST = 64;
localparam int BURST_WRITES = 16;

// The merge takes a record in one cycle and shows it in the next
localparam int MERGE_IDLE_CYCLES = 2;

// A claim starts within 16 cycles of its request and may wait for far
// requests accepted up to 8 cycles after its start
localparam int CLAIM_FAR_QUIET = 16 + 8 + 1;

bit noise_on = 0;
bit far_noise_pause = 0;
int late_region_records = 0;
int noise_live = 0;
line_t watch_line;
longint watch_source_at[$];
longint watch_merged_at[$];
int watch_backlog[$];

// Time each LINE_LOST record of the watched line at the scheduler and at the merge output
always @(posedge clk) begin
  if (rst_n && u_fau.sch_fau_sched_err_valid &&
      u_fau.sch_fau_sched_err_code == SCH_ERR_LINE_LOST &&
      u_fau.sch_fau_sched_err_info[47:6] == watch_line) begin
    watch_source_at.push_back(cycle);
    watch_backlog.push_back($countones(u_fau.u_err.sch_fau_err_pending));
  end
  if (rst_n && sch_fau_reg_err_valid && sch_fau_reg_err_code == SCH_ERR_LINE_LOST &&
      sch_fau_reg_err_info[47:6] == watch_line)
    watch_merged_at.push_back(cycle);
end

// Store to a line whose write fails, and hold the buffer's rewrite of it in the memory model
task automatic dirty_held_line(string what, line_t line);
  logic [1:0] bresp;
  logic [1:0] exp_resp;
  longint issued;
  longint done;
  bit answered;
  int waited;
  u_card_mem.hold_writes(line, 1);
  u_card_mem.inject_wr_slverr(line, 1);
  answered = 0;
  fork
    begin
      host_write(8'd60, line, random_line(), 64'h0000_0000_FFFF_FFFF, bresp, exp_resp, issued,
                 done);
      answered = 1;
    end
  join_none

  // Let the store's write fail, then hold the rewrite
  waited = 0;
  while (u_card_mem.held_writes(
      line
  ) == 0 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  u_card_mem.release_writes(line);
  u_card_mem.hold_writes(line, 1);
  while (!answered && waited < 10000) begin
    @(posedge clk);
    waited++;
  end
  score.check(answered && bresp === SCH_AXI_SLVERR, $sformatf(
              "%s: store to line %h got BRESP %0d, expected SLVERR", what, line, bresp));
  while (u_card_mem.held_writes(
      line
  ) == 0 && waited < 15000) begin
    @(posedge clk);
    waited++;
  end
  score.check(u_card_mem.held_writes(line) != 0, $sformatf(
              "%s: no rewrite of line %h after the failed store", what, line));
  $display("claim_lost: %s: store answered SLVERR, rewrite of line %h held", what, line);
endtask

// Records from every source of the merge: refused host loads, reused far
// tags, failed far writes and failed engine fills, none on the region
task automatic noise_agents(int round);
  noise_live = 4;
  fork
    begin
      int k;
      k = 0;
      while (noise_on) begin
        for (int i = 0; i < 4; i++) begin
          fork
            automatic int index = (k + i) % NOISE_HOST;
            begin
              logic [511:0] raw;
              logic [1:0] rresp;
              logic ruser;
              int beats;
              result_t exp;
              longint issued;
              longint done;
              bit lost;
              host_read_raw(8'(64 + index), addr_of(NOISE_BASE + 120), 8'd0, 3'd3, raw, rresp,
                            ruser, beats, exp, issued, done, lost);
              score.check(rresp === SCH_AXI_SLVERR, $sformatf(
                          "claim_lost: 8-byte host load got RRESP %0d", rresp));
            end
          join_none
        end
        wait fork;
        k += 4;
      end
      noise_live--;
    end
    begin
      int k;
      k = 0;
      while (noise_on) begin
        line_t   line;
        result_t got;
        result_t exp;
        longint  issued;
        longint  done;
        if (far_noise_pause) begin
          @(posedge clk);
          continue;
        end
        line = NOISE_BASE + (k % NOISE_WRITES);
        u_card_mem.inject_wr_slverr(line, 1);
        far_op(SCH_FAR_FAA64, word_addr(line, 0), 0, '0, 128'd1, got, exp, issued, done);
        score.check(got.status == SCH_FST_MEM_ERROR && got.applied, $sformatf(
                    "claim_lost: FAA64 with a failed write got %s applied %0d",
                    status_name(
                        got.status
                    ),
                    got.applied
                    ));
        k++;
      end
      noise_live--;
    end
    begin
      int k;
      k = 0;
      while (noise_on) begin
        result_t first_got;
        result_t got;
        result_t exp;
        longint  issued;
        longint  done;
        line_t   line;
        if (far_noise_pause) begin
          @(posedge clk);
          continue;
        end
        line = NOISE_BASE + 32 + (k % 4);
        fork
          far_op(SCH_FAR_FAA64, word_addr(line, 1), 0, '0, 128'd1, first_got, exp, issued, done,
                 FAR_TAGS - 1);
          begin
            wait_cycles(1);
            far_op(SCH_FAR_FAA64, word_addr(line, 1), 0, '0, 128'd2, got, exp, issued, done,
                   FAR_TAGS - 1);
          end
        join
        k++;
      end
      noise_live--;
    end
    begin
      int k;
      k = 0;
      while (noise_on) begin
        line_t   line;
        result_t got;
        result_t exp;
        longint  issued;
        longint  done;
        line = NOISE_BASE + 64 + 16 * round + (k % NOISE_FILLS);
        u_card_mem.inject_rd_slverr(line, 1);
        eng_op(1, SCH_EOP_RD1, line, line, 0, 0, 1'b0, '0, '0, got, exp, issued, done);
        score.check(got.status == SCH_FST_MEM_ERROR && !got.applied, $sformatf(
                    "claim_lost: read of a failing line got %s applied %0d",
                    status_name(
                        got.status
                    ),
                    got.applied
                    ));
        // Drop the line, so the next read of it fills again
        wait_cycles(2);
        k++;
      end
      noise_live--;
    end
  join_none
endtask

// Far FAA64 on lines whose writes fail and are held, to be let go together
task automatic held_failing_writes(int round);
  for (int i = 0; i < BURST_WRITES; i++) begin
    line_t line;
    line = NOISE_BASE + 128 + BURST_WRITES * round + i;
    u_card_mem.hold_writes(line, 1);
    u_card_mem.inject_wr_slverr(line, 1);
    fork
      automatic line_t burst_line = line;
      begin
        result_t got;
        result_t exp;
        longint  issued;
        longint  done;
        far_op(SCH_FAR_FAA64, word_addr(burst_line, 2), 0, '0, 128'd3, got, exp, issued, done);
        score.check(got.status == SCH_FST_MEM_ERROR && got.applied, $sformatf(
                    "claim_lost: held FAA64 with a failed write got %s applied %0d",
                    status_name(
                        got.status
                    ),
                    got.applied
                    ));
      end
    join_none
  end
  for (int i = 0; i < BURST_WRITES; i++)
    while (u_card_mem.held_writes(NOISE_BASE + 128 + BURST_WRITES * round + i) == 0) @(posedge clk);
endtask

// One claim of the region with every merge source busy. A held rewrite of
// a region line and one of a line outside it are let go during the drain,
// each failing or not as the round says.
task automatic claim_lost_round(int round, bit region_fails, bit outside_fails,
                                bit second_region = 1'b0);
  line_t region_line;
  line_t outside_line;
  longint start;
  longint took;
  longint answer;
  bit finished;
  int mark;
  int region_records;
  region_line  = second_region ? OTHER_BASE + 2 : LOST_BASE + 3 + round;
  outside_line = LOST_BASE + 42'h10 + round;
  $display("claim_lost: round %0d, %s region line %s, outside line %s", round,
           second_region ? "second" : "first", region_fails ? "lost" : "written",
           outside_fails ? "lost" : "written");

  // Changed lines of the region, and a failed store on each watched line
  for (int i = 0; i < 4; i++) begin
    host_write_checked("claim_lost region store", 8'(i), LOST_BASE + 8 + i, random_line(), '1);
    if (second_region)
      host_write_checked("claim_lost second region store", 8'(i), OTHER_BASE + 8 + i, random_line(),
                         '1);
  end
  dirty_held_line("region line", region_line);
  dirty_held_line("outside line", outside_line);
  watch_line = region_fails ? region_line : outside_line;
  watch_source_at.delete();
  watch_merged_at.delete();
  watch_backlog.delete();
  mark = err_codes.size();

  // Fill the merge, then start the claim. The claim waits for the far
  // requests accepted before it, and a far write can queue in the memory
  // model behind a held rewrite of the same ID, so the far agents start only
  // once the claim no longer waits for what they send.
  noise_on = 1;
  far_noise_pause = 1;
  noise_agents(round);
  wait_cycles(150);
  start = cycle;
  finished = 0;
  fork
    begin
      maintenance_two(SCH_MNT_CLAIM, LOST_BASE, LOST_MASK, second_region ? OTHER_BASE : LOST_BASE,
                      LOST_MASK, took);
      finished = 1;
      answer   = cycle;
    end
    begin
      while (!(sch_reg_fau_mnt_valid && sch_fau_reg_mnt_ready)) @(posedge clk);
      wait_cycles(CLAIM_FAR_QUIET);
      far_noise_pause = 0;
    end
  join_none

  // Hold failing writes posted after the drain started, which the drain
  // does not wait for, until the memory model would answer them
  while (!u_fau.sch_fau_maint_flush_start) @(posedge clk);
  held_failing_writes(round);
  wait_cycles(80);
  score.check(!finished, "claim_lost: claim answered while a rewrite of the region was held");

  // Let the held rewrite fail or be written. The held failing writes go with
  // it, and their datapath records take the merge ahead of the scheduler's.
  if (region_fails) u_card_mem.inject_wr_slverr(region_line, 1);
  if (outside_fails) u_card_mem.inject_wr_slverr(outside_line, 1);
  u_card_mem.release_writes(region_line);
  u_card_mem.release_writes(outside_line);
  for (int i = 0; i < BURST_WRITES; i++)
    u_card_mem.release_writes(NOISE_BASE + 128 + BURST_WRITES * round + i);
  while (!(finished || cycle - start > 20000)) @(posedge clk);
  score.check(finished, "claim_lost: claim finished");
  $display("claim_lost: claim answered after %0d cycles, lost flag %0d", answer - start,
           mnt_lost_last);
  score.check(
      mnt_lost_last == region_fails, $sformatf(
      "claim_lost: claim answered with lost flag %0d, expected %0d", mnt_lost_last, region_fails));

  // Stop the records and let every one reach the log
  wait_cycles(100);
  noise_on = 0;
  while (!(noise_live == 0 && outstanding() == 0)) @(posedge clk);
  wait_cycles(50);

  // Each failed rewrite is recorded once, the region's also when the flag said so
  region_records = 0;
  for (int i = mark; i < err_codes.size(); i++)
    if (err_codes[i] == SCH_ERR_LINE_LOST && err_infos[i] == {region_line, 6'd0}) region_records++;
  score.check(region_records == (region_fails ? 1 : 0), $sformatf(
              "claim_lost: %0d LINE_LOST records of the region line, expected %0d",
              region_records,
              region_fails ? 1 : 0
              ));
  score.check(err_count(SCH_ERR_LINE_LOST, mark
              ) >= (region_fails ? 1 : 0) + (outside_fails ? 1 : 0),
              "claim_lost: LINE_LOST records of the failed rewrites");
  score.check(err_count(SCH_ERR_HOST_BAD_SHAPE, mark) > 0 && err_count(SCH_ERR_WRITE_SLVERR, mark
              ) > 0 && err_count(SCH_ERR_FAR_TAG_REUSE, mark) > 0 && err_count(
              SCH_ERR_FILL_SLVERR, mark) > 0, "claim_lost: records from every source of the merge");

  // The watched record waited in a busy merge
  score.check(watch_source_at.size() == 1 && watch_merged_at.size() == 1, $sformatf(
              "claim_lost: watched record seen %0d times at the scheduler, %0d at the merge",
              watch_source_at.size(),
              watch_merged_at.size()
              ));
  if (watch_source_at.size() == 1 && watch_merged_at.size() == 1) begin
    $display(
        "claim_lost: LINE_LOST of line %h left the scheduler with %0d records pending, %0d cycles through the merge, %0d cycles %s the answer",
        watch_line, watch_backlog[0], watch_merged_at[0] - watch_source_at[0],
        watch_merged_at[0] > answer ? watch_merged_at[0] - answer : answer - watch_merged_at[0],
        watch_merged_at[0] > answer ? "after" : "before");
    score.check(watch_merged_at[0] - watch_source_at[0] > MERGE_IDLE_CYCLES,
                "claim_lost: the watched record waited in a busy merge");
    if (region_fails) begin
      score.check(watch_source_at[0] < answer,
                  "claim_lost: the region's record left the scheduler before the answer");
      if (watch_merged_at[0] > answer) late_region_records++;
    end
  end

  // Card memory keeps the region's lost line as it was, and the rest as written
  if (region_fails) model.set(region_line, u_card_mem.peek(region_line));
  if (outside_fails) model.set(outside_line, u_card_mem.peek(outside_line));
  check_card_memory("claim_lost region after the claim", LOST_BASE, 16);
  check_card_memory("claim_lost second region after the claim", OTHER_BASE, 16);
  u_card_mem.clear_errors();
endtask

task automatic test_claim_lost();
  longint took;
  // Reorder, so that a held write does not hold the port
  u_card_mem.set_latency(60, 60);
  u_card_mem.set_reorder(1);
  for (int i = 0; i < 32; i++) preload(LOST_BASE + i, random_line());
  for (int i = 0; i < 16; i++) preload(OTHER_BASE + i, random_line());
  for (int i = 0; i < 128 + 4 * BURST_WRITES; i++) preload(NOISE_BASE + i, random_line());
  claim_lost_round(0, 1'b1, 1'b0);
  claim_lost_round(1, 1'b0, 1'b1);
  claim_lost_round(2, 1'b1, 1'b1);
  claim_lost_round(3, 1'b1, 1'b0, 1'b1);
  // Write back the changed noise lines before comparing them
  maintenance(SCH_MNT_INVALIDATE, NOISE_BASE, 42'h1F, took);
  check_card_memory("claim_lost noise lines", NOISE_BASE, NOISE_WRITES);
  check_card_memory("claim_lost burst lines", NOISE_BASE + 128, 4 * BURST_WRITES);

  // The answer carried the loss while its record was still in the merge
  score.check(late_region_records > 0,
              "claim_lost: no region record left the merge after its claim answered");
endtask
