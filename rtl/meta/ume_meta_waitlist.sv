// Waiter lists of the MSHRs

module ume_meta_waitlist #(
    parameter  int unsigned LISTS   = 16,
    parameter  int unsigned ENTRIES = 32,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned LIST_W  = (LISTS > 1) ? $clog2(LISTS) : 1,
    localparam int unsigned SLOT_W  = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Append at the tail of one list
    output logic              o_free_any,
    input  logic              i_push,
    input  logic [LIST_W-1:0] i_push_list,
    input  logic [ WIDTH-1:0] i_push_data,
    input  logic [ LISTS-1:0] i_link_sel,

    // Head of one list, and removal of the head of another
    input  logic [LIST_W-1:0]              i_peek_list,
    output logic [ WIDTH-1:0]              o_peek_data,
    input  logic                           i_pop,
    input  logic [LIST_W-1:0]              i_pop_list,
    output logic [ LISTS-1:0][COUNT_W-1:0] o_count
);

  logic [ENTRIES-1:0] valid_r;
  logic [ENTRIES-1:0][WIDTH-1:0] data_r;
  logic [ENTRIES-1:0][SLOT_W-1:0] next_r;
  logic [LISTS-1:0][SLOT_W-1:0] head_r;
  logic [LISTS-1:0][SLOT_W-1:0] tail_r;
  logic [LISTS-1:0][COUNT_W-1:0] count_r;
  logic [SLOT_W-1:0] free_slot;

  // Lowest free slot
  always_comb begin
    o_free_any = 1'b0;
    free_slot  = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!valid_r[e]) begin
        o_free_any = 1'b1;
        free_slot  = SLOT_W'(e);
      end
    end
  end

  assign o_peek_data = data_r[head_r[i_peek_list]];
  assign o_count = count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      count_r <= '0;
    end else begin
      if (i_pop) begin
        valid_r[head_r[i_pop_list]] <= 1'b0;
      end
      if (i_push) begin
        valid_r[free_slot] <= 1'b1;
      end
      for (int l = 0; l < LISTS; l++) begin
        count_r[l] <= count_r[l] + COUNT_W'(i_push && i_push_list == LIST_W'(l))
                      - COUNT_W'(i_pop && i_pop_list == LIST_W'(l));
      end
    end
  end

  // A pop of the last entry beside a push to the same list leaves the new entry at the head
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LISTS; l++) begin
      logic push;
      logic pop;
      push = i_push && i_push_list == LIST_W'(l);
      pop  = i_pop && i_pop_list == LIST_W'(l);
      if (pop) begin
        head_r[l] <= (count_r[l] == COUNT_W'(1)) ? free_slot : next_r[head_r[l]];
      end
      if (push) begin
        if (count_r[l] == '0) begin
          head_r[l] <= free_slot;
        end
        tail_r[l] <= free_slot;
      end
    end
    if (i_push) begin
      data_r[free_slot] <= i_push_data;
    end

    // Link behind the old tail. The list comes as a one-hot match from the lookup, which
    // is ready well before the push decision and keeps this write off the critical path.
    for (int l = 0; l < LISTS; l++) begin
      if (i_push && i_link_sel[l] && count_r[l] != '0) begin
        next_r[tail_r[l]] <= free_slot;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_free_any)
  else $error("waitlist: push with no free slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && count_r[i_push_list] != '0 |-> i_link_sel == LISTS'(1) << i_push_list)
  else $error("waitlist: push to a list with entries and no link");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && i_link_sel != '0 |-> i_link_sel == LISTS'(1) << i_push_list)
  else $error("waitlist: link to another list than the push");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> count_r[i_pop_list] != '0)
  else $error("waitlist: pop of an empty list");

endmodule
