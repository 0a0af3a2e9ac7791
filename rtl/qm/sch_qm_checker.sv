// sch_qm assertions
module sch_qm_checker (
    input logic clk,
    input logic rst_n,

    input logic [ 15:0] sch_reg_q_enable,
    input logic [671:0] sch_reg_q_sqbase,
    input logic [ 79:0] sch_reg_q_sqlog2,
    input logic [ 79:0] sch_reg_q_cqlog2,

    input logic          sch_qm_mem_rd_valid,
    input logic          sch_mem_qm_rd_ready,
    input logic [  41:0] sch_qm_mem_rd_addr,
    input logic [   7:0] sch_qm_mem_rd_tag,
    input logic          sch_mem_qm_rdrsp_valid,
    input logic          sch_qm_mem_rdrsp_ready,
    input logic [   7:0] sch_mem_qm_rdrsp_tag,
    input logic          sch_qm_ctx_cmd_valid,
    input logic          sch_ctx_qm_cmd_ready,
    input logic [   3:0] sch_qm_ctx_cmd_queue,
    input logic [  15:0] sch_qm_ctx_cmd_sqslot,
    input logic [1023:0] sch_qm_ctx_cmd_cmd,
    input logic          sch_qm_cpl_ferr_valid,
    input logic          sch_cpl_qm_ferr_ready,
    input logic [   3:0] sch_qm_cpl_ferr_queue,
    input logic [  15:0] sch_qm_cpl_ferr_sqslot,
    input logic [   7:0] sch_qm_cpl_ferr_status,
    input logic          sch_qm_reg_err_valid,
    input logic [   7:0] sch_qm_reg_err_code,

    // Scheduler internals
    input logic [15:0] sched_init,
    input logic        sched_commit,
    input logic [ 3:0] sched_queue,
    input logic [ 2:0] sched_take,
    input logic [15:0] sched_sq_tail     [16],
    input logic [15:0] sched_fetch_ptr   [16],
    input logic [15:0] sched_cq_used     [16],
    input logic [ 5:0] sched_qres        [16],
    input logic [ 6:0] sched_buf_reserved,
    input logic        sched_alloc_valid,
    input logic [ 5:0] sched_free_entry,

    // Buffer internals
    input logic [63:0] buf_free,
    input logic [63:0] buf_arrived0,
    input logic [63:0] buf_arrived1,
    input logic [63:0] buf_fenced,
    input logic [63:0] buf_poisoned,
    input logic [63:0] buf_fail_half,
    input logic [15:0] buf_head_poisoned,
    input logic [15:0] buf_head_fail_half,
    input logic [ 3:0] buf_owner      [64],
    input logic [ 5:0] buf_count      [16],
    input logic [ 7:0] buf_outstanding[16],
    input logic [ 5:0] buf_scanned    [16],
    input logic [ 5:0] buf_unscanned  [16],
    input logic [15:0] buf_sqhead     [16],
    input logic [15:0] buf_issue_slot [16],
    input logic        buf_pick,
    input logic        buf_pick_issue,
    input logic [ 3:0] buf_pick_queue,
    input logic [ 5:0] buf_pick_entry,
    input logic        buf_pend,
    input logic        buf_spare_valid,
    input logic        buf_done_valid,
    input logic [ 3:0] buf_done_queue
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_qm_defs.vh"

  function automatic logic [15:0] ring_mask(input logic [4:0] log2);
    for (int b = 0; b < 16; b++) ring_mask[b] = (b < log2);
  endfunction

  function automatic logic [15:0] sq_mask(input logic [3:0] queue);
    return ring_mask(sch_reg_q_sqlog2[queue*5+:5]);
  endfunction

  function automatic logic [15:0] cq_mask(input logic [3:0] queue);
    return ring_mask(sch_reg_q_cqlog2[queue*5+:5]);
  endfunction

  // Start checking one edge after reset is first seen low
  // Reset is held low from time zero with no falling edge, so the first edge
  // still shows the start values of the flops.
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Keep every ready and valid low in reset

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !(
      sch_qm_mem_rd_valid || sch_qm_mem_rdrsp_ready || sch_qm_ctx_cmd_valid ||
      sch_qm_cpl_ferr_valid || sch_qm_reg_err_valid))
  else $error("sch_qm: ready or valid asserted in reset");

  // Handshakes hold until taken
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_qm_mem_rd_valid && !sch_mem_qm_rd_ready |=> sch_qm_mem_rd_valid && $stable(
      {sch_qm_mem_rd_addr, sch_qm_mem_rd_tag}
  ))
  else $error("sch_qm: line read dropped or changed before ready");

  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_qm_ctx_cmd_valid && !sch_ctx_qm_cmd_ready |=> sch_qm_ctx_cmd_valid && $stable(
      {sch_qm_ctx_cmd_queue, sch_qm_ctx_cmd_sqslot, sch_qm_ctx_cmd_cmd}
  ))
  else $error("sch_qm: command dropped or changed before ready");

  a_ferr_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_qm_cpl_ferr_valid && !sch_cpl_qm_ferr_ready |=> sch_qm_cpl_ferr_valid && $stable(
      {sch_qm_cpl_ferr_queue, sch_qm_cpl_ferr_sqslot, sch_qm_cpl_ferr_status}
  ))
  else $error("sch_qm: fetch error dropped or changed before ready");

  a_ferr_status :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_qm_cpl_ferr_valid |-> sch_qm_cpl_ferr_status == SCH_ST_FETCH_ERROR)
  else $error("sch_qm: fetch error status");

  a_err_code :
  assert property (@(posedge clk) disable iff (!check_on) sch_qm_reg_err_valid |->
      sch_qm_reg_err_code == SCH_ERR_FETCH_SLVERR || sch_qm_reg_err_code == SCH_ERR_FETCH_POISON)
  else $error("sch_qm: error log code");

  // Response space is held from issue
  a_rsp_ready :
  assert property (@(posedge clk) disable iff (!check_on) $past(
      rst_n
  ) && $past(
      sch_qm_mem_rdrsp_ready
  ) |-> sch_qm_mem_rdrsp_ready)
  else $error("sch_qm: response ready dropped");

  // Reads stay inside their own queue's SQ
  a_rd_in_ring :
  assert property (@(posedge clk) disable iff (!check_on) sch_qm_mem_rd_valid |-> !sch_qm_mem_rd_tag[7]
      && !buf_free[sch_qm_mem_rd_tag[6:1]] && ((sch_qm_mem_rd_addr &
      ~{25'd0, sq_mask(
      buf_owner[sch_qm_mem_rd_tag[6:1]]
  ), 1'b1}) == sch_reg_q_sqbase[buf_owner[sch_qm_mem_rd_tag[6:1]]*42+:42]))
  else $error("sch_qm: line read outside the SQ of its entry");

  // Each response lands in a held entry, once per half
  a_rsp_entry :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mem_qm_rdrsp_valid && sch_qm_mem_rdrsp_ready |-> !sch_mem_qm_rdrsp_tag[7] &&
      !buf_free[sch_mem_qm_rdrsp_tag[6:1]] && !(sch_mem_qm_rdrsp_tag[0] ?
      buf_arrived1[sch_mem_qm_rdrsp_tag[6:1]] : buf_arrived0[sch_mem_qm_rdrsp_tag[6:1]]))
  else $error("sch_qm: response for a free entry or a half already filled");

  // Entries are allocated free and released held
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!check_on)
      sched_alloc_valid |-> buf_free[sched_free_entry])
  else $error("sch_qm: allocation of an entry in use");

  a_release_held :
  assert property (@(posedge clk) disable iff (!check_on)
      buf_pick |-> !buf_free[buf_pick_entry] && buf_owner[buf_pick_entry] == buf_pick_queue &&
      buf_arrived0[buf_pick_entry] && buf_arrived1[buf_pick_entry] &&
      !(sched_alloc_valid && sched_free_entry == buf_pick_entry))
  else $error("sch_qm: release of an entry not held by the queue head");

  // Registered head flags agree with the entry picked
  a_head_flags :
  assert property (@(posedge clk) disable iff (!check_on)
      buf_pick |-> buf_head_poisoned[buf_pick_queue] == buf_poisoned[buf_pick_entry] &&
      buf_head_fail_half[buf_pick_queue] == buf_fail_half[buf_pick_entry])
  else $error("sch_qm: head failure flags of queue %0d are stale", buf_pick_queue);

  // Entry and reservation accounting
  logic [7:0] listed;
  logic [7:0] reserved_sum;

  always_comb begin
    listed = 8'd0;
    reserved_sum = 8'd0;
    for (int q = 0; q < 16; q++) begin
      listed += 8'(buf_count[q]);
      reserved_sum += 8'(sched_qres[q]);
    end
  end

  a_entries_conserved :
  assert property (@(posedge clk) disable iff (!check_on) 8'($countones(
      buf_free
  )) + listed == 8'(SCH_QM_BUF_CMDS))
  else $error("sch_qm: free and listed entries do not add up");

  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!check_on)
      sched_buf_reserved <= 7'(SCH_QM_BUF_CMDS) && 8'(sched_buf_reserved) == reserved_sum &&
      8'(sched_buf_reserved) >= listed)
  else $error("sch_qm: buffer reservations out of step");

  for (genvar g = 0; g < 16; g++) begin : g_queue
    a_share :
    assert property (@(posedge clk) disable iff (!check_on)
        sched_qres[g] <= 6'(SCH_QM_QUEUE_SHARE) && buf_count[g] <= sched_qres[g])
    else $error("sch_qm: queue %0d holds more than its share of the buffer", g);

    a_cq_bound :
    assert property (@(posedge clk) disable iff (!check_on)
        sch_reg_q_enable[g] && !sched_init[g] |-> sched_cq_used[g] <= cq_mask(
        4'(g)
    ))
    else $error("sch_qm: queue %0d reserved more CQ entries than it has", g);

    a_done_counted :
    assert property (@(posedge clk) disable iff (!check_on)
        buf_done_valid && buf_done_queue == g |-> buf_outstanding[g] != 0 ||
        (buf_pick_issue && buf_pick_queue == g))
    else $error("sch_qm: completion for queue %0d with no command outstanding", g);

    // Every listed command is either scanned or still unscanned
    a_scan_count :
    assert property (@(posedge clk) disable iff (!check_on)
        7'(buf_scanned[g]) + 7'(buf_unscanned[g]) == 7'(buf_count[g]))
    else $error("sch_qm: queue %0d scan counts out of step with its list", g);

    // SQ_HEAD runs ahead of the issue slot by the scanned commands
    a_sqhead_scan :
    assert property (@(posedge clk) disable iff (!check_on)
        sch_reg_q_enable[g] && !sched_init[g] |->
        buf_sqhead[g] == ((buf_issue_slot[g] + 16'(buf_scanned[g])) & sq_mask(4'(g))))
    else $error("sch_qm: queue %0d SQ_HEAD is not the issue slot plus the scanned commands", g);
  end

  // A fetch never takes more than the SQ, CQ, share and buffer allow
  a_fetch_size :
  assert property (@(posedge clk) disable iff (!check_on) sched_commit |-> sched_take <= 3'd4 &&
      16'(sched_take) <= ((sched_sq_tail[sched_queue] - sched_fetch_ptr[sched_queue]) &
      sq_mask(
      sched_queue
  )) && 16'(sched_take) <= 16'(4 - sched_fetch_ptr[sched_queue][1:0]) && 16'(sched_take) <= cq_mask(
      sched_queue
  ) - sched_cq_used[sched_queue] && 7'(sched_qres[sched_queue]) + 7'(sched_take) <=
      7'(SCH_QM_QUEUE_SHARE) && sched_buf_reserved + 7'(sched_take) <= 7'(SCH_QM_BUF_CMDS))
  else $error("sch_qm: fetch of %0d commands exceeds a limit", sched_take);

  // A fenced command waits for every earlier command of its queue
  a_fence :
  assert property (@(posedge clk) disable iff (!check_on)
      buf_pick_issue && buf_fenced[buf_pick_entry] |-> buf_outstanding[buf_pick_queue] == 0)
  else $error("sch_qm: fenced command issued with earlier commands outstanding");

  // The output FIFO never overflows
  a_out_room :
  assert property (@(posedge clk) disable iff (!check_on)
      buf_pend |-> !(sch_qm_ctx_cmd_valid && buf_spare_valid && !sch_ctx_qm_cmd_ready))
  else $error("sch_qm: command FIFO overflow");

  // Commands and fetch errors of a queue follow SQ order. Compare a fetch
  // error with the slots already taken from the buffer, because it can reach
  // sch_cpl before the commands ahead of it reach sch_ctx.
  logic [15:0] expect_slot[16];
  logic [15:0] picked_slot[16];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < 16; q++) begin
        expect_slot[q] <= 16'd0;
        picked_slot[q] <= 16'd0;
      end
    end else begin
      for (int q = 0; q < 16; q++) begin
        if (sched_init[q]) begin
          expect_slot[q] <= 16'd0;
        end else if (sch_qm_ctx_cmd_valid && sch_ctx_qm_cmd_ready && sch_qm_ctx_cmd_queue == 4'(q))
        begin
          expect_slot[q] <= (expect_slot[q] + 16'd1) & sq_mask(4'(q));
        end
        if (sched_init[q]) begin
          picked_slot[q] <= 16'd0;
        end else if (buf_pick_issue && buf_pick_queue == 4'(q)) begin
          picked_slot[q] <= (picked_slot[q] + 16'd1) & sq_mask(4'(q));
        end
      end
    end
  end

  a_sq_order :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_qm_ctx_cmd_valid && sch_ctx_qm_cmd_ready |->
      sch_qm_ctx_cmd_sqslot == expect_slot[sch_qm_ctx_cmd_queue])
  else $error("sch_qm: queue %0d command out of SQ order", sch_qm_ctx_cmd_queue);

  a_ferr_order :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_qm_cpl_ferr_valid |-> sch_qm_cpl_ferr_sqslot == picked_slot[sch_qm_cpl_ferr_queue])
  else $error("sch_qm: fetch error slot is not the next slot of queue %0d", sch_qm_cpl_ferr_queue);

