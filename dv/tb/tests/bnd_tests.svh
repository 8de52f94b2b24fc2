// Landshut-BF unit boundary tests

localparam int BND_REASON_STALE = 5;
localparam longint BND_TRK_PERIOD = 64'd262144;
localparam int BND_TRK_OFFSET = 256;
localparam int BND_LOAD_STEP = 1 << 20;
localparam int BND_RUN_LEN = 2 * N_ELEM * N_TAP + N_ELEM + 109;
localparam int BND_IRQ_WEIGHTS_READY = 17;

int bnd_errors = 0;

// Frame pulse planned by a test while it goes on with register traffic
longint unsigned bnd_frame_cyc = 0;

// First cycle with irq high since the watch was armed
bit bnd_irq_watch = 0;
longint unsigned bnd_irq_rise = 0;

always @(posedge clk) begin
  if (bnd_irq_watch && obs_started && irq === 1'b1 && bnd_irq_rise == 0) bnd_irq_rise = obs_cyc;
end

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
  word = {8'd0, 8'(144 + 13 * variant), 3'd0, 5'(6 + variant % 3), 3'd0, 5'(8 + variant % 4)};
  ctl_shift[bank][beam] = word;
  ctl_wr(ctl_beam_reg(beam, bank == 0 ? CTL_BEAM_SHIFT0 : CTL_BEAM_SHIFT1), word);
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
  measure($sformatf("BND_TRACKER_POST %0d %0d", lo, hi));

  // Next multiple, reached with a load that cancels the calibration's entry
  m = m + BND_TRK_PERIOD;
  f = cyc_now() + 40;
  bnd_plan_load(f, m - 64'd400);
  wait_cycles(D_LOAD + 40);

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
        reg_read(ADDR_INT_STAT, status);
        reg_write(ADDR_INT_STAT, 32'd1 << IRQ_CANCEL);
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
  measure($sformatf("BND_SWAP_POST %0d %0d", lo, hi));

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
  measure($sformatf("BND_MAP_POST %0d %0d", lo, hi));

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
  int offsets[$];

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

  // A strong interferer, so that the adaptive weights' norm differs from the steering weights'
  elem_idle();
  elem_plane_clear();
  elem_wave_source(-0.5, 0.0, 25.0, 0.0, 0.0, ADP_F_REF, 0);
  adp_scene(1, power_db, u, 20.0, adp_level(20.0, 25.0));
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

// Ready mark of the next generator run, from the rise of irq on WEIGHTS_READY
task automatic bnd_arm_ready_watch();
  reg_write(ADDR_INT_STAT, 32'd1 << BND_IRQ_WEIGHTS_READY);
  bnd_irq_rise  = 0;
  bnd_irq_watch = 1;
endtask

task automatic bnd_ready_mark(input int limit, output longint mark);
  longint unsigned stop_at;
  stop_at = cyc_now() + longint'(limit);
  while (bnd_irq_rise == 0 && cyc_now() < stop_at) @(posedge clk);
  bnd_irq_watch = 0;
  if (bnd_irq_rise == 0) begin
    bnd_fail($sformatf("no ready mark within %0d cycles", limit));
    mark = -1;
    return;
  end
  mark = longint'(bnd_irq_rise) - 3;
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

task automatic bnd_test_publish();
  real power_db[4] = '{0.0, 0.0, 0.0, 0.0};
  real u[4] = '{0.25, 0.0, 0.0, 0.0};
  longint boundary;
  longint mark;
  longint arrive;
  longint delay;
  longint first;
  longint unsigned pulse;
  longint unsigned request;
  longint unsigned q;
  int trials;

  elem_idle();
  elem_plane_clear();
  elem_wave_source(-0.55, 0.0, 20.0, 0.0, 0.0, ADP_F_REF, 0);
  adp_scene(1, power_db, u, 20.0, adp_level(20.0, 20.0));
  reg_write(ADDR_INT_SIG_EN, 32'd1 << BND_IRQ_WEIGHTS_READY);
  bnd_drain_shadow();

  // Delay from a re-steer request to its run's first cycle
  bnd_arm_ready_watch();
  request = cyc_now() + 20;
  ctl_wr_at(adp_beam(0, ADP_TRAIN_CTRL), 32'd1, request, "re-steer");
  bnd_ready_mark(4000, mark);
  delay = mark - longint'(BND_RUN_LEN) - longint'(request);
  $display("[%0d] bnd: re-steer run starts %0d cycles after its request", cyc_now(), delay);
  bnd_drain_shadow();

  // Arrival of a training result, from its run's ready mark, counted from the frame pulse
  bnd_arm_ready_watch();
  pulse = cyc_now() + 4;
  adp_frame(boundary);
  adp_declare(32'd1, boundary);
  bnd_ready_mark(60000, mark);
  arrive = mark - longint'(BND_RUN_LEN) - 2 - longint'(pulse);
  $display("[%0d] bnd: training result arrives %0d cycles after the frame pulse", cyc_now(),
           arrive);
  measure($sformatf("BND_RESULT_ARRIVAL %0d %0d", arrive, delay));
  adp_read_solved(0);
  adp_swap_now(32'd1);
  bnd_drain_shadow();

  // The re-steer's run starts from a run length before the result to just after it, so the
  // result meets every cycle of the run, and with it every weight read
  trials = 0;
  for (longint x = -longint'(BND_RUN_LEN) + 1; x <= 1; x++) begin
    reg_write(ADP_REG_Q_THRESH, (trials % 2) ? 32'h0000_FFFF : 32'h0000_1000);
    pulse = cyc_now() + 4;
    first = longint'(pulse) + arrive + x;
    q = longint'(first) - delay;
    adp_frame(boundary);
    adp_declare(32'd1, boundary);
    ctl_wr_at(adp_beam(0, ADP_TRAIN_CTRL), 32'd1, q, "re-steer during the result");
    adp_wait_ready(32'd1, 60000, mark);
    adp_read_solved(0);
    reg_write(CTL_REG_SHADOW_CTRL, 32'h100);
    bnd_drain_shadow();
    trials++;
  end
  $display("[%0d] bnd: %0d re-steers around a result", cyc_now(), trials);
  reg_write(ADP_REG_Q_THRESH, 32'h0000_1000);
endtask

task automatic run_bnd_test(input string name, output bit found);
  found = 1;
  $display("[%0d] bnd: test %s starts", cyc_now(), name);
  case (name)
    "bnd_epoch": bnd_test_epoch();
    "bnd_ctl_reset": bnd_test_ctl_reset();
    "bnd_gen_fields": bnd_test_gen_fields();
    "bnd_publish": bnd_test_publish();
    default: found = 0;
  endcase
  if (found) $display("[%0d] bnd: test %s body done, %0d errors", cyc_now(), name, bnd_errors);
endtask
