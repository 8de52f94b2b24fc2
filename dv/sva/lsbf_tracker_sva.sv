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
    input logic [`LSBF_TRK_MODE_W*N_BEAM-1:0] trk_mode
);

  localparam int D_MIN = `LSBF_D_MIN;

  logic quiet;
  assign quiet = !rst_n || ctl_rst;

  // Hold a load and its fields until taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (quiet)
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
  assert property (@(posedge clk) disable iff (quiet) $rose(req_valid) |-> !$past(load_pending));

  // Keep every mode code defined
  generate
    for (genvar b = 0; b < N_BEAM; b++) begin : g_beam
      a_mode_code :
      assert property (@(posedge clk) disable iff (!rst_n) trk_mode[2*b+:2] != 2'd3);
    end
  endgenerate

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
    .trk_mode    (trk_mode)
);
