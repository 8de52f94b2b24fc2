// Per-beam registers

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_regs_beam #(
    parameter N_BEAM = 4
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 wr_en,
    input  wire                                 we,
    input  wire [                          7:0] addr,
    // No per-beam register uses the top byte
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             `LSBF_DATA_W-1:0] wdata,
    input  wire [             `LSBF_DATA_W-1:0] wmask,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                 err,
    output wire [             `LSBF_DATA_W-1:0] rd_word,
    output wire [  `LSBF_MAST_IDX_W*N_BEAM-1:0] mast_idx,
    output wire [                   N_BEAM-1:0] tx_conj,
    output wire [                   N_BEAM-1:0] beam_auto,
    output wire [`LSBF_TRAIN_SLOT_W*N_BEAM-1:0] train_slot,
    input  wire [       `LSBF_CNT_W*N_BEAM-1:0] out_sat_cnt,
    input  wire [      `LSBF_FREQ_W*N_BEAM-1:0] nco_freq,
    input  wire [      `LSBF_RATE_W*N_BEAM-1:0] nco_rate,
    input  wire [     `LSBF_PHASE_W*N_BEAM-1:0] nco_phase,
    output wire                                 shift_wr_en,
    output wire                                 shift_wr_bank,
    output wire [         `LSBF_BEAM_IDX_W-1:0] shift_wr_beam,
    output wire [            `LSBF_SHIFT_W-1:0] shift_wr_data,
    output wire [                          1:0] shift_wr_tx_strb,
    output wire [              `LSBF_TXG_W-1:0] shift_wr_txg_data,
    input  wire [   2*`LSBF_SHIFT_W*N_BEAM-1:0] shift_regs,
    input  wire [     2*`LSBF_TXG_W*N_BEAM-1:0] txg_regs,
    input  wire [                   N_BEAM-1:0] gen_hold,
    input  wire [                   N_BEAM-1:0] master_sel,
    input  wire [    `LSBF_SHADOW_W*N_BEAM-1:0] shadow_state
);

  localparam DW = `LSBF_DATA_W;
  localparam CW = `LSBF_CNT_W;
  localparam HW = `LSBF_SHIFT_W;
  localparam GW = `LSBF_TXG_W;
  localparam MW = `LSBF_MAST_IDX_W;
  localparam TW = `LSBF_TRAIN_SLOT_W;
  localparam [7:0] BEAM_WIDE = ~(8'hFF << N_BEAM);
  localparam [3:0] BEAM_ONES = BEAM_WIDE[3:0];
  localparam CFG_W = `LSBF_BEAM_CFG_W;
  localparam [CFG_W-1:0] CFG_MASK = `LSBF_BEAM_CFG_MASK;

  wire    [`LSBF_BEAM_IDX_W-1:0] index = addr[`LSBF_ADDR_BEAM_IDX];
  wire    [                 5:0] offset = addr[5:0];

  // Hold BEAM_CFG words, reserved bits at zero
  reg     [    CFG_W*N_BEAM-1:0] cfg_reg;

  // Select the addressed beam of every field
  reg     [              DW-1:0] sel_freq;
  reg     [              DW-1:0] sel_rate;
  reg     [              DW-1:0] sel_phase;
  reg     [           CFG_W-1:0] sel_cfg;
  reg     [              HW-1:0] sel_shift0;
  reg     [              HW-1:0] sel_shift1;
  reg     [              GW-1:0] sel_txg0;
  reg     [              GW-1:0] sel_txg1;
  reg                            sel_hold;
  reg     [              CW-1:0] sel_sat;
  reg                            sel_master;
  reg     [  `LSBF_SHADOW_W-1:0] sel_state;
  integer                        b;

  always @* begin
    sel_freq   = {DW{1'b0}};
    sel_rate   = {DW{1'b0}};
    sel_phase  = {DW{1'b0}};
    sel_cfg    = {CFG_W{1'b0}};
    sel_shift0 = {HW{1'b0}};
    sel_shift1 = {HW{1'b0}};
    sel_txg0   = {GW{1'b0}};
    sel_txg1   = {GW{1'b0}};
    sel_hold   = 1'b0;
    sel_sat    = {CW{1'b0}};
    sel_master = 1'b0;
    sel_state  = `LSBF_SHADOW_FREE;
    for (b = 0; b < N_BEAM; b = b + 1) begin
      if (index == b[`LSBF_BEAM_IDX_W-1:0]) begin
        sel_freq = sel_freq | nco_freq[b*DW+:DW];
        sel_rate = sel_rate | nco_rate[b*DW+:DW];
        sel_phase = sel_phase | nco_phase[b*DW+:DW];
        sel_cfg = sel_cfg | cfg_reg[b*CFG_W+:CFG_W];
        sel_shift0 = sel_shift0 | shift_regs[2*b*HW+:HW];
        sel_shift1 = sel_shift1 | shift_regs[(2*b+1)*HW+:HW];
        sel_txg0 = txg_regs[2*b*GW+:GW];
        sel_txg1 = txg_regs[(2*b+1)*GW+:GW];
        sel_hold = gen_hold[b];
        sel_sat = sel_sat | out_sat_cnt[b*CW+:CW];
        sel_master = master_sel[b];
        sel_state = shadow_state[b*`LSBF_SHADOW_W+:`LSBF_SHADOW_W];
      end
    end
  end

  // Lay out a SHIFT word from the receive shift and the transmit gain
  function [DW-1:0] shift_word;
    input [HW-1:0] shift;
    input [GW-1:0] gain;
    begin
      shift_word = {DW{1'b0}};
      shift_word[`LSBF_SHIFT_FIELD] = shift;
      shift_word[`LSBF_SHIFT_TX_SHIFT] = gain[`LSBF_TXG_SHIFT_W-1:0];
      shift_word[`LSBF_SHIFT_TX_MANT] = gain[GW-1:`LSBF_TXG_SHIFT_W];
    end
  endfunction

  // Select the addressed register
  reg          mapped;
  reg [DW-1:0] word;

  always @* begin
    mapped = 1'b1;
    word   = {DW{1'b0}};
    case (offset)
      `LSBF_BREG_NCO_FREQ:    word = sel_freq;
      `LSBF_BREG_NCO_RATE:    word = sel_rate;
      `LSBF_BREG_NCO_PHASE:   word = sel_phase;
      `LSBF_BREG_BEAM_CFG:    word[CFG_W-1:0] = sel_cfg;
      `LSBF_BREG_SHIFT0:      word = shift_word(sel_shift0, sel_txg0);
      `LSBF_BREG_SHIFT1:      word = shift_word(sel_shift1, sel_txg1);
      `LSBF_BREG_OUT_SAT_CNT: word[CW-1:0] = sel_sat;
      default:                mapped = 1'b0;
    endcase
  end

  // Allow shift writes only to the inactive bank of a free shadow
  wire shift_write = we && (offset == `LSBF_BREG_SHIFT0 || offset == `LSBF_BREG_SHIFT1);
  wire shift_bank = offset == `LSBF_BREG_SHIFT1;
  wire shadow_open = shift_bank != sel_master && sel_state == `LSBF_SHADOW_FREE && !sel_hold;
  wire in_build = BEAM_ONES[index];
  wire ok = mapped && in_build && !(shift_write && !shadow_open);

  // Update the addressed beam
  wire wr_cfg = wr_en && ok && offset == `LSBF_BREG_BEAM_CFG;
  integer u;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_reg <= {(CFG_W * N_BEAM) {1'b0}};
    end else begin
      for (u = 0; u < N_BEAM; u = u + 1) begin
        if (wr_cfg && index == u[`LSBF_BEAM_IDX_W-1:0]) begin
          cfg_reg[u*CFG_W+:CFG_W] <= `LSBF_MERGE(cfg_reg[u*CFG_W+:CFG_W], wdata[CFG_W-1:0],
                                                 wmask[CFG_W-1:0] & CFG_MASK);
        end
      end
    end
  end

  // Fan the fields out per beam
  reg [N_BEAM-1:0] tx_conj_bits;
  reg [N_BEAM-1:0] auto_bits;
  reg [TW*N_BEAM-1:0] train_slot_bits;
  reg [MW*N_BEAM-1:0] mast_idx_bits;
  integer f;

  always @* begin
    for (f = 0; f < N_BEAM; f = f + 1) begin
      tx_conj_bits[f] = cfg_reg[f*CFG_W+`LSBF_BEAM_CFG_TX_CONJ];
      auto_bits[f] = cfg_reg[f*CFG_W+`LSBF_BEAM_CFG_AUTO];
      train_slot_bits[f*TW+:TW] = cfg_reg[f*CFG_W+`LSBF_BEAM_CFG_TRAIN_SLOT_LSB+:TW];
      mast_idx_bits[f*MW+:MW] = cfg_reg[f*CFG_W+`LSBF_BEAM_CFG_MAST_IDX_LSB+:MW];
    end
  end

  assign err               = !ok;
  assign rd_word           = word;
  assign mast_idx          = mast_idx_bits;
  assign tx_conj           = tx_conj_bits;
  assign beam_auto         = auto_bits;
  assign train_slot        = train_slot_bits;

  assign shift_wr_en       = wr_en && ok && shift_write && wmask[0];
  assign shift_wr_bank     = shift_bank;
  assign shift_wr_beam     = index;
  assign shift_wr_data     = wdata[`LSBF_SHIFT_FIELD];
  assign shift_wr_tx_strb  = {2{wr_en && ok && shift_write}} & {wmask[16], wmask[8]};
  assign shift_wr_txg_data = {wdata[`LSBF_SHIFT_TX_MANT], wdata[`LSBF_SHIFT_TX_SHIFT]};

endmodule
