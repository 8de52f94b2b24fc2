// Printed value of a signed part select

// Under Verilator 5.052 a signed part select passed to $display, $fdisplay or $sformat is
// printed with the bits above it when its sign bit is clear, so the low field of {5, 7}
// reads 1310727 and not 7. A negative field prints right, because sign extension covers the
// extra bits. Casting the select to int first prints right (cast_low, cast_slice).
module signed_display;

  logic clk = 1'b0;
  logic [35:0] pair = '0;
  logic [71:0] row = '0;
  int failures = 0;
  string text;

  always #5 clk = ~clk;

  // Load two and four signed fields
  always @(posedge clk) begin
    pair <= {18'sd5, 18'sd7};
    row  <= {18'sd4, -18'sd3, 18'sd2, 18'sd1};
  end

  task automatic expect_text(input string name, input string seen, input string expected);
    if (seen != expected) begin
      failures++;
      $error("%s printed %s, expected %s", name, seen, expected);
    end else begin
      $display("signed_display: %s printed %s", name, seen);
    end
  endtask

  initial begin
    repeat (3) @(posedge clk);
    #1;

    // Print fixed and indexed selects as they are
    $sformat(text, "%0d", $signed(pair[17:0]));
    expect_text("low", text, "7");
    $sformat(text, "%0d", $signed(pair[35:18]));
    expect_text("high", text, "5");
    for (int k = 0; k < 4; k++) begin
      $sformat(text, "%0d", $signed(row[k*18+:18]));
      expect_text($sformatf("slice %0d", k), text, $sformatf("%0d", k == 2 ? -3 : k + 1));
    end

    // Print the same selects through a cast
    $sformat(text, "%0d", int'($signed(pair[17:0])));
    expect_text("cast_low", text, "7");
    $sformat(text, "%0d", int'($signed(row[18+:18])));
    expect_text("cast_slice", text, "2");

    if (failures != 0) $fatal(1, "signed_display: %0d failed checks", failures);
    $display("signed_display: done");
    $finish;
  end

endmodule
