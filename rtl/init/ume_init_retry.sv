// Initialization write retry buffer

module ume_init_retry
  import ume_pkg::*;
#(
    parameter  int unsigned SLOTS   = 8,
    parameter  int unsigned RETRIES = DN_RETRIES,
    localparam int unsigned SLOT_W  = $clog2(SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stop,

    // Writes from the engine
    input  logic    i_req_valid,
    output logic    o_req_ready,
    input  dn_req_t i_req,

    // Downstream master
    output logic    o_dn_req_valid,
    input  logic    i_dn_req_ready,
    output dn_req_t o_dn_req,
    input  logic    i_dn_rsp_valid,
    input  dn_rsp_t i_dn_rsp,

    // Status and error report
    output logic     o_idle,
    output logic     o_fatal,
    output logic     o_err_valid,
    output err_evt_t o_err
);

  localparam int unsigned TRY_W = $clog2(RETRIES + 1);

  typedef struct packed {
    line_t data;
    logic [LINE_BYTES-1:0] strb;
  } payload_t;

  logic [SLOTS-1:0] free_r;
  logic [SLOTS-1:0] pending_r;
  logic [SLOTS-1:0][TRY_W-1:0] tries_r;
  dn_class_e [SLOTS-1:0] cls_r;
  line_addr_t [SLOTS-1:0] line_r;
  logic unused_rsp;

  assign unused_rsp = ^{i_dn_rsp.beat, i_dn_rsp.data, i_dn_rsp.tag[JOB_W-1:SLOT_W]};

  function automatic logic [SLOT_W-1:0] first_set(input logic [SLOTS-1:0] bits);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = SLOT_W'(i);
      end
    end
    return index;
  endfunction

  // Output stage
  // The port is driven from flops. A request in the stage waits there until
  // taken, and a retry read back from the buffer goes ahead of new writes.
  // A stop swallows new writes, which have not been shown on the port yet.
  logic out_valid_r;
  dn_req_t out_req_r;
  logic stage_load;
  logic retry_first;
  logic [SLOT_W-1:0] new_slot;
  logic new_fire;
  logic retry_fire;
  logic retry_valid_r;
  logic [SLOT_W-1:0] retry_slot_r;

  assign stage_load = !out_valid_r || i_dn_req_ready;
  assign retry_first = retry_valid_r && !i_stop;
  assign new_slot = first_set(free_r);
  assign o_req_ready = i_stop || (stage_load && !retry_first && (|free_r));
  assign new_fire = i_req_valid && o_req_ready && !i_stop;
  assign retry_fire = stage_load && retry_first;
  assign o_dn_req_valid = out_valid_r;
  assign o_dn_req = out_req_r;

  // Payloads, read back only for a retry
  // The RAM output holds until the next read, which waits until the retry
  // has moved into the output stage.
  payload_t ram_wdata;
  payload_t ram_rdata;
  logic retry_read;
  logic [SLOT_W-1:0] retry_pick;

  assign ram_wdata.data = i_req.data;
  assign ram_wdata.strb = i_req.strb;
  assign retry_pick = first_set(pending_r);
  assign retry_read = (|pending_r) && !retry_valid_r && !i_stop;

  ume_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH($bits(payload_t))
  ) u_payload (
      .i_clk  (i_clk),
      .i_we   (new_fire),
      .i_waddr(new_slot),
      .i_wdata(ram_wdata),
      .i_re   (retry_read),
      .i_raddr(retry_pick),
      .o_rdata(ram_rdata)
  );

  // Load the stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (stage_load) begin
      out_valid_r <= retry_fire || new_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (retry_fire) begin
      out_req_r.cls <= cls_r[retry_slot_r];
      out_req_r.tag <= JOB_W'(retry_slot_r);
      out_req_r.line_addr <= line_r[retry_slot_r];
      out_req_r.data <= ram_rdata.data;
      out_req_r.strb <= ram_rdata.strb;
    end else if (new_fire) begin
      out_req_r <= i_req;
      out_req_r.tag <= JOB_W'(new_slot);
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_fire) begin
      cls_r[new_slot]  <= i_req.cls;
      line_r[new_slot] <= i_req.line_addr;
    end
  end

  // Responses
  logic [SLOT_W-1:0] rsp_slot;
  logic rsp_error;
  logic retry_now;

  assign rsp_slot  = SLOT_W'(i_dn_rsp.tag);
  assign rsp_error = i_dn_rsp_valid && (i_dn_rsp.resp != RESP_OKAY);
  assign retry_now = rsp_error && !i_stop && (tries_r[rsp_slot] != TRY_W'(RETRIES));
  assign o_fatal   = rsp_error && !i_stop && (tries_r[rsp_slot] == TRY_W'(RETRIES));

  // Slot state
  // A stop drops every retry that has not reached the output stage yet,
  // because a locked engine gets no new writes downstream.
  logic [SLOTS-1:0] free_nxt;
  logic [SLOTS-1:0] pending_nxt;
  logic retry_drop;

  assign retry_drop = i_stop && retry_valid_r;

  always_comb begin
    free_nxt = free_r;
    pending_nxt = pending_r;
    if (new_fire) begin
      free_nxt[new_slot] = 1'b0;
    end
    if (retry_read) begin
      pending_nxt[retry_pick] = 1'b0;
    end
    if (retry_now) begin
      pending_nxt[rsp_slot] = 1'b1;
    end else if (i_dn_rsp_valid) begin
      free_nxt[rsp_slot] = 1'b1;
    end
    if (retry_drop) begin
      free_nxt[retry_slot_r] = 1'b1;
    end
    if (i_stop) begin
      free_nxt = free_nxt | pending_nxt;
      pending_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
      pending_r <= '0;
      retry_valid_r <= 1'b0;
      retry_slot_r <= '0;
    end else begin
      free_r <= free_nxt;
      pending_r <= pending_nxt;
      if (retry_read) begin
        retry_valid_r <= 1'b1;
        retry_slot_r  <= retry_pick;
      end else if (retry_fire || retry_drop) begin
        retry_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_fire) begin
      tries_r[new_slot] <= '0;
    end
    if (retry_now) begin
      tries_r[rsp_slot] <= tries_r[rsp_slot] + 1'b1;
    end
  end

  assign o_idle = (&free_r) && !retry_valid_r;

  // Report the line that ran out of retries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid <= 1'b0;
    end else begin
      o_err_valid <= o_fatal;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_fatal) begin
      o_err <= '{cause: CAUSE_DN_FATAL, level: '0, addr: {line_r[rsp_slot], {LINE_OFS_W{1'b0}}}};
    end
  end

  // Port handshake and slot bookkeeping
  a_port_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dn_req_valid && !i_dn_req_ready |=> o_dn_req_valid && $stable(
      o_dn_req
  ));
  a_rsp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dn_rsp_valid |-> i_dn_rsp.write && !free_r[rsp_slot] && !pending_r[rsp_slot]);
  a_out_slot_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r |-> !free_r[SLOT_W'(out_req_r.tag)]);
  a_new_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_fire |-> free_r[new_slot]);
  a_retry_slot_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retry_valid_r |-> !free_r[retry_slot_r] && !pending_r[retry_slot_r]);

endmodule
