// AES-128 encryption lane

module ume_aes_lane
  import ume_pkg::*;
  import ume_aes_pkg::*;
#(
    parameter int unsigned ROUNDS_PER_STAGE = AES_ROUNDS_PER_STAGE,
    parameter int unsigned TAG_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Block in
    input  logic               i_valid,
    output logic               o_ready,
    input  block_t             i_block,
    input  key_t               i_key,
    input  key_t               i_round_key,
    input  logic   [TAG_W-1:0] i_tag,

    // Result out
    output logic               o_valid,
    input  logic               i_ready,
    output block_t             o_block,
    output logic   [TAG_W-1:0] o_tag,

    output logic o_clk_en
);

  localparam int unsigned ROUNDS = 10;
  localparam int unsigned STAGES = ROUNDS / ROUNDS_PER_STAGE;
  localparam int unsigned RESULT_W = TAG_W + BLOCK_W;

  function automatic logic [7:0] round_constant(input int unsigned round);
    logic [7:0] value;
    value = 8'h01;
    for (int unsigned i = 1; i < round; i++) begin
      value = {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
    end
    return value;
  endfunction

  logic gclk;
  logic advance;
  logic push;
  logic buf_full;
  logic buf_valid;
  logic [STAGES-1:0] valid_r;
  logic [STAGES-1:0] stage_load;
  logic [STAGES-1:0] stage_clk;
  block_t stage_state[STAGES];
  key_t stage_key[STAGES];
  logic [TAG_W-1:0] stage_tag[STAGES];
  logic [RESULT_W-1:0] result;

  // Gate the lane clock when idle
  assign o_clk_en = !i_rst_n || i_valid || (|valid_r) || buf_valid;

  ume_clock_gate u_clock_gate (
      .i_clk    (i_clk),
      .i_en     (o_clk_en),
      .i_test_en(i_test_en),
      .o_gclk   (gclk)
  );

  // Hold every stage while the result buffer is full
  assign advance = !(buf_full && valid_r[STAGES-1]);
  assign push = advance && valid_r[STAGES-1];
  assign o_ready = advance;

  // Track valid blocks
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (advance) begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // Clock each stage register only when a block moves into it
  // Each stage register has its own clock gate instead of a load enable. This keeps the enable
  // multiplexer off the end of the two-round paths. Like every gate of the block, these are
  // open while either reset is asserted.
  assign stage_load = ({valid_r[STAGES-2:0], i_valid} & {STAGES{advance}}) | {STAGES{!i_rst_n}};

  for (genvar s = 0; s < STAGES; s++) begin : g_stage_gate
    ume_clock_gate u_clock_gate (
        .i_clk    (i_clk),
        .i_en     (stage_load[s]),
        .i_test_en(i_test_en),
        .o_gclk   (stage_clk[s])
    );
  end

  // Run the rounds of each stage, every register holds the key of the next round
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    block_t state_r;
    key_t key_r;
    logic [TAG_W-1:0] tag_r;
    block_t round_state[ROUNDS_PER_STAGE+1];
    key_t round_key[ROUNDS_PER_STAGE+1];

    // Whiten the block and map block and key into the tower field
    if (s == 0) begin : g_first
      always_ff @(posedge stage_clk[s]) begin
        state_r <= block_to_tower(i_block ^ i_key);
        key_r   <= block_to_tower(i_round_key);
        tag_r   <= i_tag;
      end
    end else begin : g_next
      // Take the previous stage's result
      always_ff @(posedge stage_clk[s]) begin
        state_r <= stage_state[s-1];
        key_r   <= stage_key[s-1];
        tag_r   <= stage_tag[s-1];
      end
    end

    assign round_state[0] = state_r;
    assign round_key[0]   = key_r;

    for (genvar r = 0; r < ROUNDS_PER_STAGE; r++) begin : g_round
      localparam int unsigned ROUND = s * ROUNDS_PER_STAGE + r + 1;

      ume_aes_round #(
          .FINAL(ROUND == ROUNDS)
      ) u_round (
          .i_state    (round_state[r]),
          .i_round_key(round_key[r]),
          .i_next_rcon(to_tower(round_constant(ROUND + 1))),
          .o_state    (round_state[r+1]),
          .o_next_key (round_key[r+1])
      );
    end

    assign stage_state[s] = round_state[ROUNDS_PER_STAGE];
    assign stage_key[s]   = round_key[ROUNDS_PER_STAGE];
    assign stage_tag[s]   = tag_r;
  end

  // The key after the last round is never used
  logic unused_final_key;
  assign unused_final_key = ^stage_key[STAGES-1];

  // Buffer results so the pipeline stalls on registered state only
  assign result = {stage_tag[STAGES-1], stage_state[STAGES-1]};

  ume_crypto_out_buf #(
      .WIDTH(RESULT_W)
  ) u_out_buf (
      .i_clk  (gclk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (result),
      .o_full (buf_full),
      .o_valid(buf_valid),
      .i_ready(i_ready),
      .o_data ({o_tag, o_block})
  );

  assign o_valid = buf_valid;

  // Check parameters and handshakes
  if (ROUNDS % ROUNDS_PER_STAGE != 0 || STAGES < 2) begin : g_bad_rounds
    $error("ROUNDS_PER_STAGE must divide 10 and leave at least two stages");
  end

  logic out_stall;
  assign out_stall = o_valid && !i_ready;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_stall |=> o_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_stall |=> $stable(o_block));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_stall |=> $stable(o_tag));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_clk_en |-> !o_valid && valid_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_load != '0 |-> o_clk_en);

endmodule
