// Priority arbiter with a fairness slot

module ume_crypto_arb #(
    parameter int unsigned CLIENTS = 5,
    parameter int unsigned SLOT_PERIOD = 8,
    localparam int unsigned ID_W = $clog2(CLIENTS)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [CLIENTS-1:0] i_request,
    input  logic               i_take,
    output logic               o_valid,
    output logic [CLIENTS-1:0] o_grant,
    output logic [   ID_W-1:0] o_grant_id
);

  localparam int unsigned COUNT_W = $clog2(SLOT_PERIOD);
  localparam logic [ID_W-1:0] FIRST_LOW = ID_W'(1);
  localparam logic [ID_W-1:0] LAST_LOW = ID_W'(CLIENTS - 1);

  logic [COUNT_W-1:0] grant_count_r;
  logic [ID_W-1:0] pointer_r;
  logic fair_slot;
  logic low_found;
  logic [ID_W-1:0] low_id;
  logic [ID_W-1:0] high_id;
  logic use_low;

  assign fair_slot = (grant_count_r == COUNT_W'(SLOT_PERIOD - 1));

  // Pick the first requester by fixed priority
  always_comb begin
    high_id = '0;
    for (int c = CLIENTS - 1; c >= 0; c--) begin
      if (i_request[c]) begin
        high_id = ID_W'(c);
      end
    end
  end

  // Pick the next lower-class requester at or after the pointer, else wrap to the first
  always_comb begin
    low_found = 1'b0;
    low_id = '0;
    for (int c = CLIENTS - 1; c >= 1; c--) begin
      if (i_request[c] && ID_W'(c) < pointer_r) begin
        low_found = 1'b1;
        low_id = ID_W'(c);
      end
    end
    for (int c = CLIENTS - 1; c >= 1; c--) begin
      if (i_request[c] && ID_W'(c) >= pointer_r) begin
        low_found = 1'b1;
        low_id = ID_W'(c);
      end
    end
  end

  assign use_low = fair_slot && low_found;
  assign o_valid = |i_request;
  assign o_grant_id = use_low ? low_id : high_id;
  assign o_grant = o_valid ? (CLIENTS'(1) << o_grant_id) : '0;

  // Count grants and move the pointer past a fairness winner
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_count_r <= '0;
      pointer_r <= FIRST_LOW;
    end else if (i_take && o_valid) begin
      grant_count_r <= fair_slot ? '0 : grant_count_r + 1'b1;
      if (use_low) begin
        pointer_r <= (low_id == LAST_LOW) ? FIRST_LOW : low_id + 1'b1;
      end
    end
  end

  // Check the grant
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pointer_r >= FIRST_LOW && pointer_r <= LAST_LOW);

  // Cover a lower class served by its slot while the first client asks
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_take && use_low && i_request[0]);

endmodule
