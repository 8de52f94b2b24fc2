// Landshut-BF unit boundary tests

localparam longint BND_TRK_PERIOD = 64'd262144;
localparam int BND_TRK_OFFSET = 256;
localparam int BND_LOAD_STEP = 1 << 20;
localparam int BND_RUN_LEN = 2 * N_ELEM * N_TAP + N_ELEM + 110;

int bnd_errors = 0;

// Frame pulse planned by a test while it goes on with register traffic
longint unsigned bnd_frame_cyc = 0;

function automatic void bnd_fail(string msg);
  bnd_errors++;
  if (bnd_errors <= 20) $error("[%0d] bnd: %s", cyc_now(), msg);
endfunction

task automatic bnd_frame_proc();
  longint unsigned at;
  at = bnd_frame_cyc;
  while (cyc_now() < at) @(posedge clk);
  pulse_frame_sync();
endtask

task automatic bnd_frame_at(input longint unsigned c);
  if (c <= cyc_now()) bnd_fail($sformatf("frame pulse planned for cycle %0d, which has passed", c));
  bnd_frame_cyc = c;
  fork
    bnd_frame_proc();
  join_none
endtask

task automatic bnd_arm_load(input logic [63:0] value);
  reg_write(ADDR_TS_LOAD_LO, value[31:0]);
  reg_write(ADDR_TS_LOAD_HI, value[63:32]);
  reg_write(ADDR_CMD, 32'd1);
endtask

// Arm a load whose frame pulse falls in cycle f, so that now reads target in the load cycle
task automatic bnd_plan_load(input longint unsigned f, input logic [63:0] target);
  bnd_arm_load(target - 64'(D_LOAD));
  bnd_frame_at(f);
endtask

// Value that now jumps to in a sweep step: forward or backward by a fixed step
function automatic logic [63:0] bnd_jump(input longint unsigned f, input bit forward);
  logic [63:0] at_load;
  at_load = ts_now_model() + 64'(f - cyc_now()) + 64'(D_LOAD);
  return forward ? at_load + 64'(BND_LOAD_STEP) : at_load - 64'(BND_LOAD_STEP);
endfunction

task automatic bnd_shadow_word(output logic [31:0] state);
  reg_read(ADDR_SHADOW_STATE, state);
endtask

// Wait until a beam's shadow is free, up to a number of cycles
task automatic bnd_wait_free(input int beam, input int limit, output logic [31:0] state);
  longint unsigned stop_at;
  stop_at = cyc_now() + longint'(limit);
  forever begin
    bnd_shadow_word(state);
    if (state[2*beam+:2] == 2'd0) return;
    if (cyc_now() > stop_at) begin
      bnd_fail($sformatf("shadow of beam %0d not free within %0d cycles, SHADOW_STATE %08h", beam,
                         limit, state));
      return;
    end
    wait_cycles(8);
  end
endtask

// Bracket of a hardware post from a register field that leaves its value before the post. A
// read returns the state of the cycle three before RVALID, which shows the post's change when
// the post was judged lag cycles or more before it. The bracket is widened by a cycle each way.
task automatic bnd_bracket(input logic [15:0] addr, input logic [31:0] mask,
                           input logic [31:0] prior, input longint unsigned since,
                           input longint unsigned limit, input int lag, output longint lo,
                           output longint hi);
  logic [31:0] data;
  longint prev;
  longint sampled;
  prev = longint'(since);
  lo = -1;
  hi = -1;
  while (cyc_now() < limit) begin
    reg_read(addr, data);
    sampled = longint'(r_last_cyc) - 3;
    if ((data & mask) != (prior & mask)) begin
      lo = prev - lag;
      hi = sampled - lag + 1;
      return;
    end
    prev = sampled;
  end
  bnd_fail($sformatf("register %04h did not change by cycle %0d", addr, limit));
endtask

// Shift word of a beam's shadow bank with a receive shift and a transmit gain of its own
task automatic bnd_shadow_shift(input int beam, input int variant);
  int bank;
  logic [31:0] word;
  bank = 1 - ctl_master[beam];
  word = {8'd0, 8'(144 + 11 * variant), 3'd0, 5'(6 + variant % 3), 3'd0, 5'(8 + variant % 4)};
  ctl_shift[bank][beam] = word;
  ctl_wr(ctl_beam_reg(beam, bank == 0 ? CTL_BEAM_SHIFT0 : CTL_BEAM_SHIFT1), word);
endtask

// Cancel count and status after a trial, for the model to compare
task automatic bnd_count_cancels();
  logic [31:0] data;
  reg_read(ADDR_CANCEL_CNT, data);
  reg_read(ADDR_INT_STAT, data);
  reg_write(ADDR_INT_STAT, 32'd1 << IRQ_CANCEL);
endtask

// Epoch of timed commands: timestamp loads around the posts of the scheduler and the tracker

// Beam 0 is tracked alone with a short load offset, the train stands still and no frame runs
task automatic bnd_epoch_bringup();
  nav_start();
  elem_random(100);
  expect_outputs_per_valid(0);
  reg_write(NAV_TRK_CFG, {16'(BND_TRK_OFFSET), 16'd0});
  nav_auto_bringup(3, 0.0, 295.0, 0, 32'h2120_0801, 4'h0);
endtask

// One load in a sweep: anchor 0 puts the load cycle, anchor 1 the frame pulse, at cycle x
task automatic bnd_load_anchor(input int anchor, input longint x, output longint unsigned f);
  f = (anchor == 0) ? longint'(x) - D_LOAD : longint'(x);
endtask

// A tracker load posted before the frame pulse is queued and cancelled in the load cycle. Once the
// pulse has come the tracker posts nothing, and drops the load it plans. Between the two ends of
// the post's bracket either may happen.
task automatic bnd_expect_tracker_cancel(input int anchor, input longint x, input longint lo,
                                         input longint hi, input logic [31:0] counted,
                                         input bit flagged);
  int expected;
  expected = -1;
  if (anchor == 1 && x > hi) expected = 1;
  if ((anchor == 1 && x < lo) || (anchor == 0 && hi - lo < D_LOAD - 2)) expected = 0;
  if (expected >= 0 && counted != 32'(expected))
    bnd_fail($sformatf("%s %0d cycles from the multiple: CANCEL_CNT grew by %0d, expected %0d",
                       anchor == 0 ? "load" : "frame pulse", x, counted, expected));
  if (flagged != (counted != 0))
    bnd_fail($sformatf("INT_STAT.CANCEL %0d with CANCEL_CNT grown by %0d", flagged, counted));
endtask

// Tracker: now is loaded just short of a multiple of 2^18, the tracker posts within 64 cycles of
// it, and the next load is swept over the post. Each load also sets up the next multiple.
task automatic bnd_epoch_tracker();
  logic [63:0] m;
  logic [63:0] m_next;
  longint unsigned c;
  longint unsigned f;
  longint lo;
  longint hi;
  logic [31:0] status;
  logic [31:0] cancels;
  logic [31:0] after;
  logic [31:0] freq;
  logic [31:0] freq_before;
  int trials;

  // Go to 400 cycles short of a multiple well above zero
  m = 64'd40 * BND_TRK_PERIOD;
  f = cyc_now() + 40;
  bnd_plan_load(f, m - 64'd400);
  wait_cycles(D_LOAD + 60);

  // Learn the post's bracket from the queue count
  c = ctl_cyc_of(m);
  ctl_wait_until(c - 20, "tracker calibration");
  reg_read(ADDR_SEQ_STATUS, status);
  ctl_wait_until(c, "tracker calibration");
  bnd_bracket(ADDR_SEQ_STATUS, 32'h1F, status, c, c + 200, 2, lo, hi);
  lo = lo - longint'(c);
  hi = hi - longint'(c);
  $display("[%0d] bnd: tracker load posted %0d to %0d cycles after its multiple of 2^18", cyc_now(),
           lo, hi);

  // Next multiple, reached with a load that cancels the calibration's entry
  m = m + BND_TRK_PERIOD;
  f = cyc_now() + 40;
  bnd_plan_load(f, m - 64'd400);
  wait_cycles(D_LOAD + 40);

  // Every load of the sweep is cancelled, refused or dropped before its timestamp, because the
  // next timestamp load comes within 40 cycles of its multiple and it applies 240 cycles after
  reg_read(beam_addr(0, OFS_NCO_FREQ), freq_before);
  reg_write(ADDR_INT_STAT, 32'd1 << IRQ_CANCEL);
  trials = 0;
  for (int anchor = 0; anchor < 2; anchor++) begin
    for (longint x = lo - 2; x <= hi + 2; x++) begin
      for (int dir = 0; dir < 2; dir++) begin
        c = ctl_cyc_of(m);
        reg_read(ADDR_CANCEL_CNT, cancels);
        m_next = (dir == 0) ? m + BND_TRK_PERIOD : m - BND_TRK_PERIOD;
        bnd_load_anchor(anchor, longint'(c) + x, f);
        bnd_plan_load(f, m_next - 64'd400);
        ctl_wait_until(f + D_LOAD + 30, "after the tracker trial");
        reg_read(ADDR_CANCEL_CNT, after);
        reg_read(ADDR_INT_STAT, status);
        reg_write(ADDR_INT_STAT, 32'd1 << IRQ_CANCEL);
        bnd_expect_tracker_cancel(anchor, x, lo, hi, after - cancels, status[IRQ_CANCEL]);
        reg_read(beam_addr(0, OFS_NCO_FREQ), freq);
        if (freq != freq_before)
          bnd_fail($sformatf("NCO_FREQ of beam 0 %08h after a tracker trial, %08h before", freq,
                             freq_before));
        $display("[%0d] bnd: tracker trial, %s %0d cycles from the multiple, %s, CANCEL_CNT %0d",
                 cyc_now(), anchor == 0 ? "load" : "frame pulse", x,
                 dir == 0 ? "forward" : "backward", cancels);
        m = m_next;
        trials++;
      end
    end
  end
  reg_read(ADDR_CANCEL_CNT, cancels);
  $display("[%0d] bnd: %0d tracker trials, CANCEL_CNT %0d", cyc_now(), trials, cancels);
endtask

// Scheduler swap at once: a ready spare is swapped as soon as it is marked, and the load is swept
// over that post
task automatic bnd_epoch_swap(input int spare);
  logic [31:0] state;
  longint unsigned b;
  longint unsigned f;
  longint lo;
  longint hi;
  int trials;

  bnd_wait_free(spare, 2000, state);
  b = cyc_now() + 20;
  ctl_wr_at(ADDR_SHADOW_CTRL, 32'd1 << spare, b, "ready mark of the spare");
  bnd_bracket(ADDR_SHADOW_STATE, 32'h3 << 2 * spare, 32'h1 << 2 * spare, b, b + 200, 1, lo, hi);
  lo = lo - longint'(b);
  hi = hi - longint'(b);
  $display("[%0d] bnd: spare %0d swap posted %0d to %0d cycles after its ready mark", cyc_now(),
           spare, lo, hi);

  trials = 0;
  for (int anchor = 0; anchor < 2; anchor++) begin
    for (longint x = lo - 2; x <= hi + 2; x++) begin
      for (int dir = 0; dir < 2; dir++) begin
        bnd_wait_free(spare, 3000, state);
        b = cyc_now() + 80;
        bnd_load_anchor(anchor, longint'(b) + x, f);
        bnd_plan_load(f, bnd_jump(f, dir == 0));
        ctl_wr_at(ADDR_SHADOW_CTRL, 32'd1 << spare, b, "ready mark of the spare");
        ctl_wait_until(f + D_LOAD + 30, "after the swap trial");
        bnd_count_cancels();
        bnd_shadow_word(state);
        $display("[%0d] bnd: swap trial, %s %0d cycles from the mark, %s, SHADOW_STATE %08h",
                 cyc_now(), anchor == 0 ? "load" : "frame pulse", x,
                 dir == 0 ? "forward" : "backward", state);
        trials++;
      end
    end
  end

  // Every swapped or refused spare ends free
  bnd_wait_free(spare, 3000, state);
  $display("[%0d] bnd: %0d swap trials, spare free", cyc_now(), trials);
endtask

// Scheduler map: INIT posts an immediate map at the next geo_valid. A software map rotates the
// ports first, so that the scheduler's map shows on the outputs.
task automatic bnd_epoch_map();
  logic [31:0] data;
  logic [1:0] resp;
  longint unsigned g;
  longint unsigned f;
  longint lo;
  longint hi;
  int trials;

  push_command(KIND_MAP, 0, 1, '0, nav_rotated_map(), 32'd0, resp);
  if (resp !== RESP_OKAY) bnd_fail("rotated map refused");
  g = nav_next_geo_valid(longint'(cyc_now()) + 150);
  ctl_wait_until(g - 100, "INIT calibration");
  reg_write(NAV_HO_CTRL, 32'h1);
  bnd_bracket(NAV_HO_CTRL, 32'h1, 32'h1, b_last_cyc, g + 300, 0, lo, hi);
  lo = lo - longint'(g);
  hi = hi - longint'(g);
  $display("[%0d] bnd: INIT map posted %0d to %0d cycles after its geo_valid", cyc_now(), lo, hi);

  trials = 0;
  for (int anchor = 0; anchor < 2; anchor++) begin
    for (longint x = lo - 2; x <= hi + 2; x++) begin
      for (int dir = 0; dir < 2; dir++) begin
        wait_cycles(40);
        push_command(KIND_MAP, 0, 1, '0, nav_rotated_map(), 32'd0, resp);
        if (resp !== RESP_OKAY) bnd_fail("rotated map refused");
        g = nav_next_geo_valid(longint'(cyc_now()) + 150);
        bnd_load_anchor(anchor, longint'(g) + x, f);
        ctl_wait_until(g - 120, "INIT of the map trial");
        bnd_plan_load(f, bnd_jump(f, dir == 0));
        reg_write(NAV_HO_CTRL, 32'h1);
        ctl_wait_until(g + hi + 80, "after the map trial");
        bnd_count_cancels();
        reg_read(ADDR_BEAM_MAP, data);
        $display("[%0d] bnd: map trial, %s %0d cycles from the geo_valid, %s, BEAM_MAP %08h",
                 cyc_now(), anchor == 0 ? "load" : "frame pulse", x,
                 dir == 0 ? "forward" : "backward", data);
        trials++;
      end
    end
  end
  $display("[%0d] bnd: %0d map trials", cyc_now(), trials);
endtask

task automatic bnd_test_epoch();
  logic [31:0] map_word;
  logic [31:0] cancels;
  int spare;

  if (N_BEAM < 3) begin
    bnd_fail("automatic mode needs three beams");
    return;
  end
  bnd_epoch_bringup();
  bnd_epoch_tracker();

  // The scheduler's own posts, with the tracker off
  reg_write(NAV_HO_CFG, 32'h2020_0801);
  reg_read(ADDR_BEAM_MAP, map_word);
  spare = int'(map_word[5:4]);
  bnd_epoch_swap(spare);
  bnd_epoch_map();

  // Nothing left queued, and the stale and cancelled commands are counted
  wait_cycles(400);
  reg_read(ADDR_SEQ_STATUS, map_word);
  reg_read(ADDR_CANCEL_CNT, cancels);
  reg_read(ADDR_SHADOW_STATE, map_word);
  $display("[%0d] bnd: CANCEL_CNT %0d at the end", cyc_now(), cancels);
  nav_stream_on = 0;
endtask

// Control-plane reset around the apply of a swap and a map change of one timestamp

task automatic bnd_test_ctl_reset();
  logic [63:0] t;
  logic [31:0] map_word;
  logic [31:0] state;
  logic [31:0] cancels;
  longint unsigned apply_cyc;

  ctl_bringup(1, 10);
  elem_random(100);
  tx_enable(1);
  tx_modem_random(100, 14);
  expect_outputs_per_valid(1);
  ctl_clear_status();
  if (ctl_write_lat < 0) ctl_learn_write_lat();

  for (int pass = 0; pass < 2; pass++) begin
    for (int offset = -2; offset <= 2; offset++) begin
      // Beam 0's shadow with a new receive shift and transmit gain, marked ready
      bnd_wait_free(0, 2000, state);
      ctl_master[0] = int'(state[16]);
      ctl_write_shadow(0, 1, '0, 8);
      bnd_shadow_shift(0, 5 * pass + offset + 2);
      ctl_wr(CTL_REG_SHADOW_CTRL, 32'd1);

      // A swap and a map change for one timestamp
      ctl_rd(CTL_REG_BEAM_MAP, map_word);
      t = ts_now_model() + 400;
      ctl_command(CTL_KIND_SWAP, 0, 0, t, 32'd1, 32'd0);
      ctl_command(CTL_KIND_MAP, 0, 0, t,
                  (map_word == ctl_map_identity()) ? ctl_map_other() : ctl_map_identity(), 32'd0);
      ctl_rd(CTL_REG_CANCEL_CNT, cancels);

      // The reset's first cycle offset cycles from the apply at now = T - A
      apply_cyc = ctl_cyc_of(t - CTL_A);
      ctl_wr_at(CTL_REG_RESET, 32'd4, apply_cyc + longint'(offset), "control-plane reset");
      $display("[%0d] bnd: control-plane reset %0d cycles from the apply in cycle %0d", cyc_now(),
               offset, apply_cyc);

      // Shadow free again, after the guard where the swap landed
      ctl_wait_now(t + CTL_GUARD_LEN + 20);
      ctl_rd(CTL_REG_SHADOW_STATE, state);
      if (state[1:0] != 2'(CTL_FREE))
        bnd_fail($sformatf("reset %0d from the apply: SHADOW_STATE %08h, beam 0 not free", offset,
                           state));
      ctl_rd(CTL_REG_BEAM_MAP, map_word);
      ctl_rd(CTL_REG_CANCEL_CNT, cancels);
      ctl_rd(CTL_REG_SEQ_STATUS, map_word);
      ctl_master[0] = int'(state[16]);
    end
  end
  wait_cycles(200);
endtask

// Generated swaps between adaptive and fallback weights

task automatic bnd_test_gen_fields();
  real power_db[4] = '{0.0, 0.0, 0.0, 0.0};
  real u[4] = '{0.2, 0.0, 0.0, 0.0};
  longint boundary;
  longint ready;
  logic [63:0] ts;
  logic [31:0] stat;
  logic [31:0] shift_new;
  logic [31:0] shift_old;
  logic [1:0] resp;
  int bank;
  int differ;

  // A strong interferer inside the main lobe, so that the adaptive weights taper hard across
  // the array and their receive shift and transmit gain differ from the steering weights'
  elem_idle();
  elem_plane_clear();
  elem_wave_source(0.3, 0.0, 30.0, 0.0, 0.0, ADP_F_REF, 0);
  adp_scene(1, power_db, u, 20.0, adp_level(20.0, 30.0));
  reg_write(ADP_REG_TX_LEVEL, 32'h0000_3000);
  tx_enable(1);
  tx_modem_random(100, 14);

  differ = 0;
  for (int round = 0; round < 4; round++) begin
    // Odd rounds fall back on a threshold no result meets
    reg_write(ADP_REG_Q_THRESH, (round % 2) ? 32'h0000_FFFF : 32'h0000_1000);
    adp_frame(boundary);
    adp_declare(32'd1, boundary);
    adp_collect(32'd1, 0, ready);
    reg_read(adp_beam(0, ADP_TRAIN_STAT), stat);

    // Shift words of the new shadow and of the active bank
    adp_master(0, bank);
    reg_read(adp_beam(0, bank ? 16'h14 : 16'h10), shift_old);
    reg_read(adp_beam(0, bank ? 16'h10 : 16'h14), shift_new);
    $display("[%0d] bnd: round %0d FALLBACK %0d, SHIFT %08h active, %08h generated", cyc_now(),
             round, stat[10], shift_old, shift_new);
    if (round > 0 && shift_new[4:0] != shift_old[4:0] && shift_new[23:8] != shift_old[23:8])
      differ++;

    // Timed swap, with receive and transmit traffic across it
    ts = ts_now_model() + 400;
    push_command(KIND_SWAP, 0, 0, ts, 32'd1, 32'd0, resp);
    if (resp !== RESP_OKAY) bnd_fail($sformatf("swap of round %0d refused", round));
    while (ts_now_model() < ts + GUARD_LEN + 8) @(posedge clk);
    wait_cycles(400);
  end
  if (differ == 0)
    bnd_fail("no swap met banks whose receive shifts and transmit gains both differ");
  reg_write(ADP_REG_Q_THRESH, 32'h0000_1000);
endtask

// Re-steer of a beam whose retraining result arrives during the re-steer's weight reads

// The checker takes adaptive measurements from logs of up to 2^18 cycles, so the sweep is split
// into four tests of consecutive offsets
localparam int BND_PUBLISH_PARTS = 4;

// The sweep stops this far short of the run's end, where the re-steer's own mark could come first
localparam int BND_ARRIVAL_JITTER = 10;

// Frame pulses are spaced by multiples of this, a multiple of the 57-cycle cadence on which the
// solver delivers results at this build, so that every result arrives at one offset in its frame.
// A trial takes about 5,100 cycles.
localparam int BND_TRIAL_CYCLES = 5472;

// Frame pulse of the next free trial slot, counted from the first
task automatic bnd_next_slot(input longint first, output longint pulse);
  pulse = first;
  while (pulse < longint'(cyc_now()) + 8) pulse += BND_TRIAL_CYCLES;
  while (longint'(cyc_now()) < pulse - 4) @(posedge clk);
endtask

// Ready mark of beam 0 from polling SHADOW_STATE, the middle of the bracket it falls in
task automatic bnd_poll_mark(input int limit, output longint mark);
  logic [31:0] state;
  longint prev;
  longint sampled;
  longint unsigned stop_at;
  stop_at = cyc_now() + longint'(limit);
  prev = longint'(cyc_now()) - 3;
  mark = -1;
  while (cyc_now() < stop_at) begin
    reg_read(ADDR_SHADOW_STATE, state);
    sampled = longint'(r_last_cyc) - 3;
    if (state[1:0] == 2'd1) begin
      mark = (prev + sampled) / 2 - 1;
      return;
    end
    prev = sampled;
  end
  bnd_fail($sformatf("shadow of beam 0 not ready within %0d cycles", limit));
endtask

// Re-steer request whose write response rises in a given cycle, from the latency of the first
int bnd_resteer_lat = -1;

task automatic bnd_resteer_at(input longint unsigned b);
  logic [1:0] resp;
  longint unsigned start;
  if (bnd_resteer_lat < 0) begin
    start = cyc_now();
    axil_write(adp_beam(0, ADP_TRAIN_CTRL), 32'd1, 4'hF, resp);
    bnd_resteer_lat = int'(longint'(b_last_cyc) - longint'(start));
  end else begin
    ctl_wait_until(b - longint'(bnd_resteer_lat), "re-steer request");
    axil_write(adp_beam(0, ADP_TRAIN_CTRL), 32'd1, 4'hF, resp);
    if (longint'(b_last_cyc) != b)
      bnd_fail($sformatf("re-steer meant for cycle %0d, BVALID rose in %0d", b, b_last_cyc));
  end
  if (resp !== RESP_OKAY) bnd_fail($sformatf("re-steer request got response %0d", resp));
endtask

// Weight word of beam 0's last element, which differs between the two directions
task automatic bnd_weight_word(output logic [31:0] word);
  reg_read(adp_w_addr(0, N_ELEM - 1, 0), word);
endtask

// Poll beam 0's weights and shadow in turn until the shadow is ready. The mark follows the result
// when a read showed the new weights while a later read still showed no ready shadow.
task automatic bnd_mark_after_result(input logic [31:0] held, input int limit, output bit after);
  logic [31:0] word;
  logic [31:0] state;
  longint unsigned stop_at;
  bit arrived;
  stop_at = cyc_now() + longint'(limit);
  arrived = 0;
  after = 0;
  while (cyc_now() < stop_at) begin
    bnd_weight_word(word);
    reg_read(ADDR_SHADOW_STATE, state);
    if (state[1:0] == 2'd1) return;
    if (arrived) after = 1;
    if (word != held) arrived = 1;
  end
  bnd_fail($sformatf("shadow of beam 0 not ready within %0d cycles", limit));
endtask

// Free the shadow, reading back each generated bank before it is discarded
task automatic bnd_drain_shadow();
  logic [31:0] state;
  for (int k = 0; k < 4; k++) begin
    wait_cycles(BND_RUN_LEN + 20);
    bnd_shadow_word(state);
    if (state[1:0] == 2'd0) return;
    if (state[1:0] == 2'd1) begin
      adp_read_solved(0);
      reg_write(CTL_REG_SHADOW_CTRL, 32'h100);
    end
  end
endtask

// The mast moves between two directions from one training to the next, so that each adaptive
// result differs from the adaptive weights that the re-steer reads
task automatic bnd_mast_side(input int side);
  mast_static(0, side ? 0.45 : 0.25, 0.0, 0.0, ADP_DELAY_SAMPLES / ADP_FS, 0.0, ADP_F_REF,
              ADP_MAST_OFFSET);
endtask

task automatic bnd_test_publish(input int part);
  real power_db[4] = '{0.0, 0.0, 0.0, 0.0};
  real u[4] = '{0.25, 0.0, 0.0, 0.0};
  longint boundary;
  longint mark;
  longint arrive[2];
  longint delay;
  longint request;
  longint pulse;
  longint first;
  longint q;
  longint k_first;
  longint k_last;
  int span;
  int trials;
  int checked;
  int kind;
  bit after;
  logic [31:0] held;

  elem_idle();
  elem_plane_clear();
  adp_scene(1, power_db, u, 30.0, ADP_LEVEL_DBFS);
  bnd_drain_shadow();

  // Delay from a re-steer request to its run's first cycle
  bnd_resteer_at(0);
  request = longint'(b_last_cyc);
  bnd_poll_mark(4000, mark);
  delay = mark - longint'(BND_RUN_LEN) - request;
  $display("[%0d] bnd: re-steer run starts %0d cycles after its request", cyc_now(), delay);
  bnd_drain_shadow();

  // Arrival of a result after the frame pulse for each direction, from its run's ready mark. The
  // first two trainings settle the tracked lag and the beam's taps, and the last two are kept.
  first = longint'(cyc_now()) + 8;
  for (int warm = 0; warm < 4; warm++) begin
    kind = warm % 2;
    bnd_mast_side(kind);
    bnd_next_slot(first, pulse);
    adp_frame(boundary);
    adp_declare(32'd1, boundary);
    bnd_poll_mark(60000, mark);
    arrive[kind] = mark - longint'(BND_RUN_LEN) - 2 - pulse;
    $display("[%0d] bnd: result of direction %0d arrives %0d cycles after the frame pulse",
             cyc_now(), kind, arrive[kind]);
    adp_read_solved(0);
    reg_write(CTL_REG_SHADOW_CTRL, 32'h100);
    bnd_drain_shadow();
  end

  // The result arrives k cycles after the re-steer's run starts, k from before the run to near
  // its end, so that it meets every weight read
  span = (BND_RUN_LEN - BND_ARRIVAL_JITTER + 7 + BND_PUBLISH_PARTS - 1) / BND_PUBLISH_PARTS;
  k_first = -6 + longint'(part * span);
  k_last = k_first + longint'(span) - 1;
  if (k_last > longint'(BND_RUN_LEN - BND_ARRIVAL_JITTER)) k_last = BND_RUN_LEN - BND_ARRIVAL_JITTER;
  trials = 0;
  checked = 0;
  for (longint k = k_first; k <= k_last; k++) begin
    bnd_mast_side(trials % 2);
    bnd_weight_word(held);
    bnd_next_slot(first, pulse);
    q = pulse + arrive[trials%2] - k - delay;
    adp_frame(boundary);
    adp_declare(32'd1, boundary);
    bnd_resteer_at(q);

    // A mark that may come before the result is the re-steer's own, and is not read back
    bnd_mark_after_result(held, 60000, after);
    if (after) begin
      adp_read_solved(0);
      checked++;
    end else begin
      $display("[%0d] bnd: offset %0d, the ready mark may precede the result, bank not judged",
               cyc_now(), k);
    end
    reg_write(CTL_REG_SHADOW_CTRL, 32'h100);
    bnd_drain_shadow();
    trials++;
  end
  $display("[%0d] bnd: %0d re-steers, results arriving %0d to %0d cycles into the run, %0d banks judged",
           cyc_now(), trials, k_first, k_last, checked);
  if (checked < trials / 2) bnd_fail($sformatf("only %0d of %0d banks judged", checked, trials));
endtask

// Software pushes across a timestamp load

localparam int BND_REASON_STALE = 5;

// T of a push ahead of now at its judgement, and the backward step of a load, which keeps T
// ahead on the loaded time base so that a push taken there lands
localparam int BND_PUSH_LEAD = 200;
localparam int BND_PUSH_BACK = 300;

// Outcomes of a push whose judgement meets a load
localparam int BND_NEW_EPOCH = 0;
localparam int BND_STALE = 1;
localparam int BND_CANCELLED = 2;

int bnd_push_trials = 0;
int bnd_push_lat = -1;
int bnd_push_seen[3] = '{0, 0, 0};

function automatic string bnd_kind_name(input int kind);
  case (kind)
    CTL_KIND_SWAP: return "swap";
    CTL_KIND_NCO: return "NCO load";
    default: return "map change";
  endcase
endfunction

function automatic string bnd_outcome_name(input int outcome);
  case (outcome)
    BND_NEW_EPOCH: return "taken on the loaded base";
    BND_STALE: return "stale";
    default: return "cancelled by the load";
  endcase
endfunction

// Outcome of a push planned in cycle p and judged in j, for a load cycle l
function automatic int bnd_push_outcome(input longint p, input longint j, input longint l);
  if (l <= p) return BND_NEW_EPOCH;
  if (l <= j) return BND_STALE;
  return BND_CANCELLED;
endfunction

// Beam 0's shadow ready for a swap, or free when the trial marks it itself
task automatic bnd_push_shadow(input bit want_ready);
  logic [31:0] state;
  forever begin
    bnd_shadow_word(state);
    ctl_master[0] = int'(state[16]);
    if (state[1:0] == 2'(CTL_READY) || state[1:0] == 2'(CTL_FREE)) break;
    wait_cycles(8);
  end
  if (state[1:0] == 2'(CTL_FREE)) begin
    ctl_write_shadow(0, 1, '0, 9 + bnd_push_trials % 3);
    if (want_ready) ctl_wr(CTL_REG_SHADOW_CTRL, 32'd1);
  end
endtask

// Cycle in which a push starts, from the first cycle c of a control-plane reset that holds it.
// A swap first marks its shadow ready again, after the reset has freed it.
function automatic longint unsigned bnd_push_held_start(input int kind, input longint unsigned c);
  return c + ((kind == CTL_KIND_SWAP) ? 9 : 2);
endfunction

// Cycles from a push's planning cycle to its judgement
function automatic int bnd_push_wait(input int kind, input bit held);
  if (!held) return 0;
  return CTL_RST_LEN - int'(bnd_push_held_start(kind, 0)) - bnd_push_lat + CTL_JUDGE_BEFORE_B;
endfunction

// One push across a load whose load cycle is offset cycles after the push's planning cycle. A
// held push is written in a control-plane reset, which takes no command until its end, so it
// waits there from its planning cycle to its judgement.
task automatic bnd_push_trial(input int kind, input int offset, input bit forward,
                              input bit held);
  logic [63:0] t;
  logic [63:0] old_now;
  logic [63:0] target;
  logic [31:0] arg0;
  logic [31:0] map_before;
  logic [31:0] freq_before;
  logic [31:0] cancels;
  logic [31:0] after;
  logic [31:0] status;
  logic [31:0] state;
  logic [31:0] data;
  longint unsigned c;
  longint unsigned s;
  longint p;
  longint j;
  longint l;
  int beam;
  int reason;
  int outcome;

  // Nothing queued, beam 0's shadow ready or free
  if (kind == CTL_KIND_SWAP) bnd_push_shadow(!held);
  ctl_rd(CTL_REG_BEAM_MAP, map_before);
  beam = (kind == CTL_KIND_NCO) ? N_BEAM - 1 : 0;
  ctl_rd(ctl_beam_reg(beam, CTL_BEAM_NCO_FREQ), freq_before);
  ctl_rd(CTL_REG_CANCEL_CNT, cancels);
  case (kind)
    CTL_KIND_SWAP: arg0 = 32'd1;
    CTL_KIND_NCO: arg0 = 32'h0011_0000 * 32'(bnd_push_trials % 97 + 1);
    default: arg0 = (map_before == ctl_map_identity()) ? ctl_map_other() : ctl_map_identity();
  endcase

  // Planning and judgement cycles, and the load cycle offset from planning
  c = cyc_now() + 100;
  if (held) begin
    s = bnd_push_held_start(kind, c);
    j = longint'(c) + CTL_RST_LEN;
  end else begin
    j = longint'(c);
    s = ctl_push_start(c);
  end
  p = longint'(s) + bnd_push_lat - CTL_JUDGE_BEFORE_B;
  l = p + offset;
  outcome = bnd_push_outcome(p, j, l);

  // Load forward past T or back by a step, and the command for T on the old base
  old_now = ts_now_model() + 64'(l - longint'(cyc_now()));
  target = forward ? old_now + 64'(BND_LOAD_STEP) : old_now - 64'(BND_PUSH_BACK);
  t = ts_now_model() + 64'(j - longint'(cyc_now())) + 64'(BND_PUSH_LEAD);
  bnd_plan_load(longint'(l) - D_LOAD, target);
  ctl_cmd_load(kind, beam, 0, t, arg0, 32'd0);
  if (outcome == BND_STALE) reason = BND_REASON_STALE;
  else if (outcome == BND_NEW_EPOCH && forward) reason = CTL_REASON_LATE;
  else reason = CTL_REASON_NONE;

  // Push, held by a control-plane reset when asked
  if (held) begin
    ctl_wr_at(CTL_REG_RESET, 32'd4, c, "control-plane reset");
    if (kind == CTL_KIND_SWAP) ctl_wr_at(CTL_REG_SHADOW_CTRL, 32'd1, c + 7, "ready mark");
  end

  // Restore the unheld latency after the push, because the helper relearns it from every push
  ctl_cmd_push(reason, -1, s);
  ctl_push_lat = bnd_push_lat;
  if (ctl_judge_cyc != j)
    bnd_fail($sformatf("%s push judged in cycle %0d, expected %0d", bnd_kind_name(kind),
                       ctl_judge_cyc, j));
  $display("[%0d] bnd: %s %s, %s load %0d cycles after planning: planned %0d, judged %0d, load %0d, %s",
           cyc_now(), held ? "held" : "lone", bnd_kind_name(kind), forward ? "forward" : "backward",
           offset, p, j, l, bnd_outcome_name(outcome));

  // Counts and status bits after the load
  ctl_wait_until((l > j ? l : j) + 60, "after the load");
  ctl_rd(CTL_REG_CANCEL_CNT, after);
  ctl_rd(CTL_REG_INT_STAT, status);
  ctl_wr(CTL_REG_INT_STAT, (32'd1 << CTL_IRQ_CANCEL) | (32'd1 << CTL_IRQ_LATE) |
         (32'd1 << CTL_IRQ_TS_LOADED) | (32'd1 << CTL_IRQ_SWAP_DONE));
  if (after - cancels != 32'(outcome != BND_NEW_EPOCH))
    bnd_fail($sformatf("%s %s: CANCEL_CNT grew by %0d", bnd_kind_name(kind),
                       bnd_outcome_name(outcome), after - cancels));
  if (status[CTL_IRQ_CANCEL] !== (outcome != BND_NEW_EPOCH) ||
      status[CTL_IRQ_LATE] !== (reason == CTL_REASON_LATE) || !status[CTL_IRQ_TS_LOADED])
    bnd_fail($sformatf("%s %s: INT_STAT %08h", bnd_kind_name(kind), bnd_outcome_name(outcome),
                       status));
  ctl_rd(CTL_REG_SEQ_STATUS, data);
  if (data[4:0] !== 5'(outcome == BND_NEW_EPOCH && !forward))
    bnd_fail($sformatf("%s %s: %0d entries queued after the load", bnd_kind_name(kind),
                       bnd_outcome_name(outcome), data[4:0]));
  if (kind == CTL_KIND_SWAP) begin
    bnd_shadow_word(state);
    if (state[1:0] !== 2'((outcome == BND_NEW_EPOCH && !forward) ? CTL_QUEUED : CTL_READY))
      bnd_fail($sformatf("swap %s: SHADOW_STATE %08h", bnd_outcome_name(outcome), state));
  end

  // The loaded base reaches T after a backward load, where only a push taken there lands
  if (!forward) begin
    ctl_wait_now(t - CTL_A + 4);
    if (outcome == BND_NEW_EPOCH) ctl_master[0] ^= (kind == CTL_KIND_SWAP);
    case (kind)
      CTL_KIND_SWAP: begin
        bnd_shadow_word(state);
        if (state[1:0] !== 2'((outcome == BND_NEW_EPOCH) ? CTL_GUARD : CTL_READY) ||
            state[16] !== 1'(ctl_master[0]))
          bnd_fail($sformatf("swap %s, T passed: SHADOW_STATE %08h", bnd_outcome_name(outcome),
                             state));
      end
      CTL_KIND_NCO: begin
        ctl_rd(ctl_beam_reg(beam, CTL_BEAM_NCO_FREQ), data);
        if (data !== ((outcome == BND_NEW_EPOCH) ? arg0 : freq_before))
          bnd_fail($sformatf("NCO load %s, T passed: NCO_FREQ %08h", bnd_outcome_name(outcome),
                             data));
      end
      default: begin
        ctl_rd(CTL_REG_BEAM_MAP, data);
        if (data !== ((outcome == BND_NEW_EPOCH) ? arg0 : map_before))
          bnd_fail($sformatf("map change %s, T passed: BEAM_MAP %08h", bnd_outcome_name(outcome),
                             data));
      end
    endcase
  end
  bnd_push_seen[outcome]++;
  bnd_push_trials++;
endtask

// Load cycles from two before the planning cycle to the judgement and one well after it, or the
// two after the judgement, first for lone pushes planned in their judgement cycle, then for
// pushes held by a control-plane reset
localparam int BND_PUSH_LATER = 40;

task automatic bnd_test_push_load(input bit after);
  int first;
  int last;
  ctl_bringup(1, 10);
  elem_random(100);
  tx_enable(1);
  tx_modem_random(100, 14);
  expect_outputs_per_valid(0);
  ctl_clear_status();
  if (ctl_write_lat < 0) ctl_learn_write_lat();
  bnd_push_lat = ctl_push_lat;

  for (int held = 0; held < 2; held++) begin
    for (int kind = 0; kind < 3; kind++) begin
      first = after ? bnd_push_wait(kind, held) + 1 : -2;
      last  = after ? bnd_push_wait(kind, held) + 2 : bnd_push_wait(kind, held);
      for (int offset = first; offset <= last; offset++)
        for (int dir = 0; dir < 2; dir++) bnd_push_trial(kind, offset, dir == 1, held);
      if (!after)
        for (int dir = 0; dir < 2; dir++)
          bnd_push_trial(kind, last + BND_PUSH_LATER, dir == 1, held);
    end
  end

  $display("[%0d] bnd: %0d pushes, %0d taken on the loaded base, %0d stale, %0d cancelled",
           cyc_now(), bnd_push_trials, bnd_push_seen[BND_NEW_EPOCH], bnd_push_seen[BND_STALE],
           bnd_push_seen[BND_CANCELLED]);
  wait_cycles(200);
endtask

task automatic run_bnd_test(input string name, output bit found);
  found = 1;
  $display("[%0d] bnd: test %s starts", cyc_now(), name);
  case (name)
    "bnd_epoch": bnd_test_epoch();
    "bnd_ctl_reset": bnd_test_ctl_reset();
    "bnd_gen_fields": bnd_test_gen_fields();
    "bnd_publish_0": bnd_test_publish(0);
    "bnd_publish_1": bnd_test_publish(1);
    "bnd_publish_2": bnd_test_publish(2);
    "bnd_publish_3": bnd_test_publish(3);
    "bnd_push_stale": bnd_test_push_load(0);
    "bnd_push_after": bnd_test_push_load(1);
    default: found = 0;
  endcase
  if (found) $display("[%0d] bnd: test %s body done, %0d errors", cyc_now(), name, bnd_errors);
endtask
