// Weight solver checkers

`include "lsbf_defs.vh"

module lsbf_recip_sva #(
    parameter int W = 24
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid
);

  localparam int LATENCY = W + 1;

  int running_cycles;

  // Count the cycles since reset ended
  always_ff @(posedge clk) begin
    if (!rst_n) running_cycles <= 0;
    else if (running_cycles < LATENCY + 1) running_cycles <= running_cycles + 1;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Return one result per input, exactly LATENCY cycles later
  a_latency :
  assert property (running_cycles > LATENCY |-> out_valid == $past(in_valid, LATENCY));

  a_quiet_after_reset :
  assert property (running_cycles <= LATENCY |-> !out_valid);

endmodule

module lsbf_solver_sva #(
    parameter int N_ELEM = 16,
    parameter int N_BEAM = 4
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       ctl_rst,
    input logic                                       res_valid,
    input logic [                                1:0] res_beam,
    input logic [                         N_BEAM-1:0] busy_reg,
    input logic [                         N_BEAM-1:0] gen_hold,
    input logic [                         N_BEAM-1:0] qr_done,
    input logic [                         N_BEAM-1:0] copy_pend_reg,
    input logic                                       copy_busy_reg,
    input logic [                                1:0] copy_beam_reg,
    input logic                                       copy_back_reg,
    input logic [                                1:0] copy_back_beam_reg,
    input logic                                       sol_valid,
    input logic [                                1:0] sol_beam,
    input logic                                       sol_fallback,
    input logic                                       sol_weak,
    input logic [N_BEAM*N_ELEM*`LSBF_MANT_CPLX_W-1:0] w_flat,
    input logic [             N_BEAM*`LSBF_EXP_W-1:0] w_exp,
    input logic                                       ev_weak,
    input logic                                       ev_fallback
);

  localparam int MANT_W = `LSBF_MANT_W;
  localparam int CPLX_W = `LSBF_MANT_CPLX_W;
  localparam int EXP_W = `LSBF_EXP_W;
  localparam int RESULT_LIMIT = 20000;

  int busy_cycles[N_BEAM];

  // Count how long each accepted result has been in flight
  always_ff @(posedge clk) begin
    for (int b = 0; b < N_BEAM; b++) begin
      if (!rst_n || !busy_reg[b]) busy_cycles[b] <= 0;
      else busy_cycles[b] <= busy_cycles[b] + 1;
    end
  end

  // Largest part of the reported beam's mantissas
  function automatic int largest_part(input logic [1:0] beam);
    int value;
    int largest = 0;
    for (int e = 0; e < N_ELEM; e++) begin
      for (int half = 0; half < 2; half++) begin
        value = $signed(w_flat[(beam*N_ELEM+e)*CPLX_W+half*MANT_W+:MANT_W]);
        if (value < 0) value = -value;
        if (value > largest) largest = value;
      end
    end
    return largest;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Keep the reset history for the disable conditions. Only the first cycle of a reset is
  // left out of a check, because its registers still hold their values from before it, while
  // the later ones hold reset values and are checked into the first cycle after the reset.
  logic [3:1] rst_n_past;

  always_ff @(posedge clk) begin
    rst_n_past <= {rst_n_past[2:1], rst_n};
  end

  // Report each accepted result once, and nothing for cleared solves
  a_result_for_busy_beam :
  assert property (sol_valid |-> sol_beam < N_BEAM && busy_reg[sol_beam]);

  a_no_result_in_soft_reset :
  assert property (disable iff (!rst_n || (!$sampled(rst_n) && $sampled(rst_n_past[1]))) ctl_rst |=> !sol_valid);

  // The correlator holds a beam's result until its weights are reported
  a_no_result_while_solving :
  assert property (res_valid && !ctl_rst && res_beam < N_BEAM |-> !busy_reg[res_beam]);

  // Raise the events with the result
  a_event_weak :
  assert property (ev_weak == (sol_valid && sol_weak));

  a_event_fallback :
  assert property (ev_fallback == (sol_valid && sol_fallback));

  a_weak_falls_back :
  assert property (sol_valid && sol_weak |-> sol_fallback);

  // Report zero weights on a fallback and normalized mantissas otherwise
  a_fallback_zero :
  assert property (sol_valid && sol_fallback |-> largest_part(
      sol_beam
  ) == 0 && w_exp[sol_beam*EXP_W+:EXP_W] == '0);

  a_adaptive_normalized :
  assert property (sol_valid && !sol_fallback |-> largest_part(
      sol_beam
  ) >= (1 << 20) && largest_part(
      sol_beam
  ) <= (1 << 22));

  // Publish only a beam that the generator did not hold, and change a beam's
  // weights only in its publication
  for (genvar b = 0; b < N_BEAM; b++) begin : g_publish
    a_publish_unheld :
    assert property (disable iff (!rst_n || $sampled(|(~rst_n_past[2:1] & rst_n_past[3:2]))) sol_valid && sol_beam == b |-> !$past(gen_hold[b], 2));

    a_weights_whole :
    assert property (disable iff (!rst_n || (!$sampled(rst_n_past[1]) && $sampled(rst_n_past[2]))) !(sol_valid && sol_beam == b) |-> $stable(
        w_flat[b*N_ELEM*CPLX_W+:N_ELEM*CPLX_W]
    ) && $stable(
        w_exp[b*EXP_W+:EXP_W]
    ));

    a_copy_before_solve :
    assert property (qr_done[b] |-> !copy_pend_reg[b] && !(copy_busy_reg && copy_beam_reg == b) &&
        !(copy_back_reg && copy_back_beam_reg == b));
  end

  // Finish every accepted result in bounded time
  for (genvar b = 0; b < N_BEAM; b++) begin : g_beam
    a_result_in_time :
    assert property (busy_cycles[b] < RESULT_LIMIT);
  end

endmodule

module lsbf_solver_qr_sva #(
    parameter int N_BEAM   = 4,
    parameter int ENGINES  = 8,
    parameter int ENGINE_W = 3
) (
    input logic                clk,
    input logic                rst_n,
    input logic [ ENGINES-1:0] x_send,
    input logic [ENGINE_W-1:0] x_bank      [ENGINES],
    input logic [ ENGINES-1:0] qr_rd,
    input logic [ ENGINES-1:0] sv_rd_en,
    input logic [  N_BEAM-1:0] prefetch_now
);

  // Count the passed-on rows that meet on each bank
  function automatic int routed_to(input int sink);
    int count = 0;
    for (int source = 0; source < ENGINES; source++) begin
      if (x_send[source] && x_bank[source] == sink) count++;
    end
    return count;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Route at most one passed-on row to a bank in a cycle
  for (genvar sink = 0; sink < ENGINES; sink++) begin : g_sink
    a_one_row_per_bank :
    assert property (routed_to(sink) <= 1);
  end

  // Give the solves a bank's read port only when the rotation leaves it free
  a_read_port_free :
  assert property ((sv_rd_en & qr_rd) == '0);

  // Read one snapshot row at a time
  a_one_prefetch :
  assert property ($onehot0(prefetch_now));

endmodule

module lsbf_solver_solve_sva #(
    parameter int N_ELEM = 16,
    parameter int N_BEAM = 4,
    parameter int LANES  = 1,
    parameter int BEAM_W = 2,
    parameter int ELEM_W = 4,
    parameter int IDX_W  = 5
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ctl_rst,
    input logic                    init_valid,
    input logic [      BEAM_W-1:0] init_beam,
    input logic [      ELEM_W-1:0] init_index,
    input logic                    scale_read,
    input logic [             1:0] scale_read_op,
    input logic [      BEAM_W-1:0] scale_read_beam,
    input logic [      ELEM_W-1:0] scale_read_index,
    input logic                    scale_write,
    input logic [      BEAM_W-1:0] scale_write_beam,
    input logic [      ELEM_W-1:0] scale_write_index,
    input logic                    lane_read,
    input logic [             1:0] lane_read_op,
    input logic [      BEAM_W-1:0] lane_read_beam,
    input logic [      ELEM_W-1:0] lane_read_index,
    input logic [       IDX_W-1:0] lane_read_chunk,
    input logic [       LANES-1:0] lane_read_live,
    input logic                    axpy_valid,
    input logic [      BEAM_W-1:0] axpy_beam,
    input logic [LANES*ELEM_W-1:0] axpy_elem,
    input logic [       LANES-1:0] axpy_live,
    input logic                    dot_valid,
    input logic [      BEAM_W-1:0] dot_beam,
    input logic                    q_start,
    input logic [      BEAM_W-1:0] q_start_beam,
    input logic                    q_end,
    input logic [      BEAM_W-1:0] q_end_beam,
    input logic                    recip_end,
    input logic [      BEAM_W-1:0] recip_end_beam,
    input logic                    publish,
    input logic [      BEAM_W-1:0] publish_beam
);

  localparam logic [1:0] LANE_DIAG = 2'd0;
  localparam logic [1:0] LANE_AXPY = 2'd1;
  localparam logic [1:0] LANE_DOT = 2'd2;
  localparam logic [1:0] LANE_QREC = 2'd3;
  localparam logic [1:0] SCALE_U = 2'd2;

  // Writes in flight to each vector element, and sums in flight per beam
  int scale_pending[N_BEAM][N_ELEM];
  int lane_pending[N_BEAM][N_ELEM];
  int recip_pending[N_BEAM];
  int dot_pending[N_BEAM];
  int q_pending[N_BEAM];

  // Count each write from the cycle its operation reads to the cycle it lands
  always_ff @(posedge clk) begin
    if (!rst_n || ctl_rst) begin
      for (int b = 0; b < N_BEAM; b++) begin
        dot_pending[b] <= 0;
        q_pending[b] <= 0;
        recip_pending[b] <= 0;
        for (int e = 0; e < N_ELEM; e++) begin
          scale_pending[b][e] <= 0;
          lane_pending[b][e]  <= 0;
        end
      end
    end else begin
      for (int b = 0; b < N_BEAM; b++) begin
        dot_pending[b] <= dot_pending[b] +
            int'(lane_read && lane_read_op == LANE_DOT && lane_read_beam == b) -
            int'(dot_valid && dot_beam == b);
        q_pending[b] <= q_pending[b] + int'(q_start && q_start_beam == b) -
            int'(q_end && q_end_beam == b);
        recip_pending[b] <= recip_pending[b] +
            int'(lane_read && (lane_read_op == LANE_DIAG || lane_read_op == LANE_QREC) &&
                 lane_read_beam == b) - int'(recip_end && recip_end_beam == b);
        for (int e = 0; e < N_ELEM; e++) begin
          automatic int lane_adds = 0;
          automatic int lane_lands = 0;
          for (int l = 0; l < LANES; l++) begin
            automatic int read_elem = int'(lane_read_chunk) + l;
            automatic int land_elem = int'(axpy_elem[l*ELEM_W+:ELEM_W]);
            if (lane_read && lane_read_op == LANE_AXPY && lane_read_beam == b &&
                lane_read_live[l] && read_elem == e)
              lane_adds++;
            if (axpy_valid && axpy_beam == b && axpy_live[l] && land_elem == e) lane_lands++;
          end
          lane_pending[b][e] <= lane_pending[b][e] + lane_adds - lane_lands;
          scale_pending[b][e] <= scale_pending[b][e] +
              int'(scale_read && scale_read_beam == b && scale_read_index == e) -
              int'(scale_write && scale_write_beam == b && scale_write_index == e);
        end
      end
    end
  end

  function automatic bit lane_inputs_ready();
    if (!lane_read || lane_read_index >= N_ELEM) return 1'b1;
    if (lane_read_op == LANE_QREC) return q_pending[lane_read_beam] == 0;
    if (lane_read_op == LANE_AXPY && scale_pending[lane_read_beam][lane_read_index] != 0)
      return 1'b0;
    if (lane_read_op == LANE_AXPY || lane_read_op == LANE_DOT) begin
      for (int l = 0; l < LANES; l++) begin
        automatic int elem = int'(lane_read_chunk) + l;
        if (lane_read_live[l] && elem < N_ELEM && scale_pending[lane_read_beam][elem] != 0)
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit scale_inputs_ready();
    if (!scale_read || scale_read_index >= N_ELEM) return 1'b1;
    if (scale_pending[scale_read_beam][scale_read_index] != 0) return 1'b0;
    if (lane_pending[scale_read_beam][scale_read_index] != 0) return 1'b0;
    if (init_valid && init_beam == scale_read_beam && init_index == scale_read_index) return 1'b0;
    if (scale_read_op != SCALE_U && recip_pending[scale_read_beam] != 0) return 1'b0;
    if (scale_read_op == SCALE_U && dot_pending[scale_read_beam] != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit writes_apart();
    for (int l = 0; l < LANES; l++) begin
      if (axpy_valid && axpy_live[l] && scale_write && axpy_beam == scale_write_beam &&
          axpy_elem[l*ELEM_W+:ELEM_W] == scale_write_index)
        return 1'b0;
      if (axpy_valid && axpy_live[l] && init_valid && axpy_beam == init_beam &&
          axpy_elem[l*ELEM_W+:ELEM_W] == init_index)
        return 1'b0;
    end
    return !(scale_write && init_valid && scale_write_beam == init_beam &&
             scale_write_index == init_index);
  endfunction

  function automatic bit beam_settled(input logic [BEAM_W-1:0] beam);
    for (int e = 0; e < N_ELEM; e++) begin
      if (scale_pending[beam][e] != 0 || lane_pending[beam][e] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || ctl_rst);

  // Read a vector element, a dot sum or q only after every write issued
  // before it has landed
  a_lane_reads_settled :
  assert property (lane_inputs_ready());

  a_scale_reads_settled :
  assert property (scale_inputs_ready());

  a_publish_settled :
  assert property (publish |-> beam_settled(publish_beam));

  // Land at most one write on an element in a cycle
  a_one_write_per_element :
  assert property (writes_apart());

endmodule

bind lsbf_recip lsbf_recip_sva #(
    .W(W)
) u_recip_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .out_valid(out_valid)
);

