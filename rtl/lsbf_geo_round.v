// Rounding shift with saturation

module lsbf_geo_round #(
    parameter IN_W     = 64,
    parameter OUT_W    = 32,
    parameter SHIFT_W  = 7,
    parameter UNSIGNED = 0,
    parameter TAG_W    = 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    input  wire [  TAG_W-1:0] in_tag,
    input  wire [   IN_W-1:0] in_value,
    input  wire [SHIFT_W-1:0] in_shift,
    output wire               out_valid,
    output wire [  TAG_W-1:0] out_tag,
    output wire [  OUT_W-1:0] out_value
);

  // Round half up: keep one more bit than the result, then add one and drop
  // it. Overflow is judged on the upper bits, so no wide compare follows the add.
  localparam WIDE_W = IN_W + 1;
  localparam SUM_W = OUT_W + 2;
  localparam [SUM_W-1:0] ONE = 1;

  reg                      valid_reg;
  reg                      out_valid_reg;
  reg         [ TAG_W-1:0] tag_reg;
  reg         [ TAG_W-1:0] out_tag_reg;
  reg         [WIDE_W-1:0] half_reg;
  reg         [ OUT_W-1:0] value_reg;

  wire signed [WIDE_W-1:0] doubled = {in_value, 1'b0};
  wire        [ SUM_W-1:0] sum = half_reg[SUM_W-1:0] + ONE;
  wire        [ SUM_W-1:0] rounded_up = {1'b0, sum[SUM_W-1:1]};
  wire        [ SUM_W-1:0] rounded_down = {sum[SUM_W-1], sum[SUM_W-1:1]};
  wire                     negative = half_reg[WIDE_W-1];
  wire                     upper_zero = ~|half_reg[WIDE_W-1:OUT_W+1];
  wire                     upper_ones = &half_reg[WIDE_W-1:OUT_W+1];

  // Shift to half units
  always @(posedge clk) begin
    half_reg <= doubled >>> in_shift;
    tag_reg  <= in_tag;
  end

  // Round and limit
  always @(posedge clk) begin
    out_tag_reg <= tag_reg;
    if (UNSIGNED != 0) begin
      if (negative) value_reg <= {OUT_W{1'b0}};
      else if (!upper_zero || rounded_up[OUT_W]) value_reg <= {OUT_W{1'b1}};
      else value_reg <= rounded_up[OUT_W-1:0];
    end else if (negative) begin
      if (!upper_ones || rounded_down[OUT_W] != rounded_down[OUT_W-1])
        value_reg <= {1'b1, {(OUT_W - 1) {1'b0}}};
      else value_reg <= rounded_down[OUT_W-1:0];
    end else begin
      if (!upper_zero || rounded_up[OUT_W] || rounded_up[OUT_W-1])
        value_reg <= {1'b0, {(OUT_W - 1) {1'b1}}};
      else value_reg <= rounded_up[OUT_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg     <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      valid_reg     <= in_valid;
      out_valid_reg <= valid_reg;
    end
  end

  assign out_valid = out_valid_reg;
  assign out_tag   = out_tag_reg;
  assign out_value = value_reg;

endmodule
