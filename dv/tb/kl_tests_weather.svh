// Weather tests

task automatic run_weather_test(string name, output bit handled);
  handled = 0;
endtask
