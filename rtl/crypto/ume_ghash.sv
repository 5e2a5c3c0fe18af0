// GHASH unit

module ume_ghash
  import ume_pkg::*;
#(
    parameter  int unsigned SLOT_PERIOD  = 8,
    localparam int unsigned POW_OPERANDS = 4,
    localparam int unsigned POW_RESULTS  = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Client requests
    input  logic    [GH_CLIENTS-1:0] i_req_valid,
    output logic    [GH_CLIENTS-1:0] o_req_ready,
    input  gh_req_t [GH_CLIENTS-1:0] i_req,

    // Client responses
    output logic    [GH_CLIENTS-1:0] o_rsp_valid,
    input  logic    [GH_CLIENTS-1:0] i_rsp_ready,
    output gh_rsp_t                  o_rsp,

    // Power passes for the key table, operands {b1, a1, b0, a0} give {a1*b1, a0*b0}
    input  logic                      i_pow_valid,
    output logic                      o_pow_ready,
    input  block_t [POW_OPERANDS-1:0] i_pow_operand,
    output logic                      o_pow_rsp_valid,
    input  logic                      i_pow_rsp_ready,
    output block_t [ POW_RESULTS-1:0] o_pow_result,

    // Key table read, entry k holds H^(k+1) one cycle after the accepted read
    output logic                      o_key_rd_valid,
    input  logic                      i_key_rd_ready,
    output key_sel_t                  o_key_rd_sel,
    input  block_t   [NUM_POWERS-1:0] i_powers,

    output logic o_clk_en
);

  localparam int unsigned PORTS = GH_CLIENTS + 1;
  localparam int unsigned PORT_W = $clog2(PORTS);
  localparam logic [PORT_W-1:0] POW_PORT = PORT_W'(GH_CLIENTS);
  localparam int unsigned PRODUCT_W = 2 * BLOCK_W - 1;
  localparam int unsigned MULTIPLIERS = NUM_POWERS;
  localparam block_t LEN_LINE = {64'd0, 64'd512};
  localparam block_t LEN_NODE = {64'd512, 64'd0};

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [JOB_W-1:0] job;
    block_t hash;
    block_t second;
  } result_t;

  logic gclk;
  logic advance;
  logic push;
  logic buf_full;
  logic buf_valid;
  result_t buf_data;

  logic arb_valid;
  logic [PORTS-1:0] arb_grant;
  logic [PORT_W-1:0] arb_id;
  logic grant_power;
  logic take;
  gh_req_t granted;

  logic s0_valid_r;
  logic [PORT_W-1:0] s0_port_r;
  logic [JOB_W-1:0] s0_job_r;
  gh_mode_e s0_mode_r;
  line_t s0_data_r;
  block_t mul_a[MULTIPLIERS];
  block_t mul_b[MULTIPLIERS];
  logic [PRODUCT_W-1:0] product[MULTIPLIERS];

  logic s1_valid_r;
  logic [PORT_W-1:0] s1_port_r;
  logic [JOB_W-1:0] s1_job_r;
  logic [PRODUCT_W-1:0] s1_product_r[MULTIPLIERS];
  logic [PRODUCT_W-1:0] fold;
  logic [PRODUCT_W-1:0] reduce_in;
  block_t hash;
  block_t second;

  // Gate the unit clock when idle
  assign o_clk_en = !i_rst_n || (|i_req_valid) || i_pow_valid || s0_valid_r || s1_valid_r
      || buf_valid;

  ume_clock_gate u_clock_gate (
      .i_clk    (i_clk),
      .i_en     (o_clk_en),
      .i_test_en(i_test_en),
      .o_gclk   (gclk)
  );

  // Hold both stages while the result buffer is full
  assign advance = !(buf_full && s1_valid_r);
  assign push = advance && s1_valid_r;

  // Arbitrate among clients and the power port
  ume_crypto_arb #(
      .CLIENTS    (PORTS),
      .SLOT_PERIOD(SLOT_PERIOD)
  ) u_arb (
      .i_clk     (gclk),
      .i_rst_n   (i_rst_n),
      .i_request ({i_pow_valid, i_req_valid}),
      .i_take    (take),
      .o_valid   (arb_valid),
      .o_grant   (arb_grant),
      .o_grant_id(arb_id)
  );

  assign grant_power = (arb_id == POW_PORT);
  assign granted = grant_power ? '0 : i_req[arb_id[PORT_W-2:0]];

  // Read the powers with the grant, a power pass needs none, and take nothing in reset
  assign o_key_rd_valid = advance && arb_valid && !grant_power && i_rst_n;
  assign o_key_rd_sel = granted.key;
  assign take = advance && arb_valid && (grant_power || i_key_rd_ready) && i_rst_n;
  assign o_req_ready = take ? arb_grant[GH_CLIENTS-1:0] : '0;
  assign o_pow_ready = take && arb_grant[POW_PORT];

  // Stage 0 holds the request, the powers arrive beside it
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else if (advance) begin
      s0_valid_r <= take;
    end
  end

  always_ff @(posedge gclk) begin
    if (take) begin
      s0_port_r <= arb_id;
      s0_job_r  <= granted.job;
      s0_mode_r <= granted.mode;
      s0_data_r <= grant_power ? line_t'(i_pow_operand) : granted.data;
    end
  end

  // Pair blocks with powers, B1 with H^5 down to L with H
  always_comb begin
    for (int m = 0; m < BLOCKS_PER_LINE; m++) begin
      mul_a[m] = line_block(s0_data_r, m);
      mul_b[m] = i_powers[NUM_POWERS-1-m];
    end
    mul_a[BLOCKS_PER_LINE] = (s0_mode_r == GH_MODE_NODE) ? LEN_NODE : LEN_LINE;
    mul_b[BLOCKS_PER_LINE] = i_powers[0];
    if (s0_port_r == POW_PORT) begin
      mul_a[0] = s0_data_r[0+:BLOCK_W];
      mul_b[0] = s0_data_r[BLOCK_W+:BLOCK_W];
      mul_a[1] = s0_data_r[2*BLOCK_W+:BLOCK_W];
      mul_b[1] = s0_data_r[3*BLOCK_W+:BLOCK_W];
    end
  end

  for (genvar m = 0; m < MULTIPLIERS; m++) begin : g_mul
    ume_gf128_mul u_mul (
        .i_a      (mul_a[m]),
        .i_b      (mul_b[m]),
        .o_product(product[m])
    );
  end

  // Stage 1 holds the unreduced products
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (advance) begin
      s1_valid_r <= s0_valid_r;
    end
  end

  always_ff @(posedge gclk) begin
    if (advance && s0_valid_r) begin
      s1_port_r <= s0_port_r;
      s1_job_r  <= s0_job_r;
      for (int m = 0; m < MULTIPLIERS; m++) begin
        s1_product_r[m] <= product[m];
      end
    end
  end

  // Fold and reduce once, a power pass reduces two products apart
  always_comb begin
    fold = '0;
    for (int m = 0; m < MULTIPLIERS; m++) begin
      fold = fold ^ s1_product_r[m];
    end
  end

  assign reduce_in = (s1_port_r == POW_PORT) ? s1_product_r[0] : fold;

  ume_gf128_reduce u_reduce_hash (
      .i_product(reduce_in),
      .o_block  (hash)
  );

  ume_gf128_reduce u_reduce_second (
      .i_product(s1_product_r[1]),
      .o_block  (second)
  );

  ume_crypto_out_buf #(
      .WIDTH($bits(result_t))
  ) u_out_buf (
      .i_clk(gclk),
      .i_rst_n(i_rst_n),
      .i_push(push),
      .i_data({s1_port_r, s1_job_r, hash, second}),
      .o_full(buf_full),
      .o_valid(buf_valid),
      .i_ready(buf_data.port == POW_PORT ? i_pow_rsp_ready : i_rsp_ready[buf_data.port[PORT_W-2:0]]),
      .o_data(buf_data)
  );

  // Steer the result to its requester
  for (genvar c = 0; c < GH_CLIENTS; c++) begin : g_rsp
    assign o_rsp_valid[c] = buf_valid && (buf_data.port == PORT_W'(c));
  end

  assign o_rsp = '{job: buf_data.job, hash: buf_data.hash};
  assign o_pow_rsp_valid = buf_valid && (buf_data.port == POW_PORT);
  assign o_pow_result = {buf_data.second, buf_data.hash};

  // Check handshakes
  logic [GH_CLIENTS-1:0] req_stall;
  logic [GH_CLIENTS-1:0] rsp_stall;
  assign req_stall = i_req_valid & ~o_req_ready;
  assign rsp_stall = o_rsp_valid & ~i_rsp_ready;

  for (genvar c = 0; c < GH_CLIENTS; c++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req_stall[c] |=> i_req_valid[c]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req_stall[c] |=> $stable(i_req[c]));
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_stall[c] |=> o_rsp_valid[c]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_stall[c] |=> $stable(o_rsp));
  end

  logic pow_stall;
  assign pow_stall = i_pow_valid && !o_pow_ready;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pow_stall |=> i_pow_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pow_stall |=> $stable(i_pow_operand));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pow_rsp_valid && !i_pow_rsp_ready |=> o_pow_rsp_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_pow_ready, o_req_ready}));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_clk_en |-> !buf_valid && !s1_valid_r);

endmodule
