// Shared beam state checker

`include "lsbf_defs.vh"

`ifdef FORMAL
// The proof takes only the restated rules, so some ports and constants stay unread
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
`endif
module lsbf_beam_state_sva #(
    parameter N_BEAM = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             ctl_free,
    input logic                             sw_ctrl_we,
    input logic [                      3:0] sw_ready,
    input logic [                      3:0] sw_discard,
    input logic                             sw_ctrl_err,
    input logic [               N_BEAM-1:0] gen_ready,
    input logic [               N_BEAM-1:0] gen_hold,
    input logic [               N_BEAM-1:0] ho_discard,
    input logic [               N_BEAM-1:0] swap_queued,
    input logic [               N_BEAM-1:0] swap_cancel,
    input logic [               N_BEAM-1:0] apply_swap,
    input logic                             apply_map,
    input logic [          `LSBF_MAP_W-1:0] apply_map_word,
    input logic [               N_BEAM-1:0] master_sel,
    input logic [`LSBF_SHADOW_W*N_BEAM-1:0] shadow_state,
    input logic [          `LSBF_MAP_W-1:0] beam_map,
    input logic                             swap_done
);

  localparam int SHADOW_W = `LSBF_SHADOW_W;
  localparam int GUARD_LEN = `LSBF_GUARD_LEN;
  localparam int MAP_PORTS = 4;
  localparam logic [3:0] CTRL_RESERVED = 4'(~((32'd1 << N_BEAM) - 1));

  localparam logic [SHADOW_W-1:0] FREE = `LSBF_SHADOW_FREE;
  localparam logic [SHADOW_W-1:0] READY = `LSBF_SHADOW_READY;
  localparam logic [SHADOW_W-1:0] QUEUED = `LSBF_SHADOW_QUEUED;
  localparam logic [SHADOW_W-1:0] GUARD = `LSBF_SHADOW_GUARD;

  logic [N_BEAM-1:0] ctrl_bad;
  logic [`LSBF_MAP_W-1:0] map_unused;


  // Mark the reserved map bits and the fields of ports that are not built
  always_comb begin
    map_unused = 28'h000_F000;
    for (int p = N_BEAM; p < MAP_PORTS; p++) begin
      map_unused[2*p+:2] = 2'b11;
      map_unused[8+p] = 1'b1;
      map_unused[16+2*p+:2] = 2'b11;
      map_unused[24+p] = 1'b1;
    end
  end

`ifndef FORMAL
  // Keep every per-beam signal that a $past or a |=> antecedent reads at module level.
  // Under Verilator 5.052 such a signal is read from the first generate block in every block.
  logic [N_BEAM-1:0][SHADOW_W-1:0] state;
  logic [N_BEAM-1:0] to_ready;
  logic [N_BEAM-1:0] to_free;
  logic [N_BEAM-1:0] swapped;

  // Keep the reset history for the disable conditions. Only the first cycle of a reset is
  // left out of a check, because its registers still hold their values from before it, while
  // the later ones hold reset values and are checked into the first cycle after the reset.
  logic [2:1] rst_n_past;

  always_ff @(posedge clk) begin
    rst_n_past <= {rst_n_past[1], rst_n};
  end

  // Check the control write verdict
  a_err_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) sw_ctrl_err |-> sw_ctrl_we);

  a_err_cause :
  assert property (@(posedge clk) disable iff (!rst_n) sw_ctrl_err |-> ctrl_bad != '0);

  a_reserved_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      sw_ctrl_we && ((sw_ready | sw_discard) & ~CTRL_RESERVED) == '0 |-> !sw_ctrl_err);

  // Check the map
  a_map_hold :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) !apply_map |=> $stable(beam_map));

  a_map_apply :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) apply_map |=> beam_map == ($past(
      apply_map_word
  ) & ~map_unused));

  a_map_unused_zero :
  assert property (@(posedge clk) disable iff (!rst_n) (beam_map & map_unused) == '0);

  a_swap_done :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) 1'b1 |=> swap_done == $past(swapped != '0));

  generate
    for (genvar b = 0; b < N_BEAM; b++) begin : g_beam
      assign state[b] = shadow_state[b*SHADOW_W+:SHADOW_W];
      assign to_ready[b] = gen_ready[b] || (sw_ctrl_we && sw_ready[b] && !gen_hold[b]);
      assign to_free[b] = ho_discard[b] || (sw_ctrl_we && sw_discard[b]) || ctl_free;
      assign swapped[b] = (state[b] == QUEUED) && apply_swap[b];
      assign ctrl_bad[b] = (sw_ready[b] && (state[b] != FREE || gen_hold[b])) ||
          (sw_discard[b] && (state[b] != READY || swap_queued[b]));

      // Allow only the transitions of the shadow table
      a_free_exit :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
          state[b] == FREE |=> state[b] inside {FREE, READY});

      a_ready_exit :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
          state[b] == READY |=> state[b] inside {READY, QUEUED, FREE});

      a_queued_exit :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
          state[b] == QUEUED |=> state[b] inside {QUEUED, GUARD, READY, FREE});

      a_guard_exit :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
          state[b] == GUARD |=> state[b] inside {GUARD, FREE});

      // Tie each transition to its cause
      a_free_to_ready :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
          state[b] == FREE && !ctl_free |=> (state[b] == READY) == $past(
          to_ready[b]
      ));

      a_ready_to_queued :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
          state[b] == READY |=> (state[b] == QUEUED) == $past(
          swap_queued[b]
      ));

      a_ready_to_free :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
          state[b] == READY && !swap_queued[b] |=> (state[b] == FREE) == $past(
          to_free[b]
      ));

      a_queued_to_guard :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
          state[b] == QUEUED |=> (state[b] == GUARD) == $past(
          apply_swap[b]
      ));

      a_queued_to_ready :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
          state[b] == QUEUED && !apply_swap[b] && !ctl_free |=> (state[b] == READY) == $past(
          swap_cancel[b]
      ));

      a_queued_to_free :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
          state[b] == QUEUED && !apply_swap[b] |=> (state[b] == FREE) == $past(
          ctl_free
      ));

      a_guard_length :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
          state[b] != GUARD ##1 state[b] == GUARD |-> state[b] == GUARD [* GUARD_LEN] ##1 state[b] == FREE);

      // Flip the master select only on an applied swap
      a_master_flip :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) master_sel[b] != $past(
          master_sel[b]
      ) |-> $past(
          swapped[b]
      ));

      a_master_flips :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) swapped[b] |=> master_sel[b] != $past(
          master_sel[b]
      ));

      // Hold the control write to the states before the change
      a_err_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          sw_ctrl_we && sw_ready[b] && state[b] != FREE |-> sw_ctrl_err);

      // Never let software mark ready a shadow that the generator holds
      a_err_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          sw_ctrl_we && sw_ready[b] && gen_hold[b] |-> sw_ctrl_err);

      a_held_ready_by_generator :
      assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
          state[b] == FREE && gen_hold[b] |=> state[b] == FREE || $past(
          gen_ready[b]
      ));

      a_err_discard :
      assert property (@(posedge clk) disable iff (!rst_n)
          sw_ctrl_we && sw_discard[b] && (state[b] != READY || swap_queued[b]) |-> sw_ctrl_err);
    end
  endgenerate

