// Counter update testbench

module tb_ctr_update;
  import ume_pkg::*;

  localparam int unsigned LINE_W = LINE_IN_PAGE_W;
  localparam int unsigned EXT_BITS = CTR_EXT_ENTRIES * CTR_EXT_W;
  localparam int unsigned MAX_ERRORS = 20;

  // Counter line state as the case file packs it
  typedef struct {
    logic [1:0][LINES_PER_PAGE-1:0] written;
    minor_t [1:0] base;
    logic [EXT_BITS-1:0] ext;
  } state_t;

  logic [1:0][LINES_PER_PAGE-1:0] in_written;
  minor_t [1:0] in_base;
  logic [CTR_EXT_ENTRIES-1:0] in_ext_page;
  logic [CTR_EXT_ENTRIES-1:0][LINE_W-1:0] in_ext_line;
  ctr_high_t [CTR_EXT_ENTRIES-1:0] in_ext_high;
  logic in_valid = 1'b0;
  logic in_page;
  logic [LINE_W-1:0] in_line;

  minor_t out_minor;
  minor_t out_minor_new;
  logic out_ovf_limit;
  logic out_ovf_full;
  logic out_rebase;
  logic out_uneven;
  logic out_flat;
  logic [1:0][LINES_PER_PAGE-1:0] out_written;
  minor_t [1:0] out_base;
  logic [CTR_EXT_ENTRIES-1:0] out_ext_page;
  logic [CTR_EXT_ENTRIES-1:0][LINE_W-1:0] out_ext_line;
  ctr_high_t [CTR_EXT_ENTRIES-1:0] out_ext_high;

  ume_ctr_update u_dut (
      .i_written  (in_written),
      .i_base     (in_base),
      .i_ext_page (in_ext_page),
      .i_ext_line (in_ext_line),
      .i_ext_high (in_ext_high),
      .i_valid    (in_valid),
      .i_page     (in_page),
      .i_line     (in_line),
      .o_minor    (out_minor),
      .o_minor_new(out_minor_new),
      .o_ovf_limit(out_ovf_limit),
      .o_ovf_full (out_ovf_full),
      .o_rebase   (out_rebase),
      .o_uneven   (out_uneven),
      .o_flat     (out_flat),
      .o_written  (out_written),
      .o_base     (out_base),
      .o_ext_page (out_ext_page),
      .o_ext_line (out_ext_line),
      .o_ext_high (out_ext_high)
  );

  int errors = 0;
  int steps = 0;

  // Drive the state inputs
  task automatic apply(input state_t state);
    in_valid = 1'b1;
    in_written = state.written;
    in_base = state.base;
    for (int j = 0; j < CTR_EXT_ENTRIES; j++) begin
      in_ext_high[j] = state.ext[CTR_EXT_W*j+:CTR_HIGH_W];
      in_ext_line[j] = state.ext[CTR_EXT_W*j+CTR_HIGH_W+:LINE_W];
      in_ext_page[j] = state.ext[CTR_EXT_W*j+CTR_HIGH_W+LINE_W];
    end
  endtask

  // Read the state outputs back in the file's packing
  function automatic state_t result();
    state_t state;
    state.written = out_written;
    state.base = out_base;
    state.ext = '0;
    for (int j = 0; j < CTR_EXT_ENTRIES; j++) begin
      state.ext[CTR_EXT_W*j+:CTR_EXT_W] = {out_ext_page[j], out_ext_line[j], out_ext_high[j]};
    end
    return state;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $error("step %0d (page %0d line %0d): %s", steps, in_page, in_line, what);
    end
  endtask

  task automatic check_state(input string name, input state_t seen, input state_t expected);
    for (int p = 0; p < 2; p++) begin
      if (seen.written[p] !== expected.written[p]) begin
        fail($sformatf(
             "%s written[%0d] %h, expected %h", name, p, seen.written[p], expected.written[p]));
      end
      if (seen.base[p] !== expected.base[p]) begin
        fail($sformatf("%s base[%0d] %0d, expected %0d", name, p, seen.base[p], expected.base[p]));
      end
    end
    if (seen.ext !== expected.ext) begin
      fail($sformatf("%s extension %h, expected %h", name, seen.ext, expected.ext));
    end
  endtask

  // Apply every step of the case file and compare every output
  initial begin
    int file;
    int code;
    int total;
    int sequences;
    int seq;
    int last_seq;
    int chain;
    int page;
    int line;
    int minor;
    int minor_new;
    int flags;
    string comment;
    state_t given;
    state_t expected;
    state_t carried;
    logic [LINES_PER_PAGE-1:0] written_low;
    logic [LINES_PER_PAGE-1:0] written_high;
    minor_t base_low;
    minor_t base_high;
    logic [EXT_BITS-1:0] ext;

    file = $fopen("dv/tests/cases/ctr_update.hex", "r");
    if (file == 0) begin
      $display("TEST FAILED: dv/tests/cases/ctr_update.hex not found");
      $finish;
    end
    void'($fgets(comment, file));
    code = $fscanf(file, "%h %h", total, sequences);
    if (code != 2) begin
      $display("TEST FAILED: no step count in the case file");
      $finish;
    end
    $display("tb_ctr_update: %0d steps in %0d sequences", total, sequences);

    last_seq = 0;
    carried  = '{default: '0};
    forever begin
      code = $fscanf(file, "%h %h %h %h", seq, chain, page, line);
      if (code <= 0) break;
      if (code != 4) begin
        fail("unparsed step");
        break;
      end
      if (chain == 0) begin
        code = $fscanf(file, "%h %h %h %h %h", written_low, written_high, base_low, base_high, ext);
        if (code != 5) begin
          fail("unparsed state");
          break;
        end
        given = '{written: {written_high, written_low}, base: {base_high, base_low}, ext: ext};
      end else begin
        given = carried;
      end
      code = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h",
          minor,
          minor_new,
          flags,
          written_low,
          written_high,
          base_low,
          base_high,
          ext
      );
      if (code != 8) begin
        fail("unparsed result");
        break;
      end
      expected = '{written: {written_high, written_low}, base: {base_high, base_low}, ext: ext};

      if (seq != last_seq) begin
        if (last_seq != 0) begin
          $display("tb_ctr_update: sequence %0d done, %0d steps, %0d errors", last_seq, steps,
                   errors);
        end
        if (chain != 0) fail("sequence starts with a chained step");
        last_seq = seq;
      end

      // Chained steps run on the state the design gave one step earlier
      apply(given);
      in_page = page[0];
      in_line = LINE_W'(line);
      #1;
      steps++;

      if (out_minor !== minor_t'(minor)) begin
        fail($sformatf("minor %0d, expected %0d", out_minor, minor));
      end
      if (out_minor_new !== minor_t'(minor_new)) begin
        fail($sformatf("new minor %0d, expected %0d", out_minor_new, minor_new));
      end
      if ({out_flat, out_uneven, out_rebase, out_ovf_full, out_ovf_limit} !== 5'(flags)) begin
        fail($sformatf(
             "flat, uneven, rebase, full, limit %b, expected %b",
             {
               out_flat, out_uneven, out_rebase, out_ovf_full, out_ovf_limit
             },
             5'(flags)
             ));
      end
      check_state("state", result(), expected);
      carried = result();
      #1;
    end
    $fclose(file);
    $display("tb_ctr_update: sequence %0d done, %0d steps, %0d errors", last_seq, steps, errors);

    if (steps != total) fail($sformatf("%0d steps read, %0d expected", steps, total));
    if (last_seq != sequences)
      fail($sformatf("%0d sequences read, %0d expected", last_seq, sequences));
    if (errors == 0) $display("TEST PASSED: %0d steps", steps);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
