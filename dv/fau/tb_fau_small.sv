// Far-atomic unit testbench at a reduced size
module tb_fau_small;

  tb_fau #(
      .LINES        (8),
      .SET_WAYS     (4),
      .LCT_ENTRIES  (4),
      .HOST_RESERVE (2),
      .FAR_TAGS     (8),
      .HOST_SLOTS   (4),
      .RIDS         (16),
      .ENG_RSP_BEATS(16),
      .MOVE_SLOTS   (2)
  ) u_tb ();

endmodule
