// Landshut-BF array channel model

module lsbf_array_model #(
    parameter int N_ELEM = 16
) (
    input  logic                 clk,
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
  real noise_sigma = 0.0;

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
  endfunction

  // Add a source: angle from broadside, power relative to the reference level, delay, Doppler
  function automatic void plane_add(real angle_deg, real power_db, real delay_s, real doppler_hz);
    if (n_src >= MAX_SRC) $fatal(1, "array: at most %0d sources", MAX_SRC);
    src_angle_deg[n_src] = angle_deg;
    src_power_db[n_src] = power_db;
    src_delay_s[n_src] = delay_s;
    src_doppler_hz[n_src] = doppler_hz;
    n_src++;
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

        // Delay each element by its path difference on a half-wavelength line
        for (int e = 0; e < N_ELEM; e++) begin
          tau = real'(e) * $sin(src_angle_deg[s] * PI / 180.0) / (2.0 * carrier_hz);
          phase = start_phase - 2.0 * PI * (carrier_hz + freq) * (tau + src_delay_s[s]);
          gain_re[s][m][e] = amplitude * $cos(phase);
          gain_im[s][m][e] = amplitude * $sin(phase);
        end
      end
    end

    noise_sigma = FULL_SCALE * $pow(10.0, (level_dbfs - snr_db) / 20.0) / $sqrt(2.0);
    mode = MODE_PLANE;
  endfunction

  // One plane-wave sample per element
  function automatic void plane_sample(output real re[N_ELEM], output real im[N_ELEM]);
    real c;
    real s;
    for (int e = 0; e < N_ELEM; e++) begin
      re[e] = noise_sigma * gauss();
      im[e] = noise_sigma * gauss();
    end
    for (int k = 0; k < n_src; k++) begin
      for (int m = 0; m < n_tone; m++) begin
        c = $cos(2.0 * PI * tone_cycles[k][m]);
        s = $sin(2.0 * PI * tone_cycles[k][m]);
        for (int e = 0; e < N_ELEM; e++) begin
          re[e] += gain_re[k][m][e] * c - gain_im[k][m][e] * s;
          im[e] += gain_re[k][m][e] * s + gain_im[k][m][e] * c;
        end
        tone_cycles[k][m] += tone_step[k][m];
        tone_cycles[k][m] -= $floor(tone_cycles[k][m]);
      end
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

    common_valid = chance(valid_percent);
    if (mode == MODE_PLANE) plane_sample(re, im);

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
