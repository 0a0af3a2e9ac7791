// Region claim under steady host traffic

localparam line_t CLAIM_BASE = REGION + 42'h400;
localparam line_t CLAIM_MASK = 42'hF;
localparam int CLAIM_LINES = 16;
localparam line_t STREAM_BASE = REGION + 42'h800;
localparam int STREAM_AGENTS = 8;
localparam int STREAM_LINES = 4;

// The claim leaves its wait four cycles after the last earlier answer, and
// its sweep then visits every set once and writes back the changed lines of
// the region, each within one memory round trip of the last.
localparam int CLAIM_END_CYCLES = 4;
localparam int CLAIM_SWEEP_BOUND = LINES / SET_WAYS + 2 * BOUND_L + 4 * CLAIM_LINES + 64;

bit stream_on = 0;
int stream_ops = 0;
int stream_live = 0;
int stream_open = 0;
int stream_open_min = 0;
bit stream_watch = 0;

// Track transactions open at the host ports
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    stream_open = 0;
  end else begin
    if (s_axi_arvalid && s_axi_arready) stream_open++;
    if (s_axi_awvalid && s_axi_awready) stream_open++;
    if (s_axi_rvalid && s_axi_rready && s_axi_rlast) stream_open--;
    if (s_axi_bvalid && s_axi_bready) stream_open--;
    if (stream_watch && stream_open < stream_open_min) stream_open_min = stream_open;
  end
end

