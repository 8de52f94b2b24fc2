// Scale pipeline of the solves

module lsbf_solver_divide #(
    parameter MANT_W  = 24,
    parameter BEAM_W  = 2,
    parameter ELEM_W  = 4,
    parameter VW      = 66,
    parameter ACC_W   = 68,
    parameter Q_W     = 96,
    parameter RECIP_W = 24
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_rst,

    input wire              issue,
    input wire [BEAM_W-1:0] issue_beam,
    input wire [       1:0] issue_op,
    input wire [ELEM_W-1:0] issue_index,

    output wire [BEAM_W-1:0] rd_beam,
    output wire [ELEM_W-1:0] rd_index,
    input  wire [  2*VW-1:0] rd_vec,
    input  wire [  2*VW-1:0] rd_acc,
    input  wire [ RECIP_W:0] rd_q_recip,
    input  wire [ RECIP_W:0] rd_g_mant,
    input  wire [       4:0] rd_g_shift,
    input  wire [       7:0] rd_u_lead,

    output wire              out_valid,
    output wire [       1:0] out_op,
    output wire [BEAM_W-1:0] out_beam,
    output wire [ELEM_W-1:0] out_index,
    output wire [MANT_W-1:0] out_re,
    output wire [MANT_W-1:0] out_im,
    output wire [       7:0] out_exp,
    output wire              out_fault,

    output reg              q_valid,
    output reg [BEAM_W-1:0] q_beam,
    output reg [   Q_W-1:0] q_term
);

  localparam EXP_POS = VW + MANT_W;
  localparam TAG_W = 2 + BEAM_W + ELEM_W;
  // Fraction bits of q
  localparam signed [8:0] Q_FRAC = 9'sd40;

  localparam [1:0] SCALE_INIT = 2'd0;
  localparam [1:0] SCALE_Y = 2'd1;
  localparam [1:0] SCALE_U = 2'd2;
  localparam [1:0] SCALE_W = 2'd3;

  // Shift left by a signed amount, arithmetic to the right
  function [ACC_W-1:0] shift_signed;
    input [ACC_W-1:0] value;
    input signed [8:0] amount;
    begin
      if (amount[8]) shift_signed = $signed(value) >>> (-amount);
      else shift_signed = value << amount;
    end
  endfunction

  function [VW-1:0] widen;
    input [MANT_W-1:0] value;
    begin
      widen = {{(VW - MANT_W) {value[MANT_W-1]}}, value};
    end
  endfunction

  // Stage 1: address the operands
  reg s1_valid;
  reg [1:0] s1_op;
  reg [BEAM_W-1:0] s1_beam;
  reg [ELEM_W-1:0] s1_index;

  always @(posedge clk) begin
    s1_op    <= issue_op;
    s1_beam  <= issue_beam;
    s1_index <= issue_index;
  end

  assign rd_beam  = s1_beam;
  assign rd_index = s1_index;

  // Stage 2: register the operands, so the vector read and the numerator
  // subtraction fall in different cycles
  reg r_valid;
  reg [1:0] r_op;
  reg [BEAM_W-1:0] r_beam;
  reg [ELEM_W-1:0] r_index;
  reg [2*VW-1:0] r_vec;
  reg [2*VW-1:0] r_acc;
  reg [RECIP_W:0] r_scalar;
  reg [4:0] r_g_shift;
  reg [7:0] r_u_lead;

  always @(posedge clk) begin
    r_op      <= s1_op;
    r_beam    <= s1_beam;
    r_index   <= s1_index;
    r_vec     <= rd_vec;
    r_acc     <= rd_acc;
    r_scalar  <= s1_op == SCALE_W ? rd_q_recip : rd_g_mant;
    r_g_shift <= rd_g_shift;
    r_u_lead  <= rd_u_lead;
  end

  // Stage 3: numerator and multiplier
  wire signed [7:0] r_exp = r_vec[EXP_POS+7:EXP_POS];
  wire signed [8:0] r_y_shift = r_vec[EXP_POS+16:EXP_POS+8];
  // The forward result times its scale stays within VW bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W-1:0] r_y_re_wide = shift_signed(
      {{(ACC_W - MANT_W) {r_vec[MANT_W-1]}}, r_vec[MANT_W-1:0]}, r_y_shift
  );
  wire [ACC_W-1:0] r_y_im_wide = shift_signed(
      {{(ACC_W - MANT_W) {r_vec[VW+MANT_W-1]}}, r_vec[VW+MANT_W-1:VW]}, r_y_shift
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [VW-1:0] r_y_re = r_y_re_wide[VW-1:0];
  wire signed [VW-1:0] r_y_im = r_y_im_wide[VW-1:0];

  reg s2_valid;
  reg [1:0] s2_op;
  reg [BEAM_W-1:0] s2_beam;
  reg [ELEM_W-1:0] s2_index;
  reg signed [VW-1:0] s2_re;
  reg signed [VW-1:0] s2_im;
  reg [RECIP_W:0] s2_scalar;
  reg signed [7:0] s2_offset;
  reg s2_float;

  always @(posedge clk) begin
    s2_float  <= r_op != SCALE_W;
    s2_op     <= r_op;
    s2_beam   <= r_beam;
    s2_index  <= r_index;
    s2_scalar <= r_scalar;
    case (r_op)
      SCALE_U: begin
        s2_re <= r_y_re - $signed(r_acc[VW-1:0]);
        s2_im <= r_y_im - $signed(r_acc[2*VW-1:VW]);
      end
      SCALE_W: begin
        s2_re <= $signed(widen(r_vec[MANT_W-1:0]));
        s2_im <= $signed(widen(r_vec[VW+MANT_W-1:VW]));
      end
      default: begin
        s2_re <= $signed(r_vec[VW-1:0]);
        s2_im <= $signed(r_vec[2*VW-1:VW]);
      end
    endcase
    if (r_op == SCALE_W) begin
      s2_offset <= r_exp - 8'sd3 - $signed(r_u_lead);
    end else begin
      s2_offset <= $signed({3'b000, r_g_shift}) - 8'sd47 - 8'sd16;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      s1_valid <= 1'b0;
      r_valid  <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= issue && issue_op != SCALE_INIT;
      r_valid  <= s1_valid;
      s2_valid <= r_valid;
    end
  end

  // Stages 4 to 8: normalize, multiply, shift and round
  lsbf_solver_scale #(
      .VW    (VW),
      .MANT_W(MANT_W),
      .TAG_W (TAG_W)
  ) u_scale (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctl_rst  (ctl_rst),
      .in_valid (s2_valid),
      .in_float (s2_float),
      .in_tag   ({s2_op, s2_beam, s2_index}),
      .in_re    (s2_re),
      .in_im    (s2_im),
      .in_scalar(s2_scalar),
      .in_offset(s2_offset),
      .out_valid(out_valid),
      .out_tag  ({out_op, out_beam, out_index}),
      .out_re   (out_re),
      .out_im   (out_im),
      .out_exp  (out_exp),
      .out_fault(out_fault)
  );

  // Energy of the forward result, in Q_FRAC fraction bits
  reg q1_valid;
  reg [BEAM_W-1:0] q1_beam;
  reg signed [MANT_W-1:0] q1_re;
  reg signed [MANT_W-1:0] q1_im;
  reg signed [8:0] q1_shift;
  reg q2_valid;
  reg [BEAM_W-1:0] q2_beam;
  reg [2*MANT_W-1:0] q2_re_sq;
  reg [2*MANT_W-1:0] q2_im_sq;
  reg signed [8:0] q2_shift;
  reg q3_valid;
  reg [BEAM_W-1:0] q3_beam;
  reg [2*MANT_W:0] q3_sum;
  reg signed [8:0] q3_shift;

  wire [Q_W-1:0] q3_wide = {{(Q_W - 2 * MANT_W - 1) {1'b0}}, q3_sum};

  always @(posedge clk) begin
    q1_beam  <= out_beam;
    q1_re    <= out_re;
    q1_im    <= out_im;
    q1_shift <= {out_exp, 1'b0} + Q_FRAC;
    q2_beam  <= q1_beam;
    q2_re_sq <= q1_re * q1_re;
    q2_im_sq <= q1_im * q1_im;
    q2_shift <= q1_shift;
    q3_beam  <= q2_beam;
    q3_sum   <= {1'b0, q2_re_sq} + {1'b0, q2_im_sq};
    q3_shift <= q2_shift;
    q_beam   <= q3_beam;
    q_term   <= q3_shift[8] ? q3_wide >> (-q3_shift) : q3_wide << q3_shift;
  end

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      q1_valid <= 1'b0;
      q2_valid <= 1'b0;
      q3_valid <= 1'b0;
      q_valid  <= 1'b0;
    end else begin
      q1_valid <= out_valid && out_op == SCALE_Y;
      q2_valid <= q1_valid;
      q3_valid <= q2_valid;
      q_valid  <= q3_valid;
    end
  end

endmodule
