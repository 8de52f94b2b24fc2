// Landshut-BF transmit beam source

module lsbf_modem_source #(
    parameter int N_BEAM = 4
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic [   N_BEAM-1:0] s_tx_tvalid,
    input  logic [   N_BEAM-1:0] s_tx_tready,
    output logic [32*N_BEAM-1:0] s_tx_tdata
);

  // Random samples on every port while enabled, idle otherwise
  bit enabled = 0;
  longint unsigned accepted[N_BEAM];

  initial begin
    s_tx_tvalid = '0;
    s_tx_tdata  = '0;
    for (int p = 0; p < N_BEAM; p++) accepted[p] = 0;
  end

  function automatic void set_enable(bit on);
    enabled = on;
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < N_BEAM; p++) begin
      if (s_tx_tvalid[p] && s_tx_tready[p] === 1'b1) accepted[p]++;

      // Hold a sample until it is taken
      if (!enabled) begin
        s_tx_tvalid[p] <= 1'b0;
        s_tx_tdata[32*p+:32] <= '0;
      end else if (!s_tx_tvalid[p] || s_tx_tready[p] === 1'b1) begin
        s_tx_tvalid[p] <= 1'b1;
        s_tx_tdata[32*p+:32] <= $urandom;
      end
    end
  end

endmodule
