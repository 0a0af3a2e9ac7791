// Same-key CAM with chains and move locks
module sch_ctx_cam (
    clk,
    rst_n,

    sch_ctx_insert_valid,
    sch_ctx_insert_ctx,
    sch_ctx_insert_table,
    sch_ctx_insert_bucket1,
    sch_ctx_insert_bucket2,
    sch_ctx_insert_tag,

    sch_mov_ctx_lock_valid,
    sch_ctx_mov_lock_ready,
    sch_mov_ctx_lock_mslot,
    sch_mov_ctx_lock_table,
    sch_mov_ctx_lock_bucket,
    sch_mov_ctx_lock_tag,

    sch_ctx_mov_lock_valid,
    sch_ctx_mov_lock_mslot,
    sch_ctx_mov_lock_granted,
    sch_ctx_lock_held,

    sch_mov_ctx_unlock_valid,
    sch_mov_ctx_unlock_mslot,

    sch_ctx_remove_valid,
    sch_ctx_remove_ctx,

    sch_ctx_go_valid,
    sch_ctx_go_ctx,
    sch_ctx_release_remove_valid,
    sch_ctx_release_remove_ctx,
    sch_ctx_release_unlock_valid,
    sch_ctx_release_unlock_ctx,

    sch_ctx_cam_insert_fire,
    sch_ctx_cam_insert_lock,
    sch_ctx_cam_insert_id,
    sch_ctx_cam_insert_key,
    sch_ctx_cam_link_valid,
    sch_ctx_cam_link_predecessor,
    sch_ctx_cam_link_successor,
    sch_ctx_cam_multi_tail
);
  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_ctx_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire sch_ctx_insert_valid;
  input wire [SCH_CTX_W-1:0] sch_ctx_insert_ctx;
  input wire [SCH_TABLE_W-1:0] sch_ctx_insert_table;
  input wire [SCH_BUCKET_W-1:0] sch_ctx_insert_bucket1;
  input wire [SCH_BUCKET_W-1:0] sch_ctx_insert_bucket2;
  input wire [SCH_TAG_W-1:0] sch_ctx_insert_tag;

  input wire sch_mov_ctx_lock_valid;
  output wire sch_ctx_mov_lock_ready;
  input wire [SCH_CTX_MOVER_SLOT_W-1:0] sch_mov_ctx_lock_mslot;
  input wire [SCH_TABLE_W-1:0] sch_mov_ctx_lock_table;
  input wire [SCH_BUCKET_W-1:0] sch_mov_ctx_lock_bucket;
  input wire [SCH_TAG_W-1:0] sch_mov_ctx_lock_tag;

  output reg sch_ctx_mov_lock_valid;
  output reg [SCH_CTX_MOVER_SLOT_W-1:0] sch_ctx_mov_lock_mslot;
  output reg sch_ctx_mov_lock_granted;
  output reg sch_ctx_lock_held;

  input wire sch_mov_ctx_unlock_valid;
  input wire [SCH_CTX_MOVER_SLOT_W-1:0] sch_mov_ctx_unlock_mslot;

  input wire sch_ctx_remove_valid;
  input wire [SCH_CTX_W-1:0] sch_ctx_remove_ctx;

  output reg sch_ctx_go_valid;
  output reg [SCH_CTX_W-1:0] sch_ctx_go_ctx;
  output reg sch_ctx_release_remove_valid;
  output reg [SCH_CTX_W-1:0] sch_ctx_release_remove_ctx;
  output reg sch_ctx_release_unlock_valid;
  output reg [SCH_CTX_W-1:0] sch_ctx_release_unlock_ctx;

  output wire sch_ctx_cam_insert_fire;
  output wire sch_ctx_cam_insert_lock;
  output wire [SCH_CTX_CAM_ID_W-1:0] sch_ctx_cam_insert_id;
  output wire [SCH_CTX_CAM_KEY_W-1:0] sch_ctx_cam_insert_key;
  output wire sch_ctx_cam_link_valid;
  output wire [SCH_CTX_CAM_ID_W-1:0] sch_ctx_cam_link_predecessor;
  output wire [SCH_CTX_W-1:0] sch_ctx_cam_link_successor;
  output wire [SCH_CTX_CAM_TAIL_COUNT_W-1:0] sch_ctx_cam_multi_tail;

  localparam integer N = SCH_CTX_CAM_ENTRIES;
  localparam integer ID_W = SCH_CTX_CAM_ID_W;
  localparam integer KEY_W = SCH_CTX_CAM_KEY_W;

  reg live;

  // Hold the entry flags
  reg [N-1:0] entry_valid;
  reg [N-1:0] entry_tail;
  reg [N-1:0] entry_successor_valid;
  reg [SCH_CTX_W-1:0] ctx_successor[0:SCH_CTXS-1];
  reg [SCH_CTX_W-1:0] lock_successor[0:SCH_CTX_MOVER_SLOTS-1];

  // Declare the stage registers
  reg valid_s1;
  reg lock_s1;
  reg [ID_W-1:0] id_s1;
  reg [KEY_W-1:0] key_s1;

  reg valid_s2;
  reg lock_s2;
  reg [ID_W-1:0] id_s2;
  reg [KEY_W-1:0] key_s2;
  reg [N-1:0] match_s2;
  reg forward_equal_s2;

  // Declare the stage 2 decision early for the key registers
  reg do_insert;

  // Remember the previous stage 2 result
  reg last_insert;
  reg [ID_W-1:0] last_id;

  integer index;

  // Take a lock request whenever the skid is empty
  reg [SCH_CTX_MOVER_SLOT_W-1:0] held_mslot;
  reg [SCH_TABLE_W-1:0] held_table;
  reg [SCH_BUCKET_W-1:0] held_bucket;
  reg [SCH_TAG_W-1:0] held_tag;

  assign sch_ctx_mov_lock_ready = live && !sch_ctx_lock_held;

  wire take_lock = sch_mov_ctx_lock_valid && sch_ctx_mov_lock_ready;
  wire lock_valid = sch_ctx_lock_held || take_lock;
  wire [SCH_CTX_MOVER_SLOT_W-1:0] lock_mslot = sch_ctx_lock_held ? held_mslot : sch_mov_ctx_lock_mslot;
  wire [SCH_TABLE_W-1:0] lock_table = sch_ctx_lock_held ? held_table : sch_mov_ctx_lock_table;
  wire [SCH_BUCKET_W-1:0] lock_bucket = sch_ctx_lock_held ? held_bucket : sch_mov_ctx_lock_bucket;
  wire [SCH_TAG_W-1:0] lock_tag = sch_ctx_lock_held ? held_tag : sch_mov_ctx_lock_tag;

  // Park a lock request that meets a hash result. The hash port takes no
  // result while one is parked, so it enters in the next cycle and the
  // results cannot starve the mover.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_ctx_lock_held <= 1'b0;
    end else begin
      sch_ctx_lock_held <= take_lock && sch_ctx_insert_valid;
    end
  end

  always @(posedge clk) begin
    if (take_lock) begin
      held_mslot  <= sch_mov_ctx_lock_mslot;
      held_table  <= sch_mov_ctx_lock_table;
      held_bucket <= sch_mov_ctx_lock_bucket;
      held_tag    <= sch_mov_ctx_lock_tag;
    end
  end

  // Enter the hash result first, a lock request otherwise
  wire [SCH_BUCKET_W-1:0] insert_low = (sch_ctx_insert_bucket2 < sch_ctx_insert_bucket1) ?
      sch_ctx_insert_bucket2 : sch_ctx_insert_bucket1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
      valid_s1 <= 1'b0;
      lock_s1 <= 1'b0;
    end else begin
      live <= 1'b1;
      valid_s1 <= sch_ctx_insert_valid || lock_valid;
      lock_s1 <= !sch_ctx_insert_valid;
    end
  end

  always @(posedge clk) begin
    if (sch_ctx_insert_valid) begin
      id_s1  <= {1'b0, sch_ctx_insert_ctx};
      key_s1 <= {sch_ctx_insert_table, insert_low, sch_ctx_insert_tag};
    end else begin
      id_s1  <= SCH_CTXS[ID_W-1:0] + {4'd0, lock_mslot};
      key_s1 <= {lock_table, lock_bucket, lock_tag};
    end
  end

  // Key registers, one per entry so every entry compares at once
  wire [N-1:0] match_s1;
  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
      reg [KEY_W-1:0] key;
      always @(posedge clk) begin
        if (do_insert && (id_s2 == entry)) begin
          key <= key_s2;
        end
      end
      assign match_s1[entry] = entry_valid[entry] && entry_tail[entry] && (key == key_s1);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      lock_s2  <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      lock_s2  <= lock_s1;
    end
  end

  always @(posedge clk) begin
    id_s2 <= id_s1;
    key_s2 <= key_s1;
    match_s2 <= match_s1;
    forward_equal_s2 <= valid_s2 && (key_s2 == key_s1);
  end

  // Collect the entries leaving this cycle
  wire [ID_W-1:0] unlock_id = SCH_CTXS[ID_W-1:0] + {4'd0, sch_mov_ctx_unlock_mslot};
  wire [ID_W-1:0] remove_id = {1'b0, sch_ctx_remove_ctx};
  reg [N-1:0] leave;
  always @* begin
    leave = {N{1'b0}};
    if (sch_ctx_remove_valid) begin
      leave[remove_id] = 1'b1;
    end
    if (sch_mov_ctx_unlock_valid) begin
      leave[unlock_id] = 1'b1;
    end
  end

  // Find the predecessor of the stage 2 entry
  reg [N-1:0] live_match_s2;
  reg [ID_W-1:0] match_id;
  reg forward_hit;
  reg has_predecessor;
  reg [ID_W-1:0] predecessor_id;
  reg [SCH_CTX_CAM_TAIL_COUNT_W-1:0] tail_hits;
  always @* begin
    live_match_s2 = match_s2 & entry_valid & entry_tail & ~leave;
    match_id = {ID_W{1'b0}};
    tail_hits = 2'd0;
    for (index = 0; index < N; index = index + 1) begin
      if (live_match_s2[index]) begin
        match_id = match_id | index[ID_W-1:0];
        if (tail_hits != 2'd2) begin
          tail_hits = tail_hits + 2'd1;
        end
      end
    end
    forward_hit = forward_equal_s2 && last_insert &&
        !(sch_ctx_remove_valid && (last_id == remove_id)) &&
        !(sch_mov_ctx_unlock_valid && (last_id == unlock_id));
    has_predecessor = forward_hit || (live_match_s2 != {N{1'b0}});
    predecessor_id = forward_hit ? last_id : match_id;
    do_insert = valid_s2 && !(lock_s2 && has_predecessor);
  end

  wire link = do_insert && has_predecessor;

  // Look up the successors of leaving entries
  wire [SCH_CTXS-1:0] ctx_successor_valid = entry_successor_valid[SCH_CTXS-1:0];
  wire [SCH_CTX_MOVER_SLOTS-1:0] lock_successor_valid = entry_successor_valid[N-1:SCH_CTXS];
  wire unlock_successor_valid = lock_successor_valid[sch_mov_ctx_unlock_mslot];
  wire [SCH_CTX_W-1:0] unlock_successor = lock_successor[sch_mov_ctx_unlock_mslot];

  // Update entries, then report heads and releases
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= {N{1'b0}};
      entry_tail <= {N{1'b0}};
      entry_successor_valid <= {N{1'b0}};
      last_insert <= 1'b0;
      last_id <= {ID_W{1'b0}};
      sch_ctx_go_valid <= 1'b0;
      sch_ctx_go_ctx <= {SCH_CTX_W{1'b0}};
      sch_ctx_release_remove_valid <= 1'b0;
      sch_ctx_release_remove_ctx <= {SCH_CTX_W{1'b0}};
      sch_ctx_release_unlock_valid <= 1'b0;
      sch_ctx_release_unlock_ctx <= {SCH_CTX_W{1'b0}};
      sch_ctx_mov_lock_valid <= 1'b0;
      sch_ctx_mov_lock_mslot <= 4'd0;
      sch_ctx_mov_lock_granted <= 1'b0;
    end else begin
      entry_valid <= entry_valid & ~leave;
      entry_tail <= entry_tail & ~leave;
      entry_successor_valid <= entry_successor_valid & ~leave;
      if (do_insert) begin
        entry_valid[id_s2] <= 1'b1;
        entry_tail[id_s2] <= 1'b1;
        entry_successor_valid[id_s2] <= 1'b0;
      end
      if (link) begin
        entry_tail[predecessor_id] <= 1'b0;
        entry_successor_valid[predecessor_id] <= 1'b1;
      end
      last_insert <= do_insert;
      last_id <= id_s2;

      sch_ctx_go_valid <= do_insert && !has_predecessor && !lock_s2;
      sch_ctx_go_ctx <= id_s2[SCH_CTX_W-1:0];
      sch_ctx_release_remove_valid <= sch_ctx_remove_valid && ctx_successor_valid[sch_ctx_remove_ctx];
      sch_ctx_release_remove_ctx <= ctx_successor[sch_ctx_remove_ctx];
      sch_ctx_release_unlock_valid <= sch_mov_ctx_unlock_valid && unlock_successor_valid;
      sch_ctx_release_unlock_ctx <= unlock_successor;

      sch_ctx_mov_lock_valid <= valid_s2 && lock_s2;
      sch_ctx_mov_lock_mslot <= id_s2[SCH_CTX_MOVER_SLOT_W-1:0];
      sch_ctx_mov_lock_granted <= !has_predecessor;
    end
  end

  always @(posedge clk) begin
    if (link && !predecessor_id[SCH_CTX_W]) begin
      ctx_successor[predecessor_id[SCH_CTX_W-1:0]] <= id_s2[SCH_CTX_W-1:0];
    end
    if (link && predecessor_id[SCH_CTX_W]) begin
      lock_successor[predecessor_id[SCH_CTX_MOVER_SLOT_W-1:0]] <= id_s2[SCH_CTX_W-1:0];
    end
  end

  // Drive the checker taps
  assign sch_ctx_cam_insert_fire = do_insert;
  assign sch_ctx_cam_insert_lock = lock_s2;
  assign sch_ctx_cam_insert_id = id_s2;
  assign sch_ctx_cam_insert_key = key_s2;
  assign sch_ctx_cam_link_valid = link;
  assign sch_ctx_cam_link_predecessor = predecessor_id;
  assign sch_ctx_cam_link_successor = id_s2[SCH_CTX_W-1:0];
  assign sch_ctx_cam_multi_tail = valid_s2 ? tail_hits : 2'd0;

endmodule
