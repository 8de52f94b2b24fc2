// Geometry predictor testbench

`include "lsbf_defs.vh"

module tb_geo #(
    parameter int N_BEAM = 4,
    parameter int N_MAST = 64
);

  localparam int IDX_W = 8;
  localparam int N_USED = 8;
  localparam real C_LIGHT = 299792458.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctl_rst = 1'b0;
  logic [63:0] now_val = 64'd0;
  logic [63:0] now_next;
  longint unsigned cyc = 0;
  int log_fd;
  string test_name;
  string log_dir;

  // Navigation input
  logic s_nav_tvalid = 1'b0;
  logic s_nav_tready;
  logic [159:0] s_nav_tdata = '0;

  // Settings and beams
  logic [23:0] cfg_fs_ref = 24'h03_A83B;
  logic [IDX_W*N_BEAM-1:0] beam_mast = '0;
  logic [N_BEAM-1:0] beam_mast_valid = '0;
  logic cnt_clr = 1'b0;

  // Window ports
  logic mst_req = 1'b0;
  logic mst_we = 1'b0;
  logic [15:0] mst_addr = '0;
  logic [31:0] mst_wdata = '0;
  logic [31:0] mst_wmask = '0;
  logic mst_ack;
  logic [31:0] mst_rdata;
  logic mst_err;
  logic nav_req = 1'b0;
  logic nav_we = 1'b0;
  logic [15:0] nav_addr = '0;
  logic [31:0] nav_wdata = '0;
  logic [31:0] nav_wmask = '0;
  logic nav_ack;
  logic [31:0] nav_rdata;
  logic nav_err;

  // Unit outputs
  logic [31:0] cfg_coast_age;
  logic [31:0] cfg_max_age;
  logic [31:0] cfg_sample_rate;
  logic [IDX_W-1:0] cfg_mast_start;
  logic mast_load;
  logic [IDX_W-1:0] mast_load_index;
  logic geo_valid;
  logic [N_BEAM-1:0] geo_beam_ok;
  logic [16*N_BEAM-1:0] geo_u;
  logic [16*N_BEAM-1:0] geo_v;
  logic [16*N_BEAM-1:0] geo_carrier;
  logic [2*N_BEAM-1:0] geo_slot;
  logic [32*N_BEAM-1:0] geo_range;
  logic [32*N_BEAM-1:0] geo_delay;
  logic [32*N_BEAM-1:0] geo_doppler;
  logic [32*N_BEAM-1:0] geo_rate;
  logic [31:0] geo_pos;
  logic [31:0] geo_vel;
  logic [63:0] geo_ts;
  logic [IDX_W-1:0] geo_mast_cur;
  logic geo_stale;
  logic geo_alarm;
  logic geo_held;
  logic ev_nav_reject;
  logic ev_nav_stale;
  logic ev_nav_alarm;

  lsbf_geometry #(
      .N_BEAM(N_BEAM),
      .N_MAST(N_MAST)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_rst        (ctl_rst),
      .ts_now         (now_val),
      .s_nav_tvalid   (s_nav_tvalid),
      .s_nav_tready   (s_nav_tready),
      .s_nav_tdata    (s_nav_tdata),
      .cfg_coast_age  (cfg_coast_age),
      .cfg_max_age    (cfg_max_age),
      .cfg_sample_rate(cfg_sample_rate),
      .cfg_fs_ref     (cfg_fs_ref),
      .cfg_mast_start (cfg_mast_start),
      .mast_load      (mast_load),
      .mast_load_index(mast_load_index),
      .beam_mast      (beam_mast),
      .beam_mast_valid(beam_mast_valid),
      .win_req        (mst_req),
      .win_we         (mst_we),
      .win_addr       (mst_addr),
      .win_wdata      (mst_wdata),
      .win_wmask      (mst_wmask),
      .win_ack        (mst_ack),
      .win_rdata      (mst_rdata),
      .win_err        (mst_err),
      .geo_valid      (geo_valid),
      .geo_beam_ok    (geo_beam_ok),
      .geo_u          (geo_u),
      .geo_v          (geo_v),
      .geo_carrier    (geo_carrier),
      .geo_slot       (geo_slot),
      .geo_range      (geo_range),
      .geo_delay      (geo_delay),
      .geo_doppler    (geo_doppler),
      .geo_rate       (geo_rate),
      .geo_pos        (geo_pos),
      .geo_vel        (geo_vel),
      .geo_ts         (geo_ts),
      .geo_mast_cur   (geo_mast_cur),
      .geo_stale      (geo_stale),
      .geo_alarm      (geo_alarm),
      .geo_held       (geo_held),
      .ev_nav_reject  (ev_nav_reject),
      .ev_nav_stale   (ev_nav_stale),
      .ev_nav_alarm   (ev_nav_alarm)
  );

  lsbf_regs_nav #(
      .N_MAST(N_MAST)
  ) regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .win_req        (nav_req),
      .win_we         (nav_we),
      .win_addr       (nav_addr),
      .win_wdata      (nav_wdata),
      .win_wmask      (nav_wmask),
      .win_ack        (nav_ack),
      .win_rdata      (nav_rdata),
      .win_err        (nav_err),
      .cnt_clr        (cnt_clr),
      .cfg_coast_age  (cfg_coast_age),
      .cfg_max_age    (cfg_max_age),
      .cfg_sample_rate(cfg_sample_rate),
      .cfg_mast_start (cfg_mast_start),
      .mast_load      (mast_load),
      .mast_load_index(mast_load_index),
      .geo_mast_cur   (geo_mast_cur),
      .geo_stale      (geo_stale),
      .geo_alarm      (geo_alarm),
      .geo_held       (geo_held),
      .ev_nav_reject  (ev_nav_reject),
      .geo_pos        (geo_pos),
      .geo_vel        (geo_vel),
      .geo_ts         (geo_ts)
  );

  always #1 clk = ~clk;

  // Count cycles and advance the time stamp, jumping when asked
  logic jump_req = 1'b0;
  logic [63:0] jump_delta = '0;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    now_val <= now_val + 64'd1 + (jump_req ? jump_delta : 64'd0);
  end

  // Log the cycle just ended: inputs driven at the falling edge, outputs after the rising one
  logic [63:0] last_now = '1;
  logic last_rst_n = 1'b1;
  logic last_ctl = 1'b1;
  logic last_tready = 1'b1;
  logic [3:0] last_flags = 4'hF;
  logic [IDX_W-1:0] last_cur = '1;
  logic [IDX_W*N_BEAM-1:0] last_bm = '1;
  logic [N_BEAM-1:0] last_bmv = '1;
  logic [23:0] last_fs_ref = '1;
  longint unsigned mst_start_cyc;
  longint unsigned nav_start_cyc;
  logic mst_busy = 1'b0;
  logic nav_busy = 1'b0;

  always @(posedge clk) begin
    if (log_fd != 0) begin
      if (now_val != last_now + 64'd1) $fdisplay(log_fd, "T %0d %0d", cyc, now_val);
      last_now <= now_val;
      if (rst_n != last_rst_n) $fdisplay(log_fd, "RSTN %0d %0d", cyc, rst_n);
      last_rst_n <= rst_n;
      if (ctl_rst != last_ctl) $fdisplay(log_fd, "CTL %0d %0d", cyc, ctl_rst);
      last_ctl <= ctl_rst;
      if (s_nav_tready !== last_tready || cyc == 1)
        $fdisplay(log_fd, "TRDY %0d %0d", cyc, s_nav_tready);
      last_tready <= s_nav_tready;
      if (cfg_fs_ref != last_fs_ref) $fdisplay(log_fd, "FSREF %0d %0d", cyc, cfg_fs_ref);
      last_fs_ref <= cfg_fs_ref;
      if (s_nav_tvalid && s_nav_tready)
        $fdisplay(
            log_fd,
            "REC %0d %0d %0d %0d %0d",
            cyc,
            s_nav_tdata[63:0],
            $signed(
                s_nav_tdata[95:64]
            ),
            $signed(
                s_nav_tdata[127:96]
            ),
            $signed(
                s_nav_tdata[159:128]
            )
        );
      if (ev_nav_reject) $fdisplay(log_fd, "EVR %0d", cyc);
      if (ev_nav_stale) $fdisplay(log_fd, "EVS %0d", cyc);
      if (ev_nav_alarm) $fdisplay(log_fd, "EVA %0d", cyc);
      if ({geo_stale, geo_alarm, geo_held} != last_flags[2:0] || geo_mast_cur != last_cur || cyc == 1)
        $fdisplay(
            log_fd, "FLAG %0d %0d %0d %0d %0d", cyc, geo_stale, geo_alarm, geo_held, geo_mast_cur
        );
      last_flags <= {1'b0, geo_stale, geo_alarm, geo_held};
      last_cur   <= geo_mast_cur;
      if (beam_mast != last_bm || beam_mast_valid != last_bmv) begin
        $fwrite(log_fd, "BM %0d", cyc);
        for (int b = 0; b < N_BEAM; b++)
        $fwrite(log_fd, " %0d %0d", beam_mast[b*IDX_W+:IDX_W], beam_mast_valid[b]);
        $fwrite(log_fd, "\n");
      end
      last_bm  <= beam_mast;
      last_bmv <= beam_mast_valid;
      if (mast_load) $fdisplay(log_fd, "LOAD %0d %0d", cyc, mast_load_index);
      if (cnt_clr) $fdisplay(log_fd, "CLR %0d", cyc);
      if (geo_valid) begin
        $fwrite(log_fd, "GEO %0d %0d %0d %0d %0d", cyc, geo_ts, $signed(geo_pos), $signed(geo_vel),
                geo_mast_cur);
        for (int b = 0; b < N_BEAM; b++)
        $fwrite(
            log_fd,
            " %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            geo_beam_ok[b],
            $signed(
                geo_u[16*b+:16]
            ),
            $signed(
                geo_v[16*b+:16]
            ),
            geo_carrier[16*b+:16],
            geo_slot[2*b+:2],
            geo_range[32*b+:32],
            geo_delay[32*b+:32],
            $signed(
                geo_doppler[32*b+:32]
            ),
            $signed(
                geo_rate[32*b+:32]
            )
        );
        $fwrite(log_fd, "\n");
      end
      if (mst_req && !mst_busy) mst_start_cyc = cyc;
      if (mst_ack)
        $fdisplay(
            log_fd,
            "WIN %0d %0d mst %0d %0d %0d %0d %0d %0d",
            mst_start_cyc,
            cyc,
            mst_we,
            mst_addr,
            mst_wdata,
            mst_wmask,
            mst_rdata,
            mst_err
        );
      mst_busy <= mst_req && !mst_ack;
      if (nav_req && !nav_busy) nav_start_cyc = cyc;
      if (nav_ack)
        $fdisplay(
            log_fd,
            "WIN %0d %0d nav %0d %0d %0d %0d %0d %0d",
            nav_start_cyc,
            cyc,
            nav_we,
            nav_addr,
            nav_wdata,
            nav_wmask,
            nav_rdata,
            nav_err
        );
      nav_busy <= nav_req && !nav_ack;
    end
  end

  // Check the handshake rules on the spot
  always @(posedge clk) begin
    if ((!rst_n || ctl_rst) && s_nav_tready === 1'b1)
      $error("[%0d] s_nav_tready high in reset", cyc);
    if (rst_n && $isunknown({geo_valid, geo_stale, geo_alarm, geo_held, s_nav_tready}))
      $error("[%0d] unknown control output", cyc);
  end

  // Window access, request held until acknowledged
  task automatic mst_access(input bit we, input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waited = 0;
    @(negedge clk);
    mst_req   = 1'b1;
    mst_we    = we;
    mst_addr  = addr;
    mst_wdata = data;
    mst_wmask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    forever begin
      @(posedge clk);
      if (mst_ack) break;
      waited++;
      if (waited > 100) begin
        $error("[%0d] mst window access hangs", cyc);
        break;
      end
    end
    rdata = mst_rdata;
    err   = mst_err;
    @(negedge clk);
    mst_req = 1'b0;
  endtask

  task automatic nav_access(input bit we, input logic [7:0] offset, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waited = 0;
    @(negedge clk);
    nav_req   = 1'b1;
    nav_we    = we;
    nav_addr  = {8'h00, offset};
    nav_wdata = data;
    nav_wmask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    forever begin
      @(posedge clk);
      if (nav_ack) break;
      waited++;
      if (waited > 100) begin
        $error("[%0d] nav window access hangs", cyc);
        break;
      end
    end
    rdata = nav_rdata;
    err   = nav_err;
    @(negedge clk);
    nav_req = 1'b0;
  endtask

  task automatic nav_write(input logic [7:0] offset, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    nav_access(1'b1, offset, data, 4'hF, rdata, err);
  endtask

  task automatic nav_read(input logic [7:0] offset);
    logic [31:0] rdata;
    bit err;
    nav_access(1'b0, offset, 32'd0, 4'h0, rdata, err);
  endtask

  task automatic mst_write(input int entry, input int word, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    mst_access(1'b1, 16'h1000 + 16'(16 * entry + 4 * word), data, 4'hF, rdata, err);
  endtask

  // Offer one record and wait for it to be taken
  task automatic send_record(input logic [63:0] stamp, input real pos_m, input real vel_mps,
                             input real acc_mps2);
    int waited = 0;
    @(negedge clk);
    s_nav_tvalid = 1'b1;
    s_nav_tdata = {
      32'($rtoi(acc_mps2 * 65536.0)),
      32'($rtoi(vel_mps * 65536.0)),
      32'($rtoi(pos_m * 1024.0)),
      stamp
    };
    forever begin
      @(posedge clk);
      if (s_nav_tready === 1'b1) break;
      waited++;
      if (waited > 1000) begin
        $error("[%0d] record not taken", cyc);
        break;
      end
    end
    @(negedge clk);
    s_nav_tvalid = 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Mast layout along the track
  real mast_x[N_USED];
  real mast_y[N_USED];
  real mast_h[N_USED];

  task automatic write_table();
    for (int m = 0; m < N_MAST; m++) begin
      logic [31:0] words[4];
      if (m < N_USED) begin
        int ratio = 14895 + $urandom_range(0, 2340);
        mast_x[m] = 1000.0 + 180.0 * m + $urandom_range(0, 4000) / 100.0;
        mast_y[m] = ($urandom_range(0, 1) ? 1.0 : -1.0) * (3.0 + $urandom_range(0, 2500) / 100.0);
        mast_h[m] = 1.0 + $urandom_range(0, 900) / 100.0;
        words[0] = 32'($rtoi(mast_x[m] * 1024.0));
        words[1] = {$urandom_range(0, 255), 24'($rtoi(mast_y[m] * 1024.0))};
        words[2] = {$urandom_range(0, 255), 24'($rtoi(mast_h[m] * 1024.0))};
        words[3] = {
          1'b1,
          3'($urandom_range(0, 7)),
          8'(m + 16),
          2'($urandom_range(0, 3)),
          2'($urandom_range(0, 3)),
          16'(ratio)
        };
      end else begin
        words[0] = $urandom;
        words[1] = $urandom;
        words[2] = $urandom;
        words[3] = {1'b0, 31'($urandom)};
      end
      for (int w = 0; w < 4; w++) mst_write(m, w, words[w]);
    end
  endtask

  // Point the beams at the masts around the current one
  task automatic aim_beams();
    @(negedge clk);
    for (int b = 0; b < N_BEAM; b++) begin
      int m = int'(geo_mast_cur) + (b == 1 ? -1 : (b == 0 ? 0 : b - 1));
      if ($urandom_range(0, 9) == 0) m = $urandom_range(0, N_MAST + 3);
      beam_mast[b*IDX_W+:IDX_W] = m < 0 ? 8'd0 : 8'(m);
      beam_mast_valid[b] = m >= 0 && $urandom_range(0, 15) != 0;
    end
  endtask

  // Pick an age class: recent, some milliseconds, or seconds
  function automatic longint unsigned pick_age(input int pass_class);
    case (pass_class)
      0: return $urandom_range(0, 3000);
      1: return 64'($urandom_range(0, 4_000_000));
      default: return 64'($urandom_range(1_000_000_000, 1_600_000_000));
    endcase
  endfunction

  // Run the train past the masts, placing each prediction near a chosen spot
  longint unsigned last_stamp = 0;

  task automatic pass_masts(input int records, input int age_class);
    for (int i = 0; i < records; i++) begin
      real target;
      real vel;
      real acc;
      real tau;
      real rate;
      longint unsigned age;
      longint unsigned stamp;
      int m = i * (N_USED - 1) / records;
      real span = mast_x[m+1] - mast_x[m];
      real frac = real'(i * (N_USED - 1) % records) / real'(records);
      target = mast_x[m] + frac * span - 20.0 + $urandom_range(0, 4000) / 100.0;
      vel = 20.0 + $urandom_range(0, 23000) / 100.0;
      acc = (int'($urandom_range(0, 2000)) - 1000) / 100.0;
      age = pick_age(age_class);
      stamp = now_val + 2 > age ? now_val + 2 - age : 0;
      if (stamp < last_stamp) stamp = last_stamp;
      rate = real'(cfg_sample_rate);
      tau = real'(now_val + 2 - stamp) / rate;
      last_stamp = stamp;
      // Choose the record's velocity so that the extrapolated one is vel
      send_record(stamp, target - vel * tau + 0.5 * acc * tau * tau, vel - acc * tau, acc);
      aim_beams();
      idle($urandom_range(300, 1200));
    end
  endtask

  // Records that break the rules, around timestamp jumps and resets
  task automatic jump(input logic [63:0] delta);
    @(negedge clk);
    jump_req   = 1'b1;
    jump_delta = delta;
    @(negedge clk);
    jump_req = 1'b0;
  endtask

  task automatic record_rules();
    longint unsigned base;
    longint unsigned stamp;
    base = now_val;
    send_record(base - 100, 1100.0, 80.0, 0.0);
    send_record(base - 100, 1100.1, 80.0, 0.0);
    send_record(base - 101, 1100.2, 80.0, 0.0);
    send_record(now_val + 5, 1100.3, 80.0, 0.0);
    send_record(now_val + 1, 1100.4, 80.0, 0.0);
    send_record(now_val, 1100.5, 80.0, 0.0);
    send_record(64'hFFFF_FFFF_FFFF_FF00, 1100.6, 80.0, 0.0);
    send_record(64'h8000_0000_0000_0000, 1100.7, 80.0, 0.0);

    // Send back to back: the second is judged against the first
    @(negedge clk);
    s_nav_tvalid = 1'b1;
    s_nav_tdata  = {32'd0, 32'(80 << 16), 32'(1101 << 10), now_val - 10};
    @(negedge clk);
    s_nav_tdata = {32'd0, 32'(80 << 16), 32'(1102 << 10), now_val - 20};
    @(negedge clk);
    s_nav_tdata = {32'd0, 32'(80 << 16), 32'(1103 << 10), now_val - 2};
    @(negedge clk);
    s_nav_tvalid = 1'b0;
    idle(900);

    // Jump forward, then backward, with a record held
    jump(64'd5_000_000_000);
    send_record(now_val - 50, 1104.0, 80.0, 0.0);
    idle(500);
    stamp = now_val - 30;
    jump(-64'd4_999_990_000);
    send_record(stamp, 1105.0, 80.0, 0.0);
    send_record(now_val - 40, 1106.0, 80.0, 0.0);
    last_stamp = now_val;
    idle(900);

    // Let the record grow stale, then old enough for the alarm
    nav_write(`LSBF_REG_COAST_AGE, 32'd2000);
    nav_write(`LSBF_REG_MAX_AGE, 32'd5000);
    idle(6000);
    send_record(now_val - 1000, 1107.0, 80.0, 1.0);
    idle(1500);
    send_record(now_val - 4990, 1108.0, 80.0, 1.0);
    idle(3000);
    nav_write(`LSBF_REG_COAST_AGE, `LSBF_COAST_AGE_RESET);
    nav_write(`LSBF_REG_MAX_AGE, `LSBF_MAX_AGE_RESET);
    send_record(now_val - 10, 1109.0, 80.0, 1.0);
    idle(900);

    // Control reset in mid-traffic, with a record taken just before it
    @(negedge clk);
    s_nav_tvalid = 1'b1;
    s_nav_tdata  = {32'd0, 32'(80 << 16), 32'(1110 << 10), now_val - 3};
    @(negedge clk);
    s_nav_tvalid = 1'b0;
    ctl_rst = 1'b1;
    idle(16);
    @(negedge clk);
    ctl_rst = 1'b0;

    // Judge stamps beyond now as unsigned while no record is held
    send_record(64'hFFFF_FFFF_FFFF_FF00, 1110.5, 80.0, 0.0);
    send_record(now_val + 64'h8000_0000_0000_0000, 1110.6, 80.0, 0.0);
    send_record(now_val, 1111.0, 80.0, 0.0);
    last_stamp = now_val;
    idle(1000);
  endtask

  // Offer records from the future on every cycle until the reject count saturates
  task automatic reject_burst(input int records);
    @(negedge clk);
    s_nav_tvalid = 1'b1;
    s_nav_tdata  = {32'd0, 32'(80 << 16), 32'(1200 << 10), now_val + 64'd1_000_000};
    repeat (records) @(negedge clk);
    s_nav_tvalid = 1'b0;
    nav_read(`LSBF_REG_NAV_STATUS);
    @(negedge clk);
    cnt_clr = 1'b1;
    @(negedge clk);
    cnt_clr = 1'b0;
    nav_read(`LSBF_REG_NAV_STATUS);
  endtask

  // Hammer the windows, also across the predictor's reads
  task automatic window_traffic(input int accesses);
    logic [31:0] rdata;
    bit err;
    for (int i = 0; i < accesses; i++) begin
      int pick = $urandom_range(0, 9);
      if (pick < 4) begin
        int entry = $urandom_range(N_USED, N_MAST + 2);
        if (entry >= 256) entry = N_USED;
        // Keep spare entries invalid so that no beam serves random geometry
        mst_access($urandom_range(0, 1), 16'h1000 + 16'(16 * entry + 4 * $urandom_range(0, 3)),
                   $urandom & 32'h7FFF_FFFF, 4'($urandom_range(0, 15)), rdata, err);
      end else if (pick < 6) begin
        int entry = $urandom_range(0, N_MAST - 1);
        mst_access(1'b0, 16'h1000 + 16'(16 * entry + 4 * $urandom_range(0, 3)), 32'd0, 4'h0, rdata,
                   err);
      end else if (pick < 8) begin
        nav_read(8'hC0 + 8'(4 * $urandom_range(0, 7)));
      end else if (pick == 8) begin
        nav_read(`LSBF_REG_PRED_POS);
        nav_read(`LSBF_REG_PRED_VEL);
        nav_read(`LSBF_REG_PRED_TS);
      end else begin
        nav_access(1'b1, 8'hC0 + 8'(4 * $urandom_range(0, 7)), $urandom, 4'($urandom_range(0, 15)),
                   rdata, err);
        nav_write(`LSBF_REG_COAST_AGE, `LSBF_COAST_AGE_RESET);
        nav_write(`LSBF_REG_MAX_AGE, `LSBF_MAX_AGE_RESET);
        nav_write(`LSBF_REG_SAMPLE_RATE, `LSBF_SAMPLE_RATE_RESET);
        nav_write(`LSBF_REG_NAV_CTRL, 32'h100);
      end
      idle($urandom_range(0, 40));
    end
  endtask

  // Load the index, also between a tick and its results
  task automatic index_loads();
    logic [31:0] rdata;
    bit err;
    nav_access(1'b1, `LSBF_REG_NAV_CTRL, 32'h100 | 32'(N_MAST), 4'h3, rdata, err);
    nav_access(1'b1, `LSBF_REG_NAV_CTRL, 32'h102, 4'h3, rdata, err);
    idle($urandom_range(0, 399));
    nav_access(1'b1, `LSBF_REG_NAV_CTRL, 32'h101, 4'h3, rdata, err);
    idle(1200);
    nav_access(1'b1, `LSBF_REG_NAV_CTRL, 32'h100, 4'h3, rdata, err);

    // Load just after a tick, so that its step is cancelled
    repeat (3) begin
      @(posedge geo_valid);
      idle(`LSBF_GEO_PERIOD - 158 - N_BEAM + 2);
      nav_access(1'b1, `LSBF_REG_NAV_CTRL, 32'h101, 4'h3, rdata, err);
    end
    @(negedge clk);
    cnt_clr = 1'b1;
    @(negedge clk);
    cnt_clr = 1'b0;
  endtask

  // Masts of the limit cases
  real limit_x[4];
  real limit_y[4];
  real limit_h[4];
  int limit_carrier[4];

  task automatic set_limit_mast(input int beam, input real x_m, input real y_m, input real h_m,
                                input int carrier);
    limit_x[beam] = x_m;
    limit_y[beam] = y_m;
    limit_h[beam] = h_m;
    limit_carrier[beam] = carrier;
  endtask

  // Run one case near the output limits
  task automatic limit_case(input string label, input logic [31:0] sample_rate,
                            input logic [23:0] fs_ref, input longint unsigned age, input real pos_m,
                            input real vel_mps, input real acc_mps2, input bit aim);
    // Stop the beams and drop the record
    @(negedge clk);
    beam_mast_valid = '0;
    ctl_rst = 1'b1;
    idle(16);
    @(negedge clk);
    ctl_rst = 1'b0;

    nav_write(`LSBF_REG_SAMPLE_RATE, sample_rate);
    @(negedge clk);
    cfg_fs_ref = fs_ref;
    for (int b = 0; b < N_BEAM && b < 4; b++) begin
      mst_write(N_USED + b, 0, 32'($rtoi(limit_x[b] * 1024.0)));
      mst_write(N_USED + b, 1, {8'd0, 24'($rtoi(limit_y[b] * 1024.0))});
      mst_write(N_USED + b, 2, {8'd0, 24'($rtoi(limit_h[b] * 1024.0))});
      mst_write(N_USED + b, 3, {1'b1, 15'd0, 16'(limit_carrier[b])});
    end

    @(negedge clk);
    for (int b = 0; b < N_BEAM && b < 4; b++) begin
      beam_mast[b*IDX_W+:IDX_W] = 8'(N_USED + b);
      beam_mast_valid[b] = aim;
    end
    send_record(now_val + 2 - age, pos_m, vel_mps, acc_mps2);
    idle(1300);
    $display("[%0d] limit case %s done", cyc, label);
  endtask

  // Drive each reachable saturation
  task automatic limit_cases();
    // Delay past 2^24 samples, all in range
    set_limit_mast(0, 1_000_000.0, 5.0, 5.0, 16384);
    set_limit_mast(1, 200_000.0, -4.0, 6.0, 20000);
    set_limit_mast(2, -900_000.0, 3.0, 2.0, 16384);
    set_limit_mast(3, 1_097_000.0, 8.0, 4.0, 16384);
    limit_case("delay", 32'hFFFF_FFFF, 24'h03_A83B, 1000, -1_000_000.0, 100.0, 0.0, 1'b1);

    // Negative rate beside the mast, all in range
    set_limit_mast(0, 5000.0, 3.0, 0.0, 65535);
    set_limit_mast(1, 5000.0, -2.5, 1.0, 65535);
    set_limit_mast(2, 5000.0, 50.0, 0.0, 65535);
    set_limit_mast(3, 5000.0, 0.0, 4.0, 40000);
    limit_case("rate below", 32'd16_777_216, 24'h00_1000, 10, 5000.0, 200.0, 0.0, 1'b1);

    // Rate either way, acceleration out of range
    set_limit_mast(0, 6000.0, 3.0, 1.0, 65535);
    set_limit_mast(1, 4000.0, -3.0, 1.0, 65535);
    set_limit_mast(2, 5500.0, 10.0, 2.0, 65535);
    set_limit_mast(3, 4990.0, 2.0, 2.0, 65535);
    limit_case("rate above", 32'd16_777_216, 24'h00_1000, 10, 5000.0, 1.0, 20000.0, 1'b1);

    // Curvature past its word at 300 m/s
    set_limit_mast(0, 5000.0, 2.0, 0.0, 65535);
    set_limit_mast(1, 5000.0, 0.0, -2.0, 65535);
    set_limit_mast(2, 5000.0, 1.5, 1.5, 65535);
    set_limit_mast(3, 5000.0, 2.5, 0.0, 30000);
    limit_case("curvature", 32'd16_777_216, 24'h00_1000, 10, 5000.0, 300.0, 0.0, 1'b1);

    // Doppler either way, FS_REF out of range
    set_limit_mast(0, 5500.0, 4.0, 2.0, 16384);
    set_limit_mast(1, 4500.0, -4.0, 2.0, 16384);
    set_limit_mast(2, 5000.0, 3.0, 0.0, 16384);
    set_limit_mast(3, 5100.0, 3.0, 3.0, 8192);
    limit_case("doppler", `LSBF_SAMPLE_RATE_RESET, 24'h00_0001, 1000, 5000.0, 100.0, 0.0, 1'b1);

    // Velocity past 2^15 m/s, beams idle
    limit_case("velocity above", `LSBF_SAMPLE_RATE_RESET, 24'h03_A83B, 400_000, -100_000.0, 32767.9,
               10000.0, 1'b0);
    limit_case("velocity below", `LSBF_SAMPLE_RATE_RESET, 24'h03_A83B, 400_000, -100_000.0,
               -32767.9, -10000.0, 1'b0);

    // Range past 2^22 m
    // The train is extrapolated 1 km beyond the end of the record's position field.
    nav_write(`LSBF_REG_MAX_AGE, 32'hFFFF_FFFF);
    set_limit_mast(0, 2_097_151.0, 8000.0, 8000.0, 16384);
    set_limit_mast(1, 2_097_151.0, -8000.0, -8000.0, 16384);
    set_limit_mast(2, 2_000_000.0, 0.0, 0.0, 16384);
    set_limit_mast(3, 2_097_151.0, 8191.0, 0.0, 16384);
    limit_case("range", `LSBF_SAMPLE_RATE_RESET, 24'h03_A83B, 1_600_000_000, -2_097_000.0, -250.0,
               0.0, 1'b1);

    // Restore the settings
    nav_write(`LSBF_REG_MAX_AGE, `LSBF_MAX_AGE_RESET);
    nav_write(`LSBF_REG_SAMPLE_RATE, `LSBF_SAMPLE_RATE_RESET);
    @(negedge clk);
    cfg_fs_ref = 24'h03_A83B;
    beam_mast_valid = '0;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "geo_pass";
    if (!$value$plusargs("LOGDIR=%s", log_dir)) log_dir = ".";
    log_fd = $fopen({log_dir, "/geo.log"}, "w");
    $fdisplay(log_fd, "CFG %0d %0d %s", N_BEAM, N_MAST, test_name);
    $display("[0] %s: N_BEAM=%0d N_MAST=%0d", test_name, N_BEAM, N_MAST);

    now_val = 64'd5_000_000_000 + 64'($urandom_range(0, 1000));
    idle(5);
    @(negedge clk);
    rst_n = 1'b1;

    // Access both windows in the first cycle after reset
    fork
      nav_read(`LSBF_REG_NAV_STATUS);
      begin
        logic [31:0] rdata;
        bit err;
        mst_access(1'b1, 16'h1000, 32'd0, 4'hF, rdata, err);
      end
    join
    write_table();
    $display("[%0d] table written", cyc);
    nav_write(`LSBF_REG_NAV_CTRL, 32'h100);

    if (test_name == "geo_pass") begin
      pass_masts(60, 0);
      $display("[%0d] recent records done", cyc);
      pass_masts(40, 1);
      $display("[%0d] older records done", cyc);
      nav_write(`LSBF_REG_MAX_AGE, 32'hFFFF_FFFF);
      @(negedge clk);
      ctl_rst = 1'b1;
      idle(16);
      @(negedge clk);
      ctl_rst = 1'b0;
      last_stamp = 0;
      pass_masts(30, 2);
      $display("[%0d] records seconds old done", cyc);
    end else if (test_name == "geo_rules") begin
      pass_masts(6, 0);
      record_rules();
      $display("[%0d] record rules done", cyc);
      reject_burst(65_600);
      $display("[%0d] reject count saturated", cyc);
      pass_masts(6, 0);
    end else if (test_name == "geo_window") begin
      fork
        pass_masts(40, 0);
        window_traffic(300);
      join
      $display("[%0d] window traffic done", cyc);
      index_loads();
      pass_masts(6, 0);
    end else if (test_name == "geo_rate") begin
      cfg_fs_ref = 24'h04_0000;
      nav_write(`LSBF_REG_SAMPLE_RATE, 32'd250_000_000);
      pass_masts(30, 1);
      cfg_fs_ref = 24'h00_1234;
      nav_write(`LSBF_REG_SAMPLE_RATE, 32'd16_777_216);
      pass_masts(30, 0);
    end else if (test_name == "geo_limits") begin
      limit_cases();
      $display("[%0d] limit cases done", cyc);
    end else begin
      $error("unknown test %s", test_name);
    end

    // Reset the whole unit in mid-traffic and access it at once
    fork
      begin
        idle($urandom_range(0, 300));
        @(negedge clk);
        rst_n = 1'b0;
        idle(3);
        @(negedge clk);
        rst_n = 1'b1;
      end
      begin
        send_record(now_val - 10, 1200.0, 50.0, 0.0);
      end
    join
    fork
      nav_read(`LSBF_REG_NAV_STATUS);
      begin
        logic [31:0] rdata;
        bit err;
        mst_access(1'b0, 16'h1000, 32'd0, 4'h0, rdata, err);
      end
    join
    idle(900);
    $display("[%0d] %s: stimulus done", cyc, test_name);
    $fclose(log_fd);
    $finish;
  end

endmodule
