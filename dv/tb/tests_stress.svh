// Long random and reset tests, included in module tb

task automatic run_stress_test(string name, output bit matched);
  matched = 1;
  case (name)
    default: matched = 0;
  endcase
endtask
