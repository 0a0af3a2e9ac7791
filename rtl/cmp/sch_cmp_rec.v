// Record key compare
module sch_cmp_rec (
    input wire clk,
    input wire rst_n,

    input wire         sch_ctx_cmp_key_valid,
    input wire [  6:0] sch_ctx_cmp_key_ctx,
    input wire [511:0] sch_ctx_cmp_key_key,
    input wire [  6:0] sch_ctx_cmp_key_keylen,

    input  wire         sch_mem_cmp_rdrsp_valid,
    output reg          sch_cmp_mem_rdrsp_ready,
    input  wire [  7:0] sch_mem_cmp_rdrsp_tag,
    input  wire [511:0] sch_mem_cmp_rdrsp_data,
    input  wire [  1:0] sch_mem_cmp_rdrsp_err,

    input wire [111:0] sch_cmp_job_ctx_flat,

    output wire        sch_cmp_slot_ren,
    output wire [ 7:0] sch_cmp_slot_raddr,
    input  wire [63:0] sch_cmp_slot_rdata,

    output wire        sch_cmp_ru_valid,
    output wire [ 3:0] sch_cmp_ru_job,
    output wire [ 3:0] sch_cmp_ru_index,
    output wire        sch_cmp_ru_match,
    output wire [ 1:0] sch_cmp_ru_err,
    output wire [63:0] sch_cmp_ru_slot,

    output reg        sch_cmp_reg_err_valid,
    output reg [ 7:0] sch_cmp_reg_err_code,
    output reg [47:0] sch_cmp_reg_err_info
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_cmp_defs.vh"

  integer index;

  // Responses are never refused once out of reset, because every fetch
  // had its job reserved before it was issued
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cmp_mem_rdrsp_ready <= 1'b0;
    end else begin
      sch_cmp_mem_rdrsp_ready <= 1'b1;
    end
  end

  // Look up the key of the job's context
  wire sch_cmp_fire_r0 = sch_mem_cmp_rdrsp_valid && sch_cmp_mem_rdrsp_ready;
  wire [SCH_CMP_JOB_W-1:0] sch_cmp_job_r0 = sch_mem_cmp_rdrsp_tag[SCH_MEM_TAG_W-1-:SCH_CMP_JOB_W];
  wire [SCH_CTX_W-1:0] sch_cmp_ctx_r0 = sch_cmp_job_ctx_flat[SCH_CTX_W*sch_cmp_job_r0+:SCH_CTX_W];
  wire [SCH_CMP_KEYROW_W-1:0] sch_cmp_keyrow_r1;

  sch_ram_1r1w #(
      .DEPTH(SCH_CTXS),
      .WIDTH(SCH_CMP_KEYROW_W)
  ) u_keys (
      .clk  (clk),
      .ren  (sch_cmp_fire_r0),
      .raddr(sch_cmp_ctx_r0),
      .rdata(sch_cmp_keyrow_r1),
      .wen  (sch_ctx_cmp_key_valid),
      .waddr(sch_ctx_cmp_key_ctx),
      .wdata({sch_ctx_cmp_key_keylen, sch_ctx_cmp_key_key})
  );

  assign sch_cmp_slot_ren   = sch_cmp_fire_r0;
  assign sch_cmp_slot_raddr = sch_mem_cmp_rdrsp_tag;

  // Stage 1 registers
  reg sch_cmp_valid_r1;
  reg [SCH_MEM_TAG_W-1:0] sch_cmp_tag_r1;
  reg [SCH_MEM_ERR_W-1:0] sch_cmp_err_r1;
  reg [SCH_DATA_W-1:0] sch_cmp_data_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cmp_valid_r1 <= 1'b0;
    end else begin
      sch_cmp_valid_r1 <= sch_cmp_fire_r0;
    end
  end

  always @(posedge clk) begin
    if (sch_cmp_fire_r0) begin
      sch_cmp_tag_r1  <= sch_mem_cmp_rdrsp_tag;
      sch_cmp_err_r1  <= sch_mem_cmp_rdrsp_err;
      sch_cmp_data_r1 <= sch_mem_cmp_rdrsp_data;
    end
  end

  // Compare key bytes below the key length, and the length itself
  wire [SCH_KEY_W-1:0] sch_cmp_key_r1 = sch_cmp_keyrow_r1[SCH_KEY_W-1:0];
  wire [SCH_KEYLEN_W-1:0] sch_cmp_keylen_r1 =
      sch_cmp_keyrow_r1[SCH_CMP_KEYROW_LEN_LSB+:SCH_KEYLEN_W];
  reg [SCH_KEY_BYTES-1:0] sch_cmp_byte_ok_r1;

  always @* begin
    for (index = 0; index < SCH_KEY_BYTES; index = index + 1) begin
      sch_cmp_byte_ok_r1[index] = (sch_cmp_data_r1[8*index+:8] == sch_cmp_key_r1[8*index+:8]) ||
          (index[SCH_KEYLEN_W-1:0] >= sch_cmp_keylen_r1);
    end
  end

  wire sch_cmp_len_ok_r1 = ({1'b0, sch_cmp_slot_rdata[5:0]} + 1'b1) == sch_cmp_keylen_r1;

  // Stage 2 registers
  reg sch_cmp_valid_r2;
  reg [SCH_MEM_TAG_W-1:0] sch_cmp_tag_r2;
  reg [SCH_MEM_ERR_W-1:0] sch_cmp_err_r2;
  reg [SCH_KEY_BYTES-1:0] sch_cmp_byte_ok_r2;
  reg sch_cmp_len_ok_r2;
  reg [SCH_PTR_SLOT_W-1:0] sch_cmp_slot_r2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cmp_valid_r2 <= 1'b0;
    end else begin
      sch_cmp_valid_r2 <= sch_cmp_valid_r1;
    end
  end

  always @(posedge clk) begin
    if (sch_cmp_valid_r1) begin
      sch_cmp_tag_r2 <= sch_cmp_tag_r1;
      sch_cmp_err_r2 <= sch_cmp_err_r1;
      sch_cmp_byte_ok_r2 <= sch_cmp_byte_ok_r1;
      sch_cmp_len_ok_r2 <= sch_cmp_len_ok_r1;
      sch_cmp_slot_r2 <= sch_cmp_slot_rdata;
    end
  end

  // Report the record to its job
  assign sch_cmp_ru_valid = sch_cmp_valid_r2;
  assign sch_cmp_ru_job   = sch_cmp_tag_r2[SCH_MEM_TAG_W-1-:SCH_CMP_JOB_W];
  assign sch_cmp_ru_index = sch_cmp_tag_r2[SCH_CMP_PAIR_IDX_W-1:0];
  assign sch_cmp_ru_match = (&sch_cmp_byte_ok_r2) && sch_cmp_len_ok_r2;
  assign sch_cmp_ru_err   = sch_cmp_err_r2;
  assign sch_cmp_ru_slot  = sch_cmp_slot_r2;

  // Log a failed record read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cmp_reg_err_valid <= 1'b0;
      sch_cmp_reg_err_code  <= {SCH_ERR_CODE_W{1'b0}};
      sch_cmp_reg_err_info  <= {SCH_ERR_INFO_W{1'b0}};
    end else begin
      sch_cmp_reg_err_valid <= sch_cmp_valid_r2 && (sch_cmp_err_r2 != SCH_MEM_OK);
      sch_cmp_reg_err_code  <= SCH_ERR_RECORD_ERROR;
      sch_cmp_reg_err_info  <= {sch_cmp_slot_r2[SCH_PTR_W-1:6], 6'd0};
    end
  end

endmodule
