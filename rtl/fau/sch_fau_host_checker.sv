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

bind sch_fau_host_req sch_fau_host_req_checker u_sch_fau_host_req_checker (.*);
bind sch_fau_host_rsp sch_fau_host_rsp_checker #(
    .HOST_SLOTS(HOST_SLOTS)
) u_sch_fau_host_rsp_checker (.*);
