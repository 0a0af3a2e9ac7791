// Top-level testbench interleaved on line-address bit 41
module tb_top_il;

  tb_top #(.IL_BIT(41)) u_tb ();

endmodule
