// Handover re-steer requests

`include "lsbf_defs.vh"

module lsbf_ho_resteer #(
    parameter N_BEAM = 4
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             clear,
    input  wire                             active,
    input  wire                             geo_valid,
    input  wire [   `LSBF_DIR_W*N_BEAM-1:0] geo_u,
    input  wire [   `LSBF_DIR_W*N_BEAM-1:0] geo_v,
    input  wire [               N_BEAM-1:0] role_mast_valid,
    input  wire [               N_BEAM-1:0] assigned,
    input  wire [               N_BEAM-1:0] windowed,
    input  wire [`LSBF_SHADOW_W*N_BEAM-1:0] shadow_state,
    input  wire [               N_BEAM-1:0] train_busy,
    input  wire                             treq_valid,
    input  wire                             treq_take,
    input  wire [                      1:0] treq_beam,
    input  wire [      `LSBF_HO_STEP_W-1:0] cfg_resteer_step,
    output wire [               N_BEAM-1:0] resteer_req
);

  localparam UW = `LSBF_DIR_W;
  localparam SW = `LSBF_SHADOW_W;
  localparam BW = 2;

  integer                     b;

  reg     [    UW*N_BEAM-1:0] u_ref_reg;
  reg     [    UW*N_BEAM-1:0] v_ref_reg;
  reg     [       N_BEAM-1:0] resteer_reg;

  // Measure how far each direction has moved at a prediction
  reg     [             UW:0] du;
  reg     [             UW:0] dv;
  reg     [(UW+2)*N_BEAM-1:0] moved_now;
  reg     [(UW+2)*N_BEAM-1:0] step_moved_reg;
  reg                         geo_seen_reg;

  always @(posedge clk) begin
    if (clear) begin
      geo_seen_reg <= 1'b0;
    end else begin
      geo_seen_reg <= geo_valid;
    end
  end

  always @* begin
    for (b = 0; b < N_BEAM; b = b + 1) begin
      du = {geo_u[b*UW+UW-1], geo_u[b*UW+:UW]} - {u_ref_reg[b*UW+UW-1], u_ref_reg[b*UW+:UW]};
      dv = {geo_v[b*UW+UW-1], geo_v[b*UW+:UW]} - {v_ref_reg[b*UW+UW-1], v_ref_reg[b*UW+:UW]};
      moved_now[b*(UW+2)+:UW+2] = {1'b0, du[UW] ? -du : du} + {1'b0, dv[UW] ? -dv : dv};
    end
  end

  always @(posedge clk) begin
    step_moved_reg <= moved_now;
  end

  // Ask for a re-steer in the next cycle when the move reaches a full step
  reg [N_BEAM-1:0] resteer_now;

  always @* begin
    for (b = 0; b < N_BEAM; b = b + 1) begin
      resteer_now[b] = geo_seen_reg && active && role_mast_valid[b] && windowed[b] &&
          !assigned[b] && !train_busy[b] && !(treq_valid && treq_beam == b[BW-1:0]) &&
          shadow_state[b*SW+:SW] == `LSBF_SHADOW_FREE &&
          cfg_resteer_step != {`LSBF_HO_STEP_W{1'b0}} &&
          step_moved_reg[b*(UW+2)+:UW+2] >= {{(UW + 2 - `LSBF_HO_STEP_W) {1'b0}}, cfg_resteer_step};
    end
  end

  // Spot a training result as its shadow becomes ready
  reg [N_BEAM-1:0] ready_seen_reg;
  reg [N_BEAM-1:0] trained_ready;

  always @* begin
    for (b = 0; b < N_BEAM; b = b + 1) begin
      trained_ready[b] = shadow_state[b*SW+:SW] == `LSBF_SHADOW_READY && !ready_seen_reg[b] &&
          train_busy[b];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_seen_reg <= {N_BEAM{1'b0}};
    end else begin
      for (b = 0; b < N_BEAM; b = b + 1) begin
        ready_seen_reg[b] <= shadow_state[b*SW+:SW] == `LSBF_SHADOW_READY;
      end
    end
  end

  // Restart the step from the direction of the newest window, result or re-steer
  always @(posedge clk) begin
    if (clear) begin
      u_ref_reg   <= {(UW * N_BEAM) {1'b0}};
      v_ref_reg   <= {(UW * N_BEAM) {1'b0}};
      resteer_reg <= {N_BEAM{1'b0}};
    end else begin
      resteer_reg <= resteer_now;
      for (b = 0; b < N_BEAM; b = b + 1) begin
        if (resteer_now[b] || trained_ready[b] || (treq_take && treq_beam == b[BW-1:0])) begin
          u_ref_reg[b*UW+:UW] <= geo_u[b*UW+:UW];
          v_ref_reg[b*UW+:UW] <= geo_v[b*UW+:UW];
        end
      end
    end
  end

  assign resteer_req = resteer_reg;

endmodule
