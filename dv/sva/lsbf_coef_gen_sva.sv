// Coefficient generator checker

`include "lsbf_defs.vh"

module lsbf_coef_gen_sva #(
    parameter int N_ELEM = 16,
    parameter int N_BEAM = 4,
    parameter int N_TAP  = 3
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             ctl_rst,
    input logic [`LSBF_SHADOW_W*N_BEAM-1:0] shadow_state,
    input logic                             gen_wr_en,
    input logic [                      1:0] gen_wr_beam,
    input logic [                      4:0] gen_wr_elem,
    input logic [                      2:0] gen_wr_tap,
    input logic [        `LSBF_FIELD_W-1:0] gen_wr_field,
    input logic                             gen_w_rd_en,
    input logic [                      1:0] gen_w_rd_beam,
    input logic                             gen_h_rd_en,
    input logic [                      1:0] gen_h_rd_beam,
    input logic [               N_BEAM-1:0] gen_hold,
    input logic [               N_BEAM-1:0] gen_ready,
    input logic [               N_BEAM-1:0] gen_busy,
    input logic [               N_BEAM-1:0] gen_claim,
    input logic                             ev_weights_ready,
    input logic                             abort,
    input logic                             peak_at_prod,
    input logic                             write_at_prod
);

  localparam int N_ITEM = N_ELEM * N_TAP;

  logic [N_BEAM-1:0] free;
  logic coef_write;
  logic shift_write;
  logic gain_write;
  int writes;
  logic shift_seen;
  int next_elem;
  int next_tap;

  for (genvar b = 0; b < N_BEAM; b++) begin : g_free
    assign free[b] = shadow_state[2*b+:2] == `LSBF_SHADOW_FREE;
  end

  assign coef_write  = gen_wr_en && gen_wr_field == `LSBF_FIELD_COEF;
  assign shift_write = gen_wr_en && gen_wr_field == `LSBF_FIELD_SHIFT;
  assign gain_write  = gen_wr_en && gen_wr_field == `LSBF_FIELD_TXG;

  // Count the writes of the current run and follow their order
  always_ff @(posedge clk) begin
    if (!rst_n || gen_busy == '0) begin
      shift_seen <= 1'b0;
      writes <= 0;
      next_elem <= 0;
      next_tap <= 0;
    end else if (shift_write) begin
      shift_seen <= 1'b1;
    end else if (coef_write) begin
      writes <= writes + 1;
      if (next_tap == N_TAP - 1) begin
        next_tap  <= 0;
        next_elem <= next_elem + 1;
      end else begin
        next_tap <= next_tap + 1;
      end
    end
  end

  // Keep the reset history for the disable conditions. Only the first cycle of a reset is
  // left out of a check, because its registers still hold their values from before it, while
  // the later ones hold reset values and are checked into the first cycle after the reset.
  logic [3:1] rst_n_past;

  always_ff @(posedge clk) begin
    rst_n_past <= {rst_n_past[2:1], rst_n};
  end

  // Check the shadow rule
  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) gen_wr_en |-> free[gen_wr_beam]);

  a_write_busy :
  assert property (@(posedge clk) disable iff (!rst_n) gen_wr_en |-> gen_busy[gen_wr_beam]);

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_write |-> int'(gen_wr_elem) == next_elem && int'(gen_wr_tap) == next_tap);

  a_field_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_wr_en |-> gen_wr_field <= `LSBF_FIELD_TXG);

  a_shift_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_write |-> free[gen_wr_beam] && gen_busy[gen_wr_beam] && writes == N_ITEM);

  a_gain_after_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
      gain_write |-> shift_seen && gen_busy[gen_wr_beam] && writes == N_ITEM);

  a_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) (gen_ready & ~free) == '0);

  // Put the gain on the port in the cycle before the ready mark
  a_ready_after_gain :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) gen_ready != '0 |-> $past(gain_write));

  a_gain_then_ready :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
      gain_write |=> gen_ready != '0 || abort || ctl_rst || $past(abort || ctl_rst));

  a_ready_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gen_ready));

  a_ready_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (gen_ready & ~gen_busy) == '0);

  a_busy_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gen_busy));

  a_event :
  assert property (@(posedge clk) disable iff (!rst_n) ev_weights_ready == (gen_ready != '0));

  // Hold only free shadows, from the start cycle of a run on
  for (genvar b = 0; b < N_BEAM; b++) begin : g_hold
    a_hold_free :
    assert property (@(posedge clk) disable iff (!rst_n) gen_busy[b] || gen_claim[b] |-> free[b]);

    a_start_claimed :
    assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) $rose(gen_busy[b]) |-> $past(gen_claim[b]));
  end

  // Stop on a control-plane reset, letting the write already on the port finish
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_rst |-> gen_ready == '0);

  a_reset_no_write :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) ctl_rst |=> !gen_wr_en);

  a_reset_idle :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) ctl_rst |=> gen_busy == '0);

  // Read weights only under a hold that was already high in the cycle before
  logic [N_BEAM-1:0] hold_q;
  logic [1:0] w_rd_beam_q;

  always_ff @(posedge clk) begin
    hold_q <= gen_hold;
    w_rd_beam_q <= gen_w_rd_beam;
  end

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2])))
      gen_w_rd_en |-> gen_hold[gen_w_rd_beam] && hold_q[gen_w_rd_beam]);

  a_hold_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) gen_w_rd_en |=> gen_hold[w_rd_beam_q]);

  a_hold_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gen_hold));

  a_read_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_h_rd_en || gen_w_rd_en |-> gen_busy != '0);

  a_read_one_beam :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_h_rd_en && gen_w_rd_en |-> gen_h_rd_beam == gen_w_rd_beam);

  // The normalization of a bank is final before its first write item is scaled
  a_norm_settled :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(|(~rst_n_past[2:1] & rst_n_past[3:2]))) write_at_prod |-> !$past(
      peak_at_prod, 1
  ) && !$past(
      peak_at_prod, 2
  ));

endmodule

bind lsbf_coef_gen lsbf_coef_gen_sva #(
    .N_ELEM(N_ELEM),
    .N_BEAM(N_BEAM),
    .N_TAP (N_TAP)
) u_coef_gen_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctl_rst         (ctl_rst),
    .shadow_state    (shadow_state),
    .gen_wr_en       (gen_wr_en),
    .gen_wr_beam     (gen_wr_beam),
    .gen_wr_elem     (gen_wr_elem),
    .gen_wr_tap      (gen_wr_tap),
    .gen_wr_field    (gen_wr_field),
    .gen_w_rd_en     (gen_w_rd_en),
    .gen_w_rd_beam   (gen_w_rd_beam),
    .gen_h_rd_en     (gen_h_rd_en),
    .gen_h_rd_beam   (gen_h_rd_beam),
    .gen_hold        (gen_hold),
    .gen_ready       (gen_ready),
    .gen_busy        (gen_busy),
    .gen_claim       (gen_claim),
    .ev_weights_ready(ev_weights_ready),
    .abort           (abort),
    .peak_at_prod    (peak_at_prod),
    .write_at_prod   (write_at_prod)
);
