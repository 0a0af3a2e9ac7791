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

  localparam integer RSP_W = SCH_FAU_RID_W + SCH_FST_W + 2 + SCH_DATA_W;
  localparam integer REQ_W = SCH_EOP_W + SCH_ETAG_W + 2 * SCH_LINE_W + 2 * SCH_SLOT_IDX_W + 1 +
      2 * SCH_SLOTDATA_W + 1;
  localparam integer REQ_LINE1_LSB = 2 * SCH_SLOTDATA_W + 2 * SCH_SLOT_IDX_W + 2;
  localparam integer PIPE = 8;

  integer c;
  integer k;
  integer e;
  integer f;

  // Probes, tied to the unit's state by the proof script
  wire probe_live;
  wire [REQ_W-1:0] probe_q0;
  wire [REQ_W-1:0] probe_q1;
  wire [REQ_W-1:0] probe_q2;
  wire [REQ_W-1:0] probe_q3;
  wire [REQ_W-1:0] probe_q4;
  wire [REQ_W-1:0] probe_q5;
  wire [1:0] probe_qcount0;
  wire [1:0] probe_qcount1;
  wire [1:0] probe_qcount2;
  wire [2:0] probe_qrptr;
  wire [2:0] probe_qwptr;
  wire [RSP_W-1:0] probe_rb0;
  wire [RSP_W-1:0] probe_rb1;
  wire [RSP_W-1:0] probe_rb2;
  wire [RSP_W-1:0] probe_rb3;
  wire [RSP_W-1:0] probe_rdata;
  wire [2:0] probe_rb_rd;
  wire [2:0] probe_rb_wr;
  wire [2:0] probe_rb_level;
  wire [1:0] probe_rb_raddr;
  wire [1:0] probe_rb_waddr;
  wire probe_rb_pend;
  wire [RSP_W-1:0] probe_sk0;
  wire [RSP_W-1:0] probe_sk1;
  wire [1:0] probe_sk_count;
  wire probe_sk_head;
  wire [3:0] probe_used;
  wire probe_room;
  wire [255:0] probe_ctx_read;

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
        assert (ureq_op >= SCH_UOP_RD1 && ureq_op <= SCH_UOP_MOVE);
        if (ureq_pair) assert (ureq_line0 != ureq_line1);
      end

      // cut eng->dp: answers are always taken once reset has ended
      if (was_out) assert (ursp_ready);
    end
  end

  // Hold of the unified request port
  reg prev_ureq_wait;
  reg [SCH_FAU_RID_W-1:0] prev_rid;
  reg [SCH_UOP_W-1:0] prev_op;
  reg [SCH_LINE_W-1:0] prev_line0;
  reg [SCH_LINE_W-1:0] prev_line1;

  always @(posedge clk) begin
    prev_ureq_wait <= rst_n && ureq_valid && !alloc_ready;
    prev_rid <= ureq_rid;
    prev_op <= ureq_op;
    prev_line0 <= ureq_line0;
    prev_line1 <= ureq_line1;
    if (rst_n && prev_ureq_wait) begin
      assert (ureq_valid && ureq_rid == prev_rid && ureq_op == prev_op);
      assert (ureq_line0 == prev_line0 && ureq_line1 == prev_line1);
    end
  end

  // Pipe entries in answer order: response register, skid, buffer read, buffer
  wire [REQ_W-1:0] q_mem[0:5];
  wire [1:0] q_count[0:2];
  wire [RSP_W-1:0] rb_mem[0:3];
  reg [PIPE-1:0] pipe_valid;
  reg [3:0] pipe_key[0:PIPE-1];
  reg [PIPE-1:0] pipe_last;
  reg [PIPE-1:0] pipe_good;
  reg [2:0] pipe_count[0:KEYS-1];
  reg [2:0] taken[0:KEYS-1];
  reg [PIPE-1:0] pipe_older;
  reg [3:0] pipe_ahead;
  reg [5:0] pipe_rest[0:PIPE-1];
  reg [5:0] pipe_move;
  reg [KEYS-1:0] queued;
  reg [KEYS-1:0] issued;
  reg [5:0] used_ref;
  reg [5:0] held_count;
  reg [5:0] mid_count;
  reg [1:0] entry_index;
  reg [RSP_W-1:0] skid_word;

  assign q_mem[0] = probe_q0;
  assign q_mem[1] = probe_q1;
  assign q_mem[2] = probe_q2;
  assign q_mem[3] = probe_q3;
  assign q_mem[4] = probe_q4;
  assign q_mem[5] = probe_q5;
  assign q_count[0] = probe_qcount0;
  assign q_count[1] = probe_qcount1;
  assign q_count[2] = probe_qcount2;
  assign rb_mem[0] = probe_rb0;
  assign rb_mem[1] = probe_rb1;
  assign rb_mem[2] = probe_rb2;
  assign rb_mem[3] = probe_rb3;

  function [3:0] word_key;
    input [RSP_W-1:0] word;
    begin
      word_key = {word[RSP_W-1-:2], word[RSP_W-SCH_FAU_RID_W+1-:2]};
    end
  endfunction

  function word_good;
    input [RSP_W-1:0] word;
    begin
      word_good = (word[RSP_W-1-:2] != 2'd3) && (word[RSP_W-3-:6] == 6'd0);
    end
  endfunction

  always @(*) begin
    pipe_valid = 0;
    pipe_last = 0;
    pipe_good = 0;
    for (e = 0; e < PIPE; e = e + 1) pipe_key[e] = 4'd0;
    pipe_valid[0] = |rsp_valid;
    pipe_key[0] = {rsp_valid[3] ? 2'd2 : rsp_valid[2] ? 2'd1 : 2'd0, rsp_tag[0][1:0]};
    pipe_last[0] = rsp_last[0];
    pipe_good[0] = (rsp_tag[0][7:2] == 6'd0);
    for (e = 0; e < 2; e = e + 1) begin
      pipe_valid[1+e] = (probe_sk_count > e);
      skid_word = (probe_sk_head ^ e[0]) ? probe_sk1 : probe_sk0;
      pipe_key[1+e] = word_key(skid_word);
      pipe_last[1+e] = skid_word[SCH_DATA_W];
      pipe_good[1+e] = word_good(skid_word);
    end
    pipe_valid[3] = probe_rb_pend;
    pipe_key[3] = word_key(probe_rdata);
    pipe_last[3] = probe_rdata[SCH_DATA_W];
    pipe_good[3] = word_good(probe_rdata);
    for (e = 0; e < 4; e = e + 1) begin
      entry_index = probe_rb_rd[1:0] + e[1:0];
      pipe_valid[4+e] = (probe_rb_level > e);
      pipe_key[4+e] = word_key(rb_mem[entry_index]);
      pipe_last[4+e] = rb_mem[entry_index][SCH_DATA_W];
      pipe_good[4+e] = word_good(rb_mem[entry_index]);
    end
    queued = 0;
    for (c = 0; c < CLIENTS; c = c + 1) begin
      for (e = 0; e < 2; e = e + 1) begin
        if (q_count[c] > e) queued[{c[1:0], q_mem[2*c+(probe_qrptr[c]^e[0])][REQ_W-SCH_EOP_W-SCH_ETAG_W+1-:2]}] = 1'b1;
      end
    end
    used_ref = 6'd0;
    held_count = 6'd0;
    mid_count = 6'd0;
    for (k = 0; k < KEYS; k = k + 1) begin
      issued[k] = (ureq_valid && ureq_key == k) || dp_open[k];
      pipe_count[k] = 3'd0;
      for (e = 0; e < PIPE; e = e + 1) begin
        if (pipe_valid[e] && pipe_key[e] == k) pipe_count[k] = pipe_count[k] + 3'd1;
      end
      taken[k] = dp_open[k] ? {2'd0, dp_beat[k]} : dp_done[k] ? (dp_two[k] ? 3'd2 : 3'd1) : 3'd0;
      used_ref = used_ref + (issued[k] ? 6'd2 : 6'd0);
      mid_count = mid_count + (dp_open[k] && dp_beat[k]);
    end
    for (e = 1; e < PIPE; e = e + 1) held_count = held_count + pipe_valid[e];
    used_ref = used_ref + held_count;
    // Unheld cycles before a beat reaches the response register: one for
    // each beat ahead of it, or one for each move it has still to make,
    // whichever is more. Every unheld cycle moves the whole pipe by one.
    pipe_ahead = 4'd0;
    for (e = 0; e < PIPE; e = e + 1) begin
      pipe_move = (e == 3) ? 6'd2 : (e < 3) ? e : e - 1;
      pipe_rest[e] = (pipe_move > {2'd0, pipe_ahead}) ? pipe_move : {2'd0, pipe_ahead};
      pipe_ahead = pipe_ahead + pipe_valid[e];
    end
    for (e = 0; e < PIPE; e = e + 1) begin
      pipe_older[e] = 1'b0;
      for (f = 0; f < e; f = f + 1) begin
        if (pipe_valid[f] && pipe_key[f] == pipe_key[e]) pipe_older[e] = 1'b1;
      end
    end
  end

  // Helper invariants for the induction
  always @(posedge clk) begin
    if (rst_n) begin
      assert (probe_live == was_out);
      assert (probe_rb_level == probe_rb_wr - probe_rb_rd && probe_rb_level <= 3'd4);
      assert (probe_rb_raddr == probe_rb_rd[1:0] && probe_rb_waddr == probe_rb_wr[1:0]);
      assert (probe_sk_count + probe_rb_pend <= 2'd2);
      assert ($countones(rsp_valid) <= 1);
      assert ({2'd0, probe_used} == used_ref);
      assert (probe_room == (used_ref <= 6'd2));
      assert (used_ref <= 6'd4 + mid_count);
      assert (held_count <= 6'd4);
      for (c = 0; c < CLIENTS; c = c + 1) begin
        assert (q_count[c] <= 2'd2);
        assert (probe_qwptr[c] == (probe_qrptr[c] ^ (q_count[c] == 2'd1)));
        for (e = 0; e < 2; e = e + 1) begin
          if (q_count[c] > e) begin
            assert (q_mem[2*c+(probe_qrptr[c]^e[0])][REQ_W-SCH_EOP_W-1-:6] == 6'd0);
            assert (q_mem[2*c+(probe_qrptr[c]^e[0])][REQ_W-1-:SCH_EOP_W] <= SCH_EOP_MOVE);
            assert ((q_mem[2*c+(probe_qrptr[c]^e[0])][REQ_W-1-:SCH_EOP_W] == SCH_EOP_RD2) ==
                    port_two[{c[1:0], q_mem[2*c+(probe_qrptr[c]^e[0])][REQ_W-SCH_EOP_W-SCH_ETAG_W+1-:2]}]);
            assert (q_mem[2*c+(probe_qrptr[c]^e[0])][0] ==
                    (q_mem[2*c+(probe_qrptr[c]^e[0])][REQ_LINE1_LSB+:SCH_LINE_W] !=
                     q_mem[2*c+(probe_qrptr[c]^e[0])][REQ_LINE1_LSB+SCH_LINE_W+:SCH_LINE_W]));
            assert ((q_mem[2*c+(probe_qrptr[c]^e[0])][REQ_W-1-:SCH_EOP_W] <= SCH_EOP_RD2) ==
                    port_read[{c[1:0], q_mem[2*c+(probe_qrptr[c]^e[0])][REQ_W-SCH_EOP_W-SCH_ETAG_W+1-:2]}]);
          end
        end
        if (q_count[c] == 2'd2) assert (q_mem[2*c][REQ_W-SCH_EOP_W-SCH_ETAG_W+1-:2] !=
                                        q_mem[2*c+1][REQ_W-SCH_EOP_W-SCH_ETAG_W+1-:2]);
      end
      for (k = 0; k < KEYS; k = k + 1) begin
        if (k >= 12) assert (!port_open[k]);
        assert ({1'b0, port_open[k]} == queued[k] + issued[k] + dp_done[k]);
        assert (!(ureq_valid && ureq_key == k && dp_open[k]));
        if (issued[k] || dp_done[k]) begin
          assert (dp_two[k] == port_two[k] || (ureq_valid && ureq_key == k));
          if (k < 4) assert (probe_ctx_read[k[1:0]] == port_read[k]);
        end
        if (dp_open[k] && !dp_two[k]) assert (!dp_beat[k]);
        if (port_open[k] && port_beat[k]) begin
          assert (port_two[k] && (dp_done[k] || (dp_open[k] && dp_beat[k])));
        end
        assert (pipe_count[k] == taken[k] - (port_open[k] && port_beat[k]));
      end
      if (!pipe_valid[0]) assert (probe_sk_count <= 2'd1);
      for (e = 0; e < PIPE; e = e + 1) begin
        if (pipe_valid[e] && dp_done[pipe_key[e]])
          assert ({1'b0, age[pipe_key[e]]} + pipe_rest[e] <= ENG_BOUND);
        if (pipe_valid[e]) begin
          assert (pipe_good[e]);
          assert (pipe_last[e] == (!port_two[pipe_key[e]] || pipe_older[e] || port_beat[pipe_key[e]]));
          assert (port_open[pipe_key[e]]);
          if (e == 0) assert (rsp_valid[0] ? !port_read[pipe_key[0]] : rsp_valid[1] ?
                              port_read[pipe_key[0]] : 1'b1);
        end
      end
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
