// Receive tests left out of this build

task automatic run_rx_test(input string name, output bit found);
  found = 0;
endtask
