// Counter update proof properties for simulation

module rebase_formal_props
  import ume_pkg::*;
#(
    parameter  int unsigned LINES   = 4,
    parameter  int unsigned ENTRIES = 2,
    localparam int unsigned LINE_W  = $clog2(LINES)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        any_page,
    input logic   [LINE_W-1:0]                         any_line,
    input logic   [       1:0][LINES-1:0][MINOR_W-1:0] minors_now,
    input logic   [       1:0][LINES-1:0][MINOR_W-1:0] minors_nxt,
    input minor_t [       1:0]                         base_r,
    input minor_t [       1:0]                         base_nxt,
    input minor_t                                      minor,
    input minor_t                                      minor_new,
    input logic                                        ovf_limit,
    input logic                                        ovf_full,
    input logic                                        overflow,
    input logic                                        rebase,
    input logic                                        uneven,
    input logic                                        flat,
    input logic                                        limit_rule,
    input logic                                        full_rule,
    input logic                                        others_kept,
    input logic                                        other_page_kept,
    input logic                                        other_entries_kept,
    input logic                                        page_cleared,
    input logic                                        state_ok,
    input logic                                        uneven_now,
    input logic                                        uneven_nxt,
    input logic                                        watch_page_r,
    input logic   [LINE_W-1:0]                         watch_line_r,
    input logic                                        seen_r,
    input minor_t                                      last_r,
    input logic                                        watch_step,
    input logic                                        watch_fresh
);

  int unsigned failures = 0;

  // Rules of the counter line in every state
  a_state_ok :
  assert property (@(posedge clk) disable iff (!rst_n) state_ok)
  else begin
    failures++;
    $error("ctr_update props: counter line breaks its rules");
  end

  a_watch_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen_r |-> minors_now[watch_page_r][watch_line_r] == last_r)
  else begin
    failures++;
    $error("ctr_update props: watched minor moved without a step of its own");
  end

  // Overflow exactly in the two causes, limit first
  a_minor :
  assert property (@(posedge clk) disable iff (!rst_n) minor == minors_now[any_page][any_line])
  else begin
    failures++;
    $error("ctr_update props: minor of the stepped line decoded wrongly");
  end

  a_causes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(ovf_limit && ovf_full))
  else begin
    failures++;
    $error("ctr_update props: both overflow causes");
  end

  a_limit_cause :
  assert property (@(posedge clk) disable iff (!rst_n) ovf_limit == limit_rule)
  else begin
    failures++;
    $error("ctr_update props: minor-limit cause wrong");
  end

  a_full_cause :
  assert property (@(posedge clk) disable iff (!rst_n) ovf_full == (full_rule && !limit_rule))
  else begin
    failures++;
    $error("ctr_update props: entries-full cause wrong");
  end

  // A step raises its own minor by one and no other
  a_step_new :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow |-> minor_new == minor + 1'b1)
  else begin
    failures++;
    $error("ctr_update props: new minor is not the minor plus one");
  end

  a_step_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      !overflow |-> minors_nxt[any_page][any_line] == minor + 1'b1)
  else begin
    failures++;
    $error("ctr_update props: stepped line does not decode to the new minor");
  end

  a_step_others :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow |-> others_kept)
  else begin
    failures++;
    $error("ctr_update props: a step moved another minor");
  end

  a_rebase_keeps :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebase |-> others_kept && base_nxt[any_page] == base_r[any_page] + 1'b1)
  else begin
    failures++;
    $error("ctr_update props: rebase moved a minor or the base wrongly");
  end

  // An overflow clears its own page and nothing else
  a_overflow_clears :
  assert property (@(posedge clk) disable iff (!rst_n) overflow |-> minor_new == '0 && page_cleared)
  else begin
    failures++;
    $error("ctr_update props: overflow left state on its page");
  end

  a_other_page :
  assert property (@(posedge clk) disable iff (!rst_n) other_page_kept && other_entries_kept)
  else begin
    failures++;
    $error("ctr_update props: the other page changed");
  end

  // No two increments of the watched line give one minor under one major
  a_watch_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) watch_step |-> watch_fresh)
  else begin
    failures++;
    $error("ctr_update props: a minor was given twice under one major");
  end

  // Format changes of the page
  a_uneven :
  assert property (@(posedge clk) disable iff (!rst_n)
      uneven == (!overflow && !uneven_now && uneven_nxt))
  else begin
    failures++;
    $error("ctr_update props: uneven flag wrong");
  end

  a_flat :
  assert property (@(posedge clk) disable iff (!rst_n)
      flat == (rebase && uneven_now && !uneven_nxt))
  else begin
    failures++;
    $error("ctr_update props: flat flag wrong");
  end

endmodule

bind rebase_formal rebase_formal_props #(
    .LINES  (LINES),
    .ENTRIES(ENTRIES)
) u_props (.*);
