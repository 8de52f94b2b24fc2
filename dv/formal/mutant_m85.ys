# Equivalence of the coefficient generator with the deliberate fault m85, at four elements, one beam and one tap
# make mutants lays out the folder: gold/ holds the RTL, rtl/ the faulty copy

# Wrap the generator with a bound on the running beam
# The fault drops the padding of the per-beam fields above N_BEAM, which are read only at the starting
# and the running beam. The starting beam is below N_BEAM by its own loop, and the bound on the running
# beam is proved on each copy first (true after any reset cycle and kept by every step), then assumed
# while the registers are paired.
read_verilog -sv -formal -Igold <<EOT
`include "lsbf_defs.vh"

module lsbf_coef_gen_bound #(
    parameter N_ELEM = 4,
    parameter N_BEAM = 1,
    parameter N_TAP  = 1
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              ctl_rst,
    input  wire                              sol_valid,
    input  wire [                       1:0] sol_beam,
    input  wire                              sol_fallback,
    output wire                              gen_h_rd_en,
    output wire [                       1:0] gen_h_rd_beam,
    output wire [                       4:0] gen_h_rd_elem,
    input  wire [     `LSBF_MANT_CPLX_W-1:0] gen_h_rd_data,
    output wire                              gen_w_rd_en,
    output wire [                       1:0] gen_w_rd_beam,
    output wire [                       4:0] gen_w_rd_elem,
    input  wire [     `LSBF_MANT_CPLX_W-1:0] gen_w_rd_data,
    output wire [                N_BEAM-1:0] gen_hold,
    input  wire [  `LSBF_PHASE_W*N_BEAM-1:0] theta_ref,
    input  wire [    `LSBF_PHI_W*N_BEAM-1:0] phi_meas1,
    input  wire [    `LSBF_DIR_W*N_BEAM-1:0] dir_u,
    input  wire [    `LSBF_DIR_W*N_BEAM-1:0] dir_v,
    input  wire [`LSBF_CARRIER_W*N_BEAM-1:0] carrier,
    input  wire [                N_BEAM-1:0] steer,
    input  wire [    `LSBF_POS_W*N_ELEM-1:0] pos_x,
    input  wire [    `LSBF_POS_W*N_ELEM-1:0] pos_y,
    input  wire [        `LSBF_FS_REF_W-1:0] fs_ref,
    input  wire [      `LSBF_TX_LEVEL_W-1:0] tx_level,
    input  wire [                N_BEAM-1:0] resteer_req,
    input  wire [ `LSBF_SHADOW_W*N_BEAM-1:0] shadow_state,
    input  wire [                N_BEAM-1:0] master_sel,
    output wire                              gen_wr_en,
    output wire [                       1:0] gen_wr_beam,
    output wire                              gen_wr_bank,
    output wire [         `LSBF_FIELD_W-1:0] gen_wr_field,
    output wire [                       4:0] gen_wr_elem,
    output wire [                       2:0] gen_wr_tap,
    output wire [     `LSBF_COEF_CPLX_W-1:0] gen_wr_data,
    output wire [                N_BEAM-1:0] gen_ready,
    output wire [                N_BEAM-1:0] gen_busy,
    output wire [                N_BEAM-1:0] gen_claim,
    output wire                              ev_weights_ready,
    output wire                              lag_wr_en,
    output wire [                       1:0] lag_wr_beam,
    output wire [                       4:0] lag_wr_elem,
    output wire [                       2:0] lag_wr_tap,
    output wire [          `LSBF_LTAP_W-1:0] lag_wr_data
);

  wire [1:0] run_beam;

  lsbf_coef_gen #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP)
  ) u_gen (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_rst         (ctl_rst),
      .sol_valid       (sol_valid),
      .sol_beam        (sol_beam),
      .sol_fallback    (sol_fallback),
      .gen_h_rd_en     (gen_h_rd_en),
      .gen_h_rd_beam   (gen_h_rd_beam),
      .gen_h_rd_elem   (gen_h_rd_elem),
      .gen_h_rd_data   (gen_h_rd_data),
      .gen_w_rd_en     (gen_w_rd_en),
      .gen_w_rd_beam   (gen_w_rd_beam),
      .gen_w_rd_elem   (gen_w_rd_elem),
      .gen_w_rd_data   (gen_w_rd_data),
      .gen_hold        (gen_hold),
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
      .gen_wr_bank     (gen_wr_bank),
      .gen_wr_field    (gen_wr_field),
      .gen_wr_elem     (gen_wr_elem),
      .gen_wr_tap      (gen_wr_tap),
      .gen_wr_data     (gen_wr_data),
      .gen_ready       (gen_ready),
      .gen_busy        (gen_busy),
      .gen_claim       (gen_claim),
      .ev_weights_ready(ev_weights_ready),
      .lag_wr_en       (lag_wr_en),
      .lag_wr_beam     (lag_wr_beam),
      .lag_wr_elem     (lag_wr_elem),
      .lag_wr_tap      (lag_wr_tap),
      .lag_wr_data     (lag_wr_data)
  );

  always @(*) assert (run_beam < N_BEAM);

