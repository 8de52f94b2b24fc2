// Geometry predictor and mast table

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_geometry #(
    parameter N_BEAM = 4,
    parameter N_MAST = 64
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               ctl_rst,
    input  wire [             `LSBF_TS_W-1:0] ts_now,
    input  wire                               s_nav_tvalid,
    output wire                               s_nav_tready,
    input  wire [            `LSBF_NAV_W-1:0] s_nav_tdata,
    input  wire [           `LSBF_DATA_W-1:0] cfg_coast_age,
    input  wire [           `LSBF_DATA_W-1:0] cfg_max_age,
    input  wire [           `LSBF_DATA_W-1:0] cfg_sample_rate,
    input  wire [         `LSBF_FS_REF_W-1:0] cfg_fs_ref,
    input  wire [       `LSBF_MAST_IDX_W-1:0] cfg_mast_start,
    input  wire                               mast_load,
    input  wire [       `LSBF_MAST_IDX_W-1:0] mast_load_index,
    input  wire [`LSBF_MAST_IDX_W*N_BEAM-1:0] beam_mast,
    input  wire [                 N_BEAM-1:0] beam_mast_valid,
    input  wire                               win_req,
    input  wire                               win_we,
    // The register block decodes the window, so only the entry and word bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           `LSBF_ADDR_W-1:0] win_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           `LSBF_DATA_W-1:0] win_wdata,
    input  wire [           `LSBF_DATA_W-1:0] win_wmask,
    output wire                               win_ack,
    output wire [           `LSBF_DATA_W-1:0] win_rdata,
    output wire                               win_err,
    output wire                               geo_valid,
    output wire [                 N_BEAM-1:0] geo_beam_ok,
    output wire [     `LSBF_DIR_W*N_BEAM-1:0] geo_u,
    output wire [     `LSBF_DIR_W*N_BEAM-1:0] geo_v,
    output wire [ `LSBF_CARRIER_W*N_BEAM-1:0] geo_carrier,
    output wire [               2*N_BEAM-1:0] geo_slot,
    output wire [   `LSBF_RANGE_W*N_BEAM-1:0] geo_range,
    output wire [   `LSBF_RANGE_W*N_BEAM-1:0] geo_delay,
    output wire [    `LSBF_DATA_W*N_BEAM-1:0] geo_doppler,
    output wire [    `LSBF_DATA_W*N_BEAM-1:0] geo_rate,
    output wire [           `LSBF_DATA_W-1:0] geo_pos,
    output wire [           `LSBF_DATA_W-1:0] geo_vel,
    output wire [             `LSBF_TS_W-1:0] geo_ts,
    output wire [       `LSBF_MAST_IDX_W-1:0] geo_mast_cur,
    output wire                               geo_stale,
    output wire                               geo_alarm,
    output wire                               geo_held,
    output wire                               ev_nav_reject,
    output wire                               ev_nav_stale,
    output wire                               ev_nav_alarm
);

  localparam TS_W = `LSBF_TS_W;
  localparam DATA_W = `LSBF_DATA_W;
  localparam IDX_W = `LSBF_MAST_IDX_W;
  localparam ENTRY_W = `LSBF_MAST_W;
  localparam ADDR_W = $clog2(N_MAST);
  localparam OP_W = `LSBF_GEO_OP_W;
  localparam POS_W = `LSBF_GEO_POS_W;
  localparam INV_W = `LSBF_GEO_INV_W;
  localparam RECIP_W = `LSBF_GEO_RECIP_W;
  localparam REF_W = `LSBF_FS_REF_W;
  localparam DIR_W = `LSBF_DIR_W;
  localparam RANGE_W = `LSBF_RANGE_W;
  localparam CAR_W = `LSBF_CARRIER_W;
  localparam OFF_W = 24;
  localparam PERIOD = `LSBF_GEO_PERIOD;
  localparam STEP_W = 9;
  localparam READ_W = 3;
  localparam [STEP_W-1:0] LAST_STEP = PERIOD - 1;
  localparam [READ_W-1:0] LAST_READ = N_BEAM[READ_W-1:0];
  localparam integer LAST_MAST = N_MAST - 1;
  localparam [IDX_W-1:0] LAST_INDEX = LAST_MAST[IDX_W-1:0];
  localparam BEAM_IDX_W = N_BEAM > 1 ? $clog2(N_BEAM) : 1;
  localparam [ENTRY_W-1:0] FIELD_MASK = `LSBF_MAST_WORD_MASK;

  // 2^60 / c, c in m/s
  localparam [DATA_W:0] INV_LIGHT_Q60 = 33'd3845732185;

  // Entry fields
  localparam X_LSB = 0;
  localparam Y_LSB = 32;
  localparam H_LSB = 64;
  localparam CAR_LSB = 96;
  localparam SLOT_LSB = 112;
  localparam VALID_BIT = 127;

  wire unit_rst_n = rst_n && !ctl_rst;
  integer b;

  // Take the records, age them and raise the flags
  wire rec_held;
  wire [TS_W-1:0] rec_age;
  wire [DATA_W-1:0] rec_pos;
  wire [DATA_W-1:0] rec_vel;
  wire [DATA_W-1:0] rec_acc;

  lsbf_nav_input u_nav_input (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_rst      (ctl_rst),
      .ts_now       (ts_now),
      .s_nav_tvalid (s_nav_tvalid),
      .s_nav_tready (s_nav_tready),
      .s_nav_tdata  (s_nav_tdata),
      .cfg_coast_age(cfg_coast_age),
      .cfg_max_age  (cfg_max_age),
      .rec_held     (rec_held),
      .rec_age      (rec_age),
      .rec_pos      (rec_pos),
      .rec_vel      (rec_vel),
      .rec_acc      (rec_acc),
      .geo_stale    (geo_stale),
      .geo_alarm    (geo_alarm),
      .ev_nav_reject(ev_nav_reject),
      .ev_nav_stale (ev_nav_stale),
      .ev_nav_alarm (ev_nav_alarm)
  );

  // Normalize the sample rate and the reference ratio for the reciprocal
  reg     [        4:0] rate_msb;
  reg     [        4:0] ref_zeros;
  reg     [ DATA_W-1:0] rate_aligned;
  reg     [  REF_W-1:0] ref_aligned;
  reg     [        4:0] rate_msb_reg;
  reg     [        4:0] ref_zeros_reg;
  reg     [RECIP_W-1:0] rate_norm_reg;
  reg     [RECIP_W-1:0] ref_norm_reg;
  reg     [ DATA_W-1:0] sample_rate_reg;
  integer               bit_index;

  always @* begin
    rate_msb  = 5'd0;
    ref_zeros = 5'd0;
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
      if (cfg_sample_rate[bit_index]) rate_msb = bit_index[4:0];
    end
    for (bit_index = 0; bit_index < REF_W; bit_index = bit_index + 1) begin
      if (cfg_fs_ref[bit_index]) ref_zeros = 5'd23 - bit_index[4:0];
    end
    rate_aligned = cfg_sample_rate << (5'd31 - rate_msb);
    ref_aligned  = cfg_fs_ref << ref_zeros;
  end

  // A zero setting would leave the divisor unnormalized, so clamp it
  always @(posedge clk) begin
    rate_msb_reg    <= rate_msb;
    ref_zeros_reg   <= ref_zeros;
    sample_rate_reg <= cfg_sample_rate;
    if (rate_aligned[DATA_W-1]) rate_norm_reg <= rate_aligned[DATA_W-1-:RECIP_W];
    else rate_norm_reg <= {1'b1, {(RECIP_W - 1) {1'b0}}};
    if (ref_aligned[REF_W-1]) ref_norm_reg <= ref_aligned;
    else ref_norm_reg <= {1'b1, {(RECIP_W - 1) {1'b0}}};
  end

  // Tick every period
  reg  [STEP_W-1:0] step_reg;
  wire              tick = unit_rst_n && step_reg == {STEP_W{1'b0}};
  wire              predict = rec_held && rec_age <= {{(TS_W - DATA_W) {1'b0}}, cfg_max_age};

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      step_reg <= {STEP_W{1'b0}};
    end else if (step_reg == LAST_STEP) begin
      step_reg <= {STEP_W{1'b0}};
    end else begin
      step_reg <= step_reg + 1'b1;
    end
  end

  // Keep what the tick saw
  reg                    run_reg;
  reg [      DATA_W-1:0] tick_age_reg;
  reg [      DATA_W-1:0] tick_pos_reg;
  reg [      DATA_W-1:0] tick_vel_reg;
  reg [      DATA_W-1:0] tick_acc_reg;
  reg [        TS_W-1:0] tick_ts_reg;
  reg [             4:0] tick_rate_msb_reg;
  reg [             4:0] tick_ref_zeros_reg;
  reg [     RECIP_W-1:0] tick_rate_norm_reg;
  reg [      DATA_W-1:0] tick_sample_rate_reg;
  reg [       IDX_W-1:0] tick_cur_reg;
  reg [IDX_W*N_BEAM-1:0] tick_mast_reg;
  reg [      N_BEAM-1:0] tick_read_reg;

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      run_reg <= 1'b0;
    end else if (tick) begin
      run_reg <= predict;
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      tick_age_reg         <= rec_age[DATA_W-1:0];
      tick_pos_reg         <= rec_pos;
      tick_vel_reg         <= rec_vel;
      tick_acc_reg         <= rec_acc;
      tick_ts_reg          <= ts_now;
      tick_rate_msb_reg    <= rate_msb_reg;
      tick_ref_zeros_reg   <= ref_zeros_reg;
      tick_rate_norm_reg   <= rate_norm_reg;
      tick_sample_rate_reg <= sample_rate_reg;
      tick_cur_reg         <= geo_mast_cur;
      tick_mast_reg        <= beam_mast;
      for (b = 0; b < N_BEAM; b = b + 1) begin
        tick_read_reg[b] <= beam_mast_valid[b] &&
            {1'b0, beam_mast[b*IDX_W+:IDX_W]} < N_MAST[IDX_W:0];
      end
    end
  end

  // Read the current entry in the tick cycle and the beams' entries after it
  reg                read_active_reg;
  reg  [ READ_W-1:0] read_step_reg;
  reg                read_data_reg;
  reg  [ READ_W-1:0] read_data_step_reg;
  wire               pred_en;
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  IDX_W-1:0] read_beam_index;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ READ_W-1:0] read_beam = read_step_reg - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               read_beam_ok;
  wire [ENTRY_W-1:0] ram_rdata;
  wire [ ADDR_W-1:0] pred_addr;

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      read_active_reg <= 1'b0;
      read_step_reg   <= {READ_W{1'b0}};
      read_data_reg   <= 1'b0;
    end else begin
      if (tick) begin
        read_active_reg <= 1'b1;
        read_step_reg   <= {{(READ_W - 1) {1'b0}}, 1'b1};
      end else if (read_active_reg) begin
        read_active_reg <= read_step_reg != LAST_READ;
        read_step_reg   <= read_step_reg + 1'b1;
      end
      read_data_reg <= tick || read_active_reg;
    end
  end

  always @(posedge clk) begin
    read_data_step_reg <= tick ? {READ_W{1'b0}} : read_step_reg;
  end

  assign read_beam_index = tick_mast_reg[read_beam[1:0]*IDX_W+:IDX_W];
  assign read_beam_ok = tick_read_reg[read_beam[BEAM_IDX_W-1:0]];
  assign pred_en = tick || (read_active_reg && read_beam_ok);
  assign pred_addr = tick ? geo_mast_cur[ADDR_W-1:0] : read_beam_index[ADDR_W-1:0];

  // Keep the entries of this tick
  reg                            cur_valid_reg;
  reg signed [       DATA_W-1:0] cur_x_reg;
  reg        [DATA_W*N_BEAM-1:0] beam_x_reg;
  reg        [ OFF_W*N_BEAM-1:0] beam_y_reg;
  reg        [ OFF_W*N_BEAM-1:0] beam_h_reg;
  reg        [ CAR_W*N_BEAM-1:0] beam_car_reg;
  reg        [     2*N_BEAM-1:0] beam_slot_reg;
  reg        [       N_BEAM-1:0] beam_ok_reg;
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [       READ_W-1:0] data_beam = read_data_step_reg - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                           data_read = tick_read_reg[data_beam[BEAM_IDX_W-1:0]];

  always @(posedge clk) begin
    if (read_data_reg) begin
      if (read_data_step_reg == {READ_W{1'b0}}) begin
        cur_valid_reg <= ram_rdata[VALID_BIT];
        cur_x_reg     <= ram_rdata[X_LSB+:DATA_W];
      end else begin
        for (b = 0; b < N_BEAM; b = b + 1) begin
          if (data_beam[1:0] == b[1:0]) begin
            beam_x_reg[b*DATA_W+:DATA_W] <= data_read ? ram_rdata[X_LSB+:DATA_W] : {DATA_W{1'b0}};
            beam_y_reg[b*OFF_W+:OFF_W]   <= data_read ? ram_rdata[Y_LSB+:OFF_W] : {OFF_W{1'b0}};
            beam_h_reg[b*OFF_W+:OFF_W]   <= data_read ? ram_rdata[H_LSB+:OFF_W] : {OFF_W{1'b0}};
            beam_car_reg[b*CAR_W+:CAR_W] <= data_read ? ram_rdata[CAR_LSB+:CAR_W] : {CAR_W{1'b0}};
            beam_slot_reg[2*b+:2]        <= data_read ? ram_rdata[SLOT_LSB+:2] : 2'd0;
            beam_ok_reg[b]               <= data_read && ram_rdata[VALID_BIT];
          end
        end
      end
    end
  end

  // Share one reciprocal: the reference ratio and the rate first, then the
  // beams' ranges much later in the same tick
  reg                recip_rate_reg;
  wire               beam_recip_valid;
  wire [RECIP_W-1:0] beam_recip_value;
  wire               recip_in_valid = (tick && predict) || recip_rate_reg || beam_recip_valid;
  wire [RECIP_W-1:0] recip_in_value;
  wire               recip_out_valid;
  wire [  RECIP_W:0] recip_out_value;
  reg  [        1:0] recip_count_reg;
  reg  [  INV_W-1:0] inv_ref_reg;
  reg  [  INV_W-1:0] inv_rate_reg;
  reg                inv_ref_valid_reg;
  reg                inv_rate_valid_reg;

  assign recip_in_value = tick ? ref_norm_reg : recip_rate_reg ? tick_rate_norm_reg : beam_recip_value;

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      recip_rate_reg <= 1'b0;
    end else begin
      recip_rate_reg <= tick && predict;
    end
  end

  lsbf_recip #(
      .W(RECIP_W)
  ) u_recip (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .in_valid (recip_in_valid),
      .in_value (recip_in_value),
      .out_valid(recip_out_valid),
      .out_value(recip_out_value)
  );

  always @(posedge clk) begin
    if (!unit_rst_n || tick) begin
      recip_count_reg    <= 2'd0;
      inv_ref_valid_reg  <= 1'b0;
      inv_rate_valid_reg <= 1'b0;
    end else begin
      if (recip_out_valid && recip_count_reg != 2'd2) recip_count_reg <= recip_count_reg + 1'b1;
      inv_ref_valid_reg  <= recip_out_valid && recip_count_reg == 2'd0;
      inv_rate_valid_reg <= recip_out_valid && recip_count_reg == 2'd1;
    end
  end

  always @(posedge clk) begin
    if (recip_out_valid && recip_count_reg == 2'd0) inv_ref_reg <= recip_out_value;
    if (recip_out_valid && recip_count_reg == 2'd1) inv_rate_reg <= recip_out_value;
  end

  // Scale factors shared by the beams
  reg  [DATA_W:0] doppler_gain_reg;
  reg  [OP_W-1:0] samples_per_m_reg;

  // Share one multiplier, as the two requests come a reciprocal latency apart
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     1:0] scale_valid;
  wire            scale_tag;
  wire [    67:0] scale_product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    33:0] rate_wide = {2'b00, tick_sample_rate_reg};
  wire [    33:0] light_wide = {1'b0, INV_LIGHT_Q60};
  wire [    33:0] inv_ref_wide = {{(34 - INV_W) {1'b0}}, inv_ref_reg};

  lsbf_geo_mul_share #(
      .N_OP (2),
      .TAG_W(1)
  ) u_mul_scale (
      .clk        (clk),
      .rst_n      (unit_rst_n),
      .req_valid  ({inv_ref_valid_reg, recip_rate_reg}),
      .req_tag    (2'd0),
      .req_a      ({inv_ref_wide, rate_wide}),
      .req_b      ({light_wide, light_wide}),
      .out_valid  (scale_valid),
      .out_tag    (scale_tag),
      .out_product(scale_product)
  );

  always @(posedge clk) begin
    if (scale_valid[1]) doppler_gain_reg <= scale_product[24+:DATA_W+1];
    if (scale_valid[0]) samples_per_m_reg <= scale_product[31+:OP_W];
  end

  // Extrapolate the train
  wire              extrap_done;
  wire [ POS_W-1:0] pos_ext;
  wire [DATA_W-1:0] vel_floor;
  wire [  OP_W-1:0] vel_square;
  wire [DATA_W-1:0] pred_pos;
  wire [DATA_W-1:0] pred_vel;

  lsbf_geo_extrap u_extrap (
      .clk       (clk),
      .rst_n     (unit_rst_n),
      .start     (inv_rate_valid_reg),
      .age       (tick_age_reg),
      .rec_pos   (tick_pos_reg),
      .rec_vel   (tick_vel_reg),
      .rec_acc   (tick_acc_reg),
      .inv_rate  (inv_rate_reg),
      .rate_msb  (tick_rate_msb_reg),
      .done      (extrap_done),
      .pos_ext   (pos_ext),
      .vel_floor (vel_floor),
      .vel_square(vel_square),
      .pred_pos  (pred_pos),
      .pred_vel  (pred_vel)
  );

  // Decide the step of the mast index once the position is known
  wire signed [POS_W-1:0] cur_x_ext = {
    {(POS_W - DATA_W - 14) {cur_x_reg[DATA_W-1]}}, cur_x_reg, 14'd0
  };
  reg step_ok_reg;
  reg load_seen_reg;

  always @(posedge clk) begin
    if (extrap_done) begin
      step_ok_reg <= cur_valid_reg && tick_cur_reg != LAST_INDEX &&
          {1'b0, tick_cur_reg} < N_MAST[IDX_W:0] && $signed(pos_ext) >= cur_x_ext;
    end
  end

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      load_seen_reg <= 1'b0;
    end else if (tick) begin
      load_seen_reg <= mast_load;
    end else if (mast_load) begin
      load_seen_reg <= 1'b1;
    end
  end

  // Predict every beam
  wire                               issue_valid;
  wire [       `LSBF_GEO_BEAM_W-1:0] issue_tag;
  wire [               7*N_BEAM-1:0] beam_exp;
  wire [               2*N_BEAM-1:0] beam_jj;
  wire [`LSBF_GEO_MANT_W*N_BEAM-1:0] beam_dxn;
  wire [`LSBF_GEO_MANT_W*N_BEAM-1:0] beam_yn;
  wire                               beam_done;
  wire [           DIR_W*N_BEAM-1:0] res_u;
  wire [           DIR_W*N_BEAM-1:0] res_v;
  wire [         RANGE_W*N_BEAM-1:0] res_range;
  wire [         RANGE_W*N_BEAM-1:0] res_delay;
  wire [          DATA_W*N_BEAM-1:0] res_doppler;
  wire [          DATA_W*N_BEAM-1:0] res_rate;

  lsbf_geo_range #(
      .N_BEAM(N_BEAM)
  ) u_range (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .start          (extrap_done),
      .pos_ext        (pos_ext),
      .mast_x         (beam_x_reg),
      .mast_y         (beam_y_reg),
      .mast_h         (beam_h_reg),
      .samples_per_m  (samples_per_m_reg),
      .issue_valid    (issue_valid),
      .issue_tag      (issue_tag),
      .recip_req_valid(beam_recip_valid),
      .recip_req_value(beam_recip_value),
      .beam_exp       (beam_exp),
      .beam_jj        (beam_jj),
      .beam_dxn       (beam_dxn),
      .beam_yn        (beam_yn),
      .res_range      (res_range),
      .res_delay      (res_delay)
  );

  lsbf_geo_beam #(
      .N_BEAM(N_BEAM)
  ) u_beam (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .start          (extrap_done),
      .issue_valid    (issue_valid),
      .issue_tag      (issue_tag),
      .vel_floor      (vel_floor),
      .vel_square     (vel_square),
      .rec_acc        (tick_acc_reg),
      .mast_carrier   (beam_car_reg),
      .doppler_gain   (doppler_gain_reg),
      .inv_rate       (inv_rate_reg),
      .rate_msb       (tick_rate_msb_reg),
      .ref_zeros      (tick_ref_zeros_reg),
      .beam_exp       (beam_exp),
      .beam_jj        (beam_jj),
      .beam_dxn       (beam_dxn),
      .beam_yn        (beam_yn),
      .recip_rsp_valid(recip_out_valid && recip_count_reg == 2'd2),
      .recip_rsp_value(recip_out_value),
      .done           (beam_done),
      .res_u          (res_u),
      .res_v          (res_v),
      .res_doppler    (res_doppler),
      .res_rate       (res_rate)
  );

  // Publish every result at once
  reg                       geo_valid_reg;
  reg  [        N_BEAM-1:0] geo_beam_ok_reg;
  reg  [  DIR_W*N_BEAM-1:0] geo_u_reg;
  reg  [  DIR_W*N_BEAM-1:0] geo_v_reg;
  reg  [  CAR_W*N_BEAM-1:0] geo_carrier_reg;
  reg  [      2*N_BEAM-1:0] geo_slot_reg;
  reg  [RANGE_W*N_BEAM-1:0] geo_range_reg;
  reg  [RANGE_W*N_BEAM-1:0] geo_delay_reg;
  reg  [ DATA_W*N_BEAM-1:0] geo_doppler_reg;
  reg  [ DATA_W*N_BEAM-1:0] geo_rate_reg;
  reg  [        DATA_W-1:0] geo_pos_reg;
  reg  [        DATA_W-1:0] geo_vel_reg;
  reg  [          TS_W-1:0] geo_ts_reg;
  reg  [         IDX_W-1:0] mast_cur_reg;
  wire                      commit = beam_done && run_reg;

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      geo_valid_reg <= 1'b0;
    end else begin
      geo_valid_reg <= commit;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      geo_beam_ok_reg <= {N_BEAM{1'b0}};
      geo_u_reg       <= {DIR_W * N_BEAM{1'b0}};
      geo_v_reg       <= {DIR_W * N_BEAM{1'b0}};
      geo_carrier_reg <= {CAR_W * N_BEAM{1'b0}};
      geo_slot_reg    <= {2 * N_BEAM{1'b0}};
      geo_range_reg   <= {RANGE_W * N_BEAM{1'b0}};
      geo_delay_reg   <= {RANGE_W * N_BEAM{1'b0}};
      geo_doppler_reg <= {DATA_W * N_BEAM{1'b0}};
      geo_rate_reg    <= {DATA_W * N_BEAM{1'b0}};
      geo_pos_reg     <= {DATA_W{1'b0}};
      geo_vel_reg     <= {DATA_W{1'b0}};
      geo_ts_reg      <= {TS_W{1'b0}};
    end else if (commit && !ctl_rst) begin
      geo_beam_ok_reg <= beam_ok_reg;
      geo_pos_reg     <= pred_pos;
      geo_vel_reg     <= pred_vel;
      geo_ts_reg      <= tick_ts_reg;
      for (b = 0; b < N_BEAM; b = b + 1) begin
        if (beam_ok_reg[b]) begin
          geo_u_reg[b*DIR_W+:DIR_W]         <= res_u[b*DIR_W+:DIR_W];
          geo_v_reg[b*DIR_W+:DIR_W]         <= res_v[b*DIR_W+:DIR_W];
          geo_carrier_reg[b*CAR_W+:CAR_W]   <= beam_car_reg[b*CAR_W+:CAR_W];
          geo_slot_reg[2*b+:2]              <= beam_slot_reg[2*b+:2];
          geo_range_reg[b*RANGE_W+:RANGE_W] <= res_range[b*RANGE_W+:RANGE_W];
          geo_delay_reg[b*RANGE_W+:RANGE_W] <= res_delay[b*RANGE_W+:RANGE_W];
          geo_doppler_reg[b*DATA_W+:DATA_W] <= res_doppler[b*DATA_W+:DATA_W];
          geo_rate_reg[b*DATA_W+:DATA_W]    <= res_rate[b*DATA_W+:DATA_W];
        end
      end
    end
  end

  // Step or load the mast index
  always @(posedge clk) begin
    if (!rst_n) begin
      mast_cur_reg <= {IDX_W{1'b0}};
    end else if (ctl_rst) begin
      mast_cur_reg <= cfg_mast_start;
    end else if (mast_load) begin
      mast_cur_reg <= mast_load_index;
    end else if (commit && step_ok_reg && !load_seen_reg) begin
      mast_cur_reg <= mast_cur_reg + 1'b1;
    end
  end

  // Serve the mast table window, waiting while the predictor reads
  localparam WIN_IDLE = 3'd0;
  localparam WIN_DATA = 3'd1;
  localparam WIN_WRITE = 3'd2;
  localparam WIN_ACK = 3'd3;
  localparam WIN_ERR = 3'd4;

  reg [2:0] win_state_reg;
  reg [ENTRY_W-1:0] win_entry_reg;
  reg [ADDR_W-1:0] win_index_reg;
  reg [1:0] win_word_reg;
  wire [7:0] win_entry = win_addr[`LSBF_ADDR_MAST_ENTRY];
  wire [1:0] win_word = win_addr[`LSBF_ADDR_MAST_WORD];
  wire win_in_range = {1'b0, win_entry} < N_MAST[8:0];
  reg win_ack_reg;
  reg win_err_reg;
  reg [DATA_W-1:0] win_rdata_reg;
  wire win_idle = win_state_reg == WIN_IDLE && !win_ack_reg;
  wire win_read_en = win_idle && win_req && win_in_range && !pred_en;
  wire win_write_en = win_state_reg == WIN_WRITE && !pred_en;
  wire [ENTRY_W-1:0] word_mask = {{(ENTRY_W - DATA_W) {1'b0}}, win_wmask} << (win_word_reg * DATA_W);
  wire [ENTRY_W-1:0] word_data = {{(ENTRY_W - DATA_W) {1'b0}}, win_wdata} << (win_word_reg * DATA_W);
  wire [ENTRY_W-1:0] merge_mask = word_mask & FIELD_MASK;
  wire [ENTRY_W-1:0] entry_view = win_entry_reg & FIELD_MASK;

  always @(posedge clk) begin
    if (!rst_n) begin
      win_state_reg <= WIN_IDLE;
    end else begin
      case (win_state_reg)
        WIN_IDLE: begin
          if (win_idle && win_req && !win_in_range) win_state_reg <= WIN_ERR;
          else if (win_read_en) win_state_reg <= WIN_DATA;
        end
        WIN_DATA: win_state_reg <= win_we ? WIN_WRITE : WIN_ACK;
        WIN_WRITE: begin
          if (win_write_en) win_state_reg <= WIN_IDLE;
        end
        default:  win_state_reg <= WIN_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (win_read_en) begin
      win_index_reg <= win_entry[ADDR_W-1:0];
      win_word_reg  <= win_word;
    end
    if (win_state_reg == WIN_DATA) begin
      if (win_we) win_entry_reg <= (ram_rdata & ~merge_mask) | (word_data & merge_mask);
      else win_entry_reg <= ram_rdata;
    end
  end

  // Answer from registers a cycle after the access
  // The request is still held in the cycle of the answer, so a new access
  // waits for the answer to clear.
  always @(posedge clk) begin
    if (!rst_n) begin
      win_ack_reg   <= 1'b0;
      win_err_reg   <= 1'b0;
      win_rdata_reg <= {DATA_W{1'b0}};
    end else begin
      win_ack_reg <= win_state_reg == WIN_ACK || win_state_reg == WIN_ERR || win_write_en;
      win_err_reg <= win_state_reg == WIN_ERR;
      win_rdata_reg <= win_state_reg == WIN_ACK ? entry_view[win_word_reg*DATA_W+:DATA_W] : {DATA_W{1'b0}};
    end
  end

  assign win_ack   = win_ack_reg;
  assign win_err   = win_err_reg;
  assign win_rdata = win_rdata_reg;

  // Mast table
  lsbf_ram_sp #(
      .DEPTH(N_MAST),
      .WIDTH(ENTRY_W)
  ) u_table (
      .clk  (clk),
      .en   (pred_en || win_read_en || win_write_en),
      .we   (!pred_en && win_write_en),
      .addr (pred_en ? pred_addr : win_read_en ? win_entry[ADDR_W-1:0] : win_index_reg),
      .wdata(win_entry_reg),
      .rdata(ram_rdata)
  );

  assign geo_valid    = geo_valid_reg;
  assign geo_beam_ok  = geo_beam_ok_reg;
  assign geo_u        = geo_u_reg;
  assign geo_v        = geo_v_reg;
  assign geo_carrier  = geo_carrier_reg;
  assign geo_slot     = geo_slot_reg;
  assign geo_range    = geo_range_reg;
  assign geo_delay    = geo_delay_reg;
  assign geo_doppler  = geo_doppler_reg;
  assign geo_rate     = geo_rate_reg;
  assign geo_pos      = geo_pos_reg;
  assign geo_vel      = geo_vel_reg;
  assign geo_ts       = geo_ts_reg;
  assign geo_mast_cur = mast_cur_reg;
  assign geo_held     = rec_held;

endmodule
