// Combiner and coefficient bank checkers

`include "lsbf_defs.vh"

module lsbf_coef_bank_sva #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4,
    parameter N_TAP  = 3
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             wr_en,
    input logic                                             wr_bank,
    input logic [                                      1:0] wr_beam,
    input logic [                                      2:0] wr_strb,
    input logic                                             shift_wr_en,
    input logic                                             shift_wr_bank,
    input logic [                                      1:0] shift_wr_beam,
    input logic                                             rd_en,
    input logic                                             rd_valid,
    input logic [                         `LSBF_COEF_W-1:0] rd_data,
    input logic [               2*`LSBF_SHIFT_W*N_BEAM-1:0] shift_regs,
    input logic [                               N_BEAM-1:0] master_sel,
    input logic [                               N_BEAM-1:0] coef_sel,
    input logic [                               N_BEAM-1:0] shift_sel,
    input logic [   `LSBF_COEF_W*4*N_BEAM*N_ELEM*N_TAP-1:0] store,
    input logic [`LSBF_COEF_CPLX_W*N_BEAM*N_ELEM*N_TAP-1:0] comb_coef,
    input logic [                 `LSBF_SHIFT_W*N_BEAM-1:0] comb_shift,
    input logic [                                      1:0] shift_wr_tx_strb,
    input logic                                             gen_wr_en,
    input logic [                                      1:0] gen_wr_beam,
    input logic [                 2*`LSBF_TXG_W*N_BEAM-1:0] txg_regs,
    input logic [                               N_BEAM-1:0] tx_coef_sel,
    input logic [                               N_BEAM-1:0] tx_gain_sel,
    input logic [`LSBF_COEF_CPLX_W*N_BEAM*N_ELEM*N_TAP-1:0] tx_coef,
    input logic [                   `LSBF_TXG_W*N_BEAM-1:0] tx_gain
);

  localparam SHIFT_W = `LSBF_SHIFT_W;
  localparam TXG_W = `LSBF_TXG_W;
  localparam TX_COEF_DELAY = `LSBF_APPLY_LEAD + `LSBF_POS_TX_COEF - 3;
  localparam TX_GAIN_DELAY = `LSBF_APPLY_LEAD + `LSBF_POS_TX_GAIN - 3;
  localparam BEAM_W = `LSBF_COEF_CPLX_W * N_ELEM * N_TAP;
  localparam BANK_W = BEAM_W * N_BEAM;
  localparam COEF_DELAY = `LSBF_APPLY_LEAD + `LSBF_POS_COEF - 3;
  localparam SHIFT_DELAY = `LSBF_APPLY_LEAD + `LSBF_POS_SHIFT - 2;
  localparam AGE_MAX = 64;

  // Count cycles since reset
  int unsigned age;

  always_ff @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < AGE_MAX) age <= age + 1;
  end

  // Check the read pipeline
  a_rd_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid == (age >= 2 && $past(rd_en, 2)))
  else $error("rd_valid does not follow rd_en by two cycles");

  a_rd_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> !$isunknown(rd_data))
  else $error("rd_data unknown while rd_valid");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rd_valid, rd_en, wr_en, shift_wr_en, master_sel}
  ))
  else $error("control input or rd_valid unknown after reset");

  a_write_strobe_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !$isunknown(
      {wr_bank, wr_beam, wr_strb}
  ))
  else $error("coefficient write address unknown");

  a_storage_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(shift_regs))
  else $error("shift storage unknown after reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 1 |-> !$isunknown(
      {comb_coef, comb_shift}
  ))
  else $error("combiner coefficients or shifts unknown after reset");

  // Check both select delays against the master select
  a_coef_sel_delay :
  assert property (@(posedge clk) disable iff (!rst_n) age >= COEF_DELAY |-> coef_sel == $past(
      master_sel, COEF_DELAY
  ))
  else $error("coefficient select is not master_sel delayed %0d cycles", COEF_DELAY);

  a_coef_sel_reset :
  assert property (@(posedge clk) disable iff (!rst_n) age < COEF_DELAY |-> coef_sel == '0)
  else $error("coefficient select left bank 0 before the reset value passed");

  // Check that coefficients and shift of one bank meet the same sample
  a_same_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      age >= SHIFT_DELAY - COEF_DELAY |-> shift_sel == $past(
      coef_sel, SHIFT_DELAY - COEF_DELAY
  ))
  else $error("shift select does not follow the coefficient select");

  // Pick the selected banks at module level, because Verilator 5.052 takes the $past of a
  // signal declared inside a generate block from the first block in every block
  logic [N_BEAM-1:0][ BEAM_W-1:0] coef_picked;
  logic [N_BEAM-1:0][SHIFT_W-1:0] shift_picked;
  logic [N_BEAM-1:0][ BEAM_W-1:0] tx_coef_picked;
  logic [N_BEAM-1:0][  TXG_W-1:0] tx_gain_picked;

  for (genvar beam = 0; beam < N_BEAM; beam++) begin : g_beam
    wire [ BEAM_W-1:0] bank0_coef = store[beam*BEAM_W+:BEAM_W];
    wire [ BEAM_W-1:0] bank1_coef = store[BANK_W+beam*BEAM_W+:BEAM_W];
    wire [SHIFT_W-1:0] bank0_shift = shift_regs[(2*beam)*SHIFT_W+:SHIFT_W];
    wire [SHIFT_W-1:0] bank1_shift = shift_regs[(2*beam+1)*SHIFT_W+:SHIFT_W];

    assign coef_picked[beam]  = coef_sel[beam] ? bank1_coef : bank0_coef;
    assign shift_picked[beam] = shift_sel[beam] ? bank1_shift : bank0_shift;

    a_coef_mux :
    assert property (@(posedge clk) disable iff (!rst_n)
        age >= 1 |-> comb_coef[beam*BEAM_W+:BEAM_W] == $past(
        coef_picked[beam]
    ))
    else $error("beam %0d coefficients are not the selected bank", beam);

    a_shift_mux :
    assert property (@(posedge clk) disable iff (!rst_n)
        age >= 1 |-> comb_shift[beam*SHIFT_W+:SHIFT_W] == $past(
        shift_picked[beam]
    ))
    else $error("beam %0d shift is not the selected bank", beam);
  end

  // Check that writes miss every bank a consumer still reads
  a_write_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en && wr_beam < N_BEAM |-> wr_bank != master_sel[wr_beam] &&
      wr_bank != coef_sel[wr_beam] && wr_bank != shift_sel[wr_beam])
  else $error("coefficient write to beam %0d bank %0d while in use", wr_beam, wr_bank);

  a_shift_write_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_wr_en && shift_wr_beam < N_BEAM |-> shift_wr_bank != master_sel[shift_wr_beam] &&
      shift_wr_bank != coef_sel[shift_wr_beam] && shift_wr_bank != shift_sel[shift_wr_beam])
  else $error("shift write to beam %0d bank %0d while in use", shift_wr_beam, shift_wr_bank);

  // Check the transmit selects and their muxes
  a_tx_coef_sel_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      age >= TX_COEF_DELAY |-> tx_coef_sel == $past(
      master_sel, TX_COEF_DELAY
  ))
  else $error("transmit coefficient select is not master_sel delayed %0d cycles", TX_COEF_DELAY);

  a_tx_gain_sel_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      age >= TX_GAIN_DELAY |-> tx_gain_sel == $past(
      master_sel, TX_GAIN_DELAY
  ))
  else $error("transmit gain select is not master_sel delayed %0d cycles", TX_GAIN_DELAY);

  a_tx_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 1 |-> !$isunknown(
      {tx_coef, tx_gain, txg_regs}
  ))
  else $error("transmit coefficients or gains unknown after reset");

  for (genvar beam = 0; beam < N_BEAM; beam++) begin : g_tx_beam
    wire [BEAM_W-1:0] bank0_coef = store[beam*BEAM_W+:BEAM_W];
    wire [BEAM_W-1:0] bank1_coef = store[BANK_W+beam*BEAM_W+:BEAM_W];
    wire [ TXG_W-1:0] bank0_gain = txg_regs[(2*beam)*TXG_W+:TXG_W];
    wire [ TXG_W-1:0] bank1_gain = txg_regs[(2*beam+1)*TXG_W+:TXG_W];

    assign tx_coef_picked[beam] = tx_coef_sel[beam] ? bank1_coef : bank0_coef;
    assign tx_gain_picked[beam] = tx_gain_sel[beam] ? bank1_gain : bank0_gain;

    a_tx_coef_mux :
    assert property (@(posedge clk) disable iff (!rst_n)
        age >= 1 |-> tx_coef[beam*BEAM_W+:BEAM_W] == $past(
        tx_coef_picked[beam]
    ))
    else $error("beam %0d transmit coefficients are not the selected bank", beam);

    a_tx_gain_mux :
    assert property (@(posedge clk) disable iff (!rst_n)
        age >= 1 |-> tx_gain[beam*TXG_W+:TXG_W] == $past(
        tx_gain_picked[beam]
    ))
    else $error("beam %0d transmit gain is not the selected bank", beam);
  end

  // Check that transmit selects also miss every written bank
  a_write_idle_tx :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en && wr_beam < N_BEAM |->
      wr_bank != tx_coef_sel[wr_beam] && wr_bank != tx_gain_sel[wr_beam])
  else $error("coefficient write to beam %0d bank %0d while transmit reads it", wr_beam, wr_bank);

  a_txg_write_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      (shift_wr_en || |shift_wr_tx_strb) && shift_wr_beam < N_BEAM |->
      shift_wr_bank != master_sel[shift_wr_beam] && shift_wr_bank != coef_sel[shift_wr_beam] &&
      shift_wr_bank != shift_sel[shift_wr_beam] && shift_wr_bank != tx_coef_sel[shift_wr_beam] &&
      shift_wr_bank != tx_gain_sel[shift_wr_beam])
  else
    $error("shift or gain write to beam %0d bank %0d while in use", shift_wr_beam, shift_wr_bank);

  // Check that the generator writes a shadow that no consumer reads
  a_gen_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_wr_en && gen_wr_beam < N_BEAM |->
      coef_sel[gen_wr_beam] == master_sel[gen_wr_beam] &&
      shift_sel[gen_wr_beam] == master_sel[gen_wr_beam] &&
      tx_coef_sel[gen_wr_beam] == master_sel[gen_wr_beam] &&
      tx_gain_sel[gen_wr_beam] == master_sel[gen_wr_beam])
  else $error("generator write to beam %0d while a consumer still reads its shadow", gen_wr_beam);

  a_gen_beam_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {gen_wr_en, shift_wr_tx_strb}
  ))
  else $error("generator or gain write strobe unknown after reset");

  // Check that software and the generator never write one beam together
  a_gen_reg_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_wr_en && (wr_en || shift_wr_en || |shift_wr_tx_strb) |->
      (wr_en ? wr_beam : shift_wr_beam) != gen_wr_beam)
  else $error("register and generator writes to beam %0d in one cycle", gen_wr_beam);

