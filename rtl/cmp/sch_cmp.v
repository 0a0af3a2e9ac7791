// Bucket and record compare unit
module sch_cmp (
    input wire clk,
    input wire rst_n,

    // Key store and compare setup
    input wire         sch_ctx_cmp_key_valid,
    input wire [  6:0] sch_ctx_cmp_key_ctx,
    input wire [511:0] sch_ctx_cmp_key_key,
    input wire [  6:0] sch_ctx_cmp_key_keylen,
    input wire         sch_ctx_cmp_setup_valid,
    input wire [  6:0] sch_ctx_cmp_setup_ctx,
    input wire         sch_ctx_cmp_setup_mode,
    input wire [ 15:0] sch_ctx_cmp_setup_tag,
    input wire         sch_ctx_cmp_setup_stash,

    // Bucket and stash lines
    input  wire         sch_fau_cmp_rsp_valid,
    output wire         sch_cmp_fau_rsp_ready,
    input  wire [  7:0] sch_fau_cmp_rsp_tag,
    input  wire [  2:0] sch_fau_cmp_rsp_status,
    input  wire         sch_fau_cmp_rsp_applied,
    input  wire         sch_fau_cmp_rsp_last,
    input  wire [511:0] sch_fau_cmp_rsp_data,

    // Compare results
    output reg          sch_cmp_ctx_rsp_valid,
    input  wire         sch_ctx_cmp_rsp_ready,
    output reg  [  6:0] sch_cmp_ctx_rsp_ctx,
    output reg  [  2:0] sch_cmp_ctx_rsp_status,
    output reg          sch_cmp_ctx_rsp_hit,
    output reg          sch_cmp_ctx_rsp_hit_bucket,
    output reg  [  2:0] sch_cmp_ctx_rsp_hit_slot,
    output reg  [127:0] sch_cmp_ctx_rsp_hit_data,
    output reg          sch_cmp_ctx_rsp_dup,
    output reg          sch_cmp_ctx_rsp_dup_bucket,
    output reg  [  2:0] sch_cmp_ctx_rsp_dup_slot,
    output reg  [127:0] sch_cmp_ctx_rsp_dup_data,
    output reg          sch_cmp_ctx_rsp_free,
    output reg          sch_cmp_ctx_rsp_free_bucket,
    output reg  [  2:0] sch_cmp_ctx_rsp_free_slot,
    output reg  [  3:0] sch_cmp_ctx_rsp_fp,

    // Stash lines read for the directory rebuild, passed on whole
    output reg          sch_cmp_ctx_raw_valid,
    output reg  [  7:0] sch_cmp_ctx_raw_tag,
    output reg  [  2:0] sch_cmp_ctx_raw_status,
    output reg  [511:0] sch_cmp_ctx_raw_data,

    // Record fetch
    output wire         sch_cmp_mem_rd_valid,
    input  wire         sch_mem_cmp_rd_ready,
    output wire [ 41:0] sch_cmp_mem_rd_addr,
    output wire [  7:0] sch_cmp_mem_rd_tag,
    input  wire         sch_mem_cmp_rdrsp_valid,
    output wire         sch_cmp_mem_rdrsp_ready,
    input  wire [  7:0] sch_mem_cmp_rdrsp_tag,
    input  wire [511:0] sch_mem_cmp_rdrsp_data,
    input  wire [  1:0] sch_mem_cmp_rdrsp_err,

    // Error log
    output wire        sch_cmp_reg_err_valid,
    output wire [ 7:0] sch_cmp_reg_err_code,
    output wire [47:0] sch_cmp_reg_err_info
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_cmp_defs.vh"

  // The stash flag and the applied bit change nothing in a compare
  /* verilator lint_off UNUSEDSIGNAL */
  wire sch_cmp_unused = ^{sch_ctx_cmp_setup_stash, sch_fau_cmp_rsp_applied,
      sch_ctx_cmp_key_key[SCH_KEY_W-1:64]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Split off the raw reads, whose tag has the top bit set
  wire sch_cmp_raw = sch_fau_cmp_rsp_tag[SCH_ETAG_W-1];
  wire sch_cmp_line_valid = sch_fau_cmp_rsp_valid && !sch_cmp_raw;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cmp_ctx_raw_valid <= 1'b0;
    end else begin
      sch_cmp_ctx_raw_valid <= sch_fau_cmp_rsp_valid && sch_cmp_fau_rsp_ready && sch_cmp_raw;
    end
  end

  always @(posedge clk) begin
    if (sch_fau_cmp_rsp_valid && sch_cmp_raw) begin
      sch_cmp_ctx_raw_tag    <= sch_fau_cmp_rsp_tag;
      sch_cmp_ctx_raw_status <= sch_fau_cmp_rsp_status;
      sch_cmp_ctx_raw_data   <= sch_fau_cmp_rsp_data;
    end
  end

  // Internal streams
  wire [4:0] sch_cmp_job_free_count;
  wire [SCH_CMP_JOB_W-1:0] sch_cmp_job_free_id;
  wire sch_cmp_jw_valid;
  wire sch_cmp_jw_alloc;
  wire [SCH_CMP_JOB_W-1:0] sch_cmp_jw_job;
  wire [SCH_CTX_W-1:0] sch_cmp_jw_ctx;
  wire [SCH_FST_W-1:0] sch_cmp_jw_status;
  wire sch_cmp_jw_free;
  wire sch_cmp_jw_free_bucket;
  wire [SCH_SLOT_IDX_W-1:0] sch_cmp_jw_free_slot;
  wire [SCH_CMP_PAIR_SLOTS-1:0] sch_cmp_jw_pending;
  wire sch_cmp_jw_last;
  wire sch_cmp_fl_push;
  wire [SCH_CMP_FL_W-1:0] sch_cmp_fl_data;
  wire [SCH_CMP_FETCH_COUNT_W-1:0] sch_cmp_fl_count;
  wire sch_cmp_res_valid;
  wire [SCH_CMP_RES_W-1:0] sch_cmp_res_data;
  wire sch_cmp_res_pop;
  wire [SCH_CMP_JOBS*SCH_CTX_W-1:0] sch_cmp_job_ctx_flat;
  wire sch_cmp_ru_valid;
  wire [SCH_CMP_JOB_W-1:0] sch_cmp_ru_job;
  wire [SCH_CMP_PAIR_IDX_W-1:0] sch_cmp_ru_index;
  wire sch_cmp_ru_match;
  wire [SCH_MEM_ERR_W-1:0] sch_cmp_ru_err;
  wire [SCH_PTR_SLOT_W-1:0] sch_cmp_ru_slot;
  wire sch_cmp_done_valid;
  wire [SCH_CMP_RES_W-1:0] sch_cmp_done_data;
  wire sch_cmp_done_take;
  wire sch_cmp_slot_wen;
  wire [SCH_MEM_TAG_W-1:0] sch_cmp_slot_waddr;
  wire [SCH_PTR_SLOT_W-1:0] sch_cmp_slot_wdata;
  wire sch_cmp_slot_ren;
  wire [SCH_MEM_TAG_W-1:0] sch_cmp_slot_raddr;
  wire [SCH_PTR_SLOT_W-1:0] sch_cmp_slot_rdata;

  // Line compare
  sch_cmp_beat u_beat (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sch_ctx_cmp_key_valid  (sch_ctx_cmp_key_valid),
      .sch_ctx_cmp_key_ctx    (sch_ctx_cmp_key_ctx),
      .sch_cmp_key_low        (sch_ctx_cmp_key_key[63:0]),
      .sch_ctx_cmp_setup_valid(sch_ctx_cmp_setup_valid),
      .sch_ctx_cmp_setup_ctx  (sch_ctx_cmp_setup_ctx),
      .sch_ctx_cmp_setup_mode (sch_ctx_cmp_setup_mode),
      .sch_ctx_cmp_setup_tag  (sch_ctx_cmp_setup_tag),
      .sch_fau_cmp_rsp_valid  (sch_cmp_line_valid),
      .sch_cmp_fau_rsp_ready  (sch_cmp_fau_rsp_ready),
      .sch_cmp_rsp_ctx        (sch_fau_cmp_rsp_tag[SCH_CTX_W-1:0]),
      .sch_fau_cmp_rsp_status (sch_fau_cmp_rsp_status),
      .sch_fau_cmp_rsp_last   (sch_fau_cmp_rsp_last),
      .sch_fau_cmp_rsp_data   (sch_fau_cmp_rsp_data),
      .sch_cmp_job_free_count (sch_cmp_job_free_count),
      .sch_cmp_job_free_id    (sch_cmp_job_free_id),
      .sch_cmp_jw_valid       (sch_cmp_jw_valid),
      .sch_cmp_jw_alloc       (sch_cmp_jw_alloc),
      .sch_cmp_jw_job         (sch_cmp_jw_job),
      .sch_cmp_jw_ctx         (sch_cmp_jw_ctx),
      .sch_cmp_jw_status      (sch_cmp_jw_status),
      .sch_cmp_jw_free        (sch_cmp_jw_free),
      .sch_cmp_jw_free_bucket (sch_cmp_jw_free_bucket),
      .sch_cmp_jw_free_slot   (sch_cmp_jw_free_slot),
      .sch_cmp_jw_pending     (sch_cmp_jw_pending),
      .sch_cmp_jw_last        (sch_cmp_jw_last),
      .sch_cmp_fl_push        (sch_cmp_fl_push),
      .sch_cmp_fl_data        (sch_cmp_fl_data),
      .sch_cmp_fl_count       (sch_cmp_fl_count),
      .sch_cmp_res_valid      (sch_cmp_res_valid),
      .sch_cmp_res_data       (sch_cmp_res_data),
      .sch_cmp_res_pop        (sch_cmp_res_pop)
  );

  // Pointer jobs
  sch_cmp_jobs u_jobs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sch_cmp_job_free_count(sch_cmp_job_free_count),
      .sch_cmp_job_free_id   (sch_cmp_job_free_id),
      .sch_cmp_jw_valid      (sch_cmp_jw_valid),
      .sch_cmp_jw_alloc      (sch_cmp_jw_alloc),
      .sch_cmp_jw_job        (sch_cmp_jw_job),
      .sch_cmp_jw_ctx        (sch_cmp_jw_ctx),
      .sch_cmp_jw_status     (sch_cmp_jw_status),
      .sch_cmp_jw_free       (sch_cmp_jw_free),
      .sch_cmp_jw_free_bucket(sch_cmp_jw_free_bucket),
      .sch_cmp_jw_free_slot  (sch_cmp_jw_free_slot),
      .sch_cmp_jw_pending    (sch_cmp_jw_pending),
      .sch_cmp_jw_last       (sch_cmp_jw_last),
      .sch_cmp_job_ctx_flat  (sch_cmp_job_ctx_flat),
      .sch_cmp_ru_valid      (sch_cmp_ru_valid),
      .sch_cmp_ru_job        (sch_cmp_ru_job),
      .sch_cmp_ru_index      (sch_cmp_ru_index),
      .sch_cmp_ru_match      (sch_cmp_ru_match),
      .sch_cmp_ru_err        (sch_cmp_ru_err),
      .sch_cmp_ru_slot       (sch_cmp_ru_slot),
      .sch_cmp_done_valid    (sch_cmp_done_valid),
      .sch_cmp_done_data     (sch_cmp_done_data),
      .sch_cmp_done_take     (sch_cmp_done_take)
  );

  // Record fetches
  sch_cmp_fetch u_fetch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sch_cmp_fl_push     (sch_cmp_fl_push),
      .sch_cmp_fl_data     (sch_cmp_fl_data),
      .sch_cmp_fl_count    (sch_cmp_fl_count),
      .sch_cmp_mem_rd_valid(sch_cmp_mem_rd_valid),
      .sch_mem_cmp_rd_ready(sch_mem_cmp_rd_ready),
      .sch_cmp_mem_rd_addr (sch_cmp_mem_rd_addr),
      .sch_cmp_mem_rd_tag  (sch_cmp_mem_rd_tag),
      .sch_cmp_slot_wen    (sch_cmp_slot_wen),
      .sch_cmp_slot_waddr  (sch_cmp_slot_waddr),
      .sch_cmp_slot_wdata  (sch_cmp_slot_wdata)
  );

  // Slot of each fetch in flight, by fetch tag
  sch_ram_1r1w #(
      .DEPTH(SCH_CMP_JOBS * SCH_CMP_PAIR_SLOTS),
      .WIDTH(SCH_PTR_SLOT_W)
  ) u_slots (
      .clk  (clk),
      .ren  (sch_cmp_slot_ren),
      .raddr(sch_cmp_slot_raddr),
      .rdata(sch_cmp_slot_rdata),
      .wen  (sch_cmp_slot_wen),
      .waddr(sch_cmp_slot_waddr),
      .wdata(sch_cmp_slot_wdata)
  );

  // Record compare
  sch_cmp_rec u_rec (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sch_ctx_cmp_key_valid  (sch_ctx_cmp_key_valid),
      .sch_ctx_cmp_key_ctx    (sch_ctx_cmp_key_ctx),
      .sch_ctx_cmp_key_key    (sch_ctx_cmp_key_key),
      .sch_ctx_cmp_key_keylen (sch_ctx_cmp_key_keylen),
      .sch_mem_cmp_rdrsp_valid(sch_mem_cmp_rdrsp_valid),
      .sch_cmp_mem_rdrsp_ready(sch_cmp_mem_rdrsp_ready),
      .sch_mem_cmp_rdrsp_tag  (sch_mem_cmp_rdrsp_tag),
      .sch_mem_cmp_rdrsp_data (sch_mem_cmp_rdrsp_data),
      .sch_mem_cmp_rdrsp_err  (sch_mem_cmp_rdrsp_err),
      .sch_cmp_job_ctx_flat   (sch_cmp_job_ctx_flat),
      .sch_cmp_slot_ren       (sch_cmp_slot_ren),
      .sch_cmp_slot_raddr     (sch_cmp_slot_raddr),
      .sch_cmp_slot_rdata     (sch_cmp_slot_rdata),
      .sch_cmp_ru_valid       (sch_cmp_ru_valid),
      .sch_cmp_ru_job         (sch_cmp_ru_job),
      .sch_cmp_ru_index       (sch_cmp_ru_index),
      .sch_cmp_ru_match       (sch_cmp_ru_match),
      .sch_cmp_ru_err         (sch_cmp_ru_err),
      .sch_cmp_ru_slot        (sch_cmp_ru_slot),
      .sch_cmp_reg_err_valid  (sch_cmp_reg_err_valid),
      .sch_cmp_reg_err_code   (sch_cmp_reg_err_code),
      .sch_cmp_reg_err_info   (sch_cmp_reg_err_info)
  );

  // Alternate between inline results and finished jobs when both wait
  reg sch_cmp_prefer_job;
  wire sch_cmp_out_free = !sch_cmp_ctx_rsp_valid || sch_ctx_cmp_rsp_ready;
  wire sch_cmp_take_job = sch_cmp_done_valid && (!sch_cmp_res_valid || sch_cmp_prefer_job);
  wire sch_cmp_load = sch_cmp_out_free && (sch_cmp_res_valid || sch_cmp_done_valid);
  wire [SCH_CMP_RES_W-1:0] sch_cmp_out_data = sch_cmp_take_job ? sch_cmp_done_data :
      sch_cmp_res_data;

  assign sch_cmp_res_pop   = sch_cmp_load && !sch_cmp_take_job;
  assign sch_cmp_done_take = sch_cmp_load && sch_cmp_take_job;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cmp_ctx_rsp_valid <= 1'b0;
      sch_cmp_prefer_job <= 1'b0;
    end else begin
      if (sch_cmp_load) begin
        sch_cmp_ctx_rsp_valid <= 1'b1;
        sch_cmp_prefer_job <= !sch_cmp_take_job;
      end else if (sch_ctx_cmp_rsp_ready) begin
        sch_cmp_ctx_rsp_valid <= 1'b0;
      end
    end
  end

  // Result fields; valid qualifies them
  always @(posedge clk) begin
    if (sch_cmp_load) begin
      sch_cmp_ctx_rsp_ctx <= sch_cmp_out_data[SCH_CMP_RES_CTX_LSB+:SCH_CTX_W];
      sch_cmp_ctx_rsp_status <= sch_cmp_out_data[SCH_CMP_RES_STATUS_LSB+:SCH_FST_W];
      sch_cmp_ctx_rsp_hit <= sch_cmp_out_data[SCH_CMP_RES_HIT_BIT];
      sch_cmp_ctx_rsp_hit_bucket <= sch_cmp_out_data[SCH_CMP_RES_HIT_BUCKET_BIT];
      sch_cmp_ctx_rsp_hit_slot <= sch_cmp_out_data[SCH_CMP_RES_HIT_SLOT_LSB+:SCH_SLOT_IDX_W];
      sch_cmp_ctx_rsp_hit_data <= sch_cmp_out_data[SCH_CMP_RES_HIT_DATA_LSB+:SCH_SLOTDATA_W];
      sch_cmp_ctx_rsp_dup <= sch_cmp_out_data[SCH_CMP_RES_DUP_BIT];
      sch_cmp_ctx_rsp_dup_bucket <= sch_cmp_out_data[SCH_CMP_RES_DUP_BUCKET_BIT];
      sch_cmp_ctx_rsp_dup_slot <= sch_cmp_out_data[SCH_CMP_RES_DUP_SLOT_LSB+:SCH_SLOT_IDX_W];
      sch_cmp_ctx_rsp_dup_data <= sch_cmp_out_data[SCH_CMP_RES_DUP_DATA_LSB+:SCH_SLOTDATA_W];
      sch_cmp_ctx_rsp_free <= sch_cmp_out_data[SCH_CMP_RES_FREE_BIT];
      sch_cmp_ctx_rsp_free_bucket <= sch_cmp_out_data[SCH_CMP_RES_FREE_BUCKET_BIT];
      sch_cmp_ctx_rsp_free_slot <= sch_cmp_out_data[SCH_CMP_RES_FREE_SLOT_LSB+:SCH_SLOT_IDX_W];
      sch_cmp_ctx_rsp_fp <= sch_cmp_out_data[SCH_CMP_RES_FP_LSB+:SCH_CMP_FP_W];
    end
  end

endmodule
