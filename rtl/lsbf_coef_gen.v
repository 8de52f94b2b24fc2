// Coefficient generator

`include "lsbf_defs.vh"

module lsbf_coef_gen #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4,
    parameter N_TAP  = 3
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

  localparam MANT_W = `LSBF_MANT_W;
  localparam MANT_CPLX_W = `LSBF_MANT_CPLX_W;
  localparam ANGLE_W = `LSBF_CORDIC_ANGLE_W;
  localparam ITER = `LSBF_CORDIC_ITER;
  localparam DIR_W = `LSBF_DIR_W;
  localparam CARRIER_W = `LSBF_CARRIER_W;
  localparam POS_W = `LSBF_POS_W;
  localparam PHI_W = `LSBF_PHI_W;
  localparam COEF_W = `LSBF_COEF_W;
  localparam LTAP_W = `LSBF_LTAP_W;
  localparam SHIFT_W = `LSBF_SHIFT_W;
  localparam TXG_W = `LSBF_TXG_W;
  localparam SHADOW_W = `LSBF_SHADOW_W;
  localparam COEF_CPLX_W = `LSBF_COEF_CPLX_W;
  localparam FIELD_W = `LSBF_FIELD_W;

  // Datapath widths
  localparam GUARD = 4;
  localparam V_W = MANT_W + 2;
  localparam ROT_W = V_W + GUARD;
  localparam ENERGY_W = 2 * COEF_W + 12;

  // Stage of each register, counted from the issue register
  localparam ST_POS = 1;
  localparam ST_GEOM = ST_POS + 5;
  localparam ST_ANG = ST_GEOM + 1;
  localparam ST_ROT = ST_ANG + ITER + 1;
  localparam ST_LAG = ST_GEOM + 2 * N_TAP;
  localparam ST_PROD = ST_ROT + 2;
  localparam ST_MOP = ST_ROT + 1;
  localparam ST_MUL = ST_MOP + 2;
  localparam ST_SHIFT = ST_PROD + 1;
  localparam ST_COEF = ST_SHIFT + 1;
  localparam ST_DC = ST_COEF + 1;
  localparam ST_SQ = ST_DC + 2;
  localparam ST_END = ST_SQ;

  // Read the weight two stages ahead of its use, so it arrives in a register
  // of its own, and the channel one stage ahead, straight into the multipliers
  localparam ST_W_RD = ST_GEOM - 2;
  localparam ST_H_RD = ST_ROT - 1;

  // Unit steering weight
  localparam integer STEER_MANT = 8388608;
  localparam integer STEER_X_INT = STEER_MANT * 16;
  localparam [ROT_W-1:0] STEER_X = STEER_X_INT[ROT_W-1:0];
  localparam integer LAST_ELEM_INT = N_ELEM - 1;
  localparam integer LAST_TAP_INT = N_TAP - 1;
  localparam [4:0] LAST_ELEM = LAST_ELEM_INT[4:0];
  localparam [2:0] LAST_TAP = LAST_TAP_INT[2:0];

  // Engine states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] S_IDLE = 4'd0;
  localparam [STATE_W-1:0] S_ISSUE1 = 4'd1;
  localparam [STATE_W-1:0] S_WAIT1 = 4'd2;
  localparam [STATE_W-1:0] S_COMBINE = 4'd3;
  localparam [STATE_W-1:0] S_LOD = 4'd4;
  localparam [STATE_W-1:0] S_VECTOR = 4'd5;
  localparam [STATE_W-1:0] S_ROTATE = 4'd6;
  localparam [STATE_W-1:0] S_ISSUE2 = 4'd7;
  localparam [STATE_W-1:0] S_GAP = 4'd8;
  localparam [STATE_W-1:0] S_ISSUE3 = 4'd9;
  localparam [STATE_W-1:0] S_WAIT3 = 4'd10;
  localparam [STATE_W-1:0] S_TXG = 4'd11;
  localparam [STATE_W-1:0] S_GAIN = 4'd12;
  localparam [STATE_W-1:0] S_READY = 4'd13;

  localparam [1:0] PASS_SUM = 2'd1;
  localparam [1:0] PASS_PEAK = 2'd2;
  localparam [1:0] PASS_WRITE = 2'd3;

  // Metadata carried with every item
  localparam META_W = 12;
  localparam M_PASS = 0;
  localparam M_ELEM = 2;
  localparam M_TAP = 7;
  localparam M_LAST = 10;
  localparam M_TAP_LAST = 11;

  genvar b;
  genvar entry;
  integer i;

  // Decode the free shadows
  wire [N_BEAM-1:0] shadow_free;

  generate
    for (b = 0; b < N_BEAM; b = b + 1) begin : g_free
      assign shadow_free[b] = shadow_state[b*SHADOW_W+:SHADOW_W] == `LSBF_SHADOW_FREE;
    end
  endgenerate

  // Engine state
  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [5:0] step_reg;
  reg vec_second_reg;
  reg [1:0] run_beam_reg;
  reg run_train_reg;
  reg run_steer_reg;

  wire running = state_reg != S_IDLE;
  wire [N_BEAM-1:0] run_onehot;
  wire sol_hit_run = sol_valid && running && sol_beam == run_beam_reg;
  // A held shadow stays free, so only a new result of the running beam aborts
  wire abort = sol_hit_run;
  wire flush = ctl_rst || abort;

  // Requests, captured results and held training state
  wire start;
  wire start_train;
  wire [1:0] start_beam;
  wire start_steer;
  wire [DIR_W-1:0] start_held_u;
  wire [DIR_W-1:0] start_held_v;
  wire [CARRIER_W-1:0] start_held_carrier;
  wire [ANGLE_W-1:0] start_held_rot;
  wire [ANGLE_W-1:0] run_theta;
  wire [PHI_W-1:0] run_phi;

  // Run settings
  reg [DIR_W-1:0] run_u_reg;
  reg [DIR_W-1:0] run_v_reg;
  // The carriers are registered twice and the sample rate ratio three
  // times, once for each part of the path in the steering multipliers
  (* keep *) reg [CARRIER_W-1:0] run_carrier_reg;
  (* keep *) reg [CARRIER_W-1:0] run_carrier_copy_reg;
  reg [DIR_W-1:0] old_u_reg;
  reg [DIR_W-1:0] old_v_reg;
  (* keep *) reg [CARRIER_W-1:0] old_carrier_reg;
  (* keep *) reg [CARRIER_W-1:0] old_carrier_copy_reg;
  reg [ANGLE_W-1:0] run_rot_reg;
  wire [ANGLE_W-1:0] channel_arg;

  // Rotation of a training run
  wire [ANGLE_W-1:0] rot_value = run_theta + {run_phi, {(ANGLE_W - PHI_W) {1'b0}}} - channel_arg;
  wire rot_take = state_reg == S_ROTATE && step_reg == 6'd0 && run_train_reg;

  wire finish = state_reg == S_READY && !flush;

  lsbf_coef_gen_req #(
      .N_BEAM(N_BEAM)
  ) u_req (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_rst           (ctl_rst),
      .sol_valid         (sol_valid),
      .sol_beam          (sol_beam),
      .sol_fallback      (sol_fallback),
      .theta_ref         (theta_ref),
      .phi_meas1         (phi_meas1),
      .dir_u             (dir_u),
      .dir_v             (dir_v),
      .carrier           (carrier),
      .steer             (steer),
      .resteer_req       (resteer_req),
      .shadow_free       (shadow_free),
      .idle              (state_reg == S_IDLE),
      .run_beam          (run_beam_reg),
      .run_train         (run_train_reg),
      .finish            (finish),
      .rot_take          (rot_take),
      .rot_value         (rot_value),
      .start             (start),
      .start_train       (start_train),
      .start_beam        (start_beam),
      .start_steer       (start_steer),
      .start_held_u      (start_held_u),
      .start_held_v      (start_held_v),
      .start_held_carrier(start_held_carrier),
      .start_held_rot    (start_held_rot),
      .claim             (gen_claim),
      .run_theta         (run_theta),
      .run_phi           (run_phi)
  );

  // Mark the running beam
  generate
    for (b = 0; b < N_BEAM; b = b + 1) begin : g_run
      assign run_onehot[b] = running && run_beam_reg == b;
    end
  endgenerate

  // Issue counters
  reg [4:0] issue_elem_reg;
  reg [2:0] issue_tap_reg;
  wire issue_elem_last = issue_elem_reg == LAST_ELEM;
  wire issue_tap_last = issue_tap_reg == LAST_TAP;
  wire issuing = state_reg == S_ISSUE1 || state_reg == S_ISSUE2 || state_reg == S_ISSUE3;
  wire issue_pass_last = state_reg == S_ISSUE1 ? issue_elem_last : issue_elem_last && issue_tap_last;

  // Item pipeline: valid bits and metadata
  reg [ST_END:0] valid_pipe;
  reg [META_W-1:0] meta_pipe[0:ST_END];
  wire [1:0] issue_pass = state_reg == S_ISSUE1 ? PASS_SUM : state_reg == S_ISSUE2 ? PASS_PEAK : PASS_WRITE;
  wire issue_is_tap_last = state_reg == S_ISSUE1 || issue_tap_last;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_pipe <= {(ST_END + 1) {1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[ST_END-1:0], issuing};
    end
  end

  always @(posedge clk) begin
    meta_pipe[0] <= {issue_is_tap_last, issue_pass_last, issue_tap_reg, issue_elem_reg, issue_pass};
    for (i = 1; i <= ST_END; i = i + 1) meta_pipe[i] <= meta_pipe[i-1];
  end

  // Read an item's fields at a stage
  wire [4:0] elem_at_issue = meta_pipe[0][M_ELEM+:5];
  wire [2:0] tap_at_geom = meta_pipe[ST_GEOM][M_TAP+:3];
  wire [1:0] pass_at_geom = meta_pipe[ST_GEOM][M_PASS+:2];
  wire sum_at_rot = valid_pipe[ST_ROT] && meta_pipe[ST_ROT][M_PASS+:2] == PASS_SUM;
  wire sum_at_mul = valid_pipe[ST_MUL] && meta_pipe[ST_MUL][M_PASS+:2] == PASS_SUM;
  wire sum_last_at_mul = sum_at_mul && meta_pipe[ST_MUL][M_LAST];
  wire write_at_prod = valid_pipe[ST_PROD] && meta_pipe[ST_PROD][M_PASS+:2] == PASS_WRITE;
  wire peak_at_prod = valid_pipe[ST_PROD] && meta_pipe[ST_PROD][M_PASS+:2] == PASS_PEAK;
  wire write_at_coef = valid_pipe[ST_COEF] && meta_pipe[ST_COEF][M_PASS+:2] == PASS_WRITE && !flush;
  wire [4:0] elem_at_coef = meta_pipe[ST_COEF][M_ELEM+:5];
  wire [2:0] tap_at_coef = meta_pipe[ST_COEF][M_TAP+:3];
  wire write_at_sq = valid_pipe[ST_SQ] && meta_pipe[ST_SQ][M_PASS+:2] == PASS_WRITE;
  wire elem_done_at_sq = write_at_sq && meta_pipe[ST_SQ][M_TAP_LAST];
  wire write_last_at_sq = write_at_sq && meta_pipe[ST_SQ][M_LAST];

  // Pad the element positions to 32 entries for indexing
  wire [POS_W-1:0] pos_x_all[0:31];
  wire [POS_W-1:0] pos_y_all[0:31];

  generate
    for (entry = 0; entry < 32; entry = entry + 1) begin : g_pad_elem
      if (entry < N_ELEM) begin : g_elem
        assign pos_x_all[entry] = pos_x[entry*POS_W+:POS_W];
        assign pos_y_all[entry] = pos_y[entry*POS_W+:POS_W];
      end else begin : g_no_elem
        assign pos_x_all[entry] = {POS_W{1'b0}};
        assign pos_y_all[entry] = {POS_W{1'b0}};
      end
    end
  endgenerate

  // Register the element's position and the static settings
  reg [POS_W-1:0] pos_x_reg;
  reg [POS_W-1:0] pos_y_reg;
  (* keep *) reg [`LSBF_FS_REF_W-1:0] fs_ref_reg;
  (* keep *) reg [`LSBF_FS_REF_W-1:0] fs_ref_copy_reg;
  (* keep *) reg [`LSBF_FS_REF_W-1:0] fs_ref_third_reg;
  reg [`LSBF_TX_LEVEL_W-1:0] tx_level_reg;

  always @(posedge clk) begin
    fs_ref_reg <= fs_ref;
    fs_ref_copy_reg <= fs_ref;
    fs_ref_third_reg <= fs_ref;
    tx_level_reg <= tx_level;
    pos_x_reg <= pos_x_all[elem_at_issue];
    pos_y_reg <= pos_y_all[elem_at_issue];
  end

  // Steering phases and element delay
  wire [ANGLE_W-1:0] phase_new;
  wire [ANGLE_W-1:0] phase_old;
  wire [16:0] delay;

  lsbf_coef_gen_geom u_geom (
      .clk             (clk),
      .pos_x           (pos_x_reg),
      .pos_y           (pos_y_reg),
      .u_new           (run_u_reg),
      .v_new           (run_v_reg),
      .carrier_new     (run_carrier_reg),
      .carrier_new_copy(run_carrier_copy_reg),
      .u_old           (old_u_reg),
      .v_old           (old_v_reg),
      .carrier_old     (old_carrier_reg),
      .carrier_old_copy(old_carrier_copy_reg),
      .fs_ref          (fs_ref_reg),
      .fs_ref_copy     ({fs_ref_third_reg, fs_ref_copy_reg}),
      .phase_new       (phase_new),
      .phase_old       (phase_old),
      .delay           (delay)
  );

  // Lagrange taps, aligned with the rotated weights
  wire [LTAP_W-1:0] tap_value;
  wire [LTAP_W-1:0] tap_before_rot;
  (* keep *)reg  [LTAP_W-1:0] tap_at_rot;
  (* keep *)reg  [LTAP_W-1:0] tap_im_at_rot;
  wire [LTAP_W-1:0] tap_at_coef_value;

  lsbf_lagrange #(
      .N_TAP(N_TAP)
  ) u_lagrange (
      .clk  (clk),
      .delay(delay),
      .tap  (tap_at_geom),
      .value(tap_value)
  );

  lsbf_delay #(
      .WIDTH(LTAP_W),
      .DEPTH(ST_ROT - ST_LAG - 1),
      .RESET(0)
  ) u_tap_align (
      .clk     (clk),
      .rst_n   (1'b1),
      .in_data (tap_value),
      .out_data(tap_before_rot)
  );

  // Register the last alignment stage once for each scaling multiplier
  always @(posedge clk) begin
    tap_at_rot    <= tap_before_rot;
    tap_im_at_rot <= tap_before_rot;
  end

  lsbf_delay #(
      .WIDTH(LTAP_W),
      .DEPTH(ST_COEF - ST_ROT),
      .RESET(0)
  ) u_tap_late (
      .clk     (clk),
      .rst_n   (1'b1),
      .in_data (tap_at_rot),
      .out_data(tap_at_coef_value)
  );

  // Read the running beam's weights and channel vector, one element a cycle
  reg w_rd_en_reg;
  reg [4:0] w_rd_elem_reg;
  reg w_rd_last_reg;
  reg hold_drop_reg;
  reg h_rd_en_reg;
  reg [4:0] h_rd_elem_reg;
  reg [1:0] rd_beam_reg;
  reg [MANT_CPLX_W-1:0] weight_at_geom_reg;
  wire [MANT_CPLX_W-1:0] weight_at_rot;
  wire w_rd_next = valid_pipe[ST_W_RD-1] && !run_steer_reg && !flush;
  wire w_rd_last_next = w_rd_next && meta_pipe[ST_W_RD-1][M_PASS+:2] == PASS_WRITE &&
      meta_pipe[ST_W_RD-1][M_LAST];
  wire h_rd_next = valid_pipe[ST_H_RD-1] && meta_pipe[ST_H_RD-1][M_PASS+:2] == PASS_SUM && !flush;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_rd_en_reg   <= 1'b0;
      w_rd_last_reg <= 1'b0;
      hold_drop_reg <= 1'b0;
      h_rd_en_reg   <= 1'b0;
    end else begin
      w_rd_en_reg   <= w_rd_next;
      w_rd_last_reg <= w_rd_last_next;
      hold_drop_reg <= w_rd_last_reg;
      h_rd_en_reg   <= h_rd_next;
    end
  end

  always @(posedge clk) begin
    rd_beam_reg <= run_beam_reg;
    w_rd_elem_reg <= meta_pipe[ST_W_RD-1][M_ELEM+:5];
    h_rd_elem_reg <= meta_pipe[ST_H_RD-1][M_ELEM+:5];
    weight_at_geom_reg <= gen_w_rd_data;
  end

  lsbf_delay #(
      .WIDTH(MANT_CPLX_W),
      .DEPTH(ST_ROT - ST_GEOM),
      .RESET(0)
  ) u_weight_align (
      .clk     (clk),
      .rst_n   (1'b1),
      .in_data (weight_at_geom_reg),
      .out_data(weight_at_rot)
  );

  wire [MANT_CPLX_W-1:0] weight_at_geom = weight_at_geom_reg;
  wire [MANT_CPLX_W-1:0] channel_at_rot = gen_h_rd_data;

  // Hold the solver's publication during the weight reads
  // A read can still be on the port in a flush cycle, so the hold is released
  // one cycle after the flush, as after the last read.
  reg [N_BEAM-1:0] hold_reg;
  reg flush_reg;

  always @(posedge clk) begin
    if (!rst_n) flush_reg <= 1'b0;
    else flush_reg <= flush;
  end

  generate
    for (b = 0; b < N_BEAM; b = b + 1) begin : g_hold
      always @(posedge clk) begin
        if (!rst_n) begin
          hold_reg[b] <= 1'b0;
        end else if (start && !start_steer && start_beam == b) begin
          hold_reg[b] <= 1'b1;
        end else if (hold_drop_reg || flush_reg) begin
          hold_reg[b] <= 1'b0;
        end
      end
    end
  endgenerate

  // Form the rotation angle and the CORDIC operand
  wire pass_sum_geom = pass_at_geom == PASS_SUM;
  wire [ANGLE_W-1:0] angle_base = pass_sum_geom ? {ANGLE_W{1'b0}} : run_rot_reg;
  wire [ANGLE_W-1:0] angle_old = run_steer_reg ? {ANGLE_W{1'b0}} : phase_old;
  wire [ANGLE_W-1:0] angle_new = (pass_sum_geom && !run_steer_reg) ? {ANGLE_W{1'b0}} : phase_new;
  wire signed [V_W-1:0] weight_re = {
    {(V_W - MANT_W) {weight_at_geom[MANT_W-1]}}, weight_at_geom[MANT_W-1:0]
  };
  wire signed [V_W-1:0] weight_im = {
    {(V_W - MANT_W) {weight_at_geom[MANT_CPLX_W-1]}}, weight_at_geom[MANT_CPLX_W-1:MANT_W]
  };
  reg [ANGLE_W-1:0] angle_reg;
  reg [ROT_W-1:0] rot_x_reg;
  reg [ROT_W-1:0] rot_y_reg;

  always @(posedge clk) begin
    angle_reg <= angle_base + angle_old - angle_new;
    if (run_steer_reg) begin
      rot_x_reg <= STEER_X;
      rot_y_reg <= {ROT_W{1'b0}};
    end else begin
      rot_x_reg <= {weight_re, {GUARD{1'b0}}};
      rot_y_reg <= {-weight_im, {GUARD{1'b0}}};
    end
  end

  // Rotate the weight
  // The guard bits and the residual angle are not needed after the rotation
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  ROT_W-1:0] rot_x_out;
  wire [  ROT_W-1:0] rot_y_out;
  wire [ANGLE_W-1:0] rot_angle_out;
  /* verilator lint_on UNUSEDSIGNAL */

  lsbf_cordic #(
      .XY_W   (ROT_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (ITER),
      .VECTOR (0)
  ) u_rotate (
      .clk      (clk),
      .in_x     (rot_x_reg),
      .in_y     (rot_y_reg),
      .in_angle (angle_reg),
      .out_x    (rot_x_out),
      .out_y    (rot_y_out),
      .out_angle(rot_angle_out)
  );

  // Drop the guard bits by truncation
  wire [V_W-1:0] v_re = rot_x_out[ROT_W-1:GUARD];
  wire [V_W-1:0] v_im = rot_y_out[ROT_W-1:GUARD];

  // Measure the channel phase and the gain toward the direction
  wire [7:0] gain_exp;
  wire qa_zero;

  lsbf_coef_gen_chan #(
      .N_ELEM(N_ELEM)
  ) u_chan (
      .clk           (clk),
      .clear         (state_reg == S_IDLE),
      .run_steer     (run_steer_reg),
      .sum_at_rot    (sum_at_rot),
      .sum_at_mul    (sum_at_mul),
      .combine       (state_reg == S_COMBINE),
      .measure       (state_reg == S_LOD),
      .vec_second    (vec_second_reg),
      .arg_take      (state_reg == S_VECTOR && step_reg == ITER + 2),
      .mag_take      (state_reg == S_VECTOR && step_reg == ITER + 3),
      .exp_take      (state_reg == S_ROTATE && step_reg == 6'd2),
      .v_re          (v_re),
      .v_im          (v_im),
      .weight_at_rot (weight_at_rot),
      .channel_at_rot(channel_at_rot),
      .channel_arg   (channel_arg),
      .gain_exp      (gain_exp),
      .qa_zero       (qa_zero)
  );

  // Scale the products into the coefficient range
  wire [COEF_W-1:0] coef_re;
  wire [COEF_W-1:0] coef_im;
  wire signed [7:0] norm;
  wire norm_zero;
  wire [ENERGY_W-1:0] energy;

  lsbf_coef_gen_scale #(
      .V_W(V_W)
  ) u_scale (
      .clk      (clk),
      .clear    (state_reg == S_IDLE),
      .v_re     (v_re),
      .v_im     (v_im),
      .tap_re   (tap_at_rot),
      .tap_im   (tap_im_at_rot),
      .peak_en  (peak_at_prod),
      .write_en (write_at_prod),
      .first_tap(tap_at_coef == 3'd0),
      .elem_done(elem_done_at_sq),
      .coef_re  (coef_re),
      .coef_im  (coef_im),
      .norm     (norm),
      .norm_zero(norm_zero),
      .energy   (energy)
  );

  // Transmit gain
  wire txg_valid;
  wire [TXG_W-1:0] txg_value;

  lsbf_coef_gen_txg #(
      .N_ELEM  (N_ELEM),
      .ENERGY_W(ENERGY_W)
  ) u_txg (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (flush),
      .energy_valid(state_reg == S_TXG && step_reg == 6'd0),
      .energy      (energy),
      .tx_level    (tx_level_reg),
      .txg_valid   (txg_valid),
      .txg         (txg_value)
  );

  // Receive shift, 15 - norm + gain exponent, within 0 to 31
  reg [SHIFT_W-1:0] rx_shift_reg;
  wire signed [8:0] rx_shift_raw = 9'sd15 - norm + $signed(gain_exp);

  always @(posedge clk) begin
    if (state_reg == S_WAIT3) begin
      if (norm_zero || qa_zero || rx_shift_raw < 9'sd0) rx_shift_reg <= {SHIFT_W{1'b0}};
      else if (rx_shift_raw > 9'sd31) rx_shift_reg <= 5'd31;
      else rx_shift_reg <= rx_shift_raw[SHIFT_W-1:0];
    end
  end

  // Step the engine
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: if (start) state_next = S_ISSUE1;
      S_ISSUE1: if (issue_pass_last) state_next = S_WAIT1;
      S_WAIT1: if (sum_last_at_mul) state_next = S_COMBINE;
      S_COMBINE: state_next = S_LOD;
      S_LOD: state_next = S_VECTOR;
      S_VECTOR: if (step_reg == ITER + 3) state_next = S_ROTATE;
      S_ROTATE: if (step_reg == 6'd2) state_next = S_ISSUE2;
      S_ISSUE2: if (issue_pass_last) state_next = S_GAP;
      S_GAP: if (step_reg == 6'd1) state_next = S_ISSUE3;
      S_ISSUE3: if (issue_pass_last) state_next = S_WAIT3;
      S_WAIT3: if (write_last_at_sq) state_next = S_TXG;
      S_TXG: if (txg_valid) state_next = S_GAIN;
      S_GAIN: state_next = S_READY;
      default: state_next = S_IDLE;
    endcase
    if (abort) state_next = S_IDLE;
  end

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      state_reg <= S_IDLE;
      step_reg <= 6'd0;
      vec_second_reg <= 1'b0;
      issue_elem_reg <= 5'd0;
      issue_tap_reg <= 3'd0;
    end else begin
      state_reg <= state_next;
      step_reg <= (state_next != state_reg) ? 6'd0 : step_reg + 1'b1;
      vec_second_reg <= (state_next == state_reg) && (step_reg == 6'd0);
      if (!issuing || abort) begin
        issue_elem_reg <= 5'd0;
        issue_tap_reg  <= 3'd0;
      end else if (state_reg == S_ISSUE1 || issue_tap_last) begin
        issue_tap_reg  <= 3'd0;
        issue_elem_reg <= issue_elem_last ? 5'd0 : issue_elem_reg + 1'b1;
      end else begin
        issue_tap_reg <= issue_tap_reg + 1'b1;
      end
    end
  end

  // Latch the run's beam, kind and direction
  always @(posedge clk) begin
    if (!rst_n) begin
      run_beam_reg  <= 2'd0;
      run_train_reg <= 1'b0;
      run_steer_reg <= 1'b0;
    end else if (start) begin
      run_beam_reg  <= start_beam;
      run_train_reg <= start_train;
      run_steer_reg <= start_steer;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      run_u_reg <= dir_u[start_beam*DIR_W+:DIR_W];
      run_v_reg <= dir_v[start_beam*DIR_W+:DIR_W];
      run_carrier_reg <= carrier[start_beam*CARRIER_W+:CARRIER_W];
      run_carrier_copy_reg <= carrier[start_beam*CARRIER_W+:CARRIER_W];
      if (start_train) begin
        old_u_reg <= dir_u[start_beam*DIR_W+:DIR_W];
        old_v_reg <= dir_v[start_beam*DIR_W+:DIR_W];
        old_carrier_reg <= carrier[start_beam*CARRIER_W+:CARRIER_W];
        old_carrier_copy_reg <= carrier[start_beam*CARRIER_W+:CARRIER_W];
      end else begin
        old_u_reg <= start_held_u;
        old_v_reg <= start_held_v;
        old_carrier_reg <= start_held_carrier;
        old_carrier_copy_reg <= start_held_carrier;
      end
      run_rot_reg <= start_held_rot;
    end else if (rot_take) begin
      run_rot_reg <= rot_value;
    end
  end

  // Register the bank write port: coefficients, then shift, then gain
  // The gain is sent as the transmit gain unit computes it, so it is on the
  // port in the cycle before the ready mark.
  wire shift_write = state_reg == S_TXG && step_reg == 6'd0 && !flush;
  wire gain_write = state_reg == S_TXG && txg_valid && !flush;
  reg wr_en_reg;
  reg [1:0] wr_beam_reg;
  reg wr_bank_reg;
  reg [FIELD_W-1:0] wr_field_reg;
  reg [4:0] wr_elem_reg;
  reg [2:0] wr_tap_reg;
  reg [COEF_CPLX_W-1:0] wr_data_reg;
  reg shadow_bank;
  integer beam_index;

  // Find the running beam's shadow bank
  always @(*) begin
    shadow_bank = 1'b0;
    for (beam_index = 0; beam_index < N_BEAM; beam_index = beam_index + 1) begin
      if (run_beam_reg == beam_index[1:0]) shadow_bank = ~master_sel[beam_index];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) wr_en_reg <= 1'b0;
    else wr_en_reg <= write_at_coef || shift_write || gain_write;
  end

  always @(posedge clk) begin
    wr_beam_reg <= run_beam_reg;
    wr_bank_reg <= shadow_bank;
    wr_elem_reg <= elem_at_coef;
    wr_tap_reg  <= tap_at_coef;
    if (shift_write) begin
      wr_field_reg <= `LSBF_FIELD_SHIFT;
      wr_data_reg  <= {{(COEF_CPLX_W - SHIFT_W) {1'b0}}, rx_shift_reg};
    end else if (gain_write) begin
      wr_field_reg <= `LSBF_FIELD_TXG;
      wr_data_reg  <= {{(COEF_CPLX_W - TXG_W) {1'b0}}, txg_value};
    end else begin
      wr_field_reg <= `LSBF_FIELD_COEF;
      wr_data_reg  <= {coef_im, coef_re};
    end
  end

  // Send each Lagrange tap to the correlator's copy as it is written
  reg lag_wr_en_reg;
  reg [LTAP_W-1:0] lag_wr_data_reg;

  always @(posedge clk) begin
    if (!rst_n) lag_wr_en_reg <= 1'b0;
    else lag_wr_en_reg <= write_at_coef;
  end

  always @(posedge clk) begin
    lag_wr_data_reg <= tap_at_coef_value;
  end

  // Outputs
  assign gen_wr_en = wr_en_reg;
  assign gen_wr_beam = wr_beam_reg;
  assign gen_wr_bank = wr_bank_reg;
  assign gen_wr_field = wr_field_reg;
  assign gen_wr_elem = wr_elem_reg;
  assign gen_wr_tap = wr_tap_reg;
  assign gen_wr_data = wr_data_reg;
  assign lag_wr_en = lag_wr_en_reg;
  assign lag_wr_beam = wr_beam_reg;
  assign lag_wr_elem = wr_elem_reg;
  assign lag_wr_tap = wr_tap_reg;
  assign lag_wr_data = lag_wr_data_reg;
  assign gen_h_rd_en = h_rd_en_reg;
  assign gen_h_rd_beam = rd_beam_reg;
  assign gen_h_rd_elem = h_rd_elem_reg;
  assign gen_w_rd_en = w_rd_en_reg;
  assign gen_w_rd_beam = rd_beam_reg;
  assign gen_w_rd_elem = w_rd_elem_reg;
  assign gen_hold = hold_reg;
  assign gen_ready = finish ? run_onehot : {N_BEAM{1'b0}};
  assign gen_busy = run_onehot;
  assign ev_weights_ready = finish;

endmodule
