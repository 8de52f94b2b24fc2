// Tracker multiplier

module lsbf_trk_mul #(
    parameter A_W = 32,
    parameter B_W = 20
) (
    input  wire               clk,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output wire [A_W+B_W-1:0] p
);

  localparam A_LO = A_W / 2;
  localparam A_HI = A_W - A_LO;
  localparam B_LO = B_W / 2;
  localparam B_HI = B_W - B_LO;
  localparam P_W = A_W + B_W;

  reg [      A_W-1:0] a_reg;
  reg [      B_W-1:0] b_reg;
  reg [A_LO+B_LO-1:0] p_ll_reg;
  reg [A_LO+B_HI-1:0] p_lh_reg;
  reg [A_HI+B_LO-1:0] p_hl_reg;
  reg [A_HI+B_HI-1:0] p_hh_reg;
  reg [      P_W-1:0] p_reg;

  // Register the operands
  always @(posedge clk) begin
    a_reg <= a;
    b_reg <= b;
  end

  // Form four partial products, each well inside 16 by 16 bits
  always @(posedge clk) begin
    p_ll_reg <= a_reg[A_LO-1:0] * b_reg[B_LO-1:0];
    p_lh_reg <= a_reg[A_LO-1:0] * b_reg[B_W-1:B_LO];
    p_hl_reg <= $signed(a_reg[A_W-1:A_LO]) * $signed({1'b0, b_reg[B_LO-1:0]});
    p_hh_reg <= $signed(a_reg[A_W-1:A_LO]) * $signed({1'b0, b_reg[B_W-1:B_LO]});
  end

  // Sum the partial products
  wire [P_W-1:0] ll_wide = {{(P_W - A_LO - B_LO) {1'b0}}, p_ll_reg};
  wire [P_W-1:0] lh_wide = {{(P_W - A_LO - B_W) {1'b0}}, p_lh_reg, {B_LO{1'b0}}};
  wire [P_W-1:0] hl_wide = {{(P_W - A_W - B_LO) {p_hl_reg[A_HI+B_LO-1]}}, p_hl_reg, {A_LO{1'b0}}};
  wire [P_W-1:0] hh_wide = {p_hh_reg, {(A_LO + B_LO) {1'b0}}};

  always @(posedge clk) begin
    p_reg <= ll_wide + lh_wide + hl_wide + hh_wide;
  end

  assign p = p_reg;

endmodule
