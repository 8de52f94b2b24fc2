// Train position and velocity extrapolation

`include "lsbf_defs.vh"

module lsbf_geo_extrap (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire [   `LSBF_DATA_W-1:0] age,
    input  wire [   `LSBF_DATA_W-1:0] rec_pos,
    input  wire [   `LSBF_DATA_W-1:0] rec_vel,
    input  wire [   `LSBF_DATA_W-1:0] rec_acc,
    input  wire [`LSBF_GEO_INV_W-1:0] inv_rate,
    input  wire [                4:0] rate_msb,
    output wire                       done,
    output wire [`LSBF_GEO_POS_W-1:0] pos_ext,
    output wire [   `LSBF_DATA_W-1:0] vel_floor,
    output wire [ `LSBF_GEO_OP_W-1:0] vel_square,
    output wire [   `LSBF_DATA_W-1:0] pred_pos,
    output wire [   `LSBF_DATA_W-1:0] pred_vel
);

  // Internal units: tau in 2^-27 s, tau^2 in 2^-21 s^2, position in 2^-24 m,
  // velocity in 2^-24 m/s, velocity squared in 2^-16 m^2/s^2.
  localparam DATA_W = `LSBF_DATA_W;
  localparam OP_W = `LSBF_GEO_OP_W;
  localparam POS_W = `LSBF_GEO_POS_W;
  localparam INV_W = `LSBF_GEO_INV_W;
  localparam AGE_W = DATA_W + 1;
  localparam TAU_PROD_W = AGE_W + INV_W + 1;
  localparam WIDE_W = DATA_W + OP_W;
  localparam SQUARE_W = 2 * OP_W;
  localparam POS_HALF = POS_W / 2;
  localparam VEL_SQ_W = 2 * DATA_W;
  localparam signed [OP_W-1:0] OP_MAX = {1'b0, {(OP_W - 1) {1'b1}}};
  localparam signed [DATA_W-1:0] DATA_MAX = {1'b0, {(DATA_W - 1) {1'b1}}};
  localparam signed [DATA_W-1:0] DATA_MIN = {1'b1, {(DATA_W - 1) {1'b0}}};
  // Steps launched together take the valid of one of them, and each keeps
  // only the product bits of its own operand widths
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [           2:0] first_share_valid;
  wire        [           1:0] second_share_valid;
  wire                         third_share_valid;
  wire                         first_share_tag;
  wire                         second_share_tag;
  wire                         third_share_tag;
  wire        [          67:0] first_share_product;
  wire        [          67:0] second_share_product;
  wire        [          67:0] third_share_product;
  wire                         round_vel_out_valid;
  wire                         round_vel_out_tag;
  /* verilator lint_on UNUSEDSIGNAL */


  wire                         tau_prod_valid;
  wire        [TAU_PROD_W-1:0] tau_prod;
  reg                          tau_valid_reg;
  reg         [      OP_W-1:0] tau_reg;
  wire        [TAU_PROD_W-1:0] tau_shifted = tau_prod >> (rate_msb - 5'd3);

  wire                         first_valid;
  wire        [    WIDE_W-1:0] vel_tau;
  wire        [    WIDE_W-1:0] acc_tau;
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [  SQUARE_W-1:0] tau_square;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                          first_valid_reg;
  reg         [     POS_W-1:0] pos_partial_reg;
  reg         [     POS_W-1:0] vel_ext_reg;
  reg         [      OP_W-1:0] tau_square_reg;
  reg         [    DATA_W-1:0] vel_floor_reg;

  wire                         second_valid;
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [    WIDE_W-1:0] acc_tau_square;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [  VEL_SQ_W-1:0] vel_product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                          done_reg;
  reg         [     POS_W-1:0] pos_ext_reg;
  reg         [      OP_W-1:0] vel_square_reg;
  reg         [    DATA_W-1:0] pred_pos_reg;

  wire        [     POS_W-1:0] vel_ext_next;
  wire signed [     POS_W-1:0] vel_floor_wide;

  // Scale the age to seconds
  always @(posedge clk) begin
    if (!rst_n) begin
      tau_valid_reg <= 1'b0;
    end else begin
      tau_valid_reg <= tau_prod_valid;
    end
  end

  always @(posedge clk) begin
    if (tau_prod_valid) begin
      if (tau_shifted > {{(TAU_PROD_W - OP_W) {1'b0}}, OP_MAX}) tau_reg <= OP_MAX;
      else tau_reg <= tau_shifted[OP_W-1:0];
    end
  end

  // Add the linear terms
  // Each add picks its upper half by the carry of the lower half. The upper
  // sums are kept apart, so synthesis cannot fold them back into one carry
  // chain of 48 bits.
  wire [POS_W-1:0] vel_start = {{(POS_W - DATA_W - 8) {rec_vel[DATA_W-1]}}, rec_vel, 8'd0};
  wire [POS_W-1:0] vel_step = {acc_tau[WIDE_W-1], acc_tau[WIDE_W-1:19]};
  wire [POS_HALF:0] vel_low = {1'b0, vel_start[POS_HALF-1:0]} + {1'b0, vel_step[POS_HALF-1:0]};
  (* keep *) wire [POS_HALF-1:0] vel_high_plain = vel_start[POS_W-1:POS_HALF] +
      vel_step[POS_W-1:POS_HALF];
  (* keep *) wire [POS_HALF-1:0] vel_high_up = vel_start[POS_W-1:POS_HALF] +
      vel_step[POS_W-1:POS_HALF] + 1'b1;

  wire [POS_W-1:0] pos_start = {{(POS_W - DATA_W - 14) {rec_pos[DATA_W-1]}}, rec_pos, 14'd0};
  wire [POS_W-1:0] pos_step = {vel_tau[WIDE_W-1], vel_tau[WIDE_W-1:19]};
  wire [POS_HALF:0] part_low = {1'b0, pos_start[POS_HALF-1:0]} + {1'b0, pos_step[POS_HALF-1:0]};
  (* keep *) wire [POS_HALF-1:0] part_high_plain = pos_start[POS_W-1:POS_HALF] +
      pos_step[POS_W-1:POS_HALF];
  (* keep *) wire [POS_HALF-1:0] part_high_up = pos_start[POS_W-1:POS_HALF] +
      pos_step[POS_W-1:POS_HALF] + 1'b1;

  assign vel_ext_next   = {vel_low[POS_HALF] ? vel_high_up : vel_high_plain, vel_low[POS_HALF-1:0]};
  assign vel_floor_wide = $signed(vel_ext_next) >>> 8;

  // The floored velocity fits its word when its bits above the word all copy
  // its sign, which judges the limits without a wide compare
  wire vel_fits = vel_floor_wide[POS_W-1:DATA_W-1] == {(POS_W - DATA_W + 1) {1'b0}} ||
      vel_floor_wide[POS_W-1:DATA_W-1] == {(POS_W - DATA_W + 1) {1'b1}};

  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg <= 1'b0;
    end else begin
      first_valid_reg <= first_valid;
    end
  end

  // Hold the terms, because the shared multipliers go on to other steps
  always @(posedge clk) begin
    if (first_valid) begin
      pos_partial_reg <= {
        part_low[POS_HALF] ? part_high_up : part_high_plain, part_low[POS_HALF-1:0]
      };
      vel_ext_reg <= vel_ext_next;
      if (tau_square[SQUARE_W-1:33] > {{(SQUARE_W - 33 - OP_W) {1'b0}}, OP_MAX})
        tau_square_reg <= OP_MAX;
      else tau_square_reg <= tau_square[33+:OP_W];
      if (vel_fits) vel_floor_reg <= vel_floor_wide[DATA_W-1:0];
      else if (vel_floor_wide[POS_W-1]) vel_floor_reg <= DATA_MIN;
      else vel_floor_reg <= DATA_MAX;
    end
  end


  // Round the velocity for readback
  lsbf_geo_round #(
      .IN_W    (POS_W),
      .OUT_W   (DATA_W),
      .SHIFT_W (4),
      .UNSIGNED(0),
      .TAG_W   (1)
  ) u_round_vel (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (first_valid_reg),
      .in_tag   (1'b0),
      .in_value (vel_ext_reg),
      .in_shift (4'd8),
      .out_valid(round_vel_out_valid),
      .out_tag  (round_vel_out_tag),
      .out_value(pred_vel)
  );

  // Add the quadratic term, the acceleration halved on the way
  // The add selects its upper half by the carry of the lower half. Both
  // upper sums are kept apart, so synthesis cannot fold them back into one
  // carry chain of 48 bits.
  wire [POS_HALF:0] pos_low = {1'b0, pos_partial_reg[POS_HALF-1:0]} +
      {1'b0, acc_tau_square[14+:POS_HALF]};
  (* keep *) wire [POS_HALF-1:0] pos_high_plain = pos_partial_reg[POS_W-1:POS_HALF] +
      acc_tau_square[14+POS_HALF+:POS_W-POS_HALF];
  (* keep *) wire [POS_HALF-1:0] pos_high_up = pos_partial_reg[POS_W-1:POS_HALF] +
      acc_tau_square[14+POS_HALF+:POS_W-POS_HALF] + 1'b1;
  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= second_valid;
    end
  end

  always @(posedge clk) begin
    if (second_valid) begin
      pos_ext_reg <= {pos_low[POS_HALF] ? pos_high_up : pos_high_plain, pos_low[POS_HALF-1:0]};
      if (vel_product[VEL_SQ_W-1:16] > {{(VEL_SQ_W - 16 - OP_W) {1'b0}}, OP_MAX})
        vel_square_reg <= OP_MAX;
      else vel_square_reg <= vel_product[16+:OP_W];
    end
  end

  always @(posedge clk) begin
    if (done_reg)
      pred_pos_reg <= pos_ext_reg[14+:DATA_W] + {{(DATA_W - 1) {1'b0}}, pos_ext_reg[13]};
  end


  // Form tau, then v tau, a tau and tau^2, then a tau^2 and the squared
  // velocity, on three multipliers shared by the steps
  wire [33:0] age_wide = {2'b00, age};
  wire [33:0] inv_wide = {{(34 - INV_W) {1'b0}}, inv_rate};
  wire [33:0] vel_wide = {{(34 - DATA_W) {rec_vel[DATA_W-1]}}, rec_vel};
  wire [33:0] acc_wide = {{(34 - DATA_W) {rec_acc[DATA_W-1]}}, rec_acc};
  wire [33:0] floor_wide = {{(34 - DATA_W) {vel_floor_reg[DATA_W-1]}}, vel_floor_reg};

  lsbf_geo_mul_share #(
      .N_OP (3),
      .TAG_W(1)
  ) u_mul_first (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  ({first_valid_reg, tau_valid_reg, start}),
      .req_tag    (3'd0),
      .req_a      ({acc_wide, vel_wide, age_wide}),
      .req_b      ({tau_square_reg, tau_reg, inv_wide}),
      .out_valid  (first_share_valid),
      .out_tag    (first_share_tag),
      .out_product(first_share_product)
  );

  lsbf_geo_mul_share #(
      .N_OP (2),
      .TAG_W(1)
  ) u_mul_second (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  ({first_valid_reg, tau_valid_reg}),
      .req_tag    (2'd0),
      .req_a      ({floor_wide, acc_wide}),
      .req_b      ({floor_wide, tau_reg}),
      .out_valid  (second_share_valid),
      .out_tag    (second_share_tag),
      .out_product(second_share_product)
  );

  lsbf_geo_mul_share #(
      .N_OP (1),
      .TAG_W(1)
  ) u_mul_third (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (tau_valid_reg),
      .req_tag    (1'b0),
      .req_a      (tau_reg),
      .req_b      (tau_reg),
      .out_valid  (third_share_valid),
      .out_tag    (third_share_tag),
      .out_product(third_share_product)
  );

  assign tau_prod_valid = first_share_valid[0];
  assign tau_prod       = first_share_product[TAU_PROD_W-1:0];
  assign first_valid    = first_share_valid[1];
  assign vel_tau        = first_share_product[WIDE_W-1:0];
  assign second_valid   = first_share_valid[2];
  assign acc_tau_square = first_share_product[WIDE_W-1:0];
  assign acc_tau        = second_share_product[WIDE_W-1:0];
  assign vel_product    = second_share_product[VEL_SQ_W-1:0];
  assign tau_square     = third_share_product[SQUARE_W-1:0];

  assign done           = done_reg;
  assign pos_ext        = pos_ext_reg;
  assign vel_floor      = vel_floor_reg;
  assign vel_square     = vel_square_reg;
  assign pred_pos       = pred_pos_reg;

endmodule
