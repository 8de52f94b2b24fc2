// Correlator lane

`include "lsbf_defs.vh"

module lsbf_corr_lane #(
    parameter N_ELEM = 16,
    parameter N_TAP  = 3
) (
    input  wire                                                       clk,
    input  wire                                                       rst_n,
    input  wire                                                       clear,
    input  wire                                                       open,
    input  wire [                                     `LSBF_TS_W-1:0] open_start,
    input  wire [                              `LSBF_TRAIN_LEN_W-1:0] open_len,
    input  wire [                                 `LSBF_STRIDE_W-1:0] open_stride,
    input  wire [                                `LSBF_SPACING_W-1:0] open_spacing,
    input  wire                                                       open_lag_set,
    input  wire [                                    `LSBF_LAG_W-1:0] open_lag,
    input  wire [                      `LSBF_LTAP_W*N_ELEM*N_TAP-1:0] open_taps,
    input  wire                                                       lag_sw_set,
    input  wire [                                    `LSBF_LAG_W-1:0] lag_sw,
    input  wire [                                `LSBF_PEAK_TH_W-1:0] peak_thresh,
    input  wire [                                     `LSBF_TS_W-1:0] x_ts,
    input  wire                                                       tag_hold,
    input  wire [`LSBF_CPLX_W*N_ELEM*(N_TAP+`LSBF_SNAP_GROUPS-1)-1:0] x_line,
    input  wire [                                   `LSBF_CPLX_W-1:0] r_sample,
    input  wire [                                  `LSBF_PHASE_W-1:0] nco_phase,
    input  wire [                                   `LSBF_CPLX_W-1:0] feed_data,
    output wire                                                       feed_rd_en,
    output wire [                              `LSBF_SLOT_ADDR_W-1:0] feed_rd_addr,
    output wire                                                       recip_req,
    output wire [                                  `LSBF_RECIP_W-1:0] recip_value,
    input  wire                                                       recip_ack,
    input  wire [                                    `LSBF_RECIP_W:0] recip_result,
    output wire                                                       is_open,
    output wire                                                       holds_slot,
    output wire                                                       row_wr_en,
    output wire [                               `LSBF_SNAP_IDX_W-1:0] row_wr_index,
    output wire [                            `LSBF_CPLX_W*N_ELEM-1:0] row_wr_data,
    output wire [                       `LSBF_MANT_CPLX_W*N_ELEM-1:0] h_vec,
    output wire [                                    `LSBF_EXP_W-1:0] h_exp,
    output wire [                                   `LSBF_EREF_W-1:0] e_ref,
    output wire [                                  `LSBF_SNAPE_W-1:0] snap_energy,
    output wire [                                  `LSBF_PHASE_W-1:0] theta_ref,
    output wire [                                    `LSBF_PHI_W-1:0] phi_meas1,
    output wire [                                    `LSBF_PHI_W-1:0] phi_meas2,
    output wire [                                   `LSBF_FREQ_W-1:0] resid_freq,
    output wire [                                    `LSBF_LAG_W-1:0] peak_lag,
    output wire [                                    `LSBF_LAG_W-1:0] track_lag,
    output wire                                                       peak_detect,
    output wire                                                       res_done,
    output wire                                                       meas_done,
    output wire                                                       skip,
    output wire                                                       dropped
);

  localparam TS_W = `LSBF_TS_W;
  localparam LEN_W = `LSBF_TRAIN_LEN_W;
  localparam STRIDE_W = `LSBF_STRIDE_W;
  localparam SPACING_W = `LSBF_SPACING_W;
  localparam LAG_W = `LSBF_LAG_W;
  localparam N_LAG = `LSBF_N_LAG;
  localparam TAP_W = `LSBF_LTAP_W;
  localparam SAMPLE_W = `LSBF_SAMPLE_W;
  localparam CPLX_W = `LSBF_CPLX_W;
  localparam PHASE_W = `LSBF_PHASE_W;
  localparam PHI_W = `LSBF_PHI_W;
  localparam FREQ_W = `LSBF_FREQ_W;
  localparam EXP_W = `LSBF_EXP_W;
  localparam MANT_CPLX_W = `LSBF_MANT_CPLX_W;
  localparam EREF_W = `LSBF_EREF_W;
  localparam SNAPE_W = `LSBF_SNAPE_W;
  localparam ADDR_W = `LSBF_SLOT_ADDR_W;
  localparam RECIP_W = `LSBF_RECIP_W;
  localparam LINE = N_TAP + `LSBF_SNAP_GROUPS - 1;
  localparam SREG_LEN = `LSBF_CORR_SREG_LEN;
  localparam OFFSET = `LSBF_CORR_BEAM_OFFSET;
  localparam LEAD = `LSBF_CORR_START_LEAD;
  localparam FEED_LEAD = `LSBF_CORR_FEED_LEAD;
  localparam X_POS = `LSBF_POS_COMB_IN + 1;
  localparam COUNT_W = 11;
  localparam BITS_W = 6;
  localparam SQUARE_W = 2 * SAMPLE_W;
  localparam ESUM_W = SQUARE_W + 1 + LEN_W;
  localparam FPROD_W = PHI_W + RECIP_W + 1;
  localparam RECIP_LO_W = 12;
  localparam [COUNT_W-1:0] Q_FIRST = -LEAD;
  localparam [SPACING_W-1:0] SPACING_MARGIN = 64;
  localparam [SPACING_W-1:0] GAP_FIRST = 2;

  // Window states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_ARM1 = 3'd1;
  localparam [STATE_W-1:0] ST_SEQ1 = 3'd2;
  localparam [STATE_W-1:0] ST_ARM2 = 3'd3;
  localparam [STATE_W-1:0] ST_SEQ2 = 3'd4;
  localparam [STATE_W-1:0] ST_TAIL = 3'd5;

  reg [STATE_W-1:0] state_reg;
  reg [COUNT_W-1:0] q_reg;
  reg [TS_W-1:0] start_tag_reg;
  reg [SPACING_W-1:0] gap_reg;
  reg [LEN_W-1:0] len_reg;
  reg [STRIDE_W-1:0] stride_reg;
  reg [SPACING_W-1:0] spacing_reg;
  reg [LAG_W-1:0] lag_reg;
  reg [TAP_W*N_ELEM*N_TAP-1:0] taps_reg;
  reg [LAG_W-1:0] track_lag_reg;
  reg [PHI_W-1:0] phi_meas1_reg;

  wire in_seq = state_reg == ST_SEQ1 || state_reg == ST_SEQ2;
  // Keep the request's start tag as it came and subtract the lead behind the
  // register, because the request path from the register block has no slack
  wire [TS_W-1:0] arm_tag = start_tag_reg - LEAD;
  wire tag_match = state_reg == ST_ARM1 && x_ts == arm_tag;
  wire tag_passed = state_reg == ST_ARM1 && !tag_hold && x_ts > arm_tag;
  wire gap_end = state_reg == ST_ARM2 && gap_reg == {SPACING_W{1'b0}};

  // Count positions within a sequence, in signed offsets from its start
  wire signed [COUNT_W-1:0] q = q_reg;
  wire signed [COUNT_W-1:0] len_s = {{(COUNT_W - LEN_W) {1'b0}}, len_reg};
  wire signed [COUNT_W-1:0] lag_s = {{(COUNT_W - LAG_W) {1'b0}}, lag_reg};
  wire signed [COUNT_W-1:0] elem_last = lag_s + len_s + 1;
  wire signed [COUNT_W-1:0] beam_last = len_s + (OFFSET + N_LAG - 1);
  wire seq_first = in_seq && q == -LEAD;
  wire beam_end = in_seq && q == beam_last + 1;
  wire elem_end = state_reg == ST_SEQ1 && q == elem_last + 1;
  wire elem_acc_en = state_reg == ST_SEQ1 && q > -LEAD && q < elem_last + 1;

  // Latch the window settings
  always @(posedge clk) begin
    if (open) begin
      start_tag_reg <= open_start;
      len_reg       <= open_len;
      stride_reg    <= open_stride;
      spacing_reg   <= open_spacing;
      lag_reg       <= open_lag_set ? open_lag : track_lag_reg;
      taps_reg      <= open_taps;
    end
  end

  // Step through the window
  reg skip_reg;
  reg dropped_reg;
  reg res_sent_reg;
  reg meas_sent_reg;
  reg res_done_reg;
  reg meas_done_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg   <= ST_IDLE;
      q_reg       <= {COUNT_W{1'b0}};
      skip_reg    <= 1'b0;
      dropped_reg <= 1'b0;
    end else begin
      skip_reg    <= 1'b0;
      dropped_reg <= 1'b0;
      q_reg    <= q_reg + 1'b1;
      case (state_reg)
        ST_IDLE: if (open) state_reg <= ST_ARM1;
        ST_ARM1: begin
          if (tag_match) begin
            state_reg <= ST_SEQ1;
            q_reg     <= Q_FIRST;
          end else if (tag_passed) begin
            state_reg   <= ST_IDLE;
            skip_reg    <= 1'b1;
            dropped_reg <= 1'b1;
          end
        end
        ST_SEQ1: if (beam_end) state_reg <= ST_ARM2;
        ST_ARM2: begin
          if (gap_end) begin
            state_reg <= ST_SEQ2;
            q_reg     <= Q_FIRST;
          end
        end
        ST_SEQ2: if (beam_end) state_reg <= ST_TAIL;
        ST_TAIL: begin
          if ((res_sent_reg || res_done_reg) && (meas_sent_reg || meas_done_reg)) begin
            state_reg <= ST_IDLE;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  assign is_open    = state_reg != ST_IDLE;
  assign holds_slot = state_reg != ST_IDLE && state_reg != ST_TAIL;
  assign skip       = skip_reg;
  assign dropped    = dropped_reg;

  // Prepare the spacing and the reciprocal
  reg prep1_reg;
  reg prep2_reg;
  reg [SPACING_W-1:0] spacing_eff_reg;
  reg [BITS_W-1:0] spacing_bits_reg;
  reg [RECIP_W-1:0] recip_value_reg;
  reg recip_req_reg;
  reg [BITS_W-1:0] spacing_bits;
  wire [SPACING_W-1:0] spacing_floor = {{(SPACING_W - LEN_W) {1'b0}}, len_reg} + SPACING_MARGIN;
  // Only the 24 bits below the leading one are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SPACING_W-1:0] spacing_down = spacing_eff_reg >> (spacing_bits - RECIP_W);
  /* verilator lint_on UNUSEDSIGNAL */
  integer i;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      prep1_reg     <= 1'b0;
      prep2_reg     <= 1'b0;
      recip_req_reg <= 1'b0;
    end else begin
      prep1_reg     <= open && state_reg == ST_IDLE;
      prep2_reg     <= prep1_reg;
      recip_req_reg <= prep2_reg;
    end
  end

  always @(*) begin
    spacing_bits = {BITS_W{1'b0}};
    for (i = 0; i < SPACING_W; i = i + 1) begin
      if (spacing_eff_reg[i]) spacing_bits = i[BITS_W-1:0] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (prep1_reg) begin
      spacing_eff_reg <= spacing_reg < spacing_floor ? spacing_floor : spacing_reg;
    end
    if (prep2_reg) begin
      spacing_bits_reg <= spacing_bits;
      if (spacing_bits <= RECIP_W) begin
        recip_value_reg <= spacing_eff_reg[RECIP_W-1:0] << (RECIP_W - spacing_bits);
      end else begin
        recip_value_reg <= spacing_down[RECIP_W-1:0];
      end
    end
  end

  // Count samples to the second sequence
  // It starts SP samples after the first, counted rather than matched on tags,
  // so a timestamp load inside the window does not move it.
  always @(posedge clk) begin
    if (seq_first && state_reg == ST_SEQ1) begin
      gap_reg <= spacing_eff_reg - GAP_FIRST;
    end else if (gap_reg != {SPACING_W{1'b0}}) begin
      gap_reg <= gap_reg - 1'b1;
    end
  end

  assign recip_req   = recip_req_reg;
  assign recip_value = recip_value_reg;

  reg [RECIP_W:0] recip_reg;

  always @(posedge clk) begin
    if (recip_ack) recip_reg <= recip_result;
  end

  // Request training samples ahead of the shift register
  wire signed [COUNT_W-1:0] want = q + FEED_LEAD;
  wire want_valid = in_seq && want >= 0 && want < len_s;
  reg feed_rd_en_reg;
  reg [ADDR_W-1:0] feed_rd_addr_reg;
  reg [1:0] feed_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      feed_rd_en_reg <= 1'b0;
      feed_pipe_reg  <= 2'b00;
    end else begin
      feed_rd_en_reg <= want_valid;
      feed_pipe_reg  <= {feed_pipe_reg[0], feed_rd_en_reg};
    end
  end

  always @(posedge clk) begin
    feed_rd_addr_reg <= want[ADDR_W-1:0];
  end

  assign feed_rd_en   = feed_rd_en_reg;
  assign feed_rd_addr = feed_rd_addr_reg;

  // Shift the training samples past both correlators
  // Entry i holds s[q - i]: the element side reads entry lag, the beam side
  // entries 19 to 34 one cycle ahead of its MACs, because the beam tap trails
  // the element tap by 19. The beam side sees the clear of the window start
  // as the shift register does.
  reg [CPLX_W-1:0] sreg_reg[0:SREG_LEN-1];

  always @(posedge clk) begin
    if (tag_match) begin
      for (i = 0; i < SREG_LEN; i = i + 1) sreg_reg[i] <= {CPLX_W{1'b0}};
    end else begin
      sreg_reg[0] <= feed_pipe_reg[1] ? feed_data : {CPLX_W{1'b0}};
      for (i = 1; i < SREG_LEN; i = i + 1) sreg_reg[i] <= sreg_reg[i-1];
    end
  end

  reg [CPLX_W*N_LAG-1:0] beam_taps;
  always @(*) begin
    for (i = 0; i < N_LAG; i = i + 1) begin
      beam_taps[i*CPLX_W+:CPLX_W] = tag_match ? {CPLX_W{1'b0}} : sreg_reg[OFFSET+i];
    end
  end

  // Register the element side's sample, and take the element line one place
  // later to match
  reg [CPLX_W-1:0] elem_sample_reg;

  always @(posedge clk) begin
    elem_sample_reg <= sreg_reg[{2'b00, lag_reg}];
  end

  // Correlate the beam at 16 lags
  reg scan_second_reg;
  reg [LAG_W-1:0] peak_first_reg;
  wire beam_peak_valid;
  wire [LAG_W-1:0] beam_peak_lag;
  wire beam_peak_detect;
  wire beam_phase_valid;
  wire [PHI_W-1:0] beam_phase;

  always @(posedge clk) begin
    if (beam_end) scan_second_reg <= state_reg == ST_SEQ2;
  end

  lsbf_corr_beam u_beam (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .r_sample   (r_sample),
      .train_taps (beam_taps),
      .acc_clear  (seq_first),
      .acc_en     (in_seq && q > -LEAD && q <= beam_last),
      .scan_start (beam_end),
      .second     (scan_second_reg),
      .select_lag (peak_first_reg),
      .peak_thresh(peak_thresh),
      .peak_valid (beam_peak_valid),
      .peak_lag   (beam_peak_lag),
      .peak_detect(beam_peak_detect),
      .phase_valid(beam_phase_valid),
      .phase      (beam_phase)
  );

  // Correlate the elements at the tap lags
  reg [CPLX_W*N_ELEM*N_TAP-1:0] elem_line;
  integer e;
  integer j;

  always @(*) begin
    for (e = 0; e < N_ELEM; e = e + 1) begin
      for (j = 0; j < N_TAP; j = j + 1) begin
        elem_line[(e*N_TAP+j)*CPLX_W+:CPLX_W] = x_line[(e*LINE+j+1)*CPLX_W+:CPLX_W];
      end
    end
  end

  wire h_wr_en;
  wire [4:0] h_wr_elem;
  wire [MANT_CPLX_W-1:0] h_wr_data;
  wire [EXP_W-1:0] elem_h_exp;
  wire elem_done;

  lsbf_corr_elem #(
      .N_ELEM(N_ELEM),
      .N_TAP (N_TAP)
  ) u_elem (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .x_line      (elem_line),
      .train_sample(elem_sample_reg),
      .taps        (taps_reg),
      .acc_clear   (seq_first && state_reg == ST_SEQ1),
      .acc_en      (elem_acc_en),
      .wrap_start  (elem_end),
      .h_wr_en     (h_wr_en),
      .h_wr_elem   (h_wr_elem),
      .h_wr_data   (h_wr_data),
      .h_exp       (elem_h_exp),
      .done        (elem_done)
  );

  // Filter the snapshots
  wire snap_done;
  wire [SNAPE_W-1:0] snap_energy_value;

  lsbf_corr_snap #(
      .N_ELEM(N_ELEM),
      .N_TAP (N_TAP)
  ) u_snap (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .x_line      (x_line),
      .taps        (taps_reg),
      .start       (state_reg == ST_SEQ1 && q == -1),
      .stride      (stride_reg),
      .row_wr_en   (row_wr_en),
      .row_wr_index(row_wr_index),
      .row_wr_data (row_wr_data),
      .energy      (snap_energy_value),
      .done        (snap_done)
  );

  // Sum the training energy
  wire signed [SAMPLE_W-1:0] head_i = sreg_reg[0][SAMPLE_W-1:0];
  wire signed [SAMPLE_W-1:0] head_q = sreg_reg[0][CPLX_W-1:SAMPLE_W];
  reg [SQUARE_W-1:0] train_square_i_reg;
  reg [SQUARE_W-1:0] train_square_q_reg;
  reg [SQUARE_W:0] train_square_reg;
  reg [ESUM_W-1:0] train_sum_reg;
  wire eref_due = state_reg == ST_SEQ1 && q == len_s + 2;

  always @(posedge clk) begin
    train_square_i_reg <= head_i * head_i;
    train_square_q_reg <= head_q * head_q;
    train_square_reg   <= {1'b0, train_square_i_reg} + {1'b0, train_square_q_reg};
  end

  always @(posedge clk) begin
    if (seq_first) begin
      train_sum_reg <= {ESUM_W{1'b0}};
    end else if (state_reg == ST_SEQ1 && q > 1 && q <= len_s + 1) begin
      train_sum_reg <= train_sum_reg + {{(ESUM_W - SQUARE_W - 1) {1'b0}}, train_square_reg};
    end
  end

  // Capture the NCO phases of the first 16 tags
  // The NCO phase of tag t is on nco_phase when now is t, which is X_POS
  // cycles before that tag reaches the head of the element line.
  reg [PHASE_W-1:0] theta_line_reg[0:N_LAG-1];

  always @(posedge clk) begin
    if (state_reg == ST_SEQ1 && q >= -X_POS && q < N_LAG - X_POS) begin
      theta_line_reg[0] <= nco_phase;
      for (i = 1; i < N_LAG; i = i + 1) theta_line_reg[i] <= theta_line_reg[i-1];
    end
  end

  // Turn the phase difference into a frequency
  reg freq1_reg;
  reg freq2_reg;
  reg freq3_reg;
  reg [PHI_W-1:0] delta_reg;
  reg signed [FPROD_W-1:0] fprod_reg;
  reg signed [PHI_W+RECIP_LO_W:0] fpart_lo_reg;
  reg signed [FPROD_W-RECIP_LO_W-1:0] fpart_hi_reg;
  wire second_phase = beam_phase_valid && scan_second_reg;
  wire [PHI_W-1:0] delta_next = beam_phase - phi_meas1_reg;
  wire [BITS_W:0] shift_pos = {1'b0, spacing_bits_reg} + 6;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      freq1_reg <= 1'b0;
      freq2_reg <= 1'b0;
      freq3_reg <= 1'b0;
    end else begin
      freq1_reg <= second_phase;
      freq2_reg <= freq1_reg;
      freq3_reg <= freq2_reg;
    end
  end

  always @(posedge clk) begin
    if (second_phase) delta_reg <= delta_next;
    fpart_lo_reg <= $signed(delta_reg) * $signed({1'b0, recip_reg[RECIP_LO_W-1:0]});
    fpart_hi_reg <= $signed(delta_reg) * $signed({1'b0, recip_reg[RECIP_W:RECIP_LO_W]});
    fprod_reg    <= {fpart_hi_reg, {RECIP_LO_W{1'b0}}} +
        {{(FPROD_W - PHI_W - RECIP_LO_W - 1) {fpart_lo_reg[PHI_W+RECIP_LO_W]}}, fpart_lo_reg};
  end

  // Round after the shift, (p >> (E + 6)) + 1 halved, which equals adding
  // 2^(E + 6) before shifting by E + 7 and needs no wide add
  // The residual frequency fits in the 32-bit frequency word
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [FPROD_W-1:0] fshift = fprod_reg >>> shift_pos;
  wire signed [FPROD_W-1:0] fround = fshift + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold the results
  reg [MANT_CPLX_W*N_ELEM-1:0] h_vec_reg;
  reg [EXP_W-1:0] h_exp_reg;
  reg [EREF_W-1:0] e_ref_reg;
  reg [SNAPE_W-1:0] snap_energy_reg;
  reg [PHASE_W-1:0] theta_ref_reg;
  reg [PHI_W-1:0] phi_meas2_reg;
  reg [FREQ_W-1:0] resid_freq_reg;
  reg [LAG_W-1:0] peak_lag_reg;
  reg peak_detect_reg;
  reg h_flag_reg;
  reg snap_flag_reg;
  reg eref_flag_reg;
  reg phase_flag_reg;
  wire first_peak = beam_peak_valid && !scan_second_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      h_vec_reg       <= {(MANT_CPLX_W * N_ELEM) {1'b0}};
      h_exp_reg       <= {EXP_W{1'b0}};
      e_ref_reg       <= {EREF_W{1'b0}};
      snap_energy_reg <= {SNAPE_W{1'b0}};
      theta_ref_reg   <= {PHASE_W{1'b0}};
      phi_meas1_reg   <= {PHI_W{1'b0}};
      phi_meas2_reg   <= {PHI_W{1'b0}};
      resid_freq_reg  <= {FREQ_W{1'b0}};
      peak_lag_reg    <= {LAG_W{1'b0}};
      peak_detect_reg <= 1'b0;
      peak_first_reg  <= {LAG_W{1'b0}};
    end else begin
      if (h_wr_en) h_vec_reg[h_wr_elem*MANT_CPLX_W+:MANT_CPLX_W] <= h_wr_data;
      if (elem_done) h_exp_reg <= elem_h_exp;
      if (eref_due) e_ref_reg <= train_sum_reg[ESUM_W-1:0] * len_reg;
      if (snap_done) snap_energy_reg <= snap_energy_value;
      if (first_peak) begin
        peak_lag_reg    <= beam_peak_lag;
        peak_detect_reg <= beam_peak_detect;
        theta_ref_reg   <= theta_line_reg[N_LAG-1-beam_peak_lag];
        peak_first_reg  <= beam_peak_lag;
      end
      if (beam_phase_valid && !scan_second_reg) phi_meas1_reg <= beam_phase;
      if (second_phase) phi_meas2_reg <= beam_phase;
      if (freq3_reg) resid_freq_reg <= fround[FREQ_W:1];
    end
  end

  // Move the tracked lag
  always @(posedge clk) begin
    if (!rst_n) begin
      track_lag_reg <= {LAG_W{1'b0}};
    end else if (clear || lag_sw_set) begin
      track_lag_reg <= lag_sw;
    end else if (open && state_reg == ST_IDLE && open_lag_set) begin
      track_lag_reg <= open_lag;
    end else if (first_peak && beam_peak_detect) begin
      track_lag_reg <= beam_peak_lag;
    end
  end

  // Report the first sequence's results once every part is in
  wire h_now = h_flag_reg || elem_done;
  wire snap_now = snap_flag_reg || snap_done;
  wire eref_now = eref_flag_reg || eref_due;
  wire phase_now = phase_flag_reg || (beam_phase_valid && !scan_second_reg);
  wire parts_done = h_now && snap_now && eref_now && phase_now;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      h_flag_reg     <= 1'b0;
      snap_flag_reg  <= 1'b0;
      eref_flag_reg  <= 1'b0;
      phase_flag_reg <= 1'b0;
      res_sent_reg   <= 1'b0;
      meas_sent_reg  <= 1'b0;
      res_done_reg   <= 1'b0;
      meas_done_reg  <= 1'b0;
    end else if (open && state_reg == ST_IDLE) begin
      h_flag_reg     <= 1'b0;
      snap_flag_reg  <= 1'b0;
      eref_flag_reg  <= 1'b0;
      phase_flag_reg <= 1'b0;
      res_sent_reg   <= 1'b0;
      meas_sent_reg  <= 1'b0;
      res_done_reg   <= 1'b0;
      meas_done_reg  <= 1'b0;
    end else begin
      h_flag_reg     <= h_now;
      snap_flag_reg  <= snap_now;
      eref_flag_reg  <= eref_now;
      phase_flag_reg <= phase_now;
      res_done_reg   <= parts_done && !res_sent_reg && !res_done_reg;
      res_sent_reg   <= res_sent_reg || res_done_reg;
      meas_done_reg  <= freq3_reg;
      meas_sent_reg  <= meas_sent_reg || meas_done_reg;
    end
  end

  assign res_done    = res_done_reg;
  assign meas_done   = meas_done_reg;
  assign h_vec       = h_vec_reg;
  assign h_exp       = h_exp_reg;
  assign e_ref       = e_ref_reg;
  assign snap_energy = snap_energy_reg;
  assign theta_ref   = theta_ref_reg;
  assign phi_meas1   = phi_meas1_reg;
  assign phi_meas2   = phi_meas2_reg;
  assign resid_freq  = resid_freq_reg;
  assign peak_lag    = peak_lag_reg;
  assign track_lag   = track_lag_reg;
  assign peak_detect = peak_detect_reg;

endmodule
