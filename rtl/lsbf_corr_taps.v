// Correlator copy of the Lagrange taps

`include "lsbf_defs.vh"

module lsbf_corr_taps #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4,
    parameter N_TAP  = 3
) (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        ctl_rst,
    input  wire                                        lag_wr_en,
    input  wire [                                 1:0] lag_wr_beam,
    input  wire [                                 4:0] lag_wr_elem,
    input  wire [                                 2:0] lag_wr_tap,
    input  wire [                    `LSBF_LTAP_W-1:0] lag_wr_data,
    output wire [`LSBF_LTAP_W*N_BEAM*N_ELEM*N_TAP-1:0] taps
);

  localparam LTAP_W = `LSBF_LTAP_W;
  localparam ENTRIES = N_BEAM * N_ELEM * N_TAP;

  // Tap of zero element delay, rounded as the generator's pipeline rounds it
  // Evaluated at elaboration only, in integer widths.
  /* verilator lint_off WIDTHEXPAND */
  function integer zero_tap;
    input integer k;
    integer m;
    integer q;
    integer q_abs;
    reg signed [63:0] t;
    reg signed [63:0] position;
    begin
      if (N_TAP == 1) begin
        zero_tap = 65536;
      end else begin
        q = 1;
        for (m = 0; m < N_TAP; m = m + 1) begin
          if (m != k) q = q * (k - m);
        end
        q_abs = (q < 0) ? -q : q;
        t = (2097152 + q_abs) / (2 * q_abs);
        if (q < 0) t = -t;
        position = (N_TAP - 1) * 32768;
        for (m = 0; m < N_TAP; m = m + 1) begin
          if (m != k) t = (t * (position - m * 65536) + 32768) >>> 16;
        end
        t = (t + 8) >>> 4;
        zero_tap = t[31:0];
      end
    end
  endfunction
  /* verilator lint_on WIDTHEXPAND */

  genvar entry;

  // Write each tap in the cycle the generator's stream carries it
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_tap
      localparam TAP = entry % N_TAP;
      localparam ELEM = (entry / N_TAP) % N_ELEM;
      localparam BEAM = entry / (N_TAP * N_ELEM);
      localparam integer ZERO_INT = zero_tap(TAP);
      localparam [LTAP_W-1:0] ZERO = ZERO_INT[LTAP_W-1:0];

      reg [LTAP_W-1:0] tap_reg;

      always @(posedge clk) begin
        if (!rst_n || ctl_rst) begin
          tap_reg <= ZERO;
        end else if (lag_wr_en && lag_wr_beam == BEAM[1:0] && lag_wr_elem == ELEM[4:0] &&
                     lag_wr_tap == TAP[2:0]) begin
          tap_reg <= lag_wr_data;
        end
      end

      assign taps[entry*LTAP_W+:LTAP_W] = tap_reg;
    end
  endgenerate

endmodule
