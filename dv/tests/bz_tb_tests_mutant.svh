// drain request counter, idle and through one drain
task automatic test_drain_request_count();
  logic [15:0] mask = 16'h0004;
  logic [39:0] line[10];
  longint count;
  longint took;
  int expected;
  errors_expected = 1;
  mesh_fixed = 1;
  wait_home_ready();
  count_event(7, 8'h20);

  // masked and unmasked holders, one line per set
  foreach (line[i]) line[i] = line_of_slice(700 + i);
  for (int i = 0; i < 6; i++) op(8 + i % 4, CMD_RD_SHARED, line[i]);
  op(9, CMD_RD_SHARED, line[6]);
  op(24, CMD_RD_SHARED, line[6]);
  op(30, CMD_RD_SHARED, line[7]);
  op(10, CMD_RD_SHARED, line[7]);
  op(31, CMD_RD_UNIQUE, line[8]);
  op(32, CMD_RD_SHARED, line[9]);
  op(33, CMD_RD_SHARED, line[9]);
  read_count(7, count);
  if (count != 0) tb_error($sformatf("%0d drain requests counted with no drain started", count));

  expected = u_refmodel.predicted_named_lines(cluster_agents(mask));
  count_event(7, 8'h20);
  drain_start(mask);
  drain_wait_done(mask, "drain request count", took);
  wait_idle(200000);
  read_count(7, count);
  $display("drain request count: %0d counted, %0d entries named masked agents", count, expected);
  if (count != longint'(expected))
    tb_error($sformatf("%0d drain requests counted for %0d entries naming masked agents", count, expected));
  check_filter_rows(mask, "drain request count");
  drain_stop("drain request count");
endtask

task automatic run_test_mutant(string name, output bit found);
  found = 1;
  case (name)
    "drain_request_count": test_drain_request_count();
    default: found = 0;
  endcase
endtask
