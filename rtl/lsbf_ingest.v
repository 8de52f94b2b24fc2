// Element ingest

`include "lsbf_defs.vh"

module lsbf_ingest #(
    parameter N_ELEM = 16
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           rx_rst,
    input  wire [             N_ELEM-1:0] s_elem_tvalid,
    input  wire [`LSBF_CPLX_W*N_ELEM-1:0] s_elem_tdata,
    input  wire [         `LSBF_TS_W-1:0] ts_now,
    input  wire [             N_ELEM-1:0] elem_en,
    input  wire [2*`LSBF_DC_W*N_ELEM-1:0] cfg_dc,
    input  wire [`LSBF_GAIN_W*N_ELEM-1:0] cfg_gain_i,
    input  wire [`LSBF_GAIN_W*N_ELEM-1:0] cfg_gain_q,
    input  wire [`LSBF_SKEW_W*N_ELEM-1:0] cfg_skew,
    input  wire                           cnt_clr,
    output wire [             N_ELEM-1:0] x_valid,
    output wire [`LSBF_CPLX_W*N_ELEM-1:0] x_data,
    output wire                           x_any,
    output wire [         `LSBF_TS_W-1:0] x_ts,
    output wire [ `LSBF_CNT_W*N_ELEM-1:0] fs_cnt,
    output wire [ `LSBF_CNT_W*N_ELEM-1:0] sat_cnt,
    output wire [ `LSBF_CNT_W*N_ELEM-1:0] miss_cnt,
    output wire                           sat_event
);

  localparam CPLX_W = `LSBF_CPLX_W;
  localparam DC_CPLX_W = 2 * `LSBF_DC_W;
  localparam GAIN_W = `LSBF_GAIN_W;
  localparam SKEW_W = `LSBF_SKEW_W;
  localparam CNT_W = `LSBF_CNT_W;
  localparam TS_W = `LSBF_TS_W;
  localparam TAG_DEPTH = `LSBF_LAT_INGEST + `LSBF_LAT_SKEW;

  wire [N_ELEM-1:0] x_valid_next;
  wire [N_ELEM-1:0] sat_hit_next;
  wire              x_any_next;

  reg               x_any_reg;
  reg               sat_event_reg;

  // Build one lane per element
  genvar e;
  generate
    for (e = 0; e < N_ELEM; e = e + 1) begin : g_lane
      lsbf_ingest_lane u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .rx_rst       (rx_rst),
          .s_elem_tvalid(s_elem_tvalid[e]),
          .s_elem_tdata (s_elem_tdata[e*CPLX_W+:CPLX_W]),
          .elem_en      (elem_en[e]),
          .cfg_dc       (cfg_dc[e*DC_CPLX_W+:DC_CPLX_W]),
          .cfg_gain_i   (cfg_gain_i[e*GAIN_W+:GAIN_W]),
          .cfg_gain_q   (cfg_gain_q[e*GAIN_W+:GAIN_W]),
          .cfg_skew     (cfg_skew[e*SKEW_W+:SKEW_W]),
          .cnt_clr      (cnt_clr),
          .any_next     (x_any_next),
          .x_valid_next (x_valid_next[e]),
          .sat_hit_next (sat_hit_next[e]),
          .x_valid      (x_valid[e]),
          .x_data       (x_data[e*CPLX_W+:CPLX_W]),
          .fs_cnt       (fs_cnt[e*CNT_W+:CNT_W]),
          .sat_cnt      (sat_cnt[e*CNT_W+:CNT_W]),
          .miss_cnt     (miss_cnt[e*CNT_W+:CNT_W])
      );
    end
  endgenerate

  // Combine valid bits and saturation events
  assign x_any_next = |x_valid_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      x_any_reg     <= 1'b0;
      sat_event_reg <= 1'b0;
    end else begin
      x_any_reg     <= x_any_next;
      sat_event_reg <= |sat_hit_next;
    end
  end

  assign x_any     = x_any_reg;
  assign sat_event = sat_event_reg;

  // Carry the tag alongside the lanes
  lsbf_delay #(
      .WIDTH(TS_W),
      .DEPTH(TAG_DEPTH),
      .RESET(0)
  ) u_tag (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (ts_now),
      .out_data(x_ts)
  );

endmodule
