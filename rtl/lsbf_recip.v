// Pipelined reciprocal

module lsbf_recip #(
    parameter W = 24
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         in_valid,
    input  wire [W-1:0] in_value,
    output wire         out_valid,
    output wire [  W:0] out_value
);

  // One quotient bit per stage, most significant first
  localparam LATENCY = W + 1;
  localparam REM_W = W + 2;

  wire [REM_W-1:0] first_rem = {3'b001, {(W - 1) {1'b0}}};

  reg              valid_reg                                  [1:LATENCY];
  reg  [    W-1:0] divisor_reg                                [1:LATENCY];
  reg  [REM_W-1:0] rem_reg                                    [1:LATENCY];
  reg  [      W:0] quotient_reg                               [1:LATENCY];

  // Compare the leading partial remainder
  wire [REM_W-1:0] first_diff = first_rem - {2'b00, in_value};
  wire             first_bit = ~first_diff[REM_W-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg[1] <= 1'b0;
    end else begin
      valid_reg[1] <= in_valid;
    end
  end

  always @(posedge clk) begin
    divisor_reg[1]  <= in_value;
    rem_reg[1]      <= first_bit ? first_diff : first_rem;
    quotient_reg[1] <= {first_bit, {W{1'b0}}};
  end

  genvar k;
  generate
    for (k = 2; k <= LATENCY; k = k + 1) begin : g_stage
      wire [REM_W-1:0] shifted = {rem_reg[k-1][REM_W-2:0], 1'b0};
      wire [REM_W-1:0] diff = shifted - {2'b00, divisor_reg[k-1]};
      wire             bit_set = ~diff[REM_W-1];

      // Subtract the divisor where it fits
      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[k] <= 1'b0;
        end else begin
          valid_reg[k] <= valid_reg[k-1];
        end
      end

      always @(posedge clk) begin
        divisor_reg[k]  <= divisor_reg[k-1];
        rem_reg[k]      <= bit_set ? diff : shifted;
        quotient_reg[k] <= quotient_reg[k-1] | ({{W{1'b0}}, bit_set} << (LATENCY - k));
      end
    end
  endgenerate

  assign out_valid = valid_reg[LATENCY];
  assign out_value = quotient_reg[LATENCY];

endmodule
