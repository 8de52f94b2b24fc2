// Two-stage signed multiplier

module lsbf_coef_gen_mul #(
    parameter A_W   = 24,
    parameter B_W   = 20,
    parameter SPLIT = 2,
    parameter ROUND = -1
) (
    input  wire                     clk,
    input  wire [          A_W-1:0] a,
    input  wire [          B_W-1:0] b,
    input  wire [B_W*(SPLIT-1)-1:0] b_copy,
    output wire [      A_W+B_W-1:0] p
);

  // The b operand is cut into slices of at most nine bits and the a operand
  // into SPLIT parts, the top ones signed and the others unsigned, so the
  // first stage holds only narrow multiplies, each of whose b bits drives
  // one part of a, and the second one compressor tree with one
  // carry-propagate add. b_copy holds SPLIT - 1 further registers of b,
  // all equal to it, one for each upper part of a, so that a caller can
  // share out the fan-out of b. ROUND >= 0 adds 2^ROUND for a rounding
  // shift by the consumer.
  localparam PARTS = (B_W + 8) / 9;
  localparam PART_W = (B_W + PARTS - 1) / PARTS;
  localparam TOP_W = B_W - PART_W * (PARTS - 1);
  localparam A_PART_W = (A_W + SPLIT - 1) / SPLIT;
  localparam A_TOP_W = A_W - A_PART_W * (SPLIT - 1);
  localparam P_W = A_W + B_W;
  localparam TERMS = PARTS * SPLIT;
  localparam [P_W-1:0] ROUND_TERM = (ROUND >= 0) ? ({{(P_W - 1) {1'b0}}, 1'b1} << ROUND) : {P_W{1'b0}};

  genvar row;
  genvar col;

  wire [B_W*SPLIT-1:0] b_all = {b_copy, b};
  wire [P_W*TERMS-1:0] aligned;

  // Form the products of each part of a with each slice of b
  generate
    for (row = 0; row < SPLIT; row = row + 1) begin : g_a_part
      wire signed [A_PART_W:0] a_part;

      if (row == SPLIT - 1) begin : g_top
        assign a_part = {{(A_PART_W + 1 - A_TOP_W) {a[A_W-1]}}, a[A_W-1:row*A_PART_W]};
      end else begin : g_low
        assign a_part = {1'b0, a[row*A_PART_W+:A_PART_W]};
      end

      for (col = 0; col < PARTS; col = col + 1) begin : g_slice
        localparam PROD_W = A_PART_W + 1 + PART_W + 1;
        wire signed [  PART_W:0] slice;
        reg signed  [PROD_W-1:0] prod_reg;

        if (col == PARTS - 1) begin : g_top
          assign slice = {
            {(PART_W + 1 - TOP_W) {b_all[row*B_W+B_W-1]}}, b_all[row*B_W+col*PART_W+:TOP_W]
          };
        end else begin : g_low
          assign slice = {1'b0, b_all[row*B_W+col*PART_W+:PART_W]};
        end

        always @(posedge clk) begin
          prod_reg <= a_part * slice;
        end

        wire [P_W-1:0] extended = {{(P_W - PROD_W) {prod_reg[PROD_W-1]}}, prod_reg};

        assign aligned[(row*PARTS+col)*P_W+:P_W] = extended << (row * A_PART_W + col * PART_W);
      end
    end
  endgenerate

  // Add the products
  reg [P_W-1:0] sum;
  reg [P_W-1:0] p_reg;
  integer i;

  always @(*) begin
    sum = ROUND_TERM;
    for (i = 0; i < TERMS; i = i + 1) sum = sum + aligned[i*P_W+:P_W];
  end

  always @(posedge clk) begin
    p_reg <= sum;
  end

  assign p = p_reg;

endmodule
