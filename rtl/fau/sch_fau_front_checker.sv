// Far-atomic unit front-end checker
module sch_fau_front_checker (
    input logic clk,
    input logic rst_n,

    input logic        sch_fau_host_ureq_valid,
    input logic [ 9:0] sch_fau_host_ureq_rid,
    input logic [ 3:0] sch_fau_host_ureq_op,
    input logic [41:0] sch_fau_host_ureq_line0,
    input logic [63:0] sch_fau_host_ureq_wstrb,
    input logic        sch_fau_host_ureq_full,
    input logic        sch_fau_alloc_host_ready,
    input logic        sch_fau_far_ureq_valid,
    input logic [ 9:0] sch_fau_far_ureq_rid,
    input logic [ 3:0] sch_fau_far_ureq_op,
    input logic [41:0] sch_fau_far_ureq_line0,
    input logic [41:0] sch_fau_far_ureq_line1,
    input logic        sch_fau_far_ureq_pair,
    input logic [ 2:0] sch_fau_far_ureq_off0,
    input logic        sch_fau_alloc_far_ready,
    input logic        sch_fau_eng_ureq_valid,
    input logic [ 9:0] sch_fau_eng_ureq_rid,
    input logic [ 3:0] sch_fau_eng_ureq_op,
    input logic [41:0] sch_fau_eng_ureq_line0,
    input logic [41:0] sch_fau_eng_ureq_line1,
    input logic        sch_fau_eng_ureq_pair,
    input logic        sch_fau_alloc_eng_ready,
    input logic        sch_fau_ursp_valid,
    input logic [ 1:0] sch_fau_ursp_src,
    input logic [ 9:0] sch_fau_ursp_rid,
    input logic        sch_fau_ursp_last,
    input logic        sch_fau_host_ursp_ready,
    input logic        sch_fau_far_ursp_ready,
    input logic        sch_fau_eng_ursp_ready,
    input logic        sch_fau_host_err_valid,
    input logic        sch_fau_far_err_valid,

    input logic [ 1:0] host_ar_count,
    input logic [ 1:0] host_aw_count,
    input logic [ 1:0] host_w_count,
    input logic [31:0] host_slot_busy,
    input logic [31:0] host_slot_done,
    input logic [31:0] host_slot_write,
    input logic        host_alloc,
    input logic [ 4:0] host_alloc_slot,
    input logic [31:0] host_ret_match,
    input logic [ 1:0] far_req_count,
    input logic [15:0] far_slot_busy,
    input logic [63:0] far_tag_done,
    input logic [63:0] far_tag_beat,
    input logic [63:0] far_tag_busy,
    input logic        far_accept,
    input logic [ 5:0] far_head_tag,
    input logic [ 3:0] far_new_slot,
    input logic [ 5:0] far_rsp_tag,
    input logic        far_head_two,
    input logic [ 3:0] eng_out_valid,
    input logic [ 1:0] eng_q_count0,
    input logic [ 1:0] eng_q_count1,
    input logic [ 1:0] eng_q_count2,
    input logic [ 3:0] err_in_valid,
    input logic [ 3:0] err_push
);

  // Judge nothing before reset has been seen low at a clock edge. With reset
  // low from time zero there is no falling edge, so the first edge still
  // shows the flops' start values.
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  localparam logic [1:0] SRC_HOST = 2'd0;
  localparam logic [1:0] SRC_FAR = 2'd1;
  localparam logic [1:0] SRC_ENG = 2'd2;
  localparam logic [3:0] UOP_READ = 4'd0;
  localparam logic [3:0] UOP_WRITE = 4'd1;
  localparam logic [3:0] UOP_READ2 = 4'd6;
  localparam logic [3:0] UOP_RD2 = 4'd8;
  localparam logic [3:0] UOP_MOVE = 4'd12;

  // Unified requests hold until taken
  a_host_ureq_held :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_host_ureq_valid && !sch_fau_alloc_host_ready |=> sch_fau_host_ureq_valid &&
      $stable(
      {sch_fau_host_ureq_rid, sch_fau_host_ureq_op, sch_fau_host_ureq_line0,
               sch_fau_host_ureq_wstrb}
  ))
  else $error("sch_fau_host: request changed before the allocator took it");
  a_far_ureq_held :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_far_ureq_valid && !sch_fau_alloc_far_ready |=> sch_fau_far_ureq_valid &&
      $stable(
      {sch_fau_far_ureq_rid, sch_fau_far_ureq_op, sch_fau_far_ureq_line0,
               sch_fau_far_ureq_line1, sch_fau_far_ureq_off0}
  ))
  else $error("sch_fau_far: request changed before the allocator took it");
  a_eng_ureq_held :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_eng_ureq_valid && !sch_fau_alloc_eng_ready |=> sch_fau_eng_ureq_valid &&
      $stable(
      {sch_fau_eng_ureq_rid, sch_fau_eng_ureq_op, sch_fau_eng_ureq_line0, sch_fau_eng_ureq_line1}
  ))
  else $error("sch_fau_eng: request changed before the allocator took it");

  // Request fields
  a_host_op :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_host_ureq_valid |-> (sch_fau_host_ureq_op == UOP_READ ||
                                   sch_fau_host_ureq_op == UOP_WRITE) &&
      sch_fau_host_ureq_full == (sch_fau_host_ureq_op == UOP_WRITE && &sch_fau_host_ureq_wstrb) &&
      host_slot_busy[sch_fau_host_ureq_rid[4:0]] && !host_slot_done[sch_fau_host_ureq_rid[4:0]])
  else $error("sch_fau_host: malformed request or request without a reserved slot");
  a_far_pair :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_far_ureq_valid |-> sch_fau_far_ureq_pair == (sch_fau_far_ureq_op == UOP_READ2 &&
                                 sch_fau_far_ureq_line0 != sch_fau_far_ureq_line1) &&
      far_tag_busy[sch_fau_far_ureq_rid[5:0]])
  else $error("sch_fau_far: pair flag wrong or tag not marked in flight");
  a_eng_pair :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_eng_ureq_valid |-> sch_fau_eng_ureq_rid[9:8] != 2'd3 &&
      (!sch_fau_eng_ureq_pair || ((sch_fau_eng_ureq_op == UOP_RD2 ||
                                   sch_fau_eng_ureq_op == UOP_MOVE) &&
                                  sch_fau_eng_ureq_line0 != sch_fau_eng_ureq_line1)))
  else $error("sch_fau_eng: bad client or pair flag");

  // Responses land in reserved space
  a_host_rsp_slot :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_ursp_valid && sch_fau_host_ursp_ready && sch_fau_ursp_src == SRC_HOST |->
      host_slot_busy[sch_fau_ursp_rid[4:0]] && !host_slot_done[sch_fau_ursp_rid[4:0]] &&
      sch_fau_ursp_rid[9:5] == 5'd0)
  else $error("sch_fau_host: response for a slot that is not waiting");
  a_far_rsp_tag :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_ursp_valid && sch_fau_far_ursp_ready && sch_fau_ursp_src == SRC_FAR |->
      far_tag_busy[sch_fau_ursp_rid[5:0]])
  else $error("sch_fau_far: response for a tag not in flight");
  a_eng_rsp_client :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_ursp_valid && sch_fau_ursp_src == SRC_ENG |-> sch_fau_ursp_rid[9:8] != 2'd3)
  else $error("sch_fau_eng: response for client 3");
  a_ursp_src :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_ursp_valid |-> sch_fau_ursp_src != 2'd3)
  else $error("sch_fau: response with source 3");

  // Front-ends keep their response ready high
  a_rsp_ready :
  assert property (@(posedge clk) disable iff (!check_on) $past(
      rst_n
  ) |-> sch_fau_host_ursp_ready && sch_fau_far_ursp_ready)
  else $error("sch_fau: host or far front-end dropped its response ready");

  // Queue bounds
  a_queue_bounds :
  assert property (@(posedge clk) disable iff (!check_on)
      host_ar_count <= 2 && host_aw_count <= 2 && host_w_count <= 2 && far_req_count <= 2 &&
      eng_q_count0 <= 2 && eng_q_count1 <= 2 && eng_q_count2 <= 2)
  else $error("sch_fau front-end: input queue overflow");

  // Slot bookkeeping
  a_host_alloc_free :
  assert property (@(posedge clk) disable iff (!check_on)
      host_alloc |-> !host_slot_busy[host_alloc_slot])
  else $error("sch_fau_host: allocated a busy slot");
  a_host_older :
  assert property (@(posedge clk) disable iff (!check_on) (host_ret_match & ~host_slot_busy) == 32'd0)
  else $error("sch_fau_host: same-ID count decremented on a free slot");
  a_host_done_busy :
  assert property (@(posedge clk) disable iff (!check_on) (host_slot_done & ~host_slot_busy) == 32'd0)
  else $error("sch_fau_host: done slot that is not busy");
  a_far_accept :
  assert property (@(posedge clk) disable iff (!check_on)
      far_accept |-> !far_tag_busy[far_head_tag] && (!far_head_two || !far_slot_busy[far_new_slot]))
  else $error("sch_fau_far: accepted a busy tag or slot");
  a_far_beats :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_ursp_valid && sch_fau_far_ursp_ready && sch_fau_ursp_src == SRC_FAR |->
      !far_tag_done[far_rsp_tag] && (!far_tag_beat[far_rsp_tag] || sch_fau_ursp_last))
  else $error("sch_fau_far: more than two beats for one request");
  a_far_done_busy :
  assert property (@(posedge clk) disable iff (!check_on) (far_tag_done & ~far_tag_busy) == 64'd0)
  else $error("sch_fau_far: done slot that is not busy");
  a_eng_onehot :
  assert property (@(posedge clk) disable iff (!check_on) $onehot0(eng_out_valid))
  else $error("sch_fau_eng: response offered on two ports");

  // Error records
  a_err_kept :
  assert property (@(posedge clk) disable iff (!check_on) (err_in_valid & ~err_push) == 4'd0)
  else $error("sch_fau: error-log record lost at the merge");

  c_host_err :
  cover property (@(posedge clk) disable iff (!check_on) sch_fau_host_err_valid);
  c_far_err :
  cover property (@(posedge clk) disable iff (!check_on) sch_fau_far_err_valid);
  c_host_full :
  cover property (@(posedge clk) disable iff (!check_on) &host_slot_busy);
  c_far_full :
  cover property (@(posedge clk) disable iff (!check_on) &far_slot_busy);

endmodule

bind sch_fau sch_fau_front_checker u_sch_fau_front_checker (
    .clk(clk),
    .rst_n(rst_n),
    .sch_fau_host_ureq_valid(sch_fau_host_ureq_valid),
    .sch_fau_host_ureq_rid(sch_fau_host_ureq_rid),
    .sch_fau_host_ureq_op(sch_fau_host_ureq_op),
    .sch_fau_host_ureq_line0(sch_fau_host_ureq_line0),
    .sch_fau_host_ureq_wstrb(sch_fau_host_ureq_wstrb),
    .sch_fau_host_ureq_full(sch_fau_host_ureq_full),
    .sch_fau_alloc_host_ready(sch_fau_alloc_host_ready),
    .sch_fau_far_ureq_valid(sch_fau_far_ureq_valid),
    .sch_fau_far_ureq_rid(sch_fau_far_ureq_rid),
    .sch_fau_far_ureq_op(sch_fau_far_ureq_op),
    .sch_fau_far_ureq_line0(sch_fau_far_ureq_line0),
    .sch_fau_far_ureq_line1(sch_fau_far_ureq_line1),
    .sch_fau_far_ureq_pair(sch_fau_far_ureq_pair),
    .sch_fau_far_ureq_off0(sch_fau_far_ureq_off0),
    .sch_fau_alloc_far_ready(sch_fau_alloc_far_ready),
    .sch_fau_eng_ureq_valid(sch_fau_eng_ureq_valid),
    .sch_fau_eng_ureq_rid(sch_fau_eng_ureq_rid),
    .sch_fau_eng_ureq_op(sch_fau_eng_ureq_op),
    .sch_fau_eng_ureq_line0(sch_fau_eng_ureq_line0),
    .sch_fau_eng_ureq_line1(sch_fau_eng_ureq_line1),
    .sch_fau_eng_ureq_pair(sch_fau_eng_ureq_pair),
    .sch_fau_alloc_eng_ready(sch_fau_alloc_eng_ready),
    .sch_fau_ursp_valid(sch_fau_ursp_valid),
    .sch_fau_ursp_src(sch_fau_ursp_src),
    .sch_fau_ursp_rid(sch_fau_ursp_rid),
    .sch_fau_ursp_last(sch_fau_ursp_last),
    .sch_fau_host_ursp_ready(sch_fau_host_ursp_ready),
    .sch_fau_far_ursp_ready(sch_fau_far_ursp_ready),
    .sch_fau_eng_ursp_ready(sch_fau_eng_ursp_ready),
    .sch_fau_host_err_valid(sch_fau_host_err_valid),
    .sch_fau_far_err_valid(sch_fau_far_err_valid),
    .host_ar_count(u_host.sch_fau_ar_count),
    .host_aw_count(u_host.sch_fau_aw_count),
    .host_w_count(u_host.sch_fau_w_count),
    .host_slot_busy(u_host.sch_fau_slot_busy),
    .host_slot_done(u_host.sch_fau_slot_done),
    .host_slot_write(u_host.sch_fau_slot_write),
    .host_alloc(u_host.sch_fau_alloc),
    .host_alloc_slot(u_host.sch_fau_alloc_slot),
    .host_ret_match(u_host.sch_fau_ret_match_r | u_host.sch_fau_ret_match_b),
    .far_req_count(u_far.sch_fau_req_count),
    .far_slot_busy(u_far.sch_fau_slot_busy),
    .far_tag_done(u_far.sch_fau_tag_done),
    .far_tag_beat(u_far.sch_fau_tag_beat),
    .far_tag_busy(u_far.sch_fau_tag_busy),
    .far_accept(u_far.sch_fau_accept),
    .far_head_tag(u_far.sch_fau_head_tag),
    .far_new_slot(u_far.sch_fau_new_slot),
    .far_rsp_tag(u_far.sch_fau_rsp_tag),
    .far_head_two(u_far.sch_fau_head_two),
    .eng_out_valid(u_eng.sch_fau_out_valid),
    .eng_q_count0(u_eng.sch_fau_q_count[0]),
    .eng_q_count1(u_eng.sch_fau_q_count[1]),
    .eng_q_count2(u_eng.sch_fau_q_count[2]),
    .err_in_valid(u_err.sch_fau_err_in_valid),
    .err_push(u_err.sch_fau_err_push)
);
