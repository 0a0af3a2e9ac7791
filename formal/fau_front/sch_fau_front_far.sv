// Far-atomic front-end proof harness
module sch_fau_front_far (
    input wire clk,

    // Far-atomic requests
    input wire       req_go,
    input wire [2:0] req_tag,
    input wire [2:0] req_op,
    input wire [1:0] req_line0,
    input wire [1:0] req_line1,
    input wire [2:0] req_word,
    input wire       req_odd,
    input wire       rsp_ready,
    input wire       err_ready,

    // Claim epoch change
    input wire       epoch_go,

    // Allocation stage and datapath
    input wire       alloc_ready,
    input wire       ursp_valid,
    input wire [1:0] ursp_src,
    input wire [2:0] ursp_tag,
    input wire [2:0] ursp_status,
    input wire       ursp_applied,
    input wire       ursp_last
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer FAR_TAGS = 8;
  localparam integer FAR_TAG_W = 3;

  // Answer bound in cycles of an unheld channel, counted from the last
  // datapath beat: every other tag sends two beats first, then this one
  localparam integer FAR_BOUND = 2 * FAR_TAGS + 2;

  localparam integer REQ_W = FAR_TAG_W + SCH_FAR_OP_W + SCH_ADDR_W - 3 + SCH_LINE_W +
      2 * SCH_SLOTDATA_W + 2;
  localparam integer REQ_OP_LSB = REQ_W - 2 - FAR_TAG_W - SCH_FAR_OP_W;
  localparam integer REQ_LINE1_LSB = 2 * SCH_SLOTDATA_W;

  integer t;
  integer i;
  integer j;

  // Probes, tied to the unit's state by the proof script
  wire probe_live;
  wire [1:0] probe_wptr;
  wire [1:0] probe_rptr;
  wire [2:0] probe_count;
  wire [3:0] probe_fresh;
  wire [3:0] probe_owned;
  wire [REQ_W-1:0] probe_mem0;
  wire [REQ_W-1:0] probe_mem1;
  wire [REQ_W-1:0] probe_mem2;
  wire [REQ_W-1:0] probe_mem3;
  wire [3:0] probe_tag_valid;
  wire [FAR_TAG_W-1:0] probe_qtag0;
  wire [FAR_TAG_W-1:0] probe_qtag1;
  wire [FAR_TAG_W-1:0] probe_qtag2;
  wire [FAR_TAG_W-1:0] probe_qtag3;
  wire probe_reuse_hold;
  wire [1:0] probe_reuse_ptr;
  wire [FAR_TAGS-1:0] probe_busy;
  wire [FAR_TAGS-1:0] probe_done;
  wire [FAR_TAGS-1:0] probe_two;
  wire [FAR_TAGS-1:0] probe_zero;
  wire [FAR_TAGS-1:0] probe_beat;
  wire [FAR_TAGS-1:0] probe_last0;
  wire [FAR_TAGS-1:0] probe_above;
  wire probe_second;
  wire [FAR_TAG_W-1:0] probe_second_tag;
  wire [3:0] probe_req_epoch;
  wire [FAR_TAGS-1:0] probe_tag_epoch;

  // Reset in the first two cycles only
  reg [1:0] start;
  wire rst_n = start[1];
  initial start = 2'b00;

  reg was_out;

  always @(posedge clk) begin
    start <= {start[0], 1'b1};
    was_out <= rst_n;
  end

  // Request source, valid and payload held until taken
  reg req_valid;
  reg [FAR_TAG_W-1:0] req_tag_q;
  reg [SCH_FAR_OP_W-1:0] req_op_q;
  reg [SCH_ADDR_W-1:0] req_addr0_q;
  reg [SCH_ADDR_W-1:0] req_addr1_q;
  wire far_req_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (!req_valid || far_req_ready) begin
      req_valid   <= req_go;
      req_tag_q   <= req_tag;
      req_op_q    <= req_op;
      req_addr0_q <= {{(SCH_LINE_W - 2) {1'b0}}, req_line0, req_word, 2'd0, req_odd};
      req_addr1_q <= {{(SCH_LINE_W - 2) {1'b0}}, req_line1, 6'd0};
    end
  end

  // Shape check of the specification: a good READ2 is answered in two beats
  reg req_good;

  always @(*) begin
    case (req_op_q)
      SCH_FAR_CAS64, SCH_FAR_FAA64, SCH_FAR_SWAP64: req_good = (req_addr0_q[2:0] == 3'd0);
      SCH_FAR_CAS128: req_good = (req_addr0_q[3:0] == 4'd0);
      SCH_FAR_READ2: req_good = (req_addr0_q[5:0] == 6'd0);
      default: req_good = 1'b0;
    endcase
  end

  wire req_two = req_good && (req_op_q == SCH_FAR_READ2);

  // Unit under proof
  wire far_rsp_valid;
  wire [FAR_TAG_W-1:0] far_rsp_tag;
  wire [SCH_FST_W-1:0] far_rsp_status;
  wire far_rsp_applied;
  wire far_rsp_last;
  wire [SCH_DATA_W-1:0] far_rsp_data;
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
  wire err_valid;
  wire [SCH_ERR_CODE_W-1:0] err_code;
  wire [SCH_ERR_INFO_W-1:0] err_info;
  wire prior_open;
  reg epoch;
  wire [SCH_FAU_RID_W-1:0] ursp_rid = {{(SCH_FAU_RID_W - FAR_TAG_W) {1'b0}}, ursp_tag};

  sch_fau_far dut (
      .clk(clk),
      .rst_n(rst_n),
      .far_req_valid(req_valid),
      .far_req_ready(far_req_ready),
      .far_req_tag(req_tag_q),
      .far_req_op(req_op_q),
      .far_req_addr0(req_addr0_q),
      .far_req_addr1(req_addr1_q),
      .far_req_cmp({SCH_SLOTDATA_W{1'b0}}),
      .far_req_swp({SCH_SLOTDATA_W{1'b0}}),
      .far_rsp_valid(far_rsp_valid),
      .far_rsp_ready(rsp_ready),
      .far_rsp_tag(far_rsp_tag),
      .far_rsp_status(far_rsp_status),
      .far_rsp_applied(far_rsp_applied),
      .far_rsp_last(far_rsp_last),
      .far_rsp_data(far_rsp_data),
      .sch_reg_fau_queue_busy({SCH_QUEUES{1'b0}}),
      .sch_reg_q_sqbase({(SCH_QUEUES * SCH_LINE_W) {1'b0}}),
      .sch_reg_q_cqbase({(SCH_QUEUES * SCH_LINE_W) {1'b0}}),
      .sch_reg_q_sqlog2({(SCH_QUEUES * SCH_QLOG2_W) {1'b0}}),
      .sch_reg_q_cqlog2({(SCH_QUEUES * SCH_QLOG2_W) {1'b0}}),
      .sch_reg_fau_table_busy({SCH_TABLES{1'b0}}),
      .sch_reg_fau_stash_base({(SCH_TABLES * SCH_STASH_BASE_W) {1'b0}}),
      .sch_reg_mov_logbase({SCH_LINE_W{1'b0}}),
      .sch_fau_far_ureq_valid(ureq_valid),
      .sch_fau_far_ureq_src(ureq_src),
      .sch_fau_far_ureq_rid(ureq_rid),
      .sch_fau_far_ureq_op(ureq_op),
      .sch_fau_far_ureq_line0(ureq_line0),
      .sch_fau_far_ureq_line1(ureq_line1),
      .sch_fau_far_ureq_pair(ureq_pair),
      .sch_fau_far_ureq_off0(ureq_off0),
      .sch_fau_far_ureq_off1(ureq_off1),
      .sch_fau_far_ureq_wide(ureq_wide),
      .sch_fau_far_ureq_opa(ureq_opa),
      .sch_fau_far_ureq_opb(ureq_opb),
      .sch_fau_far_ureq_wdata(ureq_wdata),
      .sch_fau_far_ureq_wstrb(ureq_wstrb),
      .sch_fau_far_ureq_full(ureq_full),
      .sch_fau_alloc_far_ready(alloc_ready),
      .sch_fau_ursp_valid(ursp_valid),
      .sch_fau_ursp_src(ursp_src),
      .sch_fau_ursp_rid(ursp_rid),
      .sch_fau_ursp_status(ursp_status),
      .sch_fau_ursp_applied(ursp_applied),
      .sch_fau_ursp_last(ursp_last),
      .sch_fau_ursp_data({SCH_DATA_W{1'b0}}),
      .sch_fau_far_ursp_ready(ursp_ready),
      .sch_fau_far_err_valid(err_valid),
      .sch_fau_far_err_code(err_code),
      .sch_fau_far_err_info(err_info),
      .sch_fau_far_err_ready(err_ready),
      .sch_fau_maint_epoch(epoch),
      .sch_fau_far_prior_open(prior_open)
  );

  // Handshakes
  wire req_fire = req_valid && far_req_ready;
  wire rsp_fire = far_rsp_valid && rsp_ready;
  wire answered = rsp_fire && far_rsp_last;
  wire ureq_fire = ureq_valid && alloc_ready;
  wire [FAR_TAG_W-1:0] ureq_tag = ureq_rid[FAR_TAG_W-1:0];
  wire ursp_far = ursp_valid && (ursp_src == SCH_FAU_SRC_FAR);
  wire ursp_take = ursp_far && ursp_ready;

  // Port reference: open requests per tag and the beat count and claim
  // epoch of the two oldest
  reg [1:0] port_open[0:FAR_TAGS-1];
  reg [FAR_TAGS-1:0] port_two0;
  reg [FAR_TAGS-1:0] port_two1;
  reg [FAR_TAGS-1:0] port_epoch0;
  reg [FAR_TAGS-1:0] port_epoch1;
  reg mid;
  reg [FAR_TAG_W-1:0] mid_tag;
  reg reuse_wait;

  always @(*) begin
    reuse_wait = 1'b0;
    for (t = 0; t < FAR_TAGS; t = t + 1) begin
      reuse_wait = reuse_wait || (port_open[t] == 2'd2);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (t = 0; t < FAR_TAGS; t = t + 1) port_open[t] <= 2'd0;
      port_two0 <= 0;
      port_two1 <= 0;
      mid <= 1'b0;
      mid_tag <= 0;
    end else begin
      for (t = 0; t < FAR_TAGS; t = t + 1) begin
        port_open[t] <= port_open[t] + (req_fire && req_tag_q == t) - (answered && far_rsp_tag == t);
        if (answered && far_rsp_tag == t) begin
          port_two0[t]   <= port_two1[t];
          port_epoch0[t] <= port_epoch1[t];
        end
        if (req_fire && req_tag_q == t) begin
          if (port_open[t] == (answered && far_rsp_tag == t)) begin
            port_two0[t]   <= req_two;
            port_epoch0[t] <= epoch;
          end else begin
            port_two1[t]   <= req_two;
            port_epoch1[t] <= epoch;
          end
        end
      end
      if (rsp_fire) begin
        mid <= !far_rsp_last;
        mid_tag <= far_rsp_tag;
      end
    end
  end

  // Claim epoch, inverted as the maintenance sequencer does: only once every
  // request of the old epoch has been answered
  reg ref_prior;

  always @(*) begin
    ref_prior = 1'b0;
    for (t = 0; t < FAR_TAGS; t = t + 1) begin
      if (port_open[t] != 2'd0 && port_epoch0[t] != epoch) ref_prior = 1'b1;
      if (port_open[t] == 2'd2 && port_epoch1[t] != epoch) ref_prior = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) epoch <= 1'b0;
    else if (epoch_go && !ref_prior) epoch <= ~epoch;
  end

  // Datapath reference: tags sent on the unified request port and not yet
  // answered with a last beat, and tags answered there but not at the port
  reg [FAR_TAGS-1:0] dp_open;
  reg [FAR_TAGS-1:0] dp_two;
  reg [FAR_TAGS-1:0] dp_beat;
  reg [FAR_TAGS-1:0] dp_done;
  reg [4:0] age[0:FAR_TAGS-1];
  wire held = far_rsp_valid && !rsp_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_open <= 0;
      dp_two  <= 0;
      dp_beat <= 0;
      dp_done <= 0;
      for (t = 0; t < FAR_TAGS; t = t + 1) age[t] <= 5'd0;
    end else begin
      for (t = 0; t < FAR_TAGS; t = t + 1) begin
        if (dp_done[t] && !held) age[t] <= age[t] + 5'd1;
        if (answered && far_rsp_tag == t) dp_done[t] <= 1'b0;
        if (ursp_take && ursp_tag == t) begin
          dp_beat[t] <= 1'b1;
          if (ursp_last) begin
            dp_open[t] <= 1'b0;
            dp_done[t] <= 1'b1;
            age[t] <= 5'd0;
          end
        end
        if (ureq_fire && ureq_tag == t) begin
          dp_open[t] <= 1'b1;
          dp_two[t] <= (ureq_op == SCH_UOP_READ2);
          dp_beat[t] <= 1'b0;
        end
      end
    end
  end

  // cut dp->far: a far answer only for a tag sent on the unified request port and still open
  // cut dp->far: a READ2 gets two beats with last on the second, any other request one beat with last
  always @(*) begin
    if (!rst_n) assume (!ursp_valid);
    if (ursp_far) begin
      assume (dp_open[ursp_tag]);
      assume (ursp_last == (!dp_two[ursp_tag] || dp_beat[ursp_tag]));
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      // Answered once, with the beats its request calls for
      if (far_rsp_valid) begin
        assert (port_open[far_rsp_tag] != 2'd0);
        if (mid) assert (far_rsp_tag == mid_tag && far_rsp_last);
        else assert (far_rsp_last == !port_two0[far_rsp_tag]);
      end

      // Reuse holds the channel until the earlier request is answered
      if (req_fire) assert (!reuse_wait);

      // A request of the old claim epoch is open exactly while the unit says so
      assert (prior_open == ref_prior);

      // Progress once the datapath has answered
      for (t = 0; t < FAR_TAGS; t = t + 1) begin
        if (dp_done[t]) assert (age[t] <= FAR_BOUND);
      end

      // cut far->alloc: a request holds until taken, and its tag is not open in the datapath
      if (ureq_valid) begin
        assert (ureq_src == SCH_FAU_SRC_FAR);
        assert (ureq_rid[SCH_FAU_RID_W-1:FAR_TAG_W] == 0);
        assert (!dp_open[ureq_tag] && !dp_done[ureq_tag]);
        assert (port_open[ureq_tag] != 2'd0);
        assert ((ureq_op == SCH_UOP_READ2) == port_two0[ureq_tag]);
        if (ureq_pair) assert (ureq_line0 != ureq_line1);
        else assert (ureq_line0 == ureq_line1);
      end

      // cut far->dp: answers are always taken once reset has ended
      if (was_out) assert (ursp_ready);
    end
  end

  // Holds of the response port and the unified request port
  reg prev_held;
  reg [FAR_TAG_W-1:0] prev_tag;
  reg prev_last;
  reg prev_ureq_wait;
  reg [SCH_FAU_RID_W-1:0] prev_rid;
  reg [SCH_UOP_W-1:0] prev_op;
  reg [SCH_LINE_W-1:0] prev_line0;
  reg [SCH_LINE_W-1:0] prev_line1;

  always @(posedge clk) begin
    prev_held <= rst_n && held;
    prev_tag <= far_rsp_tag;
    prev_last <= far_rsp_last;
    prev_ureq_wait <= rst_n && ureq_valid && !alloc_ready;
    prev_rid <= ureq_rid;
    prev_op <= ureq_op;
    prev_line0 <= ureq_line0;
    prev_line1 <= ureq_line1;
    if (rst_n) begin
      if (prev_held) assert (far_rsp_valid && far_rsp_tag == prev_tag && far_rsp_last == prev_last);
      if (prev_ureq_wait) begin
        assert (ureq_valid && ureq_rid == prev_rid && ureq_op == prev_op);
        assert (ureq_line0 == prev_line0 && ureq_line1 == prev_line1);
      end
    end
  end

  // Queue entries as the harness sees them
  wire [REQ_W-1:0] q_mem[0:3];
  wire [FAR_TAG_W-1:0] q_tag[0:3];
  reg [3:0] q_two;
  reg [3:0] q_valid;
  reg [1:0] q_age[0:3];
  reg [2:0] q_count[0:FAR_TAGS-1];
  reg [3:0] q_later;
  reg [3:0] ahead[0:FAR_TAGS-1];
  reg [FAR_TAGS-1:0] done_tag;

  assign q_mem[0] = probe_mem0;
  assign q_mem[1] = probe_mem1;
  assign q_mem[2] = probe_mem2;
  assign q_mem[3] = probe_mem3;
  assign q_tag[0] = probe_qtag0;
  assign q_tag[1] = probe_qtag1;
  assign q_tag[2] = probe_qtag2;
  assign q_tag[3] = probe_qtag3;

  // Record the beat count and claim epoch of each queued request
  reg [3:0] q_epoch;

  always @(posedge clk) begin
    if (req_fire) begin
      q_two[probe_wptr]   <= req_two;
      q_epoch[probe_wptr] <= epoch;
    end
  end

  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      q_age[i] = i[1:0] - probe_rptr;
      q_valid[i] = ({1'b0, q_age[i]} < probe_count);
    end
    for (t = 0; t < FAR_TAGS; t = t + 1) begin
      q_count[t] = 3'd0;
      for (i = 0; i < 4; i = i + 1) begin
        q_count[t] = q_count[t] + (q_valid[i] && q_tag[i] == t);
      end
    end

    // A queued request is the later one of its tag when its tag is busy or
    // an older queued request has the same tag
    for (i = 0; i < 4; i = i + 1) begin
      q_later[i] = probe_busy[q_tag[i]];
      for (j = 0; j < 4; j = j + 1) begin
        if (q_valid[j] && q_tag[j] == q_tag[i] && q_age[j] < q_age[i]) q_later[i] = 1'b1;
      end
    end

    // Picks that can come before each tag in round-robin order
    for (t = 0; t < FAR_TAGS; t = t + 1) begin
      ahead[t] = 4'd0;
      for (j = 0; j < FAR_TAGS; j = j + 1) begin
        if ((probe_above[j] && !probe_above[t]) || (probe_above[j] == probe_above[t] && j < t))
          ahead[t] = ahead[t] + 4'd1;
      end
    end
    done_tag = probe_done & dp_done;
  end

  // Helper invariants for the induction
  always @(posedge clk) begin
    if (rst_n) begin
      assert (probe_live == was_out);
      assert (probe_count <= 3'd4);
      assert (probe_wptr == probe_rptr + probe_count[1:0]);
      assert (probe_tag_valid == q_valid);
      assert (probe_owned == 4'd0);
      assert ((probe_fresh & ~q_valid) == 4'd0);
      if (probe_fresh != 4'd0) assert (probe_fresh == (4'd1 << (probe_wptr - 2'd1)));
      for (i = 0; i < 4; i = i + 1) begin
        if (q_valid[i]) begin
          assert (q_tag[i] == q_mem[i][REQ_W-3-:FAR_TAG_W]);
          assert (q_mem[i][REQ_W-2] == (q_mem[i][REQ_OP_LSB+:SCH_FAR_OP_W] == SCH_FAR_READ2 &&
                  q_mem[i][REQ_LINE1_LSB+SCH_LINE_W+3+:SCH_LINE_W] !=
                  q_mem[i][REQ_LINE1_LSB+:SCH_LINE_W]));
          assert ((q_mem[i][REQ_W-1] && q_mem[i][REQ_OP_LSB+:SCH_FAR_OP_W] == SCH_FAR_READ2) ==
                  q_two[i]);
          if (q_later[i]) assert (port_two1[q_tag[i]] == q_two[i]);
          else assert (port_two0[q_tag[i]] == q_two[i]);
          assert (probe_req_epoch[i] == q_epoch[i]);
          if (q_later[i]) assert (port_epoch1[q_tag[i]] == q_epoch[i]);
          else assert (port_epoch0[q_tag[i]] == q_epoch[i]);

          // The old epoch is never queued behind the new one
          for (j = 0; j < 4; j = j + 1) begin
            if (q_valid[j] && q_age[j] < q_age[i] && q_epoch[j] == epoch)
              assert (q_epoch[i] == epoch);
          end
        end
      end

      // Reuse hold
      if (reuse_wait) assert (probe_reuse_hold);
      if (probe_reuse_hold) begin
        assert (probe_count != 3'd0 && probe_reuse_ptr == probe_wptr - 2'd1);
      end

      for (t = 0; t < FAR_TAGS; t = t + 1) begin
        assert (port_open[t] <= 2'd2);
        assert (port_open[t] == probe_busy[t] + q_count[t]);
        if (probe_busy[t]) assert (port_two0[t] == probe_two[t]);
        if (probe_busy[t]) assert (port_epoch0[t] == probe_tag_epoch[t]);
        if (probe_zero[t] || !probe_busy[t]) begin
          assert (!dp_open[t] && !dp_done[t]);
          assert (!(ureq_valid && ureq_tag == t));
        end
        if (probe_zero[t] && probe_busy[t]) assert (!probe_two[t]);
        if (!probe_busy[t]) assert (!probe_done[t]);
        if (probe_busy[t] && !probe_zero[t]) begin
          assert ((ureq_valid && ureq_tag == t) + dp_open[t] + dp_done[t] == 1);
          assert (probe_done[t] == (dp_done[t] && !(far_rsp_valid && far_rsp_tag == t)));
        end
        if (probe_zero[t] && probe_busy[t]) begin
          assert (probe_last0[t]);
          if (!probe_done[t]) assert (far_rsp_valid && far_rsp_tag == t);
        end
        if (dp_open[t]) begin
          assert (!probe_done[t]);
          assert (dp_two[t] == probe_two[t] && dp_beat[t] == probe_beat[t]);
          if (!dp_beat[t]) assert (probe_last0[t]);
          if (!dp_two[t]) assert (!dp_beat[t]);
          if (dp_two[t] && dp_beat[t]) assert (!probe_last0[t]);
        end
        if (dp_done[t]) assert (probe_last0[t] == !probe_two[t]);
        if (done_tag[t]) begin
          assert ({1'b0, age[t]} + {ahead[t], 1'b0} + probe_second <= FAR_BOUND - 3);
        end
        if (dp_done[t] && !probe_done[t]) begin
          assert (age[t] + !far_rsp_last <= FAR_BOUND);
        end
      end

      if (ureq_valid) begin
        assert (probe_busy[ureq_tag] && !probe_zero[ureq_tag] && !probe_done[ureq_tag]);
        assert (probe_last0[ureq_tag] && !probe_beat[ureq_tag]);
        assert (probe_two[ureq_tag] == (ureq_op == SCH_UOP_READ2));
      end

      // Response register and second beat
      if (far_rsp_valid) begin
        assert (probe_busy[far_rsp_tag] && !probe_done[far_rsp_tag]);
        assert (probe_zero[far_rsp_tag] || dp_done[far_rsp_tag]);
        if (!far_rsp_last) assert (probe_second && probe_second_tag == far_rsp_tag);
        if (!far_rsp_last) assert (probe_two[far_rsp_tag] && !mid);
      end
      if (probe_second) begin
        assert (far_rsp_valid && !far_rsp_last && probe_second_tag == far_rsp_tag);
      end
      if (mid) assert (far_rsp_valid && far_rsp_tag == mid_tag && far_rsp_last);
      if (mid) assert (probe_two[mid_tag] && port_two0[mid_tag]);
      assert (!probe_above[0]);
      for (t = 1; t < FAR_TAGS; t = t + 1) begin
        if (probe_above[t-1]) assert (probe_above[t]);
      end
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (rst_n) begin
      cover (answered && far_rsp_status == SCH_FST_OK && !port_two0[far_rsp_tag]);
      cover (answered && mid);
      cover (req_fire && port_open[req_tag_q] != 2'd0);
      cover (answered && ref_prior && port_open[far_rsp_tag] == 2'd2);
    end
  end

endmodule
