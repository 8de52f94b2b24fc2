// Lagrange fractional-delay taps

`include "lsbf_defs.vh"

module lsbf_lagrange #(
    parameter N_TAP = 3
) (
    input  wire                    clk,
    // One tap needs neither the delay nor its index
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            16:0] delay,
    input  wire [             2:0] tap,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`LSBF_LTAP_W-1:0] value
);

  localparam LTAP_W = `LSBF_LTAP_W;
  localparam T_W = 24;
  localparam F_W = 20;
  localparam N_FACTOR = (N_TAP > 1) ? N_TAP - 1 : 1;
  localparam integer CENTRE_INT = (N_TAP - 1) * 32768;
  localparam [F_W-1:0] CENTRE = CENTRE_INT[F_W-1:0];

  // Reciprocal of the tap's denominator, 2^20 scale, rounded half away from zero
  function [T_W-1:0] tap_scale;
    input integer k;
    integer m;
    integer q;
    integer q_abs;
    integer scale;
    begin
      q = 1;
      for (m = 0; m < N_TAP; m = m + 1) begin
        if (m != k) q = q * (k - m);
      end
      q_abs = (q < 0) ? -q : q;
      scale = (2097152 + q_abs) / (2 * q_abs);
      if (q < 0) scale = -scale;
      tap_scale = scale[T_W-1:0];
    end
  endfunction

  genvar j;

  generate
    if (N_TAP == 1) begin : g_single
      reg [LTAP_W-1:0] value_reg[0:1];

      // Pass unity with the latency of the chain
      always @(posedge clk) begin
        value_reg[0] <= 18'sd65536;
        value_reg[1] <= value_reg[0];
      end

      assign value = value_reg[1];
    end else begin : g_chain
      wire signed [F_W-1:0] position = {{(F_W - 17) {delay[16]}}, delay} + CENTRE;
      wire        [F_W-1:0] below                                                 [1:N_FACTOR];
      wire        [F_W-1:0] above                                                 [1:N_FACTOR];
      wire        [T_W-1:0] product_stage                                         [0:N_FACTOR];
      reg         [T_W-1:0] scale_reg;
      reg         [F_W-1:0] factor_reg                                            [1:N_FACTOR];
      reg         [T_W-1:0] scale_pick;
      integer               k;

      // Pick the tap's scale
      always @(*) begin
        scale_pick = {T_W{1'b0}};
        for (k = 0; k < N_TAP; k = k + 1) begin
          if (tap == k[2:0]) scale_pick = tap_scale(k);
        end
      end

      // Form each factor D - m, skipping m = tap
      always @(posedge clk) begin
        scale_reg <= scale_pick;
      end

      for (j = 1; j <= N_FACTOR; j = j + 1) begin : g_factor
        localparam [F_W-1:0] BELOW = (j - 1) * 65536;
        localparam [F_W-1:0] ABOVE = j * 65536;
        localparam [2:0] INDEX = j;

        assign below[j] = position - BELOW;
        assign above[j] = position - ABOVE;

        always @(posedge clk) begin
          factor_reg[j] <= (tap >= INDEX) ? below[j] : above[j];
        end
      end

      assign product_stage[0] = scale_reg;

      // Multiply in the factors, one per two cycles
      for (j = 1; j <= N_FACTOR; j = j + 1) begin : g_step
        wire [F_W-1:0] factor_late;
        // Bits above and below the 2^-20 scale carry nothing
        /* verilator lint_off UNUSEDSIGNAL */
        wire [T_W+F_W-1:0] product;
        /* verilator lint_on UNUSEDSIGNAL */

        lsbf_delay #(
            .WIDTH(F_W),
            .DEPTH(2 * (j - 1)),
            .RESET(0)
        ) u_factor_delay (
            .clk     (clk),
            .rst_n   (1'b1),
            .in_data (factor_reg[j]),
            .out_data(factor_late)
        );

        lsbf_coef_gen_mul #(
            .A_W  (T_W),
            .B_W  (F_W),
            .ROUND(15)
        ) u_mul (
            .clk(clk),
            .a(product_stage[j-1]),
            .b(factor_late),
            .b_copy(factor_late),
            .p(product)
        );

        assign product_stage[j] = product[16+T_W-1:16];
      end

      // Round to Q2.16
      wire signed [T_W-1:0] last = product_stage[N_FACTOR];
      wire signed [T_W-1:0] rounded_wide = (last + 24'sd8) >>> 4;
      reg [LTAP_W-1:0] value_reg;

      always @(posedge clk) begin
        if (rounded_wide > 24'sd131071) value_reg <= 18'h1FFFF;
        else if (rounded_wide < -24'sd131072) value_reg <= 18'h20000;
        else value_reg <= rounded_wide[LTAP_W-1:0];
      end

      assign value = value_reg;
    end
  endgenerate

endmodule
