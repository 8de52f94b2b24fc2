// Pipelined complex multiplier

module lsbf_cmul #(
    parameter A_W    = 16,
    parameter B_W    = 18,
    parameter STAGES = 2
) (
    input  wire                 clk,
    input  wire [      A_W-1:0] a_re,
    input  wire [      A_W-1:0] a_im,
    input  wire [      B_W-1:0] b_re,
    input  wire [      B_W-1:0] b_im,
    output wire [A_W+B_W:0]     p_re,
    output wire [A_W+B_W:0]     p_im
);

  localparam PROD_W = A_W + B_W;
  localparam OUT_W = A_W + B_W + 1;

  reg signed [PROD_W-1:0] rr_reg;
  reg signed [PROD_W-1:0] ii_reg;
  reg signed [PROD_W-1:0] ri_reg;
  reg signed [PROD_W-1:0] ir_reg;
  reg signed [ OUT_W-1:0] re_reg;
  reg signed [ OUT_W-1:0] im_reg;

  // Form the four partial products
  always @(posedge clk) begin
    rr_reg <= $signed(a_re) * $signed(b_re);
    ii_reg <= $signed(a_im) * $signed(b_im);
    ri_reg <= $signed(a_re) * $signed(b_im);
    ir_reg <= $signed(a_im) * $signed(b_re);
  end

  // Combine into real and imaginary parts
  always @(posedge clk) begin
    re_reg <= {rr_reg[PROD_W-1], rr_reg} - {ii_reg[PROD_W-1], ii_reg};
    im_reg <= {ri_reg[PROD_W-1], ri_reg} + {ir_reg[PROD_W-1], ir_reg};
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
