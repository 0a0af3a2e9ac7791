// Bucket line compare
module sch_cmp_beat (
    input wire clk,
    input wire rst_n,

    input wire        sch_ctx_cmp_key_valid,
    input wire [ 6:0] sch_ctx_cmp_key_ctx,
    input wire [63:0] sch_cmp_key_low,

    input wire        sch_ctx_cmp_setup_valid,
    input wire [ 6:0] sch_ctx_cmp_setup_ctx,
    input wire        sch_ctx_cmp_setup_mode,
    input wire [15:0] sch_ctx_cmp_setup_tag,

    input  wire         sch_fau_cmp_rsp_valid,
    output reg          sch_cmp_fau_rsp_ready,
    input  wire [  6:0] sch_cmp_rsp_ctx,
    input  wire [  2:0] sch_fau_cmp_rsp_status,
    input  wire         sch_fau_cmp_rsp_last,
    input  wire [511:0] sch_fau_cmp_rsp_data,

    input  wire [ 4:0] sch_cmp_job_free_count,
    input  wire [ 3:0] sch_cmp_job_free_id,
    output wire        sch_cmp_jw_valid,
    output wire        sch_cmp_jw_alloc,
    output wire [ 3:0] sch_cmp_jw_job,
    output wire [ 6:0] sch_cmp_jw_ctx,
    output wire [ 2:0] sch_cmp_jw_status,
    output wire        sch_cmp_jw_free,
    output wire        sch_cmp_jw_free_bucket,
    output wire [ 2:0] sch_cmp_jw_free_slot,
    output wire [15:0] sch_cmp_jw_pending,
    output wire        sch_cmp_jw_last,

    output wire         sch_cmp_fl_push,
    output wire [524:0] sch_cmp_fl_data,
    input  wire [  2:0] sch_cmp_fl_count,

    output wire         sch_cmp_res_valid,
    output wire [284:0] sch_cmp_res_data,
    input  wire         sch_cmp_res_pop
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_cmp_defs.vh"

  integer index;

  // Per-context setup
  reg [SCH_CTXS-1:0] sch_cmp_setup_mode;
  reg [SCH_TAG_W-1:0] sch_cmp_setup_tag[0:SCH_CTXS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cmp_setup_mode <= {SCH_CTXS{SCH_MODE_INLINE}};
    end else if (sch_ctx_cmp_setup_valid) begin
      sch_cmp_setup_mode[sch_ctx_cmp_setup_ctx] <= sch_ctx_cmp_setup_mode;
    end
  end

  always @(posedge clk) begin
    if (sch_ctx_cmp_setup_valid) begin
      sch_cmp_setup_tag[sch_ctx_cmp_setup_ctx] <= sch_ctx_cmp_setup_tag;
    end
  end

  // Take a beat
  wire sch_cmp_fire_b0 = sch_fau_cmp_rsp_valid && sch_cmp_fau_rsp_ready;
  reg  sch_cmp_mid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cmp_mid <= 1'b0;
    end else if (sch_cmp_fire_b0) begin
      sch_cmp_mid <= !sch_fau_cmp_rsp_last;
    end
  end

  // Read the inline key of the context
  wire [63:0] sch_cmp_key_low_b1;

  sch_ram_1r1w #(
      .DEPTH(SCH_CTXS),
      .WIDTH(64)
  ) u_key_low (
      .clk  (clk),
      .ren  (sch_cmp_fire_b0),
      .raddr(sch_cmp_rsp_ctx),
      .rdata(sch_cmp_key_low_b1),
      .wen  (sch_ctx_cmp_key_valid),
      .waddr(sch_ctx_cmp_key_ctx),
      .wdata(sch_cmp_key_low)
  );

  // Stage 1 registers
  reg sch_cmp_valid_b1;
  reg sch_cmp_first_b1;
  reg sch_cmp_last_b1;
  reg [SCH_CTX_W-1:0] sch_cmp_ctx_b1;
  reg [SCH_FST_W-1:0] sch_cmp_status_b1;
  reg sch_cmp_mode_b1;
  reg [SCH_TAG_W-1:0] sch_cmp_tag_b1;
  reg [SCH_DATA_W-1:0] sch_cmp_data_b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cmp_valid_b1 <= 1'b0;
    end else begin
      sch_cmp_valid_b1 <= sch_cmp_fire_b0;
    end
  end

  always @(posedge clk) begin
    if (sch_cmp_fire_b0) begin
      sch_cmp_first_b1 <= !sch_cmp_mid;
      sch_cmp_last_b1 <= sch_fau_cmp_rsp_last;
      sch_cmp_ctx_b1 <= sch_cmp_rsp_ctx;
      sch_cmp_status_b1 <= sch_fau_cmp_rsp_status;
      sch_cmp_mode_b1 <= sch_cmp_setup_mode[sch_cmp_rsp_ctx];
      sch_cmp_tag_b1 <= sch_cmp_setup_tag[sch_cmp_rsp_ctx];
      sch_cmp_data_b1 <= sch_fau_cmp_rsp_data;
    end
  end

  // Compare every slot of the line
  reg [SCH_PTR_SLOTS-1:0] sch_cmp_match_b1;
  reg [SCH_PTR_SLOTS-1:0] sch_cmp_empty_b1;

  always @* begin
    sch_cmp_match_b1 = {SCH_PTR_SLOTS{1'b0}};
    sch_cmp_empty_b1 = {SCH_PTR_SLOTS{1'b0}};
    if (sch_cmp_mode_b1 == SCH_MODE_POINTER) begin
      for (index = 0; index < SCH_PTR_SLOTS; index = index + 1) begin
        sch_cmp_empty_b1[index] = (sch_cmp_data_b1[SCH_PTR_SLOT_W*index+:SCH_PTR_W] == {SCH_PTR_W{1'b0}});
        sch_cmp_match_b1[index] = !sch_cmp_empty_b1[index] &&
            (sch_cmp_data_b1[SCH_PTR_SLOT_W*index+SCH_PTR_TAG_LSB+:SCH_TAG_W] == sch_cmp_tag_b1);
      end
    end else begin
      for (index = 0; index < SCH_INL_SLOTS; index = index + 1) begin
        sch_cmp_empty_b1[index] = (sch_cmp_data_b1[SCH_INL_SLOT_W*index+:64] == 64'd0);
        sch_cmp_match_b1[index] = !sch_cmp_empty_b1[index] &&
            (sch_cmp_data_b1[SCH_INL_SLOT_W*index+:64] == sch_cmp_key_low_b1);
      end
    end

    // Ignore the data of a failed read
    if (sch_cmp_status_b1 != SCH_FST_OK) begin
      sch_cmp_match_b1 = {SCH_PTR_SLOTS{1'b0}};
      sch_cmp_empty_b1 = {SCH_PTR_SLOTS{1'b0}};
    end
  end

  // Stage 2 registers
  reg sch_cmp_valid_b2;
  reg sch_cmp_first_b2;
  reg sch_cmp_last_b2;
  reg [SCH_CTX_W-1:0] sch_cmp_ctx_b2;
  reg [SCH_FST_W-1:0] sch_cmp_status_b2;
  reg sch_cmp_mode_b2;
  reg [SCH_PTR_SLOTS-1:0] sch_cmp_match_b2;
  reg [SCH_PTR_SLOTS-1:0] sch_cmp_empty_b2;
  reg [SCH_DATA_W-1:0] sch_cmp_data_b2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cmp_valid_b2 <= 1'b0;
    end else begin
      sch_cmp_valid_b2 <= sch_cmp_valid_b1;
    end
  end

  always @(posedge clk) begin
    if (sch_cmp_valid_b1) begin
      sch_cmp_first_b2 <= sch_cmp_first_b1;
      sch_cmp_last_b2 <= sch_cmp_last_b1;
      sch_cmp_ctx_b2 <= sch_cmp_ctx_b1;
      sch_cmp_status_b2 <= sch_cmp_status_b1;
      sch_cmp_mode_b2 <= sch_cmp_mode_b1;
      sch_cmp_match_b2 <= sch_cmp_match_b1;
      sch_cmp_empty_b2 <= sch_cmp_empty_b1;
      sch_cmp_data_b2 <= sch_cmp_data_b1;
    end
  end

  // Pick the first two hits and the first free slot of the line
  reg sch_cmp_one_v;
  reg [SCH_SLOT_IDX_W-1:0] sch_cmp_one_slot;
  reg sch_cmp_two_v;
  reg [SCH_SLOT_IDX_W-1:0] sch_cmp_two_slot;
  reg sch_cmp_empty_v;
  reg [SCH_SLOT_IDX_W-1:0] sch_cmp_empty_slot;
  reg [SCH_PTR_SLOTS-1:0] sch_cmp_rest_b2;

  always @* begin
    sch_cmp_one_v = 1'b0;
    sch_cmp_one_slot = {SCH_SLOT_IDX_W{1'b0}};
    sch_cmp_empty_v = 1'b0;
    sch_cmp_empty_slot = {SCH_SLOT_IDX_W{1'b0}};
    for (index = SCH_PTR_SLOTS - 1; index >= 0; index = index - 1) begin
      if (sch_cmp_match_b2[index]) begin
        sch_cmp_one_v = 1'b1;
        sch_cmp_one_slot = index[SCH_SLOT_IDX_W-1:0];
      end
      if (sch_cmp_empty_b2[index]) begin
        sch_cmp_empty_v = 1'b1;
        sch_cmp_empty_slot = index[SCH_SLOT_IDX_W-1:0];
      end
    end

    sch_cmp_rest_b2 = sch_cmp_match_b2;
    sch_cmp_rest_b2[sch_cmp_one_slot] = 1'b0;
    sch_cmp_two_v = 1'b0;
    sch_cmp_two_slot = {SCH_SLOT_IDX_W{1'b0}};
    for (index = SCH_PTR_SLOTS - 1; index >= 0; index = index - 1) begin
      if (sch_cmp_rest_b2[index]) begin
        sch_cmp_two_v = 1'b1;
        sch_cmp_two_slot = index[SCH_SLOT_IDX_W-1:0];
      end
    end
  end

  // Slot contents, narrow slots in the low half
  wire sch_cmp_ptr_b2 = (sch_cmp_mode_b2 == SCH_MODE_POINTER);
  wire [SCH_SLOTDATA_W-1:0] sch_cmp_one_data = sch_cmp_ptr_b2 ?
      {64'd0, sch_cmp_data_b2[SCH_PTR_SLOT_W*sch_cmp_one_slot+:SCH_PTR_SLOT_W]} :
      sch_cmp_data_b2[SCH_INL_SLOT_W*sch_cmp_one_slot[1:0]+:SCH_INL_SLOT_W];
  wire [SCH_SLOTDATA_W-1:0] sch_cmp_two_data = sch_cmp_ptr_b2 ?
      {64'd0, sch_cmp_data_b2[SCH_PTR_SLOT_W*sch_cmp_two_slot+:SCH_PTR_SLOT_W]} :
      sch_cmp_data_b2[SCH_INL_SLOT_W*sch_cmp_two_slot[1:0]+:SCH_INL_SLOT_W];

  // First beat of a response, kept until its second beat
  reg sch_cmp_acc_hit_v;
  reg sch_cmp_acc_hit_bucket;
  reg [SCH_SLOT_IDX_W-1:0] sch_cmp_acc_hit_slot;
  reg [SCH_SLOTDATA_W-1:0] sch_cmp_acc_hit_data;
  reg sch_cmp_acc_dup_v;
  reg sch_cmp_acc_dup_bucket;
  reg [SCH_SLOT_IDX_W-1:0] sch_cmp_acc_dup_slot;
  reg [SCH_SLOTDATA_W-1:0] sch_cmp_acc_dup_data;
  reg sch_cmp_acc_free_v;
  reg sch_cmp_acc_free_bucket;
  reg [SCH_SLOT_IDX_W-1:0] sch_cmp_acc_free_slot;
  reg [SCH_FST_W-1:0] sch_cmp_acc_status;
  reg [SCH_CMP_JOB_W-1:0] sch_cmp_acc_job;

  // Merge the beat behind the earlier one, primary bucket first
  wire sch_cmp_bucket_b2 = !sch_cmp_first_b2;
  wire sch_cmp_base_hit = !sch_cmp_first_b2 && sch_cmp_acc_hit_v;
  wire sch_cmp_base_dup = !sch_cmp_first_b2 && sch_cmp_acc_dup_v;
  wire sch_cmp_base_free = !sch_cmp_first_b2 && sch_cmp_acc_free_v;
  wire sch_cmp_base_error = !sch_cmp_first_b2 && (sch_cmp_acc_status != SCH_FST_OK);

  wire sch_cmp_hit_v = sch_cmp_base_hit || sch_cmp_one_v;
  wire sch_cmp_hit_bucket = sch_cmp_base_hit ? sch_cmp_acc_hit_bucket : sch_cmp_bucket_b2;
  wire [SCH_SLOT_IDX_W-1:0] sch_cmp_hit_slot = sch_cmp_base_hit ? sch_cmp_acc_hit_slot :
      sch_cmp_one_slot;
  wire [SCH_SLOTDATA_W-1:0] sch_cmp_hit_data = sch_cmp_base_hit ? sch_cmp_acc_hit_data :
      sch_cmp_one_data;

  reg sch_cmp_dup_v;
  reg sch_cmp_dup_bucket;
  reg [SCH_SLOT_IDX_W-1:0] sch_cmp_dup_slot;
  reg [SCH_SLOTDATA_W-1:0] sch_cmp_dup_data;

  always @* begin
    if (sch_cmp_base_dup) begin
      sch_cmp_dup_v = 1'b1;
      sch_cmp_dup_bucket = sch_cmp_acc_dup_bucket;
      sch_cmp_dup_slot = sch_cmp_acc_dup_slot;
      sch_cmp_dup_data = sch_cmp_acc_dup_data;
    end else if (sch_cmp_base_hit) begin
      sch_cmp_dup_v = sch_cmp_one_v;
      sch_cmp_dup_bucket = sch_cmp_bucket_b2;
      sch_cmp_dup_slot = sch_cmp_one_slot;
      sch_cmp_dup_data = sch_cmp_one_data;
    end else begin
      sch_cmp_dup_v = sch_cmp_two_v;
      sch_cmp_dup_bucket = sch_cmp_bucket_b2;
      sch_cmp_dup_slot = sch_cmp_two_slot;
      sch_cmp_dup_data = sch_cmp_two_data;
    end
  end

  wire sch_cmp_free_v = sch_cmp_base_free || sch_cmp_empty_v;
  wire sch_cmp_free_bucket = sch_cmp_base_free ? sch_cmp_acc_free_bucket : sch_cmp_bucket_b2;
  wire [SCH_SLOT_IDX_W-1:0] sch_cmp_free_slot = sch_cmp_base_free ? sch_cmp_acc_free_slot :
      sch_cmp_empty_slot;
  wire [SCH_FST_W-1:0] sch_cmp_status = sch_cmp_base_error ? sch_cmp_acc_status : sch_cmp_status_b2;

  // Hand pointer lines to a compare job
  assign sch_cmp_jw_valid = sch_cmp_valid_b2 && sch_cmp_ptr_b2;
  assign sch_cmp_jw_alloc = sch_cmp_first_b2;
  assign sch_cmp_jw_job = sch_cmp_first_b2 ? sch_cmp_job_free_id : sch_cmp_acc_job;
  assign sch_cmp_jw_ctx = sch_cmp_ctx_b2;
  assign sch_cmp_jw_status = sch_cmp_status;
  assign sch_cmp_jw_free = sch_cmp_free_v;
  assign sch_cmp_jw_free_bucket = sch_cmp_free_bucket;
  assign sch_cmp_jw_free_slot = sch_cmp_free_slot;
  assign sch_cmp_jw_pending = sch_cmp_bucket_b2 ? {sch_cmp_match_b2, 8'd0} : {8'd0, sch_cmp_match_b2};
  assign sch_cmp_jw_last = sch_cmp_last_b2;

  // Queue the record fetches of the line
  assign sch_cmp_fl_push = sch_cmp_jw_valid && (|sch_cmp_match_b2);
  assign sch_cmp_fl_data = {sch_cmp_jw_job, sch_cmp_bucket_b2, sch_cmp_match_b2, sch_cmp_data_b2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cmp_acc_hit_v  <= 1'b0;
      sch_cmp_acc_dup_v  <= 1'b0;
      sch_cmp_acc_free_v <= 1'b0;
      sch_cmp_acc_status <= SCH_FST_OK;
      sch_cmp_acc_job    <= {SCH_CMP_JOB_W{1'b0}};
    end else if (sch_cmp_valid_b2 && !sch_cmp_last_b2) begin
      sch_cmp_acc_hit_v  <= sch_cmp_hit_v;
      sch_cmp_acc_dup_v  <= sch_cmp_dup_v;
      sch_cmp_acc_free_v <= sch_cmp_free_v;
      sch_cmp_acc_status <= sch_cmp_status;
      sch_cmp_acc_job    <= sch_cmp_jw_job;
    end
  end

  always @(posedge clk) begin
    if (sch_cmp_valid_b2 && !sch_cmp_last_b2) begin
      sch_cmp_acc_hit_bucket <= sch_cmp_hit_bucket;
      sch_cmp_acc_hit_slot <= sch_cmp_hit_slot;
      sch_cmp_acc_hit_data <= sch_cmp_hit_data;
      sch_cmp_acc_dup_bucket <= sch_cmp_dup_bucket;
      sch_cmp_acc_dup_slot <= sch_cmp_dup_slot;
      sch_cmp_acc_dup_data <= sch_cmp_dup_data;
      sch_cmp_acc_free_bucket <= sch_cmp_free_bucket;
      sch_cmp_acc_free_slot <= sch_cmp_free_slot;
    end
  end

  // Queue inline results
  wire sch_cmp_res_push = sch_cmp_valid_b2 && sch_cmp_last_b2 && !sch_cmp_ptr_b2;
  wire [SCH_CMP_RES_W-1:0] sch_cmp_res_push_data = {
    sch_cmp_ctx_b2,
    sch_cmp_status,
    sch_cmp_hit_v,
    sch_cmp_hit_bucket,
    sch_cmp_hit_slot,
    sch_cmp_hit_data,
    sch_cmp_dup_v,
    sch_cmp_dup_bucket,
    sch_cmp_dup_slot,
    sch_cmp_dup_data,
    sch_cmp_free_v,
    sch_cmp_free_bucket,
    sch_cmp_free_slot,
    {SCH_CMP_FP_W{1'b0}}
  };
  wire [SCH_CMP_RES_COUNT_W-1:0] sch_cmp_res_count;
  wire sch_cmp_res_full;

  sch_fifo #(
      .WIDTH  (SCH_CMP_RES_W),
      .DEPTH  (SCH_CMP_RES_DEPTH),
      .COUNT_W(SCH_CMP_RES_COUNT_W)
  ) u_results (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (sch_cmp_res_push),
      .push_data (sch_cmp_res_push_data),
      .pop       (sch_cmp_res_pop),
      .head_valid(sch_cmp_res_valid),
      .head_data (sch_cmp_res_data),
      .full      (sch_cmp_res_full),
      .count     (sch_cmp_res_count)
  );

  wire unused_ok = sch_cmp_res_full;

  // Accept a beat only with room for everything it can start. Ready is
  // registered, so the sums also cover the beat taken this cycle.
  wire sch_cmp_ptr_b1 = sch_cmp_valid_b1 && (sch_cmp_mode_b1 == SCH_MODE_POINTER);
  wire sch_cmp_ptr_v2 = sch_cmp_valid_b2 && sch_cmp_ptr_b2;
  wire [2:0] sch_cmp_in_flight = {2'd0, sch_cmp_valid_b1} + {2'd0, sch_cmp_valid_b2} +
      {2'd0, sch_cmp_fire_b0} + 3'd1;
  wire [2:0] sch_cmp_ptr_in_flight = {2'd0, sch_cmp_ptr_b1} + {2'd0, sch_cmp_ptr_v2} +
      {2'd0, sch_cmp_fire_b0} + 3'd1;
  wire [4:0] sch_cmp_res_need = {1'b0, sch_cmp_res_count} + {2'd0, sch_cmp_in_flight};
  wire [3:0] sch_cmp_fl_need = {1'b0, sch_cmp_fl_count} + {1'b0, sch_cmp_ptr_in_flight};
  wire sch_cmp_room = (sch_cmp_res_need <= SCH_CMP_RES_DEPTH[4:0]) &&
      (sch_cmp_fl_need <= SCH_CMP_FETCH_DEPTH[3:0]) &&
      (sch_cmp_job_free_count >= {2'd0, sch_cmp_ptr_in_flight});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cmp_fau_rsp_ready <= 1'b0;
    end else begin
      sch_cmp_fau_rsp_ready <= sch_cmp_room;
    end
  end

endmodule
