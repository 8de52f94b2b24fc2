// Complex multiplier with operand copies

module lsbf_cmul_copies #(
    parameter A_W    = 16,
    parameter B_W    = 18,
    parameter STAGES = 3
) (
    input  wire             clk,
    input  wire [  A_W-1:0] a_re,
    input  wire [  A_W-1:0] a_im,
    input  wire [  B_W-1:0] b_re,
    input  wire [  B_W-1:0] b_im,
    output wire [A_W+B_W:0] p_re,
    output wire [A_W+B_W:0] p_im
);

  // Split b into a signed upper and an unsigned lower half, as lsbf_cmul does
  localparam LO_W = B_W / 2;
  localparam HI_W = B_W - LO_W;
  localparam LO_PROD_W = A_W + LO_W + 1;
  localparam HI_PROD_W = A_W + HI_W;
  localparam OUT_W = A_W + B_W + 1;

  // Real products, bit 1 naming the imaginary part of a and bit 0 that of b
  localparam RR = 0;
  localparam RI = 1;
  localparam IR = 2;
  localparam II = 3;
  localparam N_PRODUCT = 4;

  wire [N_PRODUCT*OUT_W-1:0] hi_ext;
  wire [N_PRODUCT*OUT_W-1:0] lo_ext;

  genvar product;
  generate
    for (product = 0; product < N_PRODUCT; product = product + 1) begin : g_product
      // Keep each copy, so that synthesis does not merge them back into one
      // register that drives the recoders of two products.
      (* keep *) reg [A_W-1:0] a_reg;
      (* keep *) reg [B_W-1:0] b_reg;
      reg [HI_PROD_W-1:0] hi_reg;
      reg [LO_PROD_W-1:0] lo_reg;

      wire signed [HI_W-1:0] b_hi = b_reg[B_W-1:LO_W];
      wire signed [LO_W:0] b_lo = {1'b0, b_reg[LO_W-1:0]};

      // Copy the operands of this product
      always @(posedge clk) begin
        a_reg <= (product / 2 == 1) ? a_im : a_re;
        b_reg <= (product % 2 == 1) ? b_im : b_re;
      end

      // Form the half-width partial products
      always @(posedge clk) begin
        hi_reg <= $signed(a_reg) * b_hi;
        lo_reg <= $signed(a_reg) * b_lo;
      end

      assign hi_ext[product*OUT_W+:OUT_W] = {
        {(OUT_W - HI_PROD_W - LO_W) {hi_reg[HI_PROD_W-1]}}, hi_reg, {LO_W{1'b0}}
      };
      assign lo_ext[product*OUT_W+:OUT_W] = {{(OUT_W - LO_PROD_W) {lo_reg[LO_PROD_W-1]}}, lo_reg};
    end
  endgenerate

  reg [OUT_W-1:0] re_reg;
  reg [OUT_W-1:0] im_reg;

  // Combine into real and imaginary parts
  always @(posedge clk) begin
    re_reg <= hi_ext[RR*OUT_W+:OUT_W] + lo_ext[RR*OUT_W+:OUT_W] -
        hi_ext[II*OUT_W+:OUT_W] - lo_ext[II*OUT_W+:OUT_W];
    im_reg <= hi_ext[RI*OUT_W+:OUT_W] + lo_ext[RI*OUT_W+:OUT_W] +
        hi_ext[IR*OUT_W+:OUT_W] + lo_ext[IR*OUT_W+:OUT_W];
  end

  // Pad to the requested latency
  lsbf_delay #(
      .WIDTH(2 * OUT_W),
      .DEPTH(STAGES - 3),
      .RESET(0)
  ) u_pad (
      .clk     (clk),
      .rst_n   (1'b1),
      .in_data ({im_reg, re_reg}),
      .out_data({p_im, p_re})
  );

endmodule
