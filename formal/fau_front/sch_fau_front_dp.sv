// Datapath proof harness
module sch_fau_front_dp (
    input wire clk,

    // Scheduler issue
    input wire       exec_go,
    input wire [1:0] exec_src_in,
    input wire [1:0] exec_key_in,
    input wire [3:0] exec_op_in,
    input wire [2:0] exec_rqid_in,
    input wire [2:0] exec_way0_in,
    input wire [2:0] exec_way1_in,
    input wire       exec_pair_in,
    input wire [2:0] exec_off0_in,
    input wire [2:0] exec_off1_in,
    input wire       exec_wide_in,
    input wire [1:0] exec_err_in,
    input wire [3:0] exec_line_err_in,
    input wire       exec_full_in,

    // Fills
    input wire       fill_go,
    input wire [2:0] fill_way_in,

    // Card memory writes
    input wire       wr_ready,
    input wire       wrrsp_go,
    input wire [1:0] wrrsp_err
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"
  `include "sch_fau_dp_defs.vh"

  localparam integer LINES = 8;
  localparam integer SET_WAYS = 4;
  localparam integer RIDS = 8;
  localparam integer MOVE_SLOTS = 2;
  localparam integer WAY_W = $clog2(LINES);
  localparam integer RQID_W = $clog2(RIDS);
  localparam integer MOVE_ID_W = $clog2(MOVE_SLOTS);
  localparam integer KEYS = 16;

  // Memory write latency
  localparam integer MEM_LATENCY = 2;
  localparam integer MEM_SLOTS = 4;

  integer k;

  // Reset in the first two cycles only
  reg [1:0] start;
  wire rst_n = start[1];
  reg was_out;
  initial start = 2'b00;

  always @(posedge clk) begin
    start <= {start[0], 1'b1};
    was_out <= rst_n;
  end

  // Probes of the cut ECC results
  wire probe_word_corrected;
  wire probe_word_uncorrectable;

  // Scheduler issue register, held until taken
  reg sch_fau_exec_valid;
  reg [RQID_W-1:0] sch_fau_exec_rqid;
  reg [1:0] sch_fau_exec_src;
  reg [SCH_FAU_RID_W-1:0] sch_fau_exec_rid;
  reg [SCH_UOP_W-1:0] sch_fau_exec_op;
  reg [SCH_LINE_W-1:0] sch_fau_exec_line0;
  reg [SCH_LINE_W-1:0] sch_fau_exec_line1;
  reg [WAY_W-1:0] sch_fau_exec_way0;
  reg [WAY_W-1:0] sch_fau_exec_way1;
  reg sch_fau_exec_pair;
  reg [2:0] sch_fau_exec_off0;
  reg [2:0] sch_fau_exec_off1;
  reg sch_fau_exec_wide;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_exec_opa = {SCH_SLOTDATA_W{1'b0}};
  wire [SCH_SLOTDATA_W-1:0] sch_fau_exec_opb = {SCH_SLOTDATA_W{1'b0}};
  wire [SCH_DATA_W-1:0] sch_fau_exec_wdata = {SCH_DATA_W{1'b0}};
  reg [SCH_STRB_W-1:0] sch_fau_exec_wstrb;
  reg [SCH_MEM_ERR_W-1:0] sch_fau_exec_err;
  reg [2*SCH_MEM_ERR_W-1:0] sch_fau_exec_line_err;
  wire sch_fau_dp_exec_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      sch_fau_exec_valid <= 1'b0;
    end else if (!sch_fau_exec_valid || sch_fau_dp_exec_ready) begin
      sch_fau_exec_valid <= exec_go;
      sch_fau_exec_rqid <= exec_rqid_in;
      sch_fau_exec_src <= exec_src_in;
      sch_fau_exec_rid <= {{(SCH_FAU_RID_W - 2) {1'b0}}, exec_key_in};
      sch_fau_exec_op <= exec_op_in;
      sch_fau_exec_line0 <= {{(SCH_LINE_W - WAY_W) {1'b0}}, exec_way0_in};
      sch_fau_exec_line1 <= {{(SCH_LINE_W - WAY_W) {1'b0}}, exec_way1_in};
      sch_fau_exec_way0 <= exec_way0_in;
      sch_fau_exec_way1 <= exec_way1_in;
      sch_fau_exec_pair <= exec_pair_in;
      sch_fau_exec_off0 <= exec_off0_in;
      sch_fau_exec_off1 <= exec_off1_in;
      sch_fau_exec_wide <= exec_wide_in;
      sch_fau_exec_wstrb <= {SCH_STRB_W{exec_full_in}};
      sch_fau_exec_err <= exec_err_in;
      sch_fau_exec_line_err <= exec_line_err_in;
    end
  end

  // Fills
  reg sch_fau_fill_valid;
  reg [WAY_W-1:0] sch_fau_fill_way;
  wire [SCH_DATA_W-1:0] sch_fau_fill_data = {SCH_DATA_W{1'b0}};
  wire sch_fau_dp_fill_ready;
  wire sch_fau_dp_fill_done_valid;
  wire [WAY_W-1:0] sch_fau_dp_fill_done_way;

  always @(posedge clk) begin
    if (!rst_n) begin
      sch_fau_fill_valid <= 1'b0;
    end else if (!sch_fau_fill_valid || sch_fau_dp_fill_ready) begin
      sch_fau_fill_valid <= fill_go;
      sch_fau_fill_way <= fill_way_in;
    end
  end

  // Other ports of the datapath
  wire sch_fau_dp_wrpost_valid;
  wire [WAY_W-1:0] sch_fau_dp_wrpost_way;
  wire sch_fau_dp_wrack_valid;
  wire [WAY_W-1:0] sch_fau_dp_wrack_way;
  wire sch_fau_dp_wrack_err;
  wire sch_fau_dp_release_valid;
  wire [RQID_W-1:0] sch_fau_dp_release_rqid;
  wire sch_fau_ursp_valid;
  wire [1:0] sch_fau_ursp_src;
  wire [SCH_FAU_RID_W-1:0] sch_fau_ursp_rid;
  wire [SCH_FST_W-1:0] sch_fau_ursp_status;
  wire sch_fau_ursp_applied;
  wire sch_fau_ursp_last;
  wire [SCH_DATA_W-1:0] sch_fau_ursp_data;
  wire sch_fau_mem_wr_valid;
  wire [SCH_LINE_W-1:0] sch_fau_mem_wr_addr;
  wire [SCH_DATA_W-1:0] sch_fau_mem_wr_data;
  wire [SCH_STRB_W-1:0] sch_fau_mem_wr_strb;
  wire [SCH_MEM_TAG_W-1:0] sch_fau_mem_wr_tag;
  wire sch_fau_mem_wrrsp_ready;
  wire sch_fau_dp_err_valid;
  wire [SCH_ERR_CODE_W-1:0] sch_fau_dp_err_code;
  wire [SCH_ERR_INFO_W-1:0] sch_fau_dp_err_info;
  wire sch_fau_reg_ecc_corr;
  wire sch_fau_reg_ecc_uncorr;
  wire [1:0] sch_reg_fau_ecc_inject = 2'd0;

  // cut host,far,eng->dp: every front-end takes answers from the cycle after reset ends
  wire sch_fau_host_ursp_ready = was_out;
  wire sch_fau_far_ursp_ready = was_out;
  wire sch_fau_eng_ursp_ready = was_out;

  // Card memory: writes answered in order, each within MEM_LATENCY cycles
  reg [MEM_SLOTS-1:0] mem_busy;
  reg [SCH_FAU_DP_ACK_ID_W-1:0] mem_tag[0:MEM_SLOTS-1];
  reg [2:0] mem_age[0:MEM_SLOTS-1];
  reg [1:0] mem_head;
  reg [1:0] mem_tail;
  wire sch_mem_fau_wr_ready = wr_ready && !mem_busy[mem_tail];
  wire mem_due = mem_busy[mem_head] && (wrrsp_go || mem_age[mem_head] >= MEM_LATENCY);
  wire sch_mem_fau_wrrsp_valid = mem_due;
  wire [SCH_MEM_TAG_W-1:0] sch_mem_fau_wrrsp_tag = {2'd0, mem_tag[mem_head]};
  wire [SCH_MEM_ERR_W-1:0] sch_mem_fau_wrrsp_err = wrrsp_err;
  wire mem_take = sch_fau_mem_wr_valid && sch_mem_fau_wr_ready;
  wire mem_give = sch_mem_fau_wrrsp_valid && sch_fau_mem_wrrsp_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_busy <= 0;
      mem_head <= 0;
      mem_tail <= 0;
    end else begin
      for (k = 0; k < MEM_SLOTS; k = k + 1) begin
        if (mem_busy[k] && mem_age[k] != 3'd7) mem_age[k] <= mem_age[k] + 3'd1;
      end
      if (mem_give) begin
        mem_busy[mem_head] <= 1'b0;
        mem_head <= mem_head + 2'd1;
      end
      if (mem_take) begin
        mem_busy[mem_tail] <= 1'b1;
        mem_tag[mem_tail] <= sch_fau_mem_wr_tag[SCH_FAU_DP_ACK_ID_W-1:0];
        mem_age[mem_tail] <= 3'd0;
        mem_tail <= mem_tail + 2'd1;
      end
    end
  end

  // Units under proof
  wire sch_fau_dp_valid_s2;
  wire sch_fau_dp_last_s2;
  wire [MOVE_ID_W-1:0] sch_fau_dp_move_s2;
  wire [RQID_W-1:0] sch_fau_dp_rqid_s2;
  wire [1:0] sch_fau_dp_src_s2;
  wire [SCH_FAU_RID_W-1:0] sch_fau_dp_rid_s2;
  wire [SCH_LINE_W-1:0] sch_fau_dp_line_s2;
  wire [WAY_W-1:0] sch_fau_dp_way_s2;
  wire [SCH_LINE_W-1:0] sch_fau_dp_line0_s2;
  wire [SCH_LINE_W-1:0] sch_fau_dp_line1_s2;
  wire [WAY_W-1:0] sch_fau_dp_way0_s2;
  wire [WAY_W-1:0] sch_fau_dp_way1_s2;
  wire sch_fau_dp_pair_s2;
  wire [2:0] sch_fau_dp_pos0_s2;
  wire [2:0] sch_fau_dp_pos1_s2;
  wire sch_fau_dp_wide_s2;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_dp_opa_s2;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_dp_dest_s2;
  wire [SCH_DATA_W-1:0] sch_fau_dp_new_line_s2;
  wire sch_fau_dp_buf_write_s2;
  wire sch_fau_dp_post_s2;
  wire [SCH_FAU_DP_AK_W-1:0] sch_fau_dp_ack_kind_s2;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_dp_ack_data_s2;
  wire sch_fau_dp_rsp_s2;
  wire [SCH_FST_W-1:0] sch_fau_dp_rsp_status_s2;
  wire sch_fau_dp_rsp_applied_s2;
  wire [SCH_DATA_W-1:0] sch_fau_dp_rsp_data_s2;
  wire sch_fau_dp_release_s2;
  wire sch_fau_dp_move_alloc_s2;
  wire sch_fau_dp_poison_post_s2;
  wire sch_fau_dp_clear_poison_s2;
  wire sch_fau_dp_log_uncorr_s2;
  wire sch_fau_commit_valid_s3;
  wire [WAY_W-1:0] sch_fau_commit_way_s3;
  wire sch_fau_commit_write_s3;
  wire [SCH_FAU_DP_CODE_W-1:0] sch_fau_commit_code_s3;
  wire sch_fau_commit_clear_s3;
  wire sch_fau_commit_move_s3;
  wire [SCH_FAU_DP_QUEUE_COUNT_W-1:0] sch_fau_commit_rsp_count;
  wire [SCH_FAU_DP_QUEUE_COUNT_W-1:0] sch_fau_commit_post_count;
  wire [SCH_FAU_DP_ACK_ID_W:0] sch_fau_commit_ack_used;
  wire [MOVE_ID_W:0] sch_fau_commit_move_free;
  wire sch_fau_commit_inject_valid;
  wire sch_fau_dp_inject_take;
  wire [MOVE_ID_W-1:0] sch_fau_commit_inject_index;
  wire [1:0] sch_fau_commit_inject_kind;
  wire [1:0] sch_fau_commit_inject_src;
  wire [SCH_FAU_RID_W-1:0] sch_fau_commit_inject_rid;
  wire [RQID_W-1:0] sch_fau_commit_inject_rqid;
  wire [SCH_LINE_W-1:0] sch_fau_commit_inject_line0;
  wire [SCH_LINE_W-1:0] sch_fau_commit_inject_line1;
  wire [WAY_W-1:0] sch_fau_commit_inject_way0;
  wire [WAY_W-1:0] sch_fau_commit_inject_way1;
  wire [2:0] sch_fau_commit_inject_pos0;
  wire [2:0] sch_fau_commit_inject_pos1;
  wire sch_fau_commit_inject_wide;
  wire sch_fau_commit_inject_two;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_commit_inject_victim;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_commit_inject_dest;

  sch_fau_dp u_dp (
      .clk(clk),
      .rst_n(rst_n),
      .sch_fau_exec_valid(sch_fau_exec_valid),
      .sch_fau_dp_exec_ready(sch_fau_dp_exec_ready),
      .sch_fau_exec_rqid(sch_fau_exec_rqid),
      .sch_fau_exec_src(sch_fau_exec_src),
      .sch_fau_exec_rid(sch_fau_exec_rid),
      .sch_fau_exec_op(sch_fau_exec_op),
      .sch_fau_exec_line0(sch_fau_exec_line0),
      .sch_fau_exec_line1(sch_fau_exec_line1),
      .sch_fau_exec_way0(sch_fau_exec_way0),
      .sch_fau_exec_way1(sch_fau_exec_way1),
      .sch_fau_exec_pair(sch_fau_exec_pair),
      .sch_fau_exec_off0(sch_fau_exec_off0),
      .sch_fau_exec_off1(sch_fau_exec_off1),
      .sch_fau_exec_wide(sch_fau_exec_wide),
      .sch_fau_exec_opa(sch_fau_exec_opa),
      .sch_fau_exec_opb(sch_fau_exec_opb),
      .sch_fau_exec_wdata(sch_fau_exec_wdata),
      .sch_fau_exec_wstrb(sch_fau_exec_wstrb),
      .sch_fau_exec_err(sch_fau_exec_err),
      .sch_fau_exec_line_err(sch_fau_exec_line_err),
      .sch_fau_fill_valid(sch_fau_fill_valid),
      .sch_fau_dp_fill_ready(sch_fau_dp_fill_ready),
      .sch_fau_fill_way(sch_fau_fill_way),
      .sch_fau_fill_data(sch_fau_fill_data),
      .sch_fau_dp_fill_done_valid(sch_fau_dp_fill_done_valid),
      .sch_fau_dp_fill_done_way(sch_fau_dp_fill_done_way),
      .sch_fau_dp_wrpost_valid(sch_fau_dp_wrpost_valid),
      .sch_fau_dp_wrpost_way(sch_fau_dp_wrpost_way),
      .sch_fau_dp_valid_s2(sch_fau_dp_valid_s2),
      .sch_fau_dp_last_s2(sch_fau_dp_last_s2),
      .sch_fau_dp_move_s2(sch_fau_dp_move_s2),
      .sch_fau_dp_rqid_s2(sch_fau_dp_rqid_s2),
      .sch_fau_dp_src_s2(sch_fau_dp_src_s2),
      .sch_fau_dp_rid_s2(sch_fau_dp_rid_s2),
      .sch_fau_dp_line_s2(sch_fau_dp_line_s2),
      .sch_fau_dp_way_s2(sch_fau_dp_way_s2),
      .sch_fau_dp_line0_s2(sch_fau_dp_line0_s2),
      .sch_fau_dp_line1_s2(sch_fau_dp_line1_s2),
      .sch_fau_dp_way0_s2(sch_fau_dp_way0_s2),
      .sch_fau_dp_way1_s2(sch_fau_dp_way1_s2),
      .sch_fau_dp_pair_s2(sch_fau_dp_pair_s2),
      .sch_fau_dp_pos0_s2(sch_fau_dp_pos0_s2),
      .sch_fau_dp_pos1_s2(sch_fau_dp_pos1_s2),
      .sch_fau_dp_wide_s2(sch_fau_dp_wide_s2),
      .sch_fau_dp_opa_s2(sch_fau_dp_opa_s2),
      .sch_fau_dp_dest_s2(sch_fau_dp_dest_s2),
      .sch_fau_dp_new_line_s2(sch_fau_dp_new_line_s2),
      .sch_fau_dp_buf_write_s2(sch_fau_dp_buf_write_s2),
      .sch_fau_dp_post_s2(sch_fau_dp_post_s2),
      .sch_fau_dp_ack_kind_s2(sch_fau_dp_ack_kind_s2),
      .sch_fau_dp_ack_data_s2(sch_fau_dp_ack_data_s2),
      .sch_fau_dp_rsp_s2(sch_fau_dp_rsp_s2),
      .sch_fau_dp_rsp_status_s2(sch_fau_dp_rsp_status_s2),
      .sch_fau_dp_rsp_applied_s2(sch_fau_dp_rsp_applied_s2),
      .sch_fau_dp_rsp_data_s2(sch_fau_dp_rsp_data_s2),
      .sch_fau_dp_release_s2(sch_fau_dp_release_s2),
      .sch_fau_dp_move_alloc_s2(sch_fau_dp_move_alloc_s2),
      .sch_fau_dp_poison_post_s2(sch_fau_dp_poison_post_s2),
      .sch_fau_dp_clear_poison_s2(sch_fau_dp_clear_poison_s2),
      .sch_fau_dp_log_uncorr_s2(sch_fau_dp_log_uncorr_s2),
      .sch_fau_commit_valid_s3(sch_fau_commit_valid_s3),
      .sch_fau_commit_way_s3(sch_fau_commit_way_s3),
      .sch_fau_commit_write_s3(sch_fau_commit_write_s3),
      .sch_fau_commit_code_s3(sch_fau_commit_code_s3),
      .sch_fau_commit_clear_s3(sch_fau_commit_clear_s3),
      .sch_fau_commit_move_s3(sch_fau_commit_move_s3),
      .sch_fau_commit_rsp_count(sch_fau_commit_rsp_count),
      .sch_fau_commit_post_count(sch_fau_commit_post_count),
      .sch_fau_commit_ack_used(sch_fau_commit_ack_used),
      .sch_fau_commit_move_free(sch_fau_commit_move_free),
      .sch_fau_commit_inject_valid(sch_fau_commit_inject_valid),
      .sch_fau_dp_inject_take(sch_fau_dp_inject_take),
      .sch_fau_commit_inject_index(sch_fau_commit_inject_index),
      .sch_fau_commit_inject_kind(sch_fau_commit_inject_kind),
      .sch_fau_commit_inject_src(sch_fau_commit_inject_src),
      .sch_fau_commit_inject_rid(sch_fau_commit_inject_rid),
      .sch_fau_commit_inject_rqid(sch_fau_commit_inject_rqid),
      .sch_fau_commit_inject_line0(sch_fau_commit_inject_line0),
      .sch_fau_commit_inject_line1(sch_fau_commit_inject_line1),
      .sch_fau_commit_inject_way0(sch_fau_commit_inject_way0),
      .sch_fau_commit_inject_way1(sch_fau_commit_inject_way1),
      .sch_fau_commit_inject_pos0(sch_fau_commit_inject_pos0),
      .sch_fau_commit_inject_pos1(sch_fau_commit_inject_pos1),
      .sch_fau_commit_inject_wide(sch_fau_commit_inject_wide),
      .sch_fau_commit_inject_two(sch_fau_commit_inject_two),
      .sch_fau_commit_inject_victim(sch_fau_commit_inject_victim),
      .sch_fau_commit_inject_dest(sch_fau_commit_inject_dest),
      .sch_reg_fau_ecc_inject(sch_reg_fau_ecc_inject),
      .sch_fau_reg_ecc_corr(sch_fau_reg_ecc_corr),
      .sch_fau_reg_ecc_uncorr(sch_fau_reg_ecc_uncorr)
  );

  sch_fau_dp_commit u_dp_commit (
      .clk(clk),
      .rst_n(rst_n),
      .sch_fau_dp_valid_s2(sch_fau_dp_valid_s2),
      .sch_fau_dp_last_s2(sch_fau_dp_last_s2),
      .sch_fau_dp_move_s2(sch_fau_dp_move_s2),
      .sch_fau_dp_rqid_s2(sch_fau_dp_rqid_s2),
      .sch_fau_dp_src_s2(sch_fau_dp_src_s2),
      .sch_fau_dp_rid_s2(sch_fau_dp_rid_s2),
      .sch_fau_dp_line_s2(sch_fau_dp_line_s2),
      .sch_fau_dp_way_s2(sch_fau_dp_way_s2),
      .sch_fau_dp_line0_s2(sch_fau_dp_line0_s2),
      .sch_fau_dp_line1_s2(sch_fau_dp_line1_s2),
      .sch_fau_dp_way0_s2(sch_fau_dp_way0_s2),
      .sch_fau_dp_way1_s2(sch_fau_dp_way1_s2),
      .sch_fau_dp_pair_s2(sch_fau_dp_pair_s2),
      .sch_fau_dp_pos0_s2(sch_fau_dp_pos0_s2),
      .sch_fau_dp_pos1_s2(sch_fau_dp_pos1_s2),
      .sch_fau_dp_wide_s2(sch_fau_dp_wide_s2),
      .sch_fau_dp_opa_s2(sch_fau_dp_opa_s2),
      .sch_fau_dp_dest_s2(sch_fau_dp_dest_s2),
      .sch_fau_dp_new_line_s2(sch_fau_dp_new_line_s2),
      .sch_fau_dp_buf_write_s2(sch_fau_dp_buf_write_s2),
      .sch_fau_dp_post_s2(sch_fau_dp_post_s2),
      .sch_fau_dp_ack_kind_s2(sch_fau_dp_ack_kind_s2),
      .sch_fau_dp_ack_data_s2(sch_fau_dp_ack_data_s2),
      .sch_fau_dp_rsp_s2(sch_fau_dp_rsp_s2),
      .sch_fau_dp_rsp_status_s2(sch_fau_dp_rsp_status_s2),
      .sch_fau_dp_rsp_applied_s2(sch_fau_dp_rsp_applied_s2),
      .sch_fau_dp_rsp_data_s2(sch_fau_dp_rsp_data_s2),
      .sch_fau_dp_release_s2(sch_fau_dp_release_s2),
      .sch_fau_dp_move_alloc_s2(sch_fau_dp_move_alloc_s2),
      .sch_fau_dp_poison_post_s2(sch_fau_dp_poison_post_s2),
      .sch_fau_dp_clear_poison_s2(sch_fau_dp_clear_poison_s2),
      .sch_fau_dp_log_uncorr_s2(sch_fau_dp_log_uncorr_s2),
      .sch_fau_commit_valid_s3(sch_fau_commit_valid_s3),
      .sch_fau_commit_way_s3(sch_fau_commit_way_s3),
      .sch_fau_commit_write_s3(sch_fau_commit_write_s3),
      .sch_fau_commit_code_s3(sch_fau_commit_code_s3),
      .sch_fau_commit_clear_s3(sch_fau_commit_clear_s3),
      .sch_fau_commit_move_s3(sch_fau_commit_move_s3),
      .sch_fau_commit_rsp_count(sch_fau_commit_rsp_count),
      .sch_fau_commit_post_count(sch_fau_commit_post_count),
      .sch_fau_commit_ack_used(sch_fau_commit_ack_used),
      .sch_fau_commit_move_free(sch_fau_commit_move_free),
      .sch_fau_commit_inject_valid(sch_fau_commit_inject_valid),
      .sch_fau_dp_inject_take(sch_fau_dp_inject_take),
      .sch_fau_commit_inject_index(sch_fau_commit_inject_index),
      .sch_fau_commit_inject_kind(sch_fau_commit_inject_kind),
      .sch_fau_commit_inject_src(sch_fau_commit_inject_src),
      .sch_fau_commit_inject_rid(sch_fau_commit_inject_rid),
      .sch_fau_commit_inject_rqid(sch_fau_commit_inject_rqid),
      .sch_fau_commit_inject_line0(sch_fau_commit_inject_line0),
      .sch_fau_commit_inject_line1(sch_fau_commit_inject_line1),
      .sch_fau_commit_inject_way0(sch_fau_commit_inject_way0),
      .sch_fau_commit_inject_way1(sch_fau_commit_inject_way1),
      .sch_fau_commit_inject_pos0(sch_fau_commit_inject_pos0),
      .sch_fau_commit_inject_pos1(sch_fau_commit_inject_pos1),
      .sch_fau_commit_inject_wide(sch_fau_commit_inject_wide),
      .sch_fau_commit_inject_two(sch_fau_commit_inject_two),
      .sch_fau_commit_inject_victim(sch_fau_commit_inject_victim),
      .sch_fau_commit_inject_dest(sch_fau_commit_inject_dest),
      .sch_fau_dp_wrack_valid(sch_fau_dp_wrack_valid),
      .sch_fau_dp_wrack_way(sch_fau_dp_wrack_way),
      .sch_fau_dp_wrack_err(sch_fau_dp_wrack_err),
      .sch_fau_dp_release_valid(sch_fau_dp_release_valid),
      .sch_fau_dp_release_rqid(sch_fau_dp_release_rqid),
      .sch_fau_ursp_valid(sch_fau_ursp_valid),
      .sch_fau_ursp_src(sch_fau_ursp_src),
      .sch_fau_ursp_rid(sch_fau_ursp_rid),
      .sch_fau_ursp_status(sch_fau_ursp_status),
      .sch_fau_ursp_applied(sch_fau_ursp_applied),
      .sch_fau_ursp_last(sch_fau_ursp_last),
      .sch_fau_ursp_data(sch_fau_ursp_data),
      .sch_fau_host_ursp_ready(sch_fau_host_ursp_ready),
      .sch_fau_far_ursp_ready(sch_fau_far_ursp_ready),
      .sch_fau_eng_ursp_ready(sch_fau_eng_ursp_ready),
      .sch_fau_mem_wr_valid(sch_fau_mem_wr_valid),
      .sch_mem_fau_wr_ready(sch_mem_fau_wr_ready),
      .sch_fau_mem_wr_addr(sch_fau_mem_wr_addr),
      .sch_fau_mem_wr_data(sch_fau_mem_wr_data),
      .sch_fau_mem_wr_strb(sch_fau_mem_wr_strb),
      .sch_fau_mem_wr_tag(sch_fau_mem_wr_tag),
      .sch_mem_fau_wrrsp_valid(sch_mem_fau_wrrsp_valid),
      .sch_fau_mem_wrrsp_ready(sch_fau_mem_wrrsp_ready),
      .sch_mem_fau_wrrsp_tag(sch_mem_fau_wrrsp_tag),
      .sch_mem_fau_wrrsp_err(sch_mem_fau_wrrsp_err),
      .sch_fau_dp_err_valid(sch_fau_dp_err_valid),
      .sch_fau_dp_err_code(sch_fau_dp_err_code),
      .sch_fau_dp_err_info(sch_fau_dp_err_info)
  );


  // Handshakes
  wire exec_fire = sch_fau_exec_valid && sch_fau_dp_exec_ready;
  wire exec_wrback = (sch_fau_exec_op == SCH_UOP_WRBACK);
  wire [3:0] exec_key = {sch_fau_exec_src, sch_fau_exec_rid[1:0]};
  wire [3:0] ursp_key = {sch_fau_ursp_src, sch_fau_ursp_rid[1:0]};
  reg ursp_ready;

  always @(*) begin
    case (sch_fau_ursp_src)
      SCH_FAU_SRC_HOST: ursp_ready = sch_fau_host_ursp_ready;
      SCH_FAU_SRC_FAR: ursp_ready = sch_fau_far_ursp_ready;
      default: ursp_ready = sch_fau_eng_ursp_ready;
    endcase
  end

  wire ursp_fire = sch_fau_ursp_valid && ursp_ready;

  // Issued requests per source and request id, and the release of each MOVE
  reg [KEYS-1:0] open;
  reg [KEYS-1:0] two;
  reg [KEYS-1:0] beat;
  reg [KEYS-1:0] move;
  reg [KEYS-1:0] released;
  reg [RQID_W-1:0] move_rqid[0:KEYS-1];
  reg release_known;
  reg [RIDS-1:0] move_waiting;

  always @(*) begin
    release_known = 1'b0;
    move_waiting = 0;
    for (k = 0; k < KEYS; k = k + 1) begin
      if (open[k] && move[k] && !released[k]) begin
        move_waiting[move_rqid[k]] = 1'b1;
        if (move_rqid[k] == sch_fau_dp_release_rqid) release_known = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open <= 0;
      released <= 0;
    end else begin
      for (k = 0; k < KEYS; k = k + 1) begin
        if (sch_fau_dp_release_valid && open[k] && move[k] && move_rqid[k] == sch_fau_dp_release_rqid)
          released[k] <= 1'b1;
        if (ursp_fire && ursp_key == k) begin
          beat[k] <= 1'b1;
          if (sch_fau_ursp_last) open[k] <= 1'b0;
        end
        if (exec_fire && !exec_wrback && exec_key == k) begin
          open[k] <= 1'b1;
          two[k] <= (sch_fau_exec_op == SCH_UOP_READ2) || (sch_fau_exec_op == SCH_UOP_RD2);
          beat[k] <= 1'b0;
          move[k] <= (sch_fau_exec_op == SCH_UOP_MOVE);
          released[k] <= 1'b0;
          move_rqid[k] <= sch_fau_exec_rqid;
        end
      end
    end
  end

  // Buffer writes posted and fills taken per way, not yet acknowledged
  reg [7:0] posts_open[0:LINES-1];
  reg [2:0] fills_open[0:LINES-1];
  wire fill_fire = sch_fau_fill_valid && sch_fau_dp_fill_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < LINES; k = k + 1) begin
        posts_open[k] <= 8'd0;
        fills_open[k] <= 3'd0;
      end
    end else begin
      for (k = 0; k < LINES; k = k + 1) begin
        posts_open[k] <= posts_open[k] + (sch_fau_dp_wrpost_valid && sch_fau_dp_wrpost_way == k) -
            (sch_fau_dp_wrack_valid && sch_fau_dp_wrack_way == k);
        fills_open[k] <= fills_open[k] + (fill_fire && sch_fau_fill_way == k) -
            (sch_fau_dp_fill_done_valid && sch_fau_dp_fill_done_way == k);
      end
    end
  end

  // cut sched->dp: an issued request names a source and request id that are not open, with an opcode of its source
  // cut sched->dp: a MOVE takes a request id that no MOVE waiting for its release holds
  // cut sched->dp: a pair names two lines in two ways, and a fill error is OK, SLVERR or poison
  always @(*) begin
    if (sch_fau_exec_valid) begin
      assume (sch_fau_exec_src != 2'd3);
      assume (sch_fau_exec_err != 2'd3);
      assume (sch_fau_exec_line_err[1:0] != 2'd3 && sch_fau_exec_line_err[3:2] != 2'd3);
      if (sch_fau_exec_pair) assume (sch_fau_exec_way0 != sch_fau_exec_way1);
      if (!exec_wrback) begin
        assume (!open[exec_key]);
        case (sch_fau_exec_src)
          SCH_FAU_SRC_HOST: assume (sch_fau_exec_op <= SCH_UOP_WRITE);
          SCH_FAU_SRC_FAR: assume (sch_fau_exec_op >= SCH_UOP_CAS64 && sch_fau_exec_op <= SCH_UOP_READ2);
          default: assume (sch_fau_exec_op >= SCH_UOP_RD1 && sch_fau_exec_op <= SCH_UOP_MOVE);
        endcase
      end
      if (sch_fau_exec_op == SCH_UOP_MOVE) assume (!move_waiting[sch_fau_exec_rqid]);
      if (sch_fau_exec_op > SCH_UOP_WRBACK) assume (1'b0);
    end
  end

  // The datapath returns what it wrote, and no ECC error is injected
  always @(*) begin
    assume (!probe_word_corrected && !probe_word_uncorrectable);
    if (mem_due) assume (sch_mem_fau_wrrsp_err == SCH_MEM_OK || sch_mem_fau_wrrsp_err == SCH_MEM_SLVERR);
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      // Answered once, with the beats its opcode calls for
      if (sch_fau_ursp_valid) begin
        assert (sch_fau_ursp_src != 2'd3 && sch_fau_ursp_rid[SCH_FAU_RID_W-1:2] == 0);
        assert (open[ursp_key]);
        assert (sch_fau_ursp_last == (!two[ursp_key] || beat[ursp_key]));
        if (move[ursp_key]) begin
          assert (released[ursp_key] ||
                  (sch_fau_dp_release_valid && sch_fau_dp_release_rqid == move_rqid[ursp_key]));
        end
      end

      // cut dp->sched: a release names a MOVE that waits for it
      if (sch_fau_dp_release_valid) assert (release_known);

      // cut dp->sched: a write acknowledgment follows a post of its way, a fill completion a fill of its way
      if (sch_fau_dp_wrack_valid) assert (posts_open[sch_fau_dp_wrack_way] != 8'd0);
      if (sch_fau_dp_wrpost_valid) assert (posts_open[sch_fau_dp_wrpost_way] != 8'hff);
      if (sch_fau_dp_fill_done_valid) assert (fills_open[sch_fau_dp_fill_done_way] != 3'd0);
    end
  end

`ifdef QUICK_COVER
  // Issue one request at a time, answer writes at once and without errors,
  // to reach the covers in fewer cycles
  always @(*) begin
    if (sch_fau_exec_valid) assume (open == 0 && sch_fau_exec_err == SCH_MEM_OK);
    if (sch_fau_exec_valid) assume (sch_fau_exec_line_err == 0);
    assume (wr_ready && wrrsp_go && wrrsp_err == SCH_MEM_OK);
  end
`endif

  // Reachability
  reg filled;

  always @(posedge clk) begin
    if (!rst_n) filled <= 1'b0;
    else if (sch_fau_dp_fill_done_valid) filled <= 1'b1;
    if (rst_n) begin
      cover (filled && ursp_fire && sch_fau_ursp_last && sch_fau_ursp_status == SCH_FST_OK);
      cover (ursp_fire && sch_fau_ursp_last && move[ursp_key] && sch_fau_ursp_status == SCH_FST_OK);
      cover (ursp_fire && sch_fau_ursp_last && two[ursp_key]);
      cover (ursp_fire && sch_fau_ursp_src == SCH_FAU_SRC_HOST && sch_fau_ursp_applied);
    end
  end

endmodule
