// Interrupt status and enables

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_irq (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`LSBF_IRQ_W-1:0] hw_events,
    input  wire                   stat_we,
    input  wire                   stat_en_we,
    input  wire                   sig_en_we,
    input  wire                   force_we,
    input  wire [`LSBF_IRQ_W-1:0] wdata,
    input  wire [`LSBF_IRQ_W-1:0] wmask,
    output wire [`LSBF_IRQ_W-1:0] int_stat,
    output wire [`LSBF_IRQ_W-1:0] int_stat_en,
    output wire [`LSBF_IRQ_W-1:0] int_sig_en,
    output wire                   irq
);

  reg [`LSBF_IRQ_W-1:0] stat_reg;
  reg [`LSBF_IRQ_W-1:0] stat_en_reg;
  reg [`LSBF_IRQ_W-1:0] sig_en_reg;
  reg                   irq_reg;
  reg [`LSBF_IRQ_W-1:0] late_events_reg;

  // Delay the events that pulse in their own event cycle
  // Every other source registers its event once, so after this step every
  // event reaches the status register in the cycle after its event cycle.
  localparam [`LSBF_IRQ_W-1:0] SAME_CYCLE = (1 << `LSBF_IRQ_TS_LOADED) |
      (1 << `LSBF_IRQ_WEAK_TRAIN) | (1 << `LSBF_IRQ_FALLBACK) | (1 << `LSBF_IRQ_WEIGHTS_READY);

  wire [`LSBF_IRQ_W-1:0] events = (hw_events & ~SAME_CYCLE) | late_events_reg;

  // Collect sets and clears
  wire [`LSBF_IRQ_W-1:0] force_set = force_we ? (wdata & wmask) : {`LSBF_IRQ_W{1'b0}};
  wire [`LSBF_IRQ_W-1:0] stat_set = (events | force_set) & stat_en_reg;
  wire [`LSBF_IRQ_W-1:0] stat_clear = stat_we ? (wdata & wmask) : {`LSBF_IRQ_W{1'b0}};

  // Let a set win over a clear

  wire [`LSBF_IRQ_W-1:0] stat_next = (stat_reg & ~stat_clear) | stat_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_reg        <= {`LSBF_IRQ_W{1'b0}};
      stat_en_reg     <= `LSBF_INT_STAT_EN_RESET;
      sig_en_reg      <= {`LSBF_IRQ_W{1'b0}};
      irq_reg         <= 1'b0;
      late_events_reg <= {`LSBF_IRQ_W{1'b0}};
    end else begin
      late_events_reg <= hw_events & SAME_CYCLE;
      stat_reg <= stat_next;
      if (stat_en_we) stat_en_reg <= `LSBF_MERGE(stat_en_reg, wdata, wmask);
      if (sig_en_we) sig_en_reg <= `LSBF_MERGE(sig_en_reg, wdata, wmask);
      irq_reg <= |(stat_reg & sig_en_reg);
    end
  end

  assign int_stat    = stat_reg;
  assign int_stat_en = stat_en_reg;
  assign int_sig_en  = sig_en_reg;
  assign irq         = irq_reg;

endmodule
