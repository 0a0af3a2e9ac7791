// Far-atomic unit testbench
module tb_fau #(
    parameter int LINES = 256,
    parameter int SET_WAYS = 8,
    parameter int LCT_ENTRIES = 128,
    parameter int HOST_RESERVE = 16,
    parameter int FAR_TAGS = 64,
    parameter int HOST_SLOTS = 32,
    parameter int RIDS = 160,
    parameter int ENG_RSP_BEATS = 128,
    parameter int MOVE_SLOTS = 8
);
  import sch_fau_dv_pkg::*;

  localparam int TICKETS = 4096;
  localparam int IL_BIT = 0;

  logic clk;
  logic rst_n;

  // Host AXI4 slave
  logic [7:0] s_axi_awid;
  logic [47:0] s_axi_awaddr;
  logic [7:0] s_axi_awlen;
  logic [2:0] s_axi_awsize;
  logic [1:0] s_axi_awburst;
  logic s_axi_awvalid;
  logic s_axi_awready;
  logic [511:0] s_axi_wdata;
  logic [63:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_wvalid;
  logic s_axi_wready;
  logic [7:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_bready;
  logic [7:0] s_axi_arid;
  logic [47:0] s_axi_araddr;
  logic [7:0] s_axi_arlen;
  logic [2:0] s_axi_arsize;
  logic [1:0] s_axi_arburst;
  logic s_axi_arvalid;
  logic s_axi_arready;
  logic [7:0] s_axi_rid;
  logic [511:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_ruser;
  logic s_axi_rvalid;
  logic s_axi_rready;

  // Far-atomic channel
  logic far_req_valid;
  logic far_req_ready;
  logic [$clog2(FAR_TAGS)-1:0] far_req_tag;
  logic [2:0] far_req_op;
  logic [47:0] far_req_addr0;
  logic [47:0] far_req_addr1;
  logic [127:0] far_req_cmp;
  logic [127:0] far_req_swp;
  logic far_rsp_valid;
  logic far_rsp_ready;
  logic [$clog2(FAR_TAGS)-1:0] far_rsp_tag;
  logic [2:0] far_rsp_status;
  logic far_rsp_applied;
  logic far_rsp_last;
  logic [511:0] far_rsp_data;

  // Engine requests
  logic sch_ctx_fau_req_valid;
  logic sch_fau_ctx_req_ready;
  logic [2:0] sch_ctx_fau_req_op;
  logic [7:0] sch_ctx_fau_req_tag;
  logic [5:0] sch_ctx_fau_req_table;
  logic [41:0] sch_ctx_fau_req_line0;
  logic [41:0] sch_ctx_fau_req_line1;
  logic [2:0] sch_ctx_fau_req_slot0;
  logic [2:0] sch_ctx_fau_req_slot1;
  logic sch_ctx_fau_req_wide;
  logic [127:0] sch_ctx_fau_req_cmp;
  logic [127:0] sch_ctx_fau_req_new;
  logic sch_bfs_fau_req_valid;
  logic sch_fau_bfs_req_ready;
  logic [2:0] sch_bfs_fau_req_op;
  logic [7:0] sch_bfs_fau_req_tag;
  logic [5:0] sch_bfs_fau_req_table;
  logic [41:0] sch_bfs_fau_req_line0;
  logic [41:0] sch_bfs_fau_req_line1;
  logic [2:0] sch_bfs_fau_req_slot0;
  logic [2:0] sch_bfs_fau_req_slot1;
  logic sch_bfs_fau_req_wide;
  logic [127:0] sch_bfs_fau_req_cmp;
  logic [127:0] sch_bfs_fau_req_new;
  logic sch_mov_fau_req_valid;
  logic sch_fau_mov_req_ready;
  logic [2:0] sch_mov_fau_req_op;
  logic [7:0] sch_mov_fau_req_tag;
  logic [5:0] sch_mov_fau_req_table;
  logic [41:0] sch_mov_fau_req_line0;
  logic [41:0] sch_mov_fau_req_line1;
  logic [2:0] sch_mov_fau_req_slot0;
  logic [2:0] sch_mov_fau_req_slot1;
  logic sch_mov_fau_req_wide;
  logic [127:0] sch_mov_fau_req_cmp;
  logic [127:0] sch_mov_fau_req_new;

  // Engine responses
  logic sch_fau_cmp_rsp_valid;
  logic sch_cmp_fau_rsp_ready;
  logic [7:0] sch_fau_cmp_rsp_tag;
  logic [2:0] sch_fau_cmp_rsp_status;
  logic sch_fau_cmp_rsp_applied;
  logic sch_fau_cmp_rsp_last;
  logic [511:0] sch_fau_cmp_rsp_data;
  logic sch_fau_ctx_rsp_valid;
  logic sch_ctx_fau_rsp_ready;
  logic [7:0] sch_fau_ctx_rsp_tag;
  logic [2:0] sch_fau_ctx_rsp_status;
  logic sch_fau_ctx_rsp_applied;
  logic sch_fau_ctx_rsp_last;
  logic [511:0] sch_fau_ctx_rsp_data;
  logic sch_fau_bfs_rsp_valid;
  logic sch_bfs_fau_rsp_ready;
  logic [7:0] sch_fau_bfs_rsp_tag;
  logic [2:0] sch_fau_bfs_rsp_status;
  logic sch_fau_bfs_rsp_applied;
  logic sch_fau_bfs_rsp_last;
  logic [511:0] sch_fau_bfs_rsp_data;
  logic sch_fau_mov_rsp_valid;
  logic sch_mov_fau_rsp_ready;
  logic [7:0] sch_fau_mov_rsp_tag;
  logic [2:0] sch_fau_mov_rsp_status;
  logic sch_fau_mov_rsp_applied;
  logic sch_fau_mov_rsp_last;
  logic [511:0] sch_fau_mov_rsp_data;

  // Maintenance, ECC and error log
  logic sch_reg_fau_mnt_valid;
  logic sch_fau_reg_mnt_ready;
  logic [1:0] sch_reg_fau_mnt_op;
  logic [41:0] sch_reg_fau_mnt_base;
  logic [41:0] sch_reg_fau_mnt_mask;
  logic [41:0] sch_reg_fau_mnt_base1;
  logic [41:0] sch_reg_fau_mnt_mask1;
  logic sch_fau_reg_mnt_done;
  logic sch_fau_reg_mnt_lost;
  logic [1:0] sch_reg_fau_ecc_inject;
  logic sch_fau_reg_ecc_corr;
  logic sch_fau_reg_ecc_uncorr;
  logic sch_fau_reg_err_valid;
  logic [7:0] sch_fau_reg_err_code;
  logic [47:0] sch_fau_reg_err_info;

  // Memory clients: sch_fau
  logic sch_fau_mem_rd_valid;
  logic sch_mem_fau_rd_ready;
  logic [41:0] sch_fau_mem_rd_addr;
  logic [7:0] sch_fau_mem_rd_tag;
  logic sch_mem_fau_rdrsp_valid;
  logic sch_fau_mem_rdrsp_ready;
  logic [7:0] sch_mem_fau_rdrsp_tag;
  logic [511:0] sch_mem_fau_rdrsp_data;
  logic [1:0] sch_mem_fau_rdrsp_err;
  logic sch_fau_mem_wr_valid;
  logic sch_mem_fau_wr_ready;
  logic [41:0] sch_fau_mem_wr_addr;
  logic [511:0] sch_fau_mem_wr_data;
  logic [63:0] sch_fau_mem_wr_strb;
  logic [7:0] sch_fau_mem_wr_tag;
  logic sch_mem_fau_wrrsp_valid;
  logic sch_fau_mem_wrrsp_ready;
  logic [7:0] sch_mem_fau_wrrsp_tag;
  logic [1:0] sch_mem_fau_wrrsp_err;

  // Memory clients with no traffic in this bench
  logic sch_qm_mem_rd_valid;
  logic sch_mem_qm_rd_ready;
  logic [41:0] sch_qm_mem_rd_addr;
  logic [7:0] sch_qm_mem_rd_tag;
  logic sch_mem_qm_rdrsp_valid;
  logic sch_qm_mem_rdrsp_ready;
  logic [7:0] sch_mem_qm_rdrsp_tag;
  logic [511:0] sch_mem_qm_rdrsp_data;
  logic [1:0] sch_mem_qm_rdrsp_err;
  logic sch_cmp_mem_rd_valid;
  logic sch_mem_cmp_rd_ready;
  logic [41:0] sch_cmp_mem_rd_addr;
  logic [7:0] sch_cmp_mem_rd_tag;
  logic sch_mem_cmp_rdrsp_valid;
  logic sch_cmp_mem_rdrsp_ready;
  logic [7:0] sch_mem_cmp_rdrsp_tag;
  logic [511:0] sch_mem_cmp_rdrsp_data;
  logic [1:0] sch_mem_cmp_rdrsp_err;
  logic sch_cpl_mem_wr_valid;
  logic sch_mem_cpl_wr_ready;
  logic [41:0] sch_cpl_mem_wr_addr;
  logic [511:0] sch_cpl_mem_wr_data;
  logic [63:0] sch_cpl_mem_wr_strb;
  logic [7:0] sch_cpl_mem_wr_tag;
  logic sch_mem_cpl_wrrsp_valid;
  logic sch_cpl_mem_wrrsp_ready;
  logic [7:0] sch_mem_cpl_wrrsp_tag;
  logic [1:0] sch_mem_cpl_wrrsp_err;
  logic sch_mov_mem_rd_valid;
  logic sch_mem_mov_rd_ready;
  logic [41:0] sch_mov_mem_rd_addr;
  logic [7:0] sch_mov_mem_rd_tag;
  logic sch_mem_mov_rdrsp_valid;
  logic sch_mov_mem_rdrsp_ready;
  logic [7:0] sch_mem_mov_rdrsp_tag;
  logic [511:0] sch_mem_mov_rdrsp_data;
  logic [1:0] sch_mem_mov_rdrsp_err;
  logic sch_mov_mem_wr_valid;
  logic sch_mem_mov_wr_ready;
  logic [41:0] sch_mov_mem_wr_addr;
  logic [511:0] sch_mov_mem_wr_data;
  logic [63:0] sch_mov_mem_wr_strb;
  logic [7:0] sch_mov_mem_wr_tag;
  logic sch_mem_mov_wrrsp_valid;
  logic sch_mov_mem_wrrsp_ready;
  logic [7:0] sch_mem_mov_wrrsp_tag;
  logic [1:0] sch_mem_mov_wrrsp_err;
  logic sch_mem_reg_err_valid;
  logic [7:0] sch_mem_reg_err_code;
  logic [47:0] sch_mem_reg_err_info;

  // Memory AXI4 masters
  logic [7:0] m0_axi_awid;
  logic [47:0] m0_axi_awaddr;
  logic [7:0] m0_axi_awlen;
  logic [2:0] m0_axi_awsize;
  logic [1:0] m0_axi_awburst;
  logic m0_axi_awvalid;
  logic m0_axi_awready;
  logic [511:0] m0_axi_wdata;
  logic [63:0] m0_axi_wstrb;
  logic m0_axi_wlast;
  logic m0_axi_wvalid;
  logic m0_axi_wready;
  logic [7:0] m0_axi_bid;
  logic [1:0] m0_axi_bresp;
  logic m0_axi_bvalid;
  logic m0_axi_bready;
  logic [7:0] m0_axi_arid;
  logic [47:0] m0_axi_araddr;
  logic [7:0] m0_axi_arlen;
  logic [2:0] m0_axi_arsize;
  logic [1:0] m0_axi_arburst;
  logic m0_axi_arvalid;
  logic m0_axi_arready;
  logic [7:0] m0_axi_rid;
  logic [511:0] m0_axi_rdata;
  logic [1:0] m0_axi_rresp;
  logic m0_axi_rlast;
  logic m0_axi_ruser;
  logic m0_axi_rvalid;
  logic m0_axi_rready;
  logic [7:0] m1_axi_awid;
  logic [47:0] m1_axi_awaddr;
  logic [7:0] m1_axi_awlen;
  logic [2:0] m1_axi_awsize;
  logic [1:0] m1_axi_awburst;
  logic m1_axi_awvalid;
  logic m1_axi_awready;
  logic [511:0] m1_axi_wdata;
  logic [63:0] m1_axi_wstrb;
  logic m1_axi_wlast;
  logic m1_axi_wvalid;
  logic m1_axi_wready;
  logic [7:0] m1_axi_bid;
  logic [1:0] m1_axi_bresp;
  logic m1_axi_bvalid;
  logic m1_axi_bready;
  logic [7:0] m1_axi_arid;
  logic [47:0] m1_axi_araddr;
  logic [7:0] m1_axi_arlen;
  logic [2:0] m1_axi_arsize;
  logic [1:0] m1_axi_arburst;
  logic m1_axi_arvalid;
  logic m1_axi_arready;
  logic [7:0] m1_axi_rid;
  logic [511:0] m1_axi_rdata;
  logic [1:0] m1_axi_rresp;
  logic m1_axi_rlast;
  logic m1_axi_ruser;
  logic m1_axi_rvalid;
  logic m1_axi_rready;

  // Block-owned regions, none in use in the unit bench
  logic [15:0] sch_reg_fau_queue_busy = '0;
  logic [16*42-1:0] sch_reg_q_sqbase = '0;
  logic [16*42-1:0] sch_reg_q_cqbase = '0;
  logic [16*5-1:0] sch_reg_q_sqlog2 = '0;
  logic [16*5-1:0] sch_reg_q_cqlog2 = '0;
  logic [63:0] sch_reg_fau_table_busy = '0;
  logic [64*39-1:0] sch_reg_fau_stash_base = '0;
  logic [41:0] sch_reg_mov_logbase = '0;

  // Units under test, wired by name as in the top level
  sch_fau #(
      .LINES        (LINES),
      .SET_WAYS     (SET_WAYS),
      .LCT_ENTRIES  (LCT_ENTRIES),
      .HOST_RESERVE (HOST_RESERVE),
      .FAR_TAGS     (FAR_TAGS),
      .HOST_SLOTS   (HOST_SLOTS),
      .RIDS         (RIDS),
      .ENG_RSP_BEATS(ENG_RSP_BEATS),
      .MOVE_SLOTS   (MOVE_SLOTS)
  ) u_fau (.*);

  sch_mem #(.IL_BIT(IL_BIT)) u_mem (.*);

  sch_card_mem #(.IL_BIT(IL_BIT)) u_card_mem (.*);

  // Line writes of sch_fau, for the elastic expectations
  sch_elastic_mon #(
      .W(SCH_LINE_W + SCH_DATA_W),
      .NAME("sch_fau line writes")
  ) u_wr_mon (
      .clk(clk),
      .rst_n(rst_n),
      .valid(sch_fau_mem_wr_valid),
      .ready(sch_mem_fau_wr_ready),
      .payload({sch_fau_mem_wr_addr, sch_fau_mem_wr_data})
  );

  // Idle memory clients
  assign sch_qm_mem_rd_valid = 1'b0;
  assign sch_qm_mem_rd_addr = '0;
  assign sch_qm_mem_rd_tag = '0;
  assign sch_qm_mem_rdrsp_ready = 1'b1;
  assign sch_cmp_mem_rd_valid = 1'b0;
  assign sch_cmp_mem_rd_addr = '0;
  assign sch_cmp_mem_rd_tag = '0;
  assign sch_cmp_mem_rdrsp_ready = 1'b1;
  assign sch_cpl_mem_wr_valid = 1'b0;
  assign sch_cpl_mem_wr_addr = '0;
  assign sch_cpl_mem_wr_data = '0;
  assign sch_cpl_mem_wr_strb = '0;
  assign sch_cpl_mem_wr_tag = '0;
  assign sch_cpl_mem_wrrsp_ready = 1'b1;
  assign sch_mov_mem_rd_valid = 1'b0;
  assign sch_mov_mem_rd_addr = '0;
  assign sch_mov_mem_rd_tag = '0;
  assign sch_mov_mem_rdrsp_ready = 1'b1;
  assign sch_mov_mem_wr_valid = 1'b0;
  assign sch_mov_mem_wr_addr = '0;
  assign sch_mov_mem_wr_data = '0;
  assign sch_mov_mem_wr_strb = '0;
  assign sch_mov_mem_wr_tag = '0;
  assign sch_mov_mem_wrrsp_ready = 1'b1;

  // Clock and cycle count
  longint cycle = 0;

  // Start the clock late, so the first reset edge reaches every process before any clock edge
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Shared state of the bench
  sch_fau_score score = new();
  sch_fau_line_model model = new();
  int unsigned req_gap_pct = 0;
  int unsigned rsp_stall_pct = 0;
  int reset_epoch = 0;

  function automatic bit stall_now(int unsigned pct);
    if (pct == 0) return 0;
    return $urandom_range(99) < pct;
  endfunction

  // Host AXI4 master

  typedef struct {
    int ticket;
    logic [7:0] id;
    logic [47:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [511:0] data;
    logic [63:0] strb;
  } host_req_t;

  host_req_t host_aw_q[$];
  host_req_t host_w_q[$];
  host_req_t host_ar_q[$];
  int host_b_order[256][$];
  int host_r_order[256][$];
  int host_wr_next = 0;
  int host_rd_next = 0;

  bit host_aw_done[TICKETS];
  bit host_w_done[TICKETS];
  longint host_wr_issue[TICKETS];
  bit host_b_done[TICKETS];
  logic [1:0] host_b_resp[TICKETS];
  longint host_b_time[TICKETS];
  bit host_ar_done[TICKETS];
  longint host_rd_issue[TICKETS];
  bit host_r_done[TICKETS];
  logic [1:0] host_r_resp[TICKETS];
  logic host_r_poison[TICKETS];
  int host_r_okay_beats[TICKETS];
  int host_last_okay_beats = 0;
  logic [511:0] host_r_data[TICKETS];
  int host_r_beats[TICKETS];
  longint host_r_time[TICKETS];
  host_req_t host_aw_cur;
  host_req_t host_w_cur;
  host_req_t host_ar_cur;
  int host_w_beats_left = 0;

  // Drive AW
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axi_awvalid <= 1'b0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) begin
        host_aw_done[host_aw_cur.ticket%TICKETS] = 1'b1;
        if (host_w_done[host_aw_cur.ticket%TICKETS])
          host_wr_issue[host_aw_cur.ticket%TICKETS] = cycle;
        s_axi_awvalid <= 1'b0;
      end
      if ((!s_axi_awvalid || s_axi_awready) && host_aw_q.size() != 0 && !stall_now(
              req_gap_pct
          )) begin
        host_aw_cur = host_aw_q.pop_front();
        s_axi_awid <= host_aw_cur.id;
        s_axi_awaddr <= host_aw_cur.addr;
        s_axi_awlen <= host_aw_cur.len;
        s_axi_awsize <= host_aw_cur.size;
        s_axi_awburst <= host_aw_cur.burst;
        s_axi_awvalid <= 1'b1;
      end
    end
  end

  // Drive W, one beat per AW beat count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axi_wvalid <= 1'b0;
      host_w_beats_left = 0;
    end else begin
      if (s_axi_wvalid && s_axi_wready) begin
        if (s_axi_wlast) begin
          host_w_done[host_w_cur.ticket%TICKETS] = 1'b1;
          if (host_aw_done[host_w_cur.ticket%TICKETS])
            host_wr_issue[host_w_cur.ticket%TICKETS] = cycle;
        end
        s_axi_wvalid <= 1'b0;
      end
      if (!s_axi_wvalid || s_axi_wready) begin
        if (host_w_beats_left != 0 && !stall_now(req_gap_pct)) begin
          host_w_beats_left--;
          s_axi_wdata  <= host_w_cur.data;
          s_axi_wstrb  <= host_w_cur.strb;
          s_axi_wlast  <= host_w_beats_left == 0;
          s_axi_wvalid <= 1'b1;
        end else if (host_w_beats_left == 0 && host_w_q.size() != 0 && !stall_now(
                req_gap_pct
            )) begin
          host_w_cur = host_w_q.pop_front();
          host_w_beats_left = host_w_cur.len;
          s_axi_wdata  <= host_w_cur.data;
          s_axi_wstrb  <= host_w_cur.strb;
          s_axi_wlast  <= host_w_cur.len == 0;
          s_axi_wvalid <= 1'b1;
        end
      end
    end
  end

  // Drive AR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axi_arvalid <= 1'b0;
    end else begin
      if (s_axi_arvalid && s_axi_arready) begin
        host_ar_done[host_ar_cur.ticket%TICKETS]  = 1'b1;
        host_rd_issue[host_ar_cur.ticket%TICKETS] = cycle;
        s_axi_arvalid <= 1'b0;
      end
      if ((!s_axi_arvalid || s_axi_arready) && host_ar_q.size() != 0 && !stall_now(
              req_gap_pct
          )) begin
        host_ar_cur = host_ar_q.pop_front();
        s_axi_arid <= host_ar_cur.id;
        s_axi_araddr <= host_ar_cur.addr;
        s_axi_arlen <= host_ar_cur.len;
        s_axi_arsize <= host_ar_cur.size;
        s_axi_arburst <= host_ar_cur.burst;
        s_axi_arvalid <= 1'b1;
      end
    end
  end

  // Take B in order per ID
  always @(posedge clk or negedge rst_n) begin
    int ticket;
    if (!rst_n) begin
      s_axi_bready <= 1'b0;
    end else begin
      if (s_axi_bvalid && s_axi_bready) begin
        if (host_b_order[s_axi_bid].size() == 0) begin
          score.check(0, $sformatf("host B with ID %0d and no write outstanding", s_axi_bid));
        end else begin
          ticket = host_b_order[s_axi_bid].pop_front();
          host_b_resp[ticket%TICKETS] = s_axi_bresp;
          host_b_time[ticket%TICKETS] = cycle;
          host_b_done[ticket%TICKETS] = 1'b1;
        end
      end
      s_axi_bready <= !stall_now(rsp_stall_pct);
    end
  end

  // Take R beats in order per ID
  always @(posedge clk or negedge rst_n) begin
    int ticket;
    if (!rst_n) begin
      s_axi_rready <= 1'b0;
    end else begin
      if (s_axi_rvalid && s_axi_rready) begin
        if (host_r_order[s_axi_rid].size() == 0) begin
          score.check(0, $sformatf("host R with ID %0d and no read outstanding", s_axi_rid));
        end else begin
          ticket = host_r_order[s_axi_rid][0];
          if (host_r_beats[ticket%TICKETS] == 0) begin
            host_r_data[ticket%TICKETS]   = s_axi_rdata;
            host_r_resp[ticket%TICKETS]   = s_axi_rresp;
            host_r_poison[ticket%TICKETS] = s_axi_ruser;
          end else if (s_axi_rresp != SCH_AXI_OKAY) begin
            host_r_resp[ticket%TICKETS] = s_axi_rresp;
          end
          if (s_axi_rresp == SCH_AXI_OKAY) host_r_okay_beats[ticket%TICKETS]++;
          host_r_beats[ticket%TICKETS]++;
          if (s_axi_rlast) begin
            void'(host_r_order[s_axi_rid].pop_front());
            host_r_time[ticket%TICKETS] = cycle;
            host_r_done[ticket%TICKETS] = 1'b1;
          end
        end
      end
      s_axi_rready <= !stall_now(rsp_stall_pct);
    end
  end

  // Host store of one line, or of any shape for the shape checks
  task automatic host_write_raw(logic [7:0] id, logic [47:0] addr, logic [7:0] len,
                                logic [2:0] size, logic [511:0] data, logic [63:0] strb,
                                output logic [1:0] bresp, output logic [1:0] expected,
                                output longint issued, output longint done, output bit lost);
    host_req_t req;
    int slot;
    int epoch;
    epoch = reset_epoch;
    req.ticket = host_wr_next++;
    slot = req.ticket % TICKETS;
    req.id = id;
    req.addr = addr;
    req.len = len;
    req.size = size;
    req.burst = 2'b01;
    req.data = data;
    req.strb = strb;
    host_aw_done[slot] = 0;
    host_w_done[slot] = 0;
    host_b_done[slot] = 0;
    host_wr_issue[slot] = 0;
    expected = SCH_AXI_SLVERR;
    if (len == 0 && size == 3'd6 && addr[5:0] == 6'd0)
      expected = model.host_write(line_of(addr), data, strb);
    host_b_order[id].push_back(req.ticket);
    host_aw_q.push_back(req);
    host_w_q.push_back(req);
    while (!(host_b_done[slot] || reset_epoch != epoch)) @(posedge clk);
    lost   = !host_b_done[slot];
    bresp  = host_b_resp[slot];
    issued = host_wr_issue[slot];
    done   = host_b_time[slot];
  endtask

  task automatic host_write(logic [7:0] id, line_t line, data_t data, strb_t strb,
                            output logic [1:0] bresp, output logic [1:0] expected,
                            output longint issued, output longint done);
    bit lost;
    host_write_raw(id, addr_of(line), 8'd0, 3'd6, data, strb, bresp, expected, issued, done, lost);
    if (lost) bresp = 2'bxx;
  endtask

  task automatic host_read_raw(logic [7:0] id, logic [47:0] addr, logic [7:0] len, logic [2:0] size,
                               output logic [511:0] data, output logic [1:0] rresp,
                               output logic ruser, output int beats, output result_t expected,
                               output longint issued, output longint done, output bit lost);
    host_req_t req;
    int slot;
    int epoch;
    epoch = reset_epoch;
    req.ticket = host_rd_next++;
    slot = req.ticket % TICKETS;
    req.id = id;
    req.addr = addr;
    req.len = len;
    req.size = size;
    req.burst = 2'b01;
    req.data = '0;
    req.strb = '0;
    host_ar_done[slot] = 0;
    host_r_done[slot] = 0;
    host_r_beats[slot] = 0;
    host_r_okay_beats[slot] = 0;
    expected = model.host_read(line_of(addr));
    host_r_order[id].push_back(req.ticket);
    host_ar_q.push_back(req);
    while (!(host_r_done[slot] || reset_epoch != epoch)) @(posedge clk);
    lost   = !host_r_done[slot];
    data   = host_r_data[slot];
    rresp  = host_r_resp[slot];
    ruser  = host_r_poison[slot];
    beats  = host_r_beats[slot];
    host_last_okay_beats = host_r_okay_beats[slot];
    issued = host_rd_issue[slot];
    done   = host_r_time[slot];
  endtask

  task automatic host_read(logic [7:0] id, line_t line, output data_t data,
                           output logic [1:0] rresp, output logic ruser, output result_t expected,
                           output longint issued, output longint done);
    int beats;
    bit lost;
    logic [511:0] raw;
    host_read_raw(id, addr_of(line), 8'd0, 3'd6, raw, rresp, ruser, beats, expected, issued, done,
                  lost);
    data = raw;
    if (lost) rresp = 2'bxx;
  endtask

  // Far-atomic master

  typedef struct {
    int tag;
    int key;
    logic [2:0] op;
    logic [47:0] addr0;
    logic [47:0] addr1;
    logic [127:0] cmp;
    logic [127:0] swp;
  } far_req_t;

  bit far_hold = 0;
  int far_split_tag = -1;
  int far_accepted = 0;
  int far_completed = 0;
  int far_inflight_max = 0;
  far_req_t far_q[$];
  far_req_t far_cur;
  bit far_busy[64];
  int far_sent[64];
  int far_answered[64];
  int far_beats[64];
  result_t far_acc[64];
  result_t far_res[int];
  longint far_issue[int];
  longint far_time[int];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_req_valid <= 1'b0;
    end else begin
      if (far_req_valid && far_req_ready) begin
        far_issue[far_cur.key] = cycle;
        far_accepted++;
        if (far_accepted - far_completed > far_inflight_max)
          far_inflight_max = far_accepted - far_completed;
        far_req_valid <= 1'b0;
      end
      if ((!far_req_valid || far_req_ready) && far_q.size() != 0 && !stall_now(req_gap_pct)) begin
        far_cur = far_q.pop_front();
        far_req_tag <= far_cur.tag[$clog2(FAR_TAGS)-1:0];
        far_req_op <= far_cur.op;
        far_req_addr0 <= far_cur.addr0;
        far_req_addr1 <= far_cur.addr1;
        far_req_cmp <= far_cur.cmp;
        far_req_swp <= far_cur.swp;
        far_req_valid <= 1'b1;
      end
    end
  end

  // Collect far responses by tag, READ2 has two beats
  always @(posedge clk or negedge rst_n) begin
    int tag;
    int key;
    if (!rst_n) begin
      far_rsp_ready <= 1'b0;
    end else begin
      if (far_rsp_valid && far_rsp_ready) begin
        tag = far_rsp_tag;

        // The two beats of a READ2 are never split by another response
        if (far_split_tag >= 0)
          score.check(tag == far_split_tag, $sformatf(
                      "far response for tag %0d between the beats of tag %0d", tag, far_split_tag));
        far_split_tag = far_rsp_last ? -1 : tag;

        if (far_answered[tag] == far_sent[tag]) begin
          score.check(0, $sformatf("far response for tag %0d with nothing outstanding", tag));
        end else begin
          if (far_beats[tag] == 0) begin
            far_acc[tag] = '{default: '0};
            far_acc[tag].data0 = far_rsp_data;
            far_acc[tag].status = far_rsp_status;
            far_acc[tag].applied = far_rsp_applied;
            far_acc[tag].status0 = far_rsp_status;
          end else begin
            far_acc[tag].data1 = far_rsp_data;
            far_acc[tag].status1 = far_rsp_status;
            if (far_acc[tag].status == SCH_FST_OK) far_acc[tag].status = far_rsp_status;
          end
          far_beats[tag]++;
          if (far_rsp_last) begin
            key = tag * 65536 + far_answered[tag];
            far_acc[tag].beats = far_beats[tag];
            far_res[key] = far_acc[tag];
            far_time[key] = cycle;
            far_beats[tag] = 0;
            far_answered[tag]++;
            far_completed++;
          end
        end
      end
      far_rsp_ready <= !far_hold && !stall_now(rsp_stall_pct);
    end
  end

  // Use a free tag, or the given one even while it is in flight
  task automatic far_op(logic [2:0] op, logic [47:0] addr0, logic [47:0] addr1, logic [127:0] cmp,
                        logic [127:0] swp, output result_t r, output result_t expected,
                        output longint issued, output longint done, input int force_tag = -1);
    far_req_t req;
    int tag;
    int seq;
    int epoch;
    epoch = reset_epoch;
    tag   = force_tag;
    while (tag < 0) begin
      for (int t = 0; t < FAR_TAGS; t++) begin
        if (!far_busy[t] && far_sent[t] == far_answered[t]) begin
          tag = t;
          break;
        end
      end
      if (tag < 0) @(posedge clk);
      if (reset_epoch != epoch) begin
        r = '{default: '0};
        r.lost = 1;
        return;
      end
    end
    far_busy[tag] = 1;
    seq = far_sent[tag]++;
    req.tag = tag;
    req.key = tag * 65536 + seq;
    req.op = op;
    req.addr0 = addr0;
    req.addr1 = addr1;
    req.cmp = cmp;
    req.swp = swp;
    expected = model.far_op(op, addr0, addr1, cmp, swp);
    far_q.push_back(req);
    while (!(far_answered[tag] > seq || reset_epoch != epoch)) @(posedge clk);
    if (reset_epoch != epoch) begin
      r = '{default: '0};
      r.status = 3'b111;
      r.lost = 1;
      issued = 0;
      done = 0;
    end else begin
      r = far_res[req.key];
      r.lost = 0;
      issued = far_issue[req.key];
      done = far_time[req.key];
      far_res.delete(req.key);
      far_issue.delete(req.key);
      far_time.delete(req.key);
    end
    if (reset_epoch == epoch && far_sent[tag] == far_answered[tag]) far_busy[tag] = 0;
  endtask

  // Engine masters, ctx 0, bfs 1, mov 2

  typedef struct {
    int tag;
    logic [2:0] op;
    logic [5:0] table_id;
    logic [41:0] line0;
    logic [41:0] line1;
    logic [2:0] slot0;
    logic [2:0] slot1;
    logic wide;
    logic [127:0] cmp;
    logic [127:0] new_value;
  } eng_req_t;

  int eng_accepted = 0;
  int eng_completed = 0;
  int eng_inflight_max = 0;
  eng_req_t eng_q[3][$];
  eng_req_t eng_cur[3];
  bit eng_busy[3][256];
  bit eng_done[3][256];
  int eng_expect_port[3][256];
  int eng_outstanding[3][256];
  int eng_beats[3][256];
  longint eng_issue[3][256];
  longint eng_time[3][256];
  result_t eng_result[3][256];

  // Engine request ports as arrays, client order ctx, bfs, mov
  logic eng_valid[3];
  logic eng_ready[3];
  logic [2:0] eng_op_q[3];
  logic [7:0] eng_tag_q[3];
  logic [5:0] eng_table_q[3];
  logic [41:0] eng_line0_q[3];
  logic [41:0] eng_line1_q[3];
  logic [2:0] eng_slot0_q[3];
  logic [2:0] eng_slot1_q[3];
  logic eng_wide_q[3];
  logic [127:0] eng_cmp_q[3];
  logic [127:0] eng_new_q[3];

  assign sch_ctx_fau_req_valid = eng_valid[0];
  assign sch_ctx_fau_req_op = eng_op_q[0];
  assign sch_ctx_fau_req_tag = eng_tag_q[0];
  assign sch_ctx_fau_req_table = eng_table_q[0];
  assign sch_ctx_fau_req_line0 = eng_line0_q[0];
  assign sch_ctx_fau_req_line1 = eng_line1_q[0];
  assign sch_ctx_fau_req_slot0 = eng_slot0_q[0];
  assign sch_ctx_fau_req_slot1 = eng_slot1_q[0];
  assign sch_ctx_fau_req_wide = eng_wide_q[0];
  assign sch_ctx_fau_req_cmp = eng_cmp_q[0];
  assign sch_ctx_fau_req_new = eng_new_q[0];
  assign sch_bfs_fau_req_valid = eng_valid[1];
  assign sch_bfs_fau_req_op = eng_op_q[1];
  assign sch_bfs_fau_req_tag = eng_tag_q[1];
  assign sch_bfs_fau_req_table = eng_table_q[1];
  assign sch_bfs_fau_req_line0 = eng_line0_q[1];
  assign sch_bfs_fau_req_line1 = eng_line1_q[1];
  assign sch_bfs_fau_req_slot0 = eng_slot0_q[1];
  assign sch_bfs_fau_req_slot1 = eng_slot1_q[1];
  assign sch_bfs_fau_req_wide = eng_wide_q[1];
  assign sch_bfs_fau_req_cmp = eng_cmp_q[1];
  assign sch_bfs_fau_req_new = eng_new_q[1];
  assign sch_mov_fau_req_valid = eng_valid[2];
  assign sch_mov_fau_req_op = eng_op_q[2];
  assign sch_mov_fau_req_tag = eng_tag_q[2];
  assign sch_mov_fau_req_table = eng_table_q[2];
  assign sch_mov_fau_req_line0 = eng_line0_q[2];
  assign sch_mov_fau_req_line1 = eng_line1_q[2];
  assign sch_mov_fau_req_slot0 = eng_slot0_q[2];
  assign sch_mov_fau_req_slot1 = eng_slot1_q[2];
  assign sch_mov_fau_req_wide = eng_wide_q[2];
  assign sch_mov_fau_req_cmp = eng_cmp_q[2];
  assign sch_mov_fau_req_new = eng_new_q[2];
  assign eng_ready[0] = sch_fau_ctx_req_ready;
  assign eng_ready[1] = sch_fau_bfs_req_ready;
  assign eng_ready[2] = sch_fau_mov_req_ready;

  // Drive the engine request ports from their queues
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 3; c++) eng_valid[c] <= 1'b0;
    end else begin
      for (int c = 0; c < 3; c++) begin
        if (eng_valid[c] && eng_ready[c]) begin
          eng_issue[c][eng_cur[c].tag] = cycle;
          eng_accepted++;
          if (eng_accepted - eng_completed > eng_inflight_max)
            eng_inflight_max = eng_accepted - eng_completed;
          eng_valid[c] <= 1'b0;
        end
        if ((!eng_valid[c] || eng_ready[c]) && eng_q[c].size() != 0 && !stall_now(
                req_gap_pct
            )) begin
          eng_cur[c] = eng_q[c].pop_front();
          eng_op_q[c] <= eng_cur[c].op;
          eng_tag_q[c] <= eng_cur[c].tag[7:0];
          eng_table_q[c] <= eng_cur[c].table_id;
          eng_line0_q[c] <= eng_cur[c].line0;
          eng_line1_q[c] <= eng_cur[c].line1;
          eng_slot0_q[c] <= eng_cur[c].slot0;
          eng_slot1_q[c] <= eng_cur[c].slot1;
          eng_wide_q[c] <= eng_cur[c].wide;
          eng_cmp_q[c] <= eng_cur[c].cmp;
          eng_new_q[c] <= eng_cur[c].new_value;
          eng_valid[c] <= 1'b1;
        end
      end
    end
  end

  // Hold every engine response port while set
  bit eng_rsp_hold = 0;

  // Collect one response beat arriving on port (0 cmp, 1 ctx, 2 bfs, 3 mov)
  function automatic void eng_take(int port, logic [7:0] tag, logic [2:0] status, logic applied,
                                   logic last, logic [511:0] data);
    int client;
    client = port == 0 ? 0 : port - 1;
    if (eng_outstanding[client][tag] == 0) begin
      score.check(0, $sformatf("engine response on port %0d for idle tag %0d", port, tag));
      return;
    end
    score.check(eng_expect_port[client][tag] == port, $sformatf(
                "engine client %0d tag %0d answered on port %0d, expected %0d",
                client,
                tag,
                port,
                eng_expect_port[client][tag]
                ));
    if (eng_beats[client][tag] == 0) begin
      eng_result[client][tag] = '{default: '0};
      eng_result[client][tag].data0 = data;
      eng_result[client][tag].status = status;
      eng_result[client][tag].applied = applied;
      eng_result[client][tag].status0 = status;
    end else begin
      eng_result[client][tag].data1 = data;
      eng_result[client][tag].status1 = status;
      if (eng_result[client][tag].status == SCH_FST_OK) eng_result[client][tag].status = status;
    end
    eng_beats[client][tag]++;
    if (last) begin
      eng_completed++;
      eng_outstanding[client][tag]--;
      eng_time[client][tag] = cycle;
      eng_done[client][tag] = 1'b1;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cmp_fau_rsp_ready <= 1'b0;
      sch_ctx_fau_rsp_ready <= 1'b0;
      sch_bfs_fau_rsp_ready <= 1'b0;
      sch_mov_fau_rsp_ready <= 1'b0;
    end else begin
      if (sch_fau_cmp_rsp_valid && sch_cmp_fau_rsp_ready)
        eng_take(0, sch_fau_cmp_rsp_tag, sch_fau_cmp_rsp_status, sch_fau_cmp_rsp_applied,
                 sch_fau_cmp_rsp_last, sch_fau_cmp_rsp_data);
      if (sch_fau_ctx_rsp_valid && sch_ctx_fau_rsp_ready)
        eng_take(1, sch_fau_ctx_rsp_tag, sch_fau_ctx_rsp_status, sch_fau_ctx_rsp_applied,
                 sch_fau_ctx_rsp_last, sch_fau_ctx_rsp_data);
      if (sch_fau_bfs_rsp_valid && sch_bfs_fau_rsp_ready)
        eng_take(2, sch_fau_bfs_rsp_tag, sch_fau_bfs_rsp_status, sch_fau_bfs_rsp_applied,
                 sch_fau_bfs_rsp_last, sch_fau_bfs_rsp_data);
      if (sch_fau_mov_rsp_valid && sch_mov_fau_rsp_ready)
        eng_take(3, sch_fau_mov_rsp_tag, sch_fau_mov_rsp_status, sch_fau_mov_rsp_applied,
                 sch_fau_mov_rsp_last, sch_fau_mov_rsp_data);
      sch_cmp_fau_rsp_ready <= !eng_rsp_hold && !stall_now(rsp_stall_pct);
      sch_ctx_fau_rsp_ready <= !eng_rsp_hold && !stall_now(rsp_stall_pct);
      sch_bfs_fau_rsp_ready <= !eng_rsp_hold && !stall_now(rsp_stall_pct);
      sch_mov_fau_rsp_ready <= !eng_rsp_hold && !stall_now(rsp_stall_pct);
    end
  end

  task automatic eng_op(int client, logic [2:0] op, line_t line0, line_t line1, int slot0,
                        int slot1, bit wide, slot_t cmp, slot_t new_value, output result_t r,
                        output result_t expected, output longint issued, output longint done,
                        input int table_id = 0);
    eng_req_t req;
    int tag;
    int epoch;
    epoch = reset_epoch;
    tag   = -1;
    while (tag < 0) begin
      for (int t = 0; t < 256; t++) begin
        if (!eng_busy[client][t]) begin
          tag = t;
          break;
        end
      end
      if (tag < 0) @(posedge clk);
      if (reset_epoch != epoch) begin
        r = '{default: '0};
        r.lost = 1;
        return;
      end
    end
    eng_busy[client][tag]  = 1;
    eng_done[client][tag]  = 0;
    eng_beats[client][tag] = 0;
    eng_outstanding[client][tag]++;
    if (client == 0)
      eng_expect_port[client][tag] = (op == SCH_EOP_RD1 || op == SCH_EOP_RD2) ? 0 : 1;
    else eng_expect_port[client][tag] = client + 1;
    req.tag = tag;
    req.op = op;
    req.table_id = table_id[5:0];
    req.line0 = line0;
    req.line1 = line1;
    req.slot0 = slot0[2:0];
    req.slot1 = slot1[2:0];
    req.wide = wide;
    req.cmp = cmp;
    req.new_value = new_value;
    expected = model.eng_op(op, line0, line1, slot0, slot1, wide, cmp, new_value);
    eng_q[client].push_back(req);
    while (!(eng_done[client][tag] || reset_epoch != epoch)) @(posedge clk);
    r = eng_result[client][tag];
    r.beats = eng_beats[client][tag];
    if (!eng_done[client][tag]) begin
      r.status = 3'b111;
      r.lost   = 1;
    end
    issued = eng_issue[client][tag];
    done   = eng_time[client][tag];
    if (reset_epoch == epoch) eng_busy[client][tag] = 0;
  endtask

  // Maintenance, ECC inject, counters and error log

  int mnt_done_count = 0;
  bit mnt_lost_last = 0;
  int mnt_done_records = 0;
  int ecc_corr_count = 0;
  int ecc_uncorr_count = 0;
  logic [7:0] err_codes[$];
  logic [47:0] err_infos[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_done_count <= 0;
    end else begin
      if (sch_fau_reg_mnt_done) begin
        mnt_done_count <= mnt_done_count + 1;
        mnt_lost_last <= sch_fau_reg_mnt_lost;
        mnt_done_records <= err_codes.size();
      end
      if (sch_fau_reg_ecc_corr) ecc_corr_count <= ecc_corr_count + 1;
      if (sch_fau_reg_ecc_uncorr) ecc_uncorr_count <= ecc_uncorr_count + 1;
      if (sch_fau_reg_err_valid) begin
        err_codes.push_back(sch_fau_reg_err_code);
        err_infos.push_back(sch_fau_reg_err_info);
      end
    end
  end

  function automatic int err_count(logic [7:0] code, int from = 0);
    int n;
    n = 0;
    for (int i = from; i < err_codes.size(); i++) if (err_codes[i] == code) n++;
    return n;
  endfunction

  task automatic maintenance(logic [1:0] op, line_t base, line_t mask, output longint took);
    maintenance_two(op, base, mask, base, mask, took);
  endtask

  // A claim of two regions, drained in one request
  task automatic maintenance_two(logic [1:0] op, line_t base, line_t mask, line_t base1,
                                 line_t mask1, output longint took);
    int done_mark;
    longint start;
    start = cycle;
    done_mark = mnt_done_count;
    @(posedge clk);
    sch_reg_fau_mnt_op <= op;
    sch_reg_fau_mnt_base <= base;
    sch_reg_fau_mnt_mask <= mask;
    sch_reg_fau_mnt_base1 <= base1;
    sch_reg_fau_mnt_mask1 <= mask1;
    sch_reg_fau_mnt_valid <= 1'b1;
    @(posedge clk);
    while (!sch_fau_reg_mnt_ready) @(posedge clk);
    sch_reg_fau_mnt_valid <= 1'b0;
    while (!(mnt_done_count != done_mark)) @(posedge clk);
    took = cycle - start;
  endtask

  task automatic ecc_inject(logic [1:0] kind);
    @(posedge clk);
    sch_reg_fau_ecc_inject <= kind;
    @(posedge clk);
    sch_reg_fau_ecc_inject <= 2'b00;
  endtask

  initial begin
    sch_reg_fau_mnt_valid = 1'b0;
    sch_reg_fau_mnt_op = '0;
    sch_reg_fau_mnt_base = '0;
    sch_reg_fau_mnt_mask = '0;
    sch_reg_fau_mnt_base1 = '0;
    sch_reg_fau_mnt_mask1 = '0;
    sch_reg_fau_ecc_inject = 2'b00;
  end

  // Port rules seen from outside

  // Hold a response stable until it is taken
  property held(logic valid, logic ready, logic [600:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_far_rsp_held :
  assert property (held(
      far_rsp_valid,
      far_rsp_ready,
      {
        far_rsp_tag, far_rsp_status, far_rsp_applied, far_rsp_last, far_rsp_data
      }
  ));
  a_b_held :
  assert property (held(s_axi_bvalid, s_axi_bready, {s_axi_bid, s_axi_bresp}));
  a_r_held :
  assert property (held(
      s_axi_rvalid, s_axi_rready, {s_axi_rid, s_axi_rresp, s_axi_rlast, s_axi_ruser, s_axi_rdata}
  ));
  a_cmp_held :
  assert property (held(
      sch_fau_cmp_rsp_valid,
      sch_cmp_fau_rsp_ready,
      {
        sch_fau_cmp_rsp_tag, sch_fau_cmp_rsp_status, sch_fau_cmp_rsp_last, sch_fau_cmp_rsp_data
      }
  ));
  a_ctx_held :
  assert property (held(
      sch_fau_ctx_rsp_valid,
      sch_ctx_fau_rsp_ready,
      {
        sch_fau_ctx_rsp_tag, sch_fau_ctx_rsp_status, sch_fau_ctx_rsp_last, sch_fau_ctx_rsp_data
      }
  ));
  a_bfs_held :
  assert property (held(
      sch_fau_bfs_rsp_valid,
      sch_bfs_fau_rsp_ready,
      {
        sch_fau_bfs_rsp_tag, sch_fau_bfs_rsp_status, sch_fau_bfs_rsp_last, sch_fau_bfs_rsp_data
      }
  ));
  a_mov_held :
  assert property (held(
      sch_fau_mov_rsp_valid,
      sch_mov_fau_rsp_ready,
      {
        sch_fau_mov_rsp_tag, sch_fau_mov_rsp_status, sch_fau_mov_rsp_last, sch_fau_mov_rsp_data
      }
  ));

  // Take no transfer during reset, looked at from the second edge of a reset
  bit reset_ready_seen = 0;
  bit reset_valid_seen = 0;
  int reset_edges = 0;

  always @(negedge clk) begin
    reset_edges = rst_n ? 0 : reset_edges + 1;
    if (reset_edges >= 2) begin
      if (s_axi_awready || s_axi_wready || s_axi_arready || far_req_ready ||
          sch_fau_ctx_req_ready || sch_fau_bfs_req_ready || sch_fau_mov_req_ready ||
          sch_fau_reg_mnt_ready) begin
        if (!reset_ready_seen) $display("request ready high in reset at %0t", $time);
        reset_ready_seen = 1;
      end
      if (s_axi_bvalid || s_axi_rvalid || far_rsp_valid || sch_fau_cmp_rsp_valid ||
          sch_fau_ctx_rsp_valid || sch_fau_bfs_rsp_valid || sch_fau_mov_rsp_valid) begin
        if (!reset_valid_seen) $display("response valid high in reset at %0t", $time);
        reset_valid_seen = 1;
      end
    end
  end

  // Reset and test selection

  // Drop every queued request and forget what was in flight
  task automatic bench_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    reset_epoch++;
    host_aw_q.delete();
    host_w_q.delete();
    host_ar_q.delete();
    for (int i = 0; i < 256; i++) begin
      host_b_order[i].delete();
      host_r_order[i].delete();
    end
    far_q.delete();
    for (int t = 0; t < 64; t++) begin
      far_busy[t] = 0;
      far_answered[t] = far_sent[t];
      far_beats[t] = 0;
    end
    for (int c = 0; c < 3; c++) begin
      eng_q[c].delete();
      for (int t = 0; t < 256; t++) begin
        eng_busy[c][t] = 0;
        eng_outstanding[c][t] = 0;
      end
    end
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Requests sent and not yet answered
  function automatic int outstanding();
    int count;
    count = far_q.size() + host_aw_q.size() + host_ar_q.size();
    for (int t = 0; t < 64; t++) count += far_sent[t] - far_answered[t];
    for (int c = 0; c < 3; c++) begin
      count += eng_q[c].size();
      for (int t = 0; t < 256; t++) count += eng_outstanding[c][t];
    end
    for (int i = 0; i < 256; i++) count += host_b_order[i].size() + host_r_order[i].size();
    return count;
  endfunction

  // Print what is still waiting for an answer
  function automatic void show_outstanding();
    for (int t = 0; t < 64; t++)
    if (far_sent[t] != far_answered[t])
      $display("  far tag %0d: %0d sent, %0d answered", t, far_sent[t], far_answered[t]);
    for (int c = 0; c < 3; c++)
    for (int t = 0; t < 256; t++)
    if (eng_outstanding[c][t] != 0) $display("  engine client %0d tag %0d waiting", c, t);
    for (int i = 0; i < 256; i++) begin
      if (host_b_order[i].size() != 0)
        $display("  host ID %0d: %0d writes waiting", i, host_b_order[i].size());
      if (host_r_order[i].size() != 0)
        $display("  host ID %0d: %0d reads waiting", i, host_r_order[i].size());
    end
    $display("  queued: far %0d, AW %0d, W %0d, AR %0d, engine %0d %0d %0d", far_q.size(),
             host_aw_q.size(), host_w_q.size(), host_ar_q.size(), eng_q[0].size(), eng_q[1].size(),
             eng_q[2].size());
  endfunction

  task automatic drain(int limit);
    longint start;
    start = cycle;
    while (outstanding() != 0 && cycle - start < limit) @(posedge clk);
    if (outstanding() != 0) show_outstanding();
    score.check(outstanding() == 0, $sformatf(
                "%0d requests still unanswered after %0d cycles", outstanding(), limit));
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic data_t random_line();
    data_t value;
    for (int i = 0; i < 16; i++) value[32*i+:32] = $urandom();
    return value;
  endfunction

  function automatic strb_t random_strb();
    strb_t value;
    value = {$urandom(), $urandom()};
    return value;
  endfunction

  // Preload card memory and the model together
  task automatic preload(line_t line, data_t value);
    u_card_mem.backdoor_write(line, value);
    model.set(line, value);
  endtask

  `include "tb_fau_tests.svh"

  string test_name;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_fau: test %s", test_name);
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    run_test(test_name);
    drain(20000);
    repeat (20) @(posedge clk);
    score.check(!reset_ready_seen, "no request ready high during reset");
    score.check(!reset_valid_seen, "no response valid high during reset");
    score.summary();
    $finish;
  end

  // Stop a hung run with a failure
  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 2_000_000;
    while (!(cycle >= limit)) @(posedge clk);
    score.check(0, $sformatf("run stopped at cycle limit %0d", limit));
    show_outstanding();
    score.summary();
    $finish;
  end

endmodule
