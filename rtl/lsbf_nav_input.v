// Navigation record input and age

`include "lsbf_defs.vh"

module lsbf_nav_input (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    ctl_rst,
    input  wire [  `LSBF_TS_W-1:0] ts_now,
    input  wire                    s_nav_tvalid,
    output wire                    s_nav_tready,
    input  wire [ `LSBF_NAV_W-1:0] s_nav_tdata,
    input  wire [`LSBF_DATA_W-1:0] cfg_coast_age,
    input  wire [`LSBF_DATA_W-1:0] cfg_max_age,
    output wire                    rec_held,
    output wire [  `LSBF_TS_W-1:0] rec_age,
    output wire [`LSBF_DATA_W-1:0] rec_pos,
    output wire [`LSBF_DATA_W-1:0] rec_vel,
    output wire [`LSBF_DATA_W-1:0] rec_acc,
    output wire                    geo_stale,
    output wire                    geo_alarm,
    output wire                    ev_nav_reject,
    output wire                    ev_nav_stale,
    output wire                    ev_nav_alarm
);

  localparam TS_W = `LSBF_TS_W;
  localparam DATA_W = `LSBF_DATA_W;
  localparam [TS_W-1:0] AGE_STEP = 1;
  localparam [TS_W-1:0] AGE_AFTER_JUDGE = 2;

  reg               run_reg;

  reg               judge_valid_reg;
  reg               judge_later_reg;
  reg  [  TS_W-1:0] judge_age_reg;
  reg  [  TS_W-1:0] judge_age_next_reg;
  reg  [DATA_W-1:0] judge_pos_reg;
  reg  [DATA_W-1:0] judge_vel_reg;
  reg  [DATA_W-1:0] judge_acc_reg;

  reg               held_reg;
  reg  [  TS_W-1:0] age_reg;
  reg  [DATA_W-1:0] pos_reg;
  reg  [DATA_W-1:0] vel_reg;
  reg  [DATA_W-1:0] acc_reg;

  reg               stale_reg;
  reg               alarm_reg;
  reg               ev_reject_reg;
  reg               ev_stale_reg;
  reg               ev_alarm_reg;

  wire              take;
  wire [  TS_W-1:0] record_ts;
  wire              later_than_now;
  wire              older_than_held;
  wire              accept;
  wire              stale_next;
  wire              alarm_next;

  // Accept records once out of reset
  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  assign s_nav_tready = run_reg && rst_n && !ctl_rst;
  assign take = s_nav_tvalid && s_nav_tready;
  assign record_ts = s_nav_tdata[TS_W-1:0];

  // Age the record at the handshake, judge it in the next cycle
  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      judge_valid_reg <= 1'b0;
    end else begin
      judge_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      judge_later_reg    <= record_ts > ts_now;
      judge_age_reg      <= ts_now - record_ts;
      judge_age_next_reg <= ts_now - record_ts + AGE_AFTER_JUDGE;
      judge_pos_reg      <= s_nav_tdata[TS_W+:DATA_W];
      judge_vel_reg      <= s_nav_tdata[TS_W+DATA_W+:DATA_W];
      judge_acc_reg      <= s_nav_tdata[TS_W+2*DATA_W+:DATA_W];
    end
  end

  // Timestamps compare unsigned. A record is older than the held one when its
  // age exceeds the held record's age in the cycle it was taken, which is one
  // less than now. The held timestamp is now minus that age, which a backward
  // load can take below zero, and then every record in the new time base is
  // newer.
  assign later_than_now  = judge_later_reg;
  assign older_than_held = held_reg && !(judge_age_reg < age_reg);
  assign accept          = judge_valid_reg && !later_than_now && !older_than_held;

  // Hold the accepted record and count its age
  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      held_reg <= 1'b0;
    end else if (accept) begin
      held_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      age_reg <= {TS_W{1'b0}};
    end else if (accept) begin
      age_reg <= judge_age_next_reg;
    end else if (held_reg) begin
      age_reg <= age_reg + AGE_STEP;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pos_reg <= {DATA_W{1'b0}};
      vel_reg <= {DATA_W{1'b0}};
      acc_reg <= {DATA_W{1'b0}};
    end else if (accept) begin
      pos_reg <= judge_pos_reg;
      vel_reg <= judge_vel_reg;
      acc_reg <= judge_acc_reg;
    end
  end

  // Compare the age with the limits
  assign stale_next = held_reg && (age_reg > {{(TS_W - DATA_W) {1'b0}}, cfg_coast_age});
  assign alarm_next = held_reg && (age_reg > {{(TS_W - DATA_W) {1'b0}}, cfg_max_age});

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      stale_reg     <= 1'b0;
      alarm_reg     <= 1'b0;
      ev_reject_reg <= 1'b0;
      ev_stale_reg  <= 1'b0;
      ev_alarm_reg  <= 1'b0;
    end else begin
      stale_reg     <= stale_next;
      alarm_reg     <= alarm_next;
      ev_reject_reg <= judge_valid_reg && !accept;
      ev_stale_reg  <= stale_next && !stale_reg;
      ev_alarm_reg  <= alarm_next && !alarm_reg;
    end
  end

  assign rec_held      = held_reg;
  assign rec_age       = age_reg;
  assign rec_pos       = pos_reg;
  assign rec_vel       = vel_reg;
  assign rec_acc       = acc_reg;
  assign geo_stale     = stale_reg;
  assign geo_alarm     = alarm_reg;
  assign ev_nav_reject = ev_reject_reg;
  assign ev_nav_stale  = ev_stale_reg;
  assign ev_nav_alarm  = ev_alarm_reg;

endmodule
