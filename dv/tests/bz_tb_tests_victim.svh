// lookups of one burst, in the order they are pushed
typedef struct {
  int          agent;
  cmd_op_e     cmd;
  logic [39:0] la;
  int          delay;
  bit          may_end;
  bit          after_valid;
  bit          after_single;
  logic [N-1:0] after_holders;
} vic_item_t;

// filter model of the sets a burst uses, saved before the burst and restored for every trial
logic [14:0]  vic_saved_tree[int];
logic [39:0]  vic_saved_line[int];
bit           vic_saved_valid[int];
bit           vic_single[int];
bit           vic_saved_single[int];
logic [N-1:0] vic_holders[logic [39:0]];
logic [N-1:0] vic_trial_holders[logic [39:0]];
logic [N-1:0] vic_seen_targets[logic [39:0]];
int           vic_seen_count[logic [39:0]];
logic [511:0] vic_value[logic [39:0]];
bit           vic_dirty[logic [39:0]];
int           vic_next_k[int];
int           vic_next_agent = 0;
int           vic_bursts = 0;
int           vic_victims = 0;
int           vic_reordered = 0;
int           vic_released = 0;
int           vic_behind = 0;
bit           vic_failed = 0;
longint       vic_accepted[int];

// A held lookup reads at the latest in the fifth cycle after it was taken, so a hit accepted
// at s_req up to five cycles after a miss can still look up one cycle behind it.
localparam int VIC_BEHIND_MAX = 5;

localparam int VIC_MODIFIED = 0;
localparam int VIC_EXCLUSIVE = 1;
localparam int VIC_ONE_POINTER = 2;
localparam int VIC_TWO_POINTERS = 3;
localparam int VIC_COARSE = 4;

// a line never used before in the set
function automatic logic [39:0] vic_fresh(int set);
  if (!vic_next_k.exists(set)) vic_next_k[set] = 16;
  vic_next_k[set]++;
  return line_in_set(set, vic_next_k[set] - 1);
endfunction

// requesters of bursts never hold fill lines
function automatic int vic_requester();
  vic_next_agent = (vic_next_agent + 1) % 16;
  return 48 + vic_next_agent;
endfunction

// one line of the given form, every lookup followed by the tree model
task automatic vic_place(logic [39:0] la, int form, int first, int second, int third);
  case (form)
    VIC_MODIFIED: begin
      plru_op(first, CMD_RD_UNIQUE, la);
      op(first, CMD_STORE, la);
    end
    VIC_EXCLUSIVE: plru_op(first, CMD_RD_SHARED, la);
    VIC_ONE_POINTER: begin
      plru_op(first, CMD_RD_SHARED, la);
      plru_op(second, CMD_RD_SHARED, la);
      plru_op(second, CMD_EVICT, la);
    end
    VIC_TWO_POINTERS: begin
      plru_op(first, CMD_RD_SHARED, la);
      plru_op(second, CMD_RD_SHARED, la);
    end
    default: begin
      plru_op(first, CMD_RD_SHARED, la);
      plru_op(second, CMD_RD_SHARED, la);
      plru_op(third, CMD_RD_SHARED, la);
    end
  endcase
endtask

