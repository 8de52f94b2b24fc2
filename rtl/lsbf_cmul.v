// Pipelined complex multiplier

module lsbf_cmul #(
    parameter A_W    = 16,
    parameter B_W    = 18,
    parameter STAGES = 2
) (
    input  wire             clk,
    input  wire [  A_W-1:0] a_re,
    input  wire [  A_W-1:0] a_im,
    input  wire [  B_W-1:0] b_re,
    input  wire [  B_W-1:0] b_im,
    output wire [A_W+B_W:0] p_re,
    output wire [A_W+B_W:0] p_im
);

  // The b operand is split into a signed upper and an unsigned lower half, so
  // the first stage holds only half-width products and the second stage adds
  // four terms per output with one carry-propagate add.
  localparam LO_W = B_W / 2;
  localparam HI_W = B_W - LO_W;
  localparam LO_PROD_W = A_W + LO_W + 1;
  localparam HI_PROD_W = A_W + HI_W;
  localparam OUT_W = A_W + B_W + 1;

  wire signed [     HI_W-1:0] b_re_hi = b_re[B_W-1:LO_W];
  wire signed [     HI_W-1:0] b_im_hi = b_im[B_W-1:LO_W];
  wire signed [       LO_W:0] b_re_lo = {1'b0, b_re[LO_W-1:0]};
  wire signed [       LO_W:0] b_im_lo = {1'b0, b_im[LO_W-1:0]};

  reg signed  [HI_PROD_W-1:0] rr_hi_reg;
  reg signed  [LO_PROD_W-1:0] rr_lo_reg;
  reg signed  [HI_PROD_W-1:0] ii_hi_reg;
  reg signed  [LO_PROD_W-1:0] ii_lo_reg;
  reg signed  [HI_PROD_W-1:0] ri_hi_reg;
  reg signed  [LO_PROD_W-1:0] ri_lo_reg;
  reg signed  [HI_PROD_W-1:0] ir_hi_reg;
  reg signed  [LO_PROD_W-1:0] ir_lo_reg;
  reg signed  [    OUT_W-1:0] re_reg;
  reg signed  [    OUT_W-1:0] im_reg;

  // Form the half-width partial products
  always @(posedge clk) begin
    rr_hi_reg <= $signed(a_re) * b_re_hi;
    rr_lo_reg <= $signed(a_re) * b_re_lo;
    ii_hi_reg <= $signed(a_im) * b_im_hi;
    ii_lo_reg <= $signed(a_im) * b_im_lo;
    ri_hi_reg <= $signed(a_re) * b_im_hi;
    ri_lo_reg <= $signed(a_re) * b_im_lo;
    ir_hi_reg <= $signed(a_im) * b_re_hi;
    ir_lo_reg <= $signed(a_im) * b_re_lo;
  end

  // Align the partial products to the output width
  wire signed [OUT_W-1:0] rr_hi_ext = {
    {(OUT_W - HI_PROD_W - LO_W) {rr_hi_reg[HI_PROD_W-1]}}, rr_hi_reg, {LO_W{1'b0}}
  };
  wire signed [OUT_W-1:0] ii_hi_ext = {
    {(OUT_W - HI_PROD_W - LO_W) {ii_hi_reg[HI_PROD_W-1]}}, ii_hi_reg, {LO_W{1'b0}}
  };
  wire signed [OUT_W-1:0] ri_hi_ext = {
    {(OUT_W - HI_PROD_W - LO_W) {ri_hi_reg[HI_PROD_W-1]}}, ri_hi_reg, {LO_W{1'b0}}
  };
  wire signed [OUT_W-1:0] ir_hi_ext = {
    {(OUT_W - HI_PROD_W - LO_W) {ir_hi_reg[HI_PROD_W-1]}}, ir_hi_reg, {LO_W{1'b0}}
  };
  wire signed [OUT_W-1:0] rr_lo_ext = {{(OUT_W - LO_PROD_W) {rr_lo_reg[LO_PROD_W-1]}}, rr_lo_reg};
  wire signed [OUT_W-1:0] ii_lo_ext = {{(OUT_W - LO_PROD_W) {ii_lo_reg[LO_PROD_W-1]}}, ii_lo_reg};
  wire signed [OUT_W-1:0] ri_lo_ext = {{(OUT_W - LO_PROD_W) {ri_lo_reg[LO_PROD_W-1]}}, ri_lo_reg};
  wire signed [OUT_W-1:0] ir_lo_ext = {{(OUT_W - LO_PROD_W) {ir_lo_reg[LO_PROD_W-1]}}, ir_lo_reg};

  // Combine into real and imaginary parts
  always @(posedge clk) begin
    re_reg <= rr_hi_ext + rr_lo_ext - ii_hi_ext - ii_lo_ext;
    im_reg <= ri_hi_ext + ri_lo_ext + ir_hi_ext + ir_lo_ext;
  end

  // Pad to the requested latency
  lsbf_delay #(
      .WIDTH(2 * OUT_W),
      .DEPTH(STAGES - 2),
      .RESET(0)
  ) u_pad (
      .clk     (clk),
      .rst_n   (1'b1),
      .in_data ({im_reg, re_reg}),
      .out_data({p_im, p_re})
  );

endmodule
