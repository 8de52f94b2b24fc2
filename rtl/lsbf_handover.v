// Handover scheduler

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_handover #(
    parameter N_BEAM = 4,
    parameter N_MAST = 64
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 ctl_rst,
    input  wire                                 ctrl_auto,
    input  wire                                 ho_init,
    output wire                                 init_allowed,
    output wire                                 init_busy,
    input  wire [           `LSBF_HO_CNT_W-1:0] cfg_train_interval,
    input  wire [           `LSBF_HO_CNT_W-1:0] cfg_defer_limit,
    input  wire [          `LSBF_HO_STEP_W-1:0] cfg_resteer_step,
    input  wire [        `LSBF_HO_MARGIN_W-1:0] cfg_margin,
    input  wire [        `LSBF_FRAME_LEN_W-1:0] cfg_frame_len,
    input  wire [      `LSBF_DATA_W*N_BEAM-1:0] cfg_train_offset,
    input  wire [               `LSBF_TS_W-1:0] now_ho,
    input  wire                                 epoch_ho,
    input  wire                                 load_pending,
    input  wire                                 load_done,
    input  wire                                 frame_boundary,
    input  wire [               `LSBF_TS_W-1:0] frame_last,
    input  wire [               `LSBF_TS_W-1:0] frame_next,
    input  wire                                 geo_valid,
    input  wire [       `LSBF_DIR_W*N_BEAM-1:0] geo_u,
    input  wire [       `LSBF_DIR_W*N_BEAM-1:0] geo_v,
    input  wire [     `LSBF_RANGE_W*N_BEAM-1:0] geo_range,
    input  wire [     `LSBF_RANGE_W*N_BEAM-1:0] geo_delay,
    input  wire [`LSBF_TRAIN_SLOT_W*N_BEAM-1:0] geo_slot,
    input  wire [             `LSBF_DATA_W-1:0] geo_vel,
    input  wire [         `LSBF_MAST_IDX_W-1:0] geo_mast_cur,
    input  wire                                 geo_alarm,
    input  wire [    `LSBF_SHADOW_W*N_BEAM-1:0] shadow_state,
    input  wire [                   N_BEAM-1:0] train_busy,
    output wire                                 req_valid,
    input  wire                                 req_ready,
    output wire [             `LSBF_KIND_W-1:0] req_kind,
    output wire [                          1:0] req_beam,
    output wire                                 req_imm,
    output wire [               `LSBF_TS_W-1:0] req_ts,
    output wire                                 req_epoch,
    output wire [             `LSBF_DATA_W-1:0] req_arg0,
    output wire [             `LSBF_DATA_W-1:0] req_arg1,
    input  wire                                 rsp_valid,
    input  wire [                          1:0] rsp_src,
    input  wire                                 rsp_refused,
    output wire                                 treq_valid,
    input  wire                                 treq_ready,
    output wire [                          1:0] treq_beam,
    output wire [               `LSBF_TS_W-1:0] treq_start,
    output wire [       `LSBF_TRAIN_SLOT_W-1:0] treq_slot,
    output wire                                 treq_lag_set,
    output wire [              `LSBF_LAG_W-1:0] treq_lag,
    output wire [                   N_BEAM-1:0] resteer_req,
    output wire [                   N_BEAM-1:0] ho_discard,
    output wire [  `LSBF_MAST_IDX_W*N_BEAM-1:0] beam_mast,
    output wire [                   N_BEAM-1:0] beam_mast_valid,
    output wire [             `LSBF_DATA_W-1:0] ho_status,
    output wire [                         15:0] ho_beam_status,
    output wire                                 ev_ho_defer,
    output wire                                 ev_ho_done,
    output wire                                 ev_defer_alarm,
    output wire                                 ev_vel_alarm,
    output wire                                 ev_ho_train_skip,
    output wire                                 ev_ho_slot_conflict
);

  localparam TS_W = `LSBF_TS_W;
  localparam HALF = TS_W / 2;
  localparam DW = `LSBF_DATA_W;
  localparam MW = `LSBF_MAST_IDX_W;
  localparam UW = `LSBF_DIR_W;
  localparam SW = `LSBF_SHADOW_W;
  localparam TW = `LSBF_TRAIN_SLOT_W;
  localparam RW = `LSBF_RANGE_W;
  localparam CW = `LSBF_HO_CNT_W;
  localparam PW = 2;
  localparam BW = 2;
  localparam AUTO_OK = N_BEAM >= 3;
  localparam [TS_W-1:0] DECIDE_LEAD = `LSBF_HO_DECIDE_LEAD;
  localparam [TS_W-1:0] DECIDE_MIN = `LSBF_HO_DECIDE_MIN;
  localparam [TS_W-1:0] SWAP_LEAD = `LSBF_HO_SWAP_LEAD;

  // Sequencer request sources
  localparam [1:0] RQ_IDLE = 2'd0;
  localparam [1:0] RQ_VALID = 2'd1;
  localparam [1:0] RQ_WAIT = 2'd2;
  localparam [1:0] WHAT_INIT = 2'd0;
  localparam [1:0] WHAT_COMMIT = 2'd1;
  localparam [1:0] WHAT_SWAP = 2'd2;

  // Align the early copy of now
  // The time base sends now two cycles ahead. One register gives next
  // cycle's now for the split lateness check, a second gives this cycle's.
  reg [TS_W-1:0] now_next_reg;
  reg [TS_W-1:0] now_cur_reg;
  reg            epoch_next_reg;
  reg            epoch_cur_reg;

  always @(posedge clk) begin
    now_next_reg   <= now_ho;
    now_cur_reg    <= now_next_reg;
    epoch_next_reg <= epoch_ho;
    epoch_cur_reg  <= epoch_next_reg;
  end

  integer              b;

  wire                 clear = !rst_n || ctl_rst || !ctrl_auto;

  // Scheduler activity
  reg                  active_reg;
  reg                  init_pending_reg;

  // Queued swaps
  reg     [N_BEAM-1:0] swap_posted_reg;

  // Handover progress
  reg                  vel_alarm_reg;
  reg                  defer_alarm_reg;
  reg     [    CW-1:0] defer_cnt_reg;
  reg                  decided_reg;
  reg     [  TS_W-1:0] decide_ts_reg;
  reg                  commit_due_reg;
  reg     [    DW-1:0] commit_map_reg;
  reg                  commit_pending_reg;
  reg     [  TS_W-1:0] commit_early_reg;
  reg                  init_map_due_reg;
  reg     [    DW-1:0] init_map_reg;

  // Sequencer request
  reg     [       1:0] rq_state_reg;
  reg     [       1:0] rq_what_reg;
  reg     [    BW-1:0] rq_beam_reg;
  reg                  rq_imm_reg;
  reg     [  TS_W-1:0] rq_ts_reg;
  reg     [    DW-1:0] rq_arg0_reg;

  // Events
  reg                  ev_defer_reg;
  reg                  ev_done_reg;
  reg                  ev_defer_alarm_reg;
  reg                  ev_vel_alarm_reg;
  reg                  ev_skip_reg;
  reg                  ev_conflict_reg;
  reg     [N_BEAM-1:0] discard_reg;

  `include "lsbf_beam_bits.vh"

  // Pick out fields of one beam
  function [PW-1:0] port_of;
    input [PW*N_BEAM-1:0] ports;
    input integer beam;
    begin
      port_of = ports[beam*PW+:PW];
    end
  endfunction

  // Find the roles of the AHEAD beam and the next spare
  wire [PW*N_BEAM-1:0] role_port;
  wire [MW*N_BEAM-1:0] role_mast;
  wire [N_BEAM-1:0] role_mast_valid;
  wire [MW-1:0] role_ahead_mast;
  wire [N_BEAM-1:0] assigned;
  wire [BW-1:0] ahead_beam;
  wire [BW-1:0] behind_beam;
  wire [BW-1:0] spare_beam;
  wire [DW-1:0] map_next;
  wire [DW-1:0] map_rotated;
  wire treq_take = treq_valid && treq_ready;

  // Per-beam progress on its mast
  wire [N_BEAM-1:0] windowed;
  wire [N_BEAM-1:0] swapped;
  wire [TW*N_BEAM-1:0] slot;
  wire [N_BEAM-1:0] blocked;
  wire [N_BEAM-1:0] blocked_now;
  wire [N_BEAM-1:0] due_new;

  wire spare_ready = AUTO_OK && pick(role_mast_valid, spare_beam) && pick(swapped, spare_beam);

  // Count down to the next boundary, so no 64-bit subtract sits on a path
  // The count restarts from FRAME_LEN at every boundary. A load lands D_LOAD
  // cycles after its boundary, which the restart value takes into account.
  localparam LEN_W = `LSBF_FRAME_LEN_W;
  localparam [LEN_W-1:0] AFTER_BOUNDARY = 2;
  localparam [LEN_W-1:0] AFTER_LOAD = `LSBF_D_LOAD + 1;

  reg [LEN_W-1:0] to_next_reg;
  reg [      2:0] moved_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      to_next_reg <= {LEN_W{1'b1}};
      moved_reg   <= 3'b000;
    end else begin
      if (load_done) begin
        to_next_reg <= cfg_frame_len - AFTER_LOAD;
      end else if (frame_boundary) begin
        to_next_reg <= cfg_frame_len - AFTER_BOUNDARY;
      end else begin
        to_next_reg <= to_next_reg - 1'b1;
      end
      moved_reg <= {moved_reg[1:0], frame_boundary || load_done};
    end
  end

  // Judge nothing in the cycles after a boundary or a load
  wire boundary_moving = frame_boundary || load_done || (moved_reg != 3'b000);
  wire len_zero = cfg_frame_len == {LEN_W{1'b0}};
  wire [LEN_W-1:0] to_next = to_next_reg;
  wire decide_window = (to_next <= DECIDE_LEAD[LEN_W-1:0]) &&
      (to_next >= DECIDE_MIN[LEN_W-1:0]) && !boundary_moving && !len_zero;
  wire decide_start = geo_valid && active_reg && AUTO_OK && !vel_alarm_reg && !geo_alarm &&
      !decided_reg && !commit_due_reg && !commit_pending_reg && !load_pending &&
      decide_window && !init_pending_reg;
  wire decide_done;
  wire decide_past;

  lsbf_ho_decide u_decide (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (ctl_rst || !ctrl_auto || load_done),
      .start           (decide_start),
      .geo_u           (geo_u[ahead_beam*UW+:UW]),
      .geo_range_coarse(geo_range[ahead_beam*RW+`LSBF_HO_RANGE_SHIFT+:RW-`LSBF_HO_RANGE_SHIFT]),
      .geo_vel_coarse  (geo_vel[DW-1:`LSBF_HO_VEL_SHIFT]),
      .lead            (to_next[`LSBF_HO_DT_W-1:0]),
      .margin          (cfg_margin),
      .done            (decide_done),
      .past            (decide_past)
  );

  wire defer_now = decide_done && decide_past && !spare_ready;
  wire commit_now = decide_done && decide_past && spare_ready;

  // Judge the sequencer's answer
  wire rsp_mine = rq_state_reg == RQ_WAIT && rsp_valid && rsp_src == `LSBF_SRC_HO;
  wire rsp_ok = rsp_mine && !rsp_refused;
  wire rsp_bad = rsp_mine && rsp_refused;
  wire commit_refused = rsp_bad && rq_what_reg == WHAT_COMMIT;
  wire defer_event = defer_now || commit_refused;
  // Spot the boundary a cycle ahead by equality, which keeps a 64-bit compare
  // off the role update. A load moves the time base but also drops the handover.
  reg  commit_hit_reg;

  always @(posedge clk) begin
    if (clear) begin
      commit_hit_reg <= 1'b0;
    end else begin
      commit_hit_reg <= commit_pending_reg && now_cur_reg == commit_early_reg;
    end
  end

  wire commit_apply = commit_pending_reg && commit_hit_reg && !load_done;
  // Let a queued handover finish before INIT assigns the roles again
  wire allocate = init_pending_reg && geo_valid && AUTO_OK && !commit_due_reg &&
      !commit_pending_reg && !(rq_state_reg != RQ_IDLE && rq_what_reg == WHAT_COMMIT);

  // Take INIT and mark the scheduler active once the roles are assigned
  always @(posedge clk) begin
    if (clear) begin
      active_reg       <= 1'b0;
      init_pending_reg <= 1'b0;
    end else begin
      if (ho_init && AUTO_OK) begin
        init_pending_reg <= 1'b1;
      end else if (allocate) begin
        init_pending_reg <= 1'b0;
      end
      if (allocate) begin
        active_reg <= 1'b1;
      end
    end
  end

  // Assign roles at INIT and rotate them at a committed boundary

  lsbf_ho_roles #(
      .N_BEAM(N_BEAM),
      .N_MAST(N_MAST)
  ) u_roles (
      .clk         (clk),
      .clear       (clear),
      .allocate    (allocate),
      .rotate_now  (commit_apply && active_reg),
      .geo_mast_cur(geo_mast_cur),
      .port        (role_port),
      .mast        (role_mast),
      .mast_valid  (role_mast_valid),
      .ahead_mast  (role_ahead_mast),
      .assigned    (assigned),
      .ahead_beam  (ahead_beam),
      .behind_beam (behind_beam),
      .spare_beam  (spare_beam),
      .map_next    (map_next),
      .map_rotated (map_rotated)
  );

  // Count settled predictions, windows and swaps on each mast

  lsbf_ho_progress #(
      .N_BEAM(N_BEAM)
  ) u_progress (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .active            (active_reg),
      .geo_valid         (geo_valid),
      .geo_slot          (geo_slot),
      .role_port         (role_port),
      .role_mast_valid   (role_mast_valid),
      .assigned          (assigned),
      .shadow_state      (shadow_state),
      .train_busy        (train_busy),
      .treq_take         (treq_take),
      .treq_beam         (treq_beam),
      .frame_boundary    (frame_boundary),
      .cfg_train_interval(cfg_train_interval),
      .windowed          (windowed),
      .swapped           (swapped),
      .slot              (slot),
      .blocked           (blocked),
      .blocked_now       (blocked_now),
      .due_new           (due_new)
  );

  // Request training windows
  wire window_skip;

  lsbf_ho_window #(
      .N_BEAM(N_BEAM)
  ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (ctl_rst || !ctrl_auto),
      .now_next        (now_next_reg),
      .load_pending    (load_pending),
      .load_done       (load_done),
      .frame_boundary  (frame_boundary),
      .frame_last      (frame_last),
      .active          (active_reg),
      .due_new         (due_new),
      .first_window    (~windowed),
      .train_busy      (train_busy),
      .cfg_train_offset(cfg_train_offset),
      .geo_delay       (geo_delay),
      .slot            (slot),
      .treq_valid      (treq_valid),
      .treq_ready      (treq_ready),
      .treq_beam       (treq_beam),
      .treq_start      (treq_start),
      .treq_slot       (treq_slot),
      .treq_lag_set    (treq_lag_set),
      .treq_lag        (treq_lag),
      .skip            (window_skip)
  );

  // Queue a swap for the first ready shadow
  reg [N_BEAM-1:0] swap_wanted;

  always @* begin
    for (b = 0; b < N_BEAM; b = b + 1) begin
      swap_wanted[b] = active_reg && !swap_posted_reg[b] &&
          shadow_state[b*SW+:SW] == `LSBF_SHADOW_READY;
    end
  end

  // Swap at once, except while a handover is queued and its boundary is still
  // SWAP_LEAD away. The swap then takes the handover's timestamp, so the new
  // roles and weights switch on one sample. That boundary is the next one, the
  // one the count reaches, so no 64-bit compare is needed.
  wire [BW-1:0] swap_beam = beam_first(swap_wanted);
  wire next_near = to_next[LEN_W-1] || (to_next < SWAP_LEAD[LEN_W-1:0]);
  wire swap_imm = !commit_pending_reg || next_near;

  // Post one command at a time on the handover port
  wire rq_free = rq_state_reg == RQ_IDLE && !load_pending && !boundary_moving;
  wire rq_init = rq_free && init_map_due_reg;
  wire rq_commit = rq_free && !init_map_due_reg && commit_due_reg;
  wire rq_swap = rq_free && !init_map_due_reg && !commit_due_reg && swap_wanted != {N_BEAM{1'b0}};

  always @(posedge clk) begin
    if (clear) begin
      rq_state_reg <= RQ_IDLE;
      rq_what_reg  <= WHAT_INIT;
      rq_beam_reg  <= {BW{1'b0}};
      rq_imm_reg   <= 1'b0;
    end else begin
      case (rq_state_reg)
        RQ_IDLE: begin
          if (rq_init) begin
            rq_state_reg <= RQ_VALID;
            rq_what_reg  <= WHAT_INIT;
            rq_imm_reg   <= 1'b1;
          end else if (rq_commit) begin
            rq_state_reg <= RQ_VALID;
            rq_what_reg  <= WHAT_COMMIT;
            rq_imm_reg   <= 1'b0;
          end else if (rq_swap) begin
            rq_state_reg <= RQ_VALID;
            rq_what_reg  <= WHAT_SWAP;
            rq_beam_reg  <= swap_beam;
            rq_imm_reg   <= swap_imm;
          end
        end
        RQ_VALID: begin
          if (req_ready) begin
            rq_state_reg <= RQ_WAIT;
          end
        end
        default: begin
          if (rsp_mine) begin
            rq_state_reg <= RQ_IDLE;
          end
        end
      endcase
    end
  end

  // Mirror the request state and kind in flags that drive the port
  reg rq_valid_reg;
  reg rq_swap_reg;

  always @(posedge clk) begin
    if (clear) begin
      rq_valid_reg <= 1'b0;
      rq_swap_reg  <= 1'b0;
    end else if (rq_state_reg == RQ_IDLE) begin
      if (rq_init || rq_commit || rq_swap) begin
        rq_valid_reg <= 1'b1;
        rq_swap_reg  <= !rq_init && !rq_commit;
      end
    end else if (rq_state_reg == RQ_VALID && req_ready) begin
      rq_valid_reg <= 1'b0;
    end
  end

  // Stamp each command with the epoch it was planned in
  // Planned timestamps are dropped at a load and no command is loaded while
  // one is pending or just done, so the epoch of the loading cycle is the
  // epoch of the plan.
  wire [TS_W-1:0] rq_ts_next = rq_init ? now_cur_reg : decide_ts_reg;
  reg rq_low_zero_reg;
  reg rq_epoch_reg;

  always @(posedge clk) begin
    if (rq_init || rq_commit || rq_swap) begin
      rq_ts_reg       <= rq_ts_next;
      rq_low_zero_reg <= rq_ts_next[HALF-1:0] == {HALF{1'b0}};
      rq_epoch_reg    <= epoch_cur_reg;
    end
    if (rq_init) begin
      rq_arg0_reg <= init_map_reg;
    end else if (rq_commit) begin
      rq_arg0_reg <= commit_map_reg;
    end else if (rq_swap) begin
      rq_arg0_reg <= {{(DW - 1) {1'b0}}, 1'b1} << swap_beam;
    end
  end

  // Prepare the cycle before a commit's boundary while the request waits
  // Each half steps back on its own, the high one by the low half's borrow
  // noted when the timestamp was loaded.
  reg [TS_W-1:0] rq_ts_early_reg;

  always @(posedge clk) begin
    rq_ts_early_reg <= {
      rq_ts_reg[TS_W-1:HALF] - {{(HALF - 1) {1'b0}}, rq_low_zero_reg},
      rq_ts_reg[HALF-1:0] - 1'b1
    };
  end

  // Track queued swaps and discard a refused one
  always @(posedge clk) begin
    if (clear || load_done) begin
      swap_posted_reg <= {N_BEAM{1'b0}};
      discard_reg     <= {N_BEAM{1'b0}};
    end else begin
      discard_reg <= {N_BEAM{1'b0}};
      for (b = 0; b < N_BEAM; b = b + 1) begin
        // Keep a refused beam out until its discard lands, so it is not posted twice
        if (rsp_mine && rq_what_reg == WHAT_SWAP && rq_beam_reg == b[BW-1:0]) begin
          swap_posted_reg[b] <= 1'b1;
          discard_reg[b] <= rsp_refused && shadow_state[b*SW+:SW] == `LSBF_SHADOW_READY;
        end else if (shadow_state[b*SW+:SW] == `LSBF_SHADOW_GUARD ||
                     shadow_state[b*SW+:SW] == `LSBF_SHADOW_FREE) begin
          swap_posted_reg[b] <= 1'b0;
        end
      end
    end
  end

  // Run the handover from decision to boundary
  always @(posedge clk) begin
    if (clear || load_done) begin
      decided_reg        <= 1'b0;
      decide_ts_reg      <= {TS_W{1'b0}};
      commit_due_reg     <= 1'b0;
      commit_map_reg     <= {DW{1'b0}};
      commit_pending_reg <= 1'b0;
    end else begin
      if (decide_start) begin
        decided_reg   <= 1'b1;
        decide_ts_reg <= frame_next;
      end else if (frame_boundary) begin
        decided_reg <= 1'b0;
      end
      if (commit_now) begin
        commit_due_reg <= 1'b1;
        commit_map_reg <= map_rotated;
      end else if (rsp_mine && rq_what_reg == WHAT_COMMIT) begin
        commit_due_reg <= 1'b0;
      end
      if (rsp_ok && rq_what_reg == WHAT_COMMIT) begin
        commit_pending_reg <= 1'b1;
        commit_early_reg   <= rq_ts_early_reg;
      end else if (commit_apply) begin
        commit_pending_reg <= 1'b0;
      end
    end
  end

  // Post the initial map once the roles are assigned
  always @(posedge clk) begin
    if (clear) begin
      init_map_due_reg <= 1'b0;
      init_map_reg     <= {DW{1'b0}};
    end else if (allocate) begin
      init_map_due_reg <= 1'b1;
      init_map_reg     <= map_next;
    end else if (rsp_ok && rq_what_reg == WHAT_INIT) begin
      init_map_due_reg <= 1'b0;
    end
  end

  // Count deferrals and raise the alarms
  wire defer_limit_hit = cfg_defer_limit != {CW{1'b0}} &&
      defer_cnt_reg + 1'b1 == cfg_defer_limit && !defer_alarm_reg;
  wire vel_turned = geo_valid && active_reg && geo_vel[DW-1] && !vel_alarm_reg;

  always @(posedge clk) begin
    if (clear || allocate) begin
      defer_cnt_reg   <= {CW{1'b0}};
      defer_alarm_reg <= 1'b0;
      vel_alarm_reg   <= 1'b0;
    end else begin
      if (commit_apply) begin
        defer_cnt_reg <= {CW{1'b0}};
      end else if (defer_event && defer_cnt_reg != {CW{1'b1}}) begin
        defer_cnt_reg <= defer_cnt_reg + 1'b1;
      end
      if (defer_event && defer_limit_hit) begin
        defer_alarm_reg <= 1'b1;
      end
      if (vel_turned) begin
        vel_alarm_reg <= 1'b1;
      end
    end
  end

  // Ask for re-steers as the directions move
  lsbf_ho_resteer #(
      .N_BEAM(N_BEAM)
  ) u_resteer (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .active          (active_reg),
      .geo_valid       (geo_valid),
      .geo_u           (geo_u),
      .geo_v           (geo_v),
      .role_mast_valid (role_mast_valid),
      .assigned        (assigned),
      .windowed        (windowed),
      .shadow_state    (shadow_state),
      .train_busy      (train_busy),
      .treq_valid      (treq_valid),
      .treq_take       (treq_take),
      .treq_beam       (treq_beam),
      .cfg_resteer_step(cfg_resteer_step),
      .resteer_req     (resteer_req)
  );

  // Pulse the events

  always @(posedge clk) begin
    if (clear) begin
      ev_defer_reg       <= 1'b0;
      ev_done_reg        <= 1'b0;
      ev_defer_alarm_reg <= 1'b0;
      ev_vel_alarm_reg   <= 1'b0;
      ev_skip_reg        <= 1'b0;
      ev_conflict_reg    <= 1'b0;
    end else begin
      ev_defer_reg       <= defer_event;
      ev_done_reg        <= commit_apply;
      ev_defer_alarm_reg <= defer_event && defer_limit_hit;
      ev_vel_alarm_reg   <= vel_turned;
      ev_skip_reg        <= window_skip;
      ev_conflict_reg    <= (blocked_now & ~blocked) != {N_BEAM{1'b0}};
    end
  end

  // Show roles and progress
  reg [15:0] beam_status;

  always @* begin
    beam_status = 16'h0000;
    for (b = 0; b < N_BEAM; b = b + 1) begin
      if (active_reg) begin
        case (port_of(
            role_port, b
        ))
          2'd0:    beam_status[2*b+:2] = `LSBF_HO_ROLE_AHEAD;
          2'd1:    beam_status[2*b+:2] = `LSBF_HO_ROLE_BEHIND;
          default: beam_status[2*b+:2] = `LSBF_HO_ROLE_SPARE;
        endcase
      end
      beam_status[8+b]  = swapped[b];
      beam_status[12+b] = role_mast_valid[b];
    end
  end

  reg [DW-1:0] status_word;

  always @* begin
    status_word             = {DW{1'b0}};
    status_word[1:0]        = active_reg ? ahead_beam : 2'd0;
    status_word[3:2]        = active_reg ? behind_beam : 2'd0;
    status_word[4]          = active_reg;
    status_word[6]          = defer_alarm_reg;
    status_word[7]          = vel_alarm_reg;
    status_word[15:8]       = defer_cnt_reg;
    status_word[23:16]      = role_ahead_mast;
    status_word[24+:N_BEAM] = blocked;
    status_word[28]         = commit_pending_reg;
    status_word[29]         = geo_alarm;
  end

  assign init_allowed        = AUTO_OK && ctrl_auto;
  assign init_busy           = init_pending_reg;

  assign req_valid           = rq_valid_reg;
  assign req_kind            = rq_swap_reg ? `LSBF_KIND_SWAP : `LSBF_KIND_MAP;
  assign req_beam            = rq_beam_reg;
  assign req_imm             = rq_imm_reg;
  assign req_ts              = rq_ts_reg;
  assign req_epoch           = rq_epoch_reg;
  assign req_arg0            = rq_arg0_reg;
  assign req_arg1            = {DW{1'b0}};


  assign ho_discard          = discard_reg;
  assign beam_mast           = role_mast;
  assign beam_mast_valid     = role_mast_valid;
  assign ho_status           = status_word;
  assign ho_beam_status      = beam_status;

  assign ev_ho_defer         = ev_defer_reg;
  assign ev_ho_done          = ev_done_reg;
  assign ev_defer_alarm      = ev_defer_alarm_reg;
  assign ev_vel_alarm        = ev_vel_alarm_reg;
  assign ev_ho_train_skip    = ev_skip_reg;
  assign ev_ho_slot_conflict = ev_conflict_reg;

endmodule
