// Geometry predictor checker

`include "lsbf_defs.vh"

module lsbf_geometry_sva #(
    parameter int N_BEAM = 4,
    parameter int N_MAST = 64
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ctl_rst,
    input logic                        s_nav_tready,
    input logic                        win_req,
    input logic                        win_ack,
    input logic                        win_err,
    input logic                        geo_valid,
    input logic                        geo_stale,
    input logic                        geo_alarm,
    input logic [`LSBF_MAST_IDX_W-1:0] geo_mast_cur,
    input logic                        ev_nav_reject,
    input logic                        ev_nav_stale,
    input logic                        ev_nav_alarm,
    input logic                        pred_en,
    input logic                        win_read_en,
    input logic                        win_write_en,
    input logic                        tick
);

  localparam int PERIOD = `LSBF_GEO_PERIOD;

  default clocking cb @(posedge clk);
  endclocking

  logic req_first;

  // Mark the first cycle of a window request
  always_ff @(posedge clk) begin
    if (!rst_n) req_first <= 1'b1;
    else req_first <= !win_req || win_ack;
  end

  // Keep the reset history for the disable conditions. Only the first cycle of a reset is
  // left out of a check, because its registers still hold their values from before it, while
  // the later ones hold reset values and are checked into the first cycle after the reset.
  logic [2:1] rst_n_past;

  always_ff @(posedge clk) begin
    rst_n_past <= {rst_n_past[1], rst_n};
  end

  // Refuse records while the unit is in reset
  a_ready_in_reset :
  assert property (!rst_n || ctl_rst |-> !s_nav_tready)
  else $error("s_nav_tready high while the predictor is in reset");

  a_ready_after_reset :
  assert property (rst_n && !ctl_rst && $past(rst_n) |-> s_nav_tready)
  else $error("s_nav_tready low while the predictor runs");

  // Answer each request once, never in its first cycle
  a_ack_in_request :
  assert property (disable iff (!rst_n) win_ack |-> win_req && !req_first)
  else $error("mast window acknowledged outside a request or in its first cycle");

  a_err_with_ack :
  assert property (disable iff (!rst_n) win_err |-> win_ack)
  else $error("mast window error without acknowledge");

  a_ack_bound :
  assert property (disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) win_req && req_first |-> ##[1:N_BEAM+4] win_ack)
  else $error("mast window request waited too long");

  // Give the predictor the RAM, and never two users in one cycle
  a_ram_one_user :
  assert property (disable iff (!rst_n) !(pred_en && (win_read_en || win_write_en)))
  else $error("predictor and window use the mast table in one cycle");

  a_tick_reads :
  assert property (disable iff (!rst_n) tick |-> pred_en)
  else $error("tick without a table read");

  // Publish at most once a period
  a_valid_pulse :
  assert property (disable iff (!rst_n || ctl_rst || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) geo_valid |=> !geo_valid [* PERIOD - 1])
  else $error("predictions published twice within a period");

  // Raise events on the rising condition only
  a_stale_event :
  assert property (disable iff (!rst_n || ctl_rst || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) ev_nav_stale |-> geo_stale && !$past(geo_stale))
  else $error("stale event without a rising stale flag");

  a_stale_rise :
  assert property (disable iff (!rst_n || ctl_rst) geo_stale && !$past(
      geo_stale
  ) && $past(
      rst_n
  ) && !$past(
      ctl_rst
  ) |-> ev_nav_stale)
  else $error("stale flag rose without its event");

  a_alarm_event :
  assert property (disable iff (!rst_n || ctl_rst || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) ev_nav_alarm |-> geo_alarm && !$past(geo_alarm))
  else $error("alarm event without a rising alarm flag");

  a_events_known :
  assert property (disable iff (!rst_n) !$isunknown(
      {ev_nav_reject, ev_nav_stale, ev_nav_alarm, geo_valid, geo_stale, geo_alarm}
  ))
  else $error("unknown event or flag of the geometry predictor");

  // Keep the mast index inside the table
  a_index_range :
  assert property (disable iff (!rst_n) geo_mast_cur < N_MAST)
  else $error("mast index %0d beyond the table", geo_mast_cur);

  c_reject :
  cover property (ev_nav_reject);

  c_window_waits :
  cover property (win_req && req_first && pred_en);

  c_alarm :
  cover property (ev_nav_alarm);

endmodule

bind lsbf_geometry lsbf_geometry_sva #(
    .N_BEAM(N_BEAM),
    .N_MAST(N_MAST)
) u_geometry_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctl_rst      (ctl_rst),
    .s_nav_tready (s_nav_tready),
    .win_req      (win_req),
    .win_ack      (win_ack),
    .win_err      (win_err),
    .geo_valid    (geo_valid),
    .geo_stale    (geo_stale),
    .geo_alarm    (geo_alarm),
    .geo_mast_cur (geo_mast_cur),
    .ev_nav_reject(ev_nav_reject),
    .ev_nav_stale (ev_nav_stale),
    .ev_nav_alarm (ev_nav_alarm),
    .pred_en      (pred_en),
    .win_read_en  (win_read_en),
    .win_write_en (win_write_en),
    .tick         (tick)
);

// The register window checker shares this file with its bind
/* verilator lint_off DECLFILENAME */
module lsbf_regs_nav_sva (
    input logic clk,
    input logic rst_n,
    input logic win_req,
    input logic win_ack,
    input logic win_err,
    input logic mast_load
);
  /* verilator lint_on DECLFILENAME */

  default clocking cb @(posedge clk);
  endclocking

  logic req_first;

  always_ff @(posedge clk) begin
    if (!rst_n) req_first <= 1'b1;
    else req_first <= !win_req || win_ack;
  end

  // Answer plain registers in the second cycle of the request
  a_ack_second :
  assert property (disable iff (!rst_n) win_req && req_first |=> win_ack)
  else $error("nav register window did not answer in the second cycle");

  a_ack_in_request :
  assert property (disable iff (!rst_n) win_ack |-> win_req && !req_first)
  else $error("nav register window acknowledged outside a request");

  a_err_with_ack :
  assert property (disable iff (!rst_n) win_err |-> win_ack)
  else $error("nav register error without acknowledge");

  a_load_with_ack :
  assert property (disable iff (!rst_n) mast_load |-> win_ack && !win_err)
  else $error("mast index load outside an accepted write");

endmodule

bind lsbf_regs_nav lsbf_regs_nav_sva u_regs_nav_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .win_req  (win_req),
    .win_ack  (win_ack),
    .win_err  (win_err),
    .mast_load(mast_load)
);

// Shared multiplier checker
/* verilator lint_off DECLFILENAME */
module lsbf_geo_mul_share_sva #(
    parameter int N_OP = 2
) (
    input logic            clk,
    input logic            rst_n,
    input logic [N_OP-1:0] req_valid
);
  /* verilator lint_on DECLFILENAME */

  // Keep the steps that share a multiplier apart
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_valid))
  else $error("two steps request a shared multiplier in one cycle: %b", req_valid);

endmodule

bind lsbf_geo_mul_share lsbf_geo_mul_share_sva #(
    .N_OP(N_OP)
) u_mul_share_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(req_valid)
);
