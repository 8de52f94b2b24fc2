// Correlator channel vector

`include "lsbf_defs.vh"

module lsbf_corr_elem #(
    parameter N_ELEM = 16,
    parameter N_TAP  = 3
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 clear,
    input  wire [`LSBF_CPLX_W*N_ELEM*N_TAP-1:0] x_line,
    input  wire [             `LSBF_CPLX_W-1:0] train_sample,
    input  wire [`LSBF_LTAP_W*N_ELEM*N_TAP-1:0] taps,
    input  wire                                 acc_clear,
    input  wire                                 acc_en,
    input  wire                                 wrap_start,
    output wire                                 h_wr_en,
    output wire [                          4:0] h_wr_elem,
    output wire [        `LSBF_MANT_CPLX_W-1:0] h_wr_data,
    output wire [              `LSBF_EXP_W-1:0] h_exp,
    output wire                                 done
);

  localparam CPLX_W = `LSBF_CPLX_W;
  localparam TAP_W = `LSBF_LTAP_W;
  localparam TAP_FRAC = `LSBF_LTAP_FRAC;
  localparam MANT_W = `LSBF_MANT_W;
  localparam ACC_W = `LSBF_CORR_ACC_W;
  localparam MAC_DELAY = `LSBF_CORR_MAC_DELAY;
  localparam LO_W = 20;
  localparam HI_W = ACC_W - LO_W;
  localparam PART_W = HI_W + TAP_W;
  localparam TERM_W = ACC_W + TAP_W;
  localparam SPLIT_W = PART_W - LO_W;
  localparam UPPER_W = TERM_W - LO_W - SPLIT_W;
  localparam JOIN_POS = LO_W + SPLIT_W;
  localparam V_W = 62;
  localparam BITS_W = 6;
  localparam SCALE_W = 7;
  localparam SHIFT_W = MANT_W + 2;
  localparam LIFT = MANT_W;
  localparam HALF = (N_TAP + 1) / 2;
  localparam N_SLOT = N_ELEM * N_TAP;
  localparam ELEM_W = 5;
  localparam COUNT_W = 7;
  localparam [31:0] ELEM_LAST_WIDE = N_ELEM - 1;
  localparam [31:0] ELEM_COUNT_WIDE = N_ELEM;
  localparam [ELEM_W-1:0] LAST_ELEM = ELEM_LAST_WIDE[ELEM_W-1:0];
  localparam [COUNT_W-1:0] PASS_LEN = ELEM_COUNT_WIDE[COUNT_W-1:0];

  genvar e;
  genvar j;
  integer k;

  // Correlate every element at the tap lags
  // The line comes in the same cycle as the training sample, and each MAC registers
  // both.
  wire [ACC_W*N_SLOT-1:0] acc_i_flat;
  wire [ACC_W*N_SLOT-1:0] acc_q_flat;

  generate
    for (e = 0; e < N_SLOT; e = e + 1) begin : g_slot
      lsbf_corr_mac u_mac (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .x        (x_line[e*CPLX_W+:CPLX_W]),
          .s        (train_sample),
          .acc_clear(acc_clear),
          .acc_en   (acc_en),
          .acc_i    (acc_i_flat[e*ACC_W+:ACC_W]),
          .acc_q    (acc_q_flat[e*ACC_W+:ACC_W])
      );
    end
  endgenerate

  // Start once the last sum is in
  reg [MAC_DELAY-1:0] wrap_pipe_reg;
  wire wrap_go = wrap_pipe_reg[MAC_DELAY-1];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wrap_pipe_reg <= {MAC_DELAY{1'b0}};
    end else begin
      wrap_pipe_reg <= {wrap_pipe_reg[MAC_DELAY-2:0], wrap_start};
    end
  end

  // Run two passes over the elements
  // The first pass finds the shared exponent, the second recomputes each
  // element and scales it, so no wide copy of V is kept.
  reg run_reg;
  reg [COUNT_W-1:0] count_reg;
  wire [COUNT_W-1:0] pass_length = PASS_LEN;
  wire issue_first = run_reg && count_reg < pass_length;
  wire issue_second = run_reg && count_reg > pass_length;
  // The count stays below 2 N_ELEM + 1, so its top bits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] issue_count = issue_first ? count_reg : count_reg - pass_length - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ELEM_W-1:0] issue_elem = issue_count[ELEM_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      run_reg   <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
    end else if (wrap_go) begin
      run_reg   <= 1'b1;
      count_reg <= {COUNT_W{1'b0}};
    end else if (run_reg) begin
      run_reg   <= count_reg != 2 * pass_length;
      count_reg <= count_reg + 1'b1;
    end
  end

  // Register the element to work on
  reg [ELEM_W-1:0] issue_elem_reg;

  always @(posedge clk) begin
    issue_elem_reg <= issue_elem;
  end

  // Pick its correlations and taps
  // Each of the four products of a tap gets its own copy of the tap, so no
  // register drives the recoding of more than one multiplier.
  reg [ACC_W*N_TAP-1:0] pick_i_reg;
  reg [ACC_W*N_TAP-1:0] pick_q_reg;
  (* keep *) reg [TAP_W*N_TAP-1:0] pick_taps_hi_i_reg;
  (* keep *) reg [TAP_W*N_TAP-1:0] pick_taps_hi_q_reg;
  (* keep *) reg [TAP_W*N_TAP-1:0] pick_taps_lo_i_reg;
  (* keep *) reg [TAP_W*N_TAP-1:0] pick_taps_lo_q_reg;

  always @(posedge clk) begin
    for (k = 0; k < N_ELEM; k = k + 1) begin
      if ({27'd0, issue_elem_reg} == k) begin
        pick_i_reg         <= acc_i_flat[k*N_TAP*ACC_W+:N_TAP*ACC_W];
        pick_q_reg         <= acc_q_flat[k*N_TAP*ACC_W+:N_TAP*ACC_W];
        pick_taps_hi_i_reg <= taps[k*N_TAP*TAP_W+:N_TAP*TAP_W];
        pick_taps_hi_q_reg <= taps[k*N_TAP*TAP_W+:N_TAP*TAP_W];
        pick_taps_lo_i_reg <= taps[k*N_TAP*TAP_W+:N_TAP*TAP_W];
        pick_taps_lo_q_reg <= taps[k*N_TAP*TAP_W+:N_TAP*TAP_W];
      end
    end
  end

  // Multiply the correlations by the taps in two halves
  wire [ACC_W*N_TAP-1:0] pick_i = pick_i_reg;
  wire [ACC_W*N_TAP-1:0] pick_q = pick_q_reg;
  wire [  V_W*N_TAP-1:0] term_i_flat;
  wire [  V_W*N_TAP-1:0] term_q_flat;
  wire [  V_W*N_TAP-1:0] carry_i_flat;
  wire [  V_W*N_TAP-1:0] carry_q_flat;

  generate
    for (j = 0; j < N_TAP; j = j + 1) begin : g_tap
      wire signed [TAP_W-1:0] tap_hi_i = pick_taps_hi_i_reg[j*TAP_W+:TAP_W];
      wire signed [TAP_W-1:0] tap_hi_q = pick_taps_hi_q_reg[j*TAP_W+:TAP_W];
      wire signed [TAP_W-1:0] tap_lo_i = pick_taps_lo_i_reg[j*TAP_W+:TAP_W];
      wire signed [TAP_W-1:0] tap_lo_q = pick_taps_lo_q_reg[j*TAP_W+:TAP_W];
      wire signed [HI_W-1:0] high_i = pick_i[j*ACC_W+LO_W+:HI_W];
      wire signed [HI_W-1:0] high_q = pick_q[j*ACC_W+LO_W+:HI_W];
      wire signed [LO_W:0] low_i = {1'b0, pick_i[j*ACC_W+:LO_W]};
      wire signed [LO_W:0] low_q = {1'b0, pick_q[j*ACC_W+:LO_W]};
      reg signed [PART_W-1:0] high_i_reg;
      reg signed [PART_W-1:0] high_q_reg;
      reg signed [PART_W-1:0] low_i_reg;
      reg signed [PART_W-1:0] low_q_reg;
      reg signed [TERM_W-1:0] term_i_reg;
      reg signed [TERM_W-1:0] term_q_reg;
      reg carry_i_reg;
      reg carry_q_reg;

      always @(posedge clk) begin
        high_i_reg <= high_i * tap_hi_i;
        high_q_reg <= high_q * tap_hi_q;
        low_i_reg  <= low_i * tap_lo_i;
        low_q_reg  <= low_q * tap_lo_q;
      end

      // Join the halves in two parts
      // The carry between the parts is left to the pair sums, so no add here is
      // longer than half the product.
      wire [SPLIT_W:0] mid_i = {1'b0, high_i_reg[SPLIT_W-1:0]} + {1'b0, low_i_reg[PART_W-1:LO_W]};
      wire [SPLIT_W:0] mid_q = {1'b0, high_q_reg[SPLIT_W-1:0]} + {1'b0, low_q_reg[PART_W-1:LO_W]};
      wire [UPPER_W-1:0] upper_i = high_i_reg[PART_W-1:SPLIT_W] + {UPPER_W{low_i_reg[PART_W-1]}};
      wire [UPPER_W-1:0] upper_q = high_q_reg[PART_W-1:SPLIT_W] + {UPPER_W{low_q_reg[PART_W-1]}};

      always @(posedge clk) begin
        term_i_reg  <= {upper_i, mid_i[SPLIT_W-1:0], low_i_reg[LO_W-1:0]};
        term_q_reg  <= {upper_q, mid_q[SPLIT_W-1:0], low_q_reg[LO_W-1:0]};
        carry_i_reg <= mid_i[SPLIT_W];
        carry_q_reg <= mid_q[SPLIT_W];
      end

      assign term_i_flat[j*V_W+:V_W]  = {{(V_W - TERM_W) {term_i_reg[TERM_W-1]}}, term_i_reg};
      assign term_q_flat[j*V_W+:V_W]  = {{(V_W - TERM_W) {term_q_reg[TERM_W-1]}}, term_q_reg};
      assign carry_i_flat[j*V_W+:V_W] = {{(V_W - JOIN_POS - 1) {1'b0}}, carry_i_reg, {JOIN_POS{1'b0}}};
      assign carry_q_flat[j*V_W+:V_W] = {{(V_W - JOIN_POS - 1) {1'b0}}, carry_q_reg, {JOIN_POS{1'b0}}};
    end
  endgenerate

  // Sum the taps in pairs, then the pairs
  reg signed [V_W-1:0] pair_i_reg[0:HALF-1];
  reg signed [V_W-1:0] pair_q_reg[0:HALF-1];
  reg signed [V_W-1:0] v_i_reg;
  reg signed [V_W-1:0] v_q_reg;
  reg signed [V_W-1:0] total_i;
  reg signed [V_W-1:0] total_q;

  always @(posedge clk) begin
    for (k = 0; k < HALF; k = k + 1) begin
      if (2 * k + 1 < N_TAP) begin
        pair_i_reg[k] <= $signed(term_i_flat[2*k*V_W+:V_W]) +
            $signed(term_i_flat[(2*k+1)*V_W+:V_W]) + $signed(carry_i_flat[2*k*V_W+:V_W]) +
            $signed(carry_i_flat[(2*k+1)*V_W+:V_W]);
        pair_q_reg[k] <= $signed(term_q_flat[2*k*V_W+:V_W]) +
            $signed(term_q_flat[(2*k+1)*V_W+:V_W]) + $signed(carry_q_flat[2*k*V_W+:V_W]) +
            $signed(carry_q_flat[(2*k+1)*V_W+:V_W]);
      end else begin
        pair_i_reg[k] <= $signed(term_i_flat[2*k*V_W+:V_W]) + $signed(carry_i_flat[2*k*V_W+:V_W]);
        pair_q_reg[k] <= $signed(term_q_flat[2*k*V_W+:V_W]) + $signed(carry_q_flat[2*k*V_W+:V_W]);
      end
    end
  end

  always @(*) begin
    total_i = {V_W{1'b0}};
    total_q = {V_W{1'b0}};
    for (k = 0; k < HALF; k = k + 1) begin
      total_i = total_i + pair_i_reg[k];
      total_q = total_q + pair_q_reg[k];
    end
  end

  always @(posedge clk) begin
    v_i_reg <= total_i;
    v_q_reg <= total_q;
  end

  // Carry each element's pass and index down the pipeline
  localparam PIPE = 7;
  localparam V_STAGE = 5;
  localparam SHIFT_STAGE = 6;
  reg [PIPE-1:0] valid_pipe_reg;
  reg [PIPE-1:0] second_pipe_reg;
  reg [ELEM_W*PIPE-1:0] elem_pipe_reg;
  wire v_valid = valid_pipe_reg[V_STAGE];
  wire v_second = second_pipe_reg[V_STAGE];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_pipe_reg  <= {PIPE{1'b0}};
      second_pipe_reg <= {PIPE{1'b0}};
    end else begin
      valid_pipe_reg  <= {valid_pipe_reg[PIPE-2:0], issue_first || issue_second};
      second_pipe_reg <= {second_pipe_reg[PIPE-2:0], issue_second};
    end
  end

  always @(posedge clk) begin
    elem_pipe_reg <= {elem_pipe_reg[ELEM_W*(PIPE-1)-1:0], issue_elem};
  end

  // Collect the magnitudes of the first pass
  reg [V_W-1:0] ones_reg;
  reg scale_due_reg;
  wire last_first = v_valid && !v_second && elem_pipe_reg[V_STAGE*ELEM_W+:ELEM_W] == LAST_ELEM;

  always @(posedge clk) begin
    if (wrap_go) begin
      ones_reg <= {V_W{1'b0}};
    end else if (v_valid && !v_second) begin
      ones_reg <= ones_reg | (v_i_reg ^ {V_W{v_i_reg[V_W-1]}}) | (v_q_reg ^ {V_W{v_q_reg[V_W-1]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      scale_due_reg <= 1'b0;
    end else begin
      scale_due_reg <= last_first;
    end
  end

  // Choose the exponent that fills 24 bits
  reg [BITS_W-1:0] bit_length;
  reg signed [SCALE_W-1:0] scale_reg;
  reg [BITS_W-1:0] shift_reg;

  always @(*) begin
    bit_length = {BITS_W{1'b0}};
    for (k = 0; k < V_W; k = k + 1) begin
      if (ones_reg[k]) bit_length = k[BITS_W-1:0] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      scale_reg <= {SCALE_W{1'b0}};
      shift_reg <= {BITS_W{1'b0}};
    end else if (scale_due_reg) begin
      scale_reg <= $signed({1'b0, bit_length}) - (MANT_W - 1);
      shift_reg <= bit_length;
    end
  end

  // Shift, keeping one bit for rounding
  // V * 2^(1 - S) is V * 2^24 shifted right by the bit length, so one right
  // shift serves both signs of the exponent.
  wire signed [V_W+LIFT-1:0] lift_i = {v_i_reg, {LIFT{1'b0}}};
  wire signed [V_W+LIFT-1:0] lift_q = {v_q_reg, {LIFT{1'b0}}};
  // The exponent leaves at most 25 significant bits after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [V_W+LIFT-1:0] shift_i = lift_i >>> shift_reg;
  wire signed [V_W+LIFT-1:0] shift_q = lift_q >>> shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [ SHIFT_W-1:0] shift_i_reg;
  reg signed  [ SHIFT_W-1:0] shift_q_reg;

  always @(posedge clk) begin
    shift_i_reg <= shift_i[SHIFT_W-1:0];
    shift_q_reg <= shift_q[SHIFT_W-1:0];
  end

  // Round half up and limit to the mantissa
  function [MANT_W-1:0] round_limit;
    input [SHIFT_W-1:0] value;
    reg [SHIFT_W-1:0] rounded;
    begin
      rounded = value + 1'b1;
      if (!rounded[SHIFT_W-1] && rounded[SHIFT_W-2:MANT_W] != 0) begin
        round_limit = {1'b0, {(MANT_W - 1) {1'b1}}};
      end else begin
        round_limit = rounded[MANT_W:1];
      end
    end
  endfunction

  reg h_wr_en_reg;
  reg [ELEM_W-1:0] h_wr_elem_reg;
  reg [2*MANT_W-1:0] h_wr_data_reg;
  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      h_wr_en_reg <= 1'b0;
      done_reg    <= 1'b0;
    end else begin
      h_wr_en_reg <= valid_pipe_reg[SHIFT_STAGE] && second_pipe_reg[SHIFT_STAGE];
      done_reg    <= valid_pipe_reg[SHIFT_STAGE] && second_pipe_reg[SHIFT_STAGE] &&
          elem_pipe_reg[SHIFT_STAGE*ELEM_W+:ELEM_W] == LAST_ELEM;
    end
  end

  always @(posedge clk) begin
    h_wr_elem_reg <= elem_pipe_reg[SHIFT_STAGE*ELEM_W+:ELEM_W];
    h_wr_data_reg <= {round_limit(shift_q_reg), round_limit(shift_i_reg)};
  end

  assign h_wr_en   = h_wr_en_reg;
  assign h_wr_elem = h_wr_elem_reg;
  assign h_wr_data = h_wr_data_reg;
  assign h_exp     = scale_reg - TAP_FRAC;
  assign done      = done_reg;

endmodule
