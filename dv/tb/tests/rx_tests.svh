// Landshut-BF receive-path tests

localparam int RX_HIST = 64;
localparam int RX_LINE = 16;
localparam int RX_LIST_MAX = 64;
localparam int RX_ERR_SHOWN = 20;
localparam logic [31:0] RX_BEAMS = 32'((1 << N_BEAM) - 1);
localparam int RX_ATAN[20] = '{
    2097152,
    1238021,
    654136,
    332050,
    166669,
    83416,
    41718,
    20860,
    10430,
    5215,
    2608,
    1304,
    652,
    326,
    163,
    81,
    41,
    20,
    10,
    5
};

// Coefficients and shifts as written, {quadrature, in-phase}
logic [35:0] rx_coef[2][N_BEAM][N_ELEM][N_TAP];
logic [4:0] rx_shift[2][N_BEAM];
bit rx_known[2][N_BEAM];
int rx_bank[N_BEAM];
int rx_master[N_BEAM];

// Timed changes the predictor follows
int rx_swap_n = 0;
logic [63:0] rx_swap_ts[RX_LIST_MAX];
logic [31:0] rx_swap_mask[RX_LIST_MAX];
int rx_load_n = 0;
logic [63:0] rx_load_ts[RX_LIST_MAX];
int rx_load_beam[RX_LIST_MAX];
logic [31:0] rx_load_freq[RX_LIST_MAX];
logic [31:0] rx_load_rate[RX_LIST_MAX];

// NCO of each beam for the tag being predicted
logic [31:0] rx_phi[N_BEAM];
logic [55:0] rx_freq[N_BEAM];
logic [31:0] rx_rate[N_BEAM];

// Ingest output per element, by cycle modulo RX_LINE
logic [31:0] rx_y[N_ELEM][RX_LINE];
bit rx_yv[N_ELEM][RX_LINE];
int rx_epoch_seen = -1;

// Expected beam samples, by ingest cycle modulo RX_HIST
longint unsigned rx_exp_cyc[RX_HIST];
logic [63:0] rx_exp_tag[RX_HIST];
logic [31:0] rx_exp_data[RX_HIST][N_BEAM];
bit rx_exp_known[RX_HIST][N_BEAM];

// Predictor results
bit rx_predict_on = 1;
int rx_out_sat[N_BEAM];
longint unsigned rx_compared = 0;
int rx_mismatches = 0;
logic [63:0] rx_window_lo = '0;
logic [63:0] rx_window_hi = '0;
longint unsigned rx_window_compared = 0;

initial begin
  for (int b = 0; b < N_BEAM; b++) begin
    rx_known[0][b] = 0;
    rx_known[1][b] = 0;
    rx_bank[b] = 0;
    rx_master[b] = 0;
    rx_shift[0][b] = '0;
    rx_shift[1][b] = '0;
    rx_phi[b] = '0;
    rx_freq[b] = '0;
    rx_rate[b] = '0;
    rx_out_sat[b] = 0;
  end
  for (int k = 0; k < RX_HIST; k++) rx_exp_cyc[k] = '1;
  rx_clear_lines();
end

function automatic void rx_clear_lines();
  for (int e = 0; e < N_ELEM; e++) begin
    for (int k = 0; k < RX_LINE; k++) begin
      rx_y[e][k]  = '0;
      rx_yv[e][k] = 0;
    end
  end
endfunction

function automatic void rx_fail(string msg);
  rx_mismatches++;
  if (rx_mismatches <= RX_ERR_SHOWN) $error("[%0d] rx: %s", obs_cyc, msg);
endfunction