endmodule

module lsbf_combiner_sva #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4,
    parameter N_TAP  = 3
) (
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic                                                           rx_rst,
    input logic                                                           x_any,
    input logic [                                         `LSBF_TS_W-1:0] x_ts,
    input logic [(`LSBF_SAMPLE_W+`LSBF_COEF_W+1)*4*N_BEAM*N_ELEM*N_TAP-1:0] rows_re,
    input logic [(`LSBF_SAMPLE_W+`LSBF_COEF_W+1)*4*N_BEAM*N_ELEM*N_TAP-1:0] rows_im,
    input logic [                                 `LSBF_ACC_W*N_BEAM-1:0] acc_re,
    input logic [                                 `LSBF_ACC_W*N_BEAM-1:0] acc_im,
    input logic [                         `LSBF_ROT_IN_CPLX_W*N_BEAM-1:0] z_data,
    input logic                                                           z_valid,
    input logic [                                         `LSBF_TS_W-1:0] z_ts,
    input logic [                                             N_BEAM-1:0] z_sat
);

  localparam LAT = `LSBF_LAT_COMB;
  localparam PRODUCT_W = `LSBF_SAMPLE_W + `LSBF_COEF_W + 1;
  localparam ACC_W = `LSBF_ACC_W;
  localparam Z_W = `LSBF_ROT_IN_W;
  localparam N_TERM = N_ELEM * N_TAP;
  localparam N_ROW = 4 * N_TERM;
  localparam TREE_DELAY = `LSBF_POS_SHIFT - `LSBF_POS_COMB_IN - 1;
  localparam CLEAR_MAX = LAT + 1;
  localparam logic signed [Z_W-1:0] Z_MAX = (1 <<< (Z_W - 1)) - 1;
  localparam logic signed [Z_W-1:0] Z_MIN = -(1 <<< (Z_W - 1));

  // Check the build against the fixed latency
  initial begin
    assert (`LSBF_POS_SHIFT + 2 - `LSBF_POS_COMB_IN == LAT)
    else $error("shift position and combiner latency disagree");
    assert (PRODUCT_W + $clog2(N_TERM) <= ACC_W)
    else $error("accumulator too narrow for %0d terms", N_TERM);
  end

  // Count cycles since the last reset or receive reset
  int unsigned clear_age;

  always_ff @(posedge clk) begin
    if (!rst_n || rx_rst) clear_age <= 0;
    else if (clear_age < CLEAR_MAX) clear_age <= clear_age + 1;
  end

  // Check valid and timestamp against the input
  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) clear_age >= LAT |-> z_valid == $past(
      x_any, LAT
  ))
  else $error("z_valid does not follow x_any by %0d cycles", LAT);

  a_valid_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) clear_age < LAT |-> !z_valid)
  else $error("z_valid set within %0d cycles of a receive reset", LAT);

  a_ts_delay :
  assert property (@(posedge clk) disable iff (!rst_n) z_valid |-> z_ts == $past(x_ts, LAT))
  else $error("z_ts does not follow x_ts by %0d cycles", LAT);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(z_valid))
  else $error("z_valid unknown after reset");

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) z_valid |-> !$isunknown(
      {z_data, z_ts, z_sat}
  ))
  else $error("z_data, z_ts or z_sat unknown while z_valid");

  // Sum the partial product rows of one beam exactly
  // Each term's two imaginary products enter the real rows inverted, one short each.
  function automatic longint beam_sum(input logic [PRODUCT_W*N_BEAM*N_ROW-1:0] rows,
                                      input int beam, input longint correction);
    longint total = correction;
    for (int row = 0; row < N_ROW; row++) begin
      total += longint'($signed(rows[(beam*N_ROW+row)*PRODUCT_W+:PRODUCT_W]));
    end
    return total;
  endfunction

  // Sum every beam outside the generate loop. Verilator 5.052 takes the $past of a
  // signal declared inside a generate block from block 0 in every block.
  logic [N_BEAM-1:0][63:0] sum_re;
  logic [N_BEAM-1:0][63:0] sum_im;
  logic [N_BEAM-1:0] products_known;

  always_comb begin
    for (int beam = 0; beam < N_BEAM; beam++) begin
      products_known[beam] = !$isunknown(
          {
            rows_re[beam*N_ROW*PRODUCT_W+:N_ROW*PRODUCT_W],
            rows_im[beam*N_ROW*PRODUCT_W+:N_ROW*PRODUCT_W]
          }
      );
      sum_re[beam] = beam_sum(rows_re, beam, 2 * N_TERM);
      sum_im[beam] = beam_sum(rows_im, beam, 0);
    end
  end

  // Count ticks from time zero. The tree is never reset, so its output follows the
  // rows only once it has been clocked TREE_DELAY times, known or not.
  int unsigned tree_ticks = 0;

  always @(posedge clk) begin
    if (tree_ticks < TREE_DELAY) tree_ticks <= tree_ticks + 1;
  end

  for (genvar beam = 0; beam < N_BEAM; beam++) begin : g_beam
    wire signed [Z_W-1:0] z_re = z_data[beam*2*Z_W+:Z_W];
    wire signed [Z_W-1:0] z_im = z_data[beam*2*Z_W+Z_W+:Z_W];
    wire signed [ACC_W-1:0] beam_acc_re = acc_re[beam*ACC_W+:ACC_W];
    wire signed [ACC_W-1:0] beam_acc_im = acc_im[beam*ACC_W+:ACC_W];

    // Check the tree sum against the rows
    a_tree_sum :
    assert property (@(posedge clk) disable iff (!rst_n)
        tree_ticks >= TREE_DELAY && $past(products_known[beam], TREE_DELAY) |->
        longint'(beam_acc_re) == $past(sum_re[beam], TREE_DELAY) &&
        longint'(beam_acc_im) == $past(sum_im[beam], TREE_DELAY))
    else $error("beam %0d accumulator differs from the sum of its rows", beam);

    a_sat_at_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        z_valid && z_sat[beam] |->
        z_re == Z_MAX || z_re == Z_MIN || z_im == Z_MAX || z_im == Z_MIN)
    else $error("beam %0d flagged saturated below the limits", beam);
  end

