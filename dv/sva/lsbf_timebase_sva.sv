// Time base checker

`include "lsbf_defs.vh"

`ifdef FORMAL
// The proof takes only the restated rules, so some ports and constants stay unread
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
`endif
module lsbf_timebase_sva (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         frame_sync,
    input logic [`LSBF_FRAME_LEN_W-1:0] cfg_frame_len,
    input logic [       `LSBF_TS_W-1:0] cfg_load_value,
    input logic                         load_arm,
    input logic [       `LSBF_TS_W-1:0] ts_now,
    input logic                         load_pending,
    input logic                         load_done,
    input logic                         load_soon,
    input logic [       `LSBF_TS_W-1:0] load_delta,
    input logic                         frame_boundary,
    input logic [       `LSBF_TS_W-1:0] frame_last,
    input logic [       `LSBF_TS_W-1:0] frame_next
);

  localparam int TS_W = `LSBF_TS_W;
  localparam int D_LOAD = `LSBF_D_LOAD;

  logic running_q;
  logic [TS_W-1:0] load_value_q;

  // Mark cycles whose previous cycle was out of reset, which also leaves only
  // the first cycle of a reset out of the checks below
  always_ff @(posedge clk) begin
    running_q <= rst_n;
  end

  // Keep the value armed at the sync that starts a load
  always_ff @(posedge clk) begin
    if (frame_sync && load_arm && !load_pending) begin
      load_value_q <= cfg_load_value;
    end
  end

`ifndef FORMAL
  // Check the count
  a_start_at_zero :
  assert property (@(posedge clk) rst_n && !running_q |-> ts_now == '0);

  a_step_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && !load_done |-> ts_now == $past(
      ts_now
  ) + 1'b1);

  a_load_jump :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && load_done |-> ts_now == $past(
      ts_now
  ) + 1'b1 + load_delta);

  // Check the armed load
  a_load_start :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && $rose(
      load_pending
  ) |-> $past(
      frame_sync && load_arm
  ));

  a_load_starts :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(running_q)))
      frame_sync && load_arm && !load_pending |=> load_pending);

  a_load_window :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(running_q)))
      !load_pending ##1 load_pending |->
      (load_pending && !load_done) [* D_LOAD - 1] ##1 (load_pending && load_done) ##1 !load_pending);

  // Warn of the load cycle exactly one cycle ahead
  a_load_soon :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(running_q))) load_soon |=> load_done);

  a_load_soon_before :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && load_done |-> $past(load_soon));

  a_load_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_done |-> ts_now == load_value_q + TS_W'(D_LOAD));

  a_done_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |-> load_pending);

  // Check the frame boundaries
  a_boundary_last :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && frame_boundary && !$rose(
      load_pending
  ) |-> frame_last == $past(
      ts_now
  ));

  a_boundary_next :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && frame_boundary && !$rose(
      load_pending
  ) |-> frame_next == $past(
      ts_now
  ) + TS_W'($past(
      cfg_frame_len
  )));

  a_load_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && $rose(
      load_pending
  ) |-> frame_boundary && frame_last == $past(
      cfg_load_value
  ));

  a_load_next :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(running_q)))
      load_done |=> frame_next == frame_last + TS_W'($past(
      cfg_frame_len
  )));

  a_no_boundary_pending :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(running_q))) load_pending |=> !frame_boundary);

  a_sync_is_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(running_q)))
      frame_sync && !load_pending |=> frame_boundary);

`else
  logic past_valid_q;
  logic [TS_W-1:0] now_q;

  // Keep the previous cycle for the proof
  always_ff @(posedge clk) begin
    past_valid_q <= rst_n;
    now_q <= ts_now;
  end

  // Restate the count rules for the proof
  always_ff @(posedge clk) begin
    if (rst_n) begin
      f_done_in_window : assert (!load_done || load_pending);
      if (!past_valid_q) begin
        f_start_at_zero : assert (ts_now == '0);
      end else if (load_done) begin
        f_load_jump : assert (ts_now == now_q + 1'b1 + load_delta);
      end else begin
        f_step_by_one : assert (ts_now == now_q + 1'b1);
      end
    end
  end
`endif

endmodule
`ifdef FORMAL
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
`endif

bind lsbf_timebase lsbf_timebase_sva u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .frame_sync    (frame_sync),
    .cfg_frame_len (cfg_frame_len),
    .cfg_load_value(cfg_load_value),
    .load_arm      (load_arm),
    .ts_now        (ts_now),
    .load_pending  (load_pending),
    .load_done     (load_done),
    .load_soon     (load_soon),
    .load_delta    (load_delta),
    .frame_boundary(frame_boundary),
    .frame_last    (frame_last),
    .frame_next    (frame_next)
);
