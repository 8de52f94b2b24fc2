// Landshut-BF reset from unknown state

`include "lsbf_defs.vh"

module tb_lsbf_reset_x #(
    parameter int N_ELEM = 4,
    parameter int N_BEAM = 1,
    parameter int N_TAP  = 1,
    parameter int N_MAST = 16
);

  localparam int CPLX_W = `LSBF_CPLX_W;
  localparam int NAV_W = `LSBF_NAV_W;
  localparam int TS_W = `LSBF_TS_W;
  localparam int TID_W = `LSBF_TID_W;
  localparam int RESET_CYCLES = 8;
  localparam int WATCH_CYCLES = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire [N_BEAM-1:0] s_tx_tready;
  wire s_nav_tready;
  wire s_axil_awready;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire [`LSBF_DATA_W-1:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  wire [N_BEAM-1:0] m_beam_tvalid;
  wire [CPLX_W*N_BEAM-1:0] m_beam_tdata;
  wire [TS_W*N_BEAM-1:0] m_beam_tuser;
  wire [TID_W*N_BEAM-1:0] m_beam_tid;
  wire [N_ELEM-1:0] m_elem_tvalid;
  wire [CPLX_W*N_ELEM-1:0] m_elem_tdata;
  wire irq;

  always #1.25 clk = ~clk;

  // Idle inputs: no transfer offered, every response taken
  lsbf_top #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP),
      .N_MAST(N_MAST)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_sync    (1'b0),
      .s_elem_tvalid ({N_ELEM{1'b0}}),
      .s_elem_tdata  ({(CPLX_W * N_ELEM) {1'b0}}),
      .s_tx_tvalid   ({N_BEAM{1'b0}}),
      .s_tx_tready   (s_tx_tready),
      .s_tx_tdata    ({(CPLX_W * N_BEAM) {1'b0}}),
      .s_nav_tvalid  (1'b0),
      .s_nav_tready  (s_nav_tready),
      .s_nav_tdata   ({NAV_W{1'b0}}),
      .s_axil_awaddr ({`LSBF_ADDR_W{1'b0}}),
      .s_axil_awprot (3'b000),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  ({`LSBF_DATA_W{1'b0}}),
      .s_axil_wstrb  (4'h0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_araddr ({`LSBF_ADDR_W{1'b0}}),
      .s_axil_arprot (3'b000),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .m_beam_tvalid (m_beam_tvalid),
      .m_beam_tdata  (m_beam_tdata),
      .m_beam_tuser  (m_beam_tuser),
      .m_beam_tid    (m_beam_tid),
      .m_elem_tvalid (m_elem_tvalid),
      .m_elem_tdata  (m_elem_tdata),
      .irq           (irq)
  );

  // Collect the control outputs that must be known once reset ends
  wire [2*N_BEAM+N_ELEM+6:0] controls = {
    s_tx_tready,
    m_beam_tvalid,
    m_elem_tvalid,
    s_nav_tready,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq
  };

  int unknown_cycles = 0;

  initial begin
    $display("reset_x: N_ELEM %0d N_BEAM %0d N_TAP %0d N_MAST %0d, rst_n low for %0d cycles",
             N_ELEM, N_BEAM, N_TAP, N_MAST, RESET_CYCLES);

    // Hold reset from the unknown start state
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // Check every control output in each cycle after reset
    repeat (WATCH_CYCLES) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        unknown_cycles++;
        $display("reset_x: unknown control outputs %b at %0t", controls, $time);
      end
    end
    if (unknown_cycles != 0) begin
      $error("reset_x: FAILED, control outputs unknown in %0d of %0d cycles after reset",
             unknown_cycles, WATCH_CYCLES);
    end else begin
      $display("reset_x: passed, every control output known in the %0d cycles after reset",
               WATCH_CYCLES);
    end
    $finish;
  end

endmodule
