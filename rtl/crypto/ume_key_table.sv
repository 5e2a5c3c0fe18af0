// Key table

module ume_key_table
  import ume_pkg::*;
#(
    parameter int unsigned SLOTS = NUM_KEYS,
    parameter int unsigned LANES = AES_LANES,
    parameter int unsigned SETTLE_CYCLES = 4,
    localparam int unsigned POW_OPERANDS = 4,
    localparam int unsigned POW_RESULTS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cold_rst_n,

    // Key load from the security processor
    input  logic    i_key_valid,
    output logic    o_key_ready,
    input  key_id_t i_key_id,
    input  logic    i_key_tree,
    input  key_t    i_key_value,

    // Status
    input  logic i_tree_valid,
    output logic o_tree_key_valid,
    output logic o_load_busy,
    output logic o_key_refused,

    // Slot state for the front end and the users of each slot
    output logic [SLOTS-1:0] o_slot_valid,
    output logic [SLOTS-1:0] o_slot_hold,
    input  logic [SLOTS-1:0] i_slot_busy,

    // Key read for the AES pool, data one cycle after the accepted read
    input  logic     i_aes_rd_valid,
    output logic     o_aes_rd_ready,
    input  key_sel_t i_aes_rd_sel,
    output key_t     o_aes_key,
    output key_t     o_aes_round_key,

    // Power read for the GHASH unit, entry k holds H^(k+1)
    input  logic                      i_gh_rd_valid,
    output logic                      o_gh_rd_ready,
    input  key_sel_t                  i_gh_rd_sel,
    output block_t   [NUM_POWERS-1:0] o_gh_powers,

    // Key setup jobs on the AES pool
    output logic                 o_aes_req_valid,
    input  logic                 i_aes_req_ready,
    output aes_req_t             o_aes_req,
    input  logic     [LANES-1:0] i_aes_rsp_valid,
    output logic     [LANES-1:0] o_aes_rsp_ready,
    input  aes_rsp_t [LANES-1:0] i_aes_rsp,

    // Power passes on the GHASH unit
    output logic                      o_pow_valid,
    input  logic                      i_pow_ready,
    output block_t [POW_OPERANDS-1:0] o_pow_operand,
    input  logic                      i_pow_rsp_valid,
    output logic                      o_pow_rsp_ready,
    input  block_t [ POW_RESULTS-1:0] i_pow_result
);

  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned POWERS_W = NUM_POWERS * BLOCK_W;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned PASS_W = 2;
  localparam logic [PASS_W-1:0] LAST_PASS = PASS_W'(3);

  typedef enum logic [3:0] {
    LOAD_IDLE,
    LOAD_SETTLE,
    LOAD_DRAIN,
    LOAD_WRITE_KEY,
    LOAD_AES_REQ,
    LOAD_AES_RSP,
    LOAD_POW_REQ,
    LOAD_POW_RSP,
    LOAD_WRITE_POWERS
  } load_state_e;

  load_state_e state_r;
  load_state_e state_nxt;
  logic load_tree_r;
  logic [SLOT_W-1:0] load_slot_r;
  key_t load_key_r;
  logic [SETTLE_W-1:0] settle_r;
  logic [PASS_W-1:0] pass_r;
  block_t [NUM_POWERS-1:0] power_r;
  logic refused_r;
  logic [SLOTS-1:0] slot_valid_r;

  logic tree_key_valid_ret_r;
  key_t tree_key_ret_r;
  block_t [NUM_POWERS-1:0] tree_powers_ret_r;

  localparam int unsigned WORD_W = 32;
  localparam logic [7:0] FIRST_RCON = 8'h01;

  logic [3:0][7:0] load_sub;
  logic [3:0][7:0] load_sub_r;
  logic [WORD_W-1:0] load_temp;
  logic [3:0][WORD_W-1:0] load_words;
  logic [3:0][WORD_W-1:0] load_round_key;
  key_t tree_round_key;
  logic key_ram_en;
  logic key_ram_we;
  logic [SLOT_W-1:0] key_ram_addr;
  key_t [1:0] key_ram_wdata;
  key_t [1:0] key_ram_rdata;
  logic aes_tree_r;
  logic powers_ram_en;
  logic powers_ram_we;
  logic [SLOT_W-1:0] powers_ram_addr;
  logic [POWERS_W-1:0] powers_ram_rdata;
  logic gh_tree_r;

  logic accept_load;
  logic refuse_load;
  logic aes_result_valid;
  block_t aes_result;

  // Accept a load only when idle and out of reset, and refuse a tree key while a tree is valid
  assign o_key_ready = (state_r == LOAD_IDLE) && i_rst_n;
  assign accept_load = i_key_valid && o_key_ready && !(i_key_tree && i_tree_valid);
  assign refuse_load = i_key_valid && o_key_ready && i_key_tree && i_tree_valid;

  always_ff @(posedge i_clk) begin
    if (accept_load) begin
      load_tree_r <= i_key_tree;
      load_slot_r <= i_key_id[SLOT_W-1:0];
      load_key_r  <= i_key_value;
    end
  end

  // Take the first setup result from whichever lane returns it
  always_comb begin
    aes_result_valid = 1'b0;
    aes_result = i_aes_rsp[0].result;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (i_aes_rsp_valid[l]) begin
        aes_result_valid = 1'b1;
        aes_result = i_aes_rsp[l].result;
      end
    end
  end

  // Sequence a load
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      LOAD_IDLE: begin
        if (accept_load) begin
          state_nxt = i_key_tree ? LOAD_AES_REQ : LOAD_SETTLE;
        end
      end
      LOAD_SETTLE: begin
        if (settle_r == SETTLE_W'(SETTLE_CYCLES)) begin
          state_nxt = LOAD_DRAIN;
        end
      end
      LOAD_DRAIN: begin
        if (!i_slot_busy[load_slot_r]) begin
          state_nxt = LOAD_WRITE_KEY;
        end
      end
      LOAD_WRITE_KEY: state_nxt = LOAD_AES_REQ;
      LOAD_AES_REQ: begin
        if (i_aes_req_ready) begin
          state_nxt = LOAD_AES_RSP;
        end
      end
      LOAD_AES_RSP: begin
        if (aes_result_valid) begin
          state_nxt = LOAD_POW_REQ;
        end
      end
      LOAD_POW_REQ: begin
        if (i_pow_ready) begin
          state_nxt = LOAD_POW_RSP;
        end
      end
      LOAD_POW_RSP: begin
        if (i_pow_rsp_valid) begin
          state_nxt = (pass_r == LAST_PASS) ? LOAD_WRITE_POWERS : LOAD_POW_REQ;
        end
      end
      LOAD_WRITE_POWERS: state_nxt = LOAD_IDLE;
      default: state_nxt = LOAD_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LOAD_IDLE;
      settle_r <= '0;
      pass_r <= PASS_W'(1);
      refused_r <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      settle_r <= (state_r == LOAD_SETTLE) ? settle_r + 1'b1 : '0;
      if (state_r == LOAD_IDLE) begin
        pass_r <= PASS_W'(1);
      end else if (state_r == LOAD_POW_RSP && i_pow_rsp_valid) begin
        pass_r <= pass_r + 1'b1;
      end
      refused_r <= refuse_load;
    end
  end

  // Collect H, then H^2 in pass 1, H^3 and H^4 in pass 2, H^5 in pass 3
  always_ff @(posedge i_clk) begin
    if (state_r == LOAD_AES_RSP && aes_result_valid) begin
      power_r[0] <= aes_result;
    end
    if (state_r == LOAD_POW_RSP && i_pow_rsp_valid) begin
      unique case (pass_r)
        PASS_W'(1): power_r[1] <= i_pow_result[0];
        PASS_W'(2): begin
          power_r[2] <= i_pow_result[0];
          power_r[3] <= i_pow_result[1];
        end
        default: power_r[4] <= i_pow_result[0];
      endcase
    end
  end

  always_comb begin
    unique case (pass_r)
      PASS_W'(1): o_pow_operand = {power_r[0], power_r[0], power_r[0], power_r[0]};
      PASS_W'(2): o_pow_operand = {power_r[1], power_r[1], power_r[0], power_r[1]};
      default: o_pow_operand = {power_r[0], power_r[3], power_r[0], power_r[3]};
    endcase
  end

  assign o_pow_valid = (state_r == LOAD_POW_REQ);
  assign o_pow_rsp_ready = 1'b1;

  // H is the encryption of the zero block under the new key
  assign o_aes_req_valid = (state_r == LOAD_AES_REQ);
  assign o_aes_req = '{
          job: '0,
          key: '{tree: load_tree_r, slot: KEY_ID_W'(load_slot_r)},
          raw: 1'b1,
          mask: '0,
          data: '0
      };
  assign o_aes_rsp_ready = '1;

  // Track slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
    end else if (!load_tree_r) begin
      if (state_r == LOAD_WRITE_KEY) begin
        slot_valid_r[load_slot_r] <= 1'b0;
      end else if (state_r == LOAD_WRITE_POWERS) begin
        slot_valid_r[load_slot_r] <= 1'b1;
      end
    end
  end

  always_comb begin
    o_slot_hold = '0;
    if (state_r != LOAD_IDLE && !load_tree_r) begin
      o_slot_hold[load_slot_r] = 1'b1;
    end
  end

  assign o_slot_valid = slot_valid_r;
  assign o_load_busy = (state_r != LOAD_IDLE);
  assign o_key_refused = refused_r;
  assign o_tree_key_valid = tree_key_valid_ret_r;

  // Keep the tree key and its powers over a warm reset, and write the key as its load is taken
  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      tree_key_valid_ret_r <= 1'b0;
    end else if (accept_load && i_key_tree) begin
      tree_key_valid_ret_r <= 1'b0;
    end else if (i_rst_n && load_tree_r && state_r == LOAD_WRITE_POWERS) begin
      tree_key_valid_ret_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept_load && i_key_tree) begin
      tree_key_ret_r <= i_key_value;
    end
    if (i_rst_n && load_tree_r && state_r == LOAD_WRITE_POWERS) begin
      tree_powers_ret_r <= power_r;
    end
  end

  // Store round key 1 beside each key, because the pool has no time for the S-box after the RAM.
  // Substitute the data key's last word while the load settles, and add the words as it is written.
  for (genvar b = 0; b < 4; b++) begin : g_load_sbox
    ume_aes_sbox u_sbox (
        .i_in (load_key_r[8*((b+3)%4)+:8]),
        .o_out(load_sub[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (state_r == LOAD_SETTLE) begin
      load_sub_r <= load_sub;
    end
  end

  assign load_words = load_key_r;
  assign load_temp = {load_sub_r[3] ^ FIRST_RCON, load_sub_r[2], load_sub_r[1], load_sub_r[0]};
  assign load_round_key[3] = load_words[3] ^ load_temp;
  assign load_round_key[2] = load_words[2] ^ load_words[3] ^ load_temp;
  assign load_round_key[1] = load_words[1] ^ load_words[2] ^ load_words[3] ^ load_temp;
  assign load_round_key[0] = load_words[0] ^ load_words[1] ^ load_words[2] ^ load_words[3] ^
      load_temp;

  // Expand the retained tree key's round key 1 beside its register
  ume_aes_key_step u_tree_step (
      .i_key (tree_key_ret_r),
      .i_rcon(FIRST_RCON),
      .o_key (tree_round_key)
  );

  // Write the key RAM in the one cycle the pool may not read it
  assign o_aes_rd_ready = (state_r != LOAD_WRITE_KEY) && i_rst_n;
  assign key_ram_we = (state_r == LOAD_WRITE_KEY);
  assign key_ram_en = key_ram_we || (i_aes_rd_valid && o_aes_rd_ready && !i_aes_rd_sel.tree);
  assign key_ram_addr = key_ram_we ? load_slot_r : i_aes_rd_sel.slot[SLOT_W-1:0];
  assign key_ram_wdata = {load_round_key, load_key_r};

  ume_ram_1p #(
      .DEPTH(SLOTS),
      .WIDTH(2 * KEY_W)
  ) u_key_ram (
      .i_clk  (i_clk),
      .i_en   (key_ram_en),
      .i_we   (key_ram_we),
      .i_addr (key_ram_addr),
      .i_wdata(key_ram_wdata),
      .o_rdata(key_ram_rdata)
  );

  // Read data holds until the next read, also across a write, so the select does too
  always_ff @(posedge i_clk) begin
    if (i_aes_rd_valid && o_aes_rd_ready) begin
      aes_tree_r <= i_aes_rd_sel.tree;
    end
  end

  assign o_aes_key = aes_tree_r ? tree_key_ret_r : key_ram_rdata[0];
  assign o_aes_round_key = aes_tree_r ? tree_round_key : key_ram_rdata[1];

  // Keep H to H^5 of a slot in one word over three macros
  assign o_gh_rd_ready = (state_r != LOAD_WRITE_POWERS) && i_rst_n;
  assign powers_ram_we = (state_r == LOAD_WRITE_POWERS) && !load_tree_r;
  assign powers_ram_en = powers_ram_we || (i_gh_rd_valid && o_gh_rd_ready && !i_gh_rd_sel.tree);
  assign powers_ram_addr = powers_ram_we ? load_slot_r : i_gh_rd_sel.slot[SLOT_W-1:0];

  ume_ram_1p #(
      .DEPTH(SLOTS),
      .WIDTH(POWERS_W)
  ) u_powers_ram (
      .i_clk  (i_clk),
      .i_en   (powers_ram_en),
      .i_we   (powers_ram_we),
      .i_addr (powers_ram_addr),
      .i_wdata(power_r),
      .o_rdata(powers_ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (i_gh_rd_valid && o_gh_rd_ready) begin
      gh_tree_r <= i_gh_rd_sel.tree;
    end
  end

  assign o_gh_powers = gh_tree_r ? tree_powers_ret_r : powers_ram_rdata;

  // Check handshakes and the drain
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_key_valid && !o_key_ready |=> i_key_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == LOAD_WRITE_KEY |-> !i_slot_busy[load_slot_r]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == LOAD_WRITE_KEY |-> !load_tree_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pow_rsp_valid |-> state_r == LOAD_POW_RSP);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_aes_rsp_valid != '0 |-> state_r == LOAD_AES_RSP);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_slot_hold));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_aes_rd_valid && !i_aes_rd_sel.tree |-> int'(i_aes_rd_sel.slot) < SLOTS);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_gh_rd_valid && !i_gh_rd_sel.tree |-> int'(i_gh_rd_sel.slot) < SLOTS);

endmodule
