// Far-atomic channel front-end
module sch_fau_far #(
    parameter integer FAR_TAGS = 64
) (
    clk,
    rst_n,
    far_req_valid,
    far_req_ready,
    far_req_tag,
    far_req_op,
    far_req_addr0,
    far_req_addr1,
    far_req_cmp,
    far_req_swp,
    far_rsp_valid,
    far_rsp_ready,
    far_rsp_tag,
    far_rsp_status,
    far_rsp_applied,
    far_rsp_last,
    far_rsp_data,
    sch_reg_fau_queue_busy,
    sch_reg_q_sqbase,
    sch_reg_q_cqbase,
    sch_reg_q_sqlog2,
    sch_reg_q_cqlog2,
    sch_reg_fau_table_busy,
    sch_reg_fau_stash_base,
    sch_reg_mov_logbase,
    sch_fau_far_ureq_valid,
    sch_fau_far_ureq_src,
    sch_fau_far_ureq_rid,
    sch_fau_far_ureq_op,
    sch_fau_far_ureq_line0,
    sch_fau_far_ureq_line1,
    sch_fau_far_ureq_pair,
    sch_fau_far_ureq_off0,
    sch_fau_far_ureq_off1,
    sch_fau_far_ureq_wide,
    sch_fau_far_ureq_opa,
    sch_fau_far_ureq_opb,
    sch_fau_far_ureq_wdata,
    sch_fau_far_ureq_wstrb,
    sch_fau_far_ureq_full,
    sch_fau_alloc_far_ready,
    sch_fau_ursp_valid,
    sch_fau_ursp_src,
    sch_fau_ursp_rid,
    sch_fau_ursp_status,
    sch_fau_ursp_applied,
    sch_fau_ursp_last,
    sch_fau_ursp_data,
    sch_fau_far_ursp_ready,
    sch_fau_far_err_valid,
    sch_fau_far_err_code,
    sch_fau_far_err_info,
    sch_fau_far_err_ready,
    sch_fau_maint_epoch,
    sch_fau_far_prior_open
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer FAR_TAG_W = $clog2(FAR_TAGS);
  localparam integer SLOTS = 16;
  localparam integer SLOT_W = 4;
  localparam integer OLD_W = SCH_SLOTDATA_W;
  localparam integer WORD_W = SCH_ADDR_W - 3;
  localparam integer REQ_W = FAR_TAG_W + SCH_FAR_OP_W + WORD_W + SCH_LINE_W + 2 * SCH_SLOTDATA_W + 2;
  localparam integer REQ_DEPTH = 4;
  localparam integer REQ_PTR_W = 2;
  localparam integer REQ_COUNT_W = 3;
  localparam [REQ_DEPTH-1:0] REQ_ONE = 1;
  localparam integer WORD_LINE_LSB = 3;

  // Request queue entry fields
  localparam integer RQ_SWP_LSB = 0;
  localparam integer RQ_CMP_LSB = RQ_SWP_LSB + SCH_SLOTDATA_W;
  localparam integer RQ_LINE1_LSB = RQ_CMP_LSB + SCH_SLOTDATA_W;
  localparam integer RQ_WORD0_LSB = RQ_LINE1_LSB + SCH_LINE_W;
  localparam integer RQ_OP_LSB = RQ_WORD0_LSB + WORD_W;
  localparam integer RQ_TAG_LSB = RQ_OP_LSB + SCH_FAR_OP_W;
  localparam integer RQ_PAIR_BIT = RQ_TAG_LSB + FAR_TAG_W;
  localparam integer RQ_GOOD_BIT = RQ_PAIR_BIT + 1;

  input wire clk;
  input wire rst_n;

  input wire far_req_valid;
  output wire far_req_ready;
  input wire [FAR_TAG_W-1:0] far_req_tag;
  input wire [SCH_FAR_OP_W-1:0] far_req_op;
  input wire [SCH_ADDR_W-1:0] far_req_addr0;
  input wire [SCH_ADDR_W-1:0] far_req_addr1;
  input wire [SCH_SLOTDATA_W-1:0] far_req_cmp;
  input wire [SCH_SLOTDATA_W-1:0] far_req_swp;
  output reg far_rsp_valid;
  input wire far_rsp_ready;
  output reg [FAR_TAG_W-1:0] far_rsp_tag;
  output reg [SCH_FST_W-1:0] far_rsp_status;
  output reg far_rsp_applied;
  output reg far_rsp_last;
  output wire [SCH_DATA_W-1:0] far_rsp_data;

  input wire [SCH_QUEUES-1:0] sch_reg_fau_queue_busy;
  input wire [SCH_QUEUES*SCH_LINE_W-1:0] sch_reg_q_sqbase;
  input wire [SCH_QUEUES*SCH_LINE_W-1:0] sch_reg_q_cqbase;
  input wire [SCH_QUEUES*SCH_QLOG2_W-1:0] sch_reg_q_sqlog2;
  input wire [SCH_QUEUES*SCH_QLOG2_W-1:0] sch_reg_q_cqlog2;
  input wire [SCH_TABLES-1:0] sch_reg_fau_table_busy;
  input wire [SCH_TABLES*SCH_STASH_BASE_W-1:0] sch_reg_fau_stash_base;
  input wire [SCH_LINE_W-1:0] sch_reg_mov_logbase;

  output reg sch_fau_far_ureq_valid;
  output wire [1:0] sch_fau_far_ureq_src;
  output reg [SCH_FAU_RID_W-1:0] sch_fau_far_ureq_rid;
  output reg [SCH_UOP_W-1:0] sch_fau_far_ureq_op;
  output reg [SCH_LINE_W-1:0] sch_fau_far_ureq_line0;
  output reg [SCH_LINE_W-1:0] sch_fau_far_ureq_line1;
  output reg sch_fau_far_ureq_pair;
  output reg [2:0] sch_fau_far_ureq_off0;
  output wire [2:0] sch_fau_far_ureq_off1;
  output reg sch_fau_far_ureq_wide;
  output reg [SCH_SLOTDATA_W-1:0] sch_fau_far_ureq_opa;
  output reg [SCH_SLOTDATA_W-1:0] sch_fau_far_ureq_opb;
  output wire [SCH_DATA_W-1:0] sch_fau_far_ureq_wdata;
  output wire [SCH_STRB_W-1:0] sch_fau_far_ureq_wstrb;
  output wire sch_fau_far_ureq_full;
  input wire sch_fau_alloc_far_ready;

  input wire sch_fau_ursp_valid;
  input wire [1:0] sch_fau_ursp_src;
  input wire [SCH_FAU_RID_W-1:0] sch_fau_ursp_rid;
  input wire [SCH_FST_W-1:0] sch_fau_ursp_status;
  input wire sch_fau_ursp_applied;
  input wire sch_fau_ursp_last;
  input wire [SCH_DATA_W-1:0] sch_fau_ursp_data;
  output wire sch_fau_far_ursp_ready;

  output reg sch_fau_far_err_valid;
  output wire [SCH_ERR_CODE_W-1:0] sch_fau_far_err_code;
  output reg [SCH_ERR_INFO_W-1:0] sch_fau_far_err_info;
  input wire sch_fau_far_err_ready;

  // Claim epoch of new requests, and an open one of the other epoch
  input wire sch_fau_maint_epoch;
  output wire sch_fau_far_prior_open;

  // The tag is the whole request id of this source
  /* verilator lint_off UNUSEDSIGNAL */
  wire sch_fau_unused = ^sch_fau_ursp_rid[SCH_FAU_RID_W-1:FAR_TAG_W];
  /* verilator lint_on UNUSEDSIGNAL */

  integer i;

  function automatic [SLOT_W-1:0] first_set;
    input [SLOTS-1:0] vector;
    integer k;
    begin
      first_set = {SLOT_W{1'b0}};
      for (k = SLOTS - 1; k >= 0; k = k - 1) begin
        if (vector[k]) first_set = k[SLOT_W-1:0];
      end
    end
  endfunction

  function automatic [FAR_TAG_W-1:0] first_tag;
    input [FAR_TAGS-1:0] vector;
    integer k;
    begin
      first_tag = {FAR_TAG_W{1'b0}};
      for (k = FAR_TAGS - 1; k >= 0; k = k - 1) begin
        if (vector[k]) first_tag = k[FAR_TAG_W-1:0];
      end
    end
  endfunction

  // Round robin pick among the tags above the previous grant
  function automatic [FAR_TAG_W-1:0] rr_pick;
    input [FAR_TAGS-1:0] vector;
    input [FAR_TAGS-1:0] above;
    reg [FAR_TAGS-1:0] upper;
    begin
      upper   = vector & above;
      rr_pick = (|upper) ? first_tag(upper) : first_tag(vector);
    end
  endfunction

  // Hold every ready low until the cycle after reset ends
  reg sch_fau_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_live <= 1'b0;
    end else begin
      sch_fau_live <= 1'b1;
    end
  end

  // Check alignment on entry
  reg  sch_fau_in_good;
  wire sch_fau_in_pair;

  always @(*) begin
    case (far_req_op)
      SCH_FAR_CAS64, SCH_FAR_FAA64, SCH_FAR_SWAP64: sch_fau_in_good = (far_req_addr0[2:0] == 3'd0);
      SCH_FAR_CAS128: sch_fau_in_good = (far_req_addr0[3:0] == 4'd0);
      SCH_FAR_READ2: sch_fau_in_good = (far_req_addr0[5:0] == 6'd0) & (far_req_addr1[5:0] == 6'd0);
      default: sch_fau_in_good = 1'b0;
    endcase
  end

  assign sch_fau_in_pair = (far_req_op == SCH_FAR_READ2) &
      (far_req_addr0[SCH_ADDR_W-1:6] != far_req_addr1[SCH_ADDR_W-1:6]);

  integer slot;

  // Request queue. An entry is checked against the block-owned regions in
  // the cycle after it is written, and the head waits for that check.
  reg [REQ_W-1:0] sch_fau_req_mem[0:REQ_DEPTH-1];
  reg [REQ_PTR_W-1:0] sch_fau_req_wptr;
  reg [REQ_PTR_W-1:0] sch_fau_req_rptr;
  reg [REQ_COUNT_W-1:0] sch_fau_req_count;
  reg [REQ_DEPTH-1:0] sch_fau_req_fresh_slot;
  reg [SCH_LINE_W-1:0] sch_fau_req_fresh_line0;
  reg [SCH_LINE_W-1:0] sch_fau_req_fresh_line1;
  reg sch_fau_fresh_read2;
  reg [REQ_DEPTH-1:0] sch_fau_req_owned;
  wire sch_fau_req_push;
  wire [REQ_DEPTH-1:0] sch_fau_req_push_slot;
  wire sch_fau_req_pop;
  wire [REQ_W-1:0] sch_fau_req_head;
  wire sch_fau_head_valid;
  wire sch_fau_head_shape_good;
  wire sch_fau_head_good;
  wire sch_fau_head_pair;
  wire [FAR_TAG_W-1:0] sch_fau_head_tag;
  wire [SCH_FAR_OP_W-1:0] sch_fau_head_op;
  wire [WORD_W-1:0] sch_fau_head_word0;
  wire [SCH_LINE_W-1:0] sch_fau_head_line1;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_head_cmp;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_head_swp;
  wire sch_fau_check0_owned;
  wire sch_fau_check0_stash;
  wire sch_fau_check1_owned;
  wire sch_fau_check1_stash;

  // Hold the channel while a tag-reuse record waits for the error log, and
  // from a reusing request until it leaves the queue, which it does only once
  // the earlier request with its tag is answered
  reg sch_fau_reuse_hold;
  reg [REQ_PTR_W-1:0] sch_fau_reuse_ptr;

  assign far_req_ready = sch_fau_live & (sch_fau_req_count != REQ_DEPTH[REQ_COUNT_W-1:0]) &
      sch_fau_far_err_ready & ~sch_fau_reuse_hold;
  assign sch_fau_req_push = far_req_valid & far_req_ready;
  assign sch_fau_req_push_slot = {REQ_DEPTH{sch_fau_req_push}} & (REQ_ONE << sch_fau_req_wptr);
  assign sch_fau_head_valid = (sch_fau_req_count != {REQ_COUNT_W{1'b0}}) &
      ~sch_fau_req_fresh_slot[sch_fau_req_rptr];
  assign sch_fau_req_head = sch_fau_req_mem[sch_fau_req_rptr];
  assign sch_fau_head_shape_good = sch_fau_req_head[RQ_GOOD_BIT];
  assign sch_fau_head_pair = sch_fau_req_head[RQ_PAIR_BIT];
  assign sch_fau_head_tag = sch_fau_req_head[RQ_TAG_LSB+:FAR_TAG_W];
  assign sch_fau_head_op = sch_fau_req_head[RQ_OP_LSB+:SCH_FAR_OP_W];
  assign sch_fau_head_word0 = sch_fau_req_head[RQ_WORD0_LSB+:WORD_W];
  assign sch_fau_head_line1 = sch_fau_req_head[RQ_LINE1_LSB+:SCH_LINE_W];
  assign sch_fau_head_cmp = sch_fau_req_head[RQ_CMP_LSB+:SCH_SLOTDATA_W];
  assign sch_fau_head_swp = sch_fau_req_head[RQ_SWP_LSB+:SCH_SLOTDATA_W];
  assign sch_fau_head_good = sch_fau_head_shape_good & ~sch_fau_req_owned[sch_fau_req_rptr];

  // Check both lines of the entry written last cycle

  sch_fau_region #(
      .STASH(1)
  ) u_region0 (
      .sch_fau_region_line   (sch_fau_req_fresh_line0),
      .sch_reg_fau_queue_busy(sch_reg_fau_queue_busy),
      .sch_reg_q_sqbase      (sch_reg_q_sqbase),
      .sch_reg_q_cqbase      (sch_reg_q_cqbase),
      .sch_reg_q_sqlog2      (sch_reg_q_sqlog2),
      .sch_reg_q_cqlog2      (sch_reg_q_cqlog2),
      .sch_reg_fau_table_busy(sch_reg_fau_table_busy),
      .sch_reg_fau_stash_base(sch_reg_fau_stash_base),
      .sch_reg_mov_logbase   (sch_reg_mov_logbase),
      .sch_fau_region_owned  (sch_fau_check0_owned),
      .sch_fau_region_stash  (sch_fau_check0_stash)
  );

  sch_fau_region #(
      .STASH(0)
  ) u_region1 (
      .sch_fau_region_line   (sch_fau_req_fresh_line1),
      .sch_reg_fau_queue_busy(sch_reg_fau_queue_busy),
      .sch_reg_q_sqbase      (sch_reg_q_sqbase),
      .sch_reg_q_cqbase      (sch_reg_q_cqbase),
      .sch_reg_q_sqlog2      (sch_reg_q_sqlog2),
      .sch_reg_q_cqlog2      (sch_reg_q_cqlog2),
      .sch_reg_fau_table_busy(sch_reg_fau_table_busy),
      .sch_reg_fau_stash_base(sch_reg_fau_stash_base),
      .sch_reg_mov_logbase   (sch_reg_mov_logbase),
      .sch_fau_region_owned  (sch_fau_check1_owned),
      .sch_fau_region_stash  (sch_fau_check1_stash)
  );

  // The second line and the stash flag of a READ2 need no check
  /* verilator lint_off UNUSEDSIGNAL */
  wire sch_fau_unused_check = sch_fau_check1_stash;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (sch_fau_req_push) begin
      sch_fau_req_mem[sch_fau_req_wptr] <= {
        sch_fau_in_good,
        sch_fau_in_pair,
        far_req_tag,
        far_req_op,
        far_req_addr0[SCH_ADDR_W-1:WORD_LINE_LSB],
        far_req_addr1[SCH_ADDR_W-1:SCH_ADDR_W-SCH_LINE_W],
        far_req_cmp,
        far_req_swp
      };
      sch_fau_req_fresh_line0 <= far_req_addr0[SCH_ADDR_W-1:SCH_ADDR_W-SCH_LINE_W];
      sch_fau_req_fresh_line1 <= far_req_addr1[SCH_ADDR_W-1:SCH_ADDR_W-SCH_LINE_W];
      sch_fau_fresh_read2 <= (far_req_op == SCH_FAR_READ2);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_req_wptr <= {REQ_PTR_W{1'b0}};
      sch_fau_req_rptr <= {REQ_PTR_W{1'b0}};
      sch_fau_req_count <= {REQ_COUNT_W{1'b0}};
      sch_fau_req_fresh_slot <= {REQ_DEPTH{1'b0}};
      sch_fau_req_owned <= {REQ_DEPTH{1'b0}};
    end else begin
      if (sch_fau_req_push) begin
        sch_fau_req_wptr <= sch_fau_req_wptr + 1'b1;
      end
      if (sch_fau_req_pop) begin
        sch_fau_req_rptr <= sch_fau_req_rptr + 1'b1;
      end
      sch_fau_req_count <= sch_fau_req_count + {{(REQ_COUNT_W - 1) {1'b0}}, sch_fau_req_push} -
          {{(REQ_COUNT_W - 1) {1'b0}}, sch_fau_req_pop};

      // A READ2 is refused as a load on either line, an atomic as a store
      sch_fau_req_fresh_slot <= sch_fau_req_push_slot;
      for (slot = 0; slot < REQ_DEPTH; slot = slot + 1) begin
        if (sch_fau_req_fresh_slot[slot]) begin
          sch_fau_req_owned[slot] <= sch_fau_fresh_read2 ?
              (sch_fau_check0_owned | sch_fau_check1_owned) :
              (sch_fau_check0_owned | sch_fau_check0_stash);
        end
      end
    end
  end

  // Per-tag response state, and a two-line landing slot for READ2
  reg [FAR_TAGS-1:0] sch_fau_tag_busy;
  reg [FAR_TAGS-1:0] sch_fau_tag_done;
  reg [FAR_TAGS-1:0] sch_fau_tag_two;
  reg [FAR_TAGS-1:0] sch_fau_tag_zero;
  reg [FAR_TAGS-1:0] sch_fau_tag_beat;
  reg [FAR_TAGS-1:0] sch_fau_tag_applied0;
  reg [FAR_TAGS-1:0] sch_fau_tag_applied1;
  reg [FAR_TAGS-1:0] sch_fau_tag_last0;
  reg [SCH_FST_W-1:0] sch_fau_tag_status0[0:FAR_TAGS-1];
  reg [SCH_FST_W-1:0] sch_fau_tag_status1[0:FAR_TAGS-1];
  reg [SLOT_W-1:0] sch_fau_tag_slot[0:FAR_TAGS-1];
  reg [SLOTS-1:0] sch_fau_slot_busy;

  // Accept the head once its tag is free and, for READ2, a slot is reserved
  wire sch_fau_ureq_free;
  wire sch_fau_head_tag_busy;
  wire sch_fau_head_two;
  wire sch_fau_accept;
  wire [SLOT_W-1:0] sch_fau_new_slot;

  assign sch_fau_ureq_free = ~sch_fau_far_ureq_valid | sch_fau_alloc_far_ready;
  assign sch_fau_head_tag_busy = sch_fau_tag_busy[sch_fau_head_tag];
  assign sch_fau_head_two = sch_fau_head_good & (sch_fau_head_op == SCH_FAR_READ2);
  assign sch_fau_accept = sch_fau_head_valid & ~sch_fau_head_tag_busy &
      (~sch_fau_head_two | ~&sch_fau_slot_busy) & (~sch_fau_head_good | sch_fau_ureq_free);
  assign sch_fau_new_slot = first_set(~sch_fau_slot_busy);
  assign sch_fau_req_pop = sch_fau_accept;

  // Log a tag reused while in flight, at the cycle it is accepted
  reg [REQ_DEPTH-1:0] sch_fau_req_tag_valid;
  reg [FAR_TAG_W-1:0] sch_fau_req_tag[0:REQ_DEPTH-1];
  reg sch_fau_in_queued;
  wire sch_fau_in_answered;
  wire sch_fau_in_reuse;

  assign sch_fau_in_answered = far_rsp_valid & far_rsp_ready & far_rsp_last &
      (far_rsp_tag == far_req_tag);
  always @(*) begin
    sch_fau_in_queued = 1'b0;
    for (i = 0; i < REQ_DEPTH; i = i + 1) begin
      sch_fau_in_queued = sch_fau_in_queued |
          (sch_fau_req_tag_valid[i] & (sch_fau_req_tag[i] == far_req_tag));
    end
  end
  assign sch_fau_in_reuse = (sch_fau_tag_busy[far_req_tag] & ~sch_fau_in_answered) |
      sch_fau_in_queued;
  assign sch_fau_far_err_code = SCH_ERR_FAR_TAG_REUSE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_req_tag_valid <= {REQ_DEPTH{1'b0}};
      for (i = 0; i < REQ_DEPTH; i = i + 1) begin
        sch_fau_req_tag[i] <= {FAR_TAG_W{1'b0}};
      end
      sch_fau_far_err_valid <= 1'b0;
      sch_fau_far_err_info  <= {SCH_ERR_INFO_W{1'b0}};
      sch_fau_reuse_hold    <= 1'b0;
      sch_fau_reuse_ptr     <= {REQ_PTR_W{1'b0}};
    end else begin
      if (sch_fau_req_pop) begin
        sch_fau_req_tag_valid[sch_fau_req_rptr] <= 1'b0;
      end
      if (sch_fau_req_push) begin
        sch_fau_req_tag_valid[sch_fau_req_wptr] <= 1'b1;
        sch_fau_req_tag[sch_fau_req_wptr] <= far_req_tag;
      end
      sch_fau_far_err_valid <= sch_fau_req_push & sch_fau_in_reuse;
      if (sch_fau_req_push & sch_fau_in_reuse) begin
        sch_fau_far_err_info <= {{(SCH_ERR_INFO_W - FAR_TAG_W) {1'b0}}, far_req_tag};
      end

      // Track the reusing request until it is popped
      if (sch_fau_req_push & sch_fau_in_reuse) begin
        sch_fau_reuse_hold <= 1'b1;
        sch_fau_reuse_ptr  <= sch_fau_req_wptr;
      end else if (sch_fau_req_pop & (sch_fau_req_rptr == sch_fau_reuse_ptr)) begin
        sch_fau_reuse_hold <= 1'b0;
      end
    end
  end

  // Unified request register
  reg [SCH_UOP_W-1:0] sch_fau_head_uop;

  always @(*) begin
    case (sch_fau_head_op)
      SCH_FAR_CAS128: sch_fau_head_uop = SCH_UOP_CAS128;
      SCH_FAR_FAA64: sch_fau_head_uop = SCH_UOP_FAA64;
      SCH_FAR_SWAP64: sch_fau_head_uop = SCH_UOP_SWAP64;
      SCH_FAR_READ2: sch_fau_head_uop = SCH_UOP_READ2;
      default: sch_fau_head_uop = SCH_UOP_CAS64;
    endcase
  end

  assign sch_fau_far_ureq_src   = SCH_FAU_SRC_FAR;
  assign sch_fau_far_ureq_off1  = 3'd0;
  assign sch_fau_far_ureq_wdata = {SCH_DATA_W{1'b0}};
  assign sch_fau_far_ureq_wstrb = {SCH_STRB_W{1'b0}};
  assign sch_fau_far_ureq_full  = 1'b0;

  wire sch_fau_ureq_load;

  assign sch_fau_ureq_load = sch_fau_accept & sch_fau_head_good;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_far_ureq_valid <= 1'b0;
    end else if (sch_fau_ureq_load) begin
      sch_fau_far_ureq_valid <= 1'b1;
    end else if (sch_fau_alloc_far_ready) begin
      sch_fau_far_ureq_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (sch_fau_ureq_load) begin
      sch_fau_far_ureq_rid <= {{(SCH_FAU_RID_W - FAR_TAG_W) {1'b0}}, sch_fau_head_tag};
      sch_fau_far_ureq_op <= sch_fau_head_uop;
      sch_fau_far_ureq_line0 <= sch_fau_head_word0[WORD_W-1:3];
      sch_fau_far_ureq_line1 <= (sch_fau_head_op == SCH_FAR_READ2) ? sch_fau_head_line1 :
          sch_fau_head_word0[WORD_W-1:3];
      sch_fau_far_ureq_pair <= sch_fau_head_pair;
      sch_fau_far_ureq_off0 <= sch_fau_head_word0[2:0];
      sch_fau_far_ureq_wide <= (sch_fau_head_op == SCH_FAR_CAS128);
      sch_fau_far_ureq_opa <= sch_fau_head_cmp;
      sch_fau_far_ureq_opb <= sch_fau_head_swp;
    end
  end

  // Response intake
  wire sch_fau_rsp_take;
  wire [FAR_TAG_W-1:0] sch_fau_rsp_tag;
  wire [SLOT_W-1:0] sch_fau_rsp_slot;
  wire sch_fau_rsp_beat;
  wire sch_fau_rsp_two;

  assign sch_fau_far_ursp_ready = sch_fau_live;
  assign sch_fau_rsp_take = sch_fau_ursp_valid & sch_fau_live & (sch_fau_ursp_src == SCH_FAU_SRC_FAR);
  assign sch_fau_rsp_tag = sch_fau_ursp_rid[FAR_TAG_W-1:0];
  assign sch_fau_rsp_slot = sch_fau_tag_slot[sch_fau_rsp_tag];
  assign sch_fau_rsp_beat = sch_fau_tag_beat[sch_fau_rsp_tag];
  assign sch_fau_rsp_two = sch_fau_tag_two[sch_fau_rsp_tag];

  // Old values by tag, READ2 lines by slot and beat
  wire sch_fau_data_ren;
  wire [FAR_TAG_W-1:0] sch_fau_old_raddr;
  wire [OLD_W-1:0] sch_fau_old_rdata;
  wire [SLOT_W:0] sch_fau_line_raddr;
  wire [SCH_DATA_W-1:0] sch_fau_line_rdata;

  sch_ram_1r1w #(
      .DEPTH(FAR_TAGS),
      .WIDTH(OLD_W)
  ) u_old (
      .clk  (clk),
      .ren  (sch_fau_data_ren),
      .raddr(sch_fau_old_raddr),
      .rdata(sch_fau_old_rdata),
      .wen  (sch_fau_rsp_take & ~sch_fau_rsp_two),
      .waddr(sch_fau_rsp_tag),
      .wdata(sch_fau_ursp_data[OLD_W-1:0])
  );

  sch_ram_1r1w #(
      .DEPTH(2 * SLOTS),
      .WIDTH(SCH_DATA_W)
  ) u_lines (
      .clk  (clk),
      .ren  (sch_fau_data_ren),
      .raddr(sch_fau_line_raddr),
      .rdata(sch_fau_line_rdata),
      .wen  (sch_fau_rsp_take & sch_fau_rsp_two),
      .waddr({sch_fau_rsp_slot, sch_fau_rsp_beat}),
      .wdata(sch_fau_ursp_data)
  );

  // The old-value store holds the low bits only, the rest of an atomic's data is zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire sch_fau_unused_data = ^sch_fau_ursp_data[SCH_DATA_W-1:OLD_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // Response selection, both beats of a READ2 back to back
  reg [FAR_TAGS-1:0] sch_fau_out_above;
  reg sch_fau_out_release;
  reg sch_fau_out_second;
  reg [FAR_TAG_W-1:0] sch_fau_out_second_tag;
  reg sch_fau_out_zero;
  reg sch_fau_out_two;
  wire sch_fau_out_load;
  wire sch_fau_out_pick;
  wire [FAR_TAG_W-1:0] sch_fau_out_tag;
  wire sch_fau_out_final;

  assign sch_fau_out_load = ~far_rsp_valid | far_rsp_ready;
  assign sch_fau_out_pick = sch_fau_out_load & (sch_fau_out_second | (|sch_fau_tag_done));
  assign sch_fau_out_tag = sch_fau_out_second ? sch_fau_out_second_tag : rr_pick(
      sch_fau_tag_done, sch_fau_out_above
  );

  // Keep the grant as the mask of the tags above it, so the pick starts
  // from a register and not from a compare per tag
  wire [FAR_TAGS-1:0] sch_fau_out_next_above = ({FAR_TAGS{1'b1}} << sch_fau_out_tag) << 1;
  assign sch_fau_out_final = sch_fau_out_second | sch_fau_tag_last0[sch_fau_out_tag];
  assign sch_fau_data_ren = sch_fau_out_pick;
  assign sch_fau_old_raddr = sch_fau_out_tag;
  assign sch_fau_line_raddr = {sch_fau_tag_slot[sch_fau_out_tag], sch_fau_out_second};
  assign far_rsp_data = sch_fau_out_zero ? {SCH_DATA_W{1'b0}} :
      sch_fau_out_two ? sch_fau_line_rdata : {{(SCH_DATA_W - OLD_W) {1'b0}}, sch_fau_old_rdata};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_rsp_valid <= 1'b0;
      far_rsp_tag <= {FAR_TAG_W{1'b0}};
      far_rsp_status <= SCH_FST_OK;
      far_rsp_applied <= 1'b0;
      far_rsp_last <= 1'b0;
      sch_fau_out_zero <= 1'b0;
      sch_fau_out_two <= 1'b0;
      sch_fau_out_above <= {{(FAR_TAGS - 1) {1'b1}}, 1'b0};
      sch_fau_out_release <= 1'b0;
      sch_fau_out_second <= 1'b0;
      sch_fau_out_second_tag <= {FAR_TAG_W{1'b0}};
    end else begin
      if (sch_fau_out_pick) begin
        far_rsp_valid <= 1'b1;
        far_rsp_tag <= sch_fau_out_tag;
        far_rsp_status <= sch_fau_out_second ? sch_fau_tag_status1[sch_fau_out_tag] :
            sch_fau_tag_status0[sch_fau_out_tag];
        far_rsp_applied <= sch_fau_out_second ? sch_fau_tag_applied1[sch_fau_out_tag] :
            sch_fau_tag_applied0[sch_fau_out_tag];
        far_rsp_last <= sch_fau_out_final;
        sch_fau_out_zero <= sch_fau_tag_zero[sch_fau_out_tag];
        sch_fau_out_two <= sch_fau_tag_two[sch_fau_out_tag];
        if (!sch_fau_out_second) begin
          sch_fau_out_above <= sch_fau_out_next_above;
        end
        sch_fau_out_second <= ~sch_fau_out_final;
        sch_fau_out_second_tag <= sch_fau_out_tag;
      end else if (far_rsp_ready) begin
        far_rsp_valid <= 1'b0;
      end
      sch_fau_out_release <= sch_fau_out_pick & sch_fau_out_final &
          sch_fau_tag_two[sch_fau_out_tag];
    end
  end

  // Free the tag when its last beat is taken
  wire sch_fau_answered;

  assign sch_fau_answered = far_rsp_valid & far_rsp_ready & far_rsp_last;

  // Tag and slot table update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_tag_busy <= {FAR_TAGS{1'b0}};
      sch_fau_tag_done <= {FAR_TAGS{1'b0}};
      sch_fau_tag_two <= {FAR_TAGS{1'b0}};
      sch_fau_tag_zero <= {FAR_TAGS{1'b0}};
      sch_fau_tag_beat <= {FAR_TAGS{1'b0}};
      sch_fau_tag_applied0 <= {FAR_TAGS{1'b0}};
      sch_fau_tag_applied1 <= {FAR_TAGS{1'b0}};
      sch_fau_tag_last0 <= {FAR_TAGS{1'b0}};
      sch_fau_slot_busy <= {SLOTS{1'b0}};
      for (i = 0; i < FAR_TAGS; i = i + 1) begin
        sch_fau_tag_status0[i] <= SCH_FST_OK;
        sch_fau_tag_status1[i] <= SCH_FST_OK;
        sch_fau_tag_slot[i] <= {SLOT_W{1'b0}};
      end
    end else begin
      if (sch_fau_answered) begin
        sch_fau_tag_busy[far_rsp_tag] <= 1'b0;
      end

      // Release the landing slot in the cycle after the final beat is
      // picked, through the registered tag. The slot then never waits on
      // the pick, and its tag stays busy until that beat is taken.
      if (sch_fau_out_pick) begin
        sch_fau_tag_done[sch_fau_out_tag] <= 1'b0;
      end
      if (sch_fau_out_release) begin
        sch_fau_slot_busy[sch_fau_tag_slot[far_rsp_tag]] <= 1'b0;
      end

      // Record a response beat
      if (sch_fau_rsp_take) begin
        sch_fau_tag_beat[sch_fau_rsp_tag] <= 1'b1;
        if (sch_fau_rsp_beat) begin
          sch_fau_tag_status1[sch_fau_rsp_tag]  <= sch_fau_ursp_status;
          sch_fau_tag_applied1[sch_fau_rsp_tag] <= sch_fau_ursp_applied;
        end else begin
          sch_fau_tag_status0[sch_fau_rsp_tag]  <= sch_fau_ursp_status;
          sch_fau_tag_applied0[sch_fau_rsp_tag] <= sch_fau_ursp_applied;
          sch_fau_tag_last0[sch_fau_rsp_tag]    <= sch_fau_ursp_last;
        end
        if (sch_fau_ursp_last) begin
          sch_fau_tag_done[sch_fau_rsp_tag] <= 1'b1;
        end
      end

      // Take the tag, and a slot for a READ2
      if (sch_fau_accept) begin
        sch_fau_tag_busy[sch_fau_head_tag] <= 1'b1;
        sch_fau_tag_done[sch_fau_head_tag] <= ~sch_fau_head_good;
        sch_fau_tag_two[sch_fau_head_tag] <= sch_fau_head_two;
        sch_fau_tag_zero[sch_fau_head_tag] <= ~sch_fau_head_good;
        sch_fau_tag_beat[sch_fau_head_tag] <= 1'b0;
        sch_fau_tag_status0[sch_fau_head_tag] <= SCH_FST_BAD_REQUEST;
        sch_fau_tag_applied0[sch_fau_head_tag] <= 1'b0;
        sch_fau_tag_last0[sch_fau_head_tag] <= 1'b1;
        if (sch_fau_head_two) begin
          sch_fau_tag_slot[sch_fau_head_tag]  <= sch_fau_new_slot;
          sch_fau_slot_busy[sch_fau_new_slot] <= 1'b1;
        end
      end
    end
  end

  // Claim epoch of each queued request, then of its tag until the last beat
  // is taken. The queue keeps arrival order, so a request of the old epoch,
  // if any, is at the head.
  reg [REQ_DEPTH-1:0] sch_fau_req_epoch;
  reg [FAR_TAGS-1:0] sch_fau_tag_epoch;
  wire sch_fau_head_epoch;
  wire sch_fau_req_prior;
  wire sch_fau_tag_prior;

  assign sch_fau_head_epoch = sch_fau_req_epoch[sch_fau_req_rptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_req_epoch <= {REQ_DEPTH{1'b0}};
      sch_fau_tag_epoch <= {FAR_TAGS{1'b0}};
    end else begin
      if (sch_fau_req_push) begin
        sch_fau_req_epoch[sch_fau_req_wptr] <= sch_fau_maint_epoch;
      end
      if (sch_fau_accept) begin
        sch_fau_tag_epoch[sch_fau_head_tag] <= sch_fau_head_epoch;
      end
    end
  end

  // Refused requests of the old epoch count too, which costs the claim only
  // their short answer
  assign sch_fau_req_prior = (sch_fau_req_count != {REQ_COUNT_W{1'b0}}) &&
      (sch_fau_head_epoch != sch_fau_maint_epoch);
  assign sch_fau_tag_prior = |(sch_fau_tag_busy & (sch_fau_tag_epoch ^
      {FAR_TAGS{sch_fau_maint_epoch}}));
  assign sch_fau_far_prior_open = sch_fau_req_prior || sch_fau_tag_prior;

endmodule
