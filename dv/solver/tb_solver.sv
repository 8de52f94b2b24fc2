// Weight solver testbench

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module tb_solver #(
    parameter int N_ELEM = 16,
    parameter int N_BEAM = 4
);

  localparam int CPLX_W = `LSBF_MANT_CPLX_W;
  localparam int MANT_W = `LSBF_MANT_W;
  localparam int EXP_W = `LSBF_EXP_W;
  localparam int N_SNAP = `LSBF_N_SNAP;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctl_rst = 1'b0;
  logic [`LSBF_LOAD_W-1:0] cfg_load = `LSBF_LOAD_RESET;
  logic [`LSBF_QTH_W-1:0] cfg_q_thresh = `LSBF_Q_THRESH_RESET;
  logic res_valid = 1'b0;
  logic [1:0] res_beam = '0;
  logic [N_BEAM*N_ELEM*CPLX_W-1:0] h_flat = '0;
  logic [N_BEAM*EXP_W-1:0] h_exp = '0;
  logic [N_BEAM*`LSBF_EREF_W-1:0] e_ref = '0;
  logic [N_BEAM*`LSBF_SNAPE_W-1:0] snap_energy = '0;
  logic snap_rd_en;
  logic [1:0] snap_rd_beam;
  logic [`LSBF_SNAP_IDX_W-1:0] snap_rd_row;
  logic [N_ELEM*32-1:0] snap_rd_data;
  logic sol_valid;
  logic [1:0] sol_beam;
  logic sol_fallback;
  logic sol_weak;
  logic sol_h_rd_en;
  logic [1:0] sol_h_rd_beam;
  logic [4:0] sol_h_rd_elem;
  logic [CPLX_W-1:0] sol_h_rd_data;
  logic [N_BEAM-1:0] gen_hold = '0;
  logic [N_BEAM-1:0] hold_force = '0;
  logic gen_w_rd_en = 1'b0;
  logic [1:0] gen_w_rd_beam = '0;
  logic [4:0] gen_w_rd_elem = '0;
  logic [CPLX_W-1:0] gen_w_rd_data;
  logic reg_w_rd_en = 1'b0;
  logic [1:0] reg_w_rd_beam = '0;
  logic [4:0] reg_w_rd_elem = '0;
  logic [CPLX_W-1:0] reg_w_rd_data;
  logic [N_BEAM*EXP_W-1:0] w_exp;
  logic ev_weak;
  logic ev_fallback;

  always #1 clk = ~clk;

  lsbf_solver #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_rst      (ctl_rst),
      .cfg_load     (cfg_load),
      .cfg_q_thresh (cfg_q_thresh),
      .res_valid    (res_valid),
      .res_beam     (res_beam),
      .sol_h_rd_en  (sol_h_rd_en),
      .sol_h_rd_beam(sol_h_rd_beam),
      .sol_h_rd_elem(sol_h_rd_elem),
      .sol_h_rd_data(sol_h_rd_data),
      .h_exp        (h_exp),
      .e_ref        (e_ref),
      .snap_energy  (snap_energy),
      .snap_rd_en   (snap_rd_en),
      .snap_rd_beam (snap_rd_beam),
      .snap_rd_row  (snap_rd_row),
      .snap_rd_data (snap_rd_data),
      .gen_hold     (gen_hold | hold_force),
      .gen_w_rd_en  (gen_w_rd_en),
      .gen_w_rd_beam(gen_w_rd_beam),
      .gen_w_rd_elem(gen_w_rd_elem),
      .gen_w_rd_data(gen_w_rd_data),
      .reg_w_rd_en  (reg_w_rd_en),
      .reg_w_rd_beam(reg_w_rd_beam),
      .reg_w_rd_elem(reg_w_rd_elem),
      .reg_w_rd_data(reg_w_rd_data),
      .sol_valid    (sol_valid),
      .sol_beam     (sol_beam),
      .sol_fallback (sol_fallback),
      .sol_weak     (sol_weak),
      .w_exp        (w_exp),
      .ev_weak      (ev_weak),
      .ev_fallback  (ev_fallback)
  );

  // Correlator side: snapshot RAM with its two-cycle read
  logic [31:0] snap_mem[N_BEAM][N_SNAP][N_ELEM];
  logic [N_ELEM*32-1:0] read_stage;
  logic [N_ELEM*32-1:0] read_out;
  assign snap_rd_data = read_out;

  always_ff @(posedge clk) begin
    for (int e = 0; e < N_ELEM; e++) read_stage[e*32+:32] <= snap_mem[snap_rd_beam][snap_rd_row][e];
    read_out <= read_stage;
  end

  // Weight reads of the generator's stand-in, and the cycles in which beam
  // 0's triangle is done and its next result is ready to publish
  int read_queue[$];
  int read_beam = -1;
  int read_step = 0;
  int weights_read = 0;
  logic read_back = 1'b0;
  int read_back_beam;
  int read_back_elem;
  int read_hold_start;
  logic [CPLX_W-1:0] job_w[N_ELEM];
  int job_beam[$];
  int job_hold_start[$];
  logic [CPLX_W*N_ELEM-1:0] job_words[$];
  int solve_rise = -1;
  int ready_rise = -1;
  logic ready_last = 1'b0;

  // Settings and results of each beam
  int cycle = 0;
  bit given[N_BEAM];
  logic [15:0] beam_load[N_BEAM];
  logic [15:0] beam_q_thresh[N_BEAM];
  int start_cycle[N_BEAM];
  int done_cycle[N_BEAM];
  bit done[N_BEAM];
  bit result_fallback[N_BEAM];
  bit result_weak[N_BEAM];
  int result_w_exp[N_BEAM];
  logic [CPLX_W-1:0] result_w[N_BEAM][N_ELEM];
  int results = 0;
  int last_result = 0;
  int errors = 0;

  always_ff @(posedge clk) cycle <= cycle + 1;

  always_ff @(posedge clk) begin
    if (cycle - last_result > WATCHDOG) begin
      for (int b = 0; b < N_BEAM; b++) begin
        $display("beam %0d: rotation state %0d", b, dut.u_qr.state_reg[b]);
      end
      $fatal(1, "watchdog: no result for %0d cycles", WATCHDOG);
    end
  end

  // Capture each reported result
  always @(posedge clk) begin
    if (rst_n && sol_valid) begin
      int b;
      b = sol_beam;
      if (b >= N_BEAM || !given[b] || done[b]) begin
        $error("unexpected result for beam %0d", b);
        errors++;
      end else begin
        done[b] = 1'b1;
        done_cycle[b] = cycle;
        result_fallback[b] = sol_fallback;
        result_weak[b] = sol_weak;
        result_w_exp[b] = $signed(w_exp[b*EXP_W+:EXP_W]);
        read_queue.push_back(b);
        if (ev_fallback !== sol_fallback || ev_weak !== sol_weak) begin
          $error("beam %0d: events %b %b differ from the result %b %b", b, ev_fallback, ev_weak,
                 sol_fallback, sol_weak);
          errors++;
        end
        results++;
        last_result = cycle;
        $display("[%0d] beam %0d reported: fallback %0d weak %0d w_exp %0d", cycle, b,
                 sol_fallback, sol_weak, result_w_exp[b]);
      end
    end
  end

  // Split a line into words
  function automatic void split(input string line, ref string words[$]);
    string word = "";
    words.delete();
    for (int k = 0; k < line.len(); k++) begin
      byte c = line[k];
      if (c == "#") break;
      if (c == " " || c == "\t" || c == "\n" || c == "\r") begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  function automatic longint unsigned parse_hex(input string word);
    longint unsigned value;
    if ($sscanf(word, "%h", value) != 1) $fatal(1, "not a hex value: %s", word);
    return value;
  endfunction

  function automatic int parse_dec(input string word);
    int value;
    if ($sscanf(word, "%d", value) != 1) $fatal(1, "not a decimal value: %s", word);
    return value;
  endfunction

  // Load one beam's scenario file
  task automatic load_scenario(input int b, input string path);
    int fd;
    string line;
    string words[$];
    int h_lines = 0;
    int snap_lines = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open scenario %s", path);
    while ($fgets(
        line, fd
    )) begin
      split(line, words);
      if (words.size() == 0) continue;
      case (words[0])
        "N_ELEM":
        if (parse_dec(words[1]) != N_ELEM)
          $fatal(1, "%s: N_ELEM %s, bench built for %0d", path, words[1], N_ELEM);
        "LOAD": beam_load[b] = 16'(parse_hex(words[1]));
        "Q_THRESH": beam_q_thresh[b] = 16'(parse_hex(words[1]));
        "E_REF": e_ref[b*`LSBF_EREF_W+:`LSBF_EREF_W] = `LSBF_EREF_W'(parse_hex(words[1]));
        "SNAP_ENERGY":
        snap_energy[b*`LSBF_SNAPE_W+:`LSBF_SNAPE_W] = `LSBF_SNAPE_W'(parse_hex(words[1]));
        "H_EXP": h_exp[b*EXP_W+:EXP_W] = EXP_W'(parse_dec(words[1]));
        "H": begin
          int e;
          if (words.size() != 4) $fatal(1, "%s: bad H line: %s", path, line);
          e = parse_dec(words[1]);
          if (e < 0 || e >= N_ELEM) $fatal(1, "%s: element %0d out of range", path, e);
          h_flat[(b*N_ELEM+e)*CPLX_W+:CPLX_W] = {
            MANT_W'(parse_hex(words[3])), MANT_W'(parse_hex(words[2]))
          };
          h_lines++;
        end
        "SNAP": begin
          int n;
          if (words.size() != N_ELEM + 2) $fatal(1, "%s: bad SNAP line: %s", path, line);
          n = parse_dec(words[1]);
          if (n < 0 || n >= N_SNAP) $fatal(1, "%s: row %0d out of range", path, n);
          for (int e = 0; e < N_ELEM; e++) snap_mem[b][n][e] = 32'(parse_hex(words[e+2]));
          snap_lines++;
        end
        default: $fatal(1, "%s: unknown line: %s", path, line);
      endcase
    end
    $fclose(fd);
    if (h_lines != N_ELEM || snap_lines != N_SNAP)
      $fatal(1, "%s: %0d H lines and %0d SNAP lines", path, h_lines, snap_lines);
    given[b] = 1'b1;
    $display("beam %0d: scenario %s loaded", b, path);
  endtask

  // Raise res_valid of every given beam in consecutive cycles
  task automatic start_beams();
    for (int b = 0; b < N_BEAM; b++) begin
      if (!given[b]) continue;
      cfg_load <= beam_load[b];
      cfg_q_thresh <= beam_q_thresh[b];
      res_valid <= 1'b1;
      res_beam <= 2'(b);
      @(posedge clk);
      start_cycle[b] = cycle - 1;
    end
    res_valid <= 1'b0;
  endtask

  task automatic wait_results();
    int expected = 0;
    for (int b = 0; b < N_BEAM; b++) if (given[b]) expected++;
    while (results < expected || weights_read < expected) @(posedge clk);
  endtask

  task automatic write_results(input string path);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot write %s", path);
    for (int b = 0; b < N_BEAM; b++) begin
      if (!given[b]) continue;
      $fdisplay(fd, "RESULT %0d START %0d DONE %0d FALLBACK %0d WEAK %0d W_EXP %0d", b,
                start_cycle[b], done_cycle[b], result_fallback[b], result_weak[b], result_w_exp[b]);
      for (int e = 0; e < N_ELEM; e++) begin
        $fdisplay(fd, "W %0d %06h %06h", e, result_w[b][e][MANT_W-1:0],
                  result_w[b][e][CPLX_W-1:MANT_W]);
      end
    end
    $fdisplay(fd, "END %0d", cycle);
    $fclose(fd);
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  `include "solver_tests.svh"

  initial begin
    string test;
    string out;
    string path;
    if (!$value$plusargs("TEST=%s", test)) test = "scenario";
    $display("solver bench: N_ELEM %0d N_BEAM %0d test %s", N_ELEM, N_BEAM, test);
    reset_dut();
    if (test == "scenario") begin
      for (int b = 0; b < N_BEAM; b++) begin
        if ($value$plusargs($sformatf("SCN%0d=%%s", b), path)) load_scenario(b, path);
      end
      if (!$value$plusargs("OUT=%s", out)) $fatal(1, "+OUT=<file> is required");
      start_beams();
      wait_results();
      write_results(out);
      $display("MEASURE first res_valid to last result: %0d cycles", last_done() - first_start());
    end else begin
      run_named(test);
      if ($value$plusargs("OUT=%s", out)) write_results(out);
    end
    if (errors != 0) $error("%0d errors", errors);
    else $display("PASS %s", test);
    $finish;
  end


  // Correlator side: channel vector read port, data one cycle after the
  // address
  always_ff @(posedge clk) begin
    if (sol_h_rd_en) begin
      sol_h_rd_data <= (int'(sol_h_rd_beam) < N_BEAM && int'(sol_h_rd_elem) < N_ELEM) ?
          h_flat[(sol_h_rd_beam*N_ELEM+sol_h_rd_elem)*CPLX_W+:CPLX_W] : 'x;
    end
  end

  // Generator side: read each reported beam's weights one element a cycle,
  // holding the beam from the cycle before the first read to the cycle after
  // the last
  always @(posedge clk) begin
    if (read_back) begin
      result_w[read_back_beam][read_back_elem] = gen_w_rd_data;
      job_w[read_back_elem] = gen_w_rd_data;
      if (read_back_elem == N_ELEM - 1) begin
        logic [CPLX_W*N_ELEM-1:0] words;
        for (int e = 0; e < N_ELEM; e++) words[e*CPLX_W+:CPLX_W] = job_w[e];
        job_beam.push_back(read_back_beam);
        job_hold_start.push_back(read_hold_start);
        job_words.push_back(words);
        weights_read++;
      end
    end
    read_back <= gen_w_rd_en;
    read_back_beam <= int'(gen_w_rd_beam);
    read_back_elem <= int'(gen_w_rd_elem);
    gen_w_rd_en <= 1'b0;
    if (read_beam < 0 && read_queue.size() > 0) begin
      read_beam = read_queue.pop_front();
      read_step = 0;
      read_hold_start = cycle + 1;
    end
    if (read_beam >= 0) begin
      gen_hold[read_beam] <= read_step <= N_ELEM + 1;
      if (read_step >= 1 && read_step <= N_ELEM) begin
        gen_w_rd_en   <= 1'b1;
        gen_w_rd_beam <= 2'(read_beam);
        gen_w_rd_elem <= 5'(read_step - 1);
      end
      read_step++;
      if (read_step > N_ELEM + 2) read_beam = -1;
    end
  end

  // Note when beam 0's triangle is done and its next result is ready
  always @(posedge clk) begin
    if (dut.qr_done[0]) solve_rise = cycle;
    if (dut.u_solve.ready_reg[0] && !ready_last) ready_rise = cycle;
    ready_last <= dut.u_solve.ready_reg[0];
  end

  // Note when beam 0's q reciprocal is read and returned, and when a
  // control-plane reset starts
  localparam logic [1:0] LANE_QREC = 2'd3;
  int q_issue = -1;
  int q_result = -1;
  int reset_start = -1;
  logic ctl_rst_last = 1'b0;

  always @(posedge clk) begin
    if (dut.u_solve.u_lane.l1_valid && dut.u_solve.u_lane.l1_op == LANE_QREC &&
        dut.u_solve.u_lane.l1_beam == 0)
      q_issue = cycle;
    if (dut.u_solve.recip_valid && dut.u_solve.recip_q && dut.u_solve.recip_beam == 0)
      q_result = cycle;
    if (ctl_rst && !ctl_rst_last) reset_start = cycle;
    ctl_rst_last <= ctl_rst;
  end

endmodule
