// Upstream AXI4 master and response checker

module tb_axi_master
  import ume_tb_top_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input longint i_cycle,

    output logic        o_awvalid,
    input  logic        i_awready,
    output logic [ 5:0] o_awid,
    output logic [39:0] o_awaddr,
    output logic [ 7:0] o_awlen,
    output logic [ 2:0] o_awsize,
    output logic [ 1:0] o_awburst,
    output logic        o_awlock,
    output logic [ 5:0] o_awuser,

    output logic         o_wvalid,
    input  logic         i_wready,
    output logic [255:0] o_wdata,
    output logic [ 31:0] o_wstrb,
    output logic         o_wlast,

    input  logic       i_bvalid,
    output logic       o_bready,
    input  logic [5:0] i_bid,
    input  logic [1:0] i_bresp,

    output logic        o_arvalid,
    input  logic        i_arready,
    output logic [ 5:0] o_arid,
    output logic [39:0] o_araddr,
    output logic [ 7:0] o_arlen,
    output logic [ 2:0] o_arsize,
    output logic [ 1:0] o_arburst,
    output logic        o_arlock,
    output logic [ 5:0] o_aruser,

    input  logic         i_rvalid,
    output logic         o_rready,
    input  logic [  5:0] i_rid,
    input  logic [255:0] i_rdata,
    input  logic [  1:0] i_rresp,
    input  logic         i_rlast
);

  localparam int unsigned IDS = 64;
  localparam int unsigned REPORT_LIMIT = 20;

  // Backpressure and pacing, in percent
  int unsigned valid_gap_pct = 10;
  int unsigned ready_gap_pct = 25;

  int unsigned errors = 0;
  int unsigned issued = 0;
  int unsigned completed = 0;
  int unsigned outstanding = 0;
  int unsigned unaccepted = 0;
  int unsigned reads_open = 0;
  longint w_hold_until = 0;
  longint last_progress = 0;
  longint read_beats = 0;
  longint first_read_beat = -1;
  longint last_read_beat = -1;
  int unsigned lock_race_okay = 0;
  int unsigned lock_race_failed = 0;

  // Bursts kept for the ordering and write-latency reports
  bit history_on = 1'b0;
  axi_txn history[$];
  longint done_cycle[int unsigned];
  longint w_last_cycle[int unsigned];
  axi_txn r_open;

  axi_txn ar_queue[$];
  axi_txn aw_queue[$];
  axi_txn w_queue[$];
  axi_txn rd_expect[IDS][$];
  axi_txn wr_expect[IDS][$];
  axi_txn ar_current;
  axi_txn aw_current;
  axi_txn w_current;
  int unsigned w_beat;

  // Queue one burst, which is answered in order with others of its ID
  function automatic void send(axi_txn txn);
    txn.number = issued;
    txn.issue_cycle = i_cycle;
    issued++;
    outstanding++;
    unaccepted++;
    if (history_on) history.push_back(txn);
    if (txn.write) begin
      aw_queue.push_back(txn);
      w_queue.push_back(txn);
    end else begin
      ar_queue.push_back(txn);
      reads_open++;
    end
  endfunction

  // Drop everything in flight, as a reset does
  function automatic void flush();
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    for (int i = 0; i < IDS; i++) begin
      rd_expect[i].delete();
      wr_expect[i].delete();
    end
    ar_current = null;
    aw_current = null;
    w_current = null;
    r_open = null;
    w_beat = 0;
    outstanding = 0;
    unaccepted = 0;
    reads_open = 0;
  endfunction

  // Check that every burst of the fast ID finished before the first answer to the slow ID, or
  // only print how far it got where the order is free
  function automatic int unsigned overtake_report(input logic [5:0] slow, input logic [5:0] fast,
                                                  input bit required);
    longint slow_first = -1;
    longint slow_accept = -1;
    longint fast_last = -1;
    longint wait_sum = 0;
    longint wait_max = 0;
    int unsigned fast_count = 0;
    int unsigned late = 0;

    // Find the first answer to the slow ID
    foreach (history[i]) begin
      axi_txn txn;
      longint answer;
      txn = history[i];
      if (txn.id != slow || !txn.done) continue;
      answer = txn.write ? done_cycle[txn.number] : txn.first_cycle;
      if (slow_first < 0 || answer < slow_first) begin
        slow_first  = answer;
        slow_accept = txn.accept_cycle;
      end
    end

    // Measure the fast ID against it
    foreach (history[i]) begin
      axi_txn txn;
      longint answer;
      txn = history[i];
      if (txn.id != fast || !txn.done) continue;
      answer = txn.write ? done_cycle[txn.number] : txn.first_cycle;
      fast_count++;
      wait_sum += answer - txn.accept_cycle;
      if (answer - txn.accept_cycle > wait_max) wait_max = answer - txn.accept_cycle;
      if (done_cycle[txn.number] > fast_last) fast_last = done_cycle[txn.number];
      if (slow_first >= 0 && done_cycle[txn.number] > slow_first) late++;
    end
    if (slow_first < 0 || fast_count == 0) begin
      $error("overtake: no finished bursts of ID %0d or ID %0d to compare", slow, fast);
      return 1;
    end
    $display(
        "[%0d] overtake: ID %0d answered %0d cycles after its address, ID %0d finished %0d bursts by cycle %0d",
        i_cycle, slow, slow_first - slow_accept, fast, fast_count, fast_last);
    $display("[%0d] overtake: ID %0d waited %0d cycles on average and %0d at most for its answers",
             i_cycle, fast, wait_sum / fast_count, wait_max);
    if (late != 0 && !required) begin
      $display("[%0d] overtake: %0d of %0d bursts of ID %0d finished after the first answer to ID %0d",
               i_cycle, late, fast_count, fast, slow);
      return 0;
    end
    if (late != 0) begin
      $error("overtake: %0d bursts of ID %0d finished after the first answer to ID %0d at cycle %0d",
             late, fast, slow, slow_first);
      return 1;
    end
    $display("[%0d] overtake: ID %0d finished %0d cycles ahead of the first answer to ID %0d",
             i_cycle, fast, slow_first - fast_last, slow);
    return 0;
  endfunction

  // Count the bursts of the given read and write IDs that are not answered yet
  function automatic int unsigned open_bursts(input logic [IDS-1:0] read_ids,
                                              input logic [IDS-1:0] write_ids);
    int unsigned count = 0;
    foreach (ar_queue[i]) count += read_ids[ar_queue[i].id];
    foreach (aw_queue[i]) count += write_ids[aw_queue[i].id];
    for (int i = 0; i < IDS; i++) begin
      if (read_ids[i]) count += rd_expect[i].size();
      if (write_ids[i]) count += wr_expect[i].size();
    end
    return count;
  endfunction

  // True once every queued W burst has been sent
  function automatic bit w_drained();
    return w_queue.size() == 0 && w_current == null;
  endfunction

  function automatic bit gap(input int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // Take SLVERR for a burst that the lock may end, and count the expected answers of such bursts
  function automatic bit lock_failed(input axi_txn txn, input logic [1:0] resp);
    if (!txn.lock_race) return 1'b0;
    if (resp === 2'b10) return 1'b1;
    lock_race_okay++;
    return 1'b0;
  endfunction

  // Present a burst only once its planned cycle has been set and reached
  function automatic bit due(input axi_txn txn);
    return !txn.deferred && txn.not_before <= i_cycle;
  endfunction

  initial begin
    o_arvalid = 1'b0;
    o_awvalid = 1'b0;
    o_wvalid  = 1'b0;
    o_rready  = 1'b0;
    o_bready  = 1'b0;
  end

  // Read address
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_arvalid <= 1'b0;
    end else begin
      if (o_arvalid && i_arready) begin
        ar_current.accepted = 1'b1;
        unaccepted--;
        ar_current.accept_cycle = i_cycle;
        last_progress = i_cycle;
        ar_current = null;
        o_arvalid <= 1'b0;
      end
      if (ar_current == null && ar_queue.size() > 0 && due(ar_queue[0]) &&
          !gap(valid_gap_pct)) begin
        ar_current = ar_queue.pop_front();
        rd_expect[ar_current.id].push_back(ar_current);
        o_arvalid <= 1'b1;
        o_arid <= ar_current.id;
        o_araddr <= ar_current.addr;
        o_arlen <= ar_current.len;
        o_arsize <= ar_current.size;
        o_arburst <= ar_current.burst;
        o_arlock <= ar_current.lock;
        o_aruser <= ar_current.user;
      end
    end
  end

  // Write address
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_awvalid <= 1'b0;
    end else begin
      if (o_awvalid && i_awready) begin
        aw_current.accepted = 1'b1;
        unaccepted--;
        aw_current.accept_cycle = i_cycle;
        last_progress = i_cycle;
        aw_current = null;
        o_awvalid <= 1'b0;
      end
      if (aw_current == null && aw_queue.size() > 0 && due(aw_queue[0]) &&
          !gap(valid_gap_pct)) begin
        aw_current = aw_queue.pop_front();
        wr_expect[aw_current.id].push_back(aw_current);
        o_awvalid <= 1'b1;
        o_awid <= aw_current.id;
        o_awaddr <= aw_current.addr;
        o_awlen <= aw_current.len;
        o_awsize <= aw_current.size;
        o_awburst <= aw_current.burst;
        o_awlock <= aw_current.lock;
        o_awuser <= aw_current.user;
      end
    end
  end

  // Write data in address order, possibly ahead of its address
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wvalid <= 1'b0;
    end else begin
      if (o_wvalid && i_wready) begin
        last_progress = i_cycle;
        o_wvalid <= 1'b0;
        if (o_wlast) begin
          w_last_cycle[w_current.number] = i_cycle;
          w_current = null;
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (w_current == null && w_queue.size() > 0 && i_cycle >= w_hold_until) begin
        w_current = w_queue.pop_front();
        w_beat = 0;
      end
      if (w_current != null && !(o_wvalid && !i_wready) && !gap(valid_gap_pct)) begin
        o_wvalid <= 1'b1;
        o_wdata  <= w_current.data[w_beat];
        o_wstrb  <= w_current.lanes[w_beat];
        o_wlast  <= (w_beat == int'(w_current.len));
      end
    end
  end

  // Read data against the oldest burst of its ID
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rready <= 1'b0;
    end else begin
      if (o_rready && i_rvalid) begin
        axi_txn txn;
        last_progress = i_cycle;
        if (rd_expect[i_rid].size() == 0) begin
          errors++;
          if (errors <= REPORT_LIMIT) $error("R beat for ID %0d with no read outstanding", i_rid);
        end else begin
          int unsigned beat;
          beat_t mask;
          txn  = rd_expect[i_rid][0];
          beat = txn.beats_seen;

          // Check that no other burst's beats come between this burst's
          if (r_open != null && r_open != txn) begin
            errors++;
            if (errors <= REPORT_LIMIT)
              $error(
                  "R beat of ID %0d inside read %0d of ID %0d, which has %0d of %0d beats",
                  i_rid,
                  r_open.number,
                  r_open.id,
                  r_open.beats_seen,
                  int'(r_open.len) + 1
              );
          end
          r_open = txn;
          mask = lanes_to_bits(txn.lanes[beat]);
          if (beat == 0) txn.first_cycle = i_cycle;

          // An AR accepted before the racing AW returns the old data
          if (beat == 0 && txn.race_write != null) begin
            if (!txn.race_write.accepted || txn.race_write.accept_cycle > txn.accept_cycle) begin
              txn.data = txn.old_data;
              txn.resp = txn.old_resp;
            end
          end
          txn.seen_resp = i_rresp;
          if (lock_failed(txn, i_rresp) && i_rdata === '0) begin
            lock_race_failed++;
          end else if ((i_rdata & mask) !== (txn.data[beat] & mask) ||
                       i_rresp !== txn.resp[beat]) begin
            txn.mismatch = 1'b1;
            errors++;
            if (errors <= REPORT_LIMIT)
              $error(
                  "read %0d ID %0d addr %h beat %0d: resp %0d data %h, expected resp %0d data %h lanes %h",
                  txn.number,
                  i_rid,
                  txn.addr,
                  beat,
                  i_rresp,
                  i_rdata & mask,
                  txn.resp[beat],
                  txn.data[beat] & mask,
                  txn.lanes[beat]
              );
          end
          if (i_rlast !== (beat == int'(txn.len))) begin
            errors++;
            if (errors <= REPORT_LIMIT)
              $error("read %0d ID %0d beat %0d: RLAST %b", txn.number, i_rid, beat, i_rlast);
          end
          txn.beats_seen++;
          read_beats++;
          if (first_read_beat < 0) first_read_beat = i_cycle;
          last_read_beat = i_cycle;
          if (beat == int'(txn.len)) begin
            void'(rd_expect[i_rid].pop_front());
            txn.done = 1'b1;
            done_cycle[txn.number] = i_cycle;
            r_open = null;
            reads_open--;
            completed++;
            outstanding--;
          end
        end
      end
      o_rready <= !gap(ready_gap_pct);
    end
  end

  // Write responses
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bready <= 1'b0;
    end else begin
      if (o_bready && i_bvalid) begin
        axi_txn txn;
        last_progress = i_cycle;
        if (wr_expect[i_bid].size() == 0) begin
          errors++;
          if (errors <= REPORT_LIMIT) $error("B for ID %0d with no write outstanding", i_bid);
        end else begin
          txn = wr_expect[i_bid].pop_front();
          if (!txn.accepted || w_queue.size() > 0 && w_queue[0] == txn || w_current == txn) begin
            errors++;
            if (errors <= REPORT_LIMIT)
              $error(
                  "write %0d ID %0d answered before its address and data were sent",
                  txn.number,
                  i_bid
              );
          end
          txn.seen_resp = i_bresp;
          if (lock_failed(txn, i_bresp)) begin
            lock_race_failed++;
          end else if (i_bresp !== txn.resp[0]) begin
            txn.mismatch = 1'b1;
            errors++;
            if (errors <= REPORT_LIMIT)
              $error(
                  "write %0d ID %0d addr %h: BRESP %0d, expected %0d",
                  txn.number,
                  i_bid,
                  txn.addr,
                  i_bresp,
                  txn.resp[0]
              );
          end
          txn.done = 1'b1;
          done_cycle[txn.number] = i_cycle;
          completed++;
          outstanding--;
        end
      end
      o_bready <= !gap(ready_gap_pct);
    end
  end

endmodule
