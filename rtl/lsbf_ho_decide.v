// Handover position test

`include "lsbf_defs.vh"

module lsbf_ho_decide (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          flush,
    input  wire                                          start,
    input  wire [                       `LSBF_DIR_W-1:0] geo_u,
    input  wire [`LSBF_RANGE_W-`LSBF_HO_RANGE_SHIFT-1:0] geo_range_coarse,
    input  wire [   `LSBF_DATA_W-`LSBF_HO_VEL_SHIFT-1:0] geo_vel_coarse,
    input  wire [                     `LSBF_HO_DT_W-1:0] lead,
    input  wire [                 `LSBF_HO_MARGIN_W-1:0] margin,
    output wire                                          done,
    output wire                                          past
);

  localparam RW = `LSBF_HO_RANGE_W;
  localparam DTW = `LSBF_HO_DT_W;
  localparam UW = `LSBF_DIR_W;
  localparam VW = `LSBF_HO_VEL_W;
  localparam VC_W = `LSBF_DATA_W - `LSBF_HO_VEL_SHIFT;
  localparam DXP_W = UW + RW + 1;
  localparam RANGE_LO_W = RW / 2;
  localparam RANGE_HI_W = RW - RANGE_LO_W;
  localparam DX_LO_W = UW + RANGE_LO_W + 1;
  localparam DX_HI_W = UW + RANGE_HI_W + 1;
  localparam VP_W = VW + DTW + 1;
  localparam ADV_W = VP_W + 11;
  localparam CMP_W = 40;
  localparam RS = `LSBF_HO_RANGE_SHIFT;
  localparam DX_SHIFT = `LSBF_DIR_FRAC - RS;

  localparam signed [10:0] ADV_MUL = `LSBF_HO_ADV_MUL;
  localparam signed [VC_W-1:0] VEL_MAX = (1 << (VW - 1)) - 1;
  localparam signed [VC_W-1:0] VEL_MIN = -(1 << (VW - 1));
  localparam [`LSBF_RANGE_W-RS-1:0] RANGE_MAX = (1 << RW) - 1;

  reg [        2:0] valid_reg;

  reg [     RW-1:0] range_reg;
  reg [     UW-1:0] u_reg;
  reg [     VW-1:0] vel_reg;
  reg [    DTW-1:0] lead_reg;

  reg [DX_LO_W-1:0] dx_lo_reg;
  reg [DX_HI_W-1:0] dx_hi_reg;
  reg [   VP_W-1:0] vel_prod_reg;
  reg [  ADV_W-1:0] adv_prod_reg;
  reg [  CMP_W-1:0] dx_reg;
  reg               past_reg;

  // Clamp the range, given in 2^-6 m so the multiply stays at 16 by 17 bits
  always @(posedge clk) begin
    if (start) begin
      range_reg <= (geo_range_coarse > RANGE_MAX) ? RANGE_MAX[RW-1:0] : geo_range_coarse[RW-1:0];
      u_reg     <= geo_u;
      if ($signed(geo_vel_coarse) > VEL_MAX) begin
        vel_reg <= VEL_MAX[VW-1:0];
      end else if ($signed(geo_vel_coarse) < VEL_MIN) begin
        vel_reg <= VEL_MIN[VW-1:0];
      end else begin
        vel_reg <= geo_vel_coarse[VW-1:0];
      end
      lead_reg <= lead;
    end
  end

  // Multiply direction by each half of the range and velocity by lead
  // The direction product is split because a full 16 by 17 multiply missed
  // the clock; its halves are summed in the next stage beside the advance.
  always @(posedge clk) begin
    dx_lo_reg    <= $signed(u_reg) * $signed({1'b0, range_reg[RANGE_LO_W-1:0]});
    dx_hi_reg    <= $signed(u_reg) * $signed({1'b0, range_reg[RW-1:RANGE_LO_W]});
    vel_prod_reg <= $signed(vel_reg) * $signed({1'b0, lead_reg});
  end

  // Join the direction product halves
  wire [DXP_W-1:0] dx_hi_ext = {
    {(DXP_W - DX_HI_W - RANGE_LO_W) {dx_hi_reg[DX_HI_W-1]}}, dx_hi_reg, {RANGE_LO_W{1'b0}}
  };
  wire [DXP_W-1:0] dx_lo_ext = {{(DXP_W - DX_LO_W) {dx_lo_reg[DX_LO_W-1]}}, dx_lo_reg};
  wire [DXP_W-1:0] dx_prod = dx_hi_ext + dx_lo_ext;

  // Scale both to 2^-10 m
  // The advance constant 687 / 2^32 stands for 2^6 x 2.5 ns, the velocity being
  // in 2^-4 m/s and the advance in 2^-10 m, one sample at 400 MHz.
  always @(posedge clk) begin
    adv_prod_reg <= $signed(vel_prod_reg) * ADV_MUL;
    dx_reg <= {{(CMP_W - DXP_W + DX_SHIFT) {dx_prod[DXP_W-1]}}, dx_prod[DXP_W-1:DX_SHIFT]};
  end

  // Compare the distance past the mast with the margin
  wire [CMP_W-1:0] adv = {
    {(CMP_W - ADV_W + `LSBF_HO_ADV_SHIFT) {adv_prod_reg[ADV_W-1]}},
    adv_prod_reg[ADV_W-1:`LSBF_HO_ADV_SHIFT]
  };
  wire [CMP_W-1:0] beyond = adv - dx_reg;
  wire [CMP_W-1:0] margin_wide = {{(CMP_W - `LSBF_HO_MARGIN_W) {1'b0}}, margin};

  always @(posedge clk) begin
    past_reg <= $signed(beyond) > $signed(margin_wide);
  end

  // Track the stages
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= 3'b000;
    end else begin
      valid_reg <= {valid_reg[1:0], start};
    end
  end

  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= valid_reg[2];
    end
  end

  assign done = done_reg;
  assign past = past_reg;

endmodule
