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
