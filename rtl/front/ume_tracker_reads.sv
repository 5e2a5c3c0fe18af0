// Tracker read entries

module ume_tracker_reads
  import ume_pkg::*;
#(
    parameter int unsigned READ_ENTRIES = RD_ENTRIES,
    parameter int unsigned WRITE_ENTRIES = WR_ENTRIES,
    localparam int unsigned IDX_W = $clog2(READ_ENTRIES),
    localparam int unsigned AES_BITS = BLOCKS_PER_LINE + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation and release, in any order
    input logic                           i_alloc,
    input logic       [        IDX_W-1:0] i_alloc_idx,
    input trk_alloc_t                     i_alloc_op,
    input logic       [         ID_W-1:0] i_alloc_id,
    input logic                           i_alloc_last,
    input logic       [WRITE_ENTRIES-1:0] i_alloc_dep,
    input logic       [WRITE_ENTRIES-1:0] i_wr_clear,
    input logic                           i_free,
    input logic       [        IDX_W-1:0] i_free_idx,

    // Requests sent on behalf of an entry
    input logic                           i_ctr_sent,
    input logic                           i_ctr_retry,
    input logic [   IDX_W-1:0]            i_ctr_idx,
    input logic                           i_aes_sent,
    input logic [   IDX_W-1:0]            i_aes_idx,
    input logic [CHANNELS-1:0]            i_dn_sent,
    input logic [CHANNELS-1:0][IDX_W-1:0] i_dn_idx,
    input logic                           i_mac_sent,
    input logic [   IDX_W-1:0]            i_mac_idx,
    input logic                           i_gh_sent,
    input logic [   IDX_W-1:0]            i_gh_idx,

    // Answers, already filtered to read entries
    input  logic                     i_ctr_rsp_valid,
    input  ctr_rsp_t                 i_ctr_rsp,
    input  logic     [AES_LANES-1:0] i_aes_fire,
    input  aes_rsp_t [AES_LANES-1:0] i_aes_rsp,
    input  logic                     i_dn_rsp_valid,
    input  dn_rsp_t                  i_dn_rsp,
    input  logic                     i_dn_rd_valid,
    input  dn_rsp_t                  i_dn_rd,
    input  logic                     i_mac_rsp_valid,
    input  mac_rsp_t                 i_mac_rsp,
    input  logic                     i_gh_rsp_valid,
    input  gh_rsp_t                  i_gh_rsp,
    output logic                     o_tag_fail,

    // Entry fields
    output logic           [READ_ENTRIES-1:0]                     o_valid,
    output trk_cls_e       [READ_ENTRIES-1:0]                     o_cls,
    output line_addr_t     [READ_ENTRIES-1:0]                     o_line_addr,
    output page_idx_t      [READ_ENTRIES-1:0]                     o_page,
    output logic           [READ_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] o_line,
    output key_id_t        [READ_ENTRIES-1:0]                     o_key,
    output trk_ctr_state_e [READ_ENTRIES-1:0]                     o_cs,
    output major_t         [READ_ENTRIES-1:0]                     o_major,
    output minor_t         [READ_ENTRIES-1:0]                     o_minor,
    output axi_resp_e      [READ_ENTRIES-1:0]                     o_resp,
    output logic           [READ_ENTRIES-1:0][          ID_W-1:0] o_id,
    output logic           [READ_ENTRIES-1:0]                     o_last,
    output logic           [READ_ENTRIES-1:0][  READ_ENTRIES-1:0] o_same_id,

    // Work each entry waits for, and its milestones
    output logic [READ_ENTRIES-1:0] o_aes_want,
    output logic [READ_ENTRIES-1:0] o_dn_want,
    output logic [READ_ENTRIES-1:0] o_mac_want,
    output logic [READ_ENTRIES-1:0] o_gh_want,
    output logic [READ_ENTRIES-1:0] o_prot,
    output logic [READ_ENTRIES-1:0] o_settled,
    output logic [READ_ENTRIES-1:0] o_done,
    output logic [READ_ENTRIES-1:0] o_clear,
    output logic [READ_ENTRIES-1:0][WRITE_ENTRIES-1:0] o_dep
);

  localparam logic [AES_BITS-1:0] AES_ALL = '1;
  localparam logic [BEATS_PER_LINE-1:0] BEATS_ALL = '1;

  logic [READ_ENTRIES-1:0] valid_r;
  logic [READ_ENTRIES-1:0][ID_W-1:0] id_r;
  logic [READ_ENTRIES-1:0] last_r;
  logic [READ_ENTRIES-1:0][READ_ENTRIES-1:0] same_id_r;
  logic [READ_ENTRIES-1:0] alloc_same_id;
  logic [READ_ENTRIES-1:0] free_vec;
  trk_cls_e [READ_ENTRIES-1:0] cls_r;
  line_addr_t [READ_ENTRIES-1:0] line_addr_r;
  page_idx_t [READ_ENTRIES-1:0] page_r;
  logic [READ_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] line_r;
  key_id_t [READ_ENTRIES-1:0] key_r;
  trk_ctr_state_e [READ_ENTRIES-1:0] cs_r;
  major_t [READ_ENTRIES-1:0] major_r;
  minor_t [READ_ENTRIES-1:0] minor_r;
  logic [READ_ENTRIES-1:0][WRITE_ENTRIES-1:0] dep_r;
  logic [READ_ENTRIES-1:0] aes_sent_r;
  logic [READ_ENTRIES-1:0][AES_BITS-1:0] aes_got_r;
  logic [READ_ENTRIES-1:0] dn_sent_r;
  logic [READ_ENTRIES-1:0][BEATS_PER_LINE-1:0] beats_r;
  axi_resp_e [READ_ENTRIES-1:0] dn_resp_r;
  logic [READ_ENTRIES-1:0] mac_sent_r;
  logic [READ_ENTRIES-1:0] mac_got_r;
  logic [READ_ENTRIES-1:0] mac_err_r;
  mac_t [READ_ENTRIES-1:0] tagx_r;
  logic [READ_ENTRIES-1:0] gh_sent_r;
  logic [READ_ENTRIES-1:0] gh_got_r;
  logic [READ_ENTRIES-1:0] fail_r;

  logic [READ_ENTRIES-1:0] have_ctr;
  logic [READ_ENTRIES-1:0] data_in;
  logic [IDX_W-1:0] ctr_rsp_idx;
  logic [IDX_W-1:0] dn_rsp_idx;
  logic [IDX_W-1:0] dn_rd_idx;
  logic [IDX_W-1:0] mac_rsp_idx;
  logic [IDX_W-1:0] gh_rsp_idx;

  function automatic trk_ctr_state_e ctr_answer(input ctr_status_e status);
    case (status)
      CTR_ST_OK: return TRK_CS_OK;
      CTR_ST_BUSY: return TRK_CS_RETRY;
      default: return TRK_CS_FAIL;
    endcase
  endfunction

  // Rank the codes by value, which puts DECERR above SLVERR
  function automatic axi_resp_e worse_resp(input axi_resp_e held, input axi_resp_e beat);
    return (beat > held) ? beat : held;
  endfunction

  assign ctr_rsp_idx = IDX_W'(i_ctr_rsp.tag);
  assign dn_rsp_idx  = IDX_W'(i_dn_rsp.tag);
  assign dn_rd_idx   = IDX_W'(i_dn_rd.tag);
  assign mac_rsp_idx = IDX_W'(i_mac_rsp.tag);
  assign gh_rsp_idx  = IDX_W'(i_gh_rsp.job);

  // Milestones and wanted work
  always_comb begin
    for (int e = 0; e < READ_ENTRIES; e++) begin
      o_prot[e] = valid_r[e] && (cls_r[e] == TRK_PROT);
      have_ctr[e] = o_prot[e] && (cs_r[e] == TRK_CS_OK);
      data_in[e] = (beats_r[e] == BEATS_ALL);
      o_settled[e] = valid_r[e] && ((cls_r[e] == TRK_REFUSED) || (cs_r[e] == TRK_CS_FAIL) ||
          (data_in[e] && ((cls_r[e] == TRK_PASS) || (dn_resp_r[e] != RESP_OKAY) ||
          (mac_got_r[e] && mac_err_r[e]) || gh_got_r[e])));
      o_done[e] = o_settled[e] && (!aes_sent_r[e] || (aes_got_r[e] == AES_ALL)) &&
          (!mac_sent_r[e] || mac_got_r[e]) && (!gh_sent_r[e] || gh_got_r[e]);
      o_clear[e] = !valid_r[e] || o_settled[e];

      // Send nothing more once the line has failed, so that a settled entry
      // can leave with no request of its own still on the way
      o_aes_want[e] = have_ctr[e] && !aes_sent_r[e] && (dn_resp_r[e] == RESP_OKAY) && !mac_err_r[e];
      o_dn_want[e] = valid_r[e] && !dn_sent_r[e] && (dep_r[e] == '0) &&
          ((cls_r[e] == TRK_PASS) || have_ctr[e]);
      o_mac_want[e] = have_ctr[e] && !mac_sent_r[e] && (dep_r[e] == '0) &&
          (dn_resp_r[e] == RESP_OKAY);
      o_gh_want[e] = have_ctr[e] && data_in[e] && (dn_resp_r[e] == RESP_OKAY) && mac_got_r[e] &&
          !mac_err_r[e] && aes_got_r[e][0] && !gh_sent_r[e];

      if (cls_r[e] == TRK_REFUSED || cs_r[e] == TRK_CS_FAIL) o_resp[e] = RESP_SLVERR;
      else if (dn_resp_r[e] != RESP_OKAY) o_resp[e] = dn_resp_r[e];
      else if (cls_r[e] == TRK_PROT && (mac_err_r[e] || fail_r[e])) o_resp[e] = RESP_SLVERR;
      else o_resp[e] = RESP_OKAY;
    end
  end

  // Compare the hash with the tag and mask of its entry
  assign o_tag_fail = i_gh_rsp_valid && (i_gh_rsp.hash[BLOCK_W-1-:MAC_W] != tagx_r[gh_rsp_idx]);

  // Entries in use
  assign free_vec   = i_free ? (READ_ENTRIES'(1) << i_free_idx) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      if (i_alloc) begin
        valid_r[i_alloc_idx] <= 1'b1;
      end
      if (i_free) begin
        valid_r[i_free_idx] <= 1'b0;
      end
    end
  end

  // Older entries of the same ID, each dropped when it leaves
  always_comb begin
    for (int e = 0; e < READ_ENTRIES; e++) begin
      alloc_same_id[e] = valid_r[e] && !free_vec[e] && (id_r[e] == i_alloc_id);
    end
  end

  for (genvar e = 0; e < READ_ENTRIES; e++) begin : g_entry
    logic alloc;
    logic ctr_rsp;
    logic dn_rsp;
    logic dn_rd;
    axi_resp_e dn_resp;
    logic [AES_BITS-1:0] aes_got;
    mac_t aes_mask;

    assign alloc   = i_alloc && (i_alloc_idx == IDX_W'(e));
    assign ctr_rsp = i_ctr_rsp_valid && (ctr_rsp_idx == IDX_W'(e));
    assign dn_rsp  = i_dn_rsp_valid && (dn_rsp_idx == IDX_W'(e));
    assign dn_rd   = i_dn_rd_valid && (dn_rd_idx == IDX_W'(e));

    // Keep the worse code of the line's beats, from either port
    always_comb begin
      dn_resp = dn_resp_r[e];
      if (dn_rsp) begin
        dn_resp = worse_resp(dn_resp, i_dn_rsp.resp);
      end
      if (dn_rd) begin
        dn_resp = worse_resp(dn_resp, i_dn_rd.resp);
      end
    end

    // Collect the AES results of this entry
    always_comb begin
      aes_got  = '0;
      aes_mask = '0;
      for (int l = 0; l < AES_LANES; l++) begin
        if (i_aes_fire[l] && (IDX_W'(i_aes_rsp[l].job) == IDX_W'(e)) &&
            (i_aes_rsp[l].counter != '0)) begin
          aes_got[i_aes_rsp[l].counter-1'b1] = 1'b1;
          if (i_aes_rsp[l].counter == 3'd1) begin
            aes_mask = i_aes_rsp[l].result[BLOCK_W-1-:MAC_W];
          end
        end
      end
    end

    // Control state
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cs_r[e] <= TRK_CS_NONE;
        aes_sent_r[e] <= 1'b0;
        dn_sent_r[e] <= 1'b0;
        mac_sent_r[e] <= 1'b0;
        gh_sent_r[e] <= 1'b0;
      end else if (alloc) begin
        cs_r[e] <= (i_alloc_op.cls == TRK_PROT) ? TRK_CS_QUEUED : TRK_CS_NONE;
        aes_sent_r[e] <= 1'b0;
        dn_sent_r[e] <= 1'b0;
        mac_sent_r[e] <= 1'b0;
        gh_sent_r[e] <= 1'b0;
      end else begin
        if (i_ctr_sent && (i_ctr_idx == IDX_W'(e))) begin
          cs_r[e] <= i_ctr_retry ? TRK_CS_RESENT : TRK_CS_SENT;
        end else if (ctr_rsp) begin
          cs_r[e] <= ctr_answer(i_ctr_rsp.status);
        end
        if (i_aes_sent && (i_aes_idx == IDX_W'(e))) begin
          aes_sent_r[e] <= 1'b1;
        end
        for (int c = 0; c < CHANNELS; c++) begin
          if (i_dn_sent[c] && (i_dn_idx[c] == IDX_W'(e))) begin
            dn_sent_r[e] <= 1'b1;
          end
        end
        if (i_mac_sent && (i_mac_idx == IDX_W'(e))) begin
          mac_sent_r[e] <= 1'b1;
        end
        if (i_gh_sent && (i_gh_idx == IDX_W'(e))) begin
          gh_sent_r[e] <= 1'b1;
        end
      end
    end

    // Answers and scoreboard
    always_ff @(posedge i_clk) begin
      if (alloc) begin
        cls_r[e] <= i_alloc_op.cls;
        line_addr_r[e] <= i_alloc_op.line_addr;
        page_r[e] <= i_alloc_op.page;
        line_r[e] <= i_alloc_op.line;
        key_r[e] <= i_alloc_op.key_id;
        id_r[e] <= i_alloc_id;
        last_r[e] <= i_alloc_last;
        same_id_r[e] <= alloc_same_id;
        dep_r[e] <= i_alloc_dep;
        aes_got_r[e] <= '0;
        beats_r[e] <= '0;
        dn_resp_r[e] <= RESP_OKAY;
        mac_got_r[e] <= 1'b0;
        mac_err_r[e] <= 1'b0;
        tagx_r[e] <= '0;
        gh_got_r[e] <= 1'b0;
        fail_r[e] <= 1'b0;
      end else begin
        // Load the wide fields only when they change, so that their clock
        // can be gated
        if ((same_id_r[e] & free_vec) != '0) begin
          same_id_r[e] <= same_id_r[e] & ~free_vec;
        end
        if ((dep_r[e] & i_wr_clear) != '0) begin
          dep_r[e] <= dep_r[e] & ~i_wr_clear;
        end
        if (ctr_rsp && (i_ctr_rsp.status == CTR_ST_OK)) begin
          major_r[e] <= i_ctr_rsp.major;
          minor_r[e] <= i_ctr_rsp.minor_new;
        end
        if (aes_got != '0) begin
          aes_got_r[e] <= aes_got_r[e] | aes_got;
        end
        if (dn_rsp) begin
          beats_r[e][i_dn_rsp.beat] <= 1'b1;
        end
        if (dn_rd) begin
          beats_r[e][i_dn_rd.beat] <= 1'b1;
        end
        if (dn_rsp || dn_rd) begin
          dn_resp_r[e] <= dn_resp;
        end
        if (i_mac_rsp_valid && (mac_rsp_idx == IDX_W'(e))) begin
          mac_got_r[e] <= 1'b1;
          mac_err_r[e] <= i_mac_rsp.error;
          tagx_r[e] <= tagx_r[e] ^ aes_mask ^ i_mac_rsp.mac;
        end else if (aes_got[0]) begin
          tagx_r[e] <= tagx_r[e] ^ aes_mask;
        end
        if (i_gh_rsp_valid && (gh_rsp_idx == IDX_W'(e))) begin
          gh_got_r[e] <= 1'b1;
          fail_r[e]   <= o_tag_fail;
        end
      end
    end
  end

  assign o_valid = valid_r;
  assign o_id = id_r;
  assign o_last = last_r;
  assign o_same_id = same_id_r;
  assign o_cls = cls_r;
  assign o_line_addr = line_addr_r;
  assign o_page = page_r;
  assign o_line = line_r;
  assign o_key = key_r;
  assign o_cs = cs_r;
  assign o_major = major_r;
  assign o_minor = minor_r;
  assign o_dep = dep_r;

  // Reads keep the minor they are given
  logic unused_inputs;
  assign unused_inputs = ^{i_ctr_rsp.major_old, i_ctr_rsp.minor_old, i_ctr_rsp.overflow,
                          i_dn_rsp.write, i_dn_rsp.data, i_dn_rd.write, i_dn_rd.data,
                          i_mac_rsp.src};

`ifndef SYNTHESIS
  // Answers only reach entries that wait for them
  a_ctr_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctr_rsp_valid |-> (cs_r[ctr_rsp_idx] == TRK_CS_SENT) || (cs_r[ctr_rsp_idx] == TRK_CS_RESENT));
  a_dn_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dn_rsp_valid |-> valid_r[dn_rsp_idx] && dn_sent_r[dn_rsp_idx] &&
          !beats_r[dn_rsp_idx][i_dn_rsp.beat]);
  a_dn_rd_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dn_rd_valid |-> valid_r[dn_rd_idx] && dn_sent_r[dn_rd_idx] &&
          !beats_r[dn_rd_idx][i_dn_rd.beat] && !(i_dn_rsp_valid && (dn_rsp_idx == dn_rd_idx)));
  a_mac_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mac_rsp_valid |-> mac_sent_r[mac_rsp_idx] && !mac_got_r[mac_rsp_idx]);
  a_gh_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_gh_rsp_valid |-> gh_sent_r[gh_rsp_idx] && !gh_got_r[gh_rsp_idx]);

  // Entries leave complete, with nothing outstanding, after the older
  // entries of their ID
  a_free_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free |-> o_done[i_free_idx] && (same_id_r[i_free_idx] == '0));
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !valid_r[i_alloc_idx]);

  // Nothing is sent for an entry in the cycle it leaves
  logic free_sent;

  always_comb begin
    free_sent = (i_ctr_sent && (i_ctr_idx == i_free_idx)) ||
        (i_aes_sent && (i_aes_idx == i_free_idx)) || (i_mac_sent && (i_mac_idx == i_free_idx)) ||
        (i_gh_sent && (i_gh_idx == i_free_idx));
    for (int c = 0; c < CHANNELS; c++) begin
      free_sent |= i_dn_sent[c] && (i_dn_idx[c] == i_free_idx);
    end
  end

  a_free_unsent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> !free_sent);

  // A protected line fetches nothing before it holds its counter copy, and a
  // read after a write to its line fetches only once the write is done
  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel_checks
    a_dn_after_counter :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_dn_sent[c] && (cls_r[i_dn_idx[c]] == TRK_PROT) |-> cs_r[i_dn_idx[c]] == TRK_CS_OK);
    a_read_after_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_dn_sent[c] |-> dep_r[i_dn_idx[c]] == '0);
  end

  // The two channels never take one entry in the same cycle
  a_dn_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dn_sent[0] && i_dn_sent[1] |-> i_dn_idx[0] != i_dn_idx[1]);
  a_mac_after_counter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mac_sent |-> cs_r[i_mac_idx] == TRK_CS_OK);
`endif

endmodule
