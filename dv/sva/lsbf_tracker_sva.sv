// Doppler tracker checker

`include "lsbf_defs.vh"

module lsbf_tracker_sva #(
    parameter N_BEAM = 4
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               ctl_rst,
    input logic [             `LSBF_TS_W-1:0] ts_now,
    input logic                               load_pending,
    input logic                               req_valid,
    input logic                               req_ready,
    input logic [           `LSBF_KIND_W-1:0] req_kind,
    input logic [                        1:0] req_beam,
    input logic                               req_imm,
    input logic [             `LSBF_TS_W-1:0] req_ts,
    input logic [           `LSBF_DATA_W-1:0] req_arg0,
    input logic [           `LSBF_DATA_W-1:0] req_arg1,
    input logic [`LSBF_TRK_MODE_W*N_BEAM-1:0] trk_mode,
    input logic [                 N_BEAM-1:0] noted,
    input logic [                 N_BEAM-1:0] check_reg,
    input logic [             `LSBF_TS_W-1:0] check_ts_reg,
    input logic [                 N_BEAM-1:0] move_reg,
    input logic                               job_start,
    input logic [                        1:0] pick_beam,
    input logic [                 N_BEAM-1:0] iv_known,
    input logic [      `LSBF_TS_W*N_BEAM-1:0] iv_before,
    input logic [      `LSBF_TS_W*N_BEAM-1:0] iv_last,
    input logic [      `LSBF_TS_W*N_BEAM-1:0] iv_after
);

  localparam int D_MIN = `LSBF_D_MIN;

  logic quiet;
  assign quiet = !rst_n || ctl_rst;

  // Keep the reset history for the disable conditions. Only the first cycle of a reset is
  // left out of a check, because its registers still hold their values from before it, while
  // the later ones hold reset values and are checked into the first cycle after the reset.
  logic [2:1] rst_n_past;

  always_ff @(posedge clk) begin
    rst_n_past <= {rst_n_past[1], rst_n};
  end

  // Hold a load and its fields until taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (quiet || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
      req_valid && !req_ready |=> req_valid && $stable(
      req_beam
  ) && $stable(
      req_ts
  ) && $stable(
      req_arg0
  ) && $stable(
      req_arg1
  ));

  // Post only timed NCO loads, never into a pending timestamp load
  a_req_kind :
  assert property (@(posedge clk) disable iff (quiet)
      req_valid |-> req_kind == `LSBF_KIND_NCO && !req_imm && req_beam < N_BEAM);

  a_req_lead :
  assert property (@(posedge clk) disable iff (quiet) req_valid |-> req_ts >= ts_now + D_MIN);

  a_req_not_in_load :
  assert property (@(posedge clk) disable iff (quiet || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) $rose(req_valid) |-> !$past(load_pending));

  // Keep every mode code defined
  generate
    for (genvar b = 0; b < N_BEAM; b++) begin : g_beam
      a_mode_code :
      assert property (@(posedge clk) disable iff (!rst_n) trk_mode[2*b+:2] != 2'd3);
    end
  endgenerate

  // Post a load outside the interval its check found, at the first tag after it when inside
  localparam int TS_W = `LSBF_TS_W;

  logic [N_BEAM-1:0] seen_known;
  logic [N_BEAM-1:0] seen_inside;
  logic [TS_W-1:0] seen_first[N_BEAM];
  logic [TS_W-1:0] seen_last[N_BEAM];

  always_ff @(posedge clk) begin
    if (quiet) begin
      seen_known  <= '0;
      seen_inside <= '0;
    end else begin
      for (int b = 0; b < N_BEAM; b++) begin
        if (check_reg[b] && !noted[b]) begin
          seen_known[b] <= iv_known[b];
          seen_first[b] <= iv_before[b*TS_W+:TS_W] + 1'b1;
          seen_last[b] <= iv_last[b*TS_W+:TS_W];
          seen_inside[b] <= iv_known[b] && check_ts_reg > iv_before[b*TS_W+:TS_W] &&
              check_ts_reg <= iv_last[b*TS_W+:TS_W];
        end
      end
    end
  end

  // Keep the check of the load a job takes
  logic job_known;
  logic job_inside;
  logic [TS_W-1:0] job_first;
  logic [TS_W-1:0] job_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_known  <= 1'b0;
      job_inside <= 1'b0;
    end else if (job_start) begin
      job_known  <= seen_known[pick_beam];
      job_inside <= seen_inside[pick_beam];
      job_first  <= seen_first[pick_beam];
      job_last   <= seen_last[pick_beam];
    end
  end

  a_req_outside :
  assert property (@(posedge clk) disable iff (quiet)
      req_valid && req_ready && job_known |-> req_ts < job_first || req_ts > job_last)
  else
    $error(
        "beam %0d load for %0d inside its interval %0d to %0d",
        $sampled(
            req_beam
        ),
        $sampled(
            req_ts
        ),
        $sampled(
            job_first
        ),
        $sampled(
            job_last
        )
    );

  a_req_moved :
  assert property (@(posedge clk) disable iff (quiet)
      req_valid && req_ready && job_inside |-> req_ts == job_last + 1'b1)
  else
    $error(
        "beam %0d load moved to %0d, not past its interval", $sampled(req_beam), $sampled(req_ts)
    );

  a_move_checked :
  assert property (@(posedge clk) disable iff (quiet || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) (move_reg & ~$past(check_reg)) == '0);

  c_moved :
  cover property (@(posedge clk) disable iff (quiet) move_reg != '0);

  c_load :
  cover property (@(posedge clk) req_valid && req_ready);

endmodule

bind lsbf_tracker lsbf_tracker_sva #(
    .N_BEAM(N_BEAM)
) u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .ctl_rst     (ctl_rst),
    .ts_now      (ts_now),
    .load_pending(load_pending),
    .req_valid   (req_valid),
    .req_ready   (req_ready),
    .req_kind    (req_kind),
    .req_beam    (req_beam),
    .req_imm     (req_imm),
    .req_ts      (req_ts),
    .req_arg0    (req_arg0),
    .req_arg1    (req_arg1),
    .trk_mode    (trk_mode),
    .noted       (noted),
    .check_reg   (check_reg),
    .check_ts_reg(check_ts_reg),
    .move_reg    (move_reg),
    .job_start   (job_start),
    .pick_beam   (pick_beam),
    .iv_known    (iv_known),
    .iv_before   (iv_before),
    .iv_last     (iv_last),
    .iv_after    (iv_after)
);
