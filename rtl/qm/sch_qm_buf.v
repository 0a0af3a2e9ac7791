// Queue manager fetched-command buffer
module sch_qm_buf (
    input wire clk,
    input wire rst_n,

    // Queue setup
    input wire [ 15:0] sch_qm_init,
    input wire [671:0] sch_reg_q_sqbase,
    input wire [ 79:0] sch_reg_q_sqlog2,

    // Entry allocation
    output reg  [5:0] sch_qm_free_entry,
    input  wire       sch_qm_alloc_valid,
    input  wire [3:0] sch_qm_alloc_queue,

    // Command line data
    input  wire         sch_mem_qm_rdrsp_valid,
    output reg          sch_qm_mem_rdrsp_ready,
    input  wire [  7:0] sch_mem_qm_rdrsp_tag,
    input  wire [511:0] sch_mem_qm_rdrsp_data,
    input  wire [  1:0] sch_mem_qm_rdrsp_err,

    // Commands to sch_ctx
    output reg           sch_qm_ctx_cmd_valid,
    input  wire          sch_ctx_qm_cmd_ready,
    output reg  [   3:0] sch_qm_ctx_cmd_queue,
    output reg  [  15:0] sch_qm_ctx_cmd_sqslot,
    output reg  [1023:0] sch_qm_ctx_cmd_cmd,

    // Fetch errors to sch_cpl
    output reg         sch_qm_cpl_ferr_valid,
    input  wire        sch_cpl_qm_ferr_ready,
    output reg  [ 3:0] sch_qm_cpl_ferr_queue,
    output reg  [15:0] sch_qm_cpl_ferr_sqslot,
    output reg  [ 7:0] sch_qm_cpl_ferr_status,

    // Completions
    input wire       sch_cpl_qm_done_valid,
    input wire [3:0] sch_cpl_qm_done_queue,

    // Events to the scheduler
    output reg        sch_qm_retire_valid,
    output reg  [3:0] sch_qm_retire_queue,
    output reg        sch_qm_retire_drop,
    output wire       sch_qm_ferr_event_valid,
    output wire [3:0] sch_qm_ferr_event_queue,
    output reg        sch_qm_errarr_valid,
    output reg  [3:0] sch_qm_errarr_queue,

    // Queue status
    input  wire [ 95:0] sch_qm_qres_bus,
    output wire [255:0] sch_qm_reg_q_sqhead,
    output wire [127:0] sch_qm_reg_q_inflight,
    output reg  [ 15:0] sch_qm_reg_q_idle,

    // Error log
    output reg        sch_qm_reg_err_valid,
    output reg [ 7:0] sch_qm_reg_err_code,
    output reg [47:0] sch_qm_reg_err_info
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_qm_defs.vh"

  localparam integer Q = SCH_QUEUES;
  localparam integer E = SCH_QM_BUF_CMDS;
  localparam integer EW = SCH_QM_ENTRY_W;
  localparam integer IW = SCH_QM_INDEX_W;
  localparam integer LINE_OFFSET_W = SCH_ADDR_W - SCH_LINE_W;

  integer                         q;
  integer                         i;

  // Entry state
  reg     [                E-1:0] sch_qm_free;
  reg     [                E-1:0] sch_qm_arrived0;
  reg     [                E-1:0] sch_qm_arrived1;
  reg     [                E-1:0] sch_qm_failed;
  reg     [                E-1:0] sch_qm_poisoned;
  reg     [                E-1:0] sch_qm_fail_half;
  reg     [                E-1:0] sch_qm_fenced;
  reg     [      SCH_QUEUE_W-1:0] sch_qm_owner            [0:E-1];
  reg     [               EW-1:0] sch_qm_next             [0:E-1];
  reg     [               EW-1:0] sch_qm_first_free;

  // Per-queue lists in SQ order
  reg     [               EW-1:0] sch_qm_head             [0:Q-1];
  reg     [               EW-1:0] sch_qm_tail             [0:Q-1];
  reg     [   SCH_QM_SHARE_W-1:0] sch_qm_count            [0:Q-1];
  reg     [                Q-1:0] sch_qm_flush;
  reg     [   SCH_QM_OUTST_W-1:0] sch_qm_outstanding      [0:Q-1];
  reg     [               IW-1:0] sch_qm_sqhead           [0:Q-1];
  reg     [               IW-1:0] sch_qm_issue_slot       [0:Q-1];
  reg     [               IW-1:0] sch_qm_sq_mask          [0:Q-1];
  reg     [SCH_QM_INFLIGHT_W-1:0] sch_qm_inflight         [0:Q-1];
  reg     [SCH_QM_INFLIGHT_W-1:0] sch_qm_inflight_next    [0:Q-1];
  reg     [SCH_QM_INFLIGHT_W-1:0] sch_qm_busy_next        [0:Q-1];

  // Head actions, registered one cycle behind the lists
  reg     [                Q-1:0] sch_qm_can_issue;
  reg     [                Q-1:0] sch_qm_can_ferr;
  reg     [                Q-1:0] sch_qm_can_drop;
  reg     [                Q-1:0] sch_qm_can_issue_next;
  reg     [                Q-1:0] sch_qm_can_ferr_next;
  reg     [                Q-1:0] sch_qm_can_drop_next;
  reg     [                Q-1:0] sch_qm_head_poisoned;
  reg     [                Q-1:0] sch_qm_head_fail_half;
  reg     [                Q-1:0] sch_qm_head_poisoned_next;
  reg     [                Q-1:0] sch_qm_head_fail_half_next;
  reg     [               EW-1:0] sch_qm_head_entry;
  reg                             sch_qm_head_arrived;

  // Arrival scan in SQ order, which moves SQ_HEAD
  reg     [               EW-1:0] sch_qm_scan_ptr         [0:Q-1];
  reg     [   SCH_QM_SHARE_W-1:0] sch_qm_unscanned        [0:Q-1];
  reg     [   SCH_QM_SHARE_W-1:0] sch_qm_scanned          [0:Q-1];
  reg     [   SCH_QM_SHARE_W-1:0] sch_qm_scan_rest        [0:Q-1];
  reg     [                Q-1:0] sch_qm_scan_step;
  reg     [               EW-1:0] sch_qm_scan_entry;

  // Line responses
  wire                            sch_qm_rsp;
  wire    [               EW-1:0] sch_qm_rsp_entry;
  wire                            sch_qm_rsp_half;
  wire                            sch_qm_rsp_bad;
  wire                            unused_rsp_tag;

  // Retire pick
  wire                            sch_qm_credit;
  reg     [                Q-1:0] sch_qm_last_mask;
  reg                             sch_qm_pick_d;
  reg     [      SCH_QUEUE_W-1:0] sch_qm_pick_queue_d;
  wire    [                Q-1:0] sch_qm_retire_req;
  wire    [      SCH_QUEUE_W-1:0] sch_qm_pick_queue;
  wire                            sch_qm_pick;
  wire                            sch_qm_pick_issue;
  wire                            sch_qm_pick_ferr;
  wire                            sch_qm_pick_drop;
  wire    [               EW-1:0] sch_qm_pick_entry;
  wire    [       SCH_LINE_W-1:0] sch_qm_fail_line;

  // Command read and output FIFO
  wire    [       SCH_DATA_W-1:0] sch_qm_rdata_lo;
  wire    [       SCH_DATA_W-1:0] sch_qm_rdata_hi;
  reg                             sch_qm_pend;
  reg     [      SCH_QUEUE_W-1:0] sch_qm_pend_queue;
  reg     [               IW-1:0] sch_qm_pend_sqslot;
  reg                             sch_qm_spare_valid;
  reg     [      SCH_QUEUE_W-1:0] sch_qm_spare_queue;
  reg     [               IW-1:0] sch_qm_spare_sqslot;
  reg     [        SCH_CMD_W-1:0] sch_qm_spare_cmd;
  wire                            sch_qm_out_pop;

  // Completions
  reg                             sch_qm_done_valid;
  reg     [      SCH_QUEUE_W-1:0] sch_qm_done_queue;

  // Event decode
  wire    [                E-1:0] sch_qm_alloc_ehot;
  wire    [                E-1:0] sch_qm_pick_ehot;
  wire    [                E-1:0] sch_qm_rsp_ehot;
  wire    [                Q-1:0] sch_qm_alloc_hot;
  wire    [                Q-1:0] sch_qm_pick_hot;
  wire    [                Q-1:0] sch_qm_issue_hot;
  wire    [                Q-1:0] sch_qm_ferr_hot;
  wire    [                Q-1:0] sch_qm_done_hot;
  wire    [                Q-1:0] sch_qm_ferr_pending_hot;

  // Compute ring masks
  always @(*) begin
    for (q = 0; q < Q; q = q + 1) begin
      for (i = 0; i < IW; i = i + 1) begin
        sch_qm_sq_mask[q][i] = (i < sch_reg_q_sqlog2[q*SCH_QM_LOG2_W+:SCH_QM_LOG2_W]);
      end
    end
  end

  // Decode line responses
  assign sch_qm_rsp = sch_mem_qm_rdrsp_valid && sch_qm_mem_rdrsp_ready;
  assign sch_qm_rsp_entry = sch_mem_qm_rdrsp_tag[SCH_QM_TAG_ENTRY_LSB+:EW];
  assign sch_qm_rsp_half = sch_mem_qm_rdrsp_tag[SCH_QM_TAG_HALF_BIT];
  assign sch_qm_rsp_bad = (sch_mem_qm_rdrsp_err != SCH_MEM_OK);
  assign unused_rsp_tag = sch_mem_qm_rdrsp_tag[SCH_MEM_TAG_W-1];

  // Keep ready high after reset, since every read owns its entry from issue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_mem_rdrsp_ready <= 1'b0;
    end else begin
      sch_qm_mem_rdrsp_ready <= 1'b1;
    end
  end

  // Find the lowest free entry
  always @(*) begin
    sch_qm_first_free = {EW{1'b0}};
    for (i = E - 1; i >= 0; i = i - 1) begin
      if (sch_qm_free[i]) begin
        sch_qm_first_free = i[EW-1:0];
      end
    end
  end

  // Register the lowest free entry. Allocations are at least two cycles
  // apart, which covers the one-cycle lag.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_free_entry <= {EW{1'b0}};
    end else begin
      sch_qm_free_entry <= sch_qm_first_free;
    end
  end

  // Decode entry and queue events
  assign sch_qm_alloc_ehot = sch_qm_alloc_valid ?
      ({{(E - 1) {1'b0}}, 1'b1} << sch_qm_free_entry) : {E{1'b0}};
  assign sch_qm_pick_ehot = sch_qm_pick ?
      ({{(E - 1) {1'b0}}, 1'b1} << sch_qm_pick_entry) : {E{1'b0}};
  assign sch_qm_rsp_ehot = sch_qm_rsp ? ({{(E - 1) {1'b0}}, 1'b1} << sch_qm_rsp_entry) : {E{1'b0}};
  assign sch_qm_alloc_hot = sch_qm_alloc_valid ?
      ({{(Q - 1) {1'b0}}, 1'b1} << sch_qm_alloc_queue) : {Q{1'b0}};
  assign sch_qm_pick_hot = sch_qm_pick ?
      ({{(Q - 1) {1'b0}}, 1'b1} << sch_qm_pick_queue) : {Q{1'b0}};
  assign sch_qm_issue_hot = sch_qm_pick_issue ?
      ({{(Q - 1) {1'b0}}, 1'b1} << sch_qm_pick_queue) : {Q{1'b0}};
  assign sch_qm_ferr_hot = sch_qm_pick_ferr ?
      ({{(Q - 1) {1'b0}}, 1'b1} << sch_qm_pick_queue) : {Q{1'b0}};
  assign sch_qm_done_hot = sch_qm_done_valid ?
      ({{(Q - 1) {1'b0}}, 1'b1} << sch_qm_done_queue) : {Q{1'b0}};
  assign sch_qm_ferr_pending_hot = sch_qm_cpl_ferr_valid ?
      ({{(Q - 1) {1'b0}}, 1'b1} << sch_qm_cpl_ferr_queue) : {Q{1'b0}};

  // Track entry state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_free      <= {E{1'b1}};
      sch_qm_arrived0  <= {E{1'b0}};
      sch_qm_arrived1  <= {E{1'b0}};
      sch_qm_failed    <= {E{1'b0}};
      sch_qm_poisoned  <= {E{1'b0}};
      sch_qm_fail_half <= {E{1'b0}};
      sch_qm_fenced    <= {E{1'b0}};
      for (i = 0; i < E; i = i + 1) begin
        sch_qm_owner[i] <= {SCH_QUEUE_W{1'b0}};
      end
    end else begin
      for (i = 0; i < E; i = i + 1) begin
        if (sch_qm_alloc_ehot[i]) begin
          sch_qm_free[i]      <= 1'b0;
          sch_qm_arrived0[i]  <= 1'b0;
          sch_qm_arrived1[i]  <= 1'b0;
          sch_qm_failed[i]    <= 1'b0;
          sch_qm_poisoned[i]  <= 1'b0;
          sch_qm_fail_half[i] <= 1'b0;
          sch_qm_fenced[i]    <= 1'b0;
          sch_qm_owner[i]     <= sch_qm_alloc_queue;
        end
        if (sch_qm_pick_ehot[i]) begin
          sch_qm_free[i] <= 1'b1;
        end
        if (sch_qm_rsp_ehot[i]) begin
          if (sch_qm_rsp_half) begin
            sch_qm_arrived1[i] <= 1'b1;
          end else begin
            sch_qm_arrived0[i] <= 1'b1;
            sch_qm_fenced[i]   <= sch_mem_qm_rdrsp_data[SCH_CMD_FLAG_FENCE];
          end
          if (sch_qm_rsp_bad && (!sch_qm_failed[i] || !sch_qm_rsp_half)) begin
            sch_qm_failed[i]    <= 1'b1;
            sch_qm_poisoned[i]  <= (sch_mem_qm_rdrsp_err == SCH_MEM_POISON);
            sch_qm_fail_half[i] <= sch_qm_rsp_half;
          end
        end
      end
    end
  end

  // Report a failed line at once so the queue fetches no more
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_errarr_valid <= 1'b0;
      sch_qm_errarr_queue <= {SCH_QUEUE_W{1'b0}};
    end else begin
      sch_qm_errarr_valid <= sch_qm_rsp && sch_qm_rsp_bad;
      sch_qm_errarr_queue <= sch_qm_owner[sch_qm_rsp_entry];
    end
  end

  // Link each new entry behind its queue's tail
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < E; i = i + 1) begin
        sch_qm_next[i] <= {EW{1'b0}};
      end
    end else if (sch_qm_alloc_valid && (sch_qm_count[sch_qm_alloc_queue] != 0)) begin
      sch_qm_next[sch_qm_tail[sch_qm_alloc_queue]] <= sch_qm_free_entry;
    end
  end

  // Update list heads, tails and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < Q; q = q + 1) begin
        sch_qm_head[q]  <= {EW{1'b0}};
        sch_qm_tail[q]  <= {EW{1'b0}};
        sch_qm_count[q] <= {SCH_QM_SHARE_W{1'b0}};
      end
    end else begin
      for (q = 0; q < Q; q = q + 1) begin
        sch_qm_count[q] <= sch_qm_count[q] +
            {{(SCH_QM_SHARE_W - 1) {1'b0}}, sch_qm_alloc_hot[q]} -
            {{(SCH_QM_SHARE_W - 1) {1'b0}}, sch_qm_pick_hot[q]};
        if (sch_qm_alloc_hot[q]) begin
          sch_qm_tail[q] <= sch_qm_free_entry;
        end
        if (sch_qm_pick_hot[q]) begin
          if (sch_qm_count[q] != 1) begin
            sch_qm_head[q] <= sch_qm_next[sch_qm_head[q]];
          end else if (sch_qm_alloc_hot[q]) begin
            sch_qm_head[q] <= sch_qm_free_entry;
          end
        end else if (sch_qm_alloc_hot[q] && (sch_qm_count[q] == 0)) begin
          sch_qm_head[q] <= sch_qm_free_entry;
        end
      end
    end
  end

  // Scan arrived commands in SQ order
  // SQ_HEAD moves here and not at issue, because a slot is fetched once both
  // of its lines are in the buffer. A failed command stops the scan, which
  // leaves SQ_HEAD on it.
  always @(*) begin
    for (q = 0; q < Q; q = q + 1) begin
      sch_qm_scan_entry = sch_qm_scan_ptr[q];
      sch_qm_scan_step[q] = (sch_qm_unscanned[q] != 0) && !sch_qm_flush[q] &&
          sch_qm_arrived0[sch_qm_scan_entry] && sch_qm_arrived1[sch_qm_scan_entry] &&
          !sch_qm_failed[sch_qm_scan_entry];
      sch_qm_scan_rest[q] = sch_qm_unscanned[q] -
          {{(SCH_QM_SHARE_W - 1) {1'b0}}, sch_qm_scan_step[q]} -
          {{(SCH_QM_SHARE_W - 1) {1'b0}}, (sch_qm_pick_hot[q] & ~sch_qm_issue_hot[q])};
    end
  end

  // Update scan pointers and counts
  // A command issues only after the scan has passed it, and a failed or
  // dropped one leaves the list unscanned.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < Q; q = q + 1) begin
        sch_qm_scan_ptr[q]  <= {EW{1'b0}};
        sch_qm_unscanned[q] <= {SCH_QM_SHARE_W{1'b0}};
        sch_qm_scanned[q]   <= {SCH_QM_SHARE_W{1'b0}};
      end
    end else begin
      for (q = 0; q < Q; q = q + 1) begin
        sch_qm_unscanned[q] <= sch_qm_scan_rest[q] +
            {{(SCH_QM_SHARE_W - 1) {1'b0}}, sch_qm_alloc_hot[q]};
        sch_qm_scanned[q] <= sch_qm_scanned[q] +
            {{(SCH_QM_SHARE_W - 1) {1'b0}}, sch_qm_scan_step[q]} -
            {{(SCH_QM_SHARE_W - 1) {1'b0}}, sch_qm_issue_hot[q]};
        if (sch_qm_alloc_hot[q] && (sch_qm_scan_rest[q] == 0)) begin
          sch_qm_scan_ptr[q] <= sch_qm_free_entry;
        end else if (sch_qm_scan_step[q]) begin
          sch_qm_scan_ptr[q] <= sch_qm_next[sch_qm_scan_ptr[q]];
        end
      end
    end
  end

  // Decide what each queue head can do
  always @(*) begin
    for (q = 0; q < Q; q = q + 1) begin
      sch_qm_head_entry = sch_qm_head[q];
      sch_qm_head_arrived = (sch_qm_count[q] != 0) && sch_qm_arrived0[sch_qm_head_entry] &&
          sch_qm_arrived1[sch_qm_head_entry];
      sch_qm_can_issue_next[q] = (sch_qm_scanned[q] != 0) && !sch_qm_flush[q] &&
          (!sch_qm_fenced[sch_qm_head_entry] || (sch_qm_outstanding[q] == 0));
      sch_qm_can_ferr_next[q] = sch_qm_head_arrived && sch_qm_failed[sch_qm_head_entry] &&
          !sch_qm_flush[q];
      sch_qm_can_drop_next[q] = sch_qm_head_arrived && sch_qm_flush[q];
      sch_qm_head_poisoned_next[q] = sch_qm_poisoned[sch_qm_head_entry];
      sch_qm_head_fail_half_next[q] = sch_qm_fail_half[sch_qm_head_entry];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_can_issue      <= {Q{1'b0}};
      sch_qm_can_ferr       <= {Q{1'b0}};
      sch_qm_can_drop       <= {Q{1'b0}};
      sch_qm_head_poisoned  <= {Q{1'b0}};
      sch_qm_head_fail_half <= {Q{1'b0}};
    end else begin
      sch_qm_can_issue      <= sch_qm_can_issue_next;
      sch_qm_can_ferr       <= sch_qm_can_ferr_next;
      sch_qm_can_drop       <= sch_qm_can_drop_next;
      sch_qm_head_poisoned  <= sch_qm_head_poisoned_next;
      sch_qm_head_fail_half <= sch_qm_head_fail_half_next;
    end
  end

  // Skip the queue picked last cycle, whose head flags are stale
  always @(*) begin
    sch_qm_last_mask = {Q{1'b0}};
    if (sch_qm_pick_d) begin
      sch_qm_last_mask[sch_qm_pick_queue_d] = 1'b1;
    end
  end

  // Pick one queue head to issue, fail or drop
  assign sch_qm_credit = ({1'b0, sch_qm_ctx_cmd_valid} + {1'b0, sch_qm_spare_valid} +
                          {1'b0, sch_qm_pend}) < 2'd2;
  assign sch_qm_retire_req = ((sch_qm_can_issue & {Q{sch_qm_credit}}) |
                              (sch_qm_can_ferr & {Q{!sch_qm_cpl_ferr_valid}}) | sch_qm_can_drop) &
      ~sch_qm_last_mask;
  assign sch_qm_pick = |sch_qm_retire_req;

  sch_qm_rr #(
      .N(Q)
  ) u_retire (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (sch_qm_retire_req),
      .advance    (sch_qm_pick),
      .grant_index(sch_qm_pick_queue)
  );

  assign sch_qm_pick_issue = sch_qm_pick && sch_qm_can_issue[sch_qm_pick_queue];
  assign sch_qm_pick_ferr  = sch_qm_pick && sch_qm_can_ferr[sch_qm_pick_queue];
  assign sch_qm_pick_drop  = sch_qm_pick && sch_qm_can_drop[sch_qm_pick_queue];
  assign sch_qm_pick_entry = sch_qm_head[sch_qm_pick_queue];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_pick_d       <= 1'b0;
      sch_qm_pick_queue_d <= {SCH_QUEUE_W{1'b0}};
      sch_qm_retire_valid <= 1'b0;
      sch_qm_retire_queue <= {SCH_QUEUE_W{1'b0}};
      sch_qm_retire_drop  <= 1'b0;
    end else begin
      sch_qm_pick_d       <= sch_qm_pick;
      sch_qm_pick_queue_d <= sch_qm_pick_queue;
      sch_qm_retire_valid <= sch_qm_pick;
      sch_qm_retire_queue <= sch_qm_pick_queue;
      sch_qm_retire_drop  <= sch_qm_pick_drop;
    end
  end

  // Store line 0 and line 1 of each command
  sch_ram_1r1w #(
      .DEPTH(E),
      .WIDTH(SCH_DATA_W)
  ) u_ram_lo (
      .clk  (clk),
      .ren  (sch_qm_pick_issue),
      .raddr(sch_qm_pick_entry),
      .rdata(sch_qm_rdata_lo),
      .wen  (sch_qm_rsp && !sch_qm_rsp_half),
      .waddr(sch_qm_rsp_entry),
      .wdata(sch_mem_qm_rdrsp_data)
  );

  sch_ram_1r1w #(
      .DEPTH(E),
      .WIDTH(SCH_DATA_W)
  ) u_ram_hi (
      .clk  (clk),
      .ren  (sch_qm_pick_issue),
      .raddr(sch_qm_pick_entry),
      .rdata(sch_qm_rdata_hi),
      .wen  (sch_qm_rsp && sch_qm_rsp_half),
      .waddr(sch_qm_rsp_entry),
      .wdata(sch_mem_qm_rdrsp_data)
  );

  // Count fetched commands not yet completed
  // INFLIGHT counts from the scan, like SQ_HEAD. Idle also waits for the
  // reads still in flight.
  always @(*) begin
    for (q = 0; q < Q; q = q + 1) begin
      sch_qm_inflight_next[q] = {{(SCH_QM_INFLIGHT_W - SCH_QM_SHARE_W) {1'b0}},
                                 sch_qm_scanned[q]} +
          sch_qm_outstanding[q] + {{(SCH_QM_INFLIGHT_W - 1) {1'b0}}, sch_qm_ferr_pending_hot[q]};
      sch_qm_busy_next[q] = {{(SCH_QM_INFLIGHT_W - SCH_QM_SHARE_W) {1'b0}},
                             sch_qm_qres_bus[q*SCH_QM_SHARE_W+:SCH_QM_SHARE_W]} +
          sch_qm_outstanding[q] + {{(SCH_QM_INFLIGHT_W - 1) {1'b0}}, sch_qm_ferr_pending_hot[q]};
    end
  end

  // Update per-queue counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_flush      <= {Q{1'b0}};
      sch_qm_done_valid <= 1'b0;
      sch_qm_done_queue <= {SCH_QUEUE_W{1'b0}};
      for (q = 0; q < Q; q = q + 1) begin
        sch_qm_outstanding[q] <= {SCH_QM_OUTST_W{1'b0}};
        sch_qm_sqhead[q]      <= {IW{1'b0}};
        sch_qm_issue_slot[q]  <= {IW{1'b0}};
        sch_qm_inflight[q]    <= {SCH_QM_INFLIGHT_W{1'b0}};
        sch_qm_reg_q_idle[q]  <= 1'b1;
      end
    end else begin
      sch_qm_done_valid <= sch_cpl_qm_done_valid;
      sch_qm_done_queue <= sch_cpl_qm_done_queue;
      for (q = 0; q < Q; q = q + 1) begin
        sch_qm_outstanding[q] <= sch_qm_outstanding[q] +
            {{(SCH_QM_OUTST_W - 1) {1'b0}}, sch_qm_issue_hot[q]} -
            {{(SCH_QM_OUTST_W - 1) {1'b0}}, sch_qm_done_hot[q]};
        sch_qm_inflight[q] <= sch_qm_inflight_next[q];
        sch_qm_reg_q_idle[q] <= (sch_qm_busy_next[q] == 0);
        if (sch_qm_init[q]) begin
          sch_qm_flush[q]      <= 1'b0;
          sch_qm_sqhead[q]     <= {IW{1'b0}};
          sch_qm_issue_slot[q] <= {IW{1'b0}};
        end else begin
          if (sch_qm_ferr_hot[q]) begin
            sch_qm_flush[q] <= 1'b1;
          end
          if (sch_qm_scan_step[q]) begin
            sch_qm_sqhead[q] <= (sch_qm_sqhead[q] + 1'b1) & sch_qm_sq_mask[q];
          end
          if (sch_qm_issue_hot[q]) begin
            sch_qm_issue_slot[q] <= (sch_qm_issue_slot[q] + 1'b1) & sch_qm_sq_mask[q];
          end
        end
      end
    end
  end

  // Remember the slot of each command being read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_pend        <= 1'b0;
      sch_qm_pend_queue  <= {SCH_QUEUE_W{1'b0}};
      sch_qm_pend_sqslot <= {IW{1'b0}};
    end else begin
      sch_qm_pend        <= sch_qm_pick_issue;
      sch_qm_pend_queue  <= sch_qm_pick_queue;
      sch_qm_pend_sqslot <= sch_qm_issue_slot[sch_qm_pick_queue];
    end
  end

  // Queue commands for sch_ctx, the head in the port registers
  assign sch_qm_out_pop = sch_qm_ctx_cmd_valid && sch_ctx_qm_cmd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_ctx_cmd_valid  <= 1'b0;
      sch_qm_ctx_cmd_queue  <= {SCH_QUEUE_W{1'b0}};
      sch_qm_ctx_cmd_sqslot <= {IW{1'b0}};
      sch_qm_ctx_cmd_cmd    <= {SCH_CMD_W{1'b0}};
      sch_qm_spare_valid    <= 1'b0;
      sch_qm_spare_queue    <= {SCH_QUEUE_W{1'b0}};
      sch_qm_spare_sqslot   <= {IW{1'b0}};
      sch_qm_spare_cmd      <= {SCH_CMD_W{1'b0}};
    end else begin
      case ({
        sch_qm_out_pop, sch_qm_ctx_cmd_valid, sch_qm_spare_valid
      })
        3'b111: begin
          sch_qm_ctx_cmd_queue  <= sch_qm_spare_queue;
          sch_qm_ctx_cmd_sqslot <= sch_qm_spare_sqslot;
          sch_qm_ctx_cmd_cmd    <= sch_qm_spare_cmd;
          sch_qm_spare_valid    <= sch_qm_pend;
        end
        3'b110, 3'b000: begin
          sch_qm_ctx_cmd_valid  <= sch_qm_pend;
          sch_qm_ctx_cmd_queue  <= sch_qm_pend_queue;
          sch_qm_ctx_cmd_sqslot <= sch_qm_pend_sqslot;
          sch_qm_ctx_cmd_cmd    <= {sch_qm_rdata_hi, sch_qm_rdata_lo};
        end
        3'b010: begin
          sch_qm_spare_valid <= sch_qm_pend;
        end
        default: begin
        end
      endcase
      if (sch_qm_pend) begin
        sch_qm_spare_queue  <= sch_qm_pend_queue;
        sch_qm_spare_sqslot <= sch_qm_pend_sqslot;
        sch_qm_spare_cmd    <= {sch_qm_rdata_hi, sch_qm_rdata_lo};
      end
    end
  end

  // Answer a failed fetch and log it
  // The failure details come from the registered head flags to keep the
  // entry lookup off the pick path. A head that can fail has both halves in
  // and stays at the head until it is picked, so the flags are current.
  assign sch_qm_fail_line = sch_reg_q_sqbase[sch_qm_pick_queue*SCH_LINE_W+:SCH_LINE_W] |
      {{(SCH_LINE_W - IW - 1) {1'b0}}, sch_qm_issue_slot[sch_qm_pick_queue],
       sch_qm_head_fail_half[sch_qm_pick_queue]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_cpl_ferr_valid  <= 1'b0;
      sch_qm_cpl_ferr_queue  <= {SCH_QUEUE_W{1'b0}};
      sch_qm_cpl_ferr_sqslot <= {IW{1'b0}};
      sch_qm_cpl_ferr_status <= {SCH_STATUS_W{1'b0}};
      sch_qm_reg_err_valid   <= 1'b0;
      sch_qm_reg_err_code    <= {SCH_ERR_CODE_W{1'b0}};
      sch_qm_reg_err_info    <= {SCH_ERR_INFO_W{1'b0}};
    end else begin
      if (sch_qm_pick_ferr) begin
        sch_qm_cpl_ferr_valid  <= 1'b1;
        sch_qm_cpl_ferr_queue  <= sch_qm_pick_queue;
        sch_qm_cpl_ferr_sqslot <= sch_qm_issue_slot[sch_qm_pick_queue];
        sch_qm_cpl_ferr_status <= SCH_ST_FETCH_ERROR;
      end else if (sch_cpl_qm_ferr_ready) begin
        sch_qm_cpl_ferr_valid <= 1'b0;
      end
      sch_qm_reg_err_valid <= sch_qm_pick_ferr;
      if (sch_qm_pick_ferr) begin
        sch_qm_reg_err_code <= sch_qm_head_poisoned[sch_qm_pick_queue] ?
            SCH_ERR_FETCH_POISON : SCH_ERR_FETCH_SLVERR;
        sch_qm_reg_err_info <= {sch_qm_fail_line, {LINE_OFFSET_W{1'b0}}};
      end
    end
  end

  assign sch_qm_ferr_event_valid = sch_qm_reg_err_valid;
  assign sch_qm_ferr_event_queue = sch_qm_cpl_ferr_queue;

  // Flatten per-queue status
  genvar g;
  generate
    for (g = 0; g < Q; g = g + 1) begin : g_flat
      assign sch_qm_reg_q_sqhead[g*IW+:IW] = sch_qm_sqhead[g];
      assign sch_qm_reg_q_inflight[g*SCH_QM_INFLIGHT_W+:SCH_QM_INFLIGHT_W] = sch_qm_inflight[g];
    end
  endgenerate

endmodule
