// AES lane testbench

module tb_aes_lane_run #(
    parameter int unsigned ROUNDS_PER_STAGE = 2
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_start,
    output logic o_done,
    output int   o_errors
);
  import ume_pkg::*;
  import tb_crypto_vectors_pkg::*;

  localparam int unsigned TAG_W = 16;
  localparam int unsigned BLOCKS = 400;
  localparam int unsigned IDLE_LIMIT = 16;
  localparam int unsigned LATENCY = 10 / ROUNDS_PER_STAGE + 1;

  logic in_valid = 1'b0;
  logic in_ready;
  block_t in_block;
  key_t in_key;
  key_t in_round_key;
  logic [TAG_W-1:0] in_tag;
  logic out_valid;
  logic out_ready = 1'b0;
  block_t out_block;
  logic [TAG_W-1:0] out_tag;
  logic clk_en;
  int expected_index[$];
  longint accept_cycle[$];
  longint cycle = 0;
  longint shortest = -1;
  int sent = 0;
  int received = 0;
  logic in_ready_seen = 1'b0;

  ume_aes_lane #(
      .ROUNDS_PER_STAGE(ROUNDS_PER_STAGE),
      .TAG_W           (TAG_W)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_en  (1'b0),
      .i_valid    (in_valid),
      .o_ready    (in_ready),
      .i_block    (in_block),
      .i_key      (in_key),
      .i_round_key(in_round_key),
      .i_tag      (in_tag),
      .o_valid    (out_valid),
      .i_ready    (out_ready),
      .o_block    (out_block),
      .o_tag      (out_tag),
      .o_clk_en   (clk_en)
  );

  initial o_errors = 0;
  initial o_done = 1'b0;

  // Drive blocks with random gaps
  initial begin
    int index;
    wait (i_start);
    while (sent < BLOCKS) begin
      @(negedge i_clk);
      if (!in_valid || in_ready_seen) begin
        if ($urandom_range(0, 9) < 7) begin
          index = $urandom_range(0, blocks.size() - 1);
          in_valid = 1'b1;
          in_block = blocks[index].plain;
          in_key = keys[blocks[index].key].key;
          in_round_key = keys[blocks[index].key].round_key;
          in_tag = TAG_W'(sent);
          expected_index.push_back(index);
          sent++;
        end else begin
          in_valid = 1'b0;
        end
      end
    end
    @(negedge i_clk);
    while (in_valid && !in_ready_seen) @(negedge i_clk);
    in_valid = 1'b0;
  end

  // Remember whether the last edge took the block
  always @(posedge i_clk) in_ready_seen <= in_valid && in_ready;

  // Time every block from its handshake to its result
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (i_rst_n && in_valid && in_ready) accept_cycle.push_back(cycle);
  end

  // Throttle results at random
  always @(negedge i_clk) out_ready <= ($urandom_range(0, 9) < 6);

  // Check results in order
  always @(posedge i_clk) begin
    if (i_rst_n && out_valid && out_ready) begin
      if (expected_index.size() == 0) begin
        o_errors++;
        $error("R%0d: result with nothing outstanding", ROUNDS_PER_STAGE);
      end else begin
        automatic int index = expected_index.pop_front();
        automatic longint latency = cycle - accept_cycle.pop_front();
        if (shortest < 0 || latency < shortest) shortest = latency;
        if (out_block !== blocks[index].cipher || out_tag !== TAG_W'(received)) begin
          o_errors++;
          $error("R%0d: block %0d expected %h tag %0d, seen %h tag %0d", ROUNDS_PER_STAGE,
                 received, blocks[index].cipher, received, out_block, out_tag);
        end
        received++;
        if (received % 100 == 0) $display("R%0d: %0d blocks checked", ROUNDS_PER_STAGE, received);
      end
    end
  end

  // Check the clock enable falls once the lane drains
  initial begin
    int idle;
    wait (i_start);
    wait (received == BLOCKS);
    $display("R%0d: shortest latency %0d cycles from input to result", ROUNDS_PER_STAGE, shortest);
    if (shortest != LATENCY) begin
      o_errors++;
      $error("R%0d: shortest latency %0d cycles, expected %0d", ROUNDS_PER_STAGE, shortest,
             LATENCY);
    end
    idle = 0;
    while (clk_en && idle <= IDLE_LIMIT) begin
      @(posedge i_clk);
      idle++;
    end
    if (clk_en) begin
      o_errors++;
      $error("R%0d: clock enable still high %0d cycles after the last block", ROUNDS_PER_STAGE,
             idle);
    end else begin
      $display("R%0d: clock enable low %0d cycles after the last block", ROUNDS_PER_STAGE, idle);
    end
    repeat (20) begin
      @(posedge i_clk);
      if (clk_en) begin
        o_errors++;
        $error("R%0d: clock enable high while idle", ROUNDS_PER_STAGE);
      end
    end
    o_done = 1'b1;
  end

endmodule

module tb_aes_lane;
  import tb_crypto_vectors_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  logic [1:0] done;
  int errors[2];

  always #1 clk = ~clk;

  tb_aes_lane_run #(
      .ROUNDS_PER_STAGE(2)
  ) u_two (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_start (start),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  tb_aes_lane_run #(
      .ROUNDS_PER_STAGE(1)
  ) u_one (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_start (start),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  initial begin
    load();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    $display("tb_aes_lane: reset released, two lanes at two and one rounds per stage");
    start = 1'b1;
    fork
      wait (done == 2'b11);
      begin
        repeat (20000) @(posedge clk);
        $error("tb_aes_lane: timeout");
      end
    join_any
    if (done == 2'b11 && errors[0] == 0 && errors[1] == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d and %0d errors", errors[0], errors[1]);
    $finish;
  end

endmodule
