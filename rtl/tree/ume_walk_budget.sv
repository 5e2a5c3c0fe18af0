// Walker node entry reservation

module ume_walk_budget
  import ume_pkg::*;
  import ume_walk_pkg::*;
#(
    parameter  int unsigned SLOTS    = WALK_SLOTS,
    parameter  int unsigned MSHRS    = 16,
    parameter  int unsigned LEVELS   = TREE_DRAM_LEVELS,
    parameter  int unsigned RESERVE  = LEVELS,
    localparam int unsigned MSHR_W   = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    localparam int unsigned BUDGET_W = MSHR_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input slot_t  [SLOTS-1:0] i_slot,
    input entry_t [MSHRS-1:0] i_entry,

    // Room for a requester that needs k more entries, all walks or verify walks only
    output logic [LEVELS:0] o_room_ok,
    output logic [LEVELS:0] o_verify_ok
);

  localparam level_t TOP_LEVEL = level_t'(LEVELS);

  logic [BUDGET_W-1:0] reserved;
  logic [BUDGET_W-1:0] verify_held;
  logic [BUDGET_W-1:0] free_count;

  // The same sums compared a cycle ahead, for timing. A reservation is taken
  // at most every other cycle, so the cycle-old figures never overstate.
  logic [LEVELS:0] room_ok_r;
  logic [LEVELS:0] verify_ok_r;

  // Budget a requester at a level may still need
  function automatic logic [BUDGET_W-1:0] budget(input level_t level);
    return BUDGET_W'(TOP_LEVEL - level);
  endfunction

  // Entries that token holders may still allocate, and those of verify walks
  always_comb begin
    free_count = '0;
    reserved = '0;
    verify_held = '0;
    for (int e = 0; e < MSHRS; e++) begin
      free_count += BUDGET_W'(!i_entry[e].valid);
      if (i_entry[e].valid && i_entry[e].token) begin
        reserved += budget(i_entry[e].level);
      end
      if (i_entry[e].valid && !i_entry[e].for_update) begin
        verify_held += i_entry[e].token ? budget(i_entry[e].level) + 1'b1 : BUDGET_W'(1);
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (i_slot[s].token) begin
        reserved += budget(i_slot[s].level);
        if (i_slot[s].op == WALK_VERIFY) begin
          verify_held += budget(i_slot[s].level);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_ok_r   <= '0;
      verify_ok_r <= '0;
    end else begin
      for (int k = 0; k <= LEVELS; k++) begin
        room_ok_r[k]   <= free_count >= reserved + BUDGET_W'(k);
        verify_ok_r[k] <= verify_held + BUDGET_W'(k) <= BUDGET_W'(MSHRS - RESERVE);
      end
    end
  end

  assign o_room_ok   = room_ok_r;
  assign o_verify_ok = verify_ok_r;

  // Reservations never exceed the free entries
  property p_reserve_covered;
    @(posedge i_clk) disable iff (!i_rst_n) (reserved <= free_count) && (verify_held <= BUDGET_W'(MSHRS));
  endproperty
  a_reserve_covered :
  assert property (p_reserve_covered);

endmodule
