task automatic run_test_atomic(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
