// Landshut-BF nav tests

localparam logic [15:0] NAV_CTRL = 16'h00C0;
localparam logic [15:0] NAV_COAST_AGE = 16'h00C4;
localparam logic [15:0] NAV_MAX_AGE = 16'h00C8;
localparam logic [15:0] NAV_SAMPLE_RATE = 16'h00CC;
localparam logic [15:0] NAV_STATUS = 16'h00D0;
localparam logic [15:0] NAV_PRED_POS = 16'h00D4;
localparam logic [15:0] NAV_PRED_VEL = 16'h00D8;
localparam logic [15:0] NAV_PRED_TS = 16'h00DC;
localparam logic [15:0] NAV_HO_CTRL = 16'h00E0;
localparam logic [15:0] NAV_HO_CFG = 16'h00E4;
localparam logic [15:0] NAV_HO_MARGIN = 16'h00E8;
localparam logic [15:0] NAV_TRK_GAIN = 16'h00EC;
localparam logic [15:0] NAV_TRK_CFG = 16'h00F0;
localparam logic [15:0] NAV_TRK_ACQ = 16'h00F4;
localparam logic [15:0] NAV_HO_STATUS = 16'h00F8;
localparam logic [15:0] NAV_TRK_STATUS = 16'h00FC;
localparam logic [15:0] NAV_TRAIN_SPACING = 16'h0098;
localparam logic [15:0] NAV_MAST_BASE = 16'h1000;
localparam int NAV_IRQ_STALE = 12;
localparam int NAV_IRQ_ALARM = 13;
localparam int NAV_IRQ_DEFER = 14;
localparam int NAV_IRQ_REJECT = 15;
localparam int NAV_IRQ_HO_DONE = 16;
localparam int NAV_IRQ_DEFER_ALARM = 18;
localparam int NAV_IRQ_VEL_ALARM = 19;
localparam logic [31:0] NAV_INT_STAT_EN_ALL = 32'h001F_FFFF;
localparam int NAV_GEO_PERIOD = 400;
localparam real NAV_FS = 400.0e6;

// Navigation watch, sampled at each rising edge for the cycle that ended
bit nav_watch_on = 0;
logic nav_ready_seen[longint unsigned];
logic nav_rstn_seen[longint unsigned];
int nav_errors = 0;
bit nav_stream_on = 0;
logic [63:0] nav_frame_tag = '0;
longint unsigned nav_frame_cyc = 0;
longint unsigned nav_stream_taken = 0;

// Receive sidebands per port: the tag where each port's tid last changed
bit nav_tid_on = 0;
logic [15:0] nav_tid_last[N_BEAM];
logic [63:0] nav_tid_change_tag[N_BEAM];
int nav_tid_changes[N_BEAM];

// Every port, while every element is valid in every cycle: one sample a cycle, tags in steps
// of one, each tag the now of L_RX cycles earlier
logic [63:0] nav_now_seen[longint unsigned];
logic [63:0] nav_tag_last[N_BEAM];
bit nav_tag_known[N_BEAM];
longint unsigned nav_flow_samples = 0;
longint unsigned nav_step_from = 0;

// Port 0 beam index changes, tag and new beam
logic [63:0] nav_p0_tags[$];
int nav_p0_beams[$];

