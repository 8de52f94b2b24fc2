// Doppler tracker

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_tracker #(
    parameter N_BEAM = 4
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               ctl_rst,
    input  wire                               ctrl_auto,
    input  wire [                 N_BEAM-1:0] cfg_trk_en,
    input  wire [  `LSBF_TRK_ACQ_SHIFT_W-1:0] cfg_acq_shift,
    input  wire [       `LSBF_TRK_GAIN_W-1:0] cfg_kp,
    input  wire [       `LSBF_TRK_GAIN_W-1:0] cfg_ki,
    input  wire [       `LSBF_TRK_GAIN_W-1:0] cfg_kr,
    input  wire [       `LSBF_TRK_GAIN_W-1:0] cfg_load_offset,
    input  wire [       `LSBF_TRK_GAIN_W-1:0] cfg_acq_thresh,
    input  wire [       `LSBF_TRK_GAIN_W-1:0] cfg_exit_thresh,
    input  wire                               trk_restart,
    input  wire [             `LSBF_TS_W-1:0] ts_now,
    input  wire                               epoch_trk,
    input  wire                               load_pending,
    input  wire                               load_soon,
    input  wire [             `LSBF_TS_W-1:0] load_delta,
    input  wire                               meas_valid,
    input  wire [                        1:0] meas_beam,
    input  wire [     `LSBF_PHI_W*N_BEAM-1:0] phi_meas1,
    input  wire [    `LSBF_FREQ_W*N_BEAM-1:0] resid_freq,
    input  wire [                 N_BEAM-1:0] peak_detect,
    input  wire [                 N_BEAM-1:0] iv_known,
    input  wire [      `LSBF_TS_W*N_BEAM-1:0] iv_before,
    input  wire [      `LSBF_TS_W*N_BEAM-1:0] iv_last,
    input  wire [      `LSBF_TS_W*N_BEAM-1:0] iv_after,
    input  wire                               geo_valid,
    input  wire [    `LSBF_FREQ_W*N_BEAM-1:0] geo_doppler,
    input  wire [    `LSBF_RATE_W*N_BEAM-1:0] geo_rate,
    input  wire [`LSBF_MAST_IDX_W*N_BEAM-1:0] beam_mast,
    input  wire [                 N_BEAM-1:0] beam_mast_valid,
    output wire                               req_valid,
    input  wire                               req_ready,
    output wire [           `LSBF_KIND_W-1:0] req_kind,
    output wire [                        1:0] req_beam,
    output wire                               req_imm,
    output wire                               req_epoch,
    output wire [             `LSBF_TS_W-1:0] req_ts,
    output wire [           `LSBF_DATA_W-1:0] req_arg0,
    output wire [           `LSBF_DATA_W-1:0] req_arg1,
    input  wire                               rsp_valid,
    input  wire [                        1:0] rsp_src,
    output wire [`LSBF_TRK_MODE_W*N_BEAM-1:0] trk_mode
);

  localparam TS_W = `LSBF_TS_W;
  localparam FW = `LSBF_FREQ_W;
  localparam XW = `LSBF_FREQ_EXT_W;
  localparam FRAC = `LSBF_FREQ_FRAC_W;
  localparam RTW = `LSBF_RATE_W;
  localparam EW = `LSBF_PHI_W;
  localparam GW = `LSBF_TRK_GAIN_W;
  localparam MW = `LSBF_MAST_IDX_W;
  localparam DTW = `LSBF_TRK_DT_W;
  localparam PW = RTW + DTW;
  localparam AW = 40;
  localparam NW = 8;
  localparam BW = 2;
  localparam GRID_W = `LSBF_TRK_GRID_W;
  localparam HALF = TS_W / 2;
  localparam [TS_W-1:0] DT_MAX = (1 << DTW) - 1;
  localparam [GW-1:0] OFFSET_MIN = `LSBF_TRK_OFFSET_MIN;
  localparam [XW-1:0] ROUND_HALF = 1 << (FRAC - 1);
  localparam SUM_LOW_W = XW / 2;
  localparam SUM_HIGH_W = XW - SUM_LOW_W;

  // Job steps, one multiply issued per step
  localparam ST_W = 4;
  localparam [ST_W-1:0] ST_IDLE = 4'd0;
  localparam [ST_W-1:0] ST_SPAN = 4'd1;
  localparam [ST_W-1:0] ST_MUL_L = 4'd2;
  localparam [ST_W-1:0] ST_MUL_G = 4'd3;
  localparam [ST_W-1:0] ST_MUL_R = 4'd4;
  localparam [ST_W-1:0] ST_MUL_I = 4'd5;
  localparam [ST_W-1:0] ST_MUL_P = 4'd6;
  localparam [ST_W-1:0] ST_GET_R = 4'd7;
  localparam [ST_W-1:0] ST_GET_I = 4'd8;
  localparam [ST_W-1:0] ST_GET_P = 4'd9;
  localparam [ST_W-1:0] ST_SUM = 4'd10;
  localparam [ST_W-1:0] ST_FREQ = 4'd11;
  localparam [ST_W-1:0] ST_STORE = 4'd12;
  localparam [ST_W-1:0] ST_POST = 4'd13;
  localparam [ST_W-1:0] ST_WAIT = 4'd14;

  // A product issued in one step arrives three steps later
  localparam [ST_W-1:0] ST_GET_L = ST_MUL_I;
  localparam [ST_W-1:0] ST_GET_G = ST_MUL_P;

  integer b;

  // Select one beam's phase
  function [`LSBF_PHI_W-1:0] pick_field;
    input [`LSBF_PHI_W*N_BEAM-1:0] fields;
    input [1:0] beam;
    integer k;
    begin
      pick_field = {`LSBF_PHI_W{1'b0}};
      for (k = 0; k < N_BEAM; k = k + 1) begin
        if (beam == k[1:0]) begin
          pick_field = fields[k*`LSBF_PHI_W+:`LSBF_PHI_W];
        end
      end
    end
  endfunction

  // Select one beam's frequency word
  function [`LSBF_FREQ_W-1:0] pick_word;
    input [`LSBF_FREQ_W*N_BEAM-1:0] words;
    input [1:0] beam;
    integer k;
    begin
      pick_word = {`LSBF_FREQ_W{1'b0}};
      for (k = 0; k < N_BEAM; k = k + 1) begin
        if (beam == k[1:0]) begin
          pick_word = words[k*`LSBF_FREQ_W+:`LSBF_FREQ_W];
        end
      end
    end
  endfunction

  `include "lsbf_beam_bits.vh"

  // Register the control reset again before it fans out to the loop state
  reg ctl_rst_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_rst_reg <= 1'b0;
    end else begin
      ctl_rst_reg <= ctl_rst;
    end
  end

  wire clear = !rst_n || ctl_rst_reg;

  // Mark the load cycle from a register of its own, set by the time base's warning a cycle ahead
  reg  load_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_done_reg <= 1'b0;
    end else begin
      load_done_reg <= load_soon;
    end
  end

  // Loop state per beam
  reg [`LSBF_TRK_MODE_W*N_BEAM-1:0] mode_reg;
  reg [XW*N_BEAM-1:0] f_int_reg;
  reg [XW*N_BEAM-1:0] f_prop_reg;
  reg [RTW*N_BEAM-1:0] r_loop_reg;
  reg [TS_W*N_BEAM-1:0] t_int_reg;
  reg [AW*N_BEAM-1:0] acq_sum_reg;
  reg [NW*N_BEAM-1:0] acq_n_reg;
  reg [TS_W-1:0] t_geo_reg;
  reg geo_carry_reg;
  reg geo_high_reg;
  reg [N_BEAM-1:0] rebase_carry_reg;
  reg [N_BEAM-1:0] rebase_high_reg;

  // Waiting loads per beam
  reg [N_BEAM-1:0] pend_reg;
  reg [N_BEAM-1:0] pend_meas_reg;
  reg [TS_W*N_BEAM-1:0] pend_ts_reg;
  reg [N_BEAM-1:0] pend_epoch_reg;
  reg [EW*N_BEAM-1:0] pend_phi_reg;
  reg [FW*N_BEAM-1:0] pend_resid_reg;
  reg [N_BEAM-1:0] pend_detect_reg;

  // Tracking and restart
  reg [N_BEAM-1:0] tracked_reg;
  reg [MW*N_BEAM-1:0] mast_seen_reg;
  reg [N_BEAM-1:0] tracked_now;
  reg [N_BEAM-1:0] restart_now;

  always @* begin
    for (b = 0; b < N_BEAM; b = b + 1) begin
      tracked_now[b] = ctrl_auto && beam_mast_valid[b] && cfg_trk_en[b];
      restart_now[b] = tracked_now[b] && (!tracked_reg[b] || trk_restart ||
          beam_mast[b*MW+:MW] != mast_seen_reg[b*MW+:MW]);
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      tracked_reg   <= {N_BEAM{1'b0}};
      mast_seen_reg <= {(MW * N_BEAM) {1'b0}};
    end else begin
      tracked_reg   <= tracked_now;
      mast_seen_reg <= beam_mast;
    end
  end

  // Take measurements and prediction ticks
  reg [GW-1:0] offset_reg;

  // Register the load offset, a static setting
  always @(posedge clk) begin
    if (!rst_n) begin
      offset_reg <= OFFSET_MIN;
    end else begin
      offset_reg <= (cfg_load_offset < OFFSET_MIN) ? OFFSET_MIN : cfg_load_offset;
    end
  end
  // Register the events with their cycle, then add the offset
  reg [TS_W-1:0] event_now_reg;
  reg event_epoch_reg;
  reg meas_q_reg;
  reg [BW-1:0] meas_beam_q_reg;
  reg [EW-1:0] phi_q_reg;
  reg [FW-1:0] resid_q_reg;
  reg detect_q_reg;
  reg grid_q_reg;

  always @(posedge clk) begin
    if (clear) begin
      meas_q_reg <= 1'b0;
      grid_q_reg <= 1'b0;
    end else begin
      meas_q_reg <= meas_valid;
      grid_q_reg <= ts_now[GRID_W-1:0] == {GRID_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    event_now_reg   <= ts_now;
    event_epoch_reg <= epoch_trk;
    meas_beam_q_reg <= meas_beam;
    phi_q_reg       <= pick_field(phi_meas1, meas_beam);
    resid_q_reg     <= pick_word(resid_freq, meas_beam);
    detect_q_reg    <= pick(peak_detect, meas_beam);
  end

  // Add the offset to the lower half and pick the upper half by its carry
  wire [HALF:0] event_low = {1'b0, event_now_reg[HALF-1:0]} + {{(HALF + 1 - GW) {1'b0}}, offset_reg};
  (* keep *) wire [HALF-1:0] event_high_up = event_now_reg[TS_W-1:HALF] + 1'b1;
  wire [TS_W-1:0] event_ts = {
    event_low[HALF] ? event_high_up : event_now_reg[TS_W-1:HALF], event_low[HALF-1:0]
  };
  wire grid_tick = grid_q_reg;

  reg [ST_W-1:0] step_reg;
  reg [BW-1:0] job_beam_reg;
  reg job_kill_reg;

  // Pick the lowest waiting beam
  reg [BW-1:0] pick_beam;
  reg pick_any;

  always @* begin
    pick_beam = {BW{1'b0}};
    pick_any  = 1'b0;
    for (b = N_BEAM - 1; b >= 0; b = b - 1) begin
      if (pend_reg[b]) begin
        pick_beam = b[BW-1:0];
        pick_any  = 1'b1;
      end
    end
  end

  // Check each new load against the measurement intervals
  // The timestamp and the beams it was noted for are registered, compared with
  // each beam's interval a cycle later, and a load inside is moved to the first
  // tag after the interval in the cycle after that. No job starts meanwhile,
  // and a newer load of the beam drops the check of the older one.
  reg [N_BEAM-1:0] noted;
  reg [N_BEAM-1:0] check_reg;
  reg [TS_W-1:0] check_ts_reg;
  reg [N_BEAM-1:0] move_reg;
  reg [TS_W*N_BEAM-1:0] move_ts_reg;

  always @* begin
    for (b = 0; b < N_BEAM; b = b + 1) begin
      noted[b] = (meas_q_reg && meas_beam_q_reg == b[BW-1:0]) || (grid_tick && !pend_reg[b]);
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      check_reg <= {N_BEAM{1'b0}};
      move_reg  <= {N_BEAM{1'b0}};
    end else begin
      check_reg <= noted;
      for (b = 0; b < N_BEAM; b = b + 1) begin
        move_reg[b] <= check_reg[b] && !noted[b] && iv_known[b] &&
            (check_ts_reg > iv_before[b*TS_W+:TS_W]) && (check_ts_reg <= iv_last[b*TS_W+:TS_W]);
      end
    end
  end

  always @(posedge clk) begin
    check_ts_reg <= event_ts;
    move_ts_reg  <= iv_after;
  end

  wire job_start = step_reg == ST_IDLE && pick_any && !load_pending && !load_done_reg &&
      rebase_high_reg == {N_BEAM{1'b0}} && !geo_high_reg && check_reg == {N_BEAM{1'b0}} &&
      move_reg == {N_BEAM{1'b0}};

  always @(posedge clk) begin
    if (clear || load_done_reg) begin
      pend_reg      <= {N_BEAM{1'b0}};
      pend_meas_reg <= {N_BEAM{1'b0}};
    end else begin
      for (b = 0; b < N_BEAM; b = b + 1) begin
        if (!tracked_now[b] || restart_now[b]) begin
          pend_reg[b] <= 1'b0;
        end else if (meas_q_reg && meas_beam_q_reg == b[BW-1:0]) begin
          pend_reg[b] <= 1'b1;
          pend_meas_reg[b] <= 1'b1;
        end else if (grid_tick && !pend_reg[b]) begin
          pend_reg[b] <= 1'b1;
          pend_meas_reg[b] <= 1'b0;
        end else if (job_start && pick_beam == b[BW-1:0]) begin
          pend_reg[b] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < N_BEAM; b = b + 1) begin
      if (meas_q_reg && meas_beam_q_reg == b[BW-1:0]) begin
        pend_ts_reg[b*TS_W+:TS_W] <= event_ts;
        pend_epoch_reg[b] <= event_epoch_reg;
        pend_phi_reg[b*EW+:EW] <= phi_q_reg;
        pend_resid_reg[b*FW+:FW] <= resid_q_reg;
        pend_detect_reg[b] <= detect_q_reg;
      end else if (grid_tick && !pend_reg[b]) begin
        pend_ts_reg[b*TS_W+:TS_W] <= event_ts;
        pend_epoch_reg[b] <= event_epoch_reg;
      end else if (move_reg[b]) begin
        pend_ts_reg[b*TS_W+:TS_W] <= move_ts_reg[b*TS_W+:TS_W];
      end
    end
  end

  // Latch the job
  reg [TS_W-1:0] job_ts_reg;
  reg job_epoch_reg;
  reg job_meas_reg;
  reg job_detect_reg;
  reg [EW-1:0] job_phi_reg;
  reg [FW-1:0] job_resid_reg;
  reg [`LSBF_TRK_MODE_W-1:0] job_mode_reg;
  reg [XW-1:0] job_f_int_reg;
  reg [XW-1:0] job_f_prop_reg;
  reg [RTW-1:0] job_r_reg;
  reg [TS_W-1:0] job_t_int_reg;
  reg [AW-1:0] job_acq_sum_reg;
  reg [NW-1:0] job_acq_n_reg;
  reg [FW-1:0] job_doppler_reg;
  reg [RTW-1:0] job_rate_reg;
  reg [TS_W-1:0] job_t_geo_reg;

  always @(posedge clk) begin
    if (job_start) begin
      job_ts_reg      <= pend_ts_reg[pick_beam*TS_W+:TS_W];
      job_epoch_reg   <= pick(pend_epoch_reg, pick_beam);
      job_meas_reg    <= pick(pend_meas_reg, pick_beam);
      job_detect_reg  <= pick(pend_detect_reg, pick_beam);
      job_phi_reg     <= pend_phi_reg[pick_beam*EW+:EW];
      job_resid_reg   <= pend_resid_reg[pick_beam*FW+:FW];
      job_mode_reg    <= mode_reg[pick_beam*2+:2];
      job_f_int_reg   <= f_int_reg[pick_beam*XW+:XW];
      job_f_prop_reg  <= f_prop_reg[pick_beam*XW+:XW];
      job_r_reg       <= r_loop_reg[pick_beam*RTW+:RTW];
      job_t_int_reg   <= t_int_reg[pick_beam*TS_W+:TS_W];
      job_acq_sum_reg <= acq_sum_reg[pick_beam*AW+:AW];
      job_acq_n_reg   <= acq_n_reg[pick_beam*NW+:NW];
      job_doppler_reg <= geo_doppler[pick_beam*FW+:FW];
      job_rate_reg    <= geo_rate[pick_beam*RTW+:RTW];
      job_t_geo_reg   <= geo_valid ? ts_now : t_geo_reg;
    end
  end

  // Clamp the spans since the loop and the prediction refer
  // Each span is subtracted in halves, the upper half picked by the borrow of
  // the lower one. The upper differences are kept apart, so synthesis cannot
  // fold them back into one borrow chain of 64 bits.
  wire [HALF:0] loop_low = {1'b0, job_ts_reg[HALF-1:0]} - {1'b0, job_t_int_reg[HALF-1:0]};
  (* keep *) wire [HALF-1:0] loop_high = job_ts_reg[TS_W-1:HALF] - job_t_int_reg[TS_W-1:HALF];
  (* keep *) wire [HALF-1:0] loop_high_borrow = job_ts_reg[TS_W-1:HALF] -
      job_t_int_reg[TS_W-1:HALF] - 1'b1;
  wire [HALF:0] geo_low = {1'b0, job_ts_reg[HALF-1:0]} - {1'b0, job_t_geo_reg[HALF-1:0]};
  (* keep *) wire [HALF-1:0] geo_high = job_ts_reg[TS_W-1:HALF] - job_t_geo_reg[TS_W-1:HALF];
  (* keep *) wire [HALF-1:0] geo_high_borrow = job_ts_reg[TS_W-1:HALF] -
      job_t_geo_reg[TS_W-1:HALF] - 1'b1;
  wire [TS_W-1:0] span_loop = {loop_low[HALF] ? loop_high_borrow : loop_high, loop_low[HALF-1:0]};
  wire [TS_W-1:0] span_geo = {geo_low[HALF] ? geo_high_borrow : geo_high, geo_low[HALF-1:0]};
  reg [DTW-1:0] dt_loop_reg;
  reg [DTW-1:0] dt_geo_reg;

  // Copy the acquisition settings
  // The judgement reads these local copies rather than the register block's
  // fields, which sit too far away for the shift and compare that follow.
  reg [`LSBF_TRK_ACQ_SHIFT_W-1:0] acq_shift_reg;
  reg [GW-1:0] acq_thresh_reg;
  reg [GW-1:0] exit_thresh_reg;

  always @(posedge clk) begin
    acq_shift_reg   <= cfg_acq_shift;
    acq_thresh_reg  <= cfg_acq_thresh;
    exit_thresh_reg <= cfg_exit_thresh;
  end

  // Judge the measurement
  wire [AW-1:0] acq_sum_next = job_acq_sum_reg + {{(AW - FW) {job_resid_reg[FW-1]}}, job_resid_reg};
  wire [NW-1:0] acq_n_next = job_acq_n_reg + 1'b1;
  wire [NW:0] acq_len = {{NW{1'b0}}, 1'b1} << acq_shift_reg;
  wire in_acq = job_mode_reg == `LSBF_TRK_MODE_ACQ;
  wire in_track = job_mode_reg == `LSBF_TRK_MODE_TRACK;
  wire valid_meas = job_meas_reg && job_detect_reg;

  reg use_acq_reg;
  reg acq_full_reg;
  reg use_loop_reg;
  reg drop_prop_reg;
  reg acq_mode_reg;
  reg [AW-1:0] acq_sum_new_reg;
  reg [NW-1:0] acq_n_new_reg;

  always @(posedge clk) begin
    if (step_reg == ST_SPAN) begin
      dt_loop_reg     <= span_loop[TS_W-1] ? {DTW{1'b0}} :
          (span_loop > DT_MAX) ? DT_MAX[DTW-1:0] : span_loop[DTW-1:0];
      dt_geo_reg      <= span_geo[TS_W-1] ? {DTW{1'b0}} :
          (span_geo > DT_MAX) ? DT_MAX[DTW-1:0] : span_geo[DTW-1:0];
      use_acq_reg <= valid_meas && (in_acq || in_track);
      acq_full_reg <= valid_meas && (in_acq || in_track) && ({1'b0, acq_n_next} >= acq_len);
      acq_mode_reg <= in_acq;
      use_loop_reg <= valid_meas && in_track;
      drop_prop_reg <= job_meas_reg && !(valid_meas && in_track);
      acq_sum_new_reg <= acq_sum_next;
      acq_n_new_reg <= acq_n_next;
    end
  end

  // Average the acquisition sum
  wire [AW-1:0] acq_mean = $signed(acq_sum_new_reg) >>> acq_shift_reg;
  wire [AW-1:0] acq_mag = acq_mean[AW-1] ? -acq_mean : acq_mean;
  reg [FW-1:0] acq_mean_reg;
  reg acq_lock_reg;
  reg acq_exit_reg;

  always @(posedge clk) begin
    if (step_reg == ST_MUL_L) begin
      acq_mean_reg <= acq_mean[FW-1:0];
      acq_lock_reg <= acq_mag <= {{(AW - GW) {1'b0}}, acq_thresh_reg};
      acq_exit_reg <= acq_full_reg && !acq_mode_reg &&
          acq_mag > {{(AW - GW) {1'b0}}, exit_thresh_reg};
    end
  end

  // Leave the loop untouched by a measurement that ends tracking
  wire loop_step = use_loop_reg && !acq_exit_reg;

  // Share one multiplier across the steps
  reg [RTW-1:0] mul_a;
  reg [DTW-1:0] mul_b;
  wire [RTW-1:0] phi_wide = {{(RTW - EW) {job_phi_reg[EW-1]}}, job_phi_reg};
  wire [DTW-1:0] kr_wide = {{(DTW - GW) {1'b0}}, cfg_kr};
  wire [DTW-1:0] ki_wide = {{(DTW - GW) {1'b0}}, cfg_ki};
  wire [DTW-1:0] kp_wide = {{(DTW - GW) {1'b0}}, cfg_kp};
  wire [PW-1:0] mul_p;

  always @* begin
    case (step_reg)
      ST_MUL_L: begin
        mul_a = job_r_reg;
        mul_b = dt_loop_reg;
      end
      ST_MUL_G: begin
        mul_a = job_rate_reg;
        mul_b = dt_geo_reg;
      end
      ST_MUL_R: begin
        mul_a = phi_wide;
        mul_b = kr_wide;
      end
      ST_MUL_I: begin
        mul_a = phi_wide;
        mul_b = ki_wide;
      end
      default: begin
        mul_a = phi_wide;
        mul_b = kp_wide;
      end
    endcase
  end

  lsbf_trk_mul #(
      .A_W(RTW),
      .B_W(DTW)
  ) u_mul (
      .clk(clk),
      .a  (mul_a),
      .b  (mul_b),
      .p  (mul_p)
  );

  // Collect the products three steps after their issue
  wire [XW-1:0] prod_wide = {{(XW - PW) {mul_p[PW-1]}}, mul_p};
  wire [XW-1:0] gain_step = {{(XW - PW) {mul_p[PW-1]}}, mul_p[PW-9:0], 8'h00};
  wire [XW-1:0] acq_step = {acq_mean_reg, {FRAC{1'b0}}};
  wire [RTW:0] rate_sum = {job_r_reg[RTW-1], job_r_reg} +
      {{(RTW + 1 - 16) {mul_p[31]}}, mul_p[31:16]};
  wire [RTW-1:0] rate_sat = (rate_sum[RTW] != rate_sum[RTW-1]) ?
      {rate_sum[RTW], {(RTW - 1) {!rate_sum[RTW]}}} : rate_sum[RTW-1:0];

  reg [XW-1:0] f_acc_reg;
  reg [XW-1:0] f_step_reg;
  reg [XW-1:0] g_acc_reg;
  reg [RTW-1:0] r_new_reg;
  reg [XW-1:0] fp_new_reg;
  reg [SUM_HIGH_W-1:0] f_high_sum_reg;
  reg [SUM_HIGH_W-1:0] f_high_carry_reg;
  reg [SUM_LOW_W-FRAC:0] f_low_top_reg;
  reg [RTW-1:0] rate_out_reg;
  reg [FW-1:0] freq_out_reg;

  wire [RTW:0] out_rate_sum = {job_rate_reg[RTW-1], job_rate_reg} + {r_new_reg[RTW-1], r_new_reg};
  wire [RTW-1:0] out_rate_sat = (out_rate_sum[RTW] != out_rate_sum[RTW-1]) ?
      {out_rate_sum[RTW], {(RTW - 1) {!out_rate_sum[RTW]}}} : out_rate_sum[RTW-1:0];
  // Add the loop terms to the prediction in carry-save form, then propagate
  // the carries in two halves over ST_SUM and ST_FREQ
  wire [XW-1:0] f_csa_sum = f_acc_reg ^ fp_new_reg ^ g_acc_reg;
  wire [XW-2:0] f_csa_major = (f_acc_reg[XW-2:0] & fp_new_reg[XW-2:0]) |
      (f_acc_reg[XW-2:0] & g_acc_reg[XW-2:0]) | (fp_new_reg[XW-2:0] & g_acc_reg[XW-2:0]);
  wire [XW-1:0] f_csa_carry = {f_csa_major, 1'b0};
  // The fraction below the frequency word only carries into it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_LOW_W:0] f_low_sum = {1'b0, f_csa_sum[SUM_LOW_W-1:0]} +
      {1'b0, f_csa_carry[SUM_LOW_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SUM_HIGH_W-1:0] f_high_sum = f_high_sum_reg + f_high_carry_reg +
      {{(SUM_HIGH_W - 1) {1'b0}}, f_low_top_reg[SUM_LOW_W-FRAC]};

  always @(posedge clk) begin
    case (step_reg)
      ST_GET_L: f_acc_reg <= job_f_int_reg + prod_wide;
      ST_GET_G: g_acc_reg <= {job_doppler_reg, ROUND_HALF[FRAC-1:0]} + prod_wide;
      ST_GET_R: r_new_reg <= loop_step ? rate_sat : job_r_reg;
      ST_GET_I: begin
        if (loop_step) begin
          f_step_reg <= gain_step;
        end else if (acq_full_reg && acq_mode_reg) begin
          f_step_reg <= acq_step;
        end else begin
          f_step_reg <= {XW{1'b0}};
        end
      end
      ST_GET_P: begin
        f_acc_reg <= f_acc_reg + f_step_reg;
        fp_new_reg <= loop_step ? gain_step :
            (drop_prop_reg || acq_exit_reg) ? {XW{1'b0}} : job_f_prop_reg;
      end
      ST_SUM: begin
        f_high_sum_reg   <= f_csa_sum[XW-1:SUM_LOW_W];
        f_high_carry_reg <= f_csa_carry[XW-1:SUM_LOW_W];
        f_low_top_reg    <= f_low_sum[SUM_LOW_W:FRAC];
        rate_out_reg     <= out_rate_sat;
      end
      ST_FREQ:  freq_out_reg <= {f_high_sum, f_low_top_reg[SUM_LOW_W-FRAC-1:0]};
      default:  ;
    endcase
  end

  // Step through the job
  wire rsp_mine = rsp_valid && rsp_src == `LSBF_SRC_TRK;
  wire kill_now = !pick(tracked_now, job_beam_reg) || pick(restart_now, job_beam_reg);

  always @(posedge clk) begin
    if (clear) begin
      step_reg     <= ST_IDLE;
      job_beam_reg <= {BW{1'b0}};
      job_kill_reg <= 1'b0;
    end else if (load_done_reg && step_reg != ST_POST && step_reg != ST_WAIT) begin
      step_reg <= ST_IDLE;
    end else begin
      case (step_reg)
        ST_IDLE: begin
          if (job_start) begin
            step_reg     <= ST_SPAN;
            job_beam_reg <= pick_beam;
            job_kill_reg <= 1'b0;
          end
        end
        ST_STORE: begin
          if (job_kill_reg || kill_now) begin
            step_reg <= ST_IDLE;
          end else if (!load_pending) begin
            step_reg <= ST_POST;
          end
        end
        ST_POST: begin
          if (req_ready) begin
            step_reg <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (rsp_mine) begin
            step_reg <= ST_IDLE;
          end
        end
        default: begin
          step_reg <= step_reg + 1'b1;
          if (kill_now) begin
            job_kill_reg <= 1'b1;
          end
        end
      endcase
    end
  end

  // Copy the load's delta, which holds from the start of the load
  reg [TS_W-1:0] delta_reg;

  always @(posedge clk) begin
    delta_reg <= load_delta;
  end

  // Keep the time of the prediction, which a control-plane reset leaves in place
  // A load moves it in two halves like the loop times, and a prediction in
  // the cycle of the upper half replaces it whole.
  always @(posedge clk) begin
    if (!rst_n) begin
      t_geo_reg <= {TS_W{1'b0}};
      geo_carry_reg <= 1'b0;
      geo_high_reg <= 1'b0;
    end else if (geo_valid) begin
      t_geo_reg <= ts_now;
      geo_high_reg <= 1'b0;
    end else if (load_done_reg) begin
      {geo_carry_reg, t_geo_reg[HALF-1:0]} <= {1'b0, t_geo_reg[HALF-1:0]} +
          {1'b0, delta_reg[HALF-1:0]};
      geo_high_reg <= 1'b1;
    end else if (geo_high_reg) begin
      t_geo_reg[TS_W-1:HALF] <= t_geo_reg[TS_W-1:HALF] + delta_reg[TS_W-1:HALF] +
          {{(HALF - 1) {1'b0}}, geo_carry_reg};
      geo_high_reg <= 1'b0;
    end
  end

  // Move the loop times by a load in two halves, the upper one a cycle later

  always @(posedge clk) begin
    if (clear) begin
      rebase_high_reg <= {N_BEAM{1'b0}};
    end else begin
      rebase_high_reg <= load_done_reg ? (tracked_now & ~restart_now) : {N_BEAM{1'b0}};
    end
  end

  // Store the loop state, restarts first
  wire store = step_reg == ST_STORE && !job_kill_reg && !kill_now && !load_done_reg;

  always @(posedge clk) begin
    if (clear) begin
      mode_reg    <= {(`LSBF_TRK_MODE_W * N_BEAM) {1'b0}};
      f_int_reg   <= {(XW * N_BEAM) {1'b0}};
      f_prop_reg  <= {(XW * N_BEAM) {1'b0}};
      r_loop_reg  <= {(RTW * N_BEAM) {1'b0}};
      t_int_reg   <= {(TS_W * N_BEAM) {1'b0}};
      acq_sum_reg <= {(AW * N_BEAM) {1'b0}};
      acq_n_reg   <= {(NW * N_BEAM) {1'b0}};
    end else begin
      for (b = 0; b < N_BEAM; b = b + 1) begin
        if (!tracked_now[b]) begin
          mode_reg[b*2+:2] <= `LSBF_TRK_MODE_OFF;
        end else if (restart_now[b]) begin
          mode_reg[b*2+:2] <= `LSBF_TRK_MODE_ACQ;
          f_int_reg[b*XW+:XW] <= {XW{1'b0}};
          f_prop_reg[b*XW+:XW] <= {XW{1'b0}};
          r_loop_reg[b*RTW+:RTW] <= {RTW{1'b0}};
          t_int_reg[b*TS_W+:TS_W] <= ts_now;
          acq_sum_reg[b*AW+:AW] <= {AW{1'b0}};
          acq_n_reg[b*NW+:NW] <= {NW{1'b0}};
        end else if (load_done_reg) begin
          {rebase_carry_reg[b], t_int_reg[b*TS_W+:HALF]} <=
              {1'b0, t_int_reg[b*TS_W+:HALF]} + {1'b0, delta_reg[HALF-1:0]};
        end else if (rebase_high_reg[b]) begin
          t_int_reg[b*TS_W+HALF+:HALF] <= t_int_reg[b*TS_W+HALF+:HALF] +
              delta_reg[TS_W-1:HALF] + {{(HALF - 1) {1'b0}}, rebase_carry_reg[b]};
        end else if (store && job_beam_reg == b[BW-1:0]) begin
          f_int_reg[b*XW+:XW] <= f_acc_reg;
          f_prop_reg[b*XW+:XW] <= fp_new_reg;
          r_loop_reg[b*RTW+:RTW] <= r_new_reg;
          t_int_reg[b*TS_W+:TS_W] <= job_ts_reg;
          if (use_acq_reg) begin
            acq_sum_reg[b*AW+:AW] <= acq_full_reg ? {AW{1'b0}} : acq_sum_new_reg;
            acq_n_reg[b*NW+:NW]   <= acq_full_reg ? {NW{1'b0}} : acq_n_new_reg;
            if (acq_full_reg && acq_mode_reg && acq_lock_reg) begin
              mode_reg[b*2+:2] <= `LSBF_TRK_MODE_TRACK;
            end
            if (acq_exit_reg) begin
              mode_reg[b*2+:2] <= `LSBF_TRK_MODE_ACQ;
            end
          end
        end
      end
    end
  end

  assign req_valid = step_reg == ST_POST;
  assign req_kind  = `LSBF_KIND_NCO;
  assign req_beam  = job_beam_reg;
  assign req_imm   = 1'b0;
  assign req_epoch = job_epoch_reg;
  assign req_ts    = job_ts_reg;
  assign req_arg0  = freq_out_reg;
  assign req_arg1  = rate_out_reg;
  assign trk_mode  = mode_reg;

endmodule
