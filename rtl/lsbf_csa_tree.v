// Carry-save adder tree

module lsbf_csa_tree #(
    parameter N_IN             = 48,
    parameter IN_W             = 35,
    parameter OUT_W            = 44,
    parameter LEVELS_PER_STAGE = 3,
    parameter LATENCY          = 10
) (
    input  wire                 clk,
    input  wire [N_IN*IN_W-1:0] in_data,
    output wire [    OUT_W-1:0] out_sum
);

  // Count the bits needed for a value
  function integer clog2;
    input integer value;
    integer rest;
    begin
      clog2 = 0;
      for (rest = value - 1; rest > 0; rest = rest / 2) clog2 = clog2 + 1;
    end
  endfunction

  // Count the operands left after some 3:2 levels
  function integer operands_after;
    input integer count;
    input integer levels;
    integer level;
    begin
      operands_after = count;
      for (level = 0; level < levels; level = level + 1) begin
        if (operands_after > 2) operands_after = 2 * (operands_after / 3) + operands_after % 3;
      end
    end
  endfunction

  // Count the 3:2 levels down to two operands
  function integer level_count;
    input integer count;
    integer left;
    begin
      level_count = 0;
      for (left = count; left > 2; left = 2 * (left / 3) + left % 3) level_count = level_count + 1;
    end
  endfunction

  // Work modulo 2^SUM_W, which holds the exact sum
  localparam N_OPERANDS = (N_IN < 2) ? 2 : N_IN;
  localparam SUM_W_FULL = IN_W + clog2(N_OPERANDS);
  localparam SUM_W = (SUM_W_FULL < OUT_W) ? SUM_W_FULL : OUT_W;
  localparam LEVELS = level_count(N_OPERANDS);
  localparam STAGES = (LEVELS + LEVELS_PER_STAGE - 1) / LEVELS_PER_STAGE;
  localparam PAD = LATENCY - STAGES - 2;

  genvar operand;
  genvar level;
  genvar group;
  genvar extra;

  // Sign-extend the inputs
  wire [N_OPERANDS*SUM_W-1:0] leaf_operands;

  generate
    for (operand = 0; operand < N_OPERANDS; operand = operand + 1) begin : g_leaf
      if (operand < N_IN) begin : g_input
        wire [IN_W-1:0] value = in_data[operand*IN_W+:IN_W];
        assign leaf_operands[operand*SUM_W+:SUM_W] = {{(SUM_W - IN_W) {value[IN_W-1]}}, value};
      end else begin : g_zero
        assign leaf_operands[operand*SUM_W+:SUM_W] = {SUM_W{1'b0}};
      end
    end
  endgenerate

  // Compress three operands to two on every level
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam N_CUR = operands_after(N_OPERANDS, level);
      localparam N_GROUP = N_CUR / 3;
      localparam N_REST = N_CUR % 3;
      localparam N_NEXT = 2 * N_GROUP + N_REST;
      localparam REGISTERED = ((level + 1) % LEVELS_PER_STAGE == 0) || (level == LEVELS - 1);

      wire [ N_CUR*SUM_W-1:0] operands_in;
      wire [N_NEXT*SUM_W-1:0] operands_next;
      wire [N_NEXT*SUM_W-1:0] operands_out;

      if (level == 0) begin : g_first
        assign operands_in = leaf_operands;
      end else begin : g_chain
        assign operands_in = g_level[level-1].operands_out;
      end

      // Reduce each group of three to a sum and a carry
      for (group = 0; group < N_GROUP; group = group + 1) begin : g_csa
        wire [SUM_W-1:0] operand_a = operands_in[(3*group)*SUM_W+:SUM_W];
        wire [SUM_W-1:0] operand_b = operands_in[(3*group+1)*SUM_W+:SUM_W];
        wire [SUM_W-1:0] operand_c = operands_in[(3*group+2)*SUM_W+:SUM_W];
        wire [SUM_W-2:0] majority = (operand_a[SUM_W-2:0] & operand_b[SUM_W-2:0]) |
            (operand_a[SUM_W-2:0] & operand_c[SUM_W-2:0]) | (operand_b[SUM_W-2:0] & operand_c[SUM_W-2:0]);

        assign operands_next[(2*group)*SUM_W+:SUM_W]   = operand_a ^ operand_b ^ operand_c;
        assign operands_next[(2*group+1)*SUM_W+:SUM_W] = {majority, 1'b0};
      end

      // Pass the leftovers to the next level
      for (extra = 0; extra < N_REST; extra = extra + 1) begin : g_pass
        assign operands_next[(2*N_GROUP+extra)*SUM_W+:SUM_W] = operands_in[(3*N_GROUP+extra)*SUM_W+:SUM_W];
      end

      if (REGISTERED) begin : g_reg
        reg [N_NEXT*SUM_W-1:0] operands_reg;

        always @(posedge clk) begin
          operands_reg <= operands_next;
        end

        assign operands_out = operands_reg;
      end else begin : g_wire
        assign operands_out = operands_next;
      end
    end
  endgenerate

  // Split the final add over two stages to keep each carry chain short
  localparam LOW_W = SUM_W / 2;
  localparam HIGH_W = SUM_W - LOW_W;

  wire [2*SUM_W-1:0] final_operands;
  wire [  SUM_W-1:0] final_a = final_operands[SUM_W-1:0];
  wire [  SUM_W-1:0] final_b = final_operands[2*SUM_W-1:SUM_W];
  reg  [    LOW_W:0] low_reg;
  reg  [ HIGH_W-1:0] high_a_reg;
  reg  [ HIGH_W-1:0] high_b_reg;
  reg  [  SUM_W-1:0] sum_reg;
  wire [  SUM_W-1:0] sum_padded;

  generate
    if (LEVELS == 0) begin : g_no_tree
      assign final_operands = leaf_operands;
    end else begin : g_tree
      assign final_operands = g_level[LEVELS-1].operands_out;
    end
  endgenerate

  // Add the low halves, keeping their carry
  always @(posedge clk) begin
    low_reg    <= {1'b0, final_a[LOW_W-1:0]} + {1'b0, final_b[LOW_W-1:0]};
    high_a_reg <= final_a[SUM_W-1:LOW_W];
    high_b_reg <= final_b[SUM_W-1:LOW_W];
  end

  // Add the high halves with that carry
  always @(posedge clk) begin
    sum_reg <= {
      high_a_reg + high_b_reg + {{(HIGH_W - 1) {1'b0}}, low_reg[LOW_W]}, low_reg[LOW_W-1:0]
    };
  end

  // Pad to the requested latency
  lsbf_delay #(
      .WIDTH(SUM_W),
      .DEPTH(PAD),
      .RESET(0)
  ) u_pad (
      .clk     (clk),
      .rst_n   (1'b1),
      .in_data (sum_reg),
      .out_data(sum_padded)
  );

  generate
    if (SUM_W < OUT_W) begin : g_extend
      assign out_sum = {{(OUT_W - SUM_W) {sum_padded[SUM_W-1]}}, sum_padded};
    end else begin : g_full
      assign out_sum = sum_padded;
    end
  endgenerate

endmodule
