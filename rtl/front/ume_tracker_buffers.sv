// Tracker line and pad buffers

module ume_tracker_buffers
  import ume_pkg::*;
#(
    parameter int unsigned READ_ENTRIES = RD_ENTRIES,
    parameter int unsigned WRITE_ENTRIES = WR_ENTRIES,
    localparam int unsigned RD_IDX_W = $clog2(READ_ENTRIES),
    localparam int unsigned WR_IDX_W = $clog2(WRITE_ENTRIES)
) (
    input logic i_clk,

    // Read line buffer, one bank per beat
    input  logic                 i_rbuf_we,
    input  logic                 i_rbuf_beat,
    input  logic  [RD_IDX_W-1:0] i_rbuf_widx,
    input  logic  [  DATA_W-1:0] i_rbuf_wdata,
    input  logic                 i_rbuf2_we,
    input  logic                 i_rbuf2_beat,
    input  logic  [RD_IDX_W-1:0] i_rbuf2_widx,
    input  logic  [  DATA_W-1:0] i_rbuf2_wdata,
    input  logic                 i_rbuf_re,
    input  logic  [RD_IDX_W-1:0] i_rbuf_ridx,
    output line_t                o_rbuf_rdata,

    // Read pad buffer, one bank per block, read with the line buffer
    input  logic  [BLOCKS_PER_LINE-1:0]               i_rpad_we,
    input  logic  [BLOCKS_PER_LINE-1:0][RD_IDX_W-1:0] i_rpad_widx,
    input  logic  [BLOCKS_PER_LINE-1:0][ BLOCK_W-1:0] i_rpad_wdata,
    input  logic                                      i_rpad_re,
    output line_t                                     o_rpad_rdata,

    // Write line buffer and write pad buffer, read together
    input  logic                                      i_wbuf_we,
    input  logic  [       WR_IDX_W-1:0]               i_wbuf_widx,
    input  line_t                                     i_wbuf_wdata,
    input  logic  [BLOCKS_PER_LINE-1:0]               i_wpad_we,
    input  logic  [BLOCKS_PER_LINE-1:0][WR_IDX_W-1:0] i_wpad_widx,
    input  logic  [BLOCKS_PER_LINE-1:0][ BLOCK_W-1:0] i_wpad_wdata,
    input  logic                                      i_wbuf_re,
    input  logic  [       WR_IDX_W-1:0]               i_wbuf_ridx,
    output line_t                                     o_wbuf_rdata,
    output line_t                                     o_wpad_rdata,

    // Old line and old pads of partial writes
    input  logic                                      i_obuf_we,
    input  logic                                      i_obuf_beat,
    input  logic  [       WR_IDX_W-1:0]               i_obuf_widx,
    input  logic  [         DATA_W-1:0]               i_obuf_wdata,
    input  logic                                      i_obuf_re,
    input  logic  [       WR_IDX_W-1:0]               i_obuf_ridx,
    output line_t                                     o_obuf_rdata,
    input  logic  [BLOCKS_PER_LINE-1:0]               i_opad_we,
    input  logic  [BLOCKS_PER_LINE-1:0][WR_IDX_W-1:0] i_opad_widx,
    input  logic  [BLOCKS_PER_LINE-1:0][ BLOCK_W-1:0] i_opad_wdata,
    input  logic                                      i_opad_re,
    output line_t                                     o_opad_rdata
);

  logic [RD_IDX_W-1:0] rpad_ridx;

  assign rpad_ridx = i_rbuf_ridx;

  // Read line buffer, each bank written from either beat port
  for (genvar beat = 0; beat < BEATS_PER_LINE; beat++) begin : g_rbuf
    logic second;

    assign second = i_rbuf2_we && (i_rbuf2_beat == 1'(beat));

    ume_ram_1r1w #(
        .DEPTH(READ_ENTRIES),
        .WIDTH(DATA_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_we   ((i_rbuf_we && (i_rbuf_beat == 1'(beat))) || second),
        .i_waddr(second ? i_rbuf2_widx : i_rbuf_widx),
        .i_wdata(second ? i_rbuf2_wdata : i_rbuf_wdata),
        .i_re   (i_rbuf_re),
        .i_raddr(i_rbuf_ridx),
        .o_rdata(o_rbuf_rdata[beat*DATA_W+:DATA_W])
    );
  end

  // Pad buffers, kept in line byte order
  for (genvar block = 0; block < BLOCKS_PER_LINE; block++) begin : g_pad
    ume_ram_1r1w #(
        .DEPTH(READ_ENTRIES),
        .WIDTH(BLOCK_W)
    ) u_rpad (
        .i_clk  (i_clk),
        .i_we   (i_rpad_we[block]),
        .i_waddr(i_rpad_widx[block]),
        .i_wdata(i_rpad_wdata[block]),
        .i_re   (i_rpad_re),
        .i_raddr(rpad_ridx),
        .o_rdata(o_rpad_rdata[block*BLOCK_W+:BLOCK_W])
    );

    ume_ram_1r1w #(
        .DEPTH(WRITE_ENTRIES),
        .WIDTH(BLOCK_W)
    ) u_wpad (
        .i_clk  (i_clk),
        .i_we   (i_wpad_we[block]),
        .i_waddr(i_wpad_widx[block]),
        .i_wdata(i_wpad_wdata[block]),
        .i_re   (i_wbuf_re),
        .i_raddr(i_wbuf_ridx),
        .o_rdata(o_wpad_rdata[block*BLOCK_W+:BLOCK_W])
    );
  end

  // Write line buffer
  for (genvar beat = 0; beat < BEATS_PER_LINE; beat++) begin : g_wbuf
    ume_ram_1r1w #(
        .DEPTH(WRITE_ENTRIES),
        .WIDTH(DATA_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_we   (i_wbuf_we),
        .i_waddr(i_wbuf_widx),
        .i_wdata(i_wbuf_wdata[beat*DATA_W+:DATA_W]),
        .i_re   (i_wbuf_re),
        .i_raddr(i_wbuf_ridx),
        .o_rdata(o_wbuf_rdata[beat*DATA_W+:DATA_W])
    );
  end

  // Old line buffer
  for (genvar beat = 0; beat < BEATS_PER_LINE; beat++) begin : g_obuf
    ume_ram_1r1w #(
        .DEPTH(WRITE_ENTRIES),
        .WIDTH(DATA_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_we   (i_obuf_we && (i_obuf_beat == 1'(beat))),
        .i_waddr(i_obuf_widx),
        .i_wdata(i_obuf_wdata),
        .i_re   (i_obuf_re),
        .i_raddr(i_obuf_ridx),
        .o_rdata(o_obuf_rdata[beat*DATA_W+:DATA_W])
    );
  end

  // Old pad buffer, read with the write line buffer
  for (genvar block = 0; block < BLOCKS_PER_LINE; block++) begin : g_opad
    ume_ram_1r1w #(
        .DEPTH(WRITE_ENTRIES),
        .WIDTH(BLOCK_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_we   (i_opad_we[block]),
        .i_waddr(i_opad_widx[block]),
        .i_wdata(i_opad_wdata[block]),
        .i_re   (i_opad_re),
        .i_raddr(i_wbuf_ridx),
        .o_rdata(o_opad_rdata[block*BLOCK_W+:BLOCK_W])
    );
  end

endmodule
