// Corner tests

task automatic run_corner_test(string name, output bit handled);
  handled = 0;
endtask
