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
  integer j;
  integer spot;
  integer token;
  integer other;
  integer place;
  integer other_place;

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

`ifdef DP_INDUCTION
  // Probes of the datapath state, tied to its nets by the proof script
  localparam integer RSP_W = 2 + SCH_FAU_RID_W + SCH_FST_W + 2 + SCH_DATA_W;
  localparam integer POST_W = SCH_LINE_W + SCH_FAU_DP_ACK_ID_W + SCH_FAU_DP_WORDS + SCH_DATA_W;
  localparam integer ACK_W = 1 + SCH_FAU_DP_AK_W + 2 + SCH_FAU_RID_W + WAY_W + MOVE_ID_W +
      SCH_SLOTDATA_W + SCH_LINE_W;
  localparam integer FILL_W = WAY_W + SCH_FAU_DP_CODE_W;
  localparam integer ACK_USED_MAX = 12;
  localparam integer ACK_SLOTS = ACK_USED_MAX + 1;
  localparam integer RSP_DEPTH = SCH_FAU_DP_RSP_DEPTH;
  localparam integer POST_DEPTH = SCH_FAU_DP_POST_DEPTH;

  wire probe_dp_running;
  wire probe_commit_running;
  wire probe_p0_valid;
  wire probe_p0_beat;
  wire probe_p0_two;
  wire probe_p0_inject;
  wire [1:0] probe_p0_inject_kind;
  wire [MOVE_ID_W-1:0] probe_p0_move;
  wire [RQID_W-1:0] probe_p0_rqid;
  wire [1:0] probe_p0_src;
  wire [SCH_FAU_RID_W-1:0] probe_p0_rid;
  wire [SCH_UOP_W-1:0] probe_p0_op;
  wire probe_p0_pair;
  wire probe_p0_cur_last;
  wire probe_s1_valid;
  wire probe_s1_beat;
  wire probe_s1_last;
  wire probe_s1_inject;
  wire [1:0] probe_s1_inject_kind;
  wire [MOVE_ID_W-1:0] probe_s1_move;
  wire [RQID_W-1:0] probe_s1_rqid;
  wire [1:0] probe_s1_src;
  wire [SCH_FAU_RID_W-1:0] probe_s1_rid;
  wire [SCH_UOP_W-1:0] probe_s1_op;
  wire probe_s1_pair;
  wire probe_s2_beat;
  wire probe_s2_inject;
  wire [1:0] probe_s2_inject_kind;
  wire [SCH_UOP_W-1:0] probe_s2_op;
  wire probe_s3_last;
  wire probe_s3_rsp;
  wire probe_s3_post;
  wire [SCH_FAU_DP_AK_W-1:0] probe_s3_ack_kind;
  wire probe_s3_release;
  wire probe_s3_move_alloc;
  wire [MOVE_ID_W-1:0] probe_s3_move;
  wire [RQID_W-1:0] probe_s3_rqid;
  wire [1:0] probe_s3_src;
  wire [SCH_FAU_RID_W-1:0] probe_s3_rid;
  wire probe_a1_valid;
  wire [SCH_FAU_DP_ACK_ID_W-1:0] probe_a1_tag;
  wire [SCH_FAU_DP_ACKS-1:0] probe_ack_busy;
  wire [SCH_FAU_DP_ACK_ID_W-1:0] probe_ack_next;
  wire [ACK_W-1:0] probe_ack_rdata;
  wire [ACK_W-1:0] probe_ack0;
  wire [ACK_W-1:0] probe_ack1;
  wire [ACK_W-1:0] probe_ack2;
  wire [ACK_W-1:0] probe_ack3;
  wire [ACK_W-1:0] probe_ack4;
  wire [ACK_W-1:0] probe_ack5;
  wire [ACK_W-1:0] probe_ack6;
  wire [ACK_W-1:0] probe_ack7;
  wire [ACK_W-1:0] probe_ack8;
  wire [ACK_W-1:0] probe_ack9;
  wire [ACK_W-1:0] probe_ack10;
  wire [ACK_W-1:0] probe_ack11;
  wire [ACK_W-1:0] probe_ack12;
  wire [2:0] probe_rsp_rptr;
  wire [2:0] probe_rsp_wptr;
  wire [RSP_W-1:0] probe_rsp0;
  wire [RSP_W-1:0] probe_rsp1;
  wire [RSP_W-1:0] probe_rsp2;
  wire [RSP_W-1:0] probe_rsp3;
  wire [RSP_W-1:0] probe_rsp4;
  wire [RSP_W-1:0] probe_rsp5;
  wire [RSP_W-1:0] probe_rsp6;
  wire [2:0] probe_post_rptr;
  wire [2:0] probe_post_wptr;
  wire [POST_W-1:0] probe_post0;
  wire [POST_W-1:0] probe_post1;
  wire [POST_W-1:0] probe_post2;
  wire [POST_W-1:0] probe_post3;
  wire [POST_W-1:0] probe_post4;
  wire [POST_W-1:0] probe_post5;
  wire [POST_W-1:0] probe_post6;
  wire [1:0] probe_fq_count0;
  wire [1:0] probe_fq_count1;
  wire probe_fq_rptr0;
  wire probe_fq_rptr1;
  wire probe_fq_wptr0;
  wire probe_fq_wptr1;
  wire [FILL_W-1:0] probe_fq0_0;
  wire [FILL_W-1:0] probe_fq0_1;
  wire [FILL_W-1:0] probe_fq1_0;
  wire [FILL_W-1:0] probe_fq1_1;
  wire [MOVE_SLOTS-1:0] probe_mv_busy;
  wire [MOVE_SLOTS-1:0] probe_mv_pending;
  wire [1:0] probe_mv_src0;
  wire [1:0] probe_mv_src1;
  wire [SCH_FAU_RID_W-1:0] probe_mv_rid0;
  wire [SCH_FAU_RID_W-1:0] probe_mv_rid1;
  wire [RQID_W-1:0] probe_mv_rqid0;
  wire [RQID_W-1:0] probe_mv_rqid1;

  // Gather the probes into arrays
  wire [ACK_W-1:0] ack_entry[0:ACK_SLOTS-1];
  wire [RSP_W-1:0] rsp_entry[0:RSP_DEPTH-1];
  wire [POST_W-1:0] post_entry[0:POST_DEPTH-1];
  wire [1:0] mv_src[0:MOVE_SLOTS-1];
  wire [SCH_FAU_RID_W-1:0] mv_rid[0:MOVE_SLOTS-1];
  wire [RQID_W-1:0] mv_rqid[0:MOVE_SLOTS-1];

  assign ack_entry[0] = probe_ack0;
  assign ack_entry[1] = probe_ack1;
  assign ack_entry[2] = probe_ack2;
  assign ack_entry[3] = probe_ack3;
  assign ack_entry[4] = probe_ack4;
  assign ack_entry[5] = probe_ack5;
  assign ack_entry[6] = probe_ack6;
  assign ack_entry[7] = probe_ack7;
  assign ack_entry[8] = probe_ack8;
  assign ack_entry[9] = probe_ack9;
  assign ack_entry[10] = probe_ack10;
  assign ack_entry[11] = probe_ack11;
  assign ack_entry[12] = probe_ack12;
  assign rsp_entry[0] = probe_rsp0;
  assign rsp_entry[1] = probe_rsp1;
  assign rsp_entry[2] = probe_rsp2;
  assign rsp_entry[3] = probe_rsp3;
  assign rsp_entry[4] = probe_rsp4;
  assign rsp_entry[5] = probe_rsp5;
  assign rsp_entry[6] = probe_rsp6;
  assign post_entry[0] = probe_post0;
  assign post_entry[1] = probe_post1;
  assign post_entry[2] = probe_post2;
  assign post_entry[3] = probe_post3;
  assign post_entry[4] = probe_post4;
  assign post_entry[5] = probe_post5;
  assign post_entry[6] = probe_post6;
  assign mv_src[0] = probe_mv_src0;
  assign mv_src[1] = probe_mv_src1;
  assign mv_rid[0] = probe_mv_rid0;
  assign mv_rid[1] = probe_mv_rid1;
  assign mv_rqid[0] = probe_mv_rqid0;
  assign mv_rqid[1] = probe_mv_rqid1;

  // Field positions of the table and queue entries
  localparam integer ACK_KIND_LSB = ACK_W - 1 - SCH_FAU_DP_AK_W;
  localparam integer ACK_SRC_LSB = ACK_KIND_LSB - 2;
  localparam integer ACK_RID_LSB = ACK_SRC_LSB - SCH_FAU_RID_W;
  localparam integer ACK_WAY_LSB = ACK_RID_LSB - WAY_W;
  localparam integer ACK_MOVE_LSB = ACK_WAY_LSB - MOVE_ID_W;
  localparam integer RSP_SRC_LSB = RSP_W - 2;
  localparam integer RSP_RID_LSB = RSP_SRC_LSB - SCH_FAU_RID_W;
  localparam integer RSP_LAST_BIT = SCH_DATA_W;
  localparam integer POST_TAG_LSB = SCH_DATA_W + SCH_FAU_DP_WORDS;

  // A request's key, and the flag of a source or request ID out of range
`define DP_KEY(src, rid) {src, rid[1:0]}
`define DP_KEY_BAD(src, rid) ((src) == 2'd3 || (rid[SCH_FAU_RID_W-1:2] != 0))
`define DP_MOVING(kind) ((kind) != SCH_FAU_DP_AK_NORMAL && (kind) != SCH_FAU_DP_AK_WRBACK)
`define DP_TWO(inject, inject_kind, op, pair) ((inject) ? ((inject_kind) == SCH_FAU_DP_IK_REVERT) : \
    ((op) == SCH_UOP_READ2 || (op) == SCH_UOP_RD2 || ((op) == SCH_UOP_MOVE && (pair))))

  // Answer tokens in the order they leave: response register, response
  // queue, stage 3, stage 2, stage 1 and the issue register's two passes
  localparam integer SPOTS = 13;
  reg [SPOTS-1:0] tok_valid;
  reg [SPOTS-1:0] tok_last;
  reg [3:0] tok_key[0:SPOTS-1];
  reg tok_bad;
  reg [2:0] slot;
  reg [1:0] entry_src;
  reg [SCH_FAU_RID_W-1:0] entry_rid;

  wire s2_valid = sch_fau_dp_valid_s2;
  wire s3_valid = sch_fau_commit_valid_s3;
  wire p0_answers = probe_p0_valid && !probe_p0_inject && (probe_p0_op != SCH_UOP_WRBACK) &&
      (probe_p0_op != SCH_UOP_MOVE);
  wire s1_answers = probe_s1_valid && !probe_s1_inject && (probe_s1_op != SCH_UOP_WRBACK) &&
      (probe_s1_op != SCH_UOP_MOVE);
  wire s2_answers = s2_valid && !probe_s2_inject && (probe_s2_op != SCH_UOP_WRBACK) &&
      (probe_s2_op != SCH_UOP_MOVE);
  wire p0_moving = probe_p0_valid && !probe_p0_inject && (probe_p0_op == SCH_UOP_MOVE);
  wire s1_moving = probe_s1_valid && !probe_s1_inject && (probe_s1_op == SCH_UOP_MOVE) && probe_s1_last;
  wire s2_moving = s2_valid && !probe_s2_inject && (probe_s2_op == SCH_UOP_MOVE) && sch_fau_dp_last_s2;
  wire s3_moving = s3_valid && (probe_s3_release || probe_s3_move_alloc);
  wire s3_normal = s3_valid && probe_s3_post && (probe_s3_ack_kind == SCH_FAU_DP_AK_NORMAL);
  wire [3:0] p0_key = `DP_KEY(probe_p0_src, probe_p0_rid);
  wire [3:0] s1_key = `DP_KEY(probe_s1_src, probe_s1_rid);
  wire [3:0] s2_key = `DP_KEY(sch_fau_dp_src_s2, sch_fau_dp_rid_s2);
  wire [3:0] s3_key = `DP_KEY(probe_s3_src, probe_s3_rid);

  always @(*) begin
    tok_valid = 0;
    tok_last = 0;
    tok_bad = 1'b0;
    for (spot = 0; spot < SPOTS; spot = spot + 1) tok_key[spot] = 4'd0;
    tok_valid[0] = sch_fau_ursp_valid;
    tok_last[0] = sch_fau_ursp_last;
    tok_key[0] = ursp_key;
    for (spot = 0; spot < RSP_DEPTH; spot = spot + 1) begin
      slot = (probe_rsp_rptr + spot >= RSP_DEPTH) ? probe_rsp_rptr + spot - RSP_DEPTH : probe_rsp_rptr + spot;
      tok_valid[1+spot] = (spot < sch_fau_commit_rsp_count);
      tok_last[1+spot] = rsp_entry[slot][RSP_LAST_BIT];
      entry_src = rsp_entry[slot][RSP_SRC_LSB+:2];
      entry_rid = rsp_entry[slot][RSP_RID_LSB+:SCH_FAU_RID_W];
      tok_key[1+spot] = `DP_KEY(entry_src, entry_rid);
      if (tok_valid[1+spot] && `DP_KEY_BAD(entry_src, entry_rid)) tok_bad = 1'b1;
    end
    tok_valid[8] = s3_valid && probe_s3_rsp && !probe_s3_release;
    tok_last[8] = probe_s3_last;
    tok_key[8] = s3_key;
    tok_valid[9] = s2_answers;
    tok_last[9] = sch_fau_dp_last_s2;
    tok_key[9] = s2_key;
    tok_valid[10] = s1_answers;
    tok_last[10] = probe_s1_last;
    tok_key[10] = s1_key;
    tok_valid[11] = p0_answers;
    tok_last[11] = probe_p0_cur_last;
    tok_key[11] = p0_key;
    tok_valid[12] = p0_answers && probe_p0_two && !probe_p0_beat;
    tok_last[12] = 1'b1;
    tok_key[12] = p0_key;
  end

  // Count the tokens of each key, and the passes of each move context
  reg [3:0] answer_count[0:KEYS-1];
  reg [3:0] first_count[0:KEYS-1];
  reg [3:0] ack_count[0:KEYS-1];
  reg [2:0] move_count[0:KEYS-1];
  reg [4:0] step_count[0:MOVE_SLOTS-1];
  reg order_bad;
  reg ack_bad;
  reg move_bad;
  reg [3:0] spot_key;
  reg [1:0] spot_src;
  reg [SCH_FAU_DP_AK_W-1:0] spot_kind;
  reg [MOVE_ID_W-1:0] spot_move;
  reg [SCH_FAU_RID_W-1:0] spot_rid;

  always @(*) begin
    order_bad = 1'b0;
    ack_bad = 1'b0;
    move_bad = 1'b0;
    for (token = 0; token < KEYS; token = token + 1) begin
      answer_count[token] = 4'd0;
      first_count[token] = 4'd0;
      ack_count[token] = 4'd0;
      move_count[token] = 3'd0;
    end
    for (token = 0; token < MOVE_SLOTS; token = token + 1) step_count[token] = {4'd0, probe_mv_pending[token]};
    for (token = 0; token < SPOTS; token = token + 1) begin
      if (tok_valid[token]) begin
        answer_count[tok_key[token]] = answer_count[tok_key[token]] + 4'd1;
        if (!tok_last[token]) first_count[tok_key[token]] = first_count[tok_key[token]] + 4'd1;
      end
      for (other = token + 1; other < SPOTS; other = other + 1) begin
        if (tok_valid[token] && tok_valid[other] && tok_key[token] == tok_key[other] && tok_last[token] && !tok_last[other])
          order_bad = 1'b1;
      end
    end

    // Answers by write acknowledgment
    if (s3_normal) ack_count[s3_key] = ack_count[s3_key] + 4'd1;
    for (token = 0; token < ACK_SLOTS; token = token + 1) begin
      spot_src = ack_entry[token][ACK_SRC_LSB+:2];
      spot_rid = ack_entry[token][ACK_RID_LSB+:SCH_FAU_RID_W];
      spot_key = `DP_KEY(spot_src, spot_rid);
      if (probe_ack_busy[token] && ack_entry[token][ACK_KIND_LSB+:SCH_FAU_DP_AK_W] == SCH_FAU_DP_AK_NORMAL) begin
        ack_count[spot_key] = ack_count[spot_key] + 4'd1;
        if (`DP_KEY_BAD(spot_src, spot_rid)) ack_bad = 1'b1;
      end
      spot_kind = ack_entry[token][ACK_KIND_LSB+:SCH_FAU_DP_AK_W];
      spot_move = ack_entry[token][ACK_MOVE_LSB+:MOVE_ID_W];
      if (probe_ack_busy[token] && `DP_MOVING(spot_kind)) step_count[spot_move] = step_count[spot_move] + 5'd1;
    end

    // MOVE requests ahead of their release, and the steps of each context
    if (p0_moving) move_count[p0_key] = move_count[p0_key] + 3'd1;
    if (s1_moving) move_count[s1_key] = move_count[s1_key] + 3'd1;
    if (s2_moving) move_count[s2_key] = move_count[s2_key] + 3'd1;
    if (s3_moving) move_count[s3_key] = move_count[s3_key] + 3'd1;
    for (token = 0; token < MOVE_SLOTS; token = token + 1) begin
      if (probe_mv_busy[token]) begin
        move_count[`DP_KEY(mv_src[token], mv_rid[token])] = move_count[`DP_KEY(mv_src[token], mv_rid[token])] + 3'd1;
        if (`DP_KEY_BAD(mv_src[token], mv_rid[token])) move_bad = 1'b1;
      end
    end
    if (probe_p0_valid && probe_p0_inject) step_count[probe_p0_move] = step_count[probe_p0_move] + 5'd1;
    if (probe_s1_valid && probe_s1_inject && probe_s1_last)
      step_count[probe_s1_move] = step_count[probe_s1_move] + 5'd1;
    if (s2_valid && probe_s2_inject && sch_fau_dp_last_s2)
      step_count[sch_fau_dp_move_s2] = step_count[sch_fau_dp_move_s2] + 5'd1;
    if (s3_valid && probe_s3_post && `DP_MOVING(probe_s3_ack_kind) && !probe_s3_move_alloc)
      step_count[probe_s3_move] = step_count[probe_s3_move] + 5'd1;
  end

  // Write acknowledgment IDs in use: post queue, card memory and the acknowledgment stage
  localparam integer HOLDS = POST_DEPTH + MEM_SLOTS + 1;
  reg [HOLDS-1:0] hold_valid;
  reg [SCH_FAU_DP_ACK_ID_W-1:0] hold_tag[0:HOLDS-1];
  reg hold_bad;
  reg [2:0] post_slot;
  reg [6:0] hold_count;
  reg [6:0] busy_count;
  reg [SCH_FAU_DP_ACK_ID_W-1:0] first_free;
  reg [3:0] mem_count;
  reg [3:0] way_posts[0:LINES-1];
  reg [2:0] way_fills[0:LINES-1];

  always @(*) begin
    hold_bad = 1'b0;
    hold_count = 7'd0;
    mem_count = 4'd0;
    for (place = 0; place < POST_DEPTH; place = place + 1) begin
      post_slot = (probe_post_rptr + place >= POST_DEPTH) ? probe_post_rptr + place - POST_DEPTH : probe_post_rptr + place;
      hold_valid[place] = (place < sch_fau_commit_post_count);
      hold_tag[place] = post_entry[post_slot][POST_TAG_LSB+:SCH_FAU_DP_ACK_ID_W];
    end
    for (place = 0; place < MEM_SLOTS; place = place + 1) begin
      hold_valid[POST_DEPTH+place] = mem_busy[place];
      hold_tag[POST_DEPTH+place] = mem_tag[place];
      mem_count = mem_count + {3'd0, mem_busy[place]};
    end
    hold_valid[HOLDS-1] = probe_a1_valid;
    hold_tag[HOLDS-1] = probe_a1_tag;
    for (place = 0; place < HOLDS; place = place + 1) begin
      hold_count = hold_count + {6'd0, hold_valid[place]};
      if (hold_valid[place] && (hold_tag[place] >= ACK_SLOTS || !probe_ack_busy[hold_tag[place]])) hold_bad = 1'b1;
      for (other_place = place + 1; other_place < HOLDS; other_place = other_place + 1) begin
        if (hold_valid[place] && hold_valid[other_place] && hold_tag[place] == hold_tag[other_place]) hold_bad = 1'b1;
      end
    end
    busy_count = 7'd0;
    first_free = 0;
    for (place = SCH_FAU_DP_ACKS - 1; place >= 0; place = place - 1) begin
      busy_count = busy_count + {6'd0, probe_ack_busy[place]};
      if (!probe_ack_busy[place]) first_free = place[SCH_FAU_DP_ACK_ID_W-1:0];
    end

    // Posts and fills still open per way
    for (place = 0; place < LINES; place = place + 1) begin
      way_posts[place] = {3'd0, sch_fau_dp_wrack_valid && sch_fau_dp_wrack_way == place};
      way_fills[place] = {2'd0, sch_fau_dp_fill_done_valid && sch_fau_dp_fill_done_way == place};
    end
    for (place = 0; place < ACK_SLOTS; place = place + 1) begin
      if (probe_ack_busy[place])
        way_posts[ack_entry[place][ACK_WAY_LSB+:WAY_W]] = way_posts[ack_entry[place][ACK_WAY_LSB+:WAY_W]] + 4'd1;
    end
    if (probe_fq_count0 > 0)
      way_fills[probe_fq_rptr0 ? probe_fq0_1[FILL_W-1-:WAY_W] : probe_fq0_0[FILL_W-1-:WAY_W]] =
          way_fills[probe_fq_rptr0 ? probe_fq0_1[FILL_W-1-:WAY_W] : probe_fq0_0[FILL_W-1-:WAY_W]] + 3'd1;
    if (probe_fq_count0 > 1)
      way_fills[probe_fq_rptr0 ? probe_fq0_0[FILL_W-1-:WAY_W] : probe_fq0_1[FILL_W-1-:WAY_W]] =
          way_fills[probe_fq_rptr0 ? probe_fq0_0[FILL_W-1-:WAY_W] : probe_fq0_1[FILL_W-1-:WAY_W]] + 3'd1;
    if (probe_fq_count1 > 0)
      way_fills[probe_fq_rptr1 ? probe_fq1_1[FILL_W-1-:WAY_W] : probe_fq1_0[FILL_W-1-:WAY_W]] =
          way_fills[probe_fq_rptr1 ? probe_fq1_1[FILL_W-1-:WAY_W] : probe_fq1_0[FILL_W-1-:WAY_W]] + 3'd1;
    if (probe_fq_count1 > 1)
      way_fills[probe_fq_rptr1 ? probe_fq1_0[FILL_W-1-:WAY_W] : probe_fq1_1[FILL_W-1-:WAY_W]] =
          way_fills[probe_fq_rptr1 ? probe_fq1_0[FILL_W-1-:WAY_W] : probe_fq1_1[FILL_W-1-:WAY_W]] + 3'd1;
  end

  // Passes still to come, and MOVE requests that will take a context
  wire [2:0] p0_passes = !probe_p0_valid ? 3'd0 : (probe_p0_two && !probe_p0_beat) ? 3'd2 : 3'd1;
  wire [3:0] passes = {1'b0, p0_passes} + {3'd0, probe_s1_valid} + {3'd0, s2_valid} + {3'd0, s3_valid};
  wire [2:0] moves_coming = {2'd0, p0_moving} + {2'd0, s1_moving} + {2'd0, s2_moving} +
      {2'd0, s3_valid && probe_s3_move_alloc};
  wire release_now = sch_fau_dp_release_valid;

  // Helper invariants for the induction
  always @(posedge clk) begin
    if (rst_n) begin
      // Harness records
      assert (open[KEYS-1:12] == 0);
      for (k = 0; k < KEYS; k = k + 1) begin
        if (open[k] && beat[k]) assert (two[k]);
        if (open[k] && two[k]) assert (!move[k]);
        for (j = k + 1; j < KEYS; j = j + 1) begin
          if (open[k] && move[k] && !released[k] && open[j] && move[j] && !released[j])
            assert (move_rqid[k] != move_rqid[j]);
        end
      end
      assert (probe_dp_running == was_out && probe_commit_running == was_out);
      assert (sch_fau_exec_rid[SCH_FAU_RID_W-1:2] == 0);

      // Empty in the first cycle after reset
      if (!was_out) begin
        assert (open == 0 && !probe_p0_valid && !probe_s1_valid && !s2_valid && !s3_valid);
        assert (!sch_fau_ursp_valid && sch_fau_commit_rsp_count == 0 && sch_fau_commit_post_count == 0);
        assert (probe_ack_busy == 0 && !probe_a1_valid && mem_busy == 0 && probe_mv_busy == 0);
        assert (probe_mv_pending == 0 && !sch_fau_dp_release_valid && !sch_fau_dp_wrack_valid);
        assert (!sch_fau_dp_wrpost_valid && !sch_fau_dp_fill_done_valid);
        assert (probe_fq_count0 == 0 && probe_fq_count1 == 0);
      end

      // A first pass is followed by its second pass
      if (probe_s1_valid && !probe_s1_last) begin
        assert (probe_p0_valid && probe_p0_beat && probe_p0_inject == probe_s1_inject);
        assert (probe_p0_op == probe_s1_op && probe_p0_src == probe_s1_src && probe_p0_rid == probe_s1_rid);
        assert (probe_p0_move == probe_s1_move && probe_p0_rqid == probe_s1_rqid);
      end
      if (s2_valid && !sch_fau_dp_last_s2) begin
        if (probe_s1_valid) begin
          assert (probe_s1_last && probe_s1_inject == probe_s2_inject && probe_s1_op == probe_s2_op);
          assert (probe_s1_src == sch_fau_dp_src_s2 && probe_s1_rid == sch_fau_dp_rid_s2);
          assert (probe_s1_move == sch_fau_dp_move_s2 && probe_s1_rqid == sch_fau_dp_rqid_s2);
        end else begin
          assert (probe_p0_valid && probe_p0_beat && probe_p0_inject == probe_s2_inject);
          assert (probe_p0_op == probe_s2_op && probe_p0_src == sch_fau_dp_src_s2 && probe_p0_rid == sch_fau_dp_rid_s2);
          assert (probe_p0_move == sch_fau_dp_move_s2 && probe_p0_rqid == sch_fau_dp_rqid_s2);
        end
      end

      // Tokens of each key
      assert (!tok_bad && !ack_bad && !move_bad && !order_bad);
      if (sch_fau_ursp_valid) assert (!`DP_KEY_BAD(sch_fau_ursp_src, sch_fau_ursp_rid));
      if (s3_valid && (probe_s3_rsp || probe_s3_post && probe_s3_ack_kind == SCH_FAU_DP_AK_NORMAL ||
                       probe_s3_move_alloc || probe_s3_release))
        assert (!`DP_KEY_BAD(probe_s3_src, probe_s3_rid));
      for (k = 0; k < KEYS; k = k + 1) begin
        if (!open[k]) begin
          assert (answer_count[k] == 0 && ack_count[k] == 0 && move_count[k] == 0);
        end else if (two[k]) begin
          assert (answer_count[k] == (beat[k] ? 4'd1 : 4'd2) && first_count[k] == {3'd0, !beat[k]});
          assert (ack_count[k] == 0 && move_count[k] == 0);
        end else if (move[k]) begin
          assert (first_count[k] == 0);
          assert (ack_count[k] == 0);
          if (released[k] || (release_now && sch_fau_dp_release_rqid == move_rqid[k])) begin
            assert (answer_count[k] == 1 && move_count[k] == 0);
          end else begin
            assert (answer_count[k] == 0 && move_count[k] == 1);
          end
        end else begin
          assert (first_count[k] == 0 && move_count[k] == 0 && answer_count[k] + ack_count[k] == 1);
        end
      end

      // Issue register and pipeline passes
      if (probe_p0_valid) begin
        assert (probe_p0_two == `DP_TWO(probe_p0_inject, probe_p0_inject_kind, probe_p0_op, probe_p0_pair));
        assert (!probe_p0_beat || probe_p0_two);
        assert (probe_p0_cur_last == (!probe_p0_two || probe_p0_beat));
        if (!probe_p0_inject && probe_p0_op != SCH_UOP_WRBACK) begin
          assert (!`DP_KEY_BAD(probe_p0_src, probe_p0_rid) && open[p0_key]);
          assert (two[p0_key] == (probe_p0_op == SCH_UOP_READ2 || probe_p0_op == SCH_UOP_RD2));
          assert (move[p0_key] == (probe_p0_op == SCH_UOP_MOVE));
          if (p0_moving) assert (probe_p0_rqid == move_rqid[p0_key]);
        end
      end
      if (probe_s1_valid) begin
        if (`DP_TWO(probe_s1_inject, probe_s1_inject_kind, probe_s1_op, probe_s1_pair))
          assert (probe_s1_beat == probe_s1_last);
        else assert (!probe_s1_beat && probe_s1_last);
        if (!probe_s1_inject && probe_s1_op != SCH_UOP_WRBACK) begin
          assert (!`DP_KEY_BAD(probe_s1_src, probe_s1_rid) && open[s1_key]);
          assert (two[s1_key] == (probe_s1_op == SCH_UOP_READ2 || probe_s1_op == SCH_UOP_RD2));
          assert (move[s1_key] == (probe_s1_op == SCH_UOP_MOVE));
          if (s1_moving) assert (probe_s1_rqid == move_rqid[s1_key]);
        end
      end
      if (s2_valid) begin
        if (`DP_TWO(probe_s2_inject, probe_s2_inject_kind, probe_s2_op, sch_fau_dp_pair_s2))
          assert (probe_s2_beat == sch_fau_dp_last_s2);
        else assert (!probe_s2_beat && sch_fau_dp_last_s2);
        if (!probe_s2_inject && probe_s2_op != SCH_UOP_WRBACK) begin
          assert (!`DP_KEY_BAD(sch_fau_dp_src_s2, sch_fau_dp_rid_s2) && open[s2_key]);
          assert (two[s2_key] == (probe_s2_op == SCH_UOP_READ2 || probe_s2_op == SCH_UOP_RD2));
          assert (move[s2_key] == (probe_s2_op == SCH_UOP_MOVE));
          if (s2_moving) assert (sch_fau_dp_rqid_s2 == move_rqid[s2_key]);
        end
      end
      if (s3_valid) begin
        if (probe_s3_move_alloc) assert (probe_s3_post && probe_s3_ack_kind == SCH_FAU_DP_AK_COPY);
        if (probe_s3_post && probe_s3_ack_kind == SCH_FAU_DP_AK_COPY) assert (probe_s3_move_alloc);
        if (probe_s3_rsp) assert (!probe_s3_post);
        if (probe_s3_release) assert (probe_s3_rsp && probe_s3_last);
        if (s3_moving) assert (probe_s3_rqid == move_rqid[s3_key]);
      end else begin
        assert (!probe_s3_rsp && !probe_s3_post && !probe_s3_release && !probe_s3_move_alloc);
      end
      assert (sch_fau_dp_wrpost_valid == (s3_valid && probe_s3_post));
      if (sch_fau_dp_wrpost_valid) assert (sch_fau_dp_wrpost_way == sch_fau_commit_way_s3);

      // Move contexts
      for (k = 0; k < MOVE_SLOTS; k = k + 1) begin
        if (probe_mv_busy[k]) begin
          assert (step_count[k] == 1);
          assert (mv_rqid[k] == move_rqid[`DP_KEY(mv_src[k], mv_rid[k])]);
        end else begin
          assert (step_count[k] == 0);
        end
      end

      // Queues and credits
      assert (sch_fau_commit_rsp_count + passes <= RSP_DEPTH);
      assert (sch_fau_commit_post_count + passes <= POST_DEPTH);
      assert (probe_rsp_rptr < RSP_DEPTH);
      assert (probe_post_rptr < POST_DEPTH);
      assert (probe_rsp_wptr == ((probe_rsp_rptr + sch_fau_commit_rsp_count >= RSP_DEPTH) ?
          probe_rsp_rptr + sch_fau_commit_rsp_count - RSP_DEPTH : probe_rsp_rptr + sch_fau_commit_rsp_count));
      assert (probe_post_wptr == ((probe_post_rptr + sch_fau_commit_post_count >= POST_DEPTH) ?
          probe_post_rptr + sch_fau_commit_post_count - POST_DEPTH : probe_post_rptr + sch_fau_commit_post_count));
      assert ({1'b0, moves_coming} <= sch_fau_commit_move_free);

      // Acknowledgment table and card memory
      assert (!hold_bad);
      assert (hold_count == sch_fau_commit_ack_used && busy_count == sch_fau_commit_ack_used);
      assert (probe_ack_busy[SCH_FAU_DP_ACKS-1:ACK_SLOTS] == 0);
      assert (probe_ack_next == first_free);
      if (probe_a1_valid) begin
        for (k = 0; k < ACK_SLOTS; k = k + 1) begin
          if (probe_a1_tag == k)
            assert (probe_ack_rdata[ACK_W-1:ACK_MOVE_LSB] == ack_entry[k][ACK_W-1:ACK_MOVE_LSB]);
        end
      end
      assert (mem_tail == mem_head + mem_count[1:0]);
      for (k = 0; k < MEM_SLOTS; k = k + 1) begin
        assert (mem_busy[(mem_head+k)%MEM_SLOTS] == (k < mem_count));
      end

      // Posts and fills per way
      for (k = 0; k < LINES; k = k + 1) begin
        assert (posts_open[k] == {4'd0, way_posts[k]});
        assert (fills_open[k] == way_fills[k]);
      end
      assert (probe_fq_count0 <= 2 && probe_fq_count1 <= 2);
      assert (probe_fq_wptr0 == (probe_fq_rptr0 ^ probe_fq_count0[0]));
      assert (probe_fq_wptr1 == (probe_fq_rptr1 ^ probe_fq_count1[0]));
      if (probe_fq_count0 != 0) begin
        assert ((probe_fq_rptr0 ? probe_fq0_1[FILL_W-1] : probe_fq0_0[FILL_W-1]) == 1'b0);
      end
      if (probe_fq_count0 == 2) assert (probe_fq0_0[FILL_W-1] == 1'b0 && probe_fq0_1[FILL_W-1] == 1'b0);
      if (probe_fq_count1 != 0) begin
        assert ((probe_fq_rptr1 ? probe_fq1_1[FILL_W-1] : probe_fq1_0[FILL_W-1]) == 1'b1);
      end
      if (probe_fq_count1 == 2) assert (probe_fq1_0[FILL_W-1] == 1'b1 && probe_fq1_1[FILL_W-1] == 1'b1);
    end
  end

`endif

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
