// Far-atomic unit datapath
module sch_fau_dp (
    clk,
    rst_n,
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
    sch_reg_fau_ecc_inject,
    sch_fau_reg_ecc_corr,
    sch_fau_reg_ecc_uncorr,
    sch_fau_dp_err_valid,
    sch_fau_dp_err_code,
    sch_fau_dp_err_info
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer WORDS = SCH_DATA_W / 64;
  localparam integer CODE_W = WORDS * 72;
  localparam integer RSP_DEPTH = 7;
  localparam integer POST_DEPTH = 7;
  localparam integer QUEUE_COUNT_W = 3;
  localparam integer ACKS = 64;
  localparam integer ACK_ID_W = 6;
  localparam integer MOVE_ID_W = 3;
  localparam integer AK_W = 3;
  localparam [1:0] IK_RESTORE = 2'd2;
  localparam [2:0] AK_NORMAL = 3'd0;
  localparam [2:0] AK_COPY = 3'd2;
  localparam [2:0] AK_CLEAR = 3'd3;
  localparam [2:0] AK_RESTORE = 3'd4;
  localparam [2:0] AK_REVERT = 3'd5;
  localparam integer RSP_W = 2 + SCH_FAU_RID_W + SCH_FST_W + 2 + SCH_DATA_W;
  localparam integer POST_W = SCH_LINE_W + ACK_ID_W + SCH_DATA_W;
  localparam integer ACK_W = AK_W + 2 + SCH_FAU_RID_W + SCH_FAU_WAY_ID_W + MOVE_ID_W +
      SCH_SLOTDATA_W + SCH_LINE_W;

  input wire clk;
  input wire rst_n;

  // Requests from the scheduler
  input wire sch_fau_exec_valid;
  output wire sch_fau_dp_exec_ready;
  input wire [SCH_FAU_RQID_W-1:0] sch_fau_exec_rqid;
  input wire [1:0] sch_fau_exec_src;
  input wire [SCH_FAU_RID_W-1:0] sch_fau_exec_rid;
  input wire [SCH_UOP_W-1:0] sch_fau_exec_op;
  input wire [SCH_LINE_W-1:0] sch_fau_exec_line0;
  input wire [SCH_LINE_W-1:0] sch_fau_exec_line1;
  input wire [SCH_FAU_WAY_ID_W-1:0] sch_fau_exec_way0;
  input wire [SCH_FAU_WAY_ID_W-1:0] sch_fau_exec_way1;
  input wire sch_fau_exec_pair;
  input wire [SCH_SLOT_IDX_W-1:0] sch_fau_exec_off0;
  input wire [SCH_SLOT_IDX_W-1:0] sch_fau_exec_off1;
  input wire sch_fau_exec_wide;
  input wire [SCH_SLOTDATA_W-1:0] sch_fau_exec_opa;
  input wire [SCH_SLOTDATA_W-1:0] sch_fau_exec_opb;
  input wire [SCH_DATA_W-1:0] sch_fau_exec_wdata;
  input wire [SCH_STRB_W-1:0] sch_fau_exec_wstrb;
  input wire [SCH_MEM_ERR_W-1:0] sch_fau_exec_err;
  input wire [2*SCH_MEM_ERR_W-1:0] sch_fau_exec_line_err;

  // Fills
  input wire sch_fau_fill_valid;
  output wire sch_fau_dp_fill_ready;
  input wire [SCH_FAU_WAY_ID_W-1:0] sch_fau_fill_way;
  input wire [SCH_DATA_W-1:0] sch_fau_fill_data;
  output reg sch_fau_dp_fill_done_valid;
  output reg [SCH_FAU_WAY_ID_W-1:0] sch_fau_dp_fill_done_way;

  // Line write tracking and move release
  output reg sch_fau_dp_wrpost_valid;
  output reg [SCH_FAU_WAY_ID_W-1:0] sch_fau_dp_wrpost_way;
  output reg sch_fau_dp_wrack_valid;
  output reg [SCH_FAU_WAY_ID_W-1:0] sch_fau_dp_wrack_way;
  output reg sch_fau_dp_wrack_err;
  output reg sch_fau_dp_release_valid;
  output reg [SCH_FAU_RQID_W-1:0] sch_fau_dp_release_rqid;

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

  // ECC control, counts and error log
  input wire [1:0] sch_reg_fau_ecc_inject;
  output reg sch_fau_reg_ecc_corr;
  output reg sch_fau_reg_ecc_uncorr;
  output reg sch_fau_dp_err_valid;
  output reg [SCH_ERR_CODE_W-1:0] sch_fau_dp_err_code;
  output reg [SCH_ERR_INFO_W-1:0] sch_fau_dp_err_info;


  // Stage 0: issue register
  reg p0_valid;
  reg p0_beat;
  reg p0_two;
  reg p0_inject;
  reg [1:0] p0_inject_kind;
  reg [MOVE_ID_W-1:0] p0_move;
  reg [SCH_FAU_RQID_W-1:0] p0_rqid;
  reg [1:0] p0_src;
  reg [SCH_FAU_RID_W-1:0] p0_rid;
  reg [SCH_UOP_W-1:0] p0_op;
  reg [SCH_LINE_W-1:0] p0_line0;
  reg [SCH_LINE_W-1:0] p0_line1;
  reg [SCH_FAU_WAY_ID_W-1:0] p0_way0;
  reg [SCH_FAU_WAY_ID_W-1:0] p0_way1;
  reg p0_pair;
  reg [2:0] p0_pos0;
  reg [2:0] p0_pos1;
  reg p0_wide;
  reg [SCH_SLOTDATA_W-1:0] p0_opa;
  reg [SCH_SLOTDATA_W-1:0] p0_opb;
  reg [SCH_DATA_W-1:0] p0_wdata;
  reg [SCH_STRB_W-1:0] p0_wstrb;
  reg [SCH_MEM_ERR_W-1:0] p0_err0;
  reg [SCH_MEM_ERR_W-1:0] p0_err1;
  reg p0_noread0;
  reg p0_noread1;

  // Stage 1: bank read data
  reg s1_valid;
  reg s1_beat;
  reg s1_last;
  reg s1_inject;
  reg [1:0] s1_inject_kind;
  reg [MOVE_ID_W-1:0] s1_move;
  reg [SCH_FAU_RQID_W-1:0] s1_rqid;
  reg [1:0] s1_src;
  reg [SCH_FAU_RID_W-1:0] s1_rid;
  reg [SCH_UOP_W-1:0] s1_op;
  reg [SCH_LINE_W-1:0] s1_line;
  reg [SCH_FAU_WAY_ID_W-1:0] s1_way;
  reg [SCH_LINE_W-1:0] s1_line0;
  reg [SCH_LINE_W-1:0] s1_line1;
  reg [SCH_FAU_WAY_ID_W-1:0] s1_way0;
  reg [SCH_FAU_WAY_ID_W-1:0] s1_way1;
  reg s1_pair;
  reg [2:0] s1_pos0;
  reg [2:0] s1_pos1;
  reg s1_wide;
  reg [SCH_SLOTDATA_W-1:0] s1_opa;
  reg [SCH_SLOTDATA_W-1:0] s1_opb;
  reg [SCH_DATA_W-1:0] s1_wdata;
  reg [SCH_STRB_W-1:0] s1_wstrb;
  reg [SCH_MEM_ERR_W-1:0] s1_err;
  reg s1_noread;
  reg s1_poison;

  // Stage 2: corrected line
  reg s2_valid;
  reg s2_beat;
  reg s2_last;
  reg s2_inject;
  reg [1:0] s2_inject_kind;
  reg [MOVE_ID_W-1:0] s2_move;
  reg [SCH_FAU_RQID_W-1:0] s2_rqid;
  reg [1:0] s2_src;
  reg [SCH_FAU_RID_W-1:0] s2_rid;
  reg [SCH_UOP_W-1:0] s2_op;
  reg [SCH_LINE_W-1:0] s2_line;
  reg [SCH_FAU_WAY_ID_W-1:0] s2_way;
  reg [SCH_LINE_W-1:0] s2_line0;
  reg [SCH_LINE_W-1:0] s2_line1;
  reg [SCH_FAU_WAY_ID_W-1:0] s2_way0;
  reg [SCH_FAU_WAY_ID_W-1:0] s2_way1;
  reg s2_pair;
  reg [2:0] s2_pos0;
  reg [2:0] s2_pos1;
  reg s2_wide;
  reg [SCH_SLOTDATA_W-1:0] s2_opa;
  reg [SCH_SLOTDATA_W-1:0] s2_opb;
  reg [SCH_DATA_W-1:0] s2_wdata;
  reg [SCH_STRB_W-1:0] s2_wstrb;
  reg [SCH_MEM_ERR_W-1:0] s2_err;
  reg s2_noread;
  reg s2_poison;
  reg [SCH_DATA_W-1:0] s2_data;
  reg [SCH_SLOTDATA_W-1:0] s2_window0;
  reg [SCH_SLOTDATA_W-1:0] s2_window1;
  reg s2_corrected;
  reg s2_uncorrectable;
  reg saved_src_ok;
  reg saved_src_poisoned;

  // Stage 3: write, post and respond
  reg s3_valid;
  reg s3_last;
  reg [MOVE_ID_W-1:0] s3_move;
  reg [SCH_FAU_RQID_W-1:0] s3_rqid;
  reg [1:0] s3_src;
  reg [SCH_FAU_RID_W-1:0] s3_rid;
  reg [SCH_LINE_W-1:0] s3_line;
  reg [SCH_FAU_WAY_ID_W-1:0] s3_way;
  reg [SCH_LINE_W-1:0] s3_line0;
  reg [SCH_LINE_W-1:0] s3_line1;
  reg [SCH_FAU_WAY_ID_W-1:0] s3_way0;
  reg [SCH_FAU_WAY_ID_W-1:0] s3_way1;
  reg s3_pair;
  reg [2:0] s3_pos0;
  reg [2:0] s3_pos1;
  reg s3_wide;
  reg [SCH_SLOTDATA_W-1:0] s3_opa;
  reg [SCH_SLOTDATA_W-1:0] s3_dest;
  reg [SCH_DATA_W-1:0] s3_new_line;
  reg s3_buf_write;
  reg s3_post;
  reg [AK_W-1:0] s3_ack_kind;
  reg [SCH_SLOTDATA_W-1:0] s3_ack_data;
  reg s3_rsp;
  reg [SCH_FST_W-1:0] s3_rsp_status;
  reg s3_rsp_applied;
  reg [SCH_DATA_W-1:0] s3_rsp_data;
  reg s3_release;
  reg s3_move_alloc;
  reg s3_move_free;
  reg s3_clear_poison;
  reg s3_log_uncorr;

  // Acknowledgment stage
  reg a1_valid;
  reg [ACK_ID_W-1:0] a1_tag;
  reg a1_err;
  reg [ACKS-1:0] ack_busy;
  reg [ACK_ID_W:0] ack_used;
  reg [ACK_ID_W-1:0] ack_next;
  reg [ACKS-1:0] ack_busy_next;
  reg [ACK_ID_W-1:0] ack_first_free;
  reg out_prefer_ack;
  reg [SCH_FAU_LINES-1:0] poison;

  integer i;

  // Current pass of the issue register
  wire [SCH_FAU_WAY_ID_W-1:0] cur_way = p0_beat ? p0_way1 : p0_way0;
  wire [SCH_LINE_W-1:0] cur_line = p0_beat ? p0_line1 : p0_line0;
  wire cur_last = !p0_two || p0_beat;
  wire [SCH_MEM_ERR_W-1:0] cur_err = p0_beat ? p0_err1 : p0_err0;
  wire cur_noread = p0_beat ? p0_noread1 : p0_noread0;

  // Hold a read until every older pass on its way has written back, and
  // while stage 3 writes its bank. Stalls then keep the read-after-write
  // order even when the scheduler's gap is eaten by bank conflicts.
  wire way_hazard = (s1_valid && (s1_way == cur_way)) || (s2_valid && (s2_way == cur_way)) ||
      (s3_valid && (s3_way == cur_way));
  wire bank_conflict = s3_valid && s3_buf_write && (s3_way[5:3] == cur_way[5:3]);
  wire p0_fire = p0_valid && (cur_noread || (!way_hazard && !bank_conflict));
  wire p0_done = p0_fire && cur_last;
  wire p0_free = !p0_valid || p0_done;

  // Credits for the response queue, post queue, acknowledgment table and
  // move contexts, counted over every pass that could still use them
  wire [QUEUE_COUNT_W-1:0] rsp_count;
  wire [QUEUE_COUNT_W-1:0] post_count;
  wire [MOVE_ID_W:0] move_free_count;
  wire [2:0] p0_passes = !p0_valid ? 3'd0 : (p0_two && !p0_beat) ? 3'd2 : 3'd1;
  wire [3:0] inflight = {1'b0, p0_passes} + {3'd0, s1_valid} + {3'd0, s2_valid} + {3'd0, s3_valid};
  wire [2:0] moves_inflight = {2'd0, p0_valid && !p0_inject && (p0_op == SCH_UOP_MOVE)} +
      {2'd0, s1_valid && !s1_inject && (s1_op == SCH_UOP_MOVE)} +
      {2'd0, s2_valid && !s2_inject && (s2_op == SCH_UOP_MOVE)} + {2'd0, s3_valid && s3_move_alloc};
  wire [6:0] rsp_need = {4'd0, rsp_count} + {3'd0, inflight} + 7'd2;
  wire [6:0] post_need = {4'd0, post_count} + {3'd0, inflight} + 7'd2;
  wire [6:0] ack_need = ack_used + {3'd0, inflight} + 7'd2;
  wire credit_ok = (rsp_need <= RSP_DEPTH[6:0]) && (post_need <= POST_DEPTH[6:0]) &&
      (ack_need <= ACKS[6:0]);
  wire move_ok = (move_free_count > {1'b0, moves_inflight});

  wire inject_valid;
  wire [MOVE_ID_W-1:0] inject_index;
  wire [1:0] inject_kind;
  wire [1:0] inject_src;
  wire [SCH_FAU_RID_W-1:0] inject_rid;
  wire [SCH_FAU_RQID_W-1:0] inject_rqid;
  wire [SCH_LINE_W-1:0] inject_line0;
  wire [SCH_LINE_W-1:0] inject_line1;
  wire [SCH_FAU_WAY_ID_W-1:0] inject_way0;
  wire [SCH_FAU_WAY_ID_W-1:0] inject_way1;
  wire [2:0] inject_pos0;
  wire [2:0] inject_pos1;
  wire inject_wide;
  wire inject_two;
  wire [SCH_SLOTDATA_W-1:0] inject_victim;
  wire [SCH_SLOTDATA_W-1:0] inject_dest;

  // Keep every ready low until the first edge after reset
  reg running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  wire load_inject = p0_free && credit_ok && inject_valid;

  // A restore is a single pass on the destination line
  wire restore = (inject_kind == IK_RESTORE);
  assign sch_fau_dp_exec_ready = running && p0_free && credit_ok && move_ok && !inject_valid;
  wire load_exec = sch_fau_dp_exec_ready && sch_fau_exec_valid;

  // Decode the scheduler request into passes and word positions
  wire exec_slot_op = (sch_fau_exec_op == SCH_UOP_CAS) || (sch_fau_exec_op == SCH_UOP_KCU) ||
      (sch_fau_exec_op == SCH_UOP_KCC) || (sch_fau_exec_op == SCH_UOP_MOVE);
  wire exec_two = (sch_fau_exec_op == SCH_UOP_READ2) || (sch_fau_exec_op == SCH_UOP_RD2) ||
      ((sch_fau_exec_op == SCH_UOP_MOVE) && sch_fau_exec_pair);
  wire exec_wide = (sch_fau_exec_op == SCH_UOP_CAS128) || (exec_slot_op && sch_fau_exec_wide);
  wire [2:0] exec_pos0 = (exec_slot_op && sch_fau_exec_wide) ? {sch_fau_exec_off0[1:0], 1'b0} :
      sch_fau_exec_off0;
  wire [2:0] exec_pos1 = (exec_slot_op && sch_fau_exec_wide) ? {sch_fau_exec_off1[1:0], 1'b0} :
      sch_fau_exec_off1;
  wire exec_noread = (sch_fau_exec_err != SCH_MEM_OK) ||
      ((sch_fau_exec_op == SCH_UOP_WRITE) && (&sch_fau_exec_wstrb));

  // Give each beat of a host READ2 its own line's fill error
  wire exec_split = (sch_fau_exec_op == SCH_UOP_READ2);
  wire [SCH_MEM_ERR_W-1:0] exec_err0 = exec_split ? sch_fau_exec_line_err[0+:SCH_MEM_ERR_W] :
      sch_fau_exec_err;
  wire [SCH_MEM_ERR_W-1:0] exec_err1 = exec_split ?
      sch_fau_exec_line_err[SCH_MEM_ERR_W+:SCH_MEM_ERR_W] : sch_fau_exec_err;

  // Load the issue register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p0_valid <= 1'b0;
      p0_beat  <= 1'b0;
    end else begin
      if (load_inject || load_exec) begin
        p0_valid <= 1'b1;
        p0_beat  <= 1'b0;
      end else if (p0_done) begin
        p0_valid <= 1'b0;
        p0_beat  <= 1'b0;
      end else if (p0_fire) begin
        p0_beat <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load_inject) begin
      p0_two <= inject_two;
      p0_inject <= 1'b1;
      p0_inject_kind <= inject_kind;
      p0_move <= inject_index;
      p0_rqid <= inject_rqid;
      p0_src <= inject_src;
      p0_rid <= inject_rid;
      p0_op <= SCH_UOP_MOVE;
      p0_line0 <= restore ? inject_line1 : inject_line0;
      p0_line1 <= inject_line1;
      p0_way0 <= restore ? inject_way1 : inject_way0;
      p0_way1 <= inject_way1;
      p0_pair <= 1'b1;
      p0_pos0 <= inject_pos0;
      p0_pos1 <= inject_pos1;
      p0_wide <= inject_wide;
      p0_opa <= inject_victim;
      p0_opb <= inject_dest;
      p0_wdata <= {SCH_DATA_W{1'b0}};
      p0_wstrb <= {SCH_STRB_W{1'b0}};
      p0_err0 <= SCH_MEM_OK;
      p0_err1 <= SCH_MEM_OK;
      p0_noread0 <= 1'b0;
      p0_noread1 <= 1'b0;
    end else if (load_exec) begin
      p0_two <= exec_two;
      p0_inject <= 1'b0;
      p0_inject_kind <= 2'd0;
      p0_move <= {MOVE_ID_W{1'b0}};
      p0_rqid <= sch_fau_exec_rqid;
      p0_src <= sch_fau_exec_src;
      p0_rid <= sch_fau_exec_rid;
      p0_op <= sch_fau_exec_op;
      p0_line0 <= sch_fau_exec_line0;
      p0_line1 <= sch_fau_exec_pair ? sch_fau_exec_line1 : sch_fau_exec_line0;
      p0_way0 <= sch_fau_exec_way0;
      p0_way1 <= sch_fau_exec_pair ? sch_fau_exec_way1 : sch_fau_exec_way0;
      p0_pair <= sch_fau_exec_pair;
      p0_pos0 <= exec_pos0;
      p0_pos1 <= exec_pos1;
      p0_wide <= exec_wide;
      p0_opa <= sch_fau_exec_opa;
      p0_opb <= sch_fau_exec_opb;
      p0_wdata <= sch_fau_exec_wdata;
      p0_wstrb <= sch_fau_exec_wstrb;
      p0_err0 <= exec_err0;
      p0_err1 <= exec_err1;
      p0_noread0 <= exec_split ? (exec_err0 != SCH_MEM_OK) : exec_noread;
      p0_noread1 <= exec_split ? (exec_err1 != SCH_MEM_OK) : exec_noread;
    end
  end

  // Buffer banks
  wire [CODE_W-1:0] bank_rd_code;
  wire bank_fill_ready;

  assign sch_fau_dp_fill_ready = running && bank_fill_ready;
  wire [CODE_W-1:0] s3_code;

  sch_fau_dp_bank u_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_en          (p0_fire && !cur_noread),
      .rd_way         (cur_way),
      .rd_code        (bank_rd_code),
      .wr_en          (s3_valid && s3_buf_write),
      .wr_way         (s3_way),
      .wr_code        (s3_code),
      .fill_valid     (sch_fau_fill_valid && running),
      .fill_ready     (bank_fill_ready),
      .fill_way       (sch_fau_fill_way),
      .fill_data      (sch_fau_fill_data),
      .fill_done_valid(sch_fau_dp_fill_done_valid),
      .fill_done_way  (sch_fau_dp_fill_done_way),
      .ecc_inject     (sch_reg_fau_ecc_inject)
  );

  // Stage 1 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= p0_fire;
    end
  end

  always @(posedge clk) begin
    if (p0_fire) begin
      s1_beat <= p0_beat;
      s1_last <= cur_last;
      s1_inject <= p0_inject;
      s1_inject_kind <= p0_inject_kind;
      s1_move <= p0_move;
      s1_rqid <= p0_rqid;
      s1_src <= p0_src;
      s1_rid <= p0_rid;
      s1_op <= p0_op;
      s1_line <= cur_line;
      s1_way <= cur_way;
      s1_line0 <= p0_line0;
      s1_line1 <= p0_line1;
      s1_way0 <= p0_way0;
      s1_way1 <= p0_way1;
      s1_pair <= p0_pair;
      s1_pos0 <= p0_pos0;
      s1_pos1 <= p0_pos1;
      s1_wide <= p0_wide;
      s1_opa <= p0_opa;
      s1_opb <= p0_opb;
      s1_wdata <= p0_wdata;
      s1_wstrb <= p0_wstrb;
      s1_err <= cur_err;
      s1_noread <= cur_noread;
      s1_poison <= poison[cur_way];
    end
  end

  // Check and correct every word
  wire [SCH_DATA_W-1:0] s1_data;
  wire [WORDS-1:0] s1_word_corrected;
  wire [WORDS-1:0] s1_word_uncorrectable;

  genvar g;
  generate
    for (g = 0; g < WORDS; g = g + 1) begin : g_dec
      sch_fau_secded_dec u_dec (
          .code         (bank_rd_code[72*g+:72]),
          .data         (s1_data[64*g+:64]),
          .corrected    (s1_word_corrected[g]),
          .uncorrectable(s1_word_uncorrectable[g])
      );
    end
  endgenerate

  // Extract the two slot windows
  reg [SCH_SLOTDATA_W-1:0] s1_window0;
  reg [SCH_SLOTDATA_W-1:0] s1_window1;

  always @* begin
    s1_window0 = s1_wide ? {s1_data[64*{s1_pos0[2:1], 1'b1}+:64], s1_data[64*{s1_pos0[2:1], 1'b0}+:64]} :
        {64'd0, s1_data[64*s1_pos0+:64]};
    s1_window1 = s1_wide ? {s1_data[64*{s1_pos1[2:1], 1'b1}+:64], s1_data[64*{s1_pos1[2:1], 1'b0}+:64]} :
        {64'd0, s1_data[64*s1_pos1+:64]};
  end

  // Stage 2 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always @(posedge clk) begin
    if (s1_valid) begin
      s2_beat <= s1_beat;
      s2_last <= s1_last;
      s2_inject <= s1_inject;
      s2_inject_kind <= s1_inject_kind;
      s2_move <= s1_move;
      s2_rqid <= s1_rqid;
      s2_src <= s1_src;
      s2_rid <= s1_rid;
      s2_op <= s1_op;
      s2_line <= s1_line;
      s2_way <= s1_way;
      s2_line0 <= s1_line0;
      s2_line1 <= s1_line1;
      s2_way0 <= s1_way0;
      s2_way1 <= s1_way1;
      s2_pair <= s1_pair;
      s2_pos0 <= s1_pos0;
      s2_pos1 <= s1_pos1;
      s2_wide <= s1_wide;
      s2_opa <= s1_opa;
      s2_opb <= s1_opb;
      s2_wdata <= s1_wdata;
      s2_wstrb <= s1_wstrb;
      s2_err <= s1_err;
      s2_noread <= s1_noread;
      s2_poison <= s1_poison;
      s2_data <= s1_noread ? {SCH_DATA_W{1'b0}} : s1_data;
      s2_window0 <= s1_noread ? {SCH_SLOTDATA_W{1'b0}} : s1_window0;
      s2_window1 <= s1_noread ? {SCH_SLOTDATA_W{1'b0}} : s1_window1;
      s2_corrected <= !s1_noread && (|s1_word_corrected);
      s2_uncorrectable <= !s1_noread && (|s1_word_uncorrectable);
    end
  end

  // Operate
  wire s2_poisoned = !s2_noread && (s2_poison || s2_uncorrectable);
  wire s2_new_uncorr = s2_valid && s2_uncorrectable && !s2_poison;
  wire [SCH_DATA_W-1:0] op_new_line;
  wire op_buf_write;
  wire op_post;
  wire [AK_W-1:0] op_ack_kind;
  wire [SCH_SLOTDATA_W-1:0] op_ack_data;
  wire op_rsp;
  wire [SCH_FST_W-1:0] op_rsp_status;
  wire op_rsp_applied;
  wire [SCH_DATA_W-1:0] op_rsp_data;
  wire op_release;
  wire op_move_alloc;
  wire op_move_free;
  wire op_clear_poison;
  wire op_capture_src;
  wire op_src_ok;

  sch_fau_dp_op u_op (
      .op                (s2_op),
      .inject            (s2_inject),
      .inject_kind       (s2_inject_kind),
      .beat              (s2_beat),
      .last              (s2_last),
      .pair              (s2_pair),
      .err               (s2_err),
      .pos0              (s2_pos0),
      .pos1              (s2_pos1),
      .wide              (s2_wide),
      .opa               (s2_opa),
      .opb               (s2_opb),
      .wdata             (s2_wdata),
      .wstrb             (s2_wstrb),
      .line              (s2_data),
      .window0           (s2_window0),
      .window1           (s2_window1),
      .poisoned          (s2_poisoned),
      .corrected         (s2_corrected),
      .saved_src_ok      (saved_src_ok),
      .saved_src_poisoned(saved_src_poisoned),
      .new_line          (op_new_line),
      .buf_write         (op_buf_write),
      .post              (op_post),
      .ack_kind          (op_ack_kind),
      .ack_data          (op_ack_data),
      .rsp               (op_rsp),
      .rsp_status        (op_rsp_status),
      .rsp_applied       (op_rsp_applied),
      .rsp_data          (op_rsp_data),
      .release_move      (op_release),
      .move_alloc        (op_move_alloc),
      .move_free         (op_move_free),
      .clear_poison      (op_clear_poison),
      .capture_src       (op_capture_src),
      .src_ok            (op_src_ok)
  );

  // Stage 3 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_buf_write <= 1'b0;
      s3_post <= 1'b0;
      s3_rsp <= 1'b0;
      s3_release <= 1'b0;
      s3_move_alloc <= 1'b0;
      s3_move_free <= 1'b0;
      s3_clear_poison <= 1'b0;
      s3_log_uncorr <= 1'b0;
      saved_src_ok <= 1'b0;
      saved_src_poisoned <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s3_buf_write <= s2_valid && op_buf_write;
      s3_post <= s2_valid && op_post;
      s3_rsp <= s2_valid && op_rsp;
      s3_release <= s2_valid && op_release;
      s3_move_alloc <= s2_valid && op_move_alloc;
      s3_move_free <= s2_valid && op_move_free;
      s3_clear_poison <= s2_valid && op_clear_poison;
      s3_log_uncorr <= s2_new_uncorr;
      if (s2_valid && op_capture_src) begin
        saved_src_ok <= op_src_ok;
        saved_src_poisoned <= s2_poisoned;
      end
    end
  end

  always @(posedge clk) begin
    if (s2_valid) begin
      s3_last <= s2_last;
      s3_move <= s2_move;
      s3_rqid <= s2_rqid;
      s3_src <= s2_src;
      s3_rid <= s2_rid;
      s3_line <= s2_line;
      s3_way <= s2_way;
      s3_line0 <= s2_line0;
      s3_line1 <= s2_line1;
      s3_way0 <= s2_way0;
      s3_way1 <= s2_way1;
      s3_pair <= s2_pair;
      s3_pos0 <= s2_pos0;
      s3_pos1 <= s2_pos1;
      s3_wide <= s2_wide;
      s3_opa <= s2_opa;
      s3_dest <= s2_window1;
      s3_new_line <= op_new_line;
      s3_ack_kind <= op_ack_kind;
      s3_ack_data <= op_ack_data;
      s3_rsp_status <= op_rsp_status;
      s3_rsp_applied <= op_rsp_applied;
      s3_rsp_data <= op_rsp_data;
    end
  end

  // Encode the line for the bank write
  generate
    for (g = 0; g < WORDS; g = g + 1) begin : g_enc
      sch_fau_secded_enc u_enc (
          .data(s3_new_line[64*g+:64]),
          .code(s3_code[72*g+:72])
      );
    end
  endgenerate

  // Poison bit per way
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison <= {SCH_FAU_LINES{1'b0}};
    end else begin
      if (sch_fau_dp_fill_done_valid) begin
        poison[sch_fau_dp_fill_done_way] <= 1'b0;
      end
      if (s3_valid && s3_clear_poison) begin
        poison[s3_way] <= 1'b0;
      end
      if (s2_new_uncorr) begin
        poison[s2_way] <= 1'b1;
      end
    end
  end

  // Move contexts
  wire [MOVE_ID_W-1:0] move_alloc_index;
  wire [2:0] a1_kind;
  wire [1:0] a1_src;
  wire [SCH_FAU_RID_W-1:0] a1_rid;
  wire [SCH_FAU_WAY_ID_W-1:0] a1_way;
  wire [MOVE_ID_W-1:0] a1_move;
  wire [SCH_SLOTDATA_W-1:0] a1_data;
  wire [SCH_LINE_W-1:0] a1_line;
  wire [1:0] move_src;
  wire [SCH_FAU_RID_W-1:0] move_rid;
  wire [SCH_FAU_RQID_W-1:0] move_rqid;
  wire [SCH_LINE_W-1:0] move_line1;
  wire move_final;
  wire [SCH_FST_W-1:0] move_status;
  wire move_applied;
  wire move_lost;
  wire a1_advance;
  wire a1_is_move = (a1_kind == AK_COPY) || (a1_kind == AK_CLEAR) || (a1_kind == AK_RESTORE) ||
      (a1_kind == AK_REVERT);

  sch_fau_dp_move u_move (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (s3_valid && s3_move_alloc),
      .alloc_src       (s3_src),
      .alloc_rid       (s3_rid),
      .alloc_rqid      (s3_rqid),
      .alloc_line0     (s3_line0),
      .alloc_line1     (s3_line1),
      .alloc_way0      (s3_way0),
      .alloc_way1      (s3_way1),
      .alloc_pos0      (s3_pos0),
      .alloc_pos1      (s3_pos1),
      .alloc_wide      (s3_wide),
      .alloc_pair      (s3_pair),
      .alloc_victim    (s3_opa),
      .alloc_dest      (s3_dest),
      .alloc_index     (move_alloc_index),
      .free_count      (move_free_count),
      .early_free_valid(s3_valid && s3_move_free),
      .early_free_index(s3_move),
      .ack_index       (a1_move),
      .ack_kind        (a1_kind),
      .ack_err         (a1_err),
      .ack_apply       (a1_advance && a1_is_move),
      .ack_src         (move_src),
      .ack_rid         (move_rid),
      .ack_rqid        (move_rqid),
      .ack_line1       (move_line1),
      .ack_final       (move_final),
      .ack_status      (move_status),
      .ack_applied     (move_applied),
      .ack_lost        (move_lost),
      .inject_valid    (inject_valid),
      .inject_take     (load_inject),
      .inject_index    (inject_index),
      .inject_kind     (inject_kind),
      .inject_src      (inject_src),
      .inject_rid      (inject_rid),
      .inject_rqid     (inject_rqid),
      .inject_line0    (inject_line0),
      .inject_line1    (inject_line1),
      .inject_way0     (inject_way0),
      .inject_way1     (inject_way1),
      .inject_pos0     (inject_pos0),
      .inject_pos1     (inject_pos1),
      .inject_wide     (inject_wide),
      .inject_two      (inject_two),
      .inject_victim   (inject_victim),
      .inject_dest     (inject_dest)
  );

  // Post line writes
  wire post_push = s3_valid && s3_post;
  wire post_pop = sch_fau_mem_wr_valid && sch_mem_fau_wr_ready;
  wire [POST_W-1:0] post_head;
  wire post_head_valid;
  wire post_full;

  sch_fifo #(
      .WIDTH  (POST_W),
      .DEPTH  (POST_DEPTH),
      .COUNT_W(QUEUE_COUNT_W)
  ) u_post (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (post_push),
      .push_data ({s3_line, ack_next, s3_new_line}),
      .pop       (post_pop),
      .head_valid(post_head_valid),
      .head_data (post_head),
      .full      (post_full),
      .count     (post_count)
  );

  assign sch_fau_mem_wr_valid = post_head_valid;
  assign sch_fau_mem_wr_addr = post_head[POST_W-1-:SCH_LINE_W];
  assign sch_fau_mem_wr_tag = {
    {(SCH_MEM_TAG_W - ACK_ID_W) {1'b0}}, post_head[SCH_DATA_W+:ACK_ID_W]
  };
  assign sch_fau_mem_wr_data = post_head[SCH_DATA_W-1:0];
  assign sch_fau_mem_wr_strb = {SCH_STRB_W{1'b1}};

  // Acknowledgment table
  wire ack_take = sch_mem_fau_wrrsp_valid && sch_fau_mem_wrrsp_ready;
  wire [ACK_W-1:0] ack_rdata;

  sch_ram_1r1w #(
      .DEPTH(ACKS),
      .WIDTH(ACK_W)
  ) u_ack_table (
      .clk(clk),
      .ren(ack_take),
      .raddr(sch_mem_fau_wrrsp_tag[ACK_ID_W-1:0]),
      .rdata(ack_rdata),
      .wen(post_push),
      .waddr(ack_next),
      .wdata({
        s3_ack_kind,
        s3_src,
        s3_rid,
        s3_way,
        s3_move_alloc ? move_alloc_index : s3_move,
        s3_ack_data,
        s3_line
      })
  );

  assign {a1_kind, a1_src, a1_rid, a1_way, a1_move, a1_data, a1_line} = ack_rdata;
  assign sch_fau_mem_wrrsp_ready = running && (!a1_valid || a1_advance);

  // Tags above the table size are never issued
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCH_MEM_TAG_W-1:0] unused_tag = sch_mem_fau_wrrsp_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Settle what the acknowledgment needs. Stage 3 owns the release and log
  // ports in a cycle where it uses them, and the acknowledgment waits.
  wire a1_need_rsp = (a1_kind == AK_NORMAL) || (a1_is_move && move_final);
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
      a1_tag   <= {ACK_ID_W{1'b0}};
      a1_err   <= 1'b0;
    end else begin
      if (ack_take) begin
        a1_valid <= 1'b1;
        a1_tag   <= sch_mem_fau_wrrsp_tag[ACK_ID_W-1:0];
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
    ack_first_free = {ACK_ID_W{1'b0}};
    for (i = ACKS - 1; i >= 0; i = i - 1) begin
      if (!ack_busy_next[i]) begin
        ack_first_free = i[ACK_ID_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_busy <= {ACKS{1'b0}};
      ack_used <= {(ACK_ID_W + 1) {1'b0}};
      ack_next <= {ACK_ID_W{1'b0}};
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
  wire [RSP_W-1:0] rsp_head;

  sch_fifo #(
      .WIDTH  (RSP_W),
      .DEPTH  (RSP_DEPTH),
      .COUNT_W(QUEUE_COUNT_W)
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

  // Response data has no reset because valid qualifies it
  always @(posedge clk) begin
    if (fifo_pick) begin
      sch_fau_ursp_data <= rsp_head[SCH_DATA_W-1:0];
    end else if (ack_pick) begin
      sch_fau_ursp_data <= a1_is_move ? {SCH_DATA_W{1'b0}} :
          {{(SCH_DATA_W - SCH_SLOTDATA_W) {1'b0}}, a1_data};
    end
  end

  // Report posts, acknowledgments, releases, ECC events and log records
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_dp_wrpost_valid <= 1'b0;
      sch_fau_dp_wrpost_way <= {SCH_FAU_WAY_ID_W{1'b0}};
      sch_fau_dp_wrack_valid <= 1'b0;
      sch_fau_dp_wrack_way <= {SCH_FAU_WAY_ID_W{1'b0}};
      sch_fau_dp_wrack_err <= 1'b0;
      sch_fau_dp_release_valid <= 1'b0;
      sch_fau_dp_release_rqid <= {SCH_FAU_RQID_W{1'b0}};
      sch_fau_reg_ecc_corr <= 1'b0;
      sch_fau_reg_ecc_uncorr <= 1'b0;
      sch_fau_dp_err_valid <= 1'b0;
      sch_fau_dp_err_code <= {SCH_ERR_CODE_W{1'b0}};
      sch_fau_dp_err_info <= {SCH_ERR_INFO_W{1'b0}};
    end else begin
      sch_fau_dp_wrpost_valid <= s2_valid && op_post;
      if (s2_valid && op_post) begin
        sch_fau_dp_wrpost_way <= s2_way;
      end
      sch_fau_dp_wrack_valid <= a1_advance;
      if (a1_advance) begin
        sch_fau_dp_wrack_way <= a1_way;
        sch_fau_dp_wrack_err <= a1_err;
      end
      sch_fau_dp_release_valid <= (s3_valid && s3_release) || (a1_advance && a1_need_release);
      if (s3_valid && s3_release) begin
        sch_fau_dp_release_rqid <= s3_rqid;
      end else if (a1_advance && a1_need_release) begin
        sch_fau_dp_release_rqid <= move_rqid;
      end
      sch_fau_reg_ecc_corr   <= s2_valid && s2_corrected;
      sch_fau_reg_ecc_uncorr <= s2_new_uncorr;
      sch_fau_dp_err_valid   <= (s3_valid && s3_log_uncorr) || (a1_advance && a1_need_log);
      if (s3_valid && s3_log_uncorr) begin
        sch_fau_dp_err_code <= SCH_ERR_ECC_UNCORR;
        sch_fau_dp_err_info <= {s3_line, 6'd0};
      end else if (a1_advance && a1_need_log) begin
        sch_fau_dp_err_code <= (a1_is_move && move_lost) ? SCH_ERR_MOVE_CLEAR_LOST : SCH_ERR_WRITE_SLVERR;
        sch_fau_dp_err_info <= {(a1_is_move && move_lost) ? move_line1 : a1_line, 6'd0};
      end
    end
  end

endmodule
