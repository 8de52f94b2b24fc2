// Reciprocal unit testbench

module tb_recip;

  parameter int W = 24;
  parameter int COUNT = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  logic [W-1:0] in_value = '0;
  logic out_valid;
  logic [W:0] out_value;

  logic [W-1:0] sent[$];
  int checked = 0;
  int errors = 0;

  always #1 clk = ~clk;

  lsbf_recip #(
      .W(W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_value (in_value),
      .out_valid(out_valid),
      .out_value(out_value)
  );

  // Check each result against the exact quotient
  always @(posedge clk) begin
    if (out_valid) begin
      logic [2*W:0] expected;
      logic [W-1:0] divisor;
      divisor  = sent.pop_front();
      expected = (({{W{1'b0}}, 1'b1}) << (2 * W - 1)) / divisor;
      if (out_value !== expected[W:0]) begin
        errors++;
        if (errors < 10) $error("recip(%0h) = %0h, expected %0h", divisor, out_value, expected);
      end
      checked++;
    end
  end

  // Send edge values, then random ones with gaps
  initial begin
    logic [W-1:0] value;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int n = 0; n < COUNT; n++) begin
      if (n < 4) value = {1'b1, {(W - 1) {1'b0}}} + W'(n);
      else if (n < 8) value = {W{1'b1}} - W'(n - 4);
      else value = W'($urandom) | {1'b1, {(W - 1) {1'b0}}};
      in_valid <= ($urandom_range(0, 3) != 0) || n < 8;
      in_value <= value;
      @(posedge clk);
      if (in_valid) sent.push_back(in_value);
    end
    in_valid <= 1'b0;
    repeat (W + 4) @(posedge clk);
    if (sent.size() != 0) $error("%0d results missing", sent.size());
    $display("recip W=%0d: %0d checked, %0d errors", W, checked, errors);
    if (errors != 0 || checked == 0) $error("recip test failed");
    $finish;
  end

endmodule
