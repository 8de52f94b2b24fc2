// Triangular solves at four elements and one beam, for the equivalence proofs

module lsbf_solver_solve_small (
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
    output wire         sol_valid,
    output wire [  1:0] sol_beam,
    output wire         sol_fallback,
    output wire         sol_weak,
    output wire [191:0] w_flat,
    output wire [  7:0] w_exp
);

  lsbf_solver_solve #(
      .N_ELEM (4),
      .N_BEAM (1),
      .MANT_W (24),
      .ENGINES(1),
      .BLK    (10),
      .LANES  (1)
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
      .sol_valid    (sol_valid),
      .sol_beam     (sol_beam),
      .sol_fallback (sol_fallback),
      .sol_weak     (sol_weak),
      .w_flat       (w_flat),
      .w_exp        (w_exp)
  );

endmodule
