// Named solver tests

localparam real PI = 3.14159265358979323846;
localparam real WEIGHT_BOUND = 2.0 ** -10;
localparam int SOLVER_BUDGET = 10500;

// Scenario of one beam as generated, before quantization
real noise_sigma = 300.0;

function automatic int first_start();
  int value = -1;
  for (int b = 0; b < N_BEAM; b++) begin
    if (given[b] && (value < 0 || start_cycle[b] < value)) value = start_cycle[b];
  end
  return value;
endfunction

function automatic int last_done();
  int value = -1;
  for (int b = 0; b < N_BEAM; b++) if (given[b] && done_cycle[b] > value) value = done_cycle[b];
  return value;
endfunction

function automatic real gauss();
  real u1 = (real'($urandom_range(1, 1 << 30))) / real'(1 << 30);
  real u2 = (real'($urandom_range(0, 1 << 30))) / real'(1 << 30);
  return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
endfunction

function automatic real uniform(input real low, input real high);
  return low + (high - low) * real'($urandom_range(0, 1 << 30)) / real'(1 << 30);
endfunction

function automatic int sat16(input real value);
  int rounded = int'(value);
  if (rounded > 32767) return 32767;
  if (rounded < -32768) return -32768;
  return rounded;
endfunction

// Fill one beam: a desired plane wave, interferers and noise on a line array
task automatic make_beam(input int b, input int interferers, input real inr_db, input real snr_db,
                         input int dead, input bit saturate, input real level);
  real sig_angle = uniform(-0.9, 0.9);
  real int_angle[3];
  real re[N_SNAP][N_ELEM];
  real im[N_SNAP][N_ELEM];
  longint unsigned energy = 0;
  for (int k = 0; k < interferers; k++) int_angle[k] = uniform(-0.9, 0.9);
  for (int n = 0; n < N_SNAP; n++) begin
    real sig_phase;
    real sig_amp;
    sig_phase = uniform(0.0, 2.0 * PI);
    sig_amp   = level * noise_sigma * (10.0 ** (snr_db / 20.0));
    for (int e = 0; e < N_ELEM; e++) begin
      real phase;
      phase = sig_phase + PI * e * $sin(sig_angle);
      re[n][e] = level * noise_sigma / $sqrt(2.0) * gauss() + sig_amp * $cos(phase);
      im[n][e] = level * noise_sigma / $sqrt(2.0) * gauss() + sig_amp * $sin(phase);
    end
    for (int k = 0; k < interferers; k++) begin
      real ai;
      real aq;
      ai = level * noise_sigma * (10.0 ** (inr_db / 20.0)) / $sqrt(2.0) * gauss();
      aq = level * noise_sigma * (10.0 ** (inr_db / 20.0)) / $sqrt(2.0) * gauss();
      for (int e = 0; e < N_ELEM; e++) begin
        real phase;
        phase = PI * e * $sin(int_angle[k]);
        re[n][e] += ai * $cos(phase) - aq * $sin(phase);
        im[n][e] += ai * $sin(phase) + aq * $cos(phase);
      end
    end
  end
  if (!saturate) begin
    real peak;
    peak = 0.0;
    for (int n = 0; n < N_SNAP; n++) begin
      for (int e = 0; e < N_ELEM; e++) begin
        if (re[n][e] > peak || -re[n][e] > peak) peak = (re[n][e] < 0.0) ? -re[n][e] : re[n][e];
        if (im[n][e] > peak || -im[n][e] > peak) peak = (im[n][e] < 0.0) ? -im[n][e] : im[n][e];
      end
    end
    if (peak > 30000.0) begin
      for (int n = 0; n < N_SNAP; n++) begin
        for (int e = 0; e < N_ELEM; e++) begin
          re[n][e] *= 30000.0 / peak;
          im[n][e] *= 30000.0 / peak;
        end
      end
    end
  end
  for (int n = 0; n < N_SNAP; n++) begin
    for (int e = 0; e < N_ELEM; e++) begin
      int si;
      int sq;
      longint term;
      si = e == dead ? 0 : sat16(re[n][e]);
      sq = e == dead ? 0 : sat16(im[n][e]);
      snap_mem[b][n][e] = {16'(sq), 16'(si)};
      term = longint'(si) * longint'(si) + longint'(sq) * longint'(sq);
      energy += longint'(term);
    end
  end
  for (int e = 0; e < N_ELEM; e++) begin
    real phase;
    phase = PI * e * $sin(sig_angle);
    h_flat[(b*N_ELEM+e)*CPLX_W+:CPLX_W] = {
      MANT_W'(int'(2.0 ** 21 * $sin(phase))), MANT_W'(int'(2.0 ** 21 * $cos(phase)))
    };
  end
  h_exp[b*EXP_W+:EXP_W] = EXP_W'(-21);
  snap_energy[b*`LSBF_SNAPE_W+:`LSBF_SNAPE_W] = `LSBF_SNAPE_W'(energy);
  e_ref[b*`LSBF_EREF_W+:`LSBF_EREF_W] = '0;
  if (!$value$plusargs("LOAD=%h", beam_load[b])) beam_load[b] = `LSBF_LOAD_RESET;
  beam_q_thresh[b] = `LSBF_Q_THRESH_RESET;
  given[b] = 1'b1;
  done[b] = 1'b0;
endtask

// Float64 MVDR of one beam by Gaussian elimination, independent of the design
real ref_w_re[N_BEAM][N_ELEM];
real ref_w_im[N_BEAM][N_ELEM];
real ref_q[N_BEAM];

task automatic reference(input int b);
  real a_re[N_ELEM][N_ELEM + 1];
  real a_im[N_ELEM][N_ELEM + 1];
  real h_re[N_ELEM];
  real h_im[N_ELEM];
  real trace = 0.0;
  real load;
  real q = 0.0;
  real scale = 2.0 ** $signed(h_exp[b*EXP_W+:EXP_W]);
  for (int e = 0; e < N_ELEM; e++) begin
    h_re[e] = scale * $signed(h_flat[(b*N_ELEM+e)*CPLX_W+:MANT_W]);
    h_im[e] = scale * $signed(h_flat[(b*N_ELEM+e)*CPLX_W+MANT_W+:MANT_W]);
  end
  for (int i = 0; i < N_ELEM; i++) begin
    for (int j = 0; j < N_ELEM; j++) begin
      a_re[i][j] = 0.0;
      a_im[i][j] = 0.0;
      for (int n = 0; n < N_SNAP; n++) begin
        real xi_re;
        real xi_im;
        real xj_re;
        real xj_im;
        xi_re = $signed(snap_mem[b][n][i][15:0]);
        xi_im = $signed(snap_mem[b][n][i][31:16]);
        xj_re = $signed(snap_mem[b][n][j][15:0]);
        xj_im = $signed(snap_mem[b][n][j][31:16]);
        a_re[i][j] += (xi_re * xj_re + xi_im * xj_im) / N_SNAP;
        a_im[i][j] += (xi_im * xj_re - xi_re * xj_im) / N_SNAP;
      end
    end
    trace += a_re[i][i];
  end
  load = real'(beam_load[b]) / 4096.0 * trace / N_ELEM;
  for (int i = 0; i < N_ELEM; i++) begin
    a_re[i][i] += load;
    a_re[i][N_ELEM] = h_re[i];
    a_im[i][N_ELEM] = h_im[i];
  end
  for (int col = 0; col < N_ELEM; col++) begin
    for (int r = 0; r < N_ELEM; r++) begin
      real den;
      real f_re;
      real f_im;
      den = a_re[col][col] ** 2 + a_im[col][col] ** 2;
      if (r == col) continue;
      f_re = (a_re[r][col] * a_re[col][col] + a_im[r][col] * a_im[col][col]) / den;
      f_im = (a_im[r][col] * a_re[col][col] - a_re[r][col] * a_im[col][col]) / den;
      for (int c = col; c <= N_ELEM; c++) begin
        real p_re;
        real p_im;
        p_re = f_re * a_re[col][c] - f_im * a_im[col][c];
        p_im = f_re * a_im[col][c] + f_im * a_re[col][c];
        a_re[r][c] -= p_re;
        a_im[r][c] -= p_im;
      end
    end
  end
  for (int i = 0; i < N_ELEM; i++) begin
    real den;
    real u_re;
    real u_im;
    den = a_re[i][i] ** 2 + a_im[i][i] ** 2;
    u_re = (a_re[i][N_ELEM] * a_re[i][i] + a_im[i][N_ELEM] * a_im[i][i]) / den;
    u_im = (a_im[i][N_ELEM] * a_re[i][i] - a_re[i][N_ELEM] * a_im[i][i]) / den;
    ref_w_re[b][i] = u_re;
    ref_w_im[b][i] = u_im;
    q += h_re[i] * u_re + h_im[i] * u_im;
  end
  ref_q[b] = q;
  for (int i = 0; i < N_ELEM; i++) begin
    ref_w_re[b][i] /= q;
    ref_w_im[b][i] /= q;
  end
endtask

// Compare one beam's adaptive weights with the reference
task automatic check_weights(input int b);
  real err = 0.0;
  real norm = 0.0;
  real scale = 2.0 ** result_w_exp[b];
  reference(b);
  if (result_fallback[b]) begin
    $error("beam %0d: fell back, reference q %g", b, ref_q[b]);
    errors++;
    return;
  end
  for (int e = 0; e < N_ELEM; e++) begin
    real w_re;
    real w_im;
    w_re = scale * $signed(result_w[b][e][MANT_W-1:0]);
    w_im = scale * $signed(result_w[b][e][CPLX_W-1:MANT_W]);
    err += (w_re - ref_w_re[b][e]) ** 2 + (w_im - ref_w_im[b][e]) ** 2;
    norm += ref_w_re[b][e] ** 2 + ref_w_im[b][e] ** 2;
  end
  err = $sqrt(err / norm);
  $display("beam %0d: relative weight error %.3e (log2 %.1f), bound %.3e", b, err, $ln(err) / $ln
           (2.0), WEIGHT_BOUND);
  if (!(err <= WEIGHT_BOUND)) begin
    $error("beam %0d: weight error %.3e over the bound", b, err);
    errors++;
  end
endtask

task automatic expect_outcome(input int b, input bit fallback, input bit judged_weak);
  if (result_fallback[b] !== fallback || result_weak[b] !== judged_weak) begin
    $error("beam %0d: fallback %0d weak %0d, expected %0d %0d", b, result_fallback[b],
           result_weak[b], fallback, judged_weak);
    errors++;
  end else begin
    $display("beam %0d: fallback %0d weak %0d as expected", b, fallback, judged_weak);
  end
endtask

// Write a beam's inputs as a scenario file, for replay outside the bench
task automatic write_scenario(input int b, input string path);
  int fd = $fopen(path, "w");
  if (fd == 0) $fatal(1, "cannot write %s", path);
  $fdisplay(fd, "N_ELEM %0d", N_ELEM);
  $fdisplay(fd, "LOAD %04h", beam_load[b]);
  $fdisplay(fd, "Q_THRESH %04h", beam_q_thresh[b]);
  $fdisplay(fd, "E_REF %0h", e_ref[b*`LSBF_EREF_W+:`LSBF_EREF_W]);
  $fdisplay(fd, "SNAP_ENERGY %0h", snap_energy[b*`LSBF_SNAPE_W+:`LSBF_SNAPE_W]);
  $fdisplay(fd, "H_EXP %0d", $signed(h_exp[b*EXP_W+:EXP_W]));
  for (int e = 0; e < N_ELEM; e++) begin
    $fdisplay(fd, "H %0d %06h %06h", e, h_flat[(b*N_ELEM+e)*CPLX_W+:MANT_W],
              h_flat[(b*N_ELEM+e)*CPLX_W+MANT_W+:MANT_W]);
  end
  for (int n = 0; n < N_SNAP; n++) begin
    string line;
    line = $sformatf("SNAP %0d", n);
    for (int e = 0; e < N_ELEM; e++) line = {line, $sformatf(" %08h", snap_mem[b][n][e])};
    $fdisplay(fd, "%s", line);
  end
  $fclose(fd);
endtask

task automatic clear_beams();
  for (int b = 0; b < N_BEAM; b++) begin
    given[b] = 1'b0;
    done[b]  = 1'b0;
  end
  results = 0;
  weights_read = 0;
endtask

task automatic solve_all();
  string prefix;
  if ($value$plusargs("DUMP=%s", prefix)) begin
    for (int b = 0; b < N_BEAM; b++)
    if (given[b]) write_scenario(b, $sformatf("%s%0d.scn", prefix, b));
  end
  start_beams();
  wait_results();
endtask

task automatic run_named(input string test);
  case (test)
    // Keep only the fallback case in the coverage build, whose C++ is otherwise too large to compile
`ifndef SOLVER_FALLBACK_ONLY
    // Random covariances with interferers on every beam
    "random_cov": begin
      for (int b = 0; b < N_BEAM; b++)
      make_beam(b, b % 4, 10.0 + 7.0 * b, 10.0 - 5.0 * b, -1, 0, 1.0);
      solve_all();
      for (int b = 0; b < N_BEAM; b++) check_weights(b);
    end

    // A dead element makes R rank-deficient, the loading carries it
    "dead_element": begin
      make_beam(0, 2, 30.0, 5.0, N_ELEM / 2, 0, 1.0);
      solve_all();
      check_weights(0);
    end

    // A 40 dB interferer drives the snapshots into saturation
    "interferer_40db": begin
      make_beam(0, 1, 40.0, 0.0, -1, 1, 1.0);
      solve_all();
      check_weights(0);
    end

    // Weak training: q below Q_THRESH times E_ref
    "weak": begin
      make_beam(0, 1, 20.0, 0.0, -1, 0, 1.0);
      reference(0);
      beam_q_thresh[0] = 16'hFFFF;
      e_ref[0+:`LSBF_EREF_W] = `LSBF_EREF_W'(longint'(ref_q[0] * 2.0 + 1.0));
      solve_all();
      expect_outcome(0, 1'b1, 1'b1);
    end

