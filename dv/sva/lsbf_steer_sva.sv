// Steering source checks

`include "lsbf_defs.vh"

// Steer every beam that the scheduler assigned in automatic mode from the geometry, whatever its AUTO bit
module lsbf_steer_sva #(
    parameter N_BEAM = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              ctrl_auto,
    input logic [                N_BEAM-1:0] beam_auto,
    input logic [                N_BEAM-1:0] ho_beam_mast_valid,
    input logic [`LSBF_DIR_W*N_BEAM-1:0] geo_u,
    input logic [`LSBF_DIR_W*N_BEAM-1:0] geo_v,
    input logic [`LSBF_DIR_W*N_BEAM-1:0] gen_dir_u,
    input logic [`LSBF_DIR_W*N_BEAM-1:0] gen_dir_v
);

  localparam int DW = `LSBF_DIR_W;

  // Gather the beams that must follow the geometry
  logic [N_BEAM-1:0] geo_owned;
  logic [N_BEAM-1:0] geo_followed;

  always_comb begin
    for (int b = 0; b < N_BEAM; b++) begin
      geo_owned[b] = beam_auto[b] || (ctrl_auto && ho_beam_mast_valid[b]);
      geo_followed[b] = gen_dir_u[b*DW+:DW] == geo_u[b*DW+:DW] &&
          gen_dir_v[b*DW+:DW] == geo_v[b*DW+:DW];
    end
  end

  a_steer_from_geometry : assert property (@(posedge clk) disable iff (!rst_n)
      (geo_owned & ~geo_followed) == '0)
  else $error("steer: beams %b follow the geometry, %b must", geo_owned & geo_followed, geo_owned);

endmodule

bind lsbf_top lsbf_steer_sva #(
    .N_BEAM(N_BEAM)
) u_steer_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctrl_auto         (ctrl_auto),
    .beam_auto         (beam_auto),
    .ho_beam_mast_valid(ho_beam_mast_valid),
    .geo_u             (geo_u),
    .geo_v             (geo_v),
    .gen_dir_u         (gen_dir_u),
    .gen_dir_v         (gen_dir_v)
);
