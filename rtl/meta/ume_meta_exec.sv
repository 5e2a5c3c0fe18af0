// Metadata cache execute stage

module ume_meta_exec
  import ume_pkg::*;
#(
    parameter  bit          COUNTER = 1'b1,
    parameter  int unsigned SETS    = CTR_SETS,
    parameter  int unsigned WAYS    = CTR_WAYS,
    localparam int unsigned SET_W   = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int unsigned WAY_W   = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned REQ_W   = COUNTER ? $bits(ctr_req_t) : $bits(mac_req_t) + 1,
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
    output major_t     o_hwm_major
);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [SET_W+WAY_W-1:0] ram_addr_t;

  logic ex_valid_r;
  logic ex_go;
  logic wr_pending_r;
  ram_addr_t wr_addr_r;
  line_t wr_data_r;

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
    end else if (ex_go) begin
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
      ex_cap_valid_r <= ex_valid_r && !ex_go;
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
  logic ex_ovf_stall;
  logic ex_port;
  line_t ex_line_new;
  logic [RSP_W-1:0] ex_rsp;

  if (COUNTER) begin : g_counter
    localparam minor_t MINOR_MAX = '1;

    ctr_req_t req;
    ctr_block_t block;
    ctr_block_t block_new;
    minor_t minor_old;
    minor_t minor_next;
    major_t major_next;
    logic key_ok;
    logic busy;
    logic step;
    logic wrap;
    ctr_status_e status;
    ctr_rsp_t rsp_line;
    ctr_rsp_t rsp;

    assign req = ctr_req_t'(ex_req_r);
    assign block = ctr_block_t'(ex_line);
    assign minor_old = block.minor[req.line];
    assign key_ok = (block.key_id == req.key_id);
    assign busy = i_rec_hit && !i_rec_turn;

    // Step and wrap from the line alone, ahead of the busy check
    assign step = !ex_err_r && key_ok && (req.op == CTR_OP_INC);
    assign wrap = step && (minor_old == MINOR_MAX);
    assign ex_inc = step && !busy;
    assign ex_overflow = wrap && !busy;
    assign ex_ovf_stall = ex_overflow && o_reenc_valid;
    assign ex_port = 1'b0;

    // Add one by flipping each bit whose lower bits are all ones
    function automatic major_t major_plus_one(input major_t value);
      major_t low_mask;
      major_t sum;
      for (int i = 0; i < MAJOR_W; i++) begin
        low_mask = major_t'((64'd1 << i) - 64'd1);
        sum[i]   = value[i] ^ (&(value | ~low_mask));
      end
      return sum;
    endfunction

    // Increment the major of every source line ahead of the line and overflow selects.
    // It is written as logic, not as an add, because synthesis otherwise merges the
    // overflow select into the carry chain or moves one shared adder behind the line select.
    major_t cap_major_next;
    major_t fwd_major_next;
    major_t ram_major_next;

    // Take the major from the low bits of each source block
    assign cap_major_next = major_plus_one(ex_cap_r[MAJOR_W-1:0]);
    assign fwd_major_next = major_plus_one(wr_data_r[MAJOR_W-1:0]);
    assign ram_major_next = major_plus_one(i_ram_rdata[MAJOR_W-1:0]);

    always_comb begin
      if (ex_cap_valid_r) begin
        major_next = cap_major_next;
      end else if (ex_fwd_hit) begin
        major_next = fwd_major_next;
      end else begin
        major_next = ram_major_next;
      end
    end

    assign minor_next = minor_old + 1'b1;

    always_comb begin
      if (ex_err_r) begin
        status = CTR_ST_ERROR;
      end else if (!key_ok) begin
        status = CTR_ST_KEY_MISMATCH;
      end else begin
        status = CTR_ST_OK;
      end
    end

    // Bump the major and clear the minors on overflow, else step the minor
    always_comb begin
      block_new = block;
      if (wrap) begin
        block_new.major = major_next;
        block_new.minor = '0;
      end else begin
        block_new.minor[req.line] = minor_next;
      end
    end

    // Answer as if not busy
    always_comb begin
      rsp_line.tag = req.tag;
      rsp_line.status = status;
      rsp_line.major = wrap ? major_next : block.major;
      rsp_line.major_old = block.major;
      rsp_line.minor_old = minor_old;
      rsp_line.minor_new = wrap ? '0 : (step ? minor_next : minor_old);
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

    assign ex_line_new = block_new;
    assign ex_rsp = rsp;

    // Hand the old block to re-encryption
    logic reenc_valid_r;
    reenc_req_t reenc_r;
    logic hwm_valid_r;
    major_t hwm_major_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        reenc_valid_r <= 1'b0;
        hwm_valid_r   <= 1'b0;
      end else begin
        if (reenc_valid_r && i_reenc_ready) begin
          reenc_valid_r <= 1'b0;
        end
        if (ex_go && ex_overflow) begin
          reenc_valid_r <= 1'b1;
        end
        hwm_valid_r <= ex_go && ex_overflow;
      end
    end

    always_ff @(posedge i_clk) begin
      if (ex_go && ex_overflow) begin
        reenc_r.page <= req.page;
        reenc_r.old_block <= block;
        reenc_r.new_major <= major_next;
        hwm_major_r <= major_next;
      end
    end

    assign o_reenc_valid = reenc_valid_r;
    assign o_reenc = reenc_r;
    assign o_hwm_valid = hwm_valid_r;
    assign o_hwm_major = hwm_major_r;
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
    assign ex_ovf_stall = 1'b0;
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

    assign o_reenc_valid = 1'b0;
    assign o_reenc = '0;
    assign o_hwm_valid = 1'b0;
    assign o_hwm_major = '0;

    logic unused_inputs;
    assign unused_inputs = ^{i_rec_hit, i_rec_turn, i_reenc_ready};
  end

  // Answer queues of two
  logic [PORTS-1:0] rspq_full;

  for (genvar p = 0; p < PORTS; p++) begin : g_rspq
    ume_meta_queue #(
        .WIDTH(RSP_W)
    ) u_rspq (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (ex_go && (ex_port == 1'(p))),
        .i_data (ex_rsp),
        .o_full (rspq_full[p]),
        .i_pop  (o_rsp_valid[p] && i_rsp_ready[p]),
        .o_valid(o_rsp_valid[p]),
        .o_data (o_rsp[p])
    );
  end

  assign ex_go = ex_valid_r && !(ex_port ? rspq_full[PORTS-1] : rspq_full[0]) && !ex_ovf_stall;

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
      wr_addr_r <= {ex_set_r, ex_way_r};
      wr_data_r <= ex_line_new;
    end
  end

  assign o_valid = ex_valid_r;
  assign o_go = ex_go;
  assign o_inc = ex_inc;
  assign o_overflow = ex_overflow;
  assign o_err = ex_err_r;
  assign o_req = ex_req_r;
  assign o_set = ex_set_r;
  assign o_way = ex_way_r;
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

endmodule
