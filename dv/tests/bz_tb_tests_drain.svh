task automatic run_test_drain(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
