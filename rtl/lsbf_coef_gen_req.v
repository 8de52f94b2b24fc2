// Generator requests and held training state

`include "lsbf_defs.vh"

module lsbf_coef_gen_req #(
    parameter N_BEAM = 4
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              ctl_rst,
    input  wire                              sol_valid,
    input  wire [                       1:0] sol_beam,
    input  wire                              sol_fallback,
    input  wire [  `LSBF_PHASE_W*N_BEAM-1:0] theta_ref,
    input  wire [    `LSBF_PHI_W*N_BEAM-1:0] phi_meas1,
    input  wire [    `LSBF_DIR_W*N_BEAM-1:0] dir_u,
    input  wire [    `LSBF_DIR_W*N_BEAM-1:0] dir_v,
    input  wire [`LSBF_CARRIER_W*N_BEAM-1:0] carrier,
    input  wire [                N_BEAM-1:0] steer,
    input  wire [                N_BEAM-1:0] resteer_req,
    input  wire [                N_BEAM-1:0] shadow_free,
    input  wire                              idle,
    input  wire [                       1:0] run_beam,
    input  wire                              run_train,
    input  wire                              finish,
    input  wire                              rot_take,
    input  wire [  `LSBF_CORDIC_ANGLE_W-1:0] rot_value,
    output wire                              start,
    output wire                              start_train,
    output wire [                       1:0] start_beam,
    output wire                              start_steer,
    output wire [           `LSBF_DIR_W-1:0] start_held_u,
    output wire [           `LSBF_DIR_W-1:0] start_held_v,
    output wire [       `LSBF_CARRIER_W-1:0] start_held_carrier,
    output wire [  `LSBF_CORDIC_ANGLE_W-1:0] start_held_rot,
    output wire [                N_BEAM-1:0] claim,
    output wire [  `LSBF_CORDIC_ANGLE_W-1:0] run_theta,
    output wire [           `LSBF_PHI_W-1:0] run_phi
);

  localparam ANGLE_W = `LSBF_CORDIC_ANGLE_W;
  localparam DIR_W = `LSBF_DIR_W;
  localparam CARRIER_W = `LSBF_CARRIER_W;
  localparam PHASE_W = `LSBF_PHASE_W;
  localparam PHI_W = `LSBF_PHI_W;

  genvar b;
  integer i;

  // Requests, captured results and held training state, per beam
  wire [N_BEAM-1:0] pend_train;
  wire [N_BEAM-1:0] pend_resteer;
  // Fields read by beam number are padded to four beams
  wire [3:0] cap_fallback;
  wire [3:0] trained;
  wire [3:0] held_steer;
  wire [3:0] steer_all;
  wire [ANGLE_W-1:0] cap_theta[0:3];
  wire [PHI_W-1:0] cap_phi[0:3];
  wire [ANGLE_W-1:0] held_rot[0:3];
  wire [DIR_W-1:0] held_u[0:3];
  wire [DIR_W-1:0] held_v[0:3];
  wire [CARRIER_W-1:0] held_carrier[0:3];

  // Choose the next run, results first, lowest beam first
  wire [N_BEAM-1:0] train_cand = pend_train & shadow_free;
  wire [N_BEAM-1:0] resteer_cand = pend_resteer & shadow_free & ~pend_train;
  reg start_pick;
  reg start_train_pick;
  reg [1:0] start_beam_pick;

  always @(*) begin
    start_pick = 1'b0;
    start_train_pick = 1'b0;
    start_beam_pick = 2'd0;
    for (i = N_BEAM - 1; i >= 0; i = i - 1) begin
      if (resteer_cand[i]) begin
        start_pick = 1'b1;
        start_beam_pick = i[1:0];
      end
    end
    for (i = N_BEAM - 1; i >= 0; i = i - 1) begin
      if (train_cand[i]) begin
        start_pick = 1'b1;
        start_train_pick = 1'b1;
        start_beam_pick = i[1:0];
      end
    end
    // Start nothing in the cycle of a result, which may change the captured data
    if (!idle || ctl_rst || sol_valid) start_pick = 1'b0;
  end

  assign start = start_pick;
  assign start_train = start_train_pick;
  assign start_beam = start_beam_pick;
  assign start_steer = start_train_pick ?
      (cap_fallback[start_beam] || steer_all[start_beam]) :
      (!trained[start_beam] || held_steer[start_beam] || steer_all[start_beam]);


  generate
    for (b = 0; b < N_BEAM; b = b + 1) begin : g_request
      wire sol_here = sol_valid && sol_beam == b;
      wire start_here = start && start_beam == b;
      wire finish_here = finish && run_beam == b;
      wire run_here = !idle && run_beam == b;

      reg pend_train_reg;
      reg aborted_reg;
      reg pend_resteer_reg;
      reg cap_fallback_reg;
      reg trained_reg;
      reg held_steer_reg;
      reg [ANGLE_W-1:0] held_rot_reg;
      reg [DIR_W-1:0] held_u_reg;
      reg [DIR_W-1:0] held_v_reg;
      reg [CARRIER_W-1:0] held_carrier_reg;
      reg [ANGLE_W-1:0] cap_theta_reg;
      reg [PHI_W-1:0] cap_phi_reg;

      always @(posedge clk) begin
        if (!rst_n || ctl_rst) begin
          pend_train_reg <= 1'b0;
          aborted_reg <= 1'b0;
          pend_resteer_reg <= 1'b0;
          cap_fallback_reg <= 1'b0;
          trained_reg <= 1'b0;
          held_steer_reg <= 1'b0;
          held_rot_reg <= {ANGLE_W{1'b0}};
          held_u_reg <= {DIR_W{1'b0}};
          held_v_reg <= {DIR_W{1'b0}};
          held_carrier_reg <= {CARRIER_W{1'b0}};
        end else begin
          // Take a result, replacing any pending one
          if (sol_here) begin
            pend_train_reg   <= 1'b1;
            cap_fallback_reg <= sol_fallback;
          end else if (finish_here && run_train) begin
            pend_train_reg <= 1'b0;
          end

          // Keep claiming the shadow of a run aborted by a result until it restarts
          if (sol_here && run_here) begin
            aborted_reg <= 1'b1;
          end else if (start_here) begin
            aborted_reg <= 1'b0;
          end

          // Take a re-steer only for a free beam with nothing else to do
          if (resteer_req[b] && shadow_free[b] && !run_here && !start_here && !pend_train_reg &&
              !sol_here) begin
            pend_resteer_reg <= 1'b1;
          end else if (start_here || sol_here || (idle && !shadow_free[b])) begin
            pend_resteer_reg <= 1'b0;
          end

          // Hold the training's direction and weight kind
          if (start_here && start_train) begin
            trained_reg <= 1'b1;
            held_steer_reg <= start_steer;
            held_u_reg <= dir_u[b*DIR_W+:DIR_W];
            held_v_reg <= dir_v[b*DIR_W+:DIR_W];
            held_carrier_reg <= carrier[b*CARRIER_W+:CARRIER_W];
          end

          if (rot_take && run_beam == b) begin
            held_rot_reg <= rot_value;
          end
        end
      end

      // Capture the result's data, used only while a result is pending
      always @(posedge clk) begin
        if (sol_here) begin
          cap_theta_reg <= theta_ref[b*PHASE_W+PHASE_W-ANGLE_W+:ANGLE_W] +
              {{(ANGLE_W - 1) {1'b0}}, theta_ref[b*PHASE_W+PHASE_W-ANGLE_W-1]};
          cap_phi_reg <= phi_meas1[b*PHI_W+:PHI_W];
        end
      end

      assign pend_train[b] = pend_train_reg;
      assign claim[b] = start_here || aborted_reg;
      assign pend_resteer[b] = pend_resteer_reg;
      assign cap_fallback[b] = cap_fallback_reg;
      assign trained[b] = trained_reg;
      assign held_steer[b] = held_steer_reg;
      assign held_rot[b] = held_rot_reg;
      assign held_u[b] = held_u_reg;
      assign held_v[b] = held_v_reg;
      assign held_carrier[b] = held_carrier_reg;
      assign cap_theta[b] = cap_theta_reg;
      assign cap_phi[b] = cap_phi_reg;
      assign steer_all[b] = steer[b];
    end

    for (b = N_BEAM; b < 4; b = b + 1) begin : g_pad
      assign cap_fallback[b] = 1'b0;
      assign trained[b] = 1'b0;
      assign held_steer[b] = 1'b0;
      assign steer_all[b] = 1'b0;
      assign held_rot[b] = {ANGLE_W{1'b0}};
      assign held_u[b] = {DIR_W{1'b0}};
      assign held_v[b] = {DIR_W{1'b0}};
      assign held_carrier[b] = {CARRIER_W{1'b0}};
      assign cap_theta[b] = {ANGLE_W{1'b0}};
      assign cap_phi[b] = {PHI_W{1'b0}};
    end
  endgenerate

  // Read the fields of the starting and the running beam
  assign start_held_u = held_u[start_beam_pick];
  assign start_held_v = held_v[start_beam_pick];
  assign start_held_carrier = held_carrier[start_beam_pick];
  assign start_held_rot = held_rot[start_beam_pick];
  assign run_theta = cap_theta[run_beam];
  assign run_phi = cap_phi[run_beam];

endmodule
