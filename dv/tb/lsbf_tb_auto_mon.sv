// Landshut-BF automatic-mode monitors

`include "lsbf_defs.vh"

// Each monitor is bound into one unit and logs that unit's boundary signals. They sample at the
// rising edge, when the logger has published the number of the cycle that ends there.

// Open a log file of the test's folder
function automatic int lsbf_tb_open_log(string name);
  string dir;
  int fd;
  if (!$value$plusargs("LOGDIR=%s", dir)) return 0;
  fd = $fopen({dir, "/", name}, "w");
  if (fd == 0) $fatal(1, "log: cannot open %s/%s", dir, name);
  return fd;
endfunction

// Insertions taken by the sequencer and their outcomes
module lsbf_tb_seq_mon #(
    parameter int N_BEAM = 4
) (
    input logic          clk,
    input logic [   2:0] req_valid,
    input logic [   2:0] req_ready,
    input logic [   5:0] req_kind,
    input logic [   5:0] req_beam,
    input logic [   2:0] req_imm,
    input logic [ 191:0] req_ts,
    input logic [  95:0] req_arg0,
    input logic [  95:0] req_arg1,
    input logic          rsp_valid,
    input logic [   1:0] rsp_src,
    input logic          rsp_refused,
    input logic [   2:0] rsp_reason,
    input logic [  63:0] rsp_ts
);
  int fd = 0;

  initial fd = lsbf_tb_open_log("cmd.txt");
  final if (fd != 0) $fclose(fd);

  always @(posedge clk) begin
    if (fd != 0 && tb_lsbf.u_log.obs_started) begin
      for (int s = 0; s < 3; s++)
        if (req_valid[s] === 1'b1 && req_ready[s] === 1'b1)
          $fdisplay(fd, "%0h Q %0d %0h %0h %0h %016h %08h %08h", tb_lsbf.u_log.obs_cyc, s,
                    req_kind[2*s+:2], req_beam[2*s+:2], req_imm[s], req_ts[64*s+:64],
                    req_arg0[32*s+:32], req_arg1[32*s+:32]);
      if (rsp_valid === 1'b1)
        $fdisplay(fd, "%0h P %0d %0h %0h %016h", tb_lsbf.u_log.obs_cyc, rsp_src, rsp_refused,
                  rsp_reason, rsp_ts);
    end
  end
endmodule

// Coefficients, shifts and ready marks that the generator writes
module lsbf_tb_gen_mon #(
    parameter int N_ELEM = 16,
    parameter int N_BEAM = 4
) (
    input logic                        clk,
    input logic                        sol_valid,
    input logic [                 1:0] sol_beam,
    input logic                        sol_fallback,
    input logic                        sol_weak,
    input logic [        8*N_BEAM-1:0] h_exp,
    input logic [       48*N_BEAM-1:0] e_ref,
    input logic [       48*N_BEAM-1:0] snap_energy,
    input logic [48*N_BEAM*N_ELEM-1:0] w_flat,
    input logic [48*N_BEAM*N_ELEM-1:0] h_flat,
    input logic [       32*N_BEAM-1:0] theta_ref,
    input logic [       16*N_BEAM-1:0] phi_meas1,
    input logic [       16*N_BEAM-1:0] dir_u,
    input logic [       16*N_BEAM-1:0] dir_v,
    input logic [       16*N_BEAM-1:0] carrier,
    input logic [          N_BEAM-1:0] steer,
    input logic [          N_BEAM-1:0] resteer_req,
    input logic              gen_wr_en,
    input logic [       1:0] gen_wr_beam,
    input logic [       4:0] gen_wr_elem,
    input logic [       2:0] gen_wr_tap,
    input logic [      35:0] gen_wr_data,
    input logic [       1:0] gen_wr_field,
    input logic [N_BEAM-1:0] gen_ready,
    input logic [N_BEAM-1:0] gen_busy
);
  int fd = 0;
  logic [N_BEAM-1:0] busy_seen = '0;
  logic [48*N_BEAM-1:0] dir_seen = '0;
  logic [N_BEAM-1:0] steer_seen = '0;
  logic [4:0] shift_seen = '0;

  initial fd = lsbf_tb_open_log("gen.txt");
  final if (fd != 0) $fclose(fd);

  always @(posedge clk) begin
    string line;
    if (fd != 0 && tb_lsbf.u_log.obs_started) begin
      // Log the shift with the gain that follows it, the last write of a run
      if (gen_wr_en === 1'b1 && gen_wr_field == `LSBF_FIELD_COEF)
        $fdisplay(fd, "%0h C %0h %0h %0h %09h", tb_lsbf.u_log.obs_cyc, gen_wr_beam, gen_wr_elem,
                  gen_wr_tap, gen_wr_data);
      if (gen_wr_en === 1'b1 && gen_wr_field == `LSBF_FIELD_SHIFT) shift_seen = gen_wr_data[4:0];
      if (gen_wr_en === 1'b1 && gen_wr_field == `LSBF_FIELD_TXG)
        $fdisplay(fd, "%0h S %0h %02h %04h", tb_lsbf.u_log.obs_cyc, gen_wr_beam, shift_seen,
                  gen_wr_data[12:0]);
      if (gen_ready !== '0) $fdisplay(fd, "%0h R %0h", tb_lsbf.u_log.obs_cyc, gen_ready);
      // Log a result's weights and channel vector, re-steer requests and direction changes
      if (sol_valid === 1'b1 && int'(sol_beam) < N_BEAM) begin
        line = $sformatf("%0h W %0h %0h %08h %04h", tb_lsbf.u_log.obs_cyc, sol_beam, sol_fallback,
                         theta_ref[32*sol_beam+:32], phi_meas1[16*sol_beam+:16]);
        for (int e = 0; e < N_ELEM; e++)
          line = {line, $sformatf(" %012h", w_flat[48*(sol_beam*N_ELEM+e)+:48])};
        for (int e = 0; e < N_ELEM; e++)
          line = {line, $sformatf(" %012h", h_flat[48*(sol_beam*N_ELEM+e)+:48])};
        $fdisplay(fd, "%s", line);
        $fdisplay(fd, "%0h F %0h %0h %02h %012h %012h", tb_lsbf.u_log.obs_cyc, sol_beam, sol_weak,
                  h_exp[8*sol_beam+:8], e_ref[48*sol_beam+:48], snap_energy[48*sol_beam+:48]);
      end
      if (resteer_req !== '0) $fdisplay(fd, "%0h T %0h", tb_lsbf.u_log.obs_cyc, resteer_req);
      for (int b = 0; b < N_BEAM; b++)
        if ({dir_u[16*b+:16], dir_v[16*b+:16], carrier[16*b+:16]} !== dir_seen[48*b+:48] ||
            steer[b] !== steer_seen[b]) begin
          $fdisplay(fd, "%0h U %0h %04h %04h %04h %0h", tb_lsbf.u_log.obs_cyc, b, dir_u[16*b+:16],
                    dir_v[16*b+:16], carrier[16*b+:16], steer[b]);
          dir_seen[48*b+:48] = {dir_u[16*b+:16], dir_v[16*b+:16], carrier[16*b+:16]};
          steer_seen[b] = steer[b];
        end
      if (gen_busy !== busy_seen) begin
        $fdisplay(fd, "%0h B %0h", tb_lsbf.u_log.obs_cyc, gen_busy);
        busy_seen = gen_busy;
      end
    end
  end
endmodule

// Shadow discards of the scheduler
module lsbf_tb_discard_mon #(
    parameter int N_BEAM = 4
) (
    input logic              clk,
    input logic [N_BEAM-1:0] ho_discard
);
  int fd = 0;

  initial fd = lsbf_tb_open_log("discard.txt");
  final if (fd != 0) $fclose(fd);

  always @(posedge clk)
    if (fd != 0 && tb_lsbf.u_log.obs_started && ho_discard !== '0)
      $fdisplay(fd, "%0h D %0h", tb_lsbf.u_log.obs_cyc, ho_discard);
endmodule

// The tracker's inputs: masts, measurements and predictions
module lsbf_tb_trk_mon #(
    parameter int N_BEAM = 4
) (
    input logic                 clk,
    input logic                 ctrl_auto,
    input logic                 meas_valid,
    input logic [          1:0] meas_beam,
    input logic [16*N_BEAM-1:0] phi_meas1,
    input logic [32*N_BEAM-1:0] resid_freq,
    input logic [   N_BEAM-1:0] peak_detect,
    input logic                 geo_valid,
    input logic [32*N_BEAM-1:0] geo_doppler,
    input logic [32*N_BEAM-1:0] geo_rate,
    input logic [ 8*N_BEAM-1:0] beam_mast,
    input logic [   N_BEAM-1:0] beam_mast_valid
);
  int fd = 0;
  logic [8*N_BEAM-1:0] mast_seen = '0;
  logic [N_BEAM-1:0] valid_seen = '0;
  logic auto_seen = 1'b0;

  initial fd = lsbf_tb_open_log("trk.txt");
  final if (fd != 0) $fclose(fd);

  always @(posedge clk) begin
    string line;
    int b;
    if (fd != 0 && tb_lsbf.u_log.obs_started) begin
      // Log the masts whenever one of them changes
      if (beam_mast !== mast_seen || beam_mast_valid !== valid_seen || ctrl_auto !== auto_seen) begin
        line = $sformatf("%0h M %0h %0h", tb_lsbf.u_log.obs_cyc, ctrl_auto, beam_mast_valid);
        for (b = 0; b < N_BEAM; b++) line = {line, $sformatf(" %02h", beam_mast[8*b+:8])};
        $fdisplay(fd, "%s", line);
        mast_seen  = beam_mast;
        valid_seen = beam_mast_valid;
        auto_seen  = ctrl_auto;
      end
      if (meas_valid === 1'b1) begin
        b = int'(meas_beam);
        if (b < N_BEAM)
          $fdisplay(fd, "%0h V %0h %0h %04h %08h", tb_lsbf.u_log.obs_cyc, meas_beam,
                    peak_detect[b], phi_meas1[16*b+:16], resid_freq[32*b+:32]);
      end
      if (geo_valid === 1'b1) begin
        line = $sformatf("%0h G", tb_lsbf.u_log.obs_cyc);
        for (b = 0; b < N_BEAM; b++)
          line = {line, $sformatf(" %08h %08h", geo_doppler[32*b+:32], geo_rate[32*b+:32])};
        $fdisplay(fd, "%s", line);
      end
    end
  end
endmodule

// The scheduler's events and predictions, and the correlator's windows and events
module lsbf_tb_ho_mon #(
    parameter int N_BEAM = 4
) (
    input logic                 clk,
    input logic                 geo_valid,
    input logic [         31:0] geo_vel,
    input logic [ 2*N_BEAM-1:0] geo_slot,
    input logic [16*N_BEAM-1:0] geo_u,
    input logic [32*N_BEAM-1:0] geo_range,
    input logic [32*N_BEAM-1:0] geo_delay,
    input logic                 ev_ho_defer,
    input logic                 ev_defer_alarm,
    input logic                 ev_vel_alarm,
    input logic                 ev_ho_train_skip,
    input logic                 ev_ho_slot_conflict,
    input logic                 treq_valid,
    input logic                 treq_ready,
    input logic [          1:0] treq_beam,
    input logic [         63:0] treq_start,
    input logic [          1:0] treq_slot,
    input logic                 treq_lag_set,
    input logic [          3:0] treq_lag,
    input logic                 res_valid,
    input logic [          1:0] res_beam,
    input logic                 ev_train_skip,
    input logic                 ev_slot_conflict
);
  int fd = 0;

  initial fd = lsbf_tb_open_log("ho.txt");
  final if (fd != 0) $fclose(fd);

  always @(posedge clk) begin
    string line;
    logic [6:0] events;
    if (fd != 0 && tb_lsbf.u_log.obs_started) begin
      // Log every prediction the scheduler reads
      if (geo_valid === 1'b1) begin
        line = $sformatf("%0h A %08h", tb_lsbf.u_log.obs_cyc, geo_vel);
        for (int b = 0; b < N_BEAM; b++)
          line = {line, $sformatf(" %0h %04h %08h %08h", geo_slot[2*b+:2], geo_u[16*b+:16],
                                  geo_range[32*b+:32], geo_delay[32*b+:32])};
        $fdisplay(fd, "%s", line);
      end

      // Log the events of both units, the scheduler's first
      events = {ev_slot_conflict, ev_train_skip, ev_ho_slot_conflict, ev_ho_train_skip,
                ev_vel_alarm, ev_defer_alarm, ev_ho_defer};
      if (events !== '0)
        $fdisplay(fd, "%0h E %0h %0h %0h %0h %0h %0h %0h", tb_lsbf.u_log.obs_cyc, events[0],
                  events[1], events[2], events[3], events[4], events[5], events[6]);

      // Log the windows the correlator takes and its first-sequence results
      if (treq_valid === 1'b1 && treq_ready === 1'b1)
        $fdisplay(fd, "%0h Y %0h %016h %0h %0h %0h", tb_lsbf.u_log.obs_cyc, treq_beam, treq_start,
                  treq_slot, treq_lag_set, treq_lag);
      if (res_valid === 1'b1) $fdisplay(fd, "%0h Z %0h", tb_lsbf.u_log.obs_cyc, res_beam);
    end
  end
endmodule

bind lsbf_sequencer lsbf_tb_seq_mon #(
    .N_BEAM(N_BEAM)
) u_seq_mon (
    .clk        (clk),
    .req_valid  (req_valid),
    .req_ready  (req_ready),
    .req_kind   (req_kind),
    .req_beam   (req_beam),
    .req_imm    (req_imm),
    .req_ts     (req_ts),
    .req_arg0   (req_arg0),
    .req_arg1   (req_arg1),
    .rsp_valid  (rsp_valid),
    .rsp_src    (rsp_src),
    .rsp_refused(rsp_refused),
    .rsp_reason (rsp_reason),
    .rsp_ts     (rsp_ts)
);

bind lsbf_coef_gen lsbf_tb_gen_mon #(
    .N_ELEM(N_ELEM),
    .N_BEAM(N_BEAM)
) u_gen_mon (
    .clk            (clk),
    .sol_valid      (sol_valid),
    .sol_beam       (sol_beam),
    .sol_fallback   (sol_fallback),
    .sol_weak       (lsbf_top.u_solver.sol_weak),
    .h_exp          (lsbf_top.u_correlator.h_exp),
    .e_ref          (lsbf_top.u_correlator.e_ref),
    .snap_energy    (lsbf_top.u_correlator.snap_energy),
    .w_flat         (lsbf_top.u_solver.w_all),
    .h_flat         (lsbf_top.u_correlator.h_lanes),
    .theta_ref      (theta_ref),
    .phi_meas1      (phi_meas1),
    .dir_u          (dir_u),
    .dir_v          (dir_v),
    .carrier        (carrier),
    .steer          (steer),
    .resteer_req    (resteer_req),
    .gen_wr_en      (gen_wr_en),
    .gen_wr_beam    (gen_wr_beam),
    .gen_wr_elem    (gen_wr_elem),
    .gen_wr_tap     (gen_wr_tap),
    .gen_wr_data    (gen_wr_data),
    .gen_wr_field   (gen_wr_field),
    .gen_ready      (gen_ready),
    .gen_busy       (gen_busy)
);

bind lsbf_beam_state lsbf_tb_discard_mon #(
    .N_BEAM(N_BEAM)
) u_discard_mon (
    .clk       (clk),
    .ho_discard(ho_discard)
);

bind lsbf_tracker lsbf_tb_trk_mon #(
    .N_BEAM(N_BEAM)
) u_trk_mon (
    .clk            (clk),
    .ctrl_auto      (ctrl_auto),
    .meas_valid     (meas_valid),
    .meas_beam      (meas_beam),
    .phi_meas1      (phi_meas1),
    .resid_freq     (resid_freq),
    .peak_detect    (peak_detect),
    .geo_valid      (geo_valid),
    .geo_doppler    (geo_doppler),
    .geo_rate       (geo_rate),
    .beam_mast      (beam_mast),
    .beam_mast_valid(beam_mast_valid)
);

bind lsbf_handover lsbf_tb_ho_mon #(
    .N_BEAM(N_BEAM)
) u_ho_mon (
    .clk                (clk),
    .geo_valid          (geo_valid),
    .geo_vel            (geo_vel),
    .geo_slot           (geo_slot),
    .geo_u              (geo_u),
    .geo_range          (geo_range),
    .geo_delay          (geo_delay),
    .ev_ho_defer        (ev_ho_defer),
    .ev_defer_alarm     (ev_defer_alarm),
    .ev_vel_alarm       (ev_vel_alarm),
    .ev_ho_train_skip   (ev_ho_train_skip),
    .ev_ho_slot_conflict(ev_ho_slot_conflict),
    .treq_valid         (lsbf_top.u_correlator.treq_valid),
    .treq_ready         (lsbf_top.u_correlator.treq_ready),
    .treq_beam          (lsbf_top.u_correlator.treq_beam),
    .treq_start         (lsbf_top.u_correlator.treq_start),
    .treq_slot          (lsbf_top.u_correlator.treq_slot),
    .treq_lag_set       (lsbf_top.u_correlator.treq_lag_set),
    .treq_lag           (lsbf_top.u_correlator.treq_lag),
    .res_valid          (lsbf_top.u_correlator.res_valid),
    .res_beam           (lsbf_top.u_correlator.res_beam),
    .ev_train_skip      (lsbf_top.u_correlator.ev_train_skip),
    .ev_slot_conflict   (lsbf_top.u_correlator.ev_slot_conflict)
);
