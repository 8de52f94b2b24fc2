// Handover scheduler checker

`include "lsbf_defs.vh"

module lsbf_handover_sva #(
    parameter N_BEAM = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             ctl_rst,
    input logic                             ctrl_auto,
    input logic [           `LSBF_TS_W-1:0] ts_now,
    input logic                             epoch_now,
    input logic                             load_pending,
    input logic                             load_done,
    input logic                             req_valid,
    input logic                             req_ready,
    input logic [         `LSBF_KIND_W-1:0] req_kind,
    input logic [                      1:0] req_beam,
    input logic                             req_imm,
    input logic [           `LSBF_TS_W-1:0] req_ts,
    input logic [         `LSBF_DATA_W-1:0] req_arg0,
    input logic                             req_epoch,
    input logic                             treq_valid,
    input logic                             treq_ready,
    input logic [                      1:0] treq_beam,
    input logic [           `LSBF_TS_W-1:0] treq_start,
    input logic [               N_BEAM-1:0] resteer_req,
    input logic [               N_BEAM-1:0] ho_discard,
    input logic [`LSBF_SHADOW_W*N_BEAM-1:0] shadow_state,
    input logic [               N_BEAM-1:0] train_busy,
    input logic [               N_BEAM-1:0] beam_mast_valid,
    input logic                             active_reg,
    input logic                             commit_pending_reg,
    input logic [           `LSBF_TS_W-1:0] decide_ts_reg
);

  localparam int D_MIN = `LSBF_D_MIN;
  localparam int WIN_LEAD = `LSBF_HO_WIN_LEAD;

  logic quiet;
  assign quiet = !rst_n || ctl_rst || !ctrl_auto;

  // Keep the reset history for the disable conditions. Only the first cycle of a reset is
  // left out of a check, because its registers still hold their values from before it, while
  // the later ones hold reset values and are checked into the first cycle after the reset.
  logic [2:1] rst_n_past;

  always_ff @(posedge clk) begin
    rst_n_past <= {rst_n_past[1], rst_n};
  end

  // Hold a request and its fields until taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (quiet || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
      req_valid && !req_ready |=> req_valid && $stable(
      req_kind
  ) && $stable(
      req_beam
  ) && $stable(
      req_imm
  ) && $stable(
      req_ts
  ) && $stable(
      req_arg0
  ));

  a_treq_hold :
  assert property (@(posedge clk) disable iff (quiet || load_done || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
      treq_valid && !treq_ready |=> treq_valid && $stable(
      treq_beam
  ) && $stable(
      treq_start
  ));

  // Post nothing that a pending load could land in the old time base
  a_req_not_in_load :
  assert property (@(posedge clk) disable iff (quiet || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) $rose(req_valid) |-> !$past(load_pending));

  // Give every timed command the lead the sequencer needs
  a_req_lead :
  assert property (@(posedge clk) disable iff (quiet)
      req_valid && !req_imm |-> req_ts >= ts_now + D_MIN);

  a_treq_lead :
  assert property (@(posedge clk) disable iff (quiet || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) $rose(
      treq_valid
  ) |-> treq_start >= ts_now + WIN_LEAD - 1);

  // Have the correlator take a window in the cycle it is presented, so its interval is known
  // before an immediate swap judged ahead of it could reach T0
  a_treq_taken :
  assert property (@(posedge clk) disable iff (quiet || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) $rose(treq_valid) |-> treq_ready);

  // Swap one beam at a time, never a reserved kind
  a_swap_mask :
  assert property (@(posedge clk) disable iff (quiet)
      req_valid && req_kind == `LSBF_KIND_SWAP |-> req_arg0 == (32'd1 << req_beam));

  // Time a swap only for the boundary of the queued handover
  a_swap_timed :
  assert property (@(posedge clk) disable iff (quiet)
      req_valid && req_kind == `LSBF_KIND_SWAP && !req_imm |->
      commit_pending_reg && req_ts == decide_ts_reg);

  a_kind :
  assert property (@(posedge clk) disable iff (quiet)
      req_valid |-> req_kind == `LSBF_KIND_SWAP || req_kind == `LSBF_KIND_MAP);

  // Discard only a ready shadow, re-steer only an idle one with a mast
  generate
    for (genvar b = 0; b < N_BEAM; b++) begin : g_beam
      a_discard_ready :
      assert property (@(posedge clk) disable iff (quiet)
          ho_discard[b] |-> shadow_state[2*b+:2] == `LSBF_SHADOW_READY);

      a_resteer_mast :
      assert property (@(posedge clk) disable iff (quiet)
          resteer_req[b] |-> beam_mast_valid[b] && active_reg);

      a_resteer_free :
      assert property (@(posedge clk) disable iff (quiet || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) resteer_req[b] |-> $past(
          shadow_state[2*b+:2]
      ) == `LSBF_SHADOW_FREE && !$past(
          train_busy[b]
      ));

      // Never re-steer a beam in the cycle its window is requested
      a_resteer_window :
      assert property (@(posedge clk) disable iff (quiet || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) resteer_req[b] |-> !$past(
          treq_valid && treq_beam == b
      ));
    end
  endgenerate

  // Serve masts only while active
  a_mast_active :
  assert property (@(posedge clk) disable iff (!rst_n) beam_mast_valid != '0 |-> active_reg);

  // Stamp a command with the epoch of the cycle that formed it, and hold it
  a_req_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) $rose(req_valid) |-> req_epoch == $past(
      epoch_now
  ));
  a_req_epoch_hold :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) req_valid && !req_ready |=> $stable(
      req_epoch
  ));

  c_window :
  cover property (@(posedge clk) treq_valid && treq_ready);
  c_swap :
  cover property (@(posedge clk) req_valid && req_ready && req_kind == `LSBF_KIND_SWAP);
  c_map :
  cover property (@(posedge clk) req_valid && req_ready && req_kind == `LSBF_KIND_MAP);

endmodule

bind lsbf_handover lsbf_handover_sva #(
    .N_BEAM(N_BEAM)
) u_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_rst           (ctl_rst),
    .ctrl_auto         (ctrl_auto),
    .ts_now            (now_cur_reg),
    .epoch_now         (epoch_cur_reg),
    .load_pending      (load_pending),
    .load_done         (load_done),
    .req_valid         (req_valid),
    .req_ready         (req_ready),
    .req_kind          (req_kind),
    .req_beam          (req_beam),
    .req_imm           (req_imm),
    .req_ts            (req_ts),
    .req_arg0          (req_arg0),
    .req_epoch         (req_epoch),
    .treq_valid        (treq_valid),
    .treq_ready        (treq_ready),
    .treq_beam         (treq_beam),
    .treq_start        (treq_start),
    .resteer_req       (resteer_req),
    .ho_discard        (ho_discard),
    .shadow_state      (shadow_state),
    .train_busy        (train_busy),
    .beam_mast_valid   (beam_mast_valid),
    .active_reg        (active_reg),
    .commit_pending_reg(commit_pending_reg),
    .decide_ts_reg     (decide_ts_reg)
);
