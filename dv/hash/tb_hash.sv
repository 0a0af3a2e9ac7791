// Hash unit testbench
module tb_hash;
  import sch_dv_pkg::*;
  import sch_hash_ref_pkg::*;

  localparam longint TIMEOUT_CYCLES = 20000;
  localparam int ERROR_PRINT_LIMIT = 20;
  localparam longint KEY_LATENCY = 4;

  typedef struct {
    bit [6:0]   ctx;
    bit [511:0] key;
    bit [6:0]   keylen;
    bit [31:0]  seed1;
    bit [31:0]  seed2;
    bit [4:0]   log2;
    bit         mode;
    key_hash_t  answer;
    string      source;
    longint     accepted;
  } key_item_t;

  typedef struct {
    bit [7:0]     tag;
    bit           mode;
    bit [4:0]     log2;
    bit [31:0]    seed1;
    bit [31:0]    seed2;
    bit [29:0]    bucket;
    bit [511:0]   line;
    bucket_hash_t answer;
    string        source;
  } bucket_item_t;

  logic clk;
  logic rst_n;

  // Key path
  logic sch_ctx_hash_req_valid;
  logic sch_hash_ctx_req_ready;
  logic [6:0] sch_ctx_hash_req_ctx;
  logic [511:0] sch_ctx_hash_req_key;
  logic [6:0] sch_ctx_hash_req_keylen;
  logic [31:0] sch_ctx_hash_req_seed1;
  logic [31:0] sch_ctx_hash_req_seed2;
  logic [4:0] sch_ctx_hash_req_log2;
  logic sch_ctx_hash_req_mode;
  logic sch_hash_ctx_rsp_valid;
  logic sch_ctx_hash_rsp_ready;
  logic [6:0] sch_hash_ctx_rsp_ctx;
  logic [29:0] sch_hash_ctx_rsp_bucket1;
  logic [29:0] sch_hash_ctx_rsp_bucket2;
  logic [15:0] sch_hash_ctx_rsp_tag;

  // Bucket path requests
  logic sch_bfs_hash_req_valid;
  logic sch_hash_bfs_req_ready;
  logic [7:0] sch_bfs_hash_req_tag;
  logic sch_bfs_hash_req_mode;
  logic [4:0] sch_bfs_hash_req_log2;
  logic [31:0] sch_bfs_hash_req_seed1;
  logic [31:0] sch_bfs_hash_req_seed2;
  logic [29:0] sch_bfs_hash_req_bucket;
  logic [511:0] sch_bfs_hash_req_line;
  logic sch_mov_hash_req_valid;
  logic sch_hash_mov_req_ready;
  logic [7:0] sch_mov_hash_req_tag;
  logic sch_mov_hash_req_mode;
  logic [4:0] sch_mov_hash_req_log2;
  logic [31:0] sch_mov_hash_req_seed1;
  logic [31:0] sch_mov_hash_req_seed2;
  logic [29:0] sch_mov_hash_req_bucket;
  logic [511:0] sch_mov_hash_req_line;

  // Bucket path responses
  logic sch_hash_bfs_rsp_valid;
  logic sch_bfs_hash_rsp_ready;
  logic sch_hash_mov_rsp_valid;
  logic sch_mov_hash_rsp_ready;
  logic [7:0] sch_hash_rsp_tag;
  logic [239:0] sch_hash_rsp_other;
  logic [127:0] sch_hash_rsp_slot_tag;

  sch_hash u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .sch_ctx_hash_req_valid(sch_ctx_hash_req_valid),
      .sch_hash_ctx_req_ready(sch_hash_ctx_req_ready),
      .sch_ctx_hash_req_ctx(sch_ctx_hash_req_ctx),
      .sch_ctx_hash_req_key(sch_ctx_hash_req_key),
      .sch_ctx_hash_req_keylen(sch_ctx_hash_req_keylen),
      .sch_ctx_hash_req_seed1(sch_ctx_hash_req_seed1),
      .sch_ctx_hash_req_seed2(sch_ctx_hash_req_seed2),
      .sch_ctx_hash_req_log2(sch_ctx_hash_req_log2),
      .sch_ctx_hash_req_mode(sch_ctx_hash_req_mode),
      .sch_hash_ctx_rsp_valid(sch_hash_ctx_rsp_valid),
      .sch_ctx_hash_rsp_ready(sch_ctx_hash_rsp_ready),
      .sch_hash_ctx_rsp_ctx(sch_hash_ctx_rsp_ctx),
      .sch_hash_ctx_rsp_bucket1(sch_hash_ctx_rsp_bucket1),
      .sch_hash_ctx_rsp_bucket2(sch_hash_ctx_rsp_bucket2),
      .sch_hash_ctx_rsp_tag(sch_hash_ctx_rsp_tag),
      .sch_bfs_hash_req_valid(sch_bfs_hash_req_valid),
      .sch_hash_bfs_req_ready(sch_hash_bfs_req_ready),
      .sch_bfs_hash_req_tag(sch_bfs_hash_req_tag),
      .sch_bfs_hash_req_mode(sch_bfs_hash_req_mode),
      .sch_bfs_hash_req_log2(sch_bfs_hash_req_log2),
      .sch_bfs_hash_req_seed1(sch_bfs_hash_req_seed1),
      .sch_bfs_hash_req_seed2(sch_bfs_hash_req_seed2),
      .sch_bfs_hash_req_bucket(sch_bfs_hash_req_bucket),
      .sch_bfs_hash_req_line(sch_bfs_hash_req_line),
      .sch_mov_hash_req_valid(sch_mov_hash_req_valid),
      .sch_hash_mov_req_ready(sch_hash_mov_req_ready),
      .sch_mov_hash_req_tag(sch_mov_hash_req_tag),
      .sch_mov_hash_req_mode(sch_mov_hash_req_mode),
      .sch_mov_hash_req_log2(sch_mov_hash_req_log2),
      .sch_mov_hash_req_seed1(sch_mov_hash_req_seed1),
      .sch_mov_hash_req_seed2(sch_mov_hash_req_seed2),
      .sch_mov_hash_req_bucket(sch_mov_hash_req_bucket),
      .sch_mov_hash_req_line(sch_mov_hash_req_line),
      .sch_hash_bfs_rsp_valid(sch_hash_bfs_rsp_valid),
      .sch_bfs_hash_rsp_ready(sch_bfs_hash_rsp_ready),
      .sch_hash_mov_rsp_valid(sch_hash_mov_rsp_valid),
      .sch_mov_hash_rsp_ready(sch_mov_hash_rsp_ready),
      .sch_hash_rsp_tag(sch_hash_rsp_tag),
      .sch_hash_rsp_other(sch_hash_rsp_other),
      .sch_hash_rsp_slot_tag(sch_hash_rsp_slot_tag)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // Traffic knobs, in percent
  int key_gap_pct;
  int key_stall_pct;
  int bfs_gap_pct;
  int bfs_stall_pct;
  int mov_gap_pct;
  int mov_stall_pct;
  bit check_full_rate;
  bit hold_bfs_ready_low;
  bit hold_mov_ready_low;

  key_item_t key_send_q[$];
  key_item_t key_expect_q[$];
  bucket_item_t bfs_send_q[$];
  bucket_item_t bfs_expect_q[$];
  bucket_item_t mov_send_q[$];
  bucket_item_t mov_expect_q[$];
  key_item_t key_offer;
  bucket_item_t bfs_offer;
  bucket_item_t mov_offer;

  int key_checked;
  int bfs_checked;
  int mov_checked;
  int test_errors;
  int tests_passed;
  int tests_failed;
  bit [6:0] next_ctx;
  bit [7:0] next_bfs_tag;
  bit [7:0] next_mov_tag;

  // Count a failure, printing only the first few of each test
  function automatic void fail(string message);
    test_errors++;
    if (test_errors <= ERROR_PRINT_LIMIT) dv_error(message);
    else error_count++;
  endfunction

  // Drive the key path request
  bit key_fire;
  always @(negedge clk) begin
    if (!(sch_ctx_hash_req_valid && !key_fire)) begin
      sch_ctx_hash_req_valid = 1'b0;
      if (key_send_q.size() != 0 && $urandom_range(99) >= key_gap_pct) begin
        key_offer = key_send_q.pop_front();
        sch_ctx_hash_req_valid = 1'b1;
        sch_ctx_hash_req_ctx = key_offer.ctx;
        sch_ctx_hash_req_key = key_offer.key;
        sch_ctx_hash_req_keylen = key_offer.keylen;
        sch_ctx_hash_req_seed1 = key_offer.seed1;
        sch_ctx_hash_req_seed2 = key_offer.seed2;
        sch_ctx_hash_req_log2 = key_offer.log2;
        sch_ctx_hash_req_mode = key_offer.mode;
      end
    end
    sch_ctx_hash_rsp_ready = $urandom_range(99) >= key_stall_pct;
  end

  // Drive the search client
  bit bfs_fire;
  always @(negedge clk) begin
    if (!(sch_bfs_hash_req_valid && !bfs_fire)) begin
      sch_bfs_hash_req_valid = 1'b0;
      if (bfs_send_q.size() != 0 && $urandom_range(99) >= bfs_gap_pct) begin
        bfs_offer = bfs_send_q.pop_front();
        sch_bfs_hash_req_valid = 1'b1;
        sch_bfs_hash_req_tag = bfs_offer.tag;
        sch_bfs_hash_req_mode = bfs_offer.mode;
        sch_bfs_hash_req_log2 = bfs_offer.log2;
        sch_bfs_hash_req_seed1 = bfs_offer.seed1;
        sch_bfs_hash_req_seed2 = bfs_offer.seed2;
        sch_bfs_hash_req_bucket = bfs_offer.bucket;
        sch_bfs_hash_req_line = bfs_offer.line;
      end
    end
    sch_bfs_hash_rsp_ready = !hold_bfs_ready_low && $urandom_range(99) >= bfs_stall_pct;
  end

  // Drive the mover client
  bit mov_fire;
  always @(negedge clk) begin
    if (!(sch_mov_hash_req_valid && !mov_fire)) begin
      sch_mov_hash_req_valid = 1'b0;
      if (mov_send_q.size() != 0 && $urandom_range(99) >= mov_gap_pct) begin
        mov_offer = mov_send_q.pop_front();
        sch_mov_hash_req_valid = 1'b1;
        sch_mov_hash_req_tag = mov_offer.tag;
        sch_mov_hash_req_mode = mov_offer.mode;
        sch_mov_hash_req_log2 = mov_offer.log2;
        sch_mov_hash_req_seed1 = mov_offer.seed1;
        sch_mov_hash_req_seed2 = mov_offer.seed2;
        sch_mov_hash_req_bucket = mov_offer.bucket;
        sch_mov_hash_req_line = mov_offer.line;
      end
    end
    sch_mov_hash_rsp_ready = !hold_mov_ready_low && $urandom_range(99) >= mov_stall_pct;
  end

  // Record accepted requests and refuse any taken in reset
  always @(posedge clk) begin
    key_fire = sch_ctx_hash_req_valid && sch_hash_ctx_req_ready;
    bfs_fire = sch_bfs_hash_req_valid && sch_hash_bfs_req_ready;
    mov_fire = sch_mov_hash_req_valid && sch_hash_mov_req_ready;
    if (!rst_n) begin
      if (key_fire) fail("key request accepted while rst_n is low");
      if (bfs_fire) fail("search request accepted while rst_n is low");
      if (mov_fire) fail("mover request accepted while rst_n is low");
      if (sch_hash_ctx_rsp_valid) fail("key response valid while rst_n is low");
      if (sch_hash_bfs_rsp_valid) fail("search response valid while rst_n is low");
      if (sch_hash_mov_rsp_valid) fail("mover response valid while rst_n is low");
      key_fire = 1'b0;
      bfs_fire = 1'b0;
      mov_fire = 1'b0;
    end else begin
      if (key_fire) begin
        key_offer.accepted = cycle;
        key_expect_q.push_back(key_offer);
      end
      if (bfs_fire) bfs_expect_q.push_back(bfs_offer);
      if (mov_fire) mov_expect_q.push_back(mov_offer);
      if (check_full_rate && sch_ctx_hash_req_valid && !sch_hash_ctx_req_ready)
        fail("key request stalled with the response ready held high");
    end
  end

  // Compare key path responses in order
  always @(posedge clk) begin
    key_item_t item;
    if (rst_n && sch_hash_ctx_rsp_valid && sch_ctx_hash_rsp_ready) begin
      if (key_expect_q.size() == 0) begin
        fail($sformatf("key response ctx %0d with no request outstanding", sch_hash_ctx_rsp_ctx));
      end else begin
        item = key_expect_q.pop_front();
        key_checked++;
        if (sch_hash_ctx_rsp_ctx !== item.ctx || sch_hash_ctx_rsp_bucket1 !== item.answer.primary ||
            sch_hash_ctx_rsp_bucket2 !== item.answer.alternate ||
            sch_hash_ctx_rsp_tag !== item.answer.tag) begin
          fail($sformatf(
               "key %s: mode %0d log2 %0d seeds %08h %08h len %0d key %0h: expected ctx %0d primary %h alternate %h tag %h, seen ctx %0d primary %h alternate %h tag %h",
               item.source,
               item.mode,
               item.log2,
               item.seed1,
               item.seed2,
               item.keylen,
               item.key,
               item.ctx,
               item.answer.primary,
               item.answer.alternate,
               item.answer.tag,
               sch_hash_ctx_rsp_ctx,
               sch_hash_ctx_rsp_bucket1,
               sch_hash_ctx_rsp_bucket2,
               sch_hash_ctx_rsp_tag
               ));
        end
        if (check_full_rate && cycle - item.accepted != KEY_LATENCY)
          fail($sformatf(
               "key ctx %0d answered %0d cycles after acceptance, expected %0d",
               item.ctx,
               cycle - item.accepted,
               KEY_LATENCY
               ));
      end
    end
  end

  // Compare one bucket path response with the head of its client queue
  function automatic void check_bucket(string client, ref bucket_item_t queue[$]);
    bucket_item_t item;
    if (queue.size() == 0) begin
      fail($sformatf("%s response tag %0d with no request outstanding", client, sch_hash_rsp_tag));
      return;
    end
    item = queue.pop_front();
    if (sch_hash_rsp_tag !== item.tag) begin
      fail($sformatf(
           "%s response tag %0d, expected tag %0d (%s)",
           client,
           sch_hash_rsp_tag,
           item.tag,
           item.source
           ));
      return;
    end
    for (int slot = 0; slot < POINTER_SLOTS; slot++) begin
      if (!item.answer.check[slot]) continue;
      if (sch_hash_rsp_other[30*slot+:30] !== item.answer.other[30*slot+:30] ||
          sch_hash_rsp_slot_tag[16*slot+:16] !== item.answer.tag[16*slot+:16])
        fail($sformatf(
             "%s %s tag %0d slot %0d: mode %0d log2 %0d seeds %08h %08h bucket %h line %h: expected other %h tag %h, seen other %h tag %h",
             client,
             item.source,
             item.tag,
             slot,
             item.mode,
             item.log2,
             item.seed1,
             item.seed2,
             item.bucket,
             item.line,
             item.answer.other[30*slot+:30],
             item.answer.tag[16*slot+:16],
             sch_hash_rsp_other[30*slot+:30],
             sch_hash_rsp_slot_tag[16*slot+:16]
             ));
    end
  endfunction

  // Compare bucket path responses in order per client
  always @(posedge clk) begin
    if (rst_n) begin
      if (sch_hash_bfs_rsp_valid && sch_hash_mov_rsp_valid)
        fail("search and mover responses valid together on the shared payload");
      if (sch_hash_bfs_rsp_valid && sch_bfs_hash_rsp_ready) begin
        bfs_checked++;
        check_bucket("search", bfs_expect_q);
      end
      if (sch_hash_mov_rsp_valid && sch_mov_hash_rsp_ready) begin
        mov_checked++;
        check_bucket("mover", mov_expect_q);
      end
    end
  end

  // Hold every stalled response until it is taken
  logic key_held;
  logic bfs_held;
  logic mov_held;
  logic [82:0] key_held_payload;
  logic [375:0] bucket_held_payload;
  always @(posedge clk) begin
    if (!rst_n) begin
      key_held <= 1'b0;
      bfs_held <= 1'b0;
      mov_held <= 1'b0;
    end else begin
      if (key_held && (!sch_hash_ctx_rsp_valid || key_held_payload !== {sch_hash_ctx_rsp_ctx,
          sch_hash_ctx_rsp_bucket1, sch_hash_ctx_rsp_bucket2, sch_hash_ctx_rsp_tag}))
        fail("key response dropped or changed while stalled");
      if (bfs_held && (!sch_hash_bfs_rsp_valid || bucket_held_payload !== {sch_hash_rsp_tag,
          sch_hash_rsp_other, sch_hash_rsp_slot_tag}))
        fail("search response dropped or changed while stalled");
      if (mov_held && (!sch_hash_mov_rsp_valid || bucket_held_payload !== {sch_hash_rsp_tag,
          sch_hash_rsp_other, sch_hash_rsp_slot_tag}))
        fail("mover response dropped or changed while stalled");
      key_held <= sch_hash_ctx_rsp_valid && !sch_ctx_hash_rsp_ready;
      bfs_held <= sch_hash_bfs_rsp_valid && !sch_bfs_hash_rsp_ready;
      mov_held <= sch_hash_mov_rsp_valid && !sch_mov_hash_rsp_ready;
      key_held_payload <= {
        sch_hash_ctx_rsp_ctx,
        sch_hash_ctx_rsp_bucket1,
        sch_hash_ctx_rsp_bucket2,
        sch_hash_ctx_rsp_tag
      };
      bucket_held_payload <= {sch_hash_rsp_tag, sch_hash_rsp_other, sch_hash_rsp_slot_tag};
    end
  end

  // Queue builders
  function automatic void push_key(bit mode, int log2_buckets, bit [31:0] seed1, bit [31:0] seed2,
                                   bit [511:0] key, int length, key_hash_t answer, string source);
    key_item_t item;
    item.ctx = next_ctx;
    next_ctx = next_ctx + 1;
    item.key = key;
    item.keylen = 7'(length);
    item.seed1 = seed1;
    item.seed2 = seed2;
    item.log2 = 5'(log2_buckets);
    item.mode = mode;
    item.answer = answer;
    item.source = source;
    key_send_q.push_back(item);
  endfunction

  function automatic bucket_item_t make_bucket(
      bit mode, int log2_buckets, bit [31:0] seed1, bit [31:0] seed2, bit [29:0] bucket,
      bit [511:0] line, bucket_hash_t answer, string source);
    bucket_item_t item;
    item.mode   = mode;
    item.log2   = 5'(log2_buckets);
    item.seed1  = seed1;
    item.seed2  = seed2;
    item.bucket = bucket;
    item.line   = line;
    item.answer = answer;
    item.source = source;
    return item;
  endfunction

  function automatic void push_bfs(bucket_item_t item);
    item.tag = next_bfs_tag;
    next_bfs_tag = next_bfs_tag + 1;
    bfs_send_q.push_back(item);
  endfunction

  function automatic void push_mov(bucket_item_t item);
    item.tag = next_mov_tag;
    next_mov_tag = next_mov_tag + 1;
    mov_send_q.push_back(item);
  endfunction

  function automatic bit [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic bit [511:0] random512();
    bit [511:0] value;
    for (int i = 0; i < 16; i++) value[32*i+:32] = $urandom();
    return value;
  endfunction

  function automatic bit [511:0] keep_bytes(bit [511:0] value, int length);
    for (int i = length; i < 64; i++) value[8*i+:8] = 8'h00;
    return value;
  endfunction

  // Wait until every queue has drained, or time out
  task automatic drain(string test);
    longint start;
    start = cycle;
    while (key_send_q.size() + key_expect_q.size() + bfs_send_q.size() + bfs_expect_q.size() +
           mov_send_q.size() + mov_expect_q.size() != 0 || sch_ctx_hash_req_valid ||
           sch_bfs_hash_req_valid || sch_mov_hash_req_valid) begin
      @(posedge clk);
      if (cycle - start >= TIMEOUT_CYCLES) begin
        fail($sformatf(
             "%s: timed out with %0d key, %0d search and %0d mover responses missing",
             test,
             key_send_q.size() + key_expect_q.size(),
             bfs_send_q.size() + bfs_expect_q.size(),
             mov_send_q.size() + mov_expect_q.size()
             ));
        key_send_q.delete();
        key_expect_q.delete();
        bfs_send_q.delete();
        bfs_expect_q.delete();
        mov_send_q.delete();
        mov_expect_q.delete();
        break;
      end
      if ((cycle - start) % 2000 == 0)
        $display(
            "%0t %s: waiting, %0d key and %0d bucket responses outstanding",
            $time,
            test,
            key_send_q.size() + key_expect_q.size(),
            bfs_send_q.size() + bfs_expect_q.size() + mov_send_q.size() + mov_expect_q.size()
        );
    end

    // Check that nothing further comes out
    repeat (20) @(posedge clk);
  endtask

  function automatic void set_traffic(int key_gap, int key_stall, int bfs_gap, int bfs_stall,
                                      int mov_gap, int mov_stall);
    key_gap_pct   = key_gap;
    key_stall_pct = key_stall;
    bfs_gap_pct   = bfs_gap;
    bfs_stall_pct = bfs_stall;
    mov_gap_pct   = mov_gap;
    mov_stall_pct = mov_stall;
  endfunction

  task automatic start_test(string name);
    test_errors = 0;
    key_checked = 0;
    bfs_checked = 0;
    mov_checked = 0;
    $display("%0t test %s: start", $time, name);
  endtask

  task automatic end_test(string name, int expected_checks);
    int checked;
    checked = key_checked + bfs_checked + mov_checked;
    if (checked == 0 || checked < expected_checks)
      fail($sformatf("%s: only %0d of %0d responses checked", name, checked, expected_checks));
    if (test_errors == 0) tests_passed++;
    else tests_failed++;
    $display("%0t test %s: %s, %0d key, %0d search and %0d mover responses checked, %0d errors",
             $time, name, test_errors == 0 ? "passed" : "FAILED", key_checked, bfs_checked,
             mov_checked, test_errors);
  endtask

  // Reference rows
  typedef struct {
    bit         mode;
    int         log2;
    bit [31:0]  seed1;
    bit [31:0]  seed2;
    int         length;
    bit [511:0] key;
    key_hash_t  answer;
    bit [31:0]  m;
  } key_row_t;

  key_row_t key_rows[$];
  bucket_item_t bucket_rows[$];

  function automatic string vector_path(string plusarg, string fallback);
    string path;
    if (!$value$plusargs({plusarg, "=%s"}, path)) path = fallback;
    return path;
  endfunction

  // Read hash_vectors.txt; keys are written byte 0 first
  task automatic read_key_rows(string path);
    int fd;
    string text;
    string mode;
    int fields;
    bit [511:0] bytes;
    key_row_t row;
    bit [31:0] h1;
    bit [31:0] h2;
    bit [31:0] tag;
    bit [31:0] primary;
    bit [31:0] alternate;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        text, fd
    ) != 0) begin
      if (text.len() < 2 || text[0] == "#") continue;
      fields = $sscanf(
          text,
          "%s %d %h %h %d %h %h %h %h %h %h %h",
          mode,
          row.log2,
          row.seed1,
          row.seed2,
          row.length,
          bytes,
          h1,
          h2,
          tag,
          primary,
          alternate,
          row.m
      );
      if (fields != 12) begin
        fail($sformatf("%s: cannot parse '%s'", path, text));
        continue;
      end
      row.mode = (mode == "pointer");
      row.key  = '0;
      for (int i = 0; i < row.length; i++) row.key[8*i+:8] = bytes[8*(row.length-1-i)+:8];
      row.answer.h1 = h1;
      row.answer.h2 = h2;
      row.answer.tag = tag[15:0];
      row.answer.primary = primary[29:0];
      row.answer.alternate = alternate[29:0];
      key_rows.push_back(row);
    end
    $fclose(fd);
    $display("%0t read %0d key vectors from %s", $time, key_rows.size(), path);
  endtask

  // Read hash_bucket_vectors.txt
  task automatic read_bucket_rows(string path);
    int fd;
    string text;
    string mode;
    int fields;
    int log2_buckets;
    bit [31:0] seed1;
    bit [31:0] seed2;
    bit [31:0] bucket;
    bit [7:0] check;
    bit [511:0] line;
    bit [31:0] other[8];
    bit [15:0] tag[8];
    bucket_hash_t answer;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        text, fd
    ) != 0) begin
      if (text.len() < 2 || text[0] == "#") continue;
      fields = $sscanf(
          text,
          "%s %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          mode,
          log2_buckets,
          seed1,
          seed2,
          bucket,
          check,
          line,
          other[0],
          other[1],
          other[2],
          other[3],
          other[4],
          other[5],
          other[6],
          other[7],
          tag[0],
          tag[1],
          tag[2],
          tag[3],
          tag[4],
          tag[5],
          tag[6],
          tag[7]
      );
      if (fields != 23) begin
        fail($sformatf("%s: cannot parse '%s'", path, text));
        continue;
      end
      answer.check = check;
      for (int slot = 0; slot < POINTER_SLOTS; slot++) begin
        answer.other[30*slot+:30] = other[slot][29:0];
        answer.tag[16*slot+:16]   = tag[slot];
      end
      bucket_rows.push_back(make_bucket(
                            mode == "pointer",
                            log2_buckets,
                            seed1,
                            seed2,
                            bucket[29:0],
                            line,
                            answer,
                            $sformatf(
                                "row %0d", bucket_rows.size() + 1)
                            ));
    end
    $fclose(fd);
    $display("%0t read %0d bucket vectors from %s", $time, bucket_rows.size(), path);
  endtask

  // Tests
  task automatic test_model();
    key_hash_t model;
    bucket_hash_t bucket_model;
    int checked;

    start_test("model");
    if (crc32({440'd0, "987654321"}, 9, 32'd0) !== 32'hCBF43926)
      fail("reference CRC-32 of '123456789' is not cbf43926");
    foreach (key_rows[i]) begin
      model = hash_key(
          key_rows[i].mode,
          key_rows[i].log2,
          key_rows[i].seed1,
          key_rows[i].seed2,
          key_rows[i].key,
          key_rows[i].length
      );
      checked++;
      if (model !== key_rows[i].answer)
        fail($sformatf("reference model disagrees with key vector %0d", i + 1));
    end
    foreach (bucket_rows[i]) begin
      bucket_model = hash_bucket(
          bucket_rows[i].mode,
          int'(bucket_rows[i].log2),
          bucket_rows[i].seed1,
          bucket_rows[i].seed2,
          bucket_rows[i].bucket,
          bucket_rows[i].line
      );
      checked++;
      if (bucket_model.check !== bucket_rows[i].answer.check)
        fail($sformatf("reference model empty slots disagree with bucket vector %0d", i + 1));
      for (int slot = 0; slot < POINTER_SLOTS; slot++)
      if (bucket_model.check[slot] &&
            (bucket_model.other[30*slot+:30] !== bucket_rows[i].answer.other[30*slot+:30] ||
             bucket_model.tag[16*slot+:16] !== bucket_rows[i].answer.tag[16*slot+:16]))
        fail($sformatf("reference model disagrees with bucket vector %0d slot %0d", i + 1, slot));
    end
    key_checked = checked;
    end_test("model", key_rows.size() + bucket_rows.size());
  endtask

  task automatic test_key_vectors_full_rate();
    start_test("key_vectors_full_rate");
    set_traffic(0, 0, 0, 0, 0, 0);
    check_full_rate = 1'b1;
    foreach (key_rows[i])
      push_key(key_rows[i].mode, key_rows[i].log2, key_rows[i].seed1, key_rows[i].seed2,
               key_rows[i].key, key_rows[i].length, key_rows[i].answer, $sformatf(
               "vector %0d", i + 1));
    drain("key_vectors_full_rate");
    check_full_rate = 1'b0;
    end_test("key_vectors_full_rate", key_rows.size());
  endtask

  task automatic test_key_vectors_random();
    start_test("key_vectors_random");
    set_traffic(30, 40, 0, 0, 0, 0);
    repeat (2)
      foreach (key_rows[i])
        push_key(key_rows[i].mode, key_rows[i].log2, key_rows[i].seed1, key_rows[i].seed2,
                 key_rows[i].key, key_rows[i].length, key_rows[i].answer, $sformatf(
                 "vector %0d", i + 1));
    drain("key_vectors_random");
    end_test("key_vectors_random", 2 * key_rows.size());
  endtask

  // Pointer keys of every length with junk past the length, and inline keys
  task automatic queue_random_keys(int per_length, output int count);
    bit [511:0] key;
    bit [31:0] seed1;
    bit [31:0] seed2;
    int log2_buckets;
    bit [63:0] value;

    count = 0;
    for (int length = 1; length <= 64; length++) begin
      for (int n = 0; n < per_length; n++) begin
        key = random512();
        seed1 = $urandom();
        seed2 = $urandom();
        log2_buckets = $urandom_range(30, 4);
        if (n % 4 == 0) key = keep_bytes(key, length);
        push_key(1'b1, log2_buckets, seed1, seed2, key, length, hash_key(
                 1'b1, log2_buckets, seed1, seed2, keep_bytes(key, length), length), $sformatf(
                 "random pointer length %0d", length));
        count++;
      end
    end
    for (int n = 0; n < 16 * per_length; n++) begin
      value = random64();
      if (value == 0) value = 1;
      if (n % 8 == 0) value = value & 64'hFF;
      seed1 = $urandom();
      seed2 = $urandom();
      log2_buckets = $urandom_range(30, 4);

      // Leave junk above the 8 key bytes in every other request
      key = (n % 2 == 1) ? random512() : '0;
      key[63:0] = value;
      push_key(1'b0, log2_buckets, seed1, seed2, key, 8, hash_key(
               1'b0, log2_buckets, seed1, seed2, {448'd0, value}, 8), "random inline");
      count++;
    end
  endtask

  task automatic test_key_random();
    int count;
    start_test("key_random");
    set_traffic(20, 50, 0, 0, 0, 0);
    queue_random_keys(8, count);
    drain("key_random");
    end_test("key_random", count);
  endtask

  task automatic test_bucket_vectors();
    bucket_item_t shuffled[$];
    start_test("bucket_vectors");
    set_traffic(10, 0, 20, 30, 10, 60);
    foreach (bucket_rows[i]) push_bfs(bucket_rows[i]);
    shuffled = bucket_rows;
    shuffled.shuffle();
    foreach (shuffled[i]) push_mov(shuffled[i]);
    queue_key_background(200);
    drain("bucket_vectors");
    end_test("bucket_vectors", 2 * bucket_rows.size());
  endtask

  function automatic void queue_key_background(int count);
    bit [63:0] value;
    bit [31:0] seed1;
    bit [31:0] seed2;
    int log2_buckets;
    for (int n = 0; n < count; n++) begin
      value = random64() | 64'd1;
      seed1 = $urandom();
      seed2 = $urandom();
      log2_buckets = $urandom_range(30, 4);
      push_key(1'b0, log2_buckets, seed1, seed2, {448'd0, value}, 8, hash_key(
               1'b0, log2_buckets, seed1, seed2, {448'd0, value}, 8), "background");
    end
  endfunction

  // Random bucket lines whose inline keys really belong to the bucket
  function automatic bucket_item_t random_bucket_line();
    bit mode;
    int log2_buckets;
    bit [31:0] seed1;
    bit [31:0] seed2;
    bit [29:0] bucket;
    bit [511:0] line;
    bit [63:0] value;
    bit [63:0] word;
    key_hash_t key_hash;

    mode  = 1'($urandom_range(1));
    seed1 = $urandom();
    seed2 = $urandom();
    line  = random512();
    if (mode == 1'b0) begin
      log2_buckets = $urandom_range(7, 4);
      bucket = 30'($urandom() & bucket_mask(log2_buckets));
      for (int slot = 0; slot < INLINE_SLOTS; slot++) begin
        value = 0;
        if ($urandom_range(99) >= 15) begin
          for (int attempt = 0; attempt < 4096; attempt++) begin
            value = random64() | 64'd1;
            key_hash = hash_key(1'b0, log2_buckets, seed1, seed2, {448'd0, value}, 8);
            if (key_hash.primary == bucket || key_hash.alternate == bucket) break;
          end
        end
        line[128*slot+:64] = value;
      end
    end else begin
      log2_buckets = $urandom_range(30, 4);
      bucket = 30'($urandom() & bucket_mask(log2_buckets));
      for (int slot = 0; slot < POINTER_SLOTS; slot++) begin
        word = line[64*slot+:64];
        if ($urandom_range(99) < 15) word[47:0] = 48'd0;
        line[64*slot+:64] = word;
      end
    end
    return make_bucket(
        mode,
        log2_buckets,
        seed1,
        seed2,
        bucket,
        line,
        hash_bucket(
            mode, log2_buckets, seed1, seed2, bucket, line
        ),
        "random line"
    );
  endfunction

  task automatic test_bucket_random();
    start_test("bucket_random");
    set_traffic(25, 30, 5, 50, 30, 20);
    for (int n = 0; n < 300; n++) begin
      push_bfs(random_bucket_line());
      push_mov(random_bucket_line());
    end
    queue_key_background(300);
    drain("bucket_random");
    end_test("bucket_random", 600);
  endtask

  // Hold one client's response ready low while the other runs
  task automatic test_client_stall();
    int bfs_before;
    int mov_before;
    start_test("client_stall");
    set_traffic(0, 0, 0, 0, 0, 0);
    for (int n = 0; n < 200; n++) begin
      push_bfs(random_bucket_line());
      push_mov(random_bucket_line());
    end

    hold_mov_ready_low = 1'b1;
    bfs_before = bfs_checked;
    repeat (300) @(posedge clk);
    $display("%0t client_stall: mover ready low for 300 cycles, %0d search responses taken", $time,
             bfs_checked - bfs_before);
    hold_mov_ready_low = 1'b0;

    repeat (10) @(posedge clk);
    hold_bfs_ready_low = 1'b1;
    mov_before = mov_checked;
    repeat (300) @(posedge clk);
    $display("%0t client_stall: search ready low for 300 cycles, %0d mover responses taken", $time,
             mov_checked - mov_before);
    hold_bfs_ready_low = 1'b0;

    drain("client_stall");
    end_test("client_stall", 400);
  endtask

  // Reset in mid-traffic, then a request in the first cycle after it
  task automatic test_reset(int iteration);
    string name;
    int count;
    int key_first;
    int bfs_first;
    int mov_first;

    name = $sformatf("reset_%0d", iteration);
    start_test(name);
    case (iteration)
      0: set_traffic(10, 20, 10, 20, 10, 20);
      1: set_traffic(0, 100, 0, 100, 0, 100);
      default: set_traffic(0, 0, 0, 0, 0, 0);
    endcase
    queue_random_keys(2, count);
    for (int n = 0; n < 100; n++) begin
      push_bfs(random_bucket_line());
      push_mov(random_bucket_line());
    end
    repeat ($urandom_range(60, 20)) @(posedge clk);

    // Assert reset between edges and drop what was accepted
    #2;
    rst_n = 1'b0;
    $display("%0t %s: reset asserted with %0d key, %0d search and %0d mover responses pending",
             $time, name, key_expect_q.size(), bfs_expect_q.size(), mov_expect_q.size());
    key_expect_q.delete();
    bfs_expect_q.delete();
    mov_expect_q.delete();
    set_traffic(0, 20, 0, 20, 0, 20);
    repeat ($urandom_range(5, 2)) @(posedge clk);

    // Release at a falling edge with every request valid
    @(negedge clk);
    #1;
    if (!sch_ctx_hash_req_valid || !sch_bfs_hash_req_valid || !sch_mov_hash_req_valid)
      fail($sformatf("%s: testbench did not present requests at reset release", name));
    rst_n = 1'b1;
    key_first = -1;
    bfs_first = -1;
    mov_first = -1;
    for (int wait_cycles = 1; wait_cycles <= 20; wait_cycles++) begin
      @(posedge clk);
      #1;
      if (key_first < 0 && key_fire) key_first = wait_cycles;
      if (bfs_first < 0 && bfs_fire) bfs_first = wait_cycles;
      if (mov_first < 0 && mov_fire) mov_first = wait_cycles;
    end
    $display(
        "%0t %s: first request after reset accepted at edge %0d (key), %0d (search), %0d (mover)",
        $time, name, key_first, bfs_first, mov_first);

    drain(name);
    end_test(name, 1);
  endtask

  task automatic test_idle();
    start_test("idle");
    repeat (100) @(posedge clk);
    if (sch_hash_ctx_rsp_valid || sch_hash_bfs_rsp_valid || sch_hash_mov_rsp_valid)
      fail("response valid with nothing outstanding");
    $display("%0t test idle: %s", $time, test_errors == 0 ? "passed" : "FAILED");
    if (test_errors == 0) tests_passed++;
    else tests_failed++;
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    // Make a falling edge on rst_n, because a level that is low from time zero
    // does not wake an asynchronous reset before the first clock edge
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    sch_ctx_hash_req_valid = 1'b0;
    sch_bfs_hash_req_valid = 1'b0;
    sch_mov_hash_req_valid = 1'b0;
    sch_ctx_hash_rsp_ready = 1'b0;
    sch_bfs_hash_rsp_ready = 1'b0;
    sch_mov_hash_rsp_ready = 1'b0;
    sch_ctx_hash_req_ctx = '0;
    sch_ctx_hash_req_key = '0;
    sch_ctx_hash_req_keylen = '0;
    sch_ctx_hash_req_seed1 = '0;
    sch_ctx_hash_req_seed2 = '0;
    sch_ctx_hash_req_log2 = '0;
    sch_ctx_hash_req_mode = 1'b0;
    sch_bfs_hash_req_tag = '0;
    sch_bfs_hash_req_mode = 1'b0;
    sch_bfs_hash_req_log2 = '0;
    sch_bfs_hash_req_seed1 = '0;
    sch_bfs_hash_req_seed2 = '0;
    sch_bfs_hash_req_bucket = '0;
    sch_bfs_hash_req_line = '0;
    sch_mov_hash_req_tag = '0;
    sch_mov_hash_req_mode = 1'b0;
    sch_mov_hash_req_log2 = '0;
    sch_mov_hash_req_seed1 = '0;
    sch_mov_hash_req_seed2 = '0;
    sch_mov_hash_req_bucket = '0;
    sch_mov_hash_req_line = '0;
    cycle = 0;

    // Load the vectors before time moves
    start_test("load");
    read_key_rows(vector_path("HASH_VECTORS", "dv/tests/cases/hash_vectors.txt"));
    read_bucket_rows(vector_path("HASH_BUCKET_VECTORS", "dv/tests/cases/hash_bucket_vectors.txt"));
    if (key_rows.size() == 0 || bucket_rows.size() == 0) fail("no vectors loaded");
    if (test_errors == 0) tests_passed++;
    else tests_failed++;

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    test_model();
    test_idle();
    test_key_vectors_full_rate();
    test_key_vectors_random();
    test_key_random();
    test_bucket_vectors();
    test_bucket_random();
    test_client_stall();
    for (int iteration = 0; iteration < 3; iteration++) test_reset(iteration);
    test_idle();

    dv_summary(tests_passed, tests_failed);
    $finish;
  end

endmodule
