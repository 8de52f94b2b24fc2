// Landshut-BF adaptive loop tests

// Global registers of the adaptive loop
localparam logic [15:0] ADP_REG_TRAIN_SPACING = 16'h0098;
localparam logic [15:0] ADP_REG_LOAD = 16'h009C;
localparam logic [15:0] ADP_REG_Q_THRESH = 16'h00A0;
localparam logic [15:0] ADP_REG_PEAK_THRESH = 16'h00A4;
localparam logic [15:0] ADP_REG_TX_LEVEL = 16'h00A8;
localparam logic [15:0] ADP_REG_FS_REF = 16'h00AC;
localparam logic [15:0] ADP_GLB_FIRST = 16'h0098;
localparam logic [15:0] ADP_GLB_LAST = 16'h00BC;

// Per-beam and per-element registers
localparam logic [15:0] ADP_TRAIN_OFFSET = 16'h1C;
localparam logic [15:0] ADP_TRAIN_CFG = 16'h20;
localparam logic [15:0] ADP_DIR = 16'h24;
localparam logic [15:0] ADP_CARRIER = 16'h28;
localparam logic [15:0] ADP_TRAIN_CTRL = 16'h2C;
localparam logic [15:0] ADP_TRAIN_STAT = 16'h30;
localparam logic [15:0] ADP_RESID_FREQ = 16'h34;
localparam logic [15:0] ADP_PHI_MEAS = 16'h38;
localparam logic [15:0] ADP_THETA_REF = 16'h3C;
localparam logic [15:0] ADP_POS = 16'h24;

// Windows
localparam logic [15:0] ADP_SLOT_WINDOW = 16'h2000;
localparam logic [15:0] ADP_H_WINDOW = 16'h3000;
localparam logic [15:0] ADP_W_WINDOW = 16'h3400;
localparam logic [15:0] ADP_SNAP_WINDOW = 16'h8000;

// Fields and reset values
localparam logic [31:0] ADP_TRAIN_CFG_MASK = 32'h03FF_F1FF;
localparam logic [31:0] ADP_TRAIN_CFG_RESET = 32'h0004_0100;
localparam logic [31:0] ADP_TRAIN_CFG_EN = 32'h0100_0000;
localparam logic [31:0] ADP_TRAIN_CFG_STEER = 32'h0200_0000;
localparam logic [31:0] ADP_STAT_BUSY = 32'h0000_0800;
localparam int ADP_IRQ_TRAIN_SKIP = 8;
localparam int ADP_IRQ_SLOT_CONFLICT = 9;
localparam int ADP_IRQ_WEAK = 10;
localparam int ADP_IRQ_FALLBACK = 11;
localparam int ADP_IRQ_WEIGHTS_READY = 17;

// Training plan
localparam int ADP_LEN = 256;
localparam int ADP_STRIDE = 4;
localparam int ADP_SPACING = 1000;
localparam int ADP_LAG_MID = 8;
localparam int ADP_MAST_OFFSET = 40;
localparam real ADP_DELAY_SAMPLES = 2.3;
localparam int ADP_D0 = (N_TAP - 1) / 2;
localparam int ADP_BUDGET = 12800;
localparam int ADP_SOLVE_TIMEOUT = 60000;
localparam real ADP_FS = 400.0e6;
localparam real ADP_F_REF = 28.0e9;
localparam real ADP_PI = 3.14159265358979323846;
localparam real ADP_LEVEL_DBFS = -18.0;

// Window bookkeeping of the running test
longint adp_t0[N_BEAM];
int adp_slot[N_BEAM];
// Set once the generator has run for a beam, which gives the correlator the beam's own taps
bit adp_steered[N_BEAM];

// Register addresses

function automatic logic [15:0] adp_beam(int beam, logic [15:0] offset);
  return 16'h0100 + 16'(64 * beam) + offset;
endfunction

function automatic logic [15:0] adp_elem(int elem, logic [15:0] offset);
  return 16'h0800 + 16'(64 * elem) + offset;
endfunction

function automatic logic [15:0] adp_slot_addr(int slot, int k);
  return ADP_SLOT_WINDOW + 16'(1024 * slot + 4 * k);
endfunction

function automatic logic [15:0] adp_h_addr(int beam, int elem, int part);
  return ADP_H_WINDOW + 16'(256 * beam + 8 * elem + 4 * part);
endfunction

function automatic logic [15:0] adp_w_addr(int beam, int elem, int part);
  return ADP_W_WINDOW + 16'(256 * beam + 8 * elem + 4 * part);
endfunction

function automatic logic [15:0] adp_snap_addr(int beam, int row, int elem);
  return ADP_SNAP_WINDOW + 16'(8192 * beam + 128 * row + 4 * elem);
endfunction

function automatic logic [15:0] adp_coef_addr(int bank, int beam, int elem, int tap, int part);
  return 16'h4000 + 16'(8192 * bank + 2048 * beam + 64 * elem + 8 * tap + 4 * part);
endfunction

