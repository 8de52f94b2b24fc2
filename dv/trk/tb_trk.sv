// Doppler tracker unit test

module tb_trk;

  // Every clock stands for STEP samples, so a mast pass fits in a short run
  localparam int STEP = 1024;
  localparam real FS = 400.0e6;
  localparam real C_LIGHT = 299792458.0;
  localparam real FC = 28.0e9;
  localparam real TWO32 = 4294967296.0;
  localparam real TWO56 = 72057594037927936.0;
  localparam real TWO24 = 16777216.0;
  localparam longint TRAIN_AT = 100000;
  localparam longint SPACING = 8000;
  localparam longint GEO_PHASE = 32768;
  localparam longint GEO_EVERY = 65536;
  localparam real PHASE_NOISE = 0.0018;
  // Each clock is STEP samples, so the load lead must cover the job in clocks
  localparam int LOAD_OFFSET = 32768;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  string test_name;
  int errors = 0;

  always #5 clk = !clk;

  task automatic fail(input string what);
    errors++;
    $error("[%0t] %s", $time, what);
  endtask

  // Scenario settings
  longint frame_len;
  real carrier_offset;
  real carrier_ramp = 0.0;
  logic mast_pass;
  real speed = 97.2;
  real lateral = 5.0;
  real t_cross;
  longint run_len;
  logic [15:0] kp, ki, acq_thresh, exit_thresh;
  logic [15:0] kr = 16'd0;
  logic [2:0] acq_shift;

  // Inputs of the tracker
  logic [63:0] ts_now = '0;
  logic epoch_trk = 1'b0;
  logic req_epoch;
  int stale_count = 0;
  logic meas_valid = 1'b0;
  logic [15:0] phi_meas1 = '0;
  logic [31:0] resid_freq = '0;
  logic geo_valid = 1'b0;
  logic [31:0] geo_doppler = '0;
  logic [31:0] geo_rate = '0;
  logic req_valid;
  logic req_ready;
  logic [1:0] req_kind;
  logic [1:0] req_beam;
  logic req_imm;
  logic [63:0] req_ts;
  logic [31:0] req_arg0;
  logic [31:0] req_arg1;
  logic rsp_valid = 1'b0;
  logic [1:0] trk_mode;
  logic ctl_rst = 1'b0;
  logic detect = 1'b1;
  logic detect_value = 1'b1;
  int miss_every = 0;
  int meas_count = 0;
  logic load_pending = 1'b0;
  logic load_soon = 1'b0;
  logic [63:0] load_delta = '0;

  // The bench runs on its own time, the block on timestamps moved by every load
  longint phys = 0;
  longint shift = 0;
  longint event_at = -1;
  longint event_delta = 0;
  int event_step = 0;

  assign req_ready = rst_n;

  lsbf_tracker #(
      .N_BEAM(1)
  ) u_dut (
      .clk            (clk),
      .iv_known    (1'b0),
      .iv_before   ('0),
      .iv_last     ('0),
      .iv_after    ('0),
      .rst_n          (rst_n),
      .ctl_rst        (ctl_rst),
      .ctrl_auto      (1'b1),
      .cfg_trk_en     (1'b1),
      .cfg_acq_shift  (acq_shift),
      .cfg_kp         (kp),
      .cfg_ki         (ki),
      .cfg_kr         (kr),
      .cfg_load_offset(16'(LOAD_OFFSET)),
      .cfg_acq_thresh (acq_thresh),
      .cfg_exit_thresh(exit_thresh),
      .trk_restart    (1'b0),
      .ts_now         (ts_now),
      .epoch_trk      (epoch_trk),
      .load_pending   (load_pending),
      .load_soon      (load_soon),
      .load_delta     (load_delta),
      .meas_valid     (meas_valid),
      .meas_beam      (2'd0),
      .phi_meas1      (phi_meas1),
      .resid_freq     (resid_freq),
      .peak_detect    (detect),
      .geo_valid      (geo_valid),
      .geo_doppler    (geo_doppler),
      .geo_rate       (geo_rate),
      .beam_mast      (8'd3),
      .beam_mast_valid(rst_n),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req_kind       (req_kind),
      .req_beam       (req_beam),
      .req_imm        (req_imm),
      .req_epoch      (req_epoch),
      .req_ts         (req_ts),
      .req_arg0       (req_arg0),
      .req_arg1       (req_arg1),
      .rsp_valid      (rsp_valid),
      .rsp_src        (2'd2),
      .trk_mode       (trk_mode)
  );

  // ------------------------------------------------------------------
  // Channel: Doppler of the mast pass plus the carrier offset

  real nav_bias = 0.0;

  function automatic real along(input longint t);
    return speed * (t_cross - real'(t) / FS);
  endfunction

  function automatic real true_freq(input longint t);
    real dx, r;
    if (!mast_pass) return carrier_offset + carrier_ramp * real'(t) / FS;
    dx = along(t);
    r  = $sqrt(dx * dx + lateral * lateral);
    return FC / C_LIGHT * speed * dx / r + carrier_offset + carrier_ramp * real'(t) / FS;
  endfunction

  // Predict with the navigation's position error
  function automatic real pred_freq(input longint t);
    real dx, r;
    if (!mast_pass) return 0.0;
    dx = along(t) - nav_bias;
    r  = $sqrt(dx * dx + lateral * lateral);
    return FC / C_LIGHT * speed * dx / r;
  endfunction

  function automatic real pred_rate(input longint t);
    real dx, r;
    if (!mast_pass) return 0.0;
    dx = along(t) - nav_bias;
    r  = $sqrt(dx * dx + lateral * lateral);
    return -FC / C_LIGHT * speed * speed * lateral * lateral / (r * r * r);
  endfunction

  // Phase in turns, fraction only
  function automatic real true_phase(input longint t);
    real dx, r, turns;
    turns = carrier_offset * real'(t) / FS + carrier_ramp * (real'(t) / FS) * (real'(t) / FS) / 2.0;
    if (mast_pass) begin
      dx = along(t);
      r = $sqrt(dx * dx + lateral * lateral);
      turns = turns - FC / C_LIGHT * r;
    end
    return turns - $floor(turns);
  endfunction

  // ------------------------------------------------------------------
  // NCO as applied by the sequencer, float64

  real nco_f = 0.0;
  real nco_r = 0.0;
  real nco_ph = 0.0;
  longint nco_t = 0;

  typedef struct {
    longint ts;
    logic [31:0] freq;
    logic [31:0] rate;
  } load_t;
  load_t loads[$];

  task automatic nco_to(input longint t);
    real dt;
    dt = real'(t - nco_t);
    nco_ph = nco_ph + (nco_f * dt + nco_r * dt * (dt - 1.0) / 2.0) / TWO56;
    nco_ph = nco_ph - $floor(nco_ph);
    nco_f = nco_f + nco_r * dt;
    nco_t = t;
  endtask

  function automatic real nco_hz();
    return nco_f / TWO56 * FS;
  endfunction

  // Apply every load up to a time, then move the NCO there
  task automatic nco_run(input longint t);
    int k;
    forever begin
      k = -1;
      foreach (loads[i]) if (loads[i].ts <= t && (k < 0 || loads[i].ts < loads[k].ts)) k = i;
      if (k < 0) break;
      nco_to(loads[k].ts);
      nco_f = real'($signed(loads[k].freq)) * TWO24;
      nco_r = real'($signed(loads[k].rate));
      loads.delete(k);
    end
    nco_to(t);
  endtask

  function automatic real wrap(input real x);
    return x - $floor(x + 0.5);
  endfunction

  // Draw a unit normal
  function automatic real gauss();
    real u1, u2;
    u1 = (real'($urandom_range(32'hFFFF_FFFE)) + 1.0) / 4294967296.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  // ------------------------------------------------------------------
  // Private model of the loop, float64

  typedef struct {
    longint at;
    logic [15:0] phi;
    logic [31:0] resid;
    logic detect;
  } meas_t;
  meas_t meas_log[$];

  real geo_dop_pub = 0.0;
  real geo_rate_pub = 0.0;
  longint geo_t_pub = 0;
  typedef struct {
    longint at;
    real dop;
    real rate;
  } geo_t;
  geo_t geo_log[$];

  int m_mode = 1;
  real m_f_int = 0.0;
  real m_f_prop = 0.0;
  real m_r = 0.0;
  longint m_t_int = 0;
  longint m_acq_sum = 0;
  int m_acq_n = 0;

  function automatic longint clamp_span(input longint span);
    if (span < 0) return 0;
    if (span > 1048575) return 1048575;
    return span;
  endfunction

  // Find the prediction in use at a time
  task automatic geo_at(input longint t, output real dop, output real rate, output longint at);
    dop  = 0.0;
    rate = 0.0;
    at   = 0;
    foreach (geo_log[i]) begin
      if (geo_log[i].at <= t) begin
        dop  = geo_log[i].dop;
        rate = geo_log[i].rate;
        at   = geo_log[i].at;
      end
    end
  endtask

  task automatic model_job(input longint t_load, output longint f_word, output longint r_word);
    longint c;
    longint dl, dg;
    longint t_g;
    real dop, rate, f_ext;
    int idx;
    c = t_load - LOAD_OFFSET;
    geo_at(c, dop, rate, t_g);
    dl = clamp_span(t_load - m_t_int);
    dg = clamp_span(t_load - t_g);
    m_f_int = m_f_int + m_r * real'(dl);
    m_t_int = t_load;
    idx = -1;
    foreach (meas_log[i]) if (meas_log[i].at == c) idx = i;
    if (idx >= 0 && !meas_log[idx].detect) begin
      m_f_prop = 0.0;
    end else if (idx >= 0) begin
      longint resid, e;
      resid = longint'($signed(meas_log[idx].resid));
      e = longint'($signed(meas_log[idx].phi));
      if (m_mode == 1) begin
        m_acq_sum += resid;
        m_acq_n++;
        m_f_prop = 0.0;
        if (m_acq_n >= (1 << acq_shift)) begin
          longint m;
          m = m_acq_sum >>> acq_shift;
          m_f_int = m_f_int + real'(m) * TWO24;
          if ((m < 0 ? -m : m) <= longint'(acq_thresh)) m_mode = 2;
          m_acq_sum = 0;
          m_acq_n   = 0;
        end
      end else begin
        logic leave;
        leave = 1'b0;
        m_acq_sum += resid;
        m_acq_n++;
        if (m_acq_n >= (1 << acq_shift)) begin
          longint m;
          m = m_acq_sum >>> acq_shift;
          leave = (m < 0 ? -m : m) > longint'(exit_thresh);
          m_acq_sum = 0;
          m_acq_n = 0;
        end
        if (leave) begin
          m_mode   = 1;
          m_f_prop = 0.0;
        end else begin
          longint r_next;
          m_f_int  = m_f_int + real'(e) * real'(ki) * 256.0;
          m_f_prop = real'(e) * real'(kp) * 256.0;
          r_next   = longint'(m_r) + ((e * longint'(kr)) >>> 16);
          if (r_next > 64'sd2147483647) r_next = 64'sd2147483647;
          if (r_next < -64'sd2147483648) r_next = -64'sd2147483648;
          m_r = real'(r_next);
        end
      end
    end
    f_ext  = dop * TWO24 + rate * real'(dg) + m_f_int + m_f_prop;
    f_word = longint'($floor(f_ext / TWO24 + 0.5));
    r_word = longint'(rate) + longint'(m_r);
    if (r_word > 64'sd2147483647) r_word = 64'sd2147483647;
    if (r_word < -64'sd2147483648) r_word = -64'sd2147483648;
  endtask

  // ------------------------------------------------------------------
  // Time, predictions, measurements and the sequencer

  longint ts_prev = 0;
  longint next_frame = 0;
  longint t1 = -1;
  longint t2 = -1;
  real theta1 = 0.0;
  real theta2 = 0.0;
  logic have_theta1 = 1'b0;
  logic [15:0] phi_value = '0;
  logic [31:0] resid_value = '0;
  logic meas_due = 1'b0;
  longint deliver_after = 0;
  int load_count = 0;
  longint last_load_ts = -1;
  localparam longint GRID_GAP_MAX = (1 << 18) + 16 * STEP;
  int model_miss = 0;
  real err_sum2 = 0.0;
  int err_n = 0;
  real err_max = 0.0;
  longint err_max_at = 0;
  longint lock_ts = -1;
  longint measure_from = 0;

  always @(posedge clk) begin
    longint t_new;
    longint ts_new;
    meas_valid <= 1'b0;
    geo_valid <= 1'b0;
    rsp_valid <= 1'b0;
    load_pending <= 1'b0;
    load_soon <= 1'b0;
    if (rst_n) begin
      t_new  = phys + STEP;
      ts_new = t_new + shift;

      // Refuse a load planned before the last timestamp load, as the sequencer does
      if (req_valid && req_ready && req_epoch != epoch_trk) begin
        rsp_valid <= 1'b1;
        stale_count++;
        $display("[%0t] stale load for %0d refused", $time, req_ts);
      end else if (req_valid && req_ready) begin
        // Take a load and check it against the model
        load_t ld;
        longint f_model, r_model, f_seen;
        if (req_kind != 2'd1 || req_imm || req_beam != 2'd0) fail("load with a wrong kind or beam");
        if (longint'(req_ts) < longint'(ts_now) + 20) fail("load posted late");
        if (load_pending || ctl_rst) fail("load posted during a timestamp load or a reset");
        ld.ts   = longint'(req_ts) - shift;
        ld.freq = req_arg0;
        ld.rate = req_arg1;
        loads.push_back(ld);
        rsp_valid <= 1'b1;
        load_count++;
        // Expect a load at least every 2^18 samples, the prediction-only cadence
        if (last_load_ts >= 0 && longint'(req_ts) - last_load_ts > GRID_GAP_MAX)
          fail($sformatf("%0d samples between loads", longint'(req_ts) - last_load_ts));
        last_load_ts = longint'(req_ts);
        model_job(longint'(req_ts), f_model, r_model);
        f_seen = longint'($signed(req_arg0));
        if (f_seen - f_model > 1 || f_model - f_seen > 1 || longint'($signed(
                req_arg1
            )) != r_model) begin
          model_miss++;
          if (model_miss <= 10)
            fail($sformatf(
                 "load at %0d: F %0d R %0d, model F %0d R %0d",
                 req_ts,
                 f_seen,
                 $signed(
                     req_arg1
                 ),
                 f_model,
                 r_model
                 ));
        end
      end

      // Sample the residual phase at both training sequences
      if (t1 < 0 && t_new > next_frame + TRAIN_AT) begin
        t1 = next_frame + TRAIN_AT;
        t2 = t1 + SPACING;
        have_theta1 = 1'b0;
        next_frame += frame_len;
      end
      if (t1 >= 0 && !have_theta1 && t1 <= t_new) begin
        nco_run(t1);
        theta1 = wrap(true_phase(t1) - nco_ph);
        have_theta1 = 1'b1;
      end
      if (have_theta1 && !meas_due && t2 <= t_new) begin
        real d1, d2;
        nco_run(t2);
        theta2 = wrap(true_phase(t2) - nco_ph);
        d1 = theta1 + PHASE_NOISE * gauss();
        d2 = theta2 + PHASE_NOISE * gauss();
        phi_value = 16'($rtoi($floor(wrap(d1) * 65536.0 + 0.5)));
        resid_value = 32'($rtoi($floor(wrap(d2 - d1) / real'(SPACING) * TWO32 + 0.5)));
        meas_due = 1'b1;
        deliver_after = t2 + 1000;
        meas_count++;
        detect_value = !(miss_every > 0 && meas_count % miss_every == 0);
      end
      nco_run(t_new);

      // Deliver the measurement away from prediction updates
      if (meas_due && t_new >= deliver_after && ts_new % GEO_EVERY >= 4096 &&
          ts_new % GEO_EVERY <= 16384 && !ctl_rst) begin
        meas_t m;
        meas_valid <= 1'b1;
        phi_meas1  <= phi_value;
        resid_freq <= resid_value;
        detect     <= detect_value;
        m.at = ts_new;
        m.phi = phi_value;
        m.resid = resid_value;
        m.detect = detect_value;
        meas_log.push_back(m);
        meas_due = 1'b0;
        t1 = -1;
        have_theta1 = 1'b0;
      end

      // Publish the prediction
      if (ts_new % GEO_EVERY == GEO_PHASE) begin
        geo_t g;
        g.at   = ts_new;
        g.dop  = $floor(pred_freq(t_new) / FS * TWO32 + 0.5);
        g.rate = $floor(pred_rate(t_new) * TWO56 / (FS * FS) + 0.5);
        geo_log.push_back(g);
        if (geo_log.size() > 4) void'(geo_log.pop_front());
        geo_doppler <= 32'($rtoi(g.dop));
        geo_rate <= 32'($rtoi(g.rate));
        geo_valid <= 1'b1;
      end
      if (meas_log.size() > 8) void'(meas_log.pop_front());

      // Measure the frequency error once locked
      if (trk_mode == 2'd2 && lock_ts < 0) begin
        lock_ts = t_new;
        $display("[%0t] tracking from %0.3f s", $time, real'(t_new) / FS);
      end
      if (t_new >= measure_from && lock_ts >= 0) begin
        real err;
        err = true_freq(t_new) - nco_hz();
        err_sum2 += err * err;
        err_n++;
        if ((err < 0 ? -err : err) > err_max) begin
          err_max = err < 0 ? -err : err;
          err_max_at = t_new;
        end
      end
      // Run a timestamp load or a control-plane reset at a quiet phase
      if (event_at >= 0 && t_new >= event_at && ts_new % GEO_EVERY == 49152 && event_step == 0) begin
        event_step = 1;
        if (event_delta != 0) begin
          load_pending <= 1'b1;
          load_soon    <= 1'b1;
          load_delta   <= 64'(event_delta);
        end else ctl_rst <= 1'b1;
      end else if (event_step == 1) begin
        event_step = 2;
        event_at   = -1;
        if (event_delta != 0) begin
          shift += event_delta;
          ts_new += event_delta;
          epoch_trk <= !epoch_trk;
          foreach (geo_log[i]) geo_log[i].at += event_delta;
          foreach (meas_log[i]) meas_log[i].at += event_delta;
          m_t_int += event_delta;
          last_load_ts = -1;
          loads.delete();
          $display("[%0t] timestamp moved by %0d", $time, event_delta);
        end else begin
          ctl_rst <= 1'b0;
          loads.delete();
          m_mode = 1;
          m_f_int = 0.0;
          m_f_prop = 0.0;
          m_r = 0.0;
          m_acq_sum = 0;
          m_acq_n = 0;
          m_t_int = ts_new;
          last_load_ts = -1;
          lock_ts = -1;
          measure_from = t_new + 40000000;
          $display("[%0t] control-plane reset", $time);
        end
      end
      phys = t_new;
      ts_now <= 64'(ts_new);
    end
  end

  // ------------------------------------------------------------------
  // Scenarios

  task automatic run(input string title);
    real rms;
    $display(
        "%s: frame %0d samples, offset %0.0f Hz, navigation bias %0.2f m, KP %0d KI %0d KR %0d",
        title, frame_len, carrier_offset, nav_bias, kp, ki, kr);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (phys < run_len) begin
      repeat (4096) @(posedge clk);
      $display("[%0t] %0.3f s: mode %0d, error now %0.1f Hz, %0d loads", $time, real'(phys) / FS,
               trk_mode, true_freq(phys) - nco_hz(), load_count);
    end
    if (lock_ts < 0) fail("never reached tracking");
    if (err_n == 0) fail("no error samples");
    else begin
      rms = $sqrt(err_sum2 / err_n);
      $display("residual frequency error: %0.2f Hz rms, %0.2f Hz peak at %0.6f s over %0d samples",
               rms, err_max, real'(err_max_at) / FS, err_n);
      if (rms > 50.0) fail($sformatf("residual %0.2f Hz rms over the 50 Hz target", rms));
    end
    if (model_miss != 0) fail($sformatf("%0d loads differ from the model", model_miss));
    $display("loads checked against the model: %0d", load_count);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "trk_acq_1k";
    acq_shift = 3'd2;
    kp = 16'd5369;
    ki = 16'd1342;
    acq_thresh = 16'd1074;
    exit_thresh = 16'd4295;
    mast_pass = 1'b0;
    frame_len = 400000;
    case (test_name)
      "trk_acq_1k", "trk_acq_1k8": begin
        carrier_offset = (test_name == "trk_acq_1k") ? 1000.0 : 1800.0;
        run_len = 400000 * 80;
        measure_from = 400000 * 40;
      end
      "trk_nodetect": begin
        carrier_offset = 1000.0;
        miss_every = 3;
        run_len = 400000 * 120;
        measure_from = 400000 * 40;
      end
      "trk_rate": begin
        // Ramp the carrier down so the rate loop sees mostly negative phase errors
        kr = 16'd2000;
        carrier_offset = 150.0;
        carrier_ramp = -1000.0;
        run_len = 400000 * 400;
        measure_from = 400000 * 100;
      end
      "trk_ctlrst": begin
        carrier_offset = 1000.0;
        run_len = 400000 * 200;
        measure_from = 400000 * 40;
        event_at = 400000 * 50;
      end
      "trk_tsload", "trk_pass_1ms", "trk_pass_10ms": begin
        if (test_name == "trk_tsload") begin
          // Drift the carrier so the rate correction matters across the load
          kr = 16'd2000;
          carrier_ramp = 1000.0;
          event_at = 300000000;
          event_delta = longint'(1 << 18) * 500;
        end
        mast_pass = 1'b1;
        carrier_offset = 150.0;
        if (test_name == "trk_pass_10ms") begin
          frame_len = 4000000;
          carrier_offset = 20.0;
          acq_shift = 3'd3;
          kp = 16'd537;
          ki = 16'd134;
          acq_thresh = 16'd268;
          exit_thresh = 16'd6442;
        end
        t_cross = 0.8;
        void'($value$plusargs("NAV_BIAS=%f", nav_bias));
        void'($value$plusargs("OFFSET=%f", carrier_offset));
        run_len = 640000000;
        measure_from = 160000000;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    run(test_name);
    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
