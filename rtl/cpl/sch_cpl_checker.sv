// sch_cpl assertions
module sch_cpl_checker (
    input logic clk,
    input logic rst_n,

    input logic        sch_ctx_cpl_done_valid,
    input logic        sch_cpl_ctx_done_ready,
    input logic [ 3:0] sch_ctx_cpl_done_queue,
    input logic [15:0] sch_ctx_cpl_done_sqslot,
    input logic [31:0] sch_ctx_cpl_done_cmdid,
    input logic [ 7:0] sch_ctx_cpl_done_status,
    input logic [63:0] sch_ctx_cpl_done_result,

    input logic        sch_qm_cpl_ferr_valid,
    input logic        sch_cpl_qm_ferr_ready,
    input logic [ 3:0] sch_qm_cpl_ferr_queue,
    input logic [15:0] sch_qm_cpl_ferr_sqslot,
    input logic        sch_cpl_qm_done_valid,
    input logic [ 3:0] sch_cpl_qm_done_queue,
    input logic [15:0] sch_cpl_qm_cqerr,
    input logic [15:0] sch_qm_cpl_q_idle,

    input logic [ 15:0] sch_reg_q_enable,
    input logic [ 79:0] sch_reg_q_cqlog2,
    input logic         sch_reg_cpl_cqhead_valid,
    input logic [  3:0] sch_reg_cpl_cqhead_queue,
    input logic [ 15:0] sch_reg_cpl_event_irq,
    input logic [255:0] sch_cpl_reg_q_cqtail,
    input logic [ 15:0] sch_cpl_reg_q_idle,
    input logic [ 15:0] sch_cpl_reg_q_cqerr,

    input logic       sch_cpl_reg_stat_valid,
    input logic       sch_cpl_reg_err_valid,
    input logic [7:0] sch_cpl_reg_err_code,

    input logic         sch_cpl_mem_wr_valid,
    input logic         sch_mem_cpl_wr_ready,
    input logic [ 41:0] sch_cpl_mem_wr_addr,
    input logic [511:0] sch_cpl_mem_wr_data,
    input logic [ 63:0] sch_cpl_mem_wr_strb,
    input logic [  7:0] sch_cpl_mem_wr_tag,
    input logic         sch_mem_cpl_wrrsp_valid,
    input logic         sch_cpl_mem_wrrsp_ready,
    input logic [  7:0] sch_mem_cpl_wrrsp_tag,
    input logic [  1:0] sch_mem_cpl_wrrsp_err,

    input logic [15:0] irq,

    // Internal streams
    input logic sch_cpl_run,
    input logic sch_cpl_job_valid,
    input logic sch_cpl_job_ready,
    input logic sch_cpl_jobq_valid,
    input logic sch_cpl_jobq_take,
    input logic sch_cpl_issue_valid,
    input logic sch_cpl_ack_valid,

    input logic       sch_cpl_stage_wen,
    input logic [1:0] sch_cpl_stage_pos,
    input logic [4:0] sch_cpl_stage_addr,
    input logic [3:0] sch_cpl_stage_ren,
    input logic [4:0] sch_cpl_stage_raddr
);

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

  `include "sch_defs.vh"

  wire done_take = sch_ctx_cpl_done_valid && sch_cpl_ctx_done_ready;
  wire ferr_take = sch_qm_cpl_ferr_valid && sch_cpl_qm_ferr_ready;
  wire wr_take = sch_cpl_mem_wr_valid && sch_mem_cpl_wr_ready;
  wire wrrsp_take = sch_mem_cpl_wrrsp_valid && sch_cpl_mem_wrrsp_ready;

  // Model the tags and per-queue commands in flight
  logic [255:0] tag_open;
  int unsigned queue_open[16];
  int unsigned slverr_seen;
  int unsigned err_records;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_open <= '0;
      slverr_seen <= 0;
      err_records <= 0;
      for (int q = 0; q < 16; q++) begin
        queue_open[q] <= 0;
      end
    end else begin
      if (wr_take) begin
        tag_open[sch_cpl_mem_wr_tag] <= 1'b1;
      end
      if (wrrsp_take) begin
        tag_open[sch_mem_cpl_wrrsp_tag] <= 1'b0;
      end
      for (int q = 0; q < 16; q++) begin
        queue_open[q] <= queue_open[q]
            + (done_take && (sch_ctx_cpl_done_queue == 4'(q)))
            - (sch_cpl_qm_done_valid && (sch_cpl_qm_done_queue == 4'(q)));
      end
      slverr_seen <= slverr_seen + (wrrsp_take && (sch_mem_cpl_wrrsp_err != 2'd0));
      err_records <= err_records + sch_cpl_reg_err_valid;
    end
  end

  // Check nothing is offered or accepted during reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_seen |->
      !(sch_cpl_ctx_done_ready || sch_cpl_qm_ferr_ready || sch_cpl_mem_wrrsp_ready ||
        sch_cpl_mem_wr_valid || sch_cpl_qm_done_valid ||
        sch_cpl_reg_stat_valid || sch_cpl_reg_err_valid) && (irq == 16'd0));

  // Check the neighbours hold their requests
  a_done_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_ctx_cpl_done_valid && !sch_cpl_ctx_done_ready) |=>
      (sch_ctx_cpl_done_valid && $stable(
      {sch_ctx_cpl_done_queue, sch_ctx_cpl_done_sqslot,
       sch_ctx_cpl_done_cmdid, sch_ctx_cpl_done_status, sch_ctx_cpl_done_result}
  )));
  a_ferr_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_qm_cpl_ferr_valid && !sch_cpl_qm_ferr_ready) |=>
      (sch_qm_cpl_ferr_valid && $stable(
      {sch_qm_cpl_ferr_queue, sch_qm_cpl_ferr_sqslot}
  )));

  // Check the line write holds until taken and has whole entries
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_cpl_mem_wr_valid && !sch_mem_cpl_wr_ready) |=>
      (sch_cpl_mem_wr_valid && $stable(
      {sch_cpl_mem_wr_addr, sch_cpl_mem_wr_data, sch_cpl_mem_wr_strb, sch_cpl_mem_wr_tag}
  )));
  a_wr_strb_entries :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cpl_mem_wr_valid |-> (sch_cpl_mem_wr_strb != 64'd0) &&
      ((sch_cpl_mem_wr_strb[15:0] == 16'h0000) || (sch_cpl_mem_wr_strb[15:0] == 16'hFFFF)) &&
      ((sch_cpl_mem_wr_strb[31:16] == 16'h0000) || (sch_cpl_mem_wr_strb[31:16] == 16'hFFFF)) &&
      ((sch_cpl_mem_wr_strb[47:32] == 16'h0000) || (sch_cpl_mem_wr_strb[47:32] == 16'hFFFF)) &&
      ((sch_cpl_mem_wr_strb[63:48] == 16'h0000) || (sch_cpl_mem_wr_strb[63:48] == 16'hFFFF)));

  // Check each write tag is used once at a time and answered once
  a_wr_tag_free :
  assert property (@(posedge clk) disable iff (!check_on) wr_take |-> !tag_open[sch_cpl_mem_wr_tag]);
  a_wrrsp_tag_open :
  assert property (@(posedge clk) disable iff (!check_on)
      wrrsp_take |-> tag_open[sch_mem_cpl_wrrsp_tag]);

  // Check each finished command is counted done once, after it arrived
  a_done_queue_open :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cpl_qm_done_valid |-> (queue_open[sch_cpl_qm_done_queue] > 0));

  // Check one statistics event per accepted operation
  a_stat_follows_done :
  assert property (@(posedge clk) disable iff (!check_on) done_take |=> sch_cpl_reg_stat_valid);
  a_stat_only_after_done :
  assert property (@(posedge clk) disable iff (!check_on) sch_cpl_reg_stat_valid |-> $past(done_take));

  // Check one source is offered a ready at a time, a fetch error first
  a_one_source :
  assert property (@(posedge clk) disable iff (!check_on)
      !(sch_cpl_ctx_done_ready && sch_cpl_qm_ferr_ready));
  a_one_take :
  assert property (@(posedge clk) disable iff (!check_on) !(done_take && ferr_take));
  a_ferr_first :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_qm_cpl_ferr_valid && !sch_cpl_qm_ferr_ready) |=> !sch_cpl_ctx_done_ready);

  // Check error records follow write errors only
  a_err_code :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cpl_reg_err_valid |-> (sch_cpl_reg_err_code == SCH_ERR_CQ_SLVERR));
  a_err_counted :
  assert property (@(posedge clk) disable iff (!check_on) err_records <= slverr_seen);
  a_cqerr_copy :
  assert property (@(posedge clk) disable iff (!check_on) sch_cpl_qm_cqerr == sch_cpl_reg_q_cqerr);

  // Check the job FIFO is never pushed when full and the writer keeps order
  a_job_room :
  assert property (@(posedge clk) disable iff (!check_on) sch_cpl_job_valid |-> sch_cpl_job_ready);
  a_issue_is_take :
  assert property (@(posedge clk) disable iff (!check_on) sch_cpl_issue_valid == sch_cpl_jobq_take);
  a_take_has_job :
  assert property (@(posedge clk) disable iff (!check_on) sch_cpl_jobq_take |-> sch_cpl_jobq_valid);
  a_run_before_ready :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_cpl_ctx_done_ready || sch_cpl_qm_ferr_ready || sch_cpl_mem_wrrsp_ready) |-> sch_cpl_run);

  // Check no staging bank is read and written at one word
  // The intake holds an entry until the job that reads its slot has issued, so
  // the value that the RAM gives for such a read never matters.
  a_stage_no_collision :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cpl_stage_wen && sch_cpl_stage_ren[sch_cpl_stage_pos] |->
      sch_cpl_stage_addr != sch_cpl_stage_raddr);

  // Check an idle unit has nothing left in memory
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!check_on)
      (&sch_cpl_reg_q_idle) |-> (tag_open == '0) && !sch_cpl_mem_wr_valid && !sch_cpl_ack_valid);

  // Check tails stay inside their rings and doorbells clear interrupts
  for (genvar q = 0; q < 16; q++) begin : g_queue
    a_tail_in_ring :
    assert property (@(posedge clk) disable iff (!check_on) sch_reg_q_enable[q] && $past(
        sch_reg_q_enable[q]
    ) && $past(
        sch_reg_q_enable[q], 2
    ) |-> ((sch_cpl_reg_q_cqtail[q*16+:16] >> sch_reg_q_cqlog2[q*5+:5]) == 16'd0));
    a_doorbell_clears :
    assert property (@(posedge clk) disable iff (!check_on)
        (sch_reg_cpl_cqhead_valid && (sch_reg_cpl_cqhead_queue == q)) |->
        ##3 (!irq[q] || $past(
        sch_reg_cpl_event_irq[q]
    )));
  end

endmodule

bind sch_cpl sch_cpl_checker u_sch_cpl_checker (.*);

// Intake assertions
module sch_cpl_intake_checker (
    input logic clk,
    input logic rst_n,
    input logic sch_cpl_head_take,
    input logic sch_cpl_head_ferr,
    input logic [3:0] sch_cpl_head_queue,
    input logic sch_cpl_head_last,
    input logic sch_cpl_qm_done_valid,
    input logic [3:0] sch_cpl_qm_done_queue,
    input logic [15:0] sch_qm_cpl_q_idle,
    input logic sch_cpl_job_valid,
    input logic sch_cpl_job_ready,
    input logic [3:0] sch_cpl_job_mask,
    input logic [3:0] sch_cpl_job_queue,
    input logic sch_cpl_line_job,
    input logic sch_cpl_timer_found,
    input logic [3:0] sch_cpl_pending[16],
    input logic [7:0] sch_cpl_line_timer[16]
);

  // Start checking one edge after reset is first seen low
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Check a command is counted done exactly when its entry is staged
  a_done_on_stage :
  assert property (@(posedge clk) disable iff (!check_on)
      ##1 sch_cpl_qm_done_valid == $past(sch_cpl_head_take && !sch_cpl_head_ferr));
  a_done_queue :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cpl_qm_done_valid |-> sch_cpl_qm_done_queue == $past(sch_cpl_head_queue));

  // Check a line is written when its fourth entry is staged
  a_full_line_job :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_cpl_head_take && sch_cpl_head_last) |->
      sch_cpl_job_valid && sch_cpl_line_job && (sch_cpl_job_queue == sch_cpl_head_queue));

  // Check a partial line goes only for a timed-out queue or one with no
  // fetched command left without its entry
  a_partial_reason :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_cpl_job_valid && !sch_cpl_line_job) |->
      (sch_cpl_line_timer[sch_cpl_job_queue] == 8'hFF) || sch_qm_cpl_q_idle[sch_cpl_job_queue]);

  // Check a line that is due is not kept waiting while a job can be queued
  for (genvar q = 0; q < 16; q++) begin : g_due
    a_due_flushed :
    assert property (@(posedge clk) disable iff (!check_on)
        ((sch_cpl_pending[q] != 4'd0) && ((sch_cpl_line_timer[q] == 8'hFF) || sch_qm_cpl_q_idle[q]) &&
         sch_cpl_job_ready) |-> sch_cpl_job_valid);
    a_timer_bound :
    assert property (@(posedge clk) disable iff (!check_on)
        (sch_cpl_pending[q] == 4'd0) |-> (sch_cpl_line_timer[q] == 8'd0));
  end

  // Check every job carries at least one entry
  a_job_mask :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cpl_job_valid |-> (sch_cpl_job_mask != 4'd0));

endmodule

// Line writer assertions
module sch_cpl_write_checker (
    input logic clk,
    input logic rst_n,
    input logic [255:0] sch_cpl_tag_busy,
    input logic sch_cpl_rd_valid_s1,
    input logic [7:0] sch_cpl_rd_tag_s1,
    input logic [3:0] sch_cpl_rd_mask_s1,
    input logic sch_cpl_mem_wr_valid,
    input logic [7:0] sch_cpl_mem_wr_tag,
    input logic sch_cpl_rsp_valid_s1,
    input logic [7:0] sch_cpl_rsp_tag_s1,
    input logic sch_cpl_issue,
    input logic [3:0] sch_cpl_job_mask
);

  // Start checking one edge after reset is first seen low
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Check every write in the pipeline or in memory holds its tag
  a_read_tag_busy :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cpl_rd_valid_s1 |-> sch_cpl_tag_busy[sch_cpl_rd_tag_s1]);
  a_write_tag_busy :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cpl_mem_wr_valid |-> sch_cpl_tag_busy[sch_cpl_mem_wr_tag]);
  a_ack_tag_busy :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cpl_rsp_valid_s1 |-> sch_cpl_tag_busy[sch_cpl_rsp_tag_s1]);

  // Check every job and line carries at least one entry
  a_job_not_empty :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cpl_issue |-> (sch_cpl_job_mask != 4'd0));
  a_line_not_empty :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cpl_rd_valid_s1 |-> (sch_cpl_rd_mask_s1 != 4'd0));

endmodule

bind sch_cpl_intake sch_cpl_intake_checker u_sch_cpl_intake_checker (.*);
bind sch_cpl_write sch_cpl_write_checker u_sch_cpl_write_checker (.*);

// Interrupt coalescing covers
module sch_cpl_irq_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] sch_cpl_enable_rise,
    input logic [127:0] sch_reg_q_coal_count,
    input logic [255:0] sch_reg_q_coal_timer,
    input logic        sch_cpl_db_valid_s1,
    input logic [3:0]  sch_cpl_db_queue_s1,
    input logic [17:0] sch_cpl_pending[16],
    input logic [15:0] sch_cpl_wait_time[16],
    input logic [15:0] sch_cpl_raised
);

  // Start checking one edge after reset is first seen low
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Find the condition that raises each queue's interrupt, the count first
  logic [15:0] by_count;
  logic [15:0] by_timer;

  always_comb begin
    for (int q = 0; q < 16; q++) begin
      logic above_zero;
      logic count_met;
      logic timer_met;
      logic quiet;
      above_zero = !sch_cpl_pending[q][17] && (sch_cpl_pending[q] != '0);
      count_met = (sch_reg_q_coal_count[q*8+:8] != '0) &&
          (sch_cpl_pending[q] >= {10'b0, sch_reg_q_coal_count[q*8+:8]});
      timer_met = (sch_reg_q_coal_timer[q*16+:16] != '0) &&
          (sch_cpl_wait_time[q] >= sch_reg_q_coal_timer[q*16+:16]);
      quiet = !sch_cpl_raised[q] && !sch_cpl_enable_rise[q] &&
          !(sch_cpl_db_valid_s1 && sch_cpl_db_queue_s1 == 4'(q));
      by_count[q] = quiet && above_zero && count_met;
      by_timer[q] = quiet && above_zero && !count_met && timer_met;
    end
  end

  c_irq_by_count :
  cover property (@(posedge clk) disable iff (!check_on) by_count != '0);
  c_irq_by_timer :
  cover property (@(posedge clk) disable iff (!check_on) by_timer != '0);

endmodule

bind sch_cpl_irq sch_cpl_irq_checker u_sch_cpl_irq_checker (.*);
