// Landshut-BF array channel model

module lsbf_array_model #(
    parameter int N_ELEM = 16
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic [   N_ELEM-1:0] s_elem_tvalid,
    output logic [32*N_ELEM-1:0] s_elem_tdata
);

  localparam int MODE_IDLE = 0;
  localparam int MODE_RANDOM = 1;
  localparam int MODE_CONST = 2;
  localparam int MODE_PLANE = 3;
  localparam int MODE_MANUAL = 4;

  localparam int DEAD_NONE = 0;
  localparam int DEAD_ZERO = 1;
  localparam int DEAD_INVALID = 2;

  localparam int MAX_SRC = 8;
  localparam int MAX_TONE = 32;
  localparam real PI = 3.14159265358979323846;
  localparam real FS = 400.0e6;
  localparam real SPEED_OF_LIGHT = 299792458.0;
  localparam real FULL_SCALE = 32767.0;
  localparam real F_REF = 28.0e9;
  localparam int MAX_MAST = 4;
  localparam int MAX_TRAIN = 256;
  localparam int INTERP_HALF = 8;

  int mode = MODE_IDLE;
  int valid_percent = 100;
  bit garbage_when_invalid = 1;
  logic [31:0] const_sample = '0;
  logic [N_ELEM-1:0] manual_valid = '0;
  logic [32*N_ELEM-1:0] manual_data = '0;
  int drop_percent[N_ELEM];
  int dead_mode[N_ELEM];

  // Plane-wave scene
  real carrier_hz = 28.0e9;
  real level_dbfs = -12.0;
  real snr_db = 200.0;
  int n_src = 0;
  int n_tone = 16;
  real src_angle_deg[MAX_SRC];
  real src_power_db[MAX_SRC];
  real src_delay_s[MAX_SRC];
  real src_doppler_hz[MAX_SRC];
  real tone_cycles[MAX_SRC][MAX_TONE];
  real tone_step[MAX_SRC][MAX_TONE];
  real gain_re[MAX_SRC][MAX_TONE][N_ELEM];
  real gain_im[MAX_SRC][MAX_TONE][N_ELEM];
  real origin_re[MAX_SRC][MAX_TONE];
  real origin_im[MAX_SRC][MAX_TONE];
  real noise_sigma = 0.0;

  // Directional sources share the tone tables of the plane sources
  bit src_uv[MAX_SRC];
  real src_u[MAX_SRC];
  real src_v[MAX_SRC];
  real src_carrier[MAX_SRC];
  int desired_src = -1;

  // Element positions in reference wavelengths
  real elem_x[N_ELEM];
  real elem_y[N_ELEM];

  // Masts sending training sequences
  bit mast_on[MAX_MAST];
  bit mast_moving[MAX_MAST];
  int mast_len[MAX_MAST];
  real train_re[MAX_MAST][MAX_TRAIN];
  real train_im[MAX_MAST][MAX_TRAIN];
  real mast_rms[MAX_MAST];
  logic [31:0] train_word[MAX_MAST][MAX_TRAIN];
  real mast_amp_db[MAX_MAST];
  real mast_u[MAX_MAST];
  real mast_v[MAX_MAST];
  real mast_carrier[MAX_MAST];
  real mast_delay_s[MAX_MAST];
  real mast_doppler_hz[MAX_MAST];
  real mast_phase0[MAX_MAST];
  int mast_offset[MAX_MAST];

  // Mast pass: train along x, mast at along-track, lateral and height offsets
  real pass_x0[MAX_MAST];
  real pass_vel[MAX_MAST];
  real pass_acc[MAX_MAST];
  longint pass_cycle0[MAX_MAST];
  real pass_along[MAX_MAST];
  real pass_lateral[MAX_MAST];
  real pass_height[MAX_MAST];

  // Geometry of the current cycle, for the bench and its log
  real mast_now_u[MAX_MAST];
  real mast_now_v[MAX_MAST];
  real mast_now_delay_s[MAX_MAST];
  real mast_now_doppler_hz[MAX_MAST];
  real mast_now_range_m[MAX_MAST];

  // Frame timing of the training sequences, in bench cycles
  longint frame_first = 0;
  longint frame_len = 0;
  longint train_spacing = 8000;

  // Component log of the desired source
  int fd_sig = 0;
  longint sig_first = 0;
  longint sig_last = -1;

  // Bench cycle numbering: cycle 0 is the first with rst_n high after reset
  bit seen_low = 0;
  bit started = 0;
  longint cyc_end = -1;

  // Sample for the next cycle, computed on the falling edge
  logic [N_ELEM-1:0] next_valid = '0;
  logic [32*N_ELEM-1:0] next_data = '0;
  longint unsigned driven = 0;
  longint unsigned last_valid = 0;
  longint unsigned full_scale_samples = 0;

  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  initial begin
    rng_state = {32'($urandom), 32'($urandom)} | 64'd1;
    for (int e = 0; e < N_ELEM; e++) begin
      drop_percent[e] = 0;
      dead_mode[e] = DEAD_NONE;
      elem_x[e] = 0.5 * (real'(e) - real'(N_ELEM - 1) / 2.0);
      elem_y[e] = 0.0;
    end
    for (int s = 0; s < MAX_SRC; s++) src_uv[s] = 0;
    for (int m = 0; m < MAX_MAST; m++) begin
      mast_on[m] = 0;
      mast_moving[m] = 0;
      mast_len[m] = 0;
    end
    s_elem_tvalid = '0;
    s_elem_tdata  = '0;
  end

  // xorshift64* generator, seeded from the simulator's seed
  function automatic longint unsigned rng64();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int unsigned rng32();
    longint unsigned r = rng64();
    return r[63:32];
  endfunction

  function automatic bit chance(int percent);
    return (rng32() % 100) < percent;
  endfunction

  // Uniform in (0, 1)
  function automatic real uniform();
    longint unsigned r = rng64();
    return (real'(r >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  // Standard normal by Box-Muller
  function automatic real gauss();
    real u1 = uniform();
    real u2 = uniform();
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic logic [15:0] quantize(real value);
    real r = $floor(value + 0.5);
    if (r > 32767.0) return 16'sd32767;
    if (r < -32768.0) return -16'sd32768;
    return 16'($rtoi(r));
  endfunction

  function automatic void set_idle();
    mode = MODE_IDLE;
  endfunction

  function automatic void set_random(int percent);
    mode = MODE_RANDOM;
    valid_percent = percent;
  endfunction

  function automatic void set_const(logic [31:0] sample);
    mode = MODE_CONST;
    const_sample = sample;
    valid_percent = 100;
  endfunction

  function automatic void set_manual(logic [N_ELEM-1:0] valid, logic [32*N_ELEM-1:0] data);
    mode = MODE_MANUAL;
    manual_valid = valid;
    manual_data = data;
  endfunction

  function automatic void set_valid_percent(int percent);
    valid_percent = percent;
  endfunction

  function automatic void set_drop(int elem, int percent);
    drop_percent[elem] = percent;
  endfunction

  function automatic void set_dead(int elem, int how);
    dead_mode[elem] = how;
  endfunction

  function automatic void clear_faults();
    for (int e = 0; e < N_ELEM; e++) begin
      drop_percent[e] = 0;
      dead_mode[e] = DEAD_NONE;
    end
  endfunction

  function automatic void plane_clear();
    n_src = 0;
    desired_src = -1;
  endfunction

  // Add a source: angle from broadside, power relative to the reference level, delay, Doppler
  function automatic void plane_add(real angle_deg, real power_db, real delay_s, real doppler_hz);
    if (n_src >= MAX_SRC) $fatal(1, "array: at most %0d sources", MAX_SRC);
    src_angle_deg[n_src] = angle_deg;
    src_power_db[n_src] = power_db;
    src_delay_s[n_src] = delay_s;
    src_doppler_hz[n_src] = doppler_hz;
    src_uv[n_src] = 0;
    n_src++;
  endfunction

  // Add a source from direction cosines (u, v) at its own carrier, optionally the desired one
  function automatic void wave_add(real u, real v, real power_db, real delay_s, real doppler_hz,
                                   real carrier, bit desired);
    if (n_src >= MAX_SRC) $fatal(1, "array: at most %0d sources", MAX_SRC);
    src_angle_deg[n_src] = 0.0;
    src_power_db[n_src] = power_db;
    src_delay_s[n_src] = delay_s;
    src_doppler_hz[n_src] = doppler_hz;
    src_uv[n_src] = 1;
    src_u[n_src] = u;
    src_v[n_src] = v;
    src_carrier[n_src] = carrier;
    if (desired) desired_src = n_src;
    n_src++;
  endfunction

  // Element positions in reference wavelengths
  function automatic void set_position(int elem, real x_wl, real y_wl);
    elem_x[elem] = x_wl;
    elem_y[elem] = y_wl;
  endfunction

  // Advance of element e over the array origin for direction (u, v), seconds
  function automatic real advance_s(int elem, real u, real v);
    return (elem_x[elem] * u + elem_y[elem] * v) / F_REF;
  endfunction

  // Training sequence of a mast: random QPSK of a given rms, in 16-bit words
  function automatic void mast_sequence(int mast, int length, real rms);
    real a = $floor(rms / $sqrt(2.0) + 0.5);
    mast_len[mast] = length;
    mast_rms[mast] = a * $sqrt(2.0);
    for (int k = 0; k < MAX_TRAIN; k++) begin
      train_re[mast][k]   = 0.0;
      train_im[mast][k]   = 0.0;
      train_word[mast][k] = '0;
      if (k < length) begin
        train_re[mast][k]   = chance(50) ? a : -a;
        train_im[mast][k]   = chance(50) ? a : -a;
        train_word[mast][k] = {quantize(train_im[mast][k]), quantize(train_re[mast][k])};
      end
    end
  endfunction

  function automatic logic [31:0] mast_word(int mast, int k);
    return train_word[mast][k];
  endfunction

  // Static mast: direction, power over the reference, delay, Doppler, carrier, offset in the frame
  function automatic void mast_static(int mast, real u, real v, real power_db, real delay_s,
                                      real doppler_hz, real carrier, int offset);
    mast_on[mast] = 1;
    mast_moving[mast] = 0;
    mast_u[mast] = u;
    mast_v[mast] = v;
    mast_amp_db[mast] = power_db;
    mast_delay_s[mast] = delay_s;
    mast_doppler_hz[mast] = doppler_hz;
    mast_carrier[mast] = carrier;
    mast_offset[mast] = offset;
    mast_phase0[mast] = 2.0 * PI * uniform();
  endfunction

  // Mast pass: the train is at x0 metres in bench cycle cycle0 and moves with velocity and
  // acceleration along x; the mast stands at along-track position, lateral offset and height
  function automatic void mast_pass(int mast, longint cycle0, real x0, real vel, real acc,
                                    real along, real lateral, real height, real carrier,
                                    real power_db, int offset);
    mast_on[mast] = 1;
    mast_moving[mast] = 1;
    pass_cycle0[mast] = cycle0;
    pass_x0[mast] = x0;
    pass_vel[mast] = vel;
    pass_acc[mast] = acc;
    pass_along[mast] = along;
    pass_lateral[mast] = lateral;
    pass_height[mast] = height;
    mast_carrier[mast] = carrier;
    mast_amp_db[mast] = power_db;
    mast_offset[mast] = offset;
    mast_phase0[mast] = 2.0 * PI * uniform();
  endfunction

  function automatic void mast_off(int mast);
    mast_on[mast] = 0;
  endfunction

  // Frame boundaries at first + k * length bench cycles, sequences spacing apart
  function automatic void set_frames(longint first, longint length, longint spacing);
    frame_first = first;
    frame_len = length;
    train_spacing = spacing;
  endfunction

  // Log the desired source's element component for bench cycles first .. last
  function automatic void sig_log(string path, longint first, longint last);
    if (fd_sig != 0) $fclose(fd_sig);
    fd_sig = $fopen(path, "w");
    if (fd_sig == 0) $fatal(1, "array: cannot open %s", path);
    sig_first = first;
    sig_last  = last;
  endfunction

  function automatic void sig_close();
    if (fd_sig != 0) $fclose(fd_sig);
    fd_sig = 0;
  endfunction

  // Windowed sinc interpolation of a training sequence at a fractional index
  function automatic void train_at(int mast, real pos, output real re, output real im);
    int  base;
    real x;
    real w;
    real sin_pi;
    re = 0.0;
    im = 0.0;
    if (pos <= -INTERP_HALF || pos >= mast_len[mast] + INTERP_HALF) return;
    base = $rtoi($floor(pos));
    if (pos == $floor(pos)) begin
      if (base >= 0 && base < mast_len[mast]) begin
        re = train_re[mast][base];
        im = train_im[mast][base];
      end
      return;
    end
    sin_pi = $sin(PI * (pos - real'(base)));
    for (int j = base - INTERP_HALF + 1; j <= base + INTERP_HALF; j++) begin
      if (j < 0 || j >= mast_len[mast]) continue;
      x = pos - real'(j);
      w = (((base - j) % 2) == 0 ? sin_pi : -sin_pi) / (PI * x);
      w = w * (0.5 + 0.5 * $cos(PI * x / INTERP_HALF));
      re += w * train_re[mast][j];
      im += w * train_im[mast][j];
    end
  endfunction

  // Geometry of a mast at bench cycle n: direction, delay and Doppler
  function automatic void mast_geometry(int mast, longint n, output real u, output real v,
                                        output real delay_s, output real carrier_cycles);
    real t;
    real x;
    real dx;
    real range_m;
    real speed;
    if (!mast_moving[mast]) begin
      u = mast_u[mast];
      v = mast_v[mast];
      delay_s = mast_delay_s[mast];
      carrier_cycles = mast_doppler_hz[mast] * real'(n) / FS - mast_carrier[mast] * delay_s;
      mast_now_range_m[mast] = delay_s * SPEED_OF_LIGHT;
      mast_now_doppler_hz[mast] = mast_doppler_hz[mast];
    end else begin
      t = real'(n - pass_cycle0[mast]) / FS;
      x = pass_x0[mast] + pass_vel[mast] * t + 0.5 * pass_acc[mast] * t * t;
      speed = pass_vel[mast] + pass_acc[mast] * t;
      dx = pass_along[mast] - x;
      range_m = $sqrt(dx * dx + pass_lateral[mast] * pass_lateral[mast] +
                      pass_height[mast] * pass_height[mast]);
      u = dx / range_m;
      v = pass_lateral[mast] / range_m;
      delay_s = range_m / SPEED_OF_LIGHT;
      carrier_cycles = -mast_carrier[mast] * delay_s;
      mast_now_range_m[mast] = range_m;
      mast_now_doppler_hz[mast] = speed * u * mast_carrier[mast] / SPEED_OF_LIGHT;
    end
    mast_now_u[mast] = u;
    mast_now_v[mast] = v;
    mast_now_delay_s[mast] = delay_s;
  endfunction

  // Training sequences of every mast for bench cycle n, added to re and im
  function automatic void mast_samples(longint n, inout real re[N_ELEM], inout real im[N_ELEM]);
    real u;
    real v;
    real delay_s;
    real carrier_cycles;
    real amp;
    real lead_s;
    real pos0;
    real pos;
    real sr;
    real si;
    real phase;
    longint k;
    longint start;
    for (int m = 0; m < MAX_MAST; m++) begin
      if (!mast_on[m] || mast_len[m] == 0) continue;
      mast_geometry(m, n, u, v, delay_s, carrier_cycles);
      amp = $pow(10.0, (level_dbfs + mast_amp_db[m]) / 20.0) * FULL_SCALE / mast_rms[m];

      // Latest frame boundary whose sequences can reach this cycle
      pos0 = real'(n - frame_first - mast_offset[m]) - delay_s * FS;
      k = (frame_len > 0) ? longint'($floor(pos0 / real'(frame_len))) : 0;
      for (longint f = k - 1; f <= k; f++) begin
        if (f < 0) continue;
        for (int seq = 0; seq < 2; seq++) begin
          start = frame_first + f * frame_len + mast_offset[m] + seq * train_spacing;
          for (int e = 0; e < N_ELEM; e++) begin
            lead_s = advance_s(e, u, v);
            pos = real'(n - start) - delay_s * FS + lead_s * FS;
            train_at(m, pos, sr, si);
            if (sr == 0.0 && si == 0.0) continue;
            phase = 2.0 * PI * (carrier_cycles - $floor(carrier_cycles)) +
                2.0 * PI * mast_carrier[m] * lead_s + mast_phase0[m];
            re[e] += amp * (sr * $cos(phase) - si * $sin(phase));
            im[e] += amp * (sr * $sin(phase) + si * $cos(phase));
          end
        end
        if (frame_len == 0) break;
      end
    end
  endfunction


  // Start the plane-wave scene: reference level in dBFS rms, element SNR, tones per source
  function automatic void plane_start(real reference_dbfs, real element_snr_db, int tones);
    real amplitude;
    real tau;
    real freq;
    real phase;
    real start_phase;

    level_dbfs = reference_dbfs;
    snr_db = element_snr_db;
    n_tone = (tones < 1) ? 1 : (tones > MAX_TONE) ? MAX_TONE : tones;

    // Lay tones evenly over +/-160 MHz with random phases and a small random offset
    for (int s = 0; s < n_src; s++) begin
      amplitude = FULL_SCALE * $pow(10.0, (level_dbfs + src_power_db[s]) / 20.0) / $sqrt(n_tone);
      for (int m = 0; m < n_tone; m++) begin
        freq = -160.0e6 + 320.0e6 * (real'(m) + 0.5) / real'(n_tone);
        freq = freq + (uniform() - 0.5) * 2.0e6;
        start_phase = 2.0 * PI * uniform();
        tone_step[s][m] = (freq + src_doppler_hz[s]) / FS;
        tone_cycles[s][m] = 0.0;

        // Delay each element by its path difference on a half-wavelength line, or advance it
        // by its position for a directional source
        for (int e = 0; e < N_ELEM; e++) begin
          if (src_uv[s]) begin
            tau = advance_s(e, src_u[s], src_v[s]);
            phase = start_phase + 2.0 * PI * (src_carrier[s] + freq) * tau
                - 2.0 * PI * freq * src_delay_s[s];
          end else begin
            tau   = real'(e) * $sin(src_angle_deg[s] * PI / 180.0) / (2.0 * carrier_hz);
            phase = start_phase - 2.0 * PI * (carrier_hz + freq) * (tau + src_delay_s[s]);
          end
          gain_re[s][m][e] = amplitude * $cos(phase);
          gain_im[s][m][e] = amplitude * $sin(phase);
        end

        // Same tone at the array origin, the reference of phase measurements
        phase = start_phase - 2.0 * PI * freq * src_delay_s[s];
        origin_re[s][m] = amplitude * $cos(phase);
        origin_im[s][m] = amplitude * $sin(phase);
      end
    end

    noise_sigma = FULL_SCALE * $pow(10.0, (level_dbfs - snr_db) / 20.0) / $sqrt(2.0);
    mode = MODE_PLANE;
  endfunction

  // One plane-wave sample per element for bench cycle n
  function automatic void plane_sample(input longint n, output real re[N_ELEM],
                                       output real im[N_ELEM]);
    real   c;
    real   s;
    real   sig_re [N_ELEM];
    real   sig_im [N_ELEM];
    real   ref_re;
    real   ref_im;
    string line;
    for (int e = 0; e < N_ELEM; e++) begin
      re[e] = noise_sigma * gauss();
      im[e] = noise_sigma * gauss();
      sig_re[e] = 0.0;
      sig_im[e] = 0.0;
    end
    ref_re = 0.0;
    ref_im = 0.0;
    for (int k = 0; k < n_src; k++) begin
      for (int m = 0; m < n_tone; m++) begin
        c = $cos(2.0 * PI * tone_cycles[k][m]);
        s = $sin(2.0 * PI * tone_cycles[k][m]);
        if (k == desired_src) begin
          ref_re += origin_re[k][m] * c - origin_im[k][m] * s;
          ref_im += origin_re[k][m] * s + origin_im[k][m] * c;
        end
        for (int e = 0; e < N_ELEM; e++) begin
          re[e] += gain_re[k][m][e] * c - gain_im[k][m][e] * s;
          im[e] += gain_re[k][m][e] * s + gain_im[k][m][e] * c;
          if (k == desired_src) begin
            sig_re[e] += gain_re[k][m][e] * c - gain_im[k][m][e] * s;
            sig_im[e] += gain_re[k][m][e] * s + gain_im[k][m][e] * c;
          end
        end
        tone_cycles[k][m] += tone_step[k][m];
        tone_cycles[k][m] -= $floor(tone_cycles[k][m]);
      end
    end
    mast_samples(n, re, im);

    // Log the desired component
    if (fd_sig != 0 && n >= sig_first && n <= sig_last) begin
      line = $sformatf("%0d", n);
      for (int e = 0; e < N_ELEM; e++) line = {line, $sformatf(" %.4f %.4f", sig_re[e], sig_im[e])};
      line = {line, $sformatf(" %.4f %.4f", ref_re, ref_im)};
      $fdisplay(fd_sig, "%s", line);
      if (n == sig_last) sig_close();
    end
  endfunction

  // True while a valid sample went out in the last few cycles
  function automatic bit recent_valid(int cycles);
    return (driven - last_valid) <= longint'(cycles) && last_valid != 0;
  endfunction

  // Build the sample of the coming cycle
  always @(negedge clk) begin
    real re[N_ELEM];
    real im[N_ELEM];
    bit common_valid;
    logic [15:0] xi;
    logic [15:0] xq;

    // Number cycles as the logger does, this sample is for the next one
    if (!started) begin
      if (!rst_n) seen_low = 1;
      else if (seen_low) started = 1;
    end
    if (started) cyc_end++;

    common_valid = chance(valid_percent);
    if (mode == MODE_PLANE) plane_sample(cyc_end + 1, re, im);

    for (int e = 0; e < N_ELEM; e++) begin
      case (mode)
        MODE_RANDOM: begin
          next_valid[e] = common_valid;
          next_data[32*e+:32] = rng32();
        end
        MODE_CONST: begin
          next_valid[e] = common_valid;
          next_data[32*e+:32] = const_sample;
        end
        MODE_PLANE: begin
          xi = quantize(re[e]);
          xq = quantize(im[e]);
          next_valid[e] = common_valid;
          next_data[32*e+:32] = {xq, xi};
        end
        MODE_MANUAL: begin
          next_valid[e] = manual_valid[e];
          next_data[32*e+:32] = manual_data[32*e+:32];
        end
        default: begin
          next_valid[e] = 1'b0;
          next_data[32*e+:32] = '0;
        end
      endcase

      // Element faults
      if (next_valid[e] && drop_percent[e] > 0 && chance(drop_percent[e])) next_valid[e] = 1'b0;
      if (dead_mode[e] == DEAD_ZERO) next_data[32*e+:32] = '0;
      if (dead_mode[e] == DEAD_INVALID) next_valid[e] = 1'b0;

      // Put noise on the data lines of invalid samples
      if (!next_valid[e] && mode != MODE_IDLE && mode != MODE_MANUAL)
        next_data[32*e+:32] = garbage_when_invalid ? rng32() : '0;
    end
  end

  always @(posedge clk) begin
    s_elem_tvalid <= next_valid;
    s_elem_tdata  <= next_data;
    driven++;
    if (|next_valid) last_valid = driven;
  end

endmodule
