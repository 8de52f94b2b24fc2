// Coefficient generator unit bench

`timescale 1ns / 1ps
`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module tb_coef_gen;

  parameter int N_ELEM = 16;
  parameter int N_BEAM = 4;
  parameter int N_TAP = 3;

  localparam int MANT_W = `LSBF_MANT_W;
  localparam logic [1:0] FREE = `LSBF_SHADOW_FREE;
  localparam logic [1:0] READY = `LSBF_SHADOW_READY;
  localparam real TWO_PI = 6.283185307179586;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctl_rst = 1'b0;
  logic sol_valid = 1'b0;
  logic [1:0] sol_beam = '0;
  logic sol_fallback = 1'b0;
  logic [`LSBF_MANT_CPLX_W*N_BEAM*N_ELEM-1:0] w_flat = '0;
  logic [`LSBF_MANT_CPLX_W*N_BEAM*N_ELEM-1:0] h_flat = '0;
  logic [`LSBF_PHASE_W*N_BEAM-1:0] theta_ref = '0;
  logic [`LSBF_PHI_W*N_BEAM-1:0] phi_meas1 = '0;
  logic [`LSBF_DIR_W*N_BEAM-1:0] dir_u = '0;
  logic [`LSBF_DIR_W*N_BEAM-1:0] dir_v = '0;
  logic [`LSBF_CARRIER_W*N_BEAM-1:0] carrier = '0;
  logic [N_BEAM-1:0] steer = '0;
  logic [`LSBF_POS_W*N_ELEM-1:0] pos_x = '0;
  logic [`LSBF_POS_W*N_ELEM-1:0] pos_y = '0;
  logic [`LSBF_FS_REF_W-1:0] fs_ref = `LSBF_FS_REF_RESET;
  logic [`LSBF_TX_LEVEL_W-1:0] tx_level = `LSBF_TX_LEVEL_RESET;
  logic [N_BEAM-1:0] resteer_req = '0;
  logic [`LSBF_SHADOW_W*N_BEAM-1:0] shadow_state;
  logic [N_BEAM-1:0] master_sel = '0;
  logic gen_wr_en;
  logic [1:0] gen_wr_beam;
  logic gen_wr_bank;
  logic [`LSBF_FIELD_W-1:0] gen_wr_field;
  logic [4:0] gen_wr_elem;
  logic [2:0] gen_wr_tap;
  logic [`LSBF_COEF_CPLX_W-1:0] gen_wr_data;
  logic [N_BEAM-1:0] gen_ready;
  logic [N_BEAM-1:0] gen_busy;
  logic [N_BEAM-1:0] gen_claim;
  logic ev_weights_ready;
  logic gen_h_rd_en;
  logic [1:0] gen_h_rd_beam;
  logic [4:0] gen_h_rd_elem;
  logic [`LSBF_MANT_CPLX_W-1:0] gen_h_rd_data;
  logic gen_w_rd_en;
  logic [1:0] gen_w_rd_beam;
  logic [4:0] gen_w_rd_elem;
  logic [`LSBF_MANT_CPLX_W-1:0] gen_w_rd_data;
  logic [N_BEAM-1:0] gen_hold;
  logic lag_wr_en;
  logic [1:0] lag_wr_beam;
  logic [4:0] lag_wr_elem;
  logic [2:0] lag_wr_tap;
  logic [`LSBF_LTAP_W-1:0] lag_wr_data;

  lsbf_coef_gen #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_rst         (ctl_rst),
      .sol_valid       (sol_valid),
      .sol_beam        (sol_beam),
      .sol_fallback    (sol_fallback),
      .gen_h_rd_en     (gen_h_rd_en),
      .gen_h_rd_beam   (gen_h_rd_beam),
      .gen_h_rd_elem   (gen_h_rd_elem),
      .gen_h_rd_data   (gen_h_rd_data),
      .gen_w_rd_en     (gen_w_rd_en),
      .gen_w_rd_beam   (gen_w_rd_beam),
      .gen_w_rd_elem   (gen_w_rd_elem),
      .gen_w_rd_data   (gen_w_rd_data),
      .gen_hold        (gen_hold),
      .theta_ref       (theta_ref),
      .phi_meas1       (phi_meas1),
      .dir_u           (dir_u),
      .dir_v           (dir_v),
      .carrier         (carrier),
      .steer           (steer),
      .pos_x           (pos_x),
      .pos_y           (pos_y),
      .fs_ref          (fs_ref),
      .tx_level        (tx_level),
      .resteer_req     (resteer_req),
      .shadow_state    (shadow_state),
      .master_sel      (master_sel),
      .gen_wr_en       (gen_wr_en),
      .gen_wr_beam     (gen_wr_beam),
      .gen_wr_bank     (gen_wr_bank),
      .gen_wr_field    (gen_wr_field),
      .gen_wr_elem     (gen_wr_elem),
      .gen_wr_tap      (gen_wr_tap),
      .gen_wr_data     (gen_wr_data),
      .gen_ready       (gen_ready),
      .gen_busy        (gen_busy),
      .gen_claim       (gen_claim),
      .ev_weights_ready(ev_weights_ready),
      .lag_wr_en       (lag_wr_en),
      .lag_wr_beam     (lag_wr_beam),
      .lag_wr_elem     (lag_wr_elem),
      .lag_wr_tap      (lag_wr_tap),
      .lag_wr_data     (lag_wr_data)
  );

  always #1.25 clk = ~clk;

  // Solver model: published weights, read one element a cycle
  // A result waits in the back buffer until the registered hold of its beam is low.
  logic [`LSBF_MANT_CPLX_W*N_BEAM*N_ELEM-1:0] w_published = '0;
  logic [N_BEAM-1:0] hold_seen;

  always @(posedge clk) begin
    if (!rst_n) hold_seen <= '0;
    else hold_seen <= gen_hold;
    if (gen_w_rd_en) begin
      gen_w_rd_data <= w_published[(int'(gen_w_rd_beam)*N_ELEM+int'(gen_w_rd_elem))*48+:48];
    end
  end

  // Correlator model: channel vectors, read one element a cycle, and the Lagrange tap copy
  logic signed [17:0] lag_copy[N_BEAM][N_ELEM][N_TAP];

  // Tap k at zero delay, by the Lagrange formula in fixed point
  function automatic longint zero_tap(input int k);
    longint q;
    longint t;
    longint position;
    if (N_TAP == 1) return 65536;
    q = 1;
    for (int m = 0; m < N_TAP; m++) if (m != k) q *= k - m;
    t = (2 * (64'sd1 <<< 20) + (q < 0 ? -q : q)) / (2 * (q < 0 ? -q : q));
    if (q < 0) t = -t;
    position = (N_TAP - 1) * 32768;
    for (int m = 0; m < N_TAP; m++) begin
      if (m != k) t = (t * (position - m * 65536) + 32768) >>> 16;
    end
    return (t + 8) >>> 4;
  endfunction

  always @(posedge clk) begin
    if (gen_h_rd_en) begin
      gen_h_rd_data <= h_flat[(int'(gen_h_rd_beam)*N_ELEM+int'(gen_h_rd_elem))*48+:48];
    end
    if (!rst_n || ctl_rst) begin
      for (int b = 0; b < N_BEAM; b++) begin
        for (int e = 0; e < N_ELEM; e++) begin
          for (int k = 0; k < N_TAP; k++) lag_copy[b][e][k] <= 18'(zero_tap(k));
        end
      end
    end else if (lag_wr_en) begin
      lag_copy[lag_wr_beam][lag_wr_elem][lag_wr_tap] <= lag_wr_data;
    end
  end

  // Cycle count and log
  longint cycle = 0;
  int log_fd;
  int errors = 0;
  string test_name;

  always @(posedge clk) cycle <= cycle + 1;

  // Shadow states, moved by the generator and by the test
  logic [1:0] shadow[N_BEAM];

  for (genvar b = 0; b < N_BEAM; b++) begin : g_shadow
    assign shadow_state[2*b+:2] = shadow[b];
  end

  always @(posedge clk) begin
    for (int b = 0; b < N_BEAM; b++) begin
      if (!rst_n) shadow[b] <= FREE;
      else if (gen_ready[b] && shadow[b] == FREE) shadow[b] <= READY;
    end
  end

  // A discard may follow a swap, so move the master bank at random
  task automatic discard(input int b);
    @(negedge clk);
    shadow[b] = FREE;
    master_sel[b] = master_sel[b] ^ 1'($urandom_range(1, 0));
    $fdisplay(log_fd, "DISCARD %0d %0d", cycle, b);
  endtask

  // Step to the next falling edge and let the bench's own changes settle
  task automatic next_cycle();
    @(negedge clk);
    #0.1;
  endtask

  // Judge a ready mark in this cycle as the beam state does
  // The mark does not apply while the generator holds the shadow. Call it
  // after the signals of the cycle have settled.
  task automatic try_mark(input int b, output bit applied);
    applied = !gen_busy[b] && !gen_claim[b] && shadow[b] == FREE;
    if (applied) begin
      shadow[b] = READY;
      $fdisplay(log_fd, "MARK %0d %0d", cycle, b);
    end else begin
      $fdisplay(log_fd, "MARK %0d %0d refused", cycle, b);
    end
  endtask

  task automatic mark_ready(input int b);
    bit applied;
    next_cycle();
    try_mark(b, applied);
  endtask

  // Mark a held shadow, which must stay free
  task automatic mark_held(input int b, input string when);
    bit applied;
    try_mark(b, applied);
    if (applied) begin
      $error("ready mark applied %s", when);
      errors++;
    end
  endtask

  // Check the write port and log everything the checker needs
  logic [N_BEAM-1:0] busy_last = '0;
  logic [N_BEAM-1:0] ready_last = '0;
  int shift_written = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (gen_wr_en) begin
        if (shadow[gen_wr_beam] != FREE) begin
          $error("write to beam %0d whose shadow is not free", gen_wr_beam);
          errors++;
        end
        if (gen_wr_bank != !master_sel[gen_wr_beam]) begin
          $error("write to beam %0d bank %0d, which is its master", gen_wr_beam, gen_wr_bank);
          errors++;
        end
        case (gen_wr_field)
          `LSBF_FIELD_COEF: begin
            shift_written = -1;

            // Cast each signed field to int before printing it. Verilator prints a signed part
            // select with the bits above it, so a positive field would read far out of range.
            $fdisplay(log_fd, "WR %0d %0d %0d %0d %0d %0d", cycle, gen_wr_beam, gen_wr_elem,
                      gen_wr_tap, int'($signed(gen_wr_data[17:0])),
                      int'($signed(gen_wr_data[35:18])));
          end
          `LSBF_FIELD_SHIFT: shift_written = int'(gen_wr_data[4:0]);
          `LSBF_FIELD_TXG: begin
            if (shift_written < 0) begin
              $error("gain written to beam %0d without a shift just before", gen_wr_beam);
              errors++;
            end
            $fdisplay(log_fd, "SH %0d %0d %0d %0d %0d", cycle, gen_wr_beam, shift_written,
                      gen_wr_data[12:5], gen_wr_data[4:0]);
          end
          default: begin
            $error("write with unknown field %0d", gen_wr_field);
            errors++;
          end
        endcase
      end
      for (int b = 0; b < N_BEAM; b++) begin
        if (gen_busy[b] && !busy_last[b]) $fdisplay(log_fd, "START %0d %0d", cycle, b);
        if (!gen_busy[b] && busy_last[b] && !ready_last[b])
          $fdisplay(log_fd, "STOP %0d %0d", cycle, b);
        if (gen_ready[b]) $fdisplay(log_fd, "RDY %0d %0d", cycle, b);
      end
      if (ev_weights_ready != (gen_ready != '0)) begin
        $error("ev_weights_ready does not follow gen_ready");
        errors++;
      end
      busy_last  <= gen_busy;
      ready_last <= gen_ready;
    end
  end

  // Dump the Lagrange taps of one beam
  task automatic dump_taps(input int b);
    for (int e = 0; e < N_ELEM; e++) begin
      for (int k = 0; k < N_TAP; k++) begin
        $fdisplay(log_fd, "LAG %0d %0d %0d %0d %0d", cycle, b, e, k, int'(lag_copy[b][e][k]));
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < N_BEAM; b++) begin
        if (gen_ready[b]) begin
          @(negedge clk);
          dump_taps(b);
        end
      end
    end
  end

  // Draw a signed integer from low to high
  function automatic int uniform(input int low, input int high);
    return low + int'($urandom_range(high - low, 0));
  endfunction

  // Settings
  real pos_re[N_ELEM];
  real pos_im[N_ELEM];

  task automatic set_positions(input int spread);
    int columns;
    int rows;
    int x;
    int y;
    columns = (N_ELEM >= 16) ? ((N_ELEM == 32) ? 8 : 4) : 2;
    rows = N_ELEM / columns;
    for (int e = 0; e < N_ELEM; e++) begin
      x = int'((0.5 * (e % columns) - 0.25 * (columns - 1)) * 4096.0);
      y = int'((0.5 * (e / columns) - 0.25 * (rows - 1)) * 4096.0);
      x += uniform(-spread, spread);
      y += uniform(-spread, spread);
      pos_x[16*e+:16] = 16'(x);
      pos_y[16*e+:16] = 16'(y);
      pos_re[e] = x / 4096.0;
      pos_im[e] = y / 4096.0;
      $fdisplay(log_fd, "POS %0d %0d %0d", e, x, y);
    end
  endtask

  task automatic set_dir(input int b, input int u, input int v, input int c, input bit steer_only);
    @(negedge clk);
    dir_u[16*b+:16] = 16'(u);
    dir_v[16*b+:16] = 16'(v);
    carrier[16*b+:16] = 16'(c);
    steer[b] = steer_only;
    $fdisplay(log_fd, "DIR %0d %0d %0d %0d %0d %0d", cycle, b, u, v, c, steer_only);
  endtask

  task automatic random_dir(input int b, input bit steer_only);
    real angle;
    real radius;
    angle  = TWO_PI * $urandom_range(9999, 0) / 10000.0;
    radius = 0.95 * $sqrt($urandom_range(9999, 0) / 10000.0);
    set_dir(b, int'(radius * $cos(angle) * 16384.0), int'(radius * $sin(angle) * 16384.0),
            16384 + uniform(-600, 600), steer_only);
  endtask

  // Steering phase of element e toward the beam's direction, in turns
  function automatic real steer_turns(input int b, input int e);
    real u;
    real v;
    real c;
    u = $signed(dir_u[16*b+:16]) / 16384.0;
    v = $signed(dir_v[16*b+:16]) / 16384.0;
    c = carrier[16*b+:16] / 16384.0;
    return (pos_re[e] * u + pos_im[e] * v) * c;
  endfunction

  // Present a training result: weights near the steering vector or random,
  // channel along the steering vector with noise
  task automatic send_result(input int b, input bit fallback, input int style, input int mant_shift,
                             input bit with_resteer = 1'b0);
    real scale;
    real turns;
    real wr;
    real wi;
    real gain_re;
    real gain_im;
    int  hr;
    int  hi;
    int  wr_int;
    int  wi_int;
    @(negedge clk);
    scale   = 2.0 ** 22;
    gain_re = uniform(-1000, 1000) / 1000.0;
    gain_im = uniform(-1000, 1000) / 1000.0;
    for (int e = 0; e < N_ELEM; e++) begin
      turns = steer_turns(b, e);
      if (style == 0) begin
        wr = $cos(TWO_PI * turns) + uniform(-1000, 1000) / 2500.0;
        wi = $sin(TWO_PI * turns) + uniform(-1000, 1000) / 2500.0;
      end else begin
        wr = uniform(-1000, 1000) / 1000.0;
        wi = uniform(-1000, 1000) / 1000.0;
      end
      wr_int = int'(wr * scale / 1.5) >>> mant_shift;
      wi_int = int'(wi * scale / 1.5) >>> mant_shift;
      w_flat[(b*N_ELEM+e)*48+:24] = 24'(wr_int);
      w_flat[(b*N_ELEM+e)*48+24+:24] = 24'(wi_int);
      hr = int'((gain_re * $cos(TWO_PI * turns) - gain_im * $sin(TWO_PI * turns)) * 2.0 ** 21) +
          uniform(-10000, 10000);
      hi = int'((gain_re * $sin(TWO_PI * turns) + gain_im * $cos(TWO_PI * turns)) * 2.0 ** 21) +
          uniform(-10000, 10000);
      h_flat[(b*N_ELEM+e)*48+:24] = 24'(hr);
      h_flat[(b*N_ELEM+e)*48+24+:24] = 24'(hi);
      $fdisplay(log_fd, "H %0d %0d %0d %0d", b, e, hr, hi);
    end

    // Publish in a cycle where the solver's copy of the hold is low
    while (hold_seen[b]) @(negedge clk);
    w_published[b*N_ELEM*48+:N_ELEM*48] = w_flat[b*N_ELEM*48+:N_ELEM*48];
    for (int e = 0; e < N_ELEM; e++) begin
      $fdisplay(log_fd, "W %0d %0d %0d %0d", b, e, int'($signed(w_flat[(b*N_ELEM+e)*48+:24])),
                int'($signed(w_flat[(b*N_ELEM+e)*48+24+:24])));
    end
    theta_ref[32*b+:32] = $urandom();
    phi_meas1[16*b+:16] = 16'($urandom());
    $fdisplay(log_fd, "RES %0d %0d %0d %0d %0d", cycle + 1, b, fallback, theta_ref[32*b+:32],
              phi_meas1[16*b+:16]);
    sol_valid = 1'b1;
    sol_beam = 2'(b);
    sol_fallback = fallback;
    if (with_resteer) begin
      resteer_req[b] = 1'b1;
      $fdisplay(log_fd, "RQ %0d %0d", cycle + 1, b);
    end
    @(negedge clk);
    sol_valid   = 1'b0;
    resteer_req = '0;
  endtask

  task automatic request_resteer(input int b);
    @(negedge clk);
    resteer_req[b] = 1'b1;
    $fdisplay(log_fd, "RQ %0d %0d", cycle + 1, b);
    @(negedge clk);
    resteer_req[b] = 1'b0;
  endtask

  task automatic wait_idle(input int limit);
    int count;
    count = 0;
    do begin
      @(posedge clk);
      count++;
    end while ((gen_busy != '0 || dut.u_req.pend_train != '0 || dut.u_req.pend_resteer != '0) && count < limit);
    repeat (4) @(posedge clk);
    if (count >= limit) begin
      $error("generator still busy after %0d cycles", limit);
      errors++;
    end
  endtask

  task automatic wait_ready(input int b, input int limit);
    int count;
    count = 0;
    while (!gen_ready[b] && count < limit) begin
      @(posedge clk);
      count++;
    end
    if (count >= limit) begin
      $error("beam %0d not ready after %0d cycles", b, limit);
      errors++;
    end
  endtask

  task automatic free_all();
    for (int b = 0; b < N_BEAM; b++) begin
      if (shadow[b] != FREE) discard(b);
    end
  endtask

  // Tests
  task automatic test_steer();
    $display("gen_steer: re-steer every beam before training");
    for (int round = 0; round < 3; round++) begin
      for (int b = 0; b < N_BEAM; b++) random_dir(b, 1'b0);
      for (int b = 0; b < N_BEAM; b++) request_resteer(b);
      wait_idle(20000);
      free_all();
      $display("gen_steer: round %0d done", round);
    end
  endtask

  task automatic test_adapt();
    $display("gen_adapt: adaptive and fallback results on every beam");
    for (int round = 0; round < 4; round++) begin
      for (int b = 0; b < N_BEAM; b++) begin
        random_dir(b, round == 3);
        send_result(b, round == 2 && b % 2 == 1, round % 2, 0);
      end
      wait_idle(20000);
      free_all();
      $display("gen_adapt: round %0d done", round);
    end
    $display("gen_adapt: one weight vector at two mantissa scales");
    random_dir(0, 1'b0);
    send_result(0, 1'b0, 0, 0);
    wait_idle(20000);
    free_all();
    $fdisplay(log_fd, "SAMEW 0");
    send_result(0, 1'b0, 0, 4);
    wait_idle(20000);
    free_all();
  endtask

  task automatic test_resteer();
    int u;
    int v;
    $display("gen_resteer: train, move the beam, re-steer");
    for (int b = 0; b < N_BEAM; b++) begin
      random_dir(b, 1'b0);
      send_result(b, 1'b0, 0, 0);
    end
    wait_idle(20000);
    free_all();
    for (int step = 0; step < 3; step++) begin
      for (int b = 0; b < N_BEAM; b++) begin
        u = $signed(dir_u[16*b+:16]) + uniform(-400, 400);
        v = $signed(dir_v[16*b+:16]) + uniform(-400, 400);
        set_dir(b, u, v, carrier[16*b+:16], 1'b0);
        request_resteer(b);
      end
      wait_idle(20000);
      free_all();
      $display("gen_resteer: step %0d done", step);
    end
  endtask

  // A new result of the beam arriving in every cycle of a re-steer, from its request to past its
  // ready mark. Each run must use the weights of exactly one published result.
  task automatic test_publish();
    int run_len;
    int u;
    run_len = 2 * N_ELEM * N_TAP + N_ELEM + 109;
    $display("gen_publish: a result in each cycle of a re-steer's run");
    random_dir(0, 1'b0);
    send_result(0, 1'b0, 0, 0);
    wait_idle(20000);
    free_all();
    for (int offset = 0; offset < run_len + 8; offset++) begin
      u = $signed(dir_u[15:0]) + uniform(-300, 300);
      set_dir(0, u, $signed(dir_v[15:0]), carrier[15:0], 1'b0);
      request_resteer(0);
      repeat (offset) @(negedge clk);
      send_result(0, 1'b0, offset % 2, 0);

      // Free a shadow that the re-steer marked ready, so a late result can run
      repeat (run_len + 50) @(posedge clk);
      free_all();
      wait_idle(20000);
      free_all();
      if (offset % 50 == 0) $display("gen_publish: offset %0d done", offset);
    end
  endtask

  task automatic test_priority();
    $display("gen_priority: a result and a re-steer in one cycle");
    random_dir(0, 1'b0);
    send_result(0, 1'b0, 0, 0, 1'b1);
    wait_idle(20000);
    $fdisplay(log_fd, "EXPECT runs 0 1");
    $display("gen_priority: a re-steer while a result is pending");
    free_all();
    if (N_BEAM > 1) begin
      send_result(1, 1'b0, 0, 0);
      send_result(0, 1'b0, 0, 0);
      request_resteer(0);
      wait_idle(20000);
      $fdisplay(log_fd, "EXPECT runs 0 2");
      free_all();
    end
    $display("gen_priority: a re-steer toward a shadow that is not free");
    mark_ready(0);
    request_resteer(0);
    repeat (2000) @(posedge clk);
    $fdisplay(log_fd, "EXPECT runs 0 %0d", N_BEAM > 1 ? 2 : 1);
    free_all();
  endtask

  task automatic test_wait();
    int b;
    b = N_BEAM - 1;
    $display("gen_wait: a result waits for its shadow");
    random_dir(b, 1'b0);
    mark_ready(b);
    send_result(b, 1'b0, 0, 0);
    for (int i = 0; i < 3000; i++) begin
      @(posedge clk);
      if (gen_busy[b] || gen_wr_en) begin
        $error("generator busy while the shadow is not free");
        errors++;
      end
    end
    if (!dut.u_req.pend_train[b]) begin
      $error("result dropped while waiting");
      errors++;
    end
    discard(b);
    wait_ready(b, 5000);
    wait_idle(20000);
    $fdisplay(log_fd, "EXPECT runs %0d 1", b);
    free_all();
  endtask

  task automatic test_abort();
    int count;
    $display("gen_abort: ready marks of a held shadow are refused and the run goes on");
    random_dir(0, 1'b0);
    send_result(0, 1'b0, 0, 0);

    // Mark in the start cycle, during the writes and in the ready-marking cycle
    #0.1;
    while (!gen_claim[0]) next_cycle();
    if (gen_busy[0]) begin
      $error("claim rises after the run's first cycle");
      errors++;
    end
    mark_held(0, "in the start cycle");
    while (!gen_wr_en) next_cycle();
    mark_held(0, "during the writes");
    while (!gen_ready[0]) next_cycle();
    mark_held(0, "in the ready-marking cycle");
    wait_idle(20000);
    $fdisplay(log_fd, "EXPECT runs 0 1");
    free_all();

    // Abort a run with a new result and mark in the gap before the restart
    send_result(0, 1'b0, 0, 0);
    while (!gen_wr_en) next_cycle();
    send_result(0, 1'b0, 0, 0);
    #0.1;
    count = 0;
    while (!(gen_claim[0] && !gen_busy[0]) && count < 10) begin
      if (!gen_busy[0]) mark_held(0, "before the restart");
      next_cycle();
      count++;
    end
    mark_held(0, "in the restart's start cycle");
    wait_ready(0, 5000);
    wait_idle(20000);
    $fdisplay(log_fd, "EXPECT runs 0 2");
    free_all();
  endtask

  task automatic test_ctl_reset();
    $display("gen_ctlrst: control-plane reset in the middle of a run");
    for (int b = 0; b < N_BEAM; b++) begin
      random_dir(b, 1'b0);
      send_result(b, 1'b0, 0, 0);
    end
    wait_idle(20000);
    free_all();
    random_dir(0, 1'b0);
    send_result(0, 1'b0, 0, 0);
    while (!gen_wr_en) @(posedge clk);
    @(negedge clk);
    ctl_rst = 1'b1;
    $fdisplay(log_fd, "CTL %0d", cycle + 1);
    repeat (`LSBF_RST_LEN) @(negedge clk);
    ctl_rst = 1'b0;
    repeat (3000) @(posedge clk);
    $fdisplay(log_fd, "EXPECT runs 0 1");
    for (int b = 0; b < N_BEAM; b++) dump_taps(b);
    $fdisplay(log_fd, "EXPECT zerotaps");
    free_all();
    request_resteer(0);
    wait_idle(20000);
    free_all();
  endtask

  task automatic test_budget();
    longint first;
    $display("gen_budget: four results at once");
    for (int b = 0; b < N_BEAM; b++) random_dir(b, 1'b0);
    @(negedge clk);
    first = cycle + 1;
    for (int b = 0; b < N_BEAM; b++) send_result(b, 1'b0, 0, 0);
    wait_idle(20000);
    $fdisplay(log_fd, "BUDGET %0d", first);
    free_all();
  endtask

  task automatic test_clamp();
    $display("gen_clamp: delays beyond half a sample");
    fs_ref = 24'h40_0000;
    $fdisplay(log_fd, "FS %0d", fs_ref);
    for (int b = 0; b < N_BEAM; b++) begin
      set_dir(b, 16384 - b * 3000, b * 2000, 16384, 1'b0);
      request_resteer(b);
    end
    wait_idle(20000);
    free_all();
    fs_ref = `LSBF_FS_REF_RESET;
    $fdisplay(log_fd, "FS %0d", fs_ref);
  endtask

  task automatic test_tx_level();
    int levels[5] = '{0, 1, 16'h0100, 16'h4000, 16'hFFFF};
    $display("gen_txlevel: transmit gain over the level range");
    random_dir(0, 1'b0);
    foreach (levels[i]) begin
      tx_level = 16'(levels[i]);
      $fdisplay(log_fd, "TXL %0d", tx_level);
      if (i % 2 == 0) request_resteer(0);
      else send_result(0, 1'b0, 1, 0);
      wait_idle(20000);
      free_all();
    end
    tx_level = `LSBF_TX_LEVEL_RESET;
    $fdisplay(log_fd, "TXL %0d", tx_level);
  endtask

  initial begin
    string logdir;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "gen_all";
    if (!$value$plusargs("LOGDIR=%s", logdir)) logdir = ".";
    log_fd = $fopen({logdir, "/gen.log"}, "w");
    $fdisplay(log_fd, "CFG %0d %0d %0d %0d %0d", N_ELEM, N_BEAM, N_TAP, fs_ref, tx_level);
    set_positions(200);
    for (int b = 0; b < N_BEAM; b++) set_dir(b, 0, 0, 16384, 1'b0);
    master_sel = N_BEAM'($urandom());
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int b = 0; b < N_BEAM; b++) dump_taps(b);
    $fdisplay(log_fd, "EXPECT zerotaps");

    case (test_name)
      "gen_steer": test_steer();
      "gen_adapt": test_adapt();
      "gen_resteer": test_resteer();
      "gen_priority": test_priority();
      "gen_publish": test_publish();
      "gen_wait": test_wait();
      "gen_abort": test_abort();
      "gen_ctlrst": test_ctl_reset();
      "gen_budget": test_budget();
      "gen_clamp": test_clamp();
      "gen_txlevel": test_tx_level();
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    $fdisplay(log_fd, "END %0d %0d", cycle, errors);
    $fclose(log_fd);
    if (errors != 0) $error("%s: %0d errors", test_name, errors);
    else $display("%s: simulation done", test_name);
    $finish;
  end

  initial begin
    #5000000;
    $error("time-out");
    $finish;
  end

endmodule
