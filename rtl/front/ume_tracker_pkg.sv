// Tracker tags and helpers

package ume_tracker_pkg;
  import ume_pkg::*;

  // A tag is {write, index}, and work on the old line of a partial write
  // carries a flag above the write index
  localparam int unsigned IDX_FIELD_W = TRK_TAG_W - 1;
  localparam int unsigned OLD_BIT = TRK_TAG_W - 2;

  typedef logic [TRK_TAG_W-1:0] tag_t;

  function automatic tag_t make_tag(input logic is_write, input logic [IDX_FIELD_W-1:0] index);
    return {is_write, index};
  endfunction

  function automatic tag_t make_wr_tag(input logic old, input logic [OLD_BIT-1:0] index);
    return {1'b1, old, index};
  endfunction

  // AES results are GCM big-endian, buffers keep line byte order
  function automatic block_t block_to_lanes(input block_t block);
    block_t lanes;
    for (int b = 0; b < 16; b++) begin
      lanes[8*b+:8] = block[127-8*b-:8];
    end
    return lanes;
  endfunction

endpackage
