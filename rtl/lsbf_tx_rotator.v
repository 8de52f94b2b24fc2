// Transmit pre-rotator

`include "lsbf_defs.vh"

module lsbf_tx_rotator #(
    parameter N_BEAM = 4
) (
    input  wire                                clk,
    input  wire [     `LSBF_CPLX_W*N_BEAM-1:0] v_data,
    input  wire [   `LSBF_SINCOS_W*N_BEAM-1:0] nco_cos,
    input  wire [   `LSBF_SINCOS_W*N_BEAM-1:0] nco_sin,
    input  wire [                  N_BEAM-1:0] tx_conj,
    output wire [`LSBF_TX_U_CPLX_W*N_BEAM-1:0] u_data
);

  localparam SAMPLE_W = `LSBF_SAMPLE_W;
  localparam CPLX_W = `LSBF_CPLX_W;
  localparam SINCOS_W = `LSBF_SINCOS_W;
  localparam U_W = `LSBF_TX_U_W;
  localparam U_CPLX_W = `LSBF_TX_U_CPLX_W;
  localparam SHIFT = `LSBF_TX_ROT_SHIFT;
  localparam PROD_W = SAMPLE_W + SINCOS_W + 1;

  // The map stage leaves v at position 2, and the operands must meet sin and
  // cos in the cycle of position POS_TX_ROT. The multiplier takes sin and cos
  // there and the samples a cycle later.
  localparam PAD = `LSBF_POS_TX_ROT - 1;
  localparam PRODUCT_LAG = 3;

  wire [CPLX_W*N_BEAM-1:0] v_early;

  // Hold the samples until their phase arrives
  lsbf_delay #(
      .WIDTH(CPLX_W * N_BEAM),
      .DEPTH(PAD - 1),
      .RESET(0)
  ) u_pad (
      .clk     (clk),
      .rst_n   (1'b1),
      .in_data (v_data),
      .out_data(v_early)
  );

  genvar b;
  generate
    for (b = 0; b < N_BEAM; b = b + 1) begin : g_beam
      wire [   SAMPLE_W-1:0] v_i = v_early[b*CPLX_W+:SAMPLE_W];
      wire [   SAMPLE_W-1:0] v_q = v_early[b*CPLX_W+SAMPLE_W+:SAMPLE_W];
      reg  [     CPLX_W-1:0] v_reg;
      reg  [PRODUCT_LAG-1:0] conj_reg;
      wire [     PROD_W-1:0] prod_re;
      wire [     PROD_W-1:0] prod_im;
      wire [     PROD_W-1:0] prod_i;
      wire [     PROD_W-1:0] prod_q;
      wire [        U_W-1:0] u_i;
      wire [        U_W-1:0] u_q;

      // Swap I and Q on the way in and out for the conjugate rotation
      // The multiplier then forms j conj(v) (C + j S) = j conj(v (C - j S)),
      // so sin is never negated and TX_CONJ only selects before its register.
      always @(posedge clk) begin
        v_reg    <= tx_conj[b] ? {v_i, v_q} : {v_q, v_i};
        conj_reg <= {conj_reg[PRODUCT_LAG-2:0], tx_conj[b]};
      end

      // Multiply by (cos + j sin), sin and cos recoded next to the products
      lsbf_cmul #(
          .A_W   (SAMPLE_W),
          .B_W   (SINCOS_W),
          .STAGES(PRODUCT_LAG)
      ) u_cmul (
          .clk (clk),
          .a_re(v_reg[SAMPLE_W-1:0]),
          .a_im(v_reg[CPLX_W-1:SAMPLE_W]),
          .b_re(nco_cos[b*SINCOS_W+:SINCOS_W]),
          .b_im(nco_sin[b*SINCOS_W+:SINCOS_W]),
          .p_re(prod_re),
          .p_im(prod_im)
      );

      assign prod_i = conj_reg[PRODUCT_LAG-1] ? prod_im : prod_re;
      assign prod_q = conj_reg[PRODUCT_LAG-1] ? prod_re : prod_im;

      // Round half up, the result always fits
      // Each element registers its own copy, so the sum fans out here once.
      assign u_i = prod_i[PROD_W-1:SHIFT] + {{(U_W - 1) {1'b0}}, prod_i[SHIFT-1]};
      assign u_q = prod_q[PROD_W-1:SHIFT] + {{(U_W - 1) {1'b0}}, prod_q[SHIFT-1]};

      assign u_data[b*U_CPLX_W+:U_CPLX_W] = {u_q, u_i};
    end
  endgenerate

endmodule
