// Coefficient banks and shifts

`include "lsbf_defs.vh"

module lsbf_coef_bank #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4,
    parameter N_TAP  = 3
) (
    input  wire                                             clk,
    input  wire                                             rst_n,
    input  wire                                             wr_en,
    input  wire                                             wr_bank,
    input  wire [                                      1:0] wr_beam,
    input  wire [                                      4:0] wr_elem,
    input  wire [                                      2:0] wr_tap,
    input  wire                                             wr_q,
    input  wire [                         `LSBF_COEF_W-1:0] wr_data,
    input  wire [                                      2:0] wr_strb,
    input  wire                                             shift_wr_en,
    input  wire                                             shift_wr_bank,
    input  wire [                                      1:0] shift_wr_beam,
    input  wire [                        `LSBF_SHIFT_W-1:0] shift_wr_data,
    input  wire [                                      1:0] shift_wr_tx_strb,
    input  wire [                          `LSBF_TXG_W-1:0] shift_wr_txg_data,
    input  wire                                             gen_wr_en,
    input  wire [                                      1:0] gen_wr_beam,
    input  wire                                             gen_wr_bank,
    input  wire [                        `LSBF_FIELD_W-1:0] gen_wr_field,
    input  wire [                                      4:0] gen_wr_elem,
    input  wire [                                      2:0] gen_wr_tap,
    input  wire [                    `LSBF_COEF_CPLX_W-1:0] gen_wr_data,
    input  wire                                             rd_en,
    input  wire                                             rd_bank,
    input  wire [                                      1:0] rd_beam,
    input  wire [                                      4:0] rd_elem,
    input  wire [                                      2:0] rd_tap,
    input  wire                                             rd_q,
    output wire                                             rd_valid,
    output wire [                         `LSBF_COEF_W-1:0] rd_data,
    output wire [               2*`LSBF_SHIFT_W*N_BEAM-1:0] shift_regs,
    output wire [                 2*`LSBF_TXG_W*N_BEAM-1:0] txg_regs,
    input  wire [                               N_BEAM-1:0] master_sel,
    output wire [`LSBF_COEF_CPLX_W*N_BEAM*N_ELEM*N_TAP-1:0] comb_coef,
    output wire [                 `LSBF_SHIFT_W*N_BEAM-1:0] comb_shift,
    output wire [`LSBF_COEF_CPLX_W*N_BEAM*N_ELEM*N_TAP-1:0] tx_coef,
    output wire [                   `LSBF_TXG_W*N_BEAM-1:0] tx_gain
);

  localparam COEF_W = `LSBF_COEF_W;
  localparam COEF_CPLX_W = `LSBF_COEF_CPLX_W;
  localparam SHIFT_W = `LSBF_SHIFT_W;
  localparam TXG_W = `LSBF_TXG_W;
  localparam TXG_SHIFT_W = `LSBF_TXG_SHIFT_W;
  localparam N_SLOT = N_ELEM * N_TAP;
  localparam N_COEF = N_BEAM * N_SLOT;
  localparam BANK_W = COEF_CPLX_W * N_COEF;
  localparam BEAM_W = COEF_CPLX_W * N_SLOT;
  localparam N_WORD = 2 * 2 * N_COEF;
  localparam N_GROUP = 2 * N_BEAM * 2;

  // Count each mux's output register as the last of its A+P-1 select stages
  localparam SHIFT_SEL_DEPTH = `LSBF_APPLY_LEAD + `LSBF_POS_SHIFT - 2;

  // Select the coefficients one stage earlier still, because the combiner and
  // the spreader copy them into a register next to every multiplier
  localparam COEF_SEL_DEPTH = `LSBF_APPLY_LEAD + `LSBF_POS_COEF - 3;
  localparam TX_COEF_SEL_DEPTH = `LSBF_APPLY_LEAD + `LSBF_POS_TX_COEF - 3;

  // Select the transmit gain one stage early, as the spreader copies it into
  // every element before use
  localparam TX_GAIN_SEL_DEPTH = `LSBF_APPLY_LEAD + `LSBF_POS_TX_GAIN - 3;

  genvar word;
  genvar bank;
  genvar beam;
  genvar slot;
  genvar group;
  genvar bit_index;

  // Decode the generator's field
  wire gen_coef = gen_wr_en && gen_wr_field == `LSBF_FIELD_COEF;
  wire gen_shift = gen_wr_en && gen_wr_field == `LSBF_FIELD_SHIFT;
  wire gen_gain = gen_wr_en && gen_wr_field == `LSBF_FIELD_TXG;

  // Store the halfwords, index ((n*N_BEAM+b)*N_SLOT+e*N_TAP+k)*2+q
  wire [COEF_W*N_WORD-1:0] store;

  generate
    for (word = 0; word < N_WORD; word = word + 1) begin : g_word
      localparam PART = word % 2;
      localparam TAP = (word / 2) % N_TAP;
      localparam ELEM = (word / 2 / N_TAP) % N_ELEM;
      localparam BEAM = (word / 2 / N_SLOT) % N_BEAM;
      localparam BANK = word / 2 / N_COEF;

      wire hit = wr_en && wr_bank == BANK[0] && wr_beam == BEAM[1:0] && wr_elem == ELEM[4:0] &&
          wr_tap == TAP[2:0] && wr_q == PART[0];
      wire gen_hit = gen_coef && gen_wr_bank == BANK[0] && gen_wr_beam == BEAM[1:0] &&
          gen_wr_elem == ELEM[4:0] && gen_wr_tap == TAP[2:0];
      reg [COEF_W-1:0] word_reg;

      // Write the generator's word or the strobed bytes
      always @(posedge clk) begin
        if (!rst_n) begin
          word_reg <= {COEF_W{1'b0}};
        end else if (gen_hit) begin
          word_reg <= gen_wr_data[PART*COEF_W+:COEF_W];
        end else if (hit) begin
          if (wr_strb[0]) word_reg[7:0] <= wr_data[7:0];
          if (wr_strb[1]) word_reg[15:8] <= wr_data[15:8];
          if (wr_strb[2]) word_reg[COEF_W-1:16] <= wr_data[COEF_W-1:16];
        end
      end

      assign store[word*COEF_W+:COEF_W] = word_reg;
    end
  endgenerate

  // Store the shifts and transmit gains, per beam {bank 1, bank 0}
  generate
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_shift_store
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        localparam BANK = bank;
        localparam BEAM = beam;

        wire reg_hit = shift_wr_bank == BANK[0] && shift_wr_beam == BEAM[1:0];
        wire gen_here = gen_wr_bank == BANK[0] && gen_wr_beam == BEAM[1:0];
        wire gen_shift_hit = gen_shift && gen_here;
        wire gen_gain_hit = gen_gain && gen_here;
        reg [SHIFT_W-1:0] shift_reg;
        reg [TXG_SHIFT_W-1:0] tx_shift_reg;
        reg [TXG_W-TXG_SHIFT_W-1:0] tx_mant_reg;

        always @(posedge clk) begin
          if (!rst_n) shift_reg <= {SHIFT_W{1'b0}};
          else if (gen_shift_hit) shift_reg <= gen_wr_data[SHIFT_W-1:0];
          else if (reg_hit && shift_wr_en) shift_reg <= shift_wr_data;
        end

        always @(posedge clk) begin
          if (!rst_n) tx_shift_reg <= `LSBF_TXG_SHIFT_RESET;
          else if (gen_gain_hit) tx_shift_reg <= gen_wr_data[TXG_SHIFT_W-1:0];
          else if (reg_hit && shift_wr_tx_strb[0])
            tx_shift_reg <= shift_wr_txg_data[TXG_SHIFT_W-1:0];
        end

        always @(posedge clk) begin
          if (!rst_n) tx_mant_reg <= `LSBF_TXG_MANT_RESET;
          else if (gen_gain_hit) tx_mant_reg <= gen_wr_data[TXG_W-1:TXG_SHIFT_W];
          else if (reg_hit && shift_wr_tx_strb[1])
            tx_mant_reg <= shift_wr_txg_data[TXG_W-1:TXG_SHIFT_W];
        end

        assign shift_regs[(2*beam+bank)*SHIFT_W+:SHIFT_W] = shift_reg;
        assign txg_regs[(2*beam+bank)*TXG_W+:TXG_W] = {tx_mant_reg, tx_shift_reg};
      end
    end
  endgenerate

  // Delay the bank selects to their consumers
  wire [N_BEAM-1:0] coef_sel;
  wire [N_BEAM-1:0] shift_sel;

  lsbf_delay #(
      .WIDTH(N_BEAM),
      .DEPTH(COEF_SEL_DEPTH),
      .RESET(1)
  ) u_coef_sel (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (master_sel),
      .out_data(coef_sel)
  );

  lsbf_delay #(
      .WIDTH(N_BEAM),
      .DEPTH(SHIFT_SEL_DEPTH - COEF_SEL_DEPTH),
      .RESET(1)
  ) u_shift_sel (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (coef_sel),
      .out_data(shift_sel)
  );

  // Delay the transmit selects from the combiner's
  wire [N_BEAM-1:0] tx_coef_sel;
  wire [N_BEAM-1:0] tx_gain_sel;

  lsbf_delay #(
      .WIDTH(N_BEAM),
      .DEPTH(TX_COEF_SEL_DEPTH - COEF_SEL_DEPTH),
      .RESET(1)
  ) u_tx_coef_sel (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (coef_sel),
      .out_data(tx_coef_sel)
  );

  lsbf_delay #(
      .WIDTH(N_BEAM),
      .DEPTH(TX_GAIN_SEL_DEPTH - TX_COEF_SEL_DEPTH),
      .RESET(1)
  ) u_tx_gain_sel (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (tx_coef_sel),
      .out_data(tx_gain_sel)
  );

  // Select the active bank for the combiner
  generate
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_select
      wire [ BEAM_W-1:0] bank0_coef = store[beam*BEAM_W+:BEAM_W];
      wire [ BEAM_W-1:0] bank1_coef = store[BANK_W+beam*BEAM_W+:BEAM_W];
      wire [SHIFT_W-1:0] bank0_shift = shift_regs[(2*beam)*SHIFT_W+:SHIFT_W];
      wire [SHIFT_W-1:0] bank1_shift = shift_regs[(2*beam+1)*SHIFT_W+:SHIFT_W];
      reg  [ BEAM_W-1:0] coef_reg;
      reg  [SHIFT_W-1:0] shift_reg;

      always @(posedge clk) begin
        coef_reg  <= coef_sel[beam] ? bank1_coef : bank0_coef;
        shift_reg <= shift_sel[beam] ? bank1_shift : bank0_shift;
      end

      assign comb_coef[beam*BEAM_W+:BEAM_W] = coef_reg;
      assign comb_shift[beam*SHIFT_W+:SHIFT_W] = shift_reg;
    end
  endgenerate

  // Select the transmit bank for the spreader
  generate
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_tx_select
      wire [BEAM_W-1:0] bank0_coef = store[beam*BEAM_W+:BEAM_W];
      wire [BEAM_W-1:0] bank1_coef = store[BANK_W+beam*BEAM_W+:BEAM_W];
      wire [ TXG_W-1:0] bank0_gain = txg_regs[(2*beam)*TXG_W+:TXG_W];
      wire [ TXG_W-1:0] bank1_gain = txg_regs[(2*beam+1)*TXG_W+:TXG_W];
      reg  [BEAM_W-1:0] coef_reg;
      reg  [ TXG_W-1:0] gain_reg;

      always @(posedge clk) begin
        coef_reg <= tx_coef_sel[beam] ? bank1_coef : bank0_coef;
        gain_reg <= tx_gain_sel[beam] ? bank1_gain : bank0_gain;
      end

      assign tx_coef[beam*BEAM_W+:BEAM_W] = coef_reg;
      assign tx_gain[beam*TXG_W+:TXG_W]   = gain_reg;
    end
  endgenerate

  // Decode the read address, one-hot
  wire [ N_SLOT-1:0] rd_slot_hit;
  wire [N_GROUP-1:0] rd_group_hit;

  generate
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin : g_slot_hit
      localparam ELEM = slot / N_TAP;
      localparam TAP = slot % N_TAP;

      assign rd_slot_hit[slot] = rd_elem == ELEM[4:0] && rd_tap == TAP[2:0];
    end

    for (group = 0; group < N_GROUP; group = group + 1) begin : g_group_hit
      localparam BANK = group / (2 * N_BEAM);
      localparam BEAM = (group / 2) % N_BEAM;
      localparam PART = group % 2;

      assign rd_group_hit[group] = rd_bank == BANK[0] && rd_beam == BEAM[1:0] && rd_q == PART[0];
    end
  endgenerate

  // Pick the slot in every (bank, beam, part) group
  wire [COEF_W*N_GROUP-1:0] group_pick;
  reg  [COEF_W*N_GROUP-1:0] group_reg;
  reg  [       N_GROUP-1:0] rd_group_hit_reg;

  generate
    for (group = 0; group < N_GROUP; group = group + 1) begin : g_read_slot
      wire [COEF_W*N_SLOT-1:0] column;

      for (slot = 0; slot < N_SLOT; slot = slot + 1) begin : g_slot
        localparam WORD = ((group / 2) * N_SLOT + slot) * 2 + group % 2;

        for (bit_index = 0; bit_index < COEF_W; bit_index = bit_index + 1) begin : g_bit
          assign column[bit_index*N_SLOT+slot] = rd_slot_hit[slot] & store[WORD*COEF_W+bit_index];
        end
      end

      for (bit_index = 0; bit_index < COEF_W; bit_index = bit_index + 1) begin : g_reduce
        assign group_pick[group*COEF_W+bit_index] = |column[bit_index*N_SLOT+:N_SLOT];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_en) begin
      group_reg <= group_pick;
      rd_group_hit_reg <= rd_group_hit;
    end
  end

  // Pick the group
  wire [COEF_W-1:0] rd_pick;
  reg               rd_stage_reg;
  reg  [COEF_W-1:0] rd_data_reg;
  reg               rd_valid_reg;

  generate
    for (bit_index = 0; bit_index < COEF_W; bit_index = bit_index + 1) begin : g_read_group
      wire [N_GROUP-1:0] column;

      for (group = 0; group < N_GROUP; group = group + 1) begin : g_group
        assign column[group] = rd_group_hit_reg[group] & group_reg[group*COEF_W+bit_index];
      end

      assign rd_pick[bit_index] = |column;
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_stage_reg) rd_data_reg <= rd_pick;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_stage_reg <= 1'b0;
      rd_valid_reg <= 1'b0;
    end else begin
      rd_stage_reg <= rd_en;
      rd_valid_reg <= rd_stage_reg;
    end
  end

  assign rd_valid = rd_valid_reg;
  assign rd_data  = rd_data_reg;

endmodule
