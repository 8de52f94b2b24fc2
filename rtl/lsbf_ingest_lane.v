// Element ingest lane

`include "lsbf_defs.vh"

module lsbf_ingest_lane (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    rx_rst,
    input  wire                    s_elem_tvalid,
    input  wire [`LSBF_CPLX_W-1:0] s_elem_tdata,
    input  wire                    elem_en,
    input  wire [2*`LSBF_DC_W-1:0] cfg_dc,
    input  wire [`LSBF_GAIN_W-1:0] cfg_gain_i,
    input  wire [`LSBF_GAIN_W-1:0] cfg_gain_q,
    input  wire [`LSBF_SKEW_W-1:0] cfg_skew,
    input  wire                    cnt_clr,
    input  wire                    any_next,
    output wire                    x_valid_next,
    output wire                    sat_hit_next,
    output wire                    x_valid,
    output wire [`LSBF_CPLX_W-1:0] x_data,
    output wire [ `LSBF_CNT_W-1:0] fs_cnt,
    output wire [ `LSBF_CNT_W-1:0] sat_cnt,
    output wire [ `LSBF_CNT_W-1:0] miss_cnt
);

  localparam SAMPLE_W = `LSBF_SAMPLE_W;
  localparam CPLX_W = `LSBF_CPLX_W;
  localparam DC_W = `LSBF_DC_W;
  localparam GAIN_W = `LSBF_GAIN_W;
  localparam FRAC_W = `LSBF_GAIN_FRAC;
  localparam SKEW_W = `LSBF_SKEW_W;
  localparam SKEW_MAX = `LSBF_SKEW_MAX;
  localparam CNT_W = `LSBF_CNT_W;

  localparam DIFF_W = SAMPLE_W + 1;
  localparam PROD_W = DIFF_W + GAIN_W + 1;
  localparam RND_W = PROD_W - FRAC_W;
  localparam CMUL_STAGES = 3;

  // Pipeline positions of the ingest stages, the multiplier's operand copies
  // holding the DC-corrected sample at POS_DIFF
  localparam POS_IN = 1;
  localparam POS_DIFF = 2;
  localparam POS_RND = POS_IN + CMUL_STAGES + 1;
  localparam POS_Y = POS_RND + 1;

  localparam [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam N_SEL = 1 << SKEW_W;

  localparam CNT_FS = 0;
  localparam CNT_SAT = 1;
  localparam CNT_MISS = 2;
  localparam N_CNT = 3;

  // Settings registered in the lane
  reg        [     2*DC_W-1:0] dc_reg;
  reg        [     SKEW_W-1:0] skew_reg;
  reg                          enable_reg;

  // Valid bits, one per stage
  reg        [   POS_Y:POS_IN] valid_reg;
  wire       [   POS_Y:POS_IN] valid_next;

  reg        [     CPLX_W-1:0] in_data_reg;
  wire       [     DIFF_W-1:0] diff_i;
  wire       [     DIFF_W-1:0] diff_q;
  // Bits below the rounding bit drop out of the result
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [     PROD_W-1:0] prod_i;
  wire       [     PROD_W-1:0] prod_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [      RND_W-1:0] rnd_i_reg;
  reg signed [      RND_W-1:0] rnd_q_reg;
  reg        [     CPLX_W-1:0] y_data_reg;
  reg                          sat_hit_reg;

  reg        [   SKEW_MAX-1:0] hist_valid_reg;
  wire       [   SKEW_MAX-1:0] hist_valid_next;
  reg        [     CPLX_W-1:0] hist_data_reg   [0:SKEW_MAX-1];

  wire       [      N_SEL-1:0] tap_valid;
  wire       [     CPLX_W-1:0] tap_data        [   0:N_SEL-1];

  reg                          x_valid_reg;
  reg        [     CPLX_W-1:0] x_data_reg;
  reg                          miss_hit_reg;

  reg                          clear_reg;
  wire       [      N_CNT-1:0] cnt_hit;
  wire       [CNT_W*N_CNT-1:0] cnt_value;

  // Register the static settings before their first use
  // A sample meets each of them at least a cycle after it is presented, so it
  // still uses every value written before the cycle it was presented in.
  always @(posedge clk) begin
    dc_reg     <= cfg_dc;
    skew_reg   <= cfg_skew;
    enable_reg <= elem_en;
  end

  // Advance valid bits, all cleared during a receive reset
  // The element enable masks the sample in the stage after the input register.
  assign valid_next = rx_rst ? {(POS_Y - POS_IN + 1) {1'b0}} :
      {valid_reg[POS_Y-1:POS_DIFF], valid_reg[POS_IN] & enable_reg, s_elem_tvalid};

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {(POS_Y - POS_IN + 1) {1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  // Capture the input sample
  always @(posedge clk) begin
    in_data_reg <= s_elem_tdata;
  end

  // Remove DC
  wire signed [SAMPLE_W-1:0] in_i = in_data_reg[SAMPLE_W-1:0];
  wire signed [SAMPLE_W-1:0] in_q = in_data_reg[CPLX_W-1:SAMPLE_W];
  wire signed [    DC_W-1:0] dc_i = dc_reg[DC_W-1:0];
  wire signed [    DC_W-1:0] dc_q = dc_reg[2*DC_W-1:DC_W];

  assign diff_i = {in_i[SAMPLE_W-1], in_i} - {dc_i[DC_W-1], dc_i};
  assign diff_q = {in_q[SAMPLE_W-1], in_q} - {dc_q[DC_W-1], dc_q};

  // Detect full-scale input
  wire full_scale = (in_i == SAMPLE_MIN) || (in_i == SAMPLE_MAX) ||
      (in_q == SAMPLE_MIN) || (in_q == SAMPLE_MAX);
  wire fs_hit = valid_next[POS_DIFF] & full_scale;

  // Apply complex gain
  lsbf_cmul_copies #(
      .A_W   (DIFF_W),
      .B_W   (GAIN_W),
      .STAGES(CMUL_STAGES)
  ) u_cmul (
      .clk (clk),
      .a_re(diff_i),
      .a_im(diff_q),
      .b_re(cfg_gain_i),
      .b_im(cfg_gain_q),
      .p_re(prod_i),
      .p_im(prod_q)
  );

  // Round half up
  // Adding 2^15 before the shift only carries into bit 16 when bit 15 is
  // set, so the rounding add is an increment of the upper bits.
  wire signed [RND_W-1:0] prod_i_high = prod_i[PROD_W-1:FRAC_W];
  wire signed [RND_W-1:0] prod_q_high = prod_q[PROD_W-1:FRAC_W];
  wire signed [RND_W-1:0] half_i = {{(RND_W - 1) {1'b0}}, prod_i[FRAC_W-1]};
  wire signed [RND_W-1:0] half_q = {{(RND_W - 1) {1'b0}}, prod_q[FRAC_W-1]};

  always @(posedge clk) begin
    rnd_i_reg <= prod_i_high + half_i;
    rnd_q_reg <= prod_q_high + half_q;
  end

  // Saturate to 16 bits
  wire ovf_i = (|rnd_i_reg[RND_W-1:SAMPLE_W-1]) & ~(&rnd_i_reg[RND_W-1:SAMPLE_W-1]);
  wire ovf_q = (|rnd_q_reg[RND_W-1:SAMPLE_W-1]) & ~(&rnd_q_reg[RND_W-1:SAMPLE_W-1]);
  wire [SAMPLE_W-1:0] sat_i = !ovf_i ? rnd_i_reg[SAMPLE_W-1:0] :
      rnd_i_reg[RND_W-1] ? SAMPLE_MIN : SAMPLE_MAX;
  wire [SAMPLE_W-1:0] sat_q = !ovf_q ? rnd_q_reg[SAMPLE_W-1:0] :
      rnd_q_reg[RND_W-1] ? SAMPLE_MIN : SAMPLE_MAX;

  assign sat_hit_next = valid_next[POS_Y] & (ovf_i | ovf_q);

  // Zero invalid samples
  always @(posedge clk) begin
    y_data_reg <= valid_next[POS_Y] ? {sat_q, sat_i} : {CPLX_W{1'b0}};
  end

  // Flag saturated samples for the counter
  always @(posedge clk) begin
    if (!rst_n) begin
      sat_hit_reg <= 1'b0;
    end else begin
      sat_hit_reg <= sat_hit_next;
    end
  end

  // Shift the skew line
  assign hist_valid_next = rx_rst ? {SKEW_MAX{1'b0}} :
      {hist_valid_reg[SKEW_MAX-2:0], valid_reg[POS_Y]};

  always @(posedge clk) begin
    if (!rst_n) begin
      hist_valid_reg <= {SKEW_MAX{1'b0}};
    end else begin
      hist_valid_reg <= hist_valid_next;
    end
  end

  integer k;
  always @(posedge clk) begin
    hist_data_reg[0] <= y_data_reg;
    for (k = 1; k < SKEW_MAX; k = k + 1) begin
      hist_data_reg[k] <= hist_data_reg[k-1];
    end
  end

  // Select the skew tap
  // The register block refuses skews over 8. Every select code still names
  // a tap, and the codes above 8 repeat the oldest one.
  assign tap_valid[0] = valid_reg[POS_Y];
  assign tap_data[0]  = y_data_reg;

  genvar tap;
  generate
    for (tap = 1; tap < N_SEL; tap = tap + 1) begin : g_tap
      if (tap <= SKEW_MAX) begin : g_line
        assign tap_valid[tap] = hist_valid_reg[tap-1];
        assign tap_data[tap]  = hist_data_reg[tap-1];
      end else begin : g_last
        assign tap_valid[tap] = hist_valid_reg[SKEW_MAX-1];
        assign tap_data[tap]  = hist_data_reg[SKEW_MAX-1];
      end
    end
  endgenerate

  assign x_valid_next = tap_valid[skew_reg] & enable_reg & ~rx_rst;

  // Register the aligned sample
  always @(posedge clk) begin
    if (!rst_n) begin
      x_valid_reg  <= 1'b0;
      x_data_reg   <= {CPLX_W{1'b0}};
      miss_hit_reg <= 1'b0;
    end else begin
      x_valid_reg  <= x_valid_next;
      x_data_reg   <= x_valid_next ? tap_data[skew_reg] : {CPLX_W{1'b0}};
      miss_hit_reg <= any_next & enable_reg & ~x_valid_next;
    end
  end

  assign x_valid = x_valid_reg;
  assign x_data  = x_data_reg;

  // Register the counter clear before it fans out to the counters
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg <= 1'b0;
    end else begin
      clear_reg <= cnt_clr;
    end
  end

  // Count events
  assign cnt_hit[CNT_FS]   = fs_hit;
  assign cnt_hit[CNT_SAT]  = sat_hit_reg;
  assign cnt_hit[CNT_MISS] = miss_hit_reg;

  genvar cnt;
  generate
    for (cnt = 0; cnt < N_CNT; cnt = cnt + 1) begin : g_cnt
      reg [CNT_W-1:0] count_reg;

      always @(posedge clk) begin
        if (!rst_n || clear_reg) begin
          count_reg <= {CNT_W{1'b0}};
        end else if (cnt_hit[cnt] && count_reg != CNT_MAX) begin
          count_reg <= count_reg + 1'b1;
        end
      end

      assign cnt_value[cnt*CNT_W+:CNT_W] = count_reg;
    end
  endgenerate

  assign fs_cnt   = cnt_value[CNT_FS*CNT_W+:CNT_W];
  assign sat_cnt  = cnt_value[CNT_SAT*CNT_W+:CNT_W];
  assign miss_cnt = cnt_value[CNT_MISS*CNT_W+:CNT_W];

endmodule
