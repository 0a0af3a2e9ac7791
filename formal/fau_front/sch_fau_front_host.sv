// Host front-end proof harness
module sch_fau_front_host (
    input wire clk,

    // Host AXI
    input wire       aw_go,
    input wire       aw_id,
    input wire       aw_bad,
    input wire [7:0] aw_len,
    input wire       w_go,
    input wire       w_full,
    input wire       b_ready,
    input wire       ar_go,
    input wire       ar_id,
    input wire       ar_bad,
    input wire [7:0] ar_len,
    input wire       r_ready,
    input wire       err_ready,

    // Allocation stage and datapath
    input wire       alloc_ready,
    input wire       ursp_valid,
    input wire [1:0] ursp_src,
    input wire [1:0] ursp_slot,
    input wire [2:0] ursp_status,

    // Watched transaction
    input wire       watch_go
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer HOST_SLOTS = 4;
  localparam [1:0] AXI_OKAY = 2'b00;
  localparam [1:0] AXI_SLVERR = 2'b10;

  // Answer bound in cycles of an unheld channel, counted from the cycle the
  // watched transaction is answered by the datapath with no older one of its
  // ID left, plus one cycle for each beat of another transaction sent first.
  // At most one transaction of each other slot goes first.
  localparam integer HOST_BASE = 2;

  integer s;
  integer i;
  integer j;
  integer k;

  localparam integer AQ_W = 1 + 8 + SCH_ADDR_W + SCH_HOST_ID_W;

  // Probes, tied to the unit's state by the proof script
  wire probe_req_live;
  wire probe_rsp_live;
  wire [2:0] probe_open_count;
  wire [1:0] probe_ar_wptr;
  wire [1:0] probe_ar_rptr;
  wire [2:0] probe_ar_count;
  wire [3:0] probe_ar_fresh;
  wire [3:0] probe_ar_owned;
  wire [AQ_W-1:0] probe_ar_mem0;
  wire [AQ_W-1:0] probe_ar_mem1;
  wire [AQ_W-1:0] probe_ar_mem2;
  wire [AQ_W-1:0] probe_ar_mem3;
  wire [1:0] probe_aw_wptr;
  wire [1:0] probe_aw_rptr;
  wire [2:0] probe_aw_count;
  wire [3:0] probe_aw_fresh;
  wire [3:0] probe_aw_owned;
  wire [AQ_W-1:0] probe_aw_mem0;
  wire [AQ_W-1:0] probe_aw_mem1;
  wire [AQ_W-1:0] probe_aw_mem2;
  wire [AQ_W-1:0] probe_aw_mem3;
  wire [1:0] probe_w_count;
  wire [8:0] probe_wdrop_seen;
  wire probe_alloc;
  wire probe_alloc_write;
  wire [1:0] probe_free_slot;
  wire [HOST_SLOTS-1:0] probe_busy;
  wire [HOST_SLOTS-1:0] probe_done;
  wire [HOST_SLOTS-1:0] probe_write;
  wire [HOST_SLOTS-1:0] probe_zero;
  wire [HOST_SLOTS*HOST_SLOTS-1:0] probe_older;
  wire [SCH_HOST_ID_W-1:0] probe_id0;
  wire [SCH_HOST_ID_W-1:0] probe_id1;
  wire [SCH_HOST_ID_W-1:0] probe_id2;
  wire [SCH_HOST_ID_W-1:0] probe_id3;
  wire [7:0] probe_len0;
  wire [7:0] probe_len1;
  wire [7:0] probe_len2;
  wire [7:0] probe_len3;
  wire [1:0] probe_resp0;
  wire [1:0] probe_resp1;
  wire [1:0] probe_resp2;
  wire [1:0] probe_resp3;
  wire probe_ret_r_valid;
  wire [1:0] probe_ret_r_slot;
  wire probe_ret_b_valid;
  wire [1:0] probe_ret_b_slot;
  wire [1:0] probe_r_last_grant;
  wire probe_r_burst;
  wire [1:0] probe_r_burst_slot;
  wire [7:0] probe_r_burst_left;
  wire probe_r_zero;
  wire [HOST_SLOTS-1:0] probe_r_ready_q;
  wire [HOST_SLOTS-1:0] probe_r_gone;
  wire probe_r_pick;
  wire probe_r_final;
  wire [1:0] probe_r_slot;
  wire [1:0] probe_b_last_grant;
  wire [HOST_SLOTS-1:0] probe_b_ready_q;
  wire [HOST_SLOTS-1:0] probe_b_gone;
  wire probe_b_pick;
  wire [1:0] probe_b_slot;
  wire [SCH_DATA_W-1:0] probe_data0;
  wire [SCH_DATA_W-1:0] probe_data1;
  wire [SCH_DATA_W-1:0] probe_data2;
  wire [SCH_DATA_W-1:0] probe_data3;
  wire [SCH_DATA_W-1:0] probe_rdata;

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
  reg aw_valid;
  reg aw_id_q;
  reg aw_bad_q;
  reg [7:0] aw_len_q;
  reg w_valid;
  reg w_full_q;
  reg ar_valid;
  reg ar_id_q;
  reg ar_bad_q;
  reg [7:0] ar_len_q;
  wire s_axi_awready;
  wire s_axi_wready;
  wire s_axi_arready;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
      w_valid  <= 1'b0;
      ar_valid <= 1'b0;
    end else begin
      if (!aw_valid || s_axi_awready) begin
        aw_valid <= aw_go;
        aw_id_q  <= aw_id;
        aw_bad_q <= aw_bad;
        aw_len_q <= aw_len;
      end
      if (!w_valid || s_axi_wready) begin
        w_valid  <= w_go;
        w_full_q <= w_full;
      end
      if (!ar_valid || s_axi_arready) begin
        ar_valid  <= ar_go;
        ar_id_q   <= ar_id;
        ar_bad_q  <= ar_bad;
        ar_len_q  <= ar_len;
      end
    end
  end

  // Shape rule of the specification: a good transaction is one whole line
  wire ar_good = !ar_bad_q && ar_len_q == 8'd0;
  wire aw_good = !aw_bad_q && aw_len_q == 8'd0;

  // Unit under proof
  wire [SCH_HOST_ID_W-1:0] s_axi_bid;
  wire [1:0] s_axi_bresp;
  wire s_axi_bvalid;
  wire [SCH_HOST_ID_W-1:0] s_axi_rid;
  wire [SCH_DATA_W-1:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  wire s_axi_rlast;
  wire s_axi_ruser;
  wire s_axi_rvalid;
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
  reg [SCH_DATA_W-1:0] ursp_data;

  sch_fau_host dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid({{(SCH_HOST_ID_W - 1) {1'b0}}, aw_id_q}),
      .s_axi_awaddr({SCH_ADDR_W{1'b0}}),
      .s_axi_awlen(aw_len_q),
      .s_axi_awsize(aw_bad_q ? 3'd5 : 3'd6),
      .s_axi_awburst(2'b01),
      .s_axi_awvalid(aw_valid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata({SCH_DATA_W{1'b0}}),
      .s_axi_wstrb({SCH_STRB_W{w_full_q}}),
      .s_axi_wlast(1'b1),
      .s_axi_wvalid(w_valid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(b_ready),
      .s_axi_arid({{(SCH_HOST_ID_W - 1) {1'b0}}, ar_id_q}),
      .s_axi_araddr({SCH_ADDR_W{1'b0}}),
      .s_axi_arlen(ar_len_q),
      .s_axi_arsize(ar_bad_q ? 3'd5 : 3'd6),
      .s_axi_arburst(2'b01),
      .s_axi_arvalid(ar_valid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_ruser(s_axi_ruser),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(r_ready),
      .sch_reg_fau_queue_busy({SCH_QUEUES{1'b0}}),
      .sch_reg_q_sqbase({(SCH_QUEUES * SCH_LINE_W) {1'b0}}),
      .sch_reg_q_cqbase({(SCH_QUEUES * SCH_LINE_W) {1'b0}}),
      .sch_reg_q_sqlog2({(SCH_QUEUES * SCH_QLOG2_W) {1'b0}}),
      .sch_reg_q_cqlog2({(SCH_QUEUES * SCH_QLOG2_W) {1'b0}}),
      .sch_reg_fau_table_busy({SCH_TABLES{1'b0}}),
      .sch_reg_fau_stash_base({(SCH_TABLES * SCH_STASH_BASE_W) {1'b0}}),
      .sch_reg_mov_logbase({SCH_LINE_W{1'b0}}),
      .sch_fau_host_ureq_valid(ureq_valid),
      .sch_fau_host_ureq_src(ureq_src),
      .sch_fau_host_ureq_rid(ureq_rid),
      .sch_fau_host_ureq_op(ureq_op),
      .sch_fau_host_ureq_line0(ureq_line0),
      .sch_fau_host_ureq_line1(ureq_line1),
      .sch_fau_host_ureq_pair(ureq_pair),
      .sch_fau_host_ureq_off0(ureq_off0),
      .sch_fau_host_ureq_off1(ureq_off1),
      .sch_fau_host_ureq_wide(ureq_wide),
      .sch_fau_host_ureq_opa(ureq_opa),
      .sch_fau_host_ureq_opb(ureq_opb),
      .sch_fau_host_ureq_wdata(ureq_wdata),
      .sch_fau_host_ureq_wstrb(ureq_wstrb),
      .sch_fau_host_ureq_full(ureq_full),
      .sch_fau_alloc_host_ready(alloc_ready),
      .sch_fau_ursp_valid(ursp_valid),
      .sch_fau_ursp_src(ursp_src),
      .sch_fau_ursp_rid({{(SCH_FAU_RID_W - 2) {1'b0}}, ursp_slot}),
      .sch_fau_ursp_status(ursp_status),
      .sch_fau_ursp_applied(1'b0),
      .sch_fau_ursp_last(1'b1),
      .sch_fau_ursp_data(ursp_data),
      .sch_fau_host_ursp_ready(ursp_ready),
      .sch_fau_host_err_valid(err_valid),
      .sch_fau_host_err_code(err_code),
      .sch_fau_host_err_info(err_info),
      .sch_fau_host_err_ready(err_ready),
      .sch_fau_maint_epoch(1'b0),
      .sch_fau_host_prior_open(prior_open)
  );

  // Handshakes
  wire ar_fire = ar_valid && s_axi_arready;
  wire aw_fire = aw_valid && s_axi_awready;
  wire r_fire = s_axi_rvalid && r_ready;
  wire r_done = r_fire && s_axi_rlast;
  wire b_fire = s_axi_bvalid && b_ready;
  wire ureq_fire = ureq_valid && alloc_ready;
  wire [1:0] ureq_slot = ureq_rid[1:0];
  wire ureq_write = (ureq_op == SCH_UOP_WRITE);
  wire ursp_host = ursp_valid && (ursp_src == SCH_FAU_SRC_HOST);
  wire ursp_take = ursp_host && ursp_ready;

  // Port reference: open transactions per ID and direction, the ARLEN of
  // each open read of an ID in order, and the beats taken of the oldest
  reg [2:0] read_open[0:1];
  reg [2:0] write_open[0:1];
  reg [31:0] read_len[0:1];
  reg [7:0] read_beat[0:1];
  reg [2:0] good_wait[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_open[0] <= 3'd0;
      read_open[1] <= 3'd0;
      write_open[0] <= 3'd0;
      write_open[1] <= 3'd0;
      read_beat[0] <= 8'd0;
      read_beat[1] <= 8'd0;
      good_wait[0] <= 3'd0;
      good_wait[1] <= 3'd0;
    end else begin
      for (s = 0; s < 2; s = s + 1) begin
        read_open[s] <= read_open[s] + (ar_fire && ar_id_q == s) - (r_done && s_axi_rid == s);
        write_open[s] <= write_open[s] + (aw_fire && aw_id_q == s) - (b_fire && s_axi_bid == s);
        if (r_fire && s_axi_rid == s) read_beat[s] <= s_axi_rlast ? 8'd0 : read_beat[s] + 8'd1;
      end

      // Shift out the answered read, then append the new one
      for (s = 0; s < 2; s = s + 1) begin
        if (r_done && s_axi_rid == s) begin
          read_len[s] <= read_len[s] >> 8;
          if (ar_fire && ar_id_q == s) read_len[s][8*(read_open[s]-3'd1)+:8] <= ar_len_q;
        end else if (ar_fire && ar_id_q == s) begin
          read_len[s][8*read_open[s]+:8] <= ar_len_q;
        end
      end

      // Good transactions accepted and not yet sent on, per direction
      good_wait[0] <= good_wait[0] + (ar_fire && ar_good) - (ureq_fire && !ureq_write);
      good_wait[1] <= good_wait[1] + (aw_fire && aw_good) - (ureq_fire && ureq_write);
    end
  end

  // Datapath reference: slots sent on the unified request port and not yet answered
  reg [HOST_SLOTS-1:0] dp_open;
  reg [HOST_SLOTS-1:0] dp_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_open <= 0;
    end else begin
      for (s = 0; s < HOST_SLOTS; s = s + 1) begin
        if (ursp_take && ursp_slot == s) dp_open[s] <= 1'b0;
        if (ureq_fire && ureq_slot == s) begin
          dp_open[s]  <= 1'b1;
          dp_write[s] <= ureq_write;
        end
      end
    end
  end

  // Where the watched transaction is: its address queue, its slot, or the response register
  localparam [1:0] W_QUEUED = 2'd0;
  localparam [1:0] W_SLOT = 2'd1;
  localparam [1:0] W_SENT = 2'd2;

  // Watched transaction: its direction, ID, the transactions of that ID and
  // direction ahead of it at the port, and the good ones of its direction
  // ahead of it on the unified request port. Once it is ready, w_idle counts
  // the unheld cycles in which its channel picks no beat of another
  // transaction, and w_passed the transactions that go first.
  reg w_on;
  reg w_write;
  reg w_id;
  reg w_good;
  reg [7:0] w_len;
  reg [2:0] w_before;
  reg [2:0] w_ahead;
  reg w_sent;
  reg [1:0] w_slot;
  reg w_answered;
  reg [2:0] w_idle;
  reg [2:0] w_passed;
  reg w_waited;
  reg [1:0] w_stage;
  reg [1:0] w_qidx;
  reg [1:0] w_hslot;
  wire w_pick_read = watch_go && !w_on && ar_fire;
  wire w_pick_write = watch_go && !w_on && aw_fire && !ar_fire;
  wire w_port = w_on && (w_write ? (b_fire && s_axi_bid == w_id) :
      (r_done && s_axi_rid == w_id));
  wire w_here = w_port && (w_before == 3'd0);
  wire w_ready = w_on && w_before == 3'd0 && w_answered;
  wire w_held = w_write ? (s_axi_bvalid && !b_ready) : (s_axi_rvalid && !r_ready);
  wire w_other = w_stage == W_SLOT && (w_write ? (probe_b_pick && probe_b_slot != w_hslot) :
      (probe_r_pick && probe_r_slot != w_hslot));
  wire w_other_new = w_stage == W_SLOT && (w_write ? (probe_b_pick && probe_b_slot != w_hslot) :
      (probe_r_pick && !probe_r_burst && probe_r_slot != w_hslot));
  wire w_burst_found = !w_waited && w_stage == W_SLOT && !w_write && probe_r_burst;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_on <= 1'b0;
      w_sent <= 1'b0;
      w_answered <= 1'b0;
      w_idle <= 3'd0;
      w_passed <= 3'd0;
      w_waited <= 1'b0;
    end else begin
      if (w_pick_read || w_pick_write) begin
        w_on <= 1'b1;
        w_write <= w_pick_write;
        w_id <= w_pick_write ? aw_id_q : ar_id_q;
        w_good <= w_pick_write ? aw_good : ar_good;
        w_len <= w_pick_write ? aw_len_q : ar_len_q;
        w_before <= w_pick_write ? write_open[aw_id_q] - (b_fire && s_axi_bid == aw_id_q) :
            read_open[ar_id_q] - (r_done && s_axi_rid == ar_id_q);
        w_ahead <= w_pick_write ? good_wait[1] - (ureq_fire && ureq_write) :
            good_wait[0] - (ureq_fire && !ureq_write);
        w_sent <= 1'b0;
        w_answered <= 1'b0;
        w_idle <= 3'd0;
        w_passed <= 3'd0;
        w_waited <= 1'b0;
        w_stage <= W_QUEUED;
        w_qidx <= w_pick_write ? probe_aw_wptr : probe_ar_wptr;
      end else if (w_on) begin
        if (w_stage == W_QUEUED && probe_alloc && probe_alloc_write == w_write &&
            (w_write ? probe_aw_rptr : probe_ar_rptr) == w_qidx) begin
          w_stage <= W_SLOT;
          w_hslot <= probe_free_slot;
        end
        if (w_stage == W_SLOT && (w_write ? (probe_b_pick && probe_b_slot == w_hslot) :
            (probe_r_pick && probe_r_final && probe_r_slot == w_hslot)))
          w_stage <= W_SENT;
        if (w_here) w_on <= 1'b0;
        else if (w_port) w_before <= w_before - 3'd1;
        if (ureq_fire && ureq_write == w_write && w_good && !w_sent) begin
          if (w_ahead == 3'd0) begin
            w_sent <= 1'b1;
            w_slot <= ureq_slot;
          end else begin
            w_ahead <= w_ahead - 3'd1;
          end
        end
        if (ursp_take && w_sent && ursp_slot == w_slot && dp_open[w_slot]) w_answered <= 1'b1;
        if (w_ready) begin
          w_waited <= 1'b1;
          if (!w_held && !w_other) w_idle <= w_idle + 3'd1;
          w_passed <= w_passed + {2'd0, w_other_new} + {2'd0, w_burst_found};
        end
      end
    end
  end

  // The watched transaction alone gets a marked answer: bit 0 of a read's
  // data, or MEM_ERROR for a store while other stores get OK
  wire w_slot_marked = w_on && w_sent && !w_answered && ursp_slot == w_slot;

  always @(*) begin
    ursp_data = {SCH_DATA_W{1'b0}};
    ursp_data[0] = w_slot_marked;
  end

  // cut dp->host: an answer only for a slot sent on the unified request port and still open, one beat each
  always @(*) begin
    if (!rst_n) assume (!ursp_valid);
    if (ursp_host) begin
      assume (dp_open[ursp_slot]);
      if (w_slot_marked && w_write) assume (ursp_status == SCH_FST_MEM_ERROR);
      if (!w_slot_marked && w_on && w_write && dp_write[ursp_slot])
        assume (ursp_status == SCH_FST_OK);
      if (w_slot_marked && !w_write) assume (ursp_status == SCH_FST_OK);
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      // Answered once, with the beats the transaction asked for
      if (s_axi_bvalid) assert (s_axi_bid < 2 && write_open[s_axi_bid[0]] != 3'd0);
      if (s_axi_rvalid) begin
        assert (s_axi_rid < 2 && read_open[s_axi_rid[0]] != 3'd0);
        assert (s_axi_rlast == (read_beat[s_axi_rid[0]] == read_len[s_axi_rid[0]][7:0]));
      end

      // In order per ID: the watched transaction is answered when every
      // earlier one of its ID and direction has been, with its own answer
      if (w_port && w_before == 3'd0) begin
        if (!w_good) begin
          if (w_write) assert (s_axi_bresp == AXI_SLVERR);
          else assert (s_axi_rresp == AXI_SLVERR && s_axi_rdata == 0);
        end else begin
          if (w_write) assert (s_axi_bresp == AXI_SLVERR);
          else assert (s_axi_rresp == AXI_OKAY && s_axi_rdata[0]);
        end
      end
      if (w_on && !w_write && s_axi_rvalid && s_axi_rid == w_id && w_before != 3'd0) begin
        assert (!s_axi_rdata[0]);
      end

      // Progress once the datapath has answered and no older one is left
      if (w_ready && w_good) assert (w_idle <= HOST_BASE && w_passed <= HOST_SLOTS - 1);

      // cut host->alloc: a request holds until taken, its slot is not open in the datapath
      if (ureq_valid) begin
        assert (ureq_src == SCH_FAU_SRC_HOST);
        assert (ureq_rid[SCH_FAU_RID_W-1:2] == 0);
        assert (!dp_open[ureq_slot]);
        assert (ureq_op == SCH_UOP_READ || ureq_op == SCH_UOP_WRITE);
        assert (!ureq_pair);
      end

      // cut host->dp: answers are always taken once reset has ended
      if (was_out) assert (ursp_ready);
    end
  end

  // Holds of the response and unified request ports
  reg prev_r_held;
  reg prev_b_held;
  reg prev_ureq_wait;
  reg [SCH_HOST_ID_W-1:0] prev_rid;
  reg prev_rlast;
  reg [SCH_HOST_ID_W-1:0] prev_bid;
  reg [SCH_FAU_RID_W-1:0] prev_ureq_rid;
  reg [SCH_UOP_W-1:0] prev_ureq_op;

  always @(posedge clk) begin
    prev_r_held <= rst_n && s_axi_rvalid && !r_ready;
    prev_b_held <= rst_n && s_axi_bvalid && !b_ready;
    prev_ureq_wait <= rst_n && ureq_valid && !alloc_ready;
    prev_rid <= s_axi_rid;
    prev_rlast <= s_axi_rlast;
    prev_bid <= s_axi_bid;
    prev_ureq_rid <= ureq_rid;
    prev_ureq_op <= ureq_op;
    if (rst_n) begin
      if (prev_r_held) assert (s_axi_rvalid && s_axi_rid == prev_rid && s_axi_rlast == prev_rlast);
      if (prev_b_held) assert (s_axi_bvalid && s_axi_bid == prev_bid);
      if (prev_ureq_wait) assert (ureq_valid && ureq_rid == prev_ureq_rid && ureq_op == prev_ureq_op);
    end
  end

  // Address queues, slots and masks as the harness sees them
  wire [AQ_W-1:0] q_mem[0:1][0:3];
  wire [SCH_HOST_ID_W-1:0] slot_id[0:HOST_SLOTS-1];
  wire [7:0] slot_len[0:HOST_SLOTS-1];
  wire [1:0] slot_resp[0:HOST_SLOTS-1];
  wire [SCH_DATA_W-1:0] slot_data[0:HOST_SLOTS-1];
  wire [1:0] q_rptr[0:1];
  wire [1:0] q_wptr[0:1];
  wire [2:0] q_count[0:1];

  assign q_mem[0][0] = probe_ar_mem0;
  assign q_mem[0][1] = probe_ar_mem1;
  assign q_mem[0][2] = probe_ar_mem2;
  assign q_mem[0][3] = probe_ar_mem3;
  assign q_mem[1][0] = probe_aw_mem0;
  assign q_mem[1][1] = probe_aw_mem1;
  assign q_mem[1][2] = probe_aw_mem2;
  assign q_mem[1][3] = probe_aw_mem3;
  assign q_rptr[0] = probe_ar_rptr;
  assign q_rptr[1] = probe_aw_rptr;
  assign q_wptr[0] = probe_ar_wptr;
  assign q_wptr[1] = probe_aw_wptr;
  assign q_count[0] = probe_ar_count;
  assign q_count[1] = probe_aw_count;
  assign slot_id[0] = probe_id0;
  assign slot_id[1] = probe_id1;
  assign slot_id[2] = probe_id2;
  assign slot_id[3] = probe_id3;
  assign slot_len[0] = probe_len0;
  assign slot_len[1] = probe_len1;
  assign slot_len[2] = probe_len2;
  assign slot_len[3] = probe_len3;
  assign slot_resp[0] = probe_resp0;
  assign slot_resp[1] = probe_resp1;
  assign slot_resp[2] = probe_resp2;
  assign slot_resp[3] = probe_resp3;
  assign slot_data[0] = probe_data0;
  assign slot_data[1] = probe_data1;
  assign slot_data[2] = probe_data2;
  assign slot_data[3] = probe_data3;

  reg [1:0] q_age[0:1][0:3];
  reg [3:0] q_valid[0:1];
  reg [3:0] q_good_ahead[0:1][0:3];
  reg [HOST_SLOTS-1:0] ret;
  reg [HOST_SLOTS-1:0] live;
  reg [HOST_SLOTS-1:0] ready_r;
  reg [HOST_SLOTS-1:0] ready_b;
  reg [3:0] rank[0:HOST_SLOTS-1];
  reg [3:0] q_rank[0:1][0:3];
  reg [3:0] live_count[0:1][0:1];
  reg [3:0] queue_count[0:1][0:1];
  reg [3:0] good_count[0:1];
  reg [1:0] reg_same[0:1][0:1];
  reg [3:0] w_queue_before;
  reg [3:0] w_queue_good;
  reg [1:0] ahead_r;
  reg [1:0] ahead_b;
  reg ready_vec_r;
  reg ready_vec_b;
  reg w_vec;
  reg [1:0] w_ahead_now;

  always @(*) begin
    for (i = 0; i < 2; i = i + 1) begin
      q_valid[i] = 4'd0;
      for (j = 0; j < 4; j = j + 1) begin
        q_age[i][j] = j[1:0] - q_rptr[i];
        q_valid[i][j] = ({1'b0, q_age[i][j]} < q_count[i]);
      end
    end

    for (k = 0; k < HOST_SLOTS; k = k + 1) begin
      ret[k] = (probe_ret_r_valid && probe_ret_r_slot == k) ||
          (probe_ret_b_valid && probe_ret_b_slot == k);
      live[k] = probe_busy[k] && !ret[k];
      ready_r[k] = probe_busy[k] && probe_done[k] && !probe_write[k] &&
          probe_older[k*HOST_SLOTS+:HOST_SLOTS] == 0;
      ready_b[k] = probe_busy[k] && probe_done[k] && probe_write[k] &&
          probe_older[k*HOST_SLOTS+:HOST_SLOTS] == 0;
    end

    // Open transactions per direction and ID: queued, in a slot, in the response register
    for (i = 0; i < 2; i = i + 1) begin
      good_count[i] = 4'd0;
      for (s = 0; s < 2; s = s + 1) begin
        live_count[i][s] = 4'd0;
        queue_count[i][s] = 4'd0;
        for (k = 0; k < HOST_SLOTS; k = k + 1) begin
          if (live[k] && probe_write[k] == i && slot_id[k] == s)
            live_count[i][s] = live_count[i][s] + 4'd1;
        end
        for (j = 0; j < 4; j = j + 1) begin
          if (q_valid[i][j] && q_mem[i][j][SCH_HOST_ID_W-1:0] == s)
            queue_count[i][s] = queue_count[i][s] + 4'd1;
        end
      end
      for (j = 0; j < 4; j = j + 1) begin
        if (q_valid[i][j] && q_mem[i][j][AQ_W-1]) good_count[i] = good_count[i] + 4'd1;
      end
    end
    for (s = 0; s < 2; s = s + 1) begin
      reg_same[0][s] = s_axi_rvalid && s_axi_rlast && s_axi_rid == s;
      reg_same[1][s] = s_axi_bvalid && s_axi_bid == s;
    end

    // Rank of each slot and queue entry among the open ones of its ID and direction
    for (k = 0; k < HOST_SLOTS; k = k + 1) begin
      rank[k] = {2'd0, reg_same[probe_write[k]][slot_id[k][0]]};
      for (j = 0; j < HOST_SLOTS; j = j + 1) begin
        if (probe_older[k*HOST_SLOTS+j] && !ret[j]) rank[k] = rank[k] + 4'd1;
      end
    end
    for (i = 0; i < 2; i = i + 1) begin
      for (j = 0; j < 4; j = j + 1) begin
        q_rank[i][j] = live_count[i][q_mem[i][j][0]] + reg_same[i][q_mem[i][j][0]];
        q_good_ahead[i][j] = 4'd0;
        for (k = 0; k < 4; k = k + 1) begin
          if (q_valid[i][k] && q_age[i][k] < q_age[i][j]) begin
            if (q_mem[i][k][SCH_HOST_ID_W-1:0] == q_mem[i][j][SCH_HOST_ID_W-1:0])
              q_rank[i][j] = q_rank[i][j] + 4'd1;
            if (q_mem[i][k][AQ_W-1]) q_good_ahead[i][j] = q_good_ahead[i][j] + 4'd1;
          end
        end
      end
    end
    w_queue_before = q_rank[w_write][w_qidx];
    w_queue_good = q_good_ahead[w_write][w_qidx] +
        (ureq_valid && ureq_write == w_write);

    // Picks that can still come before the watched slot in round-robin
    // order, and whether its slot is seen by the pick
    ahead_r = w_hslot - probe_r_last_grant - 2'd1;
    ahead_b = w_hslot - probe_b_last_grant - 2'd1;
    ready_vec_r = probe_r_ready_q[w_hslot] && !probe_r_gone[w_hslot];
    ready_vec_b = probe_b_ready_q[w_hslot] && !probe_b_gone[w_hslot];
    w_vec = w_write ? ready_vec_b : ready_vec_r;
    w_ahead_now = w_write ? ahead_b : ahead_r;
  end

  // Helper invariants for the induction
  always @(posedge clk) begin
    if (rst_n) begin
      assert (probe_req_live == was_out && probe_rsp_live == was_out);
      assert (start == 2'b11);

      // Request side
      assert (probe_ar_owned == 4'd0 && probe_aw_owned == 4'd0);
      assert (probe_w_count <= 2'd2);
      if (q_count[1] == 3'd0 || q_mem[1][q_rptr[1]][AQ_W-1] || probe_aw_fresh[q_rptr[1]])
        assert (probe_wdrop_seen == 9'd0);
      else assert (probe_wdrop_seen <= {1'b0, q_mem[1][q_rptr[1]][AQ_W-2-:8]} + 9'd1);
      for (i = 0; i < 2; i = i + 1) begin
        assert (q_count[i] <= 3'd4);
        assert (q_wptr[i] == q_rptr[i] + q_count[i][1:0]);
        for (j = 0; j < 4; j = j + 1) begin
          if (q_valid[i][j]) begin
            assert (q_mem[i][j][SCH_HOST_ID_W-1:1] == 0);
            if (q_mem[i][j][AQ_W-1]) assert (q_mem[i][j][AQ_W-2-:8] == 8'd0);
          end
        end
      end
      assert ((probe_ar_fresh & ~q_valid[0]) == 4'd0);
      assert ((probe_aw_fresh & ~q_valid[1]) == 4'd0);
      if (probe_ar_fresh != 4'd0) assert (probe_ar_fresh == (4'd1 << (probe_ar_wptr - 2'd1)));
      if (probe_aw_fresh != 4'd0) assert (probe_aw_fresh == (4'd1 << (probe_aw_wptr - 2'd1)));
      assert ({1'b0, probe_open_count} == {1'b0, read_open[0]} + read_open[1] + write_open[0] +
              write_open[1]);
      assert (probe_open_count <= HOST_SLOTS);
      assert ({1'b0, good_wait[0]} == good_count[0] + (ureq_valid && !ureq_write));
      assert ({1'b0, good_wait[1]} == good_count[1] + (ureq_valid && ureq_write));

      // Open counts and read lengths per ID
      for (s = 0; s < 2; s = s + 1) begin
        assert ({1'b0, read_open[s]} == queue_count[0][s] + live_count[0][s] + reg_same[0][s]);
        assert ({1'b0, write_open[s]} == queue_count[1][s] + live_count[1][s] + reg_same[1][s]);
        if (!(s_axi_rvalid && s_axi_rid == s)) assert (read_beat[s] == 8'd0);
        assert (read_beat[s] <= read_len[s][7:0]);
      end
      for (j = 0; j < 4; j = j + 1) begin
        if (q_valid[0][j]) begin
          assert (q_rank[0][j] < 4'd4);
          assert (read_len[q_mem[0][j][0]][8*q_rank[0][j][1:0]+:8] == q_mem[0][j][AQ_W-2-:8]);
        end
      end

      // Slots
      for (k = 0; k < HOST_SLOTS; k = k + 1) begin
        if (probe_done[k]) assert (probe_busy[k]);
        if (probe_busy[k]) begin
          assert (slot_id[k][SCH_HOST_ID_W-1:1] == 0);
          if (probe_write[k] || !probe_zero[k]) assert (slot_len[k] == 8'd0);
          for (j = 0; j < HOST_SLOTS; j = j + 1) begin
            if (probe_older[k*HOST_SLOTS+j]) begin
              assert (probe_busy[j] && probe_write[j] == probe_write[k] &&
                      slot_id[j] == slot_id[k]);
              for (i = 0; i < HOST_SLOTS; i = i + 1) begin
                if (probe_older[j*HOST_SLOTS+i]) assert (probe_older[k*HOST_SLOTS+i]);
              end
            end
            if (j != k && probe_busy[j] && probe_write[j] == probe_write[k] &&
                slot_id[j] == slot_id[k])
              assert (probe_older[k*HOST_SLOTS+j] != probe_older[j*HOST_SLOTS+k]);
          end
          if (!probe_write[k] && live[k]) begin
            assert (rank[k] < 4'd4);
            assert (read_len[slot_id[k][0]][8*rank[k][1:0]+:8] == slot_len[k]);
          end
          if (live[k] && !probe_done[k]) begin
            assert (!probe_zero[k]);
            assert (dp_open[k] != (ureq_valid && ureq_slot == k));
          end
          if (live[k] && probe_done[k] && !probe_write[k] && !probe_zero[k])
            assert (slot_data[k][0] == (w_on && w_stage == W_SLOT && w_hslot == k));
        end
        if (ret[k]) begin
          assert (probe_busy[k] && !probe_done[k] && !dp_open[k]);
          assert (probe_older[k*HOST_SLOTS+:HOST_SLOTS] == 0);
        end
        if (dp_open[k]) begin
          assert (probe_busy[k] && !probe_done[k] && !probe_zero[k] && !ret[k]);
          assert (dp_write[k] == probe_write[k]);
        end
        if (probe_r_ready_q[k] && !probe_r_gone[k]) assert (ready_r[k]);
        if (probe_b_ready_q[k] && !probe_b_gone[k]) assert (ready_b[k]);
      end
      assert (probe_older[0] == 1'b0 && probe_older[5] == 1'b0);
      assert (probe_older[10] == 1'b0 && probe_older[15] == 1'b0);
      if (ureq_valid) begin
        assert (probe_busy[ureq_slot] && !probe_done[ureq_slot] && !probe_zero[ureq_slot]);
        assert (!ret[ureq_slot] && probe_write[ureq_slot] == ureq_write);
      end

      // Response registers
      assert (probe_r_gone == (probe_ret_r_valid ? 4'd1 << probe_ret_r_slot : 4'd0));
      assert (probe_b_gone == (probe_ret_b_valid ? 4'd1 << probe_ret_b_slot : 4'd0));
      if (probe_ret_r_valid) begin
        assert (s_axi_rvalid && s_axi_rlast && s_axi_rid == slot_id[probe_ret_r_slot]);
        assert (!probe_write[probe_ret_r_slot]);
      end
      if (probe_ret_b_valid) begin
        assert (s_axi_bvalid && s_axi_bid == slot_id[probe_ret_b_slot]);
        assert (probe_write[probe_ret_b_slot]);
      end
      if (s_axi_rvalid) assert (s_axi_rid[SCH_HOST_ID_W-1:1] == 0);
      if (s_axi_bvalid) assert (s_axi_bid[SCH_HOST_ID_W-1:1] == 0);
      assert (probe_r_burst == (s_axi_rvalid && !s_axi_rlast));
      if (probe_r_burst) begin
        assert (live[probe_r_burst_slot] && probe_done[probe_r_burst_slot]);
        assert (!probe_write[probe_r_burst_slot] && probe_zero[probe_r_burst_slot]);
        assert (probe_r_burst_left != 8'd0);
        assert ({1'b0, probe_r_burst_left} + read_beat[s_axi_rid[0]] ==
                {1'b0, slot_len[probe_r_burst_slot]});
        assert (s_axi_rid == slot_id[probe_r_burst_slot]);
        assert (probe_r_last_grant == probe_r_burst_slot);
        assert (probe_older[probe_r_burst_slot*HOST_SLOTS+:HOST_SLOTS] == 0);
        assert (probe_r_zero);
      end
      if (s_axi_rvalid && !probe_r_zero) begin
        assert (probe_rdata[0] == (w_on && w_stage == W_SENT && !w_write));
      end

      // Watched transaction
      if (w_on && !w_ready) assert (w_idle == 3'd0 && w_passed == 3'd0 && !w_waited);
      if (w_on) begin
        assert (w_stage != 2'd3);
        if (!w_good) assert (!w_sent && !w_answered);
        if (w_good) assert (w_len == 8'd0);
      end
      if (w_on && w_stage == W_QUEUED) begin
        assert (q_valid[w_write][w_qidx]);
        assert (q_mem[w_write][w_qidx][0] == w_id);
        assert (q_mem[w_write][w_qidx][AQ_W-1] == w_good);
        assert (q_mem[w_write][w_qidx][AQ_W-2-:8] == w_len);
        assert (!w_sent && !w_answered);
        assert ({1'b0, w_before} == w_queue_before);
        if (w_good) assert ({1'b0, w_ahead} == w_queue_good);
      end
      if (w_on && w_stage == W_SLOT) begin
        assert (live[w_hslot] && probe_write[w_hslot] == w_write);
        assert (slot_id[w_hslot] == w_id && probe_zero[w_hslot] == !w_good);
        assert (slot_len[w_hslot] == (w_write ? 8'd0 : w_len));
        assert ({1'b0, w_before} == rank[w_hslot]);
        if (w_good) begin
          if (!w_sent) assert (ureq_valid && ureq_slot == w_hslot && w_ahead == 3'd0);
          if (w_sent) assert (w_slot == w_hslot);
          if (w_sent && !w_answered) assert (dp_open[w_hslot]);
          assert (probe_done[w_hslot] == w_answered);
        end else begin
          assert (probe_done[w_hslot]);
        end
        if (probe_done[w_hslot])
          assert (slot_resp[w_hslot] == ((w_write || !w_good) ? AXI_SLVERR : AXI_OKAY));
        if (w_ready && w_good) begin
          if (w_write) assert (ready_b[w_hslot]);
          else assert (ready_r[w_hslot]);

          // One unheld cycle before the pick sees the slot, one for its own pick
          if (!w_vec) assert (w_idle == 3'd0 && w_passed == 3'd0 && !w_waited);
          else assert (w_idle <= 3'd1 && w_passed + w_ahead_now <= HOST_SLOTS - 1);
        end
      end
      if (w_on && w_stage == W_SENT) begin
        assert (w_before == 3'd0);
        assert (w_idle <= 3'd2 && w_passed <= HOST_SLOTS - 1);
        if (w_good) assert (w_answered);
        if (w_write) begin
          assert (s_axi_bvalid && s_axi_bid == w_id && s_axi_bresp == AXI_SLVERR);
        end else begin
          assert (s_axi_rvalid && s_axi_rlast && s_axi_rid == w_id);
          assert (s_axi_rresp == (w_good ? AXI_OKAY : AXI_SLVERR));
          assert (probe_r_zero == !w_good);
        end
      end
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (rst_n) begin
      cover (w_here && w_good && w_write && w_before == 3'd0);
      cover (w_here && w_good && !w_write && read_open[w_id] == 3'd2);
      cover (r_done && read_beat[s_axi_rid[0]] == 8'd2);
      cover (w_ready && w_good && !w_write && w_stage == W_SLOT && s_axi_rvalid &&
             s_axi_rid != w_id && read_beat[s_axi_rid[0]] == 8'd2);
      cover (w_here && w_good && w_idle == 3'd2);
    end
  end

endmodule
