// Transmit path checkers

`include "lsbf_defs.vh"

module lsbf_spreader_sva #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           tx_rst,
    input logic                           tx_en,
    input logic [             N_BEAM-1:0] s_tx_tvalid,
    input logic [             N_BEAM-1:0] s_tx_tready,
    input logic [             N_ELEM-1:0] m_elem_tvalid,
    input logic [`LSBF_CPLX_W*N_ELEM-1:0] m_elem_tdata,
    input logic                           ev_tx_underflow
);

  localparam int LAT = `LSBF_LAT_TX;
  localparam int CLEAR_MAX = LAT + 1;

  // Check the stage positions against the structure they describe
  initial begin
    assert (LAT <= 48)
    else $error("transmit latency %0d over the limit of 48", LAT);
    assert (`LSBF_POS_TX_ROT + `LSBF_TX_ROT_LAG == `LSBF_POS_ROT)
    else $error("rotation lag does not match the receive sin and cos position");
    assert (`LSBF_POS_TX_GAIN == `LSBF_POS_TX_COEF + 5)
    else $error("gain position is not five stages after the coefficients");
    assert (`LSBF_TXG_MANT_W == 8)
    else $error("the gain compressor is built for an 8-bit mantissa");
  end

  // Count cycles since the last reset or transmit reset
  int unsigned clear_age;

  always_ff @(posedge clk) begin
    if (!rst_n || tx_rst) clear_age <= 0;
    else if (clear_age < CLEAR_MAX) clear_age <= clear_age + 1;
  end

  // Check the ready rule on every port
  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) s_tx_tready == {N_BEAM{tx_en && !tx_rst}})
  else $error("s_tx_tready %b breaks the enable and reset rule", s_tx_tready);

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_tx_tready, m_elem_tvalid, ev_tx_underflow}
  ))
  else $error("transmit handshake or event unknown after reset");

  // Check that valid follows ready by the latency and drops with a reset
  a_valid_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_age >= LAT |-> m_elem_tvalid[0] == $past(
      s_tx_tready[0], LAT
  ))
  else $error("m_elem_tvalid does not follow s_tx_tready by %0d cycles", LAT);

  a_valid_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) clear_age < LAT |-> !m_elem_tvalid[0])
  else $error("m_elem_tvalid set within %0d cycles of a transmit reset", LAT);

  a_valid_together :
  assert property (@(posedge clk) disable iff (!rst_n) m_elem_tvalid == {N_ELEM{m_elem_tvalid[0]}})
  else $error("element ports disagree on valid: %b", m_elem_tvalid);

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_elem_tvalid[0] |-> !$isunknown(
      m_elem_tdata
  ))
  else $error("m_elem_tdata unknown while valid");

  // Keep the reset history for the disable conditions. Only the first cycle of a reset is
  // left out of a check, because its registers still hold their values from before it, while
  // the later ones hold reset values and are checked into the first cycle after the reset.
  logic [2:1] rst_n_past;

  always_ff @(posedge clk) begin
    rst_n_past <= {rst_n_past[1], rst_n};
  end

  // Check that an underflow needs a cycle that took samples with a gap
  a_underflow_cause :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) ev_tx_underflow |-> $past(
      s_tx_tready[0]
  ) && !$past(
      &s_tx_tvalid
  ))
  else $error("underflow without a missing sample in the previous cycle");

endmodule

bind lsbf_spreader lsbf_spreader_sva #(
    .N_ELEM(N_ELEM),
    .N_BEAM(N_BEAM)
) u_spreader_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .tx_rst         (tx_rst),
    .tx_en          (tx_en),
    .s_tx_tvalid    (s_tx_tvalid),
    .s_tx_tready    (s_tx_tready),
    .m_elem_tvalid  (m_elem_tvalid),
    .m_elem_tdata   (m_elem_tdata),
    .ev_tx_underflow(ev_tx_underflow)
);
