// Back-to-back fills into one buffer bank

localparam line_t FILL_BANK = REGION + 42'h800;

// Issue pair reads at once, each checked against the model and the pair bound
task automatic fill_bank_pairs(string what, line_t firsts[$], line_t seconds[$], bit hammer,
                               output longint worst);
  int pending;
  bit hammer_on;
  line_t hot;
  longint longest;
  longest = 0;
  pending = firsts.size();
  hammer_on = hammer;
  hot = FILL_BANK + 42'h200;
  if (hammer) host_read_checked({what, ": warm the hot line"}, 8'd1, hot);
  fork
    begin
      while (hammer_on) begin
        result_t got;
        far_checked({what, ": CAS64 on the hot line"}, SCH_FAR_CAS64, word_addr(hot, 1), 0, {
                    64'd0, model_word(hot, 1)}, {64'd0, model_word(hot, 1) + 64'd1}, got);
      end
    end
    begin
      foreach (firsts[i]) begin
        fork
          begin
            automatic int index = i;
            automatic result_t got;
            automatic result_t exp;
            automatic longint issued;
            automatic longint done;
            eng_op(index % 3, SCH_EOP_RD2, firsts[index], seconds[index], 0, 0, 1'b1, '0, '0, got,
                   exp, issued, done);
            check_eng($sformatf("%s: RD2 %0d", what, index), SCH_EOP_RD2, 1'b1, got, exp);
            if (done - issued > longest) longest = done - issued;
            pending--;
          end
        join_none
      end
      while (pending != 0) @(posedge clk);
      hammer_on = 0;
    end
  join
  worst = longest;
  $display("fill_bank: %s, %0d pair reads, worst %0d cycles, bound %0d", what, firsts.size(),
           worst, READ2_BOUND);
  score.check(worst <= READ2_BOUND, $sformatf(
              "%s: pair read took %0d cycles, bound %0d", what, worst, READ2_BOUND));
endtask

task automatic test_fill_bank();
  line_t  firsts [$];
  line_t  seconds[$];
  longint worst;
  u_card_mem.set_latency(BOUND_L, BOUND_L);
  u_card_mem.set_reorder(0);
  for (int i = 0; i < 416; i++) preload(FILL_BANK + i, random_line());
  preload(FILL_BANK + 42'h200, random_line());

  // Fill the first line of 32 empty sets, so every fill takes the same way
  $display("fill_bank: 16 pair reads over the first line of every set");
  for (int s = 0; s < 32; s += 2) begin
    firsts.push_back(FILL_BANK + s);
    seconds.push_back(FILL_BANK + s + 1);
  end
  fill_bank_pairs("one way of every set", firsts, seconds, 0, worst);

  // Fill every way of one set
  $display("fill_bank: 4 pair reads filling every way of set 5");
  firsts.delete();
  seconds.delete();
  for (int k = 0; k < 4; k++) begin
    firsts.push_back(FILL_BANK + 32 + 5 + 64 * k);
    seconds.push_back(FILL_BANK + 32 + 5 + 64 * k + 32);
  end
  fill_bank_pairs("every way of one set", firsts, seconds, 0, worst);

  // Repeat with an atomic on a resident line every few cycles
  $display("fill_bank: pair reads of new lines beside a CAS64 stream");
  firsts.delete();
  seconds.delete();
  for (int s = 0; s < 32; s += 2) begin
    firsts.push_back(FILL_BANK + 384 + s);
    seconds.push_back(FILL_BANK + 384 + s + 1);
  end
  fill_bank_pairs("one way of every set, CAS64 stream", firsts, seconds, 1, worst);
  check_card_memory("fill_bank", FILL_BANK, 416);
endtask
