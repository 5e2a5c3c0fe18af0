// Sparse DRAM behind one downstream port

module tb_dram
  import ume_tb_top_pkg::*;
#(
    parameter int unsigned ID_W = 8,
    parameter bit CHANNEL = 1'b0
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input longint       i_cycle,
    input logic         i_two,
    input logic   [1:0] i_granule,

    input  logic            i_awvalid,
    output logic            o_awready,
    input  logic [ID_W-1:0] i_awid,
    input  logic [    39:0] i_awaddr,
    input  logic [     7:0] i_awlen,
    input  logic [     2:0] i_awsize,
    input  logic [     1:0] i_awburst,

    input  logic         i_wvalid,
    output logic         o_wready,
    input  logic [255:0] i_wdata,
    input  logic [ 31:0] i_wstrb,
    input  logic         i_wlast,

    output logic            o_bvalid,
    input  logic            i_bready,
    output logic [ID_W-1:0] o_bid,
    output logic [     1:0] o_bresp,

    input  logic            i_arvalid,
    output logic            o_arready,
    input  logic [ID_W-1:0] i_arid,
    input  logic [    39:0] i_araddr,
    input  logic [     7:0] i_arlen,
    input  logic [     2:0] i_arsize,
    input  logic [     1:0] i_arburst,

    output logic            o_rvalid,
    input  logic            i_rready,
    output logic [ID_W-1:0] o_rid,
    output logic [   255:0] o_rdata,
    output logic [     1:0] o_rresp,
    output logic            o_rlast
);

  localparam int unsigned REPORT_LIMIT = 20;

  typedef logic [33:0] line_index_t;

  class dram_req;
    logic [ID_W-1:0] id;
    logic [39:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [1:0] resp;
    logic [1:0] resp_later;
    longint ready_cycle;
    int unsigned beat;
  endclass

  typedef struct {
    beat_t  data;
    lanes_t strb;
    logic   last;
  } w_beat_t;

  // Timing, in cycles, and backpressure, in percent
  int unsigned read_latency = 40;
  int unsigned write_latency = 20;
  int unsigned latency_jitter = 0;
  int unsigned reorder_pct = 0;
  int unsigned ready_gap_pct = 0;
  int unsigned valid_gap_pct = 0;
  int unsigned interleave_pct = 0;

  // Random latency per transaction from a private generator, bounds inclusive
  bit random_latency = 1'b0;
  logic [31:0] random_state = 32'h1;
  int unsigned read_min = 0;
  int unsigned read_max = 0;
  int unsigned write_min = 0;
  int unsigned write_max = 0;
  longint read_latency_max_seen = 0;
  longint write_latency_max_seen = 0;

  // Write responses slower than reads by this factor, off at 0 or 1
  int unsigned write_slowdown = 0;

  // At most rate_beats R beats in any rate_window consecutive cycles, off at 0
  int unsigned rate_beats = 0;
  int unsigned rate_window = 0;
  longint rate_history[$];

  // Lines and settings by address, shared with the model of the other channel
  dram_image image = new();

  longint data_read_bytes = 0;
  longint data_write_bytes = 0;
  longint meta_read_bytes = 0;
  longint meta_write_bytes = 0;

  // Reads of a watched range soon after one of its write responses, as a fetch that waited
  localparam longint REFETCH_GAP = 10;

  int unsigned errors = 0;
  int unsigned outstanding = 0;
  longint last_progress = 0;

  bit read_ids[logic [ID_W-1:0]];
  bit write_ids[logic [ID_W-1:0]];
  bit write_lines[line_index_t];
  logic [39:0] b_addr;

  dram_req rd_pending[$];
  dram_req aw_pending[$];
  dram_req b_pending[$];
  dram_req r_active[$];
  int r_select;
  logic [39:0] rdata_addr;
  w_beat_t w_beats[$];

  function automatic void clear_counts();
    data_read_bytes  = 0;
    data_write_bytes = 0;
    meta_read_bytes  = 0;
    meta_write_bytes = 0;
  endfunction

  function automatic void count(input bit write, input logic [39:0] addr, input longint bytes);
    if (addr >= image.meta_lo && addr < image.meta_hi) begin
      if (write) meta_write_bytes += bytes;
      else meta_read_bytes += bytes;
    end else begin
      if (write) data_write_bytes += bytes;
      else data_read_bytes += bytes;
    end
    for (int i = 0; i < 2; i++) begin
      if (addr >= image.watch_lo[i] && addr < image.watch_hi[i]) begin
        if (write) image.watch_writes[i]++;
        else image.watch_reads[i]++;
        if (!write && image.watch_last_b[i] >= 0 &&
            i_cycle - image.watch_last_b[i] <= REFETCH_GAP) begin
          image.watch_refetches[i]++;
        end
      end
    end
  endfunction

  // Check that every address on this port maps to its channel
  function automatic void channel_check(input string kind, input logic [39:0] addr);
    bit owner;
    owner = channel_of(addr, i_two, i_granule);
    if (owner == CHANNEL) return;
    errors++;
    if (errors <= REPORT_LIMIT)
      $error(
          "downstream %s %h on port %0d belongs to channel %0d (%0d channels, granule code %0d)",
          kind,
          addr,
          CHANNEL,
          owner,
          i_two ? 2 : 1,
          i_granule
      );
  endfunction

  // Check that a beat presented next cycle keeps the rate limit
  function automatic bit rate_allows();
    if (rate_beats == 0 || rate_window == 0) return 1'b1;
    while (rate_history.size() > 0 && rate_history[0] <= i_cycle + 1 - longint'(rate_window)) begin
      void'(rate_history.pop_front());
    end
    return rate_history.size() < rate_beats;
  endfunction

  // Count the beats taken in the window that ends with this one
  function automatic void rate_record();
    int unsigned seen;
    if (rate_beats == 0 || rate_window == 0) return;
    rate_history.push_back(i_cycle);
    seen = 0;
    foreach (rate_history[i]) if (rate_history[i] > i_cycle - longint'(rate_window)) seen++;
    if (seen > rate_beats) begin
      errors++;
      if (errors <= REPORT_LIMIT)
        $error(
            "channel %0d model gave %0d R beats in %0d cycles, limit %0d",
            CHANNEL,
            seen,
            rate_window,
            rate_beats
        );
    end
  endfunction

  function automatic void set_rate(input int unsigned beats, input int unsigned window);
    rate_beats  = beats;
    rate_window = window;
    rate_history.delete();
  endfunction

  function automatic longint jitter();
    return latency_jitter == 0 ? 0 : longint'($urandom_range(latency_jitter));
  endfunction

  // Seed the random latency, or turn it off with a zero seed
  function automatic void set_random_latency(input logic [31:0] seed, input int unsigned rd_min,
                                             input int unsigned rd_max, input int unsigned wr_min,
                                             input int unsigned wr_max);
    random_latency = seed != 0;
    random_state = seed;
    read_min = rd_min;
    read_max = rd_max < rd_min ? rd_min : rd_max;
    write_min = wr_min;
    write_max = wr_max < wr_min ? wr_min : wr_max;
  endfunction

  // Draw from min to max with an xorshift step, so the sequence follows the seed alone
  function automatic longint draw(input int unsigned low, input int unsigned high);
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return longint'(low) + longint'(random_state % (high - low + 1));
  endfunction

  function automatic longint read_delay();
    longint delay;
    if (!random_latency) return longint'(read_latency) + jitter();
    delay = draw(read_min, read_max);
    if (delay > read_latency_max_seen) read_latency_max_seen = delay;
    return delay;
  endfunction

  function automatic longint write_delay();
    longint delay;
    if (write_slowdown > 1) begin
      delay = random_latency ? draw(read_min, read_max) : longint'(read_latency) + jitter();
      delay *= longint'(write_slowdown);
      if (delay > write_latency_max_seen) write_latency_max_seen = delay;
      return delay;
    end
    if (!random_latency) return longint'(write_latency) + jitter();
    delay = draw(write_min, write_max);
    if (delay > write_latency_max_seen) write_latency_max_seen = delay;
    return delay;
  endfunction

  // True while the held line's write has been committed and waits for its release
  function automatic bit b_held_pending();
    if (!image.b_hold) return 1'b0;
    foreach (b_pending[i]) if (b_pending[i].addr[39:6] == image.b_hold_line) return 1'b1;
    return 1'b0;
  endfunction

  // The held response goes out in its release cycle at the earliest
  function automatic bit b_held(input dram_req req);
    return image.b_hold && req.addr[39:6] == image.b_hold_line &&
        i_cycle + 1 < image.b_release_cycle;
  endfunction

  // Oldest request of its ID that is due, picked at random when reordering
  function automatic int pick(ref dram_req queue[$], input bit reads);
    int eligible[$];
    bit seen[logic [ID_W-1:0]];
    if (reads) foreach (r_active[i]) seen[r_active[i].id] = 1'b1;
    foreach (queue[i]) begin
      if (!seen.exists(queue[i].id)) begin
        seen[queue[i].id] = 1'b1;
        if (queue[i].ready_cycle <= i_cycle && (reads || !b_held(queue[i]))) eligible.push_back(i);
      end
    end
    if (eligible.size() == 0) return -1;
    if ($urandom_range(99) < reorder_pct) return eligible[$urandom_range(eligible.size()-1)];
    return eligible[0];
  endfunction

  function automatic longint burst_bytes(input logic [7:0] len, input logic [2:0] size);
    return (longint'(len) + 1) << size;
  endfunction

  // Address channels
  initial begin
    o_arready = 1'b0;
    o_awready = 1'b0;
    o_wready  = 1'b0;
    o_rvalid  = 1'b0;
    o_bvalid  = 1'b0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_arready <= 1'b0;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      rd_pending.delete();
      aw_pending.delete();
      b_pending.delete();
      w_beats.delete();
      read_ids.delete();
      write_ids.delete();
      write_lines.delete();
      outstanding = 0;
    end else begin
      if (i_arvalid && o_arready) begin
        automatic dram_req req = new();
        channel_check("read", i_araddr);
        if (read_ids.exists(i_arid)) begin
          errors++;
          if (errors <= REPORT_LIMIT)
            $error("downstream read ID %h reused while outstanding", i_arid);
        end
        read_ids[i_arid] = 1'b1;
        req.id = i_arid;
        req.addr = i_araddr;
        req.len = i_arlen;
        req.size = i_arsize;
        req.burst = i_arburst;
        req.resp = image.take_error(1'b0, i_araddr, req.resp_later);
        // Count the latency from the AR handshake to the first valid beat
        req.ready_cycle = i_cycle + read_delay() - 1;
        if (image.extra_delay.exists(i_araddr[39:6])) begin
          req.ready_cycle += longint'(image.extra_delay[i_araddr[39:6]]);
        end
        rd_pending.push_back(req);
        count(1'b0, i_araddr, burst_bytes(i_arlen, i_arsize));
        outstanding++;
        last_progress = i_cycle;
      end
      if (i_awvalid && o_awready) begin
        automatic dram_req req = new();
        channel_check("write", i_awaddr);
        if (write_ids.exists(i_awid)) begin
          errors++;
          if (errors <= REPORT_LIMIT)
            $error("downstream write ID %h reused while outstanding", i_awid);
        end
        if (write_lines.exists(i_awaddr[39:6])) begin
          errors++;
          if (errors <= REPORT_LIMIT)
            $error("two downstream writes to line %h outstanding", i_awaddr);
        end
        write_ids[i_awid] = 1'b1;
        write_lines[i_awaddr[39:6]] = 1'b1;
        req.id = i_awid;
        req.addr = i_awaddr;
        req.len = i_awlen;
        req.size = i_awsize;
        req.burst = i_awburst;
        req.resp = image.take_error(1'b1, i_awaddr, req.resp_later);
        aw_pending.push_back(req);
        count(1'b1, i_awaddr, burst_bytes(i_awlen, i_awsize));
        outstanding++;
        last_progress = i_cycle;
      end
      if (i_wvalid && o_wready) begin
        w_beat_t beat;
        beat.data = i_wdata;
        beat.strb = i_wstrb;
        beat.last = i_wlast;
        w_beats.push_back(beat);
        last_progress = i_cycle;
      end

      // Commit writes whose data has all arrived
      while (aw_pending.size() > 0 && w_beats.size() > int'(aw_pending[0].len)) begin
        dram_req req;
        req = aw_pending.pop_front();
        for (int n = 0; n <= int'(req.len); n++) begin
          w_beat_t beat;
          logic [39:0] addr;
          line_data_t data;
          beat = w_beats.pop_front();
          if (beat.last !== (n == int'(req.len))) begin
            errors++;
            if (errors <= REPORT_LIMIT)
              $error("downstream write %h beat %0d: WLAST %b", req.addr, n, beat.last);
          end
          addr = beat_addr(req.addr, req.len, req.size, req.burst, n);
          if (req.resp == 2'b00) begin
            data = image.peek(addr);
            for (int b = 0; b < BEAT_BYTES; b++) begin
              if (beat.strb[b]) data[256*addr[5]+8*b+:8] = beat.data[8*b+:8];
            end
            image.poke(addr, data);
          end
        end
        req.ready_cycle = i_cycle + write_delay();
        image.write_commit_cycle[req.addr[39:6]] = i_cycle;
        if (image.extra_write_delay.exists(req.addr[39:6])) begin
          req.ready_cycle += longint'(image.extra_write_delay[req.addr[39:6]]);
        end
        b_pending.push_back(req);
      end

      o_arready <= $urandom_range(99) >= ready_gap_pct;
      o_awready <= $urandom_range(99) >= ready_gap_pct;
      o_wready  <= $urandom_range(99) >= ready_gap_pct;
    end
  end

  // Read data, one beat a cycle at most, bursts interleaved when asked
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rvalid <= 1'b0;
      r_active.delete();
      rate_history.delete();
    end else begin
      if (o_rvalid && i_rready) begin
        image.last_beat_cycle[rdata_addr[39:6]] = i_cycle;
        rate_record();
        last_progress = i_cycle;
        o_rvalid <= 1'b0;
        r_active[r_select].beat++;
        if (o_rlast) begin
          read_ids.delete(r_active[r_select].id);
          r_active.delete(r_select);
          outstanding--;
        end
      end
      if (!(o_rvalid && !i_rready)) begin
        int index;
        index = pick(rd_pending, 1'b1);
        if (index >= 0 && (r_active.size() == 0 || $urandom_range(99) < interleave_pct)) begin
          r_active.push_back(rd_pending[index]);
          rd_pending.delete(index);
        end
        if (r_active.size() > 0 && $urandom_range(99) >= valid_gap_pct && rate_allows()) begin
          logic [39:0] addr;
          line_data_t data;
          dram_req req;
          r_select = $urandom_range(99) < interleave_pct ? $urandom_range(r_active.size() - 1) : 0;
          req = r_active[r_select];
          addr = beat_addr(req.addr, req.len, req.size, req.burst, req.beat);
          data = image.peek(addr);
          o_rvalid <= 1'b1;
          o_rid <= req.id;
          o_rdata <= data[256*addr[5]+:256];
          o_rresp <= req.beat == 0 ? req.resp : req.resp_later;
          o_rlast <= (req.beat == int'(req.len));
          rdata_addr <= addr;
        end
      end
    end
  end

  // Write responses
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bvalid <= 1'b0;
    end else begin
      if (o_bvalid && i_bready) begin
        write_ids.delete(o_bid);
        write_lines.delete(b_addr[39:6]);
        image.write_b_cycle[b_addr[39:6]] = i_cycle;
        for (int i = 0; i < 2; i++) begin
          if (b_addr >= image.watch_lo[i] && b_addr < image.watch_hi[i]) begin
            image.watch_last_b[i] = i_cycle;
          end
        end
        o_bvalid <= 1'b0;
        last_progress = i_cycle;
        outstanding--;
      end
      if (!(o_bvalid && !i_bready) && $urandom_range(99) >= valid_gap_pct) begin
        int index;
        index = pick(b_pending, 1'b0);
        if (index >= 0) begin
          o_bvalid <= 1'b1;
          o_bid <= b_pending[index].id;
          o_bresp <= b_pending[index].resp;
          b_addr <= b_pending[index].addr;
          b_pending.delete(index);
        end
      end
    end
  end

endmodule
