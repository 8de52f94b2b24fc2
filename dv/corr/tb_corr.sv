// Correlator unit testbench

`include "lsbf_defs.vh"

module tb_corr #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4,
    parameter N_TAP  = 3
);

  localparam CPLX_W = `LSBF_CPLX_W;
  localparam TS_W = `LSBF_TS_W;
  localparam TMAX = 16384;
  localparam N_TAPS = N_BEAM * N_ELEM * N_TAP;
  localparam MANT_CPLX_W = `LSBF_MANT_CPLX_W;

  string dir;
  int log_fd;
  int errors = 0;

  logic clk = 0;
  logic rst_n = 0;
  logic ctl_rst = 0;
  logic load_pending = 0;
  logic [TS_W-1:0] now = 0;

  always #1 clk = ~clk;

  // Stimulus tables, indexed by tag
  logic [CPLX_W-1:0] x_mem[TMAX*N_ELEM];
  logic [N_ELEM-1:0] xv_mem[TMAX];
  logic [CPLX_W-1:0] r_mem[TMAX*N_BEAM];
  logic rv_mem[TMAX];
  logic [31:0] ph_mem[TMAX*N_BEAM];
  logic [31:0] trn_mem[1024];
  logic [17:0] tap_mem[N_TAPS];

  // Design inputs
  logic treq_valid = 0;
  wire treq_ready;
  logic [1:0] treq_beam = 0;
  logic [TS_W-1:0] treq_start = 0;
  logic [1:0] treq_slot = 0;
  logic treq_lag_set = 0;
  logic [3:0] treq_lag = 0;
  logic lag_wr_en = 0;
  logic [1:0] lag_wr_beam = 0;
  logic [4:0] lag_wr_elem = 0;
  logic [2:0] lag_wr_tap = 0;
  logic [17:0] lag_wr_data = 0;
  logic [9*N_BEAM-1:0] cfg_train_len = 0;
  logic [8*N_BEAM-1:0] cfg_train_stride = 0;
  logic [4*N_BEAM-1:0] cfg_train_lag = 0;
  logic [N_BEAM-1:0] cfg_train_lag_set = 0;
  logic [31:0] cfg_train_spacing = 0;
  logic [7:0] cfg_peak_thresh = 8'h40;
  logic [N_BEAM-1:0] apply_swap = 0;
  logic [2*N_BEAM-1:0] shadow_state = 0;
  logic [N_ELEM-1:0] x_valid;
  logic [CPLX_W*N_ELEM-1:0] x_data;
  logic [TS_W-1:0] x_ts;
  logic r_valid;
  logic [CPLX_W*N_BEAM-1:0] r_data;
  logic [32*N_BEAM-1:0] nco_phase;
  logic trn_req = 0;
  logic trn_we = 0;
  logic [15:0] trn_addr = 0;
  logic [31:0] trn_wdata = 0;
  logic [31:0] trn_wmask = 0;
  wire trn_ack;
  wire [31:0] trn_rdata;
  wire trn_err;
  logic snp_req = 0;
  logic snp_we = 0;
  logic [15:0] snp_addr = 0;
  wire snp_ack;
  wire [31:0] snp_rdata;
  wire snp_err;
  logic snap_rd_en = 0;
  logic [1:0] snap_rd_beam = 0;
  logic [5:0] snap_rd_row = 0;
  wire [CPLX_W*N_ELEM-1:0] snap_rd_data;
  wire res_valid;
  wire [1:0] res_beam;
  wire meas_valid;
  wire [1:0] meas_beam;
  logic h_rd_en = 0;
  logic [1:0] h_rd_beam = 0;
  logic [4:0] h_rd_elem = 0;
  wire [MANT_CPLX_W-1:0] gen_h_rd_data;
  wire [MANT_CPLX_W-1:0] reg_h_rd_data;
  wire [MANT_CPLX_W-1:0] sol_h_rd_data;
  wire [8*N_BEAM-1:0] h_exp;
  wire [48*N_BEAM-1:0] e_ref;
  wire [48*N_BEAM-1:0] snap_energy;
  wire [32*N_BEAM-1:0] theta_ref;
  wire [16*N_BEAM-1:0] phi_meas1;
  wire [16*N_BEAM-1:0] phi_meas2;
  wire [32*N_BEAM-1:0] resid_freq;
  wire [4*N_BEAM-1:0] peak_lag;
  wire [4*N_BEAM-1:0] track_lag;
  wire [N_BEAM-1:0] peak_detect;
  wire [N_BEAM-1:0] train_busy;
  wire ev_train_skip;
  wire ev_slot_conflict;

  lsbf_correlator #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP)
  ) u_dut (
      .clk              (clk),
      .load_soon        (1'b0),
      .load_done        (1'b0),
      .apply_hit        ({N_BEAM{1'b0}}),
      .rst_n            (rst_n),
      .ctl_rst          (ctl_rst),
      .treq_valid       (treq_valid),
      .treq_ready       (treq_ready),
      .treq_beam        (treq_beam),
      .treq_start       (treq_start),
      .treq_slot        (treq_slot),
      .treq_lag_set     (treq_lag_set),
      .treq_lag         (treq_lag),
      .lag_wr_en        (lag_wr_en),
      .lag_wr_beam      (lag_wr_beam),
      .lag_wr_elem      (lag_wr_elem),
      .lag_wr_tap       (lag_wr_tap),
      .lag_wr_data      (lag_wr_data),
      .cfg_train_len    (cfg_train_len),
      .cfg_train_stride (cfg_train_stride),
      .cfg_train_lag    (cfg_train_lag),
      .cfg_train_lag_set(cfg_train_lag_set),
      .cfg_train_spacing(cfg_train_spacing),
      .cfg_peak_thresh  (cfg_peak_thresh),
      .apply_swap       (apply_swap),
      .shadow_state     (shadow_state),
      .x_valid          (x_valid),
      .x_data           (x_data),
      .x_ts             (x_ts),
      .load_pending     (load_pending),
      .r_ts             (tag_of(longint'(now) - 26)),
      .r_valid          (r_valid),
      .r_data           (r_data),
      .nco_phase        (nco_phase),
      .trn_win_req      (trn_req),
      .trn_win_we       (trn_we),
      .trn_win_addr     (trn_addr),
      .trn_win_wdata    (trn_wdata),
      .trn_win_wmask    (trn_wmask),
      .trn_win_ack      (trn_ack),
      .trn_win_rdata    (trn_rdata),
      .trn_win_err      (trn_err),
      .snp_win_req      (snp_req),
      .snp_win_we       (snp_we),
      .snp_win_addr     (snp_addr),
      .snp_win_wdata    (32'h0),
      .snp_win_wmask    (32'hFFFF_FFFF),
      .snp_win_ack      (snp_ack),
      .snp_win_rdata    (snp_rdata),
      .snp_win_err      (snp_err),
      .snap_rd_en       (snap_rd_en),
      .snap_rd_beam     (snap_rd_beam),
      .snap_rd_row      (snap_rd_row),
      .snap_rd_data     (snap_rd_data),
      .res_valid        (res_valid),
      .res_beam         (res_beam),
      .meas_valid       (meas_valid),
      .meas_beam        (meas_beam),
      .gen_h_rd_en      (h_rd_en),
      .gen_h_rd_beam    (h_rd_beam),
      .gen_h_rd_elem    (h_rd_elem),
      .gen_h_rd_data    (gen_h_rd_data),
      .reg_h_rd_en      (h_rd_en),
      .reg_h_rd_beam    (h_rd_beam),
      .reg_h_rd_elem    (h_rd_elem),
      .reg_h_rd_data    (reg_h_rd_data),
      .sol_h_rd_en      (h_rd_en),
      .sol_h_rd_beam    (h_rd_beam),
      .sol_h_rd_elem    (h_rd_elem),
      .sol_h_rd_data    (sol_h_rd_data),
      .h_exp            (h_exp),
      .e_ref            (e_ref),
      .snap_energy      (snap_energy),
      .theta_ref        (theta_ref),
      .phi_meas1        (phi_meas1),
      .phi_meas2        (phi_meas2),
      .resid_freq       (resid_freq),
      .peak_lag         (peak_lag),
      .track_lag        (track_lag),
      .peak_detect      (peak_detect),
      .train_busy       (train_busy),
      .ev_train_skip    (ev_train_skip),
      .ev_slot_conflict (ev_slot_conflict)
  );

  // Count cycles and drive the receive taps from the tables
  always @(posedge clk) begin
    if (!rst_n) now <= 0;
    else now <= now + 1;
  end

  function automatic int tag_ok(longint tag);
    return tag >= 0 && tag < TMAX;
  endfunction

  // Tag each sample, with one timestamp jump when asked for
  longint jump_at = -1;
  longint jump_by = 0;

  function automatic logic [TS_W-1:0] tag_of(longint sample);
    return TS_W'(sample + ((jump_at >= 0 && sample >= jump_at) ? jump_by : 0));
  endfunction

  always @(*) begin
    longint xt;
    longint rt;
    xt   = longint'(now) - 7;
    rt   = longint'(now) - 26;
    x_ts = tag_of(xt);
    for (int e = 0; e < N_ELEM; e++) begin
      x_data[e*CPLX_W+:CPLX_W] = tag_ok(xt) ? x_mem[xt*N_ELEM+e] : '0;
      x_valid[e] = tag_ok(xt) ? xv_mem[xt][e] : 1'b0;
    end
    for (int b = 0; b < N_BEAM; b++) begin
      r_data[b*CPLX_W+:CPLX_W] = tag_ok(rt) ? r_mem[rt*N_BEAM+b] : '0;
      nco_phase[b*32+:32] = tag_ok(now) ? ph_mem[now*N_BEAM+b] : '0;
    end
    r_valid = tag_ok(rt) ? rv_mem[rt] : 1'b0;
  end

  // Log every event with the cycle it is seen in
  always @(posedge clk) begin
    if (rst_n) begin
      if (res_valid) begin
        $fdisplay(log_fd, "res %0d %0d %0d %h %h %h %0d %0d %0d", now, res_beam,
                  $signed(h_exp[res_beam*8+:8]), e_ref[res_beam*48+:48],
                  snap_energy[res_beam*48+:48], theta_ref[res_beam*32+:32],
                  peak_lag[res_beam*4+:4], peak_detect[res_beam], track_lag[res_beam*4+:4]);
        h_queue.push_back(int'(res_beam));
      end
      if (meas_valid) begin
        $fdisplay(log_fd, "meas %0d %0d %0d %0d %0d %h", now, meas_beam,
                  phi_meas1[meas_beam*16+:16], phi_meas2[meas_beam*16+:16],
                  $signed(resid_freq[meas_beam*32+:32]), theta_ref[meas_beam*32+:32]);
      end
      if (ev_train_skip) $fdisplay(log_fd, "skip %0d", now);
      if (ev_slot_conflict) $fdisplay(log_fd, "conflict %0d", now);
    end
  end

  // Read each reported channel vector on all three read ports, one element a
  // cycle, and log it when the data returns a cycle later
  int h_queue[$];
  int h_beam = -1;
  int h_elem = 0;
  logic h_back = 0;
  int h_back_beam;
  int h_back_elem;

  always @(posedge clk) begin
    if (h_back) begin
      if (gen_h_rd_data !== reg_h_rd_data || gen_h_rd_data !== sol_h_rd_data) begin
        errors++;
        $error("tb_corr: read ports differ on beam %0d element %0d: %h %h %h", h_back_beam,
               h_back_elem, gen_h_rd_data, reg_h_rd_data, sol_h_rd_data);
      end
      $fdisplay(log_fd, "h %0d %0d %0d %0d", h_back_beam, h_back_elem,
                $signed(gen_h_rd_data[23:0]), $signed(gen_h_rd_data[47:24]));
    end
    h_back <= h_rd_en;
    h_back_beam <= int'(h_rd_beam);
    h_back_elem <= int'(h_rd_elem);
    h_rd_en <= 1'b0;
    if (h_beam < 0 && h_queue.size() > 0) begin
      h_beam = h_queue.pop_front();
      h_elem = 0;
    end
    if (h_beam >= 0) begin
      h_rd_en   <= 1'b1;
      h_rd_beam <= 2'(h_beam);
      h_rd_elem <= 5'(h_elem);
      h_elem++;
      if (h_elem == N_ELEM) h_beam = -1;
    end
  end

  // Write every tap once after reset, one a cycle, as the generator's stream
  // does. A control-plane reset returns the copy to zero delay.
  bit taps_written = 0;

  task automatic write_taps();
    for (int i = 0; i < N_TAPS; i++) begin
      @(posedge clk);
      lag_wr_en   <= 1'b1;
      lag_wr_beam <= 2'(i / (N_ELEM * N_TAP));
      lag_wr_elem <= 5'((i / N_TAP) % N_ELEM);
      lag_wr_tap  <= 3'(i % N_TAP);
      lag_wr_data <= tap_mem[i];
    end
    @(posedge clk);
    lag_wr_en <= 1'b0;
    taps_written = 1;
  endtask

  // Log every solver read with the data of its third cycle
  logic [1:0] rd_en_pipe = 0;
  logic [1:0] rd_beam_pipe[2];
  logic [5:0] rd_row_pipe[2];

  always @(posedge clk) begin
    if (rd_en_pipe[1]) begin
      $fdisplay(log_fd, "solver %0d %0d %h %0d", rd_beam_pipe[1], rd_row_pipe[1], snap_rd_data,
                now);
    end
    rd_en_pipe <= {rd_en_pipe[0], snap_rd_en};
    rd_beam_pipe[1] <= rd_beam_pipe[0];
    rd_row_pipe[1] <= rd_row_pipe[0];
    rd_beam_pipe[0] <= snap_rd_beam;
    rd_row_pipe[0] <= snap_rd_row;
  end

  // Read a beam's rows back to back, as the solver does, beside other commands
  task automatic solver_burst(input logic [1:0] beam, input int count, input int gap);
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      snap_rd_en   = 1;
      snap_rd_beam = beam;
      snap_rd_row  = 6'(i * 7);
      repeat (gap) begin
        @(negedge clk);
        snap_rd_en = 0;
      end
    end
    @(negedge clk);
    snap_rd_en = 0;
  endtask

  // Access the register windows
  task automatic trn_access(input logic we, input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output int cycles);
    @(negedge clk);
    trn_req = 1;
    trn_we = we;
    trn_addr = addr;
    trn_wdata = data;
    trn_wmask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!trn_ack);
    rdata = trn_rdata;
    if (trn_err) begin
      errors++;
      $error("training window returned SLVERR at %h", addr);
    end
    @(negedge clk);
    trn_req = 0;
  endtask

  task automatic snp_access(input logic we, input logic [15:0] addr, output logic [31:0] rdata,
                            output logic err);
    @(negedge clk);
    snp_req  = 1;
    snp_we   = we;
    snp_addr = addr;
    do @(posedge clk); while (!snp_ack);
    rdata = snp_rdata;
    err   = snp_err;
    @(negedge clk);
    snp_req = 0;
  endtask

  // Run the command list
  task automatic run_commands();
    int fd;
    int code;
    string kind;
    longint at;
    longint a0;
    longint a1;
    longint a2;
    longint a3;
    longint a4;
    fd = $fopen({dir, "/cmd.txt"}, "r");
    if (fd == 0) begin
      $error("tb_corr: cannot open %s/cmd.txt", dir);
      $finish;
    end
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s %d %d %d %d %d %d\n", kind, at, a0, a1, a2, a3, a4);
      if (code != 7) begin
        if (code > 0) begin
          errors++;
          $error("tb_corr: unparsed command line, %0d fields", code);
        end
        continue;
      end
      while (longint'(now) < at) @(negedge clk);
      case (kind)
        "cfg": begin
          cfg_train_len[a0*9+:9] = a1;
          cfg_train_stride[a0*8+:8] = a2;
          cfg_train_lag[a0*4+:4] = a3;
          cfg_train_lag_set[a0] = a4[0];
        end
        "glb": begin
          cfg_train_spacing = a0;
          cfg_peak_thresh   = a1;
        end
        "req": begin
          treq_valid = 1;
          treq_beam = a0;
          treq_start = a1;
          treq_slot = a2;
          treq_lag_set = a3[0];
          treq_lag = a4;
          do @(posedge clk); while (!treq_ready);
          @(negedge clk);
          treq_valid = 0;
        end
        "lagstrobe": begin
          @(negedge clk);
          cfg_train_lag_set = '0;
        end
        "swap": begin
          apply_swap[a0] = 1;
          @(negedge clk);
          apply_swap[a0] = 0;
        end
        "shadow":   shadow_state[a0*2+:2] = a1;
        "tsjump": begin
          jump_at = a0;
          jump_by = a1;
        end
        "loadpend": load_pending = a0[0];
        "ctlrst": begin
          ctl_rst = 1;
          repeat (a0) @(negedge clk);
          ctl_rst = 0;
        end
        "trnread": begin
          logic [31:0] word;
          int cycles;
          trn_access(0, 16'(a0), 0, 0, word, cycles);
          $fdisplay(log_fd, "trnread %0d %0d %h %0d", at, a0, word, cycles);
        end
        "trnwrite": begin
          logic [31:0] word;
          int cycles;
          trn_access(1, 16'(a0), 32'(a1), 4'(a2), word, cycles);
          $fdisplay(log_fd, "trnwrite %0d %0d %0d", at, a0, cycles);
        end
        "snpread": begin
          logic [31:0] word;
          logic err;
          snp_access(a1[0], 16'(a0), word, err);
          $fdisplay(log_fd, "snpread %0d %h %0d", a0, word, err);
        end
        "solver": begin
          snap_rd_en   = 1;
          snap_rd_beam = a0;
          snap_rd_row  = a1;
          @(negedge clk);
          snap_rd_en = 0;
          @(negedge clk);
        end
        "solverbg": begin
          // Copy the arguments, which the next command overwrites
          automatic logic [1:0] burst_beam = 2'(a0);
          automatic int burst_count = int'(a1);
          automatic int burst_gap = int'(a2);
          fork
            solver_burst(burst_beam, burst_count, burst_gap);
          join_none
        end
        "end": begin
          $fdisplay(log_fd, "end %0d", now);
        end
        default: begin
          errors++;
          $error("tb_corr: unknown command %s", kind);
        end
      endcase
    end
    $fclose(fd);
  endtask

  initial begin
    if (!$value$plusargs("DIR=%s", dir)) dir = ".";
    $display("tb_corr: stimulus from %s, %0d elements, %0d beams, %0d taps", dir, N_ELEM, N_BEAM,
             N_TAP);
    $readmemh({dir, "/x.hex"}, x_mem);
    $readmemh({dir, "/xv.hex"}, xv_mem);
    $readmemh({dir, "/r.hex"}, r_mem);
    $readmemh({dir, "/rv.hex"}, rv_mem);
    $readmemh({dir, "/ph.hex"}, ph_mem);
    $readmemh({dir, "/trn.hex"}, trn_mem);
    $readmemh({dir, "/taps.hex"}, tap_mem);
    log_fd = $fopen({dir, "/sim.txt"}, "w");

    // Leave reset and load the training slots
    repeat (4) @(negedge clk);
    rst_n = 1;
    fork
      write_taps();
    join_none
    $display("tb_corr: loading training slots");
    for (int k = 0; k < 1024; k++) begin
      logic [31:0] word;
      int cycles;
      trn_access(1, 16'h2000 + 16'(4 * k), trn_mem[k], 4'hF, word, cycles);
    end
    if (!taps_written) begin
      errors++;
      $error("tb_corr: taps still being written when the commands start");
    end
    $display("tb_corr: running commands from cycle %0d", now);
    run_commands();
    $fdisplay(log_fd, "errors %0d", errors);
    $fclose(log_fd);
    if (errors != 0) $error("tb_corr: %0d testbench errors", errors);
    $display("tb_corr: done at cycle %0d", now);
    $finish;
  end

  initial begin
    #2000000;
    $error("tb_corr: time-out");
    $finish;
  end

endmodule