// One host agent: loads of its own lines, or stores to its own lines under its own ID
task automatic stream_agent(int n, bit write);
  line_t line;
  data_t data;
  logic [1:0] resp;
  logic [1:0] exp_resp;
  logic ruser;
  result_t exp;
  longint issued;
  longint done;
  int k;
  k = 0;
  stream_live++;
  while (stream_on) begin
    line = STREAM_BASE + (write ? 64 : 0) + STREAM_LINES * n + (k % STREAM_LINES);
    if (write) begin
      host_write(8'(32 + n), line, random_line(), random_strb(), resp, exp_resp, issued, done);
      score.check(resp === exp_resp, $sformatf(
                  "claim_stream: store to line %h got BRESP %0d, expected %0d", line, resp,
                  exp_resp));
    end else begin
      host_read(8'(16 + n), line, data, resp, ruser, exp, issued, done);
      check_host_read("claim_stream load", data, resp, ruser, exp);
    end
    stream_ops++;
    k++;
  end
  stream_live--;
endtask

// One claim under the stream, with the host taking responses at the given stall rate
task automatic claim_round(int stall_pct);
  int pending;
  int prior_reads[$];
  int prior_writes[$];
  longint start;
  longint finish;
  longint last_answer;
  longint took;
  bit finished;
  int err_mark;
  rsp_stall_pct = stall_pct;

  // Bring half the region into the buffer, changed
  $display("claim_stream: stores to the region before the claim");
  for (int i = 0; i < CLAIM_LINES / 2; i++)
    host_write_checked("claim_stream region store", 8'(i), CLAIM_BASE + i, random_line(), '1);

  // Start the stream and let it settle
  $display("claim_stream: %0d load and %0d store agents on other lines", STREAM_AGENTS,
           STREAM_AGENTS);
  stream_on  = 1;
  stream_ops = 0;
  for (int n = 0; n < 2 * STREAM_AGENTS; n++) begin
    fork
      begin
        automatic int agent = n;
        stream_agent(agent % STREAM_AGENTS, agent >= STREAM_AGENTS);
      end
    join_none
    wait_cycles(3);
  end
  wait_cycles(600);

  // Open loads and partial stores on the region that the claim must wait for
  $display("claim_stream: region loads and partial stores just before the claim");
  pending = 0;
  for (int i = 0; i < 4; i++) begin
    pending += 2;
    fork
      begin
        automatic int index = i;
        fork
          begin
            host_read_checked("claim_stream region load", 8'(8 + index), CLAIM_BASE + index);
            pending--;
          end
          begin
            host_write_checked("claim_stream region partial store", 8'(12 + index),
                               CLAIM_BASE + CLAIM_LINES / 2 + index, random_line(),
                               random_strb());
            pending--;
          end
        join
      end
    join_none
    wait_cycles(1);
  end
  wait_cycles(20);

  // Record what is open at the ports when the claim starts
  start = cycle;
  for (int t = host_rd_next > TICKETS ? host_rd_next - TICKETS : 0; t < host_rd_next; t++)
    if (host_ar_done[t%TICKETS] && !host_r_done[t%TICKETS]) prior_reads.push_back(t);
  for (int t = host_wr_next > TICKETS ? host_wr_next - TICKETS : 0; t < host_wr_next; t++)
    if (host_aw_done[t%TICKETS] && !host_b_done[t%TICKETS]) prior_writes.push_back(t);
  $display("claim_stream: claim at cycle %0d with %0d loads and %0d stores open", start,
           prior_reads.size(), prior_writes.size());
  score.check(prior_reads.size() + prior_writes.size() >= 8,
              "claim_stream: the region requests are open when the claim starts");

  // Refuse the region to new requests, as the register block does
  sch_reg_q_sqbase[0+:42] = CLAIM_BASE;
  sch_reg_q_cqbase[0+:42] = CLAIM_BASE;
  sch_reg_q_sqlog2[0+:5] = 5'd3;
  sch_reg_q_cqlog2[0+:5] = 5'd2;
  sch_reg_fau_queue_busy[0] = 1'b1;
  err_mark = err_codes.size();
  stream_open_min = stream_open;
  stream_watch = 1;
  finished = 0;
  fork
    begin
      maintenance(SCH_MNT_CLAIM, CLAIM_BASE, CLAIM_MASK, took);
      finished = 1;
    end
    begin
      data_t data;
      logic [1:0] rresp;
      logic ruser;
      result_t exp;
      longint issued;
      longint done;
      wait_cycles(12);
      host_read(8'd30, CLAIM_BASE + 1, data, rresp, ruser, exp, issued, done);
      score.check(rresp == SCH_AXI_SLVERR && data == '0 && ruser == 1'b0, $sformatf(
                  "claim_stream: load of the claimed region got resp %0d, expected SLVERR",
                  rresp));
    end
  join_any
  while (!(finished || cycle - start > 20000)) @(posedge clk);
  finish = cycle;
  stream_watch = 0;
  score.check(finished, "claim_stream: claim finished under the host stream");
  $display("claim_stream: claim took %0d cycles, at least %0d host transactions open throughout",
           finish - start, stream_open_min);
  score.check(stream_open_min > 0, "claim_stream: the host slave never emptied during the claim");
  check_card_memory("claim_stream region after the claim", CLAIM_BASE, CLAIM_LINES);

  // Every earlier transaction answered before the claim ended, within its bound
  last_answer = start;
  foreach (prior_reads[i]) begin
    automatic int slot = prior_reads[i] % TICKETS;
    score.check(host_r_done[slot] && host_r_time[slot] <= finish, $sformatf(
                "claim_stream: load %0d accepted before the claim was not answered before it",
                prior_reads[i]));
    score.check(host_r_time[slot] - host_rd_issue[slot] <= HOST_RESERVE_BOUND, $sformatf(
                "claim_stream: load %0d took %0d cycles", prior_reads[i],
                host_r_time[slot] - host_rd_issue[slot]));
    if (host_r_time[slot] > last_answer) last_answer = host_r_time[slot];
  end
  foreach (prior_writes[i]) begin
    automatic int slot = prior_writes[i] % TICKETS;
    score.check(host_b_done[slot] && host_b_time[slot] <= finish, $sformatf(
                "claim_stream: store %0d accepted before the claim was not answered before it",
                prior_writes[i]));
    score.check(host_b_time[slot] - host_wr_issue[slot] <= HOST_RESERVE_BOUND, $sformatf(
                "claim_stream: store %0d took %0d cycles", prior_writes[i],
                host_b_time[slot] - host_wr_issue[slot]));
    if (host_b_time[slot] > last_answer) last_answer = host_b_time[slot];
  end
  $display("claim_stream: last earlier answer %0d cycles after the claim, claim done %0d after it",
           last_answer - start, finish - last_answer);
  score.check(finish - last_answer <= CLAIM_END_CYCLES + CLAIM_SWEEP_BOUND, $sformatf(
              "claim_stream: claim ended %0d cycles after the last earlier answer, bound %0d",
              finish - last_answer, CLAIM_END_CYCLES + CLAIM_SWEEP_BOUND));

  // Stop the stream and check the region
  stream_on = 0;
  while (!(pending == 0 && stream_live == 0 && outstanding() == 0)) @(posedge clk);
  $display("claim_stream: %0d stream requests answered", stream_ops);
  score.check(err_count(SCH_ERR_HOST_REGION, err_mark) == 1,
              "claim_stream: one region record for the refused load");
  sch_reg_fau_queue_busy[0] = 1'b0;
  rsp_stall_pct = 0;
endtask

task automatic test_claim_stream();
  u_card_mem.set_latency(BOUND_L, BOUND_L);
  u_card_mem.set_reorder(0);
  for (int i = 0; i < CLAIM_LINES; i++) preload(CLAIM_BASE + i, random_line());
  for (int i = 0; i < 2 * STREAM_AGENTS * STREAM_LINES + 64; i++)
    preload(STREAM_BASE + i, random_line());
  $display("claim_stream: first claim, responses taken at once");
  claim_round(0);
  $display("claim_stream: second claim, 30%% of response cycles stalled by the host");
  claim_round(30);
endtask
