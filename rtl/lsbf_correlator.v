// Training correlator

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_correlator #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4,
    parameter N_TAP  = 3
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                ctl_rst,
    input  wire                                treq_valid,
    output wire                                treq_ready,
    input  wire [                         1:0] treq_beam,
    input  wire [              `LSBF_TS_W-1:0] treq_start,
    input  wire [      `LSBF_TRAIN_SLOT_W-1:0] treq_slot,
    input  wire                                treq_lag_set,
    input  wire [             `LSBF_LAG_W-1:0] treq_lag,
    input  wire                                lag_wr_en,
    input  wire [                         1:0] lag_wr_beam,
    input  wire [                         4:0] lag_wr_elem,
    input  wire [                         2:0] lag_wr_tap,
    input  wire [            `LSBF_LTAP_W-1:0] lag_wr_data,
    input  wire [`LSBF_TRAIN_LEN_W*N_BEAM-1:0] cfg_train_len,
    input  wire [   `LSBF_STRIDE_W*N_BEAM-1:0] cfg_train_stride,
    input  wire [      `LSBF_LAG_W*N_BEAM-1:0] cfg_train_lag,
    input  wire [                  N_BEAM-1:0] cfg_train_lag_set,
    input  wire [         `LSBF_SPACING_W-1:0] cfg_train_spacing,
    input  wire [         `LSBF_PEAK_TH_W-1:0] cfg_peak_thresh,
    input  wire [                  N_BEAM-1:0] apply_swap,
    input  wire [   `LSBF_SHADOW_W*N_BEAM-1:0] shadow_state,
    input  wire [                  N_ELEM-1:0] x_valid,
    input  wire [     `LSBF_CPLX_W*N_ELEM-1:0] x_data,
    input  wire [              `LSBF_TS_W-1:0] x_ts,
    input  wire                                load_pending,
    input  wire                                load_soon,
    input  wire                                load_done,
    input  wire [                  N_BEAM-1:0] apply_hit,
    // The beam tap's tag is only compared by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              `LSBF_TS_W-1:0] r_ts,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                r_valid,
    input  wire [     `LSBF_CPLX_W*N_BEAM-1:0] r_data,
    input  wire [    `LSBF_PHASE_W*N_BEAM-1:0] nco_phase,
    input  wire                                trn_win_req,
    input  wire                                trn_win_we,
    // The window decodes only its own offset bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            `LSBF_ADDR_W-1:0] trn_win_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            `LSBF_DATA_W-1:0] trn_win_wdata,
    input  wire [            `LSBF_DATA_W-1:0] trn_win_wmask,
    output wire                                trn_win_ack,
    output wire [            `LSBF_DATA_W-1:0] trn_win_rdata,
    output wire                                trn_win_err,
    input  wire                                snp_win_req,
    input  wire                                snp_win_we,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            `LSBF_ADDR_W-1:0] snp_win_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    // Write data is refused in this window
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            `LSBF_DATA_W-1:0] snp_win_wdata,
    input  wire [            `LSBF_DATA_W-1:0] snp_win_wmask,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                snp_win_ack,
    output wire [            `LSBF_DATA_W-1:0] snp_win_rdata,
    output wire                                snp_win_err,
    input  wire                                snap_rd_en,
    input  wire [                         1:0] snap_rd_beam,
    input  wire [        `LSBF_SNAP_IDX_W-1:0] snap_rd_row,
    output wire [     `LSBF_CPLX_W*N_ELEM-1:0] snap_rd_data,
    output wire                                res_valid,
    output wire [                         1:0] res_beam,
    output wire                                meas_valid,
    output wire [                         1:0] meas_beam,
    input  wire                                gen_h_rd_en,
    input  wire [                         1:0] gen_h_rd_beam,
    input  wire [                         4:0] gen_h_rd_elem,
    output wire [       `LSBF_MANT_CPLX_W-1:0] gen_h_rd_data,
    input  wire                                reg_h_rd_en,
    input  wire [                         1:0] reg_h_rd_beam,
    input  wire [                         4:0] reg_h_rd_elem,
    output wire [       `LSBF_MANT_CPLX_W-1:0] reg_h_rd_data,
    input  wire                                sol_h_rd_en,
    input  wire [                         1:0] sol_h_rd_beam,
    input  wire [                         4:0] sol_h_rd_elem,
    output wire [       `LSBF_MANT_CPLX_W-1:0] sol_h_rd_data,
    output wire [      `LSBF_EXP_W*N_BEAM-1:0] h_exp,
    output wire [     `LSBF_EREF_W*N_BEAM-1:0] e_ref,
    output wire [    `LSBF_SNAPE_W*N_BEAM-1:0] snap_energy,
    output wire [    `LSBF_PHASE_W*N_BEAM-1:0] theta_ref,
    output wire [      `LSBF_PHI_W*N_BEAM-1:0] phi_meas1,
    output wire [      `LSBF_PHI_W*N_BEAM-1:0] phi_meas2,
    output wire [     `LSBF_FREQ_W*N_BEAM-1:0] resid_freq,
    output wire [      `LSBF_LAG_W*N_BEAM-1:0] peak_lag,
    output wire [      `LSBF_LAG_W*N_BEAM-1:0] track_lag,
    output wire [                  N_BEAM-1:0] peak_detect,
    output wire [                  N_BEAM-1:0] train_busy,
    output wire [                  N_BEAM-1:0] iv_known,
    output wire [       `LSBF_TS_W*N_BEAM-1:0] iv_before,
    output wire [       `LSBF_TS_W*N_BEAM-1:0] iv_last,
    output wire [       `LSBF_TS_W*N_BEAM-1:0] iv_after,
    output wire                                ev_train_skip,
    output wire                                ev_slot_conflict
);

  localparam CPLX_W = `LSBF_CPLX_W;
  localparam DATA_W = `LSBF_DATA_W;
  localparam TAP_W = `LSBF_LTAP_W;
  localparam LEN_W = `LSBF_TRAIN_LEN_W;
  localparam STRIDE_W = `LSBF_STRIDE_W;
  localparam LAG_W = `LSBF_LAG_W;
  localparam SLOT_W = `LSBF_TRAIN_SLOT_W;
  localparam N_SLOT = `LSBF_N_SLOT;
  localparam SLOT_LEN = `LSBF_SLOT_LEN;
  localparam ADDR_W = `LSBF_SLOT_ADDR_W;
  localparam N_SNAP = `LSBF_N_SNAP;
  localparam IDX_W = `LSBF_SNAP_IDX_W;
  localparam SHADOW_W = `LSBF_SHADOW_W;
  localparam PHASE_W = `LSBF_PHASE_W;
  localparam PHI_W = `LSBF_PHI_W;
  localparam FREQ_W = `LSBF_FREQ_W;
  localparam EXP_W = `LSBF_EXP_W;
  localparam MANT_CPLX_W = `LSBF_MANT_CPLX_W;
  localparam EREF_W = `LSBF_EREF_W;
  localparam SNAPE_W = `LSBF_SNAPE_W;
  localparam RECIP_W = `LSBF_RECIP_W;
  localparam LINE = N_TAP + `LSBF_SNAP_GROUPS - 1;
  localparam ROW_W = CPLX_W * N_ELEM;
  localparam BEAM_TAPS_W = TAP_W * N_ELEM * N_TAP;
  localparam FIFO_DEPTH = 4;

  genvar b;
  genvar e;
  genvar s;
  integer i;

  // Register the element line and the beam samples, zero when invalid
  reg [CPLX_W*N_ELEM*LINE-1:0] x_line_reg;
  reg [CPLX_W*N_BEAM-1:0] r_reg;

  generate
    for (e = 0; e < N_ELEM; e = e + 1) begin : g_line
      always @(posedge clk) begin
        x_line_reg[e*LINE*CPLX_W+:CPLX_W] <= x_valid[e] ? x_data[e*CPLX_W+:CPLX_W] : {CPLX_W{1'b0}};
        x_line_reg[(e*LINE+1)*CPLX_W+:(LINE-1)*CPLX_W] <=
            x_line_reg[e*LINE*CPLX_W+:(LINE-1)*CPLX_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    r_reg <= r_valid ? r_data : {(CPLX_W * N_BEAM) {1'b0}};
  end

  // Hold the late test while a timestamp load is pending
  // The tags at the element tap change 7 cycles after the load, and a backward
  // load would otherwise make every armed window look passed.
  localparam HOLD_LEN = `LSBF_POS_COMB_IN + 1;
  reg [HOLD_LEN-1:0] hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= {HOLD_LEN{1'b0}};
    end else begin
      hold_reg <= {hold_reg[HOLD_LEN-2:0], load_pending};
    end
  end

  wire tag_hold = load_pending || |hold_reg;

  // Judge a window request
  wire [N_BEAM-1:0] lane_open;
  wire [N_BEAM-1:0] lane_holds;
  wire [N_BEAM-1:0] lane_skip;
  wire [N_BEAM-1:0] lane_dropped;
  reg [SLOT_W*N_BEAM-1:0] lane_slot_reg;
  reg [N_BEAM-1:0] busy_reg;
  reg [N_BEAM-1:0] resolved_reg;
  reg [N_BEAM-1:0] holder;
  wire request = treq_valid && !ctl_rst;
  wire [2:0] beam_index = {1'b0, treq_beam};
  wire [N_BEAM+3:0] open_wide = {4'd0, lane_open};
  wire [N_BEAM+3:0] busy_wide = {4'd0, busy_reg};
  wire beam_known = {30'd0, treq_beam} < N_BEAM;
  wire beam_taken = beam_known && (open_wide[beam_index] || busy_wide[beam_index]);
  wire slot_taken = |holder;
  wire judge_skip = request && (!beam_known || beam_taken);
  wire judge_conflict = request && !judge_skip && slot_taken;
  wire judge_open = request && !judge_skip && !slot_taken;
  wire [N_BEAM-1:0] lane_start = judge_open ? ({{(N_BEAM - 1) {1'b0}}, 1'b1} << treq_beam) : {N_BEAM{1'b0}};

  always @(*) begin
    for (i = 0; i < N_BEAM; i = i + 1) begin
      holder[i] = lane_holds[i] && lane_slot_reg[i*SLOT_W+:SLOT_W] == treq_slot &&
          i != {30'd0, treq_beam};
    end
  end

  assign treq_ready = !ctl_rst;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_slot_reg <= {(SLOT_W * N_BEAM) {1'b0}};
    end else begin
      for (i = 0; i < N_BEAM; i = i + 1) begin
        if (lane_start[i]) lane_slot_reg[i*SLOT_W+:SLOT_W] <= treq_slot;
      end
    end
  end

  // Discard a window that a swap or an NCO load changed inside its interval
  // The sequencer flags each such apply. A discarded lane still runs to its
  // end, and only its reports are held back here.
  reg  [N_BEAM-1:0] discarded_reg;
  wire [N_BEAM-1:0] discard_now = apply_hit & lane_open & ~discarded_reg;

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      discarded_reg <= {N_BEAM{1'b0}};
    end else begin
      discarded_reg <= (discarded_reg | discard_now) & ~lane_start;
    end
  end

  // Keep each beam busy until its result is used
  reg [SHADOW_W*N_BEAM-1:0] shadow_last_reg;
  reg res_valid_reg;
  reg [1:0] res_beam_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_last_reg <= {(SHADOW_W * N_BEAM) {1'b0}};
    end else begin
      shadow_last_reg <= shadow_state;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      busy_reg     <= {N_BEAM{1'b0}};
      resolved_reg <= {N_BEAM{1'b0}};
    end else begin
      for (i = 0; i < N_BEAM; i = i + 1) begin
        if (lane_start[i]) begin
          busy_reg[i]     <= 1'b1;
          resolved_reg[i] <= 1'b0;
        end else if (lane_dropped[i]) begin
          busy_reg[i] <= 1'b0;
        end else if (discard_now[i] && !resolved_reg[i] &&
                     !(res_valid_reg && {30'd0, res_beam_reg} == i)) begin
          busy_reg[i] <= 1'b0;
        end else if (resolved_reg[i] && (apply_swap[i] ||
            (shadow_last_reg[i*SHADOW_W+:SHADOW_W] == `LSBF_SHADOW_READY &&
             shadow_state[i*SHADOW_W+:SHADOW_W] == `LSBF_SHADOW_FREE))) begin
          busy_reg[i]     <= 1'b0;
          resolved_reg[i] <= 1'b0;
        end else if (res_valid_reg && {30'd0, res_beam_reg} == i) begin
          resolved_reg[i] <= busy_reg[i];
        end
      end
    end
  end

  assign train_busy = busy_reg;

  // Report skips and conflicts
  reg skip_reg;
  reg conflict_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      skip_reg     <= 1'b0;
      conflict_reg <= 1'b0;
    end else begin
      skip_reg     <= judge_skip || |lane_skip || |discard_now;
      conflict_reg <= judge_conflict;
    end
  end

  assign ev_train_skip    = skip_reg;
  assign ev_slot_conflict = conflict_reg;

  // Work out each window's measurement interval from its take
  // The interval runs from T0 to T0 + SP + L + N_LAG - 2, the last tag of the
  // second sequence's beam correlation. The spacing, the span and the 64-bit
  // sums take a stage each, the sums in halves.
  localparam TS_W = `LSBF_TS_W;
  localparam HALF = TS_W / 2;
  localparam SPAN_W = `LSBF_SPACING_W + 2;
  localparam [SPAN_W-1:0] LAST_ADD = `LSBF_N_LAG - 2;
  localparam [SPAN_W-1:0] AFTER_ADD = `LSBF_N_LAG - 1;
  localparam [`LSBF_SPACING_W-1:0] SPACING_MARGIN = 64;

  reg [LEN_W-1:0] take_len;
  reg [3:0] iv_valid_reg;
  reg [N_BEAM-1:0] iv_beam1_reg;
  reg [N_BEAM-1:0] iv_beam2_reg;
  reg [N_BEAM-1:0] iv_beam3_reg;
  reg [N_BEAM-1:0] iv_beam4_reg;
  reg [TS_W-1:0] iv_t0_1_reg;
  reg [TS_W-1:0] iv_t0_2_reg;
  reg [TS_W-1:0] iv_t0_3_reg;
  reg [LEN_W-1:0] iv_len1_reg;
  reg [LEN_W-1:0] iv_len2_reg;
  reg [`LSBF_SPACING_W-1:0] iv_spacing1_reg;
  reg [`LSBF_SPACING_W-1:0] iv_spacing2_reg;
  reg [SPAN_W-1:0] iv_span_last_reg;
  reg [SPAN_W-1:0] iv_span_after_reg;
  reg [HALF:0] iv_last_low_reg;
  reg [HALF:0] iv_after_low_reg;
  reg [HALF:0] iv_before_low_reg;
  reg [HALF-1:0] iv_t0_high_reg;
  reg [SPAN_W-HALF-1:0] iv_last_high_add_reg;
  reg [SPAN_W-HALF-1:0] iv_after_high_add_reg;
  reg [N_BEAM-1:0] iv_known_reg;
  reg [TS_W*N_BEAM-1:0] iv_before_reg;
  reg [TS_W*N_BEAM-1:0] iv_last_reg;
  reg [TS_W*N_BEAM-1:0] iv_after_reg;

  always @(*) begin
    take_len = {LEN_W{1'b0}};
    for (i = 0; i < N_BEAM; i = i + 1) begin
      take_len = take_len | ({LEN_W{lane_start[i]}} & cfg_train_len[i*LEN_W+:LEN_W]);
    end
  end

  wire [`LSBF_SPACING_W-1:0] iv_floor = {{(`LSBF_SPACING_W - LEN_W) {1'b0}}, iv_len1_reg} +
      SPACING_MARGIN;
  wire [SPAN_W-1:0] iv_span_base = {2'b00, iv_spacing2_reg} +
      {{(SPAN_W - LEN_W) {1'b0}}, iv_len2_reg};
  wire [HALF-1:0] iv_last_high = iv_t0_high_reg +
      {{(TS_W - SPAN_W) {1'b0}}, iv_last_high_add_reg} +
      {{(HALF - 1) {1'b0}}, iv_last_low_reg[HALF]};
  wire [HALF-1:0] iv_after_high = iv_t0_high_reg +
      {{(TS_W - SPAN_W) {1'b0}}, iv_after_high_add_reg} +
      {{(HALF - 1) {1'b0}}, iv_after_low_reg[HALF]};
  wire [HALF-1:0] iv_before_high = iv_t0_high_reg - {{(HALF - 1) {1'b0}}, iv_before_low_reg[HALF]};

  // Forget every interval in flight or known when a timestamp load lands
  // Its tags have moved, and only a window taken in the load cycle or later
  // is placed again.
  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      iv_valid_reg <= 4'b0000;
    end else begin
      iv_valid_reg <= {iv_valid_reg[2:0] & {3{!load_done}}, |lane_start};
    end
  end

  always @(posedge clk) begin
    iv_beam1_reg          <= lane_start;
    iv_t0_1_reg           <= treq_start;
    iv_len1_reg           <= take_len;
    iv_spacing1_reg       <= cfg_train_spacing;

    iv_beam2_reg          <= iv_beam1_reg;
    iv_t0_2_reg           <= iv_t0_1_reg;
    iv_len2_reg           <= iv_len1_reg;
    iv_spacing2_reg       <= iv_spacing1_reg < iv_floor ? iv_floor : iv_spacing1_reg;

    iv_beam3_reg          <= iv_beam2_reg;
    iv_t0_3_reg           <= iv_t0_2_reg;
    iv_span_last_reg      <= iv_span_base + LAST_ADD;
    iv_span_after_reg     <= iv_span_base + AFTER_ADD;

    iv_beam4_reg          <= iv_beam3_reg;
    iv_last_low_reg       <= {1'b0, iv_t0_3_reg[HALF-1:0]} + {1'b0, iv_span_last_reg[HALF-1:0]};
    iv_after_low_reg      <= {1'b0, iv_t0_3_reg[HALF-1:0]} + {1'b0, iv_span_after_reg[HALF-1:0]};
    iv_before_low_reg     <= {1'b0, iv_t0_3_reg[HALF-1:0]} - 1'b1;
    iv_t0_high_reg        <= iv_t0_3_reg[TS_W-1:HALF];
    iv_last_high_add_reg  <= iv_span_last_reg[SPAN_W-1:HALF];
    iv_after_high_add_reg <= iv_span_after_reg[SPAN_W-1:HALF];
  end

  wire iv_write = iv_valid_reg[3] && !load_done;

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      iv_known_reg <= {N_BEAM{1'b0}};
    end else if (load_soon) begin
      iv_known_reg <= {N_BEAM{1'b0}};
    end else begin
      for (i = 0; i < N_BEAM; i = i + 1) begin
        if (iv_write && iv_beam4_reg[i]) begin
          iv_known_reg[i] <= lane_open[i];
        end else begin
          iv_known_reg[i] <= iv_known_reg[i] && lane_open[i];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < N_BEAM; i = i + 1) begin
      if (iv_write && iv_beam4_reg[i]) begin
        iv_before_reg[i*TS_W+:TS_W] <= {iv_before_high, iv_before_low_reg[HALF-1:0]};
        iv_last_reg[i*TS_W+:TS_W]   <= {iv_last_high, iv_last_low_reg[HALF-1:0]};
        iv_after_reg[i*TS_W+:TS_W]  <= {iv_after_high, iv_after_low_reg[HALF-1:0]};
      end
    end
  end

  assign iv_known  = iv_known_reg;
  assign iv_before = iv_before_reg;
  assign iv_last   = iv_last_reg;
  assign iv_after  = iv_after_reg;

  // Share one reciprocal among the lanes
  // Lanes ask three cycles after their window opens, and windows open one a
  // cycle, so no two requests meet. A small queue returns each result to its
  // lane.
  wire [N_BEAM-1:0] recip_req;
  wire [RECIP_W*N_BEAM-1:0] recip_values;
  reg [RECIP_W-1:0] recip_in;
  reg [1:0] recip_beam;
  wire recip_out_valid;
  wire [RECIP_W:0] recip_out;
  reg [1:0] fifo_reg[0:FIFO_DEPTH-1];
  reg [1:0] fifo_wr_reg;
  reg [1:0] fifo_rd_reg;
  wire [N_BEAM-1:0] recip_ack;

  always @(*) begin
    recip_in   = {RECIP_W{1'b0}};
    recip_beam = 2'd0;
    for (i = 0; i < N_BEAM; i = i + 1) begin
      if (recip_req[i]) begin
        recip_in   = recip_values[i*RECIP_W+:RECIP_W];
        recip_beam = i[1:0];
      end
    end
  end

  lsbf_recip #(
      .W(RECIP_W)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n && !ctl_rst),
      .in_valid (|recip_req),
      .in_value (recip_in),
      .out_valid(recip_out_valid),
      .out_value(recip_out)
  );

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      fifo_wr_reg <= 2'd0;
      fifo_rd_reg <= 2'd0;
    end else begin
      if (|recip_req) fifo_wr_reg <= fifo_wr_reg + 1'b1;
      if (recip_out_valid) fifo_rd_reg <= fifo_rd_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (|recip_req) fifo_reg[fifo_wr_reg] <= recip_beam;
  end

  generate
    for (b = 0; b < N_BEAM; b = b + 1) begin : g_ack
      assign recip_ack[b] = recip_out_valid && fifo_reg[fifo_rd_reg] == b;
    end
  endgenerate

  // Serve the training slots, lanes first
  localparam TRN_IDLE = 3'd0;
  localparam TRN_READ = 3'd1;
  localparam TRN_FETCH = 3'd2;
  localparam TRN_MERGE = 3'd3;
  localparam TRN_WRITE = 3'd4;
  localparam TRN_ACK = 3'd5;

  wire [N_BEAM-1:0] feed_rd_en;
  wire [ADDR_W*N_BEAM-1:0] feed_rd_addr;
  wire [CPLX_W*N_SLOT-1:0] slot_rdata;
  reg [2:0] trn_state_reg;
  reg [SLOT_W-1:0] trn_slot_reg;
  reg [ADDR_W-1:0] trn_sample_reg;
  reg trn_we_reg;
  reg [DATA_W-1:0] trn_wdata_reg;
  reg [DATA_W-1:0] trn_wmask_reg;
  reg [DATA_W-1:0] trn_word_reg;
  wire trn_start = trn_state_reg == TRN_IDLE && trn_win_req;
  wire trn_wants_read = trn_start || trn_state_reg == TRN_READ;
  wire trn_wants_write = trn_state_reg == TRN_WRITE;
  wire [SLOT_W-1:0] trn_slot = trn_start ? trn_win_addr[`LSBF_ADDR_TRAIN_SLOT] : trn_slot_reg;
  wire [ADDR_W-1:0] trn_sample = trn_start ? trn_win_addr[`LSBF_ADDR_TRAIN_SAMPLE] : trn_sample_reg;
  wire [N_SLOT-1:0] slot_lane_busy;
  wire trn_granted = (trn_wants_read || trn_wants_write) && !slot_lane_busy[trn_slot];

  generate
    for (s = 0; s < N_SLOT; s = s + 1) begin : g_slot
      reg lane_hit;
      reg [ADDR_W-1:0] lane_addr;
      reg ram_en_reg;
      reg ram_we_reg;
      reg [ADDR_W-1:0] ram_addr_reg;
      reg [CPLX_W-1:0] ram_wdata_reg;
      wire [CPLX_W-1:0] ram_rdata;
      integer k;

      // Pick the lane that reads this slot, at most one holds it
      always @(*) begin
        lane_hit  = 1'b0;
        lane_addr = {ADDR_W{1'b0}};
        for (k = 0; k < N_BEAM; k = k + 1) begin
          if (feed_rd_en[k] && lane_slot_reg[k*SLOT_W+:SLOT_W] == s) begin
            lane_hit  = 1'b1;
            lane_addr = feed_rd_addr[k*ADDR_W+:ADDR_W];
          end
        end
      end

      assign slot_lane_busy[s] = lane_hit;

      always @(posedge clk) begin
        if (!rst_n) begin
          ram_en_reg <= 1'b0;
          ram_we_reg <= 1'b0;
        end else begin
          ram_en_reg <= lane_hit || (trn_granted && trn_slot == s);
          ram_we_reg <= !lane_hit && trn_wants_write;
        end
      end

      always @(posedge clk) begin
        ram_addr_reg  <= lane_hit ? lane_addr : trn_sample;
        ram_wdata_reg <= trn_word_reg;
      end

      lsbf_ram_sp #(
          .DEPTH(SLOT_LEN),
          .WIDTH(CPLX_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en_reg),
          .we   (ram_we_reg),
          .addr (ram_addr_reg),
          .wdata(ram_wdata_reg),
          .rdata(ram_rdata)
      );

      assign slot_rdata[s*CPLX_W+:CPLX_W] = ram_rdata;
    end
  endgenerate

  // Read, merge the strobed bytes, write back
  always @(posedge clk) begin
    if (!rst_n) begin
      trn_state_reg <= TRN_IDLE;
    end else begin
      case (trn_state_reg)
        TRN_IDLE:  if (trn_win_req) trn_state_reg <= trn_granted ? TRN_FETCH : TRN_READ;
        TRN_READ:  if (trn_granted) trn_state_reg <= TRN_FETCH;
        TRN_FETCH: trn_state_reg <= TRN_MERGE;
        TRN_MERGE: trn_state_reg <= trn_we_reg ? TRN_WRITE : TRN_ACK;
        TRN_WRITE: if (trn_granted) trn_state_reg <= TRN_ACK;
        default:   trn_state_reg <= TRN_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (trn_start) begin
      trn_slot_reg   <= trn_win_addr[`LSBF_ADDR_TRAIN_SLOT];
      trn_sample_reg <= trn_win_addr[`LSBF_ADDR_TRAIN_SAMPLE];
      trn_we_reg     <= trn_win_we;
      trn_wdata_reg  <= trn_win_wdata;
      trn_wmask_reg  <= trn_win_wmask;
    end
    if (trn_state_reg == TRN_MERGE) begin
      trn_word_reg <= `LSBF_MERGE(slot_rdata[trn_slot_reg*CPLX_W+:CPLX_W], trn_wdata_reg,
                                  trn_wmask_reg & {DATA_W{trn_we_reg}});
    end
  end

  assign trn_win_ack   = trn_state_reg == TRN_ACK;
  assign trn_win_rdata = trn_word_reg & {DATA_W{!trn_we_reg}};
  assign trn_win_err   = 1'b0;

  // Serve the snapshots: lane writes, then the solver, then registers
  localparam SNP_IDLE = 2'd0;
  localparam SNP_READ = 2'd1;
  localparam SNP_FETCH = 2'd2;
  localparam SNP_ACK = 2'd3;

  wire [N_BEAM-1:0] row_wr_en;
  wire [IDX_W*N_BEAM-1:0] row_wr_index;
  wire [ROW_W*N_BEAM-1:0] row_wr_data;
  wire [ROW_W*N_BEAM-1:0] snap_rdata;
  reg solver_rd_reg;
  reg [1:0] solver_beam_reg;
  reg [1:0] solver_beam2_reg;
  reg [IDX_W-1:0] solver_row_reg;
  reg [1:0] snp_state_reg;
  reg snp_err_reg;
  reg [1:0] snp_beam_reg;
  reg [IDX_W-1:0] snp_row_reg;
  reg [4:0] snp_elem_reg;
  reg [DATA_W-1:0] snp_word_reg;
  wire [1:0] snp_beam = snp_win_addr[`LSBF_ADDR_SNAP_BEAM];
  wire [4:0] snp_elem = snp_win_addr[`LSBF_ADDR_SNAP_ELEM];
  wire snp_bad = snp_win_we || {30'd0, snp_beam} >= N_BEAM || {27'd0, snp_elem} >= N_ELEM;
  wire [N_BEAM-1:0] snp_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      solver_rd_reg <= 1'b0;
    end else begin
      solver_rd_reg <= snap_rd_en;
    end
  end

  always @(posedge clk) begin
    solver_beam_reg  <= snap_rd_beam;
    solver_beam2_reg <= solver_beam_reg;
    solver_row_reg   <= snap_rd_row;
  end

  generate
    for (b = 0; b < N_BEAM; b = b + 1) begin : g_snap_ram
      wire solver_hit = solver_rd_reg && solver_beam_reg == b;
      wire lane_write = row_wr_en[b];
      wire ram_en;
      wire [IDX_W-1:0] ram_addr;

      assign snp_grant[b] = snp_state_reg == SNP_READ && snp_beam_reg == b && !lane_write &&
          !solver_hit;
      assign ram_en = lane_write || solver_hit || snp_grant[b];
      assign ram_addr = lane_write ? row_wr_index[b*IDX_W+:IDX_W] :
          solver_hit ? solver_row_reg : snp_row_reg;

      lsbf_ram_sp #(
          .DEPTH(N_SNAP),
          .WIDTH(ROW_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (lane_write),
          .addr (ram_addr),
          .wdata(row_wr_data[b*ROW_W+:ROW_W]),
          .rdata(snap_rdata[b*ROW_W+:ROW_W])
      );
    end
  endgenerate

  reg [ROW_W-1:0] snap_pick;

  always @(*) begin
    snap_pick = snap_rdata[ROW_W-1:0];
    for (i = 1; i < N_BEAM; i = i + 1) begin
      if ({30'd0, solver_beam2_reg} == i) snap_pick = snap_rdata[i*ROW_W+:ROW_W];
    end
  end

  assign snap_rd_data = snap_pick;

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_state_reg <= SNP_IDLE;
      snp_err_reg   <= 1'b0;
    end else begin
      case (snp_state_reg)
        SNP_IDLE: begin
          if (snp_win_req) begin
            snp_state_reg <= snp_bad ? SNP_ACK : SNP_READ;
            snp_err_reg   <= snp_bad;
          end
        end
        SNP_READ:  if (|snp_grant) snp_state_reg <= SNP_FETCH;
        SNP_FETCH: snp_state_reg <= SNP_ACK;
        default:   snp_state_reg <= SNP_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (snp_state_reg == SNP_IDLE && snp_win_req) begin
      snp_beam_reg <= snp_beam;
      snp_row_reg  <= snp_win_addr[`LSBF_ADDR_SNAP_ROW];
      snp_elem_reg <= snp_elem;
      snp_word_reg <= {DATA_W{1'b0}};
    end else if (snp_state_reg == SNP_FETCH) begin
      for (i = 0; i < N_BEAM * N_ELEM; i = i + 1) begin
        if ({30'd0, snp_beam_reg} * N_ELEM + {27'd0, snp_elem_reg} == i) begin
          snp_word_reg <= snap_rdata[i*CPLX_W+:CPLX_W];
        end
      end
    end
  end

  assign snp_win_ack   = snp_state_reg == SNP_ACK;
  assign snp_win_rdata = snp_word_reg;
  assign snp_win_err   = snp_err_reg;

  // Keep the correlator's own copy of the Lagrange taps
  wire [TAP_W*N_BEAM*N_ELEM*N_TAP-1:0] taps_copy;

  lsbf_corr_taps #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP)
  ) u_taps (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_rst    (ctl_rst),
      .lag_wr_en  (lag_wr_en),
      .lag_wr_beam(lag_wr_beam),
      .lag_wr_elem(lag_wr_elem),
      .lag_wr_tap (lag_wr_tap),
      .lag_wr_data(lag_wr_data),
      .taps       (taps_copy)
  );

  // Build one lane per beam
  wire [MANT_CPLX_W*N_BEAM*N_ELEM-1:0] h_lanes;

  wire [N_BEAM-1:0] lane_res;
  wire [N_BEAM-1:0] lane_meas;

  generate
    for (b = 0; b < N_BEAM; b = b + 1) begin : g_lane
      wire [SLOT_W-1:0] slot = lane_slot_reg[b*SLOT_W+:SLOT_W];

      lsbf_corr_lane #(
          .N_ELEM(N_ELEM),
          .N_TAP (N_TAP)
      ) u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .clear       (ctl_rst),
          .open        (lane_start[b]),
          .open_start  (treq_start),
          .open_len    (cfg_train_len[b*LEN_W+:LEN_W]),
          .open_stride (cfg_train_stride[b*STRIDE_W+:STRIDE_W]),
          .open_spacing(cfg_train_spacing),
          .open_lag_set(treq_lag_set),
          .open_lag    (treq_lag),
          .open_taps   (taps_copy[b*BEAM_TAPS_W+:BEAM_TAPS_W]),
          .lag_sw_set  (cfg_train_lag_set[b]),
          .lag_sw      (cfg_train_lag[b*LAG_W+:LAG_W]),
          .peak_thresh (cfg_peak_thresh),
          .x_ts        (x_ts),
          .tag_hold    (tag_hold),
          .x_line      (x_line_reg),
          .r_sample    (r_reg[b*CPLX_W+:CPLX_W]),
          .nco_phase   (nco_phase[b*PHASE_W+:PHASE_W]),
          .feed_data   (slot_rdata[slot*CPLX_W+:CPLX_W]),
          .feed_rd_en  (feed_rd_en[b]),
          .feed_rd_addr(feed_rd_addr[b*ADDR_W+:ADDR_W]),
          .recip_req   (recip_req[b]),
          .recip_value (recip_values[b*RECIP_W+:RECIP_W]),
          .recip_ack   (recip_ack[b]),
          .recip_result(recip_out),
          .is_open     (lane_open[b]),
          .holds_slot  (lane_holds[b]),
          .row_wr_en   (row_wr_en[b]),
          .row_wr_index(row_wr_index[b*IDX_W+:IDX_W]),
          .row_wr_data (row_wr_data[b*ROW_W+:ROW_W]),
          .h_vec       (h_lanes[b*N_ELEM*MANT_CPLX_W+:N_ELEM*MANT_CPLX_W]),
          .h_exp       (h_exp[b*EXP_W+:EXP_W]),
          .e_ref       (e_ref[b*EREF_W+:EREF_W]),
          .snap_energy (snap_energy[b*SNAPE_W+:SNAPE_W]),
          .theta_ref   (theta_ref[b*PHASE_W+:PHASE_W]),
          .phi_meas1   (phi_meas1[b*PHI_W+:PHI_W]),
          .phi_meas2   (phi_meas2[b*PHI_W+:PHI_W]),
          .resid_freq  (resid_freq[b*FREQ_W+:FREQ_W]),
          .peak_lag    (peak_lag[b*LAG_W+:LAG_W]),
          .track_lag   (track_lag[b*LAG_W+:LAG_W]),
          .peak_detect (peak_detect[b]),
          .res_done    (lane_res[b]),
          .meas_done   (lane_meas[b]),
          .skip        (lane_skip[b]),
          .dropped     (lane_dropped[b])
      );
    end
  endgenerate

  // Report results one a cycle, lowest beam first
  reg [N_BEAM-1:0] res_pend_reg;
  reg [N_BEAM-1:0] meas_pend_reg;
  reg meas_valid_reg;
  reg [1:0] meas_beam_reg;
  reg [N_BEAM-1:0] res_pick;
  reg [N_BEAM-1:0] meas_pick;
  wire [N_BEAM-1:0] held = discarded_reg | discard_now;
  wire [N_BEAM-1:0] res_all = (res_pend_reg | lane_res) & ~held;
  wire [N_BEAM-1:0] meas_all = (meas_pend_reg | lane_meas) & ~held;

  always @(*) begin
    res_pick  = {N_BEAM{1'b0}};
    meas_pick = {N_BEAM{1'b0}};
    for (i = N_BEAM - 1; i >= 0; i = i - 1) begin
      if (res_all[i]) res_pick = {{(N_BEAM - 1) {1'b0}}, 1'b1} << i;
      if (meas_all[i]) meas_pick = {{(N_BEAM - 1) {1'b0}}, 1'b1} << i;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      res_pend_reg   <= {N_BEAM{1'b0}};
      meas_pend_reg  <= {N_BEAM{1'b0}};
      res_valid_reg  <= 1'b0;
      res_beam_reg   <= 2'd0;
      meas_valid_reg <= 1'b0;
      meas_beam_reg  <= 2'd0;
    end else begin
      res_pend_reg   <= res_all & ~res_pick;
      meas_pend_reg  <= meas_all & ~meas_pick;
      res_valid_reg  <= |res_all;
      meas_valid_reg <= |meas_all;
      for (i = 0; i < N_BEAM; i = i + 1) begin
        if (res_pick[i]) res_beam_reg <= i[1:0];
        if (meas_pick[i]) meas_beam_reg <= i[1:0];
      end
    end
  end

  // Serve the channel vectors one element a cycle on each read port
  reg [MANT_CPLX_W-1:0] gen_h_pick;
  reg [MANT_CPLX_W-1:0] reg_h_pick;
  reg [MANT_CPLX_W-1:0] sol_h_pick;
  reg [MANT_CPLX_W-1:0] gen_h_rd_data_reg;
  reg [MANT_CPLX_W-1:0] reg_h_rd_data_reg;
  reg [MANT_CPLX_W-1:0] sol_h_rd_data_reg;
  integer k;

  always @(*) begin
    gen_h_pick = {MANT_CPLX_W{1'b0}};
    reg_h_pick = {MANT_CPLX_W{1'b0}};
    sol_h_pick = {MANT_CPLX_W{1'b0}};
    for (i = 0; i < N_BEAM; i = i + 1) begin
      for (k = 0; k < N_ELEM; k = k + 1) begin
        if (gen_h_rd_beam == i[1:0] && gen_h_rd_elem == k[4:0]) begin
          gen_h_pick = h_lanes[(i*N_ELEM+k)*MANT_CPLX_W+:MANT_CPLX_W];
        end
        if (reg_h_rd_beam == i[1:0] && reg_h_rd_elem == k[4:0]) begin
          reg_h_pick = h_lanes[(i*N_ELEM+k)*MANT_CPLX_W+:MANT_CPLX_W];
        end
        if (sol_h_rd_beam == i[1:0] && sol_h_rd_elem == k[4:0]) begin
          sol_h_pick = h_lanes[(i*N_ELEM+k)*MANT_CPLX_W+:MANT_CPLX_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (gen_h_rd_en) gen_h_rd_data_reg <= gen_h_pick;
    if (reg_h_rd_en) reg_h_rd_data_reg <= reg_h_pick;
    if (sol_h_rd_en) sol_h_rd_data_reg <= sol_h_pick;
  end

  assign gen_h_rd_data = gen_h_rd_data_reg;
  assign reg_h_rd_data = reg_h_rd_data_reg;
  assign sol_h_rd_data = sol_h_rd_data_reg;

  assign res_valid = res_valid_reg;
  assign res_beam = res_beam_reg;
  assign meas_valid = meas_valid_reg;
  assign meas_beam = meas_beam_reg;

endmodule
