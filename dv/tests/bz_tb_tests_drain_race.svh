// drain walk meeting removals of the masked agent's lines

localparam int RACE_AGENT = 8;
localparam logic [15:0] RACE_MASK = 16'h0004;
localparam int RACE_SETS = 4;
localparam int RACE_FIRST_SET = 16;
localparam int RACE_VARIANTS = 24;

// Walk hits and tracker lookups seen at the filter's unit boundary. They only tell a stale walk
// hit from a removal that came after the walk read, and decide no check.
bit race_watch = 0;
longint race_lookups[logic [39:0]][$];
longint race_hits[logic [39:0]][$];
bit race_hit_held = 0;
logic [`BZ_SLICE_ADDR_W-1:0] race_hit_addr;

`ifndef BZ_GATE_NETLIST
always @(posedge clk) begin
  if (rst_n && race_watch) begin
    if (u_dut.u_sf_pipe.lookup_valid && u_dut.u_sf_pipe.lookup_ready)
      race_lookups[line_from_upper(u_dut.u_sf_pipe.lookup_slice_addr, slice_id)].push_back(cycle);
    if (u_dut.u_sf_pipe.walk_hit_valid && (!race_hit_held || u_dut.u_sf_pipe.walk_hit_slice_addr != race_hit_addr))
      race_hits[line_from_upper(u_dut.u_sf_pipe.walk_hit_slice_addr, slice_id)].push_back(cycle);
  end
  race_hit_held = rst_n && u_dut.u_sf_pipe.walk_hit_valid;
  race_hit_addr = u_dut.u_sf_pipe.walk_hit_slice_addr;
end
`endif

// line roles by k modulo 4: 0 kept, 1 written back, 2 evicted, 3 taken unique by another agent
function automatic logic [39:0] race_line(int variant, int set, int k);
  return line_in_set(RACE_FIRST_SET + RACE_SETS * variant + set, k);
endfunction

function automatic int race_taker(int set, int k);
  return 16 + 4 * set + k / 4;
endfunction

// The masked agent holds every way of its sets, some lines shared with an unmasked agent.
task automatic race_fill(int variant);
  for (int set = 0; set < RACE_SETS; set++) begin
    for (int k = 0; k < 16; k++) begin
      if (k % 4 == 1) begin
        push(RACE_AGENT, CMD_RD_UNIQUE, race_line(variant, set, k));
        push(RACE_AGENT, CMD_STORE, race_line(variant, set, k));
      end else begin
        push(RACE_AGENT, CMD_RD_SHARED, race_line(variant, set, k));
      end
    end
  end
  wait_idle(100000);
  for (int set = 0; set < RACE_SETS; set++)
    for (int k = 3; k < 16; k += 8) push(40 + set, CMD_RD_SHARED, race_line(variant, set, k));
  wait_idle(100000);
endtask

// The lines of a variant in the order in which the walk reads them. An empty set fills its ways
// in pseudo-LRU order, so line k sits in the way whose number is k with its four bits reversed.
function automatic logic [39:0] race_walk_line(int variant, int position);
  logic [3:0] way;
  way = 4'(position % 16);
  return race_line(variant, position / 16, int'({way[0], way[1], way[2], way[3]}));
endfunction

function automatic int race_walk_k(int position);
  logic [3:0] way;
  way = 4'(position % 16);
  return int'({way[0], way[1], way[2], way[3]});
endfunction

// drain SnpRecalls to the masked agent, in the order they leave the home
bit race_anchor_on = 0;
bit race_stop = 0;
logic [39:0] race_anchor_line[$];
longint race_anchor_cycle[$];

always @(posedge clk) begin
  if (rst_n && race_anchor_on && m_snp_valid && m_snp_flit[`BZ_SNP_OP] == `BZ_SNP_RECALL &&
      int'(m_snp_flit[`BZ_SNP_TGT]) == RACE_AGENT) begin
    race_anchor_line.push_back(m_snp_flit[`BZ_SNP_LA]);
    race_anchor_cycle.push_back(cycle);
  end
end

// With four drain requests live, the walk holds the next entry it finds and reads on only when
// one of them completes. The masked agent answers at once, so the SnpRecall of the line at walk
// position p comes a fixed time before the walk reads position p + lead, and that line is removed
// a little earlier so that its lookup meets the read. A walk read that finds a removed entry moves
// the later reads, so the delay after the SnpRecall is swept over the lines of a variant.
task automatic race_remove(int variant, int lead, int first_spacing, int spacings, output int sent,
                           output int skipped);
  int position_of[logic [39:0]];
  longint due[$];
  int target[$];
  bit planned[int];
  int attempt;
  sent    = 0;
  skipped = 0;
  attempt = 0;
  for (int p = 0; p < 16 * RACE_SETS; p++) position_of[race_walk_line(variant, p)] = p;
  while (!race_stop) begin
    while (race_anchor_line.size() != 0) begin
      logic [39:0] la;
      longint when;
      int p;
      la   = race_anchor_line.pop_front();
      when = race_anchor_cycle.pop_front();
      if (!position_of.exists(la)) continue;
      p = position_of[la] + lead;
      if (p >= 16 * RACE_SETS || race_walk_k(p) % 4 == 0 || planned.exists(p)) continue;
      planned[p] = 1;
      due.push_back(when + longint'(first_spacing + (attempt + variant) % spacings));
      target.push_back(p);
      attempt++;
    end
    for (int i = due.size() - 1; i >= 0; i--) begin
      int k;
      int p;
      logic [39:0] la;
      if (due[i] > cycle) continue;
      p = target[i];
      due.delete(i);
      target.delete(i);
      k  = race_walk_k(p);
      la = race_walk_line(variant, p);
      if (k % 4 == 3) begin
        push(race_taker(p / 16, k), CMD_RD_UNIQUE, la);
        sent++;
      end else if (cmd_q[RACE_AGENT].size() == 0 &&
                   bz_tb_agent_pkg::models[RACE_AGENT].outstanding < max_outstanding &&
                   (bz_tb_agent_pkg::models[RACE_AGENT].reserved_credit != 0 ||
                    bz_tb_agent_pkg::models[RACE_AGENT].shared_credit != 0) &&
                   state_of(RACE_AGENT, la) != ST_I && recalls_of(la) == 0) begin
        // queued only when it leaves at once and the line is still held, because a command
        // behind others could meet a drain SnpRecall first and evict a line no longer held
        push(RACE_AGENT, k % 4 == 1 ? CMD_WRITEBACK : CMD_EVICT, la);
        sent++;
      end else begin
        skipped++;
      end
    end
    @(posedge clk);
  end
endtask

task automatic test_drain_race();
  int lead;
  int first_spacing;
  int spacings;
  longint count;
  longint took;
  longint total_count;
  int total_recalled;
  int total_stale;
  int total_late;
  int total_sent;
  int spread[int];
  mesh_fixed    = 1;
  mem_fixed     = 1;
  mem_latency   = 20;
  lead          = 5;
  first_spacing = 14;
  spacings      = 10;
  void'($value$plusargs("RACE_LEAD=%d", lead));
  void'($value$plusargs("RACE_FIRST_SPACING=%d", first_spacing));
  void'($value$plusargs("RACE_SPACINGS=%d", spacings));
  total_count     = 0;
  total_recalled  = 0;
  total_stale     = 0;
  total_late      = 0;
  total_sent      = 0;
  wait_home_ready();

  for (int variant = 0; variant < RACE_VARIANTS; variant++) begin
    int named;
    int recalled;
    int touched_kept;
    int stale;
    int late;
    int sent;
    int skipped;
    int hits;
    longint first_hit;
    longint last_hit;
    string what;
    what = $sformatf("drain race %0d", variant);
    race_fill(variant);
    named = u_refmodel.predicted_named_lines(cluster_agents(RACE_MASK));
    if (named != 16 * RACE_SETS)
      tb_error($sformatf("%s: model names masked agents in %0d lines before START, expected %0d", what, named,
                         16 * RACE_SETS));
    recall_snoops.delete();
    race_lookups.delete();
    race_hits.delete();
    count_event(7, 8'h20);
    race_watch = 1;
    race_anchor_line.delete();
    race_anchor_cycle.delete();
    race_anchor_on = 1;
    race_stop      = 0;
    drain_start(RACE_MASK);
    fork
      race_remove(variant, lead, first_spacing, spacings, sent, skipped);
      begin
        drain_wait_done(RACE_MASK, what, took);
        race_stop = 1;
      end
    join
    race_anchor_on = 0;
    wait_idle(200000);
    race_watch = 0;
    read_count(7, count);

    // requests with an effect, and what the boundary shows of the others
    recalled     = 0;
    touched_kept = 0;
    hits         = 0;
    first_hit    = -1;
    last_hit     = -1;
    stale        = 0;
    late         = 0;
    for (int set = 0; set < RACE_SETS; set++) begin
      for (int k = 0; k < 16; k++) begin
        logic [39:0] la;
        la = race_line(variant, set, k);
        if (recalls_of(la) > 1)
          tb_error($sformatf("%s: %0d SnpRecall for line %h, held by one masked agent", what, recalls_of(la), la));
        if (recalls_of(la) > 0) recalled++;
        if (k % 4 == 0 && recalls_of(la) != 1)
          tb_error($sformatf("%s: untouched line %h got %0d SnpRecall, expected 1", what, la, recalls_of(la)));
        if (k % 4 != 0 && recalls_of(la) > 0) touched_kept++;
        if (race_hits.exists(la)) begin
          hits += race_hits[la].size();
          if (first_hit < 0 || race_hits[la][0] < first_hit) first_hit = race_hits[la][0];
          if (race_hits[la][$] > last_hit) last_hit = race_hits[la][$];
        end
        if (race_hits.exists(la) && recalls_of(la) == 0) begin
          int gap;
          gap = race_lookups.exists(la) ? int'(race_hits[la][0] - race_lookups[la][0]) : 0;
          spread[gap] = spread.exists(gap) ? spread[gap] + 1 : 1;
          // The hit register is loaded at F3, so a walk read that started one or two cycles after
          // the removing lookup reports four or five cycles after it.
          if (gap > 3) stale++;
          else late++;
        end
      end
    end

    $display("%s: %0d drain requests counted, %0d walk hits seen, %0d lines recalled (%0d touched), %0d requests without effect (%0d stale hits, %0d removals after the walk read), agent sent %0d and skipped %0d removals, walk hits from %0d to %0d cycles after START",
             what, count, hits, recalled, touched_kept, count - recalled, stale, late, sent, skipped,
             first_hit - drain_started, last_hit - drain_started);
    if (count < longint'(recalled))
      tb_error($sformatf("%s: %0d drain requests counted for %0d lines recalled by a drain", what, count, recalled));
    if (count > longint'(named))
      tb_error($sformatf("%s: %0d drain requests counted for %0d entries naming the masked agent at START", what,
                         count, named));
    check_filter_rows(RACE_MASK, what);
    drain_stop(what);
    total_count     += count;
    total_recalled  += recalled;
    total_stale     += stale;
    total_late      += late;
    total_sent      += sent;
  end

  $display("drain race: %0d variants, %0d drain requests counted, %0d with effect, %0d without", RACE_VARIANTS,
           total_count, total_recalled, total_count - longint'(total_recalled));
  $display("drain race: %0d removals sent, %0d stale walk hits, %0d removals after the walk read", total_sent,
           total_stale, total_late);
  foreach (spread[gap]) $display("drain race: %0d hits %0d cycles after the removing lookup", spread[gap], gap);
  if (total_count == longint'(total_recalled)) tb_error("drain race: no drain request without effect, race not reached");
endtask

task automatic run_test_drain_race(string name, output bit found);
  found = 1;
  case (name)
    "drain_race": test_drain_race();
    default: found = 0;
  endcase
endtask
