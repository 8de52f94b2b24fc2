// Timed command sequencer checker

`include "lsbf_defs.vh"

`ifdef FORMAL
// The proof takes only the restated rules, so some ports and constants stay unread
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
`endif
module lsbf_sequencer_sva #(
    parameter N_BEAM = 4,
    parameter ENT_W  = 133
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               ctl_rst,
    input logic                               ctl_rst_start,
    input logic [             `LSBF_TS_W-1:0] ts_now,
    input logic [             `LSBF_TS_W-1:0] now_apply_reg,
    input logic                               epoch_seq,
    input logic                               frame_sync,
    input logic                               load_arm,
    input logic                               load_pending,
    input logic                               load_done,
    input logic [                        2:0] req_valid,
    input logic [                        2:0] req_ready,
    input logic [                        2:0] req_epoch,
    input logic                               rsp_valid,
    input logic [                        1:0] rsp_src,
    input logic [         `LSBF_REASON_W-1:0] rsp_reason,
    input logic                               rsp_refused,
    input logic [  `LSBF_SHADOW_W*N_BEAM-1:0] shadow_state,
    input logic [                 N_BEAM-1:0] swap_queued,
    input logic [                 N_BEAM-1:0] swap_cancel,
    input logic                               ctl_free,
    input logic [                 N_BEAM-1:0] apply_swap,
    input logic [                 N_BEAM-1:0] apply_nco,
    input logic                               apply_map,
    input logic [      `LSBF_QUEUE_CNT_W-1:0] queue_count,
    input logic                               ev_cancel,
    input logic [      `LSBF_QUEUE_CNT_W-1:0] cancel_num,
    input logic [      `LSBF_QUEUE_DEPTH-1:0] queue_valid_reg,
    input logic [      `LSBF_QUEUE_DEPTH-1:0] queue_leave_reg,
    input logic [`LSBF_QUEUE_DEPTH*ENT_W-1:0] queue_entry_reg,
    input logic                               ins_valid_reg,
    input logic                               take,
    input logic                               take_imm,
    input logic [                        2:0] take_op,
    input logic [                 N_BEAM-1:0] take_mask,
    input logic [             `LSBF_TS_W-1:0] take_ts,
    input logic [               `LSBF_TS_W:0] now_dmin_reg,
    input logic [                 N_BEAM-1:0] iv_known,
    input logic [      `LSBF_TS_W*N_BEAM-1:0] iv_before,
    input logic [      `LSBF_TS_W*N_BEAM-1:0] iv_last,
    input logic [      `LSBF_TS_W*N_BEAM-1:0] iv_after,
    input logic [                 N_BEAM-1:0] apply_hit
);

  localparam int TS_W = `LSBF_TS_W;
  localparam int DEPTH = `LSBF_QUEUE_DEPTH;
  localparam int CNT_W = `LSBF_QUEUE_CNT_W;
  localparam int SHADOW_W = `LSBF_SHADOW_W;
  localparam int APPLY_LEAD = `LSBF_APPLY_LEAD;
  localparam logic [1:0] HO = `LSBF_SRC_HO;
  localparam logic [1:0] TRK = `LSBF_SRC_TRK;
  localparam logic [1:0] SW = `LSBF_SRC_SW;

  logic [TS_W-1:0] slot_ts[DEPTH];
  logic [CNT_W-1:0] valid_count;
  logic [CNT_W-1:0] due_count;
  logic [DEPTH-1:0] waiting;
  logic [CNT_W-1:0] leave_count;
  logic blocked;
  logic any_apply;
  logic stale_take;
  logic queue_cancel;
  logic ctl_seen_q;
  logic load_next;
  logic [CNT_W-1:0] applying_q;

  // Find a take from an old epoch, a cancel of the queue in the second cycle of a control reset,
  // and a cycle followed by a pending timestamp load
  // The epoch of the judgement cycle is the sequencer's copy two cycles later, as now is
  logic epoch_ahead_q;
  logic epoch_judge_q;

  always_ff @(posedge clk) begin
    ctl_seen_q <= rst_n && ctl_rst_start;
    applying_q <= rst_n ? due_count : '0;
    epoch_ahead_q <= rst_n ? epoch_seq : 1'b0;
    epoch_judge_q <= rst_n ? epoch_ahead_q : 1'b0;
  end

  assign stale_take   = (req_ready & (req_epoch ^ {3{epoch_judge_q}})) != '0;
  assign queue_cancel = ctl_seen_q || load_done;
  assign load_next    = (frame_sync && load_arm && !load_pending) || (load_pending && !load_done);

  // Unpack the queue
  // An entry marked to leave is still valid for one cycle but no longer waits.
  assign waiting = queue_valid_reg & ~queue_leave_reg;

  always_comb begin
    valid_count = '0;
    due_count   = '0;
    leave_count = '0;
    for (int i = 0; i < DEPTH; i++) begin
      slot_ts[i] = queue_entry_reg[i*ENT_W+:TS_W];
      valid_count = valid_count + CNT_W'(waiting[i]);
      leave_count = leave_count + CNT_W'(queue_leave_reg[i]);
      due_count   = due_count + CNT_W'(waiting[i] && !load_next && !queue_cancel &&
                                      slot_ts[i] == ts_now + TS_W'(APPLY_LEAD + 1));
    end
  end

  assign blocked   = ctl_rst || ctl_rst_start;
  assign any_apply = (apply_swap != '0) || (apply_nco != '0) || apply_map;

`ifndef FORMAL
  // Keep the reset history for the disable conditions. Only the first cycle of a reset is
  // left out of a check, because its registers still hold their values from before it, while
  // the later ones hold reset values and are checked into the first cycle after the reset.
  logic [3:1] rst_n_past;

  always_ff @(posedge clk) begin
    rst_n_past <= {rst_n_past[2:1], rst_n};
  end

  // Keep the apply compare time at now + A + 1 in every cycle
  a_apply_time :
  assert property (@(posedge clk) disable iff (!rst_n) now_apply_reg == ts_now + TS_W'(APPLY_LEAD + 1));

  // Check the request handshake
  a_ready_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_ready));

  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & ~req_valid) == '0);

  a_ready_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) blocked |-> req_ready == '0);

  a_grant_handover :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid[HO] && !blocked |-> req_ready[HO]);

  a_grant_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[TRK] && !req_valid[HO] && !blocked |-> req_ready[TRK]);

  a_grant_software :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[SW] && !req_valid[HO] && !req_valid[TRK] && !blocked |-> req_ready[SW]);

  a_rsp_after_take :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) (req_ready != '0) |=> rsp_valid);

  a_rsp_only_after_take :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) (req_ready == '0) |=> !rsp_valid);

  a_rsp_source :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) (req_ready != '0) |=> rsp_src == 2'($past(
      req_ready[HO] ? HO : req_ready[TRK] ? TRK : SW
  )));

  a_rsp_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> rsp_refused == (rsp_reason != `LSBF_REASON_NONE));

  // Check the queue
  a_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= CNT_W'(DEPTH));

  a_leave_count :
  assert property (@(posedge clk) disable iff (!rst_n) leave_count == applying_q);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count == valid_count + CNT_W'(ins_valid_reg) + applying_q);

  a_empty_in_ctl_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_rst && !ctl_rst_start && !ctl_seen_q |-> queue_count == '0);

  // Free the shadows in the cycle after the cancel, beside the applies decided before it
  a_ctl_free :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) ctl_free == $past(
      queue_cancel && !load_done
  ));

  a_cancel_empties :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) queue_cancel |=> queue_valid_reg == '0);

  // A cancel is reported in the cycle after it, as the refusals
  a_cancel_number :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) ev_cancel |-> cancel_num == $past(
      (queue_cancel ? valid_count + CNT_W'(ins_valid_reg) : CNT_W'(0)) + CNT_W'(stale_take)
  ));

  a_cancel_event :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
      queue_cancel && valid_count + CNT_W'(ins_valid_reg) != '0 |=> ev_cancel);

  a_cancel_only_after :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) ev_cancel |-> $past(
      queue_cancel || stale_take
  ));

  // Refuse a command from an old epoch as stale and count it as cancelled
  a_stale_refused :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) stale_take |-> swap_queued == '0 ##1
      rsp_valid && rsp_refused && rsp_reason == `LSBF_REASON_STALE && ev_cancel);

  a_stale_only_old :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
      (req_ready != '0) && !stale_take |=> rsp_reason != `LSBF_REASON_STALE);

  a_full_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1])))
      (req_ready != '0) && queue_count != CNT_W'(DEPTH) |=> rsp_reason != `LSBF_REASON_FULL);

  // Holds while the time base stays clear of the 64-bit wrap
  generate
    for (genvar i = 0; i < DEPTH; i++) begin : g_waiting
      a_waiting_not_late :
      assert property (@(posedge clk) disable iff (!rst_n)
          !load_pending && waiting[i] |->
          {1'b0, slot_ts[i]} >= {1'b0, ts_now} + (TS_W + 1)'(APPLY_LEAD + 1));

      a_leave_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_leave_reg[i] |-> queue_valid_reg[i]);

      a_leave_due_before :
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_leave_reg[i] |-> !load_pending && slot_ts[i] == ts_now + TS_W'(APPLY_LEAD));
    end
  endgenerate

  generate
    for (genvar i = 0; i + 1 < DEPTH; i++) begin : g_sorted
      a_leave_at_head :
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_leave_reg[i+1] |-> queue_leave_reg[i]);

      a_packed :
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_valid_reg[i+1] |-> queue_valid_reg[i]);

      a_sorted :
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_valid_reg[i+1] |-> slot_ts[i] <= slot_ts[i+1]);
    end
  endgenerate

  // Check apply and cancel
  a_no_apply_pending :
  assert property (@(posedge clk) disable iff (!rst_n) load_pending |-> !any_apply);

  a_swap_cancel_at_load :
  assert property (@(posedge clk) disable iff (!rst_n) (swap_cancel != '0) |-> load_done);

  generate
    for (genvar b = 0; b < N_BEAM; b++) begin : g_beam
      wire [SHADOW_W-1:0] state = shadow_state[b*SHADOW_W+:SHADOW_W];

      a_queue_ready_only :
      assert property (@(posedge clk) disable iff (!rst_n)
          swap_queued[b] |-> state == `LSBF_SHADOW_READY);

      a_apply_queued_only :
      assert property (@(posedge clk) disable iff (!rst_n)
          apply_swap[b] |-> state == `LSBF_SHADOW_QUEUED);

      a_cancel_queued_only :
      assert property (@(posedge clk) disable iff (!rst_n)
          swap_cancel[b] |-> state == `LSBF_SHADOW_QUEUED);
    end
  endgenerate

  // Restate the intervals as known in each cycle, from the correlator's copy a cycle earlier
  logic [N_BEAM-1:0] known_q;
  logic [TS_W-1:0] first_q[N_BEAM];
  logic [TS_W-1:0] last_q[N_BEAM];
  logic [TS_W-1:0] after_q[N_BEAM];
  logic [TS_W-1:0] now_apply_q;
  logic [TS_W-1:0] now_apply_qq;

  always_ff @(posedge clk) begin
    known_q <= rst_n ? iv_known : '0;
    now_apply_q <= now_apply_reg;
    now_apply_qq <= now_apply_q;
    for (int b = 0; b < N_BEAM; b++) begin
      first_q[b] <= iv_before[b*TS_W+:TS_W] + 1'b1;
      last_q[b]  <= iv_last[b*TS_W+:TS_W];
      after_q[b] <= iv_after[b*TS_W+:TS_W];
    end
  end

  // Work out the timestamp an immediate swap must get
  logic [  TS_W-1:0] imm_dmin;
  logic [  TS_W-1:0] imm_expected;
  logic [N_BEAM-1:0] imm_inside;

  always_comb begin
    imm_dmin = now_dmin_reg[TS_W-1:0];
    imm_expected = imm_dmin;
    for (int b = 0; b < N_BEAM; b++) begin
      imm_inside[b] = take_mask[b] && known_q[b] && !load_done && imm_dmin >= first_q[b] &&
          imm_dmin <= last_q[b];
    end
    for (int b = 0; b < N_BEAM; b++) begin
      if (imm_inside[b] && (imm_expected == imm_dmin || after_q[b] > imm_expected)) begin
        imm_expected = after_q[b];
      end
    end
  end

  // Give an immediate swap the first tag after the latest known interval holding now + D_MIN
  a_imm_swap_ts :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && take_imm && take_op[0] |-> take_ts == imm_expected)
  else $error("immediate swap got %0d, expected %0d", $sampled(take_ts), $sampled(imm_expected));

  // Flag an applied swap or NCO load that lands in its beam's known interval, and nothing else
  a_hit_applied :
  assert property (@(posedge clk) disable iff (!rst_n) (apply_hit & ~(apply_swap | apply_nco)) == '0);

  // Judge an apply against the intervals as known in the cycle its entry was due
  logic [N_BEAM-1:0] known_qq;
  logic [N_BEAM-1:0] hit_want;
  logic [  TS_W-1:0] first_qq [N_BEAM];
  logic [  TS_W-1:0] last_qq  [N_BEAM];

  always_ff @(posedge clk) begin
    known_qq <= known_q;
    first_qq <= first_q;
    last_qq  <= last_q;
  end

  always_comb begin
    for (int b = 0; b < N_BEAM; b++) begin
      hit_want[b] = known_qq[b] && now_apply_q >= first_qq[b] && now_apply_q <= last_qq[b];
    end
  end

  generate
    for (genvar b = 0; b < N_BEAM; b++) begin : g_hit
      a_hit_rule :
      assert property (@(posedge clk) disable iff (!rst_n || $sampled(|(~rst_n_past[2:1] & rst_n_past[3:2])))
          (apply_swap[b] || apply_nco[b]) && now_apply_q == now_apply_qq + 1'b1 |->
          apply_hit[b] == hit_want[b])
      else $error("beam %0d apply flagged %0b", b, $sampled(apply_hit[b]));
    end
  endgenerate

  c_imm_swap_moved :
  cover property (@(posedge clk) disable iff (!rst_n)
      take && take_imm && take_op[0] && imm_inside != '0);

  c_apply_hit :
  cover property (@(posedge clk) disable iff (!rst_n) apply_hit != '0);

`else
  logic past_valid_q;
  logic [2:0] req_ready_q;
  logic stale_q;

  // Keep the previous cycle for the proof
  always_ff @(posedge clk) begin
    past_valid_q <= rst_n;
    req_ready_q  <= req_ready;
    stale_q      <= stale_take;
  end

  // Restate the single-cycle invariants for the proof
  always_ff @(posedge clk) begin
    if (rst_n) begin
      f_ready_onehot : assert ((req_ready & (req_ready - 1'b1)) == '0);
      f_ready_with_valid : assert ((req_ready & ~req_valid) == '0);
      f_ready_blocked : assert (!blocked || req_ready == '0);
      f_count_limit : assert (queue_count <= CNT_W'(DEPTH));
      f_count_matches : assert (queue_count == valid_count + CNT_W'(ins_valid_reg) + applying_q);
      f_no_apply_pending : assert (!load_pending || !any_apply);
      f_leave_valid : assert ((queue_leave_reg & ~queue_valid_reg) == '0);
      f_leave_count : assert (leave_count == applying_q);
    end
    if (rst_n && past_valid_q) begin
      f_rsp_follows : assert (rsp_valid == (req_ready_q != '0));
      f_stale_refused :
      assert (!stale_q || (rsp_refused && rsp_reason == `LSBF_REASON_STALE && ev_cancel));
      f_stale_only_old : assert (stale_q || !rsp_valid || rsp_reason != `LSBF_REASON_STALE);
    end
    if (rst_n) begin
      f_stale_not_queued : assert (!stale_take || swap_queued == '0);
    end
  end

  generate
    for (genvar i = 0; i < DEPTH; i++) begin : g_formal_waiting
      always_ff @(posedge clk) begin
        if (rst_n) begin
          f_waiting_not_late :
          assert (load_pending || !waiting[i] ||
                  {1'b0, slot_ts[i]} >= {1'b0, ts_now} + (TS_W + 1)'(APPLY_LEAD + 1));
          f_leave_due_before :
          assert (!queue_leave_reg[i] ||
                  (!load_pending && slot_ts[i] == ts_now + TS_W'(APPLY_LEAD)));
        end
      end
    end

    for (genvar i = 0; i + 1 < DEPTH; i++) begin : g_formal_sorted
      always_ff @(posedge clk) begin
        if (rst_n) begin
          f_leave_at_head : assert (!queue_leave_reg[i+1] || queue_leave_reg[i]);
          f_sorted :
          assert (!queue_valid_reg[i+1] || (queue_valid_reg[i] && slot_ts[i] <= slot_ts[i+1]));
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

bind lsbf_sequencer lsbf_sequencer_sva #(
    .N_BEAM(N_BEAM),
    .ENT_W (ENT_W)
) u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctl_rst        (ctl_rst),
    .ctl_rst_start  (ctl_rst_start),
    .ts_now         (ts_now),
    .now_apply_reg  (now_apply_reg),
    .epoch_seq      (epoch_seq),
    .frame_sync     (frame_sync),
    .load_arm       (load_arm),
    .load_pending   (load_pending),
    .load_done      (load_done),
    .req_valid      (req_valid),
    .req_ready      (req_ready),
    .req_epoch      (req_epoch),
    .rsp_valid      (rsp_valid),
    .rsp_src        (rsp_src),
    .rsp_reason     (rsp_reason),
    .rsp_refused    (rsp_refused),
    .shadow_state   (shadow_state),
    .swap_queued    (swap_queued),
    .swap_cancel    (swap_cancel),
    .ctl_free       (ctl_free),
    .apply_swap     (apply_swap),
    .apply_nco      (apply_nco),
    .apply_map      (apply_map),
    .queue_count    (queue_count),
    .ev_cancel      (ev_cancel),
    .cancel_num     (cancel_num),
    .queue_valid_reg(queue_valid_reg),
    .queue_leave_reg(queue_leave_reg),
    .queue_entry_reg(queue_entry_reg),
    .ins_valid_reg  (ins_valid_reg),
    .take           (take),
    .take_imm       (take_imm),
    .take_op        (take_op),
    .take_mask      (take_mask),
    .take_ts        (take_ts),
    .now_dmin_reg   (now_dmin_reg),
    .iv_known       (iv_known),
    .iv_before      (iv_before),
    .iv_last        (iv_last),
    .iv_after       (iv_after),
    .apply_hit      (apply_hit)
);