bind lsbf_solver lsbf_solver_sva #(
    .N_ELEM(N_ELEM),
    .N_BEAM(N_BEAM)
) u_solver_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_rst           (ctl_rst),
    .res_valid         (res_valid),
    .res_beam          (res_beam),
    .busy_reg          (busy_reg),
    .gen_hold          (gen_hold),
    .qr_done           (qr_done),
    .copy_pend_reg     (copy_pend_reg),
    .copy_busy_reg     (copy_busy_reg),
    .copy_beam_reg     (copy_beam_reg),
    .copy_back_reg     (copy_back_reg),
    .copy_back_beam_reg(copy_back_beam_reg),
    .sol_valid         (sol_valid),
    .sol_beam          (sol_beam),
    .sol_fallback      (sol_fallback),
    .sol_weak          (sol_weak),
    .w_flat            (w_all),
    .w_exp             (w_exp),
    .ev_weak           (ev_weak),
    .ev_fallback       (ev_fallback)
);

bind lsbf_solver_qr lsbf_solver_qr_sva #(
    .N_BEAM  (N_BEAM),
    .ENGINES (ENGINES),
    .ENGINE_W(ENGINE_W)
) u_qr_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .x_send      (x_send),
    .x_bank      (x_bank),
    .qr_rd       (qr_rd),
    .sv_rd_en    (sv_rd_en),
    .prefetch_now(prefetch_now)
);

