// Range and normalized geometry of each beam

`include "lsbf_defs.vh"

module lsbf_geo_range #(
    parameter N_BEAM = 4
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               start,
    input  wire [        `LSBF_GEO_POS_W-1:0] pos_ext,
    input  wire [    `LSBF_DATA_W*N_BEAM-1:0] mast_x,
    input  wire [              24*N_BEAM-1:0] mast_y,
    input  wire [              24*N_BEAM-1:0] mast_h,
    input  wire [         `LSBF_GEO_OP_W-1:0] samples_per_m,
    output wire                               issue_valid,
    output wire [       `LSBF_GEO_BEAM_W-1:0] issue_tag,
    output wire                               recip_req_valid,
    output wire [      `LSBF_GEO_RECIP_W-1:0] recip_req_value,
    output wire [               7*N_BEAM-1:0] beam_exp,
    output wire [               2*N_BEAM-1:0] beam_jj,
    output wire [`LSBF_GEO_MANT_W*N_BEAM-1:0] beam_dxn,
    output wire [`LSBF_GEO_MANT_W*N_BEAM-1:0] beam_yn,
    output wire [   `LSBF_RANGE_W*N_BEAM-1:0] res_range,
    output wire [   `LSBF_RANGE_W*N_BEAM-1:0] res_delay
);

  // Lengths are in 2^-24 m. Each beam's vector (dx, y, h) is normalized by a
  // shared exponent so that its largest part lies in [2^27, 2^28), which
  // keeps the CORDIC width fixed for ranges from 2 m to thousands of km.
  localparam TAG_W = N_BEAM > 1 ? $clog2(N_BEAM) : 1;
  localparam DATA_W = `LSBF_DATA_W;
  localparam OP_W = `LSBF_GEO_OP_W;
  localparam POS_W = `LSBF_GEO_POS_W;
  localparam RECIP_W = `LSBF_GEO_RECIP_W;
  localparam MANT_W = `LSBF_GEO_MANT_W;
  localparam XY_W = `LSBF_GEO_XY_W;
  localparam ITER = `LSBF_GEO_ITER;
  localparam CORDIC_LAT = ITER + 1;
  localparam RANGE_W = `LSBF_RANGE_W;
  localparam OFF_W = 24;
  localparam DX_W = POS_W + 1;
  localparam DX_LOW_W = DX_W / 2;
  localparam MAG_W = POS_W;
  localparam EXP_W = 7;
  localparam MANT_LSB = DX_W - MANT_W;
  localparam MANT_MSB_POS = 27;
  localparam RN_W = 30;

  // CORDIC gain K of ITER iterations: K 2^30 and 2^32 / K^2
  localparam signed [XY_W-1:0] GAIN_Q30 = 32'sd1768195363;
  localparam signed [XY_W-1:0] INV_GAIN_SQ_Q32 = 32'sd1583795506;

  // The CORDIC's residual and angle are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [ XY_W-1:0] cordic_rho_out_y;
  wire    [     15:0] cordic_rho_out_angle;
  wire    [ XY_W-1:0] cordic_range_out_y;
  wire    [     15:0] cordic_range_out_angle;
  /* verilator lint_on UNUSEDSIGNAL */
  integer             b;

  // Issue one beam a cycle
  reg                 issue_active_reg;
  reg     [TAG_W-1:0] issue_tag_reg;
  localparam integer LAST_BEAM = N_BEAM - 1;
  localparam [TAG_W-1:0] LAST_TAG = LAST_BEAM[TAG_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_active_reg <= 1'b0;
      issue_tag_reg    <= {TAG_W{1'b0}};
    end else if (start) begin
      issue_active_reg <= 1'b1;
      issue_tag_reg    <= {TAG_W{1'b0}};
    end else if (issue_active_reg) begin
      issue_active_reg <= issue_tag_reg != LAST_TAG;
      issue_tag_reg    <= issue_tag_reg + 1'b1;
    end
  end

  // Select the issued beam's entry
  reg                     s0_valid_reg;
  reg        [ TAG_W-1:0] s0_tag_reg;
  reg signed [DATA_W-1:0] s0_x_reg;
  reg signed [ OFF_W-1:0] s0_y_reg;
  reg signed [ OFF_W-1:0] s0_h_reg;

  always @(posedge clk) begin
    s0_tag_reg <= issue_tag_reg;
    s0_x_reg   <= mast_x[issue_tag_reg*DATA_W+:DATA_W];
    s0_y_reg   <= mast_y[issue_tag_reg*OFF_W+:OFF_W];
    s0_h_reg   <= mast_h[issue_tag_reg*OFF_W+:OFF_W];
  end

  // Subtract the train from the mast
  reg s1_valid_reg;
  reg [TAG_W-1:0] s1_tag_reg;
  reg signed [DX_W-1:0] s1_dx_reg;
  reg signed [DX_W-1:0] s1_y_reg;
  reg signed [DX_W-1:0] s1_h_reg;

  // The upper half of the difference is picked by the borrow of the lower
  // half. Both upper differences are kept apart, so synthesis cannot fold
  // them back into one borrow chain of 49 bits.
  wire [DX_W-1:0] mast_x_wide = {{(DX_W - DATA_W - 14) {s0_x_reg[DATA_W-1]}}, s0_x_reg, 14'd0};
  wire [DX_W-1:0] train_x_wide = {pos_ext[POS_W-1], pos_ext};
  wire [DX_LOW_W:0] dx_low = {1'b0, mast_x_wide[DX_LOW_W-1:0]} - {1'b0, train_x_wide[DX_LOW_W-1:0]};
  (* keep *) wire [DX_W-DX_LOW_W-1:0] dx_high = mast_x_wide[DX_W-1:DX_LOW_W] -
      train_x_wide[DX_W-1:DX_LOW_W];
  (* keep *) wire [DX_W-DX_LOW_W-1:0] dx_high_borrow = mast_x_wide[DX_W-1:DX_LOW_W] -
      train_x_wide[DX_W-1:DX_LOW_W] - 1'b1;

  always @(posedge clk) begin
    s1_tag_reg <= s0_tag_reg;
    s1_dx_reg  <= {dx_low[DX_LOW_W] ? dx_high_borrow : dx_high, dx_low[DX_LOW_W-1:0]};
    s1_y_reg   <= {{(DX_W - OFF_W - 14) {s0_y_reg[OFF_W-1]}}, s0_y_reg, 14'd0};
    s1_h_reg   <= {{(DX_W - OFF_W - 14) {s0_h_reg[OFF_W-1]}}, s0_h_reg, 14'd0};
  end

  // Find the magnitude's leading one
  reg                     s2_valid_reg;
  reg         [TAG_W-1:0] s2_tag_reg;
  reg signed  [ DX_W-1:0] s2_dx_reg;
  reg signed  [ DX_W-1:0] s2_y_reg;
  reg signed  [ DX_W-1:0] s2_h_reg;
  reg         [MAG_W-1:0] s2_mag_reg;

  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ DX_W-1:0] abs_dx = s1_dx_reg[DX_W-1] ? -s1_dx_reg : s1_dx_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ DX_W-1:0] abs_y = s1_y_reg[DX_W-1] ? -s1_y_reg : s1_y_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ DX_W-1:0] abs_h = s1_h_reg[DX_W-1] ? -s1_h_reg : s1_h_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    s2_tag_reg <= s1_tag_reg;
    s2_dx_reg  <= s1_dx_reg;
    s2_y_reg   <= s1_y_reg;
    s2_h_reg   <= s1_h_reg;
    s2_mag_reg <= abs_dx[MAG_W-1:0] | abs_y[MAG_W-1:0] | abs_h[MAG_W-1:0];
  end

  reg                    s3_valid_reg;
  reg        [TAG_W-1:0] s3_tag_reg;
  reg signed [ DX_W-1:0] s3_dx_reg;
  reg signed [ DX_W-1:0] s3_y_reg;
  reg signed [ DX_W-1:0] s3_h_reg;
  reg        [      5:0] s3_lead_reg;
  reg        [      5:0] lead;
  integer                bit_index;

  always @* begin
    lead = 6'd0;
    for (bit_index = 0; bit_index < MAG_W; bit_index = bit_index + 1) begin
      if (s2_mag_reg[bit_index]) lead = bit_index[5:0];
    end
  end

  always @(posedge clk) begin
    s3_tag_reg  <= s2_tag_reg;
    s3_dx_reg   <= s2_dx_reg;
    s3_y_reg    <= s2_y_reg;
    s3_h_reg    <= s2_h_reg;
    s3_lead_reg <= lead;
  end

  // Normalize to the mantissas
  reg                      s4_valid_reg;
  reg         [ TAG_W-1:0] s4_tag_reg;
  reg signed  [MANT_W-1:0] s4_dxn_reg;
  reg signed  [MANT_W-1:0] s4_yn_reg;
  reg signed  [MANT_W-1:0] s4_hn_reg;
  reg signed  [ EXP_W-1:0] exp_arr                               [0:N_BEAM-1];
  reg signed  [MANT_W-1:0] dxn_arr                               [0:N_BEAM-1];
  reg signed  [MANT_W-1:0] yn_arr                                [0:N_BEAM-1];

  wire        [       5:0] left_shift = 6'd47 - s3_lead_reg;
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  DX_W-1:0] dx_shifted = s3_dx_reg <<< left_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  DX_W-1:0] y_shifted = s3_y_reg <<< left_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  DX_W-1:0] h_shifted = s3_h_reg <<< left_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    s4_tag_reg <= s3_tag_reg;
    s4_dxn_reg <= dx_shifted[DX_W-1:MANT_LSB];
    s4_yn_reg  <= y_shifted[DX_W-1:MANT_LSB];
    s4_hn_reg  <= h_shifted[DX_W-1:MANT_LSB];
    if (s3_valid_reg) begin
      exp_arr[s3_tag_reg] <= $signed({1'b0, s3_lead_reg}) - MANT_MSB_POS[EXP_W-1:0];
      dxn_arr[s3_tag_reg] <= dx_shifted[DX_W-1:MANT_LSB];
      yn_arr[s3_tag_reg]  <= y_shifted[DX_W-1:MANT_LSB];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_reg <= 1'b0;
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
    end else begin
      s0_valid_reg <= issue_active_reg;
      s1_valid_reg <= s0_valid_reg;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
    end
  end

  // Take the magnitude of offset and height, and scale dx by the gain
  wire       [       XY_W-1:0] rho_gain;
  wire                         rho_valid;
  wire       [      TAG_W-1:0] rho_tag;
  wire                         dxk_valid;
  wire       [      TAG_W-1:0] dxk_tag;
  wire       [MANT_W+XY_W-1:0] dxk_product;
  reg signed [       XY_W-1:0] dxk_arr     [0:N_BEAM-1];

  lsbf_cordic #(
      .XY_W   (XY_W),
      .ANGLE_W(16),
      .ITER   (ITER),
      .VECTOR (1)
  ) u_cordic_rho (
      .clk      (clk),
      .in_x     ({{(XY_W - MANT_W) {s4_yn_reg[MANT_W-1]}}, s4_yn_reg}),
      .in_y     ({{(XY_W - MANT_W) {s4_hn_reg[MANT_W-1]}}, s4_hn_reg}),
      .in_angle (16'd0),
      .out_x    (rho_gain),
      .out_y    (cordic_rho_out_y),
      .out_angle(cordic_rho_out_angle)
  );

  lsbf_delay #(
      .WIDTH(1 + TAG_W),
      .DEPTH(CORDIC_LAT),
      .RESET(1)
  ) u_rho_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({s4_valid_reg, s4_tag_reg}),
      .out_data({rho_valid, rho_tag})
  );


  always @(posedge clk) begin
    if (dxk_valid) dxk_arr[dxk_tag] <= {dxk_product[MANT_W+XY_W-1], dxk_product[MANT_W+XY_W-1:30]};
  end

  // Find the range times the squared gain
  wire [ XY_W-1:0] range_gain;
  wire             range_gain_valid;
  wire [TAG_W-1:0] range_gain_tag;

  lsbf_cordic #(
      .XY_W   (XY_W),
      .ANGLE_W(16),
      .ITER   (ITER),
      .VECTOR (1)
  ) u_cordic_range (
      .clk      (clk),
      .in_x     (dxk_arr[rho_tag]),
      .in_y     (rho_gain),
      .in_angle (16'd0),
      .out_x    (range_gain),
      .out_y    (cordic_range_out_y),
      .out_angle(cordic_range_out_angle)
  );

  lsbf_delay #(
      .WIDTH(1 + TAG_W),
      .DEPTH(CORDIC_LAT),
      .RESET(1)
  ) u_range_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({rho_valid, rho_tag}),
      .out_data({range_gain_valid, range_gain_tag})
  );

  // Normalize the range for the reciprocal
  reg               m_valid_reg;
  reg [RECIP_W-1:0] m_value_reg;
  reg [        1:0] jj_arr      [0:N_BEAM-1];
  reg [        1:0] jj;
  reg [   XY_W-1:0] m_shifted;

  always @* begin
    if (range_gain[30]) jj = 2'd2;
    else if (range_gain[29]) jj = 2'd1;
    else jj = 2'd0;
    m_shifted = range_gain >> (5 + jj);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= range_gain_valid;
    end
  end

  // A degenerate vector would leave the divisor unnormalized, so clamp it
  always @(posedge clk) begin
    if (m_shifted[RECIP_W-1]) m_value_reg <= m_shifted[RECIP_W-1:0];
    else m_value_reg <= {1'b1, {(RECIP_W - 1) {1'b0}}};
    if (range_gain_valid) jj_arr[range_gain_tag] <= jj;
  end

  assign recip_req_valid = m_valid_reg;
  assign recip_req_value = m_value_reg;

  // Round the range and form the delay
  wire rn_prod_valid;
  wire [TAG_W-1:0] rn_prod_tag;
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*XY_W-1:0] rn_product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg rn_valid_reg;
  reg [TAG_W-1:0] rn_tag_reg;
  reg [RN_W-1:0] rn_reg;
  wire delay_prod_valid;
  wire [TAG_W-1:0] delay_prod_tag;
  wire [RN_W+OP_W-1:0] delay_product;
  wire range_out_valid;
  wire [TAG_W-1:0] range_out_tag;
  wire [RANGE_W-1:0] range_out;
  wire delay_out_valid;
  wire [TAG_W-1:0] delay_out_tag;
  wire [RANGE_W-1:0] delay_out;
  reg [RANGE_W-1:0] range_arr[0:N_BEAM-1];
  reg [RANGE_W-1:0] delay_arr[0:N_BEAM-1];
  wire signed [EXP_W:0] rn_exp = {exp_arr[rn_tag_reg][EXP_W-1], exp_arr[rn_tag_reg]};
  wire signed [EXP_W:0] delay_exp = {exp_arr[delay_prod_tag][EXP_W-1], exp_arr[delay_prod_tag]};
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [EXP_W:0] range_shift = 8'sd20 - rn_exp;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [EXP_W:0] delay_shift = 8'sd45 - delay_exp;
  /* verilator lint_on UNUSEDSIGNAL */


  always @(posedge clk) begin
    if (!rst_n) begin
      rn_valid_reg <= 1'b0;
    end else begin
      rn_valid_reg <= rn_prod_valid;
    end
  end

  always @(posedge clk) begin
    rn_tag_reg <= rn_prod_tag;
    rn_reg     <= rn_product[32+:RN_W];
  end

  lsbf_geo_round #(
      .IN_W    (RN_W + 6),
      .OUT_W   (RANGE_W),
      .SHIFT_W (6),
      .UNSIGNED(1),
      .TAG_W   (TAG_W)
  ) u_round_range (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rn_valid_reg),
      .in_tag   (rn_tag_reg),
      .in_value ({rn_reg, 6'd0}),
      .in_shift (range_shift[5:0]),
      .out_valid(range_out_valid),
      .out_tag  (range_out_tag),
      .out_value(range_out)
  );


  lsbf_geo_round #(
      .IN_W    (RN_W + OP_W),
      .OUT_W   (RANGE_W),
      .SHIFT_W (7),
      .UNSIGNED(1),
      .TAG_W   (TAG_W)
  ) u_round_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (delay_prod_valid),
      .in_tag   (delay_prod_tag),
      .in_value (delay_product),
      .in_shift (delay_shift[6:0]),
      .out_valid(delay_out_valid),
      .out_tag  (delay_out_tag),
      .out_value(delay_out)
  );

  always @(posedge clk) begin
    if (range_out_valid) range_arr[range_out_tag] <= range_out;
    if (delay_out_valid) delay_arr[delay_out_tag] <= delay_out;
  end



  // Share one multiplier among the gain, range and delay steps, which the
  // CORDIC latencies keep apart
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] share_valid;
  wire [67:0] share_product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TAG_W-1:0] share_tag;
  wire [33:0] dxn_wide = {{(34 - MANT_W) {s4_dxn_reg[MANT_W-1]}}, s4_dxn_reg};
  wire [33:0] gain_wide = {{(34 - XY_W) {1'b0}}, GAIN_Q30};
  wire [33:0] range_wide = {{(34 - XY_W) {range_gain[XY_W-1]}}, range_gain};
  wire [33:0] inv_gain_wide = {{(34 - XY_W) {1'b0}}, INV_GAIN_SQ_Q32};
  wire [33:0] rn_wide = {{(34 - RN_W) {rn_reg[RN_W-1]}}, rn_reg};

  lsbf_geo_mul_share #(
      .N_OP (3),
      .TAG_W(TAG_W)
  ) u_mul_share (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  ({rn_valid_reg, range_gain_valid, s4_valid_reg}),
      .req_tag    ({rn_tag_reg, range_gain_tag, s4_tag_reg}),
      .req_a      ({rn_wide, range_wide, dxn_wide}),
      .req_b      ({samples_per_m, inv_gain_wide, gain_wide}),
      .out_valid  (share_valid),
      .out_tag    (share_tag),
      .out_product(share_product)
  );

  assign dxk_valid        = share_valid[0];
  assign dxk_tag          = share_tag;
  assign dxk_product      = share_product[MANT_W+XY_W-1:0];
  assign rn_prod_valid    = share_valid[1];
  assign rn_prod_tag      = share_tag;
  assign rn_product       = share_product[2*XY_W-1:0];
  assign delay_prod_valid = share_valid[2];
  assign delay_prod_tag   = share_tag;
  assign delay_product    = share_product[RN_W+OP_W-1:0];

  // Flatten what the Doppler and rate stages need
  reg [      7*N_BEAM-1:0] exp_flat;
  reg [      2*N_BEAM-1:0] jj_flat;
  reg [ MANT_W*N_BEAM-1:0] dxn_flat;
  reg [ MANT_W*N_BEAM-1:0] yn_flat;
  reg [RANGE_W*N_BEAM-1:0] range_flat;
  reg [RANGE_W*N_BEAM-1:0] delay_flat;

  always @* begin
    for (b = 0; b < N_BEAM; b = b + 1) begin
      exp_flat[b*EXP_W+:EXP_W]       = exp_arr[b];
      jj_flat[2*b+:2]                = jj_arr[b];
      dxn_flat[b*MANT_W+:MANT_W]     = dxn_arr[b];
      yn_flat[b*MANT_W+:MANT_W]      = yn_arr[b];
      range_flat[b*RANGE_W+:RANGE_W] = range_arr[b];
      delay_flat[b*RANGE_W+:RANGE_W] = delay_arr[b];
    end
  end

  assign issue_valid = issue_active_reg;
  assign issue_tag   = {{(`LSBF_GEO_BEAM_W - TAG_W) {1'b0}}, issue_tag_reg};
  assign beam_exp    = exp_flat;
  assign beam_jj     = jj_flat;
  assign beam_dxn    = dxn_flat;
  assign beam_yn     = yn_flat;
  assign res_range   = range_flat;
  assign res_delay   = delay_flat;

endmodule
