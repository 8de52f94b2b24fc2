// Generator Lagrange taps for the correlator

`include "lsbf_defs.vh"

module lsbf_coef_gen_lag #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4,
    parameter N_TAP  = 3
) (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        ctl_rst,
    input  wire                                        write,
    input  wire [                                 1:0] beam,
    input  wire [                                 4:0] elem,
    input  wire [                                 2:0] tap,
    input  wire [                    `LSBF_LTAP_W-1:0] value,
    output wire [`LSBF_LTAP_W*N_BEAM*N_ELEM*N_TAP-1:0] lag_taps
);

  localparam LTAP_W = `LSBF_LTAP_W;
  localparam LAG_ENTRY_N = N_BEAM * N_ELEM * N_TAP;

  // Tap of zero element delay, as the pipeline computes it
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

  // Lagrange taps of every beam, zero delay until the first run
  generate
    for (entry = 0; entry < LAG_ENTRY_N; entry = entry + 1) begin : g_lag
      localparam TAP = entry % N_TAP;
      localparam ELEM = (entry / N_TAP) % N_ELEM;
      localparam BEAM = entry / (N_TAP * N_ELEM);
      localparam integer ZERO_INT = zero_tap(TAP);
      localparam [LTAP_W-1:0] ZERO = ZERO_INT[LTAP_W-1:0];

      reg [LTAP_W-1:0] lag_reg;

      always @(posedge clk) begin
        if (!rst_n || ctl_rst) begin
          lag_reg <= ZERO;
        end else if (write && beam == BEAM[1:0] && elem == ELEM[4:0] && tap == TAP[2:0]) begin
          lag_reg <= value;
        end
      end

      assign lag_taps[entry*LTAP_W+:LTAP_W] = lag_reg;
    end
  endgenerate

endmodule
