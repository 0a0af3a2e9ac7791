// Elastic transfer expectations
package sch_elastic_pkg;
  import sch_dv_pkg::dv_error;

  typedef bit [1023:0] xfer_t;

  // Transfers seen on one valid/ready channel
  class sch_elastic_channel;
    string name;
    xfer_t log[$];
    int unsigned next;
    longint cycle;
    event tick;

    function new(string name);
      this.name = name;
      next = 0;
      cycle = 0;
    endfunction

    function void record(xfer_t value);
      log.push_back(value);
    endfunction

    function int unsigned pending();
      return log.size() - next;
    endfunction

    // Drop what was seen so far, as after a reset
    function void flush();
      next = log.size();
    endfunction
  endclass

  // Expected transfers on one channel, in order or as a set
  class sch_elastic_seq;
    sch_elastic_channel channel;
    xfer_t value[$];
    xfer_t mask[$];
    bit taken[$];
    bit ordered;
    int unsigned timeout;
    int unsigned idle;
    int unsigned matched;
    bit done;
    bit ok;
    string label;

    function new(sch_elastic_channel channel, int unsigned timeout, bit ordered = 1,
                 string label = "");
      this.channel = channel;
      this.timeout = timeout;
      this.ordered = ordered;
      this.label = label;
      idle = 0;
      matched = 0;
      done = 0;
      ok = 1;
    endfunction

    function void add(xfer_t value, xfer_t mask = '1);
      this.value.push_back(value & mask);
      this.mask.push_back(mask);
      taken.push_back(0);
    endfunction

    function string name();
      return (label == "") ? channel.name : label;
    endfunction

    // Take every transfer seen so far; done when all matched or on a failure
    function void poll();
      while (!done && channel.pending() != 0) begin
        xfer_t seen;
        int hit;
        seen = channel.log[channel.next];
        channel.next++;
        hit = -1;
        if (ordered) begin
          if ((seen & mask[matched]) == value[matched]) hit = int'(matched);
        end else begin
          foreach (value[i]) begin
            if (hit < 0 && !taken[i] && (seen & mask[i]) == value[i]) hit = i;
          end
        end
        if (hit < 0) begin
          dv_error(
              $sformatf(
              "%s: transfer %0d of %0d unexpected: %0h", name(), matched + 1, value.size(), seen));
          ok   = 0;
          done = 1;
        end else begin
          taken[hit] = 1;
          matched++;
          idle = 0;
        end
      end
      if (!done && matched == value.size()) done = 1;
    endfunction

    // Count one cycle without progress
    function void tick();
      if (done) return;
      idle++;
      if (idle > timeout) begin
        dv_error($sformatf(
                 "%s: timeout after %0d idle cycles, %0d of %0d transfers seen",
                 name(),
                 timeout,
                 matched,
                 value.size()
                 ));
        ok   = 0;
        done = 1;
      end
    endfunction
  endclass

  // Match sequences that run at the same time on different channels. One process
  // polls them all, because forked processes that each take a loop element are
  // not reliable in every simulator.
  task automatic expect_concurrent(sch_elastic_seq seqs[$], output bit ok);
    bit all_done;
    ok = 1;
    foreach (seqs[i]) begin
      foreach (seqs[j]) begin
        if (j > i && seqs[i].channel == seqs[j].channel) begin
          dv_error(
              $sformatf(
              "%s and %s share a channel in one concurrent group", seqs[i].name(), seqs[j].name()));
          ok = 0;
        end
      end
    end
    if (seqs.size() == 0) return;
    forever begin
      all_done = 1;
      foreach (seqs[i]) begin
        seqs[i].poll();
        if (!seqs[i].done) all_done = 0;
      end
      if (all_done) break;
      @(seqs[0].channel.tick);
      foreach (seqs[i]) seqs[i].tick();
    end
    foreach (seqs[i]) begin
      if (!seqs[i].ok) ok = 0;
    end
  endtask

  // Match one sequence
  task automatic expect_seq(sch_elastic_seq seq, output bit ok);
    sch_elastic_seq one[$];
    one.push_back(seq);
    expect_concurrent(one, ok);
  endtask

  // Match sequences one after another
  task automatic expect_sequenced(sch_elastic_seq seqs[$], output bit ok);
    ok = 1;
    foreach (seqs[i]) begin
      bit seq_ok;
      expect_seq(seqs[i], seq_ok);
      if (!seq_ok) begin
        ok = 0;
        return;
      end
    end
  endtask

  // Expect no transfer on a channel for a number of cycles
  task automatic expect_quiet(sch_elastic_channel channel, int unsigned cycles, output bit ok);
    ok = 1;
    repeat (cycles) begin
      if (channel.pending() != 0) break;
      @(channel.tick);
    end
    if (channel.pending() != 0) begin
      dv_error($sformatf("%s: unexpected transfer %0h", channel.name, channel.log[channel.next]));
      ok = 0;
    end
  endtask

  // Fail on transfers that no expectation took
  function automatic bit check_drained(sch_elastic_channel channel);
    if (channel.pending() != 0) begin
      dv_error($sformatf(
               "%s: %0d transfers left unmatched, first %0h",
               channel.name,
               channel.pending(),
               channel.log[channel.next]
               ));
      return 0;
    end
    return 1;
  endfunction

endpackage

// Records every transfer of one channel
module sch_elastic_mon #(
    parameter int    W    = 1,
    parameter string NAME = "channel"
) (
    input logic         clk,
    input logic         rst_n,
    input logic         valid,
    input logic         ready,
    input logic [W-1:0] payload
);

  sch_elastic_pkg::sch_elastic_channel channel = new(NAME);

  initial begin
    if (channel == null) channel = new(NAME);
  end

  always @(posedge clk) begin
    if (channel == null) channel = new(NAME);
    if (rst_n && valid && ready) channel.record(sch_elastic_pkg::xfer_t'(payload));
    channel.cycle++;
    ->channel.tick;
  end

endmodule
