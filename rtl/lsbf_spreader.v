// Transmit spreader

`include "lsbf_defs.vh"

module lsbf_spreader #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4,
    parameter N_TAP  = 3
) (
    input  wire                                             clk,
    input  wire                                             rst_n,
    input  wire                                             tx_rst,
    input  wire                                             tx_en,
    input  wire [                               N_BEAM-1:0] s_tx_tvalid,
    output wire [                               N_BEAM-1:0] s_tx_tready,
    input  wire [                  `LSBF_CPLX_W*N_BEAM-1:0] s_tx_tdata,
    input  wire [                          `LSBF_MAP_W-1:0] beam_map,
    input  wire [                               N_BEAM-1:0] tx_conj,
    input  wire [                `LSBF_SINCOS_W*N_BEAM-1:0] nco_cos,
    input  wire [                `LSBF_SINCOS_W*N_BEAM-1:0] nco_sin,
    input  wire [`LSBF_COEF_CPLX_W*N_BEAM*N_ELEM*N_TAP-1:0] tx_coef,
    input  wire [                   `LSBF_TXG_W*N_BEAM-1:0] tx_gain,
    input  wire [                  `LSBF_GAIN_W*N_ELEM-1:0] cfg_txcal_i,
    input  wire [                  `LSBF_GAIN_W*N_ELEM-1:0] cfg_txcal_q,
    output wire [                               N_ELEM-1:0] m_elem_tvalid,
    output wire [                  `LSBF_CPLX_W*N_ELEM-1:0] m_elem_tdata,
    output wire                                             ev_tx_underflow
);

  localparam CPLX_W = `LSBF_CPLX_W;
  localparam U_CPLX_W = `LSBF_TX_U_CPLX_W;
  localparam COEF_CPLX_W = `LSBF_COEF_CPLX_W;
  localparam CAL_W = `LSBF_GAIN_W;
  localparam U_LINE_W = U_CPLX_W * N_BEAM;
  localparam ELEM_TERMS = N_BEAM * N_TAP;

  genvar beam;
  genvar elem;

  // Take the samples and route them to the beams
  wire                     taken;
  wire [CPLX_W*N_BEAM-1:0] v_data;

  lsbf_tx_input #(
      .N_BEAM(N_BEAM)
  ) u_input (
      .clk            (clk),
      .rst_n          (rst_n),
      .tx_rst         (tx_rst),
      .tx_en          (tx_en),
      .s_tx_tvalid    (s_tx_tvalid),
      .s_tx_tready    (s_tx_tready),
      .s_tx_tdata     (s_tx_tdata),
      .beam_map       (beam_map),
      .taken          (taken),
      .v_data         (v_data),
      .ev_tx_underflow(ev_tx_underflow)
  );

  // Pre-rotate each beam
  wire [U_LINE_W-1:0] u_data;

  lsbf_tx_rotator #(
      .N_BEAM(N_BEAM)
  ) u_rotator (
      .clk    (clk),
      .v_data (v_data),
      .nco_cos(nco_cos),
      .nco_sin(nco_sin),
      .tx_conj(tx_conj),
      .u_data (u_data)
  );

  // Spread onto every element
  generate
    for (elem = 0; elem < N_ELEM; elem = elem + 1) begin : g_elem
      wire [COEF_CPLX_W*ELEM_TERMS-1:0] elem_coef;

      // Gather this element's coefficients, bank layout (b*N_ELEM+e)*N_TAP+k
      for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_coef
        assign elem_coef[beam*N_TAP*COEF_CPLX_W+:N_TAP*COEF_CPLX_W] =
            tx_coef[(beam*N_ELEM+elem)*N_TAP*COEF_CPLX_W+:N_TAP*COEF_CPLX_W];
      end

      lsbf_tx_element #(
          .N_BEAM(N_BEAM),
          .N_TAP (N_TAP)
      ) u_element (
          .clk     (clk),
          .u_data  (u_data),
          .coef    (elem_coef),
          .gain    (tx_gain),
          .cal_i   (cfg_txcal_i[elem*CAL_W+:CAL_W]),
          .cal_q   (cfg_txcal_q[elem*CAL_W+:CAL_W]),
          .out_data(m_elem_tdata[elem*CPLX_W+:CPLX_W])
      );
    end
  endgenerate

  // Carry the valid bit beside the data, cleared by the transmit reset
  wire valid_clear_n = rst_n && !tx_rst;
  wire out_valid;

  lsbf_delay #(
      .WIDTH(1),
      .DEPTH(`LSBF_LAT_TX - 1),
      .RESET(1)
  ) u_valid (
      .clk     (clk),
      .rst_n   (valid_clear_n),
      .in_data (taken),
      .out_data(out_valid)
  );

  assign m_elem_tvalid = {N_ELEM{out_valid}};

endmodule
