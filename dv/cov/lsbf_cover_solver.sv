// Landshut-BF solver cover points

`include "lsbf_defs.vh"

// Solver results: every cause of a fallback
module lsbf_solver_cover #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic [                 `LSBF_LOAD_W-1:0] cfg_load,
    input logic [N_BEAM*N_ELEM*`LSBF_MANT_CPLX_W-1:0] h_flat,
    input logic [          N_BEAM*`LSBF_SNAPE_W-1:0] snap_energy,
    input logic                                      sol_valid,
    input logic [                                1:0] sol_beam,
    input logic                                      sol_fallback,
    input logic                                      sol_weak
);

  localparam int H_W = N_ELEM * `LSBF_MANT_CPLX_W;
  localparam int E_W = `LSBF_SNAPE_W;

  logic fallback;
  logic h_zero;
  logic energy_zero;
  logic unloaded;

  // Inputs of each beam's result, read when it is published
  // The solver's copy of the channel vector is complete long before then, and
  // the correlator holds the snapshot energy until the beam trains again.
  always_comb begin
    h_zero = 1'b0;
    energy_zero = 1'b0;
    for (int b = 0; b < N_BEAM; b++) begin
      if (sol_beam == b) begin
        h_zero = h_flat[b*H_W+:H_W] == '0;
        energy_zero = snap_energy[b*E_W+:E_W] == '0;
      end
    end
  end

  assign fallback = sol_valid && sol_fallback;
  assign unloaded = cfg_load == '0;

  // Weak first, then q of zero, then the exponent range with its own causes
  c_fallback_weak : cover property (@(posedge clk) disable iff (!rst_n) fallback && sol_weak);
  c_fallback_q_zero : cover property (@(posedge clk) disable iff (!rst_n)
      fallback && !sol_weak && h_zero);
  c_fallback_energy_zero : cover property (@(posedge clk) disable iff (!rst_n)
      fallback && !sol_weak && !h_zero && energy_zero);
  c_fallback_unloaded : cover property (@(posedge clk) disable iff (!rst_n)
      fallback && !sol_weak && !h_zero && !energy_zero && unloaded);
  c_fallback_exponent : cover property (@(posedge clk) disable iff (!rst_n)
      fallback && !sol_weak && !h_zero && !energy_zero && !unloaded);

endmodule

bind lsbf_solver lsbf_solver_cover #(
    .N_ELEM(N_ELEM),
    .N_BEAM(N_BEAM)
) u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_load    (cfg_load),
    .h_flat      (h_all),
    .snap_energy (snap_energy),
    .sol_valid   (sol_valid),
    .sol_beam    (sol_beam),
    .sol_fallback(sol_fallback),
    .sol_weak    (sol_weak)
);
