// Sleep and timekeeping tests of the top-level testbench

task automatic run_sleep_test(input string name, output bit known);
  known = 1'b0;
endtask
