// sch_fau_sched proof harness
module sch_fau_sched_formal #(
    parameter integer LINES = 8,
    parameter integer RIDS  = 8
) (
    input wire clk,

    // Allocation
    input wire                     alloc_valid,
    input wire [              2:0] alloc_rqid,
    input wire                     alloc_pair,
    input wire                     alloc_move,
    input wire                     alloc_full,
    input wire [              2:0] alloc_way0,
    input wire [              2:0] alloc_way1,
    input wire                     alloc_hit0,
    input wire                     alloc_hit1,
    input wire                     alloc_new0,
    input wire                     alloc_new1,
    input wire [             41:0] alloc_line0,
    input wire [             41:0] alloc_line1,
    input wire [              3:0] alloc_op,
    input wire [             41:0] tag_line,

    // Datapath
    input wire                     exec_ready,
    input wire                     fill_ready,
    input wire                     fill_done_valid,
    input wire [              2:0] fill_done_way,
    input wire                     wrpost_valid,
    input wire [              2:0] wrpost_way,
    input wire                     wrack_valid,
    input wire [              2:0] wrack_way,
    input wire                     wrack_err,
    input wire                     release_valid,
    input wire [              2:0] release_rqid,

    // Card memory, maintenance and error log
    input wire                     rd_ready,
    input wire                     rdrsp_valid,
    input wire [              7:0] rdrsp_tag,
    input wire [            511:0] rdrsp_data,
    input wire [              1:0] rdrsp_err,
    input wire                     flush_start,
    input wire                     err_ready
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer WAY_W = 3;
  localparam integer RQ_W = 3;
  localparam integer HEADSETS = 6;

  // Waits of the progress environment, and the bound on the wait at the head
  localparam integer AGE_W = 8;
  localparam integer MEM_WAIT = 2;
  localparam integer FILL_WAIT = 2;
  localparam integer RELEASE_WAIT = 4;
  localparam integer POST_WAIT = 2;
  localparam integer ACK_WAIT = 4;
  localparam integer HEAD_BOUND = 13;

  // Reset in the first two cycles only
  reg [1:0] start;
  wire rst_n = start[1];
  initial start = 2'b00;

  always @(posedge clk) begin
    start <= {start[0], 1'b1};
  end

  // Design ports
  wire sch_fau_sched_rs_ren;
  wire [RQ_W-1:0] sch_fau_sched_rs_rqid;
  wire [WAY_W-1:0] sch_fau_sched_tag_way;
  wire [LINES-1:0] sch_fau_sched_busy;
  wire issue_leave0_valid;
  wire [WAY_W-1:0] issue_leave0_way;
  wire issue_leave1_valid;
  wire [WAY_W-1:0] issue_leave1_way;
  wire release_leave0_valid;
  wire [WAY_W-1:0] release_leave0_way;
  wire release_leave1_valid;
  wire [WAY_W-1:0] release_leave1_way;
  wire rqfree0_valid;
  wire [RQ_W-1:0] rqfree0_rqid;
  wire rqfree1_valid;
  wire [RQ_W-1:0] rqfree1_rqid;
  wire exec_valid;
  wire [RQ_W-1:0] exec_rqid;
  wire [1:0] exec_src;
  wire [SCH_FAU_RID_W-1:0] exec_rid;
  wire [SCH_UOP_W-1:0] exec_op;
  wire [SCH_LINE_W-1:0] exec_line0;
  wire [SCH_LINE_W-1:0] exec_line1;
  wire [WAY_W-1:0] exec_way0;
  wire [WAY_W-1:0] exec_way1;
  wire exec_pair;
  wire [2:0] exec_off0;
  wire [2:0] exec_off1;
  wire exec_wide;
  wire [SCH_SLOTDATA_W-1:0] exec_opa;
  wire [SCH_SLOTDATA_W-1:0] exec_opb;
  wire [SCH_DATA_W-1:0] exec_wdata;
  wire [SCH_STRB_W-1:0] exec_wstrb;
  wire [SCH_MEM_ERR_W-1:0] exec_err;
  wire [2*SCH_MEM_ERR_W-1:0] exec_line_err;
  wire rd_valid;
  wire [SCH_LINE_W-1:0] rd_addr;
  wire [SCH_MEM_TAG_W-1:0] rd_tag;
  wire rdrsp_ready;
  wire fill_valid;
  wire [WAY_W-1:0] fill_way;
  wire [SCH_DATA_W-1:0] fill_data;
  wire flush_busy;
  wire err_valid;
  wire [SCH_ERR_CODE_W-1:0] err_code;
  wire [SCH_ERR_INFO_W-1:0] err_info;
  wire log_busy;

  // Request store model: the fields that the proof reads
  reg store_pair[0:RIDS-1];
  reg [SCH_UOP_W-1:0] store_op[0:RIDS-1];
  reg rs_pair;
  reg [SCH_UOP_W-1:0] rs_op;

  always @(posedge clk) begin
    if (alloc_valid) begin
      store_pair[alloc_rqid] <= alloc_pair;
      store_op[alloc_rqid] <= alloc_op;
    end
    if (sch_fau_sched_rs_ren) begin
      rs_pair <= store_pair[sch_fau_sched_rs_rqid];
      rs_op <= store_op[sch_fau_sched_rs_rqid];
    end
  end

  sch_fau_sched dut (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .sch_fau_alloc_valid               (alloc_valid),
      .sch_fau_alloc_rqid                (alloc_rqid),
      .sch_fau_alloc_pair                (alloc_pair),
      .sch_fau_alloc_move                (alloc_move),
      .sch_fau_alloc_full                (alloc_full),
      .sch_fau_alloc_way0                (alloc_way0),
      .sch_fau_alloc_way1                (alloc_way1),
      .sch_fau_alloc_hit0                (alloc_hit0),
      .sch_fau_alloc_hit1                (alloc_hit1),
      .sch_fau_alloc_new0                (alloc_new0),
      .sch_fau_alloc_new1                (alloc_new1),
      .sch_fau_alloc_line0               (alloc_line0),
      .sch_fau_alloc_line1               (alloc_line1),
      .sch_fau_sched_rs_ren              (sch_fau_sched_rs_ren),
      .sch_fau_sched_rs_rqid             (sch_fau_sched_rs_rqid),
      .sch_fau_alloc_rs_src              (2'd0),
      .sch_fau_alloc_rs_rid              ({SCH_FAU_RID_W{1'b0}}),
      .sch_fau_alloc_rs_op               (rs_op),
      .sch_fau_alloc_rs_line0            ({SCH_LINE_W{1'b0}}),
      .sch_fau_alloc_rs_line1            ({SCH_LINE_W{1'b0}}),
      .sch_fau_alloc_rs_pair             (rs_pair),
      .sch_fau_alloc_rs_off0             (3'd0),
      .sch_fau_alloc_rs_off1             (3'd0),
      .sch_fau_alloc_rs_wide             (1'b0),
      .sch_fau_alloc_rs_opa              ({SCH_SLOTDATA_W{1'b0}}),
      .sch_fau_alloc_rs_opb              ({SCH_SLOTDATA_W{1'b0}}),
      .sch_fau_alloc_rs_wdata            ({SCH_DATA_W{1'b0}}),
      .sch_fau_alloc_rs_wstrb            ({SCH_STRB_W{1'b0}}),
      .sch_fau_sched_tag_way             (sch_fau_sched_tag_way),
      .sch_fau_alloc_tag_line            (tag_line),
      .sch_fau_sched_busy                (sch_fau_sched_busy),
      .sch_fau_sched_issue_leave0_valid  (issue_leave0_valid),
      .sch_fau_sched_issue_leave0_way    (issue_leave0_way),
      .sch_fau_sched_issue_leave1_valid  (issue_leave1_valid),
      .sch_fau_sched_issue_leave1_way    (issue_leave1_way),
      .sch_fau_sched_release_leave0_valid(release_leave0_valid),
      .sch_fau_sched_release_leave0_way  (release_leave0_way),
      .sch_fau_sched_release_leave1_valid(release_leave1_valid),
      .sch_fau_sched_release_leave1_way  (release_leave1_way),
      .sch_fau_sched_rqfree0_valid       (rqfree0_valid),
      .sch_fau_sched_rqfree0_rqid        (rqfree0_rqid),
      .sch_fau_sched_rqfree1_valid       (rqfree1_valid),
      .sch_fau_sched_rqfree1_rqid        (rqfree1_rqid),
      .sch_fau_exec_valid                (exec_valid),
      .sch_fau_dp_exec_ready             (exec_ready),
      .sch_fau_exec_rqid                 (exec_rqid),
      .sch_fau_exec_src                  (exec_src),
      .sch_fau_exec_rid                  (exec_rid),
      .sch_fau_exec_op                   (exec_op),
      .sch_fau_exec_line0                (exec_line0),
      .sch_fau_exec_line1                (exec_line1),
      .sch_fau_exec_way0                 (exec_way0),
      .sch_fau_exec_way1                 (exec_way1),
      .sch_fau_exec_pair                 (exec_pair),
      .sch_fau_exec_off0                 (exec_off0),
      .sch_fau_exec_off1                 (exec_off1),
      .sch_fau_exec_wide                 (exec_wide),
      .sch_fau_exec_opa                  (exec_opa),
      .sch_fau_exec_opb                  (exec_opb),
      .sch_fau_exec_wdata                (exec_wdata),
      .sch_fau_exec_wstrb                (exec_wstrb),
      .sch_fau_exec_err                  (exec_err),
      .sch_fau_exec_line_err             (exec_line_err),
      .sch_fau_mem_rd_valid              (rd_valid),
      .sch_mem_fau_rd_ready              (rd_ready),
      .sch_fau_mem_rd_addr               (rd_addr),
      .sch_fau_mem_rd_tag                (rd_tag),
      .sch_mem_fau_rdrsp_valid           (rdrsp_valid),
      .sch_fau_mem_rdrsp_ready           (rdrsp_ready),
      .sch_mem_fau_rdrsp_tag             (rdrsp_tag),
      .sch_mem_fau_rdrsp_data            (rdrsp_data),
      .sch_mem_fau_rdrsp_err             (rdrsp_err),
      .sch_fau_fill_valid                (fill_valid),
      .sch_fau_dp_fill_ready             (fill_ready),
      .sch_fau_fill_way                  (fill_way),
      .sch_fau_fill_data                 (fill_data),
      .sch_fau_dp_fill_done_valid        (fill_done_valid),
      .sch_fau_dp_fill_done_way          (fill_done_way),
      .sch_fau_dp_wrpost_valid           (wrpost_valid),
      .sch_fau_dp_wrpost_way             (wrpost_way),
      .sch_fau_dp_wrack_valid            (wrack_valid),
      .sch_fau_dp_wrack_way              (wrack_way),
      .sch_fau_dp_wrack_err              (wrack_err),
      .sch_fau_dp_release_valid          (release_valid),
      .sch_fau_dp_release_rqid           (release_rqid),
      .sch_fau_maint_flush_start         (flush_start),
      .sch_fau_sched_flush_busy          (flush_busy),
      .sch_fau_sched_err_valid           (err_valid),
      .sch_fau_sched_err_code            (err_code),
      .sch_fau_sched_err_info            (err_info),
      .sch_fau_sched_log_busy            (log_busy),
      .sch_fau_sched_err_ready           (err_ready)
  );

  // Probes of the scheduler, tied to its nets by the proof script
  wire probe_s1_valid;
  wire probe_s1_wrback;
  wire [WAY_W-1:0] probe_s1_way;
  wire [WAY_W-1:0] probe_s1_partner;
  wire [LINES*SCH_MEM_ERR_W-1:0] probe_way_err;
  wire [LINES-1:0] probe_s1_gap;
  wire [RQ_W-1:0] probe_s1_rq;
  wire probe_s1_pair;
  wire probe_s1_move;
  wire [WAY_W-1:0] probe_s1_way0;
  wire [WAY_W-1:0] probe_s1_way1;
  wire [LINES-1:0] probe_s1_ways;
  wire probe_s1_go;
  wire probe_s2_valid;
  wire probe_s2_wrback;
  wire probe_s2_move;
  wire [RQ_W-1:0] probe_s2_rq;
  wire [WAY_W-1:0] probe_s2_way0;
  wire [WAY_W-1:0] probe_s2_way1;
  wire [LINES-1:0] probe_s2_ways;
  wire [LINES-1:0] probe_issued_ways;
  wire [LINES-1:0] probe_q_valid;
  wire [LINES*RQ_W-1:0] probe_q_head;
  wire [LINES*RQ_W-1:0] probe_q_tail;
  wire [LINES-1:0] probe_q_tail_slot;
  wire [LINES-1:0] probe_q_ready;
  wire [LINES-1:0] probe_q_held;
  wire [LINES-1:0] probe_q_blocked;
  wire [LINES-1:0] probe_q_head_pair;
  wire [LINES-1:0] probe_q_head_move;
  wire [LINES*WAY_W-1:0] probe_q_head_way0;
  wire [LINES*WAY_W-1:0] probe_q_head_way1;
  wire probe_rel_valid;
  wire [RQ_W-1:0] probe_rel_rq;
  wire probe_rel_pair;
  wire [WAY_W-1:0] probe_rel_way0;
  wire [WAY_W-1:0] probe_rel_way1;
  wire [HEADSETS-1:0] probe_ck_valid;
  wire [HEADSETS*WAY_W-1:0] probe_ck_way;
  wire [HEADSETS*RQ_W-1:0] probe_ck_rq;
  wire [HEADSETS-1:0] probe_ck_slot;
  wire [RIDS-1:0] probe_rq_pair;
  wire [RIDS-1:0] probe_rq_move;
  wire [RIDS-1:0] probe_rq_head0;
  wire [RIDS-1:0] probe_rq_head1;
  wire [RIDS*WAY_W-1:0] probe_rq_way0;
  wire [RIDS*WAY_W-1:0] probe_rq_way1;
  wire [RIDS*(RQ_W+1)-1:0] probe_rq_next0;
  wire [RIDS*(RQ_W+1)-1:0] probe_rq_next1;
  wire [LINES-1:0] probe_dirty;
  wire [LINES-1:0] probe_wrback_pend;
  wire probe_fill_running;
  wire [LINES-1:0] probe_fill_pend;
  wire probe_fill_sel_valid;
  wire [WAY_W-1:0] probe_fill_sel_way;
  wire probe_fill_fr_valid;
  wire [WAY_W-1:0] probe_fill_fr_way;
  wire probe_fill_fh_valid;
  wire [WAY_W-1:0] probe_fill_fh_way;
  wire [LINES-1:0] probe_s1_way_mask;
  wire [LINES-1:0] probe_s1_partner_mask;
  wire [LINES-1:0] probe_s1_way0_mask;
  wire [LINES-1:0] probe_s1_way1_mask;

  // Handshakes
  wire issue = exec_valid && exec_ready && (exec_op != SCH_UOP_WRBACK);
  wire wrback = exec_valid && exec_ready && (exec_op == SCH_UOP_WRBACK);
  wire fill_take = fill_valid && fill_ready;
  wire rd_take = rd_valid && rd_ready;
  wire rsp_take = rdrsp_valid && rdrsp_ready;
  wire s1_leave = probe_s1_go && !probe_s1_wrback && !probe_s1_move;
  wire s1_hold = probe_s1_go && !probe_s1_wrback && probe_s1_move;

  // Reference state of the requests
  reg [RIDS-1:0] live;
  reg [RIDS-1:0] queued;
  reg [RIDS-1:0] went;
  reg [RIDS-1:0] issued;
  reg [RIDS-1:0] done;
  reg [RIDS-1:0] is_pair;
  reg [RIDS-1:0] is_move;
  reg [WAY_W-1:0] way0_of[0:RIDS-1];
  reg [WAY_W-1:0] way1_of[0:RIDS-1];
  reg [RIDS-1:0] older[0:RIDS-1];
  reg [AGE_W-1:0] age[0:RIDS-1];

  // Reference counts of the ways
  reg [3:0] entries[0:LINES-1];
  reg [7:0] writes[0:LINES-1];
  reg [LINES-1:0] reading;
  reg [2:0] fills[0:LINES-1];
  reg [2:0] since[0:LINES-1];
  reg [LINES-1:0] busy_last;

  function automatic [LINES-1:0] way_bit;
    input [WAY_W-1:0] way;
    begin
      way_bit = {{(LINES - 1) {1'b0}}, 1'b1} << way;
    end
  endfunction

  function automatic [RIDS-1:0] rq_bit;
    input [RQ_W-1:0] rq;
    begin
      rq_bit = {{(RIDS - 1) {1'b0}}, 1'b1} << rq;
    end
  endfunction

  function automatic [LINES-1:0] ways_of;
    input valid;
    input [WAY_W-1:0] way0;
    input [WAY_W-1:0] way1;
    begin
      ways_of = valid ? (way_bit(way0) | way_bit(way1)) : {LINES{1'b0}};
    end
  endfunction

  // Requests on each way, and the ways of each request
  reg [RIDS-1:0] on_way[0:LINES-1];
  reg [LINES-1:0] ways_rq[0:RIDS-1];
  reg [LINES-1:0] alloc_ways;

  always @(*) begin
    for (int r = 0; r < RIDS; r = r + 1) begin
      ways_rq[r] = way_bit(way0_of[r]) | way_bit(way1_of[r]);
    end
    for (int w = 0; w < LINES; w = w + 1) begin
      for (int r = 0; r < RIDS; r = r + 1) begin
        on_way[w][r] = ways_rq[r][w];
      end
    end
    alloc_ways = ways_of(alloc_valid, alloc_way0, alloc_way1);
  end

  // Request ids freed in this cycle
  reg [RIDS-1:0] freeing;

  always @(*) begin
    freeing = (rqfree0_valid ? rq_bit(rqfree0_rqid) : {RIDS{1'b0}}) |
        (rqfree1_valid ? rq_bit(rqfree1_rqid) : {RIDS{1'b0}});
  end

  // Leave reports of this cycle per way
  reg [LINES-1:0] leave_report;

  always @(*) begin
    leave_report = ways_of(issue_leave0_valid, issue_leave0_way, issue_leave0_way) |
        ways_of(issue_leave1_valid, issue_leave1_way, issue_leave1_way) |
        ways_of(release_leave0_valid, release_leave0_way, release_leave0_way) |
        ways_of(release_leave1_valid, release_leave1_way, release_leave1_way);
  end

  // Update the reference state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= {RIDS{1'b0}};
      queued <= {RIDS{1'b0}};
      went <= {RIDS{1'b0}};
      issued <= {RIDS{1'b0}};
      done <= {RIDS{1'b0}};
      reading <= {LINES{1'b0}};
      busy_last <= {LINES{1'b0}};
      for (int r = 0; r < RIDS; r = r + 1) begin
        older[r] <= {RIDS{1'b0}};
        age[r] <= {AGE_W{1'b0}};
        is_pair[r] <= 1'b0;
        is_move[r] <= 1'b0;
        way0_of[r] <= {WAY_W{1'b0}};
        way1_of[r] <= {WAY_W{1'b0}};
      end
      for (int w = 0; w < LINES; w = w + 1) begin
        entries[w] <= 4'd0;
        writes[w] <= 8'd0;
        fills[w] <= 3'd0;
        since[w] <= 3'd7;
      end
    end else begin
      busy_last <= sch_fau_sched_busy;

      // Count the cycles a request owns its lines before its issue
      for (int r = 0; r < RIDS; r = r + 1) begin
        if (live[r] && !issued[r] && ((older[r] & live & ~done) == {RIDS{1'b0}}) &&
            (age[r] != {AGE_W{1'b1}})) begin
          age[r] <= age[r] + 1'b1;
        end
      end

      // Free, issue, leave and release
      live <= live & ~freeing;
      went <= went & ~freeing;
      issued <= issued & ~freeing;
      done <= done & ~freeing;
      for (int r = 0; r < RIDS; r = r + 1) begin
        older[r] <= freeing[r] ? {RIDS{1'b0}} : (older[r] & ~freeing);
      end
      if (s1_leave) begin
        queued[probe_s1_rq] <= 1'b0;
      end
      if (s1_hold) begin
        went[probe_s1_rq] <= 1'b1;
      end
      if (probe_rel_valid) begin
        queued[probe_rel_rq] <= 1'b0;
      end
      if (issue) begin
        issued[exec_rqid] <= 1'b1;
        if (!is_move[exec_rqid]) begin
          done[exec_rqid] <= 1'b1;
        end
      end
      if (release_valid) begin
        done[release_rqid] <= 1'b1;
      end

      // Allocation of a request behind every live one on its ways
      if (alloc_valid) begin
        live[alloc_rqid] <= 1'b1;
        queued[alloc_rqid] <= 1'b1;
        went[alloc_rqid] <= 1'b0;
        issued[alloc_rqid] <= 1'b0;
        done[alloc_rqid] <= 1'b0;
        is_pair[alloc_rqid] <= alloc_pair;
        is_move[alloc_rqid] <= alloc_move;
        way0_of[alloc_rqid] <= alloc_way0;
        way1_of[alloc_rqid] <= alloc_way1;
        age[alloc_rqid] <= {AGE_W{1'b0}};
        for (int r = 0; r < RIDS; r = r + 1) begin
          older[alloc_rqid][r] <= live[r] && !freeing[r] && ((ways_rq[r] & alloc_ways) != {LINES{1'b0}});
          older[r][alloc_rqid] <= 1'b0;
        end
      end

      // Queue counts as allocation sees them, writes, reads and fills
      for (int w = 0; w < LINES; w = w + 1) begin
        entries[w] <= entries[w] + alloc_ways[w] - leave_report[w];
        writes[w] <= writes[w] + (wrpost_valid && (wrpost_way == w)) -
            (wrack_valid && (wrack_way == w));
        fills[w] <= fills[w] + (fill_take && (fill_way == w)) -
            (fill_done_valid && (fill_done_way == w));
        if (wrback && (exec_way0 == w) || issue && ((exec_way0 == w) || (exec_way1 == w))) begin
          since[w] <= 3'd0;
        end else if (since[w] != 3'd7) begin
          since[w] <= since[w] + 1'b1;
        end
      end
      if (rd_take) begin
        reading[rd_tag[WAY_W-1:0]] <= 1'b1;
      end
      if (rsp_take) begin
        reading[rdrsp_tag[WAY_W-1:0]] <= 1'b0;
      end
    end
  end

  // Environment
  always @(posedge clk) begin
    if (rst_n) begin
      // cut alloc->sched: a request id is allocated only after it was freed
      assume (!alloc_valid || !live[alloc_rqid]);
      // cut alloc->sched: a two-line request names two ways, one line names way0 twice
      assume (!alloc_valid || (alloc_pair ? (alloc_way0 != alloc_way1) :
          ((alloc_way1 == alloc_way0) && !alloc_hit1 && !alloc_new1)));
      // cut alloc->sched: a new line takes a way with no queue that was not busy
      assume (!alloc_valid || alloc_hit0 || ((entries[alloc_way0] == 4'd0) && !busy_last[alloc_way0]));
      assume (!alloc_valid || !alloc_pair || alloc_hit1 ||
          ((entries[alloc_way1] == 4'd0) && !busy_last[alloc_way1]));
      // cut alloc->sched: the request store holds no write-back, and MOVE only for a move
      assume (!alloc_valid || ((alloc_op != SCH_UOP_WRBACK) &&
          ((alloc_op == SCH_UOP_MOVE) == alloc_move)));
      // cut dp->sched: a release names an issued MOVE once
      assume (!release_valid || (issued[release_rqid] && is_move[release_rqid] &&
          !done[release_rqid]));
      // cut dp->sched: a fill ends only for fill data the datapath took
      assume (!fill_done_valid || (fills[fill_done_way] != 3'd0));
      // cut dp->sched: an acknowledgment follows a posted write, and posts stay within credit
      assume (!wrack_valid || (writes[wrack_way] != 8'd0));
      assume (!wrpost_valid || (writes[wrpost_way] != 8'hff));

      // Card memory answers only reads in flight
      assume (!rdrsp_valid || (reading[rdrsp_tag[WAY_W-1:0]] &&
          (rdrsp_tag[SCH_MEM_TAG_W-1:WAY_W] == 0) && (rdrsp_err != 2'd3)));
    end
  end

`ifdef PROGRESS
  // Neighbours that answer after fixed waits
  reg [MEM_WAIT-1:0] mem_valid;
  reg [WAY_W-1:0] mem_way[0:MEM_WAIT-1];
  reg [FILL_WAIT-1:0] filled_valid;
  reg [WAY_W-1:0] filled_way[0:FILL_WAIT-1];
  reg [RELEASE_WAIT-1:0] move_valid;
  reg [RQ_W-1:0] move_rqid[0:RELEASE_WAIT-1];
  reg [POST_WAIT-1:0] post_valid;
  reg [WAY_W-1:0] post_way[0:POST_WAIT-1];
  reg [ACK_WAIT-1:0] ack_valid;
  reg [WAY_W-1:0] ack_way[0:ACK_WAIT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_valid <= {MEM_WAIT{1'b0}};
      filled_valid <= {FILL_WAIT{1'b0}};
      move_valid <= {RELEASE_WAIT{1'b0}};
      post_valid <= {POST_WAIT{1'b0}};
      ack_valid <= {ACK_WAIT{1'b0}};
    end else begin
      mem_valid <= {mem_valid[MEM_WAIT-2:0], rd_take};
      filled_valid <= {filled_valid[FILL_WAIT-2:0], fill_take};
      move_valid <= {move_valid[RELEASE_WAIT-2:0], issue && is_move[exec_rqid]};
      post_valid <= {post_valid[POST_WAIT-2:0], issue && !is_move[exec_rqid]};
      ack_valid <= {ack_valid[ACK_WAIT-2:0], wrpost_valid};
    end
  end

  always @(posedge clk) begin
    mem_way[0] <= rd_tag[WAY_W-1:0];
    filled_way[0] <= fill_way;
    move_rqid[0] <= exec_rqid;
    post_way[0] <= exec_way0;
    ack_way[0] <= wrpost_way;
    for (int n = 1; n < MEM_WAIT; n = n + 1) mem_way[n] <= mem_way[n-1];
    for (int n = 1; n < FILL_WAIT; n = n + 1) filled_way[n] <= filled_way[n-1];
    for (int n = 1; n < RELEASE_WAIT; n = n + 1) move_rqid[n] <= move_rqid[n-1];
    for (int n = 1; n < POST_WAIT; n = n + 1) post_way[n] <= post_way[n-1];
    for (int n = 1; n < ACK_WAIT; n = n + 1) ack_way[n] <= ack_way[n-1];
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (exec_ready && fill_ready && rd_ready && err_ready);
`ifdef SMALL_LOAD
      // Let two requests at a time use three ways, to keep the solver fast
      assume (!alloc_valid || (($countones(live) < 2) && (alloc_way0 < 3'd3) && (alloc_way1 < 3'd3)));
      assume (!flush_start);
`endif
`ifdef QUICK_COVER
      // Use request ids 0 and 1 on ways 0 and 1, with clean fills
      assume (!alloc_valid || ((alloc_rqid < 3'd2) && (alloc_way0 < 3'd2) && (alloc_way1 < 3'd2)));
      assume (!rdrsp_valid || (rdrsp_err == SCH_MEM_OK));
`else
      assume (!wrack_err);
`endif
      assume (rdrsp_valid == mem_valid[MEM_WAIT-1]);
      assume (rdrsp_tag == {{(SCH_MEM_TAG_W - WAY_W) {1'b0}}, mem_way[MEM_WAIT-1]});
      assume (fill_done_valid == filled_valid[FILL_WAIT-1]);
      assume (fill_done_way == filled_way[FILL_WAIT-1]);
      assume (release_valid == move_valid[RELEASE_WAIT-1]);
      assume (release_rqid == move_rqid[RELEASE_WAIT-1]);
      assume (wrpost_valid == post_valid[POST_WAIT-1]);
      assume (wrpost_way == post_way[POST_WAIT-1]);
      assume (wrack_valid == ack_valid[ACK_WAIT-1]);
      assume (wrack_way == ack_way[ACK_WAIT-1]);
    end
  end

`ifndef QUICK_COVER
  // A request that owns its lines issues within the bound
  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < RIDS; r = r + 1) begin
        assert (!live[r] || issued[r] || (age[r] < HEAD_BOUND));
      end
    end
  end

`ifdef HELPERS
  // Tie the waits of the environment to the reference counts
  reg [LINES-1:0] mem_on;
  reg [2:0] fill_wait[0:LINES-1];
  reg [7:0] ack_wait[0:LINES-1];
  reg [RIDS-1:0] release_wait;

  always @(*) begin
    mem_on = {LINES{1'b0}};
    release_wait = {RIDS{1'b0}};
    for (int w = 0; w < LINES; w = w + 1) begin
      fill_wait[w] = 3'd0;
      ack_wait[w]  = 8'd0;
    end
    for (int n = 0; n < MEM_WAIT; n = n + 1) begin
      if (mem_valid[n]) mem_on = mem_on | way_bit(mem_way[n]);
    end
    for (int n = 0; n < FILL_WAIT; n = n + 1) begin
      if (filled_valid[n]) fill_wait[filled_way[n]] = fill_wait[filled_way[n]] + 1'b1;
    end
    for (int n = 0; n < ACK_WAIT; n = n + 1) begin
      if (ack_valid[n]) ack_wait[ack_way[n]] = ack_wait[ack_way[n]] + 1'b1;
    end
    for (int n = 0; n < RELEASE_WAIT; n = n + 1) begin
      if (move_valid[n]) release_wait = release_wait | rq_bit(move_rqid[n]);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (reading == mem_on);
      assert ((issued & is_move & ~done) == release_wait);
      for (int w = 0; w < LINES; w = w + 1) begin
        assert (fills[w] == fill_wait[w]);
        assert (writes[w] == ack_wait[w]);
      end
      for (int n = 0; n < RELEASE_WAIT; n = n + 1) begin
        for (int m = n + 1; m < RELEASE_WAIT; m = m + 1) begin
          assert (!(move_valid[n] && move_valid[m] && (move_rqid[n] == move_rqid[m])));
        end
      end
      for (int n = 0; n < MEM_WAIT; n = n + 1) begin
        for (int m = n + 1; m < MEM_WAIT; m = m + 1) begin
          assert (!(mem_valid[n] && mem_valid[m] && (mem_way[n] == mem_way[m])));
        end
      end

      assert (probe_fill_running);

      // A way sits in at most one stage of its fill, and only a way in use fills
      for (int w = 0; w < LINES; w = w + 1) begin
        assert (probe_fill_pend[w] + (probe_fill_sel_valid && (probe_fill_sel_way == w)) +
            (probe_fill_fr_valid && (probe_fill_fr_way == w)) +
            (probe_fill_fh_valid && (probe_fill_fh_way == w)) +
            (rd_valid && (rd_tag[WAY_W-1:0] == w)) + reading[w] +
            (fill_valid && (fill_way == w)) + fills[w] <= 1);
`ifdef SMALL_LOAD
        if (w >= 3) begin
          assert (!probe_fill_pend[w] && !(probe_fill_sel_valid && (probe_fill_sel_way == w)) &&
              !(probe_fill_fr_valid && (probe_fill_fr_way == w)) &&
              !(probe_fill_fh_valid && (probe_fill_fh_way == w)) &&
              !(rd_valid && (rd_tag[WAY_W-1:0] == w)) && !reading[w] &&
              !(fill_valid && (fill_way == w)) && (fills[w] == 3'd0));
        end
`endif
      end

      // No failed write, so no line owes a write-back
      assert (probe_dirty == {LINES{1'b0}});
      assert (probe_wrback_pend == {LINES{1'b0}});
      assert (!(probe_s1_valid && probe_s1_wrback));
      assert (!(probe_s2_valid && probe_s2_wrback));

      // A request counts only while it owns its lines
      for (int r = 0; r < RIDS; r = r + 1) begin
        if (live[r] && !issued[r] && ((older[r] & live & ~done) != {RIDS{1'b0}})) begin
          assert (age[r] == {AGE_W{1'b0}});
        end
      end
`ifdef SMALL_LOAD
      assert ($countones(live) <= 2);
      for (int r = 0; r < RIDS; r = r + 1) begin
        if (live[r]) begin
          assert ((way0_of[r] < 3'd3) && (way1_of[r] < 3'd3));
        end
      end
`endif
    end
  end
`endif
`endif
`endif

  // Properties
  reg [RIDS-1:0] ahead;
  reg stalled;
  reg [RQ_W-1:0] stalled_rqid;
  reg [SCH_UOP_W-1:0] stalled_op;
  reg [WAY_W-1:0] stalled_way0;
  reg [WAY_W-1:0] stalled_way1;
  reg stalled_pair;
  reg [3:0] leave_count[0:LINES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled <= 1'b0;
    end else begin
      stalled <= exec_valid && !exec_ready;
    end
  end

  always @(posedge clk) begin
    stalled_rqid <= exec_rqid;
    stalled_op <= exec_op;
    stalled_way0 <= exec_way0;
    stalled_way1 <= exec_way1;
    stalled_pair <= exec_pair;
  end

  always @(*) begin
    for (int w = 0; w < LINES; w = w + 1) begin
      leave_count[w] = (issue_leave0_valid && (issue_leave0_way == w)) +
          (issue_leave1_valid && (issue_leave1_way == w)) +
          (release_leave0_valid && (release_leave0_way == w)) +
          (release_leave1_valid && (release_leave1_way == w));
    end
  end

  always @(*) begin
    ahead = older[exec_rqid] & live & ~done;
  end

  // The bound task checks the bound alone, because the prove and bmc tasks cover the rules
`ifndef BOUND_ONLY
  always @(posedge clk) begin
    if (rst_n) begin
      // Issued exactly once, to the ways it was allocated
      if (issue) begin
        assert (live[exec_rqid] && !issued[exec_rqid]);
        assert (exec_way0 == way0_of[exec_rqid]);
        assert (exec_way1 == way1_of[exec_rqid]);
        assert (exec_pair == is_pair[exec_rqid]);
        assert (!exec_pair || (exec_way0 != exec_way1));
      end

      // Fill errors that the datapath can answer
      assert ((exec_err != 2'd3) && (exec_line_err[1:0] != 2'd3) && (exec_line_err[3:2] != 2'd3));

      // One owner per line, in arrival order
      if (issue) begin
        assert (ahead == {RIDS{1'b0}});
      end

      // Read-modify-write gap
      if (issue || wrback) begin
        assert (since[exec_way0] >= SCH_FAU_RMW_GAP - 1);
        assert (since[exec_way1] >= SCH_FAU_RMW_GAP - 1);
      end

      // Issue holds until taken
      if (stalled) begin
        assert (exec_valid && (exec_rqid == stalled_rqid) && (exec_op == stalled_op));
        assert ((exec_way0 == stalled_way0) && (exec_way1 == stalled_way1));
        assert (exec_pair == stalled_pair);
      end

      // Leave reports name a queued way once
      for (int w = 0; w < LINES; w = w + 1) begin
        assert (leave_count[w] <= 4'd1);
        assert (leave_count[w] <= entries[w]);
        assert (entries[w] - leave_count[w] <= $countones(live & ~freeing));
      end

      // Frees follow the issue or release
      if (rqfree0_valid) begin
        assert (live[rqfree0_rqid] && done[rqfree0_rqid] && !queued[rqfree0_rqid]);
      end
      if (rqfree1_valid) begin
        assert (live[rqfree1_rqid] && done[rqfree1_rqid] && !queued[rqfree1_rqid]);
        assert (!(rqfree0_valid && (rqfree0_rqid == rqfree1_rqid)));
      end
    end
  end
`endif

`ifdef HELPERS
  // Helper invariants
  wire s1_req = probe_s1_valid && !probe_s1_wrback;
  wire s2_req = probe_s2_valid && !probe_s2_wrback;
  wire s1_ready = s1_req && !probe_s1_gap[probe_s1_way0] && !probe_s1_gap[probe_s1_way1];
  reg [LINES-1:0] reported;
  reg [RQ_W-1:0] head_of[0:LINES-1];
  reg [RQ_W-1:0] tail_of[0:LINES-1];

  reg [LINES-1:0] check_pending;

  always @(*) begin
    check_pending = {LINES{1'b0}};
    for (int k = 0; k < HEADSETS; k = k + 1) begin
      if (probe_ck_valid[k]) begin
        check_pending = check_pending | way_bit(probe_ck_way[k*WAY_W+:WAY_W]);
      end
    end
    for (int w = 0; w < LINES; w = w + 1) begin
      head_of[w] = probe_q_head[w*RQ_W+:RQ_W];
      tail_of[w] = probe_q_tail[w*RQ_W+:RQ_W];
    end
  end

  // The next request behind a queued one on a way
  function automatic [RQ_W:0] next_on;
    input [WAY_W-1:0] way;
    input [RQ_W-1:0] rq;
    reg found;
    reg between;
    begin
      next_on = {RQ_W + 1{1'b0}};
      found = 1'b0;
      for (int n = 0; n < RIDS; n = n + 1) begin
        if (queued[n] && on_way[way][n] && older[n][rq]) begin
          between = 1'b0;
          for (int m = 0; m < RIDS; m = m + 1) begin
            if (queued[m] && on_way[way][m] && older[n][m] && older[m][rq]) begin
              between = 1'b1;
            end
          end
          if (!between) begin
            found = 1'b1;
            next_on = {n[RQ_W-1:0], (is_pair[n] && (way1_of[n] == way))};
          end
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      assert (start == 2'b11);

      // Request flags
      assert ((queued & ~live) == {RIDS{1'b0}});
      assert ((issued & ~live) == {RIDS{1'b0}});
      assert ((done & ~live) == {RIDS{1'b0}});
      assert ((went & ~queued & ~issued) == {RIDS{1'b0}});
      assert ((went & ~is_move) == {RIDS{1'b0}});
      assert ((issued & ~done & ~is_move) == {RIDS{1'b0}});
      assert ((queued & done & is_move) == (probe_rel_valid ? rq_bit(probe_rel_rq) : {RIDS{1'b0}}));
      assert ((queued & done & ~is_move) == {RIDS{1'b0}});
      assert ((queued & is_move & issued & ~went) == {RIDS{1'b0}});
      assert ((issued & is_move & ~went) == {RIDS{1'b0}});
      for (int r = 0; r < RIDS; r = r + 1) begin
        assert (!older[r][r]);
        if (live[r]) begin
          assert (probe_rq_pair[r] == is_pair[r]);
          assert (probe_rq_move[r] == is_move[r]);
          assert (probe_rq_way0[r*WAY_W+:WAY_W] == way0_of[r]);
          assert (probe_rq_way1[r*WAY_W+:WAY_W] == way1_of[r]);
          assert (is_pair[r] ? (way0_of[r] != way1_of[r]) : (way1_of[r] == way0_of[r]));
        end
        // Done and left the queues: freed in this cycle
        if (live[r] && done[r] && !queued[r]) begin
          assert ((rqfree0_valid && (rqfree0_rqid == r)) || (rqfree1_valid && (rqfree1_rqid == r)));
        end
        if (live[r] && !done[r] && !queued[r]) begin
          assert (s2_req && (probe_s2_rq == r));
        end
        for (int q = 0; q < RIDS; q = q + 1) begin
          if ((q != r) && live[r] && live[q] && ((ways_rq[r] & ways_rq[q]) != {LINES{1'b0}})) begin
            assert (older[r][q] != older[q][r]);
          end
          if (older[r][q]) begin
            assert (live[r] && live[q] && ((ways_rq[r] & ways_rq[q]) != {LINES{1'b0}}));
          end
          for (int p = 0; p < RIDS; p = p + 1) begin
            if (older[r][q] && older[q][p] && ((ways_rq[r] & ways_rq[p]) != {LINES{1'b0}})) begin
              assert (older[r][p]);
            end
          end
          // Requests leave their ways in arrival order
          if (older[r][q] && queued[r] && ((ways_rq[r] & ways_rq[q]) != {LINES{1'b0}})) begin
            assert (queued[q] || done[q] || (s2_req && (probe_s2_rq == q)));
          end
          if (older[r][q] && (issued[r] || (s2_req && (probe_s2_rq == r)) ||
              (s1_ready && (probe_s1_rq == r)))) begin
            assert (done[q]);
          end
        end
      end

      // Fill errors kept per way
      for (int w = 0; w < LINES; w = w + 1) begin
        assert (probe_way_err[w*SCH_MEM_ERR_W+:SCH_MEM_ERR_W] != 2'd3);
      end

      // Queues against the reference
      for (int w = 0; w < LINES; w = w + 1) begin
        assert (probe_q_valid[w] == ((queued & on_way[w]) != {RIDS{1'b0}}));
        assert (entries[w] == $countones(queued & on_way[w]) + leave_report[w]);
        if (probe_q_valid[w]) begin
          assert (queued[head_of[w]] && on_way[w][head_of[w]]);
          assert ((older[head_of[w]] & queued & on_way[w]) == {RIDS{1'b0}});
          assert (queued[tail_of[w]] && on_way[w][tail_of[w]]);
          assert (probe_q_tail_slot[w] == (is_pair[tail_of[w]] && (way1_of[tail_of[w]] == w)));
          for (int r = 0; r < RIDS; r = r + 1) begin
            if (queued[r] && on_way[w][r] && (r != tail_of[w])) begin
              assert (older[tail_of[w]][r]);
            end
          end
        end
        if (probe_q_valid[w] && !check_pending[w]) begin
          assert (probe_q_head_pair[w] == is_pair[head_of[w]]);
          assert (probe_q_head_move[w] == is_move[head_of[w]]);
          assert (probe_q_head_way0[w*WAY_W+:WAY_W] == way0_of[head_of[w]]);
          assert (probe_q_head_way1[w*WAY_W+:WAY_W] == way1_of[head_of[w]]);
        end
        if (probe_q_ready[w]) begin
          assert (probe_q_valid[w] && !check_pending[w]);
          assert (probe_q_valid[way0_of[head_of[w]]] && (head_of[way0_of[head_of[w]]] == head_of[w]));
          assert (probe_q_valid[way1_of[head_of[w]]] && (head_of[way1_of[head_of[w]]] == head_of[w]));
        end
        assert (probe_q_held[w] == ((queued & went & on_way[w]) != {RIDS{1'b0}}));
        if (probe_q_held[w]) begin
          assert (probe_q_blocked[w]);
        end
      end

      // Links and head flags
      for (int r = 0; r < RIDS; r = r + 1) begin
        assert (probe_rq_head0[r] == (queued[r] && probe_q_valid[way0_of[r]] &&
            (head_of[way0_of[r]] == r)));
        assert (probe_rq_head1[r] == (queued[r] && is_pair[r] && probe_q_valid[way1_of[r]] &&
            (head_of[way1_of[r]] == r)));
        if (queued[r] && went[r]) begin
          assert (probe_rq_head0[r] && (probe_rq_head1[r] || !is_pair[r]));
        end
        if (queued[r] && (r != tail_of[way0_of[r]])) begin
          assert (probe_rq_next0[r*(RQ_W+1)+:RQ_W+1] == next_on(way0_of[r], r[RQ_W-1:0]));
        end
        if (queued[r] && is_pair[r] && (r != tail_of[way1_of[r]])) begin
          assert (probe_rq_next1[r*(RQ_W+1)+:RQ_W+1] == next_on(way1_of[r], r[RQ_W-1:0]));
        end
      end

      // Head checks in flight name the head of their way
      for (int q = 0; q < HEADSETS; q = q + 1) begin
        if (probe_ck_valid[q]) begin
          assert (probe_q_valid[probe_ck_way[q*WAY_W+:WAY_W]]);
          assert (head_of[probe_ck_way[q*WAY_W+:WAY_W]] == probe_ck_rq[q*RQ_W+:RQ_W]);
          assert (queued[probe_ck_rq[q*RQ_W+:RQ_W]] && !went[probe_ck_rq[q*RQ_W+:RQ_W]]);
          assert (probe_ck_slot[q] == (is_pair[probe_ck_rq[q*RQ_W+:RQ_W]] &&
              (way1_of[probe_ck_rq[q*RQ_W+:RQ_W]] == probe_ck_way[q*WAY_W+:WAY_W])));
          assert (!probe_q_ready[probe_ck_way[q*WAY_W+:WAY_W]]);
        end
      end

      // Move release in flight
      if (probe_rel_valid) begin
        assert (live[probe_rel_rq] && queued[probe_rel_rq] && went[probe_rel_rq]);
        assert (issued[probe_rel_rq] && done[probe_rel_rq]);
        assert (probe_rel_pair == is_pair[probe_rel_rq]);
        assert (probe_rel_way0 == way0_of[probe_rel_rq]);
        assert (probe_rel_way1 == way1_of[probe_rel_rq]);
      end

      // Issue stages
      assert (probe_s1_ways == ways_of(probe_s1_valid, probe_s1_way0, probe_s1_way1));
      assert (probe_s1_way_mask == way_bit(probe_s1_way));
      assert (probe_s1_partner_mask == way_bit(probe_s1_partner));
      assert (probe_s1_way0_mask == way_bit(probe_s1_way0));
      assert (probe_s1_way1_mask == way_bit(probe_s1_way1));
      assert (probe_s2_ways == ways_of(probe_s2_valid, probe_s2_way0, probe_s2_way1));
      assert ((probe_s1_ways & probe_s2_ways & ~probe_s1_gap) == {LINES{1'b0}});
      assert ((probe_s1_ways & probe_issued_ways & ~probe_s1_gap) == {LINES{1'b0}});
      assert ((probe_s2_ways & probe_issued_ways) == {LINES{1'b0}});
      for (int w = 0; w < LINES; w = w + 1) begin
        assert (probe_issued_ways[w] == (since[w] == 3'd0));
        if (probe_s1_ways[w] && !probe_s1_gap[w]) begin
          assert (since[w] >= 3'd2);
        end
        if (probe_s2_ways[w]) begin
          assert (since[w] >= 3'd3);
        end
      end
      if (probe_s1_valid) begin
        assert (!probe_s1_gap[probe_s1_way]);
        assert (probe_s1_partner == ((probe_s1_way == probe_s1_way0) ? probe_s1_way1 : probe_s1_way0));
      end
      if (probe_s1_valid && probe_s1_wrback) begin
        assert (probe_s1_way0 == probe_s1_way && probe_s1_way1 == probe_s1_way);
      end
      if (probe_s2_valid && probe_s2_wrback) begin
        assert (probe_s2_way0 == probe_s2_way1);
      end
      if (s1_req) begin
        assert (queued[probe_s1_rq] && !went[probe_s1_rq] && !issued[probe_s1_rq]);
        assert (probe_s1_pair == is_pair[probe_s1_rq]);
        assert (probe_s1_move == is_move[probe_s1_rq]);
        assert (probe_s1_way0 == way0_of[probe_s1_rq]);
        assert (probe_s1_way1 == way1_of[probe_s1_rq]);
        assert ((probe_s1_way == probe_s1_way0) || (probe_s1_way == probe_s1_way1));
        assert (probe_q_valid[probe_s1_way0] && (head_of[probe_s1_way0] == probe_s1_rq));
        assert (probe_q_valid[probe_s1_way1] && (head_of[probe_s1_way1] == probe_s1_rq));
        if (s1_ready) begin
          assert ((older[probe_s1_rq] & live & ~done) == {RIDS{1'b0}});
        end
      end
      if (s2_req) begin
        assert (live[probe_s2_rq] && !issued[probe_s2_rq] && !done[probe_s2_rq]);
        assert (probe_s2_move == is_move[probe_s2_rq]);
        assert (queued[probe_s2_rq] == is_move[probe_s2_rq]);
        assert (went[probe_s2_rq] == is_move[probe_s2_rq]);
        assert (probe_s2_way0 == way0_of[probe_s2_rq]);
        assert (probe_s2_way1 == way1_of[probe_s2_rq]);
        assert (rs_pair == is_pair[probe_s2_rq]);
        assert ((rs_op == SCH_UOP_MOVE) == is_move[probe_s2_rq]);
        assert (rs_op != SCH_UOP_WRBACK);
        assert ((older[probe_s2_rq] & live & ~done) == {RIDS{1'b0}});
        assert (!(s1_req && (probe_s1_rq == probe_s2_rq)));
      end
      for (int r = 0; r < RIDS; r = r + 1) begin
        if (live[r]) begin
          assert (store_pair[r] == is_pair[r]);
          assert ((store_op[r] == SCH_UOP_MOVE) == is_move[r]);
          assert (store_op[r] != SCH_UOP_WRBACK);
        end
      end
    end
  end

`endif

  // Covers
  reg [RIDS-1:0] after_fill;
  reg [RIDS-1:0] behind;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_fill <= {RIDS{1'b0}};
      behind <= {RIDS{1'b0}};
    end else begin
      for (int r = 0; r < RIDS; r = r + 1) begin
        if (fill_done_valid && live[r] && !issued[r] && (way0_of[r] == fill_done_way)) begin
          after_fill[r] <= 1'b1;
        end
      end
      if (alloc_valid) begin
        after_fill[alloc_rqid] <= 1'b0;
        behind[alloc_rqid] <= 1'b0;
        for (int r = 0; r < RIDS; r = r + 1) begin
          if (live[r] && ((ways_rq[r] & alloc_ways) != {LINES{1'b0}})) begin
            behind[alloc_rqid] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (issue && after_fill[exec_rqid]);
      cover (issue && exec_pair);
      cover (issue && behind[exec_rqid]);
      cover (release_valid);
    end
  end

endmodule
