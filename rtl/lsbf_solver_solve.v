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

    input wire [N_BEAM-1:0] gen_hold,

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
  localparam CPLX_W = 2 * MANT_W;
  localparam VW = 66;
  localparam ACC_W = 68;
  localparam Q_W = 96;
  // Fraction bits of the dot sums
  localparam signed [8:0] A_FRAC = 9'sd16;
  localparam RECIP_W = 24;
  localparam RECIP_LAT = RECIP_W + 1;
  localparam EXP_W = `LSBF_EXP_W;
  localparam EXP_POS = VW + MANT_W;
  localparam HALF_LOG_2N = ($clog2(2 * N) + 1) / 2;
  localparam ELEM_W = N > 1 ? $clog2(N) : 1;
  localparam BEAM_W = N_BEAM > 1 ? $clog2(N_BEAM) : 1;
  localparam [7:0] HALF_LOG_2N_S = HALF_LOG_2N[7:0];

  localparam [1:0] SCALE_INIT = 2'd0;
  localparam [1:0] SCALE_U = 2'd2;

  `include "lsbf_lead.vh"

  function [5:0] lead64;
    input [63:0] value;
    integer k;
    begin
      lead64 = 6'd0;
      for (k = 0; k < 64; k = k + 1) if (value[k]) lead64 = k[5:0];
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
  wire [ELEM_W-1:0] scale_index_reg[0:N_BEAM-1];
  wire [IDX_W-1:0] chunk_reg[0:N_BEAM-1];
  wire [CELL_W-1:0] row_cell_reg[0:N_BEAM-1];
  wire [N_BEAM-1:0] clearing;
  wire [N_BEAM-1:0] scaling;
  wire [N_BEAM-1:0] weighing;
  wire [N_BEAM-1:0] lane_grant;
  wire [N_BEAM-1:0] scale_grant;
  wire [N_BEAM-1:0] final_grant;
  reg [N_BEAM-1:0] final_done;
  wire final_out_valid;
  wire [BEAM_W-1:0] final_out_beam;
  integer bi;
  integer ki;
  integer lane;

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
          .scale_index(scale_index_reg[gb]),
          .chunk      (chunk_reg[gb]),
          .row_cell   (row_cell_reg[gb]),
          .clearing   (clearing[gb]),
          .scaling    (scaling[gb]),
          .weighing   (weighing[gb])
      );
    end
  endgenerate

  // Share the lane, scale and final ports among the beams
  wire lane_grant_any;
  wire scale_grant_any;
  wire final_grant_any;
  wire [BEAM_W-1:0] lane_beam;
  wire [BEAM_W-1:0] scale_beam;
  wire [BEAM_W-1:0] final_beam;

  lsbf_solver_arb #(
      .N_BEAM(N_BEAM),
      .BEAM_W(BEAM_W)
  ) u_lane_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (lane_req),
      .grant_any (lane_grant_any),
      .grant_beam(lane_beam),
      .grant     (lane_grant)
  );

  lsbf_solver_arb #(
      .N_BEAM(N_BEAM),
      .BEAM_W(BEAM_W)
  ) u_scale_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (scale_req),
      .grant_any (scale_grant_any),
      .grant_beam(scale_beam),
      .grant     (scale_grant)
  );

  lsbf_solver_arb #(
      .N_BEAM(N_BEAM),
      .BEAM_W(BEAM_W)
  ) u_final_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (final_req),
      .grant_any (final_grant_any),
      .grant_beam(final_beam),
      .grant     (final_grant)
  );

  always @(*) begin
    for (bi = 0; bi < N_BEAM; bi = bi + 1) begin
      final_done[bi] = final_out_valid && final_out_beam == bi[BEAM_W-1:0];
    end
  end

  // Lane pipeline: diagonal reciprocals, forward updates and dot products
  wire [BEAM_W-1:0] lane_rd_beam;
  wire [ELEM_W-1:0] lane_rd_index;
  wire [LANES*ELEM_W-1:0] lane_rd_elem;
  reg [LANES*CPLX_W-1:0] lane_rd_value;
  reg [LANES*8-1:0] lane_rd_exp;
  wire [CPLX_W-1:0] lane_rd_scalar = {
    vec_reg[lane_rd_beam][lane_rd_index][VW+MANT_W-1:VW],
    vec_reg[lane_rd_beam][lane_rd_index][MANT_W-1:0]
  };
  wire [7:0] lane_rd_scalar_exp = vec_reg[lane_rd_beam][lane_rd_index][EXP_POS+7:EXP_POS];

  wire diag_valid;
  wire [BEAM_W-1:0] diag_beam_id;
  wire [MANT_W-1:0] diag_h_mag;
  wire axpy_valid;
  wire [BEAM_W-1:0] axpy_beam;
  wire [LANES*ELEM_W-1:0] axpy_elem;
  wire [LANES-1:0] axpy_live;
  wire [LANES*VW-1:0] axpy_re;
  wire [LANES*VW-1:0] axpy_im;
  wire dot_valid;
  wire [BEAM_W-1:0] dot_beam;
  wire [ACC_W-1:0] dot_re;
  wire [ACC_W-1:0] dot_im;
  wire recip_valid;
  wire [BEAM_W-1:0] recip_beam;
  wire [ELEM_W-1:0] recip_index;
  wire recip_q;
  wire recip_zero;
  wire [4:0] recip_lead;
  wire [RECIP_W:0] recip_value;
  reg [ELEM_W-1:0] lane_elem;

  // Read the vector element of each lane
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_elem = lane_rd_elem[lane*ELEM_W+:ELEM_W];
      lane_rd_value[lane*CPLX_W+:CPLX_W] = {
        vec_reg[lane_rd_beam][lane_elem][VW+MANT_W-1:VW],
        vec_reg[lane_rd_beam][lane_elem][MANT_W-1:0]
      };
      lane_rd_exp[lane*8+:8] = vec_reg[lane_rd_beam][lane_elem][EXP_POS+7:EXP_POS];
    end
  end

  lsbf_solver_lane #(
      .N_ELEM (N_ELEM),
      .N_BEAM (N_BEAM),
      .MANT_W (MANT_W),
      .ENGINES(ENGINES),
      .BLK    (BLK),
      .LANES  (LANES),
      .BEAM_W (BEAM_W),
      .ELEM_W (ELEM_W),
      .IDX_W  (IDX_W),
      .CELL_W (CELL_W),
      .VW     (VW),
      .ACC_W  (ACC_W),
      .Q_W    (Q_W),
      .RECIP_W(RECIP_W)
  ) u_lane (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_rst          (ctl_rst),
      .issue            (lane_grant_any),
      .issue_beam       (lane_beam),
      .issue_op         (lane_type[lane_beam]),
      .issue_index      (index_reg[lane_beam]),
      .issue_chunk      (chunk_reg[lane_beam]),
      .issue_row_cell   (row_cell_reg[lane_beam]),
      .sv_rd_en         (sv_rd_en),
      .sv_rd_addr       (sv_rd_addr),
      .sv_rd_data       (sv_rd_data),
      .vec_rd_beam      (lane_rd_beam),
      .vec_rd_index     (lane_rd_index),
      .vec_rd_elem      (lane_rd_elem),
      .vec_rd_scalar    (lane_rd_scalar),
      .vec_rd_scalar_exp(lane_rd_scalar_exp),
      .vec_rd_value     (lane_rd_value),
      .vec_rd_exp       (lane_rd_exp),
      .q_value          (q_reg[lane_rd_beam]),
      .h_value          (h_elem[lane_rd_beam][lane_rd_index]),
      .diag_valid       (diag_valid),
      .diag_beam        (diag_beam_id),
      .diag_h_mag       (diag_h_mag),
      .axpy_valid       (axpy_valid),
      .axpy_beam        (axpy_beam),
      .axpy_elem        (axpy_elem),
      .axpy_live        (axpy_live),
      .axpy_re          (axpy_re),
      .axpy_im          (axpy_im),
      .dot_valid        (dot_valid),
      .dot_beam         (dot_beam),
      .dot_re           (dot_re),
      .dot_im           (dot_im),
      .recip_valid      (recip_valid),
      .recip_beam       (recip_beam),
      .recip_index      (recip_index),
      .recip_q          (recip_q),
      .recip_zero       (recip_zero),
      .recip_lead       (recip_lead),
      .recip_value      (recip_value)
  );

  // Scale pipeline: forward results and their energy, backward results and
  // weights
  wire [BEAM_W-1:0] scale_rd_beam;
  wire [ELEM_W-1:0] scale_rd_index;
  wire [VW-1:0] scale_rd_acc_re = acc_reg[scale_rd_beam][VW-1:0];
  wire [VW-1:0] scale_rd_acc_im = acc_reg[scale_rd_beam][ACC_W+VW-1:ACC_W];
  wire s6_valid;
  wire [1:0] s6_op;
  wire [BEAM_W-1:0] s6_beam;
  wire [ELEM_W-1:0] s6_index;
  wire [MANT_W-1:0] s6_re_mant;
  wire [MANT_W-1:0] s6_im_mant;
  wire [7:0] s6_exp;
  wire s6_fault;
  wire q_valid;
  wire [BEAM_W-1:0] q_beam;
  wire [Q_W-1:0] q_term;

  lsbf_solver_divide #(
      .MANT_W (MANT_W),
      .BEAM_W (BEAM_W),
      .ELEM_W (ELEM_W),
      .VW     (VW),
      .ACC_W  (ACC_W),
      .Q_W    (Q_W),
      .RECIP_W(RECIP_W)
  ) u_divide (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_rst    (ctl_rst),
      .issue      (scale_grant_any),
      .issue_beam (scale_beam),
      .issue_op   (scale_type[scale_beam]),
      .issue_index(scale_index_reg[scale_beam]),
      .rd_beam    (scale_rd_beam),
      .rd_index   (scale_rd_index),
      .rd_vec     (vec_reg[scale_rd_beam][scale_rd_index]),
      .rd_acc     ({scale_rd_acc_im, scale_rd_acc_re}),
      .rd_q_recip (q_recip_reg[scale_rd_beam]),
      .rd_g_mant  (g_mant_reg[scale_rd_beam][scale_rd_index]),
      .rd_g_shift (g_shift_reg[scale_rd_beam][scale_rd_index]),
      .rd_u_lead  (u_lead_reg[scale_rd_beam]),
      .out_valid  (s6_valid),
      .out_op     (s6_op),
      .out_beam   (s6_beam),
      .out_index  (s6_index),
      .out_re     (s6_re_mant),
      .out_im     (s6_im_mant),
      .out_exp    (s6_exp),
      .out_fault  (s6_fault),
      .q_valid    (q_valid),
      .q_beam     (q_beam),
      .q_term     (q_term)
  );

  // Initial forward vector, the channel vector at the forward scale. The
  // write waits a cycle, so the arbiter's choice does not reach the shifter.
  reg init_valid;
  reg [BEAM_W-1:0] init_beam;
  reg [ELEM_W-1:0] init_index;
  reg [CPLX_W-1:0] init_h;
  reg signed [7:0] init_shift;

  always @(posedge clk) begin
    init_beam  <= scale_beam;
    init_index <= scale_index_reg[scale_beam];
    init_h     <= h_elem[scale_beam][scale_index_reg[scale_beam]];
    init_shift <= y_shift_reg[scale_beam] + 8'sd16;
  end

  // Valid bit
  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      init_valid <= 1'b0;
    end else begin
      init_valid <= scale_grant_any && scale_type[scale_beam] == SCALE_INIT;
    end
  end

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

  // Vector store
  always @(posedge clk) begin
    if (init_valid) begin
      vec_reg[init_beam][init_index] <= {
        shift_mant(init_h[CPLX_W-1:MANT_W], init_shift), shift_mant(init_h[MANT_W-1:0], init_shift)
      };
    end
    if (axpy_valid) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (axpy_live[lane]) begin
          vec_reg[axpy_beam][axpy_elem[lane*ELEM_W+:ELEM_W]] <= {
            vec_reg[axpy_beam][axpy_elem[lane*ELEM_W+:ELEM_W]][2*VW-1:VW] - axpy_im[lane*VW+:VW],
            vec_reg[axpy_beam][axpy_elem[lane*ELEM_W+:ELEM_W]][VW-1:0] - axpy_re[lane*VW+:VW]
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

      // Each beam adds its own dot sums, with no beam select before the adder
      if (dot_valid && dot_beam == bi[BEAM_W-1:0]) begin
        acc_reg[bi] <= {acc_reg[bi][2*ACC_W-1:ACC_W] + dot_im, acc_reg[bi][ACC_W-1:0] + dot_re};
      end
    end

    if (diag_valid) begin
      h_max_reg[diag_beam_id] <= h_max_reg[diag_beam_id] | diag_h_mag;
    end

    if (s6_valid && s6_op == SCALE_U) begin
      acc_reg[s6_beam] <= {2 * ACC_W{1'b0}};
      if (s6_u_top > u_top_reg[s6_beam]) u_top_reg[s6_beam] <= s6_u_top;
      if (s6_re_mant != {MANT_W{1'b0}} || s6_im_mant != {MANT_W{1'b0}}) u_any_reg[s6_beam] <= 1'b1;
    end

    if (s6_valid && s6_fault) fault_reg[s6_beam] <= 1'b1;

    if (q_valid) q_reg[q_beam] <= q_reg[q_beam] + q_term;

    if (recip_valid) begin
      if (recip_q) begin
        q_recip_reg[recip_beam] <= recip_value;
      end else begin
        g_mant_reg[recip_beam][recip_index]  <= recip_value;
        g_shift_reg[recip_beam][recip_index] <= 5'd23 - recip_lead;
        if (recip_zero) fault_reg[recip_beam] <= 1'b1;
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

  // Keep each finished result in the working vector until it is published
  // The beam's vector is not written again before its busy bit clears, which
  // only the publication does, so the vector itself is the back buffer.
  reg [N_BEAM-1:0] hold_reg;
  reg [N_BEAM-1:0] ready_reg;
  reg [EXP_W-1:0] ready_exp_reg[0:N_BEAM-1];
  reg ready_fallback_reg[0:N_BEAM-1];
  reg ready_weak_reg[0:N_BEAM-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= {N_BEAM{1'b0}};
    end else begin
      hold_reg <= gen_hold;
    end
  end

  always @(posedge clk) begin
    if (final_out_valid) begin
      ready_exp_reg[final_out_beam]      <= final_w_exp;
      ready_fallback_reg[final_out_beam] <= final_fallback;
      ready_weak_reg[final_out_beam]     <= final_weak;
    end
  end

  // Pick the lowest ready beam that the generator does not hold
  reg publish;
  reg [BEAM_W-1:0] publish_beam;

  always @(*) begin
    publish      = 1'b0;
    publish_beam = {BEAM_W{1'b0}};
    for (bi = N_BEAM - 1; bi >= 0; bi = bi - 1) begin
      if (ready_reg[bi] && !hold_reg[bi]) begin
        publish      = 1'b1;
        publish_beam = bi[BEAM_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      ready_reg <= {N_BEAM{1'b0}};
    end else begin
      for (bi = 0; bi < N_BEAM; bi = bi + 1) begin
        if (final_out_valid && final_out_beam == bi[BEAM_W-1:0]) begin
          ready_reg[bi] <= 1'b1;
        end else if (publish && publish_beam == bi[BEAM_W-1:0]) begin
          ready_reg[bi] <= 1'b0;
        end
      end
    end
  end

  // Make the picked result current
  reg [CPLX_W-1:0] w_reg[0:N_BEAM-1][0:N-1];
  reg [EXP_W-1:0] w_exp_reg[0:N_BEAM-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (bi = 0; bi < N_BEAM; bi = bi + 1) begin
        w_exp_reg[bi] <= {EXP_W{1'b0}};
        for (ki = 0; ki < N; ki = ki + 1) w_reg[bi][ki] <= {CPLX_W{1'b0}};
      end
    end else if (publish && !ctl_rst) begin
      w_exp_reg[publish_beam] <= ready_fallback_reg[publish_beam] ?
          {EXP_W{1'b0}} : ready_exp_reg[publish_beam];
      for (ki = 0; ki < N; ki = ki + 1) begin
        w_reg[publish_beam][ki] <= ready_fallback_reg[publish_beam] ? {CPLX_W{1'b0}} : {
          vec_reg[publish_beam][ki][VW+MANT_W-1:VW], vec_reg[publish_beam][ki][MANT_W-1:0]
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

  // Report the publication in the cycle the new weights are current
  reg sol_valid_reg;
  reg [1:0] sol_beam_reg;
  reg sol_fallback_reg;
  reg sol_weak_reg;

  always @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      sol_valid_reg <= 1'b0;
    end else begin
      sol_valid_reg <= publish;
    end
  end

  always @(posedge clk) begin
    sol_beam_reg             <= 2'd0;
    sol_beam_reg[BEAM_W-1:0] <= publish_beam;
    sol_fallback_reg         <= ready_fallback_reg[publish_beam];
    sol_weak_reg             <= ready_weak_reg[publish_beam];
  end

  assign sol_valid    = sol_valid_reg;
  assign sol_beam     = sol_beam_reg;
  assign sol_fallback = sol_fallback_reg;
  assign sol_weak     = sol_weak_reg;

endmodule
