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

  wire [CPLX_W*N_BEAM-1:0] v_late;

  // Hold the samples until their phase arrives
  lsbf_delay #(
      .WIDTH(CPLX_W * N_BEAM),
      .DEPTH(PAD),
      .RESET(0)
  ) u_pad (
      .clk     (clk),
      .rst_n   (1'b1),
      .in_data (v_data),
      .out_data(v_late)
  );

  genvar b;
  generate
    for (b = 0; b < N_BEAM; b = b + 1) begin : g_beam
      wire [SINCOS_W-1:0] sin_in = nco_sin[b*SINCOS_W+:SINCOS_W];
      wire [SINCOS_W-1:0] sin_used;
      wire [  PROD_W-1:0] prod_i;
      wire [  PROD_W-1:0] prod_q;
      wire [     U_W-1:0] u_i;
      wire [     U_W-1:0] u_q;

      // Negate sin for the conjugate rotation
      // The sine never reaches -2^17, so its negation fits.
      assign sin_used = tx_conj[b] ? -sin_in : sin_in;

      // Multiply by (cos + j sin), sin and cos recoded next to the products
      lsbf_cmul #(
          .A_W   (SAMPLE_W),
          .B_W   (SINCOS_W),
          .STAGES(3)
      ) u_cmul (
          .clk (clk),
          .a_re(v_late[b*CPLX_W+:SAMPLE_W]),
          .a_im(v_late[b*CPLX_W+SAMPLE_W+:SAMPLE_W]),
          .b_re(nco_cos[b*SINCOS_W+:SINCOS_W]),
          .b_im(sin_used),
          .p_re(prod_i),
          .p_im(prod_q)
      );

      // Round half up, the result always fits
      // Each element registers its own copy, so the sum fans out here once.
      assign u_i = prod_i[PROD_W-1:SHIFT] + {{(U_W - 1) {1'b0}}, prod_i[SHIFT-1]};
      assign u_q = prod_q[PROD_W-1:SHIFT] + {{(U_W - 1) {1'b0}}, prod_q[SHIFT-1]};

      assign u_data[b*U_CPLX_W+:U_CPLX_W] = {u_q, u_i};
    end
  endgenerate

endmodule
