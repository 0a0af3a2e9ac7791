// Far-atomic unit conflict table and way flags
module sch_fau_alloc_lct #(
    parameter integer LINES    = 256,
    parameter integer SET_WAYS = 8,
    parameter integer RIDS     = 160
) (
    clk,
    rst_n,
    sch_fau_a1_set0,
    sch_fau_a1_set1,
    sch_fau_lct_read0,
    sch_fau_lct_read1,
    sch_fau_sched_tag_way,
    sch_fau_alloc_tag_line,
    sch_fau_a2_commit,
    sch_fau_a2_pair,
    sch_fau_a2_way0,
    sch_fau_a2_way1,
    sch_fau_a2_entries,
    sch_fau_a2_tag_write0,
    sch_fau_a2_tag_way0,
    sch_fau_a2_tag_write1,
    sch_fau_a2_tag_way1,
    sch_fau_a2_line0,
    sch_fau_a2_line1,
    sch_fau_a2_sweep_set,
    sch_fau_a2_sweep_mark,
    sch_fau_a2_drain0,
    sch_fau_a2_drain_way0,
    sch_fau_a2_drain1,
    sch_fau_a2_drain_way1,
    sch_fau_sched_busy,
    sch_fau_sched_issue_leave0_valid,
    sch_fau_sched_issue_leave0_way,
    sch_fau_sched_issue_leave1_valid,
    sch_fau_sched_issue_leave1_way,
    sch_fau_sched_release_leave0_valid,
    sch_fau_sched_release_leave0_way,
    sch_fau_sched_release_leave1_valid,
    sch_fau_sched_release_leave1_way,
    sch_fau_lct_entry,
    sch_fau_lct_tag_valid,
    sch_fau_lct_drain,
    sch_fau_lct_evict,
    sch_fau_lct_used_bound,
    sch_fau_alloc_inval_busy
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer WAY_W = $clog2(LINES);
  localparam integer SET_COUNT = LINES / SET_WAYS;
  localparam integer SET_W = $clog2(SET_COUNT);
  localparam integer SET_WAY_W = $clog2(SET_WAYS);
  localparam integer COUNT_W = $clog2(RIDS + 1);
  localparam integer USED_W = $clog2(LINES + 1);
  localparam integer LEAVES = 4;

  input wire clk;
  input wire rst_n;

  // Tag reads of the two sets in the first lookup stage
  input wire [SET_W-1:0] sch_fau_a1_set0;
  input wire [SET_W-1:0] sch_fau_a1_set1;
  output wire [SET_WAYS*SCH_LINE_W-1:0] sch_fau_lct_read0;
  output wire [SET_WAYS*SCH_LINE_W-1:0] sch_fau_lct_read1;

  // Tag read port, one cycle
  input wire [WAY_W-1:0] sch_fau_sched_tag_way;
  output reg [SCH_LINE_W-1:0] sch_fau_alloc_tag_line;

  // Commit of the request in the second lookup stage
  input wire sch_fau_a2_commit;
  input wire sch_fau_a2_pair;
  input wire [WAY_W-1:0] sch_fau_a2_way0;
  input wire [WAY_W-1:0] sch_fau_a2_way1;
  input wire [1:0] sch_fau_a2_entries;

  // Tag writes, sweep marks and victim drains
  input wire sch_fau_a2_tag_write0;
  input wire [WAY_W-1:0] sch_fau_a2_tag_way0;
  input wire sch_fau_a2_tag_write1;
  input wire [WAY_W-1:0] sch_fau_a2_tag_way1;
  input wire [SCH_LINE_W-1:0] sch_fau_a2_line0;
  input wire [SCH_LINE_W-1:0] sch_fau_a2_line1;
  input wire [SET_W-1:0] sch_fau_a2_sweep_set;
  input wire [SET_WAYS-1:0] sch_fau_a2_sweep_mark;
  input wire sch_fau_a2_drain0;
  input wire [WAY_W-1:0] sch_fau_a2_drain_way0;
  input wire sch_fau_a2_drain1;
  input wire [WAY_W-1:0] sch_fau_a2_drain_way1;

  // Way state and queue departures from the scheduler
  input wire [LINES-1:0] sch_fau_sched_busy;
  input wire sch_fau_sched_issue_leave0_valid;
  input wire [WAY_W-1:0] sch_fau_sched_issue_leave0_way;
  input wire sch_fau_sched_issue_leave1_valid;
  input wire [WAY_W-1:0] sch_fau_sched_issue_leave1_way;
  input wire sch_fau_sched_release_leave0_valid;
  input wire [WAY_W-1:0] sch_fau_sched_release_leave0_way;
  input wire sch_fau_sched_release_leave1_valid;
  input wire [WAY_W-1:0] sch_fau_sched_release_leave1_way;

  // Table state
  output wire [LINES-1:0] sch_fau_lct_entry;
  output wire [LINES-1:0] sch_fau_lct_tag_valid;
  output wire [LINES-1:0] sch_fau_lct_drain;
  output wire [LINES-1:0] sch_fau_lct_evict;
  output wire [USED_W:0] sch_fau_lct_used_bound;
  output wire sch_fau_alloc_inval_busy;

  integer i;
  integer k;

  reg [LINES-1:0] tag_valid;
  reg [LINES-1:0] drain;
  wire [LINES-1:0] entry;
  wire [LINES-1:0] evict;
  // The count vector is read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W*LINES-1:0] count_flat;
  /* verilator lint_on UNUSEDSIGNAL */

  // Tag banks, one per way of a set
  // The bank write is registered to keep the commit decision off the bank
  // enables. Lookups see it one cycle later, through the prior-commit bypass.
  reg tw_valid0;
  reg tw_valid1;
  reg [WAY_W-1:0] tw_way0;
  reg [WAY_W-1:0] tw_way1;
  reg [SCH_LINE_W-1:0] tw_line0;
  reg [SCH_LINE_W-1:0] tw_line1;
  reg [SCH_LINE_W-1:0] bank_port[0:SET_WAYS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tw_valid0 <= 1'b0;
      tw_valid1 <= 1'b0;
    end else begin
      tw_valid0 <= sch_fau_a2_tag_write0;
      tw_valid1 <= sch_fau_a2_tag_write1;
    end
  end

  always @(posedge clk) begin
    tw_way0  <= sch_fau_a2_tag_way0;
    tw_way1  <= sch_fau_a2_tag_way1;
    tw_line0 <= sch_fau_a2_line0;
    tw_line1 <= sch_fau_a2_line1;
  end

  genvar gw;
  generate
    for (gw = 0; gw < SET_WAYS; gw = gw + 1) begin : gen_bank
      reg [SCH_LINE_W-1:0] bank[0:SET_COUNT-1];

      always @(posedge clk) begin
        if (tw_valid0 && (tw_way0[SET_WAY_W-1:0] == gw)) begin
          bank[tw_way0[WAY_W-1:SET_WAY_W]] <= tw_line0;
        end
        if (tw_valid1 && (tw_way1[SET_WAY_W-1:0] == gw)) begin
          bank[tw_way1[WAY_W-1:SET_WAY_W]] <= tw_line1;
        end
      end

      assign sch_fau_lct_read0[gw*SCH_LINE_W+:SCH_LINE_W] = bank[sch_fau_a1_set0];
      assign sch_fau_lct_read1[gw*SCH_LINE_W+:SCH_LINE_W] = bank[sch_fau_a1_set1];

      always @(*) begin
        bank_port[gw] = bank[sch_fau_sched_tag_way[WAY_W-1:SET_WAY_W]];
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_alloc_tag_line <= {SCH_LINE_W{1'b0}};
    end else begin
      sch_fau_alloc_tag_line <= bank_port[sch_fau_sched_tag_way[SET_WAY_W-1:0]];
    end
  end

  // Queue occupancy per way
  wire [WAY_W-1:0] leave_way[0:LEAVES-1];
  wire [LEAVES-1:0] leave_valid;

  assign leave_way[0] = sch_fau_sched_issue_leave0_way;
  assign leave_way[1] = sch_fau_sched_issue_leave1_way;
  assign leave_way[2] = sch_fau_sched_release_leave0_way;
  assign leave_way[3] = sch_fau_sched_release_leave1_way;
  assign leave_valid = {
    sch_fau_sched_release_leave1_valid,
    sch_fau_sched_release_leave0_valid,
    sch_fau_sched_issue_leave1_valid,
    sch_fau_sched_issue_leave0_valid
  };

  // Pending count change of the last commit
  // The commit is registered as a mask of the ways it queues on, and the
  // counts take it one cycle later, to keep the commit decision off the
  // counters. A pending way reads as in use, so it is never given away.
  reg [LINES-1:0] count_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_pending <= {LINES{1'b0}};
    end else begin
      for (k = 0; k < LINES; k = k + 1) begin
        count_pending[k] <= sch_fau_a2_commit && ((sch_fau_a2_way0 == k[WAY_W-1:0]) ||
            (sch_fau_a2_pair && (sch_fau_a2_way1 == k[WAY_W-1:0])));
      end
    end
  end

  generate
    for (gw = 0; gw < LINES; gw = gw + 1) begin : gen_way
      reg [COUNT_W-1:0] count;
      wire [2:0] sub = {2'd0, leave_valid[0] && (leave_way[0] == gw)} +
          {2'd0, leave_valid[1] && (leave_way[1] == gw)} +
          {2'd0, leave_valid[2] && (leave_way[2] == gw)} +
          {2'd0, leave_valid[3] && (leave_way[3] == gw)};
      wire [COUNT_W-1:0] count_next = count + {{(COUNT_W - 1) {1'b0}}, count_pending[gw]} -
          {{(COUNT_W - 3) {1'b0}}, sub};

      assign entry[gw] = (count != {COUNT_W{1'b0}}) || count_pending[gw];
      assign count_flat[gw*COUNT_W+:COUNT_W] = count;
      assign evict[gw] = drain[gw] && (!tag_valid[gw] || (!entry[gw] && !sch_fau_sched_busy[gw]));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count <= {COUNT_W{1'b0}};
        end else begin
          count <= count_next;
        end
      end
    end
  endgenerate

  // Entries in use
  reg [LEAVES-1:0] gone_valid;
  reg [WAY_W-1:0] gone_way[0:LEAVES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gone_valid <= {LEAVES{1'b0}};
      for (k = 0; k < LEAVES; k = k + 1) begin
        gone_way[k] <= {WAY_W{1'b0}};
      end
    end else begin
      gone_valid <= leave_valid;
      for (k = 0; k < LEAVES; k = k + 1) begin
        gone_way[k] <= leave_way[k];
      end
    end
  end

  // Count the entries that last cycle's departures emptied
  reg [2:0] freed;
  reg gone_first;

  always @(*) begin
    freed = 3'd0;
    for (k = 0; k < LEAVES; k = k + 1) begin
      gone_first = 1'b1;
      for (i = 0; i < k; i = i + 1) begin
        if (gone_valid[i] && (gone_way[i] == gone_way[k])) begin
          gone_first = 1'b0;
        end
      end
      if (gone_valid[k] && gone_first && !entry[gone_way[k]]) begin
        freed = freed + 3'd1;
      end
    end
  end

  // The true count is used_base + used_add - freed. The decision uses used_bound, which adds
  // this cycle's commit but still holds the entries freed last cycle, so it can only
  // under-state free entries, and only for one cycle.
  reg [USED_W:0] used_base;
  reg [1:0] used_add;
  reg [USED_W:0] used_bound;

  wire [USED_W:0] base_next = used_base + {{(USED_W - 1) {1'b0}}, used_add} -
      {{(USED_W - 2) {1'b0}}, freed};
  wire [USED_W:0] base_plus1 = base_next + 1'b1;
  wire [USED_W:0] base_plus2 = base_next + {{(USED_W - 1) {1'b0}}, 2'd2};
  wire [1:0] commit_add = sch_fau_a2_commit ? sch_fau_a2_entries : 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_base  <= {(USED_W + 1) {1'b0}};
      used_add   <= 2'd0;
      used_bound <= {(USED_W + 1) {1'b0}};
    end else begin
      used_base <= base_next;
      used_add  <= commit_add;
      case (commit_add)
        2'd0: used_bound <= base_next;
        2'd1: used_bound <= base_plus1;
        default: used_bound <= base_plus2;
      endcase
    end
  end

  // Tag valid and drain flags
  reg [LINES-1:0] drain_set;
  reg [LINES-1:0] valid_set;

  always @(*) begin
    drain_set = {LINES{1'b0}};
    valid_set = {LINES{1'b0}};
    for (k = 0; k < SET_WAYS; k = k + 1) begin
      drain_set[{sch_fau_a2_sweep_set, k[SET_WAY_W-1:0]}] = sch_fau_a2_sweep_mark[k];
    end
    if (sch_fau_a2_drain0) begin
      drain_set[sch_fau_a2_drain_way0] = 1'b1;
    end
    if (sch_fau_a2_drain1) begin
      drain_set[sch_fau_a2_drain_way1] = 1'b1;
    end
    if (sch_fau_a2_tag_write0) begin
      valid_set[sch_fau_a2_tag_way0] = 1'b1;
    end
    if (sch_fau_a2_tag_write1) begin
      valid_set[sch_fau_a2_tag_way1] = 1'b1;
    end
  end

  reg inval_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= {LINES{1'b0}};
      drain <= {LINES{1'b0}};
      inval_busy <= 1'b0;
    end else begin
      tag_valid <= (tag_valid & ~evict) | valid_set;
      drain <= (drain & ~evict) | drain_set;
      inval_busy <= |drain;
    end
  end

  assign sch_fau_lct_entry = entry;
  assign sch_fau_lct_tag_valid = tag_valid;
  assign sch_fau_lct_drain = drain;
  assign sch_fau_lct_evict = evict;
  assign sch_fau_lct_used_bound = used_bound;
  assign sch_fau_alloc_inval_busy = inval_busy;

endmodule
