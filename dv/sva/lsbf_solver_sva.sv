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

  // Report each accepted result once, and nothing for cleared solves
  a_result_for_busy_beam :
  assert property (sol_valid |-> sol_beam < N_BEAM && busy_reg[sol_beam]);

  a_no_result_in_soft_reset :
  assert property (ctl_rst |=> !sol_valid);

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
    .clk         (clk),
    .rst_n       (rst_n),
    .ctl_rst     (ctl_rst),
    .res_valid   (res_valid),
    .res_beam    (res_beam),
    .busy_reg    (busy_reg),
    .sol_valid   (sol_valid),
    .sol_beam    (sol_beam),
    .sol_fallback(sol_fallback),
    .sol_weak    (sol_weak),
    .w_flat      (w_flat),
    .w_exp       (w_exp),
    .ev_weak     (ev_weak),
    .ev_fallback (ev_fallback)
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
