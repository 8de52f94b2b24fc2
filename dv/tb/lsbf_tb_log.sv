// Landshut-BF testbench logger and port-level state

module lsbf_tb_log #(
    parameter int N_ELEM = 16,
    parameter int N_BEAM = 4
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            frame_sync,
    input  logic            [   N_ELEM-1:0] s_elem_tvalid,
    input  logic            [32*N_ELEM-1:0] s_elem_tdata,
    input  logic            [         15:0] s_axil_awaddr,
    input  logic                            s_axil_awvalid,
    input  logic                            s_axil_awready,
    input  logic            [         31:0] s_axil_wdata,
    input  logic            [          3:0] s_axil_wstrb,
    input  logic                            s_axil_wvalid,
    input  logic                            s_axil_wready,
    input  logic            [          1:0] s_axil_bresp,
    input  logic                            s_axil_bvalid,
    input  logic                            s_axil_bready,
    input  logic            [         15:0] s_axil_araddr,
    input  logic                            s_axil_arvalid,
    input  logic                            s_axil_arready,
    input  logic            [         31:0] s_axil_rdata,
    input  logic            [          1:0] s_axil_rresp,
    input  logic                            s_axil_rvalid,
    input  logic                            s_axil_rready,
    input  logic            [   N_BEAM-1:0] m_beam_tvalid,
    input  logic            [32*N_BEAM-1:0] m_beam_tdata,
    input  logic            [64*N_BEAM-1:0] m_beam_tuser,
    input  logic            [16*N_BEAM-1:0] m_beam_tid,
    input  logic                            irq,
    input  logic            [   N_BEAM-1:0] s_tx_tvalid,
    input  logic            [   N_BEAM-1:0] s_tx_tready,
    input  logic            [32*N_BEAM-1:0] s_tx_tdata,
    input  logic            [   N_ELEM-1:0] m_elem_tvalid,
    input  logic            [32*N_ELEM-1:0] m_elem_tdata,
    input  logic                            s_nav_tvalid,
    input  logic                            s_nav_tready,
    input  logic            [        159:0] s_nav_tdata,
    // State of the cycle just sampled, stable from one falling edge to the next
    output logic                            obs_started,
    output longint unsigned                 obs_cyc,
    output logic            [         63:0] obs_now,
    output int                              obs_epoch,
    output logic                            obs_rx_ok,
    output logic            [   N_ELEM-1:0] obs_elem_en,
    output logic            [ 4*N_ELEM-1:0] obs_skew,
    output logic            [32*N_ELEM-1:0] obs_dc,
    output logic            [18*N_ELEM-1:0] obs_gain_i,
    output logic            [18*N_ELEM-1:0] obs_gain_q,
    output logic                            obs_cnt_clr,
    output logic                            obs_map_push,
    output logic            [         63:0] obs_map_ts,
    output logic            [         31:0] obs_map_word,
    output logic                            obs_cancel,
    output logic            [         63:0] obs_cancel_now
);

  // Register offsets this logger follows
  localparam logic [15:0] ADDR_RESET = 16'h0014;
  localparam logic [15:0] ADDR_CMD = 16'h0018;
  localparam logic [15:0] ADDR_TS_LOAD_LO = 16'h0038;
  localparam logic [15:0] ADDR_TS_LOAD_HI = 16'h003C;
  localparam logic [15:0] ADDR_ELEM_EN = 16'h004C;
  localparam logic [15:0] ADDR_CMD_TS_LO = 16'h0050;
  localparam logic [15:0] ADDR_CMD_TS_HI = 16'h0054;
  localparam logic [15:0] ADDR_CMD_ARG0 = 16'h0058;
  localparam logic [15:0] ADDR_CMD_CTRL = 16'h0060;
  localparam logic [15:0] ADDR_CMD_PUSH = 16'h0064;
  localparam logic [15:0] ADDR_ELEM_BASE = 16'h0800;
  localparam int RST_LEN = 16;
  localparam int D_MIN = 20;
  localparam int D_LOAD = 17;
  localparam int A_LEAD = 16;
  localparam int JUDGE_TO_BVALID = 2;

  int fd_params = 0;
  int fd_in = 0;
  int fd_ev = 0;
  int fd_out = 0;

  // Transmit and navigation logs, opened when the bench asks before cycle 0
  bit log_tx = 0;
  int fd_tx = 0;
  int fd_elem = 0;
  int fd_nav = 0;

  // Cycle and time base
  bit seen_low = 0;
  bit started = 0;
  longint unsigned cyc = 0;
  longint unsigned cyc_next = 0;
  logic [63:0] now_cur = '0;
  logic [63:0] now_next = '0;
  logic [63:0] now_hist[4];
  logic prev_rst_n = 1'b1;
  logic prev_irq = 1'b0;

  // Timestamp load
  logic [63:0] ts_load = '0;
  bit load_armed = 0;
  bit load_pending = 0;
  longint unsigned load_cyc = 0;
  logic [63:0] load_value = '0;
  logic [63:0] load_frame_now = '0;
  bit load_cancel_pending = 0;

  // Receive reset windows
  int epoch = 0;
  longint unsigned rx_start = 0;

  // Static settings and command registers
  logic [N_ELEM-1:0] elem_en = '1;
  logic [3:0] skew[N_ELEM];
  logic [31:0] dc[N_ELEM];
  logic [17:0] gain_i[N_ELEM];
  logic [17:0] gain_q[N_ELEM];
  logic [31:0] cmd_ts_lo = '0;
  logic [31:0] cmd_ts_hi = '0;
  logic [31:0] cmd_arg0 = '0;
  logic [31:0] cmd_ctrl = '0;

  // Transfers in flight
  logic [15:0] aw_addr = '0;
  logic [31:0] w_data = '0;
  logic [3:0] w_strb = '0;
  logic [15:0] ar_addr = '0;
  logic prev_bvalid = 1'b0;
  logic prev_b_done = 1'b0;
  logic prev_rvalid = 1'b0;
  logic prev_r_done = 1'b0;
  logic aw_taken = 1'b0;
  logic w_taken = 1'b0;

  int write_count = 0;
  int read_count = 0;
  int out_count = 0;

  initial begin
    for (int e = 0; e < N_ELEM; e++) clear_element(e);
    for (int k = 0; k < 4; k++) now_hist[k] = '0;
    obs_started = 1'b0;
    obs_cyc = 0;
    obs_now = '0;
    obs_epoch = 0;
    obs_rx_ok = 1'b0;
    obs_elem_en = '1;
    obs_skew = '0;
    obs_dc = '0;
    obs_gain_i = '0;
    obs_gain_q = '0;
    obs_cnt_clr = 1'b0;
    obs_map_push = 1'b0;
    obs_map_ts = '0;
    obs_map_word = '0;
    obs_cancel = 1'b0;
    obs_cancel_now = '0;
  end

  function automatic void clear_element(int e);
    skew[e] = '0;
    dc[e] = '0;
    gain_i[e] = 18'h10000;
    gain_q[e] = '0;
  endfunction

  // Open the four log files in a folder
  function automatic void open_logs(string dir);
    fd_params = $fopen({dir, "/params.txt"}, "w");
    fd_in = $fopen({dir, "/in.txt"}, "w");
    fd_ev = $fopen({dir, "/ev.txt"}, "w");
    fd_out = $fopen({dir, "/out.txt"}, "w");
    if (fd_params == 0 || fd_in == 0 || fd_ev == 0 || fd_out == 0)
      $fatal(1, "log: cannot open the log files in %s", dir);
    if (log_tx) begin
      fd_tx   = $fopen({dir, "/tx.txt"}, "w");
      fd_elem = $fopen({dir, "/elem.txt"}, "w");
      fd_nav  = $fopen({dir, "/nav.txt"}, "w");
      if (fd_tx == 0 || fd_elem == 0 || fd_nav == 0)
        $fatal(1, "log: cannot open the transmit logs in %s", dir);
      $fdisplay(fd_params, "LOG_TX 1");
    end
  endfunction

  function automatic void param_line(string line);
    if (fd_params != 0) $fdisplay(fd_params, "%s", line);
  endfunction

  // Write the END line and close every file
  function automatic void close_logs();
    if (fd_ev != 0) $fdisplay(fd_ev, "%0h END", cyc - 1);
    if (fd_params != 0) $fclose(fd_params);
    if (fd_in != 0) $fclose(fd_in);
    if (fd_ev != 0) $fclose(fd_ev);
    if (fd_out != 0) $fclose(fd_out);
    if (fd_tx != 0) $fclose(fd_tx);
    if (fd_elem != 0) $fclose(fd_elem);
    if (fd_nav != 0) $fclose(fd_nav);
    fd_tx = 0;
    fd_elem = 0;
    fd_nav = 0;
    fd_params = 0;
    fd_in = 0;
    fd_ev = 0;
    fd_out = 0;
  endfunction

  // Merge a write into a register copy
  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result = old;
    for (int k = 0; k < 4; k++) if (strb[k]) result[8*k+:8] = data[8*k+:8];
    return result;
  endfunction

  // Follow the side effects of an accepted write
  function automatic void apply_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] merged;
    logic [63:0] ts;
    int e;
    int field;

    case (addr)
      ADDR_TS_LOAD_LO: ts_load[31:0] = merge(ts_load[31:0], data, strb);
      ADDR_TS_LOAD_HI: ts_load[63:32] = merge(ts_load[63:32], data, strb);
      ADDR_ELEM_EN: begin
        merged  = merge(32'(elem_en), data, strb);
        elem_en = merged[N_ELEM-1:0];
      end
      ADDR_CMD_TS_LO:  cmd_ts_lo = merge(cmd_ts_lo, data, strb);
      ADDR_CMD_TS_HI:  cmd_ts_hi = merge(cmd_ts_hi, data, strb);
      ADDR_CMD_ARG0:   cmd_arg0 = merge(cmd_arg0, data, strb);
      ADDR_CMD_CTRL:   cmd_ctrl = merge(cmd_ctrl, data, strb);
      ADDR_CMD: begin
        if (strb[0] && data[0]) load_armed = 1;
        if (strb[0] && data[1]) obs_cnt_clr = 1'b1;
      end
      ADDR_RESET: begin
        if (strb[0] && data[0] && cyc >= rx_start + RST_LEN) begin
          epoch++;
          rx_start = cyc;
        end
        // Keep the commands applied in the reset's first two cycles
        // The write takes effect when BVALID rises, which is the reset's first cycle c, and
        // commands with T - A at c or c + 1 still apply in full.
        if (strb[0] && data[2]) begin
          obs_cancel = 1'b1;
          obs_cancel_now = now_cur + 1;
        end
      end
      ADDR_CMD_PUSH: begin
        if (strb[0] && data[0] && cmd_ctrl[1:0] == 2'd2) begin
          if (cmd_ctrl[8]) ts = now_hist[JUDGE_TO_BVALID] + D_MIN;
          else ts = {cmd_ts_hi, cmd_ts_lo};
          obs_map_push = 1'b1;
          obs_map_ts   = ts;
          obs_map_word = cmd_arg0;
        end
      end
      default: begin
        if (addr >= ADDR_ELEM_BASE && addr < ADDR_ELEM_BASE + 16'(64 * N_ELEM)) begin
          e = (addr - ADDR_ELEM_BASE) / 64;
          field = (addr - ADDR_ELEM_BASE) % 64;
          case (field)
            'h00: dc[e] = merge(dc[e], data, strb);
            'h04: begin
              merged = merge(32'(gain_i[e]), data, strb);
              gain_i[e] = merged[17:0];
            end
            'h08: begin
              merged = merge(32'(gain_q[e]), data, strb);
              gain_q[e] = merged[17:0];
            end
            'h0C: begin
              merged  = merge(32'(skew[e]), data, strb);
              skew[e] = merged[3:0];
            end
            default: ;
          endcase
        end
      end
    endcase
  endfunction

  // Sample the cycle that is ending
  always @(negedge clk) begin
    logic  b_rise;
    logic  r_rise;
    string line;

    // Find cycle 0
    if (!started) begin
      if (!rst_n) seen_low = 1;
      else if (seen_low) begin
        started = 1;
        cyc = 0;
        now_cur = '0;
        epoch = 1;
        rx_start = 0;
      end
    end

    if (started) begin
      obs_cnt_clr  = 1'b0;
      obs_map_push = 1'b0;
      obs_cancel   = 1'b0;
      for (int k = 3; k > 0; k--) now_hist[k] = now_hist[k-1];
      now_hist[0] = now_cur;

      // Log the element inputs
      line = $sformatf("%0h %0h", cyc, s_elem_tvalid);
      for (int e = 0; e < N_ELEM; e++) line = {line, $sformatf(" %08h", s_elem_tdata[32*e+:32])};
      $fdisplay(fd_in, "%s", line);

      // Log the transmit inputs, element outputs and navigation transfers
      if (fd_tx != 0) begin
        line = $sformatf("%0h %0h %0h", cyc, s_tx_tready, s_tx_tvalid);
        for (int p = 0; p < N_BEAM; p++) line = {line, $sformatf(" %08h", s_tx_tdata[32*p+:32])};
        $fdisplay(fd_tx, "%s", line);
      end
      if (fd_elem != 0 && m_elem_tvalid !== '0) begin
        line = $sformatf("%0h %0h", cyc, m_elem_tvalid);
        for (int e = 0; e < N_ELEM; e++) line = {line, $sformatf(" %08h", m_elem_tdata[32*e+:32])};
        $fdisplay(fd_elem, "%s", line);
      end
      if (fd_nav != 0 && s_nav_tvalid === 1'b1 && s_nav_tready !== 1'b0)
        $fdisplay(fd_nav, "%0h %0h %040h", cyc, s_nav_tready, s_nav_tdata);

      // Follow the AXI handshakes
      if (s_axil_awvalid && s_axil_awready) begin
        aw_addr  = s_axil_awaddr;
        aw_taken = 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_data  = s_axil_wdata;
        w_strb  = s_axil_wstrb;
        w_taken = 1'b1;
      end

      // Log the cycle in which a write's address and data have both been taken
      if (!rst_n) begin
        aw_taken = 1'b0;
        w_taken  = 1'b0;
      end else if (aw_taken && w_taken) begin
        $fdisplay(fd_ev, "%0h A %04h", cyc, aw_addr);
        aw_taken = 1'b0;
        w_taken  = 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) ar_addr = s_axil_araddr;
      b_rise = s_axil_bvalid && (!prev_bvalid || prev_b_done);
      r_rise = s_axil_rvalid && (!prev_rvalid || prev_r_done);
      prev_bvalid = s_axil_bvalid;
      prev_b_done = s_axil_bvalid && s_axil_bready;
      prev_rvalid = s_axil_rvalid;
      prev_r_done = s_axil_rvalid && s_axil_rready;

      if (rst_n && b_rise) begin
        $fdisplay(fd_ev, "%0h W %04h %08h %0h %0h", cyc, aw_addr, w_data, w_strb, s_axil_bresp);
        write_count++;
        if (s_axil_bresp == 2'b00) apply_write(aw_addr, w_data, w_strb);
      end
      if (rst_n && r_rise) begin
        $fdisplay(fd_ev, "%0h R %04h %08h %0h", cyc, ar_addr, s_axil_rdata, s_axil_rresp);
        read_count++;
      end

      // Frame pulses and the armed timestamp load
      if (frame_sync) begin
        $fdisplay(fd_ev, "%0h F", cyc);
        if (rst_n && load_armed && !load_pending) begin
          load_pending = 1;
          load_cyc = cyc + D_LOAD;
          load_value = ts_load + D_LOAD;
          load_frame_now = now_cur;
        end
      end

      // The load cycle cancels what was queued and not applied before the frame pulse
      if (rst_n && load_cancel_pending && cyc == load_cyc) begin
        load_cancel_pending = 0;
        obs_cancel = 1'b1;
        obs_cancel_now = load_frame_now;
      end

      // Reset and interrupt edges
      if (rst_n !== prev_rst_n) $fdisplay(fd_ev, "%0h RSTN %0d", cyc, rst_n);
      if (irq !== prev_irq) $fdisplay(fd_ev, "%0h IRQ %0d", cyc, irq);
      prev_rst_n = rst_n;
      prev_irq   = irq;

      // Log the beam outputs
      for (int p = 0; p < N_BEAM; p++) begin
        if (m_beam_tvalid[p] !== 1'b0) begin
          $fdisplay(fd_out, "%0h %0h %016h %04h %08h", cyc, p, m_beam_tuser[64*p+:64],
                    m_beam_tid[16*p+:16], m_beam_tdata[32*p+:32]);
          out_count++;
        end
      end

      // Publish the state of this cycle
      obs_started = 1'b1;
      obs_cyc = cyc;
      obs_now = now_cur;
      obs_epoch = epoch;
      obs_rx_ok = rst_n && (cyc >= rx_start + RST_LEN);
      obs_elem_en = elem_en;
      for (int e = 0; e < N_ELEM; e++) begin
        obs_skew[4*e+:4] = skew[e];
        obs_dc[32*e+:32] = dc[e];
        obs_gain_i[18*e+:18] = gain_i[e];
        obs_gain_q[18*e+:18] = gain_q[e];
      end

      // Step the time base
      if (!rst_n) begin
        now_next = '0;
        load_armed = 0;
        load_pending = 0;
        load_cancel_pending = 0;
        ts_load = '0;
        elem_en = '1;
        cmd_ts_lo = '0;
        cmd_ts_hi = '0;
        cmd_arg0 = '0;
        cmd_ctrl = '0;
        for (int e = 0; e < N_ELEM; e++) clear_element(e);
      end else if (load_pending && cyc + 1 == load_cyc) begin
        now_next = load_value;
        load_pending = 0;
        load_armed = 0;
        load_cancel_pending = 1;
      end else begin
        now_next = now_cur + 1;
      end

      // Open a new receive epoch when rst_n rises
      if (!rst_n) begin
        epoch++;
        rx_start = cyc + 1;
      end

      cyc_next = cyc + 1;
      cyc = cyc_next;
      now_cur = now_next;
    end
  end

endmodule
