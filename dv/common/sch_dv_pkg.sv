// Testbench shared types and card memory store
package sch_dv_pkg;

  // Testbench check failures. They are printed and counted rather than raised with
  // $error, because Verilator stops at the first $error and a run must reach its summary.
  int unsigned error_count = 0;

  function automatic void dv_error(string message);
    error_count++;
    $display("ERROR %0t: %s", $time, message);
  endfunction

  // End a run with the summary line and an exit status that reflects it
  function automatic void dv_summary(int unsigned passed, int unsigned failed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || error_count != 0) $error("%0d checks failed", error_count);
  endfunction

  typedef bit [41:0] line_addr_t;
  typedef bit [511:0] line_data_t;
  typedef bit [63:0] line_strb_t;

  // Memory controller transaction in flight
  typedef struct {
    bit         is_write;
    bit [7:0]   id;
    line_addr_t line;
    line_data_t data;
    line_strb_t strb;
    longint     start;
    longint     due;
    int         seq;
    bit         held;
  } mem_txn_t;

  // Hold of the transactions to one line until the test releases them
  typedef struct {
    int         left;
    line_data_t mask;
    line_data_t match;
  } mem_hold_t;

  // Response waiting on R or B
  typedef struct {
    bit [7:0]   id;
    line_data_t data;
    bit [1:0]   resp;
    bit         poison;
    bit         stray;
    bit         id_set;
  } mem_rsp_t;

  // Sparse card memory shared by both controller ports
  class sch_line_store;
    line_data_t lines[line_addr_t];
    int unsigned rd_slverr_left[line_addr_t];
    int unsigned wr_slverr_left[line_addr_t];
    int unsigned poison_left[line_addr_t];
    int unsigned wr_applied_left[line_addr_t];
    int unsigned wr_fail_after[line_addr_t];
    int unsigned wr_fail_left[line_addr_t];
    int unsigned rd_slverr_ppm;
    int unsigned wr_slverr_ppm;
    int unsigned poison_ppm;
    int unsigned wr_applied_ppm;
    longint unsigned rd_slverr_count;
    longint unsigned wr_slverr_count;
    longint unsigned poison_count;
    longint unsigned wr_applied_count;
    bit log_writes;
    line_data_t write_log[line_addr_t][$];
    bit rate_line[line_addr_t];
    bit rate_spaced;
    bit rate_wr_last[line_addr_t];
    int unsigned rd_slverr_on[line_addr_t];
    int unsigned wr_slverr_on[line_addr_t];
    int unsigned poison_on[line_addr_t];

    function new();
      rd_slverr_ppm = 0;
      wr_slverr_ppm = 0;
      poison_ppm = 0;
      wr_applied_ppm = 0;
      rd_slverr_count = 0;
      wr_slverr_count = 0;
      poison_count = 0;
      wr_applied_count = 0;
      log_writes = 0;
      rate_spaced = 0;
    endfunction

    // Lines never written read as zero
    function line_data_t read(line_addr_t line);
      if (lines.exists(line)) return lines[line];
      return '0;
    endfunction

    function void write(line_addr_t line, line_data_t data, line_strb_t strb);
      line_data_t merged;
      merged = read(line);
      for (int b = 0; b < 64; b++) begin
        if (strb[b]) merged[8*b+:8] = data[8*b+:8];
      end
      lines[line] = merged;
      if (log_writes) write_log[line].push_back(merged);
    endfunction

    function bit draw(int unsigned ppm);
      if (ppm == 0) return 0;
      return $urandom_range(999_999) < ppm;
    endfunction

    // Draw by rate only on the lines open to it, all lines when none is named
    function bit draw_on(line_addr_t line, int unsigned ppm);
      if (rate_line.size() != 0 && !rate_line.exists(line)) return 0;
      return draw(ppm);
    endfunction

    // With rate_spaced set, a write that follows a write error by rate on its
    // line takes no error by rate, so that a rewrite always lands
    function bit draw_wr_on(line_addr_t line, int unsigned ppm);
      if (rate_spaced && rate_wr_last.exists(line)) return 0;
      return draw_on(line, ppm);
    endfunction

    // Take one pending error for a line, else draw one by rate
    function bit take_rd_slverr(line_addr_t line);
      bit hit;
      hit = 0;
      if (rd_slverr_left.exists(line) && rd_slverr_left[line] != 0) begin
        rd_slverr_left[line]--;
        hit = 1;
      end else if (draw_on(line, rd_slverr_ppm)) begin
        hit = 1;
      end
      if (hit) begin
        rd_slverr_count++;
        rd_slverr_on[line] = rd_slverr_on.exists(line) ? rd_slverr_on[line] + 1 : 1;
      end
      return hit;
    endfunction

    function bit take_wr_slverr(line_addr_t line);
      bit hit;
      hit = 0;
      if (wr_slverr_left.exists(line) && wr_slverr_left[line] != 0) begin
        wr_slverr_left[line]--;
        hit = 1;
      end else if (wr_fail_left.exists(line) && wr_fail_left[line] != 0) begin
        // Let the first writes of a failure run through
        if (wr_fail_after[line] != 0) begin
          wr_fail_after[line]--;
        end else begin
          wr_fail_left[line]--;
          hit = 1;
        end
      end
      if (!hit && draw_wr_on(line, wr_slverr_ppm)) begin
        hit = 1;
        rate_wr_last[line] = 1;
      end
      if (hit) begin
        wr_slverr_count++;
        wr_slverr_on[line] = wr_slverr_on.exists(line) ? wr_slverr_on[line] + 1 : 1;
      end
      return hit;
    endfunction

    // Take one pending SLVERR for a write that was applied all the same, else
    // draw one by rate. Asked only for a write that took no plain SLVERR.
    // Counted among the write SLVERRs too.
    function bit take_wr_applied(line_addr_t line);
      bit hit;
      hit = 0;
      if (wr_applied_left.exists(line) && wr_applied_left[line] != 0) begin
        wr_applied_left[line]--;
        hit = 1;
      end else if (draw_wr_on(line, wr_applied_ppm)) begin
        hit = 1;
        rate_wr_last[line] = 1;
      end else begin
        rate_wr_last.delete(line);
      end
      if (hit) begin
        wr_slverr_count++;
        wr_applied_count++;
        wr_slverr_on[line] = wr_slverr_on.exists(line) ? wr_slverr_on[line] + 1 : 1;
      end
      return hit;
    endfunction

    function bit take_poison(line_addr_t line);
      bit hit;
      hit = 0;
      if (poison_left.exists(line) && poison_left[line] != 0) begin
        poison_left[line]--;
        hit = 1;
      end else if (draw_on(line, poison_ppm)) begin
        hit = 1;
      end
      if (hit) begin
        poison_count++;
        poison_on[line] = poison_on.exists(line) ? poison_on[line] + 1 : 1;
      end
      return hit;
    endfunction

    function void clear_errors();
      rd_slverr_left.delete();
      wr_slverr_left.delete();
      poison_left.delete();
      wr_applied_left.delete();
      wr_fail_after.delete();
      wr_fail_left.delete();
      rd_slverr_ppm = 0;
      wr_slverr_ppm = 0;
      poison_ppm = 0;
      wr_applied_ppm = 0;
      rate_line.delete();
      rate_spaced = 0;
      rate_wr_last.delete();
      rd_slverr_on.delete();
      wr_slverr_on.delete();
      poison_on.delete();
    endfunction

    // Write one text line per stored card line, address then data
    function int dump(string path);
      int fd;
      int count;
      fd = $fopen(path, "w");
      if (fd == 0) begin
        dv_error($sformatf("card memory dump: cannot open %s", path));
        return -1;
      end
      count = 0;
      foreach (lines[line]) begin
        $fdisplay(fd, "%011h %0128h", line, lines[line]);
        count++;
      end
      $fclose(fd);
      return count;
    endfunction
  endclass

endpackage
