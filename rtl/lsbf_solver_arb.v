// Rotating priority among beams

module lsbf_solver_arb #(
    parameter N_BEAM = 4,
    parameter BEAM_W = 2
) (
    input wire clk,
    input wire rst_n,

    input wire [N_BEAM-1:0] req,

    output reg              grant_any,
    output reg [BEAM_W-1:0] grant_beam,
    output reg [N_BEAM-1:0] grant
);

  localparam [BEAM_W:0] N_BEAM_S = N_BEAM[BEAM_W:0];
  localparam [BEAM_W:0] ONE_STEP = 1;

  reg [BEAM_W-1:0] next_reg;
  reg [BEAM_W-1:0] candidate;
  integer offset;
  integer beam;

  // Step a beam index around the built beams
  function [BEAM_W-1:0] beam_after;
    input [BEAM_W-1:0] start;
    input [BEAM_W:0] step;
    reg [BEAM_W:0] sum;
    begin
      sum = {1'b0, start} + step;
      if (sum >= N_BEAM_S) sum = sum - N_BEAM_S;
      beam_after = sum[BEAM_W-1:0];
    end
  endfunction

  // Grant the first requester from the rotating start
  always @(*) begin
    grant_any  = 1'b0;
    grant_beam = {BEAM_W{1'b0}};
    for (offset = N_BEAM - 1; offset >= 0; offset = offset - 1) begin
      candidate = beam_after(next_reg, offset[BEAM_W:0]);
      if (req[candidate]) begin
        grant_any  = 1'b1;
        grant_beam = candidate;
      end
    end
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin
      grant[beam] = grant_any && grant_beam == beam[BEAM_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      next_reg <= {BEAM_W{1'b0}};
    end else if (grant_any) begin
      next_reg <= beam_after(grant_beam, ONE_STEP);
    end
  end

endmodule
