// Receive back end assertions

`include "lsbf_defs.vh"

// The checkers of the receive back end share this file with their binds
/* verilator lint_off DECLFILENAME */

module lsbf_nco_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      load,
    input logic [  `LSBF_FREQ_W-1:0] load_freq,
    input logic [  `LSBF_RATE_W-1:0] load_rate,
    input logic [`LSBF_SINCOS_W-1:0] rx_cos,
    input logic [`LSBF_SINCOS_W-1:0] rx_sin,
    input logic [  `LSBF_FREQ_W-1:0] freq_now,
    input logic [  `LSBF_RATE_W-1:0] rate_now,
    input logic [ `LSBF_PHASE_W-1:0] phase_now
);

  // freq_now leads the tag of phase_now by A - 1
  localparam int FREQ_LEAD = `LSBF_APPLY_LEAD - 1;
  localparam int SINCOS_W = `LSBF_SINCOS_W;
  localparam logic [SINCOS_W-1:0] SINCOS_FORBIDDEN = {1'b1, {(SINCOS_W - 1) {1'b0}}};

  logic [FREQ_LEAD:0][`LSBF_FREQ_W-1:0] freq_hist;
  logic [`LSBF_PHASE_W-1:0] phase_prev;
  logic [`LSBF_FREQ_W-1:0] load_freq_prev;
  logic [`LSBF_RATE_W-1:0] load_rate_prev;
  logic [`LSBF_RATE_W-1:0] rate_prev;
  logic load_prev;
  int settle_cnt;
  wire sincos_known = !$isunknown({rx_cos, rx_sin});

  // Keep the history, and count cycles since reset so it is not read early
  always_ff @(posedge clk) begin
    freq_hist      <= {freq_hist[FREQ_LEAD-1:0], freq_now};
    phase_prev     <= phase_now;
    load_freq_prev <= load_freq;
    load_rate_prev <= load_rate;
    rate_prev      <= rate_now;
    load_prev      <= load;
    if (!rst_n) settle_cnt <= 0;
    else if (settle_cnt <= FREQ_LEAD) settle_cnt <= settle_cnt + 1;
  end

  a_load_freq :
  assert property (@(posedge clk) disable iff (!rst_n)
      settle_cnt > 0 && load_prev |-> freq_now == load_freq_prev);

  a_load_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      settle_cnt > 0 && load_prev |-> rate_now == load_rate_prev);

  a_rate_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      settle_cnt > 0 && !load_prev |-> rate_now == rate_prev);

  a_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      settle_cnt > FREQ_LEAD |-> phase_now == phase_prev + freq_hist[FREQ_LEAD]);

  a_sincos_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sincos_known |-> rx_cos != SINCOS_FORBIDDEN && rx_sin != SINCOS_FORBIDDEN);

endmodule

module lsbf_rotator_sva #(
    parameter int N_BEAM = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             rx_rst,
    input logic                             in_valid,
    input logic [           `LSBF_TS_W-1:0] in_ts,
    input logic [               N_BEAM-1:0] in_sat,
    input logic [`LSBF_SINCOS_W*N_BEAM-1:0] in_cos,
    input logic [`LSBF_SINCOS_W*N_BEAM-1:0] in_sin,
    input logic                             out_valid,
    input logic [           `LSBF_TS_W-1:0] out_ts,
    input logic [               N_BEAM-1:0] out_sat
);

  localparam int LATENCY = `LSBF_LAT_ROT;
  localparam int SINCOS_W = `LSBF_SINCOS_W;
  localparam logic [SINCOS_W-1:0] SINCOS_FORBIDDEN = {1'b1, {(SINCOS_W - 1) {1'b0}}};

  logic [LATENCY-1:0] valid_hist;
  logic [LATENCY-1:0][`LSBF_TS_W-1:0] ts_hist;
  logic [LATENCY-1:0][N_BEAM-1:0] sat_hist;

  // Keep the inputs of the last LATENCY cycles
  always_ff @(posedge clk) begin
    valid_hist <= {valid_hist[LATENCY-2:0], in_valid};
    ts_hist    <= {ts_hist[LATENCY-2:0], in_ts};
    sat_hist   <= {sat_hist[LATENCY-2:0], in_sat};
  end

  // Keep the reset history for the disable conditions. Only the first cycle of a reset is
  // left out of a check, because its registers still hold their values from before it, while
  // the later ones hold reset values and are checked into the first cycle after the reset.
  logic [LATENCY + 1:1] rst_n_past;

  always_ff @(posedge clk) begin
    rst_n_past <= {rst_n_past[LATENCY:1], rst_n};
  end

  a_valid_follows :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
      (in_valid && !rx_rst) ##1 (!rx_rst) [* LATENCY - 1] |=> out_valid);

  a_valid_source :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(|(~rst_n_past[LATENCY:1] & rst_n_past[LATENCY+1:2]))) out_valid |-> valid_hist[LATENCY-1]);

  a_valid_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) rx_rst |=> !out_valid [* LATENCY]);

  a_ts_follows :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(|(~rst_n_past[LATENCY:1] & rst_n_past[LATENCY+1:2]))) out_valid |-> out_ts == ts_hist[LATENCY-1]);

  a_sat_kept :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(|(~rst_n_past[LATENCY:1] & rst_n_past[LATENCY+1:2])))
      out_valid |-> (out_sat & sat_hist[LATENCY-1]) == sat_hist[LATENCY-1]);

  genvar b;
  generate
    for (b = 0; b < N_BEAM; b++) begin : g_beam
      wire [SINCOS_W-1:0] cos_value = in_cos[b*SINCOS_W+:SINCOS_W];
      wire [SINCOS_W-1:0] sin_value = in_sin[b*SINCOS_W+:SINCOS_W];
      wire known = !$isunknown({cos_value, sin_value});

      a_sincos_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_valid |-> known && cos_value != SINCOS_FORBIDDEN && sin_value != SINCOS_FORBIDDEN);
    end
  endgenerate