bind lsbf_solver_solve lsbf_solver_solve_sva #(
    .N_ELEM(N_ELEM),
    .N_BEAM(N_BEAM),
    .LANES (LANES),
    .BEAM_W(BEAM_W),
    .ELEM_W(ELEM_W),
    .IDX_W (IDX_W)
) u_solve_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctl_rst          (ctl_rst),
    .init_valid       (init_valid),
    .init_beam        (init_beam),
    .init_index       (init_index),
    .scale_read       (u_divide.s1_valid),
    .scale_read_op    (u_divide.s1_op),
    .scale_read_beam  (u_divide.s1_beam),
    .scale_read_index (u_divide.s1_index),
    .scale_write      (s6_valid),
    .scale_write_beam (s6_beam),
    .scale_write_index(s6_index),
    .lane_read        (u_lane.l1_valid),
    .lane_read_op     (u_lane.l1_op),
    .lane_read_beam   (u_lane.l1_beam),
    .lane_read_index  (u_lane.l1_index),
    .lane_read_chunk  (u_lane.l1_chunk),
    .lane_read_live   (u_lane.l1_live),
    .axpy_valid       (axpy_valid),
    .axpy_beam        (axpy_beam),
    .axpy_elem        (axpy_elem),
    .axpy_live        (axpy_live),
    .dot_valid        (dot_valid),
    .dot_beam         (dot_beam),
    .q_start          (s6_valid && s6_op == 2'd1),
    .q_start_beam     (s6_beam),
    .q_end            (q_valid),
    .q_end_beam       (q_beam),
    .recip_end        (recip_valid),
    .recip_end_beam   (recip_beam),
    .publish          (final_out_valid),
    .publish_beam     (final_out_beam)
);
