// Far-atomic unit tests, included in tb_fau

localparam line_t REGION = 42'h100000;

// Result checks
function automatic void check_far(string what, logic [2:0] op, result_t got, result_t exp);
  bit ok;
  ok = !got.lost && got.status == exp.status && got.applied == exp.applied;
  if (ok && (exp.status == SCH_FST_OK || exp.status == SCH_FST_CMP_FAIL)) begin
    case (op)
      SCH_FAR_CAS128: ok = got.data0 == exp.data0 && got.beats == 1;
      SCH_FAR_READ2: ok = got.data0 == exp.data0 && got.data1 == exp.data1 && got.beats == 2;
      default: ok = got.data0 == exp.data0 && got.beats == 1;
    endcase
  end
  if (ok && exp.status == SCH_FST_BAD_REQUEST) ok = got.data0 == '0;
  score.check(ok, $sformatf(
              "%s: far op %0d got %s applied %0d data %h, expected %s applied %0d data %h",
              what,
              op,
              status_name(
                  got.status
              ),
              got.applied,
              got.data0[127:0],
              status_name(
                  exp.status
              ),
              exp.applied,
              exp.data0[127:0]
              ));
endfunction

function automatic void check_eng(string what, logic [2:0] op, bit wide, result_t got,
                                  result_t exp);
  bit ok;
  ok = !got.lost && got.status == exp.status && got.applied == exp.applied;
  if (ok && (exp.status == SCH_FST_OK || exp.status == SCH_FST_CMP_FAIL)) begin
    case (op)
      SCH_EOP_RD1: ok = got.data0 == exp.data0 && got.beats == 1;
      SCH_EOP_RD2: ok = got.data0 == exp.data0 && got.data1 == exp.data1 && got.beats == 2;
      SCH_EOP_MOVE: ok = got.beats == 1;
      default:
      ok = wide ? got.data0[127:0] == exp.data0[127:0] : got.data0[63:0] == exp.data0[63:0];
    endcase
  end
  score.check(ok, $sformatf(
              "%s: engine op %0d got %s applied %0d data %h, expected %s applied %0d data %h",
              what,
              op,
              status_name(
                  got.status
              ),
              got.applied,
              got.data0[127:0],
              status_name(
                  exp.status
              ),
              exp.applied,
              exp.data0[127:0]
              ));
endfunction

function automatic void check_host_read(string what, data_t data, logic [1:0] rresp, logic ruser,
                                        result_t exp);
  bit ok;
  if (exp.status == SCH_FST_POISONED) ok = rresp == SCH_AXI_OKAY && ruser === 1'b1;
  else ok = rresp == SCH_AXI_OKAY && ruser === 1'b0 && data == exp.data0;
  score.check(ok, $sformatf(
              "%s: host read got resp %0d poison %0d data %h, expected poison %0d data %h",
              what,
              rresp,
              ruser,
              data[127:0],
              exp.status == SCH_FST_POISONED,
              exp.data0[127:0]
              ));
endfunction

// Blocking forms that check against the model
task automatic far_checked(string what, logic [2:0] op, logic [47:0] addr0, logic [47:0] addr1,
                           logic [127:0] cmp, logic [127:0] swp, output result_t got);
  result_t exp;
  longint  issued;
  longint  done;
  far_op(op, addr0, addr1, cmp, swp, got, exp, issued, done);
  check_far(what, op, got, exp);
endtask

task automatic eng_checked(string what, int client, logic [2:0] op, line_t line0, line_t line1,
                           int slot0, int slot1, bit wide, slot_t cmp, slot_t new_value,
                           output result_t got);
  result_t exp;
  longint  issued;
  longint  done;
  eng_op(client, op, line0, line1, slot0, slot1, wide, cmp, new_value, got, exp, issued, done);
  check_eng(what, op, wide, got, exp);
endtask

task automatic host_write_checked(string what, logic [7:0] id, line_t line, data_t data,
                                  strb_t strb);
  logic [1:0] bresp;
  logic [1:0] exp;
  longint issued;
  longint done;
  host_write(id, line, data, strb, bresp, exp, issued, done);
  score.check(bresp === exp, $sformatf(
              "%s: host store to line %h got BRESP %0d, expected %0d", what, line, bresp, exp));
endtask

task automatic host_read_checked(string what, logic [7:0] id, line_t line);
  data_t data;
  logic [1:0] rresp;
  logic ruser;
  result_t exp;
  longint issued;
  longint done;
  host_read(id, line, data, rresp, ruser, exp, issued, done);
  check_host_read(what, data, rresp, ruser, exp);
