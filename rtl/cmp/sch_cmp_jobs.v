// Pointer compare jobs
module sch_cmp_jobs (
    input wire clk,
    input wire rst_n,

    output reg  [ 4:0] sch_cmp_job_free_count,
    output reg  [ 3:0] sch_cmp_job_free_id,
    input  wire        sch_cmp_jw_valid,
    input  wire        sch_cmp_jw_alloc,
    input  wire [ 3:0] sch_cmp_jw_job,
    input  wire [ 6:0] sch_cmp_jw_ctx,
    input  wire [ 2:0] sch_cmp_jw_status,
    input  wire        sch_cmp_jw_free,
    input  wire        sch_cmp_jw_free_bucket,
    input  wire [ 2:0] sch_cmp_jw_free_slot,
    input  wire [15:0] sch_cmp_jw_pending,
    input  wire        sch_cmp_jw_last,

    output wire [111:0] sch_cmp_job_ctx_flat,

    input wire        sch_cmp_ru_valid,
    input wire [ 3:0] sch_cmp_ru_job,
    input wire [ 3:0] sch_cmp_ru_index,
    input wire        sch_cmp_ru_match,
    input wire [ 1:0] sch_cmp_ru_err,
    input wire [63:0] sch_cmp_ru_slot,

    output wire         sch_cmp_done_valid,
    output wire [284:0] sch_cmp_done_data,
    input  wire         sch_cmp_done_take
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_cmp_defs.vh"

  integer index;

  // Job state
  reg [SCH_CMP_JOBS-1:0] sch_cmp_valid;
  reg [SCH_CMP_JOBS-1:0] sch_cmp_last;
  reg [SCH_CMP_PAIR_SLOTS-1:0] sch_cmp_pending[0:SCH_CMP_JOBS-1];
  reg [SCH_CTX_W-1:0] sch_cmp_ctx[0:SCH_CMP_JOBS-1];
  reg [SCH_FST_W-1:0] sch_cmp_status[0:SCH_CMP_JOBS-1];
  reg [SCH_FST_W-1:0] sch_cmp_rec_status[0:SCH_CMP_JOBS-1];
  reg [SCH_CMP_JOBS-1:0] sch_cmp_free;
  reg [SCH_CMP_JOBS-1:0] sch_cmp_free_bucket;
  reg [SCH_SLOT_IDX_W-1:0] sch_cmp_free_slot[0:SCH_CMP_JOBS-1];
  reg [SCH_CMP_JOBS-1:0] sch_cmp_hit;
  reg [SCH_CMP_PAIR_IDX_W-1:0] sch_cmp_hit_index[0:SCH_CMP_JOBS-1];
  reg [SCH_PTR_SLOT_W-1:0] sch_cmp_hit_data[0:SCH_CMP_JOBS-1];
  reg [SCH_CMP_JOBS-1:0] sch_cmp_dup;
  reg [SCH_CMP_PAIR_IDX_W-1:0] sch_cmp_dup_index[0:SCH_CMP_JOBS-1];
  reg [SCH_PTR_SLOT_W-1:0] sch_cmp_dup_data[0:SCH_CMP_JOBS-1];
  reg [SCH_CMP_FP_W-1:0] sch_cmp_fp[0:SCH_CMP_JOBS-1];

  genvar job;
  generate
    for (job = 0; job < SCH_CMP_JOBS; job = job + 1) begin : g_ctx
      assign sch_cmp_job_ctx_flat[SCH_CTX_W*job+:SCH_CTX_W] = sch_cmp_ctx[job];
    end
  endgenerate

  // Count the free jobs and find the lowest
  always @* begin
    sch_cmp_job_free_count = 5'd0;
    sch_cmp_job_free_id = {SCH_CMP_JOB_W{1'b0}};
    for (index = SCH_CMP_JOBS - 1; index >= 0; index = index - 1) begin
      if (!sch_cmp_valid[index]) begin
        sch_cmp_job_free_count = sch_cmp_job_free_count + 5'd1;
        sch_cmp_job_free_id = index[SCH_CMP_JOB_W-1:0];
      end
    end
  end

  // Record results: where a match ranks among the hits
  wire [SCH_CMP_JOB_W-1:0] sch_cmp_rj = sch_cmp_ru_job;
  wire sch_cmp_ru_ok = (sch_cmp_ru_err == SCH_MEM_OK);
  wire sch_cmp_ru_first = !sch_cmp_hit[sch_cmp_rj] ||
      (sch_cmp_ru_index < sch_cmp_hit_index[sch_cmp_rj]);
  wire sch_cmp_ru_second = !sch_cmp_dup[sch_cmp_rj] ||
      (sch_cmp_ru_index < sch_cmp_dup_index[sch_cmp_rj]);
  wire [SCH_FST_W-1:0] sch_cmp_ru_status = (sch_cmp_ru_err == SCH_MEM_POISON) ? SCH_FST_POISONED :
      SCH_FST_MEM_ERROR;
  wire [SCH_CMP_PAIR_SLOTS-1:0] sch_cmp_ru_clear = {{(SCH_CMP_PAIR_SLOTS - 1) {1'b0}}, 1'b1} <<
      sch_cmp_ru_index;

  // Pending changes of every job
  reg [SCH_CMP_PAIR_SLOTS-1:0] sch_cmp_set_mask[0:SCH_CMP_JOBS-1];
  reg [SCH_CMP_PAIR_SLOTS-1:0] sch_cmp_clear_mask[0:SCH_CMP_JOBS-1];

  always @* begin
    for (index = 0; index < SCH_CMP_JOBS; index = index + 1) begin
      sch_cmp_set_mask[index]   = {SCH_CMP_PAIR_SLOTS{1'b0}};
      sch_cmp_clear_mask[index] = {SCH_CMP_PAIR_SLOTS{1'b0}};
    end
    if (sch_cmp_jw_valid) begin
      sch_cmp_set_mask[sch_cmp_jw_job] = sch_cmp_jw_pending;
    end
    if (sch_cmp_ru_valid) begin
      sch_cmp_clear_mask[sch_cmp_rj] = sch_cmp_ru_clear;
    end
  end

  // Pick a finished job, starting above the last one handed out
  reg [ SCH_CMP_JOBS-1:0] sch_cmp_ready_jobs;
  reg [SCH_CMP_JOB_W-1:0] sch_cmp_pick;
  reg [SCH_CMP_JOB_W-1:0] sch_cmp_last_pick;
  reg                     sch_cmp_upper_any;
  reg [SCH_CMP_JOB_W-1:0] sch_cmp_upper_pick;
  reg [SCH_CMP_JOB_W-1:0] sch_cmp_lower_pick;

  always @* begin
    sch_cmp_upper_any  = 1'b0;
    sch_cmp_upper_pick = {SCH_CMP_JOB_W{1'b0}};
    sch_cmp_lower_pick = {SCH_CMP_JOB_W{1'b0}};
    for (index = SCH_CMP_JOBS - 1; index >= 0; index = index - 1) begin
      sch_cmp_ready_jobs[index] = sch_cmp_valid[index] && sch_cmp_last[index] &&
          (sch_cmp_pending[index] == {SCH_CMP_PAIR_SLOTS{1'b0}});
      if (sch_cmp_ready_jobs[index]) begin
        sch_cmp_lower_pick = index[SCH_CMP_JOB_W-1:0];
        if (index[SCH_CMP_JOB_W-1:0] > sch_cmp_last_pick) begin
          sch_cmp_upper_any  = 1'b1;
          sch_cmp_upper_pick = index[SCH_CMP_JOB_W-1:0];
        end
      end
    end
    sch_cmp_pick = sch_cmp_upper_any ? sch_cmp_upper_pick : sch_cmp_lower_pick;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cmp_last_pick <= {SCH_CMP_JOB_W{1'b1}};
    end else if (sch_cmp_done_take) begin
      sch_cmp_last_pick <= sch_cmp_pick;
    end
  end

  // Control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cmp_valid <= {SCH_CMP_JOBS{1'b0}};
      sch_cmp_last  <= {SCH_CMP_JOBS{1'b0}};
      sch_cmp_free  <= {SCH_CMP_JOBS{1'b0}};
      sch_cmp_hit   <= {SCH_CMP_JOBS{1'b0}};
      sch_cmp_dup   <= {SCH_CMP_JOBS{1'b0}};
      for (index = 0; index < SCH_CMP_JOBS; index = index + 1) begin
        sch_cmp_pending[index] <= {SCH_CMP_PAIR_SLOTS{1'b0}};
        sch_cmp_status[index] <= SCH_FST_OK;
        sch_cmp_rec_status[index] <= SCH_FST_OK;
        sch_cmp_fp[index] <= {SCH_CMP_FP_W{1'b0}};
      end
    end else begin
      // Retire the job whose result was taken
      if (sch_cmp_done_take) begin
        sch_cmp_valid[sch_cmp_pick] <= 1'b0;
      end

      // Apply a line of the pair
      if (sch_cmp_jw_valid) begin
        sch_cmp_valid[sch_cmp_jw_job]  <= 1'b1;
        sch_cmp_last[sch_cmp_jw_job]   <= sch_cmp_jw_last;
        sch_cmp_status[sch_cmp_jw_job] <= sch_cmp_jw_status;
        sch_cmp_free[sch_cmp_jw_job]   <= sch_cmp_jw_free;
        if (sch_cmp_jw_alloc) begin
          sch_cmp_hit[sch_cmp_jw_job] <= 1'b0;
          sch_cmp_dup[sch_cmp_jw_job] <= 1'b0;
          sch_cmp_rec_status[sch_cmp_jw_job] <= SCH_FST_OK;
          sch_cmp_fp[sch_cmp_jw_job] <= {SCH_CMP_FP_W{1'b0}};
        end
      end

      // Set new fetches and clear the returned one. A line and a record of
      // the same job can land together, on different slots.
      for (index = 0; index < SCH_CMP_JOBS; index = index + 1) begin
        sch_cmp_pending[index] <= (sch_cmp_pending[index] & ~sch_cmp_clear_mask[index]) |
            sch_cmp_set_mask[index];
      end

      // Rank a matching record, or count a false positive
      if (sch_cmp_ru_valid) begin
        if (!sch_cmp_ru_ok) begin
          if (sch_cmp_rec_status[sch_cmp_rj] == SCH_FST_OK) begin
            sch_cmp_rec_status[sch_cmp_rj] <= sch_cmp_ru_status;
          end
        end else if (sch_cmp_ru_match) begin
          if (sch_cmp_ru_first) begin
            sch_cmp_hit[sch_cmp_rj] <= 1'b1;
            sch_cmp_dup[sch_cmp_rj] <= sch_cmp_hit[sch_cmp_rj];
          end else if (sch_cmp_ru_second) begin
            sch_cmp_dup[sch_cmp_rj] <= 1'b1;
          end
        end else if (sch_cmp_fp[sch_cmp_rj] != {SCH_CMP_FP_W{1'b1}}) begin
          sch_cmp_fp[sch_cmp_rj] <= sch_cmp_fp[sch_cmp_rj] + 1'b1;
        end
      end
    end
  end

  // Job data, qualified by the control state
  always @(posedge clk) begin
    if (sch_cmp_jw_valid) begin
      sch_cmp_free_bucket[sch_cmp_jw_job] <= sch_cmp_jw_free_bucket;
      sch_cmp_free_slot[sch_cmp_jw_job]   <= sch_cmp_jw_free_slot;
      if (sch_cmp_jw_alloc) begin
        sch_cmp_ctx[sch_cmp_jw_job] <= sch_cmp_jw_ctx;
      end
    end
    if (sch_cmp_ru_valid && sch_cmp_ru_ok && sch_cmp_ru_match) begin
      if (sch_cmp_ru_first) begin
        sch_cmp_hit_index[sch_cmp_rj] <= sch_cmp_ru_index;
        sch_cmp_hit_data[sch_cmp_rj]  <= sch_cmp_ru_slot;
        sch_cmp_dup_index[sch_cmp_rj] <= sch_cmp_hit_index[sch_cmp_rj];
        sch_cmp_dup_data[sch_cmp_rj]  <= sch_cmp_hit_data[sch_cmp_rj];
      end else if (sch_cmp_ru_second) begin
        sch_cmp_dup_index[sch_cmp_rj] <= sch_cmp_ru_index;
        sch_cmp_dup_data[sch_cmp_rj]  <= sch_cmp_ru_slot;
      end
    end
  end

  // Result of the picked job; a read error outranks a record error
  wire [SCH_CMP_JOB_W-1:0] sch_cmp_pj = sch_cmp_pick;
  wire [SCH_FST_W-1:0] sch_cmp_pick_status = (sch_cmp_status[sch_cmp_pj] != SCH_FST_OK) ?
      sch_cmp_status[sch_cmp_pj] : sch_cmp_rec_status[sch_cmp_pj];

  assign sch_cmp_done_valid = |sch_cmp_ready_jobs;
  assign sch_cmp_done_data = {
    sch_cmp_ctx[sch_cmp_pj],
    sch_cmp_pick_status,
    sch_cmp_hit[sch_cmp_pj],
    sch_cmp_hit_index[sch_cmp_pj],
    64'd0,
    sch_cmp_hit_data[sch_cmp_pj],
    sch_cmp_dup[sch_cmp_pj],
    sch_cmp_dup_index[sch_cmp_pj],
    64'd0,
    sch_cmp_dup_data[sch_cmp_pj],
    sch_cmp_free[sch_cmp_pj],
    sch_cmp_free_bucket[sch_cmp_pj],
    sch_cmp_free_slot[sch_cmp_pj],
    sch_cmp_fp[sch_cmp_pj]
  };

endmodule
