// Timed command sequencer

`include "lsbf_defs.vh"

module lsbf_sequencer #(
    parameter N_BEAM = 4
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             ctl_rst,
    input  wire                             ctl_rst_start,
    input  wire [           `LSBF_TS_W-1:0] now_seq,
    input  wire                             epoch_seq,
    input  wire                             frame_sync,
    input  wire                             load_arm,
    input  wire                             load_pending,
    input  wire                             load_done,
    input  wire [                      2:0] req_valid,
    input  wire [                      2:0] req_epoch,
    output wire [                      2:0] req_ready,
    input  wire [       3*`LSBF_KIND_W-1:0] req_kind,
    input  wire [                      5:0] req_beam,
    input  wire [                      2:0] req_imm,
    input  wire [         3*`LSBF_TS_W-1:0] req_ts,
    input  wire [       3*`LSBF_DATA_W-1:0] req_arg0,
    input  wire [       3*`LSBF_DATA_W-1:0] req_arg1,
    output wire                             rsp_valid,
    output wire [                      1:0] rsp_src,
    output wire                             rsp_refused,
    output wire [       `LSBF_REASON_W-1:0] rsp_reason,
    output wire [           `LSBF_TS_W-1:0] rsp_now,
    output wire [           `LSBF_TS_W-1:0] rsp_ts,
    input  wire [`LSBF_SHADOW_W*N_BEAM-1:0] shadow_state,
    input  wire [               N_BEAM-1:0] iv_known,
    input  wire [    `LSBF_TS_W*N_BEAM-1:0] iv_before,
    input  wire [    `LSBF_TS_W*N_BEAM-1:0] iv_last,
    input  wire [    `LSBF_TS_W*N_BEAM-1:0] iv_after,
    output wire [               N_BEAM-1:0] swap_queued,
    output wire [               N_BEAM-1:0] swap_cancel,
    output wire                             ctl_free,
    output wire [               N_BEAM-1:0] apply_swap,
    output wire [               N_BEAM-1:0] apply_nco,
    output wire [               N_BEAM-1:0] apply_hit,
    output wire [  `LSBF_FREQ_W*N_BEAM-1:0] apply_freq,
    output wire [  `LSBF_RATE_W*N_BEAM-1:0] apply_rate,
    output wire                             apply_map,
    output wire [          `LSBF_MAP_W-1:0] apply_map_word,
    output wire [    `LSBF_QUEUE_CNT_W-1:0] queue_count,
    output wire                             ev_late,
    output wire                             ev_full,
    output wire                             ev_swap_refused,
    output wire                             ev_invalid,
    output wire                             ev_cancel,
    output wire [    `LSBF_QUEUE_CNT_W-1:0] cancel_num,
    output wire [           `LSBF_TS_W-1:0] late_ts,
    output wire [                     17:0] late_info
);

  localparam TS_W = `LSBF_TS_W;
  localparam ARG_W = `LSBF_DATA_W;
  localparam FREQ_W = `LSBF_FREQ_W;
  localparam RATE_W = `LSBF_RATE_W;
  localparam KIND_W = `LSBF_KIND_W;
  localparam REASON_W = `LSBF_REASON_W;
  localparam SHADOW_W = `LSBF_SHADOW_W;
  localparam MAP_W = `LSBF_MAP_W;
  localparam DEPTH = `LSBF_QUEUE_DEPTH;
  localparam CNT_W = `LSBF_QUEUE_CNT_W;
  localparam APPLY_LEAD = `LSBF_APPLY_LEAD;
  localparam D_MIN = `LSBF_D_MIN;
  localparam integer LEAD = `LSBF_LEAD_SEQ;
  localparam HALF = TS_W / 2;
  localparam N_SRC = 3;
  localparam SRC_W = 2;
  localparam BEAM_W = 2;
  localparam MAP_PORTS = 4;
  localparam LATE_INFO_W = 18;

  // Entry operation, one-hot
  localparam OP_W = 3;
  localparam OP_SWAP = 0;
  localparam OP_NCO = 1;
  localparam OP_MAP = 2;

  // Entry fields: timestamp, operation, beam, arguments
  localparam ENT_TS = 0;
  localparam ENT_OP = ENT_TS + TS_W;
  localparam ENT_BEAM = ENT_OP + OP_W;
  localparam ENT_ARG0 = ENT_BEAM + BEAM_W;
  localparam ENT_ARG1 = ENT_ARG0 + ARG_W;
  localparam ENT_W = ENT_ARG1 + ARG_W;

  localparam [ARG_W-1:0] BEAM_BITS = (1 << N_BEAM) - 1;
  localparam [CNT_W-1:0] COUNT_FULL = DEPTH;
  localparam [BEAM_W:0] BEAM_LIMIT = N_BEAM[BEAM_W:0];

  genvar s;
  genvar b;
  integer                   i;
  integer                   m;
  integer                   p;

  wire    [      N_SRC-1:0] grant;
  wire                      take_blocked;
  wire                      take;
  wire    [         TS_W:0] now_dmin;
  wire    [       TS_W-1:0] ts_now;
  wire    [      N_SRC-1:0] late_src;

  reg     [     KIND_W-1:0] take_kind;
  reg     [     BEAM_W-1:0] take_beam;
  reg                       take_imm;
  reg     [       TS_W-1:0] take_ts_given;
  reg     [      ARG_W-1:0] take_arg0;
  reg     [      ARG_W-1:0] take_arg1;
  reg     [      SRC_W-1:0] take_src;

  wire    [       TS_W-1:0] take_ts;
  wire    [       OP_W-1:0] take_op;
  wire    [     N_BEAM-1:0] take_mask;
  wire    [     N_BEAM-1:0] shadow_ready;
  wire                      take_stale;
  wire                      take_invalid;
  wire                      take_late;
  wire                      take_full;
  wire                      take_swap_bad;
  reg     [   REASON_W-1:0] take_reason;
  wire                      accept;

  reg                       rsp_valid_reg;
  reg     [      SRC_W-1:0] rsp_src_reg;
  reg                       rsp_refused_reg;
  reg     [   REASON_W-1:0] rsp_reason_reg;
  reg     [       TS_W-1:0] rsp_now_reg;
  reg     [       TS_W-1:0] rsp_ts_reg;
  reg     [     KIND_W-1:0] rsp_kind_reg;
  reg     [     BEAM_W-1:0] rsp_beam_reg;
  reg                       rsp_imm_reg;
  reg                       ev_late_reg;
  reg                       ev_full_reg;
  reg                       ev_swap_refused_reg;
  reg                       ev_invalid_reg;
  reg     [       TS_W-1:0] late_ts_reg;
  reg     [LATE_INFO_W-1:0] late_info_reg;

  // Grant one source, handover first, then tracker, then software
  assign grant[`LSBF_SRC_HO] = req_valid[`LSBF_SRC_HO];
  assign grant[`LSBF_SRC_TRK] = req_valid[`LSBF_SRC_TRK] && !req_valid[`LSBF_SRC_HO];
  assign grant[`LSBF_SRC_SW] = req_valid[`LSBF_SRC_SW] && !req_valid[`LSBF_SRC_HO] &&
      !req_valid[`LSBF_SRC_TRK];

  // Take nothing in reset or while a control reset runs
  assign take_blocked = !rst_n || ctl_rst || ctl_rst_start;
  assign req_ready = take_blocked ? {N_SRC{1'b0}} : grant;
  assign take = |req_ready;

  // Form now, now + D_MIN and the apply time from the copy two cycles ahead
  // Each sum is added in halves over the two cycles. The copy already holds
  // the loaded time base, so the sums are right in the load cycle. The
  // delayed copy of now takes a lead of exactly 2.
  localparam [HALF:0] DMIN_ADD = D_MIN - LEAD + 2;
  localparam [HALF:0] APPLY_ADD = APPLY_LEAD - LEAD + 3;

  reg  [TS_W-1:0] now_ahead_reg;
  reg  [TS_W-1:0] now_judge_reg;
  reg             epoch_ahead_reg;
  reg             epoch_judge_reg;
  reg  [  HALF:0] dmin_low_reg;
  reg  [HALF-1:0] dmin_high_reg;
  reg  [  TS_W:0] now_dmin_reg;
  reg  [  HALF:0] apply_low_reg;
  reg  [HALF-1:0] apply_high_reg;
  reg  [TS_W-1:0] now_apply_reg;

  wire [  HALF:0] dmin_high_sum = {1'b0, dmin_high_reg} + {{HALF{1'b0}}, dmin_low_reg[HALF]};
  wire [HALF-1:0] apply_high_sum = apply_high_reg + {{(HALF - 1) {1'b0}}, apply_low_reg[HALF]};

  always @(posedge clk) begin
    if (!rst_n) begin
      now_ahead_reg  <= {{(TS_W - 1) {1'b0}}, 1'b1};
      now_judge_reg  <= {TS_W{1'b0}};
      dmin_low_reg   <= D_MIN + 1;
      dmin_high_reg  <= {HALF{1'b0}};
      now_dmin_reg   <= D_MIN;
      apply_low_reg  <= APPLY_LEAD + 2;
      apply_high_reg <= {HALF{1'b0}};
      now_apply_reg  <= APPLY_LEAD + 1;
    end else begin
      now_ahead_reg  <= now_seq;
      now_judge_reg  <= now_ahead_reg;
      dmin_low_reg   <= {1'b0, now_seq[HALF-1:0]} + DMIN_ADD;
      dmin_high_reg  <= now_seq[TS_W-1:HALF];
      now_dmin_reg   <= {dmin_high_sum, dmin_low_reg[HALF-1:0]};
      apply_low_reg  <= {1'b0, now_seq[HALF-1:0]} + APPLY_ADD;
      apply_high_reg <= now_seq[TS_W-1:HALF];
      now_apply_reg  <= {apply_high_sum, apply_low_reg[HALF-1:0]};
    end
  end

  // Delay the epoch with now, so a command is judged against its own cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_ahead_reg <= 1'b0;
      epoch_judge_reg <= 1'b0;
    end else begin
      epoch_ahead_reg <= epoch_seq;
      epoch_judge_reg <= epoch_ahead_reg;
    end
  end

  assign ts_now   = now_judge_reg;
  assign now_dmin = now_dmin_reg;

  generate
    for (s = 0; s < N_SRC; s = s + 1) begin : g_late
      assign late_src[s] = !req_imm[s] && ({1'b0, req_ts[s*TS_W+:TS_W]} < now_dmin);
    end
  endgenerate

  // Select the granted request
  always @(*) begin
    take_kind     = {KIND_W{1'b0}};
    take_beam     = {BEAM_W{1'b0}};
    take_imm      = 1'b0;
    take_ts_given = {TS_W{1'b0}};
    take_arg0     = {ARG_W{1'b0}};
    take_arg1     = {ARG_W{1'b0}};
    for (i = 0; i < N_SRC; i = i + 1) begin
      take_kind     = take_kind | ({KIND_W{grant[i]}} & req_kind[i*KIND_W+:KIND_W]);
      take_beam     = take_beam | ({BEAM_W{grant[i]}} & req_beam[i*BEAM_W+:BEAM_W]);
      take_imm      = take_imm | (grant[i] & req_imm[i]);
      take_ts_given = take_ts_given | ({TS_W{grant[i]}} & req_ts[i*TS_W+:TS_W]);
      take_arg0     = take_arg0 | ({ARG_W{grant[i]}} & req_arg0[i*ARG_W+:ARG_W]);
      take_arg1     = take_arg1 | ({ARG_W{grant[i]}} & req_arg1[i*ARG_W+:ARG_W]);
    end
  end

  always @(*) begin
    if (grant[`LSBF_SRC_HO]) begin
      take_src = `LSBF_SRC_HO;
    end else if (grant[`LSBF_SRC_TRK]) begin
      take_src = `LSBF_SRC_TRK;
    end else begin
      take_src = `LSBF_SRC_SW;
    end
  end

  // Flag the intervals that next cycle's now + D_MIN and apply time fall in
  // Both step by one a cycle outside a timestamp load, so each compare is made
  // a cycle early against this cycle's value and kept as a flag. A flag formed
  // before a load cycle is wrong in it, and no interval is known there.
  reg [N_BEAM-1:0] inside_reg;
  reg [N_BEAM-1:0] landing_reg;
  reg [TS_W*N_BEAM-1:0] after_reg;
  reg [N_BEAM*N_BEAM-1:0] later_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      inside_reg  <= {N_BEAM{1'b0}};
      landing_reg <= {N_BEAM{1'b0}};
    end else begin
      for (i = 0; i < N_BEAM; i = i + 1) begin
        inside_reg[i] <= iv_known[i] && (now_dmin_reg >= {1'b0, iv_before[i*TS_W+:TS_W]}) &&
            (now_dmin_reg < {1'b0, iv_last[i*TS_W+:TS_W]});
        landing_reg[i] <= iv_known[i] && (now_apply_reg >= iv_before[i*TS_W+:TS_W]) &&
            (now_apply_reg < iv_last[i*TS_W+:TS_W]);
      end
    end
  end

  // Order the ends of the intervals, for a swap of several beams
  always @(posedge clk) begin
    after_reg <= iv_after;
    for (i = 0; i < N_BEAM; i = i + 1) begin
      for (m = 0; m < N_BEAM; m = m + 1) begin
        later_reg[i*N_BEAM+m] <= iv_after[i*TS_W+:TS_W] >= iv_after[m*TS_W+:TS_W];
      end
    end
  end

  // Give an immediate swap the first tag after the latest interval it meets
  wire [N_BEAM-1:0] move_mask = (take_imm && take_op[OP_SWAP] && !load_done) ?
      (take_mask & inside_reg) : {N_BEAM{1'b0}};
  reg [N_BEAM-1:0] move_pick;
  reg [TS_W-1:0] move_ts;

  always @(*) begin
    move_ts = {TS_W{1'b0}};
    for (i = 0; i < N_BEAM; i = i + 1) begin
      move_pick[i] = move_mask[i];
      for (m = 0; m < N_BEAM; m = m + 1) begin
        if (m != i && move_mask[m] && !later_reg[i*N_BEAM+m]) begin
          move_pick[i] = 1'b0;
        end
      end
      move_ts = move_ts | ({TS_W{move_pick[i]}} & after_reg[i*TS_W+:TS_W]);
    end
  end

  assign take_ts = !take_imm ? take_ts_given : (move_mask != {N_BEAM{1'b0}}) ? move_ts :
      now_dmin[TS_W-1:0];
  assign take_stale = |(grant & (req_epoch ^{N_SRC{epoch_judge_reg}}));
  assign take_late = |(grant & late_src);
  assign take_mask = take_arg0[N_BEAM-1:0];

  assign take_op[OP_SWAP] = (take_kind == `LSBF_KIND_SWAP);
  assign take_op[OP_NCO] = (take_kind == `LSBF_KIND_NCO);
  assign take_op[OP_MAP] = (take_kind == `LSBF_KIND_MAP);

  // Check the arguments of each kind
  function map_ports_bad;
    input [2*MAP_PORTS-1:0] map;
    input [MAP_PORTS-1:0] enable;
    integer port;
    integer other;
    begin
      map_ports_bad = 1'b0;
      for (port = 0; port < N_BEAM; port = port + 1) begin
        if (enable[port] && ({1'b0, map[2*port+:BEAM_W]} >= BEAM_LIMIT)) begin
          map_ports_bad = 1'b1;
        end
        for (other = port + 1; other < N_BEAM; other = other + 1) begin
          if (enable[port] && enable[other] && (map[2*port+:BEAM_W] == map[2*other+:BEAM_W])) begin
            map_ports_bad = 1'b1;
          end
        end
      end
    end
  endfunction

  wire swap_bad_mask = (take_mask == {N_BEAM{1'b0}}) || ((take_arg0 & ~BEAM_BITS) != {ARG_W{1'b0}});
  wire nco_bad_beam = ({1'b0, take_beam} >= BEAM_LIMIT);
  wire map_bad = map_ports_bad(
      take_arg0[`LSBF_MAP_RX_MAP], take_arg0[`LSBF_MAP_RX_EN]
  ) || map_ports_bad(
      take_arg0[`LSBF_MAP_TX_MAP], take_arg0[`LSBF_MAP_TX_EN]
  );

  assign take_invalid = (take_kind == `LSBF_KIND_RSVD) || (take_op[OP_SWAP] && swap_bad_mask) ||
      (take_op[OP_NCO] && nco_bad_beam) || (take_op[OP_MAP] && map_bad);

  // Check the shadows named by a swap
  generate
    for (b = 0; b < N_BEAM; b = b + 1) begin : g_ready
      assign shadow_ready[b] = (shadow_state[b*SHADOW_W+:SHADOW_W] == `LSBF_SHADOW_READY);
    end
  endgenerate

  assign take_swap_bad = take_op[OP_SWAP] && ((take_mask & ~shadow_ready) != {N_BEAM{1'b0}});

  // Pick the first reason that holds
  always @(*) begin
    if (take_stale) begin
      take_reason = `LSBF_REASON_STALE;
    end else if (take_invalid) begin
      take_reason = `LSBF_REASON_INVALID;
    end else if (take_late) begin
      take_reason = `LSBF_REASON_LATE;
    end else if (take_full) begin
      take_reason = `LSBF_REASON_FULL;
    end else if (take_swap_bad) begin
      take_reason = `LSBF_REASON_SWAP;
    end else begin
      take_reason = `LSBF_REASON_NONE;
    end
  end

  assign accept = take && (take_reason == `LSBF_REASON_NONE);
  assign swap_queued = (accept && take_op[OP_SWAP]) ? take_mask : {N_BEAM{1'b0}};

  // Report the outcome one cycle later
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg       <= 1'b0;
      ev_late_reg         <= 1'b0;
      ev_full_reg         <= 1'b0;
      ev_swap_refused_reg <= 1'b0;
      ev_invalid_reg      <= 1'b0;
    end else begin
      rsp_valid_reg       <= take;
      ev_late_reg         <= take && (take_reason == `LSBF_REASON_LATE);
      ev_full_reg         <= take && (take_reason == `LSBF_REASON_FULL);
      ev_swap_refused_reg <= take && (take_reason == `LSBF_REASON_SWAP);
      ev_invalid_reg      <= take && (take_reason == `LSBF_REASON_INVALID);
    end
  end

  always @(posedge clk) begin
    if (take) begin
      rsp_src_reg     <= take_src;
      rsp_refused_reg <= (take_reason != `LSBF_REASON_NONE);
      rsp_reason_reg  <= take_reason;
      rsp_now_reg     <= ts_now;
      rsp_ts_reg      <= take_ts;
      rsp_kind_reg    <= take_kind;
      rsp_beam_reg    <= take_beam;
      rsp_imm_reg     <= take_imm;
    end
  end

  // Record the last late command from the outcome
  always @(posedge clk) begin
    if (!rst_n) begin
      late_ts_reg   <= {TS_W{1'b0}};
      late_info_reg <= {LATE_INFO_W{1'b0}};
    end else if (ev_late_reg) begin
      late_ts_reg   <= rsp_ts_reg;
      late_info_reg <= {rsp_src_reg, 7'd0, rsp_imm_reg, 2'd0, rsp_beam_reg, 2'd0, rsp_kind_reg};
    end
  end

  // An accepted entry waits one cycle in the insert register and enters the
  // queue at the end of the next cycle. It is then still D_MIN - 1 cycles
  // before its timestamp, so it cannot be due before it is queued.

  reg  [      DEPTH-1:0] queue_valid_reg;
  reg  [DEPTH*ENT_W-1:0] queue_entry_reg;
  reg                    ins_valid_reg;
  reg  [      ENT_W-1:0] ins_entry_reg;
  reg  [      CNT_W-1:0] count_reg;
  reg  [      DEPTH-1:0] queue_leave_reg;
  reg                    ctl_start_reg;

  wire [      ENT_W-1:0] take_entry;
  wire [       TS_W-1:0] ins_ts;
  wire                   load_next;
  wire                   apply_open;
  wire                   cancel_all;

  wire [      DEPTH-1:0] leave;
  reg  [      DEPTH-1:0] due;
  reg  [      DEPTH-1:0] before_ins;
  reg  [        DEPTH:0] shift_sel;
  reg  [        DEPTH:0] leave_edge;
  reg  [      CNT_W-1:0] leave_count;
  reg  [      DEPTH-1:0] packed_valid;
  reg  [      DEPTH-1:0] packed_before;
  reg  [      DEPTH-1:0] packed_due;
  reg  [DEPTH*ENT_W-1:0] packed_entry;
  wire [      DEPTH-1:0] prev_before;
  wire [      DEPTH-1:0] prev_valid;
  wire [      DEPTH-1:0] prev_due;
  wire [DEPTH*ENT_W-1:0] prev_entry;
  reg  [      DEPTH-1:0] queue_valid_next;
  reg  [      DEPTH-1:0] queue_due_next;
  reg  [DEPTH*ENT_W-1:0] queue_entry_next;
  reg  [      CNT_W-1:0] count_next;

  assign take_entry = {take_arg1, take_arg0, take_beam, take_op, take_ts};
  assign ins_ts = ins_entry_reg[ENT_TS+:TS_W];

  // Decide the applies of the next cycle, held while a load will be pending
  // The control reset is registered here once more, so the entries due in its
  // first two cycles apply and the rest are cancelled in its second cycle.
  assign load_next = (frame_sync && load_arm && !load_pending) || (load_pending && !load_done);
  assign cancel_all = load_done || ctl_start_reg;
  assign apply_open = !load_next && !cancel_all;

  // Find entries due in this cycle and entries ahead of the new one
  // A due entry is only marked here and leaves the queue in the next cycle,
  // so the frame sync gates the marks and the apply flags but not the queue
  // shift. A marked entry still counts in the cycle it leaves, and a cancel
  // in that cycle spares it, because it applies.
  assign leave = queue_leave_reg;

  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      due[i] = queue_valid_reg[i] && !queue_leave_reg[i] &&
          (queue_entry_reg[i*ENT_W+ENT_TS+:TS_W] == now_apply_reg);
      before_ins[i] = queue_valid_reg[i] && (queue_entry_reg[i*ENT_W+ENT_TS+:TS_W] <= ins_ts);
    end
  end

  // Decode the number leaving from the head
  // Marked entries are always a run at the head, so the step from leaving to
  // staying names the shift directly.
  always @(*) begin
    leave_edge[0] = 1'b1;
    for (i = 0; i < DEPTH; i = i + 1) begin
      leave_edge[i+1] = leave[i];
    end
    for (m = 0; m < DEPTH; m = m + 1) begin
      shift_sel[m] = leave_edge[m] && !leave_edge[m+1];
    end
    shift_sel[DEPTH] = leave_edge[DEPTH];

    leave_count = {CNT_W{1'b0}};
    for (m = 0; m <= DEPTH; m = m + 1) begin
      if (shift_sel[m]) begin
        leave_count = leave_count | m[CNT_W-1:0];
      end
    end
  end

  // Pack the staying entries to the head
  always @(*) begin
    packed_valid  = {DEPTH{1'b0}};
    packed_before = {DEPTH{1'b0}};
    packed_due    = {DEPTH{1'b0}};
    packed_entry  = {(DEPTH * ENT_W) {1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      for (m = 0; m < DEPTH - i; m = m + 1) begin
        packed_valid[i] = packed_valid[i] | (shift_sel[m] & queue_valid_reg[i+m]);
        packed_before[i] = packed_before[i] | (shift_sel[m] & before_ins[i+m]);
        packed_due[i] = packed_due[i] | (shift_sel[m] & due[i+m]);
        packed_entry[i*ENT_W+:ENT_W] = packed_entry[i*ENT_W+:ENT_W] |
            ({ENT_W{shift_sel[m]}} & queue_entry_reg[(i+m)*ENT_W+:ENT_W]);
      end
    end
  end

  // Open a gap behind the last entry not later than the new one
  assign prev_before = {packed_before[DEPTH-2:0], 1'b1};
  assign prev_valid  = {packed_valid[DEPTH-2:0], 1'b0};
  assign prev_due    = {packed_due[DEPTH-2:0], 1'b0};
  assign prev_entry  = {packed_entry[(DEPTH-1)*ENT_W-1:0], {ENT_W{1'b0}}};

  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (!ins_valid_reg || packed_before[i]) begin
        queue_valid_next[i] = packed_valid[i];
        queue_due_next[i] = packed_due[i];
        queue_entry_next[i*ENT_W+:ENT_W] = packed_entry[i*ENT_W+:ENT_W];
      end else if (prev_before[i]) begin
        queue_valid_next[i] = 1'b1;
        queue_due_next[i] = 1'b0;
        queue_entry_next[i*ENT_W+:ENT_W] = ins_entry_reg;
      end else begin
        queue_valid_next[i] = prev_valid[i];
        queue_due_next[i] = prev_due[i];
        queue_entry_next[i*ENT_W+:ENT_W] = prev_entry[i*ENT_W+:ENT_W];
      end
    end
  end

  // Count accepted entries, the one in the insert register included
  // An entry counts until the cycle of its apply, in which it leaves the queue.
  always @(*) begin
    if (cancel_all) begin
      count_next = {{(CNT_W - 1) {1'b0}}, accept};
    end else begin
      count_next = count_reg - leave_count + {{(CNT_W - 1) {1'b0}}, accept};
    end
  end

  // Count entries that leave or are cancelled in the judgement cycle as queued
  assign take_full = (count_reg == COUNT_FULL);

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_reg <= {DEPTH{1'b0}};
      ins_valid_reg   <= 1'b0;
      count_reg       <= {CNT_W{1'b0}};
      queue_leave_reg <= {DEPTH{1'b0}};
      ctl_start_reg   <= 1'b0;
    end else begin
      queue_valid_reg <= cancel_all ? {DEPTH{1'b0}} : queue_valid_next;
      ins_valid_reg   <= accept;
      count_reg       <= count_next;
      queue_leave_reg <= apply_open ? queue_due_next : {DEPTH{1'b0}};
      ctl_start_reg   <= ctl_rst_start;
    end
  end

  always @(posedge clk) begin
    if (ins_valid_reg || leave[0]) begin
      queue_entry_reg <= queue_entry_next;
    end
    if (accept) begin
      ins_entry_reg <= take_entry;
    end
  end

  // Apply and cancel
  reg [N_BEAM-1:0] apply_swap_comb;
  reg [N_BEAM-1:0] apply_nco_comb;
  reg [FREQ_W*N_BEAM-1:0] apply_freq_comb;
  reg [RATE_W*N_BEAM-1:0] apply_rate_comb;
  reg apply_map_comb;
  reg [MAP_W-1:0] apply_map_word_comb;
  reg [N_BEAM-1:0] queued_swaps;
  wire [CNT_W-1:0] cancel_count;
  reg ev_cancel_reg;
  reg [CNT_W-1:0] cancel_num_reg;
  reg [N_BEAM-1:0] apply_swap_reg;
  reg [N_BEAM-1:0] apply_nco_reg;
  reg [N_BEAM-1:0] apply_hit_reg;
  reg [FREQ_W*N_BEAM-1:0] apply_freq_reg;
  reg [RATE_W*N_BEAM-1:0] apply_rate_reg;
  reg apply_map_reg;
  reg [MAP_W-1:0] apply_map_word_reg;
  reg ctl_free_reg;

  reg [DEPTH*N_BEAM-1:0] nco_hit;
  reg [DEPTH*N_BEAM-1:0] nco_later;
  reg [DEPTH-1:0] map_hit;
  reg [DEPTH-1:0] map_later;

  // Find the last NCO load of each beam and the last map among the due
  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      map_hit[i] = due[i] && queue_entry_reg[i*ENT_W+ENT_OP+OP_MAP];
      for (p = 0; p < N_BEAM; p = p + 1) begin
        nco_hit[i*N_BEAM+p] = due[i] && queue_entry_reg[i*ENT_W+ENT_OP+OP_NCO] &&
            (queue_entry_reg[i*ENT_W+ENT_BEAM+:BEAM_W] == p[BEAM_W-1:0]);
      end
    end

    map_later[DEPTH-1] = 1'b0;
    nco_later[(DEPTH-1)*N_BEAM+:N_BEAM] = {N_BEAM{1'b0}};
    for (i = DEPTH - 2; i >= 0; i = i - 1) begin
      map_later[i] = map_later[i+1] | map_hit[i+1];
      nco_later[i*N_BEAM+:N_BEAM] = nco_later[(i+1)*N_BEAM+:N_BEAM] | nco_hit[(i+1)*N_BEAM+:N_BEAM];
    end
  end

  // Combine the due entries in queue order
  always @(*) begin
    apply_swap_comb     = {N_BEAM{1'b0}};
    apply_nco_comb      = {N_BEAM{1'b0}};
    apply_freq_comb     = {(FREQ_W * N_BEAM) {1'b0}};
    apply_rate_comb     = {(RATE_W * N_BEAM) {1'b0}};
    apply_map_comb      = 1'b0;
    apply_map_word_comb = {MAP_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (due[i] && queue_entry_reg[i*ENT_W+ENT_OP+OP_SWAP]) begin
        apply_swap_comb = apply_swap_comb | queue_entry_reg[i*ENT_W+ENT_ARG0+:N_BEAM];
      end
      apply_map_comb = apply_map_comb | map_hit[i];
      apply_map_word_comb = apply_map_word_comb |
          ({MAP_W{map_hit[i] && !map_later[i]}} & queue_entry_reg[i*ENT_W+ENT_ARG0+:MAP_W]);
      for (p = 0; p < N_BEAM; p = p + 1) begin
        apply_nco_comb[p] = apply_nco_comb[p] | nco_hit[i*N_BEAM+p];
        apply_freq_comb[p*FREQ_W+:FREQ_W] = apply_freq_comb[p*FREQ_W+:FREQ_W] |
            ({FREQ_W{nco_hit[i*N_BEAM+p] && !nco_later[i*N_BEAM+p]}} &
             queue_entry_reg[i*ENT_W+ENT_ARG0+:FREQ_W]);
        apply_rate_comb[p*RATE_W+:RATE_W] = apply_rate_comb[p*RATE_W+:RATE_W] |
            ({RATE_W{nco_hit[i*N_BEAM+p] && !nco_later[i*N_BEAM+p]}} &
             queue_entry_reg[i*ENT_W+ENT_ARG1+:RATE_W]);
      end
    end
  end

  // Flag the swaps and loads that land in their beam's interval
  wire [N_BEAM-1:0] apply_hit_comb = (apply_swap_comb | apply_nco_comb) & landing_reg;

  // Send the applies and the control reset's free from registers
  // Only the apply flags are held while a load will be pending. The values
  // beside them are read with the flags alone.
  always @(posedge clk) begin
    if (!rst_n) begin
      apply_swap_reg <= {N_BEAM{1'b0}};
      apply_nco_reg  <= {N_BEAM{1'b0}};
      apply_hit_reg  <= {N_BEAM{1'b0}};
      apply_map_reg  <= 1'b0;
      ctl_free_reg   <= 1'b0;
    end else begin
      apply_swap_reg <= apply_open ? apply_swap_comb : {N_BEAM{1'b0}};
      apply_nco_reg  <= apply_open ? apply_nco_comb : {N_BEAM{1'b0}};
      apply_hit_reg  <= apply_open ? apply_hit_comb : {N_BEAM{1'b0}};
      apply_map_reg  <= apply_open && apply_map_comb;
      ctl_free_reg   <= ctl_start_reg;
    end
  end

  always @(posedge clk) begin
    apply_freq_reg     <= apply_freq_comb;
    apply_rate_reg     <= apply_rate_comb;
    apply_map_word_reg <= apply_map_word_comb;
  end

  // Collect the swaps a timestamp load returns to ready
  always @(*) begin
    queued_swaps = {N_BEAM{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (queue_valid_reg[i] && queue_entry_reg[i*ENT_W+ENT_OP+OP_SWAP]) begin
        queued_swaps = queued_swaps | queue_entry_reg[i*ENT_W+ENT_ARG0+:N_BEAM];
      end
    end
    if (ins_valid_reg && ins_entry_reg[ENT_OP+OP_SWAP]) begin
      queued_swaps = queued_swaps | ins_entry_reg[ENT_ARG0+:N_BEAM];
    end
  end

  // Report a cancel one cycle later, as the refusals
  // A stale command counts as cancelled, beside a queue cancelled in the same cycle.
  wire take_cancel = take && take_stale;
  wire [CNT_W-1:0] queue_cancel_num = cancel_all ? cancel_count : {CNT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_cancel_reg  <= 1'b0;
      cancel_num_reg <= {CNT_W{1'b0}};
    end else begin
      ev_cancel_reg  <= (cancel_all && (cancel_count != {CNT_W{1'b0}})) || take_cancel;
      cancel_num_reg <= queue_cancel_num + {{(CNT_W - 1) {1'b0}}, take_cancel};
    end
  end

  assign apply_swap      = apply_swap_reg;
  assign apply_nco       = apply_nco_reg;
  assign apply_hit       = apply_hit_reg;
  assign apply_freq      = apply_freq_reg;
  assign apply_rate      = apply_rate_reg;
  assign apply_map       = apply_map_reg;
  assign apply_map_word  = apply_map_word_reg;
  assign swap_cancel     = load_done ? queued_swaps : {N_BEAM{1'b0}};
  assign ctl_free        = ctl_free_reg;
  assign queue_count     = count_reg;
  assign cancel_count    = count_reg - leave_count;
  assign ev_cancel       = ev_cancel_reg;
  assign cancel_num      = cancel_num_reg;

  assign rsp_valid       = rsp_valid_reg;
  assign rsp_src         = rsp_src_reg;
  assign rsp_refused     = rsp_refused_reg;
  assign rsp_reason      = rsp_reason_reg;
  assign rsp_now         = rsp_now_reg;
  assign rsp_ts          = rsp_ts_reg;
  assign ev_late         = ev_late_reg;
  assign ev_full         = ev_full_reg;
  assign ev_swap_refused = ev_swap_refused_reg;
  assign ev_invalid      = ev_invalid_reg;
  assign late_ts         = late_ts_reg;
  assign late_info       = late_info_reg;

endmodule
