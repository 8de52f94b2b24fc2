// Scaling by a reciprocal

module lsbf_solver_scale #(
    parameter VW     = 66,
    parameter MANT_W = 24,
    parameter TAG_W  = 8
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_rst,

    input wire                    in_valid,
    input wire                    in_float,
    input wire        [TAG_W-1:0] in_tag,
    input wire signed [   VW-1:0] in_re,
    input wire signed [   VW-1:0] in_im,
    input wire        [ MANT_W:0] in_scalar,
    input wire signed [      7:0] in_offset,

    output wire              out_valid,
    output wire [ TAG_W-1:0] out_tag,
    output wire [MANT_W-1:0] out_re,
    output wire [MANT_W-1:0] out_im,
    output wire [       7:0] out_exp,
    output wire              out_fault
);

  // The value is v = (in_re + j in_im) * in_scalar * 2^in_offset. In fixed
  // mode the result is round(v) on MANT_W-bit parts with out_exp 0; in float
  // mode it is a mantissa whose larger part lies from 2^20 to 2^22 and
  // out_exp, so that v = out * 2^out_exp. out_fault flags a fixed result that
  // does not fit, or a float exponent beyond 8 bits.

  localparam PROD_W = 2 * MANT_W + 3;
  localparam signed [7:0] ZERO_EXP = -8'sd100;

  `include "lsbf_lead.vh"

  function [VW-1:0] magnitude;
    input [VW-1:0] value;
    begin
      magnitude = value ^ {VW{value[VW-1]}};
    end
  endfunction

  function [PROD_W-1:0] product_magnitude;
    input [PROD_W-1:0] value;
    begin
      product_magnitude = value ^ {PROD_W{value[PROD_W-1]}};
    end
  endfunction

  // Stage 1: leading one of the larger part
  reg                    s3_valid;
  reg                    s3_float;
  reg        [TAG_W-1:0] s3_tag;
  reg signed [   VW-1:0] s3_re;
  reg signed [   VW-1:0] s3_im;
  reg        [ MANT_W:0] s3_scalar;
  reg signed [      7:0] s3_offset;
  reg        [      6:0] s3_lead;
  reg                    s3_zero;

  always @(posedge clk) begin
    s3_float  <= in_float;
    s3_tag    <= in_tag;
    s3_re     <= in_re;
    s3_im     <= in_im;
    s3_scalar <= in_scalar;
    s3_offset <= in_offset;
    s3_lead   <= lead128({{(128 - VW) {1'b0}}, magnitude(in_re) | magnitude(in_im)});
    s3_zero   <= in_re == {VW{1'b0}} && in_im == {VW{1'b0}};
  end

  // Stage 2: normalize to a leading one at bit 23
  wire signed [      7:0] s3_norm_shift = $signed({1'b0, s3_lead}) - 8'sd23;
  wire        [      6:0] s3_down = s3_norm_shift[6:0];
  wire        [      6:0] s3_up = -s3_norm_shift[6:0];
  // The shift leaves at most 25 significant bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [   VW-1:0] s3_re_norm = s3_norm_shift[7] ? s3_re <<< s3_up : s3_re >>> s3_down;
  wire signed [   VW-1:0] s3_im_norm = s3_norm_shift[7] ? s3_im <<< s3_up : s3_im >>> s3_down;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                     s4_valid;
  reg                     s4_float;
  reg                     s4_zero;
  reg         [TAG_W-1:0] s4_tag;
  reg signed  [ MANT_W:0] s4_re;
  reg signed  [ MANT_W:0] s4_im;
  reg         [ MANT_W:0] s4_scalar;
  reg signed  [      8:0] s4_scale;

  always @(posedge clk) begin
    s4_float  <= s3_float;
    s4_zero   <= s3_zero;
    s4_tag    <= s3_tag;
    s4_re     <= s3_re_norm[MANT_W:0];
    s4_im     <= s3_im_norm[MANT_W:0];
    s4_scalar <= s3_scalar;
    s4_scale  <= $signed({s3_offset[7], s3_offset}) + $signed({s3_norm_shift[7], s3_norm_shift});
  end

  // Stage 3: multiply
  reg                     s5_valid;
  reg                     s5_float;
  reg                     s5_zero;
  reg        [ TAG_W-1:0] s5_tag;
  reg signed [PROD_W-1:0] s5_re;
  reg signed [PROD_W-1:0] s5_im;
  reg signed [       8:0] s5_scale;

  always @(posedge clk) begin
    s5_float <= s4_float;
    s5_zero  <= s4_zero;
    s5_tag   <= s4_tag;
    s5_re    <= s4_re * $signed({1'b0, s4_scalar});
    s5_im    <= s4_im * $signed({1'b0, s4_scalar});
    s5_scale <= s4_scale;
  end

  // Stage 4: choose the right shift, fixed by the scale or float by the product
  reg s5b_valid;
  reg s5b_float;
  reg s5b_zero;
  reg [TAG_W-1:0] s5b_tag;
  reg signed [PROD_W-1:0] s5b_re;
  reg signed [PROD_W-1:0] s5b_im;
  reg signed [8:0] s5b_right;
  reg signed [8:0] s5b_exp;

  wire [6:0] product_lead = lead128(
      {{(128 - PROD_W) {1'b0}}, product_magnitude(s5_re) | product_magnitude(s5_im)}
  );
  wire signed [8:0] float_right = $signed({2'b00, product_lead}) - 9'sd21;

  always @(posedge clk) begin
    s5b_float <= s5_float;
    s5b_zero  <= s5_zero;
    s5b_tag   <= s5_tag;
    s5b_re    <= s5_re;
    s5b_im    <= s5_im;
    if (s5_float) begin
      s5b_right <= float_right;
      s5b_exp   <= float_right + s5_scale;
    end else begin
      s5b_right <= -s5_scale;
      s5b_exp   <= 9'sd0;
    end
  end

  // Stage 5: shift, keeping one bit to round with
  reg                     s6_valid;
  reg        [ TAG_W-1:0] s6_tag;
  reg signed [PROD_W-1:0] s6_re;
  reg signed [PROD_W-1:0] s6_im;
  reg                     s6_overflow;
  reg signed [       7:0] s6_exp;

  always @(posedge clk) begin
    s6_tag <= s5b_tag;
    if (s5b_float && s5b_zero) begin
      s6_re       <= {PROD_W{1'b0}};
      s6_im       <= {PROD_W{1'b0}};
      s6_overflow <= 1'b0;
      s6_exp      <= ZERO_EXP;
    end else if (s5b_right < 9'sd1) begin
      s6_re       <= {PROD_W{1'b0}};
      s6_im       <= {PROD_W{1'b0}};
      s6_overflow <= s5b_re != 0 || s5b_im != 0;
      s6_exp      <= 8'sd0;
    end else begin
      s6_re       <= s5b_re >>> (s5b_right - 9'sd1);
      s6_im       <= s5b_im >>> (s5b_right - 9'sd1);
      s6_overflow <= s5b_exp > 9'sd63 || s5b_exp < -9'sd90;
      s6_exp      <= s5b_exp[7:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      s3_valid  <= 1'b0;
      s4_valid  <= 1'b0;
      s5_valid  <= 1'b0;
      s5b_valid <= 1'b0;
      s6_valid  <= 1'b0;
    end else begin
      s3_valid  <= in_valid;
      s4_valid  <= s3_valid;
      s5_valid  <= s4_valid;
      s5b_valid <= s5_valid;
      s6_valid  <= s5b_valid;
    end
  end

  // Round and check the range
  wire signed [PROD_W-1:0] re_round = (s6_re + 1) >>> 1;
  wire signed [PROD_W-1:0] im_round = (s6_im + 1) >>> 1;
  wire re_fits = re_round[PROD_W-1:MANT_W-1] == {(PROD_W - MANT_W + 1) {re_round[MANT_W-1]}};
  wire im_fits = im_round[PROD_W-1:MANT_W-1] == {(PROD_W - MANT_W + 1) {im_round[MANT_W-1]}};

  assign out_valid = s6_valid;
  assign out_tag   = s6_tag;
  assign out_re    = re_round[MANT_W-1:0];
  assign out_im    = im_round[MANT_W-1:0];
  assign out_exp   = s6_exp;
  assign out_fault = s6_overflow || !re_fits || !im_fits;

endmodule
