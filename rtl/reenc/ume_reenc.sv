// Minor-overflow re-encryption engine

module ume_reenc
  import ume_pkg::*;
#(
    parameter int unsigned SLOTS   = 4,
    parameter int unsigned RETRIES = DN_RETRIES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,
    input cfg_t i_cfg,
    input logic i_locked,

    // Overflowing page from the counter cache
    input  logic                            i_req_valid,
    output logic                            o_req_ready,
    input  reenc_req_t                      i_req,
    input  logic       [LINE_IN_PAGE_W-1:0] i_req_line,
    output logic                            o_done,
    output page_idx_t                       o_done_page,

    // Old counter copies held in the tracker
    output logic      o_trk_active,
    output page_idx_t o_trk_page,
    input  logic      i_trk_hold,

    // MAC cache
    output logic     o_mac_req_valid,
    input  logic     i_mac_req_ready,
    output mac_req_t o_mac_req,
    input  logic     i_mac_rsp_valid,
    output logic     o_mac_rsp_ready,
    input  mac_rsp_t i_mac_rsp,

    // AES pool
    output logic                     o_aes_req_valid,
    input  logic                     i_aes_req_ready,
    output aes_req_t                 o_aes_req,
    input  logic     [AES_LANES-1:0] i_aes_rsp_valid,
    output logic     [AES_LANES-1:0] o_aes_rsp_ready,
    input  aes_rsp_t [AES_LANES-1:0] i_aes_rsp,

    // GHASH unit
    output logic    o_gh_req_valid,
    input  logic    i_gh_req_ready,
    output gh_req_t o_gh_req,
    input  logic    i_gh_rsp_valid,
    output logic    o_gh_rsp_ready,
    input  gh_rsp_t i_gh_rsp,

    // Downstream arbiter
    output logic    o_dn_req_valid,
    input  logic    i_dn_req_ready,
    output dn_req_t o_dn_req,
    input  logic    i_dn_rsp_valid,
    input  dn_rsp_t i_dn_rsp,

    // Errors and status
    output logic                    o_err_valid,
    output err_evt_t                o_err,
    output logic                    o_busy,
    output logic     [NUM_KEYS-1:0] o_slot_busy,
    output logic                    o_clk_en
);

  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned NEXT_W = LINE_IN_PAGE_W + 1;
  typedef logic [SLOT_W-1:0] slot_idx_t;
  typedef logic [LINE_IN_PAGE_W-1:0] line_idx_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_WAIT,
    ST_RUN
  } state_e;

  function automatic logic [JOB_W-1:0] make_job(input logic kind, input slot_idx_t slot);
    return {kind, (JOB_W - 1)'(slot)};
  endfunction

  function automatic logic [TRK_TAG_W-1:0] make_tag(input logic kind, input slot_idx_t slot);
    return {kind, (TRK_TAG_W - 1)'(slot)};
  endfunction

  // Clock gate over the whole engine
  logic   gclk;
  state_e state_r;
  logic   done_r;
  logic   err_valid_r;

  assign o_clk_en = !i_rst_n || i_req_valid || (state_r != ST_IDLE) || done_r || err_valid_r;

  ume_clock_gate u_clock_gate (
      .i_clk    (i_clk),
      .i_en     (o_clk_en),
      .i_test_en(i_test_en),
      .o_gclk   (gclk)
  );

  // Page registers
  page_idx_t page_r;
  logic [PAGE_ADDR_W-1:0] page_addr_r;
  key_id_t key_id_r;
  major_t old_major_r;
  major_t new_major_r;
  page_minors_t minors_r;
  line_idx_t skip_line_r;
  logic [NEXT_W-1:0] next_line_r;
  logic stop_r;
  logic stop_now;
  logic go;
  logic accept;

  assign o_req_ready = (state_r == ST_IDLE);
  assign accept = i_req_valid && o_req_ready;
  assign stop_now = stop_r || i_locked;
  assign go = !stop_now;

  always_ff @(posedge gclk) begin
    if (accept) begin
      page_r <= i_req.page;
      page_addr_r <= i_cfg.win_base + PAGE_ADDR_W'(i_req.page);
      key_id_r <= i_req.key_id;
      old_major_r <= i_req.old_major;
      new_major_r <= i_req.new_major;
      minors_r <= i_req.old_minor;
      skip_line_r <= i_req_line;
    end
  end

  // Slot outputs
  logic [SLOTS-1:0] read_todo;
  logic [SLOTS-1:0] tag_todo;
  logic [SLOTS-1:0][1:0] pads_todo;
  logic [SLOTS-1:0] old_hash_todo;
  logic [SLOTS-1:0] new_hash_todo;
  logic [SLOTS-1:0] write_todo;
  logic [SLOTS-1:0] store_todo;
  logic [SLOTS-1:0] front_busy;
  logic [SLOTS-1:0] back_busy;
  line_idx_t [SLOTS-1:0] front_line;
  line_idx_t [SLOTS-1:0] back_line;
  minor_t [SLOTS-1:0] slot_minor;
  line_t [SLOTS-1:0] text;
  line_t [SLOTS-1:0] pad;
  mac_t [SLOTS-1:0] tag;
  logic [SLOTS-1:0] tag_fail;
  logic [SLOTS-1:0] read_fatal;
  logic [SLOTS-1:0] write_fatal;

  function automatic line_addr_t slot_addr(input line_idx_t line);
    return {page_addr_r, line};
  endfunction

  // Pick a free slot for the next line
  logic free_any;
  slot_idx_t free_slot;
  logic alloc_go;
  line_idx_t alloc_line;
  logic [NEXT_W-1:0] after_line;
  logic all_issued;

  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!front_busy[s]) begin
        free_any  = 1'b1;
        free_slot = slot_idx_t'(s);
      end
    end
  end

  assign all_issued = next_line_r[LINE_IN_PAGE_W];
  assign alloc_line = next_line_r[LINE_IN_PAGE_W-1:0];
  assign alloc_go   = (state_r == ST_RUN) && go && !all_issued && free_any;
  assign after_line = next_line_r + 1'b1;

  always_ff @(posedge gclk) begin
    if (accept) begin
      next_line_r <= (i_req_line == '0) ? NEXT_W'(1) : '0;
    end else if (alloc_go) begin
      next_line_r <= (after_line == {1'b0, skip_line_r}) ? after_line + 1'b1 : after_line;
    end
  end

  // Issue picks, one request per channel and cycle
  logic aes_valid_r;
  logic aes_load;
  logic aes_pick_any;
  slot_idx_t aes_pick;
  logic aes_pick_kind;
  aes_req_t aes_req_r;

  always_comb begin
    aes_pick_any  = 1'b0;
    aes_pick      = '0;
    aes_pick_kind = 1'b0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (pads_todo[s] != '0) begin
        aes_pick_any  = 1'b1;
        aes_pick      = slot_idx_t'(s);
        aes_pick_kind = !pads_todo[s][0];
      end
    end
  end

  assign aes_load = aes_pick_any && go && (!aes_valid_r || i_aes_req_ready);

  logic gh_valid_r;
  logic gh_load;
  logic gh_pick_any;
  slot_idx_t gh_pick;
  logic gh_pick_kind;
  gh_req_t gh_req_r;

  always_comb begin
    gh_pick_any  = 1'b0;
    gh_pick      = '0;
    gh_pick_kind = 1'b0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (old_hash_todo[s] || new_hash_todo[s]) begin
        gh_pick_any  = 1'b1;
        gh_pick      = slot_idx_t'(s);
        gh_pick_kind = new_hash_todo[s];
      end
    end
  end

  assign gh_load = gh_pick_any && go && (!gh_valid_r || i_gh_req_ready);

  // Writes go ahead of reads on both downstream and MAC ports, so slots drain first
  logic dn_valid_r;
  logic dn_load;
  logic dn_drop;
  logic dn_pick_any;
  slot_idx_t dn_pick;
  logic dn_pick_write;
  slot_idx_t dn_slot_r;
  logic dn_write_r;
  dn_req_t dn_req_r;

  always_comb begin
    dn_pick_any   = 1'b0;
    dn_pick       = '0;
    dn_pick_write = 1'b0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (read_todo[s]) begin
        dn_pick_any = 1'b1;
        dn_pick     = slot_idx_t'(s);
      end
    end
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (write_todo[s]) begin
        dn_pick_any   = 1'b1;
        dn_pick       = slot_idx_t'(s);
        dn_pick_write = 1'b1;
      end
    end
  end

  assign dn_load = dn_pick_any && go && (!dn_valid_r || i_dn_req_ready);
  assign dn_drop = dn_valid_r && stop_now;

  logic mac_valid_r;
  logic mac_load;
  logic mac_drop;
  logic mac_pick_any;
  slot_idx_t mac_pick;
  logic mac_pick_write;
  slot_idx_t mac_slot_r;
  logic mac_write_r;
  mac_req_t mac_req_r;

  always_comb begin
    mac_pick_any   = 1'b0;
    mac_pick       = '0;
    mac_pick_write = 1'b0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (tag_todo[s]) begin
        mac_pick_any = 1'b1;
        mac_pick     = slot_idx_t'(s);
      end
    end
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (store_todo[s]) begin
        mac_pick_any   = 1'b1;
        mac_pick       = slot_idx_t'(s);
        mac_pick_write = 1'b1;
      end
    end
  end

  assign mac_load = mac_pick_any && go && (!mac_valid_r || i_mac_req_ready);
  assign mac_drop = mac_valid_r && stop_now;

  // Request registers
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      aes_valid_r <= 1'b0;
      gh_valid_r  <= 1'b0;
      dn_valid_r  <= 1'b0;
      mac_valid_r <= 1'b0;
    end else begin
      if (aes_load) begin
        aes_valid_r <= 1'b1;
      end else if (i_aes_req_ready) begin
        aes_valid_r <= 1'b0;
      end
      if (gh_load) begin
        gh_valid_r <= 1'b1;
      end else if (i_gh_req_ready) begin
        gh_valid_r <= 1'b0;
      end
      if (dn_load) begin
        dn_valid_r <= 1'b1;
      end else if (i_dn_req_ready || dn_drop) begin
        dn_valid_r <= 1'b0;
      end
      if (mac_load) begin
        mac_valid_r <= 1'b1;
      end else if (i_mac_req_ready || mac_drop) begin
        mac_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge gclk) begin
    if (aes_load) begin
      aes_req_r.job <= make_job(aes_pick_kind, aes_pick);
      aes_req_r.key <= '{tree: 1'b0, slot: key_id_r};
      aes_req_r.raw <= 1'b0;
      aes_req_r.mask <= '1;
      aes_req_r.data <= {
        slot_addr(front_line[aes_pick]),
        aes_pick_kind ? new_major_r : old_major_r,
        aes_pick_kind ? minor_t'(0) : slot_minor[aes_pick],
        32'd0
      };
    end
    if (gh_load) begin
      gh_req_r.job  <= make_job(gh_pick_kind, gh_pick);
      gh_req_r.key  <= '{tree: 1'b0, slot: key_id_r};
      gh_req_r.mode <= GH_MODE_LINE;
      gh_req_r.data <= gh_pick_kind ? pad[gh_pick] : text[gh_pick];
    end
    if (dn_load) begin
      dn_slot_r <= dn_pick;
      dn_write_r <= dn_pick_write;
      dn_req_r.cls <= dn_pick_write ? DN_DATA_WR : DN_DATA_RD;
      dn_req_r.tag <= make_job(dn_pick_write, dn_pick);
      dn_req_r.line_addr <= slot_addr(dn_pick_write ? back_line[dn_pick] : front_line[dn_pick]);
      dn_req_r.data <= dn_pick_write ? pad[dn_pick] : '0;
      dn_req_r.strb <= dn_pick_write ? '1 : '0;
    end
    if (mac_load) begin
      mac_slot_r <= mac_pick;
      mac_write_r <= mac_pick_write;
      mac_req_r.src <= MAC_SRC_REENC;
      mac_req_r.tag <= make_tag(mac_pick_write, mac_pick);
      mac_req_r.write <= mac_pick_write;
      mac_req_r.line <= {page_r, mac_pick_write ? back_line[mac_pick] : front_line[mac_pick]};
      mac_req_r.mac <= mac_pick_write ? tag[mac_pick] : '0;
    end
  end

  // A downstream or MAC request not yet taken is withdrawn on a lock, because no
  // write may reach the window after it. Cipher requests are held as usual.
  assign o_aes_req_valid = aes_valid_r;
  assign o_aes_req = aes_req_r;
  assign o_gh_req_valid = gh_valid_r;
  assign o_gh_req = gh_req_r;
  assign o_dn_req_valid = dn_valid_r && !stop_now;
  assign o_dn_req = dn_req_r;
  assign o_mac_req_valid = mac_valid_r && !stop_now;
  assign o_mac_req = mac_req_r;

  // Every answer is taken at once
  assign o_aes_rsp_ready = '1;
  assign o_gh_rsp_ready = 1'b1;
  assign o_mac_rsp_ready = 1'b1;

  // Line slots
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    ume_reenc_slot #(
        .INDEX  (s),
        .SLOT_W (SLOT_W),
        .RETRIES(RETRIES)
    ) u_slot (
        .i_clk           (gclk),
        .i_rst_n         (i_rst_n),
        .i_stop          (stop_now),
        .i_alloc         (alloc_go && (free_slot == slot_idx_t'(s))),
        .i_alloc_line    (alloc_line),
        .i_alloc_minor   (minors_r[alloc_line]),
        .i_aes_issue     (aes_load && (aes_pick == slot_idx_t'(s))),
        .i_aes_new       (aes_pick_kind),
        .i_gh_issue      (gh_load && (gh_pick == slot_idx_t'(s))),
        .i_gh_new        (gh_pick_kind),
        .i_dn_issue      (dn_load && (dn_pick == slot_idx_t'(s))),
        .i_dn_write      (dn_pick_write),
        .i_dn_drop       (dn_drop && (dn_slot_r == slot_idx_t'(s))),
        .i_dn_drop_write (dn_write_r),
        .i_mac_issue     (mac_load && (mac_pick == slot_idx_t'(s))),
        .i_mac_write     (mac_pick_write),
        .i_mac_drop      (mac_drop && (mac_slot_r == slot_idx_t'(s))),
        .i_mac_drop_write(mac_write_r),
        .i_aes_rsp_valid (i_aes_rsp_valid),
        .i_aes_rsp       (i_aes_rsp),
        .i_gh_rsp_valid  (i_gh_rsp_valid),
        .i_gh_rsp        (i_gh_rsp),
        .i_mac_rsp_valid (i_mac_rsp_valid),
        .i_mac_rsp       (i_mac_rsp),
        .i_dn_rsp_valid  (i_dn_rsp_valid),
        .i_dn_rsp        (i_dn_rsp),
        .o_read_todo     (read_todo[s]),
        .o_tag_todo      (tag_todo[s]),
        .o_pads_todo     (pads_todo[s]),
        .o_old_hash_todo (old_hash_todo[s]),
        .o_new_hash_todo (new_hash_todo[s]),
        .o_write_todo    (write_todo[s]),
        .o_store_todo    (store_todo[s]),
        .o_front_busy    (front_busy[s]),
        .o_back_busy     (back_busy[s]),
        .o_front_line    (front_line[s]),
        .o_back_line     (back_line[s]),
        .o_minor         (slot_minor[s]),
        .o_text          (text[s]),
        .o_pad           (pad[s]),
        .o_tag           (tag[s]),
        .o_tag_fail      (tag_fail[s]),
        .o_read_fatal    (read_fatal[s]),
        .o_write_fatal   (write_fatal[s])
    );
  end

  // Report the first failure, lowest slot first
  logic fatal_any;
  slot_idx_t fatal_slot;
  cause_e fatal_cause;
  err_evt_t err_r;

  always_comb begin
    fatal_any   = 1'b0;
    fatal_slot  = '0;
    fatal_cause = CAUSE_NONE;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (tag_fail[s] || read_fatal[s] || write_fatal[s]) begin
        fatal_any   = 1'b1;
        fatal_slot  = slot_idx_t'(s);
        fatal_cause = tag_fail[s] ? CAUSE_REENC_TAG : CAUSE_DN_FATAL;
      end
    end
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= fatal_any;
    end
  end

  always_ff @(posedge gclk) begin
    if (fatal_any) begin
      err_r.cause <= fatal_cause;
      err_r.level <= '0;
      err_r.addr <= {
        slot_addr(write_fatal[fatal_slot] ? back_line[fatal_slot] : front_line[fatal_slot]),
        {LINE_OFS_W{1'b0}}
      };
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // Page sequence
  logic slots_idle;
  logic mac_error;

  assign slots_idle = (front_busy == '0) && (back_busy == '0);
  assign mac_error  = i_mac_rsp_valid && i_mac_rsp.error;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      stop_r  <= 1'b0;
      done_r  <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          stop_r <= 1'b0;
          if (accept) begin
            state_r <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          stop_r <= stop_now;
          if (!i_trk_hold || stop_now) begin
            state_r <= ST_RUN;
          end
        end
        default: begin
          stop_r <= stop_now || fatal_any || mac_error;
          if (slots_idle && (all_issued || stop_now)) begin
            state_r <= ST_IDLE;
            done_r  <= 1'b1;
          end
        end
      endcase
    end
  end

  assign o_done = done_r;
  assign o_done_page = page_r;
  assign o_trk_active = (state_r != ST_IDLE);
  assign o_trk_page = page_r;
  assign o_busy = (state_r != ST_IDLE);

  // Mark the key slot in use. A page still waiting at the hand-over counts, because its
  // overflowing write can finish and free the slot before the engine takes the page.
  always_comb begin
    o_slot_busy = '0;
    if (state_r != ST_IDLE) begin
      o_slot_busy[key_id_r] = 1'b1;
    end
    if (i_req_valid) begin
      o_slot_busy[i_req.key_id] = 1'b1;
    end
  end

  // Only the window base is used here
  logic unused_inputs;

  assign unused_inputs = ^{i_cfg.meta_base, i_cfg.arb_data_weight, i_cfg.arb_meta_weight,
                           i_cfg.arb_meta_credits, i_mac_rsp.src};

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------

  initial begin
    assert (SLOTS >= 2 && SLOTS <= 2 ** (TRK_TAG_W - 1))
    else $error("reenc: SLOTS out of range");
  end

  // Cipher requests hold until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_aes_req_valid && !i_aes_req_ready |=>
      o_aes_req_valid && $stable(
      o_aes_req
  ))
  else $error("reenc: AES request changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gh_req_valid && !i_gh_req_ready |=>
      o_gh_req_valid && $stable(
      o_gh_req
  ))
  else $error("reenc: GHASH request changed while stalled");

  // Downstream and MAC requests hold until taken or a stop withdraws them
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dn_req_valid && !i_dn_req_ready |=>
      (o_dn_req_valid && $stable(
      o_dn_req
  )) || stop_now)
  else $error("reenc: downstream request changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mac_req_valid && !i_mac_req_ready |=>
      (o_mac_req_valid && $stable(
      o_mac_req
  )) || stop_now)
  else $error("reenc: MAC request changed while stalled");

  // Nothing reaches DRAM or the MAC cache while locked, or before the holders are gone
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_locked |-> !o_dn_req_valid &&
      !o_mac_req_valid)
  else $error("reenc: request issued while locked");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_WAIT) |->
      !o_dn_req_valid && !o_mac_req_valid && !o_aes_req_valid && !o_gh_req_valid)
  else $error("reenc: request issued while old copies are held");

  // The overflowing line is never touched, and the page lies inside the window
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dn_req_valid |->
      o_dn_req.line_addr[LINE_IN_PAGE_W-1:0] != skip_line_r)
  else $error("reenc: overflowing line accessed");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |->
      WIN_PAGES_W'(i_req.page) < i_cfg.win_pages)
  else $error("reenc: page outside the window");

  // One page at a time, and done is a single pulse
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done)
  else $error("reenc: done held");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> slots_idle && !aes_valid_r &&
      !gh_valid_r && !dn_valid_r && !mac_valid_r)
  else $error("reenc: done with requests in flight");

endmodule
