// Walker region drop

module ume_walk_drop
  import ume_pkg::*;
  import ume_walk_pkg::*;
#(
    parameter  int unsigned SLOTS = WALK_SLOTS,
    parameter  int unsigned MSHRS = 16,
    parameter  int unsigned SETS  = NODE_SETS,
    localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Drop request held until done
    input  logic       i_inval,
    input  init_span_t i_span,
    output logic       o_done,

    // Walks, node entries and write-backs of the walker
    input slot_t  [SLOTS-1:0] i_slot,
    input entry_t [MSHRS-1:0] i_entry,
    input logic               i_wb_hit,

    // Sweep of the node cache, one set a cycle
    output logic             o_sweep,
    output logic [SET_W-1:0] o_set,

    output logic o_busy,
    output logic o_init_busy
);

  drop_state_e drop_state_r;
  logic [SET_W-1:0] drop_set_r;

  // Walks and node entries inside the region finish first, so that no fill
  // brings an inside node back after the sweep. Straddling nodes stay.
  logic drop_done_r;
  logic span_busy;

  always_comb begin
    span_busy   = 1'b0;
    o_init_busy = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if ((i_slot[s].state != SLOT_IDLE) && (i_slot[s].op != WALK_FLUSH) && span_inside(
              i_span, i_slot[s].level, page_idx_t'(i_slot[s].index)
          )) begin
        span_busy = 1'b1;
      end
      if ((i_slot[s].state != SLOT_IDLE) && i_slot[s].init) begin
        o_init_busy = 1'b1;
      end
    end
    for (int e = 0; e < MSHRS; e++) begin
      if (i_entry[e].valid && span_inside(
              i_span, i_entry[e].level, page_idx_t'(i_entry[e].index)
          )) begin
        span_busy = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_state_r <= DROP_IDLE;
      drop_done_r  <= 1'b0;
    end else begin
      drop_done_r <= 1'b0;
      case (drop_state_r)
        DROP_IDLE: begin
          if (i_inval) begin
            drop_state_r <= DROP_QUIET;
          end
        end
        DROP_QUIET: begin
          if (!span_busy) begin
            drop_state_r <= DROP_SWEEP;
          end
        end
        DROP_SWEEP: begin
          if (drop_set_r == SET_W'(SETS - 1)) begin
            drop_state_r <= DROP_WB;
          end
        end
        DROP_WB: begin
          if (!i_wb_hit) begin
            drop_state_r <= DROP_DONE;
            drop_done_r  <= 1'b1;
          end
        end
        default: begin
          if (!i_inval) begin
            drop_state_r <= DROP_IDLE;
          end
        end
      endcase
    end
  end

  // Sweep the sets in order, from set 0 at each start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (drop_state_r != DROP_SWEEP)) begin
      drop_set_r <= '0;
    end else begin
      drop_set_r <= drop_set_r + 1'b1;
    end
  end

  assign o_done  = drop_done_r;
  assign o_sweep = drop_state_r == DROP_SWEEP;
  assign o_set   = drop_set_r;
  assign o_busy  = drop_state_r != DROP_IDLE;

  // Nothing inside the region moves while it is swept
  a_sweep_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sweep |-> !span_busy);

endmodule
