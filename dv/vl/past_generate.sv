// Past value of a generate-local signal

// Under Verilator 5.052 the $past of a signal declared inside a generate loop samples
// lane 0's copy in every lane, so a_wire and a_comb fail in lane 1. The same $past of a
// module-level vector indexed by the genvar samples the right lane.
module past_generate;

  logic clk = 1'b0;
  logic [1:0] value = '0;
  int cycle = 0;

  always #5 clk = ~clk;

  // Count cycles and give the two lanes different values
  always @(posedge clk) begin
    cycle <= cycle + 1;
    value <= 2'(cycle);
    if (cycle == 12) begin
      $display("past_generate: done");
      $finish;
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    wire lane_wire = value[lane];
    logic lane_comb;

    always_comb lane_comb = value[lane];

    a_wire :
    assert property (@(posedge clk) cycle > 2 |-> $past(lane_wire) == $past(value[lane]))
    else $error("lane %0d: past of the generate-local wire is not the lane's own", lane);

    a_comb :
    assert property (@(posedge clk) cycle > 2 |-> $past(lane_comb) == $past(value[lane]))
    else $error("lane %0d: past of the generate-local variable is not the lane's own", lane);
  end

endmodule
