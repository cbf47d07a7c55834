task automatic run_uc4_tests(string name, int seed, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
