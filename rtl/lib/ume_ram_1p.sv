// One-port RAM wrapper

module ume_ram_1p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned FLOP_LIMIT = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_LIMIT;
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : 256;
  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (USE_MACRO) begin : g_macro
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [ROW_W-1:0] row_sel;
    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [MACRO_ADDR_W-1:0] word_addr;

    // Split the address into macro row and word
    if (ROWS > 1) begin : g_rows
      assign row_sel = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign row_sel = '0;
    end

    // Widen a short address to the macro's word address
    assign word_addr = MACRO_ADDR_W'(i_addr);
    assign wdata_wide = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wdata};

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;
      assign row_en = i_en && (row_sel == ROW_W'(row));
      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO_DEPTH == 64) begin : g_64
          fakeram7_64x256 u_macro (
              .clk   (i_clk),
              .ce_in (row_en),
              .we_in (i_we),
              .addr_in(word_addr),
              .wd_in (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256
          fakeram7_256x256 u_macro (
              .clk   (i_clk),
              .ce_in (row_en),
              .we_in (i_we),
              .addr_in(word_addr),
              .wd_in (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Remember the row for the output mux
    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] row_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          row_r <= row_sel;
        end
      end

      assign o_rdata = row_rdata[row_r][WIDTH-1:0];
    end else begin : g_no_mux
      assign o_rdata = row_rdata[0][WIDTH-1:0];
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
