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
    output wire                                 shift_refused,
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
  reg     [              CW-1:0] sel_sat;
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
    sel_sat    = {CW{1'b0}};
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
        sel_sat = sel_sat | out_sat_cnt[b*CW+:CW];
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
  // The address is checked now, the shadow in the next cycle, when the
  // registered write reaches the bank.
  wire shift_write = we && (offset == `LSBF_BREG_SHIFT0 || offset == `LSBF_BREG_SHIFT1);
  wire shift_bank = offset == `LSBF_BREG_SHIFT1;
  wire in_build = BEAM_ONES[index];
  wire ok = mapped && in_build;

  // Update the addressed beam one cycle later, in step with the rest of the block
  reg wr_cfg;
  reg [`LSBF_BEAM_IDX_W-1:0] wr_index;
  reg [CFG_W-1:0] wr_data;
  reg [CFG_W-1:0] wr_mask;
  integer u;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_cfg <= 1'b0;
    end else begin
      wr_cfg <= wr_en && ok && offset == `LSBF_BREG_BEAM_CFG;
    end
  end

  always @(posedge clk) begin
    if (wr_en) begin
      wr_index <= index;
      wr_data  <= wdata[CFG_W-1:0];
      wr_mask  <= wmask[CFG_W-1:0] & CFG_MASK;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_reg <= {(CFG_W * N_BEAM) {1'b0}};
    end else begin
      for (u = 0; u < N_BEAM; u = u + 1) begin
        if (wr_cfg && wr_index == u[`LSBF_BEAM_IDX_W-1:0]) begin
          cfg_reg[u*CFG_W+:CFG_W] <= `LSBF_MERGE(cfg_reg[u*CFG_W+:CFG_W], wr_data, wr_mask);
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

  // Judge a shift write on the shadow of the cycle it reaches the bank
  // The state, master select and hold come from registers of other units and
  // the write must see them in the same cycle as the bank, so this judgement
  // is the one piece of logic on the port.
  reg          shift_go_reg;
  reg [   1:0] shift_strb_reg;
  reg          shift_bank_reg;
  reg [`LSBF_BEAM_IDX_W-1:0] shift_beam_reg;
  reg [HW-1:0] shift_data_reg;
  reg [GW-1:0] shift_txg_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      shift_go_reg <= 1'b0;
    end else begin
      shift_go_reg <= wr_en && ok && shift_write;
    end
  end

  always @(posedge clk) begin
    if (wr_en) begin
      shift_strb_reg <= {wmask[16], wmask[8]};
      shift_bank_reg <= shift_bank;
      shift_beam_reg <= index;
      shift_data_reg <= wdata[`LSBF_SHIFT_FIELD];
      shift_txg_reg  <= {wdata[`LSBF_SHIFT_TX_MANT], wdata[`LSBF_SHIFT_TX_SHIFT]};
    end
  end

  reg shift_rx_ok;
  reg shift_master;
  reg [`LSBF_SHADOW_W-1:0] shift_state;
  reg shift_held;
  integer h;

  always @* begin
    shift_master = 1'b0;
    shift_state  = `LSBF_SHADOW_FREE;
    shift_held   = 1'b0;
    for (h = 0; h < N_BEAM; h = h + 1) begin
      if (shift_beam_reg == h[`LSBF_BEAM_IDX_W-1:0]) begin
        shift_master = master_sel[h];
        shift_state  = shadow_state[h*`LSBF_SHADOW_W+:`LSBF_SHADOW_W];
        shift_held   = gen_hold[h];
      end
    end
    shift_rx_ok = shift_bank_reg != shift_master && shift_state == `LSBF_SHADOW_FREE && !shift_held;
  end

  reg shift_rx_mask_reg;

  always @(posedge clk) begin
    if (wr_en) shift_rx_mask_reg <= wmask[0];
  end

  assign shift_refused     = shift_go_reg && !shift_rx_ok;
  assign shift_wr_en       = shift_go_reg && shift_rx_ok && shift_rx_mask_reg;
  assign shift_wr_bank     = shift_bank_reg;
  assign shift_wr_beam     = shift_beam_reg;
  assign shift_wr_data     = shift_data_reg;
  assign shift_wr_tx_strb  = {2{shift_go_reg && shift_rx_ok}} & shift_strb_reg;
  assign shift_wr_txg_data = shift_txg_reg;

endmodule
