// Host AXI4 slave request side
module sch_fau_host_req #(
    parameter integer HOST_SLOTS = 32
) (
    clk,
    rst_n,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rvalid,
    s_axi_rready,
    s_axi_rlast,
    s_axi_bvalid,
    s_axi_bready,
    sch_reg_fau_queue_busy,
    sch_reg_q_sqbase,
    sch_reg_q_cqbase,
    sch_reg_q_sqlog2,
    sch_reg_q_cqlog2,
    sch_reg_fau_table_busy,
    sch_reg_fau_stash_base,
    sch_reg_mov_logbase,
    sch_fau_host_ureq_valid,
    sch_fau_host_ureq_src,
    sch_fau_host_ureq_rid,
    sch_fau_host_ureq_op,
    sch_fau_host_ureq_line0,
    sch_fau_host_ureq_line1,
    sch_fau_host_ureq_pair,
    sch_fau_host_ureq_off0,
    sch_fau_host_ureq_off1,
    sch_fau_host_ureq_wide,
    sch_fau_host_ureq_opa,
    sch_fau_host_ureq_opb,
    sch_fau_host_ureq_wdata,
    sch_fau_host_ureq_wstrb,
    sch_fau_host_ureq_full,
    sch_fau_alloc_host_ready,
    sch_fau_host_slot_free,
    sch_fau_host_free_slot,
    sch_fau_host_alloc,
    sch_fau_host_alloc_write,
    sch_fau_host_alloc_good,
    sch_fau_host_alloc_id,
    sch_fau_host_alloc_len,
    sch_fau_host_ar_head_id,
    sch_fau_host_aw_head_id,
    sch_fau_host_epoch,
    sch_fau_host_alloc_epoch,
    sch_fau_host_req_prior,
    sch_fau_host_err_valid,
    sch_fau_host_err_code,
    sch_fau_host_err_info,
    sch_fau_host_err_ready
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer SLOTS = HOST_SLOTS;
  localparam integer SLOT_W = $clog2(HOST_SLOTS);
  localparam integer OPEN_W = SLOT_W + 1;
  localparam integer OPEN_LAST = SLOTS - 1;
  localparam integer AXLEN_W = 8;
  localparam integer AXSIZE_W = 3;
  localparam [AXSIZE_W-1:0] AXSIZE_LINE = 3'd6;
  localparam integer LINE_OFFSET_W = 6;

  // Address queue entry fields
  localparam integer AQ_ID_LSB = 0;
  localparam integer AQ_ADDR_LSB = AQ_ID_LSB + SCH_HOST_ID_W;
  localparam integer AQ_LEN_LSB = AQ_ADDR_LSB + SCH_ADDR_W;
  localparam integer AQ_GOOD_BIT = AQ_LEN_LSB + AXLEN_W;
  localparam integer AQ_W = AQ_GOOD_BIT + 1;
  localparam integer AQ_DEPTH = 4;
  localparam integer AQ_PTR_W = 2;
  localparam integer AQ_COUNT_W = 3;
  localparam [AQ_DEPTH-1:0] AQ_ONE = 1;

  // W queue entry fields
  localparam integer WQ_DATA_LSB = 0;
  localparam integer WQ_STRB_LSB = WQ_DATA_LSB + SCH_DATA_W;
  localparam integer WQ_W = WQ_STRB_LSB + SCH_STRB_W;
  localparam integer WQ_COUNT_W = 2;

  input wire clk;
  input wire rst_n;

  input wire [SCH_HOST_ID_W-1:0] s_axi_awid;
  input wire [SCH_ADDR_W-1:0] s_axi_awaddr;
  input wire [AXLEN_W-1:0] s_axi_awlen;
  input wire [AXSIZE_W-1:0] s_axi_awsize;
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [SCH_DATA_W-1:0] s_axi_wdata;
  input wire [SCH_STRB_W-1:0] s_axi_wstrb;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  input wire [SCH_HOST_ID_W-1:0] s_axi_arid;
  input wire [SCH_ADDR_W-1:0] s_axi_araddr;
  input wire [AXLEN_W-1:0] s_axi_arlen;
  input wire [AXSIZE_W-1:0] s_axi_arsize;
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  input wire s_axi_rvalid;
  input wire s_axi_rready;
  input wire s_axi_rlast;
  input wire s_axi_bvalid;
  input wire s_axi_bready;

  input wire [SCH_QUEUES-1:0] sch_reg_fau_queue_busy;
  input wire [SCH_QUEUES*SCH_LINE_W-1:0] sch_reg_q_sqbase;
  input wire [SCH_QUEUES*SCH_LINE_W-1:0] sch_reg_q_cqbase;
  input wire [SCH_QUEUES*SCH_QLOG2_W-1:0] sch_reg_q_sqlog2;
  input wire [SCH_QUEUES*SCH_QLOG2_W-1:0] sch_reg_q_cqlog2;
  input wire [SCH_TABLES-1:0] sch_reg_fau_table_busy;
  input wire [SCH_TABLES*SCH_STASH_BASE_W-1:0] sch_reg_fau_stash_base;
  input wire [SCH_LINE_W-1:0] sch_reg_mov_logbase;

  output reg sch_fau_host_ureq_valid;
  output wire [1:0] sch_fau_host_ureq_src;
  output reg [SCH_FAU_RID_W-1:0] sch_fau_host_ureq_rid;
  output reg [SCH_UOP_W-1:0] sch_fau_host_ureq_op;
  output reg [SCH_LINE_W-1:0] sch_fau_host_ureq_line0;
  output wire [SCH_LINE_W-1:0] sch_fau_host_ureq_line1;
  output wire sch_fau_host_ureq_pair;
  output wire [2:0] sch_fau_host_ureq_off0;
  output wire [2:0] sch_fau_host_ureq_off1;
  output wire sch_fau_host_ureq_wide;
  output wire [SCH_SLOTDATA_W-1:0] sch_fau_host_ureq_opa;
  output wire [SCH_SLOTDATA_W-1:0] sch_fau_host_ureq_opb;
  output reg [SCH_DATA_W-1:0] sch_fau_host_ureq_wdata;
  output reg [SCH_STRB_W-1:0] sch_fau_host_ureq_wstrb;
  output reg sch_fau_host_ureq_full;
  input wire sch_fau_alloc_host_ready;

  input wire sch_fau_host_slot_free;
  input wire [SLOT_W-1:0] sch_fau_host_free_slot;
  output wire sch_fau_host_alloc;
  output wire sch_fau_host_alloc_write;
  output wire sch_fau_host_alloc_good;
  output wire [SCH_HOST_ID_W-1:0] sch_fau_host_alloc_id;
  output wire [AXLEN_W-1:0] sch_fau_host_alloc_len;
  output wire [SCH_HOST_ID_W-1:0] sch_fau_host_ar_head_id;
  output wire [SCH_HOST_ID_W-1:0] sch_fau_host_aw_head_id;
  input wire sch_fau_host_epoch;
  output wire sch_fau_host_alloc_epoch;
  output wire sch_fau_host_req_prior;

  output reg sch_fau_host_err_valid;
  output reg [SCH_ERR_CODE_W-1:0] sch_fau_host_err_code;
  output reg [SCH_ERR_INFO_W-1:0] sch_fau_host_err_info;
  input wire sch_fau_host_err_ready;

  // Hold every ready low until the cycle after reset ends
  reg sch_fau_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_live <= 1'b0;
    end else begin
      sch_fau_live <= 1'b1;
    end
  end

  // Accepted transactions not yet answered
  reg [OPEN_W-1:0] sch_fau_open_count;
  reg sch_fau_open_turn_write;
  wire sch_fau_open_room_one;
  wire sch_fau_open_room_two;
  wire sch_fau_open_room_read;
  wire sch_fau_open_room_write;
  wire sch_fau_open_add_read;
  wire sch_fau_open_add_write;
  wire sch_fau_open_sub_read;
  wire sch_fau_open_sub_write;

  assign sch_fau_open_room_one = (sch_fau_open_count < SLOTS[OPEN_W-1:0]);
  assign sch_fau_open_room_two = (sch_fau_open_count < OPEN_LAST[OPEN_W-1:0]);

  // With one place left, only the channel whose turn it is sees ready
  assign sch_fau_open_room_read = sch_fau_open_room_two |
      (sch_fau_open_room_one & ~sch_fau_open_turn_write);
  assign sch_fau_open_room_write = sch_fau_open_room_two |
      (sch_fau_open_room_one & sch_fau_open_turn_write);

  assign sch_fau_open_add_read = s_axi_arvalid & s_axi_arready;
  assign sch_fau_open_add_write = s_axi_awvalid & s_axi_awready;
  assign sch_fau_open_sub_read = s_axi_rvalid & s_axi_rready & s_axi_rlast;
  assign sch_fau_open_sub_write = s_axi_bvalid & s_axi_bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_open_count <= {OPEN_W{1'b0}};
      sch_fau_open_turn_write <= 1'b0;
    end else begin
      sch_fau_open_count <= sch_fau_open_count + {{(OPEN_W - 1) {1'b0}}, sch_fau_open_add_read} +
          {{(OPEN_W - 1) {1'b0}}, sch_fau_open_add_write} -
          {{(OPEN_W - 1) {1'b0}}, sch_fau_open_sub_read} -
          {{(OPEN_W - 1) {1'b0}}, sch_fau_open_sub_write};

      // Pass the turn to the other channel after a grant, or to the only one waiting
      if (sch_fau_open_add_read) begin
        sch_fau_open_turn_write <= 1'b1;
      end else if (sch_fau_open_add_write) begin
        sch_fau_open_turn_write <= 1'b0;
      end else if (s_axi_awvalid & ~s_axi_arvalid) begin
        sch_fau_open_turn_write <= 1'b1;
      end else if (s_axi_arvalid & ~s_axi_awvalid) begin
        sch_fau_open_turn_write <= 1'b0;
      end
    end
  end

  integer slot;

  // AR queue. An entry is checked against the block-owned regions in the
  // cycle after it is written, and the head waits for that check.
  reg [AQ_W-1:0] sch_fau_ar_mem[0:AQ_DEPTH-1];
  reg [AQ_PTR_W-1:0] sch_fau_ar_wptr;
  reg [AQ_PTR_W-1:0] sch_fau_ar_rptr;
  reg [AQ_COUNT_W-1:0] sch_fau_ar_count;
  reg [AQ_DEPTH-1:0] sch_fau_ar_fresh_slot;
  reg [SCH_LINE_W-1:0] sch_fau_ar_fresh_line;
  reg [AQ_DEPTH-1:0] sch_fau_ar_owned;
  wire sch_fau_ar_push;
  wire [AQ_DEPTH-1:0] sch_fau_ar_push_slot;
  wire sch_fau_ar_pop;
  wire sch_fau_ar_good_in;
  wire [AQ_W-1:0] sch_fau_ar_head;
  wire sch_fau_ar_head_valid;
  wire [SCH_ADDR_W-1:0] sch_fau_ar_head_addr;
  wire [AXLEN_W-1:0] sch_fau_ar_head_len;
  wire sch_fau_ar_head_good;
  wire sch_fau_ar_head_refused;
  wire sch_fau_ar_check_owned;
  wire sch_fau_ar_check_stash;

  assign s_axi_arready = sch_fau_live & (sch_fau_ar_count != AQ_DEPTH[AQ_COUNT_W-1:0]) &
      sch_fau_open_room_read;
  assign sch_fau_ar_push = s_axi_arvalid & s_axi_arready;
  assign sch_fau_ar_push_slot = {AQ_DEPTH{sch_fau_ar_push}} & (AQ_ONE << sch_fau_ar_wptr);
  assign sch_fau_ar_good_in = (s_axi_arlen == {AXLEN_W{1'b0}}) & (s_axi_arsize == AXSIZE_LINE) &
      (s_axi_araddr[LINE_OFFSET_W-1:0] == {LINE_OFFSET_W{1'b0}});
  assign sch_fau_ar_head = sch_fau_ar_mem[sch_fau_ar_rptr];
  assign sch_fau_ar_head_valid = (sch_fau_ar_count != {AQ_COUNT_W{1'b0}}) &
      ~sch_fau_ar_fresh_slot[sch_fau_ar_rptr];
  assign sch_fau_host_ar_head_id = sch_fau_ar_head[AQ_ID_LSB+:SCH_HOST_ID_W];
  assign sch_fau_ar_head_addr = sch_fau_ar_head[AQ_ADDR_LSB+:SCH_ADDR_W];
  assign sch_fau_ar_head_len = sch_fau_ar_head[AQ_LEN_LSB+:AXLEN_W];
  assign sch_fau_ar_head_good = sch_fau_ar_head[AQ_GOOD_BIT];
  assign sch_fau_ar_head_refused = sch_fau_ar_owned[sch_fau_ar_rptr];

  sch_fau_region #(
      .STASH(0)
  ) u_ar_region (
      .sch_fau_region_line   (sch_fau_ar_fresh_line),
      .sch_reg_fau_queue_busy(sch_reg_fau_queue_busy),
      .sch_reg_q_sqbase      (sch_reg_q_sqbase),
      .sch_reg_q_cqbase      (sch_reg_q_cqbase),
      .sch_reg_q_sqlog2      (sch_reg_q_sqlog2),
      .sch_reg_q_cqlog2      (sch_reg_q_cqlog2),
      .sch_reg_fau_table_busy(sch_reg_fau_table_busy),
      .sch_reg_fau_stash_base(sch_reg_fau_stash_base),
      .sch_reg_mov_logbase   (sch_reg_mov_logbase),
      .sch_fau_region_owned  (sch_fau_ar_check_owned),
      .sch_fau_region_stash  (sch_fau_ar_check_stash)
  );

  always @(posedge clk) begin
    if (sch_fau_ar_push) begin
      sch_fau_ar_mem[sch_fau_ar_wptr] <= {
        sch_fau_ar_good_in, s_axi_arlen, s_axi_araddr, s_axi_arid
      };
      sch_fau_ar_fresh_line <= s_axi_araddr[LINE_OFFSET_W+:SCH_LINE_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_ar_wptr <= {AQ_PTR_W{1'b0}};
      sch_fau_ar_rptr <= {AQ_PTR_W{1'b0}};
      sch_fau_ar_count <= {AQ_COUNT_W{1'b0}};
      sch_fau_ar_fresh_slot <= {AQ_DEPTH{1'b0}};
      sch_fau_ar_owned <= {AQ_DEPTH{1'b0}};
    end else begin
      if (sch_fau_ar_push) begin
        sch_fau_ar_wptr <= sch_fau_ar_wptr + 1'b1;
      end
      if (sch_fau_ar_pop) begin
        sch_fau_ar_rptr <= sch_fau_ar_rptr + 1'b1;
      end
      sch_fau_ar_count <= sch_fau_ar_count + {{(AQ_COUNT_W - 1) {1'b0}}, sch_fau_ar_push} -
          {{(AQ_COUNT_W - 1) {1'b0}}, sch_fau_ar_pop};

      // Record the region check of last cycle's entry
      sch_fau_ar_fresh_slot <= sch_fau_ar_push_slot;
      for (slot = 0; slot < AQ_DEPTH; slot = slot + 1) begin
        if (sch_fau_ar_fresh_slot[slot]) begin
          sch_fau_ar_owned[slot] <= sch_fau_ar_check_owned;
        end
      end
    end
  end

  // AW queue, checked as the AR queue, and refused on a stash too
  reg [AQ_W-1:0] sch_fau_aw_mem[0:AQ_DEPTH-1];
  reg [AQ_PTR_W-1:0] sch_fau_aw_wptr;
  reg [AQ_PTR_W-1:0] sch_fau_aw_rptr;
  reg [AQ_COUNT_W-1:0] sch_fau_aw_count;
  reg [AQ_DEPTH-1:0] sch_fau_aw_fresh_slot;
  reg [SCH_LINE_W-1:0] sch_fau_aw_fresh_line;
  reg [AQ_DEPTH-1:0] sch_fau_aw_owned;
  wire sch_fau_aw_push;
  wire [AQ_DEPTH-1:0] sch_fau_aw_push_slot;
  wire sch_fau_aw_pop;
  wire sch_fau_aw_good_in;
  wire [AQ_W-1:0] sch_fau_aw_head;
  wire sch_fau_aw_head_valid;
  wire [SCH_ADDR_W-1:0] sch_fau_aw_head_addr;
  wire [AXLEN_W-1:0] sch_fau_aw_head_len;
  wire sch_fau_aw_head_good;
  wire sch_fau_aw_head_refused;
  wire sch_fau_aw_check_owned;
  wire sch_fau_aw_check_stash;

  assign s_axi_awready = sch_fau_live & (sch_fau_aw_count != AQ_DEPTH[AQ_COUNT_W-1:0]) &
      sch_fau_open_room_write;
  assign sch_fau_aw_push = s_axi_awvalid & s_axi_awready;
  assign sch_fau_aw_push_slot = {AQ_DEPTH{sch_fau_aw_push}} & (AQ_ONE << sch_fau_aw_wptr);
  assign sch_fau_aw_good_in = (s_axi_awlen == {AXLEN_W{1'b0}}) & (s_axi_awsize == AXSIZE_LINE) &
      (s_axi_awaddr[LINE_OFFSET_W-1:0] == {LINE_OFFSET_W{1'b0}});
  assign sch_fau_aw_head = sch_fau_aw_mem[sch_fau_aw_rptr];
  assign sch_fau_aw_head_valid = (sch_fau_aw_count != {AQ_COUNT_W{1'b0}}) &
      ~sch_fau_aw_fresh_slot[sch_fau_aw_rptr];
  assign sch_fau_host_aw_head_id = sch_fau_aw_head[AQ_ID_LSB+:SCH_HOST_ID_W];
  assign sch_fau_aw_head_addr = sch_fau_aw_head[AQ_ADDR_LSB+:SCH_ADDR_W];
  assign sch_fau_aw_head_len = sch_fau_aw_head[AQ_LEN_LSB+:AXLEN_W];
  assign sch_fau_aw_head_good = sch_fau_aw_head[AQ_GOOD_BIT];
  assign sch_fau_aw_head_refused = sch_fau_aw_owned[sch_fau_aw_rptr];

  sch_fau_region #(
      .STASH(1)
  ) u_aw_region (
      .sch_fau_region_line   (sch_fau_aw_fresh_line),
      .sch_reg_fau_queue_busy(sch_reg_fau_queue_busy),
      .sch_reg_q_sqbase      (sch_reg_q_sqbase),
      .sch_reg_q_cqbase      (sch_reg_q_cqbase),
      .sch_reg_q_sqlog2      (sch_reg_q_sqlog2),
      .sch_reg_q_cqlog2      (sch_reg_q_cqlog2),
      .sch_reg_fau_table_busy(sch_reg_fau_table_busy),
      .sch_reg_fau_stash_base(sch_reg_fau_stash_base),
      .sch_reg_mov_logbase   (sch_reg_mov_logbase),
      .sch_fau_region_owned  (sch_fau_aw_check_owned),
      .sch_fau_region_stash  (sch_fau_aw_check_stash)
  );

  always @(posedge clk) begin
    if (sch_fau_aw_push) begin
      sch_fau_aw_mem[sch_fau_aw_wptr] <= {
        sch_fau_aw_good_in, s_axi_awlen, s_axi_awaddr, s_axi_awid
      };
      sch_fau_aw_fresh_line <= s_axi_awaddr[LINE_OFFSET_W+:SCH_LINE_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_aw_wptr <= {AQ_PTR_W{1'b0}};
      sch_fau_aw_rptr <= {AQ_PTR_W{1'b0}};
      sch_fau_aw_count <= {AQ_COUNT_W{1'b0}};
      sch_fau_aw_fresh_slot <= {AQ_DEPTH{1'b0}};
      sch_fau_aw_owned <= {AQ_DEPTH{1'b0}};
    end else begin
      if (sch_fau_aw_push) begin
        sch_fau_aw_wptr <= sch_fau_aw_wptr + 1'b1;
      end
      if (sch_fau_aw_pop) begin
        sch_fau_aw_rptr <= sch_fau_aw_rptr + 1'b1;
      end
      sch_fau_aw_count <= sch_fau_aw_count + {{(AQ_COUNT_W - 1) {1'b0}}, sch_fau_aw_push} -
          {{(AQ_COUNT_W - 1) {1'b0}}, sch_fau_aw_pop};

      // Record the region check of last cycle's entry
      sch_fau_aw_fresh_slot <= sch_fau_aw_push_slot;
      for (slot = 0; slot < AQ_DEPTH; slot = slot + 1) begin
        if (sch_fau_aw_fresh_slot[slot]) begin
          sch_fau_aw_owned[slot] <= sch_fau_aw_check_owned | sch_fau_aw_check_stash;
        end
      end
    end
  end

  // The read side never looks at a stash
  /* verilator lint_off UNUSEDSIGNAL */
  wire sch_fau_unused = sch_fau_ar_check_stash;
  /* verilator lint_on UNUSEDSIGNAL */

  // W queue
  reg [WQ_W-1:0] sch_fau_w_mem[0:1];
  reg sch_fau_w_wptr;
  reg sch_fau_w_rptr;
  reg [WQ_COUNT_W-1:0] sch_fau_w_count;
  wire sch_fau_w_push;
  wire sch_fau_w_pop;
  wire sch_fau_w_head_valid;
  wire [SCH_DATA_W-1:0] sch_fau_w_head_data;
  wire [SCH_STRB_W-1:0] sch_fau_w_head_strb;

  assign s_axi_wready = sch_fau_live & (sch_fau_w_count != 2'd2);
  assign sch_fau_w_push = s_axi_wvalid & s_axi_wready;
  assign sch_fau_w_head_valid = (sch_fau_w_count != {WQ_COUNT_W{1'b0}});
  assign sch_fau_w_head_data = sch_fau_w_mem[sch_fau_w_rptr][WQ_DATA_LSB+:SCH_DATA_W];
  assign sch_fau_w_head_strb = sch_fau_w_mem[sch_fau_w_rptr][WQ_STRB_LSB+:SCH_STRB_W];

  always @(posedge clk) begin
    if (sch_fau_w_push) begin
      sch_fau_w_mem[sch_fau_w_wptr] <= {s_axi_wstrb, s_axi_wdata};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_w_wptr  <= 1'b0;
      sch_fau_w_rptr  <= 1'b0;
      sch_fau_w_count <= {WQ_COUNT_W{1'b0}};
    end else begin
      if (sch_fau_w_push) begin
        sch_fau_w_wptr <= ~sch_fau_w_wptr;
      end
      if (sch_fau_w_pop) begin
        sch_fau_w_rptr <= ~sch_fau_w_rptr;
      end
      sch_fau_w_count <= sch_fau_w_count + {{(WQ_COUNT_W - 1) {1'b0}}, sch_fau_w_push} -
          {{(WQ_COUNT_W - 1) {1'b0}}, sch_fau_w_pop};
    end
  end

  // Drain the W beats of a bad write
  reg [AXLEN_W:0] sch_fau_wdrop_seen;
  wire [AXLEN_W:0] sch_fau_wdrop_beats;
  wire sch_fau_wdrop_pop;
  wire sch_fau_wdrop_done;

  assign sch_fau_wdrop_beats = {1'b0, sch_fau_aw_head_len} + 1'b1;
  assign sch_fau_wdrop_pop = sch_fau_aw_head_valid & ~sch_fau_aw_head_good & sch_fau_w_head_valid &
      (sch_fau_wdrop_seen != sch_fau_wdrop_beats);
  assign sch_fau_wdrop_done = (sch_fau_wdrop_seen == sch_fau_wdrop_beats);

  // Pick one request per cycle for a free slot. A refused transaction waits
  // until the error log can take its record, and a refused store of a good
  // shape still takes its one W beat.
  reg sch_fau_prefer_write;
  wire sch_fau_ureq_free;
  wire sch_fau_ar_head_take;
  wire sch_fau_aw_head_take;
  wire sch_fau_read_cand;
  wire sch_fau_write_cand;
  wire sch_fau_alloc_shape_bad;
  wire [SCH_ADDR_W-1:0] sch_fau_alloc_addr;

  assign sch_fau_ureq_free = ~sch_fau_host_ureq_valid | sch_fau_alloc_host_ready;
  assign sch_fau_ar_head_take = sch_fau_ar_head_good & ~sch_fau_ar_head_refused;
  assign sch_fau_aw_head_take = sch_fau_aw_head_good & ~sch_fau_aw_head_refused;
  assign sch_fau_read_cand = sch_fau_ar_head_valid & (sch_fau_ar_head_take ?
      sch_fau_ureq_free : sch_fau_host_err_ready);
  assign sch_fau_write_cand = sch_fau_aw_head_valid & (sch_fau_aw_head_good ?
      (sch_fau_w_head_valid & (sch_fau_aw_head_refused ? sch_fau_host_err_ready :
       sch_fau_ureq_free)) : (sch_fau_wdrop_done & sch_fau_host_err_ready));
  // Claim epoch of each queued transaction. The queues keep arrival order,
  // so a transaction of the old epoch, if any, is at the head.
  reg [AQ_DEPTH-1:0] sch_fau_ar_epoch;
  reg [AQ_DEPTH-1:0] sch_fau_aw_epoch;
  wire sch_fau_ar_head_epoch;
  wire sch_fau_aw_head_epoch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_ar_epoch <= {AQ_DEPTH{1'b0}};
      sch_fau_aw_epoch <= {AQ_DEPTH{1'b0}};
    end else begin
      if (sch_fau_ar_push) begin
        sch_fau_ar_epoch[sch_fau_ar_wptr] <= sch_fau_host_epoch;
      end
      if (sch_fau_aw_push) begin
        sch_fau_aw_epoch[sch_fau_aw_wptr] <= sch_fau_host_epoch;
      end
    end
  end

  assign sch_fau_ar_head_epoch = sch_fau_ar_epoch[sch_fau_ar_rptr];
  assign sch_fau_aw_head_epoch = sch_fau_aw_epoch[sch_fau_aw_rptr];
  assign sch_fau_host_req_prior = ((sch_fau_ar_count != {AQ_COUNT_W{1'b0}}) &&
      (sch_fau_ar_head_epoch != sch_fau_host_epoch)) ||
      ((sch_fau_aw_count != {AQ_COUNT_W{1'b0}}) && (sch_fau_aw_head_epoch != sch_fau_host_epoch));

  assign sch_fau_host_alloc = sch_fau_host_slot_free & (sch_fau_read_cand | sch_fau_write_cand);
  assign sch_fau_host_alloc_write = sch_fau_write_cand &
      (~sch_fau_read_cand | sch_fau_prefer_write);
  assign sch_fau_host_alloc_good = sch_fau_host_alloc_write ? sch_fau_aw_head_take :
      sch_fau_ar_head_take;
  assign sch_fau_alloc_shape_bad = sch_fau_host_alloc_write ? ~sch_fau_aw_head_good :
      ~sch_fau_ar_head_good;
  assign sch_fau_host_alloc_id = sch_fau_host_alloc_write ? sch_fau_host_aw_head_id :
      sch_fau_host_ar_head_id;
  assign sch_fau_host_alloc_epoch = sch_fau_host_alloc_write ? sch_fau_aw_head_epoch :
      sch_fau_ar_head_epoch;
  assign sch_fau_alloc_addr = sch_fau_host_alloc_write ? sch_fau_aw_head_addr :
      sch_fau_ar_head_addr;
  assign sch_fau_host_alloc_len = (sch_fau_host_alloc_write | ~sch_fau_alloc_shape_bad) ?
      {AXLEN_W{1'b0}} : sch_fau_ar_head_len;

  assign sch_fau_ar_pop = sch_fau_host_alloc & ~sch_fau_host_alloc_write;
  assign sch_fau_aw_pop = sch_fau_host_alloc & sch_fau_host_alloc_write;
  assign sch_fau_w_pop = (sch_fau_aw_pop & sch_fau_aw_head_good) | sch_fau_wdrop_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_prefer_write <= 1'b0;
      sch_fau_wdrop_seen   <= {(AXLEN_W + 1) {1'b0}};
    end else begin
      if (sch_fau_host_alloc) begin
        sch_fau_prefer_write <= ~sch_fau_host_alloc_write;
      end
      if (sch_fau_aw_pop) begin
        sch_fau_wdrop_seen <= {(AXLEN_W + 1) {1'b0}};
      end else if (sch_fau_wdrop_pop) begin
        sch_fau_wdrop_seen <= sch_fau_wdrop_seen + 1'b1;
      end
    end
  end

  // Unified request register
  assign sch_fau_host_ureq_src   = SCH_FAU_SRC_HOST;
  assign sch_fau_host_ureq_line1 = sch_fau_host_ureq_line0;
  assign sch_fau_host_ureq_pair  = 1'b0;
  assign sch_fau_host_ureq_off0  = 3'd0;
  assign sch_fau_host_ureq_off1  = 3'd0;
  assign sch_fau_host_ureq_wide  = 1'b0;
  assign sch_fau_host_ureq_opa   = {SCH_SLOTDATA_W{1'b0}};
  assign sch_fau_host_ureq_opb   = {SCH_SLOTDATA_W{1'b0}};

  wire sch_fau_ureq_load;

  assign sch_fau_ureq_load = sch_fau_host_alloc & sch_fau_host_alloc_good;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_host_ureq_valid <= 1'b0;
    end else if (sch_fau_ureq_load) begin
      sch_fau_host_ureq_valid <= 1'b1;
    end else if (sch_fau_alloc_host_ready) begin
      sch_fau_host_ureq_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (sch_fau_ureq_load) begin
      sch_fau_host_ureq_rid <= {{(SCH_FAU_RID_W - SLOT_W) {1'b0}}, sch_fau_host_free_slot};
      sch_fau_host_ureq_op <= sch_fau_host_alloc_write ? SCH_UOP_WRITE : SCH_UOP_READ;
      sch_fau_host_ureq_line0 <= sch_fau_alloc_addr[SCH_ADDR_W-1:LINE_OFFSET_W];
      sch_fau_host_ureq_wdata <= sch_fau_host_alloc_write ? sch_fau_w_head_data :
          {SCH_DATA_W{1'b0}};
      sch_fau_host_ureq_wstrb <= sch_fau_host_alloc_write ? sch_fau_w_head_strb :
          {SCH_STRB_W{1'b0}};
      sch_fau_host_ureq_full <= sch_fau_host_alloc_write & (&sch_fau_w_head_strb);
    end
  end

  // Log record of a refused transaction
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_host_err_valid <= 1'b0;
      sch_fau_host_err_code  <= SCH_ERR_HOST_BAD_SHAPE;
      sch_fau_host_err_info  <= {SCH_ERR_INFO_W{1'b0}};
    end else begin
      sch_fau_host_err_valid <= sch_fau_host_alloc & ~sch_fau_host_alloc_good;
      if (sch_fau_host_alloc & ~sch_fau_host_alloc_good) begin
        sch_fau_host_err_code <= sch_fau_alloc_shape_bad ? SCH_ERR_HOST_BAD_SHAPE :
            SCH_ERR_HOST_REGION;
        sch_fau_host_err_info <= sch_fau_alloc_addr;
      end
    end
  end

endmodule
