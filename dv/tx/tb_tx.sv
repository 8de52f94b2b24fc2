// Transmit unit testbench

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module tb_tx #(
    parameter int N_ELEM = 16,
    parameter int N_BEAM = 4,
    parameter int N_TAP  = 3,
    parameter int CYCLES = 4000
);

  localparam int RST_LEN = 16;
  localparam int SETTLE = 48;
  localparam int DRAIN = 40;
  localparam int SINCOS_AMP = `LSBF_SINCOS_AMP;
  localparam int TXG_W = `LSBF_TXG_W;

  logic                                              clk = 1'b0;
  logic                                              rst_n = 1'b0;
  logic                                              tx_rst;
  logic                                              tx_en;
  logic  [                               N_BEAM-1:0] s_tx_tvalid;
  logic  [                               N_BEAM-1:0] s_tx_tready;
  logic  [                            32*N_BEAM-1:0] s_tx_tdata;
  logic  [                          `LSBF_MAP_W-1:0] beam_map;
  logic  [                               N_BEAM-1:0] master_sel;
  logic  [                               N_BEAM-1:0] tx_conj;
  logic  [                            18*N_BEAM-1:0] nco_cos;
  logic  [                            18*N_BEAM-1:0] nco_sin;
  logic  [                            18*N_ELEM-1:0] cal_i;
  logic  [                            18*N_ELEM-1:0] cal_q;
  logic  [                               N_ELEM-1:0] m_elem_tvalid;
  logic  [                            32*N_ELEM-1:0] m_elem_tdata;
  logic                                              ev_tx_underflow;

  // Coefficient bank ports
  logic                                              wr_en;
  logic                                              wr_bank;
  logic  [                                      1:0] wr_beam;
  logic  [                                      4:0] wr_elem;
  logic  [                                      2:0] wr_tap;
  logic                                              wr_q;
  logic  [                                     17:0] wr_data;
  logic  [                                      2:0] wr_strb;
  logic                                              shift_wr_en;
  logic                                              shift_wr_bank;
  logic  [                                      1:0] shift_wr_beam;
  logic  [                                      4:0] shift_wr_data;
  logic  [                                      1:0] shift_wr_tx_strb;
  logic  [                                     12:0] shift_wr_txg_data;
  logic                                              gen_wr_en;
  logic  [                                      1:0] gen_wr_beam;
  logic                                              gen_wr_bank;
  logic  [                                      1:0] gen_wr_field;
  logic  [                                      4:0] gen_wr_elem;
  logic  [                                      2:0] gen_wr_tap;
  logic  [                                     35:0] gen_wr_data;
  logic                                              rd_valid;
  logic  [                                     17:0] rd_data;
  logic  [                            10*N_BEAM-1:0] shift_regs;
  logic  [                       2*TXG_W*N_BEAM-1:0] txg_regs;
  logic  [`LSBF_COEF_CPLX_W*N_BEAM*N_ELEM*N_TAP-1:0] comb_coef;
  logic  [                             5*N_BEAM-1:0] comb_shift;
  logic  [`LSBF_COEF_CPLX_W*N_BEAM*N_ELEM*N_TAP-1:0] tx_coef;
  logic  [                         TXG_W*N_BEAM-1:0] tx_gain;

  // Intended bank contents, [bank][beam][elem][tap] as {Q, I}
  logic  [                                     35:0] coef_want         [2][N_BEAM] [N_ELEM][N_TAP];
  logic  [                                     12:0] gain_want         [2][N_BEAM];
  logic  [                                      4:0] shift_want        [2][N_BEAM];
  int                                                log_fd;
  int                                                cycle;
  int                                                map_hold;
  int                                                en_hold;
  int                                                rst_left;
  int                                                scale;
  int                                                coef_width;
  string                                             log_path;

  always #1 clk = ~clk;

  lsbf_coef_bank #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP)
  ) u_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_en            (wr_en),
      .wr_bank          (wr_bank),
      .wr_beam          (wr_beam),
      .wr_elem          (wr_elem),
      .wr_tap           (wr_tap),
      .wr_q             (wr_q),
      .wr_data          (wr_data),
      .wr_strb          (wr_strb),
      .shift_wr_en      (shift_wr_en),
      .shift_wr_bank    (shift_wr_bank),
      .shift_wr_beam    (shift_wr_beam),
      .shift_wr_data    (shift_wr_data),
      .shift_wr_tx_strb (shift_wr_tx_strb),
      .shift_wr_txg_data(shift_wr_txg_data),
      .gen_wr_en        (gen_wr_en),
      .gen_wr_beam      (gen_wr_beam),
      .gen_wr_bank      (gen_wr_bank),
      .gen_wr_field     (gen_wr_field),
      .gen_wr_elem      (gen_wr_elem),
      .gen_wr_tap       (gen_wr_tap),
      .gen_wr_data      (gen_wr_data),
      .rd_en            (1'b0),
      .rd_bank          (1'b0),
      .rd_beam          (2'd0),
      .rd_elem          (5'd0),
      .rd_tap           (3'd0),
      .rd_q             (1'b0),
      .rd_valid         (rd_valid),
      .rd_data          (rd_data),
      .shift_regs       (shift_regs),
      .txg_regs         (txg_regs),
      .master_sel       (master_sel),
      .comb_coef        (comb_coef),
      .comb_shift       (comb_shift),
      .tx_coef          (tx_coef),
      .tx_gain          (tx_gain)
  );

  lsbf_spreader #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .tx_rst         (tx_rst),
      .tx_en          (tx_en),
      .s_tx_tvalid    (s_tx_tvalid),
      .s_tx_tready    (s_tx_tready),
      .s_tx_tdata     (s_tx_tdata),
      .beam_map       (beam_map),
      .tx_conj        (tx_conj),
      .nco_cos        (nco_cos),
      .nco_sin        (nco_sin),
      .tx_coef        (tx_coef),
      .tx_gain        (tx_gain),
      .cfg_txcal_i    (cal_i),
      .cfg_txcal_q    (cal_q),
      .m_elem_tvalid  (m_elem_tvalid),
      .m_elem_tdata   (m_elem_tdata),
      .ev_tx_underflow(ev_tx_underflow)
  );

  // Draw a random coefficient part of a signed width
  function automatic logic [17:0] random_signed(int width);
    int value = $urandom_range(0, (1 << width) - 1) - (1 << (width - 1));
    return 18'(value);
  endfunction

  // Draw a sine or cosine value, edges now and then
  function automatic logic [17:0] random_sincos();
    case ($urandom_range(
        0, 9
    ))
      0: return 18'(SINCOS_AMP);
      1: return 18'(-SINCOS_AMP);
      default: return 18'($signed($urandom_range(0, 2 * SINCOS_AMP)) - SINCOS_AMP);
    endcase
  endfunction

  // Draw a transmit map: distinct beams on random enabled ports
  function automatic logic [`LSBF_MAP_W-1:0] random_map();
    logic [`LSBF_MAP_W-1:0] word = `LSBF_MAP_RESET;
    int beams[4];
    for (int p = 0; p < 4; p++) beams[p] = p;
    for (int p = N_BEAM - 1; p > 0; p--) begin
      int other = $urandom_range(0, p);
      int held = beams[p];
      beams[p] = beams[other];
      beams[other] = held;
    end
    word[`LSBF_MAP_TX_MAP] = '0;
    word[`LSBF_MAP_TX_EN]  = '0;
    for (int p = 0; p < N_BEAM; p++) begin
      word[`LSBF_MAP_TX_MAP_LSB+2*p+:2] = 2'(beams[p]);
      word[`LSBF_MAP_TX_EN_LSB+p] = $urandom_range(0, 3) != 0;
    end
    return word;
  endfunction

  // Draw a transmit gain: mostly near the coefficient scale, edges now and then
  function automatic logic [12:0] random_gain();
    logic [7:0] mant = 8'($urandom);
    logic [4:0] shift;
    case ($urandom_range(
        0, 7
    ))
      0: shift = 5'd0;
      1: shift = 5'd31;
      default: shift = 5'($urandom_range(scale - 3, scale + 2));
    endcase
    return {mant, shift};
  endfunction

  // Drive every input to its idle value
  task automatic idle_inputs();
    tx_rst = 1'b1;
    tx_en = 1'b0;
    s_tx_tvalid = '0;
    s_tx_tdata = '0;
    beam_map = `LSBF_MAP_RESET;
    master_sel = '0;
    nco_cos = '0;
    nco_sin = '0;
    wr_en = 1'b0;
    wr_bank = 1'b0;
    wr_beam = '0;
    wr_elem = '0;
    wr_tap = '0;
    wr_q = 1'b0;
    wr_data = '0;
    wr_strb = '0;
    shift_wr_en = 1'b0;
    shift_wr_bank = 1'b0;
    shift_wr_beam = '0;
    shift_wr_data = '0;
    shift_wr_tx_strb = '0;
    shift_wr_txg_data = '0;
    gen_wr_en = 1'b0;
    gen_wr_beam = '0;
    gen_wr_bank = 1'b0;
    gen_wr_field = `LSBF_FIELD_COEF;
    gen_wr_elem = '0;
    gen_wr_tap = '0;
    gen_wr_data = '0;
  endtask

  // Compare the shift and gain readback with the expected values
  task automatic check_readback(input string when, input bit at_reset);
    for (int b = 0; b < N_BEAM; b++) begin
      for (int n = 0; n < 2; n++) begin
        logic [12:0] gain_seen = txg_regs[(2*b+n)*TXG_W+:TXG_W];
        logic [ 4:0] shift_seen = shift_regs[(2*b+n)*5+:5];
        logic [12:0] gain_exp = at_reset ? 13'h1007 : gain_want[n][b];
        logic [ 4:0] shift_exp = at_reset ? 5'd0 : shift_want[n][b];
        if (gain_seen !== gain_exp || shift_seen !== shift_exp) begin
          $error("tx bench: %s beam %0d bank %0d gain %h shift %0d, expected %h and %0d", when, b,
                 n, gain_seen, shift_seen, gain_exp, shift_exp);
        end
      end
    end
  endtask

  // Load bank 1 through the generator port while bank 0 is master
  task automatic load_by_generator();
    for (int b = 0; b < N_BEAM; b++) begin
      for (int e = 0; e < N_ELEM; e++) begin
        for (int k = 0; k < N_TAP; k++) begin
          @(negedge clk);
          gen_wr_en    = 1'b1;
          gen_wr_beam  = 2'(b);
          gen_wr_bank  = 1'b1;
          gen_wr_field = `LSBF_FIELD_COEF;
          gen_wr_elem  = 5'(e);
          gen_wr_tap   = 3'(k);
          gen_wr_data  = coef_want[1][b][e][k];
        end
      end
      @(negedge clk);
      gen_wr_field = `LSBF_FIELD_SHIFT;
      gen_wr_data  = 36'(shift_want[1][b]);
      @(negedge clk);
      gen_wr_field = `LSBF_FIELD_TXG;
      gen_wr_data  = 36'(gain_want[1][b]);
      @(negedge clk);
      gen_wr_en = 1'b0;
    end
  endtask

  // Load bank 0 through the register port while bank 1 is master
  task automatic load_by_registers();
    for (int b = 0; b < N_BEAM; b++) begin
      for (int e = 0; e < N_ELEM; e++) begin
        for (int k = 0; k < N_TAP; k++) begin
          for (int q = 0; q < 2; q++) begin
            logic [17:0] half = coef_want[0][b][e][k][18*q+:18];
            bit split = $urandom_range(0, 3) == 0;

            // Write some halves in two strobed parts
            @(negedge clk);
            wr_en = 1'b1;
            wr_bank = 1'b0;
            wr_beam = 2'(b);
            wr_elem = 5'(e);
            wr_tap = 3'(k);
            wr_q = q[0];
            wr_data = split ? {2'b00, 8'hA5, half[7:0]} : half;
            wr_strb = split ? 3'b001 : 3'b111;
            if (split) begin
              @(negedge clk);
              wr_data = {half[17:16], half[15:8], 8'h5A};
              wr_strb = 3'b110;
            end
          end
        end
      end
      @(negedge clk);
      wr_en = 1'b0;

      // Write the gain fields together or one at a time
      shift_wr_bank = 1'b0;
      shift_wr_beam = 2'(b);
      shift_wr_data = shift_want[0][b];
      shift_wr_en = 1'b1;
      shift_wr_txg_data = gain_want[0][b];
      if ($urandom_range(0, 1) == 0) begin
        shift_wr_tx_strb = 2'b11;
      end else begin
        shift_wr_tx_strb = 2'b01;
        @(negedge clk);
        shift_wr_en = 1'b0;
        shift_wr_tx_strb = 2'b10;
      end
      @(negedge clk);
      shift_wr_en = 1'b0;
      shift_wr_tx_strb = 2'b00;
    end
  endtask

  // Log one line per cycle for the checker, sampled before the edge
  always @(posedge clk) begin
    if (rst_n && log_fd != 0) begin
      $fwrite(log_fd, "S %0d %0d %0d %0d %h %h %h %h %h %h %h %h %0d\n", cycle, tx_en, tx_rst,
              s_tx_tready[0], s_tx_tvalid, s_tx_tdata, beam_map, master_sel, nco_cos, nco_sin,
              m_elem_tvalid, m_elem_tdata, ev_tx_underflow);
    end
  end

  always @(posedge clk) begin
    if (rst_n) cycle <= cycle + 1;
    else cycle <= 0;
  end

  initial begin
    if (!$value$plusargs("LOG=%s", log_path)) log_path = "tx_unit.log";
    log_fd = 0;
    cycle  = 0;
    idle_inputs();

    // Choose contents, settings and the gain scale
    scale = 25 + $clog2(N_TAP * N_BEAM) / 2;
    for (int n = 0; n < 2; n++) begin
      for (int b = 0; b < N_BEAM; b++) begin
        gain_want[n][b]  = random_gain();
        shift_want[n][b] = 5'($urandom);

        // Keep an unscaled beam's coefficients and mantissa tiny
        if (gain_want[n][b][4:0] == 5'd0) begin
          gain_want[n][b][12:5] = 8'($urandom_range(0, 2));
          coef_width = 2;
        end else begin
          coef_width = 18;
        end
        for (int e = 0; e < N_ELEM; e++) begin
          for (int k = 0; k < N_TAP; k++) begin
            coef_want[n][b][e][k] = {random_signed(coef_width), random_signed(coef_width)};
          end
        end
      end
    end
    tx_conj = N_BEAM'($urandom);
    for (int e = 0; e < N_ELEM; e++) begin
      cal_i[18*e+:18] = 18'($signed($urandom_range(0, 98304)) - 16384);
      cal_q[18*e+:18] = 18'($signed($urandom_range(0, 65536)) - 32768);
    end
    if (N_ELEM > 1) begin
      cal_i[0+:18] = 18'h10000;
      cal_q[0+:18] = 18'h00000;
    end

    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) $fatal(1, "tx bench: cannot open %s", log_path);
    $fwrite(log_fd, "P %0d %0d %0d\n", N_ELEM, N_BEAM, N_TAP);
    for (int n = 0; n < 2; n++) begin
      for (int b = 0; b < N_BEAM; b++) begin
        $fwrite(log_fd, "G %0d %0d %0d %0d\n", n, b, gain_want[n][b][12:5], gain_want[n][b][4:0]);
        for (int e = 0; e < N_ELEM; e++) begin
          for (int k = 0; k < N_TAP; k++) begin
            $fwrite(log_fd, "C %0d %0d %0d %0d %0d %0d\n", n, b, e, k,
                    $signed(coef_want[n][b][e][k][17:0]), $signed(coef_want[n][b][e][k][35:18]));
          end
        end
      end
    end
    for (int b = 0; b < N_BEAM; b++) $fwrite(log_fd, "J %0d %0d\n", b, tx_conj[b]);
    for (int e = 0; e < N_ELEM; e++) begin
      $fwrite(log_fd, "K %0d %0d %0d\n", e, $signed(cal_i[18*e+:18]), $signed(cal_q[18*e+:18]));
    end

    // Reset, then the path's own reset run
    $display("tx bench: N_ELEM=%0d N_BEAM=%0d N_TAP=%0d, reset", N_ELEM, N_BEAM, N_TAP);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (RST_LEN) @(negedge clk);
    tx_rst = 1'b0;
    check_readback("after reset", 1'b1);

    $display("tx bench: loading bank 1 through the generator port");
    load_by_generator();
    master_sel = '1;
    repeat (SETTLE) @(negedge clk);
    $display("tx bench: loading bank 0 through the register port");
    load_by_registers();
    repeat (SETTLE) @(negedge clk);
    check_readback("after loading", 1'b0);

    // Run random traffic with swaps, map changes, gaps and resets
    $display("tx bench: %0d cycles of traffic", CYCLES);
    tx_en = 1'b1;
    map_hold = 0;
    en_hold = 0;
    rst_left = 0;
    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      for (int p = 0; p < N_BEAM; p++) begin
        s_tx_tvalid[p] = $urandom_range(0, 15) != 0;
        s_tx_tdata[32*p+:32] = $urandom;
      end
      for (int b = 0; b < N_BEAM; b++) begin
        nco_cos[18*b+:18] = random_sincos();
        nco_sin[18*b+:18] = random_sincos();
        if ($urandom_range(0, 29) == 0) master_sel[b] = ~master_sel[b];
      end
      if (map_hold == 0 && $urandom_range(0, 39) == 0) begin
        beam_map = random_map();
        map_hold = $urandom_range(0, 3);
      end else if (map_hold > 0) begin
        map_hold--;
      end
      if (en_hold > 0) begin
        en_hold--;
        if (en_hold == 0) tx_en = 1'b1;
      end else if ($urandom_range(0, 199) == 0) begin
        tx_en   = 1'b0;
        en_hold = $urandom_range(1, 12);
      end
      if (rst_left > 0) begin
        rst_left--;
        if (rst_left == 0) tx_rst = 1'b0;
      end else if ($urandom_range(0, 799) == 0) begin
        tx_rst   = 1'b1;
        rst_left = RST_LEN;
      end
      if (c % 1000 == 999) $display("tx bench: cycle %0d of %0d", c + 1, CYCLES);
    end

    // Drain and finish
    @(negedge clk);
    s_tx_tvalid = '0;
    tx_en = 1'b0;
    tx_rst = 1'b0;
    repeat (DRAIN) @(negedge clk);
    $fclose(log_fd);
    log_fd = 0;
    $display("tx bench: log written to %s", log_path);
    $finish;
  end

endmodule
