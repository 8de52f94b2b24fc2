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
  localparam HALF_W = TS_W / 2;
  localparam CHUNK_W = 16;
  localparam N_CHUNK = TS_W / CHUNK_W;
  localparam [HALF_W:0] AGE_AFTER_JUDGE = 2;
  localparam [HALF_W-1:0] HALF_ONES = {HALF_W{1'b1}};

  reg               run_reg;

  reg               judge_valid_reg;
  reg               judge_later_reg;
  reg  [  TS_W-1:0] judge_age_reg;
  reg  [DATA_W-1:0] judge_pos_reg;
  reg  [DATA_W-1:0] judge_vel_reg;
  reg  [DATA_W-1:0] judge_acc_reg;

  reg               held_reg;
  reg  [  TS_W-1:0] age_reg;
  reg               age_low_full_reg;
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
  wire [  TS_W-1:0] take_age;
  wire [ N_CHUNK:0] take_borrow;
  wire [  HALF_W:0] judge_age_low;
  (* keep *)wire [HALF_W-1:0] judge_age_high_up;
  (* keep *)wire [HALF_W-1:0] age_high_up;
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

  // Subtract the record's time in chunks, each picked by the borrow of the
  // chunks below
  // The record comes straight from the port, so each chunk is subtracted
  // both ways beside the others and only the borrows run in series. The
  // differences are kept apart, so synthesis cannot fold them back into one
  // borrow chain of 64 bits. The last borrow tells a record later than now.
  genvar chunk;

  assign take_borrow[0] = 1'b0;

  generate
    for (chunk = 0; chunk < N_CHUNK; chunk = chunk + 1) begin : g_chunk
      wire [CHUNK_W-1:0] now_part = ts_now[chunk*CHUNK_W+:CHUNK_W];
      wire [CHUNK_W-1:0] record_part = record_ts[chunk*CHUNK_W+:CHUNK_W];
      (* keep *)wire [  CHUNK_W:0] plain = {1'b0, now_part} - {1'b0, record_part};
      (* keep *)wire [  CHUNK_W:0] borrowed = {1'b0, now_part} - {1'b0, record_part} - 1'b1;

      assign take_age[chunk*CHUNK_W+:CHUNK_W] = take_borrow[chunk] ? borrowed[CHUNK_W-1:0] :
          plain[CHUNK_W-1:0];
      assign take_borrow[chunk+1] = take_borrow[chunk] ? borrowed[CHUNK_W] : plain[CHUNK_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (take) begin
      judge_later_reg <= take_borrow[N_CHUNK];
      judge_age_reg   <= take_age;
      judge_pos_reg   <= s_nav_tdata[TS_W+:DATA_W];
      judge_vel_reg   <= s_nav_tdata[TS_W+DATA_W+:DATA_W];
      judge_acc_reg   <= s_nav_tdata[TS_W+2*DATA_W+:DATA_W];
    end
  end

  // Timestamps compare unsigned. A record is older than the held one when its
  // age exceeds the held record's age in the cycle it was taken, which is one
  // less than now. The held timestamp is now minus that age, which a backward
  // load can take below zero, and then every record in the new time base is
  // newer.
  assign later_than_now = judge_later_reg;
  assign older_than_held = held_reg && !((judge_age_reg[TS_W-1:HALF_W] < age_reg[TS_W-1:HALF_W]) ||
      (judge_age_reg[TS_W-1:HALF_W] == age_reg[TS_W-1:HALF_W] &&
       judge_age_reg[HALF_W-1:0] < age_reg[HALF_W-1:0]));
  assign accept = judge_valid_reg && !later_than_now && !older_than_held;

  // Hold the accepted record and count its age
  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      held_reg <= 1'b0;
    end else if (accept) begin
      held_reg <= 1'b1;
    end
  end

  // Count the age in halves
  // The carry into the upper half is decided a cycle ahead, and the age of a
  // new record takes its upper half by the carry of the lower add. The upper
  // increments are kept as nets, so synthesis cannot chain them behind the
  // lower carry.
  assign judge_age_low = {1'b0, judge_age_reg[HALF_W-1:0]} + AGE_AFTER_JUDGE;
  assign judge_age_high_up = judge_age_reg[TS_W-1:HALF_W] + 1'b1;
  assign age_high_up = age_reg[TS_W-1:HALF_W] + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      age_reg          <= {TS_W{1'b0}};
      age_low_full_reg <= 1'b0;
    end else if (accept) begin
      age_reg <= {
        judge_age_low[HALF_W] ? judge_age_high_up : judge_age_reg[TS_W-1:HALF_W],
        judge_age_low[HALF_W-1:0]
      };
      age_low_full_reg <= judge_age_reg[HALF_W-1:0] == HALF_ONES - AGE_AFTER_JUDGE[HALF_W-1:0];
    end else if (held_reg) begin
      age_reg[HALF_W-1:0] <= age_reg[HALF_W-1:0] + 1'b1;
      if (age_low_full_reg) begin
        age_reg[TS_W-1:HALF_W] <= age_high_up;
      end
      age_low_full_reg <= age_reg[HALF_W-1:0] == HALF_ONES - 1'b1;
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
  assign stale_next = held_reg && (age_reg[TS_W-1:HALF_W] != {HALF_W{1'b0}} ||
      age_reg[HALF_W-1:0] > cfg_coast_age);
  assign alarm_next = held_reg && (age_reg[TS_W-1:HALF_W] != {HALF_W{1'b0}} ||
      age_reg[HALF_W-1:0] > cfg_max_age);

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
