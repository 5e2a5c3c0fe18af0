// APB register block

module ume_regs
  import ume_pkg::*;
#(
    parameter int unsigned STAT_W = 32,
    parameter int unsigned STAT_INC_W = 3,
    parameter logic [3:0] DATA_WEIGHT_RESET = 4'd3,
    parameter logic [3:0] META_WEIGHT_RESET = 4'd1,
    parameter logic [4:0] META_CREDITS_RESET = 5'd4,
    localparam int unsigned INT_W = 5,
    localparam int unsigned STATS = int'(STAT_COUNT)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cold_rst_n,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // Configuration
    output cfg_t o_cfg,

    // Status inputs
    input logic i_tree_valid,
    input logic i_locked,
    input logic i_clean,
    input logic i_tree_key_valid,
    input logic i_key_load_busy,
    input logic i_reenc_busy,
    input logic [NUM_KEYS-1:0] i_slot_valid,

    // Initialization command
    output logic                        o_init_valid,
    input  logic                        i_init_ready,
    output page_idx_t                   o_init_page,
    output logic      [WIN_PAGES_W-1:0] o_init_pages,
    output key_id_t                     o_init_key_id,
    input  logic                        i_init_busy,
    input  logic                        i_init_done,
    input  logic                        i_init_refused,
    input  logic                        i_init_failed,

    // Error log view
    input  cause_e              i_err_cause,
    input  level_t              i_err_level,
    input  logic   [ADDR_W-1:0] i_err_addr,
    output logic                o_err_clear,

    // Interrupts and statistics
    input  logic [INT_W-1:0]                 i_int_event,
    output logic                             o_irq,
    input  logic [STATS-1:0][STAT_INC_W-1:0] i_stat_event,

    // Q-channel state
    input logic i_qreq_n_sync,
    input logic i_quiesced,

    // Captured channel setting
    input chan_setting_t i_chan
);

  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam logic [WIN_PAGES_W-1:0] MAX_PAGES = WIN_PAGES_W'(1) << PAGE_IDX_W;
  localparam int unsigned BASE_HI_W = ADDR_W - 32;
  localparam int unsigned BASE_LO_W = 32 - PAGE_OFS_W;
  localparam logic [WORD_W-1:0] STAT_WORD = REG_STAT_BASE[APB_ADDR_W-1:2];

  typedef enum logic [4:0] {
    DEC_NONE,
    DEC_ID,
    DEC_STATUS,
    DEC_WIN_BASE_LO,
    DEC_WIN_BASE_HI,
    DEC_WIN_PAGES,
    DEC_META_BASE_LO,
    DEC_META_BASE_HI,
    DEC_INIT_PAGE,
    DEC_INIT_PAGES,
    DEC_INIT_CMD,
    DEC_ERR_INFO,
    DEC_ERR_ADDR_LO,
    DEC_ERR_ADDR_HI,
    DEC_ERR_CLEAR,
    DEC_INT_STATUS,
    DEC_INT_ENABLE,
    DEC_ARB_SHARE,
    DEC_CHANNELS,
    DEC_STAT
  } decode_e;

  logic active_r;
  logic init_pending_r;
  logic unused_inputs;

  assign unused_inputs = ^{i_pprot, i_paddr[1:0]};

  // Hold the APB port off while in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  // Address decode
  logic [WORD_W-1:0] word;
  decode_e decode;
  logic [$clog2(STATS)-1:0] stat_index;
  logic [WORD_W-1:0] stat_offset;

  assign word = i_paddr[APB_ADDR_W-1:2];
  assign stat_offset = word - STAT_WORD;
  assign stat_index = stat_offset[$clog2(STATS)-1:0];

  always_comb begin
    decode = DEC_NONE;
    case (word)
      REG_ID[APB_ADDR_W-1:2]: decode = DEC_ID;
      REG_STATUS[APB_ADDR_W-1:2]: decode = DEC_STATUS;
      REG_WIN_BASE_LO[APB_ADDR_W-1:2]: decode = DEC_WIN_BASE_LO;
      REG_WIN_BASE_HI[APB_ADDR_W-1:2]: decode = DEC_WIN_BASE_HI;
      REG_WIN_PAGES[APB_ADDR_W-1:2]: decode = DEC_WIN_PAGES;
      REG_META_BASE_LO[APB_ADDR_W-1:2]: decode = DEC_META_BASE_LO;
      REG_META_BASE_HI[APB_ADDR_W-1:2]: decode = DEC_META_BASE_HI;
      REG_INIT_PAGE[APB_ADDR_W-1:2]: decode = DEC_INIT_PAGE;
      REG_INIT_PAGES[APB_ADDR_W-1:2]: decode = DEC_INIT_PAGES;
      REG_INIT_CMD[APB_ADDR_W-1:2]: decode = DEC_INIT_CMD;
      REG_ERR_INFO[APB_ADDR_W-1:2]: decode = DEC_ERR_INFO;
      REG_ERR_ADDR_LO[APB_ADDR_W-1:2]: decode = DEC_ERR_ADDR_LO;
      REG_ERR_ADDR_HI[APB_ADDR_W-1:2]: decode = DEC_ERR_ADDR_HI;
      REG_ERR_CLEAR[APB_ADDR_W-1:2]: decode = DEC_ERR_CLEAR;
      REG_INT_STATUS[APB_ADDR_W-1:2]: decode = DEC_INT_STATUS;
      REG_INT_ENABLE[APB_ADDR_W-1:2]: decode = DEC_INT_ENABLE;
      REG_ARB_SHARE[APB_ADDR_W-1:2]: decode = DEC_ARB_SHARE;
      REG_CHANNELS[APB_ADDR_W-1:2]: decode = DEC_CHANNELS;
      default: begin
        if ((word >= STAT_WORD) && (stat_offset < WORD_W'(STATS))) begin
          decode = DEC_STAT;
        end
      end
    endcase
  end

  // Transfer phases
  // An access is taken in its setup phase, where the decode, the write
  // permission and the read data are sampled, and its write lands in the
  // access phase. An access set up in reset or in the first cycle after it is
  // taken in the second cycle after the reset instead, which gives it two
  // wait states when set up in the last reset cycle and one when set up in
  // the first cycle after.
  logic capture;
  logic taken_r;
  decode_e decode_r;
  logic [$clog2(STATS)-1:0] stat_index_r;
  logic write_ok_r;
  logic write;
  logic write_error;
  logic write_drop;
  logic [APB_DATA_W-1:0] byte_mask;

  assign capture = active_r && i_psel && !taken_r;
  assign write   = taken_r && i_psel && i_penable && write_ok_r;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                  input logic [APB_DATA_W-1:0] new_value,
                                                  input logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Retained configuration
  // Layout writes are dropped while a tree is valid or being built.
  logic [PAGE_ADDR_W-1:0] win_base_ret_r;
  logic [WIN_PAGES_W-1:0] win_pages_ret_r;
  logic [PAGE_ADDR_W-1:0] meta_base_ret_r;
  logic [3:0] data_weight_ret_r;
  logic [3:0] meta_weight_ret_r;
  logic [4:0] meta_credits_ret_r;
  logic [INT_W-1:0] int_enable_ret_r;
  logic layout_locked;
  logic [APB_DATA_W-1:0] win_lo_word;
  logic [APB_DATA_W-1:0] win_hi_word;
  logic [APB_DATA_W-1:0] meta_lo_word;
  logic [APB_DATA_W-1:0] meta_hi_word;
  logic [APB_DATA_W-1:0] pages_word;
  logic [APB_DATA_W-1:0] share_word;
  logic [APB_DATA_W-1:0] pages_merged;
  logic [APB_DATA_W-1:0] merged;

  assign layout_locked = i_tree_valid || i_init_busy || init_pending_r;
  assign win_lo_word = {win_base_ret_r[BASE_LO_W-1:0], {PAGE_OFS_W{1'b0}}};
  assign win_hi_word = APB_DATA_W'(win_base_ret_r[PAGE_ADDR_W-1:BASE_LO_W]);
  assign meta_lo_word = {meta_base_ret_r[BASE_LO_W-1:0], {PAGE_OFS_W{1'b0}}};
  assign meta_hi_word = APB_DATA_W'(meta_base_ret_r[PAGE_ADDR_W-1:BASE_LO_W]);
  assign pages_word = APB_DATA_W'(win_pages_ret_r);
  assign share_word = APB_DATA_W'({meta_credits_ret_r, meta_weight_ret_r, data_weight_ret_r});
  assign pages_merged = merge(pages_word, i_pwdata, byte_mask);

  // Merge the write data in the access phase
  always_comb begin
    case (decode_r)
      DEC_WIN_BASE_LO: merged = merge(win_lo_word, i_pwdata, byte_mask);
      DEC_WIN_BASE_HI: merged = merge(win_hi_word, i_pwdata, byte_mask);
      DEC_META_BASE_LO: merged = merge(meta_lo_word, i_pwdata, byte_mask);
      DEC_META_BASE_HI: merged = merge(meta_hi_word, i_pwdata, byte_mask);
      DEC_WIN_PAGES: merged = pages_merged;
      DEC_ARB_SHARE: merged = merge(share_word, i_pwdata, byte_mask);
      default: merged = merge(APB_DATA_W'(int_enable_ret_r), i_pwdata, byte_mask);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_cold_rst_n) begin
      win_base_ret_r <= '0;
      win_pages_ret_r <= '0;
      meta_base_ret_r <= '0;
      data_weight_ret_r <= DATA_WEIGHT_RESET;
      meta_weight_ret_r <= META_WEIGHT_RESET;
      meta_credits_ret_r <= META_CREDITS_RESET;
      int_enable_ret_r <= '0;
    end else if (write) begin
      case (decode_r)
        DEC_WIN_BASE_LO: begin
          if (!layout_locked) begin
            win_base_ret_r[BASE_LO_W-1:0] <= merged[31:PAGE_OFS_W];
          end
        end
        DEC_WIN_BASE_HI: begin
          if (!layout_locked) begin
            win_base_ret_r[PAGE_ADDR_W-1:BASE_LO_W] <= merged[BASE_HI_W-1:0];
          end
        end
        DEC_WIN_PAGES: begin
          if (!layout_locked) begin
            win_pages_ret_r <= merged[WIN_PAGES_W-1:0];
          end
        end
        DEC_META_BASE_LO: begin
          if (!layout_locked) begin
            meta_base_ret_r[BASE_LO_W-1:0] <= merged[31:PAGE_OFS_W];
          end
        end
        DEC_META_BASE_HI: begin
          if (!layout_locked) begin
            meta_base_ret_r[PAGE_ADDR_W-1:BASE_LO_W] <= merged[BASE_HI_W-1:0];
          end
        end
        DEC_ARB_SHARE: begin
          data_weight_ret_r  <= merged[3:0];
          meta_weight_ret_r  <= merged[7:4];
          meta_credits_ret_r <= merged[12:8];
        end
        DEC_INT_ENABLE: int_enable_ret_r <= merged[INT_W-1:0];
        default: ;
      endcase
    end
  end

  assign o_cfg = '{
          win_base: win_base_ret_r,
          win_pages: win_pages_ret_r,
          meta_base: meta_base_ret_r,
          arb_data_weight: data_weight_ret_r,
          arb_meta_weight: meta_weight_ret_r,
          arb_meta_credits: meta_credits_ret_r
      };

  // Initialization command
  // A start is checked here, so a refused one never shows as busy. The engine
  // checks again, because a lock can arrive in between.
  page_idx_t init_page_r;
  logic [WIN_PAGES_W-1:0] init_pages_r;
  key_id_t init_key_id_r;
  logic [2:0] init_result_r;
  logic init_start;
  logic init_start_ok;
  logic init_refuse;
  key_id_t start_key_id;
  logic [WIN_PAGES_W:0] init_end;
  logic [APB_DATA_W-1:0] init_page_word;
  logic [APB_DATA_W-1:0] init_pages_word;
  logic [APB_DATA_W-1:0] init_cmd_word;
  page_idx_t init_page_merged;
  logic [WIN_PAGES_W-1:0] init_pages_merged;
  logic qreq_n_sync;
  logic init_busy;

  assign qreq_n_sync = i_qreq_n_sync;
  assign init_busy = i_init_busy || init_pending_r;
  assign init_page_word = APB_DATA_W'(init_page_r);
  assign init_pages_word = APB_DATA_W'(init_pages_r);
  assign init_page_merged = PAGE_IDX_W'(merge(init_page_word, i_pwdata, byte_mask));
  assign init_pages_merged = WIN_PAGES_W'(merge(init_pages_word, i_pwdata, byte_mask));
  assign start_key_id = i_pstrb[1] ? i_pwdata[8+:KEY_ID_W] : init_key_id_r;
  assign init_end = (WIN_PAGES_W + 1)'(init_page_r) + (WIN_PAGES_W + 1)'(init_pages_r);
  assign init_start_ok = !i_locked && qreq_n_sync && i_tree_key_valid &&
      i_slot_valid[start_key_id] && (init_pages_r != '0) &&
      (init_end <= (WIN_PAGES_W + 1)'(win_pages_ret_r)) &&
      (i_tree_valid || ((init_page_r == '0) && (init_pages_r == win_pages_ret_r)));
  assign init_start = write && (decode_r == DEC_INIT_CMD) && i_pstrb[0] && i_pwdata[0];
  assign init_refuse = init_start && !init_start_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_page_r   <= '0;
      init_pages_r  <= '0;
      init_key_id_r <= '0;
    end else if (write) begin
      if (decode_r == DEC_INIT_PAGE) begin
        init_page_r <= init_page_merged;
      end
      if (decode_r == DEC_INIT_PAGES) begin
        init_pages_r <= init_pages_merged;
      end
      if (decode_r == DEC_INIT_CMD) begin
        init_key_id_r <= init_start ? start_key_id : init_key_id_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_pending_r <= 1'b0;
      init_result_r  <= '0;
    end else begin
      if (init_start && init_start_ok) begin
        init_pending_r <= 1'b1;
      end else if (o_init_valid && i_init_ready) begin
        init_pending_r <= 1'b0;
      end
      if (init_start) begin
        init_result_r <= {1'b0, init_refuse, 1'b0};
      end else begin
        init_result_r <= init_result_r | {i_init_failed, i_init_refused, i_init_done};
      end
    end
  end

  assign o_init_valid  = init_pending_r;
  assign o_init_page   = init_page_r;
  assign o_init_pages  = init_pages_r;
  assign o_init_key_id = init_key_id_r;
  assign init_cmd_word = APB_DATA_W'({init_key_id_r, 4'd0, init_result_r, init_busy});

  // Error log clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_clear <= 1'b0;
    end else begin
      o_err_clear <= write && (decode_r == DEC_ERR_CLEAR) && i_pstrb[0] && i_pwdata[0];
    end
  end

  // Interrupt status, where a new event wins over a clear
  logic [INT_W-1:0] int_status_r;
  logic [INT_W-1:0] int_set;
  logic [INT_W-1:0] int_clear;

  always_comb begin
    int_set = i_int_event;
    if (init_refuse || i_init_done || i_init_refused || i_init_failed) begin
      int_set[INT_INIT_DONE] = 1'b1;
    end
  end

  assign int_clear = (write && (decode_r == DEC_INT_STATUS)) ?
      (i_pwdata[INT_W-1:0] & byte_mask[INT_W-1:0]) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_status_r <= '0;
      o_irq <= 1'b0;
    end else begin
      int_status_r <= (int_status_r & ~int_clear) | int_set;
      o_irq <= |(((int_status_r & ~int_clear) | int_set) & int_enable_ret_r);
    end
  end

  // Saturating statistics counters, cleared byte by byte by a write
  // Events are registered before the add to cut the path from the units. A
  // clearing write drops the held event as well as the one in its own cycle.
  logic [STATS-1:0][STAT_W-1:0] stat_r;
  logic [STATS-1:0][STAT_INC_W-1:0] stat_event_r;
  logic [STATS-1:0] stat_clear;
  logic [STATS-1:0][STAT_W:0] stat_sum;
  logic [STAT_W-1:0] stat_keep;

  assign stat_keep = ~STAT_W'(byte_mask);

  always_comb begin
    for (int s = 0; s < STATS; s++) begin
      stat_clear[s] = write && (decode_r == DEC_STAT) && (stat_index_r == $clog2(STATS)'(s));
      stat_sum[s]   = (STAT_W + 1)'(stat_r[s]) + (STAT_W + 1)'(stat_event_r[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_event_r <= '0;
      stat_r <= '0;
    end else begin
      for (int s = 0; s < STATS; s++) begin
        stat_event_r[s] <= stat_clear[s] ? '0 : i_stat_event[s];
        if (stat_clear[s]) begin
          stat_r[s] <= stat_r[s] & stat_keep;
        end else if (stat_event_r[s] != '0) begin
          stat_r[s] <= stat_sum[s][STAT_W] ? '1 : stat_sum[s][STAT_W-1:0];
        end
      end
    end
  end

  // Read data
  logic [APB_DATA_W-1:0] read_word;
  logic [APB_DATA_W-1:0] status_word;
  logic err_logged;
  logic [APB_DATA_W-1:0] prdata_r;
  logic pslverr_r;

  always_comb begin
    status_word = '0;
    status_word[ST_TREE_VALID] = i_tree_valid;
    status_word[ST_LOCKED] = i_locked;
    status_word[ST_INIT_BUSY] = init_busy;
    status_word[ST_CLEAN] = i_clean;
    status_word[ST_TREE_KEY_VALID] = i_tree_key_valid;
    status_word[ST_KEY_LOAD_BUSY] = i_key_load_busy;
    status_word[ST_REENC_BUSY] = i_reenc_busy;
    status_word[ST_QUIESCED] = i_quiesced;
  end

  // The log view reads CAUSE_NONE while the log is empty
  assign err_logged = (i_err_cause != CAUSE_NONE);

  always_comb begin
    case (decode)
      DEC_ID: read_word = ID_VALUE;
      DEC_STATUS: read_word = status_word;
      DEC_WIN_BASE_LO: read_word = win_lo_word;
      DEC_WIN_BASE_HI: read_word = win_hi_word;
      DEC_WIN_PAGES: read_word = pages_word;
      DEC_META_BASE_LO: read_word = meta_lo_word;
      DEC_META_BASE_HI: read_word = meta_hi_word;
      DEC_INIT_PAGE: read_word = init_page_word;
      DEC_INIT_PAGES: read_word = init_pages_word;
      DEC_INIT_CMD: read_word = init_cmd_word;
      DEC_ERR_INFO: read_word = APB_DATA_W'({i_err_level, i_err_cause, 3'd0, err_logged});
      DEC_ERR_ADDR_LO: read_word = i_err_addr[31:0];
      DEC_ERR_ADDR_HI: read_word = APB_DATA_W'(i_err_addr[ADDR_W-1:32]);
      DEC_INT_STATUS: read_word = APB_DATA_W'(int_status_r);
      DEC_INT_ENABLE: read_word = APB_DATA_W'(int_enable_ret_r);
      DEC_ARB_SHARE: read_word = share_word;
      DEC_CHANNELS: read_word = APB_DATA_W'({i_chan.granule, i_chan.two});
      DEC_STAT: read_word = APB_DATA_W'(stat_r[stat_index]);
      default: read_word = '0;
    endcase
  end

  // Writes that are dropped without an error
  // Only an unmapped offset answers with an error. A window size above
  // 16 GiB is dropped because it would wrap the page index.
  assign write_error = (decode == DEC_NONE);

  always_comb begin
    case (decode)
      DEC_WIN_PAGES:
      write_drop = (pages_merged[WIN_PAGES_W-1:0] > MAX_PAGES) ||
          (pages_merged[APB_DATA_W-1:WIN_PAGES_W] != '0);
      DEC_INIT_CMD: write_drop = i_pstrb[0] && i_pwdata[0] && init_busy;
      default: write_drop = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= 1'b0;
      write_ok_r <= 1'b0;
      decode_r <= DEC_NONE;
      stat_index_r <= '0;
      prdata_r <= '0;
      pslverr_r <= 1'b0;
    end else begin
      if (capture) begin
        taken_r <= 1'b1;
        decode_r <= decode;
        stat_index_r <= stat_index;
        write_ok_r <= i_pwrite && !write_error && !write_drop;
        prdata_r <= i_pwrite ? '0 : read_word;
        pslverr_r <= write_error;
      end else if (i_psel && i_penable) begin
        taken_r <= 1'b0;
        write_ok_r <= 1'b0;
        pslverr_r <= 1'b0;
      end
    end
  end

  assign o_pready  = taken_r;
  assign o_prdata  = prdata_r;
  assign o_pslverr = pslverr_r;

  // APB protocol
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable && active_r |=> i_psel && i_penable);
  a_stable_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !o_pready && active_r |=>
      $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ));
  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);
  a_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);
  a_init_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_init_valid && !i_init_ready |=> o_init_valid && $stable(
      o_init_pages
  ));

endmodule
