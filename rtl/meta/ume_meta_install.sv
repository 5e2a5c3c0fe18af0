// Metadata cache installer

module ume_meta_install
  import ume_pkg::*;
#(
    parameter  bit          COUNTER = 1'b1,
    parameter  int unsigned SETS    = CTR_SETS,
    parameter  int unsigned WAYS    = CTR_WAYS,
    parameter  int unsigned MSHRS   = CTR_MSHRS,
    parameter  int unsigned RECS    = 3,
    localparam int unsigned WORDS   = TREE_ARITY,
    localparam int unsigned WORD_W  = $clog2(WORDS),
    localparam int unsigned ITEM_W  = COUNTER ? CTR_IDX_W : WIN_LINE_W - WORD_W,
    localparam int unsigned SET_W   = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int unsigned WAY_W   = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned TAGB_W  = ITEM_W - SET_W,
    localparam int unsigned MSHR_W  = (MSHRS > 1) ? $clog2(MSHRS) : 1
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_live,
    input logic [PAGE_ADDR_W-1:0] i_meta_base,

    // Tag state
    input logic [SETS-1:0][WAYS-1:0][TAGB_W-1:0] i_tag,
    input logic [SETS-1:0][WAYS-1:0]             i_valid,
    input logic [SETS-1:0][WAYS-1:0]             i_dirty,
    input logic [SETS-1:0][WAYS-1:0][ WORDS-1:0] i_word_valid,
    input logic [SETS-1:0][WAYS-1:0]             i_pin,

    // Pages under re-encryption, for the counter cache
    input logic      [RECS-1:0] i_rec_busy,
    input page_idx_t [RECS-1:0] i_rec_busy_page,

    // Filled MSHRs, indexed by counter line or MAC line
    input logic                           i_install_any,
    input logic  [MSHR_W-1:0]             i_install_pick,
    input logic  [ MSHRS-1:0][ITEM_W-1:0] i_mshr_item,
    input logic  [ MSHRS-1:0]             i_mshr_fetched,
    input logic                           i_read_gnt,
    input line_t                          i_fill_data,
    input line_t                          i_ram_rdata,

    // Pipeline and write-back buffer
    input logic             i_ex_valid,
    input logic             i_wr_pending,
    input logic             i_inv_step,
    input logic             i_touch_valid,
    input logic [SET_W-1:0] i_touch_set,
    input logic [WAY_W-1:0] i_touch_way,
    input logic             i_wb_alloc_ready,
    input logic             i_wb_empty,

    // Flush command
    input  logic i_flush_valid,
    output logic o_flush_ready,
    output logic o_flush_done,

    // Installer state
    output logic                    o_busy,
    output logic                    o_active,
    output logic                    o_skip,
    output logic                    o_read,
    output logic                    o_capture,
    output logic                    o_write,
    output logic       [ SET_W-1:0] o_set,
    output logic       [ WAY_W-1:0] o_way,
    output logic                    o_evict,
    output logic                    o_present,
    output logic                    o_evict_only,
    output logic       [MSHR_W-1:0] o_mshr,
    output line_t                   o_data,
    output logic       [ITEM_W-1:0] o_victim_item,
    output line_addr_t              o_victim_addr,
    output logic                    o_wb_alloc
);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;

  typedef enum logic [2:0] {
    I_IDLE,
    I_PICK,
    I_CHECK,
    I_DRAIN,
    I_READ,
    I_CAPTURE,
    I_WRITE
  } inst_state_e;

  // The counter cache registers its victim choice and decides a cycle later
  localparam inst_state_e I_DECIDE = COUNTER ? I_CHECK : I_PICK;

  inst_state_e inst_state_r;
  set_t inst_set_r;
  logic [SETS-1:0] inst_set_sel_r;
  way_t inst_way_r;
  logic inst_evict_r;
  logic inst_present_r;
  logic inst_evict_only_r;
  logic [MSHR_W-1:0] inst_mshr_r;
  line_t inst_data_r;
  logic [ITEM_W-1:0] inst_victim_item_r;
  line_addr_t inst_victim_addr_r;
  logic inst_start;
  logic inst_ok;
  set_t flush_set;
  logic [WAYS-1:0] flush_dirty_vec;
  logic flush_evict;
  logic [TAGB_W-1:0] inst_tag;
  logic [WAYS-1:0] inst_present_vec;
  logic inst_present;
  logic [WAYS-1:0] inst_cand;
  logic [WAYS-1:0] inst_free;
  logic inst_victim_any;
  way_t inst_victim;
  logic inst_victim_dirty;
  logic inst_drained;
  logic lru_any;
  way_t lru_way;

  assign flush_dirty_vec = i_valid[flush_set] & i_dirty[flush_set];
  assign inst_tag = i_mshr_item[inst_mshr_r][ITEM_W-1:SET_W];

  // Pick the victim. A MAC line that is still present takes the merge in place.
  // Otherwise a free way is taken, else the least recently used way that is not
  // pinned for replay and neither of whose pages is under re-encryption.
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      inst_present_vec[w] = !COUNTER && !inst_evict_only_r && i_valid[inst_set_r][w]
                            && (i_tag[inst_set_r][w] == inst_tag);
      inst_free[w] = !inst_evict_only_r && !i_valid[inst_set_r][w];
      if (inst_evict_only_r) begin
        inst_cand[w] = i_valid[inst_set_r][w] && i_dirty[inst_set_r][w];
      end else begin
        inst_cand[w] = !i_pin[inst_set_r][w];
        for (int r = 0; r < RECS; r++) begin
          if (COUNTER && i_rec_busy[r]
              && ITEM_W'(i_rec_busy_page[r] >> 1) == {i_tag[inst_set_r][w], inst_set_r}) begin
            inst_cand[w] = 1'b0;
          end
        end
      end
    end
    inst_present = |inst_present_vec;
    inst_victim_any = lru_any;
    inst_victim = lru_way;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (inst_free[w]) begin
        inst_victim_any = 1'b1;
        inst_victim = WAY_W'(w);
      end
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (inst_present_vec[w]) begin
        inst_victim_any = 1'b1;
        inst_victim = WAY_W'(w);
      end
    end
    inst_victim_dirty = !inst_present && i_valid[inst_set_r][inst_victim]
                        && i_dirty[inst_set_r][inst_victim];
  end

  assign inst_ok = inst_victim_any && (!inst_victim_dirty || i_wb_alloc_ready);
  assign inst_start = (inst_state_r == I_IDLE) && !i_inv_step && (i_install_any || flush_evict);

  // Age the ways on every answer and install
  ume_meta_lru #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_lru (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_touch      (i_touch_valid),
      .i_touch_set  (i_touch_set),
      .i_touch_way  (i_touch_way),
      .i_install    (inst_state_r == I_WRITE),
      .i_install_set(inst_set_r),
      .i_install_way(inst_way_r),
      .i_pick_set   (inst_set_r),
      .i_pick_cand  (inst_cand),
      .o_pick_any   (lru_any),
      .o_pick_way   (lru_way)
  );

  // Register the counter cache's victim choice and use it a cycle later. The drain
  // waits for the last execute write, so the registered choice is current when the
  // installer leaves it.
  logic pick_ok;
  logic pick_any;
  way_t pick_way;
  logic pick_dirty;

  if (COUNTER) begin : g_pick_reg
    logic inst_ok_r;
    logic inst_victim_any_r;
    way_t inst_victim_r;
    logic inst_victim_dirty_r;

    always_ff @(posedge i_clk) begin
      inst_ok_r <= inst_ok;
      inst_victim_any_r <= inst_victim_any;
      inst_victim_r <= inst_victim;
      inst_victim_dirty_r <= inst_victim_dirty;
    end

    assign pick_ok = inst_ok_r;
    assign pick_any = inst_victim_any_r;
    assign pick_way = inst_victim_r;
    assign pick_dirty = inst_victim_dirty_r;
  end else begin : g_pick
    assign pick_ok = inst_ok;
    assign pick_any = inst_victim_any;
    assign pick_way = inst_victim;
    assign pick_dirty = inst_victim_dirty;
  end

  assign inst_drained = !i_ex_valid && !i_wr_pending && pick_ok;
  assign o_wb_alloc   = (inst_state_r == I_CAPTURE) && inst_evict_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inst_state_r <= I_IDLE;
    end else begin
      case (inst_state_r)
        I_IDLE: begin
          if (inst_start) begin
            inst_state_r <= I_PICK;
          end
        end

        // Hold the pipeline only with a victim in hand, because the replays that
        // would unpin one cannot run while the installer holds it
        I_PICK: begin
          if (COUNTER) begin
            inst_state_r <= I_CHECK;
          end else begin
            inst_state_r <= pick_ok ? I_DRAIN : I_IDLE;
          end
        end
        I_CHECK: begin
          inst_state_r <= pick_ok ? I_DRAIN : I_IDLE;
        end
        I_DRAIN: begin
          if (!pick_any) begin
            inst_state_r <= I_IDLE;
          end else if (inst_drained) begin
            inst_state_r <= I_READ;
          end
        end
        I_READ: begin
          if (inst_evict_only_r || !i_mshr_fetched[inst_mshr_r] || i_read_gnt) begin
            inst_state_r <= I_CAPTURE;
          end
        end
        I_CAPTURE: begin
          inst_state_r <= inst_evict_only_r ? I_IDLE : I_WRITE;
        end
        I_WRITE: begin
          inst_state_r <= I_IDLE;
        end
        default: inst_state_r <= I_IDLE;
      endcase
    end
  end

  // Read the victim's tag row through a one-hot set select, so no set decoder
  // stands before the address adder
  logic [WAYS-1:0][TAGB_W-1:0] victim_row;
  logic [ITEM_W-1:0] victim_item;
  logic [ADDR_W-1:0] victim_byte_addr;

  always_comb begin
    victim_row = '0;
    for (int s = 0; s < SETS; s++) begin
      if (inst_set_sel_r[s]) begin
        victim_row = victim_row | i_tag[s];
      end
    end
  end

  assign victim_item = {victim_row[inst_way_r], inst_set_r};

  if (COUNTER) begin : g_ctr_addr
    assign victim_byte_addr = ctr_line_addr(i_meta_base, ctr_idx_t'(victim_item));
  end else begin : g_mac_addr
    assign victim_byte_addr = mac_line_addr(i_meta_base, {victim_item, {WORD_W{1'b0}}});
  end

  always_ff @(posedge i_clk) begin
    if (inst_start) begin
      inst_evict_only_r <= !i_install_any;
      inst_mshr_r <= i_install_pick;
      inst_set_r <= i_install_any ? i_mshr_item[i_install_pick][SET_W-1:0] : flush_set;
      inst_set_sel_r <= SETS'(1) << (i_install_any ? i_mshr_item[i_install_pick][SET_W-1:0] :
          flush_set);
    end
    if (inst_state_r == I_DRAIN && inst_drained) begin
      inst_way_r <= pick_way;
      inst_evict_r <= pick_dirty || inst_evict_only_r;
      inst_present_r <= inst_present;
    end

    if (inst_state_r == I_READ) begin
      inst_victim_item_r <= victim_item;
      inst_victim_addr_r <= line_addr_t'(victim_byte_addr >> LINE_OFS_W);
    end

    // Keep local MAC tags and take fetched ones for the rest
    if (inst_state_r == I_CAPTURE) begin
      for (int w = 0; w < WORDS; w++) begin
        if (inst_present_r && i_word_valid[inst_set_r][inst_way_r][w]) begin
          inst_data_r[w*MAC_W+:MAC_W] <= i_ram_rdata[w*MAC_W+:MAC_W];
        end else if (i_mshr_fetched[inst_mshr_r]) begin
          inst_data_r[w*MAC_W+:MAC_W] <= i_fill_data[w*MAC_W+:MAC_W];
        end else begin
          inst_data_r[w*MAC_W+:MAC_W] <= '0;
        end
      end
    end
  end

  // Flush: write back every dirty line, then wait for the buffer to empty
  ume_meta_flush_sweep #(
      .SETS(SETS)
  ) u_flush (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_live       (i_live),
      .i_flush_valid(i_flush_valid),
      .o_flush_ready(o_flush_ready),
      .o_flush_done (o_flush_done),
      .i_set_dirty  (|flush_dirty_vec),
      .i_evict_busy ((inst_state_r != I_IDLE) && inst_evict_only_r),
      .i_inst_idle  (inst_state_r == I_IDLE),
      .i_wb_empty   (i_wb_empty),
      .o_evict      (flush_evict),
      .o_set        (flush_set)
  );

  assign o_busy = (inst_state_r != I_IDLE) && (inst_state_r != I_PICK) && (inst_state_r != I_CHECK);

  // A drop sweep must not step while a victim is being chosen, because the
  // choice is taken from the valid and dirty bits it is about to clear
  assign o_active = (inst_state_r != I_IDLE);

  assign o_skip = (inst_state_r == I_DECIDE) && !inst_evict_only_r && !pick_ok;
  assign o_read = (inst_state_r == I_READ);
  assign o_capture = (inst_state_r == I_CAPTURE);
  assign o_write = (inst_state_r == I_WRITE);
  assign o_set = inst_set_r;
  assign o_way = inst_way_r;
  assign o_evict = inst_evict_r;
  assign o_present = inst_present_r;
  assign o_evict_only = inst_evict_only_r;
  assign o_mshr = inst_mshr_r;
  assign o_data = inst_data_r;
  assign o_victim_item = inst_victim_item_r;
  assign o_victim_addr = inst_victim_addr_r;

  // Installer invariants
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inst_state_r == I_READ |-> inst_set_sel_r == (SETS'(1) << inst_set_r))
  else $error("meta_install: set select differs from the set");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !COUNTER || !o_wb_alloc || i_wb_alloc_ready)
  else $error("meta_install: victim captured without room in the write-back buffer");

endmodule
