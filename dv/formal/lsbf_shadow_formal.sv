// Shadow ownership proof harness

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_shadow_formal #(
    parameter N_ELEM = 4,
    parameter N_BEAM = 2,
    parameter N_TAP  = 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              ctl_request,
    input logic                              sw_ctrl_we,
    input logic [                       3:0] sw_ready,
    input logic [                       3:0] sw_discard,
    input logic [                N_BEAM-1:0] ho_discard,
    input logic [                N_BEAM-1:0] swap_queued,
    input logic [                N_BEAM-1:0] swap_cancel,
    input logic [                N_BEAM-1:0] apply_swap,
    input logic                              apply_map,
    input logic [           `LSBF_MAP_W-1:0] apply_map_word,
    input logic                              sol_valid,
    input logic [                       1:0] sol_beam,
    input logic                              sol_fallback,
    input logic [     `LSBF_MANT_CPLX_W-1:0] gen_h_rd_data,
    input logic [     `LSBF_MANT_CPLX_W-1:0] gen_w_rd_data,
    input logic [  `LSBF_PHASE_W*N_BEAM-1:0] theta_ref,
    input logic [    `LSBF_PHI_W*N_BEAM-1:0] phi_meas1,
    input logic [    `LSBF_DIR_W*N_BEAM-1:0] dir_u,
    input logic [    `LSBF_DIR_W*N_BEAM-1:0] dir_v,
    input logic [`LSBF_CARRIER_W*N_BEAM-1:0] carrier,
    input logic [                N_BEAM-1:0] steer,
    input logic [    `LSBF_POS_W*N_ELEM-1:0] pos_x,
    input logic [    `LSBF_POS_W*N_ELEM-1:0] pos_y,
    input logic [        `LSBF_FS_REF_W-1:0] fs_ref,
    input logic [      `LSBF_TX_LEVEL_W-1:0] tx_level,
    input logic [                N_BEAM-1:0] resteer_req,
    input logic                              coef_wr_req,
    input logic                              coef_rd_req,
    input logic                              reg_we,
    input logic [                      13:2] coef_addr,
    input logic [          `LSBF_COEF_W-1:0] coef_wdata,
    input logic [     `LSBF_COEF_STRB_W-1:0] coef_wstrb,
    input logic                              beam_wr_req,
    input logic [                       7:0] beam_addr,
    input logic [          `LSBF_DATA_W-1:0] beam_wdata,
    input logic [          `LSBF_DATA_W-1:0] beam_wmask
);

  localparam int RST_LEN = `LSBF_RST_LEN;

  logic [4:0] ctl_left_q;
  logic ctl_rst;
  logic ctl_rst_start;
  logic ctl_seen_q;
  logic ctl_free_q;

  logic [N_BEAM-1:0] master_sel;
  logic [`LSBF_SHADOW_W*N_BEAM-1:0] shadow_state;
  logic [N_BEAM-1:0] gen_ready;
  logic [N_BEAM-1:0] gen_busy;
  logic [N_BEAM-1:0] gen_claim;
  logic [N_BEAM-1:0] gen_hold;
  logic gen_wr_en;
  logic [1:0] gen_wr_beam;
  logic coef_wr_en;
  logic coef_wr_bank;
  logic [1:0] coef_wr_beam;
  logic shift_wr_en;
  logic shift_wr_bank;
  logic [1:0] shift_wr_beam;
  logic sw_ctrl_err;

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // Run a control reset as the register block does
  assign ctl_rst_start = rst_n && ctl_request && (ctl_left_q == '0);
  assign ctl_rst = ctl_rst_start || (ctl_left_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_left_q <= '0;
    end else if (ctl_rst_start) begin
      ctl_left_q <= 5'(RST_LEN - 1);
    end else if (ctl_left_q != '0) begin
      ctl_left_q <= ctl_left_q - 1'b1;
    end
  end

  // Free the shadows two cycles after the reset starts, as the sequencer does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_seen_q <= 1'b0;
      ctl_free_q <= 1'b0;
    end else begin
      ctl_seen_q <= ctl_rst_start;
      ctl_free_q <= ctl_seen_q;
    end
  end

  // Hold a shadow for the generator from the start of a run to its ready mark, as the top does
  assign gen_hold = gen_busy | gen_claim;

  lsbf_beam_state #(
      .N_BEAM(N_BEAM)
  ) u_beam_state (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_free      (ctl_free_q),
      .sw_ctrl_we    (sw_ctrl_we),
      .sw_ready      (sw_ready),
      .sw_discard    (sw_discard),
      .sw_ctrl_err   (sw_ctrl_err),
      .gen_ready     (gen_ready),
      .gen_hold      (gen_hold),
      .ho_discard    (ho_discard),
      .swap_queued   (swap_queued),
      .swap_cancel   (swap_cancel),
      .apply_swap    (apply_swap),
      .apply_map     (apply_map),
      .apply_map_word(apply_map_word),
      .master_sel    (master_sel),
      .shadow_state  (shadow_state),
      .beam_map      (),
      .swap_done     ()
  );

  lsbf_coef_gen #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP)
  ) u_coef_gen (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_rst         (ctl_rst),
      .sol_valid       (sol_valid),
      .sol_beam        (sol_beam),
      .sol_fallback    (sol_fallback),
      .gen_h_rd_en     (),
      .gen_h_rd_beam   (),
      .gen_h_rd_elem   (),
      .gen_h_rd_data   (gen_h_rd_data),
      .gen_w_rd_en     (),
      .gen_w_rd_beam   (),
      .gen_w_rd_elem   (),
      .gen_w_rd_data   (gen_w_rd_data),
      .gen_hold        (),
      .theta_ref       (theta_ref),
      .phi_meas1       (phi_meas1),
      .dir_u           (dir_u),
      .dir_v           (dir_v),
      .carrier         (carrier),
      .steer           (steer),
      .pos_x           (pos_x),
      .pos_y           (pos_y),
      .fs_ref          (fs_ref),
      .tx_level        (tx_level),
      .resteer_req     (resteer_req),
      .shadow_state    (shadow_state),
      .master_sel      (master_sel),
      .gen_wr_en       (gen_wr_en),
      .gen_wr_beam     (gen_wr_beam),
      .gen_wr_bank     (),
      .gen_wr_field    (),
      .gen_wr_elem     (),
      .gen_wr_tap      (),
      .gen_wr_data     (),
      .gen_ready       (gen_ready),
      .gen_busy        (gen_busy),
      .gen_claim       (gen_claim),
      .ev_weights_ready(),
      .lag_wr_en       (),
      .lag_wr_beam     (),
      .lag_wr_elem     (),
      .lag_wr_tap      (),
      .lag_wr_data     ()
  );

  // Start window writes on write requests only, as the register block does
  lsbf_regs_coef #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP)
  ) u_regs_coef (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (coef_wr_req && reg_we),
      .rd_en       (coef_rd_req && !reg_we),
      .addr        (coef_addr),
      .wdata       (coef_wdata),
      .wstrb       (coef_wstrb),
      .err         (),
      .wr_refused  (),
      .master_sel  (master_sel),
      .shadow_state(shadow_state),
      .gen_hold    (gen_hold),
      .coef_wr_en  (coef_wr_en),
      .coef_wr_bank(coef_wr_bank),
      .coef_wr_beam(coef_wr_beam),
      .coef_wr_elem(),
      .coef_wr_tap (),
      .coef_wr_q   (),
      .coef_wr_data(),
      .coef_wr_strb(),
      .coef_rd_en  (),
      .coef_rd_bank(),
      .coef_rd_beam(),
      .coef_rd_elem(),
      .coef_rd_tap (),
      .coef_rd_q   ()
  );

  lsbf_regs_beam #(
      .N_BEAM(N_BEAM)
  ) u_regs_beam (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_en            (beam_wr_req && reg_we),
      .we               (reg_we),
      .addr             (beam_addr),
      .wdata            (beam_wdata),
      .wmask            (beam_wmask),
      .err              (),
      .rd_word          (),
      .mast_idx         (),
      .tx_conj          (),
      .beam_auto        (),
      .train_slot       (),
      .out_sat_cnt      ('0),
      .nco_freq         ('0),
      .nco_rate         ('0),
      .nco_phase        ('0),
      .shift_refused    (),
      .shift_wr_en      (shift_wr_en),
      .shift_wr_bank    (shift_wr_bank),
      .shift_wr_beam    (shift_wr_beam),
      .shift_wr_data    (),
      .shift_wr_tx_strb (),
      .shift_wr_txg_data(),
      .shift_regs       ('0),
      .txg_regs         ('0),
      .gen_hold         (gen_hold),
      .master_sel       (master_sel),
      .shadow_state     (shadow_state)
  );

  lsbf_shadow_owner_sva #(
      .N_BEAM(N_BEAM)
  ) u_owner (
      .clk          (clk),
      .rst_n        (rst_n),
      .coef_wr_en   (coef_wr_en),
      .coef_wr_bank (coef_wr_bank),
      .coef_wr_beam (coef_wr_beam),
      .shift_wr_en  (shift_wr_en),
      .shift_wr_bank(shift_wr_bank),
      .shift_wr_beam(shift_wr_beam),
      .sw_ctrl_we   (sw_ctrl_we),
      .sw_ready     (sw_ready),
      .sw_ctrl_err  (sw_ctrl_err),
      .gen_wr_en    (gen_wr_en),
      .gen_wr_beam  (gen_wr_beam),
      .gen_ready    (gen_ready),
      .gen_busy     (gen_busy),
      .gen_hold     (gen_hold),
      .master_sel   (master_sel),
      .shadow_state (shadow_state)
  );

endmodule
