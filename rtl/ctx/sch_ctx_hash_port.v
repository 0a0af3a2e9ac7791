// Hash port of the context unit
module sch_ctx_hash_port (
    clk,
    rst_n,

    sch_ctx_key_hash_valid,
    sch_ctx_key_hash_pop,
    sch_ctx_key_hash_ctx,
    sch_ctx_key_hash_key,
    sch_ctx_key_hash_keylen,
    sch_ctx_key_hash_seed1,
    sch_ctx_key_hash_seed2,
    sch_ctx_key_hash_log2,
    sch_ctx_key_hash_mode,

    sch_ctx_rebuild_hash_valid,
    sch_ctx_rebuild_hash_ready,
    sch_ctx_rebuild_hash_ctx,
    sch_ctx_rebuild_hash_key,
    sch_ctx_rebuild_hash_seed1,
    sch_ctx_rebuild_hash_seed2,
    sch_ctx_rebuild_hash_log2,

    sch_ctx_hash_req_valid,
    sch_hash_ctx_req_ready,
    sch_ctx_hash_req_ctx,
    sch_ctx_hash_req_key,
    sch_ctx_hash_req_keylen,
    sch_ctx_hash_req_seed1,
    sch_ctx_hash_req_seed2,
    sch_ctx_hash_req_log2,
    sch_ctx_hash_req_mode,

    sch_ctx_lock_held,

    sch_hash_ctx_rsp_valid,
    sch_ctx_hash_rsp_ready,
    sch_ctx_hash_rsp_context,
    sch_ctx_hash_rsp_rebuild
);
  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_ctx_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire sch_ctx_key_hash_valid;
  output wire sch_ctx_key_hash_pop;
  input wire [SCH_CTX_W-1:0] sch_ctx_key_hash_ctx;
  input wire [SCH_KEY_W-1:0] sch_ctx_key_hash_key;
  input wire [SCH_KEYLEN_W-1:0] sch_ctx_key_hash_keylen;
  input wire [SCH_HASH_W-1:0] sch_ctx_key_hash_seed1;
  input wire [SCH_HASH_W-1:0] sch_ctx_key_hash_seed2;
  input wire [SCH_DESC_LOG2_W-1:0] sch_ctx_key_hash_log2;
  input wire sch_ctx_key_hash_mode;

  input wire sch_ctx_rebuild_hash_valid;
  output wire sch_ctx_rebuild_hash_ready;
  input wire [SCH_CTX_W-1:0] sch_ctx_rebuild_hash_ctx;
  input wire [SCH_CTX_INLINE_KEY_W-1:0] sch_ctx_rebuild_hash_key;
  input wire [SCH_HASH_W-1:0] sch_ctx_rebuild_hash_seed1;
  input wire [SCH_HASH_W-1:0] sch_ctx_rebuild_hash_seed2;
  input wire [SCH_DESC_LOG2_W-1:0] sch_ctx_rebuild_hash_log2;

  output wire sch_ctx_hash_req_valid;
  input wire sch_hash_ctx_req_ready;
  output wire [SCH_CTX_W-1:0] sch_ctx_hash_req_ctx;
  output wire [SCH_KEY_W-1:0] sch_ctx_hash_req_key;
  output wire [SCH_KEYLEN_W-1:0] sch_ctx_hash_req_keylen;
  output wire [SCH_HASH_W-1:0] sch_ctx_hash_req_seed1;
  output wire [SCH_HASH_W-1:0] sch_ctx_hash_req_seed2;
  output wire [SCH_DESC_LOG2_W-1:0] sch_ctx_hash_req_log2;
  output wire sch_ctx_hash_req_mode;

  input wire sch_ctx_lock_held;

  input wire sch_hash_ctx_rsp_valid;
  output wire sch_ctx_hash_rsp_ready;
  output wire sch_ctx_hash_rsp_context;
  output wire sch_ctx_hash_rsp_rebuild;

  localparam integer OWNER_DEPTH = 8;
  localparam integer OWNER_PTR_W = 3;
  localparam [SCH_KEYLEN_W-1:0] INLINE_KEYLEN = 7'd8;

  reg live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  // Merge the hash requests of allocation and rebuild
  wire [OWNER_PTR_W:0] owner_count;
  wire owner_full;
  wire owner_valid;
  wire owner_enable;
  wire owner_room;
  reg hash_hold;
  reg hash_hold_enable;
  wire hash_select_enable;
  wire hash_fire;

  // Keep the choice while a request waits, so its payload holds
  assign owner_room = live && !owner_full;
  assign hash_select_enable = hash_hold ? hash_hold_enable : sch_ctx_rebuild_hash_valid;
  assign sch_ctx_hash_req_valid = owner_room &&
      (hash_select_enable ? sch_ctx_rebuild_hash_valid : sch_ctx_key_hash_valid);
  assign sch_ctx_hash_req_ctx = hash_select_enable ? sch_ctx_rebuild_hash_ctx : sch_ctx_key_hash_ctx;
  assign sch_ctx_hash_req_key = hash_select_enable ?
      {{(SCH_KEY_W - SCH_CTX_INLINE_KEY_W) {1'b0}}, sch_ctx_rebuild_hash_key} : sch_ctx_key_hash_key;
  assign sch_ctx_hash_req_keylen = hash_select_enable ? INLINE_KEYLEN : sch_ctx_key_hash_keylen;
  assign sch_ctx_hash_req_seed1 = hash_select_enable ? sch_ctx_rebuild_hash_seed1 : sch_ctx_key_hash_seed1;
  assign sch_ctx_hash_req_seed2 = hash_select_enable ? sch_ctx_rebuild_hash_seed2 : sch_ctx_key_hash_seed2;
  assign sch_ctx_hash_req_log2 = hash_select_enable ? sch_ctx_rebuild_hash_log2 : sch_ctx_key_hash_log2;
  assign sch_ctx_hash_req_mode = hash_select_enable ? SCH_MODE_INLINE : sch_ctx_key_hash_mode;
  assign hash_fire = sch_ctx_hash_req_valid && sch_hash_ctx_req_ready;
  assign sch_ctx_key_hash_pop = hash_fire && !hash_select_enable;
  assign sch_ctx_rebuild_hash_ready = hash_fire && hash_select_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_hold <= 1'b0;
      hash_hold_enable <= 1'b0;
    end else begin
      hash_hold <= sch_ctx_hash_req_valid && !sch_hash_ctx_req_ready;
      hash_hold_enable <= hash_select_enable;
    end
  end

  // Give the CAM to a parked lock request for one cycle
  assign sch_ctx_hash_rsp_ready = live && !sch_ctx_lock_held;

  wire hash_rsp_fire = sch_hash_ctx_rsp_valid && sch_ctx_hash_rsp_ready;
  assign sch_ctx_hash_rsp_context = hash_rsp_fire && !owner_enable;
  assign sch_ctx_hash_rsp_rebuild = hash_rsp_fire && owner_enable;

  // Track the owner of each hash in flight
  sch_fifo #(
      .WIDTH(1),
      .DEPTH(OWNER_DEPTH)
  ) u_owner_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (hash_fire),
      .push_data (hash_select_enable),
      .pop       (hash_rsp_fire),
      .head_valid(owner_valid),
      .head_data (owner_enable),
      .full      (owner_full),
      .count     (owner_count)
  );

  wire unused_ok = ^{owner_valid, owner_count};

endmodule
