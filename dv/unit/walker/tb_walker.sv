// Walker testbench at full size

module tb_walker;
  tb_walker_env #(.NAME("tb_walker")) u_env ();
endmodule
