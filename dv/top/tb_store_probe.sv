// Storage write probe

module tb_store_probe (
    input logic i_clk,
    input logic i_write
);

  // Count writes after the idle limit of the gating check
  always @(posedge i_clk) begin
    if (i_write && tb_top.store_check && !tb_top.qactive) begin
      if (tb_top.store_writes == 0) begin
        $error("idle gating: storage bank %m written after %0d idle cycles", tb_top.idle_run);
      end
      tb_top.store_writes++;
    end
  end

endmodule
