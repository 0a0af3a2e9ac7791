// Move-step revert order checkers
//
// A clearing write that fails may still have been written, so a revert must
// never clear the copy in the destination before card memory has
// acknowledged the victim back in its source line. The first checker follows
// each move context at the sequencer, the second the line writes at stage 3.

module sch_fau_move_order_checker #(
    parameter integer MOVE_SLOTS = 8
) (
    clk,
    rst_n,
    alloc_valid,
    alloc_index,
    ack_index,
    ack_kind,
    ack_err,
    ack_apply,
    ack_final,
    ack_status,
    ack_applied,
    inject_valid,
    inject_take,
    inject_index,
    inject_kind
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_dp_defs.vh"

  localparam integer MOVES = MOVE_SLOTS;
  localparam integer ID_W = $clog2(MOVE_SLOTS);

  input logic clk;
  input logic rst_n;
  input logic alloc_valid;
  input logic [ID_W-1:0] alloc_index;
  input logic [ID_W-1:0] ack_index;
  input logic [2:0] ack_kind;
  input logic ack_err;
  input logic ack_apply;
  input logic ack_final;
  input logic [SCH_FST_W-1:0] ack_status;
  input logic ack_applied;
  input logic inject_valid;
  input logic inject_take;
  input logic [ID_W-1:0] inject_index;
  input logic [1:0] inject_kind;

  // Judge nothing before reset has been seen low at a clock edge. With reset
  // low from time zero there is no falling edge, so the first edge still
  // shows the flops' start values.
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Per context: failed clearing writes, and whether card memory has
  // acknowledged the victim back in its source line
  logic [2:0] clear_fails[MOVES];
  logic [MOVES-1:0] source_back;

  wire ack_clear_fail = ack_apply && (ack_kind == SCH_FAU_DP_AK_CLEAR) && ack_err;
  wire ack_source_ok = ack_apply && (ack_kind == SCH_FAU_DP_AK_REVERT_SRC) && !ack_err;
  wire ack_source_fail = ack_apply && (ack_kind == SCH_FAU_DP_AK_REVERT_SRC) && ack_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < MOVES; m++) clear_fails[m] <= '0;
      source_back <= '0;
    end else begin
      if (ack_clear_fail && (clear_fails[ack_index] != 3'd7)) begin
        clear_fails[ack_index] <= clear_fails[ack_index] + 3'd1;
      end
      if (ack_source_ok) begin
        source_back[ack_index] <= 1'b1;
      end
      if (alloc_valid) begin
        clear_fails[alloc_index] <= '0;
        source_back[alloc_index] <= 1'b0;
      end
    end
  end

  // The revert starts only after the clear and all of its rewrites failed
  a_revert_after_retries :
  assert property (@(posedge clk) disable iff (!check_on)
      inject_take && (inject_kind == SCH_FAU_DP_IK_REVERT_SRC) |->
      (clear_fails[inject_index] == 3'(SCH_FAU_CLEAR_RETRIES + 1)))
  else $error("move %0d: revert after %0d failed clears", inject_index, clear_fails[inject_index]);

  a_no_rewrite_past_limit :
  assert property (@(posedge clk) disable iff (!check_on)
      inject_take && (inject_kind == SCH_FAU_DP_IK_CLEAR) |->
      (clear_fails[inject_index] <= 3'(SCH_FAU_CLEAR_RETRIES)))
  else $error("move %0d: clear written again after %0d failures", inject_index,
              clear_fails[inject_index]);

  // The copy is cleared only once the victim is back in card memory
  a_clear_copy_after_source :
  assert property (@(posedge clk) disable iff (!check_on)
      inject_take && (inject_kind == SCH_FAU_DP_IK_REVERT) |-> source_back[inject_index])
  else $error("move %0d: destination cleared before the source write was acknowledged",
              inject_index);

  // A failed source write ends the step as made: MEM_ERROR, applied, no pass
  a_source_fail_keeps_step :
  assert property (@(posedge clk) disable iff (!check_on)
      ack_source_fail |-> ack_final && (ack_status == SCH_FST_MEM_ERROR) && ack_applied)
  else $error("move %0d: failed source write does not end the step applied", ack_index);

  a_source_fail_no_pass :
  assert property (@(posedge clk) disable iff (!check_on)
      ack_source_fail |=> !(inject_valid && (inject_index == $past(ack_index))))
  else $error("move %0d: a pass follows a failed source write", $past(ack_index));

  // A step whose clear failed answers "not applied" only after the victim's
  // write was acknowledged
  a_undone_only_with_source :
  assert property (@(posedge clk) disable iff (!check_on)
      ack_apply && ack_final && !ack_applied && (clear_fails[ack_index] != 3'd0) |->
      source_back[ack_index])
  else $error("move %0d: step undone without the victim back in card memory", ack_index);

endmodule

bind sch_fau_dp_move sch_fau_move_order_checker #(
    .MOVE_SLOTS(MOVE_SLOTS)
) u_move_order_checker (.*);

// Stage 3: the revert's line writes carry what the order needs
module sch_fau_move_write_checker (
    clk,
    rst_n,
    s3_valid,
    s3_post,
    s3_buf_write,
    s3_ack_kind,
    s3_line,
    s3_line0,
    s3_line1,
    s3_pos0,
    s3_pos1,
    s3_wide,
    s3_opa,
    s3_new_line
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_dp_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s3_valid;
  input logic s3_post;
  input logic s3_buf_write;
  input logic [SCH_FAU_DP_AK_W-1:0] s3_ack_kind;
  input logic [SCH_LINE_W-1:0] s3_line;
  input logic [SCH_LINE_W-1:0] s3_line0;
  input logic [SCH_LINE_W-1:0] s3_line1;
  input logic [2:0] s3_pos0;
  input logic [2:0] s3_pos1;
  input logic s3_wide;
  input logic [SCH_SLOTDATA_W-1:0] s3_opa;
  input logic [SCH_DATA_W-1:0] s3_new_line;

  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Slot of a posted line, as the datapath places it
  function automatic logic [SCH_SLOTDATA_W-1:0] slot_of(logic [SCH_DATA_W-1:0] line,
                                                         logic [2:0] pos, logic wide);
    if (wide) return {line[64*{pos[2:1], 1'b1}+:64], line[64*{pos[2:1], 1'b0}+:64]};
    return {64'd0, line[64*pos+:64]};
  endfunction

  wire [SCH_SLOTDATA_W-1:0] victim = s3_wide ? s3_opa : {64'd0, s3_opa[63:0]};
  wire source_write = s3_valid && s3_post && (s3_ack_kind == SCH_FAU_DP_AK_REVERT_SRC);
  wire copy_clear = s3_valid && s3_post && (s3_ack_kind == SCH_FAU_DP_AK_REVERT);

  // The victim goes back to its source slot in card memory, and the buffer
  // keeps the step as made until that write is acknowledged
  a_source_write_victim :
  assert property (@(posedge clk) disable iff (!check_on)
      source_write |-> (s3_line == s3_line0) && (slot_of(s3_new_line, s3_pos0, s3_wide) == victim))
  else $error("revert source write of line %h does not carry the victim", s3_line);

  a_source_write_no_bank :
  assert property (@(posedge clk) disable iff (!check_on) source_write |-> !s3_buf_write)
  else $error("revert source write of line %h changes the buffer", s3_line);

  // The copy is cleared in the destination line
  a_copy_clear_line :
  assert property (@(posedge clk) disable iff (!check_on)
      copy_clear |-> (s3_line == s3_line1) &&
      ((victim == '0) || (slot_of(s3_new_line, s3_pos1, s3_wide) != victim)))
  else $error("revert write of line %h does not clear the copy", s3_line);

endmodule

bind sch_fau_dp_commit sch_fau_move_write_checker u_move_write_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .s3_valid   (s3_valid),
    .s3_post    (s3_post),
    .s3_buf_write(s3_buf_write),
    .s3_ack_kind(s3_ack_kind),
    .s3_line    (s3_line),
    .s3_line0   (s3_line0),
    .s3_line1   (s3_line1),
    .s3_pos0    (s3_pos0),
    .s3_pos1    (s3_pos1),
    .s3_wide    (s3_wide),
    .s3_opa     (s3_opa),
    .s3_new_line(s3_new_line)
);
