// Nonblocking assignments of a resumed process

// A request engine clears req with a nonblocking assignment when a transfer ends, and the
// next call, made in the same time step, sets it again. Under Verilator 5.052 the clear
// lands after the set, so req stays low and the second transfer never ends. The simulator
// keeps execution order (req stays high, every transfer takes two cycles).
module nba_resume;

  logic clk = 1'b0;
  int   cycle = 0;
  logic req = 1'b0;
  logic ack = 1'b0;
  event start_event;
  event done_event;

  always #5 clk = ~clk;

  // Count cycles and acknowledge every other cycle of a request
  always @(posedge clk) begin
    cycle <= cycle + 1;
    ack   <= req && !ack;
    if (cycle == 20) begin
      $error("nba_resume: second transfer not done after 20 cycles");
      $finish;
    end
  end

  // Serve one transfer per start event
  initial begin
    forever begin
      @(start_event);
      req <= 1'b1;
      do @(posedge clk); while (!ack);
      req <= 1'b0;
      ->done_event;
    end
  end

  // Make two transfers back to back
  initial begin
    repeat (2) @(posedge clk);
    for (int transfer = 0; transfer < 2; transfer++) begin
      ->start_event;
      @(done_event);
      $display("nba_resume: transfer %0d done in cycle %0d", transfer, cycle);
    end
    $finish;
  end

endmodule
