// Write client driver and checker
module sch_mem_wr_client
  import sch_dv_pkg::*;
  import sch_mem_ref_pkg::*;
#(
    parameter string NAME = "wr",
    parameter int    SEED = 1
) (
    input logic clk,
    input logic rst_n,

    output logic         req_valid,
    input  logic         req_ready,
    output logic [ 41:0] req_addr,
    output logic [511:0] req_data,
    output logic [ 63:0] req_strb,
    output logic [  7:0] req_tag,
    input  logic         rsp_valid,
    output logic         rsp_ready,
    input  logic [  7:0] rsp_tag,
    input  logic [  1:0] rsp_err
);

  sch_mem_ref model;

  // Work and settings
  line_addr_t todo[$];
  line_strb_t todo_strb[$];
  int unsigned issue_pct = 100;
  int unsigned stall_pct = 0;
  bit hold = 0;
  bit muted = 0;
  bit armed = 0;
  line_addr_t armed_line;
  longint stamp = 0;

  // Tags in flight
  bit busy[256];
  line_addr_t tag_line[256];
  int tag_version[256];
  bit tag_err[256];
  int outstanding = 0;
  int outstanding_max = 0;
  longint issued = 0;
  longint completed = 0;
  longint errors_seen = 0;

  logic prev_stalled = 0;
  logic [9:0] prev_payload;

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
    outstanding  = 0;
    prev_stalled = 0;
  endfunction

  // Make every written value unique so a read names the write it saw
  function automatic line_data_t next_data();
    line_data_t data;
    for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom();
    stamp++;
    data[63:0] = {16'(SEED), 48'(stamp)};
    return data;
  endfunction

  function automatic void check_response();
    bit ok;
    if (!busy[rsp_tag]) begin
      dv_error($sformatf("%s: acknowledgment with tag %0d not in flight", NAME, rsp_tag));
      return;
    end
    ok = (rsp_err == MEM_OK);
    if (rsp_err != (tag_err[rsp_tag] ? MEM_SLVERR : MEM_OK)) begin
      dv_error($sformatf(
               "%s: tag %0d line %h error %0d, expected %0d",
               NAME,
               rsp_tag,
               tag_line[rsp_tag],
               rsp_err,
               tag_err[rsp_tag] ? MEM_SLVERR : MEM_OK
               ));
    end
    if (!model.write_ack(tag_line[rsp_tag], tag_version[rsp_tag], ok)) begin
      dv_error($sformatf(
               "%s: line %h write %0d acknowledged out of order",
               NAME,
               tag_line[rsp_tag],
               tag_version[rsp_tag]
               ));
    end
    if (!ok) errors_seen++;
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
        req_data  <= next_data();
        req_strb  <= '1;
        req_tag   <= 8'(free_tag());
      end else begin
        req_valid <= 1'b0;
      end
      rsp_ready <= 1'b0;
    end else begin

      // Check the response hold rule
      if (prev_stalled && (!rsp_valid || {rsp_err, rsp_tag} != prev_payload)) begin
        dv_error($sformatf("%s: acknowledgment changed before it was taken", NAME));
      end
      prev_stalled = rsp_valid && !rsp_ready;
      prev_payload = {rsp_err, rsp_tag};

      // Take an acknowledgment
      if (rsp_valid && rsp_ready) check_response();

      // Complete a request
      if (req_valid && req_ready) begin
        busy[req_tag] = 1;
        tag_line[req_tag] = req_addr;
        tag_version[req_tag] = model.write_issue(req_addr, req_data, req_strb, tag_err[req_tag]);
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
          req_strb  <= todo_strb.pop_front();
          req_data  <= next_data();
          req_tag   <= 8'(tag);
        end else begin
          req_valid <= 1'b0;
        end
      end

      rsp_ready <= !hold && !(stall_pct != 0 && $urandom_range(99) < stall_pct);
    end
  end

  function automatic void add(line_addr_t line, line_strb_t strb = '1);
    if (muted) return;
    todo.push_back(line);
    todo_strb.push_back(strb);
  endfunction

  function automatic bit idle();
    return todo.size() == 0 && outstanding == 0 && !req_valid;
  endfunction

endmodule
