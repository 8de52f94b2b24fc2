// Generator channel response and gain

`include "lsbf_defs.vh"

module lsbf_coef_gen_chan #(
    parameter N_ELEM = 16
) (
    input  wire                            clk,
    input  wire                            clear,
    input  wire                            run_steer,
    input  wire                            sum_at_rot,
    input  wire                            sum_at_mul,
    input  wire                            combine,
    input  wire                            measure,
    input  wire                            vec_second,
    input  wire                            arg_take,
    input  wire                            mag_take,
    input  wire                            exp_take,
    input  wire [        `LSBF_MANT_W+1:0] v_re,
    input  wire [        `LSBF_MANT_W+1:0] v_im,
    input  wire [   `LSBF_MANT_CPLX_W-1:0] weight_at_rot,
    input  wire [   `LSBF_MANT_CPLX_W-1:0] channel_at_rot,
    output wire [`LSBF_CORDIC_ANGLE_W-1:0] channel_arg,
    output wire [                     7:0] gain_exp,
    output wire                            qa_zero
);

  // CORDIC gain of ITER micro-rotations times 2^23, from the product of
  // (1 + 2^-2i) kept with 60 fraction bits
  // Both constants are evaluated at elaboration, in wide integers.
  /* verilator lint_off UNUSEDSIGNAL */
  function integer cordic_gain_q23;
    input integer iterations;
    reg [63:0] square;
    reg [63:0] rest;
    reg [63:0] root;
    reg [63:0] bit_value;
    integer i;
    begin
      square = 64'd1 << 60;
      for (i = 0; i < iterations; i = i + 1) square = square + (square >> (2 * i));
      rest = square >> 14;
      root = 64'd0;
      bit_value = 64'd1 << 62;
      for (i = 0; i < 32; i = i + 1) begin
        if (rest >= root + bit_value) begin
          rest = rest - (root + bit_value);
          root = (root >> 1) + bit_value;
        end else begin
          root = root >> 1;
        end
        bit_value = bit_value >> 2;
      end
      cordic_gain_q23 = root[31:0];
    end
  endfunction

  // 2^16 over the CORDIC gain, rounded
  function [15:0] gain_inverse;
    input integer gain_q23;
    reg [63:0] quotient;
    begin
      quotient = ((64'd1 << 40) / {32'd0, gain_q23} + 64'd1) >> 1;
      gain_inverse = quotient[15:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam MANT_W = `LSBF_MANT_W;
  localparam MANT_CPLX_W = `LSBF_MANT_CPLX_W;
  localparam ANGLE_W = `LSBF_CORDIC_ANGLE_W;
  localparam ITER = `LSBF_CORDIC_ITER;

  // Datapath widths
  localparam V_W = MANT_W + 2;
  localparam VEC_W = 26;
  localparam MAC_W = V_W + MANT_W;
  localparam MAC_DROP = 16;
  localparam ACC_W = MAC_W - MAC_DROP + 6;
  localparam LOD_W = 48;
  localparam QA_W = V_W + 6;

  // Sum of the unit steering weights after the CORDIC gain
  localparam integer STEER_GAIN = cordic_gain_q23(ITER);
  localparam [31:0] STEER_SUM = N_ELEM * STEER_GAIN;
  localparam [15:0] GAIN_INV = gain_inverse(STEER_GAIN);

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

  // Magnitude bound without a carry chain
  function [ACC_W-1:0] ones_abs;
    input [ACC_W-1:0] x;
    begin
      ones_abs = x ^ {ACC_W{x[ACC_W-1]}};
    end
  endfunction

  reg [ANGLE_W-1:0] channel_arg_reg;

  // Sum the rotated weights toward the old direction
  reg signed [QA_W-1:0] qa_re_reg;
  reg signed [QA_W-1:0] qa_im_reg;

  always @(posedge clk) begin
    if (clear) begin
      qa_re_reg <= {QA_W{1'b0}};
      qa_im_reg <= {QA_W{1'b0}};
    end else if (sum_at_rot && !run_steer) begin
      qa_re_reg <= qa_re_reg + {{(QA_W - V_W) {v_re[V_W-1]}}, v_re};
      qa_im_reg <= qa_im_reg + {{(QA_W - V_W) {v_im[V_W-1]}}, v_im};
    end
  end

  // Correlate the weights with the channel vector
  // Each operand is registered once for each of the two multipliers that
  // read it, so no operand register drives both.
  (* keep *) reg [V_W-1:0] mac_a_re_reg;
  (* keep *) reg [V_W-1:0] mac_a_im_reg;
  (* keep *) reg [MANT_W-1:0] mac_h_re_reg;
  (* keep *) reg [MANT_W-1:0] mac_h_im_reg;
  (* keep *) reg [V_W-1:0] mac_a_re_copy_reg;
  (* keep *) reg [V_W-1:0] mac_a_im_copy_reg;
  (* keep *) reg [MANT_W-1:0] mac_h_re_copy_reg;
  (* keep *) reg [MANT_W-1:0] mac_h_im_copy_reg;
  wire signed [V_W-1:0] weight_rot_re = {
    {(V_W - MANT_W) {weight_at_rot[MANT_W-1]}}, weight_at_rot[MANT_W-1:0]
  };
  wire signed [V_W-1:0] weight_rot_im = {
    {(V_W - MANT_W) {weight_at_rot[MANT_CPLX_W-1]}}, weight_at_rot[MANT_CPLX_W-1:MANT_W]
  };

  always @(posedge clk) begin
    if (run_steer) begin
      mac_a_re_reg      <= v_re;
      mac_a_im_reg      <= v_im;
      mac_a_re_copy_reg <= v_re;
      mac_a_im_copy_reg <= v_im;
    end else begin
      mac_a_re_reg      <= weight_rot_re;
      mac_a_im_reg      <= -weight_rot_im;
      mac_a_re_copy_reg <= weight_rot_re;
      mac_a_im_copy_reg <= -weight_rot_im;
    end
    mac_h_re_reg      <= channel_at_rot[MANT_W-1:0];
    mac_h_im_reg      <= channel_at_rot[MANT_CPLX_W-1:MANT_W];
    mac_h_re_copy_reg <= channel_at_rot[MANT_W-1:0];
    mac_h_im_copy_reg <= channel_at_rot[MANT_CPLX_W-1:MANT_W];
  end

  // The channel phase needs far fewer bits than the products carry
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAC_W-1:0] prod_rr;
  wire [MAC_W-1:0] prod_ii;
  wire [MAC_W-1:0] prod_ri;
  wire [MAC_W-1:0] prod_ir;
  /* verilator lint_on UNUSEDSIGNAL */

  lsbf_coef_gen_mul #(
      .A_W(V_W),
      .B_W(MANT_W)
  ) u_mac_rr (
      .clk(clk),
      .a(mac_a_re_reg),
      .b(mac_h_re_reg),
      .b_copy(mac_h_re_reg),
      .p(prod_rr)
  );

  lsbf_coef_gen_mul #(
      .A_W(V_W),
      .B_W(MANT_W)
  ) u_mac_ii (
      .clk(clk),
      .a(mac_a_im_reg),
      .b(mac_h_im_reg),
      .b_copy(mac_h_im_reg),
      .p(prod_ii)
  );

  lsbf_coef_gen_mul #(
      .A_W(V_W),
      .B_W(MANT_W)
  ) u_mac_ri (
      .clk(clk),
      .a(mac_a_re_copy_reg),
      .b(mac_h_im_copy_reg),
      .b_copy(mac_h_im_copy_reg),
      .p(prod_ri)
  );

  lsbf_coef_gen_mul #(
      .A_W(V_W),
      .B_W(MANT_W)
  ) u_mac_ir (
      .clk(clk),
      .a(mac_a_im_copy_reg),
      .b(mac_h_re_copy_reg),
      .b_copy(mac_h_re_copy_reg),
      .p(prod_ir)
  );

  reg signed [ACC_W-1:0] acc_rr_reg;
  reg signed [ACC_W-1:0] acc_ii_reg;
  reg signed [ACC_W-1:0] acc_ri_reg;
  reg signed [ACC_W-1:0] acc_ir_reg;

  always @(posedge clk) begin
    if (clear) begin
      acc_rr_reg <= {ACC_W{1'b0}};
      acc_ii_reg <= {ACC_W{1'b0}};
      acc_ri_reg <= {ACC_W{1'b0}};
      acc_ir_reg <= {ACC_W{1'b0}};
    end else if (sum_at_mul) begin
      acc_rr_reg <= acc_rr_reg + {{(ACC_W - MAC_W + MAC_DROP) {prod_rr[MAC_W-1]}}, prod_rr[MAC_W-1:MAC_DROP]};
      acc_ii_reg <= acc_ii_reg + {{(ACC_W - MAC_W + MAC_DROP) {prod_ii[MAC_W-1]}}, prod_ii[MAC_W-1:MAC_DROP]};
      acc_ri_reg <= acc_ri_reg + {{(ACC_W - MAC_W + MAC_DROP) {prod_ri[MAC_W-1]}}, prod_ri[MAC_W-1:MAC_DROP]};
      acc_ir_reg <= acc_ir_reg + {{(ACC_W - MAC_W + MAC_DROP) {prod_ir[MAC_W-1]}}, prod_ir[MAC_W-1:MAC_DROP]};
    end
  end

  // Combine the channel response and normalize both sums
  reg [ACC_W-1:0] qh_re_reg;
  reg [ACC_W-1:0] qh_im_reg;
  reg [ACC_W-1:0] qa_wide_re_reg;
  reg [ACC_W-1:0] qa_wide_im_reg;
  reg [6:0] qh_norm;
  reg [6:0] qa_norm;
  reg qh_zero_reg;
  reg qa_zero_reg;

  wire [ACC_W-1:0] qh_bound = ones_abs(qh_re_reg) | ones_abs(qh_im_reg);
  wire [ACC_W-1:0] qa_bound = ones_abs(qa_wide_re_reg) | ones_abs(qa_wide_im_reg);
  wire [6:0] qh_top = leading_one({{(LOD_W - ACC_W) {1'b0}}, qh_bound});
  wire [6:0] qa_top = leading_one({{(LOD_W - ACC_W) {1'b0}}, qa_bound});

  // Combine in halves, the upper half picked by the carry of the lower one
  // Both upper results are kept apart, so synthesis cannot fold them back
  // into one carry chain of ACC_W bits.
  localparam ACC_LOW_W = ACC_W / 2;
  localparam ACC_HIGH_W = ACC_W - ACC_LOW_W;

  wire [ACC_LOW_W:0] qh_re_low = {1'b0, acc_rr_reg[ACC_LOW_W-1:0]} + {1'b0, ~acc_ii_reg[ACC_LOW_W-1:0]} +
      1'b1;
  (* keep *) wire [ACC_HIGH_W-1:0] qh_re_high = acc_rr_reg[ACC_W-1:ACC_LOW_W] +
      ~acc_ii_reg[ACC_W-1:ACC_LOW_W];
  (* keep *) wire [ACC_HIGH_W-1:0] qh_re_high_up = acc_rr_reg[ACC_W-1:ACC_LOW_W] +
      ~acc_ii_reg[ACC_W-1:ACC_LOW_W] + 1'b1;
  wire [ACC_LOW_W:0] qh_im_low = {1'b0, acc_ri_reg[ACC_LOW_W-1:0]} + {1'b0, acc_ir_reg[ACC_LOW_W-1:0]};
  (* keep *) wire [ACC_HIGH_W-1:0] qh_im_high = acc_ri_reg[ACC_W-1:ACC_LOW_W] +
      acc_ir_reg[ACC_W-1:ACC_LOW_W];
  (* keep *) wire [ACC_HIGH_W-1:0] qh_im_high_up = acc_ri_reg[ACC_W-1:ACC_LOW_W] +
      acc_ir_reg[ACC_W-1:ACC_LOW_W] + 1'b1;

  always @(posedge clk) begin
    if (combine) begin
      qh_re_reg <= {qh_re_low[ACC_LOW_W] ? qh_re_high_up : qh_re_high, qh_re_low[ACC_LOW_W-1:0]};
      qh_im_reg <= {qh_im_low[ACC_LOW_W] ? qh_im_high_up : qh_im_high, qh_im_low[ACC_LOW_W-1:0]};
      if (run_steer) begin
        qa_wide_re_reg <= {{(ACC_W - 32) {1'b0}}, STEER_SUM};
        qa_wide_im_reg <= {ACC_W{1'b0}};
      end else begin
        qa_wide_re_reg <= {{(ACC_W - QA_W) {qa_re_reg[QA_W-1]}}, qa_re_reg};
        qa_wide_im_reg <= {{(ACC_W - QA_W) {qa_im_reg[QA_W-1]}}, qa_im_reg};
      end
    end
    if (measure) begin
      qh_norm <= (qh_top > 7'd22) ? qh_top - 7'd22 : 7'd0;
      qa_norm <= (qa_top > 7'd22) ? qa_top - 7'd22 : 7'd0;
      qh_zero_reg <= (qh_re_reg | qh_im_reg) == {ACC_W{1'b0}};
      qa_zero_reg <= (qa_wide_re_reg | qa_wide_im_reg) == {ACC_W{1'b0}};
    end
  end

  // Measure the channel phase and the gain toward the direction
  // Normalized sums fit the CORDIC width, so the upper bits only copy the sign.
  // The selected sum is registered before the CORDIC, so that the CORDIC's fold
  // starts from a register and not from the pass select.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W-1:0] vec_pick_re = vec_second ? $signed(
      qa_wide_re_reg
  ) >>> qa_norm : $signed(
      qh_re_reg
  ) >>> qh_norm;
  wire [ACC_W-1:0] vec_pick_im = vec_second ? $signed(
      qa_wide_im_reg
  ) >>> qa_norm : $signed(
      qh_im_reg
  ) >>> qh_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [VEC_W-1:0] vec_in_re_reg;
  reg [VEC_W-1:0] vec_in_im_reg;

  always @(posedge clk) begin
    vec_in_re_reg <= vec_pick_re[VEC_W-1:0];
    vec_in_im_reg <= vec_pick_im[VEC_W-1:0];
  end

  wire [  VEC_W-1:0] vec_x_out;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  VEC_W-1:0] vec_y_out;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ANGLE_W-1:0] vec_angle_out;

  lsbf_cordic #(
      .XY_W   (VEC_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (ITER),
      .VECTOR (1)
  ) u_vector (
      .clk      (clk),
      .in_x     (vec_in_re_reg),
      .in_y     (vec_in_im_reg),
      .in_angle ({ANGLE_W{1'b0}}),
      .out_x    (vec_x_out),
      .out_y    (vec_y_out),
      .out_angle(vec_angle_out)
  );

  reg [VEC_W-1:0] gain_mag_reg;

  always @(posedge clk) begin
    if (arg_take) begin
      channel_arg_reg <= qh_zero_reg ? {ANGLE_W{1'b0}} : vec_angle_out;
    end
    if (mag_take) begin
      gain_mag_reg <= vec_x_out;
    end
  end

  // Exponent of the gain toward the direction, floor(log2 |q_a|)
  wire [VEC_W+16:0] gain_scaled;
  reg signed [7:0] gain_exp_reg;

  lsbf_coef_gen_mul #(
      .A_W(VEC_W),
      .B_W(17)
  ) u_gain (
      .clk(clk),
      .a(gain_mag_reg),
      .b({1'b0, GAIN_INV}),
      .b_copy({1'b0, GAIN_INV}),
      .p(gain_scaled)
  );

  always @(posedge clk) begin
    if (exp_take) begin
      gain_exp_reg <= $signed({1'b0, leading_one({{(LOD_W - VEC_W - 17) {1'b0}}, gain_scaled})}) -
          8'sd16 + $signed({1'b0, qa_norm});
    end
  end

  assign channel_arg = channel_arg_reg;
  assign gain_exp = gain_exp_reg;
  assign qa_zero = qa_zero_reg;

endmodule
