# Equivalence of the triangular solves with the deliberate fault m118, at four elements and one beam
# make mutants lays out the folder: gold/ holds the RTL, rtl/ the faulty copy

# Wrap the solves with a bound on the initial shift
# The fault is in the rounding of a negative shift, and the shift is y_shift_reg + 16, which the
# exponent step always sets to -4 to 42 at four elements. The bound is proved on each copy first (true
# after any reset cycle and kept by every step), then assumed while the registers are paired.
read_verilog -formal <<EOT
module lsbf_solver_solve_shift (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         ctl_rst,
    input  wire         start_mask,
    input  wire [191:0] h_flat,
    input  wire [  7:0] h_exp,
    input  wire [ 47:0] e_ref,
    input  wire [ 15:0] beam_q_thresh,
    input  wire [  6:0] beam_shift,
    input  wire [ 23:0] beam_diag,
    input  wire         rd_busy,
    output wire         sv_rd_en,
    output wire [  3:0] sv_rd_addr,
    input  wire [ 47:0] sv_rd_data,
    input  wire         gen_hold,
    output wire         sol_valid,
    output wire [  1:0] sol_beam,
    output wire         sol_fallback,
    output wire         sol_weak,
    output wire [191:0] w_flat,
    output wire [  7:0] w_exp
);

  localparam [4:0] S_INIT = 5'd5;

  wire        [4:0] seq_state;
  wire signed [7:0] y_shift;
  wire              init_valid;
  wire signed [7:0] init_shift;
  wire signed [7:0] y_shift_next = y_shift + 8'sd16;

  lsbf_solver_solve #(
      .N_ELEM (4),
      .N_BEAM (1),
      .MANT_W (24),
      .ENGINES(1),
      .BLK    (10),
      .LANES  (1),
      .QR_LAT (57)
  ) u_solve (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_rst      (ctl_rst),
      .start_mask   (start_mask),
      .h_flat       (h_flat),
      .h_exp        (h_exp),
      .e_ref        (e_ref),
      .beam_q_thresh(beam_q_thresh),
      .beam_shift   (beam_shift),
      .beam_diag    (beam_diag),
      .rd_busy      (rd_busy),
      .sv_rd_en     (sv_rd_en),
      .sv_rd_addr   (sv_rd_addr),
      .sv_rd_data   (sv_rd_data),
      .gen_hold     (gen_hold),
      .sol_valid    (sol_valid),
      .sol_beam     (sol_beam),
      .sol_fallback (sol_fallback),
      .sol_weak     (sol_weak),
      .w_flat       (w_flat),
      .w_exp        (w_exp)
  );

  always @(*) begin
    if (seq_state == S_INIT) assert (!y_shift_next[7]);
    if (init_valid) assert (!init_shift[7]);
  end

endmodule
EOT
design -save wrapper

# Prove the bound on the unchanged RTL
read_verilog -sv -Igold gold/lsbf_delay.v gold/lsbf_recip.v gold/lsbf_solver_beam_seq.v gold/lsbf_solver_arb.v gold/lsbf_solver_lane.v gold/lsbf_solver_divide.v gold/lsbf_solver_scale.v gold/lsbf_solver_final.v gold/lsbf_solver_solve.v
prep -flatten -top lsbf_solver_solve_shift
memory_map
opt_clean
connect -set seq_state u_solve.g_seq[0].u_seq.state_reg
connect -set y_shift u_solve.y_shift_reg[0]
connect -set init_valid u_solve.init_valid
connect -set init_shift u_solve.init_shift
chformal -lower
sat -seq 2 -set-at 1 rst_n 0 -prove-asserts -prove-skip 1 -verify
sat -tempinduct -tempinduct-inductonly -prove-asserts -maxsteps 1 -verify
chformal -assert2assume
rename lsbf_solver_solve_shift gold
design -stash gold

# Prove the bound on the faulty copy
design -load wrapper
read_verilog -sv -Irtl rtl/lsbf_delay.v rtl/lsbf_recip.v rtl/lsbf_solver_beam_seq.v rtl/lsbf_solver_arb.v rtl/lsbf_solver_lane.v rtl/lsbf_solver_divide.v rtl/lsbf_solver_scale.v rtl/lsbf_solver_final.v rtl/lsbf_solver_solve.v
prep -flatten -top lsbf_solver_solve_shift
memory_map
opt_clean
connect -set seq_state u_solve.g_seq[0].u_seq.state_reg
connect -set y_shift u_solve.y_shift_reg[0]
connect -set init_valid u_solve.init_valid
connect -set init_shift u_solve.init_shift
chformal -lower
sat -seq 2 -set-at 1 rst_n 0 -prove-asserts -prove-skip 1 -verify
sat -tempinduct -tempinduct-inductonly -prove-asserts -maxsteps 1 -verify
chformal -assert2assume
rename lsbf_solver_solve_shift gate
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
