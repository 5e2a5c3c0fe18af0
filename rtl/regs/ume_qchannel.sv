// Q-channel controller

module ume_qchannel
  import ume_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Q-channel
    input  logic i_qreq_n,
    output logic o_qaccept_n,
    output logic o_qdeny,
    output logic o_qreq_n_sync,

    // Engine state
    input  logic i_init_busy,
    input  logic i_locked,
    input  logic i_drained,
    input  logic i_walker_busy,
    output logic o_stop,
    output logic o_busy,
    output logic o_quiesced,
    output logic o_clean_set,

    // Counter cache flush and drop
    output logic o_ctr_flush_valid,
    input  logic i_ctr_flush_ready,
    input  logic i_ctr_flush_done,
    output logic o_ctr_drop_valid,
    input  logic i_ctr_drop_ready,
    input  logic i_ctr_drop_done,

    // Node cache flush through the walker, and drop
    output logic o_node_flush_valid,
    input  logic i_node_flush_ready,
    input  logic i_node_flush_done,
    output logic o_node_drop,
    input  logic i_node_drop_done,

    // MAC cache flush and drop
    output logic o_mac_flush_valid,
    input  logic i_mac_flush_ready,
    input  logic i_mac_flush_done,
    output logic o_mac_drop_valid,
    input  logic i_mac_drop_ready,
    input  logic i_mac_drop_done
);

  typedef enum logic [3:0] {
    Q_RUN,
    Q_DENY,
    Q_DRAIN,
    Q_CTR_FLUSH,
    Q_NODE_FLUSH,
    Q_MAC_FLUSH,
    Q_DROP,
    Q_NODE_DROP,
    Q_STOPPED
  } q_state_e;

  q_state_e state_r;
  q_state_e state_nxt;
  logic qreq_n_sync;
  logic sent_r;
  logic ctr_dropped_r;
  logic mac_dropped_r;
  logic flush_sent;
  logic flush_done;
  logic drop_done;
  logic walker_idle_r;
  logic node_drop_r;

  // Synchronize QREQn
  // The synchronizer runs through both resets so that QACCEPTn can follow
  // QREQn while the engine is held in reset.
  ume_sync_2ff #(
      .RESET_VALUE(1'b1)
  ) u_qreq_sync (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_d    (i_qreq_n),
      .o_q    (qreq_n_sync)
  );

  // Pick the flush step handshakes
  always_comb begin
    flush_sent = 1'b0;
    flush_done = 1'b0;
    case (state_r)
      Q_CTR_FLUSH: begin
        flush_sent = i_ctr_flush_ready;
        flush_done = i_ctr_flush_done;
      end
      Q_NODE_FLUSH: begin
        flush_sent = i_node_flush_ready;
        flush_done = i_node_flush_done;
      end
      Q_MAC_FLUSH: begin
        flush_sent = i_mac_flush_ready;
        flush_done = i_mac_flush_done;
      end
      default: ;
    endcase
  end

  // Register the walker's activity, which the node drop itself raises
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walker_idle_r <= 1'b0;
    end else begin
      walker_idle_r <= !i_walker_busy;
    end
  end

  assign drop_done = (ctr_dropped_r || i_ctr_drop_done) && (mac_dropped_r || i_mac_drop_done);

  // Sequence a quiesce
  // A lock seen at the end of a step skips the remaining write-backs, because
  // a locked engine writes no metadata.
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      Q_RUN: begin
        if (!qreq_n_sync) begin
          state_nxt = i_init_busy ? Q_DENY : Q_DRAIN;
        end
      end
      Q_DENY: begin
        if (qreq_n_sync) begin
          state_nxt = Q_RUN;
        end
      end
      Q_DRAIN: begin
        if (i_drained) begin
          state_nxt = i_locked ? Q_DROP : Q_CTR_FLUSH;
        end
      end
      Q_CTR_FLUSH: begin
        if (sent_r && flush_done) begin
          state_nxt = i_locked ? Q_DROP : Q_NODE_FLUSH;
        end
      end
      Q_NODE_FLUSH: begin
        if (sent_r && flush_done) begin
          state_nxt = i_locked ? Q_DROP : Q_MAC_FLUSH;
        end
      end
      Q_MAC_FLUSH: begin
        if (sent_r && flush_done) begin
          state_nxt = Q_DROP;
        end
      end
      Q_DROP: begin
        if (sent_r && drop_done) begin
          state_nxt = Q_NODE_DROP;
        end
      end
      Q_NODE_DROP: begin
        if (node_drop_r && i_node_drop_done) begin
          state_nxt = Q_STOPPED;
        end
      end
      Q_STOPPED: begin
        if (qreq_n_sync) begin
          state_nxt = Q_RUN;
        end
      end
      default: state_nxt = Q_RUN;
    endcase
  end

  // Leave reset in the state that QREQn asks for
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= qreq_n_sync ? Q_RUN : Q_STOPPED;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Send each command once per step
  logic drop_fire;

  assign drop_fire = (state_r == Q_DROP) && !sent_r && i_ctr_drop_ready && i_mac_drop_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= 1'b0;
      ctr_dropped_r <= 1'b0;
      mac_dropped_r <= 1'b0;
    end else if (state_nxt != state_r) begin
      sent_r <= 1'b0;
      ctr_dropped_r <= 1'b0;
      mac_dropped_r <= 1'b0;
    end else begin
      sent_r <= sent_r || flush_sent || drop_fire;
      ctr_dropped_r <= ctr_dropped_r || i_ctr_drop_done;
      mac_dropped_r <= mac_dropped_r || i_mac_drop_done;
    end
  end

  // Flush and drop commands
  assign o_ctr_flush_valid = (state_r == Q_CTR_FLUSH) && !sent_r;
  assign o_node_flush_valid = (state_r == Q_NODE_FLUSH) && !sent_r;
  assign o_mac_flush_valid = (state_r == Q_MAC_FLUSH) && !sent_r;
  assign o_ctr_drop_valid = drop_fire;
  assign o_mac_drop_valid = drop_fire;
  assign o_node_drop = node_drop_r;

  // Start the node drop once the walker is idle, and hold it until done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_drop_r <= 1'b0;
    end else if ((state_r != Q_NODE_DROP) || i_node_drop_done) begin
      node_drop_r <= 1'b0;
    end else if (walker_idle_r) begin
      node_drop_r <= 1'b1;
    end
  end

  // Set CLEAN with the grant unless the engine locked on the way
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_clean_set <= 1'b0;
    end else begin
      o_clean_set <= (state_r == Q_NODE_DROP) && node_drop_r && i_node_drop_done && !i_locked;
    end
  end

  // Q-channel outputs
  assign o_qaccept_n = (state_r != Q_STOPPED);
  assign o_qdeny = (state_r == Q_DENY);
  assign o_qreq_n_sync = qreq_n_sync;
  assign o_stop = !(state_r inside {Q_RUN, Q_DENY});
  assign o_busy = !(state_r inside {Q_RUN, Q_DENY, Q_STOPPED});
  assign o_quiesced = (state_r == Q_STOPPED);

  // Q-channel handshake rules
  a_no_accept_and_deny :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_qdeny && !o_qaccept_n));
  a_deny_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_qdeny && !qreq_n_sync |=> o_qdeny);
  a_accept_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_qaccept_n && !qreq_n_sync |=> !o_qaccept_n);
  a_flush_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctr_flush_valid && i_ctr_flush_ready |=> !o_ctr_flush_valid);

endmodule
