// Far-atomic unit scheduler
module sch_fau_sched #(
    parameter integer LINES = 256,
    parameter integer RIDS  = 160
) (
    clk,
    rst_n,
    sch_fau_alloc_valid,
    sch_fau_alloc_rqid,
    sch_fau_alloc_pair,
    sch_fau_alloc_move,
    sch_fau_alloc_full,
    sch_fau_alloc_way0,
    sch_fau_alloc_way1,
    sch_fau_alloc_hit0,
    sch_fau_alloc_hit1,
    sch_fau_alloc_new0,
    sch_fau_alloc_new1,
    sch_fau_alloc_line0,
    sch_fau_alloc_line1,
    sch_fau_sched_rs_ren,
    sch_fau_sched_rs_rqid,
    sch_fau_alloc_rs_src,
    sch_fau_alloc_rs_rid,
    sch_fau_alloc_rs_op,
    sch_fau_alloc_rs_line0,
    sch_fau_alloc_rs_line1,
    sch_fau_alloc_rs_pair,
    sch_fau_alloc_rs_off0,
    sch_fau_alloc_rs_off1,
    sch_fau_alloc_rs_wide,
    sch_fau_alloc_rs_opa,
    sch_fau_alloc_rs_opb,
    sch_fau_alloc_rs_wdata,
    sch_fau_alloc_rs_wstrb,
    sch_fau_sched_tag_way,
    sch_fau_alloc_tag_line,
    sch_fau_sched_busy,
    sch_fau_sched_issue_leave0_valid,
    sch_fau_sched_issue_leave0_way,
    sch_fau_sched_issue_leave1_valid,
    sch_fau_sched_issue_leave1_way,
    sch_fau_sched_release_leave0_valid,
    sch_fau_sched_release_leave0_way,
    sch_fau_sched_release_leave1_valid,
    sch_fau_sched_release_leave1_way,
    sch_fau_sched_rqfree0_valid,
    sch_fau_sched_rqfree0_rqid,
    sch_fau_sched_rqfree1_valid,
    sch_fau_sched_rqfree1_rqid,
    sch_fau_exec_valid,
    sch_fau_dp_exec_ready,
    sch_fau_exec_rqid,
    sch_fau_exec_src,
    sch_fau_exec_rid,
    sch_fau_exec_op,
    sch_fau_exec_line0,
    sch_fau_exec_line1,
    sch_fau_exec_way0,
    sch_fau_exec_way1,
    sch_fau_exec_pair,
    sch_fau_exec_off0,
    sch_fau_exec_off1,
    sch_fau_exec_wide,
    sch_fau_exec_opa,
    sch_fau_exec_opb,
    sch_fau_exec_wdata,
    sch_fau_exec_wstrb,
    sch_fau_exec_err,
    sch_fau_exec_line_err,
    sch_fau_mem_rd_valid,
    sch_mem_fau_rd_ready,
    sch_fau_mem_rd_addr,
    sch_fau_mem_rd_tag,
    sch_mem_fau_rdrsp_valid,
    sch_fau_mem_rdrsp_ready,
    sch_mem_fau_rdrsp_tag,
    sch_mem_fau_rdrsp_data,
    sch_mem_fau_rdrsp_err,
    sch_fau_fill_valid,
    sch_fau_dp_fill_ready,
    sch_fau_fill_way,
    sch_fau_fill_data,
    sch_fau_dp_fill_done_valid,
    sch_fau_dp_fill_done_way,
    sch_fau_dp_wrpost_valid,
    sch_fau_dp_wrpost_way,
    sch_fau_dp_wrack_valid,
    sch_fau_dp_wrack_way,
    sch_fau_dp_wrack_err,
    sch_fau_dp_release_valid,
    sch_fau_dp_release_rqid,
    sch_fau_maint_flush_start,
    sch_fau_sched_flush_busy,
    sch_fau_sched_err_valid,
    sch_fau_sched_err_code,
    sch_fau_sched_err_info,
    sch_fau_sched_log_busy,
    sch_fau_sched_err_ready
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer WAYS = LINES;
  localparam integer WAY_W = $clog2(LINES);
  localparam integer RQ_W = $clog2(RIDS);
  localparam integer LEAVES = 4;
  localparam integer HEADSETS = 6;
  localparam integer HEAD_W = RQ_W + 3 + 2 * WAY_W;

  input wire clk;
  input wire rst_n;

  // Accepted requests from allocation
  input wire sch_fau_alloc_valid;
  input wire [RQ_W-1:0] sch_fau_alloc_rqid;
  input wire sch_fau_alloc_pair;
  input wire sch_fau_alloc_move;
  input wire sch_fau_alloc_full;
  input wire [WAY_W-1:0] sch_fau_alloc_way0;
  input wire [WAY_W-1:0] sch_fau_alloc_way1;
  input wire sch_fau_alloc_hit0;
  input wire sch_fau_alloc_hit1;
  input wire sch_fau_alloc_new0;
  input wire sch_fau_alloc_new1;
  // Lines are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SCH_LINE_W-1:0] sch_fau_alloc_line0;
  input wire [SCH_LINE_W-1:0] sch_fau_alloc_line1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Request store read port
  output wire sch_fau_sched_rs_ren;
  output wire [RQ_W-1:0] sch_fau_sched_rs_rqid;
  input wire [1:0] sch_fau_alloc_rs_src;
  input wire [SCH_FAU_RID_W-1:0] sch_fau_alloc_rs_rid;
  input wire [SCH_UOP_W-1:0] sch_fau_alloc_rs_op;
  input wire [SCH_LINE_W-1:0] sch_fau_alloc_rs_line0;
  input wire [SCH_LINE_W-1:0] sch_fau_alloc_rs_line1;
  input wire sch_fau_alloc_rs_pair;
  input wire [2:0] sch_fau_alloc_rs_off0;
  input wire [2:0] sch_fau_alloc_rs_off1;
  input wire sch_fau_alloc_rs_wide;
  input wire [SCH_SLOTDATA_W-1:0] sch_fau_alloc_rs_opa;
  input wire [SCH_SLOTDATA_W-1:0] sch_fau_alloc_rs_opb;
  input wire [SCH_DATA_W-1:0] sch_fau_alloc_rs_wdata;
  input wire [SCH_STRB_W-1:0] sch_fau_alloc_rs_wstrb;

  // Tag read port
  output wire [WAY_W-1:0] sch_fau_sched_tag_way;
  input wire [SCH_LINE_W-1:0] sch_fau_alloc_tag_line;

  // Way state and queue departures to allocation
  output reg [LINES-1:0] sch_fau_sched_busy;
  output reg sch_fau_sched_issue_leave0_valid;
  output reg [WAY_W-1:0] sch_fau_sched_issue_leave0_way;
  output reg sch_fau_sched_issue_leave1_valid;
  output reg [WAY_W-1:0] sch_fau_sched_issue_leave1_way;
  output reg sch_fau_sched_release_leave0_valid;
  output reg [WAY_W-1:0] sch_fau_sched_release_leave0_way;
  output reg sch_fau_sched_release_leave1_valid;
  output reg [WAY_W-1:0] sch_fau_sched_release_leave1_way;
  output reg sch_fau_sched_rqfree0_valid;
  output reg [RQ_W-1:0] sch_fau_sched_rqfree0_rqid;
  output reg sch_fau_sched_rqfree1_valid;
  output reg [RQ_W-1:0] sch_fau_sched_rqfree1_rqid;

  // Issue to the datapath
  output reg sch_fau_exec_valid;
  input wire sch_fau_dp_exec_ready;
  output reg [RQ_W-1:0] sch_fau_exec_rqid;
  output wire [1:0] sch_fau_exec_src;
  output wire [SCH_FAU_RID_W-1:0] sch_fau_exec_rid;
  output wire [SCH_UOP_W-1:0] sch_fau_exec_op;
  output wire [SCH_LINE_W-1:0] sch_fau_exec_line0;
  output wire [SCH_LINE_W-1:0] sch_fau_exec_line1;
  output reg [WAY_W-1:0] sch_fau_exec_way0;
  output reg [WAY_W-1:0] sch_fau_exec_way1;
  output wire sch_fau_exec_pair;
  output wire [2:0] sch_fau_exec_off0;
  output wire [2:0] sch_fau_exec_off1;
  output wire sch_fau_exec_wide;
  output wire [SCH_SLOTDATA_W-1:0] sch_fau_exec_opa;
  output wire [SCH_SLOTDATA_W-1:0] sch_fau_exec_opb;
  output wire [SCH_DATA_W-1:0] sch_fau_exec_wdata;
  output wire [SCH_STRB_W-1:0] sch_fau_exec_wstrb;
  output reg [SCH_MEM_ERR_W-1:0] sch_fau_exec_err;
  output reg [2*SCH_MEM_ERR_W-1:0] sch_fau_exec_line_err;

  // Fill reads
  output wire sch_fau_mem_rd_valid;
  input wire sch_mem_fau_rd_ready;
  output wire [SCH_LINE_W-1:0] sch_fau_mem_rd_addr;
  output wire [SCH_MEM_TAG_W-1:0] sch_fau_mem_rd_tag;
  input wire sch_mem_fau_rdrsp_valid;
  output wire sch_fau_mem_rdrsp_ready;
  input wire [SCH_MEM_TAG_W-1:0] sch_mem_fau_rdrsp_tag;
  input wire [SCH_DATA_W-1:0] sch_mem_fau_rdrsp_data;
  input wire [SCH_MEM_ERR_W-1:0] sch_mem_fau_rdrsp_err;

  // Fill data to the buffer
  output wire sch_fau_fill_valid;
  input wire sch_fau_dp_fill_ready;
  output wire [WAY_W-1:0] sch_fau_fill_way;
  output wire [SCH_DATA_W-1:0] sch_fau_fill_data;

  // Datapath events
  input wire sch_fau_dp_fill_done_valid;
  input wire [WAY_W-1:0] sch_fau_dp_fill_done_way;
  input wire sch_fau_dp_wrpost_valid;
  input wire [WAY_W-1:0] sch_fau_dp_wrpost_way;
  input wire sch_fau_dp_wrack_valid;
  input wire [WAY_W-1:0] sch_fau_dp_wrack_way;
  input wire sch_fau_dp_wrack_err;
  input wire sch_fau_dp_release_valid;
  input wire [RQ_W-1:0] sch_fau_dp_release_rqid;

  // Flush accounting
  input wire sch_fau_maint_flush_start;
  output wire sch_fau_sched_flush_busy;

  // Error log
  output wire sch_fau_sched_err_valid;
  output wire [SCH_ERR_CODE_W-1:0] sch_fau_sched_err_code;
  output wire [SCH_ERR_INFO_W-1:0] sch_fau_sched_err_info;
  output wire sch_fau_sched_log_busy;
  input wire sch_fau_sched_err_ready;

  function [WAYS-1:0] way_bit;
    input [WAY_W-1:0] index;
    begin
      way_bit = {{(WAYS - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // Per-way queues, line and write state
  wire [WAYS-1:0] q_valid;
  wire [WAYS*RQ_W-1:0] q_head_flat;
  wire [WAYS*RQ_W-1:0] q_tail_flat;
  wire [WAYS-1:0] q_tail_slot;
  wire [WAYS-1:0] q_ready_head;
  wire [WAYS-1:0] q_held;
  wire [WAYS-1:0] q_head_pair;
  wire [WAYS-1:0] q_head_move;
  wire [WAYS-1:0] q_head_full;
  wire [WAYS*WAY_W-1:0] q_head_way0_flat;
  wire [WAYS*WAY_W-1:0] q_head_way1_flat;
  wire [WAYS-1:0] q_blocked;
  wire [WAYS*SCH_MEM_ERR_W-1:0] fail_err_flat;
  wire [WAYS-1:0] fill_pend;
  wire [WAYS-1:0] dirty;
  wire [WAYS-1:0] wrback_pend;
  wire [WAYS*2-1:0] log_code_flat;
  wire [WAYS-1:0] log_pend;
  wire [WAYS-1:0] line_ok;
  wire [WAYS-1:0] no_writes;
  wire [WAYS-1:0] failed;
  wire [WAYS-1:0] guarded;
  wire [WAYS-1:0] way_busy;
  wire flush_pending;

  // Issue pipeline
  reg s1_valid;
  reg s1_wrback;
  reg [WAY_W-1:0] s1_way;
  // The partner number is read only by the bound checker, beside its mask
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WAY_W-1:0] s1_partner;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [RQ_W-1:0] s1_rq;
  reg s1_pair;
  reg s1_move;
  reg s1_full;
  reg [WAY_W-1:0] s1_way0;
  reg [WAY_W-1:0] s1_way1;
  reg [WAYS-1:0] s1_gap;
  reg s2_valid;
  reg s2_wrback;
  reg s2_move;
  reg [RQ_W-1:0] s2_rq;
  reg [WAY_W-1:0] s2_way0;
  reg [WAY_W-1:0] s2_way1;
  reg [SCH_MEM_ERR_W-1:0] s2_err;
  reg [2*SCH_MEM_ERR_W-1:0] s2_line_err;
  reg [WAY_W-1:0] pick_last;

  // Ways too recently issued for another read-modify-write
  // The masks of the ways in flight are registered beside the stage registers
  // and not decoded from their way numbers, to keep the decode off the pick.
  reg [WAYS-1:0] s1_ways;
  reg [WAYS-1:0] s2_ways;
  reg [WAYS-1:0] issued_ways;
  wire [WAYS-1:0] gap_mask = s1_ways | s2_ways | issued_ways;

  // One-hot copies of the stage-one way numbers
  // Each is loaded with the decode of the number it copies, so the ways act on
  // a bit of their own and no decode of a stage-one number sits in front of
  // the way state. The scheduler checker asserts that each copy matches.
  reg [WAYS-1:0] s1_way_mask;
  reg [WAYS-1:0] s1_partner_mask;
  reg [WAYS-1:0] s1_way0_mask;
  reg [WAYS-1:0] s1_way1_mask;

  // Pick stage
  // A move step starts only on lines with no write in flight and none owed, so
  // a reset after its copy is acknowledged can never leave two different
  // copies of the victim in card memory
  wire [WAYS-1:0] move_blocked = q_head_move & (~no_writes | dirty);
  wire [WAYS-1:0] candidates = q_valid & q_ready_head & ~q_blocked & line_ok & ~gap_mask &
      ~move_blocked;
  // One write-back at a time, because its line comes from the shared tag port
  wire wrback_busy = (s1_valid && s1_wrback) || (s2_valid && s2_wrback);
  wire [WAYS-1:0] wrback_candidates = (dirty & ~wrback_pend & no_writes & ~guarded & ~gap_mask &
      ~q_held) & {WAYS{!wrback_busy}};
  wire [WAYS*HEAD_W-1:0] heads;
  wire pick_valid;
  wire pick_wrback;
  wire [WAY_W-1:0] pick_way;
  wire [HEAD_W-1:0] pick_head;

  sch_fau_sched_pick #(
      .LINES(LINES),
      .RIDS (RIDS)
  ) u_pick (
      .sch_fau_pick_candidates(candidates),
      .sch_fau_pick_wrbacks   (wrback_candidates),
      .sch_fau_pick_last      (pick_last),
      .sch_fau_pick_heads     (heads),
      .sch_fau_pick_valid     (pick_valid),
      .sch_fau_pick_wrback    (pick_wrback),
      .sch_fau_pick_way       (pick_way),
      .sch_fau_pick_head      (pick_head)
  );

  // Split the picked head
  wire [RQ_W-1:0] pick_rq = pick_head[HEAD_W-1-:RQ_W];
  wire pick_pair = pick_head[2*WAY_W+2];
  wire pick_move = pick_head[2*WAY_W+1];
  wire pick_full = pick_head[2*WAY_W];
  wire [WAY_W-1:0] pick_way0 = pick_head[WAY_W+:WAY_W];
  wire [WAY_W-1:0] pick_way1 = pick_head[0+:WAY_W];

  // Build the table of queue heads
  genvar gw;
  generate
    for (gw = 0; gw < WAYS; gw = gw + 1) begin : gen_heads
      assign heads[gw*HEAD_W+:HEAD_W] = {
        q_head_flat[gw*RQ_W+:RQ_W],
        q_head_pair[gw],
        q_head_move[gw],
        q_head_full[gw],
        q_head_way0_flat[gw*WAY_W+:WAY_W],
        q_head_way1_flat[gw*WAY_W+:WAY_W]
      };
    end
  endgenerate

  wire s2_free = !s2_valid || sch_fau_dp_exec_ready;
  wire [RQ_W-1:0] r_rq = s1_rq;
  wire r_pair = s1_pair;
  wire r_move = s1_move;
  wire r_full = s1_full;
  wire [WAY_W-1:0] r_way0 = s1_way0;
  wire [WAY_W-1:0] r_way1 = s1_way1;

  // Check the other line of a two-line request through the partner mask
  wire [WAYS-1:0] partner_fit = line_ok & ~s1_gap & ~({WAYS{r_move}} & (~no_writes | dirty));
  wire partner_ok = |(s1_partner_mask & partner_fit);
  wire partner_line_ok = |(s1_partner_mask & line_ok);
  wire s1_ok = s1_wrback || !r_pair || partner_ok;
  wire s1_go = s1_valid && s1_ok && s2_free;
  wire partner_wait_set = s1_valid && !s1_wrback && r_pair && !partner_line_ok && s2_free;
  wire s1_leave = s1_go && !s1_wrback && !r_move;

  // Empty stage one whenever stage two is free, by issue or drop
  wire s0_enable = !s1_valid || s2_free;
  wire s0_wrback = s0_enable && pick_wrback;
  wire s0_fire = s0_enable && pick_valid;
  wire [WAY_W-1:0] s0_way = pick_way;
  wire [WAY_W-1:0] s0_way0 = s0_wrback ? s0_way : pick_way0;
  wire [WAY_W-1:0] s0_way1 = s0_wrback ? s0_way : pick_way1;

  // Decode the ways of the picked request
  // Both ways are decoded from the picked head, not found by comparing every
  // queue head with the picked way, because that compare put a 256-way fan-out
  // of the picked way at the end of the pick.
  wire [WAYS-1:0] pick_way0_mask = way_bit(s0_way0);
  wire [WAYS-1:0] pick_way1_mask = way_bit(s0_way1);
  wire [WAYS-1:0] pick_ways = pick_way0_mask | pick_way1_mask;

  // Find the other way of a two-line pick
  // The picked way is one of the two ways of its head, so the XOR of all
  // three is the other one. It avoids a compare at the end of the pick.
  wire [WAY_W-1:0] s0_partner = s0_way0 ^ s0_way1 ^ s0_way;

  // Read the fill errors of both lines through their masks
  reg [SCH_MEM_ERR_W-1:0] line_err0;
  reg [SCH_MEM_ERR_W-1:0] line_err1;
  integer e;

  always @(*) begin
    line_err0 = {SCH_MEM_ERR_W{1'b0}};
    line_err1 = {SCH_MEM_ERR_W{1'b0}};
    for (e = 0; e < WAYS; e = e + 1) begin
      line_err0 = line_err0 | (fail_err_flat[e*SCH_MEM_ERR_W+:SCH_MEM_ERR_W] &
          {SCH_MEM_ERR_W{s1_way0_mask[e]}});
      line_err1 = line_err1 | (fail_err_flat[e*SCH_MEM_ERR_W+:SCH_MEM_ERR_W] &
          {SCH_MEM_ERR_W{s1_way1_mask[e]}});
    end
  end

  // Fill error of the request issued now
  wire r_fail0 = |(failed & s1_way0_mask) && !r_full;
  wire r_fail1 = r_pair && |(failed & s1_way1_mask) && !r_full;
  wire [SCH_MEM_ERR_W-1:0] r_err = r_fail0 ? line_err0 : (r_fail1 ? line_err1 : SCH_MEM_OK);
  wire [SCH_MEM_ERR_W-1:0] r_err0 = r_fail0 ? line_err0 : SCH_MEM_OK;
  wire [SCH_MEM_ERR_W-1:0] r_err1 = !r_pair ? r_err0 : r_fail1 ? line_err1 : SCH_MEM_OK;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_wrback <= 1'b0;
      s1_way <= {WAY_W{1'b0}};
      s1_partner <= {WAY_W{1'b0}};
      s1_rq <= {RQ_W{1'b0}};
      s1_pair <= 1'b0;
      s1_move <= 1'b0;
      s1_full <= 1'b0;
      s1_way0 <= {WAY_W{1'b0}};
      s1_way1 <= {WAY_W{1'b0}};
      s1_gap <= {WAYS{1'b0}};
      s1_ways <= {WAYS{1'b0}};
      s1_way_mask <= {{(WAYS - 1) {1'b0}}, 1'b1};
      s1_partner_mask <= {{(WAYS - 1) {1'b0}}, 1'b1};
      s1_way0_mask <= {{(WAYS - 1) {1'b0}}, 1'b1};
      s1_way1_mask <= {{(WAYS - 1) {1'b0}}, 1'b1};
      pick_last <= {WAY_W{1'b0}};
    end else begin
      if (s0_enable) begin
        s1_valid <= s0_fire;
        s1_ways <= s0_fire ? pick_ways : {WAYS{1'b0}};
        s1_wrback <= s0_wrback;
        s1_way <= s0_way;
        s1_partner <= s0_partner;
        s1_rq <= pick_rq;
        s1_pair <= !s0_wrback && pick_pair;
        s1_move <= !s0_wrback && pick_move;
        s1_full <= !s0_wrback && pick_full;
        s1_way0 <= s0_way0;
        s1_way1 <= s0_way1;
        s1_way_mask <= way_bit(s0_way);
        s1_partner_mask <= way_bit(s0_partner);
        s1_way0_mask <= pick_way0_mask;
        s1_way1_mask <= pick_way1_mask;
        s1_gap <= gap_mask;
        if (s0_fire && !s0_wrback) begin
          pick_last <= s0_way;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_wrback <= 1'b0;
      s2_move <= 1'b0;
      s2_rq <= {RQ_W{1'b0}};
      s2_way0 <= {WAY_W{1'b0}};
      s2_way1 <= {WAY_W{1'b0}};
      s2_err <= SCH_MEM_OK;
      s2_line_err <= {(2 * SCH_MEM_ERR_W) {1'b0}};
      s2_ways <= {WAYS{1'b0}};
      issued_ways <= {WAYS{1'b0}};
    end else begin
      if (s2_free) begin
        s2_valid <= s1_go;
        s2_ways <= s1_go ? s1_ways : {WAYS{1'b0}};
        s2_wrback <= s1_wrback;
        s2_move <= r_move;
        s2_rq <= r_rq;
        s2_way0 <= r_way0;
        s2_way1 <= r_way1;
        s2_err <= s1_wrback ? SCH_MEM_OK : r_err;
        s2_line_err <= s1_wrback ? {(2 * SCH_MEM_ERR_W) {1'b0}} : {r_err1, r_err0};
      end
      issued_ways <= (s2_valid && sch_fau_dp_exec_ready) ? s2_ways : {WAYS{1'b0}};
    end
  end

  // Request store read and issue outputs
  assign sch_fau_sched_rs_ren  = s1_go && !s1_wrback;
  assign sch_fau_sched_rs_rqid = r_rq;

  always @(*) begin
    sch_fau_exec_valid = s2_valid;
    sch_fau_exec_rqid  = s2_rq;
    sch_fau_exec_way0  = s2_way0;
    sch_fau_exec_way1  = s2_way1;
    sch_fau_exec_err   = s2_err;
    sch_fau_exec_line_err = s2_line_err;
  end

  assign sch_fau_exec_src = sch_fau_alloc_rs_src;
  assign sch_fau_exec_rid = sch_fau_alloc_rs_rid;
  assign sch_fau_exec_op = s2_wrback ? SCH_UOP_WRBACK : sch_fau_alloc_rs_op;
  assign sch_fau_exec_line0 = s2_wrback ? sch_fau_alloc_tag_line : sch_fau_alloc_rs_line0;
  assign sch_fau_exec_line1 = s2_wrback ? sch_fau_alloc_tag_line : sch_fau_alloc_rs_line1;
  assign sch_fau_exec_pair = !s2_wrback && sch_fau_alloc_rs_pair;
  assign sch_fau_exec_off0 = sch_fau_alloc_rs_off0;
  assign sch_fau_exec_off1 = sch_fau_alloc_rs_off1;
  assign sch_fau_exec_wide = sch_fau_alloc_rs_wide;
  assign sch_fau_exec_opa = sch_fau_alloc_rs_opa;
  assign sch_fau_exec_opb = sch_fau_alloc_rs_opb;
  assign sch_fau_exec_wdata = sch_fau_alloc_rs_wdata;
  assign sch_fau_exec_wstrb = sch_fau_alloc_rs_wstrb;

  // Request links and queue heads
  wire rel_valid;
  wire [RQ_W-1:0] rel_rq;
  wire rel_pair;
  wire [WAY_W-1:0] rel_way0;
  wire [WAY_W-1:0] rel_way1;
  wire [LEAVES-1:0] lv_valid;
  wire [LEAVES*WAY_W-1:0] lv_way;
  // The ways find their own departures and new heads from the stage-one masks,
  // so these link outputs are left to its checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEAVES-1:0] lv_tail;
  wire [HEADSETS-1:0] hs_valid;
  wire [HEADSETS*WAY_W-1:0] hs_way;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HEADSETS*RQ_W-1:0] hs_rq;
  wire [HEADSETS-1:0] ck_valid;
  wire [HEADSETS*WAY_W-1:0] ck_way;
  wire [HEADSETS-1:0] ck_complete;
  wire [HEADSETS-1:0] ck_pair;
  wire [HEADSETS-1:0] ck_move;
  wire [HEADSETS-1:0] ck_full;
  wire [HEADSETS*WAY_W-1:0] ck_way0;
  wire [HEADSETS*WAY_W-1:0] ck_way1;
  wire [HEADSETS*WAY_W-1:0] ck_other;

  sch_fau_sched_link #(
      .LINES(LINES),
      .RIDS (RIDS)
  ) u_link (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .sch_fau_alloc_valid        (sch_fau_alloc_valid),
      .sch_fau_alloc_rqid         (sch_fau_alloc_rqid),
      .sch_fau_alloc_pair         (sch_fau_alloc_pair),
      .sch_fau_alloc_move         (sch_fau_alloc_move),
      .sch_fau_alloc_full         (sch_fau_alloc_full),
      .sch_fau_alloc_way0         (sch_fau_alloc_way0),
      .sch_fau_alloc_way1         (sch_fau_alloc_way1),
      .sch_fau_alloc_new0         (sch_fau_alloc_new0),
      .sch_fau_alloc_new1         (sch_fau_alloc_new1),
      .sch_fau_issue_leave        (s1_leave),
      .sch_fau_issue_rqid         (r_rq),
      .sch_fau_issue_pair         (r_pair),
      .sch_fau_issue_way0         (r_way0),
      .sch_fau_issue_way1         (r_way1),
      .sch_fau_dp_release_valid   (sch_fau_dp_release_valid),
      .sch_fau_dp_release_rqid    (sch_fau_dp_release_rqid),
      .sch_fau_queue_valid        (q_valid),
      .sch_fau_queue_tail         (q_tail_flat),
      .sch_fau_queue_tail_slot    (q_tail_slot),
      .sch_fau_release_valid      (rel_valid),
      .sch_fau_release_rqid       (rel_rq),
      .sch_fau_release_pair       (rel_pair),
      .sch_fau_release_way0       (rel_way0),
      .sch_fau_release_way1       (rel_way1),
      .sch_fau_leave_valid        (lv_valid),
      .sch_fau_leave_way          (lv_way),
      .sch_fau_leave_tail         (lv_tail),
      .sch_fau_head_set_valid     (hs_valid),
      .sch_fau_head_set_way       (hs_way),
      .sch_fau_head_set_rqid      (hs_rq),
      .sch_fau_head_check_valid   (ck_valid),
      .sch_fau_head_check_way     (ck_way),
      .sch_fau_head_check_complete(ck_complete),
      .sch_fau_head_check_pair    (ck_pair),
      .sch_fau_head_check_move    (ck_move),
      .sch_fau_head_check_full    (ck_full),
      .sch_fau_head_check_way0    (ck_way0),
      .sch_fau_head_check_way1    (ck_way1),
      .sch_fau_head_check_other   (ck_other)
  );

  // Fill and log requests through the tag port
  wire port_wrback = (s2_valid && s2_wrback) || (s1_valid && s1_wrback);
  wire [WAY_W-1:0] port_wrback_way = (s2_valid && s2_wrback) ? s2_way0 : s1_way;
  wire fill_pick_valid;
  wire [WAY_W-1:0] fill_pick;
  wire log_pick_valid;
  wire [WAY_W-1:0] log_pick;
  wire rsp_take;
  wire rsp_bad;
  wire log_sel_valid;
  wire [WAY_W-1:0] log_sel_way;

  sch_fau_sched_fill #(
      .LINES(LINES)
  ) u_fill (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sch_fau_fill_pend      (fill_pend),
      .sch_fau_alloc_valid    (sch_fau_alloc_valid),
      .sch_fau_alloc_pair     (sch_fau_alloc_pair),
      .sch_fau_alloc_full     (sch_fau_alloc_full),
      .sch_fau_alloc_way0     (sch_fau_alloc_way0),
      .sch_fau_alloc_way1     (sch_fau_alloc_way1),
      .sch_fau_log_pend       (log_pend),
      .sch_fau_log_code       (log_code_flat),
      .sch_fau_wrback_port    (port_wrback),
      .sch_fau_wrback_way     (port_wrback_way),
      .sch_fau_sched_tag_way  (sch_fau_sched_tag_way),
      .sch_fau_alloc_tag_line (sch_fau_alloc_tag_line),
      .sch_fau_mem_rd_valid   (sch_fau_mem_rd_valid),
      .sch_mem_fau_rd_ready   (sch_mem_fau_rd_ready),
      .sch_fau_mem_rd_addr    (sch_fau_mem_rd_addr),
      .sch_fau_mem_rd_tag     (sch_fau_mem_rd_tag),
      .sch_mem_fau_rdrsp_valid(sch_mem_fau_rdrsp_valid),
      .sch_fau_mem_rdrsp_ready(sch_fau_mem_rdrsp_ready),
      .sch_mem_fau_rdrsp_tag  (sch_mem_fau_rdrsp_tag),
      .sch_mem_fau_rdrsp_data (sch_mem_fau_rdrsp_data),
      .sch_mem_fau_rdrsp_err  (sch_mem_fau_rdrsp_err),
      .sch_fau_fill_valid     (sch_fau_fill_valid),
      .sch_fau_dp_fill_ready  (sch_fau_dp_fill_ready),
      .sch_fau_fill_way       (sch_fau_fill_way),
      .sch_fau_fill_data      (sch_fau_fill_data),
      .sch_fau_sched_err_valid(sch_fau_sched_err_valid),
      .sch_fau_sched_err_code (sch_fau_sched_err_code),
      .sch_fau_sched_err_info (sch_fau_sched_err_info),
      .sch_fau_sched_err_ready(sch_fau_sched_err_ready),
      .sch_fau_sched_log_busy (sch_fau_sched_log_busy),
      .sch_fau_fill_pick_valid(fill_pick_valid),
      .sch_fau_fill_pick      (fill_pick),
      .sch_fau_log_pick_valid (log_pick_valid),
      .sch_fau_log_pick       (log_pick),
      .sch_fau_rdrsp_take     (rsp_take),
      .sch_fau_rdrsp_bad      (rsp_bad),
      .sch_fau_log_sel_valid  (log_sel_valid),
      .sch_fau_log_sel_way    (log_sel_way)
  );

  // Pin issued ways until the datapath has posted their writes
  wire [WAYS-1:0] guard_set = (s2_valid && sch_fau_dp_exec_ready) ? s2_ways : {WAYS{1'b0}};

  // Per-way queue and line state
  sch_fau_sched_way #(
      .LINES(LINES),
      .RIDS (RIDS)
  ) u_way (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .sch_fau_alloc_valid        (sch_fau_alloc_valid),
      .sch_fau_alloc_rqid         (sch_fau_alloc_rqid),
      .sch_fau_alloc_pair         (sch_fau_alloc_pair),
      .sch_fau_alloc_full         (sch_fau_alloc_full),
      .sch_fau_alloc_way0         (sch_fau_alloc_way0),
      .sch_fau_alloc_way1         (sch_fau_alloc_way1),
      .sch_fau_alloc_hit0         (sch_fau_alloc_hit0),
      .sch_fau_alloc_hit1         (sch_fau_alloc_hit1),
      .sch_fau_head_set_rqid      (hs_rq),
      .sch_fau_head_check_valid   (ck_valid),
      .sch_fau_head_check_way     (ck_way),
      .sch_fau_head_check_complete(ck_complete),
      .sch_fau_head_check_pair    (ck_pair),
      .sch_fau_head_check_move    (ck_move),
      .sch_fau_head_check_full    (ck_full),
      .sch_fau_head_check_way0    (ck_way0),
      .sch_fau_head_check_way1    (ck_way1),
      .sch_fau_head_check_other   (ck_other),
      .sch_fau_issue_valid        (s1_go && !s1_wrback),
      .sch_fau_issue_leave        (s1_leave),
      .sch_fau_issue_rqid         (r_rq),
      .sch_fau_issue_pair         (r_pair),
      .sch_fau_issue_ways         (s1_ways),
      .sch_fau_issue_ways0        (s1_way0_mask),
      .sch_fau_issue_ways1        (s1_way1_mask),
      .sch_fau_issue_full         (r_full),
      .sch_fau_issue_move         (r_move),
      .sch_fau_wrback_valid       (s1_go && s1_wrback),
      .sch_fau_wrback_ways        (s1_ways),
      .sch_fau_partner_wait_set   (partner_wait_set),
      .sch_fau_partner_wait_ways  (s1_way_mask),
      .sch_fau_pick_busy          (s1_valid),
      .sch_fau_release_valid      (rel_valid),
      .sch_fau_release_rqid       (rel_rq),
      .sch_fau_release_pair       (rel_pair),
      .sch_fau_release_way0       (rel_way0),
      .sch_fau_release_way1       (rel_way1),
      .sch_fau_fill_pick_valid    (fill_pick_valid),
      .sch_fau_fill_pick          (fill_pick),
      .sch_fau_log_pick_valid     (log_pick_valid),
      .sch_fau_log_pick           (log_pick),
      .sch_fau_rdrsp_take         (rsp_take),
      .sch_fau_rdrsp_bad          (rsp_bad),
      .sch_mem_fau_rdrsp_tag      (sch_mem_fau_rdrsp_tag),
      .sch_mem_fau_rdrsp_err      (sch_mem_fau_rdrsp_err),
      .sch_fau_dp_fill_done_valid (sch_fau_dp_fill_done_valid),
      .sch_fau_dp_fill_done_way   (sch_fau_dp_fill_done_way),
      .sch_fau_dp_wrpost_valid    (sch_fau_dp_wrpost_valid),
      .sch_fau_dp_wrpost_way      (sch_fau_dp_wrpost_way),
      .sch_fau_dp_wrack_valid     (sch_fau_dp_wrack_valid),
      .sch_fau_dp_wrack_way       (sch_fau_dp_wrack_way),
      .sch_fau_dp_wrack_err       (sch_fau_dp_wrack_err),
      .sch_fau_maint_flush_start  (sch_fau_maint_flush_start),
      .sch_fau_pin_set            (guard_set),
      .sch_fau_stage_ways         (gap_mask),
      .sch_fau_queue_valid        (q_valid),
      .sch_fau_queue_head         (q_head_flat),
      .sch_fau_queue_tail         (q_tail_flat),
      .sch_fau_queue_tail_slot    (q_tail_slot),
      .sch_fau_queue_ready        (q_ready_head),
      .sch_fau_queue_held         (q_held),
      .sch_fau_queue_head_pair    (q_head_pair),
      .sch_fau_queue_head_move    (q_head_move),
      .sch_fau_queue_head_full    (q_head_full),
      .sch_fau_queue_head_way0    (q_head_way0_flat),
      .sch_fau_queue_head_way1    (q_head_way1_flat),
      .sch_fau_queue_blocked      (q_blocked),
      .sch_fau_line_ok            (line_ok),
      .sch_fau_line_failed        (failed),
      .sch_fau_line_err           (fail_err_flat),
      .sch_fau_line_dirty         (dirty),
      .sch_fau_no_writes          (no_writes),
      .sch_fau_wrback_pend        (wrback_pend),
      .sch_fau_fill_pend          (fill_pend),
      .sch_fau_log_pend           (log_pend),
      .sch_fau_log_code           (log_code_flat),
      .sch_fau_pinned             (guarded),
      .sch_fau_way_busy           (way_busy),
      .sch_fau_flush_pending      (flush_pending)
  );

  // Pins and departures to allocation
  reg flush_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_sched_busy <= {WAYS{1'b0}};
      sch_fau_sched_issue_leave0_valid <= 1'b0;
      sch_fau_sched_issue_leave0_way <= {WAY_W{1'b0}};
      sch_fau_sched_issue_leave1_valid <= 1'b0;
      sch_fau_sched_issue_leave1_way <= {WAY_W{1'b0}};
      sch_fau_sched_release_leave0_valid <= 1'b0;
      sch_fau_sched_release_leave0_way <= {WAY_W{1'b0}};
      sch_fau_sched_release_leave1_valid <= 1'b0;
      sch_fau_sched_release_leave1_way <= {WAY_W{1'b0}};
      sch_fau_sched_rqfree0_valid <= 1'b0;
      sch_fau_sched_rqfree0_rqid <= {RQ_W{1'b0}};
      sch_fau_sched_rqfree1_valid <= 1'b0;
      sch_fau_sched_rqfree1_rqid <= {RQ_W{1'b0}};
      flush_busy <= 1'b0;
    end else begin
      sch_fau_sched_busy <= way_busy | guard_set | s1_ways | s2_ways | (log_sel_valid ? way_bit(
          log_sel_way
      ) : {WAYS{1'b0}});
      sch_fau_sched_issue_leave0_valid <= lv_valid[0];
      sch_fau_sched_issue_leave0_way <= lv_way[0*WAY_W+:WAY_W];
      sch_fau_sched_issue_leave1_valid <= lv_valid[1];
      sch_fau_sched_issue_leave1_way <= lv_way[1*WAY_W+:WAY_W];
      sch_fau_sched_release_leave0_valid <= lv_valid[2];
      sch_fau_sched_release_leave0_way <= lv_way[2*WAY_W+:WAY_W];
      sch_fau_sched_release_leave1_valid <= lv_valid[3];
      sch_fau_sched_release_leave1_way <= lv_way[3*WAY_W+:WAY_W];
      sch_fau_sched_rqfree0_valid <= s2_valid && sch_fau_dp_exec_ready && !s2_wrback && !s2_move;
      sch_fau_sched_rqfree0_rqid <= s2_rq;
      sch_fau_sched_rqfree1_valid <= rel_valid;
      sch_fau_sched_rqfree1_rqid <= rel_rq;
      flush_busy <= sch_fau_maint_flush_start || flush_pending;
    end
  end

  assign sch_fau_sched_flush_busy = flush_busy;

endmodule
