// Fixed delay line

module lsbf_delay #(
    parameter WIDTH = 1,
    parameter DEPTH = 1,
    parameter RESET = 0
) (
    // A zero-depth line uses no clock, and a line without reset ignores rst_n
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire             clk,
    input  wire             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  generate
    if (DEPTH == 0) begin : g_wire
      assign out_data = in_data;
    end else begin : g_regs
      reg [WIDTH-1:0] stage_reg[0:DEPTH-1];
      integer i;

      // Shift one stage per cycle, clear only when asked to
      always @(posedge clk) begin
        if (RESET != 0 && !rst_n) begin
          for (i = 0; i < DEPTH; i = i + 1) stage_reg[i] <= {WIDTH{1'b0}};
        end else begin
          stage_reg[0] <= in_data;
          for (i = 1; i < DEPTH; i = i + 1) stage_reg[i] <= stage_reg[i-1];
        end
      end

      assign out_data = stage_reg[DEPTH-1];
    end
  endgenerate

endmodule