// Arithmetic of the interface specification
function automatic longint rx_sat(longint value, int bits);
  longint hi = (longint'(1) <<< (bits - 1)) - 1;
  longint lo = -(longint'(1) <<< (bits - 1));
  if (value > hi) return hi;
  if (value < lo) return lo;
  return value;
endfunction

function automatic logic [31:0] rx_ingest(logic [31:0] x, logic [31:0] dc, logic [17:0] gain_i,
                                          logic [17:0] gain_q);
  longint di = longint'($signed(x[15:0])) - longint'($signed(dc[15:0]));
  longint dq = longint'($signed(x[31:16])) - longint'($signed(dc[31:16]));
  longint gi = longint'($signed(gain_i));
  longint gq = longint'($signed(gain_q));
  longint yi = rx_sat((di * gi - dq * gq + 32768) >>> 16, 16);
  longint yq = rx_sat((di * gq + dq * gi + 32768) >>> 16, 16);
  return {16'(yq), 16'(yi)};
endfunction

function automatic longint rx_round(longint value, int shift);
  if (shift == 0) return value;
  return (value + (longint'(1) <<< (shift - 1))) >>> shift;
endfunction

function automatic void rx_sincos(logic [31:0] phi, output longint cos_value,
                                  output longint sin_value);
  longint a = longint'(phi >> 8);
  longint q = a >>> 22;
  longint x = 5093968;
  longint y = 0;
  longint z = a % (longint'(1) <<< 22);
  longint xn;
  longint yn;
  for (int i = 0; i < 20; i++) begin
    if (z >= 0) begin
      xn = x - (y >>> i);
      yn = y + (x >>> i);
      z  = z - RX_ATAN[i];
    end else begin
      xn = x + (y >>> i);
      yn = y - (x >>> i);
      z  = z + RX_ATAN[i];
    end
    x = xn;
    y = yn;
  end
  case (q)
    1: begin
      xn = -y;
      yn = x;
    end
    2: begin
      xn = -x;
      yn = -y;
    end
    3: begin
      xn = y;
      yn = -x;
    end
    default: begin
      xn = x;
      yn = y;
    end
  endcase
  cos_value = rx_sat((xn + 32) >>> 6, 18);
  sin_value = rx_sat((yn + 32) >>> 6, 18);
  if (cos_value < -131071) cos_value = -131071;
  if (sin_value < -131071) sin_value = -131071;
endfunction

// Combine, round and rotate one beam for the tag of cycle c
function automatic logic [31:0] rx_beam_sample(int b, longint unsigned c, output bit saturated);
  int bank = rx_bank[b];
  int shift = int'(rx_shift[bank][b]);
  longint acc_i = 0;
  longint acc_q = 0;
  longint xi, xq, ci, cq, zi, zq, ri, rq, oi, oq, cos_value, sin_value;
  longint unsigned j;
  int s;

  for (int e = 0; e < N_ELEM; e++) begin
    s = int'(obs_skew[4*e+:4]);
    for (int k = 0; k < N_TAP; k++) begin
      if (c >= longint'(k + s)) begin
        j  = c - k - s;
        xi = longint'($signed(rx_y[e][j%RX_LINE][15:0]));
        xq = longint'($signed(rx_y[e][j%RX_LINE][31:16]));
        ci = longint'($signed(rx_coef[bank][b][e][k][17:0]));
        cq = longint'($signed(rx_coef[bank][b][e][k][35:18]));
        acc_i += xi * ci - xq * cq;
        acc_q += xi * cq + xq * ci;
      end
    end
  end

  zi = rx_sat(rx_round(acc_i, shift), 18);
  zq = rx_sat(rx_round(acc_q, shift), 18);
  saturated = (zi != rx_round(acc_i, shift)) || (zq != rx_round(acc_q, shift));

  rx_sincos(rx_phi[b], cos_value, sin_value);
  ri = zi * cos_value + zq * sin_value;
  rq = zq * cos_value - zi * sin_value;
  oi = rx_sat((ri + 262144) >>> 19, 16);
  oq = rx_sat((rq + 262144) >>> 19, 16);
  if (oi != ((ri + 262144) >>> 19) || oq != ((rq + 262144) >>> 19)) saturated = 1;
  return {16'(oq), 16'(oi)};
endfunction

// Predict every beam for the cycle that ended, and compare the outputs of 28 cycles on
always @(posedge clk) begin
  longint unsigned c;
  longint unsigned i;
  logic [63:0] tag;
  logic [31:0] sample;
  bit any_valid;
  bit saturated;
  int s;
  int beam;

  if (obs_started) begin
    c   = obs_cyc;
    tag = obs_now;

    // Start over on rst_n and on each receive reset
    if (!rst_n) begin
      for (int b = 0; b < N_BEAM; b++) begin
        rx_known[0][b] = 0;
        rx_known[1][b] = 0;
        rx_bank[b] = 0;
        rx_master[b] = 0;
        rx_phi[b] = '0;
        rx_freq[b] = '0;
        rx_rate[b] = '0;
        rx_out_sat[b] = 0;
      end
      rx_swap_n = 0;
      rx_load_n = 0;
    end
    if (obs_epoch != rx_epoch_seen) begin
      rx_clear_lines();
      rx_epoch_seen = obs_epoch;
    end
    if (obs_cnt_clr) for (int b = 0; b < N_BEAM; b++) rx_out_sat[b] = 0;

    // Ingest
    for (int e = 0; e < N_ELEM; e++) begin
      rx_yv[e][c%RX_LINE] = s_elem_tvalid[e] && obs_elem_en[e] && obs_rx_ok && rst_n;
      rx_y[e][c%RX_LINE] = rx_yv[e][c%RX_LINE] ?
          rx_ingest(s_elem_tdata[32*e+:32], obs_dc[32*e+:32], obs_gain_i[18*e+:18],
                    obs_gain_q[18*e+:18]) : '0;
    end
    any_valid = 0;
    for (int e = 0; e < N_ELEM; e++) begin
      s = int'(obs_skew[4*e+:4]);
      if (obs_elem_en[e] && c >= longint'(s) && rx_yv[e][(c-s)%RX_LINE]) any_valid = 1;
    end

    // Land the swaps and NCO loads of this tag
    for (int k = 0; k < rx_swap_n; k++) begin
      if (rx_swap_ts[k] <= tag && rst_n) begin
        for (int b = 0; b < N_BEAM; b++) if (rx_swap_mask[k][b]) rx_bank[b] ^= 1;
        for (int m = k; m < rx_swap_n - 1; m++) begin
          rx_swap_ts[m]   = rx_swap_ts[m+1];
          rx_swap_mask[m] = rx_swap_mask[m+1];
        end
        rx_swap_n--;
        k--;
      end
    end
    for (int k = 0; k < rx_load_n; k++) begin
      if (rx_load_ts[k] <= tag && rst_n) begin
        if (rx_load_ts[k] != tag)
          rx_fail($sformatf("NCO load at %0h was passed by", rx_load_ts[k]));
        rx_freq[rx_load_beam[k]] = {rx_load_freq[k], 24'd0};
        rx_rate[rx_load_beam[k]] = rx_load_rate[k];
        for (int m = k; m < rx_load_n - 1; m++) begin
          rx_load_ts[m]   = rx_load_ts[m+1];
          rx_load_beam[m] = rx_load_beam[m+1];
          rx_load_freq[m] = rx_load_freq[m+1];
          rx_load_rate[m] = rx_load_rate[m+1];
        end
        rx_load_n--;
        k--;
      end
    end

    // Predict, count saturation on valid tags, then step the NCOs
    rx_exp_cyc[c%RX_HIST] = c;
    rx_exp_tag[c%RX_HIST] = tag;
    for (int b = 0; b < N_BEAM; b++) begin
      sample = rx_beam_sample(b, c, saturated);
      rx_exp_data[c%RX_HIST][b] = sample;
      rx_exp_known[c%RX_HIST][b] = rx_predict_on && rx_known[rx_bank[b]][b] && rst_n;
      if (saturated && any_valid && rst_n && rx_out_sat[b] < 65535) rx_out_sat[b]++;
      if (rst_n) begin
        rx_phi[b]  = rx_phi[b] + 32'(rx_freq[b] >> 24);
        rx_freq[b] = rx_freq[b] + {{24{rx_rate[b][31]}}, rx_rate[b]};
      end
    end

    // Compare the outputs of this cycle
    if (c >= L_RX) begin
      i = c - L_RX;
      if (rx_exp_cyc[i%RX_HIST] == i) begin
        for (int p = 0; p < N_BEAM; p++) begin
          beam = int'(m_beam_tid[16*p+:8]);
          if (m_beam_tvalid[p] === 1'b1 && beam < N_BEAM && rx_exp_known[i%RX_HIST][beam]) begin
            rx_compared++;
            if (rx_exp_tag[i%RX_HIST] >= rx_window_lo && rx_exp_tag[i%RX_HIST] <= rx_window_hi)
              rx_window_compared++;
            if (m_beam_tdata[32*p+:32] !== rx_exp_data[i%RX_HIST][beam])
              rx_fail($sformatf(
                      "port %0d beam %0d tag %0h: data %08h, expected %08h",
                      p,
                      beam,
                      rx_exp_tag[i%RX_HIST],
                      m_beam_tdata[32*p+:32],
                      rx_exp_data[i%RX_HIST][beam]
                      ));
          end
        end
      end
    end
  end
end

// Coefficient patterns: 0 one coefficient on one element, 1 random full range, 2 random small
task automatic rx_fill_bank(input int bank, input int beam, input int kind, input int shift,
                            input logic [35:0] value = '0, input int elem = 0);
  for (int e = 0; e < N_ELEM; e++) begin
    for (int k = 0; k < N_TAP; k++) begin
      case (kind)
        0: rx_coef[bank][beam][e][k] = (e == elem && k == 0) ? value : '0;
        1: rx_coef[bank][beam][e][k] = {18'($urandom), 18'($urandom)};
        default:
        rx_coef[bank][beam][e][k] = {18'($signed(13'($urandom))), 18'($signed(13'($urandom)))};
      endcase
    end
  end
  rx_shift[bank][beam] = 5'(shift);
endtask

// Write a bank of one beam from the bench copy, with junk in the reserved bits
task automatic rx_write_bank(input int bank, input int beam);
  logic [13:0] junk;
  for (int e = 0; e < N_ELEM; e++) begin
    for (int k = 0; k < N_TAP; k++) begin
      junk = ($urandom_range(0, 3) == 0) ? 14'($urandom) : '0;
      reg_write(coef_addr(bank, beam, e, k), {junk, rx_coef[bank][beam][e][k][17:0]});
      reg_write(coef_addr(bank, beam, e, k) + 16'd4, {14'd0, rx_coef[bank][beam][e][k][35:18]});
    end
  end
  reg_write(beam_addr(beam, bank == 0 ? OFS_SHIFT0 : OFS_SHIFT1), {27'd0, rx_shift[bank][beam]});
  rx_known[bank][beam] = 1;
endtask

// Check each beam's shadow state and master select
task automatic rx_expect_shadow(input logic [31:0] mask, input int state);
  logic [31:0] data;
  reg_read(ADDR_SHADOW_STATE, data);
  for (int b = 0; b < N_BEAM; b++) begin
    if (mask[b] && (data[2*b+:2] !== 2'(state) || data[16+b] !== 1'(rx_master[b])))
      $error(
          "[%0d] rx: beam %0d shadow state %0d master %0d, expected %0d and %0d",
          r_last_cyc,
          b,
          data[2*b+:2],
          data[16+b],
          state,
          rx_master[b]
      );
  end
endtask

task automatic rx_read64(input logic [15:0] addr_lo, output logic [63:0] value);
  logic [31:0] lo;
  logic [31:0] hi;
  reg_read(addr_lo, lo);
  reg_read(addr_lo + 16'd4, hi);
  value = {hi, lo};
endtask

// Push a command, tell the predictor and return its timestamp
task automatic rx_command(input int kind, input int beam, input bit immediate,
                          input logic [63:0] ts, input logic [31:0] arg0, input logic [31:0] arg1,
                          output logic [63:0] landed);
  logic [1:0] resp;
  logic [63:0] judged;
  logic [63:0] read_ts;
  longint unsigned judge_cyc;

  push_command(kind, beam, immediate, ts, arg0, arg1, resp);
  if (resp !== RESP_OKAY)
    $error(
        "[%0d] rx: command kind %0d beam %0d refused, response %0d", b_last_cyc, kind, beam, resp
    );

  // The judgement falls two cycles before BVALID, and an immediate command lands D_MIN later
  judge_cyc = longint'(b_last_cyc) - 2;
  if (!u_sink.filled(judge_cyc)) $error("[%0d] rx: judgement cycle out of the history", cyc_now());
  judged = u_sink.h_now[judge_cyc%RX_HIST];
  landed = immediate ? judged + D_MIN : ts;

  if (kind == KIND_SWAP && resp === RESP_OKAY) begin
    rx_swap_ts[rx_swap_n]   = landed;
    rx_swap_mask[rx_swap_n] = arg0;
    rx_swap_n++;
    for (int b = 0; b < N_BEAM; b++) if (arg0[b]) rx_master[b] ^= 1;
  end
  if (kind == KIND_NCO && resp === RESP_OKAY) begin
    rx_load_ts[rx_load_n]   = landed;
    rx_load_beam[rx_load_n] = beam;
    rx_load_freq[rx_load_n] = arg0;
    rx_load_rate[rx_load_n] = arg1;
    rx_load_n++;
  end

  // Compare with what the block recorded
  rx_read64(ADDR_LAST_INS_T_LO, read_ts);
  if (read_ts !== landed)
    $error("[%0d] rx: LAST_INS_T %0h, expected %0h", r_last_cyc, read_ts, landed);
  rx_read64(ADDR_LAST_INS_NOW_LO, read_ts);
  if (read_ts !== judged)
    $error(
        "[%0d] rx: LAST_INS_NOW %0h, now two cycles before BVALID was %0h",
        r_last_cyc,
        read_ts,
        judged
    );
endtask

// Swap the beams of a mask
task automatic rx_swap(input logic [31:0] mask, input bit immediate, input logic [63:0] ts,
                       output logic [63:0] landed);
  rx_command(KIND_SWAP, 0, immediate, ts, mask, 32'd0, landed);
  $display("[%0d] rx: swap of beams %0h at %0h", cyc_now(), mask, landed);
endtask

task automatic rx_nco_load(input int beam, input bit immediate, input logic [63:0] ts,
                           input logic [31:0] freq, input logic [31:0] rate,
                           output logic [63:0] landed);
  rx_command(KIND_NCO, beam, immediate, ts, freq, rate, landed);
  $display("[%0d] rx: NCO load of beam %0d, frequency %0d rate %0d at %0h", cyc_now(), beam,
           $signed(freq), $signed(rate), landed);
endtask

// Wait for a timestamp, refusing one that is far out
task automatic rx_wait_now(input logic [63:0] target);
  if (target > ts_now_model() + 64'd100000) begin
    $error("[%0d] rx: asked to wait for %0h, now is %0h", cyc_now(), target, ts_now_model());
    return;
  end
  while (ts_now_model() < target) @(posedge clk);
endtask

// Load the shadows of a beam mask, mark them ready, swap them in and wait out the guard
task automatic rx_swap_in(input logic [31:0] mask, input bit immediate, input int lead);
  logic [63:0] landed;
  int bank;
  for (int b = 0; b < N_BEAM; b++) begin
    if (mask[b]) begin
      bank = 1 - rx_master[b];
      rx_write_bank(bank, b);
    end
  end
  reg_write(ADDR_SHADOW_CTRL, mask & RX_BEAMS);
  rx_expect_shadow(mask, 1);
  rx_swap(mask, immediate, ts_now_model() + lead, landed);
  rx_master_flip_check(mask, landed);
endtask

// Check the queued, guard and free states around a swap
task automatic rx_master_flip_check(input logic [31:0] mask, input logic [63:0] landed);
  // Masters were flipped in the bench copy at the push, so compare queued against the old ones
  for (int b = 0; b < N_BEAM; b++) if (mask[b]) rx_master[b] ^= 1;
  if (ts_now_model() + 8 < landed - A_LEAD) rx_expect_shadow(mask, 2);
  for (int b = 0; b < N_BEAM; b++) if (mask[b]) rx_master[b] ^= 1;
  rx_wait_now(landed - A_LEAD + 2);
  rx_expect_shadow(mask, 3);
  rx_wait_now(landed - A_LEAD + GUARD_LEN + 4);
  rx_expect_shadow(mask, 0);
endtask

// Load every beam with a pattern and swap it in while the inputs are idle
task automatic rx_setup(input int kind, input int shift, input logic [35:0] value = '0);
  elem_idle();
  for (int b = 0; b < N_BEAM; b++) rx_fill_bank(1 - rx_master[b], b, kind, shift, value);
  rx_swap_in(RX_BEAMS, 1, 0);
  $display("[%0d] rx: setup done", cyc_now());
endtask

// Identity map with every built port enabled, as after reset
function automatic logic [31:0] rx_reset_map();
  logic [31:0] word = '0;
  for (int p = 0; p < N_BEAM; p++) begin
    word[2*p+:2] = 2'(p);
    word[8+p] = 1'b1;
  end
  word[23:16] = word[7:0];
  word[27:24] = word[11:8];
  return word;
endfunction

// Pick a map word with a random port order and random enables
function automatic logic [31:0] rx_random_map();
  int order[4];
  int pick;
  int swap;
  logic [31:0] word = '0;
  for (int p = 0; p < 4; p++) order[p] = p;
  for (int p = N_BEAM - 1; p > 0; p--) begin
    pick = $urandom_range(0, p);
    swap = order[p];
    order[p] = order[pick];
    order[pick] = swap;
  end
  for (int p = 0; p < N_BEAM; p++) begin
    word[2*p+:2] = 2'(order[p]);
    word[8+p] = ($urandom_range(0, 3) != 0);
  end
  word[8+$urandom_range(0, N_BEAM-1)] = 1'b1;
  word[23:16] = word[7:0];
  word[27:24] = word[11:8];
  return word;
endfunction

// Check the bench predictor saw work and no mismatch. The count given is for four beams and
// scales with N_BEAM.
task automatic rx_expect_compared(input longint unsigned four_beams);
  longint unsigned at_least = four_beams * N_BEAM / 4;
  $display("[%0d] rx: %0d samples compared, %0d in the window, %0d mismatches", cyc_now(),
           rx_compared, rx_window_compared, rx_mismatches);
  if (rx_compared < at_least)
    $error("rx: only %0d samples compared, expected at least %0d", rx_compared, at_least);
  if (rx_mismatches > RX_ERR_SHOWN) $error("rx: %0d mismatches in all", rx_mismatches);
endtask

// Check that the output phase advances by a bounded step on one port
task automatic rx_check_phase_steps(input int port, input real max_step_rad);
  real re0, im0, re1, im1, step, worst;
  int n;
  worst = 0.0;
  n = u_sink.cap_n[port];
  for (int k = 1; k < n; k++) begin
    if (u_sink.cap_tag[port][k] == u_sink.cap_tag[port][k-1] + 1) begin
      re0  = real'($signed(u_sink.cap_data[port][k-1][15:0]));
      im0  = real'($signed(u_sink.cap_data[port][k-1][31:16]));
      re1  = real'($signed(u_sink.cap_data[port][k][15:0]));
      im1  = real'($signed(u_sink.cap_data[port][k][31:16]));
      step = $atan2(im1 * re0 - re1 * im0, re1 * re0 + im1 * im0);
      if (step < 0) step = -step;
      if (step > worst) worst = step;
    end
  end
  $display("[%0d] rx: port %0d, %0d samples, largest phase step %0.6f rad, limit %0.6f", cyc_now(),
           port, n, worst, max_step_rad);
  if (n < 2) $error("rx: port %0d captured %0d samples", port, n);
  if (worst > max_step_rad)
    $error("rx: port %0d phase step %0.6f rad over the limit %0.6f", port, worst, max_step_rad);
endtask

// Read the ingest counters and compare with the sink's count
task automatic rx_expect_counters(input bit check_fs, input bit check_sat, input bit check_miss);
  logic [31:0] data;
  for (int e = 0; e < N_ELEM; e++) begin
    reg_read(elem_addr(e, OFS_FS_CNT), data);
    if (check_fs && data !== 32'(u_sink.fs_cnt[e]))
      $error("rx: element %0d FS_CNT %0d, expected %0d", e, data, u_sink.fs_cnt[e]);
    reg_read(elem_addr(e, OFS_SAT_CNT), data);
    if (check_sat && data !== 32'(u_sink.sat_cnt[e]))
      $error("rx: element %0d SAT_CNT %0d, expected %0d", e, data, u_sink.sat_cnt[e]);
    reg_read(elem_addr(e, OFS_MISS_CNT), data);
    if (check_miss && data !== 32'(u_sink.miss_cnt[e]))
      $error("rx: element %0d MISS_CNT %0d, expected %0d", e, data, u_sink.miss_cnt[e]);
  end
endtask

task automatic rx_expect_out_sat();
  logic [31:0] data;
  for (int b = 0; b < N_BEAM; b++) begin
    reg_read(beam_addr(b, OFS_OUT_SAT_CNT), data);
    $display("[%0d] rx: beam %0d OUT_SAT_CNT %0d, predicted %0d", cyc_now(), b, data,
             rx_out_sat[b]);
    if (data !== 32'(rx_out_sat[b]))
      $error("rx: beam %0d OUT_SAT_CNT %0d, expected %0d", b, data, rx_out_sat[b]);
  end
endtask

// Wait until the element inputs have been idle long enough to drain the pipeline
task automatic rx_drain();
  elem_idle();
  wait_cycles(L_RX + SKEW_MAX + 8);
endtask

// Single valid samples at known cycles, then random traffic
task automatic rx_test_latency();
  logic [31:0] data;
  logic [N_ELEM-1:0] mask;
  logic [32*N_ELEM-1:0] samples;
  longint unsigned sent_cyc;
  longint unsigned seen_cyc;
  int latency;
  int worst;

  reg_read(ADDR_CAP1, data);
  if (data[7:0] !== 8'(L_RX)) $error("rx: CAP1.L_RX %0d, expected %0d", data[7:0], L_RX);

  rx_setup(0, 16, {18'd0, 18'd65536});
  expect_outputs_per_valid(1);

  worst = -1;
  for (int n = 0; n < 6; n++) begin
    mask = (n % 2 == 0) ? '1 : N_ELEM'(1) << $urandom_range(0, N_ELEM - 1);
    for (int e = 0; e < N_ELEM; e++) samples[32*e+:32] = $urandom;

    // Drive one cycle of samples
    elem_manual(mask, samples);
    @(posedge clk);
    sent_cyc = cyc_now();
    elem_idle();
    u_sink.start_capture();
    wait_cycles(L_RX + 20);
    u_sink.stop_capture();

    if (u_sink.cap_n[0] != 1) begin
      $error("rx: one sample in cycle %0d gave %0d outputs on port 0", sent_cyc, u_sink.cap_n[0]);
    end else begin
      seen_cyc = u_sink.cap_cyc[0][0];
      latency  = int'(seen_cyc - sent_cyc);
      $display("[%0d] rx: sample in cycle %0d left in cycle %0d, latency %0d", cyc_now(), sent_cyc,
               seen_cyc, latency);
      if (latency != L_RX) $error("rx: latency %0d, expected %0d", latency, L_RX);
      if (latency > worst) worst = latency;
    end
    wait_cycles($urandom_range(1, 9));
  end
  if (worst != L_RX || worst > 48) $error("rx: worst latency %0d", worst);
  measure($sformatf("LATENCY %0d", L_RX));

  // Random traffic, every tag checked by the sink
  elem_random(70);
  wait_cycles(800);
  rx_drain();
  rx_expect_compared(300);
endtask

// Two swaps between banks with different shifts, timed or immediate
task automatic rx_test_swap(input bit immediate);
  logic [63:0] landed;
  logic [31:0] data;
  int bank;

  rx_setup(2, 13);
  elem_random(100);
  expect_outputs_per_valid(1);
  wait_cycles(50);

  // A write to the active bank must be refused
  reg_write(coef_addr(rx_master[0], 0, 0, 0), 32'h1, RESP_SLVERR);

  for (int n = 0; n < 2; n++) begin
    for (int b = 0; b < N_BEAM; b++) begin
      bank = 1 - rx_master[b];
      rx_fill_bank(bank, b, 2, (n == 0) ? 15 : 13);
      rx_write_bank(bank, b);
    end
    reg_write(ADDR_SHADOW_CTRL, RX_BEAMS);
    rx_expect_shadow(RX_BEAMS, 1);
    rx_swap(RX_BEAMS, immediate, ts_now_model() + 300, landed);
    rx_window_lo = landed - 40;
    rx_window_hi = landed + 40;
    rx_window_compared = 0;
    rx_master_flip_check(RX_BEAMS, landed);
    $display("[%0d] rx: %0d samples compared within 40 of the swap at %0h", cyc_now(),
             rx_window_compared, landed);
    if (rx_window_compared < 40 * N_BEAM)
      $error("rx: only %0d samples compared around the swap", rx_window_compared);
  end

  reg_read(ADDR_INT_STAT, data);
  if (!data[IRQ_SWAP_DONE]) $error("rx: INT_STAT.SWAP_DONE not set after swaps");

  rx_drain();
  rx_expect_compared(1000);
endtask

// NCO loads on a constant input, one frequency per beam, then an SFDR measurement
task automatic rx_test_sfdr(input logic [31:0] f0, input logic [31:0] f1, input logic [31:0] f2,
                            input logic [31:0] f3);
  logic [31:0] freq[4];
  logic [63:0] landed;
  logic [63:0] start;
  logic [31:0] data;
  localparam int COUNT = 4096;
  real max_step;
  real fabs;

  freq[0] = f0;
  freq[1] = f1;
  freq[2] = f2;
  freq[3] = f3;

  // One coefficient of about unit magnitude at 45 degrees on element 0
  rx_setup(0, 14, {18'd46341, 18'd46341});
  elem_const({16'd0, 16'd30000});
  expect_outputs_per_valid(1);

  start = ts_now_model() + 400;
  for (int b = 0; b < N_BEAM; b++) rx_nco_load(b, 0, start, freq[b], 32'd0, landed);
  rx_wait_now(start);
  for (int b = 0; b < N_BEAM; b++) begin
    reg_read(beam_addr(b, OFS_NCO_FREQ), data);
    if (data !== freq[b]) $error("rx: beam %0d NCO_FREQ %08h, expected %08h", b, data, freq[b]);
    reg_read(beam_addr(b, OFS_NCO_RATE), data);
    if (data !== 32'd0) $error("rx: beam %0d NCO_RATE %08h, expected 0", b, data);
  end

  rx_wait_now(start + L_RX + 4);
  u_sink.start_capture();
  rx_wait_now(start + L_RX + COUNT + 40);
  u_sink.stop_capture();

  for (int p = 0; p < N_BEAM; p++) begin
    measure($sformatf("SFDR %0d %0d %0d 90", p, start + 8, COUNT));
    fabs = real'($signed(freq[p]));
    if (fabs < 0) fabs = -fabs;
    max_step = 2.0 * 3.14159265358979 * fabs / 4294967296.0 + 0.001;
    rx_check_phase_steps(p, max_step);
  end

  rx_drain();
  rx_expect_compared(COUNT * N_BEAM);
endtask

// Frequency and rate loads on running NCOs, timed and immediate
task automatic rx_test_nco_continuity();
  logic [63:0] landed;
  logic [63:0] start;
  logic [31:0] data;
  logic [31:0] phase_first;
  longint unsigned read_first;
  longint unsigned read_span;
  longint advance;
  real limit;

  rx_setup(0, 14, {18'd0, 18'd65535});
  elem_const({16'd0, 16'd29000});
  expect_outputs_per_valid(1);
  u_sink.start_capture();

  // Run every beam at a different frequency, then load new frequencies and rates
  start = ts_now_model() + 300;
  for (int b = 0; b < N_BEAM; b++)
    rx_nco_load(b, 0, start + 8 * b, 32'($signed(1500000 - 900000 * b)), 32'd0, landed);
  rx_wait_now(start + 200);
  start = ts_now_model() + 300;
  for (int b = 0; b < N_BEAM; b++)
    rx_nco_load(b, 0, start + 3 * b, 32'($signed(-2000000 + 1200000 * b)), 32'($signed(
                (b % 2 == 0) ? 1073741824 : -536870912)), landed);
  rx_wait_now(start + 600);

  // Back to a fixed frequency at once on two beams
  rx_nco_load(0, 1, 0, 32'd2147484, 32'd0, landed);
  if (N_BEAM > 1) rx_nco_load(N_BEAM - 1, 1, 0, -32'sd2147484, 32'd0, landed);
  rx_wait_now(landed + 300);
  reg_read(beam_addr(0, OFS_NCO_FREQ), data);
  if (data !== 32'd2147484) $error("rx: NCO_FREQ %08h after the last load", data);
  reg_read(beam_addr(0, OFS_NCO_RATE), data);
  if (data !== 32'd0) $error("rx: NCO_RATE %08h after the last load", data);
  for (int b = 0; b < N_BEAM; b++) reg_read(beam_addr(b, OFS_NCO_PHASE), data);

  // Check that two phase reads 200 cycles apart differ by the frequency times their distance
  reg_read(beam_addr(0, OFS_NCO_PHASE), phase_first);
  read_first = cyc_now();
  repeat (200) @(posedge clk);
  reg_read(beam_addr(0, OFS_NCO_PHASE), data);
  read_span = cyc_now() - read_first;
  advance = longint'(data - phase_first);

  // Allow four cycles either way, because the master's ready delays move the read's end
  if (advance < longint'(read_span - 4) * 2147484 || advance > longint'(read_span + 4) * 2147484)
    $error("rx: NCO_PHASE advanced by %0d over about %0d cycles at 2147484 a cycle", advance, read_span);
  u_sink.stop_capture();

  // Phase steps stay within the largest frequency reached, 2.3 MHz
  limit = 2.0 * 3.14159265358979 * 2.4e6 / 400.0e6;
  for (int p = 0; p < N_BEAM; p++) rx_check_phase_steps(p, limit);

  rx_drain();
  rx_expect_compared(1000);
endtask

// Random valids with swaps and beam-map changes, one output per valid tag throughout
task automatic rx_test_one_per_valid();
  logic [63:0] landed;
  logic [63:0] map_ts;
  logic [31:0] word;
  int bank;

  rx_setup(2, 14);
  elem_random(55);
  elem_fault(1 % N_ELEM, 30, 0);
  elem_fault(2 % N_ELEM, 10, 0);
  expect_outputs_per_valid(1);
  wait_cycles(100);

  for (int n = 0; n < 4; n++) begin
    // New coefficients for some beams, the rest reuse the bank they had
    for (int b = 0; b < N_BEAM; b++) begin
      bank = 1 - rx_master[b];
      if (n % 2 == 0) begin
        rx_fill_bank(bank, b, 2, 12 + n);
        rx_write_bank(bank, b);
      end
    end
    reg_write(ADDR_SHADOW_CTRL, RX_BEAMS);

    // A map change on its own, then one together with the swap
    word   = rx_random_map();
    map_ts = ts_now_model() + 250;
    rx_command(KIND_MAP, 0, 0, map_ts, word, 32'd0, landed);
    $display("[%0d] rx: map %08h at %0h", cyc_now(), word, map_ts);
    word = rx_random_map();
    rx_swap(RX_BEAMS, 0, map_ts + 60, landed);
    rx_command(KIND_MAP, 0, 0, map_ts + 60, word, 32'd0, landed);
    $display("[%0d] rx: map %08h at %0h", cyc_now(), word, map_ts + 60);
    rx_master_flip_check(RX_BEAMS, map_ts + 60);
    reg_expect(ADDR_BEAM_MAP, word & 32'h0FFF_0FFF);
  end

  // Back to the reset map at once
  rx_command(KIND_MAP, 0, 1, 0, rx_reset_map(), 32'd0, landed);
  rx_wait_now(landed + 100);
  elem_fault(1 % N_ELEM, 0, 0);
  elem_fault(2 % N_ELEM, 0, 0);
  rx_drain();
  rx_expect_compared(1000);
endtask

// Skew alignment over 0 to 8
task automatic rx_test_skew();
  logic [N_ELEM-1:0] mask;
  logic [32*N_ELEM-1:0] samples;
  longint unsigned aligned_cyc;
  int skew_of[N_ELEM];
  logic [31:0] data;

  rx_setup(2, 12);
  for (int e = 0; e < N_ELEM; e++) begin
    skew_of[e] = (e * 5) % (SKEW_MAX + 1);
    reg_write(elem_addr(e, OFS_SKEW), 32'(skew_of[e]));
  end
  reg_write(elem_addr(0, OFS_SKEW), 32'd9, RESP_SLVERR);
  reg_expect(elem_addr(0, OFS_SKEW), 32'(skew_of[0]));
  expect_outputs_per_valid(1);

  // Samples that lead by their skew line up on one tag
  for (int e = 0; e < N_ELEM; e++) samples[32*e+:32] = $urandom;
  u_sink.start_capture();
  for (int d = SKEW_MAX; d >= 0; d--) begin
    for (int e = 0; e < N_ELEM; e++) mask[e] = (skew_of[e] == d);
    elem_manual(mask, samples);
    @(posedge clk);
  end
  aligned_cyc = cyc_now();
  elem_idle();
  wait_cycles(L_RX + 2 * SKEW_MAX);
  u_sink.stop_capture();
  if (u_sink.cap_n[0] != 1)
    $error("rx: aligned samples gave %0d outputs on port 0, expected 1", u_sink.cap_n[0]);
  else if (u_sink.cap_cyc[0][0] != aligned_cyc + L_RX)
    $error(
        "rx: aligned output in cycle %0d, expected %0d", u_sink.cap_cyc[0][0], aligned_cyc + L_RX
    );

  // Random traffic with gaps across the skews
  elem_random(65);
  wait_cycles(1200);
  rx_drain();
  for (int e = 0; e < N_ELEM; e++) reg_write(elem_addr(e, OFS_SKEW), 32'd0);
  rx_expect_compared(600);
endtask

// A dead element, a silent one, a disabled one and a lossy one, with the ingest counters
task automatic rx_test_dead_element();
  logic [31:0] data;
  int disabled;

  rx_setup(2, 13);
  disabled = (N_ELEM > 9) ? 9 : N_ELEM - 1;
  reg_write(ADDR_ELEM_EN, 32'((64'd1 << N_ELEM) - 1) & ~(32'd1 << disabled));
  reg_write(ADDR_CMD, 32'h2);
  wait_cycles(4);

  elem_plane_clear();
  elem_plane_source(20.0, 0.0, 3.0e-9, 1500.0);
  elem_plane_source(-41.0, -6.0, 11.0e-9, -800.0);
  elem_plane_waves(-9.0, 25.0, 12);
  elem_fault(3 % N_ELEM, 0, 2);
  elem_fault(5 % N_ELEM, 0, 1);
  elem_fault(7 % N_ELEM, 20, 0);
  elem_valid_percent(85);
  expect_outputs_per_valid(1);
  wait_cycles(1500);
  rx_drain();

  $display("[%0d] rx: %0d valid tags, element 3 missed %0d", cyc_now(), u_sink.valid_tags,
           u_sink.miss_cnt[3%N_ELEM]);
  if (u_sink.miss_cnt[3%N_ELEM] != u_sink.valid_tags || u_sink.valid_tags < 1000)
    $error("rx: the dead element should miss all %0d valid tags", u_sink.valid_tags);
  rx_expect_counters(1, 1, 1);

  // Clear and read zero
  reg_write(ADDR_CMD, 32'h2);
  wait_cycles(4);
  for (int e = 0; e < N_ELEM; e++) reg_expect(elem_addr(e, OFS_MISS_CNT), 32'd0);

  for (int e = 0; e < N_ELEM; e++) elem_fault(e, 0, 0);
  elem_valid_percent(100);
  reg_write(ADDR_ELEM_EN, 32'((64'd1 << N_ELEM) - 1));
  rx_expect_compared(1000);
endtask

// A strong interferer drives the converters into clipping
task automatic rx_test_interferer();
  logic [31:0] data;

  rx_setup(1, 26);
  for (int e = 0; e < N_ELEM; e += 3) reg_write(elem_addr(e, OFS_GAIN_I), 32'd81920);
  reg_write(elem_addr(1 % N_ELEM, OFS_GAIN_Q), 32'h3E000);
  reg_write(elem_addr(2 % N_ELEM, OFS_DC), {16'd300, -16'sd1200});

  // Beam 0 gets a small shift, so its combiner saturates
  rx_fill_bank(1 - rx_master[0], 0, 1, 3);
  rx_swap_in(32'd1, 1, 0);
  reg_write(ADDR_INT_STAT, 32'hFFFF_FFFF);
  reg_write(ADDR_CMD, 32'h2);
  wait_cycles(4);

  elem_plane_clear();
  elem_plane_source(10.0, 0.0, 0.0, 500.0);
  elem_plane_source(-35.0, 40.0, 7.0e-9, 0.0);
  elem_plane_waves(-42.0, 30.0, 16);
  expect_outputs_per_valid(1);
  wait_cycles(1500);
  rx_drain();

  $display("[%0d] rx: element 0 FS_CNT model %0d SAT_CNT model %0d", cyc_now(), u_sink.fs_cnt[0],
           u_sink.sat_cnt[0]);
  if (u_sink.fs_cnt[0] == 0) $error("rx: the interferer did not reach full scale");
  rx_expect_counters(1, 1, 1);
  rx_expect_out_sat();
  if (rx_out_sat[0] == 0) $error("rx: beam 0 was meant to saturate");
  reg_read(ADDR_INT_STAT, data);
  if (!data[IRQ_RX_SAT]) $error("rx: INT_STAT.RX_SAT not set");

  // Clear the status and the counters while idle
  reg_write(ADDR_INT_STAT, 32'(1) << IRQ_RX_SAT);
  reg_read(ADDR_INT_STAT, data);
  if (data[IRQ_RX_SAT]) $error("rx: INT_STAT.RX_SAT still set while idle");
  reg_write(ADDR_CMD, 32'h2);
  wait_cycles(4);
  rx_expect_counters(1, 1, 1);
  rx_expect_out_sat();

  for (int e = 0; e < N_ELEM; e++) begin
    reg_write(elem_addr(e, OFS_GAIN_I), 32'h10000);
    reg_write(elem_addr(e, OFS_GAIN_Q), 32'h0);
    reg_write(elem_addr(e, OFS_DC), 32'h0);
  end
  rx_expect_compared(1000);
endtask

// Receive reset and rst_n in the middle of traffic
task automatic rx_test_resets();
  logic [31:0] data;
  longint unsigned reset_cyc;

  rx_setup(2, 13);
  elem_random(80);
  expect_outputs_per_valid(1);
  wait_cycles(200);

  reg_write(ADDR_RESET, 32'h1);
  reset_cyc = longint'(b_last_cyc);
  reg_expect(ADDR_RESET, 32'h1, 32'h1);
  wait_cycles(RST_LEN + 4);
  reg_expect(ADDR_RESET, 32'h0, 32'h1);
  wait_cycles(300);

  // Full reset: the banks are unknown again until set up
  drive_rst_n(6);
  elem_idle();
  wait_cycles(RST_LEN + 4);
  reg_expect(ADDR_BEAM_MAP, rx_reset_map());
  reg_expect(ADDR_SHADOW_STATE, 32'h0);
  rx_setup(2, 12);
  elem_random(80);
  wait_cycles(300);
  rx_drain();
  rx_expect_compared(800);
endtask

// Timestamp load in the middle of traffic, then commands in the new time base
task automatic rx_test_ts_load();
  logic [63:0] landed;
  logic [63:0] load_value;
  logic [63:0] first;
  logic [31:0] lo;
  logic [31:0] hi;
  logic [31:0] data;
  longint unsigned sampled;

  rx_setup(2, 13);
  elem_random(90);
  expect_outputs_per_valid(1);
  rx_nco_load(0, 0, ts_now_model() + 200, 32'd1048576, 32'd0, landed);
  rx_wait_now(landed + 100);

  // A frame pulse without an armed load changes nothing
  first = ts_now_model();
  pulse_frame_sync();
  wait_cycles(D_LOAD + 4);
  if (ts_now_model() != first + D_LOAD + 5) $error("rx: time base moved on an unarmed frame pulse");

  // Arm and load
  load_value = {32'h0000_00A5, 32'($urandom)};
  reg_write(ADDR_TS_LOAD_LO, load_value[31:0]);
  reg_write(ADDR_TS_LOAD_HI, load_value[63:32]);
  reg_write(ADDR_CMD, 32'h1);
  wait_cycles(3);
  $display("[%0d] rx: frame pulse with a load of %0h armed", cyc_now(), load_value);
  pulse_frame_sync();
  wait_cycles(D_LOAD + 8);
  if (ts_now_model() < load_value || ts_now_model() > load_value + 64)
    $error("rx: time base model at %0h after a load of %0h", ts_now_model(), load_value);

  // Read the time base, sampled three cycles before RVALID, the high word latched by the low read
  reg_read(ADDR_TS_NOW_LO, lo);
  sampled = longint'(r_last_cyc) - 3;
  reg_read(ADDR_TS_NOW_HI, hi);
  if (!u_sink.filled(sampled) || {hi, lo} !== u_sink.h_now[sampled%RX_HIST])
    $error(
        "rx: TS_NOW %0h, the model has %0h in cycle %0d",
        {
          hi, lo
        },
        u_sink.h_now[sampled%RX_HIST],
        sampled
    );
  reg_read(ADDR_INT_STAT, data);
  if (!data[IRQ_TS_LOADED]) $error("rx: INT_STAT.TS_LOADED not set after the load");
  reg_expect(ADDR_CMD, 32'h0, 32'h1);

  // Commands in the new time base
  rx_nco_load(N_BEAM - 1, 0, ts_now_model() + 200, -32'sd1048576, 32'd65536, landed);
  for (int b = 0; b < N_BEAM; b++) rx_fill_bank(1 - rx_master[b], b, 2, 14);
  rx_swap_in(RX_BEAMS, 0, 400);
  rx_drain();
  rx_expect_compared(1000);
endtask

// Every ingest and output counter runs into its ceiling
task automatic rx_test_counter_saturation();
  logic [31:0] data;

  rx_setup(0, 0, {18'd0, 18'd131071});
  reg_write(elem_addr(1, OFS_GAIN_I), 32'h1FFFF);
  reg_write(ADDR_CMD, 32'h2);
  wait_cycles(4);

  elem_fault(2, 0, 2);
  elem_const({16'h7FFF, 16'h7FFF});
  expect_outputs_per_valid(1);
  wait_cycles(65535 + 500);
  rx_drain();

  reg_expect(elem_addr(0, OFS_FS_CNT), 32'd65535);
  reg_expect(elem_addr(1, OFS_SAT_CNT), 32'd65535);
  reg_expect(elem_addr(2, OFS_MISS_CNT), 32'd65535);
  reg_expect(beam_addr(0, OFS_OUT_SAT_CNT), 32'd65535);
  rx_expect_counters(1, 1, 1);
  rx_expect_out_sat();

  reg_write(ADDR_CMD, 32'h2);
  wait_cycles(4);
  reg_expect(elem_addr(0, OFS_FS_CNT), 32'd0);
  reg_expect(beam_addr(0, OFS_OUT_SAT_CNT), 32'd0);
  elem_fault(2, 0, 0);
  reg_write(elem_addr(1, OFS_GAIN_I), 32'h10000);
  rx_expect_compared(60000);
endtask

// Random settings, coefficients, shifts, NCO loads, maps and valids
task automatic rx_test_random(input int rounds);
  logic [63:0] landed;
  logic [63:0] ts;
  logic [31:0] word;
  logic [31:0] freq;
  logic [31:0] rate;
  int bank;
  int choice;

  // Vary the AXI channel order and ready delays throughout
  axil_order = 3;
  axil_ready_random = 1'b1;

  // Static settings while idle
  elem_idle();
  wait_cycles(RST_LEN);
  for (int e = 0; e < N_ELEM; e++) begin
    reg_write(elem_addr(e, OFS_SKEW), 32'($urandom_range(0, SKEW_MAX)));
    reg_write(elem_addr(e, OFS_DC), {16'($signed(9'($urandom))), 16'($signed(9'($urandom)))});
    reg_write(elem_addr(e, OFS_GAIN_I), 32'(65536 + $signed(13'($urandom))));
    reg_write(elem_addr(e, OFS_GAIN_Q), 32'(18'($signed(12'($urandom)))));
  end
  reg_write(ADDR_ELEM_EN, 32'((64'd1 << N_ELEM) - 1) & ~(32'd1 << $urandom_range(0, N_ELEM - 1)));

  for (int b = 0; b < N_BEAM; b++)
    rx_fill_bank(1 - rx_master[b], b, $urandom_range(1, 2), $urandom_range(10, 20));
  rx_swap_in(RX_BEAMS, 1, 0);

  elem_random($urandom_range(30, 100));
  for (int e = 0; e < N_ELEM; e++)
    if ($urandom_range(0, 4) == 0) elem_fault(e, $urandom_range(5, 50), 0);
  expect_outputs_per_valid(1);

  for (int n = 0; n < rounds; n++) begin
    choice = $urandom_range(0, 3);
    ts = ts_now_model() + $urandom_range(200, 400);
    case (choice)
      0: begin
        word = '0;
        for (int b = 0; b < N_BEAM; b++) begin
          if ($urandom_range(0, 1) || b == N_BEAM - 1) begin
            word[b] = 1'b1;
            bank = 1 - rx_master[b];
            rx_fill_bank(bank, b, $urandom_range(1, 2), $urandom_range(8, 22));
            rx_write_bank(bank, b);
          end
        end
        reg_write(ADDR_SHADOW_CTRL, word);
        ts = ts_now_model() + $urandom_range(150, 300);
        rx_swap(word, $urandom_range(0, 1), ts, landed);
        rx_master_flip_check(word, landed);
      end
      1: begin
        for (int b = 0; b < N_BEAM; b++) begin
          freq = 32'($urandom_range(0, 4294966) - 2147483);
          rate = 32'($urandom_range(0, 1073741824) - 536870912);
          rx_nco_load(b, $urandom_range(0, 3) == 0, ts_now_model() + $urandom_range(150, 250), freq,
                      rate, landed);
        end
        rx_wait_now(landed + 50);
      end
      2: begin
        word = rx_random_map();
        rx_command(KIND_MAP, 0, $urandom_range(0, 1), ts, word, 32'd0, landed);
        $display("[%0d] rx: map %08h at %0h", cyc_now(), word, landed);
        rx_wait_now(landed + 40);
      end
      default: begin
        elem_random($urandom_range(10, 100));
        wait_cycles($urandom_range(100, 300));
      end
    endcase
  end

  rx_drain();
  for (int e = 0; e < N_ELEM; e++) elem_fault(e, 0, 0);
  rx_expect_counters(1, 1, 1);
  rx_expect_out_sat();
  rx_expect_compared(500);
endtask

// DC, GAIN, SKEW, ELEM_EN and MAST_IDX changed while random traffic flows through them
task automatic rx_test_static_live(input int rounds);
  int order[$];
  int chosen[3];
  int elem;
  int beam;
  int kind;
  int writes;
  int skew;
  int skew_of[N_ELEM];
  logic [N_ELEM-1:0] enable;
  logic [15:0] addr;
  logic [31:0] value;
  logic [31:0] data;

  if (N_ELEM < 3) begin
    rx_fail("needs three elements or more");
    return;
  end
  axil_order = 3;
  axil_ready_random = 1'b1;
  rx_setup(2, 17);
  for (int e = 0; e < N_ELEM; e++) begin
    skew_of[e] = 0;
    order.push_back(e);
  end
  order.shuffle();
  for (int k = 0; k < 3; k++) chosen[k] = order[k];
  enable = '1;
  $display("[%0d] rx: static settings of elements %0d, %0d and %0d change under traffic",
           cyc_now(), chosen[0], chosen[1], chosen[2]);

  // Settled traffic for the bench predictor
  elem_random(80);
  expect_outputs_per_valid(1);
  wait_cycles(300);

  // The bench predictor and the sink's valid check assume settings fixed over a sample's
  // flight, so they stand aside and the model checks every sample of the rounds.
  expect_outputs_per_valid(0);
  rx_predict_on = 0;
  wait_cycles(L_RX + SKEW_MAX + N_TAP + 4);

  for (int round = 0; round < rounds; round++) begin
    elem_random(round % 3 == 0 ? 100 : (round % 3 == 1 ? 60 : 25));
    writes = $urandom_range(1, 4);
    for (int w = 0; w < writes; w++) begin
      elem = chosen[$urandom_range(0, 2)];
      kind = $urandom_range(0, 5);
      case (kind)
        0: begin
          addr  = elem_addr(elem, OFS_DC);
          value = {16'($signed(11'($urandom))), 16'($signed(11'($urandom)))};
        end
        1: begin
          addr  = elem_addr(elem, OFS_GAIN_I);
          value = 32'(65536 + $signed(14'($urandom)));
        end
        2: begin
          addr  = elem_addr(elem, OFS_GAIN_Q);
          value = 32'(18'($signed(14'($urandom))));
        end
        3: begin
          do skew = $urandom_range(0, SKEW_MAX); while (skew == skew_of[elem]);
          skew_of[elem] = skew;
          addr = elem_addr(elem, OFS_SKEW);
          value = 32'(skew);
        end
        4: begin
          enable[elem] = ~enable[elem];
          addr = ADDR_ELEM_EN;
          value = 32'(enable);
        end
        default: begin
          beam  = $urandom_range(0, N_BEAM - 1);
          addr  = beam_addr(beam, OFS_BEAM_CFG);
          value = {16'd0, 8'($urandom_range(0, N_MAST - 1)), 8'd0};
        end
      endcase
      reg_write(addr, value);
      $display("[%0d] rx: round %0d, change %0d: %04h = %08h, BVALID in %0d", cyc_now(), round, w,
               addr, value, b_last_cyc);
      wait_cycles($urandom_range(0, 1) ? $urandom_range(0, 6) : $urandom_range(7, 40));
    end

    // Keep each round's samples in flight apart from the next round's
    wait_cycles(L_RX + SKEW_MAX + N_TAP + $urandom_range(0, 60));
  end

  // Settled traffic again, then the counters of the changed elements
  rx_drain();
  rx_predict_on = 1;
  elem_random(70);
  expect_outputs_per_valid(1);
  wait_cycles(400);
  rx_drain();
  for (int k = 0; k < 3; k++) begin
    reg_read(elem_addr(chosen[k], OFS_FS_CNT), data);
    reg_read(elem_addr(chosen[k], OFS_SAT_CNT), data);
    reg_read(elem_addr(chosen[k], OFS_MISS_CNT), data);
  end
  rx_expect_compared(500);
endtask

// Each test body runs in a process of its own. Some simulators inline every task into its caller,
// and one process holding all tests grows too large to compile.
int rx_run_id = -1;
bit rx_run_done = 0;

initial begin
  wait (rx_run_id == 0);
  rx_test_latency();
  rx_run_done = 1;
end

initial begin
  wait (rx_run_id == 1);
  rx_test_swap(0);
  rx_run_done = 1;
end

initial begin
  wait (rx_run_id == 2);
  rx_test_swap(1);
  rx_run_done = 1;
end

initial begin
  wait (rx_run_id == 3);
  rx_test_sfdr(32'd2097152, -32'sd2097152, 32'd1048576, -32'sd1048576);
  rx_run_done = 1;
end

initial begin
  wait (rx_run_id == 4);
  rx_test_sfdr(32'd2147484, -32'sd2147484, 32'd429497, -32'sd1288490);
  rx_run_done = 1;
end

initial begin
  wait (rx_run_id == 5);
  rx_test_nco_continuity();
  rx_run_done = 1;
end

initial begin
  wait (rx_run_id == 6);
  rx_test_one_per_valid();
  rx_run_done = 1;
end

initial begin
  wait (rx_run_id == 7);
  rx_test_skew();
  rx_run_done = 1;
end

initial begin
  wait (rx_run_id == 8);
  rx_test_dead_element();
  rx_run_done = 1;
end

initial begin
  wait (rx_run_id == 9);
  rx_test_interferer();
  rx_run_done = 1;
end

initial begin
  wait (rx_run_id == 10);
  rx_test_resets();
  rx_run_done = 1;
end

initial begin
  wait (rx_run_id == 11);
  rx_test_ts_load();
  rx_run_done = 1;
end

initial begin
  wait (rx_run_id == 12);
  rx_test_random(12);
  rx_run_done = 1;
end

initial begin
  wait (rx_run_id == 13);
  rx_test_random(8);
  rx_run_done = 1;
end

initial begin
  wait (rx_run_id == 14);
  rx_test_random(5);
  rx_run_done = 1;
end

initial begin
  wait (rx_run_id == 15);
  rx_test_counter_saturation();
  rx_run_done = 1;
end

initial begin
  wait (rx_run_id == 16);
  rx_test_static_live(20);
  rx_run_done = 1;
end

task automatic run_rx_test(input string name, output bit found);
  int id;
  case (name)
    "rx_latency": id = 0;
    "rx_swap_timed": id = 1;
    "rx_swap_immediate": id = 2;
    "rx_sfdr_coherent": id = 3;
    "rx_sfdr_edge": id = 4;
    "rx_nco_continuity": id = 5;
    "rx_one_per_valid": id = 6;
    "rx_skew": id = 7;
    "rx_dead_element": id = 8;
    "rx_interferer": id = 9;
    "rx_resets": id = 10;
    "rx_ts_load": id = 11;
    "rx_random": id = 12;
    "rx_random_rinit": id = 13;
    "rx_sweep": id = 14;
    "rx_counter_saturation": id = 15;
    "rx_static_live": id = 16;
    default: id = -1;
  endcase
  found = (id >= 0);
  if (found) begin
    rx_run_id = id;
    wait (rx_run_done);
  end
endtask
