// Landshut-BF testbench top

module tb_lsbf #(
    parameter int N_ELEM = 16,
    parameter int N_BEAM = 4,
    parameter int N_TAP  = 3,
    parameter int N_MAST = 64
);

  // Constants of the interface specification
  localparam int L_RX = 28;
  localparam int A_LEAD = 16;
  localparam int D_MIN = 20;
  localparam int D_LOAD = 17;
  localparam int RST_LEN = 16;
  localparam int GUARD_LEN = 64;
  localparam int SKEW_MAX = 8;
  localparam int DRAIN_CYCLES = 128;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Global registers
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_VERSION = 16'h0004;
  localparam logic [15:0] ADDR_CAP0 = 16'h0008;
  localparam logic [15:0] ADDR_CAP1 = 16'h000C;
  localparam logic [15:0] ADDR_CTRL = 16'h0010;
  localparam logic [15:0] ADDR_RESET = 16'h0014;
  localparam logic [15:0] ADDR_CMD = 16'h0018;
  localparam logic [15:0] ADDR_INT_STAT = 16'h0020;
  localparam logic [15:0] ADDR_INT_STAT_EN = 16'h0024;
  localparam logic [15:0] ADDR_INT_SIG_EN = 16'h0028;
  localparam logic [15:0] ADDR_INT_FORCE = 16'h002C;
  localparam logic [15:0] ADDR_TS_NOW_LO = 16'h0030;
  localparam logic [15:0] ADDR_TS_NOW_HI = 16'h0034;
  localparam logic [15:0] ADDR_TS_LOAD_LO = 16'h0038;
  localparam logic [15:0] ADDR_TS_LOAD_HI = 16'h003C;
  localparam logic [15:0] ADDR_FRAME_LEN = 16'h0040;
  localparam logic [15:0] ADDR_FRAME_NEXT_LO = 16'h0044;
  localparam logic [15:0] ADDR_FRAME_NEXT_HI = 16'h0048;
  localparam logic [15:0] ADDR_ELEM_EN = 16'h004C;
  localparam logic [15:0] ADDR_CMD_TS_LO = 16'h0050;
  localparam logic [15:0] ADDR_CMD_TS_HI = 16'h0054;
  localparam logic [15:0] ADDR_CMD_ARG0 = 16'h0058;
  localparam logic [15:0] ADDR_CMD_ARG1 = 16'h005C;
  localparam logic [15:0] ADDR_CMD_CTRL = 16'h0060;
  localparam logic [15:0] ADDR_CMD_PUSH = 16'h0064;
  localparam logic [15:0] ADDR_SEQ_STATUS = 16'h0068;
  localparam logic [15:0] ADDR_LATE_TS_LO = 16'h006C;
  localparam logic [15:0] ADDR_LATE_TS_HI = 16'h0070;
  localparam logic [15:0] ADDR_LATE_CMD = 16'h0074;
  localparam logic [15:0] ADDR_LAST_INS_NOW_LO = 16'h0078;
  localparam logic [15:0] ADDR_LAST_INS_NOW_HI = 16'h007C;
  localparam logic [15:0] ADDR_LAST_INS_T_LO = 16'h0080;
  localparam logic [15:0] ADDR_LAST_INS_T_HI = 16'h0084;
  localparam logic [15:0] ADDR_CANCEL_CNT = 16'h0088;
  localparam logic [15:0] ADDR_SHADOW_CTRL = 16'h008C;
  localparam logic [15:0] ADDR_SHADOW_STATE = 16'h0090;
  localparam logic [15:0] ADDR_BEAM_MAP = 16'h0094;

  // Per-beam registers, offsets from 0x100 + 0x40 b
  localparam logic [15:0] ADDR_BEAM_BASE = 16'h0100;
  localparam logic [15:0] OFS_NCO_FREQ = 16'h00;
  localparam logic [15:0] OFS_NCO_RATE = 16'h04;
  localparam logic [15:0] OFS_NCO_PHASE = 16'h08;
  localparam logic [15:0] OFS_BEAM_CFG = 16'h0C;
  localparam logic [15:0] OFS_SHIFT0 = 16'h10;
  localparam logic [15:0] OFS_SHIFT1 = 16'h14;
  localparam logic [15:0] OFS_OUT_SAT_CNT = 16'h18;

  // Per-element registers, offsets from 0x800 + 0x40 e
  localparam logic [15:0] ADDR_ELEM_BASE = 16'h0800;
  localparam logic [15:0] OFS_DC = 16'h00;
  localparam logic [15:0] OFS_GAIN_I = 16'h04;
  localparam logic [15:0] OFS_GAIN_Q = 16'h08;
  localparam logic [15:0] OFS_SKEW = 16'h0C;
  localparam logic [15:0] OFS_FS_CNT = 16'h10;
  localparam logic [15:0] OFS_SAT_CNT = 16'h14;
  localparam logic [15:0] OFS_MISS_CNT = 16'h18;
  localparam logic [15:0] OFS_TX_CAL_I = 16'h1C;
  localparam logic [15:0] OFS_TX_CAL_Q = 16'h20;

  // Coefficient banks
  localparam logic [15:0] ADDR_COEF_BASE = 16'h4000;

  // Command kinds and interrupt bits
  localparam int KIND_SWAP = 0;
  localparam int KIND_NCO = 1;
  localparam int KIND_MAP = 2;
  localparam int IRQ_LATE = 0;
  localparam int IRQ_QFULL = 1;
  localparam int IRQ_CANCEL = 2;
  localparam int IRQ_SWAP_REFUSED = 3;
  localparam int IRQ_CMD_INVALID = 4;
  localparam int IRQ_TS_LOADED = 5;
  localparam int IRQ_RX_SAT = 6;
  localparam int IRQ_SWAP_DONE = 20;

  // Clock, reset and frame pulse
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic frame_sync = 1'b0;

  always #5 clk = ~clk;

  // Block ports
  logic [N_ELEM-1:0] s_elem_tvalid;
  logic [32*N_ELEM-1:0] s_elem_tdata;
  logic [N_BEAM-1:0] s_tx_tvalid;
  logic [N_BEAM-1:0] s_tx_tready;
  logic [32*N_BEAM-1:0] s_tx_tdata;
  logic s_nav_tvalid;
  logic s_nav_tready;
  logic [159:0] s_nav_tdata;
  logic [15:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [15:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [N_BEAM-1:0] m_beam_tvalid;
  logic [32*N_BEAM-1:0] m_beam_tdata;
  logic [64*N_BEAM-1:0] m_beam_tuser;
  logic [16*N_BEAM-1:0] m_beam_tid;
  logic [N_ELEM-1:0] m_elem_tvalid;
  logic [32*N_ELEM-1:0] m_elem_tdata;
  logic irq;

  // Logger view of each cycle
  logic obs_started;
  longint unsigned obs_cyc;
  logic [63:0] obs_now;
  int obs_epoch;
  logic obs_rx_ok;
  logic [N_ELEM-1:0] obs_elem_en;
  logic [4*N_ELEM-1:0] obs_skew;
  logic [32*N_ELEM-1:0] obs_dc;
  logic [18*N_ELEM-1:0] obs_gain_i;
  logic [18*N_ELEM-1:0] obs_gain_q;
  logic obs_cnt_clr;
  logic obs_map_push;
  logic [63:0] obs_map_ts;
  logic [31:0] obs_map_word;
  logic obs_cancel;
  logic [63:0] obs_cancel_now;

  // Test controls
  int axil_order = 0;
  logic axil_ready_random = 1'b0;
  int b_last_cyc = -1;
  int r_last_cyc = -1;
  string test_name = "";
  string log_dir = "";
  int unsigned seed = 0;
  longint unsigned max_cycles = 400000;

  lsbf_top #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP),
      .N_MAST(N_MAST)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_sync    (frame_sync),
      .s_elem_tvalid (s_elem_tvalid),
      .s_elem_tdata  (s_elem_tdata),
      .s_tx_tvalid   (s_tx_tvalid),
      .s_tx_tready   (s_tx_tready),
      .s_tx_tdata    (s_tx_tdata),
      .s_nav_tvalid  (s_nav_tvalid),
      .s_nav_tready  (s_nav_tready),
      .s_nav_tdata   (s_nav_tdata),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_beam_tvalid (m_beam_tvalid),
      .m_beam_tdata  (m_beam_tdata),
      .m_beam_tuser  (m_beam_tuser),
      .m_beam_tid    (m_beam_tid),
      .m_elem_tvalid (m_elem_tvalid),
      .m_elem_tdata  (m_elem_tdata),
      .irq           (irq)
  );

  lsbf_axil_master u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .cyc           (obs_cyc),
      .order         (axil_order),
      .ready_random  (axil_ready_random),
      .m_axil_awaddr (s_axil_awaddr),
      .m_axil_awprot (s_axil_awprot),
      .m_axil_awvalid(s_axil_awvalid),
      .m_axil_awready(s_axil_awready),
      .m_axil_wdata  (s_axil_wdata),
      .m_axil_wstrb  (s_axil_wstrb),
      .m_axil_wvalid (s_axil_wvalid),
      .m_axil_wready (s_axil_wready),
      .m_axil_bresp  (s_axil_bresp),
      .m_axil_bvalid (s_axil_bvalid),
      .m_axil_bready (s_axil_bready),
      .m_axil_araddr (s_axil_araddr),
      .m_axil_arprot (s_axil_arprot),
      .m_axil_arvalid(s_axil_arvalid),
      .m_axil_arready(s_axil_arready),
      .m_axil_rdata  (s_axil_rdata),
      .m_axil_rresp  (s_axil_rresp),
      .m_axil_rvalid (s_axil_rvalid),
      .m_axil_rready (s_axil_rready)
  );

  lsbf_array_model #(
      .N_ELEM(N_ELEM)
  ) u_array (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_elem_tvalid(s_elem_tvalid),
      .s_elem_tdata (s_elem_tdata)
  );

  lsbf_modem_source #(
      .N_BEAM(N_BEAM)
  ) u_modem (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_tx_tvalid(s_tx_tvalid),
      .s_tx_tready(s_tx_tready),
      .s_tx_tdata (s_tx_tdata)
  );

  lsbf_nav_driver u_nav (
      .clk         (clk),
      .rst_n       (rst_n),
      .cyc         (obs_cyc),
      .s_nav_tvalid(s_nav_tvalid),
      .s_nav_tready(s_nav_tready),
      .s_nav_tdata (s_nav_tdata)
  );

  lsbf_tb_log #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM)
  ) u_log (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_sync    (frame_sync),
      .s_elem_tvalid (s_elem_tvalid),
      .s_elem_tdata  (s_elem_tdata),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_beam_tvalid (m_beam_tvalid),
      .m_beam_tdata  (m_beam_tdata),
      .m_beam_tuser  (m_beam_tuser),
      .m_beam_tid    (m_beam_tid),
      .irq           (irq),
      .s_tx_tvalid   (s_tx_tvalid),
      .s_tx_tready   (s_tx_tready),
      .s_tx_tdata    (s_tx_tdata),
      .m_elem_tvalid (m_elem_tvalid),
      .m_elem_tdata  (m_elem_tdata),
      .s_nav_tvalid  (s_nav_tvalid),
      .s_nav_tready  (s_nav_tready),
      .s_nav_tdata   (s_nav_tdata),
      .obs_started   (obs_started),
      .obs_cyc       (obs_cyc),
      .obs_now       (obs_now),
      .obs_epoch     (obs_epoch),
      .obs_rx_ok     (obs_rx_ok),
      .obs_elem_en   (obs_elem_en),
      .obs_skew      (obs_skew),
      .obs_dc        (obs_dc),
      .obs_gain_i    (obs_gain_i),
      .obs_gain_q    (obs_gain_q),
      .obs_cnt_clr   (obs_cnt_clr),
      .obs_map_push  (obs_map_push),
      .obs_map_ts    (obs_map_ts),
      .obs_map_word  (obs_map_word),
      .obs_cancel    (obs_cancel),
      .obs_cancel_now(obs_cancel_now)
  );

  lsbf_beam_sink #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .L_RX  (L_RX)
  ) u_sink (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_elem_tvalid (s_elem_tvalid),
      .s_elem_tdata  (s_elem_tdata),
      .m_beam_tvalid (m_beam_tvalid),
      .m_beam_tdata  (m_beam_tdata),
      .m_beam_tuser  (m_beam_tuser),
      .m_beam_tid    (m_beam_tid),
      .obs_started   (obs_started),
      .obs_cyc       (obs_cyc),
      .obs_now       (obs_now),
      .obs_epoch     (obs_epoch),
      .obs_rx_ok     (obs_rx_ok),
      .obs_elem_en   (obs_elem_en),
      .obs_skew      (obs_skew),
      .obs_dc        (obs_dc),
      .obs_gain_i    (obs_gain_i),
      .obs_gain_q    (obs_gain_q),
      .obs_cnt_clr   (obs_cnt_clr),
      .obs_map_push  (obs_map_push),
      .obs_map_ts    (obs_map_ts),
      .obs_map_word  (obs_map_word),
      .obs_cancel    (obs_cancel),
      .obs_cancel_now(obs_cancel_now)
  );

  // Bench calls are made on rising clock edges. The logger has by then sampled the cycle
  // that ended, so its counters name the cycle that is starting.

  // Cycle and time base
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic longint unsigned cyc_now();
    return u_log.cyc;
  endfunction

  function automatic longint unsigned ts_now_model();
    return u_log.now_cur;
  endfunction

  // Frame pulse, high in the current cycle
  task automatic pulse_frame_sync();
    frame_sync <= 1'b1;
    @(posedge clk);
    frame_sync <= 1'b0;
  endtask

  // Hold rst_n low from the current cycle on
  task automatic drive_rst_n(input int low_cycles);
    $display("[%0d] bench: rst_n low for %0d cycles", cyc_now(), low_cycles);
    rst_n <= 1'b0;
    repeat (low_cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // AXI4-Lite access
  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    longint bvalid_cyc;
    u_axil.write(addr, data, strb, resp, bvalid_cyc);
    b_last_cyc = int'(bvalid_cyc);
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    longint rvalid_cyc;
    u_axil.read(addr, data, resp, rvalid_cyc);
    r_last_cyc = int'(rvalid_cyc);
  endtask

  // Start a write and a read in the same cycle
  task automatic axil_write_read_same_cycle(input logic [15:0] waddr, input logic [31:0] wdata,
                                            input logic [3:0] wstrb, output logic [1:0] wresp,
                                            input logic [15:0] raddr, output logic [31:0] rdata,
                                            output logic [1:0] rresp);
    fork
      axil_write(waddr, wdata, wstrb, wresp);
      axil_read(raddr, rdata, rresp);
    join
  endtask

  // Register access that expects a given response
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [1:0] expect_resp = RESP_OKAY);
    logic [1:0] resp;
    axil_write(addr, data, 4'hF, resp);
    if (resp !== expect_resp)
      $error(
          "[%0d] write %04h = %08h: response %0d, expected %0d",
          b_last_cyc,
          addr,
          data,
          resp,
          expect_resp
      );
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                          input logic [1:0] expect_resp = RESP_OKAY);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    if (resp !== expect_resp)
      $error("[%0d] read %04h: response %0d, expected %0d", r_last_cyc, addr, resp, expect_resp);
  endtask

  // Read a register and compare the bits under a mask
  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] value,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (value & mask))
      $error(
          "[%0d] read %04h = %08h, expected %08h under mask %08h",
          r_last_cyc,
          addr,
          data,
          value,
          mask
      );
  endtask

  // Register addresses
  function automatic logic [15:0] beam_addr(int beam, logic [15:0] offset);
    return ADDR_BEAM_BASE + 16'(64 * beam) + offset;
  endfunction

  function automatic logic [15:0] elem_addr(int elem, logic [15:0] offset);
    return ADDR_ELEM_BASE + 16'(64 * elem) + offset;
  endfunction

  // In-phase word of a coefficient, the quadrature word follows at +4
  function automatic logic [15:0] coef_addr(int bank, int beam, int elem, int tap);
    return ADDR_COEF_BASE + 16'(8192 * bank + 2048 * beam + 64 * elem + 8 * tap);
  endfunction

  // Push a timed or immediate command, return the response
  task automatic push_command(input int kind, input int beam, input bit immediate,
                              input logic [63:0] ts, input logic [31:0] arg0,
                              input logic [31:0] arg1, output logic [1:0] resp);
    reg_write(ADDR_CMD_TS_LO, ts[31:0]);
    reg_write(ADDR_CMD_TS_HI, ts[63:32]);
    reg_write(ADDR_CMD_ARG0, arg0);
    reg_write(ADDR_CMD_ARG1, arg1);
    reg_write(ADDR_CMD_CTRL, {23'd0, immediate, 2'd0, 2'(beam), 2'd0, 2'(kind)});
    axil_write(ADDR_CMD_PUSH, 32'd1, 4'hF, resp);
  endtask

  // Element sources
  task automatic elem_random(input int valid_percent);
    u_array.set_random(valid_percent);
  endtask

  task automatic elem_idle();
    u_array.set_idle();
  endtask

  task automatic elem_const(input logic [31:0] sample);
    u_array.set_const(sample);
  endtask

  // Drive the given valid mask and samples from the next cycle on
  task automatic elem_manual(input logic [N_ELEM-1:0] valid, input logic [32*N_ELEM-1:0] data);
    u_array.set_manual(valid, data);
  endtask

  task automatic elem_plane_clear();
    u_array.plane_clear();
  endtask

  // Add a plane wave: angle from broadside, power over the reference, delay, Doppler shift
  task automatic elem_plane_source(input real angle_deg, input real power_db, input real delay_s,
                                   input real doppler_hz);
    u_array.plane_add(angle_deg, power_db, delay_s, doppler_hz);
  endtask

  // Start the plane waves added so far at a reference level, element SNR and tone count
  task automatic elem_plane_waves(input real reference_dbfs, input real snr_db, input int tones);
    u_array.plane_start(reference_dbfs, snr_db, tones);
  endtask

  task automatic elem_valid_percent(input int percent);
    u_array.set_valid_percent(percent);
  endtask

  // Drop valids of one element at random, or kill it (1 zero data, 2 never valid)
  task automatic elem_fault(input int elem, input int drop_percent, input int dead);
    u_array.set_drop(elem, drop_percent);
    u_array.set_dead(elem, dead);
  endtask

  // Directional source from (u, v) at its own carrier, optionally the desired one
  task automatic elem_wave_source(input real u, input real v, input real power_db,
                                  input real delay_s, input real doppler_hz, input real carrier_hz,
                                  input bit desired);
    u_array.wave_add(u, v, power_db, delay_s, doppler_hz, carrier_hz, desired);
  endtask

  // Element position in reference wavelengths, as the POS registers hold it
  task automatic elem_position(input int elem, input real x_wl, input real y_wl);
    u_array.set_position(elem, x_wl, y_wl);
  endtask

  // Training sequence of a mast, random QPSK of the given rms
  task automatic mast_sequence(input int mast, input int length, input real rms);
    u_array.mast_sequence(mast, length, rms);
  endtask

  function automatic logic [31:0] mast_train_word(input int mast, input int k);
    return u_array.mast_word(mast, k);
  endfunction

  // Mast at a fixed direction, power over the reference, delay, Doppler, carrier, frame offset
  task automatic mast_static(input int mast, input real u, input real v, input real power_db,
                             input real delay_s, input real doppler_hz, input real carrier_hz,
                             input int offset);
    u_array.mast_static(mast, u, v, power_db, delay_s, doppler_hz, carrier_hz, offset);
  endtask

  // Mast pass: train at x0 in bench cycle cycle0 with velocity and acceleration along x,
  // mast at along-track position, lateral offset and height, all in metres
  task automatic mast_pass(input int mast, input longint cycle0, input real x0_m,
                           input real vel_mps, input real acc_mps2, input real along_m,
                           input real lateral_m, input real height_m, input real carrier_hz,
                           input real power_db, input int offset);
    u_array.mast_pass(mast, cycle0, x0_m, vel_mps, acc_mps2, along_m, lateral_m, height_m,
                      carrier_hz, power_db, offset);
  endtask

  task automatic mast_off(input int mast);
    u_array.mast_off(mast);
  endtask

  // Frame boundaries of the training sequences in bench cycles, and their spacing
  task automatic mast_frames(input longint first_cycle, input longint frame_len,
                             input longint spacing);
    u_array.set_frames(first_cycle, frame_len, spacing);
  endtask

  // True geometry of a mast in the cycle now starting
  task automatic mast_truth(input int mast, output real u, output real v, output real delay_s,
                            output real doppler_hz, output real range_m);
    u = u_array.mast_now_u[mast];
    v = u_array.mast_now_v[mast];
    delay_s = u_array.mast_now_delay_s[mast];
    doppler_hz = u_array.mast_now_doppler_hz[mast];
    range_m = u_array.mast_now_range_m[mast];
  endtask

  function automatic bit elem_any_valid_in_flight();
    return u_array.recent_valid(L_RX + SKEW_MAX + 4);
  endfunction

  // Beam sink
  task automatic expect_outputs_per_valid(input bit on);
    u_sink.set_check(on);
  endtask

  function automatic void measure(string line);
    u_log.param_line({"MEASURE ", line});
  endfunction

  // Cycle watchdog
  always @(posedge clk) begin
    if (u_log.cyc > max_cycles) $fatal(1, "bench: watchdog, %0d cycles passed", max_cycles);
  end

  `include "tests/rx_tests.svh"
  `include "tests/ctl_tests.svh"
  `include "tests/adapt_tests.svh"
  `include "tests/tx_tests.svh"
  `include "tests/nav_tests.svh"
  `include "tests/cov_tests.svh"
  `include "tests/bnd_tests.svh"

  // Run the test named by +TEST
  initial begin
    bit found;

    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "bench: no +TEST=name given");
    if (!$value$plusargs("LOGDIR=%s", log_dir)) log_dir = {"build/bench/", test_name};
    if (!$value$plusargs("SEED=%d", seed)) seed = $get_initial_random_seed();
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));

    void'($system({"mkdir -p ", log_dir}));

    // Log the transmit and navigation ports, so every test checks them
    u_log.log_tx = 1;
    u_log.open_logs(log_dir);
    u_log.param_line($sformatf("N_ELEM %0d", N_ELEM));
    u_log.param_line($sformatf("N_BEAM %0d", N_BEAM));
    u_log.param_line($sformatf("N_TAP %0d", N_TAP));
    u_log.param_line($sformatf("N_MAST %0d", N_MAST));
    u_log.param_line($sformatf("SEED %0d", seed));
    u_log.param_line($sformatf("TEST %s", test_name));
    $display("bench: test %s, seed %0d, N_ELEM %0d N_BEAM %0d N_TAP %0d N_MAST %0d, logs in %s",
             test_name, seed, N_ELEM, N_BEAM, N_TAP, N_MAST, log_dir);

    // Initial reset
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    found = 0;
    run_rx_test(test_name, found);
    if (!found) run_ctl_test(test_name, found);
    if (!found) run_adapt_test(test_name, found);
    if (!found) run_tx_test(test_name, found);
    if (!found) run_nav_test(test_name, found);
    if (!found) run_cov_test(test_name, found);
    if (!found) run_bnd_test(test_name, found);
    if (!found) $fatal(1, "bench: unknown test %s", test_name);

    // Let the pipeline drain
    $display("[%0d] bench: test body done, draining", cyc_now());
    u_array.set_idle();
    u_modem.set_enable(0);
    repeat (DRAIN_CYCLES) @(posedge clk);
    u_log.close_logs();
    u_sink.report();
    $display("bench: %s finished at cycle %0d", test_name, cyc_now());
    $finish;
  end

endmodule
