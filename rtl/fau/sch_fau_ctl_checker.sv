// Far-atomic unit control checkers

// One checker for each control module shares this file
// verilator lint_off DECLFILENAME

module sch_fau_sched_checker #(
    parameter int LINES = 256,
    parameter int RIDS  = 160,
    parameter int WAY_W = $clog2(LINES),
    parameter int RQ_W  = $clog2(RIDS)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             sch_fau_alloc_valid,
    input logic [ RQ_W-1:0] sch_fau_alloc_rqid,
    input logic             sch_fau_alloc_pair,
    input logic             sch_fau_alloc_move,
    input logic [WAY_W-1:0] sch_fau_alloc_way0,
    input logic [WAY_W-1:0] sch_fau_alloc_way1,
    input logic             sch_fau_alloc_hit0,
    input logic             sch_fau_alloc_hit1,
    input logic [     41:0] sch_fau_alloc_line0,
    input logic [     41:0] sch_fau_alloc_line1,
    input logic             sch_fau_exec_valid,
    input logic             sch_fau_dp_exec_ready,
    input logic [ RQ_W-1:0] sch_fau_exec_rqid,
    input logic [      3:0] sch_fau_exec_op,
    input logic [     41:0] sch_fau_exec_line0,
    input logic [     41:0] sch_fau_exec_line1,
    input logic [WAY_W-1:0] sch_fau_exec_way0,
    input logic [WAY_W-1:0] sch_fau_exec_way1,
    input logic             sch_fau_exec_pair,
    input logic [      1:0] sch_fau_exec_err,
    input logic [      3:0] sch_fau_exec_line_err,
    input logic [     63:0] sch_fau_exec_wstrb,
    input logic             sch_fau_dp_release_valid,
    input logic [ RQ_W-1:0] sch_fau_dp_release_rqid,
    input logic             sch_fau_sched_rqfree0_valid,
    input logic [ RQ_W-1:0] sch_fau_sched_rqfree0_rqid,
    input logic             sch_fau_sched_rqfree1_valid,
    input logic [ RQ_W-1:0] sch_fau_sched_rqfree1_rqid,
    input logic [LINES-1:0] sch_fau_sched_busy,
    input logic             sch_fau_sched_issue_leave0_valid,
    input logic [WAY_W-1:0] sch_fau_sched_issue_leave0_way,
    input logic             sch_fau_sched_issue_leave1_valid,
    input logic [WAY_W-1:0] sch_fau_sched_issue_leave1_way,
    input logic             sch_fau_sched_release_leave0_valid,
    input logic [WAY_W-1:0] sch_fau_sched_release_leave0_way,
    input logic             sch_fau_sched_release_leave1_valid,
    input logic [WAY_W-1:0] sch_fau_sched_release_leave1_way,
    input logic             sch_fau_mem_rd_valid,
    input logic             sch_mem_fau_rd_ready,
    input logic [      7:0] sch_fau_mem_rd_tag,
    input logic [     41:0] sch_fau_mem_rd_addr,
    input logic             sch_mem_fau_rdrsp_valid,
    input logic             sch_fau_mem_rdrsp_ready,
    input logic [      7:0] sch_mem_fau_rdrsp_tag,
    input logic             sch_fau_fill_valid,
    input logic             sch_fau_dp_fill_ready,
    input logic [WAY_W-1:0] sch_fau_fill_way,
    input logic             sch_fau_dp_fill_done_valid,
    input logic [WAY_W-1:0] sch_fau_dp_fill_done_way,
    input logic             sch_fau_dp_wrack_valid,
    input logic [WAY_W-1:0] sch_fau_dp_wrack_way,
    input logic             sch_fau_dp_wrack_err,
    input logic [LINES-1:0] wrback_pend,
    input logic [LINES-1:0] no_writes,
    input logic [LINES-1:0] q_held,
    input logic [LINES-1:0] fill_pend,
    input logic [LINES-1:0] log_pend,
    input logic             fill_pick_valid,
    input logic [WAY_W-1:0] fill_pick,
    input logic             log_pick_valid,
    input logic [WAY_W-1:0] log_pick,
    input logic             s1_valid,
    input logic [WAY_W-1:0] s1_way,
    input logic [WAY_W-1:0] s1_partner,
    input logic [WAY_W-1:0] s1_way0,
    input logic [WAY_W-1:0] s1_way1,
    input logic             s2_valid,
    input logic             s2_wrback,
    input logic [WAY_W-1:0] s2_way0,
    input logic [WAY_W-1:0] s2_way1,
    input logic [LINES-1:0] s1_ways,
    input logic [LINES-1:0] s1_way_mask,
    input logic [LINES-1:0] s1_partner_mask,
    input logic [LINES-1:0] s1_way0_mask,
    input logic [LINES-1:0] s1_way1_mask,
    input logic [LINES-1:0] s2_ways,
    input logic [LINES-1:0] issued_ways
);

  // Judge nothing before reset has been seen low at a clock edge. With reset
  // low from time zero there is no falling edge, so the first edge still
  // shows the flops' start values.
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  localparam int PROGRESS_BOUND = 20000;
  localparam logic [3:0] UOP_WRBACK = 4'd13;
  localparam logic [3:0] UOP_MOVE = 4'd12;
  localparam logic [3:0] UOP_WRITE = 4'd1;

  logic [RIDS-1:0] live;
  logic [RIDS-1:0] issued;
  logic [RIDS-1:0] is_move;
  logic [LINES-1:0] fill_out;
  logic [41:0] way_line[LINES];
  logic [WAY_W-1:0] rq_way0[RIDS];
  logic [31:0] rq_seq[RIDS];
  logic [31:0] way_seq[LINES];
  int unsigned way_issue[LINES];
  int unsigned now;
  int unsigned idle;
  logic [31:0] seq;

  wire issue = sch_fau_exec_valid && sch_fau_dp_exec_ready && (sch_fau_exec_op != UOP_WRBACK);
  wire wrback = sch_fau_exec_valid && sch_fau_dp_exec_ready && (sch_fau_exec_op == UOP_WRBACK);
  wire fill_req = sch_fau_mem_rd_valid && sch_mem_fau_rd_ready;
  wire fill_rsp = sch_mem_fau_rdrsp_valid && sch_fau_mem_rdrsp_ready;

  // Shadow of requests, lines and fills
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
      issued <= '0;
      is_move <= '0;
      fill_out <= '0;
      seq <= 0;
      now <= 0;
      idle <= 0;
      for (int w = 0; w < LINES; w++) begin
        way_seq[w]   <= 0;
        way_issue[w] <= 0;
      end
    end else begin
      now <= now + 1;
      if (sch_fau_alloc_valid) begin
        live[sch_fau_alloc_rqid] <= 1'b1;
        is_move[sch_fau_alloc_rqid] <= sch_fau_alloc_move;
        rq_way0[sch_fau_alloc_rqid] <= sch_fau_alloc_way0;
        rq_seq[sch_fau_alloc_rqid] <= seq + 1;
        seq <= seq + 1;
        if (!sch_fau_alloc_hit0) way_line[sch_fau_alloc_way0] <= sch_fau_alloc_line0;
        if (sch_fau_alloc_pair && !sch_fau_alloc_hit1)
          way_line[sch_fau_alloc_way1] <= sch_fau_alloc_line1;
      end
      if (issue) begin
        issued[sch_fau_exec_rqid]  <= 1'b1;
        way_seq[sch_fau_exec_way0] <= rq_seq[sch_fau_exec_rqid];
        if (sch_fau_exec_pair) way_seq[sch_fau_exec_way1] <= rq_seq[sch_fau_exec_rqid];
      end
      if (issue || wrback) begin
        way_issue[sch_fau_exec_way0] <= now;
        way_issue[sch_fau_exec_way1] <= now;
      end
      if (sch_fau_sched_rqfree0_valid) begin
        live[sch_fau_sched_rqfree0_rqid]   <= 1'b0;
        issued[sch_fau_sched_rqfree0_rqid] <= 1'b0;
      end
      if (sch_fau_sched_rqfree1_valid) begin
        live[sch_fau_sched_rqfree1_rqid]   <= 1'b0;
        issued[sch_fau_sched_rqfree1_rqid] <= 1'b0;
      end
      if (fill_req) fill_out[sch_fau_mem_rd_tag] <= 1'b1;
      if (fill_rsp) fill_out[sch_mem_fau_rdrsp_tag] <= 1'b0;
      idle <= ((live & ~issued) == '0 || issue || sch_fau_dp_release_valid) ? 0 : idle + 1;
    end
  end

  // Check every request is handed over once and issued once
  a_alloc_new_rqid :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_alloc_valid |-> !live[sch_fau_alloc_rqid]);
  a_issue_once :
  assert property (@(posedge clk) disable iff (!check_on)
      issue |-> (live[sch_fau_exec_rqid] && !issued[sch_fau_exec_rqid]));
  a_free_after_issue0 :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_sched_rqfree0_valid |-> live[sch_fau_sched_rqfree0_rqid]);
  a_free_after_issue1 :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_sched_rqfree1_valid |->
      (live[sch_fau_sched_rqfree1_rqid] && issued[sch_fau_sched_rqfree1_rqid]));
  a_release_of_move :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_dp_release_valid |->
      (issued[sch_fau_dp_release_rqid] && is_move[sch_fau_dp_release_rqid] &&
       q_held[rq_way0[sch_fau_dp_release_rqid]]));

  // Check the request store gives no write-back, and a move only for a move
  a_store_op :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_exec_valid && !s2_wrback) |->
      ((sch_fau_exec_op != UOP_WRBACK) &&
       ((sch_fau_exec_op == UOP_MOVE) == is_move[sch_fau_exec_rqid])));

  // Check per-line arrival order and the read-modify-write gap
  a_order0 :
  assert property (@(posedge clk) disable iff (!check_on)
      issue |-> (rq_seq[sch_fau_exec_rqid] > way_seq[sch_fau_exec_way0]));
  a_order1 :
  assert property (@(posedge clk) disable iff (!check_on)
      (issue && sch_fau_exec_pair) |-> (rq_seq[sch_fau_exec_rqid] > way_seq[sch_fau_exec_way1]));
  a_gap0 :
  assert property (@(posedge clk) disable iff (!check_on)
      (issue || wrback) && (way_issue[sch_fau_exec_way0] != 0) |->
      (now - way_issue[sch_fau_exec_way0] >= 4));
  a_gap1 :
  assert property (@(posedge clk) disable iff (!check_on)
      issue && sch_fau_exec_pair && (way_issue[sch_fau_exec_way1] != 0) |->
      (now - way_issue[sch_fau_exec_way1] >= 4));
  a_exec_line0 :
  assert property (@(posedge clk) disable iff (!check_on)
      issue |-> (way_line[sch_fau_exec_way0] == sch_fau_exec_line0));
  a_exec_line1 :
  assert property (@(posedge clk) disable iff (!check_on)
      (issue && sch_fau_exec_pair) |-> (way_line[sch_fau_exec_way1] == sch_fau_exec_line1));
  a_exec_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_exec_valid && !sch_fau_dp_exec_ready) |=>
      (sch_fau_exec_valid && $stable(
      {sch_fau_exec_rqid, sch_fau_exec_op, sch_fau_exec_way0,
                                      sch_fau_exec_way1, sch_fau_exec_err,
                                      sch_fau_exec_line0}
  )));
  a_full_store_ok :
  assert property (@(posedge clk) disable iff (!check_on)
      (issue && (sch_fau_exec_op == UOP_WRITE) && (sch_fau_exec_err != 2'd0)) |->
      !sch_fau_exec_pair);

  // Check the hand-off agrees with the queues and the line map
  a_hit_line0 :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_alloc_valid && sch_fau_alloc_hit0) |->
      (way_line[sch_fau_alloc_way0] == sch_fau_alloc_line0));
  a_hit_line1 :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_alloc_valid && sch_fau_alloc_pair && sch_fau_alloc_hit1) |->
      (way_line[sch_fau_alloc_way1] == sch_fau_alloc_line1));

  // Check fills: one per way in flight, addressed to its line
  a_fill_single :
  assert property (@(posedge clk) disable iff (!check_on) fill_req |-> !fill_out[sch_fau_mem_rd_tag]);
  a_fill_line :
  assert property (@(posedge clk) disable iff (!check_on)
      fill_req |-> (way_line[sch_fau_mem_rd_tag] == sch_fau_mem_rd_addr));
  a_fill_known :
  assert property (@(posedge clk) disable iff (!check_on)
      fill_rsp |-> fill_out[sch_mem_fau_rdrsp_tag]);
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_mem_rd_valid && !sch_mem_fau_rd_ready) |=>
      (sch_fau_mem_rd_valid && $stable(
      {sch_fau_mem_rd_tag, sch_fau_mem_rd_addr}
  )));
  a_fill_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_fill_valid && !sch_fau_dp_fill_ready) |=>
      (sch_fau_fill_valid && $stable(
      sch_fau_fill_way
  )));
  a_write_no_underflow :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_dp_wrack_valid |-> !no_writes[sch_fau_dp_wrack_way]);

  // Check some request issues within a bound while any waits
  a_progress :
  assert property (@(posedge clk) disable iff (!check_on) idle < PROGRESS_BOUND);

  // Check that the registered group summaries never pick a cleared flag
  a_fill_pick_pending :
  assert property (@(posedge clk) disable iff (!check_on) fill_pick_valid |-> fill_pend[fill_pick]);
  a_log_pick_pending :
  assert property (@(posedge clk) disable iff (!check_on) log_pick_valid |-> log_pend[log_pick]);

  // Track the ways, queue counts and finish of every request
  logic [WAY_W-1:0] rq_way1[RIDS];
  logic [RIDS-1:0] rq_pair;
  logic [RIDS-1:0] finished;
  logic [LINES-1:0] busy_last;
  int unsigned entries[LINES];
  int unsigned leaves[LINES];
  int unsigned age[RIDS];
  logic [RIDS-1:0] ahead;

  function automatic logic shares_way(input int unsigned rq, input int unsigned other);
    shares_way = (rq_way0[rq] == rq_way0[other]) || (rq_way0[rq] == rq_way1[other]) ||
        (rq_pair[rq] && ((rq_way1[rq] == rq_way0[other]) || (rq_way1[rq] == rq_way1[other])));
  endfunction

  always_comb begin
    ahead = '0;
    for (int q = 0; q < RIDS; q++) begin
      if (live[q] && !finished[q] && (q != int'(sch_fau_exec_rqid)) &&
          shares_way(sch_fau_exec_rqid, q) && (rq_seq[q] < rq_seq[sch_fau_exec_rqid]))
        ahead[q] = 1'b1;
    end
    for (int w = 0; w < LINES; w++) begin
      leaves[w] = int'(sch_fau_sched_issue_leave0_valid && (sch_fau_sched_issue_leave0_way == w)) +
          int'(sch_fau_sched_issue_leave1_valid && (sch_fau_sched_issue_leave1_way == w)) +
          int'(sch_fau_sched_release_leave0_valid && (sch_fau_sched_release_leave0_way == w)) +
          int'(sch_fau_sched_release_leave1_valid && (sch_fau_sched_release_leave1_way == w));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finished <= '0;
      busy_last <= '0;
      for (int w = 0; w < LINES; w++) entries[w] <= 0;
      for (int r = 0; r < RIDS; r++) age[r] <= 0;
    end else begin
      busy_last <= sch_fau_sched_busy;
      for (int r = 0; r < RIDS; r++) begin
        if (live[r] && !issued[r]) age[r] <= age[r] + 1;
      end
      if (issue && !is_move[sch_fau_exec_rqid]) finished[sch_fau_exec_rqid] <= 1'b1;
      if (sch_fau_dp_release_valid) finished[sch_fau_dp_release_rqid] <= 1'b1;
      if (sch_fau_alloc_valid) begin
        rq_way1[sch_fau_alloc_rqid] <= sch_fau_alloc_way1;
        rq_pair[sch_fau_alloc_rqid] <= sch_fau_alloc_pair;
        finished[sch_fau_alloc_rqid] <= 1'b0;
        age[sch_fau_alloc_rqid] <= 0;
      end
      for (int w = 0; w < LINES; w++) begin
        entries[w] <= entries[w] - leaves[w] +
            int'(sch_fau_alloc_valid && (sch_fau_alloc_way0 == w)) +
            int'(sch_fau_alloc_valid && sch_fau_alloc_pair && (sch_fau_alloc_way1 == w));
      end
    end
  end

  // Check a request issues to its own ways, once every older request on them has finished
  a_issue_ways :
  assert property (@(posedge clk) disable iff (!check_on)
      issue |-> (sch_fau_exec_way0 == rq_way0[sch_fau_exec_rqid]) &&
      (sch_fau_exec_way1 == rq_way1[sch_fau_exec_rqid]) &&
      (sch_fau_exec_pair == rq_pair[sch_fau_exec_rqid]));
  a_line_owner_first :
  assert property (@(posedge clk) disable iff (!check_on) issue |-> (ahead == '0))
  else $error("request %0d issued while older requests %b on its lines have not finished",
              sch_fau_exec_rqid, ahead);
  a_release_once :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_dp_release_valid |-> !finished[sch_fau_dp_release_rqid]);
  a_free_distinct :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_sched_rqfree0_valid && sch_fau_sched_rqfree1_valid) |->
      (sch_fau_sched_rqfree0_rqid != sch_fau_sched_rqfree1_rqid));

  // Check each leave report takes a request off a counted queue, once per way
  for (genvar gw = 0; gw < LINES; gw++) begin : g_leave
    a_leave_counted :
    assert property (@(posedge clk) disable iff (!check_on)
        (leaves[gw] <= 1) && (leaves[gw] <= entries[gw]));
  end

  // Check allocation puts a new line only in a way with no queue that was not busy
  a_new_line_free0 :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_alloc_valid && !sch_fau_alloc_hit0) |->
      ((entries[sch_fau_alloc_way0] == 0) && !busy_last[sch_fau_alloc_way0]));
  a_new_line_free1 :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_alloc_valid && sch_fau_alloc_pair && !sch_fau_alloc_hit1) |->
      ((entries[sch_fau_alloc_way1] == 0) && !busy_last[sch_fau_alloc_way1]));
  a_single_way :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_alloc_valid && !sch_fau_alloc_pair) |->
      ((sch_fau_alloc_way1 == sch_fau_alloc_way0) && !sch_fau_alloc_hit1));

  // Check the registered in-flight masks against the stage ways
  function automatic logic [LINES-1:0] ways_of(input logic valid, input logic [WAY_W-1:0] way0,
                                               input logic [WAY_W-1:0] way1);
    ways_of = valid ? ((LINES'(1) << way0) | (LINES'(1) << way1)) : '0;
  endfunction

  logic [LINES-1:0] issued_shadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issued_shadow <= '0;
    else issued_shadow <= ways_of(s2_valid && sch_fau_dp_exec_ready, s2_way0, s2_way1);
  end

  a_s1_ways :
  assert property (@(posedge clk) disable iff (!check_on) s1_ways == ways_of(
      s1_valid, s1_way0, s1_way1
  ));
  a_s2_ways :
  assert property (@(posedge clk) disable iff (!check_on) s2_ways == ways_of(
      s2_valid, s2_way0, s2_way1
  ));
  a_issued_ways :
  assert property (@(posedge clk) disable iff (!check_on) issued_ways == issued_shadow);

  // Check the picked way is one of its request's ways and the partner is the other
  a_s1_partner :
  assert property (@(posedge clk) disable iff (!check_on)
      s1_valid |-> (((s1_way == s1_way0) || (s1_way == s1_way1)) &&
      (s1_partner == ((s1_way == s1_way0) ? s1_way1 : s1_way0))));

  // Check each stage-one mask is the one-hot of the way number it stands for
  wire way_mask_ok = $onehot(s1_way_mask) && s1_way_mask[s1_way];
  wire partner_mask_ok = $onehot(s1_partner_mask) && s1_partner_mask[s1_partner];
  wire way0_mask_ok = $onehot(s1_way0_mask) && s1_way0_mask[s1_way0];
  wire way1_mask_ok = $onehot(s1_way1_mask) && s1_way1_mask[s1_way1];

  a_s1_way_mask :
  assert property (@(posedge clk) disable iff (!check_on) way_mask_ok);
  a_s1_partner_mask :
  assert property (@(posedge clk) disable iff (!check_on) partner_mask_ok);
  a_s1_way0_mask :
  assert property (@(posedge clk) disable iff (!check_on) way0_mask_ok);
  a_s1_way1_mask :
  assert property (@(posedge clk) disable iff (!check_on) way1_mask_ok);
  a_s1_ways_masks :
  assert property (@(posedge clk) disable iff (!check_on)
      s1_valid |-> (s1_ways == (s1_way0_mask | s1_way1_mask)));

  // Track lines lost by a failed write-back until a fill or a full-line store
  logic [LINES-1:0] lost;
  wire lost_set = sch_fau_dp_wrack_valid && sch_fau_dp_wrack_err && wrback_pend[sch_fau_dp_wrack_way];
  wire full_store = issue && (sch_fau_exec_op == UOP_WRITE) && (&sch_fau_exec_wstrb) &&
      !sch_fau_exec_pair;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost <= '0;
    end else begin
      if (sch_fau_dp_fill_done_valid) lost[sch_fau_dp_fill_done_way] <= 1'b0;
      if (full_store) lost[sch_fau_exec_way0] <= 1'b0;
      if (lost_set) lost[sch_fau_dp_wrack_way] <= 1'b1;
    end
  end

  // Check a lost line is never read or written back before it is filled again.
  // A request issued with the line's fill error does not read the line.
  a_lost_no_hit0 :
  assert property (@(posedge clk) disable iff (!check_on)
      (issue || wrback) && lost[sch_fau_exec_way0] |->
      (full_store || (issue && (sch_fau_exec_line_err[1:0] != 2'd0))));
  a_lost_no_hit1 :
  assert property (@(posedge clk) disable iff (!check_on)
      issue && sch_fau_exec_pair && lost[sch_fau_exec_way1] |->
      (sch_fau_exec_line_err[3:2] != 2'd0));

endmodule

module sch_fau_maint_checker #(
    parameter int SET_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic sch_reg_fau_mnt_valid,
    input logic sch_fau_reg_mnt_ready,
    input logic sch_fau_reg_mnt_done,
    input logic sch_fau_maint_sweep_valid,
    input logic sch_fau_alloc_sweep_ready,
    input logic [SET_W-1:0] sch_fau_maint_sweep_set,
    input logic sch_fau_maint_flush_start
);

  // Judge nothing before reset has been seen low at a clock edge. With reset
  // low from time zero there is no falling edge, so the first edge still
  // shows the flops' start values.
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  logic busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy <= 1'b0;
    else if (sch_reg_fau_mnt_valid && sch_fau_reg_mnt_ready) busy <= 1'b1;
    else if (sch_fau_reg_mnt_done) busy <= 1'b0;
  end

  // Check one request at a time, each finished once
  a_done_when_busy :
  assert property (@(posedge clk) disable iff (!check_on) sch_fau_reg_mnt_done |-> busy);
  a_no_accept_when_busy :
  assert property (@(posedge clk) disable iff (!check_on) busy |-> !sch_fau_reg_mnt_ready);
  a_flush_start_when_busy :
  assert property (@(posedge clk) disable iff (!check_on) sch_fau_maint_flush_start |-> busy);
  a_sweep_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_maint_sweep_valid && !sch_fau_alloc_sweep_ready) |=>
      (sch_fau_maint_sweep_valid && $stable(
      sch_fau_maint_sweep_set
  )));
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !sch_fau_reg_mnt_ready);

endmodule

module sch_fau_sched_fill_checker (
    input logic clk,
    input logic rst_n,
    input logic fr_valid,
    input logic fh_valid,
    input logic sch_mem_fau_rd_ready
);

  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Check that a line read off the tag port is offered at once or held. Its
  // line is on the port for that cycle only, so a full hold register would
  // lose the fill.
  a_fill_read_kept :
  assert property (@(posedge clk) disable iff (!check_on)
      fr_valid |-> !(fh_valid && !sch_mem_fau_rd_ready));

endmodule

bind sch_fau_sched sch_fau_sched_checker #(
    .LINES(LINES),
    .RIDS (RIDS)
) u_sch_fau_sched_checker (.*);
bind sch_fau_maint sch_fau_maint_checker #(.SET_W(SET_W)) u_sch_fau_maint_checker (.*);
bind sch_fau_sched_fill sch_fau_sched_fill_checker u_sch_fau_sched_fill_checker (.*);
