// Far-atomic unit ownership, order and progress checker
module sch_fau_order_checker #(
    parameter int LINES    = 256,
    parameter int RIDS     = 160,
    parameter int FAR_TAGS = 64
) (
    input logic clk,
    input logic rst_n,

    input logic       s_axi_awvalid,
    input logic       s_axi_awready,
    input logic [7:0] s_axi_awid,
    input logic       s_axi_wvalid,
    input logic       s_axi_wready,
    input logic       s_axi_wlast,
    input logic       s_axi_bvalid,
    input logic       s_axi_bready,
    input logic [7:0] s_axi_bid,
    input logic [1:0] s_axi_bresp,
    input logic       s_axi_arvalid,
    input logic       s_axi_arready,
    input logic [7:0] s_axi_arid,
    input logic       s_axi_rvalid,
    input logic       s_axi_rready,
    input logic [7:0] s_axi_rid,
    input logic       s_axi_rlast,
    input logic [1:0] s_axi_rresp,

    input logic       far_req_valid,
    input logic       far_req_ready,
    input logic [$clog2(FAR_TAGS)-1:0] far_req_tag,
    input logic       far_rsp_valid,
    input logic       far_rsp_ready,
    input logic [$clog2(FAR_TAGS)-1:0] far_rsp_tag,
    input logic       far_rsp_last,
    input logic [2:0] far_rsp_status,

    input logic       sch_ctx_fau_req_valid,
    input logic       sch_fau_ctx_req_ready,
    input logic [7:0] sch_ctx_fau_req_tag,
    input logic       sch_bfs_fau_req_valid,
    input logic       sch_fau_bfs_req_ready,
    input logic [7:0] sch_bfs_fau_req_tag,
    input logic       sch_mov_fau_req_valid,
    input logic       sch_fau_mov_req_ready,
    input logic [7:0] sch_mov_fau_req_tag,
    input logic       sch_fau_ctx_rsp_valid,
    input logic       sch_ctx_fau_rsp_ready,
    input logic [7:0] sch_fau_ctx_rsp_tag,
    input logic       sch_fau_ctx_rsp_last,
    input logic [2:0] sch_fau_ctx_rsp_status,
    input logic       sch_fau_cmp_rsp_valid,
    input logic       sch_cmp_fau_rsp_ready,
    input logic [7:0] sch_fau_cmp_rsp_tag,
    input logic       sch_fau_cmp_rsp_last,
    input logic [2:0] sch_fau_cmp_rsp_status,
    input logic       sch_fau_bfs_rsp_valid,
    input logic       sch_bfs_fau_rsp_ready,
    input logic [7:0] sch_fau_bfs_rsp_tag,
    input logic       sch_fau_bfs_rsp_last,
    input logic [2:0] sch_fau_bfs_rsp_status,
    input logic       sch_fau_mov_rsp_valid,
    input logic       sch_mov_fau_rsp_ready,
    input logic [7:0] sch_fau_mov_rsp_tag,
    input logic       sch_fau_mov_rsp_last,
    input logic [2:0] sch_fau_mov_rsp_status,

    input logic        sch_fau_mem_rd_valid,
    input logic        sch_mem_fau_rd_ready,
    input logic [ 7:0] sch_fau_mem_rd_tag,
    input logic        sch_mem_fau_rdrsp_valid,
    input logic        sch_fau_mem_rdrsp_ready,
    input logic [ 7:0] sch_mem_fau_rdrsp_tag,
    input logic [ 1:0] sch_mem_fau_rdrsp_err,
    input logic        sch_fau_mem_wr_valid,
    input logic        sch_mem_fau_wr_ready,
    input logic [ 7:0] sch_fau_mem_wr_tag,
    input logic        sch_mem_fau_wrrsp_valid,
    input logic        sch_fau_mem_wrrsp_ready,
    input logic [ 7:0] sch_mem_fau_wrrsp_tag,
    input logic [ 1:0] sch_mem_fau_wrrsp_err,
    input logic [ 1:0] sch_reg_fau_ecc_inject,
    input logic        sch_fau_reg_ecc_corr,
    input logic        sch_fau_reg_ecc_uncorr,
    input logic        sch_reg_fau_mnt_valid,

    input logic        sch_fau_alloc_valid,
    input logic [$clog2(RIDS)-1:0] sch_fau_alloc_rqid,
    input logic        sch_fau_alloc_pair,
    input logic        sch_fau_alloc_move,
    input logic [41:0] sch_fau_alloc_line0,
    input logic [41:0] sch_fau_alloc_line1,
    input logic        sch_fau_exec_valid,
    input logic        sch_fau_dp_exec_ready,
    input logic [ 3:0] sch_fau_exec_op,
    input logic [$clog2(RIDS)-1:0] sch_fau_exec_rqid,
    input logic        sch_fau_exec_pair,
    input logic [41:0] sch_fau_exec_line0,
    input logic [41:0] sch_fau_exec_line1,
    input logic        sch_fau_dp_release_valid,
    input logic [$clog2(RIDS)-1:0] sch_fau_dp_release_rqid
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

  localparam logic [3:0] UOP_WRBACK = 4'd13;
  localparam logic [1:0] MEM_OK = 2'd0;
  localparam int CLIENTS = 3;

  // Progress bound of a single request at memory latency L
  function automatic longint bound_of(longint latency);
    return 6 * latency + 4 * LINES;
  endfunction

  // Requests between allocation and retirement
  logic        live      [RIDS];
  logic        issued    [RIDS];
  logic        is_move   [RIDS];
  logic        is_pair   [RIDS];
  logic [41:0] line0_of  [RIDS];
  logic [41:0] line1_of  [RIDS];
  longint      arrival_of[RIDS];
  longint      arrivals;

  wire exec_fire = sch_fau_exec_valid && sch_fau_dp_exec_ready && sch_fau_exec_op != UOP_WRBACK;
  wire [$clog2(RIDS)-1:0] exec_rqid = sch_fau_exec_rqid;

  function automatic logic shares_line(int r, logic [41:0] line);
    return line0_of[r] == line || (is_pair[r] && line1_of[r] == line);
  endfunction

  // Find whether the issued request owns every line it names
  logic exec_owner;
  logic exec_known;

  always_comb begin
    exec_known = live[exec_rqid] && !issued[exec_rqid];
    exec_owner = exec_known;
    for (int r = 0; r < RIDS; r++) begin
      if (live[r] && r != int'(exec_rqid)) begin
        if (shares_line(r, sch_fau_exec_line0)
            || (sch_fau_exec_pair && shares_line(r, sch_fau_exec_line1))) begin
          if (arrival_of[r] < arrival_of[exec_rqid] || issued[r]) exec_owner = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < RIDS; r++) begin
        live[r]   <= 1'b0;
        issued[r] <= 1'b0;
      end
      arrivals <= 0;
    end else begin
      if (exec_fire) begin
        if (is_move[exec_rqid]) issued[exec_rqid] <= 1'b1;
        else live[exec_rqid] <= 1'b0;
      end
      if (sch_fau_dp_release_valid) begin
        live[sch_fau_dp_release_rqid]   <= 1'b0;
        issued[sch_fau_dp_release_rqid] <= 1'b0;
      end
      if (sch_fau_alloc_valid) begin
        live[sch_fau_alloc_rqid] <= 1'b1;
        issued[sch_fau_alloc_rqid] <= 1'b0;
        is_move[sch_fau_alloc_rqid] <= sch_fau_alloc_move;
        is_pair[sch_fau_alloc_rqid] <= sch_fau_alloc_pair;
        line0_of[sch_fau_alloc_rqid] <= sch_fau_alloc_line0;
        line1_of[sch_fau_alloc_rqid] <= sch_fau_alloc_line1;
        arrival_of[sch_fau_alloc_rqid] <= arrivals;
        arrivals <= arrivals + 1;
      end
    end
  end

  // Ownership and arrival order per line
  a_alloc_fresh :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_alloc_valid |-> !live[sch_fau_alloc_rqid])
  else $error("sch_fau: request id %0d allocated while still in its queues", sch_fau_alloc_rqid);

  a_line_owner :
  assert property (@(posedge clk) disable iff (!check_on) exec_fire |-> exec_owner)
  else
    $error(
        "sch_fau: request id %0d issued on line %h while an older or running request holds it",
        exec_rqid,
        sch_fau_exec_line0
    );

  a_release_move :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_dp_release_valid |->
      live[sch_fau_dp_release_rqid] && issued[sch_fau_dp_release_rqid])
  else $error("sch_fau: release of request id %0d, which is no running move", sch_fau_dp_release_rqid);

  // Memory latency seen so far, and disturbances that lift the bound
  longint read_sent [256];
  longint write_sent[256];
  longint latency_max;
  longint cycle;
  longint epoch;

  wire rd_fire = sch_fau_mem_rd_valid && sch_mem_fau_rd_ready;
  wire rdrsp_fire = sch_mem_fau_rdrsp_valid && sch_fau_mem_rdrsp_ready;
  wire wr_fire = sch_fau_mem_wr_valid && sch_mem_fau_wr_ready;
  wire wrrsp_fire = sch_mem_fau_wrrsp_valid && sch_fau_mem_wrrsp_ready;
  wire held = (s_axi_bvalid && !s_axi_bready) || (s_axi_rvalid && !s_axi_rready)
      || (far_rsp_valid && !far_rsp_ready)
      || (sch_fau_ctx_rsp_valid && !sch_ctx_fau_rsp_ready)
      || (sch_fau_cmp_rsp_valid && !sch_cmp_fau_rsp_ready)
      || (sch_fau_bfs_rsp_valid && !sch_bfs_fau_rsp_ready)
      || (sch_fau_mov_rsp_valid && !sch_mov_fau_rsp_ready);
  wire disturbed = held || (rdrsp_fire && sch_mem_fau_rdrsp_err != MEM_OK)
      || (wrrsp_fire && sch_mem_fau_wrrsp_err != MEM_OK) || sch_reg_fau_ecc_inject != 2'd0
      || sch_fau_reg_ecc_corr || sch_fau_reg_ecc_uncorr || sch_reg_fau_mnt_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latency_max <= 0;
      cycle <= 0;
      epoch <= 0;
    end else begin
      cycle <= cycle + 1;
      if (disturbed) epoch <= epoch + 1;
      if (rd_fire) read_sent[sch_fau_mem_rd_tag] <= cycle;
      if (wr_fire) write_sent[sch_fau_mem_wr_tag] <= cycle;
      if (rdrsp_fire && cycle - read_sent[sch_mem_fau_rdrsp_tag] > latency_max) begin
        latency_max <= cycle - read_sent[sch_mem_fau_rdrsp_tag];
      end
      if (wrrsp_fire && cycle - write_sent[sch_mem_fau_wrrsp_tag] > latency_max) begin
        latency_max <= cycle - write_sent[sch_mem_fau_wrrsp_tag];
      end
    end
  end

  // The buffer reads back what it wrote unless an error is injected. The
  // proof assumes this of its abstract datapath.
  logic injected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) injected <= 1'b0;
    else if (sch_reg_fau_ecc_inject != 2'd0) injected <= 1'b1;
  end

  a_ecc_clean :
  assert property (@(posedge clk) disable iff (!check_on)
      !injected && sch_reg_fau_ecc_inject == 2'd0 |-> !sch_fau_reg_ecc_corr && !sch_fau_reg_ecc_uncorr)
  else $error("sch_fau: ECC correction or error reported with no error injected");

  // Open requests at the ports. A request may also wait for the earlier
  // requests of its channel, so each request open at its acceptance adds one
  // bound to its own. A host transaction also waits for the burst beats that
  // its channels carry while it is open, from transactions before it or
  // passing it, so every R or W beat but the last of a burst adds a cycle.
  typedef struct {
    longint start;
    longint ahead;
    longint epoch;
    longint beats;
    bit     host;
  } open_t;

  open_t  far_open  [FAR_TAGS][$];
  open_t  read_open [256][$];
  open_t  write_open[256][$];
  open_t  eng_open  [CLIENTS][256][$];
  longint channel_open[3];

  longint burst_beats;

  wire ar_fire = s_axi_arvalid && s_axi_arready;
  wire aw_fire = s_axi_awvalid && s_axi_awready;
  wire r_fire = s_axi_rvalid && s_axi_rready;
  wire b_fire = s_axi_bvalid && s_axi_bready;
  wire far_fire = far_req_valid && far_req_ready;
  wire far_rsp_fire = far_rsp_valid && far_rsp_ready;
  logic [CLIENTS-1:0] eng_fire;
  logic [7:0] eng_tag[CLIENTS];
  logic [3:0] port_fire;
  logic [7:0] port_tag[4];
  logic [3:0] port_last;

  assign eng_fire = {
    sch_mov_fau_req_valid && sch_fau_mov_req_ready,
    sch_bfs_fau_req_valid && sch_fau_bfs_req_ready,
    sch_ctx_fau_req_valid && sch_fau_ctx_req_ready
  };
  assign eng_tag = '{sch_ctx_fau_req_tag, sch_bfs_fau_req_tag, sch_mov_fau_req_tag};
  assign port_fire = {
    sch_fau_mov_rsp_valid && sch_mov_fau_rsp_ready,
    sch_fau_bfs_rsp_valid && sch_bfs_fau_rsp_ready,
    sch_fau_cmp_rsp_valid && sch_cmp_fau_rsp_ready,
    sch_fau_ctx_rsp_valid && sch_ctx_fau_rsp_ready
  };
  assign port_tag = '{
          sch_fau_ctx_rsp_tag,
          sch_fau_cmp_rsp_tag,
          sch_fau_bfs_rsp_tag,
          sch_fau_mov_rsp_tag
      };
  assign port_last = {
    sch_fau_mov_rsp_last, sch_fau_bfs_rsp_last, sch_fau_cmp_rsp_last, sch_fau_ctx_rsp_last
  };

  function automatic int client_of(int port);
    return (port <= 1) ? 0 : port - 1;
  endfunction

  // Open a request behind the open ones of its channel
  function automatic open_t open_request(int channel);
    open_t entry;
    entry.start = cycle;
    entry.ahead = channel_open[channel];
    entry.epoch = epoch;
    entry.beats = burst_beats;
    entry.host = channel == 0;
    return entry;
  endfunction

  // Judge a request as its last beat leaves, unless a disturbance lifted the bound
  function automatic logic in_bound(open_t entry);
    if (entry.epoch != epoch || disturbed) return 1'b1;
    return cycle - entry.start <= bound_of(latency_max) * (entry.ahead + 1) +
        (entry.host ? burst_beats - entry.beats : 0);
  endfunction

  logic reuse_wait;
  logic [$clog2(FAR_TAGS)-1:0] reuse_tag;
  logic far_known;
  logic read_known;
  logic write_known;
  logic [3:0] port_known;
  logic far_timely;
  logic read_timely;
  logic write_timely;
  logic [3:0] port_timely;

  always_comb begin
    far_known = far_open[far_rsp_tag].size() != 0;
    read_known = read_open[s_axi_rid].size() != 0;
    write_known = write_open[s_axi_bid].size() != 0;
    far_timely = !far_known || in_bound(far_open[far_rsp_tag][0]);
    read_timely = !read_known || in_bound(read_open[s_axi_rid][0]);
    write_timely = !write_known || in_bound(write_open[s_axi_bid][0]);
    for (int p = 0; p < 4; p++) begin
      port_known[p] = eng_open[client_of(p)][port_tag[p]].size() != 0;
      port_timely[p] = !port_known[p] || in_bound(eng_open[client_of(p)][port_tag[p]][0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < FAR_TAGS; t++) far_open[t].delete();
      for (int i = 0; i < 256; i++) begin
        read_open[i].delete();
        write_open[i].delete();
        for (int c = 0; c < CLIENTS; c++) eng_open[c][i].delete();
      end
      for (int h = 0; h < 3; h++) channel_open[h] = 0;
      burst_beats <= 0;
      reuse_wait <= 1'b0;
      reuse_tag  <= '0;
    end else begin
      if (far_rsp_fire && far_rsp_last && far_known) begin
        void'(far_open[far_rsp_tag].pop_front());
        channel_open[1]--;
        if (far_rsp_tag == reuse_tag) reuse_wait <= 1'b0;
      end
      if (r_fire && s_axi_rlast && read_known) begin
        void'(read_open[s_axi_rid].pop_front());
        channel_open[0]--;
      end
      if (b_fire && write_known) begin
        void'(write_open[s_axi_bid].pop_front());
        channel_open[0]--;
      end
      for (int p = 0; p < 4; p++) begin
        if (port_fire[p] && port_last[p] && port_known[p]) begin
          void'(eng_open[client_of(p)][port_tag[p]].pop_front());
          channel_open[2]--;
        end
      end
      if (far_fire) begin
        if (far_open[far_req_tag].size() != 0) begin
          reuse_wait <= 1'b1;
          reuse_tag  <= far_req_tag;
        end
        far_open[far_req_tag].push_back(open_request(1));
      end
      if (ar_fire) begin
        read_open[s_axi_arid].push_back(open_request(0));
      end
      if (aw_fire) begin
        write_open[s_axi_awid].push_back(open_request(0));
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (eng_fire[c]) begin
          eng_open[c][eng_tag[c]].push_back(open_request(2));
        end
      end
      channel_open[0] += int'(ar_fire) + int'(aw_fire);
      burst_beats <= burst_beats + longint'(r_fire && !s_axi_rlast) +
          longint'(s_axi_wvalid && s_axi_wready && !s_axi_wlast);
      channel_open[1] += int'(far_fire);
      channel_open[2] += $countones(eng_fire);
    end
  end

  // Every response answers an open request, once
  a_far_answer_open :
  assert property (@(posedge clk) disable iff (!check_on) far_rsp_valid |-> far_known)
  else $error("sch_fau: far response for tag %0d with no open request", far_rsp_tag);

  a_read_answer_open :
  assert property (@(posedge clk) disable iff (!check_on) s_axi_rvalid |-> read_known)
  else $error("sch_fau: R beat for ID %0d with no open read", s_axi_rid);

  a_write_answer_open :
  assert property (@(posedge clk) disable iff (!check_on) s_axi_bvalid |-> write_known)
  else $error("sch_fau: B for ID %0d with no open write", s_axi_bid);

  a_engine_answer_open :
  assert property (@(posedge clk) disable iff (!check_on)
      |(port_fire & ~port_known) == 1'b0)
  else $error("sch_fau: engine response with no open request");

  // A reused tag holds the channel until the earlier request is answered.
  // reuse_wait is set and cleared in the block that updates far_open, before
  // its push, because the queues change at once there and another block
  // reading their sizes would race with it.
  logic far_reuse_answered;

  assign far_reuse_answered = far_rsp_fire && far_rsp_last && far_rsp_tag == reuse_tag;

  a_far_reuse_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      reuse_wait && !far_reuse_answered |-> !far_fire)
  else $error("sch_fau: far request accepted while tag %0d waits on its reuse", reuse_tag);

  // Every request answered within its bound
  a_far_bound :
  assert property (@(posedge clk) disable iff (!check_on)
      far_rsp_fire && far_rsp_last |-> far_timely)
  else $error("sch_fau: far tag %0d answered after its bound", far_rsp_tag);

  a_read_bound :
  assert property (@(posedge clk) disable iff (!check_on) r_fire && s_axi_rlast |-> read_timely)
  else $error("sch_fau: read of ID %0d answered after its bound", s_axi_rid);

  a_write_bound :
  assert property (@(posedge clk) disable iff (!check_on) b_fire |-> write_timely)
  else $error("sch_fau: write of ID %0d answered after its bound", s_axi_bid);

  a_engine_bound :
  assert property (@(posedge clk) disable iff (!check_on)
      |(port_fire & port_last & ~port_timely) == 1'b0)
  else $error("sch_fau: engine request answered after its bound");

endmodule

bind sch_fau sch_fau_order_checker #(
    .LINES   (LINES),
    .RIDS    (RIDS),
    .FAR_TAGS(FAR_TAGS)
) u_sch_fau_order_checker (
    .*
);
