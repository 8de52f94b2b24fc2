// Two-stage signed multiplier

module lsbf_coef_gen_mul #(
    parameter A_W   = 24,
    parameter B_W   = 20,
    parameter ROUND = -1
) (
    input  wire               clk,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output wire [A_W+B_W-1:0] p
);

  // The b operand is cut into slices of at most nine bits, the top one signed
  // and the others unsigned, so the first stage holds only narrow multiplies
  // and the second one compressor tree with one carry-propagate add. ROUND >= 0
  // adds 2^ROUND for a rounding shift by the consumer.
  localparam PARTS = (B_W + 8) / 9;
  localparam PART_W = (B_W + PARTS - 1) / PARTS;
  localparam TOP_W = B_W - PART_W * (PARTS - 1);
  localparam P_W = A_W + B_W;
  localparam SLICE_PROD_W = A_W + PART_W + 1;
  localparam TOP_PROD_W = A_W + TOP_W;
  localparam [P_W-1:0] ROUND_TERM = (ROUND >= 0) ? ({{(P_W - 1) {1'b0}}, 1'b1} << ROUND) : {P_W{1'b0}};

  genvar part;

  wire [P_W*PARTS-1:0] aligned;

  // Form the slice products
  generate
    for (part = 0; part < PARTS - 1; part = part + 1) begin : g_slice
      wire signed [PART_W:0] slice = {1'b0, b[part*PART_W+:PART_W]};
      reg signed [SLICE_PROD_W-1:0] prod_reg;

      always @(posedge clk) begin
        prod_reg <= $signed(a) * slice;
      end

      wire [P_W-1:0] extended = {{(P_W - SLICE_PROD_W) {prod_reg[SLICE_PROD_W-1]}}, prod_reg};

      assign aligned[part*P_W+:P_W] = extended << (part * PART_W);
    end
  endgenerate

  wire signed [TOP_W-1:0] top_slice = b[B_W-1:B_W-TOP_W];
  reg signed [TOP_PROD_W-1:0] top_reg;

  always @(posedge clk) begin
    top_reg <= $signed(a) * top_slice;
  end

  assign aligned[(PARTS-1)*P_W+:P_W] = {top_reg, {(B_W - TOP_W) {1'b0}}};

  // Add the slices
  reg [P_W-1:0] sum;
  reg [P_W-1:0] p_reg;
  integer i;

  always @(*) begin
    sum = ROUND_TERM;
    for (i = 0; i < PARTS; i = i + 1) sum = sum + aligned[i*P_W+:P_W];
  end

  always @(posedge clk) begin
    p_reg <= sum;
  end

  assign p = p_reg;

endmodule