function automatic logic [31:0] adp_train_cfg(int lag, bit enable, bit steer);
  return 32'(ADP_LEN) | (32'(lag) << 12) | (32'(ADP_STRIDE) << 16) |
      (enable ? ADP_TRAIN_CFG_EN : 32'd0) | (steer ? ADP_TRAIN_CFG_STEER : 32'd0);
endfunction

function automatic logic [15:0] adp_q14(real value);
  return 16'($rtoi($floor(value * 16384.0 + 0.5)));
endfunction

// Window start after the boundary that puts the mast's peak at the middle lag
function automatic logic [31:0] adp_offset();
  return 32'(ADP_MAST_OFFSET + $rtoi(ADP_DELAY_SAMPLES + 0.5) + ADP_D0 - ADP_LAG_MID);
endfunction

// Reference level that keeps noise and interferers below full scale
function automatic real adp_level(real snr_db, real total_inr_db);
  real level = -15.0 - (total_inr_db - snr_db);
  return (level > -18.0) ? -18.0 : level;
endfunction

// Element position on a centred half-wavelength line
function automatic real adp_x(int elem);
  return 0.5 * (real'(elem) - real'(N_ELEM - 1) / 2.0);
endfunction

// Array set-up

// Place the elements on the line in the array model and in POS
task automatic adp_positions();
  for (int e = 0; e < N_ELEM; e++) begin
    elem_position(e, adp_x(e), 0.0);
    reg_write(adp_elem(e, ADP_POS), {16'd0, 16'($rtoi($floor(adp_x(e) * 4096.0 + 0.5)))});
  end
endtask

// Load a mast's training sequence into a slot
task automatic adp_slot_load(input int slot, input int mast);
  for (int k = 0; k < ADP_LEN; k++) reg_write(adp_slot_addr(slot, k), mast_train_word(mast, k));
endtask

// Beam settings for manual training on a slot towards direction u
task automatic adp_beam_setup(input int beam, input int slot, input real u, input bit enable);
  logic [31:0] cfg;
  reg_read(adp_beam(beam, 16'h0C), cfg);
  cfg[5:4] = 2'(slot);
  reg_write(adp_beam(beam, 16'h0C), cfg);
  reg_write(adp_beam(beam, ADP_TRAIN_OFFSET), adp_offset());
  reg_write(adp_beam(beam, ADP_DIR), {16'd0, adp_q14(u)});
  reg_write(adp_beam(beam, ADP_TRAIN_CFG), adp_train_cfg(ADP_LAG_MID, enable, 0));
  adp_slot[beam] = slot;
endtask

// Master bank of a beam, read from SHADOW_STATE
task automatic adp_master(input int beam, output int bank);
  logic [31:0] state;
  reg_read(CTL_REG_SHADOW_STATE, state);
  bank = int'(state[16+beam]);
endtask

task automatic adp_shadow_state(input int beam, output int state);
  logic [31:0] word;
  reg_read(CTL_REG_SHADOW_STATE, word);
  state = int'(word[2*beam+:2]);
endtask

// Swap now, as soon as the command allows, and wait out the guard
task automatic adp_swap_now(input logic [31:0] mask);
  logic [1:0] resp;
  push_command(KIND_SWAP, 0, 1, 64'd0, mask, 32'd0, resp);
  if (resp !== RESP_OKAY) $error("[%0d] adapt: immediate swap of %0h refused", cyc_now(), mask);
  wait_cycles(D_MIN + GUARD_LEN + 8);
endtask

// Write a steering bank towards u at the centre tap of a beam's free shadow and swap it in
task automatic adp_steering_bank(input int beam, input real u, input int amplitude,
                                 input int shift);
  adp_shadow_bank(beam, u, amplitude, shift);
  adp_swap_now(32'd1 << beam);
endtask

// Write the steering bank into a beam's free shadow and mark it ready
task automatic adp_shadow_bank(input int beam, input real u, input int amplitude, input int shift);
  int  bank;
  real phase;
  adp_master(beam, bank);
  bank = 1 - bank;
  for (int e = 0; e < N_ELEM; e++) begin
    for (int k = 0; k < N_TAP; k++) begin
      phase = -2.0 * ADP_PI * adp_x(e) * u;
      reg_write(adp_coef_addr(bank, beam, e, k, 0), (k == ADP_D0) ? {14'd0, 18'($rtoi(
                amplitude * $cos(phase)))} : 32'd0);
      reg_write(adp_coef_addr(bank, beam, e, k, 1), (k == ADP_D0) ? {14'd0, 18'($rtoi(
                amplitude * $sin(phase)))} : 32'd0);
    end
  end
  reg_write(adp_beam(beam, bank ? 16'h14 : 16'h10), 32'(shift));
  reg_write(CTL_REG_SHADOW_CTRL, 32'd1 << beam);
endtask

// Frame pulse a few cycles ahead, with the masts sending on it; returns the boundary
task automatic adp_frame(output longint boundary);
  adp_frame_at(cyc_now() + 4, boundary);
endtask

// Frame pulse in a given cycle
task automatic adp_frame_at(input longint unsigned pulse, output longint boundary);
  mast_frames(longint'(pulse), 0, ADP_SPACING);
  while (cyc_now() < pulse) @(posedge clk);
  boundary = longint'(ts_now_model());
  pulse_frame_sync();
endtask

// Record the window each enabled beam gets from a boundary, for the checker
task automatic adp_declare(input logic [31:0] mask, input longint boundary);
  logic [31:0] offset;
  for (int b = 0; b < N_BEAM; b++) begin
    if (!mask[b]) continue;
    reg_read(adp_beam(b, ADP_TRAIN_OFFSET), offset);
    adp_t0[b] = boundary + longint'(offset);
    measure(
        $sformatf(
        "ADAPT_WINDOW %0d %0d %0d %s", b, adp_t0[b], adp_slot[b], adp_steered[b] ? "dir" : "zero"));
  end
endtask

// Poll SHADOW_STATE stop_at every beam of the mask is ready; returns the sampled cycle
task automatic adp_wait_ready(input logic [31:0] mask, input int timeout, output longint ready);
  logic [31:0] word;
  bit all;
  longint unsigned limit;
  limit = cyc_now() + timeout;
  ready = -1;
  while (cyc_now() < limit) begin
    reg_read(CTL_REG_SHADOW_STATE, word);
    all = 1;
    for (int b = 0; b < N_BEAM; b++) if (mask[b] && word[2*b+:2] != 2'd1) all = 0;
    if (all) begin
      ready = longint'(r_last_cyc) - 3;
      for (int b = 0; b < N_BEAM; b++) if (mask[b]) adp_steered[b] = 1;
      return;
    end
  end
  $error("[%0d] adapt: shadows %0h not ready within %0d cycles (SHADOW_STATE %08h)", cyc_now(),
         mask, timeout, word);
endtask

// Read a beam's results and its generated shadow, so the checker can judge them
task automatic adp_read_results(input int beam, input bit all_rows);
  adp_read_corr(beam, all_rows);
  adp_read_solved(beam);
endtask

// Results of the correlator: phases, channel vector and snapshots
task automatic adp_read_corr(input int beam, input bit all_rows);
  logic [31:0] data;
  reg_read(adp_beam(beam, ADP_TRAIN_STAT), data);
  $display("[%0d] adapt: beam %0d TRAIN_STAT %08h", cyc_now(), beam, data);
  reg_read(adp_beam(beam, ADP_PHI_MEAS), data);
  reg_read(adp_beam(beam, ADP_THETA_REF), data);
  reg_read(adp_beam(beam, ADP_RESID_FREQ), data);
  for (int e = 0; e < N_ELEM; e++)
    for (int part = 0; part < 2; part++) reg_read(adp_h_addr(beam, e, part), data);
  for (int n = 0; n < 64; n++) begin
    if (!all_rows && n % 21 != 0) continue;
    for (int e = 0; e < N_ELEM; e++) reg_read(adp_snap_addr(beam, n, e), data);
  end
endtask

// Results of the solver and the generator: weights, shadow bank and its SHIFT
task automatic adp_read_solved(input int beam);
  logic [31:0] data;
  int bank;
  reg_read(adp_beam(beam, ADP_TRAIN_STAT), data);
  $display("[%0d] adapt: beam %0d TRAIN_STAT %08h after the solve", cyc_now(), beam, data);
  for (int e = 0; e < N_ELEM; e++)
    for (int part = 0; part < 2; part++) reg_read(adp_w_addr(beam, e, part), data);
  adp_master(beam, bank);
  bank = 1 - bank;
  for (int e = 0; e < N_ELEM; e++)
    for (int k = 0; k < N_TAP; k++)
      for (int part = 0; part < 2; part++) reg_read(adp_coef_addr(bank, beam, e, k, part), data);
  reg_read(adp_beam(beam, bank ? 16'h14 : 16'h10), data);
  $display("[%0d] adapt: beam %0d shadow bank %0d SHIFT %08h", cyc_now(), beam, bank, data);
endtask

// Read the correlator's results once both sequences are measured, then wait for the shadows
// and read the rest
task automatic adp_collect(input logic [31:0] mask, input bit all_rows, output longint ready);
  longint last;
  last = 0;
  for (int b = 0; b < N_BEAM; b++)
    if (mask[b] && adp_t0[b] + ADP_SPACING + ADP_LEN + 100 > last)
      last = adp_t0[b] + ADP_SPACING + ADP_LEN + 100;
  while (longint'(ts_now_model()) < last) @(posedge clk);
  for (int b = 0; b < N_BEAM; b++) if (mask[b]) adp_read_corr(b, all_rows);
  adp_wait_ready(mask, ADP_SOLVE_TIMEOUT, ready);
  for (int b = 0; b < N_BEAM; b++) if (mask[b]) adp_read_solved(b);
endtask

// Common start: positions, one mast per beam, slots loaded, steering banks in. Sources added
// before the call stay in the scene.
task automatic adp_scene(input int n_beams, input real power_db[4], input real u[4],
                         input real snr_db, input real level_dbfs);
  elem_idle();
  adp_positions();
  reg_write(ADP_REG_TRAIN_SPACING, 32'(ADP_SPACING));
  for (int b = 0; b < n_beams; b++) begin
    mast_sequence(b, ADP_LEN, 8000.0);
    mast_static(b, u[b], 0.0, power_db[b], ADP_DELAY_SAMPLES / ADP_FS, 0.0, ADP_F_REF,
                ADP_MAST_OFFSET);
    adp_slot_load(b, b);
    adp_beam_setup(b, b, u[b], 1);
    adp_steering_bank(b, u[b], 4096, 16);
  end
  elem_plane_waves(level_dbfs, snr_db, 16);
  wait_cycles(200);
endtask

// Training to weights to a timed swap on every beam, with the time to the last ready shadow
task automatic adp_test_train();
  real power_db[4] = '{0.0, -3.0, -6.0, 2.0};
  real u[4] = '{-0.45, -0.1, 0.25, 0.6};
  longint boundary;
  longint ready;
  longint last_sample;
  logic [31:0] mask;
  logic [1:0] resp;
  logic [63:0] ts;

  mask = 32'((1 << N_BEAM) - 1);
  elem_plane_clear();
  adp_scene(N_BEAM, power_db, u, 20.0, ADP_LEVEL_DBFS);
  adp_frame(boundary);
  adp_declare(mask, boundary);

  // Last sample that the weights use: the channel vector's or the last snapshot's
  last_sample = 0;
  for (int b = 0; b < N_BEAM; b++) begin
    if (adp_t0[b] + ADP_LAG_MID + ADP_LEN - 1 > last_sample)
      last_sample = adp_t0[b] + ADP_LAG_MID + ADP_LEN - 1;
    if (adp_t0[b] + 63 * ADP_STRIDE > last_sample) last_sample = adp_t0[b] + 63 * ADP_STRIDE;
  end
  adp_wait_ready(mask, ADP_SOLVE_TIMEOUT, ready);
  $display("[%0d] adapt: %0d shadows ready %0d cycles after the last training sample", cyc_now(),
           N_BEAM, ready - last_sample);
  measure($sformatf("ADAPT_LATENCY %0d %0d", ready - last_sample, ADP_BUDGET));

  // Read back, then one timed swap of every beam
  for (int b = 0; b < N_BEAM; b++) adp_read_results(b, b == 0 && N_ELEM <= 16);
  ts = ts_now_model() + 400;
  push_command(KIND_SWAP, 0, 0, ts, mask, 32'd0, resp);
  if (resp !== RESP_OKAY) $error("[%0d] adapt: timed swap refused", cyc_now());
  while (ts_now_model() < ts + GUARD_LEN + 8) @(posedge clk);
  reg_expect(CTL_REG_SHADOW_STATE, 32'd0, 32'h0000_00FF);
  wait_cycles(2000);
endtask

// SINR of the adapted beam on m_beam against the float64 MVDR of its snapshots
task automatic adp_test_sinr(input int scene);
  real power_db[4] = '{0.0, 0.0, 0.0, 0.0};
  real u[4] = '{0.1, 0.0, 0.0, 0.0};
  real intf_u[3];
  real intf_db[3];
  real snr_db;
  real level;
  real total;
  int n_intf;
  longint boundary;
  longint ready;
  longint first;
  string sigfile;

  // Scenes: three 30 dB interferers at -5 dB, two interferers at 10 dB, one at 20 dB end-fire
  case (scene)
    0: begin
      snr_db  = -5.0;
      n_intf  = 3;
      intf_u  = '{-0.6, 0.45, 0.8};
      intf_db = '{30.0, 30.0, 30.0};
    end
    1: begin
      snr_db  = 10.0;
      n_intf  = 2;
      intf_u  = '{-0.3, 0.5, 0.0};
      intf_db = '{20.0, 25.0, 0.0};
    end
    default: begin
      snr_db = 20.0;
      n_intf = 1;
      u[0] = 0.98;
      intf_u = '{0.0, 0.0, 0.0};
      intf_db = '{30.0, 0.0, 0.0};
    end
  endcase
  total = 0.0;
  for (int k = 0; k < n_intf; k++) total += $pow(10.0, intf_db[k] / 10.0);
  level = adp_level(snr_db, 10.0 * $log10(total));

  // Interferers and the training mast, then taps for the look direction
  elem_idle();
  elem_plane_clear();
  for (int k = 0; k < n_intf; k++)
    elem_wave_source(intf_u[k], 0.0, intf_db[k] - snr_db, 0.0, 0.0, ADP_F_REF, 0);
  adp_scene(1, power_db, u, snr_db, level);
  reg_write(adp_beam(0, ADP_TRAIN_CTRL), 32'd1);
  adp_wait_ready(32'd1, 4000, ready);
  reg_write(CTL_REG_SHADOW_CTRL, 32'h100);

  // Train and swap
  adp_frame(boundary);
  adp_declare(32'd1, boundary);
  adp_collect(32'd1, 1, ready);
  adp_swap_now(32'd1);

  // Same scene with the mast's data in place of its training sequences
  mast_off(0);
  elem_plane_clear();
  for (int k = 0; k < n_intf; k++)
    elem_wave_source(intf_u[k], 0.0, intf_db[k] - snr_db, 0.0, 0.0, ADP_F_REF, 0);
  elem_wave_source(u[0], 0.0, 0.0, 0.0, 0.0, ADP_F_REF, 1);
  elem_plane_waves(level, snr_db, 16);
  first   = longint'(cyc_now()) + 100;
  sigfile = "sig_sinr.txt";
  u_array.sig_log({log_dir, "/", sigfile}, first - N_TAP, first + 4000);
  wait_cycles(4200);
  measure($sformatf("ADAPT_SINR 0 0 %0d 4000 %s", first, sigfile));
endtask

// Derotated output phase across an adaptive and a fallback swap
task automatic adp_test_phase();
  real power_db[4] = '{0.0, 0.0, 0.0, 0.0};
  real u[4] = '{0.3, 0.0, 0.0, 0.0};
  longint boundary;
  longint ready;
  logic [63:0] swap_ts[2];
  logic [1:0] resp;
  string sigfile;

  elem_idle();
  elem_plane_clear();
  elem_wave_source(u[0], 0.0, -3.0, 0.0, 0.0, ADP_F_REF, 1);
  adp_scene(1, power_db, u, 25.0, ADP_LEVEL_DBFS);

  // Start from the generator's own steering bank, so both sides of each swap carry the
  // fractional delays and the phase is compared at the same group delay
  reg_write(adp_beam(0, ADP_TRAIN_CTRL), 32'd1);
  measure($sformatf("ADAPT_RESTEER 0 %0d", b_last_cyc));
  adp_wait_ready(32'd1, 4000, ready);
  adp_read_solved(0);
  adp_swap_now(32'd1);

  for (int round = 0; round < 2; round++) begin
    // The second training is made weak, so it falls back to the steering vector
    reg_write(ADP_REG_Q_THRESH, round ? 32'h0000_FFFF : 32'h0000_1000);
    adp_frame(boundary);
    adp_declare(32'd1, boundary);
    adp_collect(32'd1, 0, ready);
    swap_ts[round] = ts_now_model() + 1500;
    sigfile = $sformatf("sig_phase%0d.txt", round);
    u_array.sig_log({log_dir, "/", sigfile}, longint'(swap_ts[round]) - 1300,
                    longint'(swap_ts[round]) + 1300);
    push_command(KIND_SWAP, 0, 0, swap_ts[round], 32'd1, 32'd0, resp);
    if (resp !== RESP_OKAY) $error("[%0d] adapt: swap %0d refused", cyc_now(), round);
    while (ts_now_model() < swap_ts[round] + 1400) @(posedge clk);
    measure($sformatf("ADAPT_PHASE 0 0 %0d 1200 %s %e", swap_ts[round], sigfile,
                      2.0 * u_array.noise_sigma * u_array.noise_sigma));
  end
endtask

// Channel vector against the model at several tracked lags
task automatic adp_test_hvec();
  real power_db[4] = '{0.0, 0.0, 0.0, 0.0};
  real u[4] = '{-0.2, 0.0, 0.0, 0.0};
  int lags[4] = '{0, 5, 11, 15};
  longint boundary;
  longint ready;

  elem_plane_clear();
  adp_scene(1, power_db, u, 15.0, ADP_LEVEL_DBFS);

  // No peak passes the detection test, so the tracked lag stays where it is written. A
  // control-plane reset after each window frees the beam without waiting for the solver.
  reg_write(ADP_REG_PEAK_THRESH, 32'h0000_00FF);
  foreach (lags[i]) begin
    reg_write(adp_beam(0, ADP_TRAIN_CFG), adp_train_cfg(lags[i], 1, 0));
    adp_frame(boundary);
    adp_declare(32'd1, boundary);
    while (longint'(ts_now_model()) < adp_t0[0] + ADP_SPACING + ADP_LEN + 100) @(posedge clk);
    adp_read_corr(0, i == 0);
    reg_write(CTL_REG_RESET, 32'd4);
    wait_cycles(RST_LEN + 4);
    adp_steered[0] = 0;
  end
endtask

// A window while the beam's result is in flight is skipped, and so is one already passed
task automatic adp_test_skip();
  real power_db[4] = '{0.0, 0.0, 0.0, 0.0};
  real u[4] = '{0.15, 0.0, 0.0, 0.0};
  longint boundary;
  longint ready;
  logic [31:0] stat;

  elem_plane_clear();
  adp_scene(1, power_db, u, 15.0, ADP_LEVEL_DBFS);
  reg_write(CTL_REG_INT_STAT, 32'h001F_FFFF);
  adp_frame(boundary);
  adp_declare(32'd1, boundary);
  wait_cycles(ADP_LEN + 100);
  reg_expect(adp_beam(0, ADP_TRAIN_STAT), ADP_STAT_BUSY, ADP_STAT_BUSY);

  // Second boundary while busy
  adp_frame(boundary);
  wait_cycles(60);
  reg_expect(CTL_REG_INT_STAT, 32'd1 << ADP_IRQ_TRAIN_SKIP, 32'd1 << ADP_IRQ_TRAIN_SKIP);
  reg_write(CTL_REG_INT_STAT, 32'd1 << ADP_IRQ_TRAIN_SKIP);
  adp_collect(32'd1, 0, ready);

  // Discard frees the beam, and the next window is taken
  reg_write(CTL_REG_SHADOW_CTRL, 32'h100);
  wait_cycles(8);
  reg_expect(adp_beam(0, ADP_TRAIN_STAT), 32'd0, ADP_STAT_BUSY);
  adp_frame(boundary);
  adp_declare(32'd1, boundary);
  wait_cycles(60);
  reg_expect(CTL_REG_INT_STAT, 32'd0, 32'd1 << ADP_IRQ_TRAIN_SKIP);
  adp_collect(32'd1, 0, ready);
  reg_write(CTL_REG_SHADOW_CTRL, 32'h100);

  // A window whose start has passed when its request is taken is dropped and skipped
  reg_write(adp_beam(0, ADP_TRAIN_OFFSET), 32'd0);
  adp_frame(boundary);
  wait_cycles(60);
  reg_expect(CTL_REG_INT_STAT, 32'd1 << ADP_IRQ_TRAIN_SKIP, 32'd1 << ADP_IRQ_TRAIN_SKIP);
  reg_read(adp_beam(0, ADP_TRAIN_STAT), stat);
  if (stat & ADP_STAT_BUSY) $error("[%0d] adapt: dropped window left BUSY set", cyc_now());
endtask

// Two beams on one slot: the later request is refused with SLOT_CONFLICT
task automatic adp_test_slot_conflict();
  real power_db[4] = '{0.0, 0.0, 0.0, 0.0};
  real u[4] = '{-0.3, 0.3, 0.0, 0.0};
  longint boundary;
  longint ready;
  longint unsigned limit;
  int state;

  elem_plane_clear();
  adp_scene(2, power_db, u, 15.0, ADP_LEVEL_DBFS);
  adp_beam_setup(1, 0, u[1], 1);
  reg_write(CTL_REG_INT_STAT, 32'h001F_FFFF);
  adp_frame(boundary);
  adp_declare(32'd1, boundary);
  wait_cycles(40);
  reg_expect(CTL_REG_INT_STAT, 32'd1 << ADP_IRQ_SLOT_CONFLICT, 32'd1 << ADP_IRQ_SLOT_CONFLICT);
  reg_expect(adp_beam(1, ADP_TRAIN_STAT), 32'd0, ADP_STAT_BUSY);
  adp_collect(32'd1, 0, ready);

  // The refused beam gets no result
  limit = cyc_now() + 2000;
  while (cyc_now() < limit) begin
    adp_shadow_state(1, state);
    if (state != 0) $error("[%0d] adapt: refused beam 1 shadow state %0d", cyc_now(), state);
    wait_cycles(200);
  end
endtask

// Control-plane reset in mid-training and in mid-solve, an access in the first cycle after
task automatic adp_test_rst_ctl();
  real power_db[4] = '{0.0, 0.0, 0.0, 0.0};
  real u[4] = '{0.05, 0.0, 0.0, 0.0};
  longint boundary;
  longint ready;
  longint unsigned start;
  logic [31:0] data;
  logic [1:0] wresp;
  logic [1:0] rresp;
  int state;
  int delays[2] = '{ADP_LEN / 2, 2000};

  elem_plane_clear();
  adp_scene(1, power_db, u, 15.0, ADP_LEVEL_DBFS);
  foreach (delays[i]) begin
    adp_frame(boundary);
    start = cyc_now() + longint'(ADP_MAST_OFFSET + delays[i]);
    ctl_wr_at(CTL_REG_RESET, 32'd4, start, "control-plane reset");
    ctl_wait_until(start + RST_LEN, "first cycle after the reset");
    axil_write_read_same_cycle(adp_beam(0, ADP_TRAIN_OFFSET), adp_offset(), 4'hF, wresp, adp_beam(
                               0, ADP_TRAIN_STAT), data, rresp);
    adp_steered[0] = 0;
    if (wresp !== RESP_OKAY || rresp !== RESP_OKAY || (data & ADP_STAT_BUSY) != 0)
      $error(
          "[%0d] adapt: first access after the reset: %0d %0d, TRAIN_STAT %08h",
          cyc_now(),
          wresp,
          rresp,
          data
      );

    // The aborted window reports nothing
    wait_cycles(12000);
    adp_shadow_state(0, state);
    if (state != 0) $error("[%0d] adapt: shadow %0d after an aborted training", cyc_now(), state);
  end

  // Training works again
  adp_frame(boundary);
  adp_declare(32'd1, boundary);
  adp_collect(32'd1, 0, ready);
endtask

// Register accesses that meet the datapath on the training slots and the snapshot RAM
task automatic adp_test_ram();
  real power_db[4] = '{0.0, 0.0, 0.0, 0.0};
  real u[4] = '{-0.05, 0.0, 0.0, 0.0};
  longint boundary;
  longint ready;
  longint unsigned start;
  longint unsigned stop_at;
  logic [31:0] data;
  int idle_lat;
  int worst;
  int lat;
  int written;

  elem_plane_clear();
  adp_scene(1, power_db, u, 15.0, ADP_LEVEL_DBFS);

  // Latency of a read of an idle slot
  start = cyc_now();
  reg_read(adp_slot_addr(0, 3), data);
  idle_lat = int'(longint'(r_last_cyc) - longint'(start));

  // Reads of the slot in use and writes to another slot all through the window
  adp_frame(boundary);
  adp_declare(32'd1, boundary);
  worst   = 0;
  stop_at = cyc_now() + ADP_SPACING + ADP_LEN + 200;
  for (int k = 0; cyc_now() < stop_at; k++) begin
    start = cyc_now();
    reg_read(adp_slot_addr(0, k % ADP_LEN), data);
    lat = int'(longint'(r_last_cyc) - longint'(start));
    if (lat > worst) worst = lat;
    reg_write(adp_slot_addr(2, k % ADP_LEN), 32'h1234_0000 | 32'(k));
    written = k + 1;
  end
  $display("[%0d] adapt: slot reads took up to %0d cycles, %0d when idle", cyc_now(), worst,
           idle_lat);
  if (worst > idle_lat + ADP_LEN + 4)
    $error(
        "[%0d] adapt: slot read took %0d cycles, over %0d", cyc_now(), worst, idle_lat + ADP_LEN + 4
    );

  // Snapshot reads while the solver runs
  worst   = 0;
  stop_at = cyc_now() + 6000;
  for (int k = 0; cyc_now() < stop_at; k++) begin
    start = cyc_now();
    reg_read(adp_snap_addr(0, k % 64, k % N_ELEM), data);
    lat = int'(longint'(r_last_cyc) - longint'(start));
    if (lat > worst) worst = lat;
  end
  $display("[%0d] adapt: snapshot reads during the solve took up to %0d cycles", cyc_now(), worst);
  adp_collect(32'd1, 0, ready);
  for (int k = 0; k < written && k < ADP_LEN; k += 7) reg_read(adp_slot_addr(2, k), data);
endtask

// Transmit gain of two beams trained on masts received 25 dB apart
task automatic adp_test_txgain();
  real power_db[4] = '{0.0, -25.0, 0.0, 0.0};
  real u[4] = '{-0.35, 0.4, 0.0, 0.0};
  longint boundary;
  longint ready;
  logic [31:0] shift[2];
  int bank;

  elem_plane_clear();
  adp_scene(2, power_db, u, 25.0, ADP_LEVEL_DBFS);
  adp_frame(boundary);
  adp_declare(32'd3, boundary);
  adp_collect(32'd3, 0, ready);
  for (int b = 0; b < 2; b++) begin
    adp_master(b, bank);
    reg_read(adp_beam(b, (1 - bank) ? 16'h14 : 16'h10), shift[b]);
  end
  $display("[%0d] adapt: TX_MANT, TX_SHIFT of the strong mast %0d, %0d, of the weak one %0d, %0d",
           cyc_now(), shift[0][23:16], shift[0][12:8], shift[1][23:16], shift[1][12:8]);
endtask

// Re-steer before any training: steering banks for several directions and carriers, swapped in
// and checked on the beam outputs
task automatic adp_test_resteer();
  real u[4] = '{0.35, -0.7, 0.98, 0.0};
  logic [31:0] carrier[4] = '{32'h4000, 32'h3B6E, 32'h4492, 32'h4000};
  logic [31:0] mask;
  longint ready;

  mask = 32'((1 << N_BEAM) - 1);
  elem_idle();
  elem_plane_clear();
  adp_positions();
  reg_write(ADP_REG_TX_LEVEL, 32'h0000_3000);
  for (int b = 0; b < N_BEAM; b++) begin
    reg_write(adp_beam(b, ADP_DIR), {16'd0, adp_q14(u[b])});
    reg_write(adp_beam(b, ADP_CARRIER), carrier[b]);
    reg_write(adp_beam(b, ADP_TRAIN_CTRL), 32'd1);
    measure($sformatf("ADAPT_RESTEER %0d %0d", b, b_last_cyc));
    adp_wait_ready(32'd1 << b, 4000, ready);
    adp_read_solved(b);
  end

  // Swap every beam in and look at waves from the beams' directions
  adp_swap_now(mask);
  for (int b = 0; b < N_BEAM; b++)
    elem_wave_source(u[b], 0.0, -6.0, 0.0, 0.0, ADP_F_REF * real'(carrier[b]) / 16384.0, 0);
  elem_plane_waves(ADP_LEVEL_DBFS, 30.0, 16);
  wait_cycles(3000);
endtask

// Training slots written and read back
task automatic adp_test_slots();
  logic [31:0] word;
  logic [ 3:0] strb;
  logic [ 1:0] resp;
  for (int s = 0; s < 4; s++)
    for (int k = 0; k < ADP_LEN; k += (s == 0) ? 1 : 7) reg_write(adp_slot_addr(s, k), $urandom());
  for (int s = 0; s < 4; s++)
    for (int k = 0; k < ADP_LEN; k += (s == 0) ? 1 : 7) reg_read(adp_slot_addr(s, k), word);

  // Byte strobes
  for (int k = 0; k < 32; k++) begin
    strb = 4'($urandom_range(1, 15));
    axil_write(adp_slot_addr(1, 7 * k), $urandom(), strb, resp);
    if (resp !== RESP_OKAY) $error("[%0d] adapt: slot write response %0d", cyc_now(), resp);
    reg_read(adp_slot_addr(1, 7 * k), word);
  end
endtask

// Every register of the adaptive loop: reset values, types, reserved bits and refusals
task automatic adp_test_regs();
  logic [31:0] data;
  logic [15:0] addr;

  // Reset values
  reg_expect(ADP_REG_TRAIN_SPACING, 32'd8000);
  reg_expect(ADP_REG_LOAD, 32'h0000_0010);
  reg_expect(ADP_REG_Q_THRESH, 32'h0000_1000);
  reg_expect(ADP_REG_PEAK_THRESH, 32'h0000_0040);
  reg_expect(ADP_REG_TX_LEVEL, 32'h0000_4000);
  reg_expect(ADP_REG_FS_REF, 32'h0003_A83B);
  for (int b = 0; b < N_BEAM; b++) begin
    reg_expect(adp_beam(b, ADP_TRAIN_OFFSET), 32'd0);
    reg_expect(adp_beam(b, ADP_TRAIN_CFG), ADP_TRAIN_CFG_RESET);
    reg_expect(adp_beam(b, ADP_DIR), 32'd0);
    reg_expect(adp_beam(b, ADP_CARRIER), 32'h0000_4000);
    for (logic [15:0] o = ADP_TRAIN_CTRL; o <= ADP_THETA_REF; o += 4)
    reg_expect(adp_beam(b, o), 32'd0);
    for (int e = 0; e < N_ELEM; e++) begin
      reg_expect(adp_h_addr(b, e, 0), 32'd0);
      reg_expect(adp_w_addr(b, e, 1), 32'd0);
    end
  end
  for (int e = 0; e < N_ELEM; e++)
    reg_expect(adp_elem(e, ADP_POS), {16'd0, 16'(2048 * e - 1024 * (N_ELEM - 1))});

  // Read-write fields and reserved bits
  for (addr = ADP_REG_TRAIN_SPACING; addr <= ADP_REG_FS_REF; addr += 4) begin
    reg_write(addr, 32'hFFFF_FFFF);
    reg_read(addr, data);
    reg_write(addr, 32'h0000_0000);
    reg_read(addr, data);
    reg_write(addr, 32'hA5C3_5A3C);
    reg_read(addr, data);
  end
  for (int b = 0; b < N_BEAM; b++) begin
    for (logic [15:0] o = ADP_TRAIN_OFFSET; o <= ADP_CARRIER; o += 4) begin
      if (o == ADP_TRAIN_CFG) continue;
      reg_write(adp_beam(b, o), 32'hFFFF_FFFF);
      reg_read(adp_beam(b, o), data);
      reg_write(adp_beam(b, o), 32'h5A5A_A5A5);
      reg_read(adp_beam(b, o), data);
    end

    // TRAIN_CFG refuses a length of 0 or over 256 and a stride below 4
    reg_write(adp_beam(b, ADP_TRAIN_CFG), 32'hFFFF_FFFF, RESP_SLVERR);
    reg_write(adp_beam(b, ADP_TRAIN_CFG), 32'h0004_0000, RESP_SLVERR);
    reg_write(adp_beam(b, ADP_TRAIN_CFG), 32'h0003_0100, RESP_SLVERR);
    reg_expect(adp_beam(b, ADP_TRAIN_CFG), ADP_TRAIN_CFG_RESET);
    reg_write(adp_beam(b, ADP_TRAIN_CFG), 32'hFFFF_F100);
    reg_expect(adp_beam(b, ADP_TRAIN_CFG), 32'h03FF_F100);
    reg_write(adp_beam(b, ADP_TRAIN_CFG), 32'h0004_0001);
    reg_expect(adp_beam(b, ADP_TRAIN_CFG), 32'h0004_0001);
    reg_write(adp_beam(b, ADP_TRAIN_CFG), ADP_TRAIN_CFG_RESET, RESP_OKAY);

    // Read-only results ignore writes, the re-steer action reads 0
    for (logic [15:0] o = ADP_TRAIN_STAT; o <= ADP_THETA_REF; o += 4) begin
      reg_write(adp_beam(b, o), 32'hFFFF_FFFF);
      reg_expect(adp_beam(b, o), 32'd0);
    end
    reg_write(adp_beam(b, ADP_TRAIN_CTRL), 32'hFFFF_FFFE);
    reg_expect(adp_beam(b, ADP_TRAIN_CTRL), 32'd0);
  end
  for (int e = 0; e < N_ELEM; e++) begin
    reg_write(adp_elem(e, ADP_POS), 32'hFFFF_FFFF);
    reg_read(adp_elem(e, ADP_POS), data);
    reg_write(adp_elem(e, ADP_POS), 32'(e * 2048));
    reg_read(adp_elem(e, ADP_POS), data);
  end

  // Offsets that no table lists, and indices beyond the build
  for (addr = ADP_REG_FS_REF + 4; addr <= ADP_GLB_LAST; addr += 4) begin
    reg_read(addr, data, RESP_SLVERR);
    reg_write(addr, 32'hFFFF_FFFF, RESP_SLVERR);
  end
  for (logic [15:0] o = 16'h28; o <= 16'h3C; o += 4) begin
    reg_read(adp_elem(0, o), data, RESP_SLVERR);
    reg_write(adp_elem(N_ELEM - 1, o), 32'hFFFF_FFFF, RESP_SLVERR);
  end
  if (N_BEAM < 4) begin
    reg_read(adp_beam(N_BEAM, ADP_TRAIN_CFG), data, RESP_SLVERR);
    reg_read(adp_h_addr(N_BEAM, 0, 0), data, RESP_SLVERR);
    reg_read(adp_snap_addr(N_BEAM, 0, 0), data, RESP_SLVERR);
  end
  if (N_ELEM < 32) begin
    reg_read(adp_elem(N_ELEM, ADP_POS), data, RESP_SLVERR);
    reg_read(adp_h_addr(0, N_ELEM, 0), data, RESP_SLVERR);
    reg_read(adp_w_addr(0, N_ELEM, 1), data, RESP_SLVERR);
    reg_read(adp_snap_addr(0, 5, N_ELEM), data, RESP_SLVERR);
  end
  reg_write(adp_snap_addr(0, 0, 0), 32'hFFFF_FFFF, RESP_SLVERR);
  reg_write(adp_h_addr(0, 0, 0), 32'hFFFF_FFFF, RESP_SLVERR);
  reg_write(adp_w_addr(0, 0, 0), 32'hFFFF_FFFF, RESP_SLVERR);
endtask

// Beam map with ports 0 and 1 exchanged on receive and transmit, or the identity
function automatic logic [31:0] adp_map_word(input bit exchanged);
  logic [31:0] word;
  int beam;
  word = '0;
  for (int p = 0; p < N_BEAM; p++) begin
    beam = (exchanged && p < 2) ? 1 - p : p;
    word[2*p+:2] = 2'(beam);
    word[16+2*p+:2] = 2'(beam);
    word[8+p] = 1'b1;
    word[24+p] = 1'b1;
  end
  return word;
endfunction

// One window of beam 0 with a software swap and map change of one timestamp inside its
// interval, at offset after T0. Returns T0.
task automatic adp_inside_round(input int offset, input bit exchanged, input int amplitude,
                                output longint t0);
  longint unsigned pulse;
  longint boundary;
  logic [63:0] ts;
  logic [31:0] data;
  logic [1:0] resp;

  adp_shadow_bank(0, 0.25, amplitude, 15);
  pulse = cyc_now() + 400;
  t0 = longint'(ts_now_model()) + 400 + longint'(adp_offset());
  ts = 64'(t0 + offset);
  push_command(KIND_SWAP, 0, 0, ts, 32'd1, 32'd0, resp);
  if (resp !== RESP_OKAY) $error("[%0d] adapt: swap for %0d refused", cyc_now(), ts);
  push_command(KIND_MAP, 0, 0, ts, adp_map_word(exchanged), 32'd0, resp);
  if (resp !== RESP_OKAY) $error("[%0d] adapt: map change for %0d refused", cyc_now(), ts);
  reg_write(CTL_REG_INT_STAT, 32'd1 << ADP_IRQ_TRAIN_SKIP);
  adp_frame_at(pulse, boundary);
  if (boundary + longint'(adp_offset()) != t0)
    $error("[%0d] adapt: boundary %0d, window planned for %0d", cyc_now(), boundary, t0);
  adp_declare(32'd1, boundary);
  $display("[%0d] adapt: window T0 %0d, swap and map change for tag %0d", cyc_now(), t0, ts);
  measure($sformatf("INTERVAL_DISCARD 0 %0d", ts));

  // Results in their usual cycles, the skip, and BUSY on either side of the discard
  while (longint'(ts_now_model()) < longint'(ts) - A_LEAD - 4) @(posedge clk);
  for (int k = 0; k < 8; k++) reg_read(adp_beam(0, ADP_TRAIN_STAT), data);
  while (longint'(ts_now_model()) < t0 + ADP_SPACING + ADP_LEN + 100) @(posedge clk);
  reg_read(CTL_REG_INT_STAT, data);
  $display("[%0d] adapt: INT_STAT %08h after the window", cyc_now(), data);
  reg_read(CTL_REG_BEAM_MAP, data);
  adp_read_corr(0, 0);
endtask

// Commands inside a measurement interval in manual mode: a swap and a map change of one
// timestamp in the first sequence and in the second, then immediate swaps judged on either
// side of the cycle in which a window taken late becomes known
task automatic adp_test_cmd_inside();
  real power_db[4] = '{0.0, 0.0, 0.0, 0.0};
  real u[4] = '{0.25, 0.0, 0.0, 0.0};
  longint t0;
  longint ready;
  longint unsigned pulse;
  longint boundary;
  logic [31:0] data;
  logic [1:0] resp;

  if (N_BEAM < 2) begin
    $error("adapt: the map change needs two beams");
    return;
  end
  elem_plane_clear();
  adp_scene(1, power_db, u, 20.0, ADP_LEVEL_DBFS);

  // In the first sequence, before res_valid: BUSY clears and no result is solved
  adp_inside_round(100, 1, 3000, t0);
  reg_read(adp_beam(0, ADP_TRAIN_STAT), data);
  wait_cycles(GUARD_LEN);

  // In the second sequence: res_valid stands, the result is solved and BUSY waits for it
  adp_inside_round(ADP_SPACING + 100, 0, 3500, t0);
  reg_read(adp_beam(0, ADP_TRAIN_STAT), data);
  adp_wait_ready(32'd1, ADP_SOLVE_TIMEOUT, ready);
  adp_read_solved(0);
  reg_write(CTL_REG_SHADOW_CTRL, 32'h100);
  wait_cycles(8);
  reg_read(adp_beam(0, ADP_TRAIN_STAT), data);

  // A window taken 17 cycles before its T0, below the offset that the rule asks for. An
  // immediate swap that applies before the interval is known leaves the window measured with
  // it, one judged before it is known keeps now + D_MIN and discards the window, and one judged
  // once it is known goes past the interval.
  reg_write(adp_beam(0, ADP_TRAIN_OFFSET), 32'd20);
  if (ctl_write_lat < 0) ctl_learn_write_lat();
  for (int judged = 4; judged <= 10; judged++) begin
    adp_shadow_bank(0, 0.25, 2500 + 100 * judged, 15);
    reg_write(CTL_REG_CMD_CTRL, 32'h100 | 32'(KIND_SWAP));
    reg_write(CTL_REG_CMD_ARG0, 32'd1);
    pulse = cyc_now() + 200;
    fork
      adp_frame_at(pulse, boundary);
      begin
        ctl_wait_until(pulse + 64'(judged) + 2 - 64'(ctl_write_lat), "immediate swap");
        axil_write(CTL_REG_CMD_PUSH, 32'd1, 4'hF, resp);
      end
    join
    adp_declare(32'd1, boundary);
    reg_read(CTL_REG_LAST_INS_T_LO, data);
    $display("[%0d] adapt: immediate swap judged %0d cycles after the boundary pulse, T %0d",
             cyc_now(), b_last_cyc - 2 - int'(pulse), data);

    // Wait out the solve of a window that was measured, and discard its result
    while (longint'(ts_now_model()) < boundary + 20 + ADP_SPACING + ADP_LEN + 200) @(posedge clk);
    reg_read(CTL_REG_INT_STAT, data);
    reg_write(CTL_REG_INT_STAT, 32'd1 << ADP_IRQ_TRAIN_SKIP);
    reg_read(adp_beam(0, ADP_TRAIN_STAT), data);
    while (longint'(ts_now_model()) < boundary + ADP_BUDGET) @(posedge clk);
    reg_read(CTL_REG_SHADOW_STATE, data);
    if (data[1:0] == 2'd1) begin
      adp_read_solved(0);
      reg_write(CTL_REG_SHADOW_CTRL, 32'h100);
    end
    wait_cycles(GUARD_LEN);
  end
  reg_write(adp_beam(0, ADP_TRAIN_OFFSET), adp_offset());
  wait_cycles(500);
endtask

// A second frame boundary 1 to 4 cycles after the first, in manual mode

localparam int ADP_REPLACE_OFFSET = 40;
localparam int ADP_PRESENT_LAG = 3;

task automatic adp_test_manual_replace();
  real power_db[4] = '{0.0, -2.0, -4.0, 1.0};
  real u[4] = '{-0.4, -0.1, 0.2, 0.5};
  logic [31:0] mask;
  logic [31:0] skip;
  longint first;
  longint second;
  longint ready;
  longint unsigned pulse;
  int kept;

  mask = 32'((1 << N_BEAM) - 1);
  elem_plane_clear();
  adp_scene(N_BEAM, power_db, u, 20.0, ADP_LEVEL_DBFS);
  for (int b = 0; b < N_BEAM; b++)
    reg_write(adp_beam(b, ADP_TRAIN_OFFSET), 32'(ADP_REPLACE_OFFSET));

  for (int d = 1; d <= 4; d++) begin
    reg_write(CTL_REG_INT_STAT, 32'h001F_FFFF);

    // Boundaries B1 and B2 = B1 + d, the masts sending on B2
    pulse = cyc_now() + 8;
    mast_frames(longint'(pulse + d), 0, ADP_SPACING);
    while (cyc_now() < pulse) @(posedge clk);
    first = longint'(ts_now_model());
    pulse_frame_sync();
    while (cyc_now() < pulse + d) @(posedge clk);
    second = longint'(ts_now_model());
    pulse_frame_sync();

    // Beam b's request of B1 is presented at B1 + 3 + b. Those presented by B2 + 1 are taken,
    // the rest are replaced by the requests of B2.
    kept = 0;
    for (int b = 0; b < N_BEAM; b++) begin
      if (first + ADP_PRESENT_LAG + b <= second + 1) begin
        adp_declare(32'd1 << b, first);
        kept++;
      end else begin
        adp_declare(32'd1 << b, second);
      end
    end
    $display("[%0d] adapt: boundaries %0d and %0d, %0d beams keep the first window", cyc_now(),
             first, second, kept);

    // A skip only for the beams whose B2 request met their own open window
    wait_cycles(ADP_PRESENT_LAG + N_BEAM + 20);
    skip = (kept > 0) ? 32'd1 << ADP_IRQ_TRAIN_SKIP : 32'd0;
    reg_expect(CTL_REG_INT_STAT, skip, 32'd3 << ADP_IRQ_TRAIN_SKIP);
    for (int b = 0; b < N_BEAM; b++) reg_expect(adp_beam(b, ADP_TRAIN_STAT), ADP_STAT_BUSY, ADP_STAT_BUSY);

    // Results of the windows, then free every shadow so the next round starts idle
    adp_collect(mask, 0, ready);
    reg_write(CTL_REG_SHADOW_CTRL, mask << 8);
    wait_cycles(20);
    for (int b = 0; b < N_BEAM; b++) reg_expect(adp_beam(b, ADP_TRAIN_STAT), 32'd0, ADP_STAT_BUSY);
    wait_cycles(200);
  end
endtask

// Control-plane reset as the solver finishes, then a full training

localparam int ADP_SOLVE_LEN = 64;
localparam int ADP_SOLVE_OFFSET = 60;
localparam int ADP_SOLVE_SPACING = ADP_SOLVE_LEN + 64;

// Frame pulse in a given cycle, the masts sending both sequences of a short window
task automatic adp_short_frame_at(input longint unsigned pulse, output longint boundary);
  mast_frames(longint'(pulse), 0, ADP_SOLVE_SPACING);
  while (cyc_now() < pulse) @(posedge clk);
  boundary = longint'(ts_now_model());
  pulse_frame_sync();
endtask

// Wait for both sequences of the declared windows, read the results and the solved shadows
task automatic adp_short_collect(input logic [31:0] mask, output longint ready);
  longint last;
  last = 0;
  for (int b = 0; b < N_BEAM; b++)
    if (mask[b] && adp_t0[b] + ADP_SOLVE_SPACING + ADP_SOLVE_LEN + 100 > last)
      last = adp_t0[b] + ADP_SOLVE_SPACING + ADP_SOLVE_LEN + 100;
  while (longint'(ts_now_model()) < last) @(posedge clk);
  for (int b = 0; b < N_BEAM; b++) if (mask[b]) adp_read_corr(b, 0);
  adp_wait_ready(mask, ADP_SOLVE_TIMEOUT, ready);
  for (int b = 0; b < N_BEAM; b++) if (mask[b]) adp_read_solved(b);
endtask

// Train the beams of the mask, reset the control plane in cycle pulse + k, then train again
task automatic adp_rst_solve_round(input logic [31:0] mask, input int k);
  longint boundary;
  longint ready;
  longint unsigned pulse;
  int state;

  for (int b = 0; b < N_BEAM; b++)
    reg_write(adp_beam(b, ADP_TRAIN_CFG),
              (adp_train_cfg(ADP_LAG_MID, mask[b], 0) & ~32'h1FF) | 32'(ADP_SOLVE_LEN));

  // Training cut by the reset
  pulse = cyc_now() + 4;
  adp_short_frame_at(pulse, boundary);
  adp_declare(mask, boundary);
  ctl_wait_now(boundary + ADP_SOLVE_OFFSET + ADP_SOLVE_SPACING + ADP_SOLVE_LEN + 100);
  for (int b = 0; b < N_BEAM; b++) if (mask[b]) adp_read_corr(b, 0);
  ctl_wr_at(CTL_REG_RESET, 32'd4, pulse + longint'(k), $sformatf("control-plane reset at +%0d", k));
  for (int b = 0; b < N_BEAM; b++) adp_steered[b] = 0;
  ctl_wait_until(pulse + longint'(k) + RST_LEN + 4, "end of the reset");
  for (int b = 0; b < N_BEAM; b++) begin
    reg_expect(adp_beam(b, ADP_TRAIN_STAT), 32'd0, ADP_STAT_BUSY);
    adp_shadow_state(b, state);
    if (state != 0)
      $error("[%0d] adapt: beam %0d shadow state %0d after the reset at +%0d", cyc_now(), b,
             state, k);
  end

  // Nothing of the cleared solve comes out later
  wait_cycles(1500);
  for (int b = 0; b < N_BEAM; b++) begin
    adp_shadow_state(b, state);
    if (state != 0)
      $error("[%0d] adapt: beam %0d shadow state %0d after a solve cleared at +%0d", cyc_now(),
             b, state, k);
  end

  // Full training again, judged by the model
  adp_short_frame_at(cyc_now() + 4, boundary);
  adp_declare(mask, boundary);
  adp_short_collect(mask, ready);
  $display("[%0d] adapt: reset at frame_sync + %0d, training after it ready in cycle %0d",
           cyc_now(), k, ready);
  reg_write(CTL_REG_SHADOW_CTRL, mask << 8);
  wait_cycles(20);
endtask

// Reset cycles after frame_sync, in chunks of one list entry each
function automatic int adp_rst_solve_k(int index);
  if (N_ELEM == 4) return (index < 14) ? 4498 + index : 4602 + index - 14;
  return 6907 + index;
endfunction

function automatic int adp_rst_solve_count();
  return (N_ELEM == 4) ? 24 : 20;
endfunction

localparam int ADP_RST_SOLVE_CHUNK = 10;
localparam int ADP_RST_SOLVE_ALL_BEAMS = 6960;

task automatic adp_test_rst_solve(input int part);
  real power_db[4] = '{0.0, -2.0, -4.0, 1.0};
  real u[4] = '{0.05, -0.3, 0.3, 0.6};
  int offset;

  max_cycles = 1000000;
  elem_plane_clear();
  adp_scene(N_BEAM, power_db, u, 15.0, ADP_LEVEL_DBFS);

  // Short windows: LEN 64, TRAIN_SPACING 0 so SP is LEN + 64, the masts centred on the lag
  reg_write(ADP_REG_TRAIN_SPACING, 32'd0);
  offset = ADP_SOLVE_OFFSET + ADP_LAG_MID - $rtoi(ADP_DELAY_SAMPLES + 0.5) - ADP_D0;
  for (int b = 0; b < N_BEAM; b++) begin
    mast_sequence(b, ADP_SOLVE_LEN, 8000.0);
    mast_static(b, u[b], 0.0, power_db[b], ADP_DELAY_SAMPLES / ADP_FS, 0.0, ADP_F_REF, offset);
    for (int k = 0; k < ADP_SOLVE_LEN; k++) reg_write(adp_slot_addr(b, k), mast_train_word(b, k));
    reg_write(adp_beam(b, ADP_TRAIN_OFFSET), 32'(ADP_SOLVE_OFFSET));
  end

  // Every built beam with the reset at one cycle, or beam 0 over a chunk of the sweep
  if (part < 0) begin
    adp_rst_solve_round(32'((1 << N_BEAM) - 1), ADP_RST_SOLVE_ALL_BEAMS);
  end else begin
    if (part * ADP_RST_SOLVE_CHUNK >= adp_rst_solve_count())
      $fatal(1, "adapt: adapt_rst_solve part %0d is past the sweep of this build", part);
    for (int i = part * ADP_RST_SOLVE_CHUNK;
         i < (part + 1) * ADP_RST_SOLVE_CHUNK && i < adp_rst_solve_count(); i++)
      adp_rst_solve_round(32'd1, adp_rst_solve_k(i));
  end
endtask

task automatic run_adapt_test(input string name, output bit found);
  found = 1;
  $display("[%0d] adapt: test %s starts", cyc_now(), name);
  case (name)
    "adapt_regs": adp_test_regs();
    "adapt_slots": adp_test_slots();
    "adapt_train": adp_test_train();
    "adapt_sinr_0": adp_test_sinr(0);
    "adapt_sinr_1": adp_test_sinr(1);
    "adapt_sinr_2": adp_test_sinr(2);
    "adapt_phase": adp_test_phase();
    "adapt_hvec": adp_test_hvec();
    "adapt_skip": adp_test_skip();
    "adapt_slot_conflict": adp_test_slot_conflict();
    "adapt_rst_ctl": adp_test_rst_ctl();
    "adapt_ram": adp_test_ram();
    "adapt_txgain": adp_test_txgain();
    "adapt_resteer": adp_test_resteer();
    "adapt_cmd_inside": adp_test_cmd_inside();
    "adapt_manual_replace": adp_test_manual_replace();
    "adapt_rst_solve_beams": adp_test_rst_solve(-1);
    default: begin
      found = name.len() == 17 && name.substr(0, 15) == "adapt_rst_solve_";
      if (found) adp_test_rst_solve(name.substr(16, 16).atoi());
    end
  endcase
endtask
