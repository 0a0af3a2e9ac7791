// Queue manager fetch scheduler
module sch_qm_sched (
    input wire clk,
    input wire rst_n,

    // Queue setup
    input wire [ 15:0] sch_reg_q_enable,
    input wire [671:0] sch_reg_q_sqbase,
    input wire [ 79:0] sch_reg_q_sqlog2,
    input wire [ 79:0] sch_reg_q_cqlog2,

    // Doorbells
    input wire        sch_reg_qm_sqtail_valid,
    input wire [ 3:0] sch_reg_qm_sqtail_queue,
    input wire [15:0] sch_reg_qm_sqtail_value,
    input wire        sch_reg_qm_cqhead_valid,
    input wire [ 3:0] sch_reg_qm_cqhead_queue,
    input wire [15:0] sch_reg_qm_cqhead_value,

    // CQ write failures
    input wire [15:0] sch_cpl_qm_cqerr,

    // Command line reads
    output reg         sch_qm_mem_rd_valid,
    input  wire        sch_mem_qm_rd_ready,
    output reg  [41:0] sch_qm_mem_rd_addr,
    output reg  [ 7:0] sch_qm_mem_rd_tag,

    // Buffer entry allocation
    input  wire [5:0] sch_qm_free_entry,
    output wire       sch_qm_alloc_valid,
    output wire [3:0] sch_qm_alloc_queue,

    // Buffer events
    input wire       sch_qm_retire_valid,
    input wire [3:0] sch_qm_retire_queue,
    input wire       sch_qm_retire_drop,
    input wire       sch_qm_ferr_event_valid,
    input wire [3:0] sch_qm_ferr_event_queue,
    input wire       sch_qm_errarr_valid,
    input wire [3:0] sch_qm_errarr_queue,

    // Queue state
    output wire [15:0] sch_qm_init,
    output wire [95:0] sch_qm_qres_bus,
    output wire [15:0] sch_qm_reg_q_ferr
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_qm_defs.vh"

  localparam integer Q = SCH_QUEUES;
  localparam integer IW = SCH_QM_INDEX_W;
  localparam integer DESC_W = SCH_QUEUE_W + SCH_LINE_W + SCH_QM_NCMD_W;

  // Ring mask from its log2 size
  function [IW-1:0] ring_mask;
    input [SCH_QM_LOG2_W-1:0] log2;
    integer b;
    begin
      for (b = 0; b < IW; b = b + 1) begin
        ring_mask[b] = (b < log2);
      end
    end
  endfunction

  // Count limited to one fetch
  function [SCH_QM_NCMD_W-1:0] clip;
    input [IW:0] count;
    begin
      if (count >= SCH_QM_FETCH_CMDS[IW:0]) begin
        clip = SCH_QM_FETCH_CMDS[SCH_QM_NCMD_W-1:0];
      end else begin
        clip = count[SCH_QM_NCMD_W-1:0];
      end
    end
  endfunction

  function [SCH_QM_NCMD_W-1:0] smaller;
    input [SCH_QM_NCMD_W-1:0] a;
    input [SCH_QM_NCMD_W-1:0] b;
    begin
      smaller = (a < b) ? a : b;
    end
  endfunction

  integer                         q;

  // Ring state
  reg     [               IW-1:0] sch_qm_sq_tail         [                0:Q-1];
  reg     [               IW-1:0] sch_qm_fetch_base      [                0:Q-1];
  reg     [    SCH_QM_NCMD_W-1:0] sch_qm_take_pending    [                0:Q-1];
  reg     [               IW-1:0] sch_qm_fetch_ptr       [                0:Q-1];
  reg     [               IW-1:0] sch_qm_cq_head         [                0:Q-1];
  reg     [               IW-1:0] sch_qm_cq_count        [                0:Q-1];
  reg     [               IW-1:0] sch_qm_cq_used         [                0:Q-1];
  reg     [   SCH_QM_SHARE_W-1:0] sch_qm_qres            [                0:Q-1];
  reg     [                Q-1:0] sch_qm_enable_d;
  reg     [                Q-1:0] sch_qm_halt;
  wire    [                Q-1:0] sch_qm_stopped;
  reg     [                Q-1:0] sch_qm_fetch_err;
  reg     [SCH_QM_RESERVED_W-1:0] sch_qm_buf_reserved;

  // Fetch limits, registered one cycle behind the ring state
  reg     [               IW-1:0] sch_qm_sq_mask         [                0:Q-1];
  reg     [               IW-1:0] sch_qm_cq_mask         [                0:Q-1];
  reg     [    SCH_QM_NCMD_W-1:0] sch_qm_sq_limit        [                0:Q-1];
  reg     [    SCH_QM_NCMD_W-1:0] sch_qm_cq_limit        [                0:Q-1];
  reg     [    SCH_QM_NCMD_W-1:0] sch_qm_share_limit     [                0:Q-1];
  reg     [                Q-1:0] sch_qm_eligible;
  reg     [               IW-1:0] sch_qm_sq_avail        [                0:Q-1];
  reg     [    SCH_QM_NCMD_W-1:0] sch_qm_region          [                0:Q-1];
  reg     [               IW-1:0] sch_qm_cq_free         [                0:Q-1];
  reg     [   SCH_QM_SHARE_W-1:0] sch_qm_share_free      [                0:Q-1];
  reg     [    SCH_QM_NCMD_W-1:0] sch_qm_sq_limit_next   [                0:Q-1];
  reg     [    SCH_QM_NCMD_W-1:0] sch_qm_cq_limit_next   [                0:Q-1];
  reg     [    SCH_QM_NCMD_W-1:0] sch_qm_share_limit_next[                0:Q-1];
  reg     [                Q-1:0] sch_qm_eligible_next;

  // Doorbell pipeline
  reg                             sch_qm_sqdb_valid;
  reg     [      SCH_QUEUE_W-1:0] sch_qm_sqdb_queue;
  reg     [               IW-1:0] sch_qm_sqdb_value;
  reg                             sch_qm_cqdb_valid;
  reg     [      SCH_QUEUE_W-1:0] sch_qm_cqdb_queue;
  reg     [               IW-1:0] sch_qm_cqdb_value;
  reg                             sch_qm_cqrel_valid;
  reg     [      SCH_QUEUE_W-1:0] sch_qm_cqrel_queue;
  reg     [               IW-1:0] sch_qm_cqrel_count;

  // Queue pick and fetch sizing
  wire    [                Q-1:0] sch_qm_init_w;
  reg     [                Q-1:0] sch_qm_busy_mask;
  wire    [                Q-1:0] sch_qm_pick_req;
  wire    [      SCH_QUEUE_W-1:0] sch_qm_pick_queue;
  wire                            sch_qm_desc_room;
  wire                            sch_qm_pick;
  reg                             sch_qm_size_valid;
  reg     [      SCH_QUEUE_W-1:0] sch_qm_size_queue;
  reg                             sch_qm_size_valid_d;
  reg     [      SCH_QUEUE_W-1:0] sch_qm_size_queue_d;
  wire    [SCH_QM_RESERVED_W-1:0] sch_qm_buf_free;
  wire    [    SCH_QM_NCMD_W-1:0] sch_qm_buf_limit;
  wire                            sch_qm_size_open;
  wire    [    SCH_QM_NCMD_W-1:0] sch_qm_take;
  wire                            sch_qm_commit;
  wire    [       SCH_LINE_W-1:0] sch_qm_sqbase_sel;
  wire    [       SCH_LINE_W-1:0] sch_qm_desc_line;

  // Descriptor FIFO
  reg     [           DESC_W-1:0] sch_qm_desc_mem        [0:SCH_QM_DESC_DEPTH-1];
  reg     [SCH_QM_DESC_PTR_W-1:0] sch_qm_desc_wr_ptr;
  reg     [SCH_QM_DESC_PTR_W-1:0] sch_qm_desc_rd_ptr;
  reg     [  SCH_QM_DESC_PTR_W:0] sch_qm_desc_count;
  wire    [           DESC_W-1:0] sch_qm_desc_head;

  // Line issue
  reg                             sch_qm_cur_valid;
  reg     [      SCH_QUEUE_W-1:0] sch_qm_cur_queue;
  reg     [       SCH_LINE_W-1:0] sch_qm_cur_line;
  reg     [    SCH_QM_NCMD_W-1:0] sch_qm_cur_count;
  reg     [    SCH_QM_STEP_W-1:0] sch_qm_cur_step;
  reg     [   SCH_QM_ENTRY_W-1:0] sch_qm_cur_entry;
  wire                            sch_qm_send;
  wire                            sch_qm_send_last;
  wire    [    SCH_QM_NCMD_W-1:0] sch_qm_cur_cmd;
  wire                            sch_qm_load;
  wire    [   SCH_QM_ENTRY_W-1:0] sch_qm_send_entry;

  // Per-queue event decode
  wire    [                Q-1:0] sch_qm_commit_hot;
  wire    [                Q-1:0] sch_qm_retire_hot;
  wire    [                Q-1:0] sch_qm_drop_hot;
  wire    [                Q-1:0] sch_qm_sqdb_hot;
  wire    [                Q-1:0] sch_qm_cqdb_hot;
  wire    [                Q-1:0] sch_qm_cqrel_hot;
  wire    [                Q-1:0] sch_qm_errarr_hot;
  wire    [                Q-1:0] sch_qm_ferr_hot;

  // Compute ring masks
  always @(*) begin
    for (q = 0; q < Q; q = q + 1) begin
      sch_qm_sq_mask[q] = ring_mask(sch_reg_q_sqlog2[q*SCH_QM_LOG2_W+:SCH_QM_LOG2_W]);
      sch_qm_cq_mask[q] = ring_mask(sch_reg_q_cqlog2[q*SCH_QM_LOG2_W+:SCH_QM_LOG2_W]);
    end
  end

  assign sch_qm_init_w  = sch_reg_q_enable & ~sch_qm_enable_d;
  assign sch_qm_stopped = sch_qm_fetch_err | sch_cpl_qm_cqerr;

  // Work out each queue's fetch limits
  always @(*) begin
    for (q = 0; q < Q; q = q + 1) begin
      sch_qm_fetch_ptr[q] = (sch_qm_fetch_base[q] +
                             {{(IW - SCH_QM_NCMD_W) {1'b0}}, sch_qm_take_pending[q]}) &
          sch_qm_sq_mask[q];
      sch_qm_sq_avail[q] = (sch_qm_sq_tail[q] - sch_qm_fetch_ptr[q]) & sch_qm_sq_mask[q];
      sch_qm_region[q] = SCH_QM_FETCH_CMDS[SCH_QM_NCMD_W-1:0] - {1'b0, sch_qm_fetch_ptr[q][1:0]};
      sch_qm_cq_used[q] = sch_qm_cq_count[q] + {{(IW - SCH_QM_NCMD_W) {1'b0}}, sch_qm_take_pending[q]};
      sch_qm_cq_free[q] = sch_qm_cq_mask[q] - sch_qm_cq_used[q];
      sch_qm_share_free[q] = SCH_QM_QUEUE_SHARE[SCH_QM_SHARE_W-1:0] - sch_qm_qres[q];
      sch_qm_sq_limit_next[q] = smaller(clip({1'b0, sch_qm_sq_avail[q]}), sch_qm_region[q]);
      sch_qm_cq_limit_next[q] = clip({1'b0, sch_qm_cq_free[q]});
      sch_qm_share_limit_next[q] = clip({{(IW + 1 - SCH_QM_SHARE_W) {1'b0}}, sch_qm_share_free[q]});
      sch_qm_eligible_next[q] = sch_reg_q_enable[q] && sch_qm_enable_d[q] && !sch_qm_halt[q] &&
          !sch_qm_stopped[q] && (sch_qm_sq_limit_next[q] != 0) &&
          (sch_qm_cq_limit_next[q] != 0) && (sch_qm_share_limit_next[q] != 0);
    end
  end

  // Register the limits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_eligible <= {Q{1'b0}};
      for (q = 0; q < Q; q = q + 1) begin
        sch_qm_sq_limit[q]    <= {SCH_QM_NCMD_W{1'b0}};
        sch_qm_cq_limit[q]    <= {SCH_QM_NCMD_W{1'b0}};
        sch_qm_share_limit[q] <= {SCH_QM_NCMD_W{1'b0}};
      end
    end else begin
      sch_qm_eligible <= sch_qm_eligible_next;
      for (q = 0; q < Q; q = q + 1) begin
        sch_qm_sq_limit[q]    <= sch_qm_sq_limit_next[q];
        sch_qm_cq_limit[q]    <= sch_qm_cq_limit_next[q];
        sch_qm_share_limit[q] <= sch_qm_share_limit_next[q];
      end
    end
  end

  // Hide queues whose limits are not yet registered after a fetch
  always @(*) begin
    sch_qm_busy_mask = {Q{1'b0}};
    if (sch_qm_size_valid) begin
      sch_qm_busy_mask[sch_qm_size_queue] = 1'b1;
    end
    if (sch_qm_size_valid_d) begin
      sch_qm_busy_mask[sch_qm_size_queue_d] = 1'b1;
    end
  end

  // Pick a queue with work
  assign sch_qm_desc_room = ({1'b0, sch_qm_desc_count} + {3'b000, sch_qm_size_valid}) <
      SCH_QM_DESC_DEPTH[SCH_QM_DESC_PTR_W+1:0];
  assign sch_qm_pick_req = sch_qm_desc_room ? (sch_qm_eligible & ~sch_qm_busy_mask) : {Q{1'b0}};
  assign sch_qm_pick = |sch_qm_pick_req;

  sch_qm_rr #(
      .N(Q)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (sch_qm_pick_req),
      .advance    (sch_qm_pick),
      .grant_index(sch_qm_pick_queue)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_size_valid   <= 1'b0;
      sch_qm_size_queue   <= {SCH_QUEUE_W{1'b0}};
      sch_qm_size_valid_d <= 1'b0;
      sch_qm_size_queue_d <= {SCH_QUEUE_W{1'b0}};
    end else begin
      sch_qm_size_valid   <= sch_qm_pick;
      sch_qm_size_queue   <= sch_qm_pick_queue;
      sch_qm_size_valid_d <= sch_qm_size_valid;
      sch_qm_size_queue_d <= sch_qm_size_queue;
    end
  end

  // Size the fetch against the shared buffer
  assign sch_qm_buf_free = SCH_QM_BUF_CMDS[SCH_QM_RESERVED_W-1:0] - sch_qm_buf_reserved;
  assign sch_qm_buf_limit = clip({{(IW + 1 - SCH_QM_RESERVED_W) {1'b0}}, sch_qm_buf_free});
  assign sch_qm_size_open = sch_reg_q_enable[sch_qm_size_queue] &&
      !sch_qm_init_w[sch_qm_size_queue] && !sch_qm_halt[sch_qm_size_queue] &&
      !sch_qm_stopped[sch_qm_size_queue];
  assign sch_qm_take = sch_qm_size_open ? smaller(
      smaller(
          sch_qm_sq_limit[sch_qm_size_queue], sch_qm_cq_limit[sch_qm_size_queue]
      ),
      smaller(
          sch_qm_share_limit[sch_qm_size_queue], sch_qm_buf_limit)
  ) : {SCH_QM_NCMD_W{1'b0}};
  assign sch_qm_commit = sch_qm_size_valid && (sch_qm_take != 0);

  // OR the slot into the SQ base, which is aligned to the ring
  assign sch_qm_sqbase_sel = sch_reg_q_sqbase[sch_qm_size_queue*SCH_LINE_W+:SCH_LINE_W];
  assign sch_qm_desc_line = sch_qm_sqbase_sel |
      {{(SCH_LINE_W - IW - 1) {1'b0}}, sch_qm_fetch_ptr[sch_qm_size_queue], 1'b0};

  // Decode queue events
  assign sch_qm_commit_hot = sch_qm_commit ?
      ({{(Q - 1) {1'b0}}, 1'b1} << sch_qm_size_queue) : {Q{1'b0}};
  assign sch_qm_retire_hot = sch_qm_retire_valid ?
      ({{(Q - 1) {1'b0}}, 1'b1} << sch_qm_retire_queue) : {Q{1'b0}};
  assign sch_qm_drop_hot = (sch_qm_retire_valid && sch_qm_retire_drop) ?
      ({{(Q - 1) {1'b0}}, 1'b1} << sch_qm_retire_queue) : {Q{1'b0}};
  assign sch_qm_sqdb_hot = sch_qm_sqdb_valid ?
      ({{(Q - 1) {1'b0}}, 1'b1} << sch_qm_sqdb_queue) : {Q{1'b0}};
  assign sch_qm_cqdb_hot = sch_qm_cqdb_valid ?
      ({{(Q - 1) {1'b0}}, 1'b1} << sch_qm_cqdb_queue) : {Q{1'b0}};
  assign sch_qm_cqrel_hot = sch_qm_cqrel_valid ?
      ({{(Q - 1) {1'b0}}, 1'b1} << sch_qm_cqrel_queue) : {Q{1'b0}};
  assign sch_qm_errarr_hot = sch_qm_errarr_valid ?
      ({{(Q - 1) {1'b0}}, 1'b1} << sch_qm_errarr_queue) : {Q{1'b0}};
  assign sch_qm_ferr_hot = sch_qm_ferr_event_valid ?
      ({{(Q - 1) {1'b0}}, 1'b1} << sch_qm_ferr_event_queue) : {Q{1'b0}};

  // Update ring state and reservations
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_enable_d  <= {Q{1'b0}};
      sch_qm_halt      <= {Q{1'b0}};
      sch_qm_fetch_err <= {Q{1'b0}};
      for (q = 0; q < Q; q = q + 1) begin
        sch_qm_sq_tail[q]      <= {IW{1'b0}};
        sch_qm_fetch_base[q]   <= {IW{1'b0}};
        sch_qm_take_pending[q] <= {SCH_QM_NCMD_W{1'b0}};
        sch_qm_cq_head[q]      <= {IW{1'b0}};
        sch_qm_cq_count[q]     <= {IW{1'b0}};
        sch_qm_qres[q]         <= {SCH_QM_SHARE_W{1'b0}};
      end
    end else begin
      sch_qm_enable_d <= sch_reg_q_enable;
      for (q = 0; q < Q; q = q + 1) begin
        sch_qm_qres[q] <= sch_qm_qres[q] +
            (sch_qm_commit_hot[q] ?
             {{(SCH_QM_SHARE_W - SCH_QM_NCMD_W) {1'b0}}, sch_qm_take} : {SCH_QM_SHARE_W{1'b0}}) -
            {{(SCH_QM_SHARE_W - 1) {1'b0}}, sch_qm_retire_hot[q]};

        if (sch_qm_init_w[q]) begin
          sch_qm_sq_tail[q]      <= {IW{1'b0}};
          sch_qm_fetch_base[q]   <= {IW{1'b0}};
          sch_qm_take_pending[q] <= {SCH_QM_NCMD_W{1'b0}};
          sch_qm_cq_head[q]      <= {IW{1'b0}};
          sch_qm_cq_count[q]     <= {IW{1'b0}};
          sch_qm_halt[q]         <= 1'b0;
          sch_qm_fetch_err[q]    <= 1'b0;
        end else begin
          if (sch_qm_sqdb_hot[q]) begin
            sch_qm_sq_tail[q] <= sch_qm_sqdb_value & sch_qm_sq_mask[q];
          end
          // A fetch's size waits a cycle in a small register before it
          // joins the fetch pointer and the CQ count. The size settles late
          // in the cycle, and the 16-bit adds behind it missed timing at the
          // top level. The pointer and count in use add the pending size.
          sch_qm_take_pending[q] <= sch_qm_commit_hot[q] ? sch_qm_take : {SCH_QM_NCMD_W{1'b0}};
          sch_qm_fetch_base[q]   <= sch_qm_fetch_ptr[q];
          if (sch_qm_cqdb_hot[q]) begin
            sch_qm_cq_head[q] <= sch_qm_cqdb_value & sch_qm_cq_mask[q];
          end
          sch_qm_cq_count[q] <= sch_qm_cq_used[q] -
              {{(IW - 1) {1'b0}}, sch_qm_drop_hot[q]} -
              (sch_qm_cqrel_hot[q] ? sch_qm_cqrel_count : {IW{1'b0}});
          if (sch_qm_errarr_hot[q]) begin
            sch_qm_halt[q] <= 1'b1;
          end
          if (sch_qm_ferr_hot[q]) begin
            sch_qm_fetch_err[q] <= 1'b1;
          end
        end
      end
    end
  end

  // Count reserved buffer entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_buf_reserved <= {SCH_QM_RESERVED_W{1'b0}};
    end else begin
      sch_qm_buf_reserved <= sch_qm_buf_reserved +
          (sch_qm_commit ? {{(SCH_QM_RESERVED_W - SCH_QM_NCMD_W) {1'b0}}, sch_qm_take} :
           {SCH_QM_RESERVED_W{1'b0}}) -
          {{(SCH_QM_RESERVED_W - 1) {1'b0}}, sch_qm_retire_valid};
    end
  end

  // Register doorbells
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_sqdb_valid  <= 1'b0;
      sch_qm_sqdb_queue  <= {SCH_QUEUE_W{1'b0}};
      sch_qm_sqdb_value  <= {IW{1'b0}};
      sch_qm_cqdb_valid  <= 1'b0;
      sch_qm_cqdb_queue  <= {SCH_QUEUE_W{1'b0}};
      sch_qm_cqdb_value  <= {IW{1'b0}};
      sch_qm_cqrel_valid <= 1'b0;
      sch_qm_cqrel_queue <= {SCH_QUEUE_W{1'b0}};
      sch_qm_cqrel_count <= {IW{1'b0}};
    end else begin
      sch_qm_sqdb_valid <= sch_reg_qm_sqtail_valid;
      sch_qm_sqdb_queue <= sch_reg_qm_sqtail_queue;
      sch_qm_sqdb_value <= sch_reg_qm_sqtail_value;
      sch_qm_cqdb_valid <= sch_reg_qm_cqhead_valid;
      sch_qm_cqdb_queue <= sch_reg_qm_cqhead_queue;
      sch_qm_cqdb_value <= sch_reg_qm_cqhead_value;
      sch_qm_cqrel_valid <= sch_qm_cqdb_valid && !sch_qm_init_w[sch_qm_cqdb_queue];
      sch_qm_cqrel_queue <= sch_qm_cqdb_queue;
      sch_qm_cqrel_count <= (sch_qm_cqdb_value - sch_qm_cq_head[sch_qm_cqdb_queue]) &
          sch_qm_cq_mask[sch_qm_cqdb_queue];
    end
  end

  // Queue fetch descriptors
  assign sch_qm_desc_head = sch_qm_desc_mem[sch_qm_desc_rd_ptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_desc_wr_ptr <= {SCH_QM_DESC_PTR_W{1'b0}};
      sch_qm_desc_rd_ptr <= {SCH_QM_DESC_PTR_W{1'b0}};
      sch_qm_desc_count  <= {(SCH_QM_DESC_PTR_W + 1) {1'b0}};
      for (q = 0; q < SCH_QM_DESC_DEPTH; q = q + 1) begin
        sch_qm_desc_mem[q] <= {DESC_W{1'b0}};
      end
    end else begin
      if (sch_qm_commit) begin
        sch_qm_desc_mem[sch_qm_desc_wr_ptr] <= {sch_qm_size_queue, sch_qm_desc_line, sch_qm_take};
        sch_qm_desc_wr_ptr <= sch_qm_desc_wr_ptr + 1'b1;
      end
      if (sch_qm_load) begin
        sch_qm_desc_rd_ptr <= sch_qm_desc_rd_ptr + 1'b1;
      end
      sch_qm_desc_count <= sch_qm_desc_count + {{SCH_QM_DESC_PTR_W{1'b0}}, sch_qm_commit} -
          {{SCH_QM_DESC_PTR_W{1'b0}}, sch_qm_load};
    end
  end

  // Issue two line reads per command
  assign sch_qm_send = sch_qm_cur_valid && (!sch_qm_mem_rd_valid || sch_mem_qm_rd_ready);
  assign sch_qm_cur_cmd = {1'b0, sch_qm_cur_step[SCH_QM_STEP_W-1:1]} + 1'b1;
  assign sch_qm_send_last = sch_qm_send && sch_qm_cur_step[0] && (sch_qm_cur_cmd == sch_qm_cur_count);
  assign sch_qm_load = (!sch_qm_cur_valid || sch_qm_send_last) && (sch_qm_desc_count != 0);
  assign sch_qm_send_entry = sch_qm_cur_step[0] ? sch_qm_cur_entry : sch_qm_free_entry;
  assign sch_qm_alloc_valid = sch_qm_send && !sch_qm_cur_step[0];
  assign sch_qm_alloc_queue = sch_qm_cur_queue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_cur_valid <= 1'b0;
      sch_qm_cur_queue <= {SCH_QUEUE_W{1'b0}};
      sch_qm_cur_line  <= {SCH_LINE_W{1'b0}};
      sch_qm_cur_count <= {SCH_QM_NCMD_W{1'b0}};
      sch_qm_cur_step  <= {SCH_QM_STEP_W{1'b0}};
      sch_qm_cur_entry <= {SCH_QM_ENTRY_W{1'b0}};
    end else begin
      if (sch_qm_load) begin
        sch_qm_cur_valid <= 1'b1;
        {sch_qm_cur_queue, sch_qm_cur_line, sch_qm_cur_count} <= sch_qm_desc_head;
        sch_qm_cur_step <= {SCH_QM_STEP_W{1'b0}};
      end else if (sch_qm_send_last) begin
        sch_qm_cur_valid <= 1'b0;
      end else if (sch_qm_send) begin
        sch_qm_cur_step <= sch_qm_cur_step + 1'b1;
      end
      if (sch_qm_alloc_valid) begin
        sch_qm_cur_entry <= sch_qm_free_entry;
      end
    end
  end

  // Hold each read until sch_mem takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_mem_rd_valid <= 1'b0;
      sch_qm_mem_rd_addr  <= {SCH_LINE_W{1'b0}};
      sch_qm_mem_rd_tag   <= {SCH_MEM_TAG_W{1'b0}};
    end else if (sch_qm_send) begin
      sch_qm_mem_rd_valid <= 1'b1;
      sch_qm_mem_rd_addr <= {
        sch_qm_cur_line[SCH_LINE_W-1:SCH_QM_STEP_W],
        sch_qm_cur_line[SCH_QM_STEP_W-1:0] + sch_qm_cur_step
      };
      sch_qm_mem_rd_tag <= {1'b0, sch_qm_send_entry, sch_qm_cur_step[0]};
    end else if (sch_mem_qm_rd_ready) begin
      sch_qm_mem_rd_valid <= 1'b0;
    end
  end

  // Flatten per-queue state
  genvar g;
  generate
    for (g = 0; g < Q; g = g + 1) begin : g_flat
      assign sch_qm_qres_bus[g*SCH_QM_SHARE_W+:SCH_QM_SHARE_W] = sch_qm_qres[g];
    end
  endgenerate

  assign sch_qm_init = sch_qm_init_w;
  assign sch_qm_reg_q_ferr = sch_qm_fetch_err;

endmodule
