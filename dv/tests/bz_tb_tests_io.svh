task automatic run_test_io(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
