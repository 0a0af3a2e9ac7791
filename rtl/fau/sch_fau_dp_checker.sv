// Far-atomic datapath checkers
module sch_fau_dp_checker #(
    parameter integer LINES      = 256,
    parameter integer SET_WAYS   = 8,
    parameter integer MOVE_SLOTS = 8
) (
    clk,
    rst_n,
    exec_valid,
    exec_ready,
    exec_way0,
    exec_way1,
    exec_pair,
    fill_valid,
    fill_ready,
    fill_way,
    fill_done_valid,
    fill_done_way,
    bank_read,
    bank_read_way,
    bank_write,
    bank_write_way,
    s1_valid,
    s1_way,
    s2_valid,
    s2_way,
    s3_valid,
    s3_way,
    inject_valid,
    inject_take,
    rsp_count,
    post_count,
    ack_used,
    move_free,
    s2_inject,
    s2_op,
    s2_poisoned,
    s2_buf_write,
    s2_post,
    s2_poison_post
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"
  `include "sch_fau_dp_defs.vh"

  localparam integer WAY_W = $clog2(LINES);
  localparam integer MOVE_ID_W = $clog2(MOVE_SLOTS);
  localparam integer BANK_LSB = $clog2(SET_WAYS);
  localparam integer BANK_W = (WAY_W - BANK_LSB < 3) ? WAY_W - BANK_LSB : 3;

  input logic clk;
  input logic rst_n;
  input logic exec_valid;
  input logic exec_ready;
  input logic [WAY_W-1:0] exec_way0;
  input logic [WAY_W-1:0] exec_way1;
  input logic exec_pair;
  input logic fill_valid;
  input logic fill_ready;
  input logic [WAY_W-1:0] fill_way;
  input logic fill_done_valid;
  input logic [WAY_W-1:0] fill_done_way;
  input logic bank_read;
  input logic [WAY_W-1:0] bank_read_way;
  input logic bank_write;
  input logic [WAY_W-1:0] bank_write_way;
  input logic s1_valid;
  input logic [WAY_W-1:0] s1_way;
  input logic s2_valid;
  input logic [WAY_W-1:0] s2_way;
  input logic s3_valid;
  input logic [WAY_W-1:0] s3_way;
  input logic inject_valid;
  input logic inject_take;
  input logic [SCH_FAU_DP_QUEUE_COUNT_W-1:0] rsp_count;
  input logic [SCH_FAU_DP_QUEUE_COUNT_W-1:0] post_count;
  input logic [SCH_FAU_DP_ACK_ID_W:0] ack_used;
  input logic [MOVE_ID_W:0] move_free;
  input logic s2_inject;
  input logic [SCH_UOP_W-1:0] s2_op;
  input logic s2_poisoned;
  input logic s2_buf_write;
  input logic s2_post;
  input logic s2_poison_post;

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

  wire exec_fire = exec_valid && exec_ready;
  wire fill_fire = fill_valid && fill_ready;

  logic [LINES-1:0] filling;
  int unsigned cycle;
  int unsigned last_exec[LINES];

  // Track fills and issues
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filling <= '0;
      cycle   <= 0;
      for (int w = 0; w < LINES; w++) begin
        last_exec[w] <= 0;
      end
    end else begin
      cycle <= cycle + 1;
      if (fill_done_valid) begin
        filling[fill_done_way] <= 1'b0;
      end
      if (fill_fire) begin
        filling[fill_way] <= 1'b1;
      end
      if (exec_fire) begin
        last_exec[exec_way0] <= cycle + SCH_FAU_RMW_GAP;
        if (exec_pair) begin
          last_exec[exec_way1] <= cycle + SCH_FAU_RMW_GAP;
        end
      end
    end
  end

  // RMW gap from the scheduler, and the read interlock behind it
  a_rmw_gap :
  assert property (@(posedge clk) disable iff (!check_on)
      exec_fire |-> (cycle >= last_exec[exec_way0]) && (!exec_pair || (cycle >= last_exec[exec_way1])))
  else $error("way issued again within %0d cycles", SCH_FAU_RMW_GAP);

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!check_on)
      bank_read |-> !(s1_valid && (s1_way == bank_read_way)) && !(s2_valid && (s2_way == bank_read_way)) &&
      !(s3_valid && (s3_way == bank_read_way)));

  // Bank ports and fills
  a_bank_one_access :
  assert property (@(posedge clk) disable iff (!check_on)
      bank_read && bank_write |-> (bank_read_way[BANK_LSB+:BANK_W] != bank_write_way[BANK_LSB+:BANK_W]));

  a_fill_unique :
  assert property (@(posedge clk) disable iff (!check_on) fill_fire |-> !filling[fill_way])
  else $error("second fill of way %0d before the first was written", fill_way);

  a_fill_done_owned :
  assert property (@(posedge clk) disable iff (!check_on) fill_done_valid |-> filling[fill_done_way])
  else $error("fill done for way %0d that had no fill", fill_done_way);

  // Move passes from the write-back side
  a_inject_take_valid :
  assert property (@(posedge clk) disable iff (!check_on) inject_take |-> inject_valid);

  a_inject_kept :
  assert property (@(posedge clk) disable iff (!check_on) inject_valid && !inject_take |=> inject_valid)
  else $error("move pass withdrawn before it was taken");

  a_inject_first :
  assert property (@(posedge clk) disable iff (!check_on) !(inject_valid && exec_ready))
  else $error("scheduler request taken while a move pass waits");

  // A poisoned line keeps its buffer copy, and only a move pass or a
  // write-back posts a write of it, marked for the write-back side
  a_poison_no_bank_write :
  assert property (@(posedge clk) disable iff (!check_on) s2_valid && s2_poisoned |-> !s2_buf_write)
  else $error("poisoned way %0d written back into the buffer", s2_way);

  a_poison_post_marked :
  assert property (@(posedge clk) disable iff (!check_on)
      s2_valid && s2_post |->
      (s2_poison_post == s2_poisoned) && (!s2_poisoned || s2_inject || (s2_op == SCH_UOP_WRBACK)))
  else
    $error(
        "write of way %0d posted with poison %0d, mark %0d", s2_way, s2_poisoned, s2_poison_post
    );

  // Credits returned by the write-back side
  a_credit_bounds :
  assert property (@(posedge clk) disable iff (!check_on)
      (rsp_count <= SCH_FAU_DP_RSP_DEPTH[SCH_FAU_DP_QUEUE_COUNT_W-1:0]) &&
      (post_count <= SCH_FAU_DP_POST_DEPTH[SCH_FAU_DP_QUEUE_COUNT_W-1:0]) &&
      (ack_used <= SCH_FAU_DP_ACKS[SCH_FAU_DP_ACK_ID_W:0]) && (move_free <= 4'd8));

endmodule

bind sch_fau_dp sch_fau_dp_checker #(
    .LINES     (LINES),
    .SET_WAYS  (SET_WAYS),
    .MOVE_SLOTS(MOVE_SLOTS)
) u_dp_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .exec_valid     (sch_fau_exec_valid),
    .exec_ready     (sch_fau_dp_exec_ready),
    .exec_way0      (sch_fau_exec_way0),
    .exec_way1      (sch_fau_exec_way1),
    .exec_pair      (sch_fau_exec_pair),
    .fill_valid     (sch_fau_fill_valid),
    .fill_ready     (sch_fau_dp_fill_ready),
    .fill_way       (sch_fau_fill_way),
    .fill_done_valid(sch_fau_dp_fill_done_valid),
    .fill_done_way  (sch_fau_dp_fill_done_way),
    .bank_read      (p0_fire && !cur_noread),
    .bank_read_way  (cur_way),
    .bank_write     (sch_fau_commit_write_s3),
    .bank_write_way (sch_fau_commit_way_s3),
    .s1_valid       (s1_valid),
    .s1_way         (s1_way),
    .s2_valid       (s2_valid),
    .s2_way         (s2_way),
    .s3_valid       (sch_fau_commit_valid_s3),
    .s3_way         (sch_fau_commit_way_s3),
    .inject_valid   (sch_fau_commit_inject_valid),
    .inject_take    (sch_fau_dp_inject_take),
    .rsp_count      (sch_fau_commit_rsp_count),
    .post_count     (sch_fau_commit_post_count),
    .ack_used       (sch_fau_commit_ack_used),
    .move_free      (sch_fau_commit_move_free),
    .s2_inject      (s2_inject),
    .s2_op          (s2_op),
    .s2_poisoned    (s2_poisoned),
    .s2_buf_write   (sch_fau_dp_buf_write_s2),
    .s2_post        (sch_fau_dp_post_s2),
    .s2_poison_post (sch_fau_dp_poison_post_s2)
);

module sch_fau_dp_commit_checker #(
    parameter integer LINES      = 256,
    parameter integer MOVE_SLOTS = 8
) (
    clk,
    rst_n,
    s2_valid,
    s2_way,
    s3_valid,
    s3_way,
    ursp_valid,
    ursp_ready,
    ursp_src,
    ursp_rid,
    ursp_status,
    ursp_applied,
    ursp_last,
    ursp_data,
    mem_wr_valid,
    mem_wr_ready,
    mem_wr_addr,
    mem_wr_tag,
    mem_wr_data,
    wrrsp_valid,
    wrrsp_ready,
    wrrsp_tag,
    post_push,
    post_count,
    rsp_push,
    rsp_count,
    ack_next,
    ack_busy,
    ack_free,
    ack_free_tag,
    ack_used,
    move_alloc,
    move_free
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"
  `include "sch_fau_dp_defs.vh"

  localparam integer WAY_W = $clog2(LINES);
  localparam integer MOVE_ID_W = $clog2(MOVE_SLOTS);

  localparam integer ACKS = SCH_FAU_DP_ACKS;
  localparam integer ACK_ID_W = SCH_FAU_DP_ACK_ID_W;
  localparam integer QUEUE_DEPTH = SCH_FAU_DP_RSP_DEPTH;

  input logic clk;
  input logic rst_n;
  input logic s2_valid;
  input logic [WAY_W-1:0] s2_way;
  input logic s3_valid;
  input logic [WAY_W-1:0] s3_way;
  input logic ursp_valid;
  input logic ursp_ready;
  input logic [1:0] ursp_src;
  input logic [SCH_FAU_RID_W-1:0] ursp_rid;
  input logic [SCH_FST_W-1:0] ursp_status;
  input logic ursp_applied;
  input logic ursp_last;
  input logic [SCH_DATA_W-1:0] ursp_data;
  input logic mem_wr_valid;
  input logic mem_wr_ready;
  input logic [SCH_LINE_W-1:0] mem_wr_addr;
  input logic [SCH_MEM_TAG_W-1:0] mem_wr_tag;
  input logic [SCH_DATA_W-1:0] mem_wr_data;
  input logic wrrsp_valid;
  input logic wrrsp_ready;
  input logic [SCH_MEM_TAG_W-1:0] wrrsp_tag;
  input logic post_push;
  input logic [2:0] post_count;
  input logic rsp_push;
  input logic [2:0] rsp_count;
  input logic [ACK_ID_W-1:0] ack_next;
  input logic [ACKS-1:0] ack_busy;
  input logic ack_free;
  input logic [ACK_ID_W-1:0] ack_free_tag;
  input logic [ACK_ID_W:0] ack_used;
  input logic move_alloc;
  input logic [MOVE_ID_W:0] move_free;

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

  wire ursp_fire = ursp_valid && ursp_ready;
  wire post_fire = mem_wr_valid && mem_wr_ready;
  wire ack_fire = wrrsp_valid && wrrsp_ready;

  logic [(1<<SCH_MEM_TAG_W)-1:0] in_flight;

  // Track posted writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      if (ack_fire) begin
        in_flight[wrrsp_tag] <= 1'b0;
      end
      if (post_fire) begin
        in_flight[mem_wr_tag] <= 1'b1;
      end
    end
  end

  // Stage 3 takes every operated pass on the next edge
  a_stage3_follows :
  assert property (@(posedge clk) disable iff (!check_on) s2_valid |=> s3_valid && (s3_way == $past(
      s2_way
  )));

  a_stage3_only_from_stage2 :
  assert property (@(posedge clk) disable iff (!check_on) !s2_valid |=> !s3_valid);

  // Every posted write is acknowledged exactly once
  a_post_unique :
  assert property (@(posedge clk) disable iff (!check_on) post_fire |-> !in_flight[mem_wr_tag])
  else $error("write tag %0d reused while in flight", mem_wr_tag);

  a_ack_owned :
  assert property (@(posedge clk) disable iff (!check_on) ack_fire |-> in_flight[wrrsp_tag])
  else $error("acknowledgment for idle write tag %0d", wrrsp_tag);

  // Acknowledgment table
  a_ack_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!check_on) post_push |-> !ack_busy[ack_next])
  else $error("acknowledgment entry %0d allocated twice", ack_next);

  a_ack_free_busy_entry :
  assert property (@(posedge clk) disable iff (!check_on) ack_free |-> ack_busy[ack_free_tag])
  else $error("idle acknowledgment entry %0d freed", ack_free_tag);

  a_ack_used_bound :
  assert property (@(posedge clk) disable iff (!check_on) ack_used <= ACKS[ACK_ID_W:0]);

  a_ack_used_exact :
  assert property (@(posedge clk) disable iff (!check_on) ack_used == (ACK_ID_W + 1)'($countones(
      ack_busy
  )));

  // Queue and context credits
  a_post_no_overflow :
  assert property (@(posedge clk) disable iff (!check_on)
      post_push |-> (post_count < QUEUE_DEPTH[2:0]) || post_fire);

  a_rsp_no_overflow :
  assert property (@(posedge clk) disable iff (!check_on)
      rsp_push |-> (rsp_count < QUEUE_DEPTH[2:0]) || ursp_fire);

  a_move_context_free :
  assert property (@(posedge clk) disable iff (!check_on) move_alloc |-> move_free != '0)
  else $error("move started with no free context");

  // Held outputs stay stable
  a_ursp_held :
  assert property (@(posedge clk) disable iff (!check_on)
      ursp_valid && !ursp_ready |=> ursp_valid && $stable(
      {ursp_src, ursp_rid}
  ) && $stable(
      ursp_status
  ) && $stable(
      ursp_applied
  ) && $stable(
      ursp_last
  ) && $stable(
      ursp_data
  ));

  a_post_held :
  assert property (@(posedge clk) disable iff (!check_on)
      mem_wr_valid && !mem_wr_ready |=> mem_wr_valid && $stable(
      mem_wr_addr
  ) && $stable(
      mem_wr_tag
  ) && $stable(
      mem_wr_data
  ));

endmodule

bind sch_fau_dp_commit sch_fau_dp_commit_checker #(
    .LINES     (LINES),
    .MOVE_SLOTS(MOVE_SLOTS)
) u_dp_commit_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s2_valid    (sch_fau_dp_valid_s2),
    .s2_way      (sch_fau_dp_way_s2),
    .s3_valid    (s3_valid),
    .s3_way      (s3_way),
    .ursp_valid  (sch_fau_ursp_valid),
    .ursp_ready  (selected_ready),
    .ursp_src    (sch_fau_ursp_src),
    .ursp_rid    (sch_fau_ursp_rid),
    .ursp_status (sch_fau_ursp_status),
    .ursp_applied(sch_fau_ursp_applied),
    .ursp_last   (sch_fau_ursp_last),
    .ursp_data   (sch_fau_ursp_data),
    .mem_wr_valid(sch_fau_mem_wr_valid),
    .mem_wr_ready(sch_mem_fau_wr_ready),
    .mem_wr_addr (sch_fau_mem_wr_addr),
    .mem_wr_tag  (sch_fau_mem_wr_tag),
    .mem_wr_data (sch_fau_mem_wr_data),
    .wrrsp_valid (sch_mem_fau_wrrsp_valid),
    .wrrsp_ready (sch_fau_mem_wrrsp_ready),
    .wrrsp_tag   (sch_mem_fau_wrrsp_tag),
    .post_push   (post_push),
    .post_count  (post_count),
    .rsp_push    (s3_valid && s3_rsp),
    .rsp_count   (rsp_count),
    .ack_next    (ack_next),
    .ack_busy    (ack_busy),
    .ack_free    (a1_advance),
    .ack_free_tag(a1_tag),
    .ack_used    (ack_used),
    .move_alloc  (s3_valid && s3_move_alloc),
    .move_free   (sch_fau_commit_move_free)
);

