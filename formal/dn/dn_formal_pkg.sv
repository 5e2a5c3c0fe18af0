// Downstream channels proof sizes and probes

package dn_formal_pkg;
  import ume_pkg::*;

  localparam int unsigned SOURCES = 2;
  localparam int unsigned RD_IDS = 2;
  localparam int unsigned WR_IDS = 2;
  localparam int unsigned W_LINES = 2;
  localparam int unsigned SRC_W = $clog2(SOURCES);
  localparam int unsigned RD_ID_W = $clog2(RD_IDS);
  localparam int unsigned WR_ID_W = $clog2(WR_IDS);
  localparam int unsigned RD_COUNT_W = $clog2(RD_IDS + 1);
  localparam int unsigned WR_COUNT_W = $clog2(WR_IDS + 1);
  localparam int unsigned B_OUT_W = SRC_W + JOB_W + WR_ID_W + 2;

  // Arbiter signals that its own assertions read
  typedef struct packed {
    logic [RD_IDS-1:0]     rd_free;
    logic [WR_IDS-1:0]     wr_free;
    logic [RD_COUNT_W-1:0] rd_free_count;
    logic [WR_COUNT_W-1:0] wr_free_count;
    logic [SOURCES-1:0]    rd_grant;
    logic [SOURCES-1:0]    wr_grant;
    logic                  rd_pick_meta;
    logic [4:0]            meta_credits;
    logic [SOURCES-1:0]    drop_want;
    logic                  r_hold;
    logic                  r_valid;
    logic [SOURCES-1:0]    r_hit;
    logic [JOB_W-1:0]      r_tag;
    logic [DATA_W-1:0]     r_data;
    logic                  r_last;
    logic                  b_valid;
    logic                  b_full;
    logic                  b_pop;
    logic                  b_head_valid;
    logic                  b_out_valid;
    logic [SOURCES-1:0]    b_out_hit;
    logic [SRC_W-1:0]      b_out_src;
    logic [B_OUT_W-1:0]    b_out;
    logic                  b_send;
    logic                  ar_push;
    logic                  ar_pop;
    logic                  ar_full;
    logic                  ar_valid;
    logic                  aw_push;
    logic                  aw_pop;
    logic                  aw_full;
    logic                  aw_valid;
    logic                  w_load;
    logic                  w_pop;
    logic                  w_full;
    logic                  w_valid;
  } arb_probe_t;

  // Every register of channel 1 that a gated edge must leave alone
  typedef struct packed {
    logic                  active;
    logic [SOURCES-1:0]    hold;
    logic                  rd_turn_meta;
    logic [3:0]            rd_run;
    logic [SRC_W-1:0]      rd_last_data;
    logic [SRC_W-1:0]      rd_last_meta;
    logic                  wr_turn_meta;
    logic [3:0]            wr_run;
    logic [SRC_W-1:0]      wr_last_data;
    logic [SRC_W-1:0]      wr_last_meta;
    logic [SOURCES-1:0]    drop_pending;
    logic                  w_beat;
    logic [RD_IDS-1:0]     rd_err;
    logic [RD_IDS-1:0]     rd_free;
    logic [WR_IDS-1:0]     wr_free;
    logic [RD_COUNT_W-1:0] rd_free_count;
    logic [WR_COUNT_W-1:0] wr_free_count;
    logic                  r_valid;
    logic [SOURCES-1:0]    r_hit;
    logic [RD_ID_W-1:0]    r_id;
    logic [JOB_W-1:0]      r_tag;
    logic                  r_last;
    logic [1:0]            r_resp;
    logic                  b_valid;
    logic                  b_out_valid;
    logic [SOURCES-1:0]    b_out_hit;
    logic [B_OUT_W-1:0]    b_out;
    logic [4:0]            meta_credits;
    logic [3:0]            data_weight;
    logic [3:0]            meta_weight;
    logic                  regions_on;
    logic [PAGE_ADDR_W-1:0] win_end;
    logic [PAGE_ADDR_W-1:0] meta_end;
    logic [1:0]            ar_count;
    logic [1:0]            aw_count;
    logic [1:0]            w_count;
    logic [1:0]            b_count;
    logic [3:0]            ar_aw_ptrs;
    logic [3:0]            w_b_ptrs;
    logic                  stat_rd_line;
    logic                  stat_wr_line;
    logic                  stat_meta_rd;
    logic                  stat_meta_wr;
    logic [1:0]            stat_errors;
  } gate_state_t;

endpackage
