// GHASH stand-in

module tb_ghash_standin
  import ume_pkg::*;
  import ume_tb_crypto_pkg::ghash4;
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

    // Hash ports
    input  logic    gh_req_valid,
    output logic    gh_req_ready,
    input  gh_req_t gh_req,
    output logic    gh_rsp_valid,
    input  logic    gh_rsp_ready,
    output gh_rsp_t gh_rsp
);

  longint cycle = 0;

  always @(posedge clk) cycle++;

  // Hash a whole line, or a tree node with its length block swapped
  typedef struct {
    gh_rsp_t rsp;
    longint  due;
  } gh_item_t;

  gh_item_t gh_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      gh_req_ready <= 1'b0;
      gh_rsp_valid <= 1'b0;
      gh_queue.delete();
    end else begin
      if (gh_req_valid && gh_req_ready) begin
        gh_item_t item;
        block_t h, len;
        h = aes(gh_req.key.tree ? tree_key : data_keys[gh_req.key.slot], '0);
        len = (gh_req.mode == GH_MODE_LINE) ? {64'd0, 64'd512} : {64'd512, 64'd0};
        item.rsp.job = gh_req.job;
        item.rsp.hash = ghash4(h, line_block(gh_req.data, 0), line_block(gh_req.data, 1),
                               line_block(gh_req.data, 2), line_block(gh_req.data, 3), len);
        item.due = cycle + $urandom_range(lat_max, lat_min);
        gh_queue.push_back(item);
      end

      // Answer a due hash, in any order
      if (!gh_rsp_valid || gh_rsp_ready) begin
        automatic int due[$];
        gh_rsp_valid <= 1'b0;
        foreach (gh_queue[i]) if (gh_queue[i].due <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          automatic int pick = due[$urandom_range(due.size()-1)];
          gh_rsp_valid <= 1'b1;
          gh_rsp <= gh_queue[pick].rsp;
          gh_queue.delete(pick);
        end
      end
      gh_req_ready <= ($urandom_range(99) < ready_pct);
    end
  end

endmodule
