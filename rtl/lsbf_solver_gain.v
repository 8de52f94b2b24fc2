// CORDIC gain removal

module lsbf_solver_gain #(
    parameter XY_W = 32
) (
    input  wire            clk,
    input  wire [XY_W-1:0] in_value,
    output wire [XY_W-1:0] out_value
);

  // Multiply by 1/K of the 24-step CORDIC, 0.60725 in 24 fraction bits. The
  // constant is split in halves, one product each, and the halves are added
  // a cycle later, so no stage holds a full multiply and its sum.
  localparam KINV_W = 24;
  localparam HALF_W = 12;
  localparam [KINV_W-1:0] KINV = 24'd10188014;
  localparam [HALF_W-1:0] KINV_HIGH = KINV[KINV_W-1:HALF_W];
  localparam [HALF_W-1:0] KINV_LOW = KINV[HALF_W-1:0];
  localparam PART_W = XY_W + HALF_W + 1;
  localparam SUM_W = XY_W + KINV_W + 1;

  reg signed [PART_W-1:0] high_reg;
  reg signed [PART_W-1:0] low_reg;
  reg signed [ SUM_W-1:0] sum_reg;

  // Form both partial products
  always @(posedge clk) begin
    high_reg <= $signed(in_value) * $signed({1'b0, KINV_HIGH});
    low_reg  <= $signed(in_value) * $signed({1'b0, KINV_LOW});
  end

  // Add the halves
  always @(posedge clk) begin
    sum_reg <= ({{(SUM_W - PART_W) {high_reg[PART_W-1]}}, high_reg} <<< HALF_W) +
        {{(SUM_W - PART_W) {low_reg[PART_W-1]}}, low_reg};
  end

  // The gain keeps the result within XY_W bits, and the fraction is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] sum = sum_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  assign out_value = sum[KINV_W+XY_W-1:KINV_W];

endmodule
