// Far-atomic unit port checker
module sch_fau_checker #(
    parameter int TIMEOUT = 50000,
    parameter int FAR_TAGS = 64
) (
    input logic clk,
    input logic rst_n,

    input logic [  7:0] s_axi_awid,
    input logic [ 47:0] s_axi_awaddr,
    input logic [ 47:0] s_axi_araddr,
    input logic [511:0] s_axi_wdata,
    input logic [ 63:0] s_axi_wstrb,
    input logic [  7:0] s_axi_awlen,
    input logic         s_axi_awvalid,
    input logic         s_axi_awready,
    input logic         s_axi_wlast,
    input logic         s_axi_wvalid,
    input logic         s_axi_wready,
    input logic [  7:0] s_axi_bid,
    input logic [  1:0] s_axi_bresp,
    input logic         s_axi_bvalid,
    input logic         s_axi_bready,
    input logic [  7:0] s_axi_arid,
    input logic [  7:0] s_axi_arlen,
    input logic         s_axi_arvalid,
    input logic         s_axi_arready,
    input logic [  7:0] s_axi_rid,
    input logic [511:0] s_axi_rdata,
    input logic [  1:0] s_axi_rresp,
    input logic         s_axi_rlast,
    input logic         s_axi_ruser,
    input logic         s_axi_rvalid,
    input logic         s_axi_rready,

    input logic         far_req_valid,
    input logic         far_req_ready,
    input logic [$clog2(FAR_TAGS)-1:0] far_req_tag,
    input logic [  2:0] far_req_op,
    input logic [ 47:0] far_req_addr0,
    input logic [ 47:0] far_req_addr1,
    input logic [127:0] far_req_cmp,
    input logic [127:0] far_req_swp,
    input logic         far_rsp_valid,
    input logic         far_rsp_ready,
    input logic [$clog2(FAR_TAGS)-1:0] far_rsp_tag,
    input logic [  2:0] far_rsp_status,
    input logic         far_rsp_applied,
    input logic         far_rsp_last,
    input logic [511:0] far_rsp_data,

    input logic         sch_ctx_fau_req_valid,
    input logic         sch_fau_ctx_req_ready,
    input logic [  2:0] sch_ctx_fau_req_op,
    input logic [  7:0] sch_ctx_fau_req_tag,
    input logic [ 41:0] sch_ctx_fau_req_line0,
    input logic [ 41:0] sch_ctx_fau_req_line1,
    input logic [127:0] sch_ctx_fau_req_cmp,
    input logic [127:0] sch_ctx_fau_req_new,
    input logic         sch_bfs_fau_req_valid,
    input logic         sch_fau_bfs_req_ready,
    input logic [  2:0] sch_bfs_fau_req_op,
    input logic [  7:0] sch_bfs_fau_req_tag,
    input logic [ 41:0] sch_bfs_fau_req_line0,
    input logic [ 41:0] sch_bfs_fau_req_line1,
    input logic [127:0] sch_bfs_fau_req_cmp,
    input logic [127:0] sch_bfs_fau_req_new,
    input logic         sch_mov_fau_req_valid,
    input logic         sch_fau_mov_req_ready,
    input logic [  2:0] sch_mov_fau_req_op,
    input logic [  7:0] sch_mov_fau_req_tag,
    input logic [ 41:0] sch_mov_fau_req_line0,
    input logic [ 41:0] sch_mov_fau_req_line1,
    input logic [127:0] sch_mov_fau_req_cmp,
    input logic [127:0] sch_mov_fau_req_new,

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
    input logic [41:0] sch_fau_mem_rd_addr,
    input logic [ 7:0] sch_fau_mem_rd_tag,
    input logic        sch_fau_mem_rdrsp_ready,
    input logic        sch_fau_mem_wr_valid,
    input logic        sch_mem_fau_wr_ready,
    input logic [41:0] sch_fau_mem_wr_addr,
    input logic [ 7:0] sch_fau_mem_wr_tag,
    input logic        sch_fau_mem_wrrsp_ready,
    input logic        sch_fau_reg_mnt_ready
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

  localparam logic [2:0] FAR_READ2 = 3'd4;
  localparam logic [2:0] FST_BAD_REQUEST = 3'd4;
  localparam logic [2:0] EOP_RD1 = 3'd0;
  localparam logic [2:0] EOP_RD2 = 3'd1;
  localparam int CLIENTS = 3;

  // Nothing is accepted or offered in reset
  logic [9:0] reset_ready;
  logic [8:0] reset_valid;

  assign reset_ready = {
    s_axi_awready,
    s_axi_wready,
    s_axi_arready,
    far_req_ready,
    sch_fau_ctx_req_ready,
    sch_fau_bfs_req_ready,
    sch_fau_mov_req_ready,
    sch_fau_mem_rdrsp_ready,
    sch_fau_mem_wrrsp_ready,
    sch_fau_reg_mnt_ready
  };
  assign reset_valid = {
    s_axi_bvalid,
    s_axi_rvalid,
    far_rsp_valid,
    sch_fau_ctx_rsp_valid,
    sch_fau_cmp_rsp_valid,
    sch_fau_bfs_rsp_valid,
    sch_fau_mov_rsp_valid,
    sch_fau_mem_rd_valid,
    sch_fau_mem_wr_valid
  };

  localparam string READY_NAMES[10] = '{
      "s_axi_awready",
      "s_axi_wready",
      "s_axi_arready",
      "far_req_ready",
      "sch_fau_ctx_req_ready",
      "sch_fau_bfs_req_ready",
      "sch_fau_mov_req_ready",
      "sch_fau_mem_rdrsp_ready",
      "sch_fau_mem_wrrsp_ready",
      "sch_fau_reg_mnt_ready"
  };
  localparam string VALID_NAMES[9] = '{
      "s_axi_bvalid",
      "s_axi_rvalid",
      "far_rsp_valid",
      "sch_fau_ctx_rsp_valid",
      "sch_fau_cmp_rsp_valid",
      "sch_fau_bfs_rsp_valid",
      "sch_fau_mov_rsp_valid",
      "sch_fau_mem_rd_valid",
      "sch_fau_mem_wr_valid"
  };

  always @(posedge clk) begin
    if (rst_n === 1'b0 && reset_seen) begin
      for (int i = 0; i < 10; i++) begin
        assert (reset_ready[9-i] === 1'b0)
        else $error("sch_fau: %s is not low in reset", READY_NAMES[i]);
      end
      for (int i = 0; i < 9; i++) begin
        assert (reset_valid[8-i] === 1'b0)
        else $error("sch_fau: %s is not low in reset", VALID_NAMES[i]);
      end
    end
  end

  // Held outputs
  property held(logic valid, logic ready, logic [1023:0] payload);
    @(posedge clk) disable iff (!check_on) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_b_held :
  assert property (held(s_axi_bvalid, s_axi_bready, {s_axi_bid, s_axi_bresp}))
  else $error("sch_fau: B changed before BREADY");
  a_r_held :
  assert property (held(
      s_axi_rvalid, s_axi_rready, {s_axi_rid, s_axi_rresp, s_axi_rlast, s_axi_ruser, s_axi_rdata}
  ))
  else $error("sch_fau: R changed before RREADY");
  a_far_rsp_held :
  assert property (held(
      far_rsp_valid,
      far_rsp_ready,
      {
        far_rsp_tag, far_rsp_status, far_rsp_applied, far_rsp_last, far_rsp_data
      }
  ))
  else $error("sch_fau: far response changed before ready");
  a_ctx_rsp_held :
  assert property (held(
      sch_fau_ctx_rsp_valid, sch_ctx_fau_rsp_ready, {sch_fau_ctx_rsp_tag, sch_fau_ctx_rsp_last}
  ))
  else $error("sch_fau: ctx response changed before ready");
  a_cmp_rsp_held :
  assert property (held(
      sch_fau_cmp_rsp_valid, sch_cmp_fau_rsp_ready, {sch_fau_cmp_rsp_tag, sch_fau_cmp_rsp_last}
  ))
  else $error("sch_fau: cmp response changed before ready");
  a_bfs_rsp_held :
  assert property (held(
      sch_fau_bfs_rsp_valid, sch_bfs_fau_rsp_ready, {sch_fau_bfs_rsp_tag, sch_fau_bfs_rsp_last}
  ))
  else $error("sch_fau: bfs response changed before ready");
  a_mov_rsp_held :
  assert property (held(
      sch_fau_mov_rsp_valid, sch_mov_fau_rsp_ready, {sch_fau_mov_rsp_tag, sch_fau_mov_rsp_last}
  ))
  else $error("sch_fau: mov response changed before ready");
  a_mem_rd_held :
  assert property (held(
      sch_fau_mem_rd_valid, sch_mem_fau_rd_ready, {sch_fau_mem_rd_addr, sch_fau_mem_rd_tag}
  ))
  else $error("sch_fau: memory read request changed before ready");
  a_mem_wr_held :
  assert property (held(
      sch_fau_mem_wr_valid, sch_mem_fau_wr_ready, {sch_fau_mem_wr_addr, sch_fau_mem_wr_tag}
  ))
  else $error("sch_fau: memory write request changed before ready");

  // Host and far requests are held by the host
  a_aw_held :
  assert property (held(s_axi_awvalid, s_axi_awready, {s_axi_awid, s_axi_awaddr, s_axi_awlen}))
  else $error("sch_fau: AW changed before AWREADY");
  a_w_held :
  assert property (held(s_axi_wvalid, s_axi_wready, {s_axi_wdata, s_axi_wstrb, s_axi_wlast}))
  else $error("sch_fau: W changed before WREADY");
  a_ar_held :
  assert property (held(s_axi_arvalid, s_axi_arready, {s_axi_arid, s_axi_araddr, s_axi_arlen}))
  else $error("sch_fau: AR changed before ARREADY");
  a_far_req_held :
  assert property (held(
      far_req_valid,
      far_req_ready,
      {
        far_req_tag, far_req_op, far_req_addr0, far_req_addr1, far_req_cmp, far_req_swp
      }
  ))
  else $error("sch_fau: far request changed before ready");

  // Engine requests are held by their clients
  a_ctx_req_held :
  assert property (held(
      sch_ctx_fau_req_valid,
      sch_fau_ctx_req_ready,
      {
        sch_ctx_fau_req_op,
        sch_ctx_fau_req_tag,
        sch_ctx_fau_req_line0,
        sch_ctx_fau_req_line1,
        sch_ctx_fau_req_cmp,
        sch_ctx_fau_req_new
      }
  ))
  else $error("sch_fau: ctx request changed before ready");
  a_bfs_req_held :
  assert property (held(
      sch_bfs_fau_req_valid,
      sch_fau_bfs_req_ready,
      {
        sch_bfs_fau_req_op,
        sch_bfs_fau_req_tag,
        sch_bfs_fau_req_line0,
        sch_bfs_fau_req_line1,
        sch_bfs_fau_req_cmp,
        sch_bfs_fau_req_new
      }
  ))
  else $error("sch_fau: bfs request changed before ready");
  a_mov_req_held :
  assert property (held(
      sch_mov_fau_req_valid,
      sch_fau_mov_req_ready,
      {
        sch_mov_fau_req_op,
        sch_mov_fau_req_tag,
        sch_mov_fau_req_line0,
        sch_mov_fau_req_line1,
        sch_mov_fau_req_cmp,
        sch_mov_fau_req_new
      }
  ))
  else $error("sch_fau: mov request changed before ready");

  // Host reads get ARLEN+1 beats in ID order
  int ar_beats[256][$];
  int r_seen[256];
  int aw_pending[256];
  int aw_order[$];
  int aw_beats[$];
  int w_seen;
  int writes_complete[256];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < 256; id++) begin
        ar_beats[id].delete();
        r_seen[id] = 0;
        aw_pending[id] = 0;
        writes_complete[id] = 0;
      end
      aw_order.delete();
      aw_beats.delete();
      w_seen = 0;
    end else if (reset_seen) begin
      if (s_axi_rvalid && s_axi_rready) begin
        assert (ar_beats[s_axi_rid].size() != 0)
        else $error("sch_fau: R beat for ID %0d with no read outstanding", s_axi_rid);
        if (ar_beats[s_axi_rid].size() != 0) begin
          r_seen[s_axi_rid]++;
          assert (s_axi_rlast == (r_seen[s_axi_rid] == ar_beats[s_axi_rid][0]))
          else $error("sch_fau: RLAST misplaced for ID %0d", s_axi_rid);
          if (r_seen[s_axi_rid] == ar_beats[s_axi_rid][0]) begin
            void'(ar_beats[s_axi_rid].pop_front());
            r_seen[s_axi_rid] = 0;
          end
        end
      end
      if (s_axi_arvalid && s_axi_arready) begin
        ar_beats[s_axi_arid].push_back(int'(s_axi_arlen) + 1);
      end

      // Writes complete once every W beat of their burst is in
      if (s_axi_bvalid && s_axi_bready) begin
        assert (writes_complete[s_axi_bid] > 0)
        else $error("sch_fau: B for ID %0d before its write is complete", s_axi_bid);
        writes_complete[s_axi_bid]--;
        aw_pending[s_axi_bid]--;
      end
      if (s_axi_awvalid && s_axi_awready) begin
        aw_order.push_back(int'(s_axi_awid));
        aw_beats.push_back(int'(s_axi_awlen) + 1);
        aw_pending[s_axi_awid]++;
      end
      if (s_axi_wvalid && s_axi_wready) begin
        w_seen++;
      end
      while (aw_order.size() != 0 && w_seen >= aw_beats[0]) begin
        w_seen -= aw_beats[0];
        writes_complete[aw_order[0]]++;
        void'(aw_order.pop_front());
        void'(aw_beats.pop_front());
      end
    end
  end

  // Every far request answered exactly once
  int far_outstanding[FAR_TAGS];
  logic [2:0] far_op[FAR_TAGS][$];
  int far_beat[FAR_TAGS];
  int far_age[FAR_TAGS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < FAR_TAGS; t++) begin
        far_outstanding[t] = 0;
        far_op[t].delete();
        far_beat[t] = 0;
        far_age[t]  = 0;
      end
    end else if (reset_seen) begin
      if (far_rsp_valid && far_rsp_ready) begin
        assert (far_op[far_rsp_tag].size() != 0)
        else $error("sch_fau: far response for tag %0d with no request outstanding", far_rsp_tag);
        if (far_op[far_rsp_tag].size() != 0) begin
          if (far_op[far_rsp_tag][0] != FAR_READ2) begin
            assert (far_rsp_last)
            else $error("sch_fau: far response for tag %0d has more than one beat", far_rsp_tag);
          end else if (far_beat[far_rsp_tag] == 0 && far_rsp_status != FST_BAD_REQUEST) begin
            assert (!far_rsp_last)
            else $error("sch_fau: READ2 for tag %0d answered with one beat", far_rsp_tag);
          end else begin
            assert (far_rsp_last)
            else $error("sch_fau: READ2 for tag %0d has more than two beats", far_rsp_tag);
          end
          far_beat[far_rsp_tag]++;
          if (far_rsp_last) begin
            void'(far_op[far_rsp_tag].pop_front());
            far_beat[far_rsp_tag] = 0;
            far_age[far_rsp_tag]  = 0;
          end
        end
      end
      if (far_req_valid && far_req_ready) begin
        far_op[far_req_tag].push_back(far_req_op);
      end
      for (int t = 0; t < FAR_TAGS; t++) begin
        if (far_op[t].size() != 0) far_age[t]++;
        if (TIMEOUT != 0) begin
          assert (far_age[t] < TIMEOUT)
          else $error("sch_fau: far tag %0d unanswered for %0d cycles", t, TIMEOUT);
        end
      end
    end
  end

  // Every engine request answered exactly once, on the right port
  logic       eng_valid  [CLIENTS];
  logic       eng_ready  [CLIENTS];
  logic [2:0] eng_op     [CLIENTS];
  logic [7:0] eng_tag    [CLIENTS];
  logic       rsp_valid  [      4];
  logic       rsp_ready  [      4];
  logic [7:0] rsp_tag    [      4];
  logic       rsp_last   [      4];
  logic       eng_busy   [CLIENTS] [256];
  logic [2:0] eng_busy_op[CLIENTS] [256];
  int         eng_beat   [CLIENTS] [256];
  int         eng_age    [CLIENTS] [256];

  assign eng_valid = '{sch_ctx_fau_req_valid, sch_bfs_fau_req_valid, sch_mov_fau_req_valid};
  assign eng_ready = '{sch_fau_ctx_req_ready, sch_fau_bfs_req_ready, sch_fau_mov_req_ready};
  assign eng_op = '{sch_ctx_fau_req_op, sch_bfs_fau_req_op, sch_mov_fau_req_op};
  assign eng_tag = '{sch_ctx_fau_req_tag, sch_bfs_fau_req_tag, sch_mov_fau_req_tag};
  assign rsp_valid = '{
          sch_fau_ctx_rsp_valid,
          sch_fau_cmp_rsp_valid,
          sch_fau_bfs_rsp_valid,
          sch_fau_mov_rsp_valid
      };
  assign rsp_ready = '{
          sch_ctx_fau_rsp_ready,
          sch_cmp_fau_rsp_ready,
          sch_bfs_fau_rsp_ready,
          sch_mov_fau_rsp_ready
      };
  assign rsp_tag = '{
          sch_fau_ctx_rsp_tag,
          sch_fau_cmp_rsp_tag,
          sch_fau_bfs_rsp_tag,
          sch_fau_mov_rsp_tag
      };
  assign rsp_last = '{
          sch_fau_ctx_rsp_last,
          sch_fau_cmp_rsp_last,
          sch_fau_bfs_rsp_last,
          sch_fau_mov_rsp_last
      };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENTS; c++) begin
        for (int t = 0; t < 256; t++) begin
          eng_busy[c][t] = 1'b0;
          eng_busy_op[c][t] = 3'd0;
          eng_beat[c][t] = 0;
          eng_age[c][t] = 0;
        end
      end
    end else if (reset_seen) begin
      for (int d = 0; d < 4; d++) begin
        if (rsp_valid[d] && rsp_ready[d]) begin
          int c;
          bit read;
          logic [7:0] t;
          c = (d <= 1) ? 0 : d - 1;
          t = rsp_tag[d];
          assert (eng_busy[c][t])
          else $error("sch_fau: engine response on port %0d for tag %0d not outstanding", d, t);
          read = (eng_busy_op[c][t] == EOP_RD1) || (eng_busy_op[c][t] == EOP_RD2);
          if (c == 0) begin
            assert ((d == 1) == read)
            else $error("sch_fau: ctx response for tag %0d on the wrong port", t);
          end
          assert (rsp_last[d] == (eng_busy_op[c][t] != EOP_RD2 || eng_beat[c][t] == 1))
          else $error("sch_fau: engine response for client %0d tag %0d has the wrong beats", c, t);
          eng_beat[c][t]++;
          if (rsp_last[d]) begin
            eng_busy[c][t] = 1'b0;
            eng_beat[c][t] = 0;
            eng_age[c][t]  = 0;
          end
        end
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (eng_valid[c] && eng_ready[c]) begin
          assert (!eng_busy[c][eng_tag[c]])
          else $error("sch_fau: engine client %0d reused tag %0d in flight", c, eng_tag[c]);
          eng_busy[c][eng_tag[c]] = 1'b1;
          eng_busy_op[c][eng_tag[c]] = eng_op[c];
          eng_beat[c][eng_tag[c]] = 0;
        end
        assert (!eng_valid[c] || eng_op[c] <= 3'd5)
        else $error("sch_fau: engine client %0d sent opcode %0d", c, eng_op[c]);
        for (int t = 0; t < 256; t++) begin
          if (eng_busy[c][t]) eng_age[c][t]++;
          if (TIMEOUT != 0) begin
            assert (eng_age[c][t] < TIMEOUT)
            else
              $error("sch_fau: engine client %0d tag %0d unanswered for %0d cycles", c, t, TIMEOUT);
          end
        end
      end
    end
  end

endmodule

bind sch_fau sch_fau_checker #(
    .FAR_TAGS(FAR_TAGS)
) u_sch_fau_checker (.*);
