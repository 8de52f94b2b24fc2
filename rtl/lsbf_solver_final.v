// Weak test and weight exponent

`include "lsbf_defs.vh"

module lsbf_solver_final #(
    parameter Q_W    = 96,
    parameter Q_FRAC = 40,
    parameter BEAM_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_rst,

    input wire                           in_valid,
    input wire        [      BEAM_W-1:0] in_beam,
    input wire        [         Q_W-1:0] in_q,
    input wire        [`LSBF_EREF_W-1:0] in_e_ref,
    input wire        [ `LSBF_QTH_W-1:0] in_q_thresh,
    input wire signed [             6:0] in_x_shift,
    input wire signed [             7:0] in_y_shift,
    input wire        [             4:0] in_u_shift,
    input wire signed [             7:0] in_u_lead,
    input wire                           in_u_zero,
    input wire signed [ `LSBF_EXP_W-1:0] in_h_exp,
    input wire                           in_fault,

    output wire                   out_valid,
    output wire [     BEAM_W-1:0] out_beam,
    output wire                   out_fallback,
    output wire                   out_weak,
    output wire [`LSBF_EXP_W-1:0] out_w_exp
);

  // q = 64 2^(2 x_shift + 2 h_exp - 2 y_shift - Q_FRAC) in_q in snapshot
  // units, so q < (Q_THRESH / 2^16) E_ref exactly when in_q 2^e is below
  // Q_THRESH E_ref with e = 22 + 2 x_shift + 2 h_exp - 2 y_shift - Q_FRAC.

  localparam PROD_W = `LSBF_EREF_W + `LSBF_QTH_W;
  localparam signed [9:0] Q_FRAC_S = Q_FRAC;

  `include "lsbf_lead.vh"

  // Stage 0: take the beam's inputs, so that the beam choice does not reach
  // the threshold multiplier
  reg f0_valid;
  reg [BEAM_W-1:0] f0_beam;
  reg [Q_W-1:0] f0_q;
  reg [`LSBF_EREF_W-1:0] f0_e_ref;
  reg [`LSBF_QTH_W-1:0] f0_q_thresh;
  reg signed [6:0] f0_x_shift;
  reg signed [7:0] f0_y_shift;
  reg [4:0] f0_u_shift;
  reg signed [7:0] f0_u_lead;
  reg signed [`LSBF_EXP_W-1:0] f0_h_exp;
  reg f0_fault;

  always @(posedge clk) begin
    f0_beam     <= in_beam;
    f0_q        <= in_q;
    f0_e_ref    <= in_e_ref;
    f0_q_thresh <= in_q_thresh;
    f0_x_shift  <= in_x_shift;
    f0_y_shift  <= in_y_shift;
    f0_u_shift  <= in_u_shift;
    f0_u_lead   <= in_u_lead;
    f0_h_exp    <= in_h_exp;
    f0_fault    <= in_fault || in_u_zero;
  end

  wire signed [9:0] wide_x_shift = {{3{f0_x_shift[6]}}, f0_x_shift};
  wire signed [9:0] wide_y_shift = {{2{f0_y_shift[7]}}, f0_y_shift};
  wire signed [9:0] wide_h_exp = {{2{f0_h_exp[7]}}, f0_h_exp};
  wire signed [9:0] wide_u_lead = {{2{f0_u_lead[7]}}, f0_u_lead};

  // Stage 1: threshold product and the leading one of q
  reg f1_valid;
  reg [BEAM_W-1:0] f1_beam;
  reg [Q_W-1:0] f1_q;
  reg [PROD_W-1:0] f1_threshold;
  reg [6:0] f1_q_lead;
  reg signed [9:0] f1_q_scale;
  reg signed [9:0] f1_w_exp;
  reg f1_fault;

  always @(posedge clk) begin
    f1_beam <= f0_beam;
    f1_q <= f0_q;
    f1_threshold <= f0_e_ref * f0_q_thresh;
    f1_q_lead <= lead128({{(128 - Q_W) {1'b0}}, f0_q});
    f1_q_scale <= 10'sd22 + 2 * wide_x_shift + 2 * wide_h_exp - 2 * wide_y_shift - Q_FRAC_S;
    f1_w_exp <= wide_u_lead + Q_FRAC_S + wide_y_shift - $signed(
        {5'd0, f0_u_shift}
    ) - wide_h_exp - 10'sd21;
    f1_fault <= f0_fault;
  end

  // Stage 2: align both sides
  reg f2_valid;
  reg [BEAM_W-1:0] f2_beam;
  reg f2_q_zero;
  reg f2_threshold_zero;
  reg signed [9:0] f2_q_top;
  reg signed [9:0] f2_threshold_top;
  reg [127:0] f2_q_aligned;
  reg [127:0] f2_threshold_aligned;
  reg signed [9:0] f2_w_exp;
  reg f2_fault;

  wire [6:0] threshold_lead = lead128({{(128 - PROD_W) {1'b0}}, f1_threshold});

  always @(posedge clk) begin
    f2_beam              <= f1_beam;
    f2_q_zero            <= f1_q == {Q_W{1'b0}};
    f2_threshold_zero    <= f1_threshold == {PROD_W{1'b0}};
    f2_q_top             <= $signed({3'd0, f1_q_lead}) + f1_q_scale;
    f2_threshold_top     <= $signed({3'd0, threshold_lead});
    f2_q_aligned         <= {{(128 - Q_W) {1'b0}}, f1_q} << (7'd127 - f1_q_lead);
    f2_threshold_aligned <= {{(128 - PROD_W) {1'b0}}, f1_threshold} << (7'd127 - threshold_lead);
    f2_w_exp             <= f1_w_exp - $signed({3'd0, f1_q_lead});
    f2_fault             <= f1_fault;
  end

  // Stage 3: compare and judge
  reg f3_valid;
  reg [BEAM_W-1:0] f3_beam;
  reg f3_fallback;
  reg f3_weak;
  reg [7:0] f3_w_exp;

  wire judged_weak = !f2_threshold_zero && (f2_q_zero || f2_q_top < f2_threshold_top ||
      (f2_q_top == f2_threshold_top && f2_q_aligned < f2_threshold_aligned));
  wire out_of_range = f2_w_exp < -10'sd128 || f2_w_exp > 10'sd127;

  always @(posedge clk) begin
    f3_beam     <= f2_beam;
    f3_weak     <= judged_weak;
    f3_fallback <= judged_weak || f2_q_zero || f2_fault || out_of_range;
    f3_w_exp    <= f2_w_exp[7:0];
  end

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      f0_valid <= 1'b0;
      f1_valid <= 1'b0;
      f2_valid <= 1'b0;
      f3_valid <= 1'b0;
    end else begin
      f0_valid <= in_valid;
      f1_valid <= f0_valid;
      f2_valid <= f1_valid;
      f3_valid <= f2_valid;
    end
  end

  assign out_valid    = f3_valid;
  assign out_beam     = f3_beam;
  assign out_fallback = f3_fallback;
  assign out_weak     = f3_weak;
  assign out_w_exp    = f3_w_exp;

endmodule
