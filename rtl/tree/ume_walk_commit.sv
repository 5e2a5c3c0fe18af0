// Walker commit engine

module ume_walk_commit
  import ume_pkg::*;
  import ume_walk_pkg::*;
#(
    parameter  int unsigned MSHRS  = 16,
    localparam int unsigned MSHR_W = (MSHRS > 1) ? $clog2(MSHRS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Node entries and the entry buffer read one cycle after its request
    input entry_t [MSHRS-1:0] i_entry,
    input line_t              i_buffer,

    // Node cache fill of the committed node
    input  logic               i_fill_taken,
    input  logic               i_done,
    output logic               o_fill_want,
    output logic  [MSHR_W-1:0] o_entry,
    output line_t              o_line,

    // Entry buffer read, broadcast of the resolved entry, retirement of a failed one
    output logic                o_buffer_re,
    output logic                o_cast_valid,
    output logic                o_cast_pass,
    output logic   [MSHR_W-1:0] o_cast_entry,
    output level_t              o_cast_level,
    output logic                o_retire,

    // Error of a failed entry that raises one
    output logic     o_err_valid,
    output err_evt_t o_err,

    output logic o_busy
);

  commit_state_e state_r, state_nxt;
  logic [MSHR_W-1:0] entry_r, entry_nxt;
  err_evt_t err_r, err_nxt;
  line_t line_r;

  // Node entry taken next
  logic pick_valid;
  logic [MSHR_W-1:0] pick;

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int e = MSHRS - 1; e >= 0; e--) begin
      if (i_entry[e].valid && (i_entry[e].result != RESULT_NONE) && !i_entry[e].fetch_busy &&
          !i_entry[e].hash_busy && (i_entry[e].parent != PARENT_WAIT)) begin
        pick_valid = 1'b1;
        pick = MSHR_W'(e);
      end
    end
  end

  // Read a passed node, broadcast it, then install it; fail the others at once
  always_comb begin
    state_nxt = state_r;
    entry_nxt = entry_r;
    err_nxt = err_r;
    o_buffer_re = 1'b0;
    o_cast_valid = 1'b0;
    o_cast_pass = 1'b0;
    o_cast_entry = pick;
    o_cast_level = i_entry[pick].fail_level;
    o_retire = 1'b0;
    case (state_r)
      COMMIT_IDLE: begin
        if (pick_valid && (i_entry[pick].result == RESULT_PASS)) begin
          o_buffer_re = 1'b1;
          entry_nxt   = pick;
          state_nxt   = COMMIT_DATA;
        end else if (pick_valid) begin
          o_cast_valid = 1'b1;
          o_retire = 1'b1;
          if (i_entry[pick].raise) begin
            err_nxt = '{
                cause: i_entry[pick].cause,
                level: (i_entry[pick].cause == CAUSE_TREE_MAC) ? i_entry[pick].fail_level : 3'd0,
                addr: {i_entry[pick].line_addr, {LINE_OFS_W{1'b0}}}
            };
            state_nxt = COMMIT_ERR;
          end
        end
      end
      COMMIT_DATA: begin
        o_cast_valid = 1'b1;
        o_cast_pass = 1'b1;
        o_cast_entry = entry_r;
        state_nxt = COMMIT_FILL;
      end
      COMMIT_FILL: begin
        if (i_fill_taken) begin
          state_nxt = COMMIT_WAIT;
        end
      end
      COMMIT_WAIT: begin
        if (i_done) begin
          state_nxt = COMMIT_IDLE;
        end
      end
      default: state_nxt = COMMIT_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= COMMIT_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
    err_r   <= err_nxt;
    if (state_r == COMMIT_DATA) begin
      line_r <= i_buffer;
    end
  end

  assign o_fill_want = state_r == COMMIT_FILL;
  assign o_entry = entry_r;
  assign o_line = line_r;
  assign o_err_valid = state_r == COMMIT_ERR;
  assign o_err = err_r;
  assign o_busy = state_r != COMMIT_IDLE;

  // Events only in their own state
  a_fill_in_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_taken |-> state_r == COMMIT_FILL);
  a_done_in_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> state_r == COMMIT_WAIT);

endmodule
