// scrub switched on and off under lookups of one hot set
localparam int TOGGLE_SET = 32'h2E5;
localparam int TOGGLE_LINES = 50;
localparam int TOGGLE_ROUNDS = 200;
localparam int TOGGLE_ON_MIN = 20;
localparam int TOGGLE_ON_SPAN = 21;
localparam int TOGGLE_OFF_SPAN = 11;
localparam int TOGGLE_INJECT_ROUNDS = 10;

// access phase of the last SCRUB_CTRL write with ENABLE 1 and with ENABLE 0
longint toggle_on_cycle;
longint toggle_off_cycle;
longint toggle_requests;

always @(posedge clk) begin
  if (rst_n && s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && s_apb_paddr == 12'h050) begin
    if (s_apb_pwdata[0]) toggle_on_cycle = cycle;
    else toggle_off_cycle = cycle;
  end
  if (rst_n && s_req_valid) toggle_requests++;
end

function automatic int toggle_set_of(logic [31:0] status);
  return int'(status[11:0]);
endfunction

// One single-bit error injected by a lookup after the traffic, so that the scrub is the first
// read of the set to find it.
task automatic toggle_final_pass(int set);
  logic [31:0] data;
  logic [31:0] count;
  logic [31:0] status;
  logic [31:0] last;
  logic [39:0] la;
  longint limit;
  longint started;
  int reader;
  int swept;
  la = line_in_set(set, 0);
  reader = 0;
  while (reader < N - 1 && state_of(reader, la) != ST_I) reader++;
  mode[reader] = MODE_DIRECTED;
  apb_wr(12'h028, arm_value(7'h04));
  op(reader, CMD_RD_SHARED, la);
  apb_rd(12'h028, data);
  if (data[31]) tb_error($sformatf("final pass: ECC_INJ still armed after a ReadShared of %h", la));
  apb_wr(12'h024, 32'h0);
  apb_rd(12'h020, count);
  apb_rd(12'h054, status);

  // every set read once, within the background-read bound of each
  limit   = (BACKGROUND_WAIT + 1) * (SETS + 6) + 20;
  started = cycle;
  swept   = 0;
  data    = status;
  apb_wr(12'h050, 32'h0000_0001);
  while (swept < SETS && cycle - started <= limit) begin
    logic [31:0] now;
    apb_rd(12'h054, now);
    swept += (toggle_set_of(now) - toggle_set_of(data) + SETS) % SETS;
    data = now;
  end
  apb_wr(12'h050, 32'h0);
  repeat (10) @(posedge clk);
  apb_rd(12'h054, data);
  $display("final pass: %0d sets in %0d cycles, SCRUB_STATUS %h before, %h after", swept, cycle - started, status, data);
  if (swept < SETS) tb_error($sformatf("final pass: the scrub read %0d sets in %0d cycles", swept, limit));
  if (data[31:16] != status[31:16] + 16'd1 && status[31:16] != 16'hFFFF)
    tb_error($sformatf("final pass: SCRUB_STATUS.PASSES went from %0d to %0d over one pass", status[31:16], data[31:16]));
  apb_rd(12'h020, data);
  if (data[31:16] != count[31:16] || data[15:0] != count[15:0] + 16'd1)
    tb_error($sformatf("final pass: ECC_COUNT %h after the pass, %h before it, expected one more single-bit error", data,
                       count));
  apb_rd(12'h024, last);
  if (!last[31] || last[24] || int'(last[11:0]) != set)
    tb_error($sformatf("final pass: ECC_LAST %h, expected a single-bit error in set %h", last, set));
endtask

task automatic test_scrub_toggle(bit inject);
  logic [31:0] data;
  logic [31:0] status_on;
  logic [31:0] status_off;
  int set;
  int injections;
  int bit_index;
  int moves;
  int enabled;
  int fewest;
  int most;
  longint started;
  longint requests;
  mesh_bp_pct = 0;
  mem_bp_pct = 0;
  snoop_delay_max = 2;
  mem_lat_min = 10;
  mem_lat_max = 20;
  issue_pct = 100;
  max_outstanding = 16;
  wait_home_ready();
  set = TOGGLE_SET % SETS;
  footprint.delete();
  for (int k = 0; k < TOGGLE_LINES; k++) footprint.push_back(line_in_set(set, k));
  for (int a = 0; a < N; a++) begin
    mode[a]     = MODE_RANDOM;
    ops_left[a] = 1000000;
  end
  repeat (200) @(posedge clk);

  // ENABLE 1 for 20 to 40 cycles, then 0 for a few
  injections = 0;
  bit_index = 0;
  moves = 0;
  enabled = 0;
  fewest = SETS;
  most = 0;
  started = cycle;
  toggle_requests = 0;
  apb_rd(12'h054, status_on);
  for (int round = 0; round < TOGGLE_ROUNDS; round++) begin
    int step;
    int on;
    if (inject && round % TOGGLE_INJECT_ROUNDS == 0) begin
      apb_rd(12'h028, data);
      if (!data[31]) begin
        apb_wr(12'h028, arm_value(7'(1 << bit_index)));
        injections++;
        bit_index = (bit_index + 1) % 7;
      end
    end
    apb_wr(12'h050, 32'h0000_0001);
    repeat (TOGGLE_ON_MIN + int'(rnd(TOGGLE_ON_SPAN))) @(posedge clk);
    apb_wr(12'h050, 32'h0);
    apb_rd(12'h054, status_off);
    on = int'(toggle_off_cycle - toggle_on_cycle);
    step = (toggle_set_of(status_off) - toggle_set_of(status_on) + SETS) % SETS;
    moves += step;
    enabled += on;
    if (step < fewest) fewest = step;
    if (step > most) most = step;
    if (step == 0 && on > BACKGROUND_WAIT)
      tb_error($sformatf("round %0d: SCRUB_STATUS.SET stayed at %h while ENABLE was 1 for %0d cycles (%0d to %0d)", round,
                         status_off[11:0], on, toggle_on_cycle, toggle_off_cycle));
    if (step > on)
      tb_error($sformatf("round %0d: SCRUB_STATUS.SET moved by %0d while ENABLE was 1 for %0d cycles", round, step, on));

    // the scrub stands still while disabled
    repeat (int'(rnd(TOGGLE_OFF_SPAN))) @(posedge clk);
    apb_rd(12'h054, status_on);
    if (status_on[11:0] != status_off[11:0])
      tb_error($sformatf("round %0d: SCRUB_STATUS.SET moved from %h to %h with ENABLE 0 since cycle %0d", round,
                         status_off[11:0], status_on[11:0], toggle_off_cycle));
  end
  requests = toggle_requests;
  $display("%s", $sformatf({"%0d rounds in %0d cycles, a request flit valid at s_req in %0d of them, %0d injections, ",
                             "%0d scrub reads in %0d cycles with ENABLE 1, %0d to %0d in a round"},
                            TOGGLE_ROUNDS, cycle - started, requests, injections, moves, enabled, fewest, most));
  for (int a = 0; a < N; a++) if (ops_left[a] > 1) ops_left[a] = 1;
  wait_idle(100000);

  apb_rd(12'h020, data);
  $display("after the traffic: ECC_COUNT %h", data);
  if (data[31:16] != 16'd0) tb_error($sformatf("ECC_COUNT %h shows a double-bit error", data));
  if (inject && (int'(data[15:0]) > injections || data[15:0] == 16'd0))
    tb_error($sformatf("ECC_COUNT %h after %0d single-bit injections", data, injections));
  if (!inject && data[15:0] != 16'd0) tb_error($sformatf("ECC_COUNT %h with no injection", data));
  toggle_final_pass(set);
endtask

task automatic run_test_scrub_toggle(string name, output bit found);
  found = 1;
  case (name)
    "scrub_toggle_hot_set": test_scrub_toggle(0);
    "scrub_toggle_hot_set_inject": test_scrub_toggle(1);
    default: found = 0;
  endcase
endtask
