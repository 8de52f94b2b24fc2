// Transmit gain from the bank energy

`include "lsbf_defs.vh"

module lsbf_coef_gen_txg #(
    parameter N_ELEM   = 16,
    parameter ENERGY_W = 48
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        clear,
    input  wire                        energy_valid,
    input  wire [        ENERGY_W-1:0] energy,
    input  wire [`LSBF_TX_LEVEL_W-1:0] tx_level,
    output wire                        txg_valid,
    output wire [     `LSBF_TXG_W-1:0] txg
);

  localparam LEVEL_W = `LSBF_TX_LEVEL_W;
  localparam MANT_W = `LSBF_TXG_MANT_W;
  localparam SHIFT_W = `LSBF_TXG_SHIFT_W;
  localparam ROOT_W = 16;
  localparam PROD1_W = LEVEL_W + ROOT_W;
  localparam PROD2_W = PROD1_W + ROOT_W + 2;
  localparam LAT = 9;

  // Table and constants are evaluated at elaboration only
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  // Integer square root
  function [63:0] isqrt;
    input [63:0] x;
    reg [63:0] rest;
    reg [63:0] root;
    reg [63:0] bit_value;
    integer i;
    begin
      rest = x;
      root = 64'd0;
      bit_value = 64'd1 << 62;
      for (i = 0; i < 32; i = i + 1) begin
        if (rest >= root + bit_value) begin
          rest = rest - (root + bit_value);
          root = (root >> 1) + bit_value;
        end else begin
          root = root >> 1;
        end
        bit_value = bit_value >> 2;
      end
      isqrt = root;
    end
  endfunction

  // 2^18 / sqrt(index + 1/2), rounded
  function [ROOT_W-1:0] rsqrt_entry;
    input integer index;
    reg [63:0] scaled;
    reg [63:0] root;
    begin
      scaled = (64'd1 << 39) / (2 * index + 1);
      root = isqrt(scaled);
      rsqrt_entry = root[ROOT_W:1] + {{(ROOT_W - 1) {1'b0}}, root[0]};
    end
  endfunction

  // sqrt(N_ELEM) * 2^12, rounded
  function [ROOT_W-1:0] sqrt_count;
    input integer count;
    reg [63:0] root;
    begin
      root = isqrt(count * (64'd1 << 26));
      sqrt_count = root[ROOT_W:1] + {{(ROOT_W - 1) {1'b0}}, root[0]};
    end
  endfunction

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDSIGNAL */

  // Index of the leading one
  function [5:0] leading_one;
    input [63:0] x;
    integer i;
    begin
      leading_one = 6'd0;
      for (i = 0; i < 64; i = i + 1) begin
        if (x[i]) leading_one = i[5:0];
      end
    end
  endfunction

  localparam [ROOT_W-1:0] SQRT_N = sqrt_count(N_ELEM);

  genvar entry;

  // Table of 1/sqrt over [1, 4), indexed by the top eight bits
  wire [256*ROOT_W-1:0] rsqrt_table;

  generate
    for (entry = 0; entry < 256; entry = entry + 1) begin : g_table
      localparam [ROOT_W-1:0] VALUE = (entry < 64) ? {ROOT_W{1'b0}} : rsqrt_entry(entry);
      assign rsqrt_table[entry*ROOT_W+:ROOT_W] = VALUE;
    end
  endgenerate

  // Track the valid bit through the stages
  reg [LAT-1:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) valid_reg <= {LAT{1'b0}};
    else valid_reg <= {valid_reg[LAT-2:0], energy_valid};
  end

  // Find the even exponent
  // Only the even part of the exponent is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] energy_top = leading_one({{(64 - ENERGY_W) {1'b0}}, energy});
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ENERGY_W-1:0] energy_reg;
  reg [4:0] half_top_reg;

  always @(posedge clk) begin
    energy_reg   <= energy;
    half_top_reg <= energy_top[5:1];
  end

  // Take the top eight bits at the even exponent
  wire [5:0] even_top = {half_top_reg, 1'b0};
  wire [5:0] index_base = even_top - 6'd6;
  // Only the low bits of the shifted values are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENERGY_W-1:0] energy_shifted = energy_reg >> index_base;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [7:0] index_reg;
  reg [4:0] half_exp_reg;
  reg zero_reg;

  always @(posedge clk) begin
    if (even_top >= 6'd6) index_reg <= energy_shifted[7:0];
    else index_reg <= energy_reg[7:0] << (6'd6 - even_top);
    half_exp_reg <= half_top_reg;
    zero_reg <= (energy_reg == {ENERGY_W{1'b0}});
  end

  // Look up and scale by the level
  reg [ROOT_W-1:0] rsqrt_reg;
  reg [4:0] half_exp_d1_reg;
  reg zero_d1_reg;
  reg [PROD1_W-1:0] prod1_reg;
  reg [4:0] half_exp_d2_reg;
  reg zero_d2_reg;

  always @(posedge clk) begin
    rsqrt_reg <= rsqrt_table[index_reg*ROOT_W+:ROOT_W];
    half_exp_d1_reg <= half_exp_reg;
    zero_d1_reg <= zero_reg;
    prod1_reg <= tx_level * rsqrt_reg;
    half_exp_d2_reg <= half_exp_d1_reg;
    zero_d2_reg <= zero_d1_reg || (tx_level == {LEVEL_W{1'b0}});
  end

  // Scale by sqrt(N_ELEM)
  wire [PROD2_W-1:0] prod2;
  reg [4:0] half_exp_d3_reg;
  reg [4:0] half_exp_d4_reg;
  reg zero_d3_reg;
  reg zero_d4_reg;

  lsbf_coef_gen_mul #(
      .A_W  (PROD1_W + 1),
      .B_W  (ROOT_W + 1),
      .ROUND(-1)
  ) u_sqrt_n (
      .clk(clk),
      .a({1'b0, prod1_reg}),
      .b({1'b0, SQRT_N}),
      .b_copy({1'b0, SQRT_N}),
      .p(prod2)
  );

  always @(posedge clk) begin
    half_exp_d3_reg <= half_exp_d2_reg;
    half_exp_d4_reg <= half_exp_d3_reg;
    zero_d3_reg <= zero_d2_reg;
    zero_d4_reg <= zero_d3_reg;
  end

  // Exponent of the gain, TX_SHIFT = 48 + n - msb
  reg [PROD2_W-1:0] prod2_reg;
  reg signed [7:0] shift_raw_reg;
  reg [5:0] prod_top_reg;
  reg [4:0] half_exp_d5_reg;
  reg zero_d5_reg;

  always @(posedge clk) begin
    prod2_reg <= prod2;
    prod_top_reg <= leading_one({{(64 - PROD2_W) {1'b0}}, prod2});
    shift_raw_reg <= 8'sd48 + $signed(
        {3'b000, half_exp_d4_reg}
    ) - $signed(
        {2'b00, leading_one({{(64 - PROD2_W) {1'b0}}, prod2})}
    );
    half_exp_d5_reg <= half_exp_d4_reg;
    zero_d5_reg <= zero_d4_reg;
  end

  // Keep one bit below the mantissa for rounding
  wire high = shift_raw_reg > 8'sd31;
  wire [5:0] cut = high ? {1'b0, half_exp_d5_reg} + 6'd9 : prod_top_reg - 6'd8;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD2_W-1:0] prod2_shifted = prod2_reg >> cut;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MANT_W+1:0] mant_wide_reg;
  reg signed [7:0] shift_raw_d1_reg;
  reg zero_d6_reg;

  always @(posedge clk) begin
    mant_wide_reg <= prod2_shifted[MANT_W+1:0];
    shift_raw_d1_reg <= shift_raw_reg;
    zero_d6_reg <= zero_d5_reg;
  end

  // Round and clamp
  wire [ MANT_W+1:0] mant_round = (mant_wide_reg + 1'b1) >> 1;
  reg  [ MANT_W-1:0] mant_reg;
  reg  [SHIFT_W-1:0] shift_reg;

  always @(posedge clk) begin
    if (zero_d6_reg) begin
      mant_reg  <= {MANT_W{1'b0}};
      shift_reg <= {SHIFT_W{1'b0}};
    end else if (shift_raw_d1_reg > 8'sd31) begin
      mant_reg  <= mant_round[MANT_W-1:0];
      shift_reg <= 5'd31;
    end else if (shift_raw_d1_reg < 8'sd0 || (shift_raw_d1_reg == 8'sd0 && mant_round[MANT_W])) begin
      mant_reg  <= {MANT_W{1'b1}};
      shift_reg <= {SHIFT_W{1'b0}};
    end else if (mant_round[MANT_W]) begin
      mant_reg  <= 8'd128;
      shift_reg <= shift_raw_d1_reg[SHIFT_W-1:0] - 1'b1;
    end else begin
      mant_reg  <= mant_round[MANT_W-1:0];
      shift_reg <= shift_raw_d1_reg[SHIFT_W-1:0];
    end
  end

  assign txg_valid = valid_reg[LAT-1];
  assign txg = {mant_reg, shift_reg};

endmodule
