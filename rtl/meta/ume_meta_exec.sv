// Metadata cache execute stage

module ume_meta_exec
  import ume_pkg::*;
#(
    parameter  bit          COUNTER = 1'b1,
    parameter  int unsigned SETS    = CTR_SETS,
    parameter  int unsigned WAYS    = CTR_WAYS,
    localparam int unsigned SET_W   = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int unsigned WAY_W   = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned REQ_W   = (COUNTER ? $bits(ctr_req_t) : $bits(mac_req_t)) + 1,
    localparam int unsigned PORTS   = COUNTER ? 1 : 2,
    localparam int unsigned RSP_W   = COUNTER ? $bits(ctr_rsp_t) : $bits(mac_rsp_t)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Replay register and lookup hit
    input logic [REQ_W-1:0] i_rp_req,
    input logic             i_rp_go,
    input logic             i_rp_err,
    input logic [SET_W-1:0] i_rp_set,
    input logic [WAY_W-1:0] i_rp_way,
    input logic             i_lk_hit,
    input logic [REQ_W-1:0] i_lk_req,
    input logic [SET_W-1:0] i_lk_set,
    input logic [WAY_W-1:0] i_lk_way,

    // Data RAM and installer
    input  line_t                   i_ram_rdata,
    input  logic                    i_installed,
    output logic                    o_wr_pending,
    output logic  [SET_W+WAY_W-1:0] o_wr_addr,
    output line_t                   o_wr_data,

    // Busy records of the counter cache
    input logic i_rec_hit,
    input logic i_rec_turn,

    // Stage state
    output logic             o_free,
    output logic             o_valid,
    output logic             o_go,
    output logic             o_inc,
    output logic             o_overflow,
    output logic             o_err,
    output logic [REQ_W-1:0] o_req,
    output logic [SET_W-1:0] o_set,
    output logic [WAY_W-1:0] o_way,

    // Answers, one queue per port
    output logic [PORTS-1:0]            o_rsp_valid,
    input  logic [PORTS-1:0]            i_rsp_ready,
    output logic [PORTS-1:0][RSP_W-1:0] o_rsp,

    // Re-encryption and high-water mark of the counter cache
    output logic       o_reenc_valid,
    input  logic       i_reenc_ready,
    output reenc_req_t o_reenc,
    output logic       o_hwm_valid,
    output major_t     o_hwm_major,

    // Edge rewrite and statistics of the counter cache
    input  major_t i_edge_major,
    output logic   o_edge_done,
    output logic   o_edge_fail,
    output logic   o_stat_ovf_limit,
    output logic   o_stat_ovf_full,
    output logic   o_stat_rebase,
    output logic   o_stat_uneven
);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [SET_W+WAY_W-1:0] ram_addr_t;

  // Read stage, and the last stage that answers
  logic ex_valid_r;
  logic take;
  logic ex_go;
  logic wr_pending_r;
  ram_addr_t wr_addr_r;
  line_t wr_data_r;
  logic [PORTS-1:0] rspq_full;

  // Take a replay or a lookup hit
  logic [REQ_W-1:0] ex_req_r;
  logic ex_err_r;
  set_t ex_set_r;
  way_t ex_way_r;
  logic ex_cap_valid_r;
  line_t ex_cap_r;
  logic fwd_valid_r;
  logic ex_fwd_hit;
  line_t ex_line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_valid_r <= 1'b0;
    end else if (i_rp_go || i_lk_hit) begin
      ex_valid_r <= 1'b1;
    end else if (take) begin
      ex_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rp_go) begin
      ex_req_r <= i_rp_req;
      ex_err_r <= i_rp_err;
      ex_set_r <= i_rp_set;
      ex_way_r <= i_rp_way;
    end else if (i_lk_hit) begin
      ex_req_r <= i_lk_req;
      ex_err_r <= 1'b0;
      ex_set_r <= i_lk_set;
      ex_way_r <= i_lk_way;
    end
  end

  // The line written by the last update is newer than a read issued beside it
  assign ex_fwd_hit = fwd_valid_r && (wr_addr_r == {ex_set_r, ex_way_r});

  always_comb begin
    if (ex_cap_valid_r) begin
      ex_line = ex_cap_r;
    end else if (ex_fwd_hit) begin
      ex_line = wr_data_r;
    end else begin
      ex_line = i_ram_rdata;
    end
  end

  // Hold the line read while the stage stalls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_cap_valid_r <= 1'b0;
    end else begin
      ex_cap_valid_r <= ex_valid_r && !take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ex_valid_r && !ex_cap_valid_r) begin
      ex_cap_r <= ex_line;
    end
  end

  // Decide the answer and the updated line
  logic ex_inc;
  logic ex_overflow;
  logic ex_push;
  logic ex_port;
  logic last_valid;
  logic [REQ_W-1:0] last_req;
  logic last_err;
  set_t last_set;
  way_t last_way;
  line_t ex_line_new;
  logic [RSP_W-1:0] ex_rsp;

  if (COUNTER) begin : g_counter
    typedef struct packed {
      logic edge_page;
      ctr_req_t req;
    } op_t;

    // The counter line is decoded, stepped and answered in an update stage of its
    // own behind the read stage
    logic up_valid_r;
    op_t up_op_r;
    logic up_err_r;
    set_t up_set_r;
    way_t up_way_r;
    ctr_line_t up_line_r;
    ctr_line_t up_line_new;
    logic up_same;
    logic reenc_busy;
    logic ex_stall;

    assign take = ex_valid_r && (!up_valid_r || ex_go);

    // An operation that follows one on the same line in the next cycle takes the
    // line that its predecessor writes, because its own read predates that write.
    // The select leaves out the predecessor's go, which waits on the step's overflow,
    // because the read stage moves up only when the update stage answers or is empty.
    assign up_same = up_valid_r && !up_err_r && (up_set_r == ex_set_r) && (up_way_r == ex_way_r);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        up_valid_r <= 1'b0;
      end else if (take) begin
        up_valid_r <= 1'b1;
      end else if (ex_go) begin
        up_valid_r <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (take) begin
        up_op_r   <= op_t'(ex_req_r);
        up_err_r  <= ex_err_r;
        up_set_r  <= ex_set_r;
        up_way_r  <= ex_way_r;
        up_line_r <= up_same ? up_line_new : ctr_line_t'(ex_line);
      end
    end

    // Select the page entry of the request
    ctr_req_t req;
    logic is_edge;
    logic sel;
    ctr_page_t entry;
    logic key_ok;
    logic busy;
    logic step;
    logic wrap;
    logic apply;
    logic edge_apply;

    assign req = up_op_r.req;
    assign is_edge = up_op_r.edge_page;
    assign sel = req.page[0];
    assign entry = up_line_r.entry[sel];
    assign key_ok = (entry.key_id == req.key_id);
    assign busy = !is_edge && i_rec_hit && !i_rec_turn;

    // Decode, step and rebase the page
    logic [1:0][LINES_PER_PAGE-1:0] written_in;
    minor_t [1:0] base_in;
    logic [CTR_EXT_ENTRIES-1:0] ext_page_in;
    logic [CTR_EXT_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] ext_line_in;
    ctr_high_t [CTR_EXT_ENTRIES-1:0] ext_high_in;
    logic [1:0][LINES_PER_PAGE-1:0] written_out;
    minor_t [1:0] base_out;
    logic [CTR_EXT_ENTRIES-1:0] ext_page_out;
    logic [CTR_EXT_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] ext_line_out;
    ctr_high_t [CTR_EXT_ENTRIES-1:0] ext_high_out;
    minor_t minor_old;
    minor_t minor_step;
    logic ovf_limit;
    logic ovf_full;
    logic rebase;
    logic uneven;
    logic unused_flat;

    always_comb begin
      for (int p = 0; p < PAGES_PER_CTR; p++) begin
        written_in[p] = up_line_r.entry[p].written;
        base_in[p] = up_line_r.entry[p].base;
      end
      for (int j = 0; j < CTR_EXT_ENTRIES; j++) begin
        ext_page_in[j] = up_line_r.ext[j].page;
        ext_line_in[j] = up_line_r.ext[j].line;
        ext_high_in[j] = up_line_r.ext[j].high;
      end
    end

    ume_ctr_update u_update (
        .i_written  (written_in),
        .i_base     (base_in),
        .i_ext_page (ext_page_in),
        .i_ext_line (ext_line_in),
        .i_ext_high (ext_high_in),
        .i_valid    (i_rst_n && up_valid_r && !up_err_r),
        .i_page     (sel),
        .i_line     (req.line),
        .o_minor    (minor_old),
        .o_minor_new(minor_step),
        .o_ovf_limit(ovf_limit),
        .o_ovf_full (ovf_full),
        .o_rebase   (rebase),
        .o_uneven   (uneven),
        .o_flat     (unused_flat),
        .o_written  (written_out),
        .o_base     (base_out),
        .o_ext_page (ext_page_out),
        .o_ext_line (ext_line_out),
        .o_ext_high (ext_high_out)
    );

    // Step ahead of the busy check, apply only when the page is free
    assign step = !up_err_r && !is_edge && key_ok && (req.op == CTR_OP_INC);
    assign wrap = step && (ovf_limit || ovf_full);
    assign apply = step && !busy;
    assign edge_apply = is_edge && !up_err_r;
    assign ex_inc = apply || edge_apply;
    assign ex_overflow = wrap && !busy;
    assign ex_push = !is_edge;
    assign ex_port = 1'b0;

    // Add one by flipping each bit whose lower bits are all ones. The all-ones
    // prefix is built in doubling spans, because a wide AND per bit was shared by
    // synthesis into one chain across the major.
    function automatic major_t major_plus_one(input major_t value);
      major_t ones;
      major_t prev;
      ones = value;
      for (int span = 1; span < MAJOR_W; span = span * 2) begin
        prev = ones;
        for (int i = span; i < MAJOR_W; i++) begin
          ones[i] = prev[i] & prev[i-span];
        end
      end
      return value ^ {ones[MAJOR_W-2:0], 1'b1};
    endfunction

    // Increment the major of both pages ahead of the page select. It is written as
    // logic, not as an add, because synthesis otherwise moves one shared adder
    // behind the select.
    major_t [1:0] page_major_next;
    major_t major_next;

    assign page_major_next[0] = major_plus_one(up_line_r.entry[0].major);
    assign page_major_next[1] = major_plus_one(up_line_r.entry[1].major);
    assign major_next = page_major_next[sel];

    // Take the stepped state, bumping the major on overflow
    ctr_line_t line_step;
    ctr_line_t line_edge;

    always_comb begin
      line_step = up_line_r;
      for (int p = 0; p < PAGES_PER_CTR; p++) begin
        line_step.entry[p].written = written_out[p];
        line_step.entry[p].base = base_out[p];
      end
      for (int j = 0; j < CTR_EXT_ENTRIES; j++) begin
        line_step.ext[j].page = ext_page_out[j];
        line_step.ext[j].line = ext_line_out[j];
        line_step.ext[j].high = ext_high_out[j];
      end
      if (ovf_limit || ovf_full) begin
        line_step.entry[sel].major = major_next;
      end
    end

    // Rewrite the entry of an edge page and free its extension entries
    always_comb begin
      line_edge = up_line_r;
      line_edge.entry[sel].major = i_edge_major;
      line_edge.entry[sel].key_id = req.key_id;
      line_edge.entry[sel].base = '0;
      line_edge.entry[sel].written = '0;
      for (int j = 0; j < CTR_EXT_ENTRIES; j++) begin
        if (up_line_r.ext[j].page == sel) begin
          line_edge.ext[j] = '0;
        end
      end
    end

    always_comb begin
      if (edge_apply) begin
        up_line_new = line_edge;
      end else if (apply) begin
        up_line_new = line_step;
      end else begin
        up_line_new = up_line_r;
      end
    end

    assign ex_line_new = up_line_new;

    // Answer as if not busy
    ctr_status_e status;
    ctr_rsp_t rsp_line;
    ctr_rsp_t rsp;

    always_comb begin
      if (up_err_r) begin
        status = CTR_ST_ERROR;
      end else if (!key_ok) begin
        status = CTR_ST_KEY_MISMATCH;
      end else begin
        status = CTR_ST_OK;
      end
    end

    always_comb begin
      rsp_line.tag = req.tag;
      rsp_line.status = status;
      rsp_line.major = wrap ? major_next : entry.major;
      rsp_line.major_old = entry.major;
      rsp_line.minor_old = minor_old;
      rsp_line.minor_new = step ? minor_step : minor_old;
      rsp_line.overflow = wrap;
      if (status != CTR_ST_OK) begin
        rsp_line.major = '0;
        rsp_line.major_old = '0;
        rsp_line.minor_old = '0;
        rsp_line.minor_new = '0;
      end
    end

    // Clear the answer of a busy page last
    always_comb begin
      rsp = rsp_line;
      if (busy) begin
        rsp.status = CTR_ST_BUSY;
        rsp.major = '0;
        rsp.major_old = '0;
        rsp.minor_old = '0;
        rsp.minor_new = '0;
        rsp.overflow = 1'b0;
      end
    end

    assign ex_rsp = rsp;

    // Copy the old page on overflow and decode its minors in the next cycle. A
    // second overflow waits until the engine has taken the first.
    logic reenc_hold_r;
    logic reenc_sel_r;
    ctr_page_t reenc_entry_r;
    ctr_ext_t [CTR_EXT_ENTRIES-1:0] reenc_ext_r;
    page_idx_t reenc_page_r;
    major_t reenc_major_r;
    page_minors_t reenc_minor;
    logic reenc_valid_r;
    reenc_req_t reenc_r;
    logic hwm_valid_r;
    major_t hwm_major_r;

    assign reenc_busy = reenc_hold_r || reenc_valid_r;
    assign ex_stall = ex_overflow && reenc_busy;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        reenc_hold_r  <= 1'b0;
        reenc_valid_r <= 1'b0;
        hwm_valid_r   <= 1'b0;
      end else begin
        reenc_hold_r <= ex_go && ex_overflow;
        if (reenc_hold_r) begin
          reenc_valid_r <= 1'b1;
        end else if (reenc_valid_r && i_reenc_ready) begin
          reenc_valid_r <= 1'b0;
        end
        hwm_valid_r <= ex_go && ex_overflow;
      end
    end

    always_ff @(posedge i_clk) begin
      if (ex_go && ex_overflow) begin
        reenc_sel_r <= sel;
        reenc_entry_r <= entry;
        reenc_ext_r <= up_line_r.ext;
        reenc_page_r <= req.page;
        reenc_major_r <= major_next;
        hwm_major_r <= major_next;
      end
    end

    // Decode every minor of the old page
    always_comb begin
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        ctr_high_t high;
        high = '0;
        for (int j = 0; j < CTR_EXT_ENTRIES; j++) begin
          if ((reenc_ext_r[j].high != '0) && (reenc_ext_r[j].page == reenc_sel_r)
              && (reenc_ext_r[j].line == LINE_IN_PAGE_W'(i))) begin
            high = high | reenc_ext_r[j].high;
          end
        end
        reenc_minor[i] = reenc_entry_r.base + {high, reenc_entry_r.written[i]};
      end
    end

    always_ff @(posedge i_clk) begin
      if (reenc_hold_r) begin
        reenc_r.page <= reenc_page_r;
        reenc_r.key_id <= reenc_entry_r.key_id;
        reenc_r.old_major <= reenc_entry_r.major;
        reenc_r.old_minor <= reenc_minor;
        reenc_r.new_major <= reenc_major_r;
      end
    end

    assign o_reenc_valid = reenc_valid_r;
    assign o_reenc = reenc_r;
    assign o_hwm_valid = hwm_valid_r;
    assign o_hwm_major = hwm_major_r;

    // Edge answers and statistics, one pulse each
    logic edge_done_r;
    logic edge_fail_r;
    logic stat_ovf_limit_r;
    logic stat_ovf_full_r;
    logic stat_rebase_r;
    logic stat_uneven_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        edge_done_r <= 1'b0;
        edge_fail_r <= 1'b0;
        stat_ovf_limit_r <= 1'b0;
        stat_ovf_full_r <= 1'b0;
        stat_rebase_r <= 1'b0;
        stat_uneven_r <= 1'b0;
      end else begin
        edge_done_r <= ex_go && is_edge;
        edge_fail_r <= ex_go && is_edge && up_err_r;
        stat_ovf_limit_r <= ex_go && apply && ovf_limit;
        stat_ovf_full_r <= ex_go && apply && ovf_full;
        stat_rebase_r <= ex_go && apply && rebase;
        stat_uneven_r <= ex_go && apply && uneven;
      end
    end

    assign o_edge_done = edge_done_r;
    assign o_edge_fail = edge_fail_r;
    assign o_stat_ovf_limit = stat_ovf_limit_r;
    assign o_stat_ovf_full = stat_ovf_full_r;
    assign o_stat_rebase = stat_rebase_r;
    assign o_stat_uneven = stat_uneven_r;

    // Answer, and free the read stage without waiting on the step's overflow
    assign ex_go = up_valid_r && (is_edge || !rspq_full[0]) && !ex_stall;
    assign o_free = !ex_valid_r || !up_valid_r || (!rspq_full[0] && !reenc_busy);

    assign last_valid = ex_valid_r || up_valid_r;
    assign last_req = up_op_r;
    assign last_err = up_err_r;
    assign last_set = up_set_r;
    assign last_way = up_way_r;

    // Update stage invariants
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(reenc_hold_r && reenc_valid_r))
    else $error("meta_exec: second re-encryption copy before the first was taken");

    assert property (@(posedge i_clk) disable iff (!i_rst_n) up_valid_r && is_edge |-> !wrap)
    else $error("meta_exec: edge rewrite stepped a counter");

    assert property (@(posedge i_clk) disable iff (!i_rst_n) up_valid_r && !up_err_r |-> !(ovf_limit && ovf_full))
    else $error("meta_exec: overflow with both causes");
  end else begin : g_mac
    localparam int unsigned WORD_W = $clog2(TREE_ARITY);

    typedef struct packed {
      logic re;
      mac_req_t req;
    } entry_t;

    entry_t entry;
    logic [WORD_W-1:0] word;
    mac_rsp_t rsp;

    assign entry = entry_t'(ex_req_r);
    assign word = entry.req.line[WORD_W-1:0];
    assign ex_inc = !ex_err_r && entry.req.write;
    assign ex_overflow = 1'b0;
    assign ex_push = 1'b1;
    assign ex_port = entry.re;

    // Put the written tag into its word
    always_comb begin
      ex_line_new = ex_line;
      ex_line_new[word*MAC_W+:MAC_W] = mac_to_lanes(entry.req.mac);
      rsp.src = entry.req.src;
      rsp.tag = entry.req.tag;
      rsp.error = ex_err_r;
      rsp.mac = (ex_err_r || entry.req.write) ? '0 : lanes_to_mac(ex_line[word*MAC_W+:MAC_W]);
    end

    assign ex_rsp = rsp;

    assign ex_go = ex_valid_r && !(ex_port ? rspq_full[PORTS-1] : rspq_full[0]);
    assign take = ex_go;
    assign o_free = !ex_valid_r || ex_go;

    assign last_valid = ex_valid_r;
    assign last_req = ex_req_r;
    assign last_err = ex_err_r;
    assign last_set = ex_set_r;
    assign last_way = ex_way_r;

    assign o_reenc_valid = 1'b0;
    assign o_reenc = '0;
    assign o_hwm_valid = 1'b0;
    assign o_hwm_major = '0;
    assign o_edge_done = 1'b0;
    assign o_edge_fail = 1'b0;
    assign o_stat_ovf_limit = 1'b0;
    assign o_stat_ovf_full = 1'b0;
    assign o_stat_rebase = 1'b0;
    assign o_stat_uneven = 1'b0;

    logic unused_inputs;
    assign unused_inputs = ^{i_rec_hit, i_rec_turn, i_reenc_ready, i_edge_major};
  end

  // Answer queues of two
  for (genvar p = 0; p < PORTS; p++) begin : g_rspq
    ume_meta_queue #(
        .WIDTH(RSP_W)
    ) u_rspq (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (ex_go && ex_push && (ex_port == 1'(p))),
        .i_data (ex_rsp),
        .o_full (rspq_full[p]),
        .i_pop  (o_rsp_valid[p] && i_rsp_ready[p]),
        .o_valid(o_rsp_valid[p]),
        .o_data (o_rsp[p])
    );
  end

  // Write the updated line back in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pending_r <= 1'b0;
      fwd_valid_r  <= 1'b0;
    end else begin
      wr_pending_r <= ex_go && ex_inc;
      if (ex_go && ex_inc) begin
        fwd_valid_r <= 1'b1;
      end else if (i_installed) begin
        fwd_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ex_go && ex_inc) begin
      wr_addr_r <= {last_set, last_way};
      wr_data_r <= ex_line_new;
    end
  end

  assign o_valid = last_valid;
  assign o_go = ex_go;
  assign o_inc = ex_inc;
  assign o_overflow = ex_overflow;
  assign o_err = last_err;
  assign o_req = last_req;
  assign o_set = last_set;
  assign o_way = last_way;
  assign o_wr_pending = wr_pending_r;
  assign o_wr_addr = wr_addr_r;
  assign o_wr_data = wr_data_r;

  // Handshakes
  for (genvar p = 0; p < PORTS; p++) begin : g_rsp_stable
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid[p] && !i_rsp_ready[p] |=> o_rsp_valid[p] && $stable(
        o_rsp[p]
    ))
    else $error("meta_exec: answer changed while stalled");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reenc_valid && !i_reenc_ready |=> o_reenc_valid && $stable(
      o_reenc
  ))
  else $error("meta_exec: re-encryption request changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rp_go || i_lk_hit) |-> !ex_valid_r || take)
  else $error("meta_exec: operation taken while the read stage is held");

endmodule
