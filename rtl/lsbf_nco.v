// Beam NCO

`include "lsbf_defs.vh"

module lsbf_nco (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      load,
    input  wire [  `LSBF_FREQ_W-1:0] load_freq,
    input  wire [  `LSBF_RATE_W-1:0] load_rate,
    output wire [`LSBF_SINCOS_W-1:0] rx_cos,
    output wire [`LSBF_SINCOS_W-1:0] rx_sin,
    output wire [  `LSBF_FREQ_W-1:0] freq_now,
    output wire [  `LSBF_RATE_W-1:0] rate_now,
    output wire [ `LSBF_PHASE_W-1:0] phase_now
);

  localparam FRAC_W = `LSBF_FREQ_FRAC_W;
  localparam FREQ_W = `LSBF_FREQ_W;
  localparam RATE_W = `LSBF_RATE_W;
  localparam PHASE_W = `LSBF_PHASE_W;
  localparam ANGLE_W = `LSBF_CORDIC_ANGLE_W;
  localparam XY_W = `LSBF_CORDIC_XY_W;
  localparam GUARD = `LSBF_CORDIC_GUARD;
  localparam SINCOS_W = `LSBF_SINCOS_W;
  localparam RATE_HI_W = RATE_W - FRAC_W;
  localparam UPPER_W = FREQ_W - RATE_HI_W;

  // The frequency registers hold the value for tag now + FREQ_LEAD, so a load
  // shows at freq_now in the cycle after it is applied. The phase register
  // holds the phase for tag now + PHASE_LEAD, which leaves the CORDIC and the
  // rounding stage exactly when that sample reaches the rotator.
  localparam SINCOS_LAT = `LSBF_CORDIC_ITER + 2;
  localparam PHASE_LEAD = SINCOS_LAT - `LSBF_POS_ROT;
  localparam FREQ_LEAD = `LSBF_APPLY_LEAD - 1;
  localparam FREQ_DELAY = FREQ_LEAD - PHASE_LEAD;

  localparam [XY_W-1:0] CORDIC_X0 = `LSBF_CORDIC_X0;
  localparam signed [SINCOS_W:0] SINCOS_MAX = `LSBF_SINCOS_AMP;
  localparam signed [SINCOS_W:0] SINCOS_MIN = -`LSBF_SINCOS_AMP;

  reg  [  FRAC_W-1:0] freq_lo_reg;
  reg                 freq_carry_reg;
  reg  [  FREQ_W-1:0] freq_hi_reg;
  reg  [  RATE_W-1:0] rate_reg;
  wire [    FRAC_W:0] freq_lo_sum;
  wire [ RATE_HI_W:0] freq_step_sum;
  wire [ UPPER_W-1:0] freq_upper_up;
  wire [ UPPER_W-1:0] freq_upper_down;
  reg  [ UPPER_W-1:0] freq_upper_next;
  wire [  FREQ_W-1:0] freq_word;
  reg  [ PHASE_W-1:0] phase_reg;
  reg  [ PHASE_W-1:0] phase_now_reg;

  // Bits below the rounding point and the residual angle are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    XY_W-1:0] cordic_x;
  wire [    XY_W-1:0] cordic_y;
  wire [ ANGLE_W-1:0] cordic_residual;
  wire [XY_W-GUARD:0] cos_round;
  wire [XY_W-GUARD:0] sin_round;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [SINCOS_W-1:0] cos_reg;
  reg  [SINCOS_W-1:0] sin_reg;

  function [SINCOS_W-1:0] clip;
    input signed [XY_W-GUARD-1:0] value;
    begin
      if (value > SINCOS_MAX) clip = SINCOS_MAX[SINCOS_W-1:0];
      else if (value < SINCOS_MIN) clip = SINCOS_MIN[SINCOS_W-1:0];
      else clip = value[SINCOS_W-1:0];
    end
  endfunction

  // Step the extended frequency in two halves
  // The low half runs one tag ahead of the high half and hands over its carry
  // through freq_carry_reg, so the 56-bit add is split without changing it. A
  // load writes both halves at once. As f[T] has a zero low half, the low
  // register takes f[T + 1] = R and the pending carry is zero.
  assign freq_lo_sum = {1'b0, freq_lo_reg} + {1'b0, rate_reg[FRAC_W-1:0]};

  // Add the high half of the step beside the upper bits
  // The step's sign extension and the carry out of its own bits only move the
  // upper bits by -1, 0 or +1, so both neighbours are formed in parallel and
  // chosen, which keeps the sign bit's wide fan-out off a 32-bit carry chain.
  assign freq_step_sum = {1'b0, freq_hi_reg[RATE_HI_W-1:0]} + {1'b0, rate_reg[RATE_W-1:FRAC_W]}
      + {{RATE_HI_W{1'b0}}, freq_carry_reg};
  assign freq_upper_up = freq_hi_reg[FREQ_W-1:RATE_HI_W] + {{(UPPER_W - 1) {1'b0}}, 1'b1};
  assign freq_upper_down = freq_hi_reg[FREQ_W-1:RATE_HI_W] - {{(UPPER_W - 1) {1'b0}}, 1'b1};

  always @(*) begin
    case ({
      rate_reg[RATE_W-1], freq_step_sum[RATE_HI_W]
    })
      2'b01:   freq_upper_next = freq_upper_up;
      2'b10:   freq_upper_next = freq_upper_down;
      default: freq_upper_next = freq_hi_reg[FREQ_W-1:RATE_HI_W];
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      freq_lo_reg    <= {FRAC_W{1'b0}};
      freq_carry_reg <= 1'b0;
      freq_hi_reg    <= {FREQ_W{1'b0}};
      rate_reg       <= {RATE_W{1'b0}};
    end else if (load) begin
      freq_lo_reg    <= load_rate[FRAC_W-1:0];
      freq_carry_reg <= 1'b0;
      freq_hi_reg    <= load_freq;
      rate_reg       <= load_rate;
    end else begin
      freq_lo_reg    <= freq_lo_sum[FRAC_W-1:0];
      freq_carry_reg <= freq_lo_sum[FRAC_W];
      freq_hi_reg    <= {freq_upper_next, freq_step_sum[RATE_HI_W-1:0]};
    end
  end

  // Bring the frequency word back to the phase's tag
  lsbf_delay #(
      .WIDTH(FREQ_W),
      .DEPTH(FREQ_DELAY),
      .RESET(1)
  ) u_freq_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (freq_hi_reg),
      .out_data(freq_word)
  );

  // Accumulate the phase
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg     <= {PHASE_W{1'b0}};
      phase_now_reg <= {PHASE_W{1'b0}};
    end else begin
      phase_reg     <= phase_reg + freq_word;
      phase_now_reg <= phase_reg;
    end
  end

  // Turn the phase into cosine and sine
  lsbf_cordic #(
      .XY_W   (XY_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (`LSBF_CORDIC_ITER),
      .VECTOR (0)
  ) u_cordic (
      .clk      (clk),
      .in_x     (CORDIC_X0),
      .in_y     ({XY_W{1'b0}}),
      .in_angle (phase_reg[PHASE_W-1-:ANGLE_W]),
      .out_x    (cordic_x),
      .out_y    (cordic_y),
      .out_angle(cordic_residual)
  );

  // Round half up at the guard bits, as ((x >> 5) + 1) >> 1
  assign cos_round = cordic_x[XY_W-1:GUARD-1] + {{(XY_W - GUARD) {1'b0}}, 1'b1};
  assign sin_round = cordic_y[XY_W-1:GUARD-1] + {{(XY_W - GUARD) {1'b0}}, 1'b1};

  // Clip to the symmetric range
  always @(posedge clk) begin
    cos_reg <= clip($signed(cos_round[XY_W-GUARD:1]));
    sin_reg <= clip($signed(sin_round[XY_W-GUARD:1]));
  end

  assign rx_cos    = cos_reg;
  assign rx_sin    = sin_reg;
  assign freq_now  = freq_hi_reg;
  assign rate_now  = rate_reg;
  assign phase_now = phase_now_reg;

endmodule
