// Counter update property testbench

module tb_rebase_props;
  import ume_pkg::*;

  localparam int unsigned STEPS = 60000;

  logic clk = 1'b0;

  always #1 clk = !clk;

  // Small and full-size counter lines, each under its own random steps
  logic small_rst_n = 1'b0;
  logic small_step = 1'b0;
  logic small_page = 1'b0;
  logic [1:0] small_line = '0;
  logic full_rst_n = 1'b0;
  logic full_step = 1'b0;
  logic full_page = 1'b0;
  logic [LINE_IN_PAGE_W-1:0] full_line = '0;
  logic [2:0][LINE_IN_PAGE_W-1:0] watch = '0;

  rebase_formal #(
      .LINES  (4),
      .ENTRIES(2)
  ) u_small (
      .clk           (clk),
      .any_rst_n     (small_rst_n),
      .any_step      (small_step),
      .any_page      (small_page),
      .any_line      (small_line),
      .any_watch_page(watch[0][0]),
      .any_watch_line(watch[1][1:0])
  );

  rebase_formal #(
      .LINES  (LINES_PER_PAGE),
      .ENTRIES(CTR_EXT_ENTRIES)
  ) u_full (
      .clk           (clk),
      .any_rst_n     (full_rst_n),
      .any_step      (full_step),
      .any_page      (full_page),
      .any_line      (full_line),
      .any_watch_page(watch[0][1]),
      .any_watch_line(watch[2])
  );

  // Outcomes seen, per size
  typedef struct {
    int unsigned steps;
    int unsigned rebases;
    int unsigned limits;
    int unsigned fulls;
    int unsigned unevens;
    int unsigned flats;
    int unsigned watched;
  } tally_t;

  tally_t small_tally = '{default: 0};
  tally_t full_tally = '{default: 0};

  always @(posedge clk) begin
    if (u_small.step) begin
      small_tally.steps++;
      small_tally.rebases += u_small.rebase;
      small_tally.limits += u_small.ovf_limit;
      small_tally.fulls += u_small.ovf_full;
      small_tally.unevens += u_small.uneven;
      small_tally.flats += u_small.flat;
      small_tally.watched += u_small.watch_step && u_small.seen_r;
    end
    if (u_full.step) begin
      full_tally.steps++;
      full_tally.rebases += u_full.rebase;
      full_tally.limits += u_full.ovf_limit;
      full_tally.fulls += u_full.ovf_full;
      full_tally.unevens += u_full.uneven;
      full_tally.flats += u_full.flat;
      full_tally.watched += u_full.watch_step && u_full.seen_r;
    end
  end

  // Pick the next line of a page: a pass, a hot set or any line
  int unsigned mode = 0;
  int unsigned left = 0;
  int unsigned pass_line = 0;
  logic [15:0][LINE_IN_PAGE_W-1:0] hot;
  int unsigned hot_count = 1;

  task automatic next_mode();
    mode = $urandom_range(3);
    left = (mode == 0) ? LINES_PER_PAGE : $urandom_range(300, 20);
    pass_line = 0;
    hot_count = $urandom_range(16, 1);
    for (int h = 0; h < 16; h++) hot[h] = LINE_IN_PAGE_W'($urandom());
    full_page = 1'($urandom());
  endtask

  function automatic logic [LINE_IN_PAGE_W-1:0] pick_line();
    case (mode)
      0: return LINE_IN_PAGE_W'(pass_line);
      1: return hot[0];
      2: return hot[$urandom_range(hot_count-1)];
      default: return LINE_IN_PAGE_W'($urandom());
    endcase
  endfunction

  function automatic string show(input tally_t tally);
    return $sformatf(
        {
          "%0d steps, %0d rebases, %0d limit and %0d full overflows, %0d uneven, ",
          "%0d flat, %0d repeat steps of the watched line"
        },
        tally.steps,
        tally.rebases,
        tally.limits,
        tally.fulls,
        tally.unevens,
        tally.flats,
        tally.watched
    );
  endfunction

  int   errors = 0;
  logic small_hold = 1'b0;

  initial begin
    $display("tb_rebase_props: %0d random cycles at 4 lines and 2 entries, and at full size",
             STEPS);
    watch = {$urandom(), $urandom()};
    repeat (3) @(negedge clk);
    small_rst_n = 1'b1;
    full_rst_n  = 1'b1;
    next_mode();
    for (int n = 0; n < STEPS; n++) begin
      @(negedge clk);

      // Reset now and then, with a new line under watch
      small_rst_n = ($urandom_range(4000) != 0);
      full_rst_n  = ($urandom_range(20000) != 0);
      if (!small_rst_n || !full_rst_n) watch = {$urandom(), $urandom()};

      small_step = ($urandom_range(9) != 0);
      small_page = ($urandom_range(3) == 0) ? 1'($urandom()) : small_page;
      if (n % 600 == 0) small_hold = ($urandom_range(1) == 0);
      small_line = (!small_hold && $urandom_range(2) == 0) ? 2'($urandom()) : small_line;

      full_step  = ($urandom_range(19) != 0);
      full_line  = pick_line();
      if (full_step) begin
        pass_line++;
        if (--left == 0) next_mode();
      end
      if (n % 10000 == 9999) begin
        $display("tb_rebase_props: small: %s", show(small_tally));
        $display("tb_rebase_props: full: %s", show(full_tally));
      end
    end
    @(negedge clk);

    errors = u_small.u_props.failures + u_full.u_props.failures;
    $display("tb_rebase_props: small: %s", show(small_tally));
    $display("tb_rebase_props: full: %s", show(full_tally));
    if (small_tally.rebases == 0 || small_tally.limits == 0 || small_tally.fulls == 0 ||
        small_tally.unevens == 0 || small_tally.flats == 0 || small_tally.watched == 0 ||
        full_tally.rebases == 0 || full_tally.limits == 0 || full_tally.fulls == 0 ||
        full_tally.unevens == 0 || full_tally.flats == 0 || full_tally.watched == 0) begin
      errors++;
      $error("tb_rebase_props: an outcome was never reached");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
