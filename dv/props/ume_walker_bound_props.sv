// Walker walk bound properties

module ume_walker_bound_props
  import ume_pkg::*;
#(
    parameter int unsigned SLOTS = WALK_SLOTS,
    parameter int unsigned MSHRS = 16,
    parameter int unsigned WB_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_locked,

    input logic i_walk_req_valid,
    input logic o_walk_req_ready,
    input walk_req_t i_walk_req,
    input logic o_walk_rsp_valid,
    input logic i_walk_rsp_ready,
    input walk_rsp_t o_walk_rsp,

    input logic o_dn_req_valid,
    input logic i_dn_req_ready,
    input dn_req_t o_dn_req,
    input logic i_dn_rsp_valid,
    input dn_rsp_t i_dn_rsp,

    input logic o_aes_req_valid,
    input logic i_aes_req_ready,
    input aes_req_t o_aes_req,
    input logic [AES_LANES-1:0] i_aes_rsp_valid,
    input logic [AES_LANES-1:0] o_aes_rsp_ready,
    input aes_rsp_t [AES_LANES-1:0] i_aes_rsp,

    input logic o_gh_req_valid,
    input logic i_gh_req_ready,
    input gh_req_t o_gh_req,
    input logic i_gh_rsp_valid,
    input logic o_gh_rsp_ready,
    input gh_rsp_t i_gh_rsp
);

  localparam int unsigned TAGS = 2 ** JOB_W;
  localparam longint unsigned PICK = 2 * (SLOTS + MSHRS) + 4;
  localparam longint unsigned TRIES = DN_RETRIES + 1;
  localparam longint unsigned FILL_WAITS = (MSHRS + WB_DEPTH - 1) / WB_DEPTH;

  // An update walk writes one entry in each DRAM level and in level 6 before the root
  localparam longint unsigned UPDATE_STEPS = TREE_DRAM_LEVELS + 1;

  // DRAM times stated by the testbench, zero while it states none
  longint unsigned stated_read = 0;
  longint unsigned stated_write = 0;

  // Take stated times from the command line, +walk_dram_read=N and
  // +walk_dram_write=N, so a file list can give them
  initial begin
    longint unsigned value;
    if ($value$plusargs("walk_dram_read=%d", value)) stated_read = value;
    if ($value$plusargs("walk_dram_write=%d", value)) stated_write = value;
    if (stated_read != 0 || stated_write != 0) begin
      $display("walker bound props: DRAM reads within %0d cycles, writes within %0d", stated_read,
               stated_write);
    end
  end

  // Call from the testbench to bound walks by the DRAM's own read and write
  // times instead of the longest ones seen so far
  function automatic void set_dram_times(input longint unsigned read_time,
                                         input longint unsigned write_time);
    stated_read  = read_time;
    stated_write = write_time;
    $display("walker bound props: DRAM reads within %0d cycles, writes within %0d", read_time,
             write_time);
  endfunction

  longint unsigned now;
  longint unsigned dn_offer;
  longint unsigned aes_offer;
  longint unsigned gh_offer;
  logic dn_wait;
  logic aes_wait;
  logic gh_wait;
  longint unsigned read_start[TAGS];
  longint unsigned write_start[TAGS];
  longint unsigned aes_start[TAGS];
  longint unsigned gh_start[TAGS];
  logic [TAGS-1:0] read_open;
  logic [TAGS-1:0] write_open;
  logic [TAGS-1:0] aes_open;
  logic [TAGS-1:0] gh_open;
  longint unsigned read_max;
  longint unsigned write_max;
  longint unsigned aes_max;
  longint unsigned gh_max;

  // Time node reads, write-backs, tree MAC hashes and cipher blocks from their first offer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now <= 0;
      dn_wait <= 1'b0;
      aes_wait <= 1'b0;
      gh_wait <= 1'b0;
      read_open <= '0;
      write_open <= '0;
      aes_open <= '0;
      gh_open <= '0;
      read_max <= 0;
      write_max <= 0;
      aes_max <= 0;
      gh_max <= 0;
    end else begin
      now <= now + 1;
      dn_wait <= o_dn_req_valid && !i_dn_req_ready;
      aes_wait <= o_aes_req_valid && !i_aes_req_ready;
      gh_wait <= o_gh_req_valid && !i_gh_req_ready;
      if (!dn_wait) dn_offer <= now;
      if (!aes_wait) aes_offer <= now;
      if (!gh_wait) gh_offer <= now;

      if (i_dn_rsp_valid && !i_dn_rsp.write && i_dn_rsp.beat) begin
        read_open[i_dn_rsp.tag] <= 1'b0;
        if (now - read_start[i_dn_rsp.tag] > read_max) read_max <= now - read_start[i_dn_rsp.tag];
      end
      if (o_dn_req_valid && i_dn_req_ready && o_dn_req.cls == DN_META_RD) begin
        read_open[o_dn_req.tag]  <= 1'b1;
        read_start[o_dn_req.tag] <= dn_wait ? dn_offer : now;
      end

      if (i_dn_rsp_valid && i_dn_rsp.write) begin
        write_open[i_dn_rsp.tag] <= 1'b0;
        if (now - write_start[i_dn_rsp.tag] > write_max) begin
          write_max <= now - write_start[i_dn_rsp.tag];
        end
      end
      if (o_dn_req_valid && i_dn_req_ready && o_dn_req.cls == DN_META_WR) begin
        write_open[o_dn_req.tag]  <= 1'b1;
        write_start[o_dn_req.tag] <= dn_wait ? dn_offer : now;
      end

      for (int l = 0; l < AES_LANES; l++) begin
        if (i_aes_rsp_valid[l] && o_aes_rsp_ready[l]) begin
          aes_open[i_aes_rsp[l].job] <= 1'b0;
          if (now - aes_start[i_aes_rsp[l].job] > aes_max)
            aes_max <= now - aes_start[i_aes_rsp[l].job];
        end
      end
      if (o_aes_req_valid && i_aes_req_ready) begin
        aes_open[o_aes_req.job]  <= 1'b1;
        aes_start[o_aes_req.job] <= aes_wait ? aes_offer : now;
      end

      if (i_gh_rsp_valid && o_gh_rsp_ready) begin
        gh_open[i_gh_rsp.job] <= 1'b0;
        if (now - gh_start[i_gh_rsp.job] > gh_max) gh_max <= now - gh_start[i_gh_rsp.job];
      end
      if (o_gh_req_valid && i_gh_req_ready) begin
        gh_open[o_gh_req.job]  <= 1'b1;
        gh_start[o_gh_req.job] <= gh_wait ? gh_offer : now;
      end
    end
  end

  // Count parts still in flight, because a walk can wait on the slowest one
  longint unsigned read_time;
  longint unsigned write_time;
  longint unsigned hash_time;
  longint unsigned aes_time;
  longint unsigned gh_time;
  longint unsigned bound_read;
  longint unsigned bound_write;
  longint unsigned verify_time;
  longint unsigned verify_bound;
  longint unsigned update_bound;

  always_comb begin
    read_time = read_max;
    write_time = write_max;
    aes_time = aes_max;
    gh_time = gh_max;
    if (dn_wait && o_dn_req_valid && o_dn_req.cls == DN_META_RD && now - dn_offer > read_time) begin
      read_time = now - dn_offer;
    end
    if (dn_wait && o_dn_req_valid && o_dn_req.cls == DN_META_WR && now - dn_offer > write_time) begin
      write_time = now - dn_offer;
    end
    if (aes_wait && o_aes_req_valid && now - aes_offer > aes_time) aes_time = now - aes_offer;
    if (gh_wait && o_gh_req_valid && now - gh_offer > gh_time) gh_time = now - gh_offer;
    for (int t = 0; t < TAGS; t++) begin
      if (read_open[t] && now - read_start[t] > read_time) read_time = now - read_start[t];
      if (write_open[t] && now - write_start[t] > write_time) write_time = now - write_start[t];
      if (aes_open[t] && now - aes_start[t] > aes_time) aes_time = now - aes_start[t];
      if (gh_open[t] && now - gh_start[t] > gh_time) gh_time = now - gh_start[t];
    end
    hash_time = gh_time + aes_time;
    if (stated_read != 0) bound_read = stated_read;
    else bound_read = read_time;
    if (stated_write != 0) bound_write = stated_write;
    else bound_write = write_time;

    // One hazard-free verify walk, then the waits the specification allows
    verify_time = 5 * (PICK + 5) + TRIES * bound_read + hash_time + 8 * MSHRS + 5 * (SLOTS - 1) +
        12 + FILL_WAITS * TRIES * bound_write;
    verify_bound = 2 * verify_time + TRIES * bound_write;
    update_bound = UPDATE_STEPS * SLOTS * (PICK + 5 + hash_time + verify_time + TRIES * bound_write) +
        SLOTS - 1;
  end

  // Walks open by tag, timed until the lock
  logic [TAGS-1:0] walk_open;
  logic [TAGS-1:0] walk_update;
  longint unsigned walk_start[TAGS];
  logic walk_late;

  // Longest walks answered, with the bound that held when each answered
  longint unsigned longest_verify = 0;
  longint unsigned longest_verify_bound = 0;
  longint unsigned longest_update = 0;
  longint unsigned longest_update_bound = 0;
  longint unsigned most_read = 0;
  longint unsigned most_write = 0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_open <= '0;
    end else begin
      if (o_walk_rsp_valid && i_walk_rsp_ready) begin
        walk_open[o_walk_rsp.tag] <= 1'b0;
        if (walk_open[o_walk_rsp.tag] && !walk_update[o_walk_rsp.tag] &&
            now - walk_start[o_walk_rsp.tag] > longest_verify) begin
          longest_verify <= now - walk_start[o_walk_rsp.tag];
          longest_verify_bound <= verify_bound;
        end
        if (walk_open[o_walk_rsp.tag] && walk_update[o_walk_rsp.tag] &&
            now - walk_start[o_walk_rsp.tag] > longest_update) begin
          longest_update <= now - walk_start[o_walk_rsp.tag];
          longest_update_bound <= update_bound;
        end
      end
      if (read_time > most_read) most_read <= read_time;
      if (write_time > most_write) most_write <= write_time;
      if (i_walk_req_valid && o_walk_req_ready && i_walk_req.op != WALK_FLUSH) begin
        walk_open[i_walk_req.tag]   <= 1'b1;
        walk_update[i_walk_req.tag] <= (i_walk_req.op == WALK_UPDATE);
        walk_start[i_walk_req.tag]  <= now;
      end
      if (i_locked) begin
        walk_open <= '0;
      end
    end
  end

  always_comb begin
    walk_late = 1'b0;
    for (int t = 0; t < TAGS; t++) begin
      if (walk_open[t] && now - walk_start[t] > (walk_update[t] ? update_bound : verify_bound)) begin
        walk_late = 1'b1;
      end
    end
  end

  // Every verify and update walk answers within the specification's bound
  a_walk_within_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !walk_late)
  else $error("walker bound props: walk open past the specification's bound");

  // Stated DRAM times hold at the walker's master port
  a_read_within_stated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (stated_read == 0) || (read_time <= stated_read))
  else $error("walker bound props: node read open %0d cycles, stated %0d", read_time, stated_read);

  a_write_within_stated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stated_write == 0) || (write_time <= stated_write))
  else
    $error("walker bound props: write-back open %0d cycles, stated %0d", write_time, stated_write);

  // Report the figures the bound was checked with
  final begin
    $display(
        "walker bound props: longest verify walk %0d cycles (bound %0d), update walk %0d (bound %0d), node read %0d, write-back %0d",
        longest_verify, longest_verify_bound, longest_update, longest_update_bound, most_read,
        most_write);
  end