// fill ways of a set, line k with forms[k], holders drawn from agents 0 to 43
task automatic vic_fill(int set, int forms[$], bit random_agents);
  for (int k = 0; k < forms.size(); k++) begin
    int first;
    int second;
    int third;
    if (random_agents) begin
      first  = int'(rnd(44));
      second = (first + 1 + int'(rnd(43))) % 44;
      third  = (second + 1 + int'(rnd(42))) % 44;
      if (third == first) third = (third + 1) % 44;
    end else begin
      first  = (5 * k + set) % 44;
      second = (first + 7) % 44;
      third  = (first + 19) % 44;
    end
    vic_place(line_in_set(set, k), forms[k], first, second, third);
  end
  plru_compare(set, $sformatf("set %h filled", set));
endtask

function automatic bit vic_in(int values[$], int value);
  foreach (values[i]) if (values[i] == value) return 1;
  return 0;
endfunction

function automatic bit vic_line_in(logic [39:0] lines[$], logic [39:0] la);
  foreach (lines[i]) if (lines[i] == la) return 1;
  return 0;
endfunction

function automatic string vic_lines_text(logic [39:0] lines[$]);
  string text;
  text = "";
  foreach (lines[i]) text = {text, $sformatf(" %h", lines[i])};
  return lines.size() == 0 ? " none" : text;
endfunction

// holders, data and victim class of every valid way, before the burst
function automatic void vic_snapshot(int sets[$]);
  vic_holders.delete();
  vic_value.delete();
  vic_dirty.delete();
  vic_single.delete();
  foreach (sets[i]) begin
    for (int way = 0; way < 16; way++) begin
      logic [39:0] la;
      bit dirty;
      if (!plru_way_valid(sets[i], way)) continue;
      la = plru_line[sets[i]*16+way];
      vic_single[sets[i]*16+way] = plru_single(la);
      vic_holders[la] = u_refmodel.predicted_holders(la);
      dirty = 0;
      for (int a = 0; a < N; a++) if (vic_holders[la][a] && state_of(a, la) == ST_M) dirty = 1;
      vic_dirty[la] = dirty;
      vic_value[la] = dirty ? last_value[la] : mem_line(la);
    end
  end
  vic_saved_tree   = plru_tree;
  vic_saved_line   = plru_line;
  vic_saved_valid  = plru_valid;
  vic_saved_single = vic_single;
endfunction

function automatic void vic_restore();
  plru_tree  = vic_saved_tree;
  plru_line  = vic_saved_line;
  plru_valid = vic_saved_valid;
  vic_single = vic_saved_single;
endfunction

// One lookup by the replacement rule among the ways not in busy. Returns the way, -1 for a
// lookup that takes no way and -2 when every way is busy.
function automatic int vic_take(vic_item_t item, logic [15:0] busy, output logic [39:0] victim, output bit evicts);
  int set;
  int way;
  logic [15:0] invalid;
  logic [15:0] single;
  logic [15:0] free;
  set    = plru_set(item.la);
  victim = '0;
  evicts = 0;
  way    = plru_find(set, item.la);
  if (way >= 0) begin
    plru_touch(set, way);
    if (item.cmd == CMD_EVICT) begin
      plru_valid[set*16+way] = item.after_valid;
      vic_single[set*16+way] = item.after_single;
      vic_trial_holders[item.la] = item.after_holders;
    end
    return way;
  end
  if (!(item.cmd inside {CMD_RD_SHARED, CMD_RD_UNIQUE, CMD_UPGRADE})) return -1;
  invalid = '0;
  single  = '0;
  free    = '0;
  for (int w = 0; w < 16; w++) begin
    if (busy[w]) continue;
    free[w] = 1'b1;
    if (!plru_way_valid(set, w)) invalid[w] = 1'b1;
    else if (vic_single.exists(set * 16 + w) && vic_single[set*16+w]) single[w] = 1'b1;
  end
  if (free == '0) return -2;
  way = plru_pick(set, invalid != '0 ? invalid : single != '0 ? single : free);
  if (plru_way_valid(set, way)) begin
    evicts = 1;
    victim = plru_line[set*16+way];
  end
  plru_line[set*16+way]  = item.la;
  plru_valid[set*16+way] = 1;
  vic_single[set*16+way] = 1;
  plru_touch(set, way);
  return way;
endfunction

function automatic bit vic_row_matches(int set);
  logic [`BZ_ROW_W-1:0] row;
  row = filter_row(set);
  for (int way = 0; way < 16; way++) begin
    logic [`BZ_ENT_DATA_W-1:0] d;
    bit valid;
    d = row[`BZ_ENT_W*way+:`BZ_ENT_DATA_W];
    valid = d[`BZ_SHARERS_W+:`BZ_ST_W] != `BZ_ST_INV;
    if (valid != plru_way_valid(set, way)) return 0;
    if (valid && d[`BZ_ENT_DATA_W-1:`BZ_SHARERS_W+`BZ_ST_W] != plru_line[set*16+way][39:`BZ_SET_BITS+4]) return 0;
  end
  return 1;
endfunction

function automatic bit vic_same_lines(logic [39:0] first[$], logic [39:0] second[$]);
  logic [39:0] a[$];
  logic [39:0] b[$];
  a = first;
  b = second;
  if (a.size() != b.size()) return 0;
  a.sort();
  b.sort();
  foreach (a[i]) if (a[i] != b[i]) return 0;
  return 1;
endfunction

function automatic bit vic_same_order(int first[$], int second[$]);
  if (first.size() != second.size()) return 0;
  foreach (first[i]) if (first[i] != second[i]) return 0;
  return 1;
endfunction

// The burst in one lookup order, where an Evict's way is in use only for the lookups
// before position ends[item]. Leaves the model in the state that order gives.
// A set bit of skip makes the lookup at that place leave out the way that the next lookup
// hits, as for a hit of its set one cycle behind it in the pipeline.
function automatic bit vic_try(vic_item_t items[$], int order[$], int ends[$], bit skip[$], logic [39:0] seen[$],
                               int sets[$], output logic [39:0] predicted[$]);
  logic [15:0] busy[int];
  int taken[int];
  vic_restore();
  vic_trial_holders = vic_holders;
  predicted.delete();
  foreach (sets[i]) busy[sets[i]] = '0;
  foreach (order[i]) begin
    int set;
    int way;
    logic [39:0] victim;
    logic [15:0] excluded;
    bit evicts;
    foreach (items[k]) begin
      if (items[k].may_end && ends[k] == i && taken.exists(k))
        busy[plru_set(items[k].la)][taken[k]] = 1'b0;
    end
    set = plru_set(items[order[i]].la);
    excluded = busy[set];
    if (skip[i]) begin
      int hit;
      hit = plru_find(set, items[order[i+1]].la);
      if (hit >= 0) excluded[hit] = 1'b1;
    end
    way = vic_take(items[order[i]], excluded, victim, evicts);
    if (way == -2) return 0;
    if (way >= 0) begin
      busy[set][way] = 1'b1;
      taken[order[i]] = way;
    end
    if (evicts) begin
      if (!vic_seen_targets.exists(victim) || vic_seen_targets[victim] != vic_trial_holders[victim] ||
          vic_seen_count[victim] != $countones(vic_trial_holders[victim]))
        return 0;
      predicted.push_back(victim);
    end
  end
  if (!vic_same_lines(predicted, seen)) return 0;
  foreach (sets[i]) if (!vic_row_matches(sets[i])) return 0;
  return 1;
endfunction

// every place in the order at which each Evict may have finished
function automatic bit vic_try_ended(vic_item_t items[$], int order[$], bit skip[$], logic [39:0] seen[$],
                                     int sets[$], output int ends[$], output logic [39:0] predicted[$]);
  int position[int];
  int movable[$];
  int n;
  n = order.size();
  ends.delete();
  foreach (order[i]) position[order[i]] = i;
  foreach (items[k]) begin
    ends.push_back(n);
    if (items[k].may_end) begin
      movable.push_back(k);
      ends[k] = position[k] + 1;
    end
  end
  forever begin
    int m;
    if (vic_try(items, order, ends, skip, seen, sets, predicted)) return 1;
    m = 0;
    while (m < movable.size() && ends[movable[m]] == n) begin
      ends[movable[m]] = position[movable[m]] + 1;
      m++;
    end
    if (m == movable.size()) return 0;
    ends[movable[m]]++;
  end
endfunction

// A miss followed in the order by a hit of its set that was valid before the burst, with the
// hit accepted 1 to VIC_BEHIND_MAX cycles after the miss, may have had that hit one cycle
// behind it in the pipeline.
function automatic bit vic_may_skip(vic_item_t items[$], int order[$], int i);
  vic_item_t miss;
  vic_item_t hit;
  longint spacing;
  if (i + 1 >= order.size()) return 0;
  miss = items[order[i]];
  hit  = items[order[i+1]];
  spacing = vic_accepted[order[i+1]] - vic_accepted[order[i]];
  return miss.cmd inside {CMD_RD_SHARED, CMD_RD_UNIQUE, CMD_UPGRADE} && plru_set(miss.la) == plru_set(hit.la) &&
      vic_holders.exists(hit.la) && spacing >= 1 && spacing <= VIC_BEHIND_MAX;
endfunction

// every choice of the pairs of the order whose hit was one cycle behind the miss
function automatic bit vic_try_skipped(vic_item_t items[$], int order[$], logic [39:0] seen[$], int sets[$],
                                       output int ends[$], output bit skip[$], output logic [39:0] predicted[$]);
  int places[$];
  foreach (order[i]) if (vic_may_skip(items, order, i)) places.push_back(i);
  for (int choice = 0; choice < (1 << places.size()); choice++) begin
    skip.delete();
    foreach (order[i]) skip.push_back(1'b0);
    foreach (places[p]) skip[places[p]] = choice[p];
    if (vic_try_ended(items, order, skip, seen, sets, ends, predicted)) return 1;
  end
  return 0;
endfunction

// The lookup order of requests for different lines is free, so every order is tried after
// the order of acceptance at s_req.
function automatic bit vic_search(vic_item_t items[$], int first[$], logic [39:0] seen[$], int sets[$],
                                  output int order[$], output int ends[$], output bit skip[$],
                                  output logic [39:0] predicted[$]);
  int count[$];
  int n;
  int i;
  order = first;
  if (vic_try_skipped(items, order, seen, sets, ends, skip, predicted)) return 1;
  n = order.size();
  for (int k = 0; k < n; k++) count.push_back(0);
  i = 1;
  while (i < n) begin
    if (count[i] < i) begin
      int swap;
      int other;
      other        = i % 2 == 0 ? 0 : count[i];
      swap         = order[other];
      order[other] = order[i];
      order[i]     = swap;
      if (vic_try_skipped(items, order, seen, sets, ends, skip, predicted)) return 1;
      count[i]++;
      i = 1;
    end else begin
      count[i] = 0;
      i++;
    end
  end
  return 0;
endfunction

// Sends the burst, then checks that some lookup order explains every victim and the ways the
// new lines took, and that each victim was recalled from exactly its holders.
task automatic vic_burst(vic_item_t items[$], string what);
  int sets[$];
  int first[$];
  int order[$];
  int ends[$];
  bit skip[$];
  int finished;
  int skipped;
  longint accepted[int];
  logic [39:0] seen[$];
  logic [39:0] predicted[$];
  logic [39:0] expected[$];
  int mark;
  longint start;
  bit found;
  string order_text;

  if (vic_failed) return;
  foreach (items[i]) if (!vic_in(sets, plru_set(items[i].la))) sets.push_back(plru_set(items[i].la));
  vic_snapshot(sets);
  mark  = proto_snoops.size();
  start = cycle;
  foreach (items[i]) begin
    if (items[i].delay > 0) push(items[i].agent, CMD_WAIT, items[i].la, items[i].delay);
    push(items[i].agent, items[i].cmd, items[i].la);
  end
  wait_idle(100000);
  vic_bursts++;

  // outcome of each Evict as the model predicts it
  foreach (items[i]) begin
    if (items[i].cmd == CMD_EVICT) begin
      int st;
      st = u_refmodel.predicted_state(items[i].la);
      items[i].after_valid  = st != int'(`BZ_ST_INV);
      items[i].after_single = st == int'(`BZ_ST_UNIQUE) ||
          (st == int'(`BZ_ST_PTR) && $countones(u_refmodel.predicted_holders(items[i].la)) == 1);
      items[i].after_holders = u_refmodel.predicted_holders(items[i].la);
    end
  end

  // acceptance order at s_req
  foreach (items[i]) begin
    result_t r;
    r = last_result(items[i].agent);
    if (r.la != items[i].la || r.op != items[i].cmd)
      tb_error($sformatf("%s: agent %0d finished %s of %h, expected %s of %h", what, items[i].agent, cmd_name(r.op),
                         r.la, cmd_name(items[i].cmd), items[i].la));
    accepted[i] = accept_cycle[{6'(items[i].agent), 4'(r.txn)}];
    first.push_back(i);
  end
  first.sort() with (accepted[item]);
  vic_accepted = accepted;

  // victims seen at the ports: SnpRecall from recall entries
  vic_seen_targets.delete();
  vic_seen_count.delete();
  for (int j = mark; j < proto_snoops.size(); j++) begin
    logic [39:0] la;
    if (proto_snoops[j].op != int'(`BZ_SNP_RECALL)) continue;
    la = proto_snoops[j].la;
    if (!vic_seen_targets.exists(la)) begin
      vic_seen_targets[la] = '0;
      vic_seen_count[la] = 0;
    end
    vic_seen_targets[la][proto_snoops[j].target] = 1'b1;
    vic_seen_count[la]++;
    if (proto_snoops[j].hid >= `BZ_TRK_N && !vic_line_in(seen, la)) seen.push_back(la);
  end

  found = vic_search(items, first, seen, sets, order, ends, skip, predicted);
  if (!found) begin
    order_text = "";
    foreach (first[i])
      order_text = {order_text, $sformatf(" %s %h (+%0d)", cmd_name(items[first[i]].cmd), items[first[i]].la,
                                          accepted[first[i]] - accepted[first[0]])};
    ends.delete();
    skip.delete();
    foreach (items[k]) begin
      ends.push_back(items.size());
      skip.push_back(1'b0);
    end
    void'(vic_try(items, first, ends, skip, seen, sets, expected));
    tb_error($sformatf("%s: no lookup order explains the outcome. In acceptance order%s the rule recalls%s, the ports show%s",
                       what, order_text, vic_lines_text(expected), vic_lines_text(seen)));
    foreach (sets[i]) plru_compare(sets[i], {what, ", ways the acceptance order gives"});
    vic_failed = 1;
    return;
  end
  order_text = "";
  finished = 0;
  skipped = 0;
  foreach (order[i]) begin
    order_text = {order_text, $sformatf(" %s %h (+%0d)", cmd_name(items[order[i]].cmd), items[order[i]].la,
                                        accepted[order[i]] - accepted[first[0]])};
    if (items[order[i]].may_end && ends[order[i]] < order.size()) begin
      order_text = {order_text, $sformatf(" ended before lookup %0d", ends[order[i]])};
      finished++;
    end
    if (skip[i]) begin
      order_text = {order_text, " leaving out the way of the hit one cycle behind"};
      skipped++;
    end
  end
  if (!vic_same_order(order, first)) vic_reordered++;
  if (finished != 0) vic_released++;
  if (skipped != 0) vic_behind++;
  if (!vic_same_order(order, first)) order_text = {order_text, ", not in acceptance order"};
  $display("%s: lookups%s, victims%s", what, order_text, vic_lines_text(predicted));

  // each victim recalled from its holders alone, dirty data in memory
  foreach (predicted[i]) begin
    logic [39:0] v;
    logic [N-1:0] targets;
    int count;
    v = predicted[i];
    vic_victims++;
    targets = proto_targets(v, `BZ_SNP_RECALL, mark);
    count = 0;
    for (int j = mark; j < proto_snoops.size(); j++)
      if (proto_snoops[j].la == v && proto_snoops[j].op == int'(`BZ_SNP_RECALL)) count++;
    if (targets != vic_trial_holders[v] || count != $countones(vic_trial_holders[v]))
      tb_error($sformatf("%s: victim %h got %0d SnpRecall to %h, expected one to each of %h", what, v, count,
                         targets, vic_trial_holders[v]));
    for (int a = 0; a < N; a++) if (vic_holders[v][a]) expect_state(a, v, ST_I, {what, ", victim holder"});
    if (vic_dirty[v]) expect_memory(v, vic_value[v], {what, ", recalled dirty line"});
    else expect_no_memory_write(v, start, {what, ", clean victim"});
    expect_no_entry(v, {what, ", victim"});
  end

  // the new lines come from memory in E
  foreach (items[i]) begin
    result_t r;
    r = last_result(items[i].agent);
    if (r.err) tb_error($sformatf("%s: %s of %h completed with an error", what, cmd_name(items[i].cmd), items[i].la));
    if (items[i].cmd == CMD_RD_SHARED && !vic_holders.exists(items[i].la)) begin
      expect_grant(items[i].agent, `BZ_GRANT_E, {what, ", miss"});
      expect_value(items[i].agent, mem_line(items[i].la), {what, ", miss"});
    end
  end
  foreach (sets[i]) plru_settle(sets[i]);
endtask

function automatic vic_item_t vic_item(int agent, cmd_op_e cmd, logic [39:0] la, int delay = 0);
  vic_item_t item;
  item.agent        = agent;
  item.cmd          = cmd;
  item.la           = la;
  item.delay        = delay;
  item.may_end      = cmd == CMD_EVICT;
  item.after_valid  = 1;
  item.after_single = 0;
  item.after_holders = '0;
  return item;
endfunction

function automatic vic_item_t vic_miss(int set, int delay = 0);
  return vic_item(vic_requester(), CMD_RD_SHARED, vic_fresh(set), delay);
endfunction

// an agent from 0 to 47 that holds no copy of the line
function automatic int vic_reader(logic [39:0] la, int salt);
  for (int k = 0; k < 48; k++) begin
    int a;
    a = (salt + 11 * k) % 48;
    if (state_of(a, la) == ST_I) return a;
  end
  return 47;
endfunction

function automatic void vic_report(string what);
  $display("%s", $sformatf({"%s: %0d bursts, %0d victims, %0d bursts looked up out of acceptance order, %0d with an Evict ",
                             "finished before a later lookup, %0d with a miss that left out the way of a hit one cycle behind"},
                            what, vic_bursts, vic_victims, vic_reordered, vic_released, vic_behind));
endfunction

// five victim forms in one set, misses back to back
task automatic test_sf_victim_b2b();
  int set = 32'h4a5 % SETS;
  int forms[$];
  vic_item_t items[$];
  longint handed;
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 100;
  wait_home_ready();
  count_event(0, 8'h11);
  for (int k = 0; k < 16; k++) forms.push_back(k % 5);
  vic_fill(set, forms, 0);

  for (int round = 0; round < 8; round++) begin
    int size;
    size = 2 + round % 5;
    items.delete();
    if (round % 2 == 1) begin
      int way;
      way = plru_find(set, line_in_set(set, (3 * round) % 16));
      plru_steer(set, way >= 0 ? way : round % 16, 47);
    end
    if (round == 4) items.push_back(vic_item(vic_reader(plru_line[set*16+5], round), CMD_RD_ONCE, plru_line[set*16+5]));
    for (int i = 0; i < size; i++) items.push_back(vic_miss(set));
    vic_burst(items, $sformatf("set %h round %0d, %0d lookups in one cycle", set, round, items.size()));
    plru_compare(set, $sformatf("set %h after round %0d", set, round));
  end
  read_count(0, handed);
  vic_report("back-to-back victims");
  if (handed != vic_victims) tb_error($sformatf("%0d victims counted by event 0x11, the rule gives %0d", handed, vic_victims));
endtask

// a lookup changes the ways the next one chooses from
task automatic test_sf_victim_bypass();
  int base = 32'h5b1 % SETS;
  int forms[$];
  vic_item_t items[$];
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 100;
  wait_home_ready();

  // one invalid way, then the single holders
  forms = '{VIC_TWO_POINTERS, VIC_EXCLUSIVE, VIC_COARSE, VIC_ONE_POINTER, VIC_TWO_POINTERS, VIC_MODIFIED,
            VIC_COARSE, VIC_TWO_POINTERS, VIC_EXCLUSIVE, VIC_COARSE, VIC_TWO_POINTERS, VIC_ONE_POINTER,
            VIC_COARSE, VIC_TWO_POINTERS, VIC_COARSE};
  for (int spacing = 0; spacing < 4; spacing++) begin
    int set;
    set = (base + 32 + spacing) % SETS;
    vic_fill(set, forms, 0);
    items.delete();
    items.push_back(vic_miss(set));
    items.push_back(vic_miss(set, spacing));
    items.push_back(vic_miss(set, 2 * spacing));
    vic_burst(items, $sformatf("set %h with one invalid way, misses %0d cycles apart", set, spacing));
  end

  // one single holder, then the tree alone
  forms = '{VIC_TWO_POINTERS, VIC_COARSE, VIC_TWO_POINTERS, VIC_COARSE, VIC_TWO_POINTERS, VIC_COARSE,
            VIC_TWO_POINTERS, VIC_EXCLUSIVE, VIC_COARSE, VIC_TWO_POINTERS, VIC_COARSE, VIC_TWO_POINTERS,
            VIC_COARSE, VIC_TWO_POINTERS, VIC_COARSE, VIC_TWO_POINTERS};
  vic_fill((base + 1) % SETS, forms, 0);
  items.delete();
  for (int i = 0; i < 3; i++) items.push_back(vic_miss((base + 1) % SETS));
  vic_burst(items, $sformatf("set %h with one single holder", (base + 1) % SETS));

  // a ReadOnce hit turns the tree for the miss one cycle behind it
  forms.delete();
  for (int k = 0; k < 16; k++) forms.push_back(k % 2 == 0 ? VIC_TWO_POINTERS : VIC_COARSE);
  for (int variant = 0; variant < 4; variant++) begin
    int set;
    int hit_way;
    set = (base + 2 + variant) % SETS;
    vic_fill(set, forms, 0);
    plru_steer(set, 4 * variant, 47);
    hit_way = (4 * variant) ^ (7 - variant);
    items.delete();
    items.push_back(vic_item(vic_reader(plru_line[set*16+hit_way], variant), CMD_RD_ONCE, plru_line[set*16+hit_way]));
    items.push_back(vic_miss(set, 1 + variant % 2));
    items.push_back(vic_miss(set, 2 + variant % 2));
    vic_burst(items, $sformatf("set %h, ReadOnce of way %0d with the tree at way %0d, then misses", set, hit_way,
                               4 * variant));
  end

  // an Evict empties or narrows a way 0 to 4 cycles ahead of a miss
  for (int spacing = 0; spacing < 5; spacing++) begin
    for (int kind = 0; kind < 2; kind++) begin
      int set;
      logic [39:0] la;
      int owner;
      string what;
      set = (base + 6 + 2 * spacing + kind) % SETS;
      forms.delete();
      for (int k = 0; k < 16; k++) forms.push_back(k == 9 ? (kind == 0 ? VIC_EXCLUSIVE : VIC_TWO_POINTERS) :
                                                   k % 2 == 0 ? VIC_TWO_POINTERS : VIC_COARSE);
      vic_fill(set, forms, 0);
      la = line_in_set(set, 9);
      owner = -1;
      for (int a = 0; a < 48; a++) if (owner < 0 && state_of(a, la) != ST_I) owner = a;
      plru_steer(set, plru_find(set, la), 47);
      items.delete();
      items.push_back(vic_item(owner, CMD_EVICT, la));
      items.push_back(vic_miss(set, spacing));
      items.push_back(vic_miss(set, spacing + 1));
      if (kind == 0) what = $sformatf("set %h, Evict of a unique line %0d cycles ahead of a miss", set, spacing);
      else what = $sformatf("set %h, Evict of a two-pointer line %0d cycles ahead of a miss", set, spacing);
      vic_burst(items, what);
    end
  end
  vic_report("same-set bypass");
endtask

// An Evict that empties its way and one that leaves a single pointer, each 1 to 3 cycles ahead
// of a miss. The two Evicts run for the same time, so their ways are in use for the same
// lookups, and the miss must take the single-holder way whenever it takes the Invalid one.
task automatic test_sf_victim_evict_class();
  int base = 32'h5e1 % SETS;
  int forms[$];
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 100;
  wait_home_ready();
  for (int gap = 1; gap < 4; gap++) begin
    bit took[2];
    longint comp[2];
    for (int kind = 0; kind < 2; kind++) begin
      int set;
      int way;
      int owner;
      int requester;
      logic [39:0] la;
      logic [39:0] fresh;
      logic [`BZ_ST_W+`BZ_SHARERS_W-1:0] entry;
      longint evicted;
      longint missed;
      string left;
      string outcome;
      set = (base + 2 * gap + kind) % SETS;
      forms.delete();
      for (int k = 0; k < 16; k++) forms.push_back(k == 9 ? (kind == 0 ? VIC_EXCLUSIVE : VIC_TWO_POINTERS) :
                                                   k % 2 == 0 ? VIC_TWO_POINTERS : VIC_COARSE);
      vic_fill(set, forms, 0);
      la  = line_in_set(set, 9);
      way = plru_find(set, la);
      owner = -1;
      for (int a = 0; a < 48; a++) if (owner < 0 && state_of(a, la) != ST_I) owner = a;
      plru_steer(set, way, 47);
      fresh     = vic_fresh(set);
      requester = vic_requester();
      push(owner, CMD_EVICT, la);
      push(requester, CMD_WAIT, fresh, gap);
      push(requester, CMD_RD_SHARED, fresh);
      wait_idle(100000);
      evicted    = accept_cycle[{6'(owner), 4'(last_result(owner).txn)}];
      missed     = accept_cycle[{6'(requester), 4'(last_result(requester).txn)}];
      comp[kind] = last_result(owner).done - evicted;
      took[kind] = proto_entry(fresh, entry) == way;
      left = "one pointer";
      if (kind == 0) left = "no holder";
      outcome = "not taken";
      if (took[kind]) outcome = "taken";
      $display("set %h: Evict leaving %s, miss %0d cycles behind at s_req, Comp %0d cycles after the Evict, way %0d %s",
               set, left, missed - evicted, comp[kind], way, outcome);
      if (missed - evicted != gap)
        tb_error($sformatf("test setup: miss accepted %0d cycles after the Evict, expected %0d", missed - evicted, gap));
      if (kind == 1 && took[kind] && proto_targets(la, `BZ_SNP_RECALL, 0) != u_refmodel.predicted_holders(la))
        tb_error($sformatf("set %h: narrowed line %h recalled from %h", set, la, proto_targets(la, `BZ_SNP_RECALL, 0)));
    end
    if (comp[0] != comp[1])
      tb_error($sformatf("test setup: the two Evicts got Comp %0d and %0d cycles after their request", comp[0], comp[1]));
    else if (took[0] && !took[1])
      tb_error($sformatf({"miss %0d cycles behind an Evict: the way was taken when the Evict left it Invalid and passed ",
                          "over when it left one pointer, although both Evicts ran for %0d cycles"}, gap, comp[0]));
    else if (!took[0] && took[1])
      tb_error($sformatf({"miss %0d cycles behind an Evict: the way was passed over when the Evict left it Invalid and ",
                          "taken when it left one pointer, although both Evicts ran for %0d cycles"}, gap, comp[0]));
  end
endtask

// sets that share their low bits, looked up in turn
task automatic test_sf_victim_low_bits();
  int base = 32'h4c7 % SETS;
  int sets[4];
  int forms[$];
  vic_item_t items[$];
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 100;
  wait_home_ready();
  sets = '{base, (base + 16) % SETS, (base + SETS / 4) % SETS, (base + SETS / 2) % SETS};
  foreach (sets[s]) begin
    forms.delete();
    for (int k = 0; k < 16; k++) forms.push_back((k + s) % 5);
    vic_fill(sets[s], forms, 0);
  end
  for (int round = 0; round < 6; round++) begin
    items.delete();
    for (int i = 0; i < 4 + round % 3; i++) items.push_back(vic_miss(sets[(i + round) % (2 + round % 3)], i % 2));
    vic_burst(items, $sformatf("round %0d over sets %h %h %h %h", round, sets[0], sets[1], sets[2], sets[3]));
    if (round % 2 == 1) plru_steer(sets[round % 4], round, 47);
  end
  foreach (sets[s]) plru_compare(sets[s], $sformatf("set %h at the end", sets[s]));
  vic_report("sets sharing low bits");
endtask

// every way busy, and the waiters take the ways in the order they free
task automatic test_sf_victim_all_busy();
  int delays[2][2] = '{'{100, 400}, '{400, 100}};
  mesh_fixed  = 1;
  mem_fixed   = 1;
  wait_home_ready();
  count_event(6, 8'h19);
  for (int round = 0; round < 2; round++) begin
    int set;
    logic [39:0] fast;
    logic [39:0] slow;
    logic [39:0] miss[2];
    int owner[2];
    int reader[2];
    int waiter[2];
    int mark;
    longint way_waits;
    logic [N-1:0] holders;
    string what;
    set = (32'h6e1 + round) % SETS;
    mem_latency = 100;
    for (int k = 0; k < 14; k++) begin
      push(2 * k, CMD_RD_SHARED, line_in_set(set, k));
      push(2 * k + 1, CMD_RD_SHARED, line_in_set(set, k));
    end
    wait_idle(100000);
    owner  = '{30, 31};
    reader = '{46, 47};
    waiter = '{48, 49};
    op(owner[0], CMD_RD_SHARED, line_in_set(set, 14));
    op(owner[1], CMD_RD_SHARED, line_in_set(set, 15));
    miss[0] = line_in_set(set, 16);
    miss[1] = line_in_set(set, 17);

    // fourteen ways held by ReadOnce reads of memory, two by forwards of different length
    mem_latency = 600;
    snoop_delay_extra[owner[0]] = delays[round][0];
    snoop_delay_extra[owner[1]] = delays[round][1];
    read_count(6, way_waits);
    mark = proto_snoops.size();
    for (int k = 0; k < 14; k++) push(32 + k, CMD_RD_ONCE, line_in_set(set, k));
    push(reader[0], CMD_RD_SHARED, line_in_set(set, 14));
    push(reader[1], CMD_RD_SHARED, line_in_set(set, 15));
    push(waiter[0], CMD_WAIT, miss[0], 40);
    push(waiter[0], CMD_RD_SHARED, miss[0]);
    push(waiter[1], CMD_WAIT, miss[1], 44);
    push(waiter[1], CMD_RD_SHARED, miss[1]);
    wait_idle(100000);
    snoop_delay_extra[owner[0]] = 0;
    snoop_delay_extra[owner[1]] = 0;

    // the way of the forward that ends first goes to the older waiter
    fast = line_in_set(set, delays[round][0] < delays[round][1] ? 14 : 15);
    slow = line_in_set(set, delays[round][0] < delays[round][1] ? 15 : 14);
    what = $sformatf("set %h with every way busy, line %h freed first", set, fast);
    for (int i = 0; i < 2; i++) begin
      logic [39:0] victim;
      longint freed;
      int r;
      victim = i == 0 ? fast : slow;
      r      = victim == line_in_set(set, 14) ? reader[0] : reader[1];
      freed  = last_result(r).done;
      holders = agent_mask('{victim == line_in_set(set, 14) ? owner[0] : owner[1], r});
      expect_grant(waiter[i], `BZ_GRANT_E, {what, ", waiter"});
      expect_value(waiter[i], mem_line(miss[i]), {what, ", waiter"});
      if (proto_targets(victim, `BZ_SNP_RECALL, mark) != holders)
        tb_error($sformatf("%s: waiter %0d took a way whose line %h got SnpRecall to %h, expected %h", what, i, victim,
                           proto_targets(victim, `BZ_SNP_RECALL, mark), holders));
      if (!first_ar.exists(miss[i]) || first_ar[miss[i]] < freed)
        tb_error($sformatf("%s: waiter %0d read memory at %0d, before its way was free at %0d", what, i,
                           first_ar.exists(miss[i]) ? first_ar[miss[i]] : -1, freed));
      expect_no_entry(victim, what);
      expect_entry(miss[i], `BZ_ST_UNIQUE, agent_mask('{waiter[i]}), what);
    end
    for (int k = 0; k < 14; k++)
      if (proto_targets(line_in_set(set, k), `BZ_SNP_RECALL, mark) != '0)
        tb_error($sformatf("%s: line %h of a busy way recalled", what, line_in_set(set, k)));
    begin
      longint now_waits;
      read_count(6, now_waits);
      $display("%s: %0d way waits", what, now_waits - way_waits);
      if (now_waits - way_waits < 2) tb_error($sformatf("%s: %0d way waits, expected 2", what, now_waits - way_waits));
    end
  end
endtask

// random forms, steering, removals and bursts over three sets sharing their low bits
task automatic test_sf_victim_random();
  int sets[3];
  int forms[$];
  vic_item_t items[$];
  int base;
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 100;
  wait_home_ready();
  base = int'(32'h2d3 + 16 * rnd(8)) % SETS;
  sets = '{base, (base + SETS / 2) % SETS, (base + SETS / 8) % SETS};
  foreach (sets[s]) begin
    forms.delete();
    for (int k = 0; k < 16; k++) forms.push_back(int'(rnd(5)));
    vic_fill(sets[s], forms, 1);
  end

  for (int round = 0; round < 30 && !vic_failed; round++) begin
    logic [39:0] used[$];
    int agents[$];
    int size;

    // tree steering and removals, one at a time
    for (int i = 0; i < int'(rnd(3)); i++) begin
      int set;
      int way;
      set = sets[rnd(3)];
      way = int'(rnd(16));
      if (plru_way_valid(set, way)) plru_op(vic_reader(plru_line[set*16+way], int'(rnd(48))), CMD_RD_ONCE,
                                            plru_line[set*16+way]);
    end
    if (chance(30)) begin
      int set;
      int way;
      logic [39:0] la;
      set = sets[rnd(3)];
      way = int'(rnd(16));
      la = plru_line.exists(set * 16 + way) ? plru_line[set*16+way] : '0;
      if (plru_way_valid(set, way)) begin
        for (int a = 0; a < N; a++) begin
          if (state_of(a, la) inside {ST_S, ST_E}) begin
            plru_op(a, CMD_EVICT, la);
            break;
          end else if (state_of(a, la) == ST_M) begin
            plru_op(a, CMD_WRITEBACK, la);
            break;
          end
        end
      end
    end
    if (chance(25)) begin
      int set;
      int way;
      set = sets[rnd(3)];
      way = int'(rnd(16));
      if (plru_way_valid(set, way)) plru_op(vic_reader(plru_line[set*16+way], int'(rnd(48))), CMD_RD_SHARED,
                                            plru_line[set*16+way]);
    end

    // the burst
    items.delete();
    size = 1 + int'(rnd(6));
    for (int i = 0; i < size; i++) begin
      int pick;
      int set;
      int way;
      pick = int'(rnd(100));
      set  = sets[rnd(3)];
      way  = int'(rnd(16));
      if (pick >= 75 && plru_way_valid(set, way) && !vic_line_in(used, plru_line[set*16+way])) begin
        logic [39:0] la;
        int holder;
        la = plru_line[set*16+way];
        holder = -1;
        for (int a = 0; a < N; a++) if (holder < 0 && state_of(a, la) inside {ST_S, ST_E} && !vic_in(agents, a)) holder = a;
        if (pick >= 90 && holder >= 0) begin
          items.push_back(vic_item(holder, CMD_EVICT, la, int'(rnd(3))));
          agents.push_back(holder);
        end else begin
          int reader;
          reader = vic_reader(la, int'(rnd(48)));
          if (vic_in(agents, reader)) continue;
          items.push_back(vic_item(reader, CMD_RD_ONCE, la, int'(rnd(3))));
          agents.push_back(reader);
        end
        used.push_back(la);
      end else begin
        vic_item_t item;
        item = vic_miss(set, int'(rnd(3)));
        if (vic_in(agents, item.agent)) continue;
        items.push_back(item);
        agents.push_back(item.agent);
      end
    end
    if (items.size() > 0) vic_burst(items, $sformatf("round %0d, %0d lookups", round, items.size()));
  end
  foreach (sets[s]) if (!vic_failed) plru_compare(sets[s], $sformatf("set %h at the end", sets[s]));
  vic_report("random victims");
endtask

// drain rounds: holder lists of the lines and the traffic beside the walk
typedef struct {
  logic [39:0] la;
  int          agents[3];
  int          count;
  bit          dirty;
  bit          narrowed;
} vic_hold_t;

task automatic vic_hold(vic_hold_t h);
  if (h.dirty) begin
    op(h.agents[0], CMD_RD_UNIQUE, h.la);
    op(h.agents[0], CMD_STORE, h.la);
  end else begin
    op(h.agents[0], CMD_RD_SHARED, h.la);
  end
  for (int i = 1; i < h.count; i++) op(h.agents[i], CMD_RD_SHARED, h.la);
  if (h.narrowed) op(h.agents[h.count-1], CMD_EVICT, h.la);
endtask

function automatic vic_hold_t vic_spec(logic [39:0] la, int first, int second = -1, int third = -1, bit dirty = 0,
                                       bit narrowed = 0);
  vic_hold_t h;
  h.la        = la;
  h.agents[0] = first;
  h.agents[1] = second;
  h.agents[2] = third;
  h.count     = third >= 0 ? 3 : second >= 0 ? 2 : 1;
  h.dirty     = dirty && h.count == 1;
  h.narrowed  = narrowed && h.count == 2;
  return h;
endfunction

// agent of a group other than those in the mask
function automatic int vic_unmasked_agent(logic [15:0] mask, int salt);
  for (int k = 0; k < N; k++) begin
    int a;
    a = (salt + 13 * k) % N;
    if (!mask[a/4]) return a;
  end
  return 0;
endfunction

function automatic int vic_unmasked_reader(logic [15:0] mask, logic [39:0] la, int salt);
  for (int k = 0; k < N; k++) begin
    int a;
    a = (salt + 13 * k) % N;
    if (!mask[a/4] && state_of(a, la) == ST_I && cmd_q[a].size() == 0) return a;
  end
  return vic_unmasked_agent(mask, salt);
endfunction

// One drain over the given lines. With traffic, unmasked agents miss in the same sets while the
// walk runs and the masked agents evict or write back some of their lines.
task automatic vic_drain_round(vic_hold_t lines[$], int sets[$], logic [15:0] mask, bit traffic, string what);
  logic [N-1:0] masked;
  logic [N-1:0] holders[logic [39:0]];
  logic [39:0] touched[$];
  logic [39:0] recalled[$];
  int named;
  int drained_lines;
  int mark;
  longint drains;
  longint took;
  logic [31:0] data;

  masked = cluster_agents(mask);
  foreach (lines[i]) vic_hold(lines[i]);
  foreach (lines[i]) holders[lines[i].la] = u_refmodel.predicted_holders(lines[i].la);
  named = u_refmodel.predicted_named_lines(masked);
  count_event(7, 8'h20);
  mark = proto_snoops.size();

  if (traffic) begin
    footprint.delete();
    foreach (sets[s]) for (int k = 0; k < 6; k++) footprint.push_back(vic_fresh(sets[s]));
    issue_pct       = 20;
    snoop_delay_max = 10;
    for (int a = 0; a < N; a++) begin
      if (masked[a]) continue;
      mode[a]     = MODE_RANDOM;
      ops_left[a] = 6;
    end
    repeat (40) @(posedge clk);
  end
  apb_wr(12'h010, {16'd0, mask});
  drain_start(mask);
  if (traffic) begin
    // The masked holders let go of some lines as the walk runs. Their snoop answers wait three
    // cycles, so a copy that an idle agent holds when its removal is pushed is still held when
    // the agent sends it.
    for (int a = 0; a < N; a++) if (masked[a]) snoop_delay_extra[a] = 3;
    foreach (lines[i]) begin
      if (i % 3 != 1) continue;
      repeat (6) @(posedge clk);
      for (int k = 0; k < lines[i].count; k++) begin
        int a;
        a = lines[i].agents[k];
        if (!masked[a] || !agent_idle[a] || cmd_q[a].size() != 0) continue;
        if (state_of(a, lines[i].la) inside {ST_S, ST_E}) begin
          push(a, CMD_EVICT, lines[i].la);
          touched.push_back(lines[i].la);
          break;
        end else if (state_of(a, lines[i].la) == ST_M) begin
          push(a, CMD_WRITEBACK, lines[i].la);
          touched.push_back(lines[i].la);
          break;
        end
      end
    end
    apb_wr(12'h010, 32'h0000_ffff);
    expect_reg(12'h010, {16'd0, mask}, {what, ", DRAIN_MASK written while active"});
  end
  drain_wait_done(mask, what, took);
  wait_idle(300000);
  for (int a = 0; a < N; a++) snoop_delay_extra[a] = 0;
  if (traffic) for (int a = 0; a < N; a++) mode[a] = MODE_DIRECTED;
  read_count(7, drains);

  // every masked holder snooped once, and a drain request never snoops for a line without one
  drained_lines = 0;
  foreach (lines[i]) begin
    logic [39:0] la;
    logic [N-1:0] drained;
    logic [N-1:0] any;
    la = lines[i].la;
    drained = '0;
    any = '0;
    for (int j = mark; j < proto_snoops.size(); j++) begin
      if (proto_snoops[j].la != la || proto_snoops[j].op != int'(`BZ_SNP_RECALL)) continue;
      if (proto_snoops[j].hid < `BZ_TRK_N) drained[proto_snoops[j].target] = 1'b1;
      any[proto_snoops[j].target] = 1'b1;
      if (proto_snoops[j].hid >= `BZ_TRK_N && !vic_line_in(recalled, la)) recalled.push_back(la);
    end
    if (drained != '0) drained_lines++;
    if ((drained & ~masked) != '0)
      tb_error($sformatf("%s: drain SnpRecall of line %h to unmasked agents %h", what, la, drained & ~masked));
    if (vic_line_in(touched, la)) continue;
    if ((holders[la] & masked) == '0 && drained != '0)
      tb_error($sformatf("%s: line %h names no masked agent (holders %h) and got drain SnpRecall to %h", what, la,
                         holders[la], drained));
    if ((any & masked) != (holders[la] & masked))
      tb_error($sformatf("%s: line %h with masked holders %h got SnpRecall to masked agents %h", what, la,
                         holders[la] & masked, any & masked));
    if (!traffic && drained != (holders[la] & masked))
      tb_error($sformatf("%s: line %h got drain SnpRecall to %h, expected %h", what, la, drained,
                         holders[la] & masked));
  end
  for (int j = mark; j < proto_snoops.size(); j++)
    if (proto_snoops[j].op == int'(`BZ_SNP_RECALL) && proto_snoops[j].hid >= `BZ_TRK_N &&
        !vic_line_in(recalled, proto_snoops[j].la))
      recalled.push_back(proto_snoops[j].la);
  $display("%s: %0d lines name masked agents at START, %0d drain requests entered, %0d lines drained, %0d victims",
           what, named, drains, drained_lines, recalled.size());
  if (!traffic && drains != named)
    tb_error($sformatf("%s: %0d drain requests entered, the filter named masked agents in %0d lines", what, drains,
                       named));
  if (drains > named || drains < drained_lines)
    tb_error($sformatf("%s: %0d drain requests entered, expected %0d to %0d", what, drains, drained_lines, named));

  // A victim recall that nothing has reused stays open in the model, so every victim line is
  // read once before the rows are compared.
  foreach (recalled[i]) push(vic_unmasked_reader(mask, recalled[i], i), CMD_RD_ONCE, recalled[i]);
  wait_idle(100000);
  check_filter_rows(mask, what);
  apb_rd(12'h018, data);
  drain_stop(what);
endtask

// one cluster alone with no traffic, then four clusters with misses and removals in the same sets
task automatic test_sf_drain_groups();
  int sets[$];
  int more[$];
  vic_hold_t lines[$];
  errors_expected = 1;
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 100;
  wait_home_ready();

  // group 5 is agents 20 to 23, its neighbours 19 and 24
  sets = '{32'h013 % SETS, 32'h023 % SETS, (32'h013 + SETS / 2) % SETS, SETS - 13};
  foreach (sets[s]) begin
    int set;
    set = sets[s];
    lines.push_back(vic_spec(line_in_set(set, 0), 20));
    lines.push_back(vic_spec(line_in_set(set, 1), 19));
    lines.push_back(vic_spec(line_in_set(set, 2), 24));
    lines.push_back(vic_spec(line_in_set(set, 3), 21, 19));
    lines.push_back(vic_spec(line_in_set(set, 4), 19, 24));
    lines.push_back(vic_spec(line_in_set(set, 5), 22, 23));
    lines.push_back(vic_spec(line_in_set(set, 6), 20, 8, 40));
    lines.push_back(vic_spec(line_in_set(set, 7), 19, 24, 25));
    lines.push_back(vic_spec(line_in_set(set, 8), 23, -1, -1, 1));
    lines.push_back(vic_spec(line_in_set(set, 9), 18, -1, -1, 1));
    lines.push_back(vic_spec(line_in_set(set, 10), 21, 30, -1, 0, 1));
    lines.push_back(vic_spec(line_in_set(set, 11), 16, 28));
    lines.push_back(vic_spec(line_in_set(set, 12), 20, 21, 22));
    lines.push_back(vic_spec(line_in_set(set, 13), 3, 63));
    lines.push_back(vic_spec(line_in_set(set, 14), 17 + s, 22));
    lines.push_back(vic_spec(line_in_set(set, 15), 44, 20 + s, 27, 0, 0));
  end
  vic_drain_round(lines, sets, 16'h0020, 0, "drain of cluster 5");

  // clusters 0, 5, 8 and 9
  lines.delete();
  foreach (sets[s]) more.push_back((sets[s] + 1) % SETS);
  foreach (more[s]) begin
    int set;
    set = more[s];
    lines.push_back(vic_spec(line_in_set(set, 0), 3));
    lines.push_back(vic_spec(line_in_set(set, 1), 4));
    lines.push_back(vic_spec(line_in_set(set, 2), 31, 32));
    lines.push_back(vic_spec(line_in_set(set, 3), 35, 36));
    lines.push_back(vic_spec(line_in_set(set, 4), 40, 19));
    lines.push_back(vic_spec(line_in_set(set, 5), 0, 21, 33));
    lines.push_back(vic_spec(line_in_set(set, 6), 4, 24, 40));
    lines.push_back(vic_spec(line_in_set(set, 7), 37, -1, -1, 1));
    lines.push_back(vic_spec(line_in_set(set, 8), 41, -1, -1, 1));
    lines.push_back(vic_spec(line_in_set(set, 9), 2, 52, -1, 0, 1));
    lines.push_back(vic_spec(line_in_set(set, 10), 52, 2, -1, 0, 1));
    lines.push_back(vic_spec(line_in_set(set, 11), 22, 1));
    lines.push_back(vic_spec(line_in_set(set, 12), 12, 13, 14));
    lines.push_back(vic_spec(line_in_set(set, 13), 39, 8, 45));
    lines.push_back(vic_spec(line_in_set(set, 14), 23, -1, -1, 0));
    lines.push_back(vic_spec(line_in_set(set, 15), 16, 29));
  end
  vic_drain_round(lines, more, 16'h0321, 1, "drain of clusters 0, 5, 8 and 9 under misses and removals");
endtask

// DRAIN_CTRL transfers by the edge that completes them
int vic_start_edges[$];
always @(posedge clk) begin
  if (rst_n && s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite &&
      {s_apb_paddr[11:2], 2'b00} == 12'h014)
    vic_start_edges.push_back(int'(cycle - edge0_cycle));
end

task automatic vic_wait_edge(int edge_number);
  @(negedge clk);
  while (init_edge < edge_number) @(negedge clk);
endtask

// START refused while the filter is initialized and taken in the first cycle after, with
// traffic of the neighbouring clusters from the first credit on
task automatic test_sf_drain_first_cycle();
  logic [15:0] mask = 16'h0020;
  logic [31:0] status;
  logic [39:0] lines[$];
  int agents[$];
  longint drains;
  longint took;
  errors_expected = 1;
  mesh_fixed = 1;

  // entries of agents around cluster 5 and copy requests of the cluster itself, sent at the first credit
  for (int k = 0; k < 12; k++) lines.push_back(line_in_set((2 * SETS - 1 - 37 * k) % SETS, 0));
  agents = '{19, 24, 16, 27, 28, 17, 31, 12, 40, 18, 26, 25};
  foreach (lines[k]) begin
    push(agents[k], CMD_RD_SHARED, lines[k]);
    push(agents[(k+1)%12], CMD_WAIT, lines[k], 2);
    push(agents[(k+1)%12], CMD_RD_SHARED, lines[k]);
    if (k % 3 == 0) begin
      push(agents[(k+5)%12], CMD_WAIT, lines[k], 4);
      push(agents[(k+5)%12], CMD_RD_SHARED, lines[k]);
    end
  end
  push(21, CMD_RD_SHARED, line_in_set(SETS - 2, 1));
  push(22, CMD_RD_UNIQUE, line_in_set(SETS - 3, 1));

  vic_wait_edge(150);
  count_event(7, 8'h20);
  apb_wr(12'h010, {16'd0, mask});
  vic_start_edges.delete();

  // completes at edge 254, before the last row is written
  vic_wait_edge(251);
  apb_wr(12'h014, 32'h0000_0001);
  apb_rd(12'h018, status);
  if (status[0]) tb_error($sformatf("START completed at edge %0d, during initialization, was taken (status %h)",
                                    vic_start_edges[0], status));

  // completes at edge 258, after the first credit pulse
  apb_wr(12'h014, 32'h0000_0001);
  apb_rd(12'h018, status);
  $display("START transfers completed at edges %0d and %0d, first inbound credit sampled at edge %0d",
           vic_start_edges[0], vic_start_edges.size() > 1 ? vic_start_edges[1] : -1, first_credit_cycle - edge0_cycle);
  if (vic_start_edges.size() != 2 || vic_start_edges[0] != 254 || vic_start_edges[1] != 258)
    tb_error("test setup: the START transfers did not complete at edges 254 and 258");
  if (!status[0]) tb_error($sformatf("START completed at edge 258 was ignored (status %h)", status));

  drain_wait_done(mask, "drain from the first cycle", took);
  wait_idle(100000);
  read_count(7, drains);
  expect_no_data(21, 1, "ReadShared of a masked agent at the first credit");
  expect_no_data(22, 1, "ReadUnique of a masked agent at the first credit");
  foreach (lines[k]) if (recalls_of(lines[k]) != 0)
    tb_error($sformatf("line %h of agents outside cluster 5 got %0d SnpRecall", lines[k], recalls_of(lines[k])));
  $display("drain from the first cycle: %0d drain requests entered", drains);
  if (drains != 0) tb_error($sformatf("%0d drain requests entered, no entry named cluster 5", drains));
  check_filter_rows(mask, "drain from the first cycle");
  drain_stop("drain from the first cycle");

  // the same entries with cluster 5 added, drained with no other traffic
  begin
    vic_hold_t holds[$];
    int sets[$];
    foreach (lines[k]) begin
      holds.push_back(vic_spec(line_in_set((2 * SETS - 1 - 37 * k) % SETS, 2), agents[k], 20 + k % 4,
                               k % 2 == 0 ? agents[(k+3)%12] : -1));
      sets.push_back((2 * SETS - 1 - 37 * k) % SETS);
    end
    vic_drain_round(holds, sets, mask, 0, "second drain of cluster 5");
  end
endtask

// random holders in four sets, a random cluster mask, misses and removals during the walk
task automatic test_sf_drain_random();
  errors_expected = 1;
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 100;
  wait_home_ready();
  for (int round = 0; round < 3; round++) begin
    vic_hold_t lines[$];
    int sets[$];
    logic [15:0] mask;
    mask = '0;
    for (int g = 0; g < 1 + round; g++) mask[rnd(16)] = 1'b1;
    for (int s = 0; s < 4; s++) sets.push_back(int'((64 * round + 16 * s + rnd(16)) % SETS));
    foreach (sets[s]) begin
      for (int k = 0; k < 16; k++) begin
        int first;
        int second;
        int third;
        int count;
        count  = 1 + int'(rnd(3));
        first  = int'(rnd(N));
        second = count > 1 ? (first + 1 + int'(rnd(N - 1))) % N : -1;
        third  = count > 2 ? (second + 1 + int'(rnd(N - 2))) % N : -1;
        if (third == first) third = (third + 1) % N;
        if (third == second) third = -1;
        lines.push_back(vic_spec(line_in_set(sets[s], 100 * round + k), first, second, third, chance(30), chance(30)));
      end
    end
    vic_drain_round(lines, sets, mask, 1, $sformatf("random drain %0d of clusters %04h", round, mask));
  end
endtask

event  victim_test_go;
string victim_test_name;
bit    victim_test_busy = 0;

initial begin
  @(victim_test_go);
  if (victim_test_name == "sf_victim_b2b") begin
    test_sf_victim_b2b();
    victim_test_busy = 0;
  end
end

initial begin
  @(victim_test_go);
  if (victim_test_name == "sf_victim_bypass") begin
    test_sf_victim_bypass();
    victim_test_busy = 0;
  end
end

initial begin
  @(victim_test_go);
  if (victim_test_name == "sf_victim_low_bits") begin
    test_sf_victim_low_bits();
    victim_test_busy = 0;
  end
end

initial begin
  @(victim_test_go);
  if (victim_test_name == "sf_victim_all_busy") begin
    test_sf_victim_all_busy();
    victim_test_busy = 0;
  end
end

initial begin
  @(victim_test_go);
  if (victim_test_name == "sf_victim_random") begin
    test_sf_victim_random();
    victim_test_busy = 0;
  end
end

initial begin
  @(victim_test_go);
  if (victim_test_name == "sf_drain_groups") begin
    test_sf_drain_groups();
    victim_test_busy = 0;
  end
end

initial begin
  @(victim_test_go);
  if (victim_test_name == "sf_drain_first_cycle") begin
    test_sf_drain_first_cycle();
    victim_test_busy = 0;
  end
end

initial begin
  @(victim_test_go);
  if (victim_test_name == "sf_drain_random") begin
    test_sf_drain_random();
    victim_test_busy = 0;
  end
end

initial begin
  @(victim_test_go);
  if (victim_test_name == "sf_victim_evict_class") begin
    test_sf_victim_evict_class();
    victim_test_busy = 0;
  end
end

// Each test runs from an initial block of its own, so its tasks are not inlined into the
// dispatch of the other tests.
task automatic run_victim_test(string name);
  victim_test_name = name;
  victim_test_busy = 1;
  -> victim_test_go;
  wait (!victim_test_busy);
endtask
