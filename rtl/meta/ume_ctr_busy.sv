// Busy pages and owed retries

module ume_ctr_busy
  import ume_pkg::*;
#(
    parameter  int unsigned PAGES = 2,
    localparam int unsigned RECS  = PAGES + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request in the execute stage
    input  page_idx_t                 i_page,
    input  logic      [TRK_TAG_W-1:0] i_tag,
    output logic                      o_hit,
    output logic                      o_turn,
    input  logic                      i_go,
    input  logic                      i_overflow,

    // Re-encryption done
    input logic      i_done,
    input page_idx_t i_done_page,

    // Drop records in a page range
    input logic                        i_clear,
    input page_idx_t                   i_clear_first,
    input logic      [WIN_PAGES_W-1:0] i_clear_end,

    // Pages under re-encryption, which must stay cached
    output logic      [RECS-1:0] o_busy,
    output page_idx_t [RECS-1:0] o_busy_page
);

  localparam int unsigned REC_W = $clog2(RECS);
  localparam int unsigned SLOTS = 2 ** REC_W;
  localparam int unsigned SPILL = PAGES;
  localparam int unsigned TAGS = 2 ** TRK_TAG_W;
  localparam int unsigned CNT_W = TRK_TAG_W + 1;

  // Slots past the spill record stay empty and are trimmed by synthesis
  logic [SLOTS-1:0] valid_r;
  logic [SLOTS-1:0] busy_r;
  page_idx_t [SLOTS-1:0] page_r;
  logic [SLOTS-1:0][TAGS-1:0] member_r;
  logic [SLOTS-1:0][TAGS-1:0][TRK_TAG_W-1:0] fifo_r;
  logic [SLOTS-1:0][TRK_TAG_W-1:0] head_r;
  logic [SLOTS-1:0][TRK_TAG_W-1:0] head_tag_r;
  logic [SLOTS-1:0][TRK_TAG_W-1:0] tail_r;
  logic [SLOTS-1:0][CNT_W-1:0] count_r;

  // Find the record of the page, else the spill record, and a free record
  logic [REC_W-1:0] idx;
  logic free_any;
  logic [REC_W-1:0] free_idx;

  // The head tag of each queue sits in a register, so the turn check is one compare
  logic [SLOTS-1:0] turn_vec;

  always_comb begin
    o_hit = 1'b0;
    idx = '0;
    free_any = 1'b0;
    free_idx = '0;
    turn_vec = '0;
    for (int r = 0; r < RECS; r++) begin
      turn_vec[r] = !busy_r[r] && (head_tag_r[r] == i_tag);
    end
    for (int r = PAGES - 1; r >= 0; r--) begin
      if (valid_r[r] && page_r[r] == i_page) begin
        o_hit = 1'b1;
        idx   = REC_W'(r);
      end
      if (!valid_r[r]) begin
        free_any = 1'b1;
        free_idx = REC_W'(r);
      end
    end
    if (!o_hit && valid_r[SPILL]) begin
      o_hit = 1'b1;
      idx   = REC_W'(SPILL);
    end
    if (!free_any) begin
      free_idx = REC_W'(SPILL);
    end
  end

  assign o_turn = o_hit && turn_vec[idx];

  // Queue a busy answer, serve the head, open a record on overflow
  logic push;
  logic pop;
  logic open;

  assign push = i_go && o_hit && !o_turn && !member_r[idx][i_tag];
  assign pop  = i_go && o_turn;
  assign open = i_go && i_overflow && !o_hit;

  function automatic logic in_range(input page_idx_t page, input page_idx_t first,
                                    input logic [WIN_PAGES_W-1:0] last);
    return (page >= first) && (WIN_PAGES_W'(page) < last);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      busy_r   <= '0;
      page_r   <= '0;
      member_r <= '0;
      head_r   <= '0;
      tail_r   <= '0;
      count_r  <= '0;
    end else begin
      for (int r = 0; r < RECS; r++) begin
        logic rec_push;
        logic rec_pop;
        logic rec_open;
        logic rec_reopen;
        logic rec_cleared;
        logic [CNT_W-1:0] count;
        rec_push = push && idx == REC_W'(r);
        rec_pop = pop && idx == REC_W'(r);
        rec_open = open && free_idx == REC_W'(r);
        rec_reopen = rec_pop && i_overflow;
        rec_cleared = i_clear && in_range(page_r[r], i_clear_first, i_clear_end);
        count = count_r[r] + CNT_W'(rec_push) - CNT_W'(rec_pop);
        if (rec_push) begin
          member_r[r][i_tag] <= 1'b1;
          tail_r[r] <= tail_r[r] + 1'b1;
        end
        if (rec_pop) begin
          member_r[r][i_tag] <= 1'b0;
          head_r[r] <= head_r[r] + 1'b1;
        end
        count_r[r] <= count;

        // Done clears busy, and a record that owes nothing closes
        if (i_done && valid_r[r] && busy_r[r] && page_r[r] == i_done_page) begin
          busy_r[r] <= 1'b0;
          if (count == '0) begin
            valid_r[r] <= 1'b0;
          end
        end else if (rec_pop && count == '0) begin
          valid_r[r] <= 1'b0;
        end

        // An owed retry that overflows again reopens its record
        if (rec_reopen) begin
          valid_r[r] <= 1'b1;
          busy_r[r]  <= 1'b1;
        end
        if (rec_open) begin
          valid_r[r]  <= 1'b1;
          busy_r[r]   <= 1'b1;
          member_r[r] <= '0;
          head_r[r]   <= '0;
          tail_r[r]   <= '0;
          count_r[r]  <= '0;
        end

        // Drop the records of a cleared range. A record opened or reopened in this
        // cycle still shows the page it held before, so the clear leaves it alone.
        if (rec_cleared && !rec_open && !rec_reopen) begin
          valid_r[r] <= 1'b0;
        end
      end
      if (open) begin
        page_r[free_idx] <= i_page;
      end
      if (pop && i_overflow) begin
        page_r[idx] <= i_page;
      end
    end
  end

  // Queue the tag of a busy answer, and keep the head tag beside the queue
  always_ff @(posedge i_clk) begin
    if (push) begin
      fifo_r[idx][tail_r[idx]] <= i_tag;
    end
    for (int r = 0; r < RECS; r++) begin
      if (push && idx == REC_W'(r) && count_r[r] == '0) begin
        head_tag_r[r] <= i_tag;
      end else if (pop && idx == REC_W'(r)) begin
        head_tag_r[r] <= fifo_r[r][head_r[r]+1'b1];
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RECS; r++) begin
      o_busy[r] = valid_r[r] && busy_r[r];
      o_busy_page[r] = page_r[r];
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r[idx] != CNT_W'(TAGS))
  else $error("ctr_busy: retry queue overflow");

  // No page of a cleared range overflows, because initialization waits for the
  // region's writes before it drops the region
  logic page_cleared;

  assign page_cleared = in_range(i_page, i_clear_first, i_clear_end);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear && i_go && i_overflow |-> !page_cleared)
  else $error("ctr_busy: overflow of a page in a cleared range");

endmodule
