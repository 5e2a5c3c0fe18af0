// MAC cache installer

module ume_mac_install
  import ume_pkg::*;
#(
    parameter  int unsigned SETS    = MAC_SETS,
    parameter  int unsigned WAYS    = MAC_WAYS,
    parameter  int unsigned MSHRS   = MAC_MSHRS,
    localparam int unsigned WORDS   = TREE_ARITY,
    localparam int unsigned WORD_W  = $clog2(WORDS),
    localparam int unsigned MLINE_W = WIN_LINE_W - WORD_W,
    localparam int unsigned SET_W   = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int unsigned WAY_W   = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned TAGB_W  = MLINE_W - SET_W,
    localparam int unsigned MSHR_W  = (MSHRS > 1) ? $clog2(MSHRS) : 1
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_live,
    input logic [PAGE_ADDR_W-1:0] i_meta_base,

    // Tag state
    input logic [SETS-1:0][WAYS-1:0][TAGB_W-1:0] i_tag,
    input logic [SETS-1:0][WAYS-1:0]             i_line_valid,
    input logic [SETS-1:0][WAYS-1:0][ WORDS-1:0] i_word_valid,
    input logic [SETS-1:0][WAYS-1:0][ WORDS-1:0] i_word_dirty,
    input logic [SETS-1:0][WAYS-1:0]             i_pin,

    // Filled MSHRs
    input logic                            i_install_any,
    input logic  [MSHR_W-1:0]              i_install_pick,
    input logic  [ MSHRS-1:0][MLINE_W-1:0] i_mshr_mline,
    input logic  [ MSHRS-1:0]              i_mshr_fetched,
    input logic                            i_read_gnt,
    input line_t                           i_fill_data,
    input line_t                           i_ram_rdata,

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
    output line_addr_t              o_victim_addr,
    output logic                    o_wb_alloc
);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [MLINE_W-1:0] mline_t;

  typedef enum logic [2:0] {
    I_IDLE,
    I_PICK,
    I_DRAIN,
    I_READ,
    I_CAPTURE,
    I_WRITE
  } inst_state_e;

  function automatic line_addr_t mline_addr(input logic [PAGE_ADDR_W-1:0] base,
                                            input mline_t mline);
    return line_addr_t'(mac_line_addr(base, {mline, {WORD_W{1'b0}}}) >> LINE_OFS_W);
  endfunction

  inst_state_e inst_state_r;
  set_t inst_set_r;
  logic [SETS-1:0] inst_set_sel_r;
  way_t inst_way_r;
  logic inst_evict_r;
  logic inst_present_r;
  logic inst_evict_only_r;
  logic [MSHR_W-1:0] inst_mshr_r;
  line_t inst_data_r;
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
  logic touch_valid_r;
  set_t touch_set_r;
  way_t touch_way_r;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      flush_dirty_vec[w] = i_line_valid[flush_set][w] && (|i_word_dirty[flush_set][w]);
    end
  end

  assign inst_tag = i_mshr_mline[inst_mshr_r][MLINE_W-1:SET_W];

  // A line that is still present takes the merge in place, else a free way, else the
  // least recently used way that is not pinned
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      inst_present_vec[w] = !inst_evict_only_r && i_line_valid[inst_set_r][w]
                            && (i_tag[inst_set_r][w] == inst_tag);
      inst_free[w] = !inst_evict_only_r && !i_line_valid[inst_set_r][w];
      if (inst_evict_only_r) begin
        inst_cand[w] = i_line_valid[inst_set_r][w] && (|i_word_dirty[inst_set_r][w]);
      end else begin
        inst_cand[w] = !i_pin[inst_set_r][w];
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
    inst_victim_dirty = !inst_present && i_line_valid[inst_set_r][inst_victim]
                        && (|i_word_dirty[inst_set_r][inst_victim]);
  end

  // Age the ways on every answer and install, an answer a cycle late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      touch_valid_r <= 1'b0;
    end else begin
      touch_valid_r <= i_touch_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    touch_set_r <= i_touch_set;
    touch_way_r <= i_touch_way;
  end

  ume_meta_lru #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_lru (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_touch    (touch_valid_r || (inst_state_r == I_WRITE)),
      .i_touch_set(touch_valid_r ? touch_set_r : inst_set_r),
      .i_touch_way(touch_valid_r ? touch_way_r : inst_way_r),
      .i_pick_set (inst_set_r),
      .i_pick_cand(inst_cand),
      .o_pick_any (lru_any),
      .o_pick_way (lru_way)
  );

  assign inst_ok = inst_victim_any && (!inst_victim_dirty || i_wb_alloc_ready);
  assign inst_start = (inst_state_r == I_IDLE) && !i_inv_step && (i_install_any || flush_evict);
  assign inst_drained = !i_ex_valid && !i_wr_pending && inst_ok;
  assign o_wb_alloc = (inst_state_r == I_CAPTURE) && inst_evict_r;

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
          inst_state_r <= inst_ok ? I_DRAIN : I_IDLE;
        end
        I_DRAIN: begin
          if (!inst_victim_any) begin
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

  always_comb begin
    victim_row = '0;
    for (int s = 0; s < SETS; s++) begin
      if (inst_set_sel_r[s]) begin
        victim_row = victim_row | i_tag[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (inst_start) begin
      inst_evict_only_r <= !i_install_any;
      inst_mshr_r <= i_install_pick;
      inst_set_r <= i_install_any ? i_mshr_mline[i_install_pick][SET_W-1:0] : flush_set;
      inst_set_sel_r <= SETS'(1) << (i_install_any ? i_mshr_mline[i_install_pick][SET_W-1:0] :
          flush_set);
    end
    if (inst_state_r == I_DRAIN && inst_drained) begin
      inst_way_r <= inst_victim;
      inst_evict_r <= inst_victim_dirty || inst_evict_only_r;
      inst_present_r <= inst_present;
    end

    if (inst_state_r == I_READ) begin
      inst_victim_addr_r <= mline_addr(i_meta_base, {victim_row[inst_way_r], inst_set_r});
    end

    // Keep local tags and take fetched ones for the rest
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


  assign o_busy = (inst_state_r != I_IDLE) && (inst_state_r != I_PICK);
  assign o_skip = (inst_state_r == I_PICK) && !inst_evict_only_r && !inst_ok;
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
  assign o_victim_addr = inst_victim_addr_r;

  // Installer invariants
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inst_state_r == I_READ |-> inst_set_sel_r == (SETS'(1) << inst_set_r))
  else $error("mac_install: set select differs from the set");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) inst_state_r == I_WRITE |-> !touch_valid_r)
  else $error("mac_install: answer and install touch the replacement state together");

endmodule
