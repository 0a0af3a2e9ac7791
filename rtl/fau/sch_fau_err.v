// Far-atomic unit error-log merge
module sch_fau_err (
    clk,
    rst_n,
    sch_fau_host_err_valid,
    sch_fau_host_err_code,
    sch_fau_host_err_info,
    sch_fau_host_err_ready,
    sch_fau_far_err_valid,
    sch_fau_far_err_code,
    sch_fau_far_err_info,
    sch_fau_far_err_ready,
    sch_fau_sched_err_valid,
    sch_fau_sched_err_code,
    sch_fau_sched_err_info,
    sch_fau_sched_err_ready,
    sch_fau_dp_err_valid,
    sch_fau_dp_err_code,
    sch_fau_dp_err_info,
    sch_fau_reg_err_valid,
    sch_fau_reg_err_code,
    sch_fau_reg_err_info
);

  `include "sch_defs.vh"

  input wire clk;
  input wire rst_n;

  // Records from the submodules
  input wire sch_fau_host_err_valid;
  input wire [SCH_ERR_CODE_W-1:0] sch_fau_host_err_code;
  input wire [SCH_ERR_INFO_W-1:0] sch_fau_host_err_info;
  output wire sch_fau_host_err_ready;
  input wire sch_fau_far_err_valid;
  input wire [SCH_ERR_CODE_W-1:0] sch_fau_far_err_code;
  input wire [SCH_ERR_INFO_W-1:0] sch_fau_far_err_info;
  output wire sch_fau_far_err_ready;
  input wire sch_fau_sched_err_valid;
  input wire [SCH_ERR_CODE_W-1:0] sch_fau_sched_err_code;
  input wire [SCH_ERR_INFO_W-1:0] sch_fau_sched_err_info;
  output wire sch_fau_sched_err_ready;
  input wire sch_fau_dp_err_valid;
  input wire [SCH_ERR_CODE_W-1:0] sch_fau_dp_err_code;
  input wire [SCH_ERR_INFO_W-1:0] sch_fau_dp_err_info;

  // Record port to the error log
  output reg sch_fau_reg_err_valid;
  output reg [SCH_ERR_CODE_W-1:0] sch_fau_reg_err_code;
  output reg [SCH_ERR_INFO_W-1:0] sch_fau_reg_err_info;

  localparam integer ERR_SOURCES = 4;
  localparam integer ERR_W = SCH_ERR_CODE_W + SCH_ERR_INFO_W;
  localparam [1:0] ERR_DP = 2'd3;

  integer s;

  wire [ERR_SOURCES-1:0] sch_fau_err_in_valid;
  wire [ERR_W-1:0] sch_fau_err_in_record[0:ERR_SOURCES-1];
  reg [ERR_W-1:0] sch_fau_err_hold[0:ERR_SOURCES-1];
  reg [ERR_SOURCES-1:0] sch_fau_err_pending;
  reg [ERR_SOURCES-1:0] sch_fau_err_push;
  reg [ERR_SOURCES-1:0] sch_fau_err_pop;
  reg [1:0] sch_fau_err_last;
  reg [1:0] sch_fau_err_pick;
  reg [1:0] sch_fau_err_try;
  reg [2:0] sch_fau_err_step;

  assign sch_fau_err_in_valid = {
    sch_fau_dp_err_valid, sch_fau_sched_err_valid, sch_fau_far_err_valid, sch_fau_host_err_valid
  };
  assign sch_fau_err_in_record[0] = {sch_fau_host_err_code, sch_fau_host_err_info};
  assign sch_fau_err_in_record[1] = {sch_fau_far_err_code, sch_fau_far_err_info};
  assign sch_fau_err_in_record[2] = {sch_fau_sched_err_code, sch_fau_sched_err_info};
  assign sch_fau_err_in_record[3] = {sch_fau_dp_err_code, sch_fau_dp_err_info};

  // Let a source start a record only when its holding register is free and
  // none of its records is on the way. The datapath cannot wait, so its
  // record is always taken first and never finds its register full.
  assign sch_fau_host_err_ready = !sch_fau_err_pending[0] && !sch_fau_err_in_valid[0];
  assign sch_fau_far_err_ready = !sch_fau_err_pending[1] && !sch_fau_err_in_valid[1];
  assign sch_fau_sched_err_ready = !sch_fau_err_pending[2] && !sch_fau_err_in_valid[2];

  // Pick the datapath first, then round robin after the last source served
  always @(*) begin
    sch_fau_err_pick = sch_fau_err_last;
    for (s = ERR_SOURCES - 1; s >= 1; s = s - 1) begin
      sch_fau_err_step = {1'b0, sch_fau_err_last} + s[2:0];
      sch_fau_err_try = (sch_fau_err_step >= 3'd3) ? sch_fau_err_step[1:0] - 2'd3 :
          sch_fau_err_step[1:0];
      if (sch_fau_err_pending[sch_fau_err_try]) begin
        sch_fau_err_pick = sch_fau_err_try;
      end
    end
    if (sch_fau_err_pending[ERR_DP]) begin
      sch_fau_err_pick = ERR_DP;
    end
    sch_fau_err_pop = {ERR_SOURCES{1'b0}};
    sch_fau_err_pop[sch_fau_err_pick] = |sch_fau_err_pending;
    for (s = 0; s < ERR_SOURCES; s = s + 1) begin
      sch_fau_err_push[s] = sch_fau_err_in_valid[s] &&
          (!sch_fau_err_pending[s] || sch_fau_err_pop[s]);
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < ERR_SOURCES; s = s + 1) begin
      if (sch_fau_err_push[s]) begin
        sch_fau_err_hold[s] <= sch_fau_err_in_record[s];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_err_pending <= {ERR_SOURCES{1'b0}};
      sch_fau_err_last <= 2'd0;
      sch_fau_reg_err_valid <= 1'b0;
      sch_fau_reg_err_code <= {SCH_ERR_CODE_W{1'b0}};
      sch_fau_reg_err_info <= {SCH_ERR_INFO_W{1'b0}};
    end else begin
      sch_fau_err_pending <= (sch_fau_err_pending & ~sch_fau_err_pop) | sch_fau_err_push;
      sch_fau_reg_err_valid <= |sch_fau_err_pending;
      if (|sch_fau_err_pending) begin
        if (sch_fau_err_pick != ERR_DP) begin
          sch_fau_err_last <= sch_fau_err_pick;
        end
        {sch_fau_reg_err_code, sch_fau_reg_err_info} <= sch_fau_err_hold[sch_fau_err_pick];
      end
    end
  end

endmodule
