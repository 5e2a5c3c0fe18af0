// Walker testbench with slow DRAM writes

module tb_walker_slow_write;
  tb_walker_env #(
      .SETS          (2),
      .WAYS          (4),
      .MSHRS         (12),
      .WRITE_SLOWDOWN(3),
      .NAME          ("tb_walker_slow_write")
  ) u_env ();
endmodule
