// Directed tests of requests that meet on one address or resource, included in module tb

task automatic run_meet_test(string name, output bit matched);
  matched = 1;
  case (name)
    default: matched = 0;
  endcase
endtask
