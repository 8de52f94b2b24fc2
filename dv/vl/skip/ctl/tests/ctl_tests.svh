// Control tests left out of this build

task automatic run_ctl_test(input string name, output bit found);
  found = 0;
endtask
