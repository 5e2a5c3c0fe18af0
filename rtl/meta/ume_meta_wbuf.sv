// Metadata write-back buffer

module ume_meta_wbuf
  import ume_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter bit UPDATE_WALK = 1'b1,
    parameter int unsigned RETRIES = DN_RETRIES,
    localparam int unsigned IDX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned WORDS = TREE_ARITY
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation from the cache
    input  logic                   i_alloc_valid,
    output logic                   o_alloc_ready,
    input  line_addr_t             i_alloc_line_addr,
    input  ctr_idx_t               i_alloc_index,
    input  line_t                  i_alloc_data,
    input  logic       [WORDS-1:0] i_alloc_word_valid,

    // Entries that hold back fetches of their line
    output logic       [ENTRIES-1:0] o_entry_valid,
    output line_addr_t [ENTRIES-1:0] o_entry_line_addr,
    output ctr_idx_t   [ENTRIES-1:0] o_entry_index,
    output logic                     o_empty,

    // Downstream requests and responses
    output logic    o_dn_valid,
    input  logic    i_dn_ready,
    output dn_req_t o_dn,
    input  logic    i_dn_rsp_valid,
    input  dn_rsp_t i_dn_rsp,

    // Update walks
    output logic      o_walk_valid,
    input  logic      i_walk_ready,
    output walk_req_t o_walk,
    input  logic      i_walk_rsp_valid,
    input  walk_rsp_t i_walk_rsp,

    // Downstream-fatal report
    output logic     o_err_valid,
    output err_evt_t o_err
);

  localparam int unsigned RETRY_W = $clog2(RETRIES + 1);
  localparam int unsigned TAG_IDX_W = JOB_W - 1;

  typedef enum logic [1:0] {
    RD_NONE,
    RD_DN,
    RD_WALK
  } read_dest_e;

  // Entry state
  logic [ENTRIES-1:0] valid_r;
  line_addr_t [ENTRIES-1:0] line_addr_r;
  ctr_idx_t [ENTRIES-1:0] index_r;
  logic [ENTRIES-1:0][WORDS-1:0] word_valid_r;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_r;
  logic [ENTRIES-1:0] wr_busy_r;
  logic [ENTRIES-1:0] wr_done_r;
  logic [ENTRIES-1:0] walk_sent_r;
  logic [ENTRIES-1:0] walk_done_r;
  logic [ENTRIES-1:0][RETRY_W-1:0] retries_r;

  // Output registers
  logic dn_valid_r;
  dn_req_t dn_r;
  logic walk_valid_r;
  walk_req_t walk_r;

  // RAM port
  logic ram_en;
  logic ram_we;
  logic [IDX_W-1:0] ram_addr;
  line_t ram_wdata;
  line_t ram_rdata;
  read_dest_e rd_dest_r;
  logic [IDX_W-1:0] rd_idx_r;

  // Free entry
  logic [ENTRIES-1:0] free_vec;
  logic [IDX_W-1:0] free_idx;
  logic free_any;

  always_comb begin
    free_vec = ~valid_r;
    free_idx = '0;
    free_any = 1'b0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (free_vec[i]) begin
        free_idx = IDX_W'(i);
        free_any = 1'b1;
      end
    end
  end

  assign o_alloc_ready = free_any;
  assign o_entry_valid = valid_r;
  assign o_entry_line_addr = line_addr_r;
  assign o_entry_index = index_r;
  assign o_empty = ~|valid_r;

  // Pick work for the RAM read port
  logic [ENTRIES-1:0] can_write;
  logic [ENTRIES-1:0] can_walk;
  logic [IDX_W-1:0] write_pick;
  logic [IDX_W-1:0] walk_pick;
  logic write_any;
  logic walk_any;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      can_write[i] = valid_r[i] && (older_r[i] == '0) && !wr_busy_r[i] && !wr_done_r[i];
      can_walk[i]  = UPDATE_WALK && valid_r[i] && !walk_sent_r[i];
    end
    write_pick = '0;
    walk_pick  = '0;
    write_any  = 1'b0;
    walk_any   = 1'b0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (can_write[i]) begin
        write_pick = IDX_W'(i);
        write_any  = 1'b1;
      end
      if (can_walk[i]) begin
        walk_pick = IDX_W'(i);
        walk_any  = 1'b1;
      end
    end
  end

  // Arbitrate the one-port RAM
  logic do_alloc;
  logic do_dn_read;
  logic do_walk_read;
  logic dn_slot_free;
  logic walk_slot_free;

  assign dn_slot_free   = !dn_valid_r && (rd_dest_r != RD_DN);
  assign walk_slot_free = !walk_valid_r && (rd_dest_r != RD_WALK);

  always_comb begin
    do_alloc = i_alloc_valid && free_any;
    do_dn_read = !do_alloc && dn_slot_free && write_any;
    do_walk_read = !do_alloc && !do_dn_read && walk_slot_free && walk_any;
  end

  always_comb begin
    ram_en = do_alloc || do_dn_read || do_walk_read;
    ram_we = do_alloc;
    ram_addr = walk_pick;
    ram_wdata = i_alloc_data;
    if (do_alloc) begin
      ram_addr = free_idx;
    end else if (do_dn_read) begin
      ram_addr = write_pick;
    end
  end

  ume_ram_1p #(
      .DEPTH(ENTRIES),
      .WIDTH(LINE_BITS)
  ) u_data (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_dest_r <= RD_NONE;
    end else if (do_dn_read) begin
      rd_dest_r <= RD_DN;
    end else if (do_walk_read) begin
      rd_dest_r <= RD_WALK;
    end else begin
      rd_dest_r <= RD_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_idx_r <= ram_addr;
  end

  // Decode responses
  logic rsp_ours;
  logic [IDX_W-1:0] rsp_idx;
  logic rsp_ok;
  logic write_rsp;
  logic write_retry;
  logic write_fatal;

  assign rsp_ours = i_dn_rsp_valid && i_dn_rsp.tag[JOB_W-1];
  assign rsp_idx = IDX_W'(i_dn_rsp.tag[TAG_IDX_W-1:0]);
  assign rsp_ok = (i_dn_rsp.resp == RESP_OKAY) || (i_dn_rsp.resp == RESP_EXOKAY);
  assign write_rsp = rsp_ours && i_dn_rsp.write;
  assign write_retry = write_rsp && !rsp_ok && (retries_r[rsp_idx] != RETRY_W'(RETRIES));
  assign write_fatal = write_rsp && !rsp_ok && (retries_r[rsp_idx] == RETRY_W'(RETRIES));

  // Entry bookkeeping
  logic [ENTRIES-1:0] retire;
  logic walk_rsp_ours;
  logic [IDX_W-1:0] walk_rsp_idx;

  logic unused_rsp;

  assign unused_rsp = ^{i_walk_rsp.fail, i_walk_rsp.level, i_dn_rsp.beat, i_dn_rsp.data};
  assign walk_rsp_ours = i_walk_rsp_valid && i_walk_rsp.tag[JOB_W-1] && (i_walk_rsp.op == WALK_UPDATE);
  assign walk_rsp_idx = IDX_W'(i_walk_rsp.tag[TAG_IDX_W-1:0]);

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      retire[i] = valid_r[i] && wr_done_r[i] && walk_done_r[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      wr_busy_r <= '0;
      wr_done_r <= '0;
      walk_sent_r <= '0;
      walk_done_r <= '0;
      older_r <= '0;
    end else begin
      // Retire finished entries
      for (int i = 0; i < ENTRIES; i++) begin
        if (retire[i]) begin
          valid_r[i] <= 1'b0;
        end
        for (int j = 0; j < ENTRIES; j++) begin
          if (retire[j]) begin
            older_r[i][j] <= 1'b0;
          end
        end
      end

      // Allocate behind any entry of the same line
      if (do_alloc) begin
        valid_r[free_idx] <= 1'b1;
        wr_busy_r[free_idx] <= 1'b0;
        wr_done_r[free_idx] <= 1'b0;
        walk_sent_r[free_idx] <= !UPDATE_WALK;
        walk_done_r[free_idx] <= !UPDATE_WALK;
        for (int j = 0; j < ENTRIES; j++) begin
          older_r[free_idx][j] <= valid_r[j] && !retire[j] && (line_addr_r[j] == i_alloc_line_addr);
        end
      end

      // Write issue and response
      if (dn_valid_r && i_dn_ready && dn_r.cls == DN_META_WR) begin
        wr_busy_r[IDX_W'(dn_r.tag[TAG_IDX_W-1:0])] <= 1'b1;
      end
      if (write_rsp) begin
        wr_busy_r[rsp_idx] <= 1'b0;
        wr_done_r[rsp_idx] <= !write_retry;
      end

      // Update walk issue and response
      if (do_walk_read) begin
        walk_sent_r[walk_pick] <= 1'b1;
      end
      if (walk_rsp_ours) begin
        walk_done_r[walk_rsp_idx] <= 1'b1;
      end
    end
  end

  // Entry payload
  always_ff @(posedge i_clk) begin
    if (do_alloc) begin
      line_addr_r[free_idx] <= i_alloc_line_addr;
      index_r[free_idx] <= i_alloc_index;
      word_valid_r[free_idx] <= i_alloc_word_valid;
      retries_r[free_idx] <= '0;
    end
    if (write_retry) begin
      retries_r[rsp_idx] <= retries_r[rsp_idx] + 1'b1;
    end
  end

  // Strobe only the tags that the entry holds, in groups of eight bytes
  logic [LINE_BYTES-1:0] write_strb;

  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      write_strb[w*8+:8] = {8{word_valid_r[rd_idx_r][w]}};
    end
  end

  // Downstream request register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dn_valid_r <= 1'b0;
    end else if (dn_valid_r && i_dn_ready) begin
      dn_valid_r <= 1'b0;
    end else if (rd_dest_r == RD_DN) begin
      dn_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_dest_r == RD_DN) begin
      dn_r.cls <= DN_META_WR;
      dn_r.tag <= {1'b1, TAG_IDX_W'(rd_idx_r)};
      dn_r.line_addr <= line_addr_r[rd_idx_r];
      dn_r.data <= ram_rdata;
      dn_r.strb <= write_strb;
    end
  end

  assign o_dn_valid = dn_valid_r;
  assign o_dn = dn_r;

  // Update walk register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_valid_r <= 1'b0;
    end else if (walk_valid_r && i_walk_ready) begin
      walk_valid_r <= 1'b0;
    end else if (rd_dest_r == RD_WALK) begin
      walk_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_dest_r == RD_WALK) begin
      walk_r.tag <= {1'b1, TAG_IDX_W'(rd_idx_r)};
      walk_r.op <= WALK_UPDATE;
      walk_r.index <= index_r[rd_idx_r];
      walk_r.block <= ram_rdata;
    end
  end

  assign o_walk_valid = walk_valid_r;
  assign o_walk = walk_r;

  // Report a write that ran out of retries
  logic err_valid_r;
  err_evt_t err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= write_fatal;
    end
  end

  always_ff @(posedge i_clk) begin
    err_r.cause <= CAUSE_DN_FATAL;
    err_r.level <= '0;
    err_r.addr  <= {line_addr_r[rsp_idx], {LINE_OFS_W{1'b0}}};
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dn_valid && !i_dn_ready |=> o_dn_valid && $stable(
      o_dn
  ))
  else $error("wbuf: downstream request changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_valid && !i_walk_ready |=> o_walk_valid && $stable(
      o_walk
  ))
  else $error("wbuf: walk request changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_rsp |-> valid_r[rsp_idx] && wr_busy_r[rsp_idx])
  else $error("wbuf: write response for an idle entry");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_rsp_ours |-> valid_r[walk_rsp_idx] && walk_sent_r[walk_rsp_idx] && !walk_done_r[walk_rsp_idx])
  else $error("wbuf: update walk response for an idle entry");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_ours |-> i_dn_rsp.write)
  else $error("wbuf: read response for the write-back buffer");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) do_alloc |-> i_alloc_word_valid != '0)
  else $error("wbuf: line without a valid tag allocated");

endmodule
