// Past value of a generate-local signal

// Under Verilator 5.052 the $past of a signal declared inside a generate loop samples
// lane 0's copy in every lane, so a_wire and a_comb fail in lane 1. The antecedent of |=>
// goes through the same sampling and a_antecedent fails too, as do $rose, $fell, $stable
// and $changed. A module-level vector indexed by the genvar is sampled right (a_vector).
module past_generate;

  logic clk = 1'b0;
  logic [1:0] value = '0;
  logic [1:0] value_q = '0;
  logic [1:0] vector;
  int cycle = 0;
  int failures = 0;

  always #5 clk = ~clk;

  // Count cycles and give the two lanes different values
  always @(posedge clk) begin
    cycle   <= cycle + 1;
    value   <= 2'(cycle);
    value_q <= value;
    if (cycle == 12) begin
      if (failures != 0) $fatal(1, "past_generate: %0d failed checks", failures);
      $display("past_generate: done");
      $finish;
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    wire  lane_wire = value[lane];
    logic lane_comb;

    always_comb lane_comb = value[lane];
    assign vector[lane] = value[lane];

    a_wire :
    assert property (@(posedge clk) cycle > 2 |-> $past(lane_wire) == $past(value[lane]))
    else begin
      failures++;
      $error("lane %0d: past of the generate-local wire is not the lane's own", lane);
    end

    a_comb :
    assert property (@(posedge clk) cycle > 2 |-> $past(lane_comb) == $past(value[lane]))
    else begin
      failures++;
      $error("lane %0d: past of the generate-local variable is not the lane's own", lane);
    end

    a_antecedent :
    assert property (@(posedge clk) cycle > 2 && lane_wire |=> value_q[lane])
    else begin
      failures++;
      $error("lane %0d: |=> took the antecedent from another lane", lane);
    end

    a_vector :
    assert property (@(posedge clk) cycle > 2 |-> $past(vector[lane]) == value_q[lane])
    else begin
      failures++;
      $error("lane %0d: past of the module-level vector is not the lane's own", lane);
    end
  end

endmodule
