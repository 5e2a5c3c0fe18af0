// Metadata DRAM stand-in

module tb_meta_dram
  import ume_pkg::*;
#(
    parameter int unsigned STALL_PCT  = 30,
    parameter int unsigned DRAM_LAT   = 20,
    parameter int unsigned RD_ERR_PCT = 0,
    parameter int unsigned WR_ERR_PCT = 0,
    parameter int unsigned ERR_BEAT   = 0
) (
    input logic clk,
    input logic rst_n,

    // Lines whose reads or writes always fail
    input logic       fail_read_valid [2],
    input line_addr_t fail_read_line  [2],
    input logic       fail_write_valid,
    input line_addr_t fail_write_line,

    // Metadata port of a cache
    input  logic    dn_valid,
    output logic    dn_ready,
    input  dn_req_t dn,
    output logic    dn_rsp_valid,
    output dn_rsp_t dn_rsp
);

  // Sparse line image, loaded and read by the testbench
  line_t dram[line_addr_t];

  // Reads of a line that the testbench wants to fail, one each, and reads answered
  int fail_reads[line_addr_t];
  int reads[line_addr_t];

  // The job being answered, for the testbench's books. Its answer starts on the
  // edge that signals taken, and a read's last beat is driven when finished signals.
  event taken;
  event finished;
  dn_req_t done_req;
  bit done_bad;

  function automatic bit chance(input int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  // Queue each request with a random latency
  typedef struct {
    dn_req_t req;
    longint  due;
  } dn_job_t;

  dn_job_t dn_jobs[$];

  always @(negedge clk) dn_ready <= !chance(STALL_PCT);

  always @(posedge clk) begin
    if (rst_n && dn_valid && dn_ready) begin
      dn_job_t job;
      job.req = dn;
      job.due = $time + 2 * $urandom_range(1, DRAM_LAT);
      dn_jobs.push_back(job);
    end
  end

  // Drop open work while the cache is in reset
  always @(negedge rst_n) dn_jobs.delete();

  // Answer a random due job, a write in one beat and a read in two
  initial begin
    dn_rsp_valid = 1'b0;
    dn_rsp = '0;
    forever begin
      int pick;
      @(negedge clk);
      dn_rsp_valid = 1'b0;
      pick = -1;
      foreach (dn_jobs[i]) begin
        if (dn_jobs[i].due <= $time && (pick < 0 || $urandom_range(1))) pick = i;
      end
      if (pick < 0) continue;
      begin
        dn_job_t job;
        line_addr_t addr;
        job = dn_jobs[pick];
        dn_jobs.delete(pick);
        addr = job.req.line_addr;
        done_req = job.req;
        if (job.req.cls == DN_META_WR) begin
          done_bad = chance(WR_ERR_PCT) || (fail_write_valid && addr == fail_write_line);
          dn_rsp.tag = job.req.tag;
          dn_rsp.write = 1'b1;
          dn_rsp.beat = 1'b0;
          dn_rsp.data = '0;
          dn_rsp.resp = done_bad ? RESP_SLVERR : RESP_OKAY;
          dn_rsp_valid = 1'b1;
          if (!done_bad) begin
            line_t data;
            data = dram.exists(addr) ? dram[addr] : '0;
            for (int b = 0; b < LINE_BYTES; b++) begin
              if (job.req.strb[b]) data[8*b+:8] = job.req.data[8*b+:8];
            end
            dram[addr] = data;
          end
          ->taken;
          ->finished;
        end else begin
          line_t data;
          data = dram.exists(addr) ? dram[addr] : '0;
          done_bad = chance(RD_ERR_PCT) || (fail_read_valid[0] && addr == fail_read_line[0])
              || (fail_read_valid[1] && addr == fail_read_line[1]);
          if (fail_reads.exists(addr) && fail_reads[addr] > 0) begin
            fail_reads[addr]--;
            done_bad = 1'b1;
          end
          if (reads.exists(addr)) reads[addr]++;
          else reads[addr] = 1;
          ->taken;
          for (int beat = 0; beat < 2; beat++) begin
            dn_rsp.tag   = job.req.tag;
            dn_rsp.write = 1'b0;
            dn_rsp.beat  = beat[0];
            dn_rsp.data  = data[beat*DATA_W+:DATA_W];
            dn_rsp.resp  = (done_bad && beat == ERR_BEAT) ? RESP_SLVERR : RESP_OKAY;
            dn_rsp_valid = 1'b1;
            if (beat == 0) @(negedge clk);
          end
          ->finished;
        end
      end
    end
  end

endmodule
