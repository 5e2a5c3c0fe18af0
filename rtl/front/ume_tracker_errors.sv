// Tracker error reports

module ume_tracker_errors
  import ume_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Failures found this cycle
    input logic       i_tag_fail,
    input line_addr_t i_tag_fail_addr,
    input logic       i_dn_fatal,
    input line_addr_t i_dn_fatal_addr,
    input logic       i_mac_fatal,
    input line_addr_t i_mac_fatal_addr,

    // Report to the error log
    output logic     o_err_valid,
    output err_evt_t o_err
);

  logic err_valid_r;
  err_evt_t err_r;
  logic dn_fatal_r;
  line_addr_t dn_fatal_addr_r;
  logic mac_fatal_r;
  line_addr_t mac_fatal_addr_r;

  // Register the downstream failures first, because they come late in the
  // cycle from the response steering. Their report is one cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dn_fatal_r  <= 1'b0;
      mac_fatal_r <= 1'b0;
    end else begin
      dn_fatal_r  <= i_dn_fatal;
      mac_fatal_r <= i_mac_fatal;
    end
  end

  always_ff @(posedge i_clk) begin
    dn_fatal_addr_r  <= i_dn_fatal_addr;
    mac_fatal_addr_r <= i_mac_fatal_addr;
  end

  // Report every failure in the cycle it reaches this point. Failures that
  // meet here form one report, as several events in one cycle do at the
  // log, which keeps at most one of them. A report is never deferred, so a
  // later failure cannot overwrite one still waiting.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= i_tag_fail || dn_fatal_r || mac_fatal_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tag_fail) begin
      err_r.cause <= CAUSE_DATA_TAG;
      err_r.level <= '0;
      err_r.addr  <= {i_tag_fail_addr, {LINE_OFS_W{1'b0}}};
    end else if (dn_fatal_r) begin
      err_r.cause <= CAUSE_DN_FATAL;
      err_r.level <= '0;
      err_r.addr  <= {dn_fatal_addr_r, {LINE_OFS_W{1'b0}}};
    end else if (mac_fatal_r) begin
      err_r.cause <= CAUSE_DN_FATAL;
      err_r.level <= '0;
      err_r.addr  <= {mac_fatal_addr_r, {LINE_OFS_W{1'b0}}};
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

`ifndef SYNTHESIS
  // Every report has a cause in the cycle before
  a_report_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid |-> $past(i_tag_fail || dn_fatal_r || mac_fatal_r));

  // Every failure is reported in the next cycle
  a_failure_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_tag_fail || dn_fatal_r || mac_fatal_r) |=> o_err_valid);
`endif

endmodule