module sch_fau_dp_answer_checker #(
    parameter integer RQID_W = 8,
    parameter integer WAY_W = 8,
    parameter integer FAR_TAGS = 64,
    parameter integer ENG_RSP_BEATS = 128,
    parameter integer FAR_TAG_W = $clog2(FAR_TAGS)
) (
    clk,
    rst_n,
    sch_fau_exec_valid,
    sch_fau_dp_exec_ready,
    sch_fau_exec_src,
    sch_fau_exec_rid,
    sch_fau_exec_op,
    sch_fau_ursp_valid,
    sch_fau_ursp_src,
    sch_fau_ursp_rid,
    sch_fau_ursp_last,
    sch_fau_host_ursp_ready,
    sch_fau_far_ursp_ready,
    sch_fau_eng_ursp_ready,
    sch_fau_exec_rqid,
    sch_fau_dp_release_valid,
    sch_fau_dp_release_rqid,
    sch_fau_dp_wrpost_valid,
    sch_fau_dp_wrpost_way,
    sch_fau_dp_wrack_valid,
    sch_fau_dp_wrack_way,
    sch_fau_fill_valid,
    sch_fau_dp_fill_ready,
    sch_fau_fill_way,
    sch_fau_dp_fill_done_valid,
    sch_fau_dp_fill_done_way,
    sch_fau_host_ureq_valid,
    sch_fau_host_ureq_rid,
    sch_fau_alloc_host_ready,
    sch_fau_far_ureq_valid,
    sch_fau_far_ureq_rid,
    sch_fau_alloc_far_ready,
    sch_fau_eng_ureq_valid,
    sch_fau_eng_ureq_rid,
    sch_fau_alloc_eng_ready,
    far_rsp_valid,
    far_rsp_ready,
    far_rsp_tag,
    far_rsp_last,
    sch_fau_ctx_rsp_valid,
    sch_ctx_fau_rsp_ready,
    sch_fau_ctx_rsp_tag,
    sch_fau_ctx_rsp_last,
    sch_fau_cmp_rsp_valid,
    sch_cmp_fau_rsp_ready,
    sch_fau_cmp_rsp_tag,
    sch_fau_cmp_rsp_last,
    sch_fau_bfs_rsp_valid,
    sch_bfs_fau_rsp_ready,
    sch_fau_bfs_rsp_tag,
    sch_fau_bfs_rsp_last,
    sch_fau_mov_rsp_valid,
    sch_mov_fau_rsp_ready,
    sch_fau_mov_rsp_tag,
    sch_fau_mov_rsp_last
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  input logic clk;
  input logic rst_n;
  input logic sch_fau_exec_valid;
  input logic sch_fau_dp_exec_ready;
  input logic [1:0] sch_fau_exec_src;
  input logic [SCH_FAU_RID_W-1:0] sch_fau_exec_rid;
  input logic [SCH_UOP_W-1:0] sch_fau_exec_op;
  input logic sch_fau_ursp_valid;
  input logic [1:0] sch_fau_ursp_src;
  input logic [SCH_FAU_RID_W-1:0] sch_fau_ursp_rid;
  input logic sch_fau_ursp_last;
  input logic sch_fau_host_ursp_ready;
  input logic sch_fau_far_ursp_ready;
  input logic sch_fau_eng_ursp_ready;
  input logic [RQID_W-1:0] sch_fau_exec_rqid;
  input logic sch_fau_dp_release_valid;
  input logic [RQID_W-1:0] sch_fau_dp_release_rqid;
  input logic sch_fau_dp_wrpost_valid;
  input logic [WAY_W-1:0] sch_fau_dp_wrpost_way;
  input logic sch_fau_dp_wrack_valid;
  input logic [WAY_W-1:0] sch_fau_dp_wrack_way;
  input logic sch_fau_fill_valid;
  input logic sch_fau_dp_fill_ready;
  input logic [WAY_W-1:0] sch_fau_fill_way;
  input logic sch_fau_dp_fill_done_valid;
  input logic [WAY_W-1:0] sch_fau_dp_fill_done_way;
  input logic sch_fau_host_ureq_valid;
  input logic [SCH_FAU_RID_W-1:0] sch_fau_host_ureq_rid;
  input logic sch_fau_alloc_host_ready;
  input logic sch_fau_far_ureq_valid;
  input logic [SCH_FAU_RID_W-1:0] sch_fau_far_ureq_rid;
  input logic sch_fau_alloc_far_ready;
  input logic sch_fau_eng_ureq_valid;
  input logic [SCH_FAU_RID_W-1:0] sch_fau_eng_ureq_rid;
  input logic sch_fau_alloc_eng_ready;
  input logic far_rsp_valid;
  input logic far_rsp_ready;
  input logic [FAR_TAG_W-1:0] far_rsp_tag;
  input logic far_rsp_last;
  input logic sch_fau_ctx_rsp_valid;
  input logic sch_ctx_fau_rsp_ready;
  input logic [SCH_ETAG_W-1:0] sch_fau_ctx_rsp_tag;
  input logic sch_fau_ctx_rsp_last;
  input logic sch_fau_cmp_rsp_valid;
  input logic sch_cmp_fau_rsp_ready;
  input logic [SCH_ETAG_W-1:0] sch_fau_cmp_rsp_tag;
  input logic sch_fau_cmp_rsp_last;
  input logic sch_fau_bfs_rsp_valid;
  input logic sch_bfs_fau_rsp_ready;
  input logic [SCH_ETAG_W-1:0] sch_fau_bfs_rsp_tag;
  input logic sch_fau_bfs_rsp_last;
  input logic sch_fau_mov_rsp_valid;
  input logic sch_mov_fau_rsp_ready;
  input logic [SCH_ETAG_W-1:0] sch_fau_mov_rsp_tag;
  input logic sch_fau_mov_rsp_last;

  localparam integer KEY_W = 2 + SCH_FAU_RID_W;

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

  logic ursp_ready;

  always_comb begin
    case (sch_fau_ursp_src)
      SCH_FAU_SRC_HOST: ursp_ready = sch_fau_host_ursp_ready;
      SCH_FAU_SRC_FAR: ursp_ready = sch_fau_far_ursp_ready;
      default: ursp_ready = sch_fau_eng_ursp_ready;
    endcase
  end

  wire exec_fire = sch_fau_exec_valid && sch_fau_dp_exec_ready;
  wire ursp_fire = sch_fau_ursp_valid && ursp_ready;
  wire answered = (sch_fau_exec_op != SCH_UOP_WRBACK);
  wire [KEY_W-1:0] exec_key = {sch_fau_exec_src, sch_fau_exec_rid};
  wire [KEY_W-1:0] ursp_key = {sch_fau_ursp_src, sch_fau_ursp_rid};

  logic [(1<<KEY_W)-1:0] awaiting;
  logic [(1<<KEY_W)-1:0] two_beats;
  logic [(1<<KEY_W)-1:0] first_seen;
  logic [(1<<KEY_W)-1:0] sent;
  logic [(1<<RQID_W)-1:0] move_waiting;
  logic [7:0] posts_open[1<<WAY_W];
  logic [7:0] fills_open[1<<WAY_W];
  logic [FAR_TAGS-1:0] far_tail;
  int far_tail_age[FAR_TAGS];
  logic far_tail_late;
  logic [3*(1<<SCH_ETAG_W)-1:0] eng_tail;
  int eng_tail_age[3*(1<<SCH_ETAG_W)];
  logic eng_tail_late;

  // Track requests between the two datapath halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting <= '0;
    end else begin
      if (ursp_fire && sch_fau_ursp_last) begin
        awaiting[ursp_key] <= 1'b0;
      end
      if (exec_fire && answered) begin
        awaiting[exec_key] <= 1'b1;
      end
    end
  end

  // Beats of each answer, release of each MOVE, posts and fills per way
  wire host_ureq_fire = sch_fau_host_ureq_valid && sch_fau_alloc_host_ready;
  wire far_ureq_fire = sch_fau_far_ureq_valid && sch_fau_alloc_far_ready;
  wire eng_ureq_fire = sch_fau_eng_ureq_valid && sch_fau_alloc_eng_ready;
  wire far_held = far_rsp_valid && !far_rsp_ready;
  wire eng_held = (sch_fau_ctx_rsp_valid && !sch_ctx_fau_rsp_ready) ||
      (sch_fau_cmp_rsp_valid && !sch_cmp_fau_rsp_ready) ||
      (sch_fau_bfs_rsp_valid && !sch_bfs_fau_rsp_ready) ||
      (sch_fau_mov_rsp_valid && !sch_mov_fau_rsp_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen <= '0;
      sent <= '0;
      move_waiting <= '0;
      far_tail <= '0;
      for (int w = 0; w < (1 << WAY_W); w++) begin
        posts_open[w] <= '0;
        fills_open[w] <= '0;
      end
      for (int t = 0; t < FAR_TAGS; t++) far_tail_age[t] <= 0;
      eng_tail <= '0;
      for (int t = 0; t < 3 * (1 << SCH_ETAG_W); t++) eng_tail_age[t] <= 0;
    end else begin
      if (ursp_fire) begin
        first_seen[ursp_key] <= !sch_fau_ursp_last;
        if (sch_fau_ursp_last) sent[ursp_key] <= 1'b0;
      end
      if (exec_fire && answered) begin
        two_beats[exec_key] <= (sch_fau_exec_op == SCH_UOP_READ2) || (sch_fau_exec_op == SCH_UOP_RD2);
        first_seen[exec_key] <= 1'b0;
      end
      if (host_ureq_fire) sent[{SCH_FAU_SRC_HOST, sch_fau_host_ureq_rid}] <= 1'b1;
      if (far_ureq_fire) sent[{SCH_FAU_SRC_FAR, sch_fau_far_ureq_rid}] <= 1'b1;
      if (eng_ureq_fire) sent[{SCH_FAU_SRC_ENG, sch_fau_eng_ureq_rid}] <= 1'b1;
      if (sch_fau_dp_release_valid) move_waiting[sch_fau_dp_release_rqid] <= 1'b0;
      if (exec_fire && sch_fau_exec_op == SCH_UOP_MOVE) move_waiting[sch_fau_exec_rqid] <= 1'b1;
      for (int w = 0; w < (1 << WAY_W); w++) begin
        posts_open[w] <= posts_open[w] + 8'(sch_fau_dp_wrpost_valid && sch_fau_dp_wrpost_way == w) -
            8'(sch_fau_dp_wrack_valid && sch_fau_dp_wrack_way == w);
        fills_open[w] <= fills_open[w] +
            8'(sch_fau_fill_valid && sch_fau_dp_fill_ready && sch_fau_fill_way == w) -
            8'(sch_fau_dp_fill_done_valid && sch_fau_dp_fill_done_way == w);
      end
      for (int t = 0; t < FAR_TAGS; t++) begin
        if (far_tail[t] && !far_held) far_tail_age[t] <= far_tail_age[t] + 1;
      end

      // Follow an engine tag from its last datapath beat to its last port beat
      for (int t = 0; t < 3 * (1 << SCH_ETAG_W); t++) begin
        if (eng_tail[t] && !eng_held) eng_tail_age[t] <= eng_tail_age[t] + 1;
      end
      if (sch_fau_ctx_rsp_valid && sch_ctx_fau_rsp_ready && sch_fau_ctx_rsp_last)
        eng_tail[{2'd0, sch_fau_ctx_rsp_tag}] <= 1'b0;
      if (sch_fau_cmp_rsp_valid && sch_cmp_fau_rsp_ready && sch_fau_cmp_rsp_last)
        eng_tail[{2'd0, sch_fau_cmp_rsp_tag}] <= 1'b0;
      if (sch_fau_bfs_rsp_valid && sch_bfs_fau_rsp_ready && sch_fau_bfs_rsp_last)
        eng_tail[{2'd1, sch_fau_bfs_rsp_tag}] <= 1'b0;
      if (sch_fau_mov_rsp_valid && sch_mov_fau_rsp_ready && sch_fau_mov_rsp_last)
        eng_tail[{2'd2, sch_fau_mov_rsp_tag}] <= 1'b0;
      if (ursp_fire && sch_fau_ursp_last && sch_fau_ursp_src == SCH_FAU_SRC_ENG) begin
        eng_tail[sch_fau_ursp_rid] <= 1'b1;
        eng_tail_age[sch_fau_ursp_rid] <= 0;
      end

      // Follow a far-atomic tag from its last datapath beat to its last port beat
      if (far_rsp_valid && far_rsp_ready && far_rsp_last) far_tail[far_rsp_tag] <= 1'b0;
      if (ursp_fire && sch_fau_ursp_last && sch_fau_ursp_src == SCH_FAU_SRC_FAR) begin
        far_tail[sch_fau_ursp_rid[FAR_TAG_W-1:0]] <= 1'b1;
        far_tail_age[sch_fau_ursp_rid[FAR_TAG_W-1:0]] <= 0;
      end
    end
  end

  // Every request is answered exactly once
  a_exec_unique :
  assert property (@(posedge clk) disable iff (!check_on) exec_fire && answered |-> !awaiting[exec_key])
  else $error("request %h issued while an earlier one with its id is unanswered", exec_key);

  a_rsp_owned :
  assert property (@(posedge clk) disable iff (!check_on) ursp_fire |-> awaiting[ursp_key])
  else $error("response %h has no request", ursp_key);

  // A two-beat answer is not last on its first beat, any other beat is last
  a_rsp_beats :
  assert property (@(posedge clk) disable iff (!check_on)
      ursp_fire |-> sch_fau_ursp_last == (!two_beats[ursp_key] || first_seen[ursp_key]))
  else $error("response %h has the wrong last flag", ursp_key);

  // A front-end sends a request id again only once its last answer is back
  a_ureq_fresh :
  assert property (@(posedge clk) disable iff (!check_on)
      (!host_ureq_fire || !sent[{SCH_FAU_SRC_HOST, sch_fau_host_ureq_rid}]) &&
      (!far_ureq_fire || !sent[{SCH_FAU_SRC_FAR, sch_fau_far_ureq_rid}]) &&
      (!eng_ureq_fire || !sent[{SCH_FAU_SRC_ENG, sch_fau_eng_ureq_rid}]))
  else $error("request id sent again while its answer is open");

  // A release names an issued MOVE that waits for it
  a_release_waiting :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_dp_release_valid |-> move_waiting[sch_fau_dp_release_rqid])
  else $error("release of %0d, which no MOVE waits for", sch_fau_dp_release_rqid);

  // Acknowledgments follow posts, fill completions follow fills, per way
  a_wrack_posted :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_dp_wrack_valid |-> posts_open[sch_fau_dp_wrack_way] != 0)
  else $error("write acknowledgment for way %0d with no post", sch_fau_dp_wrack_way);

  a_fill_done_filled :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_dp_fill_done_valid |-> fills_open[sch_fau_dp_fill_done_way] != 0)
  else $error("fill completion for way %0d with no fill", sch_fau_dp_fill_done_way);

  // A far-atomic answer reaches the port within 2 FAR_TAGS + 2 unheld
  // cycles of its last datapath beat
  always_comb begin
    far_tail_late = 1'b0;
    for (int t = 0; t < FAR_TAGS; t++) begin
      if (far_tail[t] && far_tail_age[t] > 2 * FAR_TAGS + 2) far_tail_late = 1'b1;
    end
  end

  always_comb begin
    eng_tail_late = 1'b0;
    for (int t = 0; t < 3 * (1 << SCH_ETAG_W); t++) begin
      if (eng_tail[t] && eng_tail_age[t] > ENG_RSP_BEATS + 4) eng_tail_late = 1'b1;
    end
  end

  // An engine answer reaches its port within ENG_RSP_BEATS + 4 unheld
  // cycles of its last datapath beat
  a_eng_tail_bound :
  assert property (@(posedge clk) disable iff (!check_on) !eng_tail_late)
  else $error("an engine answer waits too long at its port");

  a_far_tail_bound :
  assert property (@(posedge clk) disable iff (!check_on) !far_tail_late)
  else $error("a far-atomic answer waits too long at the port");

endmodule

bind sch_fau sch_fau_dp_answer_checker #(
    .RQID_W(RQID_W),
    .WAY_W(WAY_W),
    .FAR_TAGS(FAR_TAGS),
    .ENG_RSP_BEATS(ENG_RSP_BEATS)
) u_dp_answer_checker (.*);
