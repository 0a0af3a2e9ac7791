// Far-atomic unit table maintenance
module sch_fau_maint #(
    parameter integer LINES    = 256,
    parameter integer SET_WAYS = 8
) (
    clk,
    rst_n,
    sch_reg_fau_mnt_valid,
    sch_fau_reg_mnt_ready,
    sch_reg_fau_mnt_op,
    sch_reg_fau_mnt_base,
    sch_reg_fau_mnt_mask,
    sch_reg_fau_mnt_base1,
    sch_reg_fau_mnt_mask1,
    sch_fau_reg_mnt_done,
    sch_fau_reg_mnt_lost,
    sch_fau_maint_sweep_valid,
    sch_fau_maint_sweep_set,
    sch_fau_maint_sweep_base,
    sch_fau_maint_sweep_mask,
    sch_fau_alloc_sweep_ready,
    sch_fau_alloc_inval_busy,
    sch_fau_maint_flush_start,
    sch_fau_sched_flush_busy,
    sch_fau_sched_err_valid,
    sch_fau_sched_err_code,
    sch_fau_sched_err_info,
    sch_fau_sched_log_busy,
    sch_fau_maint_epoch,
    sch_fau_host_prior_open,
    sch_fau_far_prior_open
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"

  localparam integer SET_COUNT = LINES / SET_WAYS;
  localparam integer SET_W = $clog2(SET_COUNT);
  localparam integer SET_LAST = SET_COUNT - 1;

  input wire clk;
  input wire rst_n;

  // Requests from the register block
  input wire sch_reg_fau_mnt_valid;
  output reg sch_fau_reg_mnt_ready;
  input wire [SCH_MNT_OP_W-1:0] sch_reg_fau_mnt_op;
  input wire [SCH_LINE_W-1:0] sch_reg_fau_mnt_base;
  input wire [SCH_LINE_W-1:0] sch_reg_fau_mnt_mask;
  input wire [SCH_LINE_W-1:0] sch_reg_fau_mnt_base1;
  input wire [SCH_LINE_W-1:0] sch_reg_fau_mnt_mask1;
  output reg sch_fau_reg_mnt_done;
  output reg sch_fau_reg_mnt_lost;

  // Tag sweep through allocation
  output reg sch_fau_maint_sweep_valid;
  output reg [SET_W-1:0] sch_fau_maint_sweep_set;
  output reg [SCH_LINE_W-1:0] sch_fau_maint_sweep_base;
  output reg [SCH_LINE_W-1:0] sch_fau_maint_sweep_mask;
  input wire sch_fau_alloc_sweep_ready;
  input wire sch_fau_alloc_inval_busy;

  // Write drain
  output reg sch_fau_maint_flush_start;
  input wire sch_fau_sched_flush_busy;

  // Error records of the scheduler, before the error-log merge
  input wire sch_fau_sched_err_valid;
  input wire [SCH_ERR_CODE_W-1:0] sch_fau_sched_err_code;
  input wire [SCH_ERR_INFO_W-1:0] sch_fau_sched_err_info;
  input wire sch_fau_sched_log_busy;

  // Claim epoch of new host transactions and far requests, and an open one
  // of the other epoch
  output reg sch_fau_maint_epoch;
  input wire sch_fau_host_prior_open;
  input wire sch_fau_far_prior_open;

  localparam [2:0] MNT_IDLE = 3'd0;
  localparam [2:0] MNT_START = 3'd1;
  localparam [2:0] MNT_SWEEP = 3'd2;
  localparam [2:0] MNT_SETTLE = 3'd3;
  localparam [2:0] MNT_WAIT = 3'd4;
  localparam [2:0] MNT_CLAIM = 3'd5;
  localparam [2:0] MNT_PRIOR = 3'd6;

  // Cycles from the last sweep handshake to its drain marks being visible
  localparam [2:0] SETTLE_CYCLES = 3'd5;

  // Cycles for a region that the register block has just claimed to reach
  // the host and far region checks, which compare each request once, on entry
  localparam [2:0] CLAIM_CYCLES = 3'd6;

  reg [2:0] state;
  reg invalidate;
  reg [2:0] settle;
  reg lost;
  reg two;
  reg second;
  reg [SCH_LINE_W-1:0] base0;
  reg [SCH_LINE_W-1:0] mask0;
  reg [SCH_LINE_W-1:0] base1;
  reg [SCH_LINE_W-1:0] mask1;

  wire sweep_fire = sch_fau_maint_sweep_valid && sch_fau_alloc_sweep_ready;

  // A claim names a second region, swept after the first in the same drain
  wire [SCH_LINE_W-1:0] req_base0 = sch_reg_fau_mnt_base & ~sch_reg_fau_mnt_mask;
  wire [SCH_LINE_W-1:0] req_base1 = sch_reg_fau_mnt_base1 & ~sch_reg_fau_mnt_mask1;
  wire req_two = (sch_reg_fau_mnt_op == SCH_MNT_CLAIM) &&
      ((req_base1 != req_base0) || (sch_reg_fau_mnt_mask1 != sch_reg_fau_mnt_mask));

  // Match a lost line of the scheduler against the regions. The record holds
  // the byte address, whose offset bits are not compared.
  wire [SCH_LINE_W-1:0] lost_line = sch_fau_sched_err_info[SCH_LINE_W+5:6];
  /* verilator lint_off UNUSEDSIGNAL */
  wire lost_offset = ^sch_fau_sched_err_info[5:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire lost_here = sch_fau_sched_err_valid && (sch_fau_sched_err_code == SCH_ERR_LINE_LOST) &&
      (((lost_line & ~mask0) == base0) || (two && ((lost_line & ~mask1) == base1)));

  // A lost line of the region keeps its way busy, and so the invalidate
  // unfinished, until its record leaves the log pick. The last two stages
  // of that record are waited for here, so the answer never leaves ahead of it.
  wire finished = !sch_fau_sched_flush_busy && !(invalidate && sch_fau_alloc_inval_busy) &&
      !sch_fau_sched_log_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= MNT_IDLE;
      invalidate <= 1'b0;
      settle <= 3'd0;
      sch_fau_reg_mnt_ready <= 1'b0;
      sch_fau_reg_mnt_done <= 1'b0;
      sch_fau_reg_mnt_lost <= 1'b0;
      lost <= 1'b0;
      two <= 1'b0;
      second <= 1'b0;
      base0 <= {SCH_LINE_W{1'b0}};
      mask0 <= {SCH_LINE_W{1'b0}};
      base1 <= {SCH_LINE_W{1'b0}};
      mask1 <= {SCH_LINE_W{1'b0}};
      sch_fau_maint_sweep_valid <= 1'b0;
      sch_fau_maint_sweep_set <= {SET_W{1'b0}};
      sch_fau_maint_sweep_base <= {SCH_LINE_W{1'b0}};
      sch_fau_maint_sweep_mask <= {SCH_LINE_W{1'b0}};
      sch_fau_maint_flush_start <= 1'b0;
      sch_fau_maint_epoch <= 1'b0;
    end else begin
      sch_fau_reg_mnt_done <= 1'b0;
      sch_fau_reg_mnt_lost <= 1'b0;
      sch_fau_maint_flush_start <= 1'b0;
      case (state)
        MNT_IDLE: begin
          sch_fau_reg_mnt_ready <= 1'b1;
          if (sch_reg_fau_mnt_valid && sch_fau_reg_mnt_ready) begin
            sch_fau_reg_mnt_ready <= 1'b0;
            invalidate <= (sch_reg_fau_mnt_op == SCH_MNT_INVALIDATE) ||
                (sch_reg_fau_mnt_op == SCH_MNT_CLAIM);
            sch_fau_maint_sweep_base <= req_base0;
            sch_fau_maint_sweep_mask <= sch_reg_fau_mnt_mask;
            base0 <= req_base0;
            mask0 <= sch_reg_fau_mnt_mask;
            base1 <= req_base1;
            mask1 <= sch_reg_fau_mnt_mask1;
            two <= req_two;
            second <= req_two;
            lost <= 1'b0;
            settle <= CLAIM_CYCLES;
            state <= (sch_reg_fau_mnt_op == SCH_MNT_CLAIM) ? MNT_CLAIM : MNT_START;
          end
        end

        // Start a new epoch once the host and far region checks refuse the
        // region. Requests accepted up to this point may have passed those
        // checks, so they are the ones the claim waits for.
        MNT_CLAIM: begin
          settle <= settle - 3'd1;
          if (settle == 3'd0) begin
            sch_fau_maint_epoch <= ~sch_fau_maint_epoch;
            state <= MNT_PRIOR;
          end
        end

        // Let every host transaction and far request of the old epoch finish
        // first, so that none of them brings a line of the region back after
        // the sweep. Later traffic on other lines does not hold the claim.
        MNT_PRIOR: begin
          if (!sch_fau_host_prior_open && !sch_fau_far_prior_open) begin
            state <= MNT_START;
          end
        end

        // Snapshot the posted writes, then sweep the sets for invalidate
        MNT_START: begin
          sch_fau_maint_flush_start <= 1'b1;
          sch_fau_maint_sweep_set   <= {SET_W{1'b0}};
          if (invalidate) begin
            sch_fau_maint_sweep_valid <= 1'b1;
            state <= MNT_SWEEP;
          end else begin
            settle <= SETTLE_CYCLES;
            state  <= MNT_SETTLE;
          end
        end

        // Sweep the second region of a claim right after the first
        MNT_SWEEP: begin
          if (sweep_fire) begin
            sch_fau_maint_sweep_set <= sch_fau_maint_sweep_set + 1'b1;
            if (sch_fau_maint_sweep_set == SET_LAST[SET_W-1:0]) begin
              if (second) begin
                second <= 1'b0;
                sch_fau_maint_sweep_set <= {SET_W{1'b0}};
                sch_fau_maint_sweep_base <= base1;
                sch_fau_maint_sweep_mask <= mask1;
              end else begin
                sch_fau_maint_sweep_valid <= 1'b0;
                settle <= SETTLE_CYCLES;
                state <= MNT_SETTLE;
              end
            end
          end
        end

        MNT_SETTLE: begin
          settle <= settle - 3'd1;
          if (settle == 3'd0) begin
            state <= MNT_WAIT;
          end
        end

        MNT_WAIT: begin
          if (finished) begin
            sch_fau_reg_mnt_done <= 1'b1;
            sch_fau_reg_mnt_lost <= lost;
            state <= MNT_IDLE;
          end
        end

        default: state <= MNT_IDLE;
      endcase

      // Collect the lost lines of the regions for the answer
      if ((state != MNT_IDLE) && lost_here) begin
        lost <= 1'b1;
      end
    end
  end

endmodule
