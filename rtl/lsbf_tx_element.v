// Transmit element: spreading, gain, calibration

`include "lsbf_defs.vh"

module lsbf_tx_element #(
    parameter N_BEAM = 4,
    parameter N_TAP  = 3
) (
    input  wire                                      clk,
    input  wire [      `LSBF_TX_U_CPLX_W*N_BEAM-1:0] u_data,
    input  wire [`LSBF_COEF_CPLX_W*N_BEAM*N_TAP-1:0] coef,
    input  wire [            `LSBF_TXG_W*N_BEAM-1:0] gain,
    input  wire [                  `LSBF_GAIN_W-1:0] cal_i,
    input  wire [                  `LSBF_GAIN_W-1:0] cal_q,
    output wire [                  `LSBF_CPLX_W-1:0] out_data
);

  localparam U_W = `LSBF_TX_U_W;
  localparam U_CPLX_W = `LSBF_TX_U_CPLX_W;
  localparam COEF_W = `LSBF_COEF_W;
  localparam COEF_CPLX_W = `LSBF_COEF_CPLX_W;
  localparam TXG_W = `LSBF_TXG_W;
  localparam MANT_W = `LSBF_TXG_MANT_W;
  localparam GSHIFT_W = `LSBF_TXG_SHIFT_W;
  localparam CAL_W = `LSBF_GAIN_W;
  localparam CAL_FRAC = `LSBF_TX_CAL_FRAC;
  localparam SAMPLE_W = `LSBF_SAMPLE_W;
  localparam Z_W = `LSBF_TX_Z_W;
  localparam P_W = `LSBF_TX_P_W;
  localparam PRODUCT_W = U_W + COEF_W + 1;
  localparam GAINED_W = P_W + MANT_W;
  localparam GAINED_LOW_W = GAINED_W / 2;
  localparam GAINED_HIGH_W = GAINED_W - GAINED_LOW_W;
  localparam SCALED_W = GAINED_W + 1;
  localparam SUM_W = GAINED_W + 3;
  localparam CAL_PROD_W = Z_W + CAL_W + 1;
  localparam ROUND_W = CAL_PROD_W - CAL_FRAC;
  localparam N_SUM = N_BEAM + 1;
  localparam TREE_LATENCY = 3;

  localparam signed [SUM_W-1:0] Z_MAX = (1 <<< (Z_W - 1)) - 1;
  localparam signed [SUM_W-1:0] Z_MIN = -(1 <<< (Z_W - 1));
  localparam signed [ROUND_W-1:0] SAMPLE_MAX = (1 <<< (SAMPLE_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] SAMPLE_MIN = -(1 <<< (SAMPLE_W - 1));

  genvar beam;
  genvar tap;
  genvar part;

  // Delay the beams along this element's own tap line, tap k holding u[n-k]
  // Samples not taken enter as zeros, so the line needs no clear.
  localparam U_LINE_W = U_CPLX_W * N_BEAM;

  reg [U_LINE_W*N_TAP-1:0] tap_reg;
  wire [U_CPLX_W*N_BEAM*N_TAP-1:0] u_taps;

  generate
    if (N_TAP == 1) begin : g_single
      always @(posedge clk) begin
        tap_reg <= u_data;
      end
    end else begin : g_line
      always @(posedge clk) begin
        tap_reg <= {tap_reg[U_LINE_W*(N_TAP-1)-1:0], u_data};
      end
    end
  endgenerate

  // Regroup the taps per beam, term b*N_TAP+k
  generate
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_regroup
      for (tap = 0; tap < N_TAP; tap = tap + 1) begin : g_tap
        assign u_taps[(beam*N_TAP+tap)*U_CPLX_W+:U_CPLX_W] =
            tap_reg[(tap*N_BEAM+beam)*U_CPLX_W+:U_CPLX_W];
      end
    end
  endgenerate

  // Multiply every beam tap by its coefficient, term b*N_TAP+k
  wire [PRODUCT_W*N_BEAM*N_TAP-1:0] product_re;
  wire [PRODUCT_W*N_BEAM*N_TAP-1:0] product_im;

  generate
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_multiply
      for (tap = 0; tap < N_TAP; tap = tap + 1) begin : g_tap
        localparam TERM = beam * N_TAP + tap;

        wire [U_CPLX_W-1:0] sample = u_taps[TERM*U_CPLX_W+:U_CPLX_W];
        wire [COEF_CPLX_W-1:0] weight = coef[TERM*COEF_CPLX_W+:COEF_CPLX_W];

        // Recode the coefficient into a register beside its multiplier, one stage after the bank's select
        lsbf_cmul #(
            .A_W   (U_W),
            .B_W   (COEF_W),
            .STAGES(3)
        ) u_cmul (
            .clk (clk),
            .a_re(sample[U_W-1:0]),
            .a_im(sample[U_CPLX_W-1:U_W]),
            .b_re(weight[COEF_W-1:0]),
            .b_im(weight[COEF_CPLX_W-1:COEF_W]),
            .p_re(product_re[TERM*PRODUCT_W+:PRODUCT_W]),
            .p_im(product_im[TERM*PRODUCT_W+:PRODUCT_W])
        );
      end
    end
  endgenerate

  // Copy the gains next to the multipliers, the shifts two stages further
  reg [TXG_W*N_BEAM-1:0] gain_reg;
  reg [GSHIFT_W*N_BEAM-1:0] shift_mid_reg;
  reg [GSHIFT_W*N_BEAM-1:0] shift_reg;
  integer gain_beam;

  always @(posedge clk) begin
    gain_reg <= gain;
    for (gain_beam = 0; gain_beam < N_BEAM; gain_beam = gain_beam + 1) begin
      shift_mid_reg[gain_beam*GSHIFT_W+:GSHIFT_W] <= gain_reg[gain_beam*TXG_W+:GSHIFT_W];
    end
    shift_reg <= shift_mid_reg;
  end

  // Reduce three rows to a sum and a carry row
  function [2*GAINED_W-1:0] compress;
    input [GAINED_W-1:0] row_a;
    input [GAINED_W-1:0] row_b;
    input [GAINED_W-1:0] row_c;
    reg [GAINED_W-2:0] majority;
    begin
      majority = (row_a[GAINED_W-2:0] & row_b[GAINED_W-2:0]) |
          (row_a[GAINED_W-2:0] & row_c[GAINED_W-2:0]) | (row_b[GAINED_W-2:0] & row_c[GAINED_W-2:0]);
      compress = {majority, 1'b0, row_a ^ row_b ^ row_c};
    end
  endfunction

  // Sum taps, scale and sum beams for I (part 0) and Q (part 1)
  wire [SUM_W-1:0] beam_total[0:1];

  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      wire [PRODUCT_W*N_BEAM*N_TAP-1:0] products = part == 0 ? product_re : product_im;
      wire [GAINED_W*N_SUM-1:0] operands;
      wire [N_BEAM-1:0] round_bits;

      for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_beam
        wire [P_W-1:0] partial;
        wire [MANT_W-1:0] mant = gain_reg[beam*TXG_W+GSHIFT_W+:MANT_W];
        wire [GSHIFT_W-1:0] shift = shift_reg[beam*GSHIFT_W+:GSHIFT_W];
        wire [GAINED_W-1:0] partial_wide = {{MANT_W{partial[P_W-1]}}, partial};
        reg [GAINED_W-1:0] row[0:MANT_W-1];
        reg [2*GAINED_W-1:0] level_1a;
        reg [2*GAINED_W-1:0] level_1b;
        reg [2*GAINED_W-1:0] level_2a;
        reg [2*GAINED_W-1:0] level_2b;
        reg [2*GAINED_W-1:0] level_3;
        reg [2*GAINED_W-1:0] level_4;
        reg [GAINED_LOW_W:0] low_reg;
        reg [GAINED_HIGH_W-1:0] sum_high_reg;
        reg [GAINED_HIGH_W-1:0] carry_high_reg;
        reg [GAINED_W-1:0] gained_reg;
        wire [SCALED_W-1:0] scaled;
        integer bit_index;

        lsbf_csa_tree #(
            .N_IN            (N_TAP),
            .IN_W            (PRODUCT_W),
            .OUT_W           (P_W),
            .LEVELS_PER_STAGE(3),
            .LATENCY         (TREE_LATENCY)
        ) u_tap_tree (
            .clk    (clk),
            .in_data(products[beam*N_TAP*PRODUCT_W+:N_TAP*PRODUCT_W]),
            .out_sum(partial)
        );

        // Form one row per mantissa bit and keep the product in carry-save form
        // The mantissa is unsigned, so every row is a shifted copy of the partial sum.
        always @* begin
          for (bit_index = 0; bit_index < MANT_W; bit_index = bit_index + 1) begin
            row[bit_index] = mant[bit_index] ? partial_wide << bit_index : {GAINED_W{1'b0}};
          end
          level_1a = compress(row[0], row[1], row[2]);
          level_1b = compress(row[3], row[4], row[5]);
          level_2a = compress(level_1a[GAINED_W-1:0], level_1a[2*GAINED_W-1:GAINED_W],
                              level_1b[GAINED_W-1:0]);
          level_2b = compress(level_1b[2*GAINED_W-1:GAINED_W], row[6], row[7]);
          level_3 = compress(level_2a[GAINED_W-1:0], level_2a[2*GAINED_W-1:GAINED_W],
                             level_2b[GAINED_W-1:0]);
          level_4 = compress(level_3[GAINED_W-1:0], level_3[2*GAINED_W-1:GAINED_W],
                             level_2b[2*GAINED_W-1:GAINED_W]);
        end

        always @(posedge clk) begin
          low_reg <= {1'b0, level_4[GAINED_LOW_W-1:0]} +
              {1'b0, level_4[GAINED_W+GAINED_LOW_W-1:GAINED_W]};
          sum_high_reg <= level_4[GAINED_W-1:GAINED_LOW_W];
          carry_high_reg <= level_4[2*GAINED_W-1:GAINED_W+GAINED_LOW_W];
        end

        // Resolve the product, the low half added a stage early to keep each carry chain short
        always @(posedge clk) begin
          gained_reg <= {
            sum_high_reg + carry_high_reg + {{(GAINED_HIGH_W - 1) {1'b0}}, low_reg[GAINED_LOW_W]},
            low_reg[GAINED_LOW_W-1:0]
          };
        end

        // Shift into the beam sum, keeping one bit below the point for rounding
        // The shift sits in front of the tree's first compression stage.
        assign scaled = $signed({gained_reg, 1'b0}) >>> shift;

        // Round half up inside the beam sum, as (a >> 1) plus bit 0 of a
        assign operands[beam*GAINED_W+:GAINED_W] = scaled[SCALED_W-1:1];
        assign round_bits[beam] = scaled[0];
      end

      // Count the rounding increments into one operand
      reg [2:0] round_count;
      integer round_index;

      always @* begin
        round_count = 3'd0;
        for (round_index = 0; round_index < N_BEAM; round_index = round_index + 1) begin
          round_count = round_count + {2'b00, round_bits[round_index]};
        end
      end

      assign operands[N_BEAM*GAINED_W+:GAINED_W] = {{(GAINED_W - 3) {1'b0}}, round_count};

      lsbf_csa_tree #(
          .N_IN            (N_SUM),
          .IN_W            (GAINED_W),
          .OUT_W           (SUM_W),
          .LEVELS_PER_STAGE(3),
          .LATENCY         (TREE_LATENCY)
      ) u_beam_tree (
          .clk    (clk),
          .in_data(operands),
          .out_sum(beam_total[part])
      );
    end
  endgenerate

  // Saturate the element sample to the calibration input
  reg [Z_W-1:0] z_sat[0:1];
  integer sat_part;

  always @* begin
    for (sat_part = 0; sat_part < 2; sat_part = sat_part + 1) begin
      if ($signed(beam_total[sat_part]) > Z_MAX) z_sat[sat_part] = Z_MAX[Z_W-1:0];
      else if ($signed(beam_total[sat_part]) < Z_MIN) z_sat[sat_part] = Z_MIN[Z_W-1:0];
      else z_sat[sat_part] = beam_total[sat_part][Z_W-1:0];
    end
  end

  // Calibrate, the setting recoded beside the products after the sample is registered
  reg  [       Z_W-1:0] z_sat_reg[0:1];
  wire [CAL_PROD_W-1:0] cal_re;
  wire [CAL_PROD_W-1:0] cal_im;

  always @(posedge clk) begin
    z_sat_reg[0] <= z_sat[0];
    z_sat_reg[1] <= z_sat[1];
  end

  lsbf_cmul #(
      .A_W   (Z_W),
      .B_W   (CAL_W),
      .STAGES(3)
  ) u_cal (
      .clk (clk),
      .a_re(z_sat_reg[0]),
      .a_im(z_sat_reg[1]),
      .b_re(cal_i),
      .b_im(cal_q),
      .p_re(cal_re),
      .p_im(cal_im)
  );

  // Round half up, then saturate to the output
  reg [ ROUND_W-1:0] round_i_reg;
  reg [ ROUND_W-1:0] round_q_reg;
  reg [SAMPLE_W-1:0] out_i_reg;
  reg [SAMPLE_W-1:0] out_q_reg;

  function [SAMPLE_W-1:0] saturate;
    input [ROUND_W-1:0] value;
    begin
      if ($signed(value) > SAMPLE_MAX) saturate = SAMPLE_MAX[SAMPLE_W-1:0];
      else if ($signed(value) < SAMPLE_MIN) saturate = SAMPLE_MIN[SAMPLE_W-1:0];
      else saturate = value[SAMPLE_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    round_i_reg <= cal_re[CAL_PROD_W-1:CAL_FRAC] + {{(ROUND_W - 1) {1'b0}}, cal_re[CAL_FRAC-1]};
    round_q_reg <= cal_im[CAL_PROD_W-1:CAL_FRAC] + {{(ROUND_W - 1) {1'b0}}, cal_im[CAL_FRAC-1]};
  end

  always @(posedge clk) begin
    out_i_reg <= saturate(round_i_reg);
    out_q_reg <= saturate(round_q_reg);
  end

  assign out_data = {out_q_reg, out_i_reg};

endmodule
