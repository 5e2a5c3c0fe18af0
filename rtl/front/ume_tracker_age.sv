// Tracker entry age matrix

module ume_tracker_age #(
    parameter  int unsigned ENTRIES = 32,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation, with the entries valid at that time
    input logic               i_alloc,
    input logic [  IDX_W-1:0] i_alloc_idx,
    input logic [ENTRIES-1:0] i_valid,

    // Row e holds the entries older than entry e
    output logic [ENTRIES-1:0][ENTRIES-1:0] o_older
);

  logic                            load_r;
  logic [  IDX_W-1:0]              load_idx_r;
  logic [ENTRIES-1:0]              load_valid_r;
  logic [ENTRIES-1:0]              load_hot;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_r;
  logic [ENTRIES-1:0][ENTRIES-1:0] older;

  // Register each allocation and apply it to the rows one cycle later, so
  // that the late allocation handshake drives only these flops. The output
  // adds the registered allocation back, so readers see the order at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= 1'b0;
    end else begin
      load_r <= i_alloc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      load_idx_r   <= i_alloc_idx;
      load_valid_r <= i_valid;
    end
  end

  // Decode the registered allocation
  always_comb begin
    load_hot = '0;
    for (int unsigned k = 0; k < ENTRIES; k++) begin
      load_hot[k] = load_r && (load_idx_r == IDX_W'(k));
    end
  end

  // A new entry is younger than every valid one, and no entry is younger
  // than a slot that is reused
  for (genvar e = 0; e < ENTRIES; e++) begin : g_order
    assign older[e] = load_hot[e] ? (load_valid_r & ~(ENTRIES'(1) << e)) : (older_r[e] & ~load_hot);
  end

  // Write a row only when it changes, so that each row can sit behind one
  // clock gate
  for (genvar e = 0; e < ENTRIES; e++) begin : g_row
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        older_r[e] <= '0;
      end else if (load_hot[e] || ((older_r[e] & load_hot) != '0)) begin
        older_r[e] <= older[e];
      end
    end
  end

  assign o_older = older;

`ifndef SYNTHESIS
  a_not_self_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |=> !o_older[$past(
      i_alloc_idx
  )][$past(
      i_alloc_idx
  )]);

  a_applied_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_r |=> (older_r == $past(older)));
`endif

endmodule
