// Buffer banks and fill-write queues
module sch_fau_dp_bank #(
    parameter integer LINES    = 256,
    parameter integer SET_WAYS = 8
) (
    clk,
    rst_n,
    rd_pending,
    rd_en,
    rd_way,
    rd_code,
    wr_en,
    wr_way,
    wr_code,
    fill_valid,
    fill_ready,
    fill_way,
    fill_data,
    fill_done_valid,
    fill_done_way,
    ecc_inject
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer WORDS = SCH_DATA_W / 64;
  localparam integer CODE_W = WORDS * 72;
  localparam integer WAY_W = $clog2(LINES);
  localparam integer SET_WAY_W = $clog2(SET_WAYS);
  localparam integer SET_W = WAY_W - SET_WAY_W;
  localparam integer BANK_W = (SET_W < 3) ? SET_W : 3;
  localparam integer BANK_LSB = SET_WAY_W;
  localparam integer BANKS = 1 << BANK_W;
  localparam integer ROWS = LINES / BANKS;
  localparam integer ROW_W = WAY_W - BANK_W;
  localparam integer FILL_DEPTH = 2;
  localparam integer FILL_COUNT_W = 2;
  localparam integer FILL_W = WAY_W + CODE_W;

  input wire clk;
  input wire rst_n;
  input wire rd_pending;
  input wire rd_en;
  input wire [WAY_W-1:0] rd_way;
  output wire [CODE_W-1:0] rd_code;
  input wire wr_en;
  input wire [WAY_W-1:0] wr_way;
  input wire [CODE_W-1:0] wr_code;
  input wire fill_valid;
  output wire fill_ready;
  input wire [WAY_W-1:0] fill_way;
  input wire [SCH_DATA_W-1:0] fill_data;
  output reg fill_done_valid;
  output reg [WAY_W-1:0] fill_done_way;
  input wire [1:0] ecc_inject;

  // Bank the buffer by the low set bits, and drop them from the row
  function [ROW_W-1:0] row_of;
    input [WAY_W-1:0] way;
    reg [WAY_W-1:0] upper;
    reg [WAY_W-1:0] lower;
    // The row takes the low ROW_W bits
    /* verilator lint_off UNUSEDSIGNAL */
    reg [WAY_W-1:0] joined;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      upper = (way >> (BANK_LSB + BANK_W)) << BANK_LSB;
      lower = way & ~({WAY_W{1'b1}} << BANK_LSB);
      joined = upper | lower;
      row_of = joined[ROW_W-1:0];
    end
  endfunction

  wire [BANK_W-1:0] rd_bank = rd_way[BANK_LSB+:BANK_W];
  wire [BANK_W-1:0] wr_bank = wr_way[BANK_LSB+:BANK_W];
  wire [BANK_W-1:0] fill_bank = fill_way[BANK_LSB+:BANK_W];

  wire [CODE_W-1:0] fill_code;
  wire [FILL_W-1:0] queue_head[0:BANKS-1];
  wire [FILL_COUNT_W-1:0] queue_count[0:BANKS-1];
  // The queues are read through their counts
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANKS-1:0] queue_valid;
  wire [BANKS-1:0] queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CODE_W-1:0] bank_rdata[0:BANKS-1];
  reg [BANKS-1:0] queue_room;
  reg [BANKS-1:0] queue_pop;
  reg [BANKS-1:0] exec_busy;
  reg [BANK_W-1:0] rd_bank_q;
  reg [BANK_W-1:0] fill_rr;
  reg fill_sel_valid;
  reg [BANK_W-1:0] fill_sel;
  reg [BANK_W-1:0] candidate;
  reg [1:0] inject_pending;
  reg inject_now;
  reg [CODE_W-1:0] inject_mask;
  integer b;
  integer k;
  genvar g;

  // Encode fill data on entry
  generate
    for (g = 0; g < WORDS; g = g + 1) begin : g_fill_enc
      sch_fau_secded_enc u_enc (
          .data(fill_data[64*g+:64]),
          .code(fill_code[72*g+:72])
      );
    end
  endgenerate

  // Accept a fill only when every queue has room
  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      queue_room[b] = (queue_count[b] != FILL_DEPTH[FILL_COUNT_W-1:0]);
      exec_busy[b] = (wr_en && (wr_bank == b[BANK_W-1:0])) ||
          (rd_pending && (rd_bank == b[BANK_W-1:0]));
    end
  end

  assign fill_ready = &queue_room;

  // Pick one waiting fill on an idle bank, rotating the start
  // A bank with a read waiting in the issue register counts as busy even
  // while the read is held, so the pick does not wait for the read
  // interlock and the bank enables see it only through rd_en.
  always @* begin
    fill_sel_valid = 1'b0;
    fill_sel = {BANK_W{1'b0}};
    for (k = BANKS - 1; k >= 0; k = k - 1) begin
      candidate = fill_rr + k[BANK_W-1:0];
      if ((queue_count[candidate] != {FILL_COUNT_W{1'b0}}) && !exec_busy[candidate]) begin
        fill_sel_valid = 1'b1;
        fill_sel = candidate;
      end
    end
    for (b = 0; b < BANKS; b = b + 1) begin
      queue_pop[b] = fill_sel_valid && (fill_sel == b[BANK_W-1:0]);
    end
  end

  // Flip one or two bits of word 0 of the next line written
  always @* begin
    inject_now  = (inject_pending != 2'b00) && (wr_en || fill_sel_valid);
    inject_mask = {CODE_W{1'b0}};
    if (inject_now) begin
      inject_mask[0] = 1'b1;
      inject_mask[1] = inject_pending[1];
    end
  end

  // Banks and their queues
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      wire bank_wr_exec = wr_en && (wr_bank == g);
      wire bank_rd_pending = rd_pending && (rd_bank == g);
      wire bank_rd = rd_en && (rd_bank == g);
      wire bank_fill = fill_sel_valid && (fill_sel == g);
      wire [FILL_W-1:0] head = queue_head[g];
      // The bank bits of a queued way equal the bank number
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WAY_W-1:0] head_way = head[FILL_W-1-:WAY_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ROW_W-1:0] row = bank_wr_exec ? row_of(wr_way) :
                             bank_rd_pending ? row_of(rd_way) : row_of(head_way);
      wire inject_here = bank_wr_exec || (!wr_en && bank_fill);
      wire [CODE_W-1:0] wdata = (bank_wr_exec ? wr_code : head[CODE_W-1:0]) ^
                                (inject_here ? inject_mask : {CODE_W{1'b0}});

      sch_fifo #(
          .WIDTH  (FILL_W),
          .DEPTH  (FILL_DEPTH),
          .COUNT_W(FILL_COUNT_W)
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (fill_valid && fill_ready && (fill_bank == g)),
          .push_data ({fill_way, fill_code}),
          .pop       (queue_pop[g]),
          .head_valid(queue_valid[g]),
          .head_data (queue_head[g]),
          .full      (queue_full[g]),
          .count     (queue_count[g])
      );


      sch_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(CODE_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_wr_exec || bank_rd || bank_fill),
          .we   (bank_wr_exec || bank_fill),
          .addr (row),
          .wdata(wdata),
          .rdata(bank_rdata[g])
      );
    end
  endgenerate

  assign rd_code = bank_rdata[rd_bank_q];

  // Track read bank, fill rotation, injection and fill completion
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_q <= {BANK_W{1'b0}};
      fill_rr <= {BANK_W{1'b0}};
      inject_pending <= 2'b00;
      fill_done_valid <= 1'b0;
      fill_done_way <= {WAY_W{1'b0}};
    end else begin
      rd_bank_q <= rd_bank;
      if (fill_sel_valid) begin
        fill_rr <= fill_sel + 1'b1;
      end
      if (inject_now) begin
        inject_pending <= ecc_inject;
      end else begin
        inject_pending <= inject_pending | ecc_inject;
      end
      fill_done_valid <= fill_sel_valid;
      if (fill_sel_valid) begin
        fill_done_way <= queue_head[fill_sel][FILL_W-1-:WAY_W];
      end
    end
  end

endmodule