endmodule

bind lsbf_coef_bank lsbf_coef_bank_sva #(
    .N_ELEM(N_ELEM),
    .N_BEAM(N_BEAM),
    .N_TAP (N_TAP)
) u_coef_bank_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (wr_en),
    .wr_bank         (wr_bank),
    .wr_beam         (wr_beam),
    .wr_strb         (wr_strb),
    .shift_wr_en     (shift_wr_en),
    .shift_wr_bank   (shift_wr_bank),
    .shift_wr_beam   (shift_wr_beam),
    .rd_en           (rd_en),
    .rd_valid        (rd_valid),
    .rd_data         (rd_data),
    .shift_regs      (shift_regs),
    .master_sel      (master_sel),
    .coef_sel        (coef_sel),
    .shift_sel       (shift_sel),
    .store           (store),
    .comb_coef       (comb_coef),
    .comb_shift      (comb_shift),
    .shift_wr_tx_strb(shift_wr_tx_strb),
    .gen_wr_en       (gen_wr_en),
    .gen_wr_beam     (gen_wr_beam),
    .txg_regs        (txg_regs),
    .tx_coef_sel     (tx_coef_sel),
    .tx_gain_sel     (tx_gain_sel),
    .tx_coef         (tx_coef),
    .tx_gain         (tx_gain)
);

bind lsbf_combiner lsbf_combiner_sva #(
    .N_ELEM(N_ELEM),
    .N_BEAM(N_BEAM),
    .N_TAP (N_TAP)
) u_combiner_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .rx_rst    (rx_rst),
    .x_any     (x_any),
    .x_ts      (x_ts),
    .rows_re   (rows_re),
    .rows_im   (rows_im),
    .acc_re    (acc_re),
    .acc_im    (acc_im),
    .z_data    (z_data),
    .z_valid   (z_valid),
    .z_ts      (z_ts),
    .z_sat     (z_sat)
);
