// Far-atomic unit fill and log requests
module sch_fau_sched_fill #(
    parameter integer LINES = 256
) (
    clk,
    rst_n,
    sch_fau_fill_pend,
    sch_fau_alloc_valid,
    sch_fau_alloc_pair,
    sch_fau_alloc_full,
    sch_fau_alloc_way0,
    sch_fau_alloc_way1,
    sch_fau_log_pend,
    sch_fau_log_code,
    sch_fau_wrback_port,
    sch_fau_wrback_way,
    sch_fau_sched_tag_way,
    sch_fau_alloc_tag_line,
    sch_fau_mem_rd_valid,
    sch_mem_fau_rd_ready,
    sch_fau_mem_rd_addr,
    sch_fau_mem_rd_tag,
    sch_mem_fau_rdrsp_valid,
    sch_fau_mem_rdrsp_ready,
    sch_mem_fau_rdrsp_tag,
    sch_mem_fau_rdrsp_data,
    sch_mem_fau_rdrsp_err,
    sch_fau_fill_valid,
    sch_fau_dp_fill_ready,
    sch_fau_fill_way,
    sch_fau_fill_data,
    sch_fau_sched_err_valid,
    sch_fau_sched_err_code,
    sch_fau_sched_err_info,
    sch_fau_sched_err_ready,
    sch_fau_sched_log_busy,
    sch_fau_fill_pick_valid,
    sch_fau_fill_pick,
    sch_fau_log_pick_valid,
    sch_fau_log_pick,
    sch_fau_rdrsp_take,
    sch_fau_rdrsp_bad,
    sch_fau_log_sel_valid,
    sch_fau_log_sel_way
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam [1:0] LOG_NONE = 2'd0;
  localparam [1:0] LOG_FILL_SLVERR = 2'd1;
  localparam [1:0] LOG_FILL_POISON = 2'd2;
  localparam integer WAYS = LINES;
  localparam integer WAY_W = $clog2(LINES);
  localparam integer GROUP_W = (WAY_W + 1) / 2;
  localparam integer GROUP_SIZE = 1 << GROUP_W;
  localparam integer GROUP_COUNT_W = WAY_W - GROUP_W;
  localparam integer GROUPS = 1 << GROUP_COUNT_W;
  localparam integer PAIR_DEPTH = 8;
  localparam integer PAIR_W = 2 * (WAY_W + 1);
  localparam integer PAIR_COUNT_W = 4;
  localparam integer SKIP_W = 3;

  input wire clk;
  input wire rst_n;

  // Ways with a fill or log record to start
  input wire [WAYS-1:0] sch_fau_fill_pend;

  // Allocations, whose new lines start fills
  input wire sch_fau_alloc_valid;
  input wire sch_fau_alloc_pair;
  input wire sch_fau_alloc_full;
  input wire [WAY_W-1:0] sch_fau_alloc_way0;
  input wire [WAY_W-1:0] sch_fau_alloc_way1;
  input wire [WAYS-1:0] sch_fau_log_pend;
  input wire [WAYS*2-1:0] sch_fau_log_code;

  // Tag port, shared with the scheduler's write-backs
  input wire sch_fau_wrback_port;
  input wire [WAY_W-1:0] sch_fau_wrback_way;
  output wire [WAY_W-1:0] sch_fau_sched_tag_way;
  input wire [SCH_LINE_W-1:0] sch_fau_alloc_tag_line;

  // Fill reads and their responses
  output wire sch_fau_mem_rd_valid;
  input wire sch_mem_fau_rd_ready;
  output wire [SCH_LINE_W-1:0] sch_fau_mem_rd_addr;
  output wire [SCH_MEM_TAG_W-1:0] sch_fau_mem_rd_tag;
  input wire sch_mem_fau_rdrsp_valid;
  output wire sch_fau_mem_rdrsp_ready;
  input wire [SCH_MEM_TAG_W-1:0] sch_mem_fau_rdrsp_tag;
  input wire [SCH_DATA_W-1:0] sch_mem_fau_rdrsp_data;
  input wire [SCH_MEM_ERR_W-1:0] sch_mem_fau_rdrsp_err;

  // Fill data to the buffer
  output wire sch_fau_fill_valid;
  input wire sch_fau_dp_fill_ready;
  output wire [WAY_W-1:0] sch_fau_fill_way;
  output wire [SCH_DATA_W-1:0] sch_fau_fill_data;

  // Error-log records
  output reg sch_fau_sched_err_valid;
  output reg [SCH_ERR_CODE_W-1:0] sch_fau_sched_err_code;
  output reg [SCH_ERR_INFO_W-1:0] sch_fau_sched_err_info;
  input wire sch_fau_sched_err_ready;

  // A record taken from the log pick and not yet through the record port
  output wire sch_fau_sched_log_busy;

  // Picks and fill responses to the scheduler
  output wire sch_fau_fill_pick_valid;
  output wire [WAY_W-1:0] sch_fau_fill_pick;
  output wire sch_fau_log_pick_valid;
  output wire [WAY_W-1:0] sch_fau_log_pick;
  output wire sch_fau_rdrsp_take;
  output wire sch_fau_rdrsp_bad;
  output wire sch_fau_log_sel_valid;
  output wire [WAY_W-1:0] sch_fau_log_sel_way;

  // Lowest set bit of a 4-bit, 16-bit and way vector
  function [1:0] first_of4;
    input [3:0] vector;
    begin
      if (vector[0]) begin
        first_of4 = 2'd0;
      end else if (vector[1]) begin
        first_of4 = 2'd1;
      end else if (vector[2]) begin
        first_of4 = 2'd2;
      end else if (vector[3]) begin
        first_of4 = 2'd3;
      end else begin
        first_of4 = 2'd0;
      end
    end
  endfunction

  function [3:0] first_of16;
    input [15:0] vector;
    reg [3:0] quad_any;
    reg [1:0] quad;
    begin
      quad_any = {|vector[15:12], |vector[11:8], |vector[7:4], |vector[3:0]};
      quad = first_of4(quad_any);
      first_of16 = {quad, first_of4(vector[quad*4+:4])};
    end
  endfunction

  // Lowest set bit of a group and of the group flags, both at most 16 wide
  function [GROUP_W-1:0] first_member;
    input [GROUP_SIZE-1:0] vector;
    reg [15:0] padded;
    reg [3:0] index;
    begin
      padded = 16'd0;
      padded[GROUP_SIZE-1:0] = vector;
      index = first_of16(padded);
      first_member = index[GROUP_W-1:0];
    end
  endfunction

  function [GROUP_COUNT_W-1:0] first_group;
    input [GROUPS-1:0] vector;
    reg [15:0] padded;
    reg [3:0] index;
    begin
      padded = 16'd0;
      padded[GROUPS-1:0] = vector;
      index = first_of16(padded);
      first_group = index[GROUP_COUNT_W-1:0];
    end
  endfunction

  function [GROUPS-1:0] group_bit;
    input [GROUP_COUNT_W-1:0] index;
    begin
      group_bit = {{(GROUPS - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // Fill reads through the tag port
  reg fr_valid;
  reg [WAY_W-1:0] fr_way;
  reg fh_valid;
  reg [WAY_W-1:0] fh_way;
  reg [SCH_LINE_W-1:0] fh_line;
  reg lg_valid;
  reg [1:0] lg_code;


  // Fill requests issue one per cycle, straight off the tag port. A fill
  // that the request port does not take waits in the hold register, and no
  // new fill is taken unless the hold register will be free.
  wire rd_take = sch_mem_fau_rd_ready;
  wire fh_next = fh_valid ? (fr_valid || !rd_take) : (fr_valid && !rd_take);
  // Choose the next fill and log record a cycle ahead of the tag port
  reg fill_sel_valid;
  reg [WAY_W-1:0] fill_sel_way;
  reg log_sel_valid;
  reg [WAY_W-1:0] log_sel_way;
  wire fill_take = !sch_fau_wrback_port && fill_sel_valid && !fh_next;
  wire log_take = !sch_fau_wrback_port && !fill_take && log_sel_valid && !lg_valid &&
      !sch_fau_sched_err_valid && sch_fau_sched_err_ready;
  wire fill_load = !fill_sel_valid || fill_take;
  wire log_load = !log_sel_valid || log_take;

  // Summarize the fill and log flags per group of ways
  // The summaries are registered to keep the pick shallow, so a fill or log record
  // starts one cycle after its flag is set.
  reg [GROUPS-1:0] fill_grp_any;
  reg [GROUPS*GROUP_W-1:0] fill_grp_idx;
  reg [GROUPS-1:0] log_grp_any;
  reg [GROUPS*GROUP_W-1:0] log_grp_idx;
  reg fill_prev_valid;
  reg [GROUP_COUNT_W-1:0] fill_prev_grp;
  reg log_prev_valid;
  reg [GROUP_COUNT_W-1:0] log_prev_grp;
  integer g;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_grp_any <= {GROUPS{1'b0}};
      fill_grp_idx <= {(GROUPS * GROUP_W) {1'b0}};
      log_grp_any  <= {GROUPS{1'b0}};
      log_grp_idx  <= {(GROUPS * GROUP_W) {1'b0}};
    end else begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        fill_grp_any[g] <= |sch_fau_fill_pend[g*GROUP_SIZE+:GROUP_SIZE];
        fill_grp_idx[g*GROUP_W+:GROUP_W] <= first_member(sch_fau_fill_pend[g*GROUP_SIZE+:GROUP_SIZE]);
        log_grp_any[g] <= |sch_fau_log_pend[g*GROUP_SIZE+:GROUP_SIZE];
        log_grp_idx[g*GROUP_W+:GROUP_W] <= first_member(sch_fau_log_pend[g*GROUP_SIZE+:GROUP_SIZE]);
      end
    end
  end

  // Skip the group picked last cycle, whose summary still shows the taken way
  wire [GROUPS-1:0] fill_grp_open = fill_grp_any & ~(fill_prev_valid ? group_bit(
      fill_prev_grp
  ) : {GROUPS{1'b0}});
  wire [GROUPS-1:0] log_grp_open = log_grp_any & ~(log_prev_valid ? group_bit(
      log_prev_grp
  ) : {GROUPS{1'b0}});
  // Search the fill groups round robin, so that the two fills of a pair
  // read do not wait far apart behind busier groups
  reg [GROUP_COUNT_W-1:0] fill_last_grp;
  reg [GROUPS-1:0] fill_grp_above;

  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      fill_grp_above[g] = g > fill_last_grp;
    end
  end

  wire [GROUPS-1:0] fill_grp_next = fill_grp_open & fill_grp_above;
  wire [GROUP_COUNT_W-1:0] fill_grp = (|fill_grp_next) ? first_group(fill_grp_next) :
      first_group(fill_grp_open);
  wire [GROUP_COUNT_W-1:0] log_grp = first_group(log_grp_open);
  wire [WAY_W:0] fill_grp_pick = {
    |fill_grp_open, fill_grp, fill_grp_idx[fill_grp*GROUP_W+:GROUP_W]
  };

  // Keep allocations in order, so the two fills of a pair read leave together
  // An allocation whose ways need no fill is dropped at the head, and a full
  // queue loses the allocation, whose fills the group search still finds.
  wire pair_push = sch_fau_alloc_valid && !sch_fau_alloc_full;
  wire pair_full;
  wire pair_valid;
  wire [PAIR_W-1:0] pair_head;
  wire [PAIR_COUNT_W-1:0] pair_count;
  wire pair_pop;
  reg pair_second;
  reg [SKIP_W-1:0] fill_skips;

  sch_fifo #(
      .WIDTH(PAIR_W),
      .DEPTH(PAIR_DEPTH)
  ) u_pairs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (pair_push && !pair_full),
      .push_data ({1'b1, sch_fau_alloc_way0, sch_fau_alloc_pair, sch_fau_alloc_way1}),
      .pop       (pair_pop),
      .head_valid(pair_valid),
      .head_data (pair_head),
      .full      (pair_full),
      .count     (pair_count)
  );

  wire pair_use0 = pair_head[PAIR_W-1];
  wire [WAY_W-1:0] pair_way0 = pair_head[PAIR_W-2-:WAY_W];
  wire pair_use1 = pair_head[WAY_W];
  wire [WAY_W-1:0] pair_way1 = pair_head[WAY_W-1:0];
  wire pair_fill0 = pair_valid && !pair_second && pair_use0 && sch_fau_fill_pend[pair_way0];
  wire pair_fill1 = pair_valid && pair_use1 && sch_fau_fill_pend[pair_way1];

  // Give the group search one pick in eight while it has work, so fills
  // that never entered the pair queue are not held off
  wire pair_wins = (pair_fill0 || pair_fill1) &&
      !(fill_grp_pick[WAY_W] && (fill_skips == {SKIP_W{1'b1}}));
  wire [WAY_W:0] fill_pick = pair_wins ? {1'b1, pair_fill0 ? pair_way0 : pair_way1} :
      fill_grp_pick;
  assign pair_pop = fill_load && pair_valid &&
      (pair_wins ? !(pair_fill0 && pair_fill1) : !(pair_fill0 || pair_fill1));
  wire unused_pair_count = |pair_count;
  wire [WAY_W:0] log_pick = {|log_grp_open, log_grp, log_grp_idx[log_grp*GROUP_W+:GROUP_W]};
  wire fill_pick_valid = fill_load && fill_pick[WAY_W];
  wire log_pick_valid = log_load && log_pick[WAY_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_prev_valid <= 1'b0;
      fill_prev_grp <= {GROUP_COUNT_W{1'b0}};
      fill_last_grp <= {GROUP_COUNT_W{1'b0}};
      log_prev_valid <= 1'b0;
      log_prev_grp <= {GROUP_COUNT_W{1'b0}};
    end else begin
      fill_prev_valid <= fill_pick_valid;
      fill_prev_grp <= fill_pick[WAY_W-1:GROUP_W];
      if (fill_pick_valid && !pair_wins) begin
        fill_last_grp <= fill_grp;
      end
      log_prev_valid <= log_pick_valid;
      log_prev_grp <= log_grp;
    end
  end

  // Step through the head pair and count the picks that passed the search by
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_second <= 1'b0;
      fill_skips  <= {SKIP_W{1'b0}};
    end else if (fill_load) begin
      if (pair_pop) begin
        pair_second <= 1'b0;
      end else if (pair_wins) begin
        pair_second <= 1'b1;
      end
      if (!fill_grp_pick[WAY_W] || !pair_wins) begin
        fill_skips <= {SKIP_W{1'b0}};
      end else begin
        fill_skips <= fill_skips + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_sel_valid <= 1'b0;
      fill_sel_way <= {WAY_W{1'b0}};
      log_sel_valid <= 1'b0;
      log_sel_way <= {WAY_W{1'b0}};
    end else begin
      if (fill_load) begin
        fill_sel_valid <= fill_pick[WAY_W];
        fill_sel_way   <= fill_pick[WAY_W-1:0];
      end
      if (log_load) begin
        log_sel_valid <= log_pick[WAY_W];
        log_sel_way   <= log_pick[WAY_W-1:0];
      end
    end
  end

  assign sch_fau_sched_tag_way = sch_fau_wrback_port ? sch_fau_wrback_way :
      (fill_take ? fill_sel_way : log_sel_way);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_valid <= 1'b0;
      fr_way <= {WAY_W{1'b0}};
      fh_valid <= 1'b0;
      fh_way <= {WAY_W{1'b0}};
      fh_line <= {SCH_LINE_W{1'b0}};
      lg_valid <= 1'b0;
      lg_code <= LOG_NONE;
      sch_fau_sched_err_valid <= 1'b0;
      sch_fau_sched_err_code <= {SCH_ERR_CODE_W{1'b0}};
      sch_fau_sched_err_info <= {SCH_ERR_INFO_W{1'b0}};
    end else begin
      fr_valid <= fill_take;
      fr_way   <= fill_sel_way;
      fh_valid <= fh_next;
      if (fr_valid && (fh_valid || !rd_take)) begin
        fh_way  <= fr_way;
        fh_line <= sch_fau_alloc_tag_line;
      end

      lg_valid <= log_take;
      lg_code <= sch_fau_log_code[log_sel_way*2+:2];
      sch_fau_sched_err_valid <= lg_valid;
      sch_fau_sched_err_info <= {sch_fau_alloc_tag_line, 6'd0};
      case (lg_code)
        LOG_FILL_SLVERR: sch_fau_sched_err_code <= SCH_ERR_FILL_SLVERR;
        LOG_FILL_POISON: sch_fau_sched_err_code <= SCH_ERR_FILL_POISON;
        default: sch_fau_sched_err_code <= SCH_ERR_LINE_LOST;
      endcase
    end
  end

  // Offer the held fill first, else the one on the tag port
  reg [SCH_MEM_TAG_W-1:0] rd_tag;

  always @(*) begin
    rd_tag = {SCH_MEM_TAG_W{1'b0}};
    rd_tag[WAY_W-1:0] = fh_valid ? fh_way : fr_way;
  end

  assign sch_fau_mem_rd_valid = fh_valid || fr_valid;
  assign sch_fau_mem_rd_addr  = fh_valid ? fh_line : sch_fau_alloc_tag_line;
  assign sch_fau_mem_rd_tag   = rd_tag;

  // Pass good fill data straight to the buffer
  reg running;
  wire rsp_bad = sch_mem_fau_rdrsp_err != SCH_MEM_OK;
  wire rsp_take = sch_mem_fau_rdrsp_valid && sch_fau_mem_rdrsp_ready;

  assign sch_fau_mem_rdrsp_ready = running && sch_fau_dp_fill_ready;
  assign sch_fau_fill_valid = running && sch_mem_fau_rdrsp_valid && !rsp_bad;
  assign sch_fau_fill_way = sch_mem_fau_rdrsp_tag[WAY_W-1:0];
  assign sch_fau_fill_data = sch_mem_fau_rdrsp_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end


  assign sch_fau_fill_pick_valid = fill_pick_valid;
  assign sch_fau_fill_pick = fill_pick[WAY_W-1:0];
  assign sch_fau_log_pick_valid = log_pick_valid;
  assign sch_fau_log_pick = log_pick[WAY_W-1:0];
  assign sch_fau_rdrsp_take = rsp_take;
  assign sch_fau_rdrsp_bad = rsp_bad;
  assign sch_fau_log_sel_valid = log_sel_valid;
  assign sch_fau_log_sel_way = log_sel_way;
  assign sch_fau_sched_log_busy = lg_valid || sch_fau_sched_err_valid;

endmodule
