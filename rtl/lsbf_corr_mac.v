// Correlator complex multiply-accumulate

`include "lsbf_defs.vh"

module lsbf_corr_mac (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        clear,
    input  wire [    `LSBF_CPLX_W-1:0] x,
    input  wire [    `LSBF_CPLX_W-1:0] s,
    input  wire                        acc_clear,
    input  wire                        acc_en,
    output wire [`LSBF_CORR_ACC_W-1:0] acc_i,
    output wire [`LSBF_CORR_ACC_W-1:0] acc_q
);

  localparam SAMPLE_W = `LSBF_SAMPLE_W;
  localparam CPLX_W = `LSBF_CPLX_W;
  localparam ACC_W = `LSBF_CORR_ACC_W;
  localparam PROD_W = 2 * SAMPLE_W;
  localparam SUM_W = PROD_W + 1;
  localparam LO_W = 21;
  localparam HI_W = ACC_W - LO_W;

  // Register both operands beside the multipliers
  // Each MAC keeps its own copies, so a shared operand drives only copy
  // registers, and neither multiplier input comes from a distant or heavily
  // loaded register. The users present both operands one cycle ahead.
  (* keep *) reg [CPLX_W-1:0] x_copy_reg;
  (* keep *) reg [CPLX_W-1:0] s_copy_reg;

  always @(posedge clk) begin
    x_copy_reg <= x;
    s_copy_reg <= s;
  end

  wire signed [SAMPLE_W-1:0] xi = x_copy_reg[SAMPLE_W-1:0];
  wire signed [SAMPLE_W-1:0] xq = x_copy_reg[CPLX_W-1:SAMPLE_W];
  wire signed [SAMPLE_W-1:0] si = s_copy_reg[SAMPLE_W-1:0];
  wire signed [SAMPLE_W-1:0] sq = s_copy_reg[CPLX_W-1:SAMPLE_W];

  // Multiply the parts
  reg signed [PROD_W-1:0] prod_ac_reg;
  reg signed [PROD_W-1:0] prod_bd_reg;
  reg signed [PROD_W-1:0] prod_bc_reg;
  reg signed [PROD_W-1:0] prod_ad_reg;

  always @(posedge clk) begin
    prod_ac_reg <= xi * si;
    prod_bd_reg <= xq * sq;
    prod_bc_reg <= xq * si;
    prod_ad_reg <= xi * sq;
  end

  // Form x times conj(s)
  wire signed [SUM_W-1:0] wide_ac = {prod_ac_reg[PROD_W-1], prod_ac_reg};
  wire signed [SUM_W-1:0] wide_bd = {prod_bd_reg[PROD_W-1], prod_bd_reg};
  wire signed [SUM_W-1:0] wide_bc = {prod_bc_reg[PROD_W-1], prod_bc_reg};
  wire signed [SUM_W-1:0] wide_ad = {prod_ad_reg[PROD_W-1], prod_ad_reg};
  reg signed  [SUM_W-1:0] sum_i_reg;
  reg signed  [SUM_W-1:0] sum_q_reg;

  always @(posedge clk) begin
    sum_i_reg <= wide_ac + wide_bd;
    sum_q_reg <= wide_bc - wide_ad;
  end

  // Delay the controls to the sum
  reg [1:0] clear_pipe_reg;
  reg [1:0] en_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      clear_pipe_reg <= 2'b00;
      en_pipe_reg    <= 2'b00;
    end else begin
      clear_pipe_reg <= {clear_pipe_reg[0], acc_clear};
      en_pipe_reg    <= {en_pipe_reg[0], acc_en};
    end
  end

  // Accumulate in two halves
  // The carry out of the low half is added to the high half one cycle later,
  // so the sum is complete one cycle after the last enable.
  wire [ACC_W-1:0] add_i = {{(ACC_W - SUM_W) {sum_i_reg[SUM_W-1]}}, sum_i_reg};
  wire [ACC_W-1:0] add_q = {{(ACC_W - SUM_W) {sum_q_reg[SUM_W-1]}}, sum_q_reg};
  wire [HI_W-1:0] add_hi_i = en_pipe_reg[1] ? add_i[ACC_W-1:LO_W] : {HI_W{1'b0}};
  wire [HI_W-1:0] add_hi_q = en_pipe_reg[1] ? add_q[ACC_W-1:LO_W] : {HI_W{1'b0}};
  reg [LO_W-1:0] acc_lo_i_reg;
  reg [LO_W-1:0] acc_lo_q_reg;
  reg [HI_W-1:0] acc_hi_i_reg;
  reg [HI_W-1:0] acc_hi_q_reg;
  reg carry_i_reg;
  reg carry_q_reg;

  always @(posedge clk) begin
    if (clear_pipe_reg[1]) begin
      acc_lo_i_reg <= {LO_W{1'b0}};
      acc_lo_q_reg <= {LO_W{1'b0}};
      carry_i_reg  <= 1'b0;
      carry_q_reg  <= 1'b0;
    end else if (en_pipe_reg[1]) begin
      {carry_i_reg, acc_lo_i_reg} <= {1'b0, acc_lo_i_reg} + {1'b0, add_i[LO_W-1:0]};
      {carry_q_reg, acc_lo_q_reg} <= {1'b0, acc_lo_q_reg} + {1'b0, add_q[LO_W-1:0]};
    end else begin
      carry_i_reg <= 1'b0;
      carry_q_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (clear_pipe_reg[1]) begin
      acc_hi_i_reg <= {HI_W{1'b0}};
      acc_hi_q_reg <= {HI_W{1'b0}};
    end else begin
      acc_hi_i_reg <= acc_hi_i_reg + add_hi_i + {{(HI_W - 1) {1'b0}}, carry_i_reg};
      acc_hi_q_reg <= acc_hi_q_reg + add_hi_q + {{(HI_W - 1) {1'b0}}, carry_q_reg};
    end
  end

  assign acc_i = {acc_hi_i_reg, acc_lo_i_reg};
  assign acc_q = {acc_hi_q_reg, acc_lo_q_reg};

endmodule
