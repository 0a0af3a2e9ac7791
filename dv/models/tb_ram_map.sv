// RAM wrapper mapping testbench
module tb_ram_map;
  import sch_dv_pkg::*;

  localparam int SHAPES = 4;

  logic clk = 0;
  bit   done     [SHAPES];
  int   checks   [SHAPES];
  int   failures [SHAPES];

  always #1 clk = ~clk;

  // Shapes of the sch_cmp and sch_bfs arrays that map to fakeregfile_64x64
  tb_ram_map_shape #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_beat (
      .clk     (clk),
      .done    (done[0]),
      .checks  (checks[0]),
      .failures(failures[0])
  );

  tb_ram_map_shape #(
      .DEPTH(256),
      .WIDTH(64)
  ) u_pairs (
      .clk     (clk),
      .done    (done[1]),
      .checks  (checks[1]),
      .failures(failures[1])
  );

  tb_ram_map_shape #(
      .DEPTH(1024),
      .WIDTH(188)
  ) u_index (
      .clk     (clk),
      .done    (done[2]),
      .checks  (checks[2]),
      .failures(failures[2])
  );

  // Shape of the sch_bfs path store, which maps to fakeregfile_32x46
  tb_ram_map_shape #(
      .DEPTH(256),
      .WIDTH(42)
  ) u_store (
      .clk     (clk),
      .done    (done[3]),
      .checks  (checks[3]),
      .failures(failures[3])
  );

  initial begin
    int passed;
    int failed;

`ifdef SCH_ASAP7_MACROS
    $display("test ram_map: start (macro tiles)");
`else
    $display("test ram_map: start (flop arrays)");
`endif
    wait (done[0] && done[1] && done[2] && done[3]);

    passed = 0;
    failed = 0;
    for (int shape = 0; shape < SHAPES; shape++) begin
      passed += checks[shape] - failures[shape];
      failed += failures[shape];
    end
    dv_summary(passed, failed);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #100000;
    dv_error("time-out before every shape finished");
    dv_summary(0, 1);
    $finish;
  end

endmodule
