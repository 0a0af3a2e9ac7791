// RAM wrapper check of one array shape
module tb_ram_map_shape #(
    parameter int DEPTH  = 128,
    parameter int WIDTH  = 64,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output bit   done,
    output int   checks,
    output int   failures
);
  import sch_dv_pkg::*;

  localparam int ADDR_W = $clog2(DEPTH);

  logic              ren;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              wen;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  sch_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata)
  );

  // Reference array and the read expected at the output
  logic [WIDTH-1:0] model   [DEPTH];
  bit               written [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expect_word;
  bit               expect_undefined;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Compare the output with the last read, which it holds while ren is low
  task automatic check_read(int cycle);
    if (expect_undefined) begin
`ifndef VERILATOR
      checks++;
      if (rdata !== {WIDTH{1'bx}}) begin
        failures++;
        dv_error($sformatf("%0dx%0d cycle %0d: same-word read gave %h, expected all X", DEPTH,
                           WIDTH, cycle, rdata));
      end
`endif
    end else if (expect_word) begin
      checks++;
      if (rdata !== expected) begin
        failures++;
        dv_error($sformatf("%0dx%0d cycle %0d: read %h, expected %h", DEPTH, WIDTH, cycle,
                           rdata, expected));
      end
    end
  endtask

  initial begin
    done = 0;
    checks = 0;
    failures = 0;
    expect_word = 0;
    expect_undefined = 0;
    ren = 0;
    wen = 0;
    raddr = '0;
    waddr = '0;
    wdata = '0;

    // Fill every word in order, then write and read at random
    for (int cycle = 0; cycle < DEPTH + CYCLES; cycle++) begin
      @(negedge clk);
      check_read(cycle);

      // Pick the next read and write
      ren   = ($urandom_range(0, 3) != 0);
      wen   = (cycle < DEPTH) || ($urandom_range(0, 1) != 0);
      waddr = (cycle < DEPTH) ? ADDR_W'(cycle) : ADDR_W'($urandom_range(0, DEPTH - 1));
      raddr = ($urandom_range(0, 7) == 0) ? waddr : ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata = random_word();

      // Set the expected read data of the coming edge
      if (ren) begin
        expect_undefined = wen && (waddr == raddr);
        expect_word = !expect_undefined && written[raddr];
        expected = model[raddr];
      end

      // Update the reference on the write
      if (wen) begin
        model[waddr]   = wdata;
        written[waddr] = 1;
      end
    end

    @(negedge clk);
    check_read(DEPTH + CYCLES);
    ren = 0;
    wen = 0;
    $display("shape %0dx%0d: %0d reads checked, %0d failed", DEPTH, WIDTH, checks, failures);
    done = 1;
  end

endmodule
