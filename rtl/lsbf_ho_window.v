// Handover training window requests

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_ho_window #(
    parameter N_BEAM = 4
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 flush,
    input  wire [               `LSBF_TS_W-1:0] now_next,
    input  wire                                 load_pending,
    input  wire                                 load_done,
    input  wire                                 frame_boundary,
    input  wire [               `LSBF_TS_W-1:0] frame_last,
    input  wire                                 active,
    input  wire [                   N_BEAM-1:0] due_new,
    input  wire [                   N_BEAM-1:0] first_window,
    input  wire [                   N_BEAM-1:0] train_busy,
    input  wire [      `LSBF_DATA_W*N_BEAM-1:0] cfg_train_offset,
    input  wire [     `LSBF_RANGE_W*N_BEAM-1:0] geo_delay,
    input  wire [`LSBF_TRAIN_SLOT_W*N_BEAM-1:0] slot,
    output wire                                 treq_valid,
    input  wire                                 treq_ready,
    output wire [                          1:0] treq_beam,
    output wire [               `LSBF_TS_W-1:0] treq_start,
    output wire [       `LSBF_TRAIN_SLOT_W-1:0] treq_slot,
    output wire                                 treq_lag_set,
    output wire [              `LSBF_LAG_W-1:0] treq_lag,
    output wire                                 skip
);

  localparam TS_W = `LSBF_TS_W;
  localparam DW = `LSBF_DATA_W;
  localparam RW = `LSBF_RANGE_W;
  localparam TW = `LSBF_TRAIN_SLOT_W;
  localparam BW = 2;
  localparam [TS_W-1:0] WIN_LEAD = `LSBF_HO_WIN_LEAD;
  localparam integer LAG_CENTRE_INT = `LSBF_N_LAG / 2;
  localparam [`LSBF_LAG_W-1:0] LAG_CENTRE = LAG_CENTRE_INT[`LSBF_LAG_W-1:0];
  localparam [RW:0] DELAY_BACK = (`LSBF_N_LAG / 2) * 256 - 128;

  localparam [2:0] TQ_IDLE = 3'd0;
  localparam [2:0] TQ_PICK = 3'd1;
  localparam [2:0] TQ_OFFSET = 3'd2;
  localparam [2:0] TQ_LOW = 3'd3;
  localparam [2:0] TQ_HIGH = 3'd4;
  localparam [2:0] TQ_CHECK = 3'd5;
  localparam [2:0] TQ_VALID = 3'd6;
  localparam HALF = TS_W / 2;

  reg [N_BEAM-1:0] due_reg;
  reg [  TS_W-1:0] win_base_reg;
  reg [       2:0] tq_state_reg;
  reg [    BW-1:0] tq_beam_reg;
  reg [    DW-1:0] tq_offset_reg;
  reg [    RW-1:0] tq_raw_delay_reg;
  reg [    DW-1:0] tq_delay_reg;
  reg [      DW:0] tq_shift_reg;
  reg [  HALF-1:0] tq_high_reg;
  reg [    HALF:0] tq_low_reg;
  reg [  TS_W-1:0] tq_start_reg;
  reg              lag_set_reg;

  `include "lsbf_beam_bits.vh"

  // Collect the beams that train in the frame starting at this boundary
  wire window_round = frame_boundary && active && !load_pending;
  wire [BW-1:0] due_beam = beam_first(due_reg);
  wire due_take = tq_state_reg == TQ_IDLE && due_reg != {N_BEAM{1'b0}} && !load_pending &&
      !window_round;
  wire due_busy = due_take && pick(train_busy, due_beam);

  always @(posedge clk) begin
    if (!rst_n || flush || load_done) begin
      due_reg      <= {N_BEAM{1'b0}};
    end else if (window_round) begin
      due_reg      <= due_new;
      win_base_reg <= frame_last;
    end else if (due_take) begin
      due_reg <= due_reg & ~one_hot(due_beam);
    end
  end

  // Place the window on the predicted arrival, adding the offset and the
  // delay first and then the boundary in two halves

  // Measure the lead of the window over now in two halves
  // The low half is taken in TQ_HIGH against the next cycle's now, with its
  // borrow, and the high half in TQ_CHECK, so no 64-bit subtract is needed.
  reg  [  HALF:0] late_low_reg;
  reg  [HALF-1:0] late_now_high_reg;

  always @(posedge clk) begin
    if (tq_state_reg == TQ_HIGH) begin
      late_low_reg      <= {1'b0, tq_low_reg[HALF-1:0]} - {1'b0, now_next[HALF-1:0]};
      late_now_high_reg <= now_next[TS_W-1:HALF];
    end
  end

  wire [HALF-1:0] late_high = tq_start_reg[TS_W-1:HALF] - late_now_high_reg -
      {{(HALF - 1) {1'b0}}, late_low_reg[HALF]};
  wire tq_late = late_high[HALF-1] ||
      (late_high == {HALF{1'b0}} && late_low_reg[HALF-1:0] < WIN_LEAD[HALF-1:0]);

  // Round the delay to samples and step back half the search window in one
  // subtract: ((d + 128) >> 8) - 8 equals (d - 1920) >> 8.
  wire [RW:0] delay_early = {1'b0, tq_raw_delay_reg} - DELAY_BACK;

  always @(posedge clk) begin
    if (!rst_n || flush || load_done) begin
      tq_state_reg <= TQ_IDLE;
      tq_beam_reg  <= {BW{1'b0}};
      lag_set_reg  <= 1'b0;
    end else begin
      case (tq_state_reg)
        TQ_IDLE: begin
          if (due_take && !due_busy) begin
            tq_state_reg <= TQ_PICK;
            tq_beam_reg  <= due_beam;
            lag_set_reg  <= pick(first_window, due_beam);
          end
        end
        TQ_PICK:   tq_state_reg <= TQ_OFFSET;
        TQ_OFFSET: tq_state_reg <= TQ_LOW;
        TQ_LOW:    tq_state_reg <= TQ_HIGH;
        TQ_HIGH:   tq_state_reg <= TQ_CHECK;
        TQ_CHECK: tq_state_reg <= tq_late ? TQ_IDLE : TQ_VALID;
        default: begin
          if (treq_ready) begin
            tq_state_reg <= TQ_IDLE;
          end
        end
      endcase
    end
  end

  // Mirror the valid state in a flag that drives the port
  reg tq_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || load_done) begin
      tq_valid_reg <= 1'b0;
    end else if (tq_state_reg == TQ_CHECK) begin
      tq_valid_reg <= !tq_late;
    end else if (tq_state_reg == TQ_VALID && treq_ready) begin
      tq_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (due_take) begin
      tq_offset_reg    <= cfg_train_offset[due_beam*DW+:DW];
      tq_raw_delay_reg <= geo_delay[due_beam*RW+:RW];
    end
    if (tq_state_reg == TQ_PICK) begin
      tq_delay_reg <= {{7{delay_early[RW]}}, delay_early[RW:8]};
    end
    if (tq_state_reg == TQ_OFFSET) begin
      tq_shift_reg <= {1'b0, tq_offset_reg} + {tq_delay_reg[DW-1], tq_delay_reg};
    end
    if (tq_state_reg == TQ_LOW) begin
      tq_low_reg  <= {1'b0, win_base_reg[HALF-1:0]} + {1'b0, tq_shift_reg[HALF-1:0]};
      tq_high_reg <= win_base_reg[TS_W-1:HALF] + {HALF{tq_shift_reg[DW]}};
    end
    if (tq_state_reg == TQ_HIGH) begin
      tq_start_reg <= {tq_high_reg + {{(HALF - 1) {1'b0}}, tq_low_reg[HALF]}, tq_low_reg[HALF-1:0]};
    end
  end

  assign treq_valid = tq_valid_reg;
  assign treq_beam = tq_beam_reg;
  assign treq_start = tq_start_reg;
  assign treq_slot = slot[tq_beam_reg*TW+:TW];
  assign treq_lag_set = lag_set_reg;
  assign treq_lag = LAG_CENTRE;
  assign skip = due_busy || (tq_state_reg == TQ_CHECK && tq_late) ||
      (window_round && due_reg != {N_BEAM{1'b0}});

endmodule
