// Read client driver and checker
module sch_mem_rd_client
  import sch_dv_pkg::*;
  import sch_mem_ref_pkg::*;
#(
    parameter string NAME = "rd"
) (
    input logic clk,
    input logic rst_n,

    output logic         req_valid,
    input  logic         req_ready,
    output logic [ 41:0] req_addr,
    output logic [  7:0] req_tag,
    input  logic         rsp_valid,
    output logic         rsp_ready,
    input  logic [  7:0] rsp_tag,
    input  logic [511:0] rsp_data,
    input  logic [  1:0] rsp_err
);

  sch_mem_ref model;

  // Work and settings
  line_addr_t todo[$];
  int unsigned issue_pct = 100;
  int unsigned stall_pct = 0;
  bit hold = 0;
  bit muted = 0;
  bit armed = 0;
  line_addr_t armed_line;

  // Tags in flight
  bit busy[256];
  line_addr_t tag_line[256];
  int tag_oldest[256];
  longint tag_seq[256];
  longint tag_start[256];
  bit [1:0] tag_err[256];
  int outstanding = 0;
  int outstanding_max = 0;
  longint issued = 0;
  longint completed = 0;
  longint errors_seen = 0;
  longint reordered = 0;
  longint newest_answered = -1;
  longint latency_min = 0;
  longint latency_max = 0;
  longint cycle = 0;

  // Previous response, for the hold rule
  logic prev_stalled = 0;
  logic [521:0] prev_payload;

  function automatic int free_tag();
    int start;
    start = $urandom_range(255);
    for (int i = 0; i < 256; i++) begin
      if (!busy[(start+i)%256]) return (start + i) % 256;
    end
    return -1;
  endfunction

  function automatic void forget();
    for (int i = 0; i < 256; i++) busy[i] = 0;
    outstanding = 0;
    prev_stalled = 0;
    newest_answered = -1;
  endfunction

  function automatic void reset_stats();
    completed   = 0;
    reordered   = 0;
    latency_min = 0;
    latency_max = 0;
  endfunction

  function automatic void check_response();
    if (!busy[rsp_tag]) begin
      dv_error($sformatf("%s: response with tag %0d not in flight", NAME, rsp_tag));
      return;
    end
    if (rsp_err != tag_err[rsp_tag]) begin
      dv_error($sformatf(
               "%s: tag %0d line %h error %0d, expected %0d",
               NAME,
               rsp_tag,
               tag_line[rsp_tag],
               rsp_err,
               tag_err[rsp_tag]
               ));
    end else if (rsp_err == MEM_OK && !model.read_legal(
            tag_line[rsp_tag], tag_oldest[rsp_tag], rsp_data
        )) begin
      dv_error($sformatf(
               "%s: tag %0d line %h data %h not a value the line held",
               NAME,
               rsp_tag,
               tag_line[rsp_tag],
               rsp_data[63:0]
               ));
    end
    if (rsp_err != MEM_OK) errors_seen++;
    if (tag_seq[rsp_tag] < newest_answered) reordered++;
    else newest_answered = tag_seq[rsp_tag];
    if (completed == 0 || cycle - tag_start[rsp_tag] < latency_min) begin
      latency_min = cycle - tag_start[rsp_tag];
    end
    if (cycle - tag_start[rsp_tag] > latency_max) latency_max = cycle - tag_start[rsp_tag];
    busy[rsp_tag] = 0;
    outstanding--;
    completed++;
  endfunction

  // Present a request from the last reset cycle on, for the first-cycle test
  task automatic present_now(line_addr_t line);
    if (muted) return;
    armed_line = line;
    armed = 1;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forget();
      if (armed) begin
        req_valid <= 1'b1;
        req_addr  <= armed_line;
        req_tag   <= 8'(free_tag());
      end else begin
        req_valid <= 1'b0;
      end
      rsp_ready <= 1'b0;
    end else begin
      cycle++;

      // Check the response hold rule
      if (prev_stalled && (!rsp_valid || {rsp_err, rsp_tag, rsp_data} != prev_payload)) begin
        dv_error($sformatf("%s: response changed before it was taken", NAME));
      end
      prev_stalled = rsp_valid && !rsp_ready;
      prev_payload = {rsp_err, rsp_tag, rsp_data};

      // Take a response
      if (rsp_valid && rsp_ready) check_response();

      // Complete a request
      if (req_valid && req_ready) begin
        busy[req_tag] = 1;
        tag_line[req_tag] = req_addr;
        tag_oldest[req_tag] = model.read_issue(req_addr, tag_err[req_tag]);
        tag_seq[req_tag] = issued;
        tag_start[req_tag] = cycle;
        outstanding++;
        issued++;
        armed = 0;
        if (outstanding > outstanding_max) outstanding_max = outstanding;
      end

      // Present the next request
      if (!req_valid || req_ready) begin
        int tag;
        tag = free_tag();
        if (todo.size() != 0 && tag >= 0 && $urandom_range(99) < issue_pct) begin
          req_valid <= 1'b1;
          req_addr  <= todo.pop_front();
          req_tag   <= 8'(tag);
        end else begin
          req_valid <= 1'b0;
        end
      end

      rsp_ready <= !hold && !(stall_pct != 0 && $urandom_range(99) < stall_pct);
    end
  end

  function automatic void add(line_addr_t line);
    if (!muted) todo.push_back(line);
  endfunction

  function automatic bit idle();
    return todo.size() == 0 && outstanding == 0 && !req_valid;
  endfunction

endmodule
