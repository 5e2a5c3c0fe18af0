// AES pool stand-in

module tb_aes_standin
  import ume_pkg::*;
  import tb_standin_pkg::aes;
(
    input logic clk,
    input logic rst_n,

    // Keys and knobs, read at every request
    input key_t        data_keys   [NUM_KEYS],
    input key_t        tree_key,
    input int unsigned ready_pct,
    input int unsigned lat_min,
    input int unsigned lat_max,
    input bit          spread,

    // Pool ports
    input  logic                     aes_req_valid,
    output logic                     aes_req_ready,
    input  aes_req_t                 aes_req,
    output logic     [AES_LANES-1:0] aes_rsp_valid,
    input  logic     [AES_LANES-1:0] aes_rsp_ready,
    output aes_rsp_t [AES_LANES-1:0] aes_rsp
);

  longint cycle = 0;

  always @(posedge clk) cycle++;

  // Queue each block on a random lane, or on the lanes in turn when spread
  typedef struct {
    aes_rsp_t rsp;
    longint   due;
  } aes_item_t;

  aes_item_t aes_queue[AES_LANES][$];
  int next_lane = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      aes_req_ready <= 1'b0;
      aes_rsp_valid <= '0;
      for (int lane = 0; lane < AES_LANES; lane++) aes_queue[lane].delete();
    end else begin
      if (aes_req_valid && aes_req_ready) begin
        key_t key;
        key = aes_req.key.tree ? tree_key : data_keys[aes_req.key.slot];
        for (int n = 0; n <= BLOCKS_PER_LINE; n++) begin
          if (aes_req.raw ? (n == 0) : aes_req.mask[n]) begin
            aes_item_t item;
            item.rsp.job = aes_req.job;
            item.rsp.counter = aes_req.raw ? 3'd0 : 3'(n + 1);
            item.rsp.result = aes_req.raw ? aes(key, aes_req.data) :
                aes(key, {aes_req.data[127:32], 32'(n + 1)});
            item.due = cycle + $urandom_range(lat_max, lat_min);
            if (spread) begin
              aes_queue[next_lane].push_back(item);
              next_lane = (next_lane + 1) % AES_LANES;
            end else begin
              aes_queue[$urandom_range(AES_LANES-1)].push_back(item);
            end
          end
        end
      end

      // Answer a due block of each free lane, in any order
      for (int lane = 0; lane < AES_LANES; lane++) begin
        if (!aes_rsp_valid[lane] || aes_rsp_ready[lane]) begin
          automatic int due[$];
          aes_rsp_valid[lane] <= 1'b0;
          for (int i = 0; i < aes_queue[lane].size(); i++) begin
            if (aes_queue[lane][i].due <= cycle) due.push_back(i);
          end
          if (due.size() > 0) begin
            automatic int pick = due[$urandom_range(due.size()-1)];
            aes_rsp_valid[lane] <= 1'b1;
            aes_rsp[lane] <= aes_queue[lane][pick].rsp;
            aes_queue[lane].delete(pick);
          end
        end
      end
      aes_req_ready <= ($urandom_range(99) < ready_pct);
    end
  end

endmodule
