// Far-atomic datapath write-back and acknowledgments
module sch_fau_dp_commit #(
    parameter integer LINES      = 256,
    parameter integer RIDS       = 160,
    parameter integer MOVE_SLOTS = 8
) (
    clk,
    rst_n,
    sch_fau_dp_valid_s2,
    sch_fau_dp_last_s2,
    sch_fau_dp_move_s2,
    sch_fau_dp_rqid_s2,
    sch_fau_dp_src_s2,
    sch_fau_dp_rid_s2,
    sch_fau_dp_line_s2,
    sch_fau_dp_way_s2,
    sch_fau_dp_line0_s2,
    sch_fau_dp_line1_s2,
    sch_fau_dp_way0_s2,
    sch_fau_dp_way1_s2,
    sch_fau_dp_pair_s2,
    sch_fau_dp_pos0_s2,
    sch_fau_dp_pos1_s2,
    sch_fau_dp_wide_s2,
    sch_fau_dp_opa_s2,
    sch_fau_dp_dest_s2,
    sch_fau_dp_new_line_s2,
    sch_fau_dp_buf_write_s2,
    sch_fau_dp_post_s2,
    sch_fau_dp_ack_kind_s2,
    sch_fau_dp_ack_data_s2,
    sch_fau_dp_rsp_s2,
    sch_fau_dp_rsp_status_s2,
    sch_fau_dp_rsp_applied_s2,
    sch_fau_dp_rsp_data_s2,
    sch_fau_dp_release_s2,
    sch_fau_dp_move_alloc_s2,
    sch_fau_dp_poison_post_s2,
    sch_fau_dp_clear_poison_s2,
    sch_fau_dp_log_uncorr_s2,
    sch_fau_commit_valid_s3,
    sch_fau_commit_way_s3,
    sch_fau_commit_write_s3,
    sch_fau_commit_code_s3,
    sch_fau_commit_clear_s3,
    sch_fau_commit_move_s3,
    sch_fau_commit_rsp_count,
    sch_fau_commit_post_count,
    sch_fau_commit_ack_used,
    sch_fau_commit_move_free,
    sch_fau_commit_inject_valid,
    sch_fau_dp_inject_take,
    sch_fau_commit_inject_index,
    sch_fau_commit_inject_kind,
    sch_fau_commit_inject_src,
    sch_fau_commit_inject_rid,
    sch_fau_commit_inject_rqid,
    sch_fau_commit_inject_line0,
    sch_fau_commit_inject_line1,
    sch_fau_commit_inject_way0,
    sch_fau_commit_inject_way1,
    sch_fau_commit_inject_pos0,
    sch_fau_commit_inject_pos1,
    sch_fau_commit_inject_wide,
    sch_fau_commit_inject_two,
    sch_fau_commit_inject_victim,
    sch_fau_commit_inject_dest,
    sch_fau_dp_wrack_valid,
    sch_fau_dp_wrack_way,
    sch_fau_dp_wrack_err,
    sch_fau_dp_release_valid,
    sch_fau_dp_release_rqid,
    sch_fau_ursp_valid,
    sch_fau_ursp_src,
    sch_fau_ursp_rid,
    sch_fau_ursp_status,
    sch_fau_ursp_applied,
    sch_fau_ursp_last,
    sch_fau_ursp_data,
    sch_fau_host_ursp_ready,
    sch_fau_far_ursp_ready,
    sch_fau_eng_ursp_ready,
    sch_fau_mem_wr_valid,
    sch_mem_fau_wr_ready,
    sch_fau_mem_wr_addr,
    sch_fau_mem_wr_data,
    sch_fau_mem_wr_strb,
    sch_fau_mem_wr_tag,
    sch_mem_fau_wrrsp_valid,
    sch_fau_mem_wrrsp_ready,
    sch_mem_fau_wrrsp_tag,
    sch_mem_fau_wrrsp_err,
    sch_fau_dp_err_valid,
    sch_fau_dp_err_code,
    sch_fau_dp_err_info
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"
  `include "sch_fau_dp_defs.vh"

  localparam integer WAY_W = $clog2(LINES);
  localparam integer RQID_W = $clog2(RIDS);
  localparam integer MOVE_ID_W = $clog2(MOVE_SLOTS);
  localparam integer RSP_W = 2 + SCH_FAU_RID_W + SCH_FST_W + 2 + SCH_DATA_W;
  localparam integer POST_W = SCH_LINE_W + SCH_FAU_DP_ACK_ID_W + SCH_FAU_DP_WORDS + SCH_DATA_W;
  localparam integer ACK_W = 1 + SCH_FAU_DP_AK_W + 2 + SCH_FAU_RID_W + WAY_W + MOVE_ID_W +
      SCH_SLOTDATA_W + SCH_LINE_W;

  input wire clk;
  input wire rst_n;

  // Operated pass from stage 2
  input wire sch_fau_dp_valid_s2;
  input wire sch_fau_dp_last_s2;
  input wire [MOVE_ID_W-1:0] sch_fau_dp_move_s2;
  input wire [RQID_W-1:0] sch_fau_dp_rqid_s2;
  input wire [1:0] sch_fau_dp_src_s2;
  input wire [SCH_FAU_RID_W-1:0] sch_fau_dp_rid_s2;
  input wire [SCH_LINE_W-1:0] sch_fau_dp_line_s2;
  input wire [WAY_W-1:0] sch_fau_dp_way_s2;
  input wire [SCH_LINE_W-1:0] sch_fau_dp_line0_s2;
  input wire [SCH_LINE_W-1:0] sch_fau_dp_line1_s2;
  input wire [WAY_W-1:0] sch_fau_dp_way0_s2;
  input wire [WAY_W-1:0] sch_fau_dp_way1_s2;
  input wire sch_fau_dp_pair_s2;
  input wire [2:0] sch_fau_dp_pos0_s2;
  input wire [2:0] sch_fau_dp_pos1_s2;
  input wire sch_fau_dp_wide_s2;
  input wire [SCH_SLOTDATA_W-1:0] sch_fau_dp_opa_s2;
  input wire [SCH_SLOTDATA_W-1:0] sch_fau_dp_dest_s2;
  input wire [SCH_DATA_W-1:0] sch_fau_dp_new_line_s2;
  input wire sch_fau_dp_buf_write_s2;
  input wire sch_fau_dp_post_s2;
  input wire [SCH_FAU_DP_AK_W-1:0] sch_fau_dp_ack_kind_s2;
  input wire [SCH_SLOTDATA_W-1:0] sch_fau_dp_ack_data_s2;
  input wire sch_fau_dp_rsp_s2;
  input wire [SCH_FST_W-1:0] sch_fau_dp_rsp_status_s2;
  input wire sch_fau_dp_rsp_applied_s2;
  input wire [SCH_DATA_W-1:0] sch_fau_dp_rsp_data_s2;
  input wire sch_fau_dp_release_s2;
  input wire sch_fau_dp_move_alloc_s2;
  input wire sch_fau_dp_poison_post_s2;
  input wire sch_fau_dp_clear_poison_s2;
  input wire sch_fau_dp_log_uncorr_s2;

  // Stage 3 state seen by the read side
  output wire sch_fau_commit_valid_s3;
  output wire [WAY_W-1:0] sch_fau_commit_way_s3;
  output wire sch_fau_commit_write_s3;
  output wire [SCH_FAU_DP_CODE_W-1:0] sch_fau_commit_code_s3;
  output wire sch_fau_commit_clear_s3;
  output wire sch_fau_commit_move_s3;

  // Queue and context credits
  output wire [SCH_FAU_DP_QUEUE_COUNT_W-1:0] sch_fau_commit_rsp_count;
  output wire [SCH_FAU_DP_QUEUE_COUNT_W-1:0] sch_fau_commit_post_count;
  output wire [SCH_FAU_DP_ACK_ID_W:0] sch_fau_commit_ack_used;
  output wire [MOVE_ID_W:0] sch_fau_commit_move_free;

  // Move passes for the issue register
  output wire sch_fau_commit_inject_valid;
  input wire sch_fau_dp_inject_take;
  output wire [MOVE_ID_W-1:0] sch_fau_commit_inject_index;
  output wire [1:0] sch_fau_commit_inject_kind;
  output wire [1:0] sch_fau_commit_inject_src;
  output wire [SCH_FAU_RID_W-1:0] sch_fau_commit_inject_rid;
  output wire [RQID_W-1:0] sch_fau_commit_inject_rqid;
  output wire [SCH_LINE_W-1:0] sch_fau_commit_inject_line0;
  output wire [SCH_LINE_W-1:0] sch_fau_commit_inject_line1;
  output wire [WAY_W-1:0] sch_fau_commit_inject_way0;
  output wire [WAY_W-1:0] sch_fau_commit_inject_way1;
  output wire [2:0] sch_fau_commit_inject_pos0;
  output wire [2:0] sch_fau_commit_inject_pos1;
  output wire sch_fau_commit_inject_wide;
  output wire sch_fau_commit_inject_two;
  output wire [SCH_SLOTDATA_W-1:0] sch_fau_commit_inject_victim;
  output wire [SCH_SLOTDATA_W-1:0] sch_fau_commit_inject_dest;

  // Acknowledgments and move release
  output reg sch_fau_dp_wrack_valid;
  output reg [WAY_W-1:0] sch_fau_dp_wrack_way;
  output reg sch_fau_dp_wrack_err;
  output reg sch_fau_dp_release_valid;
  output reg [RQID_W-1:0] sch_fau_dp_release_rqid;

  // Unified responses
  output reg sch_fau_ursp_valid;
  output reg [1:0] sch_fau_ursp_src;
  output reg [SCH_FAU_RID_W-1:0] sch_fau_ursp_rid;
  output reg [SCH_FST_W-1:0] sch_fau_ursp_status;
  output reg sch_fau_ursp_applied;
  output reg sch_fau_ursp_last;
  output reg [SCH_DATA_W-1:0] sch_fau_ursp_data;
  input wire sch_fau_host_ursp_ready;
  input wire sch_fau_far_ursp_ready;
  input wire sch_fau_eng_ursp_ready;

  // Memory write client
  output wire sch_fau_mem_wr_valid;
  input wire sch_mem_fau_wr_ready;
  output wire [SCH_LINE_W-1:0] sch_fau_mem_wr_addr;
  output wire [SCH_DATA_W-1:0] sch_fau_mem_wr_data;
  output wire [SCH_STRB_W-1:0] sch_fau_mem_wr_strb;
  output wire [SCH_MEM_TAG_W-1:0] sch_fau_mem_wr_tag;
  input wire sch_mem_fau_wrrsp_valid;
  output wire sch_fau_mem_wrrsp_ready;
  input wire [SCH_MEM_TAG_W-1:0] sch_mem_fau_wrrsp_tag;
  input wire [SCH_MEM_ERR_W-1:0] sch_mem_fau_wrrsp_err;

  // Error log
  output reg sch_fau_dp_err_valid;
  output reg [SCH_ERR_CODE_W-1:0] sch_fau_dp_err_code;
  output reg [SCH_ERR_INFO_W-1:0] sch_fau_dp_err_info;

  // Stage 3: write, post and respond
  reg s3_valid;
  reg s3_last;
  reg [MOVE_ID_W-1:0] s3_move;
  reg [RQID_W-1:0] s3_rqid;
  reg [1:0] s3_src;
  reg [SCH_FAU_RID_W-1:0] s3_rid;
  reg [SCH_LINE_W-1:0] s3_line;
  reg [WAY_W-1:0] s3_way;
  reg [SCH_LINE_W-1:0] s3_line0;
  reg [SCH_LINE_W-1:0] s3_line1;
  reg [WAY_W-1:0] s3_way0;
  reg [WAY_W-1:0] s3_way1;
  reg s3_pair;
  reg [2:0] s3_pos0;
  reg [2:0] s3_pos1;
  reg s3_wide;
  reg [SCH_SLOTDATA_W-1:0] s3_opa;
  reg [SCH_SLOTDATA_W-1:0] s3_dest;
  reg [SCH_DATA_W-1:0] s3_new_line;
  reg s3_buf_write;
  reg s3_post;
  reg [SCH_FAU_DP_AK_W-1:0] s3_ack_kind;
  reg [SCH_SLOTDATA_W-1:0] s3_ack_data;
  reg s3_rsp;
  reg [SCH_FST_W-1:0] s3_rsp_status;
  reg s3_rsp_applied;
  reg [SCH_DATA_W-1:0] s3_rsp_data;
  reg s3_release;
  reg s3_move_alloc;
  reg s3_poison_post;
  reg s3_clear_poison;
  reg s3_log_uncorr;

  // Acknowledgment stage
  reg a1_valid;
  reg [SCH_FAU_DP_ACK_ID_W-1:0] a1_tag;
  reg a1_err;
  reg [SCH_FAU_DP_ACKS-1:0] ack_busy;
  reg [SCH_FAU_DP_ACK_ID_W:0] ack_used;
  reg [SCH_FAU_DP_ACK_ID_W-1:0] ack_next;
  reg [SCH_FAU_DP_ACKS-1:0] ack_busy_next;
  reg [SCH_FAU_DP_ACK_ID_W-1:0] ack_first_free;
  reg out_prefer_ack;

  integer i;

  // Keep every ready low until the first edge after reset
  reg running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Stage 3 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_buf_write <= 1'b0;
      s3_post <= 1'b0;
      s3_rsp <= 1'b0;
      s3_release <= 1'b0;
      s3_move_alloc <= 1'b0;
      s3_poison_post <= 1'b0;
      s3_clear_poison <= 1'b0;
      s3_log_uncorr <= 1'b0;
    end else begin
      s3_valid <= sch_fau_dp_valid_s2;
      s3_buf_write <= sch_fau_dp_valid_s2 && sch_fau_dp_buf_write_s2;
      s3_post <= sch_fau_dp_valid_s2 && sch_fau_dp_post_s2;
      s3_rsp <= sch_fau_dp_valid_s2 && sch_fau_dp_rsp_s2;
      s3_release <= sch_fau_dp_valid_s2 && sch_fau_dp_release_s2;
      s3_move_alloc <= sch_fau_dp_valid_s2 && sch_fau_dp_move_alloc_s2;
      s3_poison_post <= sch_fau_dp_valid_s2 && sch_fau_dp_poison_post_s2;
      s3_clear_poison <= sch_fau_dp_valid_s2 && sch_fau_dp_clear_poison_s2;
      s3_log_uncorr <= sch_fau_dp_log_uncorr_s2;
    end
  end

  always @(posedge clk) begin
    if (sch_fau_dp_valid_s2) begin
      s3_last <= sch_fau_dp_last_s2;
      s3_move <= sch_fau_dp_move_s2;
      s3_rqid <= sch_fau_dp_rqid_s2;
      s3_src <= sch_fau_dp_src_s2;
      s3_rid <= sch_fau_dp_rid_s2;
      s3_line <= sch_fau_dp_line_s2;
      s3_way <= sch_fau_dp_way_s2;
      s3_line0 <= sch_fau_dp_line0_s2;
      s3_line1 <= sch_fau_dp_line1_s2;
      s3_way0 <= sch_fau_dp_way0_s2;
      s3_way1 <= sch_fau_dp_way1_s2;
      s3_pair <= sch_fau_dp_pair_s2;
      s3_pos0 <= sch_fau_dp_pos0_s2;
      s3_pos1 <= sch_fau_dp_pos1_s2;
      s3_wide <= sch_fau_dp_wide_s2;
      s3_opa <= sch_fau_dp_opa_s2;
      s3_dest <= sch_fau_dp_dest_s2;
      s3_new_line <= sch_fau_dp_new_line_s2;
      s3_ack_kind <= sch_fau_dp_ack_kind_s2;
      s3_ack_data <= sch_fau_dp_ack_data_s2;
      s3_rsp_status <= sch_fau_dp_rsp_status_s2;
      s3_rsp_applied <= sch_fau_dp_rsp_applied_s2;
      s3_rsp_data <= sch_fau_dp_rsp_data_s2;
    end
  end

  // Encode the line for the bank write
  genvar g;
  generate
    for (g = 0; g < SCH_FAU_DP_WORDS; g = g + 1) begin : g_enc
      sch_fau_secded_enc u_enc (
          .data(s3_new_line[64*g+:64]),
          .code(sch_fau_commit_code_s3[72*g+:72])
      );
    end
  endgenerate

  // Show stage 3 to the read side
  assign sch_fau_commit_valid_s3 = s3_valid;
  assign sch_fau_commit_way_s3   = s3_way;
  assign sch_fau_commit_write_s3 = s3_valid && s3_buf_write;
  assign sch_fau_commit_clear_s3 = s3_valid && s3_clear_poison;
  assign sch_fau_commit_move_s3  = s3_valid && s3_move_alloc;

  // Move contexts
  wire [MOVE_ID_W-1:0] move_alloc_index;
  wire [SCH_FAU_DP_AK_W-1:0] a1_kind;
  wire [1:0] a1_src;
  wire [SCH_FAU_RID_W-1:0] a1_rid;
  wire [WAY_W-1:0] a1_way;
  wire [MOVE_ID_W-1:0] a1_move;
  wire [SCH_SLOTDATA_W-1:0] a1_data;
  wire [SCH_LINE_W-1:0] a1_line;
  wire a1_blank;
  wire [1:0] move_src;
  wire [SCH_FAU_RID_W-1:0] move_rid;
  wire [RQID_W-1:0] move_rqid;
  wire [SCH_LINE_W-1:0] move_line1;
  wire move_final;
  wire [SCH_FST_W-1:0] move_status;
  wire move_applied;
  wire move_lost;
  wire a1_advance;
  wire a1_is_move = (a1_kind != SCH_FAU_DP_AK_NORMAL) && (a1_kind != SCH_FAU_DP_AK_WRBACK);
  wire s3_is_move = (s3_ack_kind != SCH_FAU_DP_AK_NORMAL) && (s3_ack_kind != SCH_FAU_DP_AK_WRBACK);

  sch_fau_dp_move #(
      .LINES     (LINES),
      .RIDS      (RIDS),
      .MOVE_SLOTS(MOVE_SLOTS)
  ) u_move (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (s3_valid && s3_move_alloc),
      .alloc_src    (s3_src),
      .alloc_rid    (s3_rid),
      .alloc_rqid   (s3_rqid),
      .alloc_line0  (s3_line0),
      .alloc_line1  (s3_line1),
      .alloc_way0   (s3_way0),
      .alloc_way1   (s3_way1),
      .alloc_pos0   (s3_pos0),
      .alloc_pos1   (s3_pos1),
      .alloc_wide   (s3_wide),
      .alloc_pair   (s3_pair),
      .alloc_victim (s3_opa),
      .alloc_dest   (s3_dest),
      .alloc_index  (move_alloc_index),
      .free_count   (sch_fau_commit_move_free),
      .poison_valid (s3_valid && s3_poison_post && s3_is_move),
      .poison_index (s3_move),
      .ack_index    (a1_move),
      .ack_kind     (a1_kind),
      .ack_err      (a1_err),
      .ack_apply    (a1_advance && a1_is_move),
      .ack_src      (move_src),
      .ack_rid      (move_rid),
      .ack_rqid     (move_rqid),
      .ack_line1    (move_line1),
      .ack_final    (move_final),
      .ack_status   (move_status),
      .ack_applied  (move_applied),
      .ack_lost     (move_lost),
      .inject_valid (sch_fau_commit_inject_valid),
      .inject_take  (sch_fau_dp_inject_take),
      .inject_index (sch_fau_commit_inject_index),
      .inject_kind  (sch_fau_commit_inject_kind),
      .inject_src   (sch_fau_commit_inject_src),
      .inject_rid   (sch_fau_commit_inject_rid),
      .inject_rqid  (sch_fau_commit_inject_rqid),
      .inject_line0 (sch_fau_commit_inject_line0),
      .inject_line1 (sch_fau_commit_inject_line1),
      .inject_way0  (sch_fau_commit_inject_way0),
      .inject_way1  (sch_fau_commit_inject_way1),
      .inject_pos0  (sch_fau_commit_inject_pos0),
      .inject_pos1  (sch_fau_commit_inject_pos1),
      .inject_wide  (sch_fau_commit_inject_wide),
      .inject_two   (sch_fau_commit_inject_two),
      .inject_victim(sch_fau_commit_inject_victim),
      .inject_dest  (sch_fau_commit_inject_dest)
  );

  // Choose the words a posted line writes. A poisoned line writes only the
  // slot its move pass sets, and a poisoned write-back writes nothing, so
  // card memory keeps its last good content everywhere else.
  reg [SCH_FAU_DP_WORDS-1:0] s3_words;
  reg [SCH_FAU_DP_WORDS-1:0] slot_words;
  reg [2:0] slot_low;

  always @* begin
    slot_low = ((s3_ack_kind == SCH_FAU_DP_AK_RESTORE) || (s3_ack_kind == SCH_FAU_DP_AK_REVERT)) ?
        s3_pos1 : s3_pos0;
    if (s3_wide) begin
      slot_low[0] = 1'b0;
    end
    for (i = 0; i < SCH_FAU_DP_WORDS; i = i + 1) begin
      slot_words[i] = (i[2:0] == slot_low) || (s3_wide && (i[2:0] == {slot_low[2:1], 1'b1}));
    end
    if (!s3_poison_post) begin
      s3_words = {SCH_FAU_DP_WORDS{1'b1}};
    end else if (s3_is_move) begin
      s3_words = slot_words;
    end else begin
      s3_words = {SCH_FAU_DP_WORDS{1'b0}};
    end
  end

  // Post line writes
  wire [SCH_FAU_DP_QUEUE_COUNT_W-1:0] post_count;
  wire post_push = s3_valid && s3_post;
  wire post_pop = sch_fau_mem_wr_valid && sch_mem_fau_wr_ready;
  wire [POST_W-1:0] post_head;
  wire post_head_valid;
  wire post_full;

  sch_fifo #(
      .WIDTH  (POST_W),
      .DEPTH  (SCH_FAU_DP_POST_DEPTH),
      .COUNT_W(SCH_FAU_DP_QUEUE_COUNT_W)
  ) u_post (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (post_push),
      .push_data ({s3_line, ack_next, s3_words, s3_new_line}),
      .pop       (post_pop),
      .head_valid(post_head_valid),
      .head_data (post_head),
      .full      (post_full),
      .count     (post_count)
  );

  assign sch_fau_mem_wr_valid = post_head_valid;
  assign sch_fau_mem_wr_addr = post_head[POST_W-1-:SCH_LINE_W];
  assign sch_fau_mem_wr_tag = {
    {(SCH_MEM_TAG_W - SCH_FAU_DP_ACK_ID_W) {1'b0}},
    post_head[SCH_DATA_W+SCH_FAU_DP_WORDS+:SCH_FAU_DP_ACK_ID_W]
  };
  assign sch_fau_mem_wr_data = post_head[SCH_DATA_W-1:0];

  // Spread the word mask over the byte strobes
  genvar b;
  generate
    for (b = 0; b < SCH_STRB_W; b = b + 1) begin : g_strb
      assign sch_fau_mem_wr_strb[b] = post_head[SCH_DATA_W+b/8];
    end
  endgenerate

  // Acknowledgment table
  wire ack_take = sch_mem_fau_wrrsp_valid && sch_fau_mem_wrrsp_ready;
  wire [ACK_W-1:0] ack_rdata;

  // A poisoned write-back carries no byte, so its change is lost. Its
  // acknowledgment is reported as failed, which drops the line as lost.
  wire s3_blank = s3_poison_post && (s3_ack_kind == SCH_FAU_DP_AK_WRBACK);

  sch_ram_1r1w #(
      .DEPTH(SCH_FAU_DP_ACKS),
      .WIDTH(ACK_W)
  ) u_ack_table (
      .clk(clk),
      .ren(ack_take),
      .raddr(sch_mem_fau_wrrsp_tag[SCH_FAU_DP_ACK_ID_W-1:0]),
      .rdata(ack_rdata),
      .wen(post_push),
      .waddr(ack_next),
      .wdata({
        s3_blank,
        s3_ack_kind,
        s3_src,
        s3_rid,
        s3_way,
        s3_move_alloc ? move_alloc_index : s3_move,
        s3_ack_data,
        s3_line
      })
  );

  assign {a1_blank, a1_kind, a1_src, a1_rid, a1_way, a1_move, a1_data, a1_line} = ack_rdata;
  assign sch_fau_mem_wrrsp_ready = running && (!a1_valid || a1_advance);

  // Tags above the table size are never issued
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCH_MEM_TAG_W-1:0] unused_tag = sch_mem_fau_wrrsp_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Settle what the acknowledgment needs. Stage 3 owns the release and log
  // ports in a cycle where it uses them, and the acknowledgment waits.
  wire a1_need_rsp = (a1_kind == SCH_FAU_DP_AK_NORMAL) || (a1_is_move && move_final);
  wire a1_need_release = a1_is_move && move_final;
  wire a1_need_log = a1_err;
  wire a1_ports_ok = (!a1_need_release || !(s3_valid && s3_release)) &&
      (!a1_need_log || !(s3_valid && s3_log_uncorr));
  wire out_free;
  wire fifo_pick;
  wire ack_pick;
  wire rsp_fifo_ready;
  wire rsp_full;

  // Credits bound both queues, so their full flags are not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_full_unused = rsp_full ^ post_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ack_rsp_ready = a1_valid && a1_need_rsp && a1_ports_ok;
  assign fifo_pick  = out_free && rsp_fifo_ready && !(ack_rsp_ready && out_prefer_ack);
  assign ack_pick   = out_free && ack_rsp_ready && !fifo_pick;
  assign a1_advance = a1_valid && a1_ports_ok && (!a1_need_rsp || ack_pick);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid <= 1'b0;
      a1_tag   <= {SCH_FAU_DP_ACK_ID_W{1'b0}};
      a1_err   <= 1'b0;
    end else begin
      if (ack_take) begin
        a1_valid <= 1'b1;
        a1_tag   <= sch_mem_fau_wrrsp_tag[SCH_FAU_DP_ACK_ID_W-1:0];
        a1_err   <= (sch_mem_fau_wrrsp_err != SCH_MEM_OK);
      end else if (a1_advance) begin
        a1_valid <= 1'b0;
      end
    end
  end

  // Allocate and free acknowledgment entries
  always @* begin
    ack_busy_next = ack_busy;
    if (a1_advance) begin
      ack_busy_next[a1_tag] = 1'b0;
    end
    if (post_push) begin
      ack_busy_next[ack_next] = 1'b1;
    end
    ack_first_free = {SCH_FAU_DP_ACK_ID_W{1'b0}};
    for (i = SCH_FAU_DP_ACKS - 1; i >= 0; i = i - 1) begin
      if (!ack_busy_next[i]) begin
        ack_first_free = i[SCH_FAU_DP_ACK_ID_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_busy <= {SCH_FAU_DP_ACKS{1'b0}};
      ack_used <= {(SCH_FAU_DP_ACK_ID_W + 1) {1'b0}};
      ack_next <= {SCH_FAU_DP_ACK_ID_W{1'b0}};
    end else begin
      ack_busy <= ack_busy_next;
      ack_next <= ack_first_free;
      if (post_push && !a1_advance) begin
        ack_used <= ack_used + 1'b1;
      end else if (a1_advance && !post_push) begin
        ack_used <= ack_used - 1'b1;
      end
    end
  end

  // Queue immediate responses
  wire [SCH_FAU_DP_QUEUE_COUNT_W-1:0] rsp_count;
  wire [RSP_W-1:0] rsp_head;

  sch_fifo #(
      .WIDTH  (RSP_W),
      .DEPTH  (SCH_FAU_DP_RSP_DEPTH),
      .COUNT_W(SCH_FAU_DP_QUEUE_COUNT_W)
  ) u_rsp (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (s3_valid && s3_rsp),
      .push_data ({s3_src, s3_rid, s3_rsp_status, s3_rsp_applied, s3_last, s3_rsp_data}),
      .pop       (fifo_pick),
      .head_valid(rsp_fifo_ready),
      .head_data (rsp_head),
      .full      (rsp_full),
      .count     (rsp_count)
  );

  // Drive the response port
  reg selected_ready;

  always @* begin
    case (sch_fau_ursp_src)
      SCH_FAU_SRC_HOST: selected_ready = sch_fau_host_ursp_ready;
      SCH_FAU_SRC_FAR: selected_ready = sch_fau_far_ursp_ready;
      default: selected_ready = sch_fau_eng_ursp_ready;
    endcase
  end

  assign out_free = !sch_fau_ursp_valid || selected_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_ursp_valid <= 1'b0;
      sch_fau_ursp_src <= 2'd0;
      sch_fau_ursp_rid <= {SCH_FAU_RID_W{1'b0}};
      sch_fau_ursp_status <= SCH_FST_OK;
      sch_fau_ursp_applied <= 1'b0;
      sch_fau_ursp_last <= 1'b0;
      out_prefer_ack <= 1'b0;
    end else begin
      if (fifo_pick) begin
        sch_fau_ursp_valid <= 1'b1;
        {sch_fau_ursp_src, sch_fau_ursp_rid, sch_fau_ursp_status, sch_fau_ursp_applied,
         sch_fau_ursp_last} <= rsp_head[RSP_W-1:SCH_DATA_W];
        out_prefer_ack <= 1'b1;
      end else if (ack_pick) begin
        sch_fau_ursp_valid <= 1'b1;
        sch_fau_ursp_src <= a1_is_move ? move_src : a1_src;
        sch_fau_ursp_rid <= a1_is_move ? move_rid : a1_rid;
        sch_fau_ursp_status <= a1_is_move ? move_status : a1_err ? SCH_FST_MEM_ERROR : SCH_FST_OK;
        sch_fau_ursp_applied <= a1_is_move ? move_applied : 1'b1;
        sch_fau_ursp_last <= 1'b1;
        out_prefer_ack <= 1'b0;
      end else if (out_free) begin
        sch_fau_ursp_valid <= 1'b0;
      end
    end
  end

  // Place the lost flag in a move step's answer
  reg [SCH_DATA_W-1:0] move_rsp_data;

  always @* begin
    move_rsp_data = {SCH_DATA_W{1'b0}};
    move_rsp_data[SCH_MOVE_RSP_LOST_BIT] = move_lost;
  end

  // Response data has no reset because valid qualifies it
  always @(posedge clk) begin
    if (fifo_pick) begin
      sch_fau_ursp_data <= rsp_head[SCH_DATA_W-1:0];
    end else if (ack_pick) begin
      sch_fau_ursp_data <= a1_is_move ? move_rsp_data :
          {{(SCH_DATA_W - SCH_SLOTDATA_W) {1'b0}}, a1_data};
    end
  end

  // Report acknowledgments, releases and log records
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_dp_wrack_valid <= 1'b0;
      sch_fau_dp_wrack_way <= {WAY_W{1'b0}};
      sch_fau_dp_wrack_err <= 1'b0;
      sch_fau_dp_release_valid <= 1'b0;
      sch_fau_dp_release_rqid <= {RQID_W{1'b0}};
      sch_fau_dp_err_valid <= 1'b0;
      sch_fau_dp_err_code <= {SCH_ERR_CODE_W{1'b0}};
      sch_fau_dp_err_info <= {SCH_ERR_INFO_W{1'b0}};
    end else begin
      sch_fau_dp_wrack_valid <= a1_advance;
      if (a1_advance) begin
        sch_fau_dp_wrack_way <= a1_way;
        sch_fau_dp_wrack_err <= a1_err || a1_blank;
      end
      sch_fau_dp_release_valid <= (s3_valid && s3_release) || (a1_advance && a1_need_release);
      if (s3_valid && s3_release) begin
        sch_fau_dp_release_rqid <= s3_rqid;
      end else if (a1_advance && a1_need_release) begin
        sch_fau_dp_release_rqid <= move_rqid;
      end
      sch_fau_dp_err_valid <= (s3_valid && s3_log_uncorr) || (a1_advance && a1_need_log);
      if (s3_valid && s3_log_uncorr) begin
        sch_fau_dp_err_code <= SCH_ERR_ECC_UNCORR;
        sch_fau_dp_err_info <= {s3_line, 6'd0};
      end else if (a1_advance && a1_need_log) begin
        sch_fau_dp_err_code <= (a1_is_move && move_lost) ? SCH_ERR_MOVE_CLEAR_LOST : SCH_ERR_WRITE_SLVERR;
        sch_fau_dp_err_info <= {(a1_is_move && move_lost) ? move_line1 : a1_line, 6'd0};
      end
    end
  end

  assign sch_fau_commit_rsp_count  = rsp_count;
  assign sch_fau_commit_post_count = post_count;
  assign sch_fau_commit_ack_used   = ack_used;

endmodule
