// Table enable, readiness and in-flight state
module sch_reg_tables (
    clk,
    rst_n,
    sch_reg_tctl_req,
    sch_reg_tctl_write,
    sch_reg_tctl_table,
    sch_reg_tctl_index,
    sch_reg_tctl_wdata,
    sch_reg_tctl_done,
    sch_reg_tctl_rdata,
    sch_reg_tctl_slverr,
    sch_reg_desc_ok,
    sch_reg_maint_flush_busy,
    sch_reg_maint_inval_busy,
    sch_reg_maint_start,
    sch_reg_maint_table,
    sch_reg_maint_flush,
    sch_reg_maint_inval,
    sch_reg_ctx_enable_valid,
    sch_ctx_reg_enable_ready,
    sch_reg_ctx_enable_table,
    sch_ctx_reg_ready_valid,
    sch_ctx_reg_ready_table,
    sch_ctx_reg_ready_stash_error,
    sch_ctx_reg_inflight_valid,
    sch_ctx_reg_inflight_table,
    sch_cpl_reg_stat_valid,
    sch_cpl_reg_stat_table,
    sch_cpl_reg_stat_counted,
    sch_ctx_reg_resize_valid,
    sch_ctx_reg_resize_table,
    sch_reg_resize_clear,
    sch_reg_table_ready,
    sch_reg_resize_req,
    sch_reg_desc_locked,
    sch_reg_log_claim_start,
    sch_reg_claim_done,
    sch_reg_claim_lost
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_regs.vh"

  input wire clk;
  input wire rst_n;

  // Register access to TABLE_CTRL and TABLE_STATUS
  input wire sch_reg_tctl_req;
  input wire sch_reg_tctl_write;
  input wire [SCH_TABLE_W-1:0] sch_reg_tctl_table;
  input wire [SCH_REG_TCTL_INDEX_W-1:0] sch_reg_tctl_index;
  input wire [SCH_REG_DATA_W-1:0] sch_reg_tctl_wdata;
  output reg sch_reg_tctl_done;
  output reg [SCH_REG_DATA_W-1:0] sch_reg_tctl_rdata;
  output reg sch_reg_tctl_slverr;

  input wire [SCH_TABLES-1:0] sch_reg_desc_ok;
  input wire [SCH_TABLES-1:0] sch_reg_maint_flush_busy;
  input wire [SCH_TABLES-1:0] sch_reg_maint_inval_busy;

  output reg sch_reg_maint_start;
  output reg [SCH_TABLE_W-1:0] sch_reg_maint_table;
  output reg sch_reg_maint_flush;
  output reg sch_reg_maint_inval;

  // Enable hand-off to sch_ctx
  output reg sch_reg_ctx_enable_valid;
  input wire sch_ctx_reg_enable_ready;
  output reg [SCH_TABLE_W-1:0] sch_reg_ctx_enable_table;
  input wire sch_ctx_reg_ready_valid;
  input wire [SCH_TABLE_W-1:0] sch_ctx_reg_ready_table;
  input wire sch_ctx_reg_ready_stash_error;

  // In-flight counting
  input wire sch_ctx_reg_inflight_valid;
  input wire [SCH_TABLE_W-1:0] sch_ctx_reg_inflight_table;
  input wire sch_cpl_reg_stat_valid;
  input wire [SCH_TABLE_W-1:0] sch_cpl_reg_stat_table;
  input wire sch_cpl_reg_stat_counted;

  // Resize requests
  input wire sch_ctx_reg_resize_valid;
  input wire [SCH_TABLE_W-1:0] sch_ctx_reg_resize_table;
  input wire [SCH_TABLES-1:0] sch_reg_resize_clear;

  output reg [SCH_TABLES-1:0] sch_reg_table_ready;
  output reg [SCH_TABLES-1:0] sch_reg_resize_req;
  output wire [SCH_TABLES-1:0] sch_reg_desc_locked;

  // Claim of the move log by the enable that puts it in use
  output wire sch_reg_log_claim_start;
  input wire sch_reg_claim_done;
  input wire sch_reg_claim_lost;

  localparam integer COUNT_W = SCH_REG_TSTATUS_INFLIGHT_W;

  reg [SCH_TABLES-1:0] sch_reg_table_enable;
  reg [63:0] enable_pending;
  reg [63:0] enable_busy;
  reg [63:0] stash_error;
  reg [63:0] inflight_zero;
  reg [COUNT_W-1:0] inflight[0:SCH_TABLES-1];
  integer table_index;

  // In-flight counters
  wire count_down = sch_cpl_reg_stat_valid && sch_cpl_reg_stat_counted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (table_index = 0; table_index < SCH_TABLES; table_index = table_index + 1) begin
        inflight[table_index] <= {COUNT_W{1'b0}};
      end
      inflight_zero <= {SCH_TABLES{1'b1}};
    end else begin
      for (table_index = 0; table_index < SCH_TABLES; table_index = table_index + 1) begin
        if (sch_ctx_reg_inflight_valid && (sch_ctx_reg_inflight_table == table_index[5:0]) &&
            !(count_down && (sch_cpl_reg_stat_table == table_index[5:0]))) begin
          inflight[table_index] <= inflight[table_index] + 1'b1;
          inflight_zero[table_index] <= 1'b0;
        end else if (count_down && (sch_cpl_reg_stat_table == table_index[5:0]) &&
                     !(sch_ctx_reg_inflight_valid &&
                       (sch_ctx_reg_inflight_table == table_index[5:0]))) begin
          inflight[table_index] <= inflight[table_index] - 1'b1;
          inflight_zero[table_index] <= (inflight[table_index] == {{(COUNT_W - 1) {1'b0}}, 1'b1});
        end
      end
    end
  end

  assign sch_reg_desc_locked = sch_reg_table_enable | enable_pending | enable_busy | ~inflight_zero;

  // Decode the control write
  wire       maint_busy_t = sch_reg_maint_flush_busy[sch_reg_tctl_table] ||
      sch_reg_maint_inval_busy[sch_reg_tctl_table];
  wire enabled_t = sch_reg_table_enable[sch_reg_tctl_table];
  wire running_t = enable_pending[sch_reg_tctl_table] || enable_busy[sch_reg_tctl_table];
  wire want_enable = sch_reg_tctl_wdata[SCH_REG_TCTRL_ENABLE];
  wire want_flush = sch_reg_tctl_wdata[SCH_REG_TCTRL_FLUSH];
  wire want_inval = sch_reg_tctl_wdata[SCH_REG_TCTRL_INVALIDATE];
  wire       can_enable = sch_reg_desc_ok[sch_reg_tctl_table] && inflight_zero[sch_reg_tctl_table] &&
      !maint_busy_t;
  wire ctrl_write = sch_reg_tctl_req && sch_reg_tctl_write && (sch_reg_tctl_index == 2'd0);
  wire       refuse = (want_enable && !enabled_t && !can_enable) ||
      (!want_enable && running_t) ||
      ((want_flush || want_inval) && maint_busy_t);
  wire apply = ctrl_write && !refuse;
  wire do_enable = apply && want_enable && !enabled_t;
  wire do_disable = apply && !want_enable && enabled_t;

  // The first enable while no table uses the move log claims the log before
  // it is answered, and no enable reaches sch_ctx until the claim ends
  reg log_claiming;
  reg [5:0] log_claim_table;
  wire log_claim_end = log_claiming && sch_reg_claim_done;
  wire log_claim_lost = log_claim_end && sch_reg_claim_lost;

  assign sch_reg_log_claim_start = do_enable && (sch_reg_desc_locked == {SCH_TABLES{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_claiming <= 1'b0;
      log_claim_table <= 6'd0;
    end else if (sch_reg_log_claim_start) begin
      log_claiming <= 1'b1;
      log_claim_table <= sch_reg_tctl_table;
    end else if (log_claim_end) begin
      log_claiming <= 1'b0;
    end
  end

  // Pick a table whose enable waits for sch_ctx
  wire [63:0] enable_candidates = enable_pending & ~enable_busy;
  reg [5:0] enable_pick;
  reg enable_any;

  always @* begin
    enable_pick = 6'd0;
    enable_any  = 1'b0;
    for (table_index = SCH_TABLES - 1; table_index >= 0; table_index = table_index - 1) begin
      if (enable_candidates[table_index]) begin
        enable_pick = table_index[5:0];
        enable_any  = 1'b1;
      end
    end
  end

  wire load_enable = !sch_reg_ctx_enable_valid && enable_any && !log_claiming;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_reg_ctx_enable_valid <= 1'b0;
      sch_reg_ctx_enable_table <= 6'd0;
    end else if (load_enable) begin
      sch_reg_ctx_enable_valid <= 1'b1;
      sch_reg_ctx_enable_table <= enable_pick;
    end else if (sch_ctx_reg_enable_ready) begin
      sch_reg_ctx_enable_valid <= 1'b0;
    end
  end

  // Enable, repair and ready state of each table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_reg_table_enable <= 64'd0;
      sch_reg_table_ready <= 64'd0;
      enable_pending <= 64'd0;
      enable_busy <= 64'd0;
      stash_error <= 64'd0;
    end else begin
      for (table_index = 0; table_index < SCH_TABLES; table_index = table_index + 1) begin
        if (sch_ctx_reg_ready_valid && (sch_ctx_reg_ready_table == table_index[5:0])) begin
          enable_busy[table_index] <= 1'b0;
          if (sch_reg_table_enable[table_index] && !enable_pending[table_index]) begin
            sch_reg_table_ready[table_index] <= !sch_ctx_reg_ready_stash_error;
            sch_reg_table_enable[table_index] <= !sch_ctx_reg_ready_stash_error;
            stash_error[table_index] <= sch_ctx_reg_ready_stash_error;
          end
        end
        if (load_enable && (enable_pick == table_index[5:0])) begin
          enable_pending[table_index] <= 1'b0;
          enable_busy[table_index] <= 1'b1;
        end
        if (sch_reg_tctl_table == table_index[5:0]) begin
          if (do_enable) begin
            sch_reg_table_enable[table_index] <= 1'b1;
            enable_pending[table_index] <= 1'b1;
            sch_reg_table_ready[table_index] <= 1'b0;
            stash_error[table_index] <= 1'b0;
          end
          if (do_disable) begin
            sch_reg_table_enable[table_index] <= 1'b0;
            enable_pending[table_index] <= 1'b0;
            sch_reg_table_ready[table_index] <= 1'b0;
          end
        end
        if (log_claim_lost && (log_claim_table == table_index[5:0])) begin
          sch_reg_table_enable[table_index] <= 1'b0;
          enable_pending[table_index] <= 1'b0;
        end
      end
    end
  end

  // Resize requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_reg_resize_req <= 64'd0;
    end else begin
      for (table_index = 0; table_index < SCH_TABLES; table_index = table_index + 1) begin
        if (sch_ctx_reg_resize_valid && (sch_ctx_reg_resize_table == table_index[5:0])) begin
          sch_reg_resize_req[table_index] <= 1'b1;
        end else if (sch_reg_resize_clear[table_index]) begin
          sch_reg_resize_req[table_index] <= 1'b0;
        end
      end
    end
  end

  // Answer the access and start maintenance
  wire [31:0] ctrl_value = {
    29'd0,
    sch_reg_maint_inval_busy[sch_reg_tctl_table],
    sch_reg_maint_flush_busy[sch_reg_tctl_table],
    enabled_t
  };
  wire [31:0] status_value = {
    8'd0,
    inflight[sch_reg_tctl_table],
    12'd0,
    stash_error[sch_reg_tctl_table],
    maint_busy_t,
    running_t,
    sch_reg_table_ready[sch_reg_tctl_table]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_reg_tctl_done   <= 1'b0;
      sch_reg_tctl_rdata  <= 32'd0;
      sch_reg_tctl_slverr <= 1'b0;
      sch_reg_maint_start <= 1'b0;
      sch_reg_maint_table <= 6'd0;
      sch_reg_maint_flush <= 1'b0;
      sch_reg_maint_inval <= 1'b0;
    end else begin
      sch_reg_tctl_done   <= (sch_reg_tctl_req && !sch_reg_log_claim_start) || log_claim_end;
      sch_reg_maint_start <= apply && (want_flush || want_inval);
      if (sch_reg_tctl_req) begin
        sch_reg_maint_table <= sch_reg_tctl_table;
        sch_reg_maint_flush <= want_flush;
        sch_reg_maint_inval <= want_inval;
        case (sch_reg_tctl_index)
          2'd0: begin
            sch_reg_tctl_rdata  <= sch_reg_tctl_write ? 32'd0 : ctrl_value;
            sch_reg_tctl_slverr <= sch_reg_tctl_write && refuse;
          end
          2'd1: begin
            sch_reg_tctl_rdata  <= sch_reg_tctl_write ? 32'd0 : status_value;
            sch_reg_tctl_slverr <= sch_reg_tctl_write;
          end
          default: begin
            sch_reg_tctl_rdata  <= 32'd0;
            sch_reg_tctl_slverr <= 1'b1;
          end
        endcase
      end else if (log_claim_end) begin
        sch_reg_tctl_slverr <= sch_reg_claim_lost;
      end
    end
  end

endmodule
