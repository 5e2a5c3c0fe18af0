// Re-encryption line slot

module ume_reenc_slot
  import ume_pkg::*;
#(
    parameter int unsigned INDEX   = 0,
    parameter int unsigned SLOT_W  = 2,
    parameter int unsigned RETRIES = DN_RETRIES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stop,

    // Next line of the page
    input logic                        i_alloc,
    input logic   [LINE_IN_PAGE_W-1:0] i_alloc_line,
    input minor_t                      i_alloc_minor,

    // Requests taken into the issue registers, and withdrawn ones
    input logic i_aes_issue,
    input logic i_aes_new,
    input logic i_gh_issue,
    input logic i_gh_new,
    input logic i_dn_issue,
    input logic i_dn_write,
    input logic i_dn_drop,
    input logic i_dn_drop_write,
    input logic i_mac_issue,
    input logic i_mac_write,
    input logic i_mac_drop,
    input logic i_mac_drop_write,

    // Answers, matched against this slot's index
    input logic     [AES_LANES-1:0] i_aes_rsp_valid,
    input aes_rsp_t [AES_LANES-1:0] i_aes_rsp,
    input logic                     i_gh_rsp_valid,
    input gh_rsp_t                  i_gh_rsp,
    input logic                     i_mac_rsp_valid,
    input mac_rsp_t                 i_mac_rsp,
    input logic                     i_dn_rsp_valid,
    input dn_rsp_t                  i_dn_rsp,

    // Work waiting to be issued
    output logic       o_read_todo,
    output logic       o_tag_todo,
    output logic [1:0] o_pads_todo,
    output logic       o_old_hash_todo,
    output logic       o_new_hash_todo,
    output logic       o_write_todo,
    output logic       o_store_todo,

    // Lines and buffers
    output logic                        o_front_busy,
    output logic                        o_back_busy,
    output logic   [LINE_IN_PAGE_W-1:0] o_front_line,
    output logic   [LINE_IN_PAGE_W-1:0] o_back_line,
    output minor_t                      o_minor,
    output line_t                       o_text,
    output line_t                       o_pad,
    output mac_t                        o_tag,

    // Failures
    output logic o_tag_fail,
    output logic o_read_fatal,
    output logic o_write_fatal
);

  localparam int unsigned TRY_W = $clog2(RETRIES + 1);
  localparam int unsigned OLD = 0;
  localparam int unsigned NEW = 1;
  localparam logic [BLOCKS_PER_LINE:0] ALL_BLOCKS = '1;
  localparam logic [BEATS_PER_LINE-1:0] ALL_BEATS = '1;

  typedef logic [SLOT_W-1:0] slot_idx_t;
  typedef logic [LINE_IN_PAGE_W-1:0] line_idx_t;

  // The front half reads and verifies one line while the back half writes the
  // line before. Todo waits to be issued, out is issued and unanswered.
  typedef struct packed {
    logic busy;
    line_idx_t line;
    minor_t minor;
    logic [TRY_W-1:0] tries;
    logic read_todo;
    logic read_out;
    logic [BEATS_PER_LINE-1:0] beats;
    logic read_bad;
    logic tag_todo;
    logic tag_out;
    logic tag_done;
    logic [1:0] pads_todo;
    logic [1:0] pads_out;
    logic [1:0][BLOCKS_PER_LINE:0] pads_got;
    logic hash_todo;
    logic hash_out;
    logic hash_done;
  } front_t;

  typedef struct packed {
    logic busy;
    line_idx_t line;
    logic [TRY_W-1:0] tries;
    logic hash_todo;
    logic hash_out;
    logic write_todo;
    logic write_out;
    logic write_done;
    logic store_todo;
    logic store_out;
    logic store_done;
  } back_t;

  localparam slot_idx_t SLOT_ID = slot_idx_t'(INDEX);

  function automatic line_t place_block(input block_t block, input int unsigned index);
    logic [BLOCKS_PER_LINE-1:0][BLOCK_W-1:0] blocks;
    blocks = '0;
    blocks[index] = block;
    return blocks_to_line(blocks);
  endfunction

  // The text buffer takes the old line. The pad buffer sums both pad sets and
  // then holds the new line until its write is acknowledged.
  front_t front_r;
  front_t front_nxt;
  back_t  back_r;
  back_t  back_nxt;
  line_t  text_r;
  line_t  pad_r;
  mac_t   check_r;
  mac_t   tag_r;
  logic   go;

  assign go = !i_stop;

  // Decode answers for this slot
  logic dn_hit;
  logic mac_hit;
  logic mac_write;
  logic gh_hit;
  logic gh_new;
  logic [1:0][BLOCKS_PER_LINE:0] got_add;
  line_t pad_add;
  mac_t check_add;
  mac_t tag_add;

  assign dn_hit = i_dn_rsp_valid && (slot_idx_t'(i_dn_rsp.tag) == SLOT_ID);
  assign mac_hit = i_mac_rsp_valid && (slot_idx_t'(i_mac_rsp.tag) == SLOT_ID);
  assign mac_write = i_mac_rsp.tag[TRK_TAG_W-1];
  assign gh_hit = i_gh_rsp_valid && (slot_idx_t'(i_gh_rsp.job) == SLOT_ID);
  assign gh_new = i_gh_rsp.job[JOB_W-1];

  always_comb begin
    got_add   = '0;
    pad_add   = '0;
    check_add = '0;
    tag_add   = '0;
    for (int lane = 0; lane < AES_LANES; lane++) begin
      if (i_aes_rsp_valid[lane] && (slot_idx_t'(i_aes_rsp[lane].job) == SLOT_ID)) begin
        for (int n = 0; n <= BLOCKS_PER_LINE; n++) begin
          if (i_aes_rsp[lane].counter == 3'(n + 1)) begin
            got_add[i_aes_rsp[lane].job[JOB_W-1]][n] = 1'b1;
          end
        end
        if (i_aes_rsp[lane].counter == 3'd1) begin
          if (i_aes_rsp[lane].job[JOB_W-1]) begin
            tag_add = tag_add ^ i_aes_rsp[lane].result[BLOCK_W-1-:MAC_W];
          end else begin
            check_add = check_add ^ i_aes_rsp[lane].result[BLOCK_W-1-:MAC_W];
          end
        end
        for (int b = 0; b < BLOCKS_PER_LINE; b++) begin
          if (i_aes_rsp[lane].counter == 3'(b + 2)) begin
            pad_add = pad_add ^ place_block(i_aes_rsp[lane].result, b);
          end
        end
      end
    end
    if (mac_hit && !mac_write) begin
      check_add = check_add ^ i_mac_rsp.mac;
    end
    if (gh_hit) begin
      if (gh_new) begin
        tag_add = tag_add ^ i_gh_rsp.hash[BLOCK_W-1-:MAC_W];
      end else begin
        check_add = check_add ^ i_gh_rsp.hash[BLOCK_W-1-:MAC_W];
      end
    end
  end

  // Verify under the old counter once tag, hash, mask and all pads are in
  logic verify_go;
  logic verify_pass;

  assign verify_go = go && front_r.busy && front_r.tag_done && front_r.hash_done &&
      (front_r.pads_got[OLD] == ALL_BLOCKS) && (front_r.pads_got[NEW] == ALL_BLOCKS);
  assign verify_pass = verify_go && (check_r == '0);

  // Next state
  always_comb begin
    logic [BEATS_PER_LINE-1:0] beats;
    logic read_bad;
    front_nxt = front_r;
    back_nxt = back_r;
    beats = '0;
    read_bad = 1'b0;
    o_tag_fail = 1'b0;
    o_read_fatal = 1'b0;
    o_write_fatal = 1'b0;

    // Start a line
    if (i_alloc) begin
      front_nxt = '0;
      front_nxt.busy = 1'b1;
      front_nxt.line = i_alloc_line;
      front_nxt.minor = i_alloc_minor;
      front_nxt.read_todo = 1'b1;
      front_nxt.tag_todo = 1'b1;
      front_nxt.pads_todo = 2'b11;
    end

    // Issue
    if (i_aes_issue) begin
      front_nxt.pads_todo[i_aes_new] = 1'b0;
      front_nxt.pads_out[i_aes_new]  = 1'b1;
    end
    if (i_gh_issue && i_gh_new) begin
      back_nxt.hash_todo = 1'b0;
      back_nxt.hash_out  = 1'b1;
    end
    if (i_gh_issue && !i_gh_new) begin
      front_nxt.hash_todo = 1'b0;
      front_nxt.hash_out  = 1'b1;
    end
    if (i_dn_issue && i_dn_write) begin
      back_nxt.write_todo = 1'b0;
      back_nxt.write_out  = 1'b1;
    end
    if (i_dn_issue && !i_dn_write) begin
      front_nxt.read_todo = 1'b0;
      front_nxt.read_out  = 1'b1;
    end
    if (i_mac_issue && i_mac_write) begin
      back_nxt.store_todo = 1'b0;
      back_nxt.store_out  = 1'b1;
    end
    if (i_mac_issue && !i_mac_write) begin
      front_nxt.tag_todo = 1'b0;
      front_nxt.tag_out  = 1'b1;
    end

    // Forget withdrawn requests
    if (i_dn_drop && i_dn_drop_write) begin
      back_nxt.write_out = 1'b0;
    end
    if (i_dn_drop && !i_dn_drop_write) begin
      front_nxt.read_out = 1'b0;
    end
    if (i_mac_drop && i_mac_drop_write) begin
      back_nxt.store_out = 1'b0;
    end
    if (i_mac_drop && !i_mac_drop_write) begin
      front_nxt.tag_out = 1'b0;
    end

    // Collect cipher results
    for (int kind = 0; kind < 2; kind++) begin
      front_nxt.pads_got[kind] = front_nxt.pads_got[kind] | got_add[kind];
      if (front_nxt.pads_got[kind] == ALL_BLOCKS) begin
        front_nxt.pads_out[kind] = 1'b0;
      end
    end
    if (gh_hit && gh_new) begin
      back_nxt.hash_out   = 1'b0;
      back_nxt.store_todo = go;
    end
    if (gh_hit && !gh_new) begin
      front_nxt.hash_out  = 1'b0;
      front_nxt.hash_done = 1'b1;
    end

    // Collect MAC answers
    if (mac_hit && mac_write) begin
      back_nxt.store_out  = 1'b0;
      back_nxt.store_done = !i_mac_rsp.error;
    end
    if (mac_hit && !mac_write) begin
      front_nxt.tag_out  = 1'b0;
      front_nxt.tag_done = !i_mac_rsp.error;
    end

    // Collect the write answer, retrying a failed write
    if (dn_hit && i_dn_rsp.write) begin
      back_nxt.write_out = 1'b0;
      if (i_dn_rsp.resp == RESP_OKAY) begin
        back_nxt.write_done = 1'b1;
      end else if (back_r.tries == TRY_W'(RETRIES)) begin
        o_write_fatal = go;
      end else begin
        back_nxt.tries = back_r.tries + 1'b1;
        back_nxt.write_todo = go;
      end
    end

    // Collect read beats, retrying once both have come if either failed
    if (dn_hit && !i_dn_rsp.write) begin
      beats = front_r.beats;
      beats[i_dn_rsp.beat] = 1'b1;
      read_bad = front_r.read_bad || (i_dn_rsp.resp != RESP_OKAY);
      front_nxt.beats = beats;
      front_nxt.read_bad = read_bad;
      if (beats == ALL_BEATS) begin
        front_nxt.read_out = 1'b0;
        front_nxt.beats = '0;
        front_nxt.read_bad = 1'b0;
        if (!read_bad) begin
          front_nxt.hash_todo = go;
        end else if (front_r.tries == TRY_W'(RETRIES)) begin
          o_read_fatal = go;
        end else begin
          front_nxt.tries = front_r.tries + 1'b1;
          front_nxt.read_todo = go;
        end
      end
    end

    // Hand a verified line to the back half, which is idle once the pads are in
    if (verify_pass) begin
      front_nxt = '0;
      back_nxt = '0;
      back_nxt.busy = 1'b1;
      back_nxt.line = front_r.line;
      back_nxt.write_todo = 1'b1;
      back_nxt.hash_todo = 1'b1;
    end
    o_tag_fail = verify_go && !verify_pass;

    // Free the back half when written, and either half once quiet after a stop
    if (back_r.busy && ((back_r.write_done && back_r.store_done) ||
                        (i_stop && !back_r.hash_out && !back_r.write_out && !back_r.store_out))) begin
      back_nxt = '0;
    end
    if (front_r.busy && i_stop && !front_r.read_out && !front_r.tag_out &&
        (front_r.pads_out == '0) && !front_r.hash_out) begin
      front_nxt = '0;
    end
    if (i_stop) begin
      front_nxt.read_todo = 1'b0;
      front_nxt.tag_todo  = 1'b0;
      front_nxt.pads_todo = '0;
      front_nxt.hash_todo = 1'b0;
      back_nxt.hash_todo  = 1'b0;
      back_nxt.write_todo = 1'b0;
      back_nxt.store_todo = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_r <= '0;
      back_r  <= '0;
    end else begin
      front_r <= front_nxt;
      back_r  <= back_nxt;
    end
  end

  // Sum pads, masks and hashes, each buffer cleared as its first result is requested
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      check_r <= '0;
    end else begin
      check_r <= check_r ^ check_add;
    end
    if (i_aes_issue && !i_aes_new) begin
      pad_r <= '0;
    end else if (verify_pass) begin
      pad_r <= text_r ^ pad_r;
    end else begin
      pad_r <= pad_r ^ pad_add;
    end
    if (i_aes_issue && i_aes_new) begin
      tag_r <= '0;
    end else begin
      tag_r <= tag_r ^ tag_add;
    end
    if (dn_hit && !i_dn_rsp.write) begin
      text_r[i_dn_rsp.beat*DATA_W+:DATA_W] <= i_dn_rsp.data;
    end
  end

  // The source is known from the tag, and only the top half of a hash is a tag
  logic unused_inputs;

  assign unused_inputs = ^{i_mac_rsp.src, i_dn_rsp.tag[JOB_W-1:SLOT_W],
                           i_mac_rsp.tag[TRK_TAG_W-2:SLOT_W], i_gh_rsp.job[JOB_W-2:SLOT_W],
                           i_gh_rsp.hash[BLOCK_W-MAC_W-1:0]};

  // Pads wait for the back half, which still holds the previous line in the pad buffer
  assign o_read_todo = front_r.read_todo;
  assign o_tag_todo = front_r.tag_todo;
  assign o_pads_todo = back_r.busy ? 2'b00 : front_r.pads_todo;
  assign o_old_hash_todo = front_r.hash_todo;
  assign o_new_hash_todo = back_r.hash_todo;
  assign o_write_todo = back_r.write_todo;
  assign o_store_todo = back_r.store_todo;
  assign o_front_busy = front_r.busy;
  assign o_back_busy = back_r.busy;
  assign o_front_line = front_r.line;
  assign o_back_line = back_r.line;
  assign o_minor = front_r.minor;
  assign o_text = text_r;
  assign o_pad = pad_r;
  assign o_tag = tag_r;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------

  // Answers only arrive for requests in flight
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dn_hit |->
      (i_dn_rsp.write ? back_r.write_out : front_r.read_out))
  else $error("reenc_slot: downstream answer without a request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) mac_hit |->
      (mac_write ? back_r.store_out : front_r.tag_out))
  else $error("reenc_slot: MAC answer without a request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) gh_hit |->
      (gh_new ? back_r.hash_out : front_r.hash_out))
  else $error("reenc_slot: GHASH answer without a request");

  for (genvar lane = 0; lane < AES_LANES; lane++) begin : g_aes_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_aes_rsp_valid[lane] && (slot_idx_t'(i_aes_rsp[lane].job) == SLOT_ID) |->
        front_r.pads_out[i_aes_rsp[lane].job[JOB_W-1]] && (i_aes_rsp[lane].counter >= 3'd1) &&
        (i_aes_rsp[lane].counter <= 3'd5))
    else $error("reenc_slot: AES answer without a request");
  end

  // A line is handed over only to an idle back half, and a new line only to an idle front
  assert property (@(posedge i_clk) disable iff (!i_rst_n) verify_pass |-> !back_r.busy)
  else $error("reenc_slot: back half overwritten");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !front_r.busy)
  else $error("reenc_slot: front half overwritten");

endmodule
