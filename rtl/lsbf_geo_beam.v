// Direction, Doppler and rate of each beam

`include "lsbf_defs.vh"

module lsbf_geo_beam #(
    parameter N_BEAM = 4
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               start,
    input  wire                               issue_valid,
    // The tag is sized for four beams, and smaller builds read only its low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `LSBF_GEO_BEAM_W-1:0] issue_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           `LSBF_DATA_W-1:0] vel_floor,
    input  wire [         `LSBF_GEO_OP_W-1:0] vel_square,
    input  wire [           `LSBF_DATA_W-1:0] rec_acc,
    input  wire [ `LSBF_CARRIER_W*N_BEAM-1:0] mast_carrier,
    input  wire [             `LSBF_DATA_W:0] doppler_gain,
    input  wire [        `LSBF_GEO_INV_W-1:0] inv_rate,
    input  wire [                        4:0] rate_msb,
    input  wire [                        4:0] ref_zeros,
    input  wire [               7*N_BEAM-1:0] beam_exp,
    input  wire [               2*N_BEAM-1:0] beam_jj,
    input  wire [`LSBF_GEO_MANT_W*N_BEAM-1:0] beam_dxn,
    input  wire [`LSBF_GEO_MANT_W*N_BEAM-1:0] beam_yn,
    input  wire                               recip_rsp_valid,
    input  wire [        `LSBF_GEO_INV_W-1:0] recip_rsp_value,
    output wire                               done,
    output wire [     `LSBF_DIR_W*N_BEAM-1:0] res_u,
    output wire [     `LSBF_DIR_W*N_BEAM-1:0] res_v,
    output wire [    `LSBF_DATA_W*N_BEAM-1:0] res_doppler,
    output wire [    `LSBF_DATA_W*N_BEAM-1:0] res_rate
);

  localparam TAG_W = N_BEAM > 1 ? $clog2(N_BEAM) : 1;
  localparam DATA_W = `LSBF_DATA_W;
  localparam OP_W = `LSBF_GEO_OP_W;
  localparam INV_W = `LSBF_GEO_INV_W;
  localparam MANT_W = `LSBF_GEO_MANT_W;
  localparam DIR_W = `LSBF_DIR_W;
  localparam CAR_W = `LSBF_CARRIER_W;
  localparam EXP_W = 7;
  localparam Q_W = 33;
  localparam GR_W = 32;
  localparam GRT_W = 31;
  localparam U_W = 32;
  localparam ACC_LOW_W = (OP_W + 1) / 2;

  // Square of the CORDIC gain of the range stage, K^2 2^30
  localparam signed [Q_W-1:0] GAIN_SQ_Q30 = 33'sd2911793853;

  localparam signed [OP_W-1:0] OP_MAX = {1'b0, {(OP_W - 1) {1'b1}}};
  localparam signed [OP_W-1:0] OP_MIN = {1'b1, {(OP_W - 1) {1'b0}}};
  localparam [U_W-1:0] UNIT_Q30 = 32'h4000_0000;

  // Parallel units share the valid and tag of a neighbour
  /* verilator lint_off UNUSEDSIGNAL */
  wire                round_v_out_valid;
  wire    [TAG_W-1:0] round_v_out_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  integer             b;
  localparam integer LAST_BEAM = N_BEAM - 1;
  localparam [TAG_W-1:0] LAST_TAG = LAST_BEAM[TAG_W-1:0];

  // Unpack the beams' normalized geometry
  wire signed [EXP_W-1:0] exp_arr[0:N_BEAM-1];
  wire [1:0] jj_arr[0:N_BEAM-1];
  wire signed [MANT_W-1:0] dxn_arr[0:N_BEAM-1];
  wire signed [MANT_W-1:0] yn_arr[0:N_BEAM-1];
  wire [TAG_W-1:0] issue_beam = issue_tag[TAG_W-1:0];

  genvar g;
  generate
    for (g = 0; g < N_BEAM; g = g + 1) begin : g_unpack
      assign exp_arr[g] = beam_exp[g*EXP_W+:EXP_W];
      assign jj_arr[g]  = beam_jj[2*g+:2];
      assign dxn_arr[g] = beam_dxn[g*MANT_W+:MANT_W];
      assign yn_arr[g]  = beam_yn[g*MANT_W+:MANT_W];
    end
  endgenerate

  // Scale the Doppler gain by each mast's carrier, and form the rate gain
  wire                    gr_prod_valid;
  wire [       TAG_W-1:0] gr_prod_tag;
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W+1+CAR_W:0] gr_product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                     gr_valid_reg;
  reg  [       TAG_W-1:0] gr_tag_reg;
  reg  [        GR_W-1:0] gr_reg;
  reg  [        GR_W-1:0] gr_arr         [0:N_BEAM-1];
  wire                    grt_prod_valid;
  wire [       TAG_W-1:0] grt_prod_tag;
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    GR_W+INV_W:0] grt_product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [       GRT_W-1:0] grt_arr        [0:N_BEAM-1];


  always @(posedge clk) begin
    if (!rst_n) begin
      gr_valid_reg <= 1'b0;
    end else begin
      gr_valid_reg <= gr_prod_valid;
    end
  end

  always @(posedge clk) begin
    gr_tag_reg <= gr_prod_tag;
    gr_reg     <= gr_product[17+:GR_W];
    if (gr_prod_valid) gr_arr[gr_prod_tag] <= gr_product[17+:GR_W];
  end


  always @(posedge clk) begin
    if (grt_prod_valid) grt_arr[grt_prod_tag] <= grt_product[25+:GRT_W];
  end

  // Put the gain back into the reciprocal of the range
  reg  [  TAG_W-1:0] rsp_tag_reg;
  wire               q_prod_valid;
  wire [  TAG_W-1:0] q_prod_tag;
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INV_W+Q_W:0] q_product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                q_valid_reg;
  reg  [  TAG_W-1:0] q_tag_reg;
  reg  [    Q_W-1:0] q_reg;
  reg  [    Q_W-1:0] q_arr        [0:N_BEAM-1];

  always @(posedge clk) begin
    if (!rst_n || start) begin
      rsp_tag_reg <= {TAG_W{1'b0}};
    end else if (recip_rsp_valid) begin
      rsp_tag_reg <= rsp_tag_reg + 1'b1;
    end
  end


  always @(posedge clk) begin
    if (!rst_n) begin
      q_valid_reg <= 1'b0;
    end else begin
      q_valid_reg <= q_prod_valid;
    end
  end

  always @(posedge clk) begin
    q_tag_reg <= q_prod_tag;
    q_reg     <= q_product[24+:Q_W];
    if (q_prod_valid) q_arr[q_prod_tag] <= q_product[24+:Q_W];
  end

  // Form the direction cosines in Q1.30
  wire                         u_prod_valid;
  wire        [     TAG_W-1:0] u_prod_tag;
  wire        [MANT_W+Q_W-1:0] u_product;
  wire        [MANT_W+Q_W-1:0] v_product;
  reg                          u_valid_reg;
  reg         [     TAG_W-1:0] u_tag_reg;
  reg signed  [       U_W-1:0] u_reg;
  reg signed  [       U_W-1:0] v_reg;
  wire        [           5:0] u_shift = 6'd28 + {4'd0, jj_arr[u_prod_tag]};
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MANT_W+Q_W-1:0] u_shifted = $signed(u_product) >>> u_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MANT_W+Q_W-1:0] v_shifted = $signed(v_product) >>> u_shift;
  /* verilator lint_on UNUSEDSIGNAL */



  always @(posedge clk) begin
    if (!rst_n) begin
      u_valid_reg <= 1'b0;
    end else begin
      u_valid_reg <= u_prod_valid;
    end
  end

  always @(posedge clk) begin
    u_tag_reg <= u_prod_tag;
    u_reg     <= u_shifted[U_W-1:0];
    v_reg     <= v_shifted[U_W-1:0];
  end

  // Round the cosines to Q1.14
  wire             u_out_valid;
  wire [TAG_W-1:0] u_out_tag;
  wire [DIR_W-1:0] u_out;
  wire [DIR_W-1:0] v_out;
  reg  [DIR_W-1:0] u_arr       [0:N_BEAM-1];
  reg  [DIR_W-1:0] v_arr       [0:N_BEAM-1];

  lsbf_geo_round #(
      .IN_W    (U_W),
      .OUT_W   (DIR_W),
      .SHIFT_W (5),
      .UNSIGNED(0),
      .TAG_W   (TAG_W)
  ) u_round_u (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (u_valid_reg),
      .in_tag   (u_tag_reg),
      .in_value (u_reg),
      .in_shift (5'd16),
      .out_valid(u_out_valid),
      .out_tag  (u_out_tag),
      .out_value(u_out)
  );

  lsbf_geo_round #(
      .IN_W    (U_W),
      .OUT_W   (DIR_W),
      .SHIFT_W (5),
      .UNSIGNED(0),
      .TAG_W   (TAG_W)
  ) u_round_v (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (u_valid_reg),
      .in_tag   (u_tag_reg),
      .in_value (v_reg),
      .in_shift (5'd16),
      .out_valid(round_v_out_valid),
      .out_tag  (round_v_out_tag),
      .out_value(v_out)
  );

  always @(posedge clk) begin
    if (u_out_valid) begin
      u_arr[u_out_tag] <= u_out;
      v_arr[u_out_tag] <= v_out;
    end
  end

  // Form the line-of-sight velocity, a u and 1 - u^2
  wire t1_prod_valid;
  wire [TAG_W-1:0] t1_prod_tag;
  wire [DATA_W+U_W-1:0] t1_product;
  wire [DATA_W+U_W-1:0] au_product;
  wire [2*U_W-1:0] u2_product;
  reg t1_valid_reg;
  reg [TAG_W-1:0] t1_tag_reg;
  reg signed [OP_W-1:0] t1_reg;
  reg signed [U_W-1:0] omu2_reg;
  reg signed [OP_W-1:0] au_arr[0:N_BEAM-1];
  wire signed [DATA_W+U_W-1:0] t1_shifted = $signed(t1_product) >>> 22;
  wire signed [DATA_W+U_W-1:0] au_shifted = $signed(au_product) >>> 28;
  wire signed [2*U_W-1:0] omu2_wide = $signed({2'b00, UNIT_Q30, 30'd0}) - $signed(u2_product);
  wire signed [2*U_W-1:0] omu2_shifted = omu2_wide >>> 30;




  always @(posedge clk) begin
    if (!rst_n) begin
      t1_valid_reg <= 1'b0;
    end else begin
      t1_valid_reg <= t1_prod_valid;
    end
  end

  always @(posedge clk) begin
    t1_tag_reg <= t1_prod_tag;
    if (t1_shifted > $signed({{(DATA_W + U_W - OP_W) {1'b0}}, OP_MAX})) t1_reg <= OP_MAX;
    else if (t1_shifted < $signed({{(DATA_W + U_W - OP_W) {1'b1}}, OP_MIN})) t1_reg <= OP_MIN;
    else t1_reg <= t1_shifted[OP_W-1:0];
    if (omu2_shifted < 0) omu2_reg <= {U_W{1'b0}};
    else omu2_reg <= omu2_shifted[U_W-1:0];
    if (t1_prod_valid) begin
      if (au_shifted > $signed({{(DATA_W + U_W - OP_W) {1'b0}}, OP_MAX}))
        au_arr[t1_prod_tag] <= OP_MAX;
      else if (au_shifted < $signed({{(DATA_W + U_W - OP_W) {1'b1}}, OP_MIN}))
        au_arr[t1_prod_tag] <= OP_MIN;
      else au_arr[t1_prod_tag] <= au_shifted[OP_W-1:0];
    end
  end

  // Scale to the Doppler word
  wire                 dop_prod_valid;
  wire [    TAG_W-1:0] dop_prod_tag;
  wire [OP_W+GR_W-1:0] dop_product;
  wire                 dop_out_valid;
  wire [    TAG_W-1:0] dop_out_tag;
  wire [   DATA_W-1:0] dop_out;
  reg  [   DATA_W-1:0] dop_arr                               [0:N_BEAM-1];
  wire [          5:0] dop_shift = 6'd48 - {1'b0, ref_zeros};


  lsbf_geo_round #(
      .IN_W    (OP_W + GR_W),
      .OUT_W   (DATA_W),
      .SHIFT_W (6),
      .UNSIGNED(0),
      .TAG_W   (TAG_W)
  ) u_round_dop (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dop_prod_valid),
      .in_tag   (dop_prod_tag),
      .in_value (dop_product),
      .in_shift (dop_shift),
      .out_valid(dop_out_valid),
      .out_tag  (dop_out_tag),
      .out_value(dop_out)
  );

  always @(posedge clk) begin
    if (dop_out_valid) dop_arr[dop_out_tag] <= dop_out;
  end

  // Form the curvature term v^2 (1 - u^2) / r in 2^-18 m/s^2
  wire                       s2_prod_valid;
  wire        [   TAG_W-1:0] s2_prod_tag;
  wire        [OP_W+U_W-1:0] s2_product;
  reg                        sq_valid_reg;
  reg         [   TAG_W-1:0] sq_tag_reg;
  reg signed  [    OP_W-1:0] sq_reg;
  wire signed [OP_W+U_W-1:0] s2_shifted = $signed(s2_product) >>> 30;
  wire                       s3_prod_valid;
  wire        [   TAG_W-1:0] s3_prod_tag;
  wire        [OP_W+Q_W-1:0] s3_product;
  wire signed [     EXP_W:0] s3_exp = {exp_arr[s3_prod_tag][EXP_W-1], exp_arr[s3_prod_tag]};
  // Only the bits in range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [     EXP_W:0] term_shift = 8'sd32 + $signed({6'd0, jj_arr[s3_prod_tag]}) + s3_exp;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       term_valid;
  wire        [   TAG_W-1:0] term_tag;
  wire signed [    OP_W-1:0] term;


  always @(posedge clk) begin
    if (!rst_n) begin
      sq_valid_reg <= 1'b0;
    end else begin
      sq_valid_reg <= s2_prod_valid;
    end
  end

  always @(posedge clk) begin
    sq_tag_reg <= s2_prod_tag;
    if (s2_shifted > $signed({{U_W{1'b0}}, OP_MAX})) sq_reg <= OP_MAX;
    else sq_reg <= s2_shifted[OP_W-1:0];
  end


  lsbf_geo_round #(
      .IN_W    (OP_W + Q_W),
      .OUT_W   (OP_W),
      .SHIFT_W (6),
      .UNSIGNED(0),
      .TAG_W   (TAG_W)
  ) u_round_term (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s3_prod_valid),
      .in_tag   (s3_prod_tag),
      .in_value (s3_product),
      .in_shift (term_shift[5:0]),
      .out_valid(term_valid),
      .out_tag  (term_tag),
      .out_value(term)
  );

  // Subtract the curvature from a u, then scale to the rate word
  reg acc_valid_reg;
  reg [TAG_W-1:0] acc_tag_reg;
  reg signed [OP_W-1:0] acc_reg;
  // Subtract in halves, the upper half picked by the borrow of the lower one
  wire signed [OP_W:0] au_term = {au_arr[term_tag][OP_W-1], au_arr[term_tag]};
  wire signed [OP_W:0] term_wide = {term[OP_W-1], term};
  wire [ACC_LOW_W:0] acc_low = {1'b0, au_term[ACC_LOW_W-1:0]} - {1'b0, term_wide[ACC_LOW_W-1:0]};
  (* keep *) wire [OP_W-ACC_LOW_W:0] acc_high = au_term[OP_W:ACC_LOW_W] - term_wide[OP_W:ACC_LOW_W];
  (* keep *) wire [OP_W-ACC_LOW_W:0] acc_high_borrow = au_term[OP_W:ACC_LOW_W] -
      term_wide[OP_W:ACC_LOW_W] - 1'b1;
  wire signed [OP_W:0] acc_wide = {
    acc_low[ACC_LOW_W] ? acc_high_borrow : acc_high, acc_low[ACC_LOW_W-1:0]
  };
  wire rate_prod_valid;
  wire [TAG_W-1:0] rate_prod_tag;
  wire [OP_W+GRT_W-1:0] rate_product;
  wire signed [7:0] rate_shift_wide = 8'sd17 + $signed(
      {3'd0, rate_msb}
  ) - $signed(
      {3'd0, ref_zeros}
  );
  wire [5:0] rate_shift = rate_shift_wide < 0 ? 6'd0 : rate_shift_wide[5:0];
  wire rate_out_valid;
  wire [TAG_W-1:0] rate_out_tag;
  wire [DATA_W-1:0] rate_out;
  reg [DATA_W-1:0] rate_arr[0:N_BEAM-1];
  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_valid_reg <= 1'b0;
    end else begin
      acc_valid_reg <= term_valid;
    end
  end

  always @(posedge clk) begin
    acc_tag_reg <= term_tag;
    // Saturate by the two top bits, the same test as a compare with the limits
    if (acc_wide[OP_W] != acc_wide[OP_W-1]) acc_reg <= acc_wide[OP_W] ? OP_MIN : OP_MAX;
    else acc_reg <= acc_wide[OP_W-1:0];
  end


  lsbf_geo_round #(
      .IN_W    (OP_W + GRT_W),
      .OUT_W   (DATA_W),
      .SHIFT_W (6),
      .UNSIGNED(0),
      .TAG_W   (TAG_W)
  ) u_round_rate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rate_prod_valid),
      .in_tag   (rate_prod_tag),
      .in_value (rate_product),
      .in_shift (rate_shift),
      .out_valid(rate_out_valid),
      .out_tag  (rate_out_tag),
      .out_value(rate_out)
  );

  always @(posedge clk) begin
    if (rate_out_valid) rate_arr[rate_out_tag] <= rate_out;
  end

  // Finish with the rate of the last beam
  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= rate_out_valid && rate_out_tag == LAST_TAG;
    end
  end


  // Share three multipliers among the steps, which the pipeline keeps apart
  localparam SH_W = 34;
  localparam N_FIRST = 7;
  localparam N_SECOND = 4;

  wire [    SH_W-1:0] gr_a = {1'b0, doppler_gain};
  wire [    SH_W-1:0] gr_b = {{(SH_W - CAR_W) {1'b0}}, mast_carrier[issue_beam*CAR_W+:CAR_W]};
  wire [    SH_W-1:0] q_a = {{(SH_W - INV_W) {1'b0}}, recip_rsp_value};
  wire [    SH_W-1:0] q_b = {1'b0, GAIN_SQ_Q30};
  wire [    SH_W-1:0] u_a = {{(SH_W - MANT_W) {dxn_arr[q_tag_reg][MANT_W-1]}}, dxn_arr[q_tag_reg]};
  wire [    SH_W-1:0] q_wide = {{(SH_W - Q_W) {1'b0}}, q_reg};
  wire [    SH_W-1:0] vel_wide = {{(SH_W - DATA_W) {vel_floor[DATA_W-1]}}, vel_floor};
  wire [    SH_W-1:0] u_wide = {{(SH_W - U_W) {u_reg[U_W-1]}}, u_reg};
  wire [    GR_W-1:0] dop_gain = gr_arr[t1_tag_reg];
  wire [    SH_W-1:0] dop_b = {{(SH_W - GR_W) {dop_gain[GR_W-1]}}, dop_gain};
  wire [     Q_W-1:0] s3_q = q_arr[sq_tag_reg];
  wire [    SH_W-1:0] s3_b = {{(SH_W - Q_W) {s3_q[Q_W-1]}}, s3_q};
  wire [   GRT_W-1:0] rate_gain = grt_arr[acc_tag_reg];
  wire [    SH_W-1:0] rate_b = {{(SH_W - GRT_W) {rate_gain[GRT_W-1]}}, rate_gain};
  wire [    SH_W-1:0] grt_a = {{(SH_W - GR_W) {gr_reg[GR_W-1]}}, gr_reg};
  wire [    SH_W-1:0] grt_b = {{(SH_W - INV_W) {1'b0}}, inv_rate};
  wire [    SH_W-1:0] v_a = {{(SH_W - MANT_W) {yn_arr[q_tag_reg][MANT_W-1]}}, yn_arr[q_tag_reg]};
  wire [    SH_W-1:0] acc_wide_in = {{(SH_W - DATA_W) {rec_acc[DATA_W-1]}}, rec_acc};
  wire [    SH_W-1:0] omu2_wide_in = {{(SH_W - U_W) {omu2_reg[U_W-1]}}, omu2_reg};

  // Steps launched together take the valid and tag of one of them, and each
  // keeps only the product bits of its own operand widths
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ N_FIRST-1:0] first_valid;
  wire [   TAG_W-1:0] first_tag;
  wire [  2*SH_W-1:0] first_product;
  wire [N_SECOND-1:0] second_valid;
  wire [   TAG_W-1:0] second_tag;
  wire [  2*SH_W-1:0] second_product;
  wire                third_valid;
  wire [   TAG_W-1:0] third_tag;
  wire [  2*SH_W-1:0] third_product;
  /* verilator lint_on UNUSEDSIGNAL */

  lsbf_geo_mul_share #(
      .N_OP (N_FIRST),
      .TAG_W(TAG_W)
  ) u_mul_first (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid({
        acc_valid_reg,
        sq_valid_reg,
        t1_valid_reg,
        u_valid_reg,
        q_valid_reg,
        recip_rsp_valid,
        issue_valid
      }),
      .req_tag({
        acc_tag_reg, sq_tag_reg, t1_tag_reg, u_tag_reg, q_tag_reg, rsp_tag_reg, issue_beam
      }),
      .req_a({acc_reg, sq_reg, t1_reg, vel_wide, u_a, q_a, gr_a}),
      .req_b({rate_b, s3_b, dop_b, u_wide, q_wide, q_b, gr_b}),
      .out_valid(first_valid),
      .out_tag(first_tag),
      .out_product(first_product)
  );

  lsbf_geo_mul_share #(
      .N_OP (N_SECOND),
      .TAG_W(TAG_W)
  ) u_mul_second (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  ({t1_valid_reg, u_valid_reg, q_valid_reg, gr_valid_reg}),
      .req_tag    ({t1_tag_reg, u_tag_reg, q_tag_reg, gr_tag_reg}),
      .req_a      ({vel_square, acc_wide_in, v_a, grt_a}),
      .req_b      ({omu2_wide_in, u_wide, q_wide, grt_b}),
      .out_valid  (second_valid),
      .out_tag    (second_tag),
      .out_product(second_product)
  );

  lsbf_geo_mul_share #(
      .N_OP (1),
      .TAG_W(TAG_W)
  ) u_mul_third (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (u_valid_reg),
      .req_tag    (u_tag_reg),
      .req_a      (u_wide),
      .req_b      (u_wide),
      .out_valid  (third_valid),
      .out_tag    (third_tag),
      .out_product(third_product)
  );

  // Hand each result to its step
  assign gr_prod_valid   = first_valid[0];
  assign gr_prod_tag     = first_tag;
  assign gr_product      = first_product[DATA_W+1+CAR_W:0];
  assign q_prod_valid    = first_valid[1];
  assign q_prod_tag      = first_tag;
  assign q_product       = first_product[INV_W+Q_W:0];
  assign u_prod_valid    = first_valid[2];
  assign u_prod_tag      = first_tag;
  assign u_product       = first_product[MANT_W+Q_W-1:0];
  assign t1_prod_valid   = first_valid[3];
  assign t1_prod_tag     = first_tag;
  assign t1_product      = first_product[DATA_W+U_W-1:0];
  assign dop_prod_valid  = first_valid[4];
  assign dop_prod_tag    = first_tag;
  assign dop_product     = first_product[OP_W+GR_W-1:0];
  assign s3_prod_valid   = first_valid[5];
  assign s3_prod_tag     = first_tag;
  assign s3_product      = first_product[OP_W+Q_W-1:0];
  assign rate_prod_valid = first_valid[6];
  assign rate_prod_tag   = first_tag;
  assign rate_product    = first_product[OP_W+GRT_W-1:0];
  assign grt_prod_valid  = second_valid[0];
  assign grt_prod_tag    = second_tag;
  assign grt_product     = second_product[GR_W+INV_W:0];
  assign v_product       = second_product[MANT_W+Q_W-1:0];
  assign au_product      = second_product[DATA_W+U_W-1:0];
  assign s2_prod_valid   = second_valid[3];
  assign s2_prod_tag     = second_tag;
  assign s2_product      = second_product[OP_W+U_W-1:0];
  assign u2_product      = third_product[2*U_W-1:0];

  // Flatten the results
  reg [ DIR_W*N_BEAM-1:0] u_flat;
  reg [ DIR_W*N_BEAM-1:0] v_flat;
  reg [DATA_W*N_BEAM-1:0] dop_flat;
  reg [DATA_W*N_BEAM-1:0] rate_flat;

  always @* begin
    for (b = 0; b < N_BEAM; b = b + 1) begin
      u_flat[b*DIR_W+:DIR_W]      = u_arr[b];
      v_flat[b*DIR_W+:DIR_W]      = v_arr[b];
      dop_flat[b*DATA_W+:DATA_W]  = dop_arr[b];
      rate_flat[b*DATA_W+:DATA_W] = rate_arr[b];
    end
  end

  assign done        = done_reg;
  assign res_u       = u_flat;
  assign res_v       = v_flat;
  assign res_doppler = dop_flat;
  assign res_rate    = rate_flat;

endmodule