always @(posedge clk) begin
  longint unsigned cycle;
  if (nav_watch_on && u_log.cyc > 0) begin
    cycle = u_log.cyc - 1;
    nav_ready_seen[cycle] = s_nav_tready;
    nav_rstn_seen[cycle] = rst_n;
    nav_now_seen[cycle] = obs_now;
  end
  if (nav_tid_on && rst_n && u_log.cyc > L_RX) begin
    cycle = u_log.cyc - 1;
    for (int p = 0; p < N_BEAM; p++) begin
      if (m_beam_tvalid[p] !== 1'b1) begin
        nav_fail($sformatf("port %0d has no sample in cycle %0d", p, cycle));
        nav_tag_known[p] = 0;
        continue;
      end
      nav_flow_samples++;
      if (nav_now_seen.exists(cycle - L_RX) && m_beam_tuser[64*p+:64] !== nav_now_seen[cycle-L_RX])
        nav_fail(
            $sformatf(
            "port %0d tag %0d in cycle %0d, latency not %0d", p, m_beam_tuser[64*p+:64], cycle, L_RX
            ));
      if (nav_tag_known[p] && cycle >= nav_step_from &&
          m_beam_tuser[64*p+:64] !== nav_tag_last[p] + 64'd1)
        nav_fail($sformatf("port %0d tag %0d after %0d", p, m_beam_tuser[64*p+:64], nav_tag_last[p]
                 ));
      nav_tag_last[p]  = m_beam_tuser[64*p+:64];
      nav_tag_known[p] = 1;
      if (m_beam_tid[16*p+:16] !== nav_tid_last[p]) begin
        nav_tid_last[p] = m_beam_tid[16*p+:16];
        nav_tid_change_tag[p] = m_beam_tuser[64*p+:64];
        nav_tid_changes[p]++;
      end
    end
  end
end

// Cycles with irq high while the count is on
bit nav_irq_watch = 0;
int nav_irq_high = 0;

always @(posedge clk) if (nav_irq_watch && irq === 1'b1) nav_irq_high++;

function automatic void nav_fail(string msg);
  nav_errors++;
  if (nav_errors <= 20) $error("[%0d] nav: %s", cyc_now(), msg);
endfunction

task automatic nav_read(input logic [15:0] addr, output logic [31:0] data);
  reg_read(addr, data);
endtask

function automatic logic [15:0] nav_mast_addr(int entry, int word);
  return NAV_MAST_BASE + 16'(16 * entry + 4 * word);
endfunction

// Mast entry from metres: along-track, lateral, height, carrier ratio, slot, identifier
task automatic nav_write_mast(input int entry, input real x_m, input real y_m, input real h_m,
                              input real carrier_ratio, input int slot, input int id,
                              input bit valid);
  reg_write(nav_mast_addr(entry, 0), 32'($rtoi($floor(x_m * 1024.0 + 0.5))));
  reg_write(nav_mast_addr(entry, 1), 32'(24'($rtoi($floor(y_m * 1024.0 + 0.5)))));
  reg_write(nav_mast_addr(entry, 2), 32'(24'($rtoi($floor(h_m * 1024.0 + 0.5)))));
  reg_write(nav_mast_addr(entry, 3), {
            valid, 3'd0, 8'(id), 2'd0, 2'(slot), 16'($rtoi($floor(carrier_ratio * 16384.0 + 0.5)))
            });
endtask

// Offer a record stamped delay samples before now with the driver's motion
task automatic nav_send_motion(input int delay, output bit taken);
  real pos;
  real vel;
  logic [63:0] t;
  t = (ts_now_model() > 64'(delay)) ? ts_now_model() - 64'(delay) : '0;
  u_nav.motion_at(cyc_now() - 64'(delay), pos, vel);
  u_nav.send(u_nav.make_record(t, pos, vel, u_nav.stream_acc), 64, taken);
endtask

// Stream records while nav_stream_on is set
task automatic nav_stream_loop();
  bit taken;
  forever begin
    if (!nav_stream_on || !rst_n) begin
      @(posedge clk);
      continue;
    end
    nav_send_motion(u_nav.stream_delay, taken);
    if (taken) nav_stream_taken++;
    repeat (u_nav.stream_period) @(posedge clk);
  end
endtask

task automatic nav_start();
  nav_watch_on = 1;
  fork
    nav_stream_loop();
  join_none
endtask

function automatic int nav_reject_count(logic [31:0] status);
  return int'(status[31:16]);
endfunction

// Read back prediction registers, the position read latching the others
task automatic nav_read_pred(output logic [31:0] pos, output logic [31:0] vel,
                             output logic [31:0] ts);
  nav_read(NAV_PRED_POS, pos);
  nav_read(NAV_PRED_VEL, vel);
  nav_read(NAV_PRED_TS, ts);
endtask

// Tests

// Records accepted, rejected as later than now or older than the held one, and counted
task automatic nav_test_records();
  logic [31:0] status;
  logic [31:0] pos;
  logic [31:0] vel;
  logic [31:0] ts;
  logic [63:0] t_held;
  bit taken;
  int rejects;

  nav_start();
  rejects = 0;
  wait_cycles(50);
  nav_read(NAV_STATUS, status);
  if (status[10] !== 1'b0) nav_fail($sformatf("HELD set before any record, %08h", status));

  // Later than now with no record held, also with the top bit set
  u_nav.send(u_nav.make_record(ts_now_model() + 10, 1200.0, 80.0, 0.0), 64, taken);
  rejects++;
  u_nav.send(u_nav.make_record(64'hFFFF_FFFF_FFFF_FF00, 1200.0, 80.0, 0.0), 64, taken);
  rejects++;

  // Accepted, then later than now, older, equal
  t_held = ts_now_model() - 50;
  u_nav.send(u_nav.make_record(t_held, 1200.0, 80.0, 0.5), 64, taken);
  u_nav.send(u_nav.make_record(ts_now_model() + 10, 1200.0, 80.0, 0.0), 64, taken);
  rejects++;
  u_nav.send(u_nav.make_record(t_held - 1, 1200.0, 80.0, 0.0), 64, taken);
  rejects++;
  u_nav.send(u_nav.make_record(t_held, 1200.5, 80.0, 0.5), 64, taken);

  // Back to back: the second is judged against the first
  u_nav.send(u_nav.make_record(ts_now_model() - 5, 1201.0, 81.0, 0.0), 64, taken);
  u_nav.send(u_nav.make_record(ts_now_model() - 40, 1201.0, 81.0, 0.0), 64, taken);
  rejects++;
  u_nav.send(u_nav.make_record(ts_now_model(), 1201.0, 81.0, -0.25), 64, taken);

  // Later than now as an unsigned number, whatever its top bit
  u_nav.send(u_nav.make_record(64'hFFFF_FFFF_FFFF_FF00, 1201.0, 81.0, 0.0), 64, taken);
  rejects++;
  wait_cycles(10);
  nav_read(NAV_STATUS, status);
  $display("[%0d] nav: NAV_STATUS %08h after %0d rejects", cyc_now(), status, rejects);
  if (nav_reject_count(status) != rejects || status[10] !== 1'b1)
    nav_fail($sformatf("NAV_STATUS %08h, expected %0d rejects and a held record", status, rejects));
  reg_expect(ADDR_INT_STAT, 32'd1 << NAV_IRQ_REJECT, 32'd1 << NAV_IRQ_REJECT);

  // Predictions of later ticks
  for (int k = 0; k < 6; k++) begin
    wait_cycles($urandom_range(150, 700));
    nav_read_pred(pos, vel, ts);
    $display("[%0d] nav: PRED_POS %0d PRED_VEL %0d PRED_TS %0d", cyc_now(), $signed(pos),
             $signed(vel), ts);
  end

  // A counter clear
  reg_write(ADDR_CMD, 32'h2);
  wait_cycles(5);
  nav_read(NAV_STATUS, status);
  if (nav_reject_count(status) != 0)
    nav_fail($sformatf("REJECT_CNT %0d after a clear", status[31:16]));
  reg_write(ADDR_INT_STAT, 32'd1 << NAV_IRQ_REJECT);
  wait_cycles(200);
endtask

// tready low in rst_n, the first cycle after it and the control-plane reset
task automatic nav_test_ready();
  longint unsigned low_first;
  longint unsigned high_first;
  longint unsigned start;
  logic [31:0] status;
  bit taken;

  nav_start();
  u_nav.stream(cyc_now(), 500.0, 60.0, 0.0, 300, 20);
  nav_stream_on = 1;
  wait_cycles(1500);

  // rst_n in mid-stream
  low_first = cyc_now();
  drive_rst_n(6);
  high_first = cyc_now();
  wait_cycles(4);
  for (longint unsigned c = low_first; c < high_first; c++)
    if (nav_ready_seen.exists(c) && nav_ready_seen[c] !== 1'b0)
      nav_fail($sformatf("s_nav_tready %b while rst_n is low in cycle %0d", nav_ready_seen[c], c));
  for (longint unsigned c = high_first - 1; c <= high_first + 1; c++)
    $display(
        "[%0d] nav: cycle %0d rst_n %b tready %b", cyc_now(), c, nav_rstn_seen[c], nav_ready_seen[c]
    );
  if (nav_ready_seen[high_first] !== 1'b0)
    nav_fail($sformatf("s_nav_tready %b in the first cycle after rst_n", nav_ready_seen[high_first]
             ));
  if (nav_ready_seen[high_first+1] !== 1'b1)
    nav_fail($sformatf(
             "s_nav_tready %b in the second cycle after rst_n", nav_ready_seen[high_first+1]));
  wait_cycles(1000);

  // Control-plane reset with records offered every cycle across it
  nav_stream_on = 0;
  wait_cycles(400);
  start = cyc_now() + 100;
  fork
    begin
      while (cyc_now() < start + 40) begin
        nav_send_motion(10, taken);
      end
    end
    begin
      tx_wr_at(ADDR_RESET, 32'd4, start);
    end
  join
  for (longint unsigned c = start; c < start + RST_LEN; c++)
    if (nav_ready_seen[c] !== 1'b0)
      nav_fail($sformatf("s_nav_tready %b in control reset cycle %0d", nav_ready_seen[c], c));
  if (nav_ready_seen[start+RST_LEN] !== 1'b1)
    nav_fail("s_nav_tready not high in the first cycle after the control-plane reset");
  nav_read(NAV_STATUS, status);
  $display("[%0d] nav: NAV_STATUS %08h after the control-plane reset", cyc_now(), status);
  nav_stream_on = 1;
  wait_cycles(1500);
endtask

// Timestamp loads forward and backward with navigation running
task automatic nav_test_tsload();
  logic [31:0] status;
  logic [31:0] pos;
  logic [31:0] vel;
  logic [31:0] ts;
  logic [63:0] target;
  logic [1:0] resp;
  bit taken;

  nav_start();
  u_nav.stream(cyc_now(), 2000.0, 90.0, 0.2, 700, 150);
  nav_stream_on = 1;
  wait_cycles(2500);
  for (int step = 0; step < 2; step++) begin
    target = (step == 0) ? 64'd5_000_000_000 : 64'd1000;

    // A command queued beyond the load is cancelled
    push_command(KIND_NCO, 0, 0, ts_now_model() + 5000, 32'h0010_0000, 32'd0, resp);
    reg_write(ADDR_TS_LOAD_LO, target[31:0]);
    reg_write(ADDR_TS_LOAD_HI, target[63:32]);
    reg_write(ADDR_CMD, 32'h1);
    wait_cycles(3);
    pulse_frame_sync();
    $display("[%0d] nav: timestamp load to %0d", cyc_now(), target);
    wait_cycles(D_LOAD + 5);
    if (ts_now_model() < target || ts_now_model() > target + 64'd100)
      nav_fail($sformatf("now %0d after the load to %0d", ts_now_model(), target));
    wait_cycles(2000);
    nav_read(NAV_STATUS, status);
    nav_read_pred(pos, vel, ts);
    $display("[%0d] nav: after the load NAV_STATUS %08h PRED_TS %0d", cyc_now(), status, ts);
    if (nav_reject_count(status) != 0)
      nav_fail($sformatf("%0d records rejected after the load", nav_reject_count(status)));
  end

  // A record stamped in the old time base is now later than now
  nav_stream_on = 0;
  wait_cycles(800);
  u_nav.send(u_nav.make_record(64'd5_000_100_000, 2000.0, 90.0, 0.0), 64, taken);
  wait_cycles(10);
  nav_read(NAV_STATUS, status);
  if (nav_reject_count(status) != 1)
    nav_fail($sformatf("old-base record: REJECT_CNT %0d, expected 1", nav_reject_count(status)));
  nav_stream_on = 1;
  wait_cycles(1500);
endtask

// Mast table through AXI, and the predictor stepping through it
task automatic nav_test_mast_table();
  logic [31:0] data;
  logic [31:0] word[4];
  int entry;
  logic [31:0] status;
  logic [31:0] pos;
  logic [31:0] vel;
  logic [31:0] ts;
  logic [1:0] resp;

  nav_start();

  // Random contents, some words by single bytes, read back
  for (int m = 0; m < N_MAST; m++)
    for (int w = 0; w < 4; w++) reg_write(nav_mast_addr(m, w), $urandom);
  for (int k = 0; k < 24; k++) begin
    entry = $urandom_range(0, N_MAST - 1);
    axil_write(nav_mast_addr(entry, $urandom_range(0, 3)), $urandom, 4'(1 << $urandom_range(0, 3)),
               resp);
  end
  for (int k = 0; k < 48; k++) begin
    entry = $urandom_range(0, N_MAST - 1);
    nav_read(nav_mast_addr(entry, k % 4), data);
  end
  // Accesses that start around the predictor's table reads at each tick (every 400 cycles
  // from cycle 0), one offset per tick
  for (int offset = -6; offset <= 6; offset++) begin
    while (cyc_now() % 400 != 64'((offset + 400) % 400)) @(posedge clk);
    entry = $urandom_range(0, N_MAST - 1);
    if (offset % 2 == 0) reg_write(nav_mast_addr(entry, 2), $urandom);
    else nav_read(nav_mast_addr(entry, 2), data);
  end
  if (N_MAST < 256) begin
    reg_read(nav_mast_addr(N_MAST, 0), data, RESP_SLVERR);
    reg_write(nav_mast_addr(N_MAST, 3), 32'hFFFF_FFFF, RESP_SLVERR);
  end

  // Sorted masts 100 m apart, 5 m off the track, and a train that has run past three of them
  for (int m = 0; m < N_MAST; m++)
    nav_write_mast(m, 100.0 * real'(m + 1), 5.0, 6.0, 1.0, m % 4, m, m < N_MAST - 2);
  reg_write(NAV_CTRL, 32'h100 | 32'd1);
  u_nav.stream(cyc_now(), 100.0 * 4.0 + 20.0, 97.0, 0.0, 1500, 100);
  nav_stream_on = 1;
  for (int k = 0; k < 16; k++) begin
    wait_cycles($urandom_range(150, 450));
    nav_read(NAV_STATUS, status);
    $display("[%0d] nav: MAST_CUR %0d", cyc_now(), status[7:0]);
  end
  if (status[7:0] != 8'd4) nav_fail($sformatf("MAST_CUR %0d, expected 4", status[7:0]));
  nav_read_pred(pos, vel, ts);
  if (N_MAST < 256) reg_write(NAV_CTRL, 32'h100 | 32'(N_MAST), RESP_SLVERR);
  wait_cycles(500);
endtask

// Staleness, the alarm and their end with a new record
task automatic nav_test_stale();
  logic [31:0] status;
  logic [31:0] ts_before;
  logic [31:0] pos;
  logic [31:0] vel;
  logic [31:0] ts;
  bit taken;

  nav_start();
  reg_write(NAV_COAST_AGE, 32'd3000);
  reg_write(NAV_MAX_AGE, 32'd9000);
  reg_write(ADDR_INT_SIG_EN, (32'd1 << NAV_IRQ_STALE) | (32'd1 << NAV_IRQ_ALARM));
  u_nav.stream(cyc_now(), 800.0, 40.0, 0.0, 1000, 100);
  nav_send_motion(100, taken);
  for (int k = 0; k < 30; k++) begin
    wait_cycles(400);
    nav_read(NAV_STATUS, status);
    if (k == 5) nav_read(NAV_HO_STATUS, ts);
  end
  nav_read(NAV_STATUS, status);
  if (status[9:8] != 2'b11)
    nav_fail($sformatf("NAV_STATUS %08h, expected stale and alarm", status));
  nav_read_pred(pos, vel, ts_before);
  wait_cycles(1200);
  nav_read_pred(pos, vel, ts);
  if (ts != ts_before) nav_fail("a prediction was made while the alarm held");
  nav_read(NAV_HO_STATUS, ts);
  reg_write(ADDR_INT_STAT, (32'd1 << NAV_IRQ_STALE) | (32'd1 << NAV_IRQ_ALARM));
  nav_send_motion(100, taken);
  wait_cycles(20);
  nav_read(NAV_STATUS, status);
  if (status[9:8] != 2'b00) nav_fail($sformatf("NAV_STATUS %08h after a new record", status));
  wait_cycles(1000);
endtask

// Automatic mode

// Clear the training slots in the mask, so every slot a mast names holds known samples
task automatic nav_clear_slots(input logic [3:0] mask);
  for (int slot = 0; slot < 4; slot++)
    if (mask[slot])
      for (int k = 0; k < 256; k++) reg_write(16'h2000 + 16'(1024 * slot + 4 * k), 32'd0);
endtask

// Bring up automatic mode: training slots, mast table, frames, stream, INIT
task automatic nav_auto_bringup(input int m0, input real speed, input real start_m,
                                input int frame_len, input logic [31:0] ho_cfg,
                                input logic [3:0] clear_slots = 4'hF, input bit one_slot = 0,
                                input bit tx_on = 0);
  logic [31:0] data;
  nav_clear_slots(clear_slots);
  for (int m = 0; m < N_MAST; m++)
    nav_write_mast(m, 100.0 * real'(m), 5.0, 0.0, 1.0, one_slot ? 0 : m % 4, m, 1);
  reg_write(NAV_CTRL, 32'h100 | 32'(m0));
  reg_write(NAV_HO_CFG, ho_cfg);
  reg_write(NAV_HO_MARGIN, 32'h10);
  reg_write(ADDR_FRAME_LEN, 32'(frame_len));

  // Training windows 1000 samples into frames long enough for both sequences
  if (frame_len >= 16384)
    for (int b = 0; b < N_BEAM; b++) reg_write(beam_addr(b, 16'h1C), 32'd1000);
  nav_frame_tag = ts_now_model();
  nav_frame_cyc = cyc_now();
  pulse_frame_sync();
  u_nav.stream(cyc_now(), start_m, speed, 0.0, 800, 100);
  nav_stream_on = 1;
  wait_cycles(1200);
  reg_write(ADDR_CTRL, tx_on ? 32'h6 : 32'h4);
  reg_write(NAV_HO_CTRL, 32'h1);
  for (int k = 0; k < 20; k++) begin
    nav_read(NAV_HO_CTRL, data);
    if (data[0] == 1'b0) break;
    wait_cycles(100);
  end
  nav_read(NAV_HO_STATUS, data);
  $display("[%0d] nav: HO_STATUS %08h after INIT", cyc_now(), data);
  if (data[4] !== 1'b1)
    nav_fail($sformatf("scheduler not active after INIT, HO_STATUS %08h", data));
endtask

// Make a beam's shadow ready by software, so that the scheduler swaps it
task automatic nav_software_ready(input int beam);
  int bank;
  logic [1:0] resp;
  tx_wait_free(beam, bank);
  for (int e = 0; e < N_ELEM; e++)
    axil_write(coef_addr(bank, beam, e, 0), 32'h0_4000 + 32'(e), 4'hF, resp);
  axil_write(ADDR_SHADOW_CTRL, 32'd1 << beam, 4'hF, resp);
  $display("[%0d] nav: beam %0d shadow marked ready by software, response %0d", cyc_now(), beam,
           resp);
endtask

// Handover end to end: ports 0 and 1 change roles on one frame boundary
task automatic nav_test_handover();
  logic [31:0] status;
  logic [31:0] map_before;
  logic [31:0] map_after;
  logic [31:0] frame_next;
  int m0;
  int spare;

  if (N_BEAM < 3) begin
    nav_fail("automatic mode needs three beams");
    return;
  end
  nav_start();
  m0 = 3;
  elem_random(100);

  // The sink follows software map commands only, the flow check above follows the ports
  expect_outputs_per_valid(0);
  nav_auto_bringup(m0, 480.0, 100.0 * real'(m0) - 0.004, 4096, 32'h0020_0801);
  nav_read(ADDR_BEAM_MAP, map_before);
  spare = int'(map_before[5:4]);
  nav_software_ready(spare);
  for (int p = 0; p < N_BEAM; p++) begin
    nav_tid_last[p] = '0;
    nav_tid_changes[p] = 0;
  end
  nav_tid_on = 1;

  // Wait for the commit and the roles to change
  for (int k = 0; k < 120; k++) begin
    wait_cycles(500);
    nav_read(NAV_HO_STATUS, status);
    if (status[1:0] == 2'(spare)) break;
  end
  nav_read(ADDR_FRAME_NEXT_LO, frame_next);
  wait_cycles(L_RX + 10);
  nav_read(ADDR_BEAM_MAP, map_after);
  $display(
      "[%0d] nav: HO_STATUS %08h, map %08h to %08h, port 0 tid %04h from tag %0d, port 1 %04h from %0d",
      cyc_now(), status, map_before, map_after, nav_tid_last[0], nav_tid_change_tag[0],
      nav_tid_last[1], nav_tid_change_tag[1]);
  if (status[1:0] != 2'(spare) || status[3:2] != map_before[1:0])
    nav_fail($sformatf("roles after the handover: HO_STATUS %08h", status));
  if (nav_tid_last[0][7:0] != 8'(spare) || nav_tid_last[0][15:8] != 8'(m0 + 1))
    nav_fail($sformatf("port 0 tid %04h after the handover", nav_tid_last[0]));
  if (nav_tid_change_tag[0] != nav_tid_change_tag[1])
    nav_fail("ports 0 and 1 changed on different samples");
  if ((nav_tid_change_tag[0] - nav_frame_tag) % 4096 != 0)
    nav_fail($sformatf("handover on tag %0d, not a frame boundary", nav_tid_change_tag[0]));
  reg_expect(ADDR_INT_STAT, 32'd1 << NAV_IRQ_HO_DONE, 32'd1 << NAV_IRQ_HO_DONE);
  wait_cycles(500);
endtask

// Mark a beam's free shadow ready with no handover queued, with its window in flight when busy
// is set, and expect it swapped at once rather than at a frame boundary
task automatic nav_swap_now(input int beam, input bit busy);
  logic [31:0] train_stat;
  logic [31:0] state_before;
  logic [31:0] state;
  logic [31:0] status;
  logic [1:0] resp;
  longint marked;
  int bank;
  bit found;
  bit swapped;

  found = 0;
  for (int k = 0; k < 2000 && !found; k++) begin
    reg_read(beam_addr(beam, 16'h30), train_stat);
    nav_read(ADDR_SHADOW_STATE, state_before);
    nav_read(NAV_HO_STATUS, status);
    found = train_stat[11] == busy && state_before[2*beam+:2] == 2'd0 && !status[28];
    if (!found) wait_cycles(50);
  end
  if (!found) begin
    nav_fail($sformatf("beam %0d never free with TRAIN_STAT.BUSY %0d", beam, busy));
    return;
  end
  if ((ts_now_model() - nav_frame_tag) % 64'd16384 > 64'd14000)
    nav_fail("the ready mark falls too close to a frame boundary to tell the swap rules apart");
  bank = 1 - int'(state_before[16+beam]);
  for (int e = 0; e < N_ELEM; e++)
    axil_write(coef_addr(bank, beam, e, 0), 32'h0_3000 + 32'(32 * e), 4'hF, resp);
  axil_write(ADDR_SHADOW_CTRL, 32'd1 << beam, 4'hF, resp);
  marked  = longint'(b_last_cyc);
  swapped = 0;
  while (longint'(cyc_now()) < marked + D_MIN + 40 && !swapped) begin
    nav_read(ADDR_SHADOW_STATE, state);
    swapped = state[16+beam] != state_before[16+beam];
  end
  $display("[%0d] nav: beam %0d marked ready in cycle %0d with BUSY %0d, SHADOW_STATE %08h",
           cyc_now(), beam, marked, busy, state);
  if (!swapped)
    nav_fail($sformatf("beam %0d marked ready with no handover queued not swapped at once", beam));
endtask

// Training-sequence masts, one per beam. Array mast b stands where beam b's mast from INIT stands
// and sends at the beam's window offset, and its slot is written before the bring-up.
localparam int NavSwapFrame = 16384;
localparam int NavSwapSpacing = 1000;
localparam int NavSwapEarly = 1000;
localparam int NavSwapGuess = 4000;
localparam int NavSwapAim = 700;

int nav_swap_offset[N_BEAM];

function automatic int nav_init_mast(input int m0, input int beam);
  return (beam == 0) ? m0 : (beam == 1) ? m0 - 1 : m0 + beam - 1;
endfunction

task automatic nav_write_sequences(input int m0);
  int slot;
  for (int b = 0; b < N_BEAM; b++) begin
    mast_sequence(b, 256, 8000.0);
    slot = nav_init_mast(m0, b) % 4;
    for (int k = 0; k < 256; k++)
    reg_write(16'h2000 + 16'(1024 * slot + 4 * k), mast_train_word(b, k));
  end
endtask

task automatic nav_place_masts(input int m0);
  real pos;
  real vel;
  u_nav.motion_at(cyc_now(), pos, vel);
  for (int b = 0; b < N_BEAM; b++)
    mast_pass(b, longint'(cyc_now()), pos, vel, 0.0, 100.0 * real'(nav_init_mast(m0, b)), 5.0, 0.0,
              28.0e9, 0.0, nav_swap_offset[b]);
  mast_frames(longint'(nav_frame_cyc), longint'(NavSwapFrame), longint'(NavSwapSpacing));
endtask

// Move a beam's window and its mast's sequences together, between two windows
task automatic nav_set_offset(input int beam, input int offset);
  nav_swap_offset[beam] = offset;
  reg_write(beam_addr(beam, 16'h1C), 32'(offset));
  u_array.mast_offset[beam] = offset;
endtask

// Measure the samples from each window offset to the ready mark through SHADOW_STATE. A re-steer
// that started before the window can hold the shadow for a few hundred cycles, so the first 2000
// samples are ignored.
task automatic nav_ready_latency(input int ahead, input int spare, output int lat_ahead,
                                 output int lat_spare);
  logic [31:0] state;
  logic [63:0] boundary;
  bit seen_ahead;
  bit seen_spare;
  nav_wait_frame_offset(NavSwapFrame, 64);
  boundary = ts_now_model() - 64'd64;
  while (ts_now_model() < boundary + 64'(nav_swap_offset[ahead]) &&
         ts_now_model() < boundary + 64'(nav_swap_offset[spare]))
    @(posedge clk);
  seen_ahead = 0;
  seen_spare = 0;
  lat_ahead  = -1;
  lat_spare  = -1;
  while (!(seen_ahead && seen_spare) && ts_now_model() < boundary + 64'(2 * NavSwapFrame)) begin
    nav_read(ADDR_SHADOW_STATE, state);
    if (!seen_ahead && ts_now_model() > boundary + 64'(nav_swap_offset[ahead] + 2000) &&
        state[2*ahead+:2] != 2'd0) begin
      seen_ahead = 1;
      lat_ahead  = int'(ts_now_model() - boundary) - nav_swap_offset[ahead];
    end
    if (!seen_spare && ts_now_model() > boundary + 64'(nav_swap_offset[spare] + 2000) &&
        state[2*spare+:2] != 2'd0) begin
      seen_spare = 1;
      lat_spare  = int'(ts_now_model() - boundary) - nav_swap_offset[spare];
    end
  end
  $display("[%0d] nav: ready marks %0d (beam %0d) and %0d (beam %0d) samples after the offsets",
           cyc_now(), lat_ahead, ahead, lat_spare, spare);
endtask

// A handover switch with bank swaps of adaptive weights on the old and the new AHEAD beam, all on
// one frame boundary. Every other swap applies at once.
task automatic nav_test_handover_swap();
  logic [31:0] status;
  logic [31:0] state;
  logic [31:0] after;
  logic [31:0] map_before;
  logic [31:0] frame_next;
  logic [31:0] train_stat;
  logic [63:0] boundary;
  int m0;
  int ahead;
  int spare;
  int lat_ahead;
  int lat_spare;
  int beams[2];

  if (N_BEAM < 3) begin
    nav_fail("automatic mode needs three beams");
    return;
  end
  nav_start();
  m0 = 3;
  expect_outputs_per_valid(0);

  // Modem traffic on every port, so the switch is seen on transmit too
  tx_modem_random(100, 14);

  // Noise at 0 dB element SNR, and every served mast sending in its own slot
  elem_plane_clear();
  elem_plane_waves(-12.0, 0.0, 16);
  nav_write_sequences(m0);
  reg_write(NAV_TRAIN_SPACING, 32'(NavSwapSpacing));
  nav_auto_bringup(m0, 480.0, 100.0 * real'(m0) - 0.120, NavSwapFrame, 32'h0020_0801, 4'h0, 0, 1);
  nav_read(ADDR_BEAM_MAP, map_before);
  ahead = int'(map_before[1:0]);
  spare = int'(map_before[5:4]);
  for (int b = 0; b < N_BEAM; b++)
    nav_set_offset(b, (b == ahead || b == spare) ? NavSwapGuess : NavSwapEarly);
  nav_place_masts(m0);

  // Software swaps apply at once, with and without the spare's window in flight
  nav_swap_now(spare, 0);
  nav_swap_now(spare, 1);

  // Move the two beams' windows so that their results land shortly before a boundary
  nav_ready_latency(ahead, spare, lat_ahead, lat_spare);
  if (lat_ahead < 0 || lat_spare < 0) begin
    nav_fail("no ready mark of a training result seen");
    return;
  end
  nav_wait_frame_offset(NavSwapFrame, NavSwapFrame - 2000);
  nav_set_offset(ahead, NavSwapFrame - NavSwapAim - lat_ahead);
  nav_set_offset(spare, NavSwapFrame - NavSwapAim - lat_spare);
  $display("[%0d] nav: window offsets %0d (beam %0d) and %0d (beam %0d)", cyc_now(),
           nav_swap_offset[ahead], ahead, nav_swap_offset[spare], spare);
  for (int p = 0; p < N_BEAM; p++) begin
    nav_tid_last[p] = '0;
    nav_tid_changes[p] = 0;
  end
  nav_tid_on = 1;

  // Wait for the handover to be queued
  for (int k = 0; k < 1500; k++) begin
    nav_read(NAV_HO_STATUS, status);
    if (status[28] || status[1:0] != 2'(ahead)) break;
    wait_cycles(100);
  end
  nav_read(ADDR_FRAME_NEXT_LO, frame_next);
  boundary = ts_now_model();
  boundary[31:0] = frame_next;
  $display("[%0d] nav: handover queued for boundary %0d, HO_STATUS %08h", cyc_now(), boundary,
           status);
  if (!status[28]) begin
    nav_fail($sformatf("no handover queued with the offsets in place, HO_STATUS %08h", status));
    return;
  end

  // Expect both swaps held for the handover and applied A cycles ahead of its boundary
  while (ts_now_model() + 64'd60 < boundary) @(posedge clk);
  nav_read(ADDR_SHADOW_STATE, state);
  while (ts_now_model() < boundary + 64'd10) @(posedge clk);
  nav_read(ADDR_SHADOW_STATE, after);
  $display("[%0d] nav: SHADOW_STATE %08h before and %08h after the boundary", cyc_now(), state,
           after);
  beams[0] = ahead;
  beams[1] = spare;
  foreach (beams[i]) begin
    if (state[2*beams[i]+:2] != 2'd2)
      nav_fail($sformatf("beam %0d not queued before the boundary", beams[i]));
    if (after[2*beams[i]+:2] != 2'd3 || after[16+beams[i]] == state[16+beams[i]])
      nav_fail($sformatf("beam %0d not swapped on the boundary", beams[i]));
    reg_read(beam_addr(beams[i], 16'h30), train_stat);
    $display("[%0d] nav: beam %0d TRAIN_STAT %08h", cyc_now(), beams[i], train_stat);
    if (train_stat[10:9] != 2'b00)
      nav_fail($sformatf(
               "beam %0d swapped without adaptive weights, TRAIN_STAT %08h", beams[i], train_stat));
  end
  wait_cycles(L_RX + 10);
  $display("[%0d] nav: port 0 tid %04h from tag %0d, port 1 %04h from %0d, boundary %0d",
           cyc_now(), nav_tid_last[0], nav_tid_change_tag[0], nav_tid_last[1],
           nav_tid_change_tag[1], boundary);
  if (nav_tid_change_tag[0] != boundary || nav_tid_change_tag[1] != boundary)
    nav_fail("the map did not switch on the boundary sample");
  if (nav_tid_last[0][7:0] != 8'(spare)) nav_fail($sformatf("port 0 tid %04h", nav_tid_last[0]));

  // The checker compares the samples around the boundary on both paths
  measure($sformatf("HANDOVER_SWAP %0d %0d %0d", spare, boundary, ahead));
  wait_cycles(300);
endtask

// Wait for an offset into the next frame, frames counted from the bring-up pulse
task automatic nav_wait_frame_offset(input int frame_len, input int offset);
  logic [63:0] now;
  logic [63:0] target;
  now = ts_now_model();
  target = now - (now - nav_frame_tag) % 64'(frame_len) + 64'(offset);
  if (target <= now) target += 64'(frame_len);
  while (ts_now_model() < target) @(posedge clk);
endtask

// Check the irq level a few cycles after a status read or clear
task automatic nav_expect_irq(input bit level, input string what);
  wait_cycles(3);
  if (irq !== level) nav_fail($sformatf("irq %b %s, expected %b", irq, what, level));
endtask

task automatic nav_expect_int(input int bit_index, input bit level, input string what);
  logic [31:0] stat;
  nav_read(ADDR_INT_STAT, stat);
  if (stat[bit_index] !== level)
    nav_fail($sformatf("INT_STAT %08h %s, bit %0d expected %b", stat, what, bit_index, level));
endtask

// Bring up automatic mode with every mast in training slot 0. The BEHIND beam and the spares
// are then blocked by the slot conflict, so only software can make the next spare ready.
task automatic nav_defer_bringup(input int defer_limit, output int ahead, output int spare);
  logic [31:0] map_before;
  logic [31:0] ho_cfg;
  ho_cfg = {8'h00, 8'h20, 8'(defer_limit), 8'h01};
  nav_auto_bringup(3, 480.0, 299.996, 4096, ho_cfg, 4'h1, 1);
  nav_read(ADDR_BEAM_MAP, map_before);
  ahead = int'(map_before[1:0]);
  spare = int'(map_before[5:4]);
  for (int p = 0; p < N_BEAM; p++) begin
    nav_tid_last[p] = '0;
    nav_tid_changes[p] = 0;
  end
  nav_tid_on = 1;
endtask

// Read HO_STATUS after the decision of each frame until the first deferral
task automatic nav_wait_first_defer(input int ahead, input int spare, output logic [31:0] status);
  for (int k = 0; k < 40; k++) begin
    nav_wait_frame_offset(4096, 600);
    nav_read(NAV_HO_STATUS, status);
    if (status[15:8] != 8'd0) break;
  end
  $display("[%0d] nav: first deferral, HO_STATUS %08h, AHEAD beam %0d, next spare %0d", cyc_now(),
           status, ahead, spare);
  if (status[15:8] != 8'd1)
    nav_fail($sformatf("DEFER_CNT %0d at the first deferral", status[15:8]));
  if (status[24+spare] !== 1'b1)
    nav_fail($sformatf(
             "next spare %0d not blocked by the slot conflict, HO_STATUS %08h", spare, status));
  if (status[1:0] != 2'(ahead) || status[28] !== 1'b0)
    nav_fail($sformatf("handover queued or committed with an unready spare, HO_STATUS %08h", status
             ));
endtask

// Deferral frame by frame to the limit, then a handover once the spare is ready
task automatic nav_test_defer();
  localparam int Limit = 5;
  logic [31:0] status;
  logic [31:0] data;
  logic [31:0] defer_bit;
  logic [31:0] alarm_bit;
  int ahead;
  int spare;

  if (N_BEAM < 3) begin
    nav_fail("automatic mode needs three beams");
    return;
  end
  nav_start();
  elem_random(100);
  expect_outputs_per_valid(0);
  defer_bit = 32'd1 << NAV_IRQ_DEFER;
  alarm_bit = 32'd1 << NAV_IRQ_DEFER_ALARM;
  nav_irq_high = 0;
  nav_irq_watch = 1;
  nav_defer_bringup(Limit, ahead, spare);

  // Check the first deferral with INT_SIG_EN clear
  nav_wait_first_defer(ahead, spare, status);
  nav_expect_int(NAV_IRQ_DEFER, 1, "after the first deferral");
  if (nav_irq_high != 0)
    nav_fail($sformatf("irq high for %0d cycles with INT_SIG_EN clear", nav_irq_high));
  reg_write(ADDR_INT_STAT, defer_bit);
  reg_write(ADDR_INT_STAT_EN, NAV_INT_STAT_EN_ALL & ~defer_bit);

  // Check the second deferral with INT_STAT_EN clear
  nav_wait_frame_offset(4096, 600);
  nav_read(NAV_HO_STATUS, status);
  if (status[15:8] != 8'd2) nav_fail($sformatf("DEFER_CNT %0d in the second frame", status[15:8]));
  nav_expect_int(NAV_IRQ_DEFER, 0, "with INT_STAT_EN.HO_DEFER clear");
  reg_write(ADDR_INT_STAT_EN, NAV_INT_STAT_EN_ALL);
  reg_write(ADDR_INT_SIG_EN, defer_bit);
  nav_expect_irq(0, "with HO_DEFER clear");

  // Check one deferral a frame, each raising irq until cleared
  for (int count = 3; count < Limit; count++) begin
    nav_wait_frame_offset(4096, 600);
    nav_read(NAV_HO_STATUS, status);
    $display("[%0d] nav: HO_STATUS %08h", cyc_now(), status);
    if (status[15:8] != 8'(count) || status[6] !== 1'b0)
      nav_fail($sformatf("HO_STATUS %08h, expected DEFER_CNT %0d without the alarm", status, count
               ));
    nav_expect_int(NAV_IRQ_DEFER, 1, "after a deferral");
    nav_expect_int(NAV_IRQ_DEFER_ALARM, 0, "below the limit");
    nav_expect_irq(1, "with HO_DEFER set and signalled");
    reg_write(ADDR_INT_STAT, defer_bit);
    nav_expect_irq(0, "after the W1C clear of HO_DEFER");
  end
  reg_write(ADDR_INT_SIG_EN, defer_bit | alarm_bit);

  // Reach the limit, the alarm pulses once
  nav_wait_frame_offset(4096, 600);
  nav_read(NAV_HO_STATUS, status);
  $display("[%0d] nav: HO_STATUS %08h at the limit", cyc_now(), status);
  if (status[15:8] != 8'(Limit) || status[6] !== 1'b1)
    nav_fail($sformatf("HO_STATUS %08h, expected DEFER_CNT %0d and DEFER_ALARM", status, Limit));
  nav_expect_int(NAV_IRQ_DEFER_ALARM, 1, "at the limit");
  nav_expect_irq(1, "with DEFER_ALARM set and signalled");
  reg_write(ADDR_INT_STAT, defer_bit | alarm_bit);
  nav_expect_irq(0, "after the W1C clear of both");
  nav_wait_frame_offset(4096, 600);
  nav_read(NAV_HO_STATUS, status);
  if (status[15:8] != 8'(Limit + 1) || status[6] !== 1'b1)
    nav_fail(
        $sformatf(
        "HO_STATUS %08h past the limit, expected DEFER_CNT %0d and the alarm", status, Limit + 1));
  nav_expect_int(NAV_IRQ_DEFER, 1, "past the limit");
  nav_expect_int(NAV_IRQ_DEFER_ALARM, 0, "past the limit, the alarm pulses once");
  reg_write(ADDR_INT_STAT, defer_bit);

  // Make the spare ready and wait for the handover
  nav_software_ready(spare);
  for (int k = 0; k < 12; k++) begin
    nav_wait_frame_offset(4096, 600);
    nav_read(NAV_HO_STATUS, status);
    if (status[1:0] == 2'(spare)) break;
  end
  $display("[%0d] nav: HO_STATUS %08h after the spare was made ready", cyc_now(), status);
  if (status[1:0] != 2'(spare) || status[3:2] != 2'(ahead))
    nav_fail($sformatf("no handover to the ready spare, HO_STATUS %08h", status));
  if (status[15:8] != 8'd0) nav_fail($sformatf("DEFER_CNT %0d after the handover", status[15:8]));
  if (status[6] !== 1'b1) nav_fail("DEFER_ALARM cleared by a handover");
  if (nav_tid_last[0][7:0] != 8'(spare)) nav_fail($sformatf("port 0 tid %04h", nav_tid_last[0]));
  nav_expect_int(NAV_IRQ_HO_DONE, 1, "after the handover");

  // Clear the alarm with INIT
  reg_write(NAV_HO_CTRL, 32'h1);
  for (int k = 0; k < 20; k++) begin
    nav_read(NAV_HO_CTRL, data);
    if (data[0] == 1'b0) break;
    wait_cycles(100);
  end
  nav_read(NAV_HO_STATUS, status);
  $display("[%0d] nav: HO_STATUS %08h after INIT", cyc_now(), status);
  if (status[6] !== 1'b0 || status[15:8] != 8'd0 || status[4] !== 1'b1)
    nav_fail($sformatf("HO_STATUS %08h after INIT, expected active without alarm", status));
  reg_write(ADDR_INT_SIG_EN, 32'd0);
  nav_irq_watch = 0;
  wait_cycles(500);
endtask

// Velocity sign change in the records, handovers frozen until INIT
task automatic nav_test_vel_alarm();
  logic [31:0] status;
  logic [31:0] frozen;
  logic [31:0] state_before;
  logic [31:0] state;
  logic [31:0] data;
  logic [31:0] vel_bit;
  real pos;
  real vel;
  int ahead;
  int spare;
  bit raised;

  if (N_BEAM < 3) begin
    nav_fail("automatic mode needs three beams");
    return;
  end
  nav_start();
  elem_random(100);
  expect_outputs_per_valid(0);
  vel_bit = 32'd1 << NAV_IRQ_VEL_ALARM;
  nav_defer_bringup(0, ahead, spare);
  nav_wait_first_defer(ahead, spare, status);
  if (status[7] !== 1'b0) nav_fail($sformatf("VEL_ALARM set while running forward, %08h", status));
  reg_write(ADDR_INT_SIG_EN, vel_bit);
  nav_expect_irq(0, "before the velocity turns");

  // Turn the velocity negative
  u_nav.motion_at(cyc_now(), pos, vel);
  u_nav.stream(cyc_now(), pos, -2.0, 0.0, 800, 100);
  $display("[%0d] nav: records turn to -2 m/s at %0.4f m", cyc_now(), pos);
  raised = 0;
  for (int k = 0; k < 30; k++) begin
    wait_cycles(200);
    nav_read(NAV_HO_STATUS, status);
    if (status[7]) begin
      raised = 1;
      break;
    end
  end
  $display("[%0d] nav: HO_STATUS %08h after the sign change", cyc_now(), status);
  if (!raised) nav_fail("VEL_ALARM not raised by a negative velocity");
  nav_expect_int(NAV_IRQ_VEL_ALARM, 1, "after the sign change");
  nav_expect_irq(1, "with VEL_ALARM set and signalled");
  reg_write(ADDR_INT_STAT, vel_bit | (32'd1 << NAV_IRQ_DEFER));
  nav_expect_irq(0, "after the W1C clear of VEL_ALARM");

  // Check that nothing is decided or deferred while frozen
  nav_wait_frame_offset(4096, 600);
  nav_read(NAV_HO_STATUS, frozen);
  for (int k = 0; k < 3; k++) begin
    nav_wait_frame_offset(4096, 600);
    nav_read(NAV_HO_STATUS, status);
    if (status !== frozen || status[7] !== 1'b1)
      nav_fail($sformatf("HO_STATUS %08h while frozen, was %08h", status, frozen));
  end
  nav_expect_int(NAV_IRQ_VEL_ALARM, 0, "a frame later, the alarm pulses once");
  nav_expect_int(NAV_IRQ_DEFER, 0, "while frozen");

  // Swap a ready spare without a handover
  nav_read(ADDR_SHADOW_STATE, state_before);
  nav_software_ready(spare);
  for (int k = 0; k < 3; k++) nav_wait_frame_offset(4096, 600);
  nav_read(ADDR_SHADOW_STATE, state);
  nav_read(NAV_HO_STATUS, status);
  $display("[%0d] nav: SHADOW_STATE %08h to %08h, HO_STATUS %08h", cyc_now(), state_before, state,
           status);
  if (state[16+spare] == state_before[16+spare])
    nav_fail($sformatf("spare %0d not swapped while frozen", spare));
  if (status[1:0] != 2'(ahead) || status[28] !== 1'b0 || status[15:8] != frozen[15:8])
    nav_fail($sformatf("handover while frozen, HO_STATUS %08h", status));
  nav_expect_int(NAV_IRQ_HO_DONE, 0, "while frozen");

  // Run forward again, still frozen
  u_nav.motion_at(cyc_now(), pos, vel);
  u_nav.stream(cyc_now(), pos, 480.0, 0.0, 800, 100);
  for (int k = 0; k < 3; k++) nav_wait_frame_offset(4096, 600);
  nav_read(NAV_HO_STATUS, status);
  if (status[1:0] != 2'(ahead) || status[7] !== 1'b1 || status[15:8] != frozen[15:8])
    nav_fail($sformatf("HO_STATUS %08h running forward again before INIT", status));

  // Clear the alarm with INIT
  reg_write(NAV_HO_CTRL, 32'h1);
  for (int k = 0; k < 20; k++) begin
    nav_read(NAV_HO_CTRL, data);
    if (data[0] == 1'b0) break;
    wait_cycles(100);
  end
  nav_read(NAV_HO_STATUS, status);
  $display("[%0d] nav: HO_STATUS %08h after INIT", cyc_now(), status);
  if (status[7] !== 1'b0 || status[4] !== 1'b1)
    nav_fail($sformatf("HO_STATUS %08h after INIT, expected active without VEL_ALARM", status));
  reg_write(ADDR_INT_SIG_EN, 32'd0);
  wait_cycles(500);
endtask

// Command sources meeting on the sequencer. A timestamp load puts a multiple of 2^18, where the
// tracker posts a load for beam 0, on a chosen cycle c, and a second INIT makes the scheduler
// post its map at a chosen geo_valid. A software NCO load with the tracker's timestamp shows
// which of the two came last, LAST_INS_NOW gives the software judgement and the port 0 beam
// switch gives the scheduler's.
localparam int NavContLoadOffset = 256;
localparam int NavGeoValid = 158 + N_BEAM;
localparam logic [31:0] NavProbeBase = 32'h5A5A_0000;

always @(posedge clk) begin
  if (nav_tid_on && rst_n && u_log.cyc > L_RX && m_beam_tvalid[0] === 1'b1 &&
      nav_p0_beams.size() > 0 && m_beam_tid[7:0] != 8'(nav_p0_beams[$])) begin
    nav_p0_tags.push_back(m_beam_tuser[63:0]);
    nav_p0_beams.push_back(int'(m_beam_tid[7:0]));
  end
end

// Outcome of one trial, in bench cycles
typedef struct {
  longint c_cycle;
  longint sched_cycle;
  longint sched2_cycle;
  longint sw_target;
  longint sw_cycle;
  bit sw_won;
} nav_trial_t;

longint nav_sw_lag = -1;
longint nav_sched_lag = -1;
int nav_trials = 0;

function automatic logic [31:0] nav_rotated_map();
  logic [31:0] word = '0;
  for (int p = 0; p < N_BEAM; p++) begin
    word[2*p+:2] = 2'((p + 1) % N_BEAM);
    word[16+2*p+:2] = 2'((p + 1) % N_BEAM);
    word[8+p] = 1'b1;
  end
  word[25:24] = 2'b11;
  return word;
endfunction

// Next geo_valid cycle after a cycle, ticks every 400 cycles from cycle 0
function automatic longint nav_next_geo_valid(input longint after);
  return after - (after - NavGeoValid) % 400 + 400;
endfunction

task automatic nav_wait_until(input longint cycle);
  while (longint'(cyc_now()) < cycle) @(posedge clk);
endtask

// Start the push of the staged command in a given cycle
task automatic nav_push_at(input longint call_cycle, output logic [1:0] resp);
  if (longint'(cyc_now()) > call_cycle)
    nav_fail($sformatf("software push meant to start in cycle %0d is late", call_cycle));
  nav_wait_until(call_cycle);
  axil_write(ADDR_CMD_PUSH, 32'd1, 4'hF, resp);
endtask

task automatic nav_stage(input int kind, input int beam, input bit immediate, input logic [63:0] ts,
                         input logic [31:0] arg0);
  reg_write(ADDR_CMD_TS_LO, ts[31:0]);
  reg_write(ADDR_CMD_TS_HI, ts[63:32]);
  reg_write(ADDR_CMD_ARG0, arg0);
  reg_write(ADDR_CMD_ARG1, 32'd0);
  reg_write(ADDR_CMD_CTRL, {23'd0, immediate, 2'd0, 2'(beam), 2'd0, 2'(kind)});
endtask

// Run one trial with c at a residue modulo 400, the probe due at c + sw_offset and a second
// INIT for the geo_valid at c + sched_offset
task automatic nav_cont_trial(input int c_residue, input bit probe, input int sw_offset,
                              input bit reinit, input int sched_offset, output nav_trial_t r);
  logic [63:0] c_now;
  logic [63:0] load_value;
  logic [31:0] data;
  logic [31:0] probe_word;
  logic [1:0] resp;
  longint f;
  longint c_cycle;
  longint x;
  longint g1;
  longint g2;
  int found;

  r.c_cycle = -1;
  r.sched_cycle = -1;
  r.sched2_cycle = -1;
  r.sw_target = -1;
  r.sw_cycle = -1;
  r.sw_won = 0;
  probe_word = NavProbeBase + 32'(nav_trials);
  nav_trials++;

  // Stop automatic mode and apply the rotated map
  reg_write(ADDR_CTRL, 32'd0);
  push_command(KIND_MAP, 0, 1, '0, nav_rotated_map(), 32'd0, resp);
  if (resp !== RESP_OKAY) nav_fail("rotated map refused");

  // Load the timestamp so that a multiple of 2^18 falls on cycle c
  f = longint'(cyc_now()) + 60;
  c_cycle = f + 1800 + (c_residue - (f + 1800) % 400 + 400) % 400;
  c_now = ((ts_now_model() + 64'(c_cycle - f) + 64'd4000) >> 18) + 64'd1 << 18;
  load_value = c_now - 64'(c_cycle - f);
  reg_write(ADDR_TS_LOAD_LO, load_value[31:0]);
  reg_write(ADDR_TS_LOAD_HI, load_value[63:32]);
  reg_write(ADDR_CMD, 32'h1);
  nav_wait_until(f);
  pulse_frame_sync();
  nav_step_from = longint'(f) + D_LOAD + L_RX + 2;
  nav_wait_until(f + D_LOAD + L_RX + 8);
  nav_p0_tags.delete();
  nav_p0_beams.delete();
  nav_p0_beams.push_back(int'(m_beam_tid[7:0]));
  r.c_cycle = c_cycle;

  // Write INIT between two geo_valids
  x = longint'(cyc_now());
  while ((x - NavGeoValid + 4000) % 400 < 120 || (x - NavGeoValid + 4000) % 400 > 200) x++;
  nav_wait_until(x);
  reg_write(ADDR_CTRL, 32'h4);
  reg_write(NAV_HO_CTRL, 32'h1);
  g1 = nav_next_geo_valid(longint'(b_last_cyc));

  // Rotate the map again, so that a second INIT map shows
  nav_wait_until(g1 + 60);
  push_command(KIND_MAP, 0, 1, '0, nav_rotated_map(), 32'd0, resp);

  // Stage an NCO load of beam 0 with the tracker's timestamp
  nav_stage(KIND_NCO, 0, 0, c_now + 64'(NavContLoadOffset), probe_word);
  if (reinit) begin
    g2 = c_cycle + longint'(sched_offset);
    if ((g2 - NavGeoValid) % 400 != 0) nav_fail($sformatf("cycle %0d is no geo_valid", g2));
    nav_wait_until(g2 - 200);
    reg_write(NAV_HO_CTRL, 32'h1);
  end
  if (probe) begin
    r.sw_target = c_cycle + longint'(sw_offset);
    nav_push_at(r.sw_target - nav_sw_lag, resp);
    reg_read(ADDR_LAST_INS_NOW_LO, data);
    r.sw_cycle = c_cycle + longint'($signed(data - c_now[31:0]));
  end

  // Read the outcome once the loads have applied
  nav_wait_until(c_cycle + NavContLoadOffset + 40);
  if (ts_now_model() != c_now + 64'(NavContLoadOffset + 40))
    nav_fail($sformatf(
             "now %0d in cycle %0d, expected %0d",
             ts_now_model(),
             cyc_now(),
             c_now + 64'(NavContLoadOffset + 40)
             ));
  reg_read(beam_addr(0, OFS_NCO_FREQ), data);
  r.sw_won = (data == probe_word);
  found = 0;
  for (int k = 0; k < nav_p0_tags.size(); k++) begin
    if (nav_p0_beams[k+1] != 0) continue;
    if (found == 0) r.sched_cycle = c_cycle + longint'(nav_p0_tags[k] - c_now) - D_MIN;
    else r.sched2_cycle = c_cycle + longint'(nav_p0_tags[k] - c_now) - D_MIN;
    found++;
  end
  if (found != (reinit ? 2 : 1))
    nav_fail($sformatf("%0d scheduler maps seen on port 0, expected %0d", found, reinit ? 2 : 1));
  if (nav_sched_lag >= 0 && r.sched_cycle - g1 != nav_sched_lag)
    nav_fail($sformatf(
             "INIT map judged %0d cycles after its geo_valid, before %0d",
             r.sched_cycle - g1,
             nav_sched_lag
             ));
  if (nav_sched_lag < 0) nav_sched_lag = r.sched_cycle - g1;
  $display(
      "[%0d] nav: trial c %0d: NCO_FREQ %08h (%s), software for %0d judged %0d, maps judged %0d %0d",
      cyc_now(), c_cycle, data, r.sw_won ? "software last" : "tracker last", r.sw_target,
      r.sw_cycle, r.sched_cycle, r.sched2_cycle);
endtask

// Learn the lag from the start of a push to its judgement, with no other source near
task automatic nav_learn_sw_lag();
  logic [31:0] data;
  logic [1:0] resp;
  longint start;
  longint judged;
  longint lag[2];
  for (int k = 0; k < 2; k++) begin
    nav_stage(KIND_NCO, 1, 0, ts_now_model() + 64'd2000, 32'd0);
    wait_cycles(20 + 7 * k);
    start = longint'(cyc_now());
    nav_push_at(start, resp);
    reg_read(ADDR_LAST_INS_NOW_LO, data);
    judged = longint'(cyc_now()) - longint'($signed(ts_now_model() - {32'd0, data}));
    lag[k] = judged - start;
    if (longint'(b_last_cyc) != judged + 2)
      nav_fail($sformatf("push judged in cycle %0d, BVALID in %0d", judged, b_last_cyc));
  end
  $display("[%0d] nav: a push is judged %0d and %0d cycles after it starts", cyc_now(), lag[0],
           lag[1]);
  if (lag[0] != lag[1]) nav_fail("push lag not constant");
  nav_sw_lag = lag[0];
endtask

// Find the cycle of the tracker's judgement after c. A probe judged before the tracker loses
// the last word, one judged with it or after it wins.
task automatic nav_find_tracker(input int c_residue, output int delta, output bit ok);
  nav_trial_t r;
  int lo;
  int hi;
  int mid;
  lo = -16;
  hi = 112;
  ok = 0;
  nav_cont_trial(c_residue, 1, lo, 0, 0, r);
  if (r.sw_won) begin
    nav_fail($sformatf("probe %0d cycles before c won over the tracker's load", -lo));
    return;
  end
  nav_cont_trial(c_residue, 1, hi, 0, 0, r);
  if (!r.sw_won) begin
    nav_fail($sformatf("probe %0d cycles after c lost to the tracker's load", hi));
    return;
  end
  while (hi - lo > 1) begin
    mid = (lo + hi) / 2;
    nav_cont_trial(c_residue, 1, mid, 0, 0, r);
    if (r.sw_won) hi = mid;
    else lo = mid;
  end
  delta = hi;
  ok = 1;
  $display("[%0d] nav: tracker load judged %0d cycles after c (residue %0d)", cyc_now(), delta,
           c_residue);
endtask

task automatic nav_expect_trial(input nav_trial_t r, input longint sw_cycle, input bit sw_won,
                                input longint sched2_cycle, input string what);
  if (r.sw_cycle != sw_cycle || r.sw_won != sw_won)
    nav_fail($sformatf(
             "%s: software judged in cycle %0d (%s last), expected %0d (%s last)",
             what,
             r.sw_cycle,
             r.sw_won ? "software" : "tracker",
             sw_cycle,
             sw_won ? "software" : "tracker"
             ));
  if (sched2_cycle >= 0 && r.sched2_cycle != sched2_cycle)
    nav_fail($sformatf(
             "%s: INIT map judged in cycle %0d, expected %0d", what, r.sched2_cycle, sched2_cycle));
endtask

task automatic nav_test_contention();
  nav_trial_t r;
  int delta;
  int found;
  int residue;
  int sched_offset;
  bit ok;
  bit settled;
  longint c;

  if (N_BEAM < 3) begin
    nav_fail("automatic mode needs three beams");
    return;
  end
  nav_start();
  elem_random(100);
  expect_outputs_per_valid(0);

  // Hold the train still with no frames, so no windows, and track beam 0 alone
  reg_write(NAV_TRK_CFG, {16'(NavContLoadOffset), 16'd0});
  nav_auto_bringup(3, 0.0, 295.0, 0, 32'h2120_0801, 4'h0);
  for (int p = 0; p < N_BEAM; p++) nav_tid_last[p] = '0;
  nav_tid_on = 1;
  nav_learn_sw_lag();

  // Learn the INIT map's lag from its geo_valid
  nav_cont_trial(200, 0, 0, 0, 0, r);
  $display("[%0d] nav: INIT map judged %0d cycles after its geo_valid", cyc_now(), nav_sched_lag);

  // Find the tracker's cycle with the geo_valid placed where the scheduler meets it
  delta   = 24;
  settled = 0;
  for (int k = 0; k < 3 && !settled; k++) begin
    residue = ((NavGeoValid - (delta - int'(nav_sched_lag))) % 400 + 400) % 400;
    nav_find_tracker(residue, found, ok);
    if (!ok) return;
    settled = (found == delta);
    delta   = found;
  end
  if (!settled) begin
    nav_fail("the tracker's cycle moves with the geo_valid phase, no meeting found");
    return;
  end
  sched_offset = delta - int'(nav_sched_lag);

  // Meet the tracker with software, which waits one cycle
  nav_cont_trial(residue, 1, delta - 1, 0, 0, r);
  nav_expect_trial(r, r.c_cycle + delta - 1, 0, -1, "software a cycle before the tracker");
  nav_cont_trial(residue, 1, delta, 0, 0, r);
  nav_expect_trial(r, r.c_cycle + delta + 1, 1, -1, "software meeting the tracker");
  nav_cont_trial(residue, 1, delta + 1, 0, 0, r);
  nav_expect_trial(r, r.c_cycle + delta + 1, 1, -1, "software a cycle after the tracker");

  // Meet all three, judged as scheduler, tracker, software
  nav_cont_trial(residue, 1, delta, 1, sched_offset, r);
  c = r.c_cycle;
  nav_expect_trial(r, c + delta + 2, 1, c + delta, "all three sources meeting");

  // Meet scheduler and tracker, software a cycle later waits behind the tracker
  nav_cont_trial(residue, 1, delta + 1, 1, sched_offset, r);
  c = r.c_cycle;
  nav_expect_trial(r, c + delta + 2, 1, c + delta, "scheduler meeting the tracker");
  $display("[%0d] nav: contention done after %0d trials", cyc_now(), nav_trials);
  wait_cycles(200);
endtask

// A ready spare whose map command is refused on a full queue defers the handover by a frame
task automatic nav_test_defer_refused();
  logic [31:0] status;
  logic [31:0] state_before;
  logic [31:0] state;
  logic [31:0] seq;
  logic [63:0] boundary;
  logic [1:0] resp;
  longint boundary_cycle;
  longint decision;
  int ahead;
  int spare;
  int pushes;
  bit swapped;

  if (N_BEAM < 3) begin
    nav_fail("automatic mode needs three beams");
    return;
  end
  nav_start();
  elem_random(100);
  expect_outputs_per_valid(0);
  nav_defer_bringup(0, ahead, spare);
  nav_wait_first_defer(ahead, spare, status);

  // Make the spare ready right after a decision and wait for its swap
  nav_read(ADDR_SHADOW_STATE, state_before);
  nav_software_ready(spare);
  swapped = 0;
  for (int k = 0; k < 40 && !swapped; k++) begin
    nav_read(ADDR_SHADOW_STATE, state);
    swapped = state[16+spare] != state_before[16+spare];
  end
  if (!swapped) nav_fail($sformatf("spare %0d not swapped, SHADOW_STATE %08h", spare, state));

  // Find the next decision, the first geo_valid at most 2048 samples before the boundary
  boundary = ts_now_model() - (ts_now_model() - nav_frame_tag) % 64'd4096 + 64'd4096;
  boundary_cycle = longint'(cyc_now()) + longint'(boundary - ts_now_model());
  decision = nav_next_geo_valid(boundary_cycle - 2048 - 1);
  $display("[%0d] nav: boundary %0d in cycle %0d, decision at the geo_valid of cycle %0d",
           cyc_now(), boundary, boundary_cycle, decision);

  // Fill the queue with loads that apply after the boundary, topping it up until the decision
  nav_wait_until(decision - 900);
  pushes = 0;
  while (longint'(cyc_now()) < decision - 120) begin
    reg_read(ADDR_SEQ_STATUS, seq);
    if (seq[4:0] == 5'd16) continue;
    push_command(KIND_NCO, ahead, 0, boundary + 64'd1000 + 64'(pushes), 32'd0, 32'd0, resp);
    pushes++;
  end
  reg_read(ADDR_SEQ_STATUS, seq);
  $display("[%0d] nav: %0d loads pushed, SEQ_STATUS %08h", cyc_now(), pushes, seq);
  if (seq[4:0] != 5'd16) nav_fail($sformatf("queue not full before the decision, %08h", seq));
  reg_write(ADDR_INT_STAT, (32'd1 << NAV_IRQ_DEFER) | (32'd1 << IRQ_QFULL));

  // Expect a deferral with a ready spare
  nav_wait_until(boundary_cycle + 600);
  nav_read(NAV_HO_STATUS, status);
  $display("[%0d] nav: HO_STATUS %08h after the refused map", cyc_now(), status);
  if (status[15:8] != 8'd2 || status[1:0] != 2'(ahead) || status[28] !== 1'b0)
    nav_fail($sformatf("HO_STATUS %08h, expected a second deferral and no handover", status));
  nav_expect_int(NAV_IRQ_DEFER, 1, "after the refused map");
  nav_expect_int(IRQ_QFULL, 1, "after the refused map");

  // Expect the handover a frame later, once the loads have left the queue
  nav_wait_frame_offset(4096, 600);
  nav_read(NAV_HO_STATUS, status);
  $display("[%0d] nav: HO_STATUS %08h a frame later", cyc_now(), status);
  if (status[1:0] != 2'(spare) || status[3:2] != 2'(ahead) || status[15:8] != 8'd0)
    nav_fail($sformatf("HO_STATUS %08h, expected the handover to beam %0d", status, spare));
  nav_expect_int(NAV_IRQ_HO_DONE, 1, "after the handover");
  wait_cycles(500);
endtask

// Residual frequency through zero Doppler: 350 km/h, mast 5 m off the track, 28 GHz, 0 dB
task automatic nav_test_mast_pass(input int window_cycles, input int frame_len,
                                  input int lead_frames, input int acq_shift);
  real speed;
  real u;
  real v;
  real delay_s;
  real doppler_hz;
  real range_m;
  real nco_hz;
  real err_sum;
  real err;
  logic [31:0] phase_a;
  logic [31:0] phase_b;
  int reads_a;
  int reads_b;
  int points;
  longint unsigned cycle0;
  longint unsigned start;
  real kp;
  real ki;

  if (N_BEAM < 3) begin
    nav_fail("automatic mode needs three beams");
    return;
  end
  nav_start();
  speed  = 350.0 / 3.6;
  cycle0 = cyc_now() + 64'(window_cycles / 2) + 64'(lead_frames) * 64'(frame_len);

  // Raise the watchdog to the end of the window plus one frame, for the long runs only
  if (max_cycles < cycle0 + 64'(window_cycles / 2) + 64'(frame_len))
    max_cycles = cycle0 + 64'(window_cycles / 2) + 64'(frame_len);

  // Mast 3 at 300 m, the train reaching its closest approach at cycle0
  elem_plane_clear();
  mast_sequence(0, 256, 8000.0);
  mast_pass(0, longint'(cycle0), 300.0, speed, 0.0, 300.0, 5.0, 0.0, 28.0e9, 0.0, 1000);
  elem_plane_waves(-12.0, 0.0, 16);

  // Mast 3 uses training slot 3, its sequences 1000 samples into the frame
  for (int k = 0; k < 256; k++) reg_write(16'h2C00 + 16'(4 * k), mast_train_word(0, k));
  reg_write(NAV_TRAIN_SPACING, 32'd8000);

  // Loop gains for alpha 0.5 and beta 0.125 per frame where the fields allow
  kp = 0.5 / (real'(frame_len) / 4294967296.0);
  ki = 0.125 / (real'(frame_len) / 4294967296.0);
  if (kp > 65535.0) kp = 65535.0;
  if (ki > 65535.0) ki = 65535.0;
  reg_write(NAV_TRK_GAIN, {16'($rtoi(ki)), 16'($rtoi(kp))});
  reg_write(NAV_TRK_ACQ, {16'hFFFF, 16'($rtoi(4294967296.0 / real'(frame_len) / 5.0))});
  nav_auto_bringup(3, speed, 300.0 - speed * real'(cycle0 - cyc_now()) / NAV_FS, frame_len, {
                   1'b0, 3'(acq_shift), 28'hF20_0801}, 4'h7);
  mast_frames(longint'(nav_frame_cyc), longint'(frame_len), 8000);

  // Sample the NCO frequency of the AHEAD beam by two phase reads
  start = cycle0 - 64'(window_cycles / 2);
  while (cyc_now() < start) @(posedge clk);
  err_sum = 0.0;
  points  = 0;
  while (cyc_now() < start + 64'(window_cycles)) begin
    nav_read(beam_addr(0, OFS_NCO_PHASE), phase_a);
    reads_a = r_last_cyc;
    wait_cycles(200);
    nav_read(beam_addr(0, OFS_NCO_PHASE), phase_b);
    reads_b = r_last_cyc;
    mast_truth(0, u, v, delay_s, doppler_hz, range_m);
    nco_hz = real'($signed(phase_b - phase_a)) / 4294967296.0 * NAV_FS / real'(reads_b - reads_a);
    err = doppler_hz - nco_hz;
    err_sum += err * err;
    points++;
    wait_cycles(2000);
  end
  if (points > 0) begin
    measure($sformatf(
            "RESID_FREQ %0.3f 50.0 %0d %0d %0.6f 5.0 28.0e9 %0d %0d 0",
            $sqrt(
                err_sum / real'(points)
            ),
            points,
            cycle0,
            speed,
            start,
            cyc_now()
            ));
  end else measure("RESID_FREQ none 50.0 0");
endtask

// Mast pass in automatic mode on adaptive weights, every served mast sending at 0 dB element SNR,
// optionally with one interferer
localparam int NavAutoFrame = 16384;
// The masts send their second sequence at the reset TRAIN_SPACING
localparam int NavAutoSpacing = 8000;
localparam int NavAutoFrames = 13;
localparam int NavIrqTrainSkip = 8;
localparam int NavIrqSlotConflict = 9;
localparam int NavIrqWeak = 10;
localparam int NavIrqFallback = 11;
localparam int NavIrqWeightsReady = 17;

task automatic nav_test_auto_pass(input real inr_db);
  logic [31:0] status;
  logic [31:0] stat;
  logic [31:0] train_stat;
  logic [31:0] map_before;
  real level;
  real kp;
  real ki;
  longint handover_cycle;
  longint start;
  int m0;

  if (N_BEAM < 3) begin
    nav_fail("automatic mode needs three beams");
    return;
  end
  nav_start();
  m0 = 3;
  expect_outputs_per_valid(0);
  max_cycles = cyc_now() + 64'(NavAutoFrame) * 64'(NavAutoFrames + 2);

  // Lower the reference level with an interferer, so that its peaks stay inside the converters
  level = (inr_db > 0.0) ? -36.0 : -12.0;
  elem_plane_clear();
  if (inr_db > 0.0) elem_wave_source(0.5, 0.866, inr_db, 0.0, 0.0, 28.0e9, 0);
  elem_plane_waves(level, 0.0, 16);
  nav_write_sequences(m0);

  // Loop gains for alpha 0.5 and beta 0.125 per frame where the fields allow
  kp = 0.5 / (real'(NavAutoFrame) / 4294967296.0);
  ki = 0.125 / (real'(NavAutoFrame) / 4294967296.0);
  if (kp > 65535.0) kp = 65535.0;
  reg_write(NAV_TRK_GAIN, {16'($rtoi(ki)), 16'($rtoi(kp))});
  reg_write(NAV_TRK_ACQ, {16'hFFFF, 16'($rtoi(4294967296.0 / real'(NavAutoFrame) / 5.0))});

  // The train passes mast 3 after about nine frames
  nav_auto_bringup(m0, 350.0 / 3.6, 100.0 * real'(m0) - 0.020, NavAutoFrame, 32'h2F20_0801, 4'h0);
  nav_read(ADDR_BEAM_MAP, map_before);
  for (int b = 0; b < N_BEAM; b++) nav_swap_offset[b] = 1000;
  nav_place_masts(m0);
  mast_frames(longint'(nav_frame_cyc), longint'(NavAutoFrame), longint'(NavAutoSpacing));
  reg_write(ADDR_INT_STAT, 32'hFFFF_FFFF);

  // Signal the adaptive loop's results and the handover
  reg_write(ADDR_INT_SIG_EN,
            (32'd1 << NavIrqWeak) | (32'd1 << NavIrqFallback) |
            (32'd1 << NAV_IRQ_HO_DONE) | (32'd1 << NavIrqWeightsReady));
  start = longint'(cyc_now());

  // Every training from the third window up to the handover gives adaptive weights. A beam's
  // first windows use the predicted lag, and the lag moves to the detected peak only after them.
  handover_cycle = -1;
  for (int k = 0; k < NavAutoFrames; k++) begin
    nav_wait_frame_offset(NavAutoFrame, NavAutoFrame - 3000);
    nav_read(NAV_HO_STATUS, status);
    nav_read(ADDR_INT_STAT, stat);
    $display("[%0d] nav: frame %0d HO_STATUS %08h INT_STAT %08h", cyc_now(), k, status, stat);
    if (k == 2) reg_write(ADDR_INT_STAT, (32'd1 << NavIrqWeak) | (32'd1 << NavIrqFallback));
    if (handover_cycle < 0 && status[1:0] != map_before[1:0]) begin
      handover_cycle = longint'(cyc_now());
      if (stat[NavIrqWeak] || stat[NavIrqFallback] || stat[NavIrqTrainSkip] ||
          stat[NavIrqSlotConflict])
        nav_fail($sformatf(
                 "INT_STAT %08h before the handover, a training fell back or was lost", stat));
      if (!stat[NavIrqWeightsReady]) nav_fail("no WEIGHTS_READY before the handover");
    end
    reg_write(ADDR_INT_STAT, (32'd1 << NavIrqWeightsReady) | (32'd1 << NAV_IRQ_HO_DONE));
  end
  reg_write(ADDR_INT_SIG_EN, 32'd0);
  for (int b = 0; b < N_BEAM; b++) begin
    reg_read(beam_addr(b, 16'h30), train_stat);
    $display("[%0d] nav: beam %0d TRAIN_STAT %08h", cyc_now(), b, train_stat);
  end
  if (handover_cycle < 0) begin
    nav_fail("no handover in the pass");
    return;
  end

  // The BEHIND beam is released to a mast that does not send at the handover
  for (int b = 0; b < N_BEAM; b++)
    measure($sformatf(
            "AUTO_ADAPTIVE %0d %0d %0d",
            b,
            start,
            (b == int'(map_before[3:2])) ? handover_cycle - NavAutoFrame : cyc_now()
            ));
  wait_cycles(300);
endtask

// Measurement intervals against the scheduler's swaps

// Windows the correlator takes and the generator's ready marks, seen through the design's own
// signals, to place stimulus around the intervals. Expected values come from the checker.
bit nav_edge_watch = 0;
longint nav_take_cyc[N_BEAM];
logic [63:0] nav_take_t0[N_BEAM];
int nav_take_count[N_BEAM];
longint nav_ready_cyc[N_BEAM];
int nav_ready_count[N_BEAM];

`ifndef LSBF_NETLIST
always @(posedge clk) begin
  int b;
  if (nav_edge_watch && rst_n && u_log.cyc > 0) begin
    if (u_dut.u_correlator.treq_valid === 1'b1 && u_dut.u_correlator.treq_ready === 1'b1) begin
      b = int'(u_dut.u_correlator.treq_beam);
      if (b < N_BEAM) begin
        nav_take_cyc[b] = longint'(u_log.cyc) - 1;
        nav_take_t0[b]  = u_dut.u_correlator.treq_start;
        nav_take_count[b]++;
      end
    end
    for (b = 0; b < N_BEAM; b++)
    if (u_dut.gen_ready[b] === 1'b1) begin
      nav_ready_cyc[b] = longint'(u_log.cyc) - 1;
      nav_ready_count[b]++;
    end
  end
end
`else
// Stop a test that needs the correlator's and generator's signals, which a netlist does not keep
always @(posedge clk) begin
  if (nav_edge_watch)
    $fatal(1, "the interval tests read signals inside the design and cannot run on a netlist");
end
`endif

localparam int NavEdgeOffset = 1000;
localparam int NavEdgeLen = 256;
localparam int NavEdgeTail = 14;
localparam int NavEdgeSweep = 5;
localparam int NavEdgeMarkLead = 2;
localparam int NavEdgeResteerFrame = 16400;

// Cycle in which now reads a tag, with no timestamp load in between
function automatic longint nav_cycle_of(input longint tag);
  return longint'(cyc_now()) + tag - longint'(ts_now_model());
endfunction

function automatic longint nav_now_of(input longint cycle);
  return longint'(ts_now_model()) - (longint'(cyc_now()) - cycle);
endfunction

// Automatic mode with every mast in slot 0, so only the AHEAD beam 0 trains
task automatic nav_edge_bringup(input int frame_len, input real speed, input real start_m,
                                input logic [31:0] ho_cfg, input int frames);
  nav_start();
  expect_outputs_per_valid(0);
  max_cycles = cyc_now() + 64'(frame_len) * 64'(frames + 3);
  elem_plane_clear();
  elem_plane_waves(-12.0, 0.0, 16);
  for (int b = 0; b < N_BEAM; b++) reg_write(beam_addr(b, 16'h1C), 32'(NavEdgeOffset));
  for (int b = 0; b < N_BEAM; b++) begin
    nav_take_count[b]  = 0;
    nav_ready_count[b] = 0;
  end
  nav_edge_watch = 1;
  nav_auto_bringup(3, speed, start_m, frame_len, ho_cfg, 4'hF, 1);
endtask

// Wait for beam 0's next window and return its T0
task automatic nav_edge_next_window(output longint t0);
  int count;
  count = nav_take_count[0];
  while (nav_take_count[0] == count) @(posedge clk);
  t0 = longint'(nav_take_t0[0]);
endtask

// Software marks beam 0's shadow ready so that the scheduler's immediate swap is judged with
// now + D_MIN at offset from the first tag (start) or the last tag (end) of the next interval
task automatic nav_edge_software_trial(input bit at_end, input int offset, input int spacing);
  longint t0;
  longint tag;
  longint mark;
  int bank;
  logic [1:0] resp;
  nav_edge_next_window(t0);
  tag = at_end ? t0 + longint'(spacing + NavEdgeLen + NavEdgeTail) : t0;
  tx_wait_free(0, bank);
  for (int e = 0; e < N_ELEM; e++)
    axil_write(coef_addr(bank, 0, e, 0), 32'h0_2000 + 32'(64 * e + 4 * offset + 1024 * at_end),
               4'hF, resp);
  mark = nav_cycle_of(tag + longint'(offset) - longint'(D_MIN)) - longint'(NavEdgeMarkLead);
  ctl_wr_at(ADDR_SHADOW_CTRL, 32'd1, 64'(mark), "ready mark");
  $display("[%0d] nav: beam 0 window T0 %0d, software ready mark in cycle %0d aimed at %s %0d",
           cyc_now(), t0, mark, at_end ? "end" : "start", offset);
endtask

// Immediate swaps of shadows that software marks ready around both ends of an interval
task automatic nav_test_interval_software();
  localparam int Frame = 12000;
  localparam int Spacing = 2000;
  localparam int Sweep = 3;
  if (N_BEAM < 3) begin
    nav_fail("automatic mode needs three beams");
    return;
  end
  reg_write(NAV_TRAIN_SPACING, 32'(Spacing));
  nav_edge_bringup(Frame, 350.0 / 3.6, 250.0, 32'h2000_0001, 4 * Sweep + 4);
  for (int end_sel = 0; end_sel < 2; end_sel++)
    for (int k = -Sweep; k <= Sweep; k++) nav_edge_software_trial(end_sel == 1, k, Spacing);
  wait_cycles(Frame);
  measure("INTERVAL_EDGES software start -2 2");
  measure("INTERVAL_EDGES software end -2 2");
endtask

// Immediate swaps of training results made ready around the end of their own window's
// interval, by the spacing of the second sequence. A training result is ready only after its
// window was taken, and it keeps BUSY set until its swap, so no later window of the beam is
// taken before it and a training result never meets the start of an interval. The samples from
// T0 to the ready mark drift from frame to frame, so each frame aims at an offset not yet
// reached with the drift of the frames before.
task automatic nav_test_interval_training();
  localparam int Frame = 16384;
  localparam int Frames = 16;
  longint t0;
  longint lead;
  longint last_lead;
  longint guess;
  int count;
  int spacing;
  int used;
  int reached;
  int aim;
  bit hit[5];
  if (N_BEAM < 3) begin
    nav_fail("automatic mode needs three beams");
    return;
  end
  used = 2000;
  reg_write(NAV_TRAIN_SPACING, 32'(used));
  nav_edge_bringup(Frame, 350.0 / 3.6, 250.0, 32'h2000_0001, Frames + 4);
  last_lead = -1;
  foreach (hit[i]) hit[i] = 0;
  for (int f = 0; f < Frames; f++) begin
    count = nav_ready_count[0];
    nav_edge_next_window(t0);
    spacing = used;
    while (nav_ready_count[0] == count) @(posedge clk);
    lead = nav_now_of(nav_ready_cyc[0]) - t0;
    reached = int'(lead) + NavEdgeMarkLead + D_MIN - spacing - NavEdgeLen - NavEdgeTail;
    if (reached >= -2 && reached <= 2) hit[reached+2] = 1;

    // Next offset to aim at, from the lead this frame and its drift
    aim = 99;
    foreach (hit[i]) if (!hit[i] && aim == 99) aim = i - 2;
    if (aim == 99) break;
    guess = lead;
    if (last_lead >= 0 && lead - last_lead <= 8 && last_lead - lead <= 8)
      guess = lead + (lead - last_lead);
    last_lead = lead;
    used = int'(guess) + NavEdgeMarkLead + D_MIN - NavEdgeLen - NavEdgeTail - aim;
    $display("[%0d] nav: beam 0 window T0 %0d ready %0d later at %0d, TRAIN_SPACING %0d for %0d",
             cyc_now(), t0, lead, reached, used, aim);
    reg_write(NAV_TRAIN_SPACING, 32'(used));
  end
  wait_cycles(Frame);
  measure("INTERVAL_EDGES training end -2 2");
endtask

// Immediate swaps of re-steered shadows made ready around both ends of a short interval. A
// beam re-steers at every geo_valid near closest approach, and the re-steer of the geo_valid
// before a boundary is made ready after that boundary's window is taken, because BUSY stops
// later ones until the window's result is used.
task automatic nav_test_interval_resteer();
  localparam int Geo = NAV_GEO_PERIOD;
  logic [31:0] pos;
  logic [31:0] vel;
  logic [31:0] ts;
  logic [31:0] frame_next;
  longint geo_tag;
  longint boundary;
  longint last_geo;
  longint tag;
  longint t0;
  longint delay_term;
  int delta;
  int offset;
  int run;
  if (N_BEAM < 3) begin
    nav_fail("automatic mode needs three beams");
    return;
  end

  // Windows of one sample and the shortest spacing, an interval of L + 64 + 15 tags
  reg_write(NAV_TRAIN_SPACING, 32'd0);
  reg_write(beam_addr(0, 16'h20), 32'h0004_8001);
  nav_edge_bringup(NavEdgeResteerFrame, 256.0, 300.0 - 0.06, 32'h2001_0001, 4 * NavEdgeSweep + 6);
  nav_write_mast(3, 300.0, 2.5, 0.0, 1.0, 0, 3, 1);

  // The first window gives the predictor's delay term of T0
  nav_edge_next_window(t0);
  nav_read(ADDR_FRAME_NEXT_LO, frame_next);
  boundary = longint'(ts_now_model());
  boundary[31:0] = frame_next;
  delay_term = t0 - (boundary - NavEdgeResteerFrame) - NavEdgeOffset;

  // Ticks every 400 cycles, geo_valid L_GEO after each
  nav_read_pred(pos, vel, ts);
  geo_tag = longint'(ts_now_model());
  geo_tag[31:0] = ts;
  if (geo_tag > longint'(ts_now_model())) geo_tag -= 64'h1_0000_0000;
  geo_tag += 158 + N_BEAM;
  delta = int'((boundary - geo_tag) % Geo);
  if (delta < 4) delta += Geo;
  $display("[%0d] nav: next boundary %0d, %0d cycles after a geo_valid, delay term %0d", cyc_now(),
           boundary, delta, delay_term);

  // Bring the boundaries 70 cycles after a geo_valid with one frame of another length
  if (delta < 40 || delta > 110) begin
    reg_write(ADDR_FRAME_LEN, 32'(NavEdgeResteerFrame - ((delta - 70 + Geo) % Geo)));
    while (longint'(ts_now_model()) < boundary + 8) @(posedge clk);
    reg_write(ADDR_FRAME_LEN, 32'(NavEdgeResteerFrame));
    boundary += NavEdgeResteerFrame - ((delta - 70 + Geo) % Geo);
    delta = 70;
  end

  // The re-steer requested two cycles after the geo_valid runs from the second cycle after it
  run = 2 * N_ELEM * N_TAP + N_ELEM + 110;
  for (int end_sel = 0; end_sel < 2; end_sel++)
    for (int k = -NavEdgeSweep; k <= NavEdgeSweep; k++) begin
      while (longint'(ts_now_model()) < boundary + 100) @(posedge clk);
      boundary += NavEdgeResteerFrame;
      last_geo = boundary - longint'(delta);
      tag = last_geo + 4 + run + NavEdgeMarkLead + D_MIN - k;
      if (end_sel == 1) tag -= 64 + 1 + NavEdgeTail;
      offset = int'(tag - boundary - delay_term);
      reg_write(beam_addr(0, 16'h1C), 32'(offset));
      $display("[%0d] nav: boundary %0d, re-steer from the geo_valid at %0d, offset %0d for %s %0d",
               cyc_now(), boundary, last_geo, offset, end_sel ? "end" : "start", k);
    end
  while (longint'(ts_now_model()) < boundary + 12000) @(posedge clk);
  measure("INTERVAL_EDGES resteer start -2 2");
  measure("INTERVAL_EDGES resteer end -2 2");
endtask

// Load the timestamp at a frame pulse, so that the pulse's boundary reads a given tag and the
// next boundary follows a frame later
task automatic nav_edge_load(input logic [63:0] tag);
  reg_write(ADDR_TS_LOAD_LO, tag[31:0]);
  reg_write(ADDR_TS_LOAD_HI, tag[63:32]);
  reg_write(ADDR_CMD, 32'd1);
  wait_cycles(4);
  pulse_frame_sync();
  wait_cycles(D_LOAD + 4);
  $display("[%0d] nav: timestamp loaded, now %0d", cyc_now(), ts_now_model());
endtask

// The tracker's prediction-only loads at a multiple of 2^18 against beam 0's interval: moved
// past a window known three cycles after the multiple, and applied inside one taken after it,
// which discards the window. Timestamp loads bring the multiples next to the windows.
task automatic nav_test_interval_tracker();
  localparam int Frame = 16384;
  localparam longint Period = 64'd1 << 18;
  if (N_BEAM < 3) begin
    nav_fail("automatic mode needs three beams");
    return;
  end
  nav_edge_bringup(Frame, 350.0 / 3.6, 250.0, 32'h2F00_0001, 10);
  wait_cycles(2 * Frame);

  // A boundary 2000 samples before the multiple, its window known before the multiple
  nav_edge_load(64'(Period - 2000 - Frame));
  while (longint'(ts_now_model()) < Period + 12000) @(posedge clk);

  // A boundary 1000 samples after the next multiple, its window taken after it
  nav_edge_load(64'(2 * Period + 1000 - Frame));
  while (longint'(ts_now_model()) < 2 * Period + 1000 + 12000) @(posedge clk);
  measure($sformatf("INTERVAL_TRACKER 0 %0d", Period + 4096));
  measure($sformatf("INTERVAL_DISCARD 0 %0d", 2 * Period + 4096));
endtask

// A frame-boundary swap inside a window's interval: windows that cross the next boundary break
// the frame rule, and a shadow made ready by software while a handover is queued is swapped on
// the handover's boundary, inside the interval of its beam's window, which is discarded
task automatic nav_test_interval_rule();
  localparam int Frame = 16384;
  localparam int Late = 9000;
  logic [31:0] status;
  logic [31:0] state;
  logic [31:0] stat;
  logic [31:0] frame_next;
  logic [31:0] map_before;
  longint boundary;
  int late_beam;
  int spare;
  int bank;
  logic [1:0] resp;
  if (N_BEAM < 3) begin
    nav_fail("automatic mode needs three beams");
    return;
  end
  nav_start();
  expect_outputs_per_valid(0);
  max_cycles = cyc_now() + 64'(Frame) * 64'(9);
  elem_plane_clear();
  elem_plane_waves(-12.0, 0.0, 16);

  // Beam 1 trains a frame after the others, so some window crosses every boundary
  for (int b = 0; b < N_BEAM; b++) nav_take_count[b] = 0;
  nav_edge_watch = 1;
  tx_modem_random(100, 14);
  nav_auto_bringup(3, 480.0, 300.0 - 0.005, Frame, 32'h0F20_0001, 4'hF, 0, 1);
  for (int b = 0; b < N_BEAM; b++) reg_write(beam_addr(b, 16'h1C), 32'(b == 1 ? 1000 : Late));
  nav_read(ADDR_BEAM_MAP, map_before);
  spare = int'(map_before[5:4]);
  while (nav_take_count[1] == 0) @(posedge clk);
  reg_write(beam_addr(1, 16'h1C), 32'(Late));

  // Wait for the handover to be queued, then pick a beam whose window crosses its boundary
  status = '0;
  for (int k = 0; k < 2000 && !status[28]; k++) begin
    nav_read(NAV_HO_STATUS, status);
    if (!status[28]) wait_cycles(50);
  end
  if (!status[28]) begin
    nav_fail($sformatf("no handover queued, HO_STATUS %08h", status));
    return;
  end
  nav_read(ADDR_FRAME_NEXT_LO, frame_next);
  boundary = longint'(ts_now_model());
  boundary[31:0] = frame_next;
  nav_read(ADDR_SHADOW_STATE, state);
  late_beam = -1;
  for (int b = 0; b < N_BEAM; b++) begin
    reg_read(beam_addr(b, 16'h30), stat);
    if (late_beam < 0 && b != spare && stat[11] && state[2*b+:2] == 2'd0) late_beam = b;
  end
  $display("[%0d] nav: handover queued for %0d, HO_STATUS %08h, beam %0d has a window across it",
           cyc_now(), boundary, status, late_beam);
  if (late_beam < 0) begin
    nav_fail("no beam with a window across the handover's boundary and a free shadow");
    return;
  end
  tx_wait_free(late_beam, bank);
  for (int e = 0; e < N_ELEM; e++)
    axil_write(coef_addr(bank, late_beam, e, 0), 32'h0_2800 + 32'(16 * e), 4'hF, resp);
  axil_write(ADDR_SHADOW_CTRL, 32'd1 << late_beam, 4'hF, resp);
  if (longint'(ts_now_model()) + 64 > boundary)
    nav_fail("the ready mark came too close to the boundary");
  while (longint'(ts_now_model()) < boundary + 2000) @(posedge clk);
  nav_read(NAV_HO_STATUS, status);
  $display("[%0d] nav: HO_STATUS %08h after the boundary", cyc_now(), status);
  measure($sformatf("HANDOVER_SWAP %0d %0d", late_beam, boundary));
  measure($sformatf("INTERVAL_DISCARD %0d %0d", late_beam, boundary));
  while (longint'(ts_now_model()) < boundary + 12000) @(posedge clk);
endtask

task automatic run_nav_test(input string name, output bit found);
  found = 1;
  case (name)
    "nav_records": nav_test_records();
    "nav_ready": nav_test_ready();
    "nav_tsload": nav_test_tsload();
    "nav_mast_table": nav_test_mast_table();
    "nav_stale": nav_test_stale();
    "nav_handover": nav_test_handover();
    "nav_handover_swap": nav_test_handover_swap();
    "nav_contention": nav_test_contention();
    "nav_defer": nav_test_defer();
    "nav_defer_refused": nav_test_defer_refused();
    "nav_vel_alarm": nav_test_vel_alarm();
    // Leave 24 frames before the window, because one four-measurement acquisition can miss by
    // 250 Hz at this SNR and 12 frames left up to 60 Hz of that in the window
    "nav_mast_pass": nav_test_mast_pass(160000, 80000, 24, 2);
    "nav_mast_pass_long": nav_test_mast_pass(2000000, 400000, 6, 0);
    "nav_auto_pass": nav_test_auto_pass(0.0);
    "nav_auto_interferer": nav_test_auto_pass(20.0);
    "nav_interval_software": nav_test_interval_software();
    "nav_interval_training": nav_test_interval_training();
    "nav_interval_resteer": nav_test_interval_resteer();
    "nav_interval_rule": nav_test_interval_rule();
    "nav_interval_tracker": nav_test_interval_tracker();
    default: found = 0;
  endcase
  nav_stream_on = 0;
  nav_tid_on = 0;
  if (found) $display("[%0d] nav: test %s body done, %0d errors", cyc_now(), name, nav_errors);
endtask
