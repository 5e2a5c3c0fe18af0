// Counter update proof harness

module rebase_formal
  import ume_pkg::*;
#(
    parameter  int unsigned LINES   = 4,
    parameter  int unsigned ENTRIES = 2,
    localparam int unsigned LINE_W  = $clog2(LINES)
) (
    input logic              clk,
    input logic              any_rst_n,
    input logic              any_step,
    input logic              any_page,
    input logic [LINE_W-1:0] any_line,
    input logic              any_watch_page,
    input logic [LINE_W-1:0] any_watch_line
);

  typedef logic [1:0][LINES-1:0][MINOR_W-1:0] minors_t;

  // Start in reset, then let reset come and go freely
  logic started_r = 1'b0;
  logic rst_n;

  assign rst_n = started_r && any_rst_n;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  // Counter line state, applied on every step. It starts at zero so that the update's own
  // assertions, which hold for lines that keep the rules, see such a line in the first cycle.
  logic [1:0][LINES-1:0] written_r = '0;
  minor_t [1:0] base_r = '0;
  logic [ENTRIES-1:0] ext_page_r = '0;
  logic [ENTRIES-1:0][LINE_W-1:0] ext_line_r = '0;
  ctr_high_t [ENTRIES-1:0] ext_high_r = '0;

  minor_t minor;
  minor_t minor_new;
  logic ovf_limit;
  logic ovf_full;
  logic rebase;
  logic uneven;
  logic flat;
  logic [1:0][LINES-1:0] written_nxt;
  minor_t [1:0] base_nxt;
  logic [ENTRIES-1:0] ext_page_nxt;
  logic [ENTRIES-1:0][LINE_W-1:0] ext_line_nxt;
  ctr_high_t [ENTRIES-1:0] ext_high_nxt;

  ume_ctr_update #(
      .LINES  (LINES),
      .ENTRIES(ENTRIES)
  ) u_update (
      .i_written  (written_r),
      .i_base     (base_r),
      .i_ext_page (ext_page_r),
      .i_ext_line (ext_line_r),
      .i_ext_high (ext_high_r),
      .i_valid    (1'b1),
      .i_page     (any_page),
      .i_line     (any_line),
      .o_minor    (minor),
      .o_minor_new(minor_new),
      .o_ovf_limit(ovf_limit),
      .o_ovf_full (ovf_full),
      .o_rebase   (rebase),
      .o_uneven   (uneven),
      .o_flat     (flat),
      .o_written  (written_nxt),
      .o_base     (base_nxt),
      .o_ext_page (ext_page_nxt),
      .o_ext_line (ext_line_nxt),
      .o_ext_high (ext_high_nxt)
  );

  logic step;

  assign step = rst_n && any_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_r  <= '0;
      base_r     <= '0;
      ext_page_r <= '0;
      ext_line_r <= '0;
      ext_high_r <= '0;
    end else if (step) begin
      written_r  <= written_nxt;
      base_r     <= base_nxt;
      ext_page_r <= ext_page_nxt;
      ext_line_r <= ext_line_nxt;
      ext_high_r <= ext_high_nxt;
    end
  end

  // Decode every minor of both pages, before and after the step
  function automatic minors_t decode(input logic [1:0][LINES-1:0] written, input minor_t [1:0] base,
                                     input logic [ENTRIES-1:0] ext_page,
                                     input logic [ENTRIES-1:0][LINE_W-1:0] ext_line,
                                     input ctr_high_t [ENTRIES-1:0] ext_high);
    minors_t minors;
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < LINES; i++) begin
        ctr_high_t high;
        high = '0;
        for (int j = 0; j < ENTRIES; j++) begin
          if (ext_high[j] != '0 && ext_page[j] == p[0] && ext_line[j] == LINE_W'(i)) begin
            high = ext_high[j];
          end
        end
        minors[p][i] = base[p] + {high, written[p][i]};
      end
    end
    return minors;
  endfunction

  minors_t minors_now;
  minors_t minors_nxt;

  assign minors_now = decode(written_r, base_r, ext_page_r, ext_line_r, ext_high_r);
  assign minors_nxt = decode(written_nxt, base_nxt, ext_page_nxt, ext_line_nxt, ext_high_nxt);

  // Overflow causes as the rules state them
  logic has_entry;
  logic all_used;
  logic low_bit;
  logic limit_rule;
  logic full_rule;
  logic overflow;

  always_comb begin
    has_entry = 1'b0;
    all_used  = 1'b1;
    for (int j = 0; j < ENTRIES; j++) begin
      if (ext_high_r[j] != '0 && ext_page_r[j] == any_page && ext_line_r[j] == any_line) begin
        has_entry = 1'b1;
      end
      if (ext_high_r[j] == '0) begin
        all_used = 1'b0;
      end
    end
  end

  assign low_bit    = written_r[any_page][any_line];
  assign limit_rule = minors_now[any_page][any_line] == minor_t'(2 ** MINOR_W - 1);
  assign full_rule  = low_bit && !has_entry && all_used;
  assign overflow   = ovf_limit || ovf_full;

  // Compare every minor other than the stepped one, on the stepped page and the other
  logic others_kept;
  logic other_page_kept;
  logic page_cleared;
  logic other_entries_kept;

  always_comb begin
    others_kept = 1'b1;
    other_page_kept = 1'b1;
    page_cleared = (base_nxt[any_page] == '0) && (written_nxt[any_page] == '0);
    other_entries_kept = 1'b1;
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < LINES; i++) begin
        if ((p[0] != any_page || LINE_W'(i) != any_line) &&
            minors_nxt[p][i] != minors_now[p][i]) begin
          others_kept = 1'b0;
        end
        if (p[0] != any_page && minors_nxt[p][i] != minors_now[p][i]) begin
          other_page_kept = 1'b0;
        end
        if (p[0] == any_page && minors_nxt[p][i] != '0) begin
          page_cleared = 1'b0;
        end
      end
    end
    if (written_nxt[!any_page] != written_r[!any_page] ||
        base_nxt[!any_page] != base_r[!any_page]) begin
      other_page_kept = 1'b0;
    end
    for (int j = 0; j < ENTRIES; j++) begin
      if (ext_high_r[j] != '0 && ext_page_r[j] != any_page &&
          (ext_high_nxt[j] != ext_high_r[j] || ext_page_nxt[j] != ext_page_r[j] ||
           ext_line_nxt[j] != ext_line_r[j])) begin
        other_entries_kept = 1'b0;
      end
      if (ext_high_nxt[j] != '0 && ext_page_nxt[j] == any_page) begin
        page_cleared = 1'b0;
      end
    end
  end

  // Rules of a counter line, held by every state from reset
  function automatic logic line_ok(input logic [1:0][LINES-1:0] written, input minor_t [1:0] base,
                                   input logic [ENTRIES-1:0] ext_page,
                                   input logic [ENTRIES-1:0][LINE_W-1:0] ext_line,
                                   input ctr_high_t [ENTRIES-1:0] ext_high);
    logic ok;
    logic [1:0] cold;
    ok = 1'b1;
    for (int a = 0; a < ENTRIES; a++) begin
      if (ext_high[a] == '0 && (ext_page[a] != 1'b0 || ext_line[a] != '0)) begin
        ok = 1'b0;
      end
      for (int b = a + 1; b < ENTRIES; b++) begin
        if (ext_high[a] != '0 && ext_high[b] != '0 && ext_page[a] == ext_page[b] &&
            ext_line[a] == ext_line[b]) begin
          ok = 1'b0;
        end
      end
    end
    cold = '0;
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < LINES; i++) begin
        logic named;
        ctr_high_t high;
        named = 1'b0;
        high  = '0;
        for (int j = 0; j < ENTRIES; j++) begin
          if (ext_high[j] != '0 && ext_page[j] == p[0] && ext_line[j] == LINE_W'(i)) begin
            named = 1'b1;
            high  = ext_high[j];
          end
        end
        if (!named && !written[p][i]) begin
          cold[p] = 1'b1;
        end
        if ({1'b0, base[p]} + {1'b0, high, written[p][i]} > (MINOR_W + 1)'(2 ** MINOR_W - 1)) begin
          ok = 1'b0;
        end
      end
    end
    return ok && (&cold);
  endfunction

  logic state_ok;

  assign state_ok = line_ok(written_r, base_r, ext_page_r, ext_line_r, ext_high_r);

  // Watch one line, picked in reset, and the last minor it was given under its page's major
  logic watch_page_r;
  logic [LINE_W-1:0] watch_line_r;
  logic seen_r;
  minor_t last_r;
  logic watch_step;
  logic watch_page_step;

  assign watch_page_step = step && (any_page == watch_page_r);
  assign watch_step = watch_page_step && (any_line == watch_line_r);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_page_r <= any_watch_page;
      watch_line_r <= any_watch_line;
      seen_r <= 1'b0;
      last_r <= '0;
    end else if (watch_step) begin
      seen_r <= 1'b1;
      last_r <= minor_new;
    end else if (watch_page_step && overflow) begin
      seen_r <= 1'b0;
    end
  end

  // Page format before and after
  logic uneven_now;
  logic uneven_nxt;

  always_comb begin
    uneven_now = 1'b0;
    uneven_nxt = 1'b0;
    for (int j = 0; j < ENTRIES; j++) begin
      uneven_now |= ext_high_r[j] != '0 && ext_page_r[j] == any_page;
      uneven_nxt |= ext_high_nxt[j] != '0 && ext_page_nxt[j] == any_page;
    end
  end

  logic watch_fresh;

  assign watch_fresh = !seen_r || overflow || (minor_new > last_r);

  // Checks, each also written as concurrent SVA for the simulator
  always_comb begin
    if (rst_n) begin
      assert (state_ok);
      assert (!seen_r || minors_now[watch_page_r][watch_line_r] == last_r);
      assert (minor == minors_now[any_page][any_line]);
      assert (!(ovf_limit && ovf_full));
      assert (ovf_limit == limit_rule);
      assert (ovf_full == (full_rule && !limit_rule));
      assert (overflow || minor_new == minor + 1'b1);
      assert (overflow || minors_nxt[any_page][any_line] == minor + 1'b1);
      assert (overflow || others_kept);
      assert (!rebase || (others_kept && base_nxt[any_page] == base_r[any_page] + 1'b1));
      assert (!overflow || (minor_new == '0 && page_cleared));
      assert (other_page_kept && other_entries_kept);
      assert (!watch_step || watch_fresh);
      assert (uneven == (!overflow && !uneven_now && uneven_nxt));
      assert (flat == (rebase && uneven_now && !uneven_nxt));
    end
  end

endmodule
