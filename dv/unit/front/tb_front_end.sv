// Front-end testbench

module tb_front_end #(
    parameter string TEST = "front_end"
);
  import ume_pkg::*;

  localparam int unsigned READS = 32;
  localparam int unsigned WRITES = 16;
  localparam logic [PAGE_ADDR_W-1:0] WIN_BASE = 28'h100;
  localparam logic [WIN_PAGES_W-1:0] WIN_PAGES = 64;
  localparam logic [PAGE_ADDR_W-1:0] META_BASE = 28'h1000;
  localparam int unsigned TIMEOUT = 400000;

  // Metadata layout of the specification in pages from the metadata base: the
  // region, the end of the counter lines and the first level-6 node
  localparam logic [PAGE_ADDR_W-1:0] META_PAGES = 28'h8_E000;
  localparam logic [PAGE_ADDR_W-1:0] META_CTR_END = 28'h8_8000;
  localparam logic [PAGE_ADDR_W-1:0] META_L6_FIRST = 28'h8_D000;
  localparam logic [1:0] FIXED = 2'b00;
  localparam logic [1:0] INCR = 2'b01;
  localparam logic [1:0] WRAP = 2'b10;
  localparam int unsigned NUM_IDS = 1 << ID_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // -------------------------------------------------------------------------
  // DUT
  // -------------------------------------------------------------------------

  logic awvalid = 1'b0;
  logic awready;
  logic [ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  key_id_t awuser;
  logic wvalid = 1'b0;
  logic wready;
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready = 1'b0;
  logic [ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  key_id_t aruser;
  logic rvalid;
  logic rready = 1'b0;
  logic [ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  cfg_t cfg;
  logic [WIN_PAGES_W-1:0] win_pages = WIN_PAGES;
  logic [PAGE_ADDR_W-1:0] meta_base = META_BASE;
  logic locked = 1'b0;
  logic tree_valid = 1'b1;
  logic [NUM_KEYS-1:0] slot_valid = '1;
  logic [NUM_KEYS-1:0] slot_hold = '0;
  logic [NUM_KEYS-1:0] slot_start = '0;
  int unsigned reloads[NUM_KEYS];
  logic init_begin = 1'b0;
  logic init_accepted = 1'b0;
  logic init_early;
  logic init_early_rd;
  logic init_active = 1'b0;
  page_idx_t init_page = '0;
  logic [WIN_PAGES_W-1:0] init_pages = '0;

  // The command's region as the model sees it from the start cycle on, and
  // whether the check will accept the start
  page_idx_t model_page = '0;
  logic [WIN_PAGES_W-1:0] model_pages = '0;
  bit init_start_ok = 1'b0;
  logic init_region_last = 1'b0;
  int unsigned late_refusals = 0;
  int unsigned start_refusals = 0;

  always @(posedge clk) init_region_last <= init_active;

  // The region is refused to requests accepted from an accepted start to the
  // cycle after the region closes, the last cycle of STATUS.INIT_BUSY
  function automatic bit init_refusing();
    return (init_begin && init_start_ok) || init_accepted || init_active || init_region_last;
  endfunction

  logic rd_alloc_valid;
  logic rd_alloc_ready = 1'b0;
  logic rd_all_held = 1'b0;
  trk_alloc_t rd_alloc;
  logic wr_alloc_valid;
  logic wr_alloc_ready = 1'b0;
  trk_alloc_t wr_alloc;
  logic wr_data_valid;
  logic [$clog2(WRITES)-1:0] wr_data_idx;
  line_t wr_data;
  logic [LINE_BYTES-1:0] wr_strb;
  logic rd_rsp_valid = 1'b0;
  logic [ID_W-1:0] rd_alloc_id;
  logic rd_alloc_last;
  logic [$clog2(READS)-1:0] rd_alloc_idx;
  logic [$clog2(READS)-1:0] rd_rsp_idx = '0;
  logic [ID_W-1:0] wr_alloc_id;
  logic [$clog2(WRITES)-1:0] wr_alloc_idx;
  logic [$clog2(WRITES)-1:0] wr_rsp_idx = '0;
  logic rd_rsp_ready;
  line_t rd_rsp_data;
  axi_resp_e rd_rsp_resp;
  logic wr_rsp_valid = 1'b0;
  logic wr_rsp_ready;
  axi_resp_e wr_rsp_resp;
  logic rd_refuse_valid;
  refuse_e rd_refuse_reason;
  logic wr_refuse_valid;
  refuse_e wr_refuse_reason;
  logic [NUM_KEYS-1:0] slot_busy;
  logic busy;

  assign cfg = '{
          win_base: WIN_BASE,
          win_pages: win_pages,
          meta_base: meta_base,
          arb_data_weight: 4'd0,
          arb_meta_weight: 4'd0,
          arb_meta_credits: 5'd0
      };

  ume_front_end #(
      .READ_ENTRIES (READS),
      .WRITE_ENTRIES(WRITES)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_s_awvalid       (awvalid),
      .o_s_awready       (awready),
      .i_s_awid          (awid),
      .i_s_awaddr        (awaddr),
      .i_s_awlen         (awlen),
      .i_s_awsize        (awsize),
      .i_s_awburst       (awburst),
      .i_s_awlock        (1'b0),
      .i_s_awcache       (4'd0),
      .i_s_awprot        (3'd0),
      .i_s_awqos         (4'd0),
      .i_s_awuser        (awuser),
      .i_s_wvalid        (wvalid),
      .o_s_wready        (wready),
      .i_s_wdata         (wdata),
      .i_s_wstrb         (wstrb),
      .i_s_wlast         (wlast),
      .o_s_bvalid        (bvalid),
      .i_s_bready        (bready),
      .o_s_bid           (bid),
      .o_s_bresp         (bresp),
      .i_s_arvalid       (arvalid),
      .o_s_arready       (arready),
      .i_s_arid          (arid),
      .i_s_araddr        (araddr),
      .i_s_arlen         (arlen),
      .i_s_arsize        (arsize),
      .i_s_arburst       (arburst),
      .i_s_arlock        (1'b1),
      .i_s_arcache       (4'd0),
      .i_s_arprot        (3'd0),
      .i_s_arqos         (4'd0),
      .i_s_aruser        (aruser),
      .o_s_rvalid        (rvalid),
      .i_s_rready        (rready),
      .o_s_rid           (rid),
      .o_s_rdata         (rdata),
      .o_s_rresp         (rresp),
      .o_s_rlast         (rlast),
      .i_cfg             (cfg),
      .i_locked          (locked),
      .i_tree_valid      (tree_valid),
      .i_slot_valid      (slot_valid),
      .i_slot_hold       (slot_hold),
      .i_slot_start      (slot_start),
      .i_init_begin      (init_begin),
      .i_init_accepted   (init_accepted),
      .i_init_active     (init_active),
      .i_init_closed     (1'b0),
      .i_init_page       (init_page),
      .i_init_pages      (init_pages),
      .o_rd_alloc_valid  (rd_alloc_valid),
      .i_rd_alloc_ready  (rd_alloc_ready),
      .i_rd_all_held     (rd_all_held),
      .o_rd_alloc        (rd_alloc),
      .o_rd_alloc_id     (rd_alloc_id),
      .o_rd_alloc_last   (rd_alloc_last),
      .o_rd_alloc_early  (),
      .i_rd_alloc_idx    (rd_alloc_idx),
      .o_wr_alloc_valid  (wr_alloc_valid),
      .i_wr_alloc_ready  (wr_alloc_ready),
      .o_wr_alloc        (wr_alloc),
      .o_wr_alloc_id     (wr_alloc_id),
      .o_wr_alloc_early  (),
      .i_wr_alloc_idx    (wr_alloc_idx),
      .o_wr_data_valid   (wr_data_valid),
      .o_wr_data_idx     (wr_data_idx),
      .o_wr_data         (wr_data),
      .o_wr_strb         (wr_strb),
      .i_rd_rsp_valid    (rd_rsp_valid),
      .o_rd_rsp_ready    (rd_rsp_ready),
      .i_rd_rsp_idx      (rd_rsp_idx),
      .i_rd_rsp_data     (rd_rsp_data),
      .i_rd_rsp_resp     (rd_rsp_resp),
      .i_wr_rsp_valid    (wr_rsp_valid),
      .o_wr_rsp_ready    (wr_rsp_ready),
      .i_wr_rsp_idx      (wr_rsp_idx),
      .i_wr_rsp_resp     (wr_rsp_resp),
      .o_rd_refuse_valid (rd_refuse_valid),
      .o_rd_refuse_reason(rd_refuse_reason),
      .o_wr_refuse_valid (wr_refuse_valid),
      .o_wr_refuse_reason(wr_refuse_reason),
      .o_slot_busy       (slot_busy),
      .o_init_early      (init_early),
      .o_init_early_rd   (init_early_rd),
      .o_busy            (busy)
  );

  // -------------------------------------------------------------------------
  // Reference model of bursts and lines
  // -------------------------------------------------------------------------

  typedef struct {
    logic [ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    key_id_t key_id;
  } burst_t;

  // One expected line operation
  typedef struct {
    line_addr_t line_addr;
    key_id_t key_id;
    trk_cls_e cls;
    refuse_e reason;
    int unsigned seq;
    line_t data;
    logic [LINE_BYTES-1:0] strb;
    bit late;
    int unsigned reload;
  } line_op_t;

  // One expected response beat
  typedef struct {
    int unsigned op;
    bit half;
    bit last;
  } beat_t;

  int stall_pct = 20;
  int rsp_lat_max = 8;
  int unsigned acc_seq = 0;

  // First burst accepted in or after the last start cycle
  int unsigned init_first_seq = 0;

  function automatic bit stall();
    return ($urandom_range(99) < stall_pct);
  endfunction

  function automatic bit is_bad(input burst_t b);
    if (b.burst == FIXED || b.burst == 2'b11 || b.size > 3'd5) return 1'b1;
    if (b.burst == WRAP) begin
      if (!(b.len inside {8'd1, 8'd3, 8'd7, 8'd15})) return 1'b1;
      if ((b.addr & ((ADDR_W'(1) << b.size) - 1)) != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Beat addresses as the AXI rules give them
  function automatic void beat_addrs(input burst_t b, ref logic [ADDR_W-1:0] addrs[$]);
    logic [ADDR_W-1:0] bytes = ADDR_W'(1) << b.size;
    logic [ADDR_W-1:0] aligned = b.addr & ~(bytes - 1);
    logic [ADDR_W-1:0] wrap_size = bytes * (ADDR_W'(b.len) + 1);
    logic [ADDR_W-1:0] wrap_low = b.addr & ~(wrap_size - 1);
    addrs.delete();
    for (int n = 0; n <= b.len; n++) begin
      if (is_bad(b)) addrs.push_back(b.addr);
      else if (b.burst == INCR) addrs.push_back((n == 0) ? b.addr : aligned + n * bytes);
      else addrs.push_back(wrap_low + ((aligned - wrap_low + n * bytes) % wrap_size));
    end
  endfunction

  function automatic bit in_window(input logic [ADDR_W-1:0] addr);
    logic [PAGE_ADDR_W-1:0] page = addr[ADDR_W-1:PAGE_OFS_W];
    return page >= WIN_BASE && page < WIN_BASE + win_pages;
  endfunction

  function automatic bit line_in_region(input line_addr_t line_addr);
    logic [PAGE_ADDR_W-1:0] page = line_addr[LINE_ADDR_W-1:LINE_IN_PAGE_W];
    int unsigned index = page - WIN_BASE;
    return in_window({line_addr, 6'd0}) && index >= model_page && index < model_page + model_pages;
  endfunction

  function automatic refuse_e reason_of(input burst_t b, input logic [ADDR_W-1:0] addr);
    logic [PAGE_ADDR_W-1:0] page = addr[ADDR_W-1:PAGE_OFS_W];
    if (in_window(addr)) begin
      automatic int unsigned index = page - WIN_BASE;
      if (locked) return REFUSE_LOCKED;
      if (!tree_valid) return REFUSE_NO_TREE;
      if (!slot_valid[b.key_id]) return REFUSE_NO_KEY;
      if (init_refusing() && index >= model_page && index < model_page + model_pages) begin
        if (!init_active && init_region_last) late_refusals++;
        if (init_begin) start_refusals++;
        return REFUSE_INIT;
      end
      if (is_bad(b)) return REFUSE_UNSUPPORTED;
    end else begin
      if (win_pages != 0 && page >= meta_base && page < meta_base + META_PAGES) return REFUSE_META;
      if (is_bad(b)) return REFUSE_UNSUPPORTED;
    end
    return REFUSE_NONE;
  endfunction

  // Expected traffic
  line_op_t rd_ops[$];
  line_op_t wr_ops[$];
  int unsigned rd_ops_base = 0;
  int unsigned wr_ops_base = 0;
  beat_t r_expect[NUM_IDS][$];
  int b_expect[NUM_IDS][$];

  // What the tracker stand-in handed back, by operation number
  line_t rd_data_given[int unsigned];
  axi_resp_e rd_resp_given[int unsigned];
  axi_resp_e wr_resp_given[int unsigned];
  int unsigned wr_first_op[$];
  int unsigned wr_burst_ops[$];
  int unsigned refusals_expected = 0;
  int unsigned refusals_seen = 0;
  int unsigned early_write_refusals = 0;

  // Split an accepted read burst into its expected lines and beats
  task automatic expect_read(input burst_t b, input int unsigned seq);
    logic [ADDR_W-1:0] addrs[$];
    int unsigned op = rd_ops_base + rd_ops.size();
    beat_addrs(b, addrs);
    foreach (addrs[n]) begin
      if (n == 0 || addrs[n][ADDR_W-1:LINE_OFS_W] != addrs[n-1][ADDR_W-1:LINE_OFS_W]) begin
        line_op_t line_op;
        if (n != 0) op++;
        line_op.line_addr = addrs[n][ADDR_W-1:LINE_OFS_W];
        line_op.key_id = b.key_id;
        line_op.reason = reason_of(b, addrs[n]);
        line_op.cls = (line_op.reason != REFUSE_NONE) ? TRK_REFUSED :
            in_window(addrs[n]) ? TRK_PROT : TRK_PASS;
        line_op.seq = seq;
        line_op.late = slot_hold[b.key_id] || slot_start[b.key_id];
        line_op.reload = reloads[b.key_id] + slot_start[b.key_id];
        rd_ops.push_back(line_op);
      end
      r_expect[b.id].push_back('{op, addrs[n][LINE_OFS_W-1], n == b.len});
    end
  endtask

  // Split an accepted write burst, with the data it will carry
  task automatic expect_write(input burst_t b, input int unsigned seq,
                              input logic [DATA_W-1:0] data[$], input logic [STRB_W-1:0] strb[$]);
    logic [ADDR_W-1:0] addrs[$];
    int unsigned first = wr_ops_base + wr_ops.size();
    beat_addrs(b, addrs);
    foreach (addrs[n]) begin
      if (n != 0 && addrs[n][ADDR_W-1:LINE_OFS_W] != addrs[n-1][ADDR_W-1:LINE_OFS_W] &&
          addrs[n][ADDR_W-1:LINE_OFS_W] == addrs[0][ADDR_W-1:LINE_OFS_W]) begin
        // Move the first line to the end when the burst comes back to it
        line_op_t first_op = wr_ops[first-wr_ops_base];
        wr_ops.delete(first - wr_ops_base);
        wr_ops.push_back(first_op);
      end else if (n == 0 || addrs[n][ADDR_W-1:LINE_OFS_W] != addrs[n-1][ADDR_W-1:LINE_OFS_W]) begin
        line_op_t line_op;
        line_op.line_addr = addrs[n][ADDR_W-1:LINE_OFS_W];
        line_op.key_id = b.key_id;
        line_op.seq = seq;
        line_op.data = '0;
        line_op.strb = '0;
        line_op.late = slot_hold[b.key_id] || slot_start[b.key_id];
        line_op.reload = reloads[b.key_id] + slot_start[b.key_id];
        wr_ops.push_back(line_op);
      end
      for (int k = 0; k < STRB_W; k++) begin
        if (strb[n][k]) begin
          wr_ops[$].data[DATA_W*addrs[n][LINE_OFS_W-1]+8*k+:8] = data[n][8*k+:8];
          wr_ops[$].strb[STRB_W*addrs[n][LINE_OFS_W-1]+k] = 1'b1;
        end
      end
      if (n == b.len || addrs[n+1][ADDR_W-1:LINE_OFS_W] != addrs[n][ADDR_W-1:LINE_OFS_W]) begin
        wr_ops[$].reason = reason_of(b, addrs[n]);
        wr_ops[$].cls = (wr_ops[$].reason != REFUSE_NONE) ? TRK_REFUSED :
            in_window(addrs[n]) ? TRK_PROT : TRK_PASS;
      end
    end
    wr_first_op.push_back(first);
    wr_burst_ops.push_back(wr_ops_base + wr_ops.size() - first);
    b_expect[b.id].push_back(int'(first));
  endtask

  // -------------------------------------------------------------------------
  // AXI master
  // -------------------------------------------------------------------------

  burst_t ar_todo[$];
  burst_t aw_todo[$];
  typedef struct {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    bit last;
  } w_beat_t;
  w_beat_t w_todo[$];
  logic [DATA_W-1:0] aw_data[$][$];
  logic [STRB_W-1:0] aw_strb[$][$];
  bit hold_w = 1'b0;
  int unsigned r_beats = 0;
  int unsigned b_count = 0;

  task automatic queue_burst(input bit write, input logic [ID_W-1:0] id,
                             input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                             input logic [2:0] size, input logic [1:0] kind,
                             input key_id_t key_id = 6'd1, input bit partial = 1'b0);
    burst_t b = '{id, addr, len, size, kind, key_id};
    if (!write) begin
      ar_todo.push_back(b);
    end else begin
      logic [ADDR_W-1:0] addrs[$];
      logic [DATA_W-1:0] data [$];
      logic [STRB_W-1:0] strb [$];
      beat_addrs(b, addrs);
      foreach (addrs[n]) begin
        logic [DATA_W-1:0] value;
        logic [STRB_W-1:0] lanes = '0;
        logic [ADDR_W-1:0] bytes = ADDR_W'(1) << ((size > 3'd5) ? 3'd5 : size);
        logic [ADDR_W-1:0] aligned = addrs[n] & ~(bytes - 1);
        for (int w = 0; w < DATA_W / 32; w++) value[32*w+:32] = $urandom();
        for (int k = 0; k < STRB_W; k++) begin
          logic [ADDR_W-1:0] lane_addr = {addrs[n][ADDR_W-1:5], 5'(k)};
          if (lane_addr >= addrs[n] && lane_addr < aligned + bytes) lanes[k] = 1'b1;
        end
        if (partial && n == 0) lanes &= {$urandom()} | 32'h1;
        data.push_back(value);
        strb.push_back(lanes);
        w_todo.push_back('{value, lanes, n == len});
      end
      aw_todo.push_back(b);
      aw_data.push_back(data);
      aw_strb.push_back(strb);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (init_begin) init_first_seq = acc_seq;

      // Handshakes of this edge, AW before AR
      if (awvalid && awready) begin
        expect_write(aw_todo.pop_front(), acc_seq++, aw_data.pop_front(), aw_strb.pop_front());
      end
      if (arvalid && arready) begin
        expect_read(ar_todo.pop_front(), acc_seq++);
      end
      if (wvalid && wready) begin
        void'(w_todo.pop_front());
      end

      // Read beats in per-ID order
      if (rvalid && rready) begin
        beat_t exp;
        if (r_expect[rid].size() == 0) begin
          errors++;
          $error("R beat on ID %0d with nothing expected", rid);
        end else begin
          exp = r_expect[rid].pop_front();
          if (!rd_data_given.exists(exp.op)) begin
            errors++;
            $error("R beat on ID %0d before its line %0d was answered", rid, exp.op);
          end else if (rdata !== rd_data_given[exp.op][DATA_W*exp.half+:DATA_W] ||
                       rresp != rd_resp_given[exp.op] || rlast != exp.last) begin
            errors++;
            $error("R beat on ID %0d of line %0d: data or resp %0d or last %0d wrong", rid, exp.op,
                   rresp, rlast);
          end
        end
        r_beats++;
      end

      // One write response per burst
      if (bvalid && bready) begin
        if (b_expect[bid].size() == 0) begin
          errors++;
          $error("B on ID %0d with nothing expected", bid);
        end else begin
          automatic int unsigned first = b_expect[bid].pop_front();
          automatic int unsigned count = 0;
          automatic bit failed = 1'b0;
          foreach (wr_first_op[i]) begin
            if (wr_first_op[i] == first) count = wr_burst_ops[i];
          end
          for (int unsigned op = first; op < first + count; op++) begin
            if (!wr_resp_given.exists(op)) begin
              errors++;
              $error("B on ID %0d before line %0d was answered", bid, op);
            end else if (wr_resp_given[op] != RESP_OKAY) begin
              failed = 1'b1;
            end
          end
          if (bresp != (failed ? RESP_SLVERR : RESP_OKAY)) begin
            errors++;
            $error("B on ID %0d: resp %0d, expected %0d", bid, bresp, failed ? 2 : 0);
          end
        end
        b_count++;
      end

      // Next transfers
      if (!arvalid || arready) begin
        arvalid <= 1'b0;
        if (ar_todo.size() > 0 && !stall()) begin
          arvalid <= 1'b1;
          {arid, araddr, arlen, arsize, arburst, aruser} <= {
            ar_todo[0].id,
            ar_todo[0].addr,
            ar_todo[0].len,
            ar_todo[0].size,
            ar_todo[0].burst,
            ar_todo[0].key_id
          };
        end
      end
      if (!awvalid || awready) begin
        awvalid <= 1'b0;
        if (aw_todo.size() > 0 && !stall()) begin
          awvalid <= 1'b1;
          {awid, awaddr, awlen, awsize, awburst, awuser} <= {
            aw_todo[0].id,
            aw_todo[0].addr,
            aw_todo[0].len,
            aw_todo[0].size,
            aw_todo[0].burst,
            aw_todo[0].key_id
          };
        end
      end
      if (!wvalid || wready) begin
        wvalid <= 1'b0;
        if (w_todo.size() > 0 && !stall() && !hold_w) begin
          wvalid <= 1'b1;
          wdata  <= w_todo[0].data;
          wstrb  <= w_todo[0].strb;
          wlast  <= w_todo[0].last;
        end
      end
      rready <= !stall();
      bready <= !stall();
    end
  end

  // -------------------------------------------------------------------------
  // Tracker stand-in
  // -------------------------------------------------------------------------

  // Lines held by the stand-in, by entry, each answered once due, in order
  // per ID, with the lines of a read burst back to back
  typedef struct {
    line_t data;
    axi_resp_e resp;
    int unsigned due;
    int unsigned op;
    logic [ID_W-1:0] id;
    bit last;
    bit data_in;
  } done_t;
  line_op_t wr_line_exp[int];
  done_t rd_done[int];
  done_t wr_done[int];
  int rd_id_queue[int][$];
  int wr_id_queue[int][$];
  bit rd_in_burst = 1'b0;
  logic [ID_W-1:0] rd_burst_id;
  int unsigned rd_overtakes = 0;

  // New lines take the lowest free entry, found between edges
  always @(negedge clk) begin
    rd_alloc_idx = '0;
    for (int i = READS - 1; i >= 0; i--) begin
      if (!rd_done.exists(i)) rd_alloc_idx = i;
    end
    wr_alloc_idx = '0;
    for (int i = WRITES - 1; i >= 0; i--) begin
      if (!wr_done.exists(i)) wr_alloc_idx = i;
    end
  end
  int unsigned rd_allocs = 0;
  int unsigned wr_allocs = 0;
  int unsigned rd_answered = 0;
  int unsigned wr_answered = 0;
  bit rd_alloc_block = 1'b0;
  bit wr_alloc_block = 1'b0;
  bit fail_pass_writes = 1'b0;

  // Allocation history of each line, for the order check
  typedef struct {
    bit write;
    int unsigned seq;
  } alloc_rec_t;
  alloc_rec_t history[line_addr_t][$];

  task automatic check_order(input bit write, input line_addr_t line_addr, input int unsigned seq);
    if (history.exists(line_addr)) begin
      for (int i = 0; i < history[line_addr].size(); i++) begin
        if (history[line_addr][i].write != write && history[line_addr][i].seq > seq) begin
          errors++;
          $error("line %h: %s of burst %0d allocated after a younger %s of burst %0d", line_addr,
                 write ? "write" : "read", seq, write ? "read" : "write",
                 history[line_addr][i].seq);
        end
      end
    end
    history[line_addr].push_back('{write, seq});
  endtask

  task automatic check_op(input string what, input line_op_t exp, input trk_alloc_t got);
    if (got.line_addr != exp.line_addr || got.cls != exp.cls ||
        (exp.cls == TRK_PROT && (got.key_id != exp.key_id ||
        {got.page, got.line} != WIN_LINE_W'(exp.line_addr - {WIN_BASE, 6'd0})))) begin
      errors++;
      $error("%s: line %h class %0d, expected line %h class %0d", what, got.line_addr, got.cls,
             exp.line_addr, exp.cls);
    end
  endtask

  always @(posedge clk) begin
    rd_rsp_valid <= rd_rsp_valid && !rd_rsp_ready;
    wr_rsp_valid <= wr_rsp_valid && !wr_rsp_ready;
    if (rst_n) begin
      if (wr_alloc_valid && wr_alloc_ready) begin
        automatic line_op_t  exp = wr_ops.pop_front();
        automatic axi_resp_e resp = (exp.cls == TRK_REFUSED) ? RESP_SLVERR : RESP_OKAY;
        check_op("write line", exp, wr_alloc);
        wr_line_exp[wr_alloc_idx] = exp;
        if (exp.cls == TRK_REFUSED) refusals_expected++;
        // A write refused for initialization changes nothing, so a younger
        // read of its line may pass it
        if (exp.reason != REFUSE_INIT) check_order(1'b1, exp.line_addr, exp.seq);
        if (fail_pass_writes && exp.cls == TRK_PASS) resp = RESP_SLVERR;
        wr_done[wr_alloc_idx] = '{'0, resp, cycle, wr_ops_base, wr_alloc_id, 1'b1, 1'b0};
        wr_id_queue[wr_alloc_id].push_back(wr_alloc_idx);
        wr_ops_base++;
        wr_allocs++;
      end
      if (rd_alloc_valid && rd_alloc_ready) begin
        automatic line_op_t exp = rd_ops.pop_front();
        line_t value;
        check_op("read line", exp, rd_alloc);
        if (exp.cls == TRK_REFUSED) refusals_expected++;
        check_order(1'b0, exp.line_addr, exp.seq);
        for (int w = 0; w < LINE_BITS / 32; w++) value[32*w+:32] = $urandom();
        rd_done[rd_alloc_idx] = '{value, (exp.cls == TRK_REFUSED) ? RESP_SLVERR : RESP_OKAY,
                                  cycle + $urandom_range(rsp_lat_max), rd_ops_base, rd_alloc_id,
                                  rd_alloc_last, 1'b1};
        rd_id_queue[rd_alloc_id].push_back(rd_alloc_idx);
        rd_ops_base++;
        rd_allocs++;
      end
      if (rd_refuse_valid) refusals_seen++;
      if (wr_refuse_valid) refusals_seen++;

      // Refuse the early writes of the region that still wait for their
      // entries in the first cycle of an accepted command
      if (init_active && !init_region_last) begin
        foreach (wr_ops[i]) begin
          if (wr_ops[i].seq < init_first_seq && line_in_region(wr_ops[i].line_addr) &&
              wr_ops[i].reason inside {REFUSE_NONE, REFUSE_UNSUPPORTED}) begin
            wr_ops[i].reason = REFUSE_INIT;
            wr_ops[i].cls = TRK_REFUSED;
            early_write_refusals++;
          end
        end
      end

      // Line data reaches its entry after the allocation, and the entry
      // answers only after that
      if (wr_data_valid) begin
        automatic line_op_t exp = wr_line_exp[wr_data_idx];
        if (!wr_done.exists(wr_data_idx) || wr_done[wr_data_idx].data_in) begin
          errors++;
          $error("write data for entry %0d that does not wait for it", wr_data_idx);
        end else begin
          wr_done[wr_data_idx].data_in = 1'b1;
          wr_done[wr_data_idx].due = cycle + $urandom_range(rsp_lat_max);
        end
        for (int k = 0; k < LINE_BYTES; k++) begin
          if (exp.cls != TRK_REFUSED && (wr_strb[k] != exp.strb[k] ||
                                         (exp.strb[k] && wr_data[8*k+:8] != exp.data[8*k+:8]))) begin
            errors++;
            $error("write line %h: byte %0d data or strobe wrong", exp.line_addr, k);
            break;
          end
        end
      end

      // Answers leave their entries
      if (rd_rsp_valid && rd_rsp_ready) begin
        rd_data_given[rd_done[rd_rsp_idx].op] = rd_rsp_data;
        rd_resp_given[rd_done[rd_rsp_idx].op] = rd_rsp_resp;
        foreach (rd_done[i]) begin
          if (rd_done[i].op < rd_done[rd_rsp_idx].op && i != rd_rsp_idx) begin
            rd_overtakes++;
            break;
          end
        end
        rd_done.delete(rd_rsp_idx);
        rd_answered++;
      end
      if (wr_rsp_valid && wr_rsp_ready) begin
        wr_resp_given[wr_done[wr_rsp_idx].op] = wr_rsp_resp;
        wr_done.delete(wr_rsp_idx);
        wr_answered++;
      end

      // Answer the first due line of a random ID
      if (!rd_rsp_valid || rd_rsp_ready) begin
        automatic int ids[$];
        rd_rsp_valid <= 1'b0;
        foreach (rd_id_queue[id]) begin
          if (rd_id_queue[id].size() > 0 && rd_done[rd_id_queue[id][0]].due <= cycle &&
              (!rd_in_burst || id == rd_burst_id)) begin
            ids.push_back(id);
          end
        end
        if (ids.size() > 0) begin
          automatic int id = ids[$urandom_range(ids.size() - 1)];
          automatic int entry = rd_id_queue[id].pop_front();
          rd_rsp_valid <= 1'b1;
          rd_rsp_idx   <= entry;
          rd_rsp_data  <= rd_done[entry].data;
          rd_rsp_resp  <= rd_done[entry].resp;
          rd_in_burst = !rd_done[entry].last;
          rd_burst_id = id;
        end
      end
      if (!wr_rsp_valid || wr_rsp_ready) begin
        automatic int ids[$];
        wr_rsp_valid <= 1'b0;
        foreach (wr_id_queue[id]) begin
          if (wr_id_queue[id].size() > 0 && wr_done[wr_id_queue[id][0]].data_in &&
              wr_done[wr_id_queue[id][0]].due <= cycle) begin
            ids.push_back(id);
          end
        end
        if (ids.size() > 0) begin
          automatic int id = ids[$urandom_range(ids.size() - 1)];
          automatic int entry = wr_id_queue[id].pop_front();
          wr_rsp_valid <= 1'b1;
          wr_rsp_idx   <= entry;
          wr_rsp_resp  <= wr_done[entry].resp;
        end
      end
      rd_alloc_ready <= !stall() && !rd_alloc_block && (rd_allocs - rd_answered < READS);
      wr_alloc_ready <= !stall() && !wr_alloc_block && (wr_allocs - wr_answered < WRITES);
    end
  end

  // Count the reloads of each slot from their key handshakes
  always @(posedge clk) begin
    foreach (slot_start[k]) begin
      if (slot_start[k]) reloads[k] <= reloads[k] + 1;
    end
  end

  // Start a reload: the key handshake, then the hold from the next cycle
  task automatic start_reload(input int slot);
    slot_start[slot] <= 1'b1;
    @(posedge clk);
    slot_start[slot] <= 1'b0;
    slot_hold[slot]  <= 1'b1;
  endtask

  // A request waits for the reload it was taken in, and every other accepted
  // request with lines still for the tracker keeps its slot busy. Compare
  // between edges, once the handshakes of this edge are recorded.
  function automatic bit waits_for_reload(input line_op_t op);
    return op.late && (op.reload == reloads[op.key_id]);
  endfunction

  int unsigned busy_checks = 0;
  int unsigned busy_cycles = 0;
  int unsigned late_cycles = 0;
  int unsigned busy_mismatches = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      automatic logic [NUM_KEYS-1:0] expected = '0;
      automatic bit late_waiting = 1'b0;
      foreach (rd_ops[i]) begin
        if (waits_for_reload(rd_ops[i])) late_waiting = 1'b1;
        else expected[rd_ops[i].key_id] = 1'b1;
      end
      foreach (wr_ops[i]) begin
        if (waits_for_reload(wr_ops[i])) late_waiting = 1'b1;
        else expected[wr_ops[i].key_id] = 1'b1;
      end
      busy_checks++;
      if (expected != '0) busy_cycles++;
      if (late_waiting) late_cycles++;
      if (slot_busy !== expected) begin
        busy_mismatches++;
        errors++;
        if (busy_mismatches <= 5) begin
          $error("slot busy %h, expected %h", slot_busy, expected);
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Test sequence
  // -------------------------------------------------------------------------

  task automatic drain(input string what);
    int unsigned start = cycle;
    while (ar_todo.size() > 0 || aw_todo.size() > 0 || w_todo.size() > 0 || busy ||
           rd_done.size() > 0 || wr_done.size() > 0 || rd_rsp_valid || wr_rsp_valid) begin
      @(posedge clk);
      if (cycle - start > 50000) begin
        errors++;
        $error("%s: no progress", what);
        return;
      end
    end
    repeat (4) @(posedge clk);
    foreach (r_expect[id]) begin
      if (r_expect[id].size() != 0) begin
        errors++;
        $error("%s: ID %0d still waits for %0d R beats", what, id, r_expect[id].size());
      end
      if (b_expect[id].size() != 0) begin
        errors++;
        $error("%s: ID %0d still waits for %0d B", what, id, b_expect[id].size());
      end
    end
    if (refusals_seen != refusals_expected) begin
      errors++;
      $error("%s: %0d refusals reported, %0d expected", what, refusals_seen, refusals_expected);
    end
    $display("[%0d] %s done: %0d read lines, %0d write lines, %0d R beats, %0d B, %0d errors",
             cycle, what, rd_allocs, wr_allocs, r_beats, b_count, errors);
  endtask

  function automatic logic [ADDR_W-1:0] prot_addr(input int unsigned page, input int unsigned ofs);
    return {WIN_BASE + PAGE_ADDR_W'(page), 12'(ofs)};
  endfunction

  function automatic logic [ADDR_W-1:0] pass_addr(input int unsigned page, input int unsigned ofs);
    return {PAGE_ADDR_W'(28'h20 + page), 12'(ofs)};
  endfunction

  task automatic phase_directed();
    // Whole lines, inside and outside the window
    queue_burst(1'b1, 6'd1, prot_addr(0, 0), 8'd1, 3'd5, INCR);
    queue_burst(1'b0, 6'd1, prot_addr(0, 0), 8'd1, 3'd5, INCR);
    queue_burst(1'b1, 6'd2, pass_addr(0, 64), 8'd1, 3'd5, INCR);
    queue_burst(1'b0, 6'd2, pass_addr(0, 64), 8'd1, 3'd5, INCR);

    // Several lines, wrapping and narrow bursts
    queue_burst(1'b0, 6'd3, prot_addr(1, 128), 8'd15, 3'd5, INCR);
    queue_burst(1'b0, 6'd3, prot_addr(1, 32), 8'd1, 3'd5, WRAP);
    queue_burst(1'b0, 6'd4, prot_addr(1, 96), 8'd3, 3'd5, WRAP);
    queue_burst(1'b0, 6'd4, prot_addr(1, 200), 8'd15, 3'd4, WRAP);
    queue_burst(1'b0, 6'd5, pass_addr(1, 7), 8'd100, 3'd0, INCR);
    queue_burst(1'b0, 6'd5, pass_addr(1, 62), 8'd9, 3'd2, INCR);
    queue_burst(1'b1, 6'd6, pass_addr(2, 13), 8'd40, 3'd1, INCR);
    queue_burst(1'b1, 6'd6, pass_addr(2, 256), 8'd7, 3'd3, WRAP);
    queue_burst(1'b1, 6'd7, prot_addr(2, 192), 8'd5, 3'd5, INCR);
    queue_burst(1'b0, 6'd7, prot_addr(2, 192), 8'd5, 3'd5, INCR);

    // Write wraps that come back to their first line
    queue_burst(1'b1, 6'd11, prot_addr(2, 1024 + 56), 8'd15, 3'd3, WRAP);
    queue_burst(1'b1, 6'd11, pass_addr(2, 1024 + 200), 8'd15, 3'd4, WRAP);
    queue_burst(1'b1, 6'd12, prot_addr(2, 2048 + 416), 8'd15, 3'd5, WRAP);

    // Refused shapes, and a partial protected write that is served
    queue_burst(1'b0, 6'd8, prot_addr(3, 0), 8'd3, 3'd5, FIXED);
    queue_burst(1'b1, 6'd8, pass_addr(3, 0), 8'd2, 3'd5, FIXED);
    queue_burst(1'b0, 6'd9, pass_addr(3, 0), 8'd1, 3'd6, INCR);
    queue_burst(1'b0, 6'd9, prot_addr(3, 64), 8'd2, 3'd5, WRAP);
    queue_burst(1'b1, 6'd10, prot_addr(3, 128), 8'd1, 3'd5, INCR, 6'd1, 1'b1);
    queue_burst(1'b1, 6'd10, pass_addr(3, 128), 8'd1, 3'd5, INCR, 6'd1, 1'b1);
    drain("directed bursts");
  endtask

  task automatic phase_refusals();
    // Metadata region, lock, no tree, unloaded slot and initialization
    queue_burst(1'b0, 6'd11, {META_BASE + 28'd5, 12'h40}, 8'd1, 3'd5, INCR);
    queue_burst(1'b1, 6'd11, {META_BASE + 28'd5, 12'h40}, 8'd1, 3'd5, INCR);
    drain("metadata region");

    // Ends of the metadata layout: the last counter line, a level-6 node, the
    // region's last line and the first line past it
    queue_burst(1'b0, 6'd11, {META_BASE + META_CTR_END - 28'd1, 12'hFC0}, 8'd1, 3'd5, INCR);
    queue_burst(1'b1, 6'd11, {META_BASE + META_L6_FIRST, 12'h000}, 8'd1, 3'd5, INCR);
    queue_burst(1'b0, 6'd11, {META_BASE + META_PAGES - 28'd1, 12'hFC0}, 8'd1, 3'd5, INCR);
    queue_burst(1'b1, 6'd11, {META_BASE + META_PAGES - 28'd1, 12'hFC0}, 8'd1, 3'd5, INCR);
    queue_burst(1'b0, 6'd11, {META_BASE + META_PAGES, 12'h000}, 8'd1, 3'd5, INCR);
    queue_burst(1'b1, 6'd11, {META_BASE + META_PAGES, 12'h000}, 8'd1, 3'd5, INCR);
    drain("ends of the metadata region");
    locked = 1'b1;
    queue_burst(1'b0, 6'd12, prot_addr(4, 0), 8'd1, 3'd5, INCR);
    queue_burst(1'b1, 6'd12, prot_addr(4, 0), 8'd1, 3'd5, INCR);
    queue_burst(1'b0, 6'd12, pass_addr(4, 0), 8'd1, 3'd5, INCR);
    drain("locked");
    locked = 1'b0;
    tree_valid = 1'b0;
    queue_burst(1'b0, 6'd13, prot_addr(4, 0), 8'd1, 3'd5, INCR);
    drain("no tree");
    tree_valid = 1'b1;
    slot_valid[9] = 1'b0;
    queue_burst(1'b0, 6'd14, prot_addr(4, 0), 8'd1, 3'd5, INCR, 6'd9);
    queue_burst(1'b1, 6'd14, prot_addr(4, 0), 8'd1, 3'd5, INCR, 6'd9);
    queue_burst(1'b0, 6'd14, prot_addr(4, 0), 8'd1, 3'd5, INCR, 6'd10);
    drain("unloaded slot");
    slot_valid[9] = 1'b1;
    init_page = 22'd5;
    init_pages = 23'd2;
    model_page = 22'd5;
    model_pages = 23'd2;
    @(posedge clk);
    init_active = 1'b1;
    for (int p = 4; p < 8; p++) queue_burst(1'b0, 6'd15, prot_addr(p, 64), 8'd1, 3'd5, INCR);
    drain("region under initialization");
    init_active = 1'b0;

    // Passthrough write errors reach B
    fail_pass_writes = 1'b1;
    queue_burst(1'b1, 6'd16, pass_addr(5, 0), 8'd3, 3'd5, INCR);
    drain("failed passthrough write");
    fail_pass_writes = 1'b0;
  endtask

  // With the window off, every address passes through, the lines of the
  // metadata region included. A window of one page brings back the whole
  // region. The layout changes only while the front end is empty.
  task automatic phase_window_off();
    $display("[%0d] window off, metadata base 0", cycle);
    win_pages = '0;
    meta_base = '0;
    queue_burst(1'b1, 6'd11, 40'h0, 8'd1, 3'd5, INCR);
    queue_burst(1'b0, 6'd11, 40'h0, 8'd1, 3'd5, INCR);
    queue_burst(1'b0, 6'd11, {28'd5, 12'h40}, 8'd1, 3'd5, INCR);
    queue_burst(1'b1, 6'd11, {META_CTR_END - 28'd1, 12'hFC0}, 8'd1, 3'd5, INCR);
    queue_burst(1'b0, 6'd11, {META_L6_FIRST, 12'h000}, 8'd1, 3'd5, INCR);
    queue_burst(1'b0, 6'd11, {META_PAGES - 28'd1, 12'hFC0}, 8'd1, 3'd5, INCR);
    queue_burst(1'b1, 6'd11, {META_PAGES - 28'd1, 12'hFC0}, 8'd1, 3'd5, INCR);
    queue_burst(1'b0, 6'd12, prot_addr(0, 0), 8'd3, 3'd5, INCR);
    queue_burst(1'b1, 6'd12, prot_addr(0, 0), 8'd3, 3'd5, INCR);
    drain("window off");

    $display("[%0d] window of one page", cycle);
    win_pages = 23'd1;
    meta_base = META_BASE;
    queue_burst(1'b0, 6'd11, {META_BASE, 12'h000}, 8'd1, 3'd5, INCR);
    queue_burst(1'b1, 6'd11, {META_BASE + META_PAGES - 28'd1, 12'hFC0}, 8'd1, 3'd5, INCR);
    queue_burst(1'b0, 6'd11, {META_BASE + META_PAGES, 12'h000}, 8'd1, 3'd5, INCR);
    queue_burst(1'b0, 6'd12, prot_addr(0, 0), 8'd1, 3'd5, INCR);
    queue_burst(1'b1, 6'd12, prot_addr(1, 0), 8'd1, 3'd5, INCR);
    drain("window of one page");
    win_pages = WIN_PAGES;
  endtask

  // Fail unless the accepted requests still wait in the front end
  task automatic check_waiting(input int unsigned reads_before, input int unsigned writes_before);
    if (rd_allocs != reads_before || wr_allocs != writes_before) begin
      errors++;
      $error("a request left the front end while the tracker took none");
    end
  endtask

  // A request keeps the tree state of the cycle in which it was accepted. It
  // is served when TREE_VALID falls while it waits, as under a whole-window
  // start, also after a hold for a key reload, and refused when it rises.
  task automatic phase_tree_valid();
    int unsigned reads_before;
    int unsigned writes_before;
    $display("[%0d] tree valid falls under waiting requests", cycle);
    rd_alloc_block = 1'b1;
    wr_alloc_block = 1'b1;
    reads_before = rd_allocs;
    writes_before = wr_allocs;
    queue_burst(1'b0, 6'd13, prot_addr(4, 0), 8'd3, 3'd5, INCR);
    queue_burst(1'b1, 6'd13, prot_addr(4, 256), 8'd3, 3'd5, INCR);
    while (ar_todo.size() != 0 || aw_todo.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    check_waiting(reads_before, writes_before);
    tree_valid <= 1'b0;
    repeat (4) @(posedge clk);
    rd_alloc_block = 1'b0;
    wr_alloc_block = 1'b0;
    drain("tree valid fallen after acceptance");
    tree_valid <= 1'b1;
    @(posedge clk);

    $display("[%0d] tree valid falls under a read held for a key reload", cycle);
    reads_before = rd_allocs;
    start_reload(7);
    queue_burst(1'b0, 6'd14, prot_addr(6, 0), 8'd1, 3'd5, INCR, 6'd7);
    while (ar_todo.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    tree_valid <= 1'b0;
    repeat (20) @(posedge clk);
    if (rd_allocs != reads_before) begin
      errors++;
      $error("a read held for a key reload left its hold when tree valid fell");
    end
    slot_hold[7] <= 1'b0;
    drain("held read after tree valid fell");

    $display("[%0d] tree valid rises under waiting requests", cycle);
    rd_alloc_block = 1'b1;
    wr_alloc_block = 1'b1;
    reads_before = rd_allocs;
    writes_before = wr_allocs;
    queue_burst(1'b0, 6'd15, prot_addr(5, 0), 8'd3, 3'd5, INCR);
    queue_burst(1'b1, 6'd15, prot_addr(5, 256), 8'd3, 3'd5, INCR);
    while (ar_todo.size() != 0 || aw_todo.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    check_waiting(reads_before, writes_before);
    tree_valid <= 1'b1;
    repeat (4) @(posedge clk);
    rd_alloc_block = 1'b0;
    wr_alloc_block = 1'b0;
    drain("tree valid risen after acceptance");
  endtask

  // Pulse an initialization start, and accept it in the next cycle or not.
  // The region moves in the check cycle, as the engine's does.
  task automatic start_init(input bit accept, input page_idx_t page = 22'd5,
                            input logic [WIN_PAGES_W-1:0] pages = 23'd2);
    init_start_ok = accept;
    model_page = page;
    model_pages = pages;
    init_begin <= 1'b1;
    @(posedge clk);
    init_begin <= 1'b0;
    init_accepted <= accept;
    init_page <= page;
    init_pages <= pages;
    @(posedge clk);
    init_accepted <= 1'b0;
    init_active   <= accept;
  endtask

  // Requests waiting in the front end when a start is refused are served by
  // the next accepted command, and requests taken after it are refused
  task automatic phase_init_refused();
    rd_alloc_block = 1'b1;
    wr_alloc_block = 1'b1;
    queue_burst(1'b0, 6'd28, prot_addr(5, 0), 8'd1, 3'd5, INCR);
    queue_burst(1'b1, 6'd29, prot_addr(6, 64), 8'd1, 3'd5, INCR);
    while (ar_todo.size() != 0 || aw_todo.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    start_init(1'b0);
    repeat (4) @(posedge clk);
    if (init_early) begin
      errors++;
      $error("a refused start marked the waiting requests");
    end
    start_init(1'b1);
    repeat (4) @(posedge clk);
    if (!init_early || !init_early_rd) begin
      errors++;
      $error("an accepted start did not mark the waiting requests");
    end

    // Reads leave first, and the write alone keeps the requests early
    rd_alloc_block = 1'b0;
    repeat (10) @(posedge clk);
    if (init_early_rd || !init_early) begin
      errors++;
      $error("early reads %0d and early requests %0d with only the write left", init_early_rd,
             init_early);
    end
    wr_alloc_block = 1'b0;
    while (init_early) @(posedge clk);
    queue_burst(1'b0, 6'd28, prot_addr(6, 0), 8'd1, 3'd5, INCR);
    queue_burst(1'b0, 6'd28, prot_addr(7, 0), 8'd1, 3'd5, INCR);
    drain("requests waiting through a refused start");
    init_active <= 1'b0;
    @(posedge clk);
  endtask

  // An early write of the region that waits for its entries is refused even
  // when it is split after the command, and a read of its line taken after it
  // goes ahead of it. While every read entry waits for write data, the early
  // reads of the front end are left out of the drain.
  task automatic phase_init_front_write();
    int unsigned reads_before;
    int unsigned writes_before;
    int unsigned refusals_before = early_write_refusals;
    $display("[%0d] early write of the region held in the front end", cycle);
    wr_alloc_block = 1'b1;

    // Offer the read only once the write is accepted, because a read accepted
    // first is older and may allocate ahead of it
    queue_burst(1'b1, 6'd30, prot_addr(5, 128), 8'd3, 3'd5, INCR);
    while (aw_todo.size() != 0) @(posedge clk);
    queue_burst(1'b0, 6'd31, prot_addr(5, 128), 8'd1, 3'd5, INCR);
    while (ar_todo.size() != 0) @(posedge clk);
    reads_before = rd_allocs;
    repeat (8) @(posedge clk);
    if (rd_allocs != reads_before) begin
      errors++;
      $error("a read passed an unallocated write of its line before the command");
    end
    start_init(1'b1);
    repeat (12) @(posedge clk);
    if (rd_allocs != reads_before + 1) begin
      errors++;
      $error("a read still waits for a write that the command refused");
    end
    init_active <= 1'b0;
    repeat (8) @(posedge clk);
    wr_alloc_block = 1'b0;
    drain("early write split after the command");
    if (early_write_refusals != refusals_before + 2) begin
      errors++;
      $error("%0d lines of the early write refused, expected 2",
             early_write_refusals - refusals_before);
    end

    // The same for a write held for a key reload across the command
    $display("[%0d] early write of the region held for a key reload", cycle);
    refusals_before = early_write_refusals;
    writes_before = wr_allocs;
    start_reload(7);
    queue_burst(1'b1, 6'd30, prot_addr(6, 256), 8'd3, 3'd5, INCR, 6'd7);
    while (aw_todo.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    start_init(1'b1);
    repeat (8) @(posedge clk);
    init_active <= 1'b0;
    repeat (8) @(posedge clk);
    if (wr_allocs != writes_before) begin
      errors++;
      $error("a write held for a key reload was allocated");
    end
    slot_hold[7] <= 1'b0;
    drain("early write held for a key reload");
    if (early_write_refusals != refusals_before + 2) begin
      errors++;
      $error("%0d lines of the held write refused, expected 2",
             early_write_refusals - refusals_before);
    end

    $display("[%0d] early reads behind read entries that wait for write data", cycle);
    rd_alloc_block = 1'b1;
    rd_all_held = 1'b1;
    queue_burst(1'b0, 6'd31, prot_addr(5, 0), 8'd1, 3'd5, INCR);
    queue_burst(1'b0, 6'd31, prot_addr(6, 0), 8'd1, 3'd5, INCR);
    while (ar_todo.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    start_init(1'b1);
    repeat (4) @(posedge clk);
    if (init_early_rd) begin
      errors++;
      $error("early reads counted while every read entry waits for write data");
    end
    rd_all_held = 1'b0;
    repeat (2) @(posedge clk);
    if (!init_early_rd) begin
      errors++;
      $error("early reads not counted once a read entry stops waiting");
    end
    rd_alloc_block = 1'b0;
    drain("early reads behind held read entries");
    init_active <= 1'b0;
    @(posedge clk);
  endtask

  // Requests to the region accepted in the last cycles of a command are
  // refused however late they are split, and those accepted after it are
  // served. Some rounds stall the tracker as the region closes, some start
  // another command with another region while the refused requests wait, and
  // some refuse the start at its check.
  task automatic queue_near(input int bursts, input int unsigned page);
    for (int i = 0; i < bursts; i++) begin
      automatic int unsigned line = $urandom_range(59);
      queue_burst($urandom_range(1), 6'($urandom_range(3)), prot_addr(
                  page - 1 + $urandom_range(3), 64 * line), 8'($urandom_range(7)), 3'd5, INCR);
    end
  endtask

  task automatic phase_init_race();
    int unsigned late_before = late_refusals;
    int unsigned start_before = start_refusals;
    for (int round = 0; round < 24; round++) begin
      automatic int unsigned page = 4 + round % 3;
      automatic bit accept = (round % 6) != 5;
      automatic bit block = round[0];
      stall_pct = (round % 4 == 3) ? 30 : 0;
      queue_near(6, page);
      repeat ($urandom_range(3)) @(posedge clk);
      start_init(accept, 22'(page), 23'd2);
      queue_near(40, page);
      repeat ($urandom_range(2, 12)) @(posedge clk);
      rd_alloc_block = block;
      wr_alloc_block = block;
      repeat (round % 8) @(posedge clk);
      init_active <= 1'b0;
      repeat ($urandom_range(4, 10)) @(posedge clk);
      if (round % 3 == 0) begin
        start_init(1'b1, 22'(page + 3), 23'd2);
        queue_near(10, page + 3);
        repeat (8) @(posedge clk);
        rd_alloc_block = 1'b0;
        wr_alloc_block = 1'b0;
        while (ar_todo.size() > 0 || aw_todo.size() > 0) @(posedge clk);
        repeat ($urandom_range(8)) @(posedge clk);
        init_active <= 1'b0;
        repeat (4) @(posedge clk);
      end
      rd_alloc_block = 1'b0;
      wr_alloc_block = 1'b0;
      drain($sformatf("requests around the end of command %0d", round));
    end
    stall_pct = 20;
    $display("[%0d] %0d lines accepted in the cycle after their region closed and refused", cycle,
             late_refusals - late_before);
    $display("[%0d] %0d lines accepted in the start cycle and refused", cycle,
             start_refusals - start_before);
    if (late_refusals == late_before || start_refusals == start_before) begin
      errors++;
      $error("no line accepted in the first or the last cycle of a command was refused");
    end
  endtask

  // A slot on hold keeps its requests waiting
  task automatic phase_hold();
    int unsigned allocs_before = rd_allocs;
    int unsigned wr_allocs_before = wr_allocs;
    start_reload(7);
    queue_burst(1'b0, 6'd17, prot_addr(6, 0), 8'd1, 3'd5, INCR, 6'd7);
    queue_burst(1'b1, 6'd17, prot_addr(6, 128), 8'd1, 3'd5, INCR, 6'd7);
    repeat (60) @(posedge clk);
    if (rd_allocs != allocs_before || wr_allocs != wr_allocs_before) begin
      errors++;
      $error("a request with a held key was allocated");
    end
    if (slot_busy[7]) begin
      errors++;
      $error("a request taken during the reload keeps its slot busy");
    end
    slot_hold[7] <= 1'b0;
    drain("key slot on hold");

    // A request taken before the reload goes on, and keeps the slot busy
    rd_alloc_block = 1'b1;
    wr_alloc_block = 1'b1;
    allocs_before = rd_allocs;
    wr_allocs_before = wr_allocs;
    queue_burst(1'b0, 6'd18, prot_addr(6, 64), 8'd1, 3'd5, INCR, 6'd7);
    queue_burst(1'b1, 6'd19, prot_addr(6, 192), 8'd1, 3'd5, INCR, 6'd7);
    while (ar_todo.size() != 0 || aw_todo.size() != 0) @(posedge clk);
    start_reload(7);
    repeat (10) @(posedge clk);
    if (!slot_busy[7]) begin
      errors++;
      $error("a request taken before the reload does not keep its slot busy");
    end
    rd_alloc_block = 1'b0;
    repeat (20) @(posedge clk);
    if (rd_allocs == allocs_before || !slot_busy[7]) begin
      errors++;
      $error("a read taken before the reload was held, or its write lost the slot");
    end
    wr_alloc_block = 1'b0;
    repeat (20) @(posedge clk);
    if (wr_allocs == wr_allocs_before || slot_busy[7]) begin
      errors++;
      $error("a write taken before the reload was held");
    end
    slot_hold[7] <= 1'b0;
    drain("requests taken before a reload");
  endtask

  // A request held through one reload of its slot and still waiting when a
  // second reload starts is served with the first reload's key, so the second
  // reload waits for it and does not hold it
  task automatic phase_reload_nesting();
    int unsigned rd_before;
    int unsigned wr_before;
    rd_alloc_block = 1'b1;
    wr_alloc_block = 1'b1;
    start_reload(9);
    queue_burst(1'b0, 6'd23, prot_addr(9, 0), 8'd3, 3'd5, INCR, 6'd9);
    queue_burst(1'b1, 6'd24, prot_addr(9, 256), 8'd1, 3'd5, INCR, 6'd9);
    while (ar_todo.size() != 0 || aw_todo.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    slot_hold[9] <= 1'b0;
    repeat (5) @(posedge clk);
    start_reload(9);
    repeat (5) @(posedge clk);
    if (!slot_busy[9]) begin
      errors++;
      $error("requests held through an earlier reload do not keep the slot busy");
    end
    rd_before = rd_allocs;
    wr_before = wr_allocs;
    rd_alloc_block = 1'b0;
    wr_alloc_block = 1'b0;
    repeat (40) @(posedge clk);
    if (rd_allocs - rd_before != 2 || wr_allocs - wr_before != 1) begin
      errors++;
      $error("requests held through an earlier reload were held again by the next one");
    end
    if (slot_busy[9]) begin
      errors++;
      $error("the slot stays busy after its earlier requests are allocated");
    end
    slot_hold[9] <= 1'b0;
    drain("a second reload of a slot with held requests");
  endtask

  // Reads and writes to one line keep the order they were accepted in
  task automatic phase_order();
    wr_alloc_block = 1'b1;
    queue_burst(1'b1, 6'd20, prot_addr(7, 0), 8'd3, 3'd5, INCR);
    queue_burst(1'b0, 6'd21, prot_addr(7, 64), 8'd1, 3'd5, INCR);
    queue_burst(1'b0, 6'd22, prot_addr(8, 0), 8'd1, 3'd5, INCR);
    repeat (40) @(posedge clk);
    wr_alloc_block = 1'b0;
    drain("read held behind an unallocated write");

    rd_alloc_block = 1'b1;
    queue_burst(1'b0, 6'd23, prot_addr(9, 0), 8'd7, 3'd5, INCR);
    queue_burst(1'b1, 6'd24, prot_addr(9, 128), 8'd1, 3'd5, INCR);
    queue_burst(1'b1, 6'd25, prot_addr(10, 0), 8'd1, 3'd5, INCR);
    repeat (40) @(posedge clk);
    rd_alloc_block = 1'b0;
    drain("write held behind an unallocated read");

    hold_w = 1'b1;
    queue_burst(1'b1, 6'd26, prot_addr(11, 0), 8'd1, 3'd5, INCR);
    queue_burst(1'b0, 6'd27, prot_addr(11, 32), 8'd0, 3'd5, INCR);
    repeat (40) @(posedge clk);
    hold_w = 1'b0;
    drain("read held behind a write without data");
  endtask

  task automatic queue_random(input int bursts);
    for (int i = 0; i < bursts; i++) begin
      automatic bit write = $urandom_range(1);
      logic [2:0] size = 3'($urandom_range(5));
      logic [1:0] kind = ($urandom_range(9) < 7) ? INCR : ($urandom_range(9) < 8) ? WRAP : FIXED;
      logic [7:0] len;
      logic [ADDR_W-1:0] addr;
      automatic int unsigned ofs = $urandom_range(511);
      if (kind == WRAP) begin
        len = 8'((2 << $urandom_range(3)) - 1);
        ofs = ofs & ~((1 << size) - 1);
      end else begin
        len = 8'($urandom_range(15));
        if (($urandom_range(7) == 0)) len = 8'($urandom_range(255));
        // Keep INCR inside the page
        while ((ofs & ~((1 << size) - 1)) + (int'(len) + 1) * (1 << size) > 4096) len = len >> 1;
      end
      addr = ($urandom_range(1)) ? prot_addr($urandom_range(1), ofs) :
          pass_addr($urandom_range(1), ofs);
      queue_burst(write, 6'($urandom_range(3)), addr, len, size, kind, 6'($urandom_range(1, 3)),
                  write && $urandom_range(9) == 0);
    end
  endtask

  task automatic phase_random(input int bursts);
    queue_random(bursts);
    drain("random bursts");
  endtask

  // Reloads of the slots in use come and go while random bursts run
  bit pulse_holds = 1'b0;

  initial begin
    forever begin
      @(posedge clk);
      if (pulse_holds) begin
        automatic int slot = $urandom_range(1, 3);
        start_reload(slot);
        repeat ($urandom_range(4, 40)) @(posedge clk);

        // The new key is written only once the slot has drained
        while (slot_busy[slot]) @(posedge clk);
        slot_hold[slot] <= 1'b0;
        repeat ($urandom_range(4, 40)) @(posedge clk);
      end
    end
  end

  task automatic phase_reloads(input int bursts);
    pulse_holds = 1'b1;
    queue_random(bursts);
    while (ar_todo.size() > 0 || aw_todo.size() > 0 || w_todo.size() > 0) @(posedge clk);
    pulse_holds = 1'b0;
    while (slot_hold != '0) @(posedge clk);
    drain("random bursts with reloads");
  endtask

  // Reset in mid-traffic, then a request in the first cycle after it
  task automatic phase_reset();
    for (int i = 0; i < 30; i++) begin
      queue_burst(i % 2, 6'(i % 4), (i % 3) ? prot_addr(i % 4, 64 * i) : pass_addr(i % 4, 64 * i),
                  8'd3, 3'd5, INCR);
    end
    repeat (25) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    ar_todo.delete();
    aw_todo.delete();
    w_todo.delete();
    aw_data.delete();
    aw_strb.delete();
    rd_ops.delete();
    wr_ops.delete();
    rd_done.delete();
    wr_done.delete();
    rd_id_queue.delete();
    wr_id_queue.delete();
    rd_in_burst = 1'b0;
    history.delete();
    foreach (r_expect[id]) r_expect[id].delete();
    foreach (b_expect[id]) b_expect[id].delete();
    rd_ops_base = rd_allocs;
    rd_answered = rd_allocs;
    wr_ops_base = wr_allocs;
    wr_answered = wr_allocs;
    refusals_expected = refusals_seen;
    arvalid <= 1'b0;
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    rd_rsp_valid <= 1'b0;
    wr_rsp_valid <= 1'b0;
    repeat (2) @(posedge clk);
    if (busy || rvalid || bvalid || rd_alloc_valid || wr_alloc_valid) begin
      errors++;
      $error("reset: front end not idle");
    end
    queue_burst(1'b0, 6'd30, prot_addr(12, 0), 8'd1, 3'd5, INCR);
    arvalid <= 1'b1;
    {arid, araddr, arlen, arsize, arburst, aruser} <= {
      ar_todo[0].id,
      ar_todo[0].addr,
      ar_todo[0].len,
      ar_todo[0].size,
      ar_todo[0].burst,
      ar_todo[0].key_id
    };
    rst_n <= 1'b1;
    @(posedge clk);
    if (!arready) begin
      errors++;
      $error("reset: first request after reset not taken");
    end
    drain("reset in mid-traffic");
  endtask

  // Every phase in turn, with the checks of the whole run
  task automatic phase_all();
    phase_directed();
    phase_refusals();
    phase_init_refused();
    phase_init_front_write();
    phase_init_race();
    phase_hold();
    phase_reload_nesting();
    phase_order();
    stall_pct = 40;
    phase_random(400);
    stall_pct   = 0;
    rsp_lat_max = 0;
    phase_random(200);
    stall_pct   = 20;
    rsp_lat_max = 8;
    phase_reloads(300);
    phase_reset();
    $display("[%0d] slot busy: %0d cycles checked, %0d with a slot busy, %0d with a held request, %0d wrong",
             cycle, busy_checks, busy_cycles, late_cycles, busy_mismatches);
    $display("[%0d] %0d read lines answered ahead of an older line", cycle, rd_overtakes);
    if (rd_overtakes == 0) begin
      errors++;
      $error("no read line was answered ahead of an older one");
    end
    if (busy_cycles == 0 || late_cycles == 0) begin
      errors++;
      $error("slot busy: no cycle had a busy slot or a held request");
    end
  endtask

  initial begin
    $display("tb_front_end: %s, window pages %0h..%0h", TEST, WIN_BASE, WIN_BASE + WIN_PAGES - 1);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (TEST == "front_window_off") begin
      phase_window_off();
    end else if (TEST == "front_tree_valid_at_accept") begin
      phase_tree_valid();
    end else begin
      phase_all();
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $display("tb_front_end: timeout");
    $display("TEST FAILED");
    $fatal(1, "timeout");
  end

endmodule

module tb_front_window_off;
  tb_front_end #(
      .TEST("front_window_off")
  ) tb ();
endmodule

module tb_front_tree_valid_at_accept;
  tb_front_end #(
      .TEST("front_tree_valid_at_accept")
  ) tb ();
endmodule