`else
  logic past_valid_q;

  // Mark cycles whose previous cycle was out of reset
  always_ff @(posedge clk) begin
    past_valid_q <= rst_n;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      f_map_unused_zero : assert ((beam_map & map_unused) == '0);
      f_err_with_write : assert (!sw_ctrl_err || sw_ctrl_we);
    end
  end

  // Restate the transition rules for the proof
  generate
    for (genvar b = 0; b < N_BEAM; b++) begin : g_formal_beam
      wire [SHADOW_W-1:0] state = shadow_state[b*SHADOW_W+:SHADOW_W];
      logic [SHADOW_W-1:0] state_q;
      logic master_q;
      logic to_ready_q;
      logic to_free_q;
      logic queued_q;
      logic apply_q;
      logic cancel_q;
      logic ctl_q;
      logic [7:0] guard_run_q;

      // Keep the previous cycle and the length of the guard so far
      always_ff @(posedge clk) begin
        state_q    <= state;
        master_q   <= master_sel[b];
        to_ready_q <= gen_ready[b] || (sw_ctrl_we && sw_ready[b] && !gen_hold[b]);
        to_free_q  <= ho_discard[b] || (sw_ctrl_we && sw_discard[b]) || ctl_free;
        queued_q   <= swap_queued[b];
        apply_q    <= apply_swap[b];
        cancel_q   <= swap_cancel[b];
        ctl_q      <= ctl_free;
        if (!rst_n || state != GUARD) begin
          guard_run_q <= '0;
        end else begin
          guard_run_q <= guard_run_q + 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (rst_n && past_valid_q) begin
          f_free_exit : assert (state_q != FREE || state == FREE || (state == READY && to_ready_q));
          f_ready_exit :
          assert (state_q != READY || state == READY || (state == QUEUED && queued_q) ||
                  (state == FREE && to_free_q));
          f_queued_exit :
          assert (state_q != QUEUED || state == QUEUED || (state == GUARD && apply_q) ||
                  (state == READY && cancel_q) || (state == FREE && ctl_q));
          f_guard_exit :
          assert (state_q != GUARD || state == GUARD || (state == FREE && guard_run_q == 8'(GUARD_LEN)));
          f_guard_limit : assert (guard_run_q <= 8'(GUARD_LEN));
          f_master_flip : assert (master_q == master_sel[b] || (state_q == QUEUED && apply_q));
        end
      end
    end
  endgenerate
`endif

endmodule
`ifdef FORMAL
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
`endif

bind lsbf_beam_state lsbf_beam_state_sva #(
    .N_BEAM(N_BEAM)
) u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctl_free      (ctl_free),
    .sw_ctrl_we    (sw_ctrl_we),
    .sw_ready      (sw_ready),
    .sw_discard    (sw_discard),
    .sw_ctrl_err   (sw_ctrl_err),
    .gen_ready     (gen_ready),
    .gen_hold      (gen_hold),
    .ho_discard    (ho_discard),
    .swap_queued   (swap_queued),
    .swap_cancel   (swap_cancel),
    .apply_swap    (apply_swap),
    .apply_map     (apply_map),
    .apply_map_word(apply_map_word),
    .master_sel    (master_sel),
    .shadow_state  (shadow_state),
    .beam_map      (beam_map),
    .swap_done     (swap_done)
);
