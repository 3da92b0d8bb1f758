// Loads passing stores: violations, replay requests and the store-set predictor.

task automatic run_speculation_test(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
