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

  // Direction of each step, one copy for each of its two adders
  wire [ ITER-1:0] subtract_x;
  wire [ ITER-1:0] subtract_y;

  generate
    if (FOLD != 0) begin : g_fold
      reg  [ XY_W-1:0] x_reg;
      reg  [ XY_W-1:0] y_reg;
      reg  [DIR_W-1:0] dirs_reg;
      reg              vector_reg;
      (* keep *)reg              subtract_x_reg;
      (* keep *)reg              subtract_y_reg;
      wire             fold = in_vector ? in_x[XY_W-1] : in_dirs[DIR_W-1];
      wire [ XY_W-1:0] y_fold = fold ? -in_y : in_y;

      // Fold the left half-plane onto the right
      always @(posedge clk) begin
        x_reg      <= fold ? -in_x : in_x;
        y_reg      <= y_fold;
        dirs_reg   <= {fold, in_dirs[ITER-1:0]};
        vector_reg <= in_vector;
      end

      // Register the first direction beside the folded y
      always @(posedge clk) begin
        subtract_x_reg <= in_vector ? ~y_fold[XY_W-1] : in_dirs[ITER-1];
        subtract_y_reg <= in_vector ? ~y_fold[XY_W-1] : in_dirs[ITER-1];
      end

      assign x_stage[0]      = x_reg;
      assign y_stage[0]      = y_reg;
      assign dirs_stage[0]   = dirs_reg;
      assign vector_stage[0] = vector_reg;
      assign subtract_x[0]   = subtract_x_reg;
      assign subtract_y[0]   = subtract_y_reg;
    end else begin : g_direct
      wire first = in_vector ? ~in_y[XY_W-1] : in_dirs[ITER-1];

      assign x_stage[0]      = in_x;
      assign y_stage[0]      = in_y;
      assign dirs_stage[0]   = in_dirs;
      assign vector_stage[0] = in_vector;
      assign subtract_x[0]   = first;
      assign subtract_y[0]   = first;
    end
  endgenerate

  genvar k;
  generate
    for (k = 0; k < ITER; k = k + 1) begin : g_iter
      wire [ XY_W-1:0] x_shift = $unsigned($signed(x_stage[k]) >>> k);
      wire [ XY_W-1:0] y_shift = $unsigned($signed(y_stage[k]) >>> k);
      wire [ XY_W-1:0] x_next;
      wire [ XY_W-1:0] y_next;
      reg  [ XY_W-1:0] x_reg;
      reg  [ XY_W-1:0] y_reg;
      reg  [DIR_W-1:0] dirs_reg;
      reg              vector_reg;

      // Step toward the x axis, or as recorded
      assign x_next = x_stage[k] + (y_shift ^ {XY_W{~subtract_x[k]}}) +
          {{(XY_W - 1) {1'b0}}, ~subtract_x[k]};
      assign y_next = y_stage[k] + (x_shift ^ {XY_W{subtract_y[k]}}) +
          {{(XY_W - 1) {1'b0}}, subtract_y[k]};

      always @(posedge clk) begin
        x_reg <= x_next;
        y_reg <= y_next;
        dirs_reg <= dirs_stage[k];
        dirs_reg[ITER-1-k] <= subtract_x[k];
        vector_reg <= vector_stage[k];
      end

      // Choose the next direction a cycle ahead, one kept copy per adder
      // A single flop would drive the inversion and carry-in of both adders,
      // and synthesis merges the replayed bits of rotations that share them.
      if (k < ITER - 1) begin : g_direction
        wire direction = vector_stage[k] ? ~y_next[XY_W-1] : dirs_stage[k][ITER-2-k];
        (* keep *)reg  subtract_x_reg;
        (* keep *)reg  subtract_y_reg;

        always @(posedge clk) begin
          subtract_x_reg <= direction;
          subtract_y_reg <= direction;
        end

        assign subtract_x[k+1] = subtract_x_reg;
        assign subtract_y[k+1] = subtract_y_reg;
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
