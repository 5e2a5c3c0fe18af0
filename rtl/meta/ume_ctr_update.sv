// Compressed counter step

module ume_ctr_update
  import ume_pkg::*;
#(
    parameter  int unsigned LINES   = LINES_PER_PAGE,
    parameter  int unsigned ENTRIES = CTR_EXT_ENTRIES,
    localparam int unsigned LINE_W  = $clog2(LINES)
) (
    // Counter line state: both pages and the shared extension
    input logic      [        1:0][ LINES-1:0] i_written,
    input minor_t    [        1:0]             i_base,
    input logic      [ENTRIES-1:0]             i_ext_page,
    input logic      [ENTRIES-1:0][LINE_W-1:0] i_ext_line,
    input ctr_high_t [ENTRIES-1:0]             i_ext_high,

    // Line and step, and whether an operation holds the stage
    input logic              i_valid,
    input logic              i_page,
    input logic [LINE_W-1:0] i_line,

    // Minor before the step, and the outcome of a step
    output minor_t o_minor,
    output minor_t o_minor_new,
    output logic   o_ovf_limit,
    output logic   o_ovf_full,
    output logic   o_rebase,
    output logic   o_uneven,
    output logic   o_flat,

    // State after the step
    output logic      [        1:0][ LINES-1:0] o_written,
    output minor_t    [        1:0]             o_base,
    output logic      [ENTRIES-1:0]             o_ext_page,
    output logic      [ENTRIES-1:0][LINE_W-1:0] o_ext_line,
    output ctr_high_t [ENTRIES-1:0]             o_ext_high
);

  // Select the stepped page
  logic [LINES-1:0] written;
  minor_t base;
  logic [LINES-1:0] line_hot;

  assign written  = i_written[i_page];
  assign base     = i_base[i_page];
  assign line_hot = LINES'(1) << i_line;

  // Match entries against the page and the line
  logic [ENTRIES-1:0] used;
  logic [ENTRIES-1:0] on_page;
  logic [ENTRIES-1:0] hit;
  logic [ENTRIES-1:0] lower_ok;

  always_comb begin
    for (int j = 0; j < ENTRIES; j++) begin
      used[j]     = |i_ext_high[j];
      on_page[j]  = used[j] && (i_ext_page[j] == i_page);
      hit[j]      = on_page[j] && (i_ext_line[j] == i_line);
      lower_ok[j] = !written[i_ext_line[j]];
    end
  end

  // Decode which lines of the page hold an entry
  logic [LINES-1:0] covered;

  always_comb begin
    covered = '0;
    for (int i = 0; i < LINES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (on_page[j] && i_ext_line[j] == LINE_W'(i)) begin
          covered[i] = 1'b1;
        end
      end
    end
  end

  // Gather the delta of the line
  ctr_high_t high;
  logic bit_low;
  logic has_entry;
  minor_t delta;

  always_comb begin
    high = '0;
    for (int j = 0; j < ENTRIES; j++) begin
      high |= hit[j] ? i_ext_high[j] : '0;
    end
  end

  assign bit_low   = written[i_line];
  assign has_entry = |hit;
  assign delta     = {high, bit_low};

  // Add the minor and its successor side by side
  minor_t minor_inc;

  assign o_minor   = base + delta;
  assign minor_inc = base + delta + 1'b1;

  // Overflow causes, limit first. The minor is 127 exactly when the delta is
  // the complement of the base, which needs no carry chain.
  logic all_used;
  logic limit;
  logic full;
  logic overflow;

  assign all_used    = &used;
  assign limit       = &(base ^ delta);
  assign full        = bit_low && !has_entry && all_used;
  assign overflow    = limit || full;

  assign o_ovf_limit = limit;
  assign o_ovf_full  = full && !limit;
  assign o_minor_new = overflow ? '0 : minor_inc;

  // Rebase when every delta of the page is at least one after the step
  logic rebase_all;

  assign rebase_all = &(written | covered | line_hot);
  assign o_rebase   = rebase_all && !overflow;

  // Take the lowest free entry with parallel compares
  logic [ENTRIES-1:0] free;
  logic [ENTRIES-1:0] first_free;
  logic alloc;

  always_comb begin
    free = ~used;
    for (int j = 0; j < ENTRIES; j++) begin
      logic [ENTRIES-1:0] below;
      below = (ENTRIES'(1) << j) - 1'b1;
      first_free[j] = free[j] && !(|(free & below));
    end
  end

  // Under a rebase the high bits that a step would add come straight off again
  assign alloc = bit_low && !has_entry && !all_used && !limit && !rebase_all;

  // Step and rebase the extension
  logic [ENTRIES-1:0] drop;

  always_comb begin
    for (int j = 0; j < ENTRIES; j++) begin
      o_ext_page[j] = i_ext_page[j];
      o_ext_line[j] = i_ext_line[j];
      o_ext_high[j] = i_ext_high[j];
      drop[j] = on_page[j] && !hit[j] && lower_ok[j] && (i_ext_high[j] == ctr_high_t'(1));

      if (overflow) begin
        if (on_page[j]) begin
          o_ext_page[j] = 1'b0;
          o_ext_line[j] = '0;
          o_ext_high[j] = '0;
        end
      end else if (hit[j]) begin
        // A line that is stepped and rebased at once ends where it started
        if (!rebase_all) begin
          o_ext_high[j] = i_ext_high[j] + ctr_high_t'(bit_low);
        end
      end else if (on_page[j]) begin
        if (rebase_all && lower_ok[j]) begin
          o_ext_high[j] = i_ext_high[j] - 1'b1;
          if (i_ext_high[j] == ctr_high_t'(1)) begin
            o_ext_page[j] = 1'b0;
            o_ext_line[j] = '0;
          end
        end
      end else if (alloc && first_free[j]) begin
        o_ext_page[j] = i_page;
        o_ext_line[j] = i_line;
        o_ext_high[j] = ctr_high_t'(1);
      end
    end
  end

  // Format changes of the page
  assign o_uneven = alloc && !(|on_page);
  assign o_flat   = o_rebase && (|on_page) && (&(~on_page | drop));

  // Step the page's written bits and base
  logic [LINES-1:0] written_step;

  assign written_step = written ^ line_hot ^ {LINES{rebase_all}};

  always_comb begin
    o_written = i_written;
    o_base    = i_base;
    if (overflow) begin
      o_written[i_page] = '0;
      o_base[i_page]    = '0;
    end else begin
      o_written[i_page] = written_step;
      o_base[i_page]    = base + minor_t'(rebase_all);
    end
  end

  // Entries naming each line, before and after
  function automatic logic one_entry_per_line(input logic [ENTRIES-1:0] ent_page,
                                              input logic [ENTRIES-1:0][LINE_W-1:0] ent_line,
                                              input ctr_high_t [ENTRIES-1:0] ent_high);
    logic ok;
    ok = 1'b1;
    for (int a = 0; a < ENTRIES; a++) begin
      for (int b = a + 1; b < ENTRIES; b++) begin
        if ((ent_high[a] != '0) && (ent_high[b] != '0) && (ent_page[a] == ent_page[b]) &&
            (ent_line[a] == ent_line[b])) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  function automatic logic free_zero(input logic [ENTRIES-1:0] ent_page,
                                     input logic [ENTRIES-1:0][LINE_W-1:0] ent_line,
                                     input ctr_high_t [ENTRIES-1:0] ent_high);
    logic ok;
    ok = 1'b1;
    for (int j = 0; j < ENTRIES; j++) begin
      if ((ent_high[j] == '0) && ((ent_page[j] != 1'b0) || (ent_line[j] != '0))) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  logic single_in;
  logic single_out;
  logic zero_in;
  logic zero_out;

  assign single_in  = one_entry_per_line(i_ext_page, i_ext_line, i_ext_high);
  assign single_out = one_entry_per_line(o_ext_page, o_ext_line, o_ext_high);
  assign zero_in    = free_zero(i_ext_page, i_ext_line, i_ext_high);
  assign zero_out   = free_zero(o_ext_page, o_ext_line, o_ext_high);

  // Check only a line that an operation holds. Before the first operation the
  // stage holds power-up values, which a two-state start makes known.
  always_comb begin
    assert final (!i_valid || !(o_ovf_limit && o_ovf_full))
    else $error("ctr_update: both overflow causes");
    assert final (!i_valid || !single_in || single_out)
    else $error("ctr_update: two entries name one line");
    assert final (!i_valid || !zero_in || zero_out)
    else $error("ctr_update: free entry not all zeros");
  end

endmodule
