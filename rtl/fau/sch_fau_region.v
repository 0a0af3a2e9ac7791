// Block-owned line check
module sch_fau_region (
    sch_fau_region_line,
    sch_reg_fau_queue_busy,
    sch_reg_q_sqbase,
    sch_reg_q_cqbase,
    sch_reg_q_sqlog2,
    sch_reg_q_cqlog2,
    sch_reg_fau_table_busy,
    sch_reg_fau_stash_base,
    sch_reg_mov_logbase,
    sch_fau_region_owned,
    sch_fau_region_stash
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"

  // Build the stash compare only where stores are checked
  parameter integer STASH = 1;

  input wire [SCH_LINE_W-1:0] sch_fau_region_line;
  input wire [SCH_QUEUES-1:0] sch_reg_fau_queue_busy;
  input wire [SCH_QUEUES*SCH_LINE_W-1:0] sch_reg_q_sqbase;
  input wire [SCH_QUEUES*SCH_LINE_W-1:0] sch_reg_q_cqbase;
  input wire [SCH_QUEUES*SCH_QLOG2_W-1:0] sch_reg_q_sqlog2;
  input wire [SCH_QUEUES*SCH_QLOG2_W-1:0] sch_reg_q_cqlog2;
  input wire [SCH_TABLES-1:0] sch_reg_fau_table_busy;
  input wire [SCH_TABLES*SCH_STASH_BASE_W-1:0] sch_reg_fau_stash_base;
  input wire [SCH_LINE_W-1:0] sch_reg_mov_logbase;
  output wire sch_fau_region_owned;
  output wire sch_fau_region_stash;

  integer queue;

  // Line count of a ring as a mask of the offset bits it covers
  function automatic [SCH_LINE_W-1:0] span_mask;
    input [SCH_QLOG2_W:0] lines_log2;
    begin
      span_mask = ~({SCH_LINE_W{1'b1}} << lines_log2);
    end
  endfunction

  // Match the line against every ring in use. Compare it with the base above
  // the ring's size, which needs no carry chain. That equals an offset check
  // only because an enable is refused unless each base is aligned to its size.
  reg [ SCH_QUEUES-1:0] sch_fau_region_sq_hit;
  reg [ SCH_QUEUES-1:0] sch_fau_region_cq_hit;
  reg [SCH_QLOG2_W-1:0] sch_fau_region_cq_log2;
  reg [  SCH_QLOG2_W:0] sch_fau_region_sq_lines;
  reg [  SCH_QLOG2_W:0] sch_fau_region_cq_lines;

  always @(*) begin
    for (queue = 0; queue < SCH_QUEUES; queue = queue + 1) begin
      sch_fau_region_cq_log2 = sch_reg_q_cqlog2[queue*SCH_QLOG2_W+:SCH_QLOG2_W];
      sch_fau_region_sq_lines = {1'b0, sch_reg_q_sqlog2[queue*SCH_QLOG2_W+:SCH_QLOG2_W]} +
          SCH_SQ_ENTRY_LINES_LOG2[SCH_QLOG2_W:0];
      sch_fau_region_cq_lines = (sch_fau_region_cq_log2 < SCH_CQ_ENTRIES_LINE_LOG2[SCH_QLOG2_W-1:0]) ?
          {(SCH_QLOG2_W + 1) {1'b0}} :
          ({1'b0, sch_fau_region_cq_log2} - SCH_CQ_ENTRIES_LINE_LOG2[SCH_QLOG2_W:0]);
      sch_fau_region_sq_hit[queue] = sch_reg_fau_queue_busy[queue] &
          (((sch_fau_region_line ^ sch_reg_q_sqbase[queue*SCH_LINE_W+:SCH_LINE_W]) &
            ~span_mask(sch_fau_region_sq_lines)) == {SCH_LINE_W{1'b0}});
      sch_fau_region_cq_hit[queue] = sch_reg_fau_queue_busy[queue] &
          (((sch_fau_region_line ^ sch_reg_q_cqbase[queue*SCH_LINE_W+:SCH_LINE_W]) &
            ~span_mask(sch_fau_region_cq_lines)) == {SCH_LINE_W{1'b0}});
    end
  end

  // Move log, in use while any table is
  wire sch_fau_region_log_hit;

  assign sch_fau_region_log_hit = (|sch_reg_fau_table_busy) &
      (sch_fau_region_line[SCH_LINE_W-1:SCH_MOVE_LOG_LINES_LOG2] ==
       sch_reg_mov_logbase[SCH_LINE_W-1:SCH_MOVE_LOG_LINES_LOG2]);

  // The log is aligned to its size, so its low line bits are not compared
  /* verilator lint_off UNUSEDSIGNAL */
  wire sch_fau_region_log_low = ^sch_reg_mov_logbase[SCH_MOVE_LOG_LINES_LOG2-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  assign sch_fau_region_owned = (|sch_fau_region_sq_hit) | (|sch_fau_region_cq_hit) |
      sch_fau_region_log_hit;

  // Stash of every table in use
  generate
    if (STASH != 0) begin : g_stash
      reg [SCH_TABLES-1:0] sch_fau_region_stash_hit;
      integer table_index;

      always @(*) begin
        for (table_index = 0; table_index < SCH_TABLES; table_index = table_index + 1) begin
          sch_fau_region_stash_hit[table_index] = sch_reg_fau_table_busy[table_index] &
              (sch_fau_region_line[SCH_LINE_W-1:SCH_STASH_LINES_LOG2] ==
               sch_reg_fau_stash_base[table_index*SCH_STASH_BASE_W+:SCH_STASH_BASE_W]);
        end
      end

      assign sch_fau_region_stash = |sch_fau_region_stash_hit;
    end else begin : g_no_stash
      assign sch_fau_region_stash = 1'b0;
      /* verilator lint_off UNUSEDSIGNAL */
      wire sch_fau_region_unused = ^sch_reg_fau_stash_base;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
