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
    ack_lost,
    next_pending,
    next_kind,
    inject_valid,
    inject_take,
    inject_index,
    inject_kind,
    poison_valid,
    poison_index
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
  input logic ack_lost;
  input logic next_pending;
  input logic [1:0] next_kind;
  input logic inject_valid;
  input logic inject_take;
  input logic [ID_W-1:0] inject_index;
  input logic [1:0] inject_kind;
  input logic poison_valid;
  input logic [ID_W-1:0] poison_index;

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

  // Per context: the step's last write failed, and how many rewrites of that
  // line failed since
  logic [MOVES-1:0] rewriting;
  logic [2:0] rewrite_fails[MOVES];

  wire ack_clear_fail = ack_apply && (ack_kind == SCH_FAU_DP_AK_CLEAR) && ack_err;
  wire ack_source_ok = ack_apply && (ack_kind == SCH_FAU_DP_AK_REVERT_SRC) && !ack_err;
  wire ack_source_fail = ack_apply && ack_err &&
      ((ack_kind == SCH_FAU_DP_AK_REVERT_SRC) || (ack_kind == SCH_FAU_DP_AK_STAY));
  wire ack_last_fail = ack_apply && ack_err && !rewriting[ack_index] &&
      ((ack_kind == SCH_FAU_DP_AK_REVERT_SRC) || (ack_kind == SCH_FAU_DP_AK_RESTORE) ||
       (ack_kind == SCH_FAU_DP_AK_REVERT) || (ack_kind == SCH_FAU_DP_AK_STAY));
  wire ack_stay_ok = ack_apply && !ack_err && !rewriting[ack_index] &&
      (ack_kind == SCH_FAU_DP_AK_STAY);
  wire ack_rewrite_fail = ack_apply && ack_err && rewriting[ack_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewriting <= '0;
      for (int m = 0; m < MOVES; m++) rewrite_fails[m] <= '0;
    end else begin
      if (ack_last_fail) begin
        rewriting[ack_index] <= 1'b1;
      end
      if (ack_rewrite_fail && (rewrite_fails[ack_index] != 3'd7)) begin
        rewrite_fails[ack_index] <= rewrite_fails[ack_index] + 3'd1;
      end
      if (alloc_valid) begin
        rewriting[alloc_index] <= 1'b0;
        rewrite_fails[alloc_index] <= '0;
      end
    end
  end

  // Per context: a pass of the step wrote a poisoned line
  logic [MOVES-1:0] met_poison;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      met_poison <= '0;
    end else begin
      if (poison_valid) met_poison[poison_index] <= 1'b1;
      if (alloc_valid) met_poison[alloc_index] <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < MOVES; m++) clear_fails[m] <= '0;
      source_back <= '0;
    end else begin
      if (ack_clear_fail && !rewriting[ack_index] && (clear_fails[ack_index] != 3'd7)) begin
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
      inject_take && (inject_kind == SCH_FAU_DP_IK_CLEAR) && !rewriting[inject_index] |->
      (clear_fails[inject_index] <= 3'(SCH_FAU_CLEAR_RETRIES)))
  else $error("move %0d: clear written again after %0d failures", inject_index,
              clear_fails[inject_index]);

  // The copy is cleared only once the victim is back in card memory
  a_clear_copy_after_source :
  assert property (@(posedge clk) disable iff (!check_on)
      inject_take && (inject_kind == SCH_FAU_DP_IK_REVERT) |-> source_back[inject_index])
  else $error("move %0d: destination cleared before the source write was acknowledged",
              inject_index);

  // A failed source write leaves the step made and writes the source line
  // again, with the slot clear as the buffer holds it
  a_source_fail_rewrites :
  assert property (@(posedge clk) disable iff (!check_on)
      ack_source_fail && !rewriting[ack_index] |-> next_pending && (next_kind == SCH_FAU_DP_IK_CLEAR))
  else $error("move %0d: no rewrite of the source after a failed source write", ack_index);

  // A poisoned source is cleared in place of the revert, and only after the
  // clear and its rewrites failed. The step then stays made.
  a_stay_after_retries :
  assert property (@(posedge clk) disable iff (!check_on)
      ack_apply && (ack_kind == SCH_FAU_DP_AK_STAY) && !rewriting[ack_index] |->
      (clear_fails[ack_index] == 3'(SCH_FAU_CLEAR_RETRIES + 1)))
  else $error("move %0d: poisoned source cleared after %0d failed clears", ack_index,
              clear_fails[ack_index]);

  a_stay_answer :
  assert property (@(posedge clk) disable iff (!check_on)
      ack_stay_ok |-> ack_final && ack_applied && !ack_lost && (ack_status == SCH_FST_MEM_ERROR))
  else $error("move %0d: step with a poisoned source not left made", ack_index);

  // A step that met a poison answers POISONED where it would answer OK, and
  // no other step answers POISONED
  a_poison_status :
  assert property (@(posedge clk) disable iff (!check_on)
      ack_apply && ack_final |->
      (met_poison[ack_index] ? (ack_status != SCH_FST_OK) : (ack_status != SCH_FST_POISONED)))
  else $error("move %0d: answered %0d, poison met %0d", ack_index, ack_status,
              met_poison[ack_index]);

  // A step whose last write failed answers only once a rewrite of that line
  // succeeds, or after the last rewrite failed, and says which
  a_last_fail_waits :
  assert property (@(posedge clk) disable iff (!check_on) ack_last_fail |-> !ack_final)
  else $error("move %0d: answered although its last write failed", ack_index);

  a_rewrite_answer :
  assert property (@(posedge clk) disable iff (!check_on)
      ack_apply && rewriting[ack_index] |->
      (ack_final == (!ack_err || (rewrite_fails[ack_index] == 3'(SCH_FAU_CLEAR_RETRIES - 1)))) &&
      (!ack_final || ((ack_status == SCH_FST_MEM_ERROR) && (ack_lost == ack_err))))
  else $error("move %0d: rewrite answered out of order, %0d rewrites failed", ack_index,
              rewrite_fails[ack_index]);

  a_lost_only_after_rewrites :
  assert property (@(posedge clk) disable iff (!check_on)
      ack_apply && ack_final && ack_lost |-> rewriting[ack_index])
  else $error("move %0d: line reported lost before its rewrites", ack_index);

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

// Stage 3: the line writes of a revert and of a poisoned line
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
    s3_new_line,
    s3_poison_post,
    s3_words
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
  input logic s3_poison_post;
  input logic [SCH_FAU_DP_WORDS-1:0] s3_words;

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

  // Words of the slot a move pass writes
  function automatic logic [SCH_FAU_DP_WORDS-1:0] words_of(logic [2:0] pos, logic wide);
    logic [SCH_FAU_DP_WORDS-1:0] words;
    words = '0;
    if (wide) begin
      words[{pos[2:1], 1'b0}] = 1'b1;
      words[{pos[2:1], 1'b1}] = 1'b1;
    end else begin
      words[pos] = 1'b1;
    end
    return words;
  endfunction

  wire posted = s3_valid && s3_post;
  wire move_write = (s3_ack_kind != SCH_FAU_DP_AK_NORMAL) && (s3_ack_kind != SCH_FAU_DP_AK_WRBACK);
  wire dest_write = (s3_ack_kind == SCH_FAU_DP_AK_RESTORE) || (s3_ack_kind == SCH_FAU_DP_AK_REVERT);
  wire source_clear = (s3_ack_kind == SCH_FAU_DP_AK_CLEAR) || (s3_ack_kind == SCH_FAU_DP_AK_STAY);
  wire [SCH_FAU_DP_WORDS-1:0] step_words = words_of(dest_write ? s3_pos1 : s3_pos0, s3_wide);

  // A line write is whole unless the buffer copy is poisoned
  a_clean_write_whole :
  assert property (@(posedge clk) disable iff (!check_on) posted && !s3_poison_post |-> &s3_words)
  else $error("write of line %h leaves out words %b", s3_line, ~s3_words);

  // A poisoned line is never written from the buffer. A move pass writes its
  // own slot from the step's values, and a write-back writes no byte.
  a_poison_slot_only :
  assert property (@(posedge clk) disable iff (!check_on)
      posted && s3_poison_post |->
      (s3_words == (move_write ? step_words : '0)) && !s3_buf_write)
  else $error("poisoned line %h written with words %b", s3_line, s3_words);

  a_poison_clear_value :
  assert property (@(posedge clk) disable iff (!check_on)
      posted && s3_poison_post && source_clear |->
      (s3_line == s3_line0) && (slot_of(s3_new_line, s3_pos0, s3_wide) == '0))
  else $error("poisoned source line %h not written with its slot clear", s3_line);

  a_stay_only_poisoned :
  assert property (@(posedge clk) disable iff (!check_on)
      posted && (s3_ack_kind == SCH_FAU_DP_AK_STAY) |-> s3_poison_post)
  else $error("source line %h cleared in place of a revert without a poison", s3_line);

  // The copy is cleared in the destination line
  a_copy_clear_line :
  assert property (@(posedge clk) disable iff (!check_on)
      copy_clear |-> (s3_line == s3_line1) &&
      ((victim == '0) || (slot_of(s3_new_line, s3_pos1, s3_wide) != victim)))
  else $error("revert write of line %h does not clear the copy", s3_line);

endmodule

bind sch_fau_dp_commit sch_fau_move_write_checker u_move_write_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s3_valid      (s3_valid),
    .s3_post       (s3_post),
    .s3_buf_write  (s3_buf_write),
    .s3_ack_kind   (s3_ack_kind),
    .s3_line       (s3_line),
    .s3_line0      (s3_line0),
    .s3_line1      (s3_line1),
    .s3_pos0       (s3_pos0),
    .s3_pos1       (s3_pos1),
    .s3_wide       (s3_wide),
    .s3_opa        (s3_opa),
    .s3_new_line   (s3_new_line),
    .s3_poison_post(s3_poison_post),
    .s3_words      (s3_words)
);
