// Bucket hash pipeline
module sch_hash_bucket (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         sch_bfs_hash_req_valid,
    output wire         sch_hash_bfs_req_ready,
    input  wire [  7:0] sch_bfs_hash_req_tag,
    input  wire         sch_bfs_hash_req_mode,
    input  wire [  4:0] sch_bfs_hash_req_log2,
    input  wire [ 31:0] sch_bfs_hash_req_seed1,
    input  wire [ 31:0] sch_bfs_hash_req_seed2,
    input  wire [ 29:0] sch_bfs_hash_req_bucket,
    input  wire [511:0] sch_bfs_hash_req_line,
    input  wire         sch_mov_hash_req_valid,
    output wire         sch_hash_mov_req_ready,
    input  wire [  7:0] sch_mov_hash_req_tag,
    input  wire         sch_mov_hash_req_mode,
    input  wire [  4:0] sch_mov_hash_req_log2,
    input  wire [ 31:0] sch_mov_hash_req_seed1,
    input  wire [ 31:0] sch_mov_hash_req_seed2,
    input  wire [ 29:0] sch_mov_hash_req_bucket,
    input  wire [511:0] sch_mov_hash_req_line,
    output reg          sch_hash_bfs_rsp_valid,
    input  wire         sch_bfs_hash_rsp_ready,
    output reg          sch_hash_mov_rsp_valid,
    input  wire         sch_mov_hash_rsp_ready,
    output reg  [  7:0] sch_hash_rsp_tag,
    output reg  [239:0] sch_hash_rsp_other,
    output reg  [127:0] sch_hash_rsp_slot_tag
);

  `include "sch_defs.vh"
  `include "sch_hash_crc.vh"
  `include "sch_hash_sbox.vh"

  localparam integer KEYS = SCH_INL_SLOTS;
  localparam integer SLOTS = SCH_PTR_SLOTS;

  localparam [4095:0] DATA_MATRIX_64 = sch_crc_data_matrix(64);
  localparam [4095:0] DATA_MATRIX_16 = sch_crc_data_matrix(16);
  localparam [1023:0] ADV_64 = sch_crc_adv_matrix(64);
  localparam [1023:0] ADV_16 = sch_crc_adv_matrix(16);
  localparam [31:0] TAG_CRC_INIT = sch_crc_adv_apply(ADV_16, ~SCH_TAGHASH_SEED);

  // Pipeline control
  reg  live;
  reg  valid_s1;
  reg  valid_s2;
  reg  client_s1;
  reg  client_s2;
  reg  client_out;
  reg  last_grant;
  wire out_valid = sch_hash_bfs_rsp_valid || sch_hash_mov_rsp_valid;
  wire out_ready = client_out ? sch_mov_hash_rsp_ready : sch_bfs_hash_rsp_ready;
  wire advance = !out_valid || out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  // Request skids, one per client
  // Ready comes from registers only. A request that cannot enter stage 1 in
  // the cycle it is taken, because the pipeline stalls or the other client
  // wins the round robin, is parked in its client's skid.
  reg                          bfs_skid_valid;
  reg                          mov_skid_valid;
  reg [SCH_HASH_REQ_TAG_W-1:0] bfs_skid_tag;
  reg [SCH_HASH_REQ_TAG_W-1:0] mov_skid_tag;
  reg                          bfs_skid_mode;
  reg                          mov_skid_mode;
  reg [   SCH_DESC_LOG2_W-1:0] bfs_skid_log2;
  reg [   SCH_DESC_LOG2_W-1:0] mov_skid_log2;
  reg [        SCH_HASH_W-1:0] bfs_skid_seed1;
  reg [        SCH_HASH_W-1:0] mov_skid_seed1;
  reg [        SCH_HASH_W-1:0] bfs_skid_seed2;
  reg [        SCH_HASH_W-1:0] mov_skid_seed2;
  reg [      SCH_BUCKET_W-1:0] bfs_skid_bucket;
  reg [      SCH_BUCKET_W-1:0] mov_skid_bucket;
  reg [        SCH_DATA_W-1:0] bfs_skid_line;
  reg [        SCH_DATA_W-1:0] mov_skid_line;

  assign sch_hash_bfs_req_ready = live && !bfs_skid_valid;
  assign sch_hash_mov_req_ready = live && !mov_skid_valid;

  wire bfs_take = sch_bfs_hash_req_valid && sch_hash_bfs_req_ready;
  wire mov_take = sch_mov_hash_req_valid && sch_hash_mov_req_ready;
  wire bfs_pending = bfs_skid_valid || bfs_take;
  wire mov_pending = mov_skid_valid || mov_take;

  // Round robin between search and mover
  wire pick_mov = mov_pending && (!bfs_pending || !last_grant);
  wire accept = advance && (bfs_pending || mov_pending);
  wire bfs_enter = accept && !pick_mov;
  wire mov_enter = accept && pick_mov;
  wire bfs_skid_load = bfs_take && !bfs_enter;
  wire mov_skid_load = mov_take && !mov_enter;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant <= 1'b0;
    end else if (accept) begin
      last_grant <= pick_mov;
    end
  end

  // Park what does not enter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfs_skid_valid <= 1'b0;
      mov_skid_valid <= 1'b0;
    end else begin
      bfs_skid_valid <= bfs_pending && !bfs_enter;
      mov_skid_valid <= mov_pending && !mov_enter;
    end
  end

  always @(posedge clk) begin
    if (bfs_skid_load) begin
      bfs_skid_tag <= sch_bfs_hash_req_tag;
      bfs_skid_mode <= sch_bfs_hash_req_mode;
      bfs_skid_log2 <= sch_bfs_hash_req_log2;
      bfs_skid_seed1 <= sch_bfs_hash_req_seed1;
      bfs_skid_seed2 <= sch_bfs_hash_req_seed2;
      bfs_skid_bucket <= sch_bfs_hash_req_bucket;
      bfs_skid_line <= sch_bfs_hash_req_line;
    end
    if (mov_skid_load) begin
      mov_skid_tag <= sch_mov_hash_req_tag;
      mov_skid_mode <= sch_mov_hash_req_mode;
      mov_skid_log2 <= sch_mov_hash_req_log2;
      mov_skid_seed1 <= sch_mov_hash_req_seed1;
      mov_skid_seed2 <= sch_mov_hash_req_seed2;
      mov_skid_bucket <= sch_mov_hash_req_bucket;
      mov_skid_line <= sch_mov_hash_req_line;
    end
  end

  // Take each client's request from its skid first
  wire [SCH_HASH_REQ_TAG_W-1:0] bfs_tag = bfs_skid_valid ? bfs_skid_tag : sch_bfs_hash_req_tag;
  wire bfs_mode = bfs_skid_valid ? bfs_skid_mode : sch_bfs_hash_req_mode;
  wire [SCH_DESC_LOG2_W-1:0] bfs_log2 = bfs_skid_valid ? bfs_skid_log2 : sch_bfs_hash_req_log2;
  wire [SCH_HASH_W-1:0] bfs_seed1 = bfs_skid_valid ? bfs_skid_seed1 : sch_bfs_hash_req_seed1;
  wire [SCH_HASH_W-1:0] bfs_seed2 = bfs_skid_valid ? bfs_skid_seed2 : sch_bfs_hash_req_seed2;
  wire [SCH_BUCKET_W-1:0] bfs_bucket = bfs_skid_valid ? bfs_skid_bucket : sch_bfs_hash_req_bucket;
  wire [SCH_DATA_W-1:0] bfs_line = bfs_skid_valid ? bfs_skid_line : sch_bfs_hash_req_line;

  wire [SCH_HASH_REQ_TAG_W-1:0] mov_tag = mov_skid_valid ? mov_skid_tag : sch_mov_hash_req_tag;
  wire mov_mode = mov_skid_valid ? mov_skid_mode : sch_mov_hash_req_mode;
  wire [SCH_DESC_LOG2_W-1:0] mov_log2 = mov_skid_valid ? mov_skid_log2 : sch_mov_hash_req_log2;
  wire [SCH_HASH_W-1:0] mov_seed1 = mov_skid_valid ? mov_skid_seed1 : sch_mov_hash_req_seed1;
  wire [SCH_HASH_W-1:0] mov_seed2 = mov_skid_valid ? mov_skid_seed2 : sch_mov_hash_req_seed2;
  wire [SCH_BUCKET_W-1:0] mov_bucket = mov_skid_valid ? mov_skid_bucket : sch_mov_hash_req_bucket;
  wire [SCH_DATA_W-1:0] mov_line = mov_skid_valid ? mov_skid_line : sch_mov_hash_req_line;

  // Stage 1: select and substitute the inline keys
  wire [7:0] in_tag = pick_mov ? mov_tag : bfs_tag;
  wire in_mode = pick_mov ? mov_mode : bfs_mode;
  wire [4:0] in_log2 = pick_mov ? mov_log2 : bfs_log2;
  wire [31:0] in_seed1 = pick_mov ? mov_seed1 : bfs_seed1;
  wire [31:0] in_seed2 = pick_mov ? mov_seed2 : bfs_seed2;
  wire [29:0] in_bucket = pick_mov ? mov_bucket : bfs_bucket;
  wire [511:0] in_line = pick_mov ? mov_line : bfs_line;

  reg [63:0] key_sub[0:KEYS-1];
  integer key_index;
  integer byte_index;

  always @* begin
    for (key_index = 0; key_index < KEYS; key_index = key_index + 1) begin
      for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin
        key_sub[key_index][8*byte_index+:8] =
            sch_hash_sbox(in_line[SCH_INL_SLOT_W*key_index+8*byte_index+:8]);
      end
    end
  end

  reg [  7:0] tag_s1;
  reg         mode_s1;
  reg [  4:0] log2_s1;
  reg [ 31:0] seed1_s1;
  reg [ 31:0] seed2_s1;
  reg [ 29:0] bucket_s1;
  reg [511:0] line_s1;
  reg [ 63:0] sub_s1    [0:KEYS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      client_s1 <= 1'b0;
    end else if (advance) begin
      valid_s1  <= accept;
      client_s1 <= pick_mov;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      tag_s1 <= in_tag;
      mode_s1 <= in_mode;
      log2_s1 <= in_log2;
      seed1_s1 <= in_seed1;
      seed2_s1 <= in_seed2;
      bucket_s1 <= in_bucket;
      line_s1 <= in_line;
      for (key_index = 0; key_index < KEYS; key_index = key_index + 1) begin
        sub_s1[key_index] <= key_sub[key_index];
      end
    end
  end

  // Stage 2: key CRCs and tag remainders
  function automatic [29:0] tag_remainder;
    input [15:0] tag;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [31:0] remainder;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      remainder = sch_crc_data_apply(DATA_MATRIX_16, {112'd0, tag});
      tag_remainder = remainder[29:0];
    end
  endfunction

  reg     [31:0] hash1_s2                                         [ 0:KEYS-1];
  reg     [31:0] hash2_s2                                         [ 0:KEYS-1];
  reg     [29:0] tag_rem_s2                                       [0:SLOTS-1];
  reg     [15:0] ptr_tag_s2                                       [0:SLOTS-1];
  reg     [ 7:0] tag_s2;
  reg            mode_s2;
  reg     [ 4:0] log2_s2;
  reg     [29:0] bucket_s2;
  wire    [31:0] seed1_adv = sch_crc_adv_apply(ADV_64, ~seed1_s1);
  wire    [31:0] seed2_adv = sch_crc_adv_apply(ADV_64, ~seed2_s1);
  integer        slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2  <= 1'b0;
      client_s2 <= 1'b0;
    end else if (advance) begin
      valid_s2  <= valid_s1;
      client_s2 <= client_s1;
    end
  end

  always @(posedge clk) begin
    if (advance && valid_s1) begin
      for (key_index = 0; key_index < KEYS; key_index = key_index + 1) begin
        hash1_s2[key_index] <= ~(seed1_adv ^ sch_crc_data_apply(
            DATA_MATRIX_64, {64'd0, line_s1[SCH_INL_SLOT_W*key_index+:64]}
        ));
        hash2_s2[key_index] <= ~(seed2_adv ^ sch_crc_data_apply(
            DATA_MATRIX_64, {64'd0, sub_s1[key_index]}
        ));
      end
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        ptr_tag_s2[slot] <= line_s1[SCH_PTR_SLOT_W*slot+SCH_PTR_TAG_LSB+:SCH_TAG_W];
        tag_rem_s2[slot] <= tag_remainder(line_s1[SCH_PTR_SLOT_W*slot+SCH_PTR_TAG_LSB+:SCH_TAG_W]);
      end
      tag_s2 <= tag_s1;
      mode_s2 <= mode_s1;
      log2_s2 <= log2_s1;
      bucket_s2 <= bucket_s1;
    end
  end

  // Stage 3: other bucket of every slot
  reg [ 29:0] mask_s2;
  reg [239:0] other_s2;
  reg [127:0] slot_tag_s2;
  reg [ 29:0] primary;
  reg [ 29:0] alternate;
  reg [ 29:0] tag_crc;
  reg [ 29:0] offset;
  reg [ 15:0] inline_tag;

  always @* begin
    mask_s2 = ~(30'h3FFF_FFFF << log2_s2);
    other_s2 = 240'd0;
    slot_tag_s2 = 128'd0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      primary = 30'd0;
      alternate = 30'd0;
      inline_tag = 16'd0;
      tag_crc = ~(TAG_CRC_INIT[29:0] ^ tag_rem_s2[slot][29:0]);
      offset = tag_crc & mask_s2;
      if (offset == 30'd0) begin
        offset = 30'd1;
      end
      if (mode_s2 == SCH_MODE_POINTER) begin
        other_s2[30*slot+:30] = bucket_s2 ^ offset;
        slot_tag_s2[16*slot+:16] = ptr_tag_s2[slot];
      end else if (slot < KEYS) begin
        primary   = hash1_s2[slot][29:0] & mask_s2;
        alternate = hash2_s2[slot][29:0] & mask_s2;
        if (alternate == primary) begin
          alternate = primary ^ 30'd1;
        end
        inline_tag = hash2_s2[slot][31:16] ^ hash2_s2[slot][15:0];
        other_s2[30*slot+:30] = (bucket_s2 == primary) ? alternate : primary;
        slot_tag_s2[16*slot+:16] = inline_tag;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_hash_bfs_rsp_valid <= 1'b0;
      sch_hash_mov_rsp_valid <= 1'b0;
      client_out <= 1'b0;
    end else if (advance) begin
      sch_hash_bfs_rsp_valid <= valid_s2 && !client_s2;
      sch_hash_mov_rsp_valid <= valid_s2 && client_s2;
      client_out <= client_s2;
    end
  end

  always @(posedge clk) begin
    if (advance && valid_s2) begin
      sch_hash_rsp_tag <= tag_s2;
      sch_hash_rsp_other <= other_s2;
      sch_hash_rsp_slot_tag <= slot_tag_s2;
    end
  end

endmodule
