// Landshut-BF transmit beam source

module lsbf_modem_source #(
    parameter int N_BEAM = 4
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic [   N_BEAM-1:0] s_tx_tvalid,
    input  logic [   N_BEAM-1:0] s_tx_tready,
    output logic [32*N_BEAM-1:0] s_tx_tdata
);

  localparam int MODE_RANDOM = 0;
  localparam int MODE_CONST = 1;
  localparam int MODE_TONE = 2;
  localparam int MODE_IMPULSE = 3;
  localparam real PI = 3.14159265358979323846;

  bit enabled = 0;
  int mode[N_BEAM];
  int valid_percent[N_BEAM];
  int amplitude_bits[N_BEAM];
  logic [31:0] const_sample[N_BEAM];
  real tone_step[N_BEAM];
  real tone_phase[N_BEAM];
  real tone_amplitude[N_BEAM];
  bit impulse_armed[N_BEAM];
  logic [31:0] impulse_sample[N_BEAM];

  // Port counters
  longint unsigned accepted[N_BEAM];
  longint unsigned underflows[N_BEAM];
  longint unsigned ready_cycles[N_BEAM];

  initial begin
    s_tx_tvalid = '0;
    s_tx_tdata  = '0;
    for (int p = 0; p < N_BEAM; p++) begin
      mode[p] = MODE_RANDOM;
      valid_percent[p] = 100;
      amplitude_bits[p] = 16;
      const_sample[p] = '0;
      tone_step[p] = 0.0;
      tone_phase[p] = 0.0;
      tone_amplitude[p] = 0.0;
      impulse_armed[p] = 0;
      impulse_sample[p] = '0;
    end
    clear_counts();
  end

  function automatic void clear_counts();
    for (int p = 0; p < N_BEAM; p++) begin
      accepted[p] = 0;
      underflows[p] = 0;
      ready_cycles[p] = 0;
    end
  endfunction

  function automatic void set_enable(bit on);
    enabled = on;
  endfunction

  // Random samples of a given width, valid in a share of the cycles
  function automatic void set_random(int port, int percent, int bits);
    mode[port] = MODE_RANDOM;
    valid_percent[port] = percent;
    amplitude_bits[port] = bits;
  endfunction

  function automatic void set_const(int port, logic [31:0] sample, int percent);
    mode[port] = MODE_CONST;
    const_sample[port] = sample;
    valid_percent[port] = percent;
  endfunction

  // Complex tone, frequency in cycles per sample, amplitude in LSB
  function automatic void set_tone(int port, real cycles_per_sample, real amplitude);
    mode[port] = MODE_TONE;
    tone_step[port] = 2.0 * PI * cycles_per_sample;
    tone_phase[port] = 0.0;
    tone_amplitude[port] = amplitude;
    valid_percent[port] = 100;
  endfunction

  // Zeros, then one sample at the next edge that finds the port free
  function automatic void set_zero(int port);
    mode[port] = MODE_IMPULSE;
    impulse_armed[port] = 0;
    valid_percent[port] = 100;
  endfunction

  function automatic void fire_impulse(int port, logic [31:0] sample);
    impulse_sample[port] = sample;
    impulse_armed[port]  = 1;
  endfunction

  function automatic logic [15:0] quantize(real value);
    real r = $floor(value + 0.5);
    if (r > 32767.0) return 16'sd32767;
    if (r < -32768.0) return -16'sd32768;
    return 16'($rtoi(r));
  endfunction

  function automatic logic [15:0] random_part(int bits);
    logic [31:0] r = $urandom;
    logic [15:0] value;
    if (bits >= 16) return r[15:0];
    value = 16'(r[15:0] & 16'((1 << bits) - 1));
    if (value[bits-1]) value = value | ~16'((1 << bits) - 1);
    return value;
  endfunction

  function automatic logic [31:0] next_sample(int p);
    logic [31:0] sample;
    case (mode[p])
      MODE_CONST: sample = const_sample[p];
      MODE_TONE: begin
        sample = {
          quantize(tone_amplitude[p] * $sin(tone_phase[p])),
          quantize(tone_amplitude[p] * $cos(tone_phase[p]))
        };
      end
      MODE_IMPULSE: begin
        sample = impulse_armed[p] ? impulse_sample[p] : '0;
        impulse_armed[p] = 0;
      end
      default: sample = {random_part(amplitude_bits[p]), random_part(amplitude_bits[p])};
    endcase
    return sample;
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < N_BEAM; p++) begin
      if (s_tx_tready[p] === 1'b1) begin
        ready_cycles[p]++;
        if (s_tx_tvalid[p]) accepted[p]++;
        else underflows[p]++;
      end
      if (mode[p] == MODE_TONE) tone_phase[p] += tone_step[p];

      // Hold a sample until it is taken
      if (!enabled) begin
        s_tx_tvalid[p] <= 1'b0;
        s_tx_tdata[32*p+:32] <= '0;
      end else if (!s_tx_tvalid[p] || s_tx_tready[p] === 1'b1) begin
        if ($urandom_range(99) < valid_percent[p]) begin
          s_tx_tvalid[p] <= 1'b1;
          s_tx_tdata[32*p+:32] <= next_sample(p);
        end else begin
          s_tx_tvalid[p] <= 1'b0;
          s_tx_tdata[32*p+:32] <= $urandom;
        end
      end
    end
  end

endmodule
