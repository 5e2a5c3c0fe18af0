// Top-level testbench types

package ume_tb_top_pkg;

  typedef logic [255:0] beat_t;
  typedef logic [31:0] lanes_t;
  typedef logic [511:0] line_data_t;

  localparam int unsigned BEAT_BYTES = 32;

  // One upstream burst with its write data or expected read data
  class axi_txn;
    int unsigned number;
    bit write;
    logic [5:0] id;
    logic [39:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [5:0] user;
    logic lock;
    beat_t data[$];
    lanes_t lanes[$];
    logic [1:0] resp[$];
    bit accepted;
    bit done;
    // Read of a line that a write races: before its AW the old data is expected
    axi_txn race_write;
    beat_t old_data[$];
    logic [1:0] old_resp[$];
    int unsigned beats_seen;
    longint issue_cycle;
    longint accept_cycle;
    longint first_cycle;
    // Burst held back until a cycle set at run time, for acceptance at a planned offset
    bit deferred;
    int race_offset;
    longint not_before;
    logic [1:0] seen_resp;
    bit mismatch;
    // Burst in flight when the engine may lock: each line may instead end with SLVERR
    bit lock_race;
  endclass

  // Background and stream data, one 32-bit word per aligned address
  function automatic logic [31:0] pattern_word(input logic [39:0] addr, input logic [31:0] seed);
    logic [31:0] index;
    index = addr[33:2];
    return index * 32'h9E37_79B1 + seed;
  endfunction

  function automatic beat_t pattern_beat(input logic [39:0] addr, input logic [31:0] seed);
    beat_t beat;
    logic [39:0] base;
    base = {addr[39:5], 5'd0};
    for (int w = 0; w < 8; w++) beat[32*w+:32] = pattern_word(base + 40'(4 * w), seed);
    return beat;
  endfunction

  function automatic line_data_t pattern_line(input logic [39:0] addr, input logic [31:0] seed);
    logic [39:0] base;
    base = {addr[39:6], 6'd0};
    return {pattern_beat(base + 40'd32, seed), pattern_beat(base, seed)};
  endfunction

  function automatic beat_t lanes_to_bits(input lanes_t lanes);
    beat_t bits;
    for (int b = 0; b < BEAT_BYTES; b++) bits[8*b+:8] = {8{lanes[b]}};
    return bits;
  endfunction

  // Channel of a line under a captured strap setting, granule codes 0 to 2
  function automatic bit channel_of(input logic [39:0] addr, input bit two,
                                    input logic [1:0] granule);
    int unsigned shift;
    if (!two) return 1'b0;
    shift = 7 + int'(granule);
    return addr[shift] ^ addr[shift+8] ^ addr[shift+16];
  endfunction

  // Strap granule as captured, with the reserved code read as 256 B
  function automatic logic [1:0] captured_granule(input logic [1:0] strap);
    return strap == 2'd3 ? 2'd1 : strap;
  endfunction

  // Error injected into the next reads or writes of one line
  class dram_error_rule;
    bit write;
    logic [33:0] line;
    logic [1:0] resp;
    logic [1:0] resp_later;
    int unsigned count;
  endclass

  // Memory image and address-based settings shared by the DRAM models of both channels
  class dram_image;
    typedef logic [33:0] line_index_t;

    line_data_t mem[line_index_t];
    line_data_t snapshots[string];

    // Timing of the last access of each line, on whichever channel holds it
    longint last_beat_cycle[line_index_t];
    longint write_commit_cycle[line_index_t];
    longint write_b_cycle[line_index_t];

    // Delays and errors by line
    int unsigned extra_delay[line_index_t];
    int unsigned extra_write_delay[line_index_t];
    dram_error_rule rules[$];

    // One line whose write response is held until a release cycle
    bit b_hold = 1'b0;
    line_index_t b_hold_line;
    longint b_release_cycle = 0;

    // Metadata region and watched ranges
    logic [39:0] meta_lo = '0;
    logic [39:0] meta_hi = '0;
    logic [39:0] watch_lo[2] = '{'0, '0};
    logic [39:0] watch_hi[2] = '{'0, '0};
    longint watch_reads[2] = '{0, 0};
    longint watch_writes[2] = '{0, 0};
    longint watch_last_b[2] = '{-1, -1};
    longint watch_refetches[2] = '{0, 0};

    function line_data_t peek(input logic [39:0] addr);
      if (mem.exists(addr[39:6])) return mem[addr[39:6]];
      return pattern_line(addr, '0);
    endfunction

    function void poke(input logic [39:0] addr, input line_data_t data);
      mem[addr[39:6]] = data;
    endfunction

    function void snapshot(input string name, input logic [39:0] addr);
      snapshots[name] = peek(addr);
    endfunction

    function bit restore(input string name, input logic [39:0] addr);
      if (!snapshots.exists(name)) return 1'b0;
      poke(addr, snapshots[name]);
      return 1'b1;
    endfunction

    function void flip(input logic [39:0] addr, input int unsigned bit_index);
      line_data_t data;
      data = peek(addr);
      data[bit_index] = ~data[bit_index];
      poke(addr, data);
    endfunction

    function void add_error(input bit write, input logic [39:0] addr, input logic [1:0] resp,
                            input int unsigned count);
      dram_error_rule rule = new();
      rule.write = write;
      rule.line = addr[39:6];
      rule.resp = resp;
      rule.resp_later = resp;
      rule.count = count;
      rules.push_back(rule);
    endfunction

    // Read error with one code for beat 0 and another for every later beat
    function void add_read_error(input logic [39:0] addr, input logic [1:0] first,
                                 input logic [1:0] later, input int unsigned count);
      add_error(1'b0, addr, first, count);
      rules[$].resp_later = later;
    endfunction

    // Take the next error of a line, with the code of the later beats in resp_later
    function logic [1:0] take_error(input bit write, input logic [39:0] addr,
                                    output logic [1:0] resp_later);
      foreach (rules[i]) begin
        if (rules[i].write == write && rules[i].line == addr[39:6] && rules[i].count > 0) begin
          rules[i].count--;
          resp_later = rules[i].resp_later;
          return rules[i].resp;
        end
      end
      resp_later = 2'b00;
      return 2'b00;
    endfunction
  endclass

  // Address of beat n of a burst
  function automatic logic [39:0] beat_addr(input logic [39:0] start, input logic [7:0] len,
                                            input logic [2:0] size, input logic [1:0] burst,
                                            input int unsigned n);
    logic [39:0] bytes;
    logic [39:0] aligned;
    logic [39:0] total;
    logic [39:0] lower;
    bytes   = 40'd1 << size;
    aligned = start & ~(bytes - 1);
    if (burst == 2'b00) return start;
    if (n == 0) return start;
    if (burst == 2'b10) begin
      total = bytes * (40'(len) + 1);
      lower = start & ~(total - 1);
      return lower + ((aligned - lower + 40'(n) * bytes) & (total - 1));
    end
    return aligned + 40'(n) * bytes;
  endfunction

endpackage
