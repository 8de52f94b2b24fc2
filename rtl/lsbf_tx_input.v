// Transmit input and inverse beam map

`include "lsbf_defs.vh"

module lsbf_tx_input #(
    parameter N_BEAM = 4
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           tx_rst,
    input  wire                           tx_en,
    input  wire [             N_BEAM-1:0] s_tx_tvalid,
    output wire [             N_BEAM-1:0] s_tx_tready,
    input  wire [`LSBF_CPLX_W*N_BEAM-1:0] s_tx_tdata,
    input  wire [        `LSBF_MAP_W-1:0] beam_map,
    output wire                           taken,
    output wire [`LSBF_CPLX_W*N_BEAM-1:0] v_data,
    output wire                           ev_tx_underflow
);

  localparam CPLX_W = `LSBF_CPLX_W;
  localparam SEL_W = 2;
  localparam SLOTS = 1 << SEL_W;
  localparam PORT_W = SEL_W + 1;
  localparam FIELDS_W = PORT_W * N_BEAM;
  localparam CHECK_DELAY = `LSBF_APPLY_LEAD + `LSBF_POS_TX_UNDERFLOW - 1;
  localparam MAP_DELAY = `LSBF_APPLY_LEAD + `LSBF_POS_TX_MAP - 1;

  // Pick each present port's beam select and enable out of a map word
  // The receive fields and the fields of absent ports are dropped.
  function [FIELDS_W-1:0] port_fields;
    /* verilator lint_off UNUSEDSIGNAL */
    input [`LSBF_MAP_W-1:0] word;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [SEL_W*SLOTS-1:0] tx_map;
    reg [SLOTS-1:0] tx_port_en;
    integer port;
    begin
      tx_map = word[`LSBF_MAP_TX_MAP];
      tx_port_en = word[`LSBF_MAP_TX_EN];
      port_fields = {FIELDS_W{1'b0}};
      for (port = 0; port < N_BEAM; port = port + 1) begin
        port_fields[port*PORT_W+:PORT_W] = {tx_port_en[port], tx_map[port*SEL_W+:SEL_W]};
      end
    end
  endfunction

  localparam [FIELDS_W-1:0] MAP_RESET = port_fields(`LSBF_MAP_RESET);

  reg     [FIELDS_W-1:0] map_reg       [0:MAP_DELAY-1];
  wire    [FIELDS_W-1:0] map_check;
  wire    [FIELDS_W-1:0] map_route;
  wire    [  N_BEAM-1:0] port_enabled;
  wire                   ready;
  reg                    underflow_reg;
  reg                    taken_reg;
  reg     [  CPLX_W-1:0] sample_reg    [   0:N_BEAM-1];
  integer                i;

  // Take a sample on every port whenever the path runs
  assign ready = rst_n && tx_en && !tx_rst;

  // Delay the map to the sample it was timed for
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < MAP_DELAY; i = i + 1) map_reg[i] <= MAP_RESET;
    end else begin
      map_reg[0] <= port_fields(beam_map);
      for (i = 1; i < MAP_DELAY; i = i + 1) map_reg[i] <= map_reg[i-1];
    end
  end

  assign map_check = map_reg[CHECK_DELAY-1];
  assign map_route = map_reg[MAP_DELAY-1];

  // Flag enabled ports without a sample
  genvar p;
  generate
    for (p = 0; p < N_BEAM; p = p + 1) begin : g_enabled
      assign port_enabled[p] = map_check[p*PORT_W+SEL_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      underflow_reg <= 1'b0;
      taken_reg     <= 1'b0;
    end else begin
      underflow_reg <= ready && |(port_enabled & ~s_tx_tvalid);
      taken_reg     <= ready;
    end
  end

  // Register the samples, zero where none was taken
  always @(posedge clk) begin
    for (i = 0; i < N_BEAM; i = i + 1) begin
      sample_reg[i] <= (ready && s_tx_tvalid[i]) ? s_tx_tdata[i*CPLX_W+:CPLX_W] : {CPLX_W{1'b0}};
    end
  end

  // Route each enabled port to its physical beam
  genvar b;
  generate
    for (b = 0; b < N_BEAM; b = b + 1) begin : g_beam
      reg     [CPLX_W-1:0] routed;
      reg     [CPLX_W-1:0] v_reg;
      integer              port;

      always @* begin
        routed = {CPLX_W{1'b0}};
        for (port = 0; port < N_BEAM; port = port + 1) begin
          if (map_route[port*PORT_W+SEL_W] && map_route[port*PORT_W+:SEL_W] == b[SEL_W-1:0])
            routed = routed | sample_reg[port];
        end
      end

      always @(posedge clk) begin
        v_reg <= routed;
      end

      assign v_data[b*CPLX_W+:CPLX_W] = v_reg;
    end
  endgenerate

  assign s_tx_tready     = {N_BEAM{ready}};
  assign taken           = taken_reg;
  assign ev_tx_underflow = underflow_reg;

endmodule
