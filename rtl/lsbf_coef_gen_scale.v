// Coefficient scaling and bank energy

`include "lsbf_defs.vh"

module lsbf_coef_gen_scale #(
    parameter V_W = 26
) (
    input  wire                                clk,
    input  wire                                clear,
    input  wire        [              V_W-1:0] v_re,
    input  wire        [              V_W-1:0] v_im,
    input  wire        [     `LSBF_LTAP_W-1:0] tap_re,
    input  wire        [     `LSBF_LTAP_W-1:0] tap_im,
    input  wire                                peak_en,
    input  wire                                write_en,
    input  wire                                first_tap,
    input  wire                                elem_done,
    output wire        [     `LSBF_COEF_W-1:0] coef_re,
    output wire        [     `LSBF_COEF_W-1:0] coef_im,
    output wire signed [                  7:0] norm,
    output wire                                norm_zero,
    output wire        [2*`LSBF_COEF_W+12-1:0] energy
);

  localparam COEF_W = `LSBF_COEF_W;
  localparam LTAP_W = `LSBF_LTAP_W;
  localparam PROD_W = V_W + LTAP_W;
  localparam LOD_W = 48;
  localparam SCALED_W = COEF_W + 2;
  localparam DC_W = COEF_W + 3;
  localparam SQ_W = 2 * DC_W;
  localparam ENERGY_W = SQ_W + 6;
  localparam signed [SCALED_W-1:0] COEF_MAX = 131071;
  localparam signed [SCALED_W-1:0] COEF_MIN = -131071;

  // Index of the leading one
  function [6:0] leading_one;
    input [LOD_W-1:0] x;
    integer i;
    begin
      leading_one = 7'd0;
      for (i = 0; i < LOD_W; i = i + 1) begin
        if (x[i]) leading_one = i[6:0];
      end
    end
  endfunction

  // Multiply the rotated weight by the tap
  wire [PROD_W-1:0] prod_re;
  wire [PROD_W-1:0] prod_im;

  lsbf_coef_gen_mul #(
      .A_W(V_W),
      .B_W(LTAP_W)
  ) u_tap_re (
      .clk(clk),
      .a(v_re),
      .b(tap_re),
      .b_copy(tap_re),
      .p(prod_re)
  );

  lsbf_coef_gen_mul #(
      .A_W(V_W),
      .B_W(LTAP_W)
  ) u_tap_im (
      .clk(clk),
      .a(v_im),
      .b(tap_im),
      .b_copy(tap_im),
      .p(prod_im)
  );

  // Find the largest part in the peak pass
  reg [PROD_W-1:0] peak_reg;
  reg signed [7:0] norm_reg;
  reg norm_zero_reg;
  wire [LOD_W-1:0] peak_wide = {{(LOD_W - PROD_W) {1'b0}}, peak_reg};
  wire [PROD_W-1:0] peak_re_abs = prod_re ^ {PROD_W{prod_re[PROD_W-1]}};
  wire [PROD_W-1:0] peak_im_abs = prod_im ^ {PROD_W{prod_im[PROD_W-1]}};

  always @(posedge clk) begin
    if (clear) begin
      peak_reg <= {PROD_W{1'b0}};
    end else if (peak_en) begin
      peak_reg <= peak_reg | peak_re_abs | peak_im_abs;
    end
    norm_reg <= $signed({1'b0, leading_one(peak_wide)}) - 8'sd16;
    norm_zero_reg <= peak_reg == {PROD_W{1'b0}};
  end

  // Scale to the coefficient range with one spare bit, then round
  // The normalization bounds every result to the low SCALED_W bits
  wire [7:0] right_cut = norm_reg - 8'sd1;
  wire [7:0] left_cut = 8'sd1 - norm_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] right_re = $signed(prod_re) >>> right_cut;
  wire [PROD_W-1:0] right_im = $signed(prod_im) >>> right_cut;
  wire [PROD_W-1:0] left_re = prod_re << left_cut;
  wire [PROD_W-1:0] left_im = prod_im << left_cut;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SCALED_W-1:0] scaled_re_reg;
  reg [SCALED_W-1:0] scaled_im_reg;

  always @(posedge clk) begin
    if (!write_en) begin
      scaled_re_reg <= scaled_re_reg;
      scaled_im_reg <= scaled_im_reg;
    end else if (norm_zero_reg) begin
      scaled_re_reg <= {SCALED_W{1'b0}};
      scaled_im_reg <= {SCALED_W{1'b0}};
    end else if (norm_reg > 8'sd0) begin
      scaled_re_reg <= right_re[SCALED_W-1:0];
      scaled_im_reg <= right_im[SCALED_W-1:0];
    end else begin
      scaled_re_reg <= left_re[SCALED_W-1:0];
      scaled_im_reg <= left_im[SCALED_W-1:0];
    end
  end

  // Round and saturate symmetrically
  wire signed [SCALED_W-1:0] round_re = ($signed(scaled_re_reg) + 1) >>> 1;
  wire signed [SCALED_W-1:0] round_im = ($signed(scaled_im_reg) + 1) >>> 1;
  reg [COEF_W-1:0] coef_re_reg;
  reg [COEF_W-1:0] coef_im_reg;

  always @(posedge clk) begin
    if (round_re > COEF_MAX) coef_re_reg <= COEF_MAX[COEF_W-1:0];
    else if (round_re < COEF_MIN) coef_re_reg <= COEF_MIN[COEF_W-1:0];
    else coef_re_reg <= round_re[COEF_W-1:0];
    if (round_im > COEF_MAX) coef_im_reg <= COEF_MAX[COEF_W-1:0];
    else if (round_im < COEF_MIN) coef_im_reg <= COEF_MIN[COEF_W-1:0];
    else coef_im_reg <= round_im[COEF_W-1:0];
  end

  // Sum each element's taps and its energy
  reg  [DC_W-1:0] dc_re_reg;
  reg  [DC_W-1:0] dc_im_reg;
  wire [DC_W-1:0] coef_re_wide = {{(DC_W - COEF_W) {coef_re_reg[COEF_W-1]}}, coef_re_reg};
  wire [DC_W-1:0] coef_im_wide = {{(DC_W - COEF_W) {coef_im_reg[COEF_W-1]}}, coef_im_reg};

  always @(posedge clk) begin
    if (first_tap) begin
      dc_re_reg <= coef_re_wide;
      dc_im_reg <= coef_im_wide;
    end else begin
      dc_re_reg <= dc_re_reg + coef_re_wide;
      dc_im_reg <= dc_im_reg + coef_im_wide;
    end
  end

  wire [SQ_W-1:0] square_re;
  wire [SQ_W-1:0] square_im;
  reg [ENERGY_W-1:0] energy_reg;

  lsbf_coef_gen_mul #(
      .A_W(DC_W),
      .B_W(DC_W)
  ) u_square_re (
      .clk(clk),
      .a(dc_re_reg),
      .b(dc_re_reg),
      .b_copy(dc_re_reg),
      .p(square_re)
  );

  lsbf_coef_gen_mul #(
      .A_W(DC_W),
      .B_W(DC_W)
  ) u_square_im (
      .clk(clk),
      .a(dc_im_reg),
      .b(dc_im_reg),
      .b_copy(dc_im_reg),
      .p(square_im)
  );

  // Add both squares to the energy in carry-save form, then propagate in
  // halves, the upper half picked by the carry of the lower one. Both upper
  // sums are kept apart, so synthesis cannot fold them into one carry chain.
  localparam ENERGY_LOW_W = ENERGY_W / 2;
  localparam ENERGY_HIGH_W = ENERGY_W - ENERGY_LOW_W;

  wire [ENERGY_W-1:0] square_re_wide = {{(ENERGY_W - SQ_W) {1'b0}}, square_re};
  wire [ENERGY_W-1:0] square_im_wide = {{(ENERGY_W - SQ_W) {1'b0}}, square_im};
  wire [ENERGY_W-1:0] energy_csa_sum = energy_reg ^ square_re_wide ^ square_im_wide;
  wire [ENERGY_W-2:0] energy_csa_major = (energy_reg[ENERGY_W-2:0] & square_re_wide[ENERGY_W-2:0]) |
      (energy_reg[ENERGY_W-2:0] & square_im_wide[ENERGY_W-2:0]) |
      (square_re_wide[ENERGY_W-2:0] & square_im_wide[ENERGY_W-2:0]);
  wire [ENERGY_W-1:0] energy_csa_carry = {energy_csa_major, 1'b0};
  wire [ENERGY_LOW_W:0] energy_low = {1'b0, energy_csa_sum[ENERGY_LOW_W-1:0]} +
      {1'b0, energy_csa_carry[ENERGY_LOW_W-1:0]};
  (* keep *) wire [ENERGY_HIGH_W-1:0] energy_high = energy_csa_sum[ENERGY_W-1:ENERGY_LOW_W] +
      energy_csa_carry[ENERGY_W-1:ENERGY_LOW_W];
  (* keep *) wire [ENERGY_HIGH_W-1:0] energy_high_up = energy_csa_sum[ENERGY_W-1:ENERGY_LOW_W] +
      energy_csa_carry[ENERGY_W-1:ENERGY_LOW_W] + 1'b1;

  always @(posedge clk) begin
    if (clear) begin
      energy_reg <= {ENERGY_W{1'b0}};
    end else if (elem_done) begin
      energy_reg <= {
        energy_low[ENERGY_LOW_W] ? energy_high_up : energy_high, energy_low[ENERGY_LOW_W-1:0]
      };
    end
  end

  assign coef_re = coef_re_reg;
  assign coef_im = coef_im_reg;
  assign norm = norm_reg;
  assign norm_zero = norm_zero_reg;
  assign energy = energy_reg;

endmodule
