// Handover per-beam progress

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_ho_progress #(
    parameter N_BEAM = 4
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 clear,
    input  wire                                 active,
    input  wire                                 geo_valid,
    input  wire [`LSBF_TRAIN_SLOT_W*N_BEAM-1:0] geo_slot,
    input  wire [                 2*N_BEAM-1:0] role_port,
    input  wire [                   N_BEAM-1:0] role_mast_valid,
    input  wire [                   N_BEAM-1:0] assigned,
    input  wire [    `LSBF_SHADOW_W*N_BEAM-1:0] shadow_state,
    input  wire [                   N_BEAM-1:0] train_busy,
    input  wire                                 treq_take,
    input  wire [                          1:0] treq_beam,
    input  wire                                 frame_boundary,
    input  wire [           `LSBF_HO_CNT_W-1:0] cfg_train_interval,
    output wire [                   N_BEAM-1:0] windowed,
    output wire [                   N_BEAM-1:0] swapped,
    output wire [`LSBF_TRAIN_SLOT_W*N_BEAM-1:0] slot,
    output wire [                   N_BEAM-1:0] blocked,
    output wire [                   N_BEAM-1:0] blocked_now,
    output wire [                   N_BEAM-1:0] due_new
);

  localparam SW = `LSBF_SHADOW_W;
  localparam TW = `LSBF_TRAIN_SLOT_W;
  localparam CW = `LSBF_HO_CNT_W;
  localparam PW = 2;
  localparam BW = 2;

  integer                 b;
  integer                 c;

  reg     [ 2*N_BEAM-1:0] settle_reg;
  reg     [   N_BEAM-1:0] windowed_reg;
  reg     [   N_BEAM-1:0] swapped_reg;
  reg     [   N_BEAM-1:0] stale_reg;
  reg     [CW*N_BEAM-1:0] since_reg;
  reg     [TW*N_BEAM-1:0] slot_reg;
  reg     [   N_BEAM-1:0] blocked_reg;

  // Pick out fields of one beam
  function [PW-1:0] port_of;
    input [PW*N_BEAM-1:0] ports;
    input integer beam;
    begin
      port_of = ports[beam*PW+:PW];
    end
  endfunction

  // Judge the slot of every beam against the higher ranks
  reg [N_BEAM-1:0] blocked_comb;

  always @* begin
    blocked_comb = {N_BEAM{1'b0}};
    for (b = 0; b < N_BEAM; b = b + 1) begin
      for (c = 0; c < N_BEAM; c = c + 1) begin
        if (c != b && active && role_mast_valid[b] && role_mast_valid[c] &&
            settle_reg[2*b+1] && settle_reg[2*c+1] &&
            port_of(
                role_port, c
            ) < port_of(
                role_port, b
            ) && slot_reg[c*TW+:TW] == slot_reg[b*TW+:TW]) begin
          blocked_comb[b] = 1'b1;
        end
      end
    end
  end

  // Spot a swap landing, the shadow entering guard
  reg [N_BEAM-1:0] guard_seen_reg;
  reg [N_BEAM-1:0] swap_landed;

  always @* begin
    for (b = 0; b < N_BEAM; b = b + 1) begin
      swap_landed[b] = shadow_state[b*SW+:SW] == `LSBF_SHADOW_GUARD && !guard_seen_reg[b];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      guard_seen_reg <= {N_BEAM{1'b0}};
    end else begin
      for (b = 0; b < N_BEAM; b = b + 1) begin
        guard_seen_reg[b] <= shadow_state[b*SW+:SW] == `LSBF_SHADOW_GUARD;
      end
    end
  end

  // Count settled predictions, windows and swaps on each mast
  always @(posedge clk) begin
    if (clear) begin
      settle_reg   <= {(2 * N_BEAM) {1'b0}};
      windowed_reg <= {N_BEAM{1'b0}};
      swapped_reg  <= {N_BEAM{1'b0}};
      stale_reg    <= {N_BEAM{1'b0}};
      since_reg    <= {(CW * N_BEAM) {1'b0}};
      slot_reg     <= {(TW * N_BEAM) {1'b0}};
      blocked_reg  <= {N_BEAM{1'b0}};
    end else begin
      if (geo_valid) begin
        slot_reg <= geo_slot;
      end
      blocked_reg <= blocked_comb;
      for (b = 0; b < N_BEAM; b = b + 1) begin
        if (assigned[b]) begin
          settle_reg[2*b+:2] <= 2'd0;
          windowed_reg[b] <= 1'b0;
          swapped_reg[b] <= 1'b0;
          since_reg[b*CW+:CW] <= {CW{1'b0}};
          // A result for the old mast may still land, so let it pass uncounted
          stale_reg[b] <= train_busy[b] || shadow_state[b*SW+:SW] == `LSBF_SHADOW_READY ||
              shadow_state[b*SW+:SW] == `LSBF_SHADOW_QUEUED;
        end else begin
          if (geo_valid && !settle_reg[2*b+1]) begin
            settle_reg[2*b+:2] <= settle_reg[2*b+:2] + 2'd1;
          end
          if (treq_take && treq_beam == b[BW-1:0]) begin
            windowed_reg[b] <= 1'b1;
            since_reg[b*CW+:CW] <= {CW{1'b0}};
          end else if (frame_boundary && active && since_reg[b*CW+:CW] != {CW{1'b1}}) begin
            since_reg[b*CW+:CW] <= since_reg[b*CW+:CW] + 1'b1;
          end
          if (swap_landed[b] && stale_reg[b]) begin
            stale_reg[b] <= 1'b0;
          end else if (swap_landed[b]) begin
            swapped_reg[b] <= 1'b1;
          end
        end
      end
    end
  end

  // Decide which beams train in the frame that starts now
  wire [CW-1:0] interval = (cfg_train_interval == {CW{1'b0}}) ? {{(CW - 1) {1'b0}}, 1'b1} :
      cfg_train_interval;
  reg [N_BEAM-1:0] due_comb;

  always @* begin
    for (b = 0; b < N_BEAM; b = b + 1) begin
      due_comb[b] = role_mast_valid[b] && settle_reg[2*b+1] && !blocked_reg[b] &&
          (!windowed_reg[b] || (since_reg[b*CW+:CW] + 1'b1 >= interval));
    end
  end

  assign windowed    = windowed_reg;
  assign swapped     = swapped_reg;
  assign slot        = slot_reg;
  assign blocked     = blocked_reg;
  assign blocked_now = blocked_comb;
  assign due_new     = due_comb;

endmodule
