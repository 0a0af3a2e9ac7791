// Region claim at the start of a time of use
module sch_reg_claim (
    clk,
    rst_n,
    sch_reg_claim_start,
    sch_reg_claim_two,
    sch_reg_claim_base0,
    sch_reg_claim_mask0,
    sch_reg_claim_base1,
    sch_reg_claim_mask1,
    sch_reg_claim_done,
    sch_reg_claim_lost,
    sch_reg_claim_valid,
    sch_reg_claim_base,
    sch_reg_claim_mask,
    sch_reg_claim_taken,
    sch_reg_claim_drained,
    sch_fau_reg_err_valid,
    sch_fau_reg_err_code,
    sch_fau_reg_err_info
);

  `include "sch_defs.vh"

  input wire clk;
  input wire rst_n;

  // Claim from the queue or table registers
  input wire sch_reg_claim_start;
  input wire sch_reg_claim_two;
  input wire [SCH_LINE_W-1:0] sch_reg_claim_base0;
  input wire [SCH_LINE_W-1:0] sch_reg_claim_mask0;
  input wire [SCH_LINE_W-1:0] sch_reg_claim_base1;
  input wire [SCH_LINE_W-1:0] sch_reg_claim_mask1;
  output reg sch_reg_claim_done;
  output reg sch_reg_claim_lost;

  // Drain requests to the maintenance sequencer
  output reg sch_reg_claim_valid;
  output wire [SCH_LINE_W-1:0] sch_reg_claim_base;
  output wire [SCH_LINE_W-1:0] sch_reg_claim_mask;
  input wire sch_reg_claim_taken;
  input wire sch_reg_claim_drained;

  // Error records of sch_fau
  input wire sch_fau_reg_err_valid;
  input wire [SCH_ERR_CODE_W-1:0] sch_fau_reg_err_code;
  input wire [SCH_ERR_INFO_W-1:0] sch_fau_reg_err_info;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_DRAIN = 2'd1;
  localparam [1:0] ST_SETTLE = 2'd2;

  // Cycles after the last drain ends in which a LINE_LOST record of it can
  // still be on its way through the error-log merge of sch_fau
  localparam [3:0] SETTLE_CYCLES = 4'd15;

  reg [1:0] state;
  reg second;
  reg two;
  reg [3:0] settle;
  reg [SCH_LINE_W-1:0] base0;
  reg [SCH_LINE_W-1:0] mask0;
  reg [SCH_LINE_W-1:0] base1;
  reg [SCH_LINE_W-1:0] mask1;

  always @(posedge clk) begin
    if (sch_reg_claim_start) begin
      base0 <= sch_reg_claim_base0 & ~sch_reg_claim_mask0;
      mask0 <= sch_reg_claim_mask0;
      base1 <= sch_reg_claim_base1 & ~sch_reg_claim_mask1;
      mask1 <= sch_reg_claim_mask1;
    end
  end

  assign sch_reg_claim_base = second ? base1 : base0;
  assign sch_reg_claim_mask = second ? mask1 : mask0;

  // Match a lost line against the claimed regions. The record holds the
  // byte address, whose offset bits are not compared.
  wire [SCH_LINE_W-1:0] lost_line = sch_fau_reg_err_info[SCH_LINE_W+5:6];
  /* verilator lint_off UNUSEDSIGNAL */
  wire lost_offset = ^sch_fau_reg_err_info[5:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire lost_here = sch_fau_reg_err_valid && (sch_fau_reg_err_code == SCH_ERR_LINE_LOST) &&
      (((lost_line & ~mask0) == base0) || (two && ((lost_line & ~mask1) == base1)));

  // Drain each region in turn, then give the records time to arrive
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      second <= 1'b0;
      two <= 1'b0;
      settle <= 4'd0;
      sch_reg_claim_valid <= 1'b0;
      sch_reg_claim_done <= 1'b0;
      sch_reg_claim_lost <= 1'b0;
    end else begin
      sch_reg_claim_done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (sch_reg_claim_start) begin
            two <= sch_reg_claim_two;
            second <= 1'b0;
            sch_reg_claim_lost <= 1'b0;
            sch_reg_claim_valid <= 1'b1;
            state <= ST_DRAIN;
          end
        end

        ST_DRAIN: begin
          if (sch_reg_claim_taken) begin
            sch_reg_claim_valid <= 1'b0;
          end
          if (sch_reg_claim_drained) begin
            if (two && !second) begin
              second <= 1'b1;
              sch_reg_claim_valid <= 1'b1;
            end else begin
              settle <= SETTLE_CYCLES;
              state  <= ST_SETTLE;
            end
          end
        end

        ST_SETTLE: begin
          settle <= settle - 4'd1;
          if (settle == 4'd0) begin
            sch_reg_claim_done <= 1'b1;
            state <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase

      if ((state != ST_IDLE) && lost_here) begin
        sch_reg_claim_lost <= 1'b1;
      end
    end
  end

endmodule
