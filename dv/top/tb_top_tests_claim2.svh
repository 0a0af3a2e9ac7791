// Queue enable under a steady stream of host loads on table lines

localparam int CLAIM2_AGENTS = 8;
localparam int CLAIM2_WARMUP = 1000;

// Two region drains, each bounded by the host response bound at the
// longest model latency, plus their sweeps and the register unit's settle
localparam int CLAIM2_ANSWER_LIMIT = 2 * (2 * 400 + 256) + 2 * 200 + 64;

bit claim2_stream_on;
bit claim2_watch;
int claim2_open;
int claim2_open_min;
int claim2_loads;

// Loads of table 0's buckets, each agent on its own ID and its own lines
task automatic claim2_agent(int agent);
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;
  line_addr_t base;
  line_addr_t line;
  int count;
  int k;
  base  = line_of(setups[0].base);
  count = 1 << setups[0].log2;
  k = agent;
  while (claim2_stream_on) begin
    line = base + line_addr_t'(k % count);
    u_host.load({line, 6'h0}, 8'(70 + agent), data, resp, poison);
    if (resp != 2'b00 || poison || data != u_mem.peek(line))
      dv_error($sformatf("claim2: load of table line %0h got resp %0d poison %0d", line, resp,
                         poison));
    claim2_loads++;
    k += CLAIM2_AGENTS;
  end
endtask

// Count transactions open at the host ports, sampled between edges
task automatic claim2_monitor();
  claim2_open = 0;
  while (claim2_stream_on || claim2_open != 0) begin
    @(negedge clk);
    if (s_axi_arvalid && s_axi_arready) claim2_open++;
    if (s_axi_awvalid && s_axi_awready) claim2_open++;
    if (s_axi_rvalid && s_axi_rready && s_axi_rlast) claim2_open--;
    if (s_axi_bvalid && s_axi_bready) claim2_open--;
    if (claim2_watch && claim2_open < claim2_open_min) claim2_open_min = claim2_open;
  end
endtask

task automatic test_claim_stream();
  sch_case_key keys[$];
  int waited;
  start_test("claim_stream");
  keys_of("ops", 0, keys);
  enable_table(0);
  u_mem.set_latency(120, 400);
  claim_program_queue(5);

  // Start the stream before the enable
  $display("  %0d host agents load table 0 lines", CLAIM2_AGENTS);
  claim2_stream_on = 1;
  claim2_watch = 0;
  claim2_loads = 0;
  fork
    claim2_monitor();
  join_none
  for (int n = 0; n < CLAIM2_AGENTS; n++) begin
    fork
      begin
        automatic int agent = n;
        claim2_agent(agent);
      end
    join_none
    repeat (5) @(posedge clk);
  end
  repeat (CLAIM2_WARMUP) @(posedge clk);

  // The enable must be answered while the stream runs
  $display("  queue 5: enable written with %0d host loads open", claim2_open);
  claim2_open_min = claim2_open;
  claim2_watch = 1;
  claim_write_start(qreg(5, SCH_REG_Q_CTRL));
  waited = 0;
  while (!claim_answered && waited < CLAIM2_ANSWER_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  claim2_watch = 0;
  if (!claim_answered)
    dv_error($sformatf("queue 5: enable not answered within %0d cycles of host traffic",
                       CLAIM2_ANSWER_LIMIT));
  else $display("  queue 5: enable answered after %0d cycles", waited);
  if (claim2_open_min == 0) dv_error("queue 5: the host slave emptied while the enable waited");
  else $display("  queue 5: at least %0d host loads open throughout", claim2_open_min);

  // Stop the stream, then use the queue
  claim2_stream_on = 0;
  claim_write_wait("queue 5", 20000);
  while (claim2_open != 0) @(posedge clk);
  $display("  %0d stream loads checked", claim2_loads);
  if (claim_resp != 2'b00) dv_error($sformatf("queue 5: enable got %0d, expected OKAY", claim_resp));
  claim_queue_on(5);
  claim_traffic(5, keys);
  end_test("claim_stream");
endtask
