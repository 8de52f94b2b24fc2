// Solver scale and loading

`include "lsbf_defs.vh"

module lsbf_solver_setup #(
    parameter N_ELEM = 16
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_rst,

    input wire                     in_valid,
    input wire [              1:0] in_beam,
    input wire [`LSBF_SNAPE_W-1:0] in_energy,
    input wire [ `LSBF_LOAD_W-1:0] in_load,

    output wire               out_valid,
    output wire        [ 1:0] out_beam,
    output wire signed [ 6:0] out_shift,
    output wire        [22:0] out_diag
);

  // The snapshots and triangle of a beam are scaled by 2^shift so that the
  // triangle's Frobenius bound sqrt(E (1 + LOAD/2^12)) lies in [2^21.5, 2^22.5).
  // The initial diagonal is sqrt(LOAD E / (2^12 N_ELEM)) at the same scale,
  // rounded to an integer.

  localparam E_W = `LSBF_SNAPE_W;
  localparam LOAD_W = `LSBF_LOAD_W;
  localparam RECIP_SHIFT = 26;
  localparam RECIP_N_INT = (2 ** RECIP_SHIFT + N_ELEM / 2) / N_ELEM;
  localparam [24:0] RECIP_N = RECIP_N_INT[24:0];
  localparam SQ_W = 46;
  localparam ROOT_W = 23;

  // Position of the leading one
  function [5:0] lead48;
    input [47:0] value;
    integer k;
    begin
      lead48 = 6'd0;
      for (k = 0; k < 48; k = k + 1) if (value[k]) lead48 = k[5:0];
    end
  endfunction

  // Stage 1: leading one of the energy
  reg              s1_valid;
  reg [       1:0] s1_beam;
  reg [   E_W-1:0] s1_energy;
  reg [LOAD_W-1:0] s1_load;
  reg [       5:0] s1_energy_lead;

  always @(posedge clk) begin
    s1_beam        <= in_beam;
    s1_energy      <= in_energy;
    s1_load        <= in_load;
    s1_energy_lead <= lead48(in_energy);
  end

  // Stage 2: normalized energy and one plus the loading
  reg               s2_valid;
  reg  [       1:0] s2_beam;
  reg  [       5:0] s2_energy_lead;
  reg  [      23:0] s2_energy_norm;
  reg  [LOAD_W-1:0] s2_load;
  reg  [      16:0] s2_one_plus_load;

  // Keep the leading bits of aligned values only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   E_W-1:0] energy_aligned = s1_energy << (6'd47 - s1_energy_lead);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    s2_beam          <= s1_beam;
    s2_energy_lead   <= s1_energy_lead;
    s2_energy_norm   <= energy_aligned[E_W-1:E_W-24];
    s2_load          <= s1_load;
    s2_one_plus_load <= {1'b0, s1_load} + 17'd4096;
  end

  // Stage 3: products with the loading and with one plus the loading
  reg        s3_valid;
  reg [ 1:0] s3_beam;
  reg [ 5:0] s3_energy_lead;
  reg [39:0] s3_product;
  reg [40:0] s3_bound;

  always @(posedge clk) begin
    s3_beam        <= s2_beam;
    s3_energy_lead <= s2_energy_lead;
    s3_product     <= s2_energy_norm * s2_load;
    s3_bound       <= s2_energy_norm * s2_one_plus_load;
  end

  // Stage 4: shift from the bound, normalize the loading product
  reg               s4_valid;
  reg        [ 1:0] s4_beam;
  reg               s4_unloaded;
  reg signed [ 6:0] s4_shift;
  reg        [ 5:0] s4_energy_lead;
  reg        [ 5:0] s4_product_lead;
  reg        [23:0] s4_product_norm;

  wire       [ 5:0] bound_lead = lead48({7'd0, s3_bound});
  wire       [ 6:0] bound_span = {1'b0, bound_lead} + {1'b0, s3_energy_lead} - 7'd34;
  wire       [ 6:0] bound_half = bound_span >> 1;
  wire       [ 5:0] product_lead = lead48({8'd0, s3_product});
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [39:0] product_aligned = s3_product << (6'd39 - product_lead);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    s4_beam         <= s3_beam;
    s4_unloaded     <= s3_product == 40'd0;
    s4_shift        <= 7'sd22 - $signed(bound_half);
    s4_energy_lead  <= s3_energy_lead;
    s4_product_lead <= product_lead;
    s4_product_norm <= product_aligned[39:16];
  end

  // Stage 5: divide by the element count
  reg               s5_valid;
  reg        [ 1:0] s5_beam;
  reg               s5_unloaded;
  reg signed [ 6:0] s5_shift;
  reg signed [ 8:0] s5_scale;
  reg        [48:0] s5_square_wide;

  always @(posedge clk) begin
    s5_beam <= s4_beam;
    s5_unloaded <= s4_unloaded;
    s5_shift <= s4_shift;
    s5_scale <= $signed(
        {3'b000, s4_product_lead}
    ) + $signed(
        {3'b000, s4_energy_lead}
    ) + $signed(
        {s4_shift[6], s4_shift, 1'b0}
    ) - 9'sd58 - RECIP_SHIFT[8:0];
    s5_square_wide <= s4_product_norm * RECIP_N;
  end

  // Stage 6: align the squared diagonal
  reg                   s6_valid;
  reg        [     1:0] s6_beam;
  reg signed [     6:0] s6_shift;
  reg        [SQ_W-1:0] s6_square;

  // The loaded diagonal never exceeds the triangle's bound of 2^22, so its
  // square fits SQ_W bits and the upper bits of both shifts are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [    95:0] square_up = {47'd0, s5_square_wide} << s5_scale[6:0];
  wire       [    48:0] square_down = s5_square_wide >> (-s5_scale);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    s6_beam  <= s5_beam;
    s6_shift <= s5_shift;
    if (s5_unloaded) begin
      s6_square <= {SQ_W{1'b0}};
    end else if (s5_scale >= 0) begin
      s6_square <= square_up[SQ_W-1:0];
    end else begin
      s6_square <= square_down[SQ_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
      s6_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
      s5_valid <= s4_valid;
      s6_valid <= s5_valid;
    end
  end

  // Square root, one root bit per stage
  wire                     root_valid [0:ROOT_W];
  wire        [       1:0] root_beam  [0:ROOT_W];
  wire signed [       6:0] root_shift [0:ROOT_W];
  wire        [  SQ_W-1:0] root_square[0:ROOT_W];
  wire        [  SQ_W-1:0] root_rem   [0:ROOT_W];
  wire        [ROOT_W-1:0] root_value [0:ROOT_W];

  assign root_valid[0]  = s6_valid;
  assign root_beam[0]   = s6_beam;
  assign root_shift[0]  = s6_shift;
  assign root_square[0] = s6_square;
  assign root_rem[0]    = {SQ_W{1'b0}};
  assign root_value[0]  = {ROOT_W{1'b0}};

  genvar k;
  generate
    for (k = 0; k < ROOT_W; k = k + 1) begin : g_root
      localparam BIT = ROOT_W - 1 - k;
      wire       [  SQ_W-1:0] rem_next = {root_rem[k][SQ_W-3:0], root_square[k][2*BIT+1-:2]};
      wire       [  SQ_W-1:0] trial = {{(SQ_W - ROOT_W - 2) {1'b0}}, root_value[k], 2'b01};
      wire                    fits = rem_next >= trial;
      reg                     valid_reg;
      reg        [       1:0] beam_reg;
      reg signed [       6:0] shift_reg;
      reg        [  SQ_W-1:0] square_reg;
      reg        [  SQ_W-1:0] rem_reg;
      reg        [ROOT_W-1:0] value_reg;

      always @(posedge clk) begin
        if (!rst_n || ctl_rst) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= root_valid[k];
        end
      end

      // Take the next root bit where the trial fits
      always @(posedge clk) begin
        beam_reg   <= root_beam[k];
        shift_reg  <= root_shift[k];
        square_reg <= root_square[k];
        rem_reg    <= fits ? rem_next - trial : rem_next;
        value_reg  <= {root_value[k][ROOT_W-2:0], fits};
      end

      assign root_valid[k+1]  = valid_reg;
      assign root_beam[k+1]   = beam_reg;
      assign root_shift[k+1]  = shift_reg;
      assign root_square[k+1] = square_reg;
      assign root_rem[k+1]    = rem_reg;
      assign root_value[k+1]  = value_reg;
    end
  endgenerate

  // Round to the nearest integer
  reg out_valid_reg;
  reg [1:0] out_beam_reg;
  reg signed [6:0] out_shift_reg;
  reg [ROOT_W-1:0] out_diag_reg;

  wire round_up = root_rem[ROOT_W] > {{(SQ_W - ROOT_W) {1'b0}}, root_value[ROOT_W]};

  always @(posedge clk) begin
    out_beam_reg  <= root_beam[ROOT_W];
    out_shift_reg <= root_shift[ROOT_W];
    out_diag_reg  <= root_value[ROOT_W] + {{(ROOT_W - 1) {1'b0}}, round_up};
  end

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= root_valid[ROOT_W];
    end
  end

  assign out_valid = out_valid_reg;
  assign out_beam  = out_beam_reg;
  assign out_shift = out_shift_reg;
  assign out_diag  = out_diag_reg;

endmodule
