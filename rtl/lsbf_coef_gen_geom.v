// Steering phase and element delay

`include "lsbf_defs.vh"

module lsbf_coef_gen_geom (
    input  wire                            clk,
    input  wire [         `LSBF_POS_W-1:0] pos_x,
    input  wire [         `LSBF_POS_W-1:0] pos_y,
    input  wire [         `LSBF_DIR_W-1:0] u_new,
    input  wire [         `LSBF_DIR_W-1:0] v_new,
    input  wire [     `LSBF_CARRIER_W-1:0] carrier_new,
    input  wire [     `LSBF_CARRIER_W-1:0] carrier_new_copy,
    input  wire [         `LSBF_DIR_W-1:0] u_old,
    input  wire [         `LSBF_DIR_W-1:0] v_old,
    input  wire [     `LSBF_CARRIER_W-1:0] carrier_old,
    input  wire [     `LSBF_CARRIER_W-1:0] carrier_old_copy,
    input  wire [      `LSBF_FS_REF_W-1:0] fs_ref,
    input  wire [    2*`LSBF_FS_REF_W-1:0] fs_ref_copy,
    output wire [`LSBF_CORDIC_ANGLE_W-1:0] phase_new,
    output wire [`LSBF_CORDIC_ANGLE_W-1:0] phase_old,
    output wire [                    16:0] delay
);

  localparam POS_W = `LSBF_POS_W;
  localparam DIR_W = `LSBF_DIR_W;
  localparam CARRIER_W = `LSBF_CARRIER_W;
  localparam FS_W = `LSBF_FS_REF_W;
  localparam ANGLE_W = `LSBF_CORDIC_ANGLE_W;
  localparam TERM_W = POS_W + DIR_W;
  localparam PATH_W = TERM_W + 1;
  localparam PHASE_PROD_W = PATH_W + CARRIER_W + 1;
  localparam DELAY_PROD_W = PATH_W + FS_W + 1;
  localparam DELAY_RAW_W = DELAY_PROD_W - 34;

  // Path products, one per direction term
  reg signed [TERM_W-1:0] xu_new_reg;
  reg signed [TERM_W-1:0] yv_new_reg;
  reg signed [TERM_W-1:0] xu_old_reg;
  reg signed [TERM_W-1:0] yv_old_reg;

  always @(posedge clk) begin
    xu_new_reg <= $signed(pos_x) * $signed(u_new);
    yv_new_reg <= $signed(pos_y) * $signed(v_new);
    xu_old_reg <= $signed(pos_x) * $signed(u_old);
    yv_old_reg <= $signed(pos_y) * $signed(v_old);
  end

  // Sum the path lengths, 2^-26 wavelengths
  // The new path is registered once for the phase and once for the delay,
  // so no path register drives both multipliers.
  wire signed [PATH_W-1:0] path_new_sum = {xu_new_reg[TERM_W-1], xu_new_reg} +
      {yv_new_reg[TERM_W-1], yv_new_reg};
  (* keep *) reg signed [PATH_W-1:0] path_new_reg;
  (* keep *) reg signed [PATH_W-1:0] path_delay_reg;
  reg signed [PATH_W-1:0] path_old_reg;

  always @(posedge clk) begin
    path_new_reg   <= path_new_sum;
    path_delay_reg <= path_new_sum;
    path_old_reg   <= {xu_old_reg[TERM_W-1], xu_old_reg} + {yv_old_reg[TERM_W-1], yv_old_reg};
  end

  // Scale by carrier and sample rate, rounding terms included
  // Only the turns modulo one and the rounded delay are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PHASE_PROD_W-1:0] phase_new_prod;
  wire [PHASE_PROD_W-1:0] phase_old_prod;
  wire [DELAY_PROD_W-1:0] delay_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  lsbf_coef_gen_mul #(
      .A_W  (PATH_W),
      .B_W  (CARRIER_W + 1),
      .ROUND(15)
  ) u_phase_new (
      .clk(clk),
      .a(path_new_reg),
      .b({1'b0, carrier_new}),
      .b_copy({1'b0, carrier_new_copy}),
      .p(phase_new_prod)
  );

  lsbf_coef_gen_mul #(
      .A_W  (PATH_W),
      .B_W  (CARRIER_W + 1),
      .ROUND(15)
  ) u_phase_old (
      .clk(clk),
      .a(path_old_reg),
      .b({1'b0, carrier_old}),
      .b_copy({1'b0, carrier_old_copy}),
      .p(phase_old_prod)
  );

  lsbf_coef_gen_mul #(
      .A_W  (PATH_W),
      .B_W  (FS_W + 1),
      .SPLIT(3),
      .ROUND(33)
  ) u_delay (
      .clk(clk),
      .a(path_delay_reg),
      .b({1'b0, fs_ref}),
      .b_copy({1'b0, fs_ref_copy[FS_W+:FS_W], 1'b0, fs_ref_copy[0+:FS_W]}),
      .p(delay_prod)
  );

  // Keep the turns modulo one and clamp the delay to half a sample
  localparam signed [DELAY_RAW_W-1:0] DELAY_MAX = 32768;
  localparam signed [DELAY_RAW_W-1:0] DELAY_MIN = -32768;

  wire signed [DELAY_RAW_W-1:0] delay_raw = delay_prod[DELAY_PROD_W-1:34];
  wire delay_high = delay_raw > DELAY_MAX;
  wire delay_low = delay_raw < DELAY_MIN;

  reg [ANGLE_W-1:0] phase_new_reg;
  reg [ANGLE_W-1:0] phase_old_reg;
  reg [16:0] delay_reg;

  always @(posedge clk) begin
    phase_new_reg <= phase_new_prod[16+ANGLE_W-1:16];
    phase_old_reg <= phase_old_prod[16+ANGLE_W-1:16];
    if (delay_high) delay_reg <= 17'sd32768;
    else if (delay_low) delay_reg <= -17'sd32768;
    else delay_reg <= delay_raw[16:0];
  end

  assign phase_new = phase_new_reg;
  assign phase_old = phase_old_reg;
  assign delay     = delay_reg;

endmodule
