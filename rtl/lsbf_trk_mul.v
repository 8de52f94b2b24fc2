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

  // Compress the four terms to two, propagate the lower half and pick the
  // upper half by its carry. Both upper sums are kept apart, so synthesis
  // cannot fold them back into one carry chain over the whole product.
  localparam LOW_W = P_W / 2;
  localparam HIGH_W = P_W - LOW_W;

  wire [P_W-1:0] first_sum = ll_wide ^ lh_wide ^ hl_wide;
  wire [P_W-2:0] first_major = (ll_wide[P_W-2:0] & lh_wide[P_W-2:0]) |
      (ll_wide[P_W-2:0] & hl_wide[P_W-2:0]) | (lh_wide[P_W-2:0] & hl_wide[P_W-2:0]);
  wire [P_W-1:0] first_carry = {first_major, 1'b0};
  wire [P_W-1:0] second_sum = first_sum ^ first_carry ^ hh_wide;
  wire [P_W-2:0] second_major = (first_sum[P_W-2:0] & first_carry[P_W-2:0]) |
      (first_sum[P_W-2:0] & hh_wide[P_W-2:0]) | (first_carry[P_W-2:0] & hh_wide[P_W-2:0]);
  wire [P_W-1:0] second_carry = {second_major, 1'b0};

  wire [LOW_W:0] low_sum = {1'b0, second_sum[LOW_W-1:0]} + {1'b0, second_carry[LOW_W-1:0]};
  (* keep *) wire [HIGH_W-1:0] high_sum = second_sum[P_W-1:LOW_W] + second_carry[P_W-1:LOW_W];
  (* keep *) wire [HIGH_W-1:0] high_sum_up = second_sum[P_W-1:LOW_W] + second_carry[P_W-1:LOW_W] +
      1'b1;

  always @(posedge clk) begin
    p_reg <= {low_sum[LOW_W] ? high_sum_up : high_sum, low_sum[LOW_W-1:0]};
  end

  assign p = p_reg;

endmodule