endmodule

module lsbf_beam_out_sva #(
    parameter int N_BEAM = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           rx_rst,
    input logic                           in_valid,
    input logic [         `LSBF_TS_W-1:0] in_ts,
    input logic [`LSBF_CPLX_W*N_BEAM-1:0] in_data,
    input logic [             N_BEAM-1:0] in_sat,
    input logic [           8*N_BEAM-1:0] mast_idx,
    input logic                           cnt_clr,
    input logic [           3*N_BEAM-1:0] map_applied,
    input logic [             N_BEAM-1:0] m_beam_tvalid,
    input logic [`LSBF_CPLX_W*N_BEAM-1:0] m_beam_tdata,
    input logic [  `LSBF_TS_W*N_BEAM-1:0] m_beam_tuser,
    input logic [ `LSBF_TID_W*N_BEAM-1:0] m_beam_tid,
    input logic [ `LSBF_CNT_W*N_BEAM-1:0] sat_cnt,
    input logic                           sat_event
);

  localparam int LATENCY = `LSBF_LAT_OUT;
  localparam int CPLX_W = `LSBF_CPLX_W;
  localparam int TS_W = `LSBF_TS_W;
  localparam int TID_W = `LSBF_TID_W;
  localparam int CNT_W = `LSBF_CNT_W;
  localparam int PORT_W = 3;
  localparam int SLOTS = 4;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  // The expected values are kept in explicit history registers rather than
  // taken with $past, which some simulators sample wrongly for values picked
  // by a generate index.
  logic [CPLX_W*SLOTS-1:0]                         data_slots;
  logic [     8*SLOTS-1:0]                         mast_slots;
  logic [      N_BEAM-1:0][       1:0]             select;
  logic [      N_BEAM-1:0]                         enable;
  logic [      N_BEAM-1:0][CPLX_W-1:0]             picked_data;
  logic [      N_BEAM-1:0][ TID_W-1:0]             picked_tid;
  logic [      N_BEAM-1:0][ CNT_W-1:0]             count;
  logic [      N_BEAM-1:0][ CNT_W-1:0]             count_prev;
  logic [     LATENCY-1:0][N_BEAM-1:0]             valid_hist;
  logic [     LATENCY-1:0][N_BEAM-1:0][CPLX_W-1:0] data_hist;
  logic [     LATENCY-1:0][N_BEAM-1:0][ TID_W-1:0] tid_hist;
  logic [     LATENCY-1:0][  TS_W-1:0]             ts_hist;
  logic [      N_BEAM-1:0]                         sat_prev;
  logic                                            clr_prev;
  logic                                            clr_prev_2;

  // Decode the applied map and pick what each port should carry
  always_comb begin
    data_slots = (CPLX_W * SLOTS)'(in_data);
    mast_slots = (8 * SLOTS)'(mast_idx);
    for (int port = 0; port < N_BEAM; port++) begin
      select[port] = map_applied[port*PORT_W+:2];
      enable[port] = map_applied[port*PORT_W+2];
      picked_data[port] = data_slots[select[port]*CPLX_W+:CPLX_W];
      picked_tid[port] = {mast_slots[select[port]*8+:8], 6'd0, select[port]};
      count[port] = sat_cnt[port*CNT_W+:CNT_W];
    end
  end

  // Keep the inputs of the last LATENCY cycles
  always_ff @(posedge clk) begin
    valid_hist <= {valid_hist[LATENCY-2:0], enable & {N_BEAM{in_valid}}};
    data_hist  <= {data_hist[LATENCY-2:0], picked_data};
    tid_hist   <= {tid_hist[LATENCY-2:0], picked_tid};
    ts_hist    <= {ts_hist[LATENCY-2:0], in_ts};
    sat_prev   <= in_sat & {N_BEAM{in_valid && !rx_rst}};
    count_prev <= count;
    clr_prev   <= cnt_clr;
    clr_prev_2 <= clr_prev;
  end

  // Keep the reset history for the disable conditions. Only the first cycle of a reset is
  // left out of a check, because its registers still hold their values from before it, while
  // the later ones hold reset values and are checked into the first cycle after the reset.
  logic [LATENCY + 1:1] rst_n_past;

  always_ff @(posedge clk) begin
    rst_n_past <= {rst_n_past[LATENCY:1], rst_n};
  end

  genvar p, q;
  generate
    for (p = 0; p < N_BEAM; p++) begin : g_port
      // Every enabled port names a built beam, and no two name the same one
      a_beam_built :
      assert property (@(posedge clk) disable iff (!rst_n) enable[p] |-> int'(select[p]) < N_BEAM);

      for (q = p + 1; q < N_BEAM; q++) begin : g_other
        a_beam_distinct :
        assert property (@(posedge clk) disable iff (!rst_n)
            enable[p] && enable[q] |-> select[p] != select[q]);
      end

      a_valid_follows :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
          (in_valid && enable[p] && !rx_rst) ##1 (!rx_rst) [* LATENCY - 1] |=> m_beam_tvalid[p]);

      a_valid_source :
      assert property (@(posedge clk) disable iff (!rst_n || $sampled(|(~rst_n_past[LATENCY:1] & rst_n_past[LATENCY+1:2])))
          m_beam_tvalid[p] |-> valid_hist[LATENCY-1][p]);

      a_valid_cleared :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
          rx_rst |=> !m_beam_tvalid[p] [* LATENCY]);

      a_tuser :
      assert property (@(posedge clk) disable iff (!rst_n || $sampled(|(~rst_n_past[LATENCY:1] & rst_n_past[LATENCY+1:2])))
          m_beam_tvalid[p] |-> m_beam_tuser[p*TS_W+:TS_W] == ts_hist[LATENCY-1]);

      a_tdata :
      assert property (@(posedge clk) disable iff (!rst_n || $sampled(|(~rst_n_past[LATENCY:1] & rst_n_past[LATENCY+1:2])))
          m_beam_tvalid[p] |-> m_beam_tdata[p*CPLX_W+:CPLX_W] == data_hist[LATENCY-1][p]);

      a_tid :
      assert property (@(posedge clk) disable iff (!rst_n || $sampled(|(~rst_n_past[LATENCY:1] & rst_n_past[LATENCY+1:2])))
          m_beam_tvalid[p] |-> m_beam_tid[p*TID_W+:TID_W] == tid_hist[LATENCY-1][p]);

      // Counters clear, hold at the top and step by one saturated sample
      // The clear is registered once, so it acts a cycle after cnt_clr.
      a_clear :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) clr_prev |=> count[p] == 0);

      a_step :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2])))
          !clr_prev |=> count[p] == count_prev[p] || {1'b0, count[p]} == {1'b0, count_prev[p]} + 1'b1);

      a_held_at_max :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2])))
          !clr_prev && count[p] == CNT_MAX |=> count[p] == CNT_MAX);

      a_counts_sat :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2])))
          in_valid && in_sat[p] && !rx_rst && !clr_prev && count[p] != CNT_MAX
          |=> count[p] == count_prev[p] + 1'b1);

      a_count_source :
      assert property (@(posedge clk) disable iff (!rst_n || $sampled(|(~rst_n_past[2:1] & rst_n_past[3:2])))
          !clr_prev_2 && count[p] != count_prev[p] |-> sat_prev[p]);
    end
  endgenerate

  a_event_follows :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
      in_valid && |in_sat && !rx_rst |=> sat_event);

  a_event_source :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) sat_event |-> |sat_prev);

endmodule

bind lsbf_nco lsbf_nco_sva u_nco_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .load     (load),
    .load_freq(load_freq),
    .load_rate(load_rate),
    .rx_cos   (rx_cos),
    .rx_sin   (rx_sin),
    .freq_now (freq_now),
    .rate_now (rate_now),
    .phase_now(phase_now)
);

bind lsbf_rotator lsbf_rotator_sva #(
    .N_BEAM(N_BEAM)
) u_rotator_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .rx_rst   (rx_rst),
    .in_valid (in_valid),
    .in_ts    (in_ts),
    .in_sat   (in_sat),
    .in_cos   (in_cos),
    .in_sin   (in_sin),
    .out_valid(out_valid),
    .out_ts   (out_ts),
    .out_sat  (out_sat)
);

bind lsbf_beam_out lsbf_beam_out_sva #(
    .N_BEAM(N_BEAM)
) u_beam_out_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_rst       (rx_rst),
    .in_valid     (in_valid),
    .in_ts        (in_ts),
    .in_data      (in_data),
    .in_sat       (in_sat),
    .mast_idx     (mast_idx),
    .cnt_clr      (cnt_clr),
    .map_applied  (map_applied),
    .m_beam_tvalid(m_beam_tvalid),
    .m_beam_tdata (m_beam_tdata),
    .m_beam_tuser (m_beam_tuser),
    .m_beam_tid   (m_beam_tid),
    .sat_cnt      (sat_cnt),
    .sat_event    (sat_event)
);
