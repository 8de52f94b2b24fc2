// Manual training window timer

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_train_manual #(
    parameter N_BEAM = 4
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 ctl_rst,
    input  wire                                 ctrl_auto,
    input  wire [                   N_BEAM-1:0] cfg_train_en,
    input  wire [                32*N_BEAM-1:0] cfg_train_offset,
    input  wire [`LSBF_TRAIN_SLOT_W*N_BEAM-1:0] train_slot,
    input  wire                                 frame_boundary,
    input  wire [               `LSBF_TS_W-1:0] frame_last,
    output wire                                 treq_valid,
    input  wire                                 treq_ready,
    output wire [                          1:0] treq_beam,
    output wire [               `LSBF_TS_W-1:0] treq_start,
    output wire [       `LSBF_TRAIN_SLOT_W-1:0] treq_slot,
    output wire                                 treq_lag_set,
    output wire [              `LSBF_LAG_W-1:0] treq_lag
);

  localparam TS_W = `LSBF_TS_W;
  localparam SLOT_W = `LSBF_TRAIN_SLOT_W;
  localparam OFFSET_W = 32;

  reg [N_BEAM-1:0] pend_reg;
  reg [TS_W-1:0] base_reg;
  reg valid_reg;
  reg [1:0] beam_reg;
  reg [TS_W-1:0] start_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [N_BEAM-1:0] pick;
  reg [1:0] pick_beam;
  reg [N_BEAM-1:0] en_reg;
  reg [OFFSET_W*N_BEAM-1:0] offset_all_reg;
  reg [OFFSET_W-1:0] offset_reg;
  reg [1:0] first_beam;
  reg [1:0] second_beam;
  integer i;

  wire stop = ctrl_auto || ctl_rst;

  // Load nothing while a boundary is noted. The pick and base_reg still belong to the old
  // boundary in that cycle, and its waiting requests are being replaced.
  wire load = |pend_reg && (!valid_reg || treq_ready) && !frame_boundary;

  // Pick the lowest waiting beam
  always @(*) begin
    pick      = {N_BEAM{1'b0}};
    pick_beam = 2'd0;
    for (i = N_BEAM - 1; i >= 0; i = i - 1) begin
      if (pend_reg[i]) begin
        pick      = {{(N_BEAM - 1) {1'b0}}, 1'b1} << i;
        pick_beam = i[1:0];
      end
    end
  end

  // Copy the training settings
  always @(posedge clk) begin
    en_reg         <= cfg_train_en;
    offset_all_reg <= cfg_train_offset;
  end

  // Find the first beam of a boundary and the one after the pick
  always @(*) begin
    first_beam  = 2'd0;
    second_beam = 2'd0;
    for (i = N_BEAM - 1; i >= 0; i = i - 1) begin
      if (en_reg[i]) begin
        first_beam = i[1:0];
      end
      if (pend_reg[i] && !pick[i]) begin
        second_beam = i[1:0];
      end
    end
  end

  // Add the offset in carry-selected quarters
  // The second quarter and the high half are summed with and without a carry
  // in, and the carries only select, so the 64-bit start costs a 16-bit add
  // and two multiplexers from registers.
  localparam QUARTER = TS_W / 4;
  localparam HALF = TS_W / 2;

  wire [QUARTER:0] start_q0 = {1'b0, base_reg[QUARTER-1:0]} + {1'b0, offset_reg[QUARTER-1:0]};
  wire [QUARTER:0] start_q1 = {1'b0, base_reg[HALF-1:QUARTER]} + {1'b0, offset_reg[OFFSET_W-1:QUARTER]};
  wire [QUARTER:0] start_q1_up = {1'b0, base_reg[HALF-1:QUARTER]} +
      {1'b0, offset_reg[OFFSET_W-1:QUARTER]} + 1'b1;
  wire [HALF-1:0] base_high_next = base_reg[TS_W-1:HALF] + 1'b1;
  wire start_carry_q0 = start_q0[QUARTER];
  wire start_carry_low = start_carry_q0 ? start_q1_up[QUARTER] : start_q1[QUARTER];
  wire [QUARTER-1:0] start_mid = start_carry_q0 ? start_q1_up[QUARTER-1:0] : start_q1[QUARTER-1:0];
  wire [HALF-1:0] start_high = start_carry_low ? base_high_next : base_reg[TS_W-1:HALF];

  // Note the windows of each boundary
  always @(posedge clk) begin
    if (!rst_n || stop) begin
      pend_reg   <= {N_BEAM{1'b0}};
      base_reg   <= {TS_W{1'b0}};
      offset_reg <= {OFFSET_W{1'b0}};
    end else if (frame_boundary) begin
      pend_reg   <= en_reg;
      base_reg   <= frame_last;
      offset_reg <= offset_all_reg[first_beam*OFFSET_W+:OFFSET_W];
    end else if (load) begin
      pend_reg   <= pend_reg & ~pick;
      offset_reg <= offset_all_reg[second_beam*OFFSET_W+:OFFSET_W];
    end
  end

  // Present one request at a time
  always @(posedge clk) begin
    if (!rst_n || stop) begin
      valid_reg <= 1'b0;
      beam_reg  <= 2'd0;
      start_reg <= {TS_W{1'b0}};
      slot_reg  <= {SLOT_W{1'b0}};
    end else if (load) begin
      valid_reg <= 1'b1;
      beam_reg  <= pick_beam;
      start_reg <= {start_high, start_mid, start_q0[QUARTER-1:0]};
      slot_reg  <= train_slot[pick_beam*SLOT_W+:SLOT_W];
    end else if (treq_ready) begin
      valid_reg <= 1'b0;
    end
  end

  assign treq_valid   = valid_reg;
  assign treq_beam    = beam_reg;
  assign treq_start   = start_reg;
  assign treq_slot    = slot_reg;
  assign treq_lag_set = 1'b0;
  assign treq_lag     = {`LSBF_LAG_W{1'b0}};

endmodule
