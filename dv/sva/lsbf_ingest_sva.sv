// Element ingest checker

`include "lsbf_defs.vh"

module lsbf_ingest_sva #(
    parameter N_ELEM = 16
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           rx_rst,
    input logic [             N_ELEM-1:0] s_elem_tvalid,
    input logic [`LSBF_CPLX_W*N_ELEM-1:0] s_elem_tdata,
    input logic [         `LSBF_TS_W-1:0] ts_now,
    input logic [             N_ELEM-1:0] elem_en,
    input logic [`LSBF_SKEW_W*N_ELEM-1:0] cfg_skew,
    input logic                           cnt_clr,
    input logic [             N_ELEM-1:0] x_valid,
    input logic [`LSBF_CPLX_W*N_ELEM-1:0] x_data,
    input logic                           x_any,
    input logic [         `LSBF_TS_W-1:0] x_ts,
    input logic [ `LSBF_CNT_W*N_ELEM-1:0] fs_cnt,
    input logic [ `LSBF_CNT_W*N_ELEM-1:0] sat_cnt,
    input logic [ `LSBF_CNT_W*N_ELEM-1:0] miss_cnt,
    input logic                           sat_event
);

  localparam int SAMPLE_W = `LSBF_SAMPLE_W;
  localparam int CPLX_W = `LSBF_CPLX_W;
  localparam int SKEW_W = `LSBF_SKEW_W;
  localparam int CNT_W = `LSBF_CNT_W;
  localparam int LAT = `LSBF_LAT_INGEST + `LSBF_LAT_SKEW;
  localparam int AGE_W = 5;

  localparam logic [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam logic [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [AGE_W-1:0] AGE_LAT = AGE_W'(LAT);

  logic [N_ELEM-1:0] elem_en_lane;
  logic [N_ELEM-1:0] elem_en_q;
  logic [SKEW_W*N_ELEM-1:0] cfg_skew_lane;
  logic [SKEW_W*N_ELEM-1:0] cfg_skew_q;
  logic [N_ELEM-1:0] fs_seen_q;
  logic [AGE_W-1:0] flush_age_q;
  logic [AGE_W-1:0] run_age_q;

  // Track the settings used by the output register
  // Each lane registers its settings once, so the output register uses them two cycles late.
  always_ff @(posedge clk) begin
    elem_en_lane  <= elem_en;
    cfg_skew_lane <= cfg_skew;
    elem_en_q     <= elem_en_lane;
    cfg_skew_q    <= cfg_skew_lane;
  end

  // Count cycles since the pipeline was last cleared
  // Both counters start at 1 in the cycle after a receive reset or rst_n
  // cycle, which is the first cycle a cleared valid bit can be seen.
  always_ff @(posedge clk) begin
    if (!rst_n || rx_rst) begin
      flush_age_q <= 1;
    end else if (flush_age_q != AGE_MAX) begin
      flush_age_q <= flush_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_age_q <= 1;
    end else if (run_age_q != AGE_MAX) begin
      run_age_q <= run_age_q + 1'b1;
    end
  end

  // Mark full-scale samples taken by the input register
  genvar e;
  generate
    for (e = 0; e < N_ELEM; e++) begin : g_fs_seen
      wire [SAMPLE_W-1:0] in_i = s_elem_tdata[e*CPLX_W+:SAMPLE_W];
      wire [SAMPLE_W-1:0] in_q = s_elem_tdata[e*CPLX_W+SAMPLE_W+:SAMPLE_W];
      wire full_scale = (in_i == SAMPLE_MIN) || (in_i == SAMPLE_MAX) ||
          (in_q == SAMPLE_MIN) || (in_q == SAMPLE_MAX);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          fs_seen_q[e] <= 1'b0;
        end else begin
          fs_seen_q[e] <= s_elem_tvalid[e] && elem_en[e] && !rx_rst && full_scale;
        end
      end
    end
  endgenerate

  // Keep the reset history for the disable conditions. Only the first cycle of a reset is
  // left out of a check, because its registers still hold their values from before it, while
  // the later ones hold reset values and are checked into the first cycle after the reset.
  logic [2:1] rst_n_past;

  always_ff @(posedge clk) begin
    rst_n_past <= {rst_n_past[1], rst_n};
  end

  // Check the tag and the combined valid
  a_tag_latency :
  assert property (@(posedge clk) disable iff (!rst_n) run_age_q > AGE_LAT |-> x_ts == $past(
      ts_now, LAT
  ));

  a_valid_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_age_q > 1 |-> (x_valid & ~elem_en_q) == '0);

  a_any_is_or :
  assert property (@(posedge clk) disable iff (!rst_n) x_any == |(x_valid & elem_en_q));

  a_sat_event_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) $past(rx_rst) |-> !sat_event);

  // Check each element
  generate
    for (e = 0; e < N_ELEM; e++) begin : g_elem
      wire [CPLX_W-1:0] data = x_data[e*CPLX_W+:CPLX_W];
      wire [SKEW_W-1:0] skew = cfg_skew[e*SKEW_W+:SKEW_W];
      wire [SKEW_W-1:0] skew_used = cfg_skew_q[e*SKEW_W+:SKEW_W];

      a_skew_range :
      assert property (@(posedge clk) disable iff (!rst_n) skew <= `LSBF_SKEW_MAX);

      a_invalid_zero :
      assert property (@(posedge clk) disable iff (!rst_n) !x_valid[e] |-> data == '0);

      // No sample taken before a clear can reach the output in time
      a_flushed :
      assert property (@(posedge clk) disable iff (!rst_n)
          flush_age_q <= AGE_LAT + AGE_W'(skew_used) |-> !x_valid[e]);
    end
  endgenerate

  // Keep last cycle's counters and the events that may change them
  // The per-element saturation event is not visible at the ports, so a
  // saturation counter may only move in a cycle with sat_event.
  localparam int CNT_FS = 0;
  localparam int CNT_SAT = 1;
  localparam int CNT_MISS = 2;
  localparam int N_CNT = 3;

  logic [CNT_W*N_ELEM-1:0] cnt_now    [N_CNT];
  logic [CNT_W*N_ELEM-1:0] cnt_q      [N_CNT];
  logic [      N_ELEM-1:0] must_q     [N_CNT];
  logic [      N_ELEM-1:0] may_q      [N_CNT];
  logic                    cnt_clr_q;
  logic                    cnt_clr_qq;
  logic [      N_ELEM-1:0] fs_event;
  logic [      N_ELEM-1:0] miss_event;

  assign cnt_now[CNT_FS] = fs_cnt;
  assign cnt_now[CNT_SAT] = sat_cnt;
  assign cnt_now[CNT_MISS] = miss_cnt;
  assign fs_event = fs_seen_q & {N_ELEM{!rx_rst}};
  assign miss_event = {N_ELEM{x_any}} & elem_en_q & ~x_valid;

  always_ff @(posedge clk) begin
    cnt_q <= cnt_now;
    cnt_clr_q <= cnt_clr;
    cnt_clr_qq <= cnt_clr_q;
    must_q[CNT_FS] <= fs_event;
    may_q[CNT_FS] <= fs_event;
    must_q[CNT_SAT] <= '0;
    may_q[CNT_SAT] <= {N_ELEM{sat_event}};
    must_q[CNT_MISS] <= miss_event;
    may_q[CNT_MISS] <= miss_event;
  end

  // Clear, count, hold and saturate
  // The lane registers the clear once, so it empties the counters two cycles after cnt_clr.
  genvar k;
  generate
    for (k = 0; k < N_CNT; k++) begin : g_cnt
      for (e = 0; e < N_ELEM; e++) begin : g_elem
        wire [CNT_W-1:0] count = cnt_now[k][e*CNT_W+:CNT_W];
        wire [CNT_W-1:0] count_q = cnt_q[k][e*CNT_W+:CNT_W];
        wire [CNT_W:0] count_inc = {1'b0, count_q} + 1'b1;
        wire settled = run_age_q > 1;

        a_clear :
        assert property (@(posedge clk) disable iff (!rst_n)
            run_age_q > 2 && cnt_clr_qq |-> count == '0);

        a_count :
        assert property (@(posedge clk) disable iff (!rst_n)
            settled && !cnt_clr_qq && must_q[k][e] && count_q != CNT_MAX |-> count == count_inc[CNT_W-1:0]);

        a_idle :
        assert property (@(posedge clk) disable iff (!rst_n)
            settled && !cnt_clr_qq && !may_q[k][e] |-> count == count_q);

        a_step :
        assert property (@(posedge clk) disable iff (!rst_n)
            settled && !cnt_clr_qq |-> {1'b0, count} == {1'b0, count_q} || {1'b0, count} == count_inc);

        a_saturate :
        assert property (@(posedge clk) disable iff (!rst_n)
            settled && !cnt_clr_qq && count_q == CNT_MAX |-> count == CNT_MAX);
      end
    end
  endgenerate

  // Every saturation event reaches a counter
  logic [N_ELEM-1:0] sat_moved;
  logic [N_ELEM-1:0] sat_full;

  generate
    for (e = 0; e < N_ELEM; e++) begin : g_sat_step
      wire [CNT_W-1:0] count_q = cnt_q[CNT_SAT][e*CNT_W+:CNT_W];
      assign sat_moved[e] = sat_cnt[e*CNT_W+:CNT_W] != count_q;
      assign sat_full[e]  = count_q == CNT_MAX;
    end
  endgenerate

  a_sat_event_counted :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2])))
      sat_event && !cnt_clr_q |=> |(sat_moved | sat_full));

endmodule

bind lsbf_ingest lsbf_ingest_sva #(
    .N_ELEM(N_ELEM)
) u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_rst       (rx_rst),
    .s_elem_tvalid(s_elem_tvalid),
    .s_elem_tdata (s_elem_tdata),
    .ts_now       (ts_now),
    .elem_en      (elem_en),
    .cfg_skew     (cfg_skew),
    .cnt_clr      (cnt_clr),
    .x_valid      (x_valid),
    .x_data       (x_data),
    .x_any        (x_any),
    .x_ts         (x_ts),
    .fs_cnt       (fs_cnt),
    .sat_cnt      (sat_cnt),
    .miss_cnt     (miss_cnt),
    .sat_event    (sat_event)
);
