// APB4 transfer rules

module tb_apb_check (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [11:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic        i_pready,
    input logic [31:0] i_prdata,
    input logic        i_pslverr
);

  localparam int unsigned REPORT_LIMIT = 10;

  int unsigned failures = 0;

  // Setup phase is followed by the access phase
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> i_psel && i_penable)
  else begin
    failures++;
    if (failures <= REPORT_LIMIT) $error("APB: setup phase without access phase");
  end

  // Request holds until PREADY
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_psel && i_penable && !i_pready |=> i_psel && i_penable && $stable(
      {i_pwrite, i_paddr, i_pwdata}
  ))
  else begin
    failures++;
    if (failures <= REPORT_LIMIT) $error("APB: request changed before PREADY");
  end

  // Completion is known
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> !$isunknown(
      i_pready
  ))
  else begin
    failures++;
    if (failures <= REPORT_LIMIT) $error("APB: PREADY unknown");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_psel && i_penable && i_pready |-> !$isunknown(
      i_pslverr
  ) && (i_pwrite || !$isunknown(
      i_prdata
  )))
  else begin
    failures++;
    if (failures <= REPORT_LIMIT) $error("APB: PSLVERR or PRDATA unknown at completion");
  end

  // Completion cycle
  // PREADY stays low in reset and in the two cycles after it. Any other access phase ends in its
  // first cycle.
  logic [1:0] rst_n_past = 2'b00;
  logic done_past = 1'b0;

  always @(posedge i_clk) begin
    if (i_psel && i_penable && !done_past && i_pready !== (i_rst_n && (&rst_n_past))) begin
      failures++;
      if (failures <= REPORT_LIMIT)
        $error("APB: PREADY %b in an access phase, expected %b, reset seen %b over three cycles",
               i_pready, i_rst_n && (&rst_n_past), ~{rst_n_past, i_rst_n});
    end
    rst_n_past <= {rst_n_past[0], i_rst_n};
    done_past  <= i_psel && i_penable && i_pready;
  end

endmodule
