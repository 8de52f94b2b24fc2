// Landshut-BF top level

`include "lsbf_defs.vh"

module lsbf_top #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4,
    parameter N_TAP  = 3,
    parameter N_MAST = 64
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 frame_sync,
    input  wire [                   N_ELEM-1:0] s_elem_tvalid,
    input  wire [      `LSBF_CPLX_W*N_ELEM-1:0] s_elem_tdata,
    input  wire [                   N_BEAM-1:0] s_tx_tvalid,
    output wire [                   N_BEAM-1:0] s_tx_tready,
    input  wire [      `LSBF_CPLX_W*N_BEAM-1:0] s_tx_tdata,
    input  wire                                 s_nav_tvalid,
    output wire                                 s_nav_tready,
    input  wire [              `LSBF_NAV_W-1:0] s_nav_tdata,
    input  wire [             `LSBF_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                          2:0] s_axil_awprot,
    input  wire                                 s_axil_awvalid,
    output wire                                 s_axil_awready,
    input  wire [             `LSBF_DATA_W-1:0] s_axil_wdata,
    input  wire [                          3:0] s_axil_wstrb,
    input  wire                                 s_axil_wvalid,
    output wire                                 s_axil_wready,
    output wire [                          1:0] s_axil_bresp,
    output wire                                 s_axil_bvalid,
    input  wire                                 s_axil_bready,
    input  wire [             `LSBF_ADDR_W-1:0] s_axil_araddr,
    input  wire [                          2:0] s_axil_arprot,
    input  wire                                 s_axil_arvalid,
    output wire                                 s_axil_arready,
    output wire [             `LSBF_DATA_W-1:0] s_axil_rdata,
    output wire [                          1:0] s_axil_rresp,
    output wire                                 s_axil_rvalid,
    input  wire                                 s_axil_rready,
    output wire [                   N_BEAM-1:0] m_beam_tvalid,
    output wire [      `LSBF_CPLX_W*N_BEAM-1:0] m_beam_tdata,
    output wire [        `LSBF_TS_W*N_BEAM-1:0] m_beam_tuser,
    output wire [       `LSBF_TID_W*N_BEAM-1:0] m_beam_tid,
    output wire [                   N_ELEM-1:0] m_elem_tvalid,
    output wire [      `LSBF_CPLX_W*N_ELEM-1:0] m_elem_tdata,
    output wire                                 irq
);

  // Drive every output idle until the units are connected
  assign s_tx_tready    = {N_BEAM{1'b0}};
  assign s_nav_tready   = 1'b0;
  assign s_axil_awready = 1'b0;
  assign s_axil_wready  = 1'b0;
  assign s_axil_bresp   = 2'b00;
  assign s_axil_bvalid  = 1'b0;
  assign s_axil_arready = 1'b0;
  assign s_axil_rdata   = 32'd0;
  assign s_axil_rresp   = 2'b00;
  assign s_axil_rvalid  = 1'b0;
  assign m_beam_tvalid  = {N_BEAM{1'b0}};
  assign m_beam_tdata   = {`LSBF_CPLX_W * N_BEAM{1'b0}};
  assign m_beam_tuser   = {`LSBF_TS_W * N_BEAM{1'b0}};
  assign m_beam_tid     = {`LSBF_TID_W * N_BEAM{1'b0}};
  assign m_elem_tvalid  = {N_ELEM{1'b0}};
  assign m_elem_tdata   = {`LSBF_CPLX_W * N_ELEM{1'b0}};
  assign irq            = 1'b0;

endmodule
