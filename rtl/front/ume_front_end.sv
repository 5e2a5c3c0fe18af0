// Upstream AXI front end

module ume_front_end
  import ume_pkg::*;
  import ume_front_pkg::*;
#(
    parameter int unsigned READ_ENTRIES = RD_ENTRIES,
    parameter int unsigned WRITE_ENTRIES = WR_ENTRIES,
    localparam int unsigned RD_IDX_W = $clog2(READ_ENTRIES),
    localparam int unsigned WR_IDX_W = $clog2(WRITE_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write address
    input  logic                i_s_awvalid,
    output logic                o_s_awready,
    input  logic [    ID_W-1:0] i_s_awid,
    input  logic [  ADDR_W-1:0] i_s_awaddr,
    input  logic [         7:0] i_s_awlen,
    input  logic [         2:0] i_s_awsize,
    input  logic [         1:0] i_s_awburst,
    input  logic                i_s_awlock,
    input  logic [         3:0] i_s_awcache,
    input  logic [         2:0] i_s_awprot,
    input  logic [         3:0] i_s_awqos,
    input  logic [KEY_ID_W-1:0] i_s_awuser,

    // Write data
    input  logic              i_s_wvalid,
    output logic              o_s_wready,
    input  logic [DATA_W-1:0] i_s_wdata,
    input  logic [STRB_W-1:0] i_s_wstrb,
    input  logic              i_s_wlast,

    // Write response
    output logic            o_s_bvalid,
    input  logic            i_s_bready,
    output logic [ID_W-1:0] o_s_bid,
    output logic [     1:0] o_s_bresp,

    // Read address
    input  logic                i_s_arvalid,
    output logic                o_s_arready,
    input  logic [    ID_W-1:0] i_s_arid,
    input  logic [  ADDR_W-1:0] i_s_araddr,
    input  logic [         7:0] i_s_arlen,
    input  logic [         2:0] i_s_arsize,
    input  logic [         1:0] i_s_arburst,
    input  logic                i_s_arlock,
    input  logic [         3:0] i_s_arcache,
    input  logic [         2:0] i_s_arprot,
    input  logic [         3:0] i_s_arqos,
    input  logic [KEY_ID_W-1:0] i_s_aruser,

    // Read data
    output logic              o_s_rvalid,
    input  logic              i_s_rready,
    output logic [  ID_W-1:0] o_s_rid,
    output logic [DATA_W-1:0] o_s_rdata,
    output logic [       1:0] o_s_rresp,
    output logic              o_s_rlast,

    // Engine state
    input cfg_t                        i_cfg,
    input logic                        i_locked,
    input logic                        i_tree_valid,
    input logic      [   NUM_KEYS-1:0] i_slot_valid,
    input logic      [   NUM_KEYS-1:0] i_slot_hold,
    input logic      [   NUM_KEYS-1:0] i_slot_start,
    input logic                        i_init_begin,
    input logic                        i_init_accepted,
    input logic                        i_init_active,
    input logic                        i_init_closed,
    input page_idx_t                   i_init_page,
    input logic      [WIN_PAGES_W-1:0] i_init_pages,

    // Line operations to the tracker
    output logic                        o_rd_alloc_valid,
    input  logic                        i_rd_alloc_ready,
    input  logic                        i_rd_all_held,
    output trk_alloc_t                  o_rd_alloc,
    output logic       [      ID_W-1:0] o_rd_alloc_id,
    output logic                        o_rd_alloc_last,
    output logic                        o_rd_alloc_early,
    input  logic       [  RD_IDX_W-1:0] i_rd_alloc_idx,
    output logic                        o_wr_alloc_valid,
    input  logic                        i_wr_alloc_ready,
    output trk_alloc_t                  o_wr_alloc,
    output logic       [      ID_W-1:0] o_wr_alloc_id,
    output logic                        o_wr_alloc_early,
    input  logic       [  WR_IDX_W-1:0] i_wr_alloc_idx,
    output logic                        o_wr_data_valid,
    output logic       [  WR_IDX_W-1:0] o_wr_data_idx,
    output line_t                       o_wr_data,
    output logic       [LINE_BYTES-1:0] o_wr_strb,

    // Line completions from the tracker
    input  logic                i_rd_rsp_valid,
    output logic                o_rd_rsp_ready,
    input  logic [RD_IDX_W-1:0] i_rd_rsp_idx,
    input  line_t               i_rd_rsp_data,
    input  axi_resp_e           i_rd_rsp_resp,
    input  logic                i_wr_rsp_valid,
    output logic                o_wr_rsp_ready,
    input  logic [WR_IDX_W-1:0] i_wr_rsp_idx,
    input  axi_resp_e           i_wr_rsp_resp,

    // Refused lines, for the statistics
    output logic    o_rd_refuse_valid,
    output refuse_e o_rd_refuse_reason,
    output logic    o_wr_refuse_valid,
    output refuse_e o_wr_refuse_reason,

    output logic [NUM_KEYS-1:0] o_slot_busy,
    output logic                o_init_early,
    output logic                o_init_early_rd,
    output logic                o_busy
);

  // -------------------------------------------------------------------------
  // Address queues
  // -------------------------------------------------------------------------

  burst_t ar_in;
  burst_t aw_in;
  burst_t ar_slice_r;
  burst_t aw_slice_r;
  logic ar_slice_valid_r;
  logic aw_slice_valid_r;
  logic ar_slice_older_r;
  logic ar_load;
  logic aw_load;
  burst_t ar_q_r[2];
  burst_t aw_q_r[2];
  logic [1:0] ar_count_r;
  logic [1:0] aw_count_r;
  logic ar_push;
  logic ar_pop;
  logic aw_push;
  logic aw_pop;
  logic ar_conflict;
  logic aw_conflict;
  logic aw_slice_refused;
  logic [1:0] aw_queue_refused;
  logic aw_refused;
  logic ar_slice_deciding;
  logic aw_slice_deciding;
  logic [NUM_KEYS-1:0] slot_gen_r;

  split_t ar_sp_r;
  split_t aw_sp_r;
  logic ar_sp_valid_r;
  logic aw_sp_valid_r;
  logic ar_advance;
  logic aw_advance;


  // Count reloads of each slot, so a request knows which reload it came in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_gen_r <= '0;
    end else begin
      slot_gen_r <= slot_gen_r ^ i_slot_start;
    end
  end

  assign ar_in = '{
          id: i_s_arid,
          addr: i_s_araddr,
          len: i_s_arlen,
          size: i_s_arsize,
          burst: i_s_arburst,
          key_id: i_s_aruser,
          late: i_slot_hold[i_s_aruser] || i_slot_start[i_s_aruser],
          gen: slot_gen_r[i_s_aruser] ^ i_slot_start[i_s_aruser],
          tree_valid: i_tree_valid,
          first_line:
          burst_lines
          (
              i_s_araddr[OFS_W-1:0], i_s_arlen, i_s_arsize, i_s_arburst
          ) [
          11
          :
          6
          ],
          last_line: burst_lines(i_s_araddr[OFS_W-1:0], i_s_arlen, i_s_arsize, i_s_arburst) [5:0]
      };
  assign aw_in = '{
          id: i_s_awid,
          addr: i_s_awaddr,
          len: i_s_awlen,
          size: i_s_awsize,
          burst: i_s_awburst,
          key_id: i_s_awuser,
          late: i_slot_hold[i_s_awuser] || i_slot_start[i_s_awuser],
          gen: slot_gen_r[i_s_awuser] ^ i_slot_start[i_s_awuser],
          tree_valid: i_tree_valid,
          first_line:
          burst_lines
          (
              i_s_awaddr[OFS_W-1:0], i_s_awlen, i_s_awsize, i_s_awburst
          ) [
          11
          :
          6
          ],
          last_line: burst_lines(i_s_awaddr[OFS_W-1:0], i_s_awlen, i_s_awsize, i_s_awburst) [5:0]
      };

  // Register every request before the overlap compare, so that no ready
  // depends on the address presented with it. The slices are one deep and
  // empty into the queues in the cycle they fill, so each channel still
  // takes one address a cycle.
  assign o_s_arready = i_rst_n && (!ar_slice_valid_r || ar_push);
  assign o_s_awready = i_rst_n && (!aw_slice_valid_r || aw_push);
  assign ar_load = i_s_arvalid && o_s_arready;
  assign aw_load = i_s_awvalid && o_s_awready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_slice_valid_r <= 1'b0;
      aw_slice_valid_r <= 1'b0;
      ar_slice_older_r <= 1'b0;
    end else begin
      ar_slice_valid_r <= ar_load || (ar_slice_valid_r && !ar_push);
      aw_slice_valid_r <= aw_load || (aw_slice_valid_r && !aw_push);

      // Order of the two slices, an AR beside an AW in one cycle being younger
      if (aw_load) begin
        ar_slice_older_r <= !ar_load;
      end else if (ar_load) begin
        ar_slice_older_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_slice_r <= ar_in;
    end
    if (aw_load) begin
      aw_slice_r <= aw_in;
    end
  end

  // Hold an AR that meets an older write not yet allocated, and likewise for
  // AW. Bursts already queued on the other channel are older or do not meet
  // this one, because the younger of two meeting bursts never leaves its slice
  // before the older one is allocated. The one exception is an AR that passes
  // a write refused for initialization, which changes nothing. The write then
  // waits for that AR instead, which costs it nothing.
  always_comb begin
    ar_conflict = 1'b0;
    for (int q = 0; q < 2; q++) begin
      if (aw_count_r > 2'(q) && !aw_queue_refused[q] && ranges_meet(
              ar_slice_r.addr[ADDR_W-1:PAGE_OFS_W],
              ar_slice_r.first_line,
              ar_slice_r.last_line,
              aw_q_r[q].addr[ADDR_W-1:PAGE_OFS_W],
              aw_q_r[q].first_line,
              aw_q_r[q].last_line
          )) begin
        ar_conflict = 1'b1;
      end
    end
    if (aw_sp_valid_r && !aw_refused && ranges_meet(
            ar_slice_r.addr[ADDR_W-1:PAGE_OFS_W],
            ar_slice_r.first_line,
            ar_slice_r.last_line,
            aw_sp_r.page_addr,
            aw_sp_r.first_line,
            aw_sp_r.last_line
        )) begin
      ar_conflict = 1'b1;
    end
    if (aw_slice_valid_r && !ar_slice_older_r && !aw_slice_refused && ranges_meet(
            ar_slice_r.addr[ADDR_W-1:PAGE_OFS_W],
            ar_slice_r.first_line,
            ar_slice_r.last_line,
            aw_slice_r.addr[ADDR_W-1:PAGE_OFS_W],
            aw_slice_r.first_line,
            aw_slice_r.last_line
        )) begin
      ar_conflict = 1'b1;
    end
  end

  always_comb begin
    aw_conflict = 1'b0;
    for (int q = 0; q < 2; q++) begin
      if (ar_count_r > 2'(q) && ranges_meet(
              aw_slice_r.addr[ADDR_W-1:PAGE_OFS_W],
              aw_slice_r.first_line,
              aw_slice_r.last_line,
              ar_q_r[q].addr[ADDR_W-1:PAGE_OFS_W],
              ar_q_r[q].first_line,
              ar_q_r[q].last_line
          )) begin
        aw_conflict = 1'b1;
      end
    end
    if (ar_sp_valid_r && ranges_meet(
            aw_slice_r.addr[ADDR_W-1:PAGE_OFS_W],
            aw_slice_r.first_line,
            aw_slice_r.last_line,
            ar_sp_r.page_addr,
            ar_sp_r.first_line,
            ar_sp_r.last_line
        )) begin
      aw_conflict = 1'b1;
    end
    if (ar_slice_valid_r && ar_slice_older_r && ranges_meet(
            aw_slice_r.addr[ADDR_W-1:PAGE_OFS_W],
            aw_slice_r.first_line,
            aw_slice_r.last_line,
            ar_slice_r.addr[ADDR_W-1:PAGE_OFS_W],
            ar_slice_r.first_line,
            ar_slice_r.last_line
        )) begin
      aw_conflict = 1'b1;
    end
  end

  // Move a slice into its queue once its refusal is decided
  assign ar_push = ar_slice_valid_r && (ar_count_r != 2'd2) && !ar_conflict && !ar_slice_deciding;
  assign aw_push = aw_slice_valid_r && (aw_count_r != 2'd2) && !aw_conflict && !aw_slice_deciding;

  // Move the queue head into the split register when it empties
  assign ar_pop = (ar_count_r != 2'd0) && (!ar_sp_valid_r || (ar_advance && ar_sp_r.last));
  assign aw_pop = (aw_count_r != 2'd0) && (!aw_sp_valid_r || (aw_advance && aw_sp_r.last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_count_r <= '0;
      aw_count_r <= '0;
    end else begin
      ar_count_r <= ar_count_r + 2'(ar_push) - 2'(ar_pop);
      aw_count_r <= aw_count_r + 2'(aw_push) - 2'(aw_pop);
    end
  end

  // Fill the head from the slice when the queue is empty or empties now, so
  // that the late pop only steers the last mux of each entry
  always_ff @(posedge i_clk) begin
    if (ar_push && ((ar_count_r == 2'd0) || ar_pop)) begin
      ar_q_r[0] <= ar_slice_r;
    end else if (ar_pop) begin
      ar_q_r[0] <= ar_q_r[1];
    end
    if (ar_push && (ar_count_r == 2'd1) && !ar_pop) begin
      ar_q_r[1] <= ar_slice_r;
    end
    if (aw_push && ((aw_count_r == 2'd0) || aw_pop)) begin
      aw_q_r[0] <= aw_slice_r;
    end else if (aw_pop) begin
      aw_q_r[0] <= aw_q_r[1];
    end
    if (aw_push && (aw_count_r == 2'd1) && !aw_pop) begin
      aw_q_r[1] <= aw_slice_r;
    end
  end

  // -------------------------------------------------------------------------
  // Split registers
  // -------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_sp_valid_r <= 1'b0;
      aw_sp_valid_r <= 1'b0;
    end else begin
      if (ar_pop) begin
        ar_sp_valid_r <= 1'b1;
      end else if (ar_advance && ar_sp_r.last) begin
        ar_sp_valid_r <= 1'b0;
      end
      if (aw_pop) begin
        aw_sp_valid_r <= 1'b1;
      end else if (aw_advance && aw_sp_r.last) begin
        aw_sp_valid_r <= 1'b0;
      end
    end
  end

  // Keep the current operation in the register, so that no adder chain
  // lies between one operation and the next
  always_ff @(posedge i_clk) begin
    if (ar_pop) begin
      ar_sp_r <= split_load(ar_q_r[0], 1'b0, i_cfg.win_base, i_cfg.win_pages, i_cfg.meta_base);
    end else if (ar_advance) begin
      ar_sp_r <= split_step(ar_sp_r);
    end
    if (aw_pop) begin
      aw_sp_r <= split_load(aw_q_r[0], 1'b1, i_cfg.win_base, i_cfg.win_pages, i_cfg.meta_base);
    end else if (aw_advance) begin
      aw_sp_r <= split_step(aw_sp_r);
    end
  end

  // Select the slot flags of the next line operation a cycle ahead, so that
  // no slot select lies on the allocation path. A line then sees its slot as
  // it was a cycle earlier, which delays a hold, its release or a new key by
  // one cycle.
  logic ar_slot_valid_r;
  logic aw_slot_valid_r;
  logic ar_slot_waits_r;
  logic aw_slot_waits_r;

  function automatic logic slot_waits(input logic late, input logic gen, input key_id_t key_id,
                                      input logic [NUM_KEYS-1:0] hold,
                                      input logic [NUM_KEYS-1:0] gen_now);
    return hold[key_id] && reload_waits(late, gen, gen_now[key_id]);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_slot_valid_r <= 1'b0;
      aw_slot_valid_r <= 1'b0;
      ar_slot_waits_r <= 1'b0;
      aw_slot_waits_r <= 1'b0;
    end else begin
      ar_slot_valid_r <= ar_pop ? i_slot_valid[ar_q_r[0].key_id] : i_slot_valid[ar_sp_r.key_id];
      aw_slot_valid_r <= aw_pop ? i_slot_valid[aw_q_r[0].key_id] : i_slot_valid[aw_sp_r.key_id];
      ar_slot_waits_r <= ar_pop ? slot_waits(
          ar_q_r[0].late, ar_q_r[0].gen, ar_q_r[0].key_id, i_slot_hold, slot_gen_r
      ) : slot_waits(
          ar_sp_r.late, ar_sp_r.gen, ar_sp_r.key_id, i_slot_hold, slot_gen_r
      );
      aw_slot_waits_r <= aw_pop ? slot_waits(
          aw_q_r[0].late, aw_q_r[0].gen, aw_q_r[0].key_id, i_slot_hold, slot_gen_r
      ) : slot_waits(
          aw_sp_r.late, aw_sp_r.gen, aw_sp_r.key_id, i_slot_hold, slot_gen_r
      );
    end
  end

  // Initialization region
  // The bounds are registered to keep their adders off the compares, so they
  // lag the command's region by a cycle. The region and the window base do
  // not move from the cycle after a start to the cycle after the region
  // closes.
  logic [REGION_W-1:0] init_lo_r;
  logic [REGION_W-1:0] init_hi_r;
  logic init_region_r;
  logic init_refusing;
  logic init_first;

  always_ff @(posedge i_clk) begin
    init_lo_r <= REGION_W'(i_cfg.win_base) + REGION_W'(i_init_page);
    init_hi_r <= REGION_W'(i_cfg.win_base) + REGION_W'(i_init_page) + REGION_W'(i_init_pages);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_region_r <= 1'b0;
    end else begin
      init_region_r <= i_init_active;
    end
  end

  // Refuse the region to requests accepted from the check of an accepted
  // start to the cycle after the region closes, which is the last cycle of
  // STATUS.INIT_BUSY. A request accepted in the start cycle is refused only
  // if the check then accepts the start.
  assign init_refusing = i_init_accepted || i_init_active || init_region_r;
  assign init_first = i_init_active && !init_region_r;

  // -------------------------------------------------------------------------
  // Read line operations
  // -------------------------------------------------------------------------

  refuse_e ar_refuse;
  logic ar_early;
  logic ar_refused;
  logic ar_in_region;
  logic ar_init_hit;
  logic ar_hold;
  logic rd_alloc_fire;
  rd_desc_t rd_desc_in;

  // Refuse a line of a request accepted while the region was refused, or of
  // an earlier one that reaches the region after the drain
  assign ar_init_hit = ar_refused || (i_init_active && i_init_closed && ar_early && ar_in_region);

  // Refuse for no tree by TREE_VALID as it was when the request was accepted,
  // because a whole-window start clears it under requests served ahead of the command
  assign ar_refuse = line_refusal(
      ar_sp_r.prot,
      ar_sp_r.meta,
      ar_sp_r.bad,
      i_locked,
      ar_sp_r.tree_valid,
      ar_slot_valid_r,
      ar_init_hit
  );
  // Hold a request that arrived while its slot reloads. One that arrived
  // before goes on with the old slot state, and the slot waits for it.
  assign ar_hold = ar_sp_r.prot && !i_locked && ar_sp_r.tree_valid && ar_slot_waits_r;

  assign o_rd_alloc_valid = ar_sp_valid_r && !ar_hold;
  assign o_rd_alloc.cls = (ar_refuse != REFUSE_NONE) ? TRK_REFUSED : (ar_sp_r.prot ? TRK_PROT : TRK_PASS);
  assign o_rd_alloc.line_addr = {ar_sp_r.page_addr, ar_sp_r.offset[OFS_W-1:LINE_OFS_W]};
  assign o_rd_alloc.page = ar_sp_r.page_idx;
  assign o_rd_alloc.line = ar_sp_r.offset[OFS_W-1:LINE_OFS_W];
  assign o_rd_alloc.key_id = ar_sp_r.key_id;
  assign rd_alloc_fire = o_rd_alloc_valid && i_rd_alloc_ready;
  assign ar_advance = rd_alloc_fire;


  assign rd_desc_in = '{
          id: ar_sp_r.id,
          offset: ar_sp_r.offset[LINE_OFS_W-1:0],
          size: ar_sp_r.size,
          beats: ar_sp_r.beats,
          wrap_mask: ar_sp_r.wrap_mask,
          last: ar_sp_r.last
      };

  assign o_rd_alloc_id = ar_sp_r.id;
  assign o_rd_alloc_last = ar_sp_r.last;
  assign o_rd_alloc_early = ar_early;

  // -------------------------------------------------------------------------
  // Write line operations
  // -------------------------------------------------------------------------

  refuse_e aw_refuse;
  logic aw_early;
  logic aw_in_region;
  logic aw_init_hit;
  logic aw_hold;
  logic wr_alloc_fire;
  wr_desc_t wr_desc_in;
  wr_wait_t wq_in;
  wr_wait_t wq_head;
  logic wq_empty;
  logic wq_full;
  logic wq_push;
  logic wq_pop;

  assign aw_init_hit = aw_refused || (i_init_active && i_init_closed && aw_early && aw_in_region);
  assign aw_refuse = line_refusal(
      aw_sp_r.prot,
      aw_sp_r.meta,
      aw_sp_r.bad,
      i_locked,
      aw_sp_r.tree_valid,
      aw_slot_valid_r,
      aw_init_hit
  );
  assign aw_hold = aw_sp_r.prot && !i_locked && aw_sp_r.tree_valid && aw_slot_waits_r;

  // Give each line its entry as the AW is split, so its counter and pads
  // are ready by the time its data arrives. A held first part takes no
  // entry, only a place in the beat queue.
  assign o_wr_alloc_valid = aw_sp_valid_r && !aw_sp_r.held && !aw_hold && !wq_full;
  assign o_wr_alloc.cls = (aw_refuse != REFUSE_NONE) ? TRK_REFUSED : (aw_sp_r.prot ? TRK_PROT : TRK_PASS);
  assign o_wr_alloc.line_addr = {aw_sp_r.page_addr, aw_sp_r.offset[OFS_W-1:LINE_OFS_W]};
  assign o_wr_alloc.page = aw_sp_r.page_idx;
  assign o_wr_alloc.line = aw_sp_r.offset[OFS_W-1:LINE_OFS_W];
  assign o_wr_alloc.key_id = aw_sp_r.key_id;
  assign o_wr_alloc_id = aw_sp_r.id;
  assign o_wr_alloc_early = aw_early;
  assign wr_alloc_fire = o_wr_alloc_valid && i_wr_alloc_ready;
  assign aw_advance = wr_alloc_fire || (aw_sp_valid_r && aw_sp_r.held && !wq_full);
  assign wq_push = aw_advance;

  // Report refused lines a cycle late, from registers, for the statistics
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_refuse_valid <= 1'b0;
      o_wr_refuse_valid <= 1'b0;
    end else begin
      o_rd_refuse_valid <= rd_alloc_fire && (ar_refuse != REFUSE_NONE);
      o_wr_refuse_valid <= wr_alloc_fire && (aw_refuse != REFUSE_NONE);
    end
  end

  always_ff @(posedge i_clk) begin
    o_rd_refuse_reason <= ar_refuse;
    o_wr_refuse_reason <= aw_refuse;
  end

  assign wr_desc_in = '{id: aw_sp_r.id, last: aw_sp_r.last};

  // Lines waiting for their W beats, in burst order
  assign wq_in = '{
          idx: (TRK_TAG_W - 2)'(i_wr_alloc_idx),
          offset: aw_sp_r.offset[LINE_OFS_W-1:0],
          size: aw_sp_r.size,
          wrap_mask: aw_sp_r.wrap_mask,
          beats: aw_sp_r.beats,
          held: aw_sp_r.held,
          rejoin: aw_sp_r.rejoin && aw_sp_r.last,
          last: aw_sp_r.last
      };

  ume_front_fifo #(
      .DEPTH(WRITE_ENTRIES + 1),
      .WIDTH($bits(wr_wait_t))
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (wq_push),
      .i_data (wq_in),
      .i_pop  (wq_pop),
      .o_data (wq_head),
      .o_empty(wq_empty),
      .o_full (wq_full)
  );

  // -------------------------------------------------------------------------
  // Write data into lines
  // -------------------------------------------------------------------------

  logic [BEATS_W-1:0] asm_count_r;
  line_ofs_t asm_offset_r;
  line_t asm_data_r;
  logic [LINE_BYTES-1:0] asm_strb_r;
  line_ofs_t asm_offset;
  logic asm_last_beat;
  logic w_fire;
  line_t asm_data_nxt;
  logic [LINE_BYTES-1:0] asm_strb_nxt;
  logic wd_valid_r;
  logic [WR_IDX_W-1:0] wd_idx_r;
  line_t wd_data_r;
  logic [LINE_BYTES-1:0] wd_strb_r;
  line_t held_data_r;
  logic [LINE_BYTES-1:0] held_strb_r;

  assign asm_offset = (asm_count_r == '0) ? wq_head.offset : asm_offset_r;
  assign asm_last_beat = (asm_count_r + 1'b1) == wq_head.beats;
  assign o_s_wready = i_rst_n && !wq_empty;
  assign w_fire = i_s_wvalid && o_s_wready;
  assign wq_pop = w_fire && asm_last_beat;

  // Merge the beat into its half of the line, bytes without strobes are zero
  always_comb begin
    asm_data_nxt = asm_data_r;
    asm_strb_nxt = asm_strb_r;
    if (asm_count_r == '0) begin
      asm_data_nxt = wq_head.rejoin ? held_data_r : '0;
      asm_strb_nxt = wq_head.rejoin ? held_strb_r : '0;
    end
    for (int b = 0; b < STRB_W; b++) begin
      if (i_s_wstrb[b]) begin
        asm_data_nxt[(asm_offset[LINE_OFS_W-1]?DATA_W : 0)+8*b+:8] = i_s_wdata[8*b+:8];
        asm_strb_nxt[(asm_offset[LINE_OFS_W-1]?STRB_W : 0)+b] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asm_count_r <= '0;
    end else if (w_fire) begin
      asm_count_r <= asm_last_beat ? '0 : asm_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_fire) begin
      asm_data_r   <= asm_data_nxt;
      asm_strb_r   <= asm_strb_nxt;
      asm_offset_r <= step_offset(asm_offset, wq_head.size, wq_head.wrap_mask);
    end
  end

  // Keep a held first part until the burst comes back to its line
  always_ff @(posedge i_clk) begin
    if (wq_pop && wq_head.held) begin
      held_data_r <= asm_data_nxt;
      held_strb_r <= asm_strb_nxt;
    end
  end

  // Hand a complete line to its entry in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wd_valid_r <= 1'b0;
    end else begin
      wd_valid_r <= wq_pop && !wq_head.held;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wq_pop) begin
      wd_idx_r  <= WR_IDX_W'(wq_head.idx);
      wd_data_r <= asm_data_nxt;
      wd_strb_r <= asm_strb_nxt;
    end
  end

  assign o_wr_data_valid = wd_valid_r;
  assign o_wr_data_idx = wd_idx_r;
  assign o_wr_data = wd_data_r;
  assign o_wr_strb = wd_strb_r;

  // -------------------------------------------------------------------------
  // Read beats and write responses
  // -------------------------------------------------------------------------

  logic rsp_busy;

  ume_front_rsp #(
      .READ_ENTRIES (READ_ENTRIES),
      .WRITE_ENTRIES(WRITE_ENTRIES)
  ) u_rsp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_alloc    (rd_alloc_fire),
      .i_rd_alloc_idx(i_rd_alloc_idx),
      .i_rd_desc     (rd_desc_in),
      .i_wr_alloc    (wr_alloc_fire),
      .i_wr_alloc_idx(i_wr_alloc_idx),
      .i_wr_desc     (wr_desc_in),
      .i_rd_rsp_valid(i_rd_rsp_valid),
      .o_rd_rsp_ready(o_rd_rsp_ready),
      .i_rd_rsp_idx  (i_rd_rsp_idx),
      .i_rd_rsp_data (i_rd_rsp_data),
      .i_rd_rsp_resp (i_rd_rsp_resp),
      .i_wr_rsp_valid(i_wr_rsp_valid),
      .o_wr_rsp_ready(o_wr_rsp_ready),
      .i_wr_rsp_idx  (i_wr_rsp_idx),
      .i_wr_rsp_resp (i_wr_rsp_resp),
      .o_s_rvalid    (o_s_rvalid),
      .i_s_rready    (i_s_rready),
      .o_s_rid       (o_s_rid),
      .o_s_rdata     (o_s_rdata),
      .o_s_rresp     (o_s_rresp),
      .o_s_rlast     (o_s_rlast),
      .o_s_bvalid    (o_s_bvalid),
      .i_s_bready    (i_s_bready),
      .o_s_bid       (o_s_bid),
      .o_s_bresp     (o_s_bresp),
      .o_busy        (rsp_busy)
  );

  // Slots that requests taken before a reload still wait to use
  logic [1:0] ar_q_waits;
  logic [1:0] aw_q_waits;

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      ar_q_waits[q] = reload_waits(ar_q_r[q].late, ar_q_r[q].gen, slot_gen_r[ar_q_r[q].key_id]);
      aw_q_waits[q] = reload_waits(aw_q_r[q].late, aw_q_r[q].gen, slot_gen_r[aw_q_r[q].key_id]);
    end
  end

  always_comb begin
    o_slot_busy = '0;
    if (ar_slice_valid_r &&
        !reload_waits(ar_slice_r.late, ar_slice_r.gen, slot_gen_r[ar_slice_r.key_id])) begin
      o_slot_busy[ar_slice_r.key_id] = 1'b1;
    end
    if (aw_slice_valid_r &&
        !reload_waits(aw_slice_r.late, aw_slice_r.gen, slot_gen_r[aw_slice_r.key_id])) begin
      o_slot_busy[aw_slice_r.key_id] = 1'b1;
    end
    for (int q = 0; q < 2; q++) begin
      if (ar_count_r > 2'(q) && !ar_q_waits[q]) o_slot_busy[ar_q_r[q].key_id] = 1'b1;
      if (aw_count_r > 2'(q) && !aw_q_waits[q]) o_slot_busy[aw_q_r[q].key_id] = 1'b1;
    end
    if (ar_sp_valid_r && !reload_waits(ar_sp_r.late, ar_sp_r.gen, slot_gen_r[ar_sp_r.key_id])) begin
      o_slot_busy[ar_sp_r.key_id] = 1'b1;
    end
    if (aw_sp_valid_r && !reload_waits(aw_sp_r.late, aw_sp_r.gen, slot_gen_r[aw_sp_r.key_id])) begin
      o_slot_busy[aw_sp_r.key_id] = 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Initialization marks
  // -------------------------------------------------------------------------

  // An AR accepted before INIT_BUSY rose is served, and the command's drain
  // waits until it has left the front end. The drain does not wait for a
  // channel whose head is held for a key reload, because the reload may itself
  // wait for the command, nor for the ARs while every read entry waits for
  // write data that the master may hold back. Such a request is refused if it
  // reaches the region after the drain. An AW of the region accepted before
  // INIT_BUSY rose has no write data in yet, so it is refused, and a request
  // accepted while INIT_BUSY is set carries its refusal from the slice.
  //
  // The drain does not count an AR that waits in its slice for an older AW
  // either. From the second cycle of the region every such AW of the region
  // is refused and holds no AR, so the AR and its AW lie elsewhere, and the
  // AW may wait for write data. The drain takes its snapshot no earlier.
  logic ar_head_held;
  logic aw_head_held;
  logic ar_slice_early;
  logic aw_slice_early;
  logic ar_queue_early;
  logic aw_queue_early;
  logic ar_rest_early;
  logic aw_rest_early;
  logic ar_entries_held;
  logic ar_slice_refused;
  logic [1:0] ar_queue_refused;
  logic [1:0][PAGE_ADDR_W-1:0] ar_queue_page;
  logic [1:0][PAGE_ADDR_W-1:0] aw_queue_page;

  // Pick the page of each queued burst
  always_comb begin
    for (int q = 0; q < 2; q++) begin
      ar_queue_page[q] = ar_q_r[q].addr[ADDR_W-1:PAGE_OFS_W];
      aw_queue_page[q] = aw_q_r[q].addr[ADDR_W-1:PAGE_OFS_W];
    end
  end

  ume_front_init_mark #(
      .LATCH_EARLY(1'b0)
  ) u_ar_mark (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_begin     (i_init_begin),
      .i_init_accepted  (i_init_accepted),
      .i_init_refusing  (init_refusing),
      .i_init_first     (init_first),
      .i_region_lo      (init_lo_r),
      .i_region_hi      (init_hi_r),
      .i_init_page      (i_init_page),
      .i_init_pages     (i_init_pages),
      .i_load           (ar_load),
      .i_slice_page     (ar_slice_r.addr[ADDR_W-1:PAGE_OFS_W]),
      .i_push           (ar_push),
      .i_pop            (ar_pop),
      .i_count          (ar_count_r),
      .i_queue_page     (ar_queue_page),
      .i_split_addr     (ar_sp_r.page_addr),
      .i_split_page     (ar_sp_r.page_idx),
      .o_slice_deciding (ar_slice_deciding),
      .o_slice_early    (ar_slice_early),
      .o_slice_refused  (ar_slice_refused),
      .o_queue_early    (ar_queue_early),
      .o_queue_refused  (ar_queue_refused),
      .o_split_early    (ar_early),
      .o_split_refused  (ar_refused),
      .o_split_in_region(ar_in_region)
  );

  ume_front_init_mark #(
      .LATCH_EARLY(1'b1)
  ) u_aw_mark (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_begin     (i_init_begin),
      .i_init_accepted  (i_init_accepted),
      .i_init_refusing  (init_refusing),
      .i_init_first     (init_first),
      .i_region_lo      (init_lo_r),
      .i_region_hi      (init_hi_r),
      .i_init_page      (i_init_page),
      .i_init_pages     (i_init_pages),
      .i_load           (aw_load),
      .i_slice_page     (aw_slice_r.addr[ADDR_W-1:PAGE_OFS_W]),
      .i_push           (aw_push),
      .i_pop            (aw_pop),
      .i_count          (aw_count_r),
      .i_queue_page     (aw_queue_page),
      .i_split_addr     (aw_sp_r.page_addr),
      .i_split_page     (aw_sp_r.page_idx),
      .o_slice_deciding (aw_slice_deciding),
      .o_slice_early    (aw_slice_early),
      .o_slice_refused  (aw_slice_refused),
      .o_queue_early    (aw_queue_early),
      .o_queue_refused  (aw_queue_refused),
      .o_split_early    (aw_early),
      .o_split_refused  (aw_refused),
      .o_split_in_region(aw_in_region)
  );

  assign ar_head_held = ar_sp_valid_r && ar_hold;
  assign aw_head_held = aw_sp_valid_r && aw_hold;
  assign ar_rest_early = (ar_sp_valid_r && ar_early) || ar_queue_early;
  assign ar_entries_held = i_rd_all_held && ar_sp_valid_r && !i_rd_alloc_ready;
  assign aw_rest_early = (aw_sp_valid_r && aw_early) || aw_queue_early;

  // Report the early requests of each channel
  assign o_init_early_rd = !ar_head_held && !ar_entries_held && (ar_rest_early ||
      (ar_slice_valid_r && ar_slice_early && !ar_conflict));
  assign o_init_early = o_init_early_rd || (!aw_head_held && (aw_rest_early ||
      (aw_slice_valid_r && aw_slice_early && !(aw_conflict && ar_head_held))));

  assign o_busy = ar_slice_valid_r || aw_slice_valid_r || (ar_count_r != '0) ||
      (aw_count_r != '0) || ar_sp_valid_r || aw_sp_valid_r || !wq_empty ||
      wd_valid_r || rsp_busy;

  // Read refusals are taken from the split register alone
  logic unused_marks;
  assign unused_marks = ^{ar_slice_refused, ar_queue_refused};

  // Exclusive, cache, protection and QoS attributes do not change the service
  logic unused_inputs;
  assign unused_inputs = ^{
      i_s_awlock,
      i_s_awcache,
      i_s_awprot,
      i_s_awqos,
      i_s_arlock,
      i_s_arcache,
      i_s_arprot,
      i_s_arqos,
      i_s_wlast,
      i_cfg.arb_data_weight,
      i_cfg.arb_meta_weight,
      i_cfg.arb_meta_credits
  };

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic ar_slice_in_region;
  assign ar_slice_in_region = in_region(ar_slice_r.addr[ADDR_W-1:PAGE_OFS_W], init_lo_r, init_hi_r);

  a_rd_alloc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_alloc_valid && !i_rd_alloc_ready |=> $stable(
      o_rd_alloc.line_addr
  ));
  a_wr_alloc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_alloc_valid && !i_wr_alloc_ready |=> o_wr_alloc_valid && $stable(
      o_wr_alloc.line_addr
  ));
  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_fire |-> (i_s_wlast == (asm_last_beat && wq_head.last)));
  a_run_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_sp_valid_r |-> ar_sp_r.beats != '0);
  a_held_then_rejoin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wq_pop && wq_head.held |-> !wq_head.last);
  a_region_still :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_active || init_region_r |-> $stable(i_init_page) && $stable(i_init_pages) &&
      $stable(i_cfg.win_base));
  a_refused_write_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_alloc_valid && aw_refused && aw_sp_r.prot |-> o_wr_alloc.cls == TRK_REFUSED);
  a_refused_read_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_alloc_valid && ar_refused && ar_sp_r.prot |-> o_rd_alloc.cls == TRK_REFUSED);
  a_no_early_read_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_entries_held |-> !rd_alloc_fire);
  a_held_read_elsewhere :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_active && init_region_r && ar_slice_valid_r && ar_slice_early && ar_conflict |->
      !ar_slice_in_region);
  a_accepted_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_accepted |-> $past(i_init_begin));
`endif

endmodule
