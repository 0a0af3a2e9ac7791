// Host AXI4 slave response side
module sch_fau_host_rsp #(
    parameter integer HOST_SLOTS = 32
) (
    clk,
    rst_n,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_ruser,
    s_axi_rvalid,
    s_axi_rready,
    sch_fau_host_slot_free,
    sch_fau_host_epoch,
    sch_fau_host_alloc_epoch,
    sch_fau_host_rsp_prior,
    sch_fau_host_free_slot,
    sch_fau_host_alloc,
    sch_fau_host_alloc_write,
    sch_fau_host_alloc_good,
    sch_fau_host_alloc_id,
    sch_fau_host_alloc_len,
    sch_fau_host_ar_head_id,
    sch_fau_host_aw_head_id,
    sch_fau_ursp_valid,
    sch_fau_ursp_src,
    sch_fau_ursp_rid,
    sch_fau_ursp_status,
    sch_fau_ursp_data,
    sch_fau_host_ursp_ready
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer SLOTS = HOST_SLOTS;
  localparam integer SLOT_W = $clog2(HOST_SLOTS);
  localparam integer AXLEN_W = 8;
  localparam integer AXRESP_W = 2;

  input wire clk;
  input wire rst_n;

  output reg [SCH_HOST_ID_W-1:0] s_axi_bid;
  output reg [AXRESP_W-1:0] s_axi_bresp;
  output reg s_axi_bvalid;
  input wire s_axi_bready;
  output reg [SCH_HOST_ID_W-1:0] s_axi_rid;
  output wire [SCH_DATA_W-1:0] s_axi_rdata;
  output reg [AXRESP_W-1:0] s_axi_rresp;
  output reg s_axi_rlast;
  output reg s_axi_ruser;
  output reg s_axi_rvalid;
  input wire s_axi_rready;

  output wire sch_fau_host_slot_free;
  input wire sch_fau_host_epoch;
  input wire sch_fau_host_alloc_epoch;
  output wire sch_fau_host_rsp_prior;
  output wire [SLOT_W-1:0] sch_fau_host_free_slot;
  input wire sch_fau_host_alloc;
  input wire sch_fau_host_alloc_write;
  input wire sch_fau_host_alloc_good;
  input wire [SCH_HOST_ID_W-1:0] sch_fau_host_alloc_id;
  input wire [AXLEN_W-1:0] sch_fau_host_alloc_len;
  input wire [SCH_HOST_ID_W-1:0] sch_fau_host_ar_head_id;
  input wire [SCH_HOST_ID_W-1:0] sch_fau_host_aw_head_id;

  input wire sch_fau_ursp_valid;
  input wire [1:0] sch_fau_ursp_src;
  input wire [SCH_FAU_RID_W-1:0] sch_fau_ursp_rid;
  input wire [SCH_FST_W-1:0] sch_fau_ursp_status;
  input wire [SCH_DATA_W-1:0] sch_fau_ursp_data;
  output wire sch_fau_host_ursp_ready;

  // The upper request id bits are zero for this source
  /* verilator lint_off UNUSEDSIGNAL */
  wire sch_fau_unused = ^sch_fau_ursp_rid[SCH_FAU_RID_W-1:SLOT_W];
  /* verilator lint_on UNUSEDSIGNAL */

  integer i;

  // Lowest set bit of a slot vector
  function automatic [SLOT_W-1:0] first_set;
    input [SLOTS-1:0] vector;
    integer k;
    begin
      first_set = {SLOT_W{1'b0}};
      for (k = SLOTS - 1; k >= 0; k = k - 1) begin
        if (vector[k]) first_set = k[SLOT_W-1:0];
      end
    end
  endfunction

  // Round robin pick after the previous grant
  function automatic [SLOT_W-1:0] rr_pick;
    input [SLOTS-1:0] vector;
    input [SLOT_W-1:0] last;
    reg [SLOTS-1:0] upper;
    integer k;
    begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        upper[k] = vector[k] & (k > last);
      end
      rr_pick = (|upper) ? first_set(upper) : first_set(vector);
    end
  endfunction

  // Hold the response ready low until the cycle after reset ends
  reg sch_fau_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_live <= 1'b0;
    end else begin
      sch_fau_live <= 1'b1;
    end
  end

  // Response slot state
  reg [SLOTS-1:0] sch_fau_slot_busy;
  reg [SLOTS-1:0] sch_fau_slot_done;
  reg [SLOTS-1:0] sch_fau_slot_write;
  reg [SLOTS-1:0] sch_fau_slot_zero;
  reg [SLOTS-1:0] sch_fau_slot_poison;
  reg [SLOTS-1:0] sch_fau_slot_epoch;
  reg [AXRESP_W-1:0] sch_fau_slot_resp[0:SLOTS-1];
  reg [SCH_HOST_ID_W-1:0] sch_fau_slot_id[0:SLOTS-1];
  reg [AXLEN_W-1:0] sch_fau_slot_len[0:SLOTS-1];
  reg [SLOTS*SLOTS-1:0] sch_fau_slot_older;

  // Free slot for the next transaction
  assign sch_fau_host_slot_free = ~&sch_fau_slot_busy;
  assign sch_fau_host_free_slot = first_set(~sch_fau_slot_busy);

  // Mark older pending responses of the same ID and direction
  // Each slot keeps a mask of the older slots it waits for, not their count,
  // because a count put a population count of every slot on the path from
  // the address queue head to the slot table. A returning slot clears its
  // bit in every mask.
  reg [SLOTS-1:0] sch_fau_same_ar;
  reg [SLOTS-1:0] sch_fau_same_aw;
  reg sch_fau_ret_r_valid;
  reg [SLOT_W-1:0] sch_fau_ret_r_slot;
  reg sch_fau_ret_b_valid;
  reg [SLOT_W-1:0] sch_fau_ret_b_slot;
  reg [SLOTS-1:0] sch_fau_ret_onehot;
  wire [SLOTS-1:0] sch_fau_older_ar;
  wire [SLOTS-1:0] sch_fau_older_aw;

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      sch_fau_same_ar[i] = sch_fau_slot_busy[i] & ~sch_fau_slot_write[i] &
          (sch_fau_slot_id[i] == sch_fau_host_ar_head_id);
      sch_fau_same_aw[i] = sch_fau_slot_busy[i] & sch_fau_slot_write[i] &
          (sch_fau_slot_id[i] == sch_fau_host_aw_head_id);
      sch_fau_ret_onehot[i] = (sch_fau_ret_r_valid & (sch_fau_ret_r_slot == i[SLOT_W-1:0])) |
          (sch_fau_ret_b_valid & (sch_fau_ret_b_slot == i[SLOT_W-1:0]));
    end
  end

  assign sch_fau_older_ar = sch_fau_same_ar & ~sch_fau_ret_onehot;
  assign sch_fau_older_aw = sch_fau_same_aw & ~sch_fau_ret_onehot;

  // Response intake
  wire sch_fau_rsp_take;
  wire [SLOT_W-1:0] sch_fau_rsp_slot;
  wire sch_fau_rsp_write;
  reg [AXRESP_W-1:0] sch_fau_rsp_resp;
  reg sch_fau_rsp_poison;

  assign sch_fau_host_ursp_ready = sch_fau_live;
  assign sch_fau_rsp_take = sch_fau_ursp_valid & sch_fau_live & (sch_fau_ursp_src == SCH_FAU_SRC_HOST);
  assign sch_fau_rsp_slot = sch_fau_ursp_rid[SLOT_W-1:0];
  assign sch_fau_rsp_write = sch_fau_slot_write[sch_fau_rsp_slot];

  // Report poison on a read in RUSER with OKAY, because a B channel has no poison bit
  always @(*) begin
    sch_fau_rsp_poison = 1'b0;
    case (sch_fau_ursp_status)
      SCH_FST_OK: sch_fau_rsp_resp = SCH_AXI_OKAY;
      SCH_FST_POISONED: begin
        sch_fau_rsp_resp   = sch_fau_rsp_write ? SCH_AXI_SLVERR : SCH_AXI_OKAY;
        sch_fau_rsp_poison = ~sch_fau_rsp_write;
      end
      default: sch_fau_rsp_resp = SCH_AXI_SLVERR;
    endcase
  end

  // Read data store
  wire sch_fau_data_ren;
  wire [SLOT_W-1:0] sch_fau_data_raddr;
  wire [SCH_DATA_W-1:0] sch_fau_data_rdata;

  sch_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(SCH_DATA_W)
  ) u_rdata (
      .clk  (clk),
      .ren  (sch_fau_data_ren),
      .raddr(sch_fau_data_raddr),
      .rdata(sch_fau_data_rdata),
      .wen  (sch_fau_rsp_take & ~sch_fau_rsp_write),
      .waddr(sch_fau_rsp_slot),
      .wdata(sch_fau_ursp_data)
  );

  // Read response selection
  reg [SLOT_W-1:0] sch_fau_r_last_grant;
  reg sch_fau_r_burst;
  reg [SLOT_W-1:0] sch_fau_r_burst_slot;
  reg [AXLEN_W-1:0] sch_fau_r_burst_left;
  reg sch_fau_r_zero;
  reg sch_fau_r_epoch;
  reg [SLOTS-1:0] sch_fau_r_ready_now;
  reg [SLOTS-1:0] sch_fau_r_ready_q;
  reg [SLOTS-1:0] sch_fau_r_gone;
  wire [SLOTS-1:0] sch_fau_r_ready_vec;
  wire sch_fau_r_load;
  wire sch_fau_r_pick;
  wire [SLOT_W-1:0] sch_fau_r_slot;
  wire sch_fau_r_final;

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      sch_fau_r_ready_now[i] = sch_fau_slot_busy[i] & sch_fau_slot_done[i] &
          ~sch_fau_slot_write[i] & ~|sch_fau_slot_older[i*SLOTS+:SLOTS];
    end
  end

  // Pick from last cycle's ready slots to keep the slot table off the pick
  // path. The slot whose last beat was picked last cycle is still in that
  // vector, so it is masked.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_r_ready_q <= {SLOTS{1'b0}};
      sch_fau_r_gone <= {SLOTS{1'b0}};
    end else begin
      sch_fau_r_ready_q <= sch_fau_r_ready_now;
      sch_fau_r_gone <= (sch_fau_r_pick & sch_fau_r_final) ?
          ({{(SLOTS - 1) {1'b0}}, 1'b1} << sch_fau_r_slot) : {SLOTS{1'b0}};
    end
  end

  assign sch_fau_r_ready_vec = sch_fau_r_ready_q & ~sch_fau_r_gone;

  assign sch_fau_r_load = ~s_axi_rvalid | s_axi_rready;
  assign sch_fau_r_pick = sch_fau_r_load & (sch_fau_r_burst | (|sch_fau_r_ready_vec));
  assign sch_fau_r_slot = sch_fau_r_burst ? sch_fau_r_burst_slot : rr_pick(
      sch_fau_r_ready_vec, sch_fau_r_last_grant
  );
  assign sch_fau_r_final = sch_fau_r_burst ? (sch_fau_r_burst_left == 8'd1) :
      (sch_fau_slot_len[sch_fau_r_slot] == {AXLEN_W{1'b0}});
  assign sch_fau_data_ren = sch_fau_r_pick;
  assign sch_fau_data_raddr = sch_fau_r_slot;
  assign s_axi_rdata = sch_fau_r_zero ? {SCH_DATA_W{1'b0}} : sch_fau_data_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axi_rvalid <= 1'b0;
      s_axi_rid <= {SCH_HOST_ID_W{1'b0}};
      s_axi_rresp <= SCH_AXI_OKAY;
      s_axi_rlast <= 1'b0;
      s_axi_ruser <= 1'b0;
      sch_fau_r_zero <= 1'b0;
      sch_fau_r_last_grant <= {SLOT_W{1'b0}};
      sch_fau_r_burst <= 1'b0;
      sch_fau_r_burst_slot <= {SLOT_W{1'b0}};
      sch_fau_r_burst_left <= {AXLEN_W{1'b0}};
      sch_fau_ret_r_valid <= 1'b0;
      sch_fau_ret_r_slot <= {SLOT_W{1'b0}};
      sch_fau_r_epoch <= 1'b0;
    end else begin
      sch_fau_ret_r_valid <= sch_fau_r_pick & sch_fau_r_final;
      if (sch_fau_r_pick) begin
        s_axi_rvalid <= 1'b1;
        s_axi_rid <= sch_fau_slot_id[sch_fau_r_slot];
        s_axi_rresp <= sch_fau_slot_resp[sch_fau_r_slot];
        s_axi_rlast <= sch_fau_r_final;
        s_axi_ruser <= sch_fau_slot_poison[sch_fau_r_slot];
        sch_fau_r_zero <= sch_fau_slot_zero[sch_fau_r_slot];
        sch_fau_ret_r_slot <= sch_fau_r_slot;
        sch_fau_r_epoch <= sch_fau_slot_epoch[sch_fau_r_slot];
        if (!sch_fau_r_burst) begin
          sch_fau_r_last_grant <= sch_fau_r_slot;
        end
        if (sch_fau_r_final) begin
          sch_fau_r_burst <= 1'b0;
        end else if (sch_fau_r_burst) begin
          sch_fau_r_burst_left <= sch_fau_r_burst_left - 1'b1;
        end else begin
          sch_fau_r_burst <= 1'b1;
          sch_fau_r_burst_slot <= sch_fau_r_slot;
          sch_fau_r_burst_left <= sch_fau_slot_len[sch_fau_r_slot];
        end
      end else if (s_axi_rready) begin
        s_axi_rvalid <= 1'b0;
      end
    end
  end

  // Write response selection
  reg [SLOT_W-1:0] sch_fau_b_last_grant;
  reg sch_fau_b_epoch;
  reg [SLOTS-1:0] sch_fau_b_ready_now;
  reg [SLOTS-1:0] sch_fau_b_ready_q;
  reg [SLOTS-1:0] sch_fau_b_gone;
  wire [SLOTS-1:0] sch_fau_b_ready_vec;
  wire sch_fau_b_pick;
  wire [SLOT_W-1:0] sch_fau_b_slot;

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      sch_fau_b_ready_now[i] = sch_fau_slot_busy[i] & sch_fau_slot_done[i] &
          sch_fau_slot_write[i] & ~|sch_fau_slot_older[i*SLOTS+:SLOTS];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_b_ready_q <= {SLOTS{1'b0}};
      sch_fau_b_gone <= {SLOTS{1'b0}};
    end else begin
      sch_fau_b_ready_q <= sch_fau_b_ready_now;
      sch_fau_b_gone <= sch_fau_b_pick ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << sch_fau_b_slot) :
          {SLOTS{1'b0}};
    end
  end

  assign sch_fau_b_ready_vec = sch_fau_b_ready_q & ~sch_fau_b_gone;

  assign sch_fau_b_pick = (~s_axi_bvalid | s_axi_bready) & (|sch_fau_b_ready_vec);
  assign sch_fau_b_slot = rr_pick(sch_fau_b_ready_vec, sch_fau_b_last_grant);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axi_bvalid <= 1'b0;
      s_axi_bid <= {SCH_HOST_ID_W{1'b0}};
      s_axi_bresp <= SCH_AXI_OKAY;
      sch_fau_b_last_grant <= {SLOT_W{1'b0}};
      sch_fau_ret_b_valid <= 1'b0;
      sch_fau_ret_b_slot <= {SLOT_W{1'b0}};
      sch_fau_b_epoch <= 1'b0;
    end else begin
      sch_fau_ret_b_valid <= sch_fau_b_pick;
      if (sch_fau_b_pick) begin
        s_axi_bvalid <= 1'b1;
        s_axi_bid <= sch_fau_slot_id[sch_fau_b_slot];
        s_axi_bresp <= sch_fau_slot_resp[sch_fau_b_slot];
        sch_fau_b_last_grant <= sch_fau_b_slot;
        sch_fau_ret_b_slot <= sch_fau_b_slot;
        sch_fau_b_epoch <= sch_fau_slot_epoch[sch_fau_b_slot];
      end else if (s_axi_bready) begin
        s_axi_bvalid <= 1'b0;
      end
    end
  end

  // Record the ID of a new slot. Every read of an ID is gated by its busy flag.
  always @(posedge clk) begin
    if (sch_fau_host_alloc) begin
      sch_fau_slot_id[sch_fau_host_free_slot] <= sch_fau_host_alloc_id;
    end
  end

  // Slot table update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_slot_busy   <= {SLOTS{1'b0}};
      sch_fau_slot_done   <= {SLOTS{1'b0}};
      sch_fau_slot_write  <= {SLOTS{1'b0}};
      sch_fau_slot_zero   <= {SLOTS{1'b0}};
      sch_fau_slot_poison <= {SLOTS{1'b0}};
      sch_fau_slot_older  <= {(SLOTS * SLOTS) {1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        sch_fau_slot_resp[i] <= SCH_AXI_OKAY;
        sch_fau_slot_len[i]  <= {AXLEN_W{1'b0}};
      end
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        sch_fau_slot_older[i*SLOTS+:SLOTS] <= sch_fau_slot_older[i*SLOTS+:SLOTS] &
            ~sch_fau_ret_onehot;
      end

      // Retire the slots sent last cycle
      if (sch_fau_ret_r_valid) begin
        sch_fau_slot_busy[sch_fau_ret_r_slot] <= 1'b0;
      end
      if (sch_fau_ret_b_valid) begin
        sch_fau_slot_busy[sch_fau_ret_b_slot] <= 1'b0;
      end

      // Take a slot out of selection once its last beat is picked
      if (sch_fau_r_pick & sch_fau_r_final) begin
        sch_fau_slot_done[sch_fau_r_slot] <= 1'b0;
      end
      if (sch_fau_b_pick) begin
        sch_fau_slot_done[sch_fau_b_slot] <= 1'b0;
      end

      // Record the response
      if (sch_fau_rsp_take) begin
        sch_fau_slot_done[sch_fau_rsp_slot]   <= 1'b1;
        sch_fau_slot_resp[sch_fau_rsp_slot]   <= sch_fau_rsp_resp;
        sch_fau_slot_poison[sch_fau_rsp_slot] <= sch_fau_rsp_poison;
      end

      // Allocate the new slot
      if (sch_fau_host_alloc) begin
        sch_fau_slot_busy[sch_fau_host_free_slot] <= 1'b1;
        sch_fau_slot_done[sch_fau_host_free_slot] <= ~sch_fau_host_alloc_good;
        sch_fau_slot_write[sch_fau_host_free_slot] <= sch_fau_host_alloc_write;
        sch_fau_slot_zero[sch_fau_host_free_slot] <= ~sch_fau_host_alloc_good;
        sch_fau_slot_poison[sch_fau_host_free_slot] <= 1'b0;
        sch_fau_slot_resp[sch_fau_host_free_slot] <= sch_fau_host_alloc_good ? SCH_AXI_OKAY : SCH_AXI_SLVERR;
        sch_fau_slot_len[sch_fau_host_free_slot] <= sch_fau_host_alloc_len;
        sch_fau_slot_older[sch_fau_host_free_slot*SLOTS+:SLOTS] <= sch_fau_host_alloc_write ?
            sch_fau_older_aw : sch_fau_older_ar;
      end
    end
  end

  // Write the claim epoch of a new slot one cycle late, to keep it off the
  // slot allocation path. The slot cannot be picked before the write lands,
  // and the epoch held for the write counts as open meanwhile.
  reg sch_fau_epoch_write;
  reg [SLOT_W-1:0] sch_fau_epoch_slot;
  reg sch_fau_epoch_value;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_epoch_write <= 1'b0;
      sch_fau_epoch_slot  <= {SLOT_W{1'b0}};
      sch_fau_epoch_value <= 1'b0;
      sch_fau_slot_epoch  <= {SLOTS{1'b0}};
    end else begin
      sch_fau_epoch_write <= sch_fau_host_alloc;
      sch_fau_epoch_slot  <= sch_fau_host_free_slot;
      sch_fau_epoch_value <= sch_fau_host_alloc_epoch;
      if (sch_fau_epoch_write) begin
        sch_fau_slot_epoch[sch_fau_epoch_slot] <= sch_fau_epoch_value;
      end
    end
  end

  // A transaction of the old claim epoch holds a slot or the response
  // register. The slot retires when its last beat is picked, so the beat
  // itself is followed until the host takes it.
  assign sch_fau_host_rsp_prior = (|(sch_fau_slot_busy & (sch_fau_slot_epoch ^
      {SLOTS{sch_fau_host_epoch}}) & ~({{(SLOTS - 1) {1'b0}}, sch_fau_epoch_write} <<
      sch_fau_epoch_slot))) || (sch_fau_epoch_write && (sch_fau_epoch_value != sch_fau_host_epoch)) ||
      (s_axi_rvalid && (sch_fau_r_epoch != sch_fau_host_epoch)) ||
      (s_axi_bvalid && (sch_fau_b_epoch != sch_fau_host_epoch));

endmodule
