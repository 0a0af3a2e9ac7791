// Record fetch issue
module sch_cmp_fetch (
    input wire clk,
    input wire rst_n,

    input  wire         sch_cmp_fl_push,
    input  wire [524:0] sch_cmp_fl_data,
    output wire [  2:0] sch_cmp_fl_count,

    output reg         sch_cmp_mem_rd_valid,
    input  wire        sch_mem_cmp_rd_ready,
    output reg  [41:0] sch_cmp_mem_rd_addr,
    output reg  [ 7:0] sch_cmp_mem_rd_tag,

    output wire        sch_cmp_slot_wen,
    output wire [ 7:0] sch_cmp_slot_waddr,
    output wire [63:0] sch_cmp_slot_wdata
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_cmp_defs.vh"

  integer index;

  // Lines with tag hits, oldest first
  wire [SCH_CMP_FL_W-1:0] sch_cmp_head;
  wire sch_cmp_pop;
  wire sch_cmp_head_valid;
  wire sch_cmp_list_full;

  sch_fifo #(
      .WIDTH  (SCH_CMP_FL_W),
      .DEPTH  (SCH_CMP_FETCH_DEPTH),
      .COUNT_W(SCH_CMP_FETCH_COUNT_W)
  ) u_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (sch_cmp_fl_push),
      .push_data (sch_cmp_fl_data),
      .pop       (sch_cmp_pop),
      .head_valid(sch_cmp_head_valid),
      .head_data (sch_cmp_head),
      .full      (sch_cmp_list_full),
      .count     (sch_cmp_fl_count)
  );

  wire unused_ok = sch_cmp_list_full;
  wire [SCH_DATA_W-1:0] sch_cmp_head_line = sch_cmp_head[SCH_DATA_W-1:0];
  wire [SCH_PTR_SLOTS-1:0] sch_cmp_head_mask = sch_cmp_head[SCH_CMP_FL_MASK_LSB+:SCH_PTR_SLOTS];
  wire sch_cmp_head_bucket = sch_cmp_head[SCH_CMP_FL_BUCKET_BIT];
  wire [SCH_CMP_JOB_W-1:0] sch_cmp_head_job = sch_cmp_head[SCH_CMP_FL_JOB_LSB+:SCH_CMP_JOB_W];

  // Slots of the head line already sent
  reg [SCH_PTR_SLOTS-1:0] sch_cmp_sent;
  wire [SCH_PTR_SLOTS-1:0] sch_cmp_left = sch_cmp_head_mask & ~sch_cmp_sent;

  // Pick the lowest slot left, and see whether it is the last
  reg [SCH_SLOT_IDX_W-1:0] sch_cmp_slot;
  reg [SCH_PTR_SLOTS-1:0] sch_cmp_slot_bit;

  always @* begin
    sch_cmp_slot = {SCH_SLOT_IDX_W{1'b0}};
    for (index = SCH_PTR_SLOTS - 1; index >= 0; index = index - 1) begin
      if (sch_cmp_left[index]) begin
        sch_cmp_slot = index[SCH_SLOT_IDX_W-1:0];
      end
    end
    sch_cmp_slot_bit = {{(SCH_PTR_SLOTS - 1) {1'b0}}, 1'b1} << sch_cmp_slot;
  end

  wire sch_cmp_last_slot = ((sch_cmp_left & ~sch_cmp_slot_bit) == {SCH_PTR_SLOTS{1'b0}});
  wire [SCH_PTR_SLOT_W-1:0] sch_cmp_slot_word =
      sch_cmp_head_line[SCH_PTR_SLOT_W*sch_cmp_slot+:SCH_PTR_SLOT_W];

  // Issue one fetch a cycle
  wire sch_cmp_issue = sch_cmp_head_valid && (!sch_cmp_mem_rd_valid || sch_mem_cmp_rd_ready);
  wire [SCH_MEM_TAG_W-1:0] sch_cmp_tag = {sch_cmp_head_job, sch_cmp_head_bucket, sch_cmp_slot};

  assign sch_cmp_pop = sch_cmp_issue && sch_cmp_last_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cmp_sent <= {SCH_PTR_SLOTS{1'b0}};
      sch_cmp_mem_rd_valid <= 1'b0;
      sch_cmp_mem_rd_addr <= {SCH_LINE_W{1'b0}};
      sch_cmp_mem_rd_tag <= {SCH_MEM_TAG_W{1'b0}};
    end else begin
      if (sch_cmp_issue) begin
        sch_cmp_sent <= sch_cmp_last_slot ? {SCH_PTR_SLOTS{1'b0}} : (sch_cmp_sent | sch_cmp_slot_bit);
        sch_cmp_mem_rd_valid <= 1'b1;
        sch_cmp_mem_rd_addr <= sch_cmp_slot_word[SCH_PTR_W-1:SCH_PTR_W-SCH_LINE_W];
        sch_cmp_mem_rd_tag <= sch_cmp_tag;
      end else if (sch_mem_cmp_rd_ready) begin
        sch_cmp_mem_rd_valid <= 1'b0;
      end
    end
  end

  // Keep the slot for the record compare
  assign sch_cmp_slot_wen   = sch_cmp_issue;
  assign sch_cmp_slot_waddr = sch_cmp_tag;
  assign sch_cmp_slot_wdata = sch_cmp_slot_word;

endmodule
