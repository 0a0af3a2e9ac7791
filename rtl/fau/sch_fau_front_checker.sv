// Far-atomic unit front-end checker
module sch_fau_front_checker #(
    parameter int HOST_SLOTS = 32,
    parameter int FAR_TAGS = 64,
    parameter int SLOT_W = $clog2(HOST_SLOTS),
    parameter int TAG_W = $clog2(FAR_TAGS)
) (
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

    input logic [ 2:0] host_ar_count,
    input logic [ 2:0] host_aw_count,
    input logic [ 1:0] host_w_count,
    input logic [HOST_SLOTS-1:0] host_slot_busy,
    input logic [HOST_SLOTS-1:0] host_slot_done,
    input logic [HOST_SLOTS-1:0] host_slot_write,
    input logic        host_alloc,
    input logic [ 4:0] host_alloc_slot,
    input logic [HOST_SLOTS*HOST_SLOTS-1:0] host_older,
    input logic [HOST_SLOTS-1:0] host_slot_zero,
    input logic        host_r_pick,
    input logic        host_r_final,
    input logic        host_r_burst,
    input logic [ 4:0] host_r_slot,
    input logic        host_b_pick,
    input logic [ 4:0] host_b_slot,
    input logic [ 2:0] far_req_count,
    input logic [15:0] far_slot_busy,
    input logic [FAR_TAGS-1:0] far_tag_done,
    input logic [FAR_TAGS-1:0] far_tag_beat,
    input logic [FAR_TAGS-1:0] far_tag_busy,
    input logic        far_accept,
    input logic [TAG_W-1:0] far_head_tag,
    input logic [ 3:0] far_new_slot,
    input logic [TAG_W-1:0] far_rsp_tag,
    input logic        far_head_two,
    input logic [ 3:0] eng_out_valid,
    input logic [ 1:0] eng_q_count0,
    input logic [ 1:0] eng_q_count1,
    input logic [ 1:0] eng_q_count2,
    input logic [ 3:0] err_in_valid,
    input logic [ 3:0] err_push,

    input logic         s_axi_arvalid,
    input logic         s_axi_arready,
    input logic         s_axi_awvalid,
    input logic         s_axi_awready,
    input logic         s_axi_rvalid,
    input logic         s_axi_rready,
    input logic         s_axi_rlast,
    input logic         s_axi_bvalid,
    input logic         s_axi_bready,
    input logic         sch_fau_mem_rd_valid,
    input logic         sch_mem_fau_rd_ready,
    input logic [ 41:0] sch_fau_mem_rd_addr,
    input logic [  7:0] sch_fau_mem_rd_tag,
    input logic         sch_mem_fau_rdrsp_valid,
    input logic         sch_fau_mem_rdrsp_ready,
    input logic [  7:0] sch_mem_fau_rdrsp_tag,
    input logic [  1:0] sch_mem_fau_rdrsp_err,
    input logic         sch_fau_exec_valid,
    input logic         sch_fau_dp_exec_ready,
    input logic [  1:0] sch_fau_exec_src,
    input logic [  9:0] sch_fau_exec_rid,
    input logic [  3:0] sch_fau_exec_op,
    input logic [ 41:0] sch_fau_exec_line0,
    input logic [ 63:0] sch_fau_exec_wstrb,
    input logic [  2:0] sch_fau_ursp_status,
    input logic [  1:0] sch_reg_fau_ecc_inject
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
      host_slot_busy[sch_fau_host_ureq_rid[SLOT_W-1:0]] && !host_slot_done[sch_fau_host_ureq_rid[SLOT_W-1:0]])
  else $error("sch_fau_host: malformed request or request without a reserved slot");
  a_far_pair :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_far_ureq_valid |-> sch_fau_far_ureq_pair == (sch_fau_far_ureq_op == UOP_READ2 &&
                                 sch_fau_far_ureq_line0 != sch_fau_far_ureq_line1) &&
      far_tag_busy[sch_fau_far_ureq_rid[TAG_W-1:0]])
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
      host_slot_busy[sch_fau_ursp_rid[SLOT_W-1:0]] && !host_slot_done[sch_fau_ursp_rid[SLOT_W-1:0]] &&
      sch_fau_ursp_rid[9:5] == 5'd0)
  else $error("sch_fau_host: response for a slot that is not waiting");
  a_far_rsp_tag :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_ursp_valid && sch_fau_far_ursp_ready && sch_fau_ursp_src == SRC_FAR |->
      far_tag_busy[sch_fau_ursp_rid[TAG_W-1:0]])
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
  ) |-> sch_fau_host_ursp_ready && sch_fau_far_ursp_ready && sch_fau_eng_ursp_ready)
  else $error("sch_fau: a front-end dropped its response ready");

  // Queue bounds
  a_queue_bounds :
  assert property (@(posedge clk) disable iff (!check_on)
      host_ar_count <= 4 && host_aw_count <= 4 && host_w_count <= 2 && far_req_count <= 4 &&
      eng_q_count0 <= 2 && eng_q_count1 <= 2 && eng_q_count2 <= 2)
  else $error("sch_fau front-end: input queue overflow");

  // Slot bookkeeping
  a_host_alloc_free :
  assert property (@(posedge clk) disable iff (!check_on)
      host_alloc |-> !host_slot_busy[host_alloc_slot])
  else $error("sch_fau_host: allocated a busy slot");
  // Check a busy slot waits only for busy slots of its own direction
  logic [HOST_SLOTS-1:0] host_older_bad;

  always_comb begin
    for (int slot = 0; slot < HOST_SLOTS; slot++) begin
      host_older_bad[slot] = host_slot_busy[slot] &&
          ((host_older[slot*HOST_SLOTS+:HOST_SLOTS] & ~host_slot_busy) != '0 ||
          (host_older[slot*HOST_SLOTS+:HOST_SLOTS] & (host_slot_write ^
          {HOST_SLOTS{host_slot_write[slot]}})) != '0 ||
          host_older[slot*HOST_SLOTS+slot]);
    end
  end

  a_host_older :
  assert property (@(posedge clk) disable iff (!check_on) host_older_bad == '0)
  else $error("sch_fau_host: a slot waits for a free slot, itself or the other direction");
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

  // Count accepted host transactions that are not yet answered
  int host_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_open <= 0;
    end else begin
      host_open <= host_open + int'(s_axi_arvalid && s_axi_arready) +
          int'(s_axi_awvalid && s_axi_awready) - int'(s_axi_rvalid && s_axi_rready && s_axi_rlast) -
          int'(s_axi_bvalid && s_axi_bready);
    end
  end

  a_host_open_limit :
  assert property (@(posedge clk) disable iff (!check_on) host_open <= 32)
  else $error("sch_fau_host: %0d accepted transactions unanswered, limit 32", host_open);

  // Shadow the fill outcome of each READ2 line from acceptance to issue
  localparam logic [1:0] MEM_OK = 2'd0;
  localparam logic [1:0] MEM_POISON = 2'd2;
  localparam logic [2:0] FST_OK = 3'd0;
  localparam logic [2:0] FST_MEM_ERROR = 3'd2;
  localparam logic [2:0] FST_POISONED = 3'd3;

  logic [41:0] fill_line[256];
  logic [FAR_TAGS-1:0] read2_live;
  logic [FAR_TAGS-1:0] read2_issued;
  logic [FAR_TAGS-1:0] read2_second;
  logic [41:0] read2_line0[FAR_TAGS];
  logic [41:0] read2_line1[FAR_TAGS];
  logic [1:0] read2_err0[FAR_TAGS];
  logic [1:0] read2_err1[FAR_TAGS];
  logic [FAR_TAGS-1:0] read2_fresh0;
  logic [FAR_TAGS-1:0] read2_fresh1;
  logic ecc_used;

  wire fill_req_take = sch_fau_mem_rd_valid && sch_mem_fau_rd_ready;
  wire fill_rsp_take = sch_mem_fau_rdrsp_valid && sch_fau_mem_rdrsp_ready;
  wire [41:0] fill_rsp_line = fill_line[sch_mem_fau_rdrsp_tag];
  wire read2_take = sch_fau_far_ureq_valid && sch_fau_alloc_far_ready &&
      (sch_fau_far_ureq_op == UOP_READ2);
  wire exec_take = sch_fau_exec_valid && sch_fau_dp_exec_ready;
  wire full_store = exec_take && (sch_fau_exec_op == UOP_WRITE) && (&sch_fau_exec_wstrb);
  wire read2_issue = exec_take && (sch_fau_exec_src == SRC_FAR) &&
      (sch_fau_exec_op == UOP_READ2);
  wire far_beat = sch_fau_ursp_valid && sch_fau_far_ursp_ready && (sch_fau_ursp_src == SRC_FAR);
  wire [TAG_W-1:0] beat_tag = sch_fau_ursp_rid[TAG_W-1:0];
  wire beat_read2 = far_beat && read2_live[beat_tag] && read2_issued[beat_tag];
  wire [1:0] beat_err = read2_second[beat_tag] ? read2_err1[beat_tag] : read2_err0[beat_tag];
  wire beat_fresh = read2_second[beat_tag] ? read2_fresh1[beat_tag] : read2_fresh0[beat_tag];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read2_live   <= '0;
      read2_issued <= '0;
      read2_second <= '0;
      read2_fresh0 <= '0;
      read2_fresh1 <= '0;
      ecc_used     <= 1'b0;
    end else begin
      if (sch_reg_fau_ecc_inject != 2'd0) ecc_used <= 1'b1;
      if (fill_req_take) fill_line[sch_fau_mem_rd_tag] <= sch_fau_mem_rd_addr;

      // Record the latest fill of each line, and forget it after a full-line store
      for (int t = 0; t < FAR_TAGS; t++) begin
        if (read2_live[t] && !read2_issued[t]) begin
          if (fill_rsp_take && (read2_line0[t] == fill_rsp_line)) begin
            read2_err0[t]   <= sch_mem_fau_rdrsp_err;
            read2_fresh0[t] <= 1'b1;
          end
          if (fill_rsp_take && (read2_line1[t] == fill_rsp_line)) begin
            read2_err1[t]   <= sch_mem_fau_rdrsp_err;
            read2_fresh1[t] <= 1'b1;
          end
          if (full_store && (read2_line0[t] == sch_fau_exec_line0)) read2_err0[t] <= MEM_OK;
          if (full_store && (read2_line1[t] == sch_fau_exec_line0)) read2_err1[t] <= MEM_OK;
        end
      end

      if (read2_issue) read2_issued[sch_fau_exec_rid[TAG_W-1:0]] <= 1'b1;
      if (beat_read2) begin
        read2_second[beat_tag] <= !sch_fau_ursp_last;
        if (sch_fau_ursp_last) begin
          read2_live[beat_tag]   <= 1'b0;
          read2_issued[beat_tag] <= 1'b0;
        end
      end
      if (read2_take) begin
        read2_live[sch_fau_far_ureq_rid[TAG_W-1:0]]   <= 1'b1;
        read2_issued[sch_fau_far_ureq_rid[TAG_W-1:0]] <= 1'b0;
        read2_second[sch_fau_far_ureq_rid[TAG_W-1:0]] <= 1'b0;
        read2_line0[sch_fau_far_ureq_rid[TAG_W-1:0]]  <= sch_fau_far_ureq_line0;
        read2_line1[sch_fau_far_ureq_rid[TAG_W-1:0]]  <= sch_fau_far_ureq_line1;
        read2_err0[sch_fau_far_ureq_rid[TAG_W-1:0]]   <= MEM_OK;
        read2_err1[sch_fau_far_ureq_rid[TAG_W-1:0]]   <= MEM_OK;
        read2_fresh0[sch_fau_far_ureq_rid[TAG_W-1:0]] <= 1'b0;
        read2_fresh1[sch_fau_far_ureq_rid[TAG_W-1:0]] <= 1'b0;
      end
    end
  end

  // A READ2 beat fails with its own line's fill and never with the other line's. A
  // line freshly filled without error can only turn POISONED through injected ECC faults.
  a_read2_own_fail :
  assert property (@(posedge clk) disable iff (!check_on)
      beat_read2 && (beat_err != MEM_OK) |->
      sch_fau_ursp_status == ((beat_err == MEM_POISON) ? FST_POISONED : FST_MEM_ERROR))
  else $error("sch_fau_far: READ2 tag %0d beat %0d status %0d, own line's fill error %0d",
              $sampled(beat_tag), $sampled(read2_second[beat_tag]), $sampled(sch_fau_ursp_status),
              $sampled(beat_err));
  a_read2_own_good :
  assert property (@(posedge clk) disable iff (!check_on)
      beat_read2 && (beat_err == MEM_OK) |-> (sch_fau_ursp_status != FST_MEM_ERROR) &&
      (!beat_fresh || ecc_used || (sch_fau_ursp_status == FST_OK)))
  else $error("sch_fau_far: READ2 tag %0d beat %0d status %0d after a good fill of its line",
              $sampled(beat_tag), $sampled(read2_second[beat_tag]), $sampled(sch_fau_ursp_status));

  c_read2_split :
  cover property (@(posedge clk) disable iff (!check_on)
      beat_read2 && (read2_err0[beat_tag] == MEM_OK) != (read2_err1[beat_tag] == MEM_OK));
  c_host_open_full :
  cover property (@(posedge clk) disable iff (!check_on) host_open == 32);
  c_host_err :
  cover property (@(posedge clk) disable iff (!check_on) sch_fau_host_err_valid);
  c_far_err :
  cover property (@(posedge clk) disable iff (!check_on) sch_fau_far_err_valid);
  c_host_full :
  cover property (@(posedge clk) disable iff (!check_on) &host_slot_busy);
  // Host tail bound. A slot's wait starts once the datapath has answered it
  // and no earlier transaction of its ID and direction is open at the port,
  // and counts the cycles in which its channel is not held, until its last
  // beat is taken. Each beat of another transaction that the channel picks
  // meanwhile adds one cycle to the bound, so a read ahead adds its ARLEN + 1
  // beats and a write ahead its one response. At most HOST_SLOTS - 1
  // transactions go ahead, one from each other slot.
  localparam int HOST_TAIL_BASE = 2;

  logic [HOST_SLOTS-1:0] host_r_behind;
  logic [HOST_SLOTS-1:0] host_b_behind;
  logic [HOST_SLOTS-1:0] host_tail_start;
  logic [HOST_SLOTS-1:0] host_tail;
  logic [HOST_SLOTS-1:0] host_tail_on;
  int host_tail_age[HOST_SLOTS];
  int host_tail_now[HOST_SLOTS];
  int host_tail_beats[HOST_SLOTS];
  int host_tail_beats_now[HOST_SLOTS];
  int host_tail_ahead[HOST_SLOTS];
  int host_tail_ahead_now[HOST_SLOTS];
  logic host_r_tail;
  logic host_b_tail;
  int host_r_tail_age;
  int host_b_tail_age;
  int host_r_tail_beats;
  int host_b_tail_beats;
  logic host_tail_late;
  wire host_r_held = s_axi_rvalid && !s_axi_rready;
  wire host_b_held = s_axi_bvalid && !s_axi_bready;
  wire host_r_sent = host_r_pick && host_r_final;

  // Mark the slots whose older transaction waits in a response register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_r_behind <= '0;
      host_b_behind <= '0;
    end else begin
      if (s_axi_rvalid && s_axi_rready && s_axi_rlast) host_r_behind <= '0;
      if (s_axi_bvalid && s_axi_bready) host_b_behind <= '0;
      for (int slot = 0; slot < HOST_SLOTS; slot++) begin
        if (host_r_sent) host_r_behind[slot] <= host_older[slot*HOST_SLOTS+host_r_slot];
        if (host_b_pick) host_b_behind[slot] <= host_older[slot*HOST_SLOTS+host_b_slot];
      end
    end
  end

  // Count the first cycle of a wait too, as the proof does. A burst already
  // under way when a read's wait starts is one transaction ahead of it.
  always_comb begin
    for (int slot = 0; slot < HOST_SLOTS; slot++) begin
      host_tail_start[slot] = host_slot_busy[slot] && host_slot_done[slot] &&
          !host_slot_zero[slot] && host_older[slot*HOST_SLOTS+:HOST_SLOTS] == '0 &&
          !(host_slot_write[slot] ? host_b_behind[slot] : host_r_behind[slot]);
      host_tail_on[slot] = host_tail[slot] || host_tail_start[slot];
      host_tail_now[slot] = host_tail[slot] ? host_tail_age[slot] : 0;
      host_tail_beats_now[slot] = host_tail[slot] ? host_tail_beats[slot] : 0;
      if (host_tail[slot]) host_tail_ahead_now[slot] = host_tail_ahead[slot];
      else host_tail_ahead_now[slot] = int'(!host_slot_write[slot] && host_r_burst);
      if (host_slot_write[slot]) begin
        host_tail_beats_now[slot] += int'(host_b_pick && int'(host_b_slot) != slot);
        host_tail_ahead_now[slot] += int'(host_b_pick && int'(host_b_slot) != slot);
      end else begin
        host_tail_beats_now[slot] += int'(host_r_pick && int'(host_r_slot) != slot);
        host_tail_ahead_now[slot] +=
            int'(host_r_pick && !host_r_burst && int'(host_r_slot) != slot);
      end
    end
  end

  // Follow each wait from the slot into the response register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_tail <= '0;
      host_r_tail <= 1'b0;
      host_b_tail <= 1'b0;
      host_r_tail_age <= 0;
      host_b_tail_age <= 0;
      host_r_tail_beats <= 0;
      host_b_tail_beats <= 0;
      for (int slot = 0; slot < HOST_SLOTS; slot++) begin
        host_tail_age[slot] <= 0;
        host_tail_beats[slot] <= 0;
        host_tail_ahead[slot] <= 0;
      end
    end else begin
      if (host_r_tail && !host_r_held) host_r_tail_age <= host_r_tail_age + 1;
      if (host_b_tail && !host_b_held) host_b_tail_age <= host_b_tail_age + 1;
      if (s_axi_rvalid && s_axi_rready && s_axi_rlast) host_r_tail <= 1'b0;
      if (s_axi_bvalid && s_axi_bready) host_b_tail <= 1'b0;
      for (int slot = 0; slot < HOST_SLOTS; slot++) begin
        if (host_tail_on[slot]) begin
          host_tail[slot] <= 1'b1;
          host_tail_age[slot] <= host_tail_now[slot] +
              int'(!(host_slot_write[slot] ? host_b_held : host_r_held));
          host_tail_beats[slot] <= host_tail_beats_now[slot];
          host_tail_ahead[slot] <= host_tail_ahead_now[slot];
        end
      end
      if (host_r_sent) begin
        host_tail[host_r_slot] <= 1'b0;
        host_r_tail <= !host_slot_zero[host_r_slot];
        host_r_tail_age <= host_tail_on[host_r_slot] ? host_tail_now[host_r_slot] + 1 : 0;
        host_r_tail_beats <= host_tail_on[host_r_slot] ? host_tail_beats_now[host_r_slot] : 0;
      end
      if (host_b_pick) begin
        host_tail[host_b_slot] <= 1'b0;
        host_b_tail <= !host_slot_zero[host_b_slot];
        host_b_tail_age <= host_tail_on[host_b_slot] ? host_tail_now[host_b_slot] + 1 : 0;
        host_b_tail_beats <= host_tail_on[host_b_slot] ? host_tail_beats_now[host_b_slot] : 0;
      end
    end
  end

  always_comb begin
    host_tail_late = (host_r_tail && host_r_tail_age > HOST_TAIL_BASE + host_r_tail_beats) ||
        (host_b_tail && host_b_tail_age > HOST_TAIL_BASE + host_b_tail_beats);
    for (int slot = 0; slot < HOST_SLOTS; slot++) begin
      if (host_tail[slot] && (host_tail_age[slot] > HOST_TAIL_BASE + host_tail_beats[slot] ||
                              host_tail_ahead[slot] > HOST_SLOTS - 1))
        host_tail_late = 1'b1;
    end
  end

  a_host_tail_bound :
  assert property (@(posedge clk) disable iff (!check_on) !host_tail_late)
  else $error("sch_fau_host: an answered transaction waits too long at the port");

  c_far_full :
  cover property (@(posedge clk) disable iff (!check_on) &far_slot_busy);

