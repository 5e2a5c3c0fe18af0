// Tracker write entries

module ume_tracker_writes
  import ume_pkg::*;
#(
    parameter int unsigned READ_ENTRIES = RD_ENTRIES,
    parameter int unsigned WRITE_ENTRIES = WR_ENTRIES,
    localparam int unsigned IDX_W = $clog2(WRITE_ENTRIES),
    localparam int unsigned AES_BITS = BLOCKS_PER_LINE + 1,
    localparam int unsigned TRIES_W = $clog2(DN_RETRIES + 1),
    localparam int unsigned OLD_BIT = TRK_TAG_W - 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_locked,

    // Allocation and release, in any order
    input  logic                           i_alloc,
    input  logic       [        IDX_W-1:0] i_alloc_idx,
    input  trk_alloc_t                     i_alloc_op,
    input  logic       [         ID_W-1:0] i_alloc_id,
    input  logic       [ READ_ENTRIES-1:0] i_alloc_dep_rd,
    input  logic       [WRITE_ENTRIES-1:0] i_alloc_dep_wr,
    input  logic       [ READ_ENTRIES-1:0] i_rd_clear,
    input  logic                           i_free,
    input  logic       [        IDX_W-1:0] i_free_idx,

    // Line data, which arrives after the allocation
    input logic                  i_data,
    input logic [     IDX_W-1:0] i_data_idx,
    input logic [LINE_BYTES-1:0] i_data_strb,

    // Requests sent on behalf of an entry
    input logic                           i_ctr_sent,
    input logic                           i_ctr_retry,
    input logic [   IDX_W-1:0]            i_ctr_idx,
    input logic                           i_ctr_refuse,
    input logic [   IDX_W-1:0]            i_ctr_refuse_idx,
    input logic                           i_aes_sent,
    input logic                           i_aes_old,
    input logic [   IDX_W-1:0]            i_aes_idx,
    input logic                           i_staged,
    input logic [   IDX_W-1:0]            i_staged_idx,
    input logic                           i_gh_sent,
    input logic                           i_dn_sent,
    input logic                           i_unstage,
    input logic [   IDX_W-1:0]            i_stage_idx,
    input logic                           i_mac_sent,
    input logic [   IDX_W-1:0]            i_mac_idx,
    input logic                           i_mac_taken,
    input logic [   IDX_W-1:0]            i_mac_taken_idx,
    input logic [CHANNELS-1:0]            i_old_dn_sent,
    input logic [CHANNELS-1:0][IDX_W-1:0] i_old_dn_idx,
    input logic                           i_old_mac_sent,
    input logic [   IDX_W-1:0]            i_old_mac_idx,
    input logic                           i_old_gh_sent,
    input logic [   IDX_W-1:0]            i_old_gh_idx,

    // Answers, already filtered to write entries
    input  logic                       i_ctr_rsp_valid,
    input  ctr_rsp_t                   i_ctr_rsp,
    input  logic       [AES_LANES-1:0] i_aes_fire,
    input  aes_rsp_t   [AES_LANES-1:0] i_aes_rsp,
    input  logic                       i_dn_rsp_valid,
    input  dn_rsp_t                    i_dn_rsp,
    input  logic                       i_gh_rsp_valid,
    input  gh_rsp_t                    i_gh_rsp,
    input  logic                       i_mac_rsp_valid,
    input  mac_rsp_t                   i_mac_rsp,
    output logic                       o_tag_fail,
    output logic                       o_fatal,
    output line_addr_t                 o_fatal_addr,
    output logic                       o_mac_fatal,
    output line_addr_t                 o_mac_fatal_addr,

    // Entry fields
    output logic           [WRITE_ENTRIES-1:0]                     o_valid,
    output trk_cls_e       [WRITE_ENTRIES-1:0]                     o_cls,
    output line_addr_t     [WRITE_ENTRIES-1:0]                     o_line_addr,
    output page_idx_t      [WRITE_ENTRIES-1:0]                     o_page,
    output logic           [WRITE_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] o_line,
    output key_id_t        [WRITE_ENTRIES-1:0]                     o_key,
    output logic           [WRITE_ENTRIES-1:0][    LINE_BYTES-1:0] o_strb,
    output trk_ctr_state_e [WRITE_ENTRIES-1:0]                     o_cs,
    output logic           [WRITE_ENTRIES-1:0]                     o_overflow,
    output major_t         [WRITE_ENTRIES-1:0]                     o_major,
    output minor_t         [WRITE_ENTRIES-1:0]                     o_minor,
    output logic           [WRITE_ENTRIES-1:0]                     o_partial,
    output major_t         [WRITE_ENTRIES-1:0]                     o_old_major,
    output minor_t         [WRITE_ENTRIES-1:0]                     o_old_minor,
    output mac_t           [WRITE_ENTRIES-1:0]                     o_tag,
    output logic           [WRITE_ENTRIES-1:0]                     o_staged,
    output axi_resp_e      [WRITE_ENTRIES-1:0]                     o_resp,
    output logic           [WRITE_ENTRIES-1:0][ WRITE_ENTRIES-1:0] o_same_id,
    output logic           [WRITE_ENTRIES-1:0]                     o_data_in,
    output logic           [WRITE_ENTRIES-1:0][  READ_ENTRIES-1:0] o_dep_rd,
    output logic           [WRITE_ENTRIES-1:0][ WRITE_ENTRIES-1:0] o_dep_wr,

    // Work each entry waits for, and its milestones
    output logic [WRITE_ENTRIES-1:0] o_aes_want,
    output logic [WRITE_ENTRIES-1:0] o_stage_want,
    output logic [WRITE_ENTRIES-1:0] o_mac_want,
    output logic [WRITE_ENTRIES-1:0] o_old_aes_want,
    output logic [WRITE_ENTRIES-1:0] o_old_dn_want,
    output logic [WRITE_ENTRIES-1:0] o_old_mac_want,
    output logic [WRITE_ENTRIES-1:0] o_old_gh_want,
    output logic [WRITE_ENTRIES-1:0] o_prot,
    output logic [WRITE_ENTRIES-1:0] o_written,
    output logic [WRITE_ENTRIES-1:0] o_done,
    output logic [WRITE_ENTRIES-1:0] o_clear
);

  localparam logic [AES_BITS-1:0] AES_ALL = '1;
  localparam logic [BEATS_PER_LINE-1:0] BEATS_ALL = '1;

  logic [WRITE_ENTRIES-1:0] valid_r;
  logic [WRITE_ENTRIES-1:0][ID_W-1:0] id_r;
  logic [WRITE_ENTRIES-1:0][WRITE_ENTRIES-1:0] same_id_r;
  logic [WRITE_ENTRIES-1:0] alloc_same_id;
  logic [WRITE_ENTRIES-1:0] free_vec;
  trk_cls_e [WRITE_ENTRIES-1:0] cls_r;
  line_addr_t [WRITE_ENTRIES-1:0] line_addr_r;
  page_idx_t [WRITE_ENTRIES-1:0] page_r;
  logic [WRITE_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] line_r;
  key_id_t [WRITE_ENTRIES-1:0] key_r;
  logic [WRITE_ENTRIES-1:0][LINE_BYTES-1:0] strb_r;
  trk_ctr_state_e [WRITE_ENTRIES-1:0] cs_r;
  logic [WRITE_ENTRIES-1:0] ovf_r;
  major_t [WRITE_ENTRIES-1:0] major_r;
  minor_t [WRITE_ENTRIES-1:0] minor_r;
  logic [WRITE_ENTRIES-1:0][READ_ENTRIES-1:0] dep_rd_r;
  logic [WRITE_ENTRIES-1:0][WRITE_ENTRIES-1:0] dep_wr_r;
  logic [WRITE_ENTRIES-1:0] aes_sent_r;
  logic [WRITE_ENTRIES-1:0][AES_BITS-1:0] aes_got_r;
  logic [WRITE_ENTRIES-1:0] staged_r;
  logic [WRITE_ENTRIES-1:0] resend_r;
  logic [WRITE_ENTRIES-1:0] gh_sent_r;
  logic [WRITE_ENTRIES-1:0] gh_got_r;
  mac_t [WRITE_ENTRIES-1:0] tagx_r;
  logic [WRITE_ENTRIES-1:0] mac_sent_r;
  logic [WRITE_ENTRIES-1:0] mac_done_r;
  logic [WRITE_ENTRIES-1:0] dn_sent_r;
  logic [WRITE_ENTRIES-1:0] dn_acked_r;
  axi_resp_e [WRITE_ENTRIES-1:0] dn_resp_r;
  logic [WRITE_ENTRIES-1:0][TRIES_W-1:0] tries_r;
  logic [WRITE_ENTRIES-1:0] fatal_r;
  logic [WRITE_ENTRIES-1:0] dropped_r;
  logic [WRITE_ENTRIES-1:0] data_in_r;

  // Old line of a partial write
  logic [WRITE_ENTRIES-1:0] part_r;
  major_t [WRITE_ENTRIES-1:0] old_major_r;
  minor_t [WRITE_ENTRIES-1:0] old_minor_r;
  logic [WRITE_ENTRIES-1:0] old_aes_sent_r;
  logic [WRITE_ENTRIES-1:0][AES_BITS-1:0] old_aes_got_r;
  logic [WRITE_ENTRIES-1:0] old_dn_sent_r;
  logic [WRITE_ENTRIES-1:0][BEATS_PER_LINE-1:0] old_beats_r;
  logic [WRITE_ENTRIES-1:0] old_dn_bad_r;
  logic [WRITE_ENTRIES-1:0][TRIES_W-1:0] old_dn_tries_r;
  logic [WRITE_ENTRIES-1:0] old_mac_sent_r;
  logic [WRITE_ENTRIES-1:0] old_mac_got_r;
  logic [WRITE_ENTRIES-1:0][TRIES_W-1:0] old_mac_tries_r;
  mac_t [WRITE_ENTRIES-1:0] old_tagx_r;
  logic [WRITE_ENTRIES-1:0] old_gh_sent_r;
  logic [WRITE_ENTRIES-1:0] old_gh_got_r;
  logic [WRITE_ENTRIES-1:0] old_fail_r;

  logic [WRITE_ENTRIES-1:0] have_ctr;
  logic [IDX_W-1:0] ctr_rsp_idx;
  logic [IDX_W-1:0] dn_rsp_idx;
  logic [IDX_W-1:0] gh_rsp_idx;
  logic [IDX_W-1:0] mac_rsp_idx;
  logic gh_rsp_old;
  logic dn_rsp_old;
  logic dn_old_last;
  logic dn_old_bad;
  logic mac_rsp_bad;

  function automatic trk_ctr_state_e ctr_answer(input ctr_status_e status);
    case (status)
      CTR_ST_OK: return TRK_CS_OK;
      CTR_ST_BUSY: return TRK_CS_RETRY;
      default: return TRK_CS_FAIL;
    endcase
  endfunction

  assign ctr_rsp_idx = IDX_W'(i_ctr_rsp.tag);
  assign dn_rsp_idx  = IDX_W'(i_dn_rsp.tag);
  assign gh_rsp_idx  = IDX_W'(i_gh_rsp.job);
  assign mac_rsp_idx = IDX_W'(i_mac_rsp.tag);
  assign gh_rsp_old  = i_gh_rsp.job[OLD_BIT];
  assign dn_rsp_old  = !i_dn_rsp.write;

  // Milestones and wanted work
  always_comb begin
    for (int e = 0; e < WRITE_ENTRIES; e++) begin
      o_prot[e] = valid_r[e] && (cls_r[e] == TRK_PROT);
      have_ctr[e] = o_prot[e] && (cs_r[e] == TRK_CS_OK);
      o_written[e] = valid_r[e] && data_in_r[e] && ((cls_r[e] == TRK_REFUSED) || (cs_r[e] == TRK_CS_FAIL) ||
          fatal_r[e] || (dropped_r[e] && (cs_r[e] == TRK_CS_OK)) || old_fail_r[e] ||
          (dn_acked_r[e] && ((cls_r[e] == TRK_PASS) || mac_done_r[e])));
      o_done[e] = o_written[e] && (!aes_sent_r[e] || (aes_got_r[e] == AES_ALL)) &&
          (!gh_sent_r[e] || gh_got_r[e]) && (!mac_sent_r[e] || mac_done_r[e]) && !resend_r[e] &&
          (!old_aes_sent_r[e] || (old_aes_got_r[e] == AES_ALL)) && !old_dn_sent_r[e] &&
          !old_mac_sent_r[e] && (!old_gh_sent_r[e] || old_gh_got_r[e]);
      o_clear[e] = !valid_r[e] || o_written[e] || (cls_r[e] == TRK_REFUSED) ||
          (cs_r[e] == TRK_CS_FAIL);

      // Send nothing more once the write has failed or been dropped, so that
      // it can leave with no request of its own still on the way
      o_aes_want[e] = have_ctr[e] && !aes_sent_r[e] && !fatal_r[e] && !dropped_r[e] &&
          !old_fail_r[e];
      o_stage_want[e] = valid_r[e] && data_in_r[e] && (dep_rd_r[e] == '0) && (dep_wr_r[e] == '0) &&
          !fatal_r[e] &&
          !dropped_r[e] &&
          (!staged_r[e] || resend_r[e]) &&
          ((cls_r[e] == TRK_PASS) || (have_ctr[e] && (aes_got_r[e] == AES_ALL))) &&
          (!part_r[e] || (old_gh_got_r[e] && !old_fail_r[e] && (old_aes_got_r[e] == AES_ALL)));
      o_mac_want[e] = have_ctr[e] && gh_got_r[e] && !mac_sent_r[e] && !fatal_r[e] && !dropped_r[e];

      // Fetch and check the old line once older writes to it are done
      o_old_aes_want[e] = have_ctr[e] && part_r[e] && !old_aes_sent_r[e] && !fatal_r[e] &&
          !dropped_r[e];
      o_old_dn_want[e] = have_ctr[e] && part_r[e] && (dep_wr_r[e] == '0) && !old_dn_sent_r[e] &&
          (old_beats_r[e] != BEATS_ALL) && !fatal_r[e] && !dropped_r[e];
      o_old_mac_want[e] = have_ctr[e] && part_r[e] && (dep_wr_r[e] == '0) && !old_mac_sent_r[e] &&
          !old_mac_got_r[e] && !fatal_r[e] && !dropped_r[e];
      o_old_gh_want[e] = have_ctr[e] && part_r[e] && (old_beats_r[e] == BEATS_ALL) &&
          old_mac_got_r[e] && old_aes_got_r[e][0] && !old_gh_sent_r[e] && !fatal_r[e] &&
          !dropped_r[e];

      if ((cls_r[e] == TRK_REFUSED) || (cs_r[e] == TRK_CS_FAIL) || fatal_r[e] || dropped_r[e] ||
          old_fail_r[e]) begin
        o_resp[e] = RESP_SLVERR;
      end else begin
        o_resp[e] = dn_resp_r[e];
      end
    end
  end

  // Check the old line against its tag and the old mask
  assign o_tag_fail = i_gh_rsp_valid && gh_rsp_old &&
      (i_gh_rsp.hash[BLOCK_W-1-:MAC_W] != old_tagx_r[gh_rsp_idx]);

  // Retry a failed protected write or old line read, and lock after the last
  // try. The worse beat of a read decides, so a read is judged on its last beat.
  assign dn_old_last = ((old_beats_r[dn_rsp_idx] | (BEATS_PER_LINE'(1) << i_dn_rsp.beat)) == BEATS_ALL);
  assign dn_old_bad = old_dn_bad_r[dn_rsp_idx] || (i_dn_rsp.resp != RESP_OKAY);
  assign o_fatal = i_dn_rsp_valid && (cls_r[dn_rsp_idx] == TRK_PROT) &&
      (dn_rsp_old ? (dn_old_last && dn_old_bad &&
                     (old_dn_tries_r[dn_rsp_idx] == TRIES_W'(DN_RETRIES))) :
                    ((i_dn_rsp.resp != RESP_OKAY) && (tries_r[dn_rsp_idx] == TRIES_W'(DN_RETRIES))));
  assign o_fatal_addr = line_addr_r[dn_rsp_idx];

  // Retry a failed MAC fill of an old tag in the same way
  assign mac_rsp_bad = i_mac_rsp_valid && i_mac_rsp.error;
  assign o_mac_fatal = mac_rsp_bad && (old_mac_tries_r[mac_rsp_idx] == TRIES_W'(DN_RETRIES));
  assign o_mac_fatal_addr = line_addr_r[mac_rsp_idx];

  // Entries in use
  assign free_vec = i_free ? (WRITE_ENTRIES'(1) << i_free_idx) : '0;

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
    for (int e = 0; e < WRITE_ENTRIES; e++) begin
      alloc_same_id[e] = valid_r[e] && !free_vec[e] && (id_r[e] == i_alloc_id);
    end
  end

  for (genvar e = 0; e < WRITE_ENTRIES; e++) begin : g_entry
    logic alloc;
    logic ctr_rsp;
    logic dn_rsp;
    logic old_rsp;
    logic old_sent;
    logic mac_rsp;
    logic [AES_BITS-1:0] aes_got;
    logic [AES_BITS-1:0] old_aes_got;
    mac_t aes_mask;
    mac_t old_aes_mask;

    assign alloc   = i_alloc && (i_alloc_idx == IDX_W'(e));
    assign ctr_rsp = i_ctr_rsp_valid && (ctr_rsp_idx == IDX_W'(e));
    assign dn_rsp  = i_dn_rsp_valid && i_dn_rsp.write && (dn_rsp_idx == IDX_W'(e));
    assign old_rsp = i_dn_rsp_valid && dn_rsp_old && (dn_rsp_idx == IDX_W'(e));
    assign mac_rsp = i_mac_rsp_valid && (mac_rsp_idx == IDX_W'(e));

    // The old line read may leave on either channel
    always_comb begin
      old_sent = 1'b0;
      for (int c = 0; c < CHANNELS; c++) begin
        old_sent |= i_old_dn_sent[c] && (i_old_dn_idx[c] == IDX_W'(e));
      end
    end

    // Collect the AES results of this entry, new and old counter apart
    always_comb begin
      aes_got = '0;
      aes_mask = '0;
      old_aes_got = '0;
      old_aes_mask = '0;
      for (int l = 0; l < AES_LANES; l++) begin
        if (i_aes_fire[l] && (IDX_W'(i_aes_rsp[l].job) == IDX_W'(e)) &&
            (i_aes_rsp[l].counter != '0)) begin
          if (i_aes_rsp[l].job[OLD_BIT]) begin
            old_aes_got[i_aes_rsp[l].counter-1'b1] = 1'b1;
            if (i_aes_rsp[l].counter == 3'd1) begin
              old_aes_mask = i_aes_rsp[l].result[BLOCK_W-1-:MAC_W];
            end
          end else begin
            aes_got[i_aes_rsp[l].counter-1'b1] = 1'b1;
            if (i_aes_rsp[l].counter == 3'd1) begin
              aes_mask = i_aes_rsp[l].result[BLOCK_W-1-:MAC_W];
            end
          end
        end
      end
    end

    // Control state
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cs_r[e] <= TRK_CS_NONE;
        aes_sent_r[e] <= 1'b0;
        staged_r[e] <= 1'b0;
        resend_r[e] <= 1'b0;
        gh_sent_r[e] <= 1'b0;
        mac_sent_r[e] <= 1'b0;
        mac_done_r[e] <= 1'b0;
        dn_sent_r[e] <= 1'b0;
        dn_acked_r[e] <= 1'b0;
        fatal_r[e] <= 1'b0;
        dropped_r[e] <= 1'b0;
        tries_r[e] <= '0;
        old_aes_sent_r[e] <= 1'b0;
        old_dn_sent_r[e] <= 1'b0;
        old_mac_sent_r[e] <= 1'b0;
        old_gh_sent_r[e] <= 1'b0;
        data_in_r[e] <= 1'b0;
      end else if (alloc) begin
        cs_r[e] <= (i_alloc_op.cls == TRK_PROT) ? TRK_CS_QUEUED : TRK_CS_NONE;
        aes_sent_r[e] <= 1'b0;
        staged_r[e] <= 1'b0;
        resend_r[e] <= 1'b0;
        gh_sent_r[e] <= 1'b0;
        mac_sent_r[e] <= 1'b0;
        mac_done_r[e] <= 1'b0;
        dn_sent_r[e] <= 1'b0;
        dn_acked_r[e] <= 1'b0;
        fatal_r[e] <= 1'b0;
        dropped_r[e] <= 1'b0;
        tries_r[e] <= '0;
        old_aes_sent_r[e] <= 1'b0;
        old_dn_sent_r[e] <= 1'b0;
        old_mac_sent_r[e] <= 1'b0;
        old_gh_sent_r[e] <= 1'b0;
        data_in_r[e] <= 1'b0;
      end else begin
        if (i_data && (i_data_idx == IDX_W'(e))) begin
          data_in_r[e] <= 1'b1;
        end
        // Once locked, protected writes that have not left are dropped
        if (i_locked && (cls_r[e] == TRK_PROT) && !staged_r[e] &&
            !(i_staged && (i_staged_idx == IDX_W'(e)))) begin
          dropped_r[e] <= 1'b1;
        end
        // A dropped write sends no counter request of its own, and one
        // already sent is waited for
        if (i_ctr_sent && (i_ctr_idx == IDX_W'(e))) begin
          cs_r[e] <= i_ctr_retry ? TRK_CS_RESENT : TRK_CS_SENT;
        end else if (ctr_rsp) begin
          cs_r[e] <= ctr_answer(i_ctr_rsp.status);
        end else if (i_ctr_refuse && (i_ctr_refuse_idx == IDX_W'(e))) begin
          cs_r[e] <= TRK_CS_FAIL;
        end else if (dropped_r[e] && ((cs_r[e] == TRK_CS_QUEUED) || (cs_r[e] == TRK_CS_RETRY))) begin
          cs_r[e] <= TRK_CS_FAIL;
        end
        if (i_aes_sent && (i_aes_idx == IDX_W'(e))) begin
          if (i_aes_old) begin
            old_aes_sent_r[e] <= 1'b1;
          end else begin
            aes_sent_r[e] <= 1'b1;
          end
        end
        if (i_old_gh_sent && (i_old_gh_idx == IDX_W'(e))) begin
          old_gh_sent_r[e] <= 1'b1;
        end

        // Send the old line read again after a failed beat
        if (old_sent) begin
          old_dn_sent_r[e] <= 1'b1;
        end else if (old_rsp && dn_old_last) begin
          old_dn_sent_r[e] <= 1'b0;
          if (dn_old_bad && (old_dn_tries_r[e] == TRIES_W'(DN_RETRIES))) begin
            fatal_r[e] <= 1'b1;
          end
        end

        // Ask for the old tag again after a failed fill
        if (i_old_mac_sent && (i_old_mac_idx == IDX_W'(e))) begin
          old_mac_sent_r[e] <= 1'b1;
        end else if (mac_rsp) begin
          old_mac_sent_r[e] <= 1'b0;
          if (i_mac_rsp.error && (old_mac_tries_r[e] == TRIES_W'(DN_RETRIES))) begin
            fatal_r[e] <= 1'b1;
          end
        end

        if (i_staged && (i_staged_idx == IDX_W'(e))) begin
          staged_r[e] <= 1'b1;
          resend_r[e] <= 1'b0;
        end
        if (i_gh_sent && (i_stage_idx == IDX_W'(e))) begin
          gh_sent_r[e] <= 1'b1;
        end
        if (i_dn_sent && (i_stage_idx == IDX_W'(e))) begin
          dn_sent_r[e] <= 1'b1;
        end
        // Stage the write again once its channel takes requests
        if (i_unstage && (i_stage_idx == IDX_W'(e))) begin
          resend_r[e] <= 1'b1;
        end
        if (i_mac_sent && (i_mac_idx == IDX_W'(e))) begin
          mac_sent_r[e] <= 1'b1;
        end
        if (i_mac_taken && (i_mac_taken_idx == IDX_W'(e))) begin
          mac_done_r[e] <= 1'b1;
        end
        if (dn_rsp) begin
          if (i_dn_rsp.resp == RESP_OKAY || cls_r[e] != TRK_PROT) begin
            dn_acked_r[e] <= 1'b1;
          end else if (tries_r[e] == TRIES_W'(DN_RETRIES)) begin
            fatal_r[e] <= 1'b1;
          end else begin
            tries_r[e]   <= tries_r[e] + 1'b1;
            resend_r[e]  <= 1'b1;
            dn_sent_r[e] <= 1'b0;
          end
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
        same_id_r[e] <= alloc_same_id;
        ovf_r[e] <= 1'b0;
        dep_rd_r[e] <= i_alloc_dep_rd;
        dep_wr_r[e] <= i_alloc_dep_wr;
        aes_got_r[e] <= '0;
        gh_got_r[e] <= 1'b0;
        tagx_r[e] <= '0;
        dn_resp_r[e] <= RESP_OKAY;
        part_r[e] <= 1'b0;
        old_aes_got_r[e] <= '0;
        old_beats_r[e] <= '0;
        old_dn_bad_r[e] <= 1'b0;
        old_dn_tries_r[e] <= '0;
        old_mac_got_r[e] <= 1'b0;
        old_mac_tries_r[e] <= '0;
        old_tagx_r[e] <= '0;
        old_gh_got_r[e] <= 1'b0;
        old_fail_r[e] <= 1'b0;
      end else begin
        // Load the wide fields only when they change, so that their clock
        // can be gated
        if ((same_id_r[e] & free_vec) != '0) begin
          same_id_r[e] <= same_id_r[e] & ~free_vec;
        end
        if ((dep_rd_r[e] & i_rd_clear) != '0) begin
          dep_rd_r[e] <= dep_rd_r[e] & ~i_rd_clear;
        end
        if (i_data && (i_data_idx == IDX_W'(e))) begin
          strb_r[e] <= i_data_strb;
          part_r[e] <= (cls_r[e] == TRK_PROT) && (i_data_strb != '1);
        end
        if ((dep_wr_r[e] & o_clear) != '0) begin
          dep_wr_r[e] <= dep_wr_r[e] & ~o_clear;
        end
        if (ctr_rsp && (i_ctr_rsp.status == CTR_ST_OK)) begin
          major_r[e] <= i_ctr_rsp.major;
          minor_r[e] <= i_ctr_rsp.minor_new;
          ovf_r[e]   <= i_ctr_rsp.overflow;
          old_major_r[e] <= i_ctr_rsp.major_old;
          old_minor_r[e] <= i_ctr_rsp.minor_old;
        end
        if (aes_got != '0) begin
          aes_got_r[e] <= aes_got_r[e] | aes_got;
        end
        if (old_aes_got != '0) begin
          old_aes_got_r[e] <= old_aes_got_r[e] | old_aes_got;
        end

        // Old line beats, judged on the last one
        if (old_rsp) begin
          if (dn_old_last && dn_old_bad) begin
            old_beats_r[e] <= '0;
            old_dn_bad_r[e] <= 1'b0;
            if (old_dn_tries_r[e] != TRIES_W'(DN_RETRIES)) begin
              old_dn_tries_r[e] <= old_dn_tries_r[e] + 1'b1;
            end
          end else begin
            old_beats_r[e][i_dn_rsp.beat] <= 1'b1;
            old_dn_bad_r[e] <= dn_old_bad;
          end
        end

        // Old tag under the old mask
        if (mac_rsp && !i_mac_rsp.error) begin
          old_mac_got_r[e] <= 1'b1;
          old_tagx_r[e] <= old_tagx_r[e] ^ old_aes_mask ^ i_mac_rsp.mac;
        end else if (old_aes_got[0]) begin
          old_tagx_r[e] <= old_tagx_r[e] ^ old_aes_mask;
        end
        if (mac_rsp && i_mac_rsp.error && (old_mac_tries_r[e] != TRIES_W'(DN_RETRIES))) begin
          old_mac_tries_r[e] <= old_mac_tries_r[e] + 1'b1;
        end
        if (i_gh_rsp_valid && gh_rsp_old && (gh_rsp_idx == IDX_W'(e))) begin
          old_gh_got_r[e] <= 1'b1;
          old_fail_r[e]   <= o_tag_fail;
        end

        if (i_gh_rsp_valid && !gh_rsp_old && (gh_rsp_idx == IDX_W'(e))) begin
          gh_got_r[e] <= 1'b1;
          tagx_r[e]   <= tagx_r[e] ^ aes_mask ^ i_gh_rsp.hash[BLOCK_W-1-:MAC_W];
        end else if (aes_got[0]) begin
          tagx_r[e] <= tagx_r[e] ^ aes_mask;
        end
        if (dn_rsp && (cls_r[e] != TRK_PROT)) begin
          dn_resp_r[e] <= i_dn_rsp.resp;
        end
      end
    end
  end

  assign o_valid = valid_r;
  assign o_same_id = same_id_r;
  assign o_cls = cls_r;
  assign o_line_addr = line_addr_r;
  assign o_page = page_r;
  assign o_line = line_r;
  assign o_key = key_r;
  assign o_strb = strb_r;
  assign o_cs = cs_r;
  assign o_overflow = ovf_r;
  assign o_major = major_r;
  assign o_minor = minor_r;
  assign o_tag = tagx_r;
  assign o_staged = staged_r;
  assign o_partial = part_r;
  assign o_old_major = old_major_r;
  assign o_old_minor = old_minor_r;
  assign o_data_in = data_in_r;
  assign o_dep_rd = dep_rd_r;
  assign o_dep_wr = dep_wr_r;

  logic unused_inputs;
  assign unused_inputs = ^{i_dn_rsp.data, i_mac_rsp.src};

`ifndef SYNTHESIS
  // Answers only reach entries that wait for them
  a_ctr_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctr_rsp_valid |-> (cs_r[ctr_rsp_idx] == TRK_CS_SENT) || (cs_r[ctr_rsp_idx] == TRK_CS_RESENT));
  a_dn_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dn_rsp_valid && i_dn_rsp.write |->
          valid_r[dn_rsp_idx] && dn_sent_r[dn_rsp_idx] && !dn_acked_r[dn_rsp_idx]);
  a_old_dn_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dn_rsp_valid && !i_dn_rsp.write |->
          old_dn_sent_r[dn_rsp_idx] && !old_beats_r[dn_rsp_idx][i_dn_rsp.beat]);
  a_old_mac_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mac_rsp_valid |-> old_mac_sent_r[mac_rsp_idx] && !old_mac_got_r[mac_rsp_idx]);
  a_gh_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_gh_rsp_valid && !gh_rsp_old |-> gh_sent_r[gh_rsp_idx] && !gh_got_r[gh_rsp_idx]);
  a_old_gh_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_gh_rsp_valid && gh_rsp_old |-> old_gh_sent_r[gh_rsp_idx] && !old_gh_got_r[gh_rsp_idx]);

  // A partial write merges only onto a checked old line
  a_merge_after_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_staged && part_r[i_staged_idx] |-> old_gh_got_r[i_staged_idx] && !old_fail_r[i_staged_idx]);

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
        (i_aes_sent && (i_aes_idx == i_free_idx)) ||
        (i_staged && (i_staged_idx == i_free_idx)) ||
        ((i_gh_sent || i_dn_sent || i_unstage) && (i_stage_idx == i_free_idx)) ||
        (i_mac_sent && (i_mac_idx == i_free_idx)) ||
        (i_old_mac_sent && (i_old_mac_idx == i_free_idx)) ||
        (i_old_gh_sent && (i_old_gh_idx == i_free_idx));
    for (int c = 0; c < CHANNELS; c++) begin
      free_sent |= i_old_dn_sent[c] && (i_old_dn_idx[c] == i_free_idx);
    end
  end

  a_free_unsent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> !free_sent);

  // Data comes once for an allocated entry
  a_data_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data |-> valid_r[i_data_idx] && !data_in_r[i_data_idx]);

  // A write goes back from the stage only before it left, with its hash sent
  a_unstage_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_unstage |-> staged_r[i_stage_idx] && !resend_r[i_stage_idx] && !dn_sent_r[i_stage_idx] &&
          ((cls_r[i_stage_idx] != TRK_PROT) || gh_sent_r[i_stage_idx] || i_gh_sent));

  // A write reaches memory only after older operations on its line
  a_write_after_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_staged |-> (dep_rd_r[i_staged_idx] == '0) && (dep_wr_r[i_staged_idx] == '0));
`endif

endmodule
