// Pipelined CORDIC

module lsbf_cordic #(
    parameter XY_W    = 25,
    parameter ANGLE_W = 24,
    parameter ITER    = 20,
    parameter VECTOR  = 0
) (
    input  wire               clk,
    input  wire [   XY_W-1:0] in_x,
    input  wire [   XY_W-1:0] in_y,
    input  wire [ANGLE_W-1:0] in_angle,
    output wire [   XY_W-1:0] out_x,
    output wire [   XY_W-1:0] out_y,
    output wire [ANGLE_W-1:0] out_angle
);

  // Angles are turns scaled by 2^ANGLE_W. Rotation mode turns (in_x, in_y) by
  // in_angle, and vectoring mode drives y to zero and adds the vector's angle
  // to in_angle. Results leave ITER + 1 cycles later, grown by the CORDIC gain
  // of about 1.647, so the inputs must leave that much headroom.

  localparam TABLE_FRAC = 48;
  localparam [ANGLE_W-1:0] HALF_TURN = {1'b1, {(ANGLE_W - 1) {1'b0}}};

  // Arctangent of 2^-index in turns, 48 fraction bits
  function [TABLE_FRAC-1:0] atan_turns;
    input integer index;
    begin
      case (index)
        0: atan_turns = 48'd35184372088832;
        1: atan_turns = 48'd20770547670515;
        2: atan_turns = 48'd10974586953444;
        3: atan_turns = 48'd5570871696862;
        4: atan_turns = 48'd2796246208089;
        5: atan_turns = 48'd1399486241028;
        6: atan_turns = 48'd699913886760;
        7: atan_turns = 48'd349978300884;
        8: atan_turns = 48'd174991820497;
        9: atan_turns = 48'd87496244017;
        10: atan_turns = 48'd43748163730;
        11: atan_turns = 48'd21874087080;
        12: atan_turns = 48'd10937044192;
        13: atan_turns = 48'd5468522177;
        14: atan_turns = 48'd2734261099;
        15: atan_turns = 48'd1367130551;
        16: atan_turns = 48'd683565276;
        17: atan_turns = 48'd341782638;
        18: atan_turns = 48'd170891319;
        19: atan_turns = 48'd85445659;
        20: atan_turns = 48'd42722830;
        21: atan_turns = 48'd21361415;
        22: atan_turns = 48'd10680707;
        23: atan_turns = 48'd5340354;
        24: atan_turns = 48'd2670177;
        25: atan_turns = 48'd1335088;
        26: atan_turns = 48'd667544;
        27: atan_turns = 48'd333772;
        28: atan_turns = 48'd166886;
        29: atan_turns = 48'd83443;
        30: atan_turns = 48'd41722;
        31: atan_turns = 48'd20861;
        default: atan_turns = {TABLE_FRAC{1'b0}};
      endcase
    end
  endfunction

  // Round a table entry at the angle's last bit
  // The 48-bit table rounds to the directly rounded value for every
  // ANGLE_W from 6 to 32, so the double rounding is exact there.
  function [TABLE_FRAC-1:0] atan_rounded;
    input integer index;
    begin
      atan_rounded = atan_turns(index) +
          ({{(TABLE_FRAC - 1) {1'b0}}, 1'b1} << (TABLE_FRAC - 1 - ANGLE_W));
    end
  endfunction

  wire [   XY_W-1:0] x_stage       [0:ITER];
  wire [   XY_W-1:0] y_stage       [0:ITER];
  wire [ANGLE_W-1:0] z_stage       [0:ITER];
  wire [        1:0] quadrant_stage[0:ITER];

  // Direction of each micro-rotation, one copy for each of its three adders
  wire [   ITER-1:0] dir_x;
  wire [   ITER-1:0] dir_y;
  wire [   ITER-1:0] dir_z;

  generate
    if (VECTOR != 0) begin : g_fold
      wire [   XY_W-1:0] y_fold = in_x[XY_W-1] ? -in_y : in_y;
      reg  [   XY_W-1:0] x_reg;
      reg  [   XY_W-1:0] y_reg;
      reg  [ANGLE_W-1:0] z_reg;
      (* keep *) reg dir_x_reg;
      (* keep *) reg dir_y_reg;
      (* keep *) reg dir_z_reg;

      // Fold the left half-plane onto the right
      always @(posedge clk) begin
        if (in_x[XY_W-1]) begin
          x_reg <= -in_x;
          z_reg <= in_angle + HALF_TURN;
        end else begin
          x_reg <= in_x;
          z_reg <= in_angle;
        end
        y_reg <= y_fold;
      end

      // Register the first direction beside the folded y
      always @(posedge clk) begin
        dir_x_reg <= y_fold[XY_W-1];
        dir_y_reg <= y_fold[XY_W-1];
        dir_z_reg <= y_fold[XY_W-1];
      end

      assign x_stage[0]        = x_reg;
      assign y_stage[0]        = y_reg;
      assign z_stage[0]        = z_reg;
      assign quadrant_stage[0] = 2'd0;
      assign dir_x[0]          = dir_x_reg;
      assign dir_y[0]          = dir_y_reg;
      assign dir_z[0]          = dir_z_reg;
    end else begin : g_split
      // Split off the quadrant, iterate on the angle within it
      assign x_stage[0]        = in_x;
      assign y_stage[0]        = in_y;
      assign z_stage[0]        = {2'b00, in_angle[ANGLE_W-3:0]};
      assign quadrant_stage[0] = in_angle[ANGLE_W-1-:2];
      assign dir_x[0]          = 1'b1;
      assign dir_y[0]          = 1'b1;
      assign dir_z[0]          = 1'b1;
    end
  endgenerate

  genvar k;
  generate
    for (k = 0; k < ITER; k = k + 1) begin : g_iter
      localparam [TABLE_FRAC-1:0] STEP_WIDE = atan_rounded(k);
      localparam [ANGLE_W-1:0] STEP = STEP_WIDE[TABLE_FRAC-1-:ANGLE_W];

      wire [XY_W-1:0] x_shift;
      wire [XY_W-1:0] y_shift;
      wire [XY_W-1:0] x_next;
      wire [XY_W-1:0] y_next;
      wire [ANGLE_W-1:0] z_next;
      reg [XY_W-1:0] x_reg;
      reg [XY_W-1:0] y_reg;
      reg [ANGLE_W-1:0] z_reg;
      reg [1:0] quadrant_reg;

      assign x_shift = $unsigned($signed(x_stage[k]) >>> k);
      assign y_shift = $unsigned($signed(y_stage[k]) >>> k);

      // Add or subtract with one adder each, inverting and carrying in
      assign x_next = x_stage[k] + (y_shift ^ {XY_W{dir_x[k]}}) + {{(XY_W - 1) {1'b0}}, dir_x[k]};
      assign y_next = y_stage[k] + (x_shift ^ {XY_W{~dir_y[k]}}) + {{(XY_W - 1) {1'b0}}, ~dir_y[k]};
      assign z_next = z_stage[k] + (STEP ^ {ANGLE_W{dir_z[k]}}) + {{(ANGLE_W - 1) {1'b0}}, dir_z[k]};

      always @(posedge clk) begin
        x_reg <= x_next;
        y_reg <= y_next;
        z_reg <= z_next;
        quadrant_reg <= quadrant_stage[k];
      end

      // Choose the direction of the next micro-rotation, one kept copy per adder
      // A single flop would drive the inversion and carry-in of all three
      // adders, about 2 XY_W + ANGLE_W loads.
      if (k < ITER - 1) begin : g_direction
        wire direction = (VECTOR != 0) ? y_next[XY_W-1] : ~z_next[ANGLE_W-1];
        (* keep *)reg  dir_x_reg;
        (* keep *)reg  dir_y_reg;
        (* keep *)reg  dir_z_reg;

        always @(posedge clk) begin
          dir_x_reg <= direction;
          dir_y_reg <= direction;
          dir_z_reg <= direction;
        end

        assign dir_x[k+1] = dir_x_reg;
        assign dir_y[k+1] = dir_y_reg;
        assign dir_z[k+1] = dir_z_reg;
      end

      assign x_stage[k+1]        = x_reg;
      assign y_stage[k+1]        = y_reg;
      assign z_stage[k+1]        = z_reg;
      assign quadrant_stage[k+1] = quadrant_reg;
    end
  endgenerate

  generate
    if (VECTOR != 0) begin : g_direct
      assign out_x     = x_stage[ITER];
      assign out_y     = y_stage[ITER];
      assign out_angle = z_stage[ITER];
    end else begin : g_quadrant
      reg [   XY_W-1:0] x_reg;
      reg [   XY_W-1:0] y_reg;
      reg [ANGLE_W-1:0] z_reg;

      // Rotate by the quadrant split off at the start
      always @(posedge clk) begin
        case (quadrant_stage[ITER])
          2'd0: begin
            x_reg <= x_stage[ITER];
            y_reg <= y_stage[ITER];
          end
          2'd1: begin
            x_reg <= -y_stage[ITER];
            y_reg <= x_stage[ITER];
          end
          2'd2: begin
            x_reg <= -x_stage[ITER];
            y_reg <= -y_stage[ITER];
          end
          default: begin
            x_reg <= y_stage[ITER];
            y_reg <= -x_stage[ITER];
          end
        endcase
        z_reg <= z_stage[ITER];
      end

      assign out_x     = x_reg;
      assign out_y     = y_reg;
      assign out_angle = z_reg;
    end
  endgenerate

endmodule
