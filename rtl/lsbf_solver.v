// MVDR weight solver

`include "lsbf_defs.vh"

module lsbf_solver #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_rst,

    input wire [`LSBF_LOAD_W-1:0] cfg_load,
    input wire [ `LSBF_QTH_W-1:0] cfg_q_thresh,

    input wire       res_valid,
    input wire [1:0] res_beam,

    input wire [N_BEAM*N_ELEM*`LSBF_MANT_CPLX_W-1:0] h_flat,
    input wire [             N_BEAM*`LSBF_EXP_W-1:0] h_exp,
    input wire [            N_BEAM*`LSBF_EREF_W-1:0] e_ref,
    input wire [           N_BEAM*`LSBF_SNAPE_W-1:0] snap_energy,

    output wire                           snap_rd_en,
    output wire [                    1:0] snap_rd_beam,
    output wire [   `LSBF_SNAP_IDX_W-1:0] snap_rd_row,
    input  wire [N_ELEM*`LSBF_CPLX_W-1:0] snap_rd_data,

    output wire                                       sol_valid,
    output wire [                                1:0] sol_beam,
    output wire                                       sol_fallback,
    output wire                                       sol_weak,
    output wire [N_BEAM*N_ELEM*`LSBF_MANT_CPLX_W-1:0] w_flat,
    output wire [             N_BEAM*`LSBF_EXP_W-1:0] w_exp,
    output wire                                       ev_weak,
    output wire                                       ev_fallback
);

  localparam MANT_W = `LSBF_MANT_W;
  localparam ITER = `LSBF_SOLVER_ITER;
  localparam GUARD = `LSBF_SOLVER_GUARD;
  localparam CELLS = N_ELEM * (N_ELEM + 1) / 2;
  localparam ENGINES = `LSBF_SOLVER_ENGINES(N_ELEM);
  localparam BLK = (CELLS + ENGINES - 1) / ENGINES;
  localparam CELL_LAT = 7 + 2 * ITER;
  localparam PERIOD = N_BEAM * BLK > CELL_LAT + 2 ? N_BEAM * BLK : CELL_LAT + 2;
  localparam LANES = ENGINES >= 32 ? 4 : ENGINES >= 16 ? 2 : 1;
  localparam ADDR_W = $clog2(N_BEAM * BLK);

  // Take each beam's result once until its weights are reported
  reg [N_BEAM-1:0] busy_reg;
  reg [`LSBF_QTH_W-1:0] q_thresh_reg[0:N_BEAM-1];
  reg [6:0] shift_reg[0:N_BEAM-1];
  reg [MANT_W-1:0] diag_reg[0:N_BEAM-1];
  reg res_busy;
  reg setup_busy;
  wire accept = res_valid && !ctl_rst && !res_busy;

  wire setup_valid;
  wire [1:0] setup_beam;
  wire signed [6:0] setup_shift;
  wire [22:0] setup_diag;

  integer b;
  always @(*) begin
    res_busy   = 1'b0;
    setup_busy = 1'b0;
    for (b = 0; b < N_BEAM; b = b + 1) begin
      if (res_beam == b[1:0]) res_busy = busy_reg[b];
      if (setup_beam == b[1:0]) setup_busy = busy_reg[b];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      busy_reg <= {N_BEAM{1'b0}};
    end else begin
      for (b = 0; b < N_BEAM; b = b + 1) begin
        if (accept && res_beam == b[1:0]) busy_reg[b] <= 1'b1;
        else if (sol_valid && sol_beam == b[1:0]) busy_reg[b] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < N_BEAM; b = b + 1) begin
      if (accept && res_beam == b[1:0]) q_thresh_reg[b] <= cfg_q_thresh;
      if (setup_valid && setup_beam == b[1:0]) begin
        shift_reg[b] <= setup_shift;
        diag_reg[b]  <= {1'b0, setup_diag};
      end
    end
  end

  // Scale and loading of the beam
  lsbf_solver_setup #(
      .N_ELEM(N_ELEM)
  ) u_setup (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctl_rst  (ctl_rst),
      .in_valid (accept),
      .in_beam  (res_beam),
      .in_energy(snap_energy[res_beam*`LSBF_SNAPE_W+:`LSBF_SNAPE_W]),
      .in_load  (cfg_load),
      .out_valid(setup_valid),
      .out_beam (setup_beam),
      .out_shift(setup_shift),
      .out_diag (setup_diag)
  );

  // Triangle of the loaded covariance
  wire [N_BEAM-1:0] qr_done;
  wire rd_busy;
  wire [ENGINES-1:0] sv_rd_en;
  wire [ENGINES*ADDR_W-1:0] sv_rd_addr;
  wire [ENGINES*2*MANT_W-1:0] sv_rd_data;

  lsbf_solver_qr #(
      .N_ELEM (N_ELEM),
      .N_BEAM (N_BEAM),
      .MANT_W (MANT_W),
      .ITER   (ITER),
      .GUARD  (GUARD),
      .ENGINES(ENGINES),
      .BLK    (BLK),
      .PERIOD (PERIOD)
  ) u_qr (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctl_rst     (ctl_rst),
      .start_valid (setup_valid && setup_busy),
      .start_beam  (setup_beam),
      .start_shift (setup_shift),
      .start_diag  ({1'b0, setup_diag}),
      .snap_rd_en  (snap_rd_en),
      .snap_rd_beam(snap_rd_beam),
      .snap_rd_row (snap_rd_row),
      .snap_rd_data(snap_rd_data),
      .done_mask   (qr_done),
      .rd_busy     (rd_busy),
      .sv_rd_en    (sv_rd_en),
      .sv_rd_addr  (sv_rd_addr),
      .sv_rd_data  (sv_rd_data)
  );

  // Solves, normalization and report
  wire [N_BEAM*`LSBF_QTH_W-1:0] q_thresh_flat;
  wire [N_BEAM*7-1:0] shift_flat;
  wire [N_BEAM*MANT_W-1:0] diag_flat;

  genvar gb;
  generate
    for (gb = 0; gb < N_BEAM; gb = gb + 1) begin : g_flat
      assign q_thresh_flat[gb*`LSBF_QTH_W+:`LSBF_QTH_W] = q_thresh_reg[gb];
      assign shift_flat[gb*7+:7] = shift_reg[gb];
      assign diag_flat[gb*MANT_W+:MANT_W] = diag_reg[gb];
    end
  endgenerate

  lsbf_solver_solve #(
      .N_ELEM (N_ELEM),
      .N_BEAM (N_BEAM),
      .MANT_W (MANT_W),
      .ENGINES(ENGINES),
      .BLK    (BLK),
      .LANES  (LANES),
      .QR_LAT (CELL_LAT + 2)
  ) u_solve (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_rst      (ctl_rst),
      .start_mask   (qr_done),
      .h_flat       (h_flat),
      .h_exp        (h_exp),
      .e_ref        (e_ref),
      .beam_q_thresh(q_thresh_flat),
      .beam_shift   (shift_flat),
      .beam_diag    (diag_flat),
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

  assign ev_weak     = sol_valid && sol_weak;
  assign ev_fallback = sol_valid && sol_fallback;

endmodule
