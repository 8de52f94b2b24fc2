// Landshut-BF tx tests

localparam int L_TX = 25;
localparam int TX_LAT_LIMIT = 48;
localparam int TX_IRQ_UNDERFLOW = 7;
localparam int TX_FREE = 0;
localparam logic [31:0] TX_BEAMS = 32'((1 << N_BEAM) - 1);

// Transmit path watch, sampled at each rising edge for the cycle that ended
bit tx_watch_on = 0;
longint tx_impulse_in = -1;
longint tx_impulse_out = -1;
int tx_latency_max = -1;
int tx_latency_count = 0;
longint unsigned tx_out_samples = 0;
longint unsigned tx_sat_samples = 0;
longint unsigned tx_ready_cycles = 0;
logic [N_BEAM-1:0] tx_ready_seen[longint unsigned];
int tx_write_lat = -1;
int tx_errors = 0;

always @(posedge clk) begin
  longint unsigned cycle;
  logic signed [15:0] part;

  if (tx_watch_on && rst_n && u_log.cyc > 0) begin
    cycle = u_log.cyc - 1;
    if (s_tx_tready !== '0 && s_tx_tready !== '1)
      tx_fail($sformatf("s_tx_tready %b differs between ports", s_tx_tready));
    if (s_tx_tready === '1) tx_ready_cycles++;
    tx_ready_seen[cycle] = s_tx_tready;
    if (m_elem_tvalid !== '0 && m_elem_tvalid !== '1)
      tx_fail($sformatf("m_elem_tvalid %b differs between elements", m_elem_tvalid));

    // Impulse latency: first nonzero sample taken, first nonzero element sample after it
    if (tx_impulse_in < 0) begin
      for (int p = 0; p < N_BEAM; p++)
      if (s_tx_tready[p] && s_tx_tvalid[p] && s_tx_tdata[32*p+:32] != '0)
        tx_impulse_in = longint'(cycle);
    end else if (tx_impulse_out < 0 && m_elem_tvalid === '1 && m_elem_tdata != '0) begin
      tx_impulse_out = longint'(cycle);
    end

    // Output samples and saturated parts
    if (m_elem_tvalid === '1) begin
      tx_out_samples++;
      for (int e = 0; e < 2 * N_ELEM; e++) begin
        part = m_elem_tdata[16*e+:16];
        if (part == 16'sh7FFF || part == -16'sh8000) tx_sat_samples++;
      end
    end
  end
end

function automatic void tx_fail(string msg);
  tx_errors++;
  if (tx_errors <= 20) $error("[%0d] tx: %s", cyc_now(), msg);
endfunction

// Register access

task automatic tx_wr(input logic [15:0] addr, input logic [31:0] data,
                     input logic [1:0] expect_resp = RESP_OKAY);
  reg_write(addr, data, expect_resp);
endtask

task automatic tx_learn_write_lat();
  longint unsigned start;
  logic [1:0] resp;
  start = cyc_now();
  axil_write(ADDR_INT_STAT, 32'd0, 4'hF, resp);
  tx_write_lat = int'(longint'(b_last_cyc) - longint'(start));
endtask

// Write so that BVALID rises in a given cycle
task automatic tx_wr_at(input logic [15:0] addr, input logic [31:0] data,
                        input longint unsigned b_cycle);
  logic [1:0] resp;
  if (tx_write_lat < 0) tx_learn_write_lat();
  if (cyc_now() > b_cycle - tx_write_lat)
    tx_fail($sformatf("write for cycle %0d too late", b_cycle));
  while (cyc_now() < b_cycle - tx_write_lat) @(posedge clk);
  axil_write(addr, data, 4'hF, resp);
  if (resp !== RESP_OKAY) tx_fail($sformatf("write %04h response %0d", addr, resp));
  if (longint'(b_last_cyc) != b_cycle)
    tx_fail($sformatf("write %04h meant for cycle %0d, BVALID in %0d", addr, b_cycle, b_last_cyc));
endtask

task automatic tx_read(input logic [15:0] addr, output logic [31:0] data);
  reg_read(addr, data);
endtask

// Shadow bank of a beam, after waiting for it to be free
task automatic tx_wait_free(input int beam, output int bank);
  logic [31:0] state;
  int polls = 0;
  forever begin
    tx_read(ADDR_SHADOW_STATE, state);
    if (state[2*beam+:2] == 2'(TX_FREE)) break;
    polls++;
    if (polls > 200) begin
      tx_fail($sformatf("shadow of beam %0d never free, state %08h", beam, state));
      break;
    end
    wait_cycles(16);
  end
  bank = 1 - int'(state[16+beam]);
endtask

// Fill a beam's shadow with random coefficients of a given width and a transmit gain
task automatic tx_fill_shadow(input int beam, input int coef_bits, input int share, input int mant,
                              input int gain_shift);
  int bank;
  logic [17:0] value;
  tx_wait_free(beam, bank);
  for (int e = 0; e < N_ELEM; e++) begin
    for (int k = 0; k < N_TAP; k++) begin
      if ($urandom_range(99) >= share) continue;
      for (int part = 0; part < 2; part++) begin
        value = 18'($urandom);
        if (coef_bits < 18) begin
          value = value & 18'((1 << coef_bits) - 1);
          if (value[coef_bits-1]) value = value | ~18'((1 << coef_bits) - 1);
        end
        tx_wr(coef_addr(bank, beam, e, k) + 16'(4 * part), 32'(value));
      end
    end
  end
  tx_wr(beam_addr(beam, bank ? OFS_SHIFT1 : OFS_SHIFT0), {
        8'd0, 8'(mant), 3'd0, 5'(gain_shift), 3'd0, 5'($urandom_range(0, 20))});
endtask

// One coefficient set to a value and every other zero
task automatic tx_fill_single(input int beam, input int elem, input int tap, input logic [17:0] ci,
                              input int mant, input int gain_shift);
  int bank;
  tx_wait_free(beam, bank);
  for (int e = 0; e < N_ELEM; e++) begin
    for (int k = 0; k < N_TAP; k++) begin
      tx_wr(coef_addr(bank, beam, e, k), (e == elem && k == tap) ? 32'(ci) : 32'd0);
      tx_wr(coef_addr(bank, beam, e, k) + 16'd4, 32'd0);
    end
  end
  tx_wr(beam_addr(beam, bank ? OFS_SHIFT1 : OFS_SHIFT0), {8'd0, 8'(mant), 3'd0, 5'(gain_shift), 8'd0
        });
endtask

task automatic tx_command(input int kind, input int beam, input logic [63:0] ts,
                          input logic [31:0] arg0, input logic [31:0] arg1);
  logic [1:0] resp;
  push_command(kind, beam, 0, ts, arg0, arg1, resp);
  if (resp !== RESP_OKAY)
    tx_fail($sformatf("command kind %0d beam %0d at %0h refused", kind, beam, ts));
endtask

// Random permutation of the beams for the ports, with random transmit enables
function automatic logic [31:0] tx_random_map(bit all_tx);
  int perm[4];
  int j;
  int swap;
  logic [31:0] word = '0;
  for (int b = 0; b < 4; b++) perm[b] = b;
  for (int b = N_BEAM - 1; b > 0; b--) begin
    j = $urandom_range(0, b);
    swap = perm[b];
    perm[b] = perm[j];
    perm[j] = swap;
  end
  for (int p = 0; p < N_BEAM; p++) begin
    word[2*p+:2] = 2'(perm[p]);
    word[8+p] = 1'b1;
    word[16+2*p+:2] = 2'(perm[p]);
    word[24+p] = all_tx ? 1'b1 : 1'($urandom_range(0, 1));
  end
  return word;
endfunction

// Static transmit settings, written while the path is idle
task automatic tx_random_static();
  for (int e = 0; e < N_ELEM; e++) begin
    tx_wr(elem_addr(e, OFS_TX_CAL_I), 32'(18'($urandom_range(40000, 90000))));
    tx_wr(elem_addr(e, OFS_TX_CAL_Q), 32'(18'($urandom_range(0, 60000) - 30000)));
  end
  for (int b = 0; b < N_BEAM; b++) tx_wr(beam_addr(b, OFS_BEAM_CFG), 32'($urandom_range(0, 1)));
endtask

task automatic tx_enable(input bit on);
  tx_wr(ADDR_CTRL, on ? 32'h2 : 32'h0);
endtask

task automatic tx_modem_random(input int percent, input int bits);
  for (int p = 0; p < N_BEAM; p++) u_modem.set_random(p, percent, bits);
  u_modem.set_enable(1);
endtask

// Swap every beam, change the map and load NCOs around one timestamp
task automatic tx_timed_round(input int round, input int coef_share, input bit same_ts);
  logic [63:0] t;
  logic [31:0] map_word;
  logic [63:0] t_map;
  int beam;

  for (int b = 0; b < N_BEAM; b++)
    tx_fill_shadow(b, $urandom_range(12, 18), coef_share, $urandom_range(32, 255), $urandom_range(
                   22, 25));
  tx_wr(ADDR_SHADOW_CTRL, TX_BEAMS);
  t = ts_now_model() + 400;
  map_word = tx_random_map(round == 0);
  t_map = same_ts ? t : t + 64'($urandom_range(1, 40));
  tx_command(KIND_SWAP, 0, t, TX_BEAMS, 32'd0);
  tx_command(KIND_MAP, 0, t_map, map_word, 32'd0);
  beam = $urandom_range(0, N_BEAM - 1);
  tx_command(KIND_NCO, beam, t + 64'($urandom_range(0, 30)), 32'($urandom_range(0, 4000000
             ) - 2000000), $urandom);
  $display("[%0d] tx: round %0d swap at %0h, map %08h at %0h, NCO of beam %0d", cyc_now(), round,
           t, map_word, t_map, beam);
  while (ts_now_model() < t_map + 200) @(posedge clk);
endtask

task automatic tx_report(input string name);
  $display("[%0d] tx: %s: %0d output cycles, %0d saturated parts, %0d ready cycles, %0d errors",
           cyc_now(), name, tx_out_samples, tx_sat_samples, tx_ready_cycles, tx_errors);
  for (int p = 0; p < N_BEAM; p++)
    $display(
        "[%0d] tx: port %0d took %0d samples, %0d underflows",
        cyc_now(),
        p,
        u_modem.accepted[p],
        u_modem.underflows[p]
    );
endtask

task automatic tx_start();
  tx_watch_on = 1;
  u_modem.clear_counts();
  tx_wr(ADDR_INT_SIG_EN, 32'd1 << TX_IRQ_UNDERFLOW);
endtask

// Tests

// Random traffic with underflow on every port through swaps, maps and NCO loads
task automatic tx_test_random();
  logic [31:0] data;
  tx_start();
  tx_random_static();
  tx_modem_random(85, 14);
  tx_enable(1);
  for (int round = 0; round < 4; round++) begin
    tx_timed_round(round, round == 0 ? 100 : 50, round == 2);
    tx_read(ADDR_INT_STAT, data);
    tx_wr(ADDR_INT_STAT, 32'd1 << TX_IRQ_UNDERFLOW);
  end
  for (int p = 0; p < N_BEAM; p++)
    if (u_modem.underflows[p] == 0) tx_fail($sformatf("port %0d never underflowed", p));
  wait_cycles(100);
  tx_report("random");
endtask

// Latency of impulses on every port, also the CAP1 field
task automatic tx_test_latency();
  logic [31:0] cap1;
  int latency;
  tx_start();
  for (int b = 0; b < N_BEAM; b++) tx_fill_single(b, b % N_ELEM, 0, 18'h10000, 128, 24);
  tx_wr(ADDR_SHADOW_CTRL, TX_BEAMS);
  tx_command(KIND_SWAP, 0, ts_now_model() + 100, TX_BEAMS, 32'd0);
  wait_cycles(150);
  for (int p = 0; p < N_BEAM; p++) u_modem.set_zero(p);
  u_modem.set_enable(1);
  tx_enable(1);
  for (int p = 0; p < N_BEAM; p++) begin
    wait_cycles(60);
    tx_impulse_in  = -1;
    tx_impulse_out = -1;
    u_modem.fire_impulse(p, 32'h1000_4000);
    wait_cycles(TX_LAT_LIMIT + 20);
    if (tx_impulse_in < 0 || tx_impulse_out < 0) begin
      tx_fail($sformatf("impulse on port %0d: in %0d out %0d", p, tx_impulse_in, tx_impulse_out));
      continue;
    end
    latency = int'(tx_impulse_out - tx_impulse_in);
    $display("[%0d] tx: impulse on port %0d taken in %0d, out in %0d, latency %0d", cyc_now(), p,
             tx_impulse_in, tx_impulse_out, latency);
    if (latency > tx_latency_max) tx_latency_max = latency;
    tx_latency_count++;
    if (latency > TX_LAT_LIMIT) tx_fail($sformatf("latency %0d over %0d", latency, TX_LAT_LIMIT));
  end
  tx_read(ADDR_CAP1, cap1);
  $display("[%0d] tx: CAP1 %08h, L_TX field %0d", cyc_now(), cap1, cap1[15:8]);
  if (tx_latency_count == N_BEAM) measure($sformatf("TX_LATENCY %0d", tx_latency_max));
  else measure("TX_LATENCY none");
  tx_report("latency");
endtask

// A swap, a map change and an NCO load on their own transmit samples, then a swap and
// a map change with one timestamp
task automatic tx_test_timed();
  tx_start();
  tx_modem_random(100, 15);
  tx_enable(1);
  tx_timed_round(0, 100, 0);
  tx_timed_round(1, 100, 1);
  tx_timed_round(2, 30, 1);
  tx_report("timed");
endtask

// Transmit reset in mid-traffic, with a sample and a register access in the first cycle after
task automatic tx_test_reset();
  longint unsigned start;
  logic [63:0] t_start;
  logic [31:0] data;
  tx_start();
  tx_random_static();
  tx_modem_random(90, 14);
  tx_enable(1);
  tx_timed_round(0, 100, 0);
  for (int b = 0; b < N_BEAM; b++) tx_fill_shadow(b, 16, 50, 200, 24);
  tx_wr(ADDR_SHADOW_CTRL, TX_BEAMS);
  start   = cyc_now() + 200;
  t_start = ts_now_model() + 200;

  // A map change on a sample in flight at the reset, a swap on a sample inside it
  tx_command(KIND_MAP, 0, t_start - 5, tx_random_map(1), 32'd0);
  tx_command(KIND_SWAP, 0, t_start + 6, TX_BEAMS, 32'd0);
  tx_wr_at(ADDR_RESET, 32'd2, start);
  tx_wr_at(ADDR_INT_STAT, 32'd1 << TX_IRQ_UNDERFLOW, start + RST_LEN);
  wait_cycles(2);
  for (longint unsigned c = start; c < start + RST_LEN; c++)
    if (tx_ready_seen.exists(c) && tx_ready_seen[c] !== '0)
      tx_fail($sformatf("tready %b in reset cycle %0d", tx_ready_seen[c], c));
  if (!tx_ready_seen.exists(start + RST_LEN) || tx_ready_seen[start+RST_LEN] !== '1)
    tx_fail("tready not high in the first cycle after the reset");
  tx_read(ADDR_RESET, data);
  if (data[1] !== 1'b0) tx_fail($sformatf("RESET reads %08h after the reset", data));
  wait_cycles(300);
  tx_timed_round(1, 50, 1);
  tx_report("reset");
endtask

// Receive and transmit together through swaps and map changes
task automatic tx_test_rx_tx();
  tx_start();
  tx_random_static();
  elem_random(90);
  tx_modem_random(90, 14);
  tx_enable(1);
  for (int round = 0; round < 3; round++) tx_timed_round(round, 60, round == 1);
  tx_report("rx and tx");
endtask

// Banks with different transmit gains per beam, and saturating elements
task automatic tx_test_gain();
  tx_start();
  for (int p = 0; p < N_BEAM; p++)
    u_modem.set_tone(p, 0.01 * real'(p + 1), 12000.0 + 5000.0 * real'(p));
  u_modem.set_enable(1);
  tx_enable(1);
  for (int round = 0; round < 3; round++) begin
    logic [63:0] t;
    for (int b = 0; b < N_BEAM; b++)
    tx_fill_shadow(b, 16, 100, (b + round) % 2 ? 255 : 40 + 30 * b, 23 + (b + round) % 3);
    tx_wr(ADDR_SHADOW_CTRL, TX_BEAMS);
    t = ts_now_model() + 300;
    tx_command(KIND_SWAP, 0, t, TX_BEAMS, 32'd0);
    while (ts_now_model() < t + 300) @(posedge clk);
  end
  if (tx_sat_samples == 0) tx_fail("no element sample saturated");
  tx_report("gain");
endtask

// CTRL.TX_EN switches tready on the write's BVALID cycle, taken samples drain
task automatic tx_test_enable();
  longint unsigned at;
  tx_start();
  tx_modem_random(95, 15);
  tx_timed_round(0, 100, 0);
  for (int k = 0; k < 6; k++) begin
    at = cyc_now() + 40 + 64'($urandom_range(0, 30));
    tx_wr_at(ADDR_CTRL, (k % 2 == 0) ? 32'h2 : 32'h0, at);
    wait_cycles(2);
    if (tx_ready_seen[at] !== ((k % 2 == 0) ? '1 : '0) || tx_ready_seen[at-1] !== ((k % 2 == 0) ? '0 : '1))
      tx_fail($sformatf(
              "tready %b, %b around the TX_EN write in cycle %0d",
              tx_ready_seen[at-1],
              tx_ready_seen[at],
              at
              ));
    wait_cycles($urandom_range(5, 80));
  end
  tx_enable(1);
  tx_timed_round(1, 50, 1);
  tx_report("enable");
endtask

// Parameter sweep: random traffic at one build
task automatic tx_test_sweep();
  tx_start();
  tx_random_static();
  tx_modem_random(80, 15);
  tx_enable(1);
  for (int round = 0; round < 2; round++) tx_timed_round(round, 100, round == 1);
  tx_report("sweep");
endtask

// Fill a beam's shadow with 16-bit coefficients and a gain and receive shift that differ
// from those of its active bank
task automatic tx_fill_distinct(input int beam, inout int mant[4][2], inout int gain_shift[4][2],
                                inout int rx_shift[4][2]);
  int bank;
  int other;
  logic [17:0] value;
  tx_wait_free(beam, bank);
  other = 1 - bank;
  for (int e = 0; e < N_ELEM; e++) begin
    for (int k = 0; k < N_TAP; k++) begin
      for (int part = 0; part < 2; part++) begin
        value = 18'($urandom & 32'hFFFF);
        if (value[15]) value = value | 18'h30000;
        tx_wr(coef_addr(bank, beam, e, k) + 16'(4 * part), 32'(value));
      end
    end
  end
  do mant[beam][bank] = $urandom_range(64, 255); while (mant[beam][bank] == mant[beam][other]);
  do gain_shift[beam][bank] = $urandom_range(23, 25);
  while (gain_shift[beam][bank] == gain_shift[beam][other]);
  do rx_shift[beam][bank] = $urandom_range(14, 20); while (rx_shift[beam][bank] == rx_shift[beam][other]);
  tx_wr(beam_addr(beam, bank ? OFS_SHIFT1 : OFS_SHIFT0), {
        8'd0, 8'(mant[beam][bank]), 3'd0, 5'(gain_shift[beam][bank]), 3'd0, 5'(rx_shift[beam][bank])});
endtask

// Beams on different active banks: swaps of some beams only, each on its own sample
task automatic tx_test_beam_selects();
  int mant[4][2];
  int gain_shift[4][2];
  int rx_shift[4][2];
  int master[4];
  int order[$];
  int offsets[$];
  int offset;
  logic [31:0] mask;
  logic [31:0] state;
  logic [63:0] t;
  bit mixed;

  if (N_BEAM < 2) begin
    tx_fail("needs two beams or more");
    return;
  end
  for (int b = 0; b < 4; b++) begin
    master[b] = 0;
    for (int bank = 0; bank < 2; bank++) begin
      mant[b][bank] = 128;
      gain_shift[b][bank] = 7;
      rx_shift[b][bank] = 0;
    end
  end
  tx_start();
  tx_random_static();
  elem_random(70);
  tx_modem_random(95, 14);
  tx_enable(1);

  // Every beam onto its own bank 1, a permuted map and a distinct NCO per beam
  for (int b = 0; b < N_BEAM; b++) tx_fill_distinct(b, mant, gain_shift, rx_shift);
  tx_wr(ADDR_SHADOW_CTRL, TX_BEAMS);
  t = ts_now_model() + 400;
  tx_command(KIND_SWAP, 0, t, TX_BEAMS, 32'd0);
  tx_command(KIND_MAP, 0, t + 9, tx_random_map(1), 32'd0);
  for (int b = 0; b < N_BEAM; b++)
    tx_command(KIND_NCO, b, t + 64'(3 * b), 32'(300000 * (2 * b - 3) + $urandom_range(0, 9999)),
               32'd0);
  for (int b = 0; b < N_BEAM; b++) master[b] = 1;
  while (ts_now_model() < t + 300) @(posedge clk);

  // Rounds that swap a part of the beams, never all of them
  for (int round = 1; round <= 6; round++) begin
    do begin
      mask = 32'($urandom_range(1, (1 << N_BEAM) - 2));
      mixed = 0;
      for (int b = 1; b < N_BEAM; b++)
        if ((master[b] ^ int'(mask[b])) != (master[0] ^ int'(mask[0]))) mixed = 1;
    end while (!mixed);
    order.delete();
    for (int b = 0; b < N_BEAM; b++) if (mask[b]) order.push_back(b);
    order.shuffle();
    foreach (order[i]) tx_fill_distinct(order[i], mant, gain_shift, rx_shift);
    tx_wr(ADDR_SHADOW_CTRL, mask);

    // One swap command per beam, each on a sample of its own
    t = ts_now_model() + 300;
    offsets.delete();
    foreach (order[i]) begin
      do offset = $urandom_range(0, 60); while (offset inside {offsets});
      offsets.push_back(offset);
      tx_command(KIND_SWAP, 0, t + 64'(offset), 32'd1 << order[i], 32'd0);
    end
    $display("[%0d] tx: round %0d swaps mask %0h at %0h plus %p", cyc_now(), round, mask, t,
             offsets);
    foreach (order[i]) master[order[i]] ^= 1;
    while (ts_now_model() < t + 64'(60 + 400)) @(posedge clk);

    // Master selects as swapped
    tx_read(ADDR_SHADOW_STATE, state);
    for (int b = 0; b < N_BEAM; b++)
      if (int'(state[16+b]) != master[b])
        tx_fail($sformatf("beam %0d active bank %0d, expected %0d", b, state[16+b], master[b]));
    $display("[%0d] tx: active banks %p", cyc_now(), master);
  end
  measure("TX_CHECKED_ALL");
  tx_report("beam selects");
endtask

// TX_CONJ, TX_CAL_I and TX_CAL_Q changed under modem traffic
task automatic tx_test_static_live(input int rounds);
  logic [63:0] t;
  logic [N_BEAM-1:0] conj;
  logic [15:0] addr;
  logic [31:0] value;
  int beam;
  int elem;
  int kind;
  int writes;

  tx_start();
  tx_modem_random(90, 14);
  tx_enable(1);

  // Coefficients on every beam and an NCO of its own, so that TX_CONJ shows on each
  for (int b = 0; b < N_BEAM; b++) tx_fill_shadow(b, 16, 100, $urandom_range(64, 200), 24);
  tx_wr(ADDR_SHADOW_CTRL, TX_BEAMS);
  t = ts_now_model() + 300;
  tx_command(KIND_SWAP, 0, t, TX_BEAMS, 32'd0);
  for (int b = 0; b < N_BEAM; b++)
    tx_command(KIND_NCO, b, t + 64'(b), 32'(400000 * (b + 1) + $urandom_range(0, 99999)), 32'd0);
  while (ts_now_model() < t + 100) @(posedge clk);

  conj = '0;
  for (int round = 0; round < rounds; round++) begin
    writes = $urandom_range(1, 4);
    for (int w = 0; w < writes; w++) begin
      beam = $urandom_range(0, N_BEAM - 1);
      elem = $urandom_range(0, N_ELEM - 1);
      kind = $urandom_range(0, 2);
      case (kind)
        0: begin
          conj[beam] = ~conj[beam];
          addr = beam_addr(beam, OFS_BEAM_CFG);
          value = {31'd0, conj[beam]};
        end
        1: begin
          addr  = elem_addr(elem, OFS_TX_CAL_I);
          value = 32'(18'($urandom_range(40000, 90000)));
        end
        default: begin
          addr  = elem_addr(elem, OFS_TX_CAL_Q);
          value = 32'(18'($urandom_range(0, 60000) - 30000));
        end
      endcase
      tx_wr(addr, value);
      $display("[%0d] tx: round %0d, change %0d: %04h = %08h, BVALID in %0d", cyc_now(), round, w,
               addr, value, b_last_cyc);
      wait_cycles($urandom_range(0, 1) ? $urandom_range(0, 6) : $urandom_range(7, 30));
    end

    // Keep each round's samples in flight apart from the next round's
    wait_cycles(L_TX + N_TAP + $urandom_range(0, 60));
  end
  wait_cycles(L_TX + 20);
  measure("TX_CHECKED_ALL");
  tx_report("static live");
endtask

task automatic run_tx_test(input string name, output bit found);
  found = 1;
  case (name)
    "tx_random", "tx_random_rinit": tx_test_random();
    "tx_latency": tx_test_latency();
    "tx_timed": tx_test_timed();
    "tx_reset": tx_test_reset();
    "tx_rx": tx_test_rx_tx();
    "tx_gain": tx_test_gain();
    "tx_enable": tx_test_enable();
    "tx_sweep": tx_test_sweep();
    "tx_beam_selects": tx_test_beam_selects();
    "tx_static_live": tx_test_static_live(20);
    default: found = 0;
  endcase
  if (found) $display("[%0d] tx: test %s body done, %0d errors", cyc_now(), name, tx_errors);
endtask
