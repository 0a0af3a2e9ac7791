// Table flush and invalidate sequencer
module sch_reg_maint (
    clk,
    rst_n,
    sch_reg_maint_start,
    sch_reg_maint_table,
    sch_reg_maint_flush,
    sch_reg_maint_inval,
    sch_reg_maint_flush_busy,
    sch_reg_maint_inval_busy,
    sch_reg_maint_rd_req,
    sch_reg_maint_rd_table,
    sch_reg_maint_rd_done,
    sch_reg_maint_rd_row,
    sch_reg_fau_mnt_valid,
    sch_fau_reg_mnt_ready,
    sch_reg_fau_mnt_op,
    sch_reg_fau_mnt_base,
    sch_reg_fau_mnt_mask,
    sch_reg_fau_mnt_base1,
    sch_reg_fau_mnt_mask1,
    sch_fau_reg_mnt_done,
    sch_fau_reg_mnt_lost,
    sch_reg_claim_valid,
    sch_reg_claim_base,
    sch_reg_claim_mask,
    sch_reg_claim_other_base,
    sch_reg_claim_other_mask,
    sch_reg_claim_taken,
    sch_reg_claim_drained,
    sch_reg_claim_drain_lost
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_regs.vh"

  input wire clk;
  input wire rst_n;

  // Requests from the table control registers
  input wire sch_reg_maint_start;
  input wire [SCH_TABLE_W-1:0] sch_reg_maint_table;
  input wire sch_reg_maint_flush;
  input wire sch_reg_maint_inval;

  output reg [SCH_TABLES-1:0] sch_reg_maint_flush_busy;
  output reg [SCH_TABLES-1:0] sch_reg_maint_inval_busy;

  // Region read from the descriptor store
  output reg sch_reg_maint_rd_req;
  output wire [SCH_TABLE_W-1:0] sch_reg_maint_rd_table;
  input wire sch_reg_maint_rd_done;
  input wire [SCH_DESC_W-1:0] sch_reg_maint_rd_row;

  // Requests to sch_fau
  output reg sch_reg_fau_mnt_valid;
  input wire sch_fau_reg_mnt_ready;
  output reg [SCH_MNT_OP_W-1:0] sch_reg_fau_mnt_op;
  output reg [SCH_LINE_W-1:0] sch_reg_fau_mnt_base;
  output reg [SCH_LINE_W-1:0] sch_reg_fau_mnt_mask;
  output reg [SCH_LINE_W-1:0] sch_reg_fau_mnt_base1;
  output reg [SCH_LINE_W-1:0] sch_reg_fau_mnt_mask1;
  input wire sch_fau_reg_mnt_done;
  input wire sch_fau_reg_mnt_lost;

  // Region drains of a queue or move log claim, served ahead of the tables
  input wire sch_reg_claim_valid;
  input wire [SCH_LINE_W-1:0] sch_reg_claim_base;
  input wire [SCH_LINE_W-1:0] sch_reg_claim_mask;
  input wire [SCH_LINE_W-1:0] sch_reg_claim_other_base;
  input wire [SCH_LINE_W-1:0] sch_reg_claim_other_mask;
  output wire sch_reg_claim_taken;
  output wire sch_reg_claim_drained;
  output wire sch_reg_claim_drain_lost;

  localparam integer FIFO_DEPTH = SCH_TABLES;
  localparam integer PTR_W = 6;
  localparam integer STASH_LINES_W = 3;

  // Sequencer states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DESC = 3'd1;
  localparam [2:0] ST_BUCKETS = 3'd2;
  localparam [2:0] ST_BUCKETS_WAIT = 3'd3;
  localparam [2:0] ST_STASH = 3'd4;
  localparam [2:0] ST_STASH_WAIT = 3'd5;
  localparam [2:0] ST_CLAIM = 3'd6;
  localparam [2:0] ST_CLAIM_WAIT = 3'd7;

  // Request FIFO, at most one entry per table
  reg [      6:0] fifo_mem    [0:FIFO_DEPTH-1];
  reg [PTR_W-1:0] fifo_wr_ptr;
  reg [PTR_W-1:0] fifo_rd_ptr;
  reg [      6:0] fifo_count;
  reg [      2:0] state;

  always @(posedge clk) begin
    if (sch_reg_maint_start) begin
      fifo_mem[fifo_wr_ptr] <= {sch_reg_maint_inval, sch_reg_maint_table};
    end
  end

  // Head entry and its completion
  wire [6:0] fifo_head = fifo_mem[fifo_rd_ptr];
  wire finish = (state == ST_STASH_WAIT) && sch_fau_reg_mnt_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
      fifo_count  <= 7'd0;
    end else begin
      if (sch_reg_maint_start) begin
        fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      end
      if (finish) begin
        fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
      end
      fifo_count <= fifo_count + {6'd0, sch_reg_maint_start} - {6'd0, finish};
    end
  end

  assign sch_reg_maint_rd_table = fifo_head[5:0];

  // Busy flags per table
  integer table_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_reg_maint_flush_busy <= 64'd0;
      sch_reg_maint_inval_busy <= 64'd0;
    end else begin
      for (table_index = 0; table_index < SCH_TABLES; table_index = table_index + 1) begin
        if (finish && (fifo_head[5:0] == table_index[5:0])) begin
          sch_reg_maint_flush_busy[table_index] <= 1'b0;
          sch_reg_maint_inval_busy[table_index] <= 1'b0;
        end
        if (sch_reg_maint_start && (sch_reg_maint_table == table_index[5:0])) begin
          sch_reg_maint_flush_busy[table_index] <= sch_reg_maint_flush;
          sch_reg_maint_inval_busy[table_index] <= sch_reg_maint_inval;
        end
      end
    end
  end

  // Bucket region mask from LOG2_BUCKETS
  wire    [SCH_DESC_LOG2_W-1:0] log2 = sch_reg_maint_rd_row[SCH_DESC_LOG2_LSB+:SCH_DESC_LOG2_W];
  reg     [     SCH_LINE_W-1:0] bucket_mask;
  integer                       bit_index;

  always @* begin
    for (bit_index = 0; bit_index < SCH_LINE_W; bit_index = bit_index + 1) begin
      bucket_mask[bit_index] = (bit_index < log2);
    end
  end

  // Take a claim drain when idle
  wire claim_take = (state == ST_IDLE) && sch_reg_claim_valid;

  assign sch_reg_claim_taken = claim_take;
  assign sch_reg_claim_drained = (state == ST_CLAIM_WAIT) && sch_fau_reg_mnt_done;
  assign sch_reg_claim_drain_lost = sch_fau_reg_mnt_lost;

  // Region of each request
  reg [SCH_LINE_W-1:0] bucket_base;
  reg [SCH_LINE_W-1:0] stash_base;

  always @(posedge clk) begin
    if (sch_reg_maint_rd_done) begin
      bucket_base <= sch_reg_maint_rd_row[SCH_DESC_BASE_LSB+:SCH_DESC_BASE_W] & ~bucket_mask;
      stash_base <= sch_reg_maint_rd_row[SCH_DESC_STASH_LSB+:SCH_DESC_STASH_W] &
          ~{{(SCH_LINE_W - STASH_LINES_W) {1'b0}}, {STASH_LINES_W{1'b1}}};
      sch_reg_fau_mnt_mask <= bucket_mask;
    end else if (state == ST_BUCKETS_WAIT) begin
      sch_reg_fau_mnt_mask <= {{(SCH_LINE_W - STASH_LINES_W) {1'b0}}, {STASH_LINES_W{1'b1}}};
    end else if (claim_take) begin
      sch_reg_fau_mnt_mask <= sch_reg_claim_mask;
    end
  end

  // Second region of a claim, which sch_fau reads for claims only
  always @(posedge clk) begin
    if (claim_take) begin
      sch_reg_fau_mnt_base1 <= sch_reg_claim_other_base;
      sch_reg_fau_mnt_mask1 <= sch_reg_claim_other_mask;
    end
  end

  // Send the bucket region, then the stash
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      sch_reg_maint_rd_req <= 1'b0;
      sch_reg_fau_mnt_valid <= 1'b0;
      sch_reg_fau_mnt_op <= SCH_MNT_FLUSH;
      sch_reg_fau_mnt_base <= {SCH_LINE_W{1'b0}};
    end else begin
      sch_reg_maint_rd_req <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (sch_reg_claim_valid) begin
            sch_reg_fau_mnt_valid <= 1'b1;
            sch_reg_fau_mnt_op <= SCH_MNT_CLAIM;
            sch_reg_fau_mnt_base <= sch_reg_claim_base;
            state <= ST_CLAIM;
          end else if (fifo_count != 7'd0) begin
            sch_reg_maint_rd_req <= 1'b1;
            state <= ST_DESC;
          end
        end
        ST_DESC: begin
          if (sch_reg_maint_rd_done) begin
            state <= ST_BUCKETS;
          end
        end
        ST_BUCKETS: begin
          sch_reg_fau_mnt_valid <= 1'b1;
          sch_reg_fau_mnt_op <= fifo_head[6] ? SCH_MNT_INVALIDATE : SCH_MNT_FLUSH;
          sch_reg_fau_mnt_base <= bucket_base;
          if (sch_reg_fau_mnt_valid && sch_fau_reg_mnt_ready) begin
            sch_reg_fau_mnt_valid <= 1'b0;
            state <= ST_BUCKETS_WAIT;
          end
        end
        ST_BUCKETS_WAIT: begin
          if (sch_fau_reg_mnt_done) begin
            state <= ST_STASH;
          end
        end
        ST_STASH: begin
          sch_reg_fau_mnt_valid <= 1'b1;
          sch_reg_fau_mnt_base  <= stash_base;
          if (sch_reg_fau_mnt_valid && sch_fau_reg_mnt_ready) begin
            sch_reg_fau_mnt_valid <= 1'b0;
            state <= ST_STASH_WAIT;
          end
        end
        ST_STASH_WAIT: begin
          if (sch_fau_reg_mnt_done) begin
            state <= ST_IDLE;
          end
        end
        ST_CLAIM: begin
          if (sch_reg_fau_mnt_valid && sch_fau_reg_mnt_ready) begin
            sch_reg_fau_mnt_valid <= 1'b0;
            state <= ST_CLAIM_WAIT;
          end
        end
        ST_CLAIM_WAIT: begin
          if (sch_fau_reg_mnt_done) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // Fields that the region does not need
  wire unused_ok = ^sch_reg_maint_rd_row[SCH_DESC_W-1:SCH_DESC_MODE_LSB];

endmodule
