// One-read one-write RAM wrapper

module lsbf_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam BITS = DEPTH * WIDTH;
  localparam FLOP_LIMIT = 4096;

  // Macro kinds: 0 32x46, 1 64x64, 2 128x64
  localparam KIND = DEPTH <= 32 ? 0 : DEPTH <= 64 ? 1 : 2;
  localparam MACRO_DEPTH = KIND == 0 ? 32 : KIND == 1 ? 64 : 128;
  localparam MACRO_WIDTH = KIND == 0 ? 46 : 64;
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
      reg [WIDTH-1:0] rd_data_reg;

      // Write one word, read the old contents of another or the same
      always @(posedge clk) begin
        if (wr_en) mem[wr_addr] <= wr_data;
        if (rd_en) rd_data_reg <= mem[rd_addr];
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macro
      wire [MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [MACRO_ADDR_W-1:0] macro_rd_addr;
      wire [PAD_W-1:0] macro_wr_data;
      wire [PAD_W-1:0] row_rd_data[0:ROWS-1];
      wire [ROW_W-1:0] wr_row;
      wire [ROW_W-1:0] rd_row;

      // Split the addresses into macro row and word
      if (ROWS > 1) begin : g_rows
        assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
        assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
        assign wr_row        = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign rd_row        = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_row        = {ROW_W{1'b0}};
        assign rd_row        = {ROW_W{1'b0}};
      end

      // Pad the word to whole macros
      if (PAD_W > WIDTH) begin : g_pad
        assign macro_wr_data = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_exact
        assign macro_wr_data = wr_data;
      end

      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire wr_select = wr_en && wr_row == r[ROW_W-1:0];
        wire rd_select = rd_en && rd_row == r[ROW_W-1:0];

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_wr_data = macro_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rd_data;

          if (KIND == 0) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (wr_select),
                .waddr_in (macro_wr_addr),
                .wdata_in (tile_wr_data),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (rd_select),
                .raddr_in (macro_rd_addr),
                .rdata_out(tile_rd_data)
            );
          end else if (KIND == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (wr_select),
                .waddr_in (macro_wr_addr),
                .wdata_in (tile_wr_data),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (rd_select),
                .raddr_in (macro_rd_addr),
                .rdata_out(tile_rd_data)
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (wr_select),
                .waddr_in (macro_wr_addr),
                .wdata_in (tile_wr_data),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (rd_select),
                .raddr_in (macro_rd_addr),
                .rdata_out(tile_rd_data)
            );
          end

          assign row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd_data;
        end
      end

      if (ROWS > 1) begin : g_row_mux
        reg [ROW_W-1:0] rd_row_reg;

        // Remember the row of the last read
        always @(posedge clk) begin
          if (rd_en) rd_row_reg <= rd_row;
        end

        assign rd_data = row_rd_data[rd_row_reg][WIDTH-1:0];
      end else begin : g_row_one
        assign rd_data = row_rd_data[0][WIDTH-1:0];
      end
    end
  endgenerate

endmodule
