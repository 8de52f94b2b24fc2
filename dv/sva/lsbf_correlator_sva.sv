// Training correlator checks

`include "lsbf_defs.vh"

module lsbf_correlator_sva #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4,
    parameter N_TAP  = 3
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 ctl_rst,
    input logic                                 treq_valid,
    input logic                                 treq_ready,
    input logic [               `LSBF_TS_W-1:0] x_ts,
    input logic [               `LSBF_TS_W-1:0] r_ts,
    input logic                                 r_valid,
    input logic [                   N_BEAM-1:0] lane_start,
    input logic [                   N_BEAM-1:0] lane_open,
    input logic [                   N_BEAM-1:0] lane_holds,
    input logic [`LSBF_TRAIN_SLOT_W*N_BEAM-1:0] lane_slot_reg,
    input logic [                   N_BEAM-1:0] busy_reg,
    input logic [                   N_BEAM-1:0] feed_rd_en,
    input logic [                   N_BEAM-1:0] row_wr_en,
    input logic                                 snap_rd_en,
    input logic                                 solver_rd_reg,
    input logic [                          1:0] solver_beam_reg,
    input logic                                 trn_granted,
    input logic [                          1:0] trn_slot,
    input logic [             `LSBF_N_SLOT-1:0] slot_lane_busy,
    input logic                                 trn_win_req,
    input logic                                 trn_win_ack,
    input logic                                 snp_win_req,
    input logic                                 snp_win_ack,
    input logic [                   N_BEAM-1:0] recip_req,
    input logic                                 recip_out_valid,
    input logic [                   N_BEAM-1:0] recip_ack,
    input logic                                 res_valid,
    input logic [                          1:0] res_beam,
    input logic                                 meas_valid,
    input logic [                          1:0] meas_beam,
    input logic                                 ev_train_skip,
    input logic                                 ev_slot_conflict,
    input logic [               `LSBF_TS_W-1:0] treq_start,
    input logic [ `LSBF_TRAIN_LEN_W*N_BEAM-1:0] cfg_train_len,
    input logic [          `LSBF_SPACING_W-1:0] cfg_train_spacing,
    input logic [                   N_BEAM-1:0] resolved_reg,
    input logic                                 res_valid_reg,
    input logic [                          1:0] res_beam_reg,
    input logic [                   N_BEAM-1:0] apply_hit,
    input logic [                   N_BEAM-1:0] discard_now,
    input logic [                   N_BEAM-1:0] discarded_reg,
    input logic [                   N_BEAM-1:0] iv_known,
    input logic [        `LSBF_TS_W*N_BEAM-1:0] iv_before,
    input logic [        `LSBF_TS_W*N_BEAM-1:0] iv_last,
    input logic [        `LSBF_TS_W*N_BEAM-1:0] iv_after
);

  localparam int SLOT_W = `LSBF_TRAIN_SLOT_W;
  localparam int OFFSET = `LSBF_CORR_BEAM_OFFSET;

  // Keep the reset history for the disable conditions. Only the first cycle of a reset is
  // left out of a check, because its registers still hold their values from before it, while
  // the later ones hold reset values and are checked into the first cycle after the reset.
  logic [6:1] rst_n_past;

  always_ff @(posedge clk) begin
    rst_n_past <= {rst_n_past[5:1], rst_n};
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Take every request in one cycle, except in a control-plane reset
  a_ready :
  assert property (treq_ready == !ctl_rst)
  else $error("treq_ready differs from the control-plane reset");

  // Open a lane only for a request, and only when it is idle and not busy
  a_start_requested :
  assert property (lane_start != '0 |-> treq_valid && treq_ready && $onehot(lane_start))
  else $error("lane opened without a request");

  a_start_idle :
  assert property (lane_start != '0 |-> (lane_start & (lane_open | busy_reg)) == '0)
  else $error("lane opened while open or busy");

  a_busy_set :
  assert property (disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) 1'b1 |=> (busy_reg & ~$past(busy_reg) & ~$past(lane_start)) == '0)
  else $error("busy set without a window");

  // Keep each training slot with one lane at a time
  for (genvar i = 0; i < N_BEAM; i++) begin : g_pair
    for (genvar k = i + 1; k < N_BEAM; k++) begin : g_other
      a_slot_owner :
      assert property (!(lane_holds[i] && lane_holds[k] &&
                         lane_slot_reg[i*SLOT_W+:SLOT_W] == lane_slot_reg[k*SLOT_W+:SLOT_W]))
      else $error("lanes %0d and %0d hold one slot", i, k);
    end
  end

  // Give a slot's port to software only when no lane reads it
  a_slot_port :
  assert property (trn_granted |-> !slot_lane_busy[trn_slot])
  else $error("software access granted over a lane read");

  a_feed_holds :
  assert property ((feed_rd_en & ~lane_holds) == '0)
  else $error("lane reads a slot it does not hold");

  // Read the snapshot RAM for the solver only in the cycle after its request
  a_snap_read_asked :
  assert property (disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) solver_rd_reg |-> $past(snap_rd_en))
  else $error("snapshot RAM read for the solver without a request");

  // Never meet a snapshot write with a solver read of the same beam
  a_snap_port :
  assert property (solver_rd_reg |-> !row_wr_en[solver_beam_reg])
  else $error("solver read of beam %0d met its snapshot write", solver_beam_reg);

  // The beam tap trails the element tap by 19 samples
  a_beam_offset :
  assert property (r_valid && $past(rst_n, OFFSET) |-> r_ts == $past(x_ts, OFFSET))
  else $error("beam tap tag %0d is not 19 behind the element tap", r_ts);

  // Acknowledge window requests once, never in their first cycle
  a_trn_ack :
  assert property (disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) trn_win_ack |-> trn_win_req && $past(trn_win_req) && !$past(trn_win_ack))
  else $error("training window acknowledged out of turn");

  a_snp_ack :
  assert property (disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) snp_win_ack |-> snp_win_req && $past(snp_win_req) && !$past(snp_win_ack))
  else $error("snapshot window acknowledged out of turn");

  // Keep the reciprocal queue within its depth
  int in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl_rst) in_flight <= 0;
    else in_flight <= in_flight + int'(recip_req != '0) - int'(recip_out_valid);
  end

  a_recip_one :
  assert property ($onehot0(recip_req))
  else $error("two reciprocal requests in one cycle");

  a_recip_depth :
  assert property (in_flight >= 0 && in_flight <= N_BEAM)
  else $error("%0d reciprocals in flight", in_flight);

  // Return each reciprocal to the lane that asked, in order
  logic [N_BEAM-1:0] asked[$];
  logic [N_BEAM-1:0] asked_first;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      asked.delete();
    end else begin
      if (recip_out_valid && asked.size() > 0) void'(asked.pop_front());
      if (recip_req != '0) asked.push_back(recip_req);
    end
  end

  assign asked_first = asked.size() > 0 ? asked[0] : '0;

  a_recip_owner :
  assert property (recip_out_valid |-> recip_ack == asked_first)
  else
    $error(
        "reciprocal returned to lanes %b, asked by %b", $sampled(recip_ack), $sampled(asked_first)
    );

  // Write snapshot rows only for an open window
  a_row_open :
  assert property ((row_wr_en & ~lane_open) == '0)
  else $error("snapshot row of lanes %b written while closed", $sampled(row_wr_en & ~lane_open));

  // Name only built beams
  a_res_beam :
  assert property (res_valid |-> res_beam < N_BEAM)
  else $error("res_valid for beam %0d", res_beam);

  a_meas_beam :
  assert property (meas_valid |-> meas_beam < N_BEAM)
  else $error("meas_valid for beam %0d", meas_beam);

  // Place each window's interval from T0 to T0 + SP + L + 14, five cycles after its take
  localparam int TS_W = `LSBF_TS_W;
  localparam int LEN_W = `LSBF_TRAIN_LEN_W;

  logic [TS_W-1:0] want_first[N_BEAM];
  logic [TS_W-1:0] want_last [N_BEAM];

  always_ff @(posedge clk) begin
    for (int b = 0; b < N_BEAM; b++) begin
      if (lane_start[b]) begin
        logic [TS_W-1:0] len;
        logic [TS_W-1:0] spacing;
        len = TS_W'(cfg_train_len[b*LEN_W+:LEN_W]);
        spacing = TS_W'(cfg_train_spacing);
        if (spacing < len + 64) spacing = len + 64;
        want_first[b] <= treq_start;
        want_last[b]  <= treq_start + spacing + len + 14;
      end
    end
  end

  for (genvar b = 0; b < N_BEAM; b++) begin : g_interval
    a_known_late :
    assert property (disable iff (!rst_n || $sampled(|(~rst_n_past[5:1] & rst_n_past[6:2]))) $rose(iv_known[b]) |-> $past(lane_start[b], 5))
    else $error("interval of beam %0d known without a take five cycles before", b);

    a_known_open :
    assert property (disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) iv_known[b] |-> $past(lane_open[b]))
    else $error("interval of beam %0d known after its window closed", b);

    wire placed = iv_before[b*TS_W+:TS_W] == want_first[b] - 1 &&
        iv_last[b*TS_W+:TS_W] == want_last[b] && iv_after[b*TS_W+:TS_W] == want_last[b] + 1;

    a_interval :
    assert property (disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) $rose(iv_known[b]) |-> placed)
    else $error("interval of beam %0d does not run from T0 to T0 + SP + L + 14", b);

    // Discard an open window once, report nothing of it afterwards and count the skip
    a_discard_once :
    assert property (discard_now[b] |-> apply_hit[b] && lane_open[b] && !discarded_reg[b]);

    a_discard_res :
    assert property (disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) res_valid && res_beam == b |-> !$past(discarded_reg[b] || discard_now[b]))
    else $error("res_valid of beam %0d after its window was discarded", b);

    a_discard_meas :
    assert property (disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) meas_valid && meas_beam == b |-> !$past(discarded_reg[b] || discard_now[b]))
    else $error("meas_valid of beam %0d after its window was discarded", b);

    a_discard_busy :
    assert property (disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) discard_now[b] && !resolved_reg[b] && !(res_valid_reg && res_beam_reg == b) &&
                     !ctl_rst |=> !busy_reg[b])
    else $error("beam %0d still busy after a discard before its result", b);
  end

  a_discard_skip :
  assert property (disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) discard_now != '0 |=> ev_train_skip)
  else $error("discard without TRAIN_SKIP");

  c_discard :
  cover property (discard_now != '0);

  c_conflict :
  cover property (ev_slot_conflict);

  c_skip :
  cover property (ev_train_skip);

  c_res_back_to_back :
  cover property (disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) res_valid ##1 res_valid);

  c_trn_wait :
  cover property (trn_win_req && slot_lane_busy[trn_slot]);

endmodule

bind lsbf_correlator lsbf_correlator_sva #(
    .N_ELEM(N_ELEM),
    .N_BEAM(N_BEAM),
    .N_TAP (N_TAP)
) u_correlator_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctl_rst          (ctl_rst),
    .treq_valid       (treq_valid),
    .treq_ready       (treq_ready),
    .x_ts             (x_ts),
    .r_ts             (r_ts),
    .r_valid          (r_valid),
    .lane_start       (lane_start),
    .lane_open        (lane_open),
    .lane_holds       (lane_holds),
    .lane_slot_reg    (lane_slot_reg),
    .busy_reg         (busy_reg),
    .feed_rd_en       (feed_rd_en),
    .row_wr_en        (row_wr_en),
    .snap_rd_en       (snap_rd_en),
    .solver_rd_reg    (solver_rd_reg),
    .solver_beam_reg  (solver_beam_reg),
    .trn_granted      (trn_granted),
    .trn_slot         (trn_slot),
    .slot_lane_busy   (slot_lane_busy),
    .trn_win_req      (trn_win_req),
    .trn_win_ack      (trn_win_ack),
    .snp_win_req      (snp_win_req),
    .snp_win_ack      (snp_win_ack),
    .recip_req        (recip_req),
    .recip_out_valid  (recip_out_valid),
    .recip_ack        (recip_ack),
    .res_valid        (res_valid),
    .res_beam         (res_beam),
    .meas_valid       (meas_valid),
    .meas_beam        (meas_beam),
    .ev_train_skip    (ev_train_skip),
    .ev_slot_conflict (ev_slot_conflict),
    .treq_start       (treq_start),
    .cfg_train_len    (cfg_train_len),
    .cfg_train_spacing(cfg_train_spacing),
    .resolved_reg     (resolved_reg),
    .res_valid_reg    (res_valid_reg),
    .res_beam_reg     (res_beam_reg),
    .apply_hit        (apply_hit),
    .discard_now      (discard_now),
    .discarded_reg    (discarded_reg),
    .iv_known         (iv_known),
    .iv_before        (iv_before),
    .iv_last          (iv_last),
    .iv_after         (iv_after)
);
