// Front-end burst types and helpers

package ume_front_pkg;
  import ume_pkg::*;

  localparam int unsigned BEATS_W = 9;
  localparam int unsigned OFS_W = 12;
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam logic [2:0] SIZE_MAX = 3'd5;
  localparam logic [PAGE_ADDR_W-1:0] META_PAGES = PAGE_ADDR_W'(META_SPAN >> PAGE_OFS_W);
  localparam int unsigned REGION_W = PAGE_ADDR_W + 2;

  typedef logic [LINE_IN_PAGE_W-1:0] line_ofs_t;

  // One accepted burst
  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    key_id_t key_id;
    logic late;
    logic gen;
    logic tree_valid;
    line_ofs_t first_line;
    line_ofs_t last_line;
  } burst_t;

  // How the beats of one line operation map onto the line
  typedef struct packed {
    logic [ID_W-1:0] id;
    line_ofs_t offset;
    logic [2:0] size;
    logic [BEATS_W-1:0] beats;
    line_ofs_t wrap_mask;
    logic last;
  } rd_desc_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic last;
  } wr_desc_t;

  // Write line given its entry and waiting for its beats. The index field
  // is as wide as the largest tracker's write index.
  typedef struct packed {
    logic [TRK_TAG_W-3:0] idx;
    line_ofs_t offset;
    logic [2:0] size;
    line_ofs_t wrap_mask;
    logic [BEATS_W-1:0] beats;
    logic held;
    logic rejoin;
    logic last;
  } wr_wait_t;

  // Whether a waiting burst came before the running initialization command,
  // whether it came before a start that is still being checked, and whether
  // it came while a command refused its region and lies in that region
  typedef struct packed {
    logic early;
    logic before_start;
    logic refused;
  } init_mark_t;

  // Burst being split into line operations, with its current operation
  typedef struct packed {
    logic [ID_W-1:0] id;
    key_id_t key_id;
    logic late;
    logic gen;
    logic tree_valid;
    logic [PAGE_ADDR_W-1:0] page_addr;
    page_idx_t page_idx;
    logic [OFS_W-1:0] offset;
    logic [BEATS_W-1:0] beats;
    logic last;
    logic [BEATS_W-1:0] rest;
    logic [BEATS_W-1:0] line_beats;
    line_ofs_t line_mask;
    logic [2:0] size;
    line_ofs_t wrap_mask;
    logic held;
    logic rejoin;
    logic prot;
    logic meta;
    logic bad;
    line_ofs_t first_line;
    line_ofs_t last_line;
  } split_t;

  // Line range of a burst within its page
  function automatic logic [2*LINE_IN_PAGE_W-1:0] burst_lines(
      input logic [OFS_W-1:0] offset, input logic [7:0] len, input logic [2:0] size,
      input logic [1:0] burst);
    logic [15:0] bytes;
    logic [15:0] start;
    logic [15:0] stop;
    bytes = 16'((17'(len) + 17'd1) << size);
    start = 16'(offset) & ~((16'(1) << size) - 16'd1);
    if (burst == BURST_WRAP) begin
      start = 16'(offset) & ~(bytes - 16'd1);
    end
    stop = start + bytes - 16'd1;
    if (burst == BURST_FIXED || size > SIZE_MAX) begin
      start = 16'(offset);
      stop  = start;
    end
    if (stop > 16'd4095) begin
      stop = 16'd4095;
    end
    return {start[OFS_W-1:LINE_OFS_W], stop[OFS_W-1:LINE_OFS_W]};
  endfunction

  // Load a split register from an accepted burst. A write WRAP that starts
  // inside a line comes back to that line at its end, so its first part is
  // held and the line is written once, with the last part.
  function automatic split_t split_load(input burst_t burst, input logic write,
                                        input logic [PAGE_ADDR_W-1:0] win_base,
                                        input logic [WIN_PAGES_W-1:0] win_pages,
                                        input logic [PAGE_ADDR_W-1:0] meta_base);
    split_t split;
    logic [PAGE_ADDR_W-1:0] page_addr;
    logic [PAGE_ADDR_W:0] win_ofs;
    logic [PAGE_ADDR_W:0] meta_ofs;
    logic [OFS_W-1:0] bytes;
    logic [BEATS_W-1:0] left;
    logic [LINE_IN_PAGE_W:0] to_line_end;
    logic wrap_len_ok;
    logic wrap_lines;
    logic one_op;

    page_addr = burst.addr[ADDR_W-1:PAGE_OFS_W];
    win_ofs = {1'b0, page_addr} - {1'b0, win_base};
    meta_ofs = {1'b0, page_addr} - {1'b0, meta_base};
    wrap_len_ok = (burst.len == 8'd1) || (burst.len == 8'd3) || (burst.len == 8'd7) ||
        (burst.len == 8'd15);
    bytes = OFS_W'((13'(burst.len) + 13'd1) << burst.size);
    left = BEATS_W'(burst.len) + 1'b1;

    split.id = burst.id;
    split.key_id = burst.key_id;
    split.late = burst.late;
    split.gen = burst.gen;
    split.tree_valid = burst.tree_valid;
    split.page_addr = page_addr;
    split.page_idx = page_idx_t'(win_ofs);
    split.offset = burst.addr[OFS_W-1:0] & ~((OFS_W'(1) << burst.size) - 1'b1);
    split.size = burst.size;
    split.prot = !win_ofs[PAGE_ADDR_W] && (win_ofs[PAGE_ADDR_W-1:0] < PAGE_ADDR_W'(win_pages));
    split.meta = (win_pages != '0) && !meta_ofs[PAGE_ADDR_W] &&
        (meta_ofs[PAGE_ADDR_W-1:0] < META_PAGES);
    split.bad = (burst.burst == BURST_FIXED) || (burst.burst == 2'b11) || (burst.size > SIZE_MAX);
    if (burst.burst == BURST_WRAP && (!wrap_len_ok || (burst.addr[OFS_W-1:0] != split.offset))) begin
      split.bad = 1'b1;
    end
    wrap_lines = (burst.burst == BURST_WRAP) && (bytes > OFS_W'(LINE_BYTES));
    one_op = split.bad || ((burst.burst == BURST_WRAP) && !wrap_lines);
    split.wrap_mask = '1;
    split.line_mask = '1;
    if (split.bad) begin
      split.offset = burst.addr[OFS_W-1:0];
      split.wrap_mask = '0;
    end else if (burst.burst == BURST_WRAP && !wrap_lines) begin
      split.wrap_mask = line_ofs_t'(bytes - 1'b1);
    end else if (wrap_lines) begin
      split.line_mask = line_ofs_t'((bytes - 1'b1) >> LINE_OFS_W);
    end

    // First operation runs to the end of its line
    to_line_end = (7'(LINE_BYTES) - {1'b0, split.offset[LINE_OFS_W-1:0]}) >> burst.size;
    split.beats = left;
    split.last = 1'b1;
    split.rest = '0;
    if (!one_op && (BEATS_W'(to_line_end) < left)) begin
      split.beats = BEATS_W'(to_line_end);
      split.last = 1'b0;
      split.rest = left - BEATS_W'(to_line_end);
    end
    split.line_beats = BEATS_W'(8'(LINE_BYTES) >> burst.size);
    split.rejoin = write && !split.bad && wrap_lines && (split.offset[LINE_OFS_W-1:0] != '0);
    split.held = split.rejoin;
    split.first_line = burst.first_line;
    split.last_line = burst.last_line;
    return split;
  endfunction

  // Step a split register to its next line, which starts at the line base
  function automatic split_t split_step(input split_t split);
    split_t next;
    line_ofs_t line;
    next = split;
    line = split.offset[OFS_W-1:LINE_OFS_W];
    next.offset = {(line & ~split.line_mask) | ((line + 1'b1) & split.line_mask), LINE_OFS_W'(0)};
    next.beats = split.rest;
    next.last = 1'b1;
    next.rest = '0;
    if (split.rest > split.line_beats) begin
      next.beats = split.line_beats;
      next.last = 1'b0;
      next.rest = split.rest - split.line_beats;
    end
    next.held = 1'b0;
    return next;
  endfunction

  // Refusal of one line, in the order of precedence
  function automatic refuse_e line_refusal(
      input logic prot, input logic meta, input logic bad, input logic locked,
      input logic tree_valid, input logic slot_valid, input logic init_hit);
    refuse_e reason;
    reason = REFUSE_NONE;
    if (prot) begin
      if (locked) reason = REFUSE_LOCKED;
      else if (!tree_valid) reason = REFUSE_NO_TREE;
      else if (!slot_valid) reason = REFUSE_NO_KEY;
      else if (init_hit) reason = REFUSE_INIT;
      else if (bad) reason = REFUSE_UNSUPPORTED;
    end else begin
      if (meta) reason = REFUSE_META;
      else if (bad) reason = REFUSE_UNSUPPORTED;
    end
    return reason;
  endfunction

  // A request waits for the reload it arrived in, and a later reload waits
  // for the request
  function automatic logic reload_waits(input logic late, input logic gen, input logic gen_now);
    return late && (gen == gen_now);
  endfunction

  // Age a mark by one cycle. A start marks every waiting burst, and the mark
  // becomes early only if the engine accepts the start in the next cycle.
  function automatic init_mark_t age_mark(input init_mark_t mark, input logic start,
                                          input logic accepted);
    init_mark_t aged;
    aged.early = mark.early || (mark.before_start && accepted);
    aged.before_start = start;
    aged.refused = mark.refused;
    return aged;
  endfunction

  // Page address against registered region bounds
  function automatic logic in_region(input logic [PAGE_ADDR_W-1:0] page_addr,
                                     input logic [REGION_W-1:0] lo, input logic [REGION_W-1:0] hi);
    return (REGION_W'(page_addr) >= lo) && (REGION_W'(page_addr) < hi);
  endfunction

  function automatic logic init_hit(input page_idx_t page, input logic active,
                                    input page_idx_t first, input logic [WIN_PAGES_W-1:0] pages);
    logic [PAGE_IDX_W:0] diff;
    diff = {1'b0, page} - {1'b0, first};
    return active && !diff[PAGE_IDX_W] && (WIN_PAGES_W'(diff) < pages);
  endfunction

  function automatic logic ranges_meet(
      input logic [PAGE_ADDR_W-1:0] page_a, input line_ofs_t first_a, input line_ofs_t last_a,
      input logic [PAGE_ADDR_W-1:0] page_b, input line_ofs_t first_b, input line_ofs_t last_b);
    return (page_a == page_b) && (first_a <= last_b) && (first_b <= last_a);
  endfunction

  function automatic line_ofs_t step_offset(input line_ofs_t offset, input logic [2:0] size,
                                            input line_ofs_t wrap_mask);
    line_ofs_t aligned;
    aligned = offset & ~((line_ofs_t'(1) << size) - 1'b1);
    return (aligned & ~wrap_mask) | ((aligned + (line_ofs_t'(1) << size)) & wrap_mask);
  endfunction

endpackage
