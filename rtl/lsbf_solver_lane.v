// Lane pipeline of the triangular solves

module lsbf_solver_lane #(
    parameter N_ELEM  = 16,
    parameter N_BEAM  = 4,
    parameter MANT_W  = 24,
    parameter ENGINES = 8,
    parameter BLK     = 17,
    parameter LANES   = 1,
    parameter BEAM_W  = 2,
    parameter ELEM_W  = 4,
    parameter IDX_W   = 5,
    parameter CELL_W  = 8,
    parameter VW      = 66,
    parameter ACC_W   = 68,
    parameter Q_W     = 96,
    parameter RECIP_W = 24
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_rst,

    input wire              issue,
    input wire [BEAM_W-1:0] issue_beam,
    input wire [       1:0] issue_op,
    input wire [ELEM_W-1:0] issue_index,
    input wire [ IDX_W-1:0] issue_chunk,
    input wire [CELL_W-1:0] issue_row_cell,

    output wire [                   ENGINES-1:0] sv_rd_en,
    output wire [ENGINES*$clog2(N_BEAM*BLK)-1:0] sv_rd_addr,
    input  wire [          ENGINES*2*MANT_W-1:0] sv_rd_data,

    output wire [        BEAM_W-1:0] vec_rd_beam,
    output wire [        ELEM_W-1:0] vec_rd_index,
    output wire [  LANES*ELEM_W-1:0] vec_rd_elem,
    input  wire [      2*MANT_W-1:0] vec_rd_scalar,
    input  wire [               7:0] vec_rd_scalar_exp,
    input  wire [LANES*2*MANT_W-1:0] vec_rd_value,
    input  wire [       LANES*8-1:0] vec_rd_exp,
    input  wire [           Q_W-1:0] q_value,
    input  wire [      2*MANT_W-1:0] h_value,

    output wire              diag_valid,
    output wire [BEAM_W-1:0] diag_beam,
    output wire [MANT_W-1:0] diag_h_mag,

    output wire                    axpy_valid,
    output wire [      BEAM_W-1:0] axpy_beam,
    output wire [LANES*ELEM_W-1:0] axpy_elem,
    output wire [       LANES-1:0] axpy_live,
    output wire [    LANES*VW-1:0] axpy_re,
    output wire [    LANES*VW-1:0] axpy_im,

    output wire              dot_valid,
    output wire [BEAM_W-1:0] dot_beam,
    output wire [ ACC_W-1:0] dot_re,
    output wire [ ACC_W-1:0] dot_im,

    output wire              recip_valid,
    output wire [BEAM_W-1:0] recip_beam,
    output wire [ELEM_W-1:0] recip_index,
    output wire              recip_q,
    output wire              recip_zero,
    output wire [       4:0] recip_lead,
    output wire [ RECIP_W:0] recip_value
);

  localparam N = N_ELEM;
  localparam ADDR_W = $clog2(N_BEAM * BLK);
  localparam LOG_E = $clog2(ENGINES);
  localparam ENGINE_W = ENGINES > 1 ? LOG_E : 1;
  localparam CPLX_W = 2 * MANT_W;
  localparam RECIP_LAT = RECIP_W + 1;
  localparam SIDE_W = BEAM_W + ELEM_W + 1 + 1 + 5;
  // Fraction bits of the forward residual and the dot sums
  localparam signed [8:0] H_FRAC = 9'sd16;
  localparam signed [8:0] A_FRAC = 9'sd16;
  localparam [IDX_W-1:0] N_IDX = N[IDX_W-1:0];
  localparam [ADDR_W-1:0] BLK_A = BLK[ADDR_W-1:0];

  localparam [1:0] LANE_DIAG = 2'd0;
  localparam [1:0] LANE_AXPY = 2'd1;
  localparam [1:0] LANE_DOT = 2'd2;
  localparam [1:0] LANE_QREC = 2'd3;

  `include "lsbf_lead.vh"

  // Shift left by a signed amount, arithmetic to the right
  function [ACC_W-1:0] shift_signed;
    input [ACC_W-1:0] value;
    input signed [8:0] amount;
    begin
      if (amount[8]) shift_signed = $signed(value) >>> (-amount);
      else shift_signed = value << amount;
    end
  endfunction

  function signed [ACC_W-1:0] wide_product;
    input [2*MANT_W-1:0] product;
    begin
      wide_product = {{(ACC_W - 2 * MANT_W) {product[2*MANT_W-1]}}, product};
    end
  endfunction

  // Bank address of a beam's cell
  function [ADDR_W-1:0] beam_base;
    input [BEAM_W-1:0] beam;
    integer k;
    begin
      beam_base = {ADDR_W{1'b0}};
      for (k = 0; k < N_BEAM; k = k + 1) if (k[BEAM_W-1:0] < beam) beam_base = beam_base + BLK_A;
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function [ADDR_W-1:0] cell_slot;
    input [CELL_W-1:0] cell_index;
    reg [CELL_W+ADDR_W-1:0] slot;
    begin
      // A slot number is below the bank depth, so its upper bits are zero
      slot = {{ADDR_W{1'b0}}, cell_index} >> LOG_E;
      cell_slot = slot[ADDR_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [CELL_W-1:0] issue_cell = issue_op == LANE_DIAG ? issue_row_cell :
      issue_row_cell + {{(CELL_W - IDX_W) {1'b0}}, issue_chunk} -
      {{(CELL_W - ELEM_W) {1'b0}}, issue_index};
  wire issue_reads = issue && issue_op != LANE_QREC;

  // Issue the triangle reads of the granted operation
  reg [ENGINES-1:0] rd_en_comb;
  reg [ADDR_W-1:0] rd_addr_comb[0:ENGINES-1];
  reg [ENGINE_W-1:0] issue_bank[0:LANES-1];
  reg [LANES-1:0] issue_live;
  integer lane;
  integer engine;
  reg [CELL_W-1:0] cell_of_lane;

  always @(*) begin
    rd_en_comb = {ENGINES{1'b0}};
    for (engine = 0; engine < ENGINES; engine = engine + 1) rd_addr_comb[engine] = {ADDR_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      cell_of_lane = issue_cell + lane[CELL_W-1:0];
      issue_bank[lane] = ENGINES > 1 ? cell_of_lane[ENGINE_W-1:0] : {ENGINE_W{1'b0}};
      issue_live[lane] = issue_op == LANE_DIAG ? lane == 0 : issue_chunk + lane[IDX_W-1:0] < N_IDX;
      if (issue_reads && issue_live[lane]) begin
        rd_en_comb[issue_bank[lane]]   = 1'b1;
        rd_addr_comb[issue_bank[lane]] = beam_base(issue_beam) + cell_slot(cell_of_lane);
      end
    end
  end

  genvar ge;
  generate
    for (ge = 0; ge < ENGINES; ge = ge + 1) begin : g_rd
      assign sv_rd_addr[ge*ADDR_W+:ADDR_W] = rd_addr_comb[ge];
    end
  endgenerate

  assign sv_rd_en = rd_en_comb;

  // Stage 1: triangle data arrives
  reg l1_valid;
  reg [1:0] l1_op;
  reg [BEAM_W-1:0] l1_beam;
  reg [ELEM_W-1:0] l1_index;
  reg [IDX_W-1:0] l1_chunk;
  reg [LANES-1:0] l1_live;
  reg [ENGINE_W-1:0] l1_bank[0:LANES-1];

  always @(posedge clk) begin
    l1_op    <= issue_op;
    l1_beam  <= issue_beam;
    l1_index <= issue_index;
    l1_chunk <= issue_chunk;
    l1_live  <= issue_live;
    for (lane = 0; lane < LANES; lane = lane + 1) l1_bank[lane] <= issue_bank[lane];
  end

  // Element of each lane
  wire [ IDX_W-1:0] l1_lane_sum [0:LANES-1];
  wire [ELEM_W-1:0] l1_lane_elem[0:LANES-1];

  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane_elem
      localparam [IDX_W-1:0] LANE_OFFSET = gl[IDX_W-1:0];
      assign l1_lane_sum[gl] = l1_chunk + LANE_OFFSET;
      assign l1_lane_elem[gl] = l1_lane_sum[gl][ELEM_W-1:0];
      assign vec_rd_elem[gl*ELEM_W+:ELEM_W] = l1_lane_elem[gl];
    end
  endgenerate

  assign vec_rd_beam  = l1_beam;
  assign vec_rd_index = l1_index;

  // Stage 2: operands, with the multiplier input chosen here so that the
  // product stage starts from a register
  reg l2_valid;
  reg [1:0] l2_op;
  reg [BEAM_W-1:0] l2_beam;
  reg [ELEM_W-1:0] l2_index;
  reg [ELEM_W-1:0] l2_elem[0:LANES-1];
  reg [LANES-1:0] l2_live;
  reg [CPLX_W-1:0] l2_t[0:LANES-1];
  reg [CPLX_W-1:0] l2_m[0:LANES-1];
  reg signed [8:0] l2_shift[0:LANES-1];
  reg [Q_W-1:0] l2_norm_value;
  reg [MANT_W-1:0] l2_h_mag;

  wire [MANT_W-1:0] l1_diag_t = sv_rd_data[l1_bank[0]*CPLX_W+:MANT_W];
  wire signed [7:0] l1_scalar_exp = vec_rd_scalar_exp;

  always @(posedge clk) begin
    l2_op    <= l1_op;
    l2_beam  <= l1_beam;
    l2_index <= l1_index;
    l2_live  <= l1_live;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      l2_t[lane]    <= sv_rd_data[l1_bank[lane]*CPLX_W+:CPLX_W];
      l2_elem[lane] <= l1_lane_elem[lane];
      if (l1_op == LANE_AXPY) begin
        l2_m[lane]     <= vec_rd_scalar;
        l2_shift[lane] <= {l1_scalar_exp[7], l1_scalar_exp} + H_FRAC;
      end else if (l1_lane_sum[lane] < N_IDX) begin
        l2_m[lane] <= vec_rd_value[lane*CPLX_W+:CPLX_W];
        l2_shift[lane] <= {vec_rd_exp[lane*8+7], vec_rd_exp[lane*8+:8]} + A_FRAC;
      end else begin
        l2_m[lane]     <= {CPLX_W{1'b0}};
        l2_shift[lane] <= A_FRAC;
      end
    end
    l2_norm_value <= l1_op == LANE_QREC ? q_value : {{(Q_W - MANT_W) {1'b0}}, l1_diag_t};
    l2_h_mag <= (h_value[MANT_W-1:0] ^ {MANT_W{h_value[MANT_W-1]}}) |
        (h_value[CPLX_W-1:MANT_W] ^ {MANT_W{h_value[CPLX_W-1]}});
  end

  // Stage 3: products of every lane
  reg l3_valid;
  reg [1:0] l3_op;
  reg [BEAM_W-1:0] l3_beam;
  reg [ELEM_W-1:0] l3_index;
  reg [ELEM_W-1:0] l3_elem[0:LANES-1];
  reg [LANES-1:0] l3_live;
  reg signed [2*MANT_W-1:0] l3_prod_rr[0:LANES-1];
  reg signed [2*MANT_W-1:0] l3_prod_ii[0:LANES-1];
  reg signed [2*MANT_W-1:0] l3_prod_ri[0:LANES-1];
  reg signed [2*MANT_W-1:0] l3_prod_ir[0:LANES-1];
  reg [Q_W-1:0] l3_norm_value;
  reg [6:0] l3_norm_lead;
  reg signed [8:0] l3_shift[0:LANES-1];

  always @(posedge clk) begin
    l3_op    <= l2_op;
    l3_beam  <= l2_beam;
    l3_index <= l2_index;
    l3_live  <= l2_live;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      l3_elem[lane] <= l2_elem[lane];
      l3_shift[lane] <= l2_shift[lane];
      l3_prod_rr[lane] <= $signed(l2_t[lane][MANT_W-1:0]) * $signed(l2_m[lane][MANT_W-1:0]);
      l3_prod_ii[lane] <= $signed(
          l2_t[lane][CPLX_W-1:MANT_W]
      ) * $signed(
          l2_m[lane][CPLX_W-1:MANT_W]
      );
      l3_prod_ri[lane] <= $signed(l2_t[lane][MANT_W-1:0]) * $signed(l2_m[lane][CPLX_W-1:MANT_W]);
      l3_prod_ir[lane] <= $signed(l2_t[lane][CPLX_W-1:MANT_W]) * $signed(l2_m[lane][MANT_W-1:0]);
    end
    l3_norm_value <= l2_norm_value;
    l3_norm_lead  <= lead128({{(128 - Q_W) {1'b0}}, l2_norm_value});
  end

  // Stage 4: complex products, conj(T) y for the forward step and T u for
  // the backward one
  reg l4_valid;
  reg [1:0] l4_op;
  reg [BEAM_W-1:0] l4_beam;
  reg [ELEM_W-1:0] l4_elem[0:LANES-1];
  reg [LANES-1:0] l4_live;
  reg signed [ACC_W-1:0] l4_re[0:LANES-1];
  reg signed [ACC_W-1:0] l4_im[0:LANES-1];
  reg signed [8:0] l4_shift[0:LANES-1];

  always @(posedge clk) begin
    l4_op   <= l3_op;
    l4_beam <= l3_beam;
    l4_live <= l3_live;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      l4_elem[lane]  <= l3_elem[lane];
      l4_shift[lane] <= l3_shift[lane];
      if (!l3_live[lane]) begin
        l4_re[lane] <= {ACC_W{1'b0}};
        l4_im[lane] <= {ACC_W{1'b0}};
      end else if (l3_op == LANE_AXPY) begin
        l4_re[lane] <= wide_product(l3_prod_rr[lane]) + wide_product(l3_prod_ii[lane]);
        l4_im[lane] <= wide_product(l3_prod_ri[lane]) - wide_product(l3_prod_ir[lane]);
      end else begin
        l4_re[lane] <= wide_product(l3_prod_rr[lane]) - wide_product(l3_prod_ii[lane]);
        l4_im[lane] <= wide_product(l3_prod_ri[lane]) + wide_product(l3_prod_ir[lane]);
      end
    end
  end

  // Stage 5: bring each product to the fixed scale of its target
  reg l5_valid;
  reg [1:0] l5_op;
  reg [BEAM_W-1:0] l5_beam;
  reg [ELEM_W-1:0] l5_elem[0:LANES-1];
  reg [LANES-1:0] l5_live;
  reg signed [ACC_W-1:0] l5_re[0:LANES-1];
  reg signed [ACC_W-1:0] l5_im[0:LANES-1];

  always @(posedge clk) begin
    l5_op   <= l4_op;
    l5_beam <= l4_beam;
    l5_live <= l4_live;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      l5_elem[lane] <= l4_elem[lane];
      l5_re[lane]   <= shift_signed(l4_re[lane], l4_shift[lane]);
      l5_im[lane]   <= shift_signed(l4_im[lane], l4_shift[lane]);
    end
  end

  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_axpy
      assign axpy_elem[gl*ELEM_W+:ELEM_W] = l5_elem[gl];
      assign axpy_re[gl*VW+:VW] = l5_re[gl][VW-1:0];
      assign axpy_im[gl*VW+:VW] = l5_im[gl][VW-1:0];
    end
  endgenerate

  assign axpy_valid = l5_valid && l5_op == LANE_AXPY;
  assign axpy_beam  = l5_beam;
  assign axpy_live  = l5_live;

  // Stages 6 and 7: lane sums of the dot product
  reg l6_valid;
  reg [BEAM_W-1:0] l6_beam;
  reg signed [ACC_W-1:0] l6_re[0:1];
  reg signed [ACC_W-1:0] l6_im[0:1];
  reg l7_valid;
  reg [BEAM_W-1:0] l7_beam;
  reg signed [ACC_W-1:0] l7_re;
  reg signed [ACC_W-1:0] l7_im;

  always @(posedge clk) begin
    l6_beam <= l5_beam;
    l6_re[0] <= l5_re[0] + (LANES > 1 ? l5_re[LANES>1?1 : 0] : {ACC_W{1'b0}});
    l6_im[0] <= l5_im[0] + (LANES > 1 ? l5_im[LANES>1?1 : 0] : {ACC_W{1'b0}});
    l6_re[1] <= LANES > 3 ? l5_re[LANES>3?2:0] + l5_re[LANES>3?3:0] :
        (LANES > 2 ? l5_re[LANES>2?2:0] : {ACC_W{1'b0}});
    l6_im[1] <= LANES > 3 ? l5_im[LANES>3?2:0] + l5_im[LANES>3?3:0] :
        (LANES > 2 ? l5_im[LANES>2?2:0] : {ACC_W{1'b0}});
    l7_beam <= l6_beam;
    l7_re <= l6_re[0] + l6_re[1];
    l7_im <= l6_im[0] + l6_im[1];
  end

  assign dot_valid = l7_valid;
  assign dot_beam  = l7_beam;
  assign dot_re    = l7_re;
  assign dot_im    = l7_im;

  assign diag_valid = l2_valid && l2_op == LANE_DIAG;
  assign diag_beam  = l2_beam;
  assign diag_h_mag = l2_h_mag;

  // Reciprocal of a diagonal or of q
  reg recip_in_valid;
  reg [RECIP_W-1:0] recip_in_value;
  reg [BEAM_W-1:0] recip_in_beam;
  reg [ELEM_W-1:0] recip_in_index;
  reg recip_in_q;
  reg recip_in_zero;
  reg [4:0] recip_in_lead;
  wire [SIDE_W-1:0] recip_out_side;
  // Only the leading bits of the aligned value enter the reciprocal
  /* verilator lint_off UNUSEDSIGNAL */
  wire [Q_W-1:0] norm_aligned = l3_norm_value << (7'd95 - l3_norm_lead);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    recip_in_value <= norm_aligned[Q_W-1:Q_W-RECIP_W];
    recip_in_beam  <= l3_beam;
    recip_in_index <= l3_index;
    recip_in_q     <= l3_op == LANE_QREC;
    recip_in_zero  <= l3_norm_value == {Q_W{1'b0}};
    recip_in_lead  <= l3_norm_lead[4:0];
  end

  // Clear the reciprocal's valid chain in a control-plane reset as well, so
  // that no result of a cleared solve lands after the reset
  lsbf_recip #(
      .W(RECIP_W)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n && !ctl_rst),
      .in_valid (recip_in_valid),
      .in_value (recip_in_value),
      .out_valid(recip_valid),
      .out_value(recip_value)
  );

  lsbf_delay #(
      .WIDTH(SIDE_W),
      .DEPTH(RECIP_LAT),
      .RESET(0)
  ) u_recip_side (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({recip_in_beam, recip_in_index, recip_in_q, recip_in_zero, recip_in_lead}),
      .out_data(recip_out_side)
  );

  assign recip_beam  = recip_out_side[ELEM_W+BEAM_W+6:ELEM_W+7];
  assign recip_index = recip_out_side[ELEM_W+6:7];
  assign recip_q     = recip_out_side[6];
  assign recip_zero  = recip_out_side[5];
  assign recip_lead  = recip_out_side[4:0];

  // Valid bits
  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      l1_valid       <= 1'b0;
      l2_valid       <= 1'b0;
      l3_valid       <= 1'b0;
      l4_valid       <= 1'b0;
      l5_valid       <= 1'b0;
      l6_valid       <= 1'b0;
      l7_valid       <= 1'b0;
      recip_in_valid <= 1'b0;
    end else begin
      l1_valid       <= issue;
      l2_valid       <= l1_valid;
      l3_valid       <= l2_valid;
      l4_valid       <= l3_valid && (l3_op == LANE_AXPY || l3_op == LANE_DOT);
      l5_valid       <= l4_valid;
      l6_valid       <= l5_valid && l5_op == LANE_DOT;
      l7_valid       <= l6_valid;
      recip_in_valid <= l3_valid && (l3_op == LANE_DIAG || l3_op == LANE_QREC);
    end
  end

endmodule