endmodule

bind sch_fau sch_fau_front_checker #(
    .HOST_SLOTS(HOST_SLOTS),
    .FAR_TAGS  (FAR_TAGS)
) u_sch_fau_front_checker (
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
    .host_ar_count(u_host.u_req.sch_fau_ar_count),
    .host_aw_count(u_host.u_req.sch_fau_aw_count),
    .host_w_count(u_host.u_req.sch_fau_w_count),
    .host_slot_busy(u_host.u_rsp.sch_fau_slot_busy),
    .host_slot_done(u_host.u_rsp.sch_fau_slot_done),
    .host_slot_write(u_host.u_rsp.sch_fau_slot_write),
    .host_alloc(u_host.sch_fau_host_alloc),
    .host_alloc_slot(u_host.sch_fau_host_free_slot),
    .host_older(u_host.u_rsp.sch_fau_slot_older),
    .host_slot_zero(u_host.u_rsp.sch_fau_slot_zero),
    .host_r_pick(u_host.u_rsp.sch_fau_r_pick),
    .host_r_final(u_host.u_rsp.sch_fau_r_final),
    .host_r_burst(u_host.u_rsp.sch_fau_r_burst),
    .host_r_slot(u_host.u_rsp.sch_fau_r_slot),
    .host_b_pick(u_host.u_rsp.sch_fau_b_pick),
    .host_b_slot(u_host.u_rsp.sch_fau_b_slot),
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
    .err_push(u_err.sch_fau_err_push),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .sch_fau_mem_rd_valid(sch_fau_mem_rd_valid),
    .sch_mem_fau_rd_ready(sch_mem_fau_rd_ready),
    .sch_fau_mem_rd_addr(sch_fau_mem_rd_addr),
    .sch_fau_mem_rd_tag(sch_fau_mem_rd_tag),
    .sch_mem_fau_rdrsp_valid(sch_mem_fau_rdrsp_valid),
    .sch_fau_mem_rdrsp_ready(sch_fau_mem_rdrsp_ready),
    .sch_mem_fau_rdrsp_tag(sch_mem_fau_rdrsp_tag),
    .sch_mem_fau_rdrsp_err(sch_mem_fau_rdrsp_err),
    .sch_fau_exec_valid(sch_fau_exec_valid),
    .sch_fau_dp_exec_ready(sch_fau_dp_exec_ready),
    .sch_fau_exec_src(sch_fau_exec_src),
    .sch_fau_exec_rid(sch_fau_exec_rid),
    .sch_fau_exec_op(sch_fau_exec_op),
    .sch_fau_exec_line0(sch_fau_exec_line0),
    .sch_fau_exec_wstrb(sch_fau_exec_wstrb),
    .sch_fau_ursp_status(sch_fau_ursp_status),
    .sch_reg_fau_ecc_inject(sch_reg_fau_ecc_inject)
);