endmodule

bind sch_qm sch_qm_checker u_sch_qm_checker (
    .*,
    .sched_init        (u_sched.sch_qm_init_w),
    .sched_commit      (u_sched.sch_qm_commit),
    .sched_queue       (u_sched.sch_qm_size_queue),
    .sched_take        (u_sched.sch_qm_take),
    .sched_sq_tail     (u_sched.sch_qm_sq_tail),
    .sched_fetch_ptr   (u_sched.sch_qm_fetch_ptr),
    .sched_cq_used     (u_sched.sch_qm_cq_used),
    .sched_qres        (u_sched.sch_qm_qres),
    .sched_buf_reserved(u_sched.sch_qm_buf_reserved),
    .sched_alloc_valid (u_sched.sch_qm_alloc_valid),
    .sched_free_entry  (u_sched.sch_qm_free_entry),
    .buf_free          (u_buf.sch_qm_free),
    .buf_arrived0      (u_buf.sch_qm_arrived0),
    .buf_arrived1      (u_buf.sch_qm_arrived1),
    .buf_fenced        (u_buf.sch_qm_fenced),
    .buf_poisoned      (u_buf.sch_qm_poisoned),
    .buf_fail_half     (u_buf.sch_qm_fail_half),
    .buf_head_poisoned (u_buf.sch_qm_head_poisoned),
    .buf_head_fail_half(u_buf.sch_qm_head_fail_half),
    .buf_owner         (u_buf.sch_qm_owner),
    .buf_count         (u_buf.sch_qm_count),
    .buf_outstanding   (u_buf.sch_qm_outstanding),
    .buf_scanned       (u_buf.sch_qm_scanned),
    .buf_unscanned     (u_buf.sch_qm_unscanned),
    .buf_sqhead        (u_buf.sch_qm_sqhead),
    .buf_issue_slot    (u_buf.sch_qm_issue_slot),
    .buf_pick          (u_buf.sch_qm_pick),
    .buf_pick_issue    (u_buf.sch_qm_pick_issue),
    .buf_pick_queue    (u_buf.sch_qm_pick_queue),
    .buf_pick_entry    (u_buf.sch_qm_pick_entry),
    .buf_pend          (u_buf.sch_qm_pend),
    .buf_spare_valid   (u_buf.sch_qm_spare_valid),
    .buf_done_valid    (u_buf.sch_qm_done_valid),
    .buf_done_queue    (u_buf.sch_qm_done_queue)
);
