// sch_cmp assertions
module sch_cmp_checker (
    input logic clk,
    input logic rst_n,

    input logic       sch_ctx_cmp_key_valid,
    input logic [6:0] sch_ctx_cmp_key_ctx,
    input logic       sch_ctx_cmp_setup_valid,
    input logic [6:0] sch_ctx_cmp_setup_ctx,
    input logic       sch_ctx_cmp_setup_stash,

    input logic         sch_fau_cmp_rsp_valid,
    input logic         sch_cmp_fau_rsp_ready,
    input logic [  7:0] sch_fau_cmp_rsp_tag,
    input logic [  2:0] sch_fau_cmp_rsp_status,
    input logic         sch_fau_cmp_rsp_last,
    input logic [511:0] sch_fau_cmp_rsp_data,

    input logic         sch_cmp_ctx_rsp_valid,
    input logic         sch_ctx_cmp_rsp_ready,
    input logic [  6:0] sch_cmp_ctx_rsp_ctx,
    input logic [  2:0] sch_cmp_ctx_rsp_status,
    input logic         sch_cmp_ctx_rsp_hit,
    input logic         sch_cmp_ctx_rsp_hit_bucket,
    input logic [  2:0] sch_cmp_ctx_rsp_hit_slot,
    input logic [127:0] sch_cmp_ctx_rsp_hit_data,
    input logic         sch_cmp_ctx_rsp_dup,
    input logic         sch_cmp_ctx_rsp_dup_bucket,
    input logic [  2:0] sch_cmp_ctx_rsp_dup_slot,
    input logic [127:0] sch_cmp_ctx_rsp_dup_data,
    input logic         sch_cmp_ctx_rsp_free,
    input logic         sch_cmp_ctx_rsp_free_bucket,
    input logic [  2:0] sch_cmp_ctx_rsp_free_slot,
    input logic [  3:0] sch_cmp_ctx_rsp_fp,

    input logic         sch_cmp_ctx_raw_valid,
    input logic [  7:0] sch_cmp_ctx_raw_tag,
    input logic [  2:0] sch_cmp_ctx_raw_status,
    input logic [511:0] sch_cmp_ctx_raw_data,

    input logic         sch_cmp_mem_rd_valid,
    input logic         sch_mem_cmp_rd_ready,
    input logic [ 41:0] sch_cmp_mem_rd_addr,
    input logic [  7:0] sch_cmp_mem_rd_tag,
    input logic         sch_mem_cmp_rdrsp_valid,
    input logic         sch_cmp_mem_rdrsp_ready,
    input logic [  7:0] sch_mem_cmp_rdrsp_tag,
    input logic [511:0] sch_mem_cmp_rdrsp_data,
    input logic [  1:0] sch_mem_cmp_rdrsp_err,

    input logic        sch_cmp_reg_err_valid,
    input logic [ 7:0] sch_cmp_reg_err_code,
    input logic [47:0] sch_cmp_reg_err_info,

    // Queues and jobs inside the unit
    input logic        res_push,
    input logic        res_pop,
    input logic [ 3:0] res_count,
    input logic        fl_push,
    input logic        fl_pop,
    input logic [ 2:0] fl_count,
    input logic [15:0] job_valid,
    input logic        jw_valid,
    input logic        jw_alloc,
    input logic [ 3:0] jw_job,
    input logic        ru_valid,
    input logic [ 3:0] ru_job,
    input logic        done_valid,
    input logic        done_take,
    input logic [ 3:0] done_job
);

  // Start checking one edge after reset is first seen low
  // Reset is held low from time zero with no falling edge, so the first edge
  // still shows the start values of the flops.
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  localparam int CTXS = 128;
  localparam int RES_DEPTH = 8;
  localparam int FETCH_DEPTH = 4;
  localparam logic [7:0] ERR_RECORD_ERROR = 8'h0B;

  logic fau_hs, rsp_hs, rd_hs, rdrsp_hs;

  assign fau_hs   = sch_fau_cmp_rsp_valid && sch_cmp_fau_rsp_ready;
  assign rsp_hs   = sch_cmp_ctx_rsp_valid && sch_ctx_cmp_rsp_ready;
  assign rd_hs    = sch_cmp_mem_rd_valid && sch_mem_cmp_rd_ready;
  assign rdrsp_hs = sch_mem_cmp_rdrsp_valid && sch_cmp_mem_rdrsp_ready;

  // Nothing accepted or offered in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_seen |->
      !sch_cmp_fau_rsp_ready && !sch_cmp_mem_rdrsp_ready && !sch_cmp_ctx_rsp_valid &&
      !sch_cmp_ctx_raw_valid && !sch_cmp_mem_rd_valid && !sch_cmp_reg_err_valid)
  else $error("sch_cmp: ready or valid high in reset");

  // Handshakes hold until taken
  a_fau_rsp_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_cmp_rsp_valid && !sch_cmp_fau_rsp_ready |=> sch_fau_cmp_rsp_valid && $stable(
      {sch_fau_cmp_rsp_tag, sch_fau_cmp_rsp_status, sch_fau_cmp_rsp_last, sch_fau_cmp_rsp_data}
  ))
  else $error("sch_cmp: fau response dropped or changed before ready");
  a_ctx_rsp_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cmp_ctx_rsp_valid && !sch_ctx_cmp_rsp_ready |=> sch_cmp_ctx_rsp_valid && $stable(
      {sch_cmp_ctx_rsp_ctx, sch_cmp_ctx_rsp_status, sch_cmp_ctx_rsp_hit, sch_cmp_ctx_rsp_hit_bucket,
       sch_cmp_ctx_rsp_hit_slot, sch_cmp_ctx_rsp_hit_data, sch_cmp_ctx_rsp_dup,
       sch_cmp_ctx_rsp_dup_bucket, sch_cmp_ctx_rsp_dup_slot, sch_cmp_ctx_rsp_dup_data,
       sch_cmp_ctx_rsp_free, sch_cmp_ctx_rsp_free_bucket, sch_cmp_ctx_rsp_free_slot,
       sch_cmp_ctx_rsp_fp}
  ))
  else $error("sch_cmp: result dropped or changed before ready");
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cmp_mem_rd_valid && !sch_mem_cmp_rd_ready |=> sch_cmp_mem_rd_valid && $stable(
      {sch_cmp_mem_rd_addr, sch_cmp_mem_rd_tag}
  ))
  else $error("sch_cmp: record read dropped or changed before ready");
  a_rdrsp_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mem_cmp_rdrsp_valid && !sch_cmp_mem_rdrsp_ready |=> sch_mem_cmp_rdrsp_valid && $stable(
      {sch_mem_cmp_rdrsp_tag, sch_mem_cmp_rdrsp_err, sch_mem_cmp_rdrsp_data}
  ))
  else $error("sch_cmp: record data dropped or changed before ready");

  // Record responses are never held once out of reset
  a_rdrsp_ready_stays :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cmp_mem_rdrsp_ready |=> sch_cmp_mem_rdrsp_ready)
  else $error("sch_cmp: record response ready dropped");

  // Line beats: a context tag, at most two beats, the beats of one read together
  logic mid;
  logic [7:0] mid_tag;
  logic [CTXS-1:0] stash_setup;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid <= 1'b0;
      mid_tag <= '0;
      stash_setup <= '0;
    end else begin
      if (fau_hs) begin
        mid <= !sch_fau_cmp_rsp_last;
        mid_tag <= sch_fau_cmp_rsp_tag;
      end
      if (sch_ctx_cmp_setup_valid) begin
        stash_setup[sch_ctx_cmp_setup_ctx] <= sch_ctx_cmp_setup_stash;
      end
    end
  end

  // Raw reads have one beat and are passed on whole in the next cycle
  a_raw_one_beat :
  assert property (@(posedge clk) disable iff (!check_on)
      fau_hs && sch_fau_cmp_rsp_tag[7] |-> sch_fau_cmp_rsp_last && !mid)
  else $error("sch_cmp: raw read 0x%02x has two beats", sch_fau_cmp_rsp_tag);
  a_raw_forward :
  assert property (@(posedge clk) disable iff (!check_on)
      fau_hs && sch_fau_cmp_rsp_tag[7] |=> sch_cmp_ctx_raw_valid &&
      (sch_cmp_ctx_raw_tag == $past(sch_fau_cmp_rsp_tag)) &&
      (sch_cmp_ctx_raw_status == $past(sch_fau_cmp_rsp_status)) &&
      (sch_cmp_ctx_raw_data == $past(sch_fau_cmp_rsp_data)))
  else $error("sch_cmp: raw read not passed on");
  a_raw_only_forward :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cmp_ctx_raw_valid |-> $past(fau_hs && sch_fau_cmp_rsp_tag[7]))
  else $error("sch_cmp: raw read passed on without a response");
  a_fau_beats_together :
  assert property (@(posedge clk) disable iff (!check_on)
      fau_hs && mid |-> sch_fau_cmp_rsp_tag == mid_tag && sch_fau_cmp_rsp_last)
  else $error("sch_cmp: second beat of tag 0x%02x interleaved or not last", mid_tag);
  a_stash_one_beat :
  assert property (@(posedge clk) disable iff (!check_on)
      fau_hs && !mid && !sch_fau_cmp_rsp_tag[7] && stash_setup[sch_fau_cmp_rsp_tag[6:0]] |->
      sch_fau_cmp_rsp_last)
  else $error("sch_cmp: stash line of context %0d has two beats", sch_fau_cmp_rsp_tag[6:0]);

  // Each read is answered exactly once, and a context has one read at a time
  logic [CTXS-1:0] ctx_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_busy <= '0;
    end else begin
      if (rsp_hs) ctx_busy[sch_cmp_ctx_rsp_ctx] <= 1'b0;
      if (fau_hs && !mid && !sch_fau_cmp_rsp_tag[7]) ctx_busy[sch_fau_cmp_rsp_tag[6:0]] <= 1'b1;
    end
  end

  a_one_read_per_ctx :
  assert property (@(posedge clk) disable iff (!check_on)
      fau_hs && !mid && !sch_fau_cmp_rsp_tag[7] |-> !ctx_busy[sch_fau_cmp_rsp_tag[6:0]])
  else $error("sch_cmp: second read of context %0d before its result", sch_fau_cmp_rsp_tag[6:0]);
  a_result_owned :
  assert property (@(posedge clk) disable iff (!check_on) rsp_hs |-> ctx_busy[sch_cmp_ctx_rsp_ctx])
  else $error("sch_cmp: result for context %0d with no read", sch_cmp_ctx_rsp_ctx);
  a_setup_idle :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_cmp_setup_valid |-> !ctx_busy[sch_ctx_cmp_setup_ctx])
  else $error("sch_cmp: setup of context %0d while it is compared", sch_ctx_cmp_setup_ctx);
  a_key_idle :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_cmp_key_valid |-> !ctx_busy[sch_ctx_cmp_key_ctx])
  else $error("sch_cmp: key write of context %0d while it is compared", sch_ctx_cmp_key_ctx);

  // Result fields are consistent
  a_dup_needs_hit :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cmp_ctx_rsp_valid && sch_cmp_ctx_rsp_dup |-> sch_cmp_ctx_rsp_hit &&
      {sch_cmp_ctx_rsp_hit_bucket, sch_cmp_ctx_rsp_hit_slot} <
      {sch_cmp_ctx_rsp_dup_bucket, sch_cmp_ctx_rsp_dup_slot})
  else $error("sch_cmp: duplicate without an earlier hit");

  // Record reads: tags unique in flight, every response expected
  logic [255:0] tag_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_live <= '0;
    end else begin
      if (rdrsp_hs) tag_live[sch_mem_cmp_rdrsp_tag] <= 1'b0;
      if (rd_hs) tag_live[sch_cmp_mem_rd_tag] <= 1'b1;
    end
  end

  a_rd_tag_unique :
  assert property (@(posedge clk) disable iff (!check_on) rd_hs |-> !tag_live[sch_cmp_mem_rd_tag])
  else $error("sch_cmp: record tag 0x%02x reused in flight", sch_cmp_mem_rd_tag);
  a_rd_tag_known :
  assert property (@(posedge clk) disable iff (!check_on) rdrsp_hs |-> tag_live[sch_mem_cmp_rdrsp_tag])
  else $error("sch_cmp: record data for idle tag 0x%02x", sch_mem_cmp_rdrsp_tag);
  a_rd_job_live :
  assert property (@(posedge clk) disable iff (!check_on) rd_hs |-> job_valid[sch_cmp_mem_rd_tag[7:4]])
  else $error("sch_cmp: record read for idle job %0d", sch_cmp_mem_rd_tag[7:4]);
  a_err_code :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cmp_reg_err_valid |-> sch_cmp_reg_err_code == ERR_RECORD_ERROR)
  else $error("sch_cmp: error log code 0x%02x", sch_cmp_reg_err_code);
  a_err_info_line :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cmp_reg_err_valid |-> sch_cmp_reg_err_info[5:0] == 6'd0)
  else $error("sch_cmp: error log address 0x%012x not a line", sch_cmp_reg_err_info);

  // Queues never overflow or underflow
  a_res_bound :
  assert property (@(posedge clk) disable iff (!check_on) res_count <= 4'(RES_DEPTH))
  else $error("sch_cmp: result queue holds %0d", res_count);
  a_res_push :
  assert property (@(posedge clk) disable iff (!check_on)
      res_push |-> res_count < 4'(RES_DEPTH) || res_pop)
  else $error("sch_cmp: push to a full result queue");
  a_res_pop :
  assert property (@(posedge clk) disable iff (!check_on) res_pop |-> res_count != 4'd0)
  else $error("sch_cmp: pop of an empty result queue");
  a_fl_bound :
  assert property (@(posedge clk) disable iff (!check_on) fl_count <= 3'(FETCH_DEPTH))
  else $error("sch_cmp: fetch list holds %0d", fl_count);
  a_fl_push :
  assert property (@(posedge clk) disable iff (!check_on)
      fl_push |-> fl_count < 3'(FETCH_DEPTH) || fl_pop)
  else $error("sch_cmp: push to a full fetch list");
  a_fl_pop :
  assert property (@(posedge clk) disable iff (!check_on) fl_pop |-> fl_count != 3'd0)
  else $error("sch_cmp: pop of an empty fetch list");

  // Jobs: taken only when free, updated only while live
  a_job_alloc_free :
  assert property (@(posedge clk) disable iff (!check_on) jw_valid && jw_alloc |-> !job_valid[jw_job])
  else $error("sch_cmp: job %0d allocated while live", jw_job);
  a_job_line_live :
  assert property (@(posedge clk) disable iff (!check_on) jw_valid && !jw_alloc |-> job_valid[jw_job])
  else $error("sch_cmp: line for idle job %0d", jw_job);
  a_job_record_live :
  assert property (@(posedge clk) disable iff (!check_on) ru_valid |-> job_valid[ru_job])
  else $error("sch_cmp: record for idle job %0d", ru_job);
  a_job_done_live :
  assert property (@(posedge clk) disable iff (!check_on) done_take |-> job_valid[done_job])
  else $error("sch_cmp: result of idle job %0d", done_job);

  // A finished job waits at most one inline result while results are taken
  a_job_progress :
  assert property (@(posedge clk) disable iff (!check_on)
      done_valid && sch_ctx_cmp_rsp_ready && !done_take ##1 sch_ctx_cmp_rsp_ready |-> done_take)
  else $error("sch_cmp: finished job not handed out");

endmodule

bind sch_cmp sch_cmp_checker u_sch_cmp_checker (
    .*,
    .res_push (u_beat.sch_cmp_res_push),
    .res_pop  (u_beat.sch_cmp_res_pop),
    .res_count(u_beat.sch_cmp_res_count),
    .fl_push  (u_fetch.sch_cmp_fl_push),
    .fl_pop   (u_fetch.sch_cmp_pop),
    .fl_count (u_fetch.sch_cmp_fl_count),
    .job_valid(u_jobs.sch_cmp_valid),
    .jw_valid (sch_cmp_jw_valid),
    .jw_alloc (sch_cmp_jw_alloc),
    .jw_job   (sch_cmp_jw_job),
    .ru_valid (sch_cmp_ru_valid),
    .ru_job   (sch_cmp_ru_job),
    .done_valid(sch_cmp_done_valid),
    .done_take(sch_cmp_done_take),
    .done_job (u_jobs.sch_cmp_pick)
);
