// Search read landing and bucket hash requests
module sch_bfs_land (
    clk,
    rst_n,
    sch_fau_bfs_rsp_valid,
    sch_bfs_fau_rsp_ready,
    sch_fau_bfs_rsp_tag,
    sch_fau_bfs_rsp_status,
    sch_fau_bfs_rsp_data,
    sch_bfs_info_wen,
    sch_bfs_info_land,
    sch_bfs_info_search,
    sch_bfs_info_ref,
    sch_bfs_info_bucket,
    sch_bfs_mode_all,
    sch_bfs_log2_all,
    sch_bfs_seed1_all,
    sch_bfs_seed2_all,
    sch_bfs_kick_all,
    sch_bfs_depth_all,
    sch_bfs_found_all,
    sch_bfs_look_valid,
    sch_bfs_look_land,
    sch_bfs_look_search,
    sch_bfs_look_done,
    sch_bfs_look_hit,
    sch_bfs_look_ref,
    sch_bfs_look_bucket,
    sch_bfs_look_slot,
    sch_bfs_hash_req_valid,
    sch_hash_bfs_req_ready,
    sch_bfs_hash_req_tag,
    sch_bfs_hash_req_mode,
    sch_bfs_hash_req_log2,
    sch_bfs_hash_req_seed1,
    sch_bfs_hash_req_seed2,
    sch_bfs_hash_req_bucket,
    sch_bfs_hash_req_line,
    sch_bfs_hq_push,
    sch_bfs_hq_data,
    sch_bfs_ready_count
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_regs.vh"
  `include "sch_bfs_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire sch_fau_bfs_rsp_valid;
  output wire sch_bfs_fau_rsp_ready;
  input wire [SCH_BFS_LAND_W-1:0] sch_fau_bfs_rsp_tag;
  input wire [SCH_FST_W-1:0] sch_fau_bfs_rsp_status;
  input wire [SCH_DATA_W-1:0] sch_fau_bfs_rsp_data;
  input wire sch_bfs_info_wen;
  input wire [SCH_BFS_LAND_W-1:0] sch_bfs_info_land;
  input wire [SCH_BFS_SEARCH_W-1:0] sch_bfs_info_search;
  input wire [SCH_BFS_REF_W-1:0] sch_bfs_info_ref;
  input wire [SCH_BUCKET_W-1:0] sch_bfs_info_bucket;
  input wire [SCH_BFS_SEARCHES-1:0] sch_bfs_mode_all;
  input wire [SCH_BFS_SEARCHES * SCH_DESC_LOG2_W-1:0] sch_bfs_log2_all;
  input wire [SCH_BFS_SEARCHES * SCH_HASH_W-1:0] sch_bfs_seed1_all;
  input wire [SCH_BFS_SEARCHES * SCH_HASH_W-1:0] sch_bfs_seed2_all;
  input wire [SCH_BFS_SEARCHES * SCH_DESC_KICK_W-1:0] sch_bfs_kick_all;
  input wire [SCH_BFS_SEARCHES * SCH_BFS_DEPTH_W-1:0] sch_bfs_depth_all;
  input wire [SCH_BFS_SEARCHES-1:0] sch_bfs_found_all;
  output wire sch_bfs_look_valid;
  output wire [SCH_BFS_LAND_W-1:0] sch_bfs_look_land;
  output wire [SCH_BFS_SEARCH_W-1:0] sch_bfs_look_search;
  output wire sch_bfs_look_done;
  output wire sch_bfs_look_hit;
  output wire [SCH_BFS_REF_W-1:0] sch_bfs_look_ref;
  output wire [SCH_BUCKET_W-1:0] sch_bfs_look_bucket;
  output wire [SCH_SLOT_IDX_W-1:0] sch_bfs_look_slot;
  output reg sch_bfs_hash_req_valid;
  input wire sch_hash_bfs_req_ready;
  output reg [SCH_HASH_REQ_TAG_W-1:0] sch_bfs_hash_req_tag;
  output reg sch_bfs_hash_req_mode;
  output reg [SCH_DESC_LOG2_W-1:0] sch_bfs_hash_req_log2;
  output reg [SCH_HASH_W-1:0] sch_bfs_hash_req_seed1;
  output reg [SCH_HASH_W-1:0] sch_bfs_hash_req_seed2;
  output reg [SCH_BUCKET_W-1:0] sch_bfs_hash_req_bucket;
  output reg [SCH_DATA_W-1:0] sch_bfs_hash_req_line;
  output wire sch_bfs_hq_push;
  output wire [SCH_BFS_HQ_W-1:0] sch_bfs_hq_data;
  output wire [SCH_BFS_READY_COUNT_W-1:0] sch_bfs_ready_count;

  // Track reset release
  reg sch_bfs_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_bfs_live <= 1'b0;
    end else begin
      sch_bfs_live <= 1'b1;
    end
  end

  // Keep the response ready high, because every read owns its landing entry
  assign sch_bfs_fau_rsp_ready = sch_bfs_live;

  wire sch_bfs_rsp_fire = sch_fau_bfs_rsp_valid && sch_bfs_fau_rsp_ready;

  // Store landed data and status
  wire [SCH_BFS_LAND_W-1:0] sch_bfs_ready_head;
  wire sch_bfs_p0_go;
  wire [SCH_BFS_LAND_DATA_W-1:0] sch_bfs_land_rdata;

  sch_ram_1r1w #(
      .DEPTH(SCH_BFS_LANDS),
      .WIDTH(SCH_BFS_LAND_DATA_W)
  ) u_land (
      .clk  (clk),
      .ren  (sch_bfs_p0_go),
      .raddr(sch_bfs_ready_head),
      .rdata(sch_bfs_land_rdata),
      .wen  (sch_bfs_rsp_fire),
      .waddr(sch_fau_bfs_rsp_tag),
      .wdata({sch_fau_bfs_rsp_status, sch_fau_bfs_rsp_data})
  );

  // Queue landed entries in arrival order
  // The head entry waits in a register of its own, so the owner fields below
  // are read through one select from a register, not behind the queue's read
  // pointer. A landing goes straight to the head register when that is free
  // and the queue is empty, which keeps the queue's own latency.
  wire sch_bfs_queue_valid;
  wire sch_bfs_queue_full;
  wire [SCH_BFS_LAND_W-1:0] sch_bfs_queue_head;
  wire [SCH_BFS_LAND_W:0] sch_bfs_queue_count;
  reg sch_bfs_ready_valid;
  reg [SCH_BFS_LAND_W-1:0] sch_bfs_ready_head_q;
  wire sch_bfs_head_open = !sch_bfs_ready_valid || sch_bfs_p0_go;
  wire sch_bfs_queue_pop = sch_bfs_head_open && sch_bfs_queue_valid;
  wire sch_bfs_head_bypass = sch_bfs_head_open && !sch_bfs_queue_valid && sch_bfs_rsp_fire;

  assign sch_bfs_ready_head = sch_bfs_ready_head_q;

  // The queue is as deep as the landing store. It fills while an expansion
  // waits for the hash unit and reads keep landing, and every entry in flight
  // can land in that time.
  sch_fifo #(
      .WIDTH(SCH_BFS_LAND_W),
      .DEPTH(SCH_BFS_LANDS)
  ) u_ready (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (sch_bfs_rsp_fire && !sch_bfs_head_bypass),
      .push_data (sch_fau_bfs_rsp_tag),
      .pop       (sch_bfs_queue_pop),
      .head_valid(sch_bfs_queue_valid),
      .head_data (sch_bfs_queue_head),
      .full      (sch_bfs_queue_full),
      .count     (sch_bfs_queue_count)
  );

  // Refill the head register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_bfs_ready_valid <= 1'b0;
    end else if (sch_bfs_head_open) begin
      sch_bfs_ready_valid <= sch_bfs_queue_valid || sch_bfs_rsp_fire;
    end
  end

  always @(posedge clk) begin
    if (sch_bfs_queue_pop) begin
      sch_bfs_ready_head_q <= sch_bfs_queue_head;
    end else if (sch_bfs_head_bypass) begin
      sch_bfs_ready_head_q <= sch_fau_bfs_rsp_tag;
    end
  end

  assign sch_bfs_ready_count = sch_bfs_queue_count + {{SCH_BFS_LAND_W{1'b0}}, sch_bfs_ready_valid};

  // Every read owns its entry, so the queue cannot be full at a push
  wire sch_bfs_ready_unused = sch_bfs_queue_full;

  // Record the owner of each entry
  reg [SCH_BFS_SEARCH_W-1:0] sch_bfs_info_search_mem[0:SCH_BFS_LANDS-1];
  reg [   SCH_BFS_REF_W-1:0] sch_bfs_info_ref_mem   [0:SCH_BFS_LANDS-1];
  reg [    SCH_BUCKET_W-1:0] sch_bfs_info_bucket_mem[0:SCH_BFS_LANDS-1];

  always @(posedge clk) begin
    if (sch_bfs_info_wen) begin
      sch_bfs_info_search_mem[sch_bfs_info_land] <= sch_bfs_info_search;
      sch_bfs_info_ref_mem[sch_bfs_info_land]    <= sch_bfs_info_ref;
      sch_bfs_info_bucket_mem[sch_bfs_info_land] <= sch_bfs_info_bucket;
    end
  end

  // Look at one landed entry per cycle
  reg                            sch_bfs_p1_valid;
  reg                            sch_bfs_p1_fresh;
  reg  [     SCH_BFS_LAND_W-1:0] sch_bfs_p1_land;
  reg  [   SCH_BFS_SEARCH_W-1:0] sch_bfs_p1_search;
  reg  [      SCH_BFS_REF_W-1:0] sch_bfs_p1_ref;
  reg  [       SCH_BUCKET_W-1:0] sch_bfs_p1_bucket;
  reg  [SCH_BFS_LAND_DATA_W-1:0] sch_bfs_p1_hold;
  wire                           sch_bfs_p1_go;

  assign sch_bfs_p0_go = sch_bfs_ready_valid && (!sch_bfs_p1_valid || sch_bfs_p1_go);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_bfs_p1_valid <= 1'b0;
      sch_bfs_p1_fresh <= 1'b0;
    end else begin
      sch_bfs_p1_fresh <= sch_bfs_p0_go;
      if (sch_bfs_p0_go) begin
        sch_bfs_p1_valid <= 1'b1;
      end else if (sch_bfs_p1_go) begin
        sch_bfs_p1_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (sch_bfs_p0_go) begin
      sch_bfs_p1_land   <= sch_bfs_ready_head;
      sch_bfs_p1_search <= sch_bfs_info_search_mem[sch_bfs_ready_head];
      sch_bfs_p1_ref    <= sch_bfs_info_ref_mem[sch_bfs_ready_head];
      sch_bfs_p1_bucket <= sch_bfs_info_bucket_mem[sch_bfs_ready_head];
    end
  end

  // Capture the line on a stall, because the RAM output is not held
  wire [SCH_BFS_LAND_DATA_W-1:0] sch_bfs_p1_data = sch_bfs_p1_fresh ? sch_bfs_land_rdata :
      sch_bfs_p1_hold;

  always @(posedge clk) begin
    if (sch_bfs_p1_fresh) begin
      sch_bfs_p1_hold <= sch_bfs_land_rdata;
    end
  end

  // Find the first empty slot
  wire [SCH_DATA_W-1:0] sch_bfs_p1_line = sch_bfs_p1_data[SCH_DATA_W-1:0];
  wire [SCH_FST_W-1:0] sch_bfs_p1_status = sch_bfs_p1_data[SCH_DATA_W+:SCH_FST_W];
  wire sch_bfs_p1_mode = sch_bfs_mode_all[sch_bfs_p1_search];
  reg [SCH_PTR_SLOTS-1:0] sch_bfs_p1_empty;
  reg [SCH_SLOT_IDX_W-1:0] sch_bfs_p1_slot;
  integer slot;

  always @* begin
    sch_bfs_p1_empty = {SCH_PTR_SLOTS{1'b0}};
    for (slot = 0; slot < SCH_PTR_SLOTS; slot = slot + 1) begin
      if (sch_bfs_p1_mode == SCH_MODE_POINTER) begin
        sch_bfs_p1_empty[slot] = (sch_bfs_p1_line[SCH_PTR_SLOT_W*slot+:SCH_PTR_W] == 48'd0);
      end else if (slot < SCH_INL_SLOTS) begin
        sch_bfs_p1_empty[slot] = (sch_bfs_p1_line[SCH_INL_SLOT_W*slot+:64] == 64'd0);
      end
    end
  end

  always @* begin
    sch_bfs_p1_slot = {SCH_SLOT_IDX_W{1'b0}};
    for (slot = SCH_PTR_SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (sch_bfs_p1_empty[slot]) begin
        sch_bfs_p1_slot = slot[SCH_SLOT_IDX_W-1:0];
      end
    end
  end

  // Decide between ending, expanding and dropping
  wire sch_bfs_p1_ok = (sch_bfs_p1_status == SCH_FST_OK);
  wire sch_bfs_p1_hit = sch_bfs_p1_ok && (sch_bfs_p1_empty != {SCH_PTR_SLOTS{1'b0}});
  wire [SCH_BFS_DEPTH_W-1:0] sch_bfs_p1_depth =
      sch_bfs_depth_all[sch_bfs_p1_search*SCH_BFS_DEPTH_W+:SCH_BFS_DEPTH_W];
  wire [SCH_BFS_DEPTH_W-1:0] sch_bfs_p1_kick =
      sch_bfs_kick_all[sch_bfs_p1_search*SCH_BFS_DEPTH_W+:SCH_BFS_DEPTH_W];
  wire sch_bfs_p1_expand = sch_bfs_p1_ok && !sch_bfs_p1_hit &&
      !sch_bfs_found_all[sch_bfs_p1_search] && (sch_bfs_p1_depth < sch_bfs_p1_kick);
  wire sch_bfs_hash_fire = sch_bfs_hash_req_valid && sch_hash_bfs_req_ready;

  assign sch_bfs_p1_go = sch_bfs_p1_valid &&
      (!sch_bfs_p1_expand || !sch_bfs_hash_req_valid || sch_hash_bfs_req_ready);

  assign sch_bfs_look_valid = sch_bfs_p1_go;
  assign sch_bfs_look_land = sch_bfs_p1_land;
  assign sch_bfs_look_search = sch_bfs_p1_search;
  assign sch_bfs_look_done = !sch_bfs_p1_expand;
  assign sch_bfs_look_hit = sch_bfs_p1_hit;
  assign sch_bfs_look_ref = sch_bfs_p1_ref;
  assign sch_bfs_look_bucket = sch_bfs_p1_bucket;
  assign sch_bfs_look_slot = sch_bfs_p1_slot;

  // Load the hash request
  reg  [SCH_BFS_SEARCH_W-1:0] sch_bfs_hreq_search;
  reg  [   SCH_BFS_REF_W-1:0] sch_bfs_hreq_ref;
  reg  [                 7:0] sch_bfs_hash_seq;
  wire                        sch_bfs_hreq_load = sch_bfs_p1_go && sch_bfs_p1_expand;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_bfs_hash_req_valid <= 1'b0;
      sch_bfs_hash_seq <= 8'd0;
    end else begin
      if (sch_bfs_hreq_load) begin
        sch_bfs_hash_req_valid <= 1'b1;
        sch_bfs_hash_seq <= sch_bfs_hash_seq + 8'd1;
      end else if (sch_bfs_hash_fire) begin
        sch_bfs_hash_req_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (sch_bfs_hreq_load) begin
      sch_bfs_hash_req_tag <= sch_bfs_hash_seq;
      sch_bfs_hash_req_mode <= sch_bfs_p1_mode;
      sch_bfs_hash_req_log2 <= sch_bfs_log2_all[sch_bfs_p1_search*5+:5];
      sch_bfs_hash_req_seed1 <= sch_bfs_seed1_all[sch_bfs_p1_search*32+:32];
      sch_bfs_hash_req_seed2 <= sch_bfs_seed2_all[sch_bfs_p1_search*32+:32];
      sch_bfs_hash_req_bucket <= sch_bfs_p1_bucket;
      sch_bfs_hash_req_line <= sch_bfs_p1_line;
      sch_bfs_hreq_search <= sch_bfs_p1_search;
      sch_bfs_hreq_ref <= sch_bfs_p1_ref;
    end
  end

  // Hand the accepted request to the child stage, in hash order
  assign sch_bfs_hq_push = sch_bfs_hash_fire;
  assign sch_bfs_hq_data = {
    sch_bfs_hash_req_tag, sch_bfs_hash_req_mode, sch_bfs_hreq_search, sch_bfs_hreq_ref
  };

endmodule
