// Walker node fetch path

module ume_walk_fetch
  import ume_pkg::*;
  import ume_walk_pkg::*;
#(
    parameter  int unsigned MSHRS    = 16,
    localparam int unsigned MSHR_W   = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    localparam int unsigned TAG_ID_W = JOB_W - 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input entry_t [MSHRS-1:0] i_entry,

    // Read beats from downstream and the entry fields they change
    input  logic                       i_dn_rsp_valid,
    input  dn_rsp_t                    i_dn_rsp,
    output logic                       o_rsp,
    output logic          [MSHR_W-1:0] o_rsp_entry,
    output fetch_update_t              o_rsp_update,

    // Entry buffer, read by the commit engine first
    input  logic               i_commit_re,
    input  logic  [MSHR_W-1:0] i_commit_entry,
    output line_t              o_buffer,

    // Fetched nodes to the hash engine
    output logic               o_hash,
    output logic  [MSHR_W-1:0] o_hash_entry,
    output logic               o_hash_valid,
    input  logic               i_hash_ready,
    output logic  [ JOB_W-1:0] o_hash_job,
    output line_t              o_hash_line,

    // One node read staged for the downstream port
    output logic                    o_stage,
    output logic       [MSHR_W-1:0] o_stage_entry,
    output logic                    o_rd_valid,
    output logic       [MSHR_W-1:0] o_rd_entry,
    output line_addr_t              o_rd_line_addr,
    input  logic                    i_rd_accept,

    output logic o_busy
);

  logic hash_valid_r;
  logic read_r;
  logic [JOB_W-1:0] job_r;
  line_t line_r;
  logic rd_valid_r, rd_valid_nxt;
  logic [MSHR_W-1:0] rd_entry_r;
  line_addr_t rd_line_addr_r;
  logic buffer_re;
  logic [MSHR_W-1:0] buffer_raddr;
  logic [1:0][DATA_W-1:0] buffer_rdata;

  // Fetched nodes, one RAM per beat
  for (genvar beat = 0; beat < BEATS_PER_LINE; beat++) begin : g_buf
    ume_ram_1r1w #(
        .DEPTH(MSHRS),
        .WIDTH(DATA_W)
    ) u_buf (
        .i_clk  (i_clk),
        .i_we   (i_dn_rsp_valid && !i_dn_rsp.write && (i_dn_rsp.beat == 1'(beat))),
        .i_waddr(MSHR_W'(i_dn_rsp.tag)),
        .i_wdata(i_dn_rsp.data),
        .i_re   (buffer_re),
        .i_raddr(buffer_raddr),
        .o_rdata(buffer_rdata[beat])
    );
  end

  assign o_buffer = {buffer_rdata[1], buffer_rdata[0]};

  // Retry a failed read or fail the entry once its retries are spent
  always_comb begin
    o_rsp = i_dn_rsp_valid && !i_dn_rsp.write;
    o_rsp_entry = MSHR_W'(i_dn_rsp.tag);
    o_rsp_update = '{
        fetch_req: i_entry[o_rsp_entry].fetch_req,
        fetch_busy: i_entry[o_rsp_entry].fetch_busy,
        beat_err: i_entry[o_rsp_entry].beat_err,
        retries: i_entry[o_rsp_entry].retries,
        hash_req: i_entry[o_rsp_entry].hash_req,
        result: i_entry[o_rsp_entry].result,
        fail_level: i_entry[o_rsp_entry].fail_level,
        raise: i_entry[o_rsp_entry].raise,
        cause: i_entry[o_rsp_entry].cause
    };
    if (i_dn_rsp.resp != RESP_OKAY) begin
      o_rsp_update.beat_err = 1'b1;
    end
    if (i_dn_rsp.beat) begin
      o_rsp_update.fetch_busy = 1'b0;
      o_rsp_update.beat_err   = 1'b0;
      if (i_entry[o_rsp_entry].result != RESULT_NONE) begin
        o_rsp_update.fetch_req = 1'b0;
      end else if (i_entry[o_rsp_entry].beat_err || (i_dn_rsp.resp != RESP_OKAY)) begin
        if (i_entry[o_rsp_entry].retries < WALK_RETRY_W'(DN_RETRIES)) begin
          o_rsp_update.retries   = i_entry[o_rsp_entry].retries + 1'b1;
          o_rsp_update.fetch_req = 1'b1;
        end else begin
          o_rsp_update.result = RESULT_FAIL;
          o_rsp_update.fail_level = i_entry[o_rsp_entry].level;
          o_rsp_update.raise = i_entry[o_rsp_entry].for_update;
          o_rsp_update.cause = CAUSE_DN_FATAL;
        end
      end else begin
        o_rsp_update.hash_req = 1'b1;
      end
    end
  end

  // Read a fetched node for hashing when the commit engine leaves the port free
  always_comb begin
    o_hash = 1'b0;
    o_hash_entry = '0;
    if (!i_commit_re && !hash_valid_r && !read_r) begin
      for (int e = MSHRS - 1; e >= 0; e--) begin
        if (i_entry[e].valid && i_entry[e].hash_req) begin
          o_hash = 1'b1;
          o_hash_entry = MSHR_W'(e);
        end
      end
    end
    buffer_re = i_commit_re || o_hash;
    buffer_raddr = i_commit_re ? i_commit_entry : o_hash_entry;
  end

  // Stage the next read
  always_comb begin
    o_stage = 1'b0;
    o_stage_entry = '0;
    rd_valid_nxt = rd_valid_r && !i_rd_accept;
    if (!rd_valid_nxt) begin
      for (int e = MSHRS - 1; e >= 0; e--) begin
        if (i_entry[e].valid && i_entry[e].fetch_req) begin
          o_stage = 1'b1;
          o_stage_entry = MSHR_W'(e);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hash_valid_r <= 1'b0;
      read_r <= 1'b0;
      rd_valid_r <= 1'b0;
    end else begin
      hash_valid_r <= (hash_valid_r && !i_hash_ready) || read_r;
      read_r <= o_hash;
      rd_valid_r <= rd_valid_nxt || o_stage;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_hash) begin
      job_r <= {2'b01, TAG_ID_W'(o_hash_entry)};
    end
    if (read_r) begin
      line_r <= o_buffer;
    end
    if (o_stage) begin
      rd_entry_r <= o_stage_entry;
      rd_line_addr_r <= i_entry[o_stage_entry].line_addr;
    end
  end

  assign o_hash_valid = hash_valid_r;
  assign o_hash_job = job_r;
  assign o_hash_line = line_r;
  assign o_rd_valid = rd_valid_r;
  assign o_rd_entry = rd_entry_r;
  assign o_rd_line_addr = rd_line_addr_r;
  assign o_busy = hash_valid_r || read_r || rd_valid_r;

  // The staged read holds until taken
  a_rd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid && !i_rd_accept |=> o_rd_valid && $stable(
      o_rd_entry
  ) && $stable(
      o_rd_line_addr
  ));

endmodule
