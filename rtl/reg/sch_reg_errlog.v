// Error log FIFO
module sch_reg_errlog #(
    parameter integer SOURCES = 8
) (
    clk,
    rst_n,
    sch_reg_err_valid,
    sch_reg_err_unit,
    sch_reg_err_code,
    sch_reg_err_info,
    sch_reg_errlog_pop,
    sch_reg_errlog_ovf_clear,
    sch_reg_errlog_count,
    sch_reg_errlog_info,
    sch_reg_errlog_code,
    sch_reg_errlog_unit,
    sch_reg_errlog_overflow
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_regs.vh"

  input wire clk;
  input wire rst_n;

  input wire [SOURCES-1:0] sch_reg_err_valid;
  input wire [SCH_REG_ERRLOG_UNIT_W*SOURCES-1:0] sch_reg_err_unit;
  input wire [SCH_ERR_CODE_W*SOURCES-1:0] sch_reg_err_code;
  input wire [SCH_ERR_INFO_W*SOURCES-1:0] sch_reg_err_info;

  input wire sch_reg_errlog_pop;
  input wire sch_reg_errlog_ovf_clear;

  output reg [SCH_REG_ERRLOG_COUNT_W-1:0] sch_reg_errlog_count;
  output wire [SCH_ERR_INFO_W-1:0] sch_reg_errlog_info;
  output wire [SCH_ERR_CODE_W-1:0] sch_reg_errlog_code;
  output wire [SCH_REG_ERRLOG_UNIT_W-1:0] sch_reg_errlog_unit;
  output reg [SCH_REG_DATA_W-1:0] sch_reg_errlog_overflow;

  localparam integer DEPTH = SCH_REG_ERRLOG_DEPTH;
  localparam integer PTR_W = 5;
  localparam integer REC_W = 4 + SCH_ERR_CODE_W + SCH_ERR_INFO_W;
  localparam integer POS_W = 4;

  // Register the records
  reg     [      SOURCES-1:0] in_valid_s1;
  reg     [REC_W*SOURCES-1:0] in_rec_s1;
  integer                     src;

  // Count the records ahead of each source one stage early
  // The placing logic below decodes a slot for every entry, and counting
  // the arrivals in the same cycle put an adder chain ahead of that decode.
  reg     [POS_W*SOURCES-1:0] ahead_s0;
  reg     [        POS_W-1:0] arrived_s0;
  reg     [POS_W*SOURCES-1:0] ahead_s1;
  reg     [        POS_W-1:0] arrived_s1;

  always @* begin
    arrived_s0 = {POS_W{1'b0}};
    for (src = 0; src < SOURCES; src = src + 1) begin
      ahead_s0[src*POS_W+:POS_W] = arrived_s0;
      if (sch_reg_err_valid[src]) begin
        arrived_s0 = arrived_s0 + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= {SOURCES{1'b0}};
      ahead_s1 <= {(POS_W * SOURCES) {1'b0}};
      arrived_s1 <= {POS_W{1'b0}};
    end else begin
      in_valid_s1 <= sch_reg_err_valid;
      ahead_s1 <= ahead_s0;
      arrived_s1 <= arrived_s0;
    end
  end

  always @(posedge clk) begin
    for (src = 0; src < SOURCES; src = src + 1) begin
      in_rec_s1[src*REC_W+:REC_W] <= {
        sch_reg_err_unit[src*4+:4], sch_reg_err_code[src*8+:8], sch_reg_err_info[src*48+:48]
      };
    end
  end

  // Place every record of this cycle
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg [REC_W-1:0] entries[0:DEPTH-1];
  reg [SOURCES-1:0] accept;
  reg [PTR_W-1:0] slot[0:SOURCES-1];
  reg [POS_W-1:0] arrived;
  reg [POS_W-1:0] taken;

  wire [5:0] free = DEPTH[5:0] - sch_reg_errlog_count;
  wire pop_live = sch_reg_errlog_pop && (sch_reg_errlog_count != 6'd0);

  always @* begin
    arrived = arrived_s1;
    for (src = 0; src < SOURCES; src = src + 1) begin
      accept[src] = in_valid_s1[src] && ({2'b00, ahead_s1[src*POS_W+:POS_W]} < free);
      slot[src]   = wr_ptr + {1'b0, ahead_s1[src*POS_W+:POS_W]};
    end
    taken = ({2'b00, arrived} > free) ? free[POS_W-1:0] : arrived;
  end

  // Store accepted records
  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      for (src = 0; src < SOURCES; src = src + 1) begin
        if (accept[src] && (slot[src] == entry[PTR_W-1:0])) begin
          entries[entry] <= in_rec_s1[src*REC_W+:REC_W];
        end
      end
    end
  end

  // Move the pointers and count the drops
  // The drops are the arrivals beyond the free entries, which keeps the
  // accept chain above off the path into the 32-bit counter
  wire [ 5:0] arrived_wide = {{(6 - POS_W) {1'b0}}, arrived};
  wire [ 5:0] beyond = (arrived_wide > free) ? (arrived_wide - free) : 6'd0;
  wire [31:0] dropped = {26'd0, beyond};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      sch_reg_errlog_count <= 6'd0;
      sch_reg_errlog_overflow <= 32'd0;
    end else begin
      wr_ptr <= wr_ptr + {1'b0, taken};
      if (pop_live) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      sch_reg_errlog_count <= sch_reg_errlog_count + {2'b00, taken} - {5'd0, pop_live};
      if (sch_reg_errlog_ovf_clear) begin
        sch_reg_errlog_overflow <= dropped;
      end else begin
        sch_reg_errlog_overflow <= sch_reg_errlog_overflow + dropped;
      end
    end
  end

  // Show the oldest record, zero while empty
  wire [REC_W-1:0] head = (sch_reg_errlog_count != 6'd0) ? entries[rd_ptr] : {REC_W{1'b0}};

  assign sch_reg_errlog_unit = head[REC_W-1-:4];
  assign sch_reg_errlog_code = head[SCH_ERR_INFO_W+:SCH_ERR_CODE_W];
  assign sch_reg_errlog_info = head[SCH_ERR_INFO_W-1:0];

endmodule
