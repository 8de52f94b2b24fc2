// Complex multiplier with operand copies

module lsbf_cmul_copies #(
    parameter A_W    = 16,
    parameter B_W    = 18,
    parameter STAGES = 3,
    parameter SAVED  = 0
) (
    input  wire             clk,
    input  wire [  A_W-1:0] a_re,
    input  wire [  A_W-1:0] a_im,
    input  wire [  B_W-1:0] b_re,
    input  wire [  B_W-1:0] b_im,
    output wire [A_W+B_W:0] p_re,
    output wire [A_W+B_W:0] p_im
);

  // Register a copy of a and the Booth digits of b for each real product, so
  // that a sample or a setting drives the select lines of one product only.
  // STAGES counts from a and b, which are taken in the same cycle.
  localparam OUT_W = A_W + B_W + 1;

  wire [4*OUT_W-1:0] re_parts;
  wire [4*OUT_W-1:0] im_parts;

  lsbf_cmul_parts #(
      .A_W     (A_W),
      .B_W     (B_W),
      .A_COPIES(1),
      .SAVED   (SAVED)
  ) u_parts (
      .clk     (clk),
      .a_re    (a_re),
      .a_im    (a_im),
      .b_re    (b_re),
      .b_im    (b_im),
      .re_parts(re_parts),
      .im_parts(im_parts)
  );

  wire [OUT_W-1:0] rr_hi_ext = re_parts[0+:OUT_W];
  wire [OUT_W-1:0] rr_lo_ext = re_parts[OUT_W+:OUT_W];
  wire [OUT_W-1:0] ii_hi_ext = re_parts[2*OUT_W+:OUT_W];
  wire [OUT_W-1:0] ii_lo_ext = re_parts[3*OUT_W+:OUT_W];
  wire [OUT_W-1:0] ri_hi_ext = im_parts[0+:OUT_W];
  wire [OUT_W-1:0] ri_lo_ext = im_parts[OUT_W+:OUT_W];
  wire [OUT_W-1:0] ir_hi_ext = im_parts[2*OUT_W+:OUT_W];
  wire [OUT_W-1:0] ir_lo_ext = im_parts[3*OUT_W+:OUT_W];
  reg  [OUT_W-1:0] re_reg;
  reg  [OUT_W-1:0] im_reg;

  // Combine into real and imaginary parts
  always @(posedge clk) begin
    re_reg <= rr_hi_ext + rr_lo_ext - ii_hi_ext - ii_lo_ext;
    im_reg <= ri_hi_ext + ri_lo_ext + ir_hi_ext + ir_lo_ext;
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
