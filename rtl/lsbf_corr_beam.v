// Correlator beam lags and peak

`include "lsbf_defs.vh"

module lsbf_corr_beam (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                clear,
    input  wire [            `LSBF_CPLX_W-1:0] r_sample,
    input  wire [`LSBF_CPLX_W*`LSBF_N_LAG-1:0] train_taps,
    input  wire                                acc_clear,
    input  wire                                acc_en,
    input  wire                                scan_start,
    input  wire                                second,
    input  wire [             `LSBF_LAG_W-1:0] select_lag,
    input  wire [         `LSBF_PEAK_TH_W-1:0] peak_thresh,
    output wire                                peak_valid,
    output wire [             `LSBF_LAG_W-1:0] peak_lag,
    output wire                                peak_detect,
    output wire                                phase_valid,
    output wire [             `LSBF_PHI_W-1:0] phase
);

  localparam N_LAG = `LSBF_N_LAG;
  localparam LAG_W = `LSBF_LAG_W;
  localparam CPLX_W = `LSBF_CPLX_W;
  localparam ACC_W = `LSBF_CORR_ACC_W;
  localparam MAC_DELAY = `LSBF_CORR_MAC_DELAY;
  localparam PART_W = 18;
  localparam POWER_W = 2 * PART_W;
  localparam SUM_W = POWER_W + LAG_W;
  localparam TH_W = `LSBF_PEAK_TH_W;
  localparam CMP_W = SUM_W + TH_W;
  localparam SUM_LO_W = SUM_W / 2;
  localparam SUM_HI_W = SUM_W - SUM_LO_W;
  localparam SCALE_W = 6;
  localparam PHI_W = `LSBF_PHI_W;
  localparam XY_W = 24;
  localparam ANGLE_W = 20;
  localparam ITER = 18;
  localparam XY_SHIFT = 3;
  localparam LIFT_W = 5;
  localparam [LIFT_W-1:0] LIFT_MAX = PART_W - 1;
  localparam CORDIC_LAT = ITER + 1;
  localparam [LAG_W-1:0] LAST_LAG = {LAG_W{1'b1}};

  genvar l;

  // Multiply and accumulate every lag
  // The taps come in the same cycle as the beam sample, and each MAC registers both.
  wire [ACC_W*N_LAG-1:0] acc_i_flat;
  wire [ACC_W*N_LAG-1:0] acc_q_flat;

  generate
    for (l = 0; l < N_LAG; l = l + 1) begin : g_lag
      lsbf_corr_mac u_mac (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .x        (r_sample),
          .s        (train_taps[l*CPLX_W+:CPLX_W]),
          .acc_clear(acc_clear),
          .acc_en   (acc_en),
          .acc_i    (acc_i_flat[l*ACC_W+:ACC_W]),
          .acc_q    (acc_q_flat[l*ACC_W+:ACC_W])
      );
    end
  endgenerate

  // Start the scan once the last sum is in
  reg [MAC_DELAY-1:0] scan_pipe_reg;
  wire scan_go = scan_pipe_reg[MAC_DELAY-1];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      scan_pipe_reg <= {MAC_DELAY{1'b0}};
    end else begin
      scan_pipe_reg <= {scan_pipe_reg[MAC_DELAY-2:0], scan_start};
    end
  end

  // Find the block scale over all lags
  reg [ACC_W-1:0] ones_or;
  reg [SCALE_W-1:0] bit_length;
  reg [SCALE_W-1:0] scale_reg;
  integer i;

  always @(*) begin
    ones_or = {ACC_W{1'b0}};
    for (i = 0; i < N_LAG; i = i + 1) begin
      ones_or = ones_or | (acc_i_flat[i*ACC_W+:ACC_W] ^ {ACC_W{acc_i_flat[i*ACC_W+ACC_W-1]}}) |
          (acc_q_flat[i*ACC_W+:ACC_W] ^ {ACC_W{acc_q_flat[i*ACC_W+ACC_W-1]}});
    end
    bit_length = {SCALE_W{1'b0}};
    for (i = 0; i < ACC_W; i = i + 1) begin
      if (ones_or[i]) bit_length = i[SCALE_W-1:0] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (scan_go) begin
      scale_reg <= (bit_length > PART_W - 1) ? bit_length - (PART_W - 1) : {SCALE_W{1'b0}};
    end
  end

  // Step through the lags, one a cycle
  reg scan_run_reg;
  reg [LAG_W-1:0] scan_index_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      scan_run_reg   <= 1'b0;
      scan_index_reg <= {LAG_W{1'b0}};
    end else if (scan_go) begin
      scan_run_reg   <= 1'b1;
      scan_index_reg <= {LAG_W{1'b0}};
    end else if (scan_run_reg) begin
      scan_run_reg   <= scan_index_reg != LAST_LAG;
      scan_index_reg <= scan_index_reg + 1'b1;
    end
  end

  // Scale one lag
  wire signed [ACC_W-1:0] scan_i = acc_i_flat[scan_index_reg*ACC_W+:ACC_W];
  wire signed [ACC_W-1:0] scan_q = acc_q_flat[scan_index_reg*ACC_W+:ACC_W];
  // The scale leaves the upper bits as copies of the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ACC_W-1:0] shifted_i = scan_i >>> scale_reg;
  wire signed [ACC_W-1:0] shifted_q = scan_q >>> scale_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [PART_W-1:0] part_a1_reg;
  reg signed [PART_W-1:0] part_b1_reg;
  reg [LAG_W-1:0] index1_reg;
  reg valid1_reg;

  always @(posedge clk) begin
    part_a1_reg <= shifted_i[PART_W-1:0];
    part_b1_reg <= shifted_q[PART_W-1:0];
    index1_reg  <= scan_index_reg;
  end

  // Square the parts
  reg [POWER_W-1:0] square_a_reg;
  reg [POWER_W-1:0] square_b_reg;
  reg signed [PART_W-1:0] part_a2_reg;
  reg signed [PART_W-1:0] part_b2_reg;
  reg [LAG_W-1:0] index2_reg;
  reg valid2_reg;

  always @(posedge clk) begin
    square_a_reg <= part_a1_reg * part_a1_reg;
    square_b_reg <= part_b1_reg * part_b1_reg;
    part_a2_reg  <= part_a1_reg;
    part_b2_reg  <= part_b1_reg;
    index2_reg   <= index1_reg;
  end

  // Add the squares
  reg [POWER_W-1:0] power_reg;
  reg signed [PART_W-1:0] part_a3_reg;
  reg signed [PART_W-1:0] part_b3_reg;
  reg [LAG_W-1:0] index3_reg;
  reg valid3_reg;

  always @(posedge clk) begin
    power_reg   <= square_a_reg + square_b_reg;
    part_a3_reg <= part_a2_reg;
    part_b3_reg <= part_b2_reg;
    index3_reg  <= index2_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
      valid3_reg <= 1'b0;
    end else begin
      valid1_reg <= scan_run_reg;
      valid2_reg <= valid1_reg;
      valid3_reg <= valid2_reg;
    end
  end

  // Keep the peak, the sum and the selected lag
  // A later lag replaces the peak only when strictly larger, so a tie goes to
  // the lowest lag.
  reg [POWER_W-1:0] max_reg;
  reg [SUM_LO_W-1:0] sum_lo_reg;
  reg [SUM_HI_W-1:0] sum_hi_reg;
  reg sum_carry_reg;
  reg [LAG_W-1:0] peak_reg;
  reg signed [PART_W-1:0] peak_a_reg;
  reg signed [PART_W-1:0] peak_b_reg;
  reg signed [PART_W-1:0] select_a_reg;
  reg signed [PART_W-1:0] select_b_reg;
  reg scan_done_reg;

  // Sum the powers in two halves, the carry of the low half one lag later
  wire [SUM_W-1:0] power_wide = {{LAG_W{1'b0}}, power_reg};

  always @(posedge clk) begin
    if (valid3_reg) begin
      if (index3_reg == {LAG_W{1'b0}} || power_reg > max_reg) begin
        max_reg    <= power_reg;
        peak_reg   <= index3_reg;
        peak_a_reg <= part_a3_reg;
        peak_b_reg <= part_b3_reg;
      end
      if (index3_reg == {LAG_W{1'b0}}) begin
        {sum_carry_reg, sum_lo_reg} <= {1'b0, power_wide[SUM_LO_W-1:0]};
        sum_hi_reg <= power_wide[SUM_W-1:SUM_LO_W];
      end else begin
        {sum_carry_reg, sum_lo_reg} <= {1'b0, sum_lo_reg} + {1'b0, power_wide[SUM_LO_W-1:0]};
        sum_hi_reg <= sum_hi_reg + power_wide[SUM_W-1:SUM_LO_W] +
            {{(SUM_HI_W - 1) {1'b0}}, sum_carry_reg};
      end
      if (index3_reg == select_lag) begin
        select_a_reg <= part_a3_reg;
        select_b_reg <= part_b3_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      scan_done_reg <= 1'b0;
    end else begin
      scan_done_reg <= valid3_reg && index3_reg == LAST_LAG;
    end
  end

  // Hold the threshold near its multiplier
  reg [TH_W-1:0] peak_thresh_reg;

  always @(posedge clk) begin
    peak_thresh_reg <= peak_thresh;
  end

  // Weigh the sum by the threshold and pick the vector to measure
  // The last carry of the low half joins the sum here.
  wire [SUM_W-1:0] sum_total = {sum_hi_reg + {{(SUM_HI_W - 1) {1'b0}}, sum_carry_reg}, sum_lo_reg};
  reg [CMP_W-1:0] thresh_sum_reg;
  reg signed [XY_W-1:0] vector_x_reg;
  reg signed [XY_W-1:0] vector_y_reg;
  reg vector_zero_reg;
  reg judge_reg;
  wire signed [PART_W-1:0] vector_a = second ? select_a_reg : peak_a_reg;
  wire signed [PART_W-1:0] vector_b = second ? select_b_reg : peak_b_reg;

  // Scale the vector up to full range before measuring its angle
  // A small vector loses its angle in the CORDIC's rounding, and the angle
  // does not change with the scale.
  wire [PART_W-1:0] vector_ones = (vector_a ^ {PART_W{vector_a[PART_W-1]}}) |
      (vector_b ^ {PART_W{vector_b[PART_W-1]}});
  reg [LIFT_W-1:0] vector_lift;

  always @(*) begin
    vector_lift = LIFT_MAX;
    for (i = 0; i < PART_W - 1; i = i + 1) begin
      if (vector_ones[i]) vector_lift = LIFT_MAX - 1'b1 - i[LIFT_W-1:0];
    end
  end

  wire signed [PART_W-1:0] full_a = vector_a <<< vector_lift;
  wire signed [PART_W-1:0] full_b = vector_b <<< vector_lift;

  always @(posedge clk) begin
    if (scan_done_reg) begin
      thresh_sum_reg <= sum_total * peak_thresh_reg;
      vector_x_reg <= {{(XY_W - PART_W - XY_SHIFT) {full_a[PART_W-1]}}, full_a, {XY_SHIFT{1'b0}}};
      vector_y_reg <= {{(XY_W - PART_W - XY_SHIFT) {full_b[PART_W-1]}}, full_b, {XY_SHIFT{1'b0}}};
      vector_zero_reg <= vector_a == {PART_W{1'b0}} && vector_b == {PART_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      judge_reg <= 1'b0;
    end else begin
      judge_reg <= scan_done_reg;
    end
  end

  // Test the peak against the mean over lags
  reg peak_valid_reg;
  reg peak_detect_reg;
  reg [LAG_W-1:0] peak_lag_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      peak_valid_reg  <= 1'b0;
      peak_detect_reg <= 1'b0;
      peak_lag_reg    <= {LAG_W{1'b0}};
    end else begin
      peak_valid_reg <= judge_reg;
      if (judge_reg) begin
        peak_detect_reg <= max_reg != {POWER_W{1'b0}} &&
            {{(CMP_W - POWER_W - 8) {1'b0}}, max_reg, 8'd0} >= thresh_sum_reg;
        peak_lag_reg <= peak_reg;
      end
    end
  end

  assign peak_valid  = peak_valid_reg;
  assign peak_lag    = peak_lag_reg;
  assign peak_detect = peak_detect_reg;

  // Measure the angle by vectoring
  // The residual magnitude is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [XY_W-1:0] cordic_x;
  wire [XY_W-1:0] cordic_y;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ANGLE_W-1:0] cordic_angle;

  lsbf_cordic #(
      .XY_W   (XY_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (ITER),
      .VECTOR (1)
  ) u_cordic (
      .clk      (clk),
      .in_x     (vector_x_reg),
      .in_y     (vector_y_reg),
      .in_angle ({ANGLE_W{1'b0}}),
      .out_x    (cordic_x),
      .out_y    (cordic_y),
      .out_angle(cordic_angle)
  );

  // Follow the vector through the CORDIC
  reg [CORDIC_LAT-1:0] angle_valid_reg;
  reg [CORDIC_LAT-1:0] angle_zero_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      angle_valid_reg <= {CORDIC_LAT{1'b0}};
    end else begin
      angle_valid_reg <= {angle_valid_reg[CORDIC_LAT-2:0], judge_reg};
    end
  end

  always @(posedge clk) begin
    angle_zero_reg <= {angle_zero_reg[CORDIC_LAT-2:0], vector_zero_reg};
  end

  // Round the angle to the phase width
  localparam [ANGLE_W-1:0] ANGLE_HALF = 1 << (ANGLE_W - PHI_W - 1);
  // Bits below the phase width are rounded away
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ANGLE_W-1:0] angle_round = cordic_angle + ANGLE_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  reg phase_valid_reg;
  reg [PHI_W-1:0] phase_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      phase_valid_reg <= 1'b0;
    end else begin
      phase_valid_reg <= angle_valid_reg[CORDIC_LAT-1];
    end
  end

  always @(posedge clk) begin
    if (angle_valid_reg[CORDIC_LAT-1]) begin
      phase_reg <= angle_zero_reg[CORDIC_LAT-1] ? {PHI_W{1'b0}} : angle_round[ANGLE_W-1-:PHI_W];
    end
  end

  assign phase_valid = phase_valid_reg;
  assign phase       = phase_reg;

endmodule
