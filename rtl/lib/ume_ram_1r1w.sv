// One-read one-write RAM wrapper

module ume_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned FLOP_LIMIT = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_LIMIT;
  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = 6;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (USE_MACRO) begin : g_macro
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [ROW_W-1:0] wrow;
    logic [ROW_W-1:0] rrow;
    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [MACRO_ADDR_W-1:0] waddr_word;
    logic [MACRO_ADDR_W-1:0] raddr_word;

    // Split addresses into macro row and word
    if (ROWS > 1) begin : g_rows
      assign wrow = i_waddr[ADDR_W-1:MACRO_ADDR_W];
      assign rrow = i_raddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    assign waddr_word = MACRO_ADDR_W'(i_waddr);
    assign raddr_word = MACRO_ADDR_W'(i_raddr);
    assign wdata_wide = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wdata};

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_we;
      logic row_re;
      assign row_we = i_we && (wrow == ROW_W'(row));
      assign row_re = i_re && (rrow == ROW_W'(row));
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_64x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (row_we),
            .waddr_in (waddr_word),
            .wdata_in (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (row_re),
            .raddr_in (raddr_word),
            .rdata_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Remember the row for the output mux
    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] rrow_r;

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          rrow_r <= rrow;
        end
      end

      assign o_rdata = row_rdata[rrow_r][WIDTH-1:0];
    end else begin : g_no_mux
      assign o_rdata = row_rdata[0][WIDTH-1:0];
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
    end

    // Read old data when both ports hit one word
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
