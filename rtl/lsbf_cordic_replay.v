// CORDIC with replayable directions

module lsbf_cordic_replay #(
    parameter XY_W = 30,
    parameter ITER = 24,
    parameter FOLD = 1
) (
    input  wire                 clk,
    input  wire                 in_vector,
    input  wire [     XY_W-1:0] in_x,
    input  wire [     XY_W-1:0] in_y,
    input  wire [FOLD+ITER-1:0] in_dirs,
    output wire [     XY_W-1:0] out_x,
    output wire [     XY_W-1:0] out_y,
    output wire [FOLD+ITER-1:0] out_dirs
);

  // Direction bit k set means the step subtracted, as vectoring does while y
  // is not negative. The fold bit, above the steps, negates both inputs. In
  // vectoring mode every bit is decided here and returned in out_dirs, and in
  // replay mode in_dirs is applied as given. The gain is not removed.

  localparam DIR_W = FOLD + ITER;

  wire [ XY_W-1:0] x_stage     [0:ITER];
  wire [ XY_W-1:0] y_stage     [0:ITER];
  wire [DIR_W-1:0] dirs_stage  [0:ITER];
  wire             vector_stage[0:ITER];

  generate
    if (FOLD != 0) begin : g_fold
      reg  [ XY_W-1:0] x_reg;
      reg  [ XY_W-1:0] y_reg;
      reg  [DIR_W-1:0] dirs_reg;
      reg              vector_reg;
      wire             fold = in_vector ? in_x[XY_W-1] : in_dirs[DIR_W-1];

      // Fold the left half-plane onto the right
      always @(posedge clk) begin
        x_reg      <= fold ? -in_x : in_x;
        y_reg      <= fold ? -in_y : in_y;
        dirs_reg   <= {fold, in_dirs[ITER-1:0]};
        vector_reg <= in_vector;
      end

      assign x_stage[0]      = x_reg;
      assign y_stage[0]      = y_reg;
      assign dirs_stage[0]   = dirs_reg;
      assign vector_stage[0] = vector_reg;
    end else begin : g_direct
      assign x_stage[0]      = in_x;
      assign y_stage[0]      = in_y;
      assign dirs_stage[0]   = in_dirs;
      assign vector_stage[0] = in_vector;
    end
  endgenerate

  genvar k;
  generate
    for (k = 0; k < ITER; k = k + 1) begin : g_iter
      wire             subtract = vector_stage[k] ? ~y_stage[k][XY_W-1] : dirs_stage[k][ITER-1-k];
      wire [ XY_W-1:0] x_shift = $unsigned($signed(x_stage[k]) >>> k);
      wire [ XY_W-1:0] y_shift = $unsigned($signed(y_stage[k]) >>> k);
      reg  [ XY_W-1:0] x_reg;
      reg  [ XY_W-1:0] y_reg;
      reg  [DIR_W-1:0] dirs_reg;
      reg              vector_reg;

      // Step toward the x axis, or as recorded
      always @(posedge clk) begin
        x_reg <= x_stage[k] + (y_shift ^ {XY_W{~subtract}}) + {{(XY_W - 1) {1'b0}}, ~subtract};
        y_reg <= y_stage[k] + (x_shift ^ {XY_W{subtract}}) + {{(XY_W - 1) {1'b0}}, subtract};
        dirs_reg <= dirs_stage[k];
        dirs_reg[ITER-1-k] <= subtract;
        vector_reg <= vector_stage[k];
      end

      assign x_stage[k+1]      = x_reg;
      assign y_stage[k+1]      = y_reg;
      assign dirs_stage[k+1]   = dirs_reg;
      assign vector_stage[k+1] = vector_reg;
    end
  endgenerate

  assign out_x    = x_stage[ITER];
  assign out_y    = y_stage[ITER];
  assign out_dirs = dirs_stage[ITER];

endmodule