`endif

    // Each fallback cause: zero channel vector, zero energy and an exponent
    // below the range; the lowest channel exponent still solves
    "fallback": begin
      make_beam(0, 1, 20.0, 10.0, -1, 0, 1.0);
      h_flat[0+:N_ELEM*CPLX_W] = '0;
      beam_q_thresh[0] = 16'h0000;
      if (N_BEAM > 1) begin
        make_beam(1, 0, 0.0, 10.0, -1, 0, 1.0);
        for (int n = 0; n < N_SNAP; n++) for (int e = 0; e < N_ELEM; e++) snap_mem[1][n][e] = '0;
        snap_energy[`LSBF_SNAPE_W+:`LSBF_SNAPE_W] = '0;
      end
      if (N_BEAM > 2) begin
        make_beam(2, 1, 20.0, 10.0, -1, 0, 1.0);
        h_exp[2*EXP_W+:EXP_W] = EXP_W'(127);
      end
      if (N_BEAM > 3) begin
        make_beam(3, 1, 20.0, 10.0, -1, 0, 1.0);
        for (int e = 0; e < N_ELEM; e++) begin
          h_flat[(3*N_ELEM+e)*CPLX_W+:CPLX_W] = {
            MANT_W'($signed(h_flat[(3*N_ELEM+e)*CPLX_W+MANT_W+:MANT_W]) >>> 18),
            MANT_W'($signed(h_flat[(3*N_ELEM+e)*CPLX_W+:MANT_W]) >>> 18)
          };
        end
        h_exp[3*EXP_W+:EXP_W] = EXP_W'(-128);
      end
      solve_all();
      for (int b = 0; b < N_BEAM && b < 3; b++) expect_outcome(b, 1'b1, 1'b0);
      if (N_BEAM > 3) check_weights(3);
    end

`ifndef SOLVER_FALLBACK_ONLY
    // The smallest loading with random covariances and strong interferers
    "low_load": begin
      for (int b = 0; b < N_BEAM; b++) begin
        make_beam(b, b % 4, 10.0 + 7.0 * b, 10.0 - 5.0 * b, -1, 0, 1.0);
        beam_load[b] = 16'h0001;
      end
      solve_all();
      for (int b = 0; b < N_BEAM; b++) check_weights(b);
    end

    // Four beams at once, cycles from the first res_valid to the last result
    "interleave": begin
      for (int b = 0; b < N_BEAM; b++) make_beam(b, 3, 30.0, 0.0, -1, 0, 1.0);
      solve_all();
      for (int b = 0; b < N_BEAM; b++) check_weights(b);
      $display(
          "MEASURE N_ELEM %0d beams %0d: %0d cycles from the first res_valid to the last result, budget %0d",
          N_ELEM, N_BEAM, last_done() - first_start(), SOLVER_BUDGET);
      if (last_done() - first_start() > SOLVER_BUDGET) begin
        $error("solver time %0d over its budget of %0d cycles", last_done() - first_start(),
               SOLVER_BUDGET);
        errors++;
      end
    end

    // One beam alone, cycles from its res_valid to its result
    "single": begin
      make_beam(0, 3, 30.0, 0.0, -1, 0, 1.0);
      solve_all();
      check_weights(0);
      $display("MEASURE N_ELEM %0d beams %0d: %0d cycles from res_valid to the result of one beam",
               N_ELEM, N_BEAM, last_done() - first_start());
    end

    // A beam that the generator holds publishes only once released, whole
    "hold": begin
      for (int b = 0; b < N_BEAM; b++) make_beam(b, 1, 20.0, 5.0, -1, 0, 1.0);
      hold_force[0] <= 1'b1;
      start_beams();
      while (!dut.u_solve.ready_reg[0]) @(posedge clk);
      repeat (200) @(posedge clk);
      if (done[0]) begin
        $error("beam 0 published while held");
        errors++;
      end
      $display("[%0d] releasing beam 0", cycle);
      hold_force[0] <= 1'b0;
      wait_results();
      for (int b = 0; b < N_BEAM; b++) check_weights(b);
    end

    // A new result of a beam that becomes ready in each cycle of a weight
    // read of that beam: every read sees one result whole
    "hold_sweep": begin
      int span = N_ELEM + 2;
      int ready_delay;
      int tries = 0;
      bit hit[int];
      logic [CPLX_W*N_ELEM-1:0] old_words;
      logic [CPLX_W*N_ELEM-1:0] new_words;
      make_beam(0, 1, 20.0, 5.0, -1, 0, 1.0);
      start_beams();
      wait_results();
      ready_delay = ready_rise - solve_rise;
      repeat (span + 4) @(posedge clk);
      for (int e = 0; e < N_ELEM; e++) new_words[e*CPLX_W+:CPLX_W] = result_w[0][e];
      for (int target = 0; target <= span; target++) begin
        for (int attempt = 0; attempt < 3 && !hit.exists(target); attempt++) begin
          int start;
          old_words = new_words;
          job_beam.delete();
          job_hold_start.delete();
          job_words.delete();
          clear_beams();
          make_beam(0, 1, 25.0, 5.0, -1, 0, 1.0);
          start = cycle;
          fork
            start_beams();
            begin
              while (solve_rise <= start) @(posedge clk);
              while (cycle < solve_rise + ready_delay - target - 1) @(posedge clk);
              read_queue.push_back(0);
            end
          join
          wait_results();
          repeat (span + 4) @(posedge clk);
          tries++;
          ready_delay = ready_rise - solve_rise;
          for (int e = 0; e < N_ELEM; e++) new_words[e*CPLX_W+:CPLX_W] = result_w[0][e];
          for (int j = 0; j < job_words.size(); j++) begin
            int position = ready_rise - job_hold_start[j];
            if (job_words[j] !== old_words && job_words[j] !== new_words) begin
              $error("read of beam 0 held %0d cycles before its result was ready mixes two results",
                     position);
              errors++;
            end
            if (position >= 0 && position <= span) hit[position] = 1'b1;
          end
        end
      end
      for (int position = 0; position <= span; position++) begin
        if (!hit.exists(position)) begin
          $error("no read held beam 0 %0d cycles before its result was ready", position);
          errors++;
        end
      end
      $display("[%0d] %0d of %0d hold positions covered in %0d trainings", cycle, hit.size(),
               span + 1, tries);
    end

    // A control-plane reset drops every running solve, the next results are clean
    "soft_reset": begin
      for (int b = 0; b < N_BEAM; b++) make_beam(b, 1, 20.0, 5.0, -1, 0, 1.0);
      start_beams();
      repeat (2000) @(posedge clk);
      ctl_rst <= 1'b1;
      repeat (`LSBF_RST_LEN) @(posedge clk);
      ctl_rst <= 1'b0;
      repeat (12000) @(posedge clk);
      if (results != 0) begin
        $error("%0d results reported for cleared solves", results);
        errors++;
      end
      clear_beams();
      for (int b = 0; b < N_BEAM; b++) make_beam(b, 2, 25.0, 5.0, -1, 0, 1.0);
      solve_all();
      for (int b = 0; b < N_BEAM; b++) check_weights(b);
    end

    // A held result is reported two cycles after its hold ends, so a
    // control-plane reset that starts one cycle after the hold ends must
    // still clear it
    "soft_reset_report": begin
      make_beam(0, 1, 20.0, 5.0, -1, 0, 1.0);
      hold_force[0] <= 1'b1;
      start_beams();
      while (!dut.u_solve.ready_reg[0]) @(posedge clk);
      repeat (20) @(posedge clk);
      $display("[%0d] releasing beam 0 and starting the reset a cycle later", cycle);
      hold_force[0] <= 1'b0;
      @(posedge clk);
      ctl_rst <= 1'b1;
      repeat (`LSBF_RST_LEN) @(posedge clk);
      ctl_rst <= 1'b0;
      repeat (200) @(posedge clk);
      if (results != 0) begin
        $error("%0d results reported for a result cleared before its report", results);
        errors++;
      end
      clear_beams();
      for (int b = 0; b < N_BEAM; b++) make_beam(b, 2, 25.0, 5.0, -1, 0, 1.0);
      solve_all();
      for (int b = 0; b < N_BEAM; b++) check_weights(b);
    end

    // A control-plane reset in each cycle from a few before beam 0's q
    // reciprocal is read to just after its result, each followed by a full
    // solve that must match the reference
    "soft_reset_sweep": begin
      int issue_delay;
      int last_position;
      bit hit[int];
      make_beam(0, 2, 25.0, 5.0, -1, 0, 1.0);
      solve_all();
      check_weights(0);
      issue_delay = q_issue - solve_rise;
      last_position = q_result - q_issue + 1;
      $display("[%0d] q reciprocal read %0d cycles after the triangle and returned %0d cycles later",
               cycle, issue_delay, q_result - q_issue);
      for (int target = -4; target <= last_position; target++) begin
        int start;
        int position;
        clear_beams();
        make_beam(0, 2, 25.0, 5.0, -1, 0, 1.0);
        start = cycle;
        start_beams();
        while (solve_rise <= start) @(posedge clk);
        while (cycle < solve_rise + issue_delay + target - 1) @(posedge clk);
        ctl_rst <= 1'b1;
        repeat (`LSBF_RST_LEN) @(posedge clk);
        ctl_rst <= 1'b0;
        position = reset_start - solve_rise - issue_delay;
        hit[position] = 1'b1;
        if (q_issue > start && q_issue != solve_rise + issue_delay) begin
          $error("q reciprocal read %0d cycles after the triangle, %0d before", q_issue - solve_rise,
                 issue_delay);
          errors++;
        end
        repeat (2000) @(posedge clk);
        if (results != 0) begin
          $error("%0d results reported for a solve cleared %0d cycles after its q read", results,
                 position);
          errors++;
        end
        $display("[%0d] reset %0d cycles after the q read, solving again", cycle, position);
        clear_beams();
        make_beam(0, 2, 25.0, 5.0, -1, 0, 1.0);
        solve_all();
        check_weights(0);
      end
      for (int position = -4; position <= last_position; position++) begin
        if (!hit.exists(position)) begin
          $error("no reset started %0d cycles after the q read", position);
          errors++;
        end
      end
      $display("[%0d] %0d reset positions covered", cycle, hit.size());
    end
`endif

    default: $fatal(1, "unknown test %s", test);
  endcase
endtask
