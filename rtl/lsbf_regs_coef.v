// Coefficient bank window

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_regs_coef #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4,
    parameter N_TAP  = 3
) (
    input  wire                             wr_en,
    input  wire                             rd_en,
    input  wire                             we,
    input  wire [                     13:2] addr,
    input  wire [         `LSBF_COEF_W-1:0] wdata,
    input  wire [    `LSBF_COEF_STRB_W-1:0] wstrb,
    output wire                             err,
    input  wire [               N_BEAM-1:0] master_sel,
    input  wire [`LSBF_SHADOW_W*N_BEAM-1:0] shadow_state,
    input  wire [               N_BEAM-1:0] gen_hold,
    output wire                             coef_wr_en,
    output wire                             coef_wr_bank,
    output wire [     `LSBF_BEAM_IDX_W-1:0] coef_wr_beam,
    output wire [     `LSBF_ELEM_IDX_W-1:0] coef_wr_elem,
    output wire [      `LSBF_TAP_IDX_W-1:0] coef_wr_tap,
    output wire                             coef_wr_q,
    output wire [         `LSBF_COEF_W-1:0] coef_wr_data,
    output wire [    `LSBF_COEF_STRB_W-1:0] coef_wr_strb,
    output wire                             coef_rd_en,
    output wire                             coef_rd_bank,
    output wire [     `LSBF_BEAM_IDX_W-1:0] coef_rd_beam,
    output wire [     `LSBF_ELEM_IDX_W-1:0] coef_rd_elem,
    output wire [      `LSBF_TAP_IDX_W-1:0] coef_rd_tap,
    output wire                             coef_rd_q
);

  // Mark indices inside the build
  localparam [7:0] BEAM_WIDE = ~(8'hFF << N_BEAM);
  localparam [3:0] BEAM_ONES = BEAM_WIDE[3:0];

  localparam [63:0] ELEM_WIDE = ~(64'hFFFF_FFFF_FFFF_FFFF << N_ELEM);
  localparam [31:0] ELEM_ONES = ELEM_WIDE[31:0];

  localparam [7:0] TAP_ONES = ~(8'hFF << N_TAP);

  // Split the address
  wire                           bank = addr[`LSBF_ADDR_COEF_BANK];
  wire    [`LSBF_BEAM_IDX_W-1:0] beam = addr[`LSBF_ADDR_COEF_BEAM];
  wire    [`LSBF_ELEM_IDX_W-1:0] elem = addr[`LSBF_ADDR_COEF_ELEM];
  wire    [ `LSBF_TAP_IDX_W-1:0] tap = addr[`LSBF_ADDR_COEF_TAP];
  wire                           quad = addr[`LSBF_ADDR_COEF_Q];

  // Look up the addressed beam's bank state
  reg                            master;
  reg     [  `LSBF_SHADOW_W-1:0] state;
  reg                            held;
  integer                        b;

  always @* begin
    master = 1'b0;
    state  = `LSBF_SHADOW_FREE;
    held   = 1'b0;
    for (b = 0; b < N_BEAM; b = b + 1) begin
      if (beam == b[`LSBF_BEAM_IDX_W-1:0]) begin
        master = master_sel[b];
        state  = shadow_state[b*`LSBF_SHADOW_W+:`LSBF_SHADOW_W];
        held   = gen_hold[b];
      end
    end
  end

  // Check the index, and for writes the shadow

  wire in_build = BEAM_ONES[beam] && ELEM_ONES[elem] && TAP_ONES[tap];
  wire shadow_open = bank != master && state == `LSBF_SHADOW_FREE && !held;
  wire ok = in_build && (!we || shadow_open);

  assign err          = !ok;

  assign coef_wr_en   = wr_en && ok && |wstrb;
  assign coef_wr_bank = bank;
  assign coef_wr_beam = beam;
  assign coef_wr_elem = elem;
  assign coef_wr_tap  = tap;
  assign coef_wr_q    = quad;
  assign coef_wr_data = wdata;
  assign coef_wr_strb = wstrb;

  assign coef_rd_en   = rd_en && ok;
  assign coef_rd_bank = bank;
  assign coef_rd_beam = beam;
  assign coef_rd_elem = elem;
  assign coef_rd_tap  = tap;
  assign coef_rd_q    = quad;

endmodule