endtask

// Compare card memory with the model once every write is acknowledged
task automatic check_card_memory(string what, line_t first, int count);
  int bad;
  bad = 0;
  for (int i = 0; i < count; i++) begin
    if (u_card_mem.peek(first + i) != model.get(first + i)) begin
      bad++;
      if (bad <= 4)
        $display(
            "  card line %h holds %h, model %h",
            first + i,
            u_card_mem.peek(
                first + i
            ),
            model.get(
                first + i
            )
        );
    end
  end
  score.check(bad == 0, $sformatf(
              "%s: %0d of %0d card lines differ from the model", what, bad, count));
endtask

function automatic strb_t word_mask(int word);
  strb_t mask;
  mask = '0;
  mask[8*word+:8] = 8'hFF;
  return mask;
endfunction

function automatic bit [63:0] model_word(line_t line, int word);
  data_t value;
  value = model.get(line);
  return value[64*word+:64];
endfunction

function automatic slot_t model_slot(line_t line, int slot, bit wide);
  return slot_get(model.get(line), slot, wide);
endfunction

function automatic bit [47:0] word_addr(line_t line, int word);
  return addr_of(line, 8 * word);
endfunction

// One of each request through the whole unit
task automatic test_smoke();
  result_t got;
  line_t   line;
  line = REGION;
  u_card_mem.set_latency(60, 120);
  preload(line, random_line());
  preload(line + 1, random_line());
  $display("smoke: host store and load");
  host_write_checked("smoke store", 8'd1, line, random_line(), random_strb());
  host_read_checked("smoke load", 8'd2, line);
  $display("smoke: far CAS64 hit and miss");
  far_checked("smoke CAS64 hit", SCH_FAR_CAS64, word_addr(line, 3), 0, {64'd0, model_word(line, 3)},
              128'h1234, got);
  far_checked("smoke CAS64 miss", SCH_FAR_CAS64, word_addr(line, 3), 0, 128'h5555, 128'h1, got);
  $display("smoke: engine RD2");
  eng_checked("smoke RD2", 0, SCH_EOP_RD2, line, line + 1, 0, 0, 1'b1, '0, '0, got);
  $display("smoke: far READ2");
  far_checked("smoke READ2", SCH_FAR_READ2, addr_of(line), addr_of(line + 1), '0, '0, got);
endtask

`include "tb_fau_test_mixed.svh"
`include "tb_fau_test_stress.svh"
`include "tb_fau_test_errors.svh"
`include "tb_fau_test_misc.svh"
`include "tb_fau_test_mut.svh"
`include "tb_fau_test_edges.svh"
`include "tb_fau_test_fill_bank.svh"
`include "tb_fau_test_revert_ecc.svh"
`include "tb_fau_test_step_poison.svh"
`include "tb_fau_test_lost.svh"
`include "tb_fau_test_claim.svh"
`include "tb_fau_test_claim_lost.svh"
`include "tb_fau_test_claim_short.svh"
`include "tb_fau_test_claim_far.svh"
`include "tb_fau_test_lct_host.svh"
`include "tb_fau_test_burst.svh"

task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "mixed": test_mixed();
    "hotline": test_hotline();
    "set_pairs": test_set_pairs();
    "read2_starve": test_read2_starve();
    "claim_order": test_claim_order();
    "lct_full": test_lct_full();
    "lct_host": test_lct_host();
    "set_pinned": test_set_pinned();
    "errors": test_errors();
    "err_burst": test_err_burst();
    "move_errors": test_move_errors();
    "move_cas": test_move_cas();
    "ecc": test_ecc();
    "maint": test_maint();
    "reset": test_reset();
    "far_hold": test_far_hold();
    "clean_log": test_clean_log();
    "shape_long": test_shape_long();
    "shape_burst": test_shape_burst();
    "fill_one": test_fill_one();
    "rsp_backup": test_rsp_backup();
    "drain_second": test_drain_second();
    "held_reads": test_held_reads();
    "move_poison": test_move_poison();
    "fill_bank": test_fill_bank();
    "rid_all": test_rid_all();
    "revert_ecc": test_revert_ecc();
    "move_step_poison": test_move_step_poison();
    "move_step_poison_copies": test_move_step_poison_copies();
    "lost_queue": test_lost_queue();
    "claim_stream": test_claim_stream();
    "claim_lost": test_claim_lost();
    "claim_short": test_claim_short();
    "claim_far": test_claim_far();
    "poison_wrback": test_poison_wrback();
    default: score.check(0, $sformatf("unknown test %s", name));
  endcase
endtask
