// Key hash pipeline
module sch_hash_key (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         sch_ctx_hash_req_valid,
    output wire         sch_hash_ctx_req_ready,
    input  wire [  6:0] sch_ctx_hash_req_ctx,
    input  wire [511:0] sch_ctx_hash_req_key,
    input  wire [  6:0] sch_ctx_hash_req_keylen,
    input  wire [ 31:0] sch_ctx_hash_req_seed1,
    input  wire [ 31:0] sch_ctx_hash_req_seed2,
    input  wire [  4:0] sch_ctx_hash_req_log2,
    input  wire         sch_ctx_hash_req_mode,
    output reg          sch_hash_ctx_rsp_valid,
    input  wire         sch_ctx_hash_rsp_ready,
    output reg  [  6:0] sch_hash_ctx_rsp_ctx,
    output reg  [ 29:0] sch_hash_ctx_rsp_bucket1,
    output reg  [ 29:0] sch_hash_ctx_rsp_bucket2,
    output reg  [ 15:0] sch_hash_ctx_rsp_tag
);

  `include "sch_defs.vh"
  `include "sch_hash_crc.vh"
  `include "sch_hash_sbox.vh"

  localparam integer KEY_BYTES = 64;
  localparam integer CHUNKS = 4;
  localparam integer CHUNK_W = 128;

  localparam [4095:0] DATA_MATRIX_128 = sch_crc_data_matrix(CHUNK_W);
  localparam [4095:0] DATA_MATRIX_16 = sch_crc_data_matrix(16);
  localparam [1023:0] ADV_CHUNK_1 = sch_crc_adv_matrix(CHUNK_W);
  localparam [1023:0] ADV_CHUNK_2 = sch_crc_adv_matrix(2 * CHUNK_W);
  localparam [1023:0] ADV_CHUNK_3 = sch_crc_adv_matrix(3 * CHUNK_W);
  localparam [1023:0] ADV_8 = sch_crc_adv_matrix(8);
  localparam [1023:0] ADV_16 = sch_crc_adv_matrix(16);
  localparam [1023:0] ADV_32 = sch_crc_adv_matrix(32);
  localparam [1023:0] ADV_64 = sch_crc_adv_matrix(64);
  localparam [1023:0] ADV_128 = sch_crc_adv_matrix(128);
  localparam [1023:0] ADV_256 = sch_crc_adv_matrix(256);
  localparam [1023:0] ADV_512 = sch_crc_adv_matrix(512);
  localparam [31:0] TAG_CRC_INIT = sch_crc_adv_apply(ADV_16, ~SCH_TAGHASH_SEED);

  // Pipeline control
  reg  sch_hash_live;
  reg  valid_s1;
  reg  valid_s2;
  reg  valid_s3;
  wire advance;

  assign advance = !sch_hash_ctx_rsp_valid || sch_ctx_hash_rsp_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_hash_live <= 1'b0;
    end else begin
      sch_hash_live <= 1'b1;
    end
  end

  // Request skid
  // Ready comes from registers only, so a request that arrives while the
  // pipeline stalls is parked here and enters stage 1 ahead of any other.
  // The seeds are parked already advanced over the low length bits, which
  // keeps the skid select off the long seed path into stage 1.
  reg                        skid_valid;
  reg  [      SCH_CTX_W-1:0] skid_ctx;
  reg  [      SCH_KEY_W-1:0] skid_key;
  reg  [   SCH_KEYLEN_W-1:0] skid_keylen;
  reg  [     SCH_HASH_W-1:0] skid_adv1;
  reg  [     SCH_HASH_W-1:0] skid_adv2;
  reg  [SCH_DESC_LOG2_W-1:0] skid_log2;
  reg                        skid_mode;
  wire                       req_take;
  wire                       skid_load;

  assign sch_hash_ctx_req_ready = sch_hash_live && !skid_valid;
  assign req_take = sch_ctx_hash_req_valid && sch_hash_ctx_req_ready;
  assign skid_load = req_take && !advance;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
    end else if (advance) begin
      skid_valid <= 1'b0;
    end else if (req_take) begin
      skid_valid <= 1'b1;
    end
  end

  // Select the stage 1 source
  wire in_valid = skid_valid || req_take;
  wire [SCH_CTX_W-1:0] in_ctx = skid_valid ? skid_ctx : sch_ctx_hash_req_ctx;
  wire [SCH_KEY_W-1:0] in_key = skid_valid ? skid_key : sch_ctx_hash_req_key;
  wire [SCH_DESC_LOG2_W-1:0] in_log2 = skid_valid ? skid_log2 : sch_ctx_hash_req_log2;
  wire in_mode = skid_valid ? skid_mode : sch_ctx_hash_req_mode;

  // Stage 1: mask, substitute and right-align the key
  reg [511:0] key_masked;
  reg [511:0] key_substituted;
  reg [511:0] key_aligned;
  reg [511:0] sub_aligned;
  reg [31:0] adv1_partial;
  reg [31:0] adv2_partial;
  wire [6:0] keylen = skid_valid ? skid_keylen : sch_ctx_hash_req_keylen;
  wire [5:0] align_bytes = 6'd0 - keylen[5:0];
  integer byte_index;

  always @* begin
    for (byte_index = 0; byte_index < KEY_BYTES; byte_index = byte_index + 1) begin
      if (byte_index < keylen) begin
        key_masked[8*byte_index+:8] = in_key[8*byte_index+:8];
        key_substituted[8*byte_index+:8] = sch_hash_sbox(in_key[8*byte_index+:8]);
      end else begin
        key_masked[8*byte_index+:8] = 8'h00;
        key_substituted[8*byte_index+:8] = 8'h00;
      end
    end
    key_aligned = key_masked << {align_bytes, 3'b000};
    sub_aligned = key_substituted << {align_bytes, 3'b000};
  end

  // Advance both seeds over the low three length bits
  function automatic [31:0] advance_low;
    input [31:0] state;
    input [2:0] length;
    reg [31:0] value;
    begin
      value = state;
      if (length[0]) value = sch_crc_adv_apply(ADV_8, value);
      if (length[1]) value = sch_crc_adv_apply(ADV_16, value);
      if (length[2]) value = sch_crc_adv_apply(ADV_32, value);
      advance_low = value;
    end
  endfunction

  wire [SCH_HASH_W-1:0] req_adv1 = advance_low(
      ~sch_ctx_hash_req_seed1, sch_ctx_hash_req_keylen[2:0]
  );
  wire [SCH_HASH_W-1:0] req_adv2 = advance_low(
      ~sch_ctx_hash_req_seed2, sch_ctx_hash_req_keylen[2:0]
  );

  always @* begin
    adv1_partial = skid_valid ? skid_adv1 : req_adv1;
    adv2_partial = skid_valid ? skid_adv2 : req_adv2;
  end

  // Park a request that arrives in a stall
  always @(posedge clk) begin
    if (skid_load) begin
      skid_ctx <= sch_ctx_hash_req_ctx;
      skid_key <= sch_ctx_hash_req_key;
      skid_keylen <= sch_ctx_hash_req_keylen;
      skid_adv1 <= req_adv1;
      skid_adv2 <= req_adv2;
      skid_log2 <= sch_ctx_hash_req_log2;
      skid_mode <= sch_ctx_hash_req_mode;
    end
  end

  reg [  6:0] ctx_s1;
  reg [511:0] key_s1;
  reg [511:0] sub_s1;
  reg [ 31:0] adv1_s1;
  reg [ 31:0] adv2_s1;
  reg [  6:3] keylen_s1;
  reg [  4:0] log2_s1;
  reg         mode_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (advance) begin
      valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (advance && in_valid) begin
      ctx_s1 <= in_ctx;
      key_s1 <= key_aligned;
      sub_s1 <= sub_aligned;
      adv1_s1 <= adv1_partial;
      adv2_s1 <= adv2_partial;
      keylen_s1 <= keylen[6:3];
      log2_s1 <= in_log2;
      mode_s1 <= in_mode;
    end
  end

  // Stage 2: chunk remainders and middle length bits
  reg     [31:0] part1_s2       [0:CHUNKS-1];
  reg     [31:0] part2_s2       [0:CHUNKS-1];
  reg     [31:0] adv1_s2;
  reg     [31:0] adv2_s2;
  reg     [ 6:0] ctx_s2;
  reg     [ 1:0] length_high_s2;
  reg     [ 4:0] log2_s2;
  reg            mode_s2;
  integer        chunk;

  function automatic [31:0] advance_mid;
    input [31:0] state;
    input [1:0] length;
    reg [31:0] value;
    begin
      value = state;
      if (length[0]) value = sch_crc_adv_apply(ADV_64, value);
      if (length[1]) value = sch_crc_adv_apply(ADV_128, value);
      advance_mid = value;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (advance) begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (advance && valid_s1) begin
      for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
        part1_s2[chunk] <= sch_crc_data_apply(DATA_MATRIX_128, key_s1[CHUNK_W*chunk+:CHUNK_W]);
        part2_s2[chunk] <= sch_crc_data_apply(DATA_MATRIX_128, sub_s1[CHUNK_W*chunk+:CHUNK_W]);
      end
      adv1_s2 <= advance_mid(adv1_s1, keylen_s1[4:3]);
      adv2_s2 <= advance_mid(adv2_s1, keylen_s1[4:3]);
      ctx_s2 <= ctx_s1;
      length_high_s2 <= keylen_s1[6:5];
      log2_s2 <= log2_s1;
      mode_s2 <= mode_s1;
    end
  end

  // Stage 3: combine chunks and finish both CRCs
  reg [29:0] hash1_s3;
  reg [31:0] hash2_s3;
  reg [ 6:0] ctx_s3;
  reg [ 4:0] log2_s3;
  reg        mode_s3;

  function automatic [31:0] advance_high;
    input [31:0] state;
    input [1:0] length;
    reg [31:0] value;
    begin
      value = state;
      if (length[0]) value = sch_crc_adv_apply(ADV_256, value);
      if (length[1]) value = sch_crc_adv_apply(ADV_512, value);
      advance_high = value;
    end
  endfunction

  function automatic [31:0] combine_chunks;
    input [31:0] part0;
    input [31:0] part1;
    input [31:0] part2;
    input [31:0] part3;
    begin
      combine_chunks = sch_crc_adv_apply(ADV_CHUNK_3, part0) ^
          sch_crc_adv_apply(ADV_CHUNK_2, part1) ^ sch_crc_adv_apply(ADV_CHUNK_1, part2) ^ part3;
    end
  endfunction

  // Keep the full CRC width; only its bucket bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] hash1_open = advance_high(
      adv1_s2, length_high_s2
  ) ^ combine_chunks(
      part1_s2[0], part1_s2[1], part1_s2[2], part1_s2[3]
  );
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else if (advance) begin
      valid_s3 <= valid_s2;
    end
  end

  always @(posedge clk) begin
    if (advance && valid_s2) begin
      hash1_s3 <= ~hash1_open[29:0];
      hash2_s3 <= ~(advance_high(
          adv2_s2, length_high_s2
      ) ^ combine_chunks(
          part2_s2[0], part2_s2[1], part2_s2[2], part2_s2[3]
      ));
      ctx_s3 <= ctx_s2;
      log2_s3 <= log2_s2;
      mode_s3 <= mode_s2;
    end
  end

  // Stage 4: tag, buckets and alternate
  reg [15:0] tag_s3;
  reg [29:0] mask_s3;
  reg [29:0] primary_s3;
  reg [29:0] inline_alt_s3;
  reg [29:0] tag_crc_s3;
  reg [29:0] offset_s3;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] tag_rem_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [29:0] alternate_s3;

  always @* begin
    tag_s3 = hash2_s3[31:16] ^ hash2_s3[15:0];
    mask_s3 = ~(30'h3FFF_FFFF << log2_s3);
    primary_s3 = hash1_s3 & mask_s3;
    inline_alt_s3 = hash2_s3[29:0] & mask_s3;
    if (inline_alt_s3 == primary_s3) begin
      inline_alt_s3 = primary_s3 ^ 30'd1;
    end
    tag_rem_s3 = sch_crc_data_apply(DATA_MATRIX_16, {112'd0, tag_s3});
    tag_crc_s3 = ~(TAG_CRC_INIT[29:0] ^ tag_rem_s3[29:0]);
    offset_s3  = tag_crc_s3 & mask_s3;
    if (offset_s3 == 30'd0) begin
      offset_s3 = 30'd1;
    end
    if (mode_s3 == SCH_MODE_POINTER) begin
      alternate_s3 = primary_s3 ^ offset_s3;
    end else begin
      alternate_s3 = inline_alt_s3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_hash_ctx_rsp_valid <= 1'b0;
    end else if (advance) begin
      sch_hash_ctx_rsp_valid <= valid_s3;
    end
  end

  always @(posedge clk) begin
    if (advance && valid_s3) begin
      sch_hash_ctx_rsp_ctx <= ctx_s3;
      sch_hash_ctx_rsp_bucket1 <= primary_s3;
      sch_hash_ctx_rsp_bucket2 <= alternate_s3;
      sch_hash_ctx_rsp_tag <= tag_s3;
    end
  end

endmodule
