// Host AXI4 slave checkers
module sch_fau_host_req_checker (
    input logic clk,
    input logic rst_n,
    input logic [2:0] sch_fau_ar_count,
    input logic [2:0] sch_fau_aw_count,
    input logic [1:0] sch_fau_w_count,
    input logic sch_fau_ar_push,
    input logic [1:0] sch_fau_ar_wptr,
    input logic [1:0] sch_fau_ar_rptr,
    input logic sch_fau_ar_pop,
    input logic sch_fau_aw_push,
    input logic [1:0] sch_fau_aw_wptr,
    input logic [1:0] sch_fau_aw_rptr,
    input logic sch_fau_aw_pop,
    input logic sch_fau_w_pop,
    input logic sch_fau_host_alloc,
    input logic sch_fau_host_alloc_good,
    input logic sch_fau_host_slot_free,
    input logic sch_fau_host_ureq_valid,
    input logic sch_fau_alloc_host_ready,
    input logic sch_fau_host_err_valid
);

  // Judge nothing before reset has been seen low at a clock edge
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Queue bounds
  a_queue_bounds :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_ar_count <= 3'd4 && sch_fau_aw_count <= 3'd4 && sch_fau_w_count <= 2'd2)
  else $error("sch_fau_host_req: input queue overflow");

  // An entry leaves its queue only after its region check
  a_ar_checked :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_ar_pop |-> sch_fau_ar_count != 3'd0 &&
      !($past(sch_fau_ar_push) && $past(sch_fau_ar_wptr) == sch_fau_ar_rptr))
  else $error("sch_fau_host_req: AR entry taken before its region check");
  a_aw_checked :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_aw_pop |-> sch_fau_aw_count != 3'd0 &&
      !($past(sch_fau_aw_push) && $past(sch_fau_aw_wptr) == sch_fau_aw_rptr))
  else $error("sch_fau_host_req: AW entry taken before its region check");
  a_w_beat :
  assert property (@(posedge clk) disable iff (!check_on) sch_fau_w_pop |-> sch_fau_w_count != 2'd0)
  else $error("sch_fau_host_req: W beat taken from an empty queue");

  // A transaction takes a free slot, and a refused one leaves a record and no request
  a_alloc_slot :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_host_alloc |-> sch_fau_host_slot_free)
  else $error("sch_fau_host_req: transaction taken without a free slot");
  a_refused :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_host_alloc && !sch_fau_host_alloc_good |=> sch_fau_host_err_valid &&
      !(sch_fau_host_ureq_valid && !$past(
      sch_fau_host_ureq_valid && !sch_fau_alloc_host_ready
  )))
  else $error("sch_fau_host_req: refused transaction reached the allocator or left no record");

endmodule

module sch_fau_host_rsp_checker #(
    parameter int HOST_SLOTS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [HOST_SLOTS-1:0] sch_fau_slot_busy,
    input logic [HOST_SLOTS-1:0] sch_fau_slot_done,
    input logic sch_fau_host_alloc,
    input logic [$clog2(HOST_SLOTS)-1:0] sch_fau_host_free_slot,
    input logic s_axi_rvalid,
    input logic s_axi_rready,
    input logic [511:0] s_axi_rdata,
    input logic [1:0] s_axi_rresp,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic [1:0] s_axi_bresp
);

  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Slot table
  a_done_busy :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_slot_done & ~sch_fau_slot_busy) == '0)
  else $error("sch_fau_host_rsp: done slot that is not busy");
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_host_alloc |-> !sch_fau_slot_busy[sch_fau_host_free_slot])
  else $error("sch_fau_host_rsp: allocated a busy slot");

  // Responses hold until taken
  a_r_held :
  assert property (@(posedge clk) disable iff (!check_on)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      {s_axi_rdata, s_axi_rresp}
  ))
  else $error("sch_fau_host_rsp: read beat changed before rready");
  a_b_held :
  assert property (@(posedge clk) disable iff (!check_on)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ))
  else $error("sch_fau_host_rsp: write response changed before bready");

endmodule

