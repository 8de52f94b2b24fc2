// Shared beam state

`include "lsbf_defs.vh"

module lsbf_beam_state #(
    parameter N_BEAM = 4
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             ctl_free,
    input  wire                             sw_ctrl_we,
    // Bits of beams from N_BEAM on are reserved and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                      3:0] sw_ready,
    input  wire [                      3:0] sw_discard,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                             sw_ctrl_err,
    input  wire [               N_BEAM-1:0] gen_ready,
    input  wire [               N_BEAM-1:0] gen_hold,
    input  wire [               N_BEAM-1:0] ho_discard,
    input  wire [               N_BEAM-1:0] swap_queued,
    input  wire [               N_BEAM-1:0] swap_cancel,
    input  wire [               N_BEAM-1:0] apply_swap,
    input  wire                             apply_map,
    input  wire [          `LSBF_MAP_W-1:0] apply_map_word,
    output wire [               N_BEAM-1:0] master_sel,
    output wire [`LSBF_SHADOW_W*N_BEAM-1:0] shadow_state,
    output wire [          `LSBF_MAP_W-1:0] beam_map,
    output wire                             swap_done
);

  localparam SHADOW_W = `LSBF_SHADOW_W;
  localparam MAP_W = `LSBF_MAP_W;
  localparam GUARD_LEN = `LSBF_GUARD_LEN;
  localparam GUARD_W = 6;

  localparam MAP_RX_EN_LSB = 8;
  localparam MAP_TX_MAP_LSB = 16;
  localparam MAP_TX_EN_LSB = 24;

  localparam integer GUARD_LAST_INT = GUARD_LEN - 1;
  localparam [GUARD_W-1:0] GUARD_LAST = GUARD_LAST_INT[GUARD_W-1:0];

  // Keep the map fields of ports below N_BEAM, reserved bits cleared
  function [MAP_W-1:0] port_fields;
    input integer n_port;
    integer port;
    begin
      port_fields = {MAP_W{1'b0}};
      for (port = 0; port < n_port; port = port + 1) begin
        port_fields[2*port+:2] = 2'b11;
        port_fields[MAP_RX_EN_LSB+port] = 1'b1;
        port_fields[MAP_TX_MAP_LSB+2*port+:2] = 2'b11;
        port_fields[MAP_TX_EN_LSB+port] = 1'b1;
      end
    end
  endfunction

  localparam [MAP_W-1:0] MAP_KEEP = port_fields(N_BEAM);
  localparam [MAP_W-1:0] MAP_RESET = `LSBF_MAP_RESET & MAP_KEEP;

  genvar b;

  wire [         N_BEAM-1:0] master_all;
  wire [SHADOW_W*N_BEAM-1:0] shadow_all;
  reg  [          MAP_W-1:0] beam_map_reg;
  reg                        swap_done_reg;

  wire [         N_BEAM-1:0] ctrl_bad;
  wire [         N_BEAM-1:0] swap_taken;

  // Judge each SHADOW_CTRL bit on its beam's state before this cycle's changes
  // A discard that meets a swap accepted in the same cycle does not apply,
  // because the shadow leaves the ready state at the end of the cycle. A
  // ready mark does not apply while the generator holds the shadow, so that
  // a shadow never turns ready with part of a run written.
  generate
    for (b = 0; b < N_BEAM; b = b + 1) begin : g_ctrl
      wire [SHADOW_W-1:0] state = shadow_all[b*SHADOW_W+:SHADOW_W];
      assign ctrl_bad[b] = (sw_ready[b] && (state != `LSBF_SHADOW_FREE || gen_hold[b])) ||
          (sw_discard[b] && ((state != `LSBF_SHADOW_READY) || swap_queued[b]));
    end
  endgenerate

  assign sw_ctrl_err = sw_ctrl_we && (ctrl_bad != {N_BEAM{1'b0}});

  // Step each beam's shadow
  generate
    for (b = 0; b < N_BEAM; b = b + 1) begin : g_beam
      reg [SHADOW_W-1:0] state_reg;
      reg [ GUARD_W-1:0] guard_count_reg;
      reg                master_reg;
      reg [SHADOW_W-1:0] state_next;
      reg [ GUARD_W-1:0] guard_count_next;

      assign swap_taken[b] = (state_reg == `LSBF_SHADOW_QUEUED) && apply_swap[b];

      always @(*) begin
        state_next = state_reg;
        guard_count_next = guard_count_reg;
        case (state_reg)
          `LSBF_SHADOW_FREE: begin
            if ((sw_ctrl_we && sw_ready[b] && !gen_hold[b]) || gen_ready[b]) begin
              state_next = `LSBF_SHADOW_READY;
            end
          end
          `LSBF_SHADOW_READY: begin
            if (swap_queued[b]) begin
              state_next = `LSBF_SHADOW_QUEUED;
            end else if ((sw_ctrl_we && sw_discard[b]) || ho_discard[b]) begin
              state_next = `LSBF_SHADOW_FREE;
            end
          end
          `LSBF_SHADOW_QUEUED: begin
            if (apply_swap[b]) begin
              state_next = `LSBF_SHADOW_GUARD;
              guard_count_next = GUARD_LAST;
            end else if (swap_cancel[b]) begin
              state_next = `LSBF_SHADOW_READY;
            end
          end
          default: begin
            if (guard_count_reg == {GUARD_W{1'b0}}) begin
              state_next = `LSBF_SHADOW_FREE;
            end else begin
              guard_count_next = guard_count_reg - 1'b1;
            end
          end
        endcase

        // Free ready and queued shadows when the sequencer cancels for a control reset
        // A ready mark that lands in the same cycle is dropped as well, because
        // the reset restarts the generator. A swap applied in this cycle left
        // the queue before the cancel, so it completes.
        if (ctl_free && (state_reg != `LSBF_SHADOW_GUARD) && !swap_taken[b]) begin
          state_next = `LSBF_SHADOW_FREE;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg       <= `LSBF_SHADOW_FREE;
          guard_count_reg <= {GUARD_W{1'b0}};
          master_reg      <= 1'b0;
        end else begin
          state_reg       <= state_next;
          guard_count_reg <= guard_count_next;
          master_reg      <= master_reg ^ swap_taken[b];
        end
      end

      assign shadow_all[b*SHADOW_W+:SHADOW_W] = state_reg;
      assign master_all[b] = master_reg;
    end
  endgenerate

  // Apply maps and report swaps
  always @(posedge clk) begin
    if (!rst_n) begin
      beam_map_reg  <= MAP_RESET;
      swap_done_reg <= 1'b0;
    end else begin
      if (apply_map) begin
        beam_map_reg <= apply_map_word & MAP_KEEP;
      end
      swap_done_reg <= |swap_taken;
    end
  end

  assign master_sel   = master_all;
  assign shadow_state = shadow_all;
  assign beam_map     = beam_map_reg;
  assign swap_done    = swap_done_reg;

endmodule
