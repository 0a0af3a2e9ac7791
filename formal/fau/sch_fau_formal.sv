// sch_fau proof harness
module sch_fau_formal (
    input wire clk,

    // Host AXI
    input wire       aw_go,
    input wire       aw_id,
    input wire [2:0] aw_line,
    input wire       aw_bad,
    input wire       w_go,
    input wire [1:0] w_strb_mode,
    input wire       w_bit,
    input wire       b_ready,
    input wire       ar_go,
    input wire       ar_id,
    input wire [2:0] ar_line,
    input wire       ar_bad,
    input wire       ar_long,
    input wire       r_ready,

    // Far-atomic channel
    input wire       far_go,
    input wire [2:0] far_tag,
    input wire [2:0] far_op,
    input wire [2:0] far_line0,
    input wire [2:0] far_line1,
    input wire [2:0] far_word,
    input wire       far_odd,
    input wire       far_cmp_bit,
    input wire       far_ready,

    // Engine clients ctx, bfs and mov
    input wire [2:0] eng_go,
    input wire [8:0] eng_op,
    input wire [5:0] eng_tag,
    input wire [8:0] eng_line0,
    input wire [8:0] eng_line1,
    input wire [8:0] eng_slot0,
    input wire [8:0] eng_slot1,
    input wire [2:0] eng_wide,
    input wire [2:0] eng_cmp_bit,
    input wire [3:0] eng_rsp_ready,

    // Abstract memory
    input wire       rd_ready,
    input wire       rd_show,
    input wire [1:0] rd_pick,
    input wire [1:0] rd_err,
    input wire       wr_ready,
    input wire       wr_show,
    input wire [1:0] wr_pick,
    input wire [1:0] wr_err,

    // Watched line and requests
    input wire [2:0] watch_line_in,
    input wire       watch_far_pick,
    input wire       watch_host_pick,
    input wire       watch_eng_pick,

    // Request source of a cover run
    input wire [2:0] scene_in
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  // Smallest legal size of the unit, as the proof script sets it
  localparam integer LINES = 8;
  localparam integer SET_WAYS = 4;
  localparam integer LCT_ENTRIES = 4;
  localparam integer HOST_RESERVE = 2;
  localparam integer FAR_TAGS = 8;
  localparam integer HOST_SLOTS = 4;
  localparam integer RIDS = 8;
  localparam integer ENG_RSP_BEATS = 4;
  localparam integer MOVE_SLOTS = 2;
  localparam integer FAR_TAG_W = $clog2(FAR_TAGS);
  localparam integer RQID_W = $clog2(RIDS);
  localparam integer SET_W = $clog2(LINES / SET_WAYS);

  localparam integer MEM_LATENCY = 2;
  localparam integer MEM_SLOTS = 4;
  localparam integer MEM_SLOT_W = 2;
  localparam integer CLIENTS = 3;

  // Progress bound of a request that waits for no earlier one
  localparam integer BOUND = 6 * MEM_LATENCY + 4 * LINES;

  // Eight lines, six of them in set 0, so that one set can be fully held
  function [SCH_LINE_W-1:0] line_of;
    input [2:0] sel;
    begin
      if (sel < 3'd6) line_of = {{(SCH_LINE_W - 3) {1'b0}}, sel} << SET_W;
      else line_of = ({{(SCH_LINE_W - 3) {1'b0}}, sel - 3'd6} << SET_W) | 1;
    end
  endfunction

  // Reset in the first two cycles only
  reg [1:0] start;
  wire first = !start[1];
  wire rst_n = start[1];
  initial start = 2'b00;

  always @(posedge clk) begin
    start <= {start[0], 1'b1};
  end

  // Watched line, fixed at the first edge
  reg [2:0] watch_sel;

  always @(posedge clk) begin
    if (first) watch_sel <= watch_line_in;
  end

  wire [SCH_LINE_W-1:0] watch_line = line_of(watch_sel);

  // Host request sources
  reg aw_valid;
  reg [SCH_HOST_ID_W-1:0] aw_id_q;
  reg [SCH_ADDR_W-1:0] aw_addr_q;
  reg [2:0] aw_size_q;
  reg w_valid;
  reg [SCH_STRB_W-1:0] w_strb_q;
  reg w_bit_q;
  reg ar_valid;
  reg [SCH_HOST_ID_W-1:0] ar_id_q;
  reg [SCH_ADDR_W-1:0] ar_addr_q;
  reg [2:0] ar_size_q;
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
        aw_valid  <= aw_go;
        aw_id_q   <= {{(SCH_HOST_ID_W - 1) {1'b0}}, aw_id};
        aw_addr_q <= {line_of(aw_line), 6'd0};
        aw_size_q <= aw_bad ? 3'd5 : 3'd6;
      end
      if (!w_valid || s_axi_wready) begin
        w_valid  <= w_go;
        w_strb_q <= {{32{w_strb_mode[1]}}, {32{w_strb_mode[0]}}};
        w_bit_q  <= w_bit;
      end
      if (!ar_valid || s_axi_arready) begin
        ar_valid  <= ar_go;
        ar_id_q   <= {{(SCH_HOST_ID_W - 1) {1'b0}}, ar_id};
        ar_addr_q <= {line_of(ar_line), 6'd0};
        ar_size_q <= ar_bad ? 3'd5 : 3'd6;
        ar_len_q  <= {7'd0, ar_long};
      end
    end
  end

  // Far request source
  reg far_valid;
  reg [FAR_TAG_W-1:0] far_tag_q;
  reg [SCH_FAR_OP_W-1:0] far_op_q;
  reg [SCH_ADDR_W-1:0] far_addr0_q;
  reg [SCH_ADDR_W-1:0] far_addr1_q;
  reg far_cmp_q;
  wire far_req_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      far_valid <= 1'b0;
    end else if (!far_valid || far_req_ready) begin
      far_valid   <= far_go;
      far_tag_q   <= far_tag;
      far_op_q    <= far_op;
      far_addr0_q <= {line_of(far_line0), far_word, 2'd0, far_odd};
      far_addr1_q <= {line_of(far_line1), 6'd0};
      far_cmp_q   <= far_cmp_bit;
    end
  end

  // Engine request sources, no tag reused while in flight
  reg [CLIENTS-1:0] eng_valid;
  reg [SCH_EOP_W-1:0] eng_op_q[0:CLIENTS-1];
  reg [SCH_ETAG_W-1:0] eng_tag_q[0:CLIENTS-1];
  reg [SCH_LINE_W-1:0] eng_line0_q[0:CLIENTS-1];
  reg [SCH_LINE_W-1:0] eng_line1_q[0:CLIENTS-1];
  reg [SCH_SLOT_IDX_W-1:0] eng_slot0_q[0:CLIENTS-1];
  reg [SCH_SLOT_IDX_W-1:0] eng_slot1_q[0:CLIENTS-1];
  reg [CLIENTS-1:0] eng_wide_q;
  reg [CLIENTS-1:0] eng_cmp_q;
  wire [CLIENTS-1:0] eng_ready;
  reg [3:0] eng_busy[0:CLIENTS-1];
  integer c;

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_valid <= 0;
    end else begin
      for (c = 0; c < CLIENTS; c = c + 1) begin
        if (!eng_valid[c] || eng_ready[c]) begin
          eng_valid[c]   <= eng_go[c];
          eng_op_q[c]    <= eng_op[3*c+:3];
          eng_tag_q[c]   <= {6'd0, eng_tag[2*c+:2]};
          eng_line0_q[c] <= line_of(eng_line0[3*c+:3]);
          eng_line1_q[c] <= line_of(eng_line1[3*c+:3]);
          eng_slot0_q[c] <= eng_slot0[3*c+:3];
          eng_slot1_q[c] <= eng_slot1[3*c+:3];
          eng_wide_q[c]  <= eng_wide[c];
          eng_cmp_q[c]   <= eng_cmp_bit[c];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (c = 0; c < CLIENTS; c = c + 1) begin
        if (eng_valid[c]) begin
          assume (eng_op_q[c] <= SCH_EOP_MOVE);
          assume (!eng_busy[c][eng_tag_q[c][1:0]]);
        end
      end
    end
  end

  // Abstract memory, reads
  wire sch_fau_mem_rd_valid;
  wire [SCH_LINE_W-1:0] sch_fau_mem_rd_addr;
  wire [SCH_MEM_TAG_W-1:0] sch_fau_mem_rd_tag;
  wire sch_fau_mem_rdrsp_ready;
  reg [MEM_SLOTS-1:0] rd_used;
  reg [SCH_MEM_TAG_W-1:0] rd_tag_of[0:MEM_SLOTS-1];
  reg [7:0] rd_age[0:MEM_SLOTS-1];
  reg rd_free_found;
  reg [MEM_SLOT_W-1:0] rd_free;
  reg rsp_rd_valid;
  reg [SCH_MEM_TAG_W-1:0] rsp_rd_tag;
  reg [SCH_MEM_ERR_W-1:0] rsp_rd_err;
  wire rd_take = sch_fau_mem_rd_valid && rd_ready && rd_free_found;
  wire rd_load = (!rsp_rd_valid || sch_fau_mem_rdrsp_ready) && rd_show && rd_used[rd_pick];
  integer s;

  always @(*) begin
    rd_free_found = 1'b0;
    rd_free = 0;
    for (s = MEM_SLOTS - 1; s >= 0; s = s - 1) begin
      if (!rd_used[s]) begin
        rd_free_found = 1'b1;
        rd_free = s;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_used <= 0;
      rsp_rd_valid <= 1'b0;
    end else begin
      for (s = 0; s < MEM_SLOTS; s = s + 1) begin
        if (rd_used[s]) rd_age[s] <= rd_age[s] + 8'd1;
      end
      if (sch_fau_mem_rdrsp_ready) rsp_rd_valid <= 1'b0;
      if (rd_load) begin
        rsp_rd_valid <= 1'b1;
        rsp_rd_tag <= rd_tag_of[rd_pick];
        rsp_rd_err <= rd_err;
        rd_used[rd_pick] <= 1'b0;
      end
      if (rd_take) begin
        rd_used[rd_free] <= 1'b1;
        rd_tag_of[rd_free] <= sch_fau_mem_rd_tag;
        rd_age[rd_free] <= 8'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (rd_err != 2'd3);
    end
  end

  // Abstract memory, writes
  wire sch_fau_mem_wr_valid;
  wire [SCH_LINE_W-1:0] sch_fau_mem_wr_addr;
  wire [SCH_MEM_TAG_W-1:0] sch_fau_mem_wr_tag;
  wire sch_fau_mem_wrrsp_ready;
  reg [MEM_SLOTS-1:0] wr_used;
  reg [SCH_MEM_TAG_W-1:0] wr_tag_of[0:MEM_SLOTS-1];
  reg [7:0] wr_age[0:MEM_SLOTS-1];
  reg wr_free_found;
  reg [MEM_SLOT_W-1:0] wr_free;
  reg rsp_wr_valid;
  reg [SCH_MEM_TAG_W-1:0] rsp_wr_tag;
  reg [SCH_MEM_ERR_W-1:0] rsp_wr_err;
  wire wr_take = sch_fau_mem_wr_valid && wr_ready && wr_free_found;
  wire wr_load = (!rsp_wr_valid || sch_fau_mem_wrrsp_ready) && wr_show && wr_used[wr_pick];

  always @(*) begin
    wr_free_found = 1'b0;
    wr_free = 0;
    for (s = MEM_SLOTS - 1; s >= 0; s = s - 1) begin
      if (!wr_used[s]) begin
        wr_free_found = 1'b1;
        wr_free = s;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_used <= 0;
      rsp_wr_valid <= 1'b0;
    end else begin
      for (s = 0; s < MEM_SLOTS; s = s + 1) begin
        if (wr_used[s]) wr_age[s] <= wr_age[s] + 8'd1;
      end
      if (sch_fau_mem_wrrsp_ready) rsp_wr_valid <= 1'b0;
      if (wr_load) begin
        rsp_wr_valid <= 1'b1;
        rsp_wr_tag <= wr_tag_of[wr_pick];
        rsp_wr_err <= wr_err;
        wr_used[wr_pick] <= 1'b0;
      end
      if (wr_take) begin
        wr_used[wr_free] <= 1'b1;
        wr_tag_of[wr_free] <= sch_fau_mem_wr_tag;
        wr_age[wr_free] <= 8'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (wr_err == SCH_MEM_OK || wr_err == SCH_MEM_SLVERR);
    end
  end

  // Unit under proof
  wire s_axi_bvalid;
  wire [SCH_HOST_ID_W-1:0] s_axi_bid;
  wire [1:0] s_axi_bresp;
  wire s_axi_rvalid;
  wire [SCH_HOST_ID_W-1:0] s_axi_rid;
  wire [SCH_DATA_W-1:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  wire s_axi_rlast;
  wire s_axi_ruser;
  wire far_rsp_valid;
  wire [FAR_TAG_W-1:0] far_rsp_tag;
  wire [SCH_FST_W-1:0] far_rsp_status;
  wire far_rsp_applied;
  wire far_rsp_last;
  wire [SCH_DATA_W-1:0] far_rsp_data;
  wire [3:0] rsp_valid;
  wire [SCH_ETAG_W-1:0] rsp_tag[0:3];
  wire [3:0] rsp_last;
  wire [SCH_FST_W-1:0] rsp_status[0:3];
  wire [3:0] rsp_applied;
  wire [SCH_DATA_W-1:0] rsp_data[0:3];

  // The proof script gives sch_fau the sizes above before this file is read
  sch_fau dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(aw_id_q),
      .s_axi_awaddr(aw_addr_q),
      .s_axi_awlen(8'd0),
      .s_axi_awsize(aw_size_q),
      .s_axi_awburst(2'd1),
      .s_axi_awvalid(aw_valid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata({{(SCH_DATA_W - 1) {1'b0}}, w_bit_q}),
      .s_axi_wstrb(w_strb_q),
      .s_axi_wlast(1'b1),
      .s_axi_wvalid(w_valid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(b_ready),
      .s_axi_arid(ar_id_q),
      .s_axi_araddr(ar_addr_q),
      .s_axi_arlen(ar_len_q),
      .s_axi_arsize(ar_size_q),
      .s_axi_arburst(2'd1),
      .s_axi_arvalid(ar_valid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_ruser(s_axi_ruser),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(r_ready),
      .far_req_valid(far_valid),
      .far_req_ready(far_req_ready),
      .far_req_tag(far_tag_q),
      .far_req_op(far_op_q),
      .far_req_addr0(far_addr0_q),
      .far_req_addr1(far_addr1_q),
      .far_req_cmp({{(SCH_SLOTDATA_W - 1) {1'b0}}, far_cmp_q}),
      .far_req_swp({SCH_SLOTDATA_W{1'b0}}),
      .far_rsp_valid(far_rsp_valid),
      .far_rsp_ready(far_ready),
      .far_rsp_tag(far_rsp_tag),
      .far_rsp_status(far_rsp_status),
      .far_rsp_applied(far_rsp_applied),
      .far_rsp_last(far_rsp_last),
      .far_rsp_data(far_rsp_data),
      .sch_fau_mem_rd_valid(sch_fau_mem_rd_valid),
      .sch_mem_fau_rd_ready(rd_ready && rd_free_found),
      .sch_fau_mem_rd_addr(sch_fau_mem_rd_addr),
      .sch_fau_mem_rd_tag(sch_fau_mem_rd_tag),
      .sch_mem_fau_rdrsp_valid(rsp_rd_valid),
      .sch_fau_mem_rdrsp_ready(sch_fau_mem_rdrsp_ready),
      .sch_mem_fau_rdrsp_tag(rsp_rd_tag),
      .sch_mem_fau_rdrsp_data({SCH_DATA_W{1'b0}}),
      .sch_mem_fau_rdrsp_err(rsp_rd_err),
      .sch_fau_mem_wr_valid(sch_fau_mem_wr_valid),
      .sch_mem_fau_wr_ready(wr_ready && wr_free_found),
      .sch_fau_mem_wr_addr(sch_fau_mem_wr_addr),
      .sch_fau_mem_wr_data(),
      .sch_fau_mem_wr_strb(),
      .sch_fau_mem_wr_tag(sch_fau_mem_wr_tag),
      .sch_mem_fau_wrrsp_valid(rsp_wr_valid),
      .sch_fau_mem_wrrsp_ready(sch_fau_mem_wrrsp_ready),
      .sch_mem_fau_wrrsp_tag(rsp_wr_tag),
      .sch_mem_fau_wrrsp_err(rsp_wr_err),
      .sch_reg_fau_ecc_inject(2'd0),
      .sch_reg_fau_queue_busy({SCH_QUEUES{1'b0}}),
      .sch_reg_q_sqbase({(SCH_QUEUES * SCH_LINE_W) {1'b0}}),
      .sch_reg_q_cqbase({(SCH_QUEUES * SCH_LINE_W) {1'b0}}),
      .sch_reg_q_sqlog2({(SCH_QUEUES * SCH_QLOG2_W) {1'b0}}),
      .sch_reg_q_cqlog2({(SCH_QUEUES * SCH_QLOG2_W) {1'b0}}),
      .sch_reg_fau_table_busy({SCH_TABLES{1'b0}}),
      .sch_reg_fau_stash_base({(SCH_TABLES * SCH_STASH_BASE_W) {1'b0}}),
      .sch_reg_mov_logbase({SCH_LINE_W{1'b0}}),
      .sch_fau_reg_ecc_corr(),
      .sch_fau_reg_ecc_uncorr(),
      .sch_ctx_fau_req_valid(eng_valid[0]),
      .sch_fau_ctx_req_ready(eng_ready[0]),
      .sch_ctx_fau_req_op(eng_op_q[0]),
      .sch_ctx_fau_req_tag(eng_tag_q[0]),
      .sch_ctx_fau_req_table({SCH_TABLE_W{1'b0}}),
      .sch_ctx_fau_req_line0(eng_line0_q[0]),
      .sch_ctx_fau_req_line1(eng_line1_q[0]),
      .sch_ctx_fau_req_slot0(eng_slot0_q[0]),
      .sch_ctx_fau_req_slot1(eng_slot1_q[0]),
      .sch_ctx_fau_req_wide(eng_wide_q[0]),
      .sch_ctx_fau_req_cmp({{(SCH_SLOTDATA_W - 1) {1'b0}}, eng_cmp_q[0]}),
      .sch_ctx_fau_req_new({SCH_SLOTDATA_W{1'b0}}),
      .sch_bfs_fau_req_valid(eng_valid[1]),
      .sch_fau_bfs_req_ready(eng_ready[1]),
      .sch_bfs_fau_req_op(eng_op_q[1]),
      .sch_bfs_fau_req_tag(eng_tag_q[1]),
      .sch_bfs_fau_req_table({SCH_TABLE_W{1'b0}}),
      .sch_bfs_fau_req_line0(eng_line0_q[1]),
      .sch_bfs_fau_req_line1(eng_line1_q[1]),
      .sch_bfs_fau_req_slot0(eng_slot0_q[1]),
      .sch_bfs_fau_req_slot1(eng_slot1_q[1]),
      .sch_bfs_fau_req_wide(eng_wide_q[1]),
      .sch_bfs_fau_req_cmp({{(SCH_SLOTDATA_W - 1) {1'b0}}, eng_cmp_q[1]}),
      .sch_bfs_fau_req_new({SCH_SLOTDATA_W{1'b0}}),
      .sch_mov_fau_req_valid(eng_valid[2]),
      .sch_fau_mov_req_ready(eng_ready[2]),
      .sch_mov_fau_req_op(eng_op_q[2]),
      .sch_mov_fau_req_tag(eng_tag_q[2]),
      .sch_mov_fau_req_table({SCH_TABLE_W{1'b0}}),
      .sch_mov_fau_req_line0(eng_line0_q[2]),
      .sch_mov_fau_req_line1(eng_line1_q[2]),
      .sch_mov_fau_req_slot0(eng_slot0_q[2]),
      .sch_mov_fau_req_slot1(eng_slot1_q[2]),
      .sch_mov_fau_req_wide(eng_wide_q[2]),
      .sch_mov_fau_req_cmp({{(SCH_SLOTDATA_W - 1) {1'b0}}, eng_cmp_q[2]}),
      .sch_mov_fau_req_new({SCH_SLOTDATA_W{1'b0}}),
      .sch_fau_ctx_rsp_valid(rsp_valid[0]),
      .sch_ctx_fau_rsp_ready(eng_rsp_ready[0]),
      .sch_fau_ctx_rsp_tag(rsp_tag[0]),
      .sch_fau_ctx_rsp_status(rsp_status[0]),
      .sch_fau_ctx_rsp_applied(rsp_applied[0]),
      .sch_fau_ctx_rsp_last(rsp_last[0]),
      .sch_fau_ctx_rsp_data(rsp_data[0]),
      .sch_fau_cmp_rsp_valid(rsp_valid[1]),
      .sch_cmp_fau_rsp_ready(eng_rsp_ready[1]),
      .sch_fau_cmp_rsp_tag(rsp_tag[1]),
      .sch_fau_cmp_rsp_status(rsp_status[1]),
      .sch_fau_cmp_rsp_applied(rsp_applied[1]),
      .sch_fau_cmp_rsp_last(rsp_last[1]),
      .sch_fau_cmp_rsp_data(rsp_data[1]),
      .sch_fau_bfs_rsp_valid(rsp_valid[2]),
      .sch_bfs_fau_rsp_ready(eng_rsp_ready[2]),
      .sch_fau_bfs_rsp_tag(rsp_tag[2]),
      .sch_fau_bfs_rsp_status(rsp_status[2]),
      .sch_fau_bfs_rsp_applied(rsp_applied[2]),
      .sch_fau_bfs_rsp_last(rsp_last[2]),
      .sch_fau_bfs_rsp_data(rsp_data[2]),
      .sch_fau_mov_rsp_valid(rsp_valid[3]),
      .sch_mov_fau_rsp_ready(eng_rsp_ready[3]),
      .sch_fau_mov_rsp_tag(rsp_tag[3]),
      .sch_fau_mov_rsp_status(rsp_status[3]),
      .sch_fau_mov_rsp_applied(rsp_applied[3]),
      .sch_fau_mov_rsp_last(rsp_last[3]),
      .sch_fau_mov_rsp_data(rsp_data[3]),
      .sch_reg_fau_mnt_valid(1'b0),
      .sch_fau_reg_mnt_ready(),
      .sch_reg_fau_mnt_op(2'd0),
      .sch_reg_fau_mnt_base({SCH_LINE_W{1'b0}}),
      .sch_reg_fau_mnt_mask({SCH_LINE_W{1'b0}}),
      .sch_reg_fau_mnt_base1({SCH_LINE_W{1'b0}}),
      .sch_reg_fau_mnt_mask1({SCH_LINE_W{1'b0}}),
      .sch_fau_reg_mnt_done(),
      .sch_fau_reg_mnt_lost(),
      .sch_fau_reg_err_valid(),
      .sch_fau_reg_err_code(),
      .sch_fau_reg_err_info()
  );

  // Handshakes at the ports
  wire ar_fire = ar_valid && s_axi_arready;
  wire r_fire = s_axi_rvalid && r_ready;
  wire aw_fire = aw_valid && s_axi_awready;
  wire b_fire = s_axi_bvalid && b_ready;
  wire far_fire = far_valid && far_req_ready;
  wire far_rsp_fire = far_rsp_valid && far_ready;
  wire [CLIENTS-1:0] eng_fire = eng_valid & eng_ready;
  wire [3:0] rsp_fire = rsp_valid & eng_rsp_ready;

  // ECC results of the abstract datapath, tied to the unit by the proof
  // script. Without injection the buffer reads back what it wrote.
  wire [SCH_DATA_W/64-1:0] probe_word_corrected;
  wire [SCH_DATA_W/64-1:0] probe_word_uncorrectable;

  always @(*) begin
    assume (probe_word_corrected == 0 && probe_word_uncorrectable == 0);
  end

  // Conditions of the progress bounds
  reg regular;

  always @(posedge clk) begin
    if (!rst_n) begin
      regular <= 1'b1;
    end else begin
      if (s_axi_rvalid && !r_ready) regular <= 1'b0;
      if (s_axi_bvalid && !b_ready) regular <= 1'b0;
      if (far_rsp_valid && !far_ready) regular <= 1'b0;
      if (|(rsp_valid & ~eng_rsp_ready)) regular <= 1'b0;
      if (sch_fau_mem_rd_valid && !rd_ready) regular <= 1'b0;
      if (sch_fau_mem_wr_valid && !wr_ready) regular <= 1'b0;
      if (rd_load && rd_err != SCH_MEM_OK) regular <= 1'b0;
      if (wr_load && wr_err != SCH_MEM_OK) regular <= 1'b0;
      for (s = 0; s < MEM_SLOTS; s = s + 1) begin
        if (rd_used[s] && rd_age[s] >= MEM_LATENCY - 1) regular <= 1'b0;
        if (wr_used[s] && wr_age[s] >= MEM_LATENCY - 1) regular <= 1'b0;
      end
    end
  end

  // Open requests per far tag, host ID and engine tag
  reg [2:0] far_open[0:FAR_TAGS-1];
  reg [2:0] read_open[0:1];
  reg [2:0] write_open[0:1];
  integer t;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (t = 0; t < FAR_TAGS; t = t + 1) far_open[t] <= 3'd0;
      for (t = 0; t < 2; t = t + 1) begin
        read_open[t]  <= 3'd0;
        write_open[t] <= 3'd0;
      end
      for (c = 0; c < CLIENTS; c = c + 1) eng_busy[c] <= 4'd0;
    end else begin
      for (t = 0; t < FAR_TAGS; t = t + 1) begin
        far_open[t] <= far_open[t] + ((far_fire && far_tag_q == t) ? 3'd1 : 3'd0)
            - ((far_rsp_fire && far_rsp_last && far_rsp_tag == t) ? 3'd1 : 3'd0);
      end
      for (t = 0; t < 2; t = t + 1) begin
        read_open[t] <= read_open[t] + ((ar_fire && ar_id_q[0] == t) ? 3'd1 : 3'd0)
            - ((r_fire && s_axi_rlast && s_axi_rid[0] == t) ? 3'd1 : 3'd0);
        write_open[t] <= write_open[t] + ((aw_fire && aw_id_q[0] == t) ? 3'd1 : 3'd0)
            - ((b_fire && s_axi_bid[0] == t) ? 3'd1 : 3'd0);
      end
      for (c = 0; c < CLIENTS; c = c + 1) begin
        for (t = 0; t < 4; t = t + 1) begin
          if (eng_fire[c] && eng_tag_q[c][1:0] == t) begin
            eng_busy[c][t] <= 1'b1;
          end else if (rsp_fire[(c == 0) ? 0 : c + 1] && rsp_last[(c == 0) ? 0 : c + 1]
                       && rsp_tag[(c == 0) ? 0 : c + 1][1:0] == t) begin
            eng_busy[c][t] <= 1'b0;
          end else if (c == 0 && rsp_fire[1] && rsp_last[1] && rsp_tag[1][1:0] == t) begin
            eng_busy[c][t] <= 1'b0;
          end
        end
      end
    end
  end

  // Answered exactly once
  always @(posedge clk) begin
    if (rst_n) begin
      if (far_rsp_valid) begin
        assert (far_open[far_rsp_tag] != 3'd0);
      end
      if (s_axi_rvalid) begin
        assert (s_axi_rid < 2 && read_open[s_axi_rid[0]] != 3'd0);
      end
      if (s_axi_bvalid) begin
        assert (s_axi_bid < 2 && write_open[s_axi_bid[0]] != 3'd0);
      end
      if (rsp_valid[0]) assert (rsp_tag[0] < 4 && eng_busy[0][rsp_tag[0][1:0]]);
      if (rsp_valid[1]) assert (rsp_tag[1] < 4 && eng_busy[0][rsp_tag[1][1:0]]);
      if (rsp_valid[2]) assert (rsp_tag[2] < 4 && eng_busy[1][rsp_tag[2][1:0]]);
      if (rsp_valid[3]) assert (rsp_tag[3] < 4 && eng_busy[2][rsp_tag[3][1:0]]);
      assert (!(rsp_valid[0] && rsp_valid[1] && rsp_tag[0] == rsp_tag[1]));
    end
  end

  // Allocation, issue and release inside the unit, tied to the unit's nets
  // by the proof script, because the RTL is read by the Verilog frontend
  wire probe_alloc_valid;
  wire [RQID_W-1:0] probe_alloc_rqid;
  wire probe_alloc_pair;
  wire probe_alloc_move;
  wire [SCH_LINE_W-1:0] probe_alloc_line0;
  wire [SCH_LINE_W-1:0] probe_alloc_line1;
  wire probe_exec_valid;
  wire probe_dp_exec_ready;
  wire [SCH_UOP_W-1:0] probe_exec_op;
  wire [RQID_W-1:0] probe_exec_rqid;
  wire probe_exec_pair;
  wire [SCH_LINE_W-1:0] probe_exec_line0;
  wire [SCH_LINE_W-1:0] probe_exec_line1;
  wire probe_release_valid;
  wire [RQID_W-1:0] probe_release_rqid;

  // A reused tag holds the channel until the earlier request is answered
  reg reuse_wait;
  reg [FAR_TAG_W-1:0] reuse_tag;
  wire earlier_answered = far_rsp_fire && far_rsp_last && far_rsp_tag == reuse_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      reuse_wait <= 1'b0;
    end else begin
      if (reuse_wait && earlier_answered) reuse_wait <= 1'b0;
      if (far_fire && far_open[far_tag_q] != 3'd0
          && !(far_rsp_fire && far_rsp_last && far_rsp_tag == far_tag_q)) begin
        reuse_wait <= 1'b1;
        reuse_tag  <= far_tag_q;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (reuse_wait && far_fire) assert (earlier_answered);
    end
  end

  // Arrival order and ownership of the watched line
  wire alloc_fire = probe_alloc_valid;
  wire [RQID_W-1:0] alloc_rqid = probe_alloc_rqid;
  wire alloc_move = probe_alloc_move;
  wire alloc_on_line = (probe_alloc_line0 == watch_line)
      || (probe_alloc_pair && probe_alloc_line1 == watch_line);
  wire exec_fire = probe_exec_valid && probe_dp_exec_ready && probe_exec_op != SCH_UOP_WRBACK;
  wire [RQID_W-1:0] exec_rqid = probe_exec_rqid;
  wire exec_on_line = (probe_exec_line0 == watch_line)
      || (probe_exec_pair && probe_exec_line1 == watch_line);
  wire release_fire = probe_release_valid;
  wire [RQID_W-1:0] release_rqid = probe_release_rqid;

  reg [RQID_W-1:0] line_rqid[0:RIDS-1];
  reg [RIDS-1:0] line_move;
  reg [RQID_W:0] line_count;
  reg head_issued;
  wire [RQID_W-1:0] head_rqid = line_rqid[0];
  wire exec_head = exec_fire && exec_on_line;
  wire retire = (exec_head && !line_move[0]) || (release_fire && head_issued && release_rqid == head_rqid);
  wire push = alloc_fire && alloc_on_line;
  integer e;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_count  <= 0;
      line_move   <= 0;
      head_issued <= 1'b0;
    end else begin
      if (retire) begin
        for (e = 0; e < RIDS - 1; e = e + 1) begin
          line_rqid[e] <= line_rqid[e+1];
          line_move[e] <= line_move[e+1];
        end
        line_move[RIDS-1] <= 1'b0;
        head_issued <= 1'b0;
      end else if (exec_head) begin
        head_issued <= 1'b1;
      end
      if (push) begin
        line_rqid[line_count-(retire?1:0)] <= alloc_rqid;
        line_move[line_count-(retire?1:0)] <= alloc_move;
      end
      line_count <= line_count + (push ? 1 : 0) - (retire ? 1 : 0);
    end
  end

  // A request runs only at the head of every line it waits on, and a move
  // step keeps its lines until its release
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!(push && !retire && line_count == RIDS));
      if (exec_head) begin
        assert (line_count != 0 && head_rqid == exec_rqid && !head_issued);
      end
      for (e = 0; e < RIDS; e = e + 1) begin
        if (release_fire && e < line_count && line_rqid[e] == release_rqid) begin
          assert (e == 0 && head_issued);
        end
      end
    end
  end

  // Open requests per channel, and the bound of a request that joins them
  reg [5:0] far_total;
  reg [5:0] host_total;
  reg [5:0] eng_total;

  always @(*) begin
    far_total = 0;
    for (t = 0; t < FAR_TAGS; t = t + 1) far_total = far_total + far_open[t];
    host_total = read_open[0] + read_open[1] + write_open[0] + write_open[1];
    eng_total = 0;
    for (c = 0; c < CLIENTS; c = c + 1) begin
      for (t = 0; t < 4; t = t + 1) eng_total = eng_total + eng_busy[c][t];
    end
  end

  function [11:0] limit_of;
    input [5:0] ahead;
    begin
      limit_of = BOUND * ({6'd0, ahead} + 12'd1);
    end
  endfunction

  // Watched far request and its age
  reg far_watch;
  reg [FAR_TAG_W-1:0] far_watch_tag;
  reg far_watch_behind;
  reg [11:0] far_age;
  reg [11:0] far_limit;

  always @(posedge clk) begin
    if (!rst_n) begin
      far_watch <= 1'b0;
    end else begin
      if (far_watch) far_age <= far_age + 12'd1;
      if (far_watch && far_rsp_fire && far_rsp_last && far_rsp_tag == far_watch_tag) begin
        if (far_watch_behind) far_watch_behind <= 1'b0;
        else far_watch <= 1'b0;
      end
      if (!far_watch && far_fire && watch_far_pick) begin
        far_watch <= 1'b1;
        far_watch_tag <= far_tag_q;
        far_watch_behind <= far_open[far_tag_q] != 3'd0
            && !(far_rsp_fire && far_rsp_last && far_rsp_tag == far_tag_q);
        far_age <= 12'd0;
        far_limit <= limit_of(far_total);
      end
    end
  end

  // Watched host read and its age
  reg host_watch;
  reg host_watch_id;
  reg [2:0] host_ahead;
  reg [11:0] host_age;
  reg [11:0] host_limit;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_watch <= 1'b0;
    end else begin
      if (host_watch) host_age <= host_age + 12'd1;
      if (host_watch && r_fire && s_axi_rlast && s_axi_rid[0] == host_watch_id) begin
        if (host_ahead != 3'd0) host_ahead <= host_ahead - 3'd1;
        else host_watch <= 1'b0;
      end
      if (!host_watch && ar_fire && watch_host_pick) begin
        host_watch <= 1'b1;
        host_watch_id <= ar_id_q[0];
        host_ahead <= read_open[ar_id_q[0]]
            - ((r_fire && s_axi_rlast && s_axi_rid[0] == ar_id_q[0]) ? 3'd1 : 3'd0);
        host_age <= 12'd0;
        host_limit <= limit_of(host_total);
      end
    end
  end

  // Watched engine request and its age
  reg eng_watch;
  reg [1:0] eng_watch_client;
  reg [1:0] eng_watch_tag;
  reg [11:0] eng_age;
  reg [11:0] eng_limit;
  wire [1:0] eng_pick_client = eng_fire[0] ? 2'd0 : eng_fire[1] ? 2'd1 : 2'd2;
  reg eng_watch_done;

  always @(*) begin
    eng_watch_done = 1'b0;
    case (eng_watch_client)
      2'd0: eng_watch_done = (rsp_fire[0] && rsp_last[0] && rsp_tag[0][1:0] == eng_watch_tag)
          || (rsp_fire[1] && rsp_last[1] && rsp_tag[1][1:0] == eng_watch_tag);
      2'd1: eng_watch_done = rsp_fire[2] && rsp_last[2] && rsp_tag[2][1:0] == eng_watch_tag;
      default: eng_watch_done = rsp_fire[3] && rsp_last[3] && rsp_tag[3][1:0] == eng_watch_tag;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_watch <= 1'b0;
    end else begin
      if (eng_watch) eng_age <= eng_age + 12'd1;
      if (eng_watch && eng_watch_done) eng_watch <= 1'b0;
      if (!eng_watch && |eng_fire && watch_eng_pick) begin
        eng_watch <= 1'b1;
        eng_watch_client <= eng_pick_client;
        eng_watch_tag <= eng_tag_q[eng_pick_client][1:0];
        eng_age <= 12'd0;
        eng_limit <= limit_of(eng_total);
      end
    end
  end

`ifndef NO_PROGRESS
  // Every watched request is answered within its bound, its own plus one
  // for each request open in its channel when it was accepted
  always @(posedge clk) begin
    if (rst_n && regular) begin
      if (far_watch) assert (far_age <= far_limit);
      if (host_watch) assert (host_age <= host_limit);
      if (eng_watch) assert (eng_age <= eng_limit);
    end
  end
`endif

`ifdef QUICK_COVER
  // Answer and take everything at once, to reach the covers in fewer cycles
  always @(*) begin
    assume (b_ready && r_ready && far_ready && eng_rsp_ready == 4'hf);
    assume (rd_ready && wr_ready && rd_show && wr_show);
    assume (rd_err == SCH_MEM_OK && wr_err == SCH_MEM_OK);
  end

  // Pick one request source at reset
  reg [2:0] scene;

  always @(posedge clk) begin
    if (first) scene <= scene_in;
  end

  // Start requests of that source only, one at a time and none while two
  // are open
  always @(posedge clk) begin
    if (rst_n) begin
      assume ({2'd0, aw_go} + ar_go + far_go + eng_go[0] + eng_go[1] + eng_go[2] <= 3'd1);
      if (scene != 3'd0) assume (!aw_go && !ar_go && !w_go);
      if (scene != 3'd1) assume (!far_go);
      if (scene != 3'd2) assume (!eng_go[0]);
      if (scene != 3'd3) assume (!eng_go[1]);
      if (scene != 3'd4) assume (!eng_go[2]);
      if (far_total + host_total + eng_total >= 6'd2) begin
        assume (!aw_go && !ar_go && !far_go && eng_go == 3'd0);
      end
    end
  end
`endif

  // Reachability
  always @(posedge clk) begin
    if (rst_n) begin
      cover (far_rsp_fire && far_rsp_last && far_rsp_status == SCH_FST_OK);
      cover (r_fire && s_axi_rlast && s_axi_rresp == SCH_AXI_OKAY);
      cover (b_fire && s_axi_bresp == SCH_AXI_OKAY);
      cover (rsp_fire[0]);
      cover (rsp_fire[1]);
      cover (rsp_fire[2]);
      cover (rsp_fire[3]);
      cover (exec_head && line_count > 1);
    end
  end

endmodule
