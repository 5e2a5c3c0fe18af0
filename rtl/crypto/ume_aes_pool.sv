// AES pool

module ume_aes_pool
  import ume_pkg::*;
#(
    parameter int unsigned LANES = AES_LANES,
    parameter int unsigned ROUNDS_PER_STAGE = AES_ROUNDS_PER_STAGE,
    parameter int unsigned SLOT_PERIOD = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Client requests
    input  logic     [AES_CLIENTS-1:0] i_req_valid,
    output logic     [AES_CLIENTS-1:0] o_req_ready,
    input  aes_req_t [AES_CLIENTS-1:0] i_req,

    // Results, one port per lane shared by the clients
    output logic     [AES_CLIENTS-1:0][LANES-1:0] o_rsp_valid,
    input  logic     [AES_CLIENTS-1:0][LANES-1:0] i_rsp_ready,
    output aes_rsp_t [      LANES-1:0]            o_rsp,

    // Key table read, key and round key 1 one cycle after the accepted read
    output logic     o_key_rd_valid,
    input  logic     i_key_rd_ready,
    output key_sel_t o_key_rd_sel,
    input  key_t     i_key,
    input  key_t     i_round_key,

    output logic [LANES-1:0] o_lane_clk_en
);

  localparam int unsigned BLOCKS = BLOCKS_PER_LINE + 1;
  localparam int unsigned CLIENT_W = $clog2(AES_CLIENTS);
  localparam int unsigned COUNTER_W = 3;
  localparam int unsigned TAG_W = CLIENT_W + JOB_W + COUNTER_W;
  localparam int unsigned CTR_FIELD_W = 32;

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [JOB_W-1:0] job;
    logic raw;
    logic [BLOCKS-1:0] pending;
    block_t data;
  } job_t;

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [JOB_W-1:0] job;
    logic [COUNTER_W-1:0] counter;
  } lane_tag_t;

  logic arb_valid;
  logic [AES_CLIENTS-1:0] arb_grant;
  logic [CLIENT_W-1:0] arb_id;
  aes_req_t granted;
  logic take;

  logic fetch_valid_r;
  job_t fetch_r;
  logic held_valid_r;
  job_t held_r;
  key_t held_key_r;
  key_t held_round_key_r;

  logic [BLOCKS-1:0] held_pending;
  logic [BLOCKS-1:0] fetch_pending;
  logic [BLOCKS-1:0] held_taken;
  logic [BLOCKS-1:0] fetch_taken;
  logic [BLOCKS-1:0] held_left;
  logic [BLOCKS-1:0] fetch_left;
  logic held_free;
  logic move;
  logic fetch_free;

  logic [LANES-1:0] lane_in_valid;
  logic [LANES-1:0] lane_in_ready;
  logic [LANES-1:0] lane_from_fetch;
  logic [COUNTER_W-1:0] lane_index[LANES];
  block_t lane_in_block[LANES];
  key_t lane_in_key[LANES];
  key_t lane_in_round_key[LANES];
  lane_tag_t lane_in_tag[LANES];
  logic [LANES-1:0] lane_out_valid;
  logic [LANES-1:0] lane_out_ready;
  block_t lane_out_block[LANES];
  lane_tag_t lane_out_tag[LANES];

  // Arbitrate among clients
  ume_crypto_arb #(
      .CLIENTS    (AES_CLIENTS),
      .SLOT_PERIOD(SLOT_PERIOD)
  ) u_arb (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (i_req_valid),
      .i_take    (take),
      .o_valid   (arb_valid),
      .o_grant   (arb_grant),
      .o_grant_id(arb_id)
  );

  // Select the granted request with the one-hot grant
  always_comb begin
    granted = '0;
    for (int c = 0; c < AES_CLIENTS; c++) begin
      granted = granted | (arb_grant[c] ? i_req[c] : '0);
    end
  end

  // Hand blocks to ready lanes, older job first
  assign held_pending  = held_valid_r ? held_r.pending : '0;
  assign fetch_pending = fetch_valid_r ? fetch_r.pending : '0;

  always_comb begin
    held_taken  = '0;
    fetch_taken = '0;
    for (int l = 0; l < LANES; l++) begin
      logic found;
      found = 1'b0;
      lane_in_valid[l] = 1'b0;
      lane_from_fetch[l] = 1'b0;
      lane_index[l] = '0;
      for (int n = 0; n < BLOCKS; n++) begin
        if (lane_in_ready[l] && !found && held_pending[n] && !held_taken[n]) begin
          found = 1'b1;
          held_taken[n] = 1'b1;
          lane_index[l] = COUNTER_W'(n);
        end
      end
      for (int n = 0; n < BLOCKS; n++) begin
        if (lane_in_ready[l] && !found && fetch_pending[n] && !fetch_taken[n]) begin
          found = 1'b1;
          fetch_taken[n] = 1'b1;
          lane_from_fetch[l] = 1'b1;
          lane_index[l] = COUNTER_W'(n);
        end
      end
      lane_in_valid[l] = found;
    end
  end

  // Build each lane's block, keys and tag
  for (genvar l = 0; l < LANES; l++) begin : g_lane_in
    logic raw;
    block_t data;
    logic [COUNTER_W-1:0] counter;

    assign raw = lane_from_fetch[l] ? fetch_r.raw : held_r.raw;
    assign data = lane_from_fetch[l] ? fetch_r.data : held_r.data;
    assign counter = raw ? '0 : lane_index[l] + 1'b1;
    assign lane_in_key[l] = lane_from_fetch[l] ? i_key : held_key_r;
    assign lane_in_round_key[l] = lane_from_fetch[l] ? i_round_key : held_round_key_r;
    assign lane_in_block[l] = raw ? data : {data[BLOCK_W-1:CTR_FIELD_W], CTR_FIELD_W'(counter)};
    assign lane_in_tag[l] = '{
            client: lane_from_fetch[l] ? fetch_r.client : held_r.client,
            job: lane_from_fetch[l] ? fetch_r.job : held_r.job,
            counter: counter
        };
  end

  // Retire issued blocks and move the fetched job up
  assign held_left = held_pending & ~held_taken;
  assign fetch_left = fetch_pending & ~fetch_taken;
  assign held_free = (held_left == '0);
  assign move = held_free && (fetch_left != '0);
  assign fetch_free = (fetch_left == '0) || move;

  // Read the key of the next job while the fetch slot frees, and take nothing in reset
  assign o_key_rd_valid = fetch_free && arb_valid && i_rst_n;
  assign o_key_rd_sel = granted.key;
  assign take = o_key_rd_valid && i_key_rd_ready;
  assign o_req_ready = take ? arb_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r  <= 1'b0;
      fetch_valid_r <= 1'b0;
    end else begin
      held_valid_r  <= move || !held_free;
      fetch_valid_r <= take || !fetch_free;
    end
  end

  always_ff @(posedge i_clk) begin
    if (move) begin
      held_r <= fetch_r;
      held_r.pending <= fetch_left;
      held_key_r <= i_key;
      held_round_key_r <= i_round_key;
    end else if (!held_free) begin
      held_r.pending <= held_left;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      fetch_r.client <= arb_id;
      fetch_r.job <= granted.job;
      fetch_r.raw <= granted.raw;
      fetch_r.pending <= granted.raw ? BLOCKS'(1) : granted.mask;
      fetch_r.data <= granted.data;
    end else if (!fetch_free) begin
      fetch_r.pending <= fetch_left;
    end
  end

  // Instantiate the lanes
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    ume_aes_lane #(
        .ROUNDS_PER_STAGE(ROUNDS_PER_STAGE),
        .TAG_W           (TAG_W)
    ) u_lane (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_test_en  (i_test_en),
        .i_valid    (lane_in_valid[l]),
        .o_ready    (lane_in_ready[l]),
        .i_block    (lane_in_block[l]),
        .i_key      (lane_in_key[l]),
        .i_round_key(lane_in_round_key[l]),
        .i_tag      (lane_in_tag[l]),
        .o_valid    (lane_out_valid[l]),
        .i_ready    (lane_out_ready[l]),
        .o_block    (lane_out_block[l]),
        .o_tag      (lane_out_tag[l]),
        .o_clk_en   (o_lane_clk_en[l])
    );

    // Steer each result to its client
    logic [AES_CLIENTS-1:0] client_hit;
    logic [AES_CLIENTS-1:0] client_ready;

    for (genvar c = 0; c < AES_CLIENTS; c++) begin : g_hit
      assign client_hit[c]   = (lane_out_tag[l].client == CLIENT_W'(c));
      assign client_ready[c] = i_rsp_ready[c][l];
    end

    assign lane_out_ready[l] = |(client_hit & client_ready);
    assign o_rsp[l] = '{
            job: lane_out_tag[l].job,
            counter: lane_out_tag[l].counter,
            result: lane_out_block[l]
        };

    for (genvar c = 0; c < AES_CLIENTS; c++) begin : g_client
      assign o_rsp_valid[c][l] = lane_out_valid[l] && client_hit[c];
    end
  end

  // Check client handshakes and job contents
  logic [AES_CLIENTS-1:0] req_stall;
  assign req_stall = i_req_valid & ~o_req_ready;

  for (genvar c = 0; c < AES_CLIENTS; c++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req_stall[c] |=> i_req_valid[c]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req_stall[c] |=> $stable(i_req[c]));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_req_valid[c] && !i_req[c].raw |-> i_req[c].mask != '0);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_req_ready));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lane_in_valid & ~lane_in_ready) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (held_taken & ~held_pending) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fetch_taken & ~fetch_pending) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_valid_r |-> held_r.pending != '0);

  // Cover every lane taking a block in one cycle
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &lane_in_valid);

endmodule