endmodule
EOT
design -save wrapper

# Leave undriven nets free, so that the dropped padding can take any value in every cycle, and leave
# the padded fields unpaired, because they differ by the fault and only their reads are compared.

# Prove the bound on the unchanged RTL
design -load wrapper
read_verilog -sv -Igold gold/lsbf_delay.v gold/lsbf_cordic.v gold/lsbf_coef_gen_mul.v gold/lsbf_lagrange.v gold/lsbf_coef_gen_req.v gold/lsbf_coef_gen_chan.v gold/lsbf_coef_gen_scale.v gold/lsbf_coef_gen_txg.v gold/lsbf_coef_gen_geom.v gold/lsbf_coef_gen.v
hierarchy -top lsbf_coef_gen_bound
proc
flatten
connect -set run_beam u_gen.run_beam_reg
setundef -undriven -anyseq
prep -top lsbf_coef_gen_bound
rename -hide w:u_gen.u_req.cap_fallback w:u_gen.u_req.trained w:u_gen.u_req.held_steer w:u_gen.u_req.steer_all w:u_gen.u_req.held_rot* w:u_gen.u_req.held_u* w:u_gen.u_req.held_v* w:u_gen.u_req.held_carrier* w:u_gen.u_req.cap_theta* w:u_gen.u_req.cap_phi*
chformal -lower
sat -seq 2 -set-at 1 rst_n 0 -prove-asserts -prove-skip 1 -verify
sat -tempinduct -tempinduct-inductonly -prove-asserts -maxsteps 1 -verify
chformal -assert2assume
rename lsbf_coef_gen_bound gold
design -stash gold

# Prove the bound on the faulty copy
design -load wrapper
read_verilog -sv -Irtl rtl/lsbf_delay.v rtl/lsbf_cordic.v rtl/lsbf_coef_gen_mul.v rtl/lsbf_lagrange.v rtl/lsbf_coef_gen_req.v rtl/lsbf_coef_gen_chan.v rtl/lsbf_coef_gen_scale.v rtl/lsbf_coef_gen_txg.v rtl/lsbf_coef_gen_geom.v rtl/lsbf_coef_gen.v
hierarchy -top lsbf_coef_gen_bound
proc
flatten
connect -set run_beam u_gen.run_beam_reg
setundef -undriven -anyseq
prep -top lsbf_coef_gen_bound
rename -hide w:u_gen.u_req.cap_fallback w:u_gen.u_req.trained w:u_gen.u_req.held_steer w:u_gen.u_req.steer_all w:u_gen.u_req.held_rot* w:u_gen.u_req.held_u* w:u_gen.u_req.held_v* w:u_gen.u_req.held_carrier* w:u_gen.u_req.cap_theta* w:u_gen.u_req.cap_phi*
chformal -lower
sat -seq 2 -set-at 1 rst_n 0 -prove-asserts -prove-skip 1 -verify
sat -tempinduct -tempinduct-inductonly -prove-asserts -maxsteps 1 -verify
chformal -assert2assume
rename lsbf_coef_gen_bound gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# Pair the registers by name and prove every pair under the bound, from the two cycles before it
# equiv_induct is left out, because it takes every pair as equal in the first cycles without proving it.
# Cells that both copies compute from the same inputs are merged first, so that only the changed
# logic needs a SAT call.
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
opt_merge
equiv_simple -seq 2 -set-assumes
equiv_status -assert
