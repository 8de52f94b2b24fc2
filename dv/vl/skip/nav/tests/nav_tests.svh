// Navigation tests left out of this build

task automatic run_nav_test(input string name, output bit found);
  found = 0;
endtask
