// Control tests

task automatic run_control_test(string name, output bit handled);
  handled = 0;
endtask