endmodule

bind ume_walker ume_walker_bound_props #(
    .SLOTS   (SLOTS),
    .MSHRS   (MSHRS),
    .WB_DEPTH(WB_DEPTH)
) u_bound_props (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_locked        (i_locked),
    .i_walk_req_valid(i_walk_req_valid),
    .o_walk_req_ready(o_walk_req_ready),
    .i_walk_req      (i_walk_req),
    .o_walk_rsp_valid(o_walk_rsp_valid),
    .i_walk_rsp_ready(i_walk_rsp_ready),
    .o_walk_rsp      (o_walk_rsp),
    .o_dn_req_valid  (o_dn_req_valid),
    .i_dn_req_ready  (i_dn_req_ready),
    .o_dn_req        (o_dn_req),
    .i_dn_rsp_valid  (i_dn_rsp_valid),
    .i_dn_rsp        (i_dn_rsp),
    .o_aes_req_valid (o_aes_req_valid),
    .i_aes_req_ready (i_aes_req_ready),
    .o_aes_req       (o_aes_req),
    .i_aes_rsp_valid (i_aes_rsp_valid),
    .o_aes_rsp_ready (o_aes_rsp_ready),
    .i_aes_rsp       (i_aes_rsp),
    .o_gh_req_valid  (o_gh_req_valid),
    .i_gh_req_ready  (i_gh_req_ready),
    .o_gh_req        (o_gh_req),
    .i_gh_rsp_valid  (i_gh_rsp_valid),
    .o_gh_rsp_ready  (o_gh_rsp_ready),
    .i_gh_rsp        (i_gh_rsp)
);
