// Triangular solves and normalization

`include "lsbf_defs.vh"

module lsbf_solver_solve #(
    parameter N_ELEM  = 16,
    parameter N_BEAM  = 4,
    parameter MANT_W  = 24,
    parameter ENGINES = 8,
    parameter BLK     = 17,
    parameter LANES   = 1,
    parameter QR_LAT  = 55
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_rst,

    input wire [N_BEAM-1:0] start_mask,

    input wire [N_BEAM*N_ELEM*`LSBF_MANT_CPLX_W-1:0] h_flat,
    input wire [             N_BEAM*`LSBF_EXP_W-1:0] h_exp,
    input wire [            N_BEAM*`LSBF_EREF_W-1:0] e_ref,
    input wire [             N_BEAM*`LSBF_QTH_W-1:0] beam_q_thresh,
    input wire [                       N_BEAM*7-1:0] beam_shift,
    input wire [                  N_BEAM*MANT_W-1:0] beam_diag,

    input  wire                                  rd_busy,
    output wire [                   ENGINES-1:0] sv_rd_en,
    output wire [ENGINES*$clog2(N_BEAM*BLK)-1:0] sv_rd_addr,
    input  wire [          ENGINES*2*MANT_W-1:0] sv_rd_data,

    output wire                                       sol_valid,
    output wire [                                1:0] sol_beam,
    output wire                                       sol_fallback,
    output wire                                       sol_weak,
    output wire [N_BEAM*N_ELEM*`LSBF_MANT_CPLX_W-1:0] w_flat,
    output wire [             N_BEAM*`LSBF_EXP_W-1:0] w_exp
);

  localparam N = N_ELEM;
  localparam CELLS = N * (N + 1) / 2;
  localparam CELL_W = $clog2(CELLS + LANES + 1);
  localparam IDX_W = $clog2(N + LANES + 1);
  localparam ADDR_W = $clog2(N_BEAM * BLK);
  localparam LOG_E = $clog2(ENGINES);
  localparam ENGINE_W = ENGINES > 1 ? LOG_E : 1;
  localparam CPLX_W = 2 * MANT_W;
  localparam VW = 66;
  localparam ACC_W = 68;
  localparam Q_W = 96;
  localparam EXP_POS = VW + MANT_W;
  // Fraction bits of the forward residual, the dot sums and q
  localparam signed [8:0] H_FRAC = 9'sd16;
  localparam signed [8:0] A_FRAC = 9'sd16;
  localparam signed [8:0] Q_FRAC = 9'sd40;
  localparam RECIP_W = 24;
  localparam RECIP_LAT = RECIP_W + 1;
  localparam EXP_W = `LSBF_EXP_W;
  localparam HALF_LOG_2N = ($clog2(2 * N) + 1) / 2;
  localparam ELEM_W = N > 1 ? $clog2(N) : 1;
  localparam BEAM_W = N_BEAM > 1 ? $clog2(N_BEAM) : 1;
  localparam [BEAM_W:0] N_BEAM_S = N_BEAM[BEAM_W:0];
  localparam [BEAM_W:0] ONE_STEP = 1;
  localparam [IDX_W-1:0] N_IDX = N[IDX_W-1:0];
  localparam [7:0] HALF_LOG_2N_S = HALF_LOG_2N[7:0];
  localparam [ADDR_W-1:0] BLK_A = BLK[ADDR_W-1:0];



  localparam [1:0] LANE_DIAG = 2'd0;
  localparam [1:0] LANE_AXPY = 2'd1;
  localparam [1:0] LANE_DOT = 2'd2;
  localparam [1:0] LANE_QREC = 2'd3;

  localparam [1:0] SCALE_INIT = 2'd0;
  localparam [1:0] SCALE_Y = 2'd1;
  localparam [1:0] SCALE_U = 2'd2;
  localparam [1:0] SCALE_W = 2'd3;

  // Position of the leading one
  function [6:0] lead128;
    input [127:0] value;
    integer k;
    begin
      lead128 = 7'd0;
      for (k = 0; k < 128; k = k + 1) if (value[k]) lead128 = k[6:0];
    end
  endfunction

  // Shift left by a signed amount, arithmetic to the right
  function [ACC_W-1:0] shift_signed;
    input [ACC_W-1:0] value;
    input signed [8:0] amount;
    begin
      if (amount[8]) shift_signed = $signed(value) >>> (-amount);
      else shift_signed = value << amount;
    end
  endfunction

  function [5:0] lead64;
    input [63:0] value;
    integer k;
    begin
      lead64 = 6'd0;
      for (k = 0; k < 64; k = k + 1) if (value[k]) lead64 = k[5:0];
    end
  endfunction

  function [VW-1:0] widen;
    input [MANT_W-1:0] value;
    begin
      widen = {{(VW - MANT_W) {value[MANT_W-1]}}, value};
    end
  endfunction

  // Beam inputs
  wire [CPLX_W-1:0] h_elem[0:N_BEAM-1][0:N-1];
  wire signed [EXP_W-1:0] h_exp_beam[0:N_BEAM-1];
  wire signed [6:0] shift_beam[0:N_BEAM-1];
  wire [MANT_W-1:0] diag_beam[0:N_BEAM-1];

  genvar gb;
  genvar gk;
  generate
    for (gb = 0; gb < N_BEAM; gb = gb + 1) begin : g_in
      for (gk = 0; gk < N; gk = gk + 1) begin : g_elem
        assign h_elem[gb][gk] = h_flat[(gb*N+gk)*CPLX_W+:CPLX_W];
      end
      assign h_exp_beam[gb] = h_exp[gb*EXP_W+:EXP_W];
      assign shift_beam[gb] = beam_shift[gb*7+:7];
      assign diag_beam[gb]  = beam_diag[gb*MANT_W+:MANT_W];
    end
  endgenerate

  // Per-beam working state
  reg [2*VW-1:0] vec_reg[0:N_BEAM-1][0:N-1];
  reg [RECIP_W:0] g_mant_reg[0:N_BEAM-1][0:N-1];
  reg [4:0] g_shift_reg[0:N_BEAM-1][0:N-1];
  reg [RECIP_W:0] q_recip_reg[0:N_BEAM-1];
  reg [2*ACC_W-1:0] acc_reg[0:N_BEAM-1];
  reg [Q_W-1:0] q_reg[0:N_BEAM-1];
  reg [MANT_W-1:0] h_max_reg[0:N_BEAM-1];
  reg signed [8:0] u_top_reg[0:N_BEAM-1];
  reg u_any_reg[0:N_BEAM-1];
  reg signed [7:0] u_lead_reg[0:N_BEAM-1];
  reg signed [7:0] y_shift_reg[0:N_BEAM-1];
  reg [4:0] u_shift_reg[0:N_BEAM-1];
  reg fault_reg[0:N_BEAM-1];

  // Requests of each beam
  wire [N_BEAM-1:0] lane_req;
  wire [N_BEAM-1:0] scale_req;
  wire [N_BEAM-1:0] final_req;
  wire [1:0] lane_type[0:N_BEAM-1];
  wire [1:0] scale_type[0:N_BEAM-1];
  wire [ELEM_W-1:0] index_reg[0:N_BEAM-1];
  wire [IDX_W-1:0] chunk_reg[0:N_BEAM-1];
  wire [CELL_W-1:0] row_cell_reg[0:N_BEAM-1];
  wire [N_BEAM-1:0] clearing;
  wire [N_BEAM-1:0] scaling;
  wire [N_BEAM-1:0] weighing;
  wire final_out_valid;
  wire [BEAM_W-1:0] final_out_beam;
  integer bi;
  reg [N_BEAM-1:0] lane_grant;
  reg [N_BEAM-1:0] scale_grant;
  reg [N_BEAM-1:0] final_grant;
  reg [N_BEAM-1:0] final_done;

  generate
    for (gb = 0; gb < N_BEAM; gb = gb + 1) begin : g_seq

      lsbf_solver_beam_seq #(
          .N_ELEM   (N_ELEM),
          .LANES    (LANES),
          .ELEM_W   (ELEM_W),
          .IDX_W    (IDX_W),
          .CELL_W   (CELL_W),
          .QR_LAT   (QR_LAT),
          .RECIP_LAT(RECIP_LAT)
      ) u_seq (
          .clk        (clk),
          .rst_n      (rst_n),
          .ctl_rst    (ctl_rst),
          .start      (start_mask[gb]),
          .rd_busy    (rd_busy),
          .lane_grant (lane_grant[gb]),
          .scale_grant(scale_grant[gb]),
          .final_grant(final_grant[gb]),
          .report     (final_done[gb]),
          .lane_req   (lane_req[gb]),
          .lane_type  (lane_type[gb]),
          .scale_req  (scale_req[gb]),
          .scale_type (scale_type[gb]),
          .final_req  (final_req[gb]),
          .index      (index_reg[gb]),
          .chunk      (chunk_reg[gb]),
          .row_cell   (row_cell_reg[gb]),
          .clearing   (clearing[gb]),
          .scaling    (scaling[gb]),
          .weighing   (weighing[gb])
      );
    end
  endgenerate

  // Rotate the priority among beams on each port
  reg [BEAM_W-1:0] lane_next_reg;
  reg [BEAM_W-1:0] scale_next_reg;
  reg [BEAM_W-1:0] final_next_reg;
  reg lane_grant_any;
  reg scale_grant_any;
  reg final_grant_any;
  reg [BEAM_W-1:0] lane_beam;
  reg [BEAM_W-1:0] scale_beam;
  reg [BEAM_W-1:0] final_beam;
  integer offset;
  reg [BEAM_W-1:0] candidate;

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

  // Step a beam index around the built beams
  function [BEAM_W-1:0] beam_after;
    input [BEAM_W-1:0] beam;
    input [BEAM_W:0] step;
    reg [BEAM_W:0] sum;
    begin
      sum = {1'b0, beam} + step;
      if (sum >= N_BEAM_S) sum = sum - N_BEAM_S;
      beam_after = sum[BEAM_W-1:0];
    end
  endfunction

  always @(*) begin
    lane_grant_any  = 1'b0;
    scale_grant_any = 1'b0;
    final_grant_any = 1'b0;
    lane_beam       = {BEAM_W{1'b0}};
    scale_beam      = {BEAM_W{1'b0}};
    final_beam      = {BEAM_W{1'b0}};
    for (offset = N_BEAM - 1; offset >= 0; offset = offset - 1) begin
      candidate = beam_after(lane_next_reg, offset[BEAM_W:0]);
      if (lane_req[candidate]) begin
        lane_grant_any = 1'b1;
        lane_beam      = candidate;
      end
      candidate = beam_after(scale_next_reg, offset[BEAM_W:0]);
      if (scale_req[candidate]) begin
        scale_grant_any = 1'b1;
        scale_beam      = candidate;
      end
      candidate = beam_after(final_next_reg, offset[BEAM_W:0]);
      if (final_req[candidate]) begin
        final_grant_any = 1'b1;
        final_beam      = candidate;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_next_reg  <= {BEAM_W{1'b0}};
      scale_next_reg <= {BEAM_W{1'b0}};
      final_next_reg <= {BEAM_W{1'b0}};
    end else begin
      if (lane_grant_any) lane_next_reg <= beam_after(lane_beam, ONE_STEP);
      if (scale_grant_any) scale_next_reg <= beam_after(scale_beam, ONE_STEP);
      if (final_grant_any) final_next_reg <= beam_after(final_beam, ONE_STEP);
    end
  end

  // Decode the grants of each beam
  always @(*) begin
    for (bi = 0; bi < N_BEAM; bi = bi + 1) begin
      lane_grant[bi]  = lane_grant_any && lane_beam == bi[BEAM_W-1:0];
      scale_grant[bi] = scale_grant_any && scale_beam == bi[BEAM_W-1:0];
      final_grant[bi] = final_grant_any && final_beam == bi[BEAM_W-1:0];
      final_done[bi]  = final_out_valid && final_out_beam == bi[BEAM_W-1:0];
    end
  end

  wire [ELEM_W-1:0] lane_index = index_reg[lane_beam];
  wire [IDX_W-1:0] lane_chunk = chunk_reg[lane_beam];
  wire [1:0] lane_op = lane_type[lane_beam];
  wire [CELL_W-1:0] lane_cell = lane_op == LANE_DIAG ? row_cell_reg[lane_beam] :
      row_cell_reg[lane_beam] + {{(CELL_W - IDX_W) {1'b0}}, lane_chunk} -
      {{(CELL_W - ELEM_W) {1'b0}}, lane_index};
  wire lane_reads = lane_grant_any && lane_op != LANE_QREC;

  // Issue the triangle reads of the granted lane operation
  reg [ENGINES-1:0] rd_en_comb;
  reg [ADDR_W-1:0] rd_addr_comb[0:ENGINES-1];
  reg [ENGINE_W-1:0] lane_bank[0:LANES-1];
  reg [LANES-1:0] lane_live;
  integer lane;
  integer engine;
  reg [CELL_W-1:0] cell_of_lane;

  always @(*) begin
    rd_en_comb = {ENGINES{1'b0}};
    for (engine = 0; engine < ENGINES; engine = engine + 1) rd_addr_comb[engine] = {ADDR_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      cell_of_lane = lane_cell + lane[CELL_W-1:0];
      lane_bank[lane] = ENGINES > 1 ? cell_of_lane[ENGINE_W-1:0] : {ENGINE_W{1'b0}};
      lane_live[lane] = lane_op == LANE_DIAG ? lane == 0 : lane_chunk + lane[IDX_W-1:0] < N_IDX;
      if (lane_reads && lane_live[lane]) begin
        rd_en_comb[lane_bank[lane]]   = 1'b1;
        rd_addr_comb[lane_bank[lane]] = beam_base(lane_beam) + cell_slot(cell_of_lane);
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

  // Lane pipeline, stage 1: triangle data arrives
  reg l1_valid;
  reg [1:0] l1_op;
  reg [BEAM_W-1:0] l1_beam;
  reg [ELEM_W-1:0] l1_index;
  reg [IDX_W-1:0] l1_chunk;
  reg [LANES-1:0] l1_live;
  reg [ENGINE_W-1:0] l1_bank[0:LANES-1];

  always @(posedge clk) begin
    l1_op    <= lane_op;
    l1_beam  <= lane_beam;
    l1_index <= lane_index;
    l1_chunk <= lane_chunk;
    l1_live  <= lane_live;
    for (lane = 0; lane < LANES; lane = lane + 1) l1_bank[lane] <= lane_bank[lane];
  end

  // Element of each lane
  wire [ IDX_W-1:0] l1_lane_sum [0:LANES-1];
  wire [ELEM_W-1:0] l1_lane_elem[0:LANES-1];
  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane_elem
      localparam [IDX_W-1:0] LANE_OFFSET = gl[IDX_W-1:0];
      assign l1_lane_sum[gl]  = l1_chunk + LANE_OFFSET;
      assign l1_lane_elem[gl] = l1_lane_sum[gl][ELEM_W-1:0];
    end
  endgenerate

  // Stage 2: operands
  reg l2_valid;
  reg [1:0] l2_op;
  reg [BEAM_W-1:0] l2_beam;
  reg [ELEM_W-1:0] l2_index;
  reg [ELEM_W-1:0] l2_elem[0:LANES-1];
  reg [LANES-1:0] l2_live;
  reg [CPLX_W-1:0] l2_t[0:LANES-1];
  reg [CPLX_W-1:0] l2_v[0:LANES-1];
  reg [CPLX_W-1:0] l2_scalar;
  reg signed [7:0] l2_scalar_exp;
  reg signed [7:0] l2_v_exp[0:LANES-1];
  reg [Q_W-1:0] l2_norm_value;
  reg [MANT_W-1:0] l2_h_mag;

  wire [MANT_W-1:0] l1_diag_t = sv_rd_data[l1_bank[0]*CPLX_W+:MANT_W];
  wire [CPLX_W-1:0] l1_h = h_elem[l1_beam][l1_index];

  always @(posedge clk) begin
    l2_op <= l1_op;
    l2_beam <= l1_beam;
    l2_index <= l1_index;
    l2_live <= l1_live;
    l2_scalar <= {
      vec_reg[l1_beam][l1_index][VW+MANT_W-1:VW], vec_reg[l1_beam][l1_index][MANT_W-1:0]
    };
    l2_scalar_exp <= vec_reg[l1_beam][l1_index][EXP_POS+7:EXP_POS];
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      l2_t[lane] <= sv_rd_data[l1_bank[lane]*CPLX_W+:CPLX_W];
      l2_elem[lane] <= l1_lane_elem[lane];
      if (l1_lane_sum[lane] < N_IDX) begin
        l2_v[lane] <= {
          vec_reg[l1_beam][l1_lane_elem[lane]][VW+MANT_W-1:VW],
          vec_reg[l1_beam][l1_lane_elem[lane]][MANT_W-1:0]
        };
        l2_v_exp[lane] <= vec_reg[l1_beam][l1_lane_elem[lane]][EXP_POS+7:EXP_POS];
      end else begin
        l2_v[lane] <= {CPLX_W{1'b0}};
        l2_v_exp[lane] <= 8'sd0;
      end
    end
    l2_norm_value <= l1_op == LANE_QREC ? q_reg[l1_beam] : {{(Q_W - MANT_W) {1'b0}}, l1_diag_t};
    l2_h_mag <= (l1_h[MANT_W-1:0] ^ {MANT_W{l1_h[MANT_W-1]}}) |
        (l1_h[CPLX_W-1:MANT_W] ^ {MANT_W{l1_h[CPLX_W-1]}});
  end

  // Stage 3: products of every lane
  reg l3_valid;
  reg [1:0] l3_op;
  reg [BEAM_W-1:0] l3_beam;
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
    l3_op   <= l2_op;
    l3_beam <= l2_beam;
    for (lane = 0; lane < LANES; lane = lane + 1) l3_elem[lane] <= l2_elem[lane];
    l3_live <= l2_live;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      // The forward step uses conj(T) y, the backward step T u
      if (l2_op == LANE_AXPY) begin
        l3_prod_rr[lane] <= $signed(l2_t[lane][MANT_W-1:0]) * $signed(l2_scalar[MANT_W-1:0]);
        l3_prod_ii[lane] <= $signed(
            l2_t[lane][CPLX_W-1:MANT_W]
        ) * $signed(
            l2_scalar[CPLX_W-1:MANT_W]
        );
        l3_prod_ri[lane] <= $signed(l2_t[lane][MANT_W-1:0]) * $signed(l2_scalar[CPLX_W-1:MANT_W]);
        l3_prod_ir[lane] <= $signed(l2_t[lane][CPLX_W-1:MANT_W]) * $signed(l2_scalar[MANT_W-1:0]);
      end else begin
        l3_prod_rr[lane] <= $signed(l2_t[lane][MANT_W-1:0]) * $signed(l2_v[lane][MANT_W-1:0]);
        l3_prod_ii[lane] <= $signed(
            l2_t[lane][CPLX_W-1:MANT_W]
        ) * $signed(
            l2_v[lane][CPLX_W-1:MANT_W]
        );
        l3_prod_ri[lane] <= $signed(l2_t[lane][MANT_W-1:0]) * $signed(l2_v[lane][CPLX_W-1:MANT_W]);
        l3_prod_ir[lane] <= $signed(l2_t[lane][CPLX_W-1:MANT_W]) * $signed(l2_v[lane][MANT_W-1:0]);
      end
    end
    l3_norm_value <= l2_norm_value;
    l3_norm_lead  <= lead128({{(128 - Q_W) {1'b0}}, l2_norm_value});
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      l3_shift[lane] <= l2_op == LANE_AXPY ? {l2_scalar_exp[7], l2_scalar_exp} + H_FRAC :
          {l2_v_exp[lane][7], l2_v_exp[lane]} + A_FRAC;
    end
  end

  // Stage 4: complex products
  function signed [ACC_W-1:0] wide_product;
    input [2*MANT_W-1:0] product;
    begin
      wide_product = {{(ACC_W - 2 * MANT_W) {product[2*MANT_W-1]}}, product};
    end
  endfunction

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
    for (lane = 0; lane < LANES; lane = lane + 1) l4_elem[lane] <= l3_elem[lane];
    l4_live <= l3_live;
    for (lane = 0; lane < LANES; lane = lane + 1) l4_shift[lane] <= l3_shift[lane];
    for (lane = 0; lane < LANES; lane = lane + 1) begin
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

  // Reciprocal of a diagonal or of q
  reg recip_in_valid;
  reg [RECIP_W-1:0] recip_in_value;
  reg [BEAM_W-1:0] recip_in_beam;
  reg [ELEM_W-1:0] recip_in_index;
  reg recip_in_q;
  reg recip_in_zero;
  reg [4:0] recip_in_lead;
  reg [ELEM_W-1:0] l3_index;
  wire recip_out_valid;
  wire [RECIP_W:0] recip_out_value;
  wire [BEAM_W+ELEM_W+1+1+5-1:0] recip_out_side;
  // Only the leading bits of the aligned value enter the reciprocal
  /* verilator lint_off UNUSEDSIGNAL */
  wire [Q_W-1:0] norm_aligned = l3_norm_value << (7'd95 - l3_norm_lead);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    l3_index <= l2_index;
    recip_in_value <= norm_aligned[Q_W-1:Q_W-RECIP_W];
    recip_in_beam <= l3_beam;
    recip_in_index <= l3_index;
    recip_in_q <= l3_op == LANE_QREC;
    recip_in_zero <= l3_norm_value == {Q_W{1'b0}};
    recip_in_lead <= l3_norm_lead[4:0];
  end

  lsbf_recip #(
      .W(RECIP_W)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_in_valid),
      .in_value (recip_in_value),
      .out_valid(recip_out_valid),
      .out_value(recip_out_value)
  );

  lsbf_delay #(
      .WIDTH(BEAM_W + ELEM_W + 1 + 1 + 5),
      .DEPTH(RECIP_LAT),
      .RESET(0)
  ) u_recip_side (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({recip_in_beam, recip_in_index, recip_in_q, recip_in_zero, recip_in_lead}),
      .out_data(recip_out_side)
  );

  wire [BEAM_W-1:0] recip_out_beam = recip_out_side[ELEM_W+BEAM_W+6:ELEM_W+7];
  wire [ELEM_W-1:0] recip_out_index = recip_out_side[ELEM_W+6:7];
  wire recip_out_q = recip_out_side[6];
  wire recip_out_zero = recip_out_side[5];
  wire [4:0] recip_out_lead = recip_out_side[4:0];

  // Scale pipeline, stage 1: numerator and multiplier
  wire [ELEM_W-1:0] scale_index = index_reg[scale_beam];
  wire [1:0] scale_op = scale_type[scale_beam];

  reg s1_valid;
  reg [1:0] s1_op;
  reg [BEAM_W-1:0] s1_beam;
  reg [ELEM_W-1:0] s1_index;

  always @(posedge clk) begin
    s1_op    <= scale_op;
    s1_beam  <= scale_beam;
    s1_index <= scale_index;
  end

  wire [2*VW-1:0] s1_vec = vec_reg[s1_beam][s1_index];
  wire signed [7:0] s1_exp = s1_vec[EXP_POS+7:EXP_POS];
  wire signed [8:0] s1_y_shift = s1_vec[EXP_POS+16:EXP_POS+8];
  // The forward result times its scale stays within VW bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W-1:0] s1_y_re_wide = shift_signed(
      {{(ACC_W - MANT_W) {s1_vec[MANT_W-1]}}, s1_vec[MANT_W-1:0]}, s1_y_shift
  );
  wire [ACC_W-1:0] s1_y_im_wide = shift_signed(
      {{(ACC_W - MANT_W) {s1_vec[VW+MANT_W-1]}}, s1_vec[VW+MANT_W-1:VW]}, s1_y_shift
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [VW-1:0] s1_y_re = s1_y_re_wide[VW-1:0];
  wire signed [VW-1:0] s1_y_im = s1_y_im_wide[VW-1:0];
  wire [VW-1:0] s1_acc_re = acc_reg[s1_beam][VW-1:0];
  wire [VW-1:0] s1_acc_im = acc_reg[s1_beam][ACC_W+VW-1:ACC_W];

  reg s2_valid;
  reg [1:0] s2_op;
  reg [BEAM_W-1:0] s2_beam;
  reg [ELEM_W-1:0] s2_index;
  reg signed [VW-1:0] s2_re;
  reg signed [VW-1:0] s2_im;
  reg [RECIP_W:0] s2_scalar;
  reg signed [7:0] s2_offset;
  reg s2_float;

  always @(posedge clk) begin
    s2_float <= s1_op != SCALE_W;
    s2_op    <= s1_op;
    s2_beam  <= s1_beam;
    s2_index <= s1_index;
    case (s1_op)
      SCALE_U: begin
        s2_re <= s1_y_re - $signed(s1_acc_re);
        s2_im <= s1_y_im - $signed(s1_acc_im);
      end
      SCALE_W: begin
        s2_re <= $signed(widen(s1_vec[MANT_W-1:0]));
        s2_im <= $signed(widen(s1_vec[VW+MANT_W-1:VW]));
      end
      default: begin
        s2_re <= $signed(s1_vec[VW-1:0]);
        s2_im <= $signed(s1_vec[2*VW-1:VW]);
      end
    endcase
    if (s1_op == SCALE_W) begin
      s2_scalar <= q_recip_reg[s1_beam];
      s2_offset <= s1_exp - 8'sd3 - u_lead_reg[s1_beam];
    end else begin
      s2_scalar <= g_mant_reg[s1_beam][s1_index];
      s2_offset <= $signed({3'b000, g_shift_reg[s1_beam][s1_index]}) - 8'sd47 - 8'sd16;
    end
  end

  // Stages 3 to 7: normalize, multiply, shift and round
  localparam SCALE_TAG_W = 2 + BEAM_W + ELEM_W;

  wire s6_valid;
  wire [1:0] s6_op;
  wire [BEAM_W-1:0] s6_beam;
  wire [ELEM_W-1:0] s6_index;
  wire [MANT_W-1:0] s6_re_mant;
  wire [MANT_W-1:0] s6_im_mant;
  wire [7:0] s6_exp;
  wire s6_fault;

  lsbf_solver_scale #(
      .VW    (VW),
      .MANT_W(MANT_W),
      .TAG_W (SCALE_TAG_W)
  ) u_scale (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctl_rst  (ctl_rst),
      .in_valid (s2_valid),
      .in_float (s2_float),
      .in_tag   ({s2_op, s2_beam, s2_index}),
      .in_re    (s2_re),
      .in_im    (s2_im),
      .in_scalar(s2_scalar),
      .in_offset(s2_offset),
      .out_valid(s6_valid),
      .out_tag  ({s6_op, s6_beam, s6_index}),
      .out_re   (s6_re_mant),
      .out_im   (s6_im_mant),
      .out_exp  (s6_exp),
      .out_fault(s6_fault)
  );

  // Energy of the forward result, in Q_FRAC fraction bits
  reg q1_valid;
  reg [BEAM_W-1:0] q1_beam;
  reg signed [MANT_W-1:0] q1_re;
  reg signed [MANT_W-1:0] q1_im;
  reg signed [8:0] q1_shift;
  reg q2_valid;
  reg [BEAM_W-1:0] q2_beam;
  reg [2*MANT_W-1:0] q2_re_sq;
  reg [2*MANT_W-1:0] q2_im_sq;
  reg signed [8:0] q2_shift;
  reg q3_valid;
  reg [BEAM_W-1:0] q3_beam;
  reg [2*MANT_W:0] q3_sum;
  reg signed [8:0] q3_shift;
  reg q4_valid;
  reg [BEAM_W-1:0] q4_beam;
  reg [Q_W-1:0] q4_term;

  wire [Q_W-1:0] q3_wide = {{(Q_W - 2 * MANT_W - 1) {1'b0}}, q3_sum};

  always @(posedge clk) begin
    q1_beam  <= s6_beam;
    q1_re    <= s6_re_mant;
    q1_im    <= s6_im_mant;
    q1_shift <= {s6_exp, 1'b0} + Q_FRAC;
    q2_beam  <= q1_beam;
    q2_re_sq <= q1_re * q1_re;
    q2_im_sq <= q1_im * q1_im;
    q2_shift <= q1_shift;
    q3_beam  <= q2_beam;
    q3_sum   <= {1'b0, q2_re_sq} + {1'b0, q2_im_sq};
    q3_shift <= q2_shift;
    q4_beam  <= q3_beam;
    q4_term  <= q3_shift[8] ? q3_wide >> (-q3_shift) : q3_wide << q3_shift;
  end

  // Valid bits of both pipelines
  wire lane_issue = lane_grant_any;
  wire scale_issue = scale_grant_any && scale_op != SCALE_INIT;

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
      s1_valid       <= 1'b0;
      s2_valid       <= 1'b0;
      q1_valid       <= 1'b0;
      q2_valid       <= 1'b0;
      q3_valid       <= 1'b0;
      q4_valid       <= 1'b0;
    end else begin
      l1_valid       <= lane_issue;
      l2_valid       <= l1_valid;
      l3_valid       <= l2_valid;
      l4_valid       <= l3_valid && (l3_op == LANE_AXPY || l3_op == LANE_DOT);
      l5_valid       <= l4_valid;
      l6_valid       <= l5_valid && l5_op == LANE_DOT;
      l7_valid       <= l6_valid;
      recip_in_valid <= l3_valid && (l3_op == LANE_DIAG || l3_op == LANE_QREC);
      s1_valid       <= scale_issue;
      s2_valid       <= s1_valid;
      q1_valid       <= s6_valid && s6_op == SCALE_Y;
      q2_valid       <= q1_valid;
      q3_valid       <= q2_valid;
      q4_valid       <= q3_valid;
    end
  end

  // Initial forward vector, the channel vector at the forward scale
  wire [CPLX_W-1:0] init_h = h_elem[scale_beam][scale_index];
  wire signed [7:0] init_shift = y_shift_reg[scale_beam] + 8'sd16;

  function [VW-1:0] shift_mant;
    input [MANT_W-1:0] value;
    input signed [7:0] shift;
    reg signed [VW+1:0] wide;
    begin
      wide = {{(VW + 2 - MANT_W) {value[MANT_W-1]}}, value};
      if (shift >= 0) begin
        shift_mant = wide[VW-1:0] <<< shift;
      end else begin
        wide = (wide + ({{(VW + 1) {1'b0}}, 1'b1} <<< (-shift - 1))) >>> (-shift);
        shift_mant = wide[VW-1:0];
      end
    end
  endfunction

  // Keep the back substitution's shift of each forward result with it, so
  // the numerator stage has no adder in front of its shifter.
  wire signed [8:0] s6_back_shift = {s6_exp[7], s6_exp} + $signed(
      {4'd0, u_shift_reg[s6_beam]}
  ) + A_FRAC;

  // Vector store and per-beam results
  integer ki;
  always @(posedge clk) begin
    if (scale_grant_any && scale_op == SCALE_INIT) begin
      vec_reg[scale_beam][scale_index] <= {
        shift_mant(init_h[CPLX_W-1:MANT_W], init_shift), shift_mant(init_h[MANT_W-1:0], init_shift)
      };
    end
    if (l5_valid && l5_op == LANE_AXPY) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (l5_live[lane]) begin
          vec_reg[l5_beam][l5_elem[lane]] <= {
            vec_reg[l5_beam][l5_elem[lane]][2*VW-1:VW] - l5_im[lane][VW-1:0],
            vec_reg[l5_beam][l5_elem[lane]][VW-1:0] - l5_re[lane][VW-1:0]
          };
        end
      end
    end
    if (s6_valid) begin
      vec_reg[s6_beam][s6_index] <= {
        {(VW - MANT_W - 17) {1'b0}},
        s6_back_shift,
        s6_exp,
        s6_im_mant,
        {(VW - MANT_W) {1'b0}},
        s6_re_mant
      };
    end
  end

  // Per-beam accumulators, faults and scales
  wire [6:0] s6_u_lead = lead128(
      {
        104'd0,
        (s6_re_mant ^ {MANT_W{s6_re_mant[MANT_W-1]}}) |
      (s6_im_mant ^ {MANT_W{s6_im_mant[MANT_W-1]}})
      }
  );
  wire signed [8:0] s6_u_top = {s6_exp[7], s6_exp} + $signed({2'b00, s6_u_lead});

  reg [5:0] exp_diag_lead[0:N_BEAM-1];
  reg [5:0] exp_h_lead[0:N_BEAM-1];

  always @(*) begin
    for (bi = 0; bi < N_BEAM; bi = bi + 1) begin
      exp_diag_lead[bi] = lead64({{(64 - MANT_W) {1'b0}}, diag_beam[bi]});
      exp_h_lead[bi]    = lead64({{(64 - MANT_W) {1'b0}}, h_max_reg[bi]});
    end
  end

  always @(posedge clk) begin
    for (bi = 0; bi < N_BEAM; bi = bi + 1) begin
      if (clearing[bi]) begin
        acc_reg[bi]   <= {2 * ACC_W{1'b0}};
        q_reg[bi]     <= {Q_W{1'b0}};
        h_max_reg[bi] <= {MANT_W{1'b0}};
        u_top_reg[bi] <= -9'sd128;
        u_any_reg[bi] <= 1'b0;
        fault_reg[bi] <= 1'b0;
      end
      if (scaling[bi]) begin
        y_shift_reg[bi] <= 8'sd21 - $signed(
            {2'b00, exp_h_lead[bi]}
        ) - $signed(
            HALF_LOG_2N_S
        ) + $signed(
            {2'b00, exp_diag_lead[bi]}
        );
        u_shift_reg[bi] <= exp_diag_lead[bi][4:0];
      end
      if (weighing[bi]) begin
        u_lead_reg[bi] <= u_top_reg[bi][7:0];
      end
    end

    if (l2_valid && l2_op == LANE_DIAG) begin
      h_max_reg[l2_beam] <= h_max_reg[l2_beam] | l2_h_mag;
    end

    if (l7_valid) begin
      acc_reg[l7_beam] <= {
        acc_reg[l7_beam][2*ACC_W-1:ACC_W] + l7_im, acc_reg[l7_beam][ACC_W-1:0] + l7_re
      };
    end

    if (s6_valid && s6_op == SCALE_U) begin
      acc_reg[s6_beam] <= {2 * ACC_W{1'b0}};
      if (s6_u_top > u_top_reg[s6_beam]) u_top_reg[s6_beam] <= s6_u_top;
      if (s6_re_mant != {MANT_W{1'b0}} || s6_im_mant != {MANT_W{1'b0}}) u_any_reg[s6_beam] <= 1'b1;
    end

    if (s6_valid && s6_fault) fault_reg[s6_beam] <= 1'b1;

    if (q4_valid) q_reg[q4_beam] <= q_reg[q4_beam] + q4_term;

    if (recip_out_valid) begin
      if (recip_out_q) begin
        q_recip_reg[recip_out_beam] <= recip_out_value;
      end else begin
        g_mant_reg[recip_out_beam][recip_out_index]  <= recip_out_value;
        g_shift_reg[recip_out_beam][recip_out_index] <= 5'd23 - recip_out_lead;
        if (recip_out_zero) fault_reg[recip_out_beam] <= 1'b1;
      end
    end
  end

  // Weak test, exponent and report
  wire [EXP_W-1:0] final_w_exp;
  wire final_fallback;
  wire final_weak;

  lsbf_solver_final #(
      .Q_W   (Q_W),
      .Q_FRAC(40),
      .BEAM_W(BEAM_W)
  ) u_final (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctl_rst     (ctl_rst),
      .in_valid    (final_grant_any),
      .in_beam     (final_beam),
      .in_q        (q_reg[final_beam]),
      .in_e_ref    (e_ref[final_beam*`LSBF_EREF_W+:`LSBF_EREF_W]),
      .in_q_thresh (beam_q_thresh[final_beam*`LSBF_QTH_W+:`LSBF_QTH_W]),
      .in_x_shift  (shift_beam[final_beam]),
      .in_y_shift  (y_shift_reg[final_beam]),
      .in_u_shift  (u_shift_reg[final_beam]),
      .in_u_lead   (u_lead_reg[final_beam]),
      .in_u_zero   (!u_any_reg[final_beam]),
      .in_h_exp    (h_exp_beam[final_beam]),
      .in_fault    (fault_reg[final_beam]),
      .out_valid   (final_out_valid),
      .out_beam    (final_out_beam),
      .out_fallback(final_fallback),
      .out_weak    (final_weak),
      .out_w_exp   (final_w_exp)
  );

  // Publish the weights of the reported beam
  reg [CPLX_W-1:0] w_reg[0:N_BEAM-1][0:N-1];
  reg [EXP_W-1:0] w_exp_reg[0:N_BEAM-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (bi = 0; bi < N_BEAM; bi = bi + 1) begin
        w_exp_reg[bi] <= {EXP_W{1'b0}};
        for (ki = 0; ki < N; ki = ki + 1) w_reg[bi][ki] <= {CPLX_W{1'b0}};
      end
    end else if (final_out_valid) begin
      w_exp_reg[final_out_beam] <= final_fallback ? {EXP_W{1'b0}} : final_w_exp;
      for (ki = 0; ki < N; ki = ki + 1) begin
        w_reg[final_out_beam][ki] <= final_fallback ? {CPLX_W{1'b0}} : {
          vec_reg[final_out_beam][ki][VW+MANT_W-1:VW], vec_reg[final_out_beam][ki][MANT_W-1:0]
        };
      end
    end
  end

  generate
    for (gb = 0; gb < N_BEAM; gb = gb + 1) begin : g_out
      for (gk = 0; gk < N; gk = gk + 1) begin : g_elem
        assign w_flat[(gb*N+gk)*CPLX_W+:CPLX_W] = w_reg[gb][gk];
      end
      assign w_exp[gb*EXP_W+:EXP_W] = w_exp_reg[gb];
    end
  endgenerate

  // Report once the weights are in place
  reg sol_valid_reg;
  reg [1:0] sol_beam_reg;
  reg sol_fallback_reg;
  reg sol_weak_reg;

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      sol_valid_reg <= 1'b0;
    end else begin
      sol_valid_reg <= final_out_valid;
    end
  end

  always @(posedge clk) begin
    sol_beam_reg             <= 2'd0;
    sol_beam_reg[BEAM_W-1:0] <= final_out_beam;
    sol_fallback_reg         <= final_fallback;
    sol_weak_reg             <= final_weak;
  end

  assign sol_valid    = sol_valid_reg;
  assign sol_beam     = sol_beam_reg;
  assign sol_fallback = sol_fallback_reg;
  assign sol_weak     = sol_weak_reg;

endmodule
