// Scheduler queue checkers

module sch_fau_sched_link_checker #(
    parameter int LINES = 256,
    parameter int WAY_W = $clog2(LINES),
    parameter int RIDS = 160,
    parameter int RQ_W = $clog2(RIDS)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               sch_fau_alloc_valid,
    input logic               sch_fau_alloc_pair,
    input logic [  WAY_W-1:0] sch_fau_alloc_way0,
    input logic [  WAY_W-1:0] sch_fau_alloc_way1,
    input logic               sch_fau_alloc_new0,
    input logic               sch_fau_alloc_new1,
    input logic [        1:0] ap_empty,
    input logic [  LINES-1:0] sch_fau_queue_valid,
    input logic [        3:0] sch_fau_leave_valid,
    input logic [4*WAY_W-1:0] sch_fau_leave_way,
    input logic [        5:0] sch_fau_head_set_valid,
    input logic [6*WAY_W-1:0] sch_fau_head_set_way,
    input logic               sch_fau_release_valid,
    input logic               sch_fau_release_pair,
    input logic [  WAY_W-1:0] sch_fau_release_way0,
    input logic [  WAY_W-1:0] sch_fau_release_way1,
    input logic [   RQ_W-1:0] sch_fau_alloc_rqid,
    input logic               sch_fau_issue_leave,
    input logic [   RQ_W-1:0] sch_fau_issue_rqid,
    input logic               sch_fau_dp_release_valid,
    input logic [   RQ_W-1:0] sch_fau_dp_release_rqid,
    input logic [        3:0] lv_valid,
    input logic [   RQ_W-1:0] lv_rq            [4],
    input logic [        5:0] ck_valid,
    input logic [   RQ_W-1:0] ck_rq            [6]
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

  // Check every request id that indexes the per-request arrays, since their
  // read views give zero past the last id
  a_alloc_rqid_in_range :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_alloc_valid |-> int'(sch_fau_alloc_rqid) < RIDS);
  a_issue_rqid_in_range :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_issue_leave |-> int'(sch_fau_issue_rqid) < RIDS);
  a_release_rqid_in_range :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_dp_release_valid |-> int'(sch_fau_dp_release_rqid) < RIDS);

  for (genvar k = 0; k < 4; k++) begin : g_leave
    a_leave_rqid_in_range :
    assert property (@(posedge clk) disable iff (!check_on)
        lv_valid[k] |-> int'(lv_rq[k]) < RIDS);
  end

  for (genvar k = 0; k < 6; k++) begin : g_check
    a_check_rqid_in_range :
    assert property (@(posedge clk) disable iff (!check_on)
        ck_valid[k] |-> int'(ck_rq[k]) < RIDS);
  end

  // Count the events of the cycle that name the same way twice
  int leave_clash;
  int leave_stray;
  int head_clash;

  always_comb begin
    leave_clash = 0;
    leave_stray = 0;
    head_clash  = 0;
    for (int i = 0; i < 4; i++) begin
      if (sch_fau_leave_valid[i] && !sch_fau_queue_valid[sch_fau_leave_way[i*WAY_W+:WAY_W]])
        leave_stray++;
      for (int j = i + 1; j < 4; j++) begin
        if (sch_fau_leave_valid[i] && sch_fau_leave_valid[j] &&
            (sch_fau_leave_way[i*WAY_W+:WAY_W] == sch_fau_leave_way[j*WAY_W+:WAY_W]))
          leave_clash++;
      end
    end
    for (int i = 0; i < 6; i++) begin
      for (int j = i + 1; j < 6; j++) begin
        if (sch_fau_head_set_valid[i] && sch_fau_head_set_valid[j] &&
            (sch_fau_head_set_way[i*WAY_W+:WAY_W] == sch_fau_head_set_way[j*WAY_W+:WAY_W]))
          head_clash++;
      end
    end
  end

  // Check a new entry starts an empty queue
  a_new_entry_empty0 :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_alloc_valid && sch_fau_alloc_new0) |-> ap_empty[0]);
  a_new_entry_empty1 :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_alloc_valid && sch_fau_alloc_pair && sch_fau_alloc_new1) |-> ap_empty[1]);

  // Check a pair names two ways
  a_pair_ways :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_alloc_valid && sch_fau_alloc_pair) |-> (sch_fau_alloc_way0 != sch_fau_alloc_way1));
  a_release_ways :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_release_valid && sch_fau_release_pair) |->
      (sch_fau_release_way0 != sch_fau_release_way1));

  // Check departures leave busy queues, at most one per way
  a_leave_queued :
  assert property (@(posedge clk) disable iff (!check_on) leave_stray == 0);
  a_leave_once :
  assert property (@(posedge clk) disable iff (!check_on) leave_clash == 0);

  // Check at most one new head per way and cycle
  a_head_once :
  assert property (@(posedge clk) disable iff (!check_on) head_clash == 0);

