// Walker tree MAC engine

module ume_walk_hash
  import ume_pkg::*;
#(
    parameter int unsigned SOURCES = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lines to hash, lowest source first
    input  logic  [SOURCES-1:0]            i_src_valid,
    output logic  [SOURCES-1:0]            o_src_ready,
    input  logic  [SOURCES-1:0][JOB_W-1:0] i_src_job,
    input  line_t [SOURCES-1:0]            i_src_line,

    // Address of the child that a GHASH result belongs to
    output logic       [JOB_W-1:0] o_addr_job,
    input  line_addr_t             i_line_addr,

    // GHASH unit
    output logic    o_gh_req_valid,
    input  logic    i_gh_req_ready,
    output gh_req_t o_gh_req,
    input  logic    i_gh_rsp_valid,
    output logic    o_gh_rsp_ready,
    input  gh_rsp_t i_gh_rsp,

    // AES pool
    output logic                     o_aes_req_valid,
    input  logic                     i_aes_req_ready,
    output aes_req_t                 o_aes_req,
    input  logic     [AES_LANES-1:0] i_aes_rsp_valid,
    output logic     [AES_LANES-1:0] o_aes_rsp_ready,
    input  aes_rsp_t [AES_LANES-1:0] i_aes_rsp,

    // Finished MACs, one per lane
    output logic [AES_LANES-1:0]            o_mac_valid,
    output logic [AES_LANES-1:0][JOB_W-1:0] o_mac_job,
    output mac_t [AES_LANES-1:0]            o_mac,

    output logic o_busy
);

  localparam key_sel_t TREE_KEY = '{tree: 1'b1, slot: '0};

  // Pick one source for GHASH
  logic [SOURCES-1:0] grant;
  logic [JOB_W-1:0] pick_job;
  line_t pick_line;

  logic [SOURCES-1:0] held_grant_r;
  logic stalled_r;

  // Keep a stalled request on the same source until GHASH takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stalled_r <= 1'b0;
      held_grant_r <= '0;
    end else begin
      stalled_r <= o_gh_req_valid && !i_gh_req_ready;
      held_grant_r <= grant;
    end
  end

  always_comb begin
    grant = '0;
    pick_job = '0;
    pick_line = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (i_src_valid[s]) begin
        grant = '0;
        grant[s] = 1'b1;
      end
    end
    if (stalled_r && |(held_grant_r & i_src_valid)) begin
      grant = held_grant_r;
    end
    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s]) begin
        pick_job |= i_src_job[s];
        pick_line |= i_src_line[s];
      end
    end
  end

  assign o_gh_req_valid = |i_src_valid;
  assign o_gh_req = '{job: pick_job, key: TREE_KEY, mode: GH_MODE_NODE, data: pick_line};
  assign o_src_ready = i_gh_req_ready ? grant : '0;

  // Hold the GHASH result for a cycle, then add the address
  // The child address comes from a slot or entry lookup and a 40-bit add,
  // so the result is registered first to keep both off the input path.
  logic hash_valid_r;
  gh_rsp_t hash_r;
  logic hash_ready;
  logic aes_valid_r;
  aes_req_t aes_req_r;

  assign hash_ready = !aes_valid_r || i_aes_req_ready;
  assign o_gh_rsp_ready = !hash_valid_r || hash_ready;
  assign o_addr_job = hash_r.job;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hash_valid_r <= 1'b0;
      aes_valid_r  <= 1'b0;
    end else begin
      if (o_gh_rsp_ready) begin
        hash_valid_r <= i_gh_rsp_valid;
      end
      if (hash_ready) begin
        aes_valid_r <= hash_valid_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_gh_rsp_valid && o_gh_rsp_ready) begin
      hash_r <= i_gh_rsp;
    end
    if (hash_valid_r && hash_ready) begin
      aes_req_r.job  <= hash_r.job;
      aes_req_r.key  <= TREE_KEY;
      aes_req_r.raw  <= 1'b1;
      aes_req_r.mask <= '0;
      aes_req_r.data <= hash_r.hash ^ {i_line_addr, {(BLOCK_W - LINE_ADDR_W) {1'b0}}};
    end
  end

  assign o_aes_req_valid = aes_valid_r;
  assign o_aes_req = aes_req_r;

  // Results leave on their lanes
  assign o_aes_rsp_ready = '1;

  always_comb begin
    for (int l = 0; l < AES_LANES; l++) begin
      o_mac_valid[l] = i_aes_rsp_valid[l];
      o_mac_job[l] = i_aes_rsp[l].job;
      o_mac[l] = i_aes_rsp[l].result[BLOCK_W-1-:MAC_W];
    end
  end

  assign o_busy = hash_valid_r || aes_valid_r;

  // Handshakes
  property p_gh_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_gh_req_valid && !i_gh_req_ready) |=> (o_gh_req_valid && $stable(
        o_gh_req
    ));
  endproperty
  a_gh_stable :
  assert property (p_gh_stable);

  property p_aes_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_aes_req_valid && !i_aes_req_ready) |=> (o_aes_req_valid && $stable(
        o_aes_req
    ));
  endproperty
  a_aes_stable :
  assert property (p_aes_stable);

  for (genvar l = 0; l < AES_LANES; l++) begin : g_lane_check
    property p_raw_result;
      @(posedge i_clk) disable iff (!i_rst_n) i_aes_rsp_valid[l] |-> (i_aes_rsp[l].counter == 3'd0);
    endproperty
    a_raw_result :
    assert property (p_raw_result);
  end

endmodule
