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

  // Operands are split into a signed upper and an unsigned lower half of
  // HALF_W bits, so each partial product is at most 18 by 18 bits.
  localparam HALF_W = 17;
  localparam FULL_W = 2 * HALF_W;
  localparam PROD_W = 2 * FULL_W;
  localparam PART_W = 2 * HALF_W + 2;
  localparam LATENCY = 3;

  wire signed [ FULL_W-1:0] a_wide = {{(FULL_W - A_W) {in_a[A_W-1]}}, in_a};
  wire signed [ FULL_W-1:0] b_wide = {{(FULL_W - B_W) {in_b[B_W-1]}}, in_b};

  wire signed [ HALF_W-1:0] a_high = a_wide[FULL_W-1:HALF_W];
  wire signed [   HALF_W:0] a_low = {1'b0, a_wide[HALF_W-1:0]};
  wire signed [ HALF_W-1:0] b_high = b_wide[FULL_W-1:HALF_W];
  wire signed [   HALF_W:0] b_low = {1'b0, b_wide[HALF_W-1:0]};

  reg signed  [ PART_W-1:0] high_high_reg;
  reg signed  [ PART_W-1:0] high_low_reg;
  reg signed  [ PART_W-1:0] low_high_reg;
  reg signed  [ PART_W-1:0] low_low_reg;
  reg signed  [ PROD_W-1:0] lower_sum_reg;
  reg signed  [ PROD_W-1:0] upper_sum_reg;
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [ PROD_W-1:0] product_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg         [LATENCY-1:0] valid_reg;
  reg         [  TAG_W-1:0] tag_reg                                         [0:LATENCY-1];
  integer                   i;

  // Form the partial products
  always @(posedge clk) begin
    high_high_reg <= a_high * b_high;
    high_low_reg  <= a_high * b_low;
    low_high_reg  <= a_low * b_high;
    low_low_reg   <= a_low * b_low;
  end

  // Add the cross terms to either end
  wire signed [PROD_W-1:0] high_high_wide = {
    {(PROD_W - PART_W) {high_high_reg[PART_W-1]}}, high_high_reg
  };
  wire signed [PROD_W-1:0] high_low_wide = {
    {(PROD_W - PART_W) {high_low_reg[PART_W-1]}}, high_low_reg
  };
  wire signed [PROD_W-1:0] low_high_wide = {
    {(PROD_W - PART_W) {low_high_reg[PART_W-1]}}, low_high_reg
  };
  wire signed [PROD_W-1:0] low_low_wide = {
    {(PROD_W - PART_W) {low_low_reg[PART_W-1]}}, low_low_reg
  };

  always @(posedge clk) begin
    lower_sum_reg <= low_low_wide + (high_low_wide <<< HALF_W);
    upper_sum_reg <= low_high_wide + (high_high_wide <<< HALF_W);
  end

  // Sum the halves
  always @(posedge clk) begin
    product_reg <= lower_sum_reg + (upper_sum_reg <<< HALF_W);
  end

  // Carry valid and tag beside the data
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
