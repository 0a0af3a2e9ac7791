// Engine front-end proof harness
module sch_fau_front_eng (
    input wire clk,

    // Engine clients ctx, bfs and mov, and the four response ports
    input wire [2:0] req_go,
    input wire [8:0] req_op,
    input wire [5:0] req_tag,
    input wire [5:0] req_line0,
    input wire [5:0] req_line1,
    input wire [3:0] rsp_ready,

    // Allocation stage and datapath
    input wire       alloc_ready,
    input wire       ursp_valid,
    input wire [1:0] ursp_src,
    input wire [1:0] ursp_client,
    input wire [1:0] ursp_tag,
    input wire [2:0] ursp_status,
    input wire       ursp_last
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer CLIENTS = 3;
  localparam integer ENG_RSP_BEATS = 4;
  localparam integer KEYS = 16;

  // Answer bound in cycles of an unheld response register, counted from the
  // last datapath beat: the buffer, the skid and the register drain first
  localparam integer ENG_BOUND = ENG_RSP_BEATS + 4;

  integer c;
  integer k;

  // Reset in the first two cycles only
  reg [1:0] start;
  wire rst_n = start[1];
  reg was_out;
  initial start = 2'b00;

  always @(posedge clk) begin
    start <= {start[0], 1'b1};
    was_out <= rst_n;
  end

  // Request sources, valid and payload held until taken
  reg [CLIENTS-1:0] req_valid;
  reg [SCH_EOP_W-1:0] req_op_q[0:CLIENTS-1];
  reg [1:0] req_tag_q[0:CLIENTS-1];
  reg [1:0] req_line0_q[0:CLIENTS-1];
  reg [1:0] req_line1_q[0:CLIENTS-1];
  wire [CLIENTS-1:0] req_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 0;
    end else begin
      for (c = 0; c < CLIENTS; c = c + 1) begin
        if (!req_valid[c] || req_ready[c]) begin
          req_valid[c] <= req_go[c];
          req_op_q[c] <= req_op[3*c+:3];
          req_tag_q[c] <= req_tag[2*c+:2];
          req_line0_q[c] <= req_line0[2*c+:2];
          req_line1_q[c] <= req_line1[2*c+:2];
        end
      end
    end
  end

  // Unit under proof
  wire [3:0] rsp_valid;
  wire [SCH_ETAG_W-1:0] rsp_tag[0:3];
  wire [SCH_FST_W-1:0] rsp_status[0:3];
  wire [3:0] rsp_applied;
  wire [3:0] rsp_last;
  wire [SCH_DATA_W-1:0] rsp_data[0:3];
  wire ureq_valid;
  wire [1:0] ureq_src;
  wire [SCH_FAU_RID_W-1:0] ureq_rid;
  wire [SCH_UOP_W-1:0] ureq_op;
  wire [SCH_LINE_W-1:0] ureq_line0;
  wire [SCH_LINE_W-1:0] ureq_line1;
  wire ureq_pair;
  wire [2:0] ureq_off0;
  wire [2:0] ureq_off1;
  wire ureq_wide;
  wire [SCH_SLOTDATA_W-1:0] ureq_opa;
  wire [SCH_SLOTDATA_W-1:0] ureq_opb;
  wire [SCH_DATA_W-1:0] ureq_wdata;
  wire [SCH_STRB_W-1:0] ureq_wstrb;
  wire ureq_full;
  wire ursp_ready;
  wire [SCH_FAU_RID_W-1:0] ursp_rid = {ursp_client, 6'd0, ursp_tag};

  sch_fau_eng dut (
      .clk(clk),
      .rst_n(rst_n),
      .sch_ctx_fau_req_valid(req_valid[0]),
      .sch_fau_ctx_req_ready(req_ready[0]),
      .sch_ctx_fau_req_op(req_op_q[0]),
      .sch_ctx_fau_req_tag({6'd0, req_tag_q[0]}),
      .sch_ctx_fau_req_table(6'd0),
      .sch_ctx_fau_req_line0({{(SCH_LINE_W - 2) {1'b0}}, req_line0_q[0]}),
      .sch_ctx_fau_req_line1({{(SCH_LINE_W - 2) {1'b0}}, req_line1_q[0]}),
      .sch_ctx_fau_req_slot0(3'd0),
      .sch_ctx_fau_req_slot1(3'd1),
      .sch_ctx_fau_req_wide(1'b0),
      .sch_ctx_fau_req_cmp({SCH_SLOTDATA_W{1'b0}}),
      .sch_ctx_fau_req_new({SCH_SLOTDATA_W{1'b0}}),
      .sch_bfs_fau_req_valid(req_valid[1]),
      .sch_fau_bfs_req_ready(req_ready[1]),
      .sch_bfs_fau_req_op(req_op_q[1]),
      .sch_bfs_fau_req_tag({6'd0, req_tag_q[1]}),
      .sch_bfs_fau_req_table(6'd0),
      .sch_bfs_fau_req_line0({{(SCH_LINE_W - 2) {1'b0}}, req_line0_q[1]}),
      .sch_bfs_fau_req_line1({{(SCH_LINE_W - 2) {1'b0}}, req_line1_q[1]}),
      .sch_bfs_fau_req_slot0(3'd0),
      .sch_bfs_fau_req_slot1(3'd1),
      .sch_bfs_fau_req_wide(1'b0),
      .sch_bfs_fau_req_cmp({SCH_SLOTDATA_W{1'b0}}),
      .sch_bfs_fau_req_new({SCH_SLOTDATA_W{1'b0}}),
      .sch_mov_fau_req_valid(req_valid[2]),
      .sch_fau_mov_req_ready(req_ready[2]),
      .sch_mov_fau_req_op(req_op_q[2]),
      .sch_mov_fau_req_tag({6'd0, req_tag_q[2]}),
      .sch_mov_fau_req_table(6'd0),
      .sch_mov_fau_req_line0({{(SCH_LINE_W - 2) {1'b0}}, req_line0_q[2]}),
      .sch_mov_fau_req_line1({{(SCH_LINE_W - 2) {1'b0}}, req_line1_q[2]}),
      .sch_mov_fau_req_slot0(3'd0),
      .sch_mov_fau_req_slot1(3'd1),
      .sch_mov_fau_req_wide(1'b0),
      .sch_mov_fau_req_cmp({SCH_SLOTDATA_W{1'b0}}),
      .sch_mov_fau_req_new({SCH_SLOTDATA_W{1'b0}}),
      .sch_fau_ctx_rsp_valid(rsp_valid[0]),
      .sch_ctx_fau_rsp_ready(rsp_ready[0]),
      .sch_fau_ctx_rsp_tag(rsp_tag[0]),
      .sch_fau_ctx_rsp_status(rsp_status[0]),
      .sch_fau_ctx_rsp_applied(rsp_applied[0]),
      .sch_fau_ctx_rsp_last(rsp_last[0]),
      .sch_fau_ctx_rsp_data(rsp_data[0]),
      .sch_fau_cmp_rsp_valid(rsp_valid[1]),
      .sch_cmp_fau_rsp_ready(rsp_ready[1]),
      .sch_fau_cmp_rsp_tag(rsp_tag[1]),
      .sch_fau_cmp_rsp_status(rsp_status[1]),
      .sch_fau_cmp_rsp_applied(rsp_applied[1]),
      .sch_fau_cmp_rsp_last(rsp_last[1]),
      .sch_fau_cmp_rsp_data(rsp_data[1]),
      .sch_fau_bfs_rsp_valid(rsp_valid[2]),
      .sch_bfs_fau_rsp_ready(rsp_ready[2]),
      .sch_fau_bfs_rsp_tag(rsp_tag[2]),
      .sch_fau_bfs_rsp_status(rsp_status[2]),
      .sch_fau_bfs_rsp_applied(rsp_applied[2]),
      .sch_fau_bfs_rsp_last(rsp_last[2]),
      .sch_fau_bfs_rsp_data(rsp_data[2]),
      .sch_fau_mov_rsp_valid(rsp_valid[3]),
      .sch_mov_fau_rsp_ready(rsp_ready[3]),
      .sch_fau_mov_rsp_tag(rsp_tag[3]),
      .sch_fau_mov_rsp_status(rsp_status[3]),
      .sch_fau_mov_rsp_applied(rsp_applied[3]),
      .sch_fau_mov_rsp_last(rsp_last[3]),
      .sch_fau_mov_rsp_data(rsp_data[3]),
      .sch_fau_eng_ureq_valid(ureq_valid),
      .sch_fau_eng_ureq_src(ureq_src),
      .sch_fau_eng_ureq_rid(ureq_rid),
      .sch_fau_eng_ureq_op(ureq_op),
      .sch_fau_eng_ureq_line0(ureq_line0),
      .sch_fau_eng_ureq_line1(ureq_line1),
      .sch_fau_eng_ureq_pair(ureq_pair),
      .sch_fau_eng_ureq_off0(ureq_off0),
      .sch_fau_eng_ureq_off1(ureq_off1),
      .sch_fau_eng_ureq_wide(ureq_wide),
      .sch_fau_eng_ureq_opa(ureq_opa),
      .sch_fau_eng_ureq_opb(ureq_opb),
      .sch_fau_eng_ureq_wdata(ureq_wdata),
      .sch_fau_eng_ureq_wstrb(ureq_wstrb),
      .sch_fau_eng_ureq_full(ureq_full),
      .sch_fau_alloc_eng_ready(alloc_ready),
      .sch_fau_ursp_valid(ursp_valid),
      .sch_fau_ursp_src(ursp_src),
      .sch_fau_ursp_rid(ursp_rid),
      .sch_fau_ursp_status(ursp_status),
      .sch_fau_ursp_applied(1'b0),
      .sch_fau_ursp_last(ursp_last),
      .sch_fau_ursp_data({SCH_DATA_W{1'b0}}),
      .sch_fau_eng_ursp_ready(ursp_ready)
  );

  // Handshakes, keyed by client and tag
  wire [CLIENTS-1:0] req_fire = req_valid & req_ready;
  wire ureq_fire = ureq_valid && alloc_ready;
  wire [3:0] ureq_key = {ureq_rid[9:8], ureq_rid[1:0]};
  wire ursp_eng = ursp_valid && (ursp_src == SCH_FAU_SRC_ENG);
  wire ursp_take = ursp_eng && ursp_ready;
  wire [3:0] ursp_key = {ursp_client, ursp_tag};
  wire [3:0] rsp_fire = rsp_valid & rsp_ready;
  wire held = |(rsp_valid & ~rsp_ready);

  // Port reference: open requests, their beat count and reply port
  reg [KEYS-1:0] port_open;
  reg [KEYS-1:0] port_two;
  reg [KEYS-1:0] port_beat;
  reg [KEYS-1:0] port_read;
  reg [KEYS-1:0] dp_open;
  reg [KEYS-1:0] dp_two;
  reg [KEYS-1:0] dp_beat;
  reg [KEYS-1:0] dp_done;
  reg [4:0] age[0:KEYS-1];

  // Response port of each beat: ctx or cmp for the ctx client, then bfs, mov
  function [3:0] key_of;
    input integer port;
    input [SCH_ETAG_W-1:0] tag;
    begin
      key_of = {(port == 0 || port == 1) ? 2'd0 : (port == 2) ? 2'd1 : 2'd2, tag[1:0]};
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      port_open <= 0;
      dp_open <= 0;
      dp_done <= 0;
    end else begin
      for (k = 0; k < KEYS; k = k + 1) begin
        if (dp_done[k] && !held) age[k] <= age[k] + 5'd1;
        for (c = 0; c < 4; c = c + 1) begin
          if (rsp_fire[c] && key_of(c, rsp_tag[c]) == k) begin
            port_beat[k] <= 1'b1;
            if (rsp_last[c]) begin
              port_open[k] <= 1'b0;
              dp_done[k] <= 1'b0;
            end
          end
        end
        if (ursp_take && ursp_key == k) begin
          dp_beat[k] <= 1'b1;
          if (ursp_last) begin
            dp_open[k] <= 1'b0;
            dp_done[k] <= 1'b1;
            age[k] <= 5'd0;
          end
        end
        if (ureq_fire && ureq_key == k) begin
          dp_open[k] <= 1'b1;
          dp_two[k] <= (ureq_op == SCH_UOP_RD2);
          dp_beat[k] <= 1'b0;
        end
      end
      for (c = 0; c < CLIENTS; c = c + 1) begin
        if (req_fire[c]) begin
          port_open[{c[1:0], req_tag_q[c]}] <= 1'b1;
          port_two[{c[1:0], req_tag_q[c]}] <= (req_op_q[c] == SCH_EOP_RD2);
          port_read[{c[1:0], req_tag_q[c]}] <= (req_op_q[c] == SCH_EOP_RD1 ||
                                                 req_op_q[c] == SCH_EOP_RD2);
          port_beat[{c[1:0], req_tag_q[c]}] <= 1'b0;
        end
      end
    end
  end

  // Clients follow the interface: a known opcode, and no tag reused in flight
  always @(*) begin
    for (c = 0; c < CLIENTS; c = c + 1) begin
      if (req_valid[c]) begin
        assume (req_op_q[c] <= SCH_EOP_MOVE);
        assume (!port_open[{c[1:0], req_tag_q[c]}]);
      end
    end
  end

  // cut dp->eng: an answer only for a client and tag sent on the unified request port and still open
  // cut dp->eng: an RD2 gets two beats with last on the second, any other request one beat with last
  always @(*) begin
    if (!rst_n) assume (!ursp_valid);
    if (ursp_eng) begin
      assume (dp_open[ursp_key]);
      assume (ursp_last == (!dp_two[ursp_key] || dp_beat[ursp_key]));
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      // Answered once on the client's own port, with the beats its opcode calls for
      for (c = 0; c < 4; c = c + 1) begin
        if (rsp_valid[c]) begin
          assert (rsp_tag[c] < 4 && port_open[key_of(c, rsp_tag[c])]);
          assert (rsp_last[c] == (!port_two[key_of(c, rsp_tag[c])] ||
                                   port_beat[key_of(c, rsp_tag[c])]));
          if (c == 0) assert (!port_read[key_of(c, rsp_tag[c])]);
          if (c == 1) assert (port_read[key_of(c, rsp_tag[c])]);
        end
      end
      assert ($countones(rsp_valid) <= 1);

      // Progress once the datapath has answered
      for (k = 0; k < KEYS; k = k + 1) begin
        if (dp_done[k]) assert (age[k] <= ENG_BOUND);
      end

      // cut eng->alloc: a request names an open client tag that is not open in the datapath
      if (ureq_valid) begin
        assert (ureq_src == SCH_FAU_SRC_ENG);
        assert (ureq_rid[9:8] != 2'd3 && ureq_rid[7:2] == 0);
        assert (port_open[ureq_key] && !dp_open[ureq_key] && !dp_done[ureq_key]);
        assert ((ureq_op == SCH_UOP_RD2) == port_two[ureq_key]);
      end

      // cut eng->dp: answers are always taken once reset has ended
      if (was_out) assert (ursp_ready);
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (rst_n) begin
      cover (rsp_fire[1] && rsp_last[1] && port_two[key_of(1, rsp_tag[1])]);
      cover (rsp_fire[0] && rsp_last[0]);
      cover (rsp_fire[2] && rsp_last[2]);
      cover (rsp_fire[3] && rsp_last[3]);
    end
  end

endmodule
