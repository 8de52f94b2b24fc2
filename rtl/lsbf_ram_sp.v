// Single-port RAM wrapper

module lsbf_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam BITS = DEPTH * WIDTH;
  localparam FLOP_LIMIT = 4096;

  // Macro kinds: 0 64x256, 1 128x64, 2 256x32, 3 256x128, 4 2048x39
  localparam KIND = DEPTH <= 64 ? 0 : DEPTH <= 128 ? 1 : DEPTH <= 256 ? (WIDTH <= 32 ? 2 : 3) : 4;
  localparam MACRO_DEPTH = KIND == 0 ? 64 : KIND == 1 ? 128 : KIND == 4 ? 2048 : 256;
  localparam MACRO_WIDTH = KIND == 0 ? 256 : KIND == 1 ? 64 : KIND == 2 ? 32 : KIND == 3 ? 128 : 39;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam PAD_W = COLS * MACRO_WIDTH;

  genvar r;
  genvar c;

  generate
    if (BITS <= FLOP_LIMIT) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Write or read one word
      always @(posedge clk) begin
        if (en) begin
          if (we) mem[addr] <= wdata;
          else rdata_reg <= mem[addr];
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macro
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [PAD_W-1:0] macro_wdata;
      wire [PAD_W-1:0] row_rdata[0:ROWS-1];
      wire [ROW_W-1:0] row_index;

      // Split the address into macro row and word
      if (ROWS > 1) begin : g_rows
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign row_index  = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row_index  = {ROW_W{1'b0}};
      end

      // Pad the word to whole macros
      if (PAD_W > WIDTH) begin : g_pad
        assign macro_wdata = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_exact
        assign macro_wdata = wdata;
      end

      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire select = en && row_index == r[ROW_W-1:0];

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_wdata = macro_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rdata;

          if (KIND == 0) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == 1) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == 2) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == 3) begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end

          assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        end
      end

      if (ROWS > 1) begin : g_row_mux
        reg [ROW_W-1:0] row_index_reg;

        // Remember the row of the last read
        always @(posedge clk) begin
          if (en && !we) row_index_reg <= row_index;
        end

        assign rdata = row_rdata[row_index_reg][WIDTH-1:0];
      end else begin : g_row_one
        assign rdata = row_rdata[0][WIDTH-1:0];
      end
    end
  endgenerate

endmodule
