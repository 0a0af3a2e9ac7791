// Pair read short of general entries under younger single-line traffic

localparam line_t SHORT_PAIR = REGION + 42'h200;
localparam line_t SHORT_JOIN = REGION + 42'h240;
localparam line_t SHORT_HOST = REGION + 42'h281;
localparam int SHORT_HOST_LINES = 16;
localparam int SHORT_READERS = 4;
localparam int SHORT_STAGGER = 34;
localparam int SHORT_JOINERS = 6;
localparam int SHORT_LEAD = 600;

// The traffic stops at this limit, so a starved pair read still ends and its
// latency can be judged
localparam int SHORT_LIMIT = 10000;

bit short_on = 0;
int short_ops = 0;
int short_live = 0;

// Host loads of lines of set 1, the readers started apart so that a fill is
// always in flight
task automatic short_reader(int n);
  data_t data;
  logic [1:0] rresp;
  logic ruser;
  result_t exp;
  longint issued;
  longint done;
  int k;
  k = 4 * n;
  short_live++;
  wait_cycles(SHORT_STAGGER * n);
  while (short_on) begin
    host_read(8'(40 + n), SHORT_HOST + 2 * (k % SHORT_HOST_LINES), data, rresp, ruser, exp, issued,
              done);
    check_host_read("claim_short load", data, rresp, ruser, exp);
    short_ops++;
    k++;
  end
  short_live--;
endtask

// Engine reads that join one line of set 0 while it has an entry
task automatic short_joiner(int client);
  result_t got;
  result_t exp;
  longint  issued;
  longint  done;
  short_live++;
  while (short_on) begin
    eng_op(client, SCH_EOP_RD1, SHORT_JOIN, SHORT_JOIN, 0, 0, 1'b1, '0, '0, got, exp, issued, done);
    check_eng("claim_short RD1", SCH_EOP_RD1, 1'b1, got, exp);
    short_ops++;
  end
  short_live--;
endtask

task automatic test_claim_short();
  int bound;
  longint start;
  longint issued;
  longint done;
  result_t got;
  result_t exp;
  bound = 4 * BOUND_L + 2 * LINES + BOUND_FIXED;
  u_card_mem.set_latency(BOUND_L, BOUND_L);
  u_card_mem.set_reorder(0);
  preload(SHORT_PAIR, random_line());
  preload(SHORT_PAIR + 2, random_line());
  preload(SHORT_JOIN, random_line());
  for (int k = 0; k < SHORT_HOST_LINES; k++) preload(SHORT_HOST + 2 * k, random_line());

  // Start the single-line traffic, then the pair read
  $display("claim_short: %0d host readers and %0d engine joiners, memory latency %0d",
           SHORT_READERS, SHORT_JOINERS, BOUND_L);
  short_on = 1;
  start = cycle;
  for (int n = 0; n < SHORT_READERS; n++) begin
    automatic int reader = n;
    fork
      short_reader(reader);
    join_none
  end
  for (int c = 0; c < SHORT_JOINERS; c++) begin
    automatic int client = c % 3;
    fork
      short_joiner(client);
    join_none
  end
  fork
    begin
      wait_cycles(SHORT_LEAD);
      $display("claim_short: READ2 of lines %h and %h at cycle %0d", SHORT_PAIR, SHORT_PAIR + 2,
               cycle);
      far_op(SCH_FAR_READ2, addr_of(SHORT_PAIR), addr_of(SHORT_PAIR + 2), '0, '0, got, exp, issued,
             done);
      check_far("claim_short READ2", SCH_FAR_READ2, got, exp);
      short_on = 0;
    end
    begin
      while (short_on && cycle < start + SHORT_LIMIT) @(posedge clk);
      if (short_on) $display("claim_short: traffic stopped at the limit, cycle %0d", cycle);
      short_on = 0;
    end
  join
  while (short_live != 0) @(posedge clk);
  $display("claim_short: %0d single-line requests answered", short_ops);
  $display("claim_short: READ2 latency %0d cycles, bound %0d", done - issued, bound);
  score.check(short_ops > 0, "claim_short: no single-line traffic ran");
  score.check(done - issued <= bound, $sformatf(
              "claim_short: READ2 latency %0d over bound %0d", done - issued, bound));
endtask
