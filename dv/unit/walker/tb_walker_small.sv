// Walker testbench with a tiny node cache

module tb_walker_small;
  tb_walker_env #(
      .SETS (2),
      .WAYS (4),
      .MSHRS(12),
      .NAME ("tb_walker_small")
  ) u_env ();
endmodule
