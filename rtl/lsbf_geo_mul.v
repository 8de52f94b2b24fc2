// Pipelined signed multiplier of the geometry predictor

module lsbf_geo_mul #(
    parameter A_W   = 34,
    parameter B_W   = 34,
    parameter TAG_W = 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    input  wire [  TAG_W-1:0] in_tag,
    input  wire [    A_W-1:0] in_a,
    input  wire [    B_W-1:0] in_b,
    output wire               out_valid,
    output wire [  TAG_W-1:0] out_tag,
    output wire [A_W+B_W-1:0] out_product
);

  // Operands are cut into three parts of PART_W bits, the top one signed and
  // the others unsigned, so each of the nine partial products is at most 13
  // by 13 bits. The partial products are compressed in carry-save form and
  // the carries propagate in two halves over the last two stages.
  localparam PART_W = 12;
  localparam N_PART = 3;
  localparam FULL_W = N_PART * PART_W;
  localparam PROD_W = 2 * FULL_W;
  localparam PP_W = 2 * PART_W + 1;
  localparam LOW_W = FULL_W;
  localparam HIGH_W = PROD_W - LOW_W;
  localparam LATENCY = 4;

  wire signed [FULL_W-1:0] a_wide = {{(FULL_W - A_W) {in_a[A_W-1]}}, in_a};
  wire signed [FULL_W-1:0] b_wide = {{(FULL_W - B_W) {in_b[B_W-1]}}, in_b};

  genvar row;
  genvar col;

  wire [PROD_W*N_PART*N_PART-1:0] aligned;

  // Register a copy of both parts for each partial product
  // Each copy feeds one multiplier only, which keeps the fan-out of every
  // operand register low, so the copies are kept apart from their twins.
  generate
    for (row = 0; row < N_PART; row = row + 1) begin : g_row
      for (col = 0; col < N_PART; col = col + 1) begin : g_col
        localparam A_TOP = (row == N_PART - 1);
        localparam B_TOP = (col == N_PART - 1);

        (* keep *)reg signed [PART_W:0] a_part_reg;
        (* keep *)reg signed [PART_W:0] b_part_reg;
        reg signed [PP_W-1:0] part_prod_reg;

        always @(posedge clk) begin
          a_part_reg <= {A_TOP ? a_wide[row*PART_W+PART_W-1] : 1'b0, a_wide[row*PART_W+:PART_W]};
          b_part_reg <= {B_TOP ? b_wide[col*PART_W+PART_W-1] : 1'b0, b_wide[col*PART_W+:PART_W]};
        end

        // Form the partial product
        always @(posedge clk) begin
          part_prod_reg <= a_part_reg * b_part_reg;
        end

        assign aligned[(row*N_PART+col)*PROD_W+:PROD_W] = {
          {(PROD_W - PP_W) {part_prod_reg[PP_W-1]}}, part_prod_reg
        } << ((row + col) * PART_W);
      end
    end
  endgenerate

  // Compress the nine partial products to two in four carry-save levels
  wire [PROD_W*6-1:0] level1;
  wire [PROD_W*4-1:0] level2;
  wire [PROD_W*3-1:0] level3;
  wire [PROD_W*2-1:0] level4;

  function [2*PROD_W-1:0] compress;
    input [PROD_W-1:0] x;
    input [PROD_W-1:0] y;
    input [PROD_W-1:0] z;
    reg [PROD_W-2:0] major;
    begin
      major = (x[PROD_W-2:0] & y[PROD_W-2:0]) | (x[PROD_W-2:0] & z[PROD_W-2:0]) |
          (y[PROD_W-2:0] & z[PROD_W-2:0]);
      compress = {major, 1'b0, x ^ y ^ z};
    end
  endfunction

  generate
    for (row = 0; row < 3; row = row + 1) begin : g_level1
      assign level1[row*2*PROD_W+:2*PROD_W] = compress(
          aligned[(row*3)*PROD_W+:PROD_W],
          aligned[(row*3+1)*PROD_W+:PROD_W],
          aligned[(row*3+2)*PROD_W+:PROD_W]
      );
    end
  endgenerate

  assign level2[0+:2*PROD_W] = compress(
      level1[0+:PROD_W], level1[PROD_W+:PROD_W], level1[2*PROD_W+:PROD_W]
  );
  assign level2[2*PROD_W+:2*PROD_W] = compress(
      level1[3*PROD_W+:PROD_W], level1[4*PROD_W+:PROD_W], level1[5*PROD_W+:PROD_W]
  );
  assign level3[0+:2*PROD_W] = compress(
      level2[0+:PROD_W], level2[PROD_W+:PROD_W], level2[2*PROD_W+:PROD_W]
  );
  assign level3[2*PROD_W+:PROD_W] = level2[3*PROD_W+:PROD_W];
  assign level4 = compress(level3[0+:PROD_W], level3[PROD_W+:PROD_W], level3[2*PROD_W+:PROD_W]);

  // Propagate the lower half and hold the upper half in carry-save form
  wire [LOW_W:0] low_sum = {1'b0, level4[0+:LOW_W]} + {1'b0, level4[PROD_W+:LOW_W]};

  reg [LOW_W-1:0] low_reg;
  reg low_carry_reg;
  reg [HIGH_W-1:0] high_sum_reg;
  reg [HIGH_W-1:0] high_carry_reg;

  always @(posedge clk) begin
    low_reg        <= low_sum[LOW_W-1:0];
    low_carry_reg  <= low_sum[LOW_W];
    high_sum_reg   <= level4[LOW_W+:HIGH_W];
    high_carry_reg <= level4[PROD_W+LOW_W+:HIGH_W];
  end

  // Propagate the upper half
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROD_W-1:0] product_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    product_reg <= {
      high_sum_reg + high_carry_reg + {{(HIGH_W - 1) {1'b0}}, low_carry_reg}, low_reg
    };
  end

  // Carry valid and tag beside the data
  reg [LATENCY-1:0] valid_reg;
  reg [TAG_W-1:0] tag_reg[0:LATENCY-1];
  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    tag_reg[0] <= in_tag;
    for (i = 1; i < LATENCY; i = i + 1) tag_reg[i] <= tag_reg[i-1];
  end

  assign out_valid   = valid_reg[LATENCY-1];
  assign out_tag     = tag_reg[LATENCY-1];
  assign out_product = product_reg[A_W+B_W-1:0];

endmodule
