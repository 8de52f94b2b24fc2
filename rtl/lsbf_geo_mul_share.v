// Multiplier shared by steps that never meet

module lsbf_geo_mul_share #(
    parameter N_OP  = 2,
    parameter TAG_W = 2
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [      N_OP-1:0] req_valid,
    input  wire [N_OP*TAG_W-1:0] req_tag,
    input  wire [   N_OP*34-1:0] req_a,
    input  wire [   N_OP*34-1:0] req_b,
    output wire [      N_OP-1:0] out_valid,
    output wire [     TAG_W-1:0] out_tag,
    output wire [          67:0] out_product
);

  // The steps are spaced by the pipeline so that at most one requests in a
  // cycle. The multiplier registers the selected operands before its first
  // product stage.
  localparam OP_W = 34;
  localparam OP_IDX_W = N_OP > 1 ? $clog2(N_OP) : 1;

  reg     [    OP_W-1:0] a_sel;
  reg     [    OP_W-1:0] b_sel;
  reg     [   TAG_W-1:0] tag_sel;
  reg     [OP_IDX_W-1:0] op_sel;
  integer                i;

  // Select the requesting step
  always @* begin
    a_sel   = {OP_W{1'b0}};
    b_sel   = {OP_W{1'b0}};
    tag_sel = {TAG_W{1'b0}};
    op_sel  = {OP_IDX_W{1'b0}};
    for (i = 0; i < N_OP; i = i + 1) begin
      a_sel   = a_sel | (req_a[i*OP_W+:OP_W] & {OP_W{req_valid[i]}});
      b_sel   = b_sel | (req_b[i*OP_W+:OP_W] & {OP_W{req_valid[i]}});
      tag_sel = tag_sel | (req_tag[i*TAG_W+:TAG_W] & {TAG_W{req_valid[i]}});
      if (req_valid[i]) op_sel = op_sel | i[OP_IDX_W-1:0];
    end
  end

  wire                      sel_valid = |req_valid;
  wire [TAG_W+OP_IDX_W-1:0] sel_tag = {op_sel, tag_sel};
  wire                      mul_valid;
  wire [TAG_W+OP_IDX_W-1:0] mul_tag;
  wire [        2*OP_W-1:0] mul_product;

  lsbf_geo_mul #(
      .A_W  (OP_W),
      .B_W  (OP_W),
      .TAG_W(TAG_W + OP_IDX_W)
  ) u_mul (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (sel_valid),
      .in_tag     (sel_tag),
      .in_a       (a_sel),
      .in_b       (b_sel),
      .out_valid  (mul_valid),
      .out_tag    (mul_tag),
      .out_product(mul_product)
  );

  // Return the result to the step that asked
  reg [N_OP-1:0] out_valid_bits;

  always @* begin
    for (i = 0; i < N_OP; i = i + 1) begin
      out_valid_bits[i] = mul_valid && mul_tag[TAG_W+:OP_IDX_W] == i[OP_IDX_W-1:0];
    end
  end

  assign out_valid   = out_valid_bits;
  assign out_tag     = mul_tag[TAG_W-1:0];
  assign out_product = mul_product;

endmodule
