// Far-atomic unit datapath
module sch_fau_dp #(
    parameter integer LINES      = 256,
    parameter integer SET_WAYS   = 8,
    parameter integer RIDS       = 160,
    parameter integer MOVE_SLOTS = 8
) (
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
    sch_reg_fau_ecc_inject,
    sch_fau_reg_ecc_corr,
    sch_fau_reg_ecc_uncorr
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"
  `include "sch_fau_dp_defs.vh"

  localparam integer WAY_W = $clog2(LINES);
  localparam integer RQID_W = $clog2(RIDS);
  localparam integer MOVE_ID_W = $clog2(MOVE_SLOTS);
  localparam integer BANK_LSB = $clog2(SET_WAYS);
  localparam integer BANK_W = (WAY_W - BANK_LSB < 3) ? WAY_W - BANK_LSB : 3;

  input wire clk;
  input wire rst_n;

  // Requests from the scheduler
  input wire sch_fau_exec_valid;
  output wire sch_fau_dp_exec_ready;
  input wire [RQID_W-1:0] sch_fau_exec_rqid;
  input wire [1:0] sch_fau_exec_src;
  input wire [SCH_FAU_RID_W-1:0] sch_fau_exec_rid;
  input wire [SCH_UOP_W-1:0] sch_fau_exec_op;
  input wire [SCH_LINE_W-1:0] sch_fau_exec_line0;
  input wire [SCH_LINE_W-1:0] sch_fau_exec_line1;
  input wire [WAY_W-1:0] sch_fau_exec_way0;
  input wire [WAY_W-1:0] sch_fau_exec_way1;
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
  input wire [WAY_W-1:0] sch_fau_fill_way;
  input wire [SCH_DATA_W-1:0] sch_fau_fill_data;
  output reg sch_fau_dp_fill_done_valid;
  output reg [WAY_W-1:0] sch_fau_dp_fill_done_way;

  // Line write posts
  output reg sch_fau_dp_wrpost_valid;
  output reg [WAY_W-1:0] sch_fau_dp_wrpost_way;

  // Operated pass to stage 3
  output wire sch_fau_dp_valid_s2;
  output wire sch_fau_dp_last_s2;
  output wire [MOVE_ID_W-1:0] sch_fau_dp_move_s2;
  output wire [RQID_W-1:0] sch_fau_dp_rqid_s2;
  output wire [1:0] sch_fau_dp_src_s2;
  output wire [SCH_FAU_RID_W-1:0] sch_fau_dp_rid_s2;
  output wire [SCH_LINE_W-1:0] sch_fau_dp_line_s2;
  output wire [WAY_W-1:0] sch_fau_dp_way_s2;
  output wire [SCH_LINE_W-1:0] sch_fau_dp_line0_s2;
  output wire [SCH_LINE_W-1:0] sch_fau_dp_line1_s2;
  output wire [WAY_W-1:0] sch_fau_dp_way0_s2;
  output wire [WAY_W-1:0] sch_fau_dp_way1_s2;
  output wire sch_fau_dp_pair_s2;
  output wire [2:0] sch_fau_dp_pos0_s2;
  output wire [2:0] sch_fau_dp_pos1_s2;
  output wire sch_fau_dp_wide_s2;
  output wire [SCH_SLOTDATA_W-1:0] sch_fau_dp_opa_s2;
  output wire [SCH_SLOTDATA_W-1:0] sch_fau_dp_dest_s2;
  output wire [SCH_DATA_W-1:0] sch_fau_dp_new_line_s2;
  output wire sch_fau_dp_buf_write_s2;
  output wire sch_fau_dp_post_s2;
  output wire [SCH_FAU_DP_AK_W-1:0] sch_fau_dp_ack_kind_s2;
  output wire [SCH_SLOTDATA_W-1:0] sch_fau_dp_ack_data_s2;
  output wire sch_fau_dp_rsp_s2;
  output wire [SCH_FST_W-1:0] sch_fau_dp_rsp_status_s2;
  output wire sch_fau_dp_rsp_applied_s2;
  output wire [SCH_DATA_W-1:0] sch_fau_dp_rsp_data_s2;
  output wire sch_fau_dp_release_s2;
  output wire sch_fau_dp_move_alloc_s2;
  output wire sch_fau_dp_poison_post_s2;
  output wire sch_fau_dp_clear_poison_s2;
  output wire sch_fau_dp_log_uncorr_s2;

  // Stage 3 state
  input wire sch_fau_commit_valid_s3;
  input wire [WAY_W-1:0] sch_fau_commit_way_s3;
  input wire sch_fau_commit_write_s3;
  input wire [SCH_FAU_DP_CODE_W-1:0] sch_fau_commit_code_s3;
  input wire sch_fau_commit_clear_s3;
  input wire sch_fau_commit_move_s3;

  // Queue and context credits
  input wire [SCH_FAU_DP_QUEUE_COUNT_W-1:0] sch_fau_commit_rsp_count;
  input wire [SCH_FAU_DP_QUEUE_COUNT_W-1:0] sch_fau_commit_post_count;
  input wire [SCH_FAU_DP_ACK_ID_W:0] sch_fau_commit_ack_used;
  input wire [MOVE_ID_W:0] sch_fau_commit_move_free;

  // Move passes
  input wire sch_fau_commit_inject_valid;
  output wire sch_fau_dp_inject_take;
  input wire [MOVE_ID_W-1:0] sch_fau_commit_inject_index;
  input wire [1:0] sch_fau_commit_inject_kind;
  input wire [1:0] sch_fau_commit_inject_src;
  input wire [SCH_FAU_RID_W-1:0] sch_fau_commit_inject_rid;
  input wire [RQID_W-1:0] sch_fau_commit_inject_rqid;
  input wire [SCH_LINE_W-1:0] sch_fau_commit_inject_line0;
  input wire [SCH_LINE_W-1:0] sch_fau_commit_inject_line1;
  input wire [WAY_W-1:0] sch_fau_commit_inject_way0;
  input wire [WAY_W-1:0] sch_fau_commit_inject_way1;
  input wire [2:0] sch_fau_commit_inject_pos0;
  input wire [2:0] sch_fau_commit_inject_pos1;
  input wire sch_fau_commit_inject_wide;
  input wire sch_fau_commit_inject_two;
  input wire [SCH_SLOTDATA_W-1:0] sch_fau_commit_inject_victim;
  input wire [SCH_SLOTDATA_W-1:0] sch_fau_commit_inject_dest;

  // ECC control and counts
  input wire [1:0] sch_reg_fau_ecc_inject;
  output reg sch_fau_reg_ecc_corr;
  output reg sch_fau_reg_ecc_uncorr;

  // Stage 0: issue register
  reg p0_valid;
  reg p0_beat;
  reg p0_two;
  reg p0_inject;
  reg [1:0] p0_inject_kind;
  reg [MOVE_ID_W-1:0] p0_move;
  reg [RQID_W-1:0] p0_rqid;
  reg [1:0] p0_src;
  reg [SCH_FAU_RID_W-1:0] p0_rid;
  reg [SCH_UOP_W-1:0] p0_op;
  reg [SCH_LINE_W-1:0] p0_line0;
  reg [SCH_LINE_W-1:0] p0_line1;
  reg [WAY_W-1:0] p0_way0;
  reg [WAY_W-1:0] p0_way1;
  reg p0_pair;
  reg [2:0] p0_pos0;
  reg [2:0] p0_pos1;
  reg p0_wide;
  reg [SCH_SLOTDATA_W-1:0] p0_opa;
  reg [SCH_SLOTDATA_W-1:0] p0_opb;
  reg [SCH_DATA_W-1:0] p0_wdata;
  reg [SCH_STRB_W-1:0] p0_wstrb;
  reg [SCH_MEM_ERR_W-1:0] p0_err1;
  reg p0_noread1;
  reg [WAY_W-1:0] p0_cur_way;
  reg [SCH_LINE_W-1:0] p0_cur_line;
  reg [SCH_MEM_ERR_W-1:0] p0_cur_err;
  reg p0_cur_noread;
  reg p0_cur_last;

  // Stage 1: bank read data
  reg s1_valid;
  reg s1_beat;
  reg s1_last;
  reg s1_inject;
  reg [1:0] s1_inject_kind;
  reg [MOVE_ID_W-1:0] s1_move;
  reg [RQID_W-1:0] s1_rqid;
  reg [1:0] s1_src;
  reg [SCH_FAU_RID_W-1:0] s1_rid;
  reg [SCH_UOP_W-1:0] s1_op;
  reg [SCH_LINE_W-1:0] s1_line;
  reg [WAY_W-1:0] s1_way;
  reg [SCH_LINE_W-1:0] s1_line0;
  reg [SCH_LINE_W-1:0] s1_line1;
  reg [WAY_W-1:0] s1_way0;
  reg [WAY_W-1:0] s1_way1;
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
  reg [RQID_W-1:0] s2_rqid;
  reg [1:0] s2_src;
  reg [SCH_FAU_RID_W-1:0] s2_rid;
  reg [SCH_UOP_W-1:0] s2_op;
  reg [SCH_LINE_W-1:0] s2_line;
  reg [WAY_W-1:0] s2_way;
  reg [SCH_LINE_W-1:0] s2_line0;
  reg [SCH_LINE_W-1:0] s2_line1;
  reg [WAY_W-1:0] s2_way0;
  reg [WAY_W-1:0] s2_way1;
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

  reg [LINES-1:0] poison;

  // Current pass of the issue register
  // The fields of the pass are registers of their own, loaded for the first
  // pass and again for the second, so no beat select lies ahead of the
  // hazard compare and the bank enables.
  wire [WAY_W-1:0] cur_way = p0_cur_way;
  wire [SCH_LINE_W-1:0] cur_line = p0_cur_line;
  wire cur_last = p0_cur_last;
  wire [SCH_MEM_ERR_W-1:0] cur_err = p0_cur_err;
  wire cur_noread = p0_cur_noread;

  // Hold a read until every older pass on its way has written back, and
  // while stage 3 writes its bank. Stalls then keep the read-after-write
  // order even when the scheduler's gap is eaten by bank conflicts.
  wire way_hazard = (s1_valid && (s1_way == cur_way)) || (s2_valid && (s2_way == cur_way)) ||
      (sch_fau_commit_valid_s3 && (sch_fau_commit_way_s3 == cur_way));
  wire bank_conflict = sch_fau_commit_write_s3 &&
      (sch_fau_commit_way_s3[BANK_LSB+:BANK_W] == cur_way[BANK_LSB+:BANK_W]);
  wire p0_fire = p0_valid && (cur_noread || (!way_hazard && !bank_conflict));
  wire p0_read_pending = p0_valid && !cur_noread;
  wire p0_read = p0_read_pending && !way_hazard && !bank_conflict;
  wire p0_done = p0_fire && cur_last;
  wire p0_free = !p0_valid || p0_done;

  // Credits for the response queue, post queue, acknowledgment table and
  // move contexts, counted over every pass that could still use them
  wire [2:0] p0_passes = !p0_valid ? 3'd0 : (p0_two && !p0_beat) ? 3'd2 : 3'd1;
  wire [3:0] inflight = {1'b0, p0_passes} + {3'd0, s1_valid} + {3'd0, s2_valid} +
      {3'd0, sch_fau_commit_valid_s3};
  wire [2:0] moves_inflight = {2'd0, p0_valid && !p0_inject && (p0_op == SCH_UOP_MOVE)} +
      {2'd0, s1_valid && !s1_inject && (s1_op == SCH_UOP_MOVE)} +
      {2'd0, s2_valid && !s2_inject && (s2_op == SCH_UOP_MOVE)} + {2'd0, sch_fau_commit_move_s3};
  wire [6:0] rsp_need = {4'd0, sch_fau_commit_rsp_count} + {3'd0, inflight} + 7'd2;
  wire [6:0] post_need = {4'd0, sch_fau_commit_post_count} + {3'd0, inflight} + 7'd2;
  wire [6:0] ack_need = sch_fau_commit_ack_used + {3'd0, inflight} + 7'd2;
  wire credit_ok = (rsp_need <= SCH_FAU_DP_RSP_DEPTH[6:0]) &&
      (post_need <= SCH_FAU_DP_POST_DEPTH[6:0]) && (ack_need <= SCH_FAU_DP_ACKS[6:0]);
  wire move_ok = (sch_fau_commit_move_free > {1'b0, moves_inflight});


  // Keep every ready low until the first edge after reset
  reg running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  wire load_inject = p0_free && credit_ok && sch_fau_commit_inject_valid;

  assign sch_fau_dp_inject_take = load_inject;

  // A restore is a single pass on the destination line
  wire restore = (sch_fau_commit_inject_kind == SCH_FAU_DP_IK_RESTORE);
  assign sch_fau_dp_exec_ready = running && p0_free && credit_ok && move_ok && !sch_fau_commit_inject_valid;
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
  wire exec_noread0 = exec_split ? (exec_err0 != SCH_MEM_OK) : exec_noread;
  wire exec_noread1 = exec_split ? (exec_err1 != SCH_MEM_OK) : exec_noread;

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
      p0_two <= sch_fau_commit_inject_two;
      p0_inject <= 1'b1;
      p0_inject_kind <= sch_fau_commit_inject_kind;
      p0_move <= sch_fau_commit_inject_index;
      p0_rqid <= sch_fau_commit_inject_rqid;
      p0_src <= sch_fau_commit_inject_src;
      p0_rid <= sch_fau_commit_inject_rid;
      p0_op <= SCH_UOP_MOVE;
      p0_line0 <= restore ? sch_fau_commit_inject_line1 : sch_fau_commit_inject_line0;
      p0_line1 <= sch_fau_commit_inject_line1;
      p0_way0 <= restore ? sch_fau_commit_inject_way1 : sch_fau_commit_inject_way0;
      p0_way1 <= sch_fau_commit_inject_way1;
      p0_pair <= 1'b1;
      p0_pos0 <= sch_fau_commit_inject_pos0;
      p0_pos1 <= sch_fau_commit_inject_pos1;
      p0_wide <= sch_fau_commit_inject_wide;
      p0_opa <= sch_fau_commit_inject_victim;
      p0_opb <= sch_fau_commit_inject_dest;
      p0_wdata <= {SCH_DATA_W{1'b0}};
      p0_wstrb <= {SCH_STRB_W{1'b0}};
      p0_err1 <= SCH_MEM_OK;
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
      p0_err1 <= exec_err1;
      p0_noread1 <= exec_noread1;
    end
  end

  // Load the current pass, then the second pass once the first has gone
  always @(posedge clk) begin
    if (load_inject) begin
      p0_cur_way <= restore ? sch_fau_commit_inject_way1 : sch_fau_commit_inject_way0;
      p0_cur_line <= restore ? sch_fau_commit_inject_line1 : sch_fau_commit_inject_line0;
      p0_cur_err <= SCH_MEM_OK;
      p0_cur_noread <= 1'b0;
      p0_cur_last <= !sch_fau_commit_inject_two;
    end else if (load_exec) begin
      p0_cur_way <= sch_fau_exec_way0;
      p0_cur_line <= sch_fau_exec_line0;
      p0_cur_err <= exec_err0;
      p0_cur_noread <= exec_noread0;
      p0_cur_last <= !exec_two;
    end else if (p0_fire && !cur_last) begin
      p0_cur_way <= p0_way1;
      p0_cur_line <= p0_line1;
      p0_cur_err <= p0_err1;
      p0_cur_noread <= p0_noread1;
      p0_cur_last <= 1'b1;
    end
  end

  // Buffer banks
  wire [SCH_FAU_DP_CODE_W-1:0] bank_rd_code;
  wire bank_fill_ready;

  assign sch_fau_dp_fill_ready = running && bank_fill_ready;

  sch_fau_dp_bank #(
      .LINES   (LINES),
      .SET_WAYS(SET_WAYS)
  ) u_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_pending     (p0_read_pending),
      .rd_en          (p0_read),
      .rd_way         (cur_way),
      .rd_code        (bank_rd_code),
      .wr_en          (sch_fau_commit_write_s3),
      .wr_way         (sch_fau_commit_way_s3),
      .wr_code        (sch_fau_commit_code_s3),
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

  // Load stage 1 whenever the issue register is valid. s1_valid qualifies
  // the fields, and leaving the fire term out keeps it off a thousand enables.
  always @(posedge clk) begin
    if (p0_valid) begin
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
  wire [SCH_FAU_DP_WORDS-1:0] s1_word_corrected;
  wire [SCH_FAU_DP_WORDS-1:0] s1_word_uncorrectable;

  genvar g;
  generate
    for (g = 0; g < SCH_FAU_DP_WORDS; g = g + 1) begin : g_dec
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
      .new_line          (sch_fau_dp_new_line_s2),
      .buf_write         (sch_fau_dp_buf_write_s2),
      .post              (sch_fau_dp_post_s2),
      .ack_kind          (sch_fau_dp_ack_kind_s2),
      .ack_data          (sch_fau_dp_ack_data_s2),
      .rsp               (sch_fau_dp_rsp_s2),
      .rsp_status        (sch_fau_dp_rsp_status_s2),
      .rsp_applied       (sch_fau_dp_rsp_applied_s2),
      .rsp_data          (sch_fau_dp_rsp_data_s2),
      .release_move      (sch_fau_dp_release_s2),
      .move_alloc        (sch_fau_dp_move_alloc_s2),
      .poison_post       (sch_fau_dp_poison_post_s2),
      .clear_poison      (sch_fau_dp_clear_poison_s2),
      .capture_src       (op_capture_src),
      .src_ok            (op_src_ok)
  );

  // Keep the source check of a two-pass request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saved_src_ok <= 1'b0;
      saved_src_poisoned <= 1'b0;
    end else if (s2_valid && op_capture_src) begin
      saved_src_ok <= op_src_ok;
      saved_src_poisoned <= s2_poisoned;
    end
  end

  // Hand the pass to stage 3
  assign sch_fau_dp_valid_s2 = s2_valid;
  assign sch_fau_dp_last_s2 = s2_last;
  assign sch_fau_dp_move_s2 = s2_move;
  assign sch_fau_dp_rqid_s2 = s2_rqid;
  assign sch_fau_dp_src_s2 = s2_src;
  assign sch_fau_dp_rid_s2 = s2_rid;
  assign sch_fau_dp_line_s2 = s2_line;
  assign sch_fau_dp_way_s2 = s2_way;
  assign sch_fau_dp_line0_s2 = s2_line0;
  assign sch_fau_dp_line1_s2 = s2_line1;
  assign sch_fau_dp_way0_s2 = s2_way0;
  assign sch_fau_dp_way1_s2 = s2_way1;
  assign sch_fau_dp_pair_s2 = s2_pair;
  assign sch_fau_dp_pos0_s2 = s2_pos0;
  assign sch_fau_dp_pos1_s2 = s2_pos1;
  assign sch_fau_dp_wide_s2 = s2_wide;
  assign sch_fau_dp_opa_s2 = s2_opa;
  assign sch_fau_dp_dest_s2 = s2_window1;
  assign sch_fau_dp_log_uncorr_s2 = s2_new_uncorr;

  // Poison bit per way
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison <= {LINES{1'b0}};
    end else begin
      if (sch_fau_dp_fill_done_valid) begin
        poison[sch_fau_dp_fill_done_way] <= 1'b0;
      end
      if (sch_fau_commit_clear_s3) begin
        poison[sch_fau_commit_way_s3] <= 1'b0;
      end
      if (s2_new_uncorr) begin
        poison[s2_way] <= 1'b1;
      end
    end
  end

  // Count a correction on the pass that writes the line back. The revert's
  // source pass keeps the buffer as it is, and the step's next pass on that
  // line reads the same error again and writes it back corrected.
  wire revert_src_s2 = s2_inject && (s2_inject_kind == SCH_FAU_DP_IK_REVERT_SRC);

  // Report posts and ECC events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_dp_wrpost_valid <= 1'b0;
      sch_fau_dp_wrpost_way <= {WAY_W{1'b0}};
      sch_fau_reg_ecc_corr <= 1'b0;
      sch_fau_reg_ecc_uncorr <= 1'b0;
    end else begin
      sch_fau_dp_wrpost_valid <= s2_valid && sch_fau_dp_post_s2;
      if (s2_valid && sch_fau_dp_post_s2) begin
        sch_fau_dp_wrpost_way <= s2_way;
      end
      sch_fau_reg_ecc_corr   <= s2_valid && s2_corrected && !revert_src_s2;
      sch_fau_reg_ecc_uncorr <= s2_new_uncorr;
    end
  end

endmodule
