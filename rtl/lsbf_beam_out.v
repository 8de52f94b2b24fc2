// Receive beam output

`include "lsbf_defs.vh"

module lsbf_beam_out #(
    parameter N_BEAM = 4
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           rx_rst,
    input  wire                           in_valid,
    input  wire [         `LSBF_TS_W-1:0] in_ts,
    input  wire [`LSBF_CPLX_W*N_BEAM-1:0] in_data,
    input  wire [             N_BEAM-1:0] in_sat,
    input  wire [        `LSBF_MAP_W-1:0] beam_map,
    input  wire [           8*N_BEAM-1:0] mast_idx,
    input  wire                           cnt_clr,
    output wire [             N_BEAM-1:0] m_beam_tvalid,
    output wire [`LSBF_CPLX_W*N_BEAM-1:0] m_beam_tdata,
    output wire [  `LSBF_TS_W*N_BEAM-1:0] m_beam_tuser,
    output wire [ `LSBF_TID_W*N_BEAM-1:0] m_beam_tid,
    output wire [ `LSBF_CNT_W*N_BEAM-1:0] sat_cnt,
    output wire                           sat_event
);

  localparam TS_W = `LSBF_TS_W;
  localparam CPLX_W = `LSBF_CPLX_W;
  localparam TID_W = `LSBF_TID_W;
  localparam CNT_W = `LSBF_CNT_W;
  localparam MAST_W = 8;
  localparam SEL_W = 2;
  localparam SLOTS = 1 << SEL_W;
  localparam PORT_W = SEL_W + 1;
  localparam MAP_DELAY = `LSBF_APPLY_LEAD + `LSBF_POS_MAP - 1;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // Pick each present port's beam select and enable out of a map word
  // The transmit fields and the fields of absent ports are dropped.
  function [PORT_W*N_BEAM-1:0] port_fields;
    /* verilator lint_off UNUSEDSIGNAL */
    input [`LSBF_MAP_W-1:0] word;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [SEL_W*SLOTS-1:0] rx_map;
    reg [SLOTS-1:0] rx_en;
    integer port;
    begin
      rx_map = word[`LSBF_MAP_RX_MAP];
      rx_en = word[`LSBF_MAP_RX_EN];
      port_fields = {(PORT_W * N_BEAM) {1'b0}};
      for (port = 0; port < N_BEAM; port = port + 1) begin
        port_fields[port*PORT_W+:PORT_W] = {rx_en[port], rx_map[port*SEL_W+:SEL_W]};
      end
    end
  endfunction

  localparam [PORT_W*N_BEAM-1:0] MAP_RESET = port_fields(`LSBF_MAP_RESET);

  reg     [PORT_W*N_BEAM-1:0] map_reg       [0:MAP_DELAY-1];
  wire    [PORT_W*N_BEAM-1:0] map_applied;
  wire    [ CPLX_W*SLOTS-1:0] data_slots;
  wire    [ MAST_W*SLOTS-1:0] mast_slots;
  reg     [         TS_W-1:0] ts_reg;
  reg     [         TS_W-1:0] ts_out_reg;
  wire    [       N_BEAM-1:0] sat_count;
  reg                         sat_event_reg;
  reg                         clear_reg;
  integer                     i;

  // Delay the map to the sample it was timed for
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < MAP_DELAY; i = i + 1) map_reg[i] <= MAP_RESET;
    end else begin
      map_reg[0] <= port_fields(beam_map);
      for (i = 1; i < MAP_DELAY; i = i + 1) map_reg[i] <= map_reg[i-1];
    end
  end

  assign map_applied = map_reg[MAP_DELAY-1];

  // Pad the beams to every select code
  generate
    if (N_BEAM < SLOTS) begin : g_pad
      assign data_slots = {{(CPLX_W * (SLOTS - N_BEAM)) {1'b0}}, in_data};
      assign mast_slots = {{(MAST_W * (SLOTS - N_BEAM)) {1'b0}}, mast_idx};
    end else begin : g_full
      assign data_slots = in_data;
      assign mast_slots = mast_idx;
    end
  endgenerate

  // Register the timestamp shared by every port
  always @(posedge clk) begin
    ts_reg     <= in_ts;
    ts_out_reg <= ts_reg;
  end

  genvar p;
  generate
    for (p = 0; p < N_BEAM; p = p + 1) begin : g_port
      wire [ SEL_W-1:0] select;
      wire              enable;
      reg               valid_reg;
      reg  [CPLX_W-1:0] data_reg;
      reg  [ TID_W-1:0] tid_reg;
      reg               tvalid_reg;
      reg  [CPLX_W-1:0] tdata_reg;
      reg  [ TID_W-1:0] tid_out_reg;

      assign select = map_applied[p*PORT_W+:SEL_W];
      assign enable = map_applied[p*PORT_W+SEL_W];

      // Route the mapped beam to this port
      always @(posedge clk) begin
        if (!rst_n || rx_rst) begin
          valid_reg  <= 1'b0;
          tvalid_reg <= 1'b0;
        end else begin
          valid_reg  <= in_valid & enable;
          tvalid_reg <= valid_reg;
        end
      end

      always @(posedge clk) begin
        data_reg <= data_slots[select*CPLX_W+:CPLX_W];
        tid_reg <= {mast_slots[select*MAST_W+:MAST_W], {(TID_W - MAST_W - SEL_W) {1'b0}}, select};
        tdata_reg <= data_reg;
        tid_out_reg <= tid_reg;
      end

      assign m_beam_tvalid[p]               = tvalid_reg;
      assign m_beam_tdata[p*CPLX_W+:CPLX_W] = tdata_reg;
      assign m_beam_tuser[p*TS_W+:TS_W]     = ts_out_reg;
      assign m_beam_tid[p*TID_W+:TID_W]     = tid_out_reg;
    end
  endgenerate

  // Count saturated samples of valid tags as they arrive
  // Counting here rather than at the port keeps RX_SAT within two cycles of
  // the rotator output. A clear wins over an increment.
  assign sat_count = in_sat & {N_BEAM{in_valid & ~rx_rst}};

  // Register the counter clear, one cycle like the ingest's
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg <= 1'b0;
    end else begin
      clear_reg <= cnt_clr;
    end
  end

  genvar b;
  generate
    for (b = 0; b < N_BEAM; b = b + 1) begin : g_count
      reg [CNT_W-1:0] count_reg;

      always @(posedge clk) begin
        if (!rst_n || clear_reg) begin
          count_reg <= {CNT_W{1'b0}};
        end else if (sat_count[b] && count_reg != CNT_MAX) begin
          count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, 1'b1};
        end
      end

      assign sat_cnt[b*CNT_W+:CNT_W] = count_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      sat_event_reg <= 1'b0;
    end else begin
      sat_event_reg <= |sat_count;
    end
  end

  assign sat_event = sat_event_reg;

endmodule
