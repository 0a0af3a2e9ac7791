// Far-atomic unit scheduler
module sch_fau_sched (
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
    sch_fau_sched_err_ready
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  input wire clk;
  input wire rst_n;

  // Accepted requests from allocation
  input wire sch_fau_alloc_valid;
  input wire [SCH_FAU_RQID_W-1:0] sch_fau_alloc_rqid;
  input wire sch_fau_alloc_pair;
  input wire sch_fau_alloc_move;
  input wire sch_fau_alloc_full;
  input wire [SCH_FAU_WAY_ID_W-1:0] sch_fau_alloc_way0;
  input wire [SCH_FAU_WAY_ID_W-1:0] sch_fau_alloc_way1;
  input wire sch_fau_alloc_hit0;
  input wire sch_fau_alloc_hit1;
  // New-entry flags and lines are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  input wire sch_fau_alloc_new0;
  input wire sch_fau_alloc_new1;
  input wire [SCH_LINE_W-1:0] sch_fau_alloc_line0;
  input wire [SCH_LINE_W-1:0] sch_fau_alloc_line1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Request store read port
  output wire sch_fau_sched_rs_ren;
  output wire [SCH_FAU_RQID_W-1:0] sch_fau_sched_rs_rqid;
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
  output wire [SCH_FAU_WAY_ID_W-1:0] sch_fau_sched_tag_way;
  input wire [SCH_LINE_W-1:0] sch_fau_alloc_tag_line;

  // Way state and queue departures to allocation
  output reg [SCH_FAU_LINES-1:0] sch_fau_sched_busy;
  output reg sch_fau_sched_issue_leave0_valid;
  output reg [SCH_FAU_WAY_ID_W-1:0] sch_fau_sched_issue_leave0_way;
  output reg sch_fau_sched_issue_leave1_valid;
  output reg [SCH_FAU_WAY_ID_W-1:0] sch_fau_sched_issue_leave1_way;
  output reg sch_fau_sched_release_leave0_valid;
  output reg [SCH_FAU_WAY_ID_W-1:0] sch_fau_sched_release_leave0_way;
  output reg sch_fau_sched_release_leave1_valid;
  output reg [SCH_FAU_WAY_ID_W-1:0] sch_fau_sched_release_leave1_way;
  output reg sch_fau_sched_rqfree0_valid;
  output reg [SCH_FAU_RQID_W-1:0] sch_fau_sched_rqfree0_rqid;
  output reg sch_fau_sched_rqfree1_valid;
  output reg [SCH_FAU_RQID_W-1:0] sch_fau_sched_rqfree1_rqid;

  // Issue to the datapath
  output reg sch_fau_exec_valid;
  input wire sch_fau_dp_exec_ready;
  output reg [SCH_FAU_RQID_W-1:0] sch_fau_exec_rqid;
  output wire [1:0] sch_fau_exec_src;
  output wire [SCH_FAU_RID_W-1:0] sch_fau_exec_rid;
  output wire [SCH_UOP_W-1:0] sch_fau_exec_op;
  output wire [SCH_LINE_W-1:0] sch_fau_exec_line0;
  output wire [SCH_LINE_W-1:0] sch_fau_exec_line1;
  output reg [SCH_FAU_WAY_ID_W-1:0] sch_fau_exec_way0;
  output reg [SCH_FAU_WAY_ID_W-1:0] sch_fau_exec_way1;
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
  output wire [SCH_FAU_WAY_ID_W-1:0] sch_fau_fill_way;
  output wire [SCH_DATA_W-1:0] sch_fau_fill_data;

  // Datapath events
  input wire sch_fau_dp_fill_done_valid;
  input wire [SCH_FAU_WAY_ID_W-1:0] sch_fau_dp_fill_done_way;
  input wire sch_fau_dp_wrpost_valid;
  input wire [SCH_FAU_WAY_ID_W-1:0] sch_fau_dp_wrpost_way;
  input wire sch_fau_dp_wrack_valid;
  input wire [SCH_FAU_WAY_ID_W-1:0] sch_fau_dp_wrack_way;
  input wire sch_fau_dp_wrack_err;
  input wire sch_fau_dp_release_valid;
  input wire [SCH_FAU_RQID_W-1:0] sch_fau_dp_release_rqid;

  // Flush accounting
  input wire sch_fau_maint_flush_start;
  output wire sch_fau_sched_flush_busy;

  // Error log
  output wire sch_fau_sched_err_valid;
  output wire [SCH_ERR_CODE_W-1:0] sch_fau_sched_err_code;
  output wire [SCH_ERR_INFO_W-1:0] sch_fau_sched_err_info;
  input wire sch_fau_sched_err_ready;

  // Line states of a way
  localparam [2:0] WST_ABSENT = 3'd0;
  localparam [2:0] WST_FILLING = 3'd1;
  localparam [2:0] WST_RESIDENT = 3'd2;
  localparam [2:0] WST_FAILED = 3'd3;
  localparam [2:0] WST_NOFILL = 3'd4;

  // Pending error-log records per way
  localparam [1:0] LOG_NONE = 2'd0;
  localparam [1:0] LOG_FILL_SLVERR = 2'd1;
  localparam [1:0] LOG_FILL_POISON = 2'd2;
  localparam [1:0] LOG_LINE_LOST = 2'd3;

  localparam integer WAYS = SCH_FAU_LINES;
  localparam integer WAY_W = SCH_FAU_WAY_ID_W;
  localparam integer RQ_W = SCH_FAU_RQID_W;
  localparam integer WCOUNT_W = 8;
  localparam integer EPOCH_W = 4;
  localparam integer LEAVES = 4;
  localparam integer HEADSETS = 6;
  localparam integer GROUPS = 16;
  localparam integer GROUP_SIZE = 16;
  localparam integer GROUP_W = 4;

  integer k;
  integer m;

  // Lowest set bit of a 4-bit, 16-bit and way vector
  function [1:0] first_of4;
    input [3:0] vector;
    begin
      if (vector[0]) begin
        first_of4 = 2'd0;
      end else if (vector[1]) begin
        first_of4 = 2'd1;
      end else if (vector[2]) begin
        first_of4 = 2'd2;
      end else if (vector[3]) begin
        first_of4 = 2'd3;
      end else begin
        first_of4 = 2'd0;
      end
    end
  endfunction

  function [GROUP_W-1:0] first_of16;
    input [15:0] vector;
    reg [3:0] quad_any;
    reg [1:0] quad;
    begin
      quad_any = {|vector[15:12], |vector[11:8], |vector[7:4], |vector[3:0]};
      quad = first_of4(quad_any);
      first_of16 = {quad, first_of4(vector[quad*4+:4])};
    end
  endfunction

  // Build the way pick as a tree of 16 groups, to keep the issue pick shallow
  function [WAY_W:0] first_set;
    input [WAYS-1:0] vector;
    reg [GROUPS-1:0] group_any;
    reg [GROUPS*GROUP_W-1:0] group_idx;
    reg [GROUP_W-1:0] group;
    integer n;
    begin
      for (n = 0; n < GROUPS; n = n + 1) begin
        group_any[n] = |vector[n*GROUP_SIZE+:GROUP_SIZE];
        group_idx[n*GROUP_W+:GROUP_W] = first_of16(vector[n*GROUP_SIZE+:GROUP_SIZE]);
      end
      group = first_of16(group_any);
      first_set = {|group_any, group, group_idx[group*GROUP_W+:GROUP_W]};
    end
  endfunction

  function [GROUPS-1:0] group_bit;
    input [GROUP_W-1:0] index;
    begin
      group_bit = {{(GROUPS - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  function [WAYS-1:0] way_bit;
    input [WAY_W-1:0] index;
    begin
      way_bit = {{(WAYS - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // Per-request links and flags
  reg [WAY_W-1:0] rq_way0[0:SCH_FAU_REQS-1];
  reg [WAY_W-1:0] rq_way1[0:SCH_FAU_REQS-1];
  reg [RQ_W:0] rq_next0[0:SCH_FAU_REQS-1];
  reg [RQ_W:0] rq_next1[0:SCH_FAU_REQS-1];
  reg [SCH_FAU_REQS-1:0] rq_pair;
  reg [SCH_FAU_REQS-1:0] rq_move;
  reg [SCH_FAU_REQS-1:0] rq_full;
  reg [SCH_FAU_REQS-1:0] rq_head0;
  reg [SCH_FAU_REQS-1:0] rq_head1;

  // Per-way queues, line and write state (registers in gen_way)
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
  wire [WAYS*SCH_MEM_ERR_W-1:0] fail_err_flat;
  wire [WAYS-1:0] fill_pend;
  wire [WAYS-1:0] dirty;
  wire [WAYS-1:0] wrback_pend;
  wire [WAYS*2-1:0] log_code_flat;
  wire [WAYS-1:0] log_pend;
  wire [WAYS-1:0] line_ok;
  wire [WAYS-1:0] no_writes;
  wire [WAYS-1:0] filling;
  wire [WAYS-1:0] failed;
  wire [WAYS-1:0] flush_left;
  reg [WAYS-1:0] guard_new;
  reg [WAYS-1:0] guard_old;
  reg [EPOCH_W-1:0] epoch;

  // Issue pipeline
  reg s1_valid;
  reg s1_wrback;
  reg [WAY_W-1:0] s1_way;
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
  reg issued_valid;
  reg [WAY_W-1:0] issued_way0;
  reg [WAY_W-1:0] issued_way1;
  reg [WAY_W-1:0] pick_last;

  // Ways too recently issued for another read-modify-write
  wire [WAYS-1:0] s1_ways = s1_valid ? (way_bit(s1_way0) | way_bit(s1_way1)) : {WAYS{1'b0}};
  wire [WAYS-1:0] s2_ways = s2_valid ? (way_bit(s2_way0) | way_bit(s2_way1)) : {WAYS{1'b0}};
  wire [WAYS-1:0] issued_ways = issued_valid ? (way_bit(
      issued_way0
  ) | way_bit(
      issued_way1
  )) : {WAYS{1'b0}};
  wire [WAYS-1:0] gap_mask = s1_ways | s2_ways | issued_ways;
  wire [WAYS-1:0] guarded = guard_new | guard_old;

  // Pick stage
  // A move step starts only on lines with no write in flight and none owed, so
  // a reset after its copy is acknowledged can never leave two different
  // copies of the victim in card memory
  wire [WAYS-1:0] move_blocked = q_head_move & (~no_writes | dirty);
  wire [WAYS-1:0] candidates = q_valid & q_ready_head & ~q_held & line_ok & ~gap_mask &
      ~move_blocked;
  // One write-back at a time, because its line comes from the shared tag port
  wire wrback_busy = (s1_valid && s1_wrback) || (s2_valid && s2_wrback);
  wire [WAYS-1:0] wrback_candidates = (dirty & ~wrback_pend & no_writes & ~guarded & ~gap_mask &
      ~q_held) & {WAYS{!wrback_busy}};
  wire [WAYS-1:0] upper_mask = {WAYS{1'b1}} << ({1'b0, pick_last} + 9'd1);
  wire [WAY_W:0] pick_upper = first_set(candidates & upper_mask);
  wire [WAY_W:0] pick_lower = first_set(candidates);
  wire [WAY_W:0] pick_wrback = first_set(wrback_candidates);

  wire s2_free = !s2_valid || sch_fau_dp_exec_ready;
  wire [RQ_W-1:0] r_rq = s1_rq;
  wire r_pair = s1_pair;
  wire r_move = s1_move;
  wire r_full = s1_full;
  wire [WAY_W-1:0] r_way0 = s1_way0;
  wire [WAY_W-1:0] r_way1 = s1_way1;
  wire [WAY_W-1:0] r_partner = (s1_way == r_way0) ? r_way1 : r_way0;
  wire s1_ok = s1_wrback || !r_pair || (line_ok[r_partner] && !s1_gap[r_partner] &&
      !(r_move && (!no_writes[r_partner] || dirty[r_partner])));
  wire s1_go = s1_valid && s1_ok && s2_free;
  wire s1_leave = s1_go && !s1_wrback && !r_move;
  wire s1_hold = s1_go && !s1_wrback && r_move;

  // Empty stage one whenever stage two is free, by issue or drop
  wire s0_enable = !s1_valid || s2_free;
  wire s0_wrback = s0_enable && pick_wrback[WAY_W];
  wire s0_fire = s0_enable && (pick_wrback[WAY_W] || pick_lower[WAY_W]);
  wire [WAY_W-1:0] s0_way = pick_wrback[WAY_W] ? pick_wrback[WAY_W-1:0] :
      (pick_upper[WAY_W] ? pick_upper[WAY_W-1:0] : pick_lower[WAY_W-1:0]);

  // Fill error of the request issued now
  wire r_fail0 = failed[r_way0] && !r_full;
  wire r_fail1 = r_pair && failed[r_way1] && !r_full;
  wire [SCH_MEM_ERR_W-1:0] r_err = r_fail0 ? fail_err_flat[r_way0*SCH_MEM_ERR_W+:SCH_MEM_ERR_W] :
      (r_fail1 ? fail_err_flat[r_way1*SCH_MEM_ERR_W+:SCH_MEM_ERR_W] : SCH_MEM_OK);
  wire [SCH_MEM_ERR_W-1:0] r_err0 = r_fail0 ? fail_err_flat[r_way0*SCH_MEM_ERR_W+:SCH_MEM_ERR_W] :
      SCH_MEM_OK;
  wire [SCH_MEM_ERR_W-1:0] r_err1 = !r_pair ? r_err0 : r_fail1 ?
      fail_err_flat[r_way1*SCH_MEM_ERR_W+:SCH_MEM_ERR_W] : SCH_MEM_OK;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_wrback <= 1'b0;
      s1_way <= {WAY_W{1'b0}};
      s1_rq <= {RQ_W{1'b0}};
      s1_pair <= 1'b0;
      s1_move <= 1'b0;
      s1_full <= 1'b0;
      s1_way0 <= {WAY_W{1'b0}};
      s1_way1 <= {WAY_W{1'b0}};
      s1_gap <= {WAYS{1'b0}};
      pick_last <= {WAY_W{1'b0}};
    end else begin
      if (s0_enable) begin
        s1_valid <= s0_fire;
        s1_wrback <= s0_wrback;
        s1_way <= s0_way;
        s1_rq <= q_head_flat[s0_way*RQ_W+:RQ_W];
        s1_pair <= !s0_wrback && q_head_pair[s0_way];
        s1_move <= !s0_wrback && q_head_move[s0_way];
        s1_full <= !s0_wrback && q_head_full[s0_way];
        s1_way0 <= s0_wrback ? s0_way : q_head_way0_flat[s0_way*WAY_W+:WAY_W];
        s1_way1 <= s0_wrback ? s0_way : q_head_way1_flat[s0_way*WAY_W+:WAY_W];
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
      issued_valid <= 1'b0;
      issued_way0 <= {WAY_W{1'b0}};
      issued_way1 <= {WAY_W{1'b0}};
    end else begin
      if (s2_free) begin
        s2_valid <= s1_go;
        s2_wrback <= s1_wrback;
        s2_move <= r_move;
        s2_rq <= r_rq;
        s2_way0 <= r_way0;
        s2_way1 <= r_way1;
        s2_err <= s1_wrback ? SCH_MEM_OK : r_err;
        s2_line_err <= s1_wrback ? {(2 * SCH_MEM_ERR_W) {1'b0}} : {r_err1, r_err0};
      end
      issued_valid <= s2_valid && sch_fau_dp_exec_ready;
      issued_way0  <= s2_way0;
      issued_way1  <= s2_way1;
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

  // Register move releases
  reg rel_valid;
  reg [RQ_W-1:0] rel_rq;
  reg rel_pair;
  reg [WAY_W-1:0] rel_way0;
  reg [WAY_W-1:0] rel_way1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid <= 1'b0;
      rel_rq <= {RQ_W{1'b0}};
      rel_pair <= 1'b0;
      rel_way0 <= {WAY_W{1'b0}};
      rel_way1 <= {WAY_W{1'b0}};
    end else begin
      rel_valid <= sch_fau_dp_release_valid;
      rel_rq <= sch_fau_dp_release_rqid;
      rel_pair <= rq_pair[sch_fau_dp_release_rqid];
      rel_way0 <= rq_way0[sch_fau_dp_release_rqid];
      rel_way1 <= rq_way1[sch_fau_dp_release_rqid];
    end
  end

  // Queue departures: issue of a single-line request, release of a move
  reg [LEAVES-1:0] lv_valid;
  reg [WAY_W-1:0] lv_way[0:LEAVES-1];
  reg [RQ_W-1:0] lv_rq[0:LEAVES-1];
  reg [LEAVES-1:0] lv_slot;
  reg [LEAVES-1:0] lv_tail;
  reg [RQ_W:0] lv_next[0:LEAVES-1];

  always @(*) begin
    lv_valid[0] = s1_leave;
    lv_way[0] = r_way0;
    lv_rq[0] = r_rq;
    lv_slot[0] = 1'b0;
    lv_valid[1] = s1_leave && r_pair;
    lv_way[1] = r_way1;
    lv_rq[1] = r_rq;
    lv_slot[1] = 1'b1;
    lv_valid[2] = rel_valid;
    lv_way[2] = rel_way0;
    lv_rq[2] = rel_rq;
    lv_slot[2] = 1'b0;
    lv_valid[3] = rel_valid && rel_pair;
    lv_way[3] = rel_way1;
    lv_rq[3] = rel_rq;
    lv_slot[3] = 1'b1;
    for (k = 0; k < LEAVES; k = k + 1) begin
      lv_tail[k] = q_tail_flat[lv_way[k]*RQ_W+:RQ_W] == lv_rq[k];
      lv_next[k] = lv_slot[k] ? rq_next1[lv_rq[k]] : rq_next0[lv_rq[k]];
    end
  end

  // Arrivals from allocation
  reg [1:0] ap_valid;
  reg [WAY_W-1:0] ap_way[0:1];
  reg [1:0] ap_hit_flag;
  reg [1:0] ap_empty;
  reg [1:0] ap_link;

  always @(*) begin
    ap_valid[0] = sch_fau_alloc_valid;
    ap_valid[1] = sch_fau_alloc_valid && sch_fau_alloc_pair;
    ap_way[0] = sch_fau_alloc_way0;
    ap_way[1] = sch_fau_alloc_way1;
    ap_hit_flag[0] = sch_fau_alloc_hit0;
    ap_hit_flag[1] = sch_fau_alloc_hit1;
    for (k = 0; k < 2; k = k + 1) begin
      ap_empty[k] = !q_valid[ap_way[k]];
      for (m = 0; m < LEAVES; m = m + 1) begin
        if (lv_valid[m] && lv_tail[m] && (lv_way[m] == ap_way[k])) begin
          ap_empty[k] = 1'b1;
        end
      end
      ap_link[k] = ap_valid[k] && !ap_empty[k];
    end
  end

  // New queue heads
  reg [HEADSETS-1:0] hs_valid;
  reg [WAY_W-1:0] hs_way[0:HEADSETS-1];
  reg [RQ_W-1:0] hs_rq[0:HEADSETS-1];
  reg [HEADSETS-1:0] hs_slot;

  always @(*) begin
    for (k = 0; k < LEAVES; k = k + 1) begin
      hs_valid[k] = lv_valid[k] && !lv_tail[k];
      hs_way[k] = lv_way[k];
      hs_rq[k] = lv_next[k][RQ_W:1];
      hs_slot[k] = lv_next[k][0];
    end
    for (k = 0; k < 2; k = k + 1) begin
      hs_valid[LEAVES+k] = ap_valid[k] && ap_empty[k];
      hs_way[LEAVES+k] = ap_way[k];
      hs_rq[LEAVES+k] = sch_fau_alloc_rqid;
      hs_slot[LEAVES+k] = k[0];
    end
  end

  // Check new heads a cycle later, once every head flag of the cycle is stored
  reg [HEADSETS-1:0] ck_valid;
  reg [WAY_W-1:0] ck_way[0:HEADSETS-1];
  reg [RQ_W-1:0] ck_rq[0:HEADSETS-1];
  reg [HEADSETS-1:0] ck_slot;
  reg [HEADSETS-1:0] ck_pair;
  reg [HEADSETS-1:0] ck_move;
  reg [HEADSETS-1:0] ck_full;
  reg [HEADSETS-1:0] ck_complete;
  reg [WAY_W-1:0] ck_way0[0:HEADSETS-1];
  reg [WAY_W-1:0] ck_way1[0:HEADSETS-1];
  reg [WAY_W-1:0] ck_other[0:HEADSETS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_valid <= {HEADSETS{1'b0}};
      ck_slot  <= {HEADSETS{1'b0}};
      for (k = 0; k < HEADSETS; k = k + 1) begin
        ck_way[k] <= {WAY_W{1'b0}};
        ck_rq[k]  <= {RQ_W{1'b0}};
      end
    end else begin
      ck_valid <= hs_valid;
      ck_slot  <= hs_slot;
      for (k = 0; k < HEADSETS; k = k + 1) begin
        ck_way[k] <= hs_way[k];
        ck_rq[k]  <= hs_rq[k];
      end
    end
  end

  always @(*) begin
    for (k = 0; k < HEADSETS; k = k + 1) begin
      ck_pair[k] = rq_pair[ck_rq[k]];
      ck_move[k] = rq_move[ck_rq[k]];
      ck_full[k] = rq_full[ck_rq[k]];
      ck_way0[k] = rq_way0[ck_rq[k]];
      ck_way1[k] = ck_pair[k] ? rq_way1[ck_rq[k]] : rq_way0[ck_rq[k]];
      ck_other[k] = ck_slot[k] ? ck_way0[k] : ck_way1[k];
      ck_complete[k] = !ck_pair[k] || (rq_head0[ck_rq[k]] && rq_head1[ck_rq[k]]);
    end
  end

  // Per-request arrays
  always @(posedge clk) begin
    if (sch_fau_alloc_valid) begin
      rq_way0[sch_fau_alloc_rqid] <= sch_fau_alloc_way0;
      rq_way1[sch_fau_alloc_rqid] <= sch_fau_alloc_way1;
    end
    for (k = 0; k < 2; k = k + 1) begin
      if (ap_link[k]) begin
        if (q_tail_slot[ap_way[k]]) begin
          rq_next1[q_tail_flat[ap_way[k]*RQ_W+:RQ_W]] <= {sch_fau_alloc_rqid, k[0]};
        end else begin
          rq_next0[q_tail_flat[ap_way[k]*RQ_W+:RQ_W]] <= {sch_fau_alloc_rqid, k[0]};
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_pair  <= {SCH_FAU_REQS{1'b0}};
      rq_move  <= {SCH_FAU_REQS{1'b0}};
      rq_full  <= {SCH_FAU_REQS{1'b0}};
      rq_head0 <= {SCH_FAU_REQS{1'b0}};
      rq_head1 <= {SCH_FAU_REQS{1'b0}};
    end else begin
      if (sch_fau_alloc_valid) begin
        rq_pair[sch_fau_alloc_rqid] <= sch_fau_alloc_pair;
        rq_move[sch_fau_alloc_rqid] <= sch_fau_alloc_move;
        rq_full[sch_fau_alloc_rqid] <= sch_fau_alloc_full;
      end
      if (s1_leave) begin
        rq_head0[r_rq] <= 1'b0;
        rq_head1[r_rq] <= 1'b0;
      end
      if (rel_valid) begin
        rq_head0[rel_rq] <= 1'b0;
        rq_head1[rel_rq] <= 1'b0;
      end
      for (k = 0; k < HEADSETS; k = k + 1) begin
        if (hs_valid[k]) begin
          if (hs_slot[k]) begin
            rq_head1[hs_rq[k]] <= 1'b1;
          end else begin
            rq_head0[hs_rq[k]] <= 1'b1;
          end
        end
      end
    end
  end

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

  sch_fau_sched_fill u_fill (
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
      .sch_fau_fill_pick_valid(fill_pick_valid),
      .sch_fau_fill_pick      (fill_pick),
      .sch_fau_log_pick_valid (log_pick_valid),
      .sch_fau_log_pick       (log_pick),
      .sch_fau_rdrsp_take     (rsp_take),
      .sch_fau_rdrsp_bad      (rsp_bad),
      .sch_fau_log_sel_valid  (log_sel_valid),
      .sch_fau_log_sel_way    (log_sel_way)
  );

  // Per-way state
  genvar gw;
  generate
    for (gw = 0; gw < WAYS; gw = gw + 1) begin : gen_way
      localparam [WAY_W-1:0] ME = gw;

      reg valid_q;
      reg [RQ_W-1:0] head_q;
      reg [RQ_W-1:0] tail_q;
      reg tail_slot_q;
      reg ready_q;
      reg head_pair_q;
      reg head_move_q;
      reg head_full_q;
      reg [WAY_W-1:0] head_way0_q;
      reg [WAY_W-1:0] head_way1_q;
      reg held_q;
      reg [2:0] state_q;
      reg [SCH_MEM_ERR_W-1:0] err_q;
      reg [RQ_W-1:0] last_q;
      reg fill_q;
      reg [WCOUNT_W-1:0] writes_q;
      reg [WCOUNT_W-1:0] flush_q;
      reg dirty_q;
      reg wrback_q;
      reg [1:0] log_code_q;
      reg log_q;

      // Decode the events of this way
      reg hs_hit;
      reg [RQ_W-1:0] hs_hit_rq;
      reg ck_hit;
      reg ck_hit_complete;
      reg ck_hit_pair;
      reg ck_hit_move;
      reg ck_hit_full;
      reg [WAY_W-1:0] ck_hit_way0;
      reg [WAY_W-1:0] ck_hit_way1;
      reg other_set;
      reg lv_hit;
      reg lv_empty;
      reg ap_hit;
      reg ap_slot;
      reg ap_new_line;
      integer e;

      always @(*) begin
        hs_hit = 1'b0;
        hs_hit_rq = {RQ_W{1'b0}};
        ck_hit = 1'b0;
        ck_hit_complete = 1'b0;
        ck_hit_pair = 1'b0;
        ck_hit_move = 1'b0;
        ck_hit_full = 1'b0;
        ck_hit_way0 = {WAY_W{1'b0}};
        ck_hit_way1 = {WAY_W{1'b0}};
        other_set = 1'b0;
        for (e = 0; e < HEADSETS; e = e + 1) begin
          if (hs_valid[e] && (hs_way[e] == ME)) begin
            hs_hit = 1'b1;
            hs_hit_rq = hs_rq[e];
          end
          if (ck_valid[e] && (ck_way[e] == ME)) begin
            ck_hit = 1'b1;
            ck_hit_complete = ck_complete[e];
            ck_hit_pair = ck_pair[e];
            ck_hit_move = ck_move[e];
            ck_hit_full = ck_full[e];
            ck_hit_way0 = ck_way0[e];
            ck_hit_way1 = ck_way1[e];
          end
          if (ck_valid[e] && ck_complete[e] && ck_pair[e] && (ck_other[e] == ME)) begin
            other_set = 1'b1;
          end
        end
        lv_hit   = 1'b0;
        lv_empty = 1'b0;
        for (e = 0; e < LEAVES; e = e + 1) begin
          if (lv_valid[e] && (lv_way[e] == ME)) begin
            lv_hit   = 1'b1;
            lv_empty = lv_tail[e];
          end
        end
        ap_hit = 1'b0;
        ap_slot = 1'b0;
        ap_new_line = 1'b0;
        for (e = 0; e < 2; e = e + 1) begin
          if (ap_valid[e] && (ap_way[e] == ME)) begin
            ap_hit = 1'b1;
            ap_slot = e[0];
            ap_new_line = !ap_hit_flag[e] || (state_q == WST_ABSENT);
          end
        end
      end

      wire after_empty = lv_empty && !ap_hit;

      // Requests that wait for the fill, not counting a move already issued
      wire waiting = valid_q && !lv_empty && !(held_q && (tail_q == head_q));
      wire issue_hit = s1_go && !s1_wrback && ((r_way0 == ME) || (r_way1 == ME));
      wire run_end = issue_hit && (state_q == WST_FAILED) && !r_full && (last_q == r_rq);
      wire full_store = issue_hit && r_full && ((state_q == WST_NOFILL) || (state_q == WST_FAILED));
      wire fill_bad = rsp_take && rsp_bad && (sch_mem_fau_rdrsp_tag == ME) &&
          (state_q == WST_FILLING);
      wire fill_done = sch_fau_dp_fill_done_valid && (sch_fau_dp_fill_done_way == ME) &&
          (state_q == WST_FILLING);
      wire posted = sch_fau_dp_wrpost_valid && (sch_fau_dp_wrpost_way == ME);
      wire acked = sch_fau_dp_wrack_valid && (sch_fau_dp_wrack_way == ME);
      wire [WCOUNT_W-1:0] writes_next = writes_q + {{(WCOUNT_W - 1) {1'b0}}, posted} -
          {{(WCOUNT_W - 1) {1'b0}}, acked};

      // Queue pointers
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          head_q <= {RQ_W{1'b0}};
          tail_q <= {RQ_W{1'b0}};
          tail_slot_q <= 1'b0;
          ready_q <= 1'b0;
          head_pair_q <= 1'b0;
          head_move_q <= 1'b0;
          head_full_q <= 1'b0;
          head_way0_q <= {WAY_W{1'b0}};
          head_way1_q <= {WAY_W{1'b0}};
          held_q <= 1'b0;
        end else begin
          if (hs_hit) begin
            valid_q <= 1'b1;
            head_q  <= hs_hit_rq;
            ready_q <= 1'b0;
          end else begin
            if (lv_empty) begin
              valid_q <= 1'b0;
            end
            if (lv_hit) begin
              ready_q <= 1'b0;
            end else if (ck_hit) begin
              ready_q <= ck_hit_complete;
            end else if (other_set) begin
              ready_q <= 1'b1;
            end
          end
          if (ck_hit) begin
            head_pair_q <= ck_hit_pair;
            head_move_q <= ck_hit_move;
            head_full_q <= ck_hit_full;
            head_way0_q <= ck_hit_way0;
            head_way1_q <= ck_hit_way1;
          end
          if (ap_hit) begin
            tail_q <= sch_fau_alloc_rqid;
            tail_slot_q <= ap_slot;
          end
          if (s1_hold && ((r_way0 == ME) || (r_way1 == ME))) begin
            held_q <= 1'b1;
          end else if (rel_valid && ((rel_way0 == ME) || (rel_pair && (rel_way1 == ME)))) begin
            held_q <= 1'b0;
          end
        end
      end

      // Line state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q <= WST_ABSENT;
          err_q <= SCH_MEM_OK;
          last_q <= {RQ_W{1'b0}};
          fill_q <= 1'b0;
          log_q <= 1'b0;
          log_code_q <= LOG_NONE;
        end else begin
          if (fill_pick_valid && (fill_pick[WAY_W-1:0] == ME)) begin
            fill_q <= 1'b0;
          end
          if (log_pick_valid && (log_pick[WAY_W-1:0] == ME)) begin
            log_q <= 1'b0;
          end

          if (ap_new_line) begin
            state_q <= sch_fau_alloc_full ? WST_NOFILL : WST_FILLING;
            fill_q  <= !sch_fau_alloc_full;
            err_q   <= SCH_MEM_OK;
          end else if (full_store) begin
            state_q <= WST_RESIDENT;
          end else if (run_end) begin
            if (after_empty && !r_move) begin
              state_q <= WST_ABSENT;
            end else begin
              state_q <= WST_FILLING;
              fill_q  <= 1'b1;
            end
          end else if (fill_bad) begin
            log_q <= 1'b1;
            log_code_q <= (sch_mem_fau_rdrsp_err == SCH_MEM_POISON) ? LOG_FILL_POISON :
                LOG_FILL_SLVERR;
            if (waiting) begin
              state_q <= WST_FAILED;
              err_q   <= sch_mem_fau_rdrsp_err;
              last_q  <= tail_q;
            end else if (ap_hit) begin
              fill_q <= 1'b1;
            end else begin
              state_q <= WST_ABSENT;
            end
          end else if (fill_done) begin
            state_q <= WST_RESIDENT;
          end

          if (acked && wrback_q && sch_fau_dp_wrack_err) begin
            log_q <= 1'b1;
            log_code_q <= LOG_LINE_LOST;
          end
        end
      end

      // Writes in flight, flush marks and dirty lines
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          writes_q <= {WCOUNT_W{1'b0}};
          flush_q  <= {WCOUNT_W{1'b0}};
          dirty_q  <= 1'b0;
          wrback_q <= 1'b0;
        end else begin
          writes_q <= writes_next;
          if (sch_fau_maint_flush_start) begin
            flush_q <= writes_next;
          end else if (acked && (flush_q != {WCOUNT_W{1'b0}})) begin
            flush_q <= flush_q - 1'b1;
          end
          if (acked) begin
            dirty_q  <= sch_fau_dp_wrack_err && !wrback_q;
            wrback_q <= 1'b0;
          end
          if (s1_go && s1_wrback && (s1_way == ME)) begin
            wrback_q <= 1'b1;
          end
        end
      end

      assign q_valid[gw] = valid_q;
      assign q_head_flat[gw*RQ_W+:RQ_W] = head_q;
      assign q_tail_flat[gw*RQ_W+:RQ_W] = tail_q;
      assign q_tail_slot[gw] = tail_slot_q;
      assign q_ready_head[gw] = ready_q;
      assign q_held[gw] = held_q;
      assign q_head_pair[gw] = head_pair_q;
      assign q_head_move[gw] = head_move_q;
      assign q_head_full[gw] = head_full_q;
      assign q_head_way0_flat[gw*WAY_W+:WAY_W] = head_way0_q;
      assign q_head_way1_flat[gw*WAY_W+:WAY_W] = head_way1_q;
      assign fail_err_flat[gw*SCH_MEM_ERR_W+:SCH_MEM_ERR_W] = err_q;
      assign fill_pend[gw] = fill_q;
      assign dirty[gw] = dirty_q;
      assign wrback_pend[gw] = wrback_q;
      assign log_code_flat[gw*2+:2] = log_code_q;
      assign log_pend[gw] = log_q;
      assign line_ok[gw] = (state_q == WST_RESIDENT) || (state_q == WST_FAILED) ||
          ((state_q == WST_NOFILL) && head_full_q);
      assign no_writes[gw] = writes_q == {WCOUNT_W{1'b0}};
      assign filling[gw] = state_q == WST_FILLING;
      assign failed[gw] = state_q == WST_FAILED;
      assign flush_left[gw] = flush_q != {WCOUNT_W{1'b0}};
    end
  endgenerate

  // Keep issued ways pinned for 16 to 32 cycles, until the datapath has posted their writes
  wire [WAYS-1:0] guard_set = (s2_valid && sch_fau_dp_exec_ready) ? s2_ways : {WAYS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= {EPOCH_W{1'b0}};
      guard_new <= {WAYS{1'b0}};
      guard_old <= {WAYS{1'b0}};
    end else begin
      epoch <= epoch + 1'b1;
      if (epoch == {EPOCH_W{1'b1}}) begin
        guard_old <= guard_new;
        guard_new <= guard_set;
      end else begin
        guard_new <= guard_new | guard_set;
      end
    end
  end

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
      sch_fau_sched_busy <= guarded | guard_set | s1_ways | s2_ways | filling | ~no_writes |
          dirty | wrback_pend | log_pend | fill_pend | q_held |
          (log_sel_valid ? way_bit(
          log_sel_way
      ) : {WAYS{1'b0}});
      sch_fau_sched_issue_leave0_valid <= lv_valid[0];
      sch_fau_sched_issue_leave0_way <= lv_way[0];
      sch_fau_sched_issue_leave1_valid <= lv_valid[1];
      sch_fau_sched_issue_leave1_way <= lv_way[1];
      sch_fau_sched_release_leave0_valid <= lv_valid[2];
      sch_fau_sched_release_leave0_way <= lv_way[2];
      sch_fau_sched_release_leave1_valid <= lv_valid[3];
      sch_fau_sched_release_leave1_way <= lv_way[3];
      sch_fau_sched_rqfree0_valid <= s2_valid && sch_fau_dp_exec_ready && !s2_wrback && !s2_move;
      sch_fau_sched_rqfree0_rqid <= s2_rq;
      sch_fau_sched_rqfree1_valid <= rel_valid;
      sch_fau_sched_rqfree1_rqid <= rel_rq;
      flush_busy <= sch_fau_maint_flush_start || (|flush_left);
    end
  end

  assign sch_fau_sched_flush_busy = flush_busy;

endmodule
