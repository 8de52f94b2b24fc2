// Handover scheduler testbench

module tb_ho #(
    parameter int N_BEAM = 4,
    parameter int N_MAST = 16
);

  // Constants of the interface specification
  localparam int D_MIN = 20;
  localparam int GUARD_LEN = 64;
  localparam int RST_LEN = 16;
  localparam int FRAME_LEN = 8192;
  localparam int TRAIN_OFFSET = 1000;
  localparam int TRAIN_LAT = 3000;
  localparam int RESTEER_LAT = 300;
  localparam int GEO_PERIOD = 400;
  localparam int GEO_LAT = 12;
  localparam real FS = 400.0e6;
  localparam real C_LIGHT = 299792458.0;

  // Bench geometry: masts every 2 m, 0.5 m off the track, passed fast
  localparam real MAST_X0 = 1.0;
  localparam real MAST_SPACING = 2.0;
  localparam real MAST_Y = 0.5;
  localparam real SPEED = 2000.0;
  localparam real MARGIN_M = 0.25;

  // Register offsets of the ho window
  localparam logic [15:0] ADDR_HO_CTRL = 16'h00E0;
  localparam logic [15:0] ADDR_HO_CFG = 16'h00E4;
  localparam logic [15:0] ADDR_HO_MARGIN = 16'h00E8;
  localparam logic [15:0] ADDR_HO_STATUS = 16'h00F8;
  localparam logic [15:0] ADDR_TRK_STATUS = 16'h00FC;

  localparam logic [1:0] SH_FREE = 2'd0;
  localparam logic [1:0] SH_READY = 2'd1;
  localparam logic [1:0] SH_QUEUED = 2'd2;
  localparam logic [1:0] SH_GUARD = 2'd3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int frame_len = FRAME_LEN;
  logic ctl_rst = 1'b0;
  logic ctrl_auto = 1'b0;
  string test_name;
  int errors = 0;
  longint cycle_limit = 10_000_000;

  always #5 clk = !clk;

  // Report a failed check
  task automatic fail(input string what);
    errors++;
    $error("[%0t] %s", $time, what);
  endtask

  // Time base
  // The scheduler's copy of now runs ahead by its lead, so the bench delays
  // it by as much to check against now itself.
  logic frame_sync = 1'b0;
  logic load_arm = 1'b0;
  logic [63:0] load_value = '0;
  logic [63:0] ts_now;
  logic [63:0] now_ho;
  logic epoch_ho;
  logic req_epoch;
  logic load_pending;
  logic load_done;
  logic [63:0] load_delta;
  logic frame_boundary;
  logic [63:0] frame_last;
  logic [63:0] frame_next;

  lsbf_timebase u_timebase (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_sync    (frame_sync),
      .cfg_frame_len (frame_len),
      .cfg_load_value(load_value),
      .load_arm      (load_arm),
      .now_ho        (now_ho),
      .epoch_ho      (epoch_ho),
      .load_pending  (load_pending),
      .load_done     (load_done),
      .load_delta    (load_delta),
      .frame_boundary(frame_boundary),
      .frame_last    (frame_last),
      .frame_next    (frame_next)
  );

  localparam int LEAD_HO = int'(`LSBF_LEAD_HO);

  logic [63:0] now_late[16];
  logic epoch_late[16];
  logic epoch_now;

  always_ff @(posedge clk) begin
    now_late[0]   <= now_ho;
    epoch_late[0] <= epoch_ho;
    for (int i = 1; i < 16; i++) begin
      now_late[i]   <= now_late[i-1];
      epoch_late[i] <= epoch_late[i-1];
    end
  end

  assign ts_now    = LEAD_HO == 0 ? now_ho : now_late[LEAD_HO-1];
  assign epoch_now = LEAD_HO == 0 ? epoch_ho : epoch_late[LEAD_HO-1];

  // Register window
  logic win_req = 1'b0;
  logic win_we = 1'b0;
  logic [15:0] win_addr = '0;
  logic [31:0] win_wdata = '0;
  logic [31:0] win_wmask = '0;
  logic win_ack;
  logic [31:0] win_rdata;
  logic win_err;

  logic [7:0] cfg_train_interval;
  logic [7:0] cfg_defer_limit;
  logic [7:0] cfg_resteer_step;
  logic [N_BEAM-1:0] cfg_trk_en;
  logic [2:0] cfg_acq_shift;
  logic [19:0] cfg_margin;
  logic [15:0] cfg_kp, cfg_ki, cfg_kr, cfg_load_offset, cfg_acq_thresh, cfg_exit_thresh;
  logic ho_init;
  logic trk_restart;
  logic init_allowed;
  logic init_busy;
  logic [31:0] ho_status;
  logic [15:0] ho_beam_status;

  lsbf_regs_ho #(
      .N_BEAM(N_BEAM)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .win_req           (win_req),
      .win_we            (win_we),
      .win_addr          (win_addr),
      .win_wdata         (win_wdata),
      .win_wmask         (win_wmask),
      .win_ack           (win_ack),
      .win_rdata         (win_rdata),
      .win_err           (win_err),
      .cfg_train_interval(cfg_train_interval),
      .cfg_defer_limit   (cfg_defer_limit),
      .cfg_resteer_step  (cfg_resteer_step),
      .cfg_trk_en        (cfg_trk_en),
      .cfg_acq_shift     (cfg_acq_shift),
      .cfg_margin        (cfg_margin),
      .cfg_kp            (cfg_kp),
      .cfg_ki            (cfg_ki),
      .cfg_kr            (cfg_kr),
      .cfg_load_offset   (cfg_load_offset),
      .cfg_acq_thresh    (cfg_acq_thresh),
      .cfg_exit_thresh   (cfg_exit_thresh),
      .ho_init           (ho_init),
      .trk_restart       (trk_restart),
      .init_allowed      (init_allowed),
      .init_busy         (init_busy),
      .ho_status         (ho_status),
      .ho_beam_status    (ho_beam_status),
      .trk_mode          ('0)
  );

  // Scheduler
  logic [32*N_BEAM-1:0] train_offsets;
  logic geo_valid = 1'b0;
  logic [16*N_BEAM-1:0] geo_u = '0;
  logic [16*N_BEAM-1:0] geo_v = '0;
  logic [32*N_BEAM-1:0] geo_range = '0;
  logic [32*N_BEAM-1:0] geo_delay = '0;
  logic [2*N_BEAM-1:0] geo_slot = '0;
  logic [31:0] geo_vel = '0;
  logic [7:0] geo_mast_cur = '0;
  logic geo_alarm = 1'b0;
  logic [2*N_BEAM-1:0] shadow_state;
  logic [N_BEAM-1:0] train_busy;
  logic req_valid;
  logic req_ready;
  logic [1:0] req_kind;
  logic [1:0] req_beam;
  logic req_imm;
  logic [63:0] req_ts;
  logic [31:0] req_arg0;
  logic [31:0] req_arg1;
  logic rsp_valid = 1'b0;
  logic [1:0] rsp_src = '0;
  logic rsp_refused = 1'b0;
  logic treq_valid;
  logic treq_ready = 1'b1;
  logic [1:0] treq_beam;
  logic [63:0] treq_start;
  logic [1:0] treq_slot;
  logic treq_lag_set;
  logic [3:0] treq_lag;
  logic [N_BEAM-1:0] resteer_req;
  logic [N_BEAM-1:0] ho_discard;
  logic [8*N_BEAM-1:0] beam_mast;
  logic [N_BEAM-1:0] beam_mast_valid;
  logic ev_ho_defer, ev_ho_done, ev_defer_alarm, ev_vel_alarm, ev_ho_train_skip;
  logic ev_ho_slot_conflict;

  lsbf_handover #(
      .N_BEAM(N_BEAM),
      .N_MAST(N_MAST)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_rst            (ctl_rst),
      .ctrl_auto          (ctrl_auto),
      .ho_init            (ho_init),
      .init_allowed       (init_allowed),
      .init_busy          (init_busy),
      .cfg_train_interval (cfg_train_interval),
      .cfg_defer_limit    (cfg_defer_limit),
      .cfg_resteer_step   (cfg_resteer_step),
      .cfg_margin         (cfg_margin),
      .cfg_frame_len      (frame_len),
      .cfg_train_offset   (train_offsets),
      .now_ho             (now_ho),
      .epoch_ho           (epoch_ho),
      .load_pending       (load_pending),
      .load_done          (load_done),
      .frame_boundary     (frame_boundary),
      .frame_last         (frame_last),
      .frame_next         (frame_next),
      .geo_valid          (geo_valid),
      .geo_u              (geo_u),
      .geo_v              (geo_v),
      .geo_range          (geo_range),
      .geo_delay          (geo_delay),
      .geo_slot           (geo_slot),
      .geo_vel            (geo_vel),
      .geo_mast_cur       (geo_mast_cur),
      .geo_alarm          (geo_alarm),
      .shadow_state       (shadow_state),
      .train_busy         (train_busy),
      .req_valid          (req_valid),
      .req_ready          (req_ready),
      .req_kind           (req_kind),
      .req_beam           (req_beam),
      .req_imm            (req_imm),
      .req_ts             (req_ts),
      .req_epoch          (req_epoch),
      .req_arg0           (req_arg0),
      .req_arg1           (req_arg1),
      .rsp_valid          (rsp_valid),
      .rsp_src            (rsp_src),
      .rsp_refused        (rsp_refused),
      .treq_valid         (treq_valid),
      .treq_ready         (treq_ready),
      .treq_beam          (treq_beam),
      .treq_start         (treq_start),
      .treq_slot          (treq_slot),
      .treq_lag_set       (treq_lag_set),
      .treq_lag           (treq_lag),
      .resteer_req        (resteer_req),
      .ho_discard         (ho_discard),
      .beam_mast          (beam_mast),
      .beam_mast_valid    (beam_mast_valid),
      .ho_status          (ho_status),
      .ho_beam_status     (ho_beam_status),
      .ev_ho_defer        (ev_ho_defer),
      .ev_ho_done         (ev_ho_done),
      .ev_defer_alarm     (ev_defer_alarm),
      .ev_vel_alarm       (ev_vel_alarm),
      .ev_ho_train_skip   (ev_ho_train_skip),
      .ev_ho_slot_conflict(ev_ho_slot_conflict)
  );

  // ------------------------------------------------------------------
  // Register window tasks

  task automatic win_access(input logic we, input logic [15:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output logic err);
    @(negedge clk);
    win_req   = 1'b1;
    win_we    = we;
    win_addr  = addr;
    win_wdata = data;
    win_wmask = 32'hFFFF_FFFF;
    do @(posedge clk); while (!win_ack);
    rdata = win_rdata;
    err   = win_err;
    @(negedge clk);
    win_req = 1'b0;
    win_we  = 1'b0;
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic expect_err = 1'b0);
    logic [31:0] unused;
    logic err;
    win_access(1'b1, addr, data, unused, err);
    if (err !== expect_err) fail($sformatf("write %h: err %b, expected %b", addr, err, expect_err));
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    win_access(1'b0, addr, '0, data, err);
    if (err) fail($sformatf("read %h: SLVERR", addr));
  endtask

  // ------------------------------------------------------------------
  // Bench geometry: position, masts, predictions

  real pos0_m = 0.0;
  longint cycle = 0;
  real speed = SPEED;
  real mast_x0 = MAST_X0;
  real mast_spacing = MAST_SPACING;
  real mast_y = MAST_Y;
  real margin_m = MARGIN_M;
  real start_pos = 0.0;
  logic [1:0] mast_slot[N_MAST];
  logic geo_run = 1'b0;
  logic vel_glitch = 1'b0;

  function automatic real mast_x(input int m);
    return mast_x0 + mast_spacing * m;
  endfunction

  // Place the train by bench cycle, which a timestamp load does not move
  function automatic real pos_at(input longint at_cycle);
    return pos0_m + speed * real'(at_cycle) / FS;
  endfunction

  function automatic int next_mast(input real pos);
    for (int m = 0; m < N_MAST; m++) begin
      if (mast_x(m) > pos) return m;
    end
    return N_MAST - 1;
  endfunction

  // Tick every GEO_PERIOD cycles and publish GEO_LAT later
  int geo_count = 0;
  longint tick_cycle;

  always @(posedge clk) begin
    geo_valid <= 1'b0;
    if (!rst_n || !geo_run) begin
      geo_count <= 0;
    end else begin
      geo_count <= (geo_count == GEO_PERIOD - 1) ? 0 : geo_count + 1;
      if (geo_count == 0) tick_cycle = cycle;
      if (geo_count == GEO_LAT && !geo_alarm) begin
        real pos;
        pos = pos_at(tick_cycle);
        for (int b = 0; b < N_BEAM; b++) begin
          int m;
          m = beam_mast[8*b+:8];
          if (beam_mast_valid[b] && m < N_MAST) begin
            real dx, r;
            dx = mast_x(m) - pos;
            r  = $sqrt(dx * dx + mast_y * mast_y);
            geo_u[16*b+:16] <= 16'($rtoi(dx / r * 16384.0));
            geo_v[16*b+:16] <= 16'($rtoi(mast_y / r * 16384.0));
            geo_range[32*b+:32] <= 32'($rtoi(r * 1024.0));
            geo_delay[32*b+:32] <= 32'($rtoi(r / C_LIGHT * FS * 256.0));
            geo_slot[2*b+:2] <= mast_slot[m];
          end
        end
        geo_vel <= vel_glitch ? -32'sd65536 : 32'($rtoi(speed * 65536.0));
        geo_mast_cur <= 8'(next_mast(pos));
        geo_valid <= 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Bench sequencer, shadows, correlator and generator

  typedef struct {
    logic [1:0] kind;
    logic [1:0] beam;
    longint ts;
    logic [31:0] arg0;
  } cmd_t;

  cmd_t queue[$];
  logic [1:0] shadow[N_BEAM];
  int guard_left[N_BEAM];
  logic [N_BEAM-1:0] busy;
  int result_at[N_BEAM];
  int resteer_at[N_BEAM];
  logic [N_BEAM-1:0] block_train = '0;
  longint block_from[N_BEAM];
  longint window_at[N_BEAM];
  logic [31:0] train_offset = 32'(TRAIN_OFFSET);
  logic [31:0] offset_step = 32'd0;
  int train_lat = TRAIN_LAT;
  logic [N_BEAM-1:0] window_seen = '0;
  int window_tol = 1;
  int windows_checked = 0;
  int windows_carried = 0;
  int refuse_swaps = 0;
  int refuse_maps = 0;
  logic [31:0] map_applied = 32'h0;
  int map_count = 0;
  int same_sample = 0;
  int swaps_applied[N_BEAM];
  int windows[N_BEAM];
  int discards[N_BEAM];
  int resteers[N_BEAM];
  int train_swaps_now = 0;
  int resteer_swaps_held = 0;
  int marked_swaps_held = 0;
  logic [N_BEAM-1:0] soft_ready = '0;
  logic [N_BEAM-1:0] soft_marked = '0;
  int ahead_swapped_on_map = 0;
  logic [1:0] map_ahead;
  int train_swaps_held = 0;
  logic pend_rsp = 1'b0;
  logic pend_refused = 1'b0;

  // Model every bank as steering-vector weights, pointed where its run took the direction
  logic resteer_drop = 1'b0;
  real resteer_dir[N_BEAM];
  real shadow_dir[N_BEAM];
  longint resteer_taken[N_BEAM];
  longint shadow_taken[N_BEAM];
  real active_dir[N_BEAM];
  logic [N_BEAM-1:0] active_known;
  longint applied_at[N_BEAM];

  function automatic real geo_dir(input int b);
    return real'($signed(geo_u[16*b+:16])) / 16384.0;
  endfunction

  assign req_ready = rst_n && !ctl_rst;

  // Offset of beam b is train_offset + b * offset_step
  always_comb begin
    for (int b = 0; b < N_BEAM; b++) train_offsets[32*b+:32] = train_offset + 32'(b) * offset_step;
  end

  logic [N_BEAM-1:0] busy_q = '0;

  always @(posedge clk) busy_q <= busy;

  always_comb begin
    for (int b = 0; b < N_BEAM; b++) begin
      shadow_state[2*b+:2] = shadow[b];
      train_busy[b] = busy[b];
    end
  end

  // Judge a request as the sequencer does
  function automatic logic judge_refused(input logic [1:0] kind, input logic [1:0] beam,
                                         input logic imm, input longint ts,
                                         input logic [31:0] arg0);
    if (!imm && ts < longint'(ts_now) + D_MIN) return 1'b1;
    if (queue.size() >= 16) return 1'b1;
    if (kind == 2'd0) begin
      for (int b = 0; b < N_BEAM; b++) begin
        if (arg0[b] && shadow[b] != SH_READY) return 1'b1;
      end
      if (refuse_swaps > 0) return 1'b1;
    end
    if (kind == 2'd2 && refuse_maps > 0) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rsp_valid <= 1'b0;
    if (!rst_n) begin
      queue.delete();
      for (int b = 0; b < N_BEAM; b++) begin
        shadow[b] <= SH_FREE;
        guard_left[b] <= 0;
        result_at[b] <= -1;
        resteer_at[b] <= -1;
        swaps_applied[b] <= 0;
        block_from[b] = 0;
        window_at[b]  = 0;
        windows[b]  <= 0;
        discards[b] <= 0;
        resteers[b] <= 0;
      end
      busy <= '0;
      active_known <= '0;
      map_applied <= 32'h0F_E40F_E4;
    end else begin
      // Take and judge a request
      if (req_valid && req_ready) begin
        logic refused;
        cmd_t cmd;
        refused = judge_refused(req_kind, req_beam, req_imm, longint'(req_ts), req_arg0);
        if (!req_imm && longint'(req_ts) < longint'(ts_now) + D_MIN)
          fail($sformatf("late command kind %0d at %0d, now %0d", req_kind, req_ts, ts_now));
        if (load_pending) fail("request during a pending timestamp load");
        if (req_epoch !== epoch_now)
          fail($sformatf("command kind %0d stamped with epoch %0d in epoch %0d", req_kind, req_epoch,
                         epoch_now));
        if (req_kind == 2'd0 && shadow[req_beam] != SH_READY)
          fail($sformatf("swap of beam %0d whose shadow is %0d", req_beam, shadow[req_beam]));
        if (req_kind == 2'd0) check_swap_timing(req_beam, req_imm, longint'(req_ts));
        if (req_kind == 2'd0 && refuse_swaps > 0) refuse_swaps--;
        if (req_kind == 2'd2 && refuse_maps > 0) refuse_maps--;
        rsp_valid <= 1'b1;
        rsp_src <= 2'd1;
        rsp_refused <= refused;
        if (!refused) begin
          cmd.kind = req_kind;
          cmd.beam = req_beam;
          cmd.ts   = req_imm ? longint'(ts_now) + D_MIN : longint'(req_ts);
          cmd.arg0 = req_arg0;
          queue.push_back(cmd);
          if (req_kind == 2'd0) shadow[req_beam] <= SH_QUEUED;
          if (req_kind == 2'd2) check_map(req_arg0);
        end
      end

      // Apply commands whose time has come, noting a map and a swap together
      begin
        logic map_now, swap_now;
        map_now  = 1'b0;
        swap_now = 1'b0;
        foreach (queue[i]) begin
          if (queue[i].ts == longint'(ts_now) && queue[i].kind == 2'd2) map_now = 1'b1;
          if (queue[i].ts == longint'(ts_now) && queue[i].kind == 2'd0) swap_now = 1'b1;
        end
        if (map_now && swap_now) same_sample++;
        if (map_now) begin
          foreach (queue[i]) begin
            if (queue[i].ts == longint'(ts_now) && queue[i].kind == 2'd2)
              map_ahead = queue[i].arg0[1:0];
          end
          foreach (queue[i]) begin
            if (queue[i].ts == longint'(ts_now) && queue[i].kind == 2'd0 && queue[i].arg0[map_ahead])
              ahead_swapped_on_map++;
          end
        end
      end
      for (int i = queue.size() - 1; i >= 0; i--) begin
        if (queue[i].ts == longint'(ts_now)) begin
          if (queue[i].kind == 2'd0) begin
            for (int b = 0; b < N_BEAM; b++) begin
              if (queue[i].arg0[b]) begin
                shadow[b] <= SH_GUARD;
                guard_left[b] <= GUARD_LEN;
                active_dir[b] <= shadow_dir[b];
                active_known[b] <= 1'b1;
                applied_at[b] <= cycle;
                if (result_at[b] < 0) busy[b] <= 1'b0;
                swaps_applied[b] <= swaps_applied[b] + 1;
              end
            end
          end else if (queue[i].kind == 2'd2) begin
            map_applied <= queue[i].arg0;
            map_count   <= map_count + 1;
          end
          queue.delete(i);
        end
      end

      // Cancel the queue at a timestamp load
      if (load_done) begin
        foreach (queue[i]) begin
          if (queue[i].kind == 2'd0) begin
            for (int b = 0; b < N_BEAM; b++) if (queue[i].arg0[b]) shadow[b] <= SH_READY;
          end
        end
        queue.delete();
      end

      // Run out the guard
      for (int b = 0; b < N_BEAM; b++) begin
        if (shadow[b] == SH_GUARD) begin
          if (guard_left[b] <= 1) shadow[b] <= SH_FREE;
          else guard_left[b] <= guard_left[b] - 1;
        end
      end

      // Discard a ready shadow
      for (int b = 0; b < N_BEAM; b++) begin
        if (ho_discard[b]) begin
          discards[b] <= discards[b] + 1;
          if (shadow[b] == SH_READY) begin
            shadow[b] <= SH_FREE;
            if (result_at[b] < 0) busy[b] <= 1'b0;
          end else begin
            fail($sformatf("discard of beam %0d whose shadow is %0d", b, shadow[b]));
          end
        end
      end

      // Mark a free shadow ready, as software would
      for (int b = 0; b < N_BEAM; b++) begin
        if (soft_ready[b]) begin
          if (shadow[b] == SH_FREE) begin
            shadow[b] <= SH_READY;
            shadow_dir[b] <= geo_dir(b);
            shadow_taken[b] <= cycle;
            soft_marked[b] = 1'b1;
          end else begin
            fail($sformatf("beam %0d not free when marked ready", b));
          end
          soft_ready[b] = 1'b0;
        end
      end

      // Train: busy from the window to the swap, result after train_lat
      if (treq_valid && treq_ready) begin
        busy[treq_beam] <= 1'b1;
        result_at[treq_beam] <= int'(cycle) + train_lat;
        window_at[treq_beam] <= cycle;
        windows[treq_beam] <= windows[treq_beam] + 1;
        check_window();
      end
      for (int b = 0; b < N_BEAM; b++) begin
        if (result_at[b] >= 0 && cycle >= result_at[b] &&
            !(block_train[b] && window_at[b] >= block_from[b]) && shadow[b] == SH_FREE &&
            !ho_discard[b]) begin
          shadow[b] <= SH_READY;
          shadow_dir[b] <= geo_dir(b);
          shadow_taken[b] <= cycle;
          result_at[b] <= -1;
        end
        if (resteer_req[b]) begin
          resteers[b] <= resteers[b] + 1;
          if (shadow[b] != SH_FREE || busy[b]) fail($sformatf("re-steer of busy beam %0d", b));
          if (!resteer_drop) begin
            resteer_at[b] <= int'(cycle) + RESTEER_LAT;
            resteer_dir[b] <= geo_dir(b);
            resteer_taken[b] <= cycle;
          end
        end
        if (resteer_at[b] >= 0 && cycle >= resteer_at[b]) begin
          if (shadow[b] == SH_FREE && !busy[b]) begin
            shadow[b] <= SH_READY;
            shadow_dir[b] <= resteer_dir[b];
            shadow_taken[b] <= resteer_taken[b];
          end
          resteer_at[b] <= -1;
        end
      end

      // Free queued and ready shadows in a control-plane reset
      if (ctl_rst) begin
        queue.delete();
        for (int b = 0; b < N_BEAM; b++) begin
          if (shadow[b] == SH_READY || shadow[b] == SH_QUEUED) shadow[b] <= SH_FREE;
          result_at[b]  <= -1;
          resteer_at[b] <= -1;
        end
        busy <= '0;
      end
    end
  end

  // Check a swap against the rule: while a handover is queued for B and B is
  // at least 32 ahead, a swap waits for B, otherwise it is immediate. The
  // scheduler forms a request a cycle before the judgement, so a boundary 30
  // to 33 cycles ahead may go either way.
  task automatic check_swap_timing(input logic [1:0] beam, input logic imm, input longint ts);
    longint handover_ts;
    longint ahead;
    handover_ts = -1;
    foreach (queue[i]) begin
      if (queue[i].kind == 2'd2 && queue[i].ts > longint'(ts_now)) handover_ts = queue[i].ts;
    end
    ahead = handover_ts - longint'(ts_now);
    if ((handover_ts < 0 || ahead < 30) && !imm)
      fail(
          $sformatf(
          "swap of beam %0d timed for %0d, expected immediate (handover %0d)", beam, ts, handover_ts
          ));
    if (handover_ts >= 0 && ahead > 33 && imm)
      fail($sformatf("swap of beam %0d immediate with a handover queued for %0d", beam, handover_ts
           ));
    if (!imm && ts != handover_ts)
      fail($sformatf("swap of beam %0d timed for %0d, handover at %0d", beam, ts, handover_ts));
    if (busy_q[beam] && imm) train_swaps_now++;
    if (busy_q[beam] && !imm) train_swaps_held++;
    if (!busy_q[beam] && !imm) resteer_swaps_held++;
    if (soft_marked[beam] && !imm) marked_swaps_held++;
    soft_marked[beam] = 1'b0;
  endtask

  // Check that a map is a permutation with the scheduler's enables
  task automatic check_map(input logic [31:0] word);
    logic [3:0] seen;
    seen = '0;
    for (int p = 0; p < N_BEAM; p++) begin
      if (seen[word[2*p+:2]]) fail($sformatf("map %h names a beam twice", word));
      seen[word[2*p+:2]] = 1'b1;
      if (word[16+2*p+:2] != word[2*p+:2]) fail($sformatf("map %h: tx map differs", word));
    end
    if (word[11:8] != 4'((1 << N_BEAM) - 1)) fail($sformatf("map %h: rx enables", word));
    if (word[27:24] != 4'b0011) fail($sformatf("map %h: tx enables", word));
  endtask

  // Check a window against the prediction
  task automatic check_window();
    longint expect_start;
    int b;
    b = treq_beam;
    expect_start = longint'(frame_last) + train_offsets[32*b+:32] +
        ((geo_delay[32*b+:32] + 128) >> 8) - 8;
    windows_checked++;
    if ((expect_start >> 32) != (longint'(frame_last) >> 32)) windows_carried++;
    if (longint'(treq_start) < expect_start - window_tol ||
        longint'(treq_start) > expect_start + window_tol)
      fail($sformatf("window of beam %0d at %0d, expected %0d", b, treq_start, expect_start));
    if (longint'(treq_start) < longint'(ts_now) + 32) fail("window requested too late");
    if (treq_slot != geo_slot[2*b+:2]) fail("window slot differs from the mast's");
    if (!beam_mast_valid[b]) fail("window for a beam without a mast");
    if (treq_lag_set !== !window_seen[b] || treq_lag != 4'd8)
      fail($sformatf(
           "window of beam %0d: lag set %b, lag %0d, first on its mast %b",
           b,
           treq_lag_set,
           treq_lag,
           !window_seen[b]
           ));
    window_seen[b] = 1'b1;
  endtask

  // Require the first window on a new mast within three boundaries of settling
  int since_assign[N_BEAM];
  logic check_first_window = 1'b0;

  always @(posedge clk) begin
    for (int b = 0; b < N_BEAM; b++) begin
      if (!rst_n || window_seen[b] || !beam_mast_valid[b] || geo_alarm) since_assign[b] = 0;
      else if (frame_boundary) since_assign[b]++;
      if (check_first_window && since_assign[b] > 3)
        fail($sformatf("beam %0d has no window three boundaries after its mast", b));
    end
  end

  // Forget the windows of a beam whose mast changes
  logic [8*N_BEAM-1:0] mast_seen = '0;
  logic [  N_BEAM-1:0] mast_valid_seen = '0;

  always @(posedge clk) begin
    for (int b = 0; b < N_BEAM; b++) begin
      if (beam_mast[8*b+:8] != mast_seen[8*b+:8] || beam_mast_valid[b] != mast_valid_seen[b])
        window_seen[b] = 1'b0;
    end
    mast_seen <= beam_mast;
    mast_valid_seen <= beam_mast_valid;
  end

  // ------------------------------------------------------------------
  // Handover monitor

  int done_count = 0;
  int defer_count = 0;
  int defer_alarm_count = 0;
  int vel_alarm_count = 0;
  int skip_count = 0;
  int conflict_count = 0;
  int ahead_mast = -1;
  longint last_done_ts = 0;
  logic check_physics = 1'b1;

  function automatic int beam_on_port(input logic [31:0] word, input int port);
    return word[2*port+:2];
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (ev_ho_defer) defer_count++;
      if (ev_defer_alarm) defer_alarm_count++;
      if (ev_vel_alarm) vel_alarm_count++;
      if (ev_ho_train_skip) skip_count++;
      if (ev_ho_slot_conflict) conflict_count++;
      if (ev_ho_done) begin
        real pos_b;
        longint b_ts;
        int a;
        done_count++;
        b_ts = longint'(ts_now) - 1;
        pos_b = pos_at(cycle - 1);
        a = beam_on_port(map_applied, 0);
        $display("[%0t] handover %0d at %0d: position %0.3f m, AHEAD beam %0d on mast %0d", $time,
                 done_count, b_ts, pos_b, a, beam_mast[8*a+:8]);
        if ((b_ts - longint'(frame_last)) % frame_len != 0) fail("handover off a frame boundary");
        if (check_physics) begin
          int old_mast;
          old_mast = int'(beam_mast[8*a+:8]) - 1;
          if (pos_b - mast_x(old_mast) <= margin_m - 0.01)
            fail($sformatf(
                 "handover ahead of the margin: %0.3f m past mast %0d",
                 pos_b - mast_x(
                     old_mast
                 ),
                 old_mast
                 ));
          if (pos_at(
                  cycle - 1 - frame_len
              ) - mast_x(
                  old_mast
              ) > margin_m + 0.01 && defer_count == 0 && !geo_alarm)
            fail("handover a frame later than the margin allows");
          if (mast_x(beam_mast[8*a+:8]) <= pos_b) fail("new AHEAD mast is behind the train");
        end
        for (int b = 0; b < N_BEAM; b++) begin
          int p;
          p = -1;
          for (int q = 0; q < N_BEAM; q++) if (beam_on_port(map_applied, q) == b) p = q;
          if (p < 0) fail("beam missing from the map");
          else if (beam_mast_valid[b]) begin
            int expect_m;
            expect_m = int'(beam_mast[8*a+:8]) + (p == 0 ? 0 : p == 1 ? -1 : p - 1);
            if (beam_mast[8*b+:8] != expect_m)
              fail($sformatf(
                   "beam %0d on port %0d serves mast %0d, expected %0d",
                   b,
                   p,
                   beam_mast[8*b+:8],
                   expect_m
                   ));
          end
        end
        last_done_ts = b_ts;
      end
    end
  end

  // ------------------------------------------------------------------
  // Scenario helpers

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_frames(input int n);
    repeat (n) @(posedge frame_boundary);
  endtask

  task automatic start_bench(input logic [31:0] cfg);
    for (int m = 0; m < N_MAST; m++) mast_slot[m] = 2'(m);
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);
    pos0_m  = start_pos - real'(cycle) * speed / FS;
    geo_run = 1'b1;
    @(negedge clk);
    frame_sync = 1'b1;
    @(negedge clk);
    frame_sync = 1'b0;
    reg_write(ADDR_HO_CFG, cfg);
    reg_write(ADDR_HO_MARGIN, 32'($rtoi(margin_m * 1024.0)));
    reg_write(ADDR_HO_CTRL, 32'h1, 1'b1);
    ctrl_auto = 1'b1;
    init_scheduler();
  endtask

  // Load the time base at the next sync and wait until it has landed
  task automatic load_time_base(input logic [63:0] value);
    load_value = value;
    load_arm   = 1'b1;
    @(negedge clk);
    frame_sync = 1'b1;
    @(negedge clk);
    frame_sync = 1'b0;
    wait (load_done);
    @(negedge clk);
    load_arm = 1'b0;
  endtask

  task automatic init_scheduler();
    logic [31:0] value;
    reg_write(ADDR_HO_CTRL, 32'h1);
    do reg_read(ADDR_HO_CTRL, value); while (value[0]);
    window_seen = '0;
    reg_read(ADDR_HO_STATUS, value);
    if (!value[4]) fail("scheduler not active after INIT");
    $display("[%0t] initialized: AHEAD mast %0d", $time, value[23:16]);
  endtask

  task automatic expect_count(input string what, input int seen, input int low, input int high);
    if (seen < low || seen > high)
      fail($sformatf("%s: %0d, expected %0d to %0d", what, seen, low, high));
    else $display("%s: %0d", what, seen);
  endtask

  // Frames per mast at the bench speed
  localparam int FRAMES_PER_MAST = int'(MAST_SPACING / (SPEED * FRAME_LEN / FS)) + 1;

  // Result latency that makes a result ready about 800 samples before the next
  // boundary, after the handover decision and inside its lead
  localparam int HOLD_LAT = FRAME_LEN - 800;

  // ------------------------------------------------------------------
  // Scenarios

  task automatic test_pass();
    int resteer_total;
    check_first_window = 1'b1;
    start_bench(32'h2F80_0804);
    wait_frames(5 * FRAMES_PER_MAST);
    expect_count("handovers", done_count, 4, 6);
    expect_count("deferrals", defer_count, 0, 0);
    $display("maps applied on the sample of a swap: %0d", same_sample);
    for (int b = 0; b < N_BEAM; b++) begin
      $display("beam %0d: %0d windows, %0d swaps, %0d re-steers", b, windows[b], swaps_applied[b],
               resteers[b]);
      if (windows[b] == 0) fail($sformatf("beam %0d never trained", b));
      resteer_total += resteers[b];
    end
    if (resteer_total == 0) fail("no re-steer between trainings");
  endtask

  task automatic test_stall();
    int done_before;
    logic [31:0] status;
    // Land results inside the lead of a queued handover, so some swaps share its sample
    train_lat = HOLD_LAT;
    start_bench(32'h2F80_0801);
    // A handover queued before the stall still executes
    wait (done_count == 1);
    do @(posedge clk); while (!u_dut.commit_pending_reg);
    geo_alarm = 1'b1;
    $display("[%0t] navigation alarm with a handover queued", $time);
    wait (done_count == 2);
    $display("[%0t] queued handover executed during the alarm", $time);
    // No new commit while the alarm holds
    done_before   = done_count;
    check_physics = 1'b0;
    wait_frames(2 * FRAMES_PER_MAST);
    expect_count("handovers during the alarm", done_count - done_before, 0, 0);
    reg_read(ADDR_HO_STATUS, status);
    if (!status[29]) fail("HO_STATUS does not show the navigation alarm");
    geo_alarm = 1'b0;
    $display("[%0t] navigation back", $time);
    wait_frames(3 * FRAMES_PER_MAST);
    expect_count("handovers after the alarm", done_count - done_before, 2, 5);
    expect_count("maps applied on the sample of a swap", same_sample, 1, 100);
  endtask

  task automatic test_defer();
    int spare;
    int done_before;
    logic [31:0] status;
    start_bench(32'h2F80_0401);
    // Starve the beam released at the first handover, the spare of the third
    wait (done_count == 1);
    spare = beam_on_port(map_applied, N_BEAM - 1);
    block_train[spare] = 1'b1;
    $display("[%0t] withholding results of spare beam %0d", $time, spare);
    wait (defer_alarm_count == 1);
    reg_read(ADDR_HO_STATUS, status);
    $display("[%0t] deferral alarm after %0d deferrals", $time, status[15:8]);
    if (status[15:8] != 8'd4) fail("deferral alarm not at DEFER_LIMIT");
    if (!status[6]) fail("DEFER_ALARM status clear");
    wait_frames(3);
    if (defer_alarm_count != 1) fail("deferral alarm pulsed more than once");
    done_before = done_count;
    block_train[spare] = 1'b0;
    check_physics = 1'b0;
    wait (done_count == done_before + 1);
    reg_read(ADDR_HO_STATUS, status);
    if (status[15:8] != 8'd0) fail("deferral count not cleared by the handover");
    if (!status[6]) fail("DEFER_ALARM cleared before INIT");
    // Four up to the alarm and two while withheld. The result released at the
    // third boundary swaps at once, so the next decision commits.
    expect_count("deferrals", defer_count, 6, 6);
  endtask

  task automatic test_vel();
    int done_before;
    logic [31:0] status;
    start_bench(32'h2F80_0801);
    wait (done_count == 1);
    vel_glitch = 1'b1;
    wait_cycles(2 * GEO_PERIOD);
    vel_glitch = 1'b0;
    if (vel_alarm_count != 1) fail("no velocity alarm");
    done_before = done_count;
    wait_frames(2 * FRAMES_PER_MAST);
    expect_count("handovers while frozen", done_count - done_before, 0, 0);
    reg_read(ADDR_HO_STATUS, status);
    if (!status[7]) fail("VEL_ALARM status clear");
    check_physics = 1'b0;
    init_scheduler();
    reg_read(ADDR_HO_STATUS, status);
    if (status[7]) fail("VEL_ALARM not cleared by INIT");
    done_before = done_count;
    wait_frames(3 * FRAMES_PER_MAST);
    expect_count("handovers after INIT", done_count - done_before, 2, 5);
  endtask

  task automatic test_discard();
    int total;
    start_bench(32'h2F80_0801);
    wait (done_count == 1);
    refuse_swaps = 1;
    $display("[%0t] refusing the next swap", $time);
    wait (refuse_swaps == 0);
    wait_cycles(4);
    total = 0;
    for (int b = 0; b < N_BEAM; b++) total += discards[b];
    expect_count("discards after the refusal", total, 1, 1);
    wait_frames(2 * FRAMES_PER_MAST);
    expect_count("handovers", done_count, 2, 5);
  endtask

  task automatic test_slot();
    int far_beam;
    int windows_before;
    // The farthest spare's mast shares the AHEAD mast's slot
    start_bench(32'h2F80_0801);
    wait (done_count == 1);
    for (int m = 0; m < N_MAST; m++) mast_slot[m] = 2'(m % 2);
    far_beam = beam_on_port(map_applied, N_BEAM - 1);
    wait_cycles(3 * GEO_PERIOD);
    if (conflict_count == 0) fail("no slot conflict flagged");
    windows_before = windows[far_beam];
    wait_frames(3);
    if (windows[far_beam] != windows_before) fail("blocked beam got a window");
    $display("slot conflicts flagged: %0d, blocked beam %0d", conflict_count, far_beam);
  endtask

  task automatic test_tsload();
    longint old_b;
    int done_before;
    start_bench(32'h2F80_0801);
    wait (done_count == 1);
    do @(posedge clk); while (!u_dut.commit_pending_reg);
    old_b = u_dut.commit_early_reg + 1;
    done_before = done_count;
    // Load a backward time base with the handover queued
    load_time_base(64'd1000);
    $display("[%0t] timestamp loaded, queued handover for %0d dropped", $time, old_b);
    wait_cycles(16);
    if (u_dut.commit_pending_reg) fail("handover still queued after the load");
    check_physics = 1'b0;
    wait_frames(3 * FRAMES_PER_MAST);
    expect_count("handovers after the load", done_count - done_before, 2, 5);
  endtask

  task automatic test_ctlrst();
    logic [31:0] status;
    int done_before;
    start_bench(32'h2F80_0801);
    wait (done_count == 1);
    do @(posedge clk); while (!u_dut.commit_pending_reg);
    @(negedge clk);
    ctl_rst = 1'b1;
    wait_cycles(RST_LEN);
    @(negedge clk);
    ctl_rst = 1'b0;
    done_before = done_count;
    reg_read(ADDR_HO_STATUS, status);
    if (status[4]) fail("scheduler still active after the control-plane reset");
    if (beam_mast_valid != '0) fail("masts kept over the control-plane reset");
    wait_frames(FRAMES_PER_MAST);
    expect_count("handovers while reset", done_count - done_before, 0, 0);
    check_physics = 1'b0;
    init_scheduler();
    wait_frames(3 * FRAMES_PER_MAST);
    expect_count("handovers after INIT", done_count - done_before, 2, 5);
  endtask

  // Starve the beam released at the second handover, the first that served
  // a mast, of fresh results, so only its old one lands
  task automatic test_stale();
    int released;
    int done_before;
    start_bench(32'h2F80_0801);
    wait (done_count == 2);
    released = beam_on_port(map_applied, N_BEAM - 1);
    block_from[released] = cycle;
    block_train[released] = 1'b1;
    $display("[%0t] released beam %0d gets no fresh result", $time, released);
    done_before   = done_count;
    check_physics = 1'b0;
    wait_frames((N_BEAM - 1) * FRAMES_PER_MAST + 4);
    if (N_BEAM == 3)
      expect_count("handovers onto the starved beam", done_count - done_before, 0, 0);
    expect_count("deferrals", defer_count, 1, 1000);
  endtask

  // Place every window before the boundary's lead, so each is skipped
  task automatic test_late_window();
    int total;
    train_offset = 32'd20;
    start_bench(32'h2F80_0801);
    wait_frames(4);
    total = 0;
    for (int b = 0; b < N_BEAM; b++) total += windows[b];
    expect_count("windows requested", total, 0, 0);
    expect_count("skipped window events", skip_count, 3, 1000);
  endtask

  // Check reset values, field masks, byte strobes and read-only words
  task automatic test_regs();
    logic [31:0] value;
    logic [31:0] trk_en_bits;
    logic        err;
    int          restarts;
    trk_en_bits = 32'(((1 << N_BEAM) - 1) << 24);
    for (int m = 0; m < N_MAST; m++) mast_slot[m] = 2'(m);
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);
    reg_read(ADDR_HO_CTRL, value);
    if (value != 32'h0) fail($sformatf("HO_CTRL reset %h", value));
    reg_read(ADDR_HO_CFG, value);
    if (value != (32'h2F20_0801 & (32'hF0FF_FFFF | trk_en_bits)))
      fail($sformatf("HO_CFG reset %h", value));
    reg_read(ADDR_HO_MARGIN, value);
    if (value != 32'h800) fail($sformatf("HO_MARGIN reset %h", value));
    reg_read(16'h00EC, value);
    if (value != 32'h053E_14F9) fail($sformatf("TRK_GAIN reset %h", value));
    reg_read(16'h00F0, value);
    if (value != 32'h1000_0000) fail($sformatf("TRK_CFG reset %h", value));
    reg_read(16'h00F4, value);
    if (value != 32'h10C7_0432) fail($sformatf("TRK_ACQ reset %h", value));
    reg_read(ADDR_HO_STATUS, value);
    if (value != 32'h0) fail($sformatf("HO_STATUS reset %h", value));
    reg_read(ADDR_TRK_STATUS, value);
    if (value != 32'h0) fail($sformatf("TRK_STATUS reset %h", value));

    // Reserved bits read 0
    reg_write(ADDR_HO_CFG, 32'hFFFF_FFFF);
    reg_read(ADDR_HO_CFG, value);
    if (value != (32'h70FF_FFFF | trk_en_bits)) fail($sformatf("HO_CFG mask %h", value));
    reg_write(ADDR_HO_MARGIN, 32'hFFFF_FFFF);
    reg_read(ADDR_HO_MARGIN, value);
    if (value != 32'h000F_FFFF) fail($sformatf("HO_MARGIN mask %h", value));

    // Byte strobes select the bytes written
    @(negedge clk);
    win_req   = 1'b1;
    win_we    = 1'b1;
    win_addr  = 16'h00EC;
    win_wdata = 32'hAABB_CCDD;
    win_wmask = 32'h00FF_00FF;
    do @(posedge clk); while (!win_ack);
    @(negedge clk);
    win_req = 1'b0;
    win_we  = 1'b0;
    reg_read(16'h00EC, value);
    if (value != 32'h05BB_14DD) fail($sformatf("TRK_GAIN after a strobed write %h", value));

    // Status words ignore writes, INIT is refused without CTRL.AUTO
    reg_write(ADDR_HO_STATUS, 32'hFFFF_FFFF);
    reg_read(ADDR_HO_STATUS, value);
    if (value != 32'h0) fail("HO_STATUS took a write");
    ctrl_auto = 1'b0;
    win_access(1'b1, ADDR_HO_CTRL, 32'h3, value, err);
    if (!err) fail("INIT without CTRL.AUTO not refused");
    wait_cycles(4);
    if (u_dut.init_pending_reg) fail("refused INIT started");

    // TRK_RESTART pulses once and reads 0
    restarts = 0;
    fork
      repeat (20) begin
        @(posedge clk);
        if (trk_restart) restarts++;
      end
      reg_write(ADDR_HO_CTRL, 32'h2);
    join
    reg_read(ADDR_HO_CTRL, value);
    expect_count("restart pulses", restarts, 1, 1);
    if (value != 32'h0) fail($sformatf("HO_CTRL reads %h after TRK_RESTART", value));
  endtask


  // Swaps of shadows that become ready while a handover is queued go with its
  // map, first for shadows marked ready as software would, then for training
  // results that land in the handover's lead. Every other swap is immediate.
  task automatic test_swap_handover();
    int windows_total;
    int marked;
    int done_before;
    longint handover_ts;
    start_bench(32'h2F80_0801);
    marked = 0;
    while (marked < 3) begin
      done_before = done_count;
      do begin
        @(posedge clk);
        handover_ts = -1;
        foreach (queue[i]) if (queue[i].kind == 2'd2) handover_ts = queue[i].ts;
      end while (handover_ts < longint'(ts_now) + 600);
      for (int b = 0; b < N_BEAM; b++) begin
        if (shadow[b] == SH_FREE && !busy[b] && resteer_at[b] < 0 && result_at[b] < 0) begin
          soft_ready[b] = 1'b1;
          marked++;
          $display("[%0t] beam %0d marked ready with a handover queued for %0d", $time, b,
                   handover_ts);
          break;
        end
      end
      wait (done_count > done_before);
    end
    expect_count("shadows marked ready during a queued handover", marked, 3, 3);
    expect_count("swaps of marked shadows on a handover boundary", marked_swaps_held, 3, 3);

    // Land every training result about 800 samples ahead of the next boundary
    train_lat = HOLD_LAT;
    done_before = done_count;
    same_sample = 0;
    ahead_swapped_on_map = 0;
    wait_frames(2);
    train_swaps_now = 0;
    train_swaps_held = 0;
    done_before = done_count;
    wait_frames(3 * FRAMES_PER_MAST);
    windows_total = 0;
    for (int b = 0; b < N_BEAM; b++) windows_total += windows[b];
    $display("training swaps: %0d immediate, %0d on a handover boundary", train_swaps_now,
             train_swaps_held);
    expect_count("handovers with results in the lead", done_count - done_before, 2, 5);
    expect_count("maps applied on the sample of a swap", same_sample, done_count - done_before,
                 done_count - done_before + 1);
    expect_count("handovers whose new AHEAD beam swaps on the map's sample", ahead_swapped_on_map,
                 done_count - done_before, done_count - done_before + 1);
    expect_count("training swaps on a handover boundary", train_swaps_held,
                 done_count - done_before, windows_total);
    expect_count("training swaps at once", train_swaps_now, 1, windows_total);
  endtask

  // A re-steer step of 0 turns re-steering off, and a nonzero step turns it on again
  task automatic test_resteer_off();
    int total;
    int swaps_total;
    start_bench(32'h2F00_0801);
    wait_frames(3 * FRAMES_PER_MAST);
    total = 0;
    swaps_total = 0;
    for (int b = 0; b < N_BEAM; b++) begin
      total += resteers[b];
      swaps_total += swaps_applied[b];
      if (windows[b] == 0) fail($sformatf("beam %0d never trained", b));
    end
    expect_count("re-steers with a step of 0", total, 0, 0);
    expect_count("handovers with a step of 0", done_count, 2, 5);
    if (swaps_total == 0) fail("no swap with a step of 0");
    reg_write(ADDR_HO_CFG, 32'h2F04_0801);
    wait_frames(FRAMES_PER_MAST);
    total = 0;
    for (int b = 0; b < N_BEAM; b++) total += resteers[b];
    expect_count("re-steers after a step of 4", total, 1, 100000);
  endtask

  // Check every window start exactly against the rule, with the train standing
  // still, masts at ranges of 150 m to 330 m and boundaries whose low word
  // overflows when the offset and delay are added
  localparam longint RULE_LOAD = 64'h1_0000_0000 - 2 * FRAME_LEN - 3000;

  task automatic test_window_rule();
    int total;
    speed        = 0.0;
    mast_x0      = 50.0;
    mast_spacing = 100.0;
    mast_y       = 150.0;
    start_pos    = 160.0;
    train_offset = 32'd600;
    offset_step  = 32'd1700;
    window_tol   = 0;
    start_bench(32'h2F80_0801);
    wait_frames(3);
    $display("[%0t] %0d windows checked before the load", $time, windows_checked);

    // Load a time base whose third boundary lies 3000 samples below 2^32
    load_time_base(RULE_LOAD);
    $display("[%0t] timestamp loaded with %0h", $time, RULE_LOAD);
    wait_frames(5);

    total = 0;
    for (int b = 0; b < N_BEAM; b++) begin
      $display("beam %0d: %0d windows, delay %0d/256 samples", b, windows[b], geo_delay[32*b+:32]);
      total += windows[b];
    end
    expect_count("windows checked", windows_checked, 6 * N_BEAM, 1000);
    expect_count("windows whose start carries into the upper word", windows_carried, 1, 1000);
    expect_count("handovers with the train standing", done_count, 0, 0);
    if (total != windows_checked) fail("window count differs from the checked count");
  endtask

  // ------------------------------------------------------------------
  // Re-steering through closest approach

  // Compress time by PASS_SCALE: frames are PASS_SCALE times shorter and the
  // train runs PASS_SCALE times faster, so the angle moves per frame exactly
  // as with 10 ms frames at 350 km/h. Each prediction then covers PASS_SCALE
  // times more angle, which only widens the re-steer tolerance.
  localparam int PASS_SCALE = 20;
  localparam int PASS_FRAME_LEN = 4_000_000 / PASS_SCALE;
  localparam real PASS_SPEED = 350.0 / 3.6 * PASS_SCALE;
  localparam real PASS_MAST_Y = 5.0;
  localparam real PASS_SPACING = 30.0;
  localparam int PASS_MAST = 2;
  localparam real PASS_LEAD = 15.0;
  localparam real PASS_SPAN = 10.0;

  // 1/36 turn at the edge of the default line, the step the specification gives
  localparam int RESTEER_STEP = 121;
  localparam int DIR_TOL = 4;
  localparam int ARRAY_N = 16;
  localparam real EDGE_WL = 3.75;
  localparam real MAIN_LOBE_DB = -3.0;
  localparam int GAIN_EVERY = 40;
  localparam int MAX_FRAMES = 64;
  localparam int REPORT_MAX = 5;

  logic watch_on = 1'b0;
  int watch_beam = 0;
  real watch_x = 0.0;
  int pass_frame;
  int ca_frame;

  // Per-frame records of the watched beam
  int fr_resteers[MAX_FRAMES];
  int fr_swaps_now[MAX_FRAMES];
  int fr_swaps_boundary[MAX_FRAMES];
  int fr_windows[MAX_FRAMES];
  real fr_gain[MAX_FRAMES];
  logic fr_in_span[MAX_FRAMES];

  // Re-steer rule state
  logic ref_valid;
  logic ready_before = 1'b0;
  int ref_u, ref_v;
  int last_u, last_v;
  int   tick_move;
  int   judge_left;
  logic judge_eligible;
  logic judge_request;
  int   judge_moved;

  // Results of a pass
  int missed, early, edge_over, span_requests;
  logic unsteered;
  real  worst_edge_deg;
  real worst_gain, worst_gain_free, worst_gain_busy;
  int busy_samples, free_samples;
  real shortest_hold;

  // Array gain toward u_true of uniform weights steered to u_steer, in dB
  function automatic real gain_db(input real u_true, input real u_steer);
    real re, im, phase;
    re = 0.0;
    im = 0.0;
    for (int e = 0; e < ARRAY_N; e++) begin
      phase = 2.0 * 3.141592653589793 * (0.5 * e - EDGE_WL) * (u_true - u_steer);
      re += $cos(phase);
      im += $sin(phase);
    end
    return 10.0 * $log10((re * re + im * im) / real'(ARRAY_N * ARRAY_N));
  endfunction

  function automatic real mast_u(input longint at_cycle);
    real dx;
    dx = watch_x - pos_at(at_cycle);
    return dx / $sqrt(dx * dx + mast_y * mast_y);
  endfunction

  function automatic int distance(input int a, input int b);
    return (a > b) ? a - b : b - a;
  endfunction

  task automatic clear_pass_records();
    pass_frame = 0;
    ca_frame   = -1;
    for (int f = 0; f < MAX_FRAMES; f++) begin
      fr_resteers[f] = 0;
      fr_swaps_now[f] = 0;
      fr_swaps_boundary[f] = 0;
      fr_windows[f] = 0;
      fr_gain[f] = 0.0;
      fr_in_span[f] = 1'b0;
    end
    ref_valid = 1'b0;
    last_u = 0;
    last_v = 0;
    tick_move = 0;
    judge_left = 0;
    missed = 0;
    early = 0;
    edge_over = 0;
    span_requests = 0;
    unsteered = 1'b0;
    worst_edge_deg = 0.0;
    worst_gain = 0.0;
    worst_gain_free = 0.0;
    worst_gain_busy = 0.0;
    busy_samples = 0;
    free_samples = 0;
    shortest_hold = -1.0;
  endtask

  // Sample the gain of the active bank toward the true mast direction
  task automatic sample_gain(input int b);
    real gain;
    if (!active_known[b]) begin
      if (!unsteered) fail("watched beam has no applied bank inside the checked span");
      unsteered = 1'b1;
      return;
    end
    gain = gain_db(mast_u(cycle), active_dir[b]);
    if (gain < fr_gain[pass_frame]) fr_gain[pass_frame] = gain;
    if (gain < worst_gain) worst_gain = gain;
    if (busy[b]) busy_samples++;
    else free_samples++;
    if (busy[b] && gain < worst_gain_busy) worst_gain_busy = gain;
    if (!busy[b] && gain < worst_gain_free) worst_gain_free = gain;
  endtask

  // Note how long a bank would keep the mast in its main lobe if held
  task automatic note_hold(input real u_steer, input longint taken);
    for (longint at = taken; at < taken + 4 * frame_len; at += GEO_PERIOD) begin
      if (gain_db(mast_u(at), u_steer) < MAIN_LOBE_DB) begin
        if (shortest_hold < 0.0 || real'(at - taken) < shortest_hold)
          shortest_hold = real'(at - taken);
        return;
      end
    end
  endtask

  // Follow the beam on the watched mast
  always @(posedge clk) begin
    if (rst_n && watch_on) begin
      int b, gu, gv, moved;
      logic in_span, swap_now;
      real edge_deg, edge_limit_deg;
      b = watch_beam;
      gu = $signed(geo_u[16*b+:16]);
      gv = $signed(geo_v[16*b+:16]);
      in_span = pos_at(cycle) >= watch_x - PASS_SPAN && pos_at(cycle) <= watch_x + PASS_SPAN;

      // Count frames and note closest approach
      if (frame_boundary && pass_frame < MAX_FRAMES - 1) pass_frame++;
      if (ca_frame < 0 && pos_at(cycle) >= watch_x) ca_frame = pass_frame;
      if (in_span) fr_in_span[pass_frame] = 1'b1;
      if (in_span && (beam_mast[8*b+:8] != PASS_MAST || !beam_mast_valid[b]))
        fail($sformatf("beam %0d left mast %0d inside the checked span", b, PASS_MAST));

      // Record windows, training results and queued swaps
      if (treq_valid && treq_ready && treq_beam == b) begin
        ref_u = gu;
        ref_v = gv;
        ref_valid = 1'b1;
        fr_windows[pass_frame]++;
      end
      if (shadow[b] == SH_READY && !ready_before && busy[b]) begin
        ref_u = gu;
        ref_v = gv;
      end
      ready_before = shadow[b] == SH_READY;
      if (req_valid && req_ready && req_kind == 2'd0 && req_arg0[b]) begin
        if (req_imm) fr_swaps_now[pass_frame]++;
        else fr_swaps_boundary[pass_frame]++;
      end

      // Judge the re-steer rule at every prediction, whose request follows in two cycles
      if (geo_valid) begin
        tick_move = distance(gu, last_u) + distance(gv, last_v);
        last_u = gu;
        last_v = gv;
        judge_moved = distance(gu, ref_u) + distance(gv, ref_v);
        judge_left = 4;
        judge_eligible = ref_valid;
        judge_request = 1'b0;
      end
      if (judge_left > 0) begin
        judge_eligible &= shadow[b] == SH_FREE && !busy[b];
        judge_left--;
        if (judge_left == 0 && !judge_request && judge_eligible &&
            judge_moved >= RESTEER_STEP + DIR_TOL) begin
          missed++;
          if (missed <= REPORT_MAX)
            fail($sformatf("no re-steer of beam %0d after moving %0d LSB", b, judge_moved));
        end
      end

      // Check each re-steer request against the step
      if (resteer_req[b]) begin
        judge_request = 1'b1;
        moved = distance(gu, ref_u) + distance(gv, ref_v);
        if (!ref_valid) fail($sformatf("re-steer of beam %0d before a window on its mast", b));
        else if (moved < RESTEER_STEP - DIR_TOL) begin
          early++;
          if (early <= REPORT_MAX)
            fail($sformatf("re-steer of beam %0d after moving only %0d LSB", b, moved));
        end
        // Allow 4 LSB and the move of one prediction, because requests follow predictions
        if (in_span && ref_valid) begin
          edge_deg = 360.0 * EDGE_WL * real'(distance(gu, ref_u)) / 16384.0;
          edge_limit_deg = 360.0 * EDGE_WL * real'(RESTEER_STEP + DIR_TOL + tick_move) / 16384.0;
          if (edge_deg > worst_edge_deg) worst_edge_deg = edge_deg;
          if (edge_deg > edge_limit_deg) begin
            edge_over++;
            if (edge_over <= REPORT_MAX)
              $display(
                  "[%0t] edge phase moved %0.1f deg between references, limit %0.1f deg",
                  $time,
                  edge_deg,
                  edge_limit_deg
              );
          end
          span_requests++;
        end
        ref_u = gu;
        ref_v = gv;
        fr_resteers[pass_frame]++;
      end

      // Sample the gain regularly and just before every swap
      swap_now = 1'b0;
      foreach (queue[i]) begin
        if (queue[i].ts == longint'(ts_now) + 1 && queue[i].kind == 2'd0 && queue[i].arg0[b])
          swap_now = 1'b1;
      end
      if (in_span && (cycle % GAIN_EVERY == 0 || swap_now)) sample_gain(b);
      if (in_span && swap_now) note_hold(shadow_dir[b], shadow_taken[b]);
    end
  end

  // Drive the train past the watched mast once
  task automatic run_resteer_pass(input int interval, input logic drop);
    longint end_cycle;
    ctrl_auto    = 1'b0;
    resteer_drop = drop;
    frame_len    = PASS_FRAME_LEN;
    speed        = PASS_SPEED;
    mast_y       = PASS_MAST_Y;
    mast_spacing = PASS_SPACING;
    mast_x0      = 0.0;
    watch_x      = mast_x(PASS_MAST);
    start_pos    = watch_x - PASS_LEAD;
    clear_pass_records();
    $display("[%0t] pass: train interval %0d, re-steers %s", $time, interval,
             drop ? "dropped by the bench" : "applied");
    start_bench(32'h2F00_0800 | (RESTEER_STEP << 16) | interval);

    // Watch the beam that serves the mast
    watch_beam = -1;
    for (int b = 0; b < N_BEAM; b++)
      if (beam_mast_valid[b] && beam_mast[8*b+:8] == PASS_MAST) watch_beam = b;
    if (watch_beam < 0) begin
      fail($sformatf("no beam on mast %0d after INIT", PASS_MAST));
      return;
    end
    watch_on = 1'b1;
    $display("[%0t] watching beam %0d on mast %0d at %0.1f m", $time, watch_beam, PASS_MAST,
             watch_x);

    // Run to the end of the checked span
    end_cycle = cycle + longint'((watch_x + PASS_SPAN - pos_at(cycle)) / speed * FS) + 1;
    while (cycle < end_cycle) begin
      wait_frames(1);
      $display("[%0t] frame %0d done: position %0.2f m, mast at u %0.3f, %0d re-steers", $time,
               pass_frame, pos_at(cycle), mast_u(cycle), fr_resteers[pass_frame]);
    end
    watch_on = 1'b0;

    // Report the frames of the checked span, numbered from closest approach
    for (int f = 0; f < MAX_FRAMES; f++) begin
      if (fr_in_span[f])
        $display(
            "frame %3d: %2d re-steers, swaps %2d immediate %0d timed, %0d windows, %0.2f dB",
            f - ca_frame,
            fr_resteers[f],
            fr_swaps_now[f],
            fr_swaps_boundary[f],
            fr_windows[f],
            fr_gain[f]
        );
    end
  endtask

  task automatic test_resteer_pass();
    int  interval;
    int  most;
    real on_worst;
    // Train at the reset interval unless told otherwise
    if (!$value$plusargs("TRAIN_INTERVAL=%d", interval)) interval = 1;
    cycle_limit = 3 * longint'((PASS_LEAD + PASS_SPAN) / PASS_SPEED * FS);

    // Pass with re-steering
    run_resteer_pass(interval, 1'b0);
    most = 0;
    foreach (fr_resteers[f]) if (fr_in_span[f] && fr_resteers[f] > most) most = fr_resteers[f];
    on_worst = worst_gain;
    $display("re-steering: %0d requests in the span, at most %0d in a frame", span_requests, most);
    $display("re-steering: %0d missed and %0d early against the rule", missed, early);
    $display("re-steering: edge phase between references at most %0.1f deg, %0d over the step",
             worst_edge_deg, edge_over);
    $display("re-steering: worst gain %0.2f dB", worst_gain);
    if (free_samples > 0)
      $display("re-steering: worst gain %0.2f dB with no training in flight", worst_gain_free);
    if (busy_samples > 0)
      $display("re-steering: worst gain %0.2f dB with a training in flight", worst_gain_busy);
    if (span_requests == 0) fail("no re-steer inside the checked span");
    if (edge_over > 0)
      fail($sformatf("%0d re-steers came after more than the step at the array edge", edge_over));
    if (worst_gain < MAIN_LOBE_DB)
      fail($sformatf("gain toward the mast fell to %0.2f dB, outside the main lobe", worst_gain));

    // Train every frame with the bench generator ignoring re-steers
    run_resteer_pass(1, 1'b1);
    $display("without re-steering: worst gain %0.2f dB", worst_gain);
    $display("without re-steering: a held bank loses the mast %0.2f frames after its direction",
             shortest_hold / real'(frame_len));
    if (worst_gain >= MAIN_LOBE_DB) fail("without re-steering the mast stays in the main lobe");
    if (shortest_hold < 0.0 || shortest_hold > real'(frame_len))
      fail("without re-steering no bank loses the mast within a frame");
    $display("gain toward the mast: %0.2f dB re-steered, %0.2f dB without re-steering", on_worst,
             worst_gain);
  endtask

  // Watch requests made while the scheduler should be silent
  always @(posedge clk) begin
    if (rst_n && ctrl_auto && req_valid && !u_dut.active_reg && !u_dut.init_map_due_reg)
      fail("request while not active");
  end

  // Run the selected scenario
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ho_pass";
    $display("test %s, N_BEAM %0d, N_MAST %0d, %0d frames per mast", test_name, N_BEAM, N_MAST,
             FRAMES_PER_MAST);
    case (test_name)
      "ho_pass":          test_pass();
      "ho_stall":         test_stall();
      "ho_defer":         test_defer();
      "ho_vel":           test_vel();
      "ho_discard":       test_discard();
      "ho_slot":          test_slot();
      "ho_tsload":        test_tsload();
      "ho_ctlrst":        test_ctlrst();
      "ho_regs":          test_regs();
      "ho_stale":         test_stale();
      "ho_late_window":   test_late_window();
      "ho_resteer_pass":  test_resteer_pass();
      "ho_swap_handover": test_swap_handover();
      "ho_resteer_off":   test_resteer_off();
      "ho_window_rule":   test_window_rule();
      default:            fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  // Stop a run that hangs
  always @(posedge clk) begin
    if (cycle == cycle_limit) begin
      $error("FAIL %s: time-out", test_name);
      $finish;
    end
  end

endmodule