endmodule

module sch_fau_sched_way_checker #(
    parameter int LINES = 256,
    parameter int RIDS  = 160,
    parameter int WAY_W = $clog2(LINES),
    parameter int RQ_W  = $clog2(RIDS)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  sch_fau_issue_valid,
    input logic [      RQ_W-1:0] sch_fau_issue_rqid,
    input logic [     LINES-1:0] sch_fau_issue_ways,
    input logic [     LINES-1:0] sch_fau_issue_ways0,
    input logic [     LINES-1:0] sch_fau_issue_ways1,
    input logic                  sch_fau_wrback_valid,
    input logic [     LINES-1:0] sch_fau_wrback_ways,
    input logic                  sch_fau_release_valid,
    input logic [     WAY_W-1:0] sch_fau_release_way0,
    input logic [     LINES-1:0] sch_fau_queue_valid,
    input logic [LINES*RQ_W-1:0] sch_fau_queue_head,
    input logic [     LINES-1:0] sch_fau_queue_held,
    input logic [     LINES-1:0] sch_fau_queue_head_pair,
    input logic [     LINES-1:0] sch_fau_queue_blocked,
    input logic [     LINES-1:0] sch_fau_line_ok,
    input logic [     LINES-1:0] line_state_ok,
    input logic [     LINES-1:0] sch_fau_line_dirty,
    input logic [     LINES-1:0] sch_fau_no_writes,
    input logic [     LINES-1:0] sch_fau_wrback_pend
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

  // Mark the ways whose queue is headed by the issued request
  logic [LINES-1:0] heads_issue;

  always_comb begin
    for (int w = 0; w < LINES; w++) begin
      heads_issue[w] = sch_fau_queue_valid[w] && line_state_ok[w] &&
          (sch_fau_queue_head[w*RQ_W+:RQ_W] == sch_fau_issue_rqid);
    end
  end

  wire issue0_ok = $onehot(sch_fau_issue_ways0) && ((sch_fau_issue_ways0 & ~heads_issue) == '0);
  wire issue1_ok = $onehot(sch_fau_issue_ways1) && ((sch_fau_issue_ways1 & ~heads_issue) == '0);
  wire [LINES-1:0] wrback_fit = sch_fau_line_dirty & sch_fau_no_writes & ~sch_fau_wrback_pend;
  wire wrback_ok = $onehot(sch_fau_wrback_ways) && ((sch_fau_wrback_ways & ~wrback_fit) == '0);

  // Check an issued request heads the queues of its lines, which are usable
  a_issue_head0 :
  assert property (@(posedge clk) disable iff (!check_on) sch_fau_issue_valid |-> issue0_ok);
  a_issue_head1 :
  assert property (@(posedge clk) disable iff (!check_on) sch_fau_issue_valid |-> issue1_ok);
  a_issue_ways :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_issue_valid |-> (sch_fau_issue_ways == (sch_fau_issue_ways0 | sch_fau_issue_ways1)));
  a_issue_not_held :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_issue_valid |-> ((sch_fau_issue_ways & sch_fau_queue_held) == '0));

  // Check the registered line-ok flags equal the decode of the line states
  a_line_ok_flag :
  assert property (@(posedge clk) disable iff (!check_on) sch_fau_line_ok == line_state_ok);

  // Check a write-back takes a dirty line with no write in flight
  a_wrback_dirty :
  assert property (@(posedge clk) disable iff (!check_on) sch_fau_wrback_valid |-> wrback_ok);

  // Check a way is kept out of the pick only for a move or a two-line head
  a_blocked_reason :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_queue_blocked & ~sch_fau_queue_held &
       ~(sch_fau_queue_valid & sch_fau_queue_head_pair)) == '0);
  a_blocked_held :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_queue_held & ~sch_fau_queue_blocked) == '0);

  // Check a release frees a held queue
  a_release_held :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_release_valid |-> sch_fau_queue_held[sch_fau_release_way0]);

endmodule

bind sch_fau_sched_link sch_fau_sched_link_checker #(
    .LINES(LINES),
    .RIDS (RIDS)
) u_sch_fau_sched_link_checker (.*);
bind sch_fau_sched_way sch_fau_sched_way_checker #(
    .LINES(LINES),
    .RIDS (RIDS)
) u_sch_fau_sched_way_checker (.*);