// Region claim wait, judged from the host and far-atomic ports
module sch_fau_claim_checker #(
    parameter int ID_W = 8,
    parameter int FAR_TAGS = 64,
    parameter int END_CYCLES = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [ID_W-1:0] s_axi_arid,
    input logic s_axi_arvalid,
    input logic s_axi_arready,
    input logic [ID_W-1:0] s_axi_awid,
    input logic s_axi_awvalid,
    input logic s_axi_awready,
    input logic [ID_W-1:0] s_axi_rid,
    input logic s_axi_rlast,
    input logic s_axi_rvalid,
    input logic s_axi_rready,
    input logic [ID_W-1:0] s_axi_bid,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic far_req_valid,
    input logic far_req_ready,
    input logic [$clog2(FAR_TAGS)-1:0] far_req_tag,
    input logic far_rsp_valid,
    input logic far_rsp_ready,
    input logic [$clog2(FAR_TAGS)-1:0] far_rsp_tag,
    input logic far_rsp_last,
    input logic sch_fau_maint_epoch,
    input logic sch_fau_maint_flush_start,
    input logic sch_reg_fau_mnt_valid,
    input logic sch_fau_reg_mnt_ready,
    input logic [1:0] sch_reg_fau_mnt_op,
    input logic [41:0] sch_reg_fau_mnt_base,
    input logic [41:0] sch_reg_fau_mnt_mask,
    input logic [41:0] sch_reg_fau_mnt_base1,
    input logic [41:0] sch_reg_fau_mnt_mask1,
    input logic sch_fau_reg_mnt_done,
    input logic sch_fau_reg_mnt_lost,
    input logic sch_fau_sched_err_valid,
    input logic [7:0] sch_fau_sched_err_code,
    input logic [47:0] sch_fau_sched_err_info,
    input logic sch_fau_mem_wr_valid,
    input logic sch_mem_fau_wr_ready,
    input logic [41:0] sch_fau_mem_wr_addr
);

  localparam int IDS = 1 << ID_W;
  localparam logic [1:0] MNT_CLAIM = 2'd2;
  localparam logic [7:0] ERR_LINE_LOST = 8'h04;

  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Open transactions per ID and direction, and far requests per tag, with
  // those open when the epoch changed
  int open_read[IDS];
  int open_write[IDS];
  int open_far[FAR_TAGS];
  int prior_read[IDS];
  int prior_write[IDS];
  int prior_far[FAR_TAGS];
  int prior_count;
  int prior_far_count;
  logic epoch_last;
  logic waiting;
  logic epoch_flip;

  assign epoch_flip = sch_fau_maint_epoch != epoch_last;

  // Responses of one ID come back in request order, so the first answers of
  // an ID after the change belong to the transactions open at the change. A
  // reused far tag is answered after the request that held it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        open_read[i] = 0;
        open_write[i] = 0;
        prior_read[i] = 0;
        prior_write[i] = 0;
      end
      for (int i = 0; i < FAR_TAGS; i++) begin
        open_far[i]  = 0;
        prior_far[i] = 0;
      end
      prior_count = 0;
      prior_far_count = 0;
      epoch_last <= 1'b0;
      waiting <= 1'b0;
    end else begin
      epoch_last <= sch_fau_maint_epoch;

      // Take a snapshot at the change
      if (epoch_flip) begin
        prior_count = 0;
        prior_far_count = 0;
        for (int i = 0; i < IDS; i++) begin
          prior_read[i] = open_read[i];
          prior_write[i] = open_write[i];
          prior_count += open_read[i] + open_write[i];
        end
        for (int i = 0; i < FAR_TAGS; i++) begin
          prior_far[i] = open_far[i];
          prior_far_count += open_far[i];
        end
        prior_count += prior_far_count;
        waiting <= 1'b1;
      end else if (sch_fau_maint_flush_start) begin
        waiting <= 1'b0;
      end

      // Count this cycle's answers and requests
      if (s_axi_rvalid && s_axi_rready && s_axi_rlast) begin
        if (open_read[s_axi_rid] > 0) open_read[s_axi_rid]--;
        if (prior_read[s_axi_rid] > 0) begin
          prior_read[s_axi_rid]--;
          prior_count--;
        end
      end
      if (s_axi_bvalid && s_axi_bready) begin
        if (open_write[s_axi_bid] > 0) open_write[s_axi_bid]--;
        if (prior_write[s_axi_bid] > 0) begin
          prior_write[s_axi_bid]--;
          prior_count--;
        end
      end
      if (far_rsp_valid && far_rsp_ready && far_rsp_last) begin
        if (open_far[far_rsp_tag] > 0) open_far[far_rsp_tag]--;
        if (prior_far[far_rsp_tag] > 0) begin
          prior_far[far_rsp_tag]--;
          prior_far_count--;
          prior_count--;
        end
      end
      if (s_axi_arvalid && s_axi_arready) open_read[s_axi_arid]++;
      if (s_axi_awvalid && s_axi_awready) open_write[s_axi_awid]++;
      if (far_req_valid && far_req_ready) open_far[far_req_tag]++;
    end
  end

  // The maintenance sequencer serializes claims
  a_claim_one :
  assert property (@(posedge clk) disable iff (!check_on) epoch_flip |-> !waiting)
  else $error("sch_fau claim: epoch changed while a claim still waits");

  // The sweep starts only once every earlier transaction has been answered.
  // The sequencer sees the last answer two cycles before the sweep pulse.
  a_claim_prior_answered :
  assert property (@(posedge clk) disable iff (!check_on)
      waiting && sch_fau_maint_flush_start |-> prior_count == 0 && $past(
      prior_count == 0, 2
  ))
  else $error("sch_fau claim: sweep started with a request of before the claim open");

  // No far request of before the claim is in flight when the sweep starts
  a_claim_prior_far_answered :
  assert property (@(posedge clk) disable iff (!check_on)
      waiting && sch_fau_maint_flush_start |-> prior_far_count == 0 && $past(
      prior_far_count == 0, 2
  ))
  else $error("sch_fau claim: sweep started with a far request of before the claim in flight");

  // It starts within the stated cycles of the last of those answers
  a_claim_bound :
  assert property (@(posedge clk) disable iff (!check_on)
      waiting && prior_count == 0 |-> ##[0:END_CYCLES-1] sch_fau_maint_flush_start)
  else $error("sch_fau claim: sweep late after the last earlier request was answered");

  // Claims worth seeing
  c_claim_under_traffic :
  cover property (@(posedge clk) disable iff (!check_on)
      waiting && prior_count != 0 && s_axi_arvalid && s_axi_arready);
  c_claim_far_held :
  cover property (@(posedge clk) disable iff (!check_on)
      waiting && prior_far_count != 0 && far_rsp_valid && !far_rsp_ready);

  // Lost lines of the claimed regions, seen where the scheduler records them
  logic claiming;
  logic answered;
  logic region_lost;
  logic [41:0] claim_base[2];
  logic [41:0] claim_mask[2];
  logic mnt_accept;
  logic lost_record;
  logic region_write;

  function automatic logic claimed(logic [41:0] line);
    return ((line & ~claim_mask[0]) == claim_base[0]) ||
        ((line & ~claim_mask[1]) == claim_base[1]);
  endfunction

  assign mnt_accept = sch_reg_fau_mnt_valid && sch_fau_reg_mnt_ready;
  assign lost_record = sch_fau_sched_err_valid && (sch_fau_sched_err_code == ERR_LINE_LOST) &&
      claimed(sch_fau_sched_err_info[47:6]);
  assign region_write = sch_fau_mem_wr_valid && sch_mem_fau_wr_ready &&
      claimed(sch_fau_mem_wr_addr);

  // Track one claim from its acceptance to its answer, and the time after
  // the answer until the next request or the next write of the region
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claiming <= 1'b0;
      answered <= 1'b0;
      region_lost <= 1'b0;
      claim_base <= '{default: '0};
      claim_mask <= '{default: '0};
    end else begin
      if (mnt_accept) begin
        claiming <= sch_reg_fau_mnt_op == MNT_CLAIM;
        answered <= 1'b0;
        region_lost <= 1'b0;
        claim_base[0] <= sch_reg_fau_mnt_base & ~sch_reg_fau_mnt_mask;
        claim_mask[0] <= sch_reg_fau_mnt_mask;
        if (sch_reg_fau_mnt_op == MNT_CLAIM) begin
          claim_base[1] <= sch_reg_fau_mnt_base1 & ~sch_reg_fau_mnt_mask1;
          claim_mask[1] <= sch_reg_fau_mnt_mask1;
        end else begin
          claim_base[1] <= sch_reg_fau_mnt_base & ~sch_reg_fau_mnt_mask;
          claim_mask[1] <= sch_reg_fau_mnt_mask;
        end
      end else begin
        if (claiming && lost_record) region_lost <= 1'b1;
        if (claiming && sch_fau_reg_mnt_done) begin
          claiming <= 1'b0;
          answered <= 1'b1;
        end
        if (answered && region_write) answered <= 1'b0;
      end
    end
  end

  // The answer of a claim says exactly whether a line of its region was lost
  a_claim_lost_answered :
  assert property (@(posedge clk) disable iff (!check_on)
      claiming && sch_fau_reg_mnt_done |-> sch_fau_reg_mnt_lost == region_lost)
  else $error("sch_fau claim: answer's lost flag differs from the region's lost records");

  // A line lost by the drain is recorded before the answer, never after it.
  // After the answer the region holds no buffer line, so a later loss needs
  // a later write of the region.
  a_claim_lost_before_answer :
  assert property (@(posedge clk) disable iff (!check_on)
      answered || (claiming && sch_fau_reg_mnt_done) |-> !lost_record)
  else $error("sch_fau claim: LINE_LOST record of the claimed region after the claim answered");

  a_claim_lost_only_done :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_reg_mnt_lost |-> sch_fau_reg_mnt_done)
  else $error("sch_fau claim: lost flag without an answer");

  c_claim_lost :
  cover property (@(posedge clk) disable iff (!check_on)
      claiming && sch_fau_reg_mnt_done && sch_fau_reg_mnt_lost);

endmodule

bind sch_fau_host_req sch_fau_host_req_checker u_sch_fau_host_req_checker (.*);
bind sch_fau_host_rsp sch_fau_host_rsp_checker #(
    .HOST_SLOTS(HOST_SLOTS)
) u_sch_fau_host_rsp_checker (.*);
bind sch_fau sch_fau_claim_checker #(.FAR_TAGS(FAR_TAGS)) u_sch_fau_claim_checker (.*);
