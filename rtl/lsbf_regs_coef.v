// Coefficient bank window

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_regs_coef #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4,
    parameter N_TAP  = 3
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             wr_en,
    input  wire                             rd_en,
    input  wire [                     13:2] addr,
    input  wire [         `LSBF_COEF_W-1:0] wdata,
    input  wire [    `LSBF_COEF_STRB_W-1:0] wstrb,
    output wire                             err,
    output wire                             wr_refused,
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
  wire in_build = BEAM_ONES[beam] && ELEM_ONES[elem] && TAP_ONES[tap];

  assign err = !in_build;

  // Drive the bank ports from registers
  reg                          wr_go_reg;
  reg                          rd_en_reg;
  reg                          wr_bank_reg;
  reg  [ `LSBF_BEAM_IDX_W-1:0] wr_beam_reg;
  reg  [ `LSBF_ELEM_IDX_W-1:0] wr_elem_reg;
  reg  [  `LSBF_TAP_IDX_W-1:0] wr_tap_reg;
  reg                          wr_q_reg;
  reg  [     `LSBF_COEF_W-1:0] wr_data_reg;
  reg  [`LSBF_COEF_STRB_W-1:0] wr_strb_reg;
  reg                          rd_bank_reg;
  reg  [ `LSBF_BEAM_IDX_W-1:0] rd_beam_reg;
  reg  [ `LSBF_ELEM_IDX_W-1:0] rd_elem_reg;
  reg  [  `LSBF_TAP_IDX_W-1:0] rd_tap_reg;
  reg                          rd_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_go_reg <= 1'b0;
      rd_en_reg <= 1'b0;
    end else begin
      wr_go_reg <= wr_en && in_build;
      rd_en_reg <= rd_en && in_build;
    end
  end

  always @(posedge clk) begin
    if (wr_en) begin
      wr_bank_reg <= bank;
      wr_beam_reg <= beam;
      wr_elem_reg <= elem;
      wr_tap_reg  <= tap;
      wr_q_reg    <= quad;
      wr_data_reg <= wdata;
      wr_strb_reg <= wstrb;
    end
    if (rd_en) begin
      rd_bank_reg <= bank;
      rd_beam_reg <= beam;
      rd_elem_reg <= elem;
      rd_tap_reg  <= tap;
      rd_q_reg    <= quad;
    end
  end

  // Judge a write on the shadow of the cycle it reaches the bank
  // The state, master select and hold come from registers of other units and
  // the write must see them in the same cycle as the bank, so this judgement
  // is the one piece of logic on the port.
  reg                      master;
  reg [`LSBF_SHADOW_W-1:0] state;
  reg                      held;
  integer                  b;

  always @* begin
    master = 1'b0;
    state  = `LSBF_SHADOW_FREE;
    held   = 1'b0;
    for (b = 0; b < N_BEAM; b = b + 1) begin
      if (wr_beam_reg == b[`LSBF_BEAM_IDX_W-1:0]) begin
        master = master_sel[b];
        state  = shadow_state[b*`LSBF_SHADOW_W+:`LSBF_SHADOW_W];
        held   = gen_hold[b];
      end
    end
  end

  wire shadow_open = wr_bank_reg != master && state == `LSBF_SHADOW_FREE && !held;

  // Send an accepted write to the bank from registers
  // The bank takes the word a cycle after its judgement, in the cycle BVALID
  // rises, so the hold and state never reach the bank's thousands of word
  // enables. A generator run that takes the shadow in that cycle writes its
  // first word many cycles later and overwrites it.
  reg                          bank_wr_en_reg;
  reg                          bank_wr_bank_reg;
  reg  [ `LSBF_BEAM_IDX_W-1:0] bank_wr_beam_reg;
  reg  [ `LSBF_ELEM_IDX_W-1:0] bank_wr_elem_reg;
  reg  [  `LSBF_TAP_IDX_W-1:0] bank_wr_tap_reg;
  reg                          bank_wr_q_reg;
  reg  [     `LSBF_COEF_W-1:0] bank_wr_data_reg;
  reg  [`LSBF_COEF_STRB_W-1:0] bank_wr_strb_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_wr_en_reg <= 1'b0;
    end else begin
      bank_wr_en_reg <= wr_go_reg && shadow_open && |wr_strb_reg;
    end
  end

  always @(posedge clk) begin
    if (wr_go_reg) begin
      bank_wr_bank_reg <= wr_bank_reg;
      bank_wr_beam_reg <= wr_beam_reg;
      bank_wr_elem_reg <= wr_elem_reg;
      bank_wr_tap_reg  <= wr_tap_reg;
      bank_wr_q_reg    <= wr_q_reg;
      bank_wr_data_reg <= wr_data_reg;
      bank_wr_strb_reg <= wr_strb_reg;
    end
  end

  assign wr_refused   = wr_go_reg && !shadow_open;
  assign coef_wr_en   = bank_wr_en_reg;
  assign coef_wr_bank = bank_wr_bank_reg;
  assign coef_wr_beam = bank_wr_beam_reg;
  assign coef_wr_elem = bank_wr_elem_reg;
  assign coef_wr_tap  = bank_wr_tap_reg;
  assign coef_wr_q    = bank_wr_q_reg;
  assign coef_wr_data = bank_wr_data_reg;
  assign coef_wr_strb = bank_wr_strb_reg;

  assign coef_rd_en   = rd_en_reg;
  assign coef_rd_bank = rd_bank_reg;
  assign coef_rd_beam = rd_beam_reg;
  assign coef_rd_elem = rd_elem_reg;
  assign coef_rd_tap  = rd_tap_reg;
  assign coef_rd_q    = rd_q_reg;

endmodule
