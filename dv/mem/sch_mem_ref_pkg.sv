// Line reference for the memory interface test
package sch_mem_ref_pkg;
  import sch_dv_pkg::*;

  localparam bit [1:0] MEM_OK = 2'd0;
  localparam bit [1:0] MEM_SLVERR = 2'd1;
  localparam bit [1:0] MEM_POISON = 2'd2;

  // Every value a line has been given, in issue order. A read may return any value
  // from the last one acknowledged before it was issued up to the newest one issued.
  class sch_mem_ref;
    line_data_t versions[line_addr_t][$];
    bit failed[line_addr_t][$];
    int stable[line_addr_t];
    int next_ack[line_addr_t];
    bit [1:0] read_err[line_addr_t];
    bit write_err[line_addr_t];

    function void init_line(line_addr_t line, line_data_t data);
      versions[line] = {data};
      failed[line]   = {1'b0};
      stable[line]   = 0;
      next_ack[line] = 1;
    endfunction

    function void touch(line_addr_t line);
      if (!versions.exists(line)) init_line(line, '0);
    endfunction

    // Expect the next read or write of a line to end in an error
    function void expect_read_error(line_addr_t line, bit [1:0] err);
      read_err[line] = err;
    endfunction

    function void expect_write_error(line_addr_t line);
      write_err[line] = 1;
    endfunction

    // Note a read at its request handshake
    function int read_issue(line_addr_t line, output bit [1:0] err);
      touch(line);
      err = MEM_OK;
      if (read_err.exists(line)) begin
        err = read_err[line];
        read_err.delete(line);
      end
      return stable[line];
    endfunction

    function bit read_legal(line_addr_t line, int oldest, line_data_t data);
      for (int v = oldest; v < versions[line].size(); v++) begin
        if (!failed[line][v] && versions[line][v] == data) return 1;
      end
      return 0;
    endfunction

    // Note a write at its request handshake and return its version
    function int write_issue(line_addr_t line, line_data_t data, line_strb_t strb, output bit err);
      line_data_t merged;
      touch(line);
      merged = versions[line][versions[line].size()-1];
      for (int b = 0; b < 64; b++) begin
        if (strb[b]) merged[8*b+:8] = data[8*b+:8];
      end
      versions[line].push_back(merged);
      failed[line].push_back(1'b0);
      err = 0;
      if (write_err.exists(line)) begin
        err = 1;
        write_err.delete(line);
      end
      return versions[line].size() - 1;
    endfunction

    // Note a write acknowledgment; acknowledgments of one line come in issue order
    function bit write_ack(line_addr_t line, int version, bit ok);
      bit in_order;
      in_order = (version == next_ack[line]);
      if (version >= next_ack[line]) next_ack[line] = version + 1;
      if (ok) begin
        if (version > stable[line]) stable[line] = version;
      end else begin
        failed[line][version] = 1;
      end
      return in_order;
    endfunction

    // Values that reached memory, in order, for the per-line order check
    function void applied(line_addr_t line, ref line_data_t values[$]);
      values.delete();
      for (int v = 1; v < versions[line].size(); v++) begin
        if (!failed[line][v]) values.push_back(versions[line][v]);
      end
    endfunction

    // Start again from what memory holds, as after a reset
    function void clear();
      versions.delete();
      failed.delete();
      stable.delete();
      next_ack.delete();
      read_err.delete();
      write_err.delete();
    endfunction
  endclass

endpackage
