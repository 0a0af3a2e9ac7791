// Requests queued on a lost line

// A FAA's write and the write-back of its line both fail while a READ2 of the
// line waits for its slow partner and a second FAA waits behind it. The two
// were accepted before the LINE_LOST record, so each may see the buffer or
// card memory, but what the line holds afterwards must follow from what the
// second FAA saw, and a load after the record must match card memory.
task automatic test_lost_queue();
  line_t line;
  line_t partner;
  result_t first;
  result_t pair;
  result_t second;
  result_t exp_first;
  result_t exp_pair;
  result_t exp_second;
  longint issued;
  longint done;
  data_t card;
  data_t buffered;
  data_t final_line;
  bit [63:0] seen;
  int mark;

  // Place the two lines on different ports
  line = REGION + 42'h40;
  partner = line + 42'h1;
  score.check(u_card_mem.port_of(line) != u_card_mem.port_of(partner),
              "lost_queue: the line and its partner share a port");
  preload(line, random_line());
  preload(partner, random_line());

  // Warm the line, then slow the partner's port only
  $display("lost_queue: warm line %h, partner %h", line, partner);
  host_read_checked("lost_queue: warm", 8'd1, line);
  u_card_mem.set_latency(60, 60, u_card_mem.port_of(line));
  u_card_mem.set_latency(400, 400, u_card_mem.port_of(partner));
  card = u_card_mem.peek(line);
  mark = err_codes.size();
  u_card_mem.inject_wr_slverr(line, 2);

  // Fail the first FAA's write and the write-back behind it
  $display("lost_queue: FAA, READ2 and FAA on the line");
  fork
    far_op(SCH_FAR_FAA64, word_addr(line, 0), 0, '0, 128'd5, first, exp_first, issued, done);
    begin
      wait_cycles(8);
      far_op(SCH_FAR_READ2, addr_of(line), addr_of(partner), '0, '0, pair, exp_pair, issued, done);
    end
    begin
      wait_cycles(12);
      far_op(SCH_FAR_FAA64, word_addr(line, 0), 0, '0, 128'd7, second, exp_second, issued, done);
    end
  join
  buffered = exp_pair.data0;
  expect_log("lost_queue: write and write-back fail", SCH_ERR_LINE_LOST, mark);
  u_card_mem.clear_errors();
  u_card_mem.set_latency(60, 400);

  // Check the first FAA and the READ2 against the two allowed contents
  score.check(first.status == SCH_FST_MEM_ERROR && first.applied, $sformatf(
              "lost_queue: first FAA got %s applied %0d", status_name(first.status), first.applied
              ));
  score.check(pair.status == SCH_FST_OK && pair.data1 == exp_pair.data1 &&
                  (pair.data0 == buffered || pair.data0 == card), $sformatf(
              "lost_queue: READ2 got %s, line %s", status_name(pair.status),
              pair.data0 == buffered ? "buffered" : pair.data0 == card ? "card" : "neither"));
  $display("lost_queue: READ2 saw the %s content",
           pair.data0 == card ? "card memory (line filled again)" : "buffer");

  // Check the second FAA saw one of them and left its sum in card memory
  seen = second.data0[63:0];
  score.check(second.status == SCH_FST_OK && second.applied &&
                  (seen == buffered[63:0] || seen == card[63:0]), $sformatf(
              "lost_queue: second FAA got %s applied %0d old %h, expected %h or %h",
              status_name(second.status), second.applied, seen, buffered[63:0], card[63:0]));
  final_line = (seen == card[63:0]) ? card : buffered;
  final_line[63:0] = seen + 64'd7;
  model.set(line, final_line);
  drain(20000);
  check_card_memory("lost_queue: after the second FAA", line, 2);

  // Check a load after the record is served from card memory
  host_read_checked("lost_queue: load after the record", 8'd2, line);
endtask
