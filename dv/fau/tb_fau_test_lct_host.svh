// Host requests on the host reserve of a full conflict table

localparam line_t HOST_FULL_BASE = REGION + 42'hA00;
localparam int GENERAL_ENTRIES = LCT_ENTRIES - HOST_RESERVE;

localparam int ENGINE_READS = (GENERAL_ENTRIES + 1) / 2;

int host_full_answered = 0;
int eng_full_answered = 0;
result_t eng_full_got[ENGINE_READS + 1];
result_t eng_full_exp[ENGINE_READS + 1];
bit eng_full_pair[ENGINE_READS + 1];
longint eng_full_done[ENGINE_READS + 1];

function automatic string host_full_kind(int n);
  case (n % 4)
    0: return "load";
    1: return "store";
    2: return "CAS64";
    default: return "FAA64";
  endcase
endfunction

// Name the request kind only after the wait. Under Verilator a string local of
// an automatic task is shared by the calls that run at once.
task automatic host_full_request(int n, line_t line, int bound);
  result_t got;
  result_t exp;
  longint issued;
  longint done;
  data_t data;
  logic [1:0] resp;
  logic [1:0] exp_resp;
  logic ruser;
  case (n % 4)
    0: begin
      host_read(8'(n), line, data, resp, ruser, exp, issued, done);
      check_host_read("lct_host load", data, resp, ruser, exp);
    end
    1: begin
      host_write(8'(n), line, random_line(), random_strb(), resp, exp_resp, issued, done);
      score.check(resp === exp_resp, $sformatf(
                  "lct_host store to line %h got BRESP %0d, expected %0d", line, resp, exp_resp));
    end
    2: begin
      far_op(SCH_FAR_CAS64, word_addr(line, 0), 0, {64'd0, model_word(line, 0)}, 128'(n), got, exp,
             issued, done);
      check_far("lct_host CAS64", SCH_FAR_CAS64, got, exp);
    end
    default: begin
      far_op(SCH_FAR_FAA64, word_addr(line, 1), 0, '0, 128'(n), got, exp, issued, done);
      check_far("lct_host FAA64", SCH_FAR_FAA64, got, exp);
    end
  endcase
  $display("lct_host: host %s %0d latency %0d cycles", host_full_kind(n), n, done - issued);
  score.check(
      done - issued <= bound, $sformatf(
      "lct_host: host %s %0d latency %0d over bound %0d", host_full_kind(n), n, done - issued, bound
      ));
  host_full_answered++;
endtask

task automatic eng_full_read(int index, line_t line0, line_t line1);
  longint issued;
  eng_full_pair[index] = line1 != line0;
  eng_op(index % 3, eng_full_pair[index] ? SCH_EOP_RD2 : SCH_EOP_RD1, line0, line1, 0, 0, 1'b1, '0,
         '0, eng_full_got[index], eng_full_exp[index], issued, eng_full_done[index]);
  eng_full_answered++;
endtask

task automatic test_lct_host();
  int bound;
  int accepted_before;
  longint start;
  longint released;
  line_t extra_line;
  bound = 2 * BOUND_L + LINES + BOUND_FIXED;
  extra_line = HOST_FULL_BASE + GENERAL_ENTRIES + HOST_RESERVE;
  u_card_mem.set_latency(BOUND_L, BOUND_L);
  u_card_mem.set_reorder(1);
  for (int k = 0; k <= GENERAL_ENTRIES + HOST_RESERVE; k++)
    preload(HOST_FULL_BASE + k, random_line());

  // Fill the general entries with engine pair reads whose fills are held. A
  // pair read takes two entries, because the engine cannot keep enough
  // single-line reads open to fill them.
  $display("lct_host: %0d engine reads of %0d lines with held fills, memory latency %0d",
           ENGINE_READS, GENERAL_ENTRIES, BOUND_L);
  accepted_before = eng_accepted;
  start = cycle;
  for (int k = 0; k < GENERAL_ENTRIES; k++) u_card_mem.hold_reads(HOST_FULL_BASE + k);
  for (int k = 0; k < ENGINE_READS; k++) begin
    automatic int index = k;
    automatic line_t line0 = HOST_FULL_BASE + 2 * k;
    automatic line_t line1 = 2 * k + 1 < GENERAL_ENTRIES ? line0 + 1 : line0;
    fork
      eng_full_read(index, line0, line1);
    join_none
  end
  while (eng_accepted - accepted_before < ENGINE_READS && cycle < start + bound) @(posedge clk);
  score.check(
      eng_accepted - accepted_before == ENGINE_READS, $sformatf(
      "lct_host: %0d of %0d engine reads accepted", eng_accepted - accepted_before, ENGINE_READS));
  wait_cycles(40);
  $display("lct_host: engine reads accepted by cycle %0d", cycle);

  // Send one host request per reserved entry, all at once
  $display("lct_host: %0d host requests on new lines, bound %0d cycles", HOST_RESERVE, bound);
  start = cycle;
  for (int n = 0; n < HOST_RESERVE; n++) begin
    automatic int request = n;
    fork
      host_full_request(request, HOST_FULL_BASE + GENERAL_ENTRIES + request, bound);
    join_none
  end
  while (host_full_answered < HOST_RESERVE && cycle < start + 2 * bound) @(posedge clk);
  score.check(host_full_answered == HOST_RESERVE, $sformatf(
              "lct_host: %0d of %0d host requests answered while the engine fills were held",
              host_full_answered,
              HOST_RESERVE
              ));
  score.check(eng_full_answered == 0,
              "lct_host: an engine read was answered while its fill was held");

  // One more engine read finds no general entry free
  $display("lct_host: engine RD1 of one more line %h", extra_line);
  fork
    eng_full_read(ENGINE_READS, extra_line, extra_line);
  join_none
  wait_cycles(bound);
  score.check(eng_full_answered == 0, "lct_host: an engine read got an entry of the host reserve");

  // Release the fills and collect the engine reads
  released = cycle;
  $display("lct_host: engine fills released at cycle %0d", released);
  for (int k = 0; k < GENERAL_ENTRIES; k++) u_card_mem.release_reads(HOST_FULL_BASE + k);
  u_card_mem.end_holds();
  while (eng_full_answered < ENGINE_READS + 1 && cycle < released + 2 * bound) @(posedge clk);
  score.check(eng_full_answered == ENGINE_READS + 1, $sformatf(
              "lct_host: %0d of %0d engine reads answered after the release",
              eng_full_answered,
              ENGINE_READS + 1
              ));
  for (int k = 0; k <= ENGINE_READS; k++)
    check_eng(eng_full_pair[k] ? "lct_host RD2" : "lct_host RD1",
              eng_full_pair[k] ? SCH_EOP_RD2 : SCH_EOP_RD1, 1'b1, eng_full_got[k], eng_full_exp[k]);
  $display("lct_host: engine RD1 of the extra line answered %0d cycles after the release",
           eng_full_done[ENGINE_READS] - released);
endtask
