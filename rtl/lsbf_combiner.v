// Receive combiner

`include "lsbf_defs.vh"

module lsbf_combiner #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4,
    parameter N_TAP  = 3
) (
    input  wire                                             clk,
    input  wire                                             rst_n,
    input  wire                                             rx_rst,
    input  wire [                  `LSBF_CPLX_W*N_ELEM-1:0] x_data,
    input  wire                                             x_any,
    input  wire [                           `LSBF_TS_W-1:0] x_ts,
    input  wire [`LSBF_COEF_CPLX_W*N_BEAM*N_ELEM*N_TAP-1:0] coef,
    input  wire [                 `LSBF_SHIFT_W*N_BEAM-1:0] shift,
    output wire [           `LSBF_ROT_IN_CPLX_W*N_BEAM-1:0] z_data,
    output wire                                             z_valid,
    output wire [                           `LSBF_TS_W-1:0] z_ts,
    output wire [                               N_BEAM-1:0] z_sat
);

  localparam SAMPLE_W = `LSBF_SAMPLE_W;
  localparam CPLX_W = `LSBF_CPLX_W;
  localparam COEF_W = `LSBF_COEF_W;
  localparam COEF_CPLX_W = `LSBF_COEF_CPLX_W;
  localparam SHIFT_W = `LSBF_SHIFT_W;
  localparam ACC_W = `LSBF_ACC_W;
  localparam Z_W = `LSBF_ROT_IN_W;
  localparam Z_CPLX_W = `LSBF_ROT_IN_CPLX_W;
  localparam PRODUCT_W = SAMPLE_W + COEF_W + 1;
  localparam SCALED_W = ACC_W + 1;
  localparam LINE_W = CPLX_W * N_ELEM;
  localparam N_TERM = N_ELEM * N_TAP;
  localparam PARTS = 4;
  localparam N_ROW = PARTS * N_TERM;
  localparam MULTIPLY_STAGES = 1;
  localparam TREE_LEVELS_PER_STAGE = 3;
  localparam TREE_LATENCY = `LSBF_POS_SHIFT - `LSBF_POS_COMB_IN - MULTIPLY_STAGES;
  localparam [Z_W-1:0] Z_MAX = {1'b0, {(Z_W - 1) {1'b1}}};
  localparam [Z_W-1:0] Z_MIN = {1'b1, {(Z_W - 1) {1'b0}}};

  // Round half up, then saturate, returning {saturated, value}
  function [Z_W:0] round_saturate;
    input [SCALED_W-1:0] scaled;
    reg [ACC_W-1:0] rounded;
    reg             fits;
    begin
      rounded = scaled[SCALED_W-1:1] + {{(ACC_W - 1) {1'b0}}, scaled[0]};
      fits = (&rounded[ACC_W-1:Z_W-1]) | ~(|rounded[ACC_W-1:Z_W-1]);
      if (fits) round_saturate = {1'b0, rounded[Z_W-1:0]};
      else if (rounded[ACC_W-1]) round_saturate = {1'b1, Z_MIN};
      else round_saturate = {1'b1, Z_MAX};
    end
  endfunction

  genvar tap;
  genvar beam;
  genvar elem;

  // Delay the samples along the tap line, tap k holding x[t-k]
  wire [LINE_W*N_TAP-1:0] tap_data;

  assign tap_data[LINE_W-1:0] = x_data;

  generate
    for (tap = 1; tap < N_TAP; tap = tap + 1) begin : g_tap
      reg [LINE_W-1:0] line_reg;

      // Clear with the receive reset so older samples read as zero
      always @(posedge clk) begin
        if (!rst_n || rx_rst) line_reg <= {LINE_W{1'b0}};
        else line_reg <= tap_data[(tap-1)*LINE_W+:LINE_W];
      end

      assign tap_data[tap*LINE_W+:LINE_W] = line_reg;
    end
  endgenerate

  // Multiply every tap by its coefficient, four rows for term e*N_TAP+k of each beam
  wire [PRODUCT_W*N_ROW*N_BEAM-1:0] rows_re;
  wire [PRODUCT_W*N_ROW*N_BEAM-1:0] rows_im;

  generate
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_beam_multiply
      for (elem = 0; elem < N_ELEM; elem = elem + 1) begin : g_elem
        for (tap = 0; tap < N_TAP; tap = tap + 1) begin : g_tap
          localparam TERM = (beam * N_ELEM + elem) * N_TAP + tap;

          wire [CPLX_W-1:0] sample = tap_data[(tap*N_ELEM+elem)*CPLX_W+:CPLX_W];
          wire [COEF_CPLX_W-1:0] weight = coef[TERM*COEF_CPLX_W+:COEF_CPLX_W];
          wire [PARTS*PRODUCT_W-1:0] re_parts;

          // Recode the coefficient into a register beside its multiplier, one stage after the bank's select
          lsbf_cmul_parts #(
              .A_W(SAMPLE_W),
              .B_W(COEF_W)
          ) u_cmul (
              .clk     (clk),
              .a_re    (sample[SAMPLE_W-1:0]),
              .a_im    (sample[CPLX_W-1:SAMPLE_W]),
              .b_re    (weight[COEF_W-1:0]),
              .b_im    (weight[COEF_CPLX_W-1:COEF_W]),
              .re_parts(re_parts),
              .im_parts(rows_im[PARTS*TERM*PRODUCT_W+:PARTS*PRODUCT_W])
          );

          // Subtract the imaginary products as inverted rows
          assign rows_re[PARTS*TERM*PRODUCT_W+:PARTS*PRODUCT_W] = {
            ~re_parts[2*PRODUCT_W+:2*PRODUCT_W], re_parts[0+:2*PRODUCT_W]
          };
        end
      end
    end
  endgenerate

  // Sum over elements and taps, straight from the partial products
  // The real rows hold 2 * N_TERM inverted products, whose missing ones come
  // back in a constant row.
  localparam [PRODUCT_W-1:0] RE_CORRECTION = 2 * N_TERM;

  wire [ACC_W*N_BEAM-1:0] acc_re;
  wire [ACC_W*N_BEAM-1:0] acc_im;

  generate
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_beam_sum
      lsbf_csa_tree #(
          .N_IN            (N_ROW + 1),
          .IN_W            (PRODUCT_W),
          .OUT_W           (ACC_W),
          .LEVELS_PER_STAGE(TREE_LEVELS_PER_STAGE),
          .LATENCY         (TREE_LATENCY)
      ) u_tree_re (
          .clk    (clk),
          .in_data({RE_CORRECTION, rows_re[beam*N_ROW*PRODUCT_W+:N_ROW*PRODUCT_W]}),
          .out_sum(acc_re[beam*ACC_W+:ACC_W])
      );

      lsbf_csa_tree #(
          .N_IN            (N_ROW),
          .IN_W            (PRODUCT_W),
          .OUT_W           (ACC_W),
          .LEVELS_PER_STAGE(TREE_LEVELS_PER_STAGE),
          .LATENCY         (TREE_LATENCY)
      ) u_tree_im (
          .clk    (clk),
          .in_data(rows_im[beam*N_ROW*PRODUCT_W+:N_ROW*PRODUCT_W]),
          .out_sum(acc_im[beam*ACC_W+:ACC_W])
      );
    end
  endgenerate

  // Shift, then round and saturate
  generate
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_beam_out
      wire [ SHIFT_W-1:0] beam_shift = shift[beam*SHIFT_W+:SHIFT_W];
      reg  [SCALED_W-1:0] scaled_re_reg;
      reg  [SCALED_W-1:0] scaled_im_reg;
      wire [       Z_W:0] limited_re = round_saturate(scaled_re_reg);
      wire [       Z_W:0] limited_im = round_saturate(scaled_im_reg);
      reg  [     Z_W-1:0] z_re_reg;
      reg  [     Z_W-1:0] z_im_reg;
      reg                 sat_reg;

      // Keep one bit below the shifted point for the rounding step
      always @(posedge clk) begin
        scaled_re_reg <= $signed({acc_re[beam*ACC_W+:ACC_W], 1'b0}) >>> beam_shift;
        scaled_im_reg <= $signed({acc_im[beam*ACC_W+:ACC_W], 1'b0}) >>> beam_shift;
      end

      always @(posedge clk) begin
        z_re_reg <= limited_re[Z_W-1:0];
        z_im_reg <= limited_im[Z_W-1:0];
        sat_reg  <= limited_re[Z_W] | limited_im[Z_W];
      end

      assign z_data[beam*Z_CPLX_W+:Z_CPLX_W] = {z_im_reg, z_re_reg};
      assign z_sat[beam] = sat_reg;
    end
  endgenerate

  // Carry valid and timestamp beside the data
  wire valid_clear_n = rst_n && !rx_rst;

  lsbf_delay #(
      .WIDTH(1),
      .DEPTH(`LSBF_LAT_COMB),
      .RESET(1)
  ) u_valid (
      .clk     (clk),
      .rst_n   (valid_clear_n),
      .in_data (x_any),
      .out_data(z_valid)
  );

  lsbf_delay #(
      .WIDTH(`LSBF_TS_W),
      .DEPTH(`LSBF_LAT_COMB),
      .RESET(0)
  ) u_ts (
      .clk     (clk),
      .rst_n   (1'b1),
      .in_data (x_ts),
      .out_data(z_ts)
  );

endmodule
