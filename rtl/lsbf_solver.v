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

    output wire                         sol_h_rd_en,
    output wire [                  1:0] sol_h_rd_beam,
    output wire [                  4:0] sol_h_rd_elem,
    input  wire [`LSBF_MANT_CPLX_W-1:0] sol_h_rd_data,

    input wire [  N_BEAM*`LSBF_EXP_W-1:0] h_exp,
    input wire [ N_BEAM*`LSBF_EREF_W-1:0] e_ref,
    input wire [N_BEAM*`LSBF_SNAPE_W-1:0] snap_energy,

    output wire                           snap_rd_en,
    output wire [                    1:0] snap_rd_beam,
    output wire [   `LSBF_SNAP_IDX_W-1:0] snap_rd_row,
    input  wire [N_ELEM*`LSBF_CPLX_W-1:0] snap_rd_data,

    input wire [N_BEAM-1:0] gen_hold,

    input  wire                         gen_w_rd_en,
    input  wire [                  1:0] gen_w_rd_beam,
    input  wire [                  4:0] gen_w_rd_elem,
    output wire [`LSBF_MANT_CPLX_W-1:0] gen_w_rd_data,
    input  wire                         reg_w_rd_en,
    input  wire [                  1:0] reg_w_rd_beam,
    input  wire [                  4:0] reg_w_rd_elem,
    output wire [`LSBF_MANT_CPLX_W-1:0] reg_w_rd_data,

    output wire                          sol_valid,
    output wire [                   1:0] sol_beam,
    output wire                          sol_fallback,
    output wire                          sol_weak,
    output wire [N_BEAM*`LSBF_EXP_W-1:0] w_exp,
    output wire                          ev_weak,
    output wire                          ev_fallback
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
  localparam CPLX_W = `LSBF_MANT_CPLX_W;
  localparam EXP_W = `LSBF_EXP_W;
  localparam EREF_W = `LSBF_EREF_W;
  localparam SNAPE_W = `LSBF_SNAPE_W;

  // Register the correlator's report and the reported beam's energy
  reg res_valid_reg;
  reg [1:0] res_beam_reg;
  reg [SNAPE_W-1:0] res_energy_reg;
  reg [SNAPE_W-1:0] res_energy;
  integer b;

  always @(*) begin
    res_energy = {SNAPE_W{1'b0}};
    for (b = 0; b < N_BEAM; b = b + 1) begin
      if (res_beam == b[1:0]) res_energy = snap_energy[b*SNAPE_W+:SNAPE_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      res_valid_reg <= 1'b0;
    end else begin
      res_valid_reg <= res_valid;
    end
  end

  always @(posedge clk) begin
    res_beam_reg   <= res_beam;
    res_energy_reg <= res_energy;
  end

  // Take each beam's result once until its weights are reported
  reg [N_BEAM-1:0] busy_reg;
  reg [`LSBF_QTH_W-1:0] q_thresh_reg[0:N_BEAM-1];
  reg [6:0] shift_reg[0:N_BEAM-1];
  reg [MANT_W-1:0] diag_reg[0:N_BEAM-1];
  reg res_busy;
  reg setup_busy;
  wire accept = res_valid_reg && !ctl_rst && !res_busy;

  wire setup_valid;
  wire [1:0] setup_beam;
  wire signed [6:0] setup_shift;
  wire [22:0] setup_diag;

  always @(*) begin
    res_busy   = 1'b0;
    setup_busy = 1'b0;
    for (b = 0; b < N_BEAM; b = b + 1) begin
      if (res_beam_reg == b[1:0]) res_busy = busy_reg[b];
      if (setup_beam == b[1:0]) setup_busy = busy_reg[b];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      busy_reg <= {N_BEAM{1'b0}};
    end else begin
      for (b = 0; b < N_BEAM; b = b + 1) begin
        if (accept && res_beam_reg == b[1:0]) busy_reg[b] <= 1'b1;
        else if (sol_valid && sol_beam == b[1:0]) busy_reg[b] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < N_BEAM; b = b + 1) begin
      if (accept && res_beam_reg == b[1:0]) q_thresh_reg[b] <= cfg_q_thresh;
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
      .in_beam  (res_beam_reg),
      .in_energy(res_energy_reg),
      .in_load  (cfg_load),
      .out_valid(setup_valid),
      .out_beam (setup_beam),
      .out_shift(setup_shift),
      .out_diag (setup_diag)
  );

  // Copy the accepted beam's exponent and reference energy
  reg [ EXP_W-1:0] h_exp_reg[0:N_BEAM-1];
  reg [EREF_W-1:0] e_ref_reg[0:N_BEAM-1];

  always @(posedge clk) begin
    for (b = 0; b < N_BEAM; b = b + 1) begin
      if (accept && res_beam_reg == b[1:0]) begin
        h_exp_reg[b] <= h_exp[b*EXP_W+:EXP_W];
        e_ref_reg[b] <= e_ref[b*EREF_W+:EREF_W];
      end
    end
  end

  // Copy the accepted beam's channel vector, one element a cycle
  // The copy of a beam ends long before its triangle does, so the solve
  // never waits for it.
  reg [N_BEAM-1:0] copy_pend_reg;
  reg copy_busy_reg;
  reg [1:0] copy_beam_reg;
  reg [4:0] copy_elem_reg;
  reg copy_back_reg;
  reg [1:0] copy_back_beam_reg;
  reg [4:0] copy_back_elem_reg;
  reg copy_pick;
  reg [1:0] copy_pick_beam;
  wire copy_last = copy_busy_reg && copy_elem_reg == N_ELEM[4:0] - 5'd1;

  always @(*) begin
    copy_pick      = 1'b0;
    copy_pick_beam = 2'd0;
    for (b = N_BEAM - 1; b >= 0; b = b - 1) begin
      if (copy_pend_reg[b]) begin
        copy_pick      = 1'b1;
        copy_pick_beam = b[1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      copy_pend_reg <= {N_BEAM{1'b0}};
      copy_busy_reg <= 1'b0;
      copy_back_reg <= 1'b0;
    end else begin
      for (b = 0; b < N_BEAM; b = b + 1) begin
        if (accept && res_beam_reg == b[1:0]) begin
          copy_pend_reg[b] <= 1'b1;
        end else if (!copy_busy_reg && copy_pick && copy_pick_beam == b[1:0]) begin
          copy_pend_reg[b] <= 1'b0;
        end
      end
      if (!copy_busy_reg) copy_busy_reg <= copy_pick;
      else if (copy_last) copy_busy_reg <= 1'b0;
      copy_back_reg <= copy_busy_reg;
    end
  end

  always @(posedge clk) begin
    if (!copy_busy_reg) begin
      copy_beam_reg <= copy_pick_beam;
      copy_elem_reg <= 5'd0;
    end else begin
      copy_elem_reg <= copy_elem_reg + 5'd1;
    end
    copy_back_beam_reg <= copy_beam_reg;
    copy_back_elem_reg <= copy_elem_reg;
  end

  assign sol_h_rd_en   = copy_busy_reg;
  assign sol_h_rd_beam = copy_beam_reg;
  assign sol_h_rd_elem = copy_elem_reg;

  reg [CPLX_W-1:0] h_reg[0:N_BEAM-1][0:N_ELEM-1];
  integer e;

  always @(posedge clk) begin
    for (b = 0; b < N_BEAM; b = b + 1) begin
      for (e = 0; e < N_ELEM; e = e + 1) begin
        if (copy_back_reg && copy_back_beam_reg == b[1:0] && copy_back_elem_reg == e[4:0]) begin
          h_reg[b][e] <= sol_h_rd_data;
        end
      end
    end
  end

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
  wire [N_BEAM*N_ELEM*CPLX_W-1:0] h_all;
  wire [N_BEAM*EXP_W-1:0] h_exp_all;
  wire [N_BEAM*EREF_W-1:0] e_ref_all;
  wire [N_BEAM*N_ELEM*CPLX_W-1:0] w_all;

  genvar gb;
  genvar ge;
  generate
    for (gb = 0; gb < N_BEAM; gb = gb + 1) begin : g_flat
      assign q_thresh_flat[gb*`LSBF_QTH_W+:`LSBF_QTH_W] = q_thresh_reg[gb];
      assign shift_flat[gb*7+:7] = shift_reg[gb];
      assign diag_flat[gb*MANT_W+:MANT_W] = diag_reg[gb];
      assign h_exp_all[gb*EXP_W+:EXP_W] = h_exp_reg[gb];
      assign e_ref_all[gb*EREF_W+:EREF_W] = e_ref_reg[gb];
      for (ge = 0; ge < N_ELEM; ge = ge + 1) begin : g_elem
        assign h_all[(gb*N_ELEM+ge)*CPLX_W+:CPLX_W] = h_reg[gb][ge];
      end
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
      .h_flat       (h_all),
      .h_exp        (h_exp_all),
      .e_ref        (e_ref_all),
      .beam_q_thresh(q_thresh_flat),
      .beam_shift   (shift_flat),
      .beam_diag    (diag_flat),
      .rd_busy      (rd_busy),
      .sv_rd_en     (sv_rd_en),
      .sv_rd_addr   (sv_rd_addr),
      .sv_rd_data   (sv_rd_data),
      .gen_hold     (gen_hold),
      .sol_valid    (sol_valid),
      .sol_beam     (sol_beam),
      .sol_fallback (sol_fallback),
      .sol_weak     (sol_weak),
      .w_flat       (w_all),
      .w_exp        (w_exp)
  );

  // Serve the current weights one element a cycle
  reg [CPLX_W-1:0] gen_w_pick;
  reg [CPLX_W-1:0] reg_w_pick;
  reg [CPLX_W-1:0] gen_w_rd_data_reg;
  reg [CPLX_W-1:0] reg_w_rd_data_reg;

  always @(*) begin
    gen_w_pick = {CPLX_W{1'b0}};
    reg_w_pick = {CPLX_W{1'b0}};
    for (b = 0; b < N_BEAM; b = b + 1) begin
      for (e = 0; e < N_ELEM; e = e + 1) begin
        if (gen_w_rd_beam == b[1:0] && gen_w_rd_elem == e[4:0]) begin
          gen_w_pick = w_all[(b*N_ELEM+e)*CPLX_W+:CPLX_W];
        end
        if (reg_w_rd_beam == b[1:0] && reg_w_rd_elem == e[4:0]) begin
          reg_w_pick = w_all[(b*N_ELEM+e)*CPLX_W+:CPLX_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (gen_w_rd_en) gen_w_rd_data_reg <= gen_w_pick;
    if (reg_w_rd_en) reg_w_rd_data_reg <= reg_w_pick;
  end

  assign gen_w_rd_data = gen_w_rd_data_reg;
  assign reg_w_rd_data = reg_w_rd_data_reg;

  assign ev_weak       = sol_valid && sol_weak;
  assign ev_fallback   = sol_valid && sol_fallback;

endmodule
